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
  localparam int RETRY_WAIT = 64;  // cycles before a refused walk tries again
  localparam int TIMER_W = $clog2(RETRY_WAIT + 1);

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
  logic [ ROW_CNT_W-1:0] rows_avail_r[NUM_STREAMS];
  logic                  rows_fell   [NUM_STREAMS];  // count below last cycle's
  logic [SLOT_IDX_W-1:0] oldest_seq_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        rows_avail_r[n] <= '0;
        oldest_seq_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        rows_avail_r[n] <= i_rows_avail[n];
        oldest_seq_r[n] <= i_retired_seq[n][SLOT_IDX_W-1:0];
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
  logic slot_valid_r[NUM_STREAMS][SLOTS];
  block_t slot_blk_r[NUM_STREAMS][SLOTS];
  logic fp_ready_r[NUM_STREAMS][SLOTS];
  logic issued_r[NUM_STREAMS][SLOTS];  // every line sent
  logic retry_r[NUM_STREAMS][SLOTS];  // waiting for the retry timer
  logic wait_r[NUM_STREAMS][SLOTS];  // refused a way, waiting for a freed way
  logic lost_r[NUM_STREAMS][SLOTS];  // a line was taken over, walk again from the start
  logic retried_r[NUM_STREAMS][SLOTS];  // refused since its dispatch
  logic rewound_r[NUM_STREAMS][SLOTS];  // lookups before the refusal still out
  logic [TRK_CNT_W-1:0] inflight_r[NUM_STREAMS][SLOTS];
  cursor_t cursor_r[NUM_STREAMS][SLOTS];
  logic hold_r[NUM_STREAMS];  // stream at its MSHR quota
  logic [PLAN_GEN_W-1:0] gen_r[NUM_STREAMS];
  logic [SLOT_IDX_W-1:0] oldest_r[NUM_STREAMS];
  logic oldest_ok_r[NUM_STREAMS];
  logic fp_err_r[NUM_STREAMS];  // footprint overflow reported, drop awaited

  // A walk that stops leaves its cursor here for a cycle before the slot takes it.
  logic wb_valid_r;
  logic [STREAM_W-1:0] wb_stream_r;
  logic [SLOT_IDX_W-1:0] wb_slot_r;
  cursor_t wb_cur_r;
  logic wb_issued_r;
  logic wb_seen_r;  // the slot took its cursor in the cycle before
  logic [STREAM_W-1:0] wb_seen_stream_r;
  logic [SLOT_IDX_W-1:0] wb_seen_slot_r;
  logic ready_row_r[NUM_STREAMS][SLOTS];  // row under the cursor released, a cycle old

  // A refused line's cursor reaches its slot a cycle after the answer, which
  // keeps the response port off the cursor store. The slot waits after a
  // refusal, so only the row check sees the cursor in between, and it takes
  // the line from here.
  logic refuse_r;
  logic [STREAM_W-1:0] refuse_stream_r;
  logic [SLOT_IDX_W-1:0] refuse_slot_r;
  cursor_t refuse_cur_r;
  logic refuse_ready;  // row of the refused line released

  // AGE ORDER
  function automatic logic [SLOT_IDX_W-1:0] age_of(input logic [SLOT_IDX_W-1:0] slot,
                                                   input logic [SLOT_IDX_W-1:0] oldest);
    return slot - oldest;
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
      .i_oldest_slot(oldest_seq_r),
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

  // WALK CANDIDATES
  logic                  act_valid_r;
  logic [  STREAM_W-1:0] act_stream_r;
  logic [SLOT_IDX_W-1:0] act_slot_r;
  logic                  load_valid_r;
  logic [  STREAM_W-1:0] load_stream_r;
  logic [SLOT_IDX_W-1:0] load_slot_r;
  logic                  walkable      [NUM_STREAMS][SLOTS];
  logic                  is_oldest     [NUM_STREAMS][SLOTS];
  logic                  waiting       [NUM_STREAMS][SLOTS];
  logic                  ready_row     [NUM_STREAMS][SLOTS];
  logic                  sel_valid_r;
  logic [  STREAM_W-1:0] sel_stream_r;
  logic [SLOT_IDX_W-1:0] sel_slot_r;
  logic [  STREAM_W-1:0] walk_rr_r;

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        is_oldest[n][s] = oldest_ok_r[n] && (oldest_r[n] == SLOT_IDX_W'(s));
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        logic engaged;
        engaged   = (act_valid_r && (act_stream_r == STREAM_W'(n)) && (act_slot_r == SLOT_IDX_W'(s)))
                 || (wb_valid_r && (wb_stream_r == STREAM_W'(n)) && (wb_slot_r == SLOT_IDX_W'(s)))
                 || (wb_seen_r && (wb_seen_stream_r == STREAM_W'(n)) && (wb_seen_slot_r == SLOT_IDX_W'(s)))
                 || (load_valid_r && (load_stream_r == STREAM_W'(n)) && (load_slot_r == SLOT_IDX_W'(s)));
        if (refuse_r && (refuse_stream_r == STREAM_W'(n)) && (refuse_slot_r == SLOT_IDX_W'(s))) begin
          ready_row[n][s] = refuse_ready;
        end else begin
          ready_row[n][s] = key_of(cursor_r[n][s].plane, cursor_r[n][s].luma_row,
                                   cursor_r[n][s].chroma_row) <= KEY_W'(rows_avail_r[n]);
        end
        walkable[n][s] = slot_valid_r[n][s] && fp_ready_r[n][s] && (!issued_r[n][s] || lost_r[n][s])
                      && !retry_r[n][s] && !(wait_r[n][s] && !is_oldest[n][s]) && !rewound_r[n][s]
                      && !(lost_r[n][s] && (inflight_r[n][s] != '0)) && !hold_r[n] && !fp_err_r[n]
                      && !engaged && ready_row_r[n][s] && !i_stream_drop[n];
        waiting[n][s]  = slot_valid_r[n][s] && fp_ready_r[n][s] && !issued_r[n][s] && !engaged
                      && !ready_row[n][s];
      end
    end
  end

  // The walk choice takes the row check a cycle late, which only delays it: a
  // slot stays engaged for a cycle after it took a cursor, and a walk checks its
  // row again in every step.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!i_rst_n) begin
          ready_row_r[n][s] <= 1'b0;
        end else begin
          ready_row_r[n][s] <= fp_ready_r[n][s] && ready_row[n][s];
        end
      end
    end
  end

  logic                  sel_found;
  logic [  STREAM_W-1:0] sel_stream;
  logic [SLOT_IDX_W-1:0] sel_slot;

  // The class of each stream is taken through a register for the walk choice,
  // because the bank port arrives late. A class changes only with the bank.
  logic preview_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview_r[n] <= i_stream_cfg[n].cls == CLASS_PREVIEW;
      end
    end
  end

  // Within a stream the oldest block that can be walked goes first. A stream
  // whose oldest candidate was refused before yields to every stream with a
  // new walk, PREVIEW streams first in each group, so one stream's retries
  // never hold off another stream's walks.
  always_comb begin
    logic [     SLOTS-1:0] mask;
    logic [  SLOT_IDX_W:0] pick;
    logic                  cand     [NUM_STREAMS];
    logic                  fresh    [NUM_STREAMS];
    logic [SLOT_IDX_W-1:0] cand_slot[NUM_STREAMS];
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        mask[s] = walkable[n][s];
      end
      pick         = first_from(mask, oldest_seq_r[n]);
      cand[n]      = pick[SLOT_IDX_W];
      cand_slot[n] = pick[SLOT_IDX_W-1:0];
      fresh[n]     = cand[n] && (!retried_r[n][cand_slot[n]] || is_oldest[n][cand_slot[n]]);
    end
    sel_found  = 1'b0;
    sel_stream = '0;
    for (int pass = 0; pass < 4; pass++) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [STREAM_W-1:0] n;
        logic                eligible;
        n = walk_rr_r + STREAM_W'(k);
        eligible = (pass < 2) ? fresh[n] : cand[n];
        if (!sel_found && eligible && ((pass % 2 == 1) || preview_r[n])) begin
          sel_found  = 1'b1;
          sel_stream = n;
        end
      end
    end
    sel_slot = cand_slot[sel_stream];
  end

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

  // OLDEST BLOCK AND ROW WAIT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        oldest_ok_r[n] <= 1'b0;
        oldest_r[n]    <= '0;
        o_row_wait[n]  <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        logic [   SLOTS-1:0] mask;
        logic [SLOT_IDX_W:0] pick;
        logic                any_wait;
        any_wait = 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          mask[s]  = slot_valid_r[n][s];
          any_wait = any_wait || waiting[n][s];
        end
        pick = first_from(mask, oldest_seq_r[n]);
        oldest_ok_r[n] <= pick[SLOT_IDX_W];
        oldest_r[n]    <= pick[SLOT_IDX_W-1:0];
        o_row_wait[n]  <= any_wait && !i_stream_drop[n];
      end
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
  assign act_drop = act_valid_r && (i_stream_drop[act_stream_r] || fp_err_r[act_stream_r]);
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
                     && !fp_err_r[load_stream_r];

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

  logic sent_here;  // a lookup of the answered slot not yet counted

  assign sent_here = sent_valid_r && (sent_stream_r == trk_head.stream) && (sent_slot_r == trk_head.slot);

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
      .i_trk         (issue_trk),
      .i_oldest      (oldest_ok_r[act_stream_r] && (oldest_r[act_stream_r] == act_slot_r)),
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
  assign rsp_live   = i_pf_rsp_valid && head_live;
  assign rsp_refuse = rsp_live && (i_pf_rsp.status != PF_DONE)
                   && !rewound_r[trk_head.stream][trk_head.slot];

  // FOOTPRINT OVERFLOW
  // The first PF_FOOTPRINT answer of a stream is reported once; the stream
  // then stops walking until the scheduler drops its frame.
  logic rsp_footprint;

  assign rsp_footprint = rsp_refuse && (i_pf_rsp.status == PF_FOOTPRINT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fp_err_valid <= 1'b0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        fp_err_r[n] <= 1'b0;
      end
    end else begin
      o_fp_err_valid <= rsp_footprint && !fp_err_r[trk_head.stream]
                     && !i_stream_drop[trk_head.stream];
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_stream_drop[n]) begin
          fp_err_r[n] <= 1'b0;
        end else if (rsp_footprint && (trk_head.stream == STREAM_W'(n))) begin
          fp_err_r[n] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fp_err_stream <= '0;
    end else if (rsp_footprint) begin
      o_fp_err_stream <= trk_head.stream;
    end
  end

  // RETRY WAKE
  logic [  SEQ_W-1:0] retired_prev_r[NUM_STREAMS];
  logic [TIMER_W-1:0] timer_r       [NUM_STREAMS];
  logic               wake          [NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      wake[n] = (i_retired_seq[n] != retired_prev_r[n]) || (timer_r[n] == TIMER_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        retired_prev_r[n] <= '0;
        timer_r[n]        <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        retired_prev_r[n] <= i_retired_seq[n];
        if (rsp_refuse && (trk_head.stream == STREAM_W'(n))) begin
          timer_r[n] <= TIMER_W'(RETRY_WAIT);
        end else if (timer_r[n] != '0) begin
          timer_r[n] <= timer_r[n] - 1'b1;
        end
      end
    end
  end

  // FREED WAYS
  // A refusal answered up to three cycles after a way was freed was classified
  // before it, so such a block does not wait for the next one.
  logic [1:0] freed_recent_r[NUM_STREAMS];
  logic       freed_recent  [NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        freed_recent_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        freed_recent_r[n] <= {freed_recent_r[n][0], i_pf_freed[n]};
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      freed_recent[n] = i_pf_freed[n] || (freed_recent_r[n] != '0);
    end
  end

  // WALK DONE
  // Walks are reported in block order, each only when every older block of its
  // stream has been reported. A reported block is older than the oldest walk
  // and so can never lose a line, while a younger block that has finished its
  // walk stays here, where a takeover can send it back to walk again.
  logic                  done_found;
  logic [  STREAM_W-1:0] done_stream;
  logic [SLOT_IDX_W-1:0] done_slot;

  always_comb begin
    done_found  = 1'b0;
    done_stream = '0;
    done_slot   = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [SLOT_IDX_W-1:0] s;
      logic                  engaged;
      s = oldest_r[n];
      engaged = (act_valid_r && (act_stream_r == STREAM_W'(n)) && (act_slot_r == s))
             || (wb_valid_r && (wb_stream_r == STREAM_W'(n)) && (wb_slot_r == s))
             || (load_valid_r && (load_stream_r == STREAM_W'(n)) && (load_slot_r == s))
             || (sent_valid_r && (sent_stream_r == STREAM_W'(n)) && (sent_slot_r == s));
      if (!done_found && oldest_ok_r[n] && slot_valid_r[n][s] && issued_r[n][s]
          && (inflight_r[n][s] == '0) && !rewound_r[n][s] && !retry_r[n][s] && !wait_r[n][s]
          && !lost_r[n][s] && !engaged) begin
        done_found  = 1'b1;
        done_stream = STREAM_W'(n);
        done_slot   = s;
      end
    end
  end

  // The slot is freed when it is found, and its block is read a cycle later;
  // a block dispatched into the slot in that cycle is written only after the read.
  // The search ignores drops, to keep the drop inputs off its chain, so a block
  // found in the cycle of its stream's drop is discarded here.
  logic                  done_found_r;
  logic [  STREAM_W-1:0] done_stream_r;
  logic [SLOT_IDX_W-1:0] done_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_found_r      <= 1'b0;
      done_stream_r     <= '0;
      done_slot_r       <= '0;
      o_walk_done_valid <= 1'b0;
      o_walk_done       <= '0;
    end else begin
      done_found_r      <= done_found && !i_stream_drop[done_stream];
      done_stream_r     <= done_stream;
      done_slot_r       <= done_slot;
      o_walk_done_valid <= done_found_r && !i_stream_drop[done_stream_r];
      if (done_found_r) begin
        o_walk_done <= slot_blk_r[done_stream_r][done_slot_r];
      end
    end
  end

  // LOOKUPS IN FLIGHT
  // The count of each slot is found both with and without an answer, and the
  // answer port only selects, because it arrives late in the cycle.
  logic [TRK_CNT_W-1:0] inflight_rsp  [NUM_STREAMS][SLOTS];
  logic [TRK_CNT_W-1:0] inflight_idle [NUM_STREAMS][SLOTS];
  logic                 inflight_touch[NUM_STREAMS][SLOTS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        logic sent;
        logic here;
        sent = sent_valid_r && (sent_stream_r == STREAM_W'(n)) && (sent_slot_r == SLOT_IDX_W'(s));
        here = head_live && (trk_head.stream == STREAM_W'(n)) && (trk_head.slot == SLOT_IDX_W'(s));
        inflight_touch[n][s] = sent || here;
        inflight_idle[n][s] = inflight_r[n][s] + TRK_CNT_W'(sent);
        inflight_rsp[n][s]  = (here && !sent) ? inflight_r[n][s] - 1'b1 : inflight_idle[n][s];
        if (here && sent) begin
          inflight_rsp[n][s] = inflight_r[n][s];
        end
      end
    end
  end

  // SLOT UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        hold_r[n] <= 1'b0;
        gen_r[n]  <= '0;
        for (int s = 0; s < SLOTS; s++) begin
          slot_valid_r[n][s] <= 1'b0;
          fp_ready_r[n][s]   <= 1'b0;
          issued_r[n][s]     <= 1'b0;
          retry_r[n][s]      <= 1'b0;
          wait_r[n][s]       <= 1'b0;
          lost_r[n][s]       <= 1'b0;
          retried_r[n][s]    <= 1'b0;
          rewound_r[n][s]    <= 1'b0;
          inflight_r[n][s]   <= '0;
        end
      end
    end else begin
      // dispatch
      if (plan_take) begin
        slot_valid_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]] <= 1'b1;
        fp_ready_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]   <= 1'b0;
        issued_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]     <= 1'b0;
        retry_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]      <= 1'b0;
        wait_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]       <= 1'b0;
        lost_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]       <= 1'b0;
        retried_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]    <= 1'b0;
        rewound_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]    <= 1'b0;
      end

      // footprints
      if (fp_done_valid) begin
        fp_ready_r[fp_done_blk.stream][fp_done_blk.seq[SLOT_IDX_W-1:0]] <= 1'b1;
      end

      // walk write-back
      if (wb_valid_r) begin
        issued_r[wb_stream_r][wb_slot_r] <= wb_issued_r;
      end

      // lookups sent and answered
      for (int n = 0; n < NUM_STREAMS; n++) begin
        for (int s = 0; s < SLOTS; s++) begin
          logic sent;
          logic answered;
          sent = sent_valid_r && (sent_stream_r == STREAM_W'(n)) && (sent_slot_r == SLOT_IDX_W'(s));
          answered = rsp_live && (trk_head.stream == STREAM_W'(n)) && (trk_head.slot == SLOT_IDX_W'(s));
          if (inflight_touch[n][s]) begin
            inflight_r[n][s] <= i_pf_rsp_valid ? inflight_rsp[n][s] : inflight_idle[n][s];
          end
          if (answered && rewound_r[n][s] && (inflight_r[n][s] == TRK_CNT_W'(1)) && !sent) begin
            rewound_r[n][s] <= 1'b0;
          end
        end
      end

      // wake after a refusal
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (wake[n]) begin
          hold_r[n] <= 1'b0;
          for (int s = 0; s < SLOTS; s++) begin
            retry_r[n][s] <= 1'b0;
          end
        end
        if (i_pf_freed[n]) begin
          for (int s = 0; s < SLOTS; s++) begin
            wait_r[n][s] <= 1'b0;
          end
        end
      end

      // A block that is loaded no longer waits, and one that lost a line starts
      // again from its first line.
      if (load_ok) begin
        wait_r[load_stream_r][load_slot_r] <= 1'b0;
        lost_r[load_stream_r][load_slot_r] <= 1'b0;
      end

      // The refusal mark goes when the refused line is answered PF_DONE.
      if (rsp_live && (i_pf_rsp.status == PF_DONE) && !rewound_r[trk_head.stream][trk_head.slot]) begin
        retried_r[trk_head.stream][trk_head.slot] <= 1'b0;
      end

      // refusal: resume at the refused line
      // A younger block refused for a way waits for a freed way, which only a
      // retirement or an error fill gives. The oldest walk and MSHR refusals
      // retry on the timer.
      if (rsp_refuse) begin
        issued_r[trk_head.stream][trk_head.slot]  <= 1'b0;
        retried_r[trk_head.stream][trk_head.slot] <= 1'b1;
        if ((i_pf_rsp.status == PF_RETRY_WAY) && !is_oldest[trk_head.stream][trk_head.slot]) begin
          wait_r[trk_head.stream][trk_head.slot] <= !freed_recent[trk_head.stream];
        end else begin
          retry_r[trk_head.stream][trk_head.slot] <= 1'b1;
        end
        rewound_r[trk_head.stream][trk_head.slot] <= (inflight_r[trk_head.stream][trk_head.slot]
                                                      != TRK_CNT_W'(1)) || sent_here;
        if (i_pf_rsp.status == PF_RETRY_MSHR) begin
          hold_r[trk_head.stream] <= 1'b1;
        end
      end

      // takeover: the blocks that lost the line walk again
      for (int s = 0; s < SLOTS; s++) begin
        if (i_pf_lost_valid && i_pf_lost_slots[s] && slot_valid_r[i_pf_lost_stream][s]) begin
          lost_r[i_pf_lost_stream][s]   <= 1'b1;
          issued_r[i_pf_lost_stream][s] <= 1'b0;
        end
      end

      // walk complete
      if (done_found) begin
        slot_valid_r[done_stream][done_slot] <= 1'b0;
      end

      // drop
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_stream_drop[n]) begin
          hold_r[n] <= 1'b0;
          gen_r[n]  <= gen_r[n] + 1'b1;
          for (int s = 0; s < SLOTS; s++) begin
            slot_valid_r[n][s] <= 1'b0;
            fp_ready_r[n][s]   <= 1'b0;
            issued_r[n][s]     <= 1'b0;
            retry_r[n][s]      <= 1'b0;
            wait_r[n][s]       <= 1'b0;
            lost_r[n][s]       <= 1'b0;
            retried_r[n][s]    <= 1'b0;
            rewound_r[n][s]    <= 1'b0;
            inflight_r[n][s]   <= '0;
          end
        end
      end
    end
  end

  // Cursors and block fields are written before their slot is marked ready, so they need no reset.
  always_ff @(posedge i_clk) begin
    if (plan_take) begin
      slot_blk_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]] <= i_plan;
    end
    if (fp_done_valid) begin
      cursor_r[fp_done_blk.stream][fp_done_blk.seq[SLOT_IDX_W-1:0]] <= start_cursor(fp_done_fp);
    end
    if (wb_valid_r) begin
      cursor_r[wb_stream_r][wb_slot_r] <= wb_cur_r;
    end
    if (refuse_r && slot_valid_r[refuse_stream_r][refuse_slot_r]) begin
      cursor_r[refuse_stream_r][refuse_slot_r] <= refuse_cur_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refuse_r        <= 1'b0;
      refuse_stream_r <= '0;
      refuse_slot_r   <= '0;
    end else begin
      refuse_r <= rsp_refuse;
      if (rsp_refuse) begin
        refuse_stream_r <= trk_head.stream;
        refuse_slot_r   <= trk_head.slot;
      end
    end
    if (rsp_refuse) begin
      refuse_cur_r <= trk_head.cursor;
    end
  end

  assign refuse_ready = key_of(
      refuse_cur_r.plane, refuse_cur_r.luma_row, refuse_cur_r.chroma_row
  ) <= KEY_W'(rows_avail_r[refuse_stream_r]);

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
  a_dispatch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    plan_take |-> !slot_valid_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]);
  // A free slot has no lookup counted, because a walk is reported only with
  // none and a drop clears the counts, so a dispatch leaves the count alone.
  a_dispatch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    plan_take |-> (inflight_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]] == '0));
  a_rsp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pf_rsp_valid && trk_pop_valid
    |-> (i_pf_rsp.stream == trk_head.stream) && (i_pf_rsp.seq == trk_head.seq)
        && (i_pf_rsp.tag.plane == trk_head.cursor.plane) && (i_pf_rsp.tag.row == track_row(
      trk_head.cursor.plane, trk_head.cursor.luma_row, trk_head.cursor.chroma_row
  )) && (i_pf_rsp.tag.col == trk_head.cursor.col));
  a_fp_err_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fp_err_valid |-> fp_err_r[o_fp_err_stream]);
  // No takeover reaches the oldest block of a stream still in the planner, and
  // walks are reported in block order.
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_order_assert
    a_lost_younger :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pf_lost_valid && (i_pf_lost_stream == STREAM_W'(n)) && oldest_ok_r[n]
      && slot_valid_r[n][oldest_r[n]] && !lost_r[n][oldest_r[n]]
      |-> !i_pf_lost_slots[oldest_r[n]]);
    a_report_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_found && (done_stream == STREAM_W'(n)) |-> (done_slot == oldest_r[n]));
    // A block handed to the scheduler, between the oldest unretired block and
    // the oldest one still here, never loses a line.
    for (genvar s = 0; s < SLOTS; s++) begin : g_lost_slot
      a_lost_not_reported :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_pf_lost_valid && (i_pf_lost_stream == STREAM_W'(n)) && i_pf_lost_slots[s] && oldest_ok_r[n]
        |-> (age_of(SLOT_IDX_W'(s), oldest_seq_r[n]) >= age_of(oldest_r[n], oldest_seq_r[n])));
    end
  end
  // An answer never meets an empty count, and the count of a slot never wraps.
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_inflight_assert
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      a_answer_counted :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_live && (trk_head.stream == STREAM_W'(n)) && (trk_head.slot == SLOT_IDX_W'(s))
        |-> (inflight_r[n][s] != '0));
      a_inflight_no_wrap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inflight_touch[n][s] && !i_pf_rsp_valid |-> (inflight_idle[n][s] >= inflight_r[n][s]));
    end
  end
  a_no_reset_valid :
  assert property (@(posedge i_clk) !run_r |-> !o_plan_ready && !o_pf_valid);
`endif

endmodule
