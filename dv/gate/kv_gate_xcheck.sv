// Checks that every control output of the engine is known once its units have left reset.
module kv_gate_xcheck
  import kv_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_pready,
    input logic                                  i_pslverr,
    input logic                                  i_imu_tready,
    input logic                                  i_awvalid,
    input logic                                  i_wvalid,
    input logic                                  i_bready,
    input logic                                  i_arvalid,
    input logic                                  i_rready,
    input logic                                  i_irq,
    input logic [NUM_STREAMS-1:0][ROW_CNT_W-1:0] i_written_rows,
    input logic [NUM_STREAMS-1:0][BUF_IDX_W-1:0] i_written_buf
);

  // The units leave reset at the third edge that samples the reset input high.
  localparam int RELEASE_EDGES = 3;

  int        high_edges_r;
  bit        seen_reset_r;
  longint    checked_edges_r;
  longint    unknown_edges_r;
  bit        reported_r;
  logic [9:0] controls;

  assign controls = {i_pready, i_pslverr, i_imu_tready, i_awvalid, i_wvalid, i_bready,
                     i_arvalid, i_rready, i_irq, ^{i_written_rows, i_written_buf}};

  // RESET TRACKING
  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      high_edges_r <= 0;
      seen_reset_r <= (i_rst_n === 1'b0) ? 1'b1 : seen_reset_r;
    end else if (high_edges_r < RELEASE_EDGES) begin
      high_edges_r <= high_edges_r + 1;
    end
  end

  // OUTPUT CHECK
  always @(posedge i_clk) begin
    if (seen_reset_r && i_rst_n === 1'b1 && high_edges_r >= RELEASE_EDGES) begin
      checked_edges_r <= checked_edges_r + 1;
      if ($isunknown(controls)) unknown_edges_r <= unknown_edges_r + 1;
      if ($isunknown(controls) && !reported_r) begin
        reported_r <= 1'b1;
        $error("control output unknown after reset: pready %b pslverr %b tready %b awvalid %b wvalid %b bready %b arvalid %b rready %b irq %b rows and buffers %b",
               i_pready, i_pslverr, i_imu_tready, i_awvalid, i_wvalid, i_bready, i_arvalid, i_rready,
               i_irq, controls[0]);
      end
    end
  end

  initial begin
    checked_edges_r = 0;
    unknown_edges_r = 0;
    reported_r = 1'b0;
    high_edges_r = 0;
    seen_reset_r = 1'b0;
  end

  final begin
    if (checked_edges_r == 0) begin
      $error("no edge after reset was checked for unknown control outputs");
    end else begin
      $display("kv_gate_xcheck: control outputs checked on %0d edges after reset, unknown on %0d",
               checked_edges_r, unknown_edges_r);
    end
  end

endmodule
