// Row limit of the rolling-shutter solve: line points, offset and stored vertex of a row.
module kv_mesh_limit
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic    [  OUT_DIM_W-1:0] i_out_w,
    input  logic    [  OUT_DIM_W-1:0] i_out_h,
    input  logic    [     VROW_W-1:0] i_vrow,
    input  logic    [    SRC_X_W-1:0] i_width,
    input  logic    [    SRC_Y_W-1:0] i_height,
    input  logic    [RING_ADDR_W-1:0] i_addr_base,
    input  logic                      i_line_valid,
    input  logic    [      COL_W-1:0] i_line_col,
    input  vertex_t                   i_line_vtx,
    output logic                      o_ready,
    input  logic                      i_issue,
    input  logic    [      COL_W-1:0] i_col,
    input  logic    [    COORD_W-1:0] i_x,
    input  logic    [    COORD_W-1:0] i_y,
    output logic                      o_store,
    output logic    [      COL_W-1:0] o_col,
    output logic    [RING_ADDR_W-1:0] o_addr,
    output vertex_t                   o_vtx
);

  localparam int NUM_AXES = 2;  // x, then y
  localparam int SIZE_W = 9;  // cell size, up to 256
  localparam int NUMER_W = CELL_RECIP_W;
  localparam int STEP_W = 5;
  localparam int FRAC_W = WEIGHT_W - 1;  // weight below 1.0
  localparam int DIFF_W = COORD_W + 2;
  localparam int FACTOR_W = 2 * FRAC_W + 1;
  localparam int PRODUCT_W = FACTOR_W + DIFF_W;
  localparam int POINT_W = COORD_W + WEIGHT_W + 1;  // q, 2^-20 pixel
  localparam int LINE_POINT_W = 2 * COORD_W + 2;  // p and the sums around it, 2^-32 pixel
  localparam int SCALED_W = LINE_POINT_W - FRAC_W;
  localparam int QUOT_W = COORD_W;  // row 16 quotient, |c| < 2^23
  localparam int COUNT_W = COORD_W + 2;
  localparam int OFFSET_W = COUNT_W + 1;
  localparam int SUM_W = OFFSET_W + 1;
  localparam int CLAMP_W = COORD_W + 2;
  localparam int SETUP_PROD_W = SIZE_W + CELL_RECIP_W;
  localparam logic [SETUP_PROD_W-1:0] HALF_STEP = SETUP_PROD_W'(128);
  localparam logic [SETUP_PROD_W-1:0] WEIGHT_LIMIT = SETUP_PROD_W'(1 << (FRAC_W + 8));
  localparam int DIV_RX = 0;
  localparam int DIV_RY = 1;
  localparam int DIV_COLS = 2;  // (out_w - 1) / cell_w, remainder ax
  localparam int NUM_DIVS = 3;
  localparam logic [VROW_W-1:0] ROW_ABOVE = VROW_W'(NUM_ROWS - 2);
  localparam logic [VROW_W-1:0] ROW_BOTTOM = VROW_W'(NUM_ROWS - 1);
  localparam logic signed [LINE_POINT_W-1:0] LINE_LO =
      -(LINE_POINT_W'(128) <<< 24) - LINE_POINT_W'(1 << 23);
  localparam logic [LINE_POINT_W-1:0] PIXEL_MASK = LINE_POINT_W'((1 << 24) - 1);
  localparam logic [LINE_POINT_W-1:0] WEIGHT_MASK = LINE_POINT_W'((1 << FRAC_W) - 1);
  localparam logic signed [SUM_W-1:0] COORD_MAX = SUM_W'(2 ** (COORD_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] COORD_MIN = -SUM_W'(2 ** (COORD_W - 1));

  logic bottom;  // vertex row 16, whose line leans on row 15 as stored

  assign bottom = (i_vrow == ROW_BOTTOM);

  // WEIGHTS OF THE LAST COLUMN AND ROW
  typedef enum logic [2:0] {
    SETUP_IDLE   = 3'd0,
    SETUP_LOAD   = 3'd1,
    SETUP_DIVIDE = 3'd2,
    SETUP_SCALE  = 3'd3,
    SETUP_CROSS  = 3'd4,
    SETUP_DONE   = 3'd5
  } setup_e;

  setup_e                    setup_r;
  logic   [      STEP_W-1:0] setup_step_r;
  logic   [   OUT_DIM_W-1:0] out_w_r;
  logic   [   OUT_DIM_W-1:0] out_h_r;
  logic   [      SIZE_W-1:0] divisor_r        [NUM_DIVS];
  logic   [     NUMER_W-1:0] numer_r          [NUM_DIVS];
  logic   [      SIZE_W-1:0] rem_r            [NUM_DIVS];
  logic   [     NUMER_W-1:0] quot_r           [NUM_DIVS];
  logic   [        SIZE_W:0] rem_shift        [NUM_DIVS];
  logic                      rem_ge           [NUM_DIVS];
  logic   [      SIZE_W-1:0] ay_r;
  logic   [       COL_W-1:0] last_col_r;  // I
  logic   [      FRAC_W-1:0] wx_r;
  logic   [      FRAC_W-1:0] wy_r;
  logic   [    FACTOR_W-2:0] wxy_r;
  logic   [      SIZE_W-1:0] cell_w;
  logic   [      SIZE_W-1:0] cell_h;
  logic   [      SIZE_W-1:0] ay;
  logic   [SETUP_PROD_W-1:0] wx_full;
  logic   [SETUP_PROD_W-1:0] wy_full;

  assign cell_w = SIZE_W'(({1'b0, out_w_r} + (OUT_DIM_W + 1)'(31)) >> 5);
  assign cell_h = SIZE_W'(({1'b0, out_h_r} + (OUT_DIM_W + 1)'(15)) >> 4);
  // ay is below cell_h, so it is formed modulo 2^9
  assign ay = SIZE_W'(out_h_r) - SIZE_W'(1) - SIZE_W'({cell_h, 4'd0}) + cell_h;
  assign wx_full = SETUP_PROD_W'(rem_r[DIV_COLS]) * SETUP_PROD_W'(quot_r[DIV_RX]) + HALF_STEP;
  assign wy_full = SETUP_PROD_W'(ay_r) * SETUP_PROD_W'(quot_r[DIV_RY]) + HALF_STEP;

  // Restoring divisions, one quotient bit per cycle, all three side by side.
  for (genvar k = 0; k < NUM_DIVS; k++) begin : g_setup_div
    assign rem_shift[k] = {rem_r[k], numer_r[k][NUMER_W-1]};
    assign rem_ge[k]    = rem_shift[k] >= {1'b0, divisor_r[k]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r      <= SETUP_IDLE;
      setup_step_r <= '0;
    end else if (i_start) begin
      setup_r <= SETUP_LOAD;
    end else begin
      case (setup_r)
        SETUP_LOAD: begin
          setup_r      <= SETUP_DIVIDE;
          setup_step_r <= '0;
        end
        SETUP_DIVIDE: begin
          setup_step_r <= setup_step_r + 1'b1;
          if (setup_step_r == STEP_W'(NUMER_W - 1)) begin
            setup_r <= SETUP_SCALE;
          end
        end
        SETUP_SCALE: setup_r <= SETUP_CROSS;
        SETUP_CROSS: setup_r <= SETUP_DONE;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      out_w_r <= i_out_w;
      out_h_r <= i_out_h;
    end
    case (setup_r)
      SETUP_LOAD: begin
        divisor_r[DIV_RX]   <= cell_w;
        divisor_r[DIV_RY]   <= cell_h;
        divisor_r[DIV_COLS] <= cell_w;
        numer_r[DIV_RX]     <= NUMER_W'(1 << 20) + NUMER_W'(cell_w >> 1);
        numer_r[DIV_RY]     <= NUMER_W'(1 << 20) + NUMER_W'(cell_h >> 1);
        numer_r[DIV_COLS]   <= NUMER_W'(out_w_r - 1'b1);
        for (int k = 0; k < NUM_DIVS; k++) begin
          rem_r[k]  <= '0;
          quot_r[k] <= '0;
        end
        ay_r <= ay;
      end
      SETUP_DIVIDE: begin
        for (int k = 0; k < NUM_DIVS; k++) begin
          if (rem_ge[k]) begin
            rem_r[k] <= SIZE_W'(rem_shift[k] - {1'b0, divisor_r[k]});
          end else begin
            rem_r[k] <= SIZE_W'(rem_shift[k]);
          end
          quot_r[k]  <= {quot_r[k][NUMER_W-2:0], rem_ge[k]};
          numer_r[k] <= numer_r[k] << 1;
        end
      end
      SETUP_SCALE: begin
        last_col_r <= COL_W'(quot_r[DIV_COLS]) + 1'b1;
        wx_r       <= FRAC_W'(wx_full >> 8);
        wy_r       <= FRAC_W'(wy_full >> 8);
      end
      SETUP_CROSS: begin
        wxy_r <= (FACTOR_W - 1)'(wx_r) * (FACTOR_W - 1)'(wy_r);
      end
      default: ;
    endcase
  end

  // LINE GATHER
  // Estimate 2 arrives in column order as the last step of iteration 2 writes it. Row 16
  // reads row 15 as stored at the same column.
  vertex_t                   above_rdata;
  logic                      g1_valid_r;
  logic        [  COL_W-1:0] g1_col_r;
  vertex_t                   g1_vtx_r;
  logic                      g2_valid_r;
  logic        [  COL_W-1:0] g2_col_r;
  logic signed [COORD_W-1:0] g2_e_r                    [NUM_AXES];
  logic signed [COORD_W-1:0] g2_b_r                    [NUM_AXES];
  logic signed [ DIFF_W-1:0] g2_diff                   [NUM_AXES];
  logic                      g2_read;  // column 0 to I
  logic                      g2_edge;  // column I
  logic signed [COORD_W-1:0] prev_b_r                  [NUM_AXES];
  logic signed [ DIFF_W-1:0] prev_diff_r               [NUM_AXES];
  logic signed [ DIFF_W-1:0] step_diff_r               [NUM_AXES];
  logic signed [COORD_W-1:0] e_min_r                   [NUM_AXES];
  logic signed [COORD_W-1:0] e_max_r                   [NUM_AXES];
  logic                      step_issue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_valid_r   <= 1'b0;
      g2_valid_r   <= 1'b0;
      step_issue_r <= 1'b0;
    end else begin
      g1_valid_r   <= i_line_valid;
      g2_valid_r   <= g1_valid_r;
      step_issue_r <= g2_edge;
    end
  end

  always_ff @(posedge i_clk) begin
    g1_col_r  <= i_line_col;
    g1_vtx_r  <= i_line_vtx;
    g2_col_r  <= g1_col_r;
    g2_e_r[0] <= g1_vtx_r.x;
    g2_e_r[1] <= g1_vtx_r.y;
    g2_b_r[0] <= bottom ? above_rdata.x : '0;
    g2_b_r[1] <= bottom ? above_rdata.y : '0;
  end

  assign g2_read = g2_valid_r && (g2_col_r <= last_col_r);
  assign g2_edge = g2_valid_r && (g2_col_r == last_col_r);

  for (genvar a = 0; a < NUM_AXES; a++) begin : g_diff
    assign g2_diff[a] = DIFF_W'(g2_e_r[a]) - DIFF_W'(g2_b_r[a]);
  end

  // steps into column I and the range of the read estimates
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_AXES; a++) begin
      if (g2_valid_r) begin
        prev_b_r[a]    <= g2_b_r[a];
        prev_diff_r[a] <= g2_diff[a];
      end
      if (g2_edge) begin
        step_diff_r[a] <= g2_diff[a] - prev_diff_r[a];
      end
      if (g2_read && ((g2_col_r == '0) || (g2_e_r[a] < e_min_r[a]))) begin
        e_min_r[a] <= g2_e_r[a];
      end
      if (g2_read && ((g2_col_r == '0) || (g2_e_r[a] > e_max_r[a]))) begin
        e_max_r[a] <= g2_e_r[a];
      end
    end
  end

  // LINE PRODUCTS
  // Each column below I gives w (e - b). Column I and the cycle after it give the terms of
  // p(I) beyond 4096 q(I - 1): wx times the step of b, and wx w times the step of e - b.
  typedef enum logic [1:0] {
    PRODUCT_POINT = 2'd0,
    PRODUCT_BASE  = 2'd1,
    PRODUCT_STEP  = 2'd2
  } product_e;

  typedef struct packed {
    product_e kind;
    logic     first;         // column 0
    logic     inner;         // column below I
    logic     next_to_edge;  // column I - 1
  } product_side_t;

  logic                          product_valid;
  product_side_t                 product_side;
  logic signed   [ FACTOR_W-1:0] product_factor;
  logic signed   [   DIFF_W-1:0] product_term   [NUM_AXES];
  logic                          product_done   [NUM_AXES];
  logic signed   [PRODUCT_W-1:0] product        [NUM_AXES];
  product_side_t                 side_line_r    [ MUL_LAT];
  logic signed   [  COORD_W-1:0] base_line_r    [ MUL_LAT] [NUM_AXES];
  logic          [ FACTOR_W-2:0] wxw;

  // wx w, with w = 4096 below row 16
  assign wxw = bottom ? wxy_r : {wx_r, FRAC_W'(0)};

  assign product_valid = g2_read || step_issue_r;

  always_comb begin
    product_side.first = (g2_col_r == '0);
    product_side.inner = (g2_col_r < last_col_r);
    product_side.next_to_edge = (g2_col_r == last_col_r - 1'b1);
    if (step_issue_r) begin
      product_side.kind = PRODUCT_STEP;
      product_factor    = FACTOR_W'(wxw);
      product_term      = step_diff_r;
    end else if (g2_edge) begin
      product_side.kind = PRODUCT_BASE;
      product_factor    = FACTOR_W'(wx_r);
      for (int a = 0; a < NUM_AXES; a++) begin
        product_term[a] = DIFF_W'(g2_b_r[a]) - DIFF_W'(prev_b_r[a]);
      end
    end else begin
      product_side.kind = PRODUCT_POINT;
      product_factor    = bottom ? FACTOR_W'(wy_r) : FACTOR_W'(1 << FRAC_W);
      product_term      = g2_diff;
    end
  end

  for (genvar a = 0; a < NUM_AXES; a++) begin : g_product
    kv_mul #(
        .A_W(FACTOR_W),
        .B_W(DIFF_W)
    ) u_mul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(product_valid),
        .i_a    (product_factor),
        .i_b    (product_term[a]),
        .o_valid(product_done[a]),
        .o_p    (product[a])
    );
  end

  always_ff @(posedge i_clk) begin
    side_line_r[0] <= product_side;
    base_line_r[0] <= g2_b_r;
    for (int k = 1; k < MUL_LAT; k++) begin
      side_line_r[k] <= side_line_r[k-1];
      base_line_r[k] <= base_line_r[k-1];
    end
  end

  // q of the column, and the terms of p(I) in units of 2^-32 pixel
  logic                             m1_valid_r;
  product_side_t                    m1_side_r;
  logic signed   [     POINT_W-1:0] m1_point_r [NUM_AXES];
  logic signed   [LINE_POINT_W-1:0] m1_term_r  [NUM_AXES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r <= 1'b0;
    end else begin
      m1_valid_r <= product_done[0];
    end
  end

  always_ff @(posedge i_clk) begin
    m1_side_r <= side_line_r[MUL_LAT-1];
    for (int a = 0; a < NUM_AXES; a++) begin
      m1_point_r[a] <= (POINT_W'(base_line_r[MUL_LAT-1][a]) <<< FRAC_W) + POINT_W'(product[a]);
      if (side_line_r[MUL_LAT-1].kind == PRODUCT_BASE) begin
        m1_term_r[a] <= LINE_POINT_W'(product[a]) <<< FRAC_W;
      end else begin
        m1_term_r[a] <= LINE_POINT_W'(product[a]);
      end
    end
  end

  // EXTREMES
  logic                           line_end_r;
  logic                           extremes_valid_r;
  logic signed [     POINT_W-1:0] point_min_r      [NUM_AXES];
  logic signed [     POINT_W-1:0] point_max_r      [NUM_AXES];
  logic signed [LINE_POINT_W-1:0] corner_r         [NUM_AXES];  // p(I)
  logic signed [LINE_POINT_W-1:0] low_r            [NUM_AXES];  // m
  logic signed [LINE_POINT_W-1:0] high_r           [NUM_AXES];  // M
  logic signed [LINE_POINT_W-1:0] point_low        [NUM_AXES];
  logic signed [LINE_POINT_W-1:0] point_high       [NUM_AXES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_end_r       <= 1'b0;
      extremes_valid_r <= 1'b0;
    end else begin
      line_end_r       <= m1_valid_r && (m1_side_r.kind == PRODUCT_STEP);
      extremes_valid_r <= line_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_AXES; a++) begin
      if (m1_valid_r && (m1_side_r.kind == PRODUCT_POINT) && m1_side_r.inner) begin
        if (m1_side_r.first || (m1_point_r[a] < point_min_r[a])) begin
          point_min_r[a] <= m1_point_r[a];
        end
        if (m1_side_r.first || (m1_point_r[a] > point_max_r[a])) begin
          point_max_r[a] <= m1_point_r[a];
        end
      end
      if (m1_valid_r && (m1_side_r.kind == PRODUCT_POINT) && m1_side_r.next_to_edge) begin
        corner_r[a] <= LINE_POINT_W'(m1_point_r[a]) <<< FRAC_W;
      end else if (m1_valid_r && (m1_side_r.kind != PRODUCT_POINT)) begin
        corner_r[a] <= corner_r[a] + m1_term_r[a];
      end
    end
  end

  for (genvar a = 0; a < NUM_AXES; a++) begin : g_extremes
    assign point_low[a]  = LINE_POINT_W'(point_min_r[a]) <<< FRAC_W;
    assign point_high[a] = LINE_POINT_W'(point_max_r[a]) <<< FRAC_W;
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_AXES; a++) begin
      low_r[a]  <= (corner_r[a] < point_low[a]) ? corner_r[a] : point_low[a];
      high_r[a] <= (corner_r[a] > point_high[a]) ? corner_r[a] : point_high[a];
    end
  end

  // OFFSET
  // Below row 16 the offset is the excess over K = 2^24 rounded up. Row 16 divides the
  // excess by 4096 and then by wy, rounding up each time.
  typedef enum logic [2:0] {
    OFFSET_IDLE   = 3'd0,
    OFFSET_SPLIT  = 3'd1,
    OFFSET_DIVIDE = 3'd2,
    OFFSET_ROUND  = 3'd3,
    OFFSET_SIGN   = 3'd4,
    OFFSET_CHECK  = 3'd5,
    OFFSET_READY  = 3'd6
  } offset_e;

  offset_e                        offset_state_r;
  logic        [      STEP_W-1:0] offset_step_r;
  logic                           ready_r;
  logic signed [LINE_POINT_W-1:0] line_hi        [NUM_AXES];
  logic signed [     CLAMP_W-1:0] clamp_hi       [NUM_AXES];
  logic                           below_r        [NUM_AXES];
  logic                           above_r        [NUM_AXES];
  logic        [LINE_POINT_W-1:0] excess_r       [NUM_AXES];
  logic        [LINE_POINT_W-1:0] excess_up      [NUM_AXES];  // rounded up to a multiple of 2^24
  logic        [LINE_POINT_W-1:0] excess_scaled  [NUM_AXES];
  logic        [    SCALED_W-1:0] scaled_r       [NUM_AXES];  // ceil(excess / 4096)
  logic        [    SCALED_W-1:0] scaled_up      [NUM_AXES];
  logic        [      QUOT_W-1:0] div_numer_r    [NUM_AXES];
  logic        [      FRAC_W-1:0] div_rem_r      [NUM_AXES];
  logic        [      QUOT_W-1:0] div_quot_r     [NUM_AXES];
  logic        [        FRAC_W:0] div_shift      [NUM_AXES];
  logic                           div_ge         [NUM_AXES];
  logic                           overflow_r     [NUM_AXES];
  logic        [     COUNT_W-1:0] count_r        [NUM_AXES];  // |c|
  logic        [LINE_POINT_W-1:0] span_r         [NUM_AXES];  // |c| K
  logic signed [    OFFSET_W-1:0] offset_r       [NUM_AXES];  // c
  logic signed [LINE_POINT_W-1:0] shift_r        [NUM_AXES];  // c K
  logic                           take_r         [NUM_AXES];
  logic signed [LINE_POINT_W-1:0] moved_low      [NUM_AXES];
  logic signed [LINE_POINT_W-1:0] moved_high     [NUM_AXES];
  logic signed [       SUM_W-1:0] moved_e_min    [NUM_AXES];
  logic signed [       SUM_W-1:0] moved_e_max    [NUM_AXES];

  // exact bounds of a line point whose rounded pixel lies inside
  assign clamp_hi[0] = CLAMP_W'({i_width, 8'd0}) - CLAMP_W'(128);
  assign clamp_hi[1] = CLAMP_W'({i_height, 8'd0}) - CLAMP_W'(128);
  assign line_hi[0]  = (LINE_POINT_W'(clamp_hi[0]) <<< 24) + LINE_POINT_W'(PIXEL_MASK >> 1);
  assign line_hi[1]  = (LINE_POINT_W'(clamp_hi[1]) <<< 24) + LINE_POINT_W'(PIXEL_MASK >> 1);

  for (genvar a = 0; a < NUM_AXES; a++) begin : g_offset
    assign excess_up[a]     = (excess_r[a] + PIXEL_MASK) & ~PIXEL_MASK;
    assign excess_scaled[a] = (excess_r[a] + WEIGHT_MASK) >> FRAC_W;
    assign scaled_up[a]     = scaled_r[a] + SCALED_W'(wy_r) - SCALED_W'(div_rem_r[a]);
    assign div_shift[a]     = {div_rem_r[a], div_numer_r[a][QUOT_W-1]};
    assign div_ge[a]        = div_shift[a] >= {1'b0, wy_r};
    assign moved_low[a]     = low_r[a] + shift_r[a];
    assign moved_high[a]    = high_r[a] + shift_r[a];
    assign moved_e_min[a]   = SUM_W'(e_min_r[a]) + SUM_W'(offset_r[a]);
    assign moved_e_max[a]   = SUM_W'(e_max_r[a]) + SUM_W'(offset_r[a]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_state_r <= OFFSET_IDLE;
      offset_step_r  <= '0;
      ready_r        <= 1'b0;
    end else if (i_start) begin
      offset_state_r <= OFFSET_IDLE;
      ready_r        <= 1'b0;
    end else begin
      case (offset_state_r)
        OFFSET_IDLE: begin
          if (extremes_valid_r) begin
            offset_state_r <= OFFSET_SPLIT;
          end
        end
        OFFSET_SPLIT: begin
          offset_state_r <= bottom ? OFFSET_DIVIDE : OFFSET_SIGN;
          offset_step_r  <= '0;
          ready_r        <= !bottom;
        end
        OFFSET_DIVIDE: begin
          offset_step_r <= offset_step_r + 1'b1;
          if (offset_step_r == STEP_W'(QUOT_W - 1)) begin
            offset_state_r <= OFFSET_ROUND;
          end
        end
        OFFSET_ROUND: begin
          offset_state_r <= OFFSET_SIGN;
          ready_r        <= 1'b1;
        end
        OFFSET_SIGN:  offset_state_r <= OFFSET_CHECK;
        OFFSET_CHECK: offset_state_r <= OFFSET_READY;
        default:      ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_AXES; a++) begin
      case (offset_state_r)
        OFFSET_IDLE: begin
          below_r[a] <= (low_r[a] < LINE_LO);
          above_r[a] <= (high_r[a] > line_hi[a]);
          if (low_r[a] < LINE_LO) begin
            excess_r[a] <= LINE_POINT_W'(LINE_LO - low_r[a]);
          end else begin
            excess_r[a] <= LINE_POINT_W'(high_r[a] - line_hi[a]);
          end
        end
        OFFSET_SPLIT: begin
          count_r[a]     <= COUNT_W'(excess_up[a] >> 24);
          span_r[a]      <= excess_up[a];
          overflow_r[a]  <= 1'b0;
          scaled_r[a]    <= SCALED_W'(excess_scaled[a]);
          div_numer_r[a] <= QUOT_W'(excess_scaled[a]);
          div_rem_r[a]   <= FRAC_W'(excess_scaled[a] >> QUOT_W);
          div_quot_r[a]  <= '0;
          if (bottom && (below_r[a] || above_r[a])) begin
            overflow_r[a] <= ((excess_scaled[a] >> QUOT_W) >= LINE_POINT_W'(wy_r));
          end
        end
        OFFSET_DIVIDE: begin
          div_rem_r[a] <= div_ge[a] ? FRAC_W'(div_shift[a] - {1'b0, wy_r}) : FRAC_W'(div_shift[a]);
          div_quot_r[a] <= {div_quot_r[a][QUOT_W-2:0], div_ge[a]};
          div_numer_r[a] <= div_numer_r[a] << 1;
        end
        OFFSET_ROUND: begin
          // c wy is ceil(excess / 4096) rounded up to a multiple of wy
          count_r[a] <= COUNT_W'(div_quot_r[a]) + COUNT_W'(div_rem_r[a] != '0);
          if (div_rem_r[a] != '0) begin
            span_r[a] <= LINE_POINT_W'(scaled_up[a]) <<< FRAC_W;
          end else begin
            span_r[a] <= LINE_POINT_W'(scaled_r[a]) <<< FRAC_W;
          end
        end
        OFFSET_SIGN: begin
          if (below_r[a]) begin
            offset_r[a] <= OFFSET_W'(count_r[a]);
            shift_r[a]  <= span_r[a];
          end else if (above_r[a]) begin
            offset_r[a] <= -OFFSET_W'(count_r[a]);
            shift_r[a]  <= -span_r[a];
          end else begin
            offset_r[a] <= '0;
            shift_r[a]  <= '0;
          end
        end
        OFFSET_CHECK: begin
          take_r[a] <= (moved_low[a] >= LINE_LO) && (moved_high[a] <= line_hi[a]) && !overflow_r[a]
                     && (moved_e_min[a] >= COORD_MIN) && (moved_e_max[a] <= COORD_MAX);
        end
        default: ;
      endcase
    end
  end

  // The engine's first limit step reaches this module three cycles after it sees ready, and
  // reads the offset there and the check a cycle later, so ready is raised with the sign step.
  assign o_ready = ready_r;

  // LIMIT STEP
  // Estimate 2 is read at issue and stored LIMIT_LAT cycles later, moved by the offset or
  // clamped into the source on each axis.
  function automatic logic signed [COORD_W-1:0] clamp_coord(input logic signed [COORD_W-1:0] value,
                                                            input logic signed [CLAMP_W-1:0] high);
    if (CLAMP_W'(value) < -CLAMP_W'(128)) begin
      return -COORD_W'(128);
    end else if (CLAMP_W'(value) > high) begin
      return COORD_W'(high);
    end
    return value;
  endfunction

  function automatic logic signed [COORD_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > COORD_MAX) begin
      return COORD_W'(COORD_MAX);
    end else if (value < COORD_MIN) begin
      return COORD_W'(COORD_MIN);
    end
    return COORD_W'(value);
  endfunction

  logic                      l1_valid_r;
  logic        [  COL_W-1:0] l1_col_r;
  logic signed [  SUM_W-1:0] l1_sum_r   [NUM_AXES];
  logic signed [COORD_W-1:0] l1_clamp_r [NUM_AXES];
  logic signed [COORD_W-1:0] limit_e    [NUM_AXES];
  logic                      l2_valid_r;
  logic        [  COL_W-1:0] l2_col_r;
  logic signed [COORD_W-1:0] l2_coord_r [NUM_AXES];

  assign limit_e[0] = i_x;
  assign limit_e[1] = i_y;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r <= 1'b0;
      l2_valid_r <= 1'b0;
    end else begin
      l1_valid_r <= i_issue;
      l2_valid_r <= l1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    l1_col_r <= i_col;
    l2_col_r <= l1_col_r;
    for (int a = 0; a < NUM_AXES; a++) begin
      l1_sum_r[a]   <= SUM_W'(limit_e[a]) + SUM_W'(offset_r[a]);
      l1_clamp_r[a] <= clamp_coord(limit_e[a], clamp_hi[a]);
      l2_coord_r[a] <= take_r[a] ? saturate(l1_sum_r[a]) : l1_clamp_r[a];
    end
  end

  // STORED VERTEX
  logic                      limit_store_r;
  logic    [      COL_W-1:0] limit_col_r;
  logic    [RING_ADDR_W-1:0] limit_addr_r;
  vertex_t                   limit_vtx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_store_r <= 1'b0;
    end else begin
      limit_store_r <= l2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    limit_col_r   <= l2_col_r;
    limit_addr_r  <= i_addr_base + RING_ADDR_W'(l2_col_r);
    limit_vtx_r.x <= l2_coord_r[0];
    limit_vtx_r.y <= l2_coord_r[1];
  end

  assign o_store = limit_store_r;
  assign o_col   = limit_col_r;
  assign o_addr  = limit_addr_r;
  assign o_vtx   = limit_vtx_r;

  // ROW 15 AS STORED
  kv_ram_1r1w #(
      .WIDTH(VERTEX_W),
      .DEPTH(RING_DEPTH)
  ) u_row_above (
      .i_clk    (i_clk),
      .i_wr_en  (limit_store_r && (i_vrow == ROW_ABOVE)),
      .i_wr_addr(limit_addr_r),
      .i_wr_data(limit_vtx_r),
      .i_rd_en  (i_line_valid && bottom),
      .i_rd_addr(i_addr_base + RING_ADDR_W'(i_line_col)),
      .o_rd_data(above_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_limit_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> ##(LIMIT_LAT-2) limit_store_r);
  a_offset_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> (offset_state_r == OFFSET_READY));
  a_weights_before_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_valid |-> (setup_r == SETUP_DONE));
  a_columns_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (setup_r == SETUP_SCALE) |-> (quot_r[DIV_COLS] < NUMER_W'(NUM_COLS - 1)) && (ay_r < cell_h));
  a_weights_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (setup_r == SETUP_SCALE) |-> (wx_full < WEIGHT_LIMIT) && (wy_full < WEIGHT_LIMIT));
  a_row_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (offset_state_r == OFFSET_SPLIT) && bottom |-> (wy_r != '0));
  a_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (offset_state_r == OFFSET_DIVIDE) |-> !overflow_r[0] && !overflow_r[1]);
  a_one_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    extremes_valid_r |-> (offset_state_r == OFFSET_IDLE));

  // Below row 16, every line point of the stored row lies inside the rounding bounds: the
  // vertices of columns 0 to I - 1, and column I blended with the column before.
  logic signed [COORD_W-1:0] stored_prev_r[NUM_AXES];
  logic signed [COORD_W-1:0] stored_coord [NUM_AXES];
  longint                    stored_point [NUM_AXES];
  logic                      point_inside [NUM_AXES];

  always_ff @(posedge i_clk) begin
    if (limit_store_r) begin
      stored_prev_r[0] <= limit_vtx_r.x;
      stored_prev_r[1] <= limit_vtx_r.y;
    end
  end

  assign stored_coord[0] = limit_vtx_r.x;
  assign stored_coord[1] = limit_vtx_r.y;

  always_comb begin
    for (int a = 0; a < NUM_AXES; a++) begin
      if (limit_col_r == last_col_r) begin
        stored_point[a] = 4096 * ((4096 - longint'(wx_r)) * longint'(stored_prev_r[a])
                                  + longint'(wx_r) * longint'(stored_coord[a]));
      end else begin
        stored_point[a] = longint'(stored_coord[a]) * (longint'(1) << 24);
      end
      point_inside[a] = (stored_point[a] >= longint'(LINE_LO))
                       && (stored_point[a] <= longint'(line_hi[a]));
    end
  end

  a_line_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    limit_store_r && !bottom && (limit_col_r <= last_col_r) |-> point_inside[0] && point_inside[1]);
`endif

endmodule
