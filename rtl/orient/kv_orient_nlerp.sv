// Interpolation fraction, nlerp and one Newton normalization, one answer per cycle.
module kv_orient_nlerp
  import kv_pkg::*;
  import kv_orient_pkg::*;
#(
    parameter int INFO_W = 8
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic   [INFO_W-1:0] i_info,
    input  quat_t               i_qa,
    input  quat_t               i_qb,
    input  logic   [  DT_W-1:0] i_offset,  // ticks from the lower entry
    input  recip_t              i_recip,   // of the interval between the two entries
    input  logic                i_f_zero,  // answer qa itself
    output logic                o_valid,
    output logic   [INFO_W-1:0] o_info,
    output quat_t               o_q
);

  localparam int PROD_W = 2 * QUAT_W;
  localparam int F_STAGE = MUL_LAT + 1;  // fraction registered
  localparam int L_STAGE = F_STAGE + MUL_LAT + 1;  // lerp registered
  localparam int N_STAGE = L_STAGE + MUL_LAT + 1;  // pair sums of the squares registered
  localparam int G_STAGE = N_STAGE + 3;  // gain registered
  localparam int HALF_W = QUAT_W;
  localparam int LAT = G_STAGE + MUL_LAT + 1;
  localparam int LERP_SUM_W = QUAT_W + 3;  // qa plus the product over 2^30
  localparam int LERP_LO_W = 17;
  localparam int LERP_HI_W = LERP_SUM_W - LERP_LO_W;

  // CONTROL PIPELINE
  logic [LAT-1:0] valid_r;
  logic [INFO_W-1:0] info_r[LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    info_r[0] <= i_info;
    for (int k = 1; k < LAT; k++) begin
      info_r[k] <= info_r[k-1];
    end
  end

  // FRACTION
  // The offset times the reciprocal mantissa (read as Q1.30) carries 30
  // fraction bits once shifted down by the reciprocal exponent.
  logic                     frac_valid;
  logic signed [PROD_W-1:0] frac_prod;
  logic        [ EXP_W-1:0] exp_r      [MUL_LAT];
  logic                     f_zero_r   [MUL_LAT];
  lane_t                    f_r;
  logic        [PROD_W-1:0] frac_shift;

  kv_mul #(
      .A_W(QUAT_W),
      .B_W(QUAT_W)
  ) u_mul_frac (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_a    ({1'b0, i_offset}),
      .i_b    ({1'b0, i_recip.mant[MANT_W-1:1]}),
      .o_valid(frac_valid),
      .o_p    (frac_prod)
  );

  always_ff @(posedge i_clk) begin
    exp_r[0]    <= i_recip.exp;
    f_zero_r[0] <= i_f_zero;
    for (int k = 1; k < MUL_LAT; k++) begin
      exp_r[k]    <= exp_r[k-1];
      f_zero_r[k] <= f_zero_r[k-1];
    end
  end

  assign frac_shift = frac_prod >> exp_r[MUL_LAT-1];

  always_ff @(posedge i_clk) begin
    if (f_zero_r[MUL_LAT-1]) begin
      f_r <= '0;
    end else if (frac_shift > PROD_W'(Q_ONE)) begin
      f_r <= Q_ONE;
    end else begin
      f_r <= frac_shift[QUAT_W-1:0];
    end
  end

  // OPERAND DELAY
  lanes_t qa_r   [L_STAGE-1];
  lanes_t diff_r [F_STAGE];
  lanes_t qa_lanes;
  lanes_t qb_lanes;

  assign qa_lanes = quat_to_lanes(i_qa);
  assign qb_lanes = quat_to_lanes(i_qb);

  always_ff @(posedge i_clk) begin
    qa_r[0] <= qa_lanes;
    for (int c = 0; c < 4; c++) begin
      diff_r[0][c] <= sub_sat(qb_lanes[c], qa_lanes[c]);
    end
    for (int k = 1; k < L_STAGE - 1; k++) begin
      qa_r[k] <= qa_r[k-1];
    end
    for (int k = 1; k < F_STAGE; k++) begin
      diff_r[k] <= diff_r[k-1];
    end
  end

  // LERP, SQUARES AND SCALE
  logic signed [PROD_W-1:0] lerp_prod  [                4];
  logic signed [PROD_W-1:0] square_prod[                4];
  logic signed [PROD_W-1:0] scale_prod [                4];
  logic                     lane_valid [                3] [4];
  lanes_t                   lerp_r;
  lanes_t                   l_r        [G_STAGE - L_STAGE];
  logic        [  HALF_W:0] pair_lo_r  [                2];
  logic        [  HALF_W:0] pair_hi_r  [                2];
  logic        [HALF_W+1:0] sum_lo_r;
  logic        [HALF_W+1:0] sum_hi_r;
  logic signed [ SUM_W-1:0] norm_r;
  lane_t                    gain_r;
  lanes_t                   q_r;

  for (genvar c = 0; c < 4; c++) begin : g_lane
    kv_mul #(
        .A_W(QUAT_W),
        .B_W(QUAT_W)
    ) u_mul_lerp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[F_STAGE-1]),
        .i_a    (diff_r[F_STAGE-1][c]),
        .i_b    (f_r),
        .o_valid(lane_valid[0][c]),
        .o_p    (lerp_prod[c])
    );

    kv_mul #(
        .A_W(QUAT_W),
        .B_W(QUAT_W)
    ) u_mul_square (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[L_STAGE-1]),
        .i_a    (lerp_r[c]),
        .i_b    (lerp_r[c]),
        .o_valid(lane_valid[1][c]),
        .o_p    (square_prod[c])
    );

    kv_mul #(
        .A_W(QUAT_W),
        .B_W(QUAT_W)
    ) u_mul_scale (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[G_STAGE-1]),
        .i_a    (l_r[G_STAGE-L_STAGE-1][c]),
        .i_b    (gain_r),
        .o_valid(lane_valid[2][c]),
        .o_p    (scale_prod[c])
    );

    // The lerp is qa + (p + 2^29) / 2^30, saturated. The sum is split at bit LERP_LO_W, and
    // its high part is formed for both carries of the low part, so that no add spans more than
    // 18 bits ahead of the saturation.
    logic        [   LERP_LO_W:0] lerp_lo;
    logic        [ LERP_HI_W-1:0] lerp_hi_a;
    logic        [ LERP_HI_W-1:0] lerp_hi_p;
    logic        [ LERP_HI_W-1:0] lerp_hi  [2];
    logic signed [LERP_SUM_W-1:0] lerp_sum;

    always_comb begin
      lerp_lo    = {1'b0, qa_r[L_STAGE-2][c][LERP_LO_W-1:0]}
                 + {1'b0, lerp_prod[c][30+LERP_LO_W-1:30]} + (LERP_LO_W + 1)'(lerp_prod[c][29]);
      lerp_hi_a  = LERP_HI_W'($signed(qa_r[L_STAGE-2][c][QUAT_W-1:LERP_LO_W]));
      lerp_hi_p  = LERP_HI_W'($signed(lerp_prod[c][PROD_W-1:30+LERP_LO_W]));
      lerp_hi[0] = lerp_hi_a + lerp_hi_p;
      lerp_hi[1] = lerp_hi_a + lerp_hi_p + 1'b1;
      lerp_sum   = {lerp_hi[lerp_lo[LERP_LO_W]], lerp_lo[LERP_LO_W-1:0]};
    end

    always_ff @(posedge i_clk) begin
      if (lerp_sum[LERP_SUM_W-1:QUAT_W-1] == '0 || lerp_sum[LERP_SUM_W-1:QUAT_W-1] == '1) begin
        lerp_r[c] <= lerp_sum[QUAT_W-1:0];
      end else begin
        lerp_r[c] <= lerp_sum[LERP_SUM_W-1] ? LANE_MIN[QUAT_W-1:0] : LANE_MAX[QUAT_W-1:0];
      end
      q_r[c] <= round30(ACC_W'(scale_prod[c]));
    end
  end

  always_ff @(posedge i_clk) begin
    l_r[0] <= lerp_r;
    for (int k = 1; k < G_STAGE - L_STAGE; k++) begin
      l_r[k] <= l_r[k-1];
    end
    // Squares are never negative, so their words add as unsigned 32-bit halves
    // in two steps and the low carries join the high word in a third.
    for (int k = 0; k < 2; k++) begin
      pair_lo_r[k] <= {1'b0, square_prod[2*k][HALF_W-1:0]} + {1'b0, square_prod[2*k+1][HALF_W-1:0]};
      pair_hi_r[k] <= {1'b0, square_prod[2*k][PROD_W-1:HALF_W]}
                    + {1'b0, square_prod[2*k+1][PROD_W-1:HALF_W]};
    end
    sum_lo_r <= {1'b0, pair_lo_r[0]} + {1'b0, pair_lo_r[1]};
    sum_hi_r <= {1'b0, pair_hi_r[0]} + {1'b0, pair_hi_r[1]};
    norm_r <= SUM_W'({(sum_hi_r + (HALF_W + 2)'(sum_lo_r[HALF_W+1:HALF_W])), sum_lo_r[HALF_W-1:0]});
    gain_r <= newton_gain(norm_r);
  end

  // OUTPUT
  assign o_valid = valid_r[LAT-1];
  assign o_info  = info_r[LAT-1];
  assign o_q     = lanes_to_quat(q_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lerp_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_valid[0][0] == valid_r[L_STAGE-2]);
  a_square_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_valid[1][3] == valid_r[N_STAGE-2]);
  a_scale_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_valid[2][0] == valid_r[LAT-2]);
  a_fraction_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frac_valid == valid_r[MUL_LAT-1]);
  a_fraction_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[F_STAGE-1] |-> (f_r >= 0) && (f_r <= Q_ONE));
`endif

endmodule
