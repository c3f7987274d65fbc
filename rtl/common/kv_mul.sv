// Pipelined signed multiplier on 16-bit limbs, kv_pkg::MUL_LAT cycles from operands to product.
module kv_mul #(
    parameter int A_W = 32,
    parameter int B_W = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [    A_W-1:0] i_a,
    input  logic signed [    B_W-1:0] i_b,
    output logic                      o_valid,
    output logic signed [A_W+B_W-1:0] o_p
);

  localparam int LIMB_W = 16;
  localparam int OP_W = 2 * LIMB_W;
  localparam int LAT = kv_pkg::MUL_LAT;

  // OPERAND REGISTERS
  // Each partial product reads its own copy of its two limbs. A shared copy would drive two
  // arrays, and where several multipliers take the same operand synthesis would join their
  // registers too, so the copies are kept apart.
  logic signed [OP_W-1:0] a_ext;
  logic signed [OP_W-1:0] b_ext;

  (* keep *) logic [LIMB_W-1:0] a_lo_r[2];  // for ll and lh
  (* keep *) logic [LIMB_W-1:0] a_hi_r[2];  // for hl and hh
  (* keep *) logic [LIMB_W-1:0] b_lo_r[2];  // for ll and hl
  (* keep *) logic [LIMB_W-1:0] b_hi_r[2];  // for lh and hh

  assign a_ext = OP_W'(i_a);
  assign b_ext = OP_W'(i_b);

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      a_lo_r[c] <= a_ext[LIMB_W-1:0];
      a_hi_r[c] <= a_ext[OP_W-1:LIMB_W];
      b_lo_r[c] <= b_ext[LIMB_W-1:0];
      b_hi_r[c] <= b_ext[OP_W-1:LIMB_W];
    end
  end

  // PARTIAL PRODUCTS
  // The low limbs are unsigned and the high limbs carry the sign, so the cross
  // products are formed as 17x16 signed multiplies with a zero-extended low limb.
  logic signed [    LIMB_W:0] a_lo_ext;
  logic signed [    LIMB_W:0] b_lo_ext;
  logic        [2*LIMB_W-1:0] pp_ll_nxt;
  logic signed [  2*LIMB_W:0] pp_lh_nxt;
  logic signed [  2*LIMB_W:0] pp_hl_nxt;
  logic signed [2*LIMB_W-1:0] pp_hh_nxt;
  logic        [2*LIMB_W-1:0] pp_ll_r;
  logic signed [  2*LIMB_W:0] pp_lh_r;
  logic signed [  2*LIMB_W:0] pp_hl_r;
  logic signed [2*LIMB_W-1:0] pp_hh_r;

  assign a_lo_ext  = {1'b0, a_lo_r[1]};
  assign b_lo_ext  = {1'b0, b_lo_r[1]};
  assign pp_ll_nxt = a_lo_r[0] * b_lo_r[0];
  assign pp_lh_nxt = a_lo_ext * $signed(b_hi_r[0]);
  assign pp_hl_nxt = $signed(a_hi_r[0]) * b_lo_ext;
  assign pp_hh_nxt = $signed(a_hi_r[1]) * $signed(b_hi_r[1]);

  always_ff @(posedge i_clk) begin
    pp_ll_r <= pp_ll_nxt;
    pp_lh_r <= pp_lh_nxt;
    pp_hl_r <= pp_hl_nxt;
    pp_hh_r <= pp_hh_nxt;
  end

  // SPLIT SUM
  // The middle products are added in two parts so that no stage carries across
  // more than 32 bits: bits 31:16 of the result and a carry into the high word.
  logic        [  LIMB_W+1:0] mid_lo_nxt;
  logic signed [  LIMB_W+1:0] mid_hi_nxt;
  logic        [  LIMB_W+1:0] mid_lo_r;
  logic signed [  LIMB_W+1:0] mid_hi_r;
  logic        [  LIMB_W-1:0] low_r;
  logic signed [2*LIMB_W-1:0] hh_r;

  assign mid_lo_nxt = (LIMB_W + 2)'(pp_ll_r[2*LIMB_W-1:LIMB_W])
                    + (LIMB_W + 2)'(pp_lh_r[LIMB_W-1:0])
                    + (LIMB_W + 2)'(pp_hl_r[LIMB_W-1:0]);
  assign mid_hi_nxt = (LIMB_W + 2)'($signed(
      pp_lh_r[2*LIMB_W:LIMB_W]
  )) + (LIMB_W + 2)'($signed(
      pp_hl_r[2*LIMB_W:LIMB_W]
  ));

  always_ff @(posedge i_clk) begin
    mid_lo_r <= mid_lo_nxt;
    mid_hi_r <= mid_hi_nxt;
    low_r    <= pp_ll_r[LIMB_W-1:0];
    hh_r     <= pp_hh_r;
  end

  // HIGH WORD
  logic signed [2*LIMB_W-1:0] high_nxt;
  // Operands narrower than 32 bits leave the top of the product unused.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [  2*OP_W-1:0] product_r;
  // verilator lint_on UNUSEDSIGNAL

  assign high_nxt = hh_r + (2 * LIMB_W)'(mid_hi_r) + (2 * LIMB_W)'(mid_lo_r[LIMB_W+1:LIMB_W]);

  always_ff @(posedge i_clk) begin
    product_r <= {high_nxt, mid_lo_r[LIMB_W-1:0], low_r};
  end

  assign o_p = product_r[A_W+B_W-1:0];

  // VALID PIPELINE
  logic [LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LAT-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (A_W >= 2 && A_W <= OP_W && B_W >= 2 && B_W <= OP_W)
    else $fatal(1, "kv_mul supports operands of 2 to 32 bits");
    assert (LAT == 4)
    else $fatal(1, "kv_mul is built for a latency of four");
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LAT o_valid);
`endif

endmodule
