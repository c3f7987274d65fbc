// Margin use of the smoother: reciprocals, output spans, lens stretch, rooms, row budget and margin use.
module kv_smoother_margin
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame settings
    input logic                          i_lens_en,
    input logic                          i_fine,      // rooms less the shift of the rows' turn
    input logic        [LL_BUDGET_W-1:0] i_budget,    // ll_budget, 20 fraction bits
    input logic signed [           23:0] i_crop_x,    // Q14.8, edge system
    input logic signed [           23:0] i_crop_y,
    input logic signed [           31:0] i_cx,        // Q16.16
    input logic signed [           31:0] i_cy,
    input logic        [           15:0] i_margin_x,
    input logic        [           15:0] i_margin_y,
    input logic        [           23:0] i_lens_ex,   // Q16.8, margin the table uses at rest
    input logic        [           23:0] i_lens_ey,
    input logic        [  OUT_DIM_W-1:0] i_out_w,
    input logic        [  OUT_DIM_W-1:0] i_out_h,
    input logic        [           17:0] i_scale_x,   // Q2.16
    input logic        [           17:0] i_scale_y,
    input logic        [           31:0] i_fx,        // Q16.16
    input logic        [           31:0] i_fy,

    // lane results and sequencer registers
    input acc_t        i_mac_acc[4],
    input logic [31:0] i_u_x,         // shifts of the margin use
    input logic [31:0] i_u_y,

    // steps of the sequencer
    input logic i_idle,           // frame settings are taken
    input logic i_start_step,     // reciprocals of the margins and the focal lengths
    input logic i_k_capture,      // stretch sums are copied
    input logic i_k_round,        // stretch values are rounded up
    input logic i_shift_capture,  // stretched shifts are copied
    input logic i_shift_low,      // low word of the stretched sum
    input logic i_shift_high,     // high word of the stretched sum
    input logic i_budget_start,   // row budget and its rooms, once the reciprocals are back

    output logic o_lens_en,
    output lane_t o_stretch_k[4],  // 1 + kxx', kxy', kyx', 1 + kyy', Q15.16
    output lane_t o_stretch[4],  // kxx', kxy', kyx', kyy', Q15.16
    output logic [31:0] o_stretch_u[2],  // stretched shifts
    output logic [31:0] o_span_x,  // out_w * scale_x, Q15.16
    output logic [31:0] o_span_y,
    output logic [31:0] o_u_x16,  // shifts, 16 fraction bits
    output logic [31:0] o_u_y16,
    output logic [15:0] o_u_x_low,  // fraction bits 17 to 32, for the stretch
    output logic [15:0] o_u_y_low,
    output logic [31:0] o_use_x,  // margin use, Q8.24
    output logic [31:0] o_use_y,
    output logic [2:0] o_recip_seen,  // reciprocals returned since the start step
    output lane_t o_margin_inverse[2],  // reciprocal mantissas of the margins
    output recip_t o_recip_fx,  // reciprocals of the focal lengths
    output recip_t o_recip_fy,
    output logic [31:0] o_room_x,  // rooms of the clamp, Q16.16
    output logic [31:0] o_room_y,
    output logic o_budget_done,
    output logic [LL_BUDGET_W-1:0] o_row_budget
);

  localparam int USE_W = 32;  // margin use, Q8.24
  localparam logic [USE_W-1:0] USE_MAX = 32'h7fff_ffff;

  // LENS TABLE
  // The margin left at rest is formed while idle, a stage ahead of the reciprocal.
  localparam int ROOM_W = LENS_EXT_W + 1;  // signed Q16.8
  localparam int STRETCH_W = 60;  // stretched shift, 32 fraction bits
  localparam int K_SUM_W = 41;
  localparam int K_SHIFT = 13;  // kxx * lens_scale_x / 2^29 to 16 fraction bits
  localparam logic [K_SUM_W-1:0] K_UP = K_SUM_W'((1 << K_SHIFT) - 1);
  localparam logic [K_SUM_W-1:0] K_ONE_UP = K_SUM_W'((64'd1 << (K_SHIFT + 16)) + K_UP);

  logic lens_en_r;
  logic fine_r;
  logic signed [ROOM_W-1:0] room_x_r;
  logic signed [ROOM_W-1:0] room_y_r;
  logic [31:0] room_x;  // zero where the table uses the margin up
  logic [31:0] room_y;
  lane_t stretch_k_r[4];
  lane_t stretch_r[4];
  // The lane sums are copied before they are added, so these adds keep apart from those that
  // read the lanes directly.
  logic [STRETCH_W-1:0] lens_cap_r[4];
  logic lens_carry_r[2];

  always_comb begin
    room_x = room_x_r[ROOM_W-1] ? 32'd0 : 32'(room_x_r);
    room_y = room_y_r[ROOM_W-1] ? 32'd0 : 32'(room_y_r);
    for (int k = 0; k < 2; k++) begin
      o_stretch_u[k] = (lens_cap_r[k][STRETCH_W-1:47] != '0) ? USE_MAX : {1'b0, lens_cap_r[k][46:16]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lens_en_r <= 1'b0;
      fine_r <= 1'b0;
    end else if (i_idle) begin
      lens_en_r <= i_lens_en;
      fine_r <= i_fine;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_idle) begin
      room_x_r <= $signed({1'b0, i_margin_x, 8'd0}) - $signed({1'b0, i_lens_en ? i_lens_ex : '0});
      room_y_r <= $signed({1'b0, i_margin_y, 8'd0}) - $signed({1'b0, i_lens_en ? i_lens_ey : '0});
    end
  end

  // Lens steps: copies of the lane sums, the stretch values rounded up, and the stretched
  // shifts. They have no reset, which would add the reset to every enable.
  always_ff @(posedge i_clk) begin
    if (i_k_round) begin
      stretch_k_r[0] <= lane_t'((K_SUM_W'(lens_cap_r[0]) + K_ONE_UP) >> K_SHIFT);
      stretch_k_r[1] <= lane_t'((K_SUM_W'(lens_cap_r[1]) + K_UP) >> K_SHIFT);
      stretch_k_r[2] <= lane_t'((K_SUM_W'(lens_cap_r[2]) + K_UP) >> K_SHIFT);
      stretch_k_r[3] <= lane_t'((K_SUM_W'(lens_cap_r[3]) + K_ONE_UP) >> K_SHIFT);
      for (int c = 0; c < 4; c++) begin
        stretch_r[c] <= lane_t'((K_SUM_W'(lens_cap_r[c]) + K_UP) >> K_SHIFT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_k_capture) begin
      for (int c = 0; c < 4; c++) begin
        lens_cap_r[c] <= i_mac_acc[c][STRETCH_W-1:0];
      end
    end else if (i_shift_capture) begin
      for (int k = 0; k < 2; k++) begin
        lens_cap_r[k]   <= i_mac_acc[k][STRETCH_W-1:0];
        lens_cap_r[k+2] <= STRETCH_W'(i_mac_acc[k+2][47:16]);
      end
    end else if (i_shift_low) begin
      // The sum is formed in halves: the low word with its carry, then the high word.
      for (int k = 0; k < 2; k++) begin
        {lens_carry_r[k], lens_cap_r[k][31:0]} <= {1'b0, lens_cap_r[k][31:0]}
                                                + {1'b0, lens_cap_r[k+2][31:0]};
      end
    end else if (i_shift_high) begin
      for (int k = 0; k < 2; k++) begin
        lens_cap_r[k][STRETCH_W-1:32] <= lens_cap_r[k][STRETCH_W-1:32]
                                       + (STRETCH_W - 32)'(lens_carry_r[k]);
      end
    end
  end

  assign o_lens_en   = lens_en_r;
  assign o_stretch_k = stretch_k_r;
  assign o_stretch   = stretch_r;

  // RECIPROCALS
  // The start step issues the two rooms and the two focal lengths on consecutive cycles, and
  // they return in that order.
  localparam int RECIPS = 4;

  logic          recip_start;
  logic   [31:0] recip_x;
  logic          recip_valid;
  logic   [31:0] recip_mant;
  logic   [ 4:0] recip_exp;
  logic          recip_zero;
  logic   [ 2:0] issue_r;
  logic   [ 2:0] recip_seen_r;
  recip_t        margin_recip_r[2];
  logic          margin_zero_r [2];
  recip_t        recip_fx_r;
  recip_t        recip_fy_r;
  logic          focal_zero_r  [2];
  logic   [31:0] fx_r;
  logic   [31:0] fy_r;

  // The rooms are held in Q16.8, and the use shift takes their scale.
  localparam int USE_SHIFT_W = 6;
  localparam int ROOM_SHIFT = 14;

  logic [USE_SHIFT_W-1:0] use_shift_nxt;
  logic [USE_SHIFT_W-1:0] use_shift_r[2];

  assign use_shift_nxt = USE_SHIFT_W'(ROOM_SHIFT) + USE_SHIFT_W'(recip_exp);

  kv_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(recip_start),
      .i_x    (recip_x),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_exp  (recip_exp),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
    end else if (i_start_step) begin
      issue_r <= 3'd1;
    end else if (issue_r != '0 && issue_r != 3'(RECIPS)) begin
      issue_r <= issue_r + 1'b1;
    end else begin
      issue_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_idle) begin
      fx_r <= i_fx;
      fy_r <= i_fy;
    end
  end

  assign recip_start = i_start_step || ((issue_r != '0) && (issue_r != 3'(RECIPS)));

  always_comb begin
    unique case (issue_r)
      3'd1: recip_x = room_y;
      3'd2: recip_x = fx_r;
      3'd3: recip_x = fy_r;
      default: recip_x = room_x;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_seen_r <= '0;
    end else if (i_start_step) begin
      recip_seen_r <= '0;
    end else if (recip_valid && (recip_seen_r != 3'(RECIPS))) begin
      recip_seen_r <= recip_seen_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (recip_valid) begin
      unique case (recip_seen_r)
        3'd0: begin
          margin_recip_r[0] <= '{mant: recip_mant, exp: recip_exp};
          margin_zero_r[0]  <= recip_zero;
          use_shift_r[0]    <= use_shift_nxt;
        end
        3'd1: begin
          margin_recip_r[1] <= '{mant: recip_mant, exp: recip_exp};
          margin_zero_r[1]  <= recip_zero;
          use_shift_r[1]    <= use_shift_nxt;
        end
        3'd2: begin
          recip_fx_r <= '{mant: recip_mant, exp: recip_exp};
          focal_zero_r[0] <= recip_zero;
        end
        default: begin
          recip_fy_r <= '{mant: recip_mant, exp: recip_exp};
          focal_zero_r[1] <= recip_zero;
        end
      endcase
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      o_margin_inverse[k] = lane_t'({1'b0, margin_recip_r[k].mant[31:1]});
    end
  end

  assign o_recip_seen = recip_seen_r;
  assign o_recip_fx   = recip_fx_r;
  assign o_recip_fy   = recip_fy_r;


  // MARGIN USE ARITHMETIC
  // The span terms are summed in two halves, the low one in the hold step.
  localparam int SPAN_LO_W = SUM_W / 2;

  logic        [          SUM_W-1:0] span_a     [2];
  logic        [          SUM_W-1:0] span_b     [2];
  logic        [        SPAN_LO_W:0] span_lo_r  [2];
  logic        [SUM_W-SPAN_LO_W-1:0] span_hi_r  [2];
  logic signed [          SUM_W-1:0] span_u_x;
  logic signed [          SUM_W-1:0] span_u_y;
  logic                              u_x_sat;
  logic                              u_y_sat;
  logic        [          SUM_W-1:0] use_x_full;
  logic        [          SUM_W-1:0] use_y_full;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      span_a[k] = SUM_W'(i_mac_acc[2*k]) <<< 1;
      span_b[k] = SUM_W'(i_mac_acc[2*k+1]);
    end
    span_u_x = {
      span_hi_r[0] + (SUM_W - SPAN_LO_W)'(span_lo_r[0][SPAN_LO_W]), span_lo_r[0][SPAN_LO_W-1:0]
    };
    span_u_y = {
      span_hi_r[1] + (SUM_W - SPAN_LO_W)'(span_lo_r[1][SPAN_LO_W]), span_lo_r[1][SPAN_LO_W-1:0]
    };
    u_x_sat = (span_u_x >>> 30) > SUM_W'(USE_MAX);
    u_y_sat = (span_u_y >>> 30) > SUM_W'(USE_MAX);
    o_u_x16 = u_x_sat ? USE_MAX : USE_W'(span_u_x >>> 30);
    o_u_y16 = u_y_sat ? USE_MAX : USE_W'(span_u_y >>> 30);
    o_u_x_low = u_x_sat ? '0 : span_u_x[29:14];
    o_u_y_low = u_y_sat ? '0 : span_u_y[29:14];
    use_x_full = SUM_W'(i_mac_acc[0]) >> use_shift_r[0];
    use_y_full = SUM_W'(i_mac_acc[1]) >> use_shift_r[1];
    o_use_x = (use_x_full > SUM_W'(USE_MAX)) ? USE_MAX : use_x_full[USE_W-1:0];
    o_use_y = (use_y_full > SUM_W'(USE_MAX)) ? USE_MAX : use_y_full[USE_W-1:0];
    if (margin_zero_r[0]) begin
      o_use_x = (i_u_x != '0) ? USE_MAX : '0;
    end
    if (margin_zero_r[1]) begin
      o_use_y = (i_u_y != '0) ? USE_MAX : '0;
    end
  end

  // SPANS
  // The span terms are summed every cycle, so that the step decode stays off their adds. The
  // margin use reads them in the step after the hold step, and the lanes do not change between.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      span_lo_r[k] <= {1'b0, span_a[k][SPAN_LO_W-1:0]} + {1'b0, span_b[k][SPAN_LO_W-1:0]};
      span_hi_r[k] <= span_a[k][SUM_W-1:SPAN_LO_W] + span_b[k][SUM_W-1:SPAN_LO_W];
    end
  end

  // The output spans are multiplied in two partial products and a sum, two cycles from the
  // frame settings. The margin use is the first step that reads them, many cycles later.
  localparam int SCALE_LO_W = 9;
  localparam int SPAN_PART_W = OUT_DIM_W + SCALE_LO_W;

  logic [SPAN_PART_W-1:0] span_x_part_r[2];  // by the low and the high scale bits
  logic [SPAN_PART_W-1:0] span_y_part_r[2];
  logic [           31:0] span_x_r;
  logic [           31:0] span_y_r;

  always_ff @(posedge i_clk) begin
    span_x_part_r[0] <= i_out_w * i_scale_x[SCALE_LO_W-1:0];
    span_x_part_r[1] <= i_out_w * i_scale_x[17:SCALE_LO_W];
    span_y_part_r[0] <= i_out_h * i_scale_y[SCALE_LO_W-1:0];
    span_y_part_r[1] <= i_out_h * i_scale_y[17:SCALE_LO_W];
    span_x_r <= 32'(span_x_part_r[0]) + (32'(span_x_part_r[1]) << SCALE_LO_W);
    span_y_r <= 32'(span_y_part_r[0]) + (32'(span_y_part_r[1]) << SCALE_LO_W);
  end

  assign o_span_x = span_x_r;
  assign o_span_y = span_y_r;

  // ROW BUDGET
  kv_smoother_budget u_budget (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fine        (fine_r),
      .i_budget      (i_budget),
      .i_crop_x      (i_crop_x),
      .i_crop_y      (i_crop_y),
      .i_cx          (i_cx),
      .i_cy          (i_cy),
      .i_margin_x    (i_margin_x),
      .i_margin_y    (i_margin_y),
      .i_fx          (fx_r),
      .i_fy          (fy_r),
      .i_lens_en     (lens_en_r),
      .i_stretch_k   (stretch_k_r),
      .i_stretch     (stretch_r),
      .i_span_x      (span_x_r),
      .i_span_y      (span_y_r),
      .i_room_x      (room_x),
      .i_room_y      (room_y),
      .i_recip_fx    (recip_fx_r),
      .i_recip_fy    (recip_fy_r),
      .i_focal_zero  (focal_zero_r),
      .i_recips_back (recip_seen_r == 3'(RECIPS)),
      .i_budget_start(i_budget_start),
      .o_budget_done (o_budget_done),
      .o_row_budget  (o_row_budget),
      .o_room_x      (o_room_x),
      .o_room_y      (o_room_y)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The rounded-up stretch stays below 2^27, so 1 + k fits a lane.
  a_stretch_k_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_k_capture |-> (i_mac_acc[0] >= 0) && (i_mac_acc[0] < (acc_t'(1) <<< 40))
                 && (i_mac_acc[1] >= 0) && (i_mac_acc[1] < (acc_t'(1) <<< 40))
                 && (i_mac_acc[2] >= 0) && (i_mac_acc[2] < (acc_t'(1) <<< 40))
                 && (i_mac_acc[3] >= 0) && (i_mac_acc[3] < (acc_t'(1) <<< 40)));
  // The stretched shifts fit the 60 bits of the copies.
  a_stretch_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_shift_capture |-> (i_mac_acc[0] >= 0) && (i_mac_acc[0] < (acc_t'(1) <<< STRETCH_W))
                     && (i_mac_acc[1] >= 0) && (i_mac_acc[1] < (acc_t'(1) <<< STRETCH_W))
                     && (i_mac_acc[2] >= 0) && (i_mac_acc[2] < (acc_t'(1) <<< 48))
                     && (i_mac_acc[3] >= 0) && (i_mac_acc[3] < (acc_t'(1) <<< 48)));
  a_room_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_step && !lens_en_r |-> (room_x_r == ROOM_W'({i_margin_x, 8'd0}))
                                && (room_y_r == ROOM_W'({i_margin_y, 8'd0})));
  a_steps_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        i_idle,
        i_start_step,
        i_k_capture,
        i_k_round,
        i_shift_capture,
        i_shift_low,
        i_shift_high,
        i_budget_start
      }
  ));
`endif

endmodule
