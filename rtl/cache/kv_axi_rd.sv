// AXI read master: line reads per MSHR, per-stream ID lists and discard of overwritten frames.
module kv_axi_rd
  import kv_pkg::*;
  import kv_cache_pkg::*;
#(
    parameter int NUM = NUM_MSHRS,  // power of two
    localparam int IDX_W = $clog2(NUM),
    localparam int CNT_W = $clog2(NUM + 1)
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input stream_cfg_t i_stream_cfg[NUM_STREAMS],

    // producers and frames
    input logic   [NUM_SOURCES-1:0]                i_sof,
    input logic   [NUM_SOURCES-1:0][BUF_IDX_W-1:0] i_sof_buf,
    input frame_t                                  i_frame      [NUM_STREAMS],
    input logic                                    i_frame_start[NUM_STREAMS],
    input logic   [  ROW_CNT_W-1:0]                i_rows_avail [NUM_STREAMS],

    // cache side
    input  logic     i_rrq_valid,
    output logic     o_rrq_ready,
    input  rd_req_t  i_rrq,
    output logic     o_fill_valid,
    input  logic     i_fill_ready,
    output rd_fill_t o_fill,

    // scheduler side
    output logic o_rd_err_valid[NUM_STREAMS],
    output err_e o_rd_err_code [NUM_STREAMS],
    output logic o_rd_busy     [NUM_STREAMS],

    // AXI read address
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [  ADDR_W-1:0] o_axi_araddr,
    output logic [         7:0] o_axi_arlen,
    output logic [         2:0] o_axi_arsize,
    output logic [         1:0] o_axi_arburst,
    output logic [         3:0] o_axi_arcache,
    output logic [         2:0] o_axi_arprot,
    output logic [         3:0] o_axi_arqos,
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,

    // AXI read data
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    // OKAY and EXOKAY both complete a read, so only bit 1 is read.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [           1:0] i_axi_rresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready
);

  localparam int LADDR_W = ADDR_W - 6;  // line address
  localparam int AR_DEPTH = 4;
  localparam int AR_CNT_W = $clog2(AR_DEPTH + 1);
  localparam int LERR_DEPTH = 4;
  localparam int FILL_DEPTH = 4;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [IDX_W-1:0]    idx;
    logic [LADDR_W-1:0]  addr;
    logic [3:0]          qos;
  } ar_entry_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [IDX_W-1:0]    idx;
  } lerr_entry_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [IDX_W-1:0]    idx;
    logic [LINE_W-1:0]   data;
    logic                error;
  } fill_entry_t;

  // STREAM SETTINGS
  logic                                   preview_r       [NUM_STREAMS];

  // REQUEST INTAKE
  logic                                   rrq_take;
  logic                                   rq_valid_r;
  rd_req_t                                rq_r;
  logic                                   rb_valid_r;
  logic        [            AXI_ID_W-1:0] rb_id_r;
  logic        [          AXI_DATA_W-1:0] rb_data_r;
  logic                                   rb_error_r;
  logic                                   rb_last_r;
  logic                                   accept;
  logic        [            STREAM_W-1:0] acc_stream;
  logic        [               IDX_W-1:0] acc_idx;
  logic                                   acc_in_window;
  logic                                   acc_list;
  logic                                   acc_local;
  logic                                   lerr_ready;
  logic                                   lerr_valid;
  lerr_entry_t                            lerr_head;
  logic                                   lerr_pop;
  logic        [$clog2(LERR_DEPTH+1)-1:0] lerr_count;
  logic        [$clog2(FILL_DEPTH+1)-1:0] fill_count;
  logic                                   ar_push_ready;

  // LISTS
  logic        [               IDX_W-1:0] next_r          [        NUM];
  logic        [               IDX_W-1:0] head_r          [NUM_STREAMS];
  logic        [               IDX_W-1:0] issue_r         [NUM_STREAMS];
  logic        [               IDX_W-1:0] tail_r          [NUM_STREAMS];
  logic        [               CNT_W-1:0] queued_r        [NUM_STREAMS];
  logic        [               CNT_W-1:0] outst_r         [NUM_STREAMS];
  logic        [                 CNT_W:0] busy_cnt_r      [NUM_STREAMS];

  // ISSUE
  logic                                   grant;
  logic        [            STREAM_W-1:0] grant_stream;
  logic        [               IDX_W-1:0] grant_idx;
  logic                                   grant_discard;
  logic                                   ar_load_r;
  logic        [            AXI_ID_W-1:0] ar_load_id_r;
  logic        [                     3:0] ar_load_qos_r;
  logic        [             LADDR_W-1:0] ar_rdata;
  logic        [            AR_CNT_W-1:0] ar_count;
  ar_entry_t                              ar_push_data;
  ar_entry_t                              ar_head;
  logic                                   ar_ready_en_r;
  logic                                   ar_pop_valid;
  logic                                   ar_pop;
  logic        [               IDX_W-1:0] ar_load_idx_r;
  logic                                   ar_shown_r;

  // ROWS NOT RELEASED
  logic                                   held            [NUM_STREAMS];
  logic                                   short_r         [NUM_STREAMS];

  // OVERWRITTEN FRAMES
  logic                                   stale           [NUM_STREAMS];
  logic                                   head_discard;
  logic        [                 NUM-1:0] discard_r;
  logic                                   local_any;
  logic        [            STREAM_W-1:0] local_stream;
  logic                                   local_pop;

  // READ DATA
  logic                                   r_take;
  logic        [            STREAM_W-1:0] r_stream;
  logic                                   r_error;
  logic                                   r_done;
  logic                                   beat_r          [NUM_STREAMS];
  logic                                   half_err_r      [NUM_STREAMS];
  logic        [          AXI_DATA_W-1:0] half_r          [NUM_STREAMS];
  logic                                   fill_push;
  logic                                   fill_push_ready;
  fill_entry_t                            fill_push_data;
  logic                                   fill_pop_valid;
  fill_entry_t                            fill_head;
  logic                                   fill_pop;
  logic                                   line_error;

  // STREAM SETTINGS
  // Settings reach the master through a register, one cycle after a change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview_r[n] <= i_stream_cfg[n].cls == CLASS_PREVIEW;
      end
    end
  end

  // REQUEST INTAKE
  // A request is registered first and placed in the next cycle. Requests are
  // taken whenever the local error queue has room for them, because every
  // stream's list can hold all MSHRs.
  assign o_rrq_ready = ar_ready_en_r && ((32'(lerr_count) + 32'(rq_valid_r)) < LERR_DEPTH);
  assign rrq_take = i_rrq_valid && o_rrq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
    end else begin
      rq_valid_r <= rrq_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rrq_take) begin
      rq_r <= i_rrq;
    end
  end

  assign accept = rq_valid_r;
  assign acc_stream = rq_r.stream;
  assign acc_idx = IDX_W'(rq_r.mshr);
  assign acc_list = accept && acc_in_window;
  assign acc_local = accept && !acc_in_window;

  kv_ram_1r1w #(
      .WIDTH(LADDR_W),
      .DEPTH(NUM)
  ) u_addr_ram (
      .i_clk    (i_clk),
      .i_wr_en  (acc_list),
      .i_wr_addr(acc_idx),
      .i_wr_data(rq_r.addr[ADDR_W-1:6]),
      .i_rd_en  (grant),
      .i_rd_addr(grant_idx),
      .o_rd_data(ar_rdata)
  );

  // ROWS NOT RELEASED
  // Reads of a stream that stops running while held complete without a bus read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        short_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_frame[n].running) begin
          short_r[n] <= held[n];
        end
      end
    end
  end

  kv_fifo #(
      .WIDTH($bits(lerr_entry_t)),
      .DEPTH(LERR_DEPTH)
  ) u_lerr_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(acc_local),
      .o_push_ready(lerr_ready),
      .i_push_data ({acc_stream, acc_idx}),
      .o_pop_valid (lerr_valid),
      .i_pop_ready (lerr_pop),
      .o_pop_data  (lerr_head),
      .o_count     (lerr_count)
  );

  // ISSUE
  kv_axi_rd_issue #(
      .NUM(NUM)
  ) u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (ar_ready_en_r),
      .i_ar_room      ((32'(ar_count) + 32'(ar_load_r)) < (AR_DEPTH - 1)),
      .i_preview      (preview_r),
      .i_frame        (i_frame),
      .i_rows_avail   (i_rows_avail),
      .i_list_stream  (acc_stream),
      .i_list         (acc_list),
      .i_list_need    (rq_r.need),
      .i_queued       (queued_r),
      .i_issue        (issue_r),
      .i_stale        (stale),
      .i_short        (short_r),
      .o_held         (held),
      .o_grant        (grant),
      .o_grant_stream (grant_stream),
      .o_grant_idx    (grant_idx),
      .o_grant_discard(grant_discard)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_load_r     <= 1'b0;
      ar_ready_en_r <= 1'b0;
    end else begin
      ar_load_r     <= grant && !grant_discard;
      ar_ready_en_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant) begin
      ar_load_id_r  <= AXI_ID_W'(grant_stream);
      ar_load_idx_r <= grant_idx;
      ar_load_qos_r <= preview_r[grant_stream] ? QOS_PREVIEW : QOS_BULK;
    end
  end

  assign ar_push_data.id   = ar_load_id_r;
  assign ar_push_data.idx  = ar_load_idx_r;
  assign ar_push_data.addr = ar_rdata;
  assign ar_push_data.qos  = ar_load_qos_r;

  kv_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(ar_load_r),
      .o_push_ready(ar_push_ready),
      .i_push_data (ar_push_data),
      .o_pop_valid (ar_pop_valid),
      .i_pop_ready (ar_pop),
      .o_pop_data  (ar_head),
      .o_count     (ar_count)
  );

  // A head already shown stays on AR until it is taken, as AXI requires. A head
  // of a stale stream that was never shown leaves the queue without a bus read.
  assign head_discard  = ar_ready_en_r && ar_pop_valid && stale[ar_head.id] && !ar_shown_r;
  assign o_axi_arvalid = ar_ready_en_r && ar_pop_valid && !head_discard;
  assign ar_pop        = (o_axi_arvalid && i_axi_arready) || head_discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_shown_r <= 1'b0;
    end else begin
      ar_shown_r <= o_axi_arvalid && !i_axi_arready;
    end
  end

  assign o_axi_arid    = ar_head.id;
  assign o_axi_araddr  = {ar_head.addr, 6'd0};
  assign o_axi_arlen   = 8'd1;
  assign o_axi_arsize  = 3'd5;
  assign o_axi_arburst = 2'b01;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot  = 3'b000;
  assign o_axi_arqos   = ar_head.qos;

  // READ DATA
  // A beat is registered first and handled in the next cycle, so a beat is
  // taken only while the fill queue has room for it and the one registered
  // before, with one entry kept for a firewall error of the same cycle.
  // A line completes on its second beat; the first beat waits per ID, so
  // beats of different IDs may interleave.
  assign o_axi_rready = ar_ready_en_r && ((32'(fill_count) + 32'(rb_valid_r)) < (FILL_DEPTH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_valid_r <= 1'b0;
    end else begin
      rb_valid_r <= i_axi_rvalid && o_axi_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid && o_axi_rready) begin
      rb_id_r    <= i_axi_rid;
      rb_data_r  <= i_axi_rdata;
      rb_error_r <= i_axi_rresp[1];
      rb_last_r  <= i_axi_rlast;
    end
  end

  assign r_take = rb_valid_r;
  assign r_stream = STREAM_W'(rb_id_r);
  assign r_error = rb_error_r;
  assign r_done = r_take && beat_r[r_stream];
  assign line_error = r_error || half_err_r[r_stream];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        beat_r[n]     <= 1'b0;
        half_err_r[n] <= 1'b0;
      end
    end else if (r_take) begin
      beat_r[r_stream]     <= !beat_r[r_stream];
      half_err_r[r_stream] <= r_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take && !beat_r[r_stream]) begin
      half_r[r_stream] <= rb_data_r;
    end
  end

  // DISCARDED READS
  // A discarded read completes once it is the oldest read of its list, so the
  // read data of the same ID still finds its own MSHR at the head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
    end else begin
      if (grant_discard) begin
        discard_r[grant_idx] <= 1'b1;
      end
      if (head_discard) begin
        discard_r[ar_head.idx] <= 1'b1;
      end
      if (local_pop) begin
        discard_r[head_r[local_stream]] <= 1'b0;
      end
    end
  end

  always_comb begin
    local_any    = 1'b0;
    local_stream = '0;
    for (int n = NUM_STREAMS - 1; n >= 0; n--) begin
      if ((outst_r[n] != '0) && discard_r[head_r[n]]) begin
        local_any    = 1'b1;
        local_stream = STREAM_W'(n);
      end
    end
  end

  // FILLS
  // Read data goes first, then firewall errors, then discarded reads.
  always_comb begin
    fill_push_data.stream = r_stream;
    fill_push_data.idx    = head_r[r_stream];
    fill_push_data.data   = {rb_data_r, half_r[r_stream]};
    fill_push_data.error  = line_error;
    fill_push             = r_done;
    lerr_pop              = 1'b0;
    local_pop             = 1'b0;
    if (!r_done && ((32'(fill_count) + 1) < FILL_DEPTH)) begin
      if (lerr_valid) begin
        fill_push_data.stream = lerr_head.stream;
        fill_push_data.idx    = lerr_head.idx;
        fill_push_data.data   = '0;
        fill_push_data.error  = 1'b1;
        fill_push             = 1'b1;
        lerr_pop              = 1'b1;
      end else if (local_any) begin
        fill_push_data.stream = local_stream;
        fill_push_data.idx    = head_r[local_stream];
        fill_push_data.data   = '0;
        fill_push_data.error  = 1'b1;
        fill_push             = 1'b1;
        local_pop             = 1'b1;
      end
    end
  end

  kv_fifo #(
      .WIDTH($bits(fill_entry_t)),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fill_push),
      .o_push_ready(fill_push_ready),
      .i_push_data (fill_push_data),
      .o_pop_valid (fill_pop_valid),
      .i_pop_ready (i_fill_ready),
      .o_pop_data  (fill_head),
      .o_count     (fill_count)
  );

  assign o_fill_valid = fill_pop_valid;
  assign o_fill.mshr  = MSHR_W'(fill_head.idx);
  assign o_fill.data  = fill_head.data;
  assign o_fill.error = fill_head.error;
  assign fill_pop     = fill_pop_valid && i_fill_ready;

  // STREAM LISTS
  // Each stream keeps its reads in one list: outstanding ones from the head,
  // queued ones from the issue pointer to the tail. Read data of an ID always
  // belongs to the head.
  always_ff @(posedge i_clk) begin
    if (acc_list && ((queued_r[acc_stream] != '0) || (outst_r[acc_stream] != '0))) begin
      next_r[tail_r[acc_stream]] <= acc_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        head_r[n]   <= '0;
        issue_r[n]  <= '0;
        tail_r[n]   <= '0;
        queued_r[n] <= '0;
        outst_r[n]  <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        logic app;
        logic gr;
        logic pop;
        logic [CNT_W:0] total;
        app = acc_list && (acc_stream == STREAM_W'(n));
        gr = grant && (grant_stream == STREAM_W'(n));
        pop   = (r_done && (r_stream == STREAM_W'(n))) || (local_pop && (local_stream == STREAM_W'(n)));
        total = (CNT_W + 1)'(queued_r[n]) + (CNT_W + 1)'(outst_r[n]);

        if (app && ((total - (CNT_W + 1)'(pop)) == '0)) begin
          head_r[n] <= acc_idx;
        end else if (pop) begin
          head_r[n] <= next_r[head_r[n]];
        end

        if (gr && (queued_r[n] > CNT_W'(1))) begin
          issue_r[n] <= next_r[issue_r[n]];
        end else if (app && ((queued_r[n] - CNT_W'(gr)) == '0)) begin
          issue_r[n] <= acc_idx;
        end

        if (app) begin
          tail_r[n] <= acc_idx;
        end

        queued_r[n] <= queued_r[n] + CNT_W'(app) - CNT_W'(gr);
        outst_r[n]  <= outst_r[n] + CNT_W'(gr) - CNT_W'(pop);
      end
    end
  end

  // BUSY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        busy_cnt_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        busy_cnt_r[n] <= busy_cnt_r[n] + (CNT_W + 1)'(rrq_take && (i_rrq.stream == STREAM_W'(n))) -
                         (CNT_W + 1)'(fill_pop && (fill_head.stream == STREAM_W'(n)));
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_rd_busy[n] = busy_cnt_r[n] != '0;
    end
  end

  // STREAM CHECKS
  kv_axi_rd_guard #(
      .NUM(NUM)
  ) u_guard (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stream_cfg   (i_stream_cfg),
      .i_sof          (i_sof),
      .i_sof_buf      (i_sof_buf),
      .i_frame        (i_frame),
      .i_frame_start  (i_frame_start),
      .o_stale        (stale),
      .i_accept       (accept),
      .i_acc_stream   (acc_stream),
      .i_acc_addr     (rq_r.addr),
      .o_acc_in_window(acc_in_window),
      .i_grant        (grant),
      .i_grant_stream (grant_stream),
      .i_grant_idx    (grant_idx),
      .i_done         (r_done),
      .i_done_stream  (r_stream),
      .i_done_error   (line_error),
      .i_done_next_idx(next_r[head_r[r_stream]]),
      .i_queued       (queued_r),
      .i_outst        (outst_r),
      .o_rd_err_valid (o_rd_err_valid),
      .o_rd_err_code  (o_rd_err_code)
  );

  // CHECKS
  // The proof and the simulation assertions share these checks. Every request
  // taken is listed once, in its stream's list, the firewall queue or the fill
  // queue, until its fill is taken, and no fill names an MSHR not in flight.
`ifdef FORMAL
  `define KV_AXI_RD_CHECKS
`elsif SYNTHESIS
`else
  `define KV_AXI_RD_CHECKS
`endif

`ifdef KV_AXI_RD_CHECKS
  logic [NUM-1:0] check_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_busy_r <= '0;
    end else begin
      if (accept) begin
        check_busy_r[acc_idx] <= 1'b1;
      end
      if (fill_pop) begin
        check_busy_r[fill_head.idx] <= 1'b0;
      end
    end
  end

  function automatic logic lists_sound();
    logic [  NUM-1:0] seen;
    logic [CNT_W+2:0] placed;
    seen   = '0;
    placed = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [IDX_W-1:0] cur;
      logic [  CNT_W:0] total;
      cur    = head_r[n];
      total  = (CNT_W + 1)'(queued_r[n]) + (CNT_W + 1)'(outst_r[n]);
      placed = placed + (CNT_W + 3)'(total);
      for (int k = 0; k < NUM; k++) begin
        if ((CNT_W + 1)'(k) < total) begin
          if (seen[cur] || !check_busy_r[cur]) begin
            return 1'b0;
          end
          if (((CNT_W + 1)'(k) == (CNT_W + 1)'(outst_r[n])) && (cur != issue_r[n])) begin
            return 1'b0;
          end
          if (((CNT_W + 1)'(k) == total - 1'b1) && (cur != tail_r[n])) begin
            return 1'b0;
          end
          seen[cur] = 1'b1;
          cur = next_r[cur];
        end
      end
    end
    return (placed + (CNT_W + 3)'(lerr_count) + (CNT_W + 3)'(fill_count)) ==
           (CNT_W + 3)'($countones(
        check_busy_r
    ));
  endfunction
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (lists_sound());
      assert (!fill_pop || check_busy_r[fill_head.idx]);
      assert (!accept || !check_busy_r[acc_idx]);
      assert (!r_take || (outst_r[r_stream] != '0));
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lists_sound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lists_sound());
  a_fill_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_pop |-> check_busy_r[fill_head.idx]);
  a_request_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !check_busy_r[acc_idx]);
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> outst_r[r_stream] != '0);
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_take |-> rb_last_r == beat_r[r_stream]);
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      ar_head
  ));
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill
  ));
  a_ar_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_load_r |-> ar_push_ready);
  a_lerr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(lerr_count) <= LERR_DEPTH && int'(fill_count) <= FILL_DEPTH);
  a_lerr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_local |-> lerr_ready);
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_push |-> fill_push_ready);
  a_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rrq_take |-> int'(i_rrq.mshr) < NUM);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !ar_ready_en_r |-> !o_axi_rready && !o_rrq_ready);
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !ar_ready_en_r |-> !o_axi_arvalid);

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_stale_checks
    a_stale_not_shown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !ar_shown_r |-> !stale[o_axi_arid]);
    a_data_not_discarded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_done && (r_stream == STREAM_W'(n)) |-> !discard_r[head_r[n]]);
    a_start_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_start[n] |-> (queued_r[n] == '0) && (outst_r[n] == '0));
  end
`endif

  `undef KV_AXI_RD_CHECKS

endmodule
