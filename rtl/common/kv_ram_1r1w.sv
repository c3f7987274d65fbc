// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
module kv_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef KV_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // MACRO TILING
    localparam int MACRO_D = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int MACRO_W = (MACRO_D == 32) ? 46 : 64;
    localparam int MACRO_A = $clog2(MACRO_D);
    localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [        ROWS-1:0][COLS*MACRO_W-1:0] tile_rdata;
    logic [COLS*MACRO_W-1:0]                   wdata_wide;
    logic [       ROW_W-1:0]                   wr_row;
    logic [       ROW_W-1:0]                   rd_row;

    assign wdata_wide = (COLS * MACRO_W)'(i_wr_data);
    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(i_wr_addr >> MACRO_A);
      assign rd_row = ROW_W'(i_rd_addr >> MACRO_A);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        kv_macro_1r1w #(
            .MACRO_D(MACRO_D),
            .MACRO_W(MACRO_W)
        ) u_macro (
            .i_clk    (i_clk),
            .i_wr_en  (i_wr_en && (wr_row == ROW_W'(r))),
            .i_wr_addr(MACRO_A'(i_wr_addr)),
            .i_wr_data(wdata_wide[c*MACRO_W+:MACRO_W]),
            .i_rd_en  (i_rd_en && (rd_row == ROW_W'(r))),
            .i_rd_addr(MACRO_A'(i_rd_addr)),
            .o_rd_data(tile_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    // ROW SELECT
    // Rows of tiles below a power of two are read through a guard.
    if (ROWS == 1) begin : g_one_tile
      assign o_rd_data = WIDTH'(tile_rdata[0]);
    end else begin : g_tile_select
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      if (ROWS == (1 << ROW_W)) begin : g_full
        assign o_rd_data = WIDTH'(tile_rdata[rd_row_r]);
      end else begin : g_guarded
        assign o_rd_data = (rd_row_r < ROW_W'(ROWS)) ? WIDTH'(tile_rdata[rd_row_r]) : '0;
      end
    end

  end else begin : g_model
    // BEHAVIOURAL MODEL
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_word;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // Below a power of two, addresses past the last word read zero, not an undefined word.
    if (DEPTH == (1 << ADDR_W)) begin : g_full
      assign rd_word = mem_r[i_rd_addr];
    end else begin : g_guarded
      assign rd_word = (i_rd_addr < ADDR_W'(DEPTH)) ? mem_r[i_rd_addr] : '0;
    end

    // A read of the address being written returns the old word.
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= rd_word;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    a_wr_range :
    assert property (@(posedge i_clk) i_wr_en |-> (i_wr_addr < ADDR_W'(DEPTH)));
    a_rd_range :
    assert property (@(posedge i_clk) i_rd_en |-> (i_rd_addr < ADDR_W'(DEPTH)));
  end
`endif

endmodule
