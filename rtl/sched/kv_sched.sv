// Scheduler: frame control of every stream, block dispatch and issue, isolation of faults.
module kv_sched
  import kv_pkg::*;
  import kv_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // configuration banks
    input  stream_cfg_t                  i_stream_cfg         [NUM_STREAMS],
    input  logic                         i_stream_pending     [NUM_STREAMS],
    input  stream_cfg_t                  i_stream_pend_cfg    [NUM_STREAMS],
    input  src_cfg_t                     i_stream_pend_src    [NUM_STREAMS],
    input  logic          [   GEN_W-1:0] i_stream_pend_gen    [NUM_STREAMS],
    output logic                         o_stream_activate    [NUM_STREAMS],
    output logic          [SOURCE_W-1:0] o_stream_activate_src[NUM_STREAMS],
    output logic          [   GEN_W-1:0] o_stream_activate_gen[NUM_STREAMS],
    // The source switch is pulsed at every SOF, and the register block applies it only
    // when a bank is pending, so the pending source bank itself is not read here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                         i_src_pending        [NUM_SOURCES],
    input  src_cfg_t                     i_src_pend_cfg       [NUM_SOURCES],
    // verilator lint_on UNUSEDSIGNAL
    output logic                         o_src_switch         [NUM_SOURCES],
    input  src_cfg_t                     i_src_cfg            [NUM_SOURCES],
    input  logic          [   GEN_W-1:0] i_src_gen            [NUM_SOURCES],
    output logic          [LENS_BANKS-1:0] o_lens_held        [NUM_SOURCES],
    input  logic                         i_abort              [NUM_STREAMS],
    output stream_event_t                o_stream_event       [NUM_STREAMS],
    output stream_state_e                o_stream_state       [NUM_STREAMS],

    // table check port of the mesh generator
    output logic       o_lens_chk_valid,
    output lens_rd_t   o_lens_chk,
    input  lens_word_t i_lens_chk_data,

    // producers and triggers
    input logic [NUM_SOURCES-1:0]                i_sof,
    input logic [NUM_SOURCES-1:0][BUF_IDX_W-1:0] i_sof_buf,
    input logic [NUM_SOURCES-1:0][  STAMP_W-1:0] i_sof_stamp,
    input logic [NUM_SOURCES-1:0][ROW_CNT_W-1:0] i_rows_released,
    input logic [NUM_STREAMS-1:0]                i_trigger,
    input logic [              STAMP_W-1:0]      i_timebase,

    // cache reserves
    output logic [NUM_STREAMS-1:0][MSHR_CNT_W-1:0] o_reserve_held,

    // frames
    output frame_t              o_frame      [NUM_STREAMS],
    output logic                o_frame_start[NUM_STREAMS],
    output logic                o_stream_drop[NUM_STREAMS],
    output logic   [VROW_W-1:0] o_mesh_free  [NUM_STREAMS],

    // mesh buffer writes
    input logic     i_mesh_wr_valid,
    // Only the stream, frame, row, column and source row of a vertex are used.
    // verilator lint_off UNUSEDSIGNAL
    input mesh_wr_t i_mesh_wr,
    // verilator lint_on UNUSEDSIGNAL

    // planner
    output logic                   o_plan_valid,
    input  logic                   i_plan_ready,
    output block_t                 o_plan,
    input  logic                   i_walk_done_valid,
    // Only the stream and sequence number identify a finished block.
    // verilator lint_off UNUSEDSIGNAL
    input  block_t                 i_walk_done,
    // verilator lint_on UNUSEDSIGNAL
    output logic   [ROW_CNT_W-1:0] o_rows_avail     [NUM_STREAMS],
    input  logic                   i_row_wait       [NUM_STREAMS],
    input  logic                   i_fp_err_valid,
    input  logic   [ STREAM_W-1:0] i_fp_err_stream,

    // cache
    output logic                 o_invalidate [NUM_STREAMS],
    output logic [    SEQ_W-1:0] o_retired_seq[NUM_STREAMS],
    input  logic [LOOKAHEAD-1:0] i_fill_busy  [NUM_STREAMS],
    input  logic                 i_mshr_busy  [NUM_STREAMS],
    input  logic                 i_ex_miss    [NUM_STREAMS],

    // execute
    output logic   o_exec_valid,
    input  logic   i_exec_ready,
    output block_t o_exec,
    input  logic   i_read_done_valid,
    // Only the stream and sequence number identify a finished block.
    // verilator lint_off UNUSEDSIGNAL
    input  block_t i_read_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic   i_blk_written_valid,
    // Only the stream and sequence number identify a finished block.
    // verilator lint_off UNUSEDSIGNAL
    input  block_t i_blk_written,
    // verilator lint_on UNUSEDSIGNAL

    // read and write paths
    input logic i_rd_err_valid[NUM_STREAMS],
    input err_e i_rd_err_code [NUM_STREAMS],
    input logic i_rd_busy     [NUM_STREAMS],
    input logic i_wr_err_valid[NUM_STREAMS],
    input err_e i_wr_err_code [NUM_STREAMS],
    input logic i_wr_busy     [NUM_STREAMS]
);

  // SOURCES
  logic                      src_event     [NUM_SOURCES];
  logic     [ BUF_IDX_W-1:0] src_event_buf [NUM_SOURCES];
  logic     [ ROW_CNT_W-1:0] src_event_rows[NUM_SOURCES];
  src_rec_t                  src_writing   [NUM_SOURCES];
  src_rec_t                  src_complete  [NUM_SOURCES];
  logic     [FRAME_NO_W-1:0] src_count     [NUM_SOURCES];
  logic                      sof           [NUM_SOURCES];
  logic     [ ROW_CNT_W-1:0] rows_released [NUM_SOURCES];

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    assign sof[s]           = i_sof[s];
    assign rows_released[s] = i_rows_released[s];

    kv_sched_source u_source (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_sof          (i_sof[s]),
        .i_sof_buf      (i_sof_buf[s]),
        .i_sof_stamp    (i_sof_stamp[s]),
        .i_rows_released(i_rows_released[s]),
        .i_src_cfg      (i_src_cfg[s]),
        .i_src_gen      (i_src_gen[s]),
        .o_switch       (o_src_switch[s]),
        .o_sof_event    (src_event[s]),
        .o_event_buf    (src_event_buf[s]),
        .o_event_rows   (src_event_rows[s]),
        .o_writing      (src_writing[s]),
        .o_complete     (src_complete[s]),
        .o_frame_count  (src_count[s])
    );
  end

  // TRIGGERS
  // Triggers take the same two-cycle path as the SOF so both meet the records in step.
  // The timebase goes along with them, so a trigger seen two cycles late is
  // stamped with the value of its port cycle.
  logic [NUM_STREAMS-1:0] trigger_d1_r;
  logic [NUM_STREAMS-1:0] trigger_d2_r;
  logic [    STAMP_W-1:0] timebase_d1_r;
  logic [    STAMP_W-1:0] timebase_d2_r;

  always_ff @(posedge i_clk) begin
    timebase_d1_r <= i_timebase;
    timebase_d2_r <= timebase_d1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trigger_d1_r <= '0;
      trigger_d2_r <= '0;
    end else begin
      trigger_d1_r <= i_trigger;
      trigger_d2_r <= trigger_d1_r;
    end
  end

  // BAND ENDS
  // The source rows of the first and last vertex of every stored row are
  // compared in the cycle after the last one, and the result goes to the
  // stream whose current frame the row belongs to.
  localparam logic [VCOL_W-1:0] LAST_VCOL = VCOL_W'(MESH_VTX_X - 1);

  logic signed [ COORD_W-1:0] left_y_r      [NUM_STREAMS];
  logic                       right_valid_r;
  logic        [STREAM_W-1:0] right_stream_r;
  logic        [   SEQ_W-1:0] right_frame_r;
  logic        [  VROW_W-1:0] right_vrow_r;
  logic signed [ COORD_W-1:0] right_y_r;
  logic                       vrow_done_r   [NUM_STREAMS];
  logic        [  VROW_W-1:0] vrow_r;
  logic                       right_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      right_valid_r  <= 1'b0;
      right_stream_r <= '0;
      right_frame_r  <= '0;
      right_vrow_r   <= '0;
      right_y_r      <= '0;
      vrow_r         <= '0;
      right_first_r  <= 1'b0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        left_y_r[n]    <= '0;
        vrow_done_r[n] <= 1'b0;
      end
    end else begin
      right_valid_r <= i_mesh_wr_valid && (i_mesh_wr.vcol == LAST_VCOL);
      if (i_mesh_wr_valid && (i_mesh_wr.vcol == LAST_VCOL)) begin
        right_stream_r <= i_mesh_wr.stream;
        right_frame_r  <= i_mesh_wr.frame_id;
        right_vrow_r   <= i_mesh_wr.vrow;
        right_y_r      <= i_mesh_wr.vtx.y;
      end
      if (right_valid_r) begin
        vrow_r        <= right_vrow_r;
        right_first_r <= right_y_r < left_y_r[right_stream_r];
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_mesh_wr_valid && (i_mesh_wr.stream == STREAM_W'(n)) && (i_mesh_wr.vcol == '0)) begin
          left_y_r[n] <= i_mesh_wr.vtx.y;
        end
        vrow_done_r[n] <= right_valid_r && (right_stream_r == STREAM_W'(n))
            && (right_frame_r == o_frame[n].frame_id);
      end
    end
  end

  // STREAMS
  logic        [ CACHE_WAYS-1:0] held_ways       [NUM_STREAMS];
  logic        [ MSHR_CNT_W-1:0] held_reserve    [NUM_STREAMS];
  logic        [ CACHE_WAYS-1:0] others_ways     [NUM_STREAMS];
  logic        [  RES_SUM_W-1:0] others_reserve  [NUM_STREAMS];
  logic        [ CACHE_WAYS-1:0] way_claim       [NUM_STREAMS];
  logic        [ CACHE_WAYS-1:0] others_way_claim[NUM_STREAMS];
  logic        [ MSHR_CNT_W-1:0] claim           [NUM_STREAMS];
  logic        [  RES_SUM_W-1:0] others_claim    [NUM_STREAMS];
  logic        [ MSHR_CNT_W-1:0] reserve_load    [NUM_STREAMS];
  logic        [  RES_SUM_W-1:0] others_load     [NUM_STREAMS];
  logic                          apply_request   [NUM_STREAMS];
  logic                          apply_grant     [NUM_STREAMS];
  logic                          refuse_request  [NUM_STREAMS];
  logic                          refuse_grant    [NUM_STREAMS];
  logic                          drop_now        [NUM_STREAMS];
  logic                          plan_request    [NUM_STREAMS];
  block_t                        plan_block      [NUM_STREAMS];
  logic                          plan_take       [NUM_STREAMS];
  logic                          head_ready      [NUM_STREAMS];
  logic                          head_filling    [NUM_STREAMS];
  block_t                        head_block      [NUM_STREAMS];
  logic        [    BEATS_W-1:0] exec_beats      [NUM_STREAMS];
  logic                          issue_take      [NUM_STREAMS];
  logic                          lens_run        [NUM_STREAMS];
  stream_cfg_t                   lens_bank       [NUM_STREAMS];
  src_cfg_t                      lens_src        [NUM_STREAMS];
  logic        [   SOURCE_W-1:0] lens_source     [NUM_STREAMS];
  logic                          lens_done       [NUM_STREAMS];
  logic                          lens_ok         [NUM_STREAMS];
  logic        [ LENS_EXT_W-1:0] lens_ex         [NUM_STREAMS];
  logic        [ LENS_EXT_W-1:0] lens_ey         [NUM_STREAMS];
  logic        [       FP_W-1:0] lens_fp         [NUM_STREAMS];
  logic                          lens_rd_valid;
  lens_rd_t                      lens_rd;
  logic        [ LENS_BANKS-1:0] lens_hold       [NUM_STREAMS] [NUM_SOURCES];
  logic        [LENS_SLOT_W-1:0] lens_slot_r;
  lens_word_t                    lens_chk_data_r;

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_stream
    kv_sched_frame #(
        .STREAM(n)
    ) u_frame (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_active          (i_stream_cfg[n]),
        .i_pending         (i_stream_pending[n]),
        .i_pend_cfg        (i_stream_pend_cfg[n]),
        .i_pend_src        (i_stream_pend_src[n]),
        .i_pend_gen        (i_stream_pend_gen[n]),
        .o_activate        (o_stream_activate[n]),
        .o_activate_src    (o_stream_activate_src[n]),
        .o_activate_gen    (o_stream_activate_gen[n]),
        .i_abort           (i_abort[n]),
        .o_event           (o_stream_event[n]),
        .o_state           (o_stream_state[n]),
        .i_src_event       (src_event),
        .i_src_event_buf   (src_event_buf),
        .i_src_event_rows  (src_event_rows),
        .i_src_writing     (src_writing),
        .i_src_complete    (src_complete),
        .i_src_count       (src_count),
        .i_trigger_event   (trigger_d2_r[n]),
        .i_trigger_stamp   (timebase_d2_r),
        .o_lens_run        (lens_run[n]),
        .o_lens_bank       (lens_bank[n]),
        .o_lens_src        (lens_src[n]),
        .o_lens_source     (lens_source[n]),
        .i_lens_done       (lens_done[n]),
        .i_lens_ok         (lens_ok[n]),
        .i_lens_ex         (lens_ex[n]),
        .i_lens_ey         (lens_ey[n]),
        .i_lens_fp         (lens_fp[n]),
        .o_lens_hold       (lens_hold[n]),
        .i_sof             (sof),
        .i_rows_released   (rows_released),
        .i_others_ways     (others_ways[n]),
        .i_others_reserve  (others_reserve[n]),
        .i_others_way_claim(others_way_claim[n]),
        .i_others_claim    (others_claim[n]),
        .i_others_load     (others_load[n]),
        .o_apply_request   (apply_request[n]),
        .i_apply_grant     (apply_grant[n]),
        .o_refuse_request  (refuse_request[n]),
        .i_refuse_grant    (refuse_grant[n]),
        .o_held_ways       (held_ways[n]),
        .o_held_reserve    (held_reserve[n]),
        .o_way_claim       (way_claim[n]),
        .o_claim           (claim[n]),
        .o_frame           (o_frame[n]),
        .o_frame_start     (o_frame_start[n]),
        .o_invalidate      (o_invalidate[n]),
        .o_drop            (o_stream_drop[n]),
        .o_drop_now        (drop_now[n]),
        .o_retired_seq     (o_retired_seq[n]),
        .o_mesh_free       (o_mesh_free[n]),
        .o_rows_avail      (o_rows_avail[n]),
        .i_vrow_done       (vrow_done_r[n]),
        .i_vrow            (vrow_r),
        .i_right_first     (right_first_r),
        .o_plan_request    (plan_request[n]),
        .o_plan_block      (plan_block[n]),
        .i_plan_take       (plan_take[n]),
        .i_walk_done       (i_walk_done_valid && (i_walk_done.stream == STREAM_W'(n))),
        .i_walk_done_seq   (i_walk_done.seq),
        .i_row_wait        (i_row_wait[n]),
        .i_fill_busy       (i_fill_busy[n]),
        .i_mshr_busy       (i_mshr_busy[n]),
        .i_ex_miss         (i_ex_miss[n]),
        .i_fp_err          (i_fp_err_valid && (i_fp_err_stream == STREAM_W'(n))),
        .o_head_ready      (head_ready[n]),
        .o_head_filling    (head_filling[n]),
        .o_head_block      (head_block[n]),
        .o_exec_beats      (exec_beats[n]),
        .i_issue_take      (issue_take[n]),
        .i_read_done       (i_read_done_valid && (i_read_done.stream == STREAM_W'(n))),
        .i_read_done_seq   (i_read_done.seq),
        .i_blk_written     (i_blk_written_valid && (i_blk_written.stream == STREAM_W'(n))),
        .i_blk_written_seq (i_blk_written.seq),
        .i_rd_err_valid    (i_rd_err_valid[n]),
        .i_rd_err_code     (i_rd_err_code[n]),
        .i_rd_busy         (i_rd_busy[n]),
        .i_wr_err_valid    (i_wr_err_valid[n]),
        .i_wr_err_code     (i_wr_err_code[n]),
        .i_wr_busy         (i_wr_busy[n])
    );
  end

  // TABLE CHECK
  // The streams take the port in turn, one cycle in four each, so the time of
  // a table check does not depend on the other streams. The check engine works
  // on the state of the stream whose slot it is.
  logic       lens_chk_valid_r;
  lens_rd_t   lens_chk_r;

  kv_sched_lens u_lens (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_run      (lens_run),
      .i_bank     (lens_bank),
      .i_src      (lens_src),
      .i_source   (lens_source),
      .i_slot     (lens_slot_r),
      .o_rd_valid (lens_rd_valid),
      .o_rd       (lens_rd),
      .i_rd_data  (lens_chk_data_r),
      .o_done     (lens_done),
      .o_ok       (lens_ok),
      .o_ex       (lens_ex),
      .o_ey       (lens_ey),
      .o_footprint(lens_fp)
  );

  // The returned word is registered once for every stream, so the port meets
  // no arithmetic.
  always_ff @(posedge i_clk) begin
    lens_chk_data_r <= i_lens_chk_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lens_slot_r      <= '0;
      lens_chk_valid_r <= 1'b0;
      lens_chk_r       <= '0;
    end else begin
      lens_slot_r      <= lens_slot_r + 1'b1;
      lens_chk_valid_r <= lens_rd_valid;
      if (lens_rd_valid) begin
        lens_chk_r <= lens_rd;
      end
    end
  end

  assign o_lens_chk_valid = lens_chk_valid_r;
  assign o_lens_chk       = lens_chk_r;

  // HELD TABLE BANKS
  // Records of the source with lens_en set hold their bank, and so do the
  // waiting events and the frames of every stream.
  logic [LENS_BANKS-1:0] lens_held_r[NUM_SOURCES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        lens_held_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        logic [LENS_BANKS-1:0] held;
        held = '0;
        if (src_writing[s].valid && src_writing[s].cfg.lens_en) begin
          held[src_writing[s].cfg.lens_bank] = 1'b1;
        end
        if (src_complete[s].valid && src_complete[s].cfg.lens_en) begin
          held[src_complete[s].cfg.lens_bank] = 1'b1;
        end
        for (int n = 0; n < NUM_STREAMS; n++) begin
          held = held | lens_hold[n][s];
        end
        lens_held_r[s] <= held;
      end
    end
  end

  assign o_lens_held = lens_held_r;

  // HANDOVER
  // One stream applies a bank per cycle, the lowest-numbered, so two streams never
  // take the same free way in one cycle. Refusals go the same way: two banks that
  // meet each other's claims in one cycle would otherwise both be refused, so the
  // higher-numbered stream is decided again against the claims that follow.
  always_comb begin
    for (int m = 0; m < NUM_STREAMS; m++) begin
      reserve_load[m] = (held_reserve[m] > claim[m]) ? held_reserve[m] : claim[m];
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      others_ways[n]      = '0;
      others_reserve[n]   = '0;
      others_way_claim[n] = '0;
      others_claim[n]     = '0;
      others_load[n]      = '0;
      for (int m = 0; m < NUM_STREAMS; m++) begin
        if (m != n) begin
          others_ways[n] = others_ways[n] | held_ways[m];
          others_reserve[n] = others_reserve[n] + RES_SUM_W'(held_reserve[m]);
          others_way_claim[n] = others_way_claim[n] | way_claim[m];
          others_claim[n] = others_claim[n] + RES_SUM_W'(claim[m]);
          others_load[n] = others_load[n] + RES_SUM_W'(reserve_load[m]);
        end
      end
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      apply_grant[n]  = apply_request[n];
      refuse_grant[n] = refuse_request[n];
      for (int m = 0; m < n; m++) begin
        if (apply_request[m]) begin
          apply_grant[n] = 1'b0;
        end
        if (refuse_request[m]) begin
          refuse_grant[n] = 1'b0;
        end
      end
    end
  end

  // The cache keeps apart exactly the reserves that the streams hold.
  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_reserve_held[n] = held_reserve[n];
    end
  end

  // ARBITRATION SETTINGS
  // The class, weight and bucket fields reach the arbiters through a register, so a
  // new active bank counts from the cycle after it appears.
  logic        preview      [NUM_STREAMS];
  logic [ 7:0] weight       [NUM_STREAMS];
  logic [15:0] bucket_period[NUM_STREAMS];
  logic [ 4:0] bucket_depth [NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview[n]       <= 1'b0;
        weight[n]        <= '0;
        bucket_period[n] <= '0;
        bucket_depth[n]  <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview[n]       <= i_stream_cfg[n].enable && (i_stream_cfg[n].cls == CLASS_PREVIEW);
        weight[n]        <= i_stream_cfg[n].weight;
        bucket_period[n] <= i_stream_cfg[n].bucket_period;
        bucket_depth[n]  <= i_stream_cfg[n].bucket_depth;
      end
    end
  end

  // DISPATCH TO THE PLANNER
  logic                     plan_valid_r;
  block_t                   plan_r;
  logic                     plan_free;
  logic   [NUM_STREAMS-1:0] plan_preview;
  logic   [NUM_STREAMS-1:0] plan_any;
  logic   [   STREAM_W-1:0] plan_next_r;
  logic   [   STREAM_W-1:0] plan_pick;
  logic                     plan_load;

  always_comb begin
    plan_free = !plan_valid_r || i_plan_ready;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      plan_any[n]     = plan_request[n];
      plan_preview[n] = plan_request[n] && preview[n];
    end
    plan_pick = (plan_preview != '0) ? rr_pick(plan_preview, plan_next_r) :
        rr_pick(plan_any, plan_next_r);
    plan_load = plan_free && (plan_any != '0);
    for (int n = 0; n < NUM_STREAMS; n++) begin
      plan_take[n] = plan_load && (plan_pick == STREAM_W'(n));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_valid_r <= 1'b0;
      plan_next_r  <= '0;
    end else if (plan_load) begin
      plan_valid_r <= 1'b1;
      plan_next_r  <= plan_pick + 1'b1;
    end else if (plan_free || drop_now[plan_r.stream]) begin
      // An offer of a stream that drops is withdrawn with the drop.
      plan_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_r <= '0;
    end else if (plan_load) begin
      plan_r <= plan_block[plan_pick];
    end
  end

  assign o_plan_valid = plan_valid_r;
  assign o_plan       = plan_r;

  // WORK IN EXECUTE
  logic [EXEC_BEATS_W-1:0] exec_beats_all;
  logic                    running        [NUM_STREAMS];

  always_comb begin
    exec_beats_all = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      exec_beats_all = exec_beats_all + EXEC_BEATS_W'(exec_beats[n]);
      running[n]     = (o_stream_state[n] == STATE_RUNNING);
    end
  end

  // ISSUE TO EXECUTE
  logic                  exec_valid_r;
  block_t                exec_r;
  logic                  exec_free;
  logic                  grant_valid;
  logic   [STREAM_W-1:0] grant;
  logic                  grant_priority;
  logic   [ TOKEN_W-1:0] tokens         [NUM_STREAMS];

  always_comb begin
    exec_free = !exec_valid_r || i_exec_ready;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      issue_take[n] = exec_free && grant_valid && (grant == STREAM_W'(n));
    end
  end

  kv_sched_arb u_arb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ready         (head_ready),
      .i_filling       (head_filling),
      .i_running       (running),
      .i_exec_beats    (exec_beats_all),
      .i_preview       (preview),
      .i_weight        (weight),
      .i_bucket_period (bucket_period),
      .i_bucket_depth  (bucket_depth),
      .i_take          (exec_free),
      .o_grant_valid   (grant_valid),
      .o_grant         (grant),
      .o_grant_priority(grant_priority),
      .o_tokens        (tokens)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r <= 1'b0;
    end else if (exec_free && grant_valid) begin
      exec_valid_r <= 1'b1;
    end else if (exec_free || drop_now[exec_r.stream]) begin
      exec_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_r <= '0;
    end else if (exec_free && grant_valid) begin
      exec_r <= head_block[grant];
    end
  end

  assign o_exec_valid = exec_valid_r;
  assign o_exec       = exec_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_plan_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_plan_valid && !i_plan_ready && !drop_now[o_plan.stream]
                   |=> o_plan_valid && $stable(
      o_plan
  ))
  else $error("dispatch offer changed before it was accepted");

  a_exec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_exec_valid && !i_exec_ready && !drop_now[o_exec.stream]
                   |=> o_exec_valid && $stable(
      o_exec
  ))
  else $error("issue offer changed before it was accepted");

  a_exec_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_exec_valid |-> !o_stream_drop[o_exec.stream])
  else $error("issue offer of a stream in its drop cycle");

  a_plan_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_plan_valid |-> !o_stream_drop[o_plan.stream])
  else $error("dispatch offer of a stream in its drop cycle");

  a_lens_read_in_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lens_rd_valid |-> lens_run[lens_slot_r])
  else $error("table read in the slot of a stream without a check");

  logic [NUM_STREAMS-1:0][NUM_SOURCES-1:0][LENS_BANKS-1:0] lens_hold_d_r;
  logic                                                    lens_hold_d_valid_r;

  always_ff @(posedge i_clk) begin
    lens_hold_d_valid_r <= i_rst_n;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        lens_hold_d_r[n][s] <= lens_hold[n][s];
      end
    end
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_assert_src
    for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_stream
      a_named_bank_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       lens_hold_d_valid_r |-> (o_lens_held[s] & lens_hold_d_r[n][s])
                       == lens_hold_d_r[n][s])
      else $error("table bank named by stream %0d not held on source %0d", n, s);
    end
  end

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_assert
    for (genvar m = n + 1; m < NUM_STREAMS; m++) begin : g_pair
      a_ways_exclusive :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_ways[n] & held_ways[m]) == '0)
      else $error("streams %0d and %0d hold the same way", n, m);
    end

    a_reserve_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     RES_SUM_W'(held_reserve[n]) + others_reserve[n] <= RES_SUM_W'(NUM_MSHRS))
    else $error("held reserves exceed the MSHR count");

    a_preview_priority :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     exec_free && head_ready[n] && preview[n] && (tokens[n] != '0)
                     |-> grant_priority && preview[grant])
    else $error("PREVIEW stream %0d with a token lost the issue", n);
  end
`endif

endmodule
