// Testbench of the FIFO and RAM wrappers against queue and array models.
module tb_common #(
    parameter int DEPTH = 5,
    parameter int READ_COPIES = 1,
    parameter int RAM_DEPTH = 48,
    parameter int RAM_WIDTH = 100  // over 4,096 bits at 48 words, so a macro build tiles it
);

  localparam int WIDTH = 12;
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int CYCLES = 20000;
`ifdef KV_MACROS
  string TEST_NAME = "common_fifo_ram_macros";
`else
  string TEST_NAME = "common_fifo_ram";
`endif

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // FIFO
  logic             push_valid;
  logic             push_ready;
  logic [WIDTH-1:0] push_data;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;

  kv_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .READ_COPIES(READ_COPIES)
  ) u_fifo (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_push_valid(push_valid),
    .o_push_ready(push_ready),
    .i_push_data (push_data),
    .o_pop_valid (pop_valid),
    .i_pop_ready (pop_ready),
    .o_pop_data  (pop_data),
    .o_count     (count)
  );

  // RAMS
  logic                 sp_en;
  logic                 sp_we;
  logic [RAM_ADDR_W-1:0] sp_addr;
  logic [RAM_WIDTH-1:0] sp_wdata;
  logic [RAM_WIDTH-1:0] sp_rdata;
  logic                 tp_wr_en;
  logic [RAM_ADDR_W-1:0] tp_wr_addr;
  logic [RAM_WIDTH-1:0] tp_wr_data;
  logic                 tp_rd_en;
  logic [RAM_ADDR_W-1:0] tp_rd_addr;
  logic [RAM_WIDTH-1:0] tp_rd_data;

  kv_ram_sp #(
    .WIDTH(RAM_WIDTH),
    .DEPTH(RAM_DEPTH)
  ) u_sp (
    .i_clk  (clk),
    .i_en   (sp_en),
    .i_we   (sp_we),
    .i_addr (sp_addr),
    .i_wdata(sp_wdata),
    .o_rdata(sp_rdata)
  );

  kv_ram_1r1w #(
    .WIDTH(RAM_WIDTH),
    .DEPTH(RAM_DEPTH)
  ) u_tp (
    .i_clk    (clk),
    .i_wr_en  (tp_wr_en),
    .i_wr_addr(tp_wr_addr),
    .i_wr_data(tp_wr_data),
    .i_rd_en  (tp_rd_en),
    .i_rd_addr(tp_rd_addr),
    .o_rd_data(tp_rd_data)
  );

  // MODELS
  logic [WIDTH-1:0] fifo_model[$];
  logic [RAM_WIDTH-1:0] sp_model[RAM_DEPTH];
  logic [RAM_WIDTH-1:0] tp_model[RAM_DEPTH];
  bit               sp_written[RAM_DEPTH];
  bit               tp_written[RAM_DEPTH];
  logic [RAM_WIDTH-1:0] sp_expect;
  logic [RAM_WIDTH-1:0] tp_expect;
  bit               sp_expect_valid;
  bit               tp_expect_valid;
  bit               fifo_full_seen = 1'b0;
  bit               sp_last_read = 1'b0;
  bit               tp_last_read = 1'b0;

  initial begin
    void'($value$plusargs("name=%s", TEST_NAME));
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    tp_wr_en = 1'b0;
    tp_rd_en = 1'b0;
    tp_wr_addr = '0;
    tp_rd_addr = '0;
    tp_wr_data = '0;
    // Inputs change and outputs are sampled at the falling edge. The file has no
    // time precision below the unit, so a fractional delay after the rising edge
    // rounded to zero and raced the registers, depending on the seed.
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // drive
      push_valid = ($urandom_range(0, 3) != 0);
      push_data  = WIDTH'($urandom);
      pop_ready  = ($urandom_range(0, 2) != 0);
      if (cycle > CYCLES / 2 && cycle < CYCLES / 2 + 200) begin
        pop_ready = 1'b0;
      end
      sp_en    = $urandom_range(0, 1);
      sp_we    = $urandom_range(0, 1);
      sp_addr  = RAM_ADDR_W'($urandom_range(0, RAM_DEPTH - 1));
      sp_wdata = {$urandom, $urandom, $urandom, $urandom};
      tp_wr_en   = $urandom_range(0, 1);
      tp_wr_addr = RAM_ADDR_W'($urandom_range(0, RAM_DEPTH - 1));
      tp_wr_data = {$urandom, $urandom, $urandom, $urandom};
      tp_rd_en   = $urandom_range(0, 1);
      tp_rd_addr = ($urandom_range(0, 3) == 0) ? tp_wr_addr
                                               : RAM_ADDR_W'($urandom_range(0, RAM_DEPTH - 1));
      // sample before the edge
      check(count == CNT_W'(fifo_model.size()), $sformatf("count %0d, model %0d", count, fifo_model.size()));
      fifo_full_seen |= (fifo_model.size() == DEPTH);
      check(push_ready == (fifo_model.size() < DEPTH), "push_ready");
      check(pop_valid == (fifo_model.size() > 0), "pop_valid");
      if (pop_valid && pop_ready) begin
        check(pop_data == fifo_model[0], $sformatf("pop %h, model %h", pop_data, fifo_model[0]));
        void'(fifo_model.pop_front());
      end
      if (push_valid && push_ready) begin
        fifo_model.push_back(push_data);
      end
      if (sp_expect_valid) begin
        check(sp_rdata == sp_expect, $sformatf("single-port read %h, model %h", sp_rdata, sp_expect));
      end
      if (tp_expect_valid) begin
        check(tp_rd_data == tp_expect, $sformatf("two-port read %h, model %h", tp_rd_data, tp_expect));
      end
      sp_expect_valid = 1'b0;
      tp_expect_valid = 1'b0;
      if (sp_en && !sp_we && sp_written[sp_addr]) begin
        sp_expect = sp_model[sp_addr];
        sp_expect_valid = 1'b1;
        sp_last_read |= (int'(sp_addr) == RAM_DEPTH - 1);
      end
      if (sp_en && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_written[sp_addr] = 1'b1;
      end
      if (tp_rd_en && tp_written[tp_rd_addr]) begin
        tp_expect = tp_model[tp_rd_addr];
        tp_expect_valid = 1'b1;
        tp_last_read |= (int'(tp_rd_addr) == RAM_DEPTH - 1);
      end
      if (tp_wr_en) begin
        tp_model[tp_wr_addr] = tp_wr_data;
        tp_written[tp_wr_addr] = 1'b1;
      end
      @(negedge clk);
    end
    // the last entries of every store were reached
    check(fifo_full_seen, $sformatf("FIFO of %0d entries never full", DEPTH));
    check(sp_last_read && tp_last_read, $sformatf("word %0d of the RAMs never read", RAM_DEPTH - 1));
    $display("%s: FIFO of %0d entries (%0d read copies), RAMs of %0d words of %0d bits", TEST_NAME,
             DEPTH, READ_COPIES, RAM_DEPTH, RAM_WIDTH);
    $display("%s: %0d passed, %0d failed", TEST_NAME, checks - errors, errors);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "%s failed", TEST_NAME);
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (CYCLES + 100) @(posedge clk);
    $fatal(1, "%s: watchdog", TEST_NAME);
  end

endmodule
