// Prefetch classification of one set: hit, free ways and the ways the oldest walk may take over.
module kv_cache_policy
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input  logic      [CACHE_WAYS-1:0] i_mask,
    input  logic      [CACHE_WAYS-1:0] i_match,
    input  logic      [CACHE_WAYS-1:0] i_valid,
    input  logic      [CACHE_WAYS-1:0] i_pending,
    input  holders_t                   i_holders,
    input  logic      [     SEQ_W-1:0] i_retired,
    input  logic      [     SEQ_W-1:0] i_seq,
    input  logic                       i_oldest,
    input  logic      [       F_W-1:0] i_footprint,
    output pf_class_t                  o_class
);

  logic [CACHE_WAYS-1:0]             held;
  logic [CACHE_WAYS-1:0]             own;
  logic [CACHE_WAYS-1:0]             guarded;
  logic [ LOOKAHEAD-1:0]             at_or_before;  // slots of blocks r .. seq
  logic [CACHE_WAYS-1:0][SLOT_W-1:0] oldest_age;
  logic [    SLOT_W-1:0]             seq_slot;
  logic [    SLOT_W-1:0]             seq_span;

  assign seq_slot = i_seq[SLOT_W-1:0];
  assign seq_span = SLOT_W'(i_seq - i_retired);

  // PROTECTED SLOTS
  always_comb begin
    for (int k = 0; k < LOOKAHEAD; k++) begin
      at_or_before[k] = (SLOT_W'(SLOT_W'(k) - i_retired[SLOT_W-1:0]) <= seq_span);
    end
  end

  // HOLDERS BY WAY
  // The age of a way is that of its oldest holder, counted from the oldest unretired block.
  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      held[w]       = i_mask[w] && (i_holders[w] != '0);
      own[w]        = held[w] && i_holders[w][seq_slot];
      guarded[w]    = (i_holders[w] & at_or_before) != '0;
      oldest_age[w] = '1;
      for (int j = LOOKAHEAD - 1; j >= 0; j--) begin
        if (i_holders[w][SLOT_W'(i_retired[SLOT_W-1:0]+SLOT_W'(j))]) begin
          oldest_age[w] = SLOT_W'(j);
        end
      end
    end
  end

  // TAKEOVER PICK
  // Among the ways the oldest walk may take, the one whose oldest holder is
  // the youngest goes, the lowest way on a tie, so the blocks nearest execution
  // keep their lines. Each way is compared with every other at once.
  logic [CACHE_WAYS-1:0] take;
  logic [CACHE_WAYS-1:0] best;

  assign take = i_oldest ? (held & ~i_pending & ~guarded) : '0;

  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      best[w] = take[w];
      for (int v = 0; v < CACHE_WAYS; v++) begin
        if ((v != w) && take[v]
            && ((oldest_age[v] > oldest_age[w]) || ((oldest_age[v] == oldest_age[w]) && (v < w)))) begin
          best[w] = 1'b0;
        end
      end
    end
  end

  // CLASSES
  always_comb begin
    o_class.found = |i_match;
    o_class.hit_way = first_way(i_match);
    o_class.cand = i_mask & ~i_pending & ~held;
    o_class.empty = i_mask & ~i_pending & ~held & ~i_valid;
    o_class.take = take;
    o_class.take_way = '0;
    o_class.take_holders = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (best[w]) begin
        o_class.take_way     = o_class.take_way | WAY_W'(w);
        o_class.take_holders = o_class.take_holders | i_holders[w];
      end
    end

    // FOOTPRINT OVERFLOW
    // The oldest unretired block finds no free way and none to take, with no
    // fill outstanding, so every way holds a line that it holds itself.
    // Pending ways are left to their fills, so a read error reports first.
    o_class.stuck = i_oldest && (i_seq == i_retired) && !(|i_match)
        && ((i_mask & i_pending) == '0) && ((i_mask & ~i_pending & ~held) == '0)
        && ((held & ~guarded) == '0);

    o_class.over_footprint = !(|i_match) && (count_ways(own) >= WAY_CNT_W'(i_footprint));
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Exactly one way is picked when any may be taken, and it is one of them.
  always_comb begin
    if (!$isunknown(take) && !$isunknown(best)) begin
      a_one_pick : assert ((take == '0) ? (best == '0) : $onehot(best));
      a_pick_open : assert ((best & ~take) == '0);
    end
  end
`endif

endmodule
