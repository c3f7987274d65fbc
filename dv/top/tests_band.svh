  // BAND ORDER, WAY SWAPS AND VIEWFINDER ROW ORDER
  // The tests of this group fork band_write_monitor, which records the block columns of every
  // band in the order of their first luma burst on AW. The scoreboard checks each band's
  // samples and its written and acknowledged bytes when o_written_rows covers it.

  localparam int BAND_LEVEL = 512;  // two source rows, in the vertices' 1/256 pixel
  localparam real BAND_ROLL_RATE = 3.0;  // rad/s about the optical axis, about 3 degrees in all
  // A positive roll rate puts the right end of every band's bottom edge higher in the source,
  // as the model's vertices show, so its bands are taken right to left.
  localparam int BAND_RTL_SIGN = 1;

  int     band_blocks[string][$];
  longint band_first_aw[string];
  longint band_aw_last[4] = '{-1, -1, -1, -1};

  function automatic string band_key(int n, int frame_id, int band);
    return $sformatf("%0d:%0d:%0d", n, frame_id, band);
  endfunction

  function automatic void band_clear();
    band_blocks.delete();
    band_first_aw.delete();
    foreach (band_aw_last[n]) band_aw_last[n] = -1;
  endfunction

  function automatic void band_note_burst(int n, bit [39:0] addr);
    kv_frame_state frame;
    bit [39:0] base;
    longint offset;
    int bps, row, block;
    string key;
    band_aw_last[n] = longint'(cycle) + 1;
    frame = sb.current[n];
    if (frame == null || frame.cfg == null) return;
    base = sb.out_base(frame);
    if (addr < base) return;
    offset = addr - base;
    if (offset >= frame.cfg.dst_chroma_offset) return;
    bps = frame.src.p010 ? 2 : 1;
    row = int'(offset / frame.cfg.dst_pitch);
    block = int'((offset % frame.cfg.dst_pitch) / (128 * bps));
    key = band_key(n, frame.record.frame_id, row / 16);
    if (!band_first_aw.exists(key)) begin
      band_first_aw[key] = longint'(cycle) + 1;
      band_blocks[key] = {};
    end
    foreach (band_blocks[key][k]) if (band_blocks[key][k] == block) return;
    band_blocks[key].push_back(block);
  endfunction

  task automatic band_write_monitor();
    forever begin
      @(posedge clk);
      if (rst_n && axi.awvalid === 1'b1 && axi.awready === 1'b1)
        band_note_burst(int'(axi.awid), axi.awaddr);
    end
  endtask

  // Vertex row of the band's bottom edge, the lower row of the cell that holds its last row.
  function automatic int band_edge_row(kv_frame_state frame, int band);
    int cell_rows, j;
    cell_rows = kv_pixel_model::cell_h(frame.cfg.out_h);
    j = (band * 16 + 15) / cell_rows + 1;
    return (j > 16) ? 16 : j;
  endfunction

  // Order in which the scheduler takes a band: 1 right to left, -1 left to right, 0 when the
  // two ends of the band's bottom edge lie within BAND_LEVEL of each other in the source.
  function automatic int band_expected_order(kv_frame_state frame, int band);
    int j;
    longint left, right;
    j = band_edge_row(frame, band);
    left = frame.grid.vy[j][0];
    right = frame.grid.vy[j][32];
    if (right < left - BAND_LEVEL) return 1;
    if (right > left + BAND_LEVEL) return -1;
    return 0;
  endfunction

  // Order of the band's bursts: 1 right to left, -1 left to right, 2 with a block missing,
  // 3 in any other order.
  function automatic int band_seen_order(int n, kv_frame_state frame, int band, output string seen);
    string key;
    int blocks;
    bit down, up;
    key = band_key(n, frame.record.frame_id, band);
    blocks = (frame.cfg.out_w + 127) / 128;
    seen = "";
    if (!band_blocks.exists(key)) return 2;
    foreach (band_blocks[key][k]) seen = {seen, $sformatf(" %0d", band_blocks[key][k])};
    if (band_blocks[key].size() != blocks) return 2;
    down = 1;
    up = 1;
    foreach (band_blocks[key][k]) begin
      if (band_blocks[key][k] != blocks - 1 - k) down = 0;
      if (band_blocks[key][k] != k) up = 0;
    end
    if (down && !up) return 1;
    if (up) return -1;
    return 3;
  endfunction

  // Every band of the checked frames of a stream from frame_id first to last against the order
  // its vertices call for. Counts the bands taken each way.
  function automatic void band_check_orders(int n, int first, int last, output int rtl,
                                            output int ltr, output int level);
    rtl = 0;
    ltr = 0;
    level = 0;
    foreach (sb.finished[n][k]) begin
      kv_frame_state frame;
      frame = sb.finished[n][k];
      if (!frame.checked || frame.dropped) continue;
      if (int'(frame.record.frame_id) < first || int'(frame.record.frame_id) > last) continue;
      kv_report::check(frame.band_cycle.size() == (frame.cfg.out_h + 15) / 16,
                       $sformatf("stream %0d frame %0d: written rows covered %0d bands of %0d",
                                 n, frame.record.frame_id, frame.band_cycle.size(),
                                 (frame.cfg.out_h + 15) / 16));
      for (int band = 0; band < (frame.cfg.out_h + 15) / 16; band++) begin
        int expected, seen;
        string order;
        expected = band_expected_order(frame, band);
        seen = band_seen_order(n, frame, band, order);
        if (expected == 1) rtl++;
        else if (expected == -1) ltr++;
        else level++;
        if (expected == 0) kv_report::check(seen == 1 || seen == -1,
                                            $sformatf("stream %0d frame %0d band %0d blocks written in order%s",
                                                      n, frame.record.frame_id, band, order));
        else kv_report::check(seen == expected,
                              $sformatf("stream %0d frame %0d band %0d: bottom edge %0d/256 rows lower at the right end, blocks written in order%s",
                                        n, frame.record.frame_id, band,
                                        frame.grid.vy[band_edge_row(frame, band)][32] -
                                        frame.grid.vy[band_edge_row(frame, band)][0], order));
      end
    end
    kv_report::note($sformatf("stream %0d frames %0d to %0d: %0d bands right to left, %0d left to right, %0d level",
                              n, first, last, rtl, ltr, level));
  endfunction

  // One rolled stream on source 0, 320 wide so that a band has three blocks, locked to the
  // horizon while the camera rolls by about 3 degrees in the first frame. With with_bulk a BULK
  // stream reads source 1 on the other ways.
  task automatic band_start(int roll_sign, bit [7:0] rolled_ways, bit with_bulk,
                            output kv_stream_config rolled);
    kv_stream_config bulk;
    band_clear();
    lock_all = 1;
    imu_gen.add_pan(0.012, 0.0295, 0.0, 0.0, real'(roll_sign) * BAND_ROLL_RATE);
    iso_sources(128, 128, 3);
    sb.band_checks = 1;
    sb.ack_checks = 1;
    rolled = stream_for(0, src_cfg[0], 0, 320, 256, 10);
    rolled.preview = 1;
    rolled.way_mask = rolled_ways;
    rolled.mshr_quota = 96;
    rolled.mshr_reserve = 32;
    rolled.bucket_depth = 8;
    rolled.bucket_period = 300;
    start_stream(0, rolled);
    if (with_bulk) begin
      bulk = iso_bulk(1, ~rolled_ways, 64, 16);
      start_stream(1, bulk);
    end
    fork
      band_write_monitor();
      iso_monitor();
    join_none
    producer[0].start(2000);
    if (with_bulk) producer[1].start(2000);
  endtask

  function automatic void band_note_acks();
    kv_report::note($sformatf("written-row advances checked against acknowledged bytes: %0d, faults %0d",
                              sb.ack_advances, sb.ack_faults));
    kv_report::check(sb.ack_advances > 0, "no written-row advance was checked");
  endfunction

  // ROLL OF BOTH SIGNS
  task automatic test_band_roll(int sign);
    kv_stream_config rolled;
    int rtl, ltr, level;
    band_start(sign, 8'hFF, 0, rolled);
    iso_wait_checked(0, 4, 400000, "rolled stream");
    // Frame 0 takes the lock reference before the roll, so the later frames are rolled.
    band_check_orders(0, 1, 3, rtl, ltr, level);
    if (sign == BAND_RTL_SIGN)
      kv_report::check(rtl >= 40 && ltr == 0,
                       $sformatf("roll of sign %0d: %0d bands right to left, %0d left to right of 48",
                                 sign, rtl, ltr));
    else
      kv_report::check(ltr >= 40 && rtl == 0,
                       $sformatf("roll of sign %0d: %0d bands left to right, %0d right to left of 48",
                                 sign, ltr, rtl));
    band_note_acks();
    expect_status(0, 4, 0, 0);
    iso_finish(4'b0001);
  endtask

  // FAULTS IN A RIGHT-TO-LEFT BAND
  // Waits until the rolled stream has written the rightmost block of a band at or below
  // min_band and begun its middle block, the band going right to left.
  task automatic band_wait_middle(int min_band, int limit, output string key, output bit found);
    longint deadline;
    deadline = longint'(cycle) + limit;
    found = 0;
    while (!found && longint'(cycle) < deadline) begin
      @(posedge clk);
      if (sb.current[0] == null || sb.current[0].dropped) continue;
      for (int band = min_band; band < 16 && !found; band++) begin
        key = band_key(0, sb.current[0].record.frame_id, band);
        if (band_blocks.exists(key) && band_blocks[key].size() == 2 && band_blocks[key][0] == 2 &&
            band_blocks[key][1] == 1)
          found = 1;
      end
    end
    kv_report::check(found, $sformatf("no right-to-left band in its middle block within %0d cycles", limit));
  endtask

  // Waits for the drop event of stream 0 that ends its drain and checks its code, that the band
  // in flight was never reported written and that no write of the stream followed the drain.
  task automatic band_expect_drop(string fault, string key, int code, int drops_before,
                                  output longint drop_cycle);
    longint deadline;
    int band;
    deadline = longint'(cycle) + 100000;
    while (iso_drop_codes[0].size() <= drops_before && longint'(cycle) < deadline) @(posedge clk);
    if (iso_drop_codes[0].size() <= drops_before) begin
      kv_report::error($sformatf("%s: stream 0 did not drop within 100,000 cycles", fault));
      iso_note_status(0, fault);
      drop_cycle = -1;
      return;
    end
    drop_cycle = iso_drop_cycles[0][drops_before];
    kv_report::check(iso_drop_codes[0][drops_before] == code,
                     $sformatf("%s: stream 0 dropped with code %0d, expected %0d", fault,
                               iso_drop_codes[0][drops_before], code));
    band = 0;
    begin
      int frame_id;
      void'($sscanf(key, "0:%d:%d", frame_id, band));
    end
    kv_report::note($sformatf("%s: band %0d blocks written before the drain ended in cycle %0d:%s", fault,
                              band, drop_cycle, band_order_text(key)));
    kv_report::check(sb.last_written_rows[0] <= band * 16,
                     $sformatf("%s: written rows %0d cover band %0d of the dropped frame", fault,
                               sb.last_written_rows[0], band));
    repeat (2000) @(posedge clk);
    kv_report::check(band_aw_last[0] <= drop_cycle,
                     $sformatf("%s: stream 0 wrote in cycle %0d after its drain ended in cycle %0d", fault,
                               band_aw_last[0], drop_cycle));
  endtask

  function automatic string band_order_text(string key);
    string text;
    text = "";
    if (band_blocks.exists(key))
      foreach (band_blocks[key][k]) text = {text, $sformatf(" %0d", band_blocks[key][k])};
    return text;
  endfunction

  // Abort, read error and write error, each in the middle of a right-to-left band of the rolled
  // stream, with a BULK stream on source 1 beside it. After each the stream's next frame must be
  // exact and the BULK stream must never drop.
  task automatic test_band_faults();
    kv_stream_config rolled;
    string key;
    bit found;
    longint drop_cycle;
    int checked, bulk_checked, band, frame_id;
    band_start(BAND_RTL_SIGN, 8'h0F, 1, rolled);
    iso_wait_checked(0, 1, 200000, "before the faults");
    iso_wait_checked(1, 1, 200000, "before the faults");
    bulk_checked = sb.frames_checked[1];

    // abort
    band_wait_middle(4, 200000, key, found);
    if (!found) return;
    regs.abort(4'b0001);
    band_expect_drop("abort", key, int'(ERR_ABORT), 0, drop_cycle);
    checked = sb.frames_checked[0];
    start_stream(0, rolled);
    iso_wait_checked(0, checked + 1, 200000, "after the abort");

    // read error on every line of the buffer being read, from the middle of the band on
    band_wait_middle(4, 200000, key, found);
    if (!found) return;
    mem.err_ranges.push_back('{lo: src_cfg[0].buffer_base(sb.current[0].record.src_buf),
                               hi: src_cfg[0].buffer_base(sb.current[0].record.src_buf) +
                                   40'(src_cfg[0].buf_stride),
                               resp: 2'b10, on_write: 1'b0});
    band_expect_drop("read error", key, int'(ERR_RD_RESP), 1, drop_cycle);
    mem.err_ranges.delete();
    checked = sb.frames_checked[0];
    iso_wait_checked(0, checked + 1, 200000, "after the read error");

    // write error on the left block of the band, whose other two blocks are written or in execute
    band_wait_middle(4, 200000, key, found);
    if (!found) return;
    void'($sscanf(key, "0:%d:%d", frame_id, band));
    for (int v = band * 16; v < band * 16 + 16; v++)
      mem.err_ranges.push_back('{lo: sb.out_base(sb.current[0]) + 40'(v * rolled.dst_pitch),
                                 hi: sb.out_base(sb.current[0]) + 40'(v * rolled.dst_pitch + 256),
                                 resp: 2'b10, on_write: 1'b1});
    band_expect_drop("write error", key, int'(ERR_WR_RESP), 2, drop_cycle);
    mem.err_ranges.delete();
    checked = sb.frames_checked[0];
    iso_wait_checked(0, checked + 2, 200000, "after the write error");

    // the BULK stream ran on throughout
    iso_wait_checked(1, bulk_checked + 3, 200000, "bulk beside the faults");
    kv_report::check(iso_drop_codes[1].size() == 0,
                     $sformatf("bulk stream dropped %0d frames", iso_drop_codes[1].size()));
    expect_status(0, 4, 3, int'(ERR_WR_RESP));
    expect_status(1, 4, 0, 0);
    band_note_acks();
    iso_finish(4'b0011);
  endtask

  // ROLL DIRECTION CHANGED BY A COMMIT
  // Source 1 holds the same frames as source 0 with a gyro mounted upside down (180 degrees
  // about x), so the same roll reads with the opposite sign there. A commit moves the locked
  // stream from source 0 to source 1, which flips the end of its bands that is released first
  // from the next SOF on.
  task automatic test_band_flip_commit();
    kv_imu_config imu;
    kv_stream_config on_source0, on_source1;
    int rtl, ltr, level, begun;
    band_clear();
    lock_all = 1;
    imu_gen.add_pan(0.012, 0.0295, 0.0, 0.0, real'(BAND_RTL_SIGN) * BAND_ROLL_RATE);
    imu = rel_default_imu();
    rel_mount_axis(imu, 1, 0, 180.0);
    src_line_time = 128;
    rel_bring_up(load_frames("src_p010_testsrc2"), imu);
    sb.band_checks = 1;
    sb.ack_checks = 1;
    on_source0 = stream_for(0, src_cfg[0], 0, 320, 256, 10);
    on_source0.preview = 1;
    on_source0.bucket_depth = 8;
    on_source0.bucket_period = 300;
    on_source1 = stream_for(0, src_cfg[1], 1, 320, 256, 10);
    on_source1.preview = 1;
    on_source1.bucket_depth = 8;
    on_source1.bucket_period = 300;
    on_source1.place_output(src_cfg[1], on_source0.dst_base, on_source0.dst_count);
    start_stream(0, on_source0);
    fork
      band_write_monitor();
    join_none
    producer[0].start(2000);
    producer[1].start(2000);

    // Commit while frame 2 runs, so frame 3 is the first on source 1.
    while (sb.frames_begun[0] < 3) @(posedge clk);
    repeat (3000) @(posedge clk);
    regs.program_source(1, src_cfg[1]);
    regs.program_stream(0, on_source1);
    stream_cfg[0] = on_source1;
    sb.pending_cfg[0] = on_source1;
    begun = sb.frames_begun[0];
    regs.commit(4'b0001);
    wait_frames(0, begun + 3);

    band_check_orders(0, 1, begun - 1, rtl, ltr, level);
    kv_report::check(rtl >= 2 * 14 && ltr == 0,
                     $sformatf("source 0 frames 1 to %0d: %0d bands right to left, %0d left to right",
                               begun - 1, rtl, ltr));
    band_check_orders(0, begun, begun + 2, rtl, ltr, level);
    kv_report::check(ltr >= 3 * 14 && rtl == 0,
                     $sformatf("source 1 frames %0d to %0d: %0d bands left to right, %0d right to left",
                               begun, begun + 2, ltr, rtl));
    foreach (sb.finished[0][k])
      if (sb.finished[0][k].checked && int'(sb.finished[0][k].record.frame_id) >= begun)
        kv_report::check(sb.finished[0][k].cfg.source == 1,
                         $sformatf("frame %0d after the commit ran on source %0d",
                                   sb.finished[0][k].record.frame_id, sb.finished[0][k].cfg.source));
    band_note_acks();
    expect_status(0, begun + 3, 0, 0);
  endtask

  // WAY-MASK SWAP (DR-18)
  // Stream 0 (PREVIEW, source 0, F = 3) holds 0x3F and stream 1 (BULK, source 1, at scale 1.08
  // so F = 1) 0xC0; one commit, made while both run a frame, gives stream 0 0xF8 and stream 1
  // 0x07. Every frame ends well before its source's next SOF, and source 1's SOF comes offset
  // cycles after source 0's (negative: before it). Between frames stream 0 keeps ways 3 to 5 and
  // stream 1 none, so neither new mask meets the claim of the other stream and each begins at its
  // own event. The way holds are modeled by the rules of Frames (Ways and MSHR reserves): a stream
  // holds the mask of the last bank it applied and cuts it to its pending mask between frames.
  localparam int SWAP_BEGIN_DELAY = 11;  // event at the port to o_frame_start of an idle stream

  bit [7:0] swap_held[2];
  bit [7:0] swap_pending[2];
  bit       swap_has_pending[2];
  longint   swap_start[2][$];
  int       swap_faults = 0;

  task automatic swap_monitor();
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      for (int n = 0; n < 2; n++)
        if (u_eis.frame_start[n] === 1'b1) begin
          bit [7:0] mask;
          mask = swap_has_pending[n] ? swap_pending[n] : swap_held[n];
          for (int m = 0; m < 2; m++) begin
            bit [7:0] other;
            if (m == n) continue;
            // A stream in a frame holds its whole mask; only one between frames has cut it.
            if (sb.current[m] != null && !sb.current[m].checked && !sb.current[m].dropped)
              other = swap_held[m];
            else other = swap_has_pending[m] ? (swap_held[m] & swap_pending[m]) : swap_held[m];
            if ((mask & other) != 0) begin
              swap_faults++;
              kv_report::error($sformatf("cycle %0d stream %0d began on ways 0x%02h while stream %0d held 0x%02h",
                                         cycle + 1, n, mask, m, other));
            end
          end
          swap_held[n] = mask;
          swap_has_pending[n] = 0;
          swap_start[n].push_back(longint'(cycle) + 1);
        end
    end
  endtask

  task automatic test_way_swap(int offset);
    kv_stream_config preview, bulk;
    kv_way_model plan;
    string verdict[2];
    int order[2];
    int begun[2];
    longint commit_cycle, event_cycle[2], expected[2];
    int first, leader;
    band_clear();
    iso_sources(96, 96, 3);
    sb.ack_checks = 1;
    sb.ways = new();
    // A BULK frame on two ways has taken up to 71,000 cycles here, so the vertical blank makes
    // the source period 81,864 cycles.
    producer[0].vblank = 45000;
    producer[1].vblank = 45000;
    preview = iso_preview(8'h3F, 96, 32);
    bulk = stream_for(1, src_cfg[1], 1, 256, 256, 28);
    bulk.way_mask = 8'hC0;
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.lead = -2000;
    swap_held = '{8'h3F, 8'hC0};
    swap_has_pending = '{0, 0};
    start_stream(0, preview);
    sb.ways.commit(0, preview, kv_rand_pkg::config_error(preview, src_cfg[0]) == "");
    start_stream(1, bulk);
    sb.ways.commit(1, bulk, kv_rand_pkg::config_error(bulk, src_cfg[1]) == "");
    fork
      iso_monitor();
      swap_monitor();
    join_none
    producer[0].start(offset < 0 ? 2000 - offset : 2000);
    producer[1].start(offset < 0 ? 2000 : 2000 + offset);
    iso_wait_checked(0, 1, 200000, "before the swap");
    iso_wait_checked(1, 1, 200000, "before the swap");

    // Commit once both streams run their next frames, so both banks apply at the following events.
    while (sb.frames_begun[0] < 2 || sb.frames_begun[1] < 2) @(posedge clk);
    repeat (1000) @(posedge clk);
    preview = new stream_cfg[0];
    bulk = new stream_cfg[1];
    preview.way_mask = 8'hF8;
    bulk.way_mask = 8'h07;
    regs.program_stream(0, preview);
    regs.program_stream(1, bulk);
    stream_cfg[0] = preview;
    stream_cfg[1] = bulk;
    sb.pending_cfg[0] = preview;
    sb.pending_cfg[1] = bulk;
    begun[0] = sb.frames_begun[0];
    begun[1] = sb.frames_begun[1];
    commit_cycle = longint'(cycle);
    regs.commit(4'b0011);
    sb.ways.commit(0, preview, kv_rand_pkg::config_error(preview, src_cfg[0]) == "");
    sb.ways.commit(1, bulk, kv_rand_pkg::config_error(bulk, src_cfg[1]) == "");
    swap_pending = '{8'hF8, 8'h07};
    swap_has_pending = '{1, 1};
    kv_report::check(!sb.current[0].checked && !sb.current[1].checked,
                     "both streams in a frame when the swap was committed");

    // Claims between frames, and the handovers in the order of the events.
    first = (offset > 0) ? 0 : (offset < 0) ? 1 : -1;
    leader = (first < 0) ? 0 : first;
    order = '{leader, 1 - leader};
    plan = sb.ways.copy();
    foreach (order[k]) begin
      verdict[order[k]] = plan.expect_handover(order[k]);
      if (verdict[order[k]] == "") plan.granted(order[k], plan.next_bank(order[k]));
      else plan.refused(order[k]);
    end
    kv_report::note($sformatf("model: way claims 0x%02h and 0x%02h, stream 0 '%s', stream 1 '%s'",
                              sb.ways.way_claim(0), sb.ways.way_claim(1), verdict[0], verdict[1]));
    kv_report::check(sb.ways.way_claim(0) == 8'h38 && sb.ways.way_claim(1) == 8'h00,
                     "way claims of the swap between frames");
    kv_report::check(verdict[0] == "" && verdict[1] == "", "model refuses neither bank of the swap");
    iso_wait_begun(0, begun[0] + 1, 150000, "swap");
    iso_wait_begun(1, begun[1] + 1, 150000, "swap");

    // Each stream was ready at its own SOF, having written its frame before it.
    for (int n = 0; n < 2; n++) begin
      event_cycle[n] = -1;
      foreach (producer[n].frames[k])
        if (producer[n].frames[k].sof_cycle > commit_cycle && event_cycle[n] < 0)
          event_cycle[n] = producer[n].frames[k].sof_cycle;
      kv_report::check(iso_done_cycles[n].size() > 0 && iso_done_cycles[n][$] < event_cycle[n],
                       $sformatf("stream %0d wrote its frame before its event in cycle %0d", n,
                                 event_cycle[n]));
    end
    kv_report::check((event_cycle[1] > event_cycle[0]) == (offset > 0) &&
                     (event_cycle[1] < event_cycle[0]) == (offset < 0),
                     $sformatf("SOF events in cycles %0d and %0d in the order planned", event_cycle[0],
                               event_cycle[1]));
    kv_report::note($sformatf("swap: frames written in cycles %0d and %0d, SOF events in cycles %0d and %0d, frames began in cycles %0d and %0d",
                              iso_done_cycles[0].size() > 0 ? iso_done_cycles[0][$] : -1,
                              iso_done_cycles[1].size() > 0 ? iso_done_cycles[1][$] : -1,
                              event_cycle[0], event_cycle[1], sb.current[0].start_cycle,
                              sb.current[1].start_cycle));

    // Neither waits for the other. Each begins at its own event like an idle stream alone, except
    // that in a tie stream 1 applies its bank one cycle after stream 0.
    for (int n = 0; n < 2; n++) begin
      expected[n] = event_cycle[n] + SWAP_BEGIN_DELAY + ((first < 0 && n == 1) ? 1 : 0);
      kv_report::check(sb.frames_begun[n] > begun[n] && sb.current[n].start_cycle == expected[n],
                       $sformatf("stream %0d began in cycle %0d, %0d cycles after its event, expected cycle %0d",
                                 n, sb.current[n].start_cycle,
                                 sb.current[n].start_cycle - event_cycle[n], expected[n]));
    end
    kv_report::check(sb.current[leader].start_cycle < sb.current[1 - leader].start_cycle,
                     $sformatf("stream %0d, whose event came first or won the tie, began in cycle %0d, stream %0d in cycle %0d",
                               leader, sb.current[leader].start_cycle, 1 - leader,
                               sb.current[1 - leader].start_cycle));
    iso_expect_active(0, preview, "after the swap");
    iso_expect_active(1, bulk, "after the swap");

    // Both go on writing exact frames.
    iso_wait_checked(0, begun[0] + 2, 250000, "after the swap");
    iso_wait_checked(1, begun[1] + 2, 250000, "after the swap");
    kv_report::check(swap_faults == 0, $sformatf("%0d frame begins on ways another stream held", swap_faults));
    kv_report::check(swap_start[0].size() >= begun[0] + 2 && swap_start[1].size() >= begun[1] + 2,
                     "frame begins seen by the way model");
    kv_report::check(sb.ways.faults == 0 && sb.ways.checks >= begun[0] + begun[1] + 4 &&
                     sb.ways.refusals[0] == 0 && sb.ways.refusals[1] == 0,
                     $sformatf("way model: %0d faults in %0d checks, %0d and %0d refusals", sb.ways.faults,
                               sb.ways.checks, sb.ways.refusals[0], sb.ways.refusals[1]));
    band_note_acks();
    expect_status(0, begun[0] + 2, 0, 0);
    expect_status(1, begun[1] + 2, 0, 0);
    iso_finish(4'b0011);
  endtask

  // RE-READING PREVIEW BESIDE A FOLLOWING VIEWFINDER (DR-20)
  // Stream 0 is the viewfinder (PREVIEW on the SOF of source 0, viewfinder lead and bucket).
  // Stream 1 is PREVIEW too and re-reads the last complete frame of source 0 at a trigger in
  // the middle of every source frame. Stream 2 is a BULK stream on a faster source 1, so it is
  // always backlogged. Every band of the viewfinder is timed from its last row's release.
  task automatic test_band_reread_viewfinder();
    kv_stream_config viewfinder, reread, bulk;
    longint least, worst;
    int bands, timed, over, worst_band, worst_frame, caught_up, reread_bands;
    int state, error, done, drops, skipped, clamped;
    band_clear();
    full_speed_memory();
    src_line_time = 128;
    spec_timebase_offset = longint'(timebase) - longint'(cycle);
    bring_up("src_p010_testsrc2");
    sb.band_checks = 1;
    sb.ack_checks = 1;
    src_cfg[1].line_time = 40;
    preload(sb.frames[0], src_cfg[1]);
    producer[1].line_time = src_cfg[1].line_time;
    producer[1].height = src_cfg[1].height;
    producer[1].ring_count = src_cfg[1].ring_count;
    producer[1].exposure = src_cfg[1].exposure;

    viewfinder = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    viewfinder.preview = 1;
    viewfinder.way_mask = 8'h0F;
    viewfinder.mshr_quota = 96;
    viewfinder.mshr_reserve = 32;
    viewfinder.bucket_depth = 8;
    viewfinder.bucket_period = 300;
    viewfinder.lead = spec_viewfinder_lead(viewfinder, src_cfg[0], least);

    // At scale 1.08 the re-reading and BULK streams have F = 1, so two ways each suffice.
    reread = stream_for(1, src_cfg[0], 0, 256, 256, 28);
    reread.preview = 1;
    reread.ext_trigger = 1;
    reread.trig_rows = 4095;
    reread.way_mask = 8'h30;
    reread.mshr_quota = 48;
    reread.mshr_reserve = 16;
    reread.bucket_depth = 2;
    reread.bucket_period = 1500;

    bulk = stream_for(2, src_cfg[1], 1, 256, 256, 28);
    bulk.way_mask = 8'hC0;
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.lead = -2000;

    if (!spec_bucket_ok(viewfinder, src_cfg[0]))
      kv_report::error($sformatf("bucket of depth %0d every %0d cycles breaks the viewfinder rule",
                                 viewfinder.bucket_depth, viewfinder.bucket_period));
    if (spec_longest_wait(viewfinder, src_cfg[0]) >= imu_cfg.giveup_limit)
      kv_report::error($sformatf("give-up limit %0d not above the viewfinder's longest wait %0d",
                                 imu_cfg.giveup_limit, spec_longest_wait(viewfinder, src_cfg[0])));

    start_stream(0, viewfinder);
    start_stream(1, reread);
    start_stream(2, bulk);
    fork
      band_write_monitor();
      spec_row_monitor();
    join_none
    producer[0].start(2000);
    producer[1].start(2000);
    triggers.start(1, src_cfg[0].height * src_cfg[0].line_time + producer[0].vblank,
                   2000 + (src_cfg[0].height * src_cfg[0].line_time) / 2);
    iso_wait_checked(0, 4, 300000, "viewfinder");
    iso_wait_checked(1, 2, 150000, "re-reading stream");

    bands = 0;
    timed = 0;
    over = 0;
    worst = 0;
    worst_band = -1;
    worst_frame = -1;
    caught_up = 0;
    reread_bands = 0;
    foreach (sb.band_times[k]) begin
      band_time_t entry;
      entry = sb.band_times[k];
      if (entry.stream == 1) begin
        reread_bands++;
        kv_report::check(!entry.from_release,
                         $sformatf("re-read frame %0d band %0d timed from a release in its frame",
                                   entry.frame_id, entry.band));
      end
      if (entry.stream != 0) continue;
      bands++;
      if (!entry.from_release) continue;
      timed++;
      if (entry.after_earlier) caught_up++;
      if (entry.latency > worst) begin
        worst = entry.latency;
        worst_band = entry.band;
        worst_frame = entry.frame_id;
      end
      if (entry.latency > SPEC_BOUND) begin
        over++;
        spec_note_late_band(entry, kv_pixel_model::cell_h(viewfinder.out_h));
      end
      kv_report::check(entry.latency <= SPEC_BOUND,
                       $sformatf("viewfinder frame %0d band %0d: row %0d released in cycle %0d, written in cycle %0d, %0d cycles",
                                 entry.frame_id, entry.band, entry.row, entry.released, entry.written,
                                 entry.latency));
    end
    kv_report::note($sformatf("viewfinder band latency worst %0d cycles (frame %0d band %0d), %0d of %0d timed bands above %0d, %0d bands in all, %0d released after the earlier bands were written; %0d re-read bands",
                              worst, worst_frame, worst_band, over, timed, SPEC_BOUND, bands, caught_up,
                              reread_bands));
    kv_report::check(bands >= 4 * 16 && timed == bands,
                     $sformatf("viewfinder: %0d of %0d bands released after their frame began", timed, bands));
    kv_report::check(reread_bands >= 2 * 16, $sformatf("%0d re-read bands checked", reread_bands));

    // The frame record tells a re-read frame from a following one (Frames, Start-of-frame events).
    for (int n = 0; n < 2; n++)
      foreach (sb.finished[n][k])
        kv_report::check(sb.finished[n][k].record.reread == (n == 1),
                         $sformatf("stream %0d frame %0d record has reread %0d", n,
                                   sb.finished[n][k].record.frame_id, sb.finished[n][k].record.reread));

    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("re-reading stream: %0d triggers, %0d done, %0d skipped, %0d dropped",
                              triggers.pulses[1].size(), done, skipped, drops));
    kv_report::check(drops == 0, $sformatf("re-reading stream dropped %0d frames", drops));
    regs.status(2, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("bulk: %0d done, %0d dropped (last error %0d), %0d skipped", done, drops,
                              error, skipped));
    kv_report::check(skipped > 0, $sformatf("bulk stream backlogged, %0d events skipped", skipped));
    kv_report::check(drops == 0 || error == int'(ERR_OVERRUN), $sformatf("bulk last error %0d", error));
    band_note_acks();
    expect_status(0, 4, 0, 0);
  endtask

  task automatic band_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "band_roll_pos": test_band_roll(1);
      "band_roll_neg": test_band_roll(-1);
      "band_faults": test_band_faults();
      "band_flip_commit": test_band_flip_commit();
      "way_swap_first0": test_way_swap(12000);
      "way_swap_first1": test_way_swap(-12000);
      "way_swap_same": test_way_swap(0);
      "band_reread_viewfinder": test_band_reread_viewfinder();
      default: found = 1'b0;
    endcase
  endtask
