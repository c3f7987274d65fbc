// Real-arithmetic smoother model and camera path for the smoother testbench.
package smoother_tb_pkg;

  import kv_pkg::*;
  import orient_tb_pkg::*;

  localparam real TICKS_PER_SECOND = 360.0e6;
  localparam real SHIFT_MAX = 2147483647.0 / 65536.0;  // ux and uy saturate just below 2^15

  // Settings of one stream that the smoother reads.
  class stream_settings;
    bit     eis_en;
    bit     lock;
    int     source;
    int     out_w;
    int     out_h;
    int     scale_x;  // Q2.16
    int     scale_y;
    int     margin_x;
    int     margin_y;
    int     coef              [8];  // Q0.16
    longint lead;
    longint fx;  // Q16.16
    longint fy;
    longint exposure;
    // crop and principal point, which the margin clamp reads
    int     crop_x;  // Q14.8, edge system
    int     crop_y;
    longint cx;  // Q16.16, center system
    longint cy;
    // lens table of the frame's source
    bit     lens_en;
    int     lens_scale_x;  // Q0.24 grid cells per source pixel
    int     lens_scale_y;
    int     kxx;  // largest neighbour differences, Q10.5
    int     kxy;
    int     kyx;
    int     kyy;
    int     lens_ex;  // Q16.8
    int     lens_ey;
    bit     saturated;  // the last use_of saturated a shift
    // late latch
    bit     ll_en;
    longint ll_offset;  // event stamp to scan-out of vertex row 0
    longint ll_lead;
    int     ll_span;
    int     ll_budget;  // half angle per row and axis, 20 fraction bits
    longint event_delay;  // event stamp after the SOF stamp
    bit     reread;
    real    cut_x;  // room taken from each margin by the rows' turn
    real    cut_y;
    int     row_pick;  // row budget the clamp model takes, -1 for the largest allowed

    function new();
      eis_en = 1;
      lock = 0;
      source = 0;
      out_w = 1920;
      out_h = 1080;
      scale_x = 65536;
      scale_y = 65536;
      margin_x = 120;
      margin_y = 80;
      for (int k = 0; k < 8; k++) coef[k] = 3000 + k * k * 900;
      lead = 20000;
      fx = 64'd1600 << 16;
      fy = 64'd1600 << 16;
      exposure = 3600000;
      place();
      lens_en = 0;
      lens_scale_x = 0;
      lens_scale_y = 0;
      kxx = 0;
      kxy = 0;
      kyx = 0;
      kyy = 0;
      lens_ex = 0;
      lens_ey = 0;
      ll_en = 0;
      ll_offset = 0;
      ll_lead = 0;
      ll_span = 0;
      ll_budget = 0;
      event_delay = 0;
      reread = 0;
      cut_x = 0.0;
      cut_y = 0.0;
      row_pick = -1;
    endfunction

    // A source just large enough for the crop and its margins, with the crop centered as the
    // firmware example centers it and the principal point at the source's center.
    function void place();
      longint span_x;
      longint span_y;
      longint w;
      longint h;
      span_x = longint'(out_w) * longint'(scale_x);
      span_y = longint'(out_h) * longint'(scale_y);
      w = 2 * margin_x + ((span_x + 65535) >> 16) + 2;
      h = 2 * margin_y + ((span_y + 65535) >> 16) + 2;
      w = w + (w & 1);
      h = h + (h & 1);
      crop_x = int'(((w << 16) - span_x) >>> 9);
      crop_y = int'(((h << 16) - span_y) >>> 9);
      cx = (w - 1) <<< 15;
      cy = (h - 1) <<< 15;
    endfunction

    function void pack(ref stream_cfg_t cfg, ref frame_t frame);
      cfg.eis_en = eis_en;
      cfg.horizon_lock = lock;
      cfg.source = SOURCE_W'(source);
      cfg.out_w = OUT_DIM_W'(out_w);
      cfg.out_h = OUT_DIM_W'(out_h);
      cfg.scale_x = 18'(scale_x);
      cfg.scale_y = 18'(scale_y);
      cfg.margin_x = 16'(margin_x);
      cfg.margin_y = 16'(margin_y);
      cfg.crop_x = 24'(crop_x);
      cfg.crop_y = 24'(crop_y);
      frame.src.cx = 32'(cx);
      frame.src.cy = 32'(cy);
      for (int k = 0; k < 8; k++) cfg.smooth_coef[k] = 16'(coef[k]);
      cfg.lead = 32'(lead);
      frame.src.fx = 32'(fx);
      frame.src.fy = 32'(fy);
      frame.src.exposure = 32'(exposure);
      frame.src.lens_en = lens_en;
      frame.src.lens_scale_x = LENS_SCALE_W'(lens_scale_x);
      frame.src.lens_scale_y = LENS_SCALE_W'(lens_scale_y);
      frame.src.lens_stretch.xx = LENS_STRETCH_W'(kxx);
      frame.src.lens_stretch.xy = LENS_STRETCH_W'(kxy);
      frame.src.lens_stretch.yx = LENS_STRETCH_W'(kyx);
      frame.src.lens_stretch.yy = LENS_STRETCH_W'(kyy);
      frame.lens_ex = LENS_EXT_W'(lens_ex);
      frame.lens_ey = LENS_EXT_W'(lens_ey);
      cfg.ll_en = ll_en;
      cfg.ll_offset = 32'(ll_offset);
      cfg.ll_lead = 32'(ll_lead);
      cfg.ll_span = LL_SPAN_W'(ll_span);
      cfg.ll_budget = LL_BUDGET_W'(ll_budget);
      frame.reread = reread;
    endfunction

    // ROWS' OWN TURN (Orientation, Late latch)
    // Shift per radian of budget across (tx) and down (ty) at the edge of the crop grown by its
    // margins, in pixels, from the real values of the fields.
    function void row_shift(output real tx, output real ty);
      real a;
      real b;
      row_reach(a, b, tx, ty);
    endfunction

    // A and B with the T. The unit takes a budget of zero from an A or B of 16 on.
    function void row_reach(output real a, output real b, output real tx, output real ty);
      real k[4];
      real fxr;
      real fyr;
      real lo;
      real hi;
      real x;
      real y;
      real sx;
      real sy;
      fxr = real'(fx) / 65536.0;
      fyr = real'(fy) / 65536.0;
      lo = real'(crop_x) / 256.0 - real'(margin_x) - 0.5 - real'(cx) / 65536.0;
      hi = real'(crop_x) / 256.0 + real'(scale_x) / 65536.0 * real'(out_w) + real'(margin_x) - 0.5
         - real'(cx) / 65536.0;
      x = (lo < 0.0) ? -lo : lo;
      if (hi > x) x = hi;
      if (-hi > x) x = -hi;
      lo = real'(crop_y) / 256.0 - real'(margin_y) - 0.5 - real'(cy) / 65536.0;
      hi = real'(crop_y) / 256.0 + real'(scale_y) / 65536.0 * real'(out_h) + real'(margin_y) - 0.5
         - real'(cy) / 65536.0;
      y = (lo < 0.0) ? -lo : lo;
      if (hi > y) y = hi;
      if (-hi > y) y = -hi;
      a = x / fxr;
      b = y / fyr;
      sx = fxr * (1.0 + a * a + b * b / 2.0);
      sy = fyr * (1.0 + b * b + a * a / 2.0);
      clamp_stretch(k);
      tx = 113.0 / 32.0 * (sx * (1.0 + k[0]) + sy * k[1]);
      ty = 113.0 / 32.0 * (sy * (1.0 + k[3]) + sx * k[2]);
    endfunction

    // b_fit of the real values: the largest budget whose shift fits the margins less the
    // table's extents, zero where the table uses a margin up.
    function int fit_budget();
      real a;
      real b;
      real tx;
      real ty;
      real mx;
      real my;
      real bx;
      real by;
      row_reach(a, b, tx, ty);
      if (a >= 16.0 || b >= 16.0) return 0;
      mx = real'(margin_x) - (lens_en ? real'(lens_ex) / 256.0 : 0.0);
      my = real'(margin_y) - (lens_en ? real'(lens_ey) / 256.0 : 0.0);
      if (mx <= 0.0 || my <= 0.0) return 0;
      bx = $floor(1048576.0 * mx / tx);
      by = $floor(1048576.0 * my / ty);
      if (by < bx) bx = by;
      return (bx > 1.0e9) ? 1000000000 : int'(bx);
    endfunction

    // Row budgets the unit may carry: min(ll_budget, b_fit) with b_fit up to two units below
    // the real one, and zero without late latch or with stabilization.
    function void row_range(output int lo, output int hi);
      int fit;
      lo = 0;
      hi = 0;
      if (!ll_en || eis_en) return;
      fit = fit_budget();
      hi = (ll_budget < fit) ? ll_budget : fit;
      lo = (ll_budget < fit - 2) ? ll_budget : ((fit > 2) ? fit - 2 : 0);
    endfunction

    // bx and by of a row budget, real values; the unit's are never below them.
    function void take_row(int row);
      real tx;
      real ty;
      row_shift(tx, ty);
      cut_x = real'(row) * tx / 1048576.0;
      cut_y = real'(row) * ty / 1048576.0;
    endfunction

    // The row budget of the clamp model: row_pick, or the largest allowed.
    function int row_taken();
      int lo;
      int hi;
      row_range(lo, hi);
      return (row_pick >= 0) ? row_pick : hi;
    endfunction

    // Stretch value k' in pixels per pixel, k * scale / 2^29 rounded up to 16 fraction bits.
    static function real stretch_up(int k, int scale);
      longint product;
      product = longint'(k) * longint'(scale);
      return real'((product + 64'd8191) >> 13) / 65536.0;
    endfunction

    function real use_of(real c[4]);
      real ux;
      real uy;
      real ax;
      real ay;
      real az;
      real mx;
      real my;
      real sx0;
      real sy0;
      real room_x;
      real room_y;
      ax = (c[1] < 0.0) ? -c[1] : c[1];
      ay = (c[2] < 0.0) ? -c[2] : c[2];
      az = (c[3] < 0.0) ? -c[3] : c[3];
      sx0 = 2.0 * real'(fx) / 65536.0 * ay + real'(out_h) * real'(scale_y) / 65536.0 * az;
      sy0 = 2.0 * real'(fy) / 65536.0 * ax + real'(out_w) * real'(scale_x) / 65536.0 * az;
      saturated = (sx0 > SHIFT_MAX) || (sy0 > SHIFT_MAX);
      if (sx0 > SHIFT_MAX) sx0 = SHIFT_MAX;
      if (sy0 > SHIFT_MAX) sy0 = SHIFT_MAX;
      ux = sx0;
      uy = sy0;
      room_x = real'(margin_x) - cut_x;
      room_y = real'(margin_y) - cut_y;
      if (lens_en) begin
        ux = sx0 * (1.0 + stretch_up(kxx, lens_scale_x)) + sy0 * stretch_up(kxy, lens_scale_y);
        uy = sy0 * (1.0 + stretch_up(kyy, lens_scale_y)) + sx0 * stretch_up(kyx, lens_scale_x);
        room_x = room_x - real'(lens_ex) / 256.0;
        room_y = room_y - real'(lens_ey) / 256.0;
        if (ux > SHIFT_MAX || uy > SHIFT_MAX) saturated = 1;
        if (ux > SHIFT_MAX) ux = SHIFT_MAX;
        if (uy > SHIFT_MAX) uy = SHIFT_MAX;
      end
      // a margin that the table uses up whole counts as zero
      mx = (room_x <= 0.0) ? ((ux > 0.0) ? 1.0e9 : 0.0) : ux / room_x;
      my = (room_y <= 0.0) ? ((uy > 0.0) ? 1.0e9 : 0.0) : uy / room_y;
      return (mx > my) ? mx : my;
    endfunction

    // MARGIN CLAMP (Orientation, Margin clamp)
    // Stretch values k' of the table, zero without it: kxx', kxy', kyx', kyy'.
    function void clamp_stretch(output real k[4]);
      k = '{0.0, 0.0, 0.0, 0.0};
      if (lens_en) begin
        k[0] = stretch_up(kxx, lens_scale_x);
        k[1] = stretch_up(kxy, lens_scale_y);
        k[2] = stretch_up(kyx, lens_scale_x);
        k[3] = stretch_up(kyy, lens_scale_y);
      end
    endfunction

    // Test points in the center system, with the side of each test: -1 left or top, +1 right
    // or bottom, 0 none. Corners first, then the edge midpoints with the table.
    function int clamp_points(output real px[8], output real py[8], output int side_x[8],
                              output int side_y[8]);
      real x0;
      real x1;
      real y0;
      real y1;
      real sx;
      real sy;
      sx = real'(scale_x) / 65536.0;
      sy = real'(scale_y) / 65536.0;
      x0 = real'(crop_x) / 256.0 + sx / 2.0 - 0.5;
      x1 = real'(crop_x) / 256.0 + sx * (real'(out_w) - 0.5) - 0.5;
      y0 = real'(crop_y) / 256.0 + sy / 2.0 - 0.5;
      y1 = real'(crop_y) / 256.0 + sy * (real'(out_h) - 0.5) - 0.5;
      px = '{x0, x1, x0, x1, (x0 + x1) / 2.0, (x0 + x1) / 2.0, x0, x1};
      py = '{y0, y0, y1, y1, y0, y1, (y0 + y1) / 2.0, (y0 + y1) / 2.0};
      side_x = '{-1, 1, -1, 1, 0, 0, -1, 1};
      side_y = '{-1, -1, 1, 1, -1, 1, 0, 0};
      return lens_en ? 8 : 4;
    endfunction

    function void clamp_rooms(output real room_x, output real room_y);
      room_x = real'(margin_x) - cut_x;
      room_y = real'(margin_y) - cut_y;
      if (lens_en) begin
        room_x = room_x - real'(lens_ex) / 256.0;
        room_y = room_y - real'(lens_ey) / 256.0;
      end
      if (room_x < 0.0) room_x = 0.0;
      if (room_y < 0.0) room_y = 0.0;
    endfunction

    // Tolerance of a test, pixels times s.z.
    function real clamp_eps();
      real k[4];
      clamp_stretch(k);
      return (1.0 / 256.0 + (real'(fx) + real'(fy)) / 65536.0 / 65536.0)
           * (1.0 + k[0] + k[1] + k[2] + k[3]);
    endfunction

    // The largest test value (left-hand side less right-hand side, times s.z for the unit
    // candidate) of candidate e(lambda) of correction c; front is clear when a corner lies
    // behind the source camera.
    function real clamp_worst(real c[4], real lambda, output bit front);
      real px[8];
      real py[8];
      int side_x[8];
      int side_y[8];
      int npts;
      real k[4];
      real room_x;
      real room_y;
      real d[3];
      real u[3];
      real w;
      real cr[3];
      real y[3];
      real z[3];
      real s[3];
      real ud;
      real uu;
      real wa;
      real wb;
      real wc;
      real ee;
      real hxy;
      real hxz;
      real hyy;
      real hyz;
      real hx;
      real hy;
      real bx;
      real by;
      real v;
      real worst;
      real fxr;
      real fyr;
      npts = clamp_points(px, py, side_x, side_y);
      clamp_stretch(k);
      clamp_rooms(room_x, room_y);
      fxr = real'(fx) / 65536.0;
      fyr = real'(fy) / 65536.0;
      w = c[0];
      u = '{c[1], c[2], c[3]};
      uu = u[0] * u[0] + u[1] * u[1] + u[2] * u[2];
      wa = (1.0 - lambda) * (1.0 - lambda);
      wb = 2.0 * lambda * (1.0 - lambda);
      wc = lambda * lambda;
      ee = (1.0 - lambda + lambda * w) * (1.0 - lambda + lambda * w) + lambda * lambda * uu;
      front = 1;
      worst = -1.0e30;
      for (int i = 0; i < npts; i++) begin
        d = '{(px[i] - real'(cx) / 65536.0) / fxr, (py[i] - real'(cy) / 65536.0) / fyr, 1.0};
        cr = '{u[1] * d[2] - u[2] * d[1], u[2] * d[0] - u[0] * d[2], u[0] * d[1] - u[1] * d[0]};
        ud = u[0] * d[0] + u[1] * d[1] + u[2] * d[2];
        for (int a = 0; a < 3; a++) begin
          y[a] = w * d[a] + cr[a];
          z[a] = (w * w - uu) * d[a] + 2.0 * ud * u[a] + 2.0 * w * cr[a];
          s[a] = wa * d[a] + wb * y[a] + wc * z[a];
        end
        if (i < 4 && s[2] <= 0.0) front = 0;
        hxy = fxr * y[0] - (px[i] - real'(cx) / 65536.0) * y[2];
        hxz = fxr * z[0] - (px[i] - real'(cx) / 65536.0) * z[2];
        hyy = fyr * y[1] - (py[i] - real'(cy) / 65536.0) * y[2];
        hyz = fyr * z[1] - (py[i] - real'(cy) / 65536.0) * z[2];
        hx = wb * hxy + wc * hxz;
        hy = wb * hyy + wc * hyz;
        bx = wb * ((hxy < 0.0) ? -hxy : hxy) + wc * ((hxz < 0.0) ? -hxz : hxz);
        by = wb * ((hyy < 0.0) ? -hyy : hyy) + wc * ((hyz < 0.0) ? -hyz : hyz);
        // a corner against all four edges, a midpoint against its own
        for (int b = 0; b < 4; b++) begin
          real limit;
          if (i >= 4 && !((b < 2) ? (side_x[i] == ((b == 0) ? -1 : 1))
                                  : (side_y[i] == ((b == 2) ? -1 : 1)))) continue;
          unique case (b)
            0: limit = room_x + (px[i] - px[0]);
            1: limit = room_x + (px[3] - px[i]);
            2: limit = room_y + (py[i] - py[0]);
            default: limit = room_y + (py[3] - py[i]);
          endcase
          if (b < 2) begin
            v = (((b == 0) ? -hx : hx) + k[0] * bx + k[1] * by - limit * s[2]) / ee;
          end else begin
            v = (((b == 2) ? -hy : hy) + k[3] * by + k[2] * bx - limit * s[2]) / ee;
          end
          if (v > worst) worst = v;
        end
      end
      return worst;
    endfunction

    // 0 fails, 1 passes, 2 may go either way within the tolerance.
    function int clamp_class(real c[4], real lambda);
      real worst;
      real eps;
      bit front;
      worst = clamp_worst(c, lambda, front);
      eps = clamp_eps();
      if (!front || worst > eps) return 0;
      if (worst <= -eps) return 1;
      return 2;
    endfunction

    // The search of the clamp with every undecided test taken as failing (strict) or passing.
    function int clamp_search(real c[4], bit loose, bit nominal);
      int k;
      int cls;
      bit front;
      k = 0;
      for (int b = 11; b >= 0; b--) begin
        if (nominal) begin
          cls = (clamp_worst(c, real'(k + (1 << b)) / 4096.0, front) <= 0.0 && front) ? 1 : 0;
        end else begin
          cls = clamp_class(c, real'(k + (1 << b)) / 4096.0);
        end
        if (cls == 1 || (cls == 2 && loose)) k += (1 << b);
      end
      return k;
    endfunction
  endclass

  function automatic void nlerp_real(input real p[4], input real q[4], input real t,
                                     output real r[4]);
    for (int c = 0; c < 4; c++) r[c] = p[c] + t * (q[c] - p[c]);
    qnorm_real(r);
  endfunction

  // One frame of the virtual camera, as the specification states it.
  typedef struct {
    real q_virtual[4];
    bit  clamped;
    real q_ref[4];
    bit  ref_valid;
    real m0;
    real q_m[4];
    real q_l[4];  // the orientation that goes into the clamp, sign fixed
    bit  clamp_run;  // the frame went through steps 6 and 7
    real excess;  // largest test value of c itself, pixels times s.z
    int  clamp_cls;  // c fails (0), passes (1) or may go either way (2)
    int  k;  // clamp factor in 1/4096, real-arithmetic search
    int  k_lo;  // the search with undecided tests failing and passing
    int  k_hi;
  } smooth_result_t;

  // Alpha index override: -1 follows the rule, else forces the table entry used.
  function automatic smooth_result_t smooth_step(stream_settings st, real q_m[4], real q_v_in[4],
                                                 bit v_valid, real q_ref_in[4], bit ref_valid,
                                                 int force_index);
    return late_step(st, 1'b0, q_m, q_m, q_v_in, v_valid, q_ref_in, ref_valid, force_index);
  endfunction

  // The virtual camera of the clamp's factor k: q_m itself for k = 0.
  function automatic void clamp_result(real q_m[4], real q_l[4], int k, output real q[4]);
    if (k == 0) begin
      q = q_m;
    end else begin
      nlerp_real(q_m, q_l, real'(k) / 4096.0, q);
    end
  endfunction

  // With late latch the filter takes q_p in place of q_m, every frame is clamped against q_m,
  // and without stabilization the margins give up the shift of the rows' own turn.
  function automatic smooth_result_t late_step(stream_settings st, bit ll, real q_m[4],
                                               real q_p[4], real q_v_in[4], bit v_valid,
                                               real q_ref_in[4], bit ref_valid, int force_index);
    smooth_result_t res;
    real q_v[4];
    real cm[4];
    real c0[4];
    real c[4];
    real q_s[4];
    real q_l[4];
    real r[4];
    real rr[4];
    real t[4];
    real alpha;
    real tw;
    int k;
    bit front;
    res.clamped = 0;
    res.q_ref = q_ref_in;
    res.ref_valid = 0;
    res.m0 = 0.0;
    res.q_m = q_m;
    res.q_l = q_m;
    res.clamp_run = 0;
    res.excess = 0.0;
    res.clamp_cls = 1;
    res.k = 0;
    res.k_lo = 0;
    res.k_hi = 0;
    if (!ll && (!st.eis_en || !v_valid)) begin
      res.q_virtual = q_m;
      return res;
    end
    if (ll && (!st.eis_en || !v_valid)) begin
      q_l = q_p;
    end else begin
      q_v = q_v_in;
      qconj_real(q_p, cm);
      qmul_real(cm, q_v, c0);
      if (c0[0] < 0.0) begin
        for (int i = 0; i < 4; i++) begin
          c0[i]  = -c0[i];
          q_v[i] = -q_v[i];
        end
      end
      res.m0 = st.use_of(c0);
      k = (res.m0 >= 1.0) ? 7 : int'($floor(8.0 * res.m0));
      if (force_index >= 0) k = force_index;
      alpha = real'(st.coef[k]) / 65536.0;
      nlerp_real(q_v, q_p, alpha, q_s);
      q_l = q_s;
      if (st.lock) begin
        if (!ref_valid) begin
          res.q_ref = q_s;
        end else begin
          qconj_real(q_ref_in, rr);
          qmul_real(rr, q_s, r);
          tw = r[0] * r[0] + r[3] * r[3];
          if (tw >= 1.0 / 4096.0) begin
            t = '{r[0], 0.0, 0.0, -r[3]};
            qmul_real(q_s, t, q_l);
            qnorm_real(q_l);
          end
        end
        res.ref_valid = 1;
      end
    end
    qconj_real(q_m, cm);
    qmul_real(cm, q_l, c);
    if (c[0] < 0.0) begin
      for (int i = 0; i < 4; i++) begin
        c[i]   = -c[i];
        q_l[i] = -q_l[i];
      end
    end
    if (ll && !st.eis_en) st.take_row(st.row_taken());
    res.q_l = q_l;
    res.clamp_run = 1;
    res.excess = st.clamp_worst(c, 1.0, front);
    res.clamp_cls = st.clamp_class(c, 1.0);
    if (res.excess <= 0.0 && front) begin
      res.q_virtual = q_l;
    end else begin
      res.clamped = 1;
      res.k = st.clamp_search(c, 1'b0, 1'b1);
      clamp_result(q_m, q_l, res.k, res.q_virtual);
    end
    if (res.clamp_cls != 1) begin
      res.k_lo = st.clamp_search(c, 1'b0, 1'b0);
      res.k_hi = st.clamp_search(c, 1'b1, 1'b0);
    end
    st.cut_x = 0.0;
    st.cut_y = 0.0;
    return res;
  endfunction

  // CAMERA PATH
  // Yaw, pitch and roll of the measured camera by time, from hand shake and an optional pan.
  class camera_path;
    real amp[3][2];
    real freq[3][2];
    real phase[3][2];
    real pan_rate;     // rad/s of yaw during the pan
    real pan_start;
    real pan_len;
    real roll_rate;

    function new(real shake_deg);
      for (int a = 0; a < 3; a++) begin
        for (int k = 0; k < 2; k++) begin
          amp[a][k]   = shake_deg * (0.3 + real'($urandom_range(700)) / 1000.0) * PI / 180.0;
          freq[a][k]  = 2.0 + real'($urandom_range(800)) / 100.0;
          phase[a][k] = real'($urandom_range(6283)) / 1000.0;
        end
      end
      pan_rate  = 0.0;
      pan_start = 0.0;
      pan_len   = 0.0;
      roll_rate = 0.0;
    endfunction

    function void at(longint stamp, output real q[4]);
      real s;
      real ang[3];
      real qa [4];
      real qb [4];
      real qc [4];
      real tmp[4];
      s = real'(stamp) / TICKS_PER_SECOND;
      for (int a = 0; a < 3; a++) begin
        ang[a] = 0.0;
        for (int k = 0; k < 2; k++)
        ang[a] += amp[a][k] * $sin(2.0 * PI * freq[a][k] * s + phase[a][k]);
      end
      if (s > pan_start) begin
        ang[1] += pan_rate * ((s < pan_start + pan_len) ? (s - pan_start) : pan_len);
      end
      ang[2] += roll_rate * s;
      qa = '{$cos(ang[1] / 2.0), 0.0, $sin(ang[1] / 2.0), 0.0};
      qb = '{$cos(ang[0] / 2.0), $sin(ang[0] / 2.0), 0.0, 0.0};
      qc = '{$cos(ang[2] / 2.0), 0.0, 0.0, $sin(ang[2] / 2.0)};
      qmul_real(qa, qb, tmp);
      qmul_real(tmp, qc, q);
    endfunction
  endclass

endpackage
