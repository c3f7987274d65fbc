// Service bound of a backlogged stream at the issue arbiter, for the proof.
module sched_bound #(
  parameter int TARGET = 0,
  parameter int PERIOD = 3,
  parameter logic [3:0] PREVIEW = 4'b0101,
  parameter int W0 = 1,
  parameter int W1 = 2,
  parameter int W2 = 3,
  parameter int W3 = 2,
  parameter int D0 = 2,
  parameter int D1 = 2,
  parameter int D2 = 1,
  parameter int D3 = 2
) (
  input logic       i_clk,
  input logic       i_rst_n,
  input logic [3:0] i_ready,
  input logic       i_take
);

  import kv_pkg::*;

  localparam int CNT_W = 6;
  localparam int WEIGHTS[4] = '{W0, W1, W2, W3};
  localparam int DEPTHS[4] = '{D0, D1, D2, D3};

  // ARBITER
  logic                ready   [NUM_STREAMS];
  logic                preview [NUM_STREAMS];
  logic [         7:0] weight  [NUM_STREAMS];
  logic [        15:0] period  [NUM_STREAMS];
  logic [         4:0] depth   [NUM_STREAMS];
  logic                grant_valid;
  logic [STREAM_W-1:0] grant;
  logic                grant_priority;
  logic [         4:0] tokens  [NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      ready[n]   = i_ready[n];
      preview[n] = PREVIEW[n];
      weight[n]  = 8'(WEIGHTS[n]);
      period[n]  = 16'(PERIOD);
      depth[n]   = 5'(DEPTHS[n]);
    end
  end

  kv_sched_arb u_arb (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_ready         (ready),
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
  assign issue  = i_take && grant_valid;
  assign served = issue && (grant == STREAM_W'(TARGET));

  // WAIT ACCOUNTING
  // The wait starts when the target has a ready block and ends when it is issued.
  // A bucket gains at most one token per PERIOD cycles, so over the wait each
  // other PREVIEW stream can win at most its depth plus the periods that elapsed
  // plus one.
  localparam int QUANTA = W0 + W1 + W2 + W3 - WEIGHTS[TARGET];
  localparam int DEPTH_SUM = (PREVIEW[0] && TARGET != 0 ? D0 : 0) + (PREVIEW[1] && TARGET != 1 ? D1 : 0)
      + (PREVIEW[2] && TARGET != 2 ? D2 : 0) + (PREVIEW[3] && TARGET != 3 ? D3 : 0);
  localparam int BUCKETS = (PREVIEW[0] && TARGET != 0 ? 1 : 0) + (PREVIEW[1] && TARGET != 1 ? 1 : 0)
      + (PREVIEW[2] && TARGET != 2 ? 1 : 0) + (PREVIEW[3] && TARGET != 3 ? 1 : 0);

  logic             first_r = 1'b1;
  logic             waiting_r;
  logic [CNT_W-1:0] others_r;
  logic [CNT_W-1:0] periods_r;
  logic [      1:0] phase_r;
  logic [CNT_W+1:0] bound;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
      others_r  <= '0;
      periods_r <= '0;
      phase_r   <= '0;
    end else if (waiting_r || i_ready[TARGET]) begin
      waiting_r <= !served;
      if (served) begin
        others_r  <= '0;
        periods_r <= '0;
        phase_r   <= '0;
      end else begin
        if (issue && (others_r != '1)) others_r <= others_r + 1'b1;
        if (phase_r == 2'(PERIOD - 1)) begin
          phase_r <= '0;
          if (periods_r != '1) periods_r <= periods_r + 1'b1;
        end else begin
          phase_r <= phase_r + 1'b1;
        end
      end
    end
  end

  assign bound = (CNT_W + 2)'(QUANTA + DEPTH_SUM + BUCKETS)
      + (CNT_W + 2)'(BUCKETS) * (CNT_W + 2)'(periods_r);

  // ASSUMPTIONS
  // Reset covers the first cycle and the target stays ready while it waits.
  always_comb begin
    assume (i_rst_n == !first_r);
    if (waiting_r) begin
      assume (i_ready[TARGET]);
    end
  end

  // PROPERTY
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!waiting_r || (others_r <= bound));
    end
  end

  // A wait in which the other streams use every quantum and every starting token
  // shows that the proof is not vacuous.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (waiting_r && (others_r == CNT_W'(QUANTA + DEPTH_SUM)));
    end
  end

endmodule
