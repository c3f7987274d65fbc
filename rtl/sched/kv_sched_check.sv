// Configuration check of a stream bank against the source frame it will read.
module kv_sched_check
  import kv_pkg::*;
  import kv_sched_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  stream_cfg_t            i_bank,
    // The second pass of a frame with the lens table takes F from the table check.
    input  logic                   i_lens_pass,
    input  logic        [FP_W-1:0] i_footprint,
    // Only the source size and format take part in the check.
    // verilator lint_off UNUSEDSIGNAL
    input  src_cfg_t               i_src,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   o_valid,
    output logic                   o_ok,
    output logic        [FP_W-1:0] o_footprint
);

  localparam int SCALE_W = 18;
  localparam int HALF_W = SCALE_W / 2;
  localparam int PART_W = HALF_W + OUT_DIM_W;  // one half of the scale times a size
  localparam int SUM_W = 36;  // signed Q.16 source positions
  localparam logic [SCALE_W-1:0] SCALE_MIN = 18'h04000;
  localparam logic [SCALE_W-1:0] SCALE_MAX = 18'h20000;
  localparam logic [OUT_DIM_W-1:0] OUT_MIN = OUT_DIM_W'(256);
  localparam logic [OUT_DIM_W-1:0] OUT_MAX = OUT_DIM_W'(4096);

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    bank_1_r <= i_bank;
    width_1_r <= i_src.width;
    height_1_r <= i_src.height;
    format_1_r <= i_src.format;
    lens_pass_1_r <= i_lens_pass;
    lens_fp_1_r <= i_footprint;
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

    footprint = lens_pass_1_r ? lens_fp_1_r :
        FP_W'(kv_cache_pkg::footprint_ways(format_1_r, bank_1_r.scale_x, bank_1_r.scale_y));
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_2_r <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
    end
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
  logic        [ FP_W-1:0] footprint_3_r;

  assign high_x = base_x_2_r + (SUM_W'(span_x_hi_2_r) <<< HALF_W) + SUM_W'(span_x_lo_2_r);
  assign high_y = base_y_2_r + (SUM_W'(span_y_hi_2_r) <<< HALF_W) + SUM_W'(span_y_lo_2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_3_r <= 1'b0;
      ok_3_r    <= 1'b0;
    end else begin
      valid_3_r <= valid_2_r;
      ok_3_r <= valid_2_r && fields_ok_2_r && low_ok_2_r && (high_x <= limit_x_2_r)
          && (high_y <= limit_y_2_r);
    end
  end

  always_ff @(posedge i_clk) begin
    footprint_3_r <= footprint_2_r;
  end

  // OUTPUTS
  assign o_valid     = valid_3_r;
  assign o_ok        = ok_3_r;
  assign o_footprint = footprint_3_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ok_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ok |-> o_valid);
`endif

endmodule
