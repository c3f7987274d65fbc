// Bilinear interpolation stages of the coordinate unit and its output queue.
module kv_coord_lerp
  import kv_pkg::*;
  import kv_plan_pkg::*;
#(
    parameter int NUM_COLS    = 5,
    parameter int NUM_PIX     = PIX_PER_CLK + 1,
    parameter int SEL_W       = 2,
    parameter int QUEUE_DEPTH = 10,
    parameter int QPTR_W      = 4,
    parameter int QCNT_W      = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stream_drop[NUM_STREAMS],

    // stage 1 registers
    input logic                     i_valid,
    input beat_meta_t               i_meta,
    input vertex_t                  i_vtx    [NUM_COLS][2],
    input logic       [  OFS_W-1:0] i_xofs   [ NUM_PIX],
    input logic       [  SEL_W-1:0] i_sel    [ NUM_PIX],
    input logic       [  OFS_W-1:0] i_ly_ofs,
    input logic       [  OFS_W-1:0] i_cy_ofs,
    input logic       [RECIP_W-1:0] i_recip_x,
    input logic       [RECIP_W-1:0] i_recip_y,

    // beats
    output logic                   o_beat_valid,
    input  logic                   i_beat_ready,
    output coord_beat_t            o_beat,
    output logic        [QCNT_W:0] o_in_flight    // stages 2 to 7 and the queue
);

  localparam int CHROMA = PIX_PER_CLK;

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
      p2_valid_r <= i_valid && !i_stream_drop[i_meta.stream];
    end
  end

  always_ff @(posedge i_clk) begin
    p2_meta_r <= i_meta;
    for (int d = 0; d < NUM_COLS; d++) begin
      p2_base_r[d][0] <= i_vtx[d][0].x;
      p2_base_r[d][1] <= i_vtx[d][0].y;
      p2_diff_r[d][0] <= lerp_diff(i_vtx[d][0].x, i_vtx[d][1].x);
      p2_diff_r[d][1] <= lerp_diff(i_vtx[d][0].y, i_vtx[d][1].y);
      p2_wy_r[d]      <= (d < 3) ? weight(i_ly_ofs, i_recip_y) : weight_half(i_cy_ofs, i_recip_y);
    end
    for (int p = 0; p < NUM_PIX; p++) begin
      p2_wx_r[p]  <= weight(i_xofs[p], i_recip_x);
      p2_sel_r[p] <= i_sel[p];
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

  // left and right column of each cell, so that every select stays inside its array
  logic signed [LERP_W-1:0] p4_left [NUM_COLS-1][2];
  logic signed [LERP_W-1:0] p4_right[NUM_COLS-1][2];

  always_comb begin
    for (int d = 0; d < NUM_COLS - 1; d++) begin
      p4_left[d]  = p4_col_r[d];
      p4_right[d] = p4_col_r[d+1];
    end
  end

  always_ff @(posedge i_clk) begin
    p5_meta_r <= p4_meta_r;
    p5_wx_r   <= p4_wx_r;
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [LERP_W-1:0] left;
        logic signed [LERP_W-1:0] right;
        left  = p4_left[p4_sel_r[p]][c];
        right = p4_right[p4_sel_r[p]][c];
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
  coord_beat_t                   queue_r                              [QUEUE_DEPTH];
  logic                          queue_live_r                         [QUEUE_DEPTH];
  logic        [QUEUE_DEPTH-1:0] head_sel_r;  // read pointer, one-hot
  coord_beat_t                   head_beat;
  logic                          head_flag;
  logic        [     QPTR_W-1:0] tail_r;
  logic        [     QCNT_W-1:0] count_r;
  coord_beat_t                   push_beat;
  logic                          push;
  logic                          head_live;
  logic                          pop;
  logic        [            2:0] pipe_busy;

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
  // head select as an and-or of the one-hot pointer
  always_comb begin
    head_beat = '0;
    head_flag = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      head_beat = head_beat | (queue_r[e] & {$bits(coord_beat_t) {head_sel_r[e]}});
      head_flag = head_flag | (queue_live_r[e] & head_sel_r[e]);
    end
  end

  assign head_live = (count_r != '0) && head_flag && !i_stream_drop[head_beat.stream];
  assign o_beat_valid = head_live;
  assign o_beat = head_beat;
  assign pop = (count_r != '0) && (!head_live || i_beat_ready);

  assign pipe_busy = 3'(p2_valid_r) + 3'(p3_valid_r) + 3'(p4_valid_r)
                   + 3'(p5_valid_r) + 3'(p6_valid_r) + 3'(p7_valid_r);
  assign o_in_flight = (QCNT_W + 1)'(pipe_busy) + (QCNT_W + 1)'(count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_sel_r <= QUEUE_DEPTH'(1);
      tail_r <= '0;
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
        head_sel_r <= {head_sel_r[QUEUE_DEPTH-2:0], head_sel_r[QUEUE_DEPTH-1]};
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
`endif

endmodule
