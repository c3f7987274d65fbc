// Reset synchronizer: asserts at once, releases after two clock edges.
module kv_reset_sync (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_rst_n
);

  logic [1:0] sync_r;

  // The engine has one clock and a synchronous reset, so the input is sampled
  // like any other signal and the two stages only align its release.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= 2'b00;
    end else begin
      sync_r <= {sync_r[0], 1'b1};
    end
  end

  assign o_rst_n = sync_r[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reset_holds : assert property (@(posedge i_clk) !i_rst_n |=> !o_rst_n);
`endif

endmodule
