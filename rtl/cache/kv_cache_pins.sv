// Pin record of one bank: for every way, the lookahead slots of the blocks that hold its line.
module kv_cache_pins
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // classification read, the set one-hot
    input  logic     [SETS_PER_BANK-1:0] i_s1_select,
    output holders_t                     o_s1_holders,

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

  holders_t               holders_r[SETS_PER_BANK];
  logic                   clear_n_r;
  logic                   err_valid_r;
  logic     [SET_W-1:0] err_set_r;
  logic     [WAY_W-1:0] err_way_r;

  // An error fill clears its way a cycle late, because the fill's set and way
  // come from the MSHR read and fan out to every set. The clear goes before an
  // update of that cycle, so the masks end as if the clear had come with the fill.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= i_err_valid;
    end
    err_set_r <= i_err_set;
    err_way_r <= i_err_way;
  end

  // A slot retired in this cycle is left out of the read, so a decision never sees a holder
  // older than the retirement count it is judged by.
  always_comb begin
    holders_t read;
    read = '0;
    for (int s = 0; s < SETS_PER_BANK; s++) begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        read[w] = read[w] | (holders_r[s][w] & {LOOKAHEAD{i_s1_select[s]}});
      end
    end
    for (int w = 0; w < CACHE_WAYS; w++) begin
      o_s1_holders[w] = read[w] & ~i_retire_clear[w];
    end
  end

  // The holders are cleared from a registered copy of the reset, because the
  // reset port arrives late in the cycle and fans out to every holder bit. They
  // are cleared one cycle after each reset cycle, when no update can arrive.
  always_ff @(posedge i_clk) begin
    clear_n_r <= i_rst_n;
  end

  // A miss replaces the holders of its way, so a takeover leaves only the taker. A retirement
  // clears its slot in every set of the owner's ways in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!clear_n_r) begin
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        holders_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          logic [LOOKAHEAD-1:0] next;
          next = holders_r[s][w] & ~i_retire_clear[w];
          if (err_valid_r && (err_set_r == SET_W'(s)) && (err_way_r == WAY_W'(w))) begin
            next = '0;
          end
          if (i_upd_valid && (i_upd_set == SET_W'(s)) && (i_upd_way == WAY_W'(w))) begin
            next = i_upd_alloc ? i_upd_slot : (next | i_upd_slot);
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
  a_no_update_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !clear_n_r |-> !i_upd_valid && !err_valid_r);
  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> $onehot(i_upd_slot));
  a_one_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_s1_select));
`endif

endmodule
