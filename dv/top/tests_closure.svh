  // LOST SOF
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

  task automatic closure_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "lost_sof_random": test_lost_sof_random();
      default: found = 1'b0;
    endcase
  endtask
