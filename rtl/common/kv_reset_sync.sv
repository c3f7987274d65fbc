// Reset synchronizer: asserts with the input, releases two clock edges after it.
module kv_reset_sync (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_rst_n
);

  logic [1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= 2'b00;
    end else begin
      sync_r <= {sync_r[0], 1'b1};
    end
  end

  // The input also gates the output, so the units see reset at the first edge
  // that samples it low and no port keeps a transfer open into the reset.
  assign o_rst_n = i_rst_n && sync_r[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reset_follows : assert property (@(posedge i_clk) !i_rst_n |-> !o_rst_n);
  a_release_delay : assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !o_rst_n ##1 !o_rst_n);
`endif

endmodule
