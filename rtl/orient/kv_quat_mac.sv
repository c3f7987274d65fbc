// Four multiply-accumulate lanes on shared pipelined multipliers.
module kv_quat_mac
  import kv_pkg::*;
  import kv_orient_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_valid,
    input  logic   i_first,    // term starts a new sum
    input  logic   i_last,     // term ends the sum
    input  lanes_t i_a,
    input  lanes_t i_b,
    output logic   o_valid,    // two cycles after the last product arrives
    output acc_t   o_acc  [4]
);

  localparam int PROD_W = 2 * QUAT_W;

  // MULTIPLIERS
  logic                     prod_valid[4];
  logic signed [PROD_W-1:0] prod      [4];

  for (genvar c = 0; c < 4; c++) begin : g_lane
    kv_mul #(
        .A_W(QUAT_W),
        .B_W(QUAT_W)
    ) u_mul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_a    (i_a[c]),
        .i_b    (i_b[c]),
        .o_valid(prod_valid[c]),
        .o_p    (prod[c])
    );
  end

  // TERM CONTROL
  logic [MUL_LAT-1:0] first_r;
  logic [MUL_LAT-1:0] last_r;

  // The last stage of the first flag clears every accumulator bit of four lanes, so each lane
  // has a copy for its low word and one for its high word.
  (* keep *) logic first_word_r[4][2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= '0;
      last_r  <= '0;
      for (int c = 0; c < 4; c++) begin
        first_word_r[c] <= '{2{1'b0}};
      end
    end else begin
      first_r <= {first_r[MUL_LAT-2:0], i_valid && i_first};
      last_r  <= {last_r[MUL_LAT-2:0], i_valid && i_last};
      for (int c = 0; c < 4; c++) begin
        first_word_r[c] <= '{2{first_r[MUL_LAT-2]}};
      end
    end
  end

  // ACCUMULATE
  // The sum is kept in words of 32, 18 and 18 bits. The carry out of each word enters the next
  // one term later, so no add spans more than 33 bits, and a cycle after the last term settles.
  localparam int LO_W = 32;
  localparam int MID_W = (ACC_W - LO_W) / 2;
  localparam int HI_W = ACC_W - LO_W - MID_W;
  logic        [ LO_W-1:0] lo_r    [4];
  logic        [MID_W-1:0] mid_r   [4];
  logic signed [ HI_W-1:0] hi_r    [4];
  logic                    carry_r [4] [2];  // out of the low and the middle word
  logic                    settle_r;
  logic                    done_r;
  acc_t                    acc_r   [4];
  for (genvar c = 0; c < 4; c++) begin : g_acc
    logic [LO_W:0] lo_sum;
    logic [MID_W:0] mid_sum;
    logic [MID_W:0] mid_settle;
    // The carries of the last term enter the next words as a third operand.
    assign lo_sum = {1'b0, (first_word_r[c][0] ? LO_W'(0) : lo_r[c])} + {1'b0, prod[c][LO_W-1:0]};
    assign mid_sum = {1'b0, (first_word_r[c][1] ? MID_W'(0) : mid_r[c])}
                   + {1'b0, prod[c][LO_W+MID_W-1:LO_W]} + (MID_W + 1)'(!first_word_r[c][1] && carry_r[c][0]);
    assign mid_settle = {1'b0, mid_r[c]} + (MID_W + 1)'(carry_r[c][0]);
    always_ff @(posedge i_clk) begin
      if (prod_valid[c]) begin
        lo_r[c]       <= lo_sum[LO_W-1:0];
        mid_r[c]      <= mid_sum[MID_W-1:0];
        carry_r[c][0] <= lo_sum[LO_W];
        carry_r[c][1] <= mid_sum[MID_W];
        hi_r[c]       <= (first_word_r[c][1] ? HI_W'(0) : hi_r[c]) + HI_W'($signed(prod[c][PROD_W-1:LO_W+MID_W]))
                       + HI_W'(!first_word_r[c][1] && carry_r[c][1]);
      end
    end
    always_ff @(posedge i_clk) begin
      if (settle_r) begin
        acc_r[c] <= {hi_r[c] + HI_W'(carry_r[c][1]) + HI_W'(mid_settle[MID_W]), mid_settle[MID_W-1:0], lo_r[c]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      settle_r <= prod_valid[0] && last_r[MUL_LAT-1];
      done_r   <= settle_r;
    end
  end

  assign o_valid = done_r;
  assign o_acc   = acc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prod_valid[0] == prod_valid[3]);
  a_last_has_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_r[MUL_LAT-1] |-> prod_valid[0]);
  a_first_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    first_word_r[0][0] == first_r[MUL_LAT-1] && first_word_r[3][1] == first_r[MUL_LAT-1]);
  a_done_after_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> $past(settle_r));
`endif

endmodule
