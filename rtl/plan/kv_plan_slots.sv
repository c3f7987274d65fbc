// Slot store of the planner: the state of every block in the lookahead and its updates.
module kv_plan_slots
  import kv_pkg::*;
  import kv_plan_pkg::*;
#(
    localparam int SLOTS = LOOKAHEAD,
    localparam int SLOT_IDX_W = SLOT_W
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_stream_drop[NUM_STREAMS],
    input logic [ROW_CNT_W-1:0] i_rows_avail [NUM_STREAMS],  // registered count

    // dispatch and footprints
    input logic                        i_plan_take,
    input block_t                      i_plan,
    input logic                        i_fp_done_valid,
    input logic       [  STREAM_W-1:0] i_fp_done_stream,
    input logic       [SLOT_IDX_W-1:0] i_fp_done_slot,
    input footprint_t                  i_fp_done_fp,

    // walk engine
    input logic                     i_load_ok,
    input logic    [  STREAM_W-1:0] i_load_stream,
    input logic    [SLOT_IDX_W-1:0] i_load_slot,
    input logic                     i_wb_valid,
    input logic    [  STREAM_W-1:0] i_wb_stream,
    input logic    [SLOT_IDX_W-1:0] i_wb_slot,
    input cursor_t                  i_wb_cur,
    input logic                     i_wb_issued,
    input logic                     i_sent_valid,
    input logic    [  STREAM_W-1:0] i_sent_stream,
    input logic    [SLOT_IDX_W-1:0] i_sent_slot,

    // responses, by the oldest lookup in flight
    input logic                        i_rsp_valid,
    input pf_status_e                  i_rsp_status,
    input logic       [  STREAM_W-1:0] i_head_stream,
    input logic       [SLOT_IDX_W-1:0] i_head_slot,
    input cursor_t                     i_head_cursor,
    input logic                        i_head_live,
    input logic                        i_rsp_live,
    input logic                        i_rsp_refuse,
    input logic                        i_is_oldest   [NUM_STREAMS][SLOTS],
    input logic                        i_wake        [NUM_STREAMS],
    input logic                        i_freed       [NUM_STREAMS],
    input logic                        i_freed_recent[NUM_STREAMS],

    // takeover
    input logic                 i_lost_valid,
    input logic [ STREAM_W-1:0] i_lost_stream,
    input logic [LOOKAHEAD-1:0] i_lost_slots,

    // walk complete
    input logic                  i_done_found,
    input logic [  STREAM_W-1:0] i_done_stream,
    input logic [SLOT_IDX_W-1:0] i_done_slot,

    output logic o_slot_valid[NUM_STREAMS][SLOTS],
    output block_t o_slot_blk[NUM_STREAMS][SLOTS],
    output logic o_fp_ready[NUM_STREAMS][SLOTS],
    output logic o_issued[NUM_STREAMS][SLOTS],  // every line sent
    output logic o_retry[NUM_STREAMS][SLOTS],  // waiting for the retry timer
    output logic o_wait[NUM_STREAMS][SLOTS],  // waiting for a freed way
    output logic o_lost[NUM_STREAMS][SLOTS],  // walk again from the start
    output logic o_retried[NUM_STREAMS][SLOTS],  // refused since its dispatch
    output logic o_rewound[NUM_STREAMS][SLOTS],  // lookups before the refusal out
    output logic [TRK_CNT_W-1:0] o_inflight[NUM_STREAMS][SLOTS],
    output cursor_t o_cursor[NUM_STREAMS][SLOTS],
    output logic o_hold[NUM_STREAMS],  // stream at its MSHR quota
    output logic [PLAN_GEN_W-1:0] o_gen[NUM_STREAMS],

    // refused line on its way to the cursor store
    output logic                  o_refuse_valid,
    output logic [  STREAM_W-1:0] o_refuse_stream,
    output logic [SLOT_IDX_W-1:0] o_refuse_slot,
    output logic                  o_refuse_ready    // row of the refused line released
);

  // A refused line's cursor reaches its slot a cycle after the answer, which
  // keeps the response port off the cursor store. The slot waits after a
  // refusal, so only the row check sees the cursor in between, and it takes
  // the line from here.
  cursor_t refuse_cur_r;
  logic    sent_here;  // a lookup of the answered slot not yet counted

  assign sent_here = i_sent_valid && (i_sent_stream == i_head_stream)
                  && (i_sent_slot == i_head_slot);

  // LOOKUPS IN FLIGHT
  // The count of each slot is found both with and without an answer, and the
  // answer port only selects, because it arrives late in the cycle.
  logic [TRK_CNT_W-1:0] inflight_rsp  [NUM_STREAMS][SLOTS];
  logic [TRK_CNT_W-1:0] inflight_idle [NUM_STREAMS][SLOTS];
  logic                 inflight_touch[NUM_STREAMS][SLOTS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        logic sent;
        logic here;
        sent = i_sent_valid && (i_sent_stream == STREAM_W'(n)) && (i_sent_slot == SLOT_IDX_W'(s));
        here = i_head_live && (i_head_stream == STREAM_W'(n)) && (i_head_slot == SLOT_IDX_W'(s));
        inflight_touch[n][s] = sent || here;
        inflight_idle[n][s] = o_inflight[n][s] + TRK_CNT_W'(sent);
        inflight_rsp[n][s] = (here && !sent) ? o_inflight[n][s] - 1'b1 : inflight_idle[n][s];
        if (here && sent) begin
          inflight_rsp[n][s] = o_inflight[n][s];
        end
      end
    end
  end

  // SLOT UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_hold[n] <= 1'b0;
        o_gen[n]  <= '0;
        for (int s = 0; s < SLOTS; s++) begin
          o_slot_valid[n][s] <= 1'b0;
          o_fp_ready[n][s]   <= 1'b0;
          o_issued[n][s]     <= 1'b0;
          o_retry[n][s]      <= 1'b0;
          o_wait[n][s]       <= 1'b0;
          o_lost[n][s]       <= 1'b0;
          o_retried[n][s]    <= 1'b0;
          o_rewound[n][s]    <= 1'b0;
          o_inflight[n][s]   <= '0;
        end
      end
    end else begin
      // dispatch
      if (i_plan_take) begin
        o_slot_valid[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]] <= 1'b1;
        o_fp_ready[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]   <= 1'b0;
        o_issued[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]     <= 1'b0;
        o_retry[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]      <= 1'b0;
        o_wait[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]       <= 1'b0;
        o_lost[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]       <= 1'b0;
        o_retried[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]    <= 1'b0;
        o_rewound[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]    <= 1'b0;
      end

      // footprints
      if (i_fp_done_valid) begin
        o_fp_ready[i_fp_done_stream][i_fp_done_slot] <= 1'b1;
      end

      // walk write-back
      if (i_wb_valid) begin
        o_issued[i_wb_stream][i_wb_slot] <= i_wb_issued;
      end

      // lookups sent and answered
      for (int n = 0; n < NUM_STREAMS; n++) begin
        for (int s = 0; s < SLOTS; s++) begin
          logic sent;
          logic answered;
          sent = i_sent_valid && (i_sent_stream == STREAM_W'(n)) && (i_sent_slot == SLOT_IDX_W'(s));
          answered = i_rsp_live && (i_head_stream == STREAM_W'(n)) && (i_head_slot == SLOT_IDX_W'(s));
          if (inflight_touch[n][s]) begin
            o_inflight[n][s] <= i_rsp_valid ? inflight_rsp[n][s] : inflight_idle[n][s];
          end
          if (answered && o_rewound[n][s] && (o_inflight[n][s] == TRK_CNT_W'(1)) && !sent) begin
            o_rewound[n][s] <= 1'b0;
          end
        end
      end

      // i_wake after a refusal
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_wake[n]) begin
          o_hold[n] <= 1'b0;
          for (int s = 0; s < SLOTS; s++) begin
            o_retry[n][s] <= 1'b0;
          end
        end
        if (i_freed[n]) begin
          for (int s = 0; s < SLOTS; s++) begin
            o_wait[n][s] <= 1'b0;
          end
        end
      end

      // A block that is loaded no longer waits, and one that lost a line starts
      // again from its first line.
      if (i_load_ok) begin
        o_wait[i_load_stream][i_load_slot] <= 1'b0;
        o_lost[i_load_stream][i_load_slot] <= 1'b0;
      end

      // The refusal mark goes when the refused line is answered PF_DONE.
      if (i_rsp_live && (i_rsp_status == PF_DONE) && !o_rewound[i_head_stream][i_head_slot]) begin
        o_retried[i_head_stream][i_head_slot] <= 1'b0;
      end

      // refusal: resume at the refused line
      // A younger block refused for a way waits for a freed way, which only a
      // retirement or an error fill gives. The oldest walk and MSHR refusals
      // retry on the timer.
      if (i_rsp_refuse) begin
        o_issued[i_head_stream][i_head_slot]  <= 1'b0;
        o_retried[i_head_stream][i_head_slot] <= 1'b1;
        if ((i_rsp_status == PF_RETRY_WAY) && !i_is_oldest[i_head_stream][i_head_slot]) begin
          o_wait[i_head_stream][i_head_slot] <= !i_freed_recent[i_head_stream];
        end else begin
          o_retry[i_head_stream][i_head_slot] <= 1'b1;
        end
        o_rewound[i_head_stream][i_head_slot] <= (o_inflight[i_head_stream][i_head_slot]
                                                      != TRK_CNT_W'(1)) || sent_here;
        if (i_rsp_status == PF_RETRY_MSHR) begin
          o_hold[i_head_stream] <= 1'b1;
        end
      end

      // takeover: the blocks that lost the line walk again
      for (int s = 0; s < SLOTS; s++) begin
        if (i_lost_valid && i_lost_slots[s] && o_slot_valid[i_lost_stream][s]) begin
          o_lost[i_lost_stream][s]   <= 1'b1;
          o_issued[i_lost_stream][s] <= 1'b0;
        end
      end

      // walk complete
      if (i_done_found) begin
        o_slot_valid[i_done_stream][i_done_slot] <= 1'b0;
      end

      // drop
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_stream_drop[n]) begin
          o_hold[n] <= 1'b0;
          o_gen[n]  <= o_gen[n] + 1'b1;
          for (int s = 0; s < SLOTS; s++) begin
            o_slot_valid[n][s] <= 1'b0;
            o_fp_ready[n][s]   <= 1'b0;
            o_issued[n][s]     <= 1'b0;
            o_retry[n][s]      <= 1'b0;
            o_wait[n][s]       <= 1'b0;
            o_lost[n][s]       <= 1'b0;
            o_retried[n][s]    <= 1'b0;
            o_rewound[n][s]    <= 1'b0;
            o_inflight[n][s]   <= '0;
          end
        end
      end
    end
  end

  // Cursors and block fields are written before their slot is marked ready, so they need no reset.
  always_ff @(posedge i_clk) begin
    if (i_plan_take) begin
      o_slot_blk[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]] <= i_plan;
    end
    if (i_fp_done_valid) begin
      o_cursor[i_fp_done_stream][i_fp_done_slot] <= start_cursor(i_fp_done_fp);
    end
    if (i_wb_valid) begin
      o_cursor[i_wb_stream][i_wb_slot] <= i_wb_cur;
    end
    if (o_refuse_valid && o_slot_valid[o_refuse_stream][o_refuse_slot]) begin
      o_cursor[o_refuse_stream][o_refuse_slot] <= refuse_cur_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_refuse_valid  <= 1'b0;
      o_refuse_stream <= '0;
      o_refuse_slot   <= '0;
    end else begin
      o_refuse_valid <= i_rsp_refuse;
      if (i_rsp_refuse) begin
        o_refuse_stream <= i_head_stream;
        o_refuse_slot   <= i_head_slot;
      end
    end
    if (i_rsp_refuse) begin
      refuse_cur_r <= i_head_cursor;
    end
  end

  assign o_refuse_ready = key_of(
      refuse_cur_r.plane, refuse_cur_r.luma_row, refuse_cur_r.chroma_row
  ) <= KEY_W'(i_rows_avail[o_refuse_stream]);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dispatch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_plan_take |-> !o_slot_valid[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]);
  // A free slot has no lookup counted, because a walk is reported only with
  // none and a drop clears the counts, so a dispatch leaves the count alone.
  a_dispatch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_plan_take |-> (o_inflight[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]] == '0));
  // An answer never meets an empty count, and the count of a slot never wraps.
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_inflight_assert
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      a_answer_counted :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rsp_live && (i_head_stream == STREAM_W'(n)) && (i_head_slot == SLOT_IDX_W'(s))
        |-> (o_inflight[n][s] != '0));
      a_inflight_no_wrap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inflight_touch[n][s] && !i_rsp_valid |-> (inflight_idle[n][s] >= o_inflight[n][s]));
    end
  end
`endif

endmodule
