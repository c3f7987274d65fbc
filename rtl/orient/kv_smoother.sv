// Per-stream virtual camera: frame queries, low-pass, horizon lock and margin clamp.
module kv_smoother
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Only the give-up limit, the stream settings of the frame step and the
    // intrinsics, exposure, stamps and re-read flag of the frame record are read.
    // verilator lint_off UNUSEDSIGNAL
    input  imu_cfg_t                    i_imu_cfg,
    input  stream_cfg_t                 i_stream_cfg  [NUM_STREAMS],
    input  frame_t                      i_frame       [NUM_STREAMS],
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        i_frame_start [NUM_STREAMS],
    input  logic                        i_stream_drop [NUM_STREAMS],
    input  logic          [STAMP_W-1:0] i_newest_stamp[NUM_SOURCES],
    output logic                        o_q_valid,
    input  logic                        i_q_ready,
    output orient_req_t                 o_q_req,
    input  logic                        i_r_valid,
    // The answer flags are counted by the orientation unit, not here.
    // verilator lint_off UNUSEDSIGNAL
    input  orient_rsp_t                 i_r_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        o_fo_valid,
    input  logic                        i_fo_ready,
    output frame_orient_t               o_fo,
    output logic                        o_clamp_event [NUM_STREAMS]
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REQ,
    ST_RSP,
    ST_CALC,
    ST_OUT,
    ST_REQ2   // late latch: the scan-out query
  } state_e;

  // FRAME REQUESTS
  // The frame record is read one cycle after the start pulse, when it is
  // settled whichever way the scheduler registers it.
  logic                       arm_r       [NUM_STREAMS];
  logic                       pend_r      [NUM_STREAMS];
  logic        [ STAMP_W-1:0] time_r      [NUM_STREAMS];
  logic        [ STAMP_W-1:0] horizon_r   [NUM_STREAMS];
  logic        [GIVEUP_W-1:0] wait_r      [NUM_STREAMS];
  logic                       passed      [NUM_STREAMS];
  logic                       passed_r    [NUM_STREAMS];
  logic                       arm2_r      [NUM_STREAMS];
  logic                       arm3_r      [NUM_STREAMS];
  logic        [        32:0] horizon_lo_r[NUM_STREAMS];
  logic signed [        31:0] lead_r      [NUM_STREAMS];
  logic        [ STAMP_W-1:0] newest_r    [NUM_STREAMS];  // newest stamp of the stream's source
  logic                       may_query_r [NUM_STREAMS];
  logic                       eligible    [NUM_STREAMS];
  logic        [ STAMP_W-1:0] time_nxt    [NUM_STREAMS];

  // late latch
  logic                       ll_r        [NUM_STREAMS];
  logic                       reread_r    [NUM_STREAMS];
  logic                       arm4_r      [NUM_STREAMS];
  logic                       arm5_r      [NUM_STREAMS];
  logic        [ STAMP_W-1:0] scan_r      [NUM_STREAMS];  // t_scan0
  logic                       scan_carry_r[NUM_STREAMS];
  logic signed [        31:0] ll_lead_r   [NUM_STREAMS];
  logic        [        32:0] latch_lo_r  [NUM_STREAMS];
  logic        [ STAMP_W-1:0] latch_r     [NUM_STREAMS];  // t_scan0 - ll_lead
  logic                       below_hi_r  [NUM_STREAMS];
  logic                       equal_hi_r  [NUM_STREAMS];
  logic                       below_lo_r  [NUM_STREAMS];
  logic        [ STAMP_W-1:0] scan_nxt    [NUM_STREAMS];

  // high words of the two horizons, with their carries
  logic        [        32:0] horizon_hi    [NUM_STREAMS];
  logic        [        32:0] latch_hi      [NUM_STREAMS];
  logic                       horizon_borrow[NUM_STREAMS];
  logic                       latch_borrow  [NUM_STREAMS];

  state_e                     state_r;
  logic        [STREAM_W-1:0] cur_r;
  logic                       cancel_r;
  logic                       pick_any;
  logic        [STREAM_W-1:0] pick;
  logic        [ STAMP_W-1:0] scan_time_r;  // t_scan0 of the frame in the engine

  always_comb begin
    pick_any = 1'b0;
    pick     = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      time_nxt[n] = i_frame[n].sof_stamp + STAMP_W'(i_frame[n].src.exposure >> 1);
      scan_nxt[n] = i_frame[n].event_stamp + STAMP_W'(i_stream_cfg[n].ll_offset);
      // An extrapolated query needs the sample after its horizon, also on a stamp.
      passed[n]   = ll_r[n] ? (newest_r[n] > horizon_r[n]) : (newest_r[n] >= horizon_r[n]);
      eligible[n] = pend_r[n] && may_query_r[n] && !i_frame_start[n] && !i_stream_drop[n];
    end
    for (int n = NUM_STREAMS - 1; n >= 0; n--) begin
      if (eligible[n]) begin
        pick_any = 1'b1;
        pick     = STREAM_W'(n);
      end
    end
  end

  logic time_carry_r[NUM_STREAMS];  // carry of the low word of the time

  // The horizon test and the wait limit are registered, so the pick and the
  // request latch start from flops. A stream just armed waits one more cycle
  // for the test of its new horizon.
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_stream
    logic picked;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        passed_r[n]    <= 1'b0;
        may_query_r[n] <= 1'b0;
      end else if (arm_r[n] || arm2_r[n] || arm3_r[n] || arm4_r[n] || arm5_r[n]) begin
        passed_r[n]    <= 1'b0;
        may_query_r[n] <= 1'b0;
      end else begin
        passed_r[n]    <= passed[n];
        may_query_r[n] <= passed[n] || (wait_r[n] >= i_imu_cfg.giveup_limit);
      end
    end

    assign picked = (state_r == ST_IDLE) && pick_any && (pick == STREAM_W'(n));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        arm_r[n]  <= 1'b0;
        arm2_r[n] <= 1'b0;
        arm3_r[n] <= 1'b0;
        arm4_r[n] <= 1'b0;
        arm5_r[n] <= 1'b0;
        pend_r[n] <= 1'b0;
        wait_r[n] <= '0;
      end else begin
        arm_r[n]  <= i_frame_start[n] && !i_stream_drop[n];
        arm2_r[n] <= arm_r[n] && !i_frame_start[n] && !i_stream_drop[n];
        arm3_r[n] <= arm2_r[n] && !i_frame_start[n] && !i_stream_drop[n];
        arm4_r[n] <= arm3_r[n] && ll_r[n] && !i_frame_start[n] && !i_stream_drop[n];
        arm5_r[n] <= arm4_r[n] && !i_frame_start[n] && !i_stream_drop[n];
        if (i_stream_drop[n] || i_frame_start[n]) begin
          pend_r[n] <= 1'b0;
        end else if ((arm3_r[n] && !ll_r[n]) || arm5_r[n]) begin
          pend_r[n] <= 1'b1;
          wait_r[n] <= '0;
        end else if (picked) begin
          pend_r[n] <= 1'b0;
        end else if (pend_r[n] && (wait_r[n] != '1)) begin
          wait_r[n] <= wait_r[n] + 1'b1;
        end
      end
    end

    // The time, then the horizon from it, each in two word-wide halves. The high word of the
    // time takes the carry of the low word a cycle later, before the horizon step reads it.
    always_ff @(posedge i_clk) begin
      if (arm_r[n]) begin
        time_r[n][31:0]  <= time_nxt[n][31:0];
        time_r[n][63:32] <= i_frame[n].sof_stamp[63:32];
        time_carry_r[n]  <= time_nxt[n][32] ^ i_frame[n].sof_stamp[32];
        lead_r[n]        <= i_stream_cfg[n].lead;
        scan_r[n][31:0]  <= scan_nxt[n][31:0];
        scan_r[n][63:32] <= i_frame[n].event_stamp[63:32];
        scan_carry_r[n]  <= scan_nxt[n][32] ^ i_frame[n].event_stamp[32];
        ll_lead_r[n]     <= i_stream_cfg[n].ll_lead;
        reread_r[n]      <= i_frame[n].reread;
      end
      if (arm2_r[n]) begin
        horizon_lo_r[n]  <= {1'b0, time_r[n][31:0]} + {1'b0, ~lead_r[n]} + 33'd1;
        time_r[n][63:32] <= time_r[n][63:32] + 32'(time_carry_r[n]);
        latch_lo_r[n]    <= {1'b0, scan_r[n][31:0]} + {1'b0, ~ll_lead_r[n]} + 33'd1;
        scan_r[n][63:32] <= scan_r[n][63:32] + 32'(scan_carry_r[n]);
      end
      if (arm3_r[n]) begin
        latch_r[n] <= latch_borrow[n] ? '0 : {latch_hi[n][31:0], latch_lo_r[n][31:0]};
      end
      // unsigned minimum of the two horizons, compared by words
      if (arm4_r[n]) begin
        below_hi_r[n] <= latch_r[n][63:32] < horizon_r[n][63:32];
        equal_hi_r[n] <= latch_r[n][63:32] == horizon_r[n][63:32];
        below_lo_r[n] <= latch_r[n][31:0] < horizon_r[n][31:0];
      end
      newest_r[n] <= i_newest_stamp[i_stream_cfg[n].source];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ll_r[n] <= 1'b0;
      end else if (arm_r[n]) begin
        ll_r[n] <= i_stream_cfg[n].ll_en;
      end
    end

    // A positive lead adds 2^64 - lead, so a sum without a carry out of bit 63 has borrowed.
    // Such a horizon is taken as zero, because modulo 2^64 it would lie just below 2^64 and
    // the stream would wait for it until the give-up.
    assign horizon_hi[n] = {1'b0, time_r[n][63:32]} + {1'b0, {32{~lead_r[n][31]}}}
                         + 33'(horizon_lo_r[n][32]);
    assign latch_hi[n] = {1'b0, scan_r[n][63:32]} + {1'b0, {32{~ll_lead_r[n][31]}}}
                       + 33'(latch_lo_r[n][32]);
    assign horizon_borrow[n] = !lead_r[n][31] && !horizon_hi[n][32];
    assign latch_borrow[n] = !ll_lead_r[n][31] && !latch_hi[n][32];

    // The horizon starts at its maximum, so no stream passes it before its first frame.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        horizon_r[n] <= '1;
      end else if (arm3_r[n]) begin
        horizon_r[n] <= horizon_borrow[n] ? '0 : {horizon_hi[n][31:0], horizon_lo_r[n][31:0]};
      end else if (arm5_r[n]) begin
        // A re-read frame takes the scan-out horizon alone.
        if (reread_r[n] || below_hi_r[n] || (equal_hi_r[n] && below_lo_r[n])) begin
          horizon_r[n] <= latch_r[n];
        end
      end
    end
  end

  // PER-STREAM STATE
  quat_t       q_virtual_r    [NUM_STREAMS];
  logic        virtual_ok_r   [NUM_STREAMS];
  quat_t       q_ref_r        [NUM_STREAMS];
  logic        ref_ok_r       [NUM_STREAMS];
  logic        virtual_ll_r   [NUM_STREAMS];  // ll_en that stored q_v

  // ENGINE
  orient_req_t req_r;
  quat_t       q_meas_r;
  quat_t       q_pred_r;
  logic        cur_ll_r;
  logic        first_seen_r;  // exposure answer taken
  logic        state_ok;  // q_v stored with this ll_en
  logic        calc_start;
  logic        calc_done;
  quat_t       calc_q_virtual;
  logic        calc_clamped;
  quat_t       calc_q_ref;
  logic        calc_ref_valid;
  logic [LL_BUDGET_W-1:0] calc_row_budget;
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t cur_cfg;
  frame_t      cur_frame;
  // verilator lint_on UNUSEDSIGNAL
  logic        accepted;

  assign cur_cfg    = i_stream_cfg[cur_r];
  assign cur_frame  = i_frame[cur_r];
  assign calc_start = (state_r == ST_RSP) && i_r_valid && (!cur_ll_r || first_seen_r);
  assign state_ok   = (virtual_ll_r[cur_r] == cur_ll_r);
  assign accepted   = o_fo_valid && i_fo_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      cur_r        <= '0;
      cancel_r     <= 1'b0;
      cur_ll_r     <= 1'b0;
      first_seen_r <= 1'b0;
    end else begin
      if (i_r_valid) begin
        first_seen_r <= 1'b1;
      end

      if (state_r != ST_IDLE && (i_stream_drop[cur_r] || i_frame_start[cur_r])) begin
        cancel_r <= 1'b1;
      end

      unique case (state_r)
        ST_IDLE: begin
          cancel_r     <= 1'b0;
          first_seen_r <= 1'b0;
          if (pick_any) begin
            cur_r             <= pick;
            cur_ll_r          <= ll_r[pick];
            scan_time_r       <= scan_r[pick];
            req_r.source      <= i_stream_cfg[pick].source;
            req_r.time_stamp  <= time_r[pick];
            req_r.horizon     <= horizon_r[pick];
            req_r.tag         <= QTAG_W'(pick);
            req_r.give_up     <= !passed_r[pick];
            req_r.extrapolate <= 1'b0;
            req_r.span_limit  <= ll_r[pick] ? i_stream_cfg[pick].ll_span : '0;
            state_r           <= ST_REQ;
          end
        end
        ST_REQ: begin
          if (i_q_ready) begin
            if (cur_ll_r) begin
              req_r.time_stamp  <= scan_time_r;
              req_r.extrapolate <= 1'b1;
              state_r           <= ST_REQ2;
            end else begin
              state_r <= ST_RSP;
            end
          end
        end
        // The scan-out query follows the exposure query also for a frame dropped between them.
        ST_REQ2: begin
          if (i_q_ready) begin
            state_r <= ST_RSP;
          end
        end
        ST_RSP: begin
          if (calc_start) begin
            state_r <= ST_CALC;
          end
        end
        ST_CALC: begin
          if (calc_done) begin
            state_r <= cancel_r ? ST_IDLE : ST_OUT;
          end
        end
        ST_OUT: begin
          if (cancel_r || i_fo_ready || i_stream_drop[cur_r] || i_frame_start[cur_r]) begin
            state_r <= ST_IDLE;
          end
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // The answer is valid only with i_r_valid, and the calculation reads it one
  // cycle later, so it takes these copies rather than the response bus.
  always_ff @(posedge i_clk) begin
    if (i_r_valid && !first_seen_r) begin
      q_meas_r <= i_r_rsp.q;
    end
    if (i_r_valid && first_seen_r) begin
      q_pred_r <= i_r_rsp.q;
    end
  end

  // QUERY
  // The request is latched when the stream is picked, so a new frame start of
  // the same stream cannot change it while it waits for ready.
  assign o_q_valid = (state_r == ST_REQ) || (state_r == ST_REQ2);
  assign o_q_req   = req_r;

  // MARGIN SETTINGS
  // The margins and the table's extents reach the calculation from registers. The stream is
  // picked at least two cycles before the calculation starts, and its settings hold from then
  // on, so the copies are current when it reads them.
  logic [          15:0] margin_x_r;
  logic [          15:0] margin_y_r;
  logic                  lens_en_r;
  logic [LENS_EXT_W-1:0] lens_ex_r;
  logic [LENS_EXT_W-1:0] lens_ey_r;

  always_ff @(posedge i_clk) begin
    margin_x_r <= cur_cfg.margin_x;
    margin_y_r <= cur_cfg.margin_y;
    lens_en_r  <= cur_frame.src.lens_en;
    lens_ex_r  <= cur_frame.lens_ex;
    lens_ey_r  <= cur_frame.lens_ey;
  end

  // CALCULATION
  kv_smoother_calc u_calc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (calc_start),
      .i_q_meas      (q_meas_r),
      .i_q_pred      (q_pred_r),
      .i_ll_en       (cur_ll_r),
      .i_budget      (cur_cfg.ll_budget),
      .i_q_prev      (q_virtual_r[cur_r]),
      .i_prev_valid  (virtual_ok_r[cur_r] && state_ok),
      .i_q_ref       (q_ref_r[cur_r]),
      .i_ref_valid   (ref_ok_r[cur_r] && state_ok),
      .i_eis_en      (cur_cfg.eis_en),
      .i_lock        (cur_cfg.horizon_lock),
      .i_fx          (cur_frame.src.fx),
      .i_fy          (cur_frame.src.fy),
      .i_cx          (cur_frame.src.cx),
      .i_cy          (cur_frame.src.cy),
      .i_crop_x      (cur_cfg.crop_x),
      .i_crop_y      (cur_cfg.crop_y),
      .i_out_w       (cur_cfg.out_w),
      .i_out_h       (cur_cfg.out_h),
      .i_scale_x     (cur_cfg.scale_x),
      .i_scale_y     (cur_cfg.scale_y),
      .i_margin_x    (margin_x_r),
      .i_margin_y    (margin_y_r),
      .i_coef        (cur_cfg.smooth_coef),
      .i_lens_en     (lens_en_r),
      .i_lens_scale_x(cur_frame.src.lens_scale_x),
      .i_lens_scale_y(cur_frame.src.lens_scale_y),
      .i_lens_kxx    (cur_frame.src.lens_stretch.xx),
      .i_lens_kxy    (cur_frame.src.lens_stretch.xy),
      .i_lens_kyx    (cur_frame.src.lens_stretch.yx),
      .i_lens_kyy    (cur_frame.src.lens_stretch.yy),
      .i_lens_ex     (lens_ex_r),
      .i_lens_ey     (lens_ey_r),
      .o_done        (calc_done),
      .o_q_virtual   (calc_q_virtual),
      .o_clamped     (calc_clamped),
      .o_q_ref       (calc_q_ref),
      .o_ref_valid   (calc_ref_valid),
      .o_row_budget  (calc_row_budget)
  );

  // STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        virtual_ok_r[n] <= 1'b0;
        ref_ok_r[n]     <= 1'b0;
        virtual_ll_r[n] <= 1'b0;
      end
    end else if (accepted) begin
      virtual_ok_r[cur_r] <= 1'b1;
      ref_ok_r[cur_r]     <= calc_ref_valid;
      virtual_ll_r[cur_r] <= cur_ll_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accepted) begin
      q_virtual_r[cur_r] <= calc_q_virtual;
      q_ref_r[cur_r]     <= calc_q_ref;
    end
  end

  // OUTPUT
  // The clamp event is registered, so it follows the acceptance by one cycle.
  logic clamp_event_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        clamp_event_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        clamp_event_r[n] <= accepted && calc_clamped && (cur_r == STREAM_W'(n));
      end
    end
  end

  always_comb begin
    // A drop or a new start of the stream withdraws the result in its own cycle,
    // so a result of a dropped frame is never taken.
    o_fo_valid = (state_r == ST_OUT) && !cancel_r && !i_stream_drop[cur_r] && !i_frame_start[cur_r];
    o_fo.stream = cur_r;
    o_fo.q_virtual = calc_q_virtual;
    o_fo.q_frame = q_meas_r;
    o_fo.clamped = calc_clamped;
    o_fo.q_scan = cur_ll_r ? q_pred_r : '0;
    o_fo.row_budget = calc_row_budget;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_clamp_event[n] = clamp_event_r[n];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Held values are compared with registered copies rather than with $stable,
  // which one of the simulators misjudges on wide structures.
  orient_req_t   req_last_r;
  frame_orient_t fo_last_r;
  logic          req_wait_r;
  logic          fo_wait_r;

  always_ff @(posedge i_clk) begin
    req_last_r <= o_q_req;
    fo_last_r <= o_fo;
    req_wait_r <= i_rst_n && o_q_valid && !i_q_ready;
    fo_wait_r  <= i_rst_n && o_fo_valid && !i_fo_ready && !i_stream_drop[o_fo.stream]
                  && !i_frame_start[o_fo.stream];
  end

  // The lens fields of the frame record hold while the frame is computed.
  typedef struct packed {
    logic                    en;
    logic [LENS_SCALE_W-1:0] scale_x;
    logic [LENS_SCALE_W-1:0] scale_y;
    lens_stretch_t           stretch;
    logic [LENS_EXT_W-1:0]   ex;
    logic [LENS_EXT_W-1:0]   ey;
  } lens_view_t;

  lens_view_t lens_now;
  lens_view_t lens_last_r;
  logic       calc_held_r;

  assign lens_now = '{
          en: cur_frame.src.lens_en,
          scale_x: cur_frame.src.lens_scale_x,
          scale_y: cur_frame.src.lens_scale_y,
          stretch: cur_frame.src.lens_stretch,
          ex: cur_frame.lens_ex,
          ey: cur_frame.lens_ey
      };

  always_ff @(posedge i_clk) begin
    lens_last_r <= lens_now;
    calc_held_r <= i_rst_n && (state_r == ST_CALC) && !cancel_r && !i_stream_drop[cur_r]
                   && !i_frame_start[cur_r];
  end

  a_lens_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    calc_held_r && (state_r == ST_CALC) && !i_stream_drop[cur_r] && !i_frame_start[cur_r]
    |-> (lens_now == lens_last_r));
  a_margin_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    calc_start && !cancel_r && !i_stream_drop[cur_r] && !i_frame_start[cur_r]
    |-> (margin_x_r == cur_cfg.margin_x) && (margin_y_r == cur_cfg.margin_y)
        && (lens_en_r == cur_frame.src.lens_en) && (lens_ex_r == cur_frame.lens_ex)
        && (lens_ey_r == cur_frame.lens_ey));
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_wait_r |-> o_q_valid && (o_q_req == req_last_r));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> (state_r == ST_RSP) || ((state_r == ST_REQ2) && !first_seen_r));
  a_second_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_REQ) && i_q_ready && cur_ll_r |=> (state_r == ST_REQ2) && o_q_valid
        && o_q_req.extrapolate && (o_q_req.tag == QTAG_W'(cur_r)));
  a_extrapolate_late_latch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_q_valid |-> (o_q_req.extrapolate == (state_r == ST_REQ2))
        && (cur_ll_r || (o_q_req.span_limit == '0)));
  a_late_latch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != ST_IDLE) |=> $stable(cur_ll_r));
  a_rsp_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> (i_r_rsp.tag == QTAG_W'(cur_r)));
  // A drop or a new start of the stream may withdraw a waiting result.
  a_fo_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fo_wait_r && !i_stream_drop[fo_last_r.stream] && !i_frame_start[fo_last_r.stream]
    |-> o_fo_valid && (o_fo == fo_last_r));
  // A lead of zero or more never puts a horizon past its time, also when it borrows.
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_horizon_check
    a_horizon_not_after_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arm3_r[n] && !lead_r[n][31] |=> (horizon_r[n] <= time_r[n]));
    a_latch_not_after_scan :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arm3_r[n] && !ll_lead_r[n][31] |=> (latch_r[n] <= scan_r[n]));
  end
`endif

endmodule
