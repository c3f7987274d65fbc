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
    output logic                        o_fp_err_valid,
    output logic        [ STREAM_W-1:0] o_fp_err_stream
);

  localparam int SLOTS = LOOKAHEAD;
  localparam int SLOT_IDX_W = SLOT_W;
  localparam int NUM_ENTRIES = NUM_STREAMS * SLOTS;
  localparam int ENTRY_W = STREAM_W + SLOT_IDX_W;
  localparam int TRK_DEPTH = 32;  // lookups between the walk and their responses
  localparam int TRK_CNT_W = $clog2(TRK_DEPTH + 1);
  localparam int GEN_BITS = 2;
  localparam int KEY_W = SRC_Y_W + 2;
  localparam int RETRY_WAIT = 64;  // cycles before a refused walk tries again
  localparam int TIMER_W = $clog2(RETRY_WAIT + 1);

  // Resume point of a block walk.
  typedef struct packed {
    plane_e                plane;
    logic [SRC_Y_W-1:0]    luma_row;    // next luma row
    logic [SRC_Y_W-1:0]    chroma_row;  // next chroma row
    logic [STRIP_W-1:0]    strip;
    logic [LINE_COL_W-1:0] col;         // next line, or the column after the covered run
    logic [LINE_COL_W-1:0] cov_lo;      // first column of the covered run
    logic                  cov_valid;
    logic                  in_strip;    // col lies inside the strip's range
  } cursor_t;

  typedef struct packed {
    logic [STREAM_W-1:0]   stream;
    logic [SLOT_IDX_W-1:0] slot;
    logic [GEN_BITS-1:0]   gen;
    logic [SEQ_W-1:0]      seq;
    cursor_t               cursor;  // at the lookup, for a resume
  } track_t;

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

  // CELL CONSTANTS
  cell_const_t cell_const[NUM_STREAMS];
  logic        const_ok  [NUM_STREAMS];

  kv_cell_const u_const (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stream_cfg(i_stream_cfg),
      .o_const     (cell_const),
      .o_valid     (const_ok)
  );

  // SLOT STATE
  logic slot_valid_r[NUM_STREAMS][SLOTS];
  block_t slot_blk_r[NUM_STREAMS][SLOTS];
  logic fp_ready_r[NUM_STREAMS][SLOTS];
  logic fp_busy_r[NUM_STREAMS][SLOTS];
  logic issued_r[NUM_STREAMS][SLOTS];  // every line sent
  logic retry_r[NUM_STREAMS][SLOTS];  // waiting after a refusal
  logic rewound_r[NUM_STREAMS][SLOTS];  // lookups before the refusal still out
  logic [TRK_CNT_W-1:0] inflight_r[NUM_STREAMS][SLOTS];
  cursor_t cursor_r[NUM_STREAMS][SLOTS];
  logic hold_r[NUM_STREAMS];  // stream at its MSHR quota
  logic [GEN_BITS-1:0] gen_r[NUM_STREAMS];
  logic [VROW_W:0] mesh_need_r[NUM_STREAMS];
  logic [SLOT_IDX_W-1:0] oldest_r[NUM_STREAMS];
  logic oldest_ok_r[NUM_STREAMS];
  logic fp_err_r[NUM_STREAMS];  // footprint overflow reported, drop awaited

  // ROTATING PRIORITY
  // Slots are searched in age order, starting at the oldest unretired block.
  function automatic logic [SLOT_IDX_W:0] first_from(input logic [SLOTS-1:0] mask,
                                                     input logic [SLOT_IDX_W-1:0] start);
    logic [SLOTS-1:0] rotated;
    for (int k = 0; k < SLOTS; k++) begin
      rotated[k] = mask[SLOT_IDX_W'(start+SLOT_IDX_W'(k))];
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (rotated[k]) begin
        return {1'b1, SLOT_IDX_W'(start + SLOT_IDX_W'(k))};
      end
    end
    return '0;
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] age_of(input logic [SLOT_IDX_W-1:0] slot,
                                                   input logic [SLOT_IDX_W-1:0] oldest);
    return slot - oldest;
  endfunction

  // Released rows a plane row needs: r + 1 for luma, 2 l + 2 for chroma.
  function automatic logic [KEY_W-1:0] key_of(input plane_e plane,
                                              input logic [SRC_Y_W-1:0] luma_row,
                                              input logic [SRC_Y_W-1:0] chroma_row);
    if (plane == PLANE_CHROMA) begin
      return {1'b0, chroma_row, 1'b0} + KEY_W'(2);
    end
    return KEY_W'(luma_row) + KEY_W'(1);
  endfunction

  // FOOTPRINT JOBS
  logic                        job_valid;
  logic                        job_ready;
  block_t                      job_blk;
  logic       [  STREAM_W-1:0] job_stream;
  logic                        job_take;
  logic                        job_found;
  logic       [SLOT_IDX_W-1:0] job_found_slot;
  logic                        job_valid_r;
  logic       [  STREAM_W-1:0] job_stream_r;
  logic       [SLOT_IDX_W-1:0] job_slot_r;
  logic                        fp_wait_valid;
  logic       [  STREAM_W-1:0] fp_wait_stream;
  logic       [    VROW_W-1:0] fp_wait_rows;
  logic                        fp_done_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The result names its block in full; the store is addressed by stream and slot.
  block_t                      fp_done_blk;
  // verilator lint_on UNUSEDSIGNAL
  footprint_t                  fp_done_fp;
  logic       [  STREAM_W-1:0] job_rr_r;

  always_comb begin
    logic [     SLOTS-1:0] mask;
    logic [  SLOT_IDX_W:0] pick;
    logic                  cand     [NUM_STREAMS];
    logic [SLOT_IDX_W-1:0] cand_slot[NUM_STREAMS];
    logic                  found;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        mask[s] = slot_valid_r[n][s] && !fp_ready_r[n][s];
      end
      pick = first_from(mask, oldest_seq_r[n]);
      cand_slot[n] = pick[SLOT_IDX_W-1:0];
      cand[n]      = pick[SLOT_IDX_W] && !fp_busy_r[n][cand_slot[n]] && const_ok[n]
                   && ((VROW_W + 1)'(i_mesh_rows[n]) >= mesh_need_r[n]) && !i_stream_drop[n];
    end
    found      = 1'b0;
    job_stream = '0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [STREAM_W-1:0] n;
        n = job_rr_r + STREAM_W'(k);
        if (!found && cand[n] && ((pass == 1) || (i_stream_cfg[n].cls == CLASS_PREVIEW))) begin
          found      = 1'b1;
          job_stream = n;
        end
      end
    end
    job_found      = found;
    job_found_slot = cand_slot[job_stream];
  end

  // The pick is registered and checked again when the engine takes it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else begin
      job_valid_r <= job_found;
    end
    job_stream_r <= job_stream;
    job_slot_r   <= job_found_slot;
  end

  assign job_valid = job_valid_r && slot_valid_r[job_stream_r][job_slot_r]
                  && !fp_ready_r[job_stream_r][job_slot_r] && !fp_busy_r[job_stream_r][job_slot_r]
                  && ((VROW_W + 1)'(i_mesh_rows[job_stream_r]) >= mesh_need_r[job_stream_r])
                  && !i_stream_drop[job_stream_r];
  assign job_blk = slot_blk_r[job_stream_r][job_slot_r];
  assign job_take = job_valid && job_ready;

  kv_plan_fp u_fp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stream_cfg (i_stream_cfg),
      .i_frame      (i_frame),
      .i_stream_drop(i_stream_drop),
      .i_const      (cell_const),
      .i_mesh_rows  (i_mesh_rows),
      .i_job_valid  (job_valid),
      .o_job_ready  (job_ready),
      .i_job_blk    (job_blk),
      .o_mrd_valid  (o_mrd_valid),
      .o_mrd_stream (o_mrd_stream),
      .o_mrd_col    (o_mrd_col),
      .i_mrd_data   (i_mrd_data),
      .o_wait_valid (fp_wait_valid),
      .o_wait_stream(fp_wait_stream),
      .o_wait_rows  (fp_wait_rows),
      .o_done_valid (fp_done_valid),
      .o_done_blk   (fp_done_blk),
      .o_done_fp    (fp_done_fp)
  );

  // FOOTPRINT STORE
  logic                     fp_rd_en;
  logic       [ENTRY_W-1:0] fp_rd_addr;
  footprint_t               fp_rd_data;

  kv_ram_1r1w #(
      .WIDTH($bits(footprint_t)),
      .DEPTH(NUM_ENTRIES)
  ) u_fp_ram (
      .i_clk    (i_clk),
      .i_wr_en  (fp_done_valid),
      .i_wr_addr({fp_done_blk.stream, fp_done_blk.seq[SLOT_IDX_W-1:0]}),
      .i_wr_data(fp_done_fp),
      .i_rd_en  (fp_rd_en),
      .i_rd_addr(fp_rd_addr),
      .o_rd_data(fp_rd_data)
  );

  // WALK CANDIDATES
  logic                  act_valid_r;
  logic [  STREAM_W-1:0] act_stream_r;
  logic [SLOT_IDX_W-1:0] act_slot_r;
  logic                  load_valid_r;
  logic [  STREAM_W-1:0] load_stream_r;
  logic [SLOT_IDX_W-1:0] load_slot_r;
  logic                  walkable      [NUM_STREAMS][SLOTS];
  logic                  waiting       [NUM_STREAMS][SLOTS];
  logic                  sel_valid_r;
  logic [  STREAM_W-1:0] sel_stream_r;
  logic [SLOT_IDX_W-1:0] sel_slot_r;
  logic [  STREAM_W-1:0] walk_rr_r;

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        logic engaged;
        logic ready_row;
        engaged   = (act_valid_r && (act_stream_r == STREAM_W'(n)) && (act_slot_r == SLOT_IDX_W'(s)))
                 || (load_valid_r && (load_stream_r == STREAM_W'(n)) && (load_slot_r == SLOT_IDX_W'(s)));
        ready_row = key_of(cursor_r[n][s].plane, cursor_r[n][s].luma_row,
                           cursor_r[n][s].chroma_row) <= KEY_W'(rows_avail_r[n]);
        walkable[n][s] = slot_valid_r[n][s] && fp_ready_r[n][s] && !issued_r[n][s] && !retry_r[n][s]
                      && !rewound_r[n][s] && !hold_r[n] && !fp_err_r[n] && !engaged && ready_row
                      && !i_stream_drop[n];
        waiting[n][s]  = slot_valid_r[n][s] && fp_ready_r[n][s] && !issued_r[n][s] && !engaged
                      && !ready_row;
      end
    end
  end

  logic                  sel_found;
  logic [  STREAM_W-1:0] sel_stream;
  logic [SLOT_IDX_W-1:0] sel_slot;

  always_comb begin
    logic [     SLOTS-1:0] mask;
    logic [  SLOT_IDX_W:0] pick;
    logic                  cand     [NUM_STREAMS];
    logic [SLOT_IDX_W-1:0] cand_slot[NUM_STREAMS];
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        mask[s] = walkable[n][s];
      end
      pick         = first_from(mask, oldest_seq_r[n]);
      cand[n]      = pick[SLOT_IDX_W];
      cand_slot[n] = pick[SLOT_IDX_W-1:0];
    end
    sel_found  = 1'b0;
    sel_stream = '0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [STREAM_W-1:0] n;
        n = walk_rr_r + STREAM_W'(k);
        if (!sel_found && cand[n] && ((pass == 1) || (i_stream_cfg[n].cls == CLASS_PREVIEW))) begin
          sel_found  = 1'b1;
          sel_stream = n;
        end
      end
    end
    sel_slot = cand_slot[sel_stream];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= sel_found;
    end
    sel_stream_r <= sel_stream;
    sel_slot_r   <= sel_slot;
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
  logic                     act_drop;
  logic                     act_refused;
  logic                     load_refused;
  logic                     load_ok;
  logic                     rsp_refuse;
  track_t                   trk_head;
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
                     && !rewound_r[load_stream_r][load_slot_r] && !hold_r[load_stream_r]
                     && !fp_err_r[load_stream_r];
  assign step_ok = act_valid_r && !stall && credit_ok && !act_drop && !act_refused;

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
  always_comb begin
    box_t                  box;
    logic [   SRC_Y_W-1:0] row;
    logic                  active;
    logic                  enter;
    logic [LINE_COL_W-1:0] col;
    logic [LINE_COL_W-1:0] cov_lo;
    logic [   SRC_Y_W-1:0] luma_next;
    logic [   SRC_Y_W-1:0] chroma_next;
    logic                  luma_left;
    logic                  chroma_left;
    logic [     KEY_W-1:0] luma_key;
    logic [     KEY_W-1:0] chroma_key;

    row = (act_cur_r.plane == PLANE_CHROMA) ? act_cur_r.chroma_row : act_cur_r.luma_row;
    box = (act_cur_r.plane == PLANE_CHROMA) ? act_fp_r.chroma[act_cur_r.strip[1:0]]
                                            : act_fp_r.luma[act_cur_r.strip[1:0]];
    active = (act_cur_r.strip < STRIP_W'(NUM_STRIPS)) && (row >= box.row_lo) && (row <= box.row_hi);

    // strip entry, merging with the run just covered
    enter = 1'b0;
    col = act_cur_r.col;
    cov_lo = act_cur_r.cov_lo;
    if (act_cur_r.in_strip) begin
      enter = 1'b1;
    end else if (active) begin
      if (act_cur_r.cov_valid && (box.col_lo >= act_cur_r.cov_lo) && (box.col_lo <= act_cur_r.col)) begin
        enter = (box.col_hi >= act_cur_r.col);
      end else begin
        enter  = 1'b1;
        col    = box.col_lo;
        cov_lo = box.col_lo;
      end
    end

    emit               = enter;
    emit_row           = row;
    emit_cur           = act_cur_r;
    emit_cur.col       = col;
    emit_cur.cov_lo    = cov_lo;
    emit_cur.cov_valid = 1'b1;
    emit_cur.in_strip  = 1'b1;

    luma_next          = act_cur_r.luma_row + SRC_Y_W'(act_cur_r.plane == PLANE_LUMA);
    chroma_next        = act_cur_r.chroma_row + SRC_Y_W'(act_cur_r.plane == PLANE_CHROMA);
    luma_left          = (luma_next <= act_fp_r.luma_hi) && (luma_next >= act_fp_r.luma_lo);
    chroma_left        = (chroma_next <= act_fp_r.chroma_hi) && (chroma_next >= act_fp_r.chroma_lo);
    luma_key           = KEY_W'(luma_next) + KEY_W'(1);
    chroma_key         = {1'b0, chroma_next, 1'b0} + KEY_W'(2);

    next_cur           = emit_cur;
    row_end            = 1'b0;
    walk_end           = 1'b0;
    if (enter) begin
      if (col == box.col_hi) begin
        next_cur.strip    = act_cur_r.strip + 1'b1;
        next_cur.col      = col + 1'b1;
        next_cur.in_strip = 1'b0;
      end else begin
        next_cur.col = col + 1'b1;
      end
    end else if (act_cur_r.strip < STRIP_W'(NUM_STRIPS)) begin
      next_cur          = act_cur_r;
      next_cur.strip    = act_cur_r.strip + 1'b1;
      next_cur.in_strip = 1'b0;
    end else begin
      // row end: pick the plane whose next row needs the fewer released rows
      row_end             = 1'b1;
      next_cur            = act_cur_r;
      next_cur.luma_row   = luma_next;
      next_cur.chroma_row = chroma_next;
      next_cur.strip      = '0;
      next_cur.col        = '0;
      next_cur.cov_lo     = '0;
      next_cur.cov_valid  = 1'b0;
      next_cur.in_strip   = 1'b0;
      if (luma_left && chroma_left) begin
        next_cur.plane = (chroma_key < luma_key) ? PLANE_CHROMA : PLANE_LUMA;
      end else if (chroma_left) begin
        next_cur.plane = PLANE_CHROMA;
      end else begin
        next_cur.plane = PLANE_LUMA;
        walk_end       = !luma_left;
      end
    end
  end

  assign stop = row_end && (walk_end || (key_of(
      next_cur.plane, next_cur.luma_row, next_cur.chroma_row
  ) > KEY_W'(rows_avail_r[act_stream_r])) || switch_wanted || hold_r[act_stream_r]);

  assign fp_rd_en   = !act_valid_r && !load_valid_r && sel_valid_r && walkable[sel_stream_r][sel_slot_r];
  assign fp_rd_addr = {sel_stream_r, sel_slot_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_valid_r  <= 1'b0;
      load_valid_r <= 1'b0;
      walk_rr_r    <= '0;
    end else begin
      if (fp_rd_en) begin
        load_valid_r  <= 1'b1;
        load_stream_r <= sel_stream_r;
        load_slot_r   <= sel_slot_r;
      end else if (load_valid_r) begin
        load_valid_r <= 1'b0;
        if (load_ok) begin
          act_valid_r  <= 1'b1;
          act_stream_r <= load_stream_r;
          act_slot_r   <= load_slot_r;
          act_fp_r     <= fp_rd_data;
          act_cur_r    <= cursor_r[load_stream_r][load_slot_r];
          walk_rr_r    <= load_stream_r + 1'b1;
        end
      end
      if (act_drop || act_refused) begin
        act_valid_r <= 1'b0;
      end else if (step_ok) begin
        act_cur_r <= next_cur;
        if (stop) begin
          act_valid_r <= 1'b0;
        end
      end
    end
  end

  // LOOKUP PIPELINE
  // Stage 1 names the line, stage 2 forms its offset in the plane and stage 3
  // holds the request on the port. A full port stalls all three.
  logic [ADDR_W-1:0] base_r      [NUM_STREAMS];
  logic [ADDR_W-1:0] plane_base_r[NUM_STREAMS] [2];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [ADDR_W-1:0] stride;
      logic [ADDR_W-1:0] offset;
      stride = ADDR_W'(i_frame[n].src.buf_stride);
      offset = (i_frame[n].src_buf[0] ? stride : '0) + (i_frame[n].src_buf[1] ? (stride << 1) : '0);
      base_r[n]          <= i_frame[n].src.base + offset;
      plane_base_r[n][0] <= base_r[n];
      plane_base_r[n][1] <= base_r[n] + ADDR_W'(i_frame[n].src.chroma_offset);
    end
  end

  logic                   e1_valid_r;
  track_t                 e1_trk_r;
  logic                   e1_oldest_r;
  logic                   e2_valid_r;
  track_t                 e2_trk_r;
  logic                   e2_oldest_r;
  logic   [   ADDR_W-1:0] e2_offset_r;
  logic                   e3_valid_r;
  track_t                 e3_trk_r;
  logic                   e3_oldest_r;
  logic   [   ADDR_W-1:0] e3_addr_r;
  logic   [ SOURCE_W-1:0] e3_source_r;
  logic   [BUF_IDX_W-1:0] e3_buffer_r;
  logic   [TRK_CNT_W-1:0] trk_count;
  logic                   trk_push_ready;
  logic                   trk_pop_valid;
  logic                   issue;

  assign stall = e3_valid_r && !i_pf_ready;
  assign credit_ok = (TRK_CNT_W + 1)'(trk_count) + (TRK_CNT_W + 1)'(e1_valid_r) + (TRK_CNT_W + 1)'(e2_valid_r)
                   + (TRK_CNT_W + 1)'(e3_valid_r) < (TRK_CNT_W + 1)'(TRK_DEPTH);
  assign issue = step_ok && emit;

  function automatic logic [SRC_Y_W+PITCH_W-1:0] row_offset(input logic [SRC_Y_W-1:0] row,
                                                            input logic [PITCH_W-1:0] pitch);
    return (SRC_Y_W + PITCH_W)'(row) * (SRC_Y_W + PITCH_W)'(pitch);
  endfunction

  function automatic logic [SRC_Y_W-1:0] track_row(input plane_e plane,
                                                   input logic [SRC_Y_W-1:0] luma_row,
                                                   input logic [SRC_Y_W-1:0] chroma_row);
    return (plane == PLANE_CHROMA) ? chroma_row : luma_row;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
      e3_valid_r <= 1'b0;
    end else if (!stall) begin
      e1_valid_r <= issue;
      e2_valid_r <= e1_valid_r && !i_stream_drop[e1_trk_r.stream];
      e3_valid_r <= e2_valid_r && !i_stream_drop[e2_trk_r.stream];
    end else begin
      if (i_stream_drop[e1_trk_r.stream]) e1_valid_r <= 1'b0;
      if (i_stream_drop[e2_trk_r.stream]) e2_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall) begin
      e1_trk_r.stream <= act_stream_r;
      e1_trk_r.slot <= act_slot_r;
      e1_trk_r.gen <= gen_r[act_stream_r];
      e1_trk_r.seq <= slot_blk_r[act_stream_r][act_slot_r].seq;
      e1_trk_r.cursor <= emit_cur;
      e1_oldest_r <= oldest_ok_r[act_stream_r] && (oldest_r[act_stream_r] == act_slot_r);
      e2_trk_r <= e1_trk_r;
      e2_oldest_r <= e1_oldest_r;
      e2_offset_r <= ADDR_W'(row_offset(
          track_row(
              e1_trk_r.cursor.plane, e1_trk_r.cursor.luma_row, e1_trk_r.cursor.chroma_row
          ),
          i_frame[e1_trk_r.stream].src.pitch
      )) + (ADDR_W'(e1_trk_r.cursor.col) << 6);
      e3_trk_r <= e2_trk_r;
      e3_oldest_r <= e2_oldest_r;
      e3_addr_r <= plane_base_r[e2_trk_r.stream][e2_trk_r.cursor.plane] + e2_offset_r;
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
      .o_pop_valid (trk_pop_valid),
      .i_pop_ready (i_pf_rsp_valid),
      .o_pop_data  (trk_head),
      .o_count     (trk_fifo_count)
  );

  assign trk_count = trk_fifo_count;
  assign rsp_live   = i_pf_rsp_valid && trk_pop_valid && (trk_head.gen == gen_r[trk_head.stream])
                   && slot_valid_r[trk_head.stream][trk_head.slot];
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
    o_fp_err_stream <= trk_head.stream;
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

  // WALK DONE
  logic                  done_found;
  logic [  STREAM_W-1:0] done_stream;
  logic [SLOT_IDX_W-1:0] done_slot;

  always_comb begin
    done_found  = 1'b0;
    done_stream = '0;
    done_slot   = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        logic engaged;
        engaged = (act_valid_r && (act_stream_r == STREAM_W'(n)) && (act_slot_r == SLOT_IDX_W'(s)))
               || (load_valid_r && (load_stream_r == STREAM_W'(n)) && (load_slot_r == SLOT_IDX_W'(s)));
        if (!done_found && slot_valid_r[n][s] && issued_r[n][s] && (inflight_r[n][s] == '0)
            && !rewound_r[n][s] && !retry_r[n][s] && !engaged && !i_stream_drop[n]) begin
          done_found  = 1'b1;
          done_stream = STREAM_W'(n);
          done_slot   = SLOT_IDX_W'(s);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_walk_done_valid <= 1'b0;
    end else begin
      o_walk_done_valid <= done_found;
    end
    o_walk_done <= slot_blk_r[done_stream][done_slot];
  end

  // SLOT UPDATES
  logic plan_take;

  assign plan_take = i_plan_valid && o_plan_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_rr_r <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        hold_r[n]      <= 1'b0;
        gen_r[n]       <= '0;
        mesh_need_r[n] <= '0;
        for (int s = 0; s < SLOTS; s++) begin
          slot_valid_r[n][s] <= 1'b0;
          fp_ready_r[n][s]   <= 1'b0;
          fp_busy_r[n][s]    <= 1'b0;
          issued_r[n][s]     <= 1'b0;
          retry_r[n][s]      <= 1'b0;
          rewound_r[n][s]    <= 1'b0;
          inflight_r[n][s]   <= '0;
        end
      end
    end else begin
      // dispatch
      if (plan_take) begin
        slot_valid_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]] <= 1'b1;
        fp_ready_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]   <= 1'b0;
        fp_busy_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]    <= 1'b0;
        issued_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]     <= 1'b0;
        retry_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]      <= 1'b0;
        rewound_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]    <= 1'b0;
        inflight_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]   <= '0;
      end

      // footprints
      if (job_take) begin
        fp_busy_r[job_stream_r][job_slot_r] <= 1'b1;
        job_rr_r                            <= job_stream_r + 1'b1;
      end
      if (fp_wait_valid) begin
        mesh_need_r[fp_wait_stream] <= (VROW_W + 1)'(fp_wait_rows);
        for (int s = 0; s < SLOTS; s++) begin
          fp_busy_r[fp_wait_stream][s] <= 1'b0;
        end
      end
      if (fp_done_valid) begin
        mesh_need_r[fp_done_blk.stream]                                 <= '0;
        fp_busy_r[fp_done_blk.stream][fp_done_blk.seq[SLOT_IDX_W-1:0]]  <= 1'b0;
        fp_ready_r[fp_done_blk.stream][fp_done_blk.seq[SLOT_IDX_W-1:0]] <= 1'b1;
      end

      // walk write-back
      if (act_valid_r && step_ok && stop) begin
        issued_r[act_stream_r][act_slot_r] <= walk_end;
      end

      // lookups sent and answered
      for (int n = 0; n < NUM_STREAMS; n++) begin
        for (int s = 0; s < SLOTS; s++) begin
          logic sent;
          logic answered;
          sent = issue && (act_stream_r == STREAM_W'(n)) && (act_slot_r == SLOT_IDX_W'(s));
          answered = rsp_live && (trk_head.stream == STREAM_W'(n)) && (trk_head.slot == SLOT_IDX_W'(s));
          if (sent && !answered) begin
            inflight_r[n][s] <= inflight_r[n][s] + 1'b1;
          end else if (answered && !sent) begin
            inflight_r[n][s] <= inflight_r[n][s] - 1'b1;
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
      end

      // refusal: resume at the refused line
      if (rsp_refuse) begin
        issued_r[trk_head.stream][trk_head.slot] <= 1'b0;
        retry_r[trk_head.stream][trk_head.slot] <= 1'b1;
        rewound_r[trk_head.stream][trk_head.slot] <= inflight_r[trk_head.stream][trk_head.slot]
                                                     != TRK_CNT_W'(1);
        if (i_pf_rsp.status == PF_RETRY_MSHR) begin
          hold_r[trk_head.stream] <= 1'b1;
        end
      end

      // walk complete
      if (done_found) begin
        slot_valid_r[done_stream][done_slot] <= 1'b0;
      end

      // drop
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_stream_drop[n]) begin
          hold_r[n]      <= 1'b0;
          gen_r[n]       <= gen_r[n] + 1'b1;
          mesh_need_r[n] <= '0;
          for (int s = 0; s < SLOTS; s++) begin
            slot_valid_r[n][s] <= 1'b0;
            fp_ready_r[n][s]   <= 1'b0;
            fp_busy_r[n][s]    <= 1'b0;
            issued_r[n][s]     <= 1'b0;
            retry_r[n][s]      <= 1'b0;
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
      cursor_t start;
      start.luma_row = fp_done_fp.luma_lo;
      start.chroma_row = fp_done_fp.chroma_lo;
      start.plane      = (({1'b0, fp_done_fp.chroma_lo, 1'b0} + KEY_W'(2))
                          < (KEY_W'(fp_done_fp.luma_lo) + KEY_W'(1))) ? PLANE_CHROMA : PLANE_LUMA;
      start.strip = '0;
      start.col = '0;
      start.cov_lo = '0;
      start.cov_valid = 1'b0;
      start.in_strip = 1'b0;
      cursor_r[fp_done_blk.stream][fp_done_blk.seq[SLOT_IDX_W-1:0]] <= start;
    end
    if (act_valid_r && step_ok && stop) begin
      cursor_r[act_stream_r][act_slot_r] <= next_cur;
    end
    if (rsp_refuse) begin
      cursor_r[trk_head.stream][trk_head.slot] <= trk_head.cursor;
    end
  end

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
  // the same at the port; a lookup held there across its stream's drop may outlive the count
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

  a_pf_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pf_valid && i_pf_ready && !pf_orphan_r
    |-> key_of(
      o_pf.tag.plane, o_pf.tag.row, o_pf.tag.row
  ) <= KEY_W'(i_rows_avail[o_pf.stream]));
  a_pf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pf_valid && !i_pf_ready |=> o_pf_valid && $stable(
      o_pf
  ));
  a_dispatch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    plan_take |-> !slot_valid_r[i_plan.stream][i_plan.seq[SLOT_IDX_W-1:0]]);
  a_track_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pf_valid && i_pf_ready |-> trk_push_ready);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_rsp_valid |-> trk_pop_valid);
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
  a_no_reset_valid :
  assert property (@(posedge i_clk) !run_r |-> !o_plan_ready && !o_pf_valid);
`endif

endmodule
