// Testbench of the IMU ingress and the orientation unit together.
module tb_orient;

  import kv_pkg::*;
  import orient_tb_pkg::*;
  import tb_unit_pkg::*;

  localparam int Q_LAT = 56;
  localparam longint TICKS_PER_CYCLE = 350;
  localparam real LL_INT_TOL = 8.0;  // units of 2^-30 from the integer rules with an exact reciprocal
  localparam longint LL_LIMIT = 7200000;  // 20 ms

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic                         imu_tvalid;
  logic                         imu_tready;
  logic        [IMU_DATA_W-1:0] imu_tdata;
  logic        [   STAMP_W-1:0] timebase;
  imu_cfg_t                     imu_cfg;
  logic                         sample_valid;
  imu_sample_t                  sample;
  logic                         gap_event;
  logic                         q_valid      [ NUM_QPORTS];
  logic                         q_ready      [ NUM_QPORTS];
  orient_req_t                  q_req        [ NUM_QPORTS];
  logic                         r_valid      [ NUM_QPORTS];
  orient_rsp_t                  r_rsp        [ NUM_QPORTS];
  logic        [   STAMP_W-1:0] newest_stamp [NUM_SOURCES];
  logic                         query_early;
  logic                         query_late;
  logic                         query_span;

  kv_imu_ingress u_imu_ingress (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tvalid      (imu_tvalid),
      .o_tready      (imu_tready),
      .i_tdata       (imu_tdata),
      .i_timebase    (timebase),
      .i_imu_cfg     (imu_cfg),
      .o_sample_valid(sample_valid),
      .o_sample      (sample),
      .o_gap_event   (gap_event)
  );

  kv_orient u_orient (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_imu_cfg     (imu_cfg),
      .i_sample_valid(sample_valid),
      .i_sample      (sample),
      .i_q_valid     (q_valid),
      .o_q_ready     (q_ready),
      .i_q_req       (q_req),
      .o_r_valid     (r_valid),
      .o_r_rsp       (r_rsp),
      .o_newest_stamp(newest_stamp),
      .o_query_early (query_early),
      .o_query_late  (query_late),
      .o_query_span  (query_span)
  );

  // TEST STATE
  string test_name;
  string test_mode;
  int num_samples;
  longint cycle;
  longint watchdog_limit;
  tb_tally tally = new();
  imu_settings settings;
  ingress_model ingress;
  orient_model model;
  motion_trace motion;
  ingress_sample pending[$];
  ingress_sample out_expect[$];
  int sent;
  int gaps_expected;
  int gaps_seen;
  int early_seen;
  int late_seen;
  int early_expected;
  int late_expected;
  real worst_err_deg;
  real worst_exact_lsb;
  real worst_query_lsb;
  bit query_enable;
  int query_rate;  // percent of cycles a port raises a request
  int skip_every;  // counter skip every N samples, 0 for none
  int hold_every;
  int fast_at;  // sample index that turns at 5 rad/s per axis, -1 for none
  real           force_rate = 0.0;  // rate of every axis for the next sample  // long stamp gap every N samples, 0 for none
  int dump_fd;
  int answers_fd;  // every answer, to compare two builds
  longint tb_offset;  // timebase jump applied by the gap test
  int ll_rate;  // percent of random requests with extrapolate set
  int span_seen;
  int span_expected;
  real worst_ll_bound;  // extrapolated direction error over its bound
  real worst_ll_int;
  int ll_count[string];  // extrapolated answers checked, by kind
  int directed_tag;
  orient_rsp_t directed_rsp[int];  // answers of directed requests, by tag
  longint tick_step = TICKS_PER_CYCLE;
  longint first_entry_stamp = -1;  // stamp of the first history entry after reset

  typedef struct {
    longint        cycle;
    int            tag;
    query_answer_t ans;
    bit            give_up;
    bit            probe;
    bit            directed;
    longint        span_limit;
    int            source;
    longint        exact[4];
    real           qd[4];
    real           qx[4];
  } expect_t;

  logic    q_ready_seen [NUM_QPORTS];
  bit      probe_hold   [NUM_QPORTS];
  bit      probe_mark   [NUM_QPORTS];
  bit      directed_mark[NUM_QPORTS];
  bit      probe_owner  [NUM_QPORTS];  // the probe drives the port
  int      grant_port;
  int      stall_run;
  real     probe_got    [         2]                               [4];
  real     probe_qd     [         2]                               [4];
  real     probe_qx     [         2]                               [4];

  expect_t expect_q     [NUM_QPORTS]                               [$];

  function automatic void check(bit ok, string what);
    tally.check(ok, $sformatf("%s: cycle %0d: %s", test_name, cycle, what));
  endfunction

  // CYCLE COUNT, TIMEBASE AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    timebase <= timebase + STAMP_W'(tick_step);
    if (cycle > watchdog_limit) begin
      $fatal(1, "%s: watchdog expired after %0d cycles", test_name, cycle);
    end
  end

  // IMU DRIVER
  task automatic send_sample(int index, int count);
    real w[3];
    longint raw[3];
    motion.rate_at(real'(index) / 8000.0, w);
    if (force_rate != 0.0) begin
      w = '{force_rate, -force_rate, force_rate};
      force_rate = 0.0;
    end
    for (int i = 0; i < 3; i++) begin
      raw[i] = longint'($rtoi(w[i] * 1048576.0)) + settings.bias[i];
      imu_tdata[i*32+:32] = 32'(raw[i]);
    end
    imu_tdata[111:96]  = 16'(count);
    imu_tdata[127:112] = 16'($urandom);
    @(negedge clk);
    imu_tvalid = 1'b1;
    do @(posedge clk); while (!imu_tready);
    @(negedge clk);
    imu_tvalid = 1'b0;
  endtask

  // ACCEPT MONITOR: the model sees each beat with the timebase of its acceptance.
  always @(posedge clk) begin
    if (rst_n && imu_tvalid && imu_tready) begin
      longint raw[3];
      ingress_sample smp;
      for (int i = 0; i < 3; i++) raw[i] = longint'($signed(imu_tdata[i*32+:32]));
      smp = ingress.process(raw, int'(imu_tdata[111:96]), longint'(timebase));
      if (smp.gap || smp.discarded) gaps_expected++;
      if (!smp.discarded) begin
        pending.push_back(smp);
        out_expect.push_back(smp);
      end
      if (dump_fd != 0 && !smp.discarded) begin
        $fdisplay(dump_fd, "S %0d %0d %.17e %.17e %.17e %.17e %.17e %.17e", smp.stamp, smp.dt,
                  smp.rate_real[0][0], smp.rate_real[0][1], smp.rate_real[0][2],
                  smp.rate_real[1][0], smp.rate_real[1][1], smp.rate_real[1][2]);
      end
    end
  end

  // INGRESS OUTPUT CHECK

  always @(posedge clk) begin
    if (rst_n && gap_event) gaps_seen++;
    if (rst_n && sample_valid) begin
      ingress_sample e;
      bit ok;
      if (out_expect.size() == 0) begin
        check(0, "ingress produced a sample nobody sent");
      end else begin
        e  = out_expect.pop_front();
        ok = (sample.stamp == 64'(e.stamp)) && (sample.dt == 32'(e.dt)) && (sample.gap == e.gap);
        for (int s = 0; s < 2; s++) begin
          for (int r = 0; r < 3; r++) ok &= (sample.rate[s][r] == 32'(e.rate[s][r]));
        end
        check(ok, $sformatf(
              "ingress sample: stamp %0d dt %0d gap %0b, expected %0d %0d %0b",
              sample.stamp,
              sample.dt,
              sample.gap,
              e.stamp,
              e.dt,
              e.gap
              ));
      end
    end
  end

  // QUERY DRIVERS
  for (genvar p = 0; p < NUM_QPORTS; p++) begin : g_port
    initial begin
      q_valid[p] = 1'b0;
      q_req[p]   = '0;
      wait (rst_n);
      forever begin
        @(posedge clk);
        #1;
        if (q_valid[p] && q_ready_seen[p] && !probe_owner[p]) q_valid[p] = 1'b0;
        if (!probe_hold[p] && !q_valid[p] && query_enable && ($urandom_range(
                99
            ) < query_rate)) begin
          q_req[p]   = random_request();
          q_valid[p] = 1'b1;
        end
      end
    end
  end

  function automatic orient_req_t random_request();
    orient_req_t req;
    longint lo;
    longint hi;
    longint span;
    req = '0;
    lo = (model.hist.size() > 0) ? model.hist[0].stamp : 0;
    hi = model.newest_stamp();
    span = hi - lo + 200000;
    req.source = SOURCE_W'($urandom_range(1));
    req.tag = QTAG_W'($urandom);
    req.time_stamp = 64'(lo - 100000 + longint'($urandom_range(32'(span))));
    unique case ($urandom_range(
        3
    ))
      0: req.horizon = req.time_stamp + 64'($urandom_range(1000));
      1: req.horizon = req.time_stamp - 64'($urandom_range(50000));
      2: req.horizon = 64'(hi);
      default: req.horizon = 64'(lo + longint'($urandom_range(32'(span))));
    endcase
    if ($urandom_range(9) == 0 && model.hist.size() > 0) begin
      req.time_stamp = 64'(model.hist[$urandom_range(model.hist.size()-1)].stamp);
      req.horizon = req.time_stamp;
    end
    req.give_up = ($urandom_range(7) == 0);
    // Late-latch requests draw nothing when ll_rate is zero, so the plain tests keep their stimulus.
    if (ll_rate != 0 && $urandom_range(99) < ll_rate) begin
      longint past;
      req.extrapolate = 1'b1;
      unique case ($urandom_range(
          3
      ))
        0: req.span_limit = '0;
        1: req.span_limit = LL_SPAN_W'($urandom_range(100000));
        2: req.span_limit = LL_SPAN_W'(LL_LIMIT);
        default: req.span_limit = '1;
      endcase
      unique case ($urandom_range(
          4
      ))
        0: begin
          if (model.hist.size() > 0) begin
            req.horizon = 64'(model.hist[$urandom_range(model.hist.size()-1)].stamp);
          end
        end
        1: req.horizon = 64'(hi - longint'($urandom_range(300000)));
        2: req.horizon = 64'(lo - 100000 + longint'($urandom_range(32'(span))));
        3: req.horizon = 64'(hi + longint'($urandom_range(50000)));
        default: begin
        end
      endcase
      unique case ($urandom_range(
          5
      ))
        0: past = 0;
        1: past = -longint'($urandom_range(5000));
        2: past = longint'(req.span_limit);
        3: past = longint'(req.span_limit) + 1;
        4: past = longint'($urandom_range(32'(1 << 25)));
        default: past = 64'sd1 << (24 + $urandom_range(30));
      endcase
      req.time_stamp = req.horizon + 64'(past);
    end
    // Stamps near zero would put times below zero, which the model reads signed.
    if (longint'(req.time_stamp) < 0) req.time_stamp = '0;
    if (longint'(req.horizon) < 0) req.horizon = '0;
    return req;
  endfunction

  // DIRECTED LATE-LATCH REQUESTS
  function automatic orient_req_t ll_req(int source, longint time_stamp, longint horizon,
                                         longint span_limit, bit give_up);
    orient_req_t req;
    req             = '0;
    req.source      = SOURCE_W'(source);
    req.time_stamp  = 64'(time_stamp);
    req.horizon     = 64'(horizon);
    req.give_up     = give_up;
    req.extrapolate = 1'b1;
    req.span_limit  = LL_SPAN_W'(span_limit);
    req.tag         = QTAG_W'(directed_tag);
    directed_tag    = (directed_tag + 1) % 256;
    return req;
  endfunction

  // Random traffic is held off a port while directed requests use it.
  task automatic own_port(int p);
    probe_hold[p] = 1'b1;
    while (q_valid[p]) @(posedge clk);
    #1;
    probe_owner[p] = 1'b1;
  endtask

  task automatic release_port(int p);
    probe_owner[p] = 1'b0;
    probe_hold[p]  = 1'b0;
  endtask

  task automatic directed_request(orient_req_t req);
    directed_rsp.delete(int'(req.tag));
    directed_mark[1] = 1'b1;
    force_request(1, req);
    directed_mark[1] = 1'b0;
  endtask

  // The span rules on the interval that starts at history index idx, on both sources.
  task automatic span_cases(int idx);
    longint te;
    longint tn;
    longint h;
    te = model.hist[idx].stamp;
    tn = model.hist[idx+1].stamp;
    h  = te + (tn - te) / 3;
    for (int s = 0; s < 2; s++) begin
      directed_request(ll_req(s, h, h, LL_LIMIT, 0));
      directed_request(ll_req(s, h - 7, h, LL_LIMIT, 0));
      directed_request(ll_req(s, h + 1000, h, 0, 0));
      directed_request(ll_req(s, h + LL_LIMIT / 3, h, LL_LIMIT, 0));
      directed_request(ll_req(s, h + LL_LIMIT, h, LL_LIMIT, 0));
      directed_request(ll_req(s, h + LL_LIMIT + 1, h, LL_LIMIT, 0));
      directed_request(ll_req(s, h + (64'sd1 <<< 33), h, LL_LIMIT, 0));
      directed_request(ll_req(s, h + (64'sd1 <<< 24) + 5, h, (64'sd1 <<< 24) - 1, 0));
      directed_request(ll_req(s, h + 5000, h, LL_LIMIT, 1));
      directed_request(ll_req(s, te + LL_LIMIT / 2, te, LL_LIMIT, 0));
      directed_request(ll_req(s, te + 1000, te, 0, 0));
      directed_request(ll_req(s, tn - 1 + LL_LIMIT / 4, tn - 1, LL_LIMIT, 0));
    end
  endtask

  // Horizons at and outside the ends of the history.
  task automatic edge_cases();
    longint t_old;
    longint t_new;
    t_old = model.hist[0].stamp;
    t_new = model.newest_stamp();
    directed_request(ll_req(0, t_old + 500000, t_old, LL_LIMIT, 0));
    directed_request(ll_req(1, t_old + 500000, t_old - 5, LL_LIMIT, 0));
    directed_request(ll_req(0, t_new + 1000, t_new, LL_LIMIT, 0));
    directed_request(ll_req(1, t_new + 9000, t_new + 10, LL_LIMIT, 0));
  endtask

  function automatic int widest_interval();
    int best;
    best = 0;
    for (int k = 1; k + 1 < model.hist.size(); k++) begin
      if (model.hist[k+1].stamp - model.hist[k].stamp > model.hist[best+1].stamp - model.hist[best].stamp) begin
        best = k;
      end
    end
    return best;
  endfunction

  // The interval that turns fastest per tick, where a long span meets the clamp.
  function automatic int fastest_interval();
    int  best;
    real best_rate;
    best = 0;
    best_rate = 0.0;
    for (int k = 0; k + 1 < model.hist.size(); k++) begin
      real turn;
      turn = 0.0;
      for (int c = 0; c < 4; c++) begin
        real d;
        d = real'(model.hist[k+1].q[0][c] - model.hist[k].q[0][c]);
        turn += d * d;
      end
      turn = $sqrt(turn) / real'(model.hist[k+1].stamp - model.hist[k].stamp);
      if (turn > best_rate) begin
        best_rate = turn;
        best = k;
      end
    end
    return best;
  endfunction

  function automatic int wrap_interval();
    for (int k = 0; k + 1 < model.hist.size(); k++) begin
      if (model.hist[k].pos == 511) return k;
    end
    return -1;
  endfunction

  // HISTORY SYNC: the model adds an entry when the newest stamp moves. It runs
  // ahead of the query monitor in the same clock edge.
  longint last_newest;

  task automatic sync_history();
    if (!rst_n) begin
      last_newest = 0;
    end else if (newest_stamp[0] != 64'(last_newest)) begin
      if (pending.size() == 0) begin
        check(0, "history grew without a sample");
      end else begin
        ingress_sample smp;
        smp = pending.pop_front();
        if (model.hist.size() == 0) first_entry_stamp = smp.stamp;
        model.apply(smp);
        check(newest_stamp[0] == 64'(smp.stamp) && newest_stamp[1] == 64'(smp.stamp), $sformatf(
              "newest stamp %0d, expected %0d", newest_stamp[0], smp.stamp));
      end
      last_newest = longint'(newest_stamp[0]);
    end
  endtask

  // QUERY MONITOR AND CHECKER
  always @(posedge clk) begin
    sync_history();
    for (int p = 0; p < NUM_QPORTS; p++) q_ready_seen[p] = rst_n && q_valid[p] && q_ready[p];
    if (!rst_n) begin
      grant_port = 1;
      stall_run  = 0;
    end else begin
      // one acceptance per cycle, only the port holding the grant is ready,
      // and the grant passes to a waiting port once the holder is accepted or idle
      check(!(q_ready_seen[0] && q_ready_seen[1]), "two queries accepted in one cycle");
      check(!q_ready[1-grant_port], $sformatf("port %0d ready without the grant", 1 - grant_port));
      if (q_valid[1-grant_port] && (q_ready_seen[grant_port] || !q_valid[grant_port])) begin
        grant_port = 1 - grant_port;
      end
      // a waiting request is refused for at most 16 cycles in a row
      if ((q_valid[0] || q_valid[1]) && !q_ready_seen[0] && !q_ready_seen[1]) begin
        stall_run++;
        check(stall_run <= 16, $sformatf("requests refused for %0d cycles", stall_run));
      end else begin
        stall_run = 0;
      end
    end
    if (rst_n) begin
      for (int p = 0; p < NUM_QPORTS; p++) begin
        if (q_valid[p] && q_ready[p]) begin
          expect_t e;
          e.cycle = cycle;
          e.tag = int'(q_req[p].tag);
          e.give_up = q_req[p].give_up;
          e.probe = probe_mark[p];
          e.directed = directed_mark[p];
          e.span_limit = longint'(q_req[p].span_limit);
          e.source = int'(q_req[p].source);
          if (e.probe && model.hist.size() > 0) begin
            e.exact = model.hist[$].q[e.source];
            e.qd = model.qd[e.source];
            e.qx = model.qx[e.source];
          end
          e.ans = model.query_ll(
            int'(q_req[p].source),
            longint'(q_req[p].time_stamp),
            longint'(q_req[p].horizon),
            q_req[p].extrapolate,
            q_req[p].give_up,
            longint'(q_req[p].span_limit)
          );
          if (e.ans.before_oldest) early_expected++;
          if (e.give_up) late_expected++;
          if (e.ans.span_limited) span_expected++;
          expect_q[p].push_back(e);
        end
        if (r_valid[p]) begin
          expect_t e;
          real lsb;
          if (expect_q[p].size() == 0) begin
            check(0, $sformatf("port %0d answered with nothing outstanding", p));
          end else begin
            e = expect_q[p].pop_front();
            check(cycle == e.cycle + Q_LAT, $sformatf(
                  "port %0d answer after %0d cycles", p, cycle - e.cycle));
            check(int'(r_rsp[p].tag) == e.tag, $sformatf(
                  "port %0d tag %0d, expected %0d", p, r_rsp[p].tag, e.tag));
            check(
                r_rsp[p].before_oldest == e.ans.before_oldest
                  && r_rsp[p].after_newest == e.ans.after_newest
                  && r_rsp[p].extrapolated == e.ans.extrapolated
                  && r_rsp[p].span_limited == e.ans.span_limited,
                $sformatf(
                "port %0d flags %0b%0b%0b%0b, expected %0b%0b%0b%0b",
                p,
                r_rsp[p].before_oldest,
                r_rsp[p].after_newest,
                r_rsp[p].extrapolated,
                r_rsp[p].span_limited,
                e.ans.before_oldest,
                e.ans.after_newest,
                e.ans.extrapolated,
                e.ans.span_limited
                ));
            if (e.directed) directed_rsp[e.tag] = r_rsp[p];
            if (answers_fd != 0) begin
              $fdisplay(answers_fd, "A %0d %0d %0d %0d %0d %0d %0d %0b %0b", e.cycle, p, e.tag,
                        r_rsp[p].q.w, r_rsp[p].q.x, r_rsp[p].q.y, r_rsp[p].q.z,
                        r_rsp[p].before_oldest, r_rsp[p].after_newest);
            end
            // direction against the normalized nlerp, norm against one Newton step
            begin
              real got[4];
              real norm_got;
              quat_to_real(r_rsp[p].q, got);
              norm_got = $sqrt(qdot_real(got, got));
              for (int c = 0; c < 4; c++) got[c] = got[c] / norm_got;
              lsb = 0.0;
              for (int c = 0; c < 4; c++) begin
                real d;
                d = (got[c] - e.ans.q[c]) * 1073741824.0;
                if (d < 0.0) d = -d;
                if (d > lsb) lsb = d;
              end
              if (!e.ans.extrapolated) begin
                if (lsb > worst_query_lsb) worst_query_lsb = lsb;
                check(lsb <= 16.0, $sformatf(
                      "port %0d answer direction off by %.1f units of 2^-30", p, lsb));
                check(
                    (norm_got - e.ans.norm) * 1073741824.0 <= 8.0
                      && (e.ans.norm - norm_got) * 1073741824.0 <= 8.0,
                    $sformatf("port %0d answer norm %.10f, expected %.10f", p, norm_got, e.ans.norm
                    ));
              end else begin
                real bound_lsb;
                real int_lsb;
                bound_lsb = e.ans.bound * 1073741824.0;
                if (lsb / bound_lsb > worst_ll_bound) worst_ll_bound = lsb / bound_lsb;
                check(lsb <= bound_lsb, $sformatf(
                      "port %0d extrapolated direction off by %.1f units of 2^-30, bound %.1f (span %0d, interval %0d)",
                      p,
                      lsb,
                      bound_lsb,
                      e.ans.span,
                      e.ans.interval
                      ));
                check(
                    (norm_got - e.ans.norm) * 1073741824.0 <= 16.0
                      && (e.ans.norm - norm_got) * 1073741824.0 <= 16.0,
                    $sformatf(
                    "port %0d extrapolated norm %.10f, expected %.10f", p, norm_got, e.ans.norm));
                int_lsb = 0.0;
                begin
                  longint got_i[4];
                  got_i[0] = longint'(r_rsp[p].q.w);
                  got_i[1] = longint'(r_rsp[p].q.x);
                  got_i[2] = longint'(r_rsp[p].q.y);
                  got_i[3] = longint'(r_rsp[p].q.z);
                  for (int c = 0; c < 4; c++) begin
                    real d;
                    d = real'(got_i[c] - e.ans.exact[c]);
                    if (d < 0.0) d = -d;
                    if (d > int_lsb) int_lsb = d;
                  end
                end
                if (int_lsb > worst_ll_int) worst_ll_int = int_lsb;
                if (e.ans.exact_strict) begin
                  check(int_lsb == 0.0, $sformatf(
                        "port %0d extrapolated answer %.0f units of 2^-30 from the integer rules",
                        p,
                        int_lsb
                        ));
                end else begin
                  check(int_lsb <= LL_INT_TOL, $sformatf(
                        "port %0d extrapolated answer %.0f units of 2^-30 from the integer rules",
                        p,
                        int_lsb
                        ));
                end
                ll_count["extrapolated"]++;
                if (e.ans.span_limited) ll_count["limited"]++;
                if (!e.ans.span_limited && e.ans.span != 0 && e.ans.span == longint'(e.span_limit))
                  ll_count["at limit"]++;
                if (e.ans.span == 0) ll_count["zero span"]++;
                if (e.ans.exact_strict) ll_count["exact"]++;
                if (e.ans.lower_pos == 511) ll_count["wrap"]++;
                if (e.ans.interval > 1000000) ll_count["gap"]++;
                if (e.ans.clamped) ll_count["clamped"]++;
              end
            end
            if (e.probe) begin
              real exact[4];
              real got  [4];
              real err;
              lanes_to_real(e.exact, exact);
              lsb = qdiff_lsb(r_rsp[p].q, exact);
              if (lsb > worst_exact_lsb) worst_exact_lsb = lsb;
              check(lsb <= 2.0, $sformatf(
                    "source %0d integration differs by %.1f units of 2^-30", e.source, lsb));
              quat_to_real(r_rsp[p].q, got);
              err = qangle_deg(got, e.qd);
              if (err > worst_err_deg) worst_err_deg = err;
              probe_got[e.source] = got;
              probe_qd[e.source]  = e.qd;
              probe_qx[e.source]  = e.qx;
            end
          end
        end
      end
      if (query_early) early_seen++;
      if (query_late) late_seen++;
      if (query_span) span_seen++;
      check(
          query_span == ((r_valid[0] && r_rsp[0].span_limited) || (r_valid[1] && r_rsp[1].span_limited)),
          "span pulse without a limited answer, or a limited answer without one");
    end
  end

  // EXACT INTEGRATION AND ACCURACY PROBE
  // A query at the newest stamp returns the newest entry, which the exact
  // model reproduces bit for bit, and the double integration gives the accuracy.
  task automatic probe_newest();
    orient_req_t req;
    req = '0;
    probe_hold[1] = 1'b1;
    while (q_valid[1]) @(posedge clk);
    #1;
    probe_owner[1] = 1'b1;
    for (int s = 0; s < 2; s++) begin
      req = '0;
      req.time_stamp = newest_stamp[0];
      req.horizon = newest_stamp[0];
      req.source = SOURCE_W'(s);
      req.tag = 8'(200 + s);
      probe_mark[1] = 1'b1;
      force_request(1, req);
      probe_mark[1] = 1'b0;
    end
    probe_owner[1] = 1'b0;
    probe_hold[1]  = 1'b0;
    repeat (Q_LAT + 1) @(posedge clk);
  endtask

  task automatic force_request(int p, orient_req_t req);
    q_req[p]   = req;
    q_valid[p] = 1'b1;
    do @(posedge clk); while (!q_ready[p]);
    #1;
    q_valid[p] = 1'b0;
  endtask

  // TEST BODY
  task automatic configure();
    settings = new();
    settings.tick_scale = 781875;  // 2^48 / 360 MHz
    settings.giveup_limit = 1000;
    for (int i = 0; i < 3; i++) settings.bias[i] = longint'($urandom_range(20000)) - 10000;
    settings.group_delay = longint'($urandom_range(200000));
    settings.gap_limit   = 60000 * 2;
    settings.random_mount(0);
    settings.random_mount(1);
    imu_cfg = settings.pack();
    ingress = new(settings);
    model   = new(settings);
  endtask

  task automatic run_samples(int count, int first_index);
    int sample_count;
    sample_count = first_index;
    for (int k = 0; k < count; k++) begin
      int spacing;
      if (skip_every != 0 && k % skip_every == skip_every - 1) begin
        sample_count += 1 + $urandom_range(4);
      end
      // once in a run the IMU stops for 0.11 s, then for 8 s, so that one step
      // meets the half-angle clamp and one the saturation of the interval
      if (hold_every != 0 && k == 3 * hold_every + 7) begin
        timebase   = timebase + STAMP_W'(40000000);
        force_rate = 3.0;
      end
      if (hold_every != 0 && k == 5 * hold_every + 7) begin
        timebase   = timebase + STAMP_W'(64'd2900000000);
        force_rate = 1.5;
      end
      if (k == fast_at) force_rate = 5.0;
      if (hold_every != 0 && k % hold_every == hold_every - 1) begin
        timebase = timebase + STAMP_W'(200000 + $urandom_range(2000000));
      end
      send_sample(first_index + k, sample_count % 65536);
      sample_count++;
      sent++;
      spacing = 120 + $urandom_range(20);
      repeat (spacing) @(posedge clk);
      if (test_mode == "accuracy" && (k % 1000 == 999)) probe_newest();
    end
  endtask

  // A timebase that counts the clock from zero at the release of reset, with samples every 150
  // cycles from cycle 21. The samples accepted before it reaches the group delay are discarded,
  // and the first that can be placed becomes the first history entry.
  task automatic timebase_from_zero();
    longint when;
    longint first_when;
    orient_req_t req;
    first_when = -1;
    for (int k = 0; k < num_samples; k++) begin
      when = 21 + 150 * longint'(k);
      if (first_when < 0 && when >= settings.group_delay) first_when = when;
      while (timebase != 64'(when - 1)) @(negedge clk);
      send_sample(k, k % 65536);
      sent++;
    end
    repeat (Q_LAT + 300) @(posedge clk);
    check(first_entry_stamp == first_when - settings.group_delay, $sformatf(
          "first history entry stamped %0d, expected %0d", first_entry_stamp,
          first_when - settings.group_delay));

    // inside the first interval, between the two oldest entries, and before the oldest
    query_enable = 0;
    repeat (Q_LAT + 2) @(posedge clk);
    own_port(1);
    req = '0;
    req.time_stamp = 64'(first_when - settings.group_delay + 75);
    req.horizon = req.time_stamp;
    req.tag = QTAG_W'(directed_tag);
    directed_tag = (directed_tag + 1) % 256;
    directed_request(req);
    req.time_stamp = 64'(first_when - settings.group_delay - 1);
    req.horizon = req.time_stamp;
    req.tag = QTAG_W'(directed_tag);
    directed_tag = (directed_tag + 1) % 256;
    directed_request(req);
    release_port(1);
    repeat (Q_LAT + 2) @(posedge clk);
    if (!directed_rsp.exists(int'(req.tag) - 1) || !directed_rsp.exists(int'(req.tag))) begin
      check(0, "a directed answer near the oldest entry is missing");
    end else begin
      check(!directed_rsp[int'(req.tag)-1].before_oldest
            && !directed_rsp[int'(req.tag)-1].after_newest,
            "a time inside the first interval was answered outside the history");
      check(directed_rsp[int'(req.tag)].before_oldest,
            "a time before the first entry was not answered as early");
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  initial begin
    cycle = 0;
    timebase = 64'd1000000;
    imu_tvalid = 1'b0;
    imu_tdata = '0;
    sent = 0;
    gaps_expected = 0;
    gaps_seen = 0;
    early_seen = 0;
    late_seen = 0;
    early_expected = 0;
    late_expected = 0;
    worst_err_deg = 0.0;
    worst_exact_lsb = 0.0;
    worst_query_lsb = 0.0;
    skip_every = 0;
    hold_every = 0;
    fast_at = -1;
    dump_fd = 0;
    answers_fd = 0;
    ll_rate = 0;
    span_seen = 0;
    span_expected = 0;
    worst_ll_bound = 0.0;
    worst_ll_int = 0.0;
    directed_tag = 0;
    query_enable = 0;
    for (int p = 0; p < NUM_QPORTS; p++) begin
      probe_hold[p] = 1'b0;
      probe_mark[p] = 1'b0;
      probe_owner[p] = 1'b0;
      directed_mark[p] = 1'b0;
    end
    query_rate = 0;
    if (!$value$plusargs("test=%s", test_mode)) test_mode = "query";
    if (!$value$plusargs("name=%s", test_name)) test_name = {"orient_", test_mode};
    if (!$value$plusargs("samples=%d", num_samples)) num_samples = 1600;
    watchdog_limit = longint'(num_samples) * 200 + 100000;
    motion = new();
    configure();
    begin
      string answers_path;
      if ($value$plusargs("answers=%s", answers_path)) answers_fd = $fopen(answers_path, "w");
    end
    if (test_mode == "accuracy") begin
      string dump_path;
      if ($value$plusargs("dump=%s", dump_path)) begin
        dump_fd = $fopen(dump_path, "w");
        $fdisplay(dump_fd, "T %0d", settings.tick_scale);
      end
    end

    if (test_mode == "timebase_zero") begin
      if (!$value$plusargs("group_delay=%d", settings.group_delay)) settings.group_delay = 3000;
      imu_cfg = settings.pack();
    end
    apply_reset(5);
    if (test_mode == "timebase_zero") begin
      timebase  = '0;
      tick_step = 1;
    end else begin
      repeat (3) @(posedge clk);
    end

    unique case (test_mode)
      "accuracy": begin
        query_enable = 1;
        query_rate   = 2;
        run_samples(num_samples, 0);
      end
      "stress": begin
        // both ports request in every cycle they can
        query_enable = 1;
        query_rate   = 100;
        run_samples(num_samples, 0);
      end
      "query": begin
        // a few queries before the first sample see an empty history
        query_enable = 1;
        query_rate   = 40;
        repeat (200) @(posedge clk);
        run_samples(num_samples, 0);
      end
      "gap": begin
        query_enable = 1;
        query_rate   = 10;
        skip_every   = 37;
        hold_every   = 53;
        run_samples(num_samples / 2, 0);
        // a larger group delay moves stamps backwards once, so one sample is discarded
        settings.group_delay += 10000000;
        imu_cfg = settings.pack();
        run_samples(num_samples / 2, num_samples);
      end
      "reset": begin
        query_enable = 1;
        query_rate   = 30;
        run_samples(num_samples / 2, 0);
        // reset with traffic on both ports, then check the empty history
        fork
          send_sample(0, 7);
        join_none
        repeat ($urandom_range(60)) @(posedge clk);
        query_enable = 0;
        #1;
        rst_n = 1'b0;
        for (int p = 0; p < NUM_QPORTS; p++) q_valid[p] = 1'b0;
        @(posedge clk);
        #1;
        check(!imu_tready, "ready during reset");
        check(!q_ready[0] && !q_ready[1], "query ready during reset");
        repeat (4) @(posedge clk);
        #1;
        disable fork;
        imu_tvalid = 1'b0;
        for (int p = 0; p < NUM_QPORTS; p++) begin
          for (int k = 0; k < expect_q[p].size(); k++) begin
            if (expect_q[p][k].ans.before_oldest) early_expected--;
            if (expect_q[p][k].give_up) late_expected--;
            if (expect_q[p][k].ans.span_limited) span_expected--;
          end
          expect_q[p].delete();
        end
        pending.delete();
        out_expect.delete();
        gaps_expected = gaps_seen;
        ingress.reset();
        model.reset();
        rst_n = 1'b1;
        check(!imu_tready, "ready in the first cycle after reset");
        // a query of the empty history raised in the first cycle after reset
        // is accepted in the second
        begin
          longint raised;
          raised = cycle;
          force_request(0,
                        '{
                            source: 1'b0,
                            time_stamp: 64'd5,
                            horizon: 64'd5,
                            give_up: 1'b1,
                            tag: 8'd9,
                            extrapolate: 1'b0,
                            span_limit: '0
                        });
          check(cycle == raised + 2, $sformatf(
                "first query accepted %0d cycles after reset", cycle - raised));
        end
        repeat (Q_LAT + 2) @(posedge clk);
        query_enable = 1;
        run_samples(num_samples / 2, 100);
      end
      "ll_span": begin
        // random late-latch traffic, and at checkpoints the span rules on a plain interval, on
        // the interval across the ring's wrap, on the widest interval (a gap) and at the ends
        query_enable = 1;
        query_rate   = 10;
        ll_rate      = 40;
        skip_every   = 37;
        hold_every   = 53;
        fast_at      = 2 * hold_every + 7;
        fork
          run_samples(num_samples, 0);
          begin
            for (int round = 1; round <= 12; round++) begin
              int wrap;
              while (model.steps < round * num_samples / 13) @(posedge clk);
              own_port(1);
              span_cases($urandom_range(model.hist.size() - 2));
              wrap = wrap_interval();
              if (wrap >= 0) span_cases(wrap);
              span_cases(widest_interval());
              span_cases(fastest_interval());
              edge_cases();
              release_port(1);
            end
          end
        join
      end
      "ll_stamp": begin
        // A request whose horizon is on a stamp, or just past it, waits for a later stamp. The
        // same request accepted right then and about 60 samples later must get the same answer.
        query_enable = 1;
        query_rate   = 20;
        ll_rate      = 30;
        fork
          run_samples(num_samples, 0);
          begin
            for (int round = 1; round <= 8; round++) begin
              orient_req_t req;
              int first_tag;
              longint h;
              while (model.steps < round * num_samples / 10) @(posedge clk);
              own_port(1);
              h   = model.newest_stamp() + ((round % 2 == 0) ? 20000 : 0);
              req = ll_req(round % 2, h + LL_LIMIT / 2 + round * 1000, h, LL_LIMIT, 0);
              while (!(newest_stamp[0] > 64'(h))) @(posedge clk);
              #1;
              first_tag = int'(req.tag);
              directed_request(req);
              release_port(1);
              while (model.steps < round * num_samples / 10 + 60) @(posedge clk);
              own_port(1);
              req.tag = QTAG_W'(directed_tag);
              directed_tag = (directed_tag + 1) % 256;
              directed_request(req);
              release_port(1);
              repeat (Q_LAT + 2) @(posedge clk);
              if (!directed_rsp.exists(first_tag) || !directed_rsp.exists(int'(req.tag))) begin
                check(0, "a horizon-on-stamp answer is missing");
              end else begin
                orient_rsp_t first;
                orient_rsp_t again;
                first = directed_rsp[first_tag];
                again = directed_rsp[int'(req.tag)];
                check(first.extrapolated, "horizon-on-stamp request not extrapolated");
                check(
                    first.q == again.q && first.extrapolated == again.extrapolated
                      && first.span_limited == again.span_limited,
                    $sformatf(
                    "same request answered %08x %08x %08x %08x, later %08x %08x %08x %08x",
                    first.q.w,
                    first.q.x,
                    first.q.y,
                    first.q.z,
                    again.q.w,
                    again.q.x,
                    again.q.y,
                    again.q.z
                    ));
                ll_count["same later"]++;
              end
            end
          end
        join
      end
      "ll_stop": begin
        // The IMU stops with a late-latch horizon past the newest stamp: the requester gives up
        // after giveup_limit cycles, and the answer is the newest quaternion, not extrapolated.
        query_enable = 1;
        query_rate   = 20;
        ll_rate      = 30;
        run_samples(num_samples / 2, 0);
        own_port(1);
        begin
          orient_req_t req;
          orient_req_t held_req;
          longint h;
          int waited;
          h = model.newest_stamp() + 30000;
          req = ll_req(0, h + LL_LIMIT / 2, h, LL_LIMIT, 0);
          waited = 0;
          while (!(newest_stamp[0] > 64'(h)) && waited < int'(settings.giveup_limit)) begin
            @(posedge clk);
            waited++;
          end
          #1;
          req.give_up = (waited >= int'(settings.giveup_limit));
          check(req.give_up, "the requester saw a stamp past its horizon with the IMU stopped");
          directed_request(req);
          held_req = ll_req(
              1,
              model.hist[model.hist.size()-3].stamp + LL_LIMIT / 2,
              model.hist[model.hist.size()-3].stamp + 7,
              LL_LIMIT,
              1
          );
          directed_request(held_req);
          repeat (Q_LAT + 2) @(posedge clk);
          if (!directed_rsp.exists(int'(req.tag)) || !directed_rsp.exists(int'(held_req.tag))) begin
            check(0, "a give-up answer is missing");
          end else begin
            check(
                directed_rsp[int'(req.tag)].after_newest && !directed_rsp[int'(req.tag)].extrapolated
                  && !directed_rsp[int'(req.tag)].span_limited,
                "give-up answer past the newest stamp");
            check(
                !directed_rsp[int'(held_req.tag)].after_newest
                  && !directed_rsp[int'(held_req.tag)].extrapolated,
                "give-up answer inside the history");
            ll_count["gave up"]++;
          end
        end
        release_port(1);
        run_samples(num_samples / 2, num_samples / 2);
      end
      "timebase_zero": begin
        query_enable = 1;
        query_rate   = 20;
        timebase_from_zero();
      end
      "ll_stress": begin
        // both ports request in every cycle they can, half of them late-latch requests
        query_enable = 1;
        query_rate   = 100;
        ll_rate      = 50;
        run_samples(num_samples, 0);
      end
      default: begin
        $fatal(1, "unknown test %s", test_mode);
      end
    endcase

    query_enable = 0;
    repeat (Q_LAT + 300) @(posedge clk);
    for (int p = 0; p < NUM_QPORTS; p++) begin
      check(expect_q[p].size() == 0, $sformatf(
            "port %0d still owes %0d answers", p, expect_q[p].size()));
    end
    check(pending.size() == 0, $sformatf("%0d samples never reached the history", pending.size()));
    check(gaps_seen == gaps_expected, $sformatf(
          "gap events %0d, expected %0d", gaps_seen, gaps_expected));
    check(early_seen == early_expected, $sformatf(
          "early count %0d, expected %0d", early_seen, early_expected));
    check(late_seen == late_expected, $sformatf(
          "give-up count %0d, expected %0d", late_seen, late_expected));
    check(span_seen == span_expected, $sformatf(
          "span count %0d, expected %0d", span_seen, span_expected));
    if (answers_fd != 0) $fclose(answers_fd);
    if (ll_rate != 0) begin
      string kinds[$];
      string line;
      // every late-latch test must have met each case it is built for
      kinds = '{"extrapolated", "limited", "zero span"};
      if (test_mode == "ll_span") begin
        kinds = '{
            "extrapolated",
            "limited",
            "at limit",
            "zero span",
            "exact",
            "wrap",
            "gap",
            "clamped"
        };
      end
      if (test_mode == "ll_stamp") kinds.push_back("same later");
      if (test_mode == "ll_stop") kinds.push_back("gave up");
      foreach (kinds[k]) begin
        check(ll_count.exists(kinds[k]) && ll_count[kinds[k]] > 0, $sformatf(
              "no answer of the kind '%s'", kinds[k]));
      end
      line = "";
      foreach (ll_count[kind]) line = {line, $sformatf(" %s %0d,", kind, ll_count[kind])};
      $display(
          "%s: extrapolated answers:%s worst direction %.3f of the bound, worst %.0f units of 2^-30 from the integer rules, %0d span pulses",
          test_name, line, worst_ll_bound, worst_ll_int, span_seen);
    end

    if (test_mode == "accuracy") begin
      probe_newest();
      repeat (4) @(posedge clk);
      for (int s = 0; s < 2; s++) begin
        real err_first;
        real err_exact;
        err_first = qangle_deg(probe_got[s], probe_qd[s]);
        err_exact = qangle_deg(probe_got[s], probe_qx[s]);
        $display(
            "%s: source %0d after %0d samples: %.6f deg from the double first-order integration, %.6f deg from the exact rotation",
            test_name, s, model.steps, err_first, err_exact);
        check(err_first < 0.01, "accuracy against double precision");
        if (dump_fd != 0) begin
          $fdisplay(dump_fd, "Q %0d %.17e %.17e %.17e %.17e", s, probe_got[s][0], probe_got[s][1],
                    probe_got[s][2], probe_got[s][3]);
        end
      end
      $display(
          "%s: worst error over the run %.6f deg, worst difference from the exact model %.1f LSB",
          test_name, worst_err_deg, worst_exact_lsb);
      check(worst_err_deg < 0.01, "accuracy over the run");
      if (dump_fd != 0) $fclose(dump_fd);
    end
    $display("%s: worst query answer difference %.1f LSB, %0d samples, %0d gaps", test_name,
             worst_query_lsb, sent, gaps_seen);
    tally.close(test_name);
  end

endmodule
