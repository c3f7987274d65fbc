// Virtual camera step of one stream frame: low-pass, horizon lock and margin clamp.
module kv_smoother_calc
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input quat_t i_q_meas,  // measured at the row-0 exposure midpoint
    input quat_t i_q_pred,  // predicted at scan-out, late latch
    input logic i_ll_en,
    input logic [LL_BUDGET_W-1:0] i_budget,  // Q0.20 rad per row and axis
    input quat_t i_q_prev,  // virtual orientation of the last frame
    input logic i_prev_valid,
    input quat_t i_q_ref,  // horizon-lock reference
    input logic i_ref_valid,
    input logic i_eis_en,
    input logic i_lock,
    input logic [31:0] i_fx,  // Q16.16
    input logic [31:0] i_fy,
    input logic [31:0] i_cx,  // Q16.16, signed
    input logic [31:0] i_cy,
    input logic [23:0] i_crop_x,  // Q14.8, signed
    input logic [23:0] i_crop_y,
    input logic [OUT_DIM_W-1:0] i_out_w,
    input logic [OUT_DIM_W-1:0] i_out_h,
    input logic [17:0] i_scale_x,  // Q2.16
    input logic [17:0] i_scale_y,
    input logic [15:0] i_margin_x,
    input logic [15:0] i_margin_y,
    input logic [7:0][15:0] i_coef,  // Q0.16 by correction eighths
    input logic i_lens_en,
    input logic [23:0] i_lens_scale_x,  // Q0.24 grid cells per pixel
    input logic [23:0] i_lens_scale_y,
    input logic [15:0] i_lens_kxx,  // Q10.5 stretch values of the table
    input logic [15:0] i_lens_kxy,
    input logic [15:0] i_lens_kyx,
    input logic [15:0] i_lens_kyy,
    input logic [23:0] i_lens_ex,  // Q16.8, margin the table uses at rest
    input logic [23:0] i_lens_ey,
    output logic o_done,
    output quat_t o_q_virtual,
    output logic o_clamped,
    output quat_t o_q_ref,
    output logic o_ref_valid,
    output logic [LL_BUDGET_W-1:0] o_row_budget  // rows' half angle, 20 fraction bits
);

  localparam int ITERATIONS = 4;
  localparam int USE_W = 32;  // margin use, Q8.24
  localparam logic [USE_W-1:0] USE_ONE = 32'h0100_0000;
  localparam logic signed [SUM_W-1:0] TWIST_MIN = SUM_W'(64'sd1 << 48);  // 2^-12

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_START,
    ST_ISSUE,
    ST_WAIT,
    ST_HOLD,
    ST_C0,
    ST_C0_DONE,
    ST_USE_A,
    ST_USE_B,
    ST_USE_C,
    ST_ALPHA,
    ST_LERP_DONE,
    ST_LOCK,
    ST_TWIST,
    ST_TWIST_CHECK,
    ST_TWIST_DONE,
    ST_LOCK_DONE,
    ST_C1,
    ST_C1_DONE,
    ST_CL_BEGIN,
    ST_CL_WB,
    ST_CL_NEXT,
    ST_BETA_DONE,
    ST_CLAMP_DONE,
    ST_NZ_DOT,
    ST_NZ_HALF,
    ST_NZ_SUM,
    ST_NZ_SUM2,
    ST_NZ_SHIFT,
    ST_NZ_PREP,
    ST_NZ_Y2,
    ST_NZ_T,
    ST_NZ_Y,
    ST_NZ_NEXT,
    ST_NZ_DONE,
    ST_DONE,
    // The lens steps come last, so the codes of the other steps are those without them.
    ST_LENS_K,
    ST_LENS_UP,
    ST_USE_S,
    ST_USE_T,
    ST_USE_V,
    ST_USE_U,
    ST_USE_R,
    // late latch without a filter step: q_l is the prediction
    ST_LL_SPAN_A,
    ST_LL_SPAN_B,
    ST_LL_ROOM,
    ST_LL_BUDGET
  } state_e;

  typedef enum logic [2:0] {
    OP_ELEM,
    OP_QMUL,
    OP_LERP,
    OP_STRETCH,
    OP_CLAMP
  } op_e;

  // LANES
  logic mac_valid;
  logic mac_first;
  logic mac_last;
  lanes_t mac_a;
  lanes_t mac_b;
  logic mac_done;
  acc_t mac_acc[4];
  lanes_t acc_round;

  kv_quat_mac u_mac (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mac_valid),
      .i_first(mac_first),
      .i_last (mac_last),
      .i_a    (mac_a),
      .i_b    (mac_b),
      .o_valid(mac_done),
      .o_acc  (mac_acc)
  );

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      acc_round[c] = round30(mac_acc[c]);
    end
  end

  // SEQUENCER STATE
  state_e                   state_r;
  state_e                   ret_r;  // step after the lane operation
  state_e                   use_ret_r;  // step after the margin use
  state_e                   norm_ret_r;  // step after a normalization
  op_e                      op_r;
  lanes_t                   op_a_r;
  lanes_t                   op_b_r;
  logic                     op_conj_r;
  lane_t                    op_t_r;  // lerp weight
  logic   [            1:0] term_r;
  logic   [            1:0] iter_r;

  lanes_t                   q_meas_r;
  lanes_t                   q_filt_r;  // filter input, q_p with late latch
  logic                     direct_r;  // late latch with q_l = q_p
  logic                     budget_r;  // margins less the shift of the rows' turn
  logic   [LL_BUDGET_W-1:0] row_budget_r;
  lanes_t                   q_prev_r;
  lanes_t                   q_ref_r;
  lanes_t                   q_smooth_r;
  lanes_t                   q_level_r;
  lanes_t                   q_out_r;
  lanes_t                   corr_r;
  logic                     clamped_r;
  logic                     done_r;
  logic                     ref_valid_r;

  logic   [      USE_W-1:0] m0_r;

  logic   [  OUT_DIM_W-1:0] out_w_r;
  logic   [  OUT_DIM_W-1:0] out_h_r;
  logic   [           17:0] scale_x_r;
  logic   [           17:0] scale_y_r;

  lanes_t                   norm_in_r;
  lanes_t                   acc_round_r;  // lane results, rounded in the hold step

  // MARGIN USE
  logic   [      USE_W-1:0] u_x_r;
  logic   [      USE_W-1:0] u_y_r;
  logic   [      USE_W-1:0] use_x_r;
  logic   [      USE_W-1:0] use_y_r;
  // The margin use reads the vector part only.
  // verilator lint_off UNUSEDSIGNAL
  lanes_t                   corr_abs;
  // verilator lint_on UNUSEDSIGNAL
  logic                     lens_en;
  lane_t                    stretch_k                                              [4];
  logic   [      USE_W-1:0] stretch_u                                              [2];
  logic   [           31:0] span_x;
  logic   [           31:0] span_y;
  logic   [      USE_W-1:0] u_x16;
  logic   [      USE_W-1:0] u_y16;
  logic   [           15:0] u_x_low;
  logic   [           15:0] u_y_low;
  logic   [      USE_W-1:0] use_x_nxt;
  logic   [      USE_W-1:0] use_y_nxt;
  logic   [            2:0] recip_seen;
  lane_t                    margin_inverse                                         [2];
  lane_t                    stretch                                                [4];
  recip_t                   recip_fx;
  recip_t                   recip_fy;
  logic   [           31:0] room_x;
  logic   [           31:0] room_y;
  logic                     budget_done;
  logic   [LL_BUDGET_W-1:0] row_budget;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      corr_abs[c] = corr_r[c][QUAT_W-1] ? neg_sat(corr_r[c]) : corr_r[c];
    end
  end

  kv_smoother_margin u_margin (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lens_en       (i_lens_en),
      .i_fine          (i_ll_en && !i_eis_en),
      .i_budget        (i_budget),
      .i_crop_x        (i_crop_x),
      .i_crop_y        (i_crop_y),
      .i_cx            (i_cx),
      .i_cy            (i_cy),
      .i_margin_x      (i_margin_x),
      .i_margin_y      (i_margin_y),
      .i_lens_ex       (i_lens_ex),
      .i_lens_ey       (i_lens_ey),
      .i_out_w         (out_w_r),
      .i_out_h         (out_h_r),
      .i_scale_x       (scale_x_r),
      .i_scale_y       (scale_y_r),
      .i_fx            (i_fx),
      .i_fy            (i_fy),
      .i_mac_acc       (mac_acc),
      .i_u_x           (u_x_r),
      .i_u_y           (u_y_r),
      .i_idle          (state_r == ST_IDLE),
      .i_start_step    (state_r == ST_START),
      .i_k_capture     (state_r == ST_LENS_K),
      .i_k_round       (state_r == ST_LENS_UP),
      .i_shift_capture (state_r == ST_USE_S),
      .i_shift_low     (state_r == ST_USE_T),
      .i_shift_high    (state_r == ST_USE_V),
      .i_budget_start  ((state_r == ST_LL_ROOM) && budget_r),
      .o_lens_en       (lens_en),
      .o_stretch_k     (stretch_k),
      .o_stretch       (stretch),
      .o_stretch_u     (stretch_u),
      .o_span_x        (span_x),
      .o_span_y        (span_y),
      .o_u_x16         (u_x16),
      .o_u_y16         (u_y16),
      .o_u_x_low       (u_x_low),
      .o_u_y_low       (u_y_low),
      .o_use_x         (use_x_nxt),
      .o_use_y         (use_y_nxt),
      .o_recip_seen    (recip_seen),
      .o_margin_inverse(margin_inverse),
      .o_recip_fx      (recip_fx),
      .o_recip_fy      (recip_fy),
      .o_room_x        (room_x),
      .o_room_y        (room_y),
      .o_budget_done   (budget_done),
      .o_row_budget    (row_budget)
  );

  // MARGIN CLAMP
  logic          cl_hold;
  logic   [ 1:0] cl_last_term;
  lanes_t        cl_a;
  lanes_t        cl_b;
  logic          cl_go;
  logic          cl_done;
  logic          cl_clamped;
  logic   [11:0] cl_k;

  assign cl_hold = (state_r == ST_HOLD) && (ret_r == ST_CL_WB);

  kv_smoother_clamp u_clamp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_lens_en  (lens_en),
      .i_crop_x   (i_crop_x),
      .i_crop_y   (i_crop_y),
      .i_cx       (i_cx),
      .i_cy       (i_cy),
      .i_fx       (i_fx),
      .i_fy       (i_fy),
      .i_scale_x  (scale_x_r),
      .i_scale_y  (scale_y_r),
      .i_span_x   (span_x),
      .i_span_y   (span_y),
      .i_room_x   (room_x),
      .i_room_y   (room_y),
      .i_stretch  (stretch),
      .i_corr     (corr_r),
      .i_recip_ok (recip_seen == 3'd4),
      .i_recip_fx (recip_fx),
      .i_recip_fy (recip_fy),
      .i_begin    (state_r == ST_CL_BEGIN),
      .i_term     (term_r),
      .i_hold     (cl_hold),
      .i_write    (state_r == ST_CL_WB),
      .i_acc      (mac_acc),
      .o_last_term(cl_last_term),
      .o_a        (cl_a),
      .o_b        (cl_b),
      .o_go       (cl_go),
      .o_done     (cl_done),
      .o_clamped  (cl_clamped),
      .o_k        (cl_k)
  );

  // OPERATION ISSUE
  logic [1:0] op_terms;

  always_comb begin
    unique case (op_r)
      OP_QMUL:    op_terms = 2'd3;
      OP_LERP:    op_terms = 2'd1;
      OP_STRETCH: op_terms = 2'd1;
      OP_CLAMP:   op_terms = cl_last_term;
      default:    op_terms = 2'd0;
    endcase
  end

  always_comb begin
    mac_valid = (state_r == ST_ISSUE);
    mac_first = (term_r == 2'd0);
    mac_last  = (term_r == op_terms);
    mac_a     = op_a_r;
    mac_b     = op_b_r;
    unique case (op_r)
      OP_QMUL: begin
        mac_a = qmul_term_a(op_a_r, op_conj_r, 32'(term_r));
        mac_b = qmul_term_b(op_b_r, 32'(term_r));
      end
      OP_LERP: begin
        // Term 0 carries p at full weight and term 1 adds t (q - p).
        if (term_r == 2'd0) begin
          mac_b = broadcast(Q_ONE);
        end else begin
          for (int c = 0; c < 4; c++) begin
            mac_a[c] = sub_sat(op_b_r[c], op_a_r[c]);
          end
          mac_b = broadcast(op_t_r);
        end
      end
      OP_STRETCH: begin
        // Term 0 carries each axis shift at 1 + k, term 1 adds the other axis at the shear k.
        if (term_r != 2'd0) begin
          mac_a = {op_a_r[2], op_a_r[3], op_a_r[0], op_a_r[1]};
          mac_b = {stretch_k[2], stretch_k[1], stretch_k[2], stretch_k[1]};
        end
      end
      OP_CLAMP: begin
        mac_a = cl_a;
        mac_b = cl_b;
      end
      default: begin
      end
    endcase
  end

  // NORMALIZATION
  lane_t  norm_n;
  lane_t  norm_y;
  lane_t  norm_newton;
  lanes_t norm_out;

  kv_smoother_norm u_norm (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_mac_acc(mac_acc),
      .i_acc0   (acc_round_r[0]),
      .i_hold   (state_r == ST_HOLD),
      .i_half   (state_r == ST_NZ_HALF),
      .i_sum    (state_r == ST_NZ_SUM),
      .i_carry  (state_r == ST_NZ_SUM2),
      .i_shift  (state_r == ST_NZ_SHIFT),
      .i_prep   (state_r == ST_NZ_PREP),
      .i_scale  (state_r == ST_NZ_Y2),
      .i_y_next ((state_r == ST_NZ_NEXT) && (iter_r != 2'(ITERATIONS - 1))),
      .i_finish (state_r == ST_NZ_DONE),
      .o_n      (norm_n),
      .o_y      (norm_y),
      .o_newton (norm_newton),
      .o_out    (norm_out)
  );

  // SEQUENCER
  logic        [USE_W-1:0] use_nxt;
  logic signed [SUM_W-1:0] twist_norm;
  lane_t                   alpha_nxt;
  logic        [      2:0] coef_index;

  always_comb begin
    use_nxt    = (use_x_r > use_y_r) ? use_x_r : use_y_r;
    twist_norm = SUM_W'(mac_acc[0]) + SUM_W'(mac_acc[1]);
    // Corrections at or beyond the margin take the last entry, and the clamp does the rest.
    coef_index = (m0_r >= USE_ONE) ? 3'd7 : m0_r[23:21];
    alpha_nxt  = lane_t'({i_coef[coef_index], 14'd0});
  end

  // Set up one lane operation and the step that reads its result.
  task automatic start_op(input op_e op, input lanes_t a, input lanes_t b, input logic conj_a,
                          input lane_t t, input state_e ret);
    op_r      <= op;
    op_t_r    <= t;
    op_a_r    <= a;
    op_b_r    <= b;
    op_conj_r <= conj_a;
    term_r    <= '0;
    ret_r     <= ret;
    state_r   <= ST_ISSUE;
  endtask

  task automatic start_norm(input lanes_t x, input state_e ret);
    norm_in_r  <= x;
    norm_ret_r <= ret;
    start_op(OP_ELEM, x, x, 1'b0, '0, ST_NZ_HALF);
  endtask

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      done_r      <= 1'b0;
      clamped_r   <= 1'b0;
      ref_valid_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_START;
          end
        end
        ST_START: begin
          clamped_r    <= 1'b0;
          row_budget_r <= '0;
          ref_valid_r  <= i_ref_valid && i_lock && i_eis_en;
          q_ref_r      <= quat_to_lanes(i_q_ref);
          q_meas_r     <= quat_to_lanes(i_q_meas);
          q_filt_r     <= quat_to_lanes(i_ll_en ? i_q_pred : i_q_meas);
          q_prev_r     <= quat_to_lanes(i_q_prev);
          q_out_r      <= quat_to_lanes(i_q_meas);
          out_w_r      <= i_out_w;
          out_h_r      <= i_out_h;
          scale_x_r    <= i_scale_x;
          scale_y_r    <= i_scale_y;
          direct_r     <= 1'b0;
          budget_r     <= i_ll_en && !i_eis_en;
          if (i_ll_en && (!i_eis_en || !i_prev_valid)) begin
            // Every late-latch frame goes through the clamp, so q_l is the prediction here.
            ref_valid_r <= 1'b0;
            q_level_r   <= quat_to_lanes(i_q_pred);
            direct_r    <= 1'b1;
            if (lens_en) begin
              start_op(OP_ELEM, {
                       lane_t'(i_lens_kyy),
                       lane_t'(i_lens_kyx),
                       lane_t'(i_lens_kxy),
                       lane_t'(i_lens_kxx)
                       }, {
                       lane_t'(i_lens_scale_y),
                       lane_t'(i_lens_scale_x),
                       lane_t'(i_lens_scale_y),
                       lane_t'(i_lens_scale_x)
                       }, 1'b0, '0, ST_LENS_K);
            end else begin
              state_r <= ST_LL_SPAN_A;
            end
          end else if (!i_eis_en || !i_prev_valid) begin
            ref_valid_r <= 1'b0;
            state_r     <= ST_DONE;
          end else if (lens_en) begin
            start_op(OP_ELEM, {
                     lane_t'(i_lens_kyy),
                     lane_t'(i_lens_kyx),
                     lane_t'(i_lens_kxy),
                     lane_t'(i_lens_kxx)
                     }, {
                     lane_t'(i_lens_scale_y),
                     lane_t'(i_lens_scale_x),
                     lane_t'(i_lens_scale_y),
                     lane_t'(i_lens_scale_x)
                     }, 1'b0, '0, ST_LENS_K);
          end else begin
            state_r <= ST_C0;
          end
        end
        // stretch values, rounded up
        ST_LENS_K: begin
          state_r <= ST_LENS_UP;
        end
        ST_LENS_UP: begin
          state_r <= direct_r ? ST_LL_ROOM : ST_C0;
        end

        // Late latch rooms. The output spans settle three cycles after the start step.
        ST_LL_SPAN_A: begin
          state_r <= ST_LL_SPAN_B;
        end
        ST_LL_SPAN_B: begin
          state_r <= ST_LL_ROOM;
        end
        // The margin unit forms the row budget and the rooms it leaves.
        ST_LL_ROOM: begin
          state_r <= budget_r ? ST_LL_BUDGET : ST_C1;
        end
        ST_LL_BUDGET: begin
          if (budget_done) begin
            row_budget_r <= row_budget;
            state_r      <= ST_C1;
          end
        end
        ST_ISSUE: begin
          term_r <= term_r + 1'b1;
          if (term_r == op_terms) begin
            state_r <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (mac_done) begin
            state_r <= ST_HOLD;
          end
        end
        // The lane results are rounded and scaled into registers here, so the
        // step that reads them starts from flops.
        ST_HOLD: begin
          acc_round_r <= acc_round;
          use_x_r <= use_x_nxt;
          use_y_r <= use_y_nxt;
          state_r <= ret_r;
        end

        // correction before smoothing
        ST_C0: begin
          start_op(OP_QMUL, q_filt_r, q_prev_r, 1'b1, '0, ST_C0_DONE);
        end
        ST_C0_DONE: begin
          if (acc_round_r[0] < 0) begin
            for (int c = 0; c < 4; c++) begin
              corr_r[c]   <= neg_sat(acc_round_r[c]);
              q_prev_r[c] <= neg_sat(q_prev_r[c]);
            end
          end else begin
            corr_r <= acc_round_r;
          end
          use_ret_r <= ST_ALPHA;
          state_r   <= ST_USE_A;
        end

        // margin use
        ST_USE_A: begin
          start_op(OP_ELEM, {corr_abs[3], corr_abs[1], corr_abs[3], corr_abs[2]}, {
                   lane_t'(span_x), lane_t'(i_fy), lane_t'(span_y), lane_t'(i_fx)}, 1'b0, '0,
                   ST_USE_B);
        end
        ST_USE_B: begin
          u_x_r <= u_x16;
          u_y_r <= u_y16;
          if (lens_en) begin
            // high lanes take the shifts to 16 fraction bits, low lanes the next 16 bits
            start_op(OP_STRETCH, {lane_t'(u_y_low), lane_t'(u_x_low), lane_t'(u_y16), lane_t'(u_x16)
                     }, {stretch_k[3], stretch_k[0], stretch_k[3], stretch_k[0]}, 1'b0, '0,
                     ST_USE_S);
          end else if (recip_seen >= 3'd2) begin
            start_op(OP_ELEM, {lane_t'(0), lane_t'(0), lane_t'(u_y16), lane_t'(u_x16)}, {
                     lane_t'(0), lane_t'(0), margin_inverse[1], margin_inverse[0]}, 1'b0, '0,
                     ST_USE_C);
          end
        end
        // stretched shifts, summed and then truncated
        ST_USE_S: begin
          state_r <= ST_USE_T;
        end
        ST_USE_T: begin
          state_r <= ST_USE_V;
        end
        ST_USE_V: begin
          state_r <= ST_USE_U;
        end
        ST_USE_U: begin
          u_x_r   <= stretch_u[0];
          u_y_r   <= stretch_u[1];
          state_r <= ST_USE_R;
        end
        ST_USE_R: begin
          if (recip_seen >= 3'd2) begin
            start_op(OP_ELEM, {lane_t'(0), lane_t'(0), lane_t'(u_y_r), lane_t'(u_x_r)}, {
                     lane_t'(0), lane_t'(0), margin_inverse[1], margin_inverse[0]}, 1'b0, '0,
                     ST_USE_C);
          end
        end
        ST_USE_C: begin
          m0_r    <= use_nxt;
          state_r <= use_ret_r;
        end

        // low-pass
        ST_ALPHA: begin
          start_op(OP_LERP, q_prev_r, q_filt_r, 1'b0, alpha_nxt, ST_LERP_DONE);
        end
        ST_LERP_DONE: begin
          start_norm(acc_round_r, ST_LOCK);
        end

        // horizon lock
        ST_LOCK: begin
          q_smooth_r <= norm_out;
          q_level_r  <= norm_out;
          if (!i_lock) begin
            ref_valid_r <= 1'b0;
            state_r     <= ST_C1;
          end else if (!ref_valid_r) begin
            ref_valid_r <= 1'b1;
            q_ref_r     <= norm_out;
            state_r     <= ST_C1;
          end else begin
            start_op(OP_QMUL, q_ref_r, norm_out, 1'b1, '0, ST_TWIST);
          end
        end
        ST_TWIST: begin
          // Keep (w, z) of the relative rotation. Its sign needs no care, since
          // the sign rule of the next correction settles the sign of the result.
          corr_r <= {lane_t'(0), lane_t'(0), acc_round_r[3], acc_round_r[0]};
          start_op(OP_ELEM, {lane_t'(0), lane_t'(0), acc_round_r[3], acc_round_r[0]}, {
                   lane_t'(0), lane_t'(0), acc_round_r[3], acc_round_r[0]}, 1'b0, '0,
                   ST_TWIST_CHECK);
        end
        ST_TWIST_CHECK: begin
          if (twist_norm < TWIST_MIN) begin
            state_r <= ST_C1;
          end else begin
            start_op(OP_QMUL, q_smooth_r, {neg_sat(corr_r[1]), lane_t'(0), lane_t'(0), corr_r[0]},
                     1'b0, '0, ST_TWIST_DONE);
          end
        end
        ST_TWIST_DONE: begin
          start_norm(acc_round_r, ST_LOCK_DONE);
        end
        ST_LOCK_DONE: begin
          q_level_r <= norm_out;
          state_r   <= ST_C1;
        end

        // correction after smoothing
        ST_C1: begin
          start_op(OP_QMUL, q_meas_r, q_level_r, 1'b1, '0, ST_C1_DONE);
        end
        ST_C1_DONE: begin
          if (acc_round_r[0] < 0) begin
            for (int c = 0; c < 4; c++) begin
              corr_r[c]    <= neg_sat(acc_round_r[c]);
              q_level_r[c] <= neg_sat(q_level_r[c]);
            end
          end else begin
            corr_r <= acc_round_r;
          end
          state_r <= ST_CL_BEGIN;
        end

        // clamp
        ST_CL_BEGIN: begin
          state_r <= ST_CL_NEXT;
        end
        ST_CL_WB: begin
          state_r <= ST_CL_NEXT;
        end
        ST_CL_NEXT: begin
          if (cl_done) begin
            clamped_r <= cl_clamped;
            if (!cl_clamped) begin
              q_out_r <= q_level_r;
              state_r <= ST_DONE;
            end else if (cl_k == '0) begin
              q_out_r <= q_meas_r;
              state_r <= ST_DONE;
            end else begin
              start_op(OP_LERP, q_meas_r, q_level_r, 1'b0, lane_t'({cl_k, 18'd0}), ST_BETA_DONE);
            end
          end else if (cl_go) begin
            start_op(OP_CLAMP, '0, '0, 1'b0, '0, ST_CL_WB);
          end
        end
        ST_BETA_DONE: begin
          start_norm(acc_round_r, ST_CLAMP_DONE);
        end
        ST_CLAMP_DONE: begin
          q_out_r <= norm_out;
          state_r <= ST_DONE;
        end

        // normalization by Newton iterations on 1 / sqrt(n)
        ST_NZ_HALF: begin
          state_r <= ST_NZ_SUM;
        end
        ST_NZ_SUM: begin
          state_r <= ST_NZ_SUM2;
        end
        ST_NZ_SUM2: begin
          state_r <= ST_NZ_SHIFT;
        end
        ST_NZ_SHIFT: begin
          state_r <= ST_NZ_PREP;
        end
        ST_NZ_PREP: begin
          iter_r  <= '0;
          state_r <= ST_NZ_Y2;
        end
        // n y is formed before (n y) y, because y * y reaches 4 and leaves Q2.30
        ST_NZ_Y2: begin
          start_op(OP_ELEM, broadcast(norm_n), broadcast(norm_y), 1'b0, '0, ST_NZ_T);
        end
        ST_NZ_T: begin
          start_op(OP_ELEM, broadcast(acc_round_r[0]), broadcast(norm_y), 1'b0, '0, ST_NZ_Y);
        end
        ST_NZ_Y: begin
          start_op(OP_ELEM, broadcast(norm_y), broadcast(norm_newton), 1'b0, '0, ST_NZ_NEXT);
        end
        ST_NZ_NEXT: begin
          iter_r <= iter_r + 1'b1;
          if (iter_r == 2'(ITERATIONS - 1)) begin
            start_op(OP_ELEM, norm_in_r, broadcast(acc_round_r[0]), 1'b0, '0, ST_NZ_DONE);
          end else begin
            state_r <= ST_NZ_Y2;
          end
        end
        // The normalized lanes are shifted and saturated in this step, a step after the hold step
        // rounded them. Only the return steps of a normalization read them.
        ST_NZ_DONE: begin
          state_r <= norm_ret_r;
        end

        ST_DONE: begin
          done_r  <= 1'b1;
          state_r <= ST_IDLE;
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // OUTPUT
  assign o_done       = done_r;
  assign o_q_virtual  = lanes_to_quat(q_out_r);
  assign o_clamped    = clamped_r;
  assign o_q_ref      = lanes_to_quat(q_ref_r);
  assign o_ref_valid  = ref_valid_r;
  assign o_row_budget = row_budget_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_direct_late_latch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {ST_LL_SPAN_A, ST_LL_SPAN_B, ST_LL_ROOM}) |-> direct_r);
  a_budget_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_LL_BUDGET) |-> budget_r && direct_r);
  // The clamp reads the correction of step 6 with its sign fixed.
  a_clamp_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_CL_BEGIN) |-> (corr_r[0] >= 0));
  a_filter_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {ST_C0, ST_ALPHA, ST_LOCK}) |-> !direct_r);
  a_lens_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {ST_LENS_K, ST_LENS_UP, ST_USE_S, ST_USE_T, ST_USE_V, ST_USE_U, ST_USE_R})
    |-> lens_en);
`endif

endmodule
