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
    output logic        [QCNT_W:0] o_in_flight    // stages 2 to 8 and the queue
);

  localparam int CHROMA = PIX_PER_CLK;

  // PARTIAL PRODUCTS
  // Each weight product is formed as four partial products, on the low and high parts of the
  // difference and of the weight, and the next stage adds them with the base. This keeps every
  // carry chain of the product stage short enough for the clock.
  localparam int WLO_W = WEIGHT_SPLIT;
  localparam int WHI_W = WEIGHT_W - WEIGHT_SPLIT;
  localparam int VLO_W = 12;  // low part of a vertical difference
  localparam int VHI_W = COORD_W + 1 - VLO_W;
  localparam int HLO_W = 20;  // low part of a horizontal difference
  localparam int HHI_W = LERP_W + 1 - HLO_W;

  typedef struct packed {
    logic [VLO_W+WLO_W-1:0]      ll;
    logic [VLO_W+WHI_W-1:0]      lh;
    logic signed [VHI_W+WLO_W:0] hl;
    logic signed [VHI_W+WHI_W:0] hh;
  } vert_part_t;

  typedef struct packed {
    logic [HLO_W+WLO_W-1:0]      ll;
    logic [HLO_W+WHI_W-1:0]      lh;
    logic signed [HHI_W+WLO_W:0] hl;
    logic signed [HHI_W+WHI_W:0] hh;
  } horz_part_t;

  // the low part of a horizontal difference is multiplied in two halves
  localparam int HQ_W = HLO_W / 2;

  typedef struct packed {
    logic [HQ_W+WLO_W-1:0] ll0;
    logic [HQ_W+WLO_W-1:0] ll1;
    logic [HQ_W+WHI_W-1:0] lh0;
    logic [HQ_W+WHI_W-1:0] lh1;
  } horz_low_t;

  function automatic vert_part_t vert_parts(input logic signed [COORD_W:0] diff,
                                            input logic [WEIGHT_W-1:0] w);
    vert_part_t              parts;
    logic        [VLO_W-1:0] d_lo;
    logic signed [VHI_W-1:0] d_hi;
    logic signed [  WLO_W:0] w_lo;
    logic signed [  WHI_W:0] w_hi;
    d_lo     = diff[VLO_W-1:0];
    d_hi     = diff[COORD_W:VLO_W];
    w_lo     = {1'b0, w[WLO_W-1:0]};
    w_hi     = {1'b0, w[WEIGHT_W-1:WLO_W]};
    parts.ll = d_lo * w[WLO_W-1:0];
    parts.lh = d_lo * w[WEIGHT_W-1:WLO_W];
    parts.hl = d_hi * w_lo;
    parts.hh = d_hi * w_hi;
    return parts;
  endfunction

  // base * 4096 + diff * w, as the sum of the base and the four partial products
  function automatic logic signed [LERP_W-1:0] vert_sum(input logic signed [COORD_W-1:0] base,
                                                        input vert_part_t parts);
    return (LERP_W'(base) <<< 12) + (LERP_W'(parts.hh) <<< (VLO_W + WLO_W))
         + (LERP_W'(parts.hl) <<< VLO_W) + (LERP_W'(parts.lh) << WLO_W) + LERP_W'(parts.ll);
  endfunction

  // The horizontal products take two stages, the low part of the difference first, so that each
  // weight register drives half the partial product bits.
  function automatic horz_low_t horz_low(input logic [HLO_W-1:0] d_lo,
                                         input logic [WEIGHT_W-1:0] w);
    horz_low_t parts;
    parts.ll0 = d_lo[HQ_W-1:0] * w[WLO_W-1:0];
    parts.ll1 = d_lo[HLO_W-1:HQ_W] * w[WLO_W-1:0];
    parts.lh0 = d_lo[HQ_W-1:0] * w[WEIGHT_W-1:WLO_W];
    parts.lh1 = d_lo[HLO_W-1:HQ_W] * w[WEIGHT_W-1:WLO_W];
    return parts;
  endfunction

  function automatic horz_part_t horz_high(
      input horz_low_t low, input logic signed [HHI_W-1:0] d_hi, input logic [WEIGHT_W-1:0] w);
    horz_part_t            parts;
    logic signed [WLO_W:0] w_lo;
    logic signed [WHI_W:0] w_hi;
    w_lo     = {1'b0, w[WLO_W-1:0]};
    w_hi     = {1'b0, w[WEIGHT_W-1:WLO_W]};
    parts.ll = (HLO_W + WLO_W)'(low.ll0) + ((HLO_W + WLO_W)'(low.ll1) << HQ_W);
    parts.lh = (HLO_W + WHI_W)'(low.lh0) + ((HLO_W + WHI_W)'(low.lh1) << HQ_W);
    parts.hl = d_hi * w_lo;
    parts.hh = d_hi * w_hi;
    return parts;
  endfunction

  // (base * 4096 + diff * w) / 2^24, rounded to nearest
  function automatic logic signed [COORD_W-1:0] horz_round(input logic signed [LERP_W-1:0] base,
                                                           input horz_part_t parts);
    logic signed [SUM_W-1:0] sum;
    sum = (SUM_W'(base) <<< 12) + (SUM_W'(parts.hh) <<< (HLO_W + WLO_W))
        + (SUM_W'(parts.hl) <<< HLO_W) + (SUM_W'(parts.lh) << WLO_W) + SUM_W'(parts.ll)
        + SUM_W'(1 << 23);
    return COORD_W'(sum >>> 24);
  endfunction

  // STAGE 2: WEIGHTS AND VERTICAL DIFFERENCES
  logic                       p2_valid_r;
  beat_meta_t                 p2_meta_r;
  logic signed [ COORD_W-1:0] p2_base_r  [NUM_COLS] [2];
  logic signed [   COORD_W:0] p2_diff_r  [NUM_COLS] [2];
  // A weight drives every partial product bit of its column, so each coordinate has its own copy.
  (* keep *)logic        [WEIGHT_W-1:0] p2_wy_r    [NUM_COLS] [2];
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
      for (int c = 0; c < 2; c++) begin
        p2_wy_r[d][c] <= (d < 3) ? weight(i_ly_ofs, i_recip_y) : weight_half(i_cy_ofs, i_recip_y);
      end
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
  vert_part_t                 p3_scaled_r[NUM_COLS] [2];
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
        p3_scaled_r[d][c] <= vert_parts(p2_diff_r[d][c], p2_wy_r[d][c]);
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
        p4_col_r[d][c] <= vert_sum(p3_base_r[d][c], p3_scaled_r[d][c]);
      end
    end
  end

  // STAGE 5: HORIZONTAL DIFFERENCES, LOW PART
  // Only the low part of the difference is formed here, with its borrow. The high part is formed
  // in the next stage, which is the first to need it, so no stage holds a full-width subtract.
  logic                           p5_valid_r;
  beat_meta_t                     p5_meta_r;
  logic signed [      LERP_W-1:0] p5_left_r    [NUM_PIX][2];
  logic        [LERP_W-HLO_W-1:0] p5_right_hi_r[NUM_PIX][2];
  logic        [       HLO_W-1:0] p5_dlo_r     [NUM_PIX][2];
  logic                           p5_borrow_r  [NUM_PIX][2];
  // A weight drives every partial product bit of its pixel, so each coordinate has its own copy.
  (* keep *)logic        [    WEIGHT_W-1:0] p5_wx_r      [NUM_PIX][2];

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
    for (int p = 0; p < NUM_PIX; p++) begin
      p5_wx_r[p][0] <= p4_wx_r[p];
      p5_wx_r[p][1] <= p4_wx_r[p];
    end
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [LERP_W-1:0] left;
        logic signed [LERP_W-1:0] right;
        logic        [   HLO_W:0] low;
        left  = p4_left[p4_sel_r[p]][c];
        right = p4_right[p4_sel_r[p]][c];
        low   = {1'b0, right[HLO_W-1:0]} - {1'b0, left[HLO_W-1:0]};
        p5_left_r[p][c]     <= left;
        p5_right_hi_r[p][c] <= right[LERP_W-1:HLO_W];
        p5_dlo_r[p][c]      <= low[HLO_W-1:0];
        p5_borrow_r[p][c]   <= low[HLO_W];
      end
    end
  end

  // STAGE 6: HORIZONTAL PRODUCTS, LOW PART
  logic                       p6_valid_r;
  beat_meta_t                 p6_meta_r;
  logic signed [  LERP_W-1:0] p6_left_r  [NUM_PIX][2];
  logic signed [   HHI_W-1:0] p6_dhi_r   [NUM_PIX][2];
  (* keep *)logic        [WEIGHT_W-1:0] p6_wx_r    [NUM_PIX][2];
  horz_low_t                  p6_scaled_r[NUM_PIX][2];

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
    p6_wx_r   <= p5_wx_r;
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [LERP_W-HLO_W-1:0] right_hi;
        logic signed [LERP_W-HLO_W-1:0] left_hi;
        right_hi = p5_right_hi_r[p][c];
        left_hi  = p5_left_r[p][c][LERP_W-1:HLO_W];
        p6_dhi_r[p][c]    <= HHI_W'(right_hi) - HHI_W'(left_hi) - HHI_W'(p5_borrow_r[p][c]);
        p6_scaled_r[p][c] <= horz_low(p5_dlo_r[p][c], p5_wx_r[p][c]);
      end
    end
  end

  // STAGE 7: HORIZONTAL PRODUCTS, HIGH PART
  logic                     p7_valid_r;
  beat_meta_t               p7_meta_r;
  logic signed [LERP_W-1:0] p7_left_r  [NUM_PIX][2];
  horz_part_t               p7_scaled_r[NUM_PIX][2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p7_valid_r <= 1'b0;
    end else begin
      p7_valid_r <= p6_valid_r && !i_stream_drop[p6_meta_r.stream];
    end
  end

  always_ff @(posedge i_clk) begin
    p7_meta_r <= p6_meta_r;
    p7_left_r <= p6_left_r;
    for (int p = 0; p < NUM_PIX; p++) begin
      for (int c = 0; c < 2; c++) begin
        p7_scaled_r[p][c] <= horz_high(p6_scaled_r[p][c], p6_dhi_r[p][c], p6_wx_r[p][c]);
      end
    end
  end

  // STAGE 8: ROUNDED COORDINATES
  logic       p8_valid_r;
  beat_meta_t p8_meta_r;
  vertex_t    p8_pix_r   [NUM_PIX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p8_valid_r <= 1'b0;
    end else begin
      p8_valid_r <= p7_valid_r && !i_stream_drop[p7_meta_r.stream];
    end
  end

  always_ff @(posedge i_clk) begin
    p8_meta_r <= p7_meta_r;
    for (int p = 0; p < NUM_PIX; p++) begin
      p8_pix_r[p].x <= horz_round(p7_left_r[p][0], p7_scaled_r[p][0]);
      p8_pix_r[p].y <= horz_round(p7_left_r[p][1], p7_scaled_r[p][1]);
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
    push_beat.stream     = p8_meta_r.stream;
    push_beat.seq        = p8_meta_r.seq;
    push_beat.bx         = p8_meta_r.bx;
    push_beat.by         = p8_meta_r.by;
    push_beat.row        = p8_meta_r.row;
    push_beat.quad       = p8_meta_r.quad;
    push_beat.crow       = p8_meta_r.crow;
    push_beat.ccol       = p8_meta_r.ccol;
    push_beat.row_last   = p8_meta_r.row_last;
    push_beat.crow_last  = p8_meta_r.crow_last;
    push_beat.block_last = p8_meta_r.block_last;
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      push_beat.luma[k] = p8_pix_r[k];
    end
    push_beat.chroma = to_chroma(p8_pix_r[CHROMA]);
  end

  assign push = p8_valid_r && !i_stream_drop[p8_meta_r.stream];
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
                   + 3'(p5_valid_r) + 3'(p6_valid_r) + 3'(p7_valid_r) + 3'(p8_valid_r);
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
