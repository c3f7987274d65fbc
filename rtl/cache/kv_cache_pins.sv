// Pin record of one bank: for every way, the lookahead slots of the blocks that hold its line.
module kv_cache_pins
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // classification read
    input  logic     [SET_W-1:0] i_s1_set,
    output holders_t             o_s1_holders,

    // update of a prefetch decision
    input logic                 i_upd_valid,
    input logic [    SET_W-1:0] i_upd_set,
    input logic [    WAY_W-1:0] i_upd_way,
    input logic                 i_upd_alloc,
    input logic [LOOKAHEAD-1:0] i_upd_slot,

    // error fill
    input logic             i_err_valid,
    input logic [SET_W-1:0] i_err_set,
    input logic [WAY_W-1:0] i_err_way,

    // invalidation and retirement
    input logic     [CACHE_WAYS-1:0] i_inv_ways,
    input holders_t                  i_retire_clear  // slots retired in this cycle, by way
);

  holders_t holders_r[SETS_PER_BANK];

  // A slot retired in this cycle is left out of the read, so a decision never
  // sees a holder older than the retirement count it is judged by.
  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      o_s1_holders[w] = holders_r[i_s1_set][w] & ~i_retire_clear[w];
    end
  end

  // A miss replaces the holders of its way, so a takeover leaves only the taker. A retirement
  // clears its slot in every set of the owner's ways in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        holders_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          logic [LOOKAHEAD-1:0] next;
          next = holders_r[s][w] & ~i_retire_clear[w];
          if (i_upd_valid && (i_upd_set == SET_W'(s)) && (i_upd_way == WAY_W'(w))) begin
            next = i_upd_alloc ? i_upd_slot : (next | i_upd_slot);
          end
          if (i_err_valid && (i_err_set == SET_W'(s)) && (i_err_way == WAY_W'(w))) begin
            next = '0;
          end
          if (i_inv_ways[w]) begin
            next = '0;
          end
          holders_r[s][w] <= next;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> $onehot(i_upd_slot));
`endif

endmodule
