  // GATE-LEVEL OBSERVATION
  // Included by tb_eis in place of its observation of internal probes. Everything here reads
  // the engine's ports only, so it runs against the synthesized netlist.
  kv_gate_pkg::kv_gate_monitor gate_monitor;
  real                         gate_wall_start;
  longint                      gate_cycle_start;
  string                       progress_path = "";

  always @(posedge clk) begin
    stream_event_t       gate_events[NUM_STREAMS];
    logic                no_clamp   [NUM_STREAMS];
    if (sb != null && gate_monitor == null) begin
      gate_monitor = new(sb, producer);
      void'($value$plusargs("progress=%s", progress_path));
    end
    if (sb != null && !rst_n) begin
      sb.clear_registers();
      gate_monitor.reset();
    end
    if (sb != null && rst_n) begin
      sb.cycle = longint'(cycle) + 1;
      sb.feed_imu();

      // Register block, with frame_done placed from o_written_rows and no other event
      gate_monitor.events(prod.written_rows, gate_events);
      foreach (no_clamp[n]) no_clamp[n] = 1'b0;
      sb.on_register_cycle(apb.psel === 1'b1, apb.penable === 1'b1, apb.pwrite === 1'b1,
                           apb.paddr, apb.pwdata, apb.pstrb, apb.pready === 1'b1, apb.prdata,
                           prod.irq, gate_events, no_clamp, 1'b0, 1'b0, 1'b0);
      if (prod.irq === 1'b1) gate_monitor.irq_high_cycles++;
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1) sb.last_bresp[axi.bid] = longint'(cycle) + 1;

      // Frames
      gate_monitor.on_sof(prod.sof);
      for (int n = 0; n < NUM_STREAMS; n++) sb.on_written_rows(n, int'(prod.written_rows[n]));
      gate_monitor.begin_waiting();
    end
    if (progress_path != "" && cycle % 2000 == 0) write_progress();
  end

  // A run on the netlist takes many minutes and the test runner shows its output only at the
  // end, so +progress=FILE gets a line every 2,000 cycles. The file stays open for writing,
  // because the simulator runs slower once a file is opened to append.
  int progress_fd = 0;

  function automatic void write_progress();
    if (progress_fd == 0) progress_fd = $fopen(progress_path, "w");
    if (progress_fd == 0) return;
    $fdisplay(progress_fd, "%s cycle %0d wall %.1f reads %0d write bursts %0d rows %0d", test_name,
              cycle, wall_seconds(), mem.reads, mem.writes, prod.written_rows[0]);
    $fflush(progress_fd);
  endfunction

  // Wall-clock seconds, read through a scratch file because the language has no clock of its own.
  function automatic real wall_seconds();
    int fd;
    real seconds;
    string path;
    if (!$value$plusargs("wall_file=%s", path)) path = "build/gate_wall.txt";
    void'($system({"date +%s.%N > ", path}));
    fd = $fopen(path, "r");
    if (fd == 0) return -1.0;
    if ($fscanf(fd, "%f", seconds) != 1) seconds = -1.0;
    $fclose(fd);
    return seconds;
  endfunction

  // One frame of the one_eis_off set-up, checked at the ports: every luma and chroma sample
  // against the pixel model at the model's vertices, every output byte written once, reads in
  // the window and behind the producer, the interrupt line and the status registers.
  task automatic test_one_frame();
    kv_stream_config cfg;
    bit [31:0] value;
    int frames;
    int waited;
    real seconds;
    if (!$value$plusargs("frames_to_check=%d", frames)) frames = 1;
    gate_wall_start = wall_seconds();
    gate_cycle_start = longint'(cycle);
    bring_up("src_p010_gradients");
    regs.apb.write(REG_IRQ_ENABLE, 32'h1);
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.bicubic = 1;
    cfg.eis_en = 0;
    cfg.rs_en = 0;
    cfg.horizon_lock = 0;
    start_stream(0, cfg);
    producer[0].start(3000);
    wait_frames(0, frames);
    expect_status(0, frames, 0, 0);

    // Interrupt of frame_done, then its clear
    waited = 0;
    while (prod.irq !== 1'b1 && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    kv_report::check(prod.irq === 1'b1, "o_irq high after the frame was written");
    regs.apb.read(REG_IRQ_STATUS, value);
    kv_report::check(value[0] === 1'b1, $sformatf("IRQ_STATUS 0x%08h after the frame", value));
    regs.apb.write(REG_IRQ_STATUS, 32'h1);
    repeat (3) @(posedge clk);
    kv_report::check(prod.irq === 1'b0, "o_irq low after IRQ_STATUS was cleared");
    kv_report::check(gate_monitor.irq_high_cycles > 0, "o_irq seen high");
    kv_report::check(sb.irq_checks > 0, "o_irq compared with the prediction");

    seconds = wall_seconds() - gate_wall_start;
    if (gate_wall_start < 0.0 || seconds <= 0.0)
      kv_report::note($sformatf("%0d cycles simulated, wall time not read", longint'(cycle) - gate_cycle_start));
    else
      kv_report::note($sformatf("%0d cycles simulated in %.1f s, %.1f cycles per second",
                                longint'(cycle) - gate_cycle_start, seconds,
                                real'(longint'(cycle) - gate_cycle_start) / seconds));
    gate_monitor.summary();
  endtask

  task automatic gate_tests(string name, output bit found);
    found = 1;
    case (name)
      "one_frame", "one_frame_random": test_one_frame();
      default: found = 0;
    endcase
  endtask
