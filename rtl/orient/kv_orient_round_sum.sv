// Rounded Q2.30 sum of four signed products, added in 32-bit words over four cycles.
module kv_orient_round_sum
  import kv_pkg::*;
  import kv_orient_pkg::*;
#(
    parameter logic [3:0] NEG = 4'b0000  // terms that are subtracted
) (
    input  logic                     i_clk,
    input  logic signed [TERM_W-1:0] i_term[4],
    output lane_t                    o_lane
);

  localparam int WORD_W = 32;
  localparam int HIGH_W = TERM_W - WORD_W;
  localparam int PAIR_SUM_W = WORD_W + 1;
  localparam int SUM_LO_W = WORD_W + 2;
  localparam int BIAS_LO_W = WORD_W + 3;
  localparam int TOTAL_HI_W = HIGH_W + 3;
  localparam int ROUND_W = TOTAL_HI_W + 2;  // the sum shifted down by 30

  // A subtracted term enters as its complement, and the missing ones join the rounding bias.
  localparam logic [BIAS_LO_W-1:0] BIAS = BIAS_LO_W'((64'd1 << 29) + 64'($countones(NEG)));

  // STAGE 1: PAIRS
  logic        [    TERM_W-1:0] operand  [4];
  logic        [PAIR_SUM_W-1:0] pair_lo_r[2];
  logic signed [PAIR_SUM_W-1:0] pair_hi_r[2];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      operand[k] = NEG[k] ? ~i_term[k] : i_term[k];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < 2; m++) begin
      pair_lo_r[m] <= {1'b0, operand[2*m][WORD_W-1:0]} + {1'b0, operand[2*m+1][WORD_W-1:0]};
      pair_hi_r[m] <= PAIR_SUM_W'($signed(
          operand[2*m][TERM_W-1:WORD_W]
      )) + PAIR_SUM_W'($signed(
          operand[2*m+1][TERM_W-1:WORD_W]
      ));
    end
  end

  // STAGE 2: WORDS
  logic        [  SUM_LO_W-1:0] sum_lo_r;
  logic signed [TOTAL_HI_W-1:0] sum_hi_r;

  always_ff @(posedge i_clk) begin
    sum_lo_r <= {1'b0, pair_lo_r[0]} + {1'b0, pair_lo_r[1]};
    sum_hi_r <= TOTAL_HI_W'(pair_hi_r[0]) + TOTAL_HI_W'(pair_hi_r[1]);
  end

  // STAGE 3: ROUNDING BIAS
  // Only the bits from 30 up reach the result, so the low word keeps those and its carries.
  localparam int BIASED_TOP_W = BIAS_LO_W - 30;

  // verilator lint_off UNUSEDSIGNAL
  logic        [   BIAS_LO_W-1:0] biased_lo;
  // verilator lint_on UNUSEDSIGNAL
  logic        [BIASED_TOP_W-1:0] biased_top_r;
  logic signed [  TOTAL_HI_W-1:0] biased_hi_r;

  assign biased_lo = {1'b0, sum_lo_r} + BIAS;

  always_ff @(posedge i_clk) begin
    biased_top_r <= biased_lo[BIAS_LO_W-1:30];
    biased_hi_r  <= sum_hi_r;
  end

  // STAGE 4: CARRY AND SATURATION
  logic signed [TOTAL_HI_W-1:0] total_hi;
  logic signed [   ROUND_W-1:0] rounded;

  always_comb begin
    total_hi = biased_hi_r + TOTAL_HI_W'(biased_top_r[BIASED_TOP_W-1:WORD_W-30]);
    rounded  = {total_hi, biased_top_r[WORD_W-31:0]};
  end

  always_ff @(posedge i_clk) begin
    if (rounded[ROUND_W-1:QUAT_W-1] == '0 || rounded[ROUND_W-1:QUAT_W-1] == '1) begin
      o_lane <= rounded[QUAT_W-1:0];
    end else begin
      o_lane <= rounded[ROUND_W-1] ? LANE_MIN[QUAT_W-1:0] : LANE_MAX[QUAT_W-1:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ROUND_SUM_LAT == 4)
    else $fatal(1, "kv_orient_round_sum is built for a latency of four");
  end
`endif

endmodule
