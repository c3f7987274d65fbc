// Corner points of a footprint: bilinear interpolation to luma and chroma plane coordinates.
module kv_plan_corner
  import kv_pkg::*;
  import kv_plan_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // point with its four vertices
    input logic                  i_valid,
    input logic                  i_first,
    input logic                  i_last,
    input logic                  i_end,
    input logic    [        1:0] i_strip,
    input vertex_t               i_vtx    [2][2],  // [column][row]
    input logic    [  OFS_W-1:0] i_ax,
    input logic    [  OFS_W-1:0] i_ay,
    input logic    [  OFS_W-1:0] i_cax,            // chroma offsets
    input logic    [  OFS_W-1:0] i_cay,
    input logic                  i_czero,
    input logic    [RECIP_W-1:0] i_recip_x,
    input logic    [RECIP_W-1:0] i_recip_y,

    // plane coordinates, eleven cycles later
    output logic          o_valid,
    output logic          o_first,
    output logic          o_last,
    output logic          o_end,
    output logic    [1:0] o_strip,
    output vertex_t       o_pix  [2]  // [plane]
);

  localparam int VDIFF_SPLIT = 12;  // lower bits of a vertical difference
  localparam int VPART_W = COORD_W + 1 - VDIFF_SPLIT + WEIGHT_W - WEIGHT_SPLIT + 2;
  localparam int DIFF_SPLIT = 20;  // lower bits of a horizontal difference
  localparam int PART_W = LERP_W + 1 - DIFF_SPLIT + WEIGHT_W - WEIGHT_SPLIT + 2;
  localparam int PARTS = 4;
  localparam int PART_UPPER_HI = 0;
  localparam int PART_LOWER_HI = 1;
  localparam int PART_UPPER_LO = 2;
  localparam int PART_LOWER_LO = 3;

  // Each half of a difference is cut once more into two slices. The slices are
  // multiplied a cycle ahead of the partial products, because one product of
  // a whole half with a weight part, after the fan-out of the weight, did not
  // leave a tenth of the period as slack.
  localparam int SLICES = 4;  // slice 3 holds the sign
  localparam int WEIGHT_HI = 0;
  localparam int WEIGHT_LO = 1;
  localparam int VSLICE = VDIFF_SPLIT / 2;
  localparam int VSLICE_W = VSLICE + 1 + WEIGHT_W - WEIGHT_SPLIT + 2;
  localparam int SLICE = DIFF_SPLIT / 2;
  localparam int SLICE_W = SLICE + 1 + WEIGHT_W - WEIGHT_SPLIT + 2;

  // STAGE 2: WEIGHTS AND VERTICAL DIFFERENCES
  logic                       q2_valid_r;
  logic                       q2_first_r;
  logic                       q2_last_r;
  logic                       q2_end_r;
  logic        [         1:0] q2_strip_r;
  logic signed [ COORD_W-1:0] q2_base_r  [2]             [2];  // [column][coordinate]
  logic signed [   COORD_W:0] q2_diff_r  [2]             [2];
  logic        [WEIGHT_W-1:0] q2_wx_r    [2];  // [plane]
  logic        [WEIGHT_W-1:0] q2_wy_r    [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q2_valid_r <= 1'b0;
    end else begin
      q2_valid_r <= i_valid && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q2_first_r <= i_first;
    q2_last_r  <= i_last;
    q2_end_r   <= i_end;
    q2_strip_r <= i_strip;
    q2_wx_r[0] <= weight(i_ax, i_recip_x);
    q2_wx_r[1] <= weight(i_cax, i_recip_x);
    q2_wy_r[0] <= weight(i_ay, i_recip_y);
    q2_wy_r[1] <= i_czero ? '0 : weight_half(i_cay, i_recip_y);
    for (int d = 0; d < 2; d++) begin
      q2_base_r[d][0] <= i_vtx[d][0].x;
      q2_base_r[d][1] <= i_vtx[d][0].y;
      q2_diff_r[d][0] <= lerp_diff(i_vtx[d][0].x, i_vtx[d][1].x);
      q2_diff_r[d][1] <= lerp_diff(i_vtx[d][0].y, i_vtx[d][1].y);
    end
  end

  // STAGE 3: VERTICAL SLICE PRODUCTS
  logic                       q3_valid_r;
  logic                       q3_first_r;
  logic                       q3_last_r;
  logic                       q3_end_r;
  logic        [         1:0] q3_strip_r;
  logic signed [ COORD_W-1:0] q3_base_r  [2] [2];
  logic signed [VSLICE_W-1:0] q3_slice_r [2] [2] [2][SLICES][2];  // [..][slice][weight half]
  logic        [WEIGHT_W-1:0] q3_wx_r    [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q3_valid_r <= 1'b0;
    end else begin
      q3_valid_r <= q2_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q3_first_r <= q2_first_r;
    q3_last_r  <= q2_last_r;
    q3_end_r   <= q2_end_r;
    q3_strip_r <= q2_strip_r;
    q3_base_r  <= q2_base_r;
    q3_wx_r    <= q2_wx_r;
    for (int p = 0; p < 2; p++) begin
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < 2; c++) begin
          logic signed [COORD_W-VDIFF_SPLIT-VSLICE:0] top;
          logic signed [VSLICE:0] slice[SLICES-1];
          logic signed [WEIGHT_W-WEIGHT_SPLIT:0] w_hi;
          logic signed [WEIGHT_SPLIT:0] w_lo;
          top      = q2_diff_r[d][c][COORD_W:VDIFF_SPLIT+VSLICE];
          slice[2] = {1'b0, q2_diff_r[d][c][VDIFF_SPLIT+VSLICE-1:VDIFF_SPLIT]};
          slice[1] = {1'b0, q2_diff_r[d][c][VDIFF_SPLIT-1:VSLICE]};
          slice[0] = {1'b0, q2_diff_r[d][c][VSLICE-1:0]};
          w_hi     = {1'b0, q2_wy_r[p][WEIGHT_W-1:WEIGHT_SPLIT]};
          w_lo     = {1'b0, q2_wy_r[p][WEIGHT_SPLIT-1:0]};
          q3_slice_r[p][d][c][SLICES-1][WEIGHT_HI] <= VSLICE_W'(top * w_hi);
          q3_slice_r[p][d][c][SLICES-1][WEIGHT_LO] <= VSLICE_W'(top * w_lo);
          for (int k = 0; k < SLICES - 1; k++) begin
            q3_slice_r[p][d][c][k][WEIGHT_HI] <= VSLICE_W'(slice[k] * w_hi);
            q3_slice_r[p][d][c][k][WEIGHT_LO] <= VSLICE_W'(slice[k] * w_lo);
          end
        end
      end
    end
  end

  // STAGE 4: VERTICAL PARTIAL PRODUCTS
  logic                       q4_valid_r;
  logic                       q4_first_r;
  logic                       q4_last_r;
  logic                       q4_end_r;
  logic        [         1:0] q4_strip_r;
  logic signed [ COORD_W-1:0] q4_base_r  [2] [2];
  logic signed [ VPART_W-1:0] q4_part_r  [2] [2] [2][PARTS];  // [plane][column][coordinate][part]
  logic        [WEIGHT_W-1:0] q4_wx_r    [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q4_valid_r <= 1'b0;
    end else begin
      q4_valid_r <= q3_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q4_first_r <= q3_first_r;
    q4_last_r  <= q3_last_r;
    q4_end_r   <= q3_end_r;
    q4_strip_r <= q3_strip_r;
    q4_base_r  <= q3_base_r;
    q4_wx_r    <= q3_wx_r;
    for (int p = 0; p < 2; p++) begin
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < 2; c++) begin
          q4_part_r[p][d][c][PART_UPPER_HI] <=
              (VPART_W'(q3_slice_r[p][d][c][3][WEIGHT_HI]) <<< VSLICE)
              + VPART_W'(q3_slice_r[p][d][c][2][WEIGHT_HI]);
          q4_part_r[p][d][c][PART_LOWER_HI] <=
              (VPART_W'(q3_slice_r[p][d][c][1][WEIGHT_HI]) <<< VSLICE)
              + VPART_W'(q3_slice_r[p][d][c][0][WEIGHT_HI]);
          q4_part_r[p][d][c][PART_UPPER_LO] <=
              (VPART_W'(q3_slice_r[p][d][c][3][WEIGHT_LO]) <<< VSLICE)
              + VPART_W'(q3_slice_r[p][d][c][2][WEIGHT_LO]);
          q4_part_r[p][d][c][PART_LOWER_LO] <=
              (VPART_W'(q3_slice_r[p][d][c][1][WEIGHT_LO]) <<< VSLICE)
              + VPART_W'(q3_slice_r[p][d][c][0][WEIGHT_LO]);
        end
      end
    end
  end

  // STAGE 5: VERTICAL PRODUCTS
  logic                       q5_valid_r;
  logic                       q5_first_r;
  logic                       q5_last_r;
  logic                       q5_end_r;
  logic        [         1:0] q5_strip_r;
  logic signed [ COORD_W-1:0] q5_base_r  [2] [2];
  lerp_prod_t                 q5_scaled_r[2] [2] [2];  // [plane][column][coordinate]
  logic        [WEIGHT_W-1:0] q5_wx_r    [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q5_valid_r <= 1'b0;
    end else begin
      q5_valid_r <= q4_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q5_first_r <= q4_first_r;
    q5_last_r  <= q4_last_r;
    q5_end_r   <= q4_end_r;
    q5_strip_r <= q4_strip_r;
    q5_base_r  <= q4_base_r;
    q5_wx_r    <= q4_wx_r;
    for (int p = 0; p < 2; p++) begin
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < 2; c++) begin
          q5_scaled_r[p][d][c].hi <= (LPART_W'(q4_part_r[p][d][c][PART_UPPER_HI]) <<< VDIFF_SPLIT)
                                   + LPART_W'(q4_part_r[p][d][c][PART_LOWER_HI]);
          q5_scaled_r[p][d][c].lo <= (LPART_W'(q4_part_r[p][d][c][PART_UPPER_LO]) <<< VDIFF_SPLIT)
                                   + LPART_W'(q4_part_r[p][d][c][PART_LOWER_LO]);
        end
      end
    end
  end

  // STAGE 6: COLUMN VALUES
  logic                       q6_valid_r;
  logic                       q6_first_r;
  logic                       q6_last_r;
  logic                       q6_end_r;
  logic        [         1:0] q6_strip_r;
  logic signed [  LERP_W-1:0] q6_col_r   [2] [2][2];
  logic        [WEIGHT_W-1:0] q6_wx_r    [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q6_valid_r <= 1'b0;
    end else begin
      q6_valid_r <= q5_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q6_first_r <= q5_first_r;
    q6_last_r  <= q5_last_r;
    q6_end_r   <= q5_end_r;
    q6_strip_r <= q5_strip_r;
    q6_wx_r    <= q5_wx_r;
    for (int p = 0; p < 2; p++) begin
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < 2; c++) begin
          q6_col_r[p][d][c] <= lerp_base(q5_base_r[d][c], q5_scaled_r[p][d][c]);
        end
      end
    end
  end

  // STAGE 7: HORIZONTAL DIFFERENCES
  // The upper and lower halves are subtracted apart, with no borrow between
  // them, to avoid a full-width borrow chain. The shifted upper half plus the
  // signed lower half is the difference, and the products below distribute
  // over that sum, so the halves are never joined.
  logic                              q7_valid_r;
  logic                              q7_first_r;
  logic                              q7_last_r;
  logic                              q7_end_r;
  logic        [                1:0] q7_strip_r;
  logic signed [         LERP_W-1:0] q7_left_r  [2] [2];  // [plane][coordinate]
  logic signed [LERP_W-DIFF_SPLIT:0] q7_upper_r [2] [2];
  logic signed [       DIFF_SPLIT:0] q7_lower_r [2] [2];
  logic        [       WEIGHT_W-1:0] q7_wx_r    [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q7_valid_r <= 1'b0;
    end else begin
      q7_valid_r <= q6_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q7_first_r <= q6_first_r;
    q7_last_r  <= q6_last_r;
    q7_end_r   <= q6_end_r;
    q7_strip_r <= q6_strip_r;
    q7_wx_r    <= q6_wx_r;
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [LERP_W-DIFF_SPLIT-1:0] left_upper;
        logic signed [LERP_W-DIFF_SPLIT-1:0] right_upper;
        left_upper  = q6_col_r[p][0][c][LERP_W-1:DIFF_SPLIT];
        right_upper = q6_col_r[p][1][c][LERP_W-1:DIFF_SPLIT];
        q7_left_r[p][c] <= q6_col_r[p][0][c];
        q7_upper_r[p][c] <= (LERP_W - DIFF_SPLIT + 1)'(right_upper)
                          - (LERP_W - DIFF_SPLIT + 1)'(left_upper);
        q7_lower_r[p][c] <= {1'b0, q6_col_r[p][1][c][DIFF_SPLIT-1:0]}
                          - {1'b0, q6_col_r[p][0][c][DIFF_SPLIT-1:0]};
      end
    end
  end

  // STAGE 8: HORIZONTAL SLICE PRODUCTS
  // Each weight part multiplies the four slices of the difference apart, so no
  // product of this stage carries across more than a slice and a weight part.
  logic                      q8_valid_r;
  logic                      q8_first_r;
  logic                      q8_last_r;
  logic                      q8_end_r;
  logic        [        1:0] q8_strip_r;
  logic signed [ LERP_W-1:0] q8_left_r  [2][2];
  logic signed [SLICE_W-1:0] q8_slice_r [2][2] [SLICES][2];  // [..][slice][weight half]

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q8_valid_r <= 1'b0;
    end else begin
      q8_valid_r <= q7_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q8_first_r <= q7_first_r;
    q8_last_r  <= q7_last_r;
    q8_end_r   <= q7_end_r;
    q8_strip_r <= q7_strip_r;
    q8_left_r  <= q7_left_r;
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [LERP_W-DIFF_SPLIT-SLICE:0] top;
        logic signed [SLICE:0] slice[SLICES-1];
        logic signed [WEIGHT_W-WEIGHT_SPLIT:0] w_hi;
        logic signed [WEIGHT_SPLIT:0] w_lo;
        top      = q7_upper_r[p][c][LERP_W-DIFF_SPLIT:SLICE];
        slice[2] = {1'b0, q7_upper_r[p][c][SLICE-1:0]};
        slice[1] = q7_lower_r[p][c][DIFF_SPLIT:SLICE];
        slice[0] = {1'b0, q7_lower_r[p][c][SLICE-1:0]};
        w_hi     = {1'b0, q7_wx_r[p][WEIGHT_W-1:WEIGHT_SPLIT]};
        w_lo     = {1'b0, q7_wx_r[p][WEIGHT_SPLIT-1:0]};
        q8_slice_r[p][c][SLICES-1][WEIGHT_HI] <= SLICE_W'(top * w_hi);
        q8_slice_r[p][c][SLICES-1][WEIGHT_LO] <= SLICE_W'(top * w_lo);
        for (int k = 0; k < SLICES - 1; k++) begin
          q8_slice_r[p][c][k][WEIGHT_HI] <= SLICE_W'(slice[k] * w_hi);
          q8_slice_r[p][c][k][WEIGHT_LO] <= SLICE_W'(slice[k] * w_lo);
        end
      end
    end
  end

  // STAGE 9: HORIZONTAL PARTIAL PRODUCTS
  logic                     q9_valid_r;
  logic                     q9_first_r;
  logic                     q9_last_r;
  logic                     q9_end_r;
  logic        [       1:0] q9_strip_r;
  logic signed [LERP_W-1:0] q9_left_r  [2][2];
  logic signed [PART_W-1:0] q9_part_r  [2][2] [PARTS];  // [plane][coordinate][part]

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q9_valid_r <= 1'b0;
    end else begin
      q9_valid_r <= q8_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q9_first_r <= q8_first_r;
    q9_last_r  <= q8_last_r;
    q9_end_r   <= q8_end_r;
    q9_strip_r <= q8_strip_r;
    q9_left_r  <= q8_left_r;
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 2; c++) begin
        q9_part_r[p][c][PART_UPPER_HI] <= (PART_W'(q8_slice_r[p][c][3][WEIGHT_HI]) <<< SLICE)
                                        + PART_W'(q8_slice_r[p][c][2][WEIGHT_HI]);
        q9_part_r[p][c][PART_LOWER_HI] <= (PART_W'(q8_slice_r[p][c][1][WEIGHT_HI]) <<< SLICE)
                                        + PART_W'(q8_slice_r[p][c][0][WEIGHT_HI]);
        q9_part_r[p][c][PART_UPPER_LO] <= (PART_W'(q8_slice_r[p][c][3][WEIGHT_LO]) <<< SLICE)
                                        + PART_W'(q8_slice_r[p][c][2][WEIGHT_LO]);
        q9_part_r[p][c][PART_LOWER_LO] <= (PART_W'(q8_slice_r[p][c][1][WEIGHT_LO]) <<< SLICE)
                                        + PART_W'(q8_slice_r[p][c][0][WEIGHT_LO]);
      end
    end
  end

  // STAGE 10: HORIZONTAL PRODUCTS
  logic                     q10_valid_r;
  logic                     q10_first_r;
  logic                     q10_last_r;
  logic                     q10_end_r;
  logic        [       1:0] q10_strip_r;
  logic signed [LERP_W-1:0] q10_left_r  [2][2];
  pixel_prod_t              q10_scaled_r[2][2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q10_valid_r <= 1'b0;
    end else begin
      q10_valid_r <= q9_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q10_first_r <= q9_first_r;
    q10_last_r  <= q9_last_r;
    q10_end_r   <= q9_end_r;
    q10_strip_r <= q9_strip_r;
    q10_left_r  <= q9_left_r;
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 2; c++) begin
        q10_scaled_r[p][c].hi <= (PPART_W'(q9_part_r[p][c][PART_UPPER_HI]) <<< DIFF_SPLIT)
                               + PPART_W'(q9_part_r[p][c][PART_LOWER_HI]);
        q10_scaled_r[p][c].lo <= (PPART_W'(q9_part_r[p][c][PART_UPPER_LO]) <<< DIFF_SPLIT)
                               + PPART_W'(q9_part_r[p][c][PART_LOWER_LO]);
      end
    end
  end

  // STAGE 11: ROUNDED COORDINATES
  logic          q11_valid_r;
  logic          q11_first_r;
  logic          q11_last_r;
  logic          q11_end_r;
  logic    [1:0] q11_strip_r;
  vertex_t       q11_pix_r   [2];  // [plane], chroma still in the luma plane

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q11_valid_r <= 1'b0;
    end else begin
      q11_valid_r <= q10_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q11_first_r <= q10_first_r;
    q11_last_r  <= q10_last_r;
    q11_end_r   <= q10_end_r;
    q11_strip_r <= q10_strip_r;
    for (int p = 0; p < 2; p++) begin
      q11_pix_r[p].x <= pixel_round(q10_left_r[p][0], q10_scaled_r[p][0]);
      q11_pix_r[p].y <= pixel_round(q10_left_r[p][1], q10_scaled_r[p][1]);
    end
  end

  // STAGE 12: PLANE COORDINATES
  logic          q12_valid_r;
  logic          q12_first_r;
  logic          q12_last_r;
  logic          q12_end_r;
  logic    [1:0] q12_strip_r;
  vertex_t       q12_pix_r   [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q12_valid_r <= 1'b0;
    end else begin
      q12_valid_r <= q11_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    q12_first_r  <= q11_first_r;
    q12_last_r   <= q11_last_r;
    q12_end_r    <= q11_end_r;
    q12_strip_r  <= q11_strip_r;
    q12_pix_r[0] <= q11_pix_r[0];
    q12_pix_r[1] <= to_chroma(q11_pix_r[1]);
  end


  assign o_valid = q12_valid_r;
  assign o_first = q12_first_r;
  assign o_last  = q12_last_r;
  assign o_end   = q12_end_r;
  assign o_strip = q12_strip_r;
  assign o_pix   = q12_pix_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // the last point of a block also closes its strip
  a_end_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_end |-> o_last);
`endif

endmodule
