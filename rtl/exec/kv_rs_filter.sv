// Window buffer RAMs and the separable 4-tap filters for four luma pixels and one chroma pair.
module kv_rs_filter
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // loaded beats
    input logic i_rec_valid,
    output logic o_rec_ready,
    // verilator lint_off UNUSEDSIGNAL
    // At issue only the stream, epoch, format and windows of the head beat are valid; the rest
    // arrives with i_s1_rec.
    input rs_beat_t i_rec,
    // verilator lint_on UNUSEDSIGNAL
    input rs_beat_t i_s1_rec,  // whole beat, in the cycle after issue
    input logic [WIN_ROWS*WIN_COLS-1:0] i_slot_valid[2],
    output logic o_issue,
    input logic [EPOCH_W-1:0] i_epoch[NUM_STREAMS],
    input logic i_stream_drop[NUM_STREAMS],

    // line fills
    input logic    i_ex_rsp_valid[EX_LANES],
    input ex_rsp_t i_ex_rsp      [EX_LANES],

    // output
    output logic      o_pix_valid,
    input  logic      i_pix_ready,
    output pix_beat_t o_pix,
    output logic      o_read_done_valid,
    output block_t    o_read_done
);

  localparam int SLOTS = WIN_ROWS * WIN_COLS;
  localparam int RAM_A = $clog2(WIN_RAM_DEPTH);
  localparam int PROD_W = PIX_W + 1 + COEF_W;
  localparam int HSUM_W = PROD_W + 2;
  localparam int VPROD_W = HSUM_W + COEF_W;
  localparam int VSUM_W = VPROD_W + 2;
  localparam int HLO_W = 12;  // low part of a horizontal sum, multiplied on its own
  localparam int HHI_W = HSUM_W - HLO_W;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int LAT_W = $clog2(FILTER_LAT + 1);

  typedef struct packed {
    beat_meta_t             info;
    logic [EPOCH_W-1:0]     epoch;
    fmt_e                   format;
    logic [PIX_PER_CLK-1:0] mask;
    logic                   final_pass;
    logic                   credit;      // holds an output credit
  } meta_t;

  typedef logic [PIX_W-1:0] sample_t;
  typedef logic signed [COEF_W-1:0] coef_t;

  // ISSUE
  logic [    SLOTS-1:0] need_mask   [2];
  logic                 lines_ready;
  logic                 credit_ok;
  logic [OUT_CNT_W-1:0] out_count;
  logic [    LAT_W-1:0] in_pipe_r;
  logic                 push_done;
  logic                 issue;
  logic                 head_dead;

  // verilator lint_off UNUSEDSIGNAL
  // The slot set does not depend on the sample shift.
  function automatic logic [SLOTS-1:0] window_slots(input window_t win);
    logic [SLOTS-1:0] slots;
    slots = '0;
    for (int s = 0; s < WIN_ROWS; s++) begin
      logic [WIN_ROW_W-1:0] offset;
      offset = WIN_ROW_W'(s) - win.row_base;
      if ({1'b0, offset} < win.rows) begin
        slots[s*WIN_COLS+int'(win.col_base)] = 1'b1;
        if (win.two_cols) begin
          slots[s*WIN_COLS+int'(WIN_COL_W'(win.col_base+1'b1))] = 1'b1;
        end
      end
    end
    return slots;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign need_mask[0] = window_slots(i_rec.luma_win);
  assign need_mask[1] = window_slots(i_rec.chroma_win);
  assign lines_ready  = ((need_mask[0] & ~i_slot_valid[0]) == '0)
                     && ((need_mask[1] & ~i_slot_valid[1]) == '0);

  // Every pass of a live beat takes an output credit, so the pipeline never needs to stall. A
  // beat of a dropped stream needs none, so the writer never holds it up.
  assign head_dead = (i_rec.epoch != i_epoch[i_rec.info.stream]);
  assign credit_ok = (32'(out_count) + 32'(in_pipe_r)) < OUT_DEPTH;
  assign issue = i_rec_valid && lines_ready && (credit_ok || head_dead);
  assign o_rec_ready = issue;
  assign o_issue = issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pipe_r <= '0;
    end else begin
      in_pipe_r <= in_pipe_r + LAT_W'(issue && !head_dead) - LAT_W'(push_done);
    end
  end

  // LINE FILLS
  // Fills are registered before they reach the window RAMs, which keeps the fill port off the
  // write enables of the RAM flops. The RAMs are read a cycle after issue to match, so every
  // read still sees the fills that the loader had taken when the beat issued.
  logic                fill_valid_r[EX_LANES];
  logic [EX_TAG_W-1:0] fill_id_r   [EX_LANES];
  logic [  LINE_W-1:0] fill_data_r [EX_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < EX_LANES; lane++) begin
        fill_valid_r[lane] <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < EX_LANES; lane++) begin
        fill_valid_r[lane] <= i_ex_rsp_valid[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < EX_LANES; lane++) begin
      fill_id_r[lane]   <= i_ex_rsp[lane].id;
      fill_data_r[lane] <= i_ex_rsp[lane].data;
    end
  end

  // STAGE 0: WINDOW RAM READ
  // shift controls, registered at issue from the head flops
  logic                 s0_valid_r;
  logic [          5:0] s0_luma_shift_r;
  logic [          5:0] s0_chroma_shift_r;
  logic [WIN_COL_W-1:0] s0_luma_col_r;
  logic [WIN_COL_W-1:0] s0_chroma_col_r;
  logic                 s0_credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    logic p010;
    p010 = (i_rec.format == FMT_P010);
    if (issue) begin
      s0_luma_shift_r <= p010 ? {i_rec.luma_win.shift[4:0], 1'b0} : i_rec.luma_win.shift;
      s0_chroma_shift_r <= p010 ? {i_rec.chroma_win.shift[3:0], 2'b00}
                                : {i_rec.chroma_win.shift[4:0], 1'b0};
      s0_luma_col_r <= i_rec.luma_win.col_base;
      s0_chroma_col_r <= i_rec.chroma_win.col_base;
      s0_credit_r <= !head_dead;
    end
  end

  // WINDOW RAMS
  logic [LINE_W-1:0] ram_data[2][WIN_ROWS][2];

  for (genvar p = 0; p < 2; p++) begin : g_plane
    for (genvar s = 0; s < WIN_ROWS; s++) begin : g_row
      for (genvar par = 0; par < 2; par++) begin : g_parity
        localparam int LANE = s % EX_LANES;
        logic                 wr_en;
        logic [    RAM_A-1:0] rd_addr;
        logic [WIN_COL_W-1:0] first;

        assign first = (p == 0) ? s0_luma_col_r : s0_chroma_col_r;
        assign wr_en = fill_valid_r[LANE]
                    && (fill_id_r[LANE][6] == 1'(p))
                    && (fill_id_r[LANE][5:3] == WIN_ROW_W'(s))
                    && (fill_id_r[LANE][0] == 1'(par));
        assign rd_addr = (first[0] == 1'(par)) ? first[2:1] : RAM_A'((first + 1'b1) >> 1);

        kv_ram_1r1w #(
            .WIDTH(LINE_W),
            .DEPTH(WIN_RAM_DEPTH)
        ) u_ram (
            .i_clk    (i_clk),
            .i_wr_en  (wr_en),
            .i_wr_addr(fill_id_r[LANE][2:1]),
            .i_wr_data(fill_data_r[LANE]),
            .i_rd_en  (s0_valid_r),
            .i_rd_addr(rd_addr),
            .o_rd_data(ram_data[p][s][par])
        );
      end
    end
  end

  // STAGE 1: WINDOW ROWS
  logic           s1_valid_r;
  rs_beat_t       s1_r;
  logic     [5:0] luma_shift_r;
  logic     [5:0] chroma_shift_r;
  logic           luma_odd_r;
  logic           chroma_odd_r;
  logic           s1_credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      s1_r           <= i_s1_rec;
      luma_shift_r   <= s0_luma_shift_r;
      chroma_shift_r <= s0_chroma_shift_r;
      luma_odd_r     <= s0_luma_col_r[0];
      chroma_odd_r   <= s0_chroma_col_r[0];
      s1_credit_r    <= s0_credit_r;
    end
  end

  // read done once the last pass of a block's last beat has all its lines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_done_valid <= 1'b0;
    end else begin
      o_read_done_valid <= s1_valid_r && s1_r.info.block_last && s1_r.final_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      o_read_done.stream <= s1_r.info.stream;
      o_read_done.seq    <= s1_r.info.seq;
      o_read_done.bx     <= s1_r.info.bx;
      o_read_done.by     <= s1_r.info.by;
    end
  end

  // coarse shift by whole 8-byte words
  localparam int LUMA_SPAN = 40;  // bytes: 32 of samples and up to 7 of fine shift
  localparam int CHROMA_SPAN = 24;

  logic [  LUMA_SPAN*8-1:0] luma_coarse  [WIN_ROWS];
  logic [CHROMA_SPAN*8-1:0] chroma_coarse[WIN_ROWS];

  always_comb begin
    logic [2*LINE_W-1:0] pair;
    for (int s = 0; s < WIN_ROWS; s++) begin
      pair = luma_odd_r ? {ram_data[0][s][0], ram_data[0][s][1]}
                        : {ram_data[0][s][1], ram_data[0][s][0]};
      luma_coarse[s] = pair[{1'b0, luma_shift_r[5:3], 6'b000000}+:LUMA_SPAN*8];
      pair = chroma_odd_r ? {ram_data[1][s][0], ram_data[1][s][1]}
                          : {ram_data[1][s][1], ram_data[1][s][0]};
      chroma_coarse[s] = pair[{1'b0, chroma_shift_r[5:3], 6'b000000}+:CHROMA_SPAN*8];
    end
  end

  // STAGE 1B: FINE SHIFT AND SAMPLES
  logic                         s1b_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  // the windows were used at issue
  rs_beat_t                     s1b_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                         s1b_credit_r;
  logic     [              2:0] s1b_luma_fine_r;
  logic     [              2:0] s1b_chroma_fine_r;
  logic     [  LUMA_SPAN*8-1:0] s1b_luma_r        [WIN_ROWS];
  logic     [CHROMA_SPAN*8-1:0] s1b_chroma_r      [WIN_ROWS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1b_valid_r <= 1'b0;
    end else begin
      s1b_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s1b_r             <= s1_r;
      s1b_credit_r      <= s1_credit_r;
      s1b_luma_fine_r   <= luma_shift_r[2:0];
      s1b_chroma_fine_r <= chroma_shift_r[2:0];
      s1b_luma_r        <= luma_coarse;
      s1b_chroma_r      <= chroma_coarse;
    end
  end

  sample_t luma_row [WIN_ROWS][WIN_SAMPLES];
  sample_t chroma_cb[WIN_ROWS][CHROMA_TAPS];
  sample_t chroma_cr[WIN_ROWS][CHROMA_TAPS];

  always_comb begin
    logic [  LUMA_SPAN*8-1:0] luma_moved;
    logic [CHROMA_SPAN*8-1:0] chroma_moved;
    logic                     p010;
    p010 = (s1b_r.format == FMT_P010);
    for (int s = 0; s < WIN_ROWS; s++) begin
      luma_moved = s1b_luma_r[s] >> {s1b_luma_fine_r, 3'b000};
      for (int i = 0; i < WIN_SAMPLES; i++) begin
        luma_row[s][i] = p010 ? luma_moved[16*i+6+:PIX_W] : {2'b00, luma_moved[8*i+:8]};
      end
      chroma_moved = s1b_chroma_r[s] >> {s1b_chroma_fine_r, 3'b000};
      for (int i = 0; i < CHROMA_TAPS; i++) begin
        chroma_cb[s][i] = p010 ? chroma_moved[32*i+6+:PIX_W] : {2'b00, chroma_moved[16*i+:8]};
        chroma_cr[s][i] = p010 ? chroma_moved[32*i+22+:PIX_W] : {2'b00, chroma_moved[16*i+8+:8]};
      end
    end
  end

  // STAGE 2: TAP SELECT AND COEFFICIENTS
  logic      s2_valid_r;
  meta_t     s2_meta_r;
  interp_e   s2_interp_r;
  pix_taps_t s2_luma_r    [PIX_PER_CLK];
  pix_taps_t s2_chroma_r;
  sample_t   s2_luma_row_r[   WIN_ROWS] [WIN_SAMPLES];
  sample_t   s2_cb_r      [   WIN_ROWS] [CHROMA_TAPS];
  sample_t   s2_cr_r      [   WIN_ROWS] [CHROMA_TAPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1b_valid_r) begin
      s2_meta_r.info       <= s1b_r.info;
      s2_meta_r.epoch      <= s1b_r.epoch;
      s2_meta_r.format     <= s1b_r.format;
      s2_meta_r.mask       <= s1b_r.mask;
      s2_meta_r.final_pass <= s1b_r.final_pass;
      s2_meta_r.credit     <= s1b_credit_r;
      s2_interp_r          <= s1b_r.interp;
      s2_chroma_r          <= s1b_r.chroma;
      for (int k = 0; k < PIX_PER_CLK; k++) begin
        s2_luma_r[k] <= s1b_r.luma[k];
      end
      s2_luma_row_r <= luma_row;
      s2_cb_r       <= chroma_cb;
      s2_cr_r       <= chroma_cr;
    end
  end

  // taps: index 0..3 luma pixels, 4 chroma
  localparam int UNITS = PIX_PER_CLK + 1;
  coef_t     cubic_x  [UNITS] [TAPS];
  coef_t     cubic_y  [UNITS] [TAPS];
  coef_t     coef_x   [UNITS] [TAPS];
  coef_t     coef_y   [UNITS] [TAPS];
  pix_taps_t unit_taps[UNITS];

  always_comb begin
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      unit_taps[k] = s2_luma_r[k];
    end
    unit_taps[PIX_PER_CLK] = s2_chroma_r;
  end

  for (genvar u = 0; u < UNITS; u++) begin : g_coef
    logic signed [TAPS-1:0][COEF_W-1:0] table_x;
    logic signed [TAPS-1:0][COEF_W-1:0] table_y;

    kv_rs_coef u_coef_x (
        .i_phase(unit_taps[u].phase_x),
        .o_taps (table_x)
    );

    kv_rs_coef u_coef_y (
        .i_phase(unit_taps[u].phase_y),
        .o_taps (table_y)
    );

    always_comb begin
      for (int t = 0; t < TAPS; t++) begin
        cubic_x[u][t] = table_x[t];
        cubic_y[u][t] = table_y[t];
      end
      if (s2_interp_r == INTERP_BICUBIC) begin
        coef_x[u] = cubic_x[u];
        coef_y[u] = cubic_y[u];
      end else begin
        coef_x[u][0] = '0;
        coef_x[u][1] = coef_t'(COEF_ONE) - coef_t'({unit_taps[u].phase_x, 2'b00});
        coef_x[u][2] = coef_t'({unit_taps[u].phase_x, 2'b00});
        coef_x[u][3] = '0;
        coef_y[u][0] = '0;
        coef_y[u][1] = coef_t'(COEF_ONE) - coef_t'({unit_taps[u].phase_y, 2'b00});
        coef_y[u][2] = coef_t'({unit_taps[u].phase_y, 2'b00});
        coef_y[u][3] = '0;
      end
    end
  end

  sample_t tap_luma[PIX_PER_CLK][TAPS][TAPS];  // pixel, tap row, tap column
  sample_t tap_cb[TAPS][TAPS];
  sample_t tap_cr[TAPS][TAPS];

  always_comb begin
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      for (int r = 0; r < TAPS; r++) begin
        for (int c = 0; c < TAPS; c++) begin
          tap_luma[k][r][c] = s2_luma_row_r[s2_luma_r[k].row_idx[r]][s2_luma_r[k].col_idx[c]];
        end
      end
    end
    for (int r = 0; r < TAPS; r++) begin
      for (int c = 0; c < TAPS; c++) begin
        tap_cb[r][c] = s2_cb_r[s2_chroma_r.row_idx[r]][s2_chroma_r.col_idx[c][1:0]];
        tap_cr[r][c] = s2_cr_r[s2_chroma_r.row_idx[r]][s2_chroma_r.col_idx[c][1:0]];
      end
    end
  end

  // STAGES 3 TO 7: ARITHMETIC
  // channels: 0..3 luma pixels, 4 Cb, 5 Cr
  localparam int CHANNELS = PIX_PER_CLK + 2;

  logic s3_valid_r;
  meta_t s3_meta_r;
  sample_t s3_tap_r[CHANNELS][TAPS][TAPS];
  // A coefficient drives a whole column of products, so every tap row has its own copy and the
  // Cb and Cr channels keep theirs apart.
  (* keep *) coef_t s3_cx_r[CHANNELS][TAPS][TAPS];  // channel, tap row, tap column
  coef_t s3_cy_r[CHANNELS][TAPS];

  logic s4_valid_r;
  meta_t s4_meta_r;
  logic signed [PROD_W-1:0] s4_prod_r[CHANNELS][TAPS][TAPS];
  coef_t s4_cy_r[CHANNELS][TAPS];

  logic s5_valid_r;
  meta_t s5_meta_r;
  logic signed [HSUM_W-1:0] s5_h_r[CHANNELS][TAPS];
  (* keep *) coef_t s5_cy_r[CHANNELS][TAPS][2];  // one copy for each part of the sum

  logic s6_valid_r;
  meta_t s6_meta_r;
  logic signed [HLO_W+COEF_W:0] s6_lo_r[CHANNELS][TAPS];  // low part times coefficient
  logic signed [HHI_W+COEF_W-1:0] s6_hi_r[CHANNELS][TAPS];  // high part times coefficient

  logic s7_valid_r;
  meta_t s7_meta_r;
  logic signed [VSUM_W-1:0] s7_sum_r[CHANNELS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
      s7_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
      s7_valid_r <= s6_valid_r;
    end
  end

  // taps and coefficients
  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_meta_r <= s2_meta_r;
      for (int k = 0; k < PIX_PER_CLK; k++) begin
        s3_tap_r[k] <= tap_luma[k];
        for (int r = 0; r < TAPS; r++) begin
          s3_cx_r[k][r] <= coef_x[k];
        end
        s3_cy_r[k] <= coef_y[k];
      end
      s3_tap_r[PIX_PER_CLK]   <= tap_cb;
      s3_tap_r[PIX_PER_CLK+1] <= tap_cr;
      for (int r = 0; r < TAPS; r++) begin
        s3_cx_r[PIX_PER_CLK][r]   <= coef_x[PIX_PER_CLK];
        s3_cx_r[PIX_PER_CLK+1][r] <= coef_x[PIX_PER_CLK];
      end
      s3_cy_r[PIX_PER_CLK]   <= coef_y[PIX_PER_CLK];
      s3_cy_r[PIX_PER_CLK+1] <= coef_y[PIX_PER_CLK];
    end
  end

  function automatic logic signed [PROD_W-1:0] widen_sample(input sample_t value);
    return $signed(PROD_W'(value));
  endfunction

  // horizontal products
  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_meta_r <= s3_meta_r;
      s4_cy_r   <= s3_cy_r;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int r = 0; r < TAPS; r++) begin
          for (int c = 0; c < TAPS; c++) begin
            s4_prod_r[ch][r][c] <= widen_sample(s3_tap_r[ch][r][c]) * PROD_W'(s3_cx_r[ch][r][c]);
          end
        end
      end
    end
  end

  // horizontal sums
  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_meta_r <= s4_meta_r;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int r = 0; r < TAPS; r++) begin
          s5_cy_r[ch][r][0] <= s4_cy_r[ch][r];
          s5_cy_r[ch][r][1] <= s4_cy_r[ch][r];
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int r = 0; r < TAPS; r++) begin
          s5_h_r[ch][r] <= HSUM_W'(s4_prod_r[ch][r][0]) + HSUM_W'(s4_prod_r[ch][r][1])
                         + HSUM_W'(s4_prod_r[ch][r][2]) + HSUM_W'(s4_prod_r[ch][r][3]);
        end
      end
    end
  end

  // vertical products
  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      s6_meta_r <= s5_meta_r;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int r = 0; r < TAPS; r++) begin
          // Two narrow products in place of one wide one keep the carry chains short. The sum
          // stage adds them back.
          s6_lo_r[ch][r] <= $signed({1'b0, s5_h_r[ch][r][HLO_W-1:0]}) * s5_cy_r[ch][r][0];
          s6_hi_r[ch][r] <= $signed(s5_h_r[ch][r][HSUM_W-1:HLO_W]) * s5_cy_r[ch][r][1];
        end
      end
    end
  end

  // vertical sums
  always_ff @(posedge i_clk) begin
    if (s6_valid_r) begin
      s7_meta_r <= s6_meta_r;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        s7_sum_r[ch] <= (VSUM_W'(s6_hi_r[ch][0]) <<< HLO_W) + (VSUM_W'(s6_hi_r[ch][1]) <<< HLO_W)
                      + (VSUM_W'(s6_hi_r[ch][2]) <<< HLO_W) + (VSUM_W'(s6_hi_r[ch][3]) <<< HLO_W)
                      + VSUM_W'(s6_lo_r[ch][0]) + VSUM_W'(s6_lo_r[ch][1])
                      + VSUM_W'(s6_lo_r[ch][2]) + VSUM_W'(s6_lo_r[ch][3]);
      end
    end
  end

  // round and clamp
  sample_t result[CHANNELS];

  always_comb begin
    logic signed [VSUM_W-1:0] rounded;
    logic        [ PIX_W-1:0] top;
    top = (s7_meta_r.format == FMT_P010) ? PIX_W'(1023) : PIX_W'(255);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      rounded = (s7_sum_r[ch] + $signed(VSUM_W'(1 << 15))) >>> 16;
      if (rounded < 0) begin
        result[ch] = '0;
      end else if (rounded > $signed(VSUM_W'(top))) begin
        result[ch] = top;
      end else begin
        result[ch] = PIX_W'(rounded);
      end
    end
  end

  // PASS MERGE AND OUTPUT
  sample_t   merge_r  [PIX_PER_CLK];
  sample_t   merged   [PIX_PER_CLK];
  pix_beat_t out_beat;
  logic      out_push;
  logic      out_keep;

  function automatic logic [SAMPLE_W-1:0] container(input sample_t value, input fmt_e format);
    return (format == FMT_P010) ? {value, 6'b000000} : {8'h00, value[7:0]};
  endfunction

  always_comb begin
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      merged[k] = s7_meta_r.mask[k] ? result[k] : merge_r[k];
    end
    out_beat.stream     = s7_meta_r.info.stream;
    out_beat.seq        = s7_meta_r.info.seq;
    out_beat.bx         = s7_meta_r.info.bx;
    out_beat.by         = s7_meta_r.info.by;
    out_beat.row        = s7_meta_r.info.row;
    out_beat.quad       = s7_meta_r.info.quad;
    out_beat.crow       = s7_meta_r.info.crow;
    out_beat.ccol       = s7_meta_r.info.ccol;
    out_beat.row_last   = s7_meta_r.info.row_last;
    out_beat.crow_last  = s7_meta_r.info.crow_last;
    out_beat.block_last = s7_meta_r.info.block_last;
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      out_beat.luma[k] = container(merged[k], s7_meta_r.format);
    end
    out_beat.cb = container(result[PIX_PER_CLK], s7_meta_r.format);
    out_beat.cr = container(result[PIX_PER_CLK+1], s7_meta_r.format);
  end

  assign push_done = s7_valid_r && s7_meta_r.credit;
  // Beats of a stream dropped since they entered are filtered but never leave.
  assign out_keep  = (s7_meta_r.epoch == i_epoch[s7_meta_r.info.stream]);
  assign out_push  = s7_valid_r && s7_meta_r.final_pass && out_keep;

  always_ff @(posedge i_clk) begin
    if (s7_valid_r) begin
      for (int k = 0; k < PIX_PER_CLK; k++) begin
        merge_r[k] <= merged[k];
      end
    end
  end

  logic                    out_push_ready;
  logic                    head_valid;
  logic                    head_live;
  logic      [EPOCH_W-1:0] head_epoch;
  pix_beat_t               head_beat;
  logic                    port_valid_r;
  pix_beat_t               port_r;
  logic      [EPOCH_W-1:0] port_epoch_r;
  logic                    port_free;

  // A beat that was waiting here when its stream was dropped is discarded at the head.
  kv_fifo #(
      .WIDTH(EPOCH_W + $bits(pix_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      .o_push_ready(out_push_ready),
      .i_push_data ({s7_meta_r.epoch, out_beat}),
      .o_pop_valid (head_valid),
      .i_pop_ready (port_free || !head_live),
      .o_pop_data  ({head_epoch, head_beat}),
      .o_count     (out_count)
  );

  // OUTPUT REGISTER
  // A beat on the port whose stream is dropped in this cycle is taken by the writer or gone.
  assign head_live = (head_epoch == i_epoch[head_beat.stream]) && !i_stream_drop[head_beat.stream];
  assign port_free = !port_valid_r || i_pix_ready || i_stream_drop[port_r.stream];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= 1'b0;
    end else if (port_free) begin
      port_valid_r <= head_valid && head_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_free && head_valid && head_live) begin
      port_r       <= head_beat;
      port_epoch_r <= head_epoch;
    end
  end

  assign o_pix_valid = port_valid_r;
  assign o_pix       = port_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_push_ready);
  a_pipe_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(in_pipe_r) <= FILTER_LAT);
  // a drop of its stream retires the waiting beat
  a_pix_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pix_valid && !i_pix_ready && !i_stream_drop[o_pix.stream] |=> o_pix_valid && $stable(
      o_pix
  ));
  a_pix_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pix_valid |-> (port_epoch_r == i_epoch[o_pix.stream]));
`endif

endmodule
