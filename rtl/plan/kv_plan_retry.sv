// Refusal side of the planner: retry wake, freed ways and the footprint overflow report.
module kv_plan_retry
  import kv_pkg::*;
  import kv_plan_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_stream_drop[NUM_STREAMS],
    input logic [SEQ_W-1:0] i_retired_seq[NUM_STREAMS],
    input logic             i_pf_freed   [NUM_STREAMS],

    // counted refusal of the oldest lookup in flight
    input logic                i_refuse,
    input logic                i_footprint,  // the refusal is PF_FOOTPRINT
    input logic [STREAM_W-1:0] i_stream,

    output logic                o_wake         [NUM_STREAMS],
    output logic                o_freed_recent [NUM_STREAMS],
    output logic                o_fp_err       [NUM_STREAMS],  // overflow reported, drop awaited
    output logic                o_fp_err_valid,
    output logic [STREAM_W-1:0] o_fp_err_stream
);

  localparam int RETRY_WAIT = 64;  // cycles before a refused walk tries again
  localparam int TIMER_W = $clog2(RETRY_WAIT + 1);

  // RETRY WAKE
  logic [  SEQ_W-1:0] retired_prev_r[NUM_STREAMS];
  logic [TIMER_W-1:0] timer_r       [NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_wake[n] = (i_retired_seq[n] != retired_prev_r[n]) || (timer_r[n] == TIMER_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        retired_prev_r[n] <= '0;
        timer_r[n]        <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        retired_prev_r[n] <= i_retired_seq[n];
        if (i_refuse && (i_stream == STREAM_W'(n))) begin
          timer_r[n] <= TIMER_W'(RETRY_WAIT);
        end else if (timer_r[n] != '0) begin
          timer_r[n] <= timer_r[n] - 1'b1;
        end
      end
    end
  end

  // FREED WAYS
  // A refusal answered up to three cycles after a way was freed was classified
  // before it, so such a block does not wait for the next one.
  logic [1:0] freed_recent_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        freed_recent_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        freed_recent_r[n] <= {freed_recent_r[n][0], i_pf_freed[n]};
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_freed_recent[n] = i_pf_freed[n] || (freed_recent_r[n] != '0);
    end
  end

  // FOOTPRINT OVERFLOW
  // The first PF_FOOTPRINT answer of a stream is reported once; the stream
  // then stops walking until the scheduler drops its frame.
  logic rsp_footprint;

  assign rsp_footprint = i_refuse && i_footprint;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fp_err_valid <= 1'b0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_fp_err[n] <= 1'b0;
      end
    end else begin
      o_fp_err_valid <= rsp_footprint && !o_fp_err[i_stream] && !i_stream_drop[i_stream];
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_stream_drop[n]) begin
          o_fp_err[n] <= 1'b0;
        end else if (rsp_footprint && (i_stream == STREAM_W'(n))) begin
          o_fp_err[n] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fp_err_stream <= '0;
    end else if (rsp_footprint) begin
      o_fp_err_stream <= i_stream;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fp_err_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fp_err_valid |-> o_fp_err[o_fp_err_stream]);
`endif

endmodule
