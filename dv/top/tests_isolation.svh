  // ISOLATION AND FRAME CONTROL
  // Every test of this group forks iso_monitor, which checks at each cycle that no stream has more
  // reads outstanding at the AXI port than the quota of the bank its frame runs with, and records
  // the error code of every dropped frame. The scoreboard checks the read rows and both windows.

  int     iso_quota_faults = 0;
  int     iso_outstanding_max[4] = '{0, 0, 0, 0};
  int     iso_drop_codes[4][$];
  longint iso_drop_cycles[4][$];
  longint iso_done_cycles[4][$];
  // Static, because Verilator hands a forked process a copy of an automatic variable that the
  // process only reads, so a loop would never see the parent clear it.
  bit     iso_holding = 0;
  int     iso_held_reads = 0;
  bit     iso_ar_waiting = 0;

  covergroup cg_isolation with function sample (int corner);
    coverpoint corner {
      bins overrun_under_ar_backpressure = {0};
      bins reserve_wait_gainer_bulk = {1};
      bins reserve_wait_gainer_preview = {2};
      bins reserve_after_abort = {3};
      bins reserve_never_fits = {4};
      bins frame_longer_than_16_source_frames = {5};
      bins footprint_drop = {6};
      bins commit_on_activation_legal = {7};
      bins commit_on_activation_illegal = {8};
      bins producer_gone_mid_frame = {9};
      bins query_before_oldest = {10};
      bins commit_on_apply_restart = {11};
    }
  endgroup

  cg_isolation isolation_cover = new();

  // Whether the row a read names was released in the given cycle; the scoreboard reports reads
  // that name no row of their source.
  function automatic bit iso_row_released(int id, bit [39:0] addr, longint when);
    kv_stream_config cfg;
    kv_src_config src;
    longint offset, in_buffer;
    bit chroma;
    if (sb.current[id] == null || sb.current[id].cfg == null) return 1;
    cfg = sb.current[id].cfg;
    src = src_cfg[cfg.source];
    if (addr < src.base) return 1;
    offset = addr - src.base;
    in_buffer = offset % src.buf_stride;
    chroma = in_buffer >= src.chroma_offset;
    if (chroma) in_buffer -= src.chroma_offset;
    return producer[cfg.source].released_at(int'(offset / src.buf_stride), chroma,
                                             int'(in_buffer / src.pitch), when);
  endfunction

  task automatic iso_monitor();
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      // A read address held by ARREADY past the SOF of its buffer, first presented before it.
      // AXI does not let the design withdraw it, so it is counted here and not failed.
      if (axi.arvalid === 1'b1 && iso_ar_waiting &&
          !iso_row_released(int'(axi.arid), axi.araddr, longint'(cycle)))
        iso_held_reads++;
      iso_ar_waiting = axi.arvalid === 1'b1 && axi.arready !== 1'b1;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (u_eis.stream_event[n].frame_dropped === 1'b1) begin
          iso_drop_codes[n].push_back(int'(u_eis.stream_event[n].error));
          iso_drop_cycles[n].push_back(longint'(cycle) + 1);
        end
        if (u_eis.stream_event[n].frame_done === 1'b1) iso_done_cycles[n].push_back(longint'(cycle) + 1);
      end
      // Read the memory's queues after the edge, once the memory has updated them.
      @(negedge clk);
      for (int n = 0; n < NUM_STREAMS; n++) begin
        int outstanding;
        int quota;
        outstanding = mem.rq[n].size();
        if (outstanding > iso_outstanding_max[n]) iso_outstanding_max[n] = outstanding;
        if (outstanding == 0) continue;
        quota = (sb.current[n] != null && sb.current[n].cfg != null) ? sb.current[n].cfg.mshr_quota : 0;
        if (outstanding > quota) begin
          iso_quota_faults++;
          if (iso_quota_faults <= 5)
            kv_report::error($sformatf("cycle %0d stream %0d has %0d reads outstanding, quota %0d",
                                       cycle, n, outstanding, quota));
        end
      end
    end
  endtask

  function automatic void iso_clear_monitor();
    iso_quota_faults = 0;
    iso_held_reads = 0;
    foreach (iso_outstanding_max[n]) begin
      iso_outstanding_max[n] = 0;
      iso_drop_codes[n].delete();
      iso_drop_cycles[n].delete();
      iso_done_cycles[n].delete();
    end
  endfunction

  // Final checks that every test of the group makes. A stream named in busy must have had reads
  // outstanding, so the quota check was exercised on it.
  function automatic void iso_finish(bit [3:0] busy);
    kv_report::check(iso_quota_faults == 0,
                     $sformatf("%0d cycles with reads outstanding above the stream's quota",
                               iso_quota_faults));
    for (int n = 0; n < NUM_STREAMS; n++)
      if (busy[n])
        kv_report::check(iso_outstanding_max[n] > 0,
                         $sformatf("stream %0d never had a read outstanding", n));
    kv_report::note($sformatf("most reads outstanding by ID: %0d %0d %0d %0d", iso_outstanding_max[0],
                              iso_outstanding_max[1], iso_outstanding_max[2], iso_outstanding_max[3]));
    kv_report::note($sformatf("cycles with a read address held past the SOF of its buffer: %0d",
                              iso_held_reads));
  endfunction

  // Every drop of a stream so far carried this code.
  function automatic void iso_expect_drop_codes(int n, int code, int at_least);
    int wrong;
    wrong = 0;
    for (int k = 0; k < iso_drop_codes[n].size(); k++) if (iso_drop_codes[n][k] != code) wrong++;
    kv_report::check(iso_drop_codes[n].size() >= at_least && wrong == 0,
                     $sformatf("stream %0d dropped %0d frames, %0d of them with a code other than %0d",
                               n, iso_drop_codes[n].size(), wrong, code));
  endfunction

  task automatic iso_note_status(int n, string when);
    int state, error, done, drops, skipped, clamped;
    regs.status(n, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("%s: stream %0d state %0d, %0d done, %0d dropped, %0d skipped, last error %0d",
                              when, n, state, done, drops, skipped, error));
  endtask

  task automatic iso_expect_irq(int n);
    bit [31:0] value;
    regs.apb.read(REG_IRQ_STATUS, value);
    kv_report::check(value[4+n] == 1'b1, $sformatf("IRQ_STATUS 0x%08h, dropped bit of stream %0d clear",
                                                   value, n));
    kv_report::check(prod.irq === 1'b1, "interrupt low with a dropped frame enabled");
  endtask

  // Source 0 from the usual recipe, and source 1 with the same frames at its own line time.
  task automatic iso_sources(int line_time0, int line_time1, int ring1);
    src_line_time = line_time0;
    bring_up("src_p010_testsrc2");
    src_cfg[1].line_time = line_time1;
    src_cfg[1].ring_count = ring1;
    preload(sb.frames[0], src_cfg[1]);
    producer[1].line_time = line_time1;
    producer[1].height = src_cfg[1].height;
    producer[1].ring_count = ring1;
    producer[1].exposure = src_cfg[1].exposure;
    regs.apb.write(REG_IRQ_ENABLE, 32'h0000_00F0);
  endtask

  function automatic kv_stream_config iso_preview(bit [7:0] ways, int quota, int reserve);
    kv_stream_config cfg;
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.preview = 1;
    cfg.way_mask = ways;
    cfg.mshr_quota = quota;
    cfg.mshr_reserve = reserve;
    cfg.bucket_depth = 8;
    cfg.bucket_period = 300;
    return cfg;
  endfunction

  function automatic kv_stream_config iso_bulk(int n, bit [7:0] ways, int quota, int reserve);
    kv_stream_config cfg;
    cfg = stream_for(n, src_cfg[1], 1, 256, 256, 10);
    cfg.way_mask = ways;
    cfg.mshr_quota = quota;
    cfg.mshr_reserve = reserve;
    cfg.lead = -2000;
    return cfg;
  endfunction

  // Waits for a stream to complete a number of checked frames, failing after a cycle limit.
  task automatic iso_wait_checked(int n, int count, int limit, string what);
    longint deadline;
    deadline = longint'(cycle) + limit;
    while (sb.frames_checked[n] < count && longint'(cycle) < deadline) @(posedge clk);
    kv_report::check(sb.frames_checked[n] >= count,
                     $sformatf("%s: stream %0d completed %0d frames, expected %0d within %0d cycles",
                               what, n, sb.frames_checked[n], count, limit));
    if (sb.frames_checked[n] < count) iso_note_status(n, what);
  endtask

  task automatic iso_wait_begun(int n, int count, int limit, string what);
    longint deadline;
    deadline = longint'(cycle) + limit;
    while (sb.frames_begun[n] < count && longint'(cycle) < deadline) @(posedge clk);
    kv_report::check(sb.frames_begun[n] >= count,
                     $sformatf("%s: stream %0d began %0d frames, expected %0d within %0d cycles",
                               what, n, sb.frames_begun[n], count, limit));
    if (sb.frames_begun[n] < count) iso_note_status(n, what);
  endtask

  // Compares the active view of a stream with a bank, word by word from out_w to the reserve.
  task automatic iso_expect_active(int n, kv_stream_config cfg, string what);
    bit [31:0] value;
    for (int offset = 'h04; offset <= 'h20; offset += 4) begin
      regs.apb.read(12'(STM_ACTIVE + STM_SPAN * n + offset), value);
      kv_report::check(value == cfg.word(offset),
                       $sformatf("%s: active view of stream %0d at 0x%02h reads 0x%08h, bank 0x%08h",
                                 what, n, offset, value, cfg.word(offset)));
    end
  endtask

  // A commit whose access phase is the given cycle. Cycle c ends at the c-th edge; the setup
  // phase is driven from edge c - 2, and at the falling edge after edge k the counter reads k.
  task automatic iso_commit_at(bit [3:0] streams, longint at);
    bit [31:0] unused;
    bit err;
    @(negedge clk);
    kv_report::check(longint'(cycle) <= at - 3,
                     $sformatf("commit planned for cycle %0d, too late at cycle %0d", at, cycle));
    while (longint'(cycle) < at - 3) @(negedge clk);
    @(posedge clk);
    regs.apb.access(1'b1, REG_COMMIT, {28'h0, streams}, 4'hF, unused, err, 1'b1);
    kv_report::check(err == 1'b0, "commit answered PSLVERR");
  endtask

  // OVERRUN WITH THE READ ADDRESS CHANNEL BACKED UP
  // The bulk source has one buffer and runs eight times faster than the preview's, so every bulk
  // frame is overrun while many of its reads wait in the read master behind a slow ARREADY.
  // No read of the overwritten buffer may be first presented after the SOF cycle.
  task automatic test_overrun_backpressure();
    kv_stream_config preview, bulk;
    int state, error, done, drops, skipped, clamped;
    iso_sources(128, 16, 1);
    producer[1].vblank = 500;
    mem.ar_ready_pct = 35;
    preview = iso_preview(8'h0F, 96, 32);
    bulk = iso_bulk(1, 8'hF0, 64, 16);
    start_stream(0, preview);
    start_stream(1, bulk);
    fork
      iso_monitor();
    join_none
    producer[0].start(2000);
    producer[1].start(2000);
    iso_wait_checked(0, 3, 300000, "preview next to an overrun bulk stream");
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("bulk: %0d done, %0d dropped, %0d skipped, last error %0d", done, drops,
                              skipped, error));
    kv_report::check(drops >= 5 && error == int'(ERR_OVERRUN),
                     $sformatf("bulk dropped %0d frames, last error %0d", drops, error));
    iso_expect_drop_codes(1, int'(ERR_OVERRUN), 5);
    iso_expect_irq(1);
    expect_status(0, 3, 0, 0);
    if (drops >= 5) isolation_cover.sample(0);
    iso_finish(4'b0011);
  endtask

  // MSHR RESERVE HANDOVER
  // One commit swaps the reserves of the running preview (96) and bulk (16) streams, and a second
  // one swaps them back. Source 1's SOF follows source 0's by 30,000 cycles and every frame ends
  // before its source's next SOF. Each swap is committed just after the giver begins a frame, so
  // the gainer's next event finds the giver running with the larger reserve: the gainer must wait
  // for the giver's frame_done and begin within 200 cycles of it. The giver then begins its next
  // frame with the smaller reserve at its own event.
  task automatic iso_swap_reserves(int gainer, int preview_reserve, int bulk_reserve, int round);
    kv_stream_config preview, bulk;
    int begun[2];
    int giver;
    longint commit_cycle, released, gained, ready;
    giver = 1 - gainer;
    preview = new stream_cfg[0];
    bulk = new stream_cfg[1];
    preview.mshr_reserve = preview_reserve;
    bulk.mshr_reserve = bulk_reserve;
    forever begin
      int seen;
      seen = sb.frames_begun[giver];
      while (sb.frames_begun[giver] == seen) @(posedge clk);
      repeat (2000) @(posedge clk);
      if (!sb.current[giver].checked && sb.current[gainer] != null && !sb.current[gainer].checked) break;
    end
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
    iso_wait_begun(gainer, begun[gainer] + 1, 120000, $sformatf("swap %0d gainer", round));
    iso_wait_begun(giver, begun[giver] + 1, 120000, $sformatf("swap %0d giver", round));
    gained = sb.current[gainer].start_cycle;
    released = -1;
    for (int k = 0; k < iso_done_cycles[giver].size(); k++)
      if (released < 0 && iso_done_cycles[giver][k] > commit_cycle) released = iso_done_cycles[giver][k];
    // The gainer could begin no earlier than its event and the end of its own previous frame.
    ready = 0;
    for (int k = 0; k < iso_done_cycles[gainer].size(); k++)
      if (iso_done_cycles[gainer][k] < gained && iso_done_cycles[gainer][k] > ready)
        ready = iso_done_cycles[gainer][k];
    for (int k = 0; k < producer[gainer].frames.size(); k++)
      if (64'(producer[gainer].frames[k].stamp) == sb.current[gainer].record.sof_stamp &&
          producer[gainer].frames[k].sof_cycle > ready)
        ready = producer[gainer].frames[k].sof_cycle;
    kv_report::note($sformatf("swap %0d: stream %0d released its reserve in cycle %0d, stream %0d was ready in cycle %0d and began in cycle %0d, stream %0d began in cycle %0d",
                              round, giver, released, gainer, ready, gained, giver,
                              sb.current[giver].start_cycle));
    kv_report::check(released > 0 && gained > released,
                     $sformatf("swap %0d: stream %0d took the larger reserve in cycle %0d while stream %0d held it (released in cycle %0d)",
                               round, gainer, gained, giver, released));
    kv_report::check(released > ready,
                     $sformatf("swap %0d: stream %0d never waited for the reserve (ready in cycle %0d, released in %0d)",
                               round, gainer, ready, released));
    kv_report::check(released > 0 && gained - (released > ready ? released : ready) <= 200,
                     $sformatf("swap %0d: stream %0d began %0d cycles after it could", round, gainer,
                               gained - (released > ready ? released : ready)));
    if (released > ready && gained > released) isolation_cover.sample(gainer == 1 ? 1 : 2);
  endtask

  task automatic test_reserve_handover();
    kv_stream_config preview, bulk;
    // With rolling-shutter correction off and a quota of 112 each, a frame takes about 36,000
    // cycles against a source period of 60,864, and source 1 runs 30,000 cycles behind source 0.
    // Each stream's event then falls inside the other stream's frame and after its own.
    iso_sources(96, 96, 3);
    producer[0].vblank = 24000;
    producer[1].vblank = 24000;
    preview = iso_preview(8'h0F, 112, 96);
    preview.rs_en = 0;
    bulk = iso_bulk(1, 8'hF0, 112, 16);
    bulk.rs_en = 0;
    start_stream(0, preview);
    start_stream(1, bulk);
    fork
      iso_monitor();
    join_none
    producer[0].start(2000);
    producer[1].start(32000);
    iso_wait_checked(0, 1, 150000, "before the first swap");
    iso_wait_checked(1, 1, 150000, "before the first swap");
    iso_swap_reserves(1, 16, 96, 1);
    iso_swap_reserves(0, 96, 16, 2);
    iso_wait_checked(0, sb.frames_begun[0], 150000, "after the second swap");
    iso_wait_checked(1, sb.frames_begun[1], 150000, "after the second swap");
    expect_status(0, 4, 0, 0);
    expect_status(1, 4, 0, 0);
    iso_finish(4'b0011);
  endtask

  // An aborted stream holds no reserve once it has drained, so another stream may take it.
  // Stream 1 holds a reserve of 80 next to the preview's 48; it is aborted with reads in flight
  // and stream 2 starts on the same source with a reserve of 80. The preview and stream 2 must
  // both go on.
  task automatic test_reserve_abort();
    kv_stream_config preview, bulk, next_bulk;
    int state, error, done, drops, skipped, clamped;
    int preview_done;
    iso_sources(128, 128, 3);
    preview = iso_preview(8'h0F, 96, 48);
    bulk = iso_bulk(1, 8'hF0, 80, 80);
    start_stream(0, preview);
    start_stream(1, bulk);
    fork
      iso_monitor();
    join_none
    producer[0].start(2000);
    producer[1].start(2000);
    iso_wait_checked(1, 1, 150000, "before the abort");
    while (mem.rq[1].size() < 16) @(posedge clk);
    regs.abort(4'b0010);
    repeat (4000) @(posedge clk);
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::check(drops == 1 && error == int'(ERR_ABORT) && state == int'(STATE_IDLE),
                     $sformatf("aborted stream: state %0d, %0d dropped, last error %0d", state, drops,
                               error));
    kv_report::check(mem.rq[1].size() == 0, "reads of the aborted stream completed");
    iso_expect_irq(1);
    next_bulk = iso_bulk(2, 8'hF0, 80, 80);
    preview_done = sb.frames_checked[0];
    start_stream(2, next_bulk);
    iso_wait_checked(2, 2, 150000, "stream taking the released reserve");
    iso_wait_checked(0, preview_done + 2, 150000, "preview next to the new reserve");
    expect_status(0, preview_done + 2, 0, 0);
    expect_status(2, 2, 0, 0);
    if (sb.frames_checked[2] >= 2 && sb.frames_checked[0] >= preview_done + 2) isolation_cover.sample(3);
    iso_finish(4'b0111);
  endtask

  // The preview runs with a reserve of 64 and no change pending, and stream 1 is committed with
  // a reserve of 96, so the reserves of the enabled banks sum to 160 of 128 MSHRs. That can never
  // fit: the frame is dropped with ERR_CONFIG at the event, counted and signalled, and the
  // stream does not wait for it. A later commit with a reserve that fits runs normally.
  task automatic test_reserve_never_fits();
    kv_stream_config preview, bulk;
    int state, error, done, drops, skipped, clamped;
    int first_sof;
    iso_sources(128, 128, 3);
    preview = iso_preview(8'h0F, 96, 64);
    bulk = iso_bulk(1, 8'hF0, 112, 96);
    start_stream(0, preview);
    fork
      iso_monitor();
    join_none
    producer[0].start(2000);
    producer[1].start(6000);
    iso_wait_begun(0, 1, 60000, "preview");
    stream_cfg[1] = bulk;
    regs.program_source(1, src_cfg[1]);
    regs.program_stream(1, bulk);
    regs.commit(4'b0010);
    first_sof = producer[1].frames.size();
    while (producer[1].frames.size() == first_sof) @(posedge clk);
    repeat (300) @(posedge clk);
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::check(drops == 1 && error == int'(ERR_CONFIG),
                     $sformatf("reserve sum of 160: %0d dropped, last error %0d", drops, error));
    kv_report::check(state != int'(STATE_WAITING),
                     "stream waits for a reserve that can never fit");
    iso_expect_irq(1);
    // Further events are ignored until a new commit.
    while (producer[1].frames.size() < first_sof + 3) @(posedge clk);
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::check(drops == 1 && sb.frames_begun[1] == 0,
                     $sformatf("after two more SOFs: %0d dropped, %0d frames begun", drops,
                               sb.frames_begun[1]));
    if (drops == 1 && error == int'(ERR_CONFIG)) isolation_cover.sample(4);
    bulk.mshr_reserve = 32;
    bulk.mshr_quota = 48;
    start_stream(1, bulk);
    iso_wait_checked(1, 1, 150000, "bulk with a reserve that fits");
    expect_status(0, 3, 0, 0);
    iso_expect_drop_codes(1, int'(ERR_CONFIG), 1);
    iso_finish(4'b0011);
  endtask

  // ONE SOURCE FRAME READ FOR MORE THAN 16 SOURCE FRAMES
  // The bulk stream begins on a frame of source 1, then the memory holds back every read
  // response of its ID while the producer begins 16 more frames in the other two buffers. When
  // the responses flow again the frame is complete, so the stream must not wait for rows; the
  // producer stalls in each following frame to expose such a wait as a producer timeout. The
  // frame must complete exactly, and later drops, if any, can only be overruns.
  task automatic test_bulk_long_frame();
    kv_stream_config preview, bulk;
    int state, error, done, drops, skipped, clamped;
    int held;
    int first_index;
    longint hold_until;
    bit [31:0] early;
    iso_sources(128, 16, 3);
    producer[1].vblank = 500;
    preview = iso_preview(8'h0F, 96, 32);
    bulk = iso_bulk(1, 8'hF0, 32, 16);
    bulk.rd_timeout = 0;
    bulk.prod_timeout = 400;
    start_stream(0, preview);
    start_stream(1, bulk);
    fork
      iso_monitor();
    join_none
    producer[0].start(2000);
    producer[1].start(2000);
    iso_wait_begun(1, 1, 30000, "bulk");
    held = sb.current[1].record.src_buf;
    first_index = producer[1].frames.size() - 1;
    // Keep the producer off the buffer the bulk stream reads.
    fork
      forever begin
        @(negedge clk);
        if (sb.frames_checked[1] == 0 && !producer[1].writing && producer[1].buffer >= 0 &&
            (producer[1].buffer + 1) % producer[1].ring_count == held)
          producer[1].buffer = held;
      end
    join_none
    // Hold the bulk read data once a quarter of the frame has been released.
    while (producer[1].rows < 96) @(posedge clk);
    fork
      forever begin
        @(negedge clk);
        if (producer[1].frames.size() >= first_index + 17) break;
        for (int k = 0; k < mem.rq[1].size(); k++)
          if (!(k == 0 && mem.r_busy && mem.r_id == 1)) mem.rq[1][k].due = longint'(mem.cycle) + 300;
      end
    join_none
    while (producer[1].frames.size() < first_index + 17) @(posedge clk);
    hold_until = longint'(cycle);
    kv_report::note($sformatf("bulk read data released in cycle %0d, %0d source frames after its frame began",
                              hold_until, producer[1].frames.size() - 1 - first_index));
    kv_report::check(sb.frames_checked[1] == 0 && sb.current[1].record.src_buf == held,
                     "bulk frame still open when its read data returns");
    // A stall in the middle of every following source frame until the bulk frame is written.
    while (sb.frames_checked[1] == 0 && longint'(cycle) < hold_until + 150000) begin
      int frames_now;
      frames_now = producer[1].frames.size();
      while (producer[1].rows < 24 || !producer[1].writing) @(posedge clk);
      producer[1].stall(0, 1600);
      while (producer[1].frames.size() == frames_now && sb.frames_checked[1] == 0) @(posedge clk);
    end
    kv_report::check(sb.frames_checked[1] >= 1,
                     "bulk frame held for 16 source frames was not written within 150,000 cycles");
    if (sb.frames_checked[1] >= 1) begin
      kv_report::check(sb.finished[1][0].record.src_buf == held &&
                       sb.finished[1][0].record.sof_stamp == 64'(producer[1].frames[first_index].stamp),
                       "bulk frame written is not the one it began on");
      isolation_cover.sample(5);
    end
    // Later frames of a source eight times faster than the stream may be overrun.
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("bulk: %0d done, %0d dropped, %0d skipped", done, drops, skipped));
    iso_expect_drop_codes(1, int'(ERR_OVERRUN), 0);
    kv_report::check(skipped >= 15, $sformatf("bulk skipped %0d source frames, expected at least 15",
                                             skipped));
    regs.apb.read(REG_EARLY_COUNT, early);
    kv_report::check(early == 32'(sb.early_answers),
                     $sformatf("EARLY_COUNT %0d, model answers before the oldest entry %0d", early,
                               sb.early_answers));
    expect_status(0, 3, 0, 0);
    iso_finish(4'b0011);
  endtask

  // FOOTPRINT OVERFLOW
  // The bulk stream reads P010 at scale 1.08 across and 0.75 down, so F = 1, with two ways and
  // horizon lock. The camera rolls by 6 degrees from 0.015 s, on to 50 degrees from 0.075 s and
  // back to level from 0.135 s. The margin clamp holds the rolled crop near 40 degrees. By the
  // set index, the bounding boxes of a block's strips then hold three luma rows 32 apart in one
  // line column, three lines of one set, in most blocks, and two in the rest. At 6 degrees no
  // line column reaches 33 rows, so no block needs a second way. A block needing more lines in
  // one set than its two ways is the overflow of the cache section, so a frame begun at the
  // large roll must drop with ERR_FOOTPRINT. Up to two lines in one set are served. No frame may
  // drop before the large roll, no code but ERR_FOOTPRINT is allowed, every frame must end, and
  // a frame begun after the roll is undone must complete. The preview on source 0 runs without
  // stabilization or rolling-shutter correction, so its output does not depend on the roll, and
  // must match a run without the bulk stream bit for bit.
  // With one_way the bulk stream reads at 1.08 on both axes on a single way, exactly F, and the
  // camera rolls on to 20 degrees only. There every block's strips hold two luma rows 32 apart
  // in one line column, two lines of one set, so frames begun at 20 degrees must drop with
  // ERR_FOOTPRINT, and at 6 degrees one line of a set is all a block needs.
  task automatic iso_footprint_run(bit with_bulk, bit one_way, output int digests[$],
                                   output longint stamps[$], output longint run_start);
    kv_stream_config preview, bulk;
    restart();
    iso_clear_monitor();
    run_start = longint'(cycle);
    iso_sources(128, 64, 3);
    preview = iso_preview(8'h3F, 96, 32);
    preview.eis_en = 0;
    preview.rs_en = 0;
    start_stream(0, preview);
    if (with_bulk) begin
      bulk = iso_bulk(1, one_way ? 8'h80 : 8'hC0, 64, 16);
      bulk.set_scale(src_cfg[1], 70779);
      if (!one_way) begin
        bulk.scale_y = 49152;
        bulk.crop_y = int'((longint'(src_cfg[1].height) * 65536 - longint'(bulk.scale_y) * bulk.out_h) >>> 9);
        bulk.margin_y = bulk.crop_y >> 8;
      end
      bulk.horizon_lock = 1;
      start_stream(1, bulk);
    end
    producer[0].start_at(TIMEBASE_START + 6000);
    producer[1].start_at(TIMEBASE_START + 6000);
    fork
      iso_wait_checked(0, 3, 250000, "preview");
      if (with_bulk) begin
        while (sb.frames_begun[1] == 0 || sb.current[1].start_cycle - run_start < 140000) @(posedge clk);
        iso_wait_checked(1, sb.frames_checked[1] + 1, 100000, "bulk after the roll");
      end
    join
    for (int k = 0; k < sb.finished[0].size(); k++)
      if (sb.finished[0][k].checked) begin
        digests.push_back(sb.finished[0][k].output_crc);
        stamps.push_back(longint'(sb.finished[0][k].record.sof_stamp));
      end
  endtask

  task automatic test_footprint_roll6(bit one_way);
    int clean[$], faulty[$];
    longint clean_stamp[$], faulty_stamp[$];
    longint clean_start, faulty_start;
    int state, error, done, drops, skipped, clamped;
    int matched, rolled, level;
    imu_gen.add_pan(0.015, 0.017, 0.0, 0.0, 52.36);
    if (one_way) begin
      imu_gen.add_pan(0.075, 0.077, 0.0, 0.0, 122.17);
      imu_gen.add_pan(0.135, 0.137, 0.0, 0.0, -174.53);
    end else begin
      imu_gen.add_pan(0.075, 0.0813, 0.0, 0.0, 122.17);
      imu_gen.add_pan(0.135, 0.140, 0.0, 0.0, -174.53);
    end
    fork
      iso_monitor();
    join_none
    iso_footprint_run(0, one_way, clean, clean_stamp, clean_start);
    iso_finish(4'b0001);
    iso_footprint_run(1, one_way, faulty, faulty_stamp, faulty_start);
    regs.status(1, state, error, done, drops, skipped, clamped);
    // The gyro counts a microsecond a cycle from the restart, so 0.075 s is cycle 75,000.
    rolled = 0;
    level = 0;
    for (int k = 0; k < iso_drop_cycles[1].size(); k++) begin
      longint at;
      at = iso_drop_cycles[1][k] - faulty_start;
      if (at < 75000) level++;
      if (at > 82000 && at < 150000) rolled++;
    end
    kv_report::note($sformatf("bulk: %0d done, %0d dropped (%0d at the large roll, %0d before it), %0d skipped, last error %0d",
                              done, drops, rolled, level, skipped, error));
    iso_expect_drop_codes(1, int'(ERR_FOOTPRINT), 1);
    kv_report::check(rolled >= 1, "no footprint drop at the large roll");
    kv_report::check(level == 0, $sformatf("%0d frames dropped at a roll of 6 degrees or less", level));
    if (drops > 0) begin
      iso_expect_irq(1);
      isolation_cover.sample(6);
    end
    expect_status(0, 3, 0, 0);
    // The two runs restart the timebase, so a source frame is matched by its stamp within a tick.
    matched = 0;
    for (int k = 0; k < faulty.size(); k++)
      for (int c = 0; c < clean.size(); c++)
        if (faulty_stamp[k] - clean_stamp[c] <= 1 && clean_stamp[c] - faulty_stamp[k] <= 1) begin
          matched++;
          kv_report::check(clean[c] == faulty[k],
                           $sformatf("preview frame of source stamp %0d: digest %08h next to the overflow, %08h alone",
                                     faulty_stamp[k], faulty[k], clean[c]));
        end
    kv_report::check(matched >= 2, $sformatf("%0d preview frames of the same source frame in both runs",
                                            matched));
    iso_finish(4'b0011);
  endtask

  // COMMIT IN THE ACTIVATION CYCLE
  // With a bank pending before the SOF, a frame begins a fixed number of cycles after the SOF
  // when the stream is idle and the source in vertical blanking. Two frames measure that delay
  // D from o_frame_start, and o_stream_activate pulses in cycle SOF + D - 2. The next frame gets
  // a bank pending and a second commit in exactly that cycle. The begin must not restart: the
  // frame starts in cycle SOF + D with the checked bank, which the pulse copied, and the second
  // bank stays pending for the next frame. The legal case runs stream 0 alone. In the illegal
  // case stream 1 is committed, and a preview on source 0 starts once the frame of the pending
  // bank has begun. The illegal bank also asks for a reserve of 120: it must be reported at the
  // next begin, never run or become active, and leave the preview's pace alone.
  task automatic iso_calibrate_activation(int n, output longint delay);
    kv_stream_config cfg;
    longint seen[2];
    int s;
    s = stream_cfg[n].source;
    for (int k = 0; k < 2; k++) begin
      int begun;
      cfg = stream_for(n, src_cfg[s], s, 256, 256, 12 + k);
      cfg.way_mask = stream_cfg[n].way_mask;
      cfg.mshr_quota = stream_cfg[n].mshr_quota;
      cfg.mshr_reserve = stream_cfg[n].mshr_reserve;
      while (producer[s].writing) @(posedge clk);
      regs.program_stream(n, cfg);
      sb.pending_cfg[n] = cfg;
      begun = sb.frames_begun[n];
      regs.commit(4'(1 << n));
      iso_wait_begun(n, begun + 1, 70000, "activation calibration");
      seen[k] = sb.current[n].start_cycle - producer[s].frames[$].sof_cycle;
      iso_wait_checked(n, begun + 1, 70000, "activation calibration");
    end
    kv_report::note($sformatf("frame start %0d and %0d cycles after the SOF", seen[0], seen[1]));
    kv_report::check(seen[0] == seen[1] && seen[0] > 2,
                     $sformatf("frame start after the SOF not repeatable: %0d and %0d cycles", seen[0],
                               seen[1]));
    delay = seen[1];
  endtask

  task automatic test_commit_on_activate(bit legal);
    kv_stream_config first, waiting, late, recovery;
    int state, error, done, drops, skipped, clamped;
    longint delay, sof, at;
    int begun, n, s, preview_done;
    n = legal ? 0 : 1;
    s = n;
    // A frame ends about 31,000 cycles after its SOF, so the stream is idle at every SOF.
    iso_sources(legal ? 64 : 128, 64, 3);
    producer[s].vblank = 20000;
    fork
      iso_monitor();
    join_none
    first = legal ? stream_for(0, src_cfg[0], 0, 256, 256, 10) : iso_bulk(1, 8'hF0, 64, 8);
    start_stream(n, first);
    producer[s].start(3000);
    iso_wait_checked(n, 1, 70000, "first frame");
    iso_calibrate_activation(n, delay);

    // A legal bank pending, and the second commit in the activation cycle.
    waiting = stream_for(n, src_cfg[s], s, 256, 256, 15);
    waiting.bicubic = 0;
    waiting.way_mask = first.way_mask;
    waiting.mshr_quota = first.mshr_quota;
    waiting.mshr_reserve = first.mshr_reserve;
    late = stream_for(n, src_cfg[s], s, 256, 256, 20);
    late.way_mask = first.way_mask;
    if (!legal) begin
      late.out_w = 250;
      late.mshr_quota = 128;
      late.mshr_reserve = 120;
    end
    while (producer[s].writing) @(posedge clk);
    regs.program_stream(n, waiting);
    sb.pending_cfg[n] = waiting;
    regs.commit(4'(1 << n));
    regs.program_stream(n, late);
    sof = producer[s].next_event + 1;
    at = sof + delay - 2;
    begun = sb.frames_begun[n];
    preview_done = sb.frames_checked[0];
    iso_commit_at(4'(1 << n), at);
    kv_report::note($sformatf("SOF in cycle %0d, second commit in cycle %0d", sof, at));
    // A commit in the cycle of the pulse is too late for this begin. The frame starts at the
    // measured delay with the checked bank, and the new bank waits for the next frame.
    iso_wait_begun(n, begun + 1, 60000, "frame of the pending bank");
    kv_report::note($sformatf("frame began in cycle %0d, %0d cycles after the commit",
                              sb.current[n].start_cycle, sb.current[n].start_cycle - at));
    kv_report::check(sb.current[n].start_cycle == at + 2,
                     $sformatf("frame began in cycle %0d after a commit in the activation cycle %0d, expected cycle %0d",
                               sb.current[n].start_cycle, at, at + 2));
    iso_expect_active(n, waiting, "frame of the pending bank");
    begin
      bit [31:0] value;
      regs.apb.read(REG_COMMIT, value);
      kv_report::check(value[n] == 1'b1,
                       $sformatf("COMMIT reads 0x%08h after the frame began, the second bank is not pending",
                                 value));
    end
    // The preview starts only now, so that it cannot move the frame starts that were measured.
    if (!legal) begin
      start_stream(0, iso_preview(8'h0F, 96, 32));
      producer[0].start(100);
      preview_done = 0;
    end
    if (legal) begin
      // The next frame runs with the second bank; the output check compares both frames.
      sb.pending_cfg[n] = late;
      iso_wait_checked(n, begun + 1, 60000, "frame of the pending bank");
      iso_wait_checked(n, begun + 2, 70000, "frame of the bank committed in the apply cycle");
      kv_report::check(sb.finished[n][$].cfg == late, "last frame ran with another bank");
      iso_expect_active(n, late, "frame of the bank committed in the activation cycle");
      expect_status(n, begun + 2, 0, 0);
      if (sb.frames_checked[n] >= begun + 2) isolation_cover.sample(7);
    end else begin
      bit [31:0] value;
      // Reported at the next begin and never run, never active, and the preview keeps its pace.
      iso_wait_checked(n, begun + 1, 60000, "frame of the pending bank");
      while (producer[s].frames.size() < 5) @(posedge clk);
      while (iso_drop_codes[n].size() == 0 && producer[s].frames.size() < 6) @(posedge clk);
      repeat (10) @(posedge clk);
      regs.status(n, state, error, done, drops, skipped, clamped);
      kv_report::check(drops == 1 && error == int'(ERR_CONFIG),
                       $sformatf("illegal bank of the apply cycle at the next begin: %0d dropped, last error %0d",
                                 drops, error));
      if (drops == 1) iso_expect_irq(n);
      regs.apb.read(12'(STM_ACTIVE + STM_SPAN * n + 'h04), value);
      kv_report::check(value[12:0] != 13'd250, "illegal bank became the active bank");
      iso_wait_checked(0, preview_done + 3, 180000, "preview next to the illegal bank");
      while (producer[s].frames.size() < 7) @(posedge clk);
      repeat (2000) @(posedge clk);
      regs.status(n, state, error, done, drops, skipped, clamped);
      kv_report::check(sb.frames_begun[n] == begun + 1,
                       $sformatf("%0d frames began after the one of the pending bank",
                                 sb.frames_begun[n] - begun - 1));
      kv_report::check(drops == 1 && error == int'(ERR_CONFIG),
                       $sformatf("after two more SOFs: %0d dropped, last error %0d", drops, error));
      iso_expect_drop_codes(n, int'(ERR_CONFIG), 1);
      if (drops == 1 && sb.frames_begun[n] == begun + 1) isolation_cover.sample(8);
      recovery = iso_bulk(1, 8'hF0, 64, 8);
      while (producer[s].writing) @(posedge clk);
      regs.program_stream(n, recovery);
      stream_cfg[n] = recovery;
      sb.pending_cfg[n] = recovery;
      regs.commit(4'(1 << n));
      iso_wait_checked(n, begun + 2, 80000, "frame after a legal commit");
      expect_status(0, preview_done + 3, 0, 0);
    end
    iso_finish(legal ? 4'b0001 : 4'b0011);
  endtask

  // COMMIT IN THE APPLY CYCLE
  // The same begin with the second commit one cycle earlier, in the apply cycle SOF + D - 3.
  // The begin must restart and choose its bank again. Its record predates the new generation,
  // so the frame runs with the active bank and starts later than SOF + D, and the new bank stays
  // pending and runs in the next frame. The checked and the new bank both take other ways and
  // another reserve than the active bank, so a begin that missed the commit would run holding
  // the ways of a bank that never became active.
  task automatic test_commit_on_apply();
    kv_stream_config active, checked, late;
    bit [31:0] value;
    longint delay, sof, at;
    int begun;
    iso_sources(64, 64, 3);
    producer[0].vblank = 20000;
    fork
      iso_monitor();
    join_none
    start_stream(0, stream_for(0, src_cfg[0], 0, 256, 256, 10));
    producer[0].start(3000);
    iso_wait_checked(0, 1, 70000, "first frame");
    iso_calibrate_activation(0, delay);
    active = sb.active_cfg[0];

    // Banks on other ways
    checked = stream_for(0, src_cfg[0], 0, 256, 256, 15);
    checked.way_mask = 8'h3F;
    checked.mshr_reserve = 24;
    late = stream_for(0, src_cfg[0], 0, 256, 256, 20);
    late.way_mask = 8'hFC;
    late.mshr_reserve = 8;
    kv_report::check(checked.way_mask != active.way_mask && late.way_mask != active.way_mask &&
                     checked.mshr_reserve != active.mshr_reserve &&
                     late.mshr_reserve != active.mshr_reserve,
                     "test banks share the ways or reserve of the active bank");
    kv_report::check(kv_rand_pkg::config_error(checked, src_cfg[0]) == "" &&
                     kv_rand_pkg::config_error(late, src_cfg[0]) == "",
                     $sformatf("test banks illegal: checked '%s', late '%s'",
                               kv_rand_pkg::config_error(checked, src_cfg[0]),
                               kv_rand_pkg::config_error(late, src_cfg[0])));

    while (producer[0].writing) @(posedge clk);
    regs.program_stream(0, checked);
    regs.commit(4'b0001);
    regs.program_stream(0, late);
    sof = producer[0].next_event + 1;
    at = sof + delay - 3;
    begun = sb.frames_begun[0];
    // The restarted begin keeps the active bank, so the scoreboard expects no change.
    sb.pending_cfg[0] = null;
    iso_commit_at(4'b0001, at);
    kv_report::note($sformatf("SOF in cycle %0d, second commit in cycle %0d", sof, at));

    iso_wait_begun(0, begun + 1, 60000, "frame after the restarted begin");
    kv_report::note($sformatf("frame began in cycle %0d, %0d cycles after the commit",
                              sb.current[0].start_cycle, sb.current[0].start_cycle - at));
    kv_report::check(sb.current[0].start_cycle > at + 3,
                     $sformatf("frame began in cycle %0d after a commit in the apply cycle %0d, so the begin did not restart",
                               sb.current[0].start_cycle, at));
    iso_expect_active(0, active, "frame after the restarted begin");
    regs.apb.read(REG_COMMIT, value);
    kv_report::check(value[0] == 1'b1,
                     $sformatf("COMMIT reads 0x%08h after the frame began, the new bank is not pending",
                               value));

    // The next frame runs with the new bank.
    sb.pending_cfg[0] = late;
    iso_wait_checked(0, begun + 1, 60000, "frame of the active bank");
    iso_wait_checked(0, begun + 2, 70000, "frame of the bank committed in the apply cycle");
    kv_report::check(sb.finished[0][$].cfg == late, "last frame ran with another bank");
    iso_expect_active(0, late, "frame of the bank committed in the apply cycle");
    regs.apb.read(REG_COMMIT, value);
    kv_report::check(value[0] == 1'b0,
                     $sformatf("COMMIT reads 0x%08h after the new bank ran", value));
    expect_status(0, begun + 2, 0, 0);
    if (sb.frames_checked[0] >= begun + 2 && sb.finished[0][$].cfg == late)
      isolation_cover.sample(11);
    iso_finish(4'b0001);
  endtask

  // MISSING SOF
  // The SOF pulse of a source 1 frame is lost while the bulk stream lags in the frame before
  // (its read responses are held back), so the row count falls to zero with no SOF and climbs
  // again; the stream waits for the rows once more. The producer then stalls 20 rows into the
  // frame for four producer timeouts. The stream must drop with ERR_PROD_TIMEOUT, read nothing
  // but the buffer of its record, and begin again at the next SOF that arrives. The preview on
  // source 0 goes on.
  task automatic test_missing_sof();
    kv_stream_config preview, bulk;
    int state, error, done, drops, skipped, clamped;
    int frames_before;
    int begun_before;
    longint resume_sof;
    // Without rolling-shutter correction the shared mesh engine lets both streams keep up with
    // their sources, so the bulk stream begins every frame at its SOF.
    iso_sources(128, 64, 3);
    producer[1].vblank = 16000;
    preview = iso_preview(8'h0F, 96, 32);
    preview.rs_en = 0;
    bulk = iso_bulk(1, 8'hF0, 64, 16);
    bulk.rs_en = 0;
    bulk.prod_timeout = 2000;
    bulk.rd_timeout = 0;
    start_stream(0, preview);
    start_stream(1, bulk);
    fork
      iso_monitor();
    join_none
    producer[0].start(2000);
    producer[1].start(2000);
    iso_wait_checked(1, 1, 70000, "bulk before the lost SOF");
    // A frame that the bulk stream begins at its own SOF.
    do begin
      frames_before = producer[1].frames.size();
      while (producer[1].frames.size() == frames_before) @(posedge clk);
      repeat (300) @(posedge clk);
    end while (sb.current[1] == null ||
               sb.current[1].record.sof_stamp != 64'(producer[1].frames[$].stamp));
    frames_before = producer[1].frames.size() - 1;
    // Hold the bulk read data from row 100 of this frame, and lose the next SOF.
    while (producer[1].rows < 100) @(posedge clk);
    iso_holding = 1;
    fork
      while (iso_holding) begin
        @(negedge clk);
        for (int k = 0; k < mem.rq[1].size(); k++)
          if (!(k == 0 && mem.r_busy && mem.r_id == 1)) mem.rq[1][k].due = longint'(mem.cycle) + 300;
      end
    join_none
    producer[1].lose_sof = 1;
    while (producer[1].frames.size() == frames_before + 1 || producer[1].rows < 20) @(posedge clk);
    kv_report::check(!sb.current[1].checked,
                     "bulk frame before the lost SOF already written when the row count restarted");
    producer[1].stall(0, 8000);
    iso_holding = 0;
    repeat (6000) @(posedge clk);
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::check(drops == 1 && error == int'(ERR_PROD_TIMEOUT),
                     $sformatf("lost SOF and producer stall: %0d dropped, last error %0d", drops, error));
    if (drops == 1) iso_expect_irq(1);
    begun_before = sb.frames_begun[1];
    // The lost frame ends with no SOF; the stream begins again only at the next real one.
    while (producer[1].frames.size() == frames_before + 2) @(posedge clk);
    resume_sof = producer[1].frames[$].sof_cycle;
    kv_report::check(sb.frames_begun[1] == begun_before,
                     $sformatf("bulk began %0d frames between the drop and the next SOF",
                               sb.frames_begun[1] - begun_before));
    iso_wait_begun(1, begun_before + 1, 30000, "bulk after the next SOF");
    kv_report::check(sb.current[1].start_cycle > resume_sof,
                     $sformatf("bulk began in cycle %0d, before the SOF of cycle %0d", sb.current[1].start_cycle,
                               resume_sof));
    iso_wait_checked(1, sb.frames_checked[1] + 1, 80000, "bulk after the next SOF");
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::check(drops == 1, $sformatf("bulk dropped %0d frames in all", drops));
    iso_expect_drop_codes(1, int'(ERR_PROD_TIMEOUT), 1);
    if (drops == 1 && sb.current[1].checked) isolation_cover.sample(9);
    expect_status(0, 2, 0, 0);
    iso_finish(4'b0011);
  endtask

  // QUERY BEFORE THE OLDEST HISTORY ENTRY
  // A lead of -70,000 ticks makes every query wait until the history is 70,000 ticks past its
  // time, while the 512-entry history spans about 64,000 ticks at 8 kHz. Every answer must then
  // be the oldest entry with before_oldest set, which the scoreboard checks against the model's
  // history, and EARLY_COUNT must count them all.
  task automatic test_early_query();
    kv_stream_config cfg;
    bit [31:0] early;
    bring_up("src_p010_testsrc2");
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.lead = -70000;
    // The frame lasts about 100,000 cycles; the ring of three must not come round in that time.
    producer[0].vblank = 20000;
    start_stream(0, cfg);
    fork
      iso_monitor();
    join_none
    producer[0].start(2000);
    iso_wait_checked(0, 1, 200000, "frame with a lead of -70000");
    regs.apb.read(REG_EARLY_COUNT, early);
    kv_report::note($sformatf("EARLY_COUNT %0d, answers %0d", early, sb.answers));
    kv_report::check(early == 32'(sb.early_answers) && early > 0,
                     $sformatf("EARLY_COUNT %0d, model answers before the oldest entry %0d", early,
                               sb.early_answers));
    if (early > 0) isolation_cover.sample(10);
    expect_status(0, 1, 0, 0);
    iso_finish(4'b0001);
  endtask

  task automatic isolation_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "overrun_backpressure": test_overrun_backpressure();
      "reserve_handover": test_reserve_handover();
      "reserve_abort": test_reserve_abort();
      "reserve_never_fits": test_reserve_never_fits();
      "bulk_long_frame": test_bulk_long_frame();
      "footprint_roll6": test_footprint_roll6(0);
      "footprint_roll6_one_way": test_footprint_roll6(1);
      "commit_on_activate": test_commit_on_activate(1);
      "commit_on_activate_illegal": test_commit_on_activate(0);
      "commit_on_apply": test_commit_on_apply();
      "missing_sof": test_missing_sof();
      "early_query": test_early_query();
      default: found = 1'b0;
    endcase
  endtask
