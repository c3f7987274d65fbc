  // COVER TESTS
  // Each test reaches one or more bins of the random regression's cover groups on purpose,
  // on the random set-up and with the random regression's checks.

  // Four streams on NV12 sources with the scales that a uniform draw almost never gives:
  // 2.0 across, 1.5 down, and 1.0 on each axis.
  task automatic cover_scales();
    int formats[2];
    formats[0] = 0;
    formats[1] = 0;
    rand_scale_x[0] = 131072;
    rand_zero_margin[0] = 0;
    rand_scale_y[1] = 98304;
    rand_zero_margin[1] = 1;
    rand_scale_x[2] = 65536;
    rand_scale_y[3] = 65536;
    rand_bring_up(formats, 1);
    for (int n = 0; n < 4; n++) while (sb.frames_checked[n] < 2) @(posedge clk);
    rand_wind_down();
    rand_check_status(2);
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
