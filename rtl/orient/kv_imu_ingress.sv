// Gyro sample intake: stamping, bias, mounting rotation and gap detection.
module kv_imu_ingress
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_tvalid,
    output logic                         o_tready,
    // The reserved payload bits, the tick scale and the give-up limit are not read here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [IMU_DATA_W-1:0] i_tdata,
    input  logic        [   STAMP_W-1:0] i_timebase,
    input  imu_cfg_t                     i_imu_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         o_sample_valid,
    output imu_sample_t                  o_sample,
    output logic                         o_gap_event
);

  localparam int PAYLOAD_W = 3 * RATE_W + IMU_CNT_W;
  localparam int FIFO_W = STAMP_W + PAYLOAD_W;
  localparam int PERIOD_W = $clog2(SAMPLE_PERIOD);
  localparam int TERMS = 3;
  localparam int ISSUES = NUM_SOURCES * TERMS;
  localparam int ISSUE_W = $clog2(ISSUES);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_BIAS,
    ST_ELAPSED,
    ST_CHECK,
    ST_MUL,
    ST_WAIT,
    ST_OUT
  } state_e;

  // INPUT FIFO
  logic                                ready_r;
  logic                                push_ready;
  logic                                pop_valid;
  logic                                pop;
  logic [                  FIFO_W-1:0] pop_data;
  logic [$clog2(IMU_FIFO_DEPTH+1)-1:0] fifo_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_tready = ready_r && push_ready;

  // The head feeds the stamp subtract directly, so its select is split over four pointer copies.
  kv_fifo #(
      .WIDTH      (FIFO_W),
      .DEPTH      (IMU_FIFO_DEPTH),
      .READ_COPIES(4)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_tvalid && ready_r),
      .o_push_ready(push_ready),
      .i_push_data ({i_timebase, i_tdata[PAYLOAD_W-1:0]}),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop),
      .o_pop_data  (pop_data),
      .o_count     (fifo_count)
  );

  // SEQUENCER
  logic                   have_prev_r;
  logic   [  STAMP_W-1:0] prev_stamp_r;
  logic   [IMU_CNT_W-1:0] prev_count_r;
  logic   [  STAMP_W-1:0] elapsed_r;
  logic                   behind_r;  // stamp below prev_stamp_r
  logic                   count_skip_r;
  logic                   discard_nxt;
  logic                   gap_nxt;
  logic   [     DT_W-1:0] dt_nxt;
  logic                   gap_r;
  logic   [     DT_W-1:0] dt_r;
  state_e                 state_r;
  logic   [ PERIOD_W-1:0] spacing_r;
  logic   [  ISSUE_W-1:0] issue_r;
  logic                   sum_valid;
  logic   [          1:0] sums_seen_r;

  assign pop = (state_r == ST_IDLE) && pop_valid && (spacing_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      spacing_r   <= '0;
      issue_r     <= '0;
      sums_seen_r <= '0;
    end else begin
      if (pop) begin
        spacing_r <= PERIOD_W'(SAMPLE_PERIOD - 1);
      end else if (spacing_r != '0) begin
        spacing_r <= spacing_r - 1'b1;
      end

      unique case (state_r)
        ST_IDLE: begin
          if (pop) begin
            state_r <= ST_BIAS;
          end
        end
        ST_BIAS: begin
          state_r <= ST_ELAPSED;
        end
        ST_ELAPSED: begin
          state_r <= ST_CHECK;
        end
        ST_CHECK: begin
          state_r <= discard_nxt ? ST_IDLE : ST_MUL;
          issue_r <= '0;
        end
        ST_MUL: begin
          issue_r <= issue_r + 1'b1;
          if (issue_r == ISSUE_W'(ISSUES - 1)) begin
            state_r     <= ST_WAIT;
            sums_seen_r <= '0;
          end
        end
        ST_WAIT: begin
          if (sum_valid) begin
            sums_seen_r <= sums_seen_r + 1'b1;
            if (sums_seen_r == 2'(NUM_SOURCES - 1)) begin
              state_r <= ST_OUT;
            end
          end
        end
        ST_OUT: begin
          state_r <= ST_IDLE;
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // STAMP AND BIAS
  // The 64-bit stamp and its difference to the previous stamp are formed in
  // 32-bit halves over the first steps, with the borrow carried in a flop.
  localparam int HALF_W = STAMP_W / 2;

  logic        [   HALF_W-1:0] stamp_lo_r;
  logic        [   HALF_W-1:0] stamp_hi_r;
  logic        [   HALF_W-1:0] time_hi_r;
  logic                        stamp_borrow_r;
  logic                        early_r;
  logic        [  STAMP_W-1:0] stamp_r;
  logic        [IMU_CNT_W-1:0] count_r;
  logic signed [   RATE_W-1:0] raw_r            [3];
  logic signed [   RATE_W-1:0] delta_r          [3];
  logic signed [   RATE_W-1:0] bias_r           [3];
  logic        [     HALF_W:0] stamp_lo_nxt;
  logic        [     HALF_W:0] elapsed_lo_nxt;
  logic        [   HALF_W-1:0] elapsed_lo_r;
  logic                        elapsed_borrow_r;
  logic        [     HALF_W:0] elapsed_hi_nxt;

  assign stamp_lo_nxt   = {1'b0, pop_data[PAYLOAD_W+:HALF_W]} - {1'b0, i_imu_cfg.group_delay};
  assign elapsed_lo_nxt = {1'b0, stamp_lo_r} - {1'b0, prev_stamp_r[HALF_W-1:0]};
  assign stamp_r        = {stamp_hi_r, stamp_lo_r};

  always_ff @(posedge i_clk) begin
    if (pop) begin
      stamp_lo_r     <= stamp_lo_nxt[HALF_W-1:0];
      stamp_borrow_r <= stamp_lo_nxt[HALF_W];
      time_hi_r      <= pop_data[FIFO_W-1-:HALF_W];
      count_r        <= pop_data[3*RATE_W+:IMU_CNT_W];
      for (int i = 0; i < 3; i++) begin
        raw_r[i]  <= pop_data[i*RATE_W+:RATE_W];
        bias_r[i] <= i_imu_cfg.bias[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_BIAS) begin
      stamp_hi_r       <= time_hi_r - HALF_W'(stamp_borrow_r);
      early_r          <= stamp_borrow_r && (time_hi_r == '0);
      elapsed_lo_r     <= elapsed_lo_nxt[HALF_W-1:0];
      elapsed_borrow_r <= elapsed_lo_nxt[HALF_W];
      count_skip_r     <= (count_r != prev_count_r + 1'b1);
      for (int i = 0; i < 3; i++) begin
        delta_r[i] <= sub_sat(raw_r[i], bias_r[i]);
      end
    end
  end

  // ORDER AND GAP CHECK
  assign elapsed_hi_nxt = {1'b0, stamp_hi_r} - {1'b0, prev_stamp_r[STAMP_W-1:HALF_W]}
                          - (HALF_W + 1)'(elapsed_borrow_r);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ELAPSED) begin
      elapsed_r <= {elapsed_hi_nxt[HALF_W-1:0], elapsed_lo_r};
      behind_r  <= elapsed_hi_nxt[HALF_W];
    end
  end

  // A sample taken before the timebase reached the group delay has no stamp and
  // never becomes prev. Stamps then never wrap and compare unsigned.
  assign discard_nxt = early_r || (have_prev_r && (behind_r || (elapsed_r == '0)));
  assign gap_nxt = have_prev_r && (count_skip_r
                   || ((i_imu_cfg.gap_limit != '0) && (elapsed_r > STAMP_W'(i_imu_cfg.gap_limit))));
  assign dt_nxt = !have_prev_r ? '0
                : (elapsed_r > STAMP_W'({DT_W{1'b1}})) ? {DT_W{1'b1}} : elapsed_r[DT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_prev_r  <= 1'b0;
      prev_stamp_r <= '0;
      prev_count_r <= '0;
    end else if ((state_r == ST_CHECK) && !discard_nxt) begin
      have_prev_r  <= 1'b1;
      prev_stamp_r <= stamp_r;
      prev_count_r <= count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_CHECK) begin
      gap_r <= gap_nxt;
      dt_r  <= dt_nxt;
    end
  end

  // MOUNTING ROTATION
  // Issue s * 3 + c feeds column c of source s, one matrix row per lane.
  logic                  mac_valid;
  logic                  mac_first;
  logic                  mac_last;
  lanes_t                mac_a;
  lanes_t                mac_b;
  acc_t                  mac_acc      [4];
  logic   [SOURCE_W-1:0] issue_source;
  logic   [         1:0] issue_col;

  always_comb begin
    issue_source = (issue_r >= ISSUE_W'(TERMS)) ? SOURCE_W'(1) : SOURCE_W'(0);
    issue_col    = 2'(issue_r - (issue_source != '0 ? ISSUE_W'(TERMS) : ISSUE_W'(0)));
    mac_valid    = (state_r == ST_MUL);
    mac_first    = (issue_col == 2'd0);
    mac_last     = (issue_col == 2'(TERMS - 1));
    mac_a        = '0;
    mac_b        = '0;
    for (int r = 0; r < 3; r++) begin
      unique case (issue_col)
        2'd1: begin
          mac_a[r] = delta_r[1];
          mac_b[r] = QUAT_W'($signed(i_imu_cfg.mount[issue_source][3*r+1]));
        end
        2'd2: begin
          mac_a[r] = delta_r[2];
          mac_b[r] = QUAT_W'($signed(i_imu_cfg.mount[issue_source][3*r+2]));
        end
        default: begin
          mac_a[r] = delta_r[0];
          mac_b[r] = QUAT_W'($signed(i_imu_cfg.mount[issue_source][3*r]));
        end
      endcase
    end
  end

  kv_quat_mac u_mac (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mac_valid),
      .i_first(mac_first),
      .i_last (mac_last),
      .i_a    (mac_a),
      .i_b    (mac_b),
      .o_valid(sum_valid),
      .o_acc  (mac_acc)
  );

  // Rates keep 20 fraction bits, so the Q2.16 matrix scaling is rounded off here.
  logic [NUM_SOURCES-1:0][2:0][RATE_W-1:0] rate_r;

  always_ff @(posedge i_clk) begin
    if (sum_valid) begin
      for (int r = 0; r < 3; r++) begin
        rate_r[sums_seen_r[SOURCE_W-1:0]][r] <=
            sat_lane((SUM_W'(mac_acc[r]) + SUM_W'(32'sd1 << 15)) >>> 16);
      end
    end
  end

  // OUTPUT
  logic        sample_valid_r;
  logic        gap_event_r;
  imu_sample_t sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
      gap_event_r    <= 1'b0;
    end else begin
      sample_valid_r <= (state_r == ST_OUT);
      gap_event_r    <= ((state_r == ST_OUT) && gap_r) || ((state_r == ST_CHECK) && discard_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_OUT) begin
      sample_r.stamp <= stamp_r;
      sample_r.dt    <= 32'(dt_r);
      sample_r.rate  <= rate_r;
      sample_r.gap   <= gap_r;
    end
  end

  assign o_sample_valid = sample_valid_r;
  assign o_gap_event    = gap_event_r;
  assign o_sample       = sample_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_tready);
  a_sample_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sample_valid |=> !o_sample_valid [* SAMPLE_PERIOD - 1]);
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= ($bits(
      fifo_count
  ))'(IMU_FIFO_DEPTH));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> pop_valid);
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tvalid && !o_tready |=> i_tvalid && $stable(
      i_tdata
  ));

  logic               out_seen_r;
  logic [STAMP_W-1:0] out_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_seen_r <= 1'b0;
    end else if (o_sample_valid) begin
      out_seen_r  <= 1'b1;
      out_stamp_r <= o_sample.stamp;
    end
  end

  a_stamp_rising :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sample_valid && out_seen_r |-> o_sample.stamp > out_stamp_r);
`endif

endmodule
