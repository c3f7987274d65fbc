// Directed and random tests of the scheduler testbench, included in tb_sched.

  // Waits for a posedge at which the producer of source s raises its SOF.
  task automatic wait_sof_edge(input int s);
    do @(posedge clk); while (!(prod_on[s] && prod_in_gap[s] && prod_count[s] >= prod_gap[s]));
  endtask

  task automatic wait_rows(input int s, input int rows);
    do @(posedge clk); while (!(int'(rows_released[s]) >= rows && !sof[s]));
  endtask

  task automatic run_producer(input int s, input int lines, input int height, input int gap,
                              input int ring);
    line_cycles[s] = lines;
    prod_height[s] = height;
    prod_gap[s] = gap;
    prod_ring[s] = ring;
    prod_on[s] = 1;
  endtask

  task automatic check_counts(input int n, input int done, input int dropped, input string what);
    check(ev_done[n] == done, $sformatf("%s: stream %0d done %0d, expected %0d", what, n, ev_done[n], done));
    check(ev_dropped[n] == dropped, $sformatf("%s: stream %0d dropped %0d, expected %0d", what, n, ev_dropped[n], dropped));
  endtask

  task automatic check_skips(input int n);
    check(ev_skipped[n] == exp_skips[n], $sformatf("stream %0d: %0d skipped frames, model %0d", n, ev_skipped[n], exp_skips[n]));
  endtask

  // BASIC FRAMES
  task automatic test_basic();
    stream_cfg_t cfg;
    run_producer(0, 2, 512, 200, 3);
    shadow_src[0] = default_src(0);
    cfg = default_stream(0);
    start_stream(0, cfg);
    wait_done(0, 4, 20000);
    check_counts(0, ev_done[0], 0, "basic");
    check(ev_taken[0] >= 4, "basic: frames begun");

    // a new bank takes effect at the next frame
    cfg.out_w = 512;
    cfg.out_h = 288;
    cfg.dst_count = 2;
    start_stream(0, cfg);
    wait_done(0, 3, 20000);
    check(act_cfg[0].out_w == 512 && act_cfg[0].out_h == 288, "basic: new bank not applied");
    wait_cycles(50);
    check_skips(0);
    check(ev_dropped[0] == 0, "basic: no drop expected");
  endtask

  // EXTERNAL TRIGGER
  task automatic test_trigger();
    stream_cfg_t cfg;
    run_producer(0, 4, 512, 100, 3);
    cfg = default_stream(0);
    cfg.trigger = TRIG_EXT;
    cfg.trig_rows = 200;
    start_stream(0, cfg);

    // no source frame yet: the trigger is skipped
    wait_cycles(20);
    pulse_trigger(0);
    wait_cycles(20);
    check(ev_skipped[0] == 1 && ev_taken[0] == 0, "trigger: a trigger with no frame is skipped");

    // first frame, too few rows and no complete frame: skipped
    wait_rows(0, 50);
    pulse_trigger(0);
    wait_cycles(20);
    check(ev_skipped[0] == 2 && ev_taken[0] == 0, "trigger: early trigger without a complete frame is skipped");

    // enough rows: the frame being written
    wait_rows(0, 250);
    pulse_trigger(0);
    wait_done(0, 1, 5000);

    // next frame, early: the last complete frame
    wait_sof_edge(0);
    wait_rows(0, 20);
    pulse_trigger(0);
    wait_done(0, 1, 5000);

    // trigger in the SOF cycle: the frame that has just completed
    wait_sof_edge(0);
    trigger[0] <= 1'b1;
    @(posedge clk);
    trigger[0] <= 1'b0;
    wait_done(0, 1, 5000);

    // with trig_rows zero the trigger in the SOF cycle takes the new frame
    cfg.trig_rows = 0;
    start_stream(0, cfg);
    wait_rows(0, 100);
    pulse_trigger(0);
    wait_done(0, 1, 5000);
    wait_sof_edge(0);
    trigger[0] <= 1'b1;
    @(posedge clk);
    trigger[0] <= 1'b0;
    wait_done(0, 1, 5000);

    // triggers at several phases of a frame
    cfg.trig_rows = 300;
    start_stream(0, cfg);
    for (int phase = 0; phase < 6; phase++) begin
      wait_rows(0, 40 + 90 * phase);
      pulse_trigger(0);
      wait_done(0, 1, 8000);
    end
    wait_cycles(20);
    check_skips(0);
    check(ev_dropped[0] == 0, "trigger: no drop expected");
  endtask

  // SKIPPED FRAMES
  task automatic test_skip();
    stream_cfg_t cfg;
    // a frame outlasts a source frame but not the ring of four buffers
    run_producer(0, 1, 300, 40, 4);
    exec_time_max = 45;
    cfg = default_stream(0);
    start_stream(0, cfg);
    wait_done(0, 3, 40000);
    check(ev_skipped[0] > 0, "skip: a slow stream must skip source frames");

    // external triggers in bursts while a frame runs
    exec_time_max = 10;
    cfg.trigger = TRIG_EXT;
    cfg.trig_rows = 0;
    start_stream(0, cfg);
    for (int i = 0; i < 12; i++) begin
      wait_cycles($urandom_range(30, 400));
      pulse_trigger(0);
    end
    wait_cycles(6000);
    check_skips(0);
    check(ev_dropped[0] == 0, $sformatf("skip: no drop expected, last error %0d", last_error[0]));
  endtask

  // DEFICIT ROUND ROBIN
  task automatic test_drr();
    stream_cfg_t cfg;
    int total;
    run_producer(0, 1, 256, 4000, 3);
    walk_max = 0;
    fill_max = 0;
    exec_time_max = 0;
    exec_ready_pct = 70;
    arb_check_on = 1;
    for (int n = 0; n < NS; n++) begin
      cfg = default_stream(n);
      cfg.weight = 8'(n + 1);
      shadow_stream[n] = cfg;
    end
    commit(4'b1111);
    wait_done(3, 2, 30000);
    total = 0;
    foreach (issued_count[n]) total += issued_count[n];
    check(total > 100, "drr: too few issues");
    // while all four were backlogged each round gives n + 1 blocks to stream n
    begin
      int run_length[NS];
      int last = -1;
      int run = 0;
      int wrong = 0;
      for (int i = 0; i < 40 && i < issue_order.size(); i++) begin
        if (issue_order[i] == last) begin
          run++;
        end else begin
          if (last >= 0 && i > 12 && run > last + 1) wrong++;
          last = issue_order[i];
          run = 1;
        end
      end
      check(wrong == 0, "drr: a stream got more than its quantum in a row");
    end
    arb_check_on = 0;
  endtask

  // PREVIEW PRIORITY WITH TOKENS
  task automatic test_preview();
    stream_cfg_t cfg;
    int preview_issues;
    run_producer(0, 1, 256, 4000, 3);
    walk_max = 2;
    fill_max = 3;
    exec_time_max = 2;
    exec_ready_pct = 60;
    arb_check_on = 1;
    cfg = default_stream(0);
    cfg.cls = CLASS_PREVIEW;
    cfg.weight = 1;
    cfg.bucket_depth = 3;
    cfg.bucket_period = 30;
    shadow_stream[0] = cfg;
    for (int n = 1; n < 3; n++) begin
      cfg = default_stream(n);
      cfg.weight = 4;
      shadow_stream[n] = cfg;
    end
    commit(4'b0111);
    wait_done(0, 2, 30000);
    wait_done(1, 1, 30000);
    preview_issues = issued_count[0];
    check(preview_issues > 0, "preview: preview stream issued nothing");

    // a second PREVIEW stream shares the priority step
    cfg = default_stream(3);
    cfg.cls = CLASS_PREVIEW;
    cfg.bucket_depth = 1;
    cfg.bucket_period = 12;
    cfg.weight = 2;
    start_stream(3, cfg);
    wait_done(3, 2, 30000);
    arb_check_on = 0;
  endtask

  // DROP CAUSES
  task automatic test_drop(input string cause);
    stream_cfg_t cfg;
    int done_before;
    int witness_before;
    run_producer(0, 2, 512, 200, 3);
    run_producer(1, 3, 300, 150, 3);
    exec_time_max = 12;
    cfg = default_stream(0);
    if (cause == "prod_timeout") cfg.prod_timeout = 24'd50;
    shadow_stream[0] = cfg;
    // the witness stream reads the other source
    cfg = default_stream(1);
    cfg.source = 1'b1;
    shadow_stream[1] = cfg;
    commit(4'b0011);
    wait_done(0, 1, 20000);

    // inject in the middle of the next frame
    do @(posedge clk); while (!(tb_run[0] && ret_idx[0] > 6));
    witness_before = ev_dropped[1];
    done_before = ev_done[0];
    rd_hold[0] = 1;
    case (cause)
      "rd_resp": begin expected_error[0] = ERR_RD_RESP; pulse_rd_error(0, ERR_RD_RESP); end
      "rd_timeout": begin expected_error[0] = ERR_RD_TIMEOUT; pulse_rd_error(0, ERR_RD_TIMEOUT); end
      "rd_firewall": begin expected_error[0] = ERR_RD_FIREWALL; pulse_rd_error(0, ERR_RD_FIREWALL); end
      "wr_resp": begin expected_error[0] = ERR_WR_RESP; pulse_wr_error(0, ERR_WR_RESP); end
      "wr_firewall": begin expected_error[0] = ERR_WR_FIREWALL; pulse_wr_error(0, ERR_WR_FIREWALL); end
      "exec_miss": begin expected_error[0] = ERR_EXEC_MISS; pulse_ex_miss(0); end
      "footprint": begin
        // a footprint error of a stream with no frame running changes nothing
        pulse_fp_err(3);
        wait_cycles(4);
        check(!tb_drain[0] && stream_state[3] == STATE_IDLE && ev_dropped[3] == 0,
              "footprint: an error of an idle stream had an effect");
        expected_error[0] = ERR_FOOTPRINT;
        pulse_fp_err(0);
      end
      "abort": begin expected_error[0] = ERR_ABORT; abort(0); end
      "prod_timeout": begin
        expected_error[0] = ERR_PROD_TIMEOUT;
        // the drop pulses two cycles after the 50th cycle in a row in which the
        // wait is high and o_rows_avail equals its value of the cycle before;
        // the watcher starts a cycle early so that it has the value before
        fork
          begin
            int run = 0;
            int prev_rows = -1;
            int edge_count = 0;
            int expect_at = -1;
            while (edge_count < 5000) begin
              @(posedge clk);
              edge_count++;
              if (stream_drop[0]) begin
                check(edge_count == expect_at, $sformatf("prod_timeout: drop %0d cycles after the wait began, expected %0d", edge_count, expect_at));
                break;
              end
              run = (row_wait[0] && int'(rows_avail[0]) == prev_rows) ? run + 1 : 0;
              prev_rows = int'(rows_avail[0]);
              if (run == 50 && expect_at < 0) expect_at = edge_count + 2;
            end
            check(expect_at > 0, "prod_timeout: the wait never reached the limit");
          end
        join_none
        @(posedge clk);
        row_wait[0] <= 1'b1;
        // the producer stops releasing rows until the timeout has struck
        prod_on[0] = 0;
      end
      "overrun": begin
        expected_error[0] = ERR_OVERRUN;
        queue_check_on = 0;
        prod_on[0] = 0;
        pulse_sof(0, int'(frame[0].src_buf));
      end
      "two": begin
        // two causes in one cycle report the smaller code
        expected_error[0] = ERR_RD_TIMEOUT;
        fork
          pulse_rd_error(0, ERR_RD_TIMEOUT);
          pulse_wr_error(0, ERR_WR_RESP);
          pulse_ex_miss(0);
        join
      end
      default: begin
        check(0, $sformatf("unknown cause %s", cause));
      end
    endcase
    do @(posedge clk); while (!tb_drain[0] && cyc < watchdog);
    row_wait[0] <= 1'b0;
    check(stream_state[0] == STATE_DRAINING, "drop: stream not draining after the drop");

    // nothing is dispatched or issued while draining, and the drain waits for reads
    begin
      int disp_at_drop = disp_seq[0];
      int iss_at_drop = issued_count[0];
      wait_cycles(300);
      check(disp_seq[0] == disp_at_drop && issued_count[0] == iss_at_drop, "drop: blocks dispatched or issued while draining");
      check(stream_state[0] == STATE_DRAINING, "drop: drain ended with a read outstanding");
      check(ev_dropped[0] == 0 || last_error[0] != expected_error[0], "drop: dropped before the reads completed");
    end
    rd_hold[0] = 0;
    wait_cycles(DRAIN_MIN + 20);
    check(ev_dropped[0] == 1, "drop: frame_dropped not reported after the drain");
    check(last_error[0] == err_e'(expected_error[0]), $sformatf("drop: last error %0d, expected %0d", last_error[0], expected_error[0]));

    // the other stream is unaffected
    check(ev_dropped[1] == witness_before, "drop: the other stream dropped a frame");
    if (cause == "overrun" || cause == "prod_timeout") begin
      prod_on[0] = 1;
    end
    wait_done(1, 2, 20000);
    if (cause == "abort") begin
      wait_cycles(3000);
      check(ev_done[0] == done_before, "abort: the stream ran a frame after the abort");
      check(stream_state[0] == STATE_IDLE, "abort: stream not idle");
      check(!act_cfg[0].enable, "abort: enable not cleared");
    end else begin
      wait_done(0, 1, 20000);
    end
  endtask

  // DRAIN THAT NEVER ENDS
  task automatic test_drain_stuck();
    run_producer(0, 2, 512, 200, 3);
    exec_time_max = 10;
    shadow_stream[0] = default_stream(0);
    shadow_stream[1] = default_stream(1);
    commit(4'b0011);
    do @(posedge clk); while (!(tb_run[0] && ret_idx[0] > 4));
    wr_hold[0] = 1;
    expected_error[0] = ERR_WR_RESP;
    pulse_wr_error(0, ERR_WR_RESP);
    wait_done(1, 4, 20000);
    check(stream_state[0] == STATE_DRAINING, "drain: stream must stay draining");
    check(ev_dropped[0] == 0, "drain: dropped reported with a write outstanding");
    wr_hold[0] = 0;
    wait_cycles(DRAIN_MIN + 10);
    check(ev_dropped[0] == 1 && last_error[0] == ERR_WR_RESP, "drain: drop not reported once the writes ended");
    wait_done(0, 1, 20000);
  endtask

  // ABORT WITH READS IN FLIGHT
  task automatic test_abort_inflight();
    stream_cfg_t cfg;
    run_producer(0, 2, 512, 200, 3);
    exec_time_max = 10;
    fill_max = 40;
    cfg = default_stream(0);
    start_stream(0, cfg);
    do @(posedge clk); while (!(tb_run[0] && mshr_busy[0] && ret_idx[0] > 2));
    mshr_hold[0] = 1;
    expected_error[0] = ERR_ABORT;
    abort(0);
    wait_cycles(6);
    check(tb_drain[0], "abort: no drop");
    wait_cycles(500);
    check(stream_state[0] == STATE_DRAINING && ev_dropped[0] == 0, "abort: drain ended with MSHRs held");
    mshr_hold[0] = 0;
    wait_state(0, STATE_IDLE, 1000);
    check(ev_dropped[0] == 1 && last_error[0] == ERR_ABORT, "abort: ERR_ABORT not reported");
    begin
      int taken = ev_taken[0];
      wait_cycles(3000);
      check(ev_taken[0] == taken, "abort: a frame began after the abort");
    end
    // a new commit brings the stream back
    start_stream(0, cfg);
    wait_done(0, 2, 20000);
  endtask

  // CONFIGURATION CHECK
  function automatic stream_cfg_t mutate(input stream_cfg_t base, input int kind);
    stream_cfg_t b = base;
    case (kind)
      0: b.out_w = 13'(254);
      1: b.out_w = 13'(258);
      2: b.out_w = 13'(256 + 4 * $urandom_range(0, 60));
      3: b.out_h = 13'(255);
      4: b.out_h = 13'(254);
      5: b.out_h = 13'(256 + 2 * $urandom_range(0, 60));
      6: b.scale_x = 18'h03fff;
      7: b.scale_x = 18'h04000;
      8: b.scale_y = 18'h20001;
      9: begin b.scale_y = 18'h08000; end
      10: b.crop_x = 24'(16 * 256);  // left edge exactly at the margin
      11: b.crop_x = 24'(16 * 256 - 1);
      12: b.crop_y = 24'(16 * 256 - 1);
      13: b.crop_x = 24'((1024 - 16 - 256) * 256);  // right edge exactly at the width
      14: b.crop_x = 24'((1024 - 16 - 256) * 256 + 1);
      15: b.crop_y = 24'((512 - 16 - 256) * 256 + 1);
      16: b.way_mask = 8'b0000_0001;
      17: b.way_mask = 8'b0000_0011;
      18: b.mshr_reserve = b.mshr_quota + 1;
      19: b.mshr_quota = 0;
      20: b.mshr_quota = 8'd129;
      21: b.rd_win_hi = b.rd_win_lo;
      22: b.wr_win_hi = b.wr_win_lo;
      23: b.dst_base = b.dst_base + 40'h80;
      24: b.dst_pitch = 16'd256;
      25: b.dst_pitch = 16'd200;
      26: b.dst_count = 0;
      27: b.dst_count = 5;
      28: b.weight = 0;
      29: begin b.cls = CLASS_PREVIEW; b.bucket_depth = 0; end
      30: begin b.cls = CLASS_PREVIEW; b.bucket_depth = 17; end
      31: begin b.cls = CLASS_PREVIEW; b.bucket_period = 0; end
      32: begin b.cls = CLASS_PREVIEW; b.bucket_depth = 16; end
      33: begin b.scale_x = 18'h20000; b.way_mask = 8'h0f; b.crop_x = 24'(16 * 256); end
      36: begin b.scale_y = 18'h20000; b.way_mask = 8'h0f; b.crop_y = 24'(0); b.margin_y = 16'd0; end
      37: begin b.scale_y = 18'h20000; b.way_mask = 8'h03; b.crop_y = 24'(0); b.margin_y = 16'd0; end
      38: begin b.scale_x = 18'h20000; b.way_mask = 8'h0f; b.crop_x = 24'(16 * 256 + 1); end
      34: b.dst_chroma_offset = 32'h100;
      35: b.dst_stride = 32'h1080;
      default: begin
        b.out_w = 13'(4 * $urandom_range(60, 300));
        b.out_h = 13'(2 * $urandom_range(120, 300));
        b.scale_x = 18'($urandom_range(18'h03000, 18'h21000));
        b.scale_y = 18'($urandom_range(18'h03000, 18'h21000));
        b.crop_x = 24'($urandom_range(0, 300 * 256));
        b.crop_y = 24'($urandom_range(0, 200 * 256));
        b.margin_x = 16'($urandom_range(0, 40));
        b.margin_y = 16'($urandom_range(0, 40));
        b.way_mask = 8'($urandom_range(1, 255));
      end
    endcase
    return b;
  endfunction

  task automatic test_config();
    stream_cfg_t cfg;
    stream_cfg_t previous_active;
    int kinds = 39 + 40;
    int legal_count = 0;
    int illegal_count = 0;
    queue_check_on = 0;
    check_mesh_on = 1;
    run_producer(0, 1, 512, 60, 3);
    exec_time_max = 0;
    shadow_src[0] = default_src(0);
    for (int k = 0; k < kinds; k++) begin
      bit legal;
      int taken;
      int dropped;
      cfg = mutate(default_stream(0), k);
      cfg.enable = 1'b1;
      legal = bank_legal(cfg, src_act[0].width == 0 ? shadow_src[0] : src_act[0]);
      previous_active = act_cfg[0];
      taken = ev_taken[0];
      dropped = ev_dropped[0];
      start_stream(0, cfg);
      begin
        int waited = 0;
        while (ev_taken[0] == taken && ev_dropped[0] == dropped && waited < 6000) begin
          @(posedge clk);
          waited++;
        end
      end
      if (legal) begin
        legal_count++;
        check(ev_taken[0] == taken + 1 && ev_dropped[0] == dropped, $sformatf("config kind %0d: legal bank not applied", k));
        check(act_cfg[0] == cfg, $sformatf("config kind %0d: active bank differs from the commit", k));
        // stop the frame so the next bank starts from idle
        expected_error[0] = ERR_ABORT;
        abort(0);
        wait_state(0, STATE_IDLE, 40000);
        expected_error[0] = -1;
      end else begin
        illegal_count++;
        check(ev_dropped[0] == dropped + 1 && last_error[0] == ERR_CONFIG && ev_taken[0] == taken,
              $sformatf("config kind %0d: illegal bank not refused", k));
        check(act_cfg[0] == previous_active, $sformatf("config kind %0d: refused bank became active", k));
        // the stream ignores events until a new commit
        begin
          int d = ev_dropped[0];
          int t = ev_taken[0];
          wait_cycles(1500);
          check(ev_dropped[0] == d && ev_taken[0] == t, $sformatf("config kind %0d: stream not blocked after ERR_CONFIG", k));
        end
      end
    end
    check(legal_count > 5 && illegal_count > 20, $sformatf("config: %0d legal and %0d illegal banks", legal_count, illegal_count));
  endtask

  // WAY AND RESERVE HANDOVER
  task automatic test_handover();
    stream_cfg_t one;
    stream_cfg_t two;
    int dropped;
    run_producer(0, 1, 512, 100, 3);
    run_producer(1, 2, 300, 100, 3);
    exec_time_max = 3;
    one = default_stream(1);
    one.way_mask = 8'h3f;
    one.mshr_reserve = 100;
    one.mshr_quota = 120;
    two = default_stream(2);
    two.way_mask = 8'hc0;
    two.mshr_reserve = 20;
    two.source = 1'b1;
    shadow_stream[1] = one;
    shadow_stream[2] = two;
    commit(4'b0110);
    wait_done(1, 2, 20000);
    wait_done(2, 2, 20000);

    // one commit swaps both while they run at different phases
    one.way_mask = 8'hfc;
    one.mshr_reserve = 20;
    two.way_mask = 8'h03;
    two.mshr_reserve = 100;
    two.mshr_quota = 110;
    shadow_stream[1] = one;
    shadow_stream[2] = two;
    commit(4'b0110);
    wait_done(1, 2, 20000);
    wait_done(2, 2, 20000);
    check(act_cfg[1].way_mask == 8'hfc && act_cfg[2].way_mask == 8'h03, "handover: new masks not active");
    check(ev_dropped[1] == 0 && ev_dropped[2] == 0, "handover: a frame was dropped");

    // and back in two commits: the first alone meets the ways that stream 2
    // keeps, so it is refused, and it runs once stream 2 has moved
    queue_check_on = 0;
    one.way_mask = 8'h0f;
    two.way_mask = 8'hf0;
    dropped = ev_dropped[1];
    start_stream(1, one);
    wait_outcome(1, 20000);
    check(ev_dropped[1] == dropped + 1 && last_error[1] == ERR_CONFIG,
          "handover: mask over the ways of a running stream not refused");
    start_stream(2, two);
    wait_done(2, 2, 20000);
    start_stream(1, one);
    wait_done(1, 2, 20000);
    check(act_cfg[1].way_mask == 8'h0f && act_cfg[2].way_mask == 8'hf0, "handover: second swap not active");
    check(ev_dropped[1] == dropped + 1 && ev_dropped[2] == 0, "handover: a frame was dropped in the second swap");
  endtask

  // OVERLAPPING WAY MASKS
  // Streams a and b on sources 0 and 1 each run one frame from idle on ways
  // mask_a and mask_b, and stay idle. The delay from the SOF to o_frame_start
  // of a stream that begins from idle is returned.
  task automatic ways_pair(input int a, input int b, input logic [7:0] mask_a,
                           input logic [7:0] mask_b, output longint delay,
                           output stream_cfg_t cfg_a, output stream_cfg_t cfg_b);
    queue_check_on = 0;
    exec_time_max = 2;
    cfg_a = default_stream(a);
    cfg_a.source = 1'b0;
    cfg_a.way_mask = mask_a;
    cfg_b = default_stream(b);
    cfg_b.source = 1'b1;
    cfg_b.way_mask = mask_b;
    shadow_stream[a] = cfg_a;
    shadow_stream[b] = cfg_b;
    commit(NS'((1 << a) | (1 << b)));
    pulse_sof(0, 0);
    wait_done(a, 1, 20000);
    delay = start_cycle[a] - src_frames[0][$].sof_cycle;
    pulse_sof(1, 0);
    wait_done(b, 1, 20000);
    check(start_cycle[b] - src_frames[1][$].sof_cycle == delay,
          $sformatf("ways: stream %0d began %0d cycles after its SOF, stream %0d %0d", b,
                    start_cycle[b] - src_frames[1][$].sof_cycle, a, delay));
    wait_state(a, STATE_IDLE, 2000);
    wait_state(b, STATE_IDLE, 2000);
    check(ev_dropped[a] == 0 && ev_dropped[b] == 0, "ways: a first frame was dropped");
  endtask

  // Both SOFs in one cycle.
  task automatic pulse_sof_both(input int buf_idx);
    manual_sof[0] <= 1'b1;
    manual_sof[1] <= 1'b1;
    manual_buf[0] <= BUF_IDX_W'(buf_idx);
    manual_buf[1] <= BUF_IDX_W'(buf_idx);
    @(posedge clk);
    manual_sof[0] <= 1'b0;
    manual_sof[1] <= 1'b0;
  endtask

  // Waits until stream n begins a frame or reports a drop, at most limit cycles.
  task automatic wait_outcome(input int n, input int limit);
    int taken = ev_taken[n];
    int dropped = ev_dropped[n];
    int waited = 0;
    while (ev_taken[n] == taken && ev_dropped[n] == dropped && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Streams 0 and 1 idle on 0x0F and 0xF0, and one commit gives them 0x3F and
  // 0xFC, so each new mask meets the way claim of the other stream. The stream
  // whose handover comes first is refused, stream 0 when both come in one cycle.
  task automatic test_ways_cross(input string kind);
    stream_cfg_t zero;
    stream_cfg_t one;
    stream_cfg_t again;
    longint delay;
    int refused;
    int begins;
    int taken[NS];
    int dropped[NS];
    ways_pair(0, 1, 8'h0f, 8'hf0, delay, zero, one);
    zero.way_mask = 8'h3f;
    one.way_mask = 8'hfc;
    shadow_stream[0] = zero;
    shadow_stream[1] = one;
    commit(4'b0011);
    for (int n = 0; n < NS; n++) begin
      taken[n] = ev_taken[n];
      dropped[n] = ev_dropped[n];
    end
    refused = (kind == "first1") ? 1 : 0;
    begins = 1 - refused;
    case (kind)
      "first0": begin
        pulse_sof(0, 1);
        wait_cycles(100);
        pulse_sof(1, 1);
      end
      "first1": begin
        pulse_sof(1, 1);
        wait_cycles(100);
        pulse_sof(0, 1);
      end
      default: pulse_sof_both(1);
    endcase
    wait_outcome(begins, 20000);
    wait_cycles(4);

    check(ev_dropped[refused] == dropped[refused] + 1 && last_error[refused] == ERR_CONFIG
          && ev_taken[refused] == taken[refused],
          $sformatf("ways %s: stream %0d not refused with ERR_CONFIG (%0d drops, error %0d, %0d begun)",
                    kind, refused, ev_dropped[refused] - dropped[refused], last_error[refused],
                    ev_taken[refused] - taken[refused]));
    check(drop_event_cycle[refused] - src_frames[refused][$].sof_cycle == 8,
          $sformatf("ways %s: refusal %0d cycles after the SOF, expected 8", kind,
                    drop_event_cycle[refused] - src_frames[refused][$].sof_cycle));
    check(ev_taken[begins] == taken[begins] + 1 && ev_dropped[begins] == dropped[begins],
          $sformatf("ways %s: stream %0d did not begin", kind, begins));
    check(start_cycle[begins] - src_frames[begins][$].sof_cycle == delay + ((kind == "same") ? 1 : 0),
          $sformatf("ways %s: stream %0d began %0d cycles after its SOF, expected %0d", kind, begins,
                    start_cycle[begins] - src_frames[begins][$].sof_cycle,
                    delay + ((kind == "same") ? 1 : 0)));
    check(u_dut.held_ways[refused] == '0,
          $sformatf("ways %s: refused stream still holds ways %02h", kind, u_dut.held_ways[refused]));
    wait_done(begins, 1, 20000);
    check(act_cfg[0].way_mask == ((refused == 0) ? 8'h0f : 8'h3f)
          && act_cfg[1].way_mask == ((refused == 1) ? 8'hf0 : 8'hfc),
          $sformatf("ways %s: active masks %02h and %02h", kind, act_cfg[0].way_mask, act_cfg[1].way_mask));

    // The refused stream ignores its SOFs until a new commit, and nobody waits.
    pulse_sof(0, 2);
    pulse_sof(1, 2);
    wait_done(begins, 1, 20000);
    wait_cycles(2000);
    check(ev_taken[refused] == taken[refused] && ev_dropped[refused] == dropped[refused] + 1
          && stream_state[refused] == STATE_IDLE,
          $sformatf("ways %s: refused stream not blocked", kind));
    check(stream_state[begins] == STATE_IDLE, $sformatf("ways %s: stream %0d still busy", kind, begins));

    // Committed again with its old mask, the refused stream holds none of it and
    // claims nothing, so the stream that runs on is not refused and it is.
    again = (refused == 0) ? zero : one;
    again.way_mask = (refused == 0) ? 8'h0f : 8'hf0;
    dropped[begins] = ev_dropped[begins];
    taken[begins] = ev_taken[begins];
    dropped[refused] = ev_dropped[refused];
    start_stream(refused, again);
    pulse_sof(begins, 0);
    wait_done(begins, 1, 20000);
    pulse_sof(refused, 0);
    wait_outcome(refused, 20000);
    check(ev_dropped[refused] == dropped[refused] + 1 && last_error[refused] == ERR_CONFIG,
          $sformatf("ways %s: old mask over held ways not refused", kind));
    pulse_sof(begins, 1);
    wait_done(begins, 1, 20000);
    check(ev_dropped[begins] == dropped[begins] && ev_taken[begins] == taken[begins] + 2,
          $sformatf("ways %s: running stream refused for the claim of a blocked one", kind));

    // A mask off the other stream's ways runs.
    again.way_mask = (refused == 0) ? 8'h03 : 8'hc0;
    start_stream(refused, again);
    pulse_sof(refused, 1);
    wait_done(refused, 1, 20000);
    check(act_cfg[refused].way_mask == again.way_mask && ev_dropped[refused] == dropped[refused] + 1,
          $sformatf("ways %s: free mask not applied", kind));
  endtask

  // Only stream 1 is committed, with 0x3C, while idle stream 0 keeps 0x0F.
  task automatic test_ways_kept();
    stream_cfg_t zero;
    stream_cfg_t one;
    longint delay;
    int dropped;
    int taken;
    ways_pair(0, 1, 8'h0f, 8'hf0, delay, zero, one);
    one.way_mask = 8'h3c;
    dropped = ev_dropped[1];
    taken = ev_taken[1];
    start_stream(1, one);
    pulse_sof(1, 1);
    wait_outcome(1, 20000);
    wait_cycles(4);
    check(ev_dropped[1] == dropped + 1 && last_error[1] == ERR_CONFIG && ev_taken[1] == taken,
          "ways kept: mask over the ways of an idle stream not refused");
    check(drop_event_cycle[1] - src_frames[1][$].sof_cycle == 8,
          $sformatf("ways kept: refusal %0d cycles after the SOF, expected 8",
                    drop_event_cycle[1] - src_frames[1][$].sof_cycle));
    check(act_cfg[1].way_mask == 8'hf0 && stream_state[1] == STATE_IDLE && stream_state[0] == STATE_IDLE,
          "ways kept: refused bank applied or a stream busy");
    check(u_dut.held_ways[1] == '0 && u_dut.held_ways[0] == 8'h0f,
          $sformatf("ways kept: held ways %02h and %02h", u_dut.held_ways[0], u_dut.held_ways[1]));
    check(ev_dropped[0] == 0 && ev_taken[0] == 1, "ways kept: idle stream 0 changed");

    // Once stream 0 has a pending bank without ways 2 and 3 it gives them up at
    // once, although it stays idle, and stream 1 begins on its next commit.
    zero.way_mask = 8'h03;
    start_stream(0, zero);
    wait_cycles(2);
    check(u_dut.held_ways[0] == 8'h03,
          $sformatf("ways kept: idle stream with a pending bank holds %02h", u_dut.held_ways[0]));
    start_stream(1, one);
    pulse_sof(1, 2);
    wait_done(1, 1, 20000);
    check(start_cycle[1] - src_frames[1][$].sof_cycle == delay && act_cfg[1].way_mask == 8'h3c,
          $sformatf("ways kept: stream 1 began %0d cycles after its SOF on %02h, expected %0d on 3c",
                    start_cycle[1] - src_frames[1][$].sof_cycle, act_cfg[1].way_mask, delay));
    check(ev_dropped[1] == dropped + 1 && ev_dropped[0] == 0, "ways kept: a frame was dropped");
  endtask

  // The example of Frames, Ways and MSHR reserves: stream 1 on 0x3F and stream 2
  // on 0xC0 get 0xFC and 0x03 in one commit. Neither is refused. A stream whose
  // handover comes while the other runs its frame waits for that frame only.
  task automatic test_ways_example(input string kind);
    stream_cfg_t one;
    stream_cfg_t two;
    longint delay;
    longint done_at;
    int first;
    int second;
    int taken;
    ways_pair(1, 2, 8'h3f, 8'hc0, delay, one, two);
    one.way_mask = 8'hfc;
    two.way_mask = 8'h03;
    first = (kind == "wait2") ? 1 : 2;
    second = 3 - first;
    if (kind == "idle") begin
      shadow_stream[1] = one;
      shadow_stream[2] = two;
      commit(4'b0110);
      pulse_sof(0, 1);
      wait_done(1, 1, 20000);
      check(start_cycle[1] - src_frames[0][$].sof_cycle == delay, "ways example: stream 1 waited");
      pulse_sof(1, 1);
      wait_done(2, 1, 20000);
      check(start_cycle[2] - src_frames[1][$].sof_cycle == delay, "ways example: stream 2 waited");
    end else begin
      // the first stream begins on its old mask, and the commit lands in its frame
      pulse_sof(first - 1, 1);
      do @(posedge clk); while (!tb_run[first]);
      shadow_stream[1] = one;
      shadow_stream[2] = two;
      commit(4'b0110);
      taken = ev_taken[second];
      pulse_sof(second - 1, 1);
      done_at = -1;
      while (ev_taken[second] == taken && cyc < src_frames[second - 1][$].sof_cycle + 20000) begin
        @(posedge clk);
        if (ev_done[first] > 1 && done_at < 0) done_at = cyc;
      end
      check(done_at > src_frames[second - 1][$].sof_cycle + delay,
            $sformatf("ways example %s: stream %0d ended its frame before the other could wait", kind, first));
      check(ev_taken[second] == taken + 1 && start_cycle[second] > done_at && start_cycle[second] < done_at + 20,
            $sformatf("ways example %s: stream %0d began at %0d, the frame it waited for ended at %0d",
                      kind, second, start_cycle[second], done_at));
      pulse_sof(first - 1, 2);
      wait_done(first, 1, 20000);
      check(start_cycle[first] - src_frames[first - 1][$].sof_cycle == delay,
            $sformatf("ways example %s: stream %0d waited", kind, first));
    end
    wait_state(1, STATE_IDLE, 20000);
    wait_state(2, STATE_IDLE, 20000);
    // the stream that ran on its old mask in between has one frame more
    check(ev_done[1] == ((kind == "wait2") ? 3 : 2) && ev_done[2] == ((kind == "wait1") ? 3 : 2),
          $sformatf("ways example %s: %0d and %0d frames done", kind, ev_done[1], ev_done[2]));
    check(act_cfg[1].way_mask == 8'hfc && act_cfg[2].way_mask == 8'h03,
          $sformatf("ways example %s: active masks %02h and %02h", kind, act_cfg[1].way_mask, act_cfg[2].way_mask));
    for (int n = 1; n <= 2; n++) begin
      check(ev_dropped[n] == 0, $sformatf("ways example %s: stream %0d dropped a frame", kind, n));
    end
  endtask

  // The givers re-read the last complete frame of source 0, which has stopped,
  // so every event of theirs predates their pending banks and they run their
  // active banks back to back, at different phases. Stream 2 on source 1 is
  // committed with a bank that needs a way of each of two givers, or a reserve
  // that fits beside only one of three. While it waits it claims its whole bank,
  // so the old banks that would keep it out are skipped, and it begins within
  // about a frame of each.
  bit ways_triggers_on;

  task automatic ways_triggers(input int givers);
    for (int k = 0; k < givers; k++) begin
      fork
        automatic int n = (k == 2) ? 3 : k;
        automatic int phase = 13 * k;
        begin
          wait_cycles(phase);
          while (ways_triggers_on) begin
            pulse_trigger(n);
            wait_cycles(38);
          end
        end
      join_none
    end
  endtask

  task automatic test_ways_fallback(input string kind);
    stream_cfg_t cfg[NS];
    stream_cfg_t next[NS];
    longint sof_at;
    int givers;
    int taken;
    int waited;
    queue_check_on = 0;
    exec_time_max = 3;
    run_producer(0, 1, 300, 100, 3);
    run_producer(1, 1, 300, 900, 3);
    givers = (kind == "reserve") ? 3 : 2;
    for (int n = 0; n < NS; n++) begin
      cfg[n] = default_stream(n);
      cfg[n].mshr_quota = 8'd64;
      cfg[n].source = (n == 2) ? 1'b1 : 1'b0;
      cfg[n].enable = (n < 3) || (givers == 3);
      if (n != 2) begin
        cfg[n].trigger = TRIG_EXT;
        cfg[n].trig_rows = '1;
      end
    end
    if (kind == "reserve") begin
      cfg[0].mshr_reserve = 8'd40;
      cfg[1].mshr_reserve = 8'd40;
      cfg[3].mshr_reserve = 8'd40;
      cfg[2].mshr_reserve = 8'd8;
    end else begin
      cfg[0].way_mask = 8'h07;
      cfg[1].way_mask = 8'h38;
      cfg[2].way_mask = 8'hc0;
    end
    for (int n = 0; n < NS; n++) begin
      check(bank_legal(cfg[n], default_src(n == 2 ? 1 : 0)), $sformatf("ways fallback: bank %0d illegal", n));
      shadow_stream[n] = cfg[n];
      next[n] = cfg[n];
    end
    commit(4'b1111);

    // source 0 stops after three frames
    do @(posedge clk); while (src_frames[0].size() < 3);
    prod_on[0] = 0;
    ways_triggers_on = 1;
    ways_triggers(givers);
    wait_done(0, 2, 20000);
    wait_done(1, 2, 20000);

    if (kind == "reserve") begin
      next[0].mshr_reserve = 8'd10;
      next[1].mshr_reserve = 8'd10;
      next[3].mshr_reserve = 8'd10;
      next[2].mshr_reserve = 8'd60;
    end else begin
      next[0].way_mask = 8'h03;
      next[1].way_mask = 8'h18;
      next[2].way_mask = 8'he4;
    end
    for (int n = 0; n < NS; n++) begin
      check(bank_legal(next[n], default_src(n == 2 ? 1 : 0)), $sformatf("ways fallback: new bank %0d illegal", n));
      shadow_stream[n] = next[n];
    end
    commit(4'b1111);
    taken = ev_taken[2];
    wait_sof_edge(1);
    @(posedge clk);
    sof_at = src_frames[1][$].sof_cycle;
    waited = 0;
    while (ev_taken[2] == taken && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(ev_taken[2] == taken + 1 && act_cfg[2] == next[2],
          $sformatf("ways fallback %s: stream 2 did not begin on its new bank within 20,000 cycles", kind));
    check(start_cycle[2] - sof_at < 2000,
          $sformatf("ways fallback %s: stream 2 began %0d cycles after its SOF", kind, start_cycle[2] - sof_at));
    for (int n = 0; n < NS; n++) begin
      check(ev_dropped[n] == 0, $sformatf("ways fallback %s: stream %0d dropped a frame", kind, n));
      if (n != 2) begin
        check(act_cfg[n] == cfg[n], $sformatf("ways fallback %s: stream %0d left its old bank", kind, n));
      end
    end

    // once source 0 runs again, its new records take the pending banks
    ways_triggers_on = 0;
    wait_cycles(100);
    prod_on[0] = 1;
    do @(posedge clk); while (src_frames[0].size() < 6);
    ways_triggers_on = 1;
    ways_triggers(givers);
    waited = 0;
    while (!(act_cfg[0] == next[0] && act_cfg[1] == next[1] && act_cfg[3] == next[3]) && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    ways_triggers_on = 0;
    check(act_cfg[0] == next[0] && act_cfg[1] == next[1] && act_cfg[3] == next[3],
          $sformatf("ways fallback %s: the givers are not on their new banks", kind));
    wait_cycles(2000);
    for (int n = 0; n < NS; n++) begin
      check(ev_dropped[n] == 0, $sformatf("ways fallback %s: stream %0d dropped a frame", kind, n));
    end
  endtask

  // Random masks and reserves committed to four running streams at random
  // times. Whatever is refused, no stream may wait without end, and a final
  // commit of disjoint masks must let every stream run again. A commit can end
  // a wait, so every fourth commit is followed by a quiet spell longer than the
  // limit.
  localparam int WAYS_WAIT_LIMIT = 15000;

  task automatic test_ways_random();
    stream_cfg_t cfg[NS];
    int waiting[NS];
    int longest[NS];
    int refusals = 0;
    int taken[NS];
    bit watch = 1'b1;
    queue_check_on = 0;
    run_producer(0, 1, 300, 150, 3);
    run_producer(1, 2, 200, 120, 3);
    exec_time_max = 3;
    for (int n = 0; n < NS; n++) begin
      cfg[n] = default_stream(n);
      cfg[n].source = 1'(n % 2);
      shadow_stream[n] = cfg[n];
      waiting[n] = 0;
      longest[n] = 0;
    end
    commit(4'b1111);
    fork
      while (watch) begin
        @(posedge clk);
        for (int n = 0; n < NS; n++) begin
          waiting[n] = (stream_state[n] == STATE_WAITING) ? waiting[n] + 1 : 0;
          if (waiting[n] > longest[n]) longest[n] = waiting[n];
          if (stream_event[n].frame_dropped && stream_event[n].error == ERR_CONFIG) refusals++;
        end
      end
    join_none
    for (int round = 0; round < 120; round++) begin
      logic [NS-1:0] mask;
      wait_cycles((round % 4 == 3) ? WAYS_WAIT_LIMIT + 3000 : $urandom_range(50, 1500));
      mask = NS'($urandom_range(1, 15));
      for (int n = 0; n < NS; n++) begin
        if (mask[n]) begin
          cfg[n].enable = ($urandom_range(0, 9) != 0);
          do begin
            cfg[n].way_mask = 8'($urandom_range(1, 255));
          end while (popcount(cfg[n].way_mask) < 2 || popcount(cfg[n].way_mask) > 4);
          cfg[n].mshr_quota = 8'd64;
          cfg[n].mshr_reserve = 8'($urandom_range(0, 60));
          shadow_stream[n] = cfg[n];
        end
      end
      commit(mask);
    end
    for (int n = 0; n < NS; n++) begin
      check(longest[n] <= WAYS_WAIT_LIMIT,
            $sformatf("ways random: stream %0d waited %0d cycles", n, longest[n]));
    end
    check(refusals > 0, "ways random: no bank was refused");

    // disjoint masks and small reserves: every stream runs again
    for (int n = 0; n < NS; n++) begin
      cfg[n] = default_stream(n);
      cfg[n].source = 1'(n % 2);
      shadow_stream[n] = cfg[n];
      taken[n] = ev_taken[n];
    end
    commit(4'b1111);
    wait_cycles(8000);
    watch = 1'b0;
    for (int n = 0; n < NS; n++) begin
      check(ev_taken[n] >= taken[n] + 2,
            $sformatf("ways random: stream %0d began %0d frames after the last commit", n, ev_taken[n] - taken[n]));
      check(longest[n] <= WAYS_WAIT_LIMIT,
            $sformatf("ways random: stream %0d waited %0d cycles", n, longest[n]));
      check(act_cfg[n].way_mask == cfg[n].way_mask, $sformatf("ways random: stream %0d mask not applied", n));
    end
    $display("ways random: %0d refusals, longest waits %0d %0d %0d %0d cycles", refusals, longest[0],
             longest[1], longest[2], longest[3]);
  endtask

  // SOURCE CHANGE WITH AN EXTERNALLY TRIGGERED STREAM
  task automatic test_srcgen();
    stream_cfg_t cfg;
    stream_cfg_t wide;
    src_cfg_t src;
    run_producer(0, 4, 512, 100, 3);
    queue_check_on = 0;
    cfg = default_stream(0);
    cfg.trigger = TRIG_EXT;
    cfg.trig_rows = 100;
    start_stream(0, cfg);
    wait_rows(0, 150);
    pulse_trigger(0);
    wait_done(0, 1, 10000);

    // the new bank needs the new source width
    src = default_src(0);
    src.width = 14'(2048);
    wide = cfg;
    wide.out_w = 13'(1024);
    wide.dst_pitch = 16'(2048);
    check(!bank_legal(wide, default_src(0)) && bank_legal(wide, src), "srcgen: setup");
    wait_rows(0, 200);
    shadow_src[0] = src;
    shadow_stream[0] = wide;
    commit(4'b0001);

    // triggers previous_active the source SOF take frames of the old generation
    pulse_trigger(0);
    wait_done(0, 1, 10000);
    check(act_cfg[0].out_w == 256, "srcgen: old bank not kept for a frame of the old generation");
    check(frame[0].src.width == 14'(1024), "srcgen: frame record not of the old generation");
    check(ev_dropped[0] == 0, "srcgen: configuration error for a frame of the old generation");

    // after the SOF the frame of the new generation takes the new bank
    wait_sof_edge(0);
    wait_rows(0, 150);
    pulse_trigger(0);
    wait_done(0, 1, 20000);
    check(act_cfg[0].out_w == 1024, "srcgen: new bank not applied");
    check(frame[0].src.width == 14'(2048), "srcgen: frame not of the new generation");
    check(ev_dropped[0] == 0, "srcgen: configuration error");

    // an idle stream: a trigger previous_active the SOF is skipped, not an error
    expected_error[0] = ERR_ABORT;
    abort(0);
    wait_state(0, STATE_IDLE, 20000);
    expected_error[0] = -1;
    wait_rows(0, 150);
    src.width = 14'(4096);
    wide.out_w = 13'(2048);
    wide.dst_pitch = 16'(2048);
    wide.enable = 1'b1;
    shadow_src[0] = src;
    shadow_stream[0] = wide;
    commit(4'b0001);
    begin
      int skipped = ev_skipped[0];
      int dropped = ev_dropped[0];
      pulse_trigger(0);
      wait_cycles(100);
      check(ev_skipped[0] == skipped + 1 && ev_dropped[0] == dropped, "srcgen: idle stream must skip a trigger of the old generation");
    end
    wait_sof_edge(0);
    wait_rows(0, 150);
    pulse_trigger(0);
    wait_done(0, 1, 40000);
    check(act_cfg[0].out_w == 2048 && frame[0].src.width == 14'(4096), "srcgen: idle stream did not start with the new bank");
    check(ev_dropped[0] == 0, $sformatf("srcgen: %0d drops, last error %0d", ev_dropped[0], last_error[0]));
  endtask

  // COMMIT ON THE START-OF-FRAME CYCLE
  task automatic test_commit_sof();
    stream_cfg_t cfg;
    int blocks;
    run_producer(0, 1, 512, 600, 3);
    cfg = default_stream(0);
    start_stream(0, cfg);
    wait_done(0, 2, 20000);

    // commit in the SOF cycle: the frame of this SOF uses it
    cfg.out_h = 13'(320);
    shadow_stream[0] = cfg;
    wait_sof_edge(0);
    commit_mask <= 4'b0001;
    @(posedge clk);
    commit_mask <= '0;
    wait_done(0, 1, 20000);
    check(act_cfg[0].out_h == 320 && frame_nby[0] == 20, "commit on SOF: the frame of that SOF did not take the commit");

    // a source commit in the cycle after the SOF reaches that frame
    shadow_src[0] = default_src(0);
    shadow_src[0].exposure = 32'd4321;
    wait_sof_edge(0);
    @(posedge clk);
    commit_mask <= 4'b0001;
    @(posedge clk);
    commit_mask <= '0;
    wait_done(0, 1, 20000);
    check(frame[0].src.exposure == 32'd4321, "commit after SOF: source bank not taken at that SOF");

    // a commit well after the frame began waits for the next frame
    wait_sof_edge(0);
    wait_cycles(20);
    cfg.out_h = 13'(256);
    shadow_stream[0] = cfg;
    commit(4'b0001);
    check(act_cfg[0].out_h == 320, "late commit: applied to the running frame");
    wait_done(0, 2, 20000);
    check(act_cfg[0].out_h == 256, "late commit: not applied at the next frame");
  endtask

  // COMMIT IN THE ACTIVATION CYCLE
  // The testbench watches the scheduler's own apply grant only to time the
  // commits. The grant is made two cycles before the activation pulse.
  task automatic commit_in_activation(input int n);
    do @(posedge clk); while (!u_dut.apply_grant[n]);
    @(posedge clk);
    commit_mask <= NS'(1) << n;
    @(posedge clk);
    commit_mask <= '0;
    check(activate[n], "commit at activation: the commit missed the cycle of the pulse");
  endtask

  task automatic commit_before_activation(input int n);
    do @(posedge clk); while (!u_dut.apply_grant[n]);
    commit_mask <= NS'(1) << n;
    @(posedge clk);
    commit_mask <= '0;
    check(!activate[n], "commit before activation: the pulse came with the commit");
  endtask

  // Commits in the apply cycle of the next begin (offset 0) or in the cycle after
  // it (offset 1). Returns the cycles from the commit cycle to o_frame_start, and
  // whether a frame began while the grant was awaited.
  task automatic commit_from_apply(input int n, input int offset, output int cycles,
                                   output bit started_before);
    started_before = 1'b0;
    do begin
      @(posedge clk);
      if (frame_start[n]) started_before = 1'b1;
    end while (!u_dut.apply_grant[n]);
    if (offset == 1) @(posedge clk);
    commit_mask <= NS'(1) << n;
    @(posedge clk);
    commit_mask <= '0;
    cycles = 0;
    count_to_start(n, cycles);
  endtask

  // Counts the cycles after the cycle just ended until o_frame_start.
  task automatic count_to_start(input int n, inout int cycles);
    do begin
      @(posedge clk);
      cycles++;
    end while (!frame_start[n] && (cycles < 20000));
  endtask

  bit illegal_seen;

  task automatic test_commit_activate();
    stream_cfg_t cfg;
    int taken;
    int dropped;
    run_producer(0, 1, 512, 600, 3);
    cfg = default_stream(0);
    start_stream(0, cfg);
    wait_done(0, 1, 20000);

    // a commit in the cycle before the activation pulse: the pulse names the
    // checked bank, which is no longer pending, so it copies nothing; the begin
    // restarts, its record predates the new generation, so the frame runs with
    // the active bank and the next source frame takes the new one
    cfg.out_h = 13'(288);
    start_stream(0, cfg);
    wait_sof_edge(0);
    cfg.out_h = 13'(352);
    shadow_stream[0] = cfg;
    commit_before_activation(0);
    do @(posedge clk); while (!frame_start[0]);
    check(act_cfg[0].out_h == 256 && pend[0] && pend_cfg[0].out_h == 352,
          $sformatf("commit before activation: frame began with out_h %0d", act_cfg[0].out_h));
    wait_done(0, 1, 20000);
    wait_done(0, 1, 20000);
    check(act_cfg[0].out_h == 352 && frame_nby[0] == 22 && !pend[0],
          $sformatf("commit before activation: next frame ran with out_h %0d", act_cfg[0].out_h));

    // a legal commit in the activation cycle stays pending for the next frame
    cfg.out_h = 13'(288);
    start_stream(0, cfg);
    wait_sof_edge(0);
    cfg.out_h = 13'(384);
    shadow_stream[0] = cfg;
    commit_in_activation(0);
    do @(posedge clk); while (!frame_start[0]);
    check(act_cfg[0].out_h == 288 && pend[0] && pend_cfg[0].out_h == 384,
          $sformatf("commit at activation: frame began with out_h %0d, pending %0b", act_cfg[0].out_h, pend[0]));
    wait_done(0, 1, 20000);
    check(frame_nby[0] == 18, "commit at activation: frame geometry of the checked bank");
    wait_done(0, 1, 20000);
    check(act_cfg[0].out_h == 384 && frame_nby[0] == 24 && !pend[0],
          $sformatf("commit at activation: next frame ran with out_h %0d", act_cfg[0].out_h));

    // an illegal commit in the activation cycle is never active: the frame runs with
    // the checked bank and the next event reports the illegal one
    illegal_seen = 0;
    fork
      begin
        repeat (40000) begin
          @(posedge clk);
          if (act_cfg[0].out_h == 13'(257)) illegal_seen = 1;
        end
      end
    join_none
    cfg.out_h = 13'(320);
    start_stream(0, cfg);
    wait_sof_edge(0);
    cfg.out_h = 13'(257);
    shadow_stream[0] = cfg;
    dropped = ev_dropped[0];
    commit_in_activation(0);
    do @(posedge clk); while (!frame_start[0]);
    check(act_cfg[0].out_h == 320 && pend[0], "illegal commit at activation: frame did not begin with the checked bank");
    wait_done(0, 1, 20000);
    begin
      int waited = 0;
      while (ev_dropped[0] == dropped && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
    end
    check(ev_dropped[0] == dropped + 1 && last_error[0] == ERR_CONFIG,
          $sformatf("illegal commit at activation: not reported (dropped %0d, error %0d)", ev_dropped[0] - dropped, last_error[0]));
    taken = ev_taken[0];
    wait_cycles(1500);
    check(ev_taken[0] == taken && ev_dropped[0] == dropped + 1, "illegal commit at activation: stream not blocked after ERR_CONFIG");
    check(act_cfg[0].out_h == 320 && stream_state[0] == STATE_IDLE, "illegal commit at activation: active bank changed");
    check(!illegal_seen, "illegal commit at activation: the illegal bank reached the active bank");

    // a legal commit unblocks the stream
    cfg.out_h = 13'(256);
    start_stream(0, cfg);
    wait_done(0, 1, 20000);
    check(act_cfg[0].out_h == 256 && !illegal_seen, "commit at activation: stream did not recover");

    test_commit_begin_cycles(cfg);
  endtask

  // Exact begin cycles around the pulse, with banks that differ in ways and
  // reserve, so that a frame begun on a bank it did not hand over trips the
  // scheduler's held-ways assertion. A commit in the cycle of the pulse, two
  // cycles before o_frame_start, leaves the begin alone; one in the apply cycle
  // restarts it. The same holds for a begin on the active bank.
  task automatic test_commit_begin_cycles(input stream_cfg_t base);
    stream_cfg_t checked;
    stream_cfg_t late;
    int cycles;
    int taken;
    int skipped;
    bit started;

    // pending begin, commit with the pulse
    wait_done(0, 1, 20000);
    checked = base;
    checked.out_h = 13'(320);
    checked.way_mask = 8'h0c;
    checked.mshr_reserve = 8'd24;
    start_stream(0, checked);
    wait_sof_edge(0);
    late = checked;
    late.out_h = 13'(384);
    late.way_mask = 8'h30;
    late.mshr_reserve = 8'd20;
    shadow_stream[0] = late;
    commit_in_activation(0);
    cycles = 0;
    count_to_start(0, cycles);
    check(cycles == 2, $sformatf("begin cycles: commit with the pulse gave the frame start %0d cycles later, not 2", cycles));
    check(act_cfg[0].out_h == 320 && act_cfg[0].way_mask == 8'h0c && pend[0] && pend_cfg[0].out_h == 384,
          $sformatf("begin cycles: commit with the pulse, frame began with out_h %0d ways %0h", act_cfg[0].out_h, act_cfg[0].way_mask));
    wait_done(0, 1, 20000);
    wait_done(0, 1, 20000);
    check(act_cfg[0].out_h == 384 && act_cfg[0].way_mask == 8'h30 && !pend[0],
          $sformatf("begin cycles: commit with the pulse, next frame ran with out_h %0d", act_cfg[0].out_h));

    // pending begin, commit in the apply cycle: the pulse copies nothing and the
    // begin restarts; the restarted begin runs on the active bank, because the
    // record predates the commit
    checked = base;
    checked.out_h = 13'(288);
    checked.way_mask = 8'hc0;
    checked.mshr_reserve = 8'd12;
    start_stream(0, checked);
    wait_sof_edge(0);
    late = base;
    late.out_h = 13'(352);
    late.mshr_reserve = 8'd28;
    shadow_stream[0] = late;
    commit_before_activation(0);

    // that active-bank begin, commit in the cycle after its apply cycle: no restart
    late.out_h = 13'(336);
    shadow_stream[0] = late;
    commit_from_apply(0, 1, cycles, started);
    check(!started, "begin cycles: commit in the apply cycle of a pending begin did not restart it");
    check(cycles == 2, $sformatf("begin cycles: commit after the apply cycle of an active-bank begin gave the frame start %0d cycles later, not 2", cycles));
    check(act_cfg[0].out_h == 384 && act_cfg[0].way_mask == 8'h30 && pend[0] && pend_cfg[0].out_h == 336,
          $sformatf("begin cycles: active-bank begin began with out_h %0d ways %0h", act_cfg[0].out_h, act_cfg[0].way_mask));
    wait_done(0, 1, 20000);
    wait_done(0, 1, 20000);
    check(act_cfg[0].out_h == 336 && act_cfg[0].way_mask == 8'h03 && !pend[0],
          $sformatf("begin cycles: next frame ran with out_h %0d", act_cfg[0].out_h));

    // the same again, with a commit in the apply cycle of the active-bank begin:
    // it restarts too
    start_stream(0, checked);
    wait_sof_edge(0);
    late.out_h = 13'(352);
    shadow_stream[0] = late;
    commit_before_activation(0);
    late.out_h = 13'(368);
    late.way_mask = 8'h0c;
    shadow_stream[0] = late;
    commit_from_apply(0, 0, cycles, started);
    check(!started, "begin cycles: commit in the apply cycle of a pending begin did not restart it");
    check(cycles > 3, $sformatf("begin cycles: commit in the apply cycle of an active-bank begin gave the frame start %0d cycles later", cycles));
    check(act_cfg[0].out_h == 336 && act_cfg[0].way_mask == 8'h03 && pend[0] && pend_cfg[0].out_h == 368,
          $sformatf("begin cycles: restarted active-bank begin began with out_h %0d ways %0h", act_cfg[0].out_h, act_cfg[0].way_mask));
    wait_done(0, 1, 20000);
    wait_done(0, 1, 20000);
    check(act_cfg[0].out_h == 368 && act_cfg[0].way_mask == 8'h0c && !pend[0],
          $sformatf("begin cycles: next frame ran with out_h %0d", act_cfg[0].out_h));

    // a bank with enable clear committed with the pulse is applied after the frame
    checked = base;
    checked.way_mask = 8'h30;
    start_stream(0, checked);
    wait_sof_edge(0);
    late = checked;
    late.enable = 1'b0;
    shadow_stream[0] = late;
    commit_in_activation(0);
    cycles = 0;
    count_to_start(0, cycles);
    check(cycles == 2 && act_cfg[0].enable && act_cfg[0].way_mask == 8'h30 && pend[0] && !pend_cfg[0].enable,
          $sformatf("begin cycles: disabling commit with the pulse, frame start after %0d cycles", cycles));
    wait_done(0, 1, 20000);
    taken = ev_taken[0];
    wait_cycles(1500);
    check(!act_cfg[0].enable && !pend[0] && ev_taken[0] == taken && stream_state[0] == STATE_IDLE,
          "begin cycles: disabling commit with the pulse was not applied after the frame");

    // a bank with enable clear committed in the apply cycle: the event is skipped
    start_stream(0, checked);
    wait_sof_edge(0);
    shadow_stream[0] = late;
    taken = ev_taken[0];
    skipped = ev_skipped[0];
    commit_before_activation(0);
    wait_cycles(1500);
    check(!act_cfg[0].enable && !pend[0] && ev_taken[0] == taken && ev_skipped[0] == skipped + 1,
          $sformatf("begin cycles: disabling commit in the apply cycle, %0d frames taken, %0d skipped",
                    ev_taken[0] - taken, ev_skipped[0] - skipped));

    start_stream(0, base);
    wait_done(0, 1, 20000);
    check(act_cfg[0].enable && act_cfg[0].out_h == base.out_h, "begin cycles: stream did not recover");
  endtask

  // WAITING EVENT OVERWRITTEN
  task automatic test_overwrite();
    stream_cfg_t cfg;
    int taken;
    int skipped;
    exec_time_max = 100;
    cfg = default_stream(0);
    cfg.trigger = TRIG_EXT;
    cfg.trig_rows = 0;
    start_stream(0, cfg);
    pulse_sof(0, 0);
    wait_cycles(10);
    pulse_trigger(0);
    do @(posedge clk); while (!tb_run[0]);
    pulse_sof(0, 1);
    wait_cycles(10);
    pulse_trigger(0);
    wait_cycles(10);
    check(stream_state[0] == STATE_RUNNING && u_dut.g_stream[0].u_frame.queue_valid_r, "overwrite: event not waiting");
    taken = ev_taken[0];
    skipped = ev_skipped[0];
    // the producer starts writing buffer 1 again: the waiting event is lost
    pulse_sof(0, 1);
    wait_cycles(10);
    check(ev_skipped[0] == skipped + 1, "overwrite: the overwritten event was not counted as skipped");
    wait_done(0, 1, 20000);
    wait_cycles(200);
    check(ev_taken[0] == taken && ev_dropped[0] == 0, "overwrite: a frame began from an overwritten buffer");
    check_skips(0);
  endtask

  // TWO SOFS IN CONSECUTIVE CYCLES
  // No producer runs, so the released-row count stays at zero. A frame read
  // with the full height finishes, and one read as live waits forever.
  task automatic test_sof_pair();
    stream_cfg_t cfg;
    int taken;
    exec_time_max = 4;
    cfg = default_stream(0);
    cfg.trigger = TRIG_EXT;
    cfg.trig_rows = 0;
    start_stream(0, cfg);
    wait_cycles(10);

    // trigger with the first SOF of the pair: that frame is already complete
    // (the producer model raises its SOF one cycle after the request)
    pulse_sof(0, 0);
    fork
      pulse_sof(0, 1);
      pulse_trigger(0);
    join
    do @(posedge clk); while (!tb_run[0]);
    check(int'(frame[0].src_buf) == 0, "sof pair: the first frame of the pair was not taken");
    wait_cycles(4);
    check(int'(rows_avail[0]) == int'(frame[0].src.height),
          $sformatf("sof pair: rows_avail %0d for a complete frame of %0d rows", rows_avail[0], frame[0].src.height));
    wait_done(0, 1, 20000);

    // trigger with the second SOF: that frame is live until the next SOF
    wait_cycles(20);
    taken = ev_taken[0];
    pulse_sof(0, 2);
    pulse_sof(0, 0);
    pulse_trigger(0);
    do @(posedge clk); while (!tb_run[0] || ev_taken[0] == taken);
    check(int'(frame[0].src_buf) == 0, "sof pair: the second frame of the pair was not taken");
    wait_cycles(30);
    check(tb_run[0] && rows_avail[0] == '0, $sformatf("sof pair: rows_avail %0d for a live frame with no row released", rows_avail[0]));
    pulse_sof(0, 1);
    wait_done(0, 1, 20000);

    // TRIG_SOF: the second event of the pair replaces the first
    cfg.trigger = TRIG_SOF;
    start_stream(0, cfg);
    wait_cycles(20);
    taken = ev_taken[0];
    pulse_sof(0, 2);
    pulse_sof(0, 0);
    do @(posedge clk); while (!tb_run[0] || ev_taken[0] == taken);
    check(int'(frame[0].src_buf) == 0, "sof pair: a TRIG_SOF stream did not take the later frame");
    pulse_sof(0, 1);
    wait_done(0, 1, 20000);
    wait_cycles(50);
    check_skips(0);
    check(ev_dropped[0] == 0, $sformatf("sof pair: no drop expected, last error %0d", last_error[0]));
  endtask

  // DISABLE BY COMMIT
  task automatic test_disable();
    stream_cfg_t cfg;
    stream_cfg_t other;
    int taken;
    run_producer(0, 2, 512, 100, 3);
    exec_time_max = 20;
    cfg = default_stream(0);
    cfg.way_mask = 8'h0f;
    start_stream(0, cfg);
    do @(posedge clk); while (!(tb_run[0] && ret_idx[0] > 3));
    // the stream gives up its ways after the frame
    cfg.enable = 1'b0;
    start_stream(0, cfg);
    other = default_stream(1);
    other.way_mask = 8'h07;
    start_stream(1, other);
    wait_done(0, 1, 20000);
    taken = ev_taken[0];
    wait_done(1, 2, 20000);
    check(!act_cfg[0].enable && !pend[0], "disable: disabled bank not applied after the frame");
    check(u_dut.held_ways[0] == '0, "disable: ways still held");
    check(ev_taken[0] == taken && stream_state[0] == STATE_IDLE, "disable: disabled stream began a frame");
  endtask

  // REQUESTS THAT MEET
  // The apply grant and the writer model's queue are watched only to time the requests.
  task automatic test_collide();
    stream_cfg_t cfg;
    int taken;
    int dropped;
    run_producer(0, 1, 512, 400, 3);
    exec_time_max = 2;
    cfg = default_stream(0);
    start_stream(0, cfg);
    wait_done(0, 1, 20000);

    // abort in the cycle of o_frame_start: the frame is dropped with ERR_ABORT
    do @(posedge clk); while (!u_dut.apply_grant[0]);
    @(posedge clk);
    @(posedge clk);
    abort_mask[0] <= 1'b1;
    @(posedge clk);
    abort_mask[0] <= 1'b0;
    @(posedge clk);
    check(frame_start[0] && abort_pulse[0], "collide: abort not aligned with the frame start");
    expected_error[0] = ERR_ABORT;
    wait_state(0, STATE_IDLE, 2000);
    check(ev_dropped[0] == 1 && last_error[0] == ERR_ABORT, "collide: abort at frame start not reported");
    expected_error[0] = -1;

    // abort while the check runs: no frame, no event
    start_stream(0, cfg);
    do @(posedge clk); while (u_dut.g_stream[0].u_frame.state_r != 3'd1);
    taken = ev_taken[0];
    dropped = ev_dropped[0];
    abort(0);
    wait_cycles(2000);
    check(ev_taken[0] == taken && ev_dropped[0] == dropped && stream_state[0] == STATE_IDLE,
          "collide: abort during the check must leave the stream idle without an event");

    // last block written and a read error in the same cycle: the frame is done
    start_stream(0, cfg);
    wait_done(0, 1, 20000);
    do begin
      @(posedge clk);
    end while (!(tb_run[0] && write_q.size() > 0 && write_q[0].timer == 0 && write_q[0].blk.stream == 2'd0
                 && int'(write_q[0].blk.bx) == frame_nbx[0] - 1 && int'(write_q[0].blk.by) == frame_nby[0] - 1
                 && !(exec_q.size() > 0 && exec_q[0].timer == 0)));
    rd_err_valid[0] <= 1'b1;
    rd_err_code[0]  <= ERR_RD_RESP;
    @(posedge clk);
    rd_err_valid[0] <= 1'b0;
    check(blk_written_valid, "collide: error not aligned with the last write");
    dropped = ev_dropped[0];
    wait_cycles(200);
    check(ev_dropped[0] == dropped, "collide: a cause in the cycle of the last write dropped the frame");
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset();
    stream_cfg_t cfg;
    run_producer(0, 2, 512, 200, 3);
    run_producer(1, 3, 300, 100, 2);
    exec_time_max = 6;
    cfg = default_stream(0);
    shadow_stream[0] = cfg;
    cfg = default_stream(1);
    cfg.source = 1'b1;
    cfg.trigger = TRIG_EXT;
    shadow_stream[1] = cfg;
    commit(4'b0011);
    wait_rows(1, 100);
    pulse_trigger(1);
    do @(posedge clk); while (!(tb_run[0] && ret_idx[0] > 5));
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      check(!plan_valid && !exec_valid, "reset: offers during reset");
      for (int n = 0; n < NS; n++) begin
        check(!frame[n].running && stream_state[n] == STATE_IDLE && !activate[n] && !frame_start[n]
              && stream_event[n] == '0 && !stream_drop[n], $sformatf("reset: stream %0d not idle", n));
      end
      check(!src_switch[0] && !src_switch[1], "reset: source switch during reset");
    end
    clear_counts();
    shadow_stream[0] = default_stream(0);
    rst_n <= 1'b1;
    // commit and SOF in the first cycle after reset
    prod_on[0] = 0;
    commit_mask <= 4'b0001;
    manual_sof[0] <= 1'b1;
    manual_buf[0] <= 2'd1;
    @(posedge clk);
    commit_mask <= '0;
    manual_sof[0] <= 1'b0;
    wait_done(0, 1, 20000);
    check(ev_taken[0] == 1 && frame[0].src_buf == 2'd1, "reset: the SOF of the first cycle after reset was not taken");
    prod_on[0] = 1;
    wait_done(0, 2, 20000);
  endtask

  // RANDOM TRAFFIC
  task automatic test_random();
    stream_cfg_t cfg;
    int errors_injected = 0;
    run_producer(0, 2, 512, 150, 3);
    run_producer(1, 3, 400, 100, 4);
    plan_ready_pct = 80;
    exec_ready_pct = 70;
    walk_max = 10;
    fill_max = 12;
    exec_time_max = 8;
    mesh_tilt = TILT_RANDOM;
    mesh_stale_pct = 20;
    for (int n = 0; n < NS; n++) begin
      cfg = default_stream(n);
      cfg.source = 1'(n % 2);
      cfg.weight = 8'($urandom_range(1, 8));
      cfg.cls = (n == 0) ? CLASS_PREVIEW : CLASS_BULK;
      cfg.bucket_period = 16'($urandom_range(20, 200));
      cfg.bucket_depth = 5'($urandom_range(1, 4));
      cfg.trigger = (n == 2) ? TRIG_EXT : TRIG_SOF;
      cfg.trig_rows = 13'($urandom_range(0, 300));
      shadow_stream[n] = cfg;
    end
    commit(4'b1111);
    for (int round = 0; round < 60; round++) begin
      wait_cycles($urandom_range(50, 600));
      case ($urandom_range(0, 5))
        0: pulse_trigger(2);
        1: if (tb_run[3]) begin pulse_rd_error(3, ERR_RD_RESP); errors_injected++; end
        2: if (tb_run[2]) begin pulse_wr_error(2, ERR_WR_RESP); errors_injected++; end
        3: if (tb_run[3]) begin pulse_ex_miss(3); errors_injected++; end
        default: pulse_trigger(2);
      endcase
    end
    wait_cycles(3000);
    for (int n = 0; n < NS; n++) begin
      check(ev_done[n] > 0, $sformatf("random: stream %0d finished no frame", n));
      check_skips(n);
    end
    check(ev_dropped[0] == 0 && ev_dropped[1] == 0, "random: streams without errors dropped frames");
  endtask

  // BAND ORDER
  // Bands are numbered from the end whose vertex row below the band lies higher
  // in the source; the monitor checks every dispatch and issue position against
  // that rule and checks that no band is dispatched before its vertex row.
  task automatic test_band(input string kind);
    stream_cfg_t cfg;
    int streams = 1;
    int frames = 3;
    int bands_total;
    // producers slower than the frames, so no frame is overrun
    run_producer(0, 40, 512, 150, 3);
    run_producer(1, 45, 512, 100, 3);
    mesh_full = 1;
    cfg = default_stream(0);
    cfg.out_w = 600;  // five blocks, the last 88 wide
    cfg.dst_pitch = PITCH_W'(768);
    case (kind)
      "rtl":   mesh_tilt = TILT_RIGHT_UP;
      "ltr":   mesh_tilt = TILT_LEFT_UP;
      "tie":   mesh_tilt = TILT_LEVEL;
      "slow": begin
        mesh_tilt = TILT_RANDOM;
        mesh_gap = 300;
        frames = 2;
      end
      "wide_rtl", "wide_ltr": begin
        // 21 blocks a band, more than the 16 a stream may hold in flight
        mesh_tilt = (kind == "wide_rtl") ? TILT_RIGHT_UP : TILT_LEFT_UP;
        cfg.out_w = 2600;
        cfg.scale_x = 18'h06000;
        cfg.dst_pitch = PITCH_W'(2816);
        cfg.dst_stride = 32'h0020_0000;
        cfg.dst_chroma_offset = 32'h000c_0000;
      end
      "mixed": begin
        // cells of 63 rows, so bands share and skip vertex rows
        mesh_tilt = TILT_RANDOM;
        mesh_stale_pct = 30;
        cfg.out_h = 1000;
        cfg.scale_y = 18'h04000;
        streams = 2;
        plan_ready_pct = 70;
        exec_ready_pct = 70;
        walk_max = 12;
        exec_time_max = 8;
      end
      default: check(0, $sformatf("band: unknown case %s", kind));
    endcase
    check(bank_legal(cfg, default_src(0)), "band: the bank breaks a rule");
    for (int n = 0; n < streams; n++) begin
      shadow_stream[n] = cfg;
      shadow_stream[n].source = 1'(n);
      shadow_stream[n].way_mask = 8'b11 << (2 * n);
      shadow_stream[n].dst_base = ADDR_W'(64'h9000_0000 + 64'h0100_0000 * n);
    end
    commit(NS'((1 << streams) - 1));
    for (int n = 0; n < streams; n++) begin
      wait_done(n, frames, 400000);
    end
    for (int n = 0; n < streams; n++) begin
      check(last_error[n] == ERR_NONE, $sformatf("band: stream %0d error %0d", n, last_error[n]));
      bands_total = band_rtl_count[n] + band_ltr_count[n];
      check(bands_total >= frames * frame_nby[n],
            $sformatf("band: stream %0d began %0d bands", n, bands_total));
      check(ev_dropped[n] == 0, $sformatf("band: stream %0d dropped a frame", n));
      case (kind)
        "rtl", "wide_rtl":
        check(band_ltr_count[n] == 0, $sformatf("band: %0d bands left to right", band_ltr_count[n]));
        "ltr", "tie", "wide_ltr":
        check(band_rtl_count[n] == 0, $sformatf("band: %0d bands right to left", band_rtl_count[n]));
        default: begin
          check(band_rtl_count[n] > 0 && band_ltr_count[n] > 0,
                $sformatf("band: stream %0d took %0d bands right to left and %0d left to right", n,
                          band_rtl_count[n], band_ltr_count[n]));
        end
      endcase
    end
    if (kind == "wide_rtl" || kind == "wide_ltr") begin
      check(frame_nbx[0] > LOOKAHEAD, $sformatf("band: %0d blocks a band", frame_nbx[0]));
    end
    if (kind == "tie" || kind == "mixed") begin
      check(mesh_ties > 0, "band: no vertex row with level ends");
    end
    if (kind == "slow") begin
      check(band_waited[0] > frames * frame_nby[0] / 2,
            $sformatf("band: only %0d bands waited for their vertex row", band_waited[0]));
    end
  endtask

  // DISPATCH
  // LONG FRAME PAST THE SOURCE FRAME COUNT
  // The stream reads one frame while the source starts 20 more into other
  // buffers; the monitor checks o_rows_avail against the height in every cycle.
  task automatic test_count_wrap();
    stream_cfg_t cfg;
    int taken;
    exec_time_max = 0;
    cfg = default_stream(0);
    start_stream(0, cfg);
    pulse_sof(0, 0);
    do @(posedge clk); while (!tb_run[0]);
    taken = ev_taken[0];
    exec_ready_pct = 0;
    wait_cycles(20);
    for (int k = 0; k < 20; k++) begin
      pulse_sof(0, 1 + k % 3);
      wait_cycles(30);
      check(tb_run[0] && int'(rows_avail[0]) == int'(frame[0].src.height),
            $sformatf("count wrap: rows_avail %0d after %0d more source frames", rows_avail[0], k + 1));
    end
    exec_ready_pct = 100;
    wait_done(0, 1, 20000);
    check(ev_dropped[0] == 0, "count wrap: the frame was dropped");
    check(ev_taken[0] == taken, "count wrap: a frame began while the long one ran");
  endtask

  // RESERVE SUMS THAT CAN NEVER FIT
  task automatic test_reserve();
    stream_cfg_t one;
    stream_cfg_t two;
    int dropped;
    int witness;
    int taken;
    run_producer(0, 1, 512, 200, 3);
    exec_time_max = 3;
    one = default_stream(1);
    one.mshr_quota = 120;
    one.mshr_reserve = 100;
    start_stream(1, one);
    wait_done(1, 1, 20000);

    // 100 + 40 can never fit: the second stream is refused, the first runs on
    two = default_stream(2);
    two.mshr_quota = 64;
    two.mshr_reserve = 40;
    dropped = ev_dropped[2];
    witness = ev_dropped[1];
    start_stream(2, two);
    begin
      int waited = 0;
      while (ev_dropped[2] == dropped && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
    end
    check(ev_dropped[2] == dropped + 1 && last_error[2] == ERR_CONFIG,
          $sformatf("reserve: sum past the MSHR count not refused (error %0d)", last_error[2]));
    taken = ev_taken[2];
    wait_done(1, 2, 20000);
    check(ev_taken[2] == taken && ev_dropped[2] == dropped + 1 && stream_state[2] == STATE_IDLE,
          "reserve: refused stream not blocked");
    check(ev_dropped[1] == witness, "reserve: the running stream dropped a frame");

    // 100 + 28 fits exactly
    two.mshr_reserve = 28;
    start_stream(2, two);
    wait_done(2, 2, 20000);
    check(ev_dropped[2] == dropped + 1, "reserve: a reserve that fits was refused");

    // both change in one commit: each waits at most for a frame of the other
    one.mshr_reserve = 28;
    two.mshr_quota = 110;
    two.mshr_reserve = 100;
    shadow_stream[1] = one;
    shadow_stream[2] = two;
    commit(4'b0110);
    wait_done(1, 2, 20000);
    wait_done(2, 2, 20000);
    check(act_cfg[1].mshr_reserve == 28 && act_cfg[2].mshr_reserve == 100, "reserve: swap not applied");
    check(ev_dropped[1] == witness && ev_dropped[2] == dropped + 1, "reserve: a frame was dropped in the swap");
  endtask

  // PREVIEW HOLD AND EXECUTE CAP
  // Stream 0 is a PREVIEW stream whose fills take fill_extra[0] cycles more than
  // the others, stream 1 a BULK stream. The exact reference arbiter checks every
  // decision, and the counts it keeps show that each case happened.
  task automatic test_hold(input string kind);
    stream_cfg_t cfg;
    run_producer(0, 1, 256, 4000, 3);
    walk_max = 2;
    fill_max = 2;
    exec_time_min = 150;
    exec_time_max = 200;
    exec_ready_pct = 100;
    arb_check_on = 1;
    cfg = default_stream(0);
    cfg.cls = CLASS_PREVIEW;
    cfg.weight = 1;
    cfg.bucket_depth = 4;
    cfg.bucket_period = 20;
    shadow_stream[0] = cfg;
    cfg = default_stream(1);
    cfg.weight = 4;
    shadow_stream[1] = cfg;
    fill_extra[0] = 300;

    case (kind)
      "taken": begin
        commit(4'b0011);
        for (int c = 0; c < 60000 && !(ref_hold_blocked > 0 && ref_hold_issue[0] > 0
             && issued_count[1] > 4); c++) begin
          @(posedge clk);
        end
        check(ref_held[0] > 0, "hold taken: the PREVIEW stream never held");
        check(ref_hold_blocked > 0, "hold taken: no ready BULK block was held back");
        check(ref_hold_issue[0] > 0, "hold taken: no held PREVIEW block was issued");
        check(ref_hold_limit[0] == 0, "hold taken: a hold ran out although fills took 300 cycles");
        check(issued_count[1] > 4, "hold taken: the BULK stream made no progress");
      end

      "timeout": begin
        // one BULK block keeps execute busy for longer than the limit
        fill_extra[0] = 1500;
        exec_time_min = 1100;
        exec_time_max = 1100;
        commit(4'b0011);
        for (int c = 0; c < 100000 && !(ref_drr_after_limit > 0 && ref_hold_issue[0] > 0); c++) begin
          @(posedge clk);
        end
        check(ref_hold_limit[0] > 0, "hold timeout: no hold reached the limit");
        check(ref_drr_after_limit > 0, "hold timeout: no BULK issue after the limit");
        check(ref_hold_issue[0] > 0, "hold timeout: no held PREVIEW block was issued");
      end

      "drop": begin
        int bulk_before;
        fill_extra[0] = 3000;
        exec_time_min = 1100;
        exec_time_max = 1100;
        commit(4'b0011);
        do @(posedge clk); while (!(ref_hold[0] > 100));
        // the reference does not model the cycles of a drop cause, so the exact
        // check stops here and the drop is judged by what follows it
        arb_check_on = 0;
        expected_error[0] = ERR_RD_RESP;
        bulk_before = issued_count[1];
        pulse_rd_error(0, ERR_RD_RESP);
        do @(posedge clk); while (!stream_drop[0]);
        wait_cycles(1);
        check(exec_valid && exec_blk.stream == STREAM_W'(1),
              "hold drop: no BULK offer in the cycle after the drop");
        wait_cycles(4);
        check(issued_count[1] > bulk_before, "hold drop: BULK stream not issued after the drop");
        wait_state(0, STATE_IDLE, 20000);
        check(last_error[0] == ERR_RD_RESP, "hold drop: wrong error");
      end

      "no_token": begin
        // one token, refilled far slower than the fills
        cfg = shadow_stream[0];
        cfg.bucket_depth = 1;
        cfg.bucket_period = 16'd20000;
        shadow_stream[0] = cfg;
        commit(4'b0011);
        wait_done(1, 1, 60000);
        check(ref_tokenless_wait[0] > 0, "no token: the PREVIEW head never waited without a token");
        check(ref_drr_tokenless > 0, "no token: no BULK issue while the PREVIEW head waited without a token");
      end

      "step1": begin
        // stream 2 is a second PREVIEW stream with quick fills and tokens
        cfg = default_stream(2);
        cfg.cls = CLASS_PREVIEW;
        cfg.weight = 1;
        cfg.bucket_depth = 4;
        cfg.bucket_period = 10;
        shadow_stream[2] = cfg;
        fill_extra[0] = 600;
        commit(4'b0111);
        wait_done(2, 1, 60000);
        check(ref_held[0] > 0, "step 1: stream 0 never held");
        check(ref_step1_in_hold > 0, "step 1: no step 1 issue while a stream held");
      end

      "idle": begin
        // execute finishes every block at once, so a waiting PREVIEW head finds it empty
        exec_time_min = 0;
        exec_time_max = 0;
        commit(4'b0011);
        wait_done(0, 1, 60000);
        check(ref_drr_empty > 0, "idle: no BULK issue with execute empty while a PREVIEW head waited");
      end

      "cap": begin
        // BULK blocks with a narrow last column, and no fill wait for the preview
        fill_extra[0] = 0;
        exec_time_min = 250;
        exec_time_max = 300;
        cfg = shadow_stream[1];
        cfg.out_w = 260;
        shadow_stream[1] = cfg;
        commit(4'b0011);
        for (int c = 0; c < 60000 && !(ref_cap_blocked > 0 && issued_count[1] > 12); c++) begin
          @(posedge clk);
        end
        check(issued_count[1] > 12, "cap: the BULK stream made no progress");
        check(ref_cap_blocked > 0, "cap: step 2 was never closed by the cap");
        check(ref_beats_max >= 512 + 16, "cap: execute never held more than one block");
      end

      "period1": begin
        // a token every cycle and fills of about 900 cycles: the BULK stream
        // still issues whenever execute runs out of issued work
        cfg = shadow_stream[0];
        cfg.bucket_depth = 1;
        cfg.bucket_period = 16'd1;
        shadow_stream[0] = cfg;
        fill_extra[0] = 900;
        commit(4'b0011);
        for (int c = 0; c < 60000 && !(issued_count[1] >= 20 && ref_hold_blocked > 0); c++) begin
          @(posedge clk);
        end
        check(ref_hold_blocked > 0, "period 1: no ready BULK block was held back");
        check(ref_drr_empty > 0, "period 1: no BULK issue with execute empty while a PREVIEW head waited");
        check(issued_count[1] >= 20, "period 1: the BULK stream starved");
      end

      default: check(0, $sformatf("unknown hold case %s", kind));
    endcase
    arb_check_on = 0;
  endtask

  // LENS TABLE CHECK
  // 1024x512 source with the grid that firmware sets for it: 32 pixels a cell.
  localparam int LENS_SCALE = 1 << 19;

  function automatic src_cfg_t lens_src(input int s, input int bank, input lens_table_t t);
    src_cfg_t src;
    src = default_src(s);
    src.lens_en = 1'b1;
    src.lens_scale_x = LENS_SCALE_W'(LENS_SCALE);
    src.lens_scale_y = LENS_SCALE_W'(LENS_SCALE);
    src.lens_bank = LENS_BANK_W'(bank);
    src.lens_complete = 1'b1;
    src.lens_stretch = lens_stretch_of(t);
    return src;
  endfunction

  function automatic lens_table_t lens_uniform(input int dx, input int dy);
    lens_table_t t;
    for (int i = 0; i < LENS_WORDS; i++) begin
      t[i].dx = LENS_OFF_W'(dx);
      t[i].dy = LENS_OFF_W'(dy);
    end
    return t;
  endfunction

  // Radial table of Brown-Conrady k1 and k2 about the source center, in Q10.5.
  function automatic lens_table_t lens_radial(input real k1, input real k2, input real noise);
    lens_table_t t;
    real cx = 511.5;
    real cy = 255.5;
    real norm = 571.0;
    for (int b = 0; b < LENS_GRID_Y; b++) begin
      for (int a = 0; a < LENS_GRID_X; a++) begin
        real x, y, r2, f, n;
        x = (a * 32.0 - 0.5 - cx) / norm;
        y = (b * 32.0 - 0.5 - cy) / norm;
        r2 = x * x + y * y;
        f = k1 * r2 + k2 * r2 * r2;
        n = noise * (real'($urandom_range(2000)) / 1000.0 - 1.0);
        t[33 * b + a].dx = LENS_OFF_W'(int'($floor((x * norm * f + n) * 32.0 + 0.5)));
        n = noise * (real'($urandom_range(2000)) / 1000.0 - 1.0);
        t[33 * b + a].dy = LENS_OFF_W'(int'($floor((y * norm * f + n) * 32.0 + 0.5)));
      end
    end
    return t;
  endfunction

  // Commits a table with a stream bank and waits for the frame to begin or be
  // dropped. Returns 1 when it began. The lens rule failures must come 7 plus
  // LENS_CHECK_CYCLES cycles after the SOF at the port and leave the stream free.
  task automatic lens_case(input string name, input int n, input stream_cfg_t cfg,
                           input src_cfg_t src, input lens_table_t t, output bit began);
    lens_result_t r;
    bit fields;
    int taken;
    int dropped;
    int waited;
    longint sof_at;
    lens_table[int'(cfg.source)][src.lens_bank] = t;
    shadow_src[int'(cfg.source)] = src;
    r = lens_check(cfg, src, t);
    fields = bank_legal(cfg, src);
    taken = ev_taken[n];
    dropped = ev_dropped[n];
    start_stream(n, cfg);
    waited = 0;
    while (ev_taken[n] == taken && ev_dropped[n] == dropped && waited < 12000) begin
      @(posedge clk);
      waited++;
    end
    began = ev_taken[n] == taken + 1;
    sof_at = src_frames[int'(cfg.source)][$].sof_cycle;
    if (fields && (!src.lens_en || r.ok)) begin
      check(began && ev_dropped[n] == dropped, $sformatf("%s: legal bank and table refused", name));
    end else begin
      check(!began && ev_dropped[n] == dropped + 1 && last_error[n] == ERR_CONFIG,
            $sformatf("%s: illegal bank or table not refused", name));
      if (fields) begin
        int d;
        check(drop_event_cycle[n] - sof_at == 7 + LENS_CHECK_CYCLES,
              $sformatf("%s: table refused %0d cycles after the SOF, expected %0d", name,
                        drop_event_cycle[n] - sof_at, 7 + LENS_CHECK_CYCLES));
        // not blocked: the next SOF is checked again without a commit
        d = ev_dropped[n];
        waited = 0;
        while (ev_dropped[n] == d && ev_taken[n] == taken && waited < 12000) begin
          @(posedge clk);
          waited++;
        end
        check(ev_dropped[n] == d + 1, $sformatf("%s: stream blocked after a table failure", name));
      end else if (src.lens_en) begin
        check(drop_event_cycle[n] - sof_at == 7,
              $sformatf("%s: field rule refused %0d cycles after the SOF", name,
                        drop_event_cycle[n] - sof_at));
      end
    end
    if (began) begin
      expected_error[n] = ERR_ABORT;
      abort(n);
      wait_state(n, STATE_IDLE, 40000);
      expected_error[n] = -1;
    end
  endtask

  task automatic test_lens_rules();
    stream_cfg_t cfg;
    src_cfg_t src;
    lens_table_t t;
    bit began;
    longint plain_delay;
    int random_ok = 0;
    int random_bad = 0;
    run_producer(0, 2, 512, 2000, 3);
    exec_time_max = 0;
    shadow_src[0] = default_src(0);
    cfg = default_stream(0);

    // begin delay without the table
    t = lens_uniform(0, 0);
    src = default_src(0);
    lens_case("plain", 0, cfg, src, t, began);
    plain_delay = frame_lens_start[0] - src_frames[0][$].sof_cycle;

    // zero table: begins LENS_CHECK_CYCLES later, F of the scales, no extents
    src = lens_src(0, 1, t);
    lens_case("zero table", 0, cfg, src, t, began);
    check(frame_lens_start[0] - src_frames[0][$].sof_cycle == plain_delay + LENS_CHECK_CYCLES,
          $sformatf("zero table: frame began %0d cycles after its SOF, %0d without the table",
                    frame_lens_start[0] - src_frames[0][$].sof_cycle, plain_delay));

    // incomplete sweep
    src = lens_src(0, 2, t);
    src.lens_complete = 1'b0;
    lens_case("incomplete", 0, cfg, src, t, began);

    // stretch past 1,024 pixels, each value
    for (int k = 0; k < 4; k++) begin
      src = lens_src(0, k % 3, t);
      src.lens_stretch[16*k+:16] = 16'h8001;
      lens_case($sformatf("stretch %0d", k), 0, cfg, src, t, began);
      src.lens_stretch[16*k+:16] = 16'h8000;
      cfg.way_mask = 8'hff;
      lens_case($sformatf("stretch %0d at the limit", k), 0, cfg, src, t, began);
      cfg.way_mask = default_stream(0).way_mask;
    end

    // B past 704 with a wide mask, and the mask against the lensed F
    src = lens_src(0, 0, t);
    src.lens_stretch.xx = 16'd4608;
    cfg.way_mask = 8'hff;
    lens_case("bytes past 704", 0, cfg, src, t, began);
    src.lens_stretch.xx = 16'd4000;
    lens_case("bytes below 704", 0, cfg, src, t, began);
    cfg.way_mask = default_stream(0).way_mask;
    src = lens_src(0, 1, t);
    src.lens_stretch.yy = 16'd103;
    lens_case("mask below the lensed F", 0, cfg, src, t, began);
    cfg.way_mask = 8'b111;
    lens_case("mask at the lensed F plus one", 0, cfg, src, t, began);
    cfg.way_mask = 8'b1;
    lens_case("mask below F of the scales", 0, cfg, src, t, began);
    cfg.way_mask = default_stream(0).way_mask;

    // crop edges moved outside: left by a column, bottom and right by one grid
    // point inside an edge, top along its own axis
    t = lens_uniform(0, 0);
    for (int b = 0; b < LENS_GRID_Y; b++) t[33 * b + 1].dx = LENS_OFF_W'(-40 * 32);
    src = lens_src(0, 2, t);
    lens_case("left edge out", 0, cfg, src, t, began);
    t = lens_uniform(0, 0);
    t[33 * 9 + 5].dy = LENS_OFF_W'(300 * 32);
    src = lens_src(0, 0, t);
    lens_case("bottom edge out between its ends", 0, cfg, src, t, began);
    t = lens_uniform(0, 0);
    t[33 * 5 + 9].dx = LENS_OFF_W'(800 * 32);
    src = lens_src(0, 1, t);
    lens_case("right edge out between its ends", 0, cfg, src, t, began);
    t = lens_uniform(0, 0);
    t[33 * 1 + 8].dx = LENS_OFF_W'(900 * 32);
    t[33 * 2 + 8].dx = LENS_OFF_W'(900 * 32);
    src = lens_src(0, 2, t);
    lens_case("top edge out along its axis", 0, cfg, src, t, began);
    t = lens_uniform(0, 0);
    t[33 * 1 + 8].dy = LENS_OFF_W'(-100 * 32);
    t[33 * 2 + 8].dy = LENS_OFF_W'(-100 * 32);
    src = lens_src(0, 0, t);
    lens_case("top edge out across", 0, cfg, src, t, began);

    // A smooth bump between the ends of the bottom edge, with a stretch small
    // enough that only the edge rule refuses it.
    cfg = default_stream(0);
    cfg.crop_y = 24'(244 * 256);
    cfg.margin_y = 16'd8;
    cfg.way_mask = 8'hff;
    t = lens_uniform(0, 0);
    for (int b = 14; b < LENS_GRID_Y; b++) begin
      t[33 * b + 5].dy = LENS_OFF_W'((b == 14) ? 120 : 240);
      t[33 * b + 6].dy = LENS_OFF_W'((b == 14) ? 240 : 480);
      t[33 * b + 7].dy = LENS_OFF_W'((b == 14) ? 120 : 240);
    end
    src = lens_src(0, 1, t);
    begin
      lens_result_t r;
      r = lens_check(cfg, src, t);
      check(!r.table_ok && r.footprint < 8 && bank_legal(cfg, src),
            "bump: the case does not isolate the edge rule");
    end
    lens_case("bottom edge out by a bump", 0, cfg, src, t, began);
    cfg = default_stream(0);

    // extents of a legal table
    t = lens_uniform(-5 * 32, -3 * 32);
    src = lens_src(0, 1, t);
    lens_case("uniform shift", 0, cfg, src, t, began);
    t = lens_radial(0.05, 0.01, 0.0);
    src = lens_src(0, 2, t);
    lens_case("barrel", 0, cfg, src, t, began);
    t = lens_radial(-0.05, -0.01, 0.0);
    src = lens_src(0, 0, t);
    lens_case("pincushion", 0, cfg, src, t, began);

    // the largest crop reads the most words, and must finish in its cycles
    cfg = default_stream(0);
    cfg.out_w = 1008;
    cfg.out_h = 496;
    cfg.crop_x = 24'(8 * 256);
    cfg.crop_y = 24'(8 * 256);
    cfg.margin_x = 16'd8;
    cfg.margin_y = 16'd8;
    cfg.dst_pitch = PITCH_W'(1024);
    t = lens_radial(0.01, 0.0, 0.5);
    src = lens_src(0, 1, t);
    begin
      int reads = lens_reads;
      lens_case("largest crop", 0, cfg, src, t, began);
      check(lens_reads - reads >= 180, $sformatf("largest crop: %0d table reads", lens_reads - reads));
    end

    // random tables and crops against the model
    for (int k = 0; k < 40; k++) begin
      lens_result_t r;
      real k1;
      k1 = (real'($urandom_range(400)) - 200.0) / 1000.0;
      t = lens_radial(k1, k1 / 4.0, real'($urandom_range(8)));
      cfg = default_stream(0);
      cfg.scale_x = 18'($urandom_range(18'h0c000, 18'h14000));
      cfg.scale_y = 18'($urandom_range(18'h0c000, 18'h14000));
      cfg.margin_x = 16'($urandom_range(0, 8));
      cfg.margin_y = 16'($urandom_range(0, 8));
      cfg.crop_x = 24'($urandom_range(int'(cfg.margin_x) * 256, 200 * 256));
      cfg.crop_y = 24'($urandom_range(int'(cfg.margin_y) * 256, 80 * 256));
      cfg.way_mask = 8'($urandom_range(0, 1) ? 8'b11 : 8'b111);
      src = lens_src(0, k % 3, t);
      r = lens_check(cfg, src, t);
      if (r.ok && bank_legal(cfg, src)) random_ok++;
      else random_bad++;
      lens_case($sformatf("random %0d", k), 0, cfg, src, t, began);
    end
    check(random_ok >= 5 && random_bad >= 5,
          $sformatf("lens rules: %0d legal and %0d illegal random tables", random_ok, random_bad));
    check(lens_begun[0] >= 8, $sformatf("lens rules: %0d frames with the table began", lens_begun[0]));
  endtask

  // Stretch limit alone: a grid of 1/1024 cell per pixel keeps B and F small
  // with every stretch value at 1,024 pixels, so only the stretch rule can
  // refuse a value one step past it.
  task automatic test_lens_stretch();
    stream_cfg_t cfg;
    src_cfg_t src;
    lens_table_t t;
    lens_result_t r;
    bit began;
    int legal_began = 0;
    run_producer(0, 2, 512, 2000, 3);
    exec_time_max = 0;
    shadow_src[0] = default_src(0);
    cfg = default_stream(0);
    cfg.way_mask = 8'hff;
    t = lens_uniform(0, 0);
    for (int k = 0; k < 4; k++) begin
      src = lens_src(0, k % 3, t);
      src.lens_scale_x = LENS_SCALE_W'(1 << 14);
      src.lens_scale_y = LENS_SCALE_W'(1 << 14);
      src.lens_stretch = '0;
      src.lens_stretch[16*k+:16] = 16'h8000;
      r = lens_check(cfg, src, t);
      check(r.ok && bank_legal(cfg, src),
            $sformatf("stretch %0d at the limit: the case breaks another rule", k));
      lens_case($sformatf("stretch %0d at the limit, small grid", k), 0, cfg, src, t, began);
      if (began) legal_began++;
      src.lens_stretch[16*k+:16] = 16'h8001;
      r = lens_check(cfg, src, t);
      check(!r.ok && ways_fit(cfg.way_mask, r.footprint),
            $sformatf("stretch %0d past the limit: the model keeps it or refuses it by F", k));
      lens_case($sformatf("stretch %0d past the limit, small grid", k), 0, cfg, src, t, began);
    end
    check(legal_began == 4, $sformatf("stretch limit: %0d of 4 frames at the limit began", legal_began));
  endtask

  // Held banks: a source whose table changes at every frame, a bulk stream
  // running behind and a preview re-reading the last complete frame twice a
  // frame. Firmware takes only banks that are not held, and every frame must
  // end with the table it was checked with.
  task automatic test_lens_held();
    stream_cfg_t bulk;
    stream_cfg_t preview;
    int writes = 0;
    int refused = 0;
    int frames;
    queue_check_on = 1;
    lens_exact_on = 1;
    run_producer(0, 3, 512, 1400, 3);
    exec_time_min = 40;
    exec_time_max = 60;
    shadow_src[0] = lens_src(0, 0, lens_uniform(-2 * 32, -2 * 32));
    lens_table[0][0] = lens_uniform(-2 * 32, -2 * 32);
    bulk = default_stream(0);
    bulk.out_w = 512;
    bulk.out_h = 448;
    preview = default_stream(1);
    preview.cls = CLASS_PREVIEW;
    preview.trigger = TRIG_EXT;
    preview.trig_rows = 13'd4095;
    shadow_stream[0] = bulk;
    shadow_stream[1] = preview;
    commit(4'b0011);
    frames = 0;
    while (frames < 24) begin
      logic [LENS_BANKS-1:0] busy;
      int pick;
      wait_sof_edge(0);
      frames++;
      // preview triggers at twice the source rate
      fork
        begin
          wait_cycles(300);
          pulse_trigger(1);
          wait_cycles(900);
          pulse_trigger(1);
        end
      join_none
      // firmware writes the next table late in the frame, so that its commit
      // does not restart a frame begin of the bulk stream
      wait_cycles(2000);
      // firmware: the next shadow bank is one that nothing holds
      busy = lens_held[0];
      busy[src_act[0].lens_bank] = 1'b1;
      if (src_pend_v[0]) busy[src_pend[0].lens_bank] = 1'b1;
      pick = -1;
      for (int b = LENS_BANKS - 1; b >= 0; b--) if (!busy[b]) pick = b;
      if (pick < 0) begin
        refused++;
      end else begin
        lens_table_t t;
        writes++;
        t = lens_uniform(-(1 + writes % 20) * 32, -(1 + (writes * 7) % 20) * 32);
        lens_table[0][pick] = t;
        shadow_src[0] = lens_src(0, pick, t);
        commit(4'b0001);
      end
    end
    // let everything finish, then only the records hold banks
    prod_on[0] = 0;
    wait_cycles(30000);
    $display("held banks: taken %0d %0d dropped %0d %0d skipped %0d %0d error %0d", ev_taken[0], ev_taken[1],
             ev_dropped[0], ev_dropped[1], ev_skipped[0], ev_skipped[1], last_error[0]);
    check(writes >= 12, $sformatf("held banks: %0d tables written, %0d frames without a free bank", writes, refused));
    check(lens_begun[0] >= 8 && lens_begun[1] >= 8,
          $sformatf("held banks: %0d bulk and %0d preview frames with the table", lens_begun[0], lens_begun[1]));
    check(lens_frame_only[0] > 1000,
          $sformatf("held banks: the bulk frame held a bank no record named for %0d cycles", lens_frame_only[0]));
    check(lens_exact_checks > 1000, $sformatf("held banks: %0d exact checks", lens_exact_checks));
    check(lens_held_checks > 10000, $sformatf("held banks: %0d checks", lens_held_checks));
  endtask

  // Table checks of the four streams at once, two on each source, with the
  // sources' SOFs a few cycles apart so that the checks start in different
  // phases of the port slots. Every stream has its own crop and every source
  // its own table, and each verdict, and its cycle, must be that stream's.
  task automatic test_lens_streams();
    stream_cfg_t cfg[NS];
    src_cfg_t src[NSRC];
    lens_table_t t[NSRC];
    lens_result_t r[NS];
    bit expect_begin[NS];
    bit expect_late[NS];
    int begun_count = 0;
    int late_count = 0;
    int rounds = 16;
    exec_time_max = 0;
    shadow_src[0] = default_src(0);
    shadow_src[1] = default_src(1);
    run_producer(0, 2, 512, 2000, 3);
    wait_cycles(3);
    run_producer(1, 2, 512, 2000, 3);
    for (int round = 0; round < rounds; round++) begin
      int taken[NS];
      int dropped[NS];
      // commit between the checks of two SOFs, with every stream idle or refused
      wait_sof_edge(0);
      wait_cycles(1100);
      // uniform shifts and mild tables mostly begin, strong ones mostly not
      for (int s = 0; s < NSRC; s++) begin
        real k1;
        if ((round + s) % 3 == 0) begin
          t[s] = lens_uniform((int'($urandom_range(0, 12)) - 6) * 32, (int'($urandom_range(0, 12)) - 6) * 32);
        end else if ((round + s) % 3 == 1) begin
          k1 = (real'($urandom_range(60)) - 30.0) / 1000.0;
          t[s] = lens_radial(k1, k1 / 4.0, real'($urandom_range(2)));
        end else begin
          k1 = (real'($urandom_range(400)) - 200.0) / 1000.0;
          t[s] = lens_radial(k1, k1 / 4.0, real'($urandom_range(8)));
        end
        src[s] = lens_src(s, round % 3, t[s]);
        if ($urandom_range(0, 5) == 0) src[s].lens_stretch.yy = 16'h8001;
        // A grid of 1/1024 cell per pixel puts every crop in one cell, so each
        // vertical edge has both corners in one cell row, and the extents come
        // from the corners alone.
        if (round % 4 == 2) begin
          t[s] = lens_uniform(-(2 + 5 * s + int'($urandom_range(0, 3))) * 32,
                              (int'($urandom_range(0, 4)) - 2 - 3 * s) * 32);
          src[s] = lens_src(s, round % 3, t[s]);
          src[s].lens_scale_x = LENS_SCALE_W'(1 << 14);
          src[s].lens_scale_y = LENS_SCALE_W'(1 << 14);
        end
        lens_table[s][round % 3] = t[s];
        shadow_src[s] = src[s];
      end
      for (int n = 0; n < NS; n++) begin
        cfg[n] = default_stream(n);
        cfg[n].source = SOURCE_W'(n % 2);
        cfg[n].scale_x = 18'($urandom_range(18'h0c000, 18'h14000));
        cfg[n].scale_y = 18'($urandom_range(18'h0c000, 18'h14000));
        cfg[n].margin_x = 16'($urandom_range(0, 8));
        cfg[n].margin_y = 16'($urandom_range(0, 8));
        cfg[n].crop_x = 24'($urandom_range(int'(cfg[n].margin_x) * 256, 200 * 256));
        cfg[n].crop_y = 24'($urandom_range(int'(cfg[n].margin_y) * 256, 80 * 256));
        r[n] = lens_check(cfg[n], src[n % 2], t[n % 2]);
        expect_begin[n] = bank_legal(cfg[n], src[n % 2]) && r[n].ok;
        expect_late[n] = bank_legal(cfg[n], src[n % 2]) && !r[n].ok;
        taken[n] = ev_taken[n];
        dropped[n] = ev_dropped[n];
        shadow_stream[n] = cfg[n];
      end
      commit(4'b1111);
      fork
        begin
          for (int n = 0; n < NS; n++) begin
            automatic int m = n;
            fork
              begin
                int waited = 0;
                longint sof_at;
                string name;
                name = $sformatf("streams round %0d stream %0d", round, m);
                while (ev_taken[m] == taken[m] && ev_dropped[m] == dropped[m] && waited < 12000) begin
                  @(posedge clk);
                  waited++;
                end
                sof_at = src_frames[m % 2][$].sof_cycle;
                if (expect_begin[m]) begin
                  check(ev_taken[m] == taken[m] + 1 && ev_dropped[m] == dropped[m],
                        $sformatf("%s: legal bank and table refused", name));
                end else begin
                  check(ev_taken[m] == taken[m] && ev_dropped[m] == dropped[m] + 1
                        && last_error[m] == ERR_CONFIG,
                        $sformatf("%s: illegal bank or table not refused", name));
                  if (expect_late[m]) begin
                    check(drop_event_cycle[m] - sof_at == 7 + LENS_CHECK_CYCLES,
                          $sformatf("%s: table refused %0d cycles after the SOF, expected %0d", name,
                                    drop_event_cycle[m] - sof_at, 7 + LENS_CHECK_CYCLES));
                  end
                end
              end
            join_none
          end
          wait fork;
        end
      join
      for (int n = 0; n < NS; n++) begin
        if (ev_taken[n] != taken[n]) begin
          begun_count++;
          expected_error[n] = ERR_ABORT;
          abort(n);
          wait_state(n, STATE_IDLE, 40000);
          expected_error[n] = -1;
        end else if (expect_late[n]) begin
          late_count++;
        end
      end
    end
    $display("lens streams: %0d frames began, %0d tables refused at the second pass", begun_count,
             late_count);
    check(begun_count >= 8 && late_count >= 8,
          $sformatf("lens streams: %0d frames began and %0d tables refused", begun_count, late_count));
  endtask

  // EVENT STAMP
  // Triggers pulsed here note the timebase of the cycle in which they are high
  // at the port; the monitor checks the stamp and reread flag of every frame.
  logic [STAMP_W-1:0] trigger_at;

  task automatic stamp_trigger(input int n);
    trigger[n] <= 1'b1;
    @(posedge clk);
    trigger_at = timebase;
    trigger[n] <= 1'b0;
  endtask

  task automatic wait_begin(input int n, input int limit);
    int taken = ev_taken[n];
    int waited = 0;
    while (ev_taken[n] == taken && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(ev_taken[n] == taken + 1, $sformatf("stream %0d: no frame began within %0d cycles", n, limit));
  endtask

  task automatic test_stamp();
    stream_cfg_t sof_cfg;
    stream_cfg_t ext_cfg;
    logic [STAMP_W-1:0] first_at;
    int checks_before;
    run_producer(0, 4, 512, 300, 3);
    sof_cfg = default_stream(0);
    ext_cfg = default_stream(1);
    ext_cfg.trigger = TRIG_EXT;
    ext_cfg.trig_rows = 200;
    shadow_stream[0] = sof_cfg;
    shadow_stream[1] = ext_cfg;
    commit(4'b0011);

    // SOF events carry the SOF stamp of the frame that starts
    repeat (3) begin
      wait_begin(0, 6000);
      check(frame[0].event_stamp == frame[0].sof_stamp && !frame[0].reread,
            "stamp: SOF event without the SOF stamp of its frame");
      check(frame[0].event_stamp == src_frames[0][$].stamp, "stamp: SOF stamp of an older frame");
    end

    // a trigger with enough rows takes the frame being written
    wait_rows(0, 250);
    stamp_trigger(1);
    wait_begin(1, 200);
    check(frame[1].event_stamp == trigger_at && !frame[1].reread,
          $sformatf("stamp: trigger stamp %0d, expected %0d", frame[1].event_stamp, trigger_at));
    wait_state(1, STATE_IDLE, 20000);

    // too few rows: the last complete frame, which is re-read
    wait_sof_edge(0);
    wait_rows(0, 20);
    stamp_trigger(1);
    wait_begin(1, 200);
    check(frame[1].event_stamp == trigger_at && frame[1].reread,
          "stamp: early trigger not marked as a re-read");
    check(frame[1].sof_stamp == src_frames[0][src_frames[0].size() - 2].stamp,
          "stamp: early trigger did not take the last complete frame");

    // a trigger in the SOF cycle sees no rows of the new frame
    wait_state(1, STATE_IDLE, 20000);
    wait_sof_edge(0);
    trigger[1] <= 1'b1;
    @(posedge clk);
    trigger_at = timebase;
    trigger[1] <= 1'b0;
    wait_begin(1, 200);
    check(frame[1].event_stamp == trigger_at && frame[1].reread,
          "stamp: trigger in the SOF cycle not stamped as a re-read");

    // a newer trigger replaces the waiting one, stamp and all
    wait_state(1, STATE_IDLE, 20000);
    wait_rows(0, 250);
    stamp_trigger(1);
    wait_begin(1, 200);
    stamp_trigger(1);
    first_at = trigger_at;
    wait_cycles(5);
    stamp_trigger(1);
    check(stream_state[1] == STATE_RUNNING, "stamp: frame ended before the second trigger");
    wait_begin(1, 20000);
    check(frame[1].event_stamp == trigger_at && frame[1].event_stamp != first_at,
          "stamp: the replaced trigger's stamp reached the frame");

    // the stamp is carried whatever ll_en is
    ext_cfg.ll_en = 1'b1;
    ext_cfg.eis_en = 1'b1;
    wait_state(1, STATE_IDLE, 20000);
    start_stream(1, ext_cfg);
    wait_cycles(10);
    wait_rows(0, 250);
    stamp_trigger(1);
    wait_begin(1, 200);
    check(frame[1].event_stamp == trigger_at, "stamp: late-latch bank lost the trigger stamp");

    checks_before = stamp_checks;
    wait_state(1, STATE_IDLE, 20000);
    wait_cycles(20);
    check(stamp_checks >= 10 && reread_checks >= 2,
          $sformatf("stamp: the monitor compared %0d stamps and %0d re-reads", stamp_checks,
                    reread_checks));
    check_skips(0);
    check_skips(1);
    check(ev_dropped[0] == 0 && ev_dropped[1] == 0, "stamp: no drop expected");
  endtask

  // LATE LATCH AND THE CHECK
  // Commits a bank and waits for its begin or refusal. after is the cycle of
  // the frame begin or of the frame_dropped event, counted from the SOF at the
  // port. A frame that begins is aborted again.
  task automatic budget_run(input stream_cfg_t cfg, input src_cfg_t src, input lens_table_t t,
                            output bit began, output longint after);
    int taken;
    int dropped;
    int waited;
    longint sof_at;
    lens_table[int'(cfg.source)][src.lens_bank] = t;
    shadow_src[int'(cfg.source)] = src;
    taken = ev_taken[0];
    dropped = ev_dropped[0];
    start_stream(0, cfg);
    waited = 0;
    while (ev_taken[0] == taken && ev_dropped[0] == dropped && waited < 12000) begin
      @(posedge clk);
      waited++;
    end
    began = ev_taken[0] == taken + 1;
    sof_at = src_frames[int'(cfg.source)][$].sof_cycle;
    after = began ? frame_lens_start[0] - sof_at : drop_event_cycle[0] - sof_at;
    check(began || (ev_dropped[0] == dropped + 1 && last_error[0] == ERR_CONFIG),
          "budget: bank neither began nor was refused with ERR_CONFIG");
    if (began) begin
      expected_error[0] = ERR_ABORT;
      abort(0);
      wait_state(0, STATE_IDLE, 40000);
      expected_error[0] = -1;
    end
  endtask

  // After a refusal, whether the next SOF is checked again without a commit.
  task automatic budget_blocked(input string name, input bit blocked);
    int d = ev_dropped[0];
    int t = ev_taken[0];
    wait_cycles(3024 + 1100);
    if (blocked) begin
      check(ev_dropped[0] == d && ev_taken[0] == t, $sformatf("%s: stream not blocked", name));
    end else begin
      check(ev_dropped[0] > d, $sformatf("%s: stream blocked after a table failure", name));
    end
  endtask

  task automatic budget_expect(input string name, input bit began, input longint after,
                               input bit expect_began, input longint expect_after);
    check(began == expect_began, $sformatf("%s: %s, expected %s", name, began ? "began" : "refused",
                                           expect_began ? "a begin" : "a refusal"));
    check(after == expect_after, $sformatf("%s: %0d cycles after the SOF, expected %0d", name, after,
                                           expect_after));
  endtask

  // Whether the smoother has to lower ll_budget for this bank. The shift per
  // radian of budget is at least 113/32 times the focal length on each axis, so
  // a budget above 32 2^20 margin / (113 f) cannot be held on that axis.
  function automatic bit budget_over_margin(input stream_cfg_t b, input src_cfg_t src);
    longint need_x = 113 * longint'(b.ll_budget) * longint'(src.fx);
    longint need_y = 113 * longint'(b.ll_budget) * longint'(src.fy);
    longint room_x = 32 * (longint'(b.margin_x) << 36);
    longint room_y = 32 * (longint'(b.margin_y) << 36);
    return (need_x > room_x) || (need_y > room_y);
  endfunction

  // A bank with ll_en set and eis_en clear is checked as any other, whatever
  // its budget: it begins in the cycle of the same bank with ll_en clear and
  // is refused only for the rules of the check table.
  task automatic budget_pair(input string name, input stream_cfg_t cfg, input src_cfg_t src,
                             input lens_table_t t, input longint expect_after);
    bit began;
    longint after;
    longint clear_after;
    check(budget_over_margin(cfg, src), $sformatf("budget: %s: the margin holds the budget", name));
    cfg.eis_en = 1'b0;
    cfg.ll_en = 1'b0;
    budget_run(cfg, src, t, began, clear_after);
    budget_expect({name, ", ll_en clear"}, began, clear_after, 1'b1, expect_after);
    cfg.ll_en = 1'b1;
    budget_run(cfg, src, t, began, after);
    budget_expect({name, ", ll_en set"}, began, after, 1'b1, clear_after);
    cfg.eis_en = 1'b1;
    budget_run(cfg, src, t, began, after);
    budget_expect({name, ", ll_en and eis_en set"}, began, after, 1'b1, clear_after);
  endtask

  task automatic test_budget();
    stream_cfg_t base;
    stream_cfg_t cfg;
    src_cfg_t src;
    src_cfg_t table_src;
    lens_table_t zero;
    lens_table_t t;
    lens_result_t r;
    bit began;
    longint after;
    longint plain;
    int margins[4][2] = '{'{0, 0}, '{2, 16}, '{16, 2}, '{16, 16}};
    run_producer(0, 2, 512, 2000, 3);
    exec_time_max = 0;
    src = default_src(0);
    shadow_src[0] = src;
    zero = lens_uniform(0, 0);
    base = default_stream(0);

    // begin of the plain bank
    budget_run(base, src, zero, began, plain);
    check(began, "budget: plain bank refused");
    $display("budget: plain bank begins %0d cycles after the SOF", plain);

    // the largest budget over small margins, and the smallest over none
    for (int k = 0; k < 4; k++) begin
      cfg = base;
      cfg.margin_x = 16'(margins[k][0]);
      cfg.margin_y = 16'(margins[k][1]);
      cfg.ll_budget = 16'hFFFF;
      budget_pair($sformatf("budget 65535, margins %0d %0d", margins[k][0], margins[k][1]), cfg,
                  src, zero, plain);
    end
    cfg = base;
    cfg.margin_x = '0;
    cfg.margin_y = '0;
    cfg.ll_budget = 16'd1;
    budget_pair("budget 1, no margin", cfg, src, zero, plain);

    // a field rule with late latch reports in the cycle of any other bank
    cfg = base;
    cfg.ll_en = 1'b1;
    cfg.ll_budget = 16'hFFFF;
    cfg.out_w = 13'd250;
    budget_run(cfg, src, zero, began, after);
    budget_expect("field rule with late latch", began, after, 1'b0, 7);
    budget_blocked("field rule with late latch", 1'b1);

    // with the table, whose extents take part of the small margins
    for (int k = 0; k < 2; k++) begin
      t = (k == 0) ? lens_uniform(32, -64) : lens_uniform(-64, 32);
      table_src = lens_src(0, 1 + k, t);
      cfg = base;
      cfg.margin_x = 16'd2;
      cfg.margin_y = 16'd2;
      cfg.ll_budget = 16'hFFFF;
      r = lens_check(cfg, table_src, t);
      check(r.ok && r.ex == ((k == 0) ? 256 : 512) && r.ey == ((k == 0) ? 512 : 256),
            $sformatf("budget: table model ok %0b ex %0d ey %0d", r.ok, r.ex, r.ey));
      budget_pair($sformatf("table %0d, budget 65535", k), cfg, table_src, t,
                  plain + LENS_CHECK_CYCLES);
    end
    cfg.margin_x = '0;
    cfg.margin_y = '0;
    budget_pair("table, no margin", cfg, table_src, t, plain + LENS_CHECK_CYCLES);

    // a table rule and a field rule of a late-latch bank with the table
    cfg.ll_en = 1'b1;
    table_src.lens_complete = 1'b0;
    budget_run(cfg, table_src, t, began, after);
    budget_expect("table rule with late latch", began, after, 1'b0, 7 + LENS_CHECK_CYCLES);
    budget_blocked("table rule with late latch", 1'b0);
    table_src.lens_complete = 1'b1;
    cfg.out_h = 13'd255;
    budget_run(cfg, table_src, t, began, after);
    budget_expect("field rule with the table", began, after, 1'b0, 7);
  endtask

  task automatic run_test(input string name);
    string cause;
    case (name)
      "sched_basic": test_basic();
      "sched_lens_rules": test_lens_rules();
      "sched_lens_held": test_lens_held();
      "sched_lens_stretch": test_lens_stretch();
      "sched_lens_streams": test_lens_streams();
      "sched_trigger": test_trigger();
      "sched_skip": test_skip();
      "sched_drr": test_drr();
      "sched_preview": test_preview();
      "sched_hold": begin
        if (!$value$plusargs("case=%s", cause)) cause = "taken";
        test_name = {name, "_", cause};
        test_hold(cause);
      end
      "sched_drop": begin
        if (!$value$plusargs("cause=%s", cause)) cause = "rd_resp";
        test_name = {name, "_", cause};
        test_drop(cause);
      end
      "sched_drain_stuck": test_drain_stuck();
      "sched_abort_inflight": test_abort_inflight();
      "sched_config": test_config();
      "sched_handover": test_handover();
      "sched_srcgen": test_srcgen();
      "sched_commit_sof": test_commit_sof();
      "sched_commit_activate": test_commit_activate();
      "sched_reset": test_reset();
      "sched_collide": test_collide();
      "sched_overwrite": test_overwrite();
      "sched_disable": test_disable();
      "sched_sof_pair": test_sof_pair();
      "sched_count_wrap": test_count_wrap();
      "sched_reserve": test_reserve();
      "sched_ways_cross": begin
        if (!$value$plusargs("case=%s", cause)) cause = "first0";
        test_name = {name, "_", cause};
        test_ways_cross(cause);
      end
      "sched_ways_kept": test_ways_kept();
      "sched_ways_random": test_ways_random();
      "sched_ways_fallback": begin
        if (!$value$plusargs("case=%s", cause)) cause = "ways";
        test_name = {name, "_", cause};
        test_ways_fallback(cause);
      end
      "sched_ways_example": begin
        if (!$value$plusargs("case=%s", cause)) cause = "idle";
        test_name = {name, "_", cause};
        test_ways_example(cause);
      end
      "sched_random": test_random();
      "sched_stamp": test_stamp();
      "sched_budget": test_budget();
      "sched_band": begin
        string kind;
        if (!$value$plusargs("case=%s", kind)) kind = "rtl";
        test_band(kind);
      end
      default: check(0, $sformatf("unknown test %s", name));
    endcase
  endtask
