// Walk choice of the planner: walkable blocks, the oldest block of each stream and the pick.
module kv_plan_choice
  import kv_pkg::*;
  import kv_plan_pkg::*;
#(
    localparam int SLOTS = LOOKAHEAD,
    localparam int SLOT_IDX_W = SLOT_W
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input stream_cfg_t                 i_stream_cfg [NUM_STREAMS],
    input logic                        i_stream_drop[NUM_STREAMS],
    input logic        [ROW_CNT_W-1:0] i_rows_avail [NUM_STREAMS],  // registered count
    input logic        [    SLOTS-1:0] i_oldest_from[NUM_STREAMS],  // slots at or after the oldest

    // slot state
    input logic                    i_slot_valid[NUM_STREAMS][SLOTS],
    input logic                    i_fp_ready  [NUM_STREAMS][SLOTS],
    input logic                    i_issued    [NUM_STREAMS][SLOTS],
    input logic                    i_retry     [NUM_STREAMS][SLOTS],
    input logic                    i_wait      [NUM_STREAMS][SLOTS],
    input logic                    i_lost      [NUM_STREAMS][SLOTS],
    input logic                    i_retried   [NUM_STREAMS][SLOTS],
    input logic                    i_rewound   [NUM_STREAMS][SLOTS],
    input logic    [TRK_CNT_W-1:0] i_inflight  [NUM_STREAMS][SLOTS],
    input cursor_t                 i_cursor    [NUM_STREAMS][SLOTS],
    input logic                    i_hold      [NUM_STREAMS],
    input logic                    i_fp_err    [NUM_STREAMS],

    // slots held by the walk engine
    input logic                  i_act_valid,
    input logic [  STREAM_W-1:0] i_act_stream,
    input logic [SLOT_IDX_W-1:0] i_act_slot,
    input logic                  i_load_valid,
    input logic [  STREAM_W-1:0] i_load_stream,
    input logic [SLOT_IDX_W-1:0] i_load_slot,
    input logic                  i_wb_valid,
    input logic [  STREAM_W-1:0] i_wb_stream,
    input logic [SLOT_IDX_W-1:0] i_wb_slot,
    input logic                  i_wb_seen,
    input logic [  STREAM_W-1:0] i_wb_seen_stream,
    input logic [SLOT_IDX_W-1:0] i_wb_seen_slot,

    // refused line on its way to the cursor store
    input logic                  i_refuse_valid,
    input logic [  STREAM_W-1:0] i_refuse_stream,
    input logic [SLOT_IDX_W-1:0] i_refuse_slot,
    input logic                  i_refuse_ready,

    input logic [STREAM_W-1:0] i_walk_rr,

    output logic                  o_walkable [NUM_STREAMS][SLOTS],
    output logic                  o_ready_row[NUM_STREAMS][SLOTS],
    output logic                  o_is_oldest[NUM_STREAMS][SLOTS],
    output logic                  o_oldest_ok[NUM_STREAMS],
    output logic [SLOT_IDX_W-1:0] o_oldest   [NUM_STREAMS],
    output logic                  o_row_wait [NUM_STREAMS],

    // the pick, registered by the engine
    output logic                  o_sel_found,
    output logic [  STREAM_W-1:0] o_sel_stream,
    output logic [SLOT_IDX_W-1:0] o_sel_slot
);

  // WALK CANDIDATES
  logic walk_slot[NUM_STREAMS][SLOTS];  // without the terms of the whole stream
  logic stream_ok[NUM_STREAMS];
  logic waiting[NUM_STREAMS][SLOTS];
  logic ready_row_r[NUM_STREAMS][SLOTS];  // row under the cursor released, a cycle old
  logic [SLOTS-1:0] oldest_hot_r[NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        o_is_oldest[n][s] = oldest_hot_r[n][s];
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      stream_ok[n] = !i_hold[n] && !i_fp_err[n] && !i_stream_drop[n];
      for (int s = 0; s < SLOTS; s++) begin
        logic engaged;
        engaged = (i_act_valid && (i_act_stream == STREAM_W'(n)) && (i_act_slot == SLOT_IDX_W'(s)))
               || (i_wb_valid && (i_wb_stream == STREAM_W'(n)) && (i_wb_slot == SLOT_IDX_W'(s)))
               || (i_wb_seen && (i_wb_seen_stream == STREAM_W'(n)) && (i_wb_seen_slot == SLOT_IDX_W'(s)))
               || (i_load_valid && (i_load_stream == STREAM_W'(n)) && (i_load_slot == SLOT_IDX_W'(s)));
        if (i_refuse_valid && (i_refuse_stream == STREAM_W'(n)) && (i_refuse_slot == SLOT_IDX_W'(s))) begin
          o_ready_row[n][s] = i_refuse_ready;
        end else begin
          o_ready_row[n][s] = key_of(i_cursor[n][s].plane, i_cursor[n][s].luma_row,
                                     i_cursor[n][s].chroma_row) <= KEY_W'(i_rows_avail[n]);
        end
        walk_slot[n][s] = i_slot_valid[n][s] && i_fp_ready[n][s] && (!i_issued[n][s] || i_lost[n][s])
                       && !i_retry[n][s] && !(i_wait[n][s] && !oldest_hot_r[n][s]) && !i_rewound[n][s]
                       && !(i_lost[n][s] && (i_inflight[n][s] != '0)) && !engaged && ready_row_r[n][s];
        o_walkable[n][s] = walk_slot[n][s] && stream_ok[n];
        waiting[n][s] = i_slot_valid[n][s] && i_fp_ready[n][s] && !i_issued[n][s] && !engaged
                     && !o_ready_row[n][s];
      end
    end
  end

  // The walk choice takes the row check a cycle late, which only delays it: a
  // slot stays engaged for a cycle after it took a cursor, and a walk checks its
  // row again in every step.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!i_rst_n) begin
          ready_row_r[n][s] <= 1'b0;
        end else begin
          ready_row_r[n][s] <= i_fp_ready[n][s] && o_ready_row[n][s];
        end
      end
    end
  end

  // The class of each stream is taken through a register for the walk choice,
  // because the bank port arrives late. A class changes only with the bank.
  logic preview_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        preview_r[n] <= i_stream_cfg[n].cls == CLASS_PREVIEW;
      end
    end
  end

  // PICK
  // Within a stream the oldest block that can be walked goes first. A stream
  // whose oldest candidate was refused before yields to every stream with a
  // new walk, PREVIEW streams first in each group, so one stream's retries
  // never hold off another stream's walks.
  logic [      SLOTS-1:0] cand_hot [NUM_STREAMS];
  logic [NUM_STREAMS-1:0] cand;
  logic [NUM_STREAMS-1:0] fresh;
  logic [NUM_STREAMS-1:0] preview;
  logic [ SLOT_IDX_W-1:0] cand_slot[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] sel_hot;

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [SLOTS-1:0] mask;
      logic [SLOTS-1:0] new_walk;
      for (int s = 0; s < SLOTS; s++) begin
        mask[s]     = walk_slot[n][s];
        new_walk[s] = !i_retried[n][s] || oldest_hot_r[n][s];
      end
      cand_hot[n]  = first_hot(mask, i_oldest_from[n]);
      cand[n]      = (cand_hot[n] != '0) && stream_ok[n];
      fresh[n]     = ((cand_hot[n] & new_walk) != '0) && stream_ok[n];
      cand_slot[n] = hot_slot(cand_hot[n]);
      preview[n]   = preview_r[n];
    end
  end

  always_comb begin
    logic [NUM_STREAMS-1:0] group_hot[4];
    group_hot[0] = turn_hot(fresh & preview, i_walk_rr);
    group_hot[1] = turn_hot(fresh, i_walk_rr);
    group_hot[2] = turn_hot(cand & preview, i_walk_rr);
    group_hot[3] = turn_hot(cand, i_walk_rr);
    sel_hot = '0;
    for (int group = 3; group >= 0; group--) begin
      if (group_hot[group] != '0) begin
        sel_hot = group_hot[group];
      end
    end
    o_sel_found  = cand != '0;
    o_sel_stream = hot_stream(sel_hot);
    o_sel_slot   = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_sel_slot = o_sel_slot | (sel_hot[n] ? cand_slot[n] : '0);
    end
  end

  // OLDEST BLOCK AND ROW WAIT
  logic [SLOTS-1:0] oldest_hot[NUM_STREAMS];
  logic             any_wait  [NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [SLOTS-1:0] mask;
      any_wait[n] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        mask[s]     = i_slot_valid[n][s];
        any_wait[n] = any_wait[n] || waiting[n][s];
      end
      oldest_hot[n] = first_hot(mask, i_oldest_from[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        oldest_hot_r[n] <= '0;
        o_oldest_ok[n]  <= 1'b0;
        o_oldest[n]     <= '0;
        o_row_wait[n]   <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        oldest_hot_r[n] <= oldest_hot[n];
        o_oldest_ok[n]  <= oldest_hot[n] != '0;
        o_oldest[n]     <= hot_slot(oldest_hot[n]);
        o_row_wait[n]   <= any_wait[n] && !i_stream_drop[n];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The one-hot searches give what the rotating search from the oldest
  // unretired slot gives.
  logic [SLOT_IDX_W-1:0] oldest_seq[NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      oldest_seq[n] = SLOT_IDX_W'(SLOTS - $countones(i_oldest_from[n]));
    end
  end

  logic                  ref_found;
  logic [  STREAM_W-1:0] ref_stream;
  logic [SLOT_IDX_W-1:0] ref_slot;

  always_comb begin
    logic [     SLOTS-1:0] mask;
    logic [  SLOT_IDX_W:0] pick;
    logic                  ref_cand     [NUM_STREAMS];
    logic                  ref_fresh    [NUM_STREAMS];
    logic [SLOT_IDX_W-1:0] ref_cand_slot[NUM_STREAMS];
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        mask[s] = o_walkable[n][s];
      end
      pick = first_from(mask, oldest_seq[n]);
      ref_cand[n] = pick[SLOT_IDX_W];
      ref_cand_slot[n] = pick[SLOT_IDX_W-1:0];
      ref_fresh[n]     = ref_cand[n] && (!i_retried[n][ref_cand_slot[n]]
                                         || oldest_hot_r[n][ref_cand_slot[n]]);
    end
    ref_found  = 1'b0;
    ref_stream = '0;
    for (int pass = 0; pass < 4; pass++) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic [STREAM_W-1:0] n;
        logic                eligible;
        n = i_walk_rr + STREAM_W'(k);
        eligible = (pass < 2) ? ref_fresh[n] : ref_cand[n];
        if (!ref_found && eligible && ((pass % 2 == 1) || preview_r[n])) begin
          ref_found  = 1'b1;
          ref_stream = n;
        end
      end
    end
    ref_slot = ref_cand_slot[ref_stream];
  end

  a_pick_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sel_found == ref_found)
    && (!ref_found || ((o_sel_stream == ref_stream) && (o_sel_slot == ref_slot))));

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_oldest_assert
    logic [   SLOTS-1:0] valid_mask;
    logic [SLOT_IDX_W:0] ref_oldest;

    always_comb begin
      for (int s = 0; s < SLOTS; s++) begin
        valid_mask[s] = i_slot_valid[n][s];
      end
    end

    assign ref_oldest = first_from(valid_mask, oldest_seq[n]);

    a_oldest_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((oldest_hot[n] != '0) == ref_oldest[SLOT_IDX_W])
      && (!ref_oldest[SLOT_IDX_W] || (hot_slot(
        oldest_hot[n]
    ) == ref_oldest[SLOT_IDX_W-1:0])));
    a_oldest_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(oldest_hot[n]));
  end
`endif

endmodule
