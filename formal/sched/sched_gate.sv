// Producer sync gate at the scheduler, for the proof.
module sched_gate (
  input logic                                          i_clk,
  input logic                                          i_rst_n,
  input kv_pkg::trig_e                                i_active_trigger,
  input logic               [kv_pkg::ROW_CNT_W-1:0]    i_active_trig_rows,
  input logic                                          i_pending,
  input kv_pkg::trig_e                                i_pend_trigger,
  input logic               [kv_pkg::ROW_CNT_W-1:0]    i_pend_trig_rows,
  input logic               [kv_pkg::GEN_W-1:0]        i_pend_gen,
  input logic                                          i_abort,
  input logic               [kv_pkg::NUM_SOURCES-1:0]  i_sof,
  input logic               [kv_pkg::BUF_IDX_W*2-1:0]  i_sof_buf,
  input logic               [kv_pkg::ROW_CNT_W-1:0]    i_rows0,
  input logic               [kv_pkg::ROW_CNT_W-1:0]    i_rows1,
  input logic               [kv_pkg::SOURCE_W-1:0]     i_source,

  input logic               [kv_pkg::GEN_W-1:0]        i_src_gen,
  input logic                                          i_trigger,
  input logic                                          i_apply_grant,
  input logic                                          i_plan_take,
  input logic                                          i_walk_done,
  input logic               [kv_pkg::SEQ_W-1:0]        i_seq,
  input logic                                          i_row_wait,
  input logic               [kv_pkg::LOOKAHEAD-1:0]    i_fill_busy,
  input logic                                          i_busy,
  input logic                                          i_error,
  input logic                                          i_watch,
  input logic               [kv_pkg::STAMP_W-1:0]      i_stamp,
  input logic                                          i_vrow_done,
  input logic               [kv_pkg::VROW_W-1:0]       i_vrow,
  input logic                                          i_right_first
);

  import kv_pkg::*;
  import kv_sched_pkg::*;

  logic [SOURCE_W-1:0] source_r;
  logic [ STAMP_W-1:0] stamp         [NUM_SOURCES];

  // BANKS
  // One legal bank, with the source and trigger fields left free, keeps the
  // check's arithmetic constant. The frame selection depends on those fields only.
  stream_cfg_t active;
  stream_cfg_t pend_cfg;
  src_cfg_t    src_cfg;

  always_comb begin
    src_cfg            = '0;
    src_cfg.width      = SRC_X_W'(1024);
    src_cfg.height     = SRC_Y_W'(512);
    src_cfg.format     = FMT_NV12;
    active             = '0;
    active.enable      = 1'b1;
    active.out_w       = OUT_DIM_W'(256);
    active.out_h       = OUT_DIM_W'(256);
    active.crop_x      = 24'(32 * 256);
    active.crop_y      = 24'(32 * 256);
    active.scale_x     = 18'h10000;
    active.scale_y     = 18'h10000;
    active.weight      = 8'd1;
    active.way_mask    = 8'h03;
    active.mshr_quota  = 8'd8;
    active.rd_win_hi   = '1;
    active.wr_win_hi   = '1;
    active.dst_count   = 3'd2;
    active.dst_pitch   = PITCH_W'(512);
    active.source      = i_source;
    pend_cfg           = active;
    active.trigger     = i_active_trigger;
    active.trig_rows   = i_active_trig_rows;
    pend_cfg.trigger   = i_pend_trigger;
    pend_cfg.trig_rows = i_pend_trig_rows;
  end

  // SOURCES
  // Both sources run, and the stream reads the one that i_source names.
  logic                  sof           [NUM_SOURCES];
  logic [ ROW_CNT_W-1:0] rows          [NUM_SOURCES];
  logic                  src_event     [NUM_SOURCES];
  logic [ BUF_IDX_W-1:0] src_event_buf [NUM_SOURCES];
  logic [ ROW_CNT_W-1:0] src_event_rows[NUM_SOURCES];
  src_rec_t              src_writing   [NUM_SOURCES];
  src_rec_t              src_complete  [NUM_SOURCES];
  logic [FRAME_NO_W-1:0] src_count     [NUM_SOURCES];
  logic                  src_switch    [NUM_SOURCES];

  assign sof[0]  = i_sof[0];
  assign sof[1]  = i_sof[1];
  assign rows[0] = i_rows0;
  assign rows[1] = i_rows1;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    kv_sched_source u_source (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sof          (sof[s]),
      .i_sof_buf      (i_sof_buf[BUF_IDX_W*s+:BUF_IDX_W]),
      .i_sof_stamp    (stamp[s]),
      .i_rows_released(rows[s]),
      .i_src_cfg      (src_cfg),
      .i_src_gen      (i_src_gen),
      .o_switch       (src_switch[s]),
      .o_sof_event    (src_event[s]),
      .o_event_buf    (src_event_buf[s]),
      .o_event_rows   (src_event_rows[s]),
      .o_writing      (src_writing[s]),
      .o_complete     (src_complete[s]),
      .o_frame_count  (src_count[s])
    );
  end

  // LENS CHECK
  // The idle check stands in for the engine of kv_sched, with the other
  // streams never running.
  logic                  lens_run   [NUM_STREAMS];
  stream_cfg_t           lens_bank  [NUM_STREAMS];
  src_cfg_t              lens_src   [NUM_STREAMS];
  logic [  SOURCE_W-1:0] lens_source[NUM_STREAMS];
  logic                  lens_done  [NUM_STREAMS];
  logic                  lens_ok    [NUM_STREAMS];
  logic [LENS_EXT_W-1:0] lens_ex    [NUM_STREAMS];
  logic [LENS_EXT_W-1:0] lens_ey    [NUM_STREAMS];
  logic [      FP_W-1:0] lens_fp    [NUM_STREAMS];

  for (genvar n = 1; n < NUM_STREAMS; n++) begin : g_idle
    assign lens_run[n]    = 1'b0;
    assign lens_bank[n]   = '0;
    assign lens_src[n]    = '0;
    assign lens_source[n] = '0;
  end

  kv_sched_lens u_lens (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_run      (lens_run),
    .i_bank     (lens_bank),
    .i_src      (lens_src),
    .i_source   (lens_source),
    .i_slot     ('0),
    .o_rd_valid (),
    .o_rd       (),
    .i_rd_data  ('0),
    .o_done     (lens_done),
    .o_ok       (lens_ok),
    .o_ex       (lens_ex),
    .o_ey       (lens_ey),
    .o_footprint(lens_fp)
  );

  // STREAM
  frame_t               frame;
  logic [ROW_CNT_W-1:0] rows_avail;
  logic                 activate;
  stream_event_t        stream_event;
  stream_state_e        state;
  logic                 apply_request;
  logic                 refuse_request;
  logic [CACHE_WAYS-1:0] held_ways;
  logic [MSHR_CNT_W-1:0] held_reserve;
  logic                 frame_start;
  logic                 invalidate;
  logic                 drop;
  logic                 drop_now;
  logic [SEQ_W-1:0]     retired_seq;
  logic [VROW_W-1:0]    mesh_free;
  logic                 plan_request;
  block_t               plan_block;
  logic                 head_ready;
  block_t               head_block;

  kv_sched_frame #(
    .STREAM(0)
  ) u_frame (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_active         (active),
    .i_pending        (i_pending),
    .i_pend_cfg       (pend_cfg),
    .i_pend_src       (src_cfg),
    .i_pend_gen       (i_pend_gen),
    .o_activate       (activate),
    .o_activate_src   (),
    .o_activate_gen   (),
    .i_abort          (i_abort),
    .o_event          (stream_event),
    .o_state          (state),
    .i_src_event      (src_event),
    .i_src_event_buf  (src_event_buf),
    .i_src_event_rows (src_event_rows),
    .i_src_writing    (src_writing),
    .i_src_complete   (src_complete),
    .i_src_count      (src_count),
    .i_trigger_event  (i_trigger),
    .i_trigger_stamp  (i_stamp),
    .i_sof            (sof),
    .i_rows_released  (rows),
    .i_others_ways    ('0),
    .i_others_reserve ('0),
    .i_others_way_claim('0),
    .i_others_claim   ('0),
    .i_others_load    ('0),
    .o_apply_request  (apply_request),
    .i_apply_grant    (i_apply_grant && apply_request),
    .o_refuse_request (refuse_request),
    .i_refuse_grant   (refuse_request),
    .o_held_ways      (held_ways),
    .o_held_reserve   (held_reserve),
    .o_way_claim      (),
    .o_claim          (),
    .o_frame          (frame),
    .o_frame_start    (frame_start),
    .o_invalidate     (invalidate),
    .o_drop           (drop),
    .o_drop_now       (drop_now),
    .o_retired_seq    (retired_seq),
    .o_mesh_free      (mesh_free),
    .o_rows_avail     (rows_avail),
    .i_vrow_done      (i_vrow_done),
    .i_vrow           (i_vrow),
    .i_right_first    (i_right_first),
    .o_plan_request   (plan_request),
    .o_plan_block     (plan_block),
    .i_plan_take      (i_plan_take && plan_request),
    .i_walk_done      (i_walk_done),
    .i_walk_done_seq  (i_seq),
    .i_row_wait       (i_row_wait),
    .i_fill_busy      (i_fill_busy),
    .i_mshr_busy      (i_busy),
    .i_ex_miss        (i_error),
    .i_fp_err         (i_error),
    .o_head_ready     (head_ready),
    .o_head_block     (head_block),
    .o_head_filling   (),
    .i_issue_take     (1'b0),
    .i_read_done      (1'b0),
    .i_read_done_seq  (i_seq),
    .i_blk_written    (1'b0),
    .i_blk_written_seq(i_seq),
    .i_rd_err_valid   (1'b0),
    .i_rd_err_code    (ERR_NONE),
    .i_rd_busy        (i_busy),
    .i_wr_err_valid   (1'b0),
    .i_wr_err_code    (ERR_NONE),
    .i_wr_busy        (1'b0),
    .o_exec_beats     (),
    .o_lens_run       (lens_run[0]),
    .o_lens_bank      (lens_bank[0]),
    .o_lens_src       (lens_src[0]),
    .o_lens_source    (lens_source[0]),
    .i_lens_done      (lens_done[0]),
    .i_lens_ok        (lens_ok[0]),
    .i_lens_ex        (lens_ex[0]),
    .i_lens_ey        (lens_ey[0]),
    .i_lens_fp        (lens_fp[0]),
    .o_lens_hold      ()
  );

  // PRODUCER MODEL
  // One frame of the source read, chosen freely by i_watch at its SOF, carries
  // stamp 1 and every other frame of either source any other stamp. The choice
  // is free, so the gate is shown for every frame, and no count of frames can
  // wrap.
  localparam logic [STAMP_W-1:0] WATCH_STAMP = STAMP_W'(1);

  logic                 first_r = 1'b1;
  logic [ROW_CNT_W-1:0] rows_r          [NUM_SOURCES];
  logic                 watch_sof;
  logic                 watch_done_r;
  logic                 watch_writing_r;

  assign watch_sof = sof[i_source] && i_watch && !watch_done_r;

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      stamp[s] = (watch_sof && (s == int'(i_source))) ? WATCH_STAMP : i_stamp;
    end
  end

  always_ff @(posedge i_clk) begin
    first_r  <= 1'b0;
    source_r <= i_source;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      rows_r[s] <= rows[s];
    end
    if (!i_rst_n) begin
      watch_done_r    <= 1'b0;
      watch_writing_r <= 1'b0;
    end else if (sof[i_source]) begin
      watch_done_r    <= watch_done_r || i_watch;
      watch_writing_r <= watch_sof;
    end
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    assume (i_stamp != WATCH_STAMP);
    if (!first_r) begin
      assume (i_source == source_r);
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (sof[s]) begin
        assume (rows[s] == '0);
      end else if (!first_r) begin
        assume (rows[s] >= rows_r[s]);
      end
    end
  end

  // PROPERTY
  // While the chosen frame is still being written and the stream reads it, the
  // stream never reports more rows than the producer has released.
  logic reading_watched;

  assign reading_watched = frame.running && (frame.sof_stamp == WATCH_STAMP);

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!(reading_watched && watch_writing_r && !sof[i_source])
              || (rows_avail <= rows[i_source]));
    end
  end

  // A frame that begins while its source frame is still being written shows the
  // proof reaches the case it is about.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (reading_watched && watch_writing_r && (rows_avail != '0) && (i_source == 1'b1));
    end
  end

endmodule
