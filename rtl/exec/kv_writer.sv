// Output writer: packs samples into 256-bit beats, one AXI burst per block row and plane.
module kv_writer
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input stream_cfg_t i_stream_cfg [NUM_STREAMS],
    input frame_t      i_frame      [NUM_STREAMS],
    input logic        i_frame_start[NUM_STREAMS],
    input logic        i_stream_drop[NUM_STREAMS],

    // samples
    input  logic      i_pix_valid,
    output logic      o_pix_ready,
    // verilator lint_off UNUSEDSIGNAL
    // the quad and pair positions are implied by the beat order
    input  pix_beat_t i_pix,
    // verilator lint_on UNUSEDSIGNAL

    // status
    output logic                                    o_blk_written_valid,
    output block_t                                  o_blk_written,
    output logic                                    o_wr_err_valid     [NUM_STREAMS],
    output err_e                                    o_wr_err_code      [NUM_STREAMS],
    output logic                                    o_wr_busy          [NUM_STREAMS],
    output logic   [NUM_STREAMS-1:0][ROW_CNT_W-1:0] o_written_rows,
    output logic   [NUM_STREAMS-1:0][BUF_IDX_W-1:0] o_written_buf,

    // AXI write address
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [  ADDR_W-1:0] o_axi_awaddr,
    output logic [         7:0] o_axi_awlen,
    output logic [         2:0] o_axi_awsize,
    output logic [         1:0] o_axi_awburst,
    output logic [         3:0] o_axi_awcache,
    output logic [         2:0] o_axi_awprot,
    output logic [         3:0] o_axi_awqos,
    output logic                o_axi_awvalid,
    input  logic                i_axi_awready,

    // AXI write data
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,

    // AXI write response
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready
);

  localparam int LUMA_PTR_W = $clog2(LUMA_WORDS);
  localparam int CHROMA_PTR_W = $clog2(CHROMA_WORDS);
  localparam int BQ_PTR_W = $clog2(BURST_DEPTH);
  localparam int BQ_CNT_W = $clog2(BURST_DEPTH + 1);
  localparam int FILL_W = 6;  // bytes in a staging word, 0..32

  // ASSEMBLY
  logic   [  AXI_DATA_W-1:0] luma_word_r;
  logic   [  AXI_DATA_W-1:0] chroma_word_r;
  logic   [      FILL_W-1:0] luma_fill_r;
  logic   [      FILL_W-1:0] chroma_fill_r;
  logic   [  LUMA_PTR_W-1:0] luma_wr_r;
  logic   [CHROMA_PTR_W-1:0] chroma_wr_r;
  logic   [  LUMA_PTR_W-1:0] luma_row_start_r;
  logic   [CHROMA_PTR_W-1:0] chroma_row_start_r;
  logic   [    LUMA_PTR_W:0] luma_used_r;
  logic   [  CHROMA_PTR_W:0] chroma_used_r;
  logic   [    LUMA_PTR_W:0] luma_used_nxt;
  logic   [  CHROMA_PTR_W:0] chroma_used_nxt;
  logic   [  LUMA_PTR_W-1:0] luma_cut_words;
  logic   [CHROMA_PTR_W-1:0] chroma_cut_words;
  logic   [    BQ_CNT_W-1:0] bq_count_nxt;
  logic                      pix_ready_r;
  logic   [    STREAM_W-1:0] asm_stream_r;
  logic                      asm_open_r;  // a block is partly assembled
  logic   [    BQ_CNT_W-1:0] bq_count_r;

  logic                      take;
  logic                      keep;
  logic                      p010;
  logic   [      FILL_W-1:0] luma_bytes;
  logic   [      FILL_W-1:0] chroma_bytes;
  logic   [            63:0] luma_data;
  logic   [            31:0] chroma_data;
  logic   [  AXI_DATA_W-1:0] luma_word;
  logic   [  AXI_DATA_W-1:0] chroma_word;
  logic   [        FILL_W:0] luma_fill;
  logic   [        FILL_W:0] chroma_fill;
  logic                      luma_flush;
  logic                      chroma_flush;
  logic                      luma_release;
  logic                      chroma_release;
  logic   [             3:0] luma_release_n;
  logic   [             3:0] chroma_release_n;
  logic                      asm_drop;
  logic   [  AXI_DATA_W-1:0] luma_word_cur;
  logic   [  AXI_DATA_W-1:0] chroma_word_cur;
  logic   [      FILL_W-1:0] luma_fill_cur;
  logic   [      FILL_W-1:0] chroma_fill_cur;
  logic   [  LUMA_PTR_W-1:0] luma_wr_cur;
  logic   [CHROMA_PTR_W-1:0] chroma_wr_cur;
  logic   [             1:0] bq_push_n;
  logic   [             1:0] bq_pop_n;
  burst_t                    luma_burst;
  burst_t                    chroma_burst;

  assign p010 = (i_frame[i_pix.stream].src.format == FMT_P010);
  assign asm_drop = i_stream_drop[asm_stream_r] && asm_open_r;

  // A drop discards the partial rows; a beat of another stream in the same cycle starts from
  // the state after the discard.
  assign luma_word_cur = asm_drop ? '0 : luma_word_r;
  assign chroma_word_cur = asm_drop ? '0 : chroma_word_r;
  assign luma_fill_cur = asm_drop ? '0 : luma_fill_r;
  assign chroma_fill_cur = asm_drop ? '0 : chroma_fill_r;
  assign luma_wr_cur = asm_drop ? luma_row_start_r : luma_wr_r;
  assign chroma_wr_cur = asm_drop ? chroma_row_start_r : chroma_wr_r;

  // A beat of a stream being dropped in this cycle is taken and discarded.
  assign keep = !i_stream_drop[i_pix.stream];
  assign o_pix_ready = pix_ready_r;
  assign take = i_pix_valid && o_pix_ready;

  // ready from the next ring and queue counts, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pix_ready_r <= 1'b0;
    end else begin
      pix_ready_r <= (32'(luma_used_nxt) < LUMA_WORDS)
                  && (32'(chroma_used_nxt) < CHROMA_WORDS)
                  && (32'(bq_count_nxt) + 2 <= BURST_DEPTH);
    end
  end

  always_comb begin
    luma_bytes   = p010 ? FILL_W'(8) : FILL_W'(4);
    chroma_bytes = p010 ? FILL_W'(4) : FILL_W'(2);
    if (p010) begin
      luma_data   = {i_pix.luma[3], i_pix.luma[2], i_pix.luma[1], i_pix.luma[0]};
      chroma_data = {i_pix.cr, i_pix.cb};
    end else begin
      luma_data = {
        32'h0, i_pix.luma[3][7:0], i_pix.luma[2][7:0], i_pix.luma[1][7:0], i_pix.luma[0][7:0]
      };
      chroma_data = {16'h0, i_pix.cr[7:0], i_pix.cb[7:0]};
    end
    luma_word    = luma_word_cur | (AXI_DATA_W'(luma_data) << {luma_fill_cur, 3'b000});
    chroma_word  = chroma_word_cur | (AXI_DATA_W'(chroma_data) << {chroma_fill_cur, 3'b000});
    luma_fill    = {1'b0, luma_fill_cur} + {1'b0, luma_bytes};
    chroma_fill  = {1'b0, chroma_fill_cur} + {1'b0, chroma_bytes};
    luma_flush   = take && keep && ((luma_fill == (FILL_W + 1)'(BEAT_BYTES)) || i_pix.row_last);
    chroma_flush = take && keep && ((chroma_fill == (FILL_W + 1)'(BEAT_BYTES)) || i_pix.crow_last);
  end

  // burst records of the rows this beat completes
  always_comb begin
    luma_burst.stream       = i_pix.stream;
    luma_burst.seq          = i_pix.seq;
    luma_burst.bx           = i_pix.bx;
    luma_burst.by           = i_pix.by;
    luma_burst.plane        = PLANE_LUMA;
    luma_burst.row          = i_pix.row;
    luma_burst.beats        = 4'(luma_wr_cur - luma_row_start_r);
    luma_burst.last_bytes   = luma_fill[4:0];
    luma_burst.word         = 6'(luma_row_start_r);
    luma_burst.block_last   = 1'b0;

    chroma_burst.stream     = i_pix.stream;
    chroma_burst.seq        = i_pix.seq;
    chroma_burst.bx         = i_pix.bx;
    chroma_burst.by         = i_pix.by;
    chroma_burst.plane      = PLANE_CHROMA;
    chroma_burst.row        = {1'b0, i_pix.crow};
    chroma_burst.beats      = 4'(chroma_wr_cur - chroma_row_start_r);
    chroma_burst.last_bytes = chroma_fill[4:0];
    chroma_burst.word       = 6'(chroma_row_start_r);
    chroma_burst.block_last = i_pix.block_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_word_r        <= '0;
      chroma_word_r      <= '0;
      luma_fill_r        <= '0;
      chroma_fill_r      <= '0;
      luma_wr_r          <= '0;
      chroma_wr_r        <= '0;
      luma_row_start_r   <= '0;
      chroma_row_start_r <= '0;
      asm_stream_r       <= '0;
      asm_open_r         <= 1'b0;
    end else if (take && keep) begin
      asm_stream_r <= i_pix.stream;
      asm_open_r   <= !i_pix.block_last;
      if (luma_flush) begin
        luma_word_r <= '0;
        luma_fill_r <= '0;
        luma_wr_r   <= luma_wr_cur + 1'b1;
        if (i_pix.row_last) begin
          luma_row_start_r <= luma_wr_cur + 1'b1;
        end
      end else begin
        luma_word_r <= luma_word;
        luma_fill_r <= luma_fill[FILL_W-1:0];
        luma_wr_r   <= luma_wr_cur;
      end
      if (chroma_flush) begin
        chroma_word_r <= '0;
        chroma_fill_r <= '0;
        chroma_wr_r   <= chroma_wr_cur + 1'b1;
        if (i_pix.crow_last) begin
          chroma_row_start_r <= chroma_wr_cur + 1'b1;
        end
      end else begin
        chroma_word_r <= chroma_word;
        chroma_fill_r <= chroma_fill[FILL_W-1:0];
        chroma_wr_r   <= chroma_wr_cur;
      end
    end else if (asm_drop) begin
      // drop the partial rows of the block being assembled
      luma_word_r   <= '0;
      chroma_word_r <= '0;
      luma_fill_r   <= '0;
      chroma_fill_r <= '0;
      luma_wr_r     <= luma_row_start_r;
      chroma_wr_r   <= chroma_row_start_r;
      asm_open_r    <= 1'b0;
    end
  end

  // ring use: a word is taken when written and given back when read or skipped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_used_r   <= '0;
      chroma_used_r <= '0;
    end else begin
      luma_used_r   <= luma_used_nxt;
      chroma_used_r <= chroma_used_nxt;
    end
  end

  // The words of a cut row are counted modulo the ring size first, because the row may have
  // wrapped past the last word, and a wider difference would give back too many.
  assign luma_cut_words = luma_wr_r - luma_row_start_r;
  assign chroma_cut_words = chroma_wr_r - chroma_row_start_r;

  assign luma_used_nxt = luma_used_r + (LUMA_PTR_W + 1)'(luma_flush)
                       - (asm_drop ? {1'b0, luma_cut_words} : '0)
                       - (luma_release ? (LUMA_PTR_W + 1)'(luma_release_n) : '0);
  assign chroma_used_nxt = chroma_used_r + (CHROMA_PTR_W + 1)'(chroma_flush)
                         - (asm_drop ? {1'b0, chroma_cut_words} : '0)
                         - (chroma_release ? (CHROMA_PTR_W + 1)'(chroma_release_n) : '0);

  // WORD RINGS
  logic                    luma_rd_en;
  logic                    chroma_rd_en;
  logic [  LUMA_PTR_W-1:0] luma_rd_addr;
  logic [CHROMA_PTR_W-1:0] chroma_rd_addr;
  logic [  AXI_DATA_W-1:0] luma_rd_data;
  logic [  AXI_DATA_W-1:0] chroma_rd_data;

  kv_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(LUMA_WORDS)
  ) u_luma_ring (
      .i_clk    (i_clk),
      .i_wr_en  (luma_flush),
      .i_wr_addr(luma_wr_cur),
      .i_wr_data(luma_word),
      .i_rd_en  (luma_rd_en),
      .i_rd_addr(luma_rd_addr),
      .o_rd_data(luma_rd_data)
  );

  kv_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(CHROMA_WORDS)
  ) u_chroma_ring (
      .i_clk    (i_clk),
      .i_wr_en  (chroma_flush),
      .i_wr_addr(chroma_wr_cur),
      .i_wr_data(chroma_word),
      .i_rd_en  (chroma_rd_en),
      .i_rd_addr(chroma_rd_addr),
      .o_rd_data(chroma_rd_data)
  );

  // BURST QUEUE
  bq_entry_t                bq_mem_r      [BURST_DEPTH];
  logic      [BQ_PTR_W-1:0] bq_wr_r;
  logic                     bq_head_valid;
  bq_entry_t                bq_head;
  logic                     bq_pop;

  // The read pointer is kept in two copies that each select one half of the head, because the
  // head feeds the address stage's row products.
  localparam int BQ_COPIES = 2;
  localparam int BQ_SLICE_W = ($bits(bq_entry_t) + BQ_COPIES - 1) / BQ_COPIES;

  (* keep *) logic [BQ_PTR_W-1:0] bq_sel_r[BQ_COPIES];

  assign bq_push_n = 2'(luma_flush && i_pix.row_last) + 2'(chroma_flush && i_pix.crow_last);
  assign bq_pop_n = 2'(bq_pop);
  assign bq_head_valid = (bq_count_r != '0);
  always_comb begin
    for (int b = 0; b < $bits(bq_entry_t); b++) begin
      bq_head[b] = bq_mem_r[bq_sel_r[b/BQ_SLICE_W]][b];
    end
  end

  assign bq_count_nxt = bq_count_r + BQ_CNT_W'(bq_push_n) - BQ_CNT_W'(bq_pop_n);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bq_wr_r    <= '0;
      bq_count_r <= '0;
      for (int k = 0; k < BQ_COPIES; k++) begin
        bq_sel_r[k] <= '0;
      end
    end else begin
      bq_wr_r    <= bq_wr_r + BQ_PTR_W'(bq_push_n);
      bq_count_r <= bq_count_nxt;
      for (int k = 0; k < BQ_COPIES; k++) begin
        bq_sel_r[k] <= bq_sel_r[k] + BQ_PTR_W'(bq_pop_n);
      end
    end
  end

  // luma first when a beat ends both rows
  always_ff @(posedge i_clk) begin
    logic lead;
    lead = luma_flush && i_pix.row_last;
    for (int e = 0; e < BURST_DEPTH; e++) begin
      if (i_rst_n && i_stream_drop[bq_mem_r[e].burst.stream]) begin
        bq_mem_r[e].skip <= 1'b1;
      end
    end
    if (lead) begin
      bq_mem_r[bq_wr_r] <= '{burst: luma_burst, skip: 1'b0};
    end
    if (chroma_flush && i_pix.crow_last) begin
      bq_mem_r[bq_wr_r+BQ_PTR_W'(lead)] <= '{burst: chroma_burst, skip: 1'b0};
    end
  end


  // WRITE RESPONSE REGISTER
  // A response is registered before use, because the B channel arrives late in the cycle.
  logic                b_taken_r;
  logic [AXI_ID_W-1:0] b_id_r;
  logic [         1:0] b_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_taken_r <= 1'b0;
    end else begin
      b_taken_r <= i_axi_bvalid && o_axi_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    b_id_r   <= i_axi_bid;
    b_resp_r <= i_axi_bresp;
  end

  // ADDRESS STAGES
  logic     [         BUF_IDX_W-1:0] dst_buf    [NUM_STREAMS];
  logic     [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic                              wq_room;
  logic                              rsp_ready  [NUM_STREAMS];
  logic                              skip;
  burst_t                            skip_burst;
  logic                              rsp_push;
  rsp_rec_t                          rsp_rec;
  logic                              aw_fire;
  burst_t                            aw_burst;
  logic                              aw_zero;

  kv_wr_addr u_addr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stream_cfg  (i_stream_cfg),
      .i_frame       (i_frame),
      .i_stream_drop (i_stream_drop),
      .i_dst_buf     (dst_buf),
      .i_bq_valid    (bq_head_valid),
      .o_bq_pop      (bq_pop),
      .i_bq_head     (bq_head),
      .i_wq_count    (wq_count),
      .i_wq_room     (wq_room),
      .i_rsp_ready   (rsp_ready),
      .o_skip        (skip),
      .o_skip_burst  (skip_burst),
      .o_rsp_push    (rsp_push),
      .o_rsp_rec     (rsp_rec),
      .o_aw_fire     (aw_fire),
      .o_aw_burst    (aw_burst),
      .o_aw_zero     (aw_zero),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_awqos   (o_axi_awqos),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .i_axi_bid     (b_id_r),
      .i_axi_bresp   (b_resp_r),
      .i_axi_bvalid  (b_taken_r),
      .i_axi_bready  (1'b1),
      .o_wr_err_valid(o_wr_err_valid),
      .o_wr_err_code (o_wr_err_code)
  );

  // W CHANNEL
  kv_wr_data u_data (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stream_drop     (i_stream_drop),
      .i_aw_fire         (aw_fire),
      .i_aw_burst        (aw_burst),
      .i_aw_zero         (aw_zero),
      .i_skip            (skip),
      .i_skip_burst      (skip_burst),
      .o_wq_count        (wq_count),
      .o_wq_room         (wq_room),
      .o_luma_rd_en      (luma_rd_en),
      .o_luma_rd_addr    (luma_rd_addr),
      .i_luma_rd_data    (luma_rd_data),
      .o_luma_release    (luma_release),
      .o_luma_release_n  (luma_release_n),
      .o_chroma_rd_en    (chroma_rd_en),
      .o_chroma_rd_addr  (chroma_rd_addr),
      .i_chroma_rd_data  (chroma_rd_data),
      .o_chroma_release  (chroma_release),
      .o_chroma_release_n(chroma_release_n),
      .o_axi_wdata       (o_axi_wdata),
      .o_axi_wstrb       (o_axi_wstrb),
      .o_axi_wlast       (o_axi_wlast),
      .o_axi_wvalid      (o_axi_wvalid),
      .i_axi_wready      (i_axi_wready)
  );

  // RESPONSES
  kv_wr_resp u_resp (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_stream_cfg       (i_stream_cfg),
      .i_frame            (i_frame),
      .i_frame_start      (i_frame_start),
      .i_stream_drop      (i_stream_drop),
      .i_rsp_push         (rsp_push),
      .i_rsp_rec          (rsp_rec),
      .o_rsp_ready        (rsp_ready),
      .i_skip             (skip),
      .i_skip_stream      (skip_burst.stream),
      .i_row_stream       (i_pix.stream),
      .i_row_bursts       (bq_push_n),
      .i_asm_open         (asm_open_r),
      .i_asm_stream       (asm_stream_r),
      .i_axi_bid          (b_id_r),
      .i_axi_bresp        (b_resp_r),
      .i_axi_bvalid       (b_taken_r),
      .o_axi_bready       (o_axi_bready),
      .o_blk_written_valid(o_blk_written_valid),
      .o_blk_written      (o_blk_written),
      .o_wr_busy          (o_wr_busy),
      .o_written_rows     (o_written_rows),
      .o_written_buf      (o_written_buf),
      .o_dst_buf          (dst_buf)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bq_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bq_sel_r[1] == bq_sel_r[0]);
  a_bq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(bq_count_r) <= BURST_DEPTH);
  a_luma_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(luma_used_r) <= LUMA_WORDS);
  a_chroma_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(chroma_used_r) <= CHROMA_WORDS);
  // the resampler may withdraw a beat whose stream is dropped in that cycle
  a_pix_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pix_valid && !o_pix_ready && !i_stream_drop[i_pix.stream] |=> i_pix_valid);
`endif

endmodule
