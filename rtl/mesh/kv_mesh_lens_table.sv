// Lens offset table banks with the cell read of the engine and the word read of the check.
module kv_mesh_lens_table
  import kv_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_wr_valid,
    input  lens_wr_t                     i_wr,
    input  logic                         i_cell_valid,
    input  logic       [   SOURCE_W-1:0] i_cell_source,
    input  logic       [LENS_BANK_W-1:0] i_cell_bank,
    input  logic       [            4:0] i_cell_a,       // grid cell across, 0..31
    input  logic       [            3:0] i_cell_b,       // grid cell down, 0..15
    output lens_word_t                   o_cell_p00,
    output lens_word_t                   o_cell_p10,
    output lens_word_t                   o_cell_p01,
    output lens_word_t                   o_cell_p11,
    input  logic                         i_chk_valid,
    input  lens_rd_t                     i_chk,
    output lens_word_t                   o_chk_data
);

  // Each bank is split into four RAMs by the parity of the grid column and row,
  // so the four corners of a cell are read in one cycle. A bank is one RAM set
  // of its own, and the shadow bank that firmware writes is never read, so the
  // single-port RAMs see no conflict. The check reads a whole-table copy.
  localparam int NUM_SLOTS = NUM_SOURCES * LENS_BANKS;
  localparam int TABLE_SLOT_W = $clog2(NUM_SLOTS);
  localparam int ROW_STRIDE = (LENS_GRID_X + 1) / 2;  // 17 words of a class row

  // Words of a parity class, k[0] the column parity and k[1] the row parity.
  function automatic int class_depth(input int k);
    int last_column;
    int last_row;
    last_column = (LENS_GRID_X - 1 - k % 2) / 2;
    last_row    = (LENS_GRID_Y - 1 - k / 2) / 2;
    return ROW_STRIDE * last_row + last_column + 1;
  endfunction

  localparam int CLASS_ADDR_W = $clog2(class_depth(0));

  function automatic logic [TABLE_SLOT_W-1:0] slot_of(input logic [SOURCE_W-1:0] source,
                                                      input logic [LENS_BANK_W-1:0] bank);
    return TABLE_SLOT_W'(source) * TABLE_SLOT_W'(LENS_BANKS) + TABLE_SLOT_W'(bank);
  endfunction

  function automatic logic [CLASS_ADDR_W-1:0] class_addr(input logic [5:0] column,
                                                         input logic [4:0] row);
    return CLASS_ADDR_W'(row >> 1) * CLASS_ADDR_W'(ROW_STRIDE) + CLASS_ADDR_W'(column >> 1);
  endfunction

  // WRITE
  // The grid row of a word is index / 33, taken as (index * 1986) >> 16, which
  // is exact for every index of the table.
  logic                          wr_valid_r;
  logic       [TABLE_SLOT_W-1:0] wr_slot_r;
  logic       [LENS_INDEX_W-1:0] wr_index_r;
  logic       [             5:0] wr_column_r;
  logic       [             4:0] wr_row_r;
  lens_word_t                    wr_data_r;
  logic       [             4:0] row_nxt;

  assign row_nxt = 5'((21'(i_wr.index) * 21'd1986) >> 16);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_slot_r   <= slot_of(i_wr.source, i_wr.bank);
    wr_index_r  <= i_wr.index;
    wr_row_r    <= row_nxt;
    wr_column_r <= 6'(i_wr.index - LENS_INDEX_W'(row_nxt) * LENS_INDEX_W'(LENS_GRID_X));
    wr_data_r   <= i_wr.data;
  end

  // CELL READ
  // The corner of each parity class is the cell's own column or row when the
  // parities agree and the next one otherwise.
  logic                    cell_valid_r;
  logic [TABLE_SLOT_W-1:0] cell_slot_r;
  logic [TABLE_SLOT_W-1:0] cell_slot_rr;
  logic [CLASS_ADDR_W-1:0] cell_addr_r   [4];
  logic                    cell_odd_a_r;
  logic                    cell_odd_b_r;
  logic                    cell_odd_a_rr;
  logic                    cell_odd_b_rr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_valid_r <= 1'b0;
    end else begin
      cell_valid_r <= i_cell_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      logic [5:0] column;
      logic [4:0] row;
      column = (i_cell_a[0] == k[0]) ? 6'(i_cell_a) : 6'(i_cell_a) + 1'b1;
      row    = (i_cell_b[0] == k[1]) ? 5'(i_cell_b) : 5'(i_cell_b) + 1'b1;
      cell_addr_r[k] <= class_addr(column, row);
    end
    cell_slot_r   <= slot_of(i_cell_source, i_cell_bank);
    cell_odd_a_r  <= i_cell_a[0];
    cell_odd_b_r  <= i_cell_b[0];
    cell_slot_rr  <= cell_slot_r;
    cell_odd_a_rr <= cell_odd_a_r;
    cell_odd_b_rr <= cell_odd_b_r;
  end

  // CHECK READ
  logic                    chk_valid_r;
  logic [TABLE_SLOT_W-1:0] chk_slot_r;
  logic [TABLE_SLOT_W-1:0] chk_slot_rr;
  logic [LENS_INDEX_W-1:0] chk_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
    end else begin
      chk_valid_r <= i_chk_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    chk_slot_r  <= slot_of(i_chk.source, i_chk.bank);
    chk_index_r <= i_chk.index;
    chk_slot_rr <= chk_slot_r;
  end

  // BANKS
  // The read muxes span every slot number, so no read passes their end. Slots
  // past the last bank hold no RAM and read as zero.
  localparam int SLOT_SPAN = 2 ** TABLE_SLOT_W;

  lens_word_t class_rdata[SLOT_SPAN] [4];
  lens_word_t chk_rdata  [SLOT_SPAN];

  for (genvar t = NUM_SLOTS; t < SLOT_SPAN; t++) begin : g_no_slot
    assign class_rdata[t] = '{default: '0};
    assign chk_rdata[t]   = '0;
  end

  for (genvar t = 0; t < NUM_SLOTS; t++) begin : g_slot
    logic wr_here;
    logic cell_here;
    logic chk_here;

    assign wr_here   = wr_valid_r && (wr_slot_r == TABLE_SLOT_W'(t));
    assign cell_here = cell_valid_r && (cell_slot_r == TABLE_SLOT_W'(t));
    assign chk_here  = chk_valid_r && (chk_slot_r == TABLE_SLOT_W'(t));

    for (genvar k = 0; k < 4; k++) begin : g_class
      localparam int DEPTH = class_depth(k);
      localparam int RAM_ADDR_W = $clog2(DEPTH);
      logic wr_class;

      assign wr_class = wr_here && (wr_column_r[0] == k[0]) && (wr_row_r[0] == k[1]);

      kv_ram_sp #(
          .WIDTH($bits(lens_word_t)),
          .DEPTH(DEPTH)
      ) u_ram (
          .i_clk(i_clk),
          .i_en(wr_class || cell_here),
          .i_we(wr_class),
          .i_addr(wr_class ? RAM_ADDR_W'(class_addr(
              wr_column_r, wr_row_r
          )) : RAM_ADDR_W'(cell_addr_r[k])),
          .i_wdata(wr_data_r),
          .o_rdata(class_rdata[t][k])
      );
    end

    kv_ram_sp #(
        .WIDTH($bits(lens_word_t)),
        .DEPTH(LENS_WORDS)
    ) u_check_ram (
        .i_clk  (i_clk),
        .i_en   (wr_here || chk_here),
        .i_we   (wr_here),
        .i_addr (wr_here ? wr_index_r : chk_index_r),
        .i_wdata(wr_data_r),
        .o_rdata(chk_rdata[t])
    );
  end

  // READ SELECT
  lens_word_t class_word[4];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      class_word[k] = class_rdata[cell_slot_rr][k];
    end
    o_cell_p00 = class_word[{cell_odd_b_rr, cell_odd_a_rr}];
    o_cell_p10 = class_word[{cell_odd_b_rr, !cell_odd_a_rr}];
    o_cell_p01 = class_word[{!cell_odd_b_rr, cell_odd_a_rr}];
    o_cell_p11 = class_word[{!cell_odd_b_rr, !cell_odd_a_rr}];
    o_chk_data = chk_rdata[chk_slot_rr];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (class_depth(
        0
    ) == 153 && class_depth(
        1
    ) == 152 && class_depth(
        2
    ) == 136 && class_depth(
        3
    ) == 135)
    else $fatal(1, "lens class depths do not fit the 33x17 grid");
  end

  // The shadow bank that firmware writes is never one that a frame reads.
  a_no_read_of_written_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid_r && cell_valid_r |-> (wr_slot_r != cell_slot_r));
  a_no_check_of_written_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid_r && chk_valid_r |-> (wr_slot_r != chk_slot_r));
  a_write_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> (int'(i_wr.index) < LENS_WORDS) && (int'(i_wr.bank) < LENS_BANKS));
  a_cell_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cell_valid |-> (int'(i_cell_a) < LENS_GRID_X - 1) && (int'(i_cell_b) < LENS_GRID_Y - 1)
                     && (int'(i_cell_bank) < LENS_BANKS));
`endif

endmodule
