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

  localparam int SEARCH_LAT = 7;  // accept to the entry pair registered for the nlerp

  typedef enum logic [1:0] {
    CM_IDLE,
    CM_DRAIN,
    CM_READ,
    CM_WRITE
  } commit_e;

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
  logic                   hist_valid_r;
  logic   [   HIST_W-1:0] newest_pos_r;
  logic                   wrapped_r;
  logic   [ SEGNUM_W-1:0] oldest_seg_r;
  logic   [  STAMP_W-1:0] newest_stamp_r;
  logic   [  STAMP_W-1:0] oldest_stamp_r;
  quat_t                  newest_q_r     [NUM_SOURCES];
  logic   [  STAMP_W-1:0] index_r        [   NUM_SEGS];
  logic   [ NUM_SEGS-1:0] seg_valid_r;

  // RAMS
  logic                   seg_en;
  logic                   seg_we;
  logic   [ SEGNUM_W-1:0] seg_addr;
  logic   [SEGWORD_W-1:0] seg_wdata;
  logic   [SEGWORD_W-1:0] seg_rdata;
  logic                   pair_en        [          2];
  logic                   pair_we;
  logic   [   PAIR_W-1:0] pair_addr      [          2];
  entry_t                 pair_wdata;
  entry_t                 pair_rdata     [          2];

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
  logic                      open_r;
  logic                      freeze_r;
  logic        [QPORT_W-1:0] grant_r;
  logic        [QPORT_W-1:0] other_port;
  logic                      accept_any;
  logic        [QPORT_W-1:0] accept_port;
  orient_req_t               accept_req;

  assign other_port = grant_r + 1'b1;

  always_comb begin
    for (int p = 0; p < NUM_QPORTS; p++) begin
      o_q_ready[p] = open_r && !freeze_r && (grant_r == QPORT_W'(p));
    end
    accept_port = grant_r;
    accept_any  = i_q_valid[grant_r] && o_q_ready[grant_r];
    accept_req  = i_q_req[grant_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      grant_r <= QPORT_W'(1);
    end else begin
      open_r <= 1'b1;
      if (i_q_valid[other_port] && (accept_any || !i_q_valid[grant_r])) begin
        grant_r <= other_port;
      end
    end
  end

  // LOOKUP
  logic                     lookup_busy;
  logic                     seg_read;
  logic      [SEGNUM_W-1:0] seg_read_addr;
  logic                     pair_read;
  logic      [  PAIR_W-1:0] pair_read_addr[2];
  logic                     v6_r;
  pair_sel_t                sel6_r;

  kv_orient_search u_search (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_accept      (accept_any),
      .i_port        (accept_port),
      .i_req         (accept_req),
      .i_hist_valid  (hist_valid_r),
      .i_newest_pos  (newest_pos_r),
      .i_oldest_seg  (oldest_seg_r),
      .i_newest_stamp(newest_stamp_r),
      .i_oldest_stamp(oldest_stamp_r),
      .i_index       (index_r),
      .i_seg_valid   (seg_valid_r),
      .o_busy        (lookup_busy),
      .o_seg_read    (seg_read),
      .o_seg_addr    (seg_read_addr),
      .i_seg_rdata   (seg_rdata),
      .o_pair_read   (pair_read),
      .o_pair_addr   (pair_read_addr),
      .o_valid       (v6_r),
      .o_sel         (sel6_r)
  );

  // STAGE 6: PAIR SELECT AND OFFSET
  entry_t                    lower_entry;
  // The upper entry's reciprocal belongs to the interval after the pair.
  // verilator lint_off UNUSEDSIGNAL
  entry_t                    upper_entry;
  // verilator lint_on UNUSEDSIGNAL
  quat_t                     lower_q;
  quat_t                     upper_q;
  logic   [STAMP_HALF_W-1:0] offset_high;
  logic                      offset_over;

  always_comb begin
    lower_entry = sel6_r.lower_odd ? pair_rdata[1] : pair_rdata[0];
    upper_entry = sel6_r.lower_odd ? pair_rdata[0] : pair_rdata[1];
    lower_q     = lower_entry.q[sel6_r.source];
    upper_q     = upper_entry.q[sel6_r.source];
    if (sel6_r.empty) begin
      lower_q = quat_identity();
    end else if (sel6_r.lower_newest) begin
      lower_q = newest_q_r[sel6_r.source];
    end
    if (sel6_r.f_zero) begin
      upper_q = lower_q;
    end else if (sel6_r.upper_newest) begin
      upper_q = newest_q_r[sel6_r.source];
    end
    offset_high = sel6_r.time_high - sel6_r.lower_high - STAMP_HALF_W'(sel6_r.offset_low[STAMP_HALF_W]);
    offset_over = (offset_high != '0) || (sel6_r.offset_low[STAMP_HALF_W-1:DT_W] != '0);
  end

  logic                   v7_r;
  query_info_t            info7_r;
  quat_t                  lower_q7_r;
  quat_t                  upper_q7_r;
  recip_t                 recip7_r;
  logic                   f_zero7_r;
  logic        [DT_W-1:0] offset7_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v7_r <= 1'b0;
    end else begin
      v7_r <= v6_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v6_r) begin
      info7_r    <= sel6_r.info;
      lower_q7_r <= lower_q;
      upper_q7_r <= upper_q;
      recip7_r   <= lower_entry.recip;
      f_zero7_r  <= sel6_r.f_zero;
      offset7_r  <= offset_over ? {DT_W{1'b1}} : sel6_r.offset_low[DT_W-1:0];
    end
  end

  // NLERP
  logic out_valid;
  query_info_t out_info;
  quat_t out_q;

  kv_orient_nlerp #(
      .INFO_W($bits(query_info_t))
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

  logic        pad_valid_r[PAD];
  query_info_t pad_info_r [PAD];
  quat_t       pad_q_r    [PAD];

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
      o_r_valid[p]             = pad_valid_r[PAD-1] && (pad_info_r[PAD-1].port == QPORT_W'(p));
      o_r_rsp[p].q             = pad_q_r[PAD-1];
      o_r_rsp[p].tag           = pad_info_r[PAD-1].tag;
      o_r_rsp[p].before_oldest = pad_info_r[PAD-1].before_oldest;
      o_r_rsp[p].after_newest  = pad_info_r[PAD-1].after_newest;
      o_r_rsp[p].extrapolated  = 1'b0;
      o_r_rsp[p].span_limited  = 1'b0;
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
  logic    [  HIST_W-1:0] commit_pos;
  logic    [SEGNUM_W-1:0] commit_seg;
  logic    [   SEG_W-1:0] commit_slot;
  logic    [SEGNUM_W-1:0] next_seg;
  logic                   retire;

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
    seg_addr  = seg_read_addr;
    seg_wdata = seg_rdata;
    seg_wdata[commit_slot*STAMP_W+:STAMP_W] = entry_stamp;
    if (commit_r == CM_READ) begin
      seg_en   = 1'b1;
      seg_addr = commit_seg;
    end else if (commit_r == CM_WRITE) begin
      seg_en   = 1'b1;
      seg_we   = 1'b1;
      seg_addr = commit_seg;
    end else if (seg_read) begin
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
    end else if (pair_read) begin
      pair_en[0]   = 1'b1;
      pair_en[1]   = 1'b1;
      pair_addr[0] = pair_read_addr[0];
      pair_addr[1] = pair_read_addr[1];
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
    (commit_r inside {CM_READ, CM_WRITE}) |-> !seg_read);
  a_newest_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_r == CM_WRITE) && hist_valid_r |-> (entry_stamp > newest_stamp_r));
`endif

endmodule
