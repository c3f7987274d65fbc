// Footprint of one block: strip boxes of both planes from interpolated corner points.
module kv_plan_fp
  import kv_pkg::*;
  import kv_plan_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input stream_cfg_t              i_stream_cfg [NUM_STREAMS],
    input frame_t                   i_frame      [NUM_STREAMS],
    input logic                     i_stream_drop[NUM_STREAMS],
    input cell_const_t              i_const      [NUM_STREAMS],
    input logic        [VROW_W-1:0] i_mesh_rows  [NUM_STREAMS],

    // job from the planner
    input  logic   i_job_valid,
    output logic   o_job_ready,
    input  block_t i_job_blk,

    // mesh port B
    output logic                   o_mrd_valid,
    output logic    [STREAM_W-1:0] o_mrd_stream,
    output logic    [  VCOL_W-1:0] o_mrd_col,
    input  vertex_t                i_mrd_data  [MESH_RING],

    // results
    output logic                      o_wait_valid,   // vertex rows not stored yet
    output logic       [STREAM_W-1:0] o_wait_stream,
    output logic       [  VROW_W-1:0] o_wait_rows,    // mesh rows needed
    output logic                      o_done_valid,
    output block_t                    o_done_blk,
    output footprint_t                o_done_fp
);

  localparam int TAP_W = 18;
  localparam int U_W = 7;
  localparam int JOB_W = 2;

  typedef enum logic [2:0] {
    FP_IDLE   = 3'd0,
    FP_GEOM   = 3'd1,
    FP_FETCH  = 3'd2,
    FP_WAIT   = 3'd3,
    FP_POINTS = 3'd4,
    FP_DRAIN  = 3'd5
  } fp_state_e;

  // JOB
  fp_state_e                 state_r;
  block_t                    blk_r;
  cell_const_t               const_r;
  blk_geom_t                 geom_r;
  logic        [  JOB_W-1:0] job_r;
  interp_e                   interp_r;
  fmt_e                      format_r;
  logic        [SRC_X_W-1:0] width_r;
  logic        [SRC_Y_W-1:0] height_r;
  logic                      abort;
  logic                      geom_valid;
  logic        [  JOB_W-1:0] geom_tag;
  blk_geom_t                 geom;
  logic        [ VROW_W-1:0] rows_needed;
  logic                      take;
  logic                      fin_last_r;

  assign o_job_ready = (state_r == FP_IDLE);
  assign take        = i_job_valid && o_job_ready;
  assign abort       = (state_r != FP_IDLE) && i_stream_drop[blk_r.stream];

  kv_blk_geom #(
      .TAG_W(JOB_W)
  ) u_geom (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take),
      .i_tag  (job_r + 1'b1),
      .i_bx   (i_job_blk.bx),
      .i_by   (i_job_blk.by),
      .i_const(i_const[i_job_blk.stream]),
      .i_out_w(i_stream_cfg[i_job_blk.stream].out_w),
      .i_out_h(i_stream_cfg[i_job_blk.stream].out_h),
      .o_valid(geom_valid),
      .o_tag  (geom_tag),
      .o_geom (geom)
  );

  assign rows_needed = geom.row_first + VROW_W'(geom.row_cross) + VROW_W'(2);

  // MESH READS
  logic    [TCOL_W-1:0] fetch_col_r;
  logic                 fetch_end;
  logic                 mrd_last_r;
  logic    [TCOL_W-1:0] mrd_tcol_r;
  logic                 ret_valid_r [MESH_RD_LAT];
  logic    [TCOL_W-1:0] ret_col_r   [MESH_RD_LAT];
  logic                 ret_last_r  [MESH_RD_LAT];
  logic                 ret_valid;
  logic    [TCOL_W-1:0] ret_col;
  logic                 ret_last;
  vertex_t              vtx_r       [   BLK_COLS] [BLK_VROWS];

  assign fetch_end = (state_r == FP_FETCH) && (fetch_col_r == geom_r.col_last);
  assign ret_valid = ret_valid_r[MESH_RD_LAT-1];
  assign ret_col   = ret_col_r[MESH_RD_LAT-1];
  assign ret_last  = ret_last_r[MESH_RD_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mrd_valid <= 1'b0;
      for (int d = 0; d < MESH_RD_LAT; d++) begin
        ret_valid_r[d] <= 1'b0;
      end
    end else begin
      o_mrd_valid    <= (state_r == FP_FETCH) && !abort;
      ret_valid_r[0] <= o_mrd_valid;
      for (int d = 1; d < MESH_RD_LAT; d++) begin
        ret_valid_r[d] <= ret_valid_r[d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_mrd_stream  <= blk_r.stream;
    o_mrd_col     <= geom_r.col_first + VCOL_W'(fetch_col_r);
    mrd_tcol_r    <= fetch_col_r;
    mrd_last_r    <= fetch_end;
    ret_col_r[0]  <= mrd_tcol_r;
    ret_last_r[0] <= mrd_last_r;
    for (int d = 1; d < MESH_RD_LAT; d++) begin
      ret_col_r[d]  <= ret_col_r[d-1];
      ret_last_r[d] <= ret_last_r[d-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_valid) begin
      for (int s = 0; s < BLK_VROWS; s++) begin
        vtx_r[ret_col][s] <= i_mrd_data[2'(geom_r.row_first+VROW_W'(s))];
      end
    end
  end

  // POINT SEQUENCE
  // Strips are walked left to right; each column point is evaluated at the
  // first row, the cell row boundary if the block crosses one, and the last row.
  logic [STRIP_W-1:0] strip_r;
  logic [    U_W-1:0] u_r;
  logic [ TCOL_W-1:0] tcol_r;
  logic [  OFS_W-1:0] ax_r;
  logic [        1:0] vp_r;
  logic               strip_first_r;
  logic [STRIP_W-1:0] num_strips;
  logic [    U_W-1:0] strip_end;
  logic [    U_W+1:0] block_end;
  logic [    OFS_W:0] ay_end;
  logic [  OFS_W-1:0] ay_last;
  logic               vp_last;
  logic               point_last;
  logic               strip_last;
  logic               point_go;
  logic [    OFS_W:0] to_boundary;
  logic [    U_W+1:0] boundary_u;
  logic [  OFS_W-1:0] point_ay;
  logic               point_jrel;
  logic               point_czero;
  logic [  OFS_W-1:0] point_cax;
  logic [  OFS_W-1:0] point_cay;

  assign num_strips = STRIP_W'((geom_r.quads + Q_W'(7)) >> 3);
  assign block_end = (U_W + 2)'({geom_r.quads, 2'b00}) - 1'b1;
  assign strip_end   = ((U_W + 2)'({strip_r, 5'd31}) < block_end) ? U_W'({strip_r, 5'd31}) : U_W'(block_end);
  assign ay_end = (OFS_W + 1)'(geom_r.ay_first) + (OFS_W + 1)'(geom_r.rows) - 1'b1;
  assign ay_last     = geom_r.row_cross ? OFS_W'(ay_end - (OFS_W + 1)'(const_r.cell_h)) : OFS_W'(ay_end);
  assign vp_last = (vp_r == 2'd2);
  assign strip_last = vp_last && (u_r == strip_end);
  assign point_last = strip_last && (strip_r == num_strips - 1'b1);
  assign point_go = (state_r == FP_POINTS) && !abort;
  assign to_boundary = (OFS_W + 1)'(const_r.cell_w) - (OFS_W + 1)'(ax_r);
  assign boundary_u = (U_W + 2)'(u_r) + (U_W + 2)'(to_boundary);

  // Chroma pairs sit on even columns and rows. The last column of a strip and
  // the last row of a block are odd, so chroma is evaluated there one pixel
  // back in the same cell, or at the boundary value when that pixel lies in
  // the cell before.
  assign point_cax = ((u_r == strip_end) && (ax_r != '0)) ? ax_r - 1'b1 : ax_r;

  always_comb begin
    point_ay    = geom_r.ay_first;
    point_jrel  = 1'b0;
    point_czero = 1'b0;
    point_cay   = geom_r.ay_first;
    if (vp_r == 2'd1) begin
      point_ay    = '0;
      point_jrel  = 1'b1;
      point_czero = 1'b1;
      point_cay   = '0;
    end else if (vp_r == 2'd2) begin
      point_ay    = ay_last;
      point_jrel  = geom_r.row_cross;
      point_czero = (ay_last == '0);
      point_cay   = ay_last - 1'b1;
    end
  end

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= FP_IDLE;
      job_r         <= '0;
      fetch_col_r   <= '0;
      strip_r       <= '0;
      u_r           <= '0;
      tcol_r        <= '0;
      ax_r          <= '0;
      vp_r          <= '0;
      strip_first_r <= 1'b0;
      o_wait_valid  <= 1'b0;
      o_wait_rows   <= '0;
    end else begin
      o_wait_valid <= 1'b0;
      if (abort) begin
        state_r <= FP_IDLE;
      end else begin
        case (state_r)
          FP_IDLE: begin
            if (take) begin
              state_r <= FP_GEOM;
              job_r   <= job_r + 1'b1;
            end
          end
          FP_GEOM: begin
            if (geom_valid && (geom_tag == job_r)) begin
              if (i_mesh_rows[blk_r.stream] < rows_needed) begin
                state_r      <= FP_IDLE;
                o_wait_valid <= 1'b1;
                o_wait_rows  <= rows_needed;
              end else begin
                state_r     <= FP_FETCH;
                fetch_col_r <= '0;
              end
            end
          end
          FP_FETCH: begin
            fetch_col_r <= fetch_col_r + 1'b1;
            if (fetch_end) begin
              state_r <= FP_WAIT;
            end
          end
          FP_WAIT: begin
            if (ret_valid && ret_last) begin
              state_r       <= FP_POINTS;
              strip_r       <= '0;
              u_r           <= '0;
              tcol_r        <= '0;
              ax_r          <= geom_r.ax_first;
              vp_r          <= '0;
              strip_first_r <= 1'b1;
            end
          end
          FP_POINTS: begin
            if (point_last) begin
              state_r <= FP_DRAIN;
            end else if (!vp_last) begin
              vp_r <= (vp_r == 2'd0 && !geom_r.row_cross) ? 2'd2 : vp_r + 1'b1;
            end else begin
              vp_r          <= '0;
              strip_first_r <= 1'b0;
              if (u_r == strip_end) begin
                strip_r       <= strip_r + 1'b1;
                strip_first_r <= 1'b1;
                u_r           <= u_r + 1'b1;
                if ((OFS_W + 1)'(ax_r) + 1'b1 == (OFS_W + 1)'(const_r.cell_w)) begin
                  ax_r   <= '0;
                  tcol_r <= tcol_r + 1'b1;
                end else begin
                  ax_r <= ax_r + 1'b1;
                end
              end else if (boundary_u <= (U_W + 2)'(strip_end)) begin
                u_r    <= U_W'(boundary_u);
                ax_r   <= '0;
                tcol_r <= tcol_r + 1'b1;
              end else begin
                ax_r <= ax_r + OFS_W'(strip_end - u_r);
                u_r  <= strip_end;
              end
            end
          end
          FP_DRAIN: begin
            if (fin_last_r) begin
              state_r <= FP_IDLE;
            end
          end
          default: state_r <= FP_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      blk_r    <= i_job_blk;
      const_r  <= i_const[i_job_blk.stream];
      interp_r <= i_stream_cfg[i_job_blk.stream].interp;
      format_r <= i_frame[i_job_blk.stream].src.format;
      width_r  <= i_frame[i_job_blk.stream].src.width;
      height_r <= i_frame[i_job_blk.stream].src.height;
    end
    if (state_r == FP_GEOM && geom_valid && (geom_tag == job_r)) begin
      geom_r <= geom;
    end
  end

  assign o_wait_stream = blk_r.stream;

  // STAGE 1: VERTICES
  logic                q1_valid_r;
  logic                q1_first_r;
  logic                q1_last_r;
  logic                q1_end_r;
  logic    [      1:0] q1_strip_r;
  vertex_t             q1_vtx_r   [2][2];  // [column][row]
  logic    [OFS_W-1:0] q1_ax_r;
  logic    [OFS_W-1:0] q1_ay_r;
  logic    [OFS_W-1:0] q1_cax_r;
  logic    [OFS_W-1:0] q1_cay_r;
  logic                q1_czero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q1_valid_r <= 1'b0;
    end else begin
      q1_valid_r <= point_go;
    end
  end

  always_ff @(posedge i_clk) begin
    q1_first_r <= strip_first_r && (vp_r == 2'd0);
    q1_last_r  <= strip_last;
    q1_end_r   <= point_last;
    q1_strip_r <= strip_r[1:0];
    q1_ax_r    <= ax_r;
    q1_ay_r    <= point_ay;
    q1_cax_r   <= point_cax;
    q1_cay_r   <= point_cay;
    q1_czero_r <= point_czero;
    // A fetched point has a column offset of at most 15, because col_last is at most 16, so
    // the top bit is dropped and the read stays inside the 17 columns.
    for (int d = 0; d < 2; d++) begin
      for (int e = 0; e < 2; e++) begin
        q1_vtx_r[d][e] <= vtx_r[TCOL_W'(tcol_r[TCOL_W-2:0])+TCOL_W'(d)][2'(point_jrel)+2'(e)];
      end
    end
  end

  // STAGES 2 TO 12
  logic          pt_valid;
  logic          pt_first;
  logic          pt_last;
  logic          pt_end;
  logic    [1:0] pt_strip;
  vertex_t       pt_pix   [2];

  kv_plan_corner u_corner (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_abort  (abort),
      .i_valid  (q1_valid_r),
      .i_first  (q1_first_r),
      .i_last   (q1_last_r),
      .i_end    (q1_end_r),
      .i_strip  (q1_strip_r),
      .i_vtx    (q1_vtx_r),
      .i_ax     (q1_ax_r),
      .i_ay     (q1_ay_r),
      .i_cax    (q1_cax_r),
      .i_cay    (q1_cay_r),
      .i_czero  (q1_czero_r),
      .i_recip_x(const_r.recip_x),
      .i_recip_y(const_r.recip_y),
      .o_valid  (pt_valid),
      .o_first  (pt_first),
      .o_last   (pt_last),
      .o_end    (pt_end),
      .o_strip  (pt_strip),
      .o_pix    (pt_pix)
  );

  // STRIP RANGE
  logic signed [COORD_W-1:0] min_r       [2][2];  // [plane][coordinate]
  logic signed [COORD_W-1:0] max_r       [2][2];
  logic                      acc_done_r;
  logic                      acc_end_r;
  logic        [        1:0] acc_strip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_done_r <= 1'b0;
      acc_end_r  <= 1'b0;
    end else begin
      acc_done_r <= pt_valid && pt_last && !abort;
      acc_end_r  <= pt_valid && pt_end && !abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pt_valid) begin
      acc_strip_r <= pt_strip;
      for (int p = 0; p < 2; p++) begin
        if (pt_first || (pt_pix[p].x < min_r[p][0])) min_r[p][0] <= pt_pix[p].x;
        if (pt_first || (pt_pix[p].y < min_r[p][1])) min_r[p][1] <= pt_pix[p].y;
        if (pt_first || (pt_pix[p].x > max_r[p][0])) max_r[p][0] <= pt_pix[p].x;
        if (pt_first || (pt_pix[p].y > max_r[p][1])) max_r[p][1] <= pt_pix[p].y;
      end
    end
  end

  // TAP RANGE
  // The corners need no rounding allowance, because a pixel is rounded like a
  // corner and every step from its weights to its tap origin is monotonic.
  function automatic logic signed [TAP_W-1:0] tap_of(input logic signed [COORD_W-1:0] c);
    logic signed [TAP_W+7:0] sum;
    sum = (TAP_W + 8)'(c) + (TAP_W + 8)'(2);
    return TAP_W'(sum >>> 8);
  endfunction

  logic                    fin_valid_r;
  logic                    fin_end_r;
  logic        [      1:0] fin_strip_r;
  logic signed [TAP_W-1:0] fin_lo_r    [2][2];  // [plane][coordinate]
  logic signed [TAP_W-1:0] fin_hi_r    [2][2];
  logic signed [TAP_W-1:0] reach_lo;
  logic signed [TAP_W-1:0] reach_hi;

  assign reach_lo = (interp_r == INTERP_BICUBIC) ? TAP_W'(1) : TAP_W'(0);
  assign reach_hi = (interp_r == INTERP_BICUBIC) ? TAP_W'(2) : TAP_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_valid_r <= 1'b0;
      fin_end_r   <= 1'b0;
    end else begin
      fin_valid_r <= acc_done_r && !abort;
      fin_end_r   <= acc_end_r && !abort;
    end
  end

  always_ff @(posedge i_clk) begin
    fin_strip_r <= acc_strip_r;
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 2; c++) begin
        fin_lo_r[p][c] <= tap_of(min_r[p][c]) - reach_lo;
        fin_hi_r[p][c] <= tap_of(max_r[p][c]) + reach_hi;
      end
    end
  end

  // CLAMP AND LINE COLUMNS
  function automatic logic [SRC_X_W-1:0] clamp_tap(input logic signed [TAP_W-1:0] tap,
                                                   input logic [SRC_X_W-1:0] size);
    if (tap < 0) begin
      return '0;
    end
    if (tap >= $signed({{(TAP_W - SRC_X_W) {1'b0}}, size})) begin
      return size - 1'b1;
    end
    return SRC_X_W'(tap);
  endfunction

  function automatic logic [LINE_COL_W-1:0] line_col(input logic [SRC_X_W-1:0] x,
                                                     input logic chroma, input fmt_e format);
    logic [SRC_X_W+1:0] bytes;
    bytes = (SRC_X_W + 2)'(x) << ((format == FMT_P010) ? 1 : 0) << (chroma ? 1 : 0);
    return LINE_COL_W'(bytes >> 6);
  endfunction

  logic [SRC_X_W-1:0] plane_w  [2];
  logic [SRC_X_W-1:0] plane_h  [2];
  box_t               box_r    [2] [NUM_STRIPS];
  logic [SRC_Y_W-1:0] span_lo_r[2];
  logic [SRC_Y_W-1:0] span_hi_r[2];

  assign plane_w[0] = width_r;
  assign plane_h[0] = SRC_X_W'(height_r);
  assign plane_w[1] = width_r >> 1;
  assign plane_h[1] = SRC_X_W'(height_r >> 1);

  // The boxes are cleared in the cycle after the take, which keeps the take,
  // and with it the mesh row port, off their enables. The first point of the
  // new block is many cycles away.
  logic clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_last_r <= 1'b0;
      clear_r    <= 1'b0;
    end else begin
      fin_last_r <= fin_valid_r && fin_end_r && !abort;
      clear_r    <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear_r) begin
      for (int p = 0; p < 2; p++) begin
        span_lo_r[p] <= '1;
        span_hi_r[p] <= '0;
        for (int k = 0; k < NUM_STRIPS; k++) begin
          box_r[p][k].row_lo <= '1;
          box_r[p][k].row_hi <= '0;
          box_r[p][k].col_lo <= '1;
          box_r[p][k].col_hi <= '0;
        end
      end
    end else if (fin_valid_r) begin
      for (int p = 0; p < 2; p++) begin
        logic [SRC_Y_W-1:0] row_lo;
        logic [SRC_Y_W-1:0] row_hi;
        row_lo = SRC_Y_W'(clamp_tap(fin_lo_r[p][1], plane_h[p]));
        row_hi = SRC_Y_W'(clamp_tap(fin_hi_r[p][1], plane_h[p]));
        box_r[p][fin_strip_r].row_lo <= row_lo;
        box_r[p][fin_strip_r].row_hi <= row_hi;
        box_r[p][fin_strip_r].col_lo <= line_col(
            clamp_tap(fin_lo_r[p][0], plane_w[p]), p[0], format_r
        );
        box_r[p][fin_strip_r].col_hi <= line_col(
            clamp_tap(fin_hi_r[p][0], plane_w[p]), p[0], format_r
        );
        if (row_lo < span_lo_r[p]) span_lo_r[p] <= row_lo;
        if (row_hi > span_hi_r[p]) span_hi_r[p] <= row_hi;
      end
    end
  end

  // RESULT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= fin_last_r && !abort;
    end
  end

  always_comb begin
    o_done_blk          = blk_r;
    o_done_fp.luma_lo   = span_lo_r[0];
    o_done_fp.luma_hi   = span_hi_r[0];
    o_done_fp.chroma_lo = span_lo_r[1];
    o_done_fp.chroma_hi = span_hi_r[1];
    for (int k = 0; k < NUM_STRIPS; k++) begin
      o_done_fp.luma[k]   = box_r[0][k];
      o_done_fp.chroma[k] = box_r[1][k];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_job_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_r == FP_IDLE);
  a_point_cols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    point_go |-> tcol_r + 1'b1 <= geom_r.col_last);
  a_point_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    point_go |-> !tcol_r[TCOL_W-1] && (geom_r.col_last <= TCOL_W'(BLK_COLS - 1)));
  a_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_r |-> !fin_valid_r);
  a_box_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fin_valid_r |-> (fin_lo_r[0][0] <= fin_hi_r[0][0]) && (fin_lo_r[0][1] <= fin_hi_r[0][1]));
`endif

endmodule
