  // LATE LATCH
  // The 120 Hz configuration of the tests: a viewfinder on the source SOF and a second stream of
  // the same source that re-reads the complete frame at the trigger between two SOF pulses, both
  // with late latch. A display period is half a source frame, and the display scans the output's
  // 16 cell rows in one period. Every output sample is checked against the model by the
  // scoreboard.

  localparam int LL_SOURCE_PERIOD = 384 * 128 + 2000;  // rows times line time, plus vblank
  localparam int LL_DISPLAY_PERIOD = LL_SOURCE_PERIOD / 2;
  localparam int LL_STEP = LL_DISPLAY_PERIOD / 16;
  localparam int LL_SPAN = 20000;  // ticks of 1 us, 20 ms
  localparam int LL_BUDGET = 4096;  // 2^-8 rad of half angle per axis
  // A re-read frame is scanned out one period after its trigger. The viewfinder is scanned out
  // 7/6 of a period after its SOF, so that no output row is scanned out before its source rows
  // are released, as in the product example.
  localparam int LL_VIEW_OFFSET = LL_DISPLAY_PERIOD * 7 / 6;
  localparam int LL_VIEW_LEAD = 8000;  // the latch term binds for the last rows
  localparam int LL_REREAD_LEAD = 8000;  // above LL_STEP, W and a cell row's execution

  bit ll_dry = 0;  // no late-latch register access and every bank off, for a design without them

  bit ll_monitor_running = 0;

  covergroup cg_latch with function sample (int point);
    coverpoint point {
      bins extrapolated = {LLC_EXTRAPOLATED};
      bins span_limited = {LLC_SPAN_LIMITED};
      bins give_up_in_span = {LLC_GIVE_UP};
      bins horizon_h = {LLC_H_BINDS};
      bins horizon_latch = {LLC_LATCH_BINDS};
      bins budget_clamp = {LLC_BUDGET};
      bins clamp_stabilization_off = {LLC_CLAMP_EIS_OFF};
      bins ll_en_toggled = {LLC_TOGGLE};
      bins reread = {LLC_REREAD};
    }
  endgroup

  // Made by the first late-latch test, so that the other tests keep their random sequences.
  cg_latch latch_cover;

  // Every cover point the scoreboard saw in this test.
  function automatic void ll_sample_cover();
    for (int k = 0; k < LL_COVER_POINTS; k++) if (sb.ll_cover[k] > 0) latch_cover.sample(k);
  endfunction

  // Timebase of every trigger's port cycle, the event stamp of a frame that it begins. Forked by
  // the tests rather than an always block, so the other tests keep their random sequences.
  task automatic ll_trigger_monitor();
    forever begin
      @(posedge clk);
      if (rst_n)
        for (int n = 0; n < NUM_STREAMS; n++)
          if (prod.trigger[n] === 1'b1) sb.on_trigger(n, longint'(cycle) + 1, longint'(timebase));
    end
  endtask

  function automatic void ll_config(kv_stream_config cfg, int lead, bit eis, int budget,
                                    int offset = LL_VIEW_OFFSET);
    cfg.eis_en = eis;
    cfg.ll_program = !ll_dry;
    cfg.ll_en = !ll_dry;
    cfg.ll_offset = offset;
    cfg.ll_step = LL_STEP;
    cfg.ll_lead = lead;
    cfg.ll_span = LL_SPAN;
    cfg.ll_budget = budget;
  endfunction

  task automatic ll_begin();
    ll_dry = $test$plusargs("ll_dry");
    if (ll_dry) kv_report::error("dry run: late-latch registers are not written and every bank has it off");
    sb.ll_checks = !ll_dry;
    if (!ll_monitor_running) begin
      ll_monitor_running = 1;
      latch_cover = new();
      fork
        ll_trigger_monitor();
      join_none
    end
    if ($test$plusargs("extrap_dump")) begin
      string name;
      if (!$value$plusargs("extrap_dump=%s", name)) name = {"build/trace/extrap_", test_name, ".txt"};
      sb.extrap_dump = $fopen(name, "w");
      if (sb.extrap_dump == 0) kv_report::error({"cannot open ", name});
      else $fdisplay(sb.extrap_dump, "tick 281474977 delay 30 limit %0d", LL_SPAN);
    end
  endtask

  // A feature check that a dry run cannot make; the dry run then fails, so it never passes.
  function automatic void ll_expect(bit ok, string what);
    if (ll_dry) kv_report::error({"dry run, not checked: ", what});
    else kv_report::check(ok, what);
  endfunction

  // Viewfinder on stream 0 and the re-reading stream on stream 1, both on source 0.
  // With reserve set the margin registers keep a quarter of the room, for the growth of the
  // shift toward the edges that the clamp's bound leaves out (Orientation, Path smoother).
  task automatic ll_pair(bit view_eis, bit reread_eis, bit rs, bit reserve,
                         output kv_stream_config view, output kv_stream_config reread);
    src_line_time = 128;
    bring_up("src_p010_testsrc2");
    ll_begin();
    view = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    view.preview = 1;
    view.rs_en = rs;
    view.way_mask = 8'h0F;
    view.mshr_quota = 96;
    view.mshr_reserve = 32;
    view.bucket_depth = 8;
    view.bucket_period = 300;
    ll_config(view, LL_VIEW_LEAD, view_eis, LL_BUDGET);
    reread = stream_for(1, src_cfg[0], 0, 256, 256, 10);
    reread.rs_en = rs;
    reread.ext_trigger = 1;
    reread.trig_rows = src_cfg[0].height;
    reread.way_mask = 8'hF0;
    reread.mshr_quota = 64;
    reread.mshr_reserve = 16;
    ll_config(reread, LL_REREAD_LEAD, reread_eis, LL_BUDGET, LL_DISPLAY_PERIOD);
    if (reserve) begin
      view.margin_x = view.margin_x * 3 / 4;
      view.margin_y = view.margin_y * 3 / 4;
      reread.margin_x = reread.margin_x * 3 / 4;
      reread.margin_y = reread.margin_y * 3 / 4;
    end
    start_stream(0, view);
    start_stream(1, reread);
    producer[0].start(2000);
    // The trigger between two SOF pulses, once a frame is complete.
    triggers.start(1, LL_SOURCE_PERIOD, 2000 + LL_SOURCE_PERIOD + LL_SOURCE_PERIOD / 2);
  endtask

  // Three viewfinder frames and two re-read frames: the producer stops after its third frame, and
  // the triggers after their second.
  task automatic ll_pair_frames();
    while (producer[0].frames.size() < 3) @(posedge clk);
    producer[0].stop_at_end = 1;
    while (triggers.pulses[1].size() < 2) @(posedge clk);
    triggers.stop_all();
    ll_wait_frames(0, 3);
    ll_wait_frames(1, 2);
  endtask

  // Wait for checked frames while the stream still has some to finish, so that a stream that
  // drops or stalls is reported with its status rather than by the watchdog.
  task automatic ll_wait_frames(int n, int count);
    longint last_change;
    int seen;
    last_change = longint'(cycle);
    seen = sb.frames_checked[n];
    while (sb.frames_checked[n] < count && longint'(cycle) - last_change < 3 * LL_SOURCE_PERIOD) begin
      @(posedge clk);
      if (sb.frames_checked[n] != seen) begin
        seen = sb.frames_checked[n];
        last_change = longint'(cycle);
      end
    end
    if (sb.frames_checked[n] < count) begin
      int state, error, done, drops, skipped, clamped;
      regs.status(n, state, error, done, drops, skipped, clamped);
      kv_report::error($sformatf("stream %0d has %0d of %0d frames checked by cycle %0d: state %0d, %0d done, %0d dropped (last error %0d), %0d skipped",
                                 n, sb.frames_checked[n], count, cycle, state, done, drops, error,
                                 skipped));
    end
  endtask

  // Stop the sources and let the streams finish their frames, so the counters hold still.
  task automatic ll_quiesce();
    bit busy;
    triggers.stop_all();
    producer[0].stop_at_end = 1;
    producer[1].stop_at_end = 1;
    for (int waited = 0; waited < 2 * LL_SOURCE_PERIOD; waited += 1000) begin
      repeat (1000) @(posedge clk);
      busy = producer[0].enabled || producer[1].enabled;
      for (int n = 0; n < NUM_STREAMS; n++)
        if (sb.current[n] != null && !sb.current[n].checked && !sb.current[n].dropped) busy = 1;
      if (!busy) break;
    end
    kv_report::check(!busy, "streams still busy after the sources stopped");
    repeat (200) @(posedge clk);
  endtask

  // SPAN_COUNT and each stream's STM_BUDGET_COUNT against the answers and rows seen.
  task automatic ll_counters(bit expect_span, bit [3:0] expect_budget);
    bit [31:0] value;
    longint setup;
    setup = longint'(cycle) + 1;
    regs.apb.read(REG_SPAN_COUNT, value);
    ll_expect(sb.span_count_fits(int'(value), setup, longint'(cycle) + 1),
              $sformatf("SPAN_COUNT %0d, span-limited answers seen %0d", value, sb.span_cycles.size()));
    if (expect_span)
      ll_expect(value > 0, "no extrapolation was held at the span limit");
    for (int n = 0; n < NUM_STREAMS; n++) begin
      int count;
      regs.budget_count(n, count);
      ll_expect(count >= sb.budget_min[n] && count <= sb.budget_max[n],
                $sformatf("stream %0d STM_BUDGET_COUNT %0d, model %0d to %0d rows", n, count,
                          sb.budget_min[n], sb.budget_max[n]));
      if (expect_budget[n])
        ll_expect(count > 0, $sformatf("stream %0d: no row turn held at the budget", n));
    end
    ll_expect(sb.extrapolated_answers > 0, "no extrapolated answer");
  endtask

  // Pan or hand shake, with stabilization off on one stream and on on the other.
  task automatic test_ll_motion(bit pan);
    kv_stream_config view, reread;
    if (pan) imu_gen.add_pan(0.02, 0.40, 0.0, 1.5, 0.3);
    ll_pair(!pan, pan, 1, 0, view, reread);
    ll_pair_frames();
    ll_quiesce();
    expect_status(0, 3, 0, 0);
    expect_status(1, 2, 0, 0);
    // In the pan the stream with stabilization off turns past its budget within a display period.
    ll_counters(1, pan ? 4'b0001 : 4'b0000);
  endtask

  // A tilt of 120 degrees per second against the vertical margin. The re-read frame is scanned
  // out about 100 ms after its exposure, so its correction is clamped, and no vertex of either
  // stream may leave the source. With the solve on, the motion during the readout alone would
  // take the lower rows out of the source without the row limit, and the margins are
  // programmed whole. The row limit then holds the output pixels inside rather than the
  // vertices, so every luma sample's source point is checked instead.
  task automatic test_ll_tilt(bit reread_eis, bit rs = 0);
    kv_stream_config view, reread;
    int state, error, done, drops, skipped, clamped, outside, frames;
    imu_gen.add_pan(0.02, 0.40, 2.094, 0.0, 0.0);
    ll_pair(!reread_eis, reread_eis, rs, !rs, view, reread);
    ll_pair_frames();
    ll_quiesce();
    expect_status(0, 3, 0, 0);
    expect_status(1, 2, 0, 0);
    regs.status(1, state, error, done, drops, skipped, clamped);
    ll_expect(clamped > 0, $sformatf("re-reading stream: %0d clamped frames", clamped));
    if (!rs)
      ll_expect(sb.outside_vertices == 0,
                $sformatf("%0d vertices outside the source, worst %.2f pixel", sb.outside_vertices,
                          sb.worst_outside));
    else begin
      outside = 0;
      frames = 0;
      for (int n = 0; n < 2; n++)
        foreach (sb.finished[n][k]) begin
          kv_frame_state frame;
          frame = sb.finished[n][k];
          if (!frame.checked || frame.dropped) continue;
          frames++;
          outside += geom_outside_of(frame, frame.grid,
                                     $sformatf("frame %0d design", frame.record.frame_id), 0);
        end
      kv_report::note($sformatf("%0d vertices outside the source, worst %.2f pixel",
                                sb.outside_vertices, sb.worst_outside));
      ll_expect(frames >= 5 && outside == 0,
                $sformatf("%0d luma samples of %0d frames take source points outside the source",
                          outside, frames));
    end
    ll_counters(0, reread_eis ? 4'b0001 : 4'b0010);
  endtask

  // The gyro stops for longer than the give-up limit inside a late-latch span; the rows give up
  // and take the newest orientation, not extrapolated.
  task automatic test_ll_imu_stop();
    kv_stream_config cfg;
    bit [31:0] value;
    imu_gen.add_gap(280, 400);
    giveup_short = 1;
    src_line_time = 128;
    bring_up("src_p010_testsrc2");
    ll_begin();
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.preview = 1;
    ll_config(cfg, LL_VIEW_LEAD, 0, LL_BUDGET);
    start_stream(0, cfg);
    producer[0].start(2000);
    while (producer[0].frames.size() < 2) @(posedge clk);
    producer[0].stop_at_end = 1;
    ll_wait_frames(0, 2);
    ll_quiesce();
    expect_status(0, 2, 0, 0);
    regs.apb.read(REG_GIVEUP_COUNT, value);
    kv_report::check(value == 32'(sb.give_ups) && value > 0,
                     $sformatf("GIVEUP_COUNT %0d, queries seen with give_up %0d", value, sb.give_ups));
    regs.apb.read(REG_IRQ_STATUS, value);
    kv_report::check(value[9] == 1'b1, $sformatf("IRQ_STATUS 0x%08h after a give-up", value));
    ll_expect(sb.extrapolated_answers > 0, "no extrapolated answer around the stop");
  endtask

  // One viewfinder run: frame 0 with late latch off, frame 1 on by a commit well before its SOF,
  // frame 2 off again by a commit in its SOF cycle. With never set, no bank has it on. Returns the
  // digests and source stamps of the frames with it off.
  task automatic ll_toggle_run(bit never, output int digests[$], output longint stamps[$]);
    kv_stream_config banks[3];
    restart();
    src_line_time = 128;
    bring_up("src_p010_testsrc2");
    ll_begin();
    for (int k = 0; k < 3; k++) begin
      banks[k] = stream_for(0, src_cfg[0], 0, 256, 256, 10);
      banks[k].preview = 1;
      // Stabilization off, so that a cleared frame owes nothing to the filter's reset.
      ll_config(banks[k], LL_VIEW_LEAD, 0, LL_BUDGET);
      banks[k].ll_program = !never && !ll_dry;
      banks[k].ll_en = !never && !ll_dry && k == 1;
    end
    producer[0].vblank = 8000;
    start_stream(0, banks[0]);
    producer[0].start_at(TIMEBASE_START + 6000);
    wait_frames(0, 1);
    regs.program_stream(0, banks[1]);
    sb.pending_cfg[0] = banks[1];
    regs.commit(4'b0001);
    wait_frames(0, 2);
    regs.program_stream(0, banks[2]);
    begin
      longint sof_cycle;
      bit [31:0] unused;
      bit err;
      while (producer[0].writing) @(posedge clk);
      sof_cycle = producer[0].next_event;
      while (longint'(cycle) < sof_cycle - 2) @(posedge clk);
      sb.pending_cfg[0] = banks[2];
      regs.apb.access(1'b1, REG_COMMIT, 32'h1, 4'hF, unused, err, 1'b1);
      kv_report::check(longint'(cycle) == sof_cycle && prod.sof[0] === 1'b1,
                       $sformatf("commit access phase in cycle %0d, SOF in cycle %0d", cycle, sof_cycle));
    end
    wait_frames(0, 3);
    expect_status(0, 3, 0, 0);
    for (int k = 0; k < sb.finished[0].size(); k++)
      if (sb.finished[0][k].checked) begin
        bit expected;
        expected = !never && !ll_dry && sb.finished[0][k].record.frame_id == 1;
        kv_report::check(sb.finished[0][k].cfg.ll_en == expected,
                         $sformatf("frame %0d ran with ll_en %0d", sb.finished[0][k].record.frame_id,
                                   sb.finished[0][k].cfg.ll_en));
        if (!sb.finished[0][k].cfg.ll_en) begin
          digests.push_back(sb.finished[0][k].output_crc);
          stamps.push_back(longint'(sb.finished[0][k].record.sof_stamp));
        end
      end
  endtask

  task automatic test_ll_toggle();
    int plain[$], toggled[$];
    longint plain_stamps[$], toggled_stamps[$];
    int matched;
    ll_toggle_run(1, plain, plain_stamps);
    ll_toggle_run(0, toggled, toggled_stamps);
    matched = 0;
    foreach (toggled[k])
      foreach (plain[c])
        if (toggled_stamps[k] == plain_stamps[c]) begin
          matched++;
          kv_report::check(toggled[k] == plain[c],
                           $sformatf("frame of source stamp %0d with late latch off: digest %08h after toggling, %08h without late latch",
                                     toggled_stamps[k], toggled[k], plain[c]));
        end
    kv_report::check(matched >= 2, $sformatf("%0d frames with late latch off in both runs", matched));
  endtask

  // Late-latch preview on source 0 alone, then beside a bulk stream of source 1 that sees SLVERR
  // responses and a producer stall, and then a bank whose budget is wider than its margin. That
  // bank is not refused, because the smoother lowers the row budget instead, so the bulk stream
  // keeps dropping on its read errors.
  task automatic ll_isolation_run(bit faults, output int digests[$], output longint stamps[$]);
    kv_stream_config preview, bulk, wide;
    kv_frame_set set;
    int drops_before;
    restart();
    src_line_time = 128;
    bring_up("src_p010_testsrc2");
    ll_begin();
    drops_before = 0;
    set = sb.frames[0];
    preload(set, src_cfg[1]);
    producer[1].line_time = src_cfg[1].line_time;
    producer[1].height = src_cfg[1].height;
    producer[1].ring_count = src_cfg[1].ring_count;
    producer[1].exposure = src_cfg[1].exposure;
    preview = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    preview.preview = 1;
    preview.way_mask = 8'h0F;
    preview.mshr_quota = 96;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = 300;
    ll_config(preview, LL_VIEW_LEAD, 1, LL_BUDGET);
    // The viewfinder rule of Mesh (Viewfinder lead), with A grown by 400 cycles for late latch.
    begin
      longint least;
      preview.lead = spec_viewfinder_lead(preview, src_cfg[0], least) + 4 * src_cfg[0].line_time;
    end
    start_stream(0, preview);
    producer[0].start_at(TIMEBASE_START + 6000);
    if (faults) begin
      int state, error, done, drops, skipped, clamped;
      bulk = stream_for(1, src_cfg[1], 1, 320, 256, 10);
      bulk.way_mask = 8'hF0;
      bulk.mshr_quota = 64;
      bulk.mshr_reserve = 16;
      bulk.lead = -2000;
      ll_config(bulk, LL_VIEW_LEAD, 0, LL_BUDGET);
      mem.err_ranges.push_back('{lo: src_cfg[1].base + 40'h4_0000,
                                 hi: src_cfg[1].base + 40'(src_cfg[1].buf_stride) * 3, resp: 2'b10,
                                 on_write: 1'b0});
      start_stream(1, bulk);
      producer[1].start_at(TIMEBASE_START + 6000);
      producer[1].stall(30000, 9000);
      while (sb.dropped_count[1] == 0) @(posedge clk);
      regs.status(1, state, error, done, drops, skipped, clamped);
      kv_report::check(error == int'(ERR_RD_RESP), $sformatf("bulk dropped with error %0d", error));
      // A half angle of 0.87 degree per axis would take more than the 19 rows of vertical margin.
      wide = stream_for(1, src_cfg[1], 1, 320, 256, 10);
      wide.way_mask = bulk.way_mask;
      wide.mshr_quota = bulk.mshr_quota;
      wide.mshr_reserve = bulk.mshr_reserve;
      wide.lead = bulk.lead;
      ll_config(wide, LL_VIEW_LEAD, 0, 16000);
      stream_cfg[1] = wide;
      sb.pending_cfg[1] = wide;
      regs.program_stream(1, wide);
      regs.commit(4'b0010);
      drops_before = sb.dropped_count[1];
    end
    wait_frames(0, 3);
    for (int k = 0; k < sb.finished[0].size(); k++)
      if (sb.finished[0][k].checked) begin
        digests.push_back(sb.finished[0][k].output_crc);
        stamps.push_back(longint'(sb.finished[0][k].record.sof_stamp));
      end
    kv_report::note($sformatf("late-latch preview band latency worst %0d cycles over %0d bands (target 11000)",
                              sb.worst_latency, sb.latency_bands));
    kv_report::check(sb.latency_bands > 0 && sb.worst_latency <= 11000,
                     $sformatf("preview band latency %0d cycles over %0d bands", sb.worst_latency,
                               sb.latency_bands));
    expect_status(0, 3, 0, 0);
    if (faults) begin
      int state, error, done, drops, skipped, clamped;
      regs.status(1, state, error, done, drops, skipped, clamped);
      ll_expect(sb.dropped_count[1] > drops_before && error == int'(ERR_RD_RESP),
                $sformatf("bulk with a budget past its margin: %0d dropped, %0d since its commit, last error %0d (%0d is ERR_RD_RESP, %0d ERR_CONFIG)",
                          drops, sb.dropped_count[1] - drops_before, error, int'(ERR_RD_RESP),
                          int'(ERR_CONFIG)));
    end
  endtask

  task automatic test_ll_isolation();
    int alone[$], beside[$];
    longint alone_stamps[$], beside_stamps[$];
    int matched;
    ll_isolation_run(0, alone, alone_stamps);
    ll_isolation_run(1, beside, beside_stamps);
    matched = 0;
    foreach (beside[k])
      foreach (alone[c])
        if (beside_stamps[k] == alone_stamps[c]) begin
          matched++;
          kv_report::check(beside[k] == alone[c],
                           $sformatf("preview frame of source stamp %0d: digest %08h beside the faults, %08h alone",
                                     beside_stamps[k], beside[k], alone[c]));
        end
    kv_report::check(matched >= 2, $sformatf("%0d preview frames of the same source frame in both runs", matched));
  endtask

  // ROW BUDGET AT THE CORNER
  // A 256x256 crop at scale 1.0 with margins of 28 on a 314x314 source at fx = fy = 220.8, so the
  // crop grown by its margins reaches 0.71 fx from the principal point on both axes. Late latch
  // with stabilization off, one SOF, and the camera turning at 20 rad/s about every axis from 400
  // ticks after the scan-out of vertex row 0 to 300 ticks after that of row 16. The turn past row
  // 0 outgrows the budget within the frame, so most rows are held at the row budget, which the
  // smoother must have lowered to what the margin holds at the corner of the field.
  typedef class kv_geom_frame;

  localparam int LLB_SIZE = 314;
  localparam int LLB_FIRST_SOF = 6000;  // ticks after the timebase start
  localparam int LLB_OFFSET = 3000;
  localparam int LLB_STEP = 500;
  localparam int LLB_TURN_FROM = LLB_OFFSET + 400;  // ticks after the event stamp
  localparam int LLB_TURN_TO = LLB_OFFSET + 16 * LLB_STEP + 300;
  localparam real LLB_RATE = 20.0;  // rad/s

  // At three times the rate the rows from vertex row 8 on turn by more than the floor of r.w
  // allows (Mesh, Per-row virtual camera), so the floor decides their cameras.
  task automatic test_ll_budget_corner(bit lens, int budget, int margin, real rate = LLB_RATE);
    kv_synth_frame_set set;
    kv_imu_config imu;
    kv_stream_config cfg;
    kv_frame_state frame;
    kv_geom_frame model_points, design_points;
    longint event_stamp, turn_from, turn_to;
    int count, outside_model, outside_design;
    set = new("synthetic");
    if (!set.build(LLB_SIZE, LLB_SIZE, 1'b0, 3)) begin
      kv_report::error("synthetic frame set not built");
      return;
    end

    // Source, gyro and one stream
    src_line_time = 20;
    imu = new();
    imu.group_delay = 100;
    imu_gen.period = 150;
    imu_gen.delay_max = 0;
    foreach (imu_gen.shake_amp[i]) imu_gen.shake_amp[i] = 0.0;
    src_cfg[0] = source_from(set, SRC0_BASE);
    src_cfg[1] = source_from(set, SRC1_BASE);
    for (int s = 0; s < 2; s++) begin
      src_cfg[s].line_time = src_line_time;
      src_cfg[s].exposure = 400;
      src_cfg[s].fx = 32'(longint'($floor(220.8 * 65536.0 + 0.5)));
      src_cfg[s].fy = src_cfg[s].fx;
      sb.frames[s] = set;
    end
    preload(set, src_cfg[0]);
    producer[0].line_time = src_cfg[0].line_time;
    producer[0].height = src_cfg[0].height;
    producer[0].ring_count = src_cfg[0].ring_count;
    producer[0].exposure = src_cfg[0].exposure;
    imu_cfg = imu;
    imu_gen.bias_raw = imu.bias;
    sb.set_imu(imu);
    wait_until_ready();
    regs.program_imu(imu);
    imu_gen.start(TIMEBASE_START + 200);
    ll_begin();
    if (lens) begin
      kv_lens_table table_words;
      table_words = new();
      table_words.radial_preset(LENS_MAIN_BARREL, LLB_SIZE, LLB_SIZE);
      src_cfg[0].set_lens(table_words);
      lens_write(0, table_words);
      regs.program_lens_fields(0, src_cfg[0]);
    end
    for (int s = 0; s < 2; s++) sb.src_cfg[s] = src_cfg[s];

    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.set_scale(src_cfg[0], 65536);
    cfg.margin_x = margin;
    cfg.margin_y = margin;
    cfg.eis_en = 0;
    cfg.rs_en = 0;
    cfg.horizon_lock = 0;
    cfg.ext_trigger = 0;
    cfg.lead = -400000;
    cfg.ll_program = 1;
    cfg.ll_en = 1;
    cfg.ll_offset = LLB_OFFSET;
    cfg.ll_step = LLB_STEP;
    cfg.ll_lead = 0;
    cfg.ll_span = 0;
    cfg.ll_budget = budget;
    kv_report::check(kv_rand_pkg::config_error(cfg, src_cfg[0]) == "",
                     {"the bank breaks a rule of the configuration check: ",
                      kv_rand_pkg::config_error(cfg, src_cfg[0])});
    start_stream(0, cfg);
    producer[0].start_at(TIMEBASE_START + LLB_FIRST_SOF);

    // The turn, placed from the event stamp once the SOF is seen. A gyro sample describes the
    // camera a group delay before it is sent, so the generator's times are that much later.
    while (producer[0].frames.size() == 0) @(posedge clk);
    producer[0].stop_at_end = 1;
    event_stamp = producer[0].frames[0].stamp;
    turn_from = event_stamp + LLB_TURN_FROM + imu.group_delay - imu_gen.origin;
    turn_to = event_stamp + LLB_TURN_TO + imu.group_delay - imu_gen.origin;
    imu_gen.add_pan(real'(turn_from) * imu_gen.tick_seconds, real'(turn_to) * imu_gen.tick_seconds,
                    -rate, rate, rate);
    kv_report::note($sformatf("event stamp %0d, turn from %0d to %0d, gyro origin %0d", event_stamp,
                              event_stamp + LLB_TURN_FROM, event_stamp + LLB_TURN_TO,
                              imu_gen.origin));
    ll_wait_frames(0, 1);
    ll_quiesce();
    expect_status(0, 1, 0, 0);
    if (sb.finished[0].size() == 0 && sb.current[0] == null) begin
      kv_report::error("no frame of stream 0");
      return;
    end
    frame = (sb.current[0] != null) ? sb.current[0] : sb.finished[0][$];
    if (!frame.checked || frame.model_grid == null) begin
      kv_report::error($sformatf("stream 0 frame %0d not checked, or without the model's vertices",
                                 frame.record.frame_id));
      return;
    end
    kv_report::note($sformatf("ll_budget %0d, model row budget %0d to %0d, clamped rows %0d to %0d",
                              budget, frame.row_budget_low, frame.row_budget,
                              frame.budget_rows_min, frame.budget_rows_max));
    ll_expect(frame.row_budget < budget,
              $sformatf("model row budget %0d, not below ll_budget %0d", frame.row_budget, budget));

    // Every output pixel's source point, at the model's vertices and at the design's
    model_points = new();
    model_points.frame = frame;
    model_points.frame_id = frame.record.frame_id;
    model_points.grid = frame.model_grid;
    design_points = new();
    design_points.frame = frame;
    design_points.frame_id = frame.record.frame_id;
    design_points.grid = frame.grid;
    kv_report::note("source points at the model's vertices");
    outside_model = geom_outside(frame, model_points);
    kv_report::note("source points at the design's vertices");
    outside_design = geom_outside(frame, design_points);

    regs.budget_count(0, count);
    kv_report::note($sformatf("luma samples outside the source: %0d at the model's vertices, %0d at the design's; STM_BUDGET_COUNT %0d, model %0d to %0d rows",
                              outside_model, outside_design, count, sb.budget_min[0],
                              sb.budget_max[0]));
    ll_expect(count >= sb.budget_min[0] && count <= sb.budget_max[0] && sb.budget_min[0] > 0,
              $sformatf("STM_BUDGET_COUNT %0d, model %0d to %0d rows", count, sb.budget_min[0],
                        sb.budget_max[0]));
  endtask

  task automatic latch_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_ll_pan": test_ll_motion(1);
      "top_ll_shake": test_ll_motion(0);
      "top_ll_tilt": test_ll_tilt(0);
      "top_ll_tilt_eis": test_ll_tilt(1);
      "top_ll_tilt_rs": test_ll_tilt(0, 1);
      "top_ll_tilt_eis_rs": test_ll_tilt(1, 1);
      "top_ll_imu_stop": test_ll_imu_stop();
      "top_ll_toggle": test_ll_toggle();
      "top_ll_isolation": test_ll_isolation();
      "ll_budget_corner": test_ll_budget_corner(0, 42082, 28);
      "ll_budget_corner_lens": test_ll_budget_corner(1, 42082, 28);
      "ll_budget_max": test_ll_budget_corner(0, 65535, 23);
      "ll_budget_floor": test_ll_budget_corner(0, 42082, 28, 3.0 * LLB_RATE);
      default: found = 1'b0;
    endcase
    if (found) ll_sample_cover();
  endtask
