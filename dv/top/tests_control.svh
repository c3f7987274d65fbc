  // STREAM CONTROL, STATUS TIMING AND IMU START-UP
  // The way tests follow the claim rules with the scoreboard's way model, which checks every
  // begin and every refusal that the design makes. Cycle numbers are those of the scoreboard:
  // cycle c ends at edge c, and an SOF in cycle t is high between edges t - 1 and t.

  localparam int CTL_BEGIN_DELAY = 11;  // event at the port to o_frame_start of an idle stream
  localparam int CTL_REFUSE_DELAY = 8;  // event at the port to frame_dropped for a claim rule
  localparam int CTL_RELEASE_LIMIT = 32;  // frame end of a holder to the begin of a waiting stream

  // Commit of one or more streams, told to the scoreboard and to its way model.
  task automatic ctl_commit(bit [3:0] streams, kv_stream_config cfg[4]);
    for (int n = 0; n < NUM_STREAMS; n++)
      if (streams[n]) begin
        stream_cfg[n] = cfg[n];
        regs.program_source(cfg[n].source, src_cfg[cfg[n].source]);
        regs.program_stream(n, cfg[n]);
      end
    regs.commit(streams);
    for (int n = 0; n < NUM_STREAMS; n++)
      if (streams[n]) begin
        sb.pending_cfg[n] = cfg[n];
        sb.ways.commit(n, cfg[n], kv_rand_pkg::config_error(cfg[n], src_cfg[cfg[n].source]) == "");
      end
  endtask

  task automatic ctl_commit_one(int n, kv_stream_config cfg);
    kv_stream_config banks[4];
    banks[n] = cfg;
    ctl_commit(4'(1 << n), banks);
  endtask

  // Wait at falling edges for the next SOF of a source; the SOF is high in the current cycle
  // when this returns.
  task automatic ctl_next_sof(int s, int limit, output longint sof);
    int seen;
    longint deadline;
    seen = producer[s].frames.size();
    deadline = longint'(cycle) + limit;
    sof = -1;
    while (producer[s].frames.size() == seen && longint'(cycle) < deadline) @(negedge clk);
    if (producer[s].frames.size() == seen) begin
      kv_report::error($sformatf("no SOF of source %0d within %0d cycles", s, limit));
      return;
    end
    sof = producer[s].frames[$].sof_cycle;
  endtask

  // Read a register with its setup phase in the given cycle.
  task automatic ctl_read_at(bit [11:0] addr, longint setup, output bit [31:0] value);
    bit err;
    @(negedge clk);
    kv_report::check(longint'(cycle) <= setup - 2,
                     $sformatf("read planned for cycle %0d, too late at cycle %0d", setup, cycle));
    while (longint'(cycle) < setup - 2) @(negedge clk);
    @(posedge clk);
    regs.apb.access(1'b0, addr, 32'h0, 4'h0, value, err, 1'b1);
    kv_report::check(err == 1'b0, $sformatf("read of 0x%03h answered PSLVERR", addr));
  endtask

  // Every stream in the set idle, its frames written, and its source in vertical blanking with
  // at least margin cycles to the next SOF.
  task automatic ctl_wait_idle(bit [1:0] sources, bit [3:0] streams, int margin, int limit,
                               string what);
    longint deadline;
    bit ready;
    deadline = longint'(cycle) + limit;
    ready = 0;
    while (!ready && longint'(cycle) < deadline) begin
      @(posedge clk);
      ready = 1;
      for (int n = 0; n < NUM_STREAMS; n++)
        if (streams[n] && sb.frames_checked[n] < sb.frames_begun[n]) ready = 0;
      for (int s = 0; s < 2; s++)
        if (sources[s] && (producer[s].writing || producer[s].next_event - longint'(cycle) < margin))
          ready = 0;
    end
    kv_report::check(ready, $sformatf("%s: streams %b not idle with sources %b in blanking within %0d cycles",
                                      what, streams, sources, limit));
    for (int n = 0; n < NUM_STREAMS; n++)
      if (streams[n]) begin
        int state, error, done, drops, skipped, clamped;
        regs.status(n, state, error, done, drops, skipped, clamped);
        kv_report::check(state == int'(STATE_IDLE),
                         $sformatf("%s: stream %0d state %0d, expected idle", what, n, state));
      end
  endtask

  task automatic ctl_expect_state(int n, int expected, string what);
    int state, error, done, drops, skipped, clamped;
    regs.status(n, state, error, done, drops, skipped, clamped);
    kv_report::check(state == expected, $sformatf("%s: stream %0d state %0d, expected %0d", what, n,
                                                  state, expected));
  endtask

  // Dropped count and last error of a stream against the way model's refusals.
  task automatic ctl_expect_refusals(int n, string what);
    int state, error, done, drops, skipped, clamped;
    regs.status(n, state, error, done, drops, skipped, clamped);
    kv_report::check(drops == sb.ways.refusals[n] &&
                     error == ((sb.ways.refusals[n] > 0) ? int'(ERR_CONFIG) : 0),
                     $sformatf("%s: stream %0d dropped %0d frames with last error %0d, model %0d refusals",
                               what, n, drops, error, sb.ways.refusals[n]));
  endtask

  // STATUS STATE AT THE FRAME BEGIN
  // One STM_STATUS read per SOF, each with its setup phase a fixed number of cycles after the
  // SOF, from t + 8 to t + 13. The stream is idle with no read outstanding at every SOF, so its
  // frame starts in t + 11, and the state is that of the setup-phase cycle.
  task automatic test_state_at_begin();
    kv_stream_config cfg;
    int offsets[6] = '{8, 9, 10, 11, 12, 13};
    bring_up("src_p010_testsrc2");
    producer[0].vblank = 20000;
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    start_stream(0, cfg);
    producer[0].start(3000);
    foreach (offsets[k]) begin
      longint sof, setup, start;
      bit [31:0] value;
      int begun, expected;
      if (k > 0) ctl_wait_idle(2'b01, 4'b0001, 200, 80000, "before the SOF");
      begun = sb.frames_begun[0];
      ctl_next_sof(0, 100000, sof);
      if (sof < 0) return;
      setup = sof + offsets[k];
      ctl_read_at(12'(STM_STATUS_BASE + ST_STATUS), setup, value);
      iso_wait_begun(0, begun + 1, 200, "frame after the SOF");
      if (sb.frames_begun[0] <= begun) return;
      start = sb.current[0].start_cycle;
      kv_report::check(start == sof + CTL_BEGIN_DELAY,
                       $sformatf("SOF in cycle %0d, frame start in cycle %0d, expected %0d", sof, start,
                                 sof + CTL_BEGIN_DELAY));
      expected = (setup >= start) ? int'(STATE_RUNNING) : int'(STATE_WAITING);
      kv_report::note($sformatf("SOF in cycle %0d, setup phase SOF + %0d, frame start SOF + %0d, state %0d",
                                sof, offsets[k], start - sof, value[1:0]));
      kv_report::check(int'(value[1:0]) == expected,
                       $sformatf("STM_STATUS.state %0d with its setup phase in cycle SOF + %0d, frame start SOF + %0d, expected %0d",
                                 value[1:0], offsets[k], start - sof, expected));
    end
    wait_frames(0, 6);
    expect_status(0, 6, 0, 0);
  endtask

  // IMU SAMPLES BEFORE THE TIMEBASE PASSES THE GROUP DELAY
  // The timebase counts the clock from zero in the first cycle with reset released. Samples are
  // accepted every 150 cycles from cycle 21 with consecutive counts, and the group delay is
  // 3,000 ticks, so the first 20 samples are discarded as gaps and the one of cycle 3,021 is the
  // first history entry, with stamp 21. The first frame's SOF comes before that sample, so its
  // queries wait for the history.
  localparam int CTL_GROUP_DELAY = 3000;
  localparam int CTL_IMU_PERIOD = 150;
  localparam int CTL_FIRST_SAMPLE = 21;

  task automatic test_imu_timebase_start();
    kv_frame_set set;
    kv_stream_config cfg;
    bit [31:0] value;
    int below;
    longint first_placed;
    apply_reset(10, 0);
    sb.new_phase();
    imu_gen.period = CTL_IMU_PERIOD;
    imu_gen.delay_max = 0;
    // The generator offers a sample in the cycle after the timebase reaches its due value.
    imu_gen.start(CTL_FIRST_SAMPLE - 1);
    imu_cfg = new();
    imu_cfg.bias = '{310, -120, 55};
    imu_cfg.group_delay = CTL_GROUP_DELAY;
    imu_gen.bias_raw = imu_cfg.bias;
    sb.set_imu(imu_cfg);
    // The group delay first, so that it applies before the first sample leaves the FIFO.
    regs.apb.write(REG_IMU_GROUP_DELAY, imu_cfg.group_delay);
    regs.program_imu(imu_cfg);

    // Sources of bring_up, without its gyro start.
    set = load_frames("src_p010_testsrc2");
    src_cfg[0] = source_from(set, SRC0_BASE);
    src_cfg[1] = source_from(set, SRC1_BASE);
    src_cfg[0].line_time = src_line_time;
    src_cfg[1].line_time = src_line_time;
    sb.frames[0] = set;
    sb.frames[1] = set;
    sb.src_cfg[0] = src_cfg[0];
    sb.src_cfg[1] = src_cfg[1];
    preload(set, src_cfg[0]);
    producer[0].line_time = src_cfg[0].line_time;
    producer[0].height = src_cfg[0].height;
    producer[0].ring_count = src_cfg[0].ring_count;
    producer[0].exposure = src_cfg[0].exposure;
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    start_stream(0, cfg);
    // The SOF stamp is the timebase less the exposure, so the first SOF waits for 2,200.
    producer[0].start_at(2200);
    wait_frames(0, 3);

    // Input as filed, and the model's view of it
    kv_report::check(imu_gen.accepted.size() > 30 && imu_gen.accepted[0].stamp == CTL_FIRST_SAMPLE &&
                     imu_gen.accepted[1].stamp == CTL_FIRST_SAMPLE + CTL_IMU_PERIOD,
                     $sformatf("first samples accepted at timebase %0d and %0d",
                               imu_gen.accepted.size() > 0 ? imu_gen.accepted[0].stamp : -1,
                               imu_gen.accepted.size() > 1 ? imu_gen.accepted[1].stamp : -1));
    below = 0;
    first_placed = -1;
    foreach (imu_gen.accepted[k])
      if (imu_gen.accepted[k].stamp < CTL_GROUP_DELAY) below++;
      else if (first_placed < 0) first_placed = imu_gen.accepted[k].cycle;
    kv_report::check(below == 20 && sb.early_discards == below && sb.orient.gaps == below &&
                     sb.orient.size() > 0 && sb.orient.stamp[0] == CTL_FIRST_SAMPLE,
                     $sformatf("%0d samples below the group delay, model discarded %0d with %0d gaps, first entry stamp %0d",
                               below, sb.early_discards, sb.orient.gaps,
                               sb.orient.size() > 0 ? sb.orient.stamp[0] : -1));
    kv_report::check(producer[0].frames.size() > 0 && first_placed > 0 &&
                     producer[0].frames[0].sof_cycle < first_placed,
                     $sformatf("first SOF in cycle %0d, first sample placed in cycle %0d",
                               producer[0].frames.size() > 0 ? producer[0].frames[0].sof_cycle : -1,
                               first_placed));

    regs.apb.read(REG_GAP_COUNT, value);
    kv_report::note($sformatf("GAP_COUNT %0d, first history entry at stamp %0d", value,
                              sb.orient.size() > 0 ? sb.orient.stamp[0] : -1));
    kv_report::check(value == 32'(sb.orient.gaps),
                     $sformatf("GAP_COUNT %0d, model gaps %0d", value, sb.orient.gaps));
    regs.apb.read(REG_EARLY_COUNT, value);
    kv_report::check(value == 32'(sb.early_answers),
                     $sformatf("EARLY_COUNT %0d, model answers before the oldest entry %0d", value,
                               sb.early_answers));
    regs.apb.read(REG_IRQ_STATUS, value);
    kv_report::check(value[8] == 1'b1, $sformatf("IRQ_STATUS 0x%08h after discarded samples", value));
    expect_status(0, 3, 0, 0);
  endtask

  // WAY MASKS THAT MEET THE CLAIM OF ANOTHER STREAM
  // Streams 0 and 1 on sources 0 and 1 run a frame each on ways 0x0F and 0xF0 and go idle.
  // One commit gives them 0x3F and 0xFC, and each keeps its old ways, which the new mask
  // contains, so each new mask meets the other's claim. The stream whose event reaches its
  // handover first is refused, and the other begins. Lag moves the SOF of source 1 against
  // that of source 0, and zero puts both in one cycle. The refused stream ignores its next
  // event and takes the ways left free after a new commit.
  task automatic test_ways_overlap(int lag);
    kv_stream_config banks[4];
    kv_way_model plan;
    string verdict[2];
    longint sof[2], drop_at, start;
    int order[2];
    int refused, other, begun;
    // Two frames side by side take about 60,000 cycles, so each source period is 84,576.
    iso_sources(64, 64, 3);
    producer[0].vblank = 60000;
    producer[1].vblank = 60000;
    sb.ways = new();
    fork
      iso_monitor();
    join_none
    banks[0] = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    banks[0].way_mask = 8'h0F;
    banks[1] = stream_for(1, src_cfg[1], 1, 256, 256, 10);
    banks[1].way_mask = 8'hF0;
    ctl_commit(4'b0011, banks);
    producer[0].start(3000);
    producer[1].start(3000 + lag);
    iso_wait_checked(0, 1, 80000, "first frame");
    iso_wait_checked(1, 1, 80000, "first frame");
    ctl_wait_idle(2'b11, 4'b0011, 2000, 80000, "before the commit");

    banks[0] = new banks[0];
    banks[0].way_mask = 8'h3F;
    banks[1] = new banks[1];
    banks[1].way_mask = 8'hFC;
    ctl_commit(4'b0011, banks);

    // The model in the order in which the events reach their handovers.
    order = (lag < 0) ? '{1, 0} : '{0, 1};
    plan = sb.ways.copy();
    foreach (order[k]) begin
      verdict[order[k]] = plan.expect_handover(order[k]);
      if (verdict[order[k]] == "") plan.granted(order[k], plan.next_bank(order[k]));
      else plan.refused(order[k]);
    end
    kv_report::note($sformatf("model: stream 0 '%s', stream 1 '%s'", verdict[0], verdict[1]));
    refused = (verdict[order[0]] != "") ? order[0] : order[1];
    other = 1 - refused;
    kv_report::check(verdict[refused] != "" && verdict[other] == "",
                     "model refuses exactly one of the two banks");

    begun = sb.frames_begun[other];
    fork
      ctl_next_sof(0, 100000, sof[0]);
      ctl_next_sof(1, 100000, sof[1]);
    join
    kv_report::note($sformatf("SOFs in cycles %0d and %0d", sof[0], sof[1]));
    if (sof[0] < 0 || sof[1] < 0) return;

    // The first handover is refused; a tie goes to stream 0, and the other stream is then
    // granted one cycle late.
    begin
      longint deadline;
      deadline = sof[refused] + 200;
      while (iso_drop_codes[refused].size() == 0 && longint'(cycle) < deadline) @(posedge clk);
    end
    kv_report::check(iso_drop_codes[refused].size() == 1 && iso_drop_codes[refused][0] == int'(ERR_CONFIG),
                     $sformatf("stream %0d: %0d drops within 200 cycles of its SOF, first code %0d",
                               refused, iso_drop_codes[refused].size(),
                               iso_drop_codes[refused].size() > 0 ? iso_drop_codes[refused][0] : -1));
    if (iso_drop_cycles[refused].size() > 0) begin
      drop_at = iso_drop_cycles[refused][0];
      kv_report::note($sformatf("stream %0d refused in cycle %0d", refused, drop_at));
      kv_report::check(drop_at == sof[refused] + CTL_REFUSE_DELAY,
                       $sformatf("stream %0d refused in cycle %0d, SOF in cycle %0d, expected SOF + %0d",
                                 refused, drop_at, sof[refused], CTL_REFUSE_DELAY));
    end
    iso_wait_begun(other, begun + 1, 200, "frame of the bank that fits");
    if (sb.frames_begun[other] > begun) begin
      start = sb.current[other].start_cycle;
      kv_report::note($sformatf("stream %0d began in cycle %0d", other, start));
      kv_report::check(start == sof[other] + CTL_BEGIN_DELAY + ((sof[0] == sof[1]) ? 1 : 0),
                       $sformatf("stream %0d began in cycle %0d, SOF in cycle %0d", other, start,
                                 sof[other]));
    end
    ctl_expect_refusals(refused, "after the refusal");
    ctl_expect_refusals(other, "after the refusal");
    ctl_expect_state(refused, int'(STATE_IDLE), "after the refusal");
    ctl_expect_state(other, int'(STATE_RUNNING), "after the refusal");
    iso_expect_irq(refused);

    // The next event of the refused stream is ignored.
    begin
      int refused_begun;
      longint next;
      refused_begun = sb.frames_begun[refused];
      ctl_next_sof(refused, 100000, next);
      repeat (200) @(posedge clk);
      kv_report::check(sb.frames_begun[refused] == refused_begun && iso_drop_codes[refused].size() == 1,
                       $sformatf("stream %0d after its next SOF: %0d frames begun, %0d drops", refused,
                                 sb.frames_begun[refused] - refused_begun, iso_drop_codes[refused].size()));
      ctl_expect_state(refused, int'(STATE_IDLE), "event of a blocked stream");
    end

    // A bank on the ways that the other stream leaves free. At scale 1.08 in P010 one way is
    // the footprint bound.
    iso_wait_checked(other, begun + 1, 80000, "frame of the bank that fits");
    begin
      kv_stream_config recovery;
      string why;
      int refused_begun;
      recovery = stream_for(refused, src_cfg[refused], refused, 256, 256, 28);
      recovery.way_mask = ~banks[other].way_mask;
      kv_report::check(kv_rand_pkg::config_error(recovery, src_cfg[refused]) == "",
                       "recovery bank breaks a field rule");
      refused_begun = sb.frames_begun[refused];
      ctl_commit_one(refused, recovery);
      why = sb.ways.expect_handover(refused);
      kv_report::check(why == "", $sformatf("model refuses the recovery bank: %s", why));
      iso_wait_checked(refused, sb.frames_checked[refused] + 1, 200000, "recovery bank");
    end
    iso_wait_checked(other, begun + 2, 80000, "second frame of the bank that fits");
    ctl_expect_refusals(0, "end");
    ctl_expect_refusals(1, "end");
    kv_report::check(sb.ways.faults == 0 && sb.ways.checks > 0,
                     $sformatf("way model: %0d faults in %0d checks", sb.ways.faults, sb.ways.checks));
    iso_finish(4'b0011);
  endtask

  // Stream 0 stays idle with no event on ways 0x0F, and stream 1 alone is committed with 0x3C,
  // which meets that claim. Stream 1 must be refused at its first event, not wait.
  task automatic test_ways_overlap_idle();
    kv_stream_config banks[4], narrow, recovery;
    string why;
    longint sof, next;
    int begun;
    // Two frames side by side take about 60,000 cycles, so each source period is 84,576.
    iso_sources(64, 64, 3);
    producer[0].vblank = 60000;
    producer[1].vblank = 60000;
    sb.ways = new();
    fork
      iso_monitor();
    join_none
    banks[0] = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    banks[0].way_mask = 8'h0F;
    banks[1] = stream_for(1, src_cfg[1], 1, 256, 256, 10);
    banks[1].way_mask = 8'hF0;
    ctl_commit(4'b0011, banks);
    producer[0].start(3000);
    producer[1].start(3000);
    // Source 0 ends after its first frame.
    while (producer[0].frames.size() == 0) @(posedge clk);
    producer[0].stop_at_end = 1;
    iso_wait_checked(0, 1, 80000, "first frame");
    iso_wait_checked(1, 1, 80000, "first frame");
    ctl_wait_idle(2'b10, 4'b0011, 2000, 80000, "before the commit");
    kv_report::check(!producer[0].enabled, "source 0 still running");

    narrow = new banks[1];
    narrow.way_mask = 8'h3C;
    ctl_commit_one(1, narrow);
    why = sb.ways.expect_handover(1);
    kv_report::note($sformatf("model: stream 1 '%s'", why));
    kv_report::check(why != "", "model grants a bank that meets the claim of idle stream 0");

    ctl_next_sof(1, 100000, sof);
    if (sof < 0) return;
    begin
      longint deadline;
      deadline = sof + 200;
      while (iso_drop_codes[1].size() == 0 && longint'(cycle) < deadline) @(posedge clk);
    end
    kv_report::check(iso_drop_codes[1].size() == 1 && iso_drop_codes[1][0] == int'(ERR_CONFIG) &&
                     iso_drop_cycles[1][0] == sof + CTL_REFUSE_DELAY,
                     $sformatf("stream 1 SOF in cycle %0d: %0d drops within 200 cycles, first in cycle %0d with code %0d, expected cycle %0d with %0d",
                               sof, iso_drop_codes[1].size(),
                               iso_drop_cycles[1].size() > 0 ? iso_drop_cycles[1][0] : -1,
                               iso_drop_codes[1].size() > 0 ? iso_drop_codes[1][0] : -1,
                               sof + CTL_REFUSE_DELAY, int'(ERR_CONFIG)));
    if (iso_drop_cycles[1].size() > 0)
      kv_report::note($sformatf("stream 1 refused in cycle %0d", iso_drop_cycles[1][0]));
    ctl_expect_refusals(1, "after the refusal");
    ctl_expect_refusals(0, "after the refusal");
    ctl_expect_state(1, int'(STATE_IDLE), "after the refusal");
    ctl_expect_state(0, int'(STATE_IDLE), "after the refusal");
    iso_expect_irq(1);

    // Blocked until a new commit: its next event is ignored, and the old mask runs again.
    begun = sb.frames_begun[1];
    ctl_next_sof(1, 100000, next);
    repeat (200) @(posedge clk);
    kv_report::check(sb.frames_begun[1] == begun && iso_drop_codes[1].size() == 1,
                     $sformatf("stream 1 after its next SOF: %0d frames begun, %0d drops",
                               sb.frames_begun[1] - begun, iso_drop_codes[1].size()));
    recovery = new banks[1];
    ctl_commit_one(1, recovery);
    why = sb.ways.expect_handover(1);
    kv_report::check(why == "", $sformatf("model refuses the old bank again: %s", why));
    iso_wait_checked(1, sb.frames_checked[1] + 1, 200000, "bank committed again");
    ctl_expect_refusals(1, "end");
    kv_report::check(sb.ways.faults == 0 && sb.ways.checks > 0,
                     $sformatf("way model: %0d faults in %0d checks", sb.ways.faults, sb.ways.checks));
    iso_finish(4'b0011);
  endtask

  // The example of Ways and MSHR reserves: stream 1 holds ways 0 to 5 and stream 2 ways 6 and
  // 7, and one commit gives stream 1 ways 2 to 7 and stream 2 ways 0 and 1. Stream 1 reaches
  // its handover while stream 2 still runs its frame, so it waits for ways 6 and 7 until that
  // frame ends. Stream 2 then begins at its own event, on ways that stream 1 has given up.
  task automatic test_ways_spec_example();
    kv_stream_config banks[4];
    longint sof, freed, start, second;
    int begun[4];
    string why[4];
    iso_sources(48, 240, 3);
    producer[1].vblank = 20000;
    // Stream 2 reads up to about row 335 of source 1, so its frame ends near cycle 82,000. The
    // second SOF of source 0 comes near cycle 62,000, while it runs, and stream 1 has long
    // finished its first frame by then.
    producer[0].vblank = 40000;
    sb.ways = new();
    fork
      iso_monitor();
    join_none
    banks[1] = stream_for(1, src_cfg[0], 0, 256, 256, 10);
    banks[1].way_mask = 8'h3F;
    banks[2] = stream_for(2, src_cfg[1], 1, 256, 256, 28);
    banks[2].way_mask = 8'hC0;
    ctl_commit(4'b0110, banks);
    producer[1].start(2000);
    producer[0].start(4000);
    iso_wait_checked(1, 1, 60000, "first frame");
    ctl_wait_idle(2'b01, 4'b0010, 2000, 60000, "before the commit");
    kv_report::check(sb.frames_begun[2] == 1 && sb.frames_checked[2] == 0,
                     "stream 2 not in its first frame at the commit");

    banks[1] = new banks[1];
    banks[1].way_mask = 8'hFC;
    banks[2] = new banks[2];
    banks[2].way_mask = 8'h03;
    ctl_commit(4'b0110, banks);
    why[1] = sb.ways.expect_handover(1);
    why[2] = sb.ways.expect_handover(2);
    kv_report::note($sformatf("model: way claims 0x%02h and 0x%02h, stream 1 '%s', stream 2 '%s'",
                              sb.ways.way_claim(1), sb.ways.way_claim(2), why[1], why[2]));
    kv_report::check(why[1] == "" && why[2] == "" && sb.ways.way_claim(1) == 8'h3C &&
                     sb.ways.way_claim(2) == 8'h00, "way claims of the example");

    // Stream 1 waits for ways 6 and 7.
    begun[1] = sb.frames_begun[1];
    begun[2] = sb.frames_begun[2];
    ctl_next_sof(0, 60000, sof);
    if (sof < 0) return;
    kv_report::check(sb.frames_checked[2] == 0, "stream 2 finished before the SOF of stream 1");
    repeat (100) @(posedge clk);
    ctl_expect_state(1, int'(STATE_WAITING), "stream 1 in its handover");
    ctl_expect_refusals(1, "stream 1 in its handover");

    // It begins once stream 2 has written its frame.
    iso_wait_checked(2, 1, 80000, "frame of stream 2 before the swap");
    begin
      longint deadline;
      deadline = longint'(cycle) + 200;
      while (iso_done_cycles[2].size() == 0 && longint'(cycle) < deadline) @(posedge clk);
    end
    if (iso_done_cycles[2].size() == 0) begin
      kv_report::error("stream 2 wrote its frame without a frame_done event");
      return;
    end
    freed = iso_done_cycles[2][0];
    iso_wait_begun(1, begun[1] + 1, CTL_RELEASE_LIMIT + 8, "stream 1 after stream 2's frame");
    if (sb.frames_begun[1] > begun[1]) begin
      start = sb.current[1].start_cycle;
      kv_report::note($sformatf("stream 2 frame written in cycle %0d, stream 1 began in cycle %0d",
                                freed, start));
      kv_report::check(start > freed && start <= freed + CTL_RELEASE_LIMIT,
                       $sformatf("stream 1 began %0d cycles after stream 2's frame_done", start - freed));
    end

    // Stream 2 finds ways 0 and 1 free at its next event.
    ctl_next_sof(1, 60000, second);
    if (second < 0) return;
    iso_wait_begun(2, begun[2] + 1, 200, "stream 2 on ways 0 and 1");
    if (sb.frames_begun[2] > begun[2])
      kv_report::check(sb.current[2].start_cycle == second + CTL_BEGIN_DELAY,
                       $sformatf("stream 2 SOF in cycle %0d, began in cycle %0d", second,
                                 sb.current[2].start_cycle));
    iso_wait_checked(1, 2, 80000, "stream 1 after the swap");
    iso_wait_checked(2, 2, 120000, "stream 2 after the swap");
    iso_expect_active(1, banks[1], "after the swap");
    iso_expect_active(2, banks[2], "after the swap");
    ctl_expect_refusals(1, "end");
    ctl_expect_refusals(2, "end");
    kv_report::check(sb.ways.faults == 0 && sb.ways.checks >= 4,
                     $sformatf("way model: %0d faults in %0d checks", sb.ways.faults, sb.ways.checks));
    iso_finish(4'b0110);
  endtask

  task automatic control_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "status_state_at_begin": test_state_at_begin();
      "imu_timebase_start": test_imu_timebase_start();
      "ways_overlap_both": test_ways_overlap(0);
      "ways_overlap_first1": test_ways_overlap(-500);
      "ways_overlap_idle": test_ways_overlap_idle();
      "ways_spec_example": test_ways_spec_example();
      default: found = 1'b0;
    endcase
  endtask
