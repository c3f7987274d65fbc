// Quaternion integrator for both sources, one sample at a time on four shared lanes.
module kv_orient_integ
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Bit 31 of the tick scale is outside its range, and a gap changes nothing here.
    // verilator lint_off UNUSEDSIGNAL
    input logic [31:0] i_tick_scale,
    input logic i_sample_valid,
    input imu_sample_t i_sample,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_entry_valid,  // held until acknowledged
    output logic [STAMP_W-1:0] o_entry_stamp,
    output quat_t o_entry_q[NUM_SOURCES],
    output recip_t o_entry_recip,  // interval from the previous entry
    output logic o_entry_first,
    input logic i_entry_ack
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_HDT,
    ST_HDT_WAIT,
    ST_HALF,
    ST_HALF_WAIT,
    ST_PROD,
    ST_PROD_WAIT,
    ST_NORM,
    ST_NORM_WAIT,
    ST_GAIN,
    ST_SCALE,
    ST_SCALE_WAIT,
    ST_RECIP_WAIT,
    ST_COMMIT
  } state_e;

  // SAMPLE
  logic   [    STAMP_W-1:0]                  stamp_r;
  logic   [       DT_W-1:0]                  dt_r;
  logic   [NUM_SOURCES-1:0][2:0][RATE_W-1:0] rate_r;
  logic                                      started_r;
  logic                                      first_r;

  state_e                                    state_r;
  logic   [   SOURCE_W-1:0]                  source_r;
  logic   [            1:0]                  term_r;
  logic                                      accept;

  assign accept = (state_r == ST_IDLE) && i_sample_valid;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      stamp_r <= i_sample.stamp;
      dt_r    <= i_sample.dt[DT_W-1:0];
      rate_r  <= i_sample.rate;
    end
  end

  // ARITHMETIC LANES
  logic   mac_valid;
  logic   mac_first;
  logic   mac_last;
  lanes_t mac_a;
  lanes_t mac_b;
  logic   mac_done;
  acc_t   mac_acc   [4];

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

  // INTERVAL RECIPROCAL
  logic          recip_valid;
  logic   [31:0] recip_mant;
  logic   [ 4:0] recip_exp;
  logic          recip_zero;
  logic          recip_done_r;
  recip_t        recip_r;

  kv_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept && started_r),
      .i_x    (32'(i_sample.dt[DT_W-1:0])),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_exp  (recip_exp),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    if (recip_valid) begin
      recip_r.mant <= recip_mant;
      recip_r.exp  <= recip_exp;
    end
  end

  // STATE
  logic        [HDT_W-1:0] hdt_r;
  lane_t                   half_r     [NUM_SOURCES] [3];
  lanes_t                  p_r;
  lane_t                   gain_r;
  logic signed [SUM_W-1:0] norm_r;
  quat_t                   q_r        [NUM_SOURCES];
  lanes_t                  q_lanes;
  lanes_t                  step_lanes;

  always_comb begin
    q_lanes    = quat_to_lanes(q_r[source_r]);
    step_lanes = {half_r[source_r][2], half_r[source_r][1], half_r[source_r][0], Q_ONE};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      source_r     <= '0;
      term_r       <= '0;
      started_r    <= 1'b0;
      first_r      <= 1'b0;
      recip_done_r <= 1'b0;
    end else begin
      if (recip_valid) begin
        recip_done_r <= 1'b1;
      end

      unique case (state_r)
        ST_IDLE: begin
          if (accept) begin
            source_r     <= '0;
            term_r       <= '0;
            recip_done_r <= 1'b0;
            first_r      <= !started_r;
            state_r      <= started_r ? ST_HDT : ST_COMMIT;
          end
        end
        ST_HDT: begin
          state_r <= ST_HDT_WAIT;
        end
        ST_HDT_WAIT: begin
          if (mac_done) begin
            state_r <= ST_HALF;
          end
        end
        ST_HALF: begin
          state_r <= ST_HALF_WAIT;
        end
        ST_HALF_WAIT: begin
          if (mac_done) begin
            if (source_r == SOURCE_W'(NUM_SOURCES - 1)) begin
              source_r <= '0;
              state_r  <= ST_PROD;
            end else begin
              source_r <= source_r + 1'b1;
              state_r  <= ST_HALF;
            end
          end
        end
        ST_PROD: begin
          term_r <= term_r + 1'b1;
          if (term_r == 2'd3) begin
            state_r <= ST_PROD_WAIT;
          end
        end
        ST_PROD_WAIT: begin
          if (mac_done) begin
            state_r <= ST_NORM;
          end
        end
        ST_NORM: begin
          term_r <= term_r + 1'b1;
          if (term_r == 2'd3) begin
            state_r <= ST_NORM_WAIT;
          end
        end
        ST_NORM_WAIT: begin
          if (mac_done) begin
            state_r <= ST_GAIN;
          end
        end
        ST_GAIN: begin
          state_r <= ST_SCALE;
        end
        ST_SCALE: begin
          state_r <= ST_SCALE_WAIT;
        end
        ST_SCALE_WAIT: begin
          if (mac_done) begin
            if (source_r == SOURCE_W'(NUM_SOURCES - 1)) begin
              state_r <= ST_RECIP_WAIT;
            end else begin
              source_r <= source_r + 1'b1;
              state_r  <= ST_PROD;
            end
          end
        end
        ST_RECIP_WAIT: begin
          if (recip_done_r) begin
            state_r <= ST_COMMIT;
          end
        end
        ST_COMMIT: begin
          if (i_entry_ack) begin
            started_r <= 1'b1;
            state_r   <= ST_IDLE;
          end
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // LANE OPERANDS
  always_comb begin
    mac_valid = 1'b0;
    mac_first = 1'b1;
    mac_last  = 1'b1;
    mac_a     = '0;
    mac_b     = '0;
    unique case (state_r)
      ST_HDT: begin
        mac_valid = 1'b1;
        mac_a[0]  = QUAT_W'(dt_r);
        mac_b[0]  = {1'b0, i_tick_scale[30:0]};
      end
      ST_HALF: begin
        mac_valid = 1'b1;
        for (int i = 0; i < 3; i++) begin
          mac_a[i] = rate_r[source_r][i];
          mac_b[i] = QUAT_W'(hdt_r);
        end
      end
      ST_PROD: begin
        mac_valid = 1'b1;
        mac_first = (term_r == 2'd0);
        mac_last  = (term_r == 2'd3);
        mac_a     = qmul_term_a(q_lanes, 1'b0, 32'(term_r));
        mac_b     = qmul_term_b(step_lanes, 32'(term_r));
      end
      ST_NORM: begin
        // the four squares accumulate on lane 0, one per cycle
        mac_valid = 1'b1;
        mac_first = (term_r == 2'd0);
        mac_last  = (term_r == 2'd3);
        mac_a[0]  = p_r[term_r];
        mac_b[0]  = p_r[term_r];
      end
      ST_SCALE: begin
        mac_valid = 1'b1;
        mac_a     = p_r;
        mac_b     = broadcast(gain_r);
      end
      default: begin
      end
    endcase
  end

  // RESULTS
  logic [ACC_W-1:0] hdt_round;
  logic signed [SUM_W-1:0] half_round[3];

  always_comb begin
    hdt_round = (mac_acc[0] + ACC_W'(64'sd1 << 13)) >>> 14;
    for (int i = 0; i < 3; i++) begin
      half_round[i] = (SUM_W'(mac_acc[i]) + SUM_W'(64'sd1 << 24)) >>> 25;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mac_done) begin
      unique case (state_r)
        ST_HDT_WAIT: begin
          hdt_r <= (hdt_round > ACC_W'({HDT_W{1'b1}})) ? {HDT_W{1'b1}} : hdt_round[HDT_W-1:0];
        end
        ST_HALF_WAIT: begin
          for (int i = 0; i < 3; i++) begin
            if (half_round[i] > SUM_W'(H_LIMIT)) begin
              half_r[source_r][i] <= H_LIMIT;
            end else if (half_round[i] < -SUM_W'(H_LIMIT)) begin
              half_r[source_r][i] <= -H_LIMIT;
            end else begin
              half_r[source_r][i] <= half_round[i][QUAT_W-1:0];
            end
          end
        end
        ST_PROD_WAIT: begin
          for (int c = 0; c < 4; c++) begin
            p_r[c] <= round30(mac_acc[c]);
          end
        end
        ST_NORM_WAIT: begin
          norm_r <= SUM_W'(mac_acc[0]);
        end
        default: begin
        end
      endcase
    end
    if (state_r == ST_GAIN) begin
      gain_r <= newton_gain(norm_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        q_r[s] <= quat_identity();
      end
    end else if (mac_done && (state_r == ST_SCALE_WAIT)) begin
      q_r[source_r] <= lanes_to_quat({round30(mac_acc[3]), round30(mac_acc[2]), round30(mac_acc[1]),
                                      round30(mac_acc[0])});
    end
  end

  // ENTRY
  assign o_entry_valid = (state_r == ST_COMMIT);
  assign o_entry_stamp = stamp_r;
  assign o_entry_q     = q_r;
  assign o_entry_recip = recip_r;
  assign o_entry_first = first_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sample_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sample_valid |-> (state_r == ST_IDLE));
  a_ack_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_entry_ack |-> o_entry_valid);
  a_recip_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid |-> !recip_zero);
`endif

endmodule
