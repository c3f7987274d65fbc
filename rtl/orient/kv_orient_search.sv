// Orientation lookup from the clamped query time to the bracketing history pair.
module kv_orient_search
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_accept,
    input  logic        [  QPORT_W-1:0] i_port,
    input  orient_req_t                 i_req,
    input  logic                        i_hist_valid,
    input  logic        [   HIST_W-1:0] i_newest_pos,
    input  logic        [ SEGNUM_W-1:0] i_oldest_seg,
    input  logic        [  STAMP_W-1:0] i_newest_stamp,
    input  logic        [  STAMP_W-1:0] i_oldest_stamp,
    input  logic        [  STAMP_W-1:0] i_index       [NUM_SEGS],
    input  logic        [ NUM_SEGS-1:0] i_seg_valid,
    output logic                        o_busy,
    output logic                        o_seg_read,
    output logic        [ SEGNUM_W-1:0] o_seg_addr,
    input  logic        [SEGWORD_W-1:0] i_seg_rdata,
    output logic                        o_pair_read,
    output logic        [   PAIR_W-1:0] o_pair_addr   [       2],
    output logic                        o_valid,
    output pair_sel_t                   o_sel
);

  typedef enum logic [1:0] {
    KIND_INTERP,
    KIND_EARLY,
    KIND_NEWEST,
    KIND_EMPTY
  } kind_e;

  logic [SEGNUM_W-1:0] newest_seg;
  logic [   SEG_W-1:0] newest_slot;

  assign newest_seg  = i_newest_pos[HIST_W-1:SEG_W];
  assign newest_slot = i_newest_pos[SEG_W-1:0];

  // STAGE 1: CLAMP TO HORIZON
  logic                      v1_r;
  logic        [QPORT_W-1:0] port1_r;
  // The lookup reads no extrapolation field of the request.
  // verilator lint_off UNUSEDSIGNAL
  orient_req_t               req1_r;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r <= 1'b0;
    end else begin
      v1_r <= i_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      port1_r <= i_port;
      req1_r  <= i_req;
    end
  end

  logic                       v2_r;
  query_info_t                info2_r;
  logic        [SOURCE_W-1:0] source2_r;
  logic        [ STAMP_W-1:0] time2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v2_r <= 1'b0;
    end else begin
      v2_r <= v1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v1_r) begin
      info2_r.port <= port1_r;
      info2_r.tag <= req1_r.tag;
      info2_r.give_up <= req1_r.give_up;
      info2_r.before_oldest <= 1'b0;
      info2_r.after_newest <= 1'b0;
      source2_r <= req1_r.source;
      time2_r <= (req1_r.time_stamp > req1_r.horizon) ? req1_r.horizon : req1_r.time_stamp;
    end
  end

  // STAGE 2: INDEX COMPARE
  logic                       v3_r;
  query_info_t                info3_r;
  logic        [SOURCE_W-1:0] source3_r;
  logic        [ STAMP_W-1:0] time3_r;
  logic        [NUM_SEGS-1:0] seg_ge3_r;
  kind_e                      kind3_r;
  logic                       past_newest3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v3_r <= 1'b0;
    end else begin
      v3_r <= v2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v2_r) begin
      info3_r        <= info2_r;
      source3_r      <= source2_r;
      time3_r        <= time2_r;
      past_newest3_r <= time2_r > i_newest_stamp;
      for (int s = 0; s < NUM_SEGS; s++) begin
        seg_ge3_r[s] <= i_seg_valid[s] && (time2_r >= i_index[s]);
      end
      if (!i_hist_valid) begin
        kind3_r <= KIND_EMPTY;
      end else if (time2_r < i_oldest_stamp) begin
        kind3_r <= KIND_EARLY;
      end else if (time2_r >= i_newest_stamp) begin
        kind3_r <= KIND_NEWEST;
      end else begin
        kind3_r <= KIND_INTERP;
      end
    end
  end

  // STAGE 3: SEGMENT SELECT
  // The segments that start at or before the query time form one run in ring
  // order from the oldest, and the wanted segment is the last of that run.
  logic [NUM_SEGS-1:0] seg_last;
  logic [SEGNUM_W-1:0] seg_sel;

  always_comb begin
    seg_sel = '0;
    for (int s = 0; s < NUM_SEGS; s++) begin
      seg_last[s] = seg_ge3_r[s] && ((SEGNUM_W'(s) == newest_seg) || !seg_ge3_r[(s+1)%NUM_SEGS]);
    end
    for (int s = 0; s < NUM_SEGS; s++) begin
      if (seg_last[s]) begin
        seg_sel = seg_sel | SEGNUM_W'(s);
      end
    end
  end

  logic                       v4_r;
  query_info_t                info4_r;
  logic        [SOURCE_W-1:0] source4_r;
  logic        [ STAMP_W-1:0] time4_r;
  logic        [SEGNUM_W-1:0] seg4_r;
  kind_e                      kind4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v4_r <= 1'b0;
    end else begin
      v4_r <= v3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v3_r) begin
      info4_r <= info3_r;
      info4_r.before_oldest <= (kind3_r == KIND_EARLY);
      info4_r.after_newest   <= (kind3_r == KIND_EMPTY)
                             || ((kind3_r == KIND_NEWEST) && past_newest3_r);
      source4_r <= source3_r;
      time4_r <= time3_r;
      seg4_r <= seg_sel;
      kind4_r <= kind3_r;
    end
  end

  // STAGE 4: STAMP COMPARE WITHIN THE SEGMENT
  logic [SEG_LEN-1:0] slot_ge;
  logic [SEG_LEN-1:0] slot_last;
  logic [  SEG_W-1:0] slot_sel;
  logic [STAMP_W-1:0] lower_stamp;

  always_comb begin
    slot_sel    = '0;
    lower_stamp = '0;
    for (int k = 0; k < SEG_LEN; k++) begin
      slot_ge[k] = ((seg4_r != newest_seg) || (SEG_W'(k) <= newest_slot))
                 && (time4_r >= i_seg_rdata[k*STAMP_W+:STAMP_W]);
    end
    for (int k = 0; k < SEG_LEN; k++) begin
      slot_last[k] = slot_ge[k] && ((k == SEG_LEN - 1) || !slot_ge[(k+1)%SEG_LEN]);
      if (slot_last[k]) begin
        slot_sel    = slot_sel | SEG_W'(k);
        lower_stamp = lower_stamp | i_seg_rdata[k*STAMP_W+:STAMP_W];
      end
    end
  end

  logic                       v5_r;
  query_info_t                info5_r;
  logic        [SOURCE_W-1:0] source5_r;
  logic        [ STAMP_W-1:0] time5_r;
  logic        [  HIST_W-1:0] pos5_r;
  logic        [ STAMP_W-1:0] lower5_r;
  kind_e                      kind5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v5_r <= 1'b0;
    end else begin
      v5_r <= v4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v4_r) begin
      info5_r   <= info4_r;
      source5_r <= source4_r;
      time5_r   <= time4_r;
      pos5_r    <= {seg4_r, slot_sel};
      lower5_r  <= lower_stamp;
      kind5_r   <= kind4_r;
    end
  end

  // STAGE 5: PAIR READ
  logic [HIST_W-1:0] lower_pos;
  logic [HIST_W-1:0] upper_pos;

  always_comb begin
    unique case (kind5_r)
      KIND_INTERP: lower_pos = pos5_r;
      KIND_EARLY:  lower_pos = {i_oldest_seg, SEG_W'(0)};
      default:     lower_pos = i_newest_pos;
    endcase
    upper_pos = lower_pos + 1'b1;
  end

  // PAIR OUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= v5_r;
    end
  end

  // The stamp difference is taken in two word halves, the low one here.
  always_ff @(posedge i_clk) begin
    if (v5_r) begin
      o_sel.info <= info5_r;
      o_sel.source <= source5_r;
      o_sel.lower_odd <= lower_pos[0];
      o_sel.lower_newest <= (lower_pos == i_newest_pos);
      o_sel.upper_newest <= (upper_pos == i_newest_pos);
      o_sel.empty <= (kind5_r == KIND_EMPTY);
      o_sel.f_zero <= (kind5_r != KIND_INTERP);
      o_sel.offset_low <= {1'b0, time5_r[STAMP_HALF_W-1:0]} - {1'b0, lower5_r[STAMP_HALF_W-1:0]};
      o_sel.time_high <= time5_r[STAMP_W-1:STAMP_HALF_W];
      o_sel.lower_high <= lower5_r[STAMP_W-1:STAMP_HALF_W];
    end
  end

  // RAM READS
  assign o_busy         = v1_r || v2_r || v3_r;
  assign o_seg_read     = v3_r;
  assign o_seg_addr     = seg_sel;
  assign o_pair_read    = v5_r;
  assign o_pair_addr[0] = lower_pos[0] ? upper_pos[HIST_W-1:1] : lower_pos[HIST_W-1:1];
  assign o_pair_addr[1] = lower_pos[HIST_W-1:1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_interp_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    v4_r && (kind4_r == KIND_INTERP) |-> slot_ge[0] && ($countones(
      slot_last
  ) == 1));
  a_segment_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    v3_r && (kind3_r == KIND_INTERP) |-> ($countones(
      seg_last
  ) == 1));
`endif

endmodule
