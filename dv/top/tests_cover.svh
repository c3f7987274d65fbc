  // COVER TESTS
  // Each test reaches one or more bins of the random regression's cover groups on purpose,
  // on the random set-up and with the random regression's checks.

  // Scale ranges of the four streams, Q2.16.
  function automatic void cover_scale_ranges(int ranges[4][4]);
    for (int n = 0; n < 4; n++) begin
      rand_scale_x_min[n] = ranges[n][0];
      rand_scale_x_max[n] = ranges[n][1];
      rand_scale_y_min[n] = ranges[n][2];
      rand_scale_y_max[n] = ranges[n][3];
    end
  endfunction

  // Every scale bin of the random regression, each by one stream's range, in two sets of
  // banks on NV12 sources. Scales of 2.0 across and 1.5 down fill the source, so those banks
  // have a zero margin on that axis. A vertical scale just above 1.0 stays at or below 1.125,
  // which fits 256 rows with the largest vertical margin.
  task automatic cover_scales();
    int formats[2];
    int first[4][4];
    int second[4][4];
    longint commit_cycle;
    formats[0] = 0;
    formats[1] = 0;
    first = '{'{131072, 131072, 16384, 131072},
              '{16384, 131072, 98304, 98304},
              '{65536, 65536, 16384, 32767},
              '{16384, 131072, 65536, 65536}};
    second = '{'{98304, 131071, 16384, 131072},
               '{65537, 98303, 16384, 131072},
               '{16384, 131072, 65537, 73728},
               '{32768, 65535, 32768, 65535}};
    cover_scale_ranges(first);
    rand_zero_margin[0] = 0;
    rand_zero_margin[1] = 1;
    rand_bring_up(formats, 1);
    for (int n = 0; n < 4; n++) while (sb.frames_checked[n] < 2) @(posedge clk);

    // Second set of banks on all four streams.
    cover_scale_ranges(second);
    rand_zero_margin[0] = -1;
    rand_zero_margin[1] = -1;
    for (int n = 0; n < 4; n++)
      rand_cfg[n] = rand_bank(n, src_cfg[rand_source_of[n]], -1, int'(rand_cfg[n].ext_trigger),
                              rand_cfg[n].trig_rows);
    commit_cycle = longint'(cycle);
    rand_program(4'hF);
    for (int n = 0; n < 4; n++) while (rand_done_since(n, commit_cycle) < 2) @(posedge clk);
    for (int n = 0; n < 4; n++)
      kv_report::check(rand_banks.active[n] == rand_cfg[n],
                       $sformatf("stream %0d ran its second bank", n));
    rand_wind_down();
    rand_check_status(4);
  endtask

  // A source 0 stream has its read data held from the start of a frame, and the producer
  // sends its next frame into the buffer that frame reads, so the frame must drop with
  // ERR_OVERRUN. Read timeouts are off on every stream because the hold lasts a source frame.
  task automatic cover_overrun();
    int formats[2];
    int victim, held_buffer, begun, sof_count;
    longint drop_cycle;
    int after[4];
    formats[0] = $urandom_range(0, 1);
    formats[1] = $urandom_range(0, 1);
    rand_source0_sof = 1;
    foreach (rand_rd_timeout[n]) begin
      rand_rd_timeout[n] = 0;
      rand_quota_max[n] = 48;
    end
    rand_hold_ids = 4'h0;
    fork
      rand_hold_reads();
    join_none
    rand_bring_up(formats, 1);
    victim = -1;
    for (int n = 0; n < 4; n++)
      if (rand_source_of[n] == 0 && (victim < 0 || $urandom_range(0, 1) == 1)) victim = n;

    // Hold the next frame of the victim.
    while (sb.frames_checked[victim] < 1) @(posedge clk);
    begun = sb.frames_begun[victim];
    while (sb.frames_begun[victim] == begun) @(posedge clk);
    rand_hold_ids = 4'(1 << victim);
    held_buffer = int'(sb.current[victim].record.src_buf);
    kv_report::note($sformatf("cycle %0d: stream %0d read data held in its frame on buffer %0d",
                              cycle, victim, held_buffer));

    // Point the producer at that buffer during the blank.
    @(negedge clk);
    while (producer[0].writing) @(negedge clk);
    producer[0].buffer = (held_buffer + producer[0].ring_count - 1) % producer[0].ring_count;
    sof_count = producer[0].frames.size();
    while (producer[0].frames.size() == sof_count) @(posedge clk);
    kv_report::check(producer[0].frames[sof_count].buffer == held_buffer,
                     $sformatf("source 0 SOF into buffer %0d, expected %0d",
                               producer[0].frames[sof_count].buffer, held_buffer));
    kv_report::check(sb.frames_begun[victim] == begun + 1 && !sb.current[victim].checked &&
                     !sb.current[victim].dropped,
                     $sformatf("stream %0d frame still open at the SOF into its buffer", victim));
    repeat (16) @(posedge clk);
    rand_hold_ids = 4'h0;

    // The drop, then one more frame on every stream.
    while (rand_overrun_drops[victim] == 0) @(posedge clk);
    drop_cycle = longint'(cycle);
    kv_report::note($sformatf("cycle %0d: stream %0d dropped its held frame", cycle, victim));
    foreach (after[n]) after[n] = sb.frames_checked[n];
    for (int n = 0; n < 4; n++) while (sb.frames_checked[n] < after[n] + 1) @(posedge clk);
    kv_report::check(rand_done_since(victim, drop_cycle) >= 1,
                     $sformatf("stream %0d wrote no frame after its drop", victim));
    rand_wind_down();
    rand_check_status(2);
  endtask

  // The source switch of rand_switch with the first commit at the vertical blank, while both
  // source 0 streams have their read data held from the SOF before it.
  task automatic cover_switch_vblank();
    foreach (rand_rd_timeout[n]) begin
      rand_rd_timeout[n] = 0;
      rand_quota_max[n] = 48;
    end
    rand_hold_ids = 4'h0;
    rand_hold_to_vblank = 1;
    fork
      rand_hold_reads();
    join_none
    rand_switch("vblank", "late");
  endtask

  task automatic cover_tests(string name, output bit found);
    found = 1'b1;
    if (name.substr(0, 5) == "cover_") rand_attach();
    case (name)
      "cover_scales": cover_scales();
      "cover_overrun": cover_overrun();
      "cover_switch_vblank": cover_switch_vblank();
      default: found = 1'b0;
    endcase
  endtask
