// Prefetch lookup decision: hit, merge, victim way and MSHR check for one lookup a cycle.
module kv_cache_decide
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // stream settings
    input logic [SEQ_W-1:0] i_retired  [NUM_STREAMS],
    input logic [  F_W-1:0] i_footprint[NUM_STREAMS],

    // lookup in its classification cycle
    input logic                      i_s1_valid,
    input pf_req_t                   i_s1,
    input logic     [    BANK_W-1:0] i_s1_bank,
    input logic     [CACHE_WAYS-1:0] i_s1_mask      [CACHE_BANKS],
    input logic     [     SET_W-1:0] i_s1_set       [CACHE_BANKS],
    input logic     [TAG_WORD_W-1:0] i_s1_word      [CACHE_BANKS],
    input logic     [CACHE_WAYS-1:0] i_s1_match     [CACHE_BANKS],
    input logic     [CACHE_WAYS-1:0] i_s1_valid_ways[CACHE_BANKS],
    input logic     [CACHE_WAYS-1:0] i_s1_pending   [CACHE_BANKS],
    input holders_t                  i_s1_holders   [CACHE_BANKS],
    input logic     [    PLRU_W-1:0] i_s1_plru      [CACHE_BANKS],

    // MSHR file
    input logic              i_alloc_ok  [NUM_STREAMS],
    input logic [MSHR_W-1:0] i_free_idx,
    input logic              i_merge_held,

    // lookup in its decision cycle
    output logic                        o_d2_valid,
    output logic       [  STREAM_W-1:0] o_d2_stream,
    output logic       [     SEQ_W-1:0] o_d2_seq,
    output line_tag_t                   o_d2_tag,
    output logic       [    ADDR_W-7:0] o_d2_line,       // line address
    output logic       [    BANK_W-1:0] o_d2_bank,
    output logic       [     SET_W-1:0] o_d2_set,
    output logic       [    MSHR_W-1:0] o_d2_merge_idx,
    output pf_status_e                  o_status,
    output logic                        o_hit,           // a hit that pins its line
    output logic                        o_alloc,
    output logic                        o_merge,
    output logic       [     WAY_W-1:0] o_way,
    output logic       [     SEQ_W-1:0] o_pin_seq,
    output logic       [ LOOKAHEAD-1:0] o_pin_slot,
    output logic       [    PLRU_W-1:0] o_plru,
    output logic       [TAG_WORD_W-1:0] o_new_word,      // tag word after an allocation
    output logic                        o_takeover,
    output logic       [ LOOKAHEAD-1:0] o_lost           // blocks that held the taken line
);

  // CLASSIFICATION
  logic       [  STREAM_W-1:0] pf_stream;
  logic       [     SEQ_W-1:0] pf_retired;
  pf_class_t                   pf_class;
  logic       [CACHE_WAYS-1:0] pf_pending_match;
  logic       [    MSHR_W-1:0] pf_merge_idx;

  // DECISION
  logic                        pf_d2_valid_r;
  logic       [  STREAM_W-1:0] pf_d2_stream_r;
  logic       [     SEQ_W-1:0] pf_d2_seq_r;
  line_tag_t                   pf_d2_tag_r;
  logic       [    ADDR_W-7:0] pf_d2_line_r;
  logic       [    BANK_W-1:0] pf_d2_bank_r;
  logic       [     SET_W-1:0] pf_d2_set_r;
  logic       [TAG_WORD_W-1:0] pf_d2_word_r;
  logic       [    PLRU_W-1:0] pf_d2_plru_r;
  pf_class_t                   pf_d2_class_r;
  logic                        pf_d2_merge_r;
  logic       [    MSHR_W-1:0] pf_d2_merge_idx_r;
  pf_status_e                  pf_status;
  logic                        pf_hit;
  logic                        pf_alloc;
  logic       [     WAY_W-1:0] pf_way;

  // CLASSIFICATION
  assign pf_stream  = i_s1.stream;
  assign pf_retired = i_retired[pf_stream];

  kv_cache_policy u_policy (
      .i_mask     (i_s1_mask[i_s1_bank]),
      .i_match    (i_s1_match[i_s1_bank]),
      .i_valid    (i_s1_valid_ways[i_s1_bank]),
      .i_pending  (i_s1_pending[i_s1_bank]),
      .i_holders  (i_s1_holders[i_s1_bank]),
      .i_retired  (pf_retired),
      .i_seq      (i_s1.seq),
      .i_oldest   (i_s1.oldest),
      .i_footprint(i_footprint[pf_stream]),
      .o_class    (pf_class)
  );

  always_comb begin
    pf_pending_match = i_s1_match[i_s1_bank] & i_s1_pending[i_s1_bank];
    pf_merge_idx     = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (pf_pending_match[w]) begin
        pf_merge_idx = pf_merge_idx | i_s1_word[i_s1_bank][w*ENTRY_W+:MSHR_W];
      end
    end
  end

  // DECISION REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_d2_valid_r <= 1'b0;
    end else begin
      pf_d2_valid_r <= i_s1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    pf_d2_stream_r    <= i_s1.stream;
    pf_d2_seq_r       <= i_s1.seq;
    pf_d2_tag_r       <= i_s1.tag;
    pf_d2_line_r      <= i_s1.addr[ADDR_W-1:6];
    pf_d2_bank_r      <= i_s1_bank;
    pf_d2_set_r       <= i_s1_set[i_s1_bank];
    pf_d2_word_r      <= i_s1_word[i_s1_bank];
    pf_d2_plru_r      <= i_s1_plru[i_s1_bank];
    pf_d2_class_r     <= pf_class;
    pf_d2_merge_r     <= pf_pending_match != '0;
    pf_d2_merge_idx_r <= pf_merge_idx;
  end

  // DECISION
  logic pf_takeover;

  // A hit always pins. A miss takes the lowest empty way, or else the free way
  // the pseudo-LRU reaches, or else a way to take over. The MSHR check is read
  // here, in the cycle of the decision.
  always_comb begin
    logic [WAY_W-1:0] victim;
    victim = (pf_d2_class_r.empty != '0) ? first_way(pf_d2_class_r.empty) :
        plru_pick(pf_d2_plru_r, pf_d2_class_r.cand);
    pf_hit = 1'b0;
    pf_alloc = 1'b0;
    pf_takeover = 1'b0;
    pf_way = victim;
    if (pf_d2_class_r.found) begin
      pf_way    = pf_d2_class_r.hit_way;
      pf_status = PF_DONE;
      pf_hit    = 1'b1;
    end else if (pf_d2_class_r.stuck) begin
      pf_status = PF_FOOTPRINT;
    end else if ((pf_d2_class_r.cand == '0) && (pf_d2_class_r.take == '0)) begin
      pf_status = PF_RETRY_WAY;
    end else if (!i_alloc_ok[pf_d2_stream_r]) begin
      pf_status = PF_RETRY_MSHR;
    end else begin
      pf_status = PF_DONE;
      pf_alloc  = 1'b1;
      if (pf_d2_class_r.cand == '0) begin
        pf_way      = pf_d2_class_r.take_way;
        pf_takeover = 1'b1;
      end
    end
  end

  // A lookup that finds its line pending moves the MSHR to an older block even
  // when it is refused, which only makes that block wait for the fill; this
  // keeps the decision out of the MSHR update path. A fill that frees the MSHR
  // after the classification leaves nothing to move.
  assign o_merge    = pf_d2_valid_r && pf_d2_merge_r && i_merge_held;
  assign o_alloc    = pf_d2_valid_r && pf_alloc;
  assign o_hit      = pf_d2_valid_r && pf_hit;
  assign o_plru     = plru_touch(pf_d2_plru_r, pf_way);
  assign o_takeover = pf_d2_valid_r && pf_takeover;
  assign o_lost     = pf_d2_class_r.take_holders;

  always_comb begin
    way_entry_t entry;
    entry.tag = pf_d2_tag_r;
    entry.mshr = i_free_idx;
    o_new_word = pf_d2_word_r;
    o_new_word[pf_way*ENTRY_W+:ENTRY_W] = entry;
  end

  // OUTPUT
  assign o_d2_valid     = pf_d2_valid_r;
  assign o_d2_stream    = pf_d2_stream_r;
  assign o_d2_seq       = pf_d2_seq_r;
  assign o_d2_tag       = pf_d2_tag_r;
  assign o_d2_line      = pf_d2_line_r;
  assign o_d2_bank      = pf_d2_bank_r;
  assign o_d2_set       = pf_d2_set_r;
  assign o_d2_merge_idx = pf_d2_merge_idx_r;
  assign o_status       = pf_status;
  assign o_way          = pf_way;
  assign o_pin_seq      = pf_d2_seq_r;
  assign o_pin_slot     = LOOKAHEAD'(1) << pf_d2_seq_r[SLOT_W-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  // A block past F is legal input; it is seen here and, when it leaves the
  // oldest walk without a way, answered with PF_FOOTPRINT.
  c_over_footprint :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc && pf_d2_class_r.over_footprint);
  c_footprint_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pf_d2_valid_r && (pf_status == PF_FOOTPRINT));
  a_footprint_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pf_d2_valid_r && (pf_status == PF_FOOTPRINT) |-> !pf_alloc && !pf_hit);
  // A takeover never takes a line held by a block at or before the taker, and
  // only the oldest walk takes over. The decision's own inputs are rechecked.
  logic [SEQ_W-1:0] check_retired_r;
  logic             check_oldest_r;

  always_ff @(posedge i_clk) begin
    check_retired_r <= pf_retired;
    check_oldest_r  <= i_s1.oldest;
  end

  function automatic logic guarded_by(input logic [LOOKAHEAD-1:0] holders,
                                      input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] retired);
    logic found;
    found = 1'b0;
    for (int k = 0; k < LOOKAHEAD; k++) begin
      if (holders[k] && (SLOT_W'(SLOT_W'(k) - retired[SLOT_W-1:0]) <= SLOT_W'(seq - retired))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  a_takeover_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_takeover |-> check_oldest_r);
  a_takeover_unguarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_takeover |-> !guarded_by(
      o_lost, pf_d2_seq_r, check_retired_r
  ));
  a_takeover_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_takeover |-> (o_lost != '0) && pf_d2_class_r.take[pf_way]);
`endif

endmodule
