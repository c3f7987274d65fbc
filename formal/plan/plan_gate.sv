// Environment of the planner for the proof that no lookup names an unreleased source row.
module plan_gate #(
    parameter bit LEMMAS = 1'b1
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input kv_pkg::stream_cfg_t                         i_stream_cfg  [kv_pkg::NUM_STREAMS],
    input kv_pkg::frame_t                              i_frame       [kv_pkg::NUM_STREAMS],
    input logic                                        i_stream_drop [kv_pkg::NUM_STREAMS],
    input logic                                        i_plan_valid,
    input kv_pkg::block_t                              i_plan,
    input logic                [kv_pkg::ROW_CNT_W-1:0] i_rows_avail  [kv_pkg::NUM_STREAMS],
    input logic                [    kv_pkg::SEQ_W-1:0] i_retired_seq [kv_pkg::NUM_STREAMS],
    input logic                [   kv_pkg::VROW_W-1:0] i_mesh_rows   [kv_pkg::NUM_STREAMS],
    input kv_pkg::vertex_t                             i_mrd_data    [  kv_pkg::MESH_RING],
    input logic                                        i_pf_ready,
    input logic                                        i_pf_rsp_valid,
    input kv_pkg::pf_rsp_t                             i_pf_rsp,
    input logic                                        i_pf_lost_valid,
    input logic                [ kv_pkg::STREAM_W-1:0] i_pf_lost_stream,
    input logic                [kv_pkg::LOOKAHEAD-1:0] i_pf_lost_slots,
    input logic                                        i_pf_freed    [kv_pkg::NUM_STREAMS]
);

  import kv_pkg::*;

  localparam int NEED_W = SRC_Y_W + 2;

  // PLANNER
  logic                   plan_ready;
  logic                   walk_done_valid;
  block_t                 walk_done;
  logic                   row_wait        [NUM_STREAMS];
  logic                   mrd_valid;
  logic    [STREAM_W-1:0] mrd_stream;
  logic    [  VCOL_W-1:0] mrd_col;
  logic                   pf_valid;
  pf_req_t                pf;

  kv_planner u_planner (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_stream_cfg     (i_stream_cfg),
      .i_frame          (i_frame),
      .i_stream_drop    (i_stream_drop),
      .i_plan_valid     (i_plan_valid),
      .o_plan_ready     (plan_ready),
      .i_plan           (i_plan),
      .o_walk_done_valid(walk_done_valid),
      .o_walk_done      (walk_done),
      .i_rows_avail     (i_rows_avail),
      .o_row_wait       (row_wait),
      .i_retired_seq    (i_retired_seq),
      .i_mesh_rows      (i_mesh_rows),
      .o_mrd_valid      (mrd_valid),
      .o_mrd_stream     (mrd_stream),
      .o_mrd_col        (mrd_col),
      .i_mrd_data       (i_mrd_data),
      .o_pf_valid       (pf_valid),
      .i_pf_ready       (i_pf_ready),
      .o_pf             (pf),
      .i_pf_rsp_valid   (i_pf_rsp_valid),
      .i_pf_rsp         (i_pf_rsp),
      .i_pf_lost_valid  (i_pf_lost_valid),
      .i_pf_lost_stream (i_pf_lost_stream),
      .i_pf_lost_slots  (i_pf_lost_slots),
      .i_pf_freed       (i_pf_freed)
  );

  // Released rows that a plane row needs, written apart from the planner's own rule.
  function automatic logic [NEED_W-1:0] need_of(input plane_e plane, input logic [SRC_Y_W-1:0] row);
    if (plane == PLANE_CHROMA) begin
      return (NEED_W'(row) << 1) + NEED_W'(2);
    end
    return NEED_W'(row) + NEED_W'(1);
  endfunction

  function automatic logic [SRC_Y_W-1:0] row_of(input plane_e plane,
                                                input logic [SRC_Y_W-1:0] luma_row,
                                                input logic [SRC_Y_W-1:0] chroma_row);
    return (plane == PLANE_CHROMA) ? chroma_row : luma_row;
  endfunction

  // ENVIRONMENT
  // Reset covers the first cycle only. The released-row count of each stream
  // never falls, which is one producer frame per stream, and drops stay free
  // inside it. Dispatch, configuration, frame record, mesh rows, retirement,
  // port readiness, lookup responses, takeover reports and freed ways are free.
  // The proof script cuts the footprint engine, the footprint store, the lookup
  // tracker, the cell constants and the engine's picks (walk candidate, switch,
  // footprint job, walk completion, credit, retry wake), so each takes any value
  // in any cycle. The one constraint kept on them is the footprint engine's job
  // contract: a result names a dispatched block whose slot holds the busy mark.
  logic                 first_r = 1'b1;
  logic [ROW_CNT_W-1:0] rows_prev_r    [NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      rows_prev_r[n] <= i_rst_n ? i_rows_avail[n] : '0;
    end
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    if (!first_r) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        assume (i_rows_avail[n] >= rows_prev_r[n]);
      end
    end
    if (u_planner.fp_done_valid) begin
      assume (u_planner.slot_valid_r[u_planner.fp_done_blk.stream][u_planner.fp_done_blk.seq[SLOT_W-1:0]]);
      assume (u_planner.u_jobs.fp_busy_r[u_planner.fp_done_blk.stream][u_planner.fp_done_blk.seq[SLOT_W-1:0]]);
    end
  end

  // PROPERTY
  // A lookup taken at the port names a luma row below the released count, or a
  // chroma row whose two luma rows are both released.
  logic [NEED_W-1:0] pf_need;
  logic [NEED_W-1:0] pf_avail;

  assign pf_need  = need_of(pf.tag.plane, pf.tag.row);
  assign pf_avail = NEED_W'(i_rows_avail[pf.stream]);

  always_comb begin
    if (i_rst_n) begin
      assert (!(pf_valid && i_pf_ready) || (pf_need <= pf_avail));
    end
  end

  // LEMMAS
  // These make the property provable by induction. The registered count trails
  // the input by one cycle, no slot is ready and busy at once, the engine never
  // loads and walks together, and every row held by the lookup pipeline is
  // released. The walk checks the row under its cursor in every step itself.
  if (LEMMAS) begin : g_lemmas
    logic [NEED_W-1:0] e1_need;
    logic [NEED_W-1:0] e2_need;
    logic [NEED_W-1:0] e3_need;

    assign e1_need = need_of(
        u_planner.u_lookup.e1_trk_r.cursor.plane,
        row_of(
            u_planner.u_lookup.e1_trk_r.cursor.plane,
            u_planner.u_lookup.e1_trk_r.cursor.luma_row,
            u_planner.u_lookup.e1_trk_r.cursor.chroma_row)
    );
    assign e2_need = need_of(
        u_planner.u_lookup.e2_trk_r.cursor.plane,
        row_of(
            u_planner.u_lookup.e2_trk_r.cursor.plane,
            u_planner.u_lookup.e2_trk_r.cursor.luma_row,
            u_planner.u_lookup.e2_trk_r.cursor.chroma_row)
    );
    assign e3_need = need_of(
        u_planner.u_lookup.e3_trk_r.cursor.plane,
        row_of(
            u_planner.u_lookup.e3_trk_r.cursor.plane,
            u_planner.u_lookup.e3_trk_r.cursor.luma_row,
            u_planner.u_lookup.e3_trk_r.cursor.chroma_row)
    );

    always_comb begin
      if (i_rst_n) begin
        for (int n = 0; n < NUM_STREAMS; n++) begin
          assert (u_planner.rows_avail_r[n] == rows_prev_r[n]);
          for (int s = 0; s < LOOKAHEAD; s++) begin
            assert (!(u_planner.fp_ready_r[n][s] && u_planner.u_jobs.fp_busy_r[n][s]));
          end
        end
        assert (!(u_planner.act_valid_r && u_planner.load_valid_r));
        assert (!u_planner.u_lookup.e1_valid_r
                || (e1_need <= NEED_W'(u_planner.rows_avail_r[u_planner.u_lookup.e1_trk_r.stream])));
        assert (!u_planner.u_lookup.e2_valid_r
                || (e2_need <= NEED_W'(u_planner.rows_avail_r[u_planner.u_lookup.e2_trk_r.stream])));
        assert (!u_planner.u_lookup.e3_valid_r
                || (e3_need <= NEED_W'(u_planner.rows_avail_r[u_planner.u_lookup.e3_trk_r.stream])));
      end
    end
  end

  // COVER
  // Lookups of the last released luma row and of a chroma row released by the
  // latest luma row show that the gate is reached and is tight.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (pf_valid && i_pf_ready && (pf.tag.plane == PLANE_LUMA) && (pf_need == pf_avail));
      cover (pf_valid && i_pf_ready && (pf.tag.plane == PLANE_CHROMA) && (pf_need == pf_avail));
    end
  end

endmodule
