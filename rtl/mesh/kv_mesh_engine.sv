// Column-serial vector engine that runs the row program over the 33 vertices of a row.
module kv_mesh_engine
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  job_t                          i_job,
    // A job reads a few fields of the configuration and frame records.
    // verilator lint_off UNUSEDSIGNAL
    input  stream_cfg_t                   i_cfg,
    input  frame_t                        i_frame,
    // verilator lint_on UNUSEDSIGNAL
    input  quat_t                         i_q_virtual,
    input  quat_t                         i_q_frame,
    input  quat_t                         i_q_scan,
    input  logic        [LL_BUDGET_W-1:0] i_row_budget,
    input  logic                          i_cancel,
    output logic                          o_busy,
    output logic                          o_q_valid,
    input  logic                          i_q_ready,
    output orient_req_t                   o_q_req,
    input  logic                          i_r_valid,
    // The flags of an answer are counted by the orientation unit itself.
    // verilator lint_off UNUSEDSIGNAL
    input  orient_rsp_t                   i_r_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          o_store_valid,
    output mesh_wr_t                      o_store,
    output logic        [RING_ADDR_W-1:0] o_store_addr,
    output logic                          o_row_done,
    output logic        [   STREAM_W-1:0] o_row_stream,
    output logic                          o_budget_event,
    output logic                          o_lens_cell_valid,
    output logic        [   SOURCE_W-1:0] o_lens_cell_source,
    output logic        [LENS_BANK_W-1:0] o_lens_cell_bank,
    output logic        [            4:0] o_lens_cell_a,
    output logic        [            3:0] o_lens_cell_b,
    input  lens_word_t                    i_lens_p00,
    input  lens_word_t                    i_lens_p10,
    input  lens_word_t                    i_lens_p01,
    input  lens_word_t                    i_lens_p11
);

  localparam int RECIP_WB_LAT = 3 + RECIP_LAT;  // issue to write
  localparam int DRAIN_LAT = RECIP_WB_LAT + 2;
  localparam int CNT_W = 6;

  typedef enum logic [2:0] {
    ST_IDLE      = 3'd0,
    ST_PROLOGUE  = 3'd1,
    ST_BASE      = 3'd2,
    ST_RUN       = 3'd3,
    ST_WAIT_Q    = 3'd4,
    ST_DRAIN     = 3'd5,
    ST_WAIT_CAM  = 3'd6,
    ST_WAIT_LINE = 3'd7
  } state_e;

  // JOB CONSTANTS
  job_t                           job_r;
  logic        [ RING_ADDR_W-1:0] ring_base_r;  // first ring word of the job's stream
  logic                           cancel_r;
  logic                           rs_en_r;
  logic        [    SOURCE_W-1:0] source_r;
  logic        [            17:0] scale_x_r;
  logic        [            17:0] scale_y_r;
  logic        [   OUT_DIM_W-1:0] cell_w_r;
  logic        [   OUT_DIM_W-1:0] cell_h_r;
  logic signed [            23:0] crop_x_r;
  logic signed [            23:0] crop_y_r;
  logic signed [      WORD_W-1:0] kx_r;
  logic signed [      WORD_W-1:0] ky_r;
  logic signed [      WORD_W-1:0] v2p1_r;
  logic signed [      WORD_W-1:0] fx_r;
  logic signed [      WORD_W-1:0] fy_r;
  logic signed [      WORD_W-1:0] cx_r;
  logic signed [      WORD_W-1:0] cy_r;
  logic        [     SRC_X_W-1:0] width_r;
  logic        [     SRC_Y_W-1:0] height_r;
  logic        [            31:0] line_time_r;
  logic        [            30:0] exposure_half_r;
  logic        [     STAMP_W-1:0] sof_r;
  logic        [     STAMP_W-1:0] time_base_r;
  logic        [            32:0] time_base_low_r;
  quat_t                          q_virtual_r;
  quat_t                          q_frame_r;
  logic                           lens_en_r;
  logic        [ LENS_BANK_W-1:0] lens_bank_r;
  logic        [LENS_SCALE_W-1:0] lens_scale_x_r;
  logic        [LENS_SCALE_W-1:0] lens_scale_y_r;
  logic                           ll_en_r;
  logic                           own_camera_r;  // late latch with stabilization off
  logic        [   LL_SPAN_W-1:0] ll_span_r;
  logic        [ LL_BUDGET_W-1:0] row_budget_r;
  quat_t                          q_scan_r;
  logic                           camera_ready_r;
  logic                           camera_busy;
  logic                           limit_ready;
  logic                           camera_done;
  logic                           camera_clamped;
  quat_t                          camera_q;
  logic                           scan_answer;
  logic                           vertex_answer;

  // CONTROL
  state_e                         state_r;
  logic        [        PC_W-1:0] pc_r;
  logic        [       COL_W-1:0] col_r;
  logic        [             1:0] iter_r;
  logic        [      WORD_W-1:0] u2p1_r;
  logic        [       CNT_W-1:0] resp_count_r;
  logic        [       CNT_W-1:0] drain_r;
  instr_t                         instr;
  logic                           issue;
  logic                           last_col;
  logic                           query_first;
  logic        [       CNT_W-1:0] drain_last;

  assign instr    = program_step(pc_r);
  assign issue    = (state_r == ST_RUN);
  assign last_col = (col_r == COL_W'(NUM_COLS - 1));
  assign o_busy   = (state_r != ST_IDLE);

  // No response can be outstanding when a query step begins, because the
  // previous one waited for all of its answers.
  assign query_first = issue && (instr.op == OP_QUERY) && (col_r == '0);

  // Only the limit step's store is in flight at the end of a rolling-shutter row.
  assign drain_last = rs_en_r ? CNT_W'(LIMIT_LAT) : CNT_W'(DRAIN_LAT);

  // The scan-out answer goes to the row's camera, every other answer to its column.
  assign scan_answer   = i_r_valid && (i_r_rsp.tag == QTAG_W'(SCAN_TAG));
  assign vertex_answer = i_r_valid && !scan_answer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      pc_r         <= '0;
      col_r        <= '0;
      iter_r       <= '0;
      u2p1_r       <= '0;
      resp_count_r <= '0;
      drain_r      <= '0;
      cancel_r     <= 1'b0;
    end else begin
      if (i_cancel) begin
        cancel_r <= 1'b1;
      end

      if (vertex_answer) begin
        resp_count_r <= resp_count_r + 1'b1;
      end

      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r  <= ST_PROLOGUE;
            cancel_r <= i_cancel;
          end
        end

        ST_PROLOGUE: begin
          state_r <= ST_BASE;
        end

        ST_BASE: begin
          state_r <= ST_RUN;
          pc_r    <= '0;
          col_r   <= '0;
          iter_r  <= '0;
          u2p1_r  <= WORD_W'(1);
        end

        ST_RUN: begin
          col_r  <= last_col ? '0 : col_r + 1'b1;
          u2p1_r <= last_col ? WORD_W'(1) : u2p1_r + WORD_W'({cell_w_r, 1'b0});
          if (last_col) begin
            if (instr.op == OP_QUERY) begin
              state_r <= ST_WAIT_Q;
            end else if ((pc_r == PC_W'(PC_LAST)) && lens_en_r) begin
              pc_r <= PC_W'(PC_LENS);
            end else if ((pc_r == PC_W'(PC_LAST)) || (pc_r == PC_W'(PC_LENS))) begin
              if (!rs_en_r) begin
                state_r <= ST_DRAIN;
                drain_r <= '0;
              end else if (iter_r == 2'(ITERATIONS)) begin
                state_r <= ST_WAIT_LINE;
                pc_r    <= PC_W'(PC_LIMIT);
              end else begin
                iter_r <= iter_r + 1'b1;
                pc_r   <= PC_W'(PC_QUERY);
              end
            end else if (pc_r == PC_W'(PC_LIMIT)) begin
              state_r <= ST_DRAIN;
              drain_r <= '0;
            end else if ((pc_r == PC_W'(PC_VIRTUAL - 1)) && own_camera_r && !camera_ready_r) begin
              state_r <= ST_WAIT_CAM;
            end else if (pc_r == PC_W'(PC_QUERY - 1)) begin
              // the first estimate uses q_frame and makes no query
              pc_r <= PC_W'(PC_QUERY + 1);
            end else begin
              pc_r <= pc_r + 1'b1;
            end
          end
          if (query_first) begin
            resp_count_r <= '0;
          end
        end

        ST_WAIT_Q: begin
          if (resp_count_r == CNT_W'(NUM_COLS)) begin
            state_r <= ST_RUN;
            pc_r    <= pc_r + 1'b1;
          end
        end

        ST_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          if (drain_r == drain_last) begin
            state_r <= ST_IDLE;
          end
        end

        ST_WAIT_CAM: begin
          if (camera_ready_r) begin
            state_r <= ST_RUN;
            pc_r    <= PC_W'(PC_VIRTUAL);
          end
        end

        ST_WAIT_LINE: begin
          if (limit_ready) begin
            state_r <= ST_RUN;
          end
        end

        // Unreachable: state_r leaves reset in ST_IDLE and takes only named states.
        /* verilator coverage_off */
        default: state_r <= ST_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // JOB LATCH
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_en_r      <= 1'b0;
      lens_en_r    <= 1'b0;
      ll_en_r      <= 1'b0;
      own_camera_r <= 1'b0;
    end else if (i_start && (state_r == ST_IDLE)) begin
      rs_en_r      <= i_cfg.rs_en;
      lens_en_r    <= i_frame.src.lens_en;
      ll_en_r      <= i_cfg.ll_en;
      own_camera_r <= i_cfg.ll_en && !i_cfg.eis_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == ST_IDLE)) begin
      job_r           <= i_job;
      ring_base_r     <= RING_ADDR_W'(i_job.stream) * RING_ADDR_W'(NUM_COLS);
      source_r        <= i_cfg.source;
      scale_x_r       <= i_cfg.scale_x;
      scale_y_r       <= i_cfg.scale_y;
      cell_w_r        <= (i_cfg.out_w + OUT_DIM_W'(31)) >> 5;
      cell_h_r        <= (i_cfg.out_h + OUT_DIM_W'(15)) >> 4;
      crop_x_r        <= i_cfg.crop_x;
      crop_y_r        <= i_cfg.crop_y;
      fx_r            <= i_frame.src.fx;
      fy_r            <= i_frame.src.fy;
      cx_r            <= i_frame.src.cx;
      cy_r            <= i_frame.src.cy;
      width_r         <= i_frame.src.width;
      height_r        <= i_frame.src.height;
      line_time_r     <= i_frame.src.line_time;
      exposure_half_r <= i_frame.src.exposure[31:1];
      sof_r           <= i_frame.sof_stamp;
      q_frame_r       <= i_q_frame;
      q_scan_r        <= i_q_scan;
      ll_span_r       <= i_cfg.ll_span;
      row_budget_r    <= i_row_budget;
      lens_bank_r     <= i_frame.src.lens_bank;
      lens_scale_x_r  <= i_frame.src.lens_scale_x;
      lens_scale_y_r  <= i_frame.src.lens_scale_y;
    end
  end

  // The row's own virtual camera replaces the frame's before the rotation by q_v.
  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == ST_IDLE)) begin
      q_virtual_r <= i_q_virtual;
    end else if (camera_done) begin
      q_virtual_r <= camera_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      camera_ready_r <= 1'b0;
    end else if (i_start && (state_r == ST_IDLE)) begin
      camera_ready_r <= 1'b0;
    end else if (camera_done) begin
      camera_ready_r <= 1'b1;
    end
  end

  // Crop offsets in Q15.17: KX = crop_x 2^9 - 2^16 - 2 cx.
  always_ff @(posedge i_clk) begin
    if (state_r == ST_PROLOGUE) begin
      kx_r <= WORD_W'({crop_x_r, 9'd0}) - WORD_W'(1 << 16) - {cx_r[WORD_W-2:0], 1'b0};
      ky_r <= WORD_W'({crop_y_r, 9'd0}) - WORD_W'(1 << 16) - {cy_r[WORD_W-2:0], 1'b0};
      v2p1_r <= WORD_W'({job_r.vrow * cell_h_r, 1'b1});
      time_base_low_r <= {1'b0, sof_r[31:0]} + {2'b0, exposure_half_r};
    end
    if (state_r == ST_BASE) begin
      time_base_r <= {sof_r[63:32] + 32'(time_base_low_r[32]), time_base_low_r[31:0]};
    end
  end

  // REGISTER FILE
  // One small RAM per column register, all read at the issuing column, so a
  // step sees every register of its vertex in the same cycle.
  logic [     WORD_W-1:0] reg_rdata  [NUM_REGS];
  logic                   wb_valid_r;
  logic                   wb_store_r;
  reg_e                   wb_dst_r;
  logic [      COL_W-1:0] wb_col_r;
  logic [     WORD_W-1:0] wb_data_r;
  logic [    COORD_W-1:0] wb_x_r;
  logic [RING_ADDR_W-1:0] wb_addr_r;
  logic                   lens_valid;
  logic                   lens_store;
  logic [      COL_W-1:0] lens_col;
  logic [    COORD_W-1:0] lens_x;
  logic [    COORD_W-1:0] lens_y;
  logic                   rc_valid_r;
  logic [      COL_W-1:0] rc_col_r;
  logic [     WORD_W-1:0] rc_mant_r;
  logic [     WORD_W-1:0] rc_exp_r;

  for (genvar r = 0; r < NUM_REGS; r++) begin : g_reg
    logic              wr_en;
    logic [ COL_W-1:0] wr_addr;
    logic [WORD_W-1:0] wr_data;

    if (r == int'(REG_RM)) begin : g_mant
      assign wr_en   = rc_valid_r;
      assign wr_addr = rc_col_r;
      assign wr_data = rc_mant_r;
    end else if (r == int'(REG_RE)) begin : g_exp
      assign wr_en   = rc_valid_r;
      assign wr_addr = rc_col_r;
      assign wr_data = rc_exp_r;
    end else if (r >= int'(REG_QW)) begin : g_quat
      assign wr_en = vertex_answer;
      assign wr_addr = i_r_rsp.tag[COL_W-1:0];
      assign wr_data = (r == int'(REG_QW)) ? i_r_rsp.q.w :
                       (r == int'(REG_QX)) ? i_r_rsp.q.x :
                       (r == int'(REG_QY)) ? i_r_rsp.q.y : i_r_rsp.q.z;
    end else if ((r == int'(REG_XS)) || (r == int'(REG_YS))) begin : g_vertex
      // The lens step writes both coordinates of its vertex at once.
      assign wr_en = (wb_valid_r && (wb_dst_r == reg_e'(r))) || lens_valid;
      assign wr_addr = lens_valid ? lens_col : wb_col_r;
      assign wr_data = !lens_valid ? wb_data_r : (r == int'(REG_XS)) ? WORD_W'($signed(
          lens_x
      )) : WORD_W'($signed(
          lens_y
      ));
    end else begin : g_dot
      assign wr_en   = wb_valid_r && (wb_dst_r == reg_e'(r));
      assign wr_addr = wb_col_r;
      assign wr_data = wb_data_r;
    end

    kv_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(NUM_COLS)
    ) u_reg (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data),
        .i_rd_en  (issue),
        .i_rd_addr(col_r),
        .o_rd_data(reg_rdata[r])
    );
  end

  // OPERAND SELECT
  logic                s1_valid_r;
  instr_t              s1_instr_r;
  logic   [ COL_W-1:0] s1_col_r;
  logic   [WORD_W-1:0] s1_u2p1_r;
  logic                s1_queried_r;
  logic                s1_store_r;
  logic                last_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_instr_r   <= instr;
    s1_col_r     <= col_r;
    s1_u2p1_r    <= u2p1_r;
    s1_queried_r <= (iter_r != '0);
    s1_store_r   <= last_step && (!rs_en_r || (iter_r == 2'(ITERATIONS)));
  end

  assign last_step = lens_en_r ? (pc_r == PC_W'(PC_LENS)) : (pc_r == PC_W'(PC_LAST));

  function automatic logic [WORD_W-1:0] operand(input src_e sel);
    logic [WORD_W-1:0] value;
    case (sel)
      SRC_ZERO:    value = '0;
      SRC_ONE:     value = WORD_W'(Q28_ONE);
      SRC_DX:      value = reg_rdata[REG_DX];
      SRC_DY:      value = reg_rdata[REG_DY];
      SRC_TX:      value = reg_rdata[REG_TX];
      SRC_TY:      value = reg_rdata[REG_TY];
      SRC_TZ:      value = reg_rdata[REG_TZ];
      SRC_WX:      value = reg_rdata[REG_WX];
      SRC_WY:      value = reg_rdata[REG_WY];
      SRC_WZ:      value = reg_rdata[REG_WZ];
      SRC_SX:      value = reg_rdata[REG_SX];
      SRC_SY:      value = reg_rdata[REG_SY];
      SRC_SZ:      value = reg_rdata[REG_SZ];
      SRC_RM:      value = reg_rdata[REG_RM];
      SRC_VW:      value = q_virtual_r.w;
      SRC_VX:      value = q_virtual_r.x;
      SRC_VY:      value = q_virtual_r.y;
      SRC_VZ:      value = q_virtual_r.z;
      SRC_MW:      value = s1_queried_r ? reg_rdata[REG_QW] : q_frame_r.w;
      SRC_MX:      value = s1_queried_r ? reg_rdata[REG_QX] : q_frame_r.x;
      SRC_MY:      value = s1_queried_r ? reg_rdata[REG_QY] : q_frame_r.y;
      SRC_MZ:      value = s1_queried_r ? reg_rdata[REG_QZ] : q_frame_r.z;
      SRC_SCALE_X: value = WORD_W'(scale_x_r);
      SRC_SCALE_Y: value = WORD_W'(scale_y_r);
      SRC_U2P1:    value = s1_u2p1_r;
      SRC_V2P1:    value = v2p1_r;
      SRC_FX:      value = fx_r;
      SRC_FY:      value = fy_r;
      SRC_KX:      value = kx_r;
      SRC_KY:      value = ky_r;
      SRC_CX:      value = cx_r;
      SRC_CY:      value = cy_r;
      default:     value = '0;
    endcase
    return value;
  endfunction

  logic                        s2_valid_r;
  op_e                         s2_op_r;
  reg_e                        s2_dst_r;
  logic        [    COL_W-1:0] s2_col_r;
  logic        [   WORD_W-1:0] s2_a_r       [NUM_SLOTS];
  logic        [   WORD_W-1:0] s2_b_r       [NUM_SLOTS];
  logic        [NUM_SLOTS-1:0] s2_neg_r;
  logic        [   WORD_W-1:0] s2_c_r;
  logic        [  SHIFT_W-1:0] s2_shift_r;
  logic                        s2_invalid_r;
  logic        [   WORD_W-1:0] s2_aux_r;
  logic                        s2_store_r;
  logic        [ ROW_Q8_W-1:0] s2_row_q8_r;
  logic        [  COORD_W-1:0] s2_ys_r;

  // Row estimate of a query, clamped to the source.
  logic signed [   WORD_W-1:0] ys_estimate;
  logic signed [   WORD_W-1:0] row_max_q8;
  logic        [ ROW_Q8_W-1:0] row_q8_nxt;

  assign ys_estimate = reg_rdata[REG_YS];
  assign row_max_q8 = WORD_W'({height_r - 1'b1, 8'd0});
  assign row_q8_nxt  = (ys_estimate < 0) ? '0 :
                       (ys_estimate > row_max_q8) ? ROW_Q8_W'(row_max_q8) :
                       ROW_Q8_W'(ys_estimate);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_op_r <= s1_instr_r.op;
    s2_dst_r <= s1_instr_r.dst;
    s2_col_r <= s1_col_r;
    s2_neg_r <= s1_instr_r.neg;
    s2_c_r <= operand(s1_instr_r.c);
    s2_shift_r <= s1_instr_r.shift + (s1_instr_r.use_exp ? SHIFT_W'(reg_rdata[REG_RE][4:0]) : '0);
    s2_invalid_r <= reg_rdata[REG_RE][RE_INVALID];
    s2_aux_r <= reg_rdata[REG_XS];
    s2_store_r <= s1_store_r;
    s2_row_q8_r <= row_q8_nxt;
    s2_ys_r <= reg_rdata[REG_YS][COORD_W-1:0];
    for (int k = 0; k < NUM_SLOTS; k++) begin
      s2_a_r[k] <= operand(s1_instr_r.a[k]);
      s2_b_r[k] <= operand(s1_instr_r.b[k]);
    end
  end

  // DOT STEPS
  logic      dot_issue;
  dot_side_t dot_side;

  assign dot_issue = s2_valid_r && ((s2_op_r == OP_DOT) || (s2_op_r == OP_OUT));

  always_comb begin
    dot_side.out     = (s2_op_r == OP_OUT);
    dot_side.dst     = s2_dst_r;
    dot_side.col     = s2_col_r;
    dot_side.neg     = s2_neg_r;
    dot_side.c       = s2_c_r;
    dot_side.shift   = s2_shift_r;
    dot_side.invalid = s2_invalid_r;
    dot_side.aux     = s2_aux_r;
    dot_side.store   = s2_store_r;
  end

  kv_mesh_dot u_dot (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_issue    (dot_issue),
      .i_side     (dot_side),
      .i_a        (s2_a_r),
      .i_b        (s2_b_r),
      .i_addr_base(ring_base_r),
      .o_wb_valid (wb_valid_r),
      .o_wb_store (wb_store_r),
      .o_wb_dst   (wb_dst_r),
      .o_wb_col   (wb_col_r),
      .o_wb_data  (wb_data_r),
      .o_wb_x     (wb_x_r),
      .o_wb_addr  (wb_addr_r)
  );

  // RECIPROCAL
  localparam int RC_LINE = RECIP_LAT;

  logic              recip_issue;
  logic              recip_valid;
  logic [WORD_W-1:0] recip_mant;
  logic [       4:0] recip_exp;
  logic              recip_zero;
  logic [ COL_W-1:0] rc_col_line_r    [RC_LINE];
  logic              rc_invalid_line_r[RC_LINE];

  assign recip_issue = s2_valid_r && (s2_op_r == OP_RECIP);

  kv_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(recip_issue),
      .i_x    (s2_a_r[0]),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_exp  (recip_exp),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    rc_col_line_r[0]     <= s2_col_r;
    rc_invalid_line_r[0] <= ($signed(s2_a_r[0]) < $signed(WORD_W'(SZ_MIN)));
    for (int k = 1; k < RC_LINE; k++) begin
      rc_col_line_r[k]     <= rc_col_line_r[k-1];
      rc_invalid_line_r[k] <= rc_invalid_line_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rc_valid_r <= 1'b0;
    end else begin
      rc_valid_r <= recip_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rc_col_r  <= rc_col_line_r[RC_LINE-1];
    rc_mant_r <= recip_mant >> 1;
    rc_exp_r  <= WORD_W'({rc_invalid_line_r[RC_LINE-1] || recip_zero, recip_exp});
  end

  // QUERIES
  logic query_issue;
  logic scan_issue;

  assign scan_issue  = (state_r == ST_BASE) && own_camera_r;

  assign query_issue = s2_valid_r && (s2_op_r == OP_QUERY);

  kv_mesh_query u_query (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue      (query_issue),
      .i_col        (s2_col_r),
      .i_row_q8     (s2_row_q8_r),
      .i_line_time  (line_time_r),
      .i_time_base  (time_base_r),
      .i_source     (source_r),
      .i_horizon    (job_r.horizon),
      .i_give_up    (job_r.give_up),
      .i_extrapolate(ll_en_r),
      .i_span_limit (ll_en_r ? ll_span_r : '0),
      .i_scan_valid (scan_issue),
      .i_scan_time  (job_r.scan_time),
      .o_q_valid    (o_q_valid),
      .i_q_ready    (i_q_ready),
      .o_q_req      (o_q_req)
  );

  // ROW CAMERA
  kv_mesh_camera u_camera (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_answer_valid(scan_answer),
      .i_answer      (i_r_rsp.q),
      .i_q_scan      (q_scan_r),
      .i_q_virtual   (q_virtual_r),
      .i_budget      (row_budget_r),
      .o_busy        (camera_busy),
      .o_done        (camera_done),
      .o_clamped     (camera_clamped),
      .o_q           (camera_q)
  );

  // A cut row still has its camera built, and counts no budget event.
  assign o_budget_event = camera_done && camera_clamped && !cancel_r;

  // LENS OFFSET
  logic lens_issue;

  assign lens_issue = s2_valid_r && (s2_op_r == OP_LENS);

  kv_mesh_lens u_lens (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (lens_issue),
      .i_col       (s2_col_r),
      .i_store     (s2_store_r),
      .i_xu        (s2_aux_r[COORD_W-1:0]),
      .i_yu        (s2_ys_r),
      .i_scale_x   (lens_scale_x_r),
      .i_scale_y   (lens_scale_y_r),
      .o_cell_valid(o_lens_cell_valid),
      .o_cell_a    (o_lens_cell_a),
      .o_cell_b    (o_lens_cell_b),
      .i_p00       (i_lens_p00),
      .i_p10       (i_lens_p10),
      .i_p01       (i_lens_p01),
      .i_p11       (i_lens_p11),
      .o_valid     (lens_valid),
      .o_store     (lens_store),
      .o_col       (lens_col),
      .o_x         (lens_x),
      .o_y         (lens_y)
  );

  assign o_lens_cell_source = source_r;
  assign o_lens_cell_bank   = lens_bank_r;

  // ROW LIMIT
  // On a rolling-shutter row the last estimate's writes feed the row's line, and the limit
  // step stores the vertex in place of the last dot or lens step.
  logic                      limit_issue;
  logic    [      COL_W-1:0] store_col;
  logic    [RING_ADDR_W-1:0] store_addr;
  vertex_t                   store_vtx;
  logic                      limit_store;
  logic    [      COL_W-1:0] limit_col;
  logic    [RING_ADDR_W-1:0] limit_addr;
  vertex_t                   limit_vtx;

  assign limit_issue = s2_valid_r && (s2_op_r == OP_LIMIT);

  kv_mesh_limit u_limit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_out_w     (i_cfg.out_w),
      .i_out_h     (i_cfg.out_h),
      .i_vrow      (job_r.vrow),
      .i_width     (width_r),
      .i_height    (height_r),
      .i_addr_base (ring_base_r),
      .i_line_valid((wb_store_r || lens_store) && rs_en_r),
      .i_line_col  (store_col),
      .i_line_vtx  (store_vtx),
      .o_ready     (limit_ready),
      .i_issue     (limit_issue),
      .i_col       (s2_col_r),
      .i_x         (s2_aux_r[COORD_W-1:0]),
      .i_y         (s2_ys_r),
      .o_store     (limit_store),
      .o_col       (limit_col),
      .o_addr      (limit_addr),
      .o_vtx       (limit_vtx)
  );

  // VERTEX STORE
  // The store comes from the limit step on a rolling-shutter row, and otherwise from the
  // lens step when the frame has a table and from the last dot step without one. The
  // withdraw is taken from cancel_r alone, so that no path runs from a frame start or drop
  // to the write port, and a vertex in the cycle of the cancel is still written.
  always_comb begin
    if (limit_store) begin
      store_col  = limit_col;
      store_addr = limit_addr;
      store_vtx  = limit_vtx;
    end else if (lens_store) begin
      store_col   = lens_col;
      store_addr  = ring_base_r + RING_ADDR_W'(lens_col);
      store_vtx.x = lens_x;
      store_vtx.y = lens_y;
    end else begin
      store_col   = wb_col_r;
      store_addr  = wb_addr_r;
      store_vtx.x = wb_x_r;
      store_vtx.y = COORD_W'(wb_data_r);
    end
  end

  assign o_store_valid    = (((wb_store_r || lens_store) && !rs_en_r) || limit_store) && !cancel_r;
  assign o_store.stream   = job_r.stream;
  assign o_store.frame_id = job_r.frame_id;
  assign o_store.vrow     = job_r.vrow;
  assign o_store.vcol     = store_col;
  assign o_store_addr     = store_addr;
  assign o_store.vtx      = store_vtx;
  assign o_store.horizon  = job_r.horizon;
  assign o_row_done       = o_store_valid && (store_col == COL_W'(NUM_COLS - 1));
  assign o_row_stream     = job_r.stream;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DOT_LAT < NUM_COLS && RECIP_WB_LAT < NUM_COLS && LENS_LAT + 2 < NUM_COLS)
    else $fatal(1, "a step must write back before the next step reads its column");
    assert (LENS_LAT + 2 < DRAIN_LAT && DOT_LAT < LENS_LAT)
    else $fatal(1, "the lens step must write after the dot step before it and before the drain");
  end

  a_response_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vertex_answer |-> (i_r_rsp.tag[COL_W-1:0] == COL_W'(resp_count_r)));
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> (state_r == ST_RUN) || (state_r == ST_WAIT_Q) || (state_r == ST_WAIT_CAM));
  a_scan_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scan_answer |-> own_camera_r && !camera_ready_r && !camera_busy);
  a_camera_before_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && own_camera_r && (pc_r == PC_W'(PC_VIRTUAL)) |-> camera_ready_r);
  a_camera_idle_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !camera_busy);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));
  a_one_vertex_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lens_valid |-> !(wb_valid_r && ((wb_dst_r == REG_XS) || (wb_dst_r == REG_YS))));
  a_one_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lens_store && wb_store_r));
  a_lens_only_with_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lens_issue |-> lens_en_r);
  a_limit_only_rolling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limit_issue |-> rs_en_r);
  a_one_limit_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    limit_store |-> !(lens_store || wb_store_r));
`endif

endmodule
