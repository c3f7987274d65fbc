// Tile cache: 8 banks, prefetch and execute lookups, pins and MSHRs.
module kv_cache
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input stream_cfg_t             i_stream_cfg [NUM_STREAMS],
    input frame_t                  i_frame      [NUM_STREAMS],
    input logic                    i_invalidate [NUM_STREAMS],
    input logic        [SEQ_W-1:0] i_retired_seq[NUM_STREAMS],

    // MSHR reserve that each stream holds, from the scheduler
    input logic [NUM_STREAMS-1:0][MSHR_CNT_W-1:0] i_reserve_held,

    // prefetch lookups
    input  logic    i_pf_valid,
    output logic    o_pf_ready,
    input  pf_req_t i_pf,
    output logic    o_pf_rsp_valid,
    output pf_rsp_t o_pf_rsp,

    // takeovers and freed ways, to the planner
    output logic                 o_pf_lost_valid,
    output logic [ STREAM_W-1:0] o_pf_lost_stream,
    output logic [LOOKAHEAD-1:0] o_pf_lost_slots,
    output logic                 o_pf_freed      [NUM_STREAMS],

    // execute lookups
    input  logic    i_ex_valid    [EX_LANES],
    output logic    o_ex_ready    [EX_LANES],
    input  ex_req_t i_ex_req      [EX_LANES],
    output logic    o_ex_rsp_valid[EX_LANES],
    output ex_rsp_t o_ex_rsp      [EX_LANES],

    // scheduler status
    output logic [LOOKAHEAD-1:0] o_fill_busy[NUM_STREAMS],
    output logic                 o_mshr_busy[NUM_STREAMS],
    output logic                 o_ex_miss  [NUM_STREAMS],

    // read master
    output logic     o_rrq_valid,
    input  logic     i_rrq_ready,
    output rd_req_t  o_rrq,
    input  logic     i_fill_valid,
    output logic     o_fill_ready,
    input  rd_fill_t i_fill
);

  localparam int RRQ_CNT_W = $clog2(RRQ_DEPTH + 1);
  localparam int PF_DEPTH = 2;
  localparam int FILL_DEPTH = 2;
  localparam int PF_PATIENCE = 2;  // cycles a prefetch yields to lanes

  // STREAM SETTINGS
  logic                                             run_r;
  logic       [          CACHE_WAYS-1:0]            stream_mask                 [NUM_STREAMS];
  logic       [               SEQ_W-1:0]            stream_retired              [NUM_STREAMS];
  logic       [                 F_W-1:0]            stream_footprint            [NUM_STREAMS];
  logic       [          MSHR_CNT_W-1:0]            stream_quota                [NUM_STREAMS];
  logic       [          MSHR_CNT_W-1:0]            stream_reserve              [NUM_STREAMS];
  logic                                             err_seen_r                  [NUM_STREAMS];
  logic       [          CACHE_WAYS-1:0]            way_owned;
  logic       [          CACHE_WAYS-1:0]            way_claimed;
  logic       [            STREAM_W-1:0]            way_owner                   [ CACHE_WAYS];
  logic       [          CACHE_WAYS-1:0][SEQ_W-1:0] way_retired;
  logic       [          CACHE_WAYS-1:0]            inv_ways;
  logic       [               SET_W-1:0]            sweep_set;

  // PREFETCH QUEUE AND ISSUE
  logic                                             pf_push_ready;
  logic       [  $clog2(PF_DEPTH+1)-1:0]            pf_count;
  logic       [$clog2(FILL_DEPTH+1)-1:0]            fill_count;
  logic                                             pf_q_valid;
  pf_req_t                                          pf_q;
  logic                                             pf_clear;
  logic                                             pf_issue;
  logic       [              BANK_W-1:0]            pf_bank;
  logic       [               SET_W-1:0]            pf_set;
  logic       [                     1:0]            pf_wait_r;
  logic                                             rrq_room;
  logic       [           RRQ_CNT_W-1:0]            rrq_count;
  logic                                             rrq_push_ready;

  // EXECUTE LANES
  logic       [               SET_W-1:0]            ex_set                      [   EX_LANES];
  logic       [         CACHE_BANKS-1:0]            lane_bank;
  logic       [            EX_LANES-1:0]            lane_block_nxt;

  // TAG READ
  logic       [         CACHE_BANKS-1:0]            lk_valid;
  logic       [               SET_W-1:0]            lk_set                      [CACHE_BANKS];
  line_tag_t                                        lk_tag                      [CACHE_BANKS];
  logic       [            STREAM_W-1:0]            lk_stream                   [CACHE_BANKS];

  // DECISION STAGE
  logic       [            STREAM_W-1:0]            s1_stream_r                 [CACHE_BANKS];
  logic       [          CACHE_WAYS-1:0]            s1_mask                     [CACHE_BANKS];
  logic       [               SET_W-1:0]            s1_set                      [CACHE_BANKS];
  logic       [          TAG_WORD_W-1:0]            s1_word                     [CACHE_BANKS];
  logic       [          CACHE_WAYS-1:0]            s1_match                    [CACHE_BANKS];
  logic       [          CACHE_WAYS-1:0]            s1_valid                    [CACHE_BANKS];
  logic       [          CACHE_WAYS-1:0]            s1_pending                  [CACHE_BANKS];
  // The bank's own pin state is kept for its sweep; the pin rules use the holders.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [          CACHE_WAYS-1:0]            s1_pin                      [CACHE_BANKS];
  logic       [          CACHE_WAYS-1:0][SEQ_W-1:0] s1_pin_seq                  [CACHE_BANKS];
  /* verilator lint_on UNUSEDSIGNAL */
  holders_t                                         s1_holders                  [CACHE_BANKS];
  logic       [       SETS_PER_BANK-1:0]            s1_select_r                 [CACHE_BANKS];
  holders_t                                         retire_clear;
  logic       [          CACHE_WAYS-1:0]            inv_ways_r;
  logic       [              PLRU_W-1:0]            s1_plru                     [CACHE_BANKS];

  logic                                             pf_s1_valid_r;
  pf_req_t                                          pf_s1_r;
  logic       [              BANK_W-1:0]            pf_s1_bank_r;
  logic       [               SET_W-1:0]            pf_s1_set_r;

  // PREFETCH DECISION
  logic                                             pf_d2_valid;
  logic       [            STREAM_W-1:0]            pf_d2_stream;
  logic       [               SEQ_W-1:0]            pf_d2_seq;
  line_tag_t                                        pf_d2_tag;
  logic       [              ADDR_W-7:0]            pf_d2_line;  // line address
  logic       [              BANK_W-1:0]            pf_d2_bank;
  logic       [               SET_W-1:0]            pf_d2_set;
  logic       [              MSHR_W-1:0]            pf_d2_merge_idx;
  pf_status_e                                       pf_status;
  logic       [               WAY_W-1:0]            pf_way;
  logic       [               SEQ_W-1:0]            pf_pin_seq;
  logic       [           LOOKAHEAD-1:0]            pf_pin_slot;
  logic                                             takeover;
  logic       [           LOOKAHEAD-1:0]            lost;
  logic       [           LOOKAHEAD-1:0]            upd_slot_r;
  logic                                             lost_s2_r;
  logic                                             lost_r;
  logic       [           LOOKAHEAD-1:0]            lost_s2_slots_r;
  logic       [           LOOKAHEAD-1:0]            lost_slots_r;
  logic                                             freed_r                     [NUM_STREAMS];
  logic       [               SEQ_W-1:0]            retired_prev_r              [NUM_STREAMS];
  logic       [              PLRU_W-1:0]            pf_plru;
  logic                                             hit_done;
  logic       [         CACHE_BANKS-1:0]            upd_valid_r;
  logic       [               SET_W-1:0]            upd_set_r;
  logic                                             upd_alloc_r;
  logic       [               WAY_W-1:0]            upd_way_r;
  logic       [               SEQ_W-1:0]            upd_seq_r;
  logic       [              PLRU_W-1:0]            upd_plru_r;
  logic                                             alloc;
  logic                                             merge;
  logic                                             merge_held;
  logic       [          TAG_WORD_W-1:0]            pf_new_word;
  logic       [              MSHR_W-1:0]            free_idx;
  logic                                             alloc_ok                    [NUM_STREAMS];

  // TAG WRITE AND DATA READ STAGE
  logic       [         CACHE_BANKS-1:0]            tag_wr_valid_r;
  logic       [               SET_W-1:0]            tag_wr_set_r;
  logic       [          TAG_WORD_W-1:0]            tag_wr_word_r;
  logic       [         CACHE_BANKS-1:0]            data_rd_valid;
  logic       [         LINE_ADDR_W-1:0]            data_rd_addr                [CACHE_BANKS];
  logic       [              LINE_W-1:0]            bank_data                   [CACHE_BANKS];
  logic                                             rsp_s2_valid_r;
  pf_rsp_t                                          rsp_s2_r;
  logic                                             rsp_valid_r;
  pf_rsp_t                                          rsp_r;
  logic                                             rrq_push_r;
  rd_req_t                                          rrq_push_data_r;

  // FILLS
  // The MSHR's place is looked up for the fill at the head of the buffer, so
  // the port only feeds the buffer; held MSHRs never change their place.
  logic                                             fill_held;
  logic       [            STREAM_W-1:0]            fill_stream;
  logic       [              BANK_W-1:0]            fill_bank;
  logic       [               SET_W-1:0]            fill_set;
  logic       [               WAY_W-1:0]            fill_way;
  logic                                             fill_q_valid;
  rd_fill_t                                         fill_q;
  logic                                             fill_write;
  logic                                             fill_push_ready;

  // PORT ENABLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // STREAM SETTINGS AND WAYS
  kv_cache_ways u_ways (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stream_cfg (i_stream_cfg),
      .i_frame      (i_frame),
      .i_invalidate (i_invalidate),
      .i_retired_seq(i_retired_seq),
      .o_mask       (stream_mask),
      .o_retired    (stream_retired),
      .o_footprint  (stream_footprint),
      .o_quota      (stream_quota),
      .o_inv_ways   (inv_ways),
      .o_way_owned  (way_owned),
      .o_way_claimed(way_claimed),
      .o_way_owner  (way_owner),
      .o_way_retired(way_retired),
      .o_sweep_set  (sweep_set)
  );

  // The MSHR reserve kept apart for a stream is the one the scheduler says it
  // holds, not the one its active bank names, because an idle or waiting
  // stream's bank can still name a reserve that was never granted or was
  // already given up. The MSHR file registers the unused reserve itself, so
  // it takes the held reserves straight from the port.
  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      stream_reserve[n] = i_reserve_held[n];
    end
  end

  // PREFETCH QUEUE
  kv_fifo #(
      .WIDTH($bits(pf_req_t)),
      .DEPTH(PF_DEPTH)
  ) u_pf_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_pf_valid && o_pf_ready),
      .o_push_ready(pf_push_ready),
      .i_push_data (i_pf),
      .o_pop_valid (pf_q_valid),
      .i_pop_ready (pf_issue),
      .o_pop_data  (pf_q),
      .o_count     (pf_count)
  );

  assign o_pf_ready = run_r && pf_push_ready;

  // PREFETCH ISSUE
  // A prefetch takes a bank that no lane takes in this cycle and whose tag
  // word is not written. After yielding to lanes for a while it reserves the
  // bank, which holds back the one lane that reaches it for a cycle.
  assign pf_bank = line_bank(pf_q.tag.row[2:0], pf_q.tag.col[0]);
  assign pf_set = line_set(pf_q.tag);
  assign rrq_room = (32'(rrq_count) + 32'(pf_s1_valid_r) + 32'(pf_d2_valid) + 32'(rrq_push_r)) < RRQ_DEPTH;
  // A lookup changes its set's line state only in the cycle after its
  // decision, so a prefetch waits while one of the same set is being classified
  // or decided. Lookups of a row alternate between two banks and never meet
  // one set, so this costs a walk nothing.
  // Only the lane term comes from the ports, so it is applied last.
  assign pf_clear = pf_q_valid && rrq_room && !tag_wr_valid_r[pf_bank]
                 && !(pf_s1_valid_r && (pf_s1_bank_r == pf_bank) && (pf_s1_set_r == pf_set))
                 && !(pf_d2_valid && (pf_d2_bank == pf_bank) && (pf_d2_set == pf_set));
  assign pf_issue = pf_clear && !lane_bank[pf_bank];

  always_comb begin
    lane_block_nxt = '0;
    if (alloc) begin
      lane_block_nxt[pf_d2_bank[1:0]] = 1'b1;
    end
    if (pf_q_valid && !pf_issue && (pf_wait_r == 2'(PF_PATIENCE))) begin
      lane_block_nxt[pf_bank[1:0]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_wait_r <= '0;
    end else begin
      if (pf_issue || !pf_q_valid) begin
        pf_wait_r <= '0;
      end else if (lane_bank[pf_bank] && (pf_wait_r != 2'(PF_PATIENCE))) begin
        pf_wait_r <= pf_wait_r + 1'b1;
      end
    end
  end

  // TAG READ
  always_comb begin
    for (int b = 0; b < CACHE_BANKS; b++) begin
      // a lane that takes the bank reads it in any case
      lk_valid[b]  = lane_bank[b] || (pf_clear && (pf_bank == BANK_W'(b)));
      lk_set[b]    = pf_set;
      lk_tag[b]    = pf_q.tag;
      lk_stream[b] = pf_q.stream;
      if (lane_bank[b]) begin
        lk_set[b]    = ex_set[b%EX_LANES];
        lk_tag[b]    = i_ex_req[b%EX_LANES].tag;
        lk_stream[b] = i_ex_req[b%EX_LANES].stream;
      end
    end
  end

  // BANKS
  for (genvar b = 0; b < CACHE_BANKS; b++) begin : g_bank
    assign s1_mask[b] = stream_mask[s1_stream_r[b]];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_stream_r[b] <= '0;
      end else begin
        s1_stream_r[b] <= lk_stream[b];
      end
    end

    // The holder masks are read with a decoded copy of the bank's set register, so that their
    // read does not wait for the decode of the set that also selects the line state. A set past
    // the bank decodes to none and reads as held by nobody.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_select_r[b] <= '0;
      end else begin
        for (int s = 0; s < SETS_PER_BANK; s++) begin
          s1_select_r[b][s] <= (lk_set[b] == SET_W'(s));
        end
      end
    end

    kv_cache_bank u_bank (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_lk_valid     (lk_valid[b]),
        .i_lk_set       (lk_set[b]),
        .i_lk_tag       (lk_tag[b]),
        .i_s1_mask      (s1_mask[b]),
        .o_s1_set       (s1_set[b]),
        .o_s1_word      (s1_word[b]),
        .o_s1_match     (s1_match[b]),
        .o_s1_valid     (s1_valid[b]),
        .o_s1_pending   (s1_pending[b]),
        .o_s1_pin       (s1_pin[b]),
        .o_s1_pin_seq   (s1_pin_seq[b]),
        .o_s1_plru      (s1_plru[b]),
        .i_upd_valid    (upd_valid_r[b]),
        .i_upd_set      (upd_set_r),
        .i_upd_alloc    (upd_alloc_r),
        .i_upd_way      (upd_way_r),
        .i_upd_seq      (upd_seq_r),
        .i_upd_plru     (upd_plru_r),
        .i_tag_wr_valid (tag_wr_valid_r[b]),
        .i_tag_wr_set   (tag_wr_set_r),
        .i_tag_wr_word  (tag_wr_word_r),
        .i_data_rd_valid(data_rd_valid[b]),
        .i_data_rd_addr (data_rd_addr[b]),
        .o_data         (bank_data[b]),
        .i_fill_valid   (fill_write && (fill_bank == BANK_W'(b))),
        .i_fill_error   (fill_q.error),
        .i_fill_set     (fill_set),
        .i_fill_way     (fill_way),
        .i_fill_data    (fill_q.data),
        .i_inv_ways     (inv_ways),
        .i_sweep_set    (sweep_set),
        .i_way_owned    (way_owned),
        .i_way_retired  (way_retired)
    );

    kv_cache_pins u_pins (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_s1_select   (s1_select_r[b]),
        .o_s1_holders  (s1_holders[b]),
        .i_upd_valid   (upd_valid_r[b]),
        .i_upd_set     (upd_set_r),
        .i_upd_way     (upd_way_r),
        .i_upd_alloc   (upd_alloc_r),
        .i_upd_slot    (upd_slot_r),
        .i_err_valid   (fill_write && fill_q.error && (fill_bank == BANK_W'(b))),
        .i_err_set     (fill_set),
        .i_err_way     (fill_way),
        .i_inv_ways    (inv_ways_r),
        .i_retire_clear(retire_clear)
    );
  end

  // The holders of invalidated ways are cleared a cycle late, because the
  // clear reaches every set. No lookup of the stream is in flight then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_ways_r <= '0;
    end else begin
      inv_ways_r <= inv_ways;
    end
  end

  // RETIREMENT
  // Each way clears the slots that its owner retires, in the cycle in which
  // the registered count moves on. The slots are found a cycle early from the
  // port and registered, because the clear fans out to every set of the way.
  // A jump of the count, at a drain, clears every slot it passed.
  // The slots are found per stream and then steered to the ways, so the port
  // meets only the count compare and the way's owner select.
  logic [LOOKAHEAD-1:0] stream_clear[NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [SEQ_W-1:0] passed;
      passed = i_retired_seq[n] - stream_retired[n];
      for (int k = 0; k < LOOKAHEAD; k++) begin
        stream_clear[n][k] = (passed >= SEQ_W'(LOOKAHEAD))
            || (SEQ_W'(SLOT_W'(SLOT_W'(k) - stream_retired[n][SLOT_W-1:0])) < passed);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_clear <= '0;
    end else begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        retire_clear[w] <= stream_clear[way_owner[w]];
      end
    end
  end

  // EXECUTE LANES
  kv_cache_lanes u_lanes (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (run_r),
      .i_ex_valid     (i_ex_valid),
      .o_ex_ready     (o_ex_ready),
      .i_ex_req       (i_ex_req),
      .o_ex_rsp_valid (o_ex_rsp_valid),
      .o_ex_rsp       (o_ex_rsp),
      .o_ex_miss      (o_ex_miss),
      .i_block_nxt    (lane_block_nxt),
      .o_lane_bank    (lane_bank),
      .o_ex_set       (ex_set),
      .i_s1_match     (s1_match),
      .i_s1_pending   (s1_pending),
      .i_s1_set       (s1_set),
      .o_data_rd_valid(data_rd_valid),
      .o_data_rd_addr (data_rd_addr),
      .i_bank_data    (bank_data)
  );

  // PREFETCH DECISION
  kv_cache_decide u_decide (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_retired      (stream_retired),
      .i_footprint    (stream_footprint),
      .i_s1_valid     (pf_s1_valid_r),
      .i_s1           (pf_s1_r),
      .i_s1_bank      (pf_s1_bank_r),
      .i_s1_mask      (s1_mask),
      .i_s1_set       (s1_set),
      .i_s1_word      (s1_word),
      .i_s1_match     (s1_match),
      .i_s1_valid_ways(s1_valid),
      .i_s1_pending   (s1_pending),
      .i_s1_holders   (s1_holders),
      .i_s1_plru      (s1_plru),
      .i_alloc_ok     (alloc_ok),
      .i_free_idx     (free_idx),
      .i_merge_held   (merge_held),
      .o_d2_valid     (pf_d2_valid),
      .o_d2_stream    (pf_d2_stream),
      .o_d2_seq       (pf_d2_seq),
      .o_d2_tag       (pf_d2_tag),
      .o_d2_line      (pf_d2_line),
      .o_d2_bank      (pf_d2_bank),
      .o_d2_set       (pf_d2_set),
      .o_d2_merge_idx (pf_d2_merge_idx),
      .o_status       (pf_status),
      .o_hit          (hit_done),
      .o_alloc        (alloc),
      .o_merge        (merge),
      .o_way          (pf_way),
      .o_pin_seq      (pf_pin_seq),
      .o_pin_slot     (pf_pin_slot),
      .o_plru         (pf_plru),
      .o_new_word     (pf_new_word),
      .o_takeover     (takeover),
      .o_lost         (lost)
  );

  // LINE STATE UPDATE
  // The decision is registered and written into its bank in the next cycle.
  // The update fields are reset and taken only from a decision that writes, so a netlist started
  // from unknown values never offers the banks an unknown way, set or PLRU.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= '0;
      upd_set_r   <= '0;
      upd_alloc_r <= 1'b0;
      upd_way_r   <= '0;
      upd_seq_r   <= '0;
      upd_slot_r  <= '0;
      upd_plru_r  <= '0;
    end else begin
      upd_valid_r <= '0;
      if (hit_done || alloc) begin
        upd_valid_r[pf_d2_bank] <= 1'b1;
        upd_set_r               <= pf_d2_set;
        upd_alloc_r             <= alloc;
        upd_way_r               <= pf_way;
        upd_seq_r               <= pf_pin_seq;
        upd_slot_r              <= pf_pin_slot;
        upd_plru_r              <= pf_plru;
      end
    end
  end

  // MSHR FILE
  kv_cache_mshr u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_quota        (stream_quota),
      .i_reserve      (stream_reserve),
      .o_free_idx     (free_idx),
      .o_alloc_ok     (alloc_ok),
      .i_alloc        (alloc),
      .i_alloc_stream (pf_d2_stream),
      .i_alloc_seq    (pf_d2_seq),
      .i_alloc_bank   (pf_d2_bank),
      .i_alloc_set    (pf_d2_set),
      .i_alloc_way    (pf_way),
      .i_merge        (merge),
      .i_merge_idx    (pf_d2_merge_idx),
      .o_merge_held   (merge_held),
      .i_merge_seq    (pf_d2_seq),
      .i_merge_retired(stream_retired[pf_d2_stream]),
      .i_fill_idx     (fill_q.mshr),
      .o_fill_held    (fill_held),
      .o_fill_stream  (fill_stream),
      .o_fill_bank    (fill_bank),
      .o_fill_set     (fill_set),
      .o_fill_way     (fill_way),
      .i_free         (fill_write),
      .i_free_idx     (fill_q.mshr),
      .o_fill_busy    (o_fill_busy),
      .o_mshr_busy    (o_mshr_busy)
  );

  // Chroma row l counts as released once luma row 2l + 1 is.
  logic [ROW_CNT_W-1:0] line_need;

  assign line_need = (pf_d2_tag.plane == PLANE_CHROMA) ? ROW_CNT_W'({pf_d2_tag.row, 1'b0}) + ROW_CNT_W'(2)
                                                       : ROW_CNT_W'(pf_d2_tag.row) + 1'b1;

  // PIPELINE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_s1_valid_r  <= 1'b0;
      tag_wr_valid_r <= '0;
      rsp_s2_valid_r <= 1'b0;
      rsp_valid_r    <= 1'b0;
      rrq_push_r     <= 1'b0;
      lost_s2_r      <= 1'b0;
      lost_r         <= 1'b0;
    end else begin
      pf_s1_valid_r  <= pf_issue;

      tag_wr_valid_r <= '0;
      if (alloc) begin
        tag_wr_valid_r[pf_d2_bank] <= 1'b1;
      end
      rsp_s2_valid_r <= pf_d2_valid;
      rsp_valid_r    <= rsp_s2_valid_r;
      rrq_push_r     <= alloc;
      lost_s2_r      <= takeover;
      lost_r         <= lost_s2_r;

    end
  end

  always_ff @(posedge i_clk) begin
    // Loaded whenever the head may issue; pf_s1_valid_r says whether it did.
    if (pf_clear) begin
      pf_s1_r      <= pf_q;
      pf_s1_bank_r <= pf_bank;
      pf_s1_set_r  <= pf_set;
    end
    if (alloc) begin
      tag_wr_set_r           <= pf_d2_set;
      tag_wr_word_r          <= pf_new_word;
      rrq_push_data_r.mshr   <= free_idx;
      rrq_push_data_r.stream <= pf_d2_stream;
      rrq_push_data_r.addr   <= {pf_d2_line, 6'd0};
      rrq_push_data_r.need   <= line_need;
    end
    rsp_s2_r.stream <= pf_d2_stream;
    rsp_s2_r.seq    <= pf_d2_seq;
    rsp_s2_r.tag    <= pf_d2_tag;
    rsp_s2_r.status <= pf_status;
    rsp_r           <= rsp_s2_r;
    lost_s2_slots_r <= lost;
    lost_slots_r    <= lost_s2_slots_r;
  end

  // The answer leaves one stage after the decision, so the MSHR it took is
  // already visible on o_fill_busy.
  assign o_pf_rsp_valid   = rsp_valid_r;
  assign o_pf_rsp         = rsp_r;

  // TAKEOVERS AND FREED WAYS
  // The blocks that lost a line are named with the answer of the takeover, on
  // the same stream. A way is freed for younger blocks only by a retirement,
  // which clears its slot, or by an error fill; both are told a cycle after
  // the holders change, which is two cycles after the fill for an error.
  logic err_fill_r[NUM_STREAMS];
  assign o_pf_lost_valid  = lost_r;
  assign o_pf_lost_stream = rsp_r.stream;
  assign o_pf_lost_slots  = lost_slots_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        freed_r[n]        <= 1'b0;
        err_fill_r[n]     <= 1'b0;
        retired_prev_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        retired_prev_r[n] <= stream_retired[n];
        err_fill_r[n]     <= fill_write && fill_q.error && (fill_stream == STREAM_W'(n));
        freed_r[n]        <= (stream_retired[n] != retired_prev_r[n]) || err_fill_r[n];
      end
    end
  end

  assign o_pf_freed = freed_r;

  // READ REQUESTS
  kv_fifo #(
      .WIDTH($bits(rd_req_t)),
      .DEPTH(RRQ_DEPTH)
  ) u_rrq_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rrq_push_r),
      .o_push_ready(rrq_push_ready),
      .i_push_data (rrq_push_data_r),
      .o_pop_valid (o_rrq_valid),
      .i_pop_ready (i_rrq_ready),
      .o_pop_data  (o_rrq),
      .o_count     (rrq_count)
  );

  // FILLS
  // A good fill waits in the buffer for a cycle in which its bank's data RAM
  // is not read; an error fill writes no data and never waits.
  kv_fifo #(
      .WIDTH($bits(rd_fill_t)),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_fill_valid && o_fill_ready),
      .o_push_ready(fill_push_ready),
      .i_push_data (i_fill),
      .o_pop_valid (fill_q_valid),
      .i_pop_ready (fill_write),
      .o_pop_data  (fill_q),
      .o_count     (fill_count)
  );

  assign o_fill_ready = run_r && fill_push_ready;
  assign fill_write   = fill_q_valid && (fill_q.error || !data_rd_valid[fill_bank]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        err_seen_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_invalidate[n]) begin
          err_seen_r[n] <= 1'b0;
        end else if (fill_write && fill_q.error && (fill_stream == STREAM_W'(n))) begin
          err_seen_r[n] <= 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The scheduler grants reserves only while they fit in the MSHR file.
  function automatic int reserve_sum();
    int sum;
    sum = 0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      sum += int'(i_reserve_held[n]);
    end
    return sum;
  endfunction

  a_reserve_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_sum() <= NUM_MSHRS);
  a_rrq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rrq_push_r |-> rrq_push_ready);
  a_fill_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_q_valid |-> fill_held);
  a_pf_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pf_issue |=> ##2 rsp_s2_valid_r ##1 o_pf_rsp_valid);
  a_queue_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(pf_count) <= PF_DEPTH && int'(fill_count) <= FILL_DEPTH);
  // No stream fills another stream's ways.
  a_alloc_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> way_claimed[pf_way] && (way_owner[pf_way] == pf_d2_stream));

  // Losers are named with the takeover's answer, on its stream, and never
  // include the taker.
  a_lost_with_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pf_lost_valid |-> o_pf_rsp_valid && (o_pf_rsp.status == PF_DONE) && (o_pf_lost_slots != '0)
        && !o_pf_lost_slots[o_pf_rsp.seq[SLOT_W-1:0]]);

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_stream_assert
    a_ex_no_miss :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ex_miss[n] |-> err_seen_r[n]);
    a_invalidate_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_invalidate[n] |-> !o_mshr_busy[n]);
  end
`endif

endmodule
