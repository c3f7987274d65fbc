// Window loader: taps of each beat, window buffer tags and line lookups on the cache lanes.
module kv_rs_loader
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input stream_cfg_t i_stream_cfg [NUM_STREAMS],
    input frame_t      i_frame      [NUM_STREAMS],
    input logic        i_stream_drop[NUM_STREAMS],

    // coordinate beats
    input  logic        i_beat_valid,
    output logic        o_beat_ready,
    input  coord_beat_t i_beat,

    // cache lanes
    output logic    o_ex_valid    [EX_LANES],
    input  logic    i_ex_ready    [EX_LANES],
    output ex_req_t o_ex_req      [EX_LANES],
    input  logic    i_ex_rsp_valid[EX_LANES],
    input  ex_rsp_t i_ex_rsp      [EX_LANES],

    // loaded beats
    output logic     o_rec_valid,
    input  logic     i_rec_ready,
    output rs_beat_t o_rec,

    // filter side
    input  logic                         i_issue,
    output logic [WIN_ROWS*WIN_COLS-1:0] o_slot_valid[          2],
    output logic [          EPOCH_W-1:0] o_epoch     [NUM_STREAMS]
);

  localparam int SLOTS = WIN_ROWS * WIN_COLS;
  localparam int CAND = 8;  // lookups a lane can take from one beat

  typedef struct packed {
    logic [TAPS-1:0][TAP_X_W-1:0] x;
    logic [TAPS-1:0][TAP_Y_W-1:0] y;
    logic [PHASE_W-1:0]           phase_x;
    logic [PHASE_W-1:0]           phase_y;
  } taps_t;

  typedef struct packed {
    beat_info_t              info;
    logic [EPOCH_W-1:0]      epoch;
    logic [SEQ_W-1:0]        frame_id;
    logic [SOURCE_W-1:0]     source;
    logic [BUF_IDX_W-1:0]    buffer;
    fmt_e                    format;
    interp_e                 interp;
    taps_t [PIX_PER_CLK-1:0] luma;
    taps_t                   chroma;
  } tap_beat_t;

  // line range of one plane for the lookup stage
  typedef struct packed {
    logic [LINE_ROW_W-1:0] row;
    logic [LINE_COL_W-1:0] col;
  } line_base_t;

  typedef struct packed {
    rs_beat_t             rec;
    logic [SEQ_W-1:0]     frame_id;
    logic [SOURCE_W-1:0]  source;
    logic [BUF_IDX_W-1:0] buffer;
    line_base_t           luma_base;
    line_base_t           chroma_base;
  } look_beat_t;

  // TAP ORIGINS AND EDGE CLAMP
  function automatic taps_t plane_taps(input vertex_t coord, input logic [SRC_X_W-1:0] width,
                                       input logic [SRC_Y_W-1:0] height, input interp_e interp);
    taps_t taps;
    logic signed [COORD_W:0] px;
    logic signed [COORD_W:0] py;
    logic signed [16:0] ox;
    logic signed [16:0] oy;
    logic signed [16:0] tx;
    logic signed [16:0] ty;
    logic signed [16:0] last_x;
    logic signed [16:0] last_y;
    px = ($signed({coord.x[COORD_W-1], coord.x}) + 25'sd2) >>> 2;
    py = ($signed({coord.y[COORD_W-1], coord.y}) + 25'sd2) >>> 2;
    ox = $signed(17'(px >>> PHASE_W));
    oy = $signed(17'(py >>> PHASE_W));
    last_x = 17'(width) - 17'sd1;
    last_y = 17'(height) - 17'sd1;
    taps.phase_x = px[PHASE_W-1:0];
    taps.phase_y = py[PHASE_W-1:0];
    for (int k = 0; k < TAPS; k++) begin
      // Bilinear reads taps i0, i0, i0+1, i0+1 so that no line outside its reach is looked up.
      if (interp == INTERP_BICUBIC) begin
        tx = ox + $signed(17'(k - 1));
        ty = oy + $signed(17'(k - 1));
      end else begin
        tx = ox + $signed(17'(k / 2));
        ty = oy + $signed(17'(k / 2));
      end
      if (tx < 0) begin
        tx = '0;
      end else if (tx > last_x) begin
        tx = last_x;
      end
      if (ty < 0) begin
        ty = '0;
      end else if (ty > last_y) begin
        ty = last_y;
      end
      taps.x[k] = TAP_X_W'(tx);
      taps.y[k] = TAP_Y_W'(ty);
    end
    return taps;
  endfunction

  tap_beat_t                 tap_r;
  logic                      tap_valid_r;
  logic                      tap_load;
  logic                      tap_free;
  logic        [EPOCH_W-1:0] epoch_r     [NUM_STREAMS];
  // verilator lint_off UNUSEDSIGNAL
  // Only a few fields of the configuration and frame records matter here.
  stream_cfg_t               beat_cfg;
  frame_t                    beat_frame;
  stream_cfg_t               cfg_r       [NUM_STREAMS];
  frame_t                    frame_r     [NUM_STREAMS];
  // verilator lint_on UNUSEDSIGNAL
  tap_beat_t                 tap_nxt;

  // INPUT QUEUE
  // The beat is registered before the tap decode, and the queue's ready is a count compare. Each
  // beat keeps the drop epoch of its stream from the cycle it is accepted.
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    coord_beat_t        beat;
  } in_beat_t;

  localparam int IN_CNT_W = $clog2(IN_DEPTH + 1);

  in_beat_t                in_head;
  logic                    in_valid;
  logic                    in_ready;
  logic                    run_r;  // out of reset, so that no beat is taken in reset
  // verilator lint_off UNUSEDSIGNAL
  logic     [IN_CNT_W-1:0] in_count;  // not needed, the ready comes from the queue
  // verilator lint_on UNUSEDSIGNAL

  kv_fifo #(
      .WIDTH($bits(in_beat_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_beat_valid && run_r),
      .o_push_ready(in_ready),
      .i_push_data ({epoch_r[i_beat.stream], i_beat}),
      .o_pop_valid (in_valid),
      .i_pop_ready (tap_free),
      .o_pop_data  (in_head),
      .o_count     (in_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // The tap decode reads registered copies of the settings. They change only at a frame start,
  // long before the frame's first beat.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      cfg_r[n]   <= i_stream_cfg[n];
      frame_r[n] <= i_frame[n];
    end
  end

  assign o_beat_ready = in_ready && run_r;
  assign beat_cfg     = cfg_r[in_head.beat.stream];
  assign beat_frame   = frame_r[in_head.beat.stream];

  always_comb begin
    tap_nxt.info.stream     = in_head.beat.stream;
    tap_nxt.info.seq        = in_head.beat.seq;
    tap_nxt.info.bx         = in_head.beat.bx;
    tap_nxt.info.by         = in_head.beat.by;
    tap_nxt.info.row        = in_head.beat.row;
    tap_nxt.info.quad       = in_head.beat.quad;
    tap_nxt.info.crow       = in_head.beat.crow;
    tap_nxt.info.ccol       = in_head.beat.ccol;
    tap_nxt.info.row_last   = in_head.beat.row_last;
    tap_nxt.info.crow_last  = in_head.beat.crow_last;
    tap_nxt.info.block_last = in_head.beat.block_last;
    tap_nxt.epoch           = in_head.epoch;
    tap_nxt.frame_id        = beat_frame.frame_id;
    tap_nxt.source          = beat_cfg.source;
    tap_nxt.buffer          = beat_frame.src_buf;
    tap_nxt.format          = beat_frame.src.format;
    tap_nxt.interp          = beat_cfg.interp;
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      tap_nxt.luma[k] = plane_taps(in_head.beat.luma[k], beat_frame.src.width,
                                   beat_frame.src.height, beat_cfg.interp);
    end
    tap_nxt.chroma = plane_taps(in_head.beat.chroma, beat_frame.src.width >> 1,
                                beat_frame.src.height >> 1, beat_cfg.interp);
  end

  assign tap_load = in_valid && tap_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_valid_r <= 1'b0;
    end else if (tap_load) begin
      tap_valid_r <= 1'b1;
    end else if (tap_free) begin
      tap_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap_load) begin
      tap_r <= tap_nxt;
    end
  end

  // DROP EPOCHS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        epoch_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_stream_drop[n]) begin
          epoch_r[n] <= epoch_r[n] + 1'b1;
        end
      end
    end
  end

  assign o_epoch = epoch_r;

  // WINDOWS AND PASSES
  logic       [TAP_X_W-1:0] full_x_min;
  logic       [TAP_X_W-1:0] full_x_max;
  logic       [TAP_Y_W-1:0] full_y_min;
  logic       [TAP_Y_W-1:0] full_y_max;
  logic                     full_fits;
  logic       [        1:0] pass_r;
  logic                     pass_final;
  logic                     look_load;
  logic       [TAP_X_W-1:0] win_x_min;
  logic       [TAP_Y_W-1:0] win_y_min;
  logic       [TAP_Y_W-1:0] win_y_max;
  logic       [TAP_X_W-1:0] win_x_max;
  look_beat_t               look_nxt;

  // bounds of the four pixels, as a two-level tree
  function automatic logic [TAP_X_W-1:0] min_x(input logic [TAP_X_W-1:0] a,
                                               input logic [TAP_X_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [TAP_X_W-1:0] max_x(input logic [TAP_X_W-1:0] a,
                                               input logic [TAP_X_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [TAP_Y_W-1:0] min_y(input logic [TAP_Y_W-1:0] a,
                                               input logic [TAP_Y_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [TAP_Y_W-1:0] max_y(input logic [TAP_Y_W-1:0] a,
                                               input logic [TAP_Y_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_comb begin
    logic [TAP_X_W-1:0] x_lo[PIX_PER_CLK];
    logic [TAP_X_W-1:0] x_hi[PIX_PER_CLK];
    logic [TAP_Y_W-1:0] y_lo[PIX_PER_CLK];
    logic [TAP_Y_W-1:0] y_hi[PIX_PER_CLK];
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      x_lo[k] = tap_r.luma[k].x[0];
      x_hi[k] = tap_r.luma[k].x[TAPS-1];
      y_lo[k] = tap_r.luma[k].y[0];
      y_hi[k] = tap_r.luma[k].y[TAPS-1];
    end
    full_x_min = min_x(min_x(x_lo[0], x_lo[1]), min_x(x_lo[2], x_lo[3]));
    full_x_max = max_x(max_x(x_hi[0], x_hi[1]), max_x(x_hi[2], x_hi[3]));
    full_y_min = min_y(min_y(y_lo[0], y_lo[1]), min_y(y_lo[2], y_lo[3]));
    full_y_max = max_y(max_y(y_hi[0], y_hi[1]), max_y(y_hi[2], y_hi[3]));
    // 16 samples never span more than two lines, so the column check covers the line count.
    full_fits = ((full_y_max - full_y_min) < TAP_Y_W'(WIN_ROWS))
             && ((full_x_max - full_x_min) < TAP_X_W'(WIN_SAMPLES));
  end

  assign pass_final = full_fits || (pass_r == 2'd3);

  // COLUMN SLOT SKEW
  // Each output row places its first line in the column slot after the last one the previous
  // row used, so a row start never waits for the slots that the previous row's end still holds.
  logic [ WIN_COL_W-1:0] skew_r   [2];
  logic [LINE_COL_W-1:0] last_r   [2];
  logic [ WIN_COL_W-1:0] skew     [2];
  logic [LINE_COL_W-1:0] first_col[2];
  logic [LINE_COL_W-1:0] last_col [2];
  logic                  row_start[2];

  always_comb begin
    logic [3:0] luma_shift;
    logic [3:0] chroma_shift;
    luma_shift   = (tap_r.format == FMT_P010) ? 4'd5 : 4'd6;
    chroma_shift = (tap_r.format == FMT_P010) ? 4'd4 : 4'd5;
    first_col[0] = LINE_COL_W'(full_x_min >> luma_shift);
    last_col[0]  = LINE_COL_W'(full_x_max >> luma_shift);
    first_col[1] = LINE_COL_W'(tap_r.chroma.x[0] >> chroma_shift);
    last_col[1]  = LINE_COL_W'(tap_r.chroma.x[TAPS-1] >> chroma_shift);
    row_start[0] = (tap_r.info.quad == '0);
    row_start[1] = (tap_r.info.ccol == '0);
    for (int p = 0; p < 2; p++) begin
      if (row_start[p]) begin
        skew[p] = WIN_COL_W'(last_r[p]) + skew_r[p] + 1'b1 - WIN_COL_W'(first_col[p]);
      end else begin
        skew[p] = skew_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < 2; p++) begin
        skew_r[p] <= '0;
        last_r[p] <= '0;
      end
    end else if (look_load && pass_final) begin
      for (int p = 0; p < 2; p++) begin
        skew_r[p] <= skew[p];
        if (row_start[p] || (last_col[p] > last_r[p])) begin
          last_r[p] <= last_col[p];
        end
      end
    end
  end

  always_comb begin
    logic [3:0] luma_shift;
    logic [3:0] chroma_shift;
    luma_shift   = (tap_r.format == FMT_P010) ? 4'd5 : 4'd6;
    chroma_shift = (tap_r.format == FMT_P010) ? 4'd4 : 4'd5;

    if (full_fits) begin
      win_x_min = full_x_min;
      win_x_max = full_x_max;
      win_y_min = full_y_min;
      win_y_max = full_y_max;
    end else begin
      win_x_min = tap_r.luma[pass_r].x[0];
      win_x_max = tap_r.luma[pass_r].x[TAPS-1];
      win_y_min = tap_r.luma[pass_r].y[0];
      win_y_max = tap_r.luma[pass_r].y[TAPS-1];
    end

    look_nxt.rec.info = tap_r.info;
    look_nxt.rec.epoch = tap_r.epoch;
    look_nxt.rec.format = tap_r.format;
    look_nxt.rec.interp = tap_r.interp;
    look_nxt.rec.mask = full_fits ? 4'b1111 : (4'b0001 << pass_r);
    look_nxt.rec.final_pass = pass_final;
    look_nxt.frame_id = tap_r.frame_id;
    look_nxt.source = tap_r.source;
    look_nxt.buffer = tap_r.buffer;

    // luma window
    look_nxt.luma_base.row = win_y_min;
    look_nxt.luma_base.col = LINE_COL_W'(win_x_min >> luma_shift);
    look_nxt.rec.luma_win.row_base = win_y_min[WIN_ROW_W-1:0];
    look_nxt.rec.luma_win.rows = 4'(win_y_max - win_y_min) + 4'd1;
    look_nxt.rec.luma_win.col_base = WIN_COL_W'(look_nxt.luma_base.col) + skew[0];
    look_nxt.rec.luma_win.two_cols = (win_x_max >> luma_shift) != (win_x_min >> luma_shift);
    look_nxt.rec.luma_win.shift =
        (tap_r.format == FMT_P010) ? {1'b0, win_x_min[4:0]} : win_x_min[5:0];
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      look_nxt.rec.luma[k].phase_x = tap_r.luma[k].phase_x;
      look_nxt.rec.luma[k].phase_y = tap_r.luma[k].phase_y;
      for (int t = 0; t < TAPS; t++) begin
        look_nxt.rec.luma[k].row_idx[t] = tap_r.luma[k].y[t][WIN_ROW_W-1:0];
        look_nxt.rec.luma[k].col_idx[t] = 4'(tap_r.luma[k].x[t] - win_x_min);
      end
    end

    // chroma window, one pair always fits
    look_nxt.chroma_base.row = tap_r.chroma.y[0];
    look_nxt.chroma_base.col = LINE_COL_W'(tap_r.chroma.x[0] >> chroma_shift);
    look_nxt.rec.chroma_win.row_base = tap_r.chroma.y[0][WIN_ROW_W-1:0];
    look_nxt.rec.chroma_win.rows = 4'(tap_r.chroma.y[TAPS-1] - tap_r.chroma.y[0]) + 4'd1;
    look_nxt.rec.chroma_win.col_base = WIN_COL_W'(look_nxt.chroma_base.col) + skew[1];
    look_nxt.rec.chroma_win.two_cols =
        (tap_r.chroma.x[TAPS-1] >> chroma_shift) != (tap_r.chroma.x[0] >> chroma_shift);
    look_nxt.rec.chroma_win.shift =
        (tap_r.format == FMT_P010) ? {2'b00, tap_r.chroma.x[0][3:0]} : {1'b0, tap_r.chroma.x[0][4:0]};
    look_nxt.rec.chroma.phase_x = tap_r.chroma.phase_x;
    look_nxt.rec.chroma.phase_y = tap_r.chroma.phase_y;
    for (int t = 0; t < TAPS; t++) begin
      look_nxt.rec.chroma.row_idx[t] = tap_r.chroma.y[t][WIN_ROW_W-1:0];
      look_nxt.rec.chroma.col_idx[t] = 4'(tap_r.chroma.x[t] - tap_r.chroma.x[0]);
    end
  end

  // The tap stage holds a beat that does not fit for four passes.
  assign tap_free = !tap_valid_r || (look_load && pass_final);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= '0;
    end else if (look_load) begin
      pass_r <= pass_final ? 2'd0 : pass_r + 2'd1;
    end
  end

  // LOOKUP AND ALLOCATION
  look_beat_t look_r;
  logic look_valid_r;
  logic look_go;
  logic look_stall;

  // slot state, per plane
  logic [LINE_ROW_W-1:0] tag_row_r[2][SLOTS];
  logic [LINE_COL_W-1:0] tag_col_r[2][SLOTS];
  logic [SLOTS-1:0] stale_r[2];
  logic [SLOTS-1:0] valid_r[2];
  logic [RS_SEQ_W-1:0] last_use_r[2][SLOTS];
  logic [SLOTS-1:0] held_r[2];  // a loaded beat not yet read refers to the slot
  logic [RS_SEQ_W-1:0] load_seq_r;
  logic [RS_SEQ_W-1:0] read_seq_r;
  logic [STREAM_W-1:0] key_stream_r;
  logic [SEQ_W-1:0] key_frame_r;
  logic key_valid_r;
  logic key_change;

  // lookups of the beat in the lookup stage, by plane, row slot and column step
  logic need[2][WIN_ROWS][2];
  logic hit[2][WIN_ROWS][2];
  logic miss[2][WIN_ROWS][2];
  logic blocked[2][WIN_ROWS][2];
  logic [WIN_COL_W-1:0] slot_col[2][WIN_ROWS][2];
  logic [LINE_ROW_W-1:0] exp_row[2][WIN_ROWS];
  logic [LINE_COL_W-1:0] exp_col[2][2];

  assign look_load = tap_valid_r && (!look_valid_r || look_go);
  assign look_go   = o_rec_valid && i_rec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
    end else if (look_load) begin
      look_valid_r <= 1'b1;
    end else if (look_go) begin
      look_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_load) begin
      look_r <= look_nxt;
    end
  end

  assign key_change = !key_valid_r || (key_stream_r != look_r.rec.info.stream)
                   || (key_frame_r != look_r.frame_id);

  // verilator lint_off UNUSEDSIGNAL
  // The lookup reads the placement fields of the window, not its sample shift.
  always_comb begin
    window_t    win;
    line_base_t base;
    for (int p = 0; p < 2; p++) begin
      win  = (p == 0) ? look_r.rec.luma_win : look_r.rec.chroma_win;
      base = (p == 0) ? look_r.luma_base : look_r.chroma_base;
      for (int j = 0; j < 2; j++) begin
        exp_col[p][j] = base.col + LINE_COL_W'(j);
      end
      for (int s = 0; s < WIN_ROWS; s++) begin
        logic [WIN_ROW_W-1:0] offset;
        offset = WIN_ROW_W'(s) - win.row_base;
        exp_row[p][s] = base.row + LINE_ROW_W'(offset);
        for (int j = 0; j < 2; j++) begin
          int slot;
          slot_col[p][s][j] = win.col_base + WIN_COL_W'(j);
          slot = s * WIN_COLS + int'(slot_col[p][s][j]);
          need[p][s][j] = look_valid_r && ({1'b0, offset} < win.rows) && ((j == 0) || win.two_cols);
          hit[p][s][j] = need[p][s][j] && !key_change && !stale_r[p][slot]
                      && (tag_row_r[p][slot] == exp_row[p][s])
                      && (tag_col_r[p][slot] == exp_col[p][j]);
          miss[p][s][j] = need[p][s][j] && !hit[p][s][j];
          blocked[p][s][j] = miss[p][s][j] && held_r[p][slot];
        end
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // LANE QUEUES
  lane_req_t                          lane_mem_r  [EX_LANES]                      [LANE_DEPTH];
  logic      [$clog2(LANE_DEPTH)-1:0] lane_wr_r   [EX_LANES];
  logic      [$clog2(LANE_DEPTH)-1:0] lane_rd_r   [EX_LANES];
  logic      [        LANE_CNT_W-1:0] lane_cnt_r  [EX_LANES];  // reserved entries
  logic      [        LANE_CNT_W-1:0] lane_avail_r[EX_LANES];  // written entries
  logic      [              CAND-1:0] cand_miss   [EX_LANES];
  lane_req_t                          cand_req    [EX_LANES]                      [      CAND];
  logic      [                   3:0] cand_total  [EX_LANES];
  logic                               lane_full;
  logic                               lane_pop    [EX_LANES];
  logic      [        LANE_DEPTH-1:0] lane_live_r [EX_LANES];
  lane_req_t                          lane_head   [EX_LANES];
  logic                               lane_dead   [EX_LANES];
  logic                               look_live;
  logic                               enq_valid_r;
  logic                               enq_live_r;
  logic      [              CAND-1:0] enq_miss_r  [EX_LANES];
  lane_req_t                          enq_req_r   [EX_LANES]                      [      CAND];
  logic      [                   3:0] enq_total_r [EX_LANES];

  // A lookup of a dropped stream never reaches the cache. It leaves its lane as if answered, so
  // its slot becomes valid with whatever the RAM holds and the beat waiting for it can retire.
  assign look_live = (look_r.rec.epoch == epoch_r[look_r.rec.info.stream])
                  && !i_stream_drop[look_r.rec.info.stream];

  // Lane L serves row slots L and L+4 of both planes, so every window RAM has one writer.
  always_comb begin
    lane_full = 1'b0;
    for (int lane = 0; lane < EX_LANES; lane++) begin
      cand_total[lane] = '0;
      for (int q = 0; q < CAND; q++) begin
        // verilator lint_off UNUSEDSIGNAL
        // loop indices, only their low bits select
        int p;
        int s;
        int j;
        // verilator lint_on UNUSEDSIGNAL
        p                          = q / 4;
        s                          = lane + WIN_ROWS / 2 * ((q / 2) % 2);
        j                          = q % 2;
        cand_miss[lane][q]         = miss[p][s][j];
        cand_req[lane][q].stream   = look_r.rec.info.stream;
        cand_req[lane][q].source   = look_r.source;
        cand_req[lane][q].buffer   = look_r.buffer;
        cand_req[lane][q].plane    = plane_e'(p);
        cand_req[lane][q].slot_row = WIN_ROW_W'(s);
        cand_req[lane][q].slot_col = slot_col[p][s][j];
        cand_req[lane][q].row      = exp_row[p][s];
        cand_req[lane][q].col      = exp_col[p][j];
        cand_total[lane]           = cand_total[lane] + 4'(miss[p][s][j]);
      end
      // A lane takes a beat only with room for the most a beat can add, so the check does not
      // wait for the tag compare.
      if (32'(lane_cnt_r[lane]) > LANE_DEPTH - CAND) begin
        lane_full = 1'b1;
      end
    end
  end

  always_comb begin
    look_stall = lane_full;
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < WIN_ROWS; s++) begin
        for (int j = 0; j < 2; j++) begin
          if (blocked[p][s][j]) begin
            look_stall = 1'b1;
          end
        end
      end
    end
  end

  // ENQUEUE STAGE
  // The misses of a beat are written into the lanes in the cycle after it leaves the lookup stage,
  // which reserves their entries, so the tag compare and the queue write are in separate cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r <= 1'b0;
    end else begin
      enq_valid_r <= look_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_go) begin
      enq_live_r  <= look_live;
      enq_miss_r  <= cand_miss;
      enq_req_r   <= cand_req;
      enq_total_r <= cand_total;
    end
  end

  for (genvar lane = 0; lane < EX_LANES; lane++) begin : g_lane
    logic                       enq_write;
    logic      [LANE_DEPTH-1:0] head_sel_r;  // read pointer, one-hot
    lane_req_t                  head;
    logic                       head_live;

    assign lane_head[lane] = head;

    // head select as an and-or of the one-hot pointer, which keeps the port path short
    always_comb begin
      head      = '0;
      head_live = 1'b0;
      for (int entry = 0; entry < LANE_DEPTH; entry++) begin
        head      = head | (lane_mem_r[lane][entry] & {$bits(lane_req_t) {head_sel_r[entry]}});
        head_live = head_live | (lane_live_r[lane][entry] & head_sel_r[entry]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_sel_r <= LANE_DEPTH'(1);
      end else if (lane_pop[lane]) begin
        head_sel_r <= {head_sel_r[LANE_DEPTH-2:0], head_sel_r[LANE_DEPTH-1]};
      end
    end

    assign enq_write        = enq_valid_r && (enq_total_r[lane] != '0);
    assign o_ex_valid[lane] = (lane_avail_r[lane] != '0) && head_live;
    assign lane_dead[lane]  = (lane_avail_r[lane] != '0) && !head_live;
    assign lane_pop[lane]   = (o_ex_valid[lane] && i_ex_ready[lane]) || lane_dead[lane];
    always_comb begin
      o_ex_req[lane].stream     = head.stream;
      o_ex_req[lane].tag.source = head.source;
      o_ex_req[lane].tag.buffer = head.buffer;
      o_ex_req[lane].tag.plane  = head.plane;
      o_ex_req[lane].tag.row    = SRC_Y_W'(head.row);
      o_ex_req[lane].tag.col    = head.col;
      o_ex_req[lane].id         = EX_TAG_W'({head.plane, head.slot_row, head.slot_col});
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_wr_r[lane]    <= '0;
        lane_rd_r[lane]    <= '0;
        lane_cnt_r[lane]   <= '0;
        lane_avail_r[lane] <= '0;
      end else begin
        lane_wr_r[lane] <= lane_wr_r[lane] + (enq_valid_r ? enq_total_r[lane] : 4'd0);
        lane_rd_r[lane] <= lane_rd_r[lane] + 4'(lane_pop[lane]);
        lane_cnt_r[lane] <= lane_cnt_r[lane] + (look_go ? LANE_CNT_W'(cand_total[lane]) : '0)
                          - LANE_CNT_W'(lane_pop[lane]);
        lane_avail_r[lane] <= lane_avail_r[lane]
                            + (enq_valid_r ? LANE_CNT_W'(enq_total_r[lane]) : '0)
                            - LANE_CNT_W'(lane_pop[lane]);
      end
    end

    // queue entry of each candidate, by its rank among the misses
    logic [$clog2(LANE_DEPTH)-1:0] cand_slot[CAND];

    always_comb begin
      logic [$clog2(LANE_DEPTH)-1:0] next;
      next = lane_wr_r[lane];
      for (int q = 0; q < CAND; q++) begin
        cand_slot[q] = next;
        next = next + $clog2(LANE_DEPTH)'(enq_miss_r[lane][q]);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int entry = 0; entry < LANE_DEPTH; entry++) begin
        for (int q = 0; q < CAND; q++) begin
          if (enq_write && enq_miss_r[lane][q] && (int'(cand_slot[q]) == entry)) begin
            lane_mem_r[lane][entry] <= enq_req_r[lane][q];
          end
        end
      end
    end

    // live flags
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_live_r[lane] <= '0;
      end else begin
        for (int entry = 0; entry < LANE_DEPTH; entry++) begin
          if (i_stream_drop[lane_mem_r[lane][entry].stream]) begin
            lane_live_r[lane][entry] <= 1'b0;
          end
          for (int q = 0; q < CAND; q++) begin
            if (enq_write && enq_miss_r[lane][q] && (int'(cand_slot[q]) == entry)) begin
              lane_live_r[lane][entry] <= enq_live_r && !i_stream_drop[enq_req_r[lane][q].stream];
            end
          end
        end
      end
    end
  end

  // SLOT STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < 2; p++) begin
        stale_r[p] <= '1;
        valid_r[p] <= '0;
        held_r[p]  <= '0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          last_use_r[p][slot] <= '0;
        end
      end
      load_seq_r   <= '0;
      read_seq_r   <= '0;
      key_stream_r <= '0;
      key_frame_r  <= '0;
      key_valid_r  <= 1'b0;
    end else begin
      if (i_issue) begin
        read_seq_r <= read_seq_r + 1'b1;
        for (int p = 0; p < 2; p++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (last_use_r[p][slot] == read_seq_r) begin
              held_r[p][slot] <= 1'b0;
            end
          end
        end
      end

      // responses fill their slots
      for (int lane = 0; lane < EX_LANES; lane++) begin
        if (i_ex_rsp_valid[lane]) begin
          valid_r[i_ex_rsp[lane].id[6]][i_ex_rsp[lane].id[5:0]] <= 1'b1;
        end
        if (lane_dead[lane]) begin
          valid_r[lane_head[lane].plane][{
            lane_head[lane].slot_row, lane_head[lane].slot_col
          }] <= 1'b1;
        end
      end

      // A drop also ends the key, so no later beat matches a slot that a dropped lookup left.
      if (i_stream_drop[key_stream_r]) begin
        key_valid_r <= 1'b0;
      end

      if (look_go) begin
        load_seq_r <= load_seq_r + 1'b1;
        if (key_change) begin
          key_stream_r <= look_r.rec.info.stream;
          key_frame_r  <= look_r.frame_id;
          key_valid_r  <= !i_stream_drop[look_r.rec.info.stream];
          stale_r[0]   <= '1;
          stale_r[1]   <= '1;
        end
        for (int p = 0; p < 2; p++) begin
          for (int s = 0; s < WIN_ROWS; s++) begin
            for (int j = 0; j < 2; j++) begin
              // verilator lint_off UNUSEDSIGNAL
              // slot index, only its low bits select
              int slot;
              // verilator lint_on UNUSEDSIGNAL
              slot = s * WIN_COLS + int'(slot_col[p][s][j]);
              if (need[p][s][j]) begin
                last_use_r[p][slot] <= load_seq_r;
                held_r[p][slot]     <= 1'b1;
              end
              if (miss[p][s][j]) begin
                stale_r[p][slot] <= 1'b0;
                valid_r[p][slot] <= 1'b0;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_go) begin
      for (int p = 0; p < 2; p++) begin
        for (int s = 0; s < WIN_ROWS; s++) begin
          for (int j = 0; j < 2; j++) begin
            if (miss[p][s][j]) begin
              tag_row_r[p][s*WIN_COLS+int'(slot_col[p][s][j])] <= exp_row[p][s];
              tag_col_r[p][s*WIN_COLS+int'(slot_col[p][s][j])] <= exp_col[p][j];
            end
          end
        end
      end
    end
  end

  assign o_rec_valid     = look_valid_r && !look_stall;
  assign o_rec           = look_r.rec;
  assign o_slot_valid[0] = valid_r[0];
  assign o_slot_valid[1] = valid_r[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < EX_LANES; lane++) begin : g_lane_check
    // explicit copy instead of $stable, which one simulator samples wrongly on this struct
    ex_req_t req_prev_r;
    logic    req_held_r;
    // a request of a stream being dropped may be withdrawn
    always_ff @(posedge i_clk) begin
      req_prev_r <= o_ex_req[lane];
      req_held_r <= i_rst_n && o_ex_valid[lane] && !i_ex_ready[lane]
                 && !i_stream_drop[o_ex_req[lane].stream];
    end
    a_lane_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_cnt_r[lane] <= LANE_CNT_W'(LANE_DEPTH));
    a_lane_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_avail_r[lane] <= lane_cnt_r[lane]);
    a_head_pointer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_lane[lane].head_sel_r == (LANE_DEPTH'(1) << lane_rd_r[lane]));
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_held_r |-> o_ex_valid[lane] && (o_ex_req[lane] == req_prev_r));
    // no lookup of a stream in the cycle after its drop
    logic [NUM_STREAMS-1:0] drop_prev_r;
    always_ff @(posedge i_clk) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        drop_prev_r[n] <= i_stream_drop[n];
      end
    end
    a_no_lookup_after_drop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ex_valid[lane] |-> !drop_prev_r[o_ex_req[lane].stream]);
    a_rsp_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ex_rsp_valid[lane] |-> (i_ex_rsp[lane].id[1+WIN_COL_W:WIN_COL_W] == 2'(lane)));
  end
  // a beat on offer may be withdrawn in the cycle its stream is dropped
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && !o_beat_ready |=> i_stream_drop[$past(
      i_beat.stream
  )] || (i_beat_valid && $stable(
      i_beat
  )));
  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load_seq_r - read_seq_r) <= RS_SEQ_W'(BEAT_DEPTH + FILTER_LAT + 2));
`endif

endmodule
