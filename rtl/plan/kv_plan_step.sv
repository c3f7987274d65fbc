// One step of a block walk: the line under the cursor, a strip skipped, or a row end.
module kv_plan_step
  import kv_pkg::*;
  import kv_plan_pkg::*;
(
    input  cursor_t                  i_cur,
    input  footprint_t               i_fp,
    output logic                     o_emit,      // a line is sent
    output logic       [SRC_Y_W-1:0] o_emit_row,
    output cursor_t                  o_emit_cur,  // the line sent
    output cursor_t                  o_next_cur,
    output logic                     o_row_end,
    output logic                     o_walk_end
);

  always_comb begin
    box_t                  box;
    logic [   SRC_Y_W-1:0] row;
    logic                  active;
    logic                  enter;
    logic [LINE_COL_W-1:0] col;
    logic [LINE_COL_W-1:0] cov_lo;
    logic [   SRC_Y_W-1:0] luma_next;
    logic [   SRC_Y_W-1:0] chroma_next;
    logic                  luma_left;
    logic                  chroma_left;
    logic [     KEY_W-1:0] luma_key;
    logic [     KEY_W-1:0] chroma_key;

    row = (i_cur.plane == PLANE_CHROMA) ? i_cur.chroma_row : i_cur.luma_row;
    box = (i_cur.plane == PLANE_CHROMA) ? i_fp.chroma[i_cur.strip[1:0]]
                                            : i_fp.luma[i_cur.strip[1:0]];
    active = (i_cur.strip < STRIP_W'(NUM_STRIPS)) && (row >= box.row_lo) && (row <= box.row_hi);

    // strip entry, merging with the run just covered
    enter = 1'b0;
    col = i_cur.col;
    cov_lo = i_cur.cov_lo;
    if (i_cur.in_strip) begin
      enter = 1'b1;
    end else if (active) begin
      if (i_cur.cov_valid && (box.col_lo >= i_cur.cov_lo) && (box.col_lo <= i_cur.col)) begin
        enter = (box.col_hi >= i_cur.col);
      end else begin
        enter  = 1'b1;
        col    = box.col_lo;
        cov_lo = box.col_lo;
      end
    end

    o_emit               = enter;
    o_emit_row           = row;
    o_emit_cur           = i_cur;
    o_emit_cur.col       = col;
    o_emit_cur.cov_lo    = cov_lo;
    o_emit_cur.cov_valid = 1'b1;
    o_emit_cur.in_strip  = 1'b1;

    luma_next            = i_cur.luma_row + SRC_Y_W'(i_cur.plane == PLANE_LUMA);
    chroma_next          = i_cur.chroma_row + SRC_Y_W'(i_cur.plane == PLANE_CHROMA);
    luma_left            = (luma_next <= i_fp.luma_hi) && (luma_next >= i_fp.luma_lo);
    chroma_left          = (chroma_next <= i_fp.chroma_hi) && (chroma_next >= i_fp.chroma_lo);
    luma_key             = KEY_W'(luma_next) + KEY_W'(1);
    chroma_key           = {1'b0, chroma_next, 1'b0} + KEY_W'(2);

    o_next_cur           = o_emit_cur;
    o_row_end            = 1'b0;
    o_walk_end           = 1'b0;
    if (enter) begin
      if (col == box.col_hi) begin
        o_next_cur.strip    = i_cur.strip + 1'b1;
        o_next_cur.col      = col + 1'b1;
        o_next_cur.in_strip = 1'b0;
      end else begin
        o_next_cur.col = col + 1'b1;
      end
    end else if (i_cur.strip < STRIP_W'(NUM_STRIPS)) begin
      o_next_cur          = i_cur;
      o_next_cur.strip    = i_cur.strip + 1'b1;
      o_next_cur.in_strip = 1'b0;
    end else begin
      // row end: pick the plane whose next row needs the fewer released rows
      o_row_end             = 1'b1;
      o_next_cur            = i_cur;
      o_next_cur.luma_row   = luma_next;
      o_next_cur.chroma_row = chroma_next;
      o_next_cur.strip      = '0;
      o_next_cur.col        = '0;
      o_next_cur.cov_lo     = '0;
      o_next_cur.cov_valid  = 1'b0;
      o_next_cur.in_strip   = 1'b0;
      if (luma_left && chroma_left) begin
        o_next_cur.plane = (chroma_key < luma_key) ? PLANE_CHROMA : PLANE_LUMA;
      end else if (chroma_left) begin
        o_next_cur.plane = PLANE_CHROMA;
      end else begin
        o_next_cur.plane = PLANE_LUMA;
        o_walk_end       = !luma_left;
      end
    end
  end

endmodule
