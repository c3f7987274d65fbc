// Lookup pipeline of the planner: line addresses, the lookup port and lookups in flight.
module kv_plan_lookup
  import kv_pkg::*;
  import kv_plan_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input stream_cfg_t                 i_stream_cfg [NUM_STREAMS],
    input frame_t                      i_frame      [NUM_STREAMS],
    input logic                        i_stream_drop[NUM_STREAMS],
    input logic        [ROW_CNT_W-1:0] i_rows_avail [NUM_STREAMS],

    // line from the walk engine
    input  logic   i_issue,
    input  logic   i_line,      // a walk is at a line, sent or not
    input  track_t i_trk,
    input  logic   i_oldest,
    output logic   o_stall,     // the port holds a lookup
    output logic   o_credit_ok, // room for one more lookup in flight

    // lookup port
    output logic    o_pf_valid,
    input  logic    i_pf_ready,
    output pf_req_t o_pf,

    // oldest lookup in flight, popped by each response
    input  logic   i_pf_rsp_valid,
    output logic   o_trk_valid,
    output track_t o_trk_head
);

  // Stage 1 names the line, stage 2 forms its offset in the plane and stage 3
  // holds the request on the port. A full port stalls all three.
  // The buffer base is built over five cycles from the frame record, which
  // stays constant while the frame's lookups run. The record is registered
  // first so that no add hangs off the port, no add follows another, and the
  // base of the buffer is summed in two halves with the carry registered.
  localparam int HALF_W = ADDR_W / 2;

  logic [   ADDR_W-1:0] frame_base_r  [NUM_STREAMS];
  logic [         31:0] frame_stride_r[NUM_STREAMS];
  logic [         31:0] frame_chroma_r[NUM_STREAMS];
  logic [  PITCH_W-1:0] frame_pitch_r [NUM_STREAMS];
  logic [BUF_IDX_W-1:0] frame_buf_r   [NUM_STREAMS];
  logic [   ADDR_W-1:0] buf_offset_r  [NUM_STREAMS];
  logic [     HALF_W:0] base_low_r    [NUM_STREAMS];
  logic [   HALF_W-1:0] base_high_r   [NUM_STREAMS];
  logic [   ADDR_W-1:0] base_r        [NUM_STREAMS];
  logic [   ADDR_W-1:0] plane_base_r  [NUM_STREAMS] [2];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [ADDR_W-1:0] stride;
      frame_base_r[n] <= i_frame[n].src.base;
      frame_stride_r[n] <= i_frame[n].src.buf_stride;
      frame_chroma_r[n] <= i_frame[n].src.chroma_offset;
      frame_pitch_r[n] <= i_frame[n].src.pitch;
      frame_buf_r[n] <= i_frame[n].src_buf;
      stride = ADDR_W'(frame_stride_r[n]);
      buf_offset_r[n] <= (frame_buf_r[n][0] ? stride : '0)
                       + (frame_buf_r[n][1] ? (stride << 1) : '0);
      base_low_r[n] <= (HALF_W + 1)'(frame_base_r[n][HALF_W-1:0])
                     + (HALF_W + 1)'(buf_offset_r[n][HALF_W-1:0]);
      base_high_r[n] <= frame_base_r[n][ADDR_W-1:HALF_W] + buf_offset_r[n][ADDR_W-1:HALF_W];
      base_r[n] <= {base_high_r[n] + HALF_W'(base_low_r[n][HALF_W]), base_low_r[n][HALF_W-1:0]};
      plane_base_r[n][0] <= base_r[n];
      plane_base_r[n][1] <= base_r[n] + ADDR_W'(frame_chroma_r[n]);
    end
  end

  logic                   e1_valid_r;
  track_t                 e1_trk_r;
  logic                   e1_oldest_r;
  logic                   e2_valid_r;
  track_t                 e2_trk_r;
  logic                   e2_oldest_r;
  logic   [   ADDR_W-1:0] e2_offset_r;
  logic   [   ADDR_W-1:0] e2_base_r;
  logic                   e3_valid_r;
  track_t                 e3_trk_r;
  logic                   e3_oldest_r;
  logic   [   ADDR_W-1:0] e3_addr_r;
  logic   [ SOURCE_W-1:0] e3_source_r;
  logic   [BUF_IDX_W-1:0] e3_buffer_r;
  logic   [TRK_CNT_W-1:0] trk_count;
  logic                   trk_push_ready;
  logic                   stall;

  assign stall = e3_valid_r && !i_pf_ready;
  assign o_stall = stall;
  assign o_credit_ok = (TRK_CNT_W + 1)'(trk_count) + (TRK_CNT_W + 1)'(e1_valid_r) + (TRK_CNT_W + 1)'(e2_valid_r)
                   + (TRK_CNT_W + 1)'(e3_valid_r) < (TRK_CNT_W + 1)'(TRK_DEPTH);

  // The pitch is a multiple of 64, so only its upper bits enter the product.
  function automatic logic [SRC_Y_W+PITCH_W-1:0] row_offset(input logic [SRC_Y_W-1:0] row,
                                                            input logic [PITCH_W-7:0] pitch);
    logic [SRC_Y_W+PITCH_W-7:0] lines;
    lines = (SRC_Y_W + PITCH_W - 6)'(row) * (SRC_Y_W + PITCH_W - 6)'(pitch);
    return {lines, 6'd0};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
      e3_valid_r <= 1'b0;
    end else if (!stall) begin
      e1_valid_r <= i_issue;
      e2_valid_r <= e1_valid_r && !i_stream_drop[e1_trk_r.stream];
      e3_valid_r <= e2_valid_r && !i_stream_drop[e2_trk_r.stream];
    end else begin
      if (i_stream_drop[e1_trk_r.stream]) e1_valid_r <= 1'b0;
      if (i_stream_drop[e2_trk_r.stream]) e2_valid_r <= 1'b0;
    end
  end

  // A stage takes data only with a lookup, so no unknown value reaches the
  // port, and the port side is reset. The first stage takes the line of every
  // step of a walk, sent or not, which keeps the port checks of the lookup off
  // its enables.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_oldest_r <= 1'b0;
      e2_oldest_r <= 1'b0;
    end else begin
      if (!stall && i_line) begin
        e1_oldest_r <= i_oldest;
      end
      if (!stall && e1_valid_r) begin
        e2_oldest_r <= e1_oldest_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall && i_line) begin
      e1_trk_r <= i_trk;
    end
    if (!stall && e1_valid_r) begin
      e2_trk_r <= e1_trk_r;
      e2_base_r <= plane_base_r[e1_trk_r.stream][e1_trk_r.cursor.plane];
      e2_offset_r <= ADDR_W'(row_offset(
          track_row(
              e1_trk_r.cursor.plane, e1_trk_r.cursor.luma_row, e1_trk_r.cursor.chroma_row
          ),
          frame_pitch_r[e1_trk_r.stream][PITCH_W-1:6]
      )) + (ADDR_W'(e1_trk_r.cursor.col) << 6);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e3_trk_r    <= '0;
      e3_oldest_r <= 1'b0;
      e3_addr_r   <= '0;
      e3_source_r <= '0;
      e3_buffer_r <= '0;
    end else if (!stall && e2_valid_r) begin
      e3_trk_r    <= e2_trk_r;
      e3_oldest_r <= e2_oldest_r;
      e3_addr_r   <= e2_base_r + e2_offset_r;
      e3_source_r <= i_stream_cfg[e2_trk_r.stream].source;
      e3_buffer_r <= i_frame[e2_trk_r.stream].src_buf;
    end
  end

  assign o_pf_valid = e3_valid_r;
  assign o_pf.stream = e3_trk_r.stream;
  assign o_pf.seq = e3_trk_r.seq;
  assign o_pf.oldest = e3_oldest_r;
  assign o_pf.tag.source = e3_source_r;
  assign o_pf.tag.buffer = e3_buffer_r;
  assign o_pf.tag.plane = e3_trk_r.cursor.plane;
  assign o_pf.tag.row = track_row(
      e3_trk_r.cursor.plane, e3_trk_r.cursor.luma_row, e3_trk_r.cursor.chroma_row
  );
  assign o_pf.tag.col = e3_trk_r.cursor.col;
  assign o_pf.addr = e3_addr_r;

  // LOOKUPS IN FLIGHT
  logic [TRK_CNT_W-1:0] trk_fifo_count;

  kv_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRK_DEPTH)
  ) u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(o_pf_valid && i_pf_ready),
      .o_push_ready(trk_push_ready),
      .i_push_data (e3_trk_r),
      .o_pop_valid (o_trk_valid),
      .i_pop_ready (i_pf_rsp_valid),
      .o_pop_data  (o_trk_head),
      .o_count     (trk_fifo_count)
  );

  assign trk_count = trk_fifo_count;

  // ASSERTIONS
`ifndef SYNTHESIS
  // no lookup at the port names a row the producer has not released; a lookup
  // held there across its stream's drop may outlive the count
  logic pf_orphan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_orphan_r <= 1'b0;
    end else if (o_pf_valid && i_pf_ready) begin
      pf_orphan_r <= 1'b0;
    end else if (o_pf_valid && i_stream_drop[o_pf.stream]) begin
      pf_orphan_r <= 1'b1;
    end
  end

  // A lookup in the pipeline when its stream's count falls (a lost SOF) was
  // gated by the count before the fall and may name a row above the new one.
  logic [ROW_CNT_W-1:0] rows_prev_r            [NUM_STREAMS];
  logic [          2:0] stale_r;  // e1, e2, e3
  logic                 fell                   [NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      fell[n] = i_rows_avail[n] < rows_prev_r[n];
    end
  end

  always_ff @(posedge i_clk) begin
    rows_prev_r <= i_rows_avail;
    if (!i_rst_n) begin
      stale_r <= '0;
    end else if (!stall) begin
      stale_r[0] <= 1'b0;
      stale_r[1] <= stale_r[0] || fell[e1_trk_r.stream];
      stale_r[2] <= stale_r[1] || fell[e2_trk_r.stream];
    end else begin
      stale_r[0] <= stale_r[0] || fell[e1_trk_r.stream];
      stale_r[1] <= stale_r[1] || fell[e2_trk_r.stream];
      stale_r[2] <= stale_r[2] || fell[e3_trk_r.stream];
    end
  end

  a_pf_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pf_valid && i_pf_ready && !pf_orphan_r && !stale_r[2] && !fell[o_pf.stream] |-> key_of(
      o_pf.tag.plane, o_pf.tag.row, o_pf.tag.row
  ) <= KEY_W'(i_rows_avail[o_pf.stream]));
  a_pf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pf_valid && !i_pf_ready |=> o_pf_valid && $stable(
      o_pf
  ));
  a_track_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pf_valid && i_pf_ready |-> trk_push_ready);
  a_issue_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> i_line);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_rsp_valid |-> o_trk_valid);
`endif

endmodule
