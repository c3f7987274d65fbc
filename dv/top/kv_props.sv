// Property checkers bound into the engine for the top-level tests.
module kv_props
  import kv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // MSHR file
    input logic              i_alloc,
    input logic [MSHR_W-1:0] i_alloc_idx,
    input logic              i_free,
    input logic [MSHR_W-1:0] i_free_idx,

    // cache to read master
    input logic     i_rrq_valid,
    input logic     i_rrq_ready,
    input rd_req_t  i_rrq,
    input logic     i_fill_valid,
    input logic     i_fill_ready,
    input rd_fill_t i_fill,

    // AXI read channels
    input logic [AXI_ID_W-1:0] i_arid,
    input logic                i_arvalid,
    input logic                i_arready,
    input logic [AXI_ID_W-1:0] i_rid,
    input logic                i_rlast,
    input logic                i_rvalid,
    input logic                i_rready
);

  typedef enum logic [1:0] {
    MSHR_FREE      = 2'd0,
    MSHR_ALLOCATED = 2'd1,
    MSHR_REQUESTED = 2'd2,
    MSHR_FILLED    = 2'd3
  } mshr_state_e;

  localparam int COUNT_W = MSHR_W + 1;

  mshr_state_e                state_r   [  NUM_MSHRS];
  logic        [STREAM_W-1:0] stream_r  [  NUM_MSHRS];
  logic        [ COUNT_W-1:0] ar_open_r [NUM_STREAMS];
  logic        [ COUNT_W-1:0] requested [NUM_STREAMS];
  logic                       rrq_take;
  logic                       fill_take;
  logic                       ar_take;
  logic                       r_done;

  assign rrq_take  = i_rrq_valid && i_rrq_ready;
  assign fill_take = i_fill_valid && i_fill_ready;
  assign ar_take   = i_arvalid && i_arready;
  assign r_done    = i_rvalid && i_rready && i_rlast;

  // MSHR LIFE
  // Every MSHR goes free, allocated, requested, filled and free again, in
  // that order, with one read request and one fill on the way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        state_r[m]  <= MSHR_FREE;
        stream_r[m] <= '0;
      end
    end else begin
      if (i_free) begin
        state_r[i_free_idx] <= MSHR_FREE;
      end
      if (i_alloc) begin
        state_r[i_alloc_idx] <= MSHR_ALLOCATED;
      end
      if (rrq_take) begin
        state_r[i_rrq.mshr]  <= MSHR_REQUESTED;
        stream_r[i_rrq.mshr] <= i_rrq.stream;
      end
      if (fill_take) begin
        state_r[i_fill.mshr] <= MSHR_FILLED;
      end
    end
  end

  // READS ON THE BUS
  // Reads of a stream open on its ID may never outnumber its requested MSHRs.
  // A completion that finds no open read is left to the memory model's checks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        ar_open_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        logic open;
        logic close;
        open  = ar_take && (i_arid == AXI_ID_W'(n));
        close = r_done && (i_rid == AXI_ID_W'(n)) && (ar_open_r[n] != '0);
        ar_open_r[n] <= ar_open_r[n] + COUNT_W'(open) - COUNT_W'(close);
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      requested[n] = '0;
    end
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (state_r[m] == MSHR_REQUESTED) begin
        requested[stream_r[m]] = requested[stream_r[m]] + 1'b1;
      end
    end
  end

  // ASSERTIONS
  a_mshr_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc |-> state_r[i_alloc_idx] == MSHR_FREE)
  else $error("MSHR %0d allocated while in use", i_alloc_idx);

  a_mshr_request_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rrq_take |-> state_r[i_rrq.mshr] == MSHR_ALLOCATED)
  else $error("read request for MSHR %0d, which is not waiting for one", i_rrq.mshr);

  a_mshr_fill_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fill_take |-> state_r[i_fill.mshr] == MSHR_REQUESTED)
  else $error("fill for MSHR %0d, which has no read open", i_fill.mshr);

  a_mshr_free_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_free |-> state_r[i_free_idx] == MSHR_FILLED)
  else $error("MSHR %0d freed before its fill", i_free_idx);

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_id
    a_id_reads_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_open_r[n] <= requested[n])
    else $error("ID %0d has %0d reads open for %0d requested MSHRs", n, ar_open_r[n], requested[n]);
  end

endmodule

bind kv_eis kv_props u_props (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_alloc     (u_cache.alloc),
    .i_alloc_idx (u_cache.free_idx),
    .i_free      (u_cache.fill_write),
    .i_free_idx  (u_cache.fill_q.mshr),
    .i_rrq_valid (rrq_valid),
    .i_rrq_ready (rrq_ready),
    .i_rrq       (rrq),
    .i_fill_valid(fill_valid),
    .i_fill_ready(fill_ready),
    .i_fill      (fill),
    .i_arid      (o_axi_arid),
    .i_arvalid   (o_axi_arvalid),
    .i_arready   (i_axi_arready),
    .i_rid       (i_axi_rid),
    .i_rlast     (i_axi_rlast),
    .i_rvalid    (i_axi_rvalid),
    .i_rready    (o_axi_rready)
);
