// Fetch planner: block footprints and the gated row-by-row walk of line lookups.
module kv_planner
  import kv_pkg::*;
  import kv_plan_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  stream_cfg_t                 i_stream_cfg     [NUM_STREAMS],
    input  frame_t                      i_frame          [NUM_STREAMS],
    input  logic                        i_stream_drop    [NUM_STREAMS],
    input  logic                        i_plan_valid,
    output logic                        o_plan_ready,
    input  block_t                      i_plan,
    output logic                        o_walk_done_valid,
    output block_t                      o_walk_done,
    input  logic        [ROW_CNT_W-1:0] i_rows_avail     [NUM_STREAMS],
    output logic                        o_row_wait       [NUM_STREAMS],
    input  logic        [    SEQ_W-1:0] i_retired_seq    [NUM_STREAMS],
    input  logic        [   VROW_W-1:0] i_mesh_rows      [NUM_STREAMS],
    output logic                        o_mrd_valid,
    output logic        [ STREAM_W-1:0] o_mrd_stream,
    output logic        [   VCOL_W-1:0] o_mrd_col,
    input  vertex_t                     i_mrd_data       [  MESH_RING],
    output logic                        o_pf_valid,
    input  logic                        i_pf_ready,
    output pf_req_t                     o_pf,
    input  logic                        i_pf_rsp_valid,
    input  pf_rsp_t                     i_pf_rsp,
    input  logic                        i_pf_lost_valid,
    input  logic        [ STREAM_W-1:0] i_pf_lost_stream,
    input  logic        [LOOKAHEAD-1:0] i_pf_lost_slots,
    input  logic                        i_pf_freed       [NUM_STREAMS],
    output logic                        o_fp_err_valid,
    output logic        [ STREAM_W-1:0] o_fp_err_stream
);

  localparam int SLOTS = LOOKAHEAD;
  localparam int SLOT_IDX_W = SLOT_W;
  localparam int ENTRY_W = STREAM_W + SLOT_IDX_W;

  // RESET RELEASE
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign o_plan_ready = run_r;

  // STREAM INPUTS
  // The released-row count and the oldest unretired slot are registered. A
  // released count one cycle old is never above the true one, so the gate holds,
  // and slots between an old and a new oldest slot are empty, so the age order holds.
  // The oldest slot is also kept as the set of slots at or after it, which the
  // searches in age order take in place of a rotation.
  logic [ ROW_CNT_W-1:0] rows_avail_r [NUM_STREAMS];
  logic                  rows_fell    [NUM_STREAMS];  // count below last cycle's
  logic [SLOT_IDX_W-1:0] oldest_seq_r [NUM_STREAMS];
  logic [     SLOTS-1:0] oldest_from_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        rows_avail_r[n]  <= '0;
        oldest_seq_r[n]  <= '0;
        oldest_from_r[n] <= '1;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        rows_avail_r[n] <= i_rows_avail[n];
        oldest_seq_r[n] <= i_retired_seq[n][SLOT_IDX_W-1:0];
        for (int s = 0; s < SLOTS; s++) begin
          oldest_from_r[n][s] <= SLOT_IDX_W'(s) >= i_retired_seq[n][SLOT_IDX_W-1:0];
        end
      end
    end
  end

  // A released count normally only grows, but a lost SOF makes it fall. A
  // walk of a stream whose count fell in this cycle sends nothing, because the
  // count of the cycle before is no longer a bound.
  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      rows_fell[n] = i_rows_avail[n] < rows_avail_r[n];
    end
  end

  // SLOT STATE
  // The slot flags are registers of the slot store and keep their names here.
  logic slot_valid_r[NUM_STREAMS][SLOTS];
  block_t slot_blk_r[NUM_STREAMS][SLOTS];
  logic fp_ready_r[NUM_STREAMS][SLOTS];
  logic issued_r[NUM_STREAMS][SLOTS];
  logic retry_r[NUM_STREAMS][SLOTS];
  logic wait_r[NUM_STREAMS][SLOTS];
  logic lost_r[NUM_STREAMS][SLOTS];
  logic retried_r[NUM_STREAMS][SLOTS];
  logic rewound_r[NUM_STREAMS][SLOTS];
  logic [TRK_CNT_W-1:0] inflight_r[NUM_STREAMS][SLOTS];
  cursor_t cursor_r[NUM_STREAMS][SLOTS];
  logic hold_r[NUM_STREAMS];
  logic [PLAN_GEN_W-1:0] gen_r[NUM_STREAMS];
  logic refuse_r;
  logic [STREAM_W-1:0] refuse_stream_r;
  logic [SLOT_IDX_W-1:0] refuse_slot_r;
  logic refuse_ready;
  logic [SLOT_IDX_W-1:0] oldest[NUM_STREAMS];
  logic oldest_ok[NUM_STREAMS];
  logic is_oldest[NUM_STREAMS][SLOTS];
  logic fp_err[NUM_STREAMS];  // footprint overflow reported, drop awaited

  // A walk that stops leaves its cursor here for a cycle before the slot takes it.
  logic wb_valid_r;
  logic [STREAM_W-1:0] wb_stream_r;
  logic [SLOT_IDX_W-1:0] wb_slot_r;
  cursor_t wb_cur_r;
  logic wb_issued_r;
  logic wb_seen_r;  // the slot took its cursor in the cycle before
  logic [STREAM_W-1:0] wb_seen_stream_r;
  logic [SLOT_IDX_W-1:0] wb_seen_slot_r;

  // AGE ORDER
  function automatic logic [SLOT_IDX_W-1:0] age_of(input logic [SLOT_IDX_W-1:0] slot,
                                                   input logic [SLOT_IDX_W-1:0] base);
    return slot - base;
  endfunction

  // FOOTPRINT JOBS
  logic                     plan_take;
  logic                     fp_done_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The result names its block in full and the slots are addressed by stream
  // and seq. A walk starts at the lowest rows; its boxes are read from the store.
  block_t                   fp_done_blk;
  footprint_t               fp_done_fp;
  // verilator lint_on UNUSEDSIGNAL
  logic                     fp_rd_en;
  logic       [ENTRY_W-1:0] fp_rd_addr;
  footprint_t               fp_rd_data;

  assign plan_take = i_plan_valid && o_plan_ready;

  kv_plan_jobs u_jobs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stream_cfg (i_stream_cfg),
      .i_frame      (i_frame),
      .i_stream_drop(i_stream_drop),
      .i_mesh_rows  (i_mesh_rows),
      .i_oldest_from(oldest_from_r),
      .i_plan_take  (plan_take),
      .i_plan_stream(i_plan.stream),
      .i_plan_slot  (i_plan.seq[SLOT_IDX_W-1:0]),
      .i_slot_valid (slot_valid_r),
      .i_slot_blk   (slot_blk_r),
      .i_fp_ready   (fp_ready_r),
      .o_mrd_valid  (o_mrd_valid),
      .o_mrd_stream (o_mrd_stream),
      .o_mrd_col    (o_mrd_col),
      .i_mrd_data   (i_mrd_data),
      .o_done_valid (fp_done_valid),
      .o_done_blk   (fp_done_blk),
      .o_done_fp    (fp_done_fp),
      .i_rd_en      (fp_rd_en),
      .i_rd_addr    (fp_rd_addr),
      .o_rd_data    (fp_rd_data)
  );


  // WALK CHOICE
  logic                  act_valid_r;
  logic [  STREAM_W-1:0] act_stream_r;
  logic [SLOT_IDX_W-1:0] act_slot_r;
  logic                  load_valid_r;
  logic [  STREAM_W-1:0] load_stream_r;
  logic [SLOT_IDX_W-1:0] load_slot_r;
  logic                  walkable      [NUM_STREAMS][SLOTS];
  // verilator lint_off UNUSEDSIGNAL
  logic                  ready_row     [NUM_STREAMS][SLOTS];  // read by the testbenches
  // verilator lint_on UNUSEDSIGNAL
  logic                  sel_found;
  logic [  STREAM_W-1:0] sel_stream;
  logic [SLOT_IDX_W-1:0] sel_slot;
  logic                  sel_valid_r;
  logic [  STREAM_W-1:0] sel_stream_r;
  logic [SLOT_IDX_W-1:0] sel_slot_r;
  logic [  STREAM_W-1:0] walk_rr_r;

  kv_plan_choice u_choice (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stream_cfg    (i_stream_cfg),
      .i_stream_drop   (i_stream_drop),
      .i_rows_avail    (rows_avail_r),
      .i_oldest_from   (oldest_from_r),
      .i_slot_valid    (slot_valid_r),
      .i_fp_ready      (fp_ready_r),
      .i_issued        (issued_r),
      .i_retry         (retry_r),
      .i_wait          (wait_r),
      .i_lost          (lost_r),
      .i_retried       (retried_r),
      .i_rewound       (rewound_r),
      .i_inflight      (inflight_r),
      .i_cursor        (cursor_r),
      .i_hold          (hold_r),
      .i_fp_err        (fp_err),
      .i_act_valid     (act_valid_r),
      .i_act_stream    (act_stream_r),
      .i_act_slot      (act_slot_r),
      .i_load_valid    (load_valid_r),
      .i_load_stream   (load_stream_r),
      .i_load_slot     (load_slot_r),
      .i_wb_valid      (wb_valid_r),
      .i_wb_stream     (wb_stream_r),
      .i_wb_slot       (wb_slot_r),
      .i_wb_seen       (wb_seen_r),
      .i_wb_seen_stream(wb_seen_stream_r),
      .i_wb_seen_slot  (wb_seen_slot_r),
      .i_refuse_valid  (refuse_r),
      .i_refuse_stream (refuse_stream_r),
      .i_refuse_slot   (refuse_slot_r),
      .i_refuse_ready  (refuse_ready),
      .i_walk_rr       (walk_rr_r),
      .o_walkable      (walkable),
      .o_ready_row     (ready_row),
      .o_is_oldest     (is_oldest),
      .o_oldest_ok     (oldest_ok),
      .o_oldest        (oldest),
      .o_row_wait      (o_row_wait),
      .o_sel_found     (sel_found),
      .o_sel_stream    (sel_stream),
      .o_sel_slot      (sel_slot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r  <= 1'b0;
      sel_stream_r <= '0;
      sel_slot_r   <= '0;
    end else begin
      sel_valid_r  <= sel_found;
      sel_stream_r <= sel_stream;
      sel_slot_r   <= sel_slot;
    end
  end

  // WALK ENGINE
  footprint_t               act_fp_r;
  cursor_t                  act_cur_r;
  logic                     stall;
  logic                     credit_ok;
  logic                     step_ok;
  logic                     step_go;
  logic                     row_held;
  logic                     act_drop;
  logic                     act_refused;
  logic                     load_refused;
  logic                     load_ok;
  logic                     act_pause;
  logic                     rsp_refuse;
  track_t                   trk_head;
  logic                     head_live;  // the oldest lookup in flight belongs to a live slot
  logic                     rsp_live;

  // step results
  logic                     emit;
  logic       [SRC_Y_W-1:0] emit_row;
  cursor_t                  emit_cur;
  cursor_t                  next_cur;
  logic                     row_end;
  logic                     walk_end;
  logic                     stop;
  logic                     switch_wanted;

  // A stream that reported a footprint overflow sends nothing more until its drop.
  assign act_drop = act_valid_r && (i_stream_drop[act_stream_r] || fp_err[act_stream_r]);
  assign act_refused  = act_valid_r && rsp_refuse && (trk_head.stream == act_stream_r)
                     && (trk_head.slot == act_slot_r);
  assign load_refused = load_valid_r && rsp_refuse && (trk_head.stream == load_stream_r)
                     && (trk_head.slot == load_slot_r);
  assign load_ok      = load_valid_r && !load_refused && !i_stream_drop[load_stream_r]
                     && slot_valid_r[load_stream_r][load_slot_r] && !retry_r[load_stream_r][load_slot_r]
                     && !(wait_r[load_stream_r][load_slot_r] && !is_oldest[load_stream_r][load_slot_r])
                     && !(lost_r[load_stream_r][load_slot_r]
                          && (inflight_r[load_stream_r][load_slot_r] != '0))
                     && !rewound_r[load_stream_r][load_slot_r] && !hold_r[load_stream_r]
                     && !fp_err[load_stream_r];

  // The row under the cursor is checked again in every step, so a walk pauses
  // at its current line when the released count has fallen below it. A step
  // in a cycle in which the count falls sends nothing, and in the next cycle
  // the walk ends with its cursor set back to where that step began. This
  // keeps the same-cycle check of the count off the walk state.
  logic                     stepped_r;  // the walk took a step in the cycle before
  logic                     fell_r                                                 [NUM_STREAMS];
  cursor_t                  step_cur_r;  // cursor before that step
  logic                     rewind;
  logic    [  STREAM_W-1:0] sent_stream_r;
  logic    [SLOT_IDX_W-1:0] sent_slot_r;

  assign rewind = stepped_r && fell_r[sent_stream_r];
  assign row_held = key_of(
      act_cur_r.plane, act_cur_r.luma_row, act_cur_r.chroma_row
  ) <= KEY_W'(rows_avail_r[act_stream_r]);
  assign act_pause = act_valid_r && !act_drop && !act_refused && !row_held;
  assign step_ok = act_valid_r && !stall && credit_ok && !act_drop && !act_refused && row_held
                && !rewind;
  assign step_go = act_valid_r && !stall && credit_ok && row_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stepped_r     <= 1'b0;
      sent_stream_r <= '0;
      sent_slot_r   <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        fell_r[n] <= 1'b0;
      end
    end else begin
      stepped_r     <= step_ok;
      sent_stream_r <= act_stream_r;
      sent_slot_r   <= act_slot_r;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        fell_r[n] <= rows_fell[n];
      end
    end
    step_cur_r <= act_cur_r;
  end

  always_comb begin
    switch_wanted = 1'b0;
    if (sel_valid_r) begin
      if (sel_stream_r != act_stream_r) begin
        switch_wanted = (i_stream_cfg[sel_stream_r].cls == CLASS_PREVIEW)
                     || (i_stream_cfg[act_stream_r].cls == CLASS_BULK);
      end else begin
        switch_wanted = age_of(sel_slot_r, oldest_seq_r[act_stream_r]) <
            age_of(act_slot_r, oldest_seq_r[act_stream_r]);
      end
    end
  end

  // One step of the walk: send the line under the cursor, skip a strip, or end a row.
  kv_plan_step u_step (
      .i_cur     (act_cur_r),
      .i_fp      (act_fp_r),
      .o_emit    (emit),
      .o_emit_row(emit_row),
      .o_emit_cur(emit_cur),
      .o_next_cur(next_cur),
      .o_row_end (row_end),
      .o_walk_end(walk_end)
  );

  assign stop = row_end && (walk_end || (key_of(
      next_cur.plane, next_cur.luma_row, next_cur.chroma_row
  ) > KEY_W'(rows_avail_r[act_stream_r])) || switch_wanted || hold_r[act_stream_r]);

  assign fp_rd_en   = !act_valid_r && !load_valid_r && sel_valid_r && walkable[sel_stream_r][sel_slot_r];
  assign fp_rd_addr = {sel_stream_r, sel_slot_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_valid_r   <= 1'b0;
      load_valid_r  <= 1'b0;
      load_stream_r <= '0;
      load_slot_r   <= '0;
      walk_rr_r     <= '0;
    end else begin
      if (fp_rd_en) begin
        load_valid_r  <= 1'b1;
        load_stream_r <= sel_stream_r;
        load_slot_r   <= sel_slot_r;
      end else if (load_valid_r) begin
        load_valid_r <= 1'b0;
        if (load_ok) begin
          act_valid_r <= 1'b1;
          walk_rr_r   <= load_stream_r + 1'b1;
        end
      end
      if (act_drop || act_refused || act_pause || rewind) begin
        act_valid_r <= 1'b0;
      end else if (step_ok && stop) begin
        act_valid_r <= 1'b0;
      end
    end
  end

  // The walk's block is loaded with every read of the store, taken or not,
  // because it is used only while act_valid_r is set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_stream_r <= '0;
      act_slot_r   <= '0;
    end else if (load_valid_r) begin
      act_stream_r <= load_stream_r;
      act_slot_r   <= load_slot_r;
    end
  end

  // A block that lost a line walks again from its first line.
  always_ff @(posedge i_clk) begin
    if (load_valid_r) begin
      act_fp_r <= fp_rd_data;
      act_cur_r <= lost_r[load_stream_r][load_slot_r] ? start_cursor(
          fp_rd_data
      ) : cursor_r[load_stream_r][load_slot_r];
    end else if (step_go) begin
      act_cur_r <= next_cur;
    end
  end

  // WALK WRITE-BACK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r       <= 1'b0;
      wb_seen_r        <= 1'b0;
      wb_stream_r      <= '0;
      wb_slot_r        <= '0;
      wb_seen_stream_r <= '0;
      wb_seen_slot_r   <= '0;
    end else begin
      wb_valid_r       <= rewind || (step_ok && stop) || act_pause;
      wb_seen_r        <= wb_valid_r;
      wb_stream_r      <= rewind ? sent_stream_r : act_stream_r;
      wb_slot_r        <= rewind ? sent_slot_r : act_slot_r;
      wb_seen_stream_r <= wb_stream_r;
      wb_seen_slot_r   <= wb_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rewind) begin
      wb_cur_r <= step_cur_r;
    end else begin
      wb_cur_r <= act_pause ? act_cur_r : next_cur;
    end
    wb_issued_r <= !rewind && !act_pause && walk_end;
  end

  // LOOKUP PIPELINE
  logic   issue;
  track_t issue_trk;
  logic   trk_pop_valid;

  assign issue = step_ok && emit && !rows_fell[act_stream_r];

  // A lookup sent is counted in its slot a cycle later, which keeps the row
  // check off the counters. Its response comes three cycles later at the earliest.
  logic sent_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r <= 1'b0;
    end else begin
      sent_valid_r <= issue;
    end
  end

  always_comb begin
    issue_trk.stream = act_stream_r;
    issue_trk.slot   = act_slot_r;
    issue_trk.gen    = gen_r[act_stream_r];
    issue_trk.seq    = slot_blk_r[act_stream_r][act_slot_r].seq;
    issue_trk.cursor = emit_cur;
  end

  kv_plan_lookup u_lookup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stream_cfg  (i_stream_cfg),
      .i_frame       (i_frame),
      .i_stream_drop (i_stream_drop),
      .i_rows_avail  (i_rows_avail),
      .i_issue       (issue),
      .i_line        (act_valid_r && emit),
      .i_trk         (issue_trk),
      .i_oldest      (is_oldest[act_stream_r][act_slot_r]),
      .o_stall       (stall),
      .o_credit_ok   (credit_ok),
      .o_pf_valid    (o_pf_valid),
      .i_pf_ready    (i_pf_ready),
      .o_pf          (o_pf),
      .i_pf_rsp_valid(i_pf_rsp_valid),
      .o_trk_valid   (trk_pop_valid),
      .o_trk_head    (trk_head)
  );

  assign head_live  = trk_pop_valid && (trk_head.gen == gen_r[trk_head.stream])
                   && slot_valid_r[trk_head.stream][trk_head.slot];
  assign rsp_live = i_pf_rsp_valid && head_live;
  assign rsp_refuse = rsp_live && (i_pf_rsp.status != PF_DONE)
                   && !rewound_r[trk_head.stream][trk_head.slot];

  // REFUSALS
  logic wake        [NUM_STREAMS];
  logic freed_recent[NUM_STREAMS];

  kv_plan_retry u_retry (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stream_drop  (i_stream_drop),
      .i_retired_seq  (i_retired_seq),
      .i_pf_freed     (i_pf_freed),
      .i_refuse       (rsp_refuse),
      .i_footprint    (i_pf_rsp.status == PF_FOOTPRINT),
      .i_stream       (trk_head.stream),
      .o_wake         (wake),
      .o_freed_recent (freed_recent),
      .o_fp_err       (fp_err),
      .o_fp_err_valid (o_fp_err_valid),
      .o_fp_err_stream(o_fp_err_stream)
  );

  // WALK DONE
  logic                  done_found;
  logic [  STREAM_W-1:0] done_stream;
  logic [SLOT_IDX_W-1:0] done_slot;

  kv_plan_done u_done (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_stream_drop    (i_stream_drop),
      .i_oldest_ok      (oldest_ok),
      .i_oldest         (oldest),
      .i_slot_valid     (slot_valid_r),
      .i_slot_blk       (slot_blk_r),
      .i_issued         (issued_r),
      .i_retry          (retry_r),
      .i_wait           (wait_r),
      .i_lost           (lost_r),
      .i_rewound        (rewound_r),
      .i_inflight       (inflight_r),
      .i_act_valid      (act_valid_r),
      .i_act_stream     (act_stream_r),
      .i_act_slot       (act_slot_r),
      .i_load_valid     (load_valid_r),
      .i_load_stream    (load_stream_r),
      .i_load_slot      (load_slot_r),
      .i_wb_valid       (wb_valid_r),
      .i_wb_stream      (wb_stream_r),
      .i_wb_slot        (wb_slot_r),
      .i_sent_valid     (sent_valid_r),
      .i_sent_stream    (sent_stream_r),
      .i_sent_slot      (sent_slot_r),
      .o_found          (done_found),
      .o_stream         (done_stream),
      .o_slot           (done_slot),
      .o_walk_done_valid(o_walk_done_valid),
      .o_walk_done      (o_walk_done)
  );

  // SLOT STORE
  kv_plan_slots u_slots (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stream_drop   (i_stream_drop),
      .i_rows_avail    (rows_avail_r),
      .i_plan_take     (plan_take),
      .i_plan          (i_plan),
      .i_fp_done_valid (fp_done_valid),
      .i_fp_done_stream(fp_done_blk.stream),
      .i_fp_done_slot  (fp_done_blk.seq[SLOT_IDX_W-1:0]),
      .i_fp_done_fp    (fp_done_fp),
      .i_load_ok       (load_ok),
      .i_load_stream   (load_stream_r),
      .i_load_slot     (load_slot_r),
      .i_wb_valid      (wb_valid_r),
      .i_wb_stream     (wb_stream_r),
      .i_wb_slot       (wb_slot_r),
      .i_wb_cur        (wb_cur_r),
      .i_wb_issued     (wb_issued_r),
      .i_sent_valid    (sent_valid_r),
      .i_sent_stream   (sent_stream_r),
      .i_sent_slot     (sent_slot_r),
      .i_rsp_valid     (i_pf_rsp_valid),
      .i_rsp_status    (i_pf_rsp.status),
      .i_head_stream   (trk_head.stream),
      .i_head_slot     (trk_head.slot),
      .i_head_cursor   (trk_head.cursor),
      .i_head_live     (head_live),
      .i_rsp_live      (rsp_live),
      .i_rsp_refuse    (rsp_refuse),
      .i_is_oldest     (is_oldest),
      .i_wake          (wake),
      .i_freed         (i_pf_freed),
      .i_freed_recent  (freed_recent),
      .i_lost_valid    (i_pf_lost_valid),
      .i_lost_stream   (i_pf_lost_stream),
      .i_lost_slots    (i_pf_lost_slots),
      .i_done_found    (done_found),
      .i_done_stream   (done_stream),
      .i_done_slot     (done_slot),
      .o_slot_valid    (slot_valid_r),
      .o_slot_blk      (slot_blk_r),
      .o_fp_ready      (fp_ready_r),
      .o_issued        (issued_r),
      .o_retry         (retry_r),
      .o_wait          (wait_r),
      .o_lost          (lost_r),
      .o_retried       (retried_r),
      .o_rewound       (rewound_r),
      .o_inflight      (inflight_r),
      .o_cursor        (cursor_r),
      .o_hold          (hold_r),
      .o_gen           (gen_r),
      .o_refuse_valid  (refuse_r),
      .o_refuse_stream (refuse_stream_r),
      .o_refuse_slot   (refuse_slot_r),
      .o_refuse_ready  (refuse_ready)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // no lookup names a row the producer has not released
  a_gate_luma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && (emit_cur.plane == PLANE_LUMA)
    |-> (ROW_CNT_W + 1)'(emit_row) < (ROW_CNT_W + 1)'(i_rows_avail[act_stream_r]));
  a_gate_chroma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && (emit_cur.plane == PLANE_CHROMA)
    |-> ({1'b0, emit_row, 1'b0} + KEY_W'(2)) <= KEY_W'(i_rows_avail[act_stream_r]));
  a_rsp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pf_rsp_valid && trk_pop_valid
    |-> (i_pf_rsp.stream == trk_head.stream) && (i_pf_rsp.seq == trk_head.seq)
        && (i_pf_rsp.tag.plane == trk_head.cursor.plane) && (i_pf_rsp.tag.row == track_row(
      trk_head.cursor.plane, trk_head.cursor.luma_row, trk_head.cursor.chroma_row
  )) && (i_pf_rsp.tag.col == trk_head.cursor.col));
  // No takeover reaches the oldest block of a stream still in the planner.
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_order_assert
    a_lost_younger :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pf_lost_valid && (i_pf_lost_stream == STREAM_W'(n)) && oldest_ok[n]
      && slot_valid_r[n][oldest[n]] && !lost_r[n][oldest[n]]
      |-> !i_pf_lost_slots[oldest[n]]);
    // A block handed to the scheduler, between the oldest unretired block and
    // the oldest one still here, never loses a line.
    for (genvar s = 0; s < SLOTS; s++) begin : g_lost_slot
      a_lost_not_reported :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_pf_lost_valid && (i_pf_lost_stream == STREAM_W'(n)) && i_pf_lost_slots[s] && oldest_ok[n]
        |-> (age_of(
          SLOT_IDX_W'(s), oldest_seq_r[n]
      ) >= age_of(
          oldest[n], oldest_seq_r[n]
      )));
    end
  end
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_oldest_assert
    a_oldest_from :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      oldest_from_r[n] == ~((SLOTS'(1) << oldest_seq_r[n]) - SLOTS'(1)));
  end
  a_no_reset_valid :
  assert property (@(posedge i_clk) !run_r |-> !o_plan_ready && !o_pf_valid);
`endif

endmodule
