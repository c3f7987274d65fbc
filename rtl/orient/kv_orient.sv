// Orientation history per source and the pipelined orientation-at-time lookup.
module kv_orient
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Only the tick scale is read here, the rest of the settings belong to ingress.
    // verilator lint_off UNUSEDSIGNAL
    input  imu_cfg_t                  i_imu_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      i_sample_valid,
    input  imu_sample_t               i_sample,
    input  logic                      i_q_valid     [ NUM_QPORTS],
    output logic                      o_q_ready     [ NUM_QPORTS],
    input  orient_req_t               i_q_req       [ NUM_QPORTS],
    output logic                      o_r_valid     [ NUM_QPORTS],
    output orient_rsp_t               o_r_rsp       [ NUM_QPORTS],
    output logic        [STAMP_W-1:0] o_newest_stamp[NUM_SOURCES],
    output logic                      o_query_early,
    output logic                      o_query_late
);

  localparam int PORT_W = $clog2(NUM_QPORTS);
  localparam int SEARCH_LAT = 7;  // accept to the cycle the entry pair is read out

  typedef enum logic [1:0] {
    KIND_INTERP,
    KIND_EARLY,
    KIND_NEWEST,
    KIND_EMPTY
  } kind_e;

  typedef enum logic [1:0] {
    CM_IDLE,
    CM_DRAIN,
    CM_READ,
    CM_WRITE
  } commit_e;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [QTAG_W-1:0] tag;
    logic              before_oldest;
    logic              after_newest;
    logic              give_up;
  } info_t;

  // INTEGRATOR
  logic                 entry_valid;
  logic   [STAMP_W-1:0] entry_stamp;
  quat_t                entry_q     [NUM_SOURCES];
  recip_t               entry_recip;
  logic                 entry_first;
  logic                 entry_ack;

  kv_orient_integ u_integ (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick_scale  (i_imu_cfg.tick_scale),
      .i_sample_valid(i_sample_valid),
      .i_sample      (i_sample),
      .o_entry_valid (entry_valid),
      .o_entry_stamp (entry_stamp),
      .o_entry_q     (entry_q),
      .o_entry_recip (entry_recip),
      .o_entry_first (entry_first),
      .i_entry_ack   (entry_ack)
  );

  // HISTORY STATE
  logic                 hist_valid_r;
  logic  [  HIST_W-1:0] newest_pos_r;
  logic                 wrapped_r;
  logic  [SEGNUM_W-1:0] oldest_seg_r;
  logic  [ STAMP_W-1:0] newest_stamp_r;
  logic  [ STAMP_W-1:0] oldest_stamp_r;
  quat_t                newest_q_r     [NUM_SOURCES];
  logic  [ STAMP_W-1:0] index_r        [   NUM_SEGS];
  logic  [NUM_SEGS-1:0] seg_valid_r;
  logic  [SEGNUM_W-1:0] newest_seg;
  logic  [   SEG_W-1:0] newest_slot;

  assign newest_seg  = newest_pos_r[HIST_W-1:SEG_W];
  assign newest_slot = newest_pos_r[SEG_W-1:0];

  // RAMS
  logic                   seg_en;
  logic                   seg_we;
  logic   [ SEGNUM_W-1:0] seg_addr;
  logic   [SEGWORD_W-1:0] seg_wdata;
  logic   [SEGWORD_W-1:0] seg_rdata;
  logic                   pair_en    [2];
  logic                   pair_we;
  logic   [   PAIR_W-1:0] pair_addr  [2];
  entry_t                 pair_wdata;
  entry_t                 pair_rdata [2];

  kv_ram_sp #(
      .WIDTH(SEGWORD_W),
      .DEPTH(NUM_SEGS)
  ) u_seg_ram (
      .i_clk  (i_clk),
      .i_en   (seg_en),
      .i_we   (seg_we),
      .i_addr (seg_addr),
      .i_wdata(seg_wdata),
      .o_rdata(seg_rdata)
  );

  // Bank 0 holds the even positions and bank 1 the odd ones.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    kv_ram_sp #(
        .WIDTH(ENTRY_W),
        .DEPTH(PAIR_DEPTH)
    ) u_pair_ram (
        .i_clk  (i_clk),
        .i_en   (pair_en[b]),
        .i_we   (pair_we),
        .i_addr (pair_addr[b]),
        .i_wdata(pair_wdata),
        .o_rdata(pair_rdata[b])
    );
  end

  // ARBITRATION
  // The ready of each port is a registered grant. The grant stays with its
  // port while that port holds a request that has not been accepted, and
  // moves to the other port once that port is valid and the holder is either
  // accepted or idle, so two requesting ports take turns.
  logic                     open_r;
  logic                     freeze_r;
  logic        [PORT_W-1:0] grant_r;
  logic        [PORT_W-1:0] other_port;
  logic                     accept_any;
  logic        [PORT_W-1:0] accept_port;
  orient_req_t              accept_req;

  assign other_port = grant_r + 1'b1;

  always_comb begin
    for (int p = 0; p < NUM_QPORTS; p++) begin
      o_q_ready[p] = open_r && !freeze_r && (grant_r == PORT_W'(p));
    end
    accept_port = grant_r;
    accept_any  = i_q_valid[grant_r] && o_q_ready[grant_r];
    accept_req  = i_q_req[grant_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      grant_r <= PORT_W'(1);
    end else begin
      open_r <= 1'b1;
      if (i_q_valid[other_port] && (accept_any || !i_q_valid[grant_r])) begin
        grant_r <= other_port;
      end
    end
  end

  // STAGE 1: CLAMP TO HORIZON
  logic                     v1_r;
  logic        [PORT_W-1:0] port1_r;
  orient_req_t              req1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r <= 1'b0;
    end else begin
      v1_r <= accept_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_any) begin
      port1_r <= accept_port;
      req1_r  <= accept_req;
    end
  end

  logic                 v2_r;
  info_t                info2_r;
  logic  [SOURCE_W-1:0] source2_r;
  logic  [ STAMP_W-1:0] time2_r;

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
  logic                 v3_r;
  info_t                info3_r;
  logic  [SOURCE_W-1:0] source3_r;
  logic  [ STAMP_W-1:0] time3_r;
  logic  [NUM_SEGS-1:0] seg_ge3_r;
  kind_e                kind3_r;
  logic                 past_newest3_r;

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
      past_newest3_r <= time2_r > newest_stamp_r;
      for (int s = 0; s < NUM_SEGS; s++) begin
        seg_ge3_r[s] <= seg_valid_r[s] && (time2_r >= index_r[s]);
      end
      if (!hist_valid_r) begin
        kind3_r <= KIND_EMPTY;
      end else if (time2_r < oldest_stamp_r) begin
        kind3_r <= KIND_EARLY;
      end else if (time2_r >= newest_stamp_r) begin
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

  logic                 v4_r;
  info_t                info4_r;
  logic  [SOURCE_W-1:0] source4_r;
  logic  [ STAMP_W-1:0] time4_r;
  logic  [SEGNUM_W-1:0] seg4_r;
  kind_e                kind4_r;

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
                 && (time4_r >= seg_rdata[k*STAMP_W+:STAMP_W]);
    end
    for (int k = 0; k < SEG_LEN; k++) begin
      slot_last[k] = slot_ge[k] && ((k == SEG_LEN - 1) || !slot_ge[(k+1)%SEG_LEN]);
      if (slot_last[k]) begin
        slot_sel    = slot_sel | SEG_W'(k);
        lower_stamp = lower_stamp | seg_rdata[k*STAMP_W+:STAMP_W];
      end
    end
  end

  logic                 v5_r;
  info_t                info5_r;
  logic  [SOURCE_W-1:0] source5_r;
  logic  [ STAMP_W-1:0] time5_r;
  logic  [  HIST_W-1:0] pos5_r;
  logic  [ STAMP_W-1:0] lower5_r;
  kind_e                kind5_r;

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
      KIND_EARLY:  lower_pos = {oldest_seg_r, SEG_W'(0)};
      default:     lower_pos = newest_pos_r;
    endcase
    upper_pos = lower_pos + 1'b1;
  end

  // The stamp difference is taken in two word halves over stages 5 and 6.
  localparam int HALF_W = STAMP_W / 2;

  logic                 v6_r;
  info_t                info6_r;
  logic  [SOURCE_W-1:0] source6_r;
  logic                 lower_odd6_r;
  logic                 lower_newest6_r;
  logic                 upper_newest6_r;
  logic                 empty6_r;
  logic                 f_zero6_r;
  logic  [    HALF_W:0] offset_low6_r;
  logic  [  HALF_W-1:0] time_high6_r;
  logic  [  HALF_W-1:0] lower_high6_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v6_r <= 1'b0;
    end else begin
      v6_r <= v5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v5_r) begin
      info6_r <= info5_r;
      source6_r <= source5_r;
      lower_odd6_r <= lower_pos[0];
      lower_newest6_r <= (lower_pos == newest_pos_r);
      upper_newest6_r <= (upper_pos == newest_pos_r);
      empty6_r <= (kind5_r == KIND_EMPTY);
      f_zero6_r <= (kind5_r != KIND_INTERP);
      offset_low6_r <= {1'b0, time5_r[HALF_W-1:0]} - {1'b0, lower5_r[HALF_W-1:0]};
      time_high6_r <= time5_r[STAMP_W-1:HALF_W];
      lower_high6_r <= lower5_r[STAMP_W-1:HALF_W];
    end
  end

  // STAGE 6: PAIR SELECT AND OFFSET
  entry_t              lower_entry;
  // The upper entry's reciprocal belongs to the interval after the pair.
  // verilator lint_off UNUSEDSIGNAL
  entry_t              upper_entry;
  // verilator lint_on UNUSEDSIGNAL
  quat_t               lower_q;
  quat_t               upper_q;
  logic   [HALF_W-1:0] offset_high;
  logic                offset_over;

  always_comb begin
    lower_entry = lower_odd6_r ? pair_rdata[1] : pair_rdata[0];
    upper_entry = lower_odd6_r ? pair_rdata[0] : pair_rdata[1];
    lower_q     = lower_entry.q[source6_r];
    upper_q     = upper_entry.q[source6_r];
    if (empty6_r) begin
      lower_q = quat_identity();
    end else if (lower_newest6_r) begin
      lower_q = newest_q_r[source6_r];
    end
    if (f_zero6_r) begin
      upper_q = lower_q;
    end else if (upper_newest6_r) begin
      upper_q = newest_q_r[source6_r];
    end
    offset_high = time_high6_r - lower_high6_r - HALF_W'(offset_low6_r[HALF_W]);
    offset_over = (offset_high != '0) || (offset_low6_r[HALF_W-1:DT_W] != '0);
  end

  logic              v7_r;
  info_t             info7_r;
  quat_t             lower_q7_r;
  quat_t             upper_q7_r;
  recip_t            recip7_r;
  logic              f_zero7_r;
  logic   [DT_W-1:0] offset7_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v7_r <= 1'b0;
    end else begin
      v7_r <= v6_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v6_r) begin
      info7_r    <= info6_r;
      lower_q7_r <= lower_q;
      upper_q7_r <= upper_q;
      recip7_r   <= lower_entry.recip;
      f_zero7_r  <= f_zero6_r;
      offset7_r  <= offset_over ? {DT_W{1'b1}} : offset_low6_r[DT_W-1:0];
    end
  end

  // NLERP
  logic  out_valid;
  info_t out_info;
  quat_t out_q;

  kv_orient_nlerp #(
      .INFO_W($bits(info_t))
  ) u_nlerp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (v7_r),
      .i_info  (info7_r),
      .i_qa    (lower_q7_r),
      .i_qb    (upper_q7_r),
      .i_offset(offset7_r),
      .i_recip (recip7_r),
      .i_f_zero(f_zero7_r),
      .o_valid (out_valid),
      .o_info  (out_info),
      .o_q     (out_q)
  );

  // RESPONSE ALIGNMENT
  localparam int PAD = Q_LAT - SEARCH_LAT - NLERP_LAT;

  logic  pad_valid_r[PAD];
  info_t pad_info_r [PAD];
  quat_t pad_q_r    [PAD];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < PAD; k++) begin
        pad_valid_r[k] <= 1'b0;
      end
    end else begin
      pad_valid_r[0] <= out_valid;
      for (int k = 1; k < PAD; k++) begin
        pad_valid_r[k] <= pad_valid_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pad_info_r[0] <= out_info;
    pad_q_r[0]    <= out_q;
    for (int k = 1; k < PAD; k++) begin
      pad_info_r[k] <= pad_info_r[k-1];
      pad_q_r[k]    <= pad_q_r[k-1];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_QPORTS; p++) begin
      o_r_valid[p]             = pad_valid_r[PAD-1] && (pad_info_r[PAD-1].port == PORT_W'(p));
      o_r_rsp[p].q             = pad_q_r[PAD-1];
      o_r_rsp[p].tag           = pad_info_r[PAD-1].tag;
      o_r_rsp[p].before_oldest = pad_info_r[PAD-1].before_oldest;
      o_r_rsp[p].after_newest  = pad_info_r[PAD-1].after_newest;
    end
    o_query_early = pad_valid_r[PAD-1] && pad_info_r[PAD-1].before_oldest;
    o_query_late  = pad_valid_r[PAD-1] && pad_info_r[PAD-1].give_up;
  end

  // COMMIT
  // A new entry waits until no lookup is in stages 1 to 3. The read and write
  // steps take the next two cycles, so a lookup then in stage 4 or later reads
  // all its state before the write step changes it and never meets the commit
  // on a RAM port, and every lookup sees the history of its acceptance cycle.
  commit_e                commit_r;
  logic                   lookup_busy;
  logic    [  HIST_W-1:0] commit_pos;
  logic    [SEGNUM_W-1:0] commit_seg;
  logic    [   SEG_W-1:0] commit_slot;
  logic    [SEGNUM_W-1:0] next_seg;
  logic                   retire;

  assign lookup_busy = v1_r || v2_r || v3_r;
  assign commit_pos  = entry_first ? '0 : newest_pos_r + 1'b1;
  assign commit_seg  = commit_pos[HIST_W-1:SEG_W];
  assign commit_slot = commit_pos[SEG_W-1:0];
  assign next_seg    = commit_seg + 1'b1;
  assign retire      = !entry_first && (wrapped_r || (commit_pos == '0));
  assign entry_ack   = (commit_r == CM_WRITE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= CM_IDLE;
      freeze_r <= 1'b0;
    end else begin
      unique case (commit_r)
        CM_IDLE: begin
          if (entry_valid) begin
            freeze_r <= 1'b1;
            commit_r <= CM_DRAIN;
          end
        end
        CM_DRAIN: begin
          if (!lookup_busy) begin
            commit_r <= CM_READ;
          end
        end
        CM_READ: begin
          commit_r <= CM_WRITE;
        end
        CM_WRITE: begin
          freeze_r <= 1'b0;
          commit_r <= CM_IDLE;
        end
        default: begin
          commit_r <= CM_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r   <= 1'b0;
      newest_pos_r   <= '0;
      wrapped_r      <= 1'b0;
      oldest_seg_r   <= '0;
      newest_stamp_r <= '0;
      oldest_stamp_r <= '0;
      seg_valid_r    <= '0;
    end else if (commit_r == CM_WRITE) begin
      hist_valid_r   <= 1'b1;
      newest_pos_r   <= commit_pos;
      newest_stamp_r <= entry_stamp;
      if (entry_first) begin
        oldest_seg_r   <= '0;
        oldest_stamp_r <= entry_stamp;
      end
      if (commit_slot == '0) begin
        seg_valid_r[commit_seg] <= 1'b1;
        if (retire) begin
          wrapped_r      <= 1'b1;
          oldest_seg_r   <= next_seg;
          oldest_stamp_r <= index_r[next_seg];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((commit_r == CM_WRITE) && (commit_slot == '0)) begin
      index_r[commit_seg] <= entry_stamp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        newest_q_r[s] <= quat_identity();
      end
    end else if (commit_r == CM_WRITE) begin
      newest_q_r <= entry_q;
    end
  end

  // RAM PORTS
  always_comb begin
    seg_en    = 1'b0;
    seg_we    = 1'b0;
    seg_addr  = seg_sel;
    seg_wdata = seg_rdata;
    seg_wdata[commit_slot*STAMP_W+:STAMP_W] = entry_stamp;
    if (commit_r == CM_READ) begin
      seg_en   = 1'b1;
      seg_addr = commit_seg;
    end else if (commit_r == CM_WRITE) begin
      seg_en   = 1'b1;
      seg_we   = 1'b1;
      seg_addr = commit_seg;
    end else if (v3_r) begin
      seg_en = 1'b1;
    end
  end

  always_comb begin
    pair_we          = (commit_r == CM_WRITE) && !entry_first;
    pair_wdata.q     = {newest_q_r[1], newest_q_r[0]};
    pair_wdata.recip = entry_recip;
    for (int b = 0; b < 2; b++) begin
      pair_en[b]   = 1'b0;
      pair_addr[b] = '0;
    end
    if (pair_we) begin
      pair_en[newest_pos_r[0]]   = 1'b1;
      pair_addr[newest_pos_r[0]] = newest_pos_r[HIST_W-1:1];
    end else if (v5_r) begin
      pair_en[0]   = 1'b1;
      pair_en[1]   = 1'b1;
      pair_addr[0] = lower_pos[0] ? upper_pos[HIST_W-1:1] : lower_pos[HIST_W-1:1];
      pair_addr[1] = lower_pos[HIST_W-1:1];
    end
  end

  // NEWEST STAMP
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      o_newest_stamp[s] = newest_stamp_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_q_valid[0] && o_q_ready[0] && i_q_valid[1] && o_q_ready[1]));
  for (genvar p = 0; p < NUM_QPORTS; p++) begin : g_port_check
    // The request is compared with a registered copy, which works around a
    // simulator that misjudges $stable on wide structures.
    orient_req_t req_last_r;
    logic        waiting_r;
    always_ff @(posedge i_clk) begin
      req_last_r <= i_q_req[p];
      waiting_r  <= i_rst_n && i_q_valid[p] && !o_q_ready[p];
    end
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting_r |-> i_q_valid[p] && (i_q_req[p] == req_last_r));
    a_fixed_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_valid[p] && o_q_ready[p] |-> ##Q_LAT o_r_valid[p]);
  end
  a_latency_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v7_r |-> ##NLERP_LAT out_valid);
  a_no_commit_under_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit_r == CM_WRITE) |-> !lookup_busy);
  a_seg_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_r inside {CM_READ, CM_WRITE}) |-> !v3_r);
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
  a_newest_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_r == CM_WRITE) && hist_valid_r |-> (entry_stamp > newest_stamp_r));
`endif

endmodule
