// Per-stream mesh cell sizes and their rounded reciprocals, kept current with the active bank.
module kv_cell_const
  import kv_pkg::*;
  import kv_plan_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  stream_cfg_t i_stream_cfg[NUM_STREAMS],
    output cell_const_t o_const     [NUM_STREAMS],
    output logic        o_valid     [NUM_STREAMS]
);

  localparam int NUM_ITEMS = 2 * NUM_STREAMS;  // x and y of every stream
  localparam int ITEM_W = $clog2(NUM_ITEMS);
  localparam int STEP_W = $clog2(DIV_STEPS + 1);
  localparam int NUM_W = DIV_STEPS;

  // CELL SIZES
  // The sizes are registered before the compare, so the constants read as
  // current for one cycle after a bank switch. A bank switches only at a frame
  // start, long before a block of the new frame can arrive.
  logic [CELL_W-1:0] size_now[NUM_ITEMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_ITEMS; k++) begin
        size_now[k] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        size_now[2*n]   <= cell_width(i_stream_cfg[n].out_w);
        size_now[2*n+1] <= cell_height(i_stream_cfg[n].out_h);
      end
    end
  end

  // RESULTS
  logic [ CELL_W-1:0] size_r [NUM_ITEMS];
  logic [RECIP_W-1:0] recip_r[NUM_ITEMS];
  logic               done_r [NUM_ITEMS];
  logic               current[NUM_ITEMS];

  for (genvar k = 0; k < NUM_ITEMS; k++) begin : g_current
    assign current[k] = done_r[k] && (size_r[k] == size_now[k]);
  end

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_out
    assign o_const[n].cell_w  = size_r[2*n];
    assign o_const[n].cell_h  = size_r[2*n+1];
    assign o_const[n].recip_x = recip_r[2*n];
    assign o_const[n].recip_y = recip_r[2*n+1];
    assign o_valid[n]         = current[2*n] && current[2*n+1];
  end

  // DIVIDER
  // Restoring division of 2^20 + floor(size / 2) by size, one quotient bit per cycle.
  typedef enum logic [0:0] {
    DIV_IDLE = 1'b0,
    DIV_RUN  = 1'b1
  } div_state_e;

  div_state_e               state_r;
  logic       [ ITEM_W-1:0] item_r;
  logic       [ STEP_W-1:0] step_r;
  logic       [ CELL_W-1:0] divisor_r;
  logic       [  NUM_W-1:0] numer_r;
  logic       [ CELL_W-1:0] rem_r;
  logic       [RECIP_W-2:0] quot_r;
  logic       [   CELL_W:0] rem_shift;
  logic                     rem_ge;
  logic       [ CELL_W-1:0] rem_nxt;

  // The remainder stays below the divisor, so it fits the divisor's width.
  assign rem_shift = {rem_r, numer_r[NUM_W-1]};
  assign rem_ge    = rem_shift >= {1'b0, divisor_r};
  assign rem_nxt   = rem_ge ? CELL_W'(rem_shift - {1'b0, divisor_r}) : CELL_W'(rem_shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= DIV_IDLE;
      item_r    <= '0;
      step_r    <= '0;
      divisor_r <= '0;
      numer_r   <= '0;
      rem_r     <= '0;
      quot_r    <= '0;
      for (int k = 0; k < NUM_ITEMS; k++) begin
        size_r[k]  <= '0;
        recip_r[k] <= '0;
        done_r[k]  <= 1'b0;
      end
    end else begin
      case (state_r)
        DIV_IDLE: begin
          item_r <= item_r + 1'b1;
          if (!current[item_r] && (size_now[item_r] != '0)) begin
            state_r        <= DIV_RUN;
            step_r         <= '0;
            divisor_r      <= size_now[item_r];
            numer_r        <= NUM_W'(1 << 20) + NUM_W'(size_now[item_r] >> 1);
            rem_r          <= '0;
            quot_r         <= '0;
            size_r[item_r] <= size_now[item_r];
            done_r[item_r] <= 1'b0;
            item_r         <= item_r;
          end
        end
        default: begin
          rem_r   <= rem_nxt;
          quot_r  <= {quot_r[RECIP_W-3:0], rem_ge};
          numer_r <= numer_r << 1;
          step_r  <= step_r + 1'b1;
          if (step_r == STEP_W'(DIV_STEPS - 1)) begin
            state_r         <= DIV_IDLE;
            recip_r[item_r] <= {quot_r, rem_ge};
            done_r[item_r]  <= 1'b1;
            item_r          <= item_r + 1'b1;
          end
        end
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_divisor_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == DIV_RUN |-> divisor_r != '0);
`endif

endmodule
