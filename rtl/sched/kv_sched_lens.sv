// Lens table check of one stream: table rules, crop edges moved by the table, extents and footprint bound.
module kv_sched_lens
  import kv_pkg::*;
  import kv_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // check request, held from the start until the result is taken
    input logic                  i_run,
    input stream_cfg_t           i_bank,
    input src_cfg_t              i_src,
    input logic [SOURCE_W-1:0]   i_source,

    // table reads, one in each slot of this stream
    input  logic       i_slot,
    output logic       o_rd_valid,
    output lens_rd_t   o_rd,
    input  lens_word_t i_rd_data,

    // result
    output logic                  o_done,
    output logic                  o_ok,
    output logic [LENS_EXT_W-1:0] o_ex,
    output logic [LENS_EXT_W-1:0] o_ey,
    output logic [      FP_W-1:0] o_footprint
);

  localparam int WIDE_W = 64;  // setup products
  localparam int POS_W = 26;  // Q16.8 crop edge positions, within +/-2^25
  localparam int GRID_W = 38;  // Q.32 grid positions up to 32 cells
  localparam int WT_W = 18;  // signed weight, 0 to 65536
  localparam int DIFF_W = LENS_OFF_W + 1;
  localparam int LERP_W = DIFF_W + WT_W;
  localparam int H_W = 28;  // Q.16 pixels after the first lerp, a blend of two words
  localparam int HD_W = H_W + 1;
  localparam int CORNER_W = HD_W + WT_W;
  localparam int OFF_W = 24;  // Q16.8 pixels
  localparam int ALONG_W = OFF_W + LENS_SCALE_W + 1;
  localparam int AOFF_W = 20;  // an offset along an edge is within +/-2^18 in Q.8
  localparam int SUM_W = 52;  // Q.32 sums along an edge
  localparam int RET_LAT = LENS_RD_LAT + 2;  // request and word registered in kv_sched
  localparam int NUM_OPS = 16;
  localparam int OP_W = 4;
  localparam int OP_SPACE = 8;  // cycles per setup product
  localparam int OP_CNT_W = 3;
  localparam logic [GRID_W-1:0] GRID_X_END = GRID_W'(MESH_CELLS_X) << 32;
  localparam logic [GRID_W-1:0] GRID_Y_END = GRID_W'(MESH_CELLS_Y) << 32;
  localparam logic [LENS_STRETCH_W-1:0] STRETCH_MAX = 16'h8000;
  localparam int K_W = 6;  // grid index along an edge

  typedef enum logic [1:0] {
    PASS_LEFT   = 2'd0,
    PASS_RIGHT  = 2'd1,
    PASS_TOP    = 2'd2,
    PASS_BOTTOM = 2'd3
  } pass_e;

  // OPERANDS
  // The check starts when i_run rises, and everything stops while it is low.
  logic                               busy_r;
  logic                               start;
  logic                               cancel;

  assign start  = i_run && !busy_r;
  assign cancel = !i_run;

  // Only the crop, scales and sizes of the bank, and the size, format and lens
  // fields of the source, take part.
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t                        bank_r;
  src_cfg_t                           src_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                [SOURCE_W-1:0] source_r;

  always_ff @(posedge i_clk) begin
    if (start) begin
      bank_r   <= i_bank;
      src_r    <= i_src;
      source_r <= i_source;
    end
  end

  // SETUP PRODUCTS
  // One product every eight cycles through a shared multiplier, so each result
  // is captured before the product that uses it is formed.
  logic                               setup_r;
  logic                [    OP_W-1:0] op_r;
  logic                [OP_CNT_W-1:0] op_count_r;
  logic                               op_issue;
  logic signed         [       31:0] op_a;
  logic signed         [       31:0] op_b;
  logic                               mul_valid;
  logic signed         [WIDE_W-1:0]  mul_p;
  logic                [    OP_W-1:0] op_out_r;

  // setup results
  // The spans need 32 bits of the product.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [WIDE_W-1:0] span_x_r;  // scale_x (2 out_w - 1), Q.16
  logic signed [WIDE_W-1:0] span_y_r;
  // verilator lint_on UNUSEDSIGNAL
  logic        [GRID_W-1:0] tx_left_r;
  logic        [GRID_W-1:0] tx_right_r;
  logic        [GRID_W-1:0] ty_top_r;
  logic        [GRID_W-1:0] ty_bottom_r;
  logic        [WIDE_W-1:0] lim_x_r;  // W lens_scale_x, Q.24
  logic        [WIDE_W-1:0] lim_y_r;
  logic        [      27:0] kxx_r;  // stretch in pixels per pixel, Q.16 rounded up
  logic        [      27:0] kxy_r;
  logic        [      27:0] kyx_r;
  logic        [      27:0] kyy_r;
  // The terms of R and B stay below 2^53.
  // verilator lint_off UNUSEDSIGNAL
  logic        [WIDE_W-1:0] rows_v_r;  // Q.32 terms of R and B
  logic        [WIDE_W-1:0] rows_h_r;
  logic        [WIDE_W-1:0] bytes_h_r;
  logic        [WIDE_W-1:0] bytes_v_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                     setup_done_r;

  // crop edges at rest, Q.17 before rounding
  logic signed [     39:0] crop_x17;
  logic signed [     39:0] crop_y17;
  logic signed [ POS_W-1:0] x_left;
  logic signed [ POS_W-1:0] x_right;
  logic signed [ POS_W-1:0] y_top;
  logic signed [ POS_W-1:0] y_bottom;
  logic signed [ POS_W-1:0] x_left_nxt;
  logic signed [ POS_W-1:0] x_right_nxt;
  logic signed [ POS_W-1:0] y_top_nxt;
  logic signed [ POS_W-1:0] y_bottom_nxt;
  logic        [     23:0] sum_v;  // 16 sy + 8 sx, Q.16
  logic        [     24:0] sum_h;  // 128 sx + sy
  logic        [     24:0] sum_hb;  // 128 sx + 2 sy

  always_comb begin
    crop_x17 = (40'(signed'(bank_r.crop_x)) <<< 9) - 40'sd65536;
    crop_y17 = (40'(signed'(bank_r.crop_y)) <<< 9) - 40'sd65536;
    x_left_nxt   = POS_W'((crop_x17 + $signed({22'd0, bank_r.scale_x}) + 40'sd256) >>> 9);
    x_right_nxt  = POS_W'((crop_x17 + 40'(span_x_r) + 40'sd256) >>> 9);
    y_top_nxt    = POS_W'((crop_y17 + $signed({22'd0, bank_r.scale_y}) + 40'sd256) >>> 9);
    y_bottom_nxt = POS_W'((crop_y17 + 40'(span_y_r) + 40'sd256) >>> 9);
    sum_v    = (24'(bank_r.scale_y) << 4) + (24'(bank_r.scale_x) << 3);
    sum_h    = (25'(bank_r.scale_x) << 7) + 25'(bank_r.scale_y);
    sum_hb   = (25'(bank_r.scale_x) << 7) + (25'(bank_r.scale_y) << 1);
  end

  // The positions settle one cycle after the spans, well before op 2 uses them.
  always_ff @(posedge i_clk) begin
    x_left   <= x_left_nxt;
    x_right  <= x_right_nxt;
    y_top    <= y_top_nxt;
    y_bottom <= y_bottom_nxt;
  end

  always_comb begin
    op_a = '0;
    op_b = '0;
    case (op_r)
      4'd0: begin
        op_a = 32'(bank_r.scale_x);
        op_b = (32'(bank_r.out_w) << 1) - 32'd1;
      end
      4'd1: begin
        op_a = 32'(bank_r.scale_y);
        op_b = (32'(bank_r.out_h) << 1) - 32'd1;
      end
      4'd2: begin
        op_a = 32'(x_left) + 32'sd128;
        op_b = 32'(src_r.lens_scale_x);
      end
      4'd3: begin
        op_a = 32'(x_right) + 32'sd128;
        op_b = 32'(src_r.lens_scale_x);
      end
      4'd4: begin
        op_a = 32'(y_top) + 32'sd128;
        op_b = 32'(src_r.lens_scale_y);
      end
      4'd5: begin
        op_a = 32'(y_bottom) + 32'sd128;
        op_b = 32'(src_r.lens_scale_y);
      end
      4'd6: begin
        op_a = 32'(src_r.width);
        op_b = 32'(src_r.lens_scale_x);
      end
      4'd7: begin
        op_a = 32'(src_r.height);
        op_b = 32'(src_r.lens_scale_y);
      end
      4'd8: begin
        op_a = 32'(src_r.lens_stretch.xx);
        op_b = 32'(src_r.lens_scale_x);
      end
      4'd9: begin
        op_a = 32'(src_r.lens_stretch.xy);
        op_b = 32'(src_r.lens_scale_y);
      end
      4'd10: begin
        op_a = 32'(src_r.lens_stretch.yx);
        op_b = 32'(src_r.lens_scale_x);
      end
      4'd11: begin
        op_a = 32'(src_r.lens_stretch.yy);
        op_b = 32'(src_r.lens_scale_y);
      end
      4'd12: begin
        op_a = 32'(sum_v);
        op_b = 32'(kyy_r) + 32'h10000;
      end
      4'd13: begin
        op_a = 32'(sum_h);
        op_b = 32'(kyx_r);
      end
      4'd14: begin
        op_a = 32'(sum_hb);
        op_b = 32'(kxx_r) + 32'h10000;
      end
      default: begin
        op_a = 32'(sum_v);
        op_b = 32'(kxy_r);
      end
    endcase
    op_issue = setup_r && (op_count_r == '0);
  end

  kv_mul #(
      .A_W(32),
      .B_W(32)
  ) u_setup_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(op_issue),
      .i_a    (op_a),
      .i_b    (op_b),
      .o_valid(mul_valid),
      .o_p    (mul_p)
  );

  // grid position, clamped to the grid
  function automatic logic [GRID_W-1:0] grid_clamp(input logic signed [WIDE_W-1:0] p,
                                                   input logic [GRID_W-1:0] limit);
    if (p < 0) begin
      return '0;
    end
    if (p > WIDE_W'(limit)) begin
      return limit;
    end
    return GRID_W'(p);
  endfunction

  // stretch in pixels per pixel, Q.16 rounded up
  function automatic logic [27:0] stretch_px(input logic signed [WIDE_W-1:0] p);
    return 28'((p + WIDE_W'(13'h1fff)) >>> 13);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r      <= 1'b0;
      op_r         <= '0;
      op_count_r   <= '0;
      setup_done_r <= 1'b0;
    end else begin
      if (cancel || start) begin
        setup_r      <= start;
        op_r         <= '0;
        op_count_r   <= '0;
        setup_done_r <= 1'b0;
      end else if (setup_r) begin
        op_count_r <= op_count_r + 1'b1;
        if (op_count_r == OP_CNT_W'(OP_SPACE - 1)) begin
          op_r <= op_r + 1'b1;
          if (op_r == OP_W'(NUM_OPS - 1)) begin
            setup_r      <= 1'b0;
            setup_done_r <= 1'b1;
          end
        end
      end
    end
  end

  // The product returns MUL_LAT cycles after its issue, well inside its slot.
  always_ff @(posedge i_clk) begin
    if (op_issue) begin
      op_out_r <= op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_valid) begin
      case (op_out_r)
        4'd0: span_x_r <= mul_p;
        4'd1: span_y_r <= mul_p;
        4'd2: tx_left_r <= grid_clamp(mul_p, GRID_X_END);
        4'd3: tx_right_r <= grid_clamp(mul_p, GRID_X_END);
        4'd4: ty_top_r <= grid_clamp(mul_p, GRID_Y_END);
        4'd5: ty_bottom_r <= grid_clamp(mul_p, GRID_Y_END);
        4'd6: lim_x_r <= mul_p;
        4'd7: lim_y_r <= mul_p;
        4'd8: kxx_r <= stretch_px(mul_p);
        4'd9: kxy_r <= stretch_px(mul_p);
        4'd10: kyx_r <= stretch_px(mul_p);
        4'd11: kyy_r <= stretch_px(mul_p);
        4'd12: rows_v_r <= mul_p;
        4'd13: rows_h_r <= mul_p;
        4'd14: bytes_h_r <= mul_p;
        default: bytes_v_r <= mul_p;
      endcase
    end
  end

  // CELLS OF THE EDGES
  logic [K_W-1:0] a_left;
  logic [K_W-1:0] a_right;
  logic [K_W-1:0] b_top;
  logic [K_W-1:0] b_bottom;
  logic [ WT_W-1:0] u_left;
  logic [ WT_W-1:0] u_right;
  logic [ WT_W-1:0] v_top;
  logic [ WT_W-1:0] v_bottom;

  // The fraction of the position does not pick the cell.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [K_W-1:0] cell_of(input logic [GRID_W-1:0] t, input int last);
    logic [GRID_W-33:0] whole;
    whole = t[GRID_W-1:32];
    return (whole > (GRID_W - 32)'(last)) ? K_W'(last) : K_W'(whole);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [WT_W-1:0] weight_of(input logic [GRID_W-1:0] t,
                                                input logic [K_W-1:0] index);
    logic [GRID_W-1:0] rest;
    rest = t - (GRID_W'(index) << 32);
    return WT_W'(rest >> 16);
  endfunction

  // Registered a cycle after the grid positions, before the reads begin.
  always_ff @(posedge i_clk) begin
    a_left   <= cell_of(tx_left_r, MESH_CELLS_X - 1);
    a_right  <= cell_of(tx_right_r, MESH_CELLS_X - 1);
    b_top    <= cell_of(ty_top_r, MESH_CELLS_Y - 1);
    b_bottom <= cell_of(ty_bottom_r, MESH_CELLS_Y - 1);
    u_left   <= weight_of(tx_left_r, cell_of(tx_left_r, MESH_CELLS_X - 1));
    u_right  <= weight_of(tx_right_r, cell_of(tx_right_r, MESH_CELLS_X - 1));
    v_top    <= weight_of(ty_top_r, cell_of(ty_top_r, MESH_CELLS_Y - 1));
    v_bottom <= weight_of(ty_bottom_r, cell_of(ty_bottom_r, MESH_CELLS_Y - 1));
  end

  // READS
  // The vertical edges read the column pair of their cell on every row from the
  // top cell to the row below the bottom cell, and the horizontal edges read the
  // row pair of their cell on every column line strictly inside the crop.
  // Positions become valid six products into the setup.
  logic              reading_r;
  logic              read_end_r;
  pass_e             pass_r;
  logic    [K_W-1:0] k_r;
  logic              half_r;
  logic              positions_ready;
  logic              pass_empty;
  logic    [K_W-1:0] k_last;
  logic              issue;
  logic    [K_W-1:0] col;
  logic    [K_W-1:0] row;

  assign positions_ready = setup_done_r || (setup_r && (op_r > OP_W'(6)));

  function automatic logic [K_W-1:0] pass_first(input pass_e pass, input logic [K_W-1:0] top,
                                                input logic [K_W-1:0] left);
    return ((pass == PASS_LEFT) || (pass == PASS_RIGHT)) ? top : left + 1'b1;
  endfunction

  always_comb begin
    k_last     = ((pass_r == PASS_LEFT) || (pass_r == PASS_RIGHT)) ? b_bottom + 1'b1 : a_right;
    pass_empty = ((pass_r == PASS_TOP) || (pass_r == PASS_BOTTOM)) && (a_right == a_left);
    issue      = i_run && reading_r && i_slot && !pass_empty;
    case (pass_r)
      PASS_LEFT: begin
        col = a_left + K_W'(half_r);
        row = k_r;
      end
      PASS_RIGHT: begin
        col = a_right + K_W'(half_r);
        row = k_r;
      end
      PASS_TOP: begin
        col = k_r;
        row = b_top + K_W'(half_r);
      end
      default: begin
        col = k_r;
        row = b_bottom + K_W'(half_r);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r  <= 1'b0;
      read_end_r <= 1'b0;
      pass_r     <= PASS_LEFT;
      k_r        <= '0;
      half_r     <= 1'b0;
    end else if (cancel || (start)) begin
      reading_r  <= 1'b0;
      read_end_r <= 1'b0;
      pass_r     <= PASS_LEFT;
      half_r     <= 1'b0;
    end else if (!reading_r && !read_end_r && positions_ready) begin
      reading_r <= 1'b1;
      k_r       <= b_top;
    end else if (reading_r && i_slot) begin
      if (pass_empty || (half_r && (k_r == k_last))) begin
        half_r <= 1'b0;
        if (pass_r == PASS_BOTTOM) begin
          reading_r  <= 1'b0;
          read_end_r <= 1'b1;
        end else begin
          pass_r <= pass_e'(pass_r + 1'b1);
          k_r    <= pass_first(pass_e'(pass_r + 1'b1), b_top, a_left);
        end
      end else begin
        half_r <= !half_r;
        if (half_r) begin
          k_r <= k_r + 1'b1;
        end
      end
    end
  end

  assign o_rd_valid = issue;
  always_comb begin
    o_rd        = '0;
    o_rd.source = source_r;
    o_rd.bank   = src_r.lens_bank;
    o_rd.index  = LENS_INDEX_W'(row) * LENS_INDEX_W'(LENS_GRID_X) + LENS_INDEX_W'(col);
  end

  // RETURNED WORDS
  logic       [RET_LAT-1:0] ret_valid_r;
  pass_e                    ret_pass_r [RET_LAT];
  logic       [    K_W-1:0] ret_k_r    [RET_LAT];
  logic       [RET_LAT-1:0] ret_half_r;
  lens_word_t               word0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      ret_valid_r <= '0;
    end else begin
      ret_valid_r <= {ret_valid_r[RET_LAT-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    ret_pass_r[0] <= pass_r;
    ret_k_r[0]    <= k_r;
    ret_half_r[0] <= half_r;
    for (int i = 1; i < RET_LAT; i++) begin
      ret_pass_r[i] <= ret_pass_r[i-1];
      ret_k_r[i]    <= ret_k_r[i-1];
      ret_half_r[i] <= ret_half_r[i-1];
    end
    if (ret_valid_r[RET_LAT-1] && !ret_half_r[RET_LAT-1]) begin
      word0_r <= i_rd_data;
    end
  end

  // FIRST LERP
  // Vertical edges interpolate across with u, horizontal edges down with v.
  logic                     lerp_issue;
  logic signed [WT_W-1:0]   lerp_weight;
  logic signed [DIFF_W-1:0] diff_x;
  logic signed [DIFF_W-1:0] diff_y;
  logic                     lerp_valid;
  logic signed [LERP_W-1:0] lerp_x;
  logic signed [LERP_W-1:0] lerp_y;
  logic                     lerp_y_valid;

  always_comb begin
    lerp_issue = ret_valid_r[RET_LAT-1] && ret_half_r[RET_LAT-1];
    case (ret_pass_r[RET_LAT-1])
      PASS_LEFT:  lerp_weight = u_left;
      PASS_RIGHT: lerp_weight = u_right;
      PASS_TOP:   lerp_weight = v_top;
      default:    lerp_weight = v_bottom;
    endcase
    diff_x = DIFF_W'(i_rd_data.dx) - DIFF_W'(word0_r.dx);
    diff_y = DIFF_W'(i_rd_data.dy) - DIFF_W'(word0_r.dy);
  end

  kv_mul #(
      .A_W(DIFF_W),
      .B_W(WT_W)
  ) u_lerp_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lerp_issue),
      .i_a    (diff_x),
      .i_b    (lerp_weight),
      .o_valid(lerp_valid),
      .o_p    (lerp_x)
  );

  kv_mul #(
      .A_W(DIFF_W),
      .B_W(WT_W)
  ) u_lerp_y (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lerp_issue),
      .i_a    (diff_y),
      .i_b    (lerp_weight),
      .o_valid(lerp_y_valid),
      .o_p    (lerp_y)
  );

  pass_e                  lp_pass_r[MUL_LAT];
  logic       [  K_W-1:0] lp_k_r   [MUL_LAT];
  lens_word_t             lp_word_r[MUL_LAT];

  always_ff @(posedge i_clk) begin
    lp_pass_r[0] <= ret_pass_r[RET_LAT-1];
    lp_k_r[0]    <= ret_k_r[RET_LAT-1];
    lp_word_r[0] <= word0_r;
    for (int i = 1; i < MUL_LAT; i++) begin
      lp_pass_r[i] <= lp_pass_r[i-1];
      lp_k_r[i]    <= lp_k_r[i-1];
      lp_word_r[i] <= lp_word_r[i-1];
    end
  end

  // h = (P0 2^16 + w (P1 - P0)) >>> 5, Q.16 pixels. The offset on a grid line,
  // (h + 128) >>> 8, is formed from the same sum in parallel.
  logic signed [ H_W+7:0] blend_x;
  logic signed [ H_W+7:0] blend_y;
  logic signed [ H_W-1:0] h_x;
  logic signed [ H_W-1:0] h_y;
  logic signed [OFF_W-1:0] h_line_x;
  logic signed [OFF_W-1:0] h_line_y;
  pass_e                  h_pass;
  logic        [  K_W-1:0] h_k;

  always_comb begin
    blend_x  = ((H_W + 8)'(lp_word_r[MUL_LAT-1].dx) <<< 16) + (H_W + 8)'(lerp_x);
    blend_y  = ((H_W + 8)'(lp_word_r[MUL_LAT-1].dy) <<< 16) + (H_W + 8)'(lerp_y);
    h_x      = H_W'(blend_x >>> 5);
    h_y      = H_W'(blend_y >>> 5);
    h_line_x = OFF_W'((blend_x + (H_W + 8)'(4096)) >>> 13);
    h_line_y = OFF_W'((blend_y + (H_W + 8)'(4096)) >>> 13);
    h_pass = lp_pass_r[MUL_LAT-1];
    h_k    = lp_k_r[MUL_LAT-1];
  end

  // POINTS
  logic                  point_valid_r;
  pass_e                 point_pass_r;
  logic        [K_W-1:0] point_k_r;
  logic signed [H_W-1:0] h_x_r;
  logic signed [H_W-1:0] h_y_r;
  logic signed [H_W-1:0] hprev_x_r;
  logic signed [H_W-1:0] hprev_y_r;
  logic signed [OFF_W-1:0] line_dx;
  logic signed [OFF_W-1:0] line_dy;
  logic                    point_vertical_r;
  logic                    point_inward_r;  // left and top edges move outward by -d
  logic signed [POS_W-1:0] point_edge_r;  // the edge's own coordinate

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      point_valid_r <= 1'b0;
    end else begin
      point_valid_r <= lerp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lerp_valid) begin
      point_pass_r <= h_pass;
      point_k_r    <= h_k;
      h_x_r        <= h_x;
      h_y_r        <= h_y;
      hprev_x_r    <= h_x_r;
      hprev_y_r    <= h_y_r;
      line_dx      <= h_line_x;
      line_dy      <= h_line_y;
      point_vertical_r <= (h_pass == PASS_LEFT) || (h_pass == PASS_RIGHT);
      point_inward_r   <= (h_pass == PASS_LEFT) || (h_pass == PASS_TOP);
      case (h_pass)
        PASS_LEFT:   point_edge_r <= x_left;
        PASS_RIGHT:  point_edge_r <= x_right;
        PASS_TOP:    point_edge_r <= y_top;
        default:     point_edge_r <= y_bottom;
      endcase
    end
  end

  // A vertical edge crosses row line k strictly between its ends, a horizontal
  // edge column line k. The offset on a line is h rounded to Q.8.
  logic                      vertical;
  logic                      line_cross;
  logic        [GRID_W-1:0]  line_pos;
  logic                      corner_top;
  logic                      corner_bottom;

  always_comb begin
    vertical = point_vertical_r;
    line_pos = GRID_W'(point_k_r) << 32;
    if (vertical) begin
      line_cross = (line_pos > ty_top_r) && (line_pos < ty_bottom_r);
    end else begin
      line_cross = (line_pos > tx_left_r) && (line_pos < tx_right_r);
    end
    corner_top    = point_valid_r && vertical && (point_k_r == b_top + 1'b1);
    corner_bottom = point_valid_r && vertical && (point_k_r == b_bottom + 1'b1);
  end

  // position along the edge: k 2^32 + off lens_scale, Q.32 grid cells
  logic        [   K_W-1:0]   al_k_r       [MUL_LAT];
  logic                       along_issue;
  logic signed [AOFF_W-1:0]   along_off;
  logic [LENS_SCALE_W-1:0]      along_scale;
  logic                       along_valid;
  logic signed [  SUM_W-1:0]  along_p;
  logic signed [  SUM_W-1:0]  along_p_r;

  always_comb begin
    along_issue = point_valid_r && line_cross;
    along_off   = AOFF_W'(vertical ? line_dy : line_dx);
    along_scale = vertical ? src_r.lens_scale_y : src_r.lens_scale_x;
  end

  // Three 20x8 products of the offset with the bytes of the scale, summed a
  // cycle later, in the MUL_LAT cycles of the other products.
  localparam int SLICE_W = LENS_SCALE_W / 3;
  localparam int PART_W = AOFF_W + SLICE_W + 1;
  logic        [MUL_LAT-1:0] along_v_r;
  logic signed [ AOFF_W-1:0] along_off_r;
  logic        [SLICE_W-1:0] along_s_r [3];
  logic signed [ PART_W-1:0] along_part_r[3];
  logic signed [ALONG_W-1:0] along_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      along_v_r <= '0;
    end else begin
      along_v_r <= {along_v_r[MUL_LAT-2:0], along_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    along_off_r <= along_off;
    for (int i = 0; i < 3; i++) begin
      along_s_r[i]    <= along_scale[SLICE_W*i+:SLICE_W];
      along_part_r[i] <= along_off_r * $signed({1'b0, along_s_r[i]});
    end
    along_sum_r <= (ALONG_W'(along_part_r[2]) <<< (2 * SLICE_W))
        + (ALONG_W'(along_part_r[1]) <<< SLICE_W) + ALONG_W'(along_part_r[0]);
    along_p_r   <= (SUM_W'(al_k_r[MUL_LAT-2]) <<< 32) + SUM_W'(along_sum_r);
  end

  assign along_valid = along_v_r[MUL_LAT-1];
  assign along_p     = along_p_r;

  // The edge's own coordinate and outward offset travel with the product.
  logic                       al_vertical_r[MUL_LAT];
  logic signed [ POS_W-1:0]   al_cross_r   [MUL_LAT];  // moved coordinate across the edge
  logic signed [ OFF_W-1:0]   al_out_r     [MUL_LAT];  // outward offset
  logic signed [ POS_W-1:0]   cross_pos;
  logic signed [ OFF_W-1:0]   out_off;

  logic signed [ OFF_W-1:0]   cross_off;

  always_comb begin
    cross_off = vertical ? line_dx : line_dy;
    cross_pos = point_edge_r + POS_W'(cross_off);
    out_off   = point_inward_r ? -cross_off : cross_off;
  end

  always_ff @(posedge i_clk) begin
    al_vertical_r[0] <= vertical;
    al_k_r[0]        <= point_k_r;
    al_cross_r[0]    <= cross_pos;
    al_out_r[0]      <= out_off;
    for (int i = 1; i < MUL_LAT; i++) begin
      al_vertical_r[i] <= al_vertical_r[i-1];
      al_k_r[i]        <= al_k_r[i-1];
      al_cross_r[i]    <= al_cross_r[i-1];
      al_out_r[i]      <= al_out_r[i-1];
    end
  end

  // CORNERS
  // o = h(b) 2^16 + v (h(b+1) - h(b)), rounded to Q.8 as the mesh generator does.
  // With both corners of a vertical edge in one cell row the bottom corner
  // follows the top one by a cycle.
  logic                       corner_bottom_next_r;
  logic                       corner_issue;
  logic                       corner_is_bottom;
  logic signed [  WT_W-1:0]   corner_weight;
  logic signed [  HD_W-1:0]   corner_dx;
  logic signed [  HD_W-1:0]   corner_dy;
  logic                       corner_valid;
  logic signed [CORNER_W-1:0] corner_px;
  logic signed [CORNER_W-1:0] corner_py;
  logic                       corner_y_valid;
  logic signed [   H_W-1:0]   c_hprev_x_r;
  logic signed [   H_W-1:0]   c_hprev_y_r;
  logic signed [   H_W-1:0]   c_h_x_r;
  logic signed [   H_W-1:0]   c_h_y_r;
  logic                       c_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      corner_bottom_next_r <= 1'b0;
    end else begin
      corner_bottom_next_r <= corner_top && corner_bottom;
    end
  end

  always_ff @(posedge i_clk) begin
    if (corner_top || corner_bottom) begin
      c_hprev_x_r <= hprev_x_r;
      c_hprev_y_r <= hprev_y_r;
      c_h_x_r     <= h_x_r;
      c_h_y_r     <= h_y_r;
      c_left_r    <= point_pass_r == PASS_LEFT;
    end
  end

  always_comb begin
    corner_issue     = corner_top || corner_bottom || corner_bottom_next_r;
    corner_is_bottom = corner_bottom_next_r || (corner_bottom && !corner_top);
    corner_weight    = corner_is_bottom ? v_bottom : v_top;
    if (corner_bottom_next_r) begin
      corner_dx = HD_W'(c_h_x_r) - HD_W'(c_hprev_x_r);
      corner_dy = HD_W'(c_h_y_r) - HD_W'(c_hprev_y_r);
    end else begin
      corner_dx = HD_W'(h_x_r) - HD_W'(hprev_x_r);
      corner_dy = HD_W'(h_y_r) - HD_W'(hprev_y_r);
    end
  end

  kv_mul #(
      .A_W(HD_W),
      .B_W(WT_W)
  ) u_corner_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(corner_issue),
      .i_a    (corner_dx),
      .i_b    (corner_weight),
      .o_valid(corner_valid),
      .o_p    (corner_px)
  );

  kv_mul #(
      .A_W(HD_W),
      .B_W(WT_W)
  ) u_corner_y (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(corner_issue),
      .i_a    (corner_dy),
      .i_b    (corner_weight),
      .o_valid(corner_y_valid),
      .o_p    (corner_py)
  );

  logic                  cr_bottom_r[MUL_LAT];
  logic                  cr_left_r  [MUL_LAT];
  logic signed [H_W-1:0] cr_base_x_r[MUL_LAT];
  logic signed [H_W-1:0] cr_base_y_r[MUL_LAT];

  always_ff @(posedge i_clk) begin
    cr_bottom_r[0] <= corner_is_bottom;
    cr_left_r[0]   <= corner_bottom_next_r ? c_left_r : (point_pass_r == PASS_LEFT);
    cr_base_x_r[0] <= corner_bottom_next_r ? c_hprev_x_r : hprev_x_r;
    cr_base_y_r[0] <= corner_bottom_next_r ? c_hprev_y_r : hprev_y_r;
    for (int i = 1; i < MUL_LAT; i++) begin
      cr_bottom_r[i] <= cr_bottom_r[i-1];
      cr_left_r[i]   <= cr_left_r[i-1];
      cr_base_x_r[i] <= cr_base_x_r[i-1];
      cr_base_y_r[i] <= cr_base_y_r[i-1];
    end
  end

  logic signed [OFF_W-1:0] corner_off_x;
  logic signed [OFF_W-1:0] corner_off_y;
  logic signed [POS_W-1:0] corner_x;
  logic signed [POS_W-1:0] corner_y;
  logic signed [OFF_W-1:0] corner_out_x;
  logic signed [OFF_W-1:0] corner_out_y;

  // The rounded offsets are registered before the moved corner is formed.
  logic                    corner_valid_r;
  logic                    corner_left_r;
  logic                    corner_bottom_r;
  logic signed [OFF_W-1:0] corner_off_x_r;
  logic signed [OFF_W-1:0] corner_off_y_r;

  always_comb begin
    corner_off_x = OFF_W'(((56'(cr_base_x_r[MUL_LAT-1]) <<< 16) + 56'(corner_px) + 56'sd8388608)
        >>> 24);
    corner_off_y = OFF_W'(((56'(cr_base_y_r[MUL_LAT-1]) <<< 16) + 56'(corner_py) + 56'sd8388608)
        >>> 24);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      corner_valid_r <= 1'b0;
    end else begin
      corner_valid_r <= corner_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    corner_left_r   <= cr_left_r[MUL_LAT-1];
    corner_bottom_r <= cr_bottom_r[MUL_LAT-1];
    corner_off_x_r  <= corner_off_x;
    corner_off_y_r  <= corner_off_y;
  end

  always_comb begin
    corner_x = (corner_left_r ? x_left : x_right) + POS_W'(corner_off_x_r);
    corner_y = (corner_bottom_r ? y_bottom : y_top) + POS_W'(corner_off_y_r);
    corner_out_x = corner_left_r ? -corner_off_x_r : corner_off_x_r;
    corner_out_y = corner_bottom_r ? corner_off_y_r : -corner_off_y_r;
  end

  // MOVED POINTS INSIDE THE SOURCE
  // Across an edge the moved coordinate is compared in Q.8 with -0.5 and
  // W - 0.5. Along it the grid line sits at k / kx - 0.5, so the test is made
  // in Q.32 grid cells, k 2^32 + off scale between 0 and W scale 2^8, which
  // needs no divide. Each test is split over registered steps so that no step
  // carries across more than half a sum.
  localparam int CMP_W = SUM_W / 2;
  logic signed [POS_W-1:0] top_x_r;
  logic signed [POS_W-1:0] top_y_r;
  logic        [SUM_W-1:0] lim_x_q_r;
  logic        [SUM_W-1:0] lim_y_q_r;

  always_ff @(posedge i_clk) begin
    top_x_r   <= (POS_W'(src_r.width) <<< 8) - POS_W'(128);
    top_y_r   <= (POS_W'(src_r.height) <<< 8) - POS_W'(128);
    lim_x_q_r <= SUM_W'(lim_x_r << 8);
    lim_y_q_r <= SUM_W'(lim_y_r << 8);
  end

  // along-edge results, one step after the product
  logic                    ar_valid_r;
  logic                    ar_vertical_r;
  logic signed [OFF_W-1:0] ar_out_r;
  logic                    ar_sign_r;
  logic                    ar_hi_lt_r;
  logic                    ar_hi_eq_r;
  logic                    ar_lo_le_r;
  logic                    ar_cross_ok_r;
  logic        [SUM_W-1:0] along_lim;
  logic                    along_ok;

  always_comb begin
    along_lim = al_vertical_r[MUL_LAT-1] ? lim_y_q_r : lim_x_q_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      ar_valid_r <= 1'b0;
    end else begin
      ar_valid_r <= along_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ar_vertical_r <= al_vertical_r[MUL_LAT-1];
    ar_out_r      <= al_out_r[MUL_LAT-1];
    ar_sign_r     <= along_p[SUM_W-1];
    ar_hi_lt_r    <= along_p[SUM_W-1:CMP_W] < along_lim[SUM_W-1:CMP_W];
    ar_hi_eq_r    <= along_p[SUM_W-1:CMP_W] == along_lim[SUM_W-1:CMP_W];
    ar_lo_le_r    <= along_p[CMP_W-1:0] <= along_lim[CMP_W-1:0];
    ar_cross_ok_r <= (al_cross_r[MUL_LAT-1] >= -POS_W'(128))
        && (al_cross_r[MUL_LAT-1] <= (al_vertical_r[MUL_LAT-1] ? top_x_r : top_y_r));
  end

  assign along_ok = !ar_sign_r && (ar_hi_lt_r || (ar_hi_eq_r && ar_lo_le_r)) && ar_cross_ok_r;

  // corner results: the moved corner, then its tests
  logic                    cm_valid_r;
  logic signed [POS_W-1:0] cm_x_r;
  logic signed [POS_W-1:0] cm_y_r;
  logic signed [OFF_W-1:0] cm_out_x_r;
  logic signed [OFF_W-1:0] cm_out_y_r;
  logic                    ct_valid_r;
  logic                    ct_ok_r;
  logic signed [OFF_W-1:0] ct_out_x_r;
  logic signed [OFF_W-1:0] ct_out_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      cm_valid_r <= 1'b0;
      ct_valid_r <= 1'b0;
    end else begin
      cm_valid_r <= corner_valid_r;
      ct_valid_r <= cm_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cm_x_r     <= corner_x;
    cm_y_r     <= corner_y;
    cm_out_x_r <= corner_out_x;
    cm_out_y_r <= corner_out_y;
    ct_ok_r    <= (cm_x_r >= -POS_W'(128)) && (cm_x_r <= top_x_r) && (cm_y_r >= -POS_W'(128))
        && (cm_y_r <= top_y_r);
    ct_out_x_r <= cm_out_x_r;
    ct_out_y_r <= cm_out_y_r;
  end

  // Along-edge and corner results keep their own extents, joined at the end.
  logic                  points_ok_r;
  logic [LENS_EXT_W-1:0] ex_along_r;
  logic [LENS_EXT_W-1:0] ey_along_r;
  logic [LENS_EXT_W-1:0] ex_corner_r;
  logic [LENS_EXT_W-1:0] ey_corner_r;
  logic [LENS_EXT_W-1:0] ex_r;
  logic [LENS_EXT_W-1:0] ey_r;

  function automatic logic [LENS_EXT_W-1:0] ext_max(input logic [LENS_EXT_W-1:0] old,
                                                    input logic signed [OFF_W-1:0] value);
    if (value > 0 && LENS_EXT_W'(value) > old) begin
      return LENS_EXT_W'(value);
    end
    return old;
  endfunction

  always_ff @(posedge i_clk) begin
    if (start) begin
      points_ok_r <= 1'b1;
      ex_along_r  <= '0;
      ey_along_r  <= '0;
      ex_corner_r <= '0;
      ey_corner_r <= '0;
    end else begin
      points_ok_r <= points_ok_r && (!ar_valid_r || along_ok) && (!ct_valid_r || ct_ok_r);
      if (ar_valid_r && ar_vertical_r) begin
        ex_along_r <= ext_max(ex_along_r, ar_out_r);
      end
      if (ar_valid_r && !ar_vertical_r) begin
        ey_along_r <= ext_max(ey_along_r, ar_out_r);
      end
      if (ct_valid_r) begin
        ex_corner_r <= ext_max(ex_corner_r, ct_out_x_r);
        ey_corner_r <= ext_max(ey_corner_r, ct_out_y_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ex_r <= (ex_along_r > ex_corner_r) ? ex_along_r : ex_corner_r;
    ey_r <= (ey_along_r > ey_corner_r) ? ey_along_r : ey_corner_r;
  end

  // TABLE RULES AND FOOTPRINT BOUND
  // R and B in Q.32, F = ceil(R / 32) + (B > 320 ? ceil((R / 2 + 3) / 32) : 0).
  // Every term is below 2^53. Each sum is split at bit 32: the low words are
  // added first, and the whole pixels take their carry a step later. Only
  // whether the low word is zero is kept, which is all the ceilings need.
  localparam int FRAC_W = 32;
  localparam int WHOLE_W = 25;
  logic [ FRAC_W:0]  rows_lo_r;
  logic [ FRAC_W:0]  bytes_lo_r;
  logic [WHOLE_W-1:0] rows_hv_r;
  logic [WHOLE_W-1:0] rows_hh_r;
  logic [WHOLE_W-1:0] bytes_hh_r;
  logic [WHOLE_W-1:0] bytes_hv_r;
  logic [WHOLE_W-1:0] rows_px_r;  // whole pixels of R
  logic               rows_frac_r;  // R has a fraction
  logic [WHOLE_W-1:0] bytes_px_r;
  logic               bytes_frac_r;
  logic [WHOLE_W-1:0] luma_lines;
  logic [WHOLE_W-1:0] chroma_lines;
  logic [WHOLE_W-1:0] lines;
  logic               bytes_over_320;
  logic               bytes_over_704;
  logic               stretch_ok;
  logic [   FP_W-1:0] footprint;
  logic [   FP_W-1:0] footprint_r;
  logic               bytes_ok_r;

  always_ff @(posedge i_clk) begin
    rows_lo_r  <= (FRAC_W + 1)'(rows_v_r[FRAC_W-1:0]) + (FRAC_W + 1)'(rows_h_r[FRAC_W-1:0]);
    bytes_lo_r <= (FRAC_W + 1)'(bytes_h_r[FRAC_W-1:0]) + (FRAC_W + 1)'(bytes_v_r[FRAC_W-1:0]);
    rows_hv_r  <= rows_v_r[FRAC_W+WHOLE_W-1:FRAC_W];
    rows_hh_r  <= rows_h_r[FRAC_W+WHOLE_W-1:FRAC_W];
    bytes_hh_r <= bytes_h_r[FRAC_W+WHOLE_W-1:FRAC_W];
    bytes_hv_r <= bytes_v_r[FRAC_W+WHOLE_W-1:FRAC_W];
  end

  // P010 doubles B, which moves the top bit of the fraction into the pixels.
  always_ff @(posedge i_clk) begin
    rows_px_r   <= rows_hv_r + rows_hh_r + WHOLE_W'(rows_lo_r[FRAC_W]) + WHOLE_W'(6);
    rows_frac_r <= rows_lo_r[FRAC_W-1:0] != '0;
    if (src_r.format == FMT_P010) begin
      bytes_px_r   <= ((bytes_hh_r + bytes_hv_r + WHOLE_W'(bytes_lo_r[FRAC_W]) + WHOLE_W'(16)) << 1)
          + WHOLE_W'(bytes_lo_r[FRAC_W-1]);
      bytes_frac_r <= bytes_lo_r[FRAC_W-2:0] != '0;
    end else begin
      bytes_px_r   <= bytes_hh_r + bytes_hv_r + WHOLE_W'(bytes_lo_r[FRAC_W]) + WHOLE_W'(16);
      bytes_frac_r <= bytes_lo_r[FRAC_W-1:0] != '0;
    end
  end

  always_comb begin
    luma_lines = (rows_px_r + WHOLE_W'(31) + WHOLE_W'(rows_frac_r)) >> 5;
    chroma_lines = (rows_px_r + WHOLE_W'(69) + WHOLE_W'(rows_frac_r)) >> 6;
    bytes_over_320 = (bytes_px_r > WHOLE_W'(320)) || ((bytes_px_r == WHOLE_W'(320)) && bytes_frac_r);
    bytes_over_704 = (bytes_px_r > WHOLE_W'(704)) || ((bytes_px_r == WHOLE_W'(704)) && bytes_frac_r);
    lines = luma_lines + (bytes_over_320 ? chroma_lines : '0);
    footprint = (lines > WHOLE_W'({FP_W{1'b1}})) ? {FP_W{1'b1}} : FP_W'(lines);
    stretch_ok = (src_r.lens_stretch.xx <= STRETCH_MAX) && (src_r.lens_stretch.xy <= STRETCH_MAX)
        && (src_r.lens_stretch.yx <= STRETCH_MAX) && (src_r.lens_stretch.yy <= STRETCH_MAX);
  end

  always_ff @(posedge i_clk) begin
    footprint_r <= footprint;
    bytes_ok_r  <= !bytes_over_704;
  end

  // DONE
  // The engine is done once every read has returned and every point is tested.
  logic [MUL_LAT:0] lerp_busy_r;
  logic [MUL_LAT:0] corner_busy_r;
  logic [MUL_LAT:0] along_busy_r;
  logic             drained;
  logic             done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      lerp_busy_r   <= '0;
      corner_busy_r <= '0;
      along_busy_r  <= '0;
    end else begin
      lerp_busy_r   <= {lerp_busy_r[MUL_LAT-1:0], lerp_issue};
      corner_busy_r <= {corner_busy_r[MUL_LAT-1:0], corner_issue};
      along_busy_r  <= {along_busy_r[MUL_LAT-1:0], along_issue};
    end
  end

  logic [2:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel || start) begin
      settle_r <= '0;
    end else if (setup_done_r && (settle_r != 3'd5)) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  assign drained = read_end_r && (settle_r == 3'd5) && (ret_valid_r == '0) && !point_valid_r
      && (lerp_busy_r == '0) && (corner_busy_r == '0) && !corner_bottom_next_r
      && !corner_valid_r && !cm_valid_r && !ct_valid_r && !ar_valid_r && (along_busy_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
    end else if (start) begin
      busy_r <= 1'b1;
      done_r <= 1'b0;
    end else if (drained) begin
      done_r <= 1'b1;
    end
  end

  assign o_done      = done_r;
  assign o_ok        = src_r.lens_complete && stretch_ok && bytes_ok_r && points_ok_r;
  assign o_ex        = ex_r;
  assign o_ey        = ey_r;
  assign o_footprint = footprint_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> i_slot)
  else $error("table read outside the stream's slot");

  a_index_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_valid |-> o_rd.index < LENS_INDEX_W'(LENS_WORDS))
  else $error("table read past the last grid point");

  a_lerp_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lerp_valid == lerp_y_valid)
  else $error("lerp multipliers out of step");

  a_corner_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) corner_valid == corner_y_valid)
  else $error("corner multipliers out of step");

  a_one_lerp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lerp_issue |-> !$past(lerp_issue))
  else $error("two pairs in consecutive cycles");
`endif

endmodule
