// Margin clamp of the smoother: test points, quadratic test terms and the search of the factor.
module kv_smoother_clamp
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame settings, held for the frame
    input logic               i_lens_en,
    input logic signed [23:0] i_crop_x,       // Q14.8, edge system
    input logic signed [23:0] i_crop_y,
    input logic signed [31:0] i_cx,           // Q16.16
    input logic signed [31:0] i_cy,
    input logic        [31:0] i_fx,           // Q16.16
    input logic        [31:0] i_fy,
    input logic        [17:0] i_scale_x,      // Q2.16
    input logic        [17:0] i_scale_y,
    input logic        [31:0] i_span_x,       // out_w * scale_x, Q15.16
    input logic        [31:0] i_span_y,
    input logic        [31:0] i_room_x,       // Q16.16, never negative
    input logic        [31:0] i_room_y,
    input lane_t              i_stretch [4],  // kxx', kxy', kyx', kyy', Q15.16
    input lanes_t             i_corr,         // correction c, c.w >= 0
    input logic               i_recip_ok,     // reciprocals of fx and fy returned
    input recip_t             i_recip_fx,
    input recip_t             i_recip_fy,

    // lane operations of the sequencer
    input logic       i_begin,    // the correction is settled
    input logic [1:0] i_term,     // term of the operation being issued
    input logic       i_hold,     // lane sums of the operation are valid
    input logic       i_write,    // the step after the hold step
    input acc_t       i_acc  [4],

    output logic   [ 1:0] o_last_term,  // terms of the next operation, less one
    output lanes_t        o_a,
    output lanes_t        o_b,
    output logic          o_go,         // the next operation may issue
    output logic          o_done,       // the clamp is decided
    output logic          o_clamped,
    output logic   [11:0] o_k           // clamp factor in steps of 1/4096
);

  localparam int TW = QUAT_W;
  localparam int SETUP_CYCLES = 3;
  localparam int K_W = 12;
  localparam lane_t ONE29 = lane_t'(32'sh2000_0000);  // 1.0 in Q3.29
  localparam lane_t ONE28 = lane_t'(32'sh1000_0000);  // 1.0 in Q4.28
  localparam lane_t ONE16 = lane_t'(32'sh0001_0000);  // 1.0 in Q15.16

  typedef enum logic [3:0] {
    ST_SETUP,
    ST_TX0,
    ST_TX1,
    ST_G1,
    ST_G2,
    ST_G3,
    ST_Z,
    ST_Y,
    ST_P,
    ST_E1,
    ST_C1,
    ST_E2,
    ST_C2,
    ST_Q,
    ST_DONE
  } step_e;

  // Quadratic tests of a candidate, one lane per corner or midpoint.
  localparam int Q_LEFT = 0;
  localparam int Q_RIGHT = 1;
  localparam int Q_TOP = 2;
  localparam int Q_BOTTOM = 3;
  localparam int Q_FRONT = 4;
  localparam int Q_MID = 5;
  localparam int NUM_Q = 6;

  step_e           step_r;
  logic  [    2:0] point_r;  // corners 0 to 3, then the midpoints
  logic  [    2:0] qop_r;
  logic  [    1:0] setup_r;
  logic            lens_r;
  logic            full_r;  // testing c itself
  logic            clamped_r;
  logic  [K_W-1:0] k_r;
  logic  [    3:0] bit_r;
  logic  [  K_W:0] kc_r;  // candidate in 1/4096, up to 4096
  logic            pass_r;
  logic            done_r;

  // GEOMETRY
  // Offsets of the test points from the principal point in Q15.17 and then Q16.16, and the
  // constants of the four edges of the margin rectangle.
  localparam int GW = 36;

  logic signed [GW-1:0] base_x_r;  // crop_x - 0.5 - cx, Q.17
  logic signed [GW-1:0] base_y_r;
  logic signed [GW-1:0] far_x_r;  // 2 span - scale, Q.17
  logic signed [GW-1:0] far_y_r;
  logic signed [GW-1:0] off_x_r[3];  // x0, x1 and xm less cx, Q.17
  logic signed [GW-1:0] off_y_r[3];
  lane_t nax_r[3];  // -(x - cx), Q16.16
  lane_t nay_r[3];
  lane_t edge_n_r[4];  // left, right, top, bottom: -(limit - c) or (limit - c)
  lane_t t0_near_r[2];  // -room, Q20.12, x and y
  lane_t t0_far_r[2];  // -(room + crop size), Q20.12
  lane_t neg_fx_r;
  lane_t neg_fy_r;
  lane_t nm_fx_r;  // -1 / fx mantissa, Q1.30
  lane_t nm_fy_r;
  logic [5:0] shift_fx_r;
  logic [5:0] shift_fy_r;
  // verilator lint_off UNUSEDSIGNAL
  lanes_t corr_neg_r;  // -c, vector part
  // verilator lint_on UNUSEDSIGNAL

  function automatic lane_t sat_wide(input logic signed [GW-1:0] value);
    if (value > GW'(32'sh7fff_ffff)) return lane_t'(32'sh7fff_ffff);
    if (value < -GW'(33'sh0_8000_0000)) return lane_t'(32'sh8000_0000);
    return value[TW-1:0];
  endfunction

  logic signed [GW-1:0] room_x_w;
  logic signed [GW-1:0] room_y_w;
  logic signed [GW-1:0] size_x_w;  // crop size between the outer pixel centers, Q.16
  logic signed [GW-1:0] size_y_w;

  always_comb begin
    room_x_w = GW'(i_room_x);
    room_y_w = GW'(i_room_y);
    size_x_w = GW'(i_span_x) - GW'(i_scale_x);
    size_y_w = GW'(i_span_y) - GW'(i_scale_y);
  end

  // Three set-up cycles: the bases, then the point offsets, then the edge constants.
  always_ff @(posedge i_clk) begin
    if (i_begin) begin
      base_x_r <= (GW'(i_crop_x) <<< 9) - GW'(1 << 16) - (GW'(i_cx) <<< 1);
      base_y_r <= (GW'(i_crop_y) <<< 9) - GW'(1 << 16) - (GW'(i_cy) <<< 1);
      far_x_r  <= (GW'(i_span_x) <<< 1) - GW'(i_scale_x);
      far_y_r  <= (GW'(i_span_y) <<< 1) - GW'(i_scale_y);
      lens_r   <= i_lens_en;
      for (int c = 1; c < 4; c++) begin
        corr_neg_r[c] <= neg_sat(i_corr[c]);
      end
      corr_neg_r[0] <= '0;
      neg_fx_r <= -lane_t'(i_fx);
      neg_fy_r <= -lane_t'(i_fy);
    end
    if (step_r == ST_SETUP && setup_r == 2'd0) begin
      off_x_r[0]   <= base_x_r + GW'(i_scale_x);
      off_x_r[1]   <= base_x_r + far_x_r;
      off_x_r[2]   <= base_x_r + GW'(i_span_x);
      off_y_r[0]   <= base_y_r + GW'(i_scale_y);
      off_y_r[1]   <= base_y_r + far_y_r;
      off_y_r[2]   <= base_y_r + GW'(i_span_y);
      t0_near_r[0] <= -lane_t'(i_room_x >> 4);
      t0_near_r[1] <= -lane_t'(i_room_y >> 4);
      t0_far_r[0]  <= sat_wide(-((room_x_w + size_x_w) >>> 4));
      t0_far_r[1]  <= sat_wide(-((room_y_w + size_y_w) >>> 4));
    end
    if (step_r == ST_SETUP && setup_r == 2'd1) begin
      for (int i = 0; i < 3; i++) begin
        nax_r[i] <= sat_wide(-(off_x_r[i] >>> 1));
        nay_r[i] <= sat_wide(-(off_y_r[i] >>> 1));
      end
      edge_n_r[0] <= sat_wide((off_x_r[0] >>> 1) - room_x_w);
      edge_n_r[1] <= sat_wide(-(off_x_r[1] >>> 1) - room_x_w);
      edge_n_r[2] <= sat_wide((off_y_r[0] >>> 1) - room_y_w);
      edge_n_r[3] <= sat_wide(-(off_y_r[1] >>> 1) - room_y_w);
    end
  end

  // Reciprocal mantissas, negated so that the negated offsets give +tx. They are copied in
  // every cycle, because a frame without the filter reaches the clamp before they return.
  always_ff @(posedge i_clk) begin
    nm_fx_r    <= -lane_t'({1'b0, i_recip_fx.mant[31:1]});
    nm_fy_r    <= -lane_t'({1'b0, i_recip_fy.mant[31:1]});
    shift_fx_r <= 6'(i_recip_fx.exp) + 6'd1;
    shift_fy_r <= 6'(i_recip_fy.exp) + 6'd1;
  end

  // STORED TERMS
  lane_t tx_r[3];  // x0, x1, xm, Q3.29
  lane_t ty_r[3];
  lane_t g_r[3][3];  // |c|^2 R(c), Q2.30
  // verilator lint_off UNUSEDSIGNAL
  lanes_t y_r;  // Y and Z of the point, Q4.28, in lanes 0 to 2
  lanes_t z_r;
  // verilator lint_on UNUSEDSIGNAL
  lanes_t p_abs_r;  // |hx(Y)|, |hx(Z)|, |hy(Y)|, |hy(Z)|, Q20.12
  lanes_t e_r;  // edge terms before the stretch, Q20.12
  lane_t t1_r[NUM_Q][4];  // weights of 2 lambda (1 - lambda) and lambda^2
  lane_t t2_r[NUM_Q][4];

  // the ray of the present point
  lane_t tx_p;
  lane_t ty_p;
  lane_t nax_p;
  lane_t nay_p;

  always_comb begin
    unique case (point_r)
      3'd0: begin
        tx_p = tx_r[0];
        ty_p = ty_r[0];
      end
      3'd1: begin
        tx_p = tx_r[1];
        ty_p = ty_r[0];
      end
      3'd2: begin
        tx_p = tx_r[0];
        ty_p = ty_r[1];
      end
      3'd3: begin
        tx_p = tx_r[1];
        ty_p = ty_r[1];
      end
      3'd4: begin
        tx_p = tx_r[2];
        ty_p = ty_r[0];
      end
      3'd5: begin
        tx_p = tx_r[2];
        ty_p = ty_r[1];
      end
      3'd6: begin
        tx_p = tx_r[0];
        ty_p = ty_r[2];
      end
      default: begin
        tx_p = tx_r[1];
        ty_p = ty_r[2];
      end
    endcase
    unique case (point_r)
      3'd0, 3'd2, 3'd6: nax_p = nax_r[0];
      3'd1, 3'd3, 3'd7: nax_p = nax_r[1];
      default: nax_p = nax_r[2];
    endcase
    unique case (point_r)
      3'd0, 3'd1, 3'd4: nay_p = nay_r[0];
      3'd2, 3'd3, 3'd5: nay_p = nay_r[1];
      default: nay_p = nay_r[2];
    endcase
  end

  // The edge of a midpoint: top, bottom, left, right.
  logic [1:0] mid_edge;
  logic       mid_y;

  always_comb begin
    unique case (point_r)
      3'd4: mid_edge = 2'd2;
      3'd5: mid_edge = 2'd3;
      3'd6: mid_edge = 2'd0;
      default: mid_edge = 2'd1;
    endcase
    mid_y = mid_edge[1];
  end

  // CANDIDATE WEIGHTS
  // (1 - lambda)^2, 2 lambda (1 - lambda) and lambda^2 in Q2.30, exact, two cycles after the
  // candidate changes.
  logic  [2*K_W+1:0] sq_a_r;
  logic  [2*K_W+1:0] sq_c_r;
  lane_t             wa_r;
  lane_t             wb_r;
  lane_t             wc_r;
  logic  [      1:0] weight_age_r;

  logic  [    K_W:0] kc_rest;

  assign kc_rest = 13'd4096 - kc_r;

  always_ff @(posedge i_clk) begin
    sq_a_r <= (2 * K_W + 2)'(kc_rest) * (2 * K_W + 2)'(kc_rest);
    sq_c_r <= (2 * K_W + 2)'(kc_r) * (2 * K_W + 2)'(kc_r);
    wa_r   <= lane_t'({sq_a_r, 6'd0});
    wc_r   <= lane_t'({sq_c_r, 6'd0});
    wb_r   <= lane_t'({(2 * K_W + 2)'(1 << 24) - sq_a_r - sq_c_r, 6'd0});
  end

  // OPERANDS
  logic   [1:0] last_term;
  lanes_t       op_a;
  lanes_t       op_b;

  always_comb begin
    last_term = 2'd0;
    op_a = '0;
    op_b = '0;
    unique case (step_r)
      ST_TX0: begin
        op_a = {nay_r[1], nay_r[0], nax_r[1], nax_r[0]};
        op_b = {nm_fy_r, nm_fy_r, nm_fx_r, nm_fx_r};
      end
      ST_TX1: begin
        op_a = {lane_t'(0), lane_t'(0), nay_r[2], nax_r[2]};
        op_b = {lane_t'(0), lane_t'(0), nm_fy_r, nm_fx_r};
      end
      // diagonal: w w + x x - y y - z z and its two mates, one quaternion part per term
      ST_G1: begin
        last_term = 2'd3;
        op_a = broadcast(i_corr[i_term]);
        unique case (i_term)
          2'd0: op_b = broadcast(i_corr[0]);
          2'd1: op_b = {i_corr[1], corr_neg_r[1], corr_neg_r[1], i_corr[1]};
          2'd2: op_b = {i_corr[2], corr_neg_r[2], i_corr[2], corr_neg_r[2]};
          default: op_b = {i_corr[3], i_corr[3], corr_neg_r[3], corr_neg_r[3]};
        endcase
      end
      // halves of G01, G10, G02, G20
      ST_G2: begin
        last_term = 2'd1;
        if (i_term == 2'd0) begin
          op_a = broadcast(i_corr[1]);
          op_b = {i_corr[3], i_corr[3], i_corr[2], i_corr[2]};
        end else begin
          op_a = broadcast(i_corr[0]);
          op_b = {corr_neg_r[2], i_corr[2], i_corr[3], corr_neg_r[3]};
        end
      end
      // halves of G12, G21
      ST_G3: begin
        last_term = 2'd1;
        if (i_term == 2'd0) begin
          op_a = {lane_t'(0), lane_t'(0), i_corr[2], i_corr[2]};
          op_b = {lane_t'(0), lane_t'(0), i_corr[3], i_corr[3]};
        end else begin
          op_a = {lane_t'(0), lane_t'(0), i_corr[0], i_corr[0]};
          op_b = {lane_t'(0), lane_t'(0), i_corr[1], corr_neg_r[1]};
        end
      end
      ST_Z: begin
        last_term = 2'd2;
        for (int r = 0; r < 3; r++) begin
          unique case (i_term)
            2'd0: op_a[r] = g_r[r][0];
            2'd1: op_a[r] = g_r[r][1];
            default: op_a[r] = g_r[r][2];
          endcase
        end
        unique case (i_term)
          2'd0: op_b = {lane_t'(0), tx_p, tx_p, tx_p};
          2'd1: op_b = {lane_t'(0), ty_p, ty_p, ty_p};
          default: op_b = {lane_t'(0), ONE29, ONE29, ONE29};
        endcase
      end
      // Y = c.w d + c x d
      ST_Y: begin
        last_term = 2'd2;
        unique case (i_term)
          2'd0: begin
            op_a = {lane_t'(0), i_corr[0], i_corr[0], i_corr[0]};
            op_b = {lane_t'(0), ONE29, ty_p, tx_p};
          end
          2'd1: begin
            op_a = {lane_t'(0), i_corr[1], i_corr[3], i_corr[2]};
            op_b = {lane_t'(0), ty_p, tx_p, ONE29};
          end
          default: begin
            op_a = {lane_t'(0), corr_neg_r[2], corr_neg_r[1], corr_neg_r[3]};
            op_b = {lane_t'(0), tx_p, ONE29, ty_p};
          end
        endcase
      end
      // hx and hy of Y and Z
      ST_P: begin
        last_term = 2'd1;
        if (i_term == 2'd0) begin
          op_a = {lane_t'(i_fy), lane_t'(i_fy), lane_t'(i_fx), lane_t'(i_fx)};
          op_b = {z_r[1], y_r[1], z_r[0], y_r[0]};
        end else begin
          op_a = {nay_p, nay_p, nax_p, nax_p};
          op_b = {z_r[2], y_r[2], z_r[2], y_r[2]};
        end
      end
      // left and right edges, or the midpoint's own edge
      ST_E1: begin
        last_term = 2'd1;
        if (point_r[2]) begin
          if (i_term == 2'd0) begin
            op_a = broadcast(edge_a(mid_edge));
            op_b = mid_y ? {z_r[1], y_r[1], z_r[1], y_r[1]} : {z_r[0], y_r[0], z_r[0], y_r[0]};
          end else begin
            op_a = broadcast(edge_n_r[mid_edge]);
            op_b = {z_r[2], y_r[2], z_r[2], y_r[2]};
          end
        end else if (i_term == 2'd0) begin
          op_a = {lane_t'(i_fx), lane_t'(i_fx), neg_fx_r, neg_fx_r};
          op_b = {z_r[0], y_r[0], z_r[0], y_r[0]};
        end else begin
          op_a = {edge_n_r[1], edge_n_r[1], edge_n_r[0], edge_n_r[0]};
          op_b = {z_r[2], y_r[2], z_r[2], y_r[2]};
        end
      end
      ST_E2: begin
        last_term = 2'd1;
        if (i_term == 2'd0) begin
          op_a = {lane_t'(i_fy), lane_t'(i_fy), neg_fy_r, neg_fy_r};
          op_b = {z_r[1], y_r[1], z_r[1], y_r[1]};
        end else begin
          op_a = {edge_n_r[3], edge_n_r[3], edge_n_r[2], edge_n_r[2]};
          op_b = {z_r[2], y_r[2], z_r[2], y_r[2]};
        end
      end
      // stretched terms: E + k |hx| + k |hy|, across for C1 and a midpoint of the left or
      // right edge, down for C2 and a midpoint of the top or bottom edge
      ST_C1, ST_C2: begin
        logic down;
        down = (step_r == ST_C2) || (point_r[2] && mid_y);
        last_term = 2'd2;
        unique case (i_term)
          2'd0: begin
            op_a = e_r;
            op_b = broadcast(ONE16);
          end
          2'd1: begin
            op_a = down ? {p_abs_r[3], p_abs_r[2], p_abs_r[3], p_abs_r[2]}
                        : {p_abs_r[1], p_abs_r[0], p_abs_r[1], p_abs_r[0]};
            op_b = broadcast(down ? i_stretch[3] : i_stretch[0]);
          end
          default: begin
            op_a = down ? {p_abs_r[1], p_abs_r[0], p_abs_r[1], p_abs_r[0]}
                        : {p_abs_r[3], p_abs_r[2], p_abs_r[3], p_abs_r[2]};
            op_b = broadcast(down ? i_stretch[2] : i_stretch[1]);
          end
        endcase
      end
      // one quadratic per lane
      ST_Q: begin
        last_term = 2'd2;
        unique case (i_term)
          2'd0: begin
            for (int l = 0; l < 4; l++) op_a[l] = t0_of(qop_r, l);
            op_b = broadcast(wa_r);
          end
          2'd1: begin
            op_a = t_of(t1_r, qop_r);
            op_b = broadcast(wb_r);
          end
          default: begin
            op_a = t_of(t2_r, qop_r);
            op_b = broadcast(wc_r);
          end
        endcase
      end
      default: begin
      end
    endcase
  end

  function automatic lanes_t t_of(input lane_t t[NUM_Q][4], input logic [2:0] qop);
    lanes_t lanes;
    for (int l = 0; l < 4; l++) begin
      unique case (qop)
        3'd0: lanes[l] = t[0][l];
        3'd1: lanes[l] = t[1][l];
        3'd2: lanes[l] = t[2][l];
        3'd3: lanes[l] = t[3][l];
        3'd4: lanes[l] = t[4][l];
        default: lanes[l] = t[5][l];
      endcase
    end
    return lanes;
  endfunction

  // The x or y factor of an edge: -fx left, fx right, -fy top, fy bottom.
  function automatic lane_t edge_a(input logic [1:0] edge_index);
    unique case (edge_index)
      2'd0: return neg_fx_r;
      2'd1: return lane_t'(i_fx);
      2'd2: return neg_fy_r;
      default: return lane_t'(i_fy);
    endcase
  endfunction

  // The value of a test at no correction: less the room, and for a corner against the far
  // edge less the crop size as well.
  function automatic lane_t t0_of(input logic [2:0] qop, input int lane);
    unique case (qop)
      3'(Q_LEFT): return (lane[0] == 1'b0) ? t0_near_r[0] : t0_far_r[0];
      3'(Q_RIGHT): return (lane[0] == 1'b1) ? t0_near_r[0] : t0_far_r[0];
      3'(Q_TOP): return (lane[1] == 1'b0) ? t0_near_r[1] : t0_far_r[1];
      3'(Q_BOTTOM): return (lane[1] == 1'b1) ? t0_near_r[1] : t0_far_r[1];
      3'(Q_FRONT): return ONE28;
      default: return (lane < 2) ? t0_near_r[1] : t0_near_r[0];
    endcase
  endfunction

  assign o_last_term = last_term;
  assign o_a = op_a;
  assign o_b = op_b;

  // WRITE-BACK
  // The hold step shifts and saturates the lane sums, and the step after stores them.
  logic   [5:0] shift        [4];
  lanes_t       lane_fmt;
  logic   [3:0] lane_pass;
  lanes_t       fmt_r;
  logic   [3:0] pass_lanes_r;

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      unique case (step_r)
        ST_TX0: shift[l] = (l < 2) ? shift_fx_r : shift_fy_r;
        ST_TX1: shift[l] = (l == 0) ? shift_fx_r : shift_fy_r;
        ST_G1: shift[l] = 6'd30;
        ST_G2, ST_G3: shift[l] = 6'd29;
        ST_Z, ST_Y: shift[l] = 6'd31;
        ST_C1, ST_C2: shift[l] = 6'd16;
        default: shift[l] = 6'd32;
      endcase
    end
    for (int l = 0; l < 4; l++) begin
      logic signed [ACC_W-1:0] shifted;
      shifted = i_acc[l] >>> shift[l];
      if (shifted > ACC_W'(32'sh7fff_ffff)) begin
        lane_fmt[l] = lane_t'(32'sh7fff_ffff);
      end else if (shifted < -ACC_W'(33'sh0_8000_0000)) begin
        lane_fmt[l] = lane_t'(32'sh8000_0000);
      end else begin
        lane_fmt[l] = shifted[TW-1:0];
      end
      // a test passes at or below zero, a corner in front above zero
      if (qop_r == 3'(Q_FRONT)) begin
        lane_pass[l] = !i_acc[l][ACC_W-1] && (i_acc[l] != '0);
      end else begin
        lane_pass[l] = i_acc[l][ACC_W-1] || (i_acc[l] == '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hold) begin
      fmt_r        <= lane_fmt;
      pass_lanes_r <= lane_pass;
    end
  end

  function automatic lane_t abs_lane(input lane_t value);
    return value[TW-1] ? neg_sat(value) : value;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      unique case (step_r)
        ST_TX0: begin
          tx_r[0] <= fmt_r[0];
          tx_r[1] <= fmt_r[1];
          ty_r[0] <= fmt_r[2];
          ty_r[1] <= fmt_r[3];
        end
        ST_TX1: begin
          tx_r[2] <= fmt_r[0];
          ty_r[2] <= fmt_r[1];
        end
        ST_G1: begin
          g_r[0][0] <= fmt_r[0];
          g_r[1][1] <= fmt_r[1];
          g_r[2][2] <= fmt_r[2];
        end
        ST_G2: begin
          g_r[0][1] <= fmt_r[0];
          g_r[1][0] <= fmt_r[1];
          g_r[0][2] <= fmt_r[2];
          g_r[2][0] <= fmt_r[3];
        end
        ST_G3: begin
          g_r[1][2] <= fmt_r[0];
          g_r[2][1] <= fmt_r[1];
        end
        ST_Z: begin
          z_r <= fmt_r;
          if (!point_r[2]) t2_r[Q_FRONT][point_r[1:0]] <= fmt_r[2];
        end
        ST_Y: begin
          y_r <= fmt_r;
          if (!point_r[2]) t1_r[Q_FRONT][point_r[1:0]] <= fmt_r[2];
        end
        ST_P: begin
          for (int l = 0; l < 4; l++) p_abs_r[l] <= abs_lane(fmt_r[l]);
        end
        // lanes 0 and 1 hold the left (top) edge, lanes 2 and 3 the right (bottom) edge
        ST_E1: begin
          e_r <= fmt_r;
          if (!lens_r) begin
            t1_r[Q_LEFT][point_r[1:0]]  <= fmt_r[0];
            t2_r[Q_LEFT][point_r[1:0]]  <= fmt_r[1];
            t1_r[Q_RIGHT][point_r[1:0]] <= fmt_r[2];
            t2_r[Q_RIGHT][point_r[1:0]] <= fmt_r[3];
          end
        end
        ST_E2: begin
          e_r <= fmt_r;
          if (!lens_r) begin
            t1_r[Q_TOP][point_r[1:0]]    <= fmt_r[0];
            t2_r[Q_TOP][point_r[1:0]]    <= fmt_r[1];
            t1_r[Q_BOTTOM][point_r[1:0]] <= fmt_r[2];
            t2_r[Q_BOTTOM][point_r[1:0]] <= fmt_r[3];
          end
        end
        ST_C1: begin
          if (point_r[2]) begin
            t1_r[Q_MID][point_r[1:0]] <= fmt_r[0];
            t2_r[Q_MID][point_r[1:0]] <= fmt_r[1];
          end else begin
            t1_r[Q_LEFT][point_r[1:0]]  <= fmt_r[0];
            t2_r[Q_LEFT][point_r[1:0]]  <= fmt_r[1];
            t1_r[Q_RIGHT][point_r[1:0]] <= fmt_r[2];
            t2_r[Q_RIGHT][point_r[1:0]] <= fmt_r[3];
          end
        end
        ST_C2: begin
          t1_r[Q_TOP][point_r[1:0]]    <= fmt_r[0];
          t2_r[Q_TOP][point_r[1:0]]    <= fmt_r[1];
          t1_r[Q_BOTTOM][point_r[1:0]] <= fmt_r[2];
          t2_r[Q_BOTTOM][point_r[1:0]] <= fmt_r[3];
        end
        default: begin
        end
      endcase
    end
  end

  // SEQUENCE
  logic [2:0] last_point;
  logic [2:0] last_qop;
  logic       all_pass;

  assign last_point = lens_r ? 3'd7 : 3'd3;
  assign last_qop   = lens_r ? 3'(Q_MID) : 3'(Q_FRONT);
  assign all_pass   = pass_r && (pass_lanes_r == 4'hf);

  always_ff @(posedge i_clk) begin
    logic point_done;
    point_done = 1'b0;
    if (!i_rst_n) begin
      step_r       <= ST_DONE;
      done_r       <= 1'b0;
      clamped_r    <= 1'b0;
      weight_age_r <= '0;
    end else begin
      if (weight_age_r != 2'd3) weight_age_r <= weight_age_r + 1'b1;
      if (i_begin) begin
        step_r    <= ST_SETUP;
        setup_r   <= '0;
        point_r   <= '0;
        done_r    <= 1'b0;
        clamped_r <= 1'b0;
        k_r       <= '0;
      end else if (step_r == ST_SETUP) begin
        setup_r <= setup_r + 1'b1;
        if (setup_r == 2'(SETUP_CYCLES - 1)) step_r <= ST_TX0;
      end else if (i_write) begin
        unique case (step_r)
          ST_TX0: step_r <= lens_r ? ST_TX1 : ST_G1;
          ST_TX1: step_r <= ST_G1;
          ST_G1:  step_r <= ST_G2;
          ST_G2:  step_r <= ST_G3;
          ST_G3:  step_r <= ST_Z;
          ST_Z:   step_r <= ST_Y;
          ST_Y:   step_r <= lens_r ? ST_P : ST_E1;
          ST_P:   step_r <= ST_E1;
          ST_E1: begin
            if (lens_r) begin
              step_r <= ST_C1;
            end else begin
              step_r <= ST_E2;
            end
          end
          ST_C1: begin
            if (point_r[2]) begin
              point_done = 1'b1;
            end else begin
              step_r <= ST_E2;
            end
          end
          ST_E2: begin
            if (lens_r) begin
              step_r <= ST_C2;
            end else begin
              point_done = 1'b1;
            end
          end
          ST_C2:  point_done = 1'b1;
          ST_Q: begin
            pass_r <= (qop_r == '0) ? (pass_lanes_r == 4'hf) : all_pass;
            if (qop_r != last_qop) begin
              qop_r <= qop_r + 1'b1;
            end else begin
              qop_r <= '0;
              if (full_r) begin
                // c itself: pass ends the clamp, a failure starts the search at 1/2
                full_r <= 1'b0;
                if (all_pass) begin
                  step_r <= ST_DONE;
                  done_r <= 1'b1;
                end else begin
                  clamped_r <= 1'b1;
                  bit_r     <= 4'd11;
                  kc_r      <= 13'd2048;
                end
              end else begin
                logic [K_W-1:0] k_next;
                k_next = all_pass ? kc_r[K_W-1:0] : k_r;
                k_r <= k_next;
                if (bit_r == 4'd0) begin
                  step_r <= ST_DONE;
                  done_r <= 1'b1;
                end else begin
                  bit_r <= bit_r - 1'b1;
                  kc_r  <= {1'b0, k_next} + (13'd1 << (bit_r - 1'b1));
                end
              end
            end
          end
          default: begin
          end
        endcase
      end
      // the next point, or the test of c itself after the last
      if (point_done) begin
        if (point_r == last_point) begin
          step_r <= ST_Q;
          qop_r  <= '0;
          full_r <= 1'b1;
          kc_r   <= 13'd4096;
        end else begin
          point_r <= point_r + 1'b1;
          step_r  <= ST_Z;
        end
      end
      // every write that can set a new candidate restarts its weights
      if (i_write && (step_r != ST_Q || qop_r == last_qop)) weight_age_r <= '0;
      if (i_begin) weight_age_r <= '0;
    end
  end

  // A candidate waits for its weights, the first step for the reciprocals.
  always_comb begin
    unique case (step_r)
      ST_SETUP, ST_DONE: o_go = 1'b0;
      ST_TX0: o_go = i_recip_ok;
      ST_Q: o_go = (qop_r != '0) || (weight_age_r == 2'd3);
      default: o_go = 1'b1;
    endcase
  end

  assign o_done    = done_r;
  assign o_clamped = clamped_r;
  assign o_k       = k_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> $past(i_hold));
  a_no_write_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write |-> !(step_r inside {ST_SETUP, ST_DONE}));
  a_candidate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_r == ST_Q) |-> (kc_r <= 13'd4096) && (kc_r != '0));
  a_corner_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_r inside {ST_E2, ST_C2}) |-> !point_r[2]);
`endif

endmodule
