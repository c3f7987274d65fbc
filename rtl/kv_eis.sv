// Kingsville-EIS top level: four-stream stabilization and reprojection engine.
module kv_eis
  import kv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // IMU stream
    input  logic                  i_imu_tvalid,
    output logic                  o_imu_tready,
    input  logic [IMU_DATA_W-1:0] i_imu_tdata,
    input  logic [   STAMP_W-1:0] i_timebase,

    // ISP producers
    input logic [NUM_SOURCES-1:0]                i_sof,
    input logic [NUM_SOURCES-1:0][BUF_IDX_W-1:0] i_sof_buf,
    input logic [NUM_SOURCES-1:0][  STAMP_W-1:0] i_sof_stamp,
    input logic [NUM_SOURCES-1:0][ROW_CNT_W-1:0] i_rows_released,

    // display triggers
    input logic [NUM_STREAMS-1:0] i_trigger,

    // AXI4 manager, write address
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [  ADDR_W-1:0] o_axi_awaddr,
    output logic [         7:0] o_axi_awlen,
    output logic [         2:0] o_axi_awsize,
    output logic [         1:0] o_axi_awburst,
    output logic [         3:0] o_axi_awcache,
    output logic [         2:0] o_axi_awprot,
    output logic [         3:0] o_axi_awqos,
    output logic                o_axi_awvalid,
    input  logic                i_axi_awready,

    // write data
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,

    // write response
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,

    // read address
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [  ADDR_W-1:0] o_axi_araddr,
    output logic [         7:0] o_axi_arlen,
    output logic [         2:0] o_axi_arsize,
    output logic [         1:0] o_axi_arburst,
    output logic [         3:0] o_axi_arcache,
    output logic [         2:0] o_axi_arprot,
    output logic [         3:0] o_axi_arqos,
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,

    // read data
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    // display side
    output logic [NUM_STREAMS-1:0][ROW_CNT_W-1:0] o_written_rows,
    output logic [NUM_STREAMS-1:0][BUF_IDX_W-1:0] o_written_buf,
    output logic                                  o_irq
);

  // RESET
  localparam int RUN_WRITTEN = 8;  // first port enable of the per-stream display outputs
  localparam int RUN_COPIES = RUN_WRITTEN + NUM_STREAMS;

  logic                  rst_n;
  logic [RUN_COPIES-1:0] run;

  kv_reset_sync #(
      .RUN_COPIES(RUN_COPIES)
  ) u_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n),
      .o_run  (run)
  );

  // PORT GATING
  // Handshake outputs close at the first edge that samples reset, one edge
  // before the units themselves reset.
  logic                                  pready;
  logic                                  imu_tready;
  logic                                  axi_awvalid;
  logic                                  axi_wvalid;
  logic                                  axi_bready;
  logic                                  axi_arvalid;
  logic                                  axi_rready;
  logic                                  irq;
  logic [NUM_STREAMS-1:0][ROW_CNT_W-1:0] written_rows;
  logic [NUM_STREAMS-1:0][BUF_IDX_W-1:0] written_buf;

  assign o_pready      = pready && run[0];
  assign o_imu_tready  = imu_tready && run[1];
  assign o_axi_awvalid = axi_awvalid && run[2];
  assign o_axi_wvalid  = axi_wvalid && run[3];
  assign o_axi_bready  = axi_bready && run[4];
  assign o_axi_arvalid = axi_arvalid && run[5];
  assign o_axi_rready  = axi_rready && run[6];
  assign o_irq         = irq && run[7];

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_written
    assign o_written_rows[n] = run[RUN_WRITTEN+n] ? written_rows[n] : '0;
    assign o_written_buf[n]  = run[RUN_WRITTEN+n] ? written_buf[n] : '0;
  end

  // CONFIGURATION
  imu_cfg_t                      imu_cfg;
  stream_cfg_t                   stream_cfg        [NUM_STREAMS];
  logic                          stream_pending    [NUM_STREAMS];
  stream_cfg_t                   stream_pend_cfg   [NUM_STREAMS];
  src_cfg_t                      stream_pend_src   [NUM_STREAMS];
  logic          [    GEN_W-1:0] stream_pend_gen   [NUM_STREAMS];
  logic                          stream_activate   [NUM_STREAMS];
  logic          [ SOURCE_W-1:0] stream_activate_src[NUM_STREAMS];
  logic          [    GEN_W-1:0] stream_activate_gen[NUM_STREAMS];
  logic                          src_pending       [NUM_SOURCES];
  src_cfg_t                      src_pend_cfg      [NUM_SOURCES];
  logic                          src_switch        [NUM_SOURCES];
  src_cfg_t                      src_cfg           [NUM_SOURCES];
  logic          [    GEN_W-1:0] src_gen           [NUM_SOURCES];
  logic                          lens_wr_valid;
  lens_wr_t                      lens_wr;
  logic          [LENS_BANKS-1:0] lens_held        [NUM_SOURCES];
  logic                          lens_chk_valid;
  lens_rd_t                      lens_chk;
  lens_word_t                    lens_chk_data;
  logic                          abort             [NUM_STREAMS];
  stream_event_t                 stream_event      [NUM_STREAMS];
  stream_state_e                 stream_state      [NUM_STREAMS];

  // FRAMES AND ORIENTATION
  frame_t                        frame             [NUM_STREAMS];
  logic                          frame_start       [NUM_STREAMS];
  logic                          stream_drop       [NUM_STREAMS];
  logic                          imu_sample_valid;
  imu_sample_t                   imu_sample;
  logic                          gap_event;
  logic                          query_early;
  logic                          query_late;
  logic                          clamp_event       [NUM_STREAMS];
  logic          [  STAMP_W-1:0] newest_stamp      [NUM_SOURCES];
  logic                          orient_q_valid    [ NUM_QPORTS];
  logic                          orient_q_ready    [ NUM_QPORTS];
  orient_req_t                   orient_q_req      [ NUM_QPORTS];
  logic                          orient_r_valid    [ NUM_QPORTS];
  orient_rsp_t                   orient_r_rsp      [ NUM_QPORTS];
  logic                          fo_valid;
  logic                          fo_ready;
  frame_orient_t                 fo;

  // MESH
  logic                          mesh_wr_valid;
  mesh_wr_t                      mesh_wr;
  logic          [   VROW_W-1:0] mesh_rows         [NUM_STREAMS];
  logic          [   VROW_W-1:0] mesh_free         [NUM_STREAMS];
  logic                          coord_mrd_valid;
  logic          [ STREAM_W-1:0] coord_mrd_stream;
  logic          [   VCOL_W-1:0] coord_mrd_col;
  vertex_t                       coord_mrd_data    [  MESH_RING];
  logic                          plan_mrd_valid;
  logic          [ STREAM_W-1:0] plan_mrd_stream;
  logic          [   VCOL_W-1:0] plan_mrd_col;
  vertex_t                       plan_mrd_data     [  MESH_RING];

  // PLANNING AND CACHE
  logic                          plan_valid;
  logic                          plan_ready;
  block_t                        plan_blk;
  logic                          walk_done_valid;
  block_t                        walk_done;
  logic          [ROW_CNT_W-1:0] rows_avail        [NUM_STREAMS];
  logic                          row_wait          [NUM_STREAMS];
  logic                          pf_valid;
  logic                          pf_ready;
  pf_req_t                       pf_req;
  logic                          pf_rsp_valid;
  pf_rsp_t                       pf_rsp;
  logic                          pf_lost_valid;
  logic          [ STREAM_W-1:0] pf_lost_stream;
  logic          [LOOKAHEAD-1:0] pf_lost_slots;
  logic                          pf_freed          [NUM_STREAMS];
  logic                          invalidate        [NUM_STREAMS];
  logic          [    SEQ_W-1:0] retired_seq       [NUM_STREAMS];
  logic          [LOOKAHEAD-1:0] fill_busy         [NUM_STREAMS];
  logic                          mshr_busy         [NUM_STREAMS];
  logic                          ex_miss           [NUM_STREAMS];
  logic                          rrq_valid;
  logic                          rrq_ready;
  rd_req_t                       rrq;
  logic                          fill_valid;
  logic                          fill_ready;
  rd_fill_t                      fill;
  logic                          rd_err_valid      [NUM_STREAMS];
  err_e                          rd_err_code       [NUM_STREAMS];
  logic                          rd_busy           [NUM_STREAMS];

  // EXECUTE
  logic                          exec_valid;
  logic                          exec_ready;
  block_t                        exec_blk;
  logic                          beat_valid;
  logic                          beat_ready;
  coord_beat_t                   beat;
  logic                          ex_valid          [   EX_LANES];
  logic                          ex_ready          [   EX_LANES];
  ex_req_t                       ex_req            [   EX_LANES];
  logic                          ex_rsp_valid      [   EX_LANES];
  ex_rsp_t                       ex_rsp            [   EX_LANES];
  logic                          pix_valid;
  logic                          pix_ready;
  pix_beat_t                     pix;
  logic                          read_done_valid;
  block_t                        read_done;
  logic                          blk_written_valid;
  block_t                        blk_written;
  logic                          wr_err_valid      [NUM_STREAMS];
  err_e                          wr_err_code       [NUM_STREAMS];
  logic                          wr_busy           [NUM_STREAMS];

  // REGISTERS
  kv_regs u_regs (
      .i_clk                (i_clk),
      .i_rst_n              (rst_n),
      .i_psel               (i_psel),
      .i_penable            (i_penable),
      .i_pwrite             (i_pwrite),
      .i_paddr              (i_paddr),
      .i_pwdata             (i_pwdata),
      .i_pstrb              (i_pstrb),
      .i_pprot              (i_pprot),
      .o_prdata             (o_prdata),
      .o_pready             (pready),
      .o_pslverr            (o_pslverr),
      .o_imu_cfg            (imu_cfg),
      .o_stream_cfg         (stream_cfg),
      .o_stream_pending     (stream_pending),
      .o_stream_pend_cfg    (stream_pend_cfg),
      .o_stream_pend_src    (stream_pend_src),
      .o_stream_pend_gen    (stream_pend_gen),
      .i_stream_activate    (stream_activate),
      .i_stream_activate_src(stream_activate_src),
      .i_stream_activate_gen(stream_activate_gen),
      .o_src_pending        (src_pending),
      .o_src_pend_cfg       (src_pend_cfg),
      .i_src_switch         (src_switch),
      .o_src_cfg            (src_cfg),
      .o_src_gen            (src_gen),
      .o_lens_wr_valid      (lens_wr_valid),
      .o_lens_wr            (lens_wr),
      .i_lens_held          (lens_held),
      .o_abort              (abort),
      .i_stream_event       (stream_event),
      .i_stream_state       (stream_state),
      .i_gap_event          (gap_event),
      .i_query_early        (query_early),
      .i_query_late         (query_late),
      .i_clamp_event        (clamp_event),
      .o_irq                (irq)
  );

  // ORIENTATION PATH
  kv_imu_ingress u_imu_ingress (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_tvalid      (i_imu_tvalid),
      .o_tready      (imu_tready),
      .i_tdata       (i_imu_tdata),
      .i_timebase    (i_timebase),
      .i_imu_cfg     (imu_cfg),
      .o_sample_valid(imu_sample_valid),
      .o_sample      (imu_sample),
      .o_gap_event   (gap_event)
  );

  kv_orient u_orient (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_imu_cfg     (imu_cfg),
      .i_sample_valid(imu_sample_valid),
      .i_sample      (imu_sample),
      .i_q_valid     (orient_q_valid),
      .o_q_ready     (orient_q_ready),
      .i_q_req       (orient_q_req),
      .o_r_valid     (orient_r_valid),
      .o_r_rsp       (orient_r_rsp),
      .o_newest_stamp(newest_stamp),
      .o_query_early (query_early),
      .o_query_late  (query_late)
  );

  kv_smoother u_smoother (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_imu_cfg     (imu_cfg),
      .i_stream_cfg  (stream_cfg),
      .i_frame       (frame),
      .i_frame_start (frame_start),
      .i_stream_drop (stream_drop),
      .i_newest_stamp(newest_stamp),
      .o_q_valid     (orient_q_valid[0]),
      .i_q_ready     (orient_q_ready[0]),
      .o_q_req       (orient_q_req[0]),
      .i_r_valid     (orient_r_valid[0]),
      .i_r_rsp       (orient_r_rsp[0]),
      .o_fo_valid    (fo_valid),
      .i_fo_ready    (fo_ready),
      .o_fo          (fo),
      .o_clamp_event (clamp_event)
  );

  // MESH
  kv_mesh u_mesh (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_imu_cfg      (imu_cfg),
      .i_stream_cfg   (stream_cfg),
      .i_frame        (frame),
      .i_frame_start  (frame_start),
      .i_stream_drop  (stream_drop),
      .i_newest_stamp (newest_stamp),
      .i_fo_valid     (fo_valid),
      .o_fo_ready     (fo_ready),
      .i_fo           (fo),
      .o_q_valid      (orient_q_valid[1]),
      .i_q_ready      (orient_q_ready[1]),
      .o_q_req        (orient_q_req[1]),
      .i_r_valid      (orient_r_valid[1]),
      .i_r_rsp        (orient_r_rsp[1]),
      .o_mesh_wr_valid(mesh_wr_valid),
      .o_mesh_wr      (mesh_wr),
      .o_mesh_rows    (mesh_rows),
      .i_mesh_free    (mesh_free),
      .i_rows_avail   (rows_avail),
      .i_rda_valid    (coord_mrd_valid),
      .i_rda_stream   (coord_mrd_stream),
      .i_rda_col      (coord_mrd_col),
      .o_rda_data     (coord_mrd_data),
      .i_rdb_valid    (plan_mrd_valid),
      .i_rdb_stream   (plan_mrd_stream),
      .i_rdb_col      (plan_mrd_col),
      .o_rdb_data     (plan_mrd_data),
      .i_lens_wr_valid (lens_wr_valid),
      .i_lens_wr       (lens_wr),
      .i_lens_chk_valid(lens_chk_valid),
      .i_lens_chk      (lens_chk),
      .o_lens_chk_data (lens_chk_data)
  );

  // SCHEDULER
  logic [NUM_STREAMS-1:0][MSHR_CNT_W-1:0] reserve_held;
  logic                                   fp_err_valid;
  logic [   STREAM_W-1:0]                 fp_err_stream;

  kv_sched u_sched (
      .i_clk                (i_clk),
      .i_rst_n              (rst_n),
      .i_stream_cfg         (stream_cfg),
      .i_stream_pending     (stream_pending),
      .i_stream_pend_cfg    (stream_pend_cfg),
      .i_stream_pend_src    (stream_pend_src),
      .i_stream_pend_gen    (stream_pend_gen),
      .o_stream_activate    (stream_activate),
      .o_stream_activate_src(stream_activate_src),
      .o_stream_activate_gen(stream_activate_gen),
      .i_src_pending        (src_pending),
      .i_src_pend_cfg       (src_pend_cfg),
      .o_src_switch         (src_switch),
      .i_src_cfg            (src_cfg),
      .i_src_gen            (src_gen),
      .o_lens_held          (lens_held),
      .i_abort              (abort),
      .o_stream_event       (stream_event),
      .o_stream_state       (stream_state),
      .o_lens_chk_valid     (lens_chk_valid),
      .o_lens_chk           (lens_chk),
      .i_lens_chk_data      (lens_chk_data),
      .i_sof                (i_sof),
      .i_sof_buf            (i_sof_buf),
      .i_sof_stamp          (i_sof_stamp),
      .i_rows_released      (i_rows_released),
      .i_trigger            (i_trigger),
      .o_reserve_held       (reserve_held),
      .o_frame              (frame),
      .o_frame_start        (frame_start),
      .o_stream_drop        (stream_drop),
      .o_mesh_free          (mesh_free),
      .i_mesh_wr_valid      (mesh_wr_valid),
      .i_mesh_wr            (mesh_wr),
      .o_plan_valid         (plan_valid),
      .i_plan_ready         (plan_ready),
      .o_plan               (plan_blk),
      .i_walk_done_valid    (walk_done_valid),
      .i_walk_done          (walk_done),
      .o_rows_avail         (rows_avail),
      .i_row_wait           (row_wait),
      .i_fp_err_valid       (fp_err_valid),
      .i_fp_err_stream      (fp_err_stream),
      .o_invalidate         (invalidate),
      .o_retired_seq        (retired_seq),
      .i_fill_busy          (fill_busy),
      .i_mshr_busy          (mshr_busy),
      .i_ex_miss            (ex_miss),
      .o_exec_valid         (exec_valid),
      .i_exec_ready         (exec_ready),
      .o_exec               (exec_blk),
      .i_read_done_valid    (read_done_valid),
      .i_read_done          (read_done),
      .i_blk_written_valid  (blk_written_valid),
      .i_blk_written        (blk_written),
      .i_rd_err_valid       (rd_err_valid),
      .i_rd_err_code        (rd_err_code),
      .i_rd_busy            (rd_busy),
      .i_wr_err_valid       (wr_err_valid),
      .i_wr_err_code        (wr_err_code),
      .i_wr_busy            (wr_busy)
  );

  // PLANNER
  kv_planner u_planner (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_stream_cfg     (stream_cfg),
      .i_frame          (frame),
      .i_stream_drop    (stream_drop),
      .i_plan_valid     (plan_valid),
      .o_plan_ready     (plan_ready),
      .i_plan           (plan_blk),
      .o_walk_done_valid(walk_done_valid),
      .o_walk_done      (walk_done),
      .i_rows_avail     (rows_avail),
      .o_row_wait       (row_wait),
      .i_retired_seq    (retired_seq),
      .i_mesh_rows      (mesh_rows),
      .o_mrd_valid      (plan_mrd_valid),
      .o_mrd_stream     (plan_mrd_stream),
      .o_mrd_col        (plan_mrd_col),
      .i_mrd_data       (plan_mrd_data),
      .o_pf_valid       (pf_valid),
      .i_pf_ready       (pf_ready),
      .o_pf             (pf_req),
      .i_pf_rsp_valid   (pf_rsp_valid),
      .i_pf_rsp         (pf_rsp),
      .i_pf_lost_valid  (pf_lost_valid),
      .i_pf_lost_stream (pf_lost_stream),
      .i_pf_lost_slots  (pf_lost_slots),
      .i_pf_freed       (pf_freed),
      .o_fp_err_valid   (fp_err_valid),
      .o_fp_err_stream  (fp_err_stream)
  );

  // TILE CACHE AND READ MASTER
  kv_cache u_cache (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_stream_cfg  (stream_cfg),
      .i_frame       (frame),
      .i_invalidate  (invalidate),
      .i_retired_seq (retired_seq),
      .i_reserve_held(reserve_held),
      .i_pf_valid    (pf_valid),
      .o_pf_ready    (pf_ready),
      .i_pf          (pf_req),
      .o_pf_rsp_valid  (pf_rsp_valid),
      .o_pf_rsp        (pf_rsp),
      .o_pf_lost_valid (pf_lost_valid),
      .o_pf_lost_stream(pf_lost_stream),
      .o_pf_lost_slots (pf_lost_slots),
      .o_pf_freed      (pf_freed),
      .i_ex_valid    (ex_valid),
      .o_ex_ready    (ex_ready),
      .i_ex_req      (ex_req),
      .o_ex_rsp_valid(ex_rsp_valid),
      .o_ex_rsp      (ex_rsp),
      .o_fill_busy   (fill_busy),
      .o_mshr_busy   (mshr_busy),
      .o_ex_miss     (ex_miss),
      .o_rrq_valid   (rrq_valid),
      .i_rrq_ready   (rrq_ready),
      .o_rrq         (rrq),
      .i_fill_valid  (fill_valid),
      .o_fill_ready  (fill_ready),
      .i_fill        (fill)
  );

  kv_axi_rd u_axi_rd (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_stream_cfg  (stream_cfg),
      .i_sof         (i_sof),
      .i_sof_buf     (i_sof_buf),
      .i_frame       (frame),
      .i_frame_start (frame_start),
      .i_rows_avail  (rows_avail),
      .i_rrq_valid   (rrq_valid),
      .o_rrq_ready   (rrq_ready),
      .i_rrq         (rrq),
      .o_fill_valid  (fill_valid),
      .i_fill_ready  (fill_ready),
      .o_fill        (fill),
      .o_rd_err_valid(rd_err_valid),
      .o_rd_err_code (rd_err_code),
      .o_rd_busy     (rd_busy),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .o_axi_arcache (o_axi_arcache),
      .o_axi_arprot  (o_axi_arprot),
      .o_axi_arqos   (o_axi_arqos),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (axi_rready)
  );

  // EXECUTE PATH
  kv_coord u_coord (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_stream_cfg (stream_cfg),
      .i_stream_drop(stream_drop),
      .i_blk_valid  (exec_valid),
      .o_blk_ready  (exec_ready),
      .i_blk        (exec_blk),
      .o_mrd_valid  (coord_mrd_valid),
      .o_mrd_stream (coord_mrd_stream),
      .o_mrd_col    (coord_mrd_col),
      .i_mrd_data   (coord_mrd_data),
      .o_beat_valid (beat_valid),
      .i_beat_ready (beat_ready),
      .o_beat       (beat)
  );

  kv_resampler u_resampler (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_stream_cfg     (stream_cfg),
      .i_frame          (frame),
      .i_stream_drop    (stream_drop),
      .i_beat_valid     (beat_valid),
      .o_beat_ready     (beat_ready),
      .i_beat           (beat),
      .o_ex_valid       (ex_valid),
      .i_ex_ready       (ex_ready),
      .o_ex_req         (ex_req),
      .i_ex_rsp_valid   (ex_rsp_valid),
      .i_ex_rsp         (ex_rsp),
      .o_pix_valid      (pix_valid),
      .i_pix_ready      (pix_ready),
      .o_pix            (pix),
      .o_read_done_valid(read_done_valid),
      .o_read_done      (read_done)
  );

  kv_writer u_writer (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_stream_cfg       (stream_cfg),
      .i_frame            (frame),
      .i_frame_start      (frame_start),
      .i_stream_drop      (stream_drop),
      .i_pix_valid        (pix_valid),
      .o_pix_ready        (pix_ready),
      .i_pix              (pix),
      .o_blk_written_valid(blk_written_valid),
      .o_blk_written      (blk_written),
      .o_wr_err_valid     (wr_err_valid),
      .o_wr_err_code      (wr_err_code),
      .o_wr_busy          (wr_busy),
      .o_written_rows     (written_rows),
      .o_written_buf      (written_buf),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_awcache      (o_axi_awcache),
      .o_axi_awprot       (o_axi_awprot),
      .o_axi_awqos        (o_axi_awqos),
      .o_axi_awvalid      (axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .o_axi_wvalid       (axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (i_axi_bresp),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (axi_bready)
  );

endmodule
