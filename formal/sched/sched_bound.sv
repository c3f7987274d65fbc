// Service bound of a backlogged stream at the issue arbiter, for the proof.
module sched_bound
  import kv_pkg::*;
  import kv_sched_pkg::*;
#(
    parameter int TARGET = 0
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic [ NUM_STREAMS-1:0]       i_ready,
    input logic                          i_take,
    input logic [ NUM_STREAMS-1:0]       i_filling,
    input logic [ NUM_STREAMS-1:0]       i_running,
    input logic [EXEC_BEATS_W-1:0]       i_exec_beats,
    input logic [ NUM_STREAMS-1:0]       i_preview,
    input logic [ NUM_STREAMS-1:0][ 7:0] i_weight,
    input logic [ NUM_STREAMS-1:0][15:0] i_period,
    input logic [ NUM_STREAMS-1:0][ 4:0] i_depth
);

  localparam int CREDIT_W = 12;  // signed, holds 3 x 255 + 3 x 16

  // CONFIGURATION
  // Any legal class, weight and bucket of each stream, held for the whole run.
  logic                         first_r = 1'b1;
  logic [NUM_STREAMS-1:0]       preview_r;
  logic [NUM_STREAMS-1:0][ 7:0] weight_r;
  logic [NUM_STREAMS-1:0][15:0] period_r;
  logic [NUM_STREAMS-1:0][ 4:0] depth_r;

  always_ff @(posedge i_clk) begin
    first_r   <= 1'b0;
    preview_r <= i_preview;
    weight_r  <= i_weight;
    period_r  <= i_period;
    depth_r   <= i_depth;
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    if (!first_r) begin
      assume (i_preview == preview_r);
      assume (i_weight == weight_r);
      assume (i_period == period_r);
      assume (i_depth == depth_r);
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      assume (!(i_filling[n] && i_ready[n]));
      assume (i_weight[n] != '0);
      if (i_preview[n]) begin
        assume ((i_depth[n] != '0) && (i_depth[n] <= 5'd16));
        assume (i_period[n] != '0);
      end
    end
  end

  // ARBITER
  logic                ready          [NUM_STREAMS];
  logic                filling        [NUM_STREAMS];
  logic                running        [NUM_STREAMS];
  logic                preview        [NUM_STREAMS];
  logic [         7:0] weight         [NUM_STREAMS];
  logic [        15:0] period         [NUM_STREAMS];
  logic [         4:0] depth          [NUM_STREAMS];
  logic                grant_valid;
  logic [STREAM_W-1:0] grant;
  logic                grant_priority;
  logic [ TOKEN_W-1:0] tokens         [NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      ready[n]   = i_ready[n];
      filling[n] = i_filling[n];
      running[n] = i_running[n];
      preview[n] = i_preview[n];
      weight[n]  = i_weight[n];
      period[n]  = i_period[n];
      depth[n]   = i_depth[n];
    end
  end

  kv_sched_arb u_arb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ready         (ready),
      .i_filling       (filling),
      .i_running       (running),
      .i_exec_beats    (i_exec_beats),
      .i_preview       (preview),
      .i_weight        (weight),
      .i_bucket_period (period),
      .i_bucket_depth  (depth),
      .i_take          (i_take),
      .o_grant_valid   (grant_valid),
      .o_grant         (grant),
      .o_grant_priority(grant_priority),
      .o_tokens        (tokens)
  );

  logic issue;
  logic served;
  logic issue_other;

  assign issue       = i_take && grant_valid;
  assign served      = issue && (grant == STREAM_W'(TARGET));
  assign issue_other = issue && (grant != STREAM_W'(TARGET));

  // BUCKET COUNTS
  // The token gains are counted by a model of the bucket period as the
  // specification gives it, not by the arbiter's own refill signal.
  logic [15:0] count_r[NUM_STREAMS];
  logic        gain   [NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      gain[n] = i_preview[n] && (count_r[n] == i_period[n] - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (!i_rst_n || !i_preview[n] || gain[n]) begin
        count_r[n] <= '0;
      end else begin
        count_r[n] <= count_r[n] + 1'b1;
      end
    end
  end

  // BOUND
  // B is the sum of the other streams' weights plus, for each other PREVIEW
  // stream, its depth and the tokens it gains during the wait.
  logic [CREDIT_W-1:0] quanta;
  logic [CREDIT_W-1:0] credit_max;
  logic [CREDIT_W-1:0] gains;

  always_comb begin
    quanta     = '0;
    credit_max = '0;
    gains      = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (n != TARGET) begin
        quanta = quanta + CREDIT_W'(i_weight[n]);
        if (i_preview[n]) begin
          credit_max = credit_max + CREDIT_W'(i_depth[n]);
          gains      = gains + CREDIT_W'(gain[n]);
        end
      end
    end
    credit_max = credit_max + quanta;
  end

  // CREDIT
  // The credit is B minus the blocks the other streams have received during the
  // wait. It is clipped at its starting value to keep the state finite; clipping
  // only lowers it, so a credit that never goes negative shows the bound.
  logic                       waiting_r;
  logic signed [CREDIT_W-1:0] credit_r;
  logic signed [CREDIT_W-1:0] credit_base;
  logic signed [CREDIT_W-1:0] credit_nxt;

  always_comb begin
    credit_base = waiting_r ? credit_r : $signed(credit_max);
    credit_nxt  = credit_base + $signed(gains) - CREDIT_W'(issue_other);
    if (credit_nxt > $signed(credit_max)) begin
      credit_nxt = $signed(credit_max);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
      credit_r  <= '0;
    end else if ((waiting_r || i_ready[TARGET]) && !served) begin
      waiting_r <= 1'b1;
      credit_r  <= credit_nxt;
    end else begin
      waiting_r <= 1'b0;
      credit_r  <= '0;
    end
  end

  always_comb begin
    if (waiting_r) begin
      assume (i_ready[TARGET]);
    end
  end

  // PROPERTY
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      assert (!waiting_r || (credit_r >= 0));
    end
  end

  // CLOSING STEP 2
  // A model of the closing rules of the specification, with its limits of 1,024
  // beats ahead and 1,024 cycles of hold per block. Without a PREVIEW winner a
  // block is offered exactly when some stream is ready and step 2 is open.
  localparam int AHEAD_BEATS = 1024;
  localparam int HOLD_CYCLES_MAX = 1024;
  localparam int HOLD_COUNT_W = 11;

  logic [ NUM_STREAMS-1:0] priority_ready;
  logic [ NUM_STREAMS-1:0] holds;
  logic [HOLD_COUNT_W-1:0] hold_count_r   [NUM_STREAMS];
  logic                    ahead_full;
  logic                    closed;

  always_comb begin
    ahead_full = 1'b0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      priority_ready[n] = i_ready[n] && i_preview[n] && (tokens[n] != '0);
      holds[n] = i_filling[n] && i_preview[n] && (tokens[n] != '0) && (i_exec_beats != '0)
          && (hold_count_r[n] < HOLD_COUNT_W'(HOLD_CYCLES_MAX));
      ahead_full = ahead_full || (i_preview[n] && i_running[n]
          && (i_exec_beats >= EXEC_BEATS_W'(AHEAD_BEATS)));
    end
    closed = ahead_full || (holds != '0);
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (!i_rst_n || !i_preview[n] || !(i_filling[n] || i_ready[n])
          || (issue && (grant == STREAM_W'(n)))) begin
        hold_count_r[n] <= '0;
      end else if (holds[n]) begin
        hold_count_r[n] <= hold_count_r[n] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      if (priority_ready != '0) begin
        assert (grant_valid && grant_priority && priority_ready[grant]);
      end else begin
        assert (grant_valid == ((i_ready != '0) && !closed));
      end
      assert (!(i_take && (i_ready != '0) && !grant_valid) || (i_exec_beats != '0));
      for (int n = 0; n < NUM_STREAMS; n++) begin
        assert (u_arb.hold_count_r[n] == hold_count_r[n]);
        assert (hold_count_r[n] <= HOLD_COUNT_W'(HOLD_CYCLES_MAX));
      end
    end
  end

  // STRENGTHENING
  // What the round robin still owes the other streams before it reaches the
  // target, and the tokens they hold, never exceed the credit. Together with the
  // arbiter invariants below this makes the property inductive in one step.
  logic [ STREAM_W-1:0] current;
  logic [DEFICIT_W-1:0] current_deficit;
  logic [ CREDIT_W-1:0] owed;
  logic [ CREDIT_W-1:0] held;
  logic [ STREAM_W-1:0] next;
  logic                 passed;

  always_comb begin
    current         = u_arb.current_r;
    current_deficit = u_arb.deficit_r[current];
    owed            = '0;
    passed          = 1'b0;
    for (int i = 1; i < NUM_STREAMS; i++) begin
      next   = current + STREAM_W'(i);
      passed = passed || (next == STREAM_W'(TARGET));
      if (!passed) begin
        owed = owed + CREDIT_W'(i_weight[next]);
      end
    end
    if (current != STREAM_W'(TARGET)) begin
      owed = owed + CREDIT_W'(current_deficit);
    end else if (current_deficit != '0) begin
      owed = '0;
    end
    held = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if ((n != TARGET) && i_preview[n]) begin
        held = held + CREDIT_W'(tokens[n]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      assert (!waiting_r || (credit_r >= $signed(owed + held)));
      assert (!waiting_r || (credit_r <= $signed(credit_max)));
      for (int n = 0; n < NUM_STREAMS; n++) begin
        assert (u_arb.deficit_r[n] < DEFICIT_W'(i_weight[n]));
        assert (u_arb.period_count_r[n] == count_r[n]);
        if (i_preview[n]) begin
          assert (tokens[n] <= TOKEN_W'(i_depth[n]));
          assert (count_r[n] < i_period[n]);
        end else begin
          assert (tokens[n] == '0);
        end
      end
    end
  end

  // COVER
  // A wait in which the others use the whole bound shows that it is tight.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !first_r) begin
      cover (waiting_r && (credit_r == 0) && (credit_max > quanta));
    end
  end

endmodule
