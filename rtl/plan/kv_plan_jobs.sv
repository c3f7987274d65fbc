// Footprint jobs of the planner: job choice, footprint engine and footprint store.
module kv_plan_jobs
  import kv_pkg::*;
  import kv_plan_pkg::*;
#(
    localparam int SLOTS = LOOKAHEAD,
    localparam int SLOT_IDX_W = SLOT_W,
    localparam int ENTRY_W = STREAM_W + SLOT_IDX_W,
    localparam int NUM_ENTRIES = NUM_STREAMS * SLOTS
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input stream_cfg_t              i_stream_cfg [NUM_STREAMS],
    input frame_t                   i_frame      [NUM_STREAMS],
    input logic                     i_stream_drop[NUM_STREAMS],
    input logic        [VROW_W-1:0] i_mesh_rows  [NUM_STREAMS],
    input logic        [ SLOTS-1:0] i_oldest_from[NUM_STREAMS],  // slots at or after the oldest

    // slots of the planner
    input logic i_plan_take,
    input logic [STREAM_W-1:0] i_plan_stream,
    input logic [SLOT_IDX_W-1:0] i_plan_slot,
    input logic i_slot_valid[NUM_STREAMS][SLOTS],
    input block_t i_slot_blk[NUM_STREAMS][SLOTS],
    input logic i_fp_ready[NUM_STREAMS][SLOTS],

    // mesh port B
    output logic                   o_mrd_valid,
    output logic    [STREAM_W-1:0] o_mrd_stream,
    output logic    [  VCOL_W-1:0] o_mrd_col,
    input  vertex_t                i_mrd_data  [MESH_RING],

    // finished footprints, written to the store
    output logic       o_done_valid,
    output block_t     o_done_blk,
    output footprint_t o_done_fp,

    // store read, data one cycle after the address
    input  logic                     i_rd_en,
    input  logic       [ENTRY_W-1:0] i_rd_addr,
    output footprint_t               o_rd_data
);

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
  block_t                      fp_done_blk;
  footprint_t                  fp_done_fp;
  logic       [  STREAM_W-1:0] job_rr_r;
  logic                        fp_busy_r      [NUM_STREAMS] [SLOTS];
  logic       [      VROW_W:0] mesh_need_r    [NUM_STREAMS];
  logic                        mesh_ok_r      [NUM_STREAMS];

  // The mesh rows are compared a cycle ahead of the pick, because the port
  // arrives late. A pick made on a stale compare is caught by the check at the take.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        mesh_ok_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        mesh_ok_r[n] <= (VROW_W + 1)'(i_mesh_rows[n]) >= mesh_need_r[n];
      end
    end
  end

  // The oldest block without a footprint is found one-hot, so its busy mark
  // is read by an AND-OR beside the encoding of its slot.
  always_comb begin
    logic [      SLOTS-1:0] cand_hot          [NUM_STREAMS];
    logic [NUM_STREAMS-1:0] cand;
    logic [NUM_STREAMS-1:0] preview;
    logic [ SLOT_IDX_W-1:0] cand_slot         [NUM_STREAMS];
    logic [NUM_STREAMS-1:0] first_hot_preview;
    logic [NUM_STREAMS-1:0] first_hot_any;
    logic [NUM_STREAMS-1:0] pick_hot;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [SLOTS-1:0] mask;
      logic [SLOTS-1:0] busy;
      for (int s = 0; s < SLOTS; s++) begin
        mask[s] = i_slot_valid[n][s] && !i_fp_ready[n][s];
        busy[s] = fp_busy_r[n][s];
      end
      cand_hot[n] = first_hot(mask, i_oldest_from[n]);
      cand_slot[n] = hot_slot(cand_hot[n]);
      cand[n]      = (cand_hot[n] != '0) && ((cand_hot[n] & busy) == '0) && const_ok[n] && mesh_ok_r[n]
                   && !i_stream_drop[n];
      preview[n] = i_stream_cfg[n].cls == CLASS_PREVIEW;
    end
    first_hot_preview = turn_hot(cand & preview, job_rr_r);
    first_hot_any     = turn_hot(cand, job_rr_r);
    pick_hot          = (first_hot_preview != '0) ? first_hot_preview : first_hot_any;
    job_found         = cand != '0;
    job_stream        = hot_stream(pick_hot);
    job_found_slot    = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      job_found_slot = job_found_slot | (pick_hot[n] ? cand_slot[n] : '0);
    end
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

  // The port checks are made for every stream and then selected, so that the
  // mesh row port only passes a compare and a 4:1 select before the take.
  logic stream_go[NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      stream_go[n] = ((VROW_W + 1)'(i_mesh_rows[n]) >= mesh_need_r[n]) && !i_stream_drop[n];
    end
  end

  assign job_valid = job_valid_r && i_slot_valid[job_stream_r][job_slot_r]
                  && !i_fp_ready[job_stream_r][job_slot_r] && !fp_busy_r[job_stream_r][job_slot_r]
                  && stream_go[job_stream_r];
  assign job_blk = i_slot_blk[job_stream_r][job_slot_r];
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
  kv_ram_1r1w #(
      .WIDTH($bits(footprint_t)),
      .DEPTH(NUM_ENTRIES)
  ) u_fp_ram (
      .i_clk    (i_clk),
      .i_wr_en  (fp_done_valid),
      .i_wr_addr({fp_done_blk.stream, fp_done_blk.seq[SLOT_IDX_W-1:0]}),
      .i_wr_data(fp_done_fp),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_rd_data)
  );

  assign o_done_valid = fp_done_valid;
  assign o_done_blk   = fp_done_blk;
  assign o_done_fp    = fp_done_fp;

  // JOB STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_rr_r <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        mesh_need_r[n] <= '0;
        for (int s = 0; s < SLOTS; s++) begin
          fp_busy_r[n][s] <= 1'b0;
        end
      end
    end else begin
      if (i_plan_take) begin
        fp_busy_r[i_plan_stream][i_plan_slot] <= 1'b0;
      end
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
        mesh_need_r[fp_done_blk.stream]                                <= '0;
        fp_busy_r[fp_done_blk.stream][fp_done_blk.seq[SLOT_IDX_W-1:0]] <= 1'b0;
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_stream_drop[n]) begin
          mesh_need_r[n] <= '0;
          for (int s = 0; s < SLOTS; s++) begin
            fp_busy_r[n][s] <= 1'b0;
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The one-hot search picks what the rotating search from the oldest slot picks.
  logic                  ref_found;
  logic [  STREAM_W-1:0] ref_stream;
  logic [SLOT_IDX_W-1:0] ref_slot;

  always_comb begin
    logic [     SLOTS-1:0] mask;
    logic [  SLOT_IDX_W:0] pick;
    logic                  ref_cand     [NUM_STREAMS];
    logic [SLOT_IDX_W-1:0] ref_cand_slot[NUM_STREAMS];
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        mask[s] = i_slot_valid[n][s] && !i_fp_ready[n][s];
      end
      pick = first_from(mask, SLOT_IDX_W'(SLOTS - $countones(i_oldest_from[n])));
      ref_cand_slot[n] = pick[SLOT_IDX_W-1:0];
      ref_cand[n] = pick[SLOT_IDX_W] && !fp_busy_r[n][ref_cand_slot[n]] && const_ok[n]
                 && mesh_ok_r[n] && !i_stream_drop[n];
    end
    ref_found  = 1'b0;
    ref_stream = '0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [STREAM_W-1:0] n;
        n = job_rr_r + STREAM_W'(k);
        if (!ref_found && ref_cand[n] && ((pass == 1) || (i_stream_cfg[n].cls == CLASS_PREVIEW))) begin
          ref_found  = 1'b1;
          ref_stream = n;
        end
      end
    end
    ref_slot = ref_cand_slot[ref_stream];
  end

  a_job_pick_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_found == ref_found)
    && (!ref_found || ((job_stream == ref_stream) && (job_found_slot == ref_slot))));
  a_job_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_take |-> i_slot_valid[job_stream_r][job_slot_r] && !i_fp_ready[job_stream_r][job_slot_r]);
  a_take_mesh_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_take |-> ((VROW_W + 1)'(i_mesh_rows[job_stream_r]) >= mesh_need_r[job_stream_r]));
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fp_done_valid && !i_stream_drop[fp_done_blk.stream]
    |-> fp_busy_r[fp_done_blk.stream][fp_done_blk.seq[SLOT_IDX_W-1:0]]);
`endif

endmodule
