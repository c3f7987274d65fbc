// Frame control, block sequencing and fault handling of one stream.
module kv_sched_frame
  import kv_pkg::*;
  import kv_sched_pkg::*;
#(
    parameter int STREAM = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // banks
    input  stream_cfg_t                  i_active,
    input  logic                         i_pending,
    input  stream_cfg_t                  i_pend_cfg,
    input  src_cfg_t                     i_pend_src,
    input  logic          [   GEN_W-1:0] i_pend_gen,
    output logic                         o_activate,
    output logic          [SOURCE_W-1:0] o_activate_src,
    output logic          [   GEN_W-1:0] o_activate_gen,
    input  logic                         i_abort,
    output stream_event_t                o_event,
    output stream_state_e                o_state,

    // source records, aligned with the event stage
    input logic                      i_src_event     [NUM_SOURCES],
    input logic     [ BUF_IDX_W-1:0] i_src_event_buf [NUM_SOURCES],
    input logic     [ ROW_CNT_W-1:0] i_src_event_rows[NUM_SOURCES],
    input src_rec_t                  i_src_writing   [NUM_SOURCES],
    input src_rec_t                  i_src_complete  [NUM_SOURCES],
    input logic     [FRAME_NO_W-1:0] i_src_count     [NUM_SOURCES],
    input logic                      i_trigger_event,
    input logic     [   STAMP_W-1:0] i_trigger_stamp,  // timebase of the trigger at the port

    // lens table check, on the engine that the streams share, and held table banks
    output logic                  o_lens_run,
    output stream_cfg_t           o_lens_bank,
    output src_cfg_t              o_lens_src,
    output logic [  SOURCE_W-1:0] o_lens_source,
    input  logic                  i_lens_done,
    input  logic                  i_lens_ok,
    input  logic [LENS_EXT_W-1:0] i_lens_ex,
    input  logic [LENS_EXT_W-1:0] i_lens_ey,
    input  logic [      FP_W-1:0] i_lens_fp,
    output logic [LENS_BANKS-1:0] o_lens_hold[NUM_SOURCES],

    // producer, direct
    input logic                 i_sof          [NUM_SOURCES],
    input logic [ROW_CNT_W-1:0] i_rows_released[NUM_SOURCES],

    // way and reserve handover
    input  logic [CACHE_WAYS-1:0] i_others_ways,
    input  logic [ RES_SUM_W-1:0] i_others_reserve,
    input  logic [CACHE_WAYS-1:0] i_others_way_claim,
    input  logic [ RES_SUM_W-1:0] i_others_claim,
    input  logic [ RES_SUM_W-1:0] i_others_load,
    output logic                  o_apply_request,
    input  logic                  i_apply_grant,
    output logic                  o_refuse_request,
    input  logic                  i_refuse_grant,
    output logic [CACHE_WAYS-1:0] o_held_ways,
    output logic [MSHR_CNT_W-1:0] o_held_reserve,
    output logic [CACHE_WAYS-1:0] o_way_claim,
    output logic [MSHR_CNT_W-1:0] o_claim,

    // frame
    output frame_t                 o_frame,
    output logic                   o_frame_start,
    output logic                   o_invalidate,
    output logic                   o_drop,
    output logic                   o_drop_now,
    output logic   [    SEQ_W-1:0] o_retired_seq,
    output logic   [   VROW_W-1:0] o_mesh_free,
    output logic   [ROW_CNT_W-1:0] o_rows_avail,

    // vertex rows of the frame
    input logic              i_vrow_done,
    input logic [VROW_W-1:0] i_vrow,
    input logic              i_right_first,

    // planner
    output logic               o_plan_request,
    output block_t             o_plan_block,
    input  logic               i_plan_take,
    input  logic               i_walk_done,
    input  logic   [SEQ_W-1:0] i_walk_done_seq,
    input  logic               i_row_wait,

    // cache
    input logic [LOOKAHEAD-1:0] i_fill_busy,
    input logic                 i_mshr_busy,
    input logic                 i_ex_miss,
    input logic                 i_fp_err,

    // execute
    output logic                 o_head_ready,
    output logic                 o_head_filling,
    output block_t               o_head_block,
    output logic   [BEATS_W-1:0] o_exec_beats,
    input  logic                 i_issue_take,
    input  logic                 i_read_done,
    input  logic   [  SEQ_W-1:0] i_read_done_seq,
    input  logic                 i_blk_written,
    input  logic   [  SEQ_W-1:0] i_blk_written_seq,

    // read and write paths
    input logic i_rd_err_valid,
    input err_e i_rd_err_code,
    input logic i_rd_busy,
    input logic i_wr_err_valid,
    input err_e i_wr_err_code,
    input logic i_wr_busy
);

  // STATE
  frame_state_e                    state_r;
  frame_state_e                    state_nxt;

  // event queue
  logic                            queue_valid_r;
  logic                            queue_valid_nxt;
  // The record is valid whenever the queue is, so its valid bit is not read.
  // verilator lint_off UNUSEDSIGNAL
  src_rec_t                        queue_rec_r;
  // verilator lint_on UNUSEDSIGNAL
  logic          [   SOURCE_W-1:0] queue_source_r;
  logic                            queue_live_r;
  logic          [    STAMP_W-1:0] queue_stamp_r;
  logic                            queue_reread_r;

  // frame begin
  logic                            use_pending_r;
  logic                            fallback_r;
  logic                            launch_pending_r;
  logic          [   SOURCE_W-1:0] launch_source_r;
  logic          [      GEN_W-1:0] launch_gen_r;
  logic                            blocked;

  // running frame
  frame_t                          frame_r;
  logic          [   SOURCE_W-1:0] frame_source_r;
  logic                            frame_live_r;
  logic          [      SEQ_W-1:0] begun_r;
  logic          [  DST_MOD_W-1:0] begun_mod_r;
  logic                            frame_start_r;
  logic                            drop_r;
  err_e                            error_r;
  logic          [DRAIN_CNT_W-1:0] drain_count_r;
  stream_event_t                   event_r;
  stream_event_t                   event_nxt;

  // producer rows
  logic          [  ROW_CNT_W-1:0] rows_avail_r;
  logic          [     WAIT_W-1:0] wait_count_r;

  // BANK OF THE NEXT EVENT
  // The fields that pick and time an event are registered off the bank ports.
  // Only the trigger fields of the bank select the event.
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t                     event_bank;
  // verilator lint_on UNUSEDSIGNAL
  logic                            event_enable_r;
  logic          [   SOURCE_W-1:0] event_source_r;
  trig_e                           event_trigger_r;
  logic          [  ROW_CNT_W-1:0] event_trig_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_enable_r    <= 1'b0;
      event_source_r    <= '0;
      event_trigger_r   <= TRIG_SOF;
      event_trig_rows_r <= '0;
    end else begin
      event_enable_r    <= event_bank.enable;
      event_source_r    <= event_bank.source;
      event_trigger_r   <= event_bank.trigger;
      event_trig_rows_r <= event_bank.trig_rows;
    end
  end

  logic     [SOURCE_W-1:0] event_source;
  logic                    event_fire;
  logic                    take_writing;
  src_rec_t                event_rec;
  logic                    event_take;
  logic                    event_live;
  logic                    queue_overwritten;
  logic     [ STAMP_W-1:0] event_stamp;

  always_comb begin
    event_bank = i_pending ? i_pend_cfg : i_active;
    event_source = event_source_r;
    event_fire   = event_enable_r && !blocked && !i_abort
        && ((event_trigger_r == TRIG_SOF) ? i_src_event[event_source] : i_trigger_event);
    take_writing = (event_trigger_r == TRIG_SOF) || (i_src_writing[event_source].valid
        && (i_src_event_rows[event_source] >= event_trig_rows_r));
    event_rec = take_writing ? i_src_writing[event_source] : i_src_complete[event_source];
    event_stamp = (event_trigger_r == TRIG_SOF) ? event_rec.stamp : i_trigger_stamp;
    event_take = event_fire && event_rec.valid;
    // The record of the frame being written is at most two cycles old here, so
    // the short frame count identifies it exactly.
    event_live = (event_rec.frame_no == i_src_count[event_source]) && !i_sof[event_source];
    queue_overwritten = queue_valid_r && i_src_event[queue_source_r]
        && (i_src_event_buf[queue_source_r] == queue_rec_r.buf_idx);
  end

  // BANK SELECTION AT LAUNCH
  logic pending_usable;
  logic active_usable;
  logic quiet;
  logic launch;
  logic launch_use_pending;
  logic launch_discard;
  logic disable_apply;
  logic pending_same;

  always_comb begin
    pending_usable = i_pending && (i_pend_cfg.source == queue_source_r) &&
        !gen_older(queue_rec_r.gen, i_pend_gen);
    active_usable = i_active.enable && (i_active.source == queue_source_r);
    quiet = !i_rd_busy && !i_mshr_busy;
    disable_apply = (state_r == FS_IDLE) && i_pending && !i_pend_cfg.enable && !i_abort
        && !o_activate;
    launch = (state_r == FS_IDLE) && !disable_apply && queue_valid_r && quiet && !i_abort
        && !queue_overwritten && !event_take;
    launch_use_pending = pending_usable;
    launch_discard = launch && !pending_usable && !active_usable;
    pending_same = (i_pending == launch_pending_r) && (!launch_pending_r
        || ((i_pend_cfg.source == launch_source_r) && (i_pend_gen == launch_gen_r)));
  end

  // CONFIGURATION CHECK
  logic                  restart;
  logic                  confirm;
  logic                  check_done;
  logic                  check_ok;
  logic                  lens_relaunch;
  logic                  lens_pass;
  logic                  lens_ok;
  logic [      FP_W-1:0] check_fp;
  logic [LENS_EXT_W-1:0] lens_ex;
  logic [LENS_EXT_W-1:0] lens_ey;

  kv_sched_check_passes #(
      .STREAM(STREAM)
  ) u_passes (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_state             (state_r),
      .i_launch            (launch),
      .i_launch_use_pending(launch_use_pending),
      .i_use_pending       (use_pending_r),
      .i_restart           (restart),
      .i_confirm           (confirm),
      .i_active            (i_active),
      .i_pend_cfg          (i_pend_cfg),
      .i_src               (queue_rec_r.cfg),
      .i_source            (queue_source_r),
      .o_lens_run          (o_lens_run),
      .o_lens_bank         (o_lens_bank),
      .o_lens_src          (o_lens_src),
      .o_lens_source       (o_lens_source),
      .i_lens_done         (i_lens_done),
      .i_lens_ok           (i_lens_ok),
      .i_lens_ex           (i_lens_ex),
      .i_lens_ey           (i_lens_ey),
      .i_lens_fp           (i_lens_fp),
      .o_done              (check_done),
      .o_ok                (check_ok),
      .o_relaunch          (lens_relaunch),
      .o_lens_pass         (lens_pass),
      .o_lens_ok           (lens_ok),
      .o_footprint         (check_fp),
      .o_lens_ex           (lens_ex),
      .o_lens_ey           (lens_ey)
  );
  // HANDOVER
  logic begin_lost;
  logic bank_moved_r;

  // The confirm cycle takes the bank comparison from a register, which keeps
  // the bank ports off the frame record. Sampled in the cycle of the pulse,
  // where the pending flag is still set, it shows a commit that landed before
  // the pulse for a begin on either bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_moved_r <= 1'b0;
    end else begin
      bank_moved_r <= !pending_same;
    end
  end

  always_comb begin
    // A newer event, an overwrite, an abort or a commit sends the begin back to
    // the launch. A commit in the cycle of the pulse or later stays pending for
    // the next frame.
    restart = event_take || queue_overwritten || i_abort;
    if (state_r == FS_CONFIRM) begin
      restart = restart || bank_moved_r;
    end else begin
      restart = restart || !pending_same;
    end

    confirm = (state_r == FS_CONFIRM) && !restart;
    begin_lost = (((state_r == FS_APPLY) || (state_r == FS_CONFIRM)) && restart)
        || ((state_r == FS_SETTLE) && (event_take || queue_overwritten || i_abort));
  end

  // BLOCKS
  logic running;
  logic done_now;
  logic all_retired;
  logic cause_any;
  logic drop_now;
  logic drain_end;

  assign running = (state_r == FS_RUN);

  kv_sched_blocks #(
      .STREAM(STREAM)
  ) u_blocks (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_confirm        (confirm),
      .i_out_w          (i_active.out_w),
      .i_out_h          (i_active.out_h),
      .i_frame_start    (frame_start_r),
      .i_running        (running),
      .i_draining       (state_r == FS_DRAIN),
      .i_drop           (drop_now),
      .i_drain_end      (drain_end),
      .i_hold           (cause_any),
      .o_done           (done_now),
      .o_all_retired    (all_retired),
      .i_vrow_done      (i_vrow_done),
      .i_vrow           (i_vrow),
      .i_right_first    (i_right_first),
      .o_plan_request   (o_plan_request),
      .o_plan_block     (o_plan_block),
      .i_plan_take      (i_plan_take),
      .i_walk_done      (i_walk_done),
      .i_walk_done_seq  (i_walk_done_seq),
      .i_fill_busy      (i_fill_busy),
      .o_head_ready     (o_head_ready),
      .o_head_filling   (o_head_filling),
      .o_head_block     (o_head_block),
      .o_exec_beats     (o_exec_beats),
      .i_issue_take     (i_issue_take),
      .i_read_done      (i_read_done),
      .i_read_done_seq  (i_read_done_seq),
      .i_blk_written    (i_blk_written),
      .i_blk_written_seq(i_blk_written_seq),
      .o_retired_seq    (o_retired_seq),
      .o_mesh_free      (o_mesh_free)
  );

  // ROWS OF THE FRAME READ
  // A wait cycle compares the count with its value of the cycle before, both
  // registered, which keeps the producer ports off the wait counter.
  logic                 frame_live;
  logic [ROW_CNT_W-1:0] rows_avail_nxt;
  logic [ROW_CNT_W-1:0] rows_prev_r;
  logic                 rows_change;

  always_comb begin
    frame_live = frame_live_r && !i_sof[frame_source_r];
    if (!running) begin
      rows_avail_nxt = '0;
    end else if (frame_live) begin
      rows_avail_nxt = i_rows_released[frame_source_r];
    end else begin
      rows_avail_nxt = ROW_CNT_W'(frame_r.src.height);
    end
    rows_change = rows_avail_r != rows_prev_r;
  end

  // DROP CAUSES
  // Error inputs are registered first, which keeps them off the issue path.
  logic rd_err_r;
  logic wr_err_r;
  logic ex_miss_r;
  logic fp_err_r;
  logic abort_r;
  err_e rd_code_r;
  err_e wr_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_err_r  <= 1'b0;
      wr_err_r  <= 1'b0;
      ex_miss_r <= 1'b0;
      fp_err_r  <= 1'b0;
      abort_r   <= 1'b0;
      rd_code_r <= ERR_NONE;
      wr_code_r <= ERR_NONE;
    end else begin
      rd_err_r  <= i_rd_err_valid;
      wr_err_r  <= i_wr_err_valid;
      ex_miss_r <= i_ex_miss;
      abort_r   <= i_abort;
      if (i_fp_err) begin
        fp_err_r <= 1'b1;
      end else begin
        fp_err_r <= 1'b0;
      end
      rd_code_r <= i_rd_err_code;
      wr_code_r <= i_wr_err_code;
    end
  end

  logic       wait_step;
  logic       timeout_hit_r;
  logic       producer_timeout;
  logic       overrun;
  logic [3:0] local_code;
  err_e       drop_code;

  always_comb begin
    wait_step = running && i_row_wait && !rows_change;
    producer_timeout = running && timeout_hit_r;
    overrun = running && i_src_event[frame_source_r]
        && (i_src_event_buf[frame_source_r] == frame_r.src_buf) && !all_retired;

    if (producer_timeout) begin
      local_code = ERR_PROD_TIMEOUT;
    end else if (overrun) begin
      local_code = ERR_OVERRUN;
    end else if (ex_miss_r) begin
      local_code = ERR_EXEC_MISS;
    end else if (abort_r) begin
      local_code = ERR_ABORT;
    end else if (fp_err_r) begin
      local_code = ERR_FOOTPRINT;
    end else begin
      local_code = ERR_NONE;
    end

    drop_code = first_error(rd_err_r ? rd_code_r : ERR_NONE, wr_err_r ? wr_code_r : ERR_NONE,
                            local_code, ERR_NONE);
    cause_any = rd_err_r || wr_err_r || ex_miss_r || abort_r || fp_err_r || overrun
        || producer_timeout;
    drop_now = running && !done_now && cause_any;
  end

  // FRAME CONTROL
  logic config_error;
  logic lens_error;
  logic skip;

  always_comb begin
    state_nxt       = state_r;
    queue_valid_nxt = queue_valid_r;
    event_nxt       = '0;
    config_error    = 1'b0;
    lens_error      = 1'b0;
    skip            = 1'b0;
    drain_end       = 1'b0;

    case (state_r)
      FS_IDLE: begin
        if (disable_apply) begin
          queue_valid_nxt = 1'b0;
          skip = queue_valid_r;
        end else if (launch_discard) begin
          queue_valid_nxt = 1'b0;
          skip = 1'b1;
        end else if (launch) begin
          state_nxt = FS_CHECK;
        end
      end

      FS_CHECK: begin
        if (restart) begin
          state_nxt = FS_IDLE;
        end else if (check_done) begin
          if (check_ok && queue_rec_r.cfg.lens_en && !lens_pass) begin
            state_nxt = FS_LENS;
          end else if (check_ok && (!lens_pass || lens_ok)) begin
            state_nxt = FS_HANDOVER;
          end else begin
            // The second pass fails only by the table, so the stream stays unblocked.
            state_nxt = FS_IDLE;
            queue_valid_nxt = 1'b0;
            skip = fallback_r;
            config_error = !fallback_r && !lens_pass;
            lens_error = !fallback_r && lens_pass;
          end
        end
      end

      FS_LENS: begin
        if (restart) begin
          state_nxt = FS_IDLE;
        end else if (lens_relaunch) begin
          state_nxt = FS_CHECK;
        end
      end

      FS_HANDOVER: begin
        if (restart) begin
          state_nxt = FS_IDLE;
        end else if (i_refuse_grant) begin
          state_nxt = FS_IDLE;
          queue_valid_nxt = 1'b0;
          skip = fallback_r;
          config_error = !fallback_r;
        end else if (i_apply_grant) begin
          state_nxt = FS_APPLY;
        end
      end

      FS_APPLY: begin
        state_nxt = restart ? FS_IDLE : FS_SETTLE;
      end

      FS_SETTLE: begin
        state_nxt = (event_take || queue_overwritten || i_abort) ? FS_IDLE : FS_CONFIRM;
      end

      FS_CONFIRM: begin
        if (restart) begin
          state_nxt = FS_IDLE;
        end else begin
          state_nxt = FS_RUN;
          queue_valid_nxt = 1'b0;
        end
      end

      FS_RUN: begin
        if (done_now) begin
          state_nxt = FS_IDLE;
          event_nxt.frame_done = 1'b1;
        end else if (drop_now) begin
          state_nxt = FS_DRAIN;
        end
      end

      FS_DRAIN: begin
        if ((drain_count_r == DRAIN_CNT_W'(DRAIN_MIN)) && !i_rd_busy && !i_mshr_busy && !i_wr_busy)
        begin
          state_nxt = FS_IDLE;
          drain_end = 1'b1;
        end
      end

      default: begin
        state_nxt = FS_IDLE;
      end
    endcase

    // The overwrite discards the waiting event in any state, and so does an abort.
    if (queue_overwritten && !confirm) begin
      queue_valid_nxt = 1'b0;
      skip = 1'b1;
    end
    if (i_abort) begin
      queue_valid_nxt = 1'b0;
    end
    if (event_fire) begin
      if (event_rec.valid) begin
        skip = skip || (queue_valid_nxt && !confirm);
        queue_valid_nxt = 1'b1;
      end else begin
        skip = 1'b1;
      end
    end

    event_nxt.sof_taken = confirm;
    event_nxt.frame_skipped = skip;
    if (config_error || lens_error) begin
      event_nxt.frame_dropped = 1'b1;
      event_nxt.error = ERR_CONFIG;
    end else if (drain_end) begin
      event_nxt.frame_dropped = 1'b1;
      event_nxt.error = error_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= FS_IDLE;
      queue_valid_r <= 1'b0;
      event_r       <= '0;
      drain_count_r <= '0;
    end else begin
      state_r       <= state_nxt;
      queue_valid_r <= queue_valid_nxt;
      event_r       <= event_nxt;
      if (state_r != FS_DRAIN) begin
        drain_count_r <= '0;
      end else if (drain_count_r != DRAIN_CNT_W'(DRAIN_MIN)) begin
        drain_count_r <= drain_count_r + 1'b1;
      end
    end
  end

  // QUEUE AND LAUNCH RECORDS
  // A record stays live, that is still being written, until the next SOF of its
  // source at the port, however long it waits or runs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_live_r <= 1'b0;
      frame_live_r <= 1'b0;
    end else begin
      if (event_take) begin
        queue_live_r <= event_live;
      end else if (i_sof[queue_source_r]) begin
        queue_live_r <= 1'b0;
      end
      if (confirm) begin
        frame_live_r <= queue_live_r && !i_sof[queue_source_r];
      end else if (i_sof[frame_source_r]) begin
        frame_live_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_rec_r      <= '0;
      queue_source_r   <= '0;
      queue_stamp_r    <= '0;
      queue_reread_r   <= 1'b0;
      use_pending_r    <= 1'b0;
      fallback_r       <= 1'b0;
      launch_pending_r <= 1'b0;
      launch_source_r  <= '0;
      launch_gen_r     <= '0;
    end else begin
      if (event_take) begin
        queue_rec_r    <= event_rec;
        queue_source_r <= event_source;
        queue_stamp_r  <= event_stamp;
        queue_reread_r <= !take_writing;
      end
      if (launch) begin
        use_pending_r    <= launch_use_pending;
        fallback_r       <= i_pending && !pending_usable;
        launch_pending_r <= i_pending;
        launch_source_r  <= i_pend_cfg.source;
        launch_gen_r     <= i_pend_gen;
      end
    end
  end

  // BANK ADMISSION
  kv_sched_bank #(
      .STREAM(STREAM)
  ) u_bank (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state           (state_r),
      .i_use_pending     (use_pending_r),
      .i_launch_source   (launch_source_r),
      .i_launch_gen      (launch_gen_r),
      .i_restart         (restart),
      .i_begin_lost      (begin_lost),
      .i_frame_end       (done_now || drain_end),
      .i_config_error    (config_error),
      .i_disable_apply   (disable_apply),
      .o_blocked         (blocked),
      .i_active_enable   (i_active.enable),
      .i_active_ways     (i_active.way_mask),
      .i_active_reserve  (i_active.mshr_reserve),
      .i_pending         (i_pending),
      .i_pend_enable     (i_pend_cfg.enable),
      .i_pend_source     (i_pend_cfg.source),
      .i_pend_gen        (i_pend_gen),
      .i_pend_ways       (i_pend_cfg.way_mask),
      .i_pend_reserve    (i_pend_cfg.mshr_reserve),
      .o_activate        (o_activate),
      .o_activate_src    (o_activate_src),
      .o_activate_gen    (o_activate_gen),
      .i_others_ways     (i_others_ways),
      .i_others_reserve  (i_others_reserve),
      .i_others_way_claim(i_others_way_claim),
      .i_others_claim    (i_others_claim),
      .i_others_load     (i_others_load),
      .o_apply_request   (o_apply_request),
      .i_apply_grant     (i_apply_grant),
      .o_refuse_request  (o_refuse_request),
      .i_refuse_grant    (i_refuse_grant),
      .o_held_ways       (o_held_ways),
      .o_held_reserve    (o_held_reserve),
      .o_way_claim       (o_way_claim),
      .o_claim           (o_claim)
  );

  // FRAME RECORD
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r        <= '0;
      frame_source_r <= '0;
      begun_r        <= '0;
      begun_mod_r    <= '0;
      frame_start_r  <= 1'b0;
      drop_r         <= 1'b0;
      error_r        <= ERR_NONE;
    end else begin
      frame_start_r <= confirm;
      drop_r        <= drop_now;
      if (confirm) begin
        frame_r.running   <= 1'b1;
        frame_r.frame_id  <= begun_r;
        frame_r.src       <= queue_rec_r.cfg;
        frame_r.src_buf   <= queue_rec_r.buf_idx;
        frame_r.sof_stamp <= queue_rec_r.stamp;
        frame_r.event_stamp <= queue_stamp_r;
        frame_r.reread    <= queue_reread_r;
        frame_r.dst_buf   <= dst_index(begun_mod_r, i_active.dst_count);
        frame_r.footprint <= check_fp;
        if (queue_rec_r.cfg.lens_en) begin
          frame_r.lens_ex <= lens_ex;
          frame_r.lens_ey <= lens_ey;
        end else begin
          frame_r.lens_ex <= '0;
          frame_r.lens_ey <= '0;
        end
        frame_source_r    <= queue_source_r;
        begun_r           <= begun_r + 1'b1;
        begun_mod_r       <= (begun_mod_r == DST_MOD_W'(DST_MOD - 1)) ? '0 : begun_mod_r + 1'b1;
      end else if (done_now || drop_now) begin
        frame_r.running <= 1'b0;
      end
      if (drop_now) begin
        error_r <= drop_code;
      end
    end
  end

  // PRODUCER WAIT AND ROWS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_avail_r  <= '0;
      rows_prev_r   <= '0;
      wait_count_r  <= '0;
      timeout_hit_r <= 1'b0;
    end else begin
      rows_avail_r <= rows_avail_nxt;
      rows_prev_r <= rows_avail_r;
      wait_count_r <= wait_step ? wait_count_r + 1'b1 : '0;
      // The limit is compared a cycle ahead to keep the compare off the issue path.
      timeout_hit_r <= wait_step && (i_active.prod_timeout != '0)
          && ((wait_count_r + 1'b1) == i_active.prod_timeout);
    end
  end

  // HELD TABLE BANKS
  // The waiting event and the frame from its begin until it is written or
  // drained name the table bank of their record.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      o_lens_hold[s] = '0;
    end
    if (queue_valid_r && queue_rec_r.cfg.lens_en) begin
      o_lens_hold[queue_source_r][queue_rec_r.cfg.lens_bank] = 1'b1;
    end
    if (((state_r == FS_RUN) || (state_r == FS_DRAIN)) && frame_r.src.lens_en) begin
      o_lens_hold[frame_source_r][frame_r.src.lens_bank] = 1'b1;
    end
  end

  // OUTPUTS
  always_comb begin
    case (state_r)
      FS_RUN:   o_state = STATE_RUNNING;
      FS_DRAIN: o_state = STATE_DRAINING;
      FS_IDLE:  o_state = queue_valid_r ? STATE_WAITING : STATE_IDLE;
      default:  o_state = STATE_WAITING;
    endcase
  end

  assign o_event       = event_r;
  assign o_frame       = frame_r;
  assign o_frame_start = frame_start_r;
  assign o_invalidate  = frame_start_r;
  assign o_drop        = drop_r;
  assign o_drop_now    = drop_now;
  assign o_rows_avail  = rows_avail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_running_holds_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   running |-> (o_held_ways == i_active.way_mask)
                   && (o_held_reserve == i_active.mshr_reserve))
  else $error("stream %0d: running with ways or reserve it does not hold", STREAM);

  a_pending_source_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   launch && launch_use_pending && (queue_rec_r.gen == i_pend_gen)
                   |-> queue_rec_r.cfg == i_pend_src)
  else $error("stream %0d: source record differs from the source bank committed with it", STREAM);

  // The planner reads no row that this count does not cover, so it must be the
  // producer's count of the cycle before while the frame is being written. A
  // count that falls without an SOF (a lost pulse) is followed one cycle late.
  logic [ROW_CNT_W-1:0] released_d_r;
  logic                 live_d_r;

  always_ff @(posedge i_clk) begin
    released_d_r <= i_rows_released[frame_source_r];
    live_d_r     <= running && frame_live;
  end

  a_rows_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   live_d_r |-> rows_avail_r == released_d_r)
  else $error("stream %0d: rows available differ from the rows released", STREAM);

  a_sof_event_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   event_take && (event_trigger_r == TRIG_SOF)
                   |-> take_writing && (event_stamp == i_src_writing[event_source].stamp))
  else $error("stream %0d: SOF event without the stamp of the frame that starts", STREAM);

  a_frame_stamp_of_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   confirm |=> o_frame.event_stamp == $past(queue_stamp_r)
                   && o_frame.reread == $past(queue_reread_r))
  else $error("stream %0d: frame record without the stamp of its event", STREAM);

  a_begin_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) confirm |-> !i_rd_busy && !i_mshr_busy)
  else $error("stream %0d: frame begins with reads outstanding", STREAM);
`endif

endmodule
