// W channel of the output writer: burst queue after AW and the word ring reads.
module kv_wr_data
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stream_drop[NUM_STREAMS],

    // bursts from the address stages
    // verilator lint_off UNUSEDSIGNAL
    // the W queue keeps the stream, plane and length fields of a burst
    input  logic                            i_aw_fire,
    input  burst_t                          i_aw_burst,
    input  logic                            i_aw_zero,
    input  logic                            i_skip,
    input  burst_t                          i_skip_burst,
    // verilator lint_on UNUSEDSIGNAL
    output logic   [$clog2(WQ_DEPTH+1)-1:0] o_wq_count,
    output logic                            o_wq_room,

    // word rings
    output logic                            o_luma_rd_en,
    output logic [  $clog2(LUMA_WORDS)-1:0] o_luma_rd_addr,
    input  logic [          AXI_DATA_W-1:0] i_luma_rd_data,
    output logic                            o_luma_release,
    output logic [                     3:0] o_luma_release_n,
    output logic                            o_chroma_rd_en,
    output logic [$clog2(CHROMA_WORDS)-1:0] o_chroma_rd_addr,
    input  logic [          AXI_DATA_W-1:0] i_chroma_rd_data,
    output logic                            o_chroma_release,
    output logic [                     3:0] o_chroma_release_n,

    // AXI write data
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready
);

  localparam int LUMA_PTR_W = $clog2(LUMA_WORDS);
  localparam int CHROMA_PTR_W = $clog2(CHROMA_WORDS);

  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count_r;
  logic                          aw_fire;
  logic                          luma_rd_en;
  logic                          chroma_rd_en;
  logic [        LUMA_PTR_W-1:0] luma_rd_r;
  logic [      CHROMA_PTR_W-1:0] chroma_rd_r;
  logic [        AXI_DATA_W-1:0] luma_rd_data;
  logic [        AXI_DATA_W-1:0] chroma_rd_data;
  logic                          luma_release;
  logic                          chroma_release;
  logic [                   3:0] luma_release_n;
  logic [                   3:0] chroma_release_n;

  assign aw_fire        = i_aw_fire;
  assign luma_rd_data   = i_luma_rd_data;
  assign chroma_rd_data = i_chroma_rd_data;

  // W QUEUE AND DATA
  logic     wq_push;
  w_entry_t wq_in;
  logic     wq_head_valid;
  logic     wq_head_pop;
  w_entry_t wq_head;
  logic     wq_push_ready;

  // a skipped burst enters the queue only to give its words back in order
  assign wq_push = aw_fire || i_skip;

  always_comb begin
    if (aw_fire) begin
      wq_in.stream     = i_aw_burst.stream;
      wq_in.plane      = i_aw_burst.plane;
      wq_in.beats      = i_aw_burst.beats;
      wq_in.last_bytes = i_aw_burst.last_bytes;
      wq_in.skip       = 1'b0;
      wq_in.zero       = i_aw_zero || i_stream_drop[i_aw_burst.stream];
    end else begin
      wq_in.stream     = i_skip_burst.stream;
      wq_in.plane      = i_skip_burst.plane;
      wq_in.beats      = i_skip_burst.beats;
      wq_in.last_bytes = i_skip_burst.last_bytes;
      wq_in.skip       = 1'b1;
      wq_in.zero       = 1'b1;
    end
  end

  // W entries are kept in flops so that a drop can clear their strobes in place.
  w_entry_t                        wq_mem_r    [WQ_DEPTH];
  logic     [$clog2(WQ_DEPTH)-1:0] wq_rd_r;
  logic     [$clog2(WQ_DEPTH)-1:0] wq_wr_r;
  logic                            aw_and_skip;

  assign aw_and_skip   = aw_fire && i_skip;
  assign wq_push_ready = (32'(wq_count_r) < WQ_DEPTH);
  assign wq_head_valid = (wq_count_r != '0);
  assign wq_head       = wq_mem_r[wq_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_rd_r    <= '0;
      wq_wr_r    <= '0;
      wq_count_r <= '0;
    end else begin
      if (wq_push) begin
        wq_wr_r <= wq_wr_r + 1'b1;
      end
      if (wq_head_pop) begin
        wq_rd_r <= wq_rd_r + 1'b1;
      end
      wq_count_r <= wq_count_r + $bits(wq_count_r)'(wq_push) - $bits(wq_count_r)'(wq_head_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (i_rst_n && i_stream_drop[wq_mem_r[e].stream]) begin
        wq_mem_r[e].zero <= 1'b1;
      end
    end
    if (wq_push) begin
      wq_mem_r[wq_wr_r] <= wq_in;
    end
  end

  // data engine: one ring read per cycle into a two-beat output buffer
  logic   [           3:0] w_beat_r;
  logic                    rd_pending_r;
  logic                    rd_last_r;
  logic   [AXI_STRB_W-1:0] rd_strb_r;
  plane_e                  rd_plane_r;
  logic                    w_read;
  logic                    w_last;
  logic   [           1:0] wout_count;
  logic                    wout_push_ready;
  logic   [AXI_STRB_W-1:0] strb;
  logic                    head_zero;

  assign head_zero = wq_head.zero || i_stream_drop[wq_head.stream];
  assign w_last = (w_beat_r == wq_head.beats);
  assign w_read = wq_head_valid && !wq_head.skip && ((32'(wout_count) + 32'(rd_pending_r)) < 2);
  assign wq_head_pop = wq_head_valid && (wq_head.skip || (w_read && w_last));

  always_comb begin
    if (head_zero) begin
      strb = '0;
    end else if (w_last && (wq_head.last_bytes != '0)) begin
      strb = AXI_STRB_W'((33'd1 << wq_head.last_bytes) - 33'd1);
    end else begin
      strb = '1;
    end
  end

  assign luma_rd_en = w_read && (wq_head.plane == PLANE_LUMA);
  assign chroma_rd_en = w_read && (wq_head.plane == PLANE_CHROMA);
  assign luma_release     = luma_rd_en || (wq_head_valid && wq_head.skip && (wq_head.plane == PLANE_LUMA));
  assign chroma_release   = chroma_rd_en
                         || (wq_head_valid && wq_head.skip && (wq_head.plane == PLANE_CHROMA));
  assign luma_release_n = luma_rd_en ? 4'd1 : 4'(wq_head.beats) + 4'd1;
  assign chroma_release_n = chroma_rd_en ? 4'd1 : 4'(wq_head.beats) + 4'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r     <= '0;
      rd_pending_r <= 1'b0;
      luma_rd_r    <= '0;
      chroma_rd_r  <= '0;
    end else begin
      rd_pending_r <= w_read;
      if (w_read) begin
        w_beat_r <= w_last ? '0 : w_beat_r + 1'b1;
      end
      if (luma_release) begin
        luma_rd_r <= luma_rd_r + LUMA_PTR_W'(luma_release_n);
      end
      if (chroma_release) begin
        chroma_rd_r <= chroma_rd_r + CHROMA_PTR_W'(chroma_release_n);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_read) begin
      rd_last_r  <= w_last;
      rd_strb_r  <= strb;
      rd_plane_r <= wq_head.plane;
    end
  end

  // The head drives the W channel ports, so its select is split over nine pointer copies.
  kv_fifo #(
      .WIDTH      (AXI_DATA_W + AXI_STRB_W + 1),
      .DEPTH      (2),
      .READ_COPIES(9)
  ) u_wout (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(rd_pending_r),
      .o_push_ready(wout_push_ready),
      .i_push_data({
        (rd_plane_r == PLANE_LUMA) ? luma_rd_data : chroma_rd_data, rd_strb_r, rd_last_r
      }),
      .o_pop_valid(o_axi_wvalid),
      .i_pop_ready(i_axi_wready),
      .o_pop_data({o_axi_wdata, o_axi_wstrb, o_axi_wlast}),
      .o_count(wout_count)
  );

  assign o_wq_count         = wq_count_r;
  assign o_wq_room          = wq_push_ready;
  assign o_luma_rd_en       = luma_rd_en;
  assign o_luma_rd_addr     = luma_rd_r;
  assign o_luma_release     = luma_release;
  assign o_luma_release_n   = luma_release_n;
  assign o_chroma_rd_en     = chroma_rd_en;
  assign o_chroma_rd_addr   = chroma_rd_r;
  assign o_chroma_release   = chroma_release;
  assign o_chroma_release_n = chroma_release_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_double_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aw_and_skip);
  a_wout_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pending_r |-> wout_push_ready);
  a_wq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_push |-> wq_push_ready);
  // explicit copies of the payload for the hold check
  logic                  w_wait_r;
  logic [AXI_DATA_W-1:0] wdata_prev_r;
  logic [AXI_STRB_W-1:0] wstrb_prev_r;
  logic                  wlast_prev_r;

  always_ff @(posedge i_clk) begin
    w_wait_r     <= o_axi_wvalid && !i_axi_wready;
    wdata_prev_r <= o_axi_wdata;
    wstrb_prev_r <= o_axi_wstrb;
    wlast_prev_r <= o_axi_wlast;
  end

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_wait_r |-> o_axi_wvalid && (o_axi_wdata == wdata_prev_r) && (o_axi_wstrb == wstrb_prev_r)
                 && (o_axi_wlast == wlast_prev_r));
`endif

endmodule
