// Cell position of a block's first pixel, found by reciprocal multiply and one correction step.
module kv_blk_geom
  import kv_pkg::*;
  import kv_plan_pkg::*;
#(
    parameter int TAG_W = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic        [    TAG_W-1:0] i_tag,
    input  logic        [     BX_W-1:0] i_bx,
    input  logic        [     BY_W-1:0] i_by,
    input  cell_const_t                 i_const,
    input  logic        [OUT_DIM_W-1:0] i_out_w,
    input  logic        [OUT_DIM_W-1:0] i_out_h,
    output logic                        o_valid,
    output logic        [    TAG_W-1:0] o_tag,
    output blk_geom_t                   o_geom
);

  localparam int POS_W = OUT_DIM_W;
  localparam int PROD_W = POS_W + RECIP_W;
  localparam int REM_W = POS_W + 1;

  // STAGE 1: ORIGIN AND EXTENT
  logic                    s1_valid_r;
  logic        [TAG_W-1:0] s1_tag_r;
  cell_const_t             s1_const_r;
  logic        [POS_W-1:0] s1_u_r;
  logic        [POS_W-1:0] s1_v_r;
  logic        [  Q_W-1:0] s1_quads_r;
  logic        [  R_W-1:0] s1_rows_r;
  logic        [POS_W-1:0] u_origin;
  logic        [POS_W-1:0] v_origin;
  logic        [POS_W-1:0] width_left;
  logic        [POS_W-1:0] height_left;

  assign u_origin    = POS_W'(i_bx) << 7;
  assign v_origin    = POS_W'(i_by) << 4;
  assign width_left  = i_out_w - u_origin;
  assign height_left = i_out_h - v_origin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r   <= i_tag;
    s1_const_r <= i_const;
    s1_u_r     <= u_origin;
    s1_v_r     <= v_origin;
    s1_quads_r <= (width_left >= POS_W'(BLOCK_W)) ? Q_W'(QUADS_PER_ROW) : Q_W'(width_left >> 2);
    s1_rows_r  <= (height_left >= POS_W'(BLOCK_H)) ? R_W'(BLOCK_H) : R_W'(height_left);
  end

  // STAGE 2: ESTIMATED CELL
  logic              s2_valid_r;
  logic [ TAG_W-1:0] s2_tag_r;
  logic [CELL_W-1:0] s2_cell_w_r;
  logic [CELL_W-1:0] s2_cell_h_r;
  logic [ POS_W-1:0] s2_u_r;
  logic [ POS_W-1:0] s2_v_r;
  logic [   Q_W-1:0] s2_quads_r;
  logic [   R_W-1:0] s2_rows_r;
  logic [VCOL_W-1:0] s2_col_r;
  logic [VROW_W-1:0] s2_row_r;
  logic [PROD_W-1:0] u_prod;
  logic [PROD_W-1:0] v_prod;

  assign u_prod = PROD_W'(s1_u_r) * PROD_W'(s1_const_r.recip_x);
  assign v_prod = PROD_W'(s1_v_r) * PROD_W'(s1_const_r.recip_y);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_tag_r    <= s1_tag_r;
    s2_cell_w_r <= s1_const_r.cell_w;
    s2_cell_h_r <= s1_const_r.cell_h;
    s2_u_r      <= s1_u_r;
    s2_v_r      <= s1_v_r;
    s2_quads_r  <= s1_quads_r;
    s2_rows_r   <= s1_rows_r;
    s2_col_r    <= VCOL_W'(u_prod >> 20);
    s2_row_r    <= VROW_W'(v_prod >> 20);
  end

  // STAGE 3: REMAINDERS
  // The rounded reciprocal can put the estimate one cell low, never high.
  logic              s3_valid_r;
  logic [ TAG_W-1:0] s3_tag_r;
  logic [CELL_W-1:0] s3_cell_w_r;
  logic [CELL_W-1:0] s3_cell_h_r;
  logic [   Q_W-1:0] s3_quads_r;
  logic [   R_W-1:0] s3_rows_r;
  logic [VCOL_W-1:0] s3_col_r;
  logic [VROW_W-1:0] s3_row_r;
  logic [ REM_W-1:0] s3_ax_r;
  logic [ REM_W-1:0] s3_ay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_tag_r    <= s2_tag_r;
    s3_cell_w_r <= s2_cell_w_r;
    s3_cell_h_r <= s2_cell_h_r;
    s3_quads_r <= s2_quads_r;
    s3_rows_r  <= s2_rows_r;
    s3_col_r   <= s2_col_r;
    s3_row_r   <= s2_row_r;
    s3_ax_r    <= REM_W'(s2_u_r) - REM_W'(s2_col_r) * REM_W'(s2_cell_w_r);
    s3_ay_r    <= REM_W'(s2_v_r) - REM_W'(s2_row_r) * REM_W'(s2_cell_h_r);
  end

  // STAGE 4: CORRECTION
  logic              ax_over;
  logic              ay_over;
  logic [VCOL_W-1:0] col_first;
  logic [VROW_W-1:0] row_first;
  logic [ OFS_W-1:0] ax_first;
  logic [ OFS_W-1:0] ay_first;
  logic [ REM_W-1:0] ay_last;
  logic [VCOL_W-1:0] cols_right;

  assign ax_over    = s3_ax_r >= REM_W'(s3_cell_w_r);
  assign ay_over    = s3_ay_r >= REM_W'(s3_cell_h_r);
  assign col_first  = s3_col_r + VCOL_W'(ax_over);
  assign row_first  = s3_row_r + VROW_W'(ay_over);
  assign ax_first   = OFS_W'(ax_over ? s3_ax_r - REM_W'(s3_cell_w_r) : s3_ax_r);
  assign ay_first   = OFS_W'(ay_over ? s3_ay_r - REM_W'(s3_cell_h_r) : s3_ay_r);
  assign ay_last    = REM_W'(ay_first) + REM_W'(s3_rows_r) - 1'b1;
  assign cols_right = VCOL_W'(MESH_CELLS_X) - col_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag <= s3_tag_r;
    o_geom.quads <= s3_quads_r;
    o_geom.rows <= s3_rows_r;
    o_geom.col_first <= col_first;
    o_geom.ax_first <= ax_first;
    o_geom.row_first <= row_first;
    o_geom.ay_first <= ay_first;
    o_geom.col_last    <= (cols_right >= VCOL_W'(BLK_COLS - 1)) ? TCOL_W'(BLK_COLS - 1) : TCOL_W'(cols_right);
    o_geom.row_cross <= ay_last >= REM_W'(s3_cell_h_r);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_estimate_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> (s3_ax_r < 2 * REM_W'(s3_cell_w_r)) && (s3_ay_r < 2 * REM_W'(s3_cell_h_r)));
`endif

endmodule
