// Reference models and stimulus for the orientation path testbenches.
package orient_tb_pkg;

  import kv_pkg::*;

  typedef logic signed [127:0] wide_t;
  typedef real quat_r_t[4];
  typedef longint lanes_i_t[4];

  localparam longint Q_ONE = 64'sd1 << 30;
  localparam real PI = 3.14159265358979323846;

  // REAL QUATERNIONS
  function automatic void qmul_real(input real a[4], input real b[4], output real r[4]);
    r[0] = a[0] * b[0] - a[1] * b[1] - a[2] * b[2] - a[3] * b[3];
    r[1] = a[0] * b[1] + a[1] * b[0] + a[2] * b[3] - a[3] * b[2];
    r[2] = a[0] * b[2] - a[1] * b[3] + a[2] * b[0] + a[3] * b[1];
    r[3] = a[0] * b[3] + a[1] * b[2] - a[2] * b[1] + a[3] * b[0];
  endfunction

  function automatic void qconj_real(input real a[4], output real r[4]);
    r[0] = a[0];
    r[1] = -a[1];
    r[2] = -a[2];
    r[3] = -a[3];
  endfunction

  function automatic void qnorm_real(inout real a[4]);
    real n;
    n = $sqrt(a[0] * a[0] + a[1] * a[1] + a[2] * a[2] + a[3] * a[3]);
    for (int c = 0; c < 4; c++) begin
      a[c] = a[c] / n;
    end
  endfunction

  function automatic real qdot_real(input real a[4], input real b[4]);
    return a[0] * b[0] + a[1] * b[1] + a[2] * b[2] + a[3] * b[3];
  endfunction

  // Rotation angle in degrees between two orientations, sign-insensitive.
  function automatic real qangle_deg(input real a[4], input real b[4]);
    real an[4];
    real bn[4];
    real d;
    an = a;
    bn = b;
    qnorm_real(an);
    qnorm_real(bn);
    d = qdot_real(an, bn);
    if (d < 0.0) d = -d;
    if (d > 1.0) d = 1.0;
    return 2.0 * $acos(d) * 180.0 / PI;
  endfunction

  function automatic void quat_to_real(input quat_t q, output real r[4]);
    r[0] = real'(q.w) / 1073741824.0;
    r[1] = real'(q.x) / 1073741824.0;
    r[2] = real'(q.y) / 1073741824.0;
    r[3] = real'(q.z) / 1073741824.0;
  endfunction

  function automatic void lanes_to_real(input longint q[4], output real r[4]);
    for (int c = 0; c < 4; c++) begin
      r[c] = real'(q[c]) / 1073741824.0;
    end
  endfunction

  // Largest component difference in units of 2^-30.
  function automatic real qdiff_lsb(input quat_t q, input real r[4]);
    real d;
    real m;
    real qr[4];
    quat_to_real(q, qr);
    m = 0.0;
    for (int c = 0; c < 4; c++) begin
      d = (qr[c] - r[c]) * 1073741824.0;
      if (d < 0.0) d = -d;
      if (d > m) m = d;
    end
    return m;
  endfunction

  // EXACT INTEGER HELPERS
  function automatic longint sat32(input wide_t v);
    if (v > 128'sd2147483647) return 64'sd2147483647;
    if (v < -128'sd2147483648) return -64'sd2147483648;
    return longint'(v);
  endfunction

  function automatic longint round30(input wide_t v);
    return sat32((v + (128'sd1 <<< 29)) >>> 30);
  endfunction

  // Exact Hamilton product a (x) b of integer quaternions, 60 fraction bits.
  function automatic void qmul_wide(input longint a[4], input longint b[4], output wide_t r[4]);
    r[0] = wide_t'(a[0]) * b[0] - wide_t'(a[1]) * b[1] - wide_t'(a[2]) * b[2] - wide_t'(a[3]) * b[3];
    r[1] = wide_t'(a[0]) * b[1] + wide_t'(a[1]) * b[0] + wide_t'(a[2]) * b[3] - wide_t'(a[3]) * b[2];
    r[2] = wide_t'(a[0]) * b[2] - wide_t'(a[1]) * b[3] + wide_t'(a[2]) * b[0] + wide_t'(a[3]) * b[1];
    r[3] = wide_t'(a[0]) * b[3] + wide_t'(a[1]) * b[2] - wide_t'(a[2]) * b[1] + wide_t'(a[3]) * b[0];
  endfunction

  // One Newton normalization step, q = round30(p * g) with g = (3 2^60 - |p|^2 + 2^30) >>> 31.
  function automatic void newton_exact(input longint p[4], output longint q[4]);
    wide_t n;
    wide_t g;
    n = 0;
    for (int c = 0; c < 4; c++) n += wide_t'(p[c]) * wide_t'(p[c]);
    g = sat32(((128'sd3 <<< 60) - n + (128'sd1 <<< 30)) >>> 31);
    for (int c = 0; c < 4; c++) q[c] = round30(wide_t'(p[c]) * g);
  endfunction

  // IMU SETTINGS AS THE MODEL SEES THEM
  class imu_settings;
    longint bias[3];
    longint group_delay;
    longint gap_limit;
    longint tick_scale;
    longint giveup_limit;
    longint mount[2][9];

    function new();
      for (int i = 0; i < 3; i++) bias[i] = 0;
      group_delay = 0;
      gap_limit = 0;
      tick_scale = 782000;
      giveup_limit = 1000;
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < 9; k++) mount[s][k] = (k % 4 == 0) ? 65536 : 0;
      end
    endfunction

    function imu_cfg_t pack();
      imu_cfg_t cfg;
      cfg = '0;
      for (int i = 0; i < 3; i++) cfg.bias[i] = 32'(bias[i]);
      cfg.group_delay  = 32'(group_delay);
      cfg.gap_limit    = 32'(gap_limit);
      cfg.tick_scale   = 32'(tick_scale);
      cfg.giveup_limit = 24'(giveup_limit);
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < 9; k++) cfg.mount[s][k] = 18'(mount[s][k]);
      end
      return cfg;
    endfunction

    // A rotation about a random axis of up to 40 degrees, in Q2.16.
    function void random_mount(int s);
      real axis[3];
      real n;
      real ang;
      real c;
      real sn;
      real r[9];
      for (int i = 0; i < 3; i++) axis[i] = real'($urandom_range(2000)) / 1000.0 - 1.0;
      n = $sqrt(axis[0] * axis[0] + axis[1] * axis[1] + axis[2] * axis[2]) + 1e-9;
      for (int i = 0; i < 3; i++) axis[i] = axis[i] / n;
      ang = (real'($urandom_range(800)) / 10.0 - 40.0) * PI / 180.0;
      c = $cos(ang);
      sn = $sin(ang);
      r[0] = c + axis[0] * axis[0] * (1 - c);
      r[1] = axis[0] * axis[1] * (1 - c) - axis[2] * sn;
      r[2] = axis[0] * axis[2] * (1 - c) + axis[1] * sn;
      r[3] = axis[1] * axis[0] * (1 - c) + axis[2] * sn;
      r[4] = c + axis[1] * axis[1] * (1 - c);
      r[5] = axis[1] * axis[2] * (1 - c) - axis[0] * sn;
      r[6] = axis[2] * axis[0] * (1 - c) - axis[1] * sn;
      r[7] = axis[2] * axis[1] * (1 - c) + axis[0] * sn;
      r[8] = c + axis[2] * axis[2] * (1 - c);
      for (int k = 0; k < 9; k++)
      mount[s][k] = longint'($rtoi(r[k] * 65536.0 + (r[k] < 0 ? -0.5 : 0.5)));
    endfunction
  endclass

  // ONE SAMPLE AFTER INGRESS
  class ingress_sample;
    longint stamp;
    longint dt;
    longint rate      [2][3];  // exact, 20 fraction bits
    real    rate_real [2][3];  // double, from the raw sample
    bit     gap;
    bit     discarded;
    bit     first;
  endclass

  // INGRESS MODEL
  class ingress_model;
    imu_settings cfg;
    bit          have_prev;
    longint      prev_stamp;
    int          prev_count;

    function new(imu_settings cfg);
      this.cfg  = cfg;
      have_prev = 0;
    endfunction

    function void reset();
      have_prev = 0;
    endfunction

    function ingress_sample process(longint raw[3], int count, longint timebase);
      ingress_sample smp;
      longint d[3];
      wide_t acc;
      logic [63:0] stamp_u;
      logic [63:0] elapsed;
      bit          early;
      smp = new();
      stamp_u = 64'(timebase) - 64'(cfg.group_delay);
      early = ($unsigned(timebase) < $unsigned(cfg.group_delay));
      smp.stamp = longint'(stamp_u);
      for (int i = 0; i < 3; i++) d[i] = sat32(wide_t'(raw[i]) - wide_t'(cfg.bias[i]));
      for (int s = 0; s < 2; s++) begin
        for (int r = 0; r < 3; r++) begin
          acc = 0;
          smp.rate_real[s][r] = 0.0;
          for (int c = 0; c < 3; c++) begin
            acc += wide_t'(cfg.mount[s][3*r+c]) * wide_t'(d[c]);
            smp.rate_real[s][r] += real'(cfg.mount[s][3*r+c]) / 65536.0
                                 * real'(raw[c] - cfg.bias[c]) / 1048576.0;
          end
          smp.rate[s][r] = sat32((acc + (128'sd1 <<< 15)) >>> 16);
        end
      end
      smp.first = !have_prev;
      smp.discarded = 0;
      smp.gap = 0;
      smp.dt = 0;
      // Early samples and stamps not above the previous one (unsigned) are discarded.
      if (early || (have_prev && stamp_u <= 64'(prev_stamp))) begin
        smp.discarded = 1;
        return smp;
      end
      if (have_prev) begin
        elapsed = stamp_u - 64'(prev_stamp);
        smp.dt = (elapsed > 64'h7fff_ffff) ? 64'h7fff_ffff : longint'(elapsed);
        smp.gap = (count != ((prev_count + 1) % 65536))
               || (cfg.gap_limit != 0 && elapsed > 64'(cfg.gap_limit));
      end
      have_prev  = 1;
      prev_stamp = smp.stamp;
      prev_count = count;
      return smp;
    endfunction
  endclass

  // HISTORY ENTRY
  class hist_entry;
    longint stamp;
    int     pos;
    longint q     [2][4];  // exact Q2.30
  endclass

  typedef struct {
    bit before_oldest;
    bit after_newest;
    real q[4];
    bit interp;
    real norm;  // norm after one Newton step on the unnormalized answer
    bit extrapolated;
    bit span_limited;
    real bound;  // direction tolerance of an extrapolated answer, per component
    longint exact[4];  // integer rules with an exact reciprocal, extrapolated answers only
    bit exact_strict;  // neither the fraction nor the ratio reads the reciprocal
    longint span;
    longint interval;
    int lower_pos;
    bit clamped;  // a component of the span half angle was clamped
  } query_answer_t;

  // Norm that one Newton step q (3 - |q|^2) / 2 leaves from a given norm.
  function automatic real newton_norm(real q[4]);
    real n;
    n = qdot_real(q, q);
    return $sqrt(n) * (3.0 - n) / 2.0;
  endfunction

  // INTEGRATOR AND HISTORY MODEL
  class orient_model;
    imu_settings cfg;
    longint      q          [2] [4];  // exact integer state
    real         qd         [2] [4];  // double, first-order step as the design
    real         qx         [2] [4];  // double, exact rotation of each step
    hist_entry   hist       [$];
    bit          started;
    bit          wrapped;
    int          newest_pos;
    int          steps;

    function new(imu_settings cfg);
      this.cfg = cfg;
      reset();
    endfunction

    function void reset();
      started = 0;
      wrapped = 0;
      newest_pos = 0;
      steps = 0;
      hist.delete();
      for (int s = 0; s < 2; s++) begin
        for (int c = 0; c < 4; c++) begin
          q[s][c]  = (c == 0) ? Q_ONE : 0;
          qd[s][c] = (c == 0) ? 1.0 : 0.0;
          qx[s][c] = (c == 0) ? 1.0 : 0.0;
        end
      end
    endfunction

    function void step_exact(int s, longint rate[3], longint dt);
      wide_t p_full;
      wide_t hdt;
      wide_t h_full;
      longint h[4];
      longint p[4];
      wide_t acc[4];
      wide_t n;
      wide_t g;
      longint a[4];
      p_full = wide_t'(dt) * wide_t'(cfg.tick_scale & 64'h7fff_ffff);
      hdt = (p_full + (128'sd1 <<< 13)) >>> 14;
      if (hdt > 128'sd2147483647) hdt = 128'sd2147483647;
      h[0] = Q_ONE;
      for (int i = 0; i < 3; i++) begin
        h_full = (wide_t'(rate[i]) * hdt + (128'sd1 <<< 24)) >>> 25;
        if (h_full > (128'sd1 <<< 26)) h_full = 128'sd1 <<< 26;
        if (h_full < -(128'sd1 <<< 26)) h_full = -(128'sd1 <<< 26);
        h[i+1] = longint'(h_full);
      end
      a = q[s];
      acc[0] = wide_t'(a[0]) * h[0] - wide_t'(a[1]) * h[1] - wide_t'(a[2]) * h[2] - wide_t'(a[3]) * h[3];
      acc[1] = wide_t'(a[0]) * h[1] + wide_t'(a[1]) * h[0] + wide_t'(a[2]) * h[3] - wide_t'(a[3]) * h[2];
      acc[2] = wide_t'(a[0]) * h[2] - wide_t'(a[1]) * h[3] + wide_t'(a[2]) * h[0] + wide_t'(a[3]) * h[1];
      acc[3] = wide_t'(a[0]) * h[3] + wide_t'(a[1]) * h[2] - wide_t'(a[2]) * h[1] + wide_t'(a[3]) * h[0];
      for (int c = 0; c < 4; c++) p[c] = round30(acc[c]);
      n = 0;
      for (int c = 0; c < 4; c++) n += wide_t'(p[c]) * wide_t'(p[c]);
      g = ((128'sd3 <<< 60) - n + (128'sd1 <<< 30)) >>> 31;
      g = sat32(g);
      for (int c = 0; c < 4; c++) q[s][c] = round30(wide_t'(p[c]) * g);
    endfunction

    function void step_double(int s, real rate[3], longint dt);
      real dts;
      real b[4];
      real r[4];
      real ang;
      real n;
      dts  = real'(dt) * real'(cfg.tick_scale & 64'h7fff_ffff) / 281474976710656.0;
      b[0] = 1.0;
      for (int i = 0; i < 3; i++) b[i+1] = rate[i] * dts / 2.0;
      qmul_real(qd[s], b, r);
      qnorm_real(r);
      qd[s] = r;
      n = $sqrt(rate[0] * rate[0] + rate[1] * rate[1] + rate[2] * rate[2]);
      ang = n * dts / 2.0;
      b[0] = $cos(ang);
      for (int i = 0; i < 3; i++) b[i+1] = (n > 0.0) ? rate[i] / n * $sin(ang) : 0.0;
      qmul_real(qx[s], b, r);
      qnorm_real(r);
      qx[s] = r;
    endfunction

    // Apply one sample that the ingress passed on, then add its history entry.
    function void apply(ingress_sample smp);
      hist_entry e;
      int pos;
      if (smp.discarded) return;
      if (started) begin
        for (int s = 0; s < 2; s++) begin
          step_exact(s, smp.rate[s], smp.dt);
          step_double(s, smp.rate_real[s], smp.dt);
        end
        steps++;
      end
      pos = started ? (newest_pos + 1) % 512 : 0;
      if (started && pos == 0) wrapped = 1;
      if (wrapped && (pos % 16 == 0)) begin
        while (hist.size() > 0 && (hist[0].pos / 16) == (pos / 16)) void'(hist.pop_front());
      end
      e = new();
      e.stamp = smp.stamp;
      e.pos = pos;
      e.q = q;
      hist.push_back(e);
      newest_pos = pos;
      started = 1;
    endfunction

    function longint newest_stamp();
      return (hist.size() == 0) ? 0 : hist[$].stamp;
    endfunction

    function query_answer_t query(int s, longint time_stamp, longint horizon);
      query_answer_t ans;
      logic [63:0] t;
      longint span;
      longint offset;
      logic [63:0] time_u;
      logic [63:0] horizon_u;
      int lo;
      int hi;
      real qa[4];
      real qb[4];
      real f;
      time_u = time_stamp;
      horizon_u = horizon;
      t = (time_u > horizon_u) ? horizon_u : time_u;
      ans.before_oldest = 0;
      ans.after_newest = 0;
      ans.interp = 0;
      if (hist.size() == 0) begin
        ans.after_newest = 1;
        ans.q = '{1.0, 0.0, 0.0, 0.0};
        ans.norm = 1.0;
        return ans;
      end
      if (t < $unsigned(hist[0].stamp)) begin
        ans.before_oldest = 1;
        lanes_to_real(hist[0].q[s], ans.q);
        ans.norm = newton_norm(ans.q);
        qnorm_real(ans.q);
        return ans;
      end
      if (t >= $unsigned(hist[$].stamp)) begin
        ans.after_newest = (t > $unsigned(hist[$].stamp));
        lanes_to_real(hist[$].q[s], ans.q);
        ans.norm = newton_norm(ans.q);
        qnorm_real(ans.q);
        return ans;
      end
      lo = 0;
      hi = hist.size() - 1;
      while (hi - lo > 1) begin
        int mid;
        mid = (lo + hi) / 2;
        if ($unsigned(hist[mid].stamp) <= t) lo = mid;
        else hi = mid;
      end
      lanes_to_real(hist[lo].q[s], qa);
      lanes_to_real(hist[lo+1].q[s], qb);
      // an interval past 2^31 - 1 ticks is read as that long, with f at most one
      span   = hist[lo+1].stamp - hist[lo].stamp;
      offset = longint'(t - $unsigned(hist[lo].stamp));
      if (span > 64'sh7fff_ffff) span = 64'sh7fff_ffff;
      if (offset > 64'sh7fff_ffff) offset = 64'sh7fff_ffff;
      f = real'(offset) / real'(span);
      if (f > 1.0) f = 1.0;
      for (int c = 0; c < 4; c++) ans.q[c] = qa[c] + f * (qb[c] - qa[c]);
      ans.norm = newton_norm(ans.q);
      qnorm_real(ans.q);
      ans.interp = 1;
      return ans;
    endfunction

    // A request with the late-latch fields. Extrapolated when extrapolate is set, give_up
    // clear, t > h and t_old <= h < t_new; every other request is a plain query.
    function query_answer_t query_ll(int s, longint time_stamp, longint horizon, bit extrapolate,
                                     bit give_up, longint span_limit);
      query_answer_t ans;
      logic [63:0] t;
      logic [63:0] h;
      logic [63:0] past;
      int lo;
      int hi;
      int e;
      longint x;
      longint off;
      longint f;
      longint mant;
      longint ratio;
      longint qe[4];
      longint qn[4];
      longint l[4];
      longint qh[4];
      longint a[4];
      longint d[4];
      longint v[4];
      longint p[4];
      wide_t acc[4];
      real qe_r[4];
      real qn_r[4];
      real lr[4];
      real ca[4];
      real c_r[4];
      real step[4];
      real pr[4];
      real qh_dir[4];
      real qh_norm;
      real ratio_r;
      t = time_stamp;
      h = horizon;
      ans = query(s, time_stamp, horizon);
      ans.extrapolated = 0;
      ans.span_limited = 0;
      ans.bound = 0.0;
      ans.exact = '{0, 0, 0, 0};
      ans.exact_strict = 0;
      ans.span = 0;
      ans.interval = 0;
      ans.lower_pos = -1;
      ans.clamped = 0;
      if (!extrapolate || give_up || !(t > h) || hist.size() == 0) return ans;
      if (h < $unsigned(hist[0].stamp) || h >= $unsigned(hist[$].stamp)) return ans;

      // interval of the horizon
      lo = 0;
      hi = hist.size() - 1;
      while (hi - lo > 1) begin
        int mid;
        mid = (lo + hi) / 2;
        if ($unsigned(hist[mid].stamp) <= h) lo = mid;
        else hi = mid;
      end
      qe  = hist[lo].q[s];
      qn  = hist[lo+1].q[s];
      x   = hist[lo+1].stamp - hist[lo].stamp;
      off = longint'(h - $unsigned(hist[lo].stamp));
      if (x > 64'sh7fff_ffff) x = 64'sh7fff_ffff;
      if (off > 64'sh7fff_ffff) off = 64'sh7fff_ffff;
      past = t - h;
      ans.span_limited = (past > 64'(span_limit));
      ans.span = ans.span_limited ? span_limit : longint'(past);
      ans.interval = x;
      ans.lower_pos = hist[lo].pos;
      ans.extrapolated = 1;
      ans.before_oldest = 0;
      ans.after_newest = 0;

      // integer rules, with the reciprocal exact and truncated: 1 / x = mant 2^-(31 + e)
      f = (off << 30) / x;
      if (f > Q_ONE) f = Q_ONE;
      for (int c = 0; c < 4; c++) begin
        l[c] = round30((wide_t'(qe[c]) <<< 30) + wide_t'(f) * (wide_t'(qn[c]) - wide_t'(qe[c])));
      end
      newton_exact(l, qh);
      a[0] = qe[0];
      for (int c = 1; c < 4; c++) a[c] = (qe[c] == -64'sd2147483648) ? 64'sd2147483647 : -qe[c];
      qmul_wide(a, qn, acc);
      for (int c = 1; c < 4; c++) d[c] = round30(acc[c]);
      e = 0;
      while ((64'sd1 << (e + 1)) <= x) e++;
      mant  = longint'((wide_t'(1) <<< (31 + e)) / wide_t'(x));
      ratio = (ans.span * (mant >> 1)) >> 24;
      v[0]  = Q_ONE;
      for (int c = 1; c < 4; c++) begin
        wide_t w;
        w = (wide_t'(d[c]) * wide_t'(ratio)) >>> (e + 6);
        if (w > (128'sd1 <<< 26)) begin
          w = 128'sd1 <<< 26;
          ans.clamped = 1;
        end
        if (w < -(128'sd1 <<< 26)) begin
          w = -(128'sd1 <<< 26);
          ans.clamped = 1;
        end
        v[c] = longint'(w);
      end
      qmul_wide(qh, v, acc);
      for (int c = 0; c < 4; c++) p[c] = round30(acc[c]);
      newton_exact(p, ans.exact);
      ans.exact_strict = (off == 0) && (ans.span == 0);

      // real arithmetic on the same two entries
      lanes_to_real(qe, qe_r);
      lanes_to_real(qn, qn_r);
      for (int c = 0; c < 4; c++) lr[c] = qe_r[c] + real'(off) / real'(x) * (qn_r[c] - qe_r[c]);
      qh_norm = newton_norm(lr);
      qh_dir  = lr;
      qnorm_real(qh_dir);
      qconj_real(qe_r, ca);
      qmul_real(ca, qn_r, c_r);
      ratio_r = real'(ans.span) / real'(x);
      step[0] = 1.0;
      for (int c = 1; c < 4; c++) begin
        step[c] = c_r[c] * ratio_r;
        if (step[c] > 0.0625) step[c] = 0.0625;
        if (step[c] < -0.0625) step[c] = -0.0625;
      end
      qmul_real(qh_dir, step, pr);
      for (int c = 0; c < 4; c++) pr[c] = pr[c] * qh_norm;
      ans.norm = newton_norm(pr);
      ans.q = pr;
      qnorm_real(ans.q);
      ans.bound = 1.0 / 67108864.0 + (2.0 + ratio_r) / 536870912.0;
      return ans;
    endfunction
  endclass

  // HAND SHAKE AND PANS
  // Body rates in the camera frame of source 0, in rad/s, by sample index at 8 kHz.
  class motion_trace;
    real shake_amp[3][3];
    real shake_freq[3][3];
    real shake_phase[3][3];
    real pan_start[4];
    real pan_len[4];
    real pan_rate[4][3];

    function new();
      for (int a = 0; a < 3; a++) begin
        for (int k = 0; k < 3; k++) begin
          shake_freq[a][k] = 2.0 + real'($urandom_range(1000)) / 100.0;
          // sub-degree angle amplitude, so the rate amplitude is 2 pi f times it
          shake_amp[a][k] = (0.05 + real'($urandom_range(250)) / 1000.0) * PI / 180.0 * 2.0 * PI *
              shake_freq[a][k];
          shake_phase[a][k] = real'($urandom_range(6283)) / 1000.0;
        end
      end
      for (int p = 0; p < 4; p++) begin
        pan_start[p] = 0.5 + 2.0 * p + real'($urandom_range(500)) / 1000.0;
        pan_len[p]   = 0.6 + real'($urandom_range(800)) / 1000.0;
        for (int a = 0; a < 3; a++) pan_rate[p][a] = 0.0;
        // mostly yaw and pitch pans, up to 2 rad/s, with a little roll
        pan_rate[p][p%2==0?1 : 0] = (p < 2 ? 1.0 : -1.0) *
            (1.0 + real'($urandom_range(1000)) / 1000.0);
        pan_rate[p][2] = real'($urandom_range(200)) / 1000.0 - 0.1;
      end
    endfunction

    function void rate_at(real t, output real w[3]);
      real u;
      for (int a = 0; a < 3; a++) begin
        w[a] = 0.0;
        for (int k = 0; k < 3; k++) begin
          w[a] += shake_amp[a][k] * $sin(2.0 * PI * shake_freq[a][k] * t + shake_phase[a][k]);
        end
      end
      for (int p = 0; p < 4; p++) begin
        if (t >= pan_start[p] && t < pan_start[p] + pan_len[p]) begin
          u = (t - pan_start[p]) / pan_len[p];
          for (int a = 0; a < 3; a++) w[a] += pan_rate[p][a] * 0.5 * (1.0 - $cos(2.0 * PI * u));
        end
      end
    endfunction
  endclass

endpackage
