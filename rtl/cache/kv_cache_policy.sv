// Prefetch classification of one set: hit, pin classes and victim candidates under the pin rules.
module kv_cache_policy
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input  logic      [CACHE_WAYS-1:0]            i_mask,
    input  logic      [CACHE_WAYS-1:0]            i_match,
    input  logic      [CACHE_WAYS-1:0]            i_valid,
    input  logic      [CACHE_WAYS-1:0]            i_pending,
    input  logic      [CACHE_WAYS-1:0]            i_pin,
    input  logic      [CACHE_WAYS-1:0][SEQ_W-1:0] i_pin_seq,
    input  logic      [     SEQ_W-1:0]            i_retired,
    input  logic      [     SEQ_W-1:0]            i_oldest_seq,  // reference of the oldest walk
    input  logic      [     SEQ_W-1:0]            i_seq,
    input  logic                                  i_oldest,
    input  logic      [       F_W-1:0]            i_footprint,
    input  logic      [ WAY_CNT_W-1:0]            i_limit,       // younger pins allowed per set
    output pf_class_t                             o_class
);

  logic [CACHE_WAYS-1:0] live;
  logic [CACHE_WAYS-1:0] younger;
  logic [CACHE_WAYS-1:0] own;
  logic [CACHE_WAYS-1:0] oldest_own;
  logic [CACHE_WAYS-1:0] cand;
  logic [ WAY_CNT_W-1:0] younger_cnt;
  logic                  younger_room;
  logic                  found;
  logic [     WAY_W-1:0] hit_way;
  logic [     SEQ_W-1:0] old_pin;

  // PIN CLASSES
  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      live[w] = i_mask[w] && i_pin[w] && seq_live(i_pin_seq[w], i_retired);
      younger[w] = live[w] && (seq_age(i_pin_seq[w], i_oldest_seq) != '0) &&
          !seq_age(i_pin_seq[w], i_oldest_seq) [SEQ_W-1];
      own[w] = live[w] && (i_pin_seq[w] == i_seq);
      oldest_own[w] = live[w] && (seq_age(i_pin_seq[w], i_oldest_seq) == '0);
    end
  end

  assign cand = i_mask & ~i_pending & ~live;
  assign younger_cnt = count_ways(younger);
  assign younger_room = (younger_cnt + 1'b1) <= i_limit;

  // HIT
  assign found = |i_match;
  assign hit_way = first_way(i_match);
  assign old_pin = i_pin_seq[hit_way];

  // CLASSES
  always_comb begin
    o_class.found = found;
    o_class.hit_way = hit_way;
    o_class.hit_ok = i_oldest || younger[hit_way] || younger_room;

    // The pin keeps the youngest block that uses the line.
    o_class.hit_pin_seq = i_seq;
    if (live[hit_way] && (seq_age(old_pin, i_retired) > seq_age(i_seq, i_retired))) begin
      o_class.hit_pin_seq = old_pin;
    end

    // A younger miss may count the ways that the oldest walk has pinned itself
    // as free. Where only one younger pin is allowed (L below 2) the plain
    // count is kept, so a block that needs more than F lines of a set still
    // finds them.
    o_class.oldest = i_oldest;
    o_class.younger_room = younger_room;
    o_class.keep = (i_limit >= WAY_CNT_W'(2)) ? (cand | oldest_own) : cand;
    o_class.need = WAY_CNT_W'(i_footprint) + 1'b1;

    // FOOTPRINT OVERFLOW
    // The oldest unretired block finds every way of the set filled and pinned
    // by itself or by younger blocks. Those pins go only when it retires, so the
    // line can never be placed. Pending ways are left to their fills, so a read
    // error reports first.
    o_class.stuck = i_oldest && (i_seq == i_retired) && ((i_mask & (~live | i_pending)) == '0);

    o_class.cand = cand;
    o_class.empty = cand & ~i_valid;
    o_class.over_footprint = !found && (count_ways(own) >= WAY_CNT_W'(i_footprint));
  end

endmodule
