// Unit testbench of the register block.
module tb_regs;
  import kv_pkg::*;
  import tb_regs_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int MAX_REPORTS = 30;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // APB
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]           pstrb;
  logic [2:0]           pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                 pready;
  logic                 pslverr;

  // BANK AND STATUS PORTS
  imu_cfg_t             imu_cfg;
  stream_cfg_t          stream_cfg        [NUM_STREAMS];
  logic                 stream_pending    [NUM_STREAMS];
  stream_cfg_t          stream_pend_cfg   [NUM_STREAMS];
  src_cfg_t             stream_pend_src   [NUM_STREAMS];
  logic [GEN_W-1:0]     stream_pend_gen   [NUM_STREAMS];
  logic                 stream_activate   [NUM_STREAMS];
  logic [SOURCE_W-1:0]  stream_activate_src[NUM_STREAMS];
  logic [GEN_W-1:0]     stream_activate_gen[NUM_STREAMS];
  logic                 src_pending       [NUM_SOURCES];
  src_cfg_t             src_pend_cfg      [NUM_SOURCES];
  logic                 src_switch        [NUM_SOURCES];
  src_cfg_t             src_cfg           [NUM_SOURCES];
  logic [GEN_W-1:0]     src_gen           [NUM_SOURCES];
  logic                 abort             [NUM_STREAMS];
  stream_event_t        stream_event      [NUM_STREAMS];
  stream_state_e        stream_state      [NUM_STREAMS];
  logic                 gap_event;
  logic                 query_early;
  logic                 query_late;
  logic                 query_span;
  logic                 clamp_event       [NUM_STREAMS];
  logic                 budget_event      [NUM_STREAMS];
  logic                 irq;
  logic                 lens_wr_valid;
  lens_wr_t             lens_wr;
  logic [LENS_BANKS-1:0] lens_held        [NUM_SOURCES];

  kv_regs u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_psel           (psel),
    .i_penable        (penable),
    .i_pwrite         (pwrite),
    .i_paddr          (paddr),
    .i_pwdata         (pwdata),
    .i_pstrb          (pstrb),
    .i_pprot          (pprot),
    .o_prdata         (prdata),
    .o_pready         (pready),
    .o_pslverr        (pslverr),
    .o_imu_cfg        (imu_cfg),
    .o_stream_cfg     (stream_cfg),
    .o_stream_pending (stream_pending),
    .o_stream_pend_cfg(stream_pend_cfg),
    .o_stream_pend_src(stream_pend_src),
    .o_stream_pend_gen(stream_pend_gen),
    .i_stream_activate(stream_activate),
    .i_stream_activate_src(stream_activate_src),
    .i_stream_activate_gen(stream_activate_gen),
    .o_src_pending    (src_pending),
    .o_src_pend_cfg   (src_pend_cfg),
    .i_src_switch     (src_switch),
    .o_src_cfg        (src_cfg),
    .o_src_gen        (src_gen),
    .o_lens_wr_valid  (lens_wr_valid),
    .o_lens_wr        (lens_wr),
    .i_lens_held      (lens_held),
    .o_abort          (abort),
    .i_stream_event   (stream_event),
    .i_stream_state   (stream_state),
    .i_gap_event      (gap_event),
    .i_query_early    (query_early),
    .i_query_late     (query_late),
    .i_query_span     (query_span),
    .i_clamp_event    (clamp_event),
    .i_budget_event   (budget_event),
    .o_irq            (irq)
  );

  // BOOKKEEPING
  regs_model model;
  reg_t      regs[$];
  string     test_kind;
  string     test_name;
  int        passed;
  int        failed;
  int        cycle;
  bit        model_live;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("ERROR %s cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  // MODEL AND OUTPUT CHECKS
  always @(posedge clk) begin
    edge_t e;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("%s: %0d passed, %0d failed", test_name, passed, failed + 1);
      $fatal(1, "%s: watchdog expired after %0d cycles", test_name, WATCHDOG_CYCLES);
    end
    e.rst_n   = rst_n;
    e.psel    = psel;
    e.penable = penable;
    e.pwrite  = pwrite;
    e.paddr   = int'(paddr);
    e.pwdata  = pwdata;
    e.pstrb   = pstrb;
    e.gap     = gap_event;
    e.early   = query_early;
    e.late    = query_late;
    e.span    = query_span;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      e.activate[n] = stream_activate[n];
      e.activate_src[n] = int'(stream_activate_src[n]);
      e.activate_gen[n] = int'(stream_activate_gen[n]);
      e.events[n]   = stream_event[n];
      e.states[n]   = stream_state[n];
      e.clamp[n]    = clamp_event[n];
      e.budget[n]   = budget_event[n];
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      e.src_switch[s] = src_switch[s];
      e.lens_held[s]  = int'(lens_held[s]);
    end
    if (!rst_n) model_live = 1'b1;
    if (model_live) model.step(e);
  end

  // Compare after the falling-edge drivers have run.
  always @(negedge clk) begin
    #1;
    if (model_live) compare_outputs();
  end

  function automatic void compare_outputs();
    check(pready == model.ready, $sformatf("pready %0b, expected %0b", pready, model.ready));
    if (psel && penable && model.ready) begin
      check(pslverr == model.slverr, $sformatf("pslverr %0b at 0x%03h (write %0b), expected %0b",
                                               pslverr, paddr, pwrite, model.slverr));
      if (!pwrite) begin
        check(prdata == model.prdata, $sformatf("prdata 0x%08h at 0x%03h, expected 0x%08h",
                                                prdata, paddr, model.prdata));
      end
    end else begin
      check(!pslverr, "pslverr outside an access phase");
    end
    check(irq == model.irq, $sformatf("irq %0b, expected %0b", irq, model.irq));
    check(imu_cfg == imu_struct(model.imu, model.mount), "o_imu_cfg differs from the IMU registers");
    for (int n = 0; n < NUM_STREAMS; n++) begin
      check(stream_cfg[n] == stream_struct(model.stm_active[n], model.ll_active[n]),
            $sformatf("o_stream_cfg[%0d] differs from the active bank", n));
      check(stream_pending[n] == model.stm_pending[n],
            $sformatf("o_stream_pending[%0d] %0b, expected %0b", n, stream_pending[n],
                      model.stm_pending[n]));
      check(stream_pend_cfg[n] == stream_struct(model.stm_pend[n], model.ll_pend[n]),
            $sformatf("o_stream_pend_cfg[%0d] differs from the committed bank", n));
      check(stream_pend_src[n] == src_struct(model.stm_pend_src[n], model.stm_pend_src_lens[n]),
            $sformatf("o_stream_pend_src[%0d] differs from the committed source bank", n));
      check(int'(stream_pend_gen[n]) == model.stm_pend_gen[n],
            $sformatf("o_stream_pend_gen[%0d] %0d, expected %0d", n, stream_pend_gen[n],
                      model.stm_pend_gen[n]));
      check(abort[n] == model.abort_pulse[n],
            $sformatf("o_abort[%0d] %0b, expected %0b", n, abort[n], model.abort_pulse[n]));
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      check(src_cfg[s] == src_struct(model.src_active[s], model.src_active_lens[s]),
            $sformatf("o_src_cfg[%0d] differs from the active bank", s));
      check(int'(src_gen[s]) == model.src_gen[s],
            $sformatf("o_src_gen[%0d] %0d, expected %0d", s, src_gen[s], model.src_gen[s]));
      check(src_pending[s] == model.src_pending[s],
            $sformatf("o_src_pending[%0d] %0b, expected %0b", s, src_pending[s],
                      model.src_pending[s]));
      check(src_pend_cfg[s] == src_struct(model.src_pend[s], model.src_pend_lens[s]),
            $sformatf("o_src_pend_cfg[%0d] differs from the committed bank", s));
    end
    check(lens_wr_valid == model.lens_wr_valid,
          $sformatf("o_lens_wr_valid %0b, expected %0b", lens_wr_valid, model.lens_wr_valid));
    if (model.lens_wr_valid) begin
      check(int'(lens_wr.source) == model.lens_wr_source && int'(lens_wr.bank) == model.lens_wr_bank
            && int'(lens_wr.index) == model.lens_wr_index && int'(lens_wr.data) == model.lens_wr_data,
            $sformatf("o_lens_wr source %0d bank %0d index %0d data 0x%08h, expected %0d %0d %0d 0x%08h",
                      lens_wr.source, lens_wr.bank, lens_wr.index, lens_wr.data,
                      model.lens_wr_source, model.lens_wr_bank, model.lens_wr_index,
                      model.lens_wr_data));
    end
  endfunction

  // APB DRIVER
  // Signals change at the falling edge, so every cycle of a transfer is whole.
  task automatic apb(input bit write, input int addr, input int data, input logic [3:0] strb,
                     output int rdata, output bit err, input bit back_to_back = 1'b0);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr[APB_ADDR_W-1:0];
    pwdata  = write ? data : $urandom();
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    if (!back_to_back) begin
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic write_reg(input int addr, input int data, input logic [3:0] strb = 4'hF,
                           input bit expect_err = 1'b0);
    int rdata;
    bit err;
    apb(1'b1, addr, data, strb, rdata, err);
    check(err == expect_err, $sformatf("write 0x%03h: pslverr %0b, expected %0b", addr, err,
                                       expect_err));
  endtask

  task automatic read_reg(input int addr, output int data, input bit expect_err = 1'b0);
    bit err;
    apb(1'b0, addr, 0, 4'h0, data, err);
    check(err == expect_err, $sformatf("read 0x%03h: pslverr %0b, expected %0b", addr, err,
                                       expect_err));
  endtask

  task automatic expect_reg(input int addr, input int value, input string what);
    int data;
    read_reg(addr, data);
    check(data == value, $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data,
                                   value));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic clear_inputs();
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    gap_event   = 1'b0;
    query_early = 1'b0;
    query_late  = 1'b0;
    query_span  = 1'b0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      budget_event[n] = 1'b0;
      stream_activate[n] = 1'b0;
      stream_activate_src[n] = '0;
      stream_activate_gen[n] = '0;
      stream_event[n]    = '0;
      stream_state[n]    = STATE_IDLE;
      clamp_event[n]     = 1'b0;
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      src_switch[s] = 1'b0;
      lens_held[s]  = '0;
    end
  endtask

  task automatic reset_block(input int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // A pulse names the bank it activates by source and generation. The scheduler
  // registers the pending outputs of the cycle before its pulse; with name_last
  // clear the pulse names the bank pending in its own cycle instead.
  logic [SOURCE_W-1:0] last_src[NUM_STREAMS];
  logic [GEN_W-1:0]    last_gen[NUM_STREAMS];
  bit                  name_last = 1'b0;

  always @(posedge clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      last_src[n] <= stream_pend_cfg[n].source;
      last_gen[n] <= stream_pend_gen[n];
    end
  end

  task automatic name_activation(input int n);
    stream_activate_src[n] = name_last ? last_src[n] : stream_pend_cfg[n].source;
    stream_activate_gen[n] = name_last ? last_gen[n] : stream_pend_gen[n];
  endtask

  // Pulses activate of stream n in the cycle at offset cycles from now (0 is the current cycle).
  task automatic pulse_activate(input int n, input int offset);
    repeat (offset) @(negedge clk);
    stream_activate[n] = 1'b1;
    name_activation(n);
    @(negedge clk);
    stream_activate[n] = 1'b0;
  endtask

  task automatic pulse_switch(input int s, input int offset);
    repeat (offset) @(negedge clk);
    src_switch[s] = 1'b1;
    @(negedge clk);
    src_switch[s] = 1'b0;
  endtask

  function automatic int find_reg(int addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) return i;
    end
    return -1;
  endfunction

  function automatic int stm_addr(int n, int word, bit active = 1'b0);
    return (active ? A_STM_ACTIVE : A_STM) + STM_SPAN * n + 4 * word;
  endfunction

  function automatic int src_addr(int s, int word, bit active = 1'b0);
    return (active ? A_SRC_ACTIVE : A_SRC) + SRC_SPAN * s + 4 * word;
  endfunction

  // TESTS
  task automatic test_reset_values();
    int data;
    foreach (regs[i]) begin
      read_reg(regs[i].addr, data);
      check(data == regs[i].reset, $sformatf("%s resets to 0x%08h, expected 0x%08h", regs[i].name,
                                             data, regs[i].reset));
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int k = 0; k < 9; k++) begin
        check(imu_cfg.mount[s][k] == ((k % 4 == 0) ? 18'h1_0000 : 18'h0),
              $sformatf("mount[%0d][%0d] after reset", s, k));
      end
    end
  endtask

  task automatic test_access();
    int data;
    int previous;
    int value;
    bit err;
    bit mapped;
    foreach (regs[i]) begin
      value = $urandom();
      case (regs[i].access)
        ACC_RW: begin
          // read-only bits beside the fields keep their reset value here
          write_reg(regs[i].addr, value);
          expect_reg(regs[i].addr, (value & regs[i].mask) | (regs[i].reset & ~regs[i].mask),
                     regs[i].name);
          write_reg(regs[i].addr | 2, ~value);
          expect_reg(regs[i].addr | 1, (~value & regs[i].mask) | (regs[i].reset & ~regs[i].mask),
                     {regs[i].name, " low address bits"});
        end
        ACC_RO: begin
          read_reg(regs[i].addr, previous);
          write_reg(regs[i].addr, value, 4'hF, 1'b1);
          expect_reg(regs[i].addr, previous, {regs[i].name, " after a refused write"});
        end
        ACC_WO: begin
          // a table word is taken only at an index inside the table
          if (regs[i].addr >= A_LENS && regs[i].addr < A_STM) write_reg(regs[i].addr - 4, 0);
          write_reg(regs[i].addr, 0);
          expect_reg(regs[i].addr, 0, regs[i].name);
        end
        ACC_W1C, ACC_W1A: begin
          write_reg(regs[i].addr, 0);
          expect_reg(regs[i].addr, 0, regs[i].name);
        end
        default: check(1'b0, "unknown access type");
      endcase
    end

    // every word address of the space
    for (int addr = 0; addr < 4096; addr += 4) begin
      mapped = (find_reg(addr) >= 0);
      apb(1'b0, addr, 0, 4'h0, data, err);
      check(err == !mapped, $sformatf("read 0x%03h: pslverr %0b, mapped %0b", addr, err, mapped));
      if (!mapped) begin
        check(data == 0, $sformatf("unmapped read 0x%03h returns 0x%08h", addr, data));
        apb(1'b1, addr, $urandom(), 4'hF, data, err);
        check(err, $sformatf("unmapped write 0x%03h without pslverr", addr));
      end
    end
    // refused writes changed nothing, the model checks every value read
    foreach (regs[i]) begin
      read_reg(regs[i].addr, data);
    end
  endtask

  task automatic test_strobe();
    int old_value;
    int value;
    logic [3:0] strb;
    foreach (regs[i]) begin
      if (regs[i].access != ACC_RW) continue;
      repeat (3) begin
        read_reg(regs[i].addr, old_value);
        value = $urandom();
        strb  = 4'($urandom());
        write_reg(regs[i].addr, value, strb);
        expect_reg(regs[i].addr,
                   (((old_value & ~lanes(strb)) | (value & lanes(strb))) & regs[i].mask)
                   | (old_value & ~regs[i].mask),
                   $sformatf("%s strobe %04b", regs[i].name, strb));
      end
    end

    // action bits take only strobed lanes
    write_reg(A_COMMIT, 'hF, 4'b1110);
    expect_reg(A_COMMIT, 0, "commit with lane 0 unstrobed");
    write_reg(A_ABORT, 'hF, 4'b0000);
    for (int n = 0; n < NUM_STREAMS; n++) begin
      check(!abort[n], "abort with no strobe");
    end
  endtask

  // Programs a recognizable shadow bank for stream n from source s.
  task automatic program_stream(input int n, input int s, input int tag);
    write_reg(stm_addr(n, 0), 'h7301 | (s << 4));
    write_reg(stm_addr(n, 1), 'h0600_0800 + tag);
    write_reg(stm_addr(n, 2), 'h2_ECCC + tag);
    write_reg(stm_addr(n, 17), 'h9000_0000 + tag);
    write_reg(stm_addr(n, 18), tag & 'hFF);
    write_reg(stm_addr(n, 29), 'hFFFF_B333 - tag);
  endtask

  task automatic program_source(input int s, input int tag);
    write_reg(src_addr(s, 0), 'h8000_0000 + tag);
    write_reg(src_addr(s, 3), 'h0A20_1200 + tag);
    write_reg(src_addr(s, 4), 'h0103_2400);
    write_reg(src_addr(s, 11), 'h050F_8000 + tag);
  endtask

  task automatic test_commit();
    int data;
    int tag;
    // activation before, on and after the commit cycle, named as the scheduler names it
    name_last = 1'b1;
    for (int offset = 0; offset <= 5; offset++) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        tag = 16 * offset + n + 1;
        program_stream(n, n % 2, tag);
        program_source(n % 2, tag);
        fork
          write_reg(A_COMMIT, 1 << n);
          pulse_activate(n, offset);
        join
        idle(2);
        // offsets 0 and 1 activate before the commit and 2 in its access cycle,
        // where the commit stays pending. At offset 3 the pulse still names the
        // bank pending before the commit, so it copies nothing either.
        if (offset == 2 || offset == 3) begin
          check(stream_pending[n] && stream_pend_cfg[n].out_w == 13'(13'h800 + tag),
                "a commit in or just before the activation cycle is not pending");
          check(stream_cfg[n].out_w != 13'(13'h800 + tag),
                "a commit in or just before the activation cycle reached the active bank");
        end
        if (offset >= 4) begin
          expect_reg(stm_addr(n, 1, 1'b1), 'h0600_0800 + tag, "activated bank");
          expect_reg(A_COMMIT, 1 << (8 + n % 2), "only the source pending after activation");
        end else begin
          check(stream_pending[n], $sformatf("commit after activation left stream %0d pending",
                                             n));
          pulse_activate(n, 0);
          expect_reg(stm_addr(n, 1, 1'b1), 'h0600_0800 + tag, "activated on the next pulse");
        end
        // source switch at the same offsets
        fork
          pulse_switch(n % 2, 0);
        join
        expect_reg(src_addr(n % 2, 3, 1'b1), 'h0A20_1200 + tag, "source bank after switch");
      end
    end
    name_last = 1'b0;

    // source commit on the switch cycle
    for (int offset = 0; offset <= 4; offset++) begin
      tag = 'h100 + offset;
      program_stream(3, 1, tag);
      program_source(1, tag);
      fork
        write_reg(A_COMMIT, 1 << 3);
        pulse_switch(1, offset);
      join
      idle(1);
      if (offset >= 2) expect_reg(src_addr(1, 11, 1'b1), 'h050F_8000 + tag, "switched source");
      pulse_switch(1, 0);
      pulse_activate(3, 0);
      expect_reg(src_addr(1, 11, 1'b1), 'h050F_8000 + tag, "source after a later switch");
    end

    // a shadow write after the commit does not leak into the committed banks
    program_stream(2, 0, 'h55);
    program_source(0, 'h55);
    write_reg(A_COMMIT, 1 << 2);
    write_reg(stm_addr(2, 1), 'h0123_0456);
    write_reg(src_addr(0, 0), 'h4000_0000);
    idle(1);
    check(stream_pend_cfg[2].out_w == 13'h0800 + 13'h55, "pending bank took a later shadow write");
    check(stream_pend_src[2].base[31:0] == 32'h8000_0055, "pending source took a later write");
    pulse_activate(2, 0);
    pulse_switch(0, 0);
    expect_reg(stm_addr(2, 1, 1'b1), 'h0600_0855, "active bank after a later shadow write");
    expect_reg(src_addr(0, 0, 1'b1), 'h8000_0055, "active source after a later shadow write");

    // a later commit replaces the pending bank and counts a generation each time
    read_reg(src_addr(0, 12, 1'b1), data);
    write_reg(A_COMMIT, 1 << 2);
    write_reg(stm_addr(2, 1), 'h0444_0888);
    write_reg(A_COMMIT, 1 << 2);
    idle(1);
    check(int'(stream_pend_gen[2]) == ((data + 2) % 256), "generation after two commits");
    pulse_activate(2, 0);
    pulse_switch(0, 0);
    expect_reg(stm_addr(2, 1, 1'b1), 'h0444_0888, "second commit replaces the first");
    expect_reg(src_addr(0, 12, 1'b1), (data + 2) % 256, "active generation");

    // one commit of two streams on one source counts one generation
    program_stream(1, 0, 'h61);
    program_stream(2, 0, 'h62);
    read_reg(src_addr(0, 12, 1'b1), data);
    write_reg(A_COMMIT, 'b0110);
    expect_reg(A_COMMIT, 'h106, "pending mask after commit 0b0110");
    check(int'(stream_pend_gen[1]) == (data + 1) % 256 && stream_pend_gen[1] == stream_pend_gen[2],
          "both streams carry one new generation");
    for (int i = 0; i < 300; i++) begin
      write_reg(A_COMMIT, 'b0001);
    end
    fork
      pulse_activate(0, 0);
      pulse_activate(1, 0);
      pulse_activate(2, 0);
      pulse_switch(0, 0);
    join
    expect_reg(A_COMMIT, 0, "nothing pending after activation");
  endtask

  task automatic test_abort();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      program_stream(n, 0, n);
      write_reg(A_COMMIT, 1 << n);
      pulse_activate(n, 0);
      write_reg(A_COMMIT, 1 << n);
      check(stream_cfg[n].enable && stream_pend_cfg[n].enable, "stream enabled before abort");
      write_reg(A_ABORT, 1 << n);
      check(!stream_cfg[n].enable && !stream_pend_cfg[n].enable && stream_pending[n],
            $sformatf("abort of stream %0d", n));
      expect_reg(stm_addr(n, 0), 'h7300, "shadow enable after abort");
      expect_reg(stm_addr(n, 1), 'h0600_0800 + n, "shadow bank otherwise kept");
      // abort on the activation cycle
      write_reg(stm_addr(n, 0), 'h7301);
      write_reg(A_COMMIT, 1 << n);
      fork
        write_reg(A_ABORT, 1 << n);
        pulse_activate(n, 2);
      join
      check(!stream_cfg[n].enable && !stream_pending[n], "abort on the activation cycle");
    end
    // several at once, and the pulse lasts one cycle
    write_reg(A_ABORT, 'b1010);
    expect_reg(A_ABORT, 0, "abort reads zero");
  endtask

  task automatic random_events(input int cycles, input int percent);
    repeat (cycles) begin
      @(negedge clk);
      gap_event   = ($urandom_range(99) < percent);
      query_early = ($urandom_range(99) < percent);
      query_late  = ($urandom_range(99) < percent);
      query_span  = ($urandom_range(99) < percent);
      for (int n = 0; n < NUM_STREAMS; n++) begin
        budget_event[n]               = ($urandom_range(99) < percent);
        stream_event[n].frame_done    = ($urandom_range(99) < percent);
        stream_event[n].frame_dropped = ($urandom_range(99) < percent);
        stream_event[n].frame_skipped = ($urandom_range(99) < percent);
        stream_event[n].sof_taken     = ($urandom_range(99) < percent);
        stream_event[n].error         = err_e'($urandom_range(10));
        stream_state[n]               = stream_state_e'($urandom_range(3));
        clamp_event[n]                = ($urandom_range(99) < percent);
      end
    end
    @(negedge clk);
    gap_event   = 1'b0;
    query_early = 1'b0;
    query_late  = 1'b0;
    query_span  = 1'b0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      stream_event[n] = '0;
      clamp_event[n]  = 1'b0;
      budget_event[n] = 1'b0;
    end
  endtask

  task automatic test_counters();
    int done[NUM_STREAMS];
    int dropped[NUM_STREAMS];
    int skipped[NUM_STREAMS];
    int clamps[NUM_STREAMS];
    int budgets[NUM_STREAMS];
    int errors[NUM_STREAMS];
    int gaps;
    int early;
    int late;
    int spans;
    gaps  = 0;
    early = 0;
    late  = 0;
    spans = 0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      budgets[n] = 0;
      done[n]    = 0;
      dropped[n] = 0;
      skipped[n] = 0;
      clamps[n]  = 0;
      errors[n]  = 0;
    end
    // tallies kept here, at the edge that samples each event
    fork
      begin
        repeat (2000) begin
          @(posedge clk);
          gaps += int'(gap_event);
          early += int'(query_early);
          late += int'(query_late);
          spans += int'(query_span);
          for (int n = 0; n < NUM_STREAMS; n++) begin
            budgets[n] += int'(budget_event[n]);
            done[n] += int'(stream_event[n].frame_done);
            skipped[n] += int'(stream_event[n].frame_skipped);
            clamps[n] += int'(clamp_event[n]);
            if (stream_event[n].frame_dropped) begin
              dropped[n]++;
              errors[n] = int'(stream_event[n].error);
            end
          end
        end
      end
      random_events(1500, 30);
    join
    expect_reg(A_GAP_COUNT, gaps, "GAP_COUNT");
    expect_reg(A_EARLY_COUNT, early, "EARLY_COUNT");
    expect_reg(A_GIVEUP_COUNT, late, "GIVEUP_COUNT");
    expect_reg(A_SPAN_COUNT, spans, "SPAN_COUNT");
    check(spans > 0, "no span event was driven");
    for (int n = 0; n < NUM_STREAMS; n++) begin
      stream_state[n] = stream_state_e'(n);
      expect_reg(A_STATUS + STATUS_SPAN * n, n | (errors[n] << 8), "STM_STATUS");
      expect_reg(A_STATUS + STATUS_SPAN * n + 4, done[n], "STM_FRAMES_DONE");
      expect_reg(A_STATUS + STATUS_SPAN * n + 8, dropped[n], "STM_FRAMES_DROPPED");
      expect_reg(A_STATUS + STATUS_SPAN * n + 12, skipped[n], "STM_FRAMES_SKIPPED");
      expect_reg(A_STATUS + STATUS_SPAN * n + 16, clamps[n], "STM_CLAMP_COUNT");
      expect_reg(A_STATUS + STATUS_SPAN * n + 20, budgets[n], "STM_BUDGET_COUNT");
      check(budgets[n] > 0, "no budget event was driven");
    end

    // each counter on its own, so a swapped input shows
    for (int n = 0; n < NUM_STREAMS; n++) begin
      @(negedge clk);
      budget_event[n] = 1'b1;
      repeat (n + 1) @(negedge clk);
      budget_event[n] = 1'b0;
      budgets[n] += n + 1;
    end
    @(negedge clk);
    query_span = 1'b1;
    repeat (7) @(negedge clk);
    query_span = 1'b0;
    spans += 7;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      expect_reg(A_STATUS + STATUS_SPAN * n + 20, budgets[n], "STM_BUDGET_COUNT, one stream");
      expect_reg(A_STATUS + STATUS_SPAN * n + 16, clamps[n], "STM_CLAMP_COUNT, budget events");
    end
    expect_reg(A_SPAN_COUNT, spans, "SPAN_COUNT, span events alone");
    expect_reg(A_GIVEUP_COUNT, late, "GIVEUP_COUNT, span events");
  endtask

  // STM_STATUS.state as of the setup phase, with the stream state changed at the start of the
  // access phase and again in its second cycle.
  task automatic read_state_across(input int n, input stream_state_e setup_state,
                                   input stream_state_e access_state);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = APB_ADDR_W'(A_STATUS + STATUS_SPAN * n);
    pstrb = 4'b0000;
    stream_state[n] = setup_state;
    @(negedge clk);
    penable = 1'b1;
    stream_state[n] = access_state;
    #1;
    check(!pready, "STM_STATUS read without its wait state");
    @(negedge clk);
    stream_state[n] = stream_state_e'(~access_state);
    #1;
    check(pready && !pslverr && prdata == 32'(setup_state), $sformatf(
          "STM_STATUS[%0d] reads 0x%08h with state %0d in the setup phase and %0d after, expected 0x%08h",
          n,
          prdata,
          setup_state,
          access_state,
          32'(setup_state)
          ));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_status_state();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int a = 0; a < 4; a++) begin
        for (int b = 0; b < 4; b++) read_state_across(n, stream_state_e'(a), stream_state_e'(b));
      end
    end
    // waiting up to the cycle before frame start and running from it, as at a start of frame
    for (int n = 0; n < NUM_STREAMS; n++) begin
      read_state_across(n, STATE_WAITING, STATE_RUNNING);
      read_state_across(n, STATE_RUNNING, STATE_RUNNING);
    end
  endtask

  function automatic int ll_addr(int n, int word, bit active = 1'b0);
    return (active ? A_LL_ACTIVE : A_LL) + LL_SPAN * n + 4 * word;
  endfunction

  // Late-latch page: shadow read-back, commit with the rest of the bank,
  // active view after the activation, and abort leaving the fields alone.
  task automatic test_late_latch();
    int value[NUM_STREAMS][LL_REGS];
    int data;
    bit err;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      program_stream(n, n % 2, 'h40 + n);
      for (int k = 0; k < LL_REGS; k++) begin
        value[n][k] = $urandom();
        if (k == 0) value[n][k] |= 1;
        write_reg(ll_addr(n, k), value[n][k]);
        expect_reg(ll_addr(n, k), value[n][k] & LL_MASK[k], "late-latch shadow word");
        expect_reg(ll_addr(n, k, 1'b1), 0, "late-latch active word before commit");
        // the view of the active bank refuses writes
        write_reg(ll_addr(n, k, 1'b1), value[n][k], 4'hF, 1'b1);
      end
      // the unused words of each block are unmapped
      apb(1'b0, ll_addr(n, 6), 0, 4'h0, data, err);
      check(err && data == 0, "late-latch word 6 is mapped");
      apb(1'b1, ll_addr(n, 7), 'h1, 4'hF, data, err);
      check(err, "write of late-latch word 7 without pslverr");
      apb(1'b1, ll_addr(n, 7, 1'b1), 'h1, 4'hF, data, err);
      check(err, "write of active late-latch word 7 without pslverr");
    end
    write_reg(A_COMMIT, 'hF);
    for (int n = 0; n < NUM_STREAMS; n++) begin
      check(stream_pend_cfg[n].ll_en && stream_pend_cfg[n].ll_offset == 32'(value[n][1])
            && stream_pend_cfg[n].ll_step == 24'(value[n][2])
            && stream_pend_cfg[n].ll_lead == 32'(value[n][3])
            && stream_pend_cfg[n].ll_span == 24'(value[n][4])
            && stream_pend_cfg[n].ll_budget == 16'(value[n][5]),
            $sformatf("late-latch fields of pending bank %0d", n));
      // shadow writes after the commit stay in the shadow bank
      write_reg(ll_addr(n, 5), ~value[n][5]);
      write_reg(ll_addr(n, 0), 0);
      check(stream_pend_cfg[n].ll_budget == 16'(value[n][5]) && stream_pend_cfg[n].ll_en,
            "pending late-latch fields took a later shadow write");
      expect_reg(ll_addr(n, 5, 1'b1), 0, "active budget before the activation");
      pulse_activate(n, 0);
      idle(1);
      for (int k = 0; k < LL_REGS; k++) begin
        expect_reg(ll_addr(n, k, 1'b1), value[n][k] & LL_MASK[k], "late-latch active word");
      end
      expect_reg(ll_addr(n, 5), ~value[n][5] & 'hFFFF, "shadow budget after the activation");
      expect_reg(ll_addr(n, 0), 0, "shadow enable after the activation");
      check(stream_cfg[n].ll_en && stream_cfg[n].ll_budget == 16'(value[n][5]),
            $sformatf("late-latch fields of active bank %0d", n));
    end
    // abort clears enable only
    write_reg(A_ABORT, 'hF);
    for (int n = 0; n < NUM_STREAMS; n++) begin
      expect_reg(ll_addr(n, 0, 1'b1), 1, "active ll_en after abort");
      expect_reg(ll_addr(n, 1, 1'b1), value[n][1], "active ll_offset after abort");
    end
  endtask

  task automatic test_irq();
    int data;
    // each source of an interrupt, enabled and not
    for (int bit_index = 0; bit_index < 10; bit_index++) begin
      write_reg(A_IRQ_ENABLE, 1 << bit_index);
      idle(2);
      check(!irq, "irq with no status");
      @(negedge clk);
      if (bit_index < 4) stream_event[bit_index].frame_done = 1'b1;
      else if (bit_index < 8) stream_event[bit_index-4].frame_dropped = 1'b1;
      else if (bit_index == 8) gap_event = 1'b1;
      else query_late = 1'b1;
      @(negedge clk);
      clear_inputs();
      check(!irq, "irq one cycle after the event");
      @(negedge clk);
      check(irq, $sformatf("irq for status bit %0d", bit_index));
      expect_reg(A_IRQ_STATUS, 1 << bit_index, "IRQ_STATUS");
      write_reg(A_IRQ_ENABLE, 0);
      idle(1);
      check(!irq, "irq after disable");
      write_reg(A_IRQ_ENABLE, 1 << bit_index);
      idle(1);
      check(irq, "irq after enable");
      write_reg(A_IRQ_STATUS, ~(1 << bit_index));
      expect_reg(A_IRQ_STATUS, 1 << bit_index, "W1C of other bits");
      write_reg(A_IRQ_STATUS, 1 << bit_index);
      idle(1);
      check(!irq, "irq after clear");
      expect_reg(A_IRQ_STATUS, 0, "IRQ_STATUS after clear");
    end
    // an event on the clear cycle keeps the bit
    write_reg(A_IRQ_ENABLE, 'h3FF);
    stream_event[1].frame_done = 1'b1;
    @(negedge clk);
    stream_event[1].frame_done = 1'b0;
    fork
      write_reg(A_IRQ_STATUS, 'h2);
      begin
        idle(2);
        stream_event[1].frame_done = 1'b1;
        @(negedge clk);
        stream_event[1].frame_done = 1'b0;
      end
    join
    expect_reg(A_IRQ_STATUS, 'h2, "event on the clear cycle wins");
    read_reg(A_IRQ_STATUS, data);
    write_reg(A_IRQ_STATUS, data);
    write_reg(A_IRQ_ENABLE, 0);
  endtask

  // Random traffic with events, activations and switches; the model checks every cycle.
  task automatic random_traffic(input int accesses, input int lens_percent = 0);
    int data;
    bit err;
    int pick;
    int addr;
    name_last = 1'b1;
    fork
      begin
        repeat (accesses) begin
          pick = $urandom_range(99);
          if ($urandom_range(99) < lens_percent) begin
            // table words with whole strobes, and now and then a new index or a commit
            pick = $urandom_range(99);
            addr = A_LENS + LENS_SPAN * $urandom_range(NUM_SOURCES - 1);
            if (pick < 85) apb(1'b1, addr + 4, $urandom(), 4'hF, data, err, 1'($urandom()));
            else if (pick < 92) apb(1'b1, addr, $urandom_range(3) * 200, 4'hF, data, err);
            else apb(1'b1, A_COMMIT, $urandom_range(15), 4'hF, data, err, 1'($urandom()));
          end else if (pick < 35) begin
            addr = regs[$urandom_range(regs.size() - 1)].addr;
            apb(1'b0, addr, 0, 4'h0, data, err, 1'($urandom()));
          end else if (pick < 70) begin
            addr = regs[$urandom_range(regs.size() - 1)].addr;
            if (addr == A_ABORT && $urandom_range(3) != 0) addr = A_COMMIT;
            apb(1'b1, addr, $urandom(), 4'($urandom()), data, err, 1'($urandom()));
          end else if (pick < 85) begin
            apb(1'b1, A_COMMIT, $urandom_range(15), 4'hF, data, err, 1'($urandom()));
          end else if (pick < 90) begin
            apb(1'b1, A_IRQ_STATUS, $urandom(), 4'hF, data, err, 1'($urandom()));
          end else begin
            apb(1'($urandom()), $urandom_range(4095), $urandom(), 4'($urandom()), data, err,
                1'($urandom()));
          end
        end
        @(negedge clk);
        psel    = 1'b0;
        penable = 1'b0;
      end
      begin
        repeat (accesses * 4) begin
          @(negedge clk);
          for (int n = 0; n < NUM_STREAMS; n++) begin
            stream_activate[n] = ($urandom_range(99) < 10);
            name_activation(n);
          end
          for (int s = 0; s < NUM_SOURCES; s++) begin
            src_switch[s] = ($urandom_range(99) < 10);
            if ($urandom_range(99) < 5) lens_held[s] = LENS_BANKS'($urandom());
          end
        end
        for (int n = 0; n < NUM_STREAMS; n++) stream_activate[n] = 1'b0;
        for (int s = 0; s < NUM_SOURCES; s++) begin
          src_switch[s] = 1'b0;
          lens_held[s]  = '0;
        end
      end
      random_events(accesses * 4, 5);
    join
  endtask

  task automatic test_reset_traffic();
    int data;
    bit err;
    // reset lands in the middle of random traffic
    repeat (4) begin
      fork
        begin
          fork
            random_traffic(400);
          join_none
          idle($urandom_range(200, 1200));
          // stop the traffic between the falling edges it acts on
          @(posedge clk);
          #1;
          disable fork;
        end
      join
      // the master stays legal in the cycle that reset cuts
      @(negedge clk);
      if (psel && !penable) begin
        penable = 1'b1;
      end else begin
        psel    = 1'b0;
        penable = 1'b0;
      end
      rst_n = 1'b0;
      @(negedge clk);
      clear_inputs();
      psel    = 1'b1;
      penable = 1'b1;
      pwrite  = 1'b0;
      paddr   = 12'(A_GAP_COUNT);
      repeat (3) begin
        @(negedge clk);
        check(!pready, "pready during reset");
      end
      // a read access phase held through reset completes after it with reset
      // values, once its request is registered and its word read
      rst_n = 1'b1;
      check(!pready, "pready in the first cycle after reset");
      @(negedge clk);
      check(!pready, "held read ready without its wait state");
      @(negedge clk);
      check(pready && prdata == 0 && !pslverr, "access held through reset");
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      foreach (regs[i]) begin
        if ($urandom_range(7) == 0) begin
          read_reg(regs[i].addr, data);
          check(data == regs[i].reset, $sformatf("%s after reset in traffic: 0x%08h", regs[i].name,
                                                 data));
        end
      end
    end

    // setup phase in the first cycle after reset ends
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'(stm_addr(0, 1));
    pwdata  = 'h0123_4567;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    check(pready, "no wait state for a setup in the first cycle after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    expect_reg(stm_addr(0, 1), 'h0123_4567 & STM_MASK[1], "write in the first cycle after reset");
    apb(1'b0, A_ID, 0, 4'h0, data, err);
    check(data == ID_VALUE && !err, "ID after reset");
  endtask

  // LENS TABLE BANKS
  int lens_table[LENS_WORDS];

  function automatic int lens_word(int a, int b);
    return lens_table[33 * b + a];
  endfunction

  // Largest differences of neighbouring grid points, computed from the whole table.
  function automatic void table_stretch(output int stretch[4]);
    foreach (stretch[k]) stretch[k] = 0;
    for (int b = 0; b < 17; b++) begin
      for (int a = 0; a < 33; a++) begin
        int here_x, here_y, diff;
        here_x = int'($signed(16'(lens_word(a, b))));
        here_y = lens_word(a, b) >>> 16;
        if (a < 32) begin
          diff = int'($signed(16'(lens_word(a + 1, b)))) - here_x;
          stretch[0] = (diff < 0 ? -diff : diff) > stretch[0] ? (diff < 0 ? -diff : diff) : stretch[0];
          diff = (lens_word(a + 1, b) >>> 16) - here_y;
          stretch[2] = (diff < 0 ? -diff : diff) > stretch[2] ? (diff < 0 ? -diff : diff) : stretch[2];
        end
        if (b < 16) begin
          diff = int'($signed(16'(lens_word(a, b + 1)))) - here_x;
          stretch[1] = (diff < 0 ? -diff : diff) > stretch[1] ? (diff < 0 ? -diff : diff) : stretch[1];
          diff = (lens_word(a, b + 1) >>> 16) - here_y;
          stretch[3] = (diff < 0 ? -diff : diff) > stretch[3] ? (diff < 0 ? -diff : diff) : stretch[3];
        end
      end
    end
  endfunction

  // Table writes seen on the port to the mesh generator.
  int seen_wr_index[$];
  int seen_wr_data[$];
  int seen_wr_bank[$];
  int seen_wr_source[$];

  always @(posedge clk) begin
    if (rst_n && lens_wr_valid) begin
      seen_wr_index.push_back(int'(lens_wr.index));
      seen_wr_data.push_back(int'(lens_wr.data));
      seen_wr_bank.push_back(int'(lens_wr.bank));
      seen_wr_source.push_back(int'(lens_wr.source));
    end
  end

  task automatic write_sweep(input int s, input int range_q5);
    seen_wr_index.delete();
    seen_wr_data.delete();
    seen_wr_bank.delete();
    seen_wr_source.delete();
    foreach (lens_table[i]) begin
      int dx, dy;
      dx = $urandom_range(2 * range_q5) - range_q5;
      dy = $urandom_range(2 * range_q5) - range_q5;
      lens_table[i] = (dy << 16) | (dx & 'hFFFF);
    end
    write_reg(A_LENS + LENS_SPAN * s, 0);
    foreach (lens_table[i]) write_reg(A_LENS + LENS_SPAN * s + 4, lens_table[i]);
    idle(2);
  endtask

  function automatic int lens_addr(int s, int word);
    return A_LENS + LENS_SPAN * s + 4 * word;
  endfunction

  task automatic test_lens();
    int data;
    int stretch[4];
    int shadow;

    // after reset bank 0 is active and bank 1 the ready shadow bank
    for (int s = 0; s < NUM_SOURCES; s++) begin
      expect_reg(lens_addr(s, 2), 'h11, "LENS_STATUS after reset");
      expect_reg(src_addr(s, 15), 'h1_0000, "shadow LENS_PAD shows the shadow table bank");
      expect_reg(src_addr(s, 15, 1'b1), 'h0, "active LENS_PAD shows the active table");
    end

    // a whole sweep into source 0, seen word for word on the table port
    write_sweep(0, 1024 * 32 - 1);
    check(seen_wr_index.size() == LENS_WORDS, $sformatf("%0d table writes seen, expected %0d",
                                                       seen_wr_index.size(), LENS_WORDS));
    foreach (seen_wr_index[k]) begin
      check(seen_wr_index[k] == k && seen_wr_data[k] == lens_table[k] && seen_wr_bank[k] == 1
            && seen_wr_source[k] == 0, $sformatf("table write %0d: index %0d bank %0d data 0x%08h",
                                                 k, seen_wr_index[k], seen_wr_bank[k],
                                                 seen_wr_data[k]));
    end
    expect_reg(lens_addr(0, 2), 'h17, "ready, written and complete after a sweep");
    table_stretch(stretch);
    expect_reg(lens_addr(0, 3), stretch[0] | (stretch[1] << 16), "LENS_STRETCH_X of the sweep");
    expect_reg(lens_addr(0, 4), stretch[2] | (stretch[3] << 16), "LENS_STRETCH_Y of the sweep");
    expect_reg(lens_addr(0, 0), 561, "index after the sweep");

    // refused words: past the table, and without every strobe
    write_reg(lens_addr(0, 1), 'h1234, 4'hF, 1'b1);
    write_reg(lens_addr(0, 0), 7);
    write_reg(lens_addr(0, 1), 'h1234, 4'b0111, 1'b1);
    expect_reg(lens_addr(0, 0), 7, "index after a refused word");
    expect_reg(lens_addr(0, 2), 'h13, "a write of LENS_INDEX clears complete");
    expect_reg(lens_addr(0, 3), 0, "a write of LENS_INDEX clears the stretch");

    // sweep again, then commit: the written bank becomes pending and bank 2 the shadow
    write_sweep(0, 200);
    table_stretch(stretch);
    write_reg(src_addr(0, 13), 'h8000_0000 | 'h1C71C7);
    write_reg(src_addr(0, 14), 'h18_4BDA);
    write_reg(src_addr(0, 15), 7);
    program_stream(0, 0, 1);
    write_reg(A_COMMIT, 1);
    idle(2);
    check(src_pending[0] && src_pend_cfg[0].lens_bank == 1 && src_pend_cfg[0].lens_complete
          && src_pend_cfg[0].lens_en && src_pend_cfg[0].lens_row_pad == 7,
          "pending source bank after the commit of a written table");
    check(int'(src_pend_cfg[0].lens_stretch.xx) == stretch[0]
          && int'(src_pend_cfg[0].lens_stretch.xy) == stretch[1]
          && int'(src_pend_cfg[0].lens_stretch.yx) == stretch[2]
          && int'(src_pend_cfg[0].lens_stretch.yy) == stretch[3], "stretch of the pending bank");
    check(stream_pend_src[0].lens_bank == 1, "stream pending source settings name the table");
    expect_reg(lens_addr(0, 2), 'h0000_0521, "shadow 2, pending 1, active 0");
    pulse_switch(0, 0);
    idle(1);
    check(src_cfg[0].lens_bank == 1 && src_cfg[0].lens_complete && !src_pending[0],
          "table active after the switch");
    expect_reg(src_addr(0, 15, 1'b1), 'h1_0007, "active LENS_PAD after the switch");

    // a bank named by a frame is not taken; a part table is not complete
    lens_held[0] = 3'b001;
    write_reg(lens_addr(0, 0), 5);
    write_reg(lens_addr(0, 1), 'h0040_0020);
    write_reg(lens_addr(0, 1), 'h0040_0020);
    // the pending field is stale while no table is pending
    read_reg(lens_addr(0, 2), data);
    check((data & ~'h300) == 'h0001_1023, $sformatf("written part table, bank 0 held: 0x%08h",
                                                     data));
    write_reg(A_COMMIT, 1);
    idle(3);
    expect_reg(lens_addr(0, 2), 'h0001_1620, "no shadow bank while every bank is held");
    write_reg(lens_addr(0, 1), 'h1, 4'hF, 1'b1);
    check(!src_pend_cfg[0].lens_complete && src_pend_cfg[0].lens_bank == 2,
          "a part table is pending but not complete");
    lens_held[0] = 3'b000;
    idle(2);
    expect_reg(lens_addr(0, 2), 'h0000_1601, "bank 0 taken once released");

    // a commit with nothing written keeps the pending table
    write_reg(A_COMMIT, 1);
    idle(1);
    check(src_pend_cfg[0].lens_bank == 2, "commit without a written table keeps the pending one");
    pulse_switch(0, 0);
    idle(1);
    check(src_cfg[0].lens_bank == 2 && !src_cfg[0].lens_complete, "pending table after switch");
    write_reg(A_COMMIT, 1);
    idle(1);
    check(src_pend_cfg[0].lens_bank == 2, "commit without a pending table takes the active one");
    pulse_switch(0, 0);

    // a commit in the switch cycle goes straight to the active table
    read_reg(lens_addr(0, 2), data);
    shadow = (data >> 4) & 3;
    write_reg(lens_addr(0, 1), 'h5);
    fork
      write_reg(A_COMMIT, 1);
      pulse_switch(0, 2);
    join
    idle(2);
    check(int'(src_cfg[0].lens_bank) == shadow && !src_pending[0],
          "commit in the switch cycle makes the table active");

    // words in any other order than a sweep never complete a table
    write_reg(lens_addr(0, 0), 1);
    for (int i = 1; i < LENS_WORDS; i++) write_reg(lens_addr(0, 1), i);
    write_reg(lens_addr(0, 0), 0);
    write_reg(lens_addr(0, 1), 0);
    write_reg(lens_addr(0, 0), 1);
    read_reg(lens_addr(0, 2), data);
    check(!data[2], "words out of sweep order completed the table");

    // source 1 is untouched by all of this
    expect_reg(lens_addr(1, 2), 'h11, "source 1 status");
  endtask

  // MAIN
  initial begin
    clear_inputs();
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    model_live = 1'b0;
    model = new();
    build_map(regs);
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "regs_reset";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;

    repeat (3) @(negedge clk);
    check(!pready, "pready in reset");
    rst_n = 1'b1;
    check(!pready, "pready in the first cycle after reset");
    @(negedge clk);
    check(pready, "pready in the second cycle after reset");

    case (test_kind)
      "regs_reset": test_reset_values();
      "regs_access": test_access();
      "regs_strobe": test_strobe();
      "regs_commit": test_commit();
      "regs_abort": test_abort();
      "regs_counters": test_counters();
      "regs_irq": test_irq();
      "regs_random": random_traffic(6000);
      "regs_reset_traffic": test_reset_traffic();
      "regs_lens": test_lens();
      "regs_lens_random": random_traffic(4000, 40);
      "regs_late_latch": test_late_latch();
      "regs_status_state": test_status_state();
      default: $fatal(1, "unknown test %s", test_kind);
    endcase
    idle(4);

    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed > 0 || passed == 0) begin
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule
