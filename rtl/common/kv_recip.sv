// Reciprocal of an unsigned 32-bit integer by table seed and two Newton steps, latency 22.
module kv_recip (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [31:0] i_x,
    output logic        o_valid,
    output logic [31:0] o_mant,   // Q1.31, 1/i_x = o_mant * 2^-o_exp
    output logic [ 4:0] o_exp,
    output logic        o_zero
);

  localparam int X_W = 32;
  localparam int EXP_W = 5;
  localparam int SEED_BITS = 8;  // fraction bits that index the seed table
  localparam int SEED_FRAC = 12;  // fraction bits of a seed entry
  localparam int SEED_DEPTH = 1 << SEED_BITS;
  localparam int FRAC = 30;  // Q2.30 working format
  localparam int MUL_LAT = kv_pkg::MUL_LAT;
  localparam int STEP_LAT = MUL_LAT + 1;  // multiply then 2 - t
  localparam int FRONT_LAT = 4;  // input, count, shift, seed
  localparam int LAT = FRONT_LAT + 4 * MUL_LAT + 2;

  typedef logic [SEED_FRAC-1:0] seed_t;
  typedef seed_t [SEED_DEPTH-1:0] seed_table_t;

  // Entry i is 1 / (1 + (i + 0.5) / 256) rounded to 12 fraction bits.
  // Elaboration only: the table is a constant, so this body never runs in simulation.
  /* verilator coverage_off */
  function automatic seed_table_t build_seed_table();
    seed_table_t table_value;
    for (int i = 0; i < SEED_DEPTH; i++) begin
      table_value[i] = SEED_FRAC'(((1 << (SEED_FRAC + SEED_BITS + 2)) / (2 * SEED_DEPTH + 2 * i + 1) + 1) / 2);
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam seed_table_t SEED_TABLE = build_seed_table();

  // INPUT
  logic [X_W-1:0] x_r;
  logic           zero_r;

  always_ff @(posedge i_clk) begin
    x_r    <= (i_x == '0) ? X_W'(1) : i_x;
    zero_r <= (i_x == '0);
  end

  // LEADING ZEROS
  logic [EXP_W-1:0] lead_nxt;
  logic [EXP_W-1:0] lead_r;
  logic [  X_W-1:0] x_count_r;
  logic             zero_count_r;

  always_comb begin
    lead_nxt = '0;
    for (int b = 0; b < X_W; b++) begin
      if (x_r[b]) begin
        lead_nxt = EXP_W'(X_W - 1 - b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lead_r       <= lead_nxt;
    x_count_r    <= x_r;
    zero_count_r <= zero_r;
  end

  // NORMALIZE
  logic [  X_W-1:0] norm_r;  // Q1.31 in [1, 2)
  logic [EXP_W-1:0] exp_r;
  logic             zero_norm_r;

  always_ff @(posedge i_clk) begin
    norm_r      <= x_count_r << lead_r;
    exp_r       <= EXP_W'(X_W - 1) - lead_r;
    zero_norm_r <= zero_count_r;
  end

  // SEED
  logic signed [      X_W-1:0] xq_r;  // Q2.30
  logic signed [      X_W-1:0] y0_r;  // Q2.30
  logic        [    EXP_W-1:0] exp_seed_r;
  logic                        zero_seed_r;
  logic        [FRONT_LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    xq_r        <= X_W'(norm_r >> 1);
    y0_r        <= X_W'(SEED_TABLE[norm_r[X_W-2-:SEED_BITS]]) << (FRAC - SEED_FRAC);
    exp_seed_r  <= exp_r;
    zero_seed_r <= zero_norm_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FRONT_LAT-2:0], i_valid};
    end
  end

  // NEWTON STEPS
  // Each step forms t = x * y, d = 2 - t and y' = y * d. Newton from below
  // never overshoots, so y stays at or under 1 / x and fits Q2.30.
  localparam int STEPS = 2;

  logic signed [  X_W-1:0] step_y    [STEPS+1];
  logic                    step_valid[STEPS+1];
  logic signed [  X_W-1:0] step_x    [STEPS+1];
  // The products are read at a fixed binary point. The bits above it are
  // zero for a reciprocal at or under one, and those below are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [2*X_W-1:0] final_p;
  // verilator lint_on UNUSEDSIGNAL

  assign step_y[0]     = y0_r;
  assign step_valid[0] = valid_r[FRONT_LAT-1];
  assign step_x[0]     = xq_r;

  for (genvar s = 0; s < STEPS; s++) begin : g_step
    logic                    t_valid;
    // verilator lint_off UNUSEDSIGNAL
    logic signed [2*X_W-1:0] t_p;
    logic signed [2*X_W-1:0] y_p;
    // verilator lint_on UNUSEDSIGNAL
    logic                    d_valid_r;
    logic signed [  X_W-1:0] d_r;
    logic signed [  X_W-1:0] y_delay_r [    STEP_LAT];
    logic signed [  X_W-1:0] x_delay_r [2 * STEP_LAT];
    logic                    y_valid;

    kv_mul #(
        .A_W(X_W),
        .B_W(X_W)
    ) u_mul_t (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(step_valid[s]),
        .i_a    (step_x[s]),
        .i_b    (step_y[s]),
        .o_valid(t_valid),
        .o_p    (t_p)
    );

    always_ff @(posedge i_clk) begin
      d_r <= (X_W'(2) << FRAC) - t_p[FRAC+X_W-1:FRAC];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        d_valid_r <= 1'b0;
      end else begin
        d_valid_r <= t_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      y_delay_r[0] <= step_y[s];
      x_delay_r[0] <= step_x[s];
      for (int k = 1; k < STEP_LAT; k++) begin
        y_delay_r[k] <= y_delay_r[k-1];
      end
      for (int k = 1; k < 2 * STEP_LAT; k++) begin
        x_delay_r[k] <= x_delay_r[k-1];
      end
    end

    kv_mul #(
        .A_W(X_W),
        .B_W(X_W)
    ) u_mul_y (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(d_valid_r),
        .i_a    (y_delay_r[STEP_LAT-1]),
        .i_b    (d_r),
        .o_valid(y_valid),
        .o_p    (y_p)
    );

    // The next step reads x one multiply later than y, hence the longer line.
    assign step_y[s+1]     = y_p[FRAC+X_W-1:FRAC];
    assign step_valid[s+1] = y_valid;
    assign step_x[s+1]     = x_delay_r[2*STEP_LAT-2];
  end

  // OUTPUT
  logic [EXP_W-1:0] exp_delay_r [LAT-FRONT_LAT];
  logic             zero_delay_r[LAT-FRONT_LAT];

  always_ff @(posedge i_clk) begin
    exp_delay_r[0]  <= exp_seed_r;
    zero_delay_r[0] <= zero_seed_r;
    for (int k = 1; k < LAT - FRONT_LAT; k++) begin
      exp_delay_r[k]  <= exp_delay_r[k-1];
      zero_delay_r[k] <= zero_delay_r[k-1];
    end
  end

  // The last product is read one bit lower to give Q1.31 directly.
  assign final_p = g_step[STEPS-1].y_p;
  assign o_valid = step_valid[STEPS];
  assign o_mant  = final_p[FRAC+X_W-2:FRAC-1];
  assign o_exp   = exp_delay_r[LAT-FRONT_LAT-1];
  assign o_zero  = zero_delay_r[LAT-FRONT_LAT-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LAT o_valid);
  a_mant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_mant <= 32'h8000_0000) && (o_mant >= 32'h3fff_fff0));
`endif

endmodule
