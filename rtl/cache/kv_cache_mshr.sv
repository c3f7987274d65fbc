// MSHR file of the tile cache: entries, free list, quota and reserve check.
module kv_cache_mshr
  import kv_pkg::*;
  import kv_cache_pkg::*;
#(
    parameter int NUM = NUM_MSHRS,  // power of two
    localparam int IDX_W = $clog2(NUM),
    localparam int CNT_W = $clog2(NUM + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [MSHR_CNT_W-1:0] i_quota  [NUM_STREAMS],
    input logic [MSHR_CNT_W-1:0] i_reserve[NUM_STREAMS],

    // allocation, decided in the cache's decision stage
    output logic [   IDX_W-1:0] o_free_idx,
    output logic                o_alloc_ok    [NUM_STREAMS],
    input  logic                i_alloc,
    input  logic [STREAM_W-1:0] i_alloc_stream,
    input  logic [   SEQ_W-1:0] i_alloc_seq,
    input  logic [  BANK_W-1:0] i_alloc_bank,
    input  logic [   SET_W-1:0] i_alloc_set,
    input  logic [   WAY_W-1:0] i_alloc_way,

    // merge of an older block into a pending line
    input  logic             i_merge,
    input  logic [IDX_W-1:0] i_merge_idx,
    output logic             o_merge_held,
    input  logic [SEQ_W-1:0] i_merge_seq,
    input  logic [SEQ_W-1:0] i_merge_retired,

    // fill
    input  logic [   IDX_W-1:0] i_fill_idx,
    output logic                o_fill_held,
    output logic [STREAM_W-1:0] o_fill_stream,
    output logic [  BANK_W-1:0] o_fill_bank,
    output logic [   SET_W-1:0] o_fill_set,
    output logic [   WAY_W-1:0] o_fill_way,
    input  logic                i_free,
    input  logic [   IDX_W-1:0] i_free_idx,

    // status
    output logic [LOOKAHEAD-1:0] o_fill_busy[NUM_STREAMS],
    output logic                 o_mshr_busy[NUM_STREAMS]
);

  localparam int SUM_W = MSHR_CNT_W + 2;
  localparam int VARIANTS = NUM_STREAMS + 1;

  // ENTRIES
  logic [     NUM-1:0] held_r;
  logic [STREAM_W-1:0] stream_r      [        NUM];
  logic [   SEQ_W-1:0] seq_r         [        NUM];
  logic [  BANK_W-1:0] bank_r        [        NUM];
  logic [   SET_W-1:0] set_r         [        NUM];
  logic [   WAY_W-1:0] way_r         [        NUM];

  // FREE LIST
  logic [   IDX_W-1:0] list_r        [        NUM];
  logic [   IDX_W-1:0] rd_ptr_r;
  logic [   IDX_W-1:0] wr_ptr_r;
  logic [   CNT_W-1:0] free_cnt_r;

  // COUNTS
  logic [   SUM_W-1:0] used_r        [NUM_STREAMS];
  logic                ok_r          [   VARIANTS] [NUM_STREAMS];
  logic                ok_nxt        [   VARIANTS] [NUM_STREAMS];
  logic                prev_alloc_r;
  logic [STREAM_W-1:0] prev_stream_r;

  assign o_free_idx   = list_r[rd_ptr_r];
  assign o_merge_held = held_r[i_merge_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM; i++) begin
        list_r[i] <= IDX_W'(i);
      end
      rd_ptr_r   <= '0;
      wr_ptr_r   <= '0;
      free_cnt_r <= CNT_W'(NUM);
    end else begin
      if (i_alloc) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (i_free) begin
        list_r[wr_ptr_r] <= i_free_idx;
        wr_ptr_r         <= wr_ptr_r + 1'b1;
      end
      if (i_alloc && !i_free) begin
        free_cnt_r <= free_cnt_r - 1'b1;
      end else if (i_free && !i_alloc) begin
        free_cnt_r <= free_cnt_r + 1'b1;
      end
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (i_alloc) begin
        held_r[o_free_idx] <= 1'b1;
      end
      if (i_free) begin
        held_r[i_free_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      stream_r[o_free_idx] <= i_alloc_stream;
      bank_r[o_free_idx]   <= i_alloc_bank;
      set_r[o_free_idx]    <= i_alloc_set;
      way_r[o_free_idx]    <= i_alloc_way;
      seq_r[o_free_idx]    <= i_alloc_seq;
    end
    if (i_merge && (seq_age(
            i_merge_seq, i_merge_retired
        ) < seq_age(
            seq_r[i_merge_idx], i_merge_retired
        ))) begin
      seq_r[i_merge_idx] <= i_merge_seq;
    end
  end

  // FILL LOOKUP
  assign o_fill_held   = held_r[i_fill_idx];
  assign o_fill_stream = stream_r[i_fill_idx];
  assign o_fill_bank   = bank_r[i_fill_idx];
  assign o_fill_set    = set_r[i_fill_idx];
  assign o_fill_way    = way_r[i_fill_idx];

  // QUOTA AND RESERVE
  // The check for the decision of the next cycle is computed here for each
  // stream that the decision of this cycle may charge, because that decision
  // settles too late to feed the counts. Fills of this cycle are left out.
  // The unused reserve of each stream is registered with its count, taking
  // the reserve from the port, so the check starts from registers and sees a
  // new reserve two cycles after the port does.
  logic [SUM_W-1:0] unused_r [NUM_STREAMS];
  logic [SUM_W-1:0] others   [NUM_STREAMS];
  logic             room     [NUM_STREAMS];  // free count above the others' unused reserve
  logic             room_one [NUM_STREAMS];  // the same with one MSHR fewer
  logic             under    [NUM_STREAMS];  // under quota
  logic             under_one[NUM_STREAMS];  // under quota after one more

  function automatic logic [SUM_W-1:0] unused_of(input logic [MSHR_CNT_W-1:0] reserve,
                                                 input logic [SUM_W-1:0] used);
    return (SUM_W'(reserve) > used) ? SUM_W'(reserve) - used : '0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        used_r[s]   <= '0;
        unused_r[s] <= '0;
      end
      prev_alloc_r  <= 1'b0;
      prev_stream_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        logic take;
        logic give;
        take = i_alloc && (i_alloc_stream == STREAM_W'(s));
        give = i_free && (stream_r[i_free_idx] == STREAM_W'(s));
        if (take && !give) begin
          used_r[s]   <= used_r[s] + 1'b1;
          unused_r[s] <= unused_of(i_reserve[s], used_r[s] + 1'b1);
        end else if (give && !take) begin
          used_r[s]   <= used_r[s] - 1'b1;
          unused_r[s] <= unused_of(i_reserve[s], used_r[s] - 1'b1);
        end else begin
          unused_r[s] <= unused_of(i_reserve[s], used_r[s]);
        end
      end
      prev_alloc_r  <= i_alloc;
      prev_stream_r <= i_alloc_stream;
    end
  end

  // An allocation by stream a lowers a's unused reserve by one while it is
  // not zero, so another stream's check either keeps the free count it had
  // against the same sum or loses one MSHR of it.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      others[s] = '0;
      for (int m = 0; m < NUM_STREAMS; m++) begin
        if (m != s) begin
          others[s] = others[s] + unused_r[m];
        end
      end
      room[s]      = SUM_W'(free_cnt_r) > others[s];
      room_one[s]  = SUM_W'(free_cnt_r) > others[s] + 1'b1;
      under[s]     = used_r[s] < SUM_W'(i_quota[s]);
      under_one[s] = used_r[s] + 1'b1 < SUM_W'(i_quota[s]);
    end

    for (int s = 0; s < NUM_STREAMS; s++) begin
      ok_nxt[0][s] = under[s] && room[s];
      for (int a = 0; a < NUM_STREAMS; a++) begin
        if (a == s) begin
          ok_nxt[a+1][s] = under_one[s] && room_one[s];
        end else begin
          ok_nxt[a+1][s] = under[s] && ((unused_r[a] != '0) ? room[s] : room_one[s]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < VARIANTS; v++) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          ok_r[v][s] <= 1'b0;
        end
      end
    end else begin
      ok_r <= ok_nxt;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_alloc_ok[s] = prev_alloc_r ? ok_r[int'(prev_stream_r)+1][s] : ok_r[0][s];
    end
  end

  // STATUS
  // Registered, so an entry shows one cycle after it is taken or changed, and
  // goes one cycle after it is freed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        o_fill_busy[s] <= '0;
        o_mshr_busy[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        logic [LOOKAHEAD-1:0] busy;
        busy = '0;
        for (int i = 0; i < NUM; i++) begin
          if (held_r[i] && (stream_r[i] == STREAM_W'(s))) begin
            busy[seq_r[i][SLOT_W-1:0]] = 1'b1;
          end
        end
        o_fill_busy[s] <= busy;
        o_mshr_busy[s] <= busy != '0;
      end
    end
  end

  // CHECKS
  // Every MSHR is either held or listed once among the free entries.
  function automatic logic listed_once();
    for (int i = 0; i < NUM; i++) begin
      int listed;
      listed = 0;
      for (int p = 0; p < NUM; p++) begin
        if ((CNT_W'(IDX_W'(IDX_W'(p) - rd_ptr_r)) < free_cnt_r) && (list_r[p] == IDX_W'(i))) begin
          listed++;
        end
      end
      if (listed + int'(held_r[i]) != 1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic counts_match();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      int held;
      held = 0;
      for (int i = 0; i < NUM; i++) begin
        if (held_r[i] && (stream_r[i] == STREAM_W'(s))) begin
          held++;
        end
      end
      if (int'(used_r[s]) != held) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (listed_once());
      assert (counts_match());
      assert (!i_alloc || (free_cnt_r != '0));
      assert (!i_alloc || (used_r[i_alloc_stream] < SUM_W'(i_quota[i_alloc_stream])));
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_listed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) listed_once());
  a_counts_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_match());

  // The check of a decision uses the reserves that the port had two cycles
  // before it, so a reserve that changes meanwhile counts from a later
  // decision on. The sums are signals, so the assertion samples them with the
  // counts of the decision cycle.
  logic [MSHR_CNT_W-1:0] reserve_seen_r[NUM_STREAMS];
  logic [MSHR_CNT_W-1:0] reserve_prev_r[NUM_STREAMS];
  logic [     SUM_W-1:0] others_unused [NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    reserve_seen_r <= i_reserve;
    reserve_prev_r <= reserve_seen_r;
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      others_unused[n] = '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if ((s != n) && (SUM_W'(reserve_prev_r[s]) > used_r[s])) begin
          others_unused[n] = others_unused[n] + SUM_W'(reserve_prev_r[s]) - used_r[s];
        end
      end
    end
  end

  a_alloc_from_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> (free_cnt_r != '0) && !held_r[o_free_idx]);
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> held_r[i_free_idx]);
  a_count_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_cnt_r) + $countones(
      held_r
  ) == NUM);
  a_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> used_r[i_alloc_stream] < SUM_W'(i_quota[i_alloc_stream]));
  a_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> SUM_W'(free_cnt_r) > others_unused[i_alloc_stream]);
  a_merge_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge |-> held_r[i_merge_idx]);
`endif

endmodule
