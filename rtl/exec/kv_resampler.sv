// Resampler: window loader, loaded-beat queue and filters.
module kv_resampler
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input stream_cfg_t i_stream_cfg [NUM_STREAMS],
    input frame_t      i_frame      [NUM_STREAMS],
    input logic        i_stream_drop[NUM_STREAMS],

    // coordinate beats
    input  logic        i_beat_valid,
    output logic        o_beat_ready,
    input  coord_beat_t i_beat,

    // cache lanes
    output logic    o_ex_valid    [EX_LANES],
    input  logic    i_ex_ready    [EX_LANES],
    output ex_req_t o_ex_req      [EX_LANES],
    input  logic    i_ex_rsp_valid[EX_LANES],
    input  ex_rsp_t i_ex_rsp      [EX_LANES],

    // samples
    output logic      o_pix_valid,
    input  logic      i_pix_ready,
    output pix_beat_t o_pix,
    output logic      o_read_done_valid,
    output block_t    o_read_done
);

  logic                                load_valid;
  logic                                load_ready;
  rs_beat_t                            load_rec;
  logic                                head_valid;
  logic                                head_ready;
  rs_beat_t                            head_rec;
  logic                                issue;
  logic     [   WIN_ROWS*WIN_COLS-1:0] slot_valid [          2];
  logic     [             EPOCH_W-1:0] epoch      [NUM_STREAMS];
  logic     [$clog2(BEAT_DEPTH+1)-1:0] beat_count;

  kv_rs_loader u_loader (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stream_cfg  (i_stream_cfg),
      .i_frame       (i_frame),
      .i_stream_drop (i_stream_drop),
      .i_beat_valid  (i_beat_valid),
      .o_beat_ready  (o_beat_ready),
      .i_beat        (i_beat),
      .o_ex_valid    (o_ex_valid),
      .i_ex_ready    (i_ex_ready),
      .o_ex_req      (o_ex_req),
      .i_ex_rsp_valid(i_ex_rsp_valid),
      .i_ex_rsp      (i_ex_rsp),
      .o_rec_valid   (load_valid),
      .i_rec_ready   (load_ready),
      .o_rec         (load_rec),
      .i_issue       (issue),
      .o_slot_valid  (slot_valid),
      .o_epoch       (epoch)
  );

  // BEAT QUEUE
  // The windows stay in flops for the issue check; the rest of each beat waits in a RAM that the
  // filter reads at issue, in step with the window RAMs.
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [EPOCH_W-1:0]  epoch;
    fmt_e                format;
    window_t             luma_win;
    window_t             chroma_win;
  } head_t;

  localparam int BQ_A = $clog2(BEAT_DEPTH);

  head_t               head_win;
  rs_beat_t            s1_rec;
  logic     [BQ_A-1:0] beat_wr_r;
  logic     [BQ_A-1:0] beat_rd_r;
  logic                load_go;

  assign load_go = load_valid && load_ready;

  kv_fifo #(
      .WIDTH($bits(head_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(load_valid),
      .o_push_ready(load_ready),
      .i_push_data({
        load_rec.info.stream,
        load_rec.epoch,
        load_rec.format,
        load_rec.luma_win,
        load_rec.chroma_win
      }),
      .o_pop_valid(head_valid),
      .i_pop_ready(head_ready),
      .o_pop_data(head_win),
      .o_count(beat_count)
  );

  kv_ram_1r1w #(
      .WIDTH($bits(rs_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_ram (
      .i_clk    (i_clk),
      .i_wr_en  (load_go),
      .i_wr_addr(beat_wr_r),
      .i_wr_data(load_rec),
      .i_rd_en  (issue),
      .i_rd_addr(beat_rd_r),
      .o_rd_data(s1_rec)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_wr_r <= '0;
      beat_rd_r <= '0;
    end else begin
      if (load_go) begin
        beat_wr_r <= beat_wr_r + 1'b1;
      end
      if (issue) begin
        beat_rd_r <= beat_rd_r + 1'b1;
      end
    end
  end

  always_comb begin
    head_rec             = '0;
    head_rec.info.stream = head_win.stream;
    head_rec.epoch       = head_win.epoch;
    head_rec.format      = head_win.format;
    head_rec.luma_win    = head_win.luma_win;
    head_rec.chroma_win  = head_win.chroma_win;
  end

  kv_rs_filter u_filter (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rec_valid      (head_valid),
      .o_rec_ready      (head_ready),
      .i_rec            (head_rec),
      .i_s1_rec         (s1_rec),
      .i_slot_valid     (slot_valid),
      .o_issue          (issue),
      .i_epoch          (epoch),
      .i_stream_drop    (i_stream_drop),
      .i_ex_rsp_valid   (i_ex_rsp_valid),
      .i_ex_rsp         (i_ex_rsp),
      .o_pix_valid      (o_pix_valid),
      .i_pix_ready      (i_pix_ready),
      .o_pix            (o_pix),
      .o_read_done_valid(o_read_done_valid),
      .o_read_done      (o_read_done)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> head_valid);
  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(beat_count) <= BEAT_DEPTH);
`endif

endmodule
