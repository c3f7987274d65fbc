// Issue arbiter: PREVIEW priority under token buckets, deficit round robin for the rest.
module kv_sched_arb
  import kv_pkg::*;
  import kv_sched_pkg::*;
#(
    parameter int HOLD_LIMIT  = HOLD_CYCLES,
    parameter int AHEAD_LIMIT = EXEC_AHEAD
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_ready         [NUM_STREAMS],
    input  logic                    i_filling       [NUM_STREAMS],  // walked head waits for fills
    input  logic                    i_running       [NUM_STREAMS],
    input  logic [EXEC_BEATS_W-1:0] i_exec_beats,                   // issued, not retired
    input  logic                    i_preview       [NUM_STREAMS],  // enabled PREVIEW stream
    input  logic [             7:0] i_weight        [NUM_STREAMS],
    input  logic [            15:0] i_bucket_period [NUM_STREAMS],
    input  logic [             4:0] i_bucket_depth  [NUM_STREAMS],
    input  logic                    i_take,                         // the offer is free this cycle
    output logic                    o_grant_valid,
    output logic [    STREAM_W-1:0] o_grant,
    output logic                    o_grant_priority,
    output logic [     TOKEN_W-1:0] o_tokens        [NUM_STREAMS]
);

  // STATE
  logic [  TOKEN_W-1:0] tokens_r        [NUM_STREAMS];
  logic [         15:0] period_count_r  [NUM_STREAMS];
  logic [DEFICIT_W-1:0] deficit_r       [NUM_STREAMS];
  logic [ STREAM_W-1:0] current_r;
  logic [ STREAM_W-1:0] priority_next_r;

  localparam int HOLD_W = $clog2(HOLD_LIMIT + 1);

  logic [     HOLD_W-1:0] hold_count_r     [NUM_STREAMS];

  // REQUESTS
  logic [NUM_STREAMS-1:0] priority_request;
  logic [NUM_STREAMS-1:0] drr_request;
  logic [NUM_STREAMS-1:0] hold_request;
  logic [   STREAM_W-1:0] priority_winner;
  logic [   STREAM_W-1:0] drr_winner;
  logic                   stay;
  logic                   issue;
  logic                   exec_busy;
  logic                   preview_running;
  logic                   ahead_full;
  logic                   drr_open;

  // A PREVIEW stream whose walked head waits for its fills holds step 2 while
  // execute still has issued work, so a BULK block does not enter ahead of it
  // and the hold never idles execute. While a PREVIEW stream runs, step 2 also
  // keeps no more than AHEAD_LIMIT beats queued in execute.
  always_comb begin
    exec_busy       = i_exec_beats != '0;
    preview_running = 1'b0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      priority_request[n] = i_ready[n] && i_preview[n] && (tokens_r[n] != '0);
      drr_request[n] = i_ready[n];
      hold_request[n]     = i_filling[n] && i_preview[n] && (tokens_r[n] != '0) && exec_busy
          && (hold_count_r[n] != HOLD_W'(HOLD_LIMIT));
      preview_running = preview_running || (i_preview[n] && i_running[n]);
    end
    ahead_full       = preview_running && (i_exec_beats >= EXEC_BEATS_W'(AHEAD_LIMIT));
    drr_open         = (hold_request == '0) && !ahead_full;
    priority_winner  = rr_pick(priority_request, priority_next_r);
    stay             = drr_request[current_r] && (deficit_r[current_r] != '0);
    drr_winner       = stay ? current_r : rr_pick(drr_request, current_r + 1'b1);
    o_grant_priority = priority_request != '0;
    o_grant_valid    = o_grant_priority || (drr_open && (drr_request != '0));
    o_grant          = o_grant_priority ? priority_winner : drr_winner;
    issue            = i_take && o_grant_valid;
  end

  // HOLD LIMIT
  // The count of one head restarts when the stream issues, when its head is
  // neither walked nor ready (drop, drain, abort, end of frame) and when it is no
  // longer an enabled PREVIEW stream. It does not restart when the head becomes
  // ready, so one head never holds for more than HOLD_LIMIT cycles.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (!i_rst_n || !i_preview[n] || !(i_filling[n] || i_ready[n])
          || (issue && (o_grant == STREAM_W'(n)))) begin
        hold_count_r[n] <= '0;
      end else if (hold_request[n]) begin
        hold_count_r[n] <= hold_count_r[n] + 1'b1;
      end
    end
  end

  // TOKEN BUCKETS
  // Both outcomes of the grant are prepared from the state, so the late grant only
  // selects between them.
  logic [    TOKEN_W-1:0] tokens_keep [NUM_STREAMS];
  logic [    TOKEN_W-1:0] tokens_spent[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] refill;
  logic [NUM_STREAMS-1:0] spend;

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      refill[n] = i_preview[n] && (period_count_r[n] + 1'b1 >= i_bucket_period[n]);
      spend[n] = issue && o_grant_priority && (priority_winner == STREAM_W'(n));
      tokens_keep[n] = tokens_r[n] + TOKEN_W'(refill[n]);
      if (tokens_keep[n] > i_bucket_depth[n]) begin
        tokens_keep[n] = i_bucket_depth[n];
      end
      tokens_spent[n] = tokens_r[n] - TOKEN_W'(!refill[n]);
      if (tokens_spent[n] > i_bucket_depth[n]) begin
        tokens_spent[n] = i_bucket_depth[n];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        tokens_r[n]       <= '0;
        period_count_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (!i_preview[n]) begin
          tokens_r[n]       <= '0;
          period_count_r[n] <= '0;
        end else begin
          period_count_r[n] <= refill[n] ? '0 : period_count_r[n] + 1'b1;
          tokens_r[n]       <= spend[n] ? tokens_spent[n] : tokens_keep[n];
        end
      end
    end
  end

  // DEFICIT ROUND ROBIN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r       <= '0;
      priority_next_r <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        deficit_r[n] <= '0;
      end
    end else if (issue && o_grant_priority) begin
      priority_next_r <= priority_winner + 1'b1;
    end else if (issue && stay) begin
      deficit_r[current_r] <= deficit_r[current_r] - 1'b1;
    end else if (issue) begin
      current_r <= drr_winner;
      deficit_r[drr_winner] <= (i_weight[drr_winner] == '0) ? '0 : i_weight[drr_winner] - 1'b1;
    end
  end

  assign o_tokens = tokens_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [4:0] depth_d_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    depth_d_r <= i_bucket_depth;
  end

  // Service bound: while a stream keeps a ready block, the others receive at most
  // their quanta, the tokens they held and the tokens they gain meanwhile.
  logic [15:0] wait_others_r [NUM_STREAMS];
  logic [15:0] wait_refills_r[NUM_STREAMS];
  logic [15:0] wait_bound    [NUM_STREAMS];
  logic [15:0] others_refill [NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      others_refill[n] = '0;
      for (int m = 0; m < NUM_STREAMS; m++) begin
        if ((m != n) && refill[m]) begin
          others_refill[n] = others_refill[n] + 1'b1;
        end
      end
      wait_bound[n] = wait_refills_r[n];
      for (int m = 0; m < NUM_STREAMS; m++) begin
        if (m != n) begin
          wait_bound[n] = wait_bound[n] + ((i_weight[m] == '0) ? 16'd1 : 16'(i_weight[m]));
          if (i_preview[m]) begin
            wait_bound[n] = wait_bound[n] + 16'(i_bucket_depth[m]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (!i_rst_n || !i_ready[n] || (issue && (o_grant == STREAM_W'(n)))) begin
        wait_others_r[n]  <= '0;
        wait_refills_r[n] <= '0;
      end else begin
        wait_others_r[n]  <= wait_others_r[n] + 16'(issue);
        wait_refills_r[n] <= wait_refills_r[n] + others_refill[n];
      end
    end
  end

  // A cycle with a free offer and a ready block issues nothing only while
  // execute has issued work, so neither the hold nor the cap idles execute.
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take && (drr_request != '0) && !o_grant_valid |-> exec_busy)
  else $error("a ready block was held with execute empty");

  a_priority_never_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (priority_request != '0) |-> o_grant_valid && o_grant_priority)
  else $error("a PREVIEW block with a token was held");

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_assert
    a_service_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_others_r[n] <= wait_bound[n])
    else $error("stream %0d waited past its service bound", n);

    a_tokens_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (tokens_r[n] <= depth_d_r[n]) || (tokens_r[n] == '0))
    else $error("stream %0d: tokens above the bucket depth", n);

    a_hold_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_count_r[n] <= HOLD_W'(HOLD_LIMIT))
    else $error("stream %0d held past its limit", n);

    a_grant_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     issue && (o_grant == STREAM_W'(n)) |-> i_ready[n])
    else $error("grant to stream %0d without a ready block", n);
  end
`endif

endmodule
