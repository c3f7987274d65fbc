// One bank's holder masks under the prefetch decision, for the proofs of the takeover rules over time.
module holders_check #(
    parameter int SET = 0  // tracked set of bank 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // settings held for the run
    input logic [kv_pkg::CACHE_WAYS-1:0] i_mask,
    input logic [kv_cache_pkg::F_W-1:0] i_footprint,

    // lookup in its classification cycle
    input logic i_s1_valid,
    input logic i_s1_tracked,
    input logic [kv_cache_pkg::SET_W-1:0] i_s1_other_set,
    input logic [kv_pkg::SEQ_W-1:0] i_s1_seq,
    input logic i_s1_oldest,
    input kv_pkg::line_tag_t i_s1_tag,
    input logic [kv_pkg::ADDR_W-1:0] i_s1_addr,
    input logic [kv_pkg::CACHE_WAYS-1:0] i_s1_match,
    input logic [kv_cache_pkg::TAG_WORD_W-1:0] i_s1_word,
    input logic [kv_cache_pkg::PLRU_W-1:0] i_s1_plru,
    input kv_cache_pkg::holders_t i_s1_other_holders,
    input logic [kv_pkg::CACHE_WAYS-1:0] i_s1_other_valid,
    input logic [kv_pkg::CACHE_WAYS-1:0] i_s1_other_pending,

    // MSHR file and other streams
    input logic [kv_pkg::NUM_STREAMS-1:0] i_alloc_ok,
    input logic [kv_pkg::MSHR_W-1:0] i_free_idx,
    input logic i_merge_held,
    input logic [kv_pkg::NUM_STREAMS-1:0][kv_pkg::SEQ_W-1:0] i_other_retired,
    input logic [kv_pkg::NUM_STREAMS-1:0][kv_cache_pkg::F_W-1:0] i_other_footprint,

    // retirement, fills and invalidation
    input logic [kv_pkg::SEQ_W-1:0] i_retired_seq,
    input kv_cache_pkg::holders_t i_other_clear,
    input logic i_fill,
    input logic i_fill_error,
    input logic i_fill_tracked,
    input logic [kv_cache_pkg::SET_W-1:0] i_fill_other_set,
    input logic [kv_cache_pkg::WAY_W-1:0] i_fill_way,
    input logic i_invalidate,
    input logic [kv_pkg::CACHE_WAYS-1:0] i_inv_other
);

  import kv_pkg::*;
  import kv_cache_pkg::*;

  localparam logic [SET_W-1:0] TRACKED = SET_W'(SET);

  // CLASSIFICATION INPUTS
  // Every lookup is of stream 0 in bank 0. The holder masks of the tracked
  // set are read in every cycle, so a lookup of another set sees free holders
  // and line state.
  logic                  [CACHE_WAYS-1:0] valid_r;
  logic                  [CACHE_WAYS-1:0] pending_r;
  holders_t                               need_r;  // blocks that need each way's line
  logic                  [     SEQ_W-1:0] retired_r;
  holders_t                               clear_r;
  logic                  [CACHE_WAYS-1:0] inv_r;
  holders_t                               pins_holders;

  logic                  [     SEQ_W-1:0] retired            [NUM_STREAMS];
  logic                  [       F_W-1:0] footprint          [NUM_STREAMS];
  logic                  [CACHE_WAYS-1:0] s1_mask            [CACHE_BANKS];
  logic                  [     SET_W-1:0] s1_set             [CACHE_BANKS];
  logic                  [TAG_WORD_W-1:0] s1_word            [CACHE_BANKS];
  logic                  [CACHE_WAYS-1:0] s1_match           [CACHE_BANKS];
  logic                  [CACHE_WAYS-1:0] s1_valid_ways      [CACHE_BANKS];
  logic                  [CACHE_WAYS-1:0] s1_pending         [CACHE_BANKS];
  holders_t                               s1_holders         [CACHE_BANKS];
  logic                  [    PLRU_W-1:0] s1_plru            [CACHE_BANKS];
  logic                                   alloc_ok           [NUM_STREAMS];
  pf_req_t                                s1;
  logic                                   tracked;

  assign tracked = i_s1_valid && i_s1_tracked;

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      retired[n]   = (n == 0) ? retired_r : i_other_retired[n];
      footprint[n] = (n == 0) ? i_footprint : i_other_footprint[n];
      alloc_ok[n]  = i_alloc_ok[n];
    end
    for (int b = 0; b < CACHE_BANKS; b++) begin
      s1_mask[b]       = i_mask;
      s1_set[b]        = i_s1_other_set;
      s1_word[b]       = i_s1_word;
      s1_match[b]      = i_s1_match;
      s1_valid_ways[b] = i_s1_other_valid;
      s1_pending[b]    = i_s1_other_pending;
      s1_holders[b]    = i_s1_other_holders;
      s1_plru[b]       = i_s1_plru;
    end
    if (i_s1_tracked) begin
      s1_set[0]        = TRACKED;
      s1_valid_ways[0] = valid_r;
      s1_pending[0]    = pending_r;
      s1_holders[0]    = pins_holders;
    end
    s1        = '0;
    s1.seq    = i_s1_seq;
    s1.oldest = i_s1_oldest;
    s1.tag    = i_s1_tag;
    s1.addr   = i_s1_addr;
  end

  // UNITS
  logic                  d2_valid;
  logic [  STREAM_W-1:0] d2_stream;
  logic [     SEQ_W-1:0] d2_seq;
  logic [    BANK_W-1:0] d2_bank;
  logic [     SET_W-1:0] d2_set;
  pf_status_e            status;
  logic                  hit;
  logic                  alloc;
  logic                  merge;
  logic [     WAY_W-1:0] way;
  logic [ LOOKAHEAD-1:0] pin_slot;
  logic                  takeover;
  logic [ LOOKAHEAD-1:0] lost;

  kv_cache_decide u_decide (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_retired      (retired),
      .i_footprint    (footprint),
      .i_s1_valid     (i_s1_valid),
      .i_s1           (s1),
      .i_s1_bank      ('0),
      .i_s1_mask      (s1_mask),
      .i_s1_set       (s1_set),
      .i_s1_word      (s1_word),
      .i_s1_match     (s1_match),
      .i_s1_valid_ways(s1_valid_ways),
      .i_s1_pending   (s1_pending),
      .i_s1_holders   (s1_holders),
      .i_s1_plru      (s1_plru),
      .i_alloc_ok     (alloc_ok),
      .i_free_idx     (i_free_idx),
      .i_merge_held   (i_merge_held),
      .o_d2_valid     (d2_valid),
      .o_d2_stream    (d2_stream),
      .o_d2_seq       (d2_seq),
      .o_d2_tag       (),
      .o_d2_line      (),
      .o_d2_bank      (d2_bank),
      .o_d2_set       (d2_set),
      .o_d2_merge_idx (),
      .o_status       (status),
      .o_hit          (hit),
      .o_alloc        (alloc),
      .o_merge        (merge),
      .o_way          (way),
      .o_pin_seq      (),
      .o_pin_slot     (pin_slot),
      .o_plru         (),
      .o_new_word     (),
      .o_takeover     (takeover),
      .o_lost         (lost)
  );

  // Update cycle after the decision, error fills in their write cycle,
  // invalidation a cycle late, retirement clears from the registered count.
  logic                 upd_valid_r;
  logic [    SET_W-1:0] upd_set_r;
  logic [    WAY_W-1:0] upd_way_r;
  logic                 upd_alloc_r;
  logic [LOOKAHEAD-1:0] upd_slot_r;
  logic                 err_valid;
  logic [    SET_W-1:0] fill_set;
  holders_t             retire_clear;

  assign err_valid = i_fill && i_fill_error;
  assign fill_set  = i_fill_tracked ? TRACKED : i_fill_other_set;

  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      retire_clear[w] = i_mask[w] ? clear_r[w] : i_other_clear[w];
    end
  end

  kv_cache_pins u_pins (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s1_select   (SETS_PER_BANK'(1) << SET),
      .o_s1_holders  (pins_holders),
      .i_upd_valid   (upd_valid_r),
      .i_upd_set     (upd_set_r),
      .i_upd_way     (upd_way_r),
      .i_upd_alloc   (upd_alloc_r),
      .i_upd_slot    (upd_slot_r),
      .i_err_valid   (err_valid),
      .i_err_set     (fill_set),
      .i_err_way     (i_fill_way),
      .i_inv_ways    (inv_r),
      .i_retire_clear(retire_clear)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      upd_set_r   <= '0;
      upd_way_r   <= '0;
      upd_alloc_r <= 1'b0;
      upd_slot_r  <= '0;
    end else begin
      upd_valid_r <= (hit || alloc) && (d2_bank == '0);
      upd_set_r   <= d2_set;
      upd_way_r   <= way;
      upd_alloc_r <= alloc;
      upd_slot_r  <= pin_slot;
    end
  end

  // SPECIFICATION MODEL
  // Retirement as the cache registers it, and the slots it passes.
  function automatic logic [LOOKAHEAD-1:0] passed_slots(input logic [SEQ_W-1:0] from,
                                                        input logic [SEQ_W-1:0] to);
    logic [SEQ_W-1:0] passed;
    passed = to - from;
    for (int k = 0; k < LOOKAHEAD; k++) begin
      passed_slots[k] = (passed >= SEQ_W'(LOOKAHEAD))
          || (SEQ_W'(SLOT_W'(SLOT_W'(k) - from[SLOT_W-1:0])) < passed);
    end
  endfunction

  // Slots of blocks r to s, none when s has retired.
  function automatic logic [LOOKAHEAD-1:0] guard(input logic [SEQ_W-1:0] retired,
                                                 input logic [SEQ_W-1:0] seq);
    logic [SEQ_W-1:0] span;
    span = seq - retired;
    for (int k = 0; k < LOOKAHEAD; k++) begin
      guard[k] = (span < SEQ_W'(LOOKAHEAD))
          && (SEQ_W'(SLOT_W'(SLOT_W'(k) - retired[SLOT_W-1:0])) <= span);
    end
  endfunction

  function automatic logic [WAY_W-1:0] way_of(input logic [CACHE_WAYS-1:0] ways);
    way_of = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (ways[w]) begin
        way_of = WAY_W'(w);
      end
    end
  endfunction

  // Lookup of the tracked set in its decision and update cycles.
  logic                  dec_r;
  logic [     SEQ_W-1:0] dec_seq_r;
  logic                  dec_oldest_r;
  logic [CACHE_WAYS-1:0] dec_match_r;
  logic [CACHE_WAYS-1:0] dec_pending_r;
  holders_t              dec_need_r;
  logic                  dec_oldest_alone_r;  // oldest walk with every older block retired
  logic                  put_r;
  logic                  put_alloc_r;
  logic [     WAY_W-1:0] put_way_r;
  logic [     SEQ_W-1:0] put_seq_r;
  logic                  clean_r;  // no error fill or late pin since the last invalidation
  logic                  known_r;  // the masks were cleared after reset
  logic                  reset_r;
  logic                  first_r = 1'b1;
  logic                  put_live;
  logic                  dec_now;

  assign dec_now  = dec_r && d2_valid;
  assign put_live = seq_age(put_seq_r, i_retired_seq) < SEQ_W'(LOOKAHEAD);

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    reset_r <= !i_rst_n;
    if (!i_rst_n) begin
      valid_r       <= '0;
      pending_r     <= '0;
      need_r        <= '0;
      retired_r     <= i_retired_seq;
      clear_r       <= '0;
      inv_r         <= '0;
      dec_r         <= 1'b0;
      put_r         <= 1'b0;
      clean_r       <= 1'b1;
      known_r       <= 1'b0;
    end else begin
      retired_r <= i_retired_seq;
      inv_r     <= i_invalidate ? (i_mask | i_inv_other) : '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        clear_r[w] <= passed_slots(retired_r, i_retired_seq);
      end

      dec_r              <= tracked;
      dec_seq_r          <= i_s1_seq;
      dec_oldest_r       <= i_s1_oldest;
      dec_match_r        <= i_s1_match;
      dec_pending_r      <= pending_r;
      dec_need_r         <= need_r;
      dec_oldest_alone_r <= i_s1_oldest && (i_s1_seq == retired_r) && clean_r;

      // a decision that pins its line is written in the next cycle
      put_r       <= dec_now && (status == PF_DONE);
      put_alloc_r <= dec_match_r == '0;
      put_way_r   <= (dec_match_r == '0) ? way : way_of(dec_match_r);
      put_seq_r   <= dec_seq_r;

      for (int w = 0; w < CACHE_WAYS; w++) begin
        need_r[w] <= need_r[w] & ~passed_slots(retired_r, i_retired_seq);
        if (put_r && (put_way_r == WAY_W'(w))) begin
          if (put_alloc_r) begin
            need_r[w]    <= put_live ? (LOOKAHEAD'(1) << put_seq_r[SLOT_W-1:0]) : '0;
            valid_r[w]   <= 1'b1;
            pending_r[w] <= 1'b1;
          end else if (put_live) begin
            need_r[w][put_seq_r[SLOT_W-1:0]] <= 1'b1;
          end
        end
        if (i_fill && i_fill_tracked && (i_fill_way == WAY_W'(w))) begin
          pending_r[w] <= 1'b0;
          if (i_fill_error) begin
            valid_r[w] <= 1'b0;
            need_r[w]  <= '0;
          end
        end
        if (i_invalidate && (i_mask[w] || i_inv_other[w])) begin
          valid_r[w]   <= 1'b0;
          pending_r[w] <= 1'b0;
        end
        if (inv_r[w]) begin
          need_r[w] <= '0;
        end
      end

      if (reset_r) begin
        known_r <= 1'b1;
      end
      if (inv_r != '0) begin
        clean_r <= 1'b1;
      end else if ((err_valid && i_fill_tracked) || (put_r && !put_live)) begin
        clean_r <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  logic [CACHE_WAYS-1:0] mask_r;
  logic [       F_W-1:0] footprint_r;
  logic [           1:0] tracked_r;  // tracked lookups of the last two cycles
  logic [           1:0] lookup_r;  // lookups of the last two cycles

  always_ff @(posedge i_clk) begin
    mask_r      <= i_mask;
    footprint_r <= i_footprint;
    tracked_r   <= {tracked_r[0], tracked};
    lookup_r    <= {lookup_r[0], i_s1_valid};
  end

  always_comb begin
    // reset in the first cycle, the stream's ways and settings held
    assume (i_rst_n == !first_r);
    assume (i_mask != '0);
    assume ((i_inv_other & i_mask) == '0);
    if (!first_r) begin
      assume (i_mask == mask_r);
      assume (i_footprint == footprint_r);
      // the retired count never falls, and passes only dispatched blocks
      assume (seq_age(i_retired_seq, retired_r) <= SEQ_W'(LOOKAHEAD));
    end

    // The masks are cleared in the cycle after reset, in which no lookup is
    // taken and no MSHR is held.
    if (!known_r) begin
      assume (!i_s1_valid && !i_fill);
    end

    if (i_s1_valid) begin
      // a lookup's tag matches at most one way of its stream
      assume ((i_s1_match & (i_s1_match - 1'b1)) == '0);
      assume ((i_s1_match & ~i_mask) == '0);
      // the block is live, or was dropped and retired while its lookup waited
      assume ((seq_age(i_s1_seq, retired_r) < SEQ_W'(LOOKAHEAD))
          || seq_age(i_s1_seq, retired_r) [SEQ_W-1]);
    end
    if (tracked) begin
      // a hit or merge is of a line that is valid
      assume ((i_s1_match & ~valid_r) == '0);
      // a set is classified only after the update of the lookup before it
      assume (tracked_r == '0);
    end
    if (i_s1_valid && !i_s1_tracked) begin
      assume (i_s1_other_set != TRACKED);
      assume ((i_s1_other_pending & ~i_s1_other_valid) == '0);
    end

    // fills name a pending way of the tracked set, or another set
    if (i_fill && i_fill_tracked) begin
      assume (pending_r[i_fill_way]);
    end
    if (i_fill && !i_fill_tracked) begin
      assume (i_fill_other_set != TRACKED);
    end

    // invalidation with no lookup, fill or MSHR of the stream in flight
    if (i_invalidate) begin
      assume ((pending_r & i_mask) == '0);
      assume (!i_s1_valid && (lookup_r == '0) && !i_fill);
    end
    if (inv_r != '0) begin
      assume (!i_s1_valid);
    end
  end

  // PROPERTIES
  logic [LOOKAHEAD-1:0] guarded;
  logic [LOOKAHEAD-1:0] own;

  assign guarded = guard(retired_r, dec_seq_r);
  assign own     = LOOKAHEAD'(1) << dec_seq_r[SLOT_W-1:0];

  always_comb begin
    if (!first_r && known_r) begin
`ifdef HOLD
      // every block that needs a line of the stream is in its holder mask,
      // and nothing else is while the stream is clean
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (i_mask[w]) begin
          assert ((need_r[w] & ~pins_holders[w]) == '0);
          if (clean_r) begin
            assert ((pins_holders[w] & ~retire_clear[w]) == need_r[w]);
          end
        end
      end

      if (dec_r) begin
        assert (d2_valid && (d2_stream == '0) && (d2_seq == dec_seq_r) && (d2_bank == '0)
            && (d2_set == TRACKED));
      end

      if (dec_now && (status == PF_DONE)) begin
        if (dec_match_r != '0) begin
          // a hit or merge pins the matching way
          assert (way == way_of(dec_match_r));
        end else begin
          // a new line goes to a way of the stream that is not pending, and
          // displaces no block at or before its own
          assert (i_mask[way] && !dec_pending_r[way] && !pending_r[way]);
          assert ((need_r[way] & guarded) == '0);
          if (need_r[way] != '0) begin
            assert (dec_oldest_r && takeover);
            assert ((need_r[way] & ~lost) == '0);
          end
        end
      end
      if (dec_now && takeover) begin
        assert (dec_oldest_r && (status == PF_DONE) && (dec_match_r == '0));
        assert ((lost & guarded) == '0);
      end
      if (dec_now && !dec_oldest_r) begin
        assert (status != PF_FOOTPRINT);
      end
`endif
`ifdef OLDEST
      // once every older block has retired, the oldest walk's miss is refused
      // a way only while a way of the stream is pending
      if (dec_now && dec_oldest_alone_r && (dec_match_r == '0)
          && ((dec_pending_r & i_mask) == '0)) begin
        assert (status != PF_RETRY_WAY);
        if (status == PF_FOOTPRINT) begin
          for (int w = 0; w < CACHE_WAYS; w++) begin
            if (i_mask[w]) begin
              assert (dec_need_r[w][dec_seq_r[SLOT_W-1:0]]);
            end
          end
        end
      end
`endif
    end
  end

  // COVER
  always_ff @(posedge i_clk) begin
    if (!first_r && known_r) begin
      // a takeover of a line that two younger blocks share
      cover (dec_now && takeover && ($countones(need_r[way]) >= 2));
      // an oldest walk refused a way while an older block is unretired
      cover (dec_now && dec_oldest_r && (dec_seq_r != retired_r) && (status == PF_RETRY_WAY)
          && ((dec_pending_r & i_mask) == '0));
      // the oldest walk alone takes over
      cover (dec_now && dec_oldest_alone_r && takeover && ((dec_pending_r & i_mask) == '0));
      // the oldest walk alone overflows its ways
      cover (dec_now && dec_oldest_alone_r && (status == PF_FOOTPRINT));
    end
  end

endmodule
