// Shared multipliers and the shift, sum and round stages of a dot step.
module kv_mesh_dot
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_issue,
    input  dot_side_t                   i_side,
    input  logic      [     WORD_W-1:0] i_a        [NUM_SLOTS],
    input  logic      [     WORD_W-1:0] i_b        [NUM_SLOTS],
    input  logic      [RING_ADDR_W-1:0] i_addr_base,
    output logic                        o_wb_valid,
    output logic                        o_wb_store,
    output reg_e                        o_wb_dst,
    output logic      [      COL_W-1:0] o_wb_col,
    output logic      [     WORD_W-1:0] o_wb_data,
    output logic      [    COORD_W-1:0] o_wb_x,
    output logic      [RING_ADDR_W-1:0] o_wb_addr
);

  localparam int MUL_W = 2 * WORD_W;
  localparam int TERM_W = 34;
  localparam int SUM_W = TERM_W + 3;

  // SHARED MULTIPLIERS
  logic             mul_valid[NUM_SLOTS];
  logic [MUL_W-1:0] mul_p    [NUM_SLOTS];

  for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_slot
    kv_mul #(
        .A_W(WORD_W),
        .B_W(WORD_W)
    ) u_mul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_issue),
        .i_a    (i_a[k]),
        .i_b    (i_b[k]),
        .o_valid(mul_valid[k]),
        .o_p    (mul_p[k])
    );
  end

  // side band carried beside the products
  dot_side_t side_line_r[MUL_LAT];
  dot_side_t side_out;

  always_ff @(posedge i_clk) begin
    side_line_r[0] <= i_side;
    for (int k = 1; k < MUL_LAT; k++) begin
      side_line_r[k] <= side_line_r[k-1];
    end
  end

  assign side_out = side_line_r[MUL_LAT-1];

  // SHIFT AND SIGN
  localparam logic signed [TERM_W-1:0] TERM_MAX = {1'b0, {(TERM_W - 1) {1'b1}}};
  localparam logic signed [TERM_W-1:0] TERM_MIN = {1'b1, {(TERM_W - 1) {1'b0}}};

  logic                    s7_valid_r;
  dot_side_t               s7_side_r;
  logic signed [SUM_W-1:0] s7_term_r  [NUM_SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s7_valid_r <= 1'b0;
    end else begin
      s7_valid_r <= mul_valid[0];
    end
  end

  always_ff @(posedge i_clk) begin
    s7_side_r <= side_out;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      logic signed [ MUL_W-1:0] shifted;
      logic signed [TERM_W-1:0] term;
      shifted = $signed(mul_p[k]) >>> side_out.shift;
      if (shifted > MUL_W'(TERM_MAX)) begin
        term = TERM_MAX;
      end else if (shifted < $signed(MUL_W'(TERM_MIN))) begin
        term = TERM_MIN;
      end else begin
        term = TERM_W'(shifted);
      end
      s7_term_r[k] <= side_out.neg[k] ? -SUM_W'(term) : SUM_W'(term);
    end
  end

  // SUM
  // The four terms are added in a low part and a high part, and the two carries of the low
  // part enter the high part in the next stage, so that no stage adds across the whole sum.
  localparam int SUM_LO_W = 18;
  localparam int SUM_HI_W = SUM_W - SUM_LO_W;

  logic                    s8_valid_r;
  dot_side_t               s8_side_r;
  logic        [SUM_LO_W+1:0] s8_lo_r;  // with its two carries
  logic        [SUM_HI_W-1:0] s8_hi_r;
  logic signed [   SUM_W-1:0] c_term;

  // The constant term of a coordinate is Q16.16, which matches the products
  // after their shift, so it is added the same way in both kinds of step.
  assign c_term = SUM_W'($signed(s7_side_r.c));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s8_valid_r <= 1'b0;
    end else begin
      s8_valid_r <= s7_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s8_side_r <= s7_side_r;
    s8_lo_r   <= (SUM_LO_W + 2)'(s7_term_r[0][SUM_LO_W-1:0]) + (SUM_LO_W + 2)'(s7_term_r[1][SUM_LO_W-1:0])
               + (SUM_LO_W + 2)'(s7_term_r[2][SUM_LO_W-1:0]) + (SUM_LO_W + 2)'(c_term[SUM_LO_W-1:0]);
    s8_hi_r   <= s7_term_r[0][SUM_W-1:SUM_LO_W] + s7_term_r[1][SUM_W-1:SUM_LO_W]
               + s7_term_r[2][SUM_W-1:SUM_LO_W] + c_term[SUM_W-1:SUM_LO_W];
  end

  logic                    s9_valid_r;
  // The last stages read only the tail of the side band.
  // verilator lint_off UNUSEDSIGNAL
  dot_side_t               s9_side_r;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [SUM_W-1:0] s9_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s9_valid_r <= 1'b0;
    end else begin
      s9_valid_r <= s8_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s9_side_r <= s8_side_r;
    s9_sum_r  <= {s8_hi_r + SUM_HI_W'(s8_lo_r[SUM_LO_W+1:SUM_LO_W]), s8_lo_r[SUM_LO_W-1:0]};
  end

  // SATURATE OR ROUND
  localparam logic signed [SUM_W-1:0] WORD_MAX = SUM_W'(2 ** (WORD_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] WORD_MIN = -SUM_W'(2 ** (WORD_W - 1));
  localparam logic signed [SUM_W-1:0] COORD_MAX = SUM_W'(2 ** (COORD_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] COORD_MIN = -SUM_W'(2 ** (COORD_W - 1));

  logic signed [ SUM_W-1:0] rounded;
  logic signed [WORD_W-1:0] result;

  assign rounded = (s9_sum_r + SUM_W'(128)) >>> 8;

  always_comb begin
    if (s9_side_r.out) begin
      if (s9_side_r.invalid || (rounded < COORD_MIN)) begin
        result = WORD_W'(COORD_MIN);
      end else if (rounded > COORD_MAX) begin
        result = WORD_W'(COORD_MAX);
      end else begin
        result = WORD_W'(rounded);
      end
    end else begin
      if (s9_sum_r > WORD_MAX) begin
        result = WORD_W'(WORD_MAX);
      end else if (s9_sum_r < WORD_MIN) begin
        result = WORD_W'(WORD_MIN);
      end else begin
        result = WORD_W'(s9_sum_r);
      end
    end
  end

  // WRITE BACK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wb_valid <= 1'b0;
      o_wb_store <= 1'b0;
    end else begin
      o_wb_valid <= s9_valid_r;
      o_wb_store <= s9_valid_r && s9_side_r.store;
    end
  end

  always_ff @(posedge i_clk) begin
    o_wb_dst  <= s9_side_r.dst;
    o_wb_col  <= s9_side_r.col;
    o_wb_data <= result;
    o_wb_x    <= COORD_W'(s9_side_r.aux);
    o_wb_addr <= i_addr_base + RING_ADDR_W'(s9_side_r.col);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dot_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> ##(DOT_LAT-2) o_wb_valid);
`endif

endmodule

