// Setup of the lens table check for every stream: products, crop edges on the grid and footprint bound.
module kv_sched_lens_setup
  import kv_pkg::*;
  import kv_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // checks, started and cancelled by the walk
    input logic                   i_start [NUM_STREAMS],
    input logic                   i_cancel[NUM_STREAMS],
    input stream_cfg_t            i_bank  [NUM_STREAMS],
    input src_cfg_t               i_src   [NUM_STREAMS],
    input logic [SOURCE_W-1:0]    i_source[NUM_STREAMS],
    input logic [LENS_SLOT_W-1:0] i_slot,

    // setup of each stream
    output lens_edges_t           o_edges         [NUM_STREAMS],
    output logic                  o_positions_ready[NUM_STREAMS],
    output logic                  o_setup_done    [NUM_STREAMS],
    output logic                  o_rules_ok      [NUM_STREAMS],
    output logic [      FP_W-1:0] o_footprint     [NUM_STREAMS]
);

  localparam int WIDE_W = 64;  // setup products
  localparam int POS_W = LENS_POS_W;
  localparam int GRID_W = LENS_GRID_W;
  localparam int K_W = LENS_CELL_W;
  localparam int WT_W = LENS_WT_W;
  localparam int SPAN_W = 40;  // the spans take 40 bits of their product
  localparam int NUM_OPS = 16;
  localparam int OP_W = 4;
  localparam int OP_SPACE = 8;  // cycles per setup product of a stream
  localparam int OP_CNT_W = 3;
  localparam logic [GRID_W-1:0] GRID_X_END = GRID_W'(MESH_CELLS_X) << 32;
  localparam logic [GRID_W-1:0] GRID_Y_END = GRID_W'(MESH_CELLS_Y) << 32;
  localparam logic [LENS_STRETCH_W-1:0] STRETCH_MAX = 16'h8000;
  localparam int FRAC_W = 32;
  localparam int WHOLE_W = 25;
  localparam int TERM_W = FRAC_W + WHOLE_W;  // terms of R and B stay below 2^53

  // OPERANDS
  // Only the crop, scales and sizes of the bank, and the size, format and lens
  // fields of the source, take part.
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t                bank_r  [NUM_STREAMS];
  src_cfg_t                   src_r   [NUM_STREAMS];
  // verilator lint_on UNUSEDSIGNAL
  logic        [SOURCE_W-1:0] source_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (i_start[s]) begin
        bank_r[s]   <= i_bank[s];
        src_r[s]    <= i_src[s];
        source_r[s] <= i_source[s];
      end
    end
  end

  // SETUP PRODUCTS
  // Each stream forms one product every eight cycles, and issues it to the
  // shared multiplier in its own slot among the first four of those cycles, so
  // every result is captured before the product that uses it is formed.
  logic                       setup_r     [NUM_STREAMS];
  logic        [    OP_W-1:0] op_r        [NUM_STREAMS];
  logic        [OP_CNT_W-1:0] op_count_r  [NUM_STREAMS];
  logic                       setup_done_r[NUM_STREAMS];

  // setup results of each stream
  logic signed [  SPAN_W-1:0] span_x_r    [NUM_STREAMS];  // scale_x (2 out_w - 1), Q.16
  logic signed [  SPAN_W-1:0] span_y_r    [NUM_STREAMS];
  logic        [  GRID_W-1:0] tx_left_r   [NUM_STREAMS];
  logic        [  GRID_W-1:0] tx_right_r  [NUM_STREAMS];
  logic        [  GRID_W-1:0] ty_top_r    [NUM_STREAMS];
  logic        [  GRID_W-1:0] ty_bottom_r [NUM_STREAMS];
  logic        [LENS_LIM_W-1:0] lim_x_r   [NUM_STREAMS];  // W lens_scale_x, Q.24
  logic        [LENS_LIM_W-1:0] lim_y_r   [NUM_STREAMS];
  logic        [        27:0] kxx_r       [NUM_STREAMS];  // stretch in pixels per pixel, Q.16
  logic        [        27:0] kxy_r       [NUM_STREAMS];
  logic        [        27:0] kyx_r       [NUM_STREAMS];
  logic        [        27:0] kyy_r       [NUM_STREAMS];
  logic        [  TERM_W-1:0] rows_v_r    [NUM_STREAMS];  // Q.32 terms of R and B
  logic        [  TERM_W-1:0] rows_h_r    [NUM_STREAMS];
  logic        [  TERM_W-1:0] bytes_h_r   [NUM_STREAMS];
  logic        [  TERM_W-1:0] bytes_v_r   [NUM_STREAMS];

  // crop edges at rest, refreshed in each stream's slot
  logic signed [   POS_W-1:0] x_left_r    [NUM_STREAMS];
  logic signed [   POS_W-1:0] x_right_r   [NUM_STREAMS];
  logic signed [   POS_W-1:0] y_top_r     [NUM_STREAMS];
  logic signed [   POS_W-1:0] y_bottom_r  [NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!i_rst_n) begin
        setup_r[s]      <= 1'b0;
        op_r[s]         <= '0;
        op_count_r[s]   <= '0;
        setup_done_r[s] <= 1'b0;
      end else if (i_cancel[s] || i_start[s]) begin
        setup_r[s]      <= i_start[s];
        op_r[s]         <= '0;
        op_count_r[s]   <= '0;
        setup_done_r[s] <= 1'b0;
      end else if (setup_r[s]) begin
        op_count_r[s] <= op_count_r[s] + 1'b1;
        if (op_count_r[s] == OP_CNT_W'(OP_SPACE - 1)) begin
          op_r[s] <= op_r[s] + 1'b1;
          if (op_r[s] == OP_W'(NUM_OPS - 1)) begin
            setup_r[s]      <= 1'b0;
            setup_done_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  // operands of the slot's stream
  logic [LENS_SLOT_W-1:0] op_stream;
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t            op_bank;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  src_cfg_t               op_src;
  // verilator lint_on UNUSEDSIGNAL
  logic [         23:0]   sum_v;  // 16 sy + 8 sx, Q.16
  logic [         24:0]   sum_h;  // 128 sx + sy
  logic [         24:0]   sum_hb;  // 128 sx + 2 sy
  logic                   op_issue;
  logic signed [   31:0]  op_a;
  logic signed [   31:0]  op_b;
  logic                   mul_valid;
  logic signed [WIDE_W-1:0] mul_p;

  assign op_stream = i_slot;

  always_comb begin
    op_bank = bank_r[op_stream];
    op_src  = src_r[op_stream];
    sum_v   = (24'(op_bank.scale_y) << 4) + (24'(op_bank.scale_x) << 3);
    sum_h   = (25'(op_bank.scale_x) << 7) + 25'(op_bank.scale_y);
    sum_hb  = (25'(op_bank.scale_x) << 7) + (25'(op_bank.scale_y) << 1);
    op_a    = '0;
    op_b    = '0;
    case (op_r[op_stream])
      4'd0: begin
        op_a = 32'(op_bank.scale_x);
        op_b = (32'(op_bank.out_w) << 1) - 32'd1;
      end
      4'd1: begin
        op_a = 32'(op_bank.scale_y);
        op_b = (32'(op_bank.out_h) << 1) - 32'd1;
      end
      4'd2: begin
        op_a = 32'(x_left_r[op_stream]) + 32'sd128;
        op_b = 32'(op_src.lens_scale_x);
      end
      4'd3: begin
        op_a = 32'(x_right_r[op_stream]) + 32'sd128;
        op_b = 32'(op_src.lens_scale_x);
      end
      4'd4: begin
        op_a = 32'(y_top_r[op_stream]) + 32'sd128;
        op_b = 32'(op_src.lens_scale_y);
      end
      4'd5: begin
        op_a = 32'(y_bottom_r[op_stream]) + 32'sd128;
        op_b = 32'(op_src.lens_scale_y);
      end
      4'd6: begin
        op_a = 32'(op_src.width);
        op_b = 32'(op_src.lens_scale_x);
      end
      4'd7: begin
        op_a = 32'(op_src.height);
        op_b = 32'(op_src.lens_scale_y);
      end
      4'd8: begin
        op_a = 32'(op_src.lens_stretch.xx);
        op_b = 32'(op_src.lens_scale_x);
      end
      4'd9: begin
        op_a = 32'(op_src.lens_stretch.xy);
        op_b = 32'(op_src.lens_scale_y);
      end
      4'd10: begin
        op_a = 32'(op_src.lens_stretch.yx);
        op_b = 32'(op_src.lens_scale_x);
      end
      4'd11: begin
        op_a = 32'(op_src.lens_stretch.yy);
        op_b = 32'(op_src.lens_scale_y);
      end
      4'd12: begin
        op_a = 32'(sum_v);
        op_b = 32'(kyy_r[op_stream]) + 32'h10000;
      end
      4'd13: begin
        op_a = 32'(sum_h);
        op_b = 32'(kyx_r[op_stream]);
      end
      4'd14: begin
        op_a = 32'(sum_hb);
        op_b = 32'(kxx_r[op_stream]) + 32'h10000;
      end
      default: begin
        op_a = 32'(sum_v);
        op_b = 32'(kxy_r[op_stream]);
      end
    endcase
    op_issue = setup_r[op_stream] && !op_count_r[op_stream][OP_CNT_W-1];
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

  // The stream and op of each product travel beside it.
  logic [LENS_SLOT_W-1:0] prod_stream_r[MUL_LAT];
  logic [       OP_W-1:0] prod_op_r    [MUL_LAT];
  logic [LENS_SLOT_W-1:0] res_stream;
  logic [       OP_W-1:0] res_op;

  always_ff @(posedge i_clk) begin
    prod_stream_r[0] <= op_stream;
    prod_op_r[0]     <= op_r[op_stream];
    for (int i = 1; i < MUL_LAT; i++) begin
      prod_stream_r[i] <= prod_stream_r[i-1];
      prod_op_r[i]     <= prod_op_r[i-1];
    end
  end

  assign res_stream = prod_stream_r[MUL_LAT-1];
  assign res_op     = prod_op_r[MUL_LAT-1];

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
    if (mul_valid) begin
      case (res_op)
        4'd0: span_x_r[res_stream] <= SPAN_W'(mul_p);
        4'd1: span_y_r[res_stream] <= SPAN_W'(mul_p);
        4'd2: tx_left_r[res_stream] <= grid_clamp(mul_p, GRID_X_END);
        4'd3: tx_right_r[res_stream] <= grid_clamp(mul_p, GRID_X_END);
        4'd4: ty_top_r[res_stream] <= grid_clamp(mul_p, GRID_Y_END);
        4'd5: ty_bottom_r[res_stream] <= grid_clamp(mul_p, GRID_Y_END);
        4'd6: lim_x_r[res_stream] <= LENS_LIM_W'(mul_p);
        4'd7: lim_y_r[res_stream] <= LENS_LIM_W'(mul_p);
        4'd8: kxx_r[res_stream] <= stretch_px(mul_p);
        4'd9: kxy_r[res_stream] <= stretch_px(mul_p);
        4'd10: kyx_r[res_stream] <= stretch_px(mul_p);
        4'd11: kyy_r[res_stream] <= stretch_px(mul_p);
        4'd12: rows_v_r[res_stream] <= TERM_W'(mul_p);
        4'd13: rows_h_r[res_stream] <= TERM_W'(mul_p);
        4'd14: bytes_h_r[res_stream] <= TERM_W'(mul_p);
        default: bytes_v_r[res_stream] <= TERM_W'(mul_p);
      endcase
    end
  end

  // CROP EDGES, CELLS AND LIMITS
  // Everything derived from the setup results is formed for the slot's stream
  // and written back to it, so each stream's copy is at most four cycles
  // behind. The first product or read that takes a copy comes at least eight
  // cycles after the result it is formed from.
  logic [LENS_SLOT_W-1:0] edge_stream;
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t            edge_bank;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  src_cfg_t               edge_src;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [    39:0] crop_x17;  // Q.17 before rounding
  logic signed [    39:0] crop_y17;
  logic        [K_W-1:0]  a_left_r    [NUM_STREAMS];
  logic        [K_W-1:0]  a_right_r   [NUM_STREAMS];
  logic        [K_W-1:0]  b_top_r     [NUM_STREAMS];
  logic        [K_W-1:0]  b_bottom_r  [NUM_STREAMS];
  logic        [WT_W-1:0] u_left_r    [NUM_STREAMS];
  logic        [WT_W-1:0] u_right_r   [NUM_STREAMS];
  logic        [WT_W-1:0] v_top_r     [NUM_STREAMS];
  logic        [WT_W-1:0] v_bottom_r  [NUM_STREAMS];
  logic signed [POS_W-1:0] top_x_r    [NUM_STREAMS];
  logic signed [POS_W-1:0] top_y_r    [NUM_STREAMS];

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

  assign edge_stream = i_slot;

  always_comb begin
    edge_bank = bank_r[edge_stream];
    edge_src  = src_r[edge_stream];
    crop_x17  = (40'(signed'(edge_bank.crop_x)) <<< 9) - 40'sd65536;
    crop_y17  = (40'(signed'(edge_bank.crop_y)) <<< 9) - 40'sd65536;
  end

  always_ff @(posedge i_clk) begin
    x_left_r[edge_stream] <= POS_W'((crop_x17 + $signed({22'd0, edge_bank.scale_x}) + 40'sd256)
        >>> 9);
    x_right_r[edge_stream] <= POS_W'((crop_x17 + span_x_r[edge_stream] + 40'sd256) >>> 9);
    y_top_r[edge_stream] <= POS_W'((crop_y17 + $signed({22'd0, edge_bank.scale_y}) + 40'sd256)
        >>> 9);
    y_bottom_r[edge_stream] <= POS_W'((crop_y17 + span_y_r[edge_stream] + 40'sd256) >>> 9);
    a_left_r[edge_stream] <= cell_of(tx_left_r[edge_stream], MESH_CELLS_X - 1);
    a_right_r[edge_stream] <= cell_of(tx_right_r[edge_stream], MESH_CELLS_X - 1);
    b_top_r[edge_stream] <= cell_of(ty_top_r[edge_stream], MESH_CELLS_Y - 1);
    b_bottom_r[edge_stream] <= cell_of(ty_bottom_r[edge_stream], MESH_CELLS_Y - 1);
    u_left_r[edge_stream] <= weight_of(tx_left_r[edge_stream],
                                       cell_of(tx_left_r[edge_stream], MESH_CELLS_X - 1));
    u_right_r[edge_stream] <= weight_of(tx_right_r[edge_stream],
                                        cell_of(tx_right_r[edge_stream], MESH_CELLS_X - 1));
    v_top_r[edge_stream] <= weight_of(ty_top_r[edge_stream],
                                      cell_of(ty_top_r[edge_stream], MESH_CELLS_Y - 1));
    v_bottom_r[edge_stream] <= weight_of(ty_bottom_r[edge_stream],
                                         cell_of(ty_bottom_r[edge_stream], MESH_CELLS_Y - 1));
    top_x_r[edge_stream] <= (POS_W'(edge_src.width) <<< 8) - POS_W'(128);
    top_y_r[edge_stream] <= (POS_W'(edge_src.height) <<< 8) - POS_W'(128);
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_edges[s].bank      = src_r[s].lens_bank;
      o_edges[s].source    = source_r[s];
      o_edges[s].scale_x   = src_r[s].lens_scale_x;
      o_edges[s].scale_y   = src_r[s].lens_scale_y;
      o_edges[s].x_left    = x_left_r[s];
      o_edges[s].x_right   = x_right_r[s];
      o_edges[s].y_top     = y_top_r[s];
      o_edges[s].y_bottom  = y_bottom_r[s];
      o_edges[s].top_x     = top_x_r[s];
      o_edges[s].top_y     = top_y_r[s];
      o_edges[s].tx_left   = tx_left_r[s];
      o_edges[s].tx_right  = tx_right_r[s];
      o_edges[s].ty_top    = ty_top_r[s];
      o_edges[s].ty_bottom = ty_bottom_r[s];
      o_edges[s].a_left    = a_left_r[s];
      o_edges[s].a_right   = a_right_r[s];
      o_edges[s].b_top     = b_top_r[s];
      o_edges[s].b_bottom  = b_bottom_r[s];
      o_edges[s].u_left    = u_left_r[s];
      o_edges[s].u_right   = u_right_r[s];
      o_edges[s].v_top     = v_top_r[s];
      o_edges[s].v_bottom  = v_bottom_r[s];
      o_edges[s].lim_x     = lim_x_r[s];
      o_edges[s].lim_y     = lim_y_r[s];
      // Positions become valid six products into the setup.
      o_positions_ready[s] = setup_done_r[s] || (setup_r[s] && (op_r[s] > OP_W'(6)));
      o_setup_done[s]      = setup_done_r[s];
    end
  end

  // TABLE RULES AND FOOTPRINT BOUND
  // R and B in Q.32, F = ceil(R / 32) + (B > 320 ? ceil((R / 2 + 3) / 32) : 0).
  // Every term is below 2^53. Each sum is split at bit 32: the low words are
  // added first, and the whole pixels take their carry a step later. Only
  // whether the low word is zero is kept, which is all the ceilings need. The
  // slot's stream enters the three steps, and its bound is written back at the
  // end.
  logic [LENS_SLOT_W-1:0] fp_stream;
  logic [LENS_SLOT_W-1:0] lo_stream_r;
  logic [LENS_SLOT_W-1:0] px_stream_r;
  logic [    FRAC_W:0]    rows_lo_r;
  logic [    FRAC_W:0]    bytes_lo_r;
  logic [ WHOLE_W-1:0]    rows_hv_r;
  logic [ WHOLE_W-1:0]    rows_hh_r;
  logic [ WHOLE_W-1:0]    bytes_hh_r;
  logic [ WHOLE_W-1:0]    bytes_hv_r;
  logic [ WHOLE_W-1:0]    rows_px_r;  // whole pixels of R
  logic                   rows_frac_r;  // R has a fraction
  logic [ WHOLE_W-1:0]    bytes_px_r;
  logic                   bytes_frac_r;
  logic [ WHOLE_W-1:0]    luma_lines;
  logic [ WHOLE_W-1:0]    chroma_lines;
  logic [ WHOLE_W-1:0]    lines;
  logic                   bytes_over_320;
  logic                   bytes_over_704;
  logic                   stretch_ok;
  logic [    FP_W-1:0]    footprint;
  logic [    FP_W-1:0]    footprint_r[NUM_STREAMS];
  logic                   rules_ok_r [NUM_STREAMS];
  // verilator lint_off UNUSEDSIGNAL
  src_cfg_t               lo_src;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  src_cfg_t               px_src;
  // verilator lint_on UNUSEDSIGNAL

  assign fp_stream = i_slot;

  always_ff @(posedge i_clk) begin
    lo_stream_r <= fp_stream;
    rows_lo_r   <= (FRAC_W + 1)'(rows_v_r[fp_stream][FRAC_W-1:0])
        + (FRAC_W + 1)'(rows_h_r[fp_stream][FRAC_W-1:0]);
    bytes_lo_r  <= (FRAC_W + 1)'(bytes_h_r[fp_stream][FRAC_W-1:0])
        + (FRAC_W + 1)'(bytes_v_r[fp_stream][FRAC_W-1:0]);
    rows_hv_r   <= rows_v_r[fp_stream][FRAC_W+WHOLE_W-1:FRAC_W];
    rows_hh_r   <= rows_h_r[fp_stream][FRAC_W+WHOLE_W-1:FRAC_W];
    bytes_hh_r  <= bytes_h_r[fp_stream][FRAC_W+WHOLE_W-1:FRAC_W];
    bytes_hv_r  <= bytes_v_r[fp_stream][FRAC_W+WHOLE_W-1:FRAC_W];
  end

  assign lo_src = src_r[lo_stream_r];

  // P010 doubles B, which moves the top bit of the fraction into the pixels.
  always_ff @(posedge i_clk) begin
    px_stream_r <= lo_stream_r;
    rows_px_r   <= rows_hv_r + rows_hh_r + WHOLE_W'(rows_lo_r[FRAC_W]) + WHOLE_W'(6);
    rows_frac_r <= rows_lo_r[FRAC_W-1:0] != '0;
    if (lo_src.format == FMT_P010) begin
      bytes_px_r   <= ((bytes_hh_r + bytes_hv_r + WHOLE_W'(bytes_lo_r[FRAC_W]) + WHOLE_W'(16)) << 1)
          + WHOLE_W'(bytes_lo_r[FRAC_W-1]);
      bytes_frac_r <= bytes_lo_r[FRAC_W-2:0] != '0;
    end else begin
      bytes_px_r   <= bytes_hh_r + bytes_hv_r + WHOLE_W'(bytes_lo_r[FRAC_W]) + WHOLE_W'(16);
      bytes_frac_r <= bytes_lo_r[FRAC_W-1:0] != '0;
    end
  end

  assign px_src = src_r[px_stream_r];

  always_comb begin
    luma_lines = (rows_px_r + WHOLE_W'(31) + WHOLE_W'(rows_frac_r)) >> 5;
    chroma_lines = (rows_px_r + WHOLE_W'(69) + WHOLE_W'(rows_frac_r)) >> 6;
    bytes_over_320 = (bytes_px_r > WHOLE_W'(320)) || ((bytes_px_r == WHOLE_W'(320)) && bytes_frac_r);
    bytes_over_704 = (bytes_px_r > WHOLE_W'(704)) || ((bytes_px_r == WHOLE_W'(704)) && bytes_frac_r);
    lines = luma_lines + (bytes_over_320 ? chroma_lines : '0);
    footprint = (lines > WHOLE_W'({FP_W{1'b1}})) ? {FP_W{1'b1}} : FP_W'(lines);
    stretch_ok = (px_src.lens_stretch.xx <= STRETCH_MAX) && (px_src.lens_stretch.xy <= STRETCH_MAX)
        && (px_src.lens_stretch.yx <= STRETCH_MAX) && (px_src.lens_stretch.yy <= STRETCH_MAX);
  end

  always_ff @(posedge i_clk) begin
    footprint_r[px_stream_r] <= footprint;
    rules_ok_r[px_stream_r]  <= px_src.lens_complete && stretch_ok && !bytes_over_704;
  end

  assign o_footprint = footprint_r;
  assign o_rules_ok  = rules_ok_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A product of the stream that the port serves returns in that stream's slot.
  a_product_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid |-> res_stream == i_slot)
  else $error("setup product returned outside its stream's slot");

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check
    a_one_product :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     setup_r[s] && (op_count_r[s] == OP_CNT_W'(OP_SPACE - 1)) && !i_cancel[s]
                     |-> $past(op_issue && (op_stream == LENS_SLOT_W'(s)), 4)
                     || $past(op_issue && (op_stream == LENS_SLOT_W'(s)), 5)
                     || $past(op_issue && (op_stream == LENS_SLOT_W'(s)), 6)
                     || $past(op_issue && (op_stream == LENS_SLOT_W'(s)), 7))
    else $error("setup product of stream %0d not issued in its op", s);
  end
`endif

endmodule
