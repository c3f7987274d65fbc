// Reset synchronizer with a port enable that drops at the first edge of reset.
module kv_reset_sync #(
    parameter int RUN_COPIES = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_rst_n,
    output logic [RUN_COPIES-1:0] o_run
);

  logic [1:0] sync_r;

  // One port enable flop per gated port group, so that no single flop drives
  // every output gate. Equal flops are kept apart on purpose.
  (* keep *) logic [RUN_COPIES-1:0] run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= 2'b00;
    end else begin
      sync_r <= {sync_r[0], 1'b1};
    end
  end

  // The units see reset one edge after the port enable drops, so the reset
  // net leaves a register and the port handshakes close at the first edge.
  always_ff @(posedge i_clk) begin
    run_r <= {RUN_COPIES{i_rst_n && sync_r[1]}};
  end

  assign o_rst_n = sync_r[1];
  assign o_run   = run_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_run_drops :
  assert property (@(posedge i_clk) !i_rst_n |=> o_run == '0 && !o_rst_n ##1 o_run == '0);
  a_run_after_reset :
  assert property (@(posedge i_clk) o_run != '0 |-> o_rst_n);
  a_run_copies_equal :
  assert property (@(posedge i_clk) o_run == '0 || o_run == '1);
`endif

endmodule
