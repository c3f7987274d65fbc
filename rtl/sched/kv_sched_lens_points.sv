// Shared arithmetic of the lens table check, from a returned word pair to the moved edge points and corners.
module kv_sched_lens_points
  import kv_pkg::*;
  import kv_sched_pkg::*;
#(
    parameter int OFF_W = 24,  // Q16.8 pixels
    parameter int SUM_W = 52   // Q.32 sums along an edge
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_cancel[NUM_STREAMS],
    input lens_edges_t i_edges [NUM_STREAMS],
    input logic        i_done  [NUM_STREAMS],  // read by the assertions only

    // word pairs, the first word registered and the second at the table port
    input logic                   i_valid,
    input logic [   STREAM_W-1:0] i_stream,
    input lens_pass_e             i_pass,
    input logic [LENS_CELL_W-1:0] i_k,
    input lens_word_t             i_first,
    input lens_word_t             i_second,

    // products along the edges
    output logic                         o_along_valid,
    output logic signed [     SUM_W-1:0] o_along_p,
    output logic        [  STREAM_W-1:0] o_along_stream,
    output logic                         o_along_vertical,
    output logic signed [LENS_POS_W-1:0] o_along_cross,
    output logic signed [     OFF_W-1:0] o_along_out,
    output logic        [  STREAM_W-1:0] o_limit_stream,  // the product a cycle behind
    output logic                         o_limit_vertical,

    // moved corners
    output logic                         o_corner_valid,
    output logic        [  STREAM_W-1:0] o_corner_stream,
    output logic signed [LENS_POS_W-1:0] o_corner_x,
    output logic signed [LENS_POS_W-1:0] o_corner_y,
    output logic signed [     OFF_W-1:0] o_corner_out_x,
    output logic signed [     OFF_W-1:0] o_corner_out_y
);

  localparam int POS_W = LENS_POS_W;
  localparam int GRID_W = LENS_GRID_W;
  localparam int K_W = LENS_CELL_W;
  localparam int WT_W = LENS_WT_W;
  localparam int DIFF_W = LENS_OFF_W + 1;
  localparam int LERP_W = DIFF_W + WT_W;
  localparam int H_W = 28;  // Q.16 pixels after the first lerp, a blend of two words
  localparam int HD_W = H_W + 1;
  localparam int CORNER_W = HD_W + WT_W;
  localparam int ALONG_W = OFF_W + LENS_SCALE_W + 1;
  localparam int AOFF_W = 20;  // an offset along an edge is within +/-2^18 in Q.8
  localparam int DEFER = NUM_STREAMS;  // a second corner waits for its stream's next slot

  // FIRST LERP
  // Vertical edges interpolate across with u, horizontal edges down with v.
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t              lerp_edges;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [  WT_W-1:0] lerp_weight;
  logic signed [DIFF_W-1:0] diff_x;
  logic signed [DIFF_W-1:0] diff_y;
  logic                     lerp_valid;
  logic signed [LERP_W-1:0] lerp_x;
  logic signed [LERP_W-1:0] lerp_y;
  logic                     lerp_y_valid;

  always_comb begin
    lerp_edges = i_edges[i_stream];
    case (i_pass)
      PASS_LEFT:  lerp_weight = lerp_edges.u_left;
      PASS_RIGHT: lerp_weight = lerp_edges.u_right;
      PASS_TOP:   lerp_weight = lerp_edges.v_top;
      default:    lerp_weight = lerp_edges.v_bottom;
    endcase
    diff_x = DIFF_W'(i_second.dx) - DIFF_W'(i_first.dx);
    diff_y = DIFF_W'(i_second.dy) - DIFF_W'(i_first.dy);
  end

  kv_mul #(
      .A_W(DIFF_W),
      .B_W(WT_W)
  ) u_lerp_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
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
      .i_valid(i_valid),
      .i_a    (diff_y),
      .i_b    (lerp_weight),
      .o_valid(lerp_y_valid),
      .o_p    (lerp_y)
  );

  logic       [   STREAM_W-1:0] lp_stream_r[MUL_LAT];
  lens_pass_e             lp_pass_r  [MUL_LAT];
  logic       [  K_W-1:0] lp_k_r     [MUL_LAT];
  lens_word_t             lp_word_r  [MUL_LAT];

  always_ff @(posedge i_clk) begin
    lp_stream_r[0] <= i_stream;
    lp_pass_r[0]   <= i_pass;
    lp_k_r[0]      <= i_k;
    lp_word_r[0]   <= i_first;
    for (int i = 1; i < MUL_LAT; i++) begin
      lp_stream_r[i] <= lp_stream_r[i-1];
      lp_pass_r[i]   <= lp_pass_r[i-1];
      lp_k_r[i]      <= lp_k_r[i-1];
      lp_word_r[i]   <= lp_word_r[i-1];
    end
  end

  // h = (P0 2^16 + w (P1 - P0)) >>> 5, Q.16 pixels. The offset on a grid line,
  // (h + 128) >>> 8, is formed from the same sum in parallel.
  logic signed [  H_W+7:0] blend_x;
  logic signed [  H_W+7:0] blend_y;
  logic signed [  H_W-1:0] h_x;
  logic signed [  H_W-1:0] h_y;
  logic signed [OFF_W-1:0] h_line_x;
  logic signed [OFF_W-1:0] h_line_y;
  lens_pass_e              h_pass;
  logic        [  K_W-1:0] h_k;
  logic        [   STREAM_W-1:0] h_stream;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t             h_edges;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    blend_x  = ((H_W + 8)'(lp_word_r[MUL_LAT-1].dx) <<< 16) + (H_W + 8)'(lerp_x);
    blend_y  = ((H_W + 8)'(lp_word_r[MUL_LAT-1].dy) <<< 16) + (H_W + 8)'(lerp_y);
    h_x      = H_W'(blend_x >>> 5);
    h_y      = H_W'(blend_y >>> 5);
    h_line_x = OFF_W'((blend_x + (H_W + 8)'(4096)) >>> 13);
    h_line_y = OFF_W'((blend_y + (H_W + 8)'(4096)) >>> 13);
    h_pass   = lp_pass_r[MUL_LAT-1];
    h_k      = lp_k_r[MUL_LAT-1];
    h_stream = lp_stream_r[MUL_LAT-1];
    h_edges  = i_edges[h_stream];
  end

  // POINTS
  // The last two points of each stream stay in its own registers, where the
  // corners of its vertical edges find them.
  logic                    point_valid_r;
  logic        [   STREAM_W-1:0] point_stream_r;
  lens_pass_e              point_pass_r;
  logic        [  K_W-1:0] point_k_r;
  logic signed [  H_W-1:0] h_x_r    [NUM_STREAMS];
  logic signed [  H_W-1:0] h_y_r    [NUM_STREAMS];
  logic signed [  H_W-1:0] hprev_x_r[NUM_STREAMS];
  logic signed [  H_W-1:0] hprev_y_r[NUM_STREAMS];
  logic signed [OFF_W-1:0] line_dx;
  logic signed [OFF_W-1:0] line_dy;
  logic                    point_vertical_r;
  logic                    point_inward_r;  // left and top edges move outward by -d
  logic signed [POS_W-1:0] point_edge_r;  // the edge's own coordinate

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      point_valid_r <= 1'b0;
    end else begin
      point_valid_r <= lerp_valid && !i_cancel[h_stream];
    end
  end

  always_ff @(posedge i_clk) begin
    if (lerp_valid) begin
      point_stream_r      <= h_stream;
      point_pass_r        <= h_pass;
      point_k_r           <= h_k;
      h_x_r[h_stream]     <= h_x;
      h_y_r[h_stream]     <= h_y;
      hprev_x_r[h_stream] <= h_x_r[h_stream];
      hprev_y_r[h_stream] <= h_y_r[h_stream];
      line_dx             <= h_line_x;
      line_dy             <= h_line_y;
      point_vertical_r    <= (h_pass == PASS_LEFT) || (h_pass == PASS_RIGHT);
      point_inward_r      <= (h_pass == PASS_LEFT) || (h_pass == PASS_TOP);
      case (h_pass)
        PASS_LEFT:   point_edge_r <= h_edges.x_left;
        PASS_RIGHT:  point_edge_r <= h_edges.x_right;
        PASS_TOP:    point_edge_r <= h_edges.y_top;
        default:     point_edge_r <= h_edges.y_bottom;
      endcase
    end
  end

  // A vertical edge crosses row line k strictly between its ends, a horizontal
  // edge column line k. The offset on a line is h rounded to Q.8.
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t             point_edges;
  // verilator lint_on UNUSEDSIGNAL
  logic                    vertical;
  logic                    line_cross;
  logic       [GRID_W-1:0] line_pos;
  logic                    corner_top;
  logic                    corner_bottom;

  always_comb begin
    point_edges = i_edges[point_stream_r];
    vertical    = point_vertical_r;
    line_pos    = GRID_W'(point_k_r) << 32;
    if (vertical) begin
      line_cross = (line_pos > point_edges.ty_top) && (line_pos < point_edges.ty_bottom);
    end else begin
      line_cross = (line_pos > point_edges.tx_left) && (line_pos < point_edges.tx_right);
    end
    corner_top    = point_valid_r && vertical && (point_k_r == point_edges.b_top + 1'b1);
    corner_bottom = point_valid_r && vertical && (point_k_r == point_edges.b_bottom + 1'b1);
  end

  // position along the edge: k 2^32 + off lens_scale, Q.32 grid cells
  logic        [         K_W-1:0] al_k_r[MUL_LAT];
  logic                           along_issue;
  logic signed [      AOFF_W-1:0] along_off;
  logic        [LENS_SCALE_W-1:0] along_scale;
  logic                           along_valid;
  logic signed [       SUM_W-1:0] along_p;
  logic signed [       SUM_W-1:0] along_p_r;

  always_comb begin
    along_issue = point_valid_r && line_cross;
    along_off   = AOFF_W'(vertical ? line_dy : line_dx);
    along_scale = vertical ? point_edges.scale_y : point_edges.scale_x;
  end

  // Three 20x8 products of the offset with the bytes of the scale, summed a
  // cycle later, in the MUL_LAT cycles of the other products.
  localparam int SLICE_W = LENS_SCALE_W / 3;
  localparam int PART_W = AOFF_W + SLICE_W + 1;
  logic        [MUL_LAT-1:0] along_v_r;
  logic signed [ AOFF_W-1:0] along_off_r;
  logic        [SLICE_W-1:0] along_s_r   [3];
  logic signed [ PART_W-1:0] along_part_r[3];
  logic signed [ALONG_W-1:0] along_sum_r;
  logic        [     STREAM_W-1:0] al_stream_r [MUL_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      along_v_r <= '0;
    end else begin
      along_v_r[0] <= along_issue && !i_cancel[point_stream_r];
      for (int i = 1; i < MUL_LAT; i++) begin
        along_v_r[i] <= along_v_r[i-1] && !i_cancel[al_stream_r[i-1]];
      end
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
  logic                    al_vertical_r[MUL_LAT];
  logic signed [POS_W-1:0] al_cross_r   [MUL_LAT];  // moved coordinate across the edge
  logic signed [OFF_W-1:0] al_out_r     [MUL_LAT];  // outward offset
  logic signed [POS_W-1:0] cross_pos;
  logic signed [OFF_W-1:0] out_off;
  logic signed [OFF_W-1:0] cross_off;

  always_comb begin
    cross_off = vertical ? line_dx : line_dy;
    cross_pos = point_edge_r + POS_W'(cross_off);
    out_off   = point_inward_r ? -cross_off : cross_off;
  end

  always_ff @(posedge i_clk) begin
    al_stream_r[0]   <= point_stream_r;
    al_vertical_r[0] <= vertical;
    al_k_r[0]        <= point_k_r;
    al_cross_r[0]    <= cross_pos;
    al_out_r[0]      <= out_off;
    for (int i = 1; i < MUL_LAT; i++) begin
      al_stream_r[i]   <= al_stream_r[i-1];
      al_vertical_r[i] <= al_vertical_r[i-1];
      al_k_r[i]        <= al_k_r[i-1];
      al_cross_r[i]    <= al_cross_r[i-1];
      al_out_r[i]      <= al_out_r[i-1];
    end
  end

  // CORNERS
  // o = h(b) 2^16 + v (h(b+1) - h(b)), rounded to Q.8 as the mesh generator does.
  // With both corners of a vertical edge in one cell row the bottom corner
  // waits four cycles, for its stream's next corner cycle. No point takes that
  // cycle, because a stream's points are at least eight cycles apart and the
  // other streams' points fall in other phases of the slots.
  logic        [   DEFER-1:0] defer_valid_r;
  logic        [      STREAM_W-1:0] defer_stream_r[DEFER];
  logic        [   DEFER-1:0] defer_left_r;
  logic                       deferred;
  logic                       corner_issue;
  logic                       corner_is_bottom;
  logic                       corner_left;
  logic        [      STREAM_W-1:0] corner_stream;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t                corner_edges;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [    WT_W-1:0] corner_weight;
  logic signed [    HD_W-1:0] corner_dx;
  logic signed [    HD_W-1:0] corner_dy;
  logic                       corner_valid;
  logic signed [CORNER_W-1:0] corner_px;
  logic signed [CORNER_W-1:0] corner_py;
  logic                       corner_y_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      defer_valid_r <= '0;
    end else begin
      defer_valid_r[0] <= corner_top && corner_bottom && !i_cancel[point_stream_r];
      for (int i = 1; i < DEFER; i++) begin
        defer_valid_r[i] <= defer_valid_r[i-1] && !i_cancel[defer_stream_r[i-1]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    defer_stream_r[0] <= point_stream_r;
    defer_left_r[0]   <= point_pass_r == PASS_LEFT;
    for (int i = 1; i < DEFER; i++) begin
      defer_stream_r[i] <= defer_stream_r[i-1];
      defer_left_r[i]   <= defer_left_r[i-1];
    end
  end

  always_comb begin
    deferred         = defer_valid_r[DEFER-1];
    corner_issue     = corner_top || corner_bottom || deferred;
    corner_is_bottom = deferred || (corner_bottom && !corner_top);
    corner_left      = deferred ? defer_left_r[DEFER-1] : (point_pass_r == PASS_LEFT);
    corner_stream    = deferred ? defer_stream_r[DEFER-1] : point_stream_r;
    corner_edges     = i_edges[corner_stream];
    corner_weight    = corner_is_bottom ? corner_edges.v_bottom : corner_edges.v_top;
    corner_dx        = HD_W'(h_x_r[corner_stream]) - HD_W'(hprev_x_r[corner_stream]);
    corner_dy        = HD_W'(h_y_r[corner_stream]) - HD_W'(hprev_y_r[corner_stream]);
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

  logic        [ STREAM_W-1:0] cr_stream_r[MUL_LAT];
  logic                  cr_bottom_r[MUL_LAT];
  logic                  cr_left_r  [MUL_LAT];
  logic signed [H_W-1:0] cr_base_x_r[MUL_LAT];
  logic signed [H_W-1:0] cr_base_y_r[MUL_LAT];

  always_ff @(posedge i_clk) begin
    cr_stream_r[0] <= corner_stream;
    cr_bottom_r[0] <= corner_is_bottom;
    cr_left_r[0]   <= corner_left;
    cr_base_x_r[0] <= hprev_x_r[corner_stream];
    cr_base_y_r[0] <= hprev_y_r[corner_stream];
    for (int i = 1; i < MUL_LAT; i++) begin
      cr_stream_r[i] <= cr_stream_r[i-1];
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
  logic        [ STREAM_W-1:0]   corner_stream_r;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t             moved_edges;
  // verilator lint_on UNUSEDSIGNAL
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
    if (!i_rst_n) begin
      corner_valid_r <= 1'b0;
    end else begin
      corner_valid_r <= corner_valid && !i_cancel[cr_stream_r[MUL_LAT-1]];
    end
  end

  always_ff @(posedge i_clk) begin
    corner_stream_r <= cr_stream_r[MUL_LAT-1];
    corner_left_r   <= cr_left_r[MUL_LAT-1];
    corner_bottom_r <= cr_bottom_r[MUL_LAT-1];
    corner_off_x_r  <= corner_off_x;
    corner_off_y_r  <= corner_off_y;
  end

  always_comb begin
    moved_edges  = i_edges[corner_stream_r];
    corner_x     = $signed(corner_left_r ? moved_edges.x_left : moved_edges.x_right)
        + POS_W'(corner_off_x_r);
    corner_y     = $signed(corner_bottom_r ? moved_edges.y_bottom : moved_edges.y_top)
        + POS_W'(corner_off_y_r);
    corner_out_x = corner_left_r ? -corner_off_x_r : corner_off_x_r;
    corner_out_y = corner_bottom_r ? corner_off_y_r : -corner_off_y_r;
  end

  // OUTPUTS
  assign o_along_valid    = along_valid;
  assign o_along_p        = along_p;
  assign o_along_stream   = al_stream_r[MUL_LAT-1];
  assign o_along_vertical = al_vertical_r[MUL_LAT-1];
  assign o_along_cross    = al_cross_r[MUL_LAT-1];
  assign o_along_out      = al_out_r[MUL_LAT-1];
  assign o_limit_stream   = al_stream_r[MUL_LAT-2];
  assign o_limit_vertical = al_vertical_r[MUL_LAT-2];
  assign o_corner_valid   = corner_valid_r;
  assign o_corner_stream  = corner_stream_r;
  assign o_corner_x       = corner_x;
  assign o_corner_y       = corner_y;
  assign o_corner_out_x   = corner_out_x;
  assign o_corner_out_y   = corner_out_y;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lerp_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lerp_valid == lerp_y_valid)
  else $error("lerp multipliers out of step");

  a_corner_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) corner_valid == corner_y_valid)
  else $error("corner multipliers out of step");

  a_deferred_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   deferred |-> !point_valid_r)
  else $error("deferred corner meets a point");

  a_deferred_same_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   deferred |-> !$past(lerp_valid && (h_stream == corner_stream), 1)
                   && !$past(lerp_valid && (h_stream == corner_stream), 2)
                   && !$past(lerp_valid && (h_stream == corner_stream), 3)
                   && !$past(lerp_valid && (h_stream == corner_stream), 4))
  else $error("point of the stream replaced before its deferred corner");

  // Nothing of a stream is in flight here once its check is done.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check
    logic in_flight;

    always_comb begin
      in_flight = point_valid_r && (point_stream_r == STREAM_W'(s));
      for (int i = 0; i < MUL_LAT; i++) begin
        in_flight = in_flight || (along_v_r[i] && (al_stream_r[i] == STREAM_W'(s)));
      end
      for (int i = 0; i < DEFER; i++) begin
        in_flight = in_flight || (defer_valid_r[i] && (defer_stream_r[i] == STREAM_W'(s)));
      end
      in_flight = in_flight || (corner_valid_r && (corner_stream_r == STREAM_W'(s)));
    end

    a_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_done[s] |-> !in_flight)
    else $error("stream %0d check done with work in flight", s);
  end
`endif

endmodule
