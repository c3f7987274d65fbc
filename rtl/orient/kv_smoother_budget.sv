// Row budget of late latch: edge distances, the products of its shift, and the search.
module kv_smoother_budget
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame settings
    input logic                          i_fine,      // rooms less the shift of the rows' turn
    input logic        [LL_BUDGET_W-1:0] i_budget,    // ll_budget, 20 fraction bits
    input logic signed [           23:0] i_crop_x,    // Q14.8, edge system
    input logic signed [           23:0] i_crop_y,
    input logic signed [           31:0] i_cx,        // Q16.16
    input logic signed [           31:0] i_cy,
    input logic        [           15:0] i_margin_x,
    input logic        [           15:0] i_margin_y,
    input logic        [           31:0] i_fx,        // Q16.16
    input logic        [           31:0] i_fy,

    // margin unit
    input logic          i_lens_en,
    input lane_t         i_stretch_k  [4],  // 1 + kxx', kxy', kyx', 1 + kyy', Q15.16
    input lane_t         i_stretch    [4],  // kxx', kxy', kyx', kyy', Q15.16
    input logic   [31:0] i_span_x,          // out_w * scale_x, Q15.16
    input logic   [31:0] i_span_y,
    input logic   [31:0] i_room_x,          // Q16.8, zero where the table uses the margin up
    input logic   [31:0] i_room_y,
    input recip_t        i_recip_fx,        // reciprocals of the focal lengths
    input recip_t        i_recip_fy,
    input logic          i_focal_zero [2],  // a focal length is zero
    input logic          i_recips_back,     // every reciprocal of the start step has returned

    // step of the sequencer
    input logic i_budget_start,  // row budget and its rooms, once the reciprocals are back

    output logic o_budget_done,
    output logic [LL_BUDGET_W-1:0] o_row_budget,
    output logic [31:0] o_room_x,  // rooms of the clamp, Q16.16
    output logic [31:0] o_room_y
);

  // EDGE DISTANCES
  // The largest distances X and Y of the crop grown by its margins from the principal point,
  // exact in Q.16 and then rounded up to Q18.13. The frame settings hold for the frame, so they
  // are formed every cycle.
  localparam int EDGE_W = 37;  // signed Q.16
  localparam int REACH_W = 31;  // Q18.13

  logic signed [EDGE_W-1:0] edge_x_r[2];  // left and right edge less cx
  logic signed [EDGE_W-1:0] edge_y_r[2];
  logic [EDGE_W-1:0] span_x_abs_r[2];  // distances of the two edges
  logic [EDGE_W-1:0] span_y_abs_r[2];
  logic [REACH_W-1:0] reach_x_r;
  logic [REACH_W-1:0] reach_y_r;

  function automatic logic [EDGE_W-1:0] magnitude(input logic signed [EDGE_W-1:0] value);
    return value[EDGE_W-1] ? EDGE_W'(-value) : EDGE_W'(value);
  endfunction

  // the larger of the two edges, rounded up to 13 fraction bits
  function automatic logic [REACH_W-1:0] reach_up(input logic [EDGE_W-1:0] low,
                                                  input logic [EDGE_W-1:0] high);
    logic [EDGE_W-1:0] far;
    far = (low > high) ? low : high;
    return REACH_W'((far + EDGE_W'(7)) >> 3);
  endfunction

  logic signed [EDGE_W-1:0] base_x_r;  // crop_x - 0.5 - cx
  logic signed [EDGE_W-1:0] base_y_r;

  always_ff @(posedge i_clk) begin
    base_x_r <= (EDGE_W'(i_crop_x) <<< 8) - EDGE_W'(1 << 15) - EDGE_W'(i_cx);
    base_y_r <= (EDGE_W'(i_crop_y) <<< 8) - EDGE_W'(1 << 15) - EDGE_W'(i_cy);
    edge_x_r[0] <= base_x_r - (EDGE_W'(i_margin_x) << 16);
    edge_x_r[1] <= base_x_r + EDGE_W'(i_span_x) + (EDGE_W'(i_margin_x) << 16);
    edge_y_r[0] <= base_y_r - (EDGE_W'(i_margin_y) << 16);
    edge_y_r[1] <= base_y_r + EDGE_W'(i_span_y) + (EDGE_W'(i_margin_y) << 16);
    for (int k = 0; k < 2; k++) begin
      span_x_abs_r[k] <= magnitude(edge_x_r[k]);
      span_y_abs_r[k] <= magnitude(edge_y_r[k]);
    end
    reach_x_r <= reach_up(span_x_abs_r[0], span_x_abs_r[1]);
    reach_y_r <= reach_up(span_y_abs_r[0], span_y_abs_r[1]);
  end

  // Operands held for the frame. kv_recip may be low by 2^-28 relative, so nine units are added
  // to the halved mantissa, which makes it an upper bound of 1 / fx in units of 2^-(14 + exp).
  // fx and fy are rounded up to Q16.14, so every operand of the multiplier is below 2^31.
  localparam int OPERAND_W = 31;
  localparam logic [OPERAND_W-1:0] RECIP_UP = OPERAND_W'(9);
  localparam int K_ONE = 1 << 16;

  logic [OPERAND_W-1:0] inverse_x;  // 1 / fx, rounded up
  logic [OPERAND_W-1:0] inverse_y;
  logic [OPERAND_W-1:0] focal_x;  // fx, Q16.14 rounded up
  logic [OPERAND_W-1:0] focal_y;
  logic [OPERAND_W-1:0] stretch_xx;  // 1 + kxx', Q15.16
  logic [OPERAND_W-1:0] stretch_xy;  // kxy'
  logic [OPERAND_W-1:0] stretch_yx;
  logic [OPERAND_W-1:0] stretch_yy;  // 1 + kyy'

  always_comb begin
    inverse_x  = OPERAND_W'(i_recip_fx.mant >> 1) + RECIP_UP;
    inverse_y  = OPERAND_W'(i_recip_fy.mant >> 1) + RECIP_UP;
    focal_x    = OPERAND_W'((33'(i_fx) + 33'd3) >> 2);
    focal_y    = OPERAND_W'((33'(i_fy) + 33'd3) >> 2);
    stretch_xx = i_lens_en ? OPERAND_W'(i_stretch_k[0]) : OPERAND_W'(K_ONE);
    stretch_xy = i_lens_en ? OPERAND_W'(i_stretch[1]) : '0;
    stretch_yx = i_lens_en ? OPERAND_W'(i_stretch[2]) : '0;
    stretch_yy = i_lens_en ? OPERAND_W'(i_stretch_k[3]) : OPERAND_W'(K_ONE);
  end

  // Program of the multiplier. Each product passes a capture, a shift and a round-up stage,
  // and is readable RESULT_LAT ticks after its issue. The ticks are set so that every operand
  // is readable when its product issues.
  localparam int TICK_W = 7;
  localparam int RESULT_LAT = MUL_LAT + 3;
  localparam int SUM_LAT = 5;  // the T from the last product
  localparam int T_A = 1;
  localparam int T_A2 = T_A + RESULT_LAT;
  localparam int T_G = T_A2 + 2 + RESULT_LAT;  // G of both axes is readable
  localparam int T_H = T_G;  // four products by the stretch
  localparam int T_F = T_H + RESULT_LAT;  // eight products by the focal lengths
  localparam int T_SEARCH = T_F + 7 + RESULT_LAT + SUM_LAT;
  localparam int SEARCH_STEPS = LL_BUDGET_W;
  localparam int T_DONE = T_SEARCH + 1 + 2 * SEARCH_STEPS;

  typedef enum logic [3:0] {
    R_A,
    R_B,
    R_A2,
    R_B2,
    R_HX,  // G_x (1 + kxx')
    R_EX,  // G_y kxy'
    R_HY,
    R_EY,
    R_UX_HIGH,  // fx times the high and the low part of HX
    R_UX_LOW,
    R_VX_HIGH,
    R_VX_LOW,
    R_UY_HIGH,
    R_UY_LOW,
    R_VY_HIGH,
    R_VY_LOW
  } result_e;

  localparam int PROD_W = 2 * OPERAND_W;
  localparam int PART_W = 58;  // G k, Q20.38
  localparam int PART_LOW_W = 29;
  localparam int FAR_W = 60;  // f times the high part of G k, Q.23

  logic [TICK_W-1:0] tick_r;
  logic pending_r;
  logic done_r;
  logic wide_r;  // the budget is zero: A or B at 16 or more, a T past 2^36 or a focal length of zero
  logic issue;
  result_e issue_tag;
  logic [OPERAND_W-1:0] issue_a;
  logic [OPERAND_W-1:0] issue_b;

  logic [OPERAND_W-1:0] a_r;  // Q4.27
  logic [OPERAND_W-1:0] b_r;
  logic [OPERAND_W-1:0] a2_r;  // Q8.23
  logic [OPERAND_W-1:0] b2_r;
  logic [OPERAND_W-1:0] g_x_r;  // 1 + A^2 + B^2 / 2, Q9.22
  logic [OPERAND_W-1:0] g_y_r;
  logic [PART_W-1:0] part_r[4];  // HX, EX, HY, EY
  logic [FAR_W-1:0] far_r[4];  // UX, VX, UY, VY from the high parts, Q.23
  logic [OPERAND_W-1:0] near_r[4];  // from the low parts, rounded up to Q.23

  always_comb begin
    issue = 1'b1;
    issue_tag = R_A;
    issue_a = '0;
    issue_b = '0;
    unique case (int'(tick_r))
      T_A: begin
        issue_a = reach_x_r;
        issue_b = inverse_x;
      end
      T_A + 1: begin
        issue_tag = R_B;
        issue_a   = reach_y_r;
        issue_b   = inverse_y;
      end
      T_A2: begin
        issue_tag = R_A2;
        issue_a   = a_r;
        issue_b   = a_r;
      end
      T_A2 + 1: begin
        issue_tag = R_B2;
        issue_a   = b_r;
        issue_b   = b_r;
      end
      T_H: begin
        issue_tag = R_HX;
        issue_a   = g_x_r;
        issue_b   = stretch_xx;
      end
      T_H + 1: begin
        issue_tag = R_EX;
        issue_a   = g_y_r;
        issue_b   = stretch_xy;
      end
      T_H + 2: begin
        issue_tag = R_HY;
        issue_a   = g_y_r;
        issue_b   = stretch_yy;
      end
      T_H + 3: begin
        issue_tag = R_EY;
        issue_a   = g_x_r;
        issue_b   = stretch_yx;
      end
      T_F, T_F + 1, T_F + 2, T_F + 3, T_F + 4, T_F + 5, T_F + 6, T_F + 7: begin
        logic [2:0] slot;
        slot = 3'(int'(tick_r) - T_F);
        issue_tag = result_e'(4'(R_UX_HIGH) + 4'(slot));
        // fx takes HX and EY, fy takes EX and HY
        issue_a = (slot[2:1] == 2'd0 || slot[2:1] == 2'd3) ? focal_x : focal_y;
        issue_b = slot[0] ? OPERAND_W'(part_r[slot[2:1]][PART_LOW_W-1:0])
                          : OPERAND_W'(part_r[slot[2:1]][PART_W-1:PART_LOW_W]);
      end
      default: begin
        issue = 1'b0;
      end
    endcase
  end

  // MULTIPLIER
  logic                          mul_valid;
  // The operands are below 2^31, so the top two bits of the product are zero.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [2*OPERAND_W+1:0] mul_p;
  // verilator lint_on UNUSEDSIGNAL
  result_e                       tag_line_r    [MUL_LAT];
  logic                          prod_valid_r;
  result_e                       prod_tag_r;
  logic        [     PROD_W-1:0] prod_r;
  logic                          shift_valid_r;
  result_e                       shift_tag_r;
  logic        [     PROD_W-1:0] shifted_r;
  logic                          sticky_r;
  logic        [            5:0] shift_amount;
  logic        [     PROD_W-1:0] rounded;

  kv_mul #(
      .A_W(OPERAND_W + 1),
      .B_W(OPERAND_W + 1)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .i_a    ({1'b0, issue_a}),
      .i_b    ({1'b0, issue_b}),
      .o_valid(mul_valid),
      .o_p    (mul_p)
  );

  always_ff @(posedge i_clk) begin
    tag_line_r[0] <= issue_tag;
    for (int k = 1; k < MUL_LAT; k++) begin
      tag_line_r[k] <= tag_line_r[k-1];
    end
  end

  // Q.27 for A and B from the exponent of the reciprocal, Q.23 for the squares and the low parts.
  always_comb begin
    unique case (prod_tag_r)
      R_A: shift_amount = 6'(i_recip_fx.exp);
      R_B: shift_amount = 6'(i_recip_fy.exp);
      R_A2, R_B2: shift_amount = 6'd31;
      R_UX_LOW, R_VX_LOW, R_UY_LOW, R_VY_LOW: shift_amount = 6'(PART_LOW_W);
      default: shift_amount = 6'd0;
    endcase
    rounded = shifted_r + PROD_W'(sticky_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r  <= 1'b0;
      shift_valid_r <= 1'b0;
    end else begin
      prod_valid_r  <= mul_valid;
      shift_valid_r <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r      <= PROD_W'(mul_p);
    prod_tag_r  <= tag_line_r[MUL_LAT-1];
    shifted_r   <= prod_r >> shift_amount;
    sticky_r    <= (prod_r & ((PROD_W'(1) << shift_amount) - PROD_W'(1))) != '0;
    shift_tag_r <= prod_tag_r;
  end

  // RESULTS
  always_ff @(posedge i_clk) begin
    if (shift_valid_r) begin
      unique case (shift_tag_r)
        R_A: a_r <= OPERAND_W'(rounded);
        R_B: b_r <= OPERAND_W'(rounded);
        R_A2: a2_r <= OPERAND_W'(rounded);
        R_B2: b2_r <= OPERAND_W'(rounded);
        R_HX, R_EX, R_HY, R_EY: part_r[2'(shift_tag_r)] <= PART_W'(rounded);
        R_UX_HIGH, R_VX_HIGH, R_UY_HIGH, R_VY_HIGH: far_r[2'(shift_tag_r>>1)] <= FAR_W'(rounded);
        default: near_r[2'(shift_tag_r>>1)] <= OPERAND_W'(rounded);
      endcase
    end
  end

  // 1 + A^2 + B^2 / 2 and 1 + B^2 + A^2 / 2, each term rounded up
  always_ff @(posedge i_clk) begin
    g_x_r <= OPERAND_W'(33'(1 << 22) + ((33'(a2_r) + 33'd1) >> 1) + ((33'(b2_r) + 33'd3) >> 2));
    g_y_r <= OPERAND_W'(33'(1 << 22) + ((33'(b2_r) + 33'd1) >> 1) + ((33'(a2_r) + 33'd3) >> 2));
  end

  // T = (113/32) (U + V) in Q36.12, rounded up. U + V is in Q.23, where the high part of each
  // product counts in full and its low part rounded up. A sum from 2^57 on, a T of about 2^36
  // pixels or more, leaves no budget on any margin.
  localparam int W_W = 62;
  localparam int T_W = 48;
  localparam int SCALED_W = 65;

  logic [     W_W-1:0] part_u_r[2];  // U of each axis
  logic [     W_W-1:0] part_v_r[2];
  logic [     W_W-1:0] sum_r   [2];
  logic [SCALED_W-1:0] scaled_r[2];  // 112 times the sum
  logic [SCALED_W-1:0] total_r [2];  // 113 times the sum
  logic [     T_W-1:0] t_r     [2];
  logic                t_wide_r[2];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      part_u_r[k] <= W_W'(far_r[2*k]) + W_W'(near_r[2*k]);
      part_v_r[k] <= W_W'(far_r[2*k+1]) + W_W'(near_r[2*k+1]);
      sum_r[k] <= part_u_r[k] + part_v_r[k];
      scaled_r[k] <= (SCALED_W'(sum_r[k]) << 7) - (SCALED_W'(sum_r[k]) << 4);
      total_r[k] <= scaled_r[k] + SCALED_W'(sum_r[k]);
      t_r[k] <= T_W'((total_r[k] + SCALED_W'(16'hffff)) >> 16);
      t_wide_r[k] <= (sum_r[k] >> 57) != '0;
    end
  end

  // SEARCH
  // The largest k up to ll_budget with k T <= 2^20 (margin - e) on both axes, one bit per two
  // ticks from the top: the remainders less the trial shift, then the decision. The remainders
  // are in units of 2^-32 pixel, so the rooms are their whole part in Q16.16.
  localparam int REM_W = 48;
  localparam int TRIAL_W = T_W + SEARCH_STEPS;

  logic [REM_W-1:0] rem_r[2];
  logic [TRIAL_W-1:0] trial_r[2];
  logic signed [REM_W:0] diff_r[2];
  logic over_r[2];  // the trial passes any room
  logic [LL_BUDGET_W-1:0] row_r;
  logic [LL_BUDGET_W-1:0] bit_r;
  logic below_r;  // the candidate is within ll_budget
  logic decide;
  logic take;
  logic [LL_BUDGET_W-1:0] candidate;

  assign candidate = row_r | bit_r;
  assign decide = (tick_r > TICK_W'(T_SEARCH)) && (tick_r[0] == 1'(T_SEARCH));
  assign take = below_r && !wide_r && !over_r[0] && !over_r[1] && !diff_r[0][REM_W]
             && !diff_r[1][REM_W];

  always_ff @(posedge i_clk) begin
    if (tick_r == TICK_W'(T_SEARCH)) begin
      rem_r[0]   <= REM_W'(i_room_x) << 24;
      rem_r[1]   <= REM_W'(i_room_y) << 24;
      trial_r[0] <= TRIAL_W'(t_r[0]) << (SEARCH_STEPS - 1);
      trial_r[1] <= TRIAL_W'(t_r[1]) << (SEARCH_STEPS - 1);
      bit_r      <= LL_BUDGET_W'(1) << (SEARCH_STEPS - 1);
    end else if (tick_r > TICK_W'(T_SEARCH) && !decide) begin
      for (int k = 0; k < 2; k++) begin
        diff_r[k] <= {1'b0, rem_r[k]} - {1'b0, trial_r[k][REM_W-1:0]};
        over_r[k] <= trial_r[k][TRIAL_W-1:REM_W] != '0;
      end
      below_r <= (candidate <= i_budget);
    end else if (decide) begin
      if (take) begin
        rem_r[0] <= diff_r[0][REM_W-1:0];
        rem_r[1] <= diff_r[1][REM_W-1:0];
      end
      for (int k = 0; k < 2; k++) begin
        trial_r[k] <= trial_r[k] >> 1;
      end
      bit_r <= bit_r >> 1;
    end
  end

  // SEQUENCE
  // The run waits for the reciprocals of fx and fy, which the start step issued.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r    <= '0;
      pending_r <= 1'b0;
      done_r    <= 1'b0;
      wide_r    <= 1'b0;
      row_r     <= '0;
    end else begin
      if (i_budget_start) begin
        pending_r <= 1'b1;
        done_r    <= 1'b0;
        wide_r    <= 1'b0;
        row_r     <= '0;
      end else if (pending_r && i_recips_back) begin
        pending_r <= 1'b0;
        tick_r    <= TICK_W'(T_A);
        wide_r    <= i_focal_zero[0] || i_focal_zero[1];
      end else if (tick_r == TICK_W'(T_DONE)) begin
        tick_r <= '0;
        done_r <= 1'b1;
      end else if (tick_r != '0) begin
        tick_r <= tick_r + 1'b1;
      end
      if (shift_valid_r && (shift_tag_r inside {R_A, R_B}) && (rounded >> OPERAND_W) != '0) begin
        wide_r <= 1'b1;
      end
      if (tick_r == TICK_W'(T_SEARCH) && (t_wide_r[0] || t_wide_r[1])) begin
        wide_r <= 1'b1;
      end
      if (decide && take) begin
        row_r <= candidate;
      end
    end
  end

  assign o_budget_done = done_r;
  assign o_row_budget  = row_r;
  assign o_room_x      = i_fine ? rem_r[0][REM_W-1:16] : {i_room_x[23:0], 8'd0};
  assign o_room_y      = i_fine ? rem_r[1][REM_W-1:16] : {i_room_y[23:0], 8'd0};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The row budget runs only for the frames whose rooms take it, one run at a time.
  a_budget_fine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_budget_start |-> i_fine && !pending_r && (tick_r == '0));
  a_budget_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      done_r
  ) |-> (row_r <= i_budget) && (!wide_r || (row_r == '0)));
  // Every product that the program issues returns while the run is on.
  a_result_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_valid_r |-> (tick_r != '0));
  // The stretched G and the operands of the multiplier keep to their formats.
  a_part_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shift_valid_r && (shift_tag_r inside {R_HX, R_EX, R_HY, R_EY}) |-> (rounded >> PART_W) == '0);
`endif

endmodule
