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
  localparam int CAND = LANE_CAND;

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

  // TAP STAGE
  tap_beat_t               tap_in;
  logic                    tap_in_valid;
  logic                    tap_in_take;
  logic      [EPOCH_W-1:0] epoch_r      [NUM_STREAMS];

  kv_rs_taps u_taps (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stream_cfg (i_stream_cfg),
      .i_frame      (i_frame),
      .i_stream_drop(i_stream_drop),
      .i_beat_valid (i_beat_valid),
      .o_beat_ready (o_beat_ready),
      .i_beat       (i_beat),
      .o_tap_valid  (tap_in_valid),
      .i_tap_take   (tap_in_take),
      .o_tap        (tap_in),
      .o_epoch      (epoch_r)
  );

  assign o_epoch = epoch_r;

  // BOUNDS STAGE
  // The bounds of the four pixels and the fit check are registered with the beat, so that the
  // window stage starts from flops.
  tap_beat_t                bnd_r;
  logic                     bnd_valid_r;
  logic       [TAP_X_W-1:0] bnd_x_min_r;
  logic       [TAP_X_W-1:0] bnd_x_max_r;
  logic       [TAP_Y_W-1:0] bnd_y_min_r;
  logic       [TAP_Y_W-1:0] bnd_y_max_r;
  logic                     bnd_fits_r;
  logic                     bnd_load;
  tap_beat_t                tap_beat;
  logic                     tap_valid;
  logic                     tap_take;  // the last pass of the beat leaves the bounds stage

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
      x_lo[k] = tap_in.luma[k].x[0];
      x_hi[k] = tap_in.luma[k].x[TAPS-1];
      y_lo[k] = tap_in.luma[k].y[0];
      y_hi[k] = tap_in.luma[k].y[TAPS-1];
    end
    full_x_min = min_x(min_x(x_lo[0], x_lo[1]), min_x(x_lo[2], x_lo[3]));
    full_x_max = max_x(max_x(x_hi[0], x_hi[1]), max_x(x_hi[2], x_hi[3]));
    full_y_min = min_y(min_y(y_lo[0], y_lo[1]), min_y(y_lo[2], y_lo[3]));
    full_y_max = max_y(max_y(y_hi[0], y_hi[1]), max_y(y_hi[2], y_hi[3]));
    // 16 samples never span more than two lines, so the column check covers the line count.
    // The span is checked for every pair of a high and a low tap, which gives the same answer
    // as the span of the bounds without waiting for the min and max trees.
    full_fits  = 1'b1;
    for (int i = 0; i < PIX_PER_CLK; i++) begin
      for (int j = 0; j < PIX_PER_CLK; j++) begin
        logic signed [TAP_X_W:0] x_span;
        logic signed [TAP_Y_W:0] y_span;
        x_span = $signed({1'b0, x_hi[i]}) - $signed({1'b0, x_lo[j]});
        y_span = $signed({1'b0, y_hi[i]}) - $signed({1'b0, y_lo[j]});
        if ((x_span >= $signed(
                (TAP_X_W + 1)'(WIN_SAMPLES)
            )) || (y_span >= $signed(
                (TAP_Y_W + 1)'(WIN_ROWS)
            ))) begin
          full_fits = 1'b0;
        end
      end
    end
  end

  assign bnd_load    = tap_in_valid && (!bnd_valid_r || tap_take);
  assign tap_in_take = bnd_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bnd_valid_r <= 1'b0;
    end else if (bnd_load) begin
      bnd_valid_r <= 1'b1;
    end else if (tap_take) begin
      bnd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bnd_load) begin
      bnd_r       <= tap_in;
      bnd_x_min_r <= full_x_min;
      bnd_x_max_r <= full_x_max;
      bnd_y_min_r <= full_y_min;
      bnd_y_max_r <= full_y_max;
      bnd_fits_r  <= full_fits;
    end
  end

  assign tap_beat   = bnd_r;
  assign tap_valid  = bnd_valid_r;

  assign pass_final = bnd_fits_r || (pass_r == 2'd3);
  assign tap_take   = look_load && pass_final;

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
    luma_shift   = (tap_beat.format == FMT_P010) ? 4'd5 : 4'd6;
    chroma_shift = (tap_beat.format == FMT_P010) ? 4'd4 : 4'd5;
    first_col[0] = LINE_COL_W'(bnd_x_min_r >> luma_shift);
    last_col[0]  = LINE_COL_W'(bnd_x_max_r >> luma_shift);
    first_col[1] = LINE_COL_W'(tap_beat.chroma.x[0] >> chroma_shift);
    last_col[1]  = LINE_COL_W'(tap_beat.chroma.x[TAPS-1] >> chroma_shift);
    row_start[0] = (tap_beat.info.quad == '0);
    row_start[1] = (tap_beat.info.ccol == '0);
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
    luma_shift   = (tap_beat.format == FMT_P010) ? 4'd5 : 4'd6;
    chroma_shift = (tap_beat.format == FMT_P010) ? 4'd4 : 4'd5;

    if (bnd_fits_r) begin
      win_x_min = bnd_x_min_r;
      win_x_max = bnd_x_max_r;
      win_y_min = bnd_y_min_r;
      win_y_max = bnd_y_max_r;
    end else begin
      win_x_min = tap_beat.luma[pass_r].x[0];
      win_x_max = tap_beat.luma[pass_r].x[TAPS-1];
      win_y_min = tap_beat.luma[pass_r].y[0];
      win_y_max = tap_beat.luma[pass_r].y[TAPS-1];
    end

    look_nxt.rec.info = tap_beat.info;
    look_nxt.rec.epoch = tap_beat.epoch;
    look_nxt.rec.format = tap_beat.format;
    look_nxt.rec.interp = tap_beat.interp;
    look_nxt.rec.mask = bnd_fits_r ? 4'b1111 : (4'b0001 << pass_r);
    look_nxt.rec.final_pass = pass_final;
    look_nxt.frame_id = tap_beat.frame_id;
    look_nxt.source = tap_beat.source;
    look_nxt.buffer = tap_beat.buffer;

    // luma window
    look_nxt.luma_base.row = win_y_min;
    look_nxt.luma_base.col = LINE_COL_W'(win_x_min >> luma_shift);
    look_nxt.rec.luma_win.row_base = win_y_min[WIN_ROW_W-1:0];
    look_nxt.rec.luma_win.rows = 4'(win_y_max - win_y_min) + 4'd1;
    look_nxt.rec.luma_win.col_base = WIN_COL_W'(look_nxt.luma_base.col) + skew[0];
    look_nxt.rec.luma_win.two_cols = (win_x_max >> luma_shift) != (win_x_min >> luma_shift);
    look_nxt.rec.luma_win.shift =
        (tap_beat.format == FMT_P010) ? {1'b0, win_x_min[4:0]} : win_x_min[5:0];
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      look_nxt.rec.luma[k].phase_x = tap_beat.luma[k].phase_x;
      look_nxt.rec.luma[k].phase_y = tap_beat.luma[k].phase_y;
      for (int t = 0; t < TAPS; t++) begin
        look_nxt.rec.luma[k].row_idx[t] = tap_beat.luma[k].y[t][WIN_ROW_W-1:0];
        look_nxt.rec.luma[k].col_idx[t] = 4'(tap_beat.luma[k].x[t] - win_x_min);
      end
    end

    // chroma window, one pair always fits
    look_nxt.chroma_base.row = tap_beat.chroma.y[0];
    look_nxt.chroma_base.col = LINE_COL_W'(tap_beat.chroma.x[0] >> chroma_shift);
    look_nxt.rec.chroma_win.row_base = tap_beat.chroma.y[0][WIN_ROW_W-1:0];
    look_nxt.rec.chroma_win.rows = 4'(tap_beat.chroma.y[TAPS-1] - tap_beat.chroma.y[0]) + 4'd1;
    look_nxt.rec.chroma_win.col_base = WIN_COL_W'(look_nxt.chroma_base.col) + skew[1];
    look_nxt.rec.chroma_win.two_cols =
        (tap_beat.chroma.x[TAPS-1] >> chroma_shift) != (tap_beat.chroma.x[0] >> chroma_shift);
    look_nxt.rec.chroma_win.shift =
        (tap_beat.format == FMT_P010) ? {2'b00, tap_beat.chroma.x[0][3:0]} : {1'b0, tap_beat.chroma.x[0][4:0]};
    look_nxt.rec.chroma.phase_x = tap_beat.chroma.phase_x;
    look_nxt.rec.chroma.phase_y = tap_beat.chroma.phase_y;
    for (int t = 0; t < TAPS; t++) begin
      look_nxt.rec.chroma.row_idx[t] = tap_beat.chroma.y[t][WIN_ROW_W-1:0];
      look_nxt.rec.chroma.col_idx[t] = 4'(tap_beat.chroma.x[t] - tap_beat.chroma.x[0]);
    end
  end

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

  assign look_load = tap_valid && (!look_valid_r || look_go);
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
  logic      [             CAND-1:0] cand_miss [EX_LANES];
  lane_req_t                         cand_req  [EX_LANES] [CAND];
  logic      [                  3:0] cand_total[EX_LANES];
  logic                              lane_full;
  logic                              lane_dead [EX_LANES];
  logic      [WIN_ROW_W+WIN_COL_W:0] dead_slot [EX_LANES];
  logic                              look_live;

  // A lookup of a dropped stream never reaches the cache. It leaves its lane as if answered, so
  // its slot becomes valid with whatever the RAM holds and the beat waiting for it can retire.
  assign look_live = (look_r.rec.epoch == epoch_r[look_r.rec.info.stream])
                  && !i_stream_drop[look_r.rec.info.stream];

  // Lane L serves row slots L and L+4 of both planes, so every window RAM has one writer.
  always_comb begin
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

  kv_rs_lanes u_lanes (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stream_drop(i_stream_drop),
      .i_push       (look_go),
      .i_live       (look_live),
      .i_miss       (cand_miss),
      .i_req        (cand_req),
      .i_total      (cand_total),
      .o_full       (lane_full),
      .o_ex_valid   (o_ex_valid),
      .i_ex_ready   (i_ex_ready),
      .o_ex_req     (o_ex_req),
      .o_dead       (lane_dead),
      .o_dead_slot  (dead_slot)
  );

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
          valid_r[dead_slot[lane][6]][dead_slot[lane][5:0]] <= 1'b1;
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
    a_rsp_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ex_rsp_valid[lane] |-> (i_ex_rsp[lane].id[1+WIN_COL_W:WIN_COL_W] == 2'(lane)));
  end
  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load_seq_r - read_seq_r) <= RS_SEQ_W'(BEAT_DEPTH + FILTER_LAT + 2));
`endif

endmodule
