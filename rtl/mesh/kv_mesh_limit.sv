// Row limit of the rolling-shutter solve, from the column references to the stored vertex.
module kv_mesh_limit
  import kv_pkg::*;
  import kv_mesh_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic    [    SRC_X_W-1:0] i_width,
    input  logic    [    SRC_Y_W-1:0] i_height,
    input  logic    [RING_ADDR_W-1:0] i_addr_base,
    input  logic                      i_rd_en,
    input  logic    [      COL_W-1:0] i_rd_col,
    input  logic                      i_capture,
    input  logic                      i_issue,
    input  logic    [      COL_W-1:0] i_col,
    input  logic                      i_read_col,
    input  logic    [    COORD_W-1:0] i_x,
    input  logic    [    COORD_W-1:0] i_y,
    output logic                      o_store,
    output logic    [      COL_W-1:0] o_col,
    output logic    [RING_ADDR_W-1:0] o_addr,
    output vertex_t                   o_vtx
);

  // REFERENCES AND ALLOWANCES
  logic signed [DELTA_W-1:0] edge_x;
  logic signed [DELTA_W-1:0] edge_y;
  logic signed [DELTA_W-1:0] capture_x;
  logic signed [DELTA_W-1:0] capture_y;
  logic                      c1_capture_r;
  logic                      c1_read_col_r;
  logic        [  COL_W-1:0] c1_col_r;
  vertex_t                   c1_ref_r;
  vertex_t                   ref_rdata;
  vertex_t                   ref_r;  // reference of the column at the step
  logic signed [COORD_W-1:0] low_x_r;
  logic signed [COORD_W-1:0] high_x_r;
  logic signed [COORD_W-1:0] low_y_r;
  logic signed [COORD_W-1:0] high_y_r;
  logic signed [DELTA_W-1:0] left_neg_r;  // -left
  logic signed [DELTA_W-1:0] right_r;
  logic signed [DELTA_W-1:0] up_neg_r;  // -up
  logic signed [DELTA_W-1:0] down_r;

  // outer pixel edges, at -128 and 256 size - 128
  assign edge_x = DELTA_W'({i_width, 8'd0}) - DELTA_W'(128);
  assign edge_y = DELTA_W'({i_height, 8'd0}) - DELTA_W'(128);
  assign capture_x = DELTA_W'($signed(i_x));
  assign capture_y = DELTA_W'($signed(i_y));

  function automatic logic signed [DELTA_W-1:0] clamp_delta(input logic signed [DELTA_W-1:0] value,
                                                            input logic signed [DELTA_W-1:0] low,
                                                            input logic signed [DELTA_W-1:0] high);
    if (value < low) begin
      return low;
    end else if (value > high) begin
      return high;
    end
    return value;
  endfunction

  // reference, estimate 0 clamped into the source
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_capture_r <= 1'b0;
    end else begin
      c1_capture_r <= i_capture;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_read_col_r <= i_read_col;
    c1_col_r      <= i_col;
    c1_ref_r.x    <= COORD_W'(clamp_delta(capture_x, -DELTA_W'(128), edge_x));
    c1_ref_r.y    <= COORD_W'(clamp_delta(capture_y, -DELTA_W'(128), edge_y));
  end

  kv_ram_1r1w #(
      .WIDTH(VERTEX_W),
      .DEPTH(NUM_COLS)
  ) u_reference (
      .i_clk    (i_clk),
      .i_wr_en  (c1_capture_r),
      .i_wr_addr(c1_col_r),
      .i_wr_data(c1_ref_r),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_col),
      .o_rd_data(ref_rdata)
  );

  // The read is made at issue, so the word is held one cycle to meet the step.
  always_ff @(posedge i_clk) begin
    ref_r <= ref_rdata;
  end

  // extremes over the columns that pixels read, of which column 0 is the first
  always_ff @(posedge i_clk) begin
    if (c1_capture_r && c1_read_col_r) begin
      if ((c1_col_r == '0) || ($signed(c1_ref_r.x) < low_x_r)) begin
        low_x_r <= c1_ref_r.x;
      end
      if ((c1_col_r == '0) || ($signed(c1_ref_r.x) > high_x_r)) begin
        high_x_r <= c1_ref_r.x;
      end
      if ((c1_col_r == '0) || ($signed(c1_ref_r.y) < low_y_r)) begin
        low_y_r <= c1_ref_r.y;
      end
      if ((c1_col_r == '0) || ($signed(c1_ref_r.y) > high_y_r)) begin
        high_y_r <= c1_ref_r.y;
      end
    end
  end

  // The extremes are complete long before the limit step, so the allowances follow
  // them without an enable. The references lie inside the source, so no allowance is
  // negative.
  always_ff @(posedge i_clk) begin
    left_neg_r <= -(DELTA_W'(low_x_r) + DELTA_W'(128));
    right_r    <= edge_x - DELTA_W'(high_x_r);
    up_neg_r   <= -(DELTA_W'(low_y_r) + DELTA_W'(128));
    down_r     <= edge_y - DELTA_W'(high_y_r);
  end

  // SHIFT FROM THE REFERENCE
  logic                      l1_valid_r;
  logic                      l1_read_col_r;
  logic        [  COL_W-1:0] l1_col_r;
  vertex_t                   l1_ref_r;
  logic signed [DELTA_W-1:0] l1_shift_x_r;
  logic signed [DELTA_W-1:0] l1_shift_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r <= 1'b0;
    end else begin
      l1_valid_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    l1_col_r      <= i_col;
    l1_read_col_r <= i_read_col;
    l1_ref_r      <= ref_r;
    l1_shift_x_r  <= DELTA_W'($signed(i_x)) - DELTA_W'($signed(ref_r.x));
    l1_shift_y_r  <= DELTA_W'($signed(i_y)) - DELTA_W'($signed(ref_r.y));
  end

  // SHIFT HELD TO THE ALLOWANCES
  logic                      l2_valid_r;
  logic                      l2_read_col_r;
  logic        [  COL_W-1:0] l2_col_r;
  vertex_t                   l2_ref_r;
  logic signed [DELTA_W-1:0] l2_shift_x_r;
  logic signed [DELTA_W-1:0] l2_shift_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l2_valid_r <= 1'b0;
    end else begin
      l2_valid_r <= l1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    l2_col_r <= l1_col_r;
    l2_read_col_r <= l1_read_col_r;
    l2_ref_r <= l1_ref_r;
    l2_shift_x_r <= clamp_delta(l1_shift_x_r, left_neg_r, right_r);
    l2_shift_y_r <= clamp_delta(l1_shift_y_r, up_neg_r, down_r);
  end

  // STORED VERTEX
  // The held vertex lies between the reference and estimate 2 or inside the source edges,
  // so it fits the coordinate format.
  logic                      limit_store_r;
  logic                      limit_read_col_r;
  logic    [      COL_W-1:0] limit_col_r;
  logic    [RING_ADDR_W-1:0] limit_addr_r;
  vertex_t                   limit_vtx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_store_r <= 1'b0;
    end else begin
      limit_store_r <= l2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    limit_col_r <= l2_col_r;
    limit_read_col_r <= l2_read_col_r;
    limit_addr_r <= i_addr_base + RING_ADDR_W'(l2_col_r);
    limit_vtx_r.x <= COORD_W'(DELTA_W'($signed(l2_ref_r.x)) + l2_shift_x_r);
    limit_vtx_r.y <= COORD_W'(DELTA_W'($signed(l2_ref_r.y)) + l2_shift_y_r);
  end

  assign o_store = limit_store_r;
  assign o_col   = limit_col_r;
  assign o_addr  = limit_addr_r;
  assign o_vtx   = limit_vtx_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_limit_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> ##(LIMIT_LAT-2) limit_store_r);

  // Every vertex of a column that pixels read is stored inside the source edges.
  logic signed [DELTA_W-1:0] limit_x;
  logic signed [DELTA_W-1:0] limit_y;

  assign limit_x = DELTA_W'($signed(limit_vtx_r.x));
  assign limit_y = DELTA_W'($signed(limit_vtx_r.y));

  a_limit_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    limit_store_r && limit_read_col_r |-> (limit_x >= -DELTA_W'(128)) && (limit_x <= edge_x)
    && (limit_y >= -DELTA_W'(128)) && (limit_y <= edge_y));
  a_allowances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> (left_neg_r <= 0) && (right_r >= 0) && (up_neg_r <= 0) && (down_r >= 0));
`endif

endmodule
