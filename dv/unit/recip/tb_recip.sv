// Reciprocal accuracy test against exact integer products.
module tb_recip;

  localparam int NUM_OPS = 200000;
  localparam int WATCHDOG = 1000000;
  localparam int RECIP_LAT = 22;
  localparam real REL_BOUND = 2.0 ** -28;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   passed = 0;
  int   failed = 0;
  real  worst = 0.0;
  string test_name;

  always #1 clk = ~clk;

  logic        valid;
  logic [31:0] x;
  logic        out_valid;
  logic [31:0] mant;
  logic [4:0]  exponent;
  logic        zero;

  kv_recip u_recip (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(valid),
    .i_x    (x),
    .o_valid(out_valid),
    .o_mant (mant),
    .o_exp  (exponent),
    .o_zero (zero)
  );

  logic [31:0] sent [$];
  int          sent_cycle [$];
  int          cycle = 0;

  task automatic check(string what, bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // A reciprocal is checked as the relative error of mant * x against 2^(31 + exp).
  task automatic check_result(logic [31:0] value, int issued_at);
    longint unsigned product;
    longint unsigned target;
    int              lead;
    real             error;
    check($sformatf("latency %0d", cycle - issued_at), (cycle - issued_at) == RECIP_LAT);
    if (value == 0) begin
      check("zero flag", zero === 1'b1);
      return;
    end
    check($sformatf("zero flag low for %0d", value), zero === 1'b0);
    lead = 31;
    while (!value[lead]) lead--;
    check($sformatf("exponent of %0d: %0d", value, exponent), int'(exponent) == lead);
    check($sformatf("mantissa of %0d in range: %h", value, mant), mant <= 32'h8000_0000 && mant >= 32'h4000_0000);
    product = longint'(mant) * longint'(value);
    target = 64'd1 << (31 + lead);
    if (product > target) begin
      error = real'(product - target) / real'(target);
    end else begin
      error = real'(target - product) / real'(target);
    end
    if (error > worst) worst = error;
    check($sformatf("1/%0d: relative error %e", value, error), error <= REL_BOUND);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && out_valid) begin
      check_result(sent.pop_front(), sent_cycle.pop_front());
    end
  end

  function automatic logic [31:0] pick_value(int n);
    int shift;
    if (n < 32) return 32'd1 << n;
    if (n < 64) return (32'd1 << (n - 32)) - 1 + ((n == 32) ? 1 : 0);
    if (n < 96) return (32'd3 << (n - 64)) >> 1;
    if (n < 512) return 32'(n);
    if (n == 512) return 32'hffff_ffff;
    if (n == 513) return 32'd0;
    shift = $urandom_range(0, 31);
    return $urandom() >> shift;
  endfunction

  initial begin
    automatic int issued = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "recip_random";
    end
    valid = 1'b0;
    x = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (issued < NUM_OPS) begin
      @(negedge clk);
      valid = ($urandom_range(0, 3) != 0);
      x = pick_value(issued);
      if (valid) begin
        sent.push_back(x);
        sent_cycle.push_back(cycle);
        issued++;
      end
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (RECIP_LAT + 2) @(posedge clk);
    check("all results returned", sent.size() == 0);
    $display("%s: worst relative error %e (2^%0.2f)", test_name, worst, $ln(worst) / $ln(2.0));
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
