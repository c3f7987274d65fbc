// Configuration check of a stream bank against the source frame it will read.
module kv_sched_check
  import kv_pkg::*;
  import kv_sched_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  stream_cfg_t i_bank,
    // The second pass of a frame with the lens table takes F and the extents
    // from the table check.
    input  logic        i_lens_pass,
    input  logic [FP_W-1:0] i_footprint,
    input  logic [LENS_EXT_W-1:0] i_ex,
    input  logic [LENS_EXT_W-1:0] i_ey,
    // Only the source size, format, focal lengths and lens_en take part in the check.
    // verilator lint_off UNUSEDSIGNAL
    input  src_cfg_t    i_src,
    // verilator lint_on UNUSEDSIGNAL
    output logic        o_valid,
    output logic        o_ok,
    output logic [FP_W-1:0] o_footprint
);

  localparam int SCALE_W = 18;
  localparam int HALF_W = SCALE_W / 2;
  localparam int PART_W = HALF_W + OUT_DIM_W;  // one half of the scale times a size
  localparam int SUM_W = 36;  // signed Q.16 source positions
  localparam logic [SCALE_W-1:0] SCALE_MIN = 18'h04000;
  localparam logic [SCALE_W-1:0] SCALE_MAX = 18'h20000;
  localparam logic [OUT_DIM_W-1:0] OUT_MIN = OUT_DIM_W'(256);
  localparam logic [OUT_DIM_W-1:0] OUT_MAX = OUT_DIM_W'(4096);

  // budget rule, both sides in units of 2^-36 pixel
  localparam int TURN_W = 34;  // 2 fx + out_h scale_y, Q.16
  localparam int TURN_LOW_W = 31;  // the part of it that goes through the multiplier
  localparam int TURN_HIGH_W = TURN_W - TURN_LOW_W;
  localparam int ROOM_W = 26;  // 256 margin - e and less, Q.8
  localparam int LIMB_W = 16;
  localparam int PROD_W = LL_BUDGET_W + TURN_LOW_W;
  localparam int BUDGET_SHIFT = 28;  // the right side is 2^28 room

  // STAGE 1: OPERANDS
  logic                      valid_1_r;
  // Fields that no rule names are carried along unused.
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t               bank_1_r;
  // verilator lint_on UNUSEDSIGNAL
  logic        [SRC_X_W-1:0] width_1_r;
  logic        [SRC_Y_W-1:0] height_1_r;
  fmt_e                      format_1_r;
  logic                      lens_pass_1_r;
  logic        [   FP_W-1:0] lens_fp_1_r;
  logic                      long_1_r;
  logic                      lens_en_1_r;
  logic        [       31:0] fx_1_r;
  logic        [       31:0] fy_1_r;
  logic      [LENS_EXT_W-1:0] ex_1_r;
  logic      [LENS_EXT_W-1:0] ey_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      long_1_r  <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      long_1_r  <= i_valid && i_bank.ll_en && !i_bank.eis_en;
    end
  end

  always_ff @(posedge i_clk) begin
    bank_1_r   <= i_bank;
    width_1_r  <= i_src.width;
    height_1_r <= i_src.height;
    format_1_r <= i_src.format;
    lens_pass_1_r <= i_lens_pass;
    lens_fp_1_r <= i_footprint;
    lens_en_1_r <= i_src.lens_en;
    fx_1_r <= i_src.fx;
    fy_1_r <= i_src.fy;
    ex_1_r <= i_lens_pass ? i_ex : '0;
    ey_1_r <= i_lens_pass ? i_ey : '0;
  end

  // STAGE 2: PRODUCTS AND FIELD RULES
  logic                      sizes_ok;
  logic                      scale_ok;
  logic                      ways_ok;
  logic                      mshr_ok;
  logic                      windows_ok;
  logic                      dst_ok;
  logic        [OUT_DIM_W:0] row_bytes;
  logic                      class_ok;
  logic        [   FP_W-1:0] footprint;
  logic signed [  SUM_W-1:0] low_x;
  logic signed [  SUM_W-1:0] low_y;
  logic signed [  SUM_W-1:0] base_x;
  logic signed [  SUM_W-1:0] base_y;

  always_comb begin
    sizes_ok = (bank_1_r.out_w[1:0] == 2'b00) && (bank_1_r.out_w >= OUT_MIN)
        && (bank_1_r.out_w <= OUT_MAX) && !bank_1_r.out_h[0] && (bank_1_r.out_h >= OUT_MIN)
        && (bank_1_r.out_h <= OUT_MAX);

    scale_ok = (bank_1_r.scale_x >= SCALE_MIN) && (bank_1_r.scale_x <= SCALE_MAX)
        && (bank_1_r.scale_y >= SCALE_MIN) && (bank_1_r.scale_y <= SCALE_MAX);

    footprint = lens_pass_1_r ? lens_fp_1_r
        : FP_W'(kv_cache_pkg::footprint_ways(format_1_r, bank_1_r.scale_x, bank_1_r.scale_y));
    ways_ok = popcount8(bank_1_r.way_mask) >= 4'(footprint);

    mshr_ok = (bank_1_r.mshr_quota != '0) && (bank_1_r.mshr_quota <= MSHR_CNT_W'(NUM_MSHRS))
        && (bank_1_r.mshr_reserve <= bank_1_r.mshr_quota);

    windows_ok = (bank_1_r.rd_win_lo < bank_1_r.rd_win_hi)
        && (bank_1_r.wr_win_lo < bank_1_r.wr_win_hi);

    row_bytes = (format_1_r == FMT_P010) ? {bank_1_r.out_w, 1'b0} : {1'b0, bank_1_r.out_w};
    dst_ok = (bank_1_r.dst_count != '0) && (bank_1_r.dst_count <= 3'd4)
        && (PITCH_W'(row_bytes) <= bank_1_r.dst_pitch)
        && (bank_1_r.dst_base[DST_ALIGN_BITS-1:0] == '0)
        && (bank_1_r.dst_stride[DST_ALIGN_BITS-1:0] == '0)
        && (bank_1_r.dst_pitch[DST_ALIGN_BITS-1:0] == '0)
        && (bank_1_r.dst_chroma_offset[DST_ALIGN_BITS-1:0] == '0);

    class_ok = (bank_1_r.weight != '0) && ((bank_1_r.cls != CLASS_PREVIEW)
        || ((bank_1_r.bucket_depth != '0) && (bank_1_r.bucket_depth <= 5'd16)
        && (bank_1_r.bucket_period != '0)));

    // crop edge less margin, Q.8
    low_x = (SUM_W'(bank_1_r.crop_x)) - (SUM_W'({1'b0, bank_1_r.margin_x}) <<< COORD_FRAC);
    low_y = (SUM_W'(bank_1_r.crop_y)) - (SUM_W'({1'b0, bank_1_r.margin_y}) <<< COORD_FRAC);

    // crop edge plus margin, Q.16
    base_x = (SUM_W'(bank_1_r.crop_x) <<< COORD_FRAC) + (SUM_W'({1'b0, bank_1_r.margin_x}) <<< 16);
    base_y = (SUM_W'(bank_1_r.crop_y) <<< COORD_FRAC) + (SUM_W'({1'b0, bank_1_r.margin_y}) <<< 16);
  end

  // The spans scale x size are formed as two partial products here and summed
  // with the crop edge in the next stage, so no stage holds a whole multiply.
  logic                     valid_2_r;
  logic                     fields_ok_2_r;
  logic                     low_ok_2_r;
  logic        [PART_W-1:0] span_x_lo_2_r;
  logic        [PART_W-1:0] span_x_hi_2_r;
  logic        [PART_W-1:0] span_y_lo_2_r;
  logic        [PART_W-1:0] span_y_hi_2_r;
  logic signed [ SUM_W-1:0] base_x_2_r;
  logic signed [ SUM_W-1:0] base_y_2_r;
  logic signed [ SUM_W-1:0] limit_x_2_r;
  logic signed [ SUM_W-1:0] limit_y_2_r;
  logic        [  FP_W-1:0] footprint_2_r;
  logic                     long_2_r;
  logic                     budget_rule_2_r;
  logic [LL_BUDGET_W-1:0]   budget_2_r;
  logic        [      31:0] fx_2_r;
  logic        [      31:0] fy_2_r;
  logic signed [ROOM_W-1:0] room_x_2_r;
  logic signed [ROOM_W-1:0] room_y_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_2_r <= 1'b0;
      long_2_r  <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
      long_2_r  <= long_1_r;
    end
  end

  // A record with the table decides the budget rule in its second pass, where
  // the extents are known. The first pass still takes the longer time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_rule_2_r <= 1'b0;
    end else begin
      budget_rule_2_r <= long_1_r && (bank_1_r.ll_budget != '0)
          && (!lens_en_1_r || lens_pass_1_r);
    end
  end

  always_ff @(posedge i_clk) begin
    budget_2_r <= bank_1_r.ll_budget;
    fx_2_r     <= fx_1_r;
    fy_2_r     <= fy_1_r;
    room_x_2_r <= (ROOM_W'({bank_1_r.margin_x, 8'h00})) - ROOM_W'(ex_1_r);
    room_y_2_r <= (ROOM_W'({bank_1_r.margin_y, 8'h00})) - ROOM_W'(ey_1_r);
  end

  // The rule flags are reset and the result is formed only for a bank being
  // checked, so no unknown value of an idle pipeline reaches the result.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fields_ok_2_r <= 1'b0;
      low_ok_2_r    <= 1'b0;
    end else begin
      fields_ok_2_r <= valid_1_r && sizes_ok && scale_ok && ways_ok && mshr_ok && windows_ok
          && dst_ok && class_ok;
      low_ok_2_r <= valid_1_r && !low_x[SUM_W-1] && !low_y[SUM_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    span_x_lo_2_r <= PART_W'(bank_1_r.scale_x[HALF_W-1:0]) * PART_W'(bank_1_r.out_w);
    span_x_hi_2_r <= PART_W'(bank_1_r.scale_x[SCALE_W-1:HALF_W]) * PART_W'(bank_1_r.out_w);
    span_y_lo_2_r <= PART_W'(bank_1_r.scale_y[HALF_W-1:0]) * PART_W'(bank_1_r.out_h);
    span_y_hi_2_r <= PART_W'(bank_1_r.scale_y[SCALE_W-1:HALF_W]) * PART_W'(bank_1_r.out_h);
    base_x_2_r <= base_x;
    base_y_2_r <= base_y;
    limit_x_2_r <= SUM_W'({1'b0, width_1_r}) <<< 16;
    limit_y_2_r <= SUM_W'({1'b0, height_1_r}) <<< 16;
    footprint_2_r <= footprint;
  end

  // STAGE 3: CROP INSIDE THE SOURCE
  logic signed [SUM_W-1:0] high_x;
  logic signed [SUM_W-1:0] high_y;
  logic                    valid_3_r;
  logic                    ok_3_r;
  logic [FP_W-1:0]         footprint_3_r;
  logic                    long_3_r;
  logic                    budget_rule_3_r;

  assign high_x = base_x_2_r + (SUM_W'(span_x_hi_2_r) <<< HALF_W) + SUM_W'(span_x_lo_2_r);
  assign high_y = base_y_2_r + (SUM_W'(span_y_hi_2_r) <<< HALF_W) + SUM_W'(span_y_lo_2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_3_r <= 1'b0;
      ok_3_r    <= 1'b0;
      long_3_r  <= 1'b0;
      budget_rule_3_r <= 1'b0;
    end else begin
      valid_3_r <= valid_2_r;
      long_3_r  <= long_2_r;
      budget_rule_3_r <= budget_rule_2_r;
      ok_3_r <= valid_2_r && fields_ok_2_r && low_ok_2_r && (high_x <= limit_x_2_r)
          && (high_y <= limit_y_2_r);
    end
  end

  always_ff @(posedge i_clk) begin
    footprint_3_r <= footprint_2_r;
  end

  // BUDGET RULE
  // budget (2 fx + out_h scale_y) <= 2^28 room_x, and the same across. The turn
  // takes the crop rule's span products. Its low 31 bits are multiplied by the
  // budget and its top three bits, times the budget, are taken off the room
  // instead. The product is compared in whole units of 2^28, rounded up.
  logic        [     TURN_W-1:0] turn_x;
  logic        [     TURN_W-1:0] turn_y;
  logic        [     TURN_W-1:0] turn_x_3_r;
  logic        [     TURN_W-1:0] turn_y_3_r;
  logic        [LL_BUDGET_W-1:0] budget_3_r;
  logic signed [     ROOM_W-1:0] room_x_3_r;
  logic signed [     ROOM_W-1:0] room_y_3_r;

  assign turn_x = (TURN_W'(fx_2_r) << 1) + (TURN_W'(span_y_hi_2_r) << HALF_W)
      + TURN_W'(span_y_lo_2_r);
  assign turn_y = (TURN_W'(fy_2_r) << 1) + (TURN_W'(span_x_hi_2_r) << HALF_W)
      + TURN_W'(span_x_lo_2_r);

  always_ff @(posedge i_clk) begin
    turn_x_3_r <= turn_x;
    turn_y_3_r <= turn_y;
    budget_3_r <= budget_2_r;
    room_x_3_r <= room_x_2_r;
    room_y_3_r <= room_y_2_r;
  end

  // room less 8 budget turn_high, in units of 2^28
  function automatic logic signed [ROOM_W-1:0] room_left(input logic signed [ROOM_W-1:0] room,
                                                         input logic [LL_BUDGET_W-1:0] budget,
                                                         input logic [TURN_HIGH_W-1:0] high);
    logic [ROOM_W-1:0] taken;
    taken = '0;
    for (int i = 0; i < TURN_HIGH_W; i++) begin
      if (high[i]) begin
        taken = taken + (ROOM_W'(budget) << (i + 3));
      end
    end
    return room - $signed(taken);
  endfunction

  // SHARED MULTIPLIER
  // One pair of 16x16 products and one adder serve both axes, the horizontal
  // turn in the cycle after the crop result and the vertical one in the cycle
  // after that. A begin that restarts and launches again in the next cycle
  // takes the pair in the cycle of the older begin's vertical turn, and wins,
  // because the older result is never read.
  logic        [   TURN_LOW_W-1:0] turn_y_4_r;
  logic        [  LL_BUDGET_W-1:0] budget_4_r;
  logic                            mul_horizontal;
  logic        [   TURN_LOW_W-1:0] mul_turn;
  logic        [  LL_BUDGET_W-1:0] mul_budget;
  logic        [  2*LIMB_W-1:0]    part_low_r;
  logic        [TURN_LOW_W-1:0]    part_high_r;  // budget times turn bits 30:16
  logic        [    PROD_W-1:0]    product_r;

  assign mul_horizontal = valid_3_r && long_3_r;
  assign mul_turn   = mul_horizontal ? turn_x_3_r[TURN_LOW_W-1:0] : turn_y_4_r;
  assign mul_budget = mul_horizontal ? budget_3_r : budget_4_r;

  always_ff @(posedge i_clk) begin
    turn_y_4_r  <= turn_y_3_r[TURN_LOW_W-1:0];
    budget_4_r  <= budget_3_r;
    part_low_r  <= (2 * LIMB_W)'(mul_budget) * (2 * LIMB_W)'(mul_turn[LIMB_W-1:0]);
    part_high_r <= TURN_LOW_W'(mul_budget) * TURN_LOW_W'(mul_turn[TURN_LOW_W-1:LIMB_W]);
    product_r   <= {(PROD_W - LIMB_W)'(part_high_r) + (PROD_W - LIMB_W)'(part_low_r[2*LIMB_W-1:LIMB_W]),
                    part_low_r[LIMB_W-1:0]};
  end

  // the product in units of 2^28, rounded up
  function automatic logic [ROOM_W-1:0] product_top(input logic [PROD_W-1:0] p);
    return ROOM_W'(p[PROD_W-1:BUDGET_SHIFT]) + ROOM_W'(p[BUDGET_SHIFT-1:0] != '0);
  endfunction

  // Rooms are left in the cycle after the crop result and wait for their products.
  logic signed [ROOM_W-1:0] left_x_r[2];
  logic signed [ROOM_W-1:0] left_y_r[3];
  logic                     fits_x_r;
  logic                     fits_y;

  always_ff @(posedge i_clk) begin
    left_x_r[0] <= room_left(room_x_3_r, budget_3_r, turn_x_3_r[TURN_W-1:TURN_LOW_W]);
    left_y_r[0] <= room_left(room_y_3_r, budget_3_r, turn_y_3_r[TURN_W-1:TURN_LOW_W]);
    left_x_r[1] <= left_x_r[0];
    left_y_r[1] <= left_y_r[0];
    left_y_r[2] <= left_y_r[1];
    fits_x_r    <= !left_x_r[1][ROOM_W-1] && (product_top(product_r) <= $unsigned(left_x_r[1]));
  end

  assign fits_y = !left_y_r[2][ROOM_W-1] && (product_top(product_r) <= $unsigned(left_y_r[2]));

  // LONG PASS
  // The rest of the result waits for the budget rule.
  logic [BUDGET_LAT-1:0] long_valid_r;
  logic [BUDGET_LAT-2:0] long_ok_r;
  logic [BUDGET_LAT-2:0] budget_rule_r;
  logic [      FP_W-1:0] long_fp_r    [BUDGET_LAT];
  logic                  long_ok_7_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      long_valid_r  <= '0;
      long_ok_r     <= '0;
      budget_rule_r <= '0;
      long_ok_7_r   <= 1'b0;
    end else begin
      long_valid_r  <= {long_valid_r[BUDGET_LAT-2:0], valid_3_r && long_3_r};
      long_ok_r     <= {long_ok_r[BUDGET_LAT-3:0], ok_3_r && long_3_r};
      budget_rule_r <= {budget_rule_r[BUDGET_LAT-3:0], budget_rule_3_r};
      long_ok_7_r   <= long_ok_r[BUDGET_LAT-2]
          && (!budget_rule_r[BUDGET_LAT-2] || (fits_x_r && fits_y));
    end
  end

  always_ff @(posedge i_clk) begin
    long_fp_r[0] <= footprint_3_r;
    for (int i = 1; i < BUDGET_LAT; i++) begin
      long_fp_r[i] <= long_fp_r[i-1];
    end
  end

  // OUTPUTS
  // A short pass that ends with an older long one is the newer begin, so it wins.
  logic short_done;

  assign short_done  = valid_3_r && !long_3_r;
  assign o_valid     = short_done || long_valid_r[BUDGET_LAT-1];
  assign o_ok        = short_done ? ok_3_r : long_ok_7_r;
  assign o_footprint = short_done ? footprint_3_r : long_fp_r[BUDGET_LAT-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TURN_LOW_W-1:0]  turn_d1_r;
  logic [TURN_LOW_W-1:0]  turn_d2_r;
  logic [LL_BUDGET_W-1:0] budget_d1_r;
  logic [LL_BUDGET_W-1:0] budget_d2_r;

  always_ff @(posedge i_clk) begin
    turn_d1_r   <= mul_turn;
    turn_d2_r   <= turn_d1_r;
    budget_d1_r <= mul_budget;
    budget_d2_r <= budget_d1_r;
  end

  a_product_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    long_valid_r[1] || long_valid_r[2] |-> product_r == PROD_W'(budget_d2_r) * PROD_W'(turn_d2_r));
  a_long_ok_needs_crop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    long_ok_7_r |-> long_valid_r[BUDGET_LAT-1]);
`endif

endmodule
