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

  // A fourth buffer lets a full block fetch its columns while two short blocks ahead of it are
  // sent, and keeps every buffer index in range.
  localparam int NUM_BUF = 4;
  localparam int BUF_W = $clog2(NUM_BUF);
  localparam int NUM_COLS = 5;  // three luma columns, two chroma columns
  localparam int NUM_PIX = PIX_PER_CLK + 1;  // four luma lanes, one chroma pair
  localparam int CHROMA = PIX_PER_CLK;
  localparam int QUEUE_DEPTH = 10;
  localparam int QPTR_W = 4;
  localparam int QCNT_W = 4;
  localparam int SEL_W = 2;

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

  // BLOCK REGISTER
  // The block port drives flops only. Its constants are selected and its geometry starts in the
  // next cycle, because the stream select fans out over every constant and size.
  logic               in_valid_r;
  logic   [BUF_W-1:0] in_tag_r;
  block_t             in_blk_r;
  logic               in_killed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_tag_r    <= alloc_ptr_r;
      in_blk_r    <= i_blk;
      in_killed_r <= i_stream_drop[i_blk.stream];
    end
  end

  kv_blk_geom #(
      .TAG_W(BUF_W)
  ) u_geom (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_tag  (in_tag_r),
      .i_bx   (in_blk_r.bx),
      .i_by   (in_blk_r.by),
      .i_const(cell_const[in_blk_r.stream]),
      .i_out_w(i_stream_cfg[in_blk_r.stream].out_w),
      .i_out_h(i_stream_cfg[in_blk_r.stream].out_h),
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
        alloc_ptr_r              <= buf_next(alloc_ptr_r);
        buf_state_r[alloc_ptr_r] <= BUF_SETUP;
      end
      // The buffer's block is written only now, so the drop check above read a stale stream.
      if (in_valid_r) begin
        buf_killed_r[in_tag_r] <= in_killed_r || i_stream_drop[in_blk_r.stream];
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
    if (in_valid_r) begin
      buf_blk_r[in_tag_r]   <= in_blk_r;
      buf_const_r[in_tag_r] <= cell_const[in_blk_r.stream];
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

  // STAGES 2 TO 8 AND OUTPUT QUEUE
  // The sequencer issues only while the queue has room for every beat in the pipeline, so the
  // pipeline never stalls and backpressure stops at issue.
  logic [QCNT_W:0] lerp_in_flight;

  kv_coord_lerp #(
      .NUM_COLS   (NUM_COLS),
      .NUM_PIX    (NUM_PIX),
      .SEL_W      (SEL_W),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .QPTR_W     (QPTR_W),
      .QCNT_W     (QCNT_W)
  ) u_lerp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stream_drop(i_stream_drop),
      .i_valid      (p1_valid_r),
      .i_meta       (p1_meta_r),
      .i_vtx        (p1_vtx_r),
      .i_xofs       (p1_xofs_r),
      .i_sel        (p1_sel_r),
      .i_ly_ofs     (p1_ly_ofs_r),
      .i_cy_ofs     (p1_cy_ofs_r),
      .i_recip_x    (p1_rx_r),
      .i_recip_y    (p1_ry_r),
      .o_beat_valid (o_beat_valid),
      .i_beat_ready (i_beat_ready),
      .o_beat       (o_beat),
      .o_in_flight  (lerp_in_flight)
  );

  assign in_flight = (QCNT_W + 1)'(p1_valid_r) + lerp_in_flight;
  assign credit_ok = in_flight < (QCNT_W + 1)'(QUEUE_DEPTH);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> buf_state_r[alloc_ptr_r] == BUF_FREE);
  a_lane_cols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> lx_col_r + TCOL_W'(1) <= buf_geom_r[cur_r].col_last);
  // The reset is synchronous, so the check starts after a reset edge rather than from the random
  // start state.
  a_no_reset_ready :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_blk_ready && !o_beat_valid);
`endif

endmodule
