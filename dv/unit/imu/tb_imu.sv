// Testbench of the IMU ingress against the bit-exact ingress model.
module tb_imu;

  import kv_pkg::*;
  import orient_tb_pkg::*;
  import tb_unit_pkg::*;

  localparam int PERIOD = 128;
  localparam int FIFO_DEPTH = 4;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic                         tvalid;
  logic                         tready;
  logic        [IMU_DATA_W-1:0] tdata;
  logic        [   STAMP_W-1:0] timebase;
  imu_cfg_t                     imu_cfg;
  logic                         sample_valid;
  imu_sample_t                  sample;
  logic                         gap_event;

  kv_imu_ingress u_imu_ingress (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tvalid      (tvalid),
      .o_tready      (tready),
      .i_tdata       (tdata),
      .i_timebase    (timebase),
      .i_imu_cfg     (imu_cfg),
      .o_sample_valid(sample_valid),
      .o_sample      (sample),
      .o_gap_event   (gap_event)
  );

  // TEST STATE
  string         test_name;
  string         test_mode;
  longint        cycle;
  longint        watchdog_limit;
  tb_tally       tally = new();
  int            num_samples;
  imu_settings   settings;
  ingress_model  model;
  ingress_sample expected                                                  [$];
  int            outstanding;  // accepted and not yet out of the ingress
  int            gaps_expected;
  int            gaps_seen;
  int            samples_seen;
  int            full_cycles;  // cycles with tready low while out of reset
  longint        last_out_cycle;
  int            count_next;
  int            tick_step;
  logic          rst_before = 1'b0;
  longint        last_elapsed;
  bit            last_discarded = 1'b0;
  longint        expected_last_stamp;
  bit            expected_last_stamp_valid = 1'b0;
  ingress_sample first_out;  // first sample the ingress passed on

  function automatic void check(bit ok, string what);
    tally.check(ok, $sformatf("%s: cycle %0d: %s", test_name, cycle, what));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    timebase <= timebase + STAMP_W'(tick_step);
    if (cycle > watchdog_limit)
      $fatal(1, "%s: watchdog expired after %0d cycles", test_name, cycle);
  end

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      longint raw[3];
      ingress_sample smp;
      for (int i = 0; i < 3; i++) raw[i] = longint'($signed(tdata[i*32+:32]));
      smp = model.process(raw, int'(tdata[111:96]), longint'(timebase));
      if (smp.gap || smp.discarded) gaps_expected++;
      last_discarded = smp.discarded;
      if (!smp.discarded) begin
        if (expected_last_stamp_valid) last_elapsed = smp.stamp - expected_last_stamp;
        expected_last_stamp = smp.stamp;
        expected_last_stamp_valid = 1'b1;
        expected.push_back(smp);
      end
      outstanding++;
    end
    if (rst_n) begin
      // ready drops only when the FIFO holds four samples, after the first cycle out of reset
      if (!tready && rst_before) begin
        full_cycles++;
        check(outstanding >= FIFO_DEPTH, $sformatf("ready low with %0d samples inside", outstanding
              ));
      end
      if (gap_event) gaps_seen++;
    end
    if (rst_n && sample_valid) begin
      ingress_sample e;
      bit ok;
      samples_seen++;
      check(last_out_cycle < 0 || cycle - last_out_cycle >= PERIOD, $sformatf(
            "samples %0d cycles apart", cycle - last_out_cycle));
      last_out_cycle = cycle;
      if (first_out == null) begin
        first_out       = new();
        first_out.stamp = longint'(sample.stamp);
        first_out.dt    = longint'(sample.dt);
        first_out.gap   = sample.gap;
      end
      if (expected.size() == 0) begin
        check(0, "sample out with none expected");
      end else begin
        e  = expected.pop_front();
        ok = (sample.stamp == 64'(e.stamp)) && (sample.dt == 32'(e.dt)) && (sample.gap == e.gap);
        for (int s = 0; s < 2; s++) begin
          for (int r = 0; r < 3; r++) ok &= (sample.rate[s][r] == 32'(e.rate[s][r]));
        end
        check(ok, $sformatf(
              "sample stamp %0d dt %0d gap %0b rate %0d, expected %0d %0d %0b %0d",
              sample.stamp,
              sample.dt,
              sample.gap,
              $signed(
                  sample.rate[0][0]
              ),
              e.stamp,
              e.dt,
              e.gap,
              e.rate[0][0]
              ));
      end
    end
  end

  // The ingress has taken a sample off its FIFO once the sample or its discard shows.
  always @(posedge clk) begin
    rst_before <= rst_n;
    if (rst_n && (sample_valid || (gap_event && !sample_valid))) outstanding--;
  end

  // DRIVER
  task automatic send(longint raw[3], int count);
    @(negedge clk);
    for (int i = 0; i < 3; i++) tdata[i*32+:32] = 32'(raw[i]);
    tdata[111:96] = 16'(count);
    tdata[127:112] = 16'($urandom);
    tvalid = 1'b1;
    do @(posedge clk); while (!tready);
    @(negedge clk);
    tvalid = 1'b0;
  endtask

  function automatic longint random_raw();
    unique case ($urandom_range(
        9
    ))
      0: return 64'sd2147483647;
      1: return -64'sd2147483648;
      2: return 0;
      default: return longint'($signed(32'($urandom_range(4000000)) - 32'd2000000));
    endcase
  endfunction

  task automatic send_random(int gap_chance, int burst);
    longint raw[3];
    for (int i = 0; i < 3; i++) raw[i] = random_raw();
    if ($urandom_range(99) < gap_chance) count_next += 1 + $urandom_range(3);
    send(raw, count_next % 65536);
    count_next++;
    if (!burst) repeat (PERIOD + $urandom_range(40)) @(posedge clk);
  endtask

  task automatic randomize_settings(bit extremes);
    settings.bias[0] = extremes ? -64'sd2147483648 : longint'($urandom_range(200000)) - 100000;
    settings.bias[1] = extremes ? 64'sd2147483647 : longint'($urandom_range(200000)) - 100000;
    settings.bias[2] = longint'($urandom_range(200000)) - 100000;
    settings.group_delay = longint'($urandom_range(300000));
    settings.gap_limit = ($urandom_range(3) == 0) ? 0 : 40000 + longint'($urandom_range(40000));
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 9; k++) begin
        settings.mount[s][k] = extremes ? ((k % 2 == 0) ? 131071 : -131072)
                                        : longint'($urandom_range(262143)) - 131072;
      end
    end
    imu_cfg = settings.pack();
  endtask

  // Samples one fixed spacing apart. Once two of them show the same stamp
  // difference, the gap limit is set to that difference and then to one tick
  // less, and only the second of those samples is a gap.
  task automatic send_fixed(longint raw[3]);
    send(raw, count_next % 65536);
    count_next++;
    repeat (PERIOD + 10) @(posedge clk);
  endtask

  task automatic gap_limit_edge();
    longint raw[3];
    longint saved;
    longint spacing;
    int gaps_before;
    saved = settings.gap_limit;
    settings.gap_limit = 0;
    imu_cfg = settings.pack();
    for (int i = 0; i < 3; i++) raw[i] = random_raw();
    send_fixed(raw);
    spacing = -1;
    for (int tries = 0; tries < 12 && (spacing != last_elapsed || last_discarded); tries++) begin
      spacing = last_elapsed;
      send_fixed(raw);
    end
    check(spacing == last_elapsed && !last_discarded, "fixed spacing never settled");
    for (int step = 0; step < 2; step++) begin
      settings.gap_limit = spacing - step;
      imu_cfg = settings.pack();
      gaps_before = gaps_expected;
      send_fixed(raw);
      check(last_elapsed == spacing, "spacing moved during the limit check");
      check(gaps_expected == gaps_before + step, $sformatf(
            "difference %0d with limit %0d: %0d gaps",
            spacing,
            settings.gap_limit,
            gaps_expected - gaps_before
            ));
    end
    settings.gap_limit = saved;
    imu_cfg = settings.pack();
  endtask

  // Samples every 150 cycles from cycle 21 of a timebase that counts the clock from zero at the
  // release of reset. Those accepted before the timebase reaches the group delay are discarded.
  task automatic timebase_from_zero();
    longint raw[3];
    longint when;
    longint first_when;
    int early;
    int gaps_before;
    early = 0;
    first_when = -1;
    for (int k = 0; k < num_samples; k++) begin
      when = 21 + 150 * longint'(k);
      if (when < settings.group_delay) early++;
      else if (first_when < 0) first_when = when;
      for (int i = 0; i < 3; i++) raw[i] = random_raw();
      send_at(when, raw, k % 65536);
    end
    repeat (PERIOD * (FIFO_DEPTH + 3)) @(posedge clk);
    check(first_out != null, "no sample passed on");
    if (first_out != null) begin
      check(first_out.stamp == first_when - settings.group_delay && first_out.dt == 0
            && !first_out.gap, $sformatf(
            "first sample stamp %0d dt %0d gap %0b, expected stamp %0d dt 0 gap 0",
            first_out.stamp,
            first_out.dt,
            first_out.gap,
            first_when - settings.group_delay
            ));
    end
    check(gaps_seen == early, $sformatf(
          "%0d gap events for %0d samples before the group delay", gaps_seen, early));
    check(samples_seen == num_samples - early, $sformatf(
          "%0d samples passed on, expected %0d", samples_seen, num_samples - early));

    // Stamps compare unsigned, so a jump of more than 2^63 ticks is a long gap, not a step back.
    gaps_before = gaps_seen;
    @(negedge clk);
    timebase = timebase + (64'd1 << 63);
    when = longint'(timebase) + 20;
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 3; i++) raw[i] = random_raw();
      send_at(when + 150 * longint'(k), raw, (num_samples + k) % 65536);
    end
    repeat (PERIOD * (FIFO_DEPTH + 3)) @(posedge clk);
    check(samples_seen == num_samples - early + 2, "a sample after the long jump was lost");
    check(gaps_seen == gaps_before + 1, $sformatf(
          "%0d gap events over the long jump, expected 1", gaps_seen - gaps_before));
  endtask

  task automatic send_at(longint when, longint raw[3], int count);
    do @(negedge clk); while (timebase != 64'(when));
    for (int i = 0; i < 3; i++) tdata[i*32+:32] = 32'(raw[i]);
    tdata[111:96] = 16'(count);
    tdata[127:112] = 16'($urandom);
    tvalid = 1'b1;
    #1;
    check(tready, $sformatf("ready low for the sample at timebase %0d", when));
    @(negedge clk);
    tvalid = 1'b0;
  endtask

  initial begin
    cycle = 0;
    timebase = 64'hffff_fff0_fff0_0000;  // the low word wraps during the test
    tick_step = 300;
    tvalid = 1'b0;
    tdata = '0;
    outstanding = 0;
    gaps_expected = 0;
    gaps_seen = 0;
    samples_seen = 0;
    full_cycles = 0;
    last_out_cycle = -1;
    count_next = 0;
    if (!$value$plusargs("test=%s", test_mode)) test_mode = "exact";
    if (!$value$plusargs("name=%s", test_name)) test_name = {"imu_", test_mode};
    if (!$value$plusargs("samples=%d", num_samples)) num_samples = 400;
    watchdog_limit = longint'(num_samples) * 400 + 20000;
    settings = new();
    model = new(settings);
    randomize_settings(0);
    if (test_mode == "timebase_zero") begin
      if (!$value$plusargs("group_delay=%d", settings.group_delay)) settings.group_delay = 3000;
      settings.gap_limit = 40000;
      imu_cfg = settings.pack();
    end

    repeat (4) @(posedge clk);
    #1;
    check(!tready, "ready in reset");
    rst_n = 1'b1;
    if (test_mode == "timebase_zero") begin
      timebase  = '0;
      tick_step = 1;
    end
    check(!tready, "ready in the first cycle after reset");

    unique case (test_mode)
      "exact": begin
        for (int k = 0; k < num_samples; k++) begin
          if (k % 100 == 50) randomize_settings(k % 200 == 50);
          send_random(5, 0);
        end
      end
      "burst": begin
        // back-to-back beats fill the FIFO, so ready must drop and recover
        for (int k = 0; k < num_samples; k++) send_random(0, (k % 40) < 20);
        check(full_cycles > 0, "the FIFO never filled");
      end
      "gap": begin
        settings.gap_limit = 50000;
        imu_cfg = settings.pack();
        for (int k = 0; k < num_samples; k++) begin
          if (k % 20 == 10) gap_limit_edge();
          if (k % 17 == 5) timebase = timebase + 64'(60000 + $urandom_range(100000));
          if (k % 29 == 9) begin
            // stamps that go backwards are discarded
            settings.group_delay += 200000;
            imu_cfg = settings.pack();
          end
          send_random(10, 0);
        end
      end
      "reset": begin
        for (int k = 0; k < num_samples / 2; k++) send_random(2, (k % 10) < 5);
        fork
          send_random(0, 1);
        join_none
        repeat ($urandom_range(3)) @(posedge clk);
        #1;
        rst_n = 1'b0;
        @(posedge clk);
        #1;
        check(!tready, "ready in reset");
        repeat (3) @(posedge clk);
        disable fork;
        tvalid = 1'b0;
        expected.delete();
        outstanding = 0;
        model.reset();
        #1;
        rst_n = 1'b1;
        check(!tready, "ready in the first cycle after reset");
        last_out_cycle = -1;
        gaps_expected  = gaps_seen;
        for (int k = 0; k < num_samples / 2; k++) send_random(2, (k % 10) < 5);
      end
      "timebase_zero": timebase_from_zero();
      default: $fatal(1, "unknown test %s", test_mode);
    endcase

    repeat (PERIOD * (FIFO_DEPTH + 3)) @(posedge clk);
    check(expected.size() == 0, $sformatf("%0d samples never came out", expected.size()));
    check(gaps_seen == gaps_expected, $sformatf(
          "gap events %0d, expected %0d", gaps_seen, gaps_expected));
    $display("%s: %0d samples out, %0d gaps, %0d cycles with the FIFO full", test_name,
             samples_seen, gaps_seen, full_cycles);
    tally.close(test_name);
  end

endmodule
