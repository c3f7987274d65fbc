// Query times of a row and the queue that feeds the orientation port.
module kv_mesh_query
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_issue,
    input  logic        [   COL_W-1:0] i_col,
    input  logic        [ROW_Q8_W-1:0] i_row_q8,
    input  logic        [        31:0] i_line_time,
    input  logic        [ STAMP_W-1:0] i_time_base,
    input  logic        [SOURCE_W-1:0] i_source,
    input  logic        [ STAMP_W-1:0] i_horizon,
    input  logic                       i_give_up,
    output logic                       o_q_valid,
    input  logic                       i_q_ready,
    output orient_req_t                o_q_req
);

  localparam int QFIFO_DEPTH = 40;
  localparam int QFIFO_W = STAMP_W + COL_W;

  // QUERY TIME
  logic                     time_valid;
  logic [ROW_Q8_W+WORD_W:0] time_p;
  logic [        COL_W-1:0] q_col_line_r[MUL_LAT];

  always_ff @(posedge i_clk) begin
    q_col_line_r[0] <= i_col;
    for (int k = 1; k < MUL_LAT; k++) begin
      q_col_line_r[k] <= q_col_line_r[k-1];
    end
  end

  kv_mul #(
      .A_W(ROW_Q8_W + 1),
      .B_W(WORD_W)
  ) u_mul_time (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_issue),
      .i_a    ({1'b0, i_row_q8}),
      .i_b    (i_line_time),
      .o_valid(time_valid),
      .o_p    (time_p)
  );

  // Offset plus base, split at bit 32 to keep each add within one word.
  logic               tq_valid_r;
  logic [       32:0] tq_low_r;
  logic [       31:0] tq_high_r;
  logic [  COL_W-1:0] tq_col_r;
  logic               tf_valid_r;
  logic [STAMP_W-1:0] tf_time_r;
  logic [  COL_W-1:0] tf_col_r;
  logic [STAMP_W-1:0] time_offset;

  assign time_offset = STAMP_W'(time_p >> COORD_FRAC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tq_valid_r <= 1'b0;
      tf_valid_r <= 1'b0;
    end else begin
      tq_valid_r <= time_valid;
      tf_valid_r <= tq_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tq_low_r  <= {1'b0, i_time_base[31:0]} + {1'b0, time_offset[31:0]};
    tq_high_r <= i_time_base[63:32] + time_offset[63:32];
    tq_col_r  <= q_col_line_r[MUL_LAT-1];
    tf_time_r <= {tq_high_r + 32'(tq_low_r[32]), tq_low_r[31:0]};
    tf_col_r  <= tq_col_r;
  end

  // QUERY QUEUE
  // Holds a whole row of queries, so issue never waits for the orientation unit.
  logic                             qf_push_ready;
  logic                             qf_pop_valid;
  logic [              QFIFO_W-1:0] qf_pop_data;
  logic [$clog2(QFIFO_DEPTH+1)-1:0] qf_count;

  kv_fifo #(
      .WIDTH(QFIFO_W),
      .DEPTH(QFIFO_DEPTH)
  ) u_query_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(tf_valid_r),
      .o_push_ready(qf_push_ready),
      .i_push_data ({tf_time_r, tf_col_r}),
      .o_pop_valid (qf_pop_valid),
      .i_pop_ready (i_q_ready),
      .o_pop_data  (qf_pop_data),
      .o_count     (qf_count)
  );

  assign o_q_valid          = qf_pop_valid;
  assign o_q_req.source     = i_source;
  assign o_q_req.time_stamp = qf_pop_data[QFIFO_W-1:COL_W];
  assign o_q_req.horizon    = i_horizon;
  assign o_q_req.give_up    = i_give_up;
  assign o_q_req.tag        = QTAG_W'(qf_pop_data[COL_W-1:0]);
  assign o_q_req.extrapolate = 1'b0;
  assign o_q_req.span_limit = '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tf_valid_r |-> qf_push_ready);
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(qf_count) <= NUM_COLS);
  a_query_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_q_valid && !i_q_ready |=> o_q_valid && $stable(
      o_q_req
  ));
`endif

endmodule
