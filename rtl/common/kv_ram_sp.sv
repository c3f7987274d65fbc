// Single-port RAM wrapper with one-cycle read latency.
module kv_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef KV_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // MACRO TILING
    localparam int MACRO_D = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 512) ? 256 : 2048;
    localparam int MACRO_W = (MACRO_D == 64) ? 256 :
                             (MACRO_D == 128) ? 64 :
                             (MACRO_D == 256) ? ((WIDTH >= 128) ? 256 : 32) : 39;
    localparam int MACRO_A = $clog2(MACRO_D);
    localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [        ROWS-1:0][COLS*MACRO_W-1:0] tile_rdata;
    logic [COLS*MACRO_W-1:0]                   wdata_wide;
    logic [       ROW_W-1:0]                   row_sel;

    assign wdata_wide = (COLS * MACRO_W)'(i_wdata);
    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_W'(i_addr >> MACRO_A);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        kv_macro_sp #(
            .MACRO_D(MACRO_D),
            .MACRO_W(MACRO_W)
        ) u_macro (
            .i_clk  (i_clk),
            .i_ce   (i_en && (row_sel == ROW_W'(r))),
            .i_we   (i_we),
            .i_addr (MACRO_A'(i_addr)),
            .i_wdata(wdata_wide[c*MACRO_W+:MACRO_W]),
            .o_rdata(tile_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    // ROW SELECT
    // Rows of tiles below a power of two are read through a guard.
    if (ROWS == 1) begin : g_one_tile
      assign o_rdata = WIDTH'(tile_rdata[0]);
    end else begin : g_tile_select
      logic [ROW_W-1:0] row_sel_r;

      always_ff @(posedge i_clk) begin
        if (i_en) begin
          row_sel_r <= row_sel;
        end
      end

      if (ROWS == (1 << ROW_W)) begin : g_full
        assign o_rdata = WIDTH'(tile_rdata[row_sel_r]);
      end else begin : g_guarded
        assign o_rdata = (row_sel_r < ROW_W'(ROWS)) ? WIDTH'(tile_rdata[row_sel_r]) : '0;
      end
    end

  end else begin : g_model
    // BEHAVIOURAL MODEL
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_word;

    // Below a power of two, addresses past the last word read zero, not an undefined word.
    if (DEPTH == (1 << ADDR_W)) begin : g_full
      assign rd_word = mem_r[i_addr];
    end else begin : g_guarded
      assign rd_word = (i_addr < ADDR_W'(DEPTH)) ? mem_r[i_addr] : '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= rd_word;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> (i_addr < ADDR_W'(DEPTH)));
  end
`endif

endmodule
