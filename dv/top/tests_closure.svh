  // LOST SOF AND BACK-TO-BACK SOF
  bit [3:0] closure_hold_ids = 4'h0;  // streams whose read data is held back

  // Holds the read data of the streams in closure_hold_ids, all but a burst already on the bus.
  task automatic closure_hold_reads();
    forever begin
      @(negedge clk);
      for (int n = 0; n < NUM_STREAMS; n++)
        if (closure_hold_ids[n])
          for (int k = 0; k < mem.rq[n].size(); k++)
            if (!(k == 0 && mem.r_busy && mem.r_id == n)) mem.rq[n][k].due = longint'(mem.cycle) + 300;
    end
  endtask

  // Stream n reads source n on its SOF, without rolling-shutter correction so that the shared
  // mesh engine keeps up with both sources, and with no read or producer timeout.
  function automatic kv_stream_config closure_stream(int n);
    kv_stream_config cfg;
    cfg = (n == 0) ? iso_preview(8'h0F, 96, 32) : iso_bulk(1, 8'hF0, 64, 16);
    cfg.rs_en = 0;
    cfg.rd_timeout = 0;
    cfg.prod_timeout = 0;
    return cfg;
  endfunction

  // LOST SOF WITH READS IN FLIGHT
  // Four rounds, alternating between the sources, each with its own draw. A round holds back the
  // read data of the stream from a random row of its frame, loses the next SOF pulse of its
  // source, and lets the data go a random number of rows into the frame whose pulse was lost, so
  // lookups and reads are in flight while the row count falls and climbs again. The frame must
  // then complete from the buffer of its record, with no drop and no skipped event, and no read
  // may name a row above the released count of the frame being written.
  task automatic test_lost_sof_random();
    int lost[2];
    // As in missing_sof, a slower preview source and a long blank on the bulk source let the
    // bulk stream begin every frame at its SOF.
    iso_sources(128, 64, 3);
    producer[1].vblank = 16000;
    for (int n = 0; n < 2; n++) start_stream(n, closure_stream(n));
    fork
      iso_monitor();
      closure_hold_reads();
    join_none
    producer[0].start(2000);
    producer[1].start(2600);
    lost = '{0, 0};
    for (int n = 0; n < 2; n++) iso_wait_checked(n, 1, 80000, "first frame");

    for (int round = 0; round < 4; round++) begin
      int s, hold_row, release_row, frames_before, checked_before, ar_ready, ar_ready_before;
      s = round % 2;
      hold_row = $urandom_range(100, 380);
      release_row = ($urandom_range(0, 1) == 1) ? $urandom_range(0, 4) : $urandom_range(5, 60);
      // ARREADY held mostly low in half the rounds, so addresses wait in the read master
      ar_ready = ($urandom_range(0, 1) == 1) ? $urandom_range(3, 15) : mem.ar_ready_pct;
      kv_report::note($sformatf("round %0d: source %0d, reads held from row %0d, released %0d rows into the frame with the lost pulse, ARREADY %0d%%",
                                round, s, hold_row, release_row, ar_ready));
      // a frame that the stream begins within 100 rows of its SOF
      do begin
        frames_before = producer[s].frames.size();
        while (producer[s].frames.size() == frames_before) @(posedge clk);
        while ((sb.current[s] == null ||
                sb.current[s].record.sof_stamp != 64'(producer[s].frames[$].stamp)) &&
               producer[s].rows < 100)
          @(posedge clk);
      end while (sb.current[s] == null ||
                 sb.current[s].record.sof_stamp != 64'(producer[s].frames[$].stamp));
      frames_before = producer[s].frames.size();
      checked_before = sb.frames_checked[s];
      while (producer[s].rows < hold_row) @(posedge clk);
      closure_hold_ids[s] = 1'b1;
      ar_ready_before = mem.ar_ready_pct;
      mem.ar_ready_pct = ar_ready;
      producer[s].lose_sof = 1;
      while (producer[s].frames.size() == frames_before || producer[s].rows < release_row) @(posedge clk);
      kv_report::check(producer[s].frames[$].lost, "the SOF pulse of the round was not lost");
      if (producer[s].frames[$].lost) lost[s]++;
      kv_report::note($sformatf("round %0d: stream %0d frame %0d %s when its data was let go, %0d reads outstanding",
                                round, s, sb.current[s].record.frame_id,
                                sb.current[s].checked ? "written" : "in flight", mem.rq[s].size()));
      closure_hold_ids[s] = 1'b0;
      mem.ar_ready_pct = ar_ready_before;
      iso_wait_checked(s, checked_before + 1, 120000, "frame of the round");
    end

    // one more frame of each stream after the last round
    for (int n = 0; n < 2; n++) iso_wait_checked(n, sb.frames_checked[n] + 1, 120000, "frame after the rounds");
    producer[0].stop_at_end = 1;
    producer[1].stop_at_end = 1;
    while (producer[0].enabled || producer[1].enabled) @(posedge clk);
    repeat (20000) @(posedge clk);

    // No event is lost: every SOF that arrived began a frame, and every frame completed.
    for (int n = 0; n < 2; n++) begin
      int state, error, done, drops, skipped, clamped, pulses;
      regs.status(n, state, error, done, drops, skipped, clamped);
      pulses = 0;
      foreach (producer[n].frames[k]) if (!producer[n].frames[k].lost) pulses++;
      kv_report::note($sformatf("stream %0d: %0d SOF pulses, %0d lost, %0d begun, %0d done, %0d dropped, %0d skipped, last error %0d",
                                n, pulses, lost[n], sb.frames_begun[n], done, drops, skipped, error));
      kv_report::check(lost[n] == 2, $sformatf("source %0d lost %0d SOF pulses, expected 2", n, lost[n]));
      kv_report::check(drops == 0 && error == 0 && skipped == 0,
                       $sformatf("stream %0d: %0d dropped, %0d skipped, last error %0d, expected none",
                                 n, drops, skipped, error));
      kv_report::check(sb.frames_begun[n] == pulses && done == pulses && sb.frames_checked[n] == pulses,
                       $sformatf("stream %0d: %0d SOF pulses, %0d frames begun, %0d done, %0d checked",
                                 n, pulses, sb.frames_begun[n], done, sb.frames_checked[n]));
    end
    kv_report::check(sb.record_row_faults == 0,
                     $sformatf("%0d reads above the released count of the frame being written",
                               sb.record_row_faults));
    iso_finish(4'b0011);
  endtask

  // TWO SOFS IN CONSECUTIVE CYCLES
  // Source 0 sends the SOF pulses of two frames in consecutive cycles, then stalls for 60,000
  // cycles with no row of the second frame released. The first frame of the pair is complete
  // once the second pulse has arrived. Stream 0 takes frames by external trigger with a
  // trig_rows of 32, and its trigger a few cycles after the pair finds the frame being written
  // with no rows, so it takes the first frame of the pair. That frame must be written in full
  // during the stall, with no producer timeout (8,000 cycles) and nothing read before its rows
  // count as released, which for the first frame of the pair is the cycle of the second pulse.
  localparam int B2B_STALL = 60000;
  localparam int B2B_PROD_TIMEOUT = 8000;

  // The two pulses are driven from falling edges, so that the producer, which clears its pulse
  // at every rising edge, lets each stand for exactly one cycle.
  task automatic closure_sof_pair(output longint second_sof);
    kv_producer prod;
    kv_src_frame pair[2];
    prod = producer[0];
    prod.enabled = 0;
    for (int k = 0; k < 2; k++) begin
      @(negedge clk);
      pair[k] = new();
      pair[k].sof_cycle = prod.cycle + 1;
      pair[k].buffer = (prod.buffer + 1 + k) % prod.ring_count;
      pair[k].stamp = longint'(prod.vif.timebase) - prod.exposure;
      pair[k].release_cycle = new[prod.height];
      foreach (pair[k].release_cycle[r]) pair[k].release_cycle[r] = 0;
      pair[k].complete = 0;
      pair[k].lost = 0;
      prod.vif.sof[0] = 1'b1;
      prod.vif.sof_buf[0] = 2'(pair[k].buffer);
      prod.vif.sof_stamp[0] = 64'(pair[k].stamp);
      prod.vif.rows_released[0] = '0;
      prod.frames.push_back(pair[k]);
      kv_report::note($sformatf("cycle %0d source 0 SOF into buffer %0d (pulse %0d of the pair)",
                                pair[k].sof_cycle, pair[k].buffer, k));
    end
    // the first frame complete at the second pulse, the second one being written
    foreach (pair[0].release_cycle[r]) pair[0].release_cycle[r] = pair[1].sof_cycle;
    pair[0].complete = 1;
    prod.complete_buffer[pair[0].buffer] = 1;
    prod.complete_buffer[pair[1].buffer] = 0;
    prod.buffer = pair[1].buffer;
    prod.rows = 0;
    prod.writing = 1;
    prod.next_event = prod.cycle + prod.line_time;
    prod.stall(0, B2B_STALL);
    prod.enabled = 1;
    second_sof = pair[1].sof_cycle;
  endtask

  task automatic test_sof_back_to_back();
    kv_stream_config cfg;
    longint second_sof, resume;
    int begun;
    iso_sources(64, 64, 3);
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.rs_en = 0;
    cfg.ext_trigger = 1;
    cfg.trig_rows = 32;
    cfg.prod_timeout = B2B_PROD_TIMEOUT;
    start_stream(0, cfg);
    fork
      iso_monitor();
    join_none
    producer[0].start(2000);

    // an ordinary frame, taken while it is written
    while (producer[0].frames.size() < 1 || producer[0].rows < 64) @(posedge clk);
    triggers.start(0, 1 << 30, 1);
    iso_wait_checked(0, 1, 80000, "frame taken while written");

    // the pair in the vertical blank after the next frame, and a trigger just after it
    while (producer[0].frames.size() < 2 || producer[0].writing) @(posedge clk);
    begun = sb.frames_begun[0];
    closure_sof_pair(second_sof);
    resume = second_sof + B2B_STALL;
    triggers.start(0, 1 << 30, 5);
    iso_wait_begun(0, begun + 1, 1000, "frame on the trigger after the pair");
    kv_report::check(sb.current[0].record.src_buf == 2'(producer[0].frames[$-1].buffer) &&
                     sb.current[0].record.sof_stamp == 64'(producer[0].frames[$-1].stamp),
                     $sformatf("trigger after the pair took buffer %0d stamp %0d, the first frame of the pair is buffer %0d stamp %0d",
                               sb.current[0].record.src_buf, sb.current[0].record.sof_stamp,
                               producer[0].frames[$-1].buffer, producer[0].frames[$-1].stamp));
    while (sb.frames_checked[0] < begun + 1 && longint'(cycle) + 1 < resume && iso_drop_codes[0].size() == 0)
      @(posedge clk);
    kv_report::note($sformatf("second pulse in cycle %0d, frame began in cycle %0d, %s in cycle %0d, rows of the second frame resume in cycle %0d",
                              second_sof, sb.current[0].start_cycle,
                              sb.current[0].checked ? "written" : iso_drop_codes[0].size() > 0 ? "dropped" : "not written",
                              cycle, resume));
    kv_report::check(sb.current[0].checked && producer[0].rows == 0,
                     "first frame of the pair not written in full before the producer resumed");
    kv_report::check(iso_drop_codes[0].size() == 0,
                     $sformatf("stream 0 dropped the first frame of the pair with code %0d",
                               iso_drop_codes[0].size() > 0 ? iso_drop_codes[0][0] : 0));

    // a frame of the second frame of the pair once its rows come
    while (producer[0].rows < 64) @(posedge clk);
    triggers.start(0, 1 << 30, 1);
    iso_wait_checked(0, begun + 2, 80000, "second frame of the pair");
    expect_status(0, begun + 2, 0, 0);
    kv_report::check(sb.record_row_faults == 0,
                     $sformatf("%0d reads above the released count of the frame being written",
                               sb.record_row_faults));
    iso_finish(4'b0001);
  endtask

  task automatic closure_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "lost_sof_random": test_lost_sof_random();
      "sof_back_to_back": test_sof_back_to_back();
      default: found = 1'b0;
    endcase
  endtask
