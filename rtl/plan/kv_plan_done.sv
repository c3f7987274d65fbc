// Walk completion of the planner: finds the oldest finished block and reports it.
module kv_plan_done
  import kv_pkg::*;
  import kv_plan_pkg::*;
#(
    localparam int SLOTS = LOOKAHEAD,
    localparam int SLOT_IDX_W = SLOT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stream_drop[NUM_STREAMS],

    // oldest block of each stream
    input logic                  i_oldest_ok[NUM_STREAMS],
    input logic [SLOT_IDX_W-1:0] i_oldest   [NUM_STREAMS],

    // slot state
    input logic                   i_slot_valid[NUM_STREAMS][SLOTS],
    input block_t                 i_slot_blk  [NUM_STREAMS][SLOTS],
    input logic                   i_issued    [NUM_STREAMS][SLOTS],
    input logic                   i_retry     [NUM_STREAMS][SLOTS],
    input logic                   i_wait      [NUM_STREAMS][SLOTS],
    input logic                   i_lost      [NUM_STREAMS][SLOTS],
    input logic                   i_rewound   [NUM_STREAMS][SLOTS],
    input logic   [TRK_CNT_W-1:0] i_inflight  [NUM_STREAMS][SLOTS],

    // slots held by the walk engine
    input logic                  i_act_valid,
    input logic [  STREAM_W-1:0] i_act_stream,
    input logic [SLOT_IDX_W-1:0] i_act_slot,
    input logic                  i_load_valid,
    input logic [  STREAM_W-1:0] i_load_stream,
    input logic [SLOT_IDX_W-1:0] i_load_slot,
    input logic                  i_wb_valid,
    input logic [  STREAM_W-1:0] i_wb_stream,
    input logic [SLOT_IDX_W-1:0] i_wb_slot,
    input logic                  i_sent_valid,
    input logic [  STREAM_W-1:0] i_sent_stream,
    input logic [SLOT_IDX_W-1:0] i_sent_slot,

    // the slot to free
    output logic                  o_found,
    output logic [  STREAM_W-1:0] o_stream,
    output logic [SLOT_IDX_W-1:0] o_slot,

    output logic   o_walk_done_valid,
    output block_t o_walk_done
);

  // SEARCH
  // Walks are reported in block order, each only when every older block of its
  // stream has been reported. A reported block is older than the oldest walk
  // and so can never lose a line, while a younger block that has finished its
  // walk stays in the planner, where a takeover can send it back to walk again.
  always_comb begin
    o_found  = 1'b0;
    o_stream = '0;
    o_slot   = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [SLOT_IDX_W-1:0] s;
      logic                  engaged;
      s = i_oldest[n];
      engaged = (i_act_valid && (i_act_stream == STREAM_W'(n)) && (i_act_slot == s))
             || (i_wb_valid && (i_wb_stream == STREAM_W'(n)) && (i_wb_slot == s))
             || (i_load_valid && (i_load_stream == STREAM_W'(n)) && (i_load_slot == s))
             || (i_sent_valid && (i_sent_stream == STREAM_W'(n)) && (i_sent_slot == s));
      if (!o_found && i_oldest_ok[n] && i_slot_valid[n][s] && i_issued[n][s]
          && (i_inflight[n][s] == '0) && !i_rewound[n][s] && !i_retry[n][s] && !i_wait[n][s]
          && !i_lost[n][s] && !engaged) begin
        o_found  = 1'b1;
        o_stream = STREAM_W'(n);
        o_slot   = s;
      end
    end
  end

  // REPORT
  // The slot is freed when it is found, and its block is read a cycle later;
  // a block dispatched into the slot in that cycle is written only after the read.
  // The search ignores drops, to keep the drop inputs off its chain, so a block
  // found in the cycle of its stream's drop is discarded here.
  logic                  found_r;
  logic [  STREAM_W-1:0] stream_r;
  logic [SLOT_IDX_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r           <= 1'b0;
      stream_r          <= '0;
      slot_r            <= '0;
      o_walk_done_valid <= 1'b0;
      o_walk_done       <= '0;
    end else begin
      found_r           <= o_found && !i_stream_drop[o_stream];
      stream_r          <= o_stream;
      slot_r            <= o_slot;
      o_walk_done_valid <= found_r && !i_stream_drop[stream_r];
      if (found_r) begin
        o_walk_done <= i_slot_blk[stream_r][slot_r];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_order_assert
    a_report_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_found && (o_stream == STREAM_W'(n)) |-> (o_slot == i_oldest[n]));
  end
`endif

endmodule
