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
    // verilator lint_off UNUSEDSIGNAL
    // bit 1 alone separates OKAY and EXOKAY from SLVERR and DECERR
    input  logic [         1:0] i_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready
);

  localparam int LUMA_PTR_W = $clog2(LUMA_WORDS);
  localparam int CHROMA_PTR_W = $clog2(CHROMA_WORDS);
  localparam int BQ_PTR_W = $clog2(BURST_DEPTH);
  localparam int BQ_CNT_W = $clog2(BURST_DEPTH + 1);
  localparam int BUSY_W = 7;
  localparam int FILL_W = 6;  // bytes in a staging word, 0..32

  typedef struct packed {
    burst_t burst;
    logic   skip;   // dropped before AW
  } bq_entry_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    plane_e              plane;
    logic [3:0]          beats;
    logic [4:0]          last_bytes;
    logic                skip;        // release the words, send nothing
    logic                zero;        // send with WSTRB zero
  } w_entry_t;

  // ASSEMBLY
  logic   [        AXI_DATA_W-1:0] luma_word_r;
  logic   [        AXI_DATA_W-1:0] chroma_word_r;
  logic   [            FILL_W-1:0] luma_fill_r;
  logic   [            FILL_W-1:0] chroma_fill_r;
  logic   [        LUMA_PTR_W-1:0] luma_wr_r;
  logic   [      CHROMA_PTR_W-1:0] chroma_wr_r;
  logic   [        LUMA_PTR_W-1:0] luma_row_start_r;
  logic   [      CHROMA_PTR_W-1:0] chroma_row_start_r;
  logic   [          LUMA_PTR_W:0] luma_used_r;
  logic   [        CHROMA_PTR_W:0] chroma_used_r;
  logic   [          LUMA_PTR_W:0] luma_used_nxt;
  logic   [        CHROMA_PTR_W:0] chroma_used_nxt;
  logic   [          BQ_CNT_W-1:0] bq_count_nxt;
  logic                            pix_ready_r;
  logic   [          STREAM_W-1:0] asm_stream_r;
  logic                            asm_open_r;  // a block is partly assembled
  logic   [          BQ_CNT_W-1:0] bq_count_r;
  logic   [$clog2(WQ_DEPTH+1)-1:0] wq_count_r;

  logic                            take;
  logic                            keep;
  logic                            p010;
  logic   [            FILL_W-1:0] luma_bytes;
  logic   [            FILL_W-1:0] chroma_bytes;
  logic   [                  63:0] luma_data;
  logic   [                  31:0] chroma_data;
  logic   [        AXI_DATA_W-1:0] luma_word;
  logic   [        AXI_DATA_W-1:0] chroma_word;
  logic   [              FILL_W:0] luma_fill;
  logic   [              FILL_W:0] chroma_fill;
  logic                            luma_flush;
  logic                            chroma_flush;
  logic                            luma_release;
  logic                            chroma_release;
  logic   [                   3:0] luma_release_n;
  logic   [                   3:0] chroma_release_n;
  logic                            asm_drop;
  logic   [        AXI_DATA_W-1:0] luma_word_cur;
  logic   [        AXI_DATA_W-1:0] chroma_word_cur;
  logic   [            FILL_W-1:0] luma_fill_cur;
  logic   [            FILL_W-1:0] chroma_fill_cur;
  logic   [        LUMA_PTR_W-1:0] luma_wr_cur;
  logic   [      CHROMA_PTR_W-1:0] chroma_wr_cur;
  logic   [                   1:0] bq_push_n;
  logic   [                   1:0] bq_pop_n;
  burst_t                          luma_burst;
  burst_t                          chroma_burst;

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

  assign luma_used_nxt = luma_used_r + (LUMA_PTR_W + 1)'(luma_flush)
                       - (asm_drop ? (LUMA_PTR_W + 1)'(luma_wr_r - luma_row_start_r) : '0)
                       - (luma_release ? (LUMA_PTR_W + 1)'(luma_release_n) : '0);
  assign chroma_used_nxt = chroma_used_r + (CHROMA_PTR_W + 1)'(chroma_flush)
                         - (asm_drop ? (CHROMA_PTR_W + 1)'(chroma_wr_r - chroma_row_start_r) : '0)
                         - (chroma_release ? (CHROMA_PTR_W + 1)'(chroma_release_n) : '0);

  // WORD RINGS
  logic                    luma_rd_en;
  logic                    chroma_rd_en;
  logic [  LUMA_PTR_W-1:0] luma_rd_r;
  logic [CHROMA_PTR_W-1:0] chroma_rd_r;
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
      .i_rd_addr(luma_rd_r),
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
      .i_rd_addr(chroma_rd_r),
      .o_rd_data(chroma_rd_data)
  );

  // BURST QUEUE
  bq_entry_t                bq_mem_r      [BURST_DEPTH];
  logic      [BQ_PTR_W-1:0] bq_rd_r;
  logic      [BQ_PTR_W-1:0] bq_wr_r;
  logic                     bq_head_valid;
  bq_entry_t                bq_head;
  logic                     bq_pop;

  assign bq_push_n = 2'(luma_flush && i_pix.row_last) + 2'(chroma_flush && i_pix.crow_last);
  assign bq_pop_n = 2'(bq_pop);
  assign bq_head_valid = (bq_count_r != '0);
  assign bq_head = bq_mem_r[bq_rd_r];
  assign bq_count_nxt = bq_count_r + BQ_CNT_W'(bq_push_n) - BQ_CNT_W'(bq_pop_n);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bq_rd_r    <= '0;
      bq_wr_r    <= '0;
      bq_count_r <= '0;
    end else begin
      bq_wr_r    <= bq_wr_r + BQ_PTR_W'(bq_push_n);
      bq_rd_r    <= bq_rd_r + BQ_PTR_W'(bq_pop_n);
      bq_count_r <= bq_count_nxt;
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

  // ADDRESS PIPELINE
  // The address stages read registered copies of the configuration, so that each starts from
  // flops. A bank changes only at a frame start, long before the frame's first burst.
  // verilator lint_off UNUSEDSIGNAL
  // the writer reads the destination, window, size and class fields
  stream_cfg_t cfg_r [NUM_STREAMS];
  // verilator lint_on UNUSEDSIGNAL
  logic        p010_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      cfg_r[n]  <= i_stream_cfg[n];
      p010_r[n] <= (i_frame[n].src.format == FMT_P010);
    end
  end

  logic      [BUF_IDX_W-1:0] dst_buf_r   [NUM_STREAMS];
  logic                      a_valid_r;
  bq_entry_t                 a_r;
  logic      [         28:0] a_row_off_r;
  logic      [         33:0] a_buf_off_r;
  logic                      b_valid_r;
  bq_entry_t                 b_r;
  logic      [   ADDR_W-1:0] b_addr_r;
  logic                      b_inside_r;
  logic                      aw_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  // the skip flag of a burst on AW is never read, AW cannot be withdrawn
  bq_entry_t                 aw_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                      aw_zero_r;
  logic                      a_go;
  logic                      b_go;
  logic                      b_free;
  logic                      aw_free;
  logic                      aw_room;
  logic                      rsp_room;
  logic                      wq_room;
  logic                      b_issue;
  logic                      b_skip;
  logic                      aw_fire;

  // stage A: row and buffer offsets
  assign a_go   = bq_head_valid && (!a_valid_r || b_free);

  assign bq_pop = a_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (a_go) begin
      a_valid_r <= 1'b1;
    end else if (b_free) begin
      a_valid_r <= 1'b0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // stage locals read a few fields of the configuration record
  always_ff @(posedge i_clk) begin
    stream_cfg_t cfg;
    logic [12:0] plane_row;
    cfg = cfg_r[bq_head.burst.stream];
    plane_row = (bq_head.burst.plane == PLANE_LUMA) ? {1'b0, bq_head.burst.by, bq_head.burst.row}
                                                    : {2'b00, bq_head.burst.by, bq_head.burst.row[2:0]};
    if (a_go) begin
      a_r         <= bq_head;
      a_row_off_r <= 29'(plane_row) * 29'(cfg.dst_pitch);
      a_buf_off_r <= 34'(dst_buf_r[bq_head.burst.stream]) * 34'(cfg.dst_stride);
      if (i_stream_drop[bq_head.burst.stream]) begin
        a_r.skip <= 1'b1;
      end
    end else if (a_valid_r && i_stream_drop[a_r.burst.stream]) begin
      a_r.skip <= 1'b1;
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // stage B: address and write window
  assign b_free = !b_valid_r || b_go;
  // A skip waits for an empty AW stage so that its words are given back in ring order.
  assign b_go = b_valid_r && (b_skip ? (!aw_valid_r && wq_room) : (aw_free && aw_room && rsp_room));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (a_valid_r && b_free) begin
      b_valid_r <= 1'b1;
    end else if (b_go) begin
      b_valid_r <= 1'b0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // the window compare reads a few fields of the configuration record
  always_ff @(posedge i_clk) begin
    stream_cfg_t              cfg;
    logic        [ADDR_W-1:0] addr;
    logic        [  ADDR_W:0] last;
    cfg = cfg_r[a_r.burst.stream];
    addr = cfg.dst_base + ADDR_W'(a_buf_off_r) + ADDR_W'(a_row_off_r)
         + ((a_r.burst.plane == PLANE_CHROMA) ? ADDR_W'(cfg.dst_chroma_offset) : '0)
         + (p010_r[a_r.burst.stream] ? ADDR_W'({a_r.burst.bx, 8'h00})
                                                              : ADDR_W'({a_r.burst.bx, 7'h00}));
    last = {1'b0, addr} + (ADDR_W + 1)'({a_r.burst.beats, 5'h00}) + (ADDR_W + 1)'(BEAT_BYTES);
    if (a_valid_r && b_free) begin
      b_r        <= a_r;
      b_addr_r   <= addr;
      b_inside_r <= (addr >= cfg.wr_win_lo) && (last <= {1'b0, cfg.wr_win_hi});
      if (i_stream_drop[a_r.burst.stream]) begin
        b_r.skip <= 1'b1;
      end
    end else if (b_valid_r && i_stream_drop[b_r.burst.stream]) begin
      b_r.skip <= 1'b1;
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  assign b_skip  = b_r.skip || !b_inside_r || i_stream_drop[b_r.burst.stream];
  assign b_issue = b_go && !b_skip;

  // stage C: AW channel
  // A burst enters the AW stage only with a W queue entry kept for it, so the handshake always
  // has somewhere to go.
  assign aw_fire = aw_valid_r && i_axi_awready;
  assign aw_free = !aw_valid_r || aw_fire;
  assign aw_room = (32'(wq_count_r) + 32'(aw_valid_r)) < WQ_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (b_issue) begin
      aw_valid_r <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_issue) begin
      aw_r <= b_r;
      o_axi_awaddr <= b_addr_r;
      o_axi_awqos <= (cfg_r[b_r.burst.stream].cls == CLASS_PREVIEW) ? QOS_PREVIEW : QOS_BULK;
      aw_zero_r <= 1'b0;
    end else if (aw_valid_r && i_stream_drop[aw_r.burst.stream]) begin
      // AW cannot be withdrawn, so the burst goes out with its strobes cleared
      aw_zero_r <= 1'b1;
    end
  end

  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awid    = aw_r.burst.stream;
  assign o_axi_awlen   = 8'(aw_r.burst.beats);
  assign o_axi_awsize  = 3'd5;
  assign o_axi_awburst = 2'b01;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot  = 3'b000;

  // write window errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_wr_err_valid[n] <= 1'b0;
        o_wr_err_code[n]  <= ERR_NONE;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_wr_err_valid[n] <= 1'b0;
        if (b_go && b_skip && !b_r.skip && !i_stream_drop[n] && !b_inside_r
            && (b_r.burst.stream == STREAM_W'(n))) begin
          o_wr_err_valid[n] <= 1'b1;
          o_wr_err_code[n]  <= ERR_WR_FIREWALL;
        end
        if (i_axi_bvalid && o_axi_bready && (i_axi_bid == AXI_ID_W'(n)) && i_axi_bresp[1]) begin
          o_wr_err_valid[n] <= 1'b1;
          o_wr_err_code[n]  <= ERR_WR_RESP;
        end
      end
    end
  end

  // W QUEUE AND DATA
  logic     wq_push;
  w_entry_t wq_in;
  logic     wq_head_valid;
  logic     wq_head_pop;
  w_entry_t wq_head;
  logic     wq_push_ready;

  // a skipped burst enters the queue only to give its words back in order
  assign wq_room = wq_push_ready;
  assign wq_push = aw_fire || (b_go && b_skip);

  always_comb begin
    if (aw_fire) begin
      wq_in.stream     = aw_r.burst.stream;
      wq_in.plane      = aw_r.burst.plane;
      wq_in.beats      = aw_r.burst.beats;
      wq_in.last_bytes = aw_r.burst.last_bytes;
      wq_in.skip       = 1'b0;
      wq_in.zero       = aw_zero_r || i_stream_drop[aw_r.burst.stream];
    end else begin
      wq_in.stream     = b_r.burst.stream;
      wq_in.plane      = b_r.burst.plane;
      wq_in.beats      = b_r.burst.beats;
      wq_in.last_bytes = b_r.burst.last_bytes;
      wq_in.skip       = 1'b1;
      wq_in.zero       = 1'b1;
    end
  end

  // W entries are kept in flops so that a drop can clear their strobes in place.
  w_entry_t                        wq_mem_r    [WQ_DEPTH];
  logic     [$clog2(WQ_DEPTH)-1:0] wq_rd_r;
  logic     [$clog2(WQ_DEPTH)-1:0] wq_wr_r;
  logic                            aw_and_skip;

  assign aw_and_skip   = aw_fire && b_go && b_skip;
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

  kv_fifo #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1),
      .DEPTH(2)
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

  // RESPONSES
  rsp_rec_t                           rsp_in;
  logic                               rsp_push [NUM_STREAMS];
  logic                               rsp_ready[NUM_STREAMS];
  logic                               rsp_valid[NUM_STREAMS];
  logic                               rsp_pop  [NUM_STREAMS];
  rsp_rec_t                           rsp_head [NUM_STREAMS];
  // verilator lint_off UNUSEDSIGNAL
  // occupancy is not needed, the push side uses the ready
  logic     [$clog2(RSP_DEPTH+1)-1:0] rsp_count[NUM_STREAMS];
  // verilator lint_on UNUSEDSIGNAL
  logic                               failed_r [NUM_STREAMS];
  logic     [             BUSY_W-1:0] busy_r   [NUM_STREAMS];
  logic                               b_fire;
  rsp_rec_t                           b_rec;
  logic                               b_error;

  // verilator lint_off UNUSEDSIGNAL
  // the response record reads the output size of the configuration record
  always_comb begin
    stream_cfg_t               cfg;
    logic        [     BX_W:0] last_bx;
    logic        [ROW_CNT_W:0] band_end;
    cfg = cfg_r[b_r.burst.stream];
    last_bx = (BX_W + 1)'((32'(cfg.out_w) + 127) >> 7) - 1'b1;
    band_end = ((ROW_CNT_W + 1)'(b_r.burst.by) << 4) + (ROW_CNT_W + 1)'(16);
    rsp_in.stream = b_r.burst.stream;
    rsp_in.seq = b_r.burst.seq;
    rsp_in.bx = b_r.burst.bx;
    rsp_in.by = b_r.burst.by;
    rsp_in.block_last = b_r.burst.block_last;
    rsp_in.band_last = b_r.burst.block_last && ({1'b0, b_r.burst.bx} == last_bx);
    rsp_in.rows_done  = (band_end > (ROW_CNT_W + 1)'(cfg.out_h)) ? ROW_CNT_W'(cfg.out_h)
                                                                 : ROW_CNT_W'(band_end);
    rsp_room = rsp_ready[b_r.burst.stream];
  end
  // verilator lint_on UNUSEDSIGNAL

  // The response record is queued when the burst leaves stage B, ahead of its AW handshake.
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_rsp
    assign rsp_push[n] = b_issue && (b_r.burst.stream == STREAM_W'(n));
    assign rsp_pop[n]  = b_fire && (i_axi_bid == AXI_ID_W'(n));

    kv_fifo #(
        .WIDTH($bits(rsp_rec_t)),
        .DEPTH(RSP_DEPTH)
    ) u_rsp_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(rsp_push[n]),
        .o_push_ready(rsp_ready[n]),
        .i_push_data (rsp_in),
        .o_pop_valid (rsp_valid[n]),
        .i_pop_ready (rsp_pop[n]),
        .o_pop_data  (rsp_head[n]),
        .o_count     (rsp_count[n])
    );
  end

  always_ff @(posedge i_clk) begin
    o_axi_bready <= i_rst_n;
  end

  assign b_fire  = i_axi_bvalid && o_axi_bready;
  assign b_rec   = rsp_head[i_axi_bid];
  assign b_error = i_axi_bresp[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_blk_written_valid <= 1'b0;
      o_blk_written       <= '0;
      o_written_rows      <= '0;
      o_written_buf       <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        failed_r[n]  <= 1'b0;
        dst_buf_r[n] <= '0;
      end
    end else begin
      o_blk_written_valid <= 1'b0;
      if (b_fire && !b_error && !failed_r[i_axi_bid] && !i_stream_drop[i_axi_bid]) begin
        if (b_rec.block_last) begin
          o_blk_written_valid <= 1'b1;
          o_blk_written <= '{stream: b_rec.stream, seq: b_rec.seq, bx: b_rec.bx, by: b_rec.by};
        end
        if (b_rec.band_last) begin
          o_written_rows[i_axi_bid] <= b_rec.rows_done;
        end
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_frame_start[n]) begin
          failed_r[n]       <= 1'b0;
          o_written_rows[n] <= '0;
          o_written_buf[n]  <= i_frame[n].dst_buf;
          dst_buf_r[n]      <= i_frame[n].dst_buf;
        end else if (i_stream_drop[n] || (b_fire && b_error && (i_axi_bid == AXI_ID_W'(n)))) begin
          failed_r[n] <= 1'b1;
        end
      end
    end
  end

  // BUSY
  // bursts of a stream from row completion to response, or to their discard before AW
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        busy_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        logic [BUSY_W-1:0] add;
        logic [BUSY_W-1:0] sub;
        add = '0;
        sub = '0;
        if (i_pix.stream == STREAM_W'(n)) begin
          add = BUSY_W'(bq_push_n);
        end
        if (b_go && b_skip && (b_r.burst.stream == STREAM_W'(n))) begin
          sub = sub + 1'b1;
        end
        if (rsp_pop[n]) begin
          sub = sub + 1'b1;
        end
        busy_r[n] <= busy_r[n] + add - sub;
      end
    end
  end

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_busy
    assign o_wr_busy[n] = (busy_r[n] != '0) || (asm_open_r && (asm_stream_r == STREAM_W'(n)));
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_double_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aw_and_skip);
  a_bq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(bq_count_r) <= BURST_DEPTH);
  a_luma_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(luma_used_r) <= LUMA_WORDS);
  a_chroma_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(chroma_used_r) <= CHROMA_WORDS);
  a_wout_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pending_r |-> wout_push_ready);
  a_wq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_push |-> wq_push_ready);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> rsp_valid[i_axi_bid]);
  // explicit copies of the payloads for the hold checks
  logic                  aw_wait_r;
  logic                  w_wait_r;
  logic [    ADDR_W-1:0] awaddr_prev_r;
  logic [           7:0] awlen_prev_r;
  logic [  AXI_ID_W-1:0] awid_prev_r;
  logic [           3:0] awqos_prev_r;
  logic [AXI_DATA_W-1:0] wdata_prev_r;
  logic [AXI_STRB_W-1:0] wstrb_prev_r;
  logic                  wlast_prev_r;

  always_ff @(posedge i_clk) begin
    aw_wait_r     <= o_axi_awvalid && !i_axi_awready;
    w_wait_r      <= o_axi_wvalid && !i_axi_wready;
    awaddr_prev_r <= o_axi_awaddr;
    awlen_prev_r  <= o_axi_awlen;
    awid_prev_r   <= o_axi_awid;
    awqos_prev_r  <= o_axi_awqos;
    wdata_prev_r  <= o_axi_wdata;
    wstrb_prev_r  <= o_axi_wstrb;
    wlast_prev_r  <= o_axi_wlast;
  end

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_wait_r |-> o_axi_awvalid && (o_axi_awaddr == awaddr_prev_r) && (o_axi_awlen == awlen_prev_r)
                  && (o_axi_awid == awid_prev_r) && (o_axi_awqos == awqos_prev_r));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_wait_r |-> o_axi_wvalid && (o_axi_wdata == wdata_prev_r) && (o_axi_wstrb == wstrb_prev_r)
                 && (o_axi_wlast == wlast_prev_r));
  a_pix_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pix_valid && !o_pix_ready |=> i_pix_valid);
`endif

endmodule
