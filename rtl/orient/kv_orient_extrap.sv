// Late-latch step of the horizon answer by the rate of the history interval that holds it.
module kv_orient_extrap
  import kv_pkg::*;
  import kv_orient_pkg::*;
#(
    parameter int INFO_W = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // interval of the horizon, NLERP_LAT cycles ahead of its answer
    input  logic                   i_pair_valid,
    input  logic                   i_extrapolate,
    input  logic                   i_span_limited,
    input  logic   [LL_SPAN_W-1:0] i_span,
    input  quat_t                  i_qa,
    input  quat_t                  i_qb,
    input  recip_t                 i_recip,
    // answer at the horizon
    input  logic                   i_valid,
    input  logic   [   INFO_W-1:0] i_info,
    input  quat_t                  i_q,
    output logic                   o_valid,
    output logic   [   INFO_W-1:0] o_info,
    output quat_t                  o_q,
    output logic                   o_extrapolated,
    output logic                   o_span_limited
);

  localparam int RATIO_W = 31;  // span over interval, 6 + exp fraction bits
  localparam int SHIFT_W = EXP_W + 1;
  localparam int RATIO_LSB = 24;
  localparam int HALF_W = QUAT_W;

  // Rate half: cycles after the pair.
  localparam int D_STAGE = MUL_LAT + ROUND_SUM_LAT;  // interval half angle registered
  localparam int V_PROD = D_STAGE + MUL_LAT;  // its product with the ratio
  localparam int V_STAGE = V_PROD + 2;  // shifted, then clamped
  localparam int V_WAIT = NLERP_LAT - V_STAGE;

  // Step half: cycles after the horizon answer.
  localparam int P_STAGE = MUL_LAT + ROUND_SUM_LAT;  // step product registered
  localparam int N_STAGE = P_STAGE + MUL_LAT + 1;  // pair sums of the squares
  localparam int G_STAGE = N_STAGE + 3;  // gain registered
  localparam int R_STAGE = G_STAGE + MUL_LAT + 1;  // scaled and rounded
  localparam int Q_STAGE = R_STAGE + 1;  // saturated
  localparam int OUT_WAIT = EXTRAP_LAT - Q_STAGE;

  localparam logic signed [TERM_W-1:0] V_HIGH = TERM_W'(H_LIMIT);
  localparam logic signed [TERM_W-1:0] V_LOW = -TERM_W'(H_LIMIT);

  // Hamilton product lane c sums a[j] * b[c ^ j] over j, with the signs of QMUL_NEG.
  function automatic logic [3:0] lane_neg(input logic [1:0] c);
    logic [3:0] neg;
    for (int j = 0; j < 4; j++) begin
      neg[j] = QMUL_NEG[j][c];
    end
    return neg;
  endfunction

  // RATE CONTROL
  logic [  V_STAGE-1:0] ext_rate_r;
  logic [  V_STAGE-1:0] lim_rate_r;
  logic [NLERP_LAT-1:0] pair_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_rate_r   <= '0;
      lim_rate_r   <= '0;
      pair_valid_r <= '0;
    end else begin
      ext_rate_r   <= {ext_rate_r[V_STAGE-2:0], i_pair_valid && i_extrapolate};
      lim_rate_r   <= {lim_rate_r[V_STAGE-2:0], i_pair_valid && i_extrapolate && i_span_limited};
      pair_valid_r <= {pair_valid_r[NLERP_LAT-2:0], i_pair_valid};
    end
  end

  // INTERVAL HALF ANGLE
  // d = round30(conj(qa) (x) qb), vector part only.
  lanes_t                   conj_a;
  lanes_t                   pair_b;
  lane_t                    half_d [1:3];
  logic signed [TERM_W-1:0] d_prod [1:3] [4];

  always_comb begin
    conj_a    = quat_to_lanes(i_qa);
    pair_b    = quat_to_lanes(i_qb);
    conj_a[1] = neg_sat(conj_a[1]);
    conj_a[2] = neg_sat(conj_a[2]);
    conj_a[3] = neg_sat(conj_a[3]);
  end

  for (genvar c = 1; c < 4; c++) begin : g_half
    for (genvar j = 0; j < 4; j++) begin : g_term
      // verilator lint_off UNUSEDSIGNAL
      logic prod_valid;
      // verilator lint_on UNUSEDSIGNAL
      kv_mul #(
          .A_W(QUAT_W),
          .B_W(QUAT_W)
      ) u_mul (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(i_pair_valid),
          .i_a    (conj_a[j]),
          .i_b    (pair_b[c^j]),
          .o_valid(prod_valid),
          .o_p    (d_prod[c][j])
      );
    end

    kv_orient_round_sum #(
        .NEG(lane_neg(c))
    ) u_sum (
        .i_clk (i_clk),
        .i_term(d_prod[c]),
        .o_lane(half_d[c])
    );
  end

  // SPAN OVER INTERVAL
  // r = (s * (mant >> 1)) >> 24
  logic                             ratio_valid;
  // The top two bits of the ratio product are zero and its low bits are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [LL_SPAN_W+MANT_W:0] ratio_prod;
  // verilator lint_on UNUSEDSIGNAL
  logic        [       RATIO_W-1:0] ratio_r     [D_STAGE-MUL_LAT];
  logic        [         EXP_W-1:0] exp_r       [         V_PROD];

  kv_mul #(
      .A_W(LL_SPAN_W + 1),
      .B_W(MANT_W)
  ) u_mul_ratio (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_pair_valid),
      .i_a    ({1'b0, i_span}),
      .i_b    ({1'b0, i_recip.mant[MANT_W-1:1]}),
      .o_valid(ratio_valid),
      .o_p    (ratio_prod)
  );

  always_ff @(posedge i_clk) begin
    ratio_r[0] <= ratio_prod[RATIO_LSB+RATIO_W-1:RATIO_LSB];
    for (int k = 1; k < D_STAGE - MUL_LAT; k++) begin
      ratio_r[k] <= ratio_r[k-1];
    end
    exp_r[0] <= i_recip.exp;
    for (int k = 1; k < V_PROD; k++) begin
      exp_r[k] <= exp_r[k-1];
    end
  end

  // SPAN HALF ANGLE
  // v = clamp((d * r) >>> (exp + 6), -2^26, 2^26), zero for a query that is not extrapolated.
  logic  [SHIFT_W-1:0] v_shift;
  lane_t               v_clamp_r[     3];
  lane_t               v_r      [V_WAIT] [3];

  assign v_shift = SHIFT_W'(exp_r[V_PROD-1]) + SHIFT_W'(6);

  for (genvar i = 0; i < 3; i++) begin : g_span
    logic signed [TERM_W-1:0] v_prod;
    logic signed [TERM_W-1:0] v_shifted_r;
    // verilator lint_off UNUSEDSIGNAL
    logic                     prod_valid;
    // verilator lint_on UNUSEDSIGNAL

    kv_mul #(
        .A_W(QUAT_W),
        .B_W(QUAT_W)
    ) u_mul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pair_valid_r[D_STAGE-1]),
        .i_a    (half_d[i+1]),
        .i_b    ({1'b0, ratio_r[D_STAGE-MUL_LAT-1]}),
        .o_valid(prod_valid),
        .o_p    (v_prod)
    );

    always_ff @(posedge i_clk) begin
      v_shifted_r <= v_prod >>> v_shift;
      if (!ext_rate_r[V_STAGE-2]) begin
        v_clamp_r[i] <= '0;
      end else if (v_shifted_r > V_HIGH) begin
        v_clamp_r[i] <= H_LIMIT;
      end else if (v_shifted_r < V_LOW) begin
        v_clamp_r[i] <= -H_LIMIT;
      end else begin
        v_clamp_r[i] <= v_shifted_r[QUAT_W-1:0];
      end
    end
  end

  // WAIT FOR THE HORIZON ANSWER
  logic [V_WAIT-1:0] ext_wait_r;
  logic [V_WAIT-1:0] lim_wait_r;

  always_ff @(posedge i_clk) begin
    v_r[0] <= v_clamp_r;
    for (int k = 1; k < V_WAIT; k++) begin
      v_r[k] <= v_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_wait_r <= '0;
      lim_wait_r <= '0;
    end else begin
      ext_wait_r <= {ext_wait_r[V_WAIT-2:0], ext_rate_r[V_STAGE-1]};
      lim_wait_r <= {lim_wait_r[V_WAIT-2:0], lim_rate_r[V_STAGE-1]};
    end
  end

  // STEP CONTROL
  logic [EXTRAP_LAT-1:0] valid_r;
  logic [EXTRAP_LAT-1:0] ext_r;
  logic [EXTRAP_LAT-1:0] lim_r;
  logic [INFO_W-1:0] info_r[EXTRAP_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      ext_r   <= '0;
      lim_r   <= '0;
    end else begin
      valid_r <= {valid_r[EXTRAP_LAT-2:0], i_valid};
      ext_r   <= {ext_r[EXTRAP_LAT-2:0], i_valid && ext_wait_r[V_WAIT-1]};
      lim_r   <= {lim_r[EXTRAP_LAT-2:0], i_valid && lim_wait_r[V_WAIT-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    info_r[0] <= i_info;
    for (int k = 1; k < EXTRAP_LAT; k++) begin
      info_r[k] <= info_r[k-1];
    end
  end

  // STEP PRODUCT
  // p = round30(q_h (x) (2^30, v)). The term with the 2^30 lane is a shift. With v zero
  // and a unit gain below, the horizon answer passes unchanged.
  lanes_t qh;
  lane_t  step_v  [              1:3];
  lanes_t qh_r    [          MUL_LAT];
  lanes_t p_r;
  lanes_t p_wait_r[G_STAGE - P_STAGE];

  always_comb begin
    qh = quat_to_lanes(i_q);
    for (int i = 0; i < 3; i++) begin
      step_v[i+1] = v_r[V_WAIT-1][i];
    end
  end

  always_ff @(posedge i_clk) begin
    qh_r[0] <= qh;
    for (int k = 1; k < MUL_LAT; k++) begin
      qh_r[k] <= qh_r[k-1];
    end
  end

  for (genvar c = 0; c < 4; c++) begin : g_step
    logic signed [TERM_W-1:0] term[4];

    for (genvar j = 0; j < 4; j++) begin : g_term
      if (j == c) begin : g_shift
        assign term[j] = TERM_W'(qh_r[MUL_LAT-1][c]) <<< 30;
      end else begin : g_mul
        // verilator lint_off UNUSEDSIGNAL
        logic prod_valid;
        // verilator lint_on UNUSEDSIGNAL
        kv_mul #(
            .A_W(QUAT_W),
            .B_W(QUAT_W)
        ) u_mul (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_valid(i_valid),
            .i_a    (qh[j]),
            .i_b    (step_v[c^j]),
            .o_valid(prod_valid),
            .o_p    (term[j])
        );
      end
    end

    kv_orient_round_sum #(
        .NEG(lane_neg(c))
    ) u_sum (
        .i_clk (i_clk),
        .i_term(term),
        .o_lane(p_r[c])
    );
  end

  // NORM AND GAIN
  logic signed [TERM_W-1:0] square_prod [4];
  logic                     square_valid[4];
  logic        [  HALF_W:0] pair_lo_r   [2];
  logic        [  HALF_W:0] pair_hi_r   [2];
  logic        [HALF_W+1:0] sum_lo_r;
  logic        [HALF_W+1:0] sum_hi_r;
  logic signed [ SUM_W-1:0] norm_r;
  lane_t                    gain_r;

  for (genvar c = 0; c < 4; c++) begin : g_square
    kv_mul #(
        .A_W(QUAT_W),
        .B_W(QUAT_W)
    ) u_mul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[P_STAGE-1]),
        .i_a    (p_r[c]),
        .i_b    (p_r[c]),
        .o_valid(square_valid[c]),
        .o_p    (square_prod[c])
    );
  end

  always_ff @(posedge i_clk) begin
    p_wait_r[0] <= p_r;
    for (int k = 1; k < G_STAGE - P_STAGE; k++) begin
      p_wait_r[k] <= p_wait_r[k-1];
    end
    // Squares are never negative, so their words add as unsigned halves.
    for (int k = 0; k < 2; k++) begin
      pair_lo_r[k] <= {1'b0, square_prod[2*k][HALF_W-1:0]} + {1'b0, square_prod[2*k+1][HALF_W-1:0]};
      pair_hi_r[k] <= {1'b0, square_prod[2*k][TERM_W-1:HALF_W]}
                    + {1'b0, square_prod[2*k+1][TERM_W-1:HALF_W]};
    end
    sum_lo_r <= {1'b0, pair_lo_r[0]} + {1'b0, pair_lo_r[1]};
    sum_hi_r <= {1'b0, pair_hi_r[0]} + {1'b0, pair_hi_r[1]};
    norm_r <= SUM_W'({(sum_hi_r + (HALF_W + 2)'(sum_lo_r[HALF_W+1:HALF_W])), sum_lo_r[HALF_W-1:0]});
    gain_r <= ext_r[G_STAGE-2] ? newton_gain(norm_r) : Q_ONE;
  end

  // SCALE
  // round30 of one product is its bits from 30 up, plus bit 29.
  localparam int SCALED_W = TERM_W - 30 + 1;

  lanes_t q_r;
  quat_t  q_out_r[OUT_WAIT];

  for (genvar c = 0; c < 4; c++) begin : g_scale
    logic signed [  TERM_W-1:0] scale_prod;
    logic signed [SCALED_W-1:0] scaled_r;
    // verilator lint_off UNUSEDSIGNAL
    logic                       prod_valid;
    // verilator lint_on UNUSEDSIGNAL

    kv_mul #(
        .A_W(QUAT_W),
        .B_W(QUAT_W)
    ) u_mul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[G_STAGE-1]),
        .i_a    (p_wait_r[G_STAGE-P_STAGE-1][c]),
        .i_b    (gain_r),
        .o_valid(prod_valid),
        .o_p    (scale_prod)
    );

    always_ff @(posedge i_clk) begin
      scaled_r <= SCALED_W'(scale_prod >>> 30) + SCALED_W'({1'b0, scale_prod[29]});
      if (scaled_r[SCALED_W-1:QUAT_W-1] == '0 || scaled_r[SCALED_W-1:QUAT_W-1] == '1) begin
        q_r[c] <= scaled_r[QUAT_W-1:0];
      end else begin
        q_r[c] <= scaled_r[SCALED_W-1] ? LANE_MIN[QUAT_W-1:0] : LANE_MAX[QUAT_W-1:0];
      end
    end
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    q_out_r[0] <= lanes_to_quat(q_r);
    for (int k = 1; k < OUT_WAIT; k++) begin
      q_out_r[k] <= q_out_r[k-1];
    end
  end

  assign o_valid        = valid_r[EXTRAP_LAT-1];
  assign o_info         = info_r[EXTRAP_LAT-1];
  assign o_q            = q_out_r[OUT_WAIT-1];
  assign o_extrapolated = ext_r[EXTRAP_LAT-1];
  assign o_span_limited = lim_r[EXTRAP_LAT-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (V_WAIT >= 1 && OUT_WAIT >= 1)
    else $fatal(1, "kv_orient_extrap does not fit NLERP_LAT and EXTRAP_LAT");
  end

  a_answer_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid == pair_valid_r[NLERP_LAT-1]);
  a_ratio_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ratio_valid == pair_valid_r[MUL_LAT-1]);
  a_square_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) square_valid[0] == valid_r[N_STAGE-2]);
  a_limited_extrapolated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_span_limited |-> o_extrapolated);
  a_flags_with_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_extrapolated |-> o_valid);
  a_span_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (v_clamp_r[0] <= H_LIMIT) && (v_clamp_r[0] >= -H_LIMIT) && (v_clamp_r[2] <= H_LIMIT)
      && (v_clamp_r[2] >= -H_LIMIT));
  a_plain_unit_gain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[G_STAGE-1] && !ext_r[G_STAGE-1] |-> (gain_r == Q_ONE));
`endif

endmodule
