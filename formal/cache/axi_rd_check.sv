// Environment of the read master for the proof that its ID lists lose and duplicate nothing.
module axi_rd_check
  import kv_pkg::*;
#(
    parameter int NUM = 4,
    parameter bit LEMMAS = 1'b1
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic [            3:0]                i_preview,
    input logic                                  i_rrq_valid,
    input logic [$clog2(NUM)-1:0]                i_rrq_mshr,
    input logic [            1:0]                i_rrq_stream,
    input logic [            7:0]                i_rrq_line,
    input logic                                  i_fill_ready,
    input logic                                  i_arready,
    input logic                                  i_rvalid,
    input logic [            1:0]                i_rid,
    input logic [            1:0]                i_rresp,
    input logic [NUM_SOURCES-1:0]                i_sof,
    input logic [NUM_SOURCES-1:0][BUF_IDX_W-1:0] i_sof_buf,
    input logic [  BUF_IDX_W-1:0]                i_frame_buf  [NUM_STREAMS],
    input logic                                  i_frame_start[NUM_STREAMS],
    input logic                                  i_running    [NUM_STREAMS],
    input logic [  ROW_CNT_W-1:0]                i_rows_avail [NUM_STREAMS],
    input logic [  ROW_CNT_W-1:0]                i_rrq_need
);

  localparam int IDX_W = $clog2(NUM);

  stream_cfg_t                  cfg         [NUM_STREAMS];
  frame_t                       frame       [NUM_STREAMS];
  logic                         rrq_ready;
  rd_req_t                      rrq;
  logic                         fill_valid;
  rd_fill_t                     fill;
  logic                         rd_err_valid[NUM_STREAMS];
  err_e                         rd_err_code [NUM_STREAMS];
  logic                         rd_busy     [NUM_STREAMS];
  logic        [  AXI_ID_W-1:0] arid;
  logic        [    ADDR_W-1:0] araddr;
  logic        [           7:0] arlen;
  logic        [           2:0] arsize;
  logic        [           1:0] arburst;
  logic        [           3:0] arcache;
  logic        [           2:0] arprot;
  logic        [           3:0] arqos;
  logic                         arvalid;
  logic        [AXI_DATA_W-1:0] rdata;
  logic                         rlast;
  logic                         rready;

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      cfg[n]            = '0;
      cfg[n].rd_win_lo  = ADDR_W'(n * 4096);
      cfg[n].rd_win_hi  = ADDR_W'(n * 4096 + 3072);
      cfg[n].cls        = i_preview[n] ? CLASS_PREVIEW : CLASS_BULK;
      cfg[n].rd_timeout = '0;
      frame[n]          = '0;
      frame[n].src_buf  = i_frame_buf[n];
      frame[n].running  = i_running[n];
    end
    rrq.mshr   = MSHR_W'(i_rrq_mshr);
    rrq.stream = i_rrq_stream;
    rrq.addr   = ADDR_W'({i_rrq_line, 6'd0});
    rrq.need   = i_rrq_need;
  end

  kv_axi_rd #(
      .NUM(NUM)
  ) u_axi_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stream_cfg  (cfg),
      .i_sof         (i_sof),
      .i_sof_buf     (i_sof_buf),
      .i_frame       (frame),
      .i_frame_start (i_frame_start),
      .i_rows_avail  (i_rows_avail),
      .i_rrq_valid   (i_rrq_valid),
      .o_rrq_ready   (rrq_ready),
      .i_rrq         (rrq),
      .o_fill_valid  (fill_valid),
      .i_fill_ready  (i_fill_ready),
      .o_fill        (fill),
      .o_rd_err_valid(rd_err_valid),
      .o_rd_err_code (rd_err_code),
      .o_rd_busy     (rd_busy),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .o_axi_arcache (arcache),
      .o_axi_arprot  (arprot),
      .o_axi_arqos   (arqos),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (i_arready),
      .i_axi_rid     (i_rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (i_rresp),
      .i_axi_rlast   (rlast),
      .i_axi_rvalid  (i_rvalid),
      .o_axi_rready  (rready)
  );

  // MEMORY
  // Each ID answers its reads in address order with the line address in the
  // low bits of both beats, so a fill that reaches the wrong MSHR shows.
  logic [    7:0] ar_addr_r      [NUM_STREAMS] [NUM];
  logic [IDX_W:0] ar_count_r     [NUM_STREAMS];
  logic           beat_r         [NUM_STREAMS];
  logic [    7:0] line_r         [        NUM];
  logic [NUM-1:0] busy_r;
  logic           first_r = 1'b1;
  logic [    3:0] preview_r;
  logic           running_r      [NUM_STREAMS];
  logic           ar_take;
  logic           r_take;

  assign ar_take = arvalid && i_arready;
  assign r_take  = i_rvalid && rready;
  assign rdata   = AXI_DATA_W'(ar_addr_r[i_rid][0]);
  assign rlast   = beat_r[i_rid];

  always_ff @(posedge i_clk) begin
    first_r   <= 1'b0;
    preview_r <= i_preview;
    running_r <= i_running;
    if (!i_rst_n) begin
      busy_r <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        ar_count_r[n] <= '0;
        beat_r[n]     <= 1'b0;
      end
    end else begin
      if (i_rrq_valid && rrq_ready) begin
        busy_r[i_rrq_mshr] <= 1'b1;
        line_r[i_rrq_mshr] <= i_rrq_line;
      end
      if (fill_valid && i_fill_ready) begin
        busy_r[IDX_W'(fill.mshr)] <= 1'b0;
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        logic push;
        logic pop;
        push = ar_take && (arid == AXI_ID_W'(n));
        pop  = r_take && (i_rid == AXI_ID_W'(n)) && beat_r[n];
        if (r_take && (i_rid == AXI_ID_W'(n))) begin
          beat_r[n] <= !beat_r[n];
        end
        if (pop) begin
          for (int k = 0; k < NUM - 1; k++) begin
            ar_addr_r[n][k] <= ar_addr_r[n][k+1];
          end
        end
        if (push) begin
          ar_addr_r[n][int'(ar_count_r[n])-int'(pop)] <= araddr[13:6];
        end
        ar_count_r[n] <= ar_count_r[n] + (IDX_W + 1)'(push) - (IDX_W + 1)'(pop);
      end
    end
  end

  // ENVIRONMENT
  // Reset covers the first cycle, settings hold still, the cache offers only
  // free MSHRs and never two reads of one line at once, read data comes only
  // for IDs with a read issued, and a stream begins a frame only with no read
  // listed. Start of frame pulses and buffer numbers are free, so a stream's
  // buffer can be overwritten in any cycle. Released-row counts and needs are
  // free too, and a frame runs from its start until it stops at any cycle.
  always_comb begin
    assume (i_rst_n == !first_r);
    if (!first_r) begin
      assume (i_preview == preview_r);
    end
    if (i_rrq_valid) begin
      assume (int'(i_rrq_mshr) < NUM);
      assume (!busy_r[i_rrq_mshr]);
      for (int i = 0; i < NUM; i++) begin
        if (busy_r[i]) begin
          assume (line_r[i] != i_rrq_line);
        end
      end
    end
    if (i_rvalid) begin
      assume (ar_count_r[i_rid] != '0);
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (i_frame_start[n]) begin
        assume ((u_axi_rd.queued_r[n] == '0) && (u_axi_rd.outst_r[n] == '0));
        assume (i_running[n]);
      end
      if (!first_r && i_running[n] && !running_r[n]) begin
        assume (i_frame_start[n]);
      end
    end
  end

  // An address shown and not taken stays on the channel unchanged.
  logic                ar_held_r;
  logic [AXI_ID_W-1:0] ar_id_r;
  logic [  ADDR_W-1:0] ar_addr_held_r;

  always_ff @(posedge i_clk) begin
    ar_held_r      <= i_rst_n && arvalid && !i_arready;
    ar_id_r        <= arid;
    ar_addr_held_r <= araddr;
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n && fill_valid && i_fill_ready) begin
      assert (busy_r[IDX_W'(fill.mshr)]);
      if (!fill.error) begin
        assert (fill.data[7:0] == line_r[IDX_W'(fill.mshr)]);
        assert (fill.data[256+:8] == line_r[IDX_W'(fill.mshr)]);
      end
    end
    if (i_rst_n && ar_take) begin
      assert (arlen == 8'd1 && arsize == 3'd5 && arburst == 2'b01);
    end
    if (i_rst_n && ar_held_r) begin
      assert (arvalid && (arid == ar_id_r) && (araddr == ar_addr_held_r));
    end
  end

  // A line fill, an error fill, every MSHR in flight on two IDs at once, a
  // discarded read completing and a shown address taken after its stream went
  // stale show that the environment leaves the properties something to check.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (fill_valid && i_fill_ready && !fill.error);
      cover (fill_valid && i_fill_ready && fill.error);
      cover ((busy_r == '1) && (ar_count_r[0] != '0) && (ar_count_r[1] != '0));
      cover (u_axi_rd.local_pop);
      cover (ar_take && u_axi_rd.stale[arid]);
    end
  end

  // With four MSHRs no grant finds a second read of its stream queued, because
  // the address queue takes three reads before it holds the grant back. With
  // more MSHRs this cover shows a grant that steps the issue pointer along the
  // list.
  if (NUM > 4) begin : g_second_queued
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        cover (u_axi_rd.grant && (u_axi_rd.queued_r[u_axi_rd.grant_stream] > 2'd1));
      end
    end
  end

  // LEMMAS
  // These make the properties provable by induction. Every MSHR in flight sits
  // exactly once in a stream list, the firewall queue or the fill queue. Each
  // stream's list holds its outstanding reads from the head, then its queued
  // ones. The outstanding ones are, in order: the one whose last beat waits in
  // the beat register, those open at the memory, then reads that are either in
  // the address queue, being loaded into it, or discarded. While the stream is
  // not stale none is discarded and the queue holds them in list order. A
  // shown address is never discarded, so a stale stream still opens at most
  // that one at the memory. Every read carries the line the cache asked for.
  // Every index held names an MSHR that exists, which binds only when NUM is
  // not a power of two.
  if (LEMMAS) begin : g_lemmas
    localparam int LIST_W = $clog2(NUM + 1) + 1;
    localparam int AR_DEPTH = 4;
    localparam int FIFO_DEPTH = 4;
    localparam int AR_ADDR_LSB = 4;  // queue entries are {id, index, line, qos}
    localparam int AR_IDX_LSB = AR_ADDR_LSB + ADDR_W - 6;
    localparam int AR_ID_LSB = AR_IDX_LSB + IDX_W;
    localparam int FILL_IDX_LSB = LINE_W + 1;  // fill entries are {stream, index, data, error}

    function automatic logic [IDX_W-1:0] element(input int stream, input int position);
      logic [IDX_W-1:0] cur;
      cur = u_axi_rd.head_r[stream];
      for (int k = 0; k < NUM; k++) begin
        if (k < position) begin
          cur = u_axi_rd.next_r[cur];
        end
      end
      return cur;
    endfunction

    function automatic logic [FILL_IDX_LSB+IDX_W+STREAM_W-1:0] fill_entry(input int k);
      return u_axi_rd.u_fill_fifo.mem_r[(int'(u_axi_rd.u_fill_fifo.rd_ptr_r)+k)%FIFO_DEPTH];
    endfunction

    function automatic logic [IDX_W+STREAM_W-1:0] lerr_entry(input int k);
      return u_axi_rd.u_lerr_fifo.mem_r[(int'(u_axi_rd.u_lerr_fifo.rd_ptr_r)+k)%4];
    endfunction

    function automatic logic [AR_ID_LSB+AXI_ID_W-1:0] ar_entry(input int k);
      return u_axi_rd.u_ar_fifo.mem_r[(int'(u_axi_rd.u_ar_fifo.rd_ptr_r)+k)%AR_DEPTH];
    endfunction

    logic [  LIST_W-1:0] pending     [NUM_STREAMS];
    logic [  LIST_W-1:0] front       [NUM_STREAMS];
    logic [  LIST_W-1:0] queued_ar   [NUM_STREAMS];
    logic [         7:0] occurs      [        NUM];
    logic [         7:0] in_queue    [        NUM];
    logic                in_load     [        NUM];
    logic                later       [        NUM];
    logic [STREAM_W-1:0] later_stream[        NUM];

    always_comb begin
      for (int i = 0; i < NUM; i++) begin
        occurs[i]   = '0;
        in_queue[i] = '0;
        in_load[i]  = u_axi_rd.ar_load_r && (u_axi_rd.ar_load_idx_r == IDX_W'(i));
        later[i]    = 1'b0;
        later_stream[i] = '0;
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        logic [LIST_W-1:0] total;
        total = LIST_W'(u_axi_rd.queued_r[n]) + LIST_W'(u_axi_rd.outst_r[n]);
        pending[n] = LIST_W'(u_axi_rd.rb_valid_r && (u_axi_rd.rb_id_r == AXI_ID_W'(n)) &&
                             u_axi_rd.beat_r[n]);
        front[n] = pending[n] + LIST_W'(ar_count_r[n]);
        queued_ar[n] = '0;
        for (int p = 0; p < NUM; p++) begin
          if (LIST_W'(p) < total) begin
            occurs[element(n, p)] = occurs[element(n, p)] + 1'b1;
          end
          if ((LIST_W'(p) >= front[n]) && (LIST_W'(p) < LIST_W'(u_axi_rd.outst_r[n]))) begin
            later[element(n, p)] = 1'b1;
            later_stream[element(n, p)] = STREAM_W'(n);
          end
        end
      end
      for (int k = 0; k < AR_DEPTH; k++) begin
        if (k < int'(u_axi_rd.u_ar_fifo.count_r)) begin
          in_queue[ar_entry(k) [AR_IDX_LSB+:IDX_W]] = in_queue[ar_entry(k) [AR_IDX_LSB+:IDX_W]] +
              1'b1;
          queued_ar[ar_entry(k) [AR_ID_LSB+:AXI_ID_W]] =
              queued_ar[ar_entry(k) [AR_ID_LSB+:AXI_ID_W]] + 1'b1;
        end
      end
      for (int k = 0; k < 4; k++) begin
        if (k < int'(u_axi_rd.u_lerr_fifo.count_r)) begin
          occurs[lerr_entry(k) [IDX_W-1:0]] = occurs[lerr_entry(k) [IDX_W-1:0]] + 1'b1;
        end
      end
      for (int k = 0; k < FIFO_DEPTH; k++) begin
        if (k < int'(u_axi_rd.u_fill_fifo.count_r)) begin
          occurs[fill_entry(k) [FILL_IDX_LSB+:IDX_W]] =
              occurs[fill_entry(k) [FILL_IDX_LSB+:IDX_W]] + 1'b1;
        end
      end
    end

    always_comb begin
      if (i_rst_n && !first_r) begin
        // queues
        assert (u_axi_rd.u_ar_fifo.count_r <= 3'(AR_DEPTH));
        assert (u_axi_rd.u_ar_fifo.wr_ptr_r == 2'(u_axi_rd.u_ar_fifo.rd_ptr_r + u_axi_rd.u_ar_fifo.count_r));
        assert (u_axi_rd.u_lerr_fifo.count_r <= 3'(4));
        assert (u_axi_rd.u_lerr_fifo.wr_ptr_r ==
                2'(u_axi_rd.u_lerr_fifo.rd_ptr_r + u_axi_rd.u_lerr_fifo.count_r));
        assert (u_axi_rd.u_fill_fifo.count_r <= 3'(FIFO_DEPTH));
        assert (u_axi_rd.u_fill_fifo.wr_ptr_r ==
                2'(u_axi_rd.u_fill_fifo.rd_ptr_r + u_axi_rd.u_fill_fifo.count_r));
        assert (!u_axi_rd.ar_shown_r || (u_axi_rd.u_ar_fifo.count_r != '0));

        // ownership
        for (int i = 0; i < NUM; i++) begin
          assert (occurs[i] == 8'(u_axi_rd.check_busy_r[i]));
          assert (busy_r[i] == (u_axi_rd.check_busy_r[i] ||
                                (u_axi_rd.rq_valid_r && (IDX_W'(u_axi_rd.rq_r.mshr) == IDX_W'(i)))));
          // a read past the memory's part of its list is in exactly one of three places
          assert ((8'(u_axi_rd.discard_r[i]) + in_queue[i] + 8'(in_load[i])) == 8'(later[i]));
        end
        if (u_axi_rd.rq_valid_r) begin
          assert (!u_axi_rd.check_busy_r[IDX_W'(u_axi_rd.rq_r.mshr)]);
          assert (u_axi_rd.rq_r.addr == ADDR_W'({line_r[IDX_W'(u_axi_rd.rq_r.mshr)], 6'd0}));
          assert (u_axi_rd.rq_r.mshr < MSHR_W'(NUM));
        end

        // reads of each stream
        for (int n = 0; n < NUM_STREAMS; n++) begin
          logic [LIST_W-1:0] total;
          total = LIST_W'(u_axi_rd.queued_r[n]) + LIST_W'(u_axi_rd.outst_r[n]);
          assert (total <= LIST_W'(NUM));
          assert (front[n] <= LIST_W'(u_axi_rd.outst_r[n]));
          assert (beat_r[n] == (u_axi_rd.beat_r[n] ^ (u_axi_rd.rb_valid_r &&
                                                     (u_axi_rd.rb_id_r == AXI_ID_W'(n)))));
          assert (!beat_r[n] || (ar_count_r[n] != '0));
          if (!u_axi_rd.stale[n] && !(u_axi_rd.short_r[n] && !i_running[n])) begin
            assert (front[n] + queued_ar[n] +
                    LIST_W'(u_axi_rd.ar_load_r && (u_axi_rd.ar_load_id_r == AXI_ID_W'(n))) ==
                    LIST_W'(u_axi_rd.outst_r[n]));
          end
          for (int p = 0; p < NUM; p++) begin
            if (LIST_W'(p) < total) begin
              assert (int'(element(n, p)) < NUM);
              assert (u_axi_rd.u_addr_ram.g_model.mem_r[element(n, p)] ==
                      (ADDR_W - 6)'(line_r[element(n, p)]));
            end
            if ((LIST_W'(p) < LIST_W'(ar_count_r[n]))) begin
              assert (ar_addr_r[n][p] == line_r[element(n, p+int'(pending[n]))]);
            end
          end
          if (u_axi_rd.beat_r[n]) begin
            assert (u_axi_rd.outst_r[n] != '0);
            assert (u_axi_rd.half_r[n][7:0] == line_r[u_axi_rd.head_r[n]]);
          end
        end
        if (u_axi_rd.rb_valid_r) begin
          assert (u_axi_rd.rb_data_r[7:0] == line_r[u_axi_rd.head_r[u_axi_rd.rb_id_r]]);
        end
        if (u_axi_rd.ar_load_r) begin
          assert (int'(u_axi_rd.ar_load_idx_r) < NUM);
          assert (u_axi_rd.ar_rdata[7:0] == line_r[u_axi_rd.ar_load_idx_r]);
          assert (u_axi_rd.ar_rdata[ADDR_W-7:8] == '0);
          assert (later_stream[u_axi_rd.ar_load_idx_r] == STREAM_W'(u_axi_rd.ar_load_id_r));
          if (!u_axi_rd.stale[u_axi_rd.ar_load_id_r]) begin
            assert (u_axi_rd.ar_load_idx_r ==
                    element(int'(u_axi_rd.ar_load_id_r),
                            int'(u_axi_rd.outst_r[u_axi_rd.ar_load_id_r]) - 1));
          end
        end

        // address queue, in list order within each ID while its stream is not stale
        for (int k = 0; k < AR_DEPTH; k++) begin
          if (k < int'(u_axi_rd.u_ar_fifo.count_r)) begin
            logic [AXI_ID_W-1:0] id;
            int rank;
            id   = ar_entry(k) [AR_ID_LSB+:AXI_ID_W];
            rank = 0;
            for (int j = 0; j < AR_DEPTH; j++) begin
              if ((j < k) && (ar_entry(j) [AR_ID_LSB+:AXI_ID_W] == id)) begin
                rank = rank + 1;
              end
            end
            assert (int'(ar_entry(k) [AR_IDX_LSB+:IDX_W]) < NUM);
            assert (ar_entry(
                k
            ) [AR_ADDR_LSB+:ADDR_W-6] == (ADDR_W - 6)'(line_r[ar_entry(
                k
            ) [AR_IDX_LSB+:IDX_W]]));
            assert (later_stream[ar_entry(k) [AR_IDX_LSB+:IDX_W]] == STREAM_W'(id));
            if (!u_axi_rd.stale[id] || ((k == 0) && u_axi_rd.ar_shown_r)) begin
              assert (ar_entry(k) [AR_IDX_LSB+:IDX_W] == element(int'(id), int'(front[id]) + rank));
            end
          end
        end

        // fill and firewall queues
        for (int k = 0; k < 4; k++) begin
          if (k < int'(u_axi_rd.u_lerr_fifo.count_r)) begin
            assert (int'(lerr_entry(k) [IDX_W-1:0]) < NUM);
          end
          if (k < int'(u_axi_rd.u_fill_fifo.count_r)) begin
            assert (int'(fill_entry(k) [FILL_IDX_LSB+:IDX_W]) < NUM);
          end
        end
        for (int k = 0; k < FIFO_DEPTH; k++) begin
          if ((k < int'(u_axi_rd.u_fill_fifo.count_r)) && !fill_entry(k) [0]) begin
            assert (fill_entry(k) [1+:8] == line_r[fill_entry(k) [FILL_IDX_LSB+:IDX_W]]);
            assert (fill_entry(k) [257+:8] == line_r[fill_entry(k) [FILL_IDX_LSB+:IDX_W]]);
          end
        end
      end
    end
  end

endmodule
