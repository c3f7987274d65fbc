// Vertex ring of four rows per stream with two read ports.
module kv_mesh_ring
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_wr_valid,
    // The ring keeps the vertex alone, not the frame and horizon fields.
    // verilator lint_off UNUSEDSIGNAL
    input  mesh_wr_t                   i_wr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [RING_ADDR_W-1:0] i_wr_addr,                // registered by the engine
    input  logic                       i_rda_valid,
    input  logic     [   STREAM_W-1:0] i_rda_stream,
    input  logic     [     VCOL_W-1:0] i_rda_col,
    output vertex_t                    o_rda_data  [MESH_RING],
    input  logic                       i_rdb_valid,
    input  logic     [   STREAM_W-1:0] i_rdb_stream,
    input  logic     [     VCOL_W-1:0] i_rdb_col,
    output vertex_t                    o_rdb_data  [MESH_RING]
);

  localparam int PORTS = 2;
  localparam int RING_SLOT_W = $clog2(MESH_RING);

  function automatic logic [RING_ADDR_W-1:0] ring_addr(input logic [STREAM_W-1:0] stream,
                                                       input logic [VCOL_W-1:0] col);
    return RING_ADDR_W'(stream) * RING_ADDR_W'(NUM_COLS) + RING_ADDR_W'(col);
  endfunction

  // READ REQUESTS
  logic                   rd_valid_r[PORTS];
  logic [RING_ADDR_W-1:0] rd_addr_r [PORTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r[0] <= 1'b0;
      rd_valid_r[1] <= 1'b0;
    end else begin
      rd_valid_r[0] <= i_rda_valid;
      rd_valid_r[1] <= i_rdb_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_r[0] <= ring_addr(i_rda_stream, i_rda_col);
    rd_addr_r[1] <= ring_addr(i_rdb_stream, i_rdb_col);
  end

  // WRITE
  // The engine computes the write address a cycle ahead, because the address
  // fans out to every slot RAM.
  logic [RING_SLOT_W-1:0] wr_slot;

  assign wr_slot = i_wr.vrow[RING_SLOT_W-1:0];

  // SLOT RAMS
  // Each slot is written alone and read by both ports in the same cycle, so
  // every slot has one RAM per read port.
  vertex_t rd_data[PORTS][MESH_RING];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    for (genvar s = 0; s < MESH_RING; s++) begin : g_slot
      kv_ram_1r1w #(
          .WIDTH(VERTEX_W),
          .DEPTH(RING_DEPTH)
      ) u_slot (
          .i_clk    (i_clk),
          .i_wr_en  (i_wr_valid && (wr_slot == RING_SLOT_W'(s))),
          .i_wr_addr(i_wr_addr),
          .i_wr_data(i_wr.vtx),
          .i_rd_en  (rd_valid_r[p]),
          .i_rd_addr(rd_addr_r[p]),
          .o_rd_data(rd_data[p][s])
      );
    end
  end

  always_comb begin
    for (int s = 0; s < MESH_RING; s++) begin
      o_rda_data[s] = rd_data[0][s];
      o_rdb_data[s] = rd_data[1][s];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> (i_wr.vcol < VCOL_W'(NUM_COLS)));
  a_write_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> (i_wr_addr == ring_addr(
      i_wr.stream, i_wr.vcol
  )));
  a_read_col_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rda_valid |-> (i_rda_col < VCOL_W'(NUM_COLS)));
  a_read_col_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rdb_valid |-> (i_rdb_col < VCOL_W'(NUM_COLS)));
`endif

endmodule
