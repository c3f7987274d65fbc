// Random operand test of the pipelined multiplier at three operand sizes.
module tb_mul;

  localparam int NUM_OPS = 20000;
  localparam int WATCHDOG = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   passed = 0;
  int   failed = 0;
  string test_name;

  always #1 clk = ~clk;

  // STIMULUS
  logic               valid;
  logic signed [31:0] a32;
  logic signed [31:0] b32;
  logic signed [23:0] a24;
  logic signed [17:0] b18;
  logic signed [15:0] a16;
  logic signed [2:0]  b3;

  logic               v32;
  logic               v24;
  logic               v16;
  logic signed [63:0] p32;
  logic signed [41:0] p24;
  logic signed [18:0] p16;

  kv_mul #(.A_W(32), .B_W(32)) u_mul_32 (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(valid),
    .i_a    (a32),
    .i_b    (b32),
    .o_valid(v32),
    .o_p    (p32)
  );

  kv_mul #(.A_W(24), .B_W(18)) u_mul_24 (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(valid),
    .i_a    (a24),
    .i_b    (b18),
    .o_valid(v24),
    .o_p    (p24)
  );

  kv_mul #(.A_W(16), .B_W(3)) u_mul_16 (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(valid),
    .i_a    (a16),
    .i_b    (b3),
    .o_valid(v16),
    .o_p    (p16)
  );

  // EXPECTED PRODUCTS
  longint expect32 [$];
  longint expect24 [$];
  longint expect16 [$];
  int     issue_cycle [$];
  int     cycle = 0;

  function automatic logic [31:0] corner_value(int pick);
    case (pick)
      0: return 32'h8000_0000;
      1: return 32'h7fff_ffff;
      2: return 32'hffff_ffff;
      3: return 32'h0000_0000;
      4: return 32'h0000_ffff;
      5: return 32'hffff_0000;
      6: return 32'h0001_0000;
      default: return $urandom();
    endcase
  endfunction

  task automatic check(string what, longint got, longint want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $error("%s: got %0d, expected %0d", what, got, want);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (v32) begin
        check("32x32", p32, expect32.pop_front());
        check("latency", longint'(cycle - issue_cycle.pop_front()), longint'(kv_pkg::MUL_LAT));
      end
      if (v24) begin
        check("24x18", p24, expect24.pop_front());
      end
      if (v16) begin
        check("16x3", p16, expect16.pop_front());
      end
    end
  end

  initial begin
    automatic int issued = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "mul_random";
    end
    valid = 1'b0;
    a32 = '0;
    b32 = '0;
    a24 = '0;
    b18 = '0;
    a16 = '0;
    b3 = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (issued < NUM_OPS) begin
      @(negedge clk);
      // every third cycle idle on average, with back-to-back runs between
      valid = ($urandom_range(0, 2) != 0);
      a32 = (issued < 64) ? corner_value(issued % 8) : $urandom();
      b32 = (issued < 64) ? corner_value(issued / 8) : $urandom();
      a24 = 24'($urandom());
      b18 = 18'($urandom());
      a16 = 16'($urandom());
      b3 = 3'($urandom());
      if (valid) begin
        expect32.push_back(longint'(a32) * longint'(b32));
        expect24.push_back(longint'(a24) * longint'(b18));
        expect16.push_back(longint'(a16) * longint'(b3));
        issue_cycle.push_back(cycle);
        issued++;
      end
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (kv_pkg::MUL_LAT + 2) @(posedge clk);
    check("queues drained", longint'(expect32.size() + expect24.size() + expect16.size()), 0);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed > 0 || passed == 0) begin
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "%s: watchdog expired", test_name);
  end

endmodule
