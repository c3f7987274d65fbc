// Status words, event counters and interrupts of the register block.
module kv_regs_status
  import kv_pkg::*;
  import kv_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // events
    input stream_event_t i_stream_event[NUM_STREAMS],
    input stream_state_e i_stream_state[NUM_STREAMS],
    input logic          i_gap_event,
    input logic          i_query_early,
    input logic          i_query_late,
    input logic          i_query_span,
    input logic          i_clamp_event [NUM_STREAMS],
    input logic          i_budget_event[NUM_STREAMS],

    // register writes
    input logic [ IRQ_W-1:0] i_irq_clear,
    input logic              i_write_irq_enable,
    // Only the enable bits of the word are written here.
    // verilator lint_off UNUSEDSIGNAL
    input logic [WORD_W-1:0] i_wdata,
    input logic [STRB_W-1:0] i_strb,
    // verilator lint_on UNUSEDSIGNAL
    input logic [       2:0] i_sts_index,

    output logic [ WORD_W-1:0] o_status_word [NUM_STREAMS],
    output logic [COUNT_W-1:0] o_gap_count,
    output logic [COUNT_W-1:0] o_early_count,
    output logic [COUNT_W-1:0] o_giveup_count,
    output logic [COUNT_W-1:0] o_span_count,
    output logic [  IRQ_W-1:0] o_irq_status,
    output logic [  IRQ_W-1:0] o_irq_enable,
    output logic               o_irq
);

  // COUNTERS
  logic [COUNT_W-1:0] frames_done_r   [NUM_STREAMS];
  logic [COUNT_W-1:0] frames_dropped_r[NUM_STREAMS];
  logic [COUNT_W-1:0] frames_skipped_r[NUM_STREAMS];
  logic [COUNT_W-1:0] clamp_count_r   [NUM_STREAMS];
  logic [COUNT_W-1:0] budget_count_r  [NUM_STREAMS];
  err_e               last_error_r    [NUM_STREAMS];
  logic [COUNT_W-1:0] gap_count_r;
  logic [COUNT_W-1:0] early_count_r;
  logic [COUNT_W-1:0] giveup_count_r;
  logic [COUNT_W-1:0] span_count_r;

  // registered events
  logic               done_event_r    [NUM_STREAMS];
  logic               dropped_event_r [NUM_STREAMS];
  logic               skipped_event_r [NUM_STREAMS];
  err_e               error_event_r   [NUM_STREAMS];
  logic               clamp_event_r   [NUM_STREAMS];
  logic               budget_event_r  [NUM_STREAMS];
  logic               gap_event_r;
  logic               early_event_r;
  logic               late_event_r;
  logic               span_event_r;

  // counts as read
  logic [COUNT_W-1:0] frames_done_view[NUM_STREAMS];
  logic [COUNT_W-1:0] frames_drop_view[NUM_STREAMS];
  logic [COUNT_W-1:0] frames_skip_view[NUM_STREAMS];
  logic [COUNT_W-1:0] clamp_count_view[NUM_STREAMS];
  logic [COUNT_W-1:0] budget_view     [NUM_STREAMS];
  err_e               last_error_view [NUM_STREAMS];

  // Counter events are registered on arrival, to keep the ports off the
  // incrementers, and are counted a cycle later. A read adds the registered
  // event to its count, so it returns what a count taken at once would hold.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_event_r   <= 1'b0;
      early_event_r <= 1'b0;
      late_event_r  <= 1'b0;
      span_event_r  <= 1'b0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        done_event_r[n]    <= 1'b0;
        dropped_event_r[n] <= 1'b0;
        skipped_event_r[n] <= 1'b0;
        error_event_r[n]   <= ERR_NONE;
        clamp_event_r[n]   <= 1'b0;
        budget_event_r[n]  <= 1'b0;
      end
    end else begin
      gap_event_r   <= i_gap_event;
      early_event_r <= i_query_early;
      late_event_r  <= i_query_late;
      span_event_r  <= i_query_span;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        done_event_r[n]    <= i_stream_event[n].frame_done;
        dropped_event_r[n] <= i_stream_event[n].frame_dropped;
        skipped_event_r[n] <= i_stream_event[n].frame_skipped;
        error_event_r[n]   <= i_stream_event[n].error;
        clamp_event_r[n]   <= i_clamp_event[n];
        budget_event_r[n]  <= i_budget_event[n];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_count_r    <= '0;
      early_count_r  <= '0;
      giveup_count_r <= '0;
      span_count_r   <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        frames_done_r[n]    <= '0;
        frames_dropped_r[n] <= '0;
        frames_skipped_r[n] <= '0;
        clamp_count_r[n]    <= '0;
        budget_count_r[n]   <= '0;
        last_error_r[n]     <= ERR_NONE;
      end
    end else begin
      if (gap_event_r) begin
        gap_count_r <= gap_count_r + 1'b1;
      end
      if (early_event_r) begin
        early_count_r <= early_count_r + 1'b1;
      end
      if (late_event_r) begin
        giveup_count_r <= giveup_count_r + 1'b1;
      end
      if (span_event_r) begin
        span_count_r <= span_count_r + 1'b1;
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (done_event_r[n]) begin
          frames_done_r[n] <= frames_done_r[n] + 1'b1;
        end
        if (dropped_event_r[n]) begin
          frames_dropped_r[n] <= frames_dropped_r[n] + 1'b1;
          last_error_r[n]     <= error_event_r[n];
        end
        if (skipped_event_r[n]) begin
          frames_skipped_r[n] <= frames_skipped_r[n] + 1'b1;
        end
        if (clamp_event_r[n]) begin
          clamp_count_r[n] <= clamp_count_r[n] + 1'b1;
        end
        if (budget_event_r[n]) begin
          budget_count_r[n] <= budget_count_r[n] + 1'b1;
        end
      end
    end
  end

  // counts as read
  always_comb begin
    o_gap_count    = gap_event_r ? gap_count_r + 1'b1 : gap_count_r;
    o_early_count  = early_event_r ? early_count_r + 1'b1 : early_count_r;
    o_giveup_count = late_event_r ? giveup_count_r + 1'b1 : giveup_count_r;
    o_span_count   = span_event_r ? span_count_r + 1'b1 : span_count_r;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      frames_done_view[n] = done_event_r[n] ? frames_done_r[n] + 1'b1 : frames_done_r[n];
      frames_drop_view[n] = dropped_event_r[n] ? frames_dropped_r[n] + 1'b1 : frames_dropped_r[n];
      frames_skip_view[n] = skipped_event_r[n] ? frames_skipped_r[n] + 1'b1 : frames_skipped_r[n];
      clamp_count_view[n] = clamp_event_r[n] ? clamp_count_r[n] + 1'b1 : clamp_count_r[n];
      budget_view[n]      = budget_event_r[n] ? budget_count_r[n] + 1'b1 : budget_count_r[n];
      last_error_view[n]  = dropped_event_r[n] ? error_event_r[n] : last_error_r[n];
    end
  end

  // STREAM STATE
  // A read decodes its word in the cycle after its setup phase, so the state is
  // registered once to show it as of the setup phase, like the counts.
  stream_state_e stream_state_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        stream_state_r[n] <= STATE_IDLE;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        stream_state_r[n] <= i_stream_state[n];
      end
    end
  end

  // STATUS WORDS
  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_status_word[n] = '0;
      case (i_sts_index)
        STS_STATUS: begin
          o_status_word[n][1:0] = stream_state_r[n];
          o_status_word[n][STATUS_ERROR_LSB+:4] = last_error_view[n];
        end
        STS_FRAMES_DONE: o_status_word[n] = frames_done_view[n];
        STS_FRAMES_DROPPED: o_status_word[n] = frames_drop_view[n];
        STS_FRAMES_SKIPPED: o_status_word[n] = frames_skip_view[n];
        STS_CLAMP_COUNT: o_status_word[n] = clamp_count_view[n];
        STS_BUDGET_COUNT: o_status_word[n] = budget_view[n];
        default: o_status_word[n] = '0;
      endcase
    end
  end

  // INTERRUPTS
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_enable_r;
  logic             irq_r;

  always_comb begin
    irq_set             = '0;
    irq_set[IRQ_GAP]    = i_gap_event;
    irq_set[IRQ_GIVEUP] = i_query_late;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      irq_set[IRQ_DONE_LSB+n] = i_stream_event[n].frame_done;
      irq_set[IRQ_DROP_LSB+n] = i_stream_event[n].frame_dropped;
    end
    irq_status_nxt = (irq_status_r & ~i_irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      if (i_write_irq_enable) begin
        irq_enable_r <= merge_lanes(WORD_W'(irq_enable_r), i_wdata, i_strb) [IRQ_W-1:0];
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq_status = irq_status_r;
  assign o_irq_enable = irq_enable_r;
  assign o_irq        = irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_span_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    span_event_r |=> span_count_r == $past(span_count_r) + 1'b1);
  logic [COUNT_W-1:0] budget_prev_r[NUM_STREAMS];
  logic               budget_seen_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      budget_prev_r[n] <= budget_count_r[n];
      budget_seen_r[n] <= i_rst_n && budget_event_r[n];
    end
  end

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_budget_checks
    a_budget_counts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      budget_seen_r[n] |-> budget_count_r[n] == budget_prev_r[n] + 1'b1);
  end
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ));
`endif

endmodule
