// Real-arithmetic model of orientation, smoothing and the mesh solve.
package kv_geom_pkg;

  localparam real PI = 3.14159265358979323846;
  localparam real Q30 = 1073741824.0;

  typedef struct {
    real w;
    real x;
    real y;
    real z;
  } quat_r;

  typedef struct {
    real x;
    real y;
    real z;
  } vec_r;

  // QUATERNION ALGEBRA
  function automatic quat_r quat(real w, real x, real y, real z);
    quat_r q;
    q.w = w;
    q.x = x;
    q.y = y;
    q.z = z;
    return q;
  endfunction

  function automatic quat_r identity();
    return quat(1.0, 0.0, 0.0, 0.0);
  endfunction

  function automatic quat_r from_q30(bit [127:0] packed_q);
    // kv_pkg::quat_t packs w in the top word
    return quat(real'($signed(packed_q[127:96])) / Q30, real'($signed(packed_q[95:64])) / Q30,
                real'($signed(packed_q[63:32])) / Q30, real'($signed(packed_q[31:0])) / Q30);
  endfunction

  function automatic quat_r mul(quat_r a, quat_r b);
    return quat(a.w * b.w - a.x * b.x - a.y * b.y - a.z * b.z,
                a.w * b.x + a.x * b.w + a.y * b.z - a.z * b.y,
                a.w * b.y - a.x * b.z + a.y * b.w + a.z * b.x,
                a.w * b.z + a.x * b.y - a.y * b.x + a.z * b.w);
  endfunction

  function automatic quat_r conj(quat_r a);
    return quat(a.w, -a.x, -a.y, -a.z);
  endfunction

  function automatic quat_r negate(quat_r a);
    return quat(-a.w, -a.x, -a.y, -a.z);
  endfunction

  function automatic quat_r scaled(quat_r a, real k);
    return quat(a.w * k, a.x * k, a.y * k, a.z * k);
  endfunction

  function automatic real norm(quat_r a);
    return $sqrt(a.w * a.w + a.x * a.x + a.y * a.y + a.z * a.z);
  endfunction

  function automatic quat_r normalize(quat_r a);
    return scaled(a, 1.0 / norm(a));
  endfunction

  function automatic quat_r nlerp(quat_r p, quat_r q, real a);
    return normalize(quat(p.w + a * (q.w - p.w), p.x + a * (q.x - p.x), p.y + a * (q.y - p.y),
                          p.z + a * (q.z - p.z)));
  endfunction

  function automatic real magnitude(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // Rotation angle between two orientations, in degrees.
  function automatic real angle_deg(quat_r a, quat_r b);
    quat_r r;
    real v;
    r = mul(conj(normalize(a)), normalize(b));
    v = $sqrt(r.x * r.x + r.y * r.y + r.z * r.z);
    return 2.0 * $atan2(v, magnitude(r.w)) * 180.0 / PI;
  endfunction

  // Largest component difference, taking q and -q as the same rotation.
  function automatic real component_error(quat_r a, quat_r b);
    real plus, minus;
    plus = 0.0;
    minus = 0.0;
    plus = max4(magnitude(a.w - b.w), magnitude(a.x - b.x), magnitude(a.y - b.y),
                magnitude(a.z - b.z));
    minus = max4(magnitude(a.w + b.w), magnitude(a.x + b.x), magnitude(a.y + b.y),
                 magnitude(a.z + b.z));
    return (plus < minus) ? plus : minus;
  endfunction

  function automatic real max4(real a, real b, real c, real d);
    real m;
    m = a;
    if (b > m) m = b;
    if (c > m) m = c;
    if (d > m) m = d;
    return m;
  endfunction

  // v rotated by q: q v q*
  function automatic vec_r rotate(quat_r q, vec_r v);
    quat_r p;
    vec_r out;
    p = mul(mul(q, quat(0.0, v.x, v.y, v.z)), conj(q));
    out.x = p.x;
    out.y = p.y;
    out.z = p.z;
    return out;
  endfunction

  function automatic vec_r rotate_back(quat_r q, vec_r v);
    return rotate(conj(q), v);
  endfunction

  // FIXED POINT
  // value times scale, rounded to nearest with halves up, and held to [low, high]
  function automatic longint round_clamp(real value, real scale, longint low, longint high);
    real scaled_value;
    scaled_value = $floor(value * scale + 0.5);
    if (scaled_value > real'(high)) return high;
    if (scaled_value < real'(low)) return low;
    return longint'(scaled_value);
  endfunction

  // HORIZONS
  // Rest less a sign-extended lead, modulo 2^64, or zero where the subtraction borrows
  function automatic longint minus_lead(longint rest, longint lead);
    if (lead > 0 && unsigned'(rest) < unsigned'(lead)) return 0;
    return rest - lead;
  endfunction

  // ORIENTATION HISTORY
  class kv_orient_model;
    localparam int RING = 512;
    localparam int SEGMENT = 16;

    // settings
    longint group_delay;
    longint gap_limit;
    longint tick_scale;
    longint bias[3];
    longint mount[2][9];

    // history, all entries since reset
    longint stamp[$];
    quat_r  hist0[$];
    quat_r  hist1[$];
    quat_r  q[2];
    bit     have_prev;
    longint prev_stamp;
    int     prev_count;
    int     gaps;
    int     discarded;

    function new();
      reset();
    endfunction

    function void reset();
      stamp.delete();
      hist0.delete();
      hist1.delete();
      have_prev = 0;
      gaps = 0;
      discarded = 0;
      q[0] = identity();
      q[1] = identity();
    endfunction

    static function longint sat32(longint v);
      if (v > 64'sd2147483647) return 64'sd2147483647;
      if (v < -64'sd2147483648) return -64'sd2147483648;
      return v;
    endfunction

    // Ingress arithmetic is exact integer in the specification, so it is kept exact here.
    function void rates(int raw[3], output real rate[2][3]);
      longint d[3];
      for (int i = 0; i < 3; i++) d[i] = sat32(longint'(raw[i]) - bias[i]);
      for (int s = 0; s < 2; s++)
        for (int r = 0; r < 3; r++) begin
          longint sum;
          sum = 0;
          for (int c = 0; c < 3; c++) sum += mount[s][3*r+c] * d[c];
          rate[s][r] = real'(sat32((sum + 32768) >>> 16)) / 1048576.0;
        end
    endfunction

    function void add_sample(longint accept_stamp, int raw[3], int count);
      longint now;
      longint dt;
      real rate[2][3];
      now = accept_stamp - group_delay;
      if (have_prev && !(unsigned'(now) > unsigned'(prev_stamp))) begin
        discarded++;
        gaps++;
        return;
      end
      rates(raw, rate);
      if (!have_prev) begin
        q[0] = identity();
        q[1] = identity();
      end else begin
        real seconds;
        if (count != ((prev_count + 1) & 16'hFFFF) || (gap_limit != 0 && now - prev_stamp > gap_limit))
          gaps++;
        dt = now - prev_stamp;
        if (dt > 64'sd2147483647) dt = 64'sd2147483647;
        seconds = real'(dt) * real'(tick_scale & 64'h7FFF_FFFF) / 281474976710656.0;
        for (int s = 0; s < 2; s++) begin
          quat_r step;
          step = quat(1.0, rate[s][0] * seconds / 2.0, rate[s][1] * seconds / 2.0,
                      rate[s][2] * seconds / 2.0);
          q[s] = normalize(mul(q[s], step));
        end
      end
      stamp.push_back(now);
      hist0.push_back(q[0]);
      hist1.push_back(q[1]);
      have_prev = 1;
      prev_stamp = now;
      prev_count = count;
    endfunction

    function int size();
      return stamp.size();
    endfunction

    // Oldest entry still held when entry newest is the latest one.
    static function int oldest_index(int newest);
      if (newest < RING) return 0;
      return (newest / SEGMENT) * SEGMENT - RING + SEGMENT;
    endfunction

    function quat_r entry(int src, int index);
      return (src == 0) ? hist0[index] : hist1[index];
    endfunction

    // Answer with entries 0..newest visible; newest < 0 means an empty history.
    function quat_r query(int src, longint time_stamp, longint horizon, int newest,
                          output bit before_oldest, output bit after_newest);
      longint t;
      int oldest;
      before_oldest = 0;
      after_newest = 0;
      t = (unsigned'(time_stamp) < unsigned'(horizon)) ? time_stamp : horizon;
      if (newest < 0) begin
        after_newest = 1;
        return identity();
      end
      oldest = oldest_index(newest);
      if (unsigned'(t) < unsigned'(stamp[oldest])) begin
        before_oldest = 1;
        return normalize(entry(src, oldest));
      end
      if (t == stamp[newest]) return normalize(entry(src, newest));
      if (unsigned'(t) > unsigned'(stamp[newest])) begin
        after_newest = 1;
        return normalize(entry(src, newest));
      end
      for (int e = newest - 1; e >= oldest; e--) begin
        if (unsigned'(stamp[e]) <= unsigned'(t)) begin
          real f;
          f = real'(t - stamp[e]) / real'(stamp[e+1] - stamp[e]);
          return nlerp(entry(src, e), entry(src, e + 1), f);
        end
      end
      before_oldest = 1;
      return normalize(entry(src, oldest));
    endfunction

    // Answer of a request that may be extrapolated past its horizon (Orientation, Extrapolation):
    // the orientation at the horizon advanced by the rate of the interval that holds it, with the
    // first-order step and its clamp in real arithmetic. Every other request takes query().
    function quat_r query_ll(int src, longint time_stamp, longint horizon, int newest,
                             bit extrapolate, bit give_up, longint span_limit,
                             output bit before_oldest, output bit after_newest,
                             output bit extrapolated, output bit span_limited);
      int oldest, e;
      longint span;
      quat_r q_h, c, step;
      real k, v[3];
      extrapolated = 0;
      span_limited = 0;
      if (!extrapolate || give_up || newest < 1 || !(unsigned'(time_stamp) > unsigned'(horizon)))
        return query(src, time_stamp, horizon, newest, before_oldest, after_newest);
      oldest = oldest_index(newest);
      if (unsigned'(horizon) < unsigned'(stamp[oldest]) ||
          !(unsigned'(horizon) < unsigned'(stamp[newest])))
        return query(src, time_stamp, horizon, newest, before_oldest, after_newest);
      e = interval_at(horizon, oldest, newest);
      q_h = query(src, horizon, horizon, newest, before_oldest, after_newest);
      c = mul(conj(entry(src, e)), entry(src, e + 1));
      span = time_stamp - horizon;
      span_limited = unsigned'(span) > unsigned'(span_limit);
      if (span_limited) span = span_limit;
      k = real'(span) / real'(stamp[e+1] - stamp[e]);
      v[0] = clamp_half(c.x * k);
      v[1] = clamp_half(c.y * k);
      v[2] = clamp_half(c.z * k);
      step = quat(1.0, v[0], v[1], v[2]);
      extrapolated = 1;
      before_oldest = 0;
      after_newest = 0;
      return normalize(mul(q_h, step));
    endfunction

    // The integrator's clamp of a half-angle component, 2^-4 rad.
    static function real clamp_half(real value);
      if (value > 0.0625) return 0.0625;
      if (value < -0.0625) return -0.0625;
      return value;
    endfunction

    // Entry e of the interval t_e <= t < t_e+1 among oldest..newest.
    function int interval_at(longint t, int oldest, int newest);
      for (int e = newest - 1; e >= oldest; e--)
        if (unsigned'(stamp[e]) <= unsigned'(t)) return e;
      return oldest;
    endfunction

    // Whether a half-angle component of the step from the horizon reached the clamp.
    function bit step_clamped(int src, longint time_stamp, longint horizon, int newest,
                              longint span_limit);
      int e;
      longint span;
      quat_r c;
      real k;
      e = interval_at(horizon, oldest_index(newest), newest);
      c = mul(conj(entry(src, e)), entry(src, e + 1));
      span = time_stamp - horizon;
      if (unsigned'(span) > unsigned'(span_limit)) span = span_limit;
      k = real'(span) / real'(stamp[e+1] - stamp[e]);
      return magnitude(c.x * k) > 0.0625 || magnitude(c.y * k) > 0.0625 ||
          magnitude(c.z * k) > 0.0625;
    endfunction

    // Index of the newest entry whose stamp is at most the given value, or -1.
    function int index_at(longint newest_stamp);
      for (int e = stamp.size() - 1; e >= 0; e--)
        if (unsigned'(stamp[e]) <= unsigned'(newest_stamp)) return e;
      return -1;
    endfunction
  endclass

  // SMOOTHER
  typedef struct {
    real fx;
    real fy;
    real out_w;
    real out_h;
    real scale_x;
    real scale_y;
    real margin_x;
    real margin_y;
    bit  eis_en;
    bit  horizon_lock;
    real coef[8];
    real lens_kxx;  // stretch values k' of the frame's lens table, zero without one
    real lens_kxy;
    real lens_kyx;
    real lens_kyy;
    real lens_extent_x;  // ex and ey of the configuration check
    real lens_extent_y;
    bit  lens_en;  // the frame's table is enabled
    bit  ll_en;  // late latch: the filter follows q_p, and every frame goes through the clamp
    real ll_bx;  // margin kept for the rows' turn, pixels, zero with stabilization on
    real ll_by;
    real ll_room_wider;  // the design's rooms may be this much wider, pixels
    real ll_room_narrower;  // or this much narrower
    real ll_room_slack;  // the larger of the two in pixels times s.z, for the tolerance of a test
    bit  crop_known;  // the crop and principal point below are given
    real crop_x;  // left and top crop edges, pixels in the edge system
    real crop_y;
    real cx;  // principal point of the frame record
    real cy;
  } smooth_cfg_t;

  class kv_smoother_model;
    quat_r qv[4];
    bit    qv_valid[4];
    quat_r qref[4];
    bit    qref_valid[4];
    bit    qv_ll[4];  // ll_en of the frame that stored qv

    function new();
      reset();
    endfunction

    function void reset();
      foreach (qv_valid[n]) begin
        qv_valid[n] = 0;
        qv_ll[n] = 0;
        qref_valid[n] = 0;
        qv[n] = identity();
        qref[n] = identity();
      end
    endfunction

    static function real ratio(real value, real margin);
      if (margin > 0.0) return value / margin;
      return (value > 0.0) ? 1.0e30 : 0.0;
    endfunction

    // ROW BUDGET
    // Largest |a| and |b'| of the crop grown by its margins. A caller without the crop has it
    // centred on the principal point.
    static function void field_extent(smooth_cfg_t cfg, output real a, output real b);
      real x, y;
      if (cfg.crop_known) begin
        x = magnitude(cfg.crop_x - cfg.margin_x - 0.5 - cfg.cx);
        if (magnitude(cfg.crop_x + cfg.scale_x * cfg.out_w + cfg.margin_x - 0.5 - cfg.cx) > x)
          x = magnitude(cfg.crop_x + cfg.scale_x * cfg.out_w + cfg.margin_x - 0.5 - cfg.cx);
        y = magnitude(cfg.crop_y - cfg.margin_y - 0.5 - cfg.cy);
        if (magnitude(cfg.crop_y + cfg.scale_y * cfg.out_h + cfg.margin_y - 0.5 - cfg.cy) > y)
          y = magnitude(cfg.crop_y + cfg.scale_y * cfg.out_h + cfg.margin_y - 0.5 - cfg.cy);
      end else begin
        x = cfg.scale_x * cfg.out_w / 2.0 + cfg.margin_x;
        y = cfg.scale_y * cfg.out_h / 2.0 + cfg.margin_y;
      end
      a = x / cfg.fx;
      b = y / cfg.fy;
    endfunction

    // Shift per radian of budget across and down, Tx and Ty, in real arithmetic.
    static function void turn_shift(smooth_cfg_t cfg, output real tx, output real ty);
      real a, b, sx, sy;
      field_extent(cfg, a, b);
      sx = cfg.fx * (1.0 + a * a + b * b / 2.0);
      sy = cfg.fy * (1.0 + b * b + a * a / 2.0);
      tx = 113.0 / 32.0 * (sx * (1.0 + cfg.lens_kxx) + sy * cfg.lens_kxy);
      ty = 113.0 / 32.0 * (sy * (1.0 + cfg.lens_kyy) + sx * cfg.lens_kyx);
    endfunction

    // b_fit of the real values: the largest budget whose turn both margins hold after the table.
    // A field too wide for the unit's formats takes zero.
    static function longint budget_fit(smooth_cfg_t cfg);
      real tx, ty, room_x, room_y, k_real, a, b;
      longint k;
      if (!(cfg.fx > 0.0) || !(cfg.fy > 0.0)) return 0;
      field_extent(cfg, a, b);
      turn_shift(cfg, tx, ty);
      if (a >= 16.0 || b >= 16.0 || tx >= 68719476736.0 || ty >= 68719476736.0) return 0;
      room_x = (cfg.margin_x - cfg.lens_extent_x) * 1048576.0;
      room_y = (cfg.margin_y - cfg.lens_extent_y) * 1048576.0;
      if (room_x <= 0.0 || room_y <= 0.0) return 0;
      k_real = (room_x / tx < room_y / ty) ? room_x / tx : room_y / ty;
      k = longint'($floor(k_real));
      while (k > 0 && (real'(k) * tx > room_x || real'(k) * ty > room_y)) k--;
      while (real'(k + 1) * tx <= room_x && real'(k + 1) * ty <= room_y) k++;
      return k;
    endfunction

    // Row budget of a frame, units of 2^-20 rad. high is that of the real values, and low the
    // least the design may take, because its b_fit may lie up to two units below.
    static function void row_budget(longint ll_budget, smooth_cfg_t cfg, output longint high,
                                    output longint low);
      longint fit;
      high = 0;
      low = 0;
      if (!cfg.ll_en || cfg.eis_en) return;
      fit = budget_fit(cfg);
      high = (ll_budget < fit) ? ll_budget : fit;
      low = (ll_budget < fit - 2) ? ll_budget : fit - 2;
      if (low < 0) low = 0;
    endfunction

    // Rooms of the rows' turn, bx and by, of the real row budget.
    static function void budget_terms(longint ll_budget, smooth_cfg_t cfg, output real bx,
                                      output real by);
      real tx, ty;
      longint high, low;
      cfg.ll_en = 1;
      cfg.eis_en = 0;
      row_budget(ll_budget, cfg, high, low);
      turn_shift(cfg, tx, ty);
      bx = real'(high) * tx / 1048576.0;
      by = real'(high) * ty / 1048576.0;
    endfunction

    // A frame's smoother settings with the rooms of its row budget. The design's bx and by lie
    // between those of its own b_fit, up to two units lower, and those of its T, rounded up by
    // less than 2^-15.8 of itself, and its rooms are truncated to 2^-16 pixel, so a test that
    // close to zero may go either way.
    static function smooth_cfg_t with_row_budget(longint ll_budget, smooth_cfg_t cfg);
      real tx, ty, a, b, widest;
      cfg.ll_bx = 0.0;
      cfg.ll_by = 0.0;
      cfg.ll_room_wider = 0.0;
      cfg.ll_room_narrower = 0.0;
      cfg.ll_room_slack = 0.0;
      if (!cfg.ll_en || cfg.eis_en) return cfg;
      budget_terms(ll_budget, cfg, cfg.ll_bx, cfg.ll_by);
      turn_shift(cfg, tx, ty);
      field_extent(cfg, a, b);
      widest = (tx > ty) ? tx : ty;
      cfg.ll_room_wider = 2.0 * widest / 1048576.0;
      cfg.ll_room_narrower = ((cfg.ll_bx > cfg.ll_by) ? cfg.ll_bx : cfg.ll_by) / 32768.0 +
          1.0 / 65536.0;
      cfg.ll_room_slack = ((cfg.ll_room_wider > cfg.ll_room_narrower) ? cfg.ll_room_wider :
                           cfg.ll_room_narrower) * $sqrt(1.0 + a * a + b * b);
      return cfg;
    endfunction

    // The unit holds ux and uy with 16 fraction bits, truncated, so against a zero margin a
    // term below 2^-16 pixel may count as zero or as nonzero. With the table the terms are formed
    // from shifts truncated to 32 fraction bits, which widens that band by 2^-20.
    static function bit small_term(real value, real margin, bit lens_en);
      real band;
      band = lens_en ? 1.0 / 65536.0 + 1.0 / 1048576.0 : 1.0 / 65536.0;
      return margin <= 0.0 && value > 0.0 && value < band;
    endfunction

    // Margin terms, stretched and sheared by the lens table, and the margins that the table
    // leaves at rest.
    static function void use_terms(quat_r c, smooth_cfg_t cfg, output real ux, output real uy,
                                   output real room_x, output real room_y);
      real shift_x, shift_y;
      shift_x = 2.0 * cfg.fx * magnitude(c.y) + cfg.out_h * cfg.scale_y * magnitude(c.z);
      shift_y = 2.0 * cfg.fy * magnitude(c.x) + cfg.out_w * cfg.scale_x * magnitude(c.z);
      ux = shift_x * (1.0 + cfg.lens_kxx) + shift_y * cfg.lens_kxy;
      uy = shift_y * (1.0 + cfg.lens_kyy) + shift_x * cfg.lens_kyx;
      rooms(cfg, room_x, room_y);
    endfunction

    // Margins left by the table's extents and the rows' turn, never below zero.
    static function void rooms(smooth_cfg_t cfg, output real room_x, output real room_y);
      room_x = cfg.margin_x - cfg.lens_extent_x - cfg.ll_bx;
      room_y = cfg.margin_y - cfg.lens_extent_y - cfg.ll_by;
      if (room_x < 0.0) room_x = 0.0;
      if (room_y < 0.0) room_y = 0.0;
    endfunction

    static function bit ambiguous_use(quat_r c, smooth_cfg_t cfg);
      real ux, uy, room_x, room_y;
      use_terms(c, cfg, ux, uy, room_x, room_y);
      return small_term(ux, room_x, cfg.lens_en) || small_term(uy, room_y, cfg.lens_en);
    endfunction

    static function real margin_use(quat_r c, smooth_cfg_t cfg, bit zero_small = 0);
      real ux, uy, room_x, room_y, a, b;
      use_terms(c, cfg, ux, uy, room_x, room_y);
      if (zero_small && small_term(ux, room_x, cfg.lens_en)) ux = 0.0;
      if (zero_small && small_term(uy, room_y, cfg.lens_en)) uy = 0.0;
      a = ratio(ux, room_x);
      b = ratio(uy, room_y);
      return (a > b) ? a : b;
    endfunction

    // One frame. index_shift and clamp_choice number the alternative result, 2 index_shift +
    // clamp_choice, where a decision lies in its accuracy band: 0 is the real-arithmetic result,
    // and valid_choice is clear when the alternative does not exist.
    function quat_r step(int n, quat_r q_m, smooth_cfg_t cfg, int index_shift, int clamp_choice,
                         output bit clamped, output bit valid_choice, output bit near_index,
                         output bit near_clamp, output quat_r q_ref_next,
                         output bit q_ref_valid_next);
      return step_ll(n, q_m, q_m, cfg, index_shift, clamp_choice, clamped, valid_choice,
                     near_index, near_clamp, q_ref_next, q_ref_valid_next);
    endfunction

    // One frame with late latch (Orientation, Path smoother, Late latch): steps 1 to 5 follow
    // q_p, the orientation predicted at scan-out, and the clamp measures against q_m. With
    // cfg.ll_en clear q_p is not used, and the result is that of the filter without late latch.
    // A stored q_v of the other ll_en counts as invalid, as after reset.
    // The alternatives are listed index first: every clamp outcome of the real table index, then
    // those of the other index where the index is near a step.
    function quat_r step_ll(int n, quat_r q_m, quat_r q_p, smooth_cfg_t cfg, int index_shift,
                            int clamp_choice, output bit clamped, output bit valid_choice,
                            output bit near_index, output bit near_clamp,
                            output quat_r q_ref_next, output bit q_ref_valid_next);
      int choice, outcomes;
      if (!cfg.ll_en) q_p = q_m;
      choice = 2 * index_shift + clamp_choice;
      clamped = 0;
      valid_choice = 0;
      near_index = 0;
      near_clamp = 0;
      q_ref_next = qref[n];
      q_ref_valid_next = 0;
      if (!cfg.eis_en || !qv_valid[n] || qv_ll[n] != cfg.ll_en) begin
        if (!cfg.ll_en) begin
          valid_choice = choice == 0;
          return q_m;
        end
        return clamp_choice_of(q_m, q_p, cfg, choice, clamped, valid_choice, near_clamp, outcomes);
      end
      for (int shift = 0; shift < 2; shift++) begin
        quat_r q_l, ref_next, result;
        bit ref_valid, near, exists, choice_clamped, choice_valid, choice_near;
        q_l = filter(n, q_p, cfg, shift, near, exists, ref_next, ref_valid);
        if (shift == 0) near_index = near;
        if (!exists) continue;
        result = clamp_choice_of(q_m, q_l, cfg, choice, choice_clamped, choice_valid, choice_near,
                                 outcomes);
        if (shift == 0) near_clamp = choice_near;
        if (choice_valid) begin
          clamped = choice_clamped;
          valid_choice = 1;
          q_ref_next = ref_next;
          q_ref_valid_next = ref_valid;
          return result;
        end
        choice -= outcomes;
      end
      return q_m;
    endfunction

    // Steps 1 to 5 of an eis_en frame with a valid q_v: the filter and the horizon lock. shift 1
    // takes the other table index, which exists only where the index is near a step.
    function quat_r filter(int n, quat_r q_p, smooth_cfg_t cfg, int shift, output bit near_index,
                           output bit exists, output quat_r q_ref_next,
                           output bit q_ref_valid_next);
      quat_r prev, c0, q_s, q_l;
      real m0, a;
      int k;
      bit tiny0;
      q_ref_next = qref[n];
      q_ref_valid_next = qref_valid[n] && qv_ll[n] == cfg.ll_en;
      prev = qv[n];
      c0 = mul(conj(q_p), prev);
      if (c0.w < 0.0) begin
        prev = negate(prev);
        c0 = negate(c0);
      end
      // Near a zero margin the alternative index takes the small term as zero.
      tiny0 = ambiguous_use(c0, cfg);
      m0 = margin_use(c0, cfg, tiny0 && shift != 0);
      if (m0 > 1.0e20) k = 8;
      else k = int'($floor(8.0 * m0));
      near_index = 0;
      if (m0 < 1.0e20) begin
        real frac;
        frac = 8.0 * m0 - $floor(8.0 * m0);
        near_index = k < 8 && ((frac < 8.0 / 4096.0 && k > 0) || (frac > 1.0 - 8.0 / 4096.0 && k < 7));
      end
      if (tiny0) near_index = 1;
      exists = shift == 0 || near_index;
      if (shift != 0 && !tiny0) k = (8.0 * m0 - $floor(8.0 * m0) < 0.5) ? k - 1 : k + 1;
      a = (k >= 7) ? cfg.coef[7] : (k < 0) ? cfg.coef[0] : cfg.coef[k];
      q_s = nlerp(prev, q_p, a);
      if (cfg.horizon_lock) begin
        quat_r r, twist;
        real len;
        if (!q_ref_valid_next) begin
          q_ref_next = q_s;
          q_ref_valid_next = 1;
        end
        r = mul(conj(q_ref_next), q_s);
        len = $sqrt(r.w * r.w + r.z * r.z);
        twist = quat(r.w / len, 0.0, 0.0, -r.z / len);
        if (r.w < 0.0) twist = negate(twist);
        q_l = mul(q_s, twist);
      end else begin
        q_l = q_s;
        q_ref_valid_next = 0;
      end
      return q_l;
    endfunction

    // Steps 6 and 7 with the outcome numbered choice among those the tolerance allows.
    static function quat_r clamp_choice_of(quat_r q_m, quat_r q_l, smooth_cfg_t cfg, int choice,
                                           output bit clamped, output bit valid_choice,
                                           output bit near_clamp, output int outcomes);
      quat_r c;
      int found[$];
      clamped = 0;
      c = mul(conj(q_m), q_l);
      if (c.w < 0.0) begin
        q_l = negate(q_l);
        c = negate(c);
      end
      clamp_outcomes(c, cfg, found, near_clamp);
      outcomes = found.size();
      valid_choice = choice < found.size();
      if (!valid_choice || found[choice] < 0) return q_l;
      clamped = 1;
      if (found[choice] == 0) return q_m;
      return nlerp(q_m, q_l, real'(found[choice]) / 4096.0);
    endfunction

    // MARGIN CLAMP
    localparam int CLAMP_STEPS = 12;  // lambda in units of 2^-12
    localparam int OUTCOME_LIMIT = 8;

    // Test points of the crop: the corners, and with the table the edge midpoints, each with its
    // tests (bit 0 left, 1 right, 2 top, 3 bottom) and the crop's edges x0, x1, y0 and y1.
    static function void test_points(smooth_cfg_t cfg, output real px[8], output real py[8],
                                     output bit [3:0] tests[8], output int count,
                                     output real x0, output real x1, output real y0,
                                     output real y1);
      real xm, ym;
      if (cfg.crop_known) begin
        x0 = cfg.crop_x + cfg.scale_x / 2.0 - 0.5;
        x1 = cfg.crop_x + cfg.scale_x * (cfg.out_w - 0.5) - 0.5;
        y0 = cfg.crop_y + cfg.scale_y / 2.0 - 0.5;
        y1 = cfg.crop_y + cfg.scale_y * (cfg.out_h - 0.5) - 0.5;
      end else begin
        // A caller without the crop has it centred on the principal point.
        x0 = cfg.cx - cfg.scale_x * (cfg.out_w - 1.0) / 2.0;
        x1 = cfg.cx + cfg.scale_x * (cfg.out_w - 1.0) / 2.0;
        y0 = cfg.cy - cfg.scale_y * (cfg.out_h - 1.0) / 2.0;
        y1 = cfg.cy + cfg.scale_y * (cfg.out_h - 1.0) / 2.0;
      end
      xm = (x0 + x1) / 2.0;
      ym = (y0 + y1) / 2.0;
      px = '{x0, x1, x0, x1, xm, xm, x0, x1};
      py = '{y0, y0, y1, y1, y0, y1, ym, ym};
      tests = '{4'b1111, 4'b1111, 4'b1111, 4'b1111, 4'b0100, 4'b1000, 4'b0001, 4'b0010};
      count = cfg.lens_en ? 8 : 4;
    endfunction

    // Worst test of the candidate e(lambda) = (1 - lambda) + lambda c over the test points, its
    // left-hand side less its right-hand side in pixels times s.z of the unit quaternion. The
    // candidate passes when the value is at most zero and no point has s.z <= 0 (behind).
    static function real candidate_test(quat_r c, real lambda, smooth_cfg_t cfg,
                                        output bit behind);
      real px[8], py[8], room_x, room_y, worst, weight_y, weight_z, weight_d, norm2;
      real x0, x1, y0, y1;
      bit [3:0] tests[8];
      int count;
      vec_r d, y, z;
      test_points(cfg, px, py, tests, count, x0, x1, y0, y1);
      rooms(cfg, room_x, room_y);
      weight_d = (1.0 - lambda) * (1.0 - lambda);
      weight_y = 2.0 * lambda * (1.0 - lambda);
      weight_z = lambda * lambda;
      norm2 = (1.0 - lambda + lambda * c.w) * (1.0 - lambda + lambda * c.w) +
          lambda * lambda * (c.x * c.x + c.y * c.y + c.z * c.z);
      behind = 0;
      worst = -1.0e30;
      for (int p = 0; p < count; p++) begin
        real ox, oy, sz, hxy, hxz, hyy, hyz, dx, dy, ax, ay, value[4];
        ox = px[p] - cfg.cx;
        oy = py[p] - cfg.cy;
        d.x = ox / cfg.fx;
        d.y = oy / cfg.fy;
        d.z = 1.0;
        // Y = c.w d + v x d and Z = c d c*, which is |c|^2 R(c / |c|) d
        y.x = c.w * d.x + c.y * d.z - c.z * d.y;
        y.y = c.w * d.y + c.z * d.x - c.x * d.z;
        y.z = c.w * d.z + c.x * d.y - c.y * d.x;
        z = rotate(c, d);
        sz = weight_d * d.z + weight_y * y.z + weight_z * z.z;
        if (!(sz > 0.0)) begin
          behind = 1;
          return 1.0e30;
        end
        hxy = cfg.fx * y.x - ox * y.z;
        hxz = cfg.fx * z.x - ox * z.z;
        hyy = cfg.fy * y.y - oy * y.z;
        hyz = cfg.fy * z.y - oy * z.z;
        dx = weight_y * hxy + weight_z * hxz;
        dy = weight_y * hyy + weight_z * hyz;
        ax = weight_y * magnitude(hxy) + weight_z * magnitude(hxz);
        ay = weight_y * magnitude(hyy) + weight_z * magnitude(hyz);
        // each edge of the crop grown by the rooms, measured from the point
        value[0] = -dx + cfg.lens_kxx * ax + cfg.lens_kxy * ay - (room_x + px[p] - x0) * sz;
        value[1] = dx + cfg.lens_kxx * ax + cfg.lens_kxy * ay - (room_x + x1 - px[p]) * sz;
        value[2] = -dy + cfg.lens_kyy * ay + cfg.lens_kyx * ax - (room_y + py[p] - y0) * sz;
        value[3] = dy + cfg.lens_kyy * ay + cfg.lens_kyx * ax - (room_y + y1 - py[p]) * sz;
        for (int t = 0; t < 4; t++)
          if (tests[p][t] && value[t] / norm2 > worst) worst = value[t] / norm2;
      end
      return worst;
    endfunction

    // Tolerance of a test, pixels times s.z (Orientation, Accuracy).
    static function real clamp_tolerance(smooth_cfg_t cfg);
      return (1.0 / 256.0 + (cfg.fx + cfg.fy) / 65536.0) *
          (1.0 + cfg.lens_kxx + cfg.lens_kxy + cfg.lens_kyx + cfg.lens_kyy) + cfg.ll_room_slack;
    endfunction

    // Worst test of the correction from q_m to q_v, for checks of a clamped camera.
    static function real clamp_test(quat_r q_m, quat_r q_v, smooth_cfg_t cfg, output bit behind);
      quat_r c;
      c = mul(conj(q_m), q_v);
      if (c.w < 0.0) c = negate(c);
      return candidate_test(c, 1.0, cfg, behind);
    endfunction

    // Outcomes of the clamp that the tolerance allows, the real-arithmetic one first: -1 where c
    // passes, otherwise k of lambda = k / 4096. A test within the tolerance of zero is taken
    // both ways, the real way first. The other decision on c itself comes second, because it
    // also sets the clamped flag, and the search's own alternatives follow, the nearest first.
    static function void clamp_outcomes(quat_r c, smooth_cfg_t cfg, ref int outcomes[$],
                                        output bit near_clamp);
      real value, eps;
      bit behind, pass, ambiguous;
      int searched[$];
      outcomes.delete();
      eps = clamp_tolerance(cfg);
      value = candidate_test(c, 1.0, cfg, behind);
      pass = !behind && value <= 0.0;
      ambiguous = !behind && magnitude(value) <= eps;
      near_clamp = ambiguous;
      if (!pass || ambiguous) search(c, cfg, eps, CLAMP_STEPS - 1, 0, searched, near_clamp);
      if (pass) begin
        outcomes.push_back(-1);
        if (ambiguous) outcomes = {outcomes, searched};
      end else begin
        outcomes.push_back(searched[0]);
        if (ambiguous) outcomes.push_back(-1);
        for (int o = 1; o < searched.size(); o++) outcomes.push_back(searched[o]);
      end
      if (cfg.ll_room_wider > 0.0 || cfg.ll_room_narrower > 0.0)
        room_outcomes(c, cfg, outcomes, near_clamp);
    endfunction

    // Rooms known only to a band add every outcome between those of the band's narrowest and
    // widest rooms, because lambda can move by many steps when the rooms are nearly used up.
    static function void room_outcomes(quat_r c, smooth_cfg_t cfg, ref int outcomes[$],
                                       inout bit near_clamp);
      int ends[2];
      for (int side = 0; side < 2; side++) begin
        smooth_cfg_t bound;
        int found[$];
        bit unused;
        bound = cfg;
        bound.ll_bx = cfg.ll_bx + (side ? -cfg.ll_room_wider : cfg.ll_room_narrower);
        bound.ll_by = cfg.ll_by + (side ? -cfg.ll_room_wider : cfg.ll_room_narrower);
        bound.ll_room_wider = 0.0;
        bound.ll_room_narrower = 0.0;
        bound.ll_room_slack = 0.0;
        if (!behind_or_fails(c, bound)) ends[side] = -1;
        else begin
          search(c, bound, 0.0, CLAMP_STEPS - 1, 0, found, unused);
          ends[side] = found[0];
        end
      end
      if (ends[0] != ends[1]) near_clamp = 1;
      // -1, no clamp, counts as the widest outcome
      for (int k = ends[0]; k <= ((ends[1] < 0) ? 4096 : ends[1]); k++) begin
        int value;
        bit known;
        value = (k == 4096 || k < 0) ? -1 : k;
        known = 0;
        foreach (outcomes[o]) if (outcomes[o] == value) known = 1;
        if (!known) outcomes.push_back(value);
        if (k < 0) break;
      end
    endfunction

    static function bit behind_or_fails(quat_r c, smooth_cfg_t cfg);
      bit behind;
      real value;
      value = candidate_test(c, 1.0, cfg, behind);
      return behind || value > 0.0;
    endfunction

    // The bisection of the clamp from bit b down with k kept so far.
    static function void search(quat_r c, smooth_cfg_t cfg, real eps, int b, int k,
                                ref int outcomes[$], inout bit near_clamp);
      real value;
      bit behind, pass, ambiguous;
      int taken;
      if (outcomes.size() >= OUTCOME_LIMIT) return;
      if (b < 0) begin
        foreach (outcomes[o]) if (outcomes[o] == k) return;
        if (outcomes.size() < OUTCOME_LIMIT) outcomes.push_back(k);
        return;
      end
      taken = k + (1 << b);
      value = candidate_test(c, real'(taken) / real'(1 << CLAMP_STEPS), cfg, behind);
      pass = !behind && value <= 0.0;
      ambiguous = !behind && magnitude(value) <= eps;
      if (ambiguous) near_clamp = 1;
      search(c, cfg, eps, b - 1, pass ? taken : k, outcomes, near_clamp);
      if (ambiguous) search(c, cfg, eps, b - 1, pass ? k : taken, outcomes, near_clamp);
    endfunction

    // Keep the design's accepted result as the state of the next frame.
    function void accept(int n, quat_r q_v, quat_r q_ref_next, bit q_ref_valid_next,
                         bit ll_en = 0);
      qv[n] = q_v;
      qv_valid[n] = 1;
      qv_ll[n] = ll_en;
      qref[n] = q_ref_next;
      qref_valid[n] = q_ref_valid_next;
    endfunction
  endclass

  // LENS TABLE
  localparam int LENS_COLS = 33;
  localparam int LENS_ROWS = 17;
  localparam int LENS_WORDS = LENS_COLS * LENS_ROWS;
  localparam int LENS_OFFSET_MAX = 32767;  // Q10.5 limits
  localparam int LENS_OFFSET_MIN = -32768;

  // Radial lenses of the tests, focal length in pixels of the sensor they belong to
  typedef struct {
    string name;
    int    width;
    int    height;
    real   focal;
    real   k1;
    real   k2;
  } lens_model_t;

  localparam int LENS_MAIN_BARREL = 0;
  localparam int LENS_MAIN_PINCUSHION = 1;
  localparam int LENS_WIDE_BARREL = 2;
  localparam int LENS_WIDE_PINCUSHION = 3;

  // The main sensor is 4608x2592 at a focal length of 3500 pixels (67 degrees across). The
  // companion is taken as a 4000x3000 sensor at 2000 pixels (90 degrees across), because the
  // requirements give it no size.
  //   main barrel       k1 -0.08, k2 0.01: a standard zoom at its wide end, 4% (112 pixels)
  //                     inward at the corner; k2 keeps the corner from folding back.
  //   main pincushion   k1 0.05, k2 0.005: the long end, 3% (80 pixels) outward at the corner,
  //                     which keeps a centered crop with a 10% margin inside the source at rest.
  //   wide barrel       k1 -0.12, k2 0.02: a wide-angle lens, 347 pixels inward at the corner,
  //                     a third of the Q10.5 range, with neighbouring points under 64 pixels
  //                     apart.
  //   wide pincushion   k1 0.04, k2 0: 156 pixels outward at the corner, the strongest stretch
  //                     of the four for the footprint bound and the crop check.
  function automatic lens_model_t lens_preset(int kind);
    case (kind)
      LENS_MAIN_BARREL: return '{"main_barrel", 4608, 2592, 3500.0, -0.08, 0.01};
      LENS_MAIN_PINCUSHION: return '{"main_pincushion", 4608, 2592, 3500.0, 0.05, 0.005};
      LENS_WIDE_BARREL: return '{"wide_barrel", 4000, 3000, 2000.0, -0.12, 0.02};
      default: return '{"wide_pincushion", 4000, 3000, 2000.0, 0.04, 0.0};
    endcase
  endfunction

  // Grid of 33x17 offsets in Q10.5 pixels, point (a, b) at word 33 b + a.
  class kv_lens_table;
    int dx[LENS_WORDS];
    int dy[LENS_WORDS];

    // Tables are kept by number, so that mesh_cfg_t stays plain data.
    static kv_lens_table entered[$];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (dx[k]) begin
        dx[k] = 0;
        dy[k] = 0;
      end
    endfunction

    function int enter();
      entered.push_back(this);
      return entered.size();
    endfunction

    static function kv_lens_table lookup(int number);
      if (number < 1 || number > entered.size()) return null;
      return entered[number-1];
    endfunction

    // LENS_DATA word of grid point index
    function bit [31:0] word(int index);
      return {16'(dy[index]), 16'(dx[index])};
    endfunction

    static function int saturate(real value);
      return int'(round_clamp(value, 32.0, LENS_OFFSET_MIN, LENS_OFFSET_MAX));
    endfunction

    // Largest difference between neighbours: 0 kxx, 1 kxy, 2 kyx, 3 kyy, Q10.5, saturated.
    function int stretch(int which);
      int best;
      best = 0;
      for (int b = 0; b < LENS_ROWS; b++)
        for (int a = 0; a < LENS_COLS; a++) begin
          int here, next, diff;
          bit across;
          across = (which % 2) == 0;
          if (across && a == LENS_COLS - 1) continue;
          if (!across && b == LENS_ROWS - 1) continue;
          here = LENS_COLS * b + a;
          next = across ? here + 1 : here + LENS_COLS;
          diff = (which < 2) ? dx[next] - dx[here] : dy[next] - dy[here];
          if (diff < 0) diff = -diff;
          if (diff > best) best = diff;
        end
      return (best > 16'hFFFF) ? 16'hFFFF : best;
    endfunction

    // Largest downward offset in whole rows, the least lens_row_pad firmware should set.
    function int row_pad();
      int most;
      most = 0;
      foreach (dy[k]) if (dy[k] > most) most = dy[k];
      return (most + 31) / 32;
    endfunction

    // Grid scales that firmware sets for a source, Q0.24.
    static function longint scale_for(int cells, int pixels);
      return (longint'(cells) << 24) / pixels;
    endfunction

    // Offsets of a radial lens (Brown-Conrady, k1 and k2) about the principal point, with
    // coordinates normalized by the focal length. Every grid point takes the distortion at its
    // own undistorted position, so the table maps the undistorted image onto the sensor.
    // A lens of the presets on a source of another size keeps its field of view, so the focal
    // length scales with the width.
    function void radial_preset(int kind, int width, int height);
      lens_model_t lens;
      lens = lens_preset(kind);
      radial(width, height, lens.focal * width / lens.width, (width - 1) / 2.0, (height - 1) / 2.0,
             lens.k1, lens.k2);
    endfunction

    function void radial(int width, int height, real f, real cx, real cy, real k1, real k2);
      real kx, ky;
      kx = real'(scale_for(32, width)) / 16777216.0;
      ky = real'(scale_for(16, height)) / 16777216.0;
      for (int b = 0; b < LENS_ROWS; b++)
        for (int a = 0; a < LENS_COLS; a++) begin
          real x, y, r2, gain;
          x = (real'(a) / kx - 0.5 - cx) / f;
          y = (real'(b) / ky - 0.5 - cy) / f;
          r2 = x * x + y * y;
          gain = k1 * r2 + k2 * r2 * r2;
          dx[LENS_COLS*b+a] = saturate(f * x * gain);
          dy[LENS_COLS*b+a] = saturate(f * y * gain);
        end
    endfunction

    // The same lens model in double precision at any source position.
    static function void radial_offset(real f, real cx, real cy, real k1, real k2, real xu,
                                       real yu, output real ox, output real oy);
      real x, y, r2, gain;
      x = (xu - cx) / f;
      y = (yu - cy) / f;
      r2 = x * x + y * y;
      gain = k1 * r2 + k2 * r2 * r2;
      ox = f * x * gain;
      oy = f * y * gain;
    endfunction

    // Double-precision bilinear interpolation at a source position, clamped to the grid.
    function void offset_real(real kx, real ky, real xu, real yu, output real ox, output real oy);
      real tx, ty, u, v;
      int a, b, p;
      tx = (xu + 0.5) * kx;
      ty = (yu + 0.5) * ky;
      if (tx < 0.0) tx = 0.0;
      if (tx > real'(LENS_COLS - 1)) tx = real'(LENS_COLS - 1);
      if (ty < 0.0) ty = 0.0;
      if (ty > real'(LENS_ROWS - 1)) ty = real'(LENS_ROWS - 1);
      a = int'($floor(tx));
      b = int'($floor(ty));
      if (a > LENS_COLS - 2) a = LENS_COLS - 2;
      if (b > LENS_ROWS - 2) b = LENS_ROWS - 2;
      u = tx - real'(a);
      v = ty - real'(b);
      p = LENS_COLS * b + a;
      ox = ((1.0 - v) * ((1.0 - u) * dx[p] + u * dx[p+1]) +
            v * ((1.0 - u) * dx[p+LENS_COLS] + u * dx[p+LENS_COLS+1])) / 32.0;
      oy = ((1.0 - v) * ((1.0 - u) * dy[p] + u * dy[p+1]) +
            v * ((1.0 - u) * dy[p+LENS_COLS] + u * dy[p+LENS_COLS+1])) / 32.0;
    endfunction

    // The integer interpolation of the specification, for raw Q16.8 positions; result Q16.8.
    static function longint lerp_raw(longint p00, longint p10, longint p01, longint p11,
                                     longint u, longint v);
      longint h0, h1, o;
      h0 = (p00 * 65536 + u * (p10 - p00)) >>> 5;
      h1 = (p01 * 65536 + u * (p11 - p01)) >>> 5;
      o = h0 * 65536 + v * (h1 - h0);
      return (o + (64'sd1 <<< 23)) >>> 24;
    endfunction

    function void offset_raw(longint scale_x, longint scale_y, longint xu, longint yu,
                             output longint ox, output longint oy);
      longint tx, ty, a, b, u, v;
      int p;
      tx = (xu + 128) * scale_x;
      ty = (yu + 128) * scale_y;
      if (tx < 0) tx = 0;
      if (tx > (64'sd32 <<< 32)) tx = 64'sd32 <<< 32;
      if (ty < 0) ty = 0;
      if (ty > (64'sd16 <<< 32)) ty = 64'sd16 <<< 32;
      a = tx >>> 32;
      b = ty >>> 32;
      if (a > 31) a = 31;
      if (b > 15) b = 15;
      u = (tx - (a <<< 32)) >>> 16;
      v = (ty - (b <<< 32)) >>> 16;
      p = int'(LENS_COLS * b + a);
      ox = lerp_raw(dx[p], dx[p+1], dx[p+LENS_COLS], dx[p+LENS_COLS+1], u, v);
      oy = lerp_raw(dy[p], dy[p+1], dy[p+LENS_COLS], dy[p+LENS_COLS+1], u, v);
    endfunction

    // Offset at a point on a grid line, as the configuration check takes it: the interpolation
    // with the weight across the line zero. A column line a takes u = 0 and the row position of
    // yu, a row line b takes v = 0 and the column position of xu.
    function void offset_on_line(longint scale_x, longint scale_y, longint xu, longint yu,
                                 bit column_line, int line, output longint ox, output longint oy);
      longint t, grid_cell, weight;
      int p;
      t = column_line ? (yu + 128) * scale_y : (xu + 128) * scale_x;
      if (t < 0) t = 0;
      if (column_line && t > (64'sd16 <<< 32)) t = 64'sd16 <<< 32;
      if (!column_line && t > (64'sd32 <<< 32)) t = 64'sd32 <<< 32;
      grid_cell = t >>> 32;
      if (column_line && grid_cell > 15) grid_cell = 15;
      if (!column_line && grid_cell > 31) grid_cell = 31;
      weight = (t - (grid_cell <<< 32)) >>> 16;
      if (column_line) begin
        p = int'(LENS_COLS * grid_cell + line);
        ox = lerp_raw(dx[p], dx[p], dx[p+LENS_COLS], dx[p+LENS_COLS], 0, weight);
        oy = lerp_raw(dy[p], dy[p], dy[p+LENS_COLS], dy[p+LENS_COLS], 0, weight);
      end else begin
        p = int'(LENS_COLS * line + grid_cell);
        ox = lerp_raw(dx[p], dx[p+1], dx[p], dx[p+1], weight, 0);
        oy = lerp_raw(dy[p], dy[p+1], dy[p], dy[p+1], weight, 0);
      end
    endfunction
  endclass

  // MESH SOLVE
  typedef struct {
    real    fx;
    real    fy;
    real    cx;
    real    cy;
    longint width;  // source size, for the row limit
    longint height;
    longint line_time;
    longint exposure;
    longint sof_stamp;
    longint crop_x;  // Q14.8
    longint crop_y;
    longint scale_x;  // Q2.16
    longint scale_y;
    longint margin_y;
    longint out_w;
    longint out_h;
    longint lead;
    bit     lens_en;
    int     lens_table;  // handle from kv_lens_table::enter, 0 for none
    longint lens_scale_x;  // Q0.24
    longint lens_scale_y;
    longint lens_row_pad;
    bit     ll_en;  // late latch (Mesh, Late latch)
    bit     ll_reread;  // the frame's event took the last complete frame
    bit     eis_en;  // with late latch clear, each row takes its own virtual camera
    longint event_stamp;
    longint ll_offset;  // unsigned 32 bits
    longint ll_step;
    longint ll_lead;  // signed
    longint ll_span;
    longint ll_budget;  // row budget, half angle per axis, 20 fraction bits
    longint ll_budget_low;  // least row budget that the design may take
  } mesh_cfg_t;

  // Decision of the row limit for one row, per axis x then y
  typedef struct {
    longint weight;  // w, 4096 below row 16 and wy for row 16
    longint low[2];  // least and greatest line point of estimate 2, 2^-32 pixel
    longint high[2];
    longint offset[2];  // c
    bit     clamp[2];  // no offset brings the line inside
    bit     moved;
    bit     ambiguous;  // another solve within 1/8 pixel may take the other branch
  } row_limit_t;

  class kv_mesh_model;
    localparam longint COORD_MAX = (64'sd1 <<< 23) - 1;
    localparam longint COORD_MIN = -(64'sd1 <<< 23);

    static function longint cell_w(mesh_cfg_t cfg);
      return (cfg.out_w + 31) >>> 5;
    endfunction

    static function longint cell_h(mesh_cfg_t cfg);
      return (cfg.out_h + 15) >>> 4;
    endfunction

    static function longint nominal_row(mesh_cfg_t cfg, int j);
      longint yc_q17, row;
      yc_q17 = cfg.crop_y * 512 + cfg.scale_y * (2 * j * cell_h(cfg) + 1) - 65536;
      row = (yc_q17 >>> 17) + cfg.margin_y;
      if (cfg.lens_en) row += cfg.lens_row_pad;
      if (row < 0) row = 0;
      if (row > cfg.height - 1) row = cfg.height - 1;
      return row;
    endfunction

    static function longint horizon(mesh_cfg_t cfg, int j);
      return minus_lead(cfg.sof_stamp + nominal_row(cfg, j) * cfg.line_time + (cfg.exposure >>> 1),
                        cfg.lead);
    endfunction

    // Scan-out time of vertex row j and the late-latch horizon, modulo 2^64.
    static function longint scan_time(mesh_cfg_t cfg, int j);
      return cfg.event_stamp + cfg.ll_offset + longint'(j) * cfg.ll_step;
    endfunction

    // A re-read frame takes the scan-out term alone.
    static function longint horizon_ll(mesh_cfg_t cfg, int j);
      longint h, latch;
      h = horizon(cfg, j);
      latch = minus_lead(scan_time(cfg, j), cfg.ll_lead);
      if (cfg.ll_reread) return latch;
      return (unsigned'(latch) < unsigned'(h)) ? latch : h;
    endfunction

    // Horizon of every query of row j and of its vertices on the write interface.
    static function longint row_horizon(mesh_cfg_t cfg, int j);
      return cfg.ll_en ? horizon_ll(cfg, j) : horizon(cfg, j);
    endfunction

    // A late-latch row has its own virtual camera with stabilization off.
    static function bit own_camera(mesh_cfg_t cfg);
      return cfg.ll_en && !cfg.eis_en;
    endfunction

    // A row waits for gyro data when it has queries.
    static function bit row_queries(mesh_cfg_t cfg, bit rs_en);
      return rs_en || own_camera(cfg);
    endfunction

    // Virtual camera of a row from the prediction of its scan-out (Mesh, Per-row virtual
    // camera): the turn from the scan-out of row 0, clamped to the row budget on each axis and
    // with r.w floored at 63/64, on top of the camera of row 0. The design's row budget lies
    // between budget_low and budget, so near is set where a component lies in that band or
    // within 2^-27 of it, where the design's clamp decision may go either way.
    static function quat_r row_camera(quat_r q_virtual, quat_r q_scan, quat_r q_sj,
                                      longint budget, output bit clamped, output bit near,
                                      input longint budget_low = -1);
      quat_r r;
      real b, b_low, limit[3];
      r = mul(conj(normalize(q_scan)), normalize(q_sj));
      if (r.w < 0.0) r = negate(r);
      if (budget_low < 0 || budget_low > budget) budget_low = budget;
      b = real'(budget) / 1048576.0;
      b_low = real'(budget_low) / 1048576.0;
      limit[0] = r.x;
      limit[1] = r.y;
      limit[2] = r.z;
      clamped = 0;
      near = 0;
      for (int i = 0; i < 3; i++) begin
        if (magnitude(limit[i]) > b_low - 1.0 / 134217728.0 &&
            magnitude(limit[i]) < b + 1.0 / 134217728.0)
          near = 1;
        if (limit[i] > b) begin
          limit[i] = b;
          clamped = 1;
        end
        if (limit[i] < -b) begin
          limit[i] = -b;
          clamped = 1;
        end
      end
      if (r.w < 63.0 / 64.0) r.w = 63.0 / 64.0;
      r = normalize(quat(r.w, limit[0], limit[1], limit[2]));
      return normalize(mul(q_virtual, r));
    endfunction

    static function longint query_time(mesh_cfg_t cfg, longint ys_raw);
      longint row_q8;
      row_q8 = ys_raw;
      if (row_q8 < 0) row_q8 = 0;
      if (row_q8 > (cfg.height - 1) * 256) row_q8 = (cfg.height - 1) * 256;
      return cfg.sof_stamp + ((row_q8 * cfg.line_time) >>> 8) + (cfg.exposure >>> 1);
    endfunction

    static function longint to_raw(real value);
      return round_clamp(value, 256.0, COORD_MIN, COORD_MAX);
    endfunction

    static function kv_lens_table lens_of(mesh_cfg_t cfg);
      if (!cfg.lens_en) return null;
      return kv_lens_table::lookup(cfg.lens_table);
    endfunction

    // Undistorted source point of vertex (i, j) for one measured orientation, in pixels; behind
    // is set for a direction behind the source.
    static function void undistorted(mesh_cfg_t cfg, quat_r q_v, quat_r q_m, int i, int j,
                                     output real xu, output real yu, output bit behind);
      real u, v, xc, yc;
      vec_r d, w, s;
      u = real'(i * cell_w(cfg));
      v = real'(j * cell_h(cfg));
      xc = real'(cfg.crop_x) / 256.0 + real'(cfg.scale_x) / 65536.0 * (u + 0.5) - 0.5;
      yc = real'(cfg.crop_y) / 256.0 + real'(cfg.scale_y) / 65536.0 * (v + 0.5) - 0.5;
      d.x = (xc - cfg.cx) / cfg.fx;
      d.y = (yc - cfg.cy) / cfg.fy;
      d.z = 1.0;
      w = rotate(normalize(q_v), d);
      s = rotate_back(normalize(q_m), w);
      behind = s.z < 1.0 / 16.0;
      xu = behind ? -32768.0 : cfg.fx * s.x / s.z + cfg.cx;
      yu = behind ? -32768.0 : cfg.fy * s.y / s.z + cfg.cy;
    endfunction

    // Offset that the lens table of the configuration adds at an undistorted point, in pixels.
    static function void lens_offset(mesh_cfg_t cfg, real xu, real yu, output real ox,
                                     output real oy);
      kv_lens_table lens;
      lens = lens_of(cfg);
      ox = 0.0;
      oy = 0.0;
      if (lens == null) return;
      lens.offset_real(real'(cfg.lens_scale_x) / 16777216.0,
                        real'(cfg.lens_scale_y) / 16777216.0, xu, yu, ox, oy);
    endfunction

    // Source point of vertex (i, j) for one measured orientation, raw 8 fraction bits. With the
    // lens table enabled the point is the distorted one, so a caller that takes the row of the
    // next rolling-shutter iteration from ys takes the distorted row.
    static function void project(mesh_cfg_t cfg, quat_r q_v, quat_r q_m, int i, int j,
                                 output longint xs, output longint ys, output real xr,
                                 output real yr);
      bit behind;
      real ox, oy;
      undistorted(cfg, q_v, q_m, i, j, xr, yr, behind);
      if (behind) begin
        xs = COORD_MIN;
        ys = COORD_MIN;
        return;
      end
      lens_offset(cfg, xr, yr, ox, oy);
      xr += ox;
      yr += oy;
      xs = to_raw(xr);
      ys = to_raw(yr);
    endfunction

    // Whole solve of one vertex against an orientation history: estimate 0 at q_frame and, with
    // rs_en, two iterations whose query rows come from the previous distorted estimate.
    // With late latch the queries carry the row's horizon H_ll(j) and are extrapolated past it,
    // and q_v is the row's own camera where it has one (row_camera). The result is estimate 2,
    // which limit_row then limits with the rest of its row.
    static function void solve_vertex(mesh_cfg_t cfg, bit rs_en, kv_orient_model orient, int source,
                               int newest, quat_r q_v, quat_r q_frame, int i, int j,
                               output longint xs, output longint ys, input bit give_up = 0);
      real xr, yr;
      project(cfg, q_v, q_frame, i, j, xs, ys, xr, yr);
      if (!rs_en) return;
      for (int k = 1; k <= 2; k++) begin
        bit early, late, extrapolated, limited;
        quat_r q_m;
        if (cfg.ll_en)
          q_m = orient.query_ll(source, query_time(cfg, ys), row_horizon(cfg, j), newest, 1,
                                give_up, cfg.ll_span, early, late, extrapolated, limited);
        else q_m = orient.query(source, query_time(cfg, ys), horizon(cfg, j), newest, early, late);
        project(cfg, q_v, q_m, i, j, xs, ys, xr, yr);
      end
    endfunction

    // ROW LIMIT
    // Last vertex column that output pixels read (I). It lies past the last output column.
    static function int last_read_column(mesh_cfg_t cfg);
      return int'((cfg.out_w - 1) / cell_w(cfg)) + 1;
    endfunction

    static function longint reciprocal(longint size);
      return ((64'sd1 <<< 20) + (size >>> 1)) / size;
    endfunction

    // Weights of Coordinate interpolation for the last output column and row. The configuration
    // check keeps ay at 2 or more, so wy is never zero.
    static function void last_weights(mesh_cfg_t cfg, output longint wx, output longint wy);
      longint ax, ay;
      ax = cfg.out_w - 1 - longint'(last_read_column(cfg) - 1) * cell_w(cfg);
      ay = cfg.out_h - 1 - 15 * cell_h(cfg);
      wx = (ax * reciprocal(cell_w(cfg)) + 128) >>> 8;
      wy = (ay * reciprocal(cell_h(cfg)) + 128) >>> 8;
      if (ax < 0 || ay < 0 || wy == 0)
        $fatal(1, "row limit with an output of %0dx%0d that the configuration check refuses (ax %0d, ay %0d)",
               cfg.out_w, cfg.out_h, ax, ay);
    endfunction

    // Weight w of the row's own estimates in its line points.
    static function longint line_weight(mesh_cfg_t cfg, int j);
      longint wx, wy;
      if (j < 16) return 4096;
      last_weights(cfg, wx, wy);
      return wy;
    endfunction

    static function bit in_format(longint value);
      return value >= COORD_MIN && value <= COORD_MAX;
    endfunction

    // Line points of one axis of row j, columns 0 to I, in units of 2^-32 pixel. e is the row
    // and base is row 15 as stored, which only row 16 reads. Every input is a 24-bit value, so
    // a point fits 49 bits signed.
    static function void line_points(mesh_cfg_t cfg, int j, longint e[33], longint base[33],
                                     output longint p[33]);
      longint wx, wy, w, q[33];
      int last;
      last = last_read_column(cfg);
      last_weights(cfg, wx, wy);
      w = (j < 16) ? 4096 : wy;
      for (int i = 0; i <= last; i++) begin
        longint b;
        b = (j < 16) ? 0 : base[i];
        if (!in_format(e[i]) || !in_format(b))
          $fatal(1, "row %0d column %0d: line point from %0d and %0d outside the 24-bit format", j, i,
                 e[i], b);
        q[i] = 4096 * b + w * (e[i] - b);
      end
      for (int i = 0; i <= 32; i++) p[i] = 0;
      for (int i = 0; i < last; i++) p[i] = 4096 * q[i];
      p[last] = (4096 - wx) * q[last - 1] + wx * q[last];
      for (int i = 0; i <= last; i++)
        if (p[i] >= (64'sd1 <<< 48) || p[i] < -(64'sd1 <<< 48))
          $fatal(1, "row %0d column %0d: line point %0d past 49 bits", j, i, p[i]);
    endfunction

    static function void line_span(mesh_cfg_t cfg, int j, longint e[33], longint base[33],
                                   output longint low, output longint high);
      longint p[33];
      line_points(cfg, j, e, base, p);
      low = p[0];
      high = p[0];
      for (int i = 1; i <= last_read_column(cfg); i++) begin
        if (p[i] < low) low = p[i];
        if (p[i] > high) high = p[i];
      end
    endfunction

    // Bounds of one axis for line points, lo and hi. A point rounds to a pixel inside the source
    // exactly when it lies between them.
    static function longint line_low();
      return -128 * (64'sd1 <<< 24) - (64'sd1 <<< 23);
    endfunction

    static function longint line_high(longint size);
      return (256 * size - 128) * (64'sd1 <<< 24) + (64'sd1 <<< 23) - 1;
    endfunction

    static function longint ceil_quotient(longint a, longint b);
      return (a + b - 1) / b;
    endfunction

    // Offset c of one axis of a row, and whether the coordinate is clamped instead because no
    // offset brings the line inside or a read column would leave the 24-bit format.
    static function void axis_offset(mesh_cfg_t cfg, longint e[33], longint low, longint high,
                                     longint w, longint size, output longint offset,
                                     output bit clamp);
      longint k;
      k = 4096 * w;
      offset = 0;
      if (low < line_low()) offset = ceil_quotient(line_low() - low, k);
      else if (high > line_high(size)) offset = -ceil_quotient(high - line_high(size), k);
      clamp = !(low + offset * k >= line_low() && high + offset * k <= line_high(size));
      for (int i = 0; i <= last_read_column(cfg); i++)
        if (!in_format(e[i] + offset)) clamp = 1;
    endfunction

    // A row whose branch another solve of the same row within the vertex tolerance can decide the
    // other way: a line whose width is within 1/8 pixel of the source's, or an offset that takes
    // a read column within 1/8 pixel of the format's ends.
    static function bit axis_ambiguous(mesh_cfg_t cfg, longint e[33], longint low, longint high,
                                       longint offset, longint size);
      longint width_gap, eighth;
      eighth = 64'sd1 <<< 29;
      width_gap = (high - low) - (line_high(size) - line_low());
      if (width_gap > -eighth && width_gap < eighth) return 1;
      for (int i = 0; i <= last_read_column(cfg); i++)
        if (e[i] + offset > COORD_MAX - 32 || e[i] + offset < COORD_MIN + 32) return 1;
      return 0;
    endfunction

    static function longint saturated(longint value);
      if (value < COORD_MIN) return COORD_MIN;
      if (value > COORD_MAX) return COORD_MAX;
      return value;
    endfunction

    static function longint clamped(longint value, longint size);
      if (value < -128) return -128;
      if (value > 256 * size - 128) return 256 * size - 128;
      return value;
    endfunction

    // Row limit of Mesh, Row limit on the estimates 2 of row j. base_x and base_y are row 15 as
    // stored, read for row 16 only.
    static function void limit_row(mesh_cfg_t cfg, int j, inout longint xs[33],
                                   inout longint ys[33], input longint base_x[33],
                                   input longint base_y[33], output row_limit_t limit);
      longint size[2];
      if (cfg.width <= 0 || cfg.height <= 0)
        $fatal(1, "row limit with a source of %0dx%0d", cfg.width, cfg.height);
      size[0] = cfg.width;
      size[1] = cfg.height;
      limit.weight = line_weight(cfg, j);
      limit.moved = 0;
      limit.ambiguous = 0;
      line_span(cfg, j, xs, base_x, limit.low[0], limit.high[0]);
      line_span(cfg, j, ys, base_y, limit.low[1], limit.high[1]);
      axis_offset(cfg, xs, limit.low[0], limit.high[0], limit.weight, size[0], limit.offset[0],
                  limit.clamp[0]);
      axis_offset(cfg, ys, limit.low[1], limit.high[1], limit.weight, size[1], limit.offset[1],
                  limit.clamp[1]);
      for (int axis = 0; axis < 2; axis++)
        if (limit.offset[axis] != 0 || limit.clamp[axis]) limit.moved = 1;
      limit.ambiguous = axis_ambiguous(cfg, xs, limit.low[0], limit.high[0], limit.offset[0],
                                       size[0]) ||
          axis_ambiguous(cfg, ys, limit.low[1], limit.high[1], limit.offset[1], size[1]);
      for (int i = 0; i <= 32; i++) begin
        xs[i] = limit.clamp[0] ? clamped(xs[i], size[0]) : saturated(xs[i] + limit.offset[0]);
        ys[i] = limit.clamp[1] ? clamped(ys[i], size[1]) : saturated(ys[i] + limit.offset[1]);
      end
    endfunction

    // Whether every line point of a stored row lies inside the source, the property that the
    // row limit keeps for every row it stores.
    static function bit line_inside(mesh_cfg_t cfg, int j, longint xs[33], longint ys[33],
                                    longint base_x[33], longint base_y[33],
                                    output longint low[2], output longint high[2]);
      line_span(cfg, j, xs, base_x, low[0], high[0]);
      line_span(cfg, j, ys, base_y, low[1], high[1]);
      return low[0] >= line_low() && high[0] <= line_high(cfg.width) && low[1] >= line_low() &&
          high[1] <= line_high(cfg.height);
    endfunction

    // Whole solve of vertex row j: every vertex by solve_vertex, and with rs_en the row limit.
    // base_x and base_y are row 15 as stored, which row 16 needs. Clearing limit gives estimate 2.
    static function void solve_row(mesh_cfg_t cfg, bit rs_en, kv_orient_model orient, int source,
                                   int newest, quat_r q_v, quat_r q_frame, int j,
                                   input longint base_x[33], input longint base_y[33],
                                   output longint xs[33], output longint ys[33],
                                   output row_limit_t limit, input bit give_up = 0,
                                   input bit apply_limit = 1);
      limit.weight = 0;
      limit.moved = 0;
      limit.ambiguous = 0;
      for (int axis = 0; axis < 2; axis++) begin
        limit.offset[axis] = 0;
        limit.clamp[axis] = 0;
        limit.low[axis] = 0;
        limit.high[axis] = 0;
      end
      for (int i = 0; i <= 32; i++)
        solve_vertex(cfg, rs_en, orient, source, newest, q_v, q_frame, i, j, xs[i], ys[i], give_up);
      if (!rs_en || !apply_limit) return;
      limit_row(cfg, j, xs, ys, base_x, base_y, limit);
    endfunction
  endclass

endpackage
