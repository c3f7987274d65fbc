// Picks the ASAP7 register-file macro of one tile.
module kv_macro_1r1w #(
    parameter  int MACRO_D = 64,
    parameter  int MACRO_W = 64,
    localparam int MACRO_A = $clog2(MACRO_D)
) (
    input  logic               i_clk,
    input  logic               i_wr_en,
    input  logic [MACRO_A-1:0] i_wr_addr,
    input  logic [MACRO_W-1:0] i_wr_data,
    input  logic               i_rd_en,
    input  logic [MACRO_A-1:0] i_rd_addr,
    output logic [MACRO_W-1:0] o_rd_data
);

  if (MACRO_D == 32) begin : g_32x46
    fakeregfile_32x46 u_ram (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in ({MACRO_W{1'b1}})
    );
  end else if (MACRO_D == 64) begin : g_64x64
    fakeregfile_64x64 u_ram (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in ({MACRO_W{1'b1}})
    );
  end else if (MACRO_D == 128 && MACRO_W == 64) begin : g_128x64
    fakeregfile_128x64 u_ram (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in ({MACRO_W{1'b1}})
    );
  end else begin : g_unsupported
    $error("no register-file macro of %0d words of %0d bits", MACRO_D, MACRO_W);
  end

endmodule
