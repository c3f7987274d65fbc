// Mesh generator: row scheduling, the vector engine and the vertex ring.
module kv_mesh
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  imu_cfg_t                     i_imu_cfg,
    input  stream_cfg_t                  i_stream_cfg    [NUM_STREAMS],
    input  frame_t                       i_frame         [NUM_STREAMS],
    input  logic                         i_frame_start   [NUM_STREAMS],
    input  logic                         i_stream_drop   [NUM_STREAMS],
    input  logic          [ STAMP_W-1:0] i_newest_stamp  [NUM_SOURCES],
    input  logic                         i_fo_valid,
    output logic                         o_fo_ready,
    input  frame_orient_t                i_fo,
    output logic                         o_q_valid,
    input  logic                         i_q_ready,
    output orient_req_t                  o_q_req,
    input  logic                         i_r_valid,
    input  orient_rsp_t                  i_r_rsp,
    output logic                         o_mesh_wr_valid,
    output mesh_wr_t                     o_mesh_wr,
    output logic          [  VROW_W-1:0] o_mesh_rows     [NUM_STREAMS],
    input  logic          [  VROW_W-1:0] i_mesh_free     [NUM_STREAMS],
    input  logic                         i_rda_valid,
    input  logic          [STREAM_W-1:0] i_rda_stream,
    input  logic          [  VCOL_W-1:0] i_rda_col,
    output vertex_t                      o_rda_data      [  MESH_RING],
    input  logic                         i_rdb_valid,
    input  logic          [STREAM_W-1:0] i_rdb_stream,
    input  logic          [  VCOL_W-1:0] i_rdb_col,
    output vertex_t                      o_rdb_data      [  MESH_RING],
    input  logic                         i_lens_wr_valid,
    input  lens_wr_t                     i_lens_wr,
    input  logic                         i_lens_chk_valid,
    input  lens_rd_t                     i_lens_chk,
    output lens_word_t                   o_lens_chk_data,
    output logic                         o_budget_event  [NUM_STREAMS]
);

  logic                         engine_busy;
  logic                         row_done;
  logic       [   STREAM_W-1:0] row_stream;
  logic                         start;
  job_t                         job;
  logic                         cancel;
  quat_t                        q_virtual        [NUM_STREAMS];
  quat_t                        q_frame          [NUM_STREAMS];
  quat_t                        q_scan           [NUM_STREAMS];
  logic       [LL_BUDGET_W-1:0] row_budget       [NUM_STREAMS];
  logic                         budget_event;
  logic                         budget_event_r   [NUM_STREAMS];
  logic                         store_valid;
  mesh_wr_t                     store;
  logic       [RING_ADDR_W-1:0] store_addr;
  logic                         lens_cell_valid;
  logic       [   SOURCE_W-1:0] lens_cell_source;
  logic       [LENS_BANK_W-1:0] lens_cell_bank;
  logic       [            4:0] lens_cell_a;
  logic       [            3:0] lens_cell_b;
  lens_word_t                   lens_p00;
  lens_word_t                   lens_p10;
  lens_word_t                   lens_p01;
  lens_word_t                   lens_p11;

  // ROW SCHEDULING
  kv_mesh_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_imu_cfg     (i_imu_cfg),
      .i_stream_cfg  (i_stream_cfg),
      .i_frame       (i_frame),
      .i_frame_start (i_frame_start),
      .i_stream_drop (i_stream_drop),
      .i_newest_stamp(i_newest_stamp),
      .i_fo_valid    (i_fo_valid),
      .o_fo_ready    (o_fo_ready),
      .i_fo          (i_fo),
      .i_mesh_free   (i_mesh_free),
      .o_mesh_rows   (o_mesh_rows),
      .i_engine_busy (engine_busy),
      .i_row_done    (row_done),
      .i_row_stream  (row_stream),
      .o_start       (start),
      .o_job         (job),
      .o_cancel      (cancel),
      .o_q_virtual   (q_virtual),
      .o_q_frame     (q_frame),
      .o_q_scan      (q_scan),
      .o_row_budget  (row_budget)
  );

  // VECTOR ENGINE
  kv_mesh_engine u_engine (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (start),
      .i_job             (job),
      .i_cfg             (i_stream_cfg[job.stream]),
      .i_frame           (i_frame[job.stream]),
      .i_q_virtual       (q_virtual[job.stream]),
      .i_q_frame         (q_frame[job.stream]),
      .i_q_scan          (q_scan[job.stream]),
      .i_row_budget      (row_budget[job.stream]),
      .i_cancel          (cancel),
      .o_busy            (engine_busy),
      .o_q_valid         (o_q_valid),
      .i_q_ready         (i_q_ready),
      .o_q_req           (o_q_req),
      .i_r_valid         (i_r_valid),
      .i_r_rsp           (i_r_rsp),
      .o_store_valid     (store_valid),
      .o_store           (store),
      .o_store_addr      (store_addr),
      .o_row_done        (row_done),
      .o_row_stream      (row_stream),
      .o_budget_event    (budget_event),
      .o_lens_cell_valid (lens_cell_valid),
      .o_lens_cell_source(lens_cell_source),
      .o_lens_cell_bank  (lens_cell_bank),
      .o_lens_cell_a     (lens_cell_a),
      .o_lens_cell_b     (lens_cell_b),
      .i_lens_p00        (lens_p00),
      .i_lens_p10        (lens_p10),
      .i_lens_p01        (lens_p01),
      .i_lens_p11        (lens_p11)
  );

  // LENS TABLE
  kv_mesh_lens_table u_lens_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (i_lens_wr_valid),
      .i_wr         (i_lens_wr),
      .i_cell_valid (lens_cell_valid),
      .i_cell_source(lens_cell_source),
      .i_cell_bank  (lens_cell_bank),
      .i_cell_a     (lens_cell_a),
      .i_cell_b     (lens_cell_b),
      .o_cell_p00   (lens_p00),
      .o_cell_p10   (lens_p10),
      .o_cell_p01   (lens_p01),
      .o_cell_p11   (lens_p11),
      .i_chk_valid  (i_lens_chk_valid),
      .i_chk        (i_lens_chk),
      .o_chk_data   (o_lens_chk_data)
  );

  // BUDGET EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        budget_event_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        budget_event_r[n] <= budget_event && (row_stream == STREAM_W'(n));
      end
    end
  end

  assign o_budget_event  = budget_event_r;

  assign o_mesh_wr_valid = store_valid;
  assign o_mesh_wr       = store;

  // VERTEX RING
  kv_mesh_ring u_ring (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (store_valid),
      .i_wr        (store),
      .i_wr_addr   (store_addr),
      .i_rda_valid (i_rda_valid),
      .i_rda_stream(i_rda_stream),
      .i_rda_col   (i_rda_col),
      .o_rda_data  (o_rda_data),
      .i_rdb_valid (i_rdb_valid),
      .i_rdb_stream(i_rdb_stream),
      .i_rdb_col   (i_rdb_col),
      .o_rdb_data  (o_rdb_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // A drop or frame start of the row's stream may cut the row short from the next cycle.
  a_store_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    store_valid && !cancel && (store.vcol != VCOL_W'(NUM_COLS - 1)) |=> store_valid
    && (store.vcol == $past(
      store.vcol
  ) + 1'b1));
  a_cut_row_stays_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel |=> !store_valid);
  a_store_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    store_valid |-> (store.vrow < VROW_W'(NUM_ROWS)));
  a_budget_event_of_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) budget_event |-> engine_busy);
  a_store_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    store_valid |-> ({1'b0, store.vrow} < {1'b0, i_mesh_free[store.stream]} + (VROW_W + 1)'(MESH_RING)));
`endif

endmodule
