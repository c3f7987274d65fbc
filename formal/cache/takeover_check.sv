// Environment of the prefetch classification for the proof of the takeover and overflow rules.
module takeover_check (
    input logic                                                i_clk,
    input logic [kv_pkg::CACHE_WAYS-1:0]                       i_mask,
    input logic [kv_pkg::CACHE_WAYS-1:0]                       i_match,
    input logic [kv_pkg::CACHE_WAYS-1:0]                       i_valid,
    input logic [kv_pkg::CACHE_WAYS-1:0]                       i_pending,
    input logic [kv_pkg::CACHE_WAYS-1:0][kv_pkg::LOOKAHEAD-1:0] i_holders,
    input logic [    kv_pkg::SEQ_W-1:0]                        i_retired,
    input logic [    kv_pkg::SEQ_W-1:0]                        i_seq,
    input logic                                                i_oldest,
    input logic [ kv_cache_pkg::F_W-1:0]                       i_footprint
);

  import kv_pkg::*;
  import kv_cache_pkg::*;

  pf_class_t cls;

  kv_cache_policy u_policy (
      .i_mask     (i_mask),
      .i_match    (i_match),
      .i_valid    (i_valid),
      .i_pending  (i_pending),
      .i_holders  (i_holders),
      .i_retired  (i_retired),
      .i_seq      (i_seq),
      .i_oldest   (i_oldest),
      .i_footprint(i_footprint),
      .o_class    (cls)
  );

  // Slots of the blocks from the oldest unretired one to the lookup's own,
  // written apart from the unit's rule.
  logic [LOOKAHEAD-1:0] guarded;
  logic [    SEQ_W-1:0] span;

  always_comb begin
    span = i_seq - i_retired;
    for (int k = 0; k < LOOKAHEAD; k++) begin
      logic [SEQ_W-1:0] age;
      age = SEQ_W'(k) - SEQ_W'(i_retired[SLOT_W-1:0]);
      guarded[k] = (age % LOOKAHEAD) <= span;
    end
  end

  // ENVIRONMENT
  // The lookup's block is live (at most 15 after the oldest unretired one),
  // a tag matches at most one way of the stream, and a pending way is valid.
  always_comb begin
    assume (span < SEQ_W'(LOOKAHEAD));
    assume ((i_match & (i_match - 1'b1)) == '0);
    assume ((i_match & ~i_mask) == '0);
    assume ((i_pending & ~i_valid) == '0);
  end

  // PROPERTIES
  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      // a takeover only by the oldest walk, of a way that is not pending,
      // held, and held by no block at or before the taker
      if (cls.take[w]) begin
        assert (i_oldest && i_mask[w] && !i_pending[w]);
        assert (i_holders[w] != '0);
        assert ((i_holders[w] & guarded) == '0);
      end
      // a free way is held by nobody
      if (cls.cand[w]) begin
        assert (i_mask[w] && !i_pending[w] && (i_holders[w] == '0));
      end
      // the overflow answer only when every way is held by the block itself
      if (cls.stuck && i_mask[w]) begin
        assert (!i_pending[w] && i_holders[w][i_seq[SLOT_W-1:0]]);
      end
    end
    // Once every older block has retired and no fill is outstanding, the
    // oldest walk's miss finds a free way, a way to take over, or the overflow.
    if (i_oldest && (i_seq == i_retired) && (i_match == '0) && ((i_mask & i_pending) == '0)
        && (i_mask != '0)) begin
      assert ((cls.cand != '0) || (cls.take != '0) || cls.stuck);
    end
    // a younger lookup neither takes over nor overflows
    if (!i_oldest) begin
      assert ((cls.take == '0) && !cls.stuck);
    end
  end

  // COVER
  always_ff @(posedge i_clk) begin
    cover (cls.take != '0 && (cls.take & (cls.take - 1'b1)) != '0);
    cover (cls.stuck);
  end

endmodule
