// Per-stream row state, row horizons and the choice of the next row job.
module kv_mesh_sched
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Only a few fields of the shared records matter here.
    // verilator lint_off UNUSEDSIGNAL
    input imu_cfg_t i_imu_cfg,
    input stream_cfg_t i_stream_cfg[NUM_STREAMS],
    input frame_t i_frame[NUM_STREAMS],
    // verilator lint_on UNUSEDSIGNAL
    input logic i_frame_start[NUM_STREAMS],
    input logic i_stream_drop[NUM_STREAMS],
    input logic [STAMP_W-1:0] i_newest_stamp[NUM_SOURCES],
    input logic i_fo_valid,
    output logic o_fo_ready,
    // verilator lint_off UNUSEDSIGNAL
    input frame_orient_t i_fo,  // the clamp flag is for the registers
    // verilator lint_on UNUSEDSIGNAL
    input logic [VROW_W-1:0] i_mesh_free[NUM_STREAMS],
    output logic [VROW_W-1:0] o_mesh_rows[NUM_STREAMS],
    input logic i_engine_busy,
    input logic i_row_done,
    input logic [STREAM_W-1:0] i_row_stream,
    output logic o_start,
    output job_t o_job,
    output logic o_cancel,
    output quat_t o_q_virtual[NUM_STREAMS],
    output quat_t o_q_frame[NUM_STREAMS],
    output quat_t o_q_scan[NUM_STREAMS],
    output logic [LL_BUDGET_W-1:0] o_row_budget[NUM_STREAMS]
);

  localparam int EPOCH_W = 2;
  localparam int WAIT_W = 24;
  localparam int ROW_W = VROW_W + 1;
  localparam int HMUL_A_W = 19;  // scale_y, unsigned Q2.16
  localparam int HMUL_B_W = 15;  // 2 v + 1, up to 8193
  localparam int NOMINAL_W = SRC_Y_W + 1;
  localparam int H_LAT = MUL_LAT + 1 + MUL_LAT + 3;  // issue to result
  localparam int STEP_A_W = VROW_W + 1;
  localparam int STEP_B_W = LL_STEP_W + 1;

  // STREAM STATE
  logic                    fo_ready_r;
  logic                    active_r    [NUM_STREAMS];
  logic  [     VROW_W-1:0] next_row_r  [NUM_STREAMS];
  logic  [     VROW_W-1:0] rows_r      [NUM_STREAMS];
  logic  [      SEQ_W-1:0] frame_id_r  [NUM_STREAMS];
  quat_t                   q_virtual_r [NUM_STREAMS];
  quat_t                   q_frame_r   [NUM_STREAMS];
  quat_t                   q_scan_r    [NUM_STREAMS];
  logic  [LL_BUDGET_W-1:0] row_budget_r[NUM_STREAMS];
  logic  [    EPOCH_W-1:0] epoch_r     [NUM_STREAMS];
  logic                    h_valid_r   [NUM_STREAMS];
  logic                    h_busy_r    [NUM_STREAMS];
  logic  [    STAMP_W-1:0] horizon_r   [NUM_STREAMS];
  logic  [    STAMP_W-1:0] scan_r      [NUM_STREAMS];
  logic  [     WAIT_W-1:0] wait_r      [NUM_STREAMS];

  logic                    fo_take     [NUM_STREAMS];
  logic                    slot_free   [NUM_STREAMS];
  logic                    stamp_ok    [NUM_STREAMS];
  logic                    stamp_ok_r  [NUM_STREAMS];
  logic                    waited_out  [NUM_STREAMS];
  logic                    ready       [NUM_STREAMS];
  logic                    ready_r     [NUM_STREAMS];
  logic                    give_up_r   [NUM_STREAMS];
  logic                    has_queries [NUM_STREAMS];
  logic                    pick        [NUM_STREAMS];
  logic                    h_issue     [NUM_STREAMS];
  logic                    h_done      [NUM_STREAMS];

  assign o_fo_ready = fo_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fo_ready_r <= 1'b0;
    end else begin
      fo_ready_r <= 1'b1;
    end
  end

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_ready
    logic [ROW_W-1:0] row_limit;

    assign fo_take[n] = i_fo_valid && fo_ready_r && (i_fo.stream == STREAM_W'(n));
    assign row_limit = ROW_W'(i_mesh_free[n]) + ROW_W'(MESH_RING);
    assign slot_free[n]  = active_r[n] && (next_row_r[n] < VROW_W'(NUM_ROWS))
                         && (ROW_W'(next_row_r[n]) < row_limit);
    assign stamp_ok[n] = stamp_ok_r[n];
    assign waited_out[n] = (wait_r[n] >= i_imu_cfg.giveup_limit);

    // A late-latch row queries for its own virtual camera when stabilization is off.
    assign has_queries[n] = i_stream_cfg[n].rs_en || (i_stream_cfg[n].ll_en && !i_stream_cfg[n].eis_en);

    // Readiness is registered, so the job choice starts from flops. A pick, a
    // drop or a new frame clears the horizon or the stream in the same cycle,
    // which masks a registered ready row that is no longer ready.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r[n]   <= 1'b0;
        give_up_r[n] <= 1'b0;
      end else begin
        ready_r[n]   <= slot_free[n] && h_valid_r[n]
                      && (!has_queries[n] || stamp_ok[n] || waited_out[n]);
        give_up_r[n] <= has_queries[n] && !stamp_ok[n];
      end
    end

    assign ready[n] = ready_r[n] && h_valid_r[n] && active_r[n];
  end

  // JOB CHOICE
  // A PREVIEW stream whose frame follows its producer goes first, then the
  // lowest horizon, then the lowest stream. A frame follows unless its event
  // took the last complete source frame. Both facts and the horizon compares
  // are taken from registers, and the job starts one cycle after the choice.
  logic                start_r;
  job_t                job_r;
  logic                preview_follows_r[NUM_STREAMS];
  logic                lower_r          [NUM_STREAMS] [NUM_STREAMS];
  logic                any_ready;
  logic [STREAM_W-1:0] best;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview_follows_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview_follows_r[n] <= (i_stream_cfg[n].cls == CLASS_PREVIEW) && !i_frame[n].reread;
      end
    end
  end

  // A horizon is written only while its row is not ready, and the row is ready
  // one cycle later at the earliest, once the new compare is registered. So
  // the compare is current whenever both rows are ready. Only pairs with m
  // below n are read.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int m = 0; m < NUM_STREAMS; m++) begin
        lower_r[n][m] <= (horizon_r[n] < horizon_r[m]);
      end
    end
  end

  // Stream n goes ahead of stream m below it when its key is lower, and stays
  // behind stream m above it unless that key is lower. The pairwise test is
  // the same choice as a scan in stream order, without a chain of compares.
  always_comb begin
    any_ready = 1'b0;
    best      = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic wins;
      wins = ready[n];
      for (int m = 0; m < NUM_STREAMS; m++) begin
        if (m < n) begin
          logic n_ahead;
          n_ahead = (preview_follows_r[n] && !preview_follows_r[m])
                  || ((preview_follows_r[n] == preview_follows_r[m]) && lower_r[n][m]);
          if (ready[m] && !n_ahead) begin
            wins = 1'b0;
          end
        end
        if (m > n) begin
          logic m_ahead;
          m_ahead = (preview_follows_r[m] && !preview_follows_r[n])
                  || ((preview_follows_r[m] == preview_follows_r[n]) && lower_r[m][n]);
          if (ready[m] && m_ahead) begin
            wins = 1'b0;
          end
        end
      end
      any_ready = any_ready || ready[n];
      if (wins) begin
        best = STREAM_W'(n);
      end
    end
  end

  logic choose;

  assign choose = any_ready && !i_engine_busy && !start_r;

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_pick
    assign pick[n] = choose && (best == STREAM_W'(n));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= choose;
    end
  end

  always_ff @(posedge i_clk) begin
    if (choose) begin
      job_r.stream    <= best;
      job_r.vrow      <= next_row_r[best];
      job_r.frame_id  <= frame_id_r[best];
      job_r.horizon   <= horizon_r[best];
      job_r.scan_time <= scan_r[best];
      job_r.give_up   <= give_up_r[best];
    end
  end

  assign o_start = start_r;
  assign o_job   = job_r;

  // A job is cancelled when its stream drops or restarts while it runs.
  logic cancel;

  always_comb begin
    cancel = 1'b0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if ((i_stream_drop[n] || i_frame_start[n]) && (job_r.stream == STREAM_W'(n))) begin
        cancel = 1'b1;
      end
    end
  end

  assign o_cancel = cancel && (i_engine_busy || start_r);

  // HORIZON PIPELINE
  // One request per cycle at most, and the configuration is read at the
  // stage that needs it because it is constant while a frame runs.
  logic                h_any;
  logic [STREAM_W-1:0] h_stream;

  always_comb begin
    h_any    = 1'b0;
    h_stream = '0;
    for (int n = NUM_STREAMS - 1; n >= 0; n--) begin
      if (active_r[n] && !h_valid_r[n] && !h_busy_r[n] && (next_row_r[n] < VROW_W'(NUM_ROWS))) begin
        h_any    = 1'b1;
        h_stream = STREAM_W'(n);
      end
    end
  end

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_h_issue
    assign h_issue[n] = h_any && (h_stream == STREAM_W'(n));
  end

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [VROW_W-1:0]   row;
    logic [EPOCH_W-1:0]  epoch;
  } h_tag_t;

  logic                   h0_valid_r;
  h_tag_t                 h0_tag_r;
  logic   [ HMUL_B_W-1:0] h0_v2p1_r;
  logic   [         17:0] h0_scale_r;
  logic   [OUT_DIM_W-1:0] cell_h;

  assign cell_h = (i_stream_cfg[h_stream].out_h + OUT_DIM_W'(15)) >> 4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h0_valid_r <= 1'b0;
    end else begin
      h0_valid_r <= h_any;
    end
  end

  always_ff @(posedge i_clk) begin
    h0_tag_r   <= '{stream: h_stream, row: next_row_r[h_stream], epoch: epoch_r[h_stream]};
    h0_v2p1_r  <= HMUL_B_W'({next_row_r[h_stream] * cell_h, 1'b1});
    h0_scale_r <= i_stream_cfg[h_stream].scale_y;
  end

  // crop-point row, Q.17
  logic                           h1_valid;
  logic   [HMUL_A_W+HMUL_B_W-1:0] h1_p;
  h_tag_t                         h_tag_line_r[H_LAT];

  kv_mul #(
      .A_W(HMUL_A_W),
      .B_W(HMUL_B_W)
  ) u_mul_row (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(h0_valid_r),
      .i_a    ({1'b0, h0_scale_r}),
      .i_b    (h0_v2p1_r),
      .o_valid(h1_valid),
      .o_p    (h1_p)
  );

  always_ff @(posedge i_clk) begin
    h_tag_line_r[0] <= h0_tag_r;
    for (int k = 1; k < H_LAT; k++) begin
      h_tag_line_r[k] <= h_tag_line_r[k-1];
    end
  end

  // nominal row
  // The record fields of the stage are selected a cycle ahead, by the tag one
  // stage behind, so the row sum starts from flops.
  logic        [ STREAM_W-1:0] h0_stream;
  logic signed [         23:0] h1_crop_y_r;
  logic        [         16:0] h1_margin_y_r;
  logic        [  SRC_Y_W-1:0] h1_height_r;
  logic signed [         34:0] yc_q17;
  logic signed [NOMINAL_W+3:0] row_floor;
  logic signed [NOMINAL_W+3:0] row_margin;
  logic signed [NOMINAL_W+3:0] row_last;
  logic                        h2_valid_r;
  logic        [  SRC_Y_W-1:0] h2_nominal_r;

  assign h0_stream = h_tag_line_r[MUL_LAT-2].stream;

  always_ff @(posedge i_clk) begin
    h1_crop_y_r <= i_stream_cfg[h0_stream].crop_y;
    // The lens row pad is part of the margin, so the row sum keeps its width.
    h1_margin_y_r <= 17'(i_stream_cfg[h0_stream].margin_y)
                     + (i_frame[h0_stream].src.lens_en ? 17'(i_frame[h0_stream].src.lens_row_pad) : '0);
    h1_height_r <= i_frame[h0_stream].src.height;
  end

  assign yc_q17     = 35'($signed({h1_crop_y_r, 9'd0})) + 35'(h1_p) - 35'(1 << 16);
  assign row_floor  = (NOMINAL_W + 4)'(yc_q17 >>> 17);
  assign row_margin = row_floor + (NOMINAL_W + 4)'(h1_margin_y_r);
  assign row_last   = (NOMINAL_W + 4)'(h1_height_r) - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h2_valid_r <= 1'b0;
    end else begin
      h2_valid_r <= h1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_margin < 0) begin
      h2_nominal_r <= '0;
    end else if (row_margin > row_last) begin
      h2_nominal_r <= SRC_Y_W'(row_last);
    end else begin
      h2_nominal_r <= SRC_Y_W'(row_margin);
    end
  end

  // row time
  logic                    h3_valid;
  logic [NOMINAL_W+32-1:0] h3_p;

  kv_mul #(
      .A_W(NOMINAL_W),
      .B_W(32)
  ) u_mul_time (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(h2_valid_r),
      .i_a    ({1'b0, h2_nominal_r}),
      .i_b    (i_frame[h_tag_line_r[MUL_LAT].stream].src.line_time),
      .o_valid(h3_valid),
      .o_p    (h3_p)
  );

  // scan-out offset of the row
  logic                         step_valid;
  logic [STEP_A_W+STEP_B_W-1:0] step_p;

  kv_mul #(
      .A_W(STEP_A_W),
      .B_W(STEP_B_W)
  ) u_mul_step (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(h2_valid_r),
      .i_a    ({1'b0, h_tag_line_r[MUL_LAT].row}),
      .i_b    ({1'b0, i_stream_cfg[h_tag_line_r[MUL_LAT].stream].ll_step}),
      .o_valid(step_valid),
      .o_p    (step_p)
  );

  // H = sof + row time + exposure / 2 - lead, in two word-wide halves, and
  // beside it t_scan = event + ll_offset + j ll_step and t_scan - ll_lead
  h_tag_t                     h3_tag;
  logic signed [        31:0] h3_lead;
  logic        [ STAMP_W-1:0] h3_offset;
  logic        [ STAMP_W-1:0] h3_lead_ext;
  logic        [ STAMP_W-1:0] h3_lead_inv;
  logic        [ STAMP_W-1:0] h3_ll_lead_inv;
  logic        [        31:0] h3_step;
  logic                       h4_valid_r;
  h_tag_t                     h4_tag_r;
  logic        [        33:0] h4_low_r;
  logic        [        33:0] h4_high_r;
  logic                       h4_lead_pos_r;
  logic        [        33:0] h4_scan_low_r;
  logic        [        31:0] h4_scan_high_r;
  logic        [        33:0] h4_latch_low_r;
  logic        [        33:0] h4_latch_high_r;
  logic                       h4_ll_lead_pos_r;
  logic                       h4_ll_en_r;
  logic                       h4_reread_r;
  logic        [        33:0] h4_high_sum;
  logic        [        33:0] h4_latch_high_sum;
  logic                       h4_borrow;
  logic                       h4_latch_borrow;
  logic                       h5_valid_r;
  h_tag_t                     h5_tag_r;
  logic        [ STAMP_W-1:0] h5_horizon_r;
  logic        [ STAMP_W-1:0] h5_scan_r;
  logic        [ STAMP_W-1:0] h5_latch_r;
  logic                       h5_ll_en_r;
  logic                       h5_reread_r;
  logic                       h6_valid_r;
  h_tag_t                     h6_tag_r;
  logic        [ STAMP_W-1:0] h6_horizon_r;
  logic        [ STAMP_W-1:0] h6_scan_r;

  // The record fields of the sum are selected a cycle ahead, by the tag one
  // stage behind, so the sum starts from flops.
  logic        [STREAM_W-1:0] h2_stream;
  logic        [ STAMP_W-1:0] h3_sof_r;
  logic        [        30:0] h3_exposure_half_r;
  logic signed [        31:0] h3_lead_r;
  logic        [ STAMP_W-1:0] h3_event_r;
  logic        [        31:0] h3_ll_offset_r;
  logic signed [        31:0] h3_ll_lead_r;
  logic                       h3_ll_en_r;
  logic                       h3_reread_r;

  assign h2_stream = h_tag_line_r[2*MUL_LAT-1].stream;

  always_ff @(posedge i_clk) begin
    h3_sof_r           <= i_frame[h2_stream].sof_stamp;
    h3_exposure_half_r <= i_frame[h2_stream].src.exposure[31:1];
    h3_lead_r          <= i_stream_cfg[h2_stream].lead;
    h3_event_r         <= i_frame[h2_stream].event_stamp;
    h3_ll_offset_r     <= i_stream_cfg[h2_stream].ll_offset;
    h3_ll_lead_r       <= i_stream_cfg[h2_stream].ll_lead;
    h3_ll_en_r         <= i_stream_cfg[h2_stream].ll_en;
    h3_reread_r        <= i_frame[h2_stream].reread;
  end

  assign h3_tag         = h_tag_line_r[2*MUL_LAT];
  assign h3_lead        = h3_lead_r;
  assign h3_offset      = STAMP_W'(h3_p);
  assign h3_lead_ext    = STAMP_W'(h3_lead);
  assign h3_lead_inv    = ~h3_lead_ext;
  assign h3_ll_lead_inv = ~STAMP_W'(h3_ll_lead_r);
  assign h3_step        = 32'(step_p);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h4_valid_r <= 1'b0;
      h5_valid_r <= 1'b0;
      h6_valid_r <= 1'b0;
    end else begin
      h4_valid_r <= h3_valid;
      h5_valid_r <= h4_valid_r;
      h6_valid_r <= h5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    h4_tag_r <= h3_tag;
    h4_low_r  <= 34'(h3_sof_r[31:0]) + 34'(h3_offset[31:0])
               + 34'(h3_exposure_half_r) + 34'(h3_lead_inv[31:0]) + 34'd1;
    h4_high_r <= 34'(h3_sof_r[63:32]) + 34'(h3_offset[63:32]) + 34'(h3_lead_inv[63:32]);
    h4_lead_pos_r <= !h3_lead[31];
    h4_scan_low_r <= 34'(h3_event_r[31:0]) + 34'(h3_ll_offset_r) + 34'(h3_step);
    h4_scan_high_r <= h3_event_r[63:32];
    h4_latch_low_r  <= 34'(h3_event_r[31:0]) + 34'(h3_ll_offset_r) + 34'(h3_step)
                     + 34'(h3_ll_lead_inv[31:0]) + 34'd1;
    h4_latch_high_r <= 34'(h3_event_r[63:32]) + 34'(h3_ll_lead_inv[63:32]);
    h4_ll_lead_pos_r <= !h3_ll_lead_r[31];
    h4_ll_en_r <= h3_ll_en_r;
    h4_reread_r <= h3_reread_r;
    h5_tag_r <= h4_tag_r;
    h5_horizon_r <= h4_borrow ? '0 : {h4_high_sum[31:0], h4_low_r[31:0]};
    h5_scan_r <= {h4_scan_high_r + 32'(h4_scan_low_r[33:32]), h4_scan_low_r[31:0]};
    h5_latch_r <= h4_latch_borrow ? '0 : {h4_latch_high_sum[31:0], h4_latch_low_r[31:0]};
    h5_ll_en_r <= h4_ll_en_r;
    h5_reread_r <= h4_reread_r;
  end

  // A positive lead adds 2^64 - lead, so a sum that stays below 2^64 has borrowed. Such a
  // horizon is taken as zero, because modulo 2^64 it would lie just below 2^64 and the row
  // would wait for it until the give-up. The high words keep two carry bits, so a sum whose
  // other terms alone pass 2^64 is not taken for a borrow.
  assign h4_high_sum       = h4_high_r + 34'(h4_low_r[33:32]);
  assign h4_latch_high_sum = h4_latch_high_r + 34'(h4_latch_low_r[33:32]);
  assign h4_borrow         = h4_lead_pos_r && (h4_high_sum[33:32] == 2'd0);
  assign h4_latch_borrow   = h4_ll_lead_pos_r && (h4_latch_high_sum[33:32] == 2'd0);

  // H_ll takes the scan-out term alone for a re-read frame.
  always_ff @(posedge i_clk) begin
    h6_tag_r  <= h5_tag_r;
    h6_scan_r <= h5_scan_r;
    if (h5_ll_en_r && (h5_reread_r || (h5_latch_r < h5_horizon_r))) begin
      h6_horizon_r <= h5_latch_r;
    end else begin
      h6_horizon_r <= h5_horizon_r;
    end
  end

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_h_done
    assign h_done[n] = h6_valid_r && (h6_tag_r.stream == STREAM_W'(n));
  end

  // STREAM UPDATE
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_stream
    logic take_result;
    logic row_stored;

    assign take_result = h_done[n] && (h6_tag_r.epoch == epoch_r[n])
                       && (h6_tag_r.row == next_row_r[n]);
    assign row_stored = i_row_done && (i_row_stream == STREAM_W'(n)) && !i_stream_drop[n];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[n]   <= 1'b0;
        next_row_r[n] <= '0;
        rows_r[n]     <= '0;
        epoch_r[n]    <= '0;
        h_valid_r[n]  <= 1'b0;
        h_busy_r[n]   <= 1'b0;
        wait_r[n]     <= '0;
      end else begin
        // horizon
        if (h_issue[n]) begin
          h_busy_r[n] <= 1'b1;
        end else if (h_done[n]) begin
          h_busy_r[n] <= 1'b0;
        end
        if (take_result) begin
          h_valid_r[n] <= 1'b1;
        end

        // wait for the horizon
        if (slot_free[n] && !pick[n]) begin
          if (wait_r[n] != '1) begin
            wait_r[n] <= wait_r[n] + 1'b1;
          end
        end else begin
          wait_r[n] <= '0;
        end

        // row start and store
        if (pick[n]) begin
          next_row_r[n] <= next_row_r[n] + 1'b1;
          h_valid_r[n]  <= 1'b0;
        end
        if (row_stored) begin
          rows_r[n] <= rows_r[n] + 1'b1;
        end

        // frame control
        if (fo_take[n]) begin
          active_r[n]   <= 1'b1;
          next_row_r[n] <= '0;
          h_valid_r[n]  <= 1'b0;
          epoch_r[n]    <= epoch_r[n] + 1'b1;
          wait_r[n]     <= '0;
        end
        if (i_stream_drop[n]) begin
          active_r[n] <= 1'b0;
        end
        if (i_frame_start[n]) begin
          active_r[n]   <= 1'b0;
          next_row_r[n] <= '0;
          rows_r[n]     <= '0;
          h_valid_r[n]  <= 1'b0;
          epoch_r[n]    <= epoch_r[n] + 1'b1;
          wait_r[n]     <= '0;
        end
      end
    end

    // The newest stamp of the stream's source is registered, and the horizon
    // test compares it with the horizon that the row holds in the next cycle,
    // so the test sees the stamp of two cycles before.
    logic [STAMP_W-1:0] horizon_nxt;
    logic [STAMP_W-1:0] source_newest_r;

    assign horizon_nxt = take_result ? h6_horizon_r : horizon_r[n];

    always_ff @(posedge i_clk) begin
      source_newest_r <= i_newest_stamp[i_stream_cfg[n].source];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stamp_ok_r[n] <= 1'b0;
      end else begin
        // A late-latch row waits for a sample stamped after its horizon, so
        // the history holds the whole interval that the horizon lies in.
        if (i_stream_cfg[n].ll_en) begin
          stamp_ok_r[n] <= (source_newest_r > horizon_nxt);
        end else begin
          stamp_ok_r[n] <= (source_newest_r >= horizon_nxt);
        end
      end
    end

    // The horizon starts at its maximum, so no row passes it before the first result.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        horizon_r[n] <= '1;
      end else if (take_result) begin
        horizon_r[n] <= h6_horizon_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (take_result) begin
        scan_r[n] <= h6_scan_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (fo_take[n]) begin
        frame_id_r[n]  <= i_frame[n].frame_id;
        q_virtual_r[n] <= i_fo.q_virtual;
        q_frame_r[n]   <= i_fo.q_frame;
        q_scan_r[n]    <= i_fo.q_scan;
        row_budget_r[n] <= i_fo.row_budget;
      end
    end

    assign o_mesh_rows[n] = rows_r[n];
    assign o_q_virtual[n] = q_virtual_r[n];
    assign o_q_frame[n]   = q_frame_r[n];
    assign o_q_scan[n]    = q_scan_r[n];
    assign o_row_budget[n] = row_budget_r[n];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_assert
    a_rows_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_r[n] <= VROW_W'(NUM_ROWS));
    a_rows_follow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rows_r[n] <= next_row_r[n] || !active_r[n]);
    a_ring_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick[n] |-> (ROW_W'(next_row_r[n]) < ROW_W'(i_mesh_free[n]) + ROW_W'(MESH_RING)));
  end
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_assert_choice
    // The last cycle's horizon is held in a register of its own, because $stable of a
    // net that copies an array element misreads in Verilator.
    logic [STAMP_W-1:0] horizon;
    logic [STAMP_W-1:0] horizon_last_r;
    assign horizon = horizon_r[n];
    always_ff @(posedge i_clk) horizon_last_r <= horizon;
    a_horizon_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) h_valid_r[n] |=> (horizon == horizon_last_r));
    a_pick_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pick[n] |-> ready[n]);
    for (genvar m = 0; m < NUM_STREAMS; m++) begin : g_other
      if (m != n) begin : g_pair
        a_preview_first :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (pick[n] && ready[m] && preview_follows_r[m]) |-> preview_follows_r[n]);
        a_lowest_horizon :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (pick[n] && ready[m] && (preview_follows_r[m] == preview_follows_r[n]))
          |-> ((horizon_r[n] < horizon_r[m]) || ((horizon_r[n] == horizon_r[m]) && (n < m))));
      end
    end
  end
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) choose |-> !i_engine_busy);
  a_step_beside_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid == h3_valid);
  a_horizon_without_latch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) h6_valid_r && !$past(
      h5_ll_en_r
  ) |-> (h6_horizon_r == $past(
      h5_horizon_r
  )));
  a_latch_not_later :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) h6_valid_r && !$past(
      h5_reread_r
  ) |-> (h6_horizon_r <= $past(
      h5_horizon_r
  )));
`endif

endmodule
