// Per-row virtual camera of a late-latch row, on a multiplier of its own.
module kv_mesh_camera
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_answer_valid,
    input  quat_t                   i_answer,
    input  quat_t                   i_q_scan,
    input  quat_t                   i_q_virtual,
    input  logic  [LL_BUDGET_W-1:0] i_budget,
    output logic                    o_busy,
    output logic                    o_done,
    output logic                    o_clamped,
    output quat_t                   o_q
);

  localparam int LO_W = 34;  // low words of up to four products
  localparam int HI_W = 34;
  localparam int WIDE_W = HI_W + 3;
  localparam int GAIN_W = HI_W + 3;
  localparam int LINE = MUL_LAT;
  // A clamped turn keeps its scalar part at 63/64 or more, so that it stays small once
  // normalized. The floor never counts as a clamp.
  localparam logic signed [QUAT_W-1:0] W_FLOOR = 32'sh3F00_0000;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_ISSUE = 3'd1,
    ST_WAIT  = 3'd2,
    ST_NEG   = 3'd3,
    ST_CLAMP = 3'd4
  } state_e;

  typedef enum logic [2:0] {
    PH_R  = 3'd0,  // q_scan* (x) q_sj
    PH_N1 = 3'd1,  // |r'|^2
    PH_RN = 3'd2,  // r' g
    PH_T  = 3'd3,  // q_virtual (x) r''
    PH_N2 = 3'd4,  // |t|^2
    PH_QO = 3'd5   // t g
  } phase_e;

  typedef enum logic [1:0] {
    DST_R = 2'd0,
    DST_T = 2'd1,
    DST_G = 2'd2
  } dst_e;

  typedef struct packed {
    logic       first;
    logic       last;
    logic       norm;
    dst_e       dst;
    logic [1:0] comp;
    logic       phase_last;
  } side_t;

  function automatic logic [QUAT_W-1:0] neg_sat(input logic [QUAT_W-1:0] value);
    if (value == {1'b1, {(QUAT_W - 1) {1'b0}}}) begin
      return {1'b0, {(QUAT_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  function automatic logic [QUAT_W-1:0] comp_of(input quat_t q, input logic [1:0] c);
    case (c)
      2'd0:    return q.w;
      2'd1:    return q.x;
      2'd2:    return q.y;
      default: return q.z;
    endcase
  endfunction

  // Term j of component c of a Hamilton product is a[j] b[c ^ j], negated here.
  function automatic logic hamilton_neg(input logic [1:0] j, input logic [1:0] c);
    case (j)
      2'd0:    return 1'b0;
      2'd1:    return (c == 2'd0) || (c == 2'd2);
      2'd2:    return (c == 2'd0) || (c == 2'd3);
      default: return (c == 2'd0) || (c == 2'd1);
    endcase
  endfunction

  // CONTROL
  state_e                   state_r;
  phase_e                   phase_r;
  logic        [       3:0] index_r;
  logic                     clamped_r;
  logic                     done_r;
  quat_t                    answer_r;
  quat_t                    r_r;  // r, then r' and r''
  quat_t                    t_r;  // q_virtual (x) r'', then q_vj
  logic        [QUAT_W-1:0] gain_r;
  logic                     issue;
  logic                     issue_last;
  logic                     wb_valid_r;
  dst_e                     wb_dst_r;
  logic        [       1:0] wb_comp_r;
  logic                     wb_phase_last_r;
  logic        [QUAT_W-1:0] wb_data_r;
  logic signed [QUAT_W-1:0] budget;
  logic signed [QUAT_W-1:0] clamp_in                             [3];
  logic signed [QUAT_W-1:0] clamp_out                            [3];
  logic                     clamp_any;

  assign issue = (state_r == ST_ISSUE);
  assign issue_last = ((phase_r == PH_R) || (phase_r == PH_T)) ? (index_r == 4'd15) : (index_r == 4'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      phase_r   <= PH_R;
      index_r   <= '0;
      clamped_r <= 1'b0;
      done_r    <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_answer_valid) begin
            state_r   <= ST_ISSUE;
            phase_r   <= PH_R;
            index_r   <= '0;
            clamped_r <= 1'b0;
          end
        end

        ST_ISSUE: begin
          index_r <= index_r + 1'b1;
          if (issue_last) begin
            state_r <= ST_WAIT;
            index_r <= '0;
          end
        end

        ST_WAIT: begin
          if (wb_valid_r && wb_phase_last_r) begin
            case (phase_r)
              PH_R: state_r <= ST_NEG;
              PH_QO: begin
                state_r <= ST_IDLE;
                done_r  <= 1'b1;
              end
              default: begin
                state_r <= ST_ISSUE;
                phase_r <= phase_e'(phase_r + 1'b1);
              end
            endcase
          end
        end

        ST_NEG: begin
          state_r <= ST_CLAMP;
        end

        ST_CLAMP: begin
          state_r   <= ST_ISSUE;
          phase_r   <= PH_N1;
          clamped_r <= clamp_any;
        end

        // Unreachable: state_r leaves reset in ST_IDLE and takes only named states.
        /* verilator coverage_off */
        default: state_r <= ST_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  assign o_busy    = (state_r != ST_IDLE);
  assign o_done    = done_r;
  assign o_clamped = clamped_r;
  assign o_q       = t_r;

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && i_answer_valid) begin
      answer_r <= i_answer;
    end
  end

  // OPERANDS
  logic        [       1:0] term_j;
  logic        [       1:0] term_c;
  logic        [QUAT_W-1:0] a_raw;
  logic        [QUAT_W-1:0] b_value;
  logic                     a_neg;
  logic signed [QUAT_W-1:0] a_value;
  side_t                    issue_side;

  always_comb begin
    term_j           = index_r[1:0];
    term_c           = index_r[3:2];
    a_raw            = '0;
    b_value          = '0;
    a_neg            = 1'b0;
    issue_side.first = 1'b1;
    issue_side.last  = 1'b1;
    issue_side.norm  = 1'b0;
    issue_side.dst   = DST_R;
    issue_side.comp  = index_r[1:0];
    case (phase_r)
      PH_R: begin
        a_raw            = comp_of(i_q_scan, term_j);
        b_value          = comp_of(answer_r, term_c ^ term_j);
        a_neg            = hamilton_neg(term_j, term_c) ^ (term_j != 2'd0);
        issue_side.first = (term_j == 2'd0);
        issue_side.last  = (term_j == 2'd3);
        issue_side.comp  = term_c;
      end
      PH_N1: begin
        a_raw            = comp_of(r_r, term_j);
        b_value          = a_raw;
        issue_side.first = (term_j == 2'd0);
        issue_side.last  = (term_j == 2'd3);
        issue_side.norm  = 1'b1;
        issue_side.dst   = DST_G;
      end
      PH_RN: begin
        a_raw   = comp_of(r_r, term_j);
        b_value = gain_r;
      end
      PH_T: begin
        a_raw            = comp_of(i_q_virtual, term_j);
        b_value          = comp_of(r_r, term_c ^ term_j);
        a_neg            = hamilton_neg(term_j, term_c);
        issue_side.first = (term_j == 2'd0);
        issue_side.last  = (term_j == 2'd3);
        issue_side.dst   = DST_T;
        issue_side.comp  = term_c;
      end
      PH_N2: begin
        a_raw            = comp_of(t_r, term_j);
        b_value          = a_raw;
        issue_side.first = (term_j == 2'd0);
        issue_side.last  = (term_j == 2'd3);
        issue_side.norm  = 1'b1;
        issue_side.dst   = DST_G;
      end
      default: begin
        a_raw          = comp_of(t_r, term_j);
        b_value        = gain_r;
        issue_side.dst = DST_T;
      end
    endcase
    a_value               = a_neg ? neg_sat(a_raw) : a_raw;
    issue_side.phase_last = issue_last;
  end

  // MULTIPLIER
  logic                       mul_valid;
  logic signed [2*QUAT_W-1:0] mul_p;
  side_t                      side_line_r[LINE];

  kv_mul #(
      .A_W(QUAT_W),
      .B_W(QUAT_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .i_a    (a_value),
      .i_b    (b_value),
      .o_valid(mul_valid),
      .o_p    (mul_p)
  );

  always_ff @(posedge i_clk) begin
    side_line_r[0] <= issue_side;
    for (int k = 1; k < LINE; k++) begin
      side_line_r[k] <= side_line_r[k-1];
    end
  end

  // ACCUMULATE
  // The exact sum is kept as a signed high word and an unsigned low word, so
  // that no stage adds across 64 bits.
  side_t                  mul_side;
  logic        [LO_W-1:0] acc_lo_r;
  logic signed [HI_W-1:0] acc_hi_r;
  logic        [LO_W-1:0] acc_lo_nxt;
  logic signed [HI_W-1:0] acc_hi_nxt;
  logic                   f1_valid_r;
  side_t                  f1_side_r;
  logic        [LO_W-1:0] f1_lo_r;
  logic signed [HI_W-1:0] f1_hi_r;

  assign mul_side   = side_line_r[LINE-1];
  assign acc_lo_nxt = (mul_side.first ? '0 : acc_lo_r) + LO_W'(mul_p[QUAT_W-1:0]);
  assign acc_hi_nxt = (mul_side.first ? '0 : acc_hi_r) + HI_W'($signed(mul_p[2*QUAT_W-1:QUAT_W]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= mul_valid && mul_side.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_valid) begin
      acc_lo_r <= acc_lo_nxt;
      acc_hi_r <= acc_hi_nxt;
    end
    f1_side_r <= mul_side;
    f1_lo_r   <= acc_lo_nxt;
    f1_hi_r   <= acc_hi_nxt;
  end

  // ROUND OR GAIN
  // A sum S = hi 2^32 + lo gives round30(S) = hi 4 + (lo + 2^29) >> 30, and
  // the Newton gain from n = nh 2^31 + nl as 3 2^29 - nh, less one when nl
  // exceeds 2^30.
  logic                     f2_valid_r;
  // The grouping bits are spent by the accumulator.
  // verilator lint_off UNUSEDSIGNAL
  side_t                    f2_side_r;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [  HI_W-1:0] f2_hi_r;
  logic        [       4:0] f2_round_lo_r;  // (lo + 2^29) >> 30
  logic signed [GAIN_W-1:0] f2_norm_hi_r;
  logic                     f2_low_over_r;
  logic                     f2_low_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f2_valid_r <= 1'b0;
    end else begin
      f2_valid_r <= f1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    f2_side_r     <= f1_side_r;
    f2_hi_r       <= f1_hi_r;
    f2_round_lo_r <= 5'(((LO_W + 1)'(f1_lo_r) + (LO_W + 1)'(1 << 29)) >> 30);
    f2_norm_hi_r  <= (GAIN_W'(f1_hi_r) <<< 1) + GAIN_W'(f1_lo_r[LO_W-1:31]);
    f2_low_over_r <= (f1_lo_r[30:0] > 31'h4000_0000);
    f2_low_any_r  <= (f1_lo_r[30:0] != '0);
  end

  localparam logic signed [WIDE_W-1:0] LANE_MAX = WIDE_W'(32'sh7fff_ffff);
  localparam logic signed [WIDE_W-1:0] LANE_MIN = WIDE_W'(32'sh8000_0000);
  localparam logic signed [GAIN_W-1:0] NORM_HI_TOP = GAIN_W'(1) <<< 33;  // n = 2^64

  logic signed [WIDE_W-1:0] wide;
  logic signed [GAIN_W-1:0] gain;
  logic        [QUAT_W-1:0] result;

  assign wide = (WIDE_W'(f2_hi_r) <<< 2) + WIDE_W'(f2_round_lo_r);
  assign gain = (GAIN_W'(3) <<< 29) - f2_norm_hi_r - GAIN_W'(f2_low_over_r);

  always_comb begin
    if (f2_side_r.norm) begin
      if ((f2_norm_hi_r > NORM_HI_TOP) || ((f2_norm_hi_r == NORM_HI_TOP) && f2_low_any_r)) begin
        result = LANE_MIN[QUAT_W-1:0];
      end else if (gain > GAIN_W'(LANE_MAX)) begin
        result = LANE_MAX[QUAT_W-1:0];
      end else if (gain < GAIN_W'(LANE_MIN)) begin
        result = LANE_MIN[QUAT_W-1:0];
      end else begin
        result = gain[QUAT_W-1:0];
      end
    end else begin
      if (wide > LANE_MAX) begin
        result = LANE_MAX[QUAT_W-1:0];
      end else if (wide < LANE_MIN) begin
        result = LANE_MIN[QUAT_W-1:0];
      end else begin
        result = wide[QUAT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
    end else begin
      wb_valid_r <= f2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_dst_r        <= f2_side_r.dst;
    wb_comp_r       <= f2_side_r.comp;
    wb_phase_last_r <= f2_side_r.phase_last;
    wb_data_r       <= result;
  end

  // NEGATE AND CLAMP
  assign budget = QUAT_W'({i_budget, 10'd0});

  always_comb begin
    clamp_in[0] = r_r.x;
    clamp_in[1] = r_r.y;
    clamp_in[2] = r_r.z;
    clamp_any   = 1'b0;
    for (int k = 0; k < 3; k++) begin
      if (clamp_in[k] > budget) begin
        clamp_out[k] = budget;
        clamp_any    = 1'b1;
      end else if (clamp_in[k] < -budget) begin
        clamp_out[k] = -budget;
        clamp_any    = 1'b1;
      end else begin
        clamp_out[k] = clamp_in[k];
      end
    end
  end

  // QUATERNION REGISTERS
  always_ff @(posedge i_clk) begin
    if (wb_valid_r && (wb_dst_r == DST_R)) begin
      case (wb_comp_r)
        2'd0:    r_r.w <= wb_data_r;
        2'd1:    r_r.x <= wb_data_r;
        2'd2:    r_r.y <= wb_data_r;
        default: r_r.z <= wb_data_r;
      endcase
    end
    if ((state_r == ST_NEG) && r_r.w[QUAT_W-1]) begin
      r_r.w <= neg_sat(r_r.w);
      r_r.x <= neg_sat(r_r.x);
      r_r.y <= neg_sat(r_r.y);
      r_r.z <= neg_sat(r_r.z);
    end
    if (state_r == ST_CLAMP) begin
      r_r.w <= ($signed(r_r.w) < W_FLOOR) ? W_FLOOR : r_r.w;
      r_r.x <= clamp_out[0];
      r_r.y <= clamp_out[1];
      r_r.z <= clamp_out[2];
    end
    if (wb_valid_r && (wb_dst_r == DST_T)) begin
      case (wb_comp_r)
        2'd0:    t_r.w <= wb_data_r;
        2'd1:    t_r.x <= wb_data_r;
        2'd2:    t_r.y <= wb_data_r;
        default: t_r.z <= wb_data_r;
      endcase
    end
    if (wb_valid_r && (wb_dst_r == DST_G)) begin
      gain_r <= wb_data_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_answer_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_answer_valid |-> (state_r == ST_IDLE));
  a_write_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_valid_r |-> (state_r == ST_WAIT) || (state_r == ST_ISSUE));
  a_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid && !mul_side.first |-> $past(
      mul_valid
  ) && !$past(
      mul_side.last
  ));
  a_budget_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !budget[QUAT_W-1]);
`endif

endmodule
