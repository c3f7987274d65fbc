// Bilinear lens offset of one undistorted vertex per cycle, added to the vertex.
module kv_mesh_lens
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic        [       COL_W-1:0] i_col,
    input  logic                           i_store,
    input  logic signed [     COORD_W-1:0] i_xu,          // Q16.8
    input  logic signed [     COORD_W-1:0] i_yu,
    input  logic        [LENS_SCALE_W-1:0] i_scale_x,
    input  logic        [LENS_SCALE_W-1:0] i_scale_y,
    output logic                           o_cell_valid,
    output logic        [             4:0] o_cell_a,
    output logic        [             3:0] o_cell_b,
    input  lens_word_t                     i_p00,
    input  lens_word_t                     i_p10,
    input  lens_word_t                     i_p01,
    input  lens_word_t                     i_p11,
    output logic                           o_valid,
    output logic                           o_store,
    output logic        [       COL_W-1:0] o_col,
    output logic signed [     COORD_W-1:0] o_x,
    output logic signed [     COORD_W-1:0] o_y
);

  localparam int POS_W = COORD_W + 1;  // xu + 128
  localparam int SCALE_OP_W = LENS_SCALE_W + 1;
  localparam int T_W = POS_W + SCALE_OP_W;  // grid position, Q.32 cells
  localparam int FRAC_W = 17;  // weight, 0 to 65536
  localparam int DIFF_W = LENS_OFF_W + 1;
  localparam int PROD1_W = (FRAC_W + 1) + DIFF_W;
  localparam int H_W = 32;  // h0 and h1, Q.16 pixels
  localparam int PROD2_W = (FRAC_W + 1) + H_W;
  localparam int O_W = PROD2_W + 1;
  localparam int OFF_W = O_W - 24;
  localparam int SUM_W = OFF_W + 1;
  localparam int TAB_LAT = 2;  // cell request to words
  localparam int LAT_TO_WORDS = MUL_LAT + 1 + TAB_LAT;
  localparam logic signed [COORD_W-1:0] COORD_MIN = {1'b1, {(COORD_W - 1) {1'b0}}};
  localparam logic signed [COORD_W-1:0] COORD_MAX = {1'b0, {(COORD_W - 1) {1'b1}}};
  localparam logic signed [T_W-1:0] T_LIMIT_X = T_W'(LENS_GRID_X - 1) <<< 32;
  localparam logic signed [T_W-1:0] T_LIMIT_Y = T_W'(LENS_GRID_Y - 1) <<< 32;

  typedef struct packed {
    logic [COL_W-1:0]          col;
    logic                      store;
    logic signed [COORD_W-1:0] xu;
    logic signed [COORD_W-1:0] yu;
  } side_t;

  // SIDE LINE
  localparam int SIDE_LAT = LENS_LAT - 1;

  side_t side_line_r [SIDE_LAT];
  logic  valid_line_r[SIDE_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < SIDE_LAT; k++) begin
        valid_line_r[k] <= 1'b0;
      end
    end else begin
      valid_line_r[0] <= i_valid;
      for (int k = 1; k < SIDE_LAT; k++) begin
        valid_line_r[k] <= valid_line_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_line_r[0] <= '{col: i_col, store: i_store, xu: i_xu, yu: i_yu};
    for (int k = 1; k < SIDE_LAT; k++) begin
      side_line_r[k] <= side_line_r[k-1];
    end
  end

  // GRID POSITION
  logic signed [T_W-1:0] tx;
  logic signed [T_W-1:0] ty;
  logic                  mul_valid[8];

  kv_mul #(
      .A_W(POS_W),
      .B_W(SCALE_OP_W)
  ) u_mul_tx (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_a    (POS_W'(i_xu) + POS_W'(128)),
      .i_b    ({1'b0, i_scale_x}),
      .o_valid(mul_valid[0]),
      .o_p    (tx)
  );

  kv_mul #(
      .A_W(POS_W),
      .B_W(SCALE_OP_W)
  ) u_mul_ty (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_a    (POS_W'(i_yu) + POS_W'(128)),
      .i_b    ({1'b0, i_scale_y}),
      .o_valid(mul_valid[1]),
      .o_p    (ty)
  );

  // cell and weight
  // The clamped position is split into the cell and its weight. Only the far
  // edge itself lands in the last cell with the full weight.
  logic [   T_W-1:0] tx_clamped;
  logic [   T_W-1:0] ty_clamped;
  logic [       4:0] cell_a_r;
  logic [       3:0] cell_b_r;
  logic [FRAC_W-1:0] weight_u_r;
  logic [FRAC_W-1:0] weight_v_r;
  logic              cell_valid_r;

  always_comb begin
    if (tx < 0) begin
      tx_clamped = '0;
    end else if (tx > T_LIMIT_X) begin
      tx_clamped = T_LIMIT_X;
    end else begin
      tx_clamped = tx;
    end
    if (ty < 0) begin
      ty_clamped = '0;
    end else if (ty > T_LIMIT_Y) begin
      ty_clamped = T_LIMIT_Y;
    end else begin
      ty_clamped = ty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_valid_r <= 1'b0;
    end else begin
      cell_valid_r <= mul_valid[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (tx_clamped == T_LIMIT_X) begin
      cell_a_r   <= 5'(LENS_GRID_X - 2);
      weight_u_r <= FRAC_W'(1 << 16);
    end else begin
      cell_a_r   <= tx_clamped[36:32];
      weight_u_r <= FRAC_W'(tx_clamped[31:16]);
    end
    if (ty_clamped == T_LIMIT_Y) begin
      cell_b_r   <= 4'(LENS_GRID_Y - 2);
      weight_v_r <= FRAC_W'(1 << 16);
    end else begin
      cell_b_r   <= ty_clamped[35:32];
      weight_v_r <= FRAC_W'(ty_clamped[31:16]);
    end
  end

  assign o_cell_valid = cell_valid_r;
  assign o_cell_a     = cell_a_r;
  assign o_cell_b     = cell_b_r;

  // weights wait for the table words
  logic [FRAC_W-1:0] weight_u_line_r[TAB_LAT+1];
  logic [FRAC_W-1:0] weight_v_line_r[TAB_LAT+1];

  always_ff @(posedge i_clk) begin
    weight_u_line_r[0] <= weight_u_r;
    weight_v_line_r[0] <= weight_v_r;
    for (int k = 1; k <= TAB_LAT; k++) begin
      weight_u_line_r[k] <= weight_u_line_r[k-1];
      weight_v_line_r[k] <= weight_v_line_r[k-1];
    end
  end

  // CORNER WORDS
  lens_word_t p00_r;
  lens_word_t p10_r;
  lens_word_t p01_r;
  lens_word_t p11_r;

  always_ff @(posedge i_clk) begin
    p00_r <= i_p00;
    p10_r <= i_p10;
    p01_r <= i_p01;
    p11_r <= i_p11;
  end

  // differences across
  logic signed [LENS_OFF_W-1:0] base0_r      [2];  // P(a, b) per component, x then y
  logic signed [LENS_OFF_W-1:0] base1_r      [2];  // P(a, b+1)
  logic signed [    DIFF_W-1:0] across0_r    [2];
  logic signed [    DIFF_W-1:0] across1_r    [2];
  logic        [    FRAC_W-1:0] weight_u_d_r;
  logic        [    FRAC_W-1:0] weight_v_d_r;

  always_ff @(posedge i_clk) begin
    base0_r[0]   <= p00_r.dx;
    base0_r[1]   <= p00_r.dy;
    base1_r[0]   <= p01_r.dx;
    base1_r[1]   <= p01_r.dy;
    across0_r[0] <= DIFF_W'(p10_r.dx) - DIFF_W'(p00_r.dx);
    across0_r[1] <= DIFF_W'(p10_r.dy) - DIFF_W'(p00_r.dy);
    across1_r[0] <= DIFF_W'(p11_r.dx) - DIFF_W'(p01_r.dx);
    across1_r[1] <= DIFF_W'(p11_r.dy) - DIFF_W'(p01_r.dy);
    weight_u_d_r <= weight_u_line_r[TAB_LAT];
    weight_v_d_r <= weight_v_line_r[TAB_LAT];
  end

  // ROW INTERPOLATION
  logic signed [   PROD1_W-1:0] term0           [      2];
  logic signed [   PROD1_W-1:0] term1           [      2];
  logic signed [LENS_OFF_W-1:0] base0_line_r    [MUL_LAT] [2];
  logic signed [LENS_OFF_W-1:0] base1_line_r    [MUL_LAT] [2];
  logic        [    FRAC_W-1:0] weight_v_line2_r[MUL_LAT];

  for (genvar c = 0; c < 2; c++) begin : g_row_mul
    kv_mul #(
        .A_W(FRAC_W + 1),
        .B_W(DIFF_W)
    ) u_mul_row0 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_line_r[LAT_TO_WORDS+1]),
        .i_a    ({1'b0, weight_u_d_r}),
        .i_b    (across0_r[c]),
        .o_valid(mul_valid[2+c]),
        .o_p    (term0[c])
    );

    kv_mul #(
        .A_W(FRAC_W + 1),
        .B_W(DIFF_W)
    ) u_mul_row1 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_line_r[LAT_TO_WORDS+1]),
        .i_a    ({1'b0, weight_u_d_r}),
        .i_b    (across1_r[c]),
        .o_valid(mul_valid[6+c]),
        .o_p    (term1[c])
    );
  end

  always_ff @(posedge i_clk) begin
    base0_line_r[0]     <= base0_r;
    base1_line_r[0]     <= base1_r;
    weight_v_line2_r[0] <= weight_v_d_r;
    for (int k = 1; k < MUL_LAT; k++) begin
      base0_line_r[k]     <= base0_line_r[k-1];
      base1_line_r[k]     <= base1_line_r[k-1];
      weight_v_line2_r[k] <= weight_v_line2_r[k-1];
    end
  end

  // h0 and h1 in Q.16 pixels
  logic signed [   H_W-1:0] h0_r         [2];
  logic signed [   H_W-1:0] h1_r         [2];
  logic        [FRAC_W-1:0] weight_v_h_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      logic signed [PROD1_W:0] sum0;
      logic signed [PROD1_W:0] sum1;
      sum0 = ((PROD1_W + 1)'(base0_line_r[MUL_LAT-1][c]) <<< 16) + (PROD1_W + 1)'(term0[c]);
      sum1 = ((PROD1_W + 1)'(base1_line_r[MUL_LAT-1][c]) <<< 16) + (PROD1_W + 1)'(term1[c]);
      h0_r[c] <= H_W'(sum0 >>> LENS_OFF_FRAC);
      h1_r[c] <= H_W'(sum1 >>> LENS_OFF_FRAC);
    end
    weight_v_h_r <= weight_v_line2_r[MUL_LAT-1];
  end

  // differences down
  logic signed [   H_W-1:0] h0_d_r        [2];
  logic signed [   H_W-1:0] down_r        [2];
  logic        [FRAC_W-1:0] weight_v_dd_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      h0_d_r[c] <= h0_r[c];
      down_r[c] <= h1_r[c] - h0_r[c];
    end
    weight_v_dd_r <= weight_v_h_r;
  end

  // COLUMN INTERPOLATION
  logic signed [PROD2_W-1:0] term2    [      2];
  logic signed [    H_W-1:0] h0_line_r[MUL_LAT] [2];

  for (genvar c = 0; c < 2; c++) begin : g_column_mul
    kv_mul #(
        .A_W(FRAC_W + 1),
        .B_W(H_W)
    ) u_mul_column (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_line_r[LAT_TO_WORDS+MUL_LAT+3]),
        .i_a    ({1'b0, weight_v_dd_r}),
        .i_b    (down_r[c]),
        .o_valid(mul_valid[4+c]),
        .o_p    (term2[c])
    );
  end

  always_ff @(posedge i_clk) begin
    h0_line_r[0] <= h0_d_r;
    for (int k = 1; k < MUL_LAT; k++) begin
      h0_line_r[k] <= h0_line_r[k-1];
    end
  end

  // offset, rounded to Q16.8
  logic signed [OFF_W-1:0] offset_r[2];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      logic signed [O_W-1:0] sum;
      sum = (O_W'(h0_line_r[MUL_LAT-1][c]) <<< 16) + O_W'(term2[c]) + O_W'(1 << 23);
      offset_r[c] <= OFF_W'(sum >>> 24);
    end
  end

  // DISTORTED POSITION
  // The vertex of a direction behind the source stays the marker.
  side_t                     side_out;
  logic signed [  SUM_W-1:0] x_sum;
  logic signed [  SUM_W-1:0] y_sum;
  logic                      marker;
  logic                      out_valid_r;
  logic                      out_store_r;
  logic        [  COL_W-1:0] out_col_r;
  logic signed [COORD_W-1:0] out_x_r;
  logic signed [COORD_W-1:0] out_y_r;
  logic signed [COORD_W-1:0] x_out;
  logic signed [COORD_W-1:0] y_out;

  assign side_out = side_line_r[SIDE_LAT-1];
  assign marker   = (side_out.xu == COORD_MIN) && (side_out.yu == COORD_MIN);
  assign x_sum    = SUM_W'(side_out.xu) + SUM_W'(offset_r[0]);
  assign y_sum    = SUM_W'(side_out.yu) + SUM_W'(offset_r[1]);

  always_comb begin
    if (marker || (x_sum < SUM_W'(COORD_MIN))) begin
      x_out = COORD_MIN;
    end else if (x_sum > SUM_W'(COORD_MAX)) begin
      x_out = COORD_MAX;
    end else begin
      x_out = COORD_W'(x_sum);
    end
    if (marker || (y_sum < SUM_W'(COORD_MIN))) begin
      y_out = COORD_MIN;
    end else if (y_sum > SUM_W'(COORD_MAX)) begin
      y_out = COORD_MAX;
    end else begin
      y_out = COORD_W'(y_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_store_r <= 1'b0;
    end else begin
      out_valid_r <= valid_line_r[SIDE_LAT-1];
      out_store_r <= valid_line_r[SIDE_LAT-1] && side_out.store;
    end
  end

  always_ff @(posedge i_clk) begin
    out_col_r <= side_out.col;
    out_x_r   <= x_out;
    out_y_r   <= y_out;
  end

  assign o_valid = out_valid_r;
  assign o_store = out_store_r;
  assign o_col   = out_col_r;
  assign o_x     = out_x_r;
  assign o_y     = out_y_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LENS_LAT == MUL_LAT + 1 + TAB_LAT + 1 + 1 + MUL_LAT + 1 + 1 + MUL_LAT + 1 + 1)
    else $fatal(1, "LENS_LAT does not match the stages of kv_mesh_lens");
  end

  a_weight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cell_valid_r |-> (weight_u_r <= FRAC_W'(1 << 16)) && (weight_v_r <= FRAC_W'(1 << 16)));
  a_words_follow_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cell_valid_r |-> ##(TAB_LAT) valid_line_r[LAT_TO_WORDS-1]);
`endif

endmodule
