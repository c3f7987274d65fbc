// Picks the ASAP7 single-port macro of one tile.
module kv_macro_sp #(
    parameter  int MACRO_D = 256,
    parameter  int MACRO_W = 256,
    localparam int MACRO_A = $clog2(MACRO_D)
) (
    input  logic               i_clk,
    input  logic               i_ce,
    input  logic               i_we,
    input  logic [MACRO_A-1:0] i_addr,
    input  logic [MACRO_W-1:0] i_wdata,
    output logic [MACRO_W-1:0] o_rdata
);

  if (MACRO_D == 64 && MACRO_W == 256) begin : g_64x256
    fakeram7_64x256 u_ram (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_D == 128 && MACRO_W == 64) begin : g_128x64
    fakeram7_128x64 u_ram (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_D == 256 && MACRO_W == 256) begin : g_256x256
    fakeram7_256x256 u_ram (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_D == 256 && MACRO_W == 32) begin : g_256x32
    fakeram7_256x32 u_ram (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (MACRO_D == 2048 && MACRO_W == 39) begin : g_2048x39
    fakeram7_2048x39 u_ram (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_unsupported
    $error("no single-port macro of %0d words of %0d bits", MACRO_D, MACRO_W);
  end

endmodule
