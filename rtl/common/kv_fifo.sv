// Flop-based synchronous FIFO with valid/ready on both sides.
module kv_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int READ_COPIES = 1,  // read pointer copies, each selecting a slice of the head
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_pop_valid,
    input  logic             i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data,
    output logic [CNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit FULL_RANGE = (1 << PTR_W) == DEPTH;  // every pointer value names an entry

  logic [WIDTH-1:0] mem_r    [DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic             push;
  logic             pop;

  assign o_push_ready = (count_r != CNT_W'(DEPTH));
  assign o_pop_valid  = (count_r != '0);
  assign o_count      = count_r;
  assign push         = i_push_valid && o_push_ready;
  assign pop          = o_pop_valid && i_pop_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // HEAD SELECT
  // A wide FIFO reads its head through several copies of the read pointer, so that no pointer
  // flop drives the whole width of the output. Below a power of two the read is guarded, so
  // that pointer values past the last entry read zero and not an undefined word.
  if (READ_COPIES == 1) begin : g_one_select
    if (FULL_RANGE) begin : g_full
      assign o_pop_data = mem_r[rd_ptr_r];
    end else begin : g_guarded
      assign o_pop_data = (rd_ptr_r < PTR_W'(DEPTH)) ? mem_r[rd_ptr_r] : '0;
    end
  end else begin : g_copied_select
    localparam int SLICE_W = (WIDTH + READ_COPIES - 1) / READ_COPIES;

    (* keep *) logic [PTR_W-1:0] rd_sel_r[READ_COPIES];

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < READ_COPIES; k++) begin
        if (!i_rst_n) begin
          rd_sel_r[k] <= '0;
        end else if (pop) begin
          rd_sel_r[k] <= next_ptr(rd_sel_r[k]);
        end
      end
    end

    always_comb begin
      for (int b = 0; b < WIDTH; b++) begin
        if (FULL_RANGE || (rd_sel_r[b/SLICE_W] < PTR_W'(DEPTH))) begin
          o_pop_data[b] = mem_r[rd_sel_r[b/SLICE_W]][b];
        end else begin
          o_pop_data[b] = 1'b0;
        end
      end
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if ((1 << CNT_W) > DEPTH + 1) begin : g_count_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  end
  if (READ_COPIES > 1) begin : g_copy_check
    for (genvar k = 0; k < READ_COPIES; k++) begin : g_copy
      a_select_copy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_copied_select.rd_sel_r[k] == rd_ptr_r);
    end
  end
  a_pop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && !i_pop_ready |=> o_pop_valid);
`endif

endmodule
