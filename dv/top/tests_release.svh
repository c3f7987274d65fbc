  // RELEASE CHECKS
  // Requirements that no other top-level test exercises. Every test of this group forks
  // rel_monitor.

  int rel_qos_checks[2] = '{0, 0};  // by class, BULK then PREVIEW
  int rel_qos_faults = 0;
  int rel_queries[2] = '{0, 0};  // orientation queries by source

  // QoS of every accepted address against the class of the stream named by its ID, and the
  // sources that the orientation queries name.
  task automatic rel_monitor();
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) rel_check_qos("AR", axi.arid, axi.arqos);
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) rel_check_qos("AW", axi.awid, axi.awqos);
      for (int p = 0; p < NUM_QPORTS; p++)
        if (u_eis.orient_q_valid[p] === 1'b1 && u_eis.orient_q_ready[p] === 1'b1)
          rel_queries[u_eis.orient_q_req[p].source]++;
    end
  endtask

  function automatic void rel_check_qos(string channel, bit [1:0] id, bit [3:0] qos);
    kv_stream_config cfg;
    bit [3:0] expected;
    cfg = stream_cfg[id];
    if (cfg == null) begin
      kv_report::error($sformatf("%s with ID %0d, which no stream of the test uses", channel, id));
      return;
    end
    expected = cfg.preview ? 4'hC : 4'h4;
    rel_qos_checks[cfg.preview]++;
    if (qos != expected) begin
      rel_qos_faults++;
      if (rel_qos_faults <= 8)
        kv_report::error($sformatf("%s ID %0d QoS %h, expected %h for a %s stream", channel, id, qos,
                                   expected, cfg.preview ? "PREVIEW" : "BULK"));
    end
  endfunction

  // Common start with given IMU settings, which the scoreboard takes before the first sample.
  task automatic rel_bring_up(kv_frame_set set, kv_imu_config imu);
    src_cfg[0] = source_from(set, SRC0_BASE);
    src_cfg[1] = source_from(set, SRC1_BASE);
    for (int s = 0; s < 2; s++) begin
      src_cfg[s].line_time = src_line_time;
      sb.frames[s] = set;
      sb.src_cfg[s] = src_cfg[s];
      preload(set, src_cfg[s]);
      producer[s].line_time = src_cfg[s].line_time;
      producer[s].height = src_cfg[s].height;
      producer[s].ring_count = src_cfg[s].ring_count;
      producer[s].exposure = src_cfg[s].exposure;
    end
    imu_cfg = imu;
    imu_gen.bias_raw = imu_cfg.bias;
    sb.set_imu(imu_cfg);
    wait_until_ready();
    regs.program_imu(imu_cfg);
    imu_gen.start(TIMEBASE_START + 400);
    fork
      rel_monitor();
    join_none
  endtask

  function automatic kv_imu_config rel_default_imu();
    kv_imu_config imu;
    imu = new();
    imu.bias = '{310, -120, 55};
    return imu;
  endfunction

  // Rotation of angle degrees about one axis (0 x, 1 y, 2 z) as a Q2.16 mounting matrix.
  function automatic void rel_mount_axis(kv_imu_config imu, int s, int axis, real degrees);
    real c, n;
    int a, b;
    c = $cos(degrees * 3.14159265358979 / 180.0);
    n = $sin(degrees * 3.14159265358979 / 180.0);
    a = (axis + 1) % 3;
    b = (axis + 2) % 3;
    for (int k = 0; k < 9; k++) imu.mount[s][k] = 0;
    imu.mount[s][3*axis+axis] = 65536;
    imu.mount[s][3*a+a] = int'($floor(c * 65536.0 + 0.5));
    imu.mount[s][3*b+b] = int'($floor(c * 65536.0 + 0.5));
    imu.mount[s][3*a+b] = -int'($floor(n * 65536.0 + 0.5));
    imu.mount[s][3*b+a] = int'($floor(n * 65536.0 + 0.5));
  endfunction

  // Each source with its own mounting rotation, a group delay and a bias, and a pan on every
  // axis. A PREVIEW stream reads source 0 and a BULK stream source 1 (streams 2 and 3, so IDs 2
  // and 3), and every address carries the QoS of its class.
  task automatic test_rel_mount_qos();
    kv_imu_config imu;
    kv_stream_config preview, bulk;
    real apart;
    imu = rel_default_imu();
    imu.group_delay = 777;
    rel_mount_axis(imu, 0, 2, 30.0);
    rel_mount_axis(imu, 1, 0, -90.0);
    imu_gen.add_pan(0.004, 0.040, 0.6, -0.4, 0.9);
    src_line_time = 128;
    rel_bring_up(load_frames("src_p010_testsrc2"), imu);
    preview = stream_for(2, src_cfg[0], 0, 256, 256, 10);
    preview.preview = 1;
    preview.way_mask = 8'h0F;
    preview.mshr_quota = 96;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = 300;
    bulk = stream_for(3, src_cfg[1], 1, 320, 256, 10);
    bulk.way_mask = 8'hF0;
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.lead = -2000;
    start_stream(2, preview);
    start_stream(3, bulk);
    producer[0].start_at(TIMEBASE_START + 6000);
    producer[1].start_at(TIMEBASE_START + 6000);
    wait_frames(2, 3);
    wait_frames(3, 3);
    expect_status(2, 3, 0, 0);
    expect_status(3, 3, 0, 0);
    apart = angle_deg(sb.orient.q[0], sb.orient.q[1]);
    kv_report::note($sformatf("model orientations of the two sources %.3f degree apart; queries %0d on source 0, %0d on source 1",
                              apart, rel_queries[0], rel_queries[1]));
    kv_report::check(apart > 1.0, $sformatf("mounting rotations leave the sources %.4f degree apart", apart));
    kv_report::check(rel_queries[0] > 0 && rel_queries[1] > 0,
                     $sformatf("queries %0d on source 0, %0d on source 1", rel_queries[0], rel_queries[1]));
    kv_report::note($sformatf("QoS checked on %0d BULK and %0d PREVIEW addresses, %0d wrong",
                              rel_qos_checks[0], rel_qos_checks[1], rel_qos_faults));
    kv_report::check(rel_qos_checks[0] > 0 && rel_qos_checks[1] > 0 && rel_qos_faults == 0,
                     $sformatf("QoS: %0d BULK and %0d PREVIEW addresses, %0d wrong", rel_qos_checks[0],
                               rel_qos_checks[1], rel_qos_faults));
  endtask

  // The gyro runs alone for 64,000 accepted samples (about 8.2 million cycles, the ingress takes
  // one sample every 128 cycles) with hand shake and a pan on each axis. A stream then runs one
  // frame on each source, and every orientation answer is compared with the double-precision
  // model of the scoreboard.
  task automatic test_rel_orient_64k();
    kv_stream_config cfg0, cfg1;
    int target;
    if (!$value$plusargs("gyro_samples=%d", target)) target = 64000;
    imu_gen.add_pan(0.5, 1.5, 0.30, 0.0, 0.0);
    imu_gen.add_pan(2.0, 3.0, 0.0, -0.40, 0.20);
    imu_gen.add_pan(4.0, 5.0, 0.0, 0.0, 0.50);
    imu_gen.add_pan(6.0, 7.5, -0.20, 0.30, -0.10);
    src_line_time = 128;
    begin
      kv_imu_config imu;
      imu = rel_default_imu();
      rel_mount_axis(imu, 1, 1, 20.0);
      rel_bring_up(load_frames("src_p010_testsrc2"), imu);
    end
    while (imu_gen.accepted.size() < target) begin
      repeat (1000) @(posedge clk);
      if (cycle % 1_000_000 < 1000)
        kv_report::note($sformatf("cycle %0d: %0d gyro samples accepted", cycle, imu_gen.accepted.size()));
    end
    kv_report::note($sformatf("cycle %0d: %0d gyro samples accepted, model history %0d entries",
                              cycle, imu_gen.accepted.size(), sb.orient.size()));
    cfg0 = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg1 = stream_for(1, src_cfg[1], 1, 256, 256, 10);
    cfg0.way_mask = 8'h0F;
    cfg1.way_mask = 8'hF0;
    cfg0.mshr_reserve = 16;
    cfg1.mshr_reserve = 16;
    cfg0.mshr_quota = 64;
    cfg1.mshr_quota = 64;
    start_stream(0, cfg0);
    start_stream(1, cfg1);
    producer[0].start(2000);
    producer[1].start(2000);
    wait_frames(0, 1);
    wait_frames(1, 1);
    expect_status(0, 1, 0, 0);
    expect_status(1, 1, 0, 0);
    kv_report::note($sformatf("orientation after %0d gyro samples: %0d answers, worst %.6f degree (limit 0.01)",
                              sb.orient.size(), sb.answers, sb.worst_orient));
    kv_report::check(sb.orient.size() >= target && sb.answers > 0,
                     $sformatf("%0d answers checked after %0d samples", sb.answers, sb.orient.size()));
    kv_report::check(rel_queries[0] > 0 && rel_queries[1] > 0,
                     $sformatf("queries %0d on source 0, %0d on source 1", rel_queries[0], rel_queries[1]));
  endtask

  // Two BULK streams with weights 6 and 2 read complete source frames, so both stay
  // backlogged, and execute is the bottleneck (about 50 lines a block at scale 0.5). While both
  // are inside a frame the round robin must give stream 0 three blocks for each of stream 1,
  // which the output bytes show because both write blocks of the same size. With both streams
  // always ready, the blocks of stream 0 in any window differ from three times those of stream 1
  // by at most one quantum (6 blocks), so at 40 or more blocks of stream 1 the ratio is within
  // 0.15 of 3. The check allows 0.3, the rest being for blocks in flight at the window's edges.
  task automatic test_rel_weights();
    kv_stream_config heavy, light;
    longint bytes0[2], bytes1[2], cycle0, cycle1;
    real ratio;
    src_line_time = 16;
    rel_bring_up(load_frames("src_p010_testsrc2"), rel_default_imu());
    heavy = stream_for(0, src_cfg[0], 0, 1024, 512, 0);
    light = stream_for(1, src_cfg[1], 1, 512, 512, 0);
    heavy.set_scale(src_cfg[0], 32768);
    light.set_scale(src_cfg[1], 32768);
    heavy.weight = 6;
    light.weight = 2;
    heavy.way_mask = 8'h0F;
    light.way_mask = 8'hF0;
    heavy.mshr_quota = 64;
    light.mshr_quota = 64;
    heavy.mshr_reserve = 16;
    light.mshr_reserve = 16;
    for (int k = 0; k < 2; k++) begin
      kv_stream_config cfg;
      cfg = (k == 0) ? heavy : light;
      cfg.eis_en = 0;
      cfg.rs_en = 0;
      cfg.ext_trigger = 1;
      cfg.trig_rows = 8191;
      cfg.lead = 0;
    end
    full_speed_memory();
    start_stream(0, heavy);
    start_stream(1, light);
    // One whole frame into each source, then the SOF of the next, after which both producers
    // stall. A frame is complete from the next SOF of its source, so the streams then always
    // take the first frame, and no buffer is overwritten.
    producer[0].start(2000);
    producer[1].start(2000);
    while (producer[0].frames.size() < 2 || producer[1].frames.size() < 2) @(posedge clk);
    producer[0].stall(1, 50_000_000);
    producer[1].stall(1, 50_000_000);
    triggers.start(0, 30000, 100);
    triggers.start(1, 30000, 100);
    while (sb.frames_begun[0] < 1 || sb.frames_begun[1] < 1) @(posedge clk);
    while (prod.written_rows[0] < 32 || prod.written_rows[1] < 32) @(posedge clk);
    cycle0 = longint'(cycle);
    bytes0[0] = mem.write_bytes[0];
    bytes0[1] = mem.write_bytes[1];
    while (prod.written_rows[0] < 480 && prod.written_rows[1] < 480) @(posedge clk);
    cycle1 = longint'(cycle);
    bytes1[0] = mem.write_bytes[0];
    bytes1[1] = mem.write_bytes[1];
    ratio = (bytes1[1] > bytes0[1]) ?
        real'(bytes1[0] - bytes0[0]) / real'(bytes1[1] - bytes0[1]) : 0.0;
    kv_report::note($sformatf("weights 6 and 2: from cycle %0d to %0d stream 0 wrote %0d bytes and stream 1 %0d bytes, ratio %.3f (expected 3)",
                              cycle0, cycle1, bytes1[0] - bytes0[0], bytes1[1] - bytes0[1], ratio));
    // A full block of P010 output is 128 x 16 x 3 bytes.
    kv_report::check(bytes1[1] - bytes0[1] >= 40 * 6144,
                     $sformatf("stream 1 wrote %0d blocks in the window", (bytes1[1] - bytes0[1]) / 6144));
    kv_report::check(ratio >= 2.7 && ratio <= 3.3, $sformatf("output ratio %.3f for weights 6 and 2", ratio));
    wait_frames(0, 1);
    wait_frames(1, 1);
    triggers.stop_all();
    while (sb.current[0] != null && !sb.current[0].checked ||
           sb.current[1] != null && !sb.current[1].checked)
      @(posedge clk);
    expect_status(0, 1, 0, 0);
    expect_status(1, 1, 0, 0);
  endtask

  // Largest sizes of the interface specification: a source 8192 pixels wide with an output 4096
  // wide (scale 2.0 across, 0.25 down), or a source and output 4096 rows tall. The frames are
  // built by the testbench, because the rendered recipes stop at 512x384.
  task automatic test_rel_limit(bit tall);
    kv_synth_frame_set set;
    kv_stream_config cfg;
    set = new("synthetic");
    if (!set.build(tall ? 512 : 8192, tall ? 4096 : 64, 1'b1, 1)) begin
      kv_report::error("synthetic frame set not built");
      return;
    end
    kv_report::note($sformatf("synthetic P010 source %0dx%0d, pitch %0d", set.width, set.height, set.pitch));
    src_line_time = tall ? 40 : 256;
    rel_bring_up(set, rel_default_imu());
    src_cfg[0].fx = 32'(4000 << 16);
    src_cfg[0].fy = 32'(4000 << 16);
    cfg = stream_for(0, src_cfg[0], 0, tall ? 256 : 4096, tall ? 4096 : 256, 0);
    cfg.crop_x = 0;
    cfg.crop_y = 0;
    cfg.scale_x = 131072;
    cfg.scale_y = tall ? 65536 : 16384;
    cfg.margin_x = 0;
    cfg.margin_y = 0;
    cfg.eis_en = 0;
    cfg.rs_en = 1;
    cfg.lead = 4 * src_cfg[0].line_time;
    cfg.place_output(src_cfg[0], OUT_BASE, 1);
    imu_gen.add_pan(0.0, 0.5, 0.05, 0.03, 0.08);
    // One frame only: the ring has one buffer, and the next SOF would overrun it.
    producer[0].vblank = 5_000_000;
    start_stream(0, cfg);
    producer[0].start(3000);
    wait_frames(0, 1);
    expect_status(0, 1, 0, 0);
  endtask

  // Smallest legal way mask at the largest scale. A P010 BULK stream at scale 2.0 across and
  // 1.5 down has F = 3 by the footprint rule of the cache specification, so four ways are
  // legal; it runs in ways 0xF0 next to a preview in 0x0F under hand shake, and no frame of
  // either stream may drop.
  task automatic test_rel_mask_max_scale();
    kv_stream_config preview, bulk;
    src_line_time = 128;
    rel_bring_up(load_frames("src_p010_testsrc2"), rel_default_imu());
    preview = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    preview.preview = 1;
    preview.way_mask = 8'h0F;
    preview.mshr_quota = 96;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = 300;
    bulk = stream_for(1, src_cfg[1], 1, 256, 256, 0);
    bulk.scale_x = 131072;
    bulk.scale_y = 98304;
    bulk.crop_x = 0;
    bulk.crop_y = 0;
    bulk.margin_x = 0;
    bulk.margin_y = 0;
    bulk.way_mask = 8'hF0;
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.lead = -2000;
    start_stream(0, preview);
    start_stream(1, bulk);
    producer[0].start_at(TIMEBASE_START + 6000);
    producer[1].start_at(TIMEBASE_START + 6000);
    wait_frames(0, 4);
    wait_frames(1, 3);
    expect_status(0, 4, 0, 0);
    expect_status(1, 3, 0, 0);
  endtask

  // The viewfinder case of the first review row: a PREVIEW stream on the external trigger at
  // twice the source rate and a backlogged BULK stream on the SOF of the same source, with the
  // trigger at a given phase. Preview frames must be exact with no drop and every trigger
  // accounted for; the bulk stream may only skip events or drop with ERR_OVERRUN.
  task automatic test_rel_trigger_backlog(int phase);
    kv_stream_config preview, bulk;
    int state, error, done, drops, skipped, clamped;
    src_line_time = 128;
    rel_bring_up(load_frames("src_p010_testsrc2"), rel_default_imu());
    preview = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    preview.preview = 1;
    preview.ext_trigger = 1;
    preview.trig_rows = 200;
    preview.way_mask = 8'h0F;
    preview.mshr_quota = 96;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = 300;
    bulk = stream_for(1, src_cfg[0], 0, 448, 320, 10);
    bulk.way_mask = 8'hF0;
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.lead = -2000;
    start_stream(0, preview);
    start_stream(1, bulk);
    producer[0].start(2000);
    triggers.start(0, (src_cfg[0].height * src_cfg[0].line_time + producer[0].vblank) / 2, 2000 + phase);
    wait_frames(0, 5);
    regs.status(0, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("preview: %0d triggers, %0d frames done, %0d skipped, %0d dropped",
                              triggers.pulses[0].size(), done, skipped, drops));
    kv_report::check(drops == 0 && done + skipped + 1 >= triggers.pulses[0].size() - 1,
                     $sformatf("preview: triggers %0d, done %0d, skipped %0d, dropped %0d",
                               triggers.pulses[0].size(), done, skipped, drops));
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("bulk: %0d done, %0d dropped (last error %0d), %0d skipped", done, drops,
                              error, skipped));
    kv_report::check(done > 0 && skipped > 0,
                     $sformatf("bulk done %0d, skipped %0d", done, skipped));
    kv_report::check(drops == 0 || error == int'(ERR_OVERRUN), $sformatf("bulk last error %0d", error));
  endtask

  // Every rule of the configuration check in turn. A BULK stream on source 1 is committed with
  // a bank that breaks one rule (the rules of kv_rand_pkg::break_rule); at its next start of
  // frame it must drop with ERR_CONFIG and begin no frame. A preview on source 0 runs
  // throughout and must not drop. A legal bank committed at the end must run.
  task automatic test_rel_config_rules();
    kv_stream_config preview, legal;
    int begun;
    src_line_time = 128;
    rel_bring_up(load_frames("src_p010_testsrc2"), rel_default_imu());
    src_cfg[1].line_time = 32;
    producer[1].line_time = 32;
    preview = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    preview.preview = 1;
    preview.way_mask = 8'h3F;
    preview.mshr_quota = 96;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = 300;
    start_stream(0, preview);
    // Scale 1.0 in P010 has F = 1, so two ways are the smallest legal mask.
    legal = stream_for(1, src_cfg[1], 1, 256, 256, 0);
    legal.set_scale(src_cfg[1], 65536);
    legal.way_mask = 8'hC0;
    legal.mshr_quota = 64;
    legal.mshr_reserve = 16;
    legal.lead = -2000;
    kv_report::check(kv_rand_pkg::config_error(legal, src_cfg[1]) == "",
                     {"legal bank breaks ", kv_rand_pkg::config_error(legal, src_cfg[1])});
    stream_cfg[1] = legal;
    regs.program_source(1, src_cfg[1]);
    producer[0].start(2000);
    producer[1].start(2000);
    begun = sb.frames_begun[1];
    for (int kind = 0; kind <= 18; kind++) begin
      kv_stream_config bad;
      string rule;
      int drops;
      longint waited;
      bad = stream_for(1, src_cfg[1], 1, 256, 256, 0);
      bad.set_scale(src_cfg[1], 65536);
      bad.way_mask = legal.way_mask;
      bad.mshr_quota = legal.mshr_quota;
      bad.mshr_reserve = legal.mshr_reserve;
      bad.lead = legal.lead;
      rule = kv_rand_pkg::break_rule(bad, src_cfg[1], kind);
      kv_report::check(rule != "", $sformatf("rule %0d left the bank legal", kind));
      drops = int'(sb.dropped_count[1]);
      regs.program_stream(1, bad);
      regs.commit(4'b0010);
      waited = 0;
      while (int'(sb.dropped_count[1]) == drops && waited < 60000) begin
        @(posedge clk);
        waited++;
      end
      kv_report::note($sformatf("rule %0d (%s): dropped after %0d cycles, code %0d", kind, rule, waited,
                                sb.last_error[1]));
      kv_report::check(int'(sb.dropped_count[1]) == drops + 1 && sb.last_error[1] == int'(ERR_CONFIG),
                       $sformatf("rule %0d (%s): drops %0d to %0d, last error %0d", kind, rule, drops,
                                 sb.dropped_count[1], sb.last_error[1]));
      kv_report::check(sb.frames_begun[1] == begun,
                       $sformatf("rule %0d (%s): %0d frames begun with an illegal bank", kind, rule,
                                 sb.frames_begun[1] - begun));
    end
    // The stream ignores events until the legal commit is pending, so its first frame must take
    // an SOF that comes after the commit.
    sb.pending_cfg[1] = legal;
    regs.program_stream(1, legal);
    begin
      longint committed;
      regs.commit(4'b0010);
      committed = longint'(cycle);
      while (sb.frames_begun[1] == begun) @(posedge clk);
      kv_report::note($sformatf("legal bank committed in cycle %0d; frame began in cycle %0d on the SOF of cycle %0d (buffer %0d)",
                                committed, sb.current[1].start_cycle,
                                producer[1].frames[$].sof_cycle, sb.current[1].record.src_buf));
      kv_report::check(producer[1].frames[$].sof_cycle > committed,
                       $sformatf("first frame after the legal commit of cycle %0d began in cycle %0d with no SOF since the commit",
                                 committed, sb.current[1].start_cycle));
      while (!sb.current[1].checked && !sb.current[1].dropped) @(posedge clk);
      kv_report::note($sformatf("first legal frame %s in cycle %0d", sb.current[1].checked ? "written" : "dropped",
                                cycle));
    end
    wait_frames(1, 1);
    expect_status(0, 2, 0, 0);
    expect_status(1, 1, 19, int'(ERR_CONFIG));
  endtask

  // ABORT AT THE EDGES OF A FRAME BEGIN
  // The access phase of an ABORT write lands in a given cycle; the register block pulses the
  // abort in the cycle after it.
  task automatic rel_abort_at(bit [3:0] streams, longint at);
    bit [31:0] unused;
    bit err;
    @(negedge clk);
    kv_report::check(longint'(cycle) <= at - 3,
                     $sformatf("abort planned for cycle %0d, too late at cycle %0d", at, cycle));
    while (longint'(cycle) < at - 3) @(negedge clk);
    @(posedge clk);
    regs.apb.access(1'b1, REG_ABORT, {28'h0, streams}, 4'hF, unused, err, 1'b1);
    kv_report::check(err == 1'b0, "abort answered PSLVERR");
  endtask

  // A stream idle at each SOF gets two aborts placed by the frame control specification's
  // table of requests that meet. The scheduler sees an SOF two cycles after the port, so an
  // abort written with its access phase in the cycle after the SOF meets the event: no frame
  // may begin and nothing is dropped. An abort whose pulse lands in the cycle of
  // o_frame_start drops that frame with ERR_ABORT. The stream runs again after each.
  task automatic test_rel_abort_phases();
    kv_stream_config cfg;
    longint delay, sof;
    int begun, drops;
    src_line_time = 64;
    rel_bring_up(load_frames("src_p010_testsrc2"), rel_default_imu());
    producer[0].vblank = 20000;
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    start_stream(0, cfg);
    producer[0].start(3000);
    iso_wait_checked(0, 1, 70000, "first frame");
    iso_calibrate_activation(0, delay);

    // Abort and event in one cycle at the scheduler.
    while (producer[0].writing) @(posedge clk);
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 14);
    regs.program_stream(0, cfg);
    sb.pending_cfg[0] = cfg;
    regs.commit(4'b0001);
    sof = producer[0].next_event + 1;
    begun = sb.frames_begun[0];
    drops = int'(sb.dropped_count[0]);
    rel_abort_at(4'b0001, sof + 1);
    while (longint'(cycle) < sof + delay + 40000) @(posedge clk);
    kv_report::note($sformatf("abort with the event: SOF in cycle %0d, abort access phase in cycle %0d, frames begun %0d, drops %0d",
                              sof, sof + 1, sb.frames_begun[0] - begun, int'(sb.dropped_count[0]) - drops));
    kv_report::check(sb.frames_begun[0] == begun,
                     $sformatf("%0d frames began after an abort that met the event", sb.frames_begun[0] - begun));
    kv_report::check(int'(sb.dropped_count[0]) == drops,
                     $sformatf("%0d frames dropped after an abort that met the event",
                               int'(sb.dropped_count[0]) - drops));

    // Enabled again, and a frame must run.
    while (producer[0].writing) @(posedge clk);
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 12);
    regs.program_stream(0, cfg);
    sb.pending_cfg[0] = cfg;
    regs.commit(4'b0001);
    iso_wait_checked(0, sb.frames_checked[0] + 1, 70000, "frame after the first abort");

    // Abort pulse in the cycle of o_frame_start.
    while (producer[0].writing) @(posedge clk);
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 13);
    regs.program_stream(0, cfg);
    sb.pending_cfg[0] = cfg;
    regs.commit(4'b0001);
    sof = producer[0].next_event + 1;
    begun = sb.frames_begun[0];
    drops = int'(sb.dropped_count[0]);
    rel_abort_at(4'b0001, sof + delay - 1);
    while (int'(sb.dropped_count[0]) == drops && longint'(cycle) < sof + delay + 40000) @(posedge clk);
    kv_report::note($sformatf("abort at the frame start: SOF in cycle %0d, frame start expected in cycle %0d, frames begun %0d, drops %0d, last error %0d",
                              sof, sof + delay, sb.frames_begun[0] - begun,
                              int'(sb.dropped_count[0]) - drops, sb.last_error[0]));
    kv_report::check(sb.frames_begun[0] == begun + 1 && int'(sb.dropped_count[0]) == drops + 1 &&
                     sb.last_error[0] == int'(ERR_ABORT),
                     $sformatf("abort in the frame start cycle: %0d begun, %0d dropped, last error %0d",
                               sb.frames_begun[0] - begun, int'(sb.dropped_count[0]) - drops,
                               sb.last_error[0]));

    while (producer[0].writing || sb.current[0] != null && !sb.current[0].checked && !sb.current[0].dropped)
      @(posedge clk);
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    regs.program_stream(0, cfg);
    sb.pending_cfg[0] = cfg;
    regs.commit(4'b0001);
    iso_wait_checked(0, sb.frames_checked[0] + 1, 70000, "frame after the second abort");
  endtask

  // A backlogged PREVIEW stream with a token bucket of depth 1 and a period of 1,024 cycles next
  // to a backlogged BULK stream, both with weight 4 and blocks of the same size. Execute takes
  // a block about every 512 cycles, so about every other block is a token grant to the preview
  // and the rest go by the round robin in equal shares: the preview should write three times
  // the bulk stream's output. The service bound of the frame control specification must also
  // hold: the bulk stream waits at most for weight 4 plus the depth and the tokens gained in the
  // wait, so at most 10 of every 11 blocks go to the preview.
  task automatic test_rel_bucket();
    kv_stream_config preview, bulk;
    longint bytes0[2], bytes1[2], cycle0, cycle1;
    real ratio;
    src_line_time = 16;
    rel_bring_up(load_frames("src_p010_testsrc2"), rel_default_imu());
    preview = stream_for(0, src_cfg[0], 0, 512, 512, 0);
    bulk = stream_for(1, src_cfg[1], 1, 512, 512, 0);
    preview.set_scale(src_cfg[0], 32768);
    bulk.set_scale(src_cfg[1], 32768);
    preview.preview = 1;
    preview.bucket_depth = 1;
    preview.bucket_period = 1024;
    preview.weight = 4;
    bulk.weight = 4;
    preview.way_mask = 8'h0F;
    bulk.way_mask = 8'hF0;
    preview.mshr_quota = 64;
    bulk.mshr_quota = 64;
    preview.mshr_reserve = 16;
    bulk.mshr_reserve = 16;
    for (int k = 0; k < 2; k++) begin
      kv_stream_config cfg;
      cfg = (k == 0) ? preview : bulk;
      cfg.eis_en = 0;
      cfg.rs_en = 0;
      cfg.ext_trigger = 1;
      cfg.trig_rows = 8191;
      cfg.lead = 0;
    end
    full_speed_memory();
    start_stream(0, preview);
    start_stream(1, bulk);
    producer[0].start(2000);
    producer[1].start(2000);
    while (producer[0].frames.size() < 2 || producer[1].frames.size() < 2) @(posedge clk);
    producer[0].stall(1, 50_000_000);
    producer[1].stall(1, 50_000_000);
    triggers.start(0, 30000, 100);
    triggers.start(1, 30000, 100);
    while (sb.frames_begun[0] < 1 || sb.frames_begun[1] < 1) @(posedge clk);
    while (prod.written_rows[0] < 32 || prod.written_rows[1] < 32) @(posedge clk);
    cycle0 = longint'(cycle);
    bytes0[0] = mem.write_bytes[0];
    bytes0[1] = mem.write_bytes[1];
    while (prod.written_rows[0] < 480 && prod.written_rows[1] < 480) @(posedge clk);
    cycle1 = longint'(cycle);
    bytes1[0] = mem.write_bytes[0];
    bytes1[1] = mem.write_bytes[1];
    ratio = (bytes1[1] > bytes0[1]) ?
        real'(bytes1[0] - bytes0[0]) / real'(bytes1[1] - bytes0[1]) : 0.0;
    kv_report::note($sformatf("bucket of depth 1 every 1024 cycles: from cycle %0d to %0d the preview wrote %0d bytes and the bulk stream %0d bytes, ratio %.3f (expected 3)",
                              cycle0, cycle1, bytes1[0] - bytes0[0], bytes1[1] - bytes0[1], ratio));
    kv_report::check(ratio <= 10.0 && bytes1[1] > bytes0[1],
                     $sformatf("preview to bulk output %.3f, above the service bound of 10", ratio));
    kv_report::check(ratio >= 2.4 && ratio <= 3.6,
                     $sformatf("preview to bulk output %.3f for a bucket of one block per 1024 cycles", ratio));
    wait_frames(0, 1);
    wait_frames(1, 1);
    triggers.stop_all();
    while (sb.current[0] != null && !sb.current[0].checked ||
           sb.current[1] != null && !sb.current[1].checked)
      @(posedge clk);
    expect_status(0, 1, 0, 0);
    expect_status(1, 1, 0, 0);
  endtask

  // PREVIEW LATENCY AS SPECIFIED
  // The sources and streams of preview_latency (tall clear) and preview_latency_tall, with the
  // preview programmed by the viewfinder rules and its bands timed as the interface
  // specification defines the latency.
  localparam int SPEC_BOUND = 11000;
  localparam longint SPEC_FIRST_SOF = 30000;  // timebase ticks after TIMEBASE_START

  // Every vertex row stored, with its horizon, for the notes of a late band.
  typedef struct {
    longint cycle;
    int     stream;
    int     frame_id;
    int     vrow;
    longint horizon;
  } spec_row_t;

  spec_row_t spec_rows[$];
  longint    spec_timebase_offset;  // timebase minus cycle after the restart

  // Forked by the test rather than an always block, so the other tests keep their random
  // sequences.
  task automatic spec_row_monitor();
    forever begin
      @(posedge clk);
      if (rst_n && u_eis.mesh_wr_valid === 1'b1 && u_eis.mesh_wr.vcol == 32)
        spec_rows.push_back('{cycle: longint'(cycle) + 1, stream: int'(u_eis.mesh_wr.stream),
                              frame_id: int'(u_eis.mesh_wr.frame_id),
                              vrow: int'(u_eis.mesh_wr.vrow),
                              horizon: longint'(u_eis.mesh_wr.horizon)});
    end
  endtask

  // The vertex rows a late band needs, and the rows of other streams stored from its frame
  // start until its last vertex row, against the timebase of the release.
  function automatic void spec_note_late_band(band_time_t entry, int cell_rows);
    longint began, last_stored;
    int j_first, j_last, others;
    string rows;
    began = -1;
    foreach (sb.finished[0][k])
      if (int'(sb.finished[0][k].record.frame_id) == entry.frame_id) began = sb.finished[0][k].start_cycle;
    j_first = entry.band * 16 / cell_rows;
    j_last = (entry.band * 16 + 15) / cell_rows + 1;
    if (j_last > 16) j_last = 16;
    rows = "";
    last_stored = -1;
    foreach (spec_rows[k])
      if (spec_rows[k].stream == 0 && spec_rows[k].frame_id == entry.frame_id &&
          spec_rows[k].vrow >= j_first && spec_rows[k].vrow <= j_last && spec_rows[k].cycle >= began) begin
        rows = {rows, $sformatf(" row %0d in cycle %0d (horizon %0d);", spec_rows[k].vrow,
                                spec_rows[k].cycle, spec_rows[k].horizon)};
        last_stored = spec_rows[k].cycle;
      end
    kv_report::note($sformatf("late band: frame %0d began in cycle %0d, band %0d row released with timebase %0d, its vertex rows:%s",
                              entry.frame_id, began, entry.band,
                              entry.released - 1 + spec_timebase_offset, rows));
    others = 0;
    foreach (spec_rows[k])
      if (spec_rows[k].stream != 0 && spec_rows[k].cycle >= began && spec_rows[k].cycle <= last_stored) begin
        others++;
        kv_report::note($sformatf("late band: stream %0d frame %0d row %0d stored in cycle %0d, horizon %0d",
                                  spec_rows[k].stream, spec_rows[k].frame_id, spec_rows[k].vrow,
                                  spec_rows[k].cycle, spec_rows[k].horizon));
      end
    kv_report::note($sformatf("late band: %0d vertex rows of other streams stored meanwhile", others));
  endfunction

  // Least lead by Mesh (Viewfinder lead), rounded up to whole line times as the worked example
  // programs it. The timebase counts the clock, so A is 3,600 ticks, and the gyro's longest
  // interval is its period plus its jitter.
  function automatic int spec_viewfinder_lead(kv_stream_config cfg, kv_src_config src,
                                              output longint least);
    longint cell_rows, dv, rows;
    cell_rows = kv_pixel_model::cell_h(cfg.out_h);
    dv = (cell_rows % 16 == 0) ? cell_rows - 15 : cell_rows;
    rows = ((dv * cfg.scale_y + 65535) >>> 16) + 2 * longint'(cfg.margin_y) + 1;
    least = rows * src.line_time + longint'(imu_cfg.group_delay) + imu_gen.period +
        imu_gen.delay_max + 3600;
    kv_report::note($sformatf("viewfinder rule: cell_h %0d, dv %0d, D %0d rows, least lead %0d ticks",
                              cell_rows, dv, rows, least));
    return int'((least + src.line_time - 1) / src.line_time * src.line_time);
  endfunction

  // Token bucket rule of Frames (Issue arbitration): a whole band in the bucket, and the bucket
  // full again within the band interval 16 x scale_y x line_time.
  function automatic bit spec_bucket_ok(kv_stream_config cfg, kv_src_config src);
    longint blocks;
    blocks = (cfg.out_w + 127) / 128;
    return cfg.bucket_depth >= blocks && cfg.bucket_depth <= 16 && cfg.bucket_period >= 1 &&
        longint'(cfg.bucket_period) * cfg.bucket_depth * 65536 <
        16 * longint'(cfg.scale_y) * src.line_time;
  endfunction

  // Longest wait for a horizon of a stream by Mesh (Viewfinder lead), which the give-up limit
  // must exceed.
  function automatic longint spec_longest_wait(kv_stream_config cfg, kv_src_config src);
    longint w, yc, nominal, frame_query, row0, later;
    w = imu_gen.period + imu_gen.delay_max + 200;
    yc = longint'(cfg.crop_y) * 512 + longint'(cfg.scale_y) - 65536;
    nominal = (yc >>> 17) + cfg.margin_y;
    if (nominal < 0) nominal = 0;
    if (nominal > src.height - 1) nominal = src.height - 1;
    frame_query = src.exposure / 2 - cfg.lead + longint'(imu_cfg.group_delay) + w;
    row0 = nominal * src.line_time + w;
    later = ((longint'(cfg.scale_y) * kv_pixel_model::cell_h(cfg.out_h) + 65535) >>> 16) *
        src.line_time + w;
    if (row0 > frame_query) frame_query = row0;
    return (later > frame_query) ? later : frame_query;
  endfunction

  task automatic test_preview_latency_spec(bit tall);
    kv_stream_config preview, bulk;
    kv_frame_set set;
    longint least, worst, worst_start, worst_untimed;
    int frames, bands, timed, over, worst_band, worst_frame;
    int state, error, done, drops, skipped, clamped;
    frames = tall ? 3 : 4;
    spec_rows.delete();
    full_speed_memory();
    src_line_time = tall ? 192 : 128;
    restart();
    spec_timebase_offset = longint'(timebase) - longint'(cycle);
    bring_up("src_p010_testsrc2");
    sb.band_checks = 1;
    sb.verbose_latency = 1;
    set = sb.frames[0];

    // bulk source with faster rows, so a newer bulk frame is always waiting
    src_cfg[1].line_time = 40;
    preload(set, src_cfg[1]);
    producer[1].line_time = src_cfg[1].line_time;
    producer[1].height = src_cfg[1].height;
    producer[1].ring_count = src_cfg[1].ring_count;
    producer[1].exposure = src_cfg[1].exposure;

    // viewfinder
    preview = stream_for(0, src_cfg[0], 0, 256, tall ? 512 : 256, 10);
    preview.preview = 1;
    preview.way_mask = 8'h0F;
    preview.mshr_quota = 112;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = tall ? 250 : 300;
    preview.lead = spec_viewfinder_lead(preview, src_cfg[0], least);

    // bulk
    bulk = stream_for(1, src_cfg[1], 1, 320, 256, 10);
    bulk.way_mask = 8'hF0;
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.lead = -2000;

    // The programming must meet the rules before any figure counts.
    if (!spec_bucket_ok(preview, src_cfg[0]))
      kv_report::error($sformatf("bucket of depth %0d every %0d cycles breaks the viewfinder rule",
                                 preview.bucket_depth, preview.bucket_period));
    if (spec_longest_wait(preview, src_cfg[0]) >= imu_cfg.giveup_limit ||
        spec_longest_wait(bulk, src_cfg[1]) >= imu_cfg.giveup_limit)
      kv_report::error($sformatf("give-up limit %0d not above the longest waits %0d and %0d",
                                 imu_cfg.giveup_limit, spec_longest_wait(preview, src_cfg[0]),
                                 spec_longest_wait(bulk, src_cfg[1])));
    kv_report::note($sformatf("preview lead %0d ticks (%0d line times, least %0d), bucket %0d every %0d cycles against a band interval of %.1f cycles, MSHR quota %0d",
                              preview.lead, preview.lead / src_cfg[0].line_time, least,
                              preview.bucket_depth, preview.bucket_period,
                              16.0 * real'(preview.scale_y) / 65536.0 * src_cfg[0].line_time,
                              preview.mshr_quota));

    start_stream(0, preview);
    start_stream(1, bulk);
    producer[0].start_at(TIMEBASE_START + SPEC_FIRST_SOF);
    producer[1].start_at(TIMEBASE_START + SPEC_FIRST_SOF);
    fork
      spec_row_monitor();
    join_none
    wait_frames(0, frames);
    wait_frames(1, 1);

    // bands of the preview frames
    bands = 0;
    timed = 0;
    over = 0;
    worst = 0;
    worst_start = 0;
    worst_untimed = 0;
    worst_band = -1;
    worst_frame = -1;
    foreach (sb.band_times[k]) begin
      band_time_t entry;
      entry = sb.band_times[k];
      if (entry.stream != 0) continue;
      bands++;
      if (!entry.from_release) begin
        if (entry.latency > worst_start) worst_start = entry.latency;
        if (entry.written - entry.released > worst_untimed) worst_untimed = entry.written - entry.released;
        // A diagnostic run notes the vertex rows of untimed bands too.
        if (entry.written - entry.released > SPEC_BOUND && $test$plusargs("late_rows"))
          spec_note_late_band(entry, kv_pixel_model::cell_h(preview.out_h));
        continue;
      end
      timed++;
      if (entry.latency > SPEC_BOUND) begin
        over++;
        spec_note_late_band(entry, kv_pixel_model::cell_h(preview.out_h));
      end
      if (entry.latency > worst) begin
        worst = entry.latency;
        worst_band = entry.band;
        worst_frame = entry.frame_id;
      end
      kv_report::check(entry.latency <= SPEC_BOUND,
                       $sformatf("preview frame %0d band %0d: row %0d released in cycle %0d, written in cycle %0d, %0d cycles",
                                 entry.frame_id, entry.band, entry.row, entry.released,
                                 entry.written, entry.latency));
    end
    kv_report::note($sformatf("preview band latency worst %0d cycles (frame %0d band %0d), %0d of %0d timed bands above %0d; %0d bands in all",
                              worst, worst_frame, worst_band, over, timed, SPEC_BOUND, bands));
    // Bands outside the definition have no bound; these figures are printed only.
    kv_report::note($sformatf("untimed bands %0d: worst %0d cycles from frame start, worst %0d cycles from the release of their last row",
                              bands - timed, worst_start, worst_untimed));
    kv_report::check(bands >= frames * ((preview.out_h + 15) / 16),
                     $sformatf("%0d preview bands checked and timed over %0d frames", bands, frames));
    kv_report::check(timed > 0, "preview bands timed from a row release");

    // The requirement holds the bulk stream backlogged, which replaced events show.
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("bulk: %0d done, %0d dropped (last error %0d), %0d skipped", done, drops,
                              error, skipped));
    kv_report::check(skipped > 0, $sformatf("bulk stream backlogged, %0d events skipped", skipped));
    kv_report::check(drops == 0 || error == int'(ERR_OVERRUN),
                     $sformatf("bulk last error %0d", error));
    expect_status(0, frames, 0, 0);
  endtask

  task automatic release_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "rel_mount_qos": test_rel_mount_qos();
      "rel_orient_64k": test_rel_orient_64k();
      "rel_weights": test_rel_weights();
      "rel_bucket": test_rel_bucket();
      "rel_limit_wide": test_rel_limit(1'b0);
      "rel_limit_tall": test_rel_limit(1'b1);
      "rel_mask_max_scale": test_rel_mask_max_scale();
      "rel_trigger_backlog_a": test_rel_trigger_backlog(0);
      "rel_config_rules": test_rel_config_rules();
      "rel_abort_phases": test_rel_abort_phases();
      "rel_trigger_backlog_b": test_rel_trigger_backlog(9001);
      "rel_trigger_backlog_c": test_rel_trigger_backlog(21017);
      "preview_latency_spec": test_preview_latency_spec(1'b0);
      "preview_latency_tall_spec": test_preview_latency_spec(1'b1);
      default: found = 1'b0;
    endcase
  endtask
