// Quaternion normalization datapath of the smoother: squared norm, seed and output scale.
module kv_smoother_norm
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // lane results
    input acc_t  i_mac_acc[4],
    input lane_t i_acc0,        // lane 0 rounded in the hold step

    // steps of the sequencer
    input logic i_hold,    // lane results are held
    input logic i_half,    // pairwise sums of the squares
    input logic i_sum,     // sum of the pairs
    input logic i_carry,   // carry between the halves
    input logic i_shift,   // leading-one search
    input logic i_prep,    // scaled norm and seed
    input logic i_scale,   // output scale of this normalization
    input logic i_y_next,  // next Newton estimate
    input logic i_finish,  // normalized lanes

    output lane_t  o_n,       // scaled squared norm in [0.25, 1)
    output lane_t  o_y,       // estimate of 1 / sqrt(n)
    output lane_t  o_newton,  // (3 - n y y) / 2
    output lanes_t o_out
);

  // Seeds of 1 / sqrt(n) for n in [0.25, 1), indexed by the top four fraction bits.
  localparam logic [31:0] SEED[16] = '{
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h78ad_f778,
      32'h6d28_a4f0,
      32'h6469_5585,
      32'h5d7a_5d1b,
      32'h57ce_a99d,
      32'h530e_afa5,
      32'h4f00_d944,
      32'h4b7d_8317,
      32'h4868_6148,
      32'h45ac_a3d5,
      32'h433a_98c6,
      32'h4106_2920
  };

  // The squared norm is summed in halves of HALF_SUM_W bits over three steps.
  localparam int HALF_SUM_W = SUM_W / 2;

  // The output scale 2^k has k from -1 to 15, so the lanes are shifted right by 14 to 30 bits
  // ahead of the last rounding bit, and PRE_W bits hold them.
  localparam int PRE_SHIFT = 14;
  localparam int PRE_W = ACC_W - PRE_SHIFT;
  localparam logic signed [PRE_W-1:0] PRE_HIGH = PRE_W'(64'sh0_ffff_fffe);
  localparam logic signed [PRE_W-1:0] PRE_LOW = PRE_W'(-64'sh1_0000_0001);

  logic        [  HALF_SUM_W:0] half_lo_r                                     [2];
  logic        [HALF_SUM_W-1:0] half_hi_r                                     [2];
  logic        [  HALF_SUM_W:0] sum_lo_r;
  logic        [HALF_SUM_W-1:0] sum_hi_r;
  logic signed [     SUM_W-1:0] norm_sum_r;  // squared norm, 60 fraction bits
  logic signed [           7:0] norm_msb;
  logic signed [           7:0] norm_shift;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [     SUM_W-1:0] norm_scaled;  // only the Q2.30 window is kept
  // verilator lint_on UNUSEDSIGNAL
  lane_t                        norm_n_nxt;
  lanes_t                       norm_out;
  logic        [      QUAT_W:0] norm_low_up                                   [4];
  logic        [HALF_SUM_W-1:0] sq_lo                                         [4];
  logic        [HALF_SUM_W-1:0] sq_hi                                         [4];
  logic signed [           7:0] norm_shift_r;
  logic signed [     PRE_W-1:0] norm_pre_r                                    [4];  // lanes / 2^(29 - k)
  // The scale shift fans out over every bit of four lanes, so each lane has its own copy.
  (* keep *)logic        [           4:0] norm_pshift_r                                 [4];  // 15 - k
  lane_t                        norm_n_r;
  lane_t                        norm_y_r;
  logic signed [           5:0] norm_k_r;  // 1 / |x| = y * 2^k
  lanes_t                       norm_out_r;

  // ARITHMETIC
  always_comb begin
    for (int c = 0; c < 4; c++) begin
      {sq_hi[c], sq_lo[c]} = SUM_W'(i_mac_acc[c]);
    end
    norm_msb = 0;
    for (int b = 0; b < 62; b++) begin
      if (norm_sum_r[b]) begin
        norm_msb = 8'(b);
      end
    end
    // Shift by an even count so that the squared norm lands in [2^58, 2^60).
    norm_shift = 58 - norm_msb;
    if (norm_shift[0]) begin
      norm_shift = norm_shift + 1;
    end
    if (norm_shift > 30) begin
      norm_shift = 30;
    end
    norm_scaled = (norm_shift_r >= 0) ? (norm_sum_r <<< norm_shift_r)
                                      : (norm_sum_r >>> (-norm_shift_r));
    norm_n_nxt = norm_scaled[QUAT_W+29:30];
    for (int c = 0; c < 4; c++) begin
      norm_low_up[c] = norm_pre_r[c][QUAT_W:0] + 1'b1;
    end
    o_newton = sat_lane(((SUM_W'(3) <<< 30) - SUM_W'(i_acc0)) >>> 1);
    // With t the lane shifted right by 29 - k, the result is (t + 1) / 2 rounded down, which
    // saturates outside the bounds below, so only the low 33 bits of t are added.
    for (int c = 0; c < 4; c++) begin
      if (norm_pre_r[c] > PRE_HIGH) begin
        norm_out[c] = LANE_MAX[QUAT_W-1:0];
      end else if (norm_pre_r[c] < PRE_LOW) begin
        norm_out[c] = LANE_MIN[QUAT_W-1:0];
      end else begin
        norm_out[c] = norm_low_up[c][QUAT_W:1];
      end
    end
  end

  // STEPS
  always_ff @(posedge i_clk) begin
    // The lanes are shifted in the hold step and rounded in the last step. Adding the rounding
    // bit ahead of the shift took a 70-bit carry.
    if (i_hold) begin
      for (int c = 0; c < 4; c++) begin
        norm_pre_r[c] <= PRE_W'((i_mac_acc[c] >>> PRE_SHIFT) >>> norm_pshift_r[c]);
      end
    end
    // The pair sums are taken every cycle, so that the step decode stays off their adds. The
    // sum step reads those of the half step, whose lanes hold the squares.
    for (int k = 0; k < 2; k++) begin
      half_lo_r[k] <= {1'b0, sq_lo[2*k]} + {1'b0, sq_lo[2*k+1]};
      half_hi_r[k] <= sq_hi[2*k] + sq_hi[2*k+1];
    end
    if (i_sum) begin
      sum_lo_r <= {1'b0, half_lo_r[0][HALF_SUM_W-1:0]} + {1'b0, half_lo_r[1][HALF_SUM_W-1:0]};
      sum_hi_r <= half_hi_r[0] + half_hi_r[1] + HALF_SUM_W'(half_lo_r[0][HALF_SUM_W])
                + HALF_SUM_W'(half_lo_r[1][HALF_SUM_W]);
    end
    if (i_carry) begin
      norm_sum_r <= {sum_hi_r + HALF_SUM_W'(sum_lo_r[HALF_SUM_W]), sum_lo_r[HALF_SUM_W-1:0]};
    end
    // The leading-one search gets a step of its own, ahead of the shift and the seed table.
    if (i_shift) begin
      norm_shift_r <= norm_shift;
    end
    if (i_prep) begin
      norm_n_r <= norm_n_nxt;
      norm_y_r <= lane_t'(SEED[norm_n_nxt[29:26]]);
      norm_k_r <= 6'(norm_shift_r >>> 1);
    end
    // The scale of the result is set here, well before the last hold step reads it.
    if (i_scale) begin
      for (int c = 0; c < 4; c++) begin
        norm_pshift_r[c] <= 5'(15 - norm_k_r);
      end
    end
    if (i_y_next) begin
      norm_y_r <= i_acc0;
    end
    if (i_finish) begin
      norm_out_r <= norm_out;
    end
  end

  // OUTPUT
  assign o_n   = norm_n_r;
  assign o_y   = norm_y_r;
  assign o_out = norm_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_norm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scale |-> (norm_n_r >= 32'sh1000_0000) && (norm_n_r < Q_ONE));
  a_sum_after_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum |-> $past(i_half));
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_hold, i_half, i_sum, i_carry, i_shift, i_prep, i_scale, i_y_next, i_finish}
  ));
`endif

endmodule
