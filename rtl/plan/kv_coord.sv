// Per-pixel source coordinates of execute blocks, four luma pixels and one chroma pair per clock.
module kv_coord
  import kv_pkg::*;
  import kv_plan_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  stream_cfg_t                i_stream_cfg [NUM_STREAMS],
    input  logic                       i_stream_drop[NUM_STREAMS],
    input  logic                       i_blk_valid,
    output logic                       o_blk_ready,
    input  block_t                     i_blk,
    output logic                       o_mrd_valid,
    output logic        [STREAM_W-1:0] o_mrd_stream,
    output logic        [  VCOL_W-1:0] o_mrd_col,
    input  vertex_t                    i_mrd_data   [  MESH_RING],
    output logic                       o_beat_valid,
    input  logic                       i_beat_ready,
    output coord_beat_t                o_beat
);

  localparam int NUM_BUF = 3;
  localparam int BUF_W = 2;
  localparam int NUM_COLS = 5;  // three luma columns, two chroma columns
  localparam int NUM_PIX = PIX_PER_CLK + 1;  // four luma lanes, one chroma pair
  localparam int CHROMA = PIX_PER_CLK;
  localparam int QUEUE_DEPTH = 10;
  localparam int QPTR_W = 4;
  localparam int QCNT_W = 4;
  localparam int SEL_W = 3;

  typedef enum logic [2:0] {
    BUF_FREE  = 3'd0,
    BUF_SETUP = 3'd1,
    BUF_FETCH = 3'd2,
    BUF_WAIT  = 3'd3,
    BUF_READY = 3'd4
  } buf_state_e;

  // RESET RELEASE
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // CELL CONSTANTS
  cell_const_t cell_const[NUM_STREAMS];
  logic        const_ok  [NUM_STREAMS];

  kv_cell_const u_const (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stream_cfg(i_stream_cfg),
      .o_const     (cell_const),
      .o_valid     (const_ok)
  );

  // BLOCK BUFFERS
  buf_state_e              buf_state_r [NUM_BUF];
  logic                    buf_killed_r[NUM_BUF];
  block_t                  buf_blk_r   [NUM_BUF];
  cell_const_t             buf_const_r [NUM_BUF];
  blk_geom_t               buf_geom_r  [NUM_BUF];
  logic        [BUF_W-1:0] alloc_ptr_r;
  logic        [BUF_W-1:0] fetch_ptr_r;
  logic        [BUF_W-1:0] seq_ptr_r;
  logic                    accept;
  logic                    geom_valid;
  logic        [BUF_W-1:0] geom_tag;
  blk_geom_t               geom;

  function automatic logic [BUF_W-1:0] buf_next(input logic [BUF_W-1:0] ptr);
    return (ptr == BUF_W'(NUM_BUF - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // A block is taken only while the constants of every enabled stream with an
  // output size are current, so the ready does not depend on the block offered. They go stale only for a
  // few hundred cycles after a bank switch that changes a stream's output size.
  logic consts_ready_r;

  always_ff @(posedge i_clk) begin
    logic all_ok;
    all_ok = 1'b1;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      all_ok = all_ok && (const_ok[n] || !i_stream_cfg[n].enable || (i_stream_cfg[n].out_w == '0)
                          || (i_stream_cfg[n].out_h == '0));
    end
    if (!i_rst_n) begin
      consts_ready_r <= 1'b0;
    end else begin
      consts_ready_r <= all_ok;
    end
  end

  assign o_blk_ready = run_r && (buf_state_r[alloc_ptr_r] == BUF_FREE) && consts_ready_r;
  assign accept      = i_blk_valid && o_blk_ready;

  kv_blk_geom #(
      .TAG_W(BUF_W)
  ) u_geom (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .i_tag  (alloc_ptr_r),
      .i_bx   (i_blk.bx),
      .i_by   (i_blk.by),
      .i_const(cell_const[i_blk.stream]),
      .i_out_w(i_stream_cfg[i_blk.stream].out_w),
      .i_out_h(i_stream_cfg[i_blk.stream].out_h),
      .o_valid(geom_valid),
      .o_tag  (geom_tag),
      .o_geom (geom)
  );

  // MESH READS
  logic              fetch_go;
  logic [TCOL_W-1:0] fetch_col_r;
  logic              mrd_valid_r;
  logic [ BUF_W-1:0] mrd_buf_r;
  logic [TCOL_W-1:0] mrd_col_r;
  logic              mrd_last_r;
  logic              ret_valid_r [MESH_RD_LAT];
  logic [ BUF_W-1:0] ret_buf_r   [MESH_RD_LAT];
  logic [TCOL_W-1:0] ret_col_r   [MESH_RD_LAT];
  logic              ret_last_r  [MESH_RD_LAT];
  logic              ret_valid;
  logic [ BUF_W-1:0] ret_buf;
  logic [TCOL_W-1:0] ret_col;
  logic              ret_last;
  logic              fetch_end;

  assign fetch_go  = buf_state_r[fetch_ptr_r] == BUF_FETCH;
  assign fetch_end = fetch_go && (fetch_col_r == buf_geom_r[fetch_ptr_r].col_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrd_valid_r <= 1'b0;
      fetch_col_r <= '0;
      fetch_ptr_r <= '0;
    end else begin
      mrd_valid_r <= fetch_go;
      if (fetch_go) begin
        fetch_col_r <= fetch_end ? '0 : fetch_col_r + 1'b1;
      end
      if (fetch_end) begin
        fetch_ptr_r <= buf_next(fetch_ptr_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mrd_buf_r    <= fetch_ptr_r;
    mrd_col_r    <= fetch_col_r;
    mrd_last_r   <= fetch_end;
    o_mrd_stream <= buf_blk_r[fetch_ptr_r].stream;
    o_mrd_col    <= buf_geom_r[fetch_ptr_r].col_first + VCOL_W'(fetch_col_r);
  end

  assign o_mrd_valid = mrd_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < MESH_RD_LAT; d++) begin
        ret_valid_r[d] <= 1'b0;
      end
    end else begin
      ret_valid_r[0] <= mrd_valid_r;
      for (int d = 1; d < MESH_RD_LAT; d++) begin
        ret_valid_r[d] <= ret_valid_r[d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ret_buf_r[0]  <= mrd_buf_r;
    ret_col_r[0]  <= mrd_col_r;
    ret_last_r[0] <= mrd_last_r;
    for (int d = 1; d < MESH_RD_LAT; d++) begin
      ret_buf_r[d]  <= ret_buf_r[d-1];
      ret_col_r[d]  <= ret_col_r[d-1];
      ret_last_r[d] <= ret_last_r[d-1];
    end
  end

  assign ret_valid = ret_valid_r[MESH_RD_LAT-1];
  assign ret_buf   = ret_buf_r[MESH_RD_LAT-1];
  assign ret_col   = ret_col_r[MESH_RD_LAT-1];
  assign ret_last  = ret_last_r[MESH_RD_LAT-1];

  // SEQUENCER
  logic                     seq_busy_r;
  logic        [ BUF_W-1:0] cur_r;
  logic        [       3:0] row_r;
  logic        [       4:0] quad_r;
  logic        [       2:0] crow_r;
  logic        [       5:0] ccol_r;
  logic        [TCOL_W-1:0] lx_col_r;
  logic        [ OFS_W-1:0] lx_ofs_r;
  logic                     ly_row_r;
  logic        [ OFS_W-1:0] ly_ofs_r;
  logic        [TCOL_W-1:0] cx_col_r;
  logic        [ OFS_W-1:0] cx_ofs_r;
  logic                     cy_row_r;
  logic        [ OFS_W-1:0] cy_ofs_r;

  block_t                   cur_blk;
  logic        [   Q_W-1:0] cur_quads;
  logic        [   R_W-1:0] cur_rows;
  logic        [ OFS_W-1:0] cur_ax_first;
  cell_const_t              cur_const;
  logic                     cur_drop;
  logic        [  QCNT_W:0] in_flight;
  logic                     credit_ok;
  logic                     issue;
  logic                     quad_end;
  logic                     ccol_end;
  logic                     block_end;
  logic                     head_ready;
  logic                     head_killed;
  logic                     start;

  assign cur_blk = buf_blk_r[cur_r];
  assign cur_quads = buf_geom_r[cur_r].quads;
  assign cur_rows = buf_geom_r[cur_r].rows;
  assign cur_ax_first = buf_geom_r[cur_r].ax_first;
  assign cur_const = buf_const_r[cur_r];
  assign cur_drop = i_stream_drop[cur_blk.stream];
  assign issue = seq_busy_r && credit_ok && !cur_drop;
  assign quad_end = 6'(quad_r) == cur_quads - 1'b1;
  assign ccol_end = 7'(ccol_r) == {cur_quads, 1'b0} - 1'b1;
  assign block_end = quad_end && (5'(row_r) == cur_rows - 1'b1);
  assign head_ready = buf_state_r[seq_ptr_r] == BUF_READY;
  assign head_killed = buf_killed_r[seq_ptr_r] || i_stream_drop[buf_blk_r[seq_ptr_r].stream];
  assign start = head_ready && !head_killed && (!seq_busy_r || (issue && block_end) || cur_drop);

  function automatic logic [OFS_W:0] ofs_step(input logic [OFS_W-1:0] ofs, input logic [3:0] step,
                                              input logic [CELL_W-1:0] size);
    logic [OFS_W:0] sum;
    sum = (OFS_W + 1)'(ofs) + (OFS_W + 1)'(step);
    if (sum >= (OFS_W + 1)'(size)) begin
      return {1'b1, OFS_W'(sum - (OFS_W + 1)'(size))};
    end
    return {1'b0, OFS_W'(sum)};
  endfunction

  logic [OFS_W:0] lx_next;
  logic [OFS_W:0] ly_next;
  logic [OFS_W:0] cx_next;
  logic [OFS_W:0] cy_next;

  assign lx_next = ofs_step(lx_ofs_r, 4'd4, cur_const.cell_w);
  assign ly_next = ofs_step(ly_ofs_r, 4'd1, cur_const.cell_h);
  assign cx_next = ofs_step(cx_ofs_r, 4'd2, cur_const.cell_w);
  assign cy_next = ofs_step(cy_ofs_r, 4'd2, cur_const.cell_h);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_busy_r <= 1'b0;
      seq_ptr_r  <= '0;
      cur_r      <= '0;
      row_r      <= '0;
      quad_r     <= '0;
      crow_r     <= '0;
      ccol_r     <= '0;
      lx_col_r   <= '0;
      lx_ofs_r   <= '0;
      ly_row_r   <= 1'b0;
      ly_ofs_r   <= '0;
      cx_col_r   <= '0;
      cx_ofs_r   <= '0;
      cy_row_r   <= 1'b0;
      cy_ofs_r   <= '0;
    end else begin
      if (start) begin
        seq_busy_r <= 1'b1;
        seq_ptr_r  <= buf_next(seq_ptr_r);
        cur_r      <= seq_ptr_r;
        row_r      <= '0;
        quad_r     <= '0;
        crow_r     <= '0;
        ccol_r     <= '0;
        lx_col_r   <= '0;
        lx_ofs_r   <= buf_geom_r[seq_ptr_r].ax_first;
        ly_row_r   <= 1'b0;
        ly_ofs_r   <= buf_geom_r[seq_ptr_r].ay_first;
        cx_col_r   <= '0;
        cx_ofs_r   <= buf_geom_r[seq_ptr_r].ax_first;
        cy_row_r   <= 1'b0;
        cy_ofs_r   <= buf_geom_r[seq_ptr_r].ay_first;
      end else if (head_ready && head_killed && !seq_busy_r) begin
        seq_ptr_r <= buf_next(seq_ptr_r);
      end else if (cur_drop || (issue && block_end)) begin
        seq_busy_r <= 1'b0;
      end else if (issue) begin
        if (quad_end) begin
          quad_r   <= '0;
          row_r    <= row_r + 1'b1;
          lx_col_r <= '0;
          lx_ofs_r <= cur_ax_first;
          ly_ofs_r <= ly_next[OFS_W-1:0];
          if (ly_next[OFS_W]) begin
            ly_row_r <= 1'b1;
          end
        end else begin
          quad_r   <= quad_r + 1'b1;
          lx_ofs_r <= lx_next[OFS_W-1:0];
          lx_col_r <= lx_col_r + TCOL_W'(lx_next[OFS_W]);
        end
        if (ccol_end) begin
          ccol_r   <= '0;
          crow_r   <= crow_r + 1'b1;
          cx_col_r <= '0;
          cx_ofs_r <= cur_ax_first;
          cy_ofs_r <= cy_next[OFS_W-1:0];
          if (cy_next[OFS_W]) begin
            cy_row_r <= 1'b1;
          end
        end else begin
          ccol_r   <= ccol_r + 1'b1;
          cx_ofs_r <= cx_next[OFS_W-1:0];
          cx_col_r <= cx_col_r + TCOL_W'(cx_next[OFS_W]);
        end
      end
    end
  end

  // BUFFER STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      for (int b = 0; b < NUM_BUF; b++) begin
        buf_state_r[b]  <= BUF_FREE;
        buf_killed_r[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < NUM_BUF; b++) begin
        if ((buf_state_r[b] != BUF_FREE) && i_stream_drop[buf_blk_r[b].stream]) begin
          buf_killed_r[b] <= 1'b1;
        end
      end
      if (accept) begin
        alloc_ptr_r               <= buf_next(alloc_ptr_r);
        buf_state_r[alloc_ptr_r]  <= BUF_SETUP;
        buf_killed_r[alloc_ptr_r] <= i_stream_drop[i_blk.stream];
      end
      if (geom_valid) begin
        buf_state_r[geom_tag] <= BUF_FETCH;
      end
      if (fetch_end) begin
        buf_state_r[fetch_ptr_r] <= BUF_WAIT;
      end
      if (ret_valid && ret_last) begin
        buf_state_r[ret_buf] <= BUF_READY;
      end
      if ((issue && block_end) || (seq_busy_r && cur_drop)) begin
        buf_state_r[cur_r] <= BUF_FREE;
      end
      if (head_ready && head_killed && !start && !seq_busy_r) begin
        buf_state_r[seq_ptr_r] <= BUF_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      buf_blk_r[alloc_ptr_r]   <= i_blk;
      buf_const_r[alloc_ptr_r] <= cell_const[i_blk.stream];
    end
    if (geom_valid) begin
      buf_geom_r[geom_tag] <= geom;
    end
  end

  // VERTEX STORE
  // Every beat reads ten vertices at once, so each buffer is a flop array that
  // holds one block's columns rather than a RAM.
  vertex_t col_read[NUM_BUF][NUM_COLS][2];

  for (genvar b = 0; b < NUM_BUF; b++) begin : g_buf
    vertex_t vtx_r[BLK_COLS][BLK_VROWS];

    always_ff @(posedge i_clk) begin
      if (ret_valid && (ret_buf == BUF_W'(b))) begin
        for (int s = 0; s < BLK_VROWS; s++) begin
          vtx_r[ret_col][s] <= i_mrd_data[2'(buf_geom_r[b].row_first+VROW_W'(s))];
        end
      end
    end

    always_comb begin
      for (int d = 0; d < NUM_COLS; d++) begin
        logic [TCOL_W-1:0] col;
        logic              row;
        if (d < 3) begin
          col = lx_col_r + TCOL_W'(d);
          row = ly_row_r;
        end else begin
          col = cx_col_r + TCOL_W'(d - 3);
          row = cy_row_r;
        end
        if (col > TCOL_W'(BLK_COLS - 1)) begin
          col = TCOL_W'(BLK_COLS - 1);
        end
        col_read[b][d][0] = vtx_r[col][2'(row)];
        col_read[b][d][1] = vtx_r[col][2'(row)+2'd1];
      end
    end
  end

  // STAGE 1: VERTICES AND OFFSETS
  logic                     p1_valid_r;
  beat_meta_t               p1_meta_r;
  vertex_t                  p1_vtx_r    [NUM_COLS] [2];
  logic       [  OFS_W-1:0] p1_xofs_r   [ NUM_PIX];
  logic       [  SEL_W-1:0] p1_sel_r    [ NUM_PIX];
  logic       [  OFS_W-1:0] p1_ly_ofs_r;
  logic       [  OFS_W-1:0] p1_cy_ofs_r;
  logic       [RECIP_W-1:0] p1_rx_r;
  logic       [RECIP_W-1:0] p1_ry_r;
  beat_meta_t               meta;

  assign meta.stream     = cur_blk.stream;
  assign meta.seq        = cur_blk.seq;
  assign meta.bx         = cur_blk.bx;
  assign meta.by         = cur_blk.by;
  assign meta.row        = row_r;
  assign meta.quad       = quad_r;
  assign meta.crow       = crow_r;
  assign meta.ccol       = ccol_r;
  assign meta.row_last   = quad_end;
  assign meta.crow_last  = ccol_end;
  assign meta.block_last = block_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_meta_r   <= meta;
    p1_ly_ofs_r <= ly_ofs_r;
    p1_cy_ofs_r <= cy_ofs_r;
    p1_rx_r     <= cur_const.recip_x;
    p1_ry_r     <= cur_const.recip_y;
    for (int d = 0; d < NUM_COLS; d++) begin
      p1_vtx_r[d][0] <= col_read[cur_r][d][0];
      p1_vtx_r[d][1] <= col_read[cur_r][d][1];
    end
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      logic [OFS_W:0] lane;
      lane = ofs_step(lx_ofs_r, 4'(k), cur_const.cell_w);
      p1_xofs_r[k] <= lane[OFS_W-1:0];
      p1_sel_r[k]  <= SEL_W'(lane[OFS_W]);
    end
    p1_xofs_r[CHROMA] <= cx_ofs_r;
    p1_sel_r[CHROMA]  <= SEL_W'(3);
  end

  // STAGE 2: WEIGHTS AND VERTICAL DIFFERENCES
  logic                       p2_valid_r;
  beat_meta_t                 p2_meta_r;
  logic signed [ COORD_W-1:0] p2_base_r  [NUM_COLS] [2];
  logic signed [   COORD_W:0] p2_diff_r  [NUM_COLS] [2];
  logic        [WEIGHT_W-1:0] p2_wy_r    [NUM_COLS];
  logic        [WEIGHT_W-1:0] p2_wx_r    [ NUM_PIX];
  logic        [   SEL_W-1:0] p2_sel_r   [ NUM_PIX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r && !i_stream_drop[p1_meta_r.stream];
    end
  end

  always_ff @(posedge i_clk) begin
    p2_meta_r <= p1_meta_r;
    for (int d = 0; d < NUM_COLS; d++) begin
      p2_base_r[d][0] <= p1_vtx_r[d][0].x;
      p2_base_r[d][1] <= p1_vtx_r[d][0].y;
      p2_diff_r[d][0] <= lerp_diff(p1_vtx_r[d][0].x, p1_vtx_r[d][1].x);
      p2_diff_r[d][1] <= lerp_diff(p1_vtx_r[d][0].y, p1_vtx_r[d][1].y);
      p2_wy_r[d]      <= (d < 3) ? weight(p1_ly_ofs_r, p1_ry_r) : weight_half(p1_cy_ofs_r, p1_ry_r);
    end
    for (int p = 0; p < NUM_PIX; p++) begin
      p2_wx_r[p]  <= weight(p1_xofs_r[p], p1_rx_r);
      p2_sel_r[p] <= p1_sel_r[p];
    end
  end

  // STAGE 3: VERTICAL PRODUCTS
  logic                       p3_valid_r;
  beat_meta_t                 p3_meta_r;
  logic signed [ COORD_W-1:0] p3_base_r  [NUM_COLS] [2];
  lerp_prod_t                 p3_scaled_r[NUM_COLS] [2];
  logic        [WEIGHT_W-1:0] p3_wx_r    [ NUM_PIX];
  logic        [   SEL_W-1:0] p3_sel_r   [ NUM_PIX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r && !i_stream_drop[p2_meta_r.stream];
    end
  end

  always_ff @(posedge i_clk) begin
    p3_meta_r <= p2_meta_r;
    p3_base_r <= p2_base_r;
    p3_wx_r   <= p2_wx_r;
    p3_sel_r  <= p2_sel_r;
    for (int d = 0; d < NUM_COLS; d++) begin
      for (int c = 0; c < 2; c++) begin
        p3_scaled_r[d][c] <= lerp_scale(p2_diff_r[d][c], p2_wy_r[d]);
      end
    end
  end

  // STAGE 4: COLUMN VALUES
  logic                       p4_valid_r;
  beat_meta_t                 p4_meta_r;
  logic signed [  LERP_W-1:0] p4_col_r   [NUM_COLS] [2];
  logic        [WEIGHT_W-1:0] p4_wx_r    [ NUM_PIX];
  logic        [   SEL_W-1:0] p4_sel_r   [ NUM_PIX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_valid_r <= 1'b0;
    end else begin
      p4_valid_r <= p3_valid_r && !i_stream_drop[p3_meta_r.stream];
    end
  end

  always_ff @(posedge i_clk) begin
    p4_meta_r <= p3_meta_r;
    p4_wx_r   <= p3_wx_r;
    p4_sel_r  <= p3_sel_r;
    for (int d = 0; d < NUM_COLS; d++) begin
      for (int c = 0; c < 2; c++) begin
        p4_col_r[d][c] <= lerp_base(p3_base_r[d][c], p3_scaled_r[d][c]);
      end
    end
  end

  // STAGE 5: HORIZONTAL DIFFERENCES
  logic                       p5_valid_r;
  beat_meta_t                 p5_meta_r;
  logic signed [  LERP_W-1:0] p5_left_r  [NUM_PIX] [2];
  logic signed [    LERP_W:0] p5_diff_r  [NUM_PIX] [2];
  logic        [WEIGHT_W-1:0] p5_wx_r    [NUM_PIX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p5_valid_r <= 1'b0;
    end else begin
      p5_valid_r <= p4_valid_r && !i_stream_drop[p4_meta_r.stream];
    end
  end

  always_ff @(posedge i_clk) begin
    p5_meta_r <= p4_meta_r;
    p5_wx_r   <= p4_wx_r;
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [LERP_W-1:0] left;
        logic signed [LERP_W-1:0] right;
        left  = p4_col_r[p4_sel_r[p]][c];
        right = p4_col_r[p4_sel_r[p]+1'b1][c];
        p5_left_r[p][c] <= left;
        p5_diff_r[p][c] <= (LERP_W + 1)'(right) - (LERP_W + 1)'(left);
      end
    end
  end

  // STAGE 6: HORIZONTAL PRODUCTS
  logic                     p6_valid_r;
  beat_meta_t               p6_meta_r;
  logic signed [LERP_W-1:0] p6_left_r  [NUM_PIX][2];
  pixel_prod_t              p6_scaled_r[NUM_PIX][2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p6_valid_r <= 1'b0;
    end else begin
      p6_valid_r <= p5_valid_r && !i_stream_drop[p5_meta_r.stream];
    end
  end

  always_ff @(posedge i_clk) begin
    p6_meta_r <= p5_meta_r;
    p6_left_r <= p5_left_r;
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int c = 0; c < 2; c++) begin
        p6_scaled_r[p][c] <= pixel_scale(p5_diff_r[p][c], p5_wx_r[p]);
      end
    end
  end

  // STAGE 7: ROUNDED COORDINATES
  logic       p7_valid_r;
  beat_meta_t p7_meta_r;
  vertex_t    p7_pix_r   [NUM_PIX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p7_valid_r <= 1'b0;
    end else begin
      p7_valid_r <= p6_valid_r && !i_stream_drop[p6_meta_r.stream];
    end
  end

  always_ff @(posedge i_clk) begin
    p7_meta_r <= p6_meta_r;
    for (int p = 0; p < NUM_PIX; p++) begin
      p7_pix_r[p].x <= pixel_round(p6_left_r[p][0], p6_scaled_r[p][0]);
      p7_pix_r[p].y <= pixel_round(p6_left_r[p][1], p6_scaled_r[p][1]);
    end
  end

  // OUTPUT QUEUE
  // The sequencer issues only while the queue has room for every beat in the
  // pipeline, so the pipeline never stalls and backpressure stops at issue.
  coord_beat_t              queue_r     [QUEUE_DEPTH];
  logic                     queue_live_r[QUEUE_DEPTH];
  logic        [QPTR_W-1:0] head_r;
  logic        [QPTR_W-1:0] tail_r;
  logic        [QCNT_W-1:0] count_r;
  coord_beat_t              push_beat;
  logic                     push;
  logic                     head_live;
  logic                     pop;
  logic        [       2:0] pipe_busy;

  function automatic logic [QPTR_W-1:0] queue_next(input logic [QPTR_W-1:0] ptr);
    return (ptr == QPTR_W'(QUEUE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    push_beat.stream     = p7_meta_r.stream;
    push_beat.seq        = p7_meta_r.seq;
    push_beat.bx         = p7_meta_r.bx;
    push_beat.by         = p7_meta_r.by;
    push_beat.row        = p7_meta_r.row;
    push_beat.quad       = p7_meta_r.quad;
    push_beat.crow       = p7_meta_r.crow;
    push_beat.ccol       = p7_meta_r.ccol;
    push_beat.row_last   = p7_meta_r.row_last;
    push_beat.crow_last  = p7_meta_r.crow_last;
    push_beat.block_last = p7_meta_r.block_last;
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      push_beat.luma[k] = p7_pix_r[k];
    end
    push_beat.chroma = to_chroma(p7_pix_r[CHROMA]);
  end

  assign push = p7_valid_r && !i_stream_drop[p7_meta_r.stream];
  assign head_live    = (count_r != '0) && queue_live_r[head_r] && !i_stream_drop[queue_r[head_r].stream];
  assign o_beat_valid = head_live;
  assign o_beat = queue_r[head_r];
  assign pop = (count_r != '0) && (!head_live || i_beat_ready);

  assign pipe_busy = 3'(p1_valid_r) + 3'(p2_valid_r) + 3'(p3_valid_r) + 3'(p4_valid_r)
                   + 3'(p5_valid_r) + 3'(p6_valid_r) + 3'(p7_valid_r);
  assign in_flight = (QCNT_W + 1)'(pipe_busy) + (QCNT_W + 1)'(count_r);
  assign credit_ok = in_flight < (QCNT_W + 1)'(QUEUE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        queue_live_r[e] <= 1'b0;
      end
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (i_stream_drop[queue_r[e].stream]) begin
          queue_live_r[e] <= 1'b0;
        end
      end
      if (push) begin
        queue_live_r[tail_r] <= 1'b1;
        tail_r               <= queue_next(tail_r);
      end
      if (pop) begin
        head_r <= queue_next(head_r);
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[tail_r] <= push_beat;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> (count_r < QCNT_W'(QUEUE_DEPTH)) || pop);
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && !i_beat_ready |=> $stable(
      o_beat
  ) || i_stream_drop[$past(
      o_beat.stream
  )]);
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && !i_beat_ready |=> o_beat_valid || i_stream_drop[$past(
      o_beat.stream
  )]);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> buf_state_r[alloc_ptr_r] == BUF_FREE);
  a_lane_cols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> lx_col_r + TCOL_W'(1) <= buf_geom_r[cur_r].col_last);
  a_no_reset_ready :
  assert property (@(posedge i_clk) !run_r |-> !o_blk_ready && !o_beat_valid);
`endif

endmodule
