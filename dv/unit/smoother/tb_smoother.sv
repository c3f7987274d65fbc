// Testbench of the path smoother against a real-arithmetic model.
module tb_smoother;

  import kv_pkg::*;
  import orient_tb_pkg::*;
  import smoother_tb_pkg::*;

  localparam int Q_LAT = 32;
  localparam longint TICKS_PER_CYCLE = 1000;
  localparam longint SAMPLE_TICKS = 45000;
  localparam real Q_TOL_LSB = 64.0;  // 2^-24

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  imu_cfg_t                    imu_cfg;
  stream_cfg_t                 stream_cfg  [NUM_STREAMS];
  frame_t                      frame       [NUM_STREAMS];
  logic                        frame_start [NUM_STREAMS];
  logic                        stream_drop [NUM_STREAMS];
  logic          [STAMP_W-1:0] newest_stamp[NUM_SOURCES];
  logic                        q_valid;
  logic                        q_ready;
  orient_req_t                 q_req;
  logic                        r_valid;
  orient_rsp_t                 r_rsp;
  logic                        fo_valid;
  logic                        fo_ready;
  frame_orient_t               fo;
  logic                        clamp_event [NUM_STREAMS];

  kv_smoother u_smoother (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_imu_cfg     (imu_cfg),
      .i_stream_cfg  (stream_cfg),
      .i_frame       (frame),
      .i_frame_start (frame_start),
      .i_stream_drop (stream_drop),
      .i_newest_stamp(newest_stamp),
      .o_q_valid     (q_valid),
      .i_q_ready     (q_ready),
      .o_q_req       (q_req),
      .i_r_valid     (r_valid),
      .i_r_rsp       (r_rsp),
      .o_fo_valid    (fo_valid),
      .i_fo_ready    (fo_ready),
      .o_fo          (fo),
      .o_clamp_event (clamp_event)
  );

  // TEST STATE
  string          test_name;
  string          test_mode;
  longint         cycle;
  longint         timebase;
  longint         watchdog_limit;
  int             passed;
  int             failed;
  int             frames_per_stream;
  int             active_streams;
  longint         giveup_limit;
  stream_settings settings                                           [NUM_STREAMS];
  camera_path     path                                               [NUM_SOURCES];
  longint         stall_from;  // newest stamp frozen from this cycle
  longint         stall_until;
  longint         newest_hold                                        [NUM_SOURCES];
  int             ready_percent;
  int             flip_percent;
  int             fo_ready_percent;
  bit             forced_on                                          [NUM_STREAMS];
  real            forced_q                                           [NUM_STREAMS] [4];

  // model state per stream, updated when a result is accepted
  real            model_q_v                                          [NUM_STREAMS] [4];
  bit             model_v_ok                                         [NUM_STREAMS];
  real            model_q_ref                                        [NUM_STREAMS] [4];
  bit             model_ref_ok                                       [NUM_STREAMS];

  // frame bookkeeping per stream
  bit             outstanding                                        [NUM_STREAMS];
  longint         start_cycle                                        [NUM_STREAMS];
  longint         exp_time                                           [NUM_STREAMS];
  longint         exp_horizon                                        [NUM_STREAMS];
  longint         prev_time                                          [NUM_STREAMS];
  longint         prev_horizon                                       [NUM_STREAMS];
  quat_t          last_qm                                            [NUM_STREAMS];
  bit             answered                                           [NUM_STREAMS];
  int             frames_done                                        [NUM_STREAMS];
  int             clamps_model;
  int             clamps_seen;
  int             clamp_events;
  int             giveups;
  int             drops;
  real            worst_lsb;
  real            worst_use;
  quat_t          fo_q_last                                          [NUM_STREAMS];
  bit             fo_clamped_last                                    [NUM_STREAMS];
  int             fo_row_last                                        [NUM_STREAMS];
  int             rows_lowered;  // late-latch results whose row budget is below ll_budget
  int             rows_short[3];  // results by how far the row budget lies below the real one
  int             lens_frames;

  // late latch
  bit             frame_ll                                           [NUM_STREAMS];
  bit             prev_ll                                            [NUM_STREAMS];
  longint         exp_scan                                           [NUM_STREAMS];
  longint         prev_scan                                          [NUM_STREAMS];
  int             frame_serial                                       [NUM_STREAMS];
  longint         force_sof                                          [NUM_STREAMS];
  bit             forced_p_on                                        [NUM_STREAMS];
  real            forced_p                                           [NUM_STREAMS] [4];
  quat_t          last_qp                                            [NUM_STREAMS];
  bit             answered_p                                         [NUM_STREAMS];
  bit             model_v_ll                                         [NUM_STREAMS];
  orient_req_t    last_req;  // last accepted query
  bit             last_req_seen;
  bit             second_due;  // the last accepted query was a late-latch exposure query
  bit             second_known;  // and its scan-out time is known
  longint         second_time;
  int             second_serial;  // frame serial of the live frame that raised it, or -1
  bit             hold_second;  // stop the port after the next exposure query
  longint         first_query_cycle                                  [NUM_STREAMS];
  int             ll_frames;
  int             ll_clamped_off;  // clamped without stabilization
  int             extrapolations;
  int             seconds_after_drop;
  int             horizon_kind                                       [3];  // exposure, scan, re-read

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  // CYCLE, TIMEBASE, NEWEST STAMP AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    timebase <= timebase + TICKS_PER_CYCLE;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      longint fresh;
      fresh = ((timebase - 3 * SAMPLE_TICKS) / SAMPLE_TICKS) * SAMPLE_TICKS;
      if (!(cycle >= stall_from && cycle < stall_until) && fresh > newest_hold[s]) begin
        newest_hold[s] <= fresh;
      end
    end
    if (cycle > watchdog_limit)
      $fatal(1, "%s: watchdog expired after %0d cycles", test_name, cycle);
  end

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) newest_stamp[s] = 64'(newest_hold[s]);
  end

  // QUERY RESPONDER
  // It stands in for the orientation unit: fixed latency, answers from the
  // camera path at the clamped time, held at the newest stamp.
  typedef struct {
    longint      cycle;
    orient_rsp_t rsp;
  } answer_t;

  answer_t answers[$];

  function automatic quat_t to_q230(real q[4]);
    quat_t r;
    r.w = 32'($rtoi(q[0] * 1073741824.0 + (q[0] < 0 ? -0.5 : 0.5)));
    r.x = 32'($rtoi(q[1] * 1073741824.0 + (q[1] < 0 ? -0.5 : 0.5)));
    r.y = 32'($rtoi(q[2] * 1073741824.0 + (q[2] < 0 ? -0.5 : 0.5)));
    r.z = 32'($rtoi(q[3] * 1073741824.0 + (q[3] < 0 ? -0.5 : 0.5)));
    return r;
  endfunction

  always @(negedge clk) begin
    q_ready <= rst_n && ($urandom_range(99) < ready_percent);
  end

  // Outside its valid cycle the answer bus carries unrelated data, as the
  // orientation unit's shared output stage does.
  always @(posedge clk) begin
    r_valid <= 1'b0;
    if (rst_n && answers.size() > 0 && answers[0].cycle == cycle + 1) begin
      answer_t a;
      a = answers.pop_front();
      r_valid <= 1'b1;
      r_rsp   <= a.rsp;
    end else begin
      r_rsp.q.w <= $urandom();
      r_rsp.q.x <= $urandom();
      r_rsp.q.y <= $urandom();
      r_rsp.q.z <= $urandom();
      r_rsp.tag <= QTAG_W'($urandom());
      r_rsp.before_oldest <= 1'($urandom());
      r_rsp.after_newest <= 1'($urandom());
    end
    if (rst_n && q_valid && q_ready) begin
      answer_t a;
      int n;
      logic [63:0] t;
      logic [63:0] held;
      real q[4];
      n = int'(q_req.tag);
      check(n < NUM_STREAMS, $sformatf("query tag %0d", n));
      if (q_req.extrapolate) begin
        // The scan-out query follows its exposure query with the same fields but the time.
        check(second_due && last_req_seen && !last_req.extrapolate && last_req.tag == q_req.tag
              && last_req.source == q_req.source && last_req.horizon == q_req.horizon
              && last_req.give_up == q_req.give_up && last_req.span_limit == q_req.span_limit,
              $sformatf("stream %0d scan-out query without its exposure query before it", n));
        if (second_known) begin
          check(q_req.time_stamp == 64'(second_time), $sformatf(
                "stream %0d scan-out query time %0d, expected %0d", n, q_req.time_stamp,
                second_time));
        end
        if (n < NUM_STREAMS && !(outstanding[n] && frame_serial[n] == second_serial)) begin
          seconds_after_drop++;
        end
        extrapolations++;
        second_due = 1'b0;
      end else begin
        bit live;
        bit late;
        check(!second_due, $sformatf("stream %0d exposure query not followed by its scan-out query",
                                     int'(last_req.tag)));
        // A frame dropped or replaced after its query was raised still completes the handshake.
        live = n < NUM_STREAMS && outstanding[n] && !(q_req.time_stamp == 64'(prev_time[n])
                                                      && q_req.horizon == 64'(prev_horizon[n]));
        late = 1'b0;
        second_time = 0;
        if (n < NUM_STREAMS) begin
          late = (live || !outstanding[n]) ? frame_ll[n] : prev_ll[n];
          second_time = (live || !outstanding[n]) ? exp_scan[n] : prev_scan[n];
        end
        second_due = late;
        second_known = late;
        second_serial = live ? frame_serial[n] : -1;
        if (live) begin
          check(q_req.time_stamp == 64'(exp_time[n]) && q_req.horizon == 64'(exp_horizon[n]),
                $sformatf(
                "stream %0d query time %0d horizon %0d, expected %0d %0d",
                n,
                q_req.time_stamp,
                q_req.horizon,
                exp_time[n],
                exp_horizon[n]
                ));
          check(int'(q_req.source) == settings[n].source, "query source");
          check(q_req.span_limit == (frame_ll[n] ? LL_SPAN_W'(settings[n].ll_span) : '0),
                $sformatf("stream %0d span limit %0d", n, q_req.span_limit));
          // The horizon is ready two cycles later with late latch.
          check(cycle >= start_cycle[n] + (frame_ll[n] ? 7 : 5), $sformatf(
                "stream %0d queried %0d cycles after its start", n, cycle - start_cycle[n] + 1));
          first_query_cycle[n] = cycle;
          if (q_req.give_up) begin
            giveups++;
            check(cycle - start_cycle[n] >= giveup_limit, $sformatf(
                  "stream %0d gave up after %0d cycles", n, cycle - start_cycle[n]));
          end else if (frame_ll[n]) begin
            check(newest_stamp[q_req.source] > q_req.horizon, $sformatf(
                  "stream %0d queried before the sample after its horizon", n));
          end else begin
            check(newest_stamp[q_req.source] >= q_req.horizon, $sformatf(
                  "stream %0d queried before its horizon", n));
          end
        end
        if (late && hold_second) begin
          ready_percent = 0;
          hold_second = 1'b0;
        end
      end
      last_req = q_req;
      last_req_seen = 1'b1;
      if (q_req.extrapolate) begin
        path[q_req.source].at(longint'(q_req.time_stamp), q);
        if (n < NUM_STREAMS && forced_p_on[n]) q = forced_p[n];
      end else begin
        t = (q_req.time_stamp > q_req.horizon) ? q_req.horizon : q_req.time_stamp;
        held = (t > newest_stamp[q_req.source]) ? newest_stamp[q_req.source] : t;
        path[q_req.source].at(longint'(held), q);
        if (n < NUM_STREAMS && forced_on[n]) q = forced_q[n];
      end
      // q and -q are the same orientation; a flipped answer exercises the sign rules
      if (flip_percent > 0 && $urandom_range(99) < flip_percent) begin
        for (int c = 0; c < 4; c++) q[c] = -q[c];
      end
      a.rsp.q = to_q230(q);
      a.rsp.tag = q_req.tag;
      a.rsp.before_oldest = 1'b0;
      a.rsp.after_newest = !q_req.extrapolate && (t > newest_stamp[q_req.source]);
      a.cycle = cycle + Q_LAT;
      answers.push_back(a);
      if (n < NUM_STREAMS && q_req.extrapolate) begin
        last_qp[n]    = a.rsp.q;
        answered_p[n] = 1'b1;
      end else if (n < NUM_STREAMS) begin
        last_qm[n]  = a.rsp.q;
        answered[n] = 1'b1;
      end
    end
  end

  // HANDSHAKE TRACE
  // With +trace=FILE every accepted query and result is written with its cycle, so two
  // builds of the smoother can be compared line by line.
  int trace_fd = 0;

  always @(posedge clk) begin
    if (trace_fd != 0 && rst_n) begin
      if (q_valid && q_ready) $fwrite(trace_fd, "%0d Q %h\n", cycle, q_req);
      if (fo_valid && fo_ready) $fwrite(trace_fd, "%0d R %h\n", cycle, fo);
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (clamp_event[n]) $fwrite(trace_fd, "%0d C %0d\n", cycle, n);
      end
    end
  end

  // RESULT CHECK
  always @(negedge clk) begin
    fo_ready <= ($urandom_range(99) < fo_ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) if (clamp_event[n]) clamp_events++;
    end
    if (rst_n && fo_valid) begin
      check(!stream_drop[fo.stream] && !frame_start[fo.stream], $sformatf(
            "stream %0d result offered in the cycle of its drop or restart", fo.stream));
    end
    if (rst_n && fo_valid && fo_ready) begin
      int n;
      n = int'(fo.stream);
      check(outstanding[n] && answered[n] && (answered_p[n] || !frame_ll[n]), $sformatf(
            "result for stream %0d without a frame", n));
      check(fo.q_frame == last_qm[n], $sformatf("stream %0d q_frame is not the answer", n));
      check(fo.q_scan == (frame_ll[n] ? last_qp[n] : '0), $sformatf(
            "stream %0d q_scan %h", n, fo.q_scan));
      fo_q_last[n] = fo.q_virtual;
      fo_clamped_last[n] = fo.clamped;
      check_row_budget(n);
      if (settings[n].lens_en && settings[n].eis_en) lens_frames++;
      check_result(n);
      outstanding[n] = 1'b0;
      answered[n] = 1'b0;
      answered_p[n] = 1'b0;
      frames_done[n]++;
    end
  end

  // The row budget of the result: min(ll_budget, b_fit) within the rounding that the
  // specification allows, and zero without late latch or with stabilization.
  task automatic check_row_budget(int n);
    int lo;
    int hi;
    settings[n].row_range(lo, hi);
    fo_row_last[n] = int'(fo.row_budget);
    check(!$isunknown(fo.row_budget) && int'(fo.row_budget) >= lo && int'(fo.row_budget) <= hi,
          $sformatf("stream %0d row budget %0d, expected %0d..%0d (ll_budget %0d, ll_en %0b, eis_en %0b)",
                    n, fo.row_budget, lo, hi, settings[n].ll_budget, frame_ll[n],
                    settings[n].eis_en));
    if (frame_ll[n] && !settings[n].eis_en && hi < settings[n].ll_budget) rows_lowered++;
    if (frame_ll[n] && !settings[n].eis_en && hi - int'(fo.row_budget) inside {[0 : 2]}) begin
      rows_short[hi-int'(fo.row_budget)]++;
    end
  endtask

  task automatic check_result(int n);
    real q_m[4];
    real q_p[4];
    bit ll;
    bit v_ok;
    bit ref_ok;
    real got[4];
    real best_lsb;
    smooth_result_t best;
    smooth_result_t cand;
    int idx_lo;
    int idx_hi;
    int row_lo;
    int row_hi;
    quat_to_real(last_qm[n], q_m);
    quat_to_real(fo.q_virtual, got);
    ll = frame_ll[n];
    q_p = q_m;
    if (ll) quat_to_real(last_qp[n], q_p);
    // a filter state stored by a frame of the other ll_en is invalid
    v_ok = model_v_ok[n] && (model_v_ll[n] == ll);
    ref_ok = model_ref_ok[n] && (model_v_ll[n] == ll);
    // nominal step first, then the neighbours the specification allows near a bin edge, each
    // with every row budget and every outcome of the clamp that its tolerance allows
    best = late_step(settings[n], ll, q_m, q_p, model_q_v[n], v_ok, model_q_ref[n], ref_ok, -1);
    best_lsb = (best.clamped == fo.clamped) ? align_lsb(got, best.q_virtual) : 1.0e30;
    idx_lo = int'($floor(8.0 * best.m0 - 8.0 / 4096.0));
    idx_hi = int'($floor(8.0 * best.m0 + 8.0 / 4096.0));
    settings[n].row_range(row_lo, row_hi);
    for (int row = row_lo; row <= row_hi; row++) begin
      settings[n].row_pick = row;
      for (int i = idx_lo; i <= idx_hi; i++) begin
        cand = late_step(settings[n], ll, q_m, q_p, model_q_v[n], v_ok, model_q_ref[n], ref_ok,
                         (i < 0) ? 0 : ((i > 7) ? 7 : i));
        if (!cand.clamp_run) begin
          try_outcome(got, cand, cand.q_virtual, 1'b0, -1, best, best_lsb);
          continue;
        end
        if (cand.clamp_cls != 0) try_outcome(got, cand, cand.q_l, 1'b0, -1, best, best_lsb);
        if (cand.clamp_cls != 1) begin
          for (int k = cand.k_lo; k <= cand.k_hi; k++) begin
            real q[4];
            clamp_result(cand.q_m, cand.q_l, k, q);
            try_outcome(got, cand, q, 1'b1, k, best, best_lsb);
          end
        end
      end
    end
    settings[n].row_pick = -1;
    if (best_lsb > worst_lsb) worst_lsb = best_lsb;
    check(best_lsb <= Q_TOL_LSB, $sformatf(
          "stream %0d q_virtual off by %.1f LSB (m0 %.4f, excess %.4f, k %0d in %0d..%0d)", n,
          best_lsb, best.m0, best.excess, best.k, best.k_lo, best.k_hi));
    check(fo.clamped == best.clamped, $sformatf(
          "stream %0d clamped %0b, expected %0b (excess %.5f)", n, fo.clamped, best.clamped,
          best.excess));
    if (best.clamped) clamps_model++;
    if (fo.clamped) clamps_seen++;
    if (ll) ll_frames++;
    if (ll && fo.clamped && !settings[n].eis_en) ll_clamped_off++;
    // Every test point of the result lies inside its room, with the rooms of the row budget
    // that the result carries to the mesh: the test of the design's own correction passes, to
    // the tolerance.
    if (ll || (settings[n].eis_en && v_ok)) begin
      real cm[4];
      real c [4];
      real u;
      real eps;
      bit front;
      qconj_real(q_m, cm);
      qmul_real(cm, got, c);
      if (c[0] < 0.0) for (int i = 0; i < 4; i++) c[i] = -c[i];
      if (ll && !settings[n].eis_en) settings[n].take_row(fo_row_last[n]);
      u = settings[n].clamp_worst(c, 1.0, front);
      eps = settings[n].clamp_eps();
      settings[n].cut_x = 0.0;
      settings[n].cut_y = 0.0;
      if (u > worst_use) worst_use = u;
      check(front && u <= eps, $sformatf(
            "stream %0d result leaves a test point %.5f (times s.z) past its room", n, u));
    end
    model_q_v[n] = got;
    model_v_ok[n] = 1'b1;
    model_v_ll[n] = ll;
    model_q_ref[n] = best.q_ref;
    model_ref_ok[n] = best.ref_valid;
  endtask

  // Keep an outcome of the model if it is closer to the design's result and agrees on the clamp.
  function automatic void try_outcome(real got[4], smooth_result_t cand, real q[4], bit clamped,
                                      int k, ref smooth_result_t best, ref real best_lsb);
    real lsb;
    lsb = align_lsb(got, q);
    if (lsb < best_lsb && clamped == fo.clamped) begin
      best = cand;
      best.q_virtual = q;
      best.clamped = clamped;
      if (k >= 0) best.k = k;
      best_lsb = lsb;
    end
  endfunction

  function automatic real align_lsb(real got[4], real want[4]);
    real w [4];
    real m;
    real d;
    w = want;
    if (qdot_real(got, want) < 0.0) begin
      for (int c = 0; c < 4; c++) w[c] = -w[c];
    end
    m = 0.0;
    for (int c = 0; c < 4; c++) begin
      d = (got[c] - w[c]) * 1073741824.0;
      if (d < 0.0) d = -d;
      if (d > m) m = d;
    end
    return m;
  endfunction

  // FRAME SOURCE
  task automatic start_frame(int n);
    @(negedge clk);
    if (!rst_n) return;
    pulse_frame(n);
  endtask

  // Raise the start pulse now, at a falling edge, for one cycle.
  task automatic pulse_frame(int n);
    longint sof;
    logic [63:0] follow;
    logic [63:0] latch;
    sof = timebase - 2000000 + longint'($urandom_range(1000));
    if (force_sof[n] >= 0) sof = force_sof[n];
    settings[n].pack(stream_cfg[n], frame[n]);
    frame[n].sof_stamp = 64'(sof);
    frame[n].event_stamp = 64'(sof + settings[n].event_delay);
    frame[n].running = 1'b1;
    frame_start[n] = 1'b1;
    prev_time[n] = exp_time[n];
    prev_horizon[n] = exp_horizon[n];
    prev_ll[n] = frame_ll[n];
    prev_scan[n] = exp_scan[n];
    exp_time[n] = sof + settings[n].exposure / 2;
    // A horizon below zero is taken as zero.
    exp_horizon[n] = exp_time[n] - settings[n].lead;
    if (exp_horizon[n] < 0) exp_horizon[n] = 0;
    frame_ll[n] = settings[n].ll_en;
    exp_scan[n] = sof + settings[n].event_delay + settings[n].ll_offset;
    if (frame_ll[n]) begin
      // unsigned minimum for a following frame, the scan-out term alone for a re-read one
      follow = 64'(exp_horizon[n]);
      latch  = 64'(exp_scan[n] - settings[n].ll_lead);
      if (exp_scan[n] < settings[n].ll_lead) latch = '0;
      if (settings[n].reread) begin
        horizon_kind[2]++;
        exp_horizon[n] = longint'(latch);
      end else if (latch < follow) begin
        horizon_kind[1]++;
        exp_horizon[n] = longint'(latch);
      end else begin
        horizon_kind[0]++;
      end
    end
    frame_serial[n]++;
    start_cycle[n] = cycle + 1;
    outstanding[n] = 1'b1;
    answered[n] = 1'b0;
    answered_p[n] = 1'b0;
    @(negedge clk);
    frame_start[n] = 1'b0;
  endtask

  task automatic drop_stream(int n);
    @(negedge clk);
    stream_drop[n] = 1'b1;
    @(posedge clk);
    #1;
    outstanding[n] = 1'b0;
    answered[n] = 1'b0;
    answered_p[n] = 1'b0;
    frame_serial[n]++;
    drops++;
    @(negedge clk);
    stream_drop[n] = 1'b0;
  endtask

  // DIRECTED FRAMES
  // A frame of stream n answered with q, taken at once, or offered and then
  // dropped before it is taken.
  task automatic directed_frame(int n, real q[4], bit drop_offered);
    int done_before;
    done_before = frames_done[n];
    forced_q[n] = q;
    forced_on[n] = 1'b1;
    fo_ready_percent = drop_offered ? 0 : 100;
    start_frame(n);
    if (drop_offered) begin
      repeat (20000) begin
        @(posedge clk);
        if (fo_valid && int'(fo.stream) == n) break;
      end
      check(fo_valid && int'(fo.stream) == n, $sformatf("stream %0d result never offered", n));
      repeat (3) @(posedge clk);
      drop_stream(n);
      repeat (10) @(posedge clk);
      check(frames_done[n] == done_before, $sformatf("stream %0d took a dropped result", n));
    end else begin
      repeat (20000) begin
        if (frames_done[n] != done_before) break;
        @(posedge clk);
      end
      check(frames_done[n] == done_before + 1, $sformatf("stream %0d frame not taken", n));
    end
    fo_ready_percent = 60;
  endtask

  function automatic void axis_quat(int axis, real deg, output real q[4]);
    q = '{$cos(deg * PI / 360.0), 0.0, 0.0, 0.0};
    q[axis] = $sin(deg * PI / 360.0);
  endfunction

  // Rotation a (x) b (x) c from three axis angles in degrees.
  function automatic void chain_quat(int a_axis, real a_deg, int b_axis, real b_deg, int c_axis,
                                     real c_deg, output real q[4]);
    real qa [4];
    real qb [4];
    real qc [4];
    real tmp[4];
    axis_quat(a_axis, a_deg, qa);
    axis_quat(b_axis, b_deg, qb);
    axis_quat(c_axis, c_deg, qc);
    qmul_real(qa, qb, tmp);
    qmul_real(tmp, qc, q);
  endfunction

  // The result must also match a value computed outside the simulator from
  // the same printed inputs, which carry six decimals.
  task automatic check_known(int n, real want[4], string what);
    real d;
    real worst;
    worst = 0.0;
    for (int c = 0; c < 4; c++) begin
      d = model_q_v[n][c] - want[c];
      if (d < 0.0) d = -d;
      if (d > worst) worst = d;
    end
    check(worst < 2.0e-6, $sformatf(
          "%s: q_virtual (%.6f %.6f %.6f %.6f) is %.2e from (%.6f %.6f %.6f %.6f)",
          what,
          model_q_v[n][0],
          model_q_v[n][1],
          model_q_v[n][2],
          model_q_v[n][3],
          worst,
          want[0],
          want[1],
          want[2],
          want[3]
          ));
  endtask

  // Bring stream n to a previous q_v of p with a lock reference of about p:
  // stabilization off takes p exactly and drops the reference, the next
  // frame with the lock captures it.
  task automatic lock_on_at(int n, real p[4]);
    settings[n].eis_en = 1'b0;
    directed_frame(n, p, 1'b0);
    settings[n].eis_en = 1'b1;
    settings[n].lock   = 1'b1;
    directed_frame(n, p, 1'b0);
    check(model_ref_ok[n], "lock reference not captured");
  endtask

  // Horizon lock cases: the reported mismatches and a tilted reference with a
  // previous q_v that carries roll against it after a clamp.
  task automatic lock_cases();
    real p[4];
    real q[4];
    real want[4];
    real r[4];
    int clamps_before;
    settings[0].out_w = 256;
    settings[0].out_h = 256;
    settings[0].scale_x = 88474;  // 1.35
    settings[0].scale_y = 88474;
    settings[0].margin_x = 83;
    settings[0].margin_y = 19;
    settings[0].fx = 64'd500 << 16;
    settings[0].fy = 64'd500 << 16;
    settings[0].coef = '{1000, 2000, 4000, 16'h1999, 8000, 12000, 20000, 30000};
    settings[0].place();

    // throughput, seed 19, cycle 121044, stream 0
    p = '{0.999990, -0.000696, 0.000045, 0.004347};
    q = '{0.999766, -0.003975, 0.002510, 0.021107};
    qnorm_real(p);
    qnorm_real(q);
    lock_on_at(0, p);
    directed_frame(0, q, 1'b0);
    want = '{0.999990, -0.001024, 0.000289, 0.004347};
    check_known(0, want, "throughput case");

    // drop_storm, seed 19, cycle 179130, stream 1, coefficient 0.2 at k = 3
    settings[0].coef[3] = 16'h3333;
    p = '{0.999986, -0.002233, 0.000486, 0.004827};
    q = '{0.999650, -0.001354, -0.000281, 0.026433};
    qnorm_real(p);
    qnorm_real(q);
    lock_on_at(0, p);
    directed_frame(0, q, 1'b0);
    want = '{0.999986, -0.002058, 0.000324, 0.004827};
    check_known(0, want, "drop_storm case");

    // reference pitched 3 degrees and rolled 2, then a clamped frame that
    // leaves roll against it, then a free frame
    chain_quat(1, 3.0, 3, 2.0, 2, 0.0, r);
    lock_on_at(0, r);
    settings[0].margin_x = 4;
    settings[0].margin_y = 3;
    chain_quat(1, 3.4, 3, 6.0, 2, 0.3, q);
    clamps_before = clamps_seen;
    directed_frame(0, q, 1'b0);
    check(clamps_seen == clamps_before + 1, "tilted reference: frame not clamped");
    settings[0].margin_x = 200;
    settings[0].margin_y = 200;
    settings[0].coef = '{30000, 30000, 30000, 30000, 30000, 30000, 30000, 30000};
    chain_quat(1, 2.2, 3, -1.5, 2, 1.0, q);
    directed_frame(0, q, 1'b0);
    chain_quat(1, 4.0, 2, 2.0, 3, 5.0, q);
    directed_frame(0, q, 1'b0);
  endtask

  // Drops of offered results: the next frame starts from the last accepted
  // q_v, and a reference captured in a dropped frame is not kept.
  task automatic drop_cases();
    real a[4];
    real b[4];
    real c[4];
    settings[0].margin_x = 300;
    settings[0].margin_y = 300;
    settings[0].coef = '{6000, 6000, 6000, 6000, 6000, 6000, 6000, 6000};
    chain_quat(1, 0.5, 2, 0.2, 3, 0.4, a);
    chain_quat(1, 1.5, 2, -0.6, 3, 2.0, b);
    chain_quat(1, -0.5, 2, 0.8, 3, -1.5, c);

    settings[0].lock   = 1'b0;
    settings[0].eis_en = 1'b0;
    directed_frame(0, a, 1'b0);
    settings[0].eis_en = 1'b1;
    directed_frame(0, b, 1'b1);
    directed_frame(0, c, 1'b0);

    settings[0].eis_en = 1'b0;
    directed_frame(0, a, 1'b0);
    settings[0].eis_en = 1'b1;
    settings[0].lock   = 1'b1;
    directed_frame(0, b, 1'b1);
    check(!model_ref_ok[0], "reference kept from a dropped frame");
    directed_frame(0, c, 1'b0);
    directed_frame(0, b, 1'b0);

    // every frame dropped at some stage, one in four taken
    for (int f = 0; f < 24; f++) begin
      real q[4];
      chain_quat(1, 0.1 * real'(f), 2, -0.05 * real'(f), 3, 0.3 * real'(f % 5), q);
      if (f % 4 == 3) begin
        directed_frame(0, q, 1'b0);
      end else if (f % 4 == 2) begin
        directed_frame(0, q, 1'b1);
      end else begin
        forced_q[0] = q;
        forced_on[0] = 1'b1;
        fo_ready_percent = 0;
        start_frame(0);
        repeat ($urandom_range(400)) @(posedge clk);
        if (f % 2 == 0) begin
          drop_stream(0);
        end else begin
          start_frame(0);
          repeat ($urandom_range(400)) @(posedge clk);
          drop_stream(0);
        end
        repeat (4) @(posedge clk);
        fo_ready_percent = 60;
      end
    end
  endtask

  // LATE LATCH CASES
  // A late-latch frame of stream 0 answered with q_m at the exposure and q_p at scan-out.
  task automatic late_frame(real q_m[4], real q_p[4]);
    forced_p[0] = q_p;
    forced_p_on[0] = 1'b1;
    directed_frame(0, q_m, 1'b0);
  endtask

  function automatic bit same_orientation(quat_t a, quat_t b);
    return (a == b) || (a.w == -b.w && a.x == -b.x && a.y == -b.y && a.z == -b.z);
  endfunction

  // Horizons in the past, so the first query goes out as early as the unit allows.
  task automatic late_past_horizons();
    settings[0].lead = 3000000;
    settings[0].event_delay = 0;
    settings[0].ll_offset = 2000000;
    settings[0].ll_lead = 1000000;
    settings[0].reread = 1'b0;
  endtask

  task automatic late_cases();
    real a[4];
    real b[4];
    real c[4];
    real d[4];
    longint stamp;
    int drops_before;
    int done_before;
    int seconds_before;
    smooth_result_t plain;
    smooth_result_t late;
    stream_settings no_budget;
    ready_percent = 100;
    settings[0].ll_en = 1'b1;
    settings[0].eis_en = 1'b0;
    settings[0].ll_span = 24'h12_3456;
    chain_quat(1, 0.4, 2, -0.3, 3, 0.2, a);
    chain_quat(1, 0.4, 2, 0.2, 3, 0.2, b);

    // Following frame with the exposure horizon the lower: first query in the eighth cycle,
    // and without stabilization q_v is the prediction itself.
    late_past_horizons();
    late_frame(a, b);
    check(first_query_cycle[0] == start_cycle[0] + 7, $sformatf(
          "first query %0d cycles after the start pulse, expected 8",
          first_query_cycle[0] - start_cycle[0] + 1));
    check(fo_q_last[0] == last_qp[0] && !fo_clamped_last[0], $sformatf(
          "without stabilization q_virtual %h, prediction %h", fo_q_last[0], last_qp[0]));
    check(horizon_kind[0] == 1, "exposure horizon not the lower one");

    // following frame with the scan-out horizon the lower, then a re-read frame that takes it
    // although it is the higher
    settings[0].ll_lead = 4000000;
    settings[0].ll_span = 24'hff_ffff;
    late_frame(a, b);
    check(horizon_kind[1] == 1, "scan-out horizon not the lower one");
    settings[0].ll_lead = 1000000;
    settings[0].reread = 1'b1;
    settings[0].ll_span = 0;
    late_frame(a, b);
    check(horizon_kind[2] == 1, "re-read horizon not taken");

    // A negative latch lead puts the horizon ahead of the newest sample, so the queries wait.
    settings[0].ll_lead = -500000;
    settings[0].ll_span = 24'h00_0001;
    late_frame(b, a);
    check(fo_q_last[0] == last_qp[0], "waiting frame: q_virtual is not the prediction");

    // A horizon on a sample stamp waits for the sample after it.
    stamp = ((timebase + 700000) / SAMPLE_TICKS) * SAMPLE_TICKS;
    settings[0].ll_lead = 0;
    settings[0].ll_offset = 1000000;
    force_sof[0] = stamp - 1000000;
    late_frame(a, b);
    force_sof[0] = -1;
    check(exp_horizon[0] == stamp, "horizon not on the stamp");
    late_past_horizons();

    // The rows' turn budget: a yaw that moves the right corners by about 0.8 of the x margin
    // clamps once the budget takes 50 of its 120 pixels, and without the budget it does not.
    settings[0].margin_x = 120;
    settings[0].margin_y = 80;
    settings[0].ll_budget = 12250;
    axis_quat(2, 2.5, c);
    qmul_real(a, c, d);
    no_budget = new settings[0];
    no_budget.ll_budget = 0;
    plain = late_step(no_budget, 1'b1, a, d, a, 1'b0, a, 1'b0, -1);
    late = late_step(settings[0], 1'b1, a, d, a, 1'b0, a, 1'b0, -1);
    check(!plain.clamped && late.clamped, $sformatf(
          "budget case set up wrongly: excess %.3f without the budget, %.3f with it",
          plain.excess, late.excess));
    late_frame(a, d);
    check(fo_clamped_last[0], "budget and rotation beyond the margin: not clamped");
    settings[0].ll_budget = 0;
    late_frame(a, d);
    check(!fo_clamped_last[0] && fo_q_last[0] == last_qp[0], "no budget: clamped or not q_p");
    settings[0].ll_budget = 12250;

    // With stabilization the budget is not taken. A frame without late latch first, so the
    // next one finds no valid q_v and takes q_p through the clamp.
    settings[0].eis_en = 1'b1;
    settings[0].ll_en = 1'b0;
    directed_frame(0, a, 1'b0);
    settings[0].ll_en = 1'b1;
    late_frame(a, d);
    check(!fo_clamped_last[0] && fo_q_last[0] == last_qp[0], $sformatf(
          "stabilization on, first late-latch frame: clamped %0b, q_virtual %h, q_p %h",
          fo_clamped_last[0], fo_q_last[0], last_qp[0]));
    // rotation alone beyond the margin, with the filter running and without it
    axis_quat(2, 10.0, c);
    qmul_real(a, c, d);
    late_frame(a, d);
    check(fo_clamped_last[0], "stabilization on: rotation beyond the margin not clamped");
    settings[0].ll_en = 1'b0;
    directed_frame(0, a, 1'b0);
    settings[0].ll_en = 1'b1;
    late_frame(a, d);
    check(fo_clamped_last[0], "stabilization on, first frame: rotation beyond the margin not clamped");
    // roll and pitch against the y budget without stabilization
    settings[0].eis_en = 1'b0;
    settings[0].margin_y = 110;
    chain_quat(1, 1.5, 3, 1.2, 2, 0.0, c);
    qmul_real(a, c, d);
    late_frame(a, d);
    check(fo_clamped_last[0], "pitch and roll with the y budget: not clamped");
    settings[0].ll_budget = 0;
    late_frame(a, d);
    check(!fo_clamped_last[0], "pitch and roll without the budget: clamped");
    settings[0].margin_y = 80;

    // The filter works on the prediction: its result must differ from a filter on q_m.
    settings[0].eis_en = 1'b1;
    settings[0].margin_x = 400;
    settings[0].margin_y = 400;
    settings[0].coef = '{20000, 20000, 20000, 20000, 20000, 20000, 20000, 20000};
    late_frame(a, a);
    for (int k = 0; k < 4; k++) begin
      real got[4];
      real q_m[4];
      real q_p[4];
      settings[0].lock = k[1];
      chain_quat(1, 0.5 + k, 2, 1.0, 3, 0.3 * k, c);
      chain_quat(1, -1.0, 2, 2.5 - k, 3, 0.2, d);
      quat_to_real(to_q230(c), q_m);
      quat_to_real(to_q230(d), q_p);
      plain = late_step(settings[0], 1'b1, q_m, q_m, model_q_v[0], 1'b1, model_q_ref[0],
                        model_ref_ok[0], -1);
      late_frame(c, d);
      quat_to_real(fo_q_last[0], got);
      check(align_lsb(got, plain.q_virtual) > 4.0 * Q_TOL_LSB, $sformatf(
            "filter case %0d: result within %.1f LSB of a filter on q_m", k,
            align_lsb(got, plain.q_virtual)));
    end

    // ll_en toggles: the state of the other kind is invalid both ways.
    settings[0].lock = 1'b1;
    settings[0].ll_en = 1'b0;
    repeat (3) directed_frame(0, a, 1'b0);
    check(model_ref_ok[0], "lock reference not captured");
    settings[0].ll_en = 1'b1;
    late_frame(a, b);
    check(fo_q_last[0] == last_qp[0] && !fo_clamped_last[0],
          "first late-latch frame after frames without: q_virtual is not q_p");
    late_frame(b, a);
    settings[0].ll_en = 1'b0;
    directed_frame(0, b, 1'b0);
    check(fo_q_last[0] == last_qm[0] && !fo_clamped_last[0],
          "first frame without late latch after late latch: q_virtual is not q_m");
    directed_frame(0, a, 1'b0);

    // A drop between the two queries: the scan-out query still goes out, nothing is stored,
    // and the next frame starts from the last accepted one.
    settings[0].ll_en = 1'b1;
    settings[0].lock = 1'b0;
    late_frame(a, b);
    for (int k = 0; k < 2; k++) begin
      drops_before = drops;
      done_before = frames_done[0];
      seconds_before = seconds_after_drop;
      forced_q[0] = c;
      forced_p[0] = d;
      hold_second = 1'b1;
      start_frame(0);
      repeat (4000) begin
        if (ready_percent == 0) break;
        @(posedge clk);
      end
      check(ready_percent == 0, "exposure query never accepted");
      if (k == 0) begin
        drop_stream(0);
      end else begin
        // a new start replaces the frame instead
        forced_q[0] = b;
        forced_p[0] = a;
        start_frame(0);
      end
      repeat (100) @(posedge clk);
      check(seconds_after_drop == seconds_before, "scan-out query accepted with the port held");
      ready_percent = 100;
      repeat (400) @(posedge clk);
      check(seconds_after_drop == seconds_before + 1, "no scan-out query after the drop");
      if (k == 0) begin
        check(frames_done[0] == done_before && drops == drops_before + 1,
              "dropped frame produced a result");
      end else begin
        repeat (4000) begin
          if (!outstanding[0]) break;
          @(posedge clk);
        end
        check(frames_done[0] == done_before + 1, "replacing frame not taken");
      end
      late_frame(c, d);
    end
    forced_p_on[0] = 1'b0;

    check(seconds_after_drop == 2, $sformatf("%0d scan-out queries after a drop",
                                             seconds_after_drop));
    check(ll_clamped_off > 0, "no frame clamped without stabilization");
  endtask

  // HORIZONS BELOW ZERO
  // Frames within a lead of the timebase's start, first on an empty history (newest stamp 0)
  // and then on a running one. Each horizon is checked against the query's field by the
  // responder, and the waits by the give-up count and the cycle of the first query.
  task automatic early_frame(string what, longint sof, bit ll, bit expect_give_up);
    int giveups_before;
    real a[4];
    real b[4];
    chain_quat(1, 0.4, 2, -0.3, 3, 0.2, a);
    chain_quat(1, 0.4, 2, 0.2, 3, 0.2, b);
    giveups_before = giveups;
    force_sof[0] = sof;
    settings[0].ll_en = ll;
    if (ll) begin
      late_frame(a, b);
    end else begin
      directed_frame(0, a, 1'b0);
    end
    check(exp_horizon[0] == 0, $sformatf("%s: test horizon %0d, not zero", what, exp_horizon[0]));
    check(giveups == giveups_before + int'(expect_give_up), $sformatf(
          "%s: %0d give-ups, expected %0d", what, giveups - giveups_before, expect_give_up));
    if (!expect_give_up) begin
      check(first_query_cycle[0] == start_cycle[0] + (ll ? 7 : 5), $sformatf(
            "%s: first query %0d cycles after the start pulse", what,
            first_query_cycle[0] - start_cycle[0] + 1));
    end
  endtask

  task automatic early_horizon_cases();
    ready_percent = 100;
    settings[0].eis_en = 1'b0;
    settings[0].lead = 3000000;
    settings[0].event_delay = 0;
    settings[0].ll_span = 24'h12_3456;

    // Empty history: the non-strict test passes at once, the strict one waits to the limit.
    early_frame("empty history, exposure horizon", 0, 1'b0, 1'b0);
    settings[0].ll_offset = 2000000;
    settings[0].ll_lead = 1000000;
    settings[0].reread = 1'b0;
    early_frame("empty history, late latch", 1000, 1'b1, 1'b1);

    stall_until = cycle;
    repeat (10) @(posedge clk);
    check(newest_stamp[0] > 0, "history still empty");

    early_frame("exposure horizon", 2000, 1'b0, 1'b0);
    // the exposure term below zero, the scan-out term above
    early_frame("late latch, exposure term", 3000, 1'b1, 1'b0);
    // the scan-out term below zero, the exposure term above
    settings[0].lead = -100000;
    settings[0].ll_offset = 500000;
    settings[0].ll_lead = 2000000;
    early_frame("late latch, scan-out term", 4000, 1'b1, 1'b0);
    settings[0].reread = 1'b1;
    early_frame("re-read, scan-out term", 5000, 1'b1, 1'b0);
    settings[0].reread = 1'b0;
    settings[0].lead = 3000000;
    early_frame("late latch, both terms", 6000, 1'b1, 1'b0);
    force_sof[0] = -1;
    forced_p_on[0] = 1'b0;
  endtask

  // MARGIN EXHAUSTION CASES
  // The source point of output pixel (u, v) of stream n for the measured and virtual cameras,
  // by Output mapping with a divide, independent of the clamp's own test.
  function automatic void source_point(int n, int u, int v, real q_m[4], real q_v[4], output real x,
                                       output real y);
    real cm[4];
    real c[4];
    real d[3];
    real s[3];
    real uu;
    real cr[3];
    real ud;
    real fxr;
    real fyr;
    real cxr;
    real cyr;
    fxr = real'(settings[n].fx) / 65536.0;
    fyr = real'(settings[n].fy) / 65536.0;
    cxr = real'(settings[n].cx) / 65536.0;
    cyr = real'(settings[n].cy) / 65536.0;
    qconj_real(q_m, cm);
    qmul_real(cm, q_v, c);
    qnorm_real(c);
    d[0] = (real'(settings[n].crop_x) / 256.0 + real'(settings[n].scale_x) / 65536.0
            * (real'(u) + 0.5) - 0.5 - cxr) / fxr;
    d[1] = (real'(settings[n].crop_y) / 256.0 + real'(settings[n].scale_y) / 65536.0
            * (real'(v) + 0.5) - 0.5 - cyr) / fyr;
    d[2] = 1.0;
    uu = c[1] * c[1] + c[2] * c[2] + c[3] * c[3];
    cr = '{c[2] * d[2] - c[3] * d[1], c[3] * d[0] - c[1] * d[2], c[1] * d[1] - c[2] * d[0]};
    ud = c[1] * d[0] + c[2] * d[1] + c[3] * d[2];
    for (int a = 0; a < 3; a++) s[a] = (c[0] * c[0] - uu) * d[a] + 2.0 * ud * c[a+1] + 2.0 * c[0] * cr[a];
    x = cxr + fxr * s[0] / s[2];
    y = cyr + fyr * s[1] / s[2];
  endfunction

  // The reported case: a 312x312 source at 30 degrees of half field, the output 256x256 at
  // scale 1.0 with margins of 27, every coefficient 0x0100, the camera still in frame 0 and
  // panned by 0.2 to 0.32 rad for frame 1. Then margins of 26 to 40, half fields of 28 to 34
  // degrees, yaw with pitch and roll, and a principal point off the center. Every corner's
  // source point must lie inside the crop grown by its margins, and the clamp must reach it.
  task automatic margin_case(real half_deg, int margin, real yaw, real pitch, real roll,
                             real offset_x, real offset_y, string what);
    real still[4];
    real q[4];
    real q_m[4];
    real got[4];
    real x;
    real y;
    real x_lo;
    real x_hi;
    real y_lo;
    real y_hi;
    real reach;
    int w;
    int clamps_before;
    settings[0].out_w = 256;
    settings[0].out_h = 256;
    settings[0].scale_x = 65536;
    settings[0].scale_y = 65536;
    settings[0].margin_x = margin;
    settings[0].margin_y = margin;
    settings[0].fx = longint'(127.5 / $tan(half_deg * PI / 180.0) * 65536.0 + 0.5);
    settings[0].fy = settings[0].fx;
    settings[0].coef = '{256, 256, 256, 256, 256, 256, 256, 256};
    settings[0].lock = 1'b0;
    w = 256 + 2 * margin + 2;
    settings[0].crop_x = (margin + 1) * 256;
    settings[0].crop_y = (margin + 1) * 256;
    settings[0].cx = (longint'(w - 1) <<< 15) + longint'(offset_x * 65536.0);
    settings[0].cy = (longint'(w - 1) <<< 15) + longint'(offset_y * 65536.0);
    still = '{1.0, 0.0, 0.0, 0.0};
    chain_quat(2, yaw * 180.0 / PI, 1, pitch * 180.0 / PI, 3, roll * 180.0 / PI, q);
    settings[0].eis_en = 1'b0;
    directed_frame(0, still, 1'b0);
    settings[0].eis_en = 1'b1;
    clamps_before = clamps_seen;
    directed_frame(0, q, 1'b0);
    check(clamps_seen == clamps_before + 1, $sformatf("%s: frame 1 not clamped", what));
    quat_to_real(last_qm[0], q_m);
    quat_to_real(fo_q_last[0], got);
    // the crop grown by its margins, through the outer pixel centers
    x_lo = real'(margin + 1) - real'(margin);
    x_hi = real'(margin + 1) + 255.0 + real'(margin);
    y_lo = x_lo;
    y_hi = x_hi;
    reach = -1.0e9;
    for (int k = 0; k < 4; k++) begin
      source_point(0, k[0] ? 255 : 0, k[1] ? 255 : 0, q_m, got, x, y);
      check(x >= x_lo - 1.0 / 64.0 && x <= x_hi + 1.0 / 64.0 && y >= y_lo - 1.0 / 64.0
            && y <= y_hi + 1.0 / 64.0, $sformatf(
            "%s: pixel (%0d, %0d) takes its source point at (%.2f, %.2f), outside %.1f..%.1f on a %0dx%0d source",
            what, k[0] ? 255 : 0, k[1] ? 255 : 0, x, y, x_lo, x_hi, w, w));
      if (x_lo - x > reach) reach = x_lo - x;
      if (x - x_hi > reach) reach = x - x_hi;
      if (y_lo - y > reach) reach = y_lo - y;
      if (y - y_hi > reach) reach = y - y_hi;
    end
    // The search stops within a step of 1/4096 of the correction, well under a pixel here.
    check(reach > -0.5, $sformatf("%s: the clamped crop stays %.3f pixels short of its margin",
                                  what, -reach));
    $display("%s: clamped corner %.3f pixels from the margin", what, reach);
  endtask

  task automatic margin_cases();
    margin_case(30.0, 27, 0.2, 0.0, 0.0, 0.0, 0.0, "reported case, 0.2 rad");
    margin_case(30.0, 27, 0.26, 0.0, 0.0, 0.0, 0.0, "reported case, 0.26 rad");
    margin_case(30.0, 27, 0.32, 0.0, 0.0, 0.0, 0.0, "reported case, 0.32 rad");
    margin_case(30.0, 27, -0.25, 0.0, 0.0, 0.0, 0.0, "reported case, left");
    for (int k = 0; k < 8; k++) begin
      int margin;
      real half;
      margin = 26 + 2 * k;
      half = 28.0 + 0.75 * real'(k);
      margin_case(half, margin, 0.2 + 0.015 * real'(k), 0.0, 0.0, 0.0, 0.0,
                  $sformatf("margin %0d, half field %.2f, yaw", margin, half));
      margin_case(half, margin, 0.15 + 0.02 * real'(k), (k[0] ? -0.12 : 0.12), 0.0, 0.0, 0.0,
                  $sformatf("margin %0d, half field %.2f, yaw and pitch", margin, half));
      margin_case(half, margin, (k[1] ? -0.1 : 0.1), 0.08, (k[0] ? 0.15 : -0.15), 0.0, 0.0,
                  $sformatf("margin %0d, half field %.2f, yaw, pitch and roll", margin, half));
    end
    margin_case(34.0, 32, 0.22, -0.16, 0.0, 0.0, 0.0, "margin 32, half field 34, yaw and pitch");
    margin_case(31.0, 30, 0.25, 0.05, 0.02, 9.5, -6.25, "principal point off the center");
    margin_case(31.0, 30, -0.2, -0.1, 0.0, -12.0, 7.0, "principal point off the other way");
  endtask

  // ROW BUDGET CASES
  // Late latch without stabilization on a 256x256 output at scale 1.0, centered on a source
  // of 258 + 2 margin pixels with the principal point at its center.
  task automatic budget_geometry(int margin, longint f, int ll_budget);
    int w;
    settings[0].out_w = 256;
    settings[0].out_h = 256;
    settings[0].scale_x = 65536;
    settings[0].scale_y = 65536;
    settings[0].margin_x = margin;
    settings[0].margin_y = margin;
    settings[0].fx = f;
    settings[0].fy = f;
    w = 256 + 2 * margin + 2;
    settings[0].crop_x = (margin + 1) * 256;
    settings[0].crop_y = (margin + 1) * 256;
    settings[0].cx = longint'(w - 1) <<< 15;
    settings[0].cy = longint'(w - 1) <<< 15;
    settings[0].lens_en = 1'b0;
    settings[0].lock = 1'b0;
    settings[0].eis_en = 1'b0;
    settings[0].ll_en = 1'b1;
    settings[0].ll_budget = ll_budget;
    late_past_horizons();
  endtask

  // Test value of correction c at the rooms of row budget row, and at the rooms of the
  // small-angle rule that the smoother had before, bx = b (2 fx + out_h scale_y) / 2^20.
  function automatic void budget_excess(real c[4], int row, output real with_turn, output real small_angle);
    bit front;
    settings[0].take_row(row);
    with_turn = settings[0].clamp_worst(c, 1.0, front);
    settings[0].cut_x = real'(settings[0].ll_budget) * (2.0 * real'(settings[0].fx)
        + real'(settings[0].out_h) * real'(settings[0].scale_y)) / 65536.0 / 1048576.0;
    settings[0].cut_y = real'(settings[0].ll_budget) * (2.0 * real'(settings[0].fy)
        + real'(settings[0].out_w) * real'(settings[0].scale_x)) / 65536.0 / 1048576.0;
    small_angle = settings[0].clamp_worst(c, 1.0, front);
    settings[0].cut_x = 0.0;
    settings[0].cut_y = 0.0;
  endfunction

  // One late-latch frame at q_m = identity and q_p = c, with its row budget and clamp.
  task automatic budget_frame(string what, real c[4], bit expect_clamp);
    real still[4];
    int lo;
    int hi;
    still = '{1.0, 0.0, 0.0, 0.0};
    settings[0].row_range(lo, hi);
    late_frame(still, c);
    check(fo_row_last[0] >= lo && fo_row_last[0] <= hi, $sformatf(
          "%s: row budget %0d, expected %0d..%0d", what, fo_row_last[0], lo, hi));
    check(fo_clamped_last[0] == expect_clamp, $sformatf(
          "%s: clamped %0b, expected %0b", what, fo_clamped_last[0], expect_clamp));
    $display("%s: row budget %0d (model %0d..%0d, ll_budget %0d), clamped %0b", what,
             fo_row_last[0], lo, hi, settings[0].ll_budget, fo_clamped_last[0]);
  endtask

  task automatic budget_cases(string which);
    real still[4];
    real c[4];
    real with_turn;
    real small_angle;
    real eps;
    real tx;
    real ty;
    int lo;
    int hi;
    ready_percent = 100;
    still = '{1.0, 0.0, 0.0, 0.0};
    unique case (which)
      // The reported settings: 314x314 source, fx = fy = 220.8 and margins of 28. The turn of
      // ll_budget 42,082 moves the edge of the grown crop by about 55 pixels, so the budget is
      // lowered to b_fit and the rooms are used up.
      "defect": begin
        budget_geometry(28, longint'(220.8 * 65536.0 + 0.5), 42082);
        settings[0].row_range(lo, hi);
        check(hi < 42082 && hi > 20000, $sformatf("defect: model b_fit %0d", hi));
        budget_frame("defect, no correction", still, 1'b0);
        axis_quat(2, 1.0, c);
        budget_frame("defect, yaw 1 degree", c, 1'b1);
        check(fo_q_last[0] != last_qp[0], "defect: yaw 1 degree taken whole");
        axis_quat(1, -0.5, c);
        budget_frame("defect, pitch -0.5 degree", c, 1'b1);
      end
      // A budget that fits keeps ll_budget, and its rooms take the real shift at the edge of
      // the field, about twice the small-angle figure: a yaw of 3.4 degrees fits the old rooms
      // and not the new ones.
      "fits": begin
        budget_geometry(28, longint'(220.8 * 65536.0 + 0.5), 10000);
        settings[0].row_range(lo, hi);
        check(lo == 10000 && hi == 10000, $sformatf("fits: model row budget %0d..%0d", lo, hi));
        eps = settings[0].clamp_eps();
        for (int sign = -1; sign <= 1; sign += 2) begin
          axis_quat(2, 3.4 * real'(sign), c);
          budget_excess(c, 10000, with_turn, small_angle);
          check(with_turn > eps && small_angle < -eps, $sformatf(
                "fits: case set up wrongly, test value %.3f with the rows' shift, %.3f without",
                with_turn, small_angle));
          budget_frame($sformatf("fits, yaw %0d x 3.4 degrees", sign), c, 1'b1);
        end
        axis_quat(2, 1.5, c);
        budget_frame("fits, yaw 1.5 degrees", c, 1'b0);
        check(fo_q_last[0] == last_qp[0], "fits: yaw 1.5 degrees not taken whole");
      end
      // The table's stretch across makes x the limiting axis: the budget is lowered to the x
      // fit, and the y room keeps what the y turn leaves.
      "lens": begin
        budget_geometry(60, longint'(220.8 * 65536.0 + 0.5), 40000);
        settings[0].lens_en = 1'b1;
        settings[0].lens_scale_x = 1 << 22;
        settings[0].lens_scale_y = 1 << 22;
        settings[0].kxx = 64;
        settings[0].kxy = 16;
        settings[0].kyx = 0;
        settings[0].kyy = 0;
        settings[0].lens_ex = 4 * 256;
        settings[0].lens_ey = 2 * 256;
        settings[0].row_shift(tx, ty);
        settings[0].row_range(lo, hi);
        check(hi == int'($floor(1048576.0 * 56.0 / tx)) && 1048576.0 * 58.0 / ty > real'(hi + 1000),
              $sformatf("lens: x is not the limiting axis (Tx %.2f, Ty %.2f, budget %0d)", tx, ty,
                        hi));
        eps = settings[0].clamp_eps();
        axis_quat(2, 2.0, c);
        budget_excess(c, hi, with_turn, small_angle);
        check(with_turn > eps && small_angle < -eps, $sformatf(
              "lens: case set up wrongly, test value %.3f with the rows' shift, %.3f without",
              with_turn, small_angle));
        budget_frame("lens, yaw 2 degrees", c, 1'b1);
        budget_frame("lens, no correction", still, 1'b0);
      end
      // A margin that the table uses up: b_fit is zero, so no row turns and the rooms are
      // what the table leaves.
      "used_up": begin
        budget_geometry(28, longint'(220.8 * 65536.0 + 0.5), 30000);
        settings[0].lens_en = 1'b1;
        settings[0].lens_scale_x = 1 << 22;
        settings[0].lens_scale_y = 1 << 22;
        settings[0].kxx = 16;
        settings[0].kxy = 0;
        settings[0].kyx = 0;
        settings[0].kyy = 16;
        settings[0].lens_ex = 28 * 256 + 64;
        settings[0].lens_ey = 2 * 256;
        settings[0].row_range(lo, hi);
        check(lo == 0 && hi == 0, $sformatf("used up: model row budget %0d..%0d", lo, hi));
        budget_frame("used up, no correction", still, 1'b0);
        axis_quat(1, 1.0, c);
        budget_frame("used up, pitch 1 degree", c, 1'b1);
        settings[0].lens_ex = 28 * 256;
        budget_frame("used up exactly, pitch 1 degree", c, 1'b1);
        check(fo_row_last[0] == 0, "used up exactly: row budget not zero");
        // with the table off the same bank keeps its budget
        settings[0].lens_en = 1'b0;
        settings[0].ll_budget = 5000;
        budget_frame("table off, no correction", still, 1'b0);
        check(fo_row_last[0] == 5000, "table off: row budget not ll_budget");
      end
      default: $fatal(1, "unknown budget case %s", which);
    endcase
    // with stabilization or without late latch the row budget is zero
    settings[0].eis_en = 1'b1;
    late_frame(still, still);
    check(fo_row_last[0] == 0, "stabilization on: row budget not zero");
    settings[0].eis_en = 1'b0;
    settings[0].ll_en = 1'b0;
    directed_frame(0, still, 1'b0);
    check(fo_row_last[0] == 0, "late latch off: row budget not zero");
    forced_p_on[0] = 1'b0;
  endtask

  // Row budgets over random geometry: focal lengths of 16 to 16,000 pixels, output sizes,
  // scales, margins up to 4,096, an off-center principal point, the table and budgets up to
  // 65,535. Each frame has no correction but the rounding of its answers, so the clamp runs
  // against rooms of zero where the budget is lowered to b_fit.
  task automatic budget_sweep();
    real still[4];
    real a;
    real b;
    real tx;
    real ty;
    int tried;
    int fit;
    still = '{1.0, 0.0, 0.0, 0.0};
    ready_percent = 100;
    tried = 0;
    while (tried < frames_per_stream) begin
      real focal;
      settings[0] = new();
      settings[0].out_w = 256 + 4 * $urandom_range(960);
      settings[0].out_h = 256 + 2 * $urandom_range(1920);
      settings[0].scale_x = 16384 + $urandom_range(114688);
      settings[0].scale_y = ($urandom_range(1) == 0) ? settings[0].scale_x
                                                     : 16384 + $urandom_range(114688);
      settings[0].margin_x = ($urandom_range(3) == 0) ? $urandom_range(4096) : $urandom_range(300);
      settings[0].margin_y = ($urandom_range(3) == 0) ? $urandom_range(4096) : $urandom_range(300);
      focal = 16.0 * $pow(1000.0, real'($urandom_range(1000)) / 1000.0);
      settings[0].fx = longint'(focal * 65536.0) + longint'($urandom_range(65535));
      settings[0].fy = longint'(real'(settings[0].fx) * (0.8 + real'($urandom_range(450)) / 1000.0));
      settings[0].place();
      settings[0].cx += longint'($urandom_range(2000)) * 4096 - 4096000;
      settings[0].cy += longint'($urandom_range(2000)) * 4096 - 4096000;
      if ($urandom_range(1) == 0) random_lens(0);
      if ($urandom_range(3) == 0) begin
        settings[0].kxx = $urandom_range(32768);
        settings[0].kyy = $urandom_range(32768);
      end
      settings[0].ll_en = 1'b1;
      settings[0].eis_en = 1'b0;
      late_past_horizons();
      // The clamp holds test points within 4 fx and 4 fy of the principal point, a field of
      // view below 152 degrees, as the mesh requires.
      settings[0].row_reach(a, b, tx, ty);
      if (a >= 3.9 || b >= 3.9) continue;
      // budgets far above b_fit, at it within two units, and below it
      fit = settings[0].fit_budget();
      unique case ($urandom_range(2))
        0: settings[0].ll_budget = $urandom_range(65535);
        1: settings[0].ll_budget = fit + $urandom_range(4) - 2;
        default: settings[0].ll_budget = $urandom_range(fit);
      endcase
      if (settings[0].ll_budget < 0) settings[0].ll_budget = 0;
      if (settings[0].ll_budget > 65535) settings[0].ll_budget = 65535;
      late_frame(still, still);
      tried++;
    end
  endtask

  // LENS TABLE CASES
  // A frame at p without stabilization, so q_v is p exactly, then a frame at q with it.
  task automatic lens_pair(real p[4], real q[4]);
    settings[0].eis_en = 1'b0;
    directed_frame(0, p, 1'b0);
    settings[0].eis_en = 1'b1;
    directed_frame(0, q, 1'b0);
  endtask

  // The frame at q with the table set, against the same frame without it: the design must
  // follow the table model, and differ from the plain result exactly where the table should
  // change the margin use.
  // expect_change: 1 the table must change the result, 0 it must not, -1 as the model says.
  int lens_changes;

  task automatic lens_term(string what, real p[4], real q[4], int expect_change);
    real q_m[4];
    real p_lanes[4];
    real got[4];
    real d_models;
    real d_plain;
    smooth_result_t with_table;
    smooth_result_t plain;
    settings[0].eis_en = 1'b0;
    directed_frame(0, p, 1'b0);
    settings[0].eis_en = 1'b1;
    quat_to_real(to_q230(q), q_m);
    p_lanes = model_q_v[0];
    with_table = smooth_step(settings[0], q_m, p_lanes, 1'b1, p_lanes, 1'b0, -1);
    settings[0].lens_en = 1'b0;
    plain = smooth_step(settings[0], q_m, p_lanes, 1'b1, p_lanes, 1'b0, -1);
    settings[0].lens_en = 1'b1;
    directed_frame(0, q, 1'b0);
    quat_to_real(fo_q_last[0], got);
    d_models = align_lsb(with_table.q_virtual, plain.q_virtual);
    d_plain = align_lsb(got, plain.q_virtual);
    if (expect_change >= 0) begin
      check((d_models > 4.0 * Q_TOL_LSB) == (expect_change == 1), $sformatf(
            "%s: the table moves the model result by %.1f LSB (excess %.4f, without %.4f)",
            what, d_models, with_table.excess, plain.excess));
    end
    if (d_models > 4.0 * Q_TOL_LSB) lens_changes++;
    if (d_models > 4.0 * Q_TOL_LSB) begin
      check(d_plain > 4.0 * Q_TOL_LSB, $sformatf("%s: result only %.1f LSB from the one without the table",
                                        what, d_plain));
    end else begin
      check(d_plain <= Q_TOL_LSB, $sformatf("%s: result %.1f LSB from the one without the table",
                                            what, d_plain));
    end
  endtask

  // A margin that the table uses up: any correction on that axis clamps to q_m exactly.
  task automatic lens_used_up(string what, real p[4], real q[4], bit expect_zero);
    lens_pair(p, q);
    if (expect_zero) begin
      check(fo_clamped_last[0] && (fo_q_last[0] == last_qm[0]), $sformatf(
            "%s: clamped %0b, q_virtual %h, q_m %h", what, fo_clamped_last[0], fo_q_last[0],
            last_qm[0]));
    end else begin
      check(fo_q_last[0] != last_qm[0], $sformatf("%s: correction removed", what));
    end
  endtask

  task automatic used_up_or_pair(string what, real p[4], real q[4], bit used_up);
    if (used_up) begin
      lens_used_up(what, p, q, 1'b1);
    end else begin
      lens_pair(p, q);
      check(fo_clamped_last[0], $sformatf("%s: not clamped", what));
    end
  endtask

  task automatic set_table(int kxx, int kxy, int kyx, int kyy, int ex, int ey);
    settings[0].lens_en = 1'b1;
    settings[0].kxx = kxx;
    settings[0].kxy = kxy;
    settings[0].kyx = kyx;
    settings[0].kyy = kyy;
    settings[0].lens_ex = ex;
    settings[0].lens_ey = ey;
  endtask

  task automatic lens_cases();
    real p[4];
    real q[4];
    quat_t plain_q[$];
    bit plain_clamped[$];
    string axis_name[4] = '{"", "pitch", "yaw", "roll"};
    settings[0].margin_x = 16;
    settings[0].margin_y = 12;
    // just under 0.25 and 0.125 cells per pixel, so the rounding up shows
    settings[0].lens_scale_x = 4194301;
    settings[0].lens_scale_y = 2097147;
    chain_quat(1, 0.3, 2, -0.2, 3, 0.1, p);

    // A zero table equals no table, bit for bit, and without the enable the stretch values
    // and extents are not read.
    for (int pass = 0; pass < 3; pass++) begin
      if (pass == 0) begin
        settings[0].lens_en = 1'b0;
      end else if (pass == 1) begin
        set_table(0, 0, 0, 0, 0, 0);
        settings[0].lens_scale_x = 116508;
      end else begin
        set_table(900, 700, 500, 300, 3000, 2500);
        settings[0].lens_en = 1'b0;
      end
      for (int k = 0; k < 6; k++) begin
        chain_quat(1, 0.3 + 0.4 * real'(k), 2, -0.2 - 0.7 * real'(k), 3, 0.1 + 0.5 * real'(k), q);
        lens_pair(p, q);
        if (pass == 0) begin
          plain_q.push_back(fo_q_last[0]);
          plain_clamped.push_back(fo_clamped_last[0]);
        end else begin
          check(fo_q_last[0] == plain_q[k] && fo_clamped_last[0] == plain_clamped[k], $sformatf(
                "zero table pass %0d frame %0d: %h clamped %0b, without the table %h %0b", pass,
                k, fo_q_last[0], fo_clamped_last[0], plain_q[k], plain_clamped[k]));
        end
      end
    end
    settings[0].lens_scale_x = 4194301;

    // Each stretch value alone, against a correction about each axis of each sign. Yaw moves
    // the crop across (kxx, kyx), pitch down (kyy, kxy), roll both.
    p = '{1.0, 0.0, 0.0, 0.0};
    for (int term = 0; term < 4; term++) begin
      int value;
      value = 70 + 13 * term;
      unique case (term)
        0: set_table(value, 0, 0, 0, 0, 0);
        1: set_table(0, value, 0, 0, 0, 0);
        2: set_table(0, 0, value, 0, 0, 0);
        default: set_table(0, 0, 0, value, 0, 0);
      endcase
      // The rooms make the axis that the term stretches the one that sets the use, under roll
      // too, and every frame is clamped, so the result follows the use.
      settings[0].margin_x = (term == 0) ? 6 : (term == 1) ? 3 : 16;
      settings[0].margin_y = (term == 2) ? 5 : 12;
      // Each term moves the test of its own axis directly and the other through the keystone
      // of yaw or pitch, so the model says which frames change, and every term changes some.
      lens_changes = 0;
      for (int axis = 1; axis < 4; axis++) begin
        for (int sign = -1; sign <= 1; sign += 2) begin
          axis_quat(axis, real'(sign) * ((axis == 3) ? 3.0 : 4.0), q);
          lens_term($sformatf("k term %0d alone, %s %0d", term, axis_name[axis], sign), p, q,
                    (axis == 3) ? 1 : -1);
        end
      end
      check(lens_changes >= 4, $sformatf("k term %0d alone changes only %0d frames", term,
                                         lens_changes));
    end

    // All four terms with mixed signs of the three axes.
    settings[0].margin_x = 16;
    settings[0].margin_y = 12;
    set_table(90, 35, 28, 75, 0, 0);
    for (int k = 0; k < 8; k++) begin
      chain_quat(1, (k[0] ? 1.7 : -1.7), 2, (k[1] ? -2.3 : 2.3), 3, (k[2] ? 0.9 : -0.9), q);
      lens_term($sformatf("all terms, signs %0d", k), p, q, 1'b1);
    end

    // Extents: half the margin, then the margin used up to 1/256 pixel, exactly, and past it.
    set_table(40, 10, 10, 40, 8 * 256 + 77, 0);
    axis_quat(2, 1.5, q);
    lens_term("ex half the margin", p, q, 1'b1);
    set_table(40, 10, 10, 40, 0, 5 * 256 + 33);
    axis_quat(1, -1.5, q);
    lens_term("ey half the margin", p, q, 1'b1);
    // A room of 1/256 pixel keeps a sliver of the correction, which the model decides; a room
    // used up whole takes out every correction that moves a test point outward.
    for (int k = 0; k < 3; k++) begin
      int over;
      over = (k == 0) ? -1 : (k == 1) ? 0 : 700;
      set_table(40, 0, 0, 40, 16 * 256 + over, 0);
      axis_quat(2, -0.6, q);
      used_up_or_pair($sformatf("ex margin and %0d/256, yaw", over), p, q, over >= 0);
      // pitch moves the corners of one edge outward in x too (the keystone)
      axis_quat(1, 0.6, q);
      used_up_or_pair($sformatf("ex margin and %0d/256, pitch", over), p, q, over >= 0);
      set_table(40, 0, 0, 40, 0, 12 * 256 + over);
      axis_quat(1, 0.6, q);
      used_up_or_pair($sformatf("ey margin and %0d/256, pitch", over), p, q, over >= 0);
      axis_quat(3, -0.4, q);
      used_up_or_pair($sformatf("ey margin and %0d/256, roll", over), p, q, over >= 0);
    end
    // a room of half a pixel and a correction that fits in it, but takes another coefficient
    set_table(40, 0, 0, 40, 16 * 256 - 128, 0);
    axis_quat(2, 0.003, q);
    lens_term("half-pixel room", p, q, 1'b1);
    // A shift below 2^-16 pixel that the stretch takes past it, against a room of zero: the
    // margin use of the index forms the stretched shift before it is truncated, and the clamp
    // may decide either way so close to its limit.
    settings[0].lens_scale_x = 16777215;
    settings[0].coef = '{32768, 32768, 32768, 32768, 32768, 32768, 32768, 32768};
    set_table(96, 0, 0, 0, 16 * 256, 0);
    q = '{1.0, 0.0, 6.0 / 1073741824.0, 0.0};
    lens_pair(p, q);
    // The stretched shifts of the margin use saturate past 2^15 pixels, and the clamp's test
    // terms at the top of their format, so rooms far wider than any legal margin still clamp.
    settings[0].lens_scale_x = 16777215;
    settings[0].lens_scale_y = 16777215;
    set_table(65535, 65535, 65535, 65535, 0, 0);
    settings[0].margin_x = 8000;
    settings[0].margin_y = 8000;
    axis_quat(3, 3.0, q);
    lens_term("saturated stretched shift", p, q, 1'b1);
    settings[0].margin_x = 16;
    settings[0].margin_y = 12;
    // A stretch of about 2,000 with rooms of 2,000 pixels, so the low bits of the shifts carry
    // into whole pixels of the stretched shift, over frames that clamp and frames that do not.
    settings[0].lens_scale_x = 16777215;
    settings[0].lens_scale_y = 16777215;
    set_table(65535, 0, 0, 65535, 0, 0);
    settings[0].margin_x = 2000;
    settings[0].margin_y = 2000;
    settings[0].coef = '{3000, 7000, 12000, 18000, 25000, 33000, 42000, 52000};
    for (int k = 0; k < 300; k++) begin
      chain_quat(2, 0.1 + 0.004 * real'($urandom_range(100)), 1,
                 0.1 + 0.004 * real'($urandom_range(100)), 3, 0.001 * real'($urandom_range(20)), q);
      lens_pair(p, q);
    end
    settings[0].margin_x = 16;
    settings[0].margin_y = 12;
    // the largest stretch values, which saturate the margin use and leave the clamp a small
    // fraction of the correction
    settings[0].lens_scale_x = 16777215;
    settings[0].lens_scale_y = 16777215;
    set_table(65535, 65535, 65535, 65535, 0, 0);
    axis_quat(3, 0.2, q);
    lens_pair(p, q);
    check(fo_clamped_last[0], "largest stretch: not clamped");
  endtask

  task automatic random_lens(int n);
    settings[n].lens_en = ($urandom_range(3) != 0);
    settings[n].lens_scale_x = 30000 + $urandom_range(4000000);
    settings[n].lens_scale_y = 30000 + $urandom_range(4000000);
    settings[n].kxx = $urandom_range(200);
    settings[n].kxy = $urandom_range(100);
    settings[n].kyx = $urandom_range(100);
    settings[n].kyy = $urandom_range(200);
    // now and then an extent at or past the margin
    settings[n].lens_ex = ($urandom_range(7) == 0) ? settings[n].margin_x * 256 + $urandom_range(512) - 256
                        : $urandom_range(settings[n].margin_x * 200);
    settings[n].lens_ey = ($urandom_range(7) == 0) ? settings[n].margin_y * 256 + $urandom_range(512) - 256
                        : $urandom_range(settings[n].margin_y * 200);
    if (settings[n].lens_ex < 0) settings[n].lens_ex = 0;
    if (settings[n].lens_ey < 0) settings[n].lens_ey = 0;
    if ($urandom_range(9) == 0) begin
      settings[n].kxx = 0;
      settings[n].kxy = 0;
      settings[n].kyx = 0;
      settings[n].kyy = 0;
    end
  endtask

  // Late-latch settings of one frame. The budget is mostly within the small-angle figure of the
  // margins and now and then beyond it, so that some frames keep ll_budget and others lower it.
  task automatic random_late(int n, bit enable);
    longint span_y;
    longint span_x;
    longint limit;
    settings[n].ll_en = enable && ($urandom_range(4) != 0);
    settings[n].eis_en = ($urandom_range(2) != 0);
    settings[n].lock = ($urandom_range(2) == 0);
    settings[n].reread = ($urandom_range(2) == 0);
    settings[n].event_delay = longint'($urandom_range(3000000));
    settings[n].ll_offset = longint'($urandom_range(7000000));
    settings[n].ll_lead = longint'($urandom_range(4000000)) - 1000000;
    settings[n].ll_span = $urandom_range(24'hff_ffff);
    span_y = 2 * settings[n].fx + longint'(settings[n].out_h) * longint'(settings[n].scale_y);
    span_x = 2 * settings[n].fy + longint'(settings[n].out_w) * longint'(settings[n].scale_x);
    limit = (longint'(settings[n].margin_x) << 36) / span_y;
    if ((longint'(settings[n].margin_y) << 36) / span_x < limit)
      limit = (longint'(settings[n].margin_y) << 36) / span_x;
    limit = ($urandom_range(9) == 0) ? limit + limit / 4 : limit * 9 / 10;
    if (limit > 65535) limit = 65535;
    settings[n].ll_budget = $urandom_range(int'(limit));
  endtask

  task automatic random_settings(int n);
    settings[n] = new();
    settings[n].source = $urandom_range(1);
    settings[n].out_w = 512 + 64 * $urandom_range(40);
    settings[n].out_h = 384 + 64 * $urandom_range(20);
    settings[n].scale_x = 32768 + $urandom_range(98304);
    settings[n].scale_y = settings[n].scale_x;
    settings[n].margin_x = 40 + $urandom_range(200);
    settings[n].margin_y = 30 + $urandom_range(150);
    settings[n].lead = longint'($urandom_range(4000000)) - 2000000;
    settings[n].fx = longint'(800 + $urandom_range(3000)) << 16;
    settings[n].fy = settings[n].fx + (longint'($urandom_range(2000)) << 4);
    settings[n].exposure = longint'($urandom_range(8000000));
    for (int k = 0; k < 8; k++) begin
      settings[n].coef[k] = 1000 + k * 4000 + $urandom_range(2000);
    end
    settings[n].place();
  endtask

  // Reset with frames waiting, computing and offered, then a frame start in
  // the first cycle after reset.
  task automatic reset_in_traffic();
    repeat (2) begin
      repeat (frames_per_stream * 1500 + $urandom_range(3000)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      answers.delete();
      second_due = 1'b0;
      last_req_seen = 1'b0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        outstanding[n]  = 1'b0;
        answered[n]     = 1'b0;
        model_v_ok[n]   = 1'b0;
        model_ref_ok[n] = 1'b0;
      end
      @(posedge clk);
      #1;
      check(!q_valid && !fo_valid, "query or result valid in reset");
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      pulse_frame(1);
    end
  endtask

  // One stream's frames, every period cycles, with the test's changes between frames.
  task automatic stream_frames(int n, int period);
    repeat ($urandom_range(period)) @(posedge clk);
    for (int f = 0; f < frames_per_stream; f++) begin
      if (test_mode == "toggle") begin
        // settings change only between frames, once the last result is taken
        repeat (4000) begin
          if (!outstanding[n]) break;
          @(posedge clk);
        end
        settings[n].eis_en = ($urandom_range(3) != 0);
        settings[n].lock = ($urandom_range(2) == 0);
        // now and then a margin of zero, which leaves no room for a correction
        settings[n].margin_x = ($urandom_range(9) == 0) ? 0 : 40 + $urandom_range(200);
        settings[n].margin_y = ($urandom_range(9) == 0) ? 0 : 30 + $urandom_range(150);
      end
      if (test_mode == "lens") begin
        repeat (4000) begin
          if (!outstanding[n]) break;
          @(posedge clk);
        end
        settings[n].eis_en = ($urandom_range(7) != 0);
        settings[n].lock = ($urandom_range(2) == 0);
        settings[n].margin_x = 10 + $urandom_range(150);
        settings[n].margin_y = 8 + $urandom_range(100);
        random_lens(n);
      end
      if (test_mode == "ll" || test_mode == "ll_off" || test_mode == "ll_lens") begin
        repeat (4000) begin
          if (!outstanding[n]) break;
          @(posedge clk);
        end
        random_late(n, test_mode != "ll_off");
        if (test_mode == "ll_lens") random_lens(n);
      end
      start_frame(n);
      if ((test_mode == "drop" || test_mode == "ll") && $urandom_range(3) == 0) begin
        repeat ($urandom_range(period / 2)) @(posedge clk);
        if ($urandom_range(1) == 0) begin
          drop_stream(n);
        end else begin
          // a new start replaces the frame in progress
          start_frame(n);
        end
      end
      repeat (period - 2) @(posedge clk);
    end
  endtask

  initial begin
    cycle = 0;
    timebase = 64'd400000000;
    passed = 0;
    failed = 0;
    clamps_model = 0;
    clamps_seen = 0;
    clamp_events = 0;
    giveups = 0;
    drops = 0;
    worst_lsb = 0.0;
    worst_use = 0.0;
    lens_frames = 0;
    last_req_seen = 1'b0;
    second_due = 1'b0;
    second_known = 1'b0;
    hold_second = 1'b0;
    ll_frames = 0;
    ll_clamped_off = 0;
    rows_lowered = 0;
    rows_short = '{0, 0, 0};
    extrapolations = 0;
    seconds_after_drop = 0;
    horizon_kind = '{0, 0, 0};
    stall_from = -1;
    stall_until = -1;
    ready_percent = 70;
    flip_percent = 0;
    void'($value$plusargs("flip=%d", flip_percent));
    begin
      string trace_file;
      if ($value$plusargs("trace=%s", trace_file)) trace_fd = $fopen(trace_file, "w");
    end
    fo_ready_percent = 60;
    giveup_limit = 3000;
    active_streams = NUM_STREAMS;
    if (!$value$plusargs("test=%s", test_mode)) test_mode = "track";
    if (!$value$plusargs("name=%s", test_name)) test_name = {"smoother_", test_mode};
    if (!$value$plusargs("frames=%d", frames_per_stream)) frames_per_stream = 30;
    watchdog_limit = longint'(frames_per_stream) * 6000 + 200000;
    // The table cases run some 400 frames one after another, each through the clamp.
    if (test_mode == "lens_case") watchdog_limit = 2000000;
    imu_cfg = '0;
    imu_cfg.giveup_limit = 24'(giveup_limit);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      path[s] = new(0.5);
      newest_hold[s] = 0;
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      random_settings(n);
      stream_cfg[n] = '0;
      frame[n] = '0;
      frame_start[n] = 1'b0;
      stream_drop[n] = 1'b0;
      outstanding[n] = 1'b0;
      answered[n] = 1'b0;
      exp_time[n] = -1;
      exp_horizon[n] = -1;
      model_v_ok[n] = 1'b0;
      model_ref_ok[n] = 1'b0;
      frames_done[n] = 0;
      forced_on[n] = 1'b0;
      forced_p_on[n] = 1'b0;
      force_sof[n] = -1;
      frame_ll[n] = 1'b0;
      prev_ll[n] = 1'b0;
      exp_scan[n] = -1;
      prev_scan[n] = -1;
      frame_serial[n] = 0;
      answered_p[n] = 1'b0;
      model_v_ll[n] = 1'b0;
      fo_row_last[n] = -1;
      settings[n].pack(stream_cfg[n], frame[n]);
    end
    r_valid = 1'b0;
    r_rsp   = '0;

    unique case (test_mode)
      "track": begin
        settings[0].lock = 1'b1;
      end
      "pan", "ll", "ll_off", "ll_lens": begin
        // a yaw pan at up to 3 rad/s exhausts any margin within a frame or two
        for (int s = 0; s < NUM_SOURCES; s++) begin
          path[s].pan_rate  = 1.5 + real'($urandom_range(1500)) / 1000.0;
          path[s].pan_start = 1.13;
          path[s].pan_len   = 0.12;
          path[s].roll_rate = 0.2;
        end
        for (int n = 0; n < NUM_STREAMS; n++) begin
          settings[n].coef = '{1000, 2000, 3000, 4500, 6000, 9000, 12000, 16000};
        end
        settings[1].lock = 1'b1;
      end
      "gap": begin
        // the gyro stream stops for 12,000 cycles, longer than the give-up limit
        stall_from  = 20000;
        stall_until = 32000;
        for (int n = 0; n < NUM_STREAMS; n++) settings[n].lead = longint'($urandom_range(200000));
      end
      "flip": begin
        // a yaw pan of exactly half a turn with the lock on drives the virtual
        // camera to face away from its reference, where the roll is undefined
        for (int s = 0; s < NUM_SOURCES; s++) begin
          path[s] = new(0.0);
          path[s].pan_rate = 3.14159265358979 / 0.04;
          path[s].pan_start = 1.135;
          path[s].pan_len = 0.04;
        end
        for (int n = 0; n < NUM_STREAMS; n++) begin
          settings[n].lock = 1'b1;
          settings[n].margin_x = 2000;
          settings[n].margin_y = 2000;
          settings[n].coef = '{20000, 30000, 40000, 50000, 60000, 64000, 65000, 65535};
        end
      end
      "toggle", "drop", "reset": begin
      end
      "lens": begin
        // a pan on one source, so corrections reach the margins
        path[0].pan_rate  = 1.0 + real'($urandom_range(1000)) / 1000.0;
        path[0].pan_start = 1.13;
        path[0].pan_len   = 0.12;
        path[0].roll_rate = 0.2;
      end
      "lock_case", "drop_offered", "lens_case", "ll_case", "margin_case", "budget_case",
          "budget_sweep": begin
        active_streams = 1;
        flip_percent = 0;
        settings[0] = new();
      end
      "early_case": begin
        // the newest stamp stays at zero, an empty history, until the case releases it
        active_streams = 1;
        flip_percent = 0;
        settings[0] = new();
        stall_from = 0;
        stall_until = 64'h7fff_ffff_ffff_ffff;
      end
      default: $fatal(1, "unknown test %s", test_mode);
    endcase

    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    if (test_mode == "lock_case") begin
      lock_cases();
    end else if (test_mode == "drop_offered") begin
      drop_cases();
    end else if (test_mode == "lens_case") begin
      lens_cases();
    end else if (test_mode == "ll_case") begin
      late_cases();
    end else if (test_mode == "margin_case") begin
      margin_cases();
    end else if (test_mode == "budget_case") begin
      string which;
      if (!$value$plusargs("case=%s", which)) $fatal(1, "budget_case needs +case=NAME");
      budget_cases(which);
    end else if (test_mode == "budget_sweep") begin
      budget_sweep();
    end else if (test_mode == "early_case") begin
      early_horizon_cases();
    end else begin
      fork
        stream_frames(0, 3600);
        stream_frames(1, 4100);
        stream_frames(2, 5200);
        stream_frames(3, 2900);
        if (test_mode == "reset") reset_in_traffic();
      join
    end
    repeat (20000) @(posedge clk);

    for (int n = 0; n < active_streams; n++) begin
      check(!outstanding[n], $sformatf("stream %0d frame never produced a result", n));
      check(frames_done[n] > 0, $sformatf("stream %0d produced no result", n));
    end
    check(clamp_events == clamps_seen, $sformatf(
          "clamp events %0d, clamped results %0d", clamp_events, clamps_seen));
    if (test_mode == "pan") check(clamps_seen > 0, "no frame was clamped in the fast pan");
    if (test_mode == "gap") check(giveups > 0, "no query gave up during the gap");
    if (test_mode == "drop" || test_mode == "ll") check(drops > 0, "no drop was exercised");
    if (test_mode == "ll") begin
      check(ll_frames > 20 && extrapolations > ll_frames, $sformatf(
            "%0d late-latch results, %0d scan-out queries", ll_frames, extrapolations));
      check(ll_clamped_off > 0, "no late-latch frame clamped without stabilization");
      check(rows_lowered > 0, "no late-latch frame lowered its row budget");
      check(horizon_kind[0] > 0 && horizon_kind[1] > 0 && horizon_kind[2] > 0, $sformatf(
            "horizons by exposure %0d, scan-out %0d, re-read %0d", horizon_kind[0],
            horizon_kind[1], horizon_kind[2]));
    end
    if (test_mode == "ll_off") begin
      check(ll_frames == 0 && extrapolations == 0, "late latch seen with ll_en clear");
    end
    if (test_mode == "ll_lens") begin
      check(ll_frames > 20 && lens_frames > 20 && ll_clamped_off > 0, $sformatf(
            "%0d late-latch results, %0d with the table, %0d clamped without stabilization",
            ll_frames, lens_frames, ll_clamped_off));
    end
    if (test_mode == "budget_sweep") begin
      check(rows_lowered > frames_per_stream / 8 && rows_short[0] > frames_per_stream / 4,
            $sformatf("sweep: %0d of %0d row budgets lowered, %0d at the real one", rows_lowered,
                      frames_per_stream, rows_short[0]));
    end
    if (test_mode == "lens" || test_mode == "lens_case")
      check(lens_frames > 20, $sformatf("only %0d frames with the table", lens_frames));
    $display(
        "%s: %0d/%0d/%0d/%0d results, %0d clamped (model %0d), %0d gave up, %0d drops, worst %.1f LSB, worst margin use %.4f",
        test_name, frames_done[0], frames_done[1], frames_done[2], frames_done[3], clamps_seen,
        clamps_model, giveups, drops, worst_lsb, worst_use);
    if (ll_frames > 0 || extrapolations > 0) begin
      $display(
          "%s: %0d late-latch results, %0d clamped without stabilization, %0d scan-out queries (%0d after a drop), horizons %0d/%0d/%0d",
          test_name, ll_frames, ll_clamped_off, extrapolations, seconds_after_drop,
          horizon_kind[0], horizon_kind[1], horizon_kind[2]);
      $display("%s: %0d row budgets lowered, %0d/%0d/%0d at 0/1/2 units below the real one",
               test_name, rows_lowered, rows_short[0], rows_short[1], rows_short[2]);
    end
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (trace_fd != 0) $fclose(trace_fd);
    if (failed > 0 || passed == 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

endmodule
