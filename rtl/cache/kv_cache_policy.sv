// Prefetch decision for one set: hit, merge or victim under the pin rules.
module kv_cache_policy
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input  logic       [CACHE_WAYS-1:0]            i_mask,
    input  logic       [CACHE_WAYS-1:0]            i_match,
    input  logic       [CACHE_WAYS-1:0]            i_valid,
    input  logic       [CACHE_WAYS-1:0]            i_pending,
    input  logic       [CACHE_WAYS-1:0]            i_pin,
    input  logic       [CACHE_WAYS-1:0][SEQ_W-1:0] i_pin_seq,
    input  logic       [    PLRU_W-1:0]            i_plru,
    input  logic       [     SEQ_W-1:0]            i_retired,
    input  logic       [     SEQ_W-1:0]            i_oldest_seq,     // reference of the oldest walk
    input  logic       [     SEQ_W-1:0]            i_seq,
    input  logic                                   i_oldest,
    input  logic       [       F_W-1:0]            i_footprint,
    input  logic       [ WAY_CNT_W-1:0]            i_limit,          // younger pins allowed per set
    input  logic                                   i_mshr_ok,
    output pf_status_e                             o_status,
    output logic                                   o_hit,            // hit or merge answered done
    output logic                                   o_alloc,
    output logic       [     WAY_W-1:0]            o_way,
    output logic       [     SEQ_W-1:0]            o_pin_seq,
    output logic       [    PLRU_W-1:0]            o_plru,
    output logic                                   o_over_footprint
);

  logic [CACHE_WAYS-1:0] live;
  logic [CACHE_WAYS-1:0] younger;
  logic [CACHE_WAYS-1:0] own;
  logic [CACHE_WAYS-1:0] cand;
  logic [CACHE_WAYS-1:0] empty;
  logic [ WAY_CNT_W-1:0] unpinned_cnt;
  logic [ WAY_CNT_W-1:0] younger_cnt;
  logic                  younger_room;
  logic                  found;
  logic [     WAY_W-1:0] hit_way;
  logic [     WAY_W-1:0] victim;
  logic                  hit_ok;
  logic                  way_ok;
  logic                  stuck;
  logic [     SEQ_W-1:0] old_pin;

  // PIN CLASSES
  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      live[w] = i_mask[w] && i_pin[w] && seq_live(i_pin_seq[w], i_retired);
      younger[w] = live[w] && (seq_age(i_pin_seq[w], i_oldest_seq) != '0) &&
          !seq_age(i_pin_seq[w], i_oldest_seq) [SEQ_W-1];
      own[w] = live[w] && (i_pin_seq[w] == i_seq);
    end
  end

  assign cand = i_mask & ~i_pending & ~live;
  assign empty = cand & ~i_valid;
  assign unpinned_cnt = count_ways(cand);
  assign younger_cnt = count_ways(younger);
  assign younger_room = (younger_cnt + 1'b1) <= i_limit;

  // HIT
  assign found = |i_match;
  assign hit_way = first_way(i_match);
  assign hit_ok = i_oldest || younger[hit_way] || younger_room;
  assign old_pin = i_pin_seq[hit_way];

  // VICTIM
  assign victim = (empty != '0) ? first_way(empty) : plru_pick(i_plru, cand);
  assign way_ok = i_oldest ? (cand != '0) :
                  ((unpinned_cnt >= WAY_CNT_W'(i_footprint) + 1'b1) && younger_room);

  // FOOTPRINT OVERFLOW
  // The oldest unretired block finds every way of the set filled and pinned
  // by itself or by younger blocks. Those pins go only when it retires, so the
  // line can never be placed. Pending ways are left to their fills, so a read
  // error reports first.
  assign stuck = i_oldest && (i_seq == i_retired) && ((i_mask & (~live | i_pending)) == '0);

  // OUTCOME
  always_comb begin
    o_hit   = 1'b0;
    o_alloc = 1'b0;
    o_way   = victim;
    if (found) begin
      o_way = hit_way;
      if (hit_ok) begin
        o_status = PF_DONE;
        o_hit    = 1'b1;
      end else begin
        o_status = PF_RETRY_WAY;
      end
    end else if (stuck) begin
      o_status = PF_FOOTPRINT;
    end else if (!way_ok) begin
      o_status = PF_RETRY_WAY;
    end else if (!i_mshr_ok) begin
      o_status = PF_RETRY_MSHR;
    end else begin
      o_status = PF_DONE;
      o_alloc  = 1'b1;
    end
  end

  // The pin keeps the youngest block that uses the line.
  always_comb begin
    o_pin_seq = i_seq;
    if (o_hit && live[hit_way] && (seq_age(old_pin, i_retired) > seq_age(i_seq, i_retired))) begin
      o_pin_seq = old_pin;
    end
  end

  assign o_plru = plru_touch(i_plru, o_way);

  assign o_over_footprint = !found && (count_ways(own) >= WAY_CNT_W'(i_footprint));

endmodule
