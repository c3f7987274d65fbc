// Environment of the read master for the proof that its ID lists lose and duplicate nothing.
module axi_rd_check #(
    parameter int NUM = 4,
    parameter bit LEMMAS = 1'b1
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [            3:0] i_preview,
    input logic                   i_rrq_valid,
    input logic [$clog2(NUM)-1:0] i_rrq_mshr,
    input logic [            1:0] i_rrq_stream,
    input logic [            7:0] i_rrq_line,
    input logic                   i_fill_ready,
    input logic                   i_arready,
    input logic                   i_rvalid,
    input logic [            1:0] i_rid,
    input logic [            1:0] i_rresp
);

  import kv_pkg::*;

  localparam int IDX_W = $clog2(NUM);

  stream_cfg_t                  cfg         [NUM_STREAMS];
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
    end
    rrq.mshr   = MSHR_W'(i_rrq_mshr);
    rrq.stream = i_rrq_stream;
    rrq.addr   = ADDR_W'({i_rrq_line, 6'd0});
  end

  kv_axi_rd #(
      .NUM(NUM)
  ) u_axi_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stream_cfg  (cfg),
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
  logic           ar_take;
  logic           r_take;

  assign ar_take = arvalid && i_arready;
  assign r_take  = i_rvalid && rready;
  assign rdata   = AXI_DATA_W'(ar_addr_r[i_rid][0]);
  assign rlast   = beat_r[i_rid];

  always_ff @(posedge i_clk) begin
    first_r   <= 1'b0;
    preview_r <= i_preview;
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
  // free MSHRs and never two reads of one line at once, and read data comes
  // only for IDs with a read issued.
  always_comb begin
    assume (i_rst_n == !first_r);
    if (!first_r) begin
      assume (i_preview == preview_r);
    end
    if (i_rrq_valid) begin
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
  end

  // A line fill, an error fill and every MSHR in flight on two IDs at once
  // show that the environment leaves the properties something to check. With
  // four MSHRs no grant finds a second read of its stream queued, because the
  // address queue takes three reads before it holds the grant back.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (fill_valid && i_fill_ready && !fill.error);
      cover (fill_valid && i_fill_ready && fill.error);
      cover ((busy_r == '1) && (ar_count_r[0] != '0) && (ar_count_r[1] != '0));
    end
  end

  // LEMMAS
  // These make the properties provable by induction. Every MSHR in flight sits
  // exactly once in a stream list, the firewall queue or the fill queue. The
  // reads of a stream's list, from its head, are: the one whose last beat waits
  // in the beat register, those open at the memory, those in the address queue
  // and the one being loaded into it, in that order, and each carries the line
  // that the cache asked for. Held beats and queued fills carry their line too.
  if (LEMMAS) begin : g_lemmas
    localparam int LIST_W = $clog2(NUM + 1) + 1;
    localparam int AR_DEPTH = 4;
    localparam int FIFO_DEPTH = 4;
    localparam int AR_ID_LSB = ADDR_W - 6 + 4;  // queue entries are {id, line, qos}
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

    logic [LIST_W-1:0] pending  [NUM_STREAMS];
    logic [LIST_W-1:0] queued_ar[NUM_STREAMS];
    logic [LIST_W-1:0] loading  [NUM_STREAMS];
    logic [       7:0] occurs   [        NUM];

    always_comb begin
      for (int i = 0; i < NUM; i++) begin
        occurs[i] = '0;
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        logic [LIST_W-1:0] total;
        total = LIST_W'(u_axi_rd.queued_r[n]) + LIST_W'(u_axi_rd.outst_r[n]);
        for (int p = 0; p < NUM; p++) begin
          if (LIST_W'(p) < total) begin
            occurs[element(n, p)] = occurs[element(n, p)] + 1'b1;
          end
        end
        pending[n] = LIST_W'(u_axi_rd.rb_valid_r && (u_axi_rd.rb_id_r == AXI_ID_W'(n)) &&
                             u_axi_rd.beat_r[n]);
        loading[n] = LIST_W'(u_axi_rd.ar_load_r && (u_axi_rd.ar_load_id_r == AXI_ID_W'(n)));
        queued_ar[n] = '0;
      end
      for (int k = 0; k < AR_DEPTH; k++) begin
        if (k < int'(u_axi_rd.u_ar_fifo.count_r)) begin
          queued_ar[u_axi_rd.u_ar_fifo.mem_r[(int'(u_axi_rd.u_ar_fifo.rd_ptr_r) + k) % AR_DEPTH][AR_ID_LSB+:AXI_ID_W]] =
              queued_ar[u_axi_rd.u_ar_fifo.mem_r[(int'(u_axi_rd.u_ar_fifo.rd_ptr_r) + k) % AR_DEPTH][AR_ID_LSB+:AXI_ID_W]] + 1'b1;
        end
      end
      for (int k = 0; k < 4; k++) begin
        if (k < int'(u_axi_rd.u_lerr_fifo.count_r)) begin
          occurs[u_axi_rd.u_lerr_fifo.mem_r[(int'(u_axi_rd.u_lerr_fifo.rd_ptr_r) + k) % 4][IDX_W-1:0]] =
              occurs[u_axi_rd.u_lerr_fifo.mem_r[(int'(u_axi_rd.u_lerr_fifo.rd_ptr_r) + k) % 4][IDX_W-1:0]] + 1'b1;
        end
      end
      for (int k = 0; k < FIFO_DEPTH; k++) begin
        if (k < int'(u_axi_rd.u_fill_fifo.count_r)) begin
          occurs[u_axi_rd.u_fill_fifo.mem_r[(int'(u_axi_rd.u_fill_fifo.rd_ptr_r) + k) % FIFO_DEPTH][FILL_IDX_LSB+:IDX_W]] =
              occurs[u_axi_rd.u_fill_fifo.mem_r[(int'(u_axi_rd.u_fill_fifo.rd_ptr_r) + k) % FIFO_DEPTH][FILL_IDX_LSB+:IDX_W]] + 1'b1;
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

        // ownership
        for (int i = 0; i < NUM; i++) begin
          assert (occurs[i] == 8'(u_axi_rd.check_busy_r[i]));
          assert (busy_r[i] == (u_axi_rd.check_busy_r[i] ||
                                (u_axi_rd.rq_valid_r && (IDX_W'(u_axi_rd.rq_r.mshr) == IDX_W'(i)))));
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
          assert (pending[n] + LIST_W'(ar_count_r[n]) + queued_ar[n] + loading[n] ==
                  LIST_W'(u_axi_rd.outst_r[n]));
          assert (beat_r[n] == (u_axi_rd.beat_r[n] ^ (u_axi_rd.rb_valid_r &&
                                                     (u_axi_rd.rb_id_r == AXI_ID_W'(n)))));
          assert (!beat_r[n] || (ar_count_r[n] != '0));
          for (int p = 0; p < NUM; p++) begin
            if (LIST_W'(p) < total) begin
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
          assert (u_axi_rd.ar_rdata[7:0] == line_r[element(
              int'(u_axi_rd.ar_load_id_r), int'(u_axi_rd.outst_r[u_axi_rd.ar_load_id_r])-1
          )]);
          assert (u_axi_rd.ar_rdata[ADDR_W-7:8] == '0);
        end

        // address queue, in order within each ID
        for (int k = 0; k < AR_DEPTH; k++) begin
          if (k < int'(u_axi_rd.u_ar_fifo.count_r)) begin
            logic [1:0] id;
            int rank;
            id = u_axi_rd.u_ar_fifo.mem_r[(int'(u_axi_rd.u_ar_fifo.rd_ptr_r) + k) % AR_DEPTH][AR_ID_LSB+:AXI_ID_W];
            rank = 0;
            for (int j = 0; j < AR_DEPTH; j++) begin
              if ((j < k) && (u_axi_rd.u_ar_fifo.mem_r[(int'(u_axi_rd.u_ar_fifo.rd_ptr_r) + j) % AR_DEPTH][AR_ID_LSB+:AXI_ID_W] == id)) begin
                rank = rank + 1;
              end
            end
            assert (u_axi_rd.u_ar_fifo.mem_r[(int'(u_axi_rd.u_ar_fifo.rd_ptr_r) + k) % AR_DEPTH][4+:ADDR_W-6] ==
                    (ADDR_W - 6)'(line_r[element(
                int'(id), int'(pending[id])+int'(ar_count_r[id])+rank
            )]));
          end
        end

        // fill queue
        for (int k = 0; k < FIFO_DEPTH; k++) begin
          if ((k < int'(u_axi_rd.u_fill_fifo.count_r)) &&
              !u_axi_rd.u_fill_fifo.mem_r[(int'(u_axi_rd.u_fill_fifo.rd_ptr_r) + k) % FIFO_DEPTH][0]) begin
            assert (u_axi_rd.u_fill_fifo.mem_r[(int'(u_axi_rd.u_fill_fifo.rd_ptr_r) + k) % FIFO_DEPTH][1+:8] ==
                    line_r[u_axi_rd.u_fill_fifo.mem_r[(int'(u_axi_rd.u_fill_fifo.rd_ptr_r) + k) % FIFO_DEPTH][FILL_IDX_LSB+:IDX_W]]);
            assert (u_axi_rd.u_fill_fifo.mem_r[(int'(u_axi_rd.u_fill_fifo.rd_ptr_r) + k) % FIFO_DEPTH][257+:8] ==
                    line_r[u_axi_rd.u_fill_fifo.mem_r[(int'(u_axi_rd.u_fill_fifo.rd_ptr_r) + k) % FIFO_DEPTH][FILL_IDX_LSB+:IDX_W]]);
          end
        end
      end
    end
  end

endmodule
