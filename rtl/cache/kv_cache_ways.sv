// Stream settings, way ownership and pin sweep of the tile cache.
module kv_cache_ways
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input stream_cfg_t             i_stream_cfg [NUM_STREAMS],
    input frame_t                  i_frame      [NUM_STREAMS],
    input logic                    i_invalidate [NUM_STREAMS],
    input logic        [SEQ_W-1:0] i_retired_seq[NUM_STREAMS],

    // registered settings of each stream
    output logic [CACHE_WAYS-1:0] o_mask     [NUM_STREAMS],
    output logic [     SEQ_W-1:0] o_retired  [NUM_STREAMS],
    output logic [       F_W-1:0] o_footprint[NUM_STREAMS],
    output logic [MSHR_CNT_W-1:0] o_quota    [NUM_STREAMS],

    // ways
    output logic [CACHE_WAYS-1:0]            o_inv_ways,                 // emptied in this cycle
    output logic [CACHE_WAYS-1:0]            o_way_owned,                // owner enabled
    output logic [CACHE_WAYS-1:0]            o_way_claimed,              // owner known
    output logic [  STREAM_W-1:0]            o_way_owner  [CACHE_WAYS],
    output logic [CACHE_WAYS-1:0][SEQ_W-1:0] o_way_retired,              // owner's retirement
    output logic [     SET_W-1:0]            o_sweep_set
);

  logic                  enable_r    [NUM_STREAMS];
  logic [CACHE_WAYS-1:0] mask_r      [NUM_STREAMS];
  logic [     SEQ_W-1:0] retired_r   [NUM_STREAMS];
  logic [       F_W-1:0] footprint_r [NUM_STREAMS];
  logic [MSHR_CNT_W-1:0] quota_r     [NUM_STREAMS];
  logic [CACHE_WAYS-1:0] way_taken_r;
  logic [  STREAM_W-1:0] way_taker_r [ CACHE_WAYS];
  logic [CACHE_WAYS-1:0] way_named_r;
  logic [  STREAM_W-1:0] way_namer_r [ CACHE_WAYS];
  logic [  STREAM_W-1:0] way_owner   [ CACHE_WAYS];
  logic [     SET_W-1:0] sweep_set_r;

  // STREAM SETTINGS
  // Settings and retirement are taken through a register; a retirement seen a
  // cycle late only keeps a pin live for that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        enable_r[n]    <= 1'b0;
        mask_r[n]      <= '0;
        retired_r[n]   <= '0;
        footprint_r[n] <= F_W'(1);
        quota_r[n]     <= '0;
      end
      way_taken_r <= '0;
      way_named_r <= '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        way_taker_r[w] <= '0;
        way_namer_r[w] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        enable_r[n]    <= i_stream_cfg[n].enable;
        mask_r[n]      <= i_stream_cfg[n].way_mask;
        retired_r[n]   <= i_retired_seq[n];
        footprint_r[n] <= i_frame[n].footprint;
        quota_r[n]     <= i_stream_cfg[n].mshr_quota;
      end
      // A way changes holder only at a frame begin, so its owner is the stream
      // whose invalidation cleared it last. Active banks can name a way twice
      // while a stream waits or a handover is under way. Until its first
      // invalidation after reset, a way holds no pin of a frame, and the
      // lowest enabled stream whose active bank names it stands in as owner.
      for (int w = 0; w < CACHE_WAYS; w++) begin
        way_named_r[w] <= 1'b0;
        for (int n = NUM_STREAMS - 1; n >= 0; n--) begin
          if (i_stream_cfg[n].enable && i_stream_cfg[n].way_mask[w]) begin
            way_named_r[w] <= 1'b1;
            way_namer_r[w] <= STREAM_W'(n);
          end
        end
        for (int n = 0; n < NUM_STREAMS; n++) begin
          if (i_invalidate[n] && i_stream_cfg[n].way_mask[w]) begin
            way_taken_r[w] <= 1'b1;
            way_taker_r[w] <= STREAM_W'(n);
          end
        end
      end
    end
  end

  always_comb begin
    o_inv_ways = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (i_invalidate[n]) begin
        o_inv_ways = o_inv_ways | i_stream_cfg[n].way_mask;
      end
    end
    for (int w = 0; w < CACHE_WAYS; w++) begin
      way_owner[w] = way_taken_r[w] ? way_taker_r[w] : way_namer_r[w];
      o_way_owned[w] = way_taken_r[w] ? enable_r[way_taker_r[w]] : way_named_r[w];
      o_way_retired[w] = retired_r[way_owner[w]];
      o_way_claimed[w] = way_taken_r[w] || way_named_r[w];
    end
  end

  // PIN SWEEP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_set_r <= '0;
    end else if (sweep_set_r == SET_W'(SETS_PER_BANK - 1)) begin
      sweep_set_r <= '0;
    end else begin
      sweep_set_r <= sweep_set_r + 1'b1;
    end
  end

  assign o_mask      = mask_r;
  assign o_retired   = retired_r;
  assign o_footprint = footprint_r;
  assign o_quota     = quota_r;
  assign o_way_owner = way_owner;
  assign o_sweep_set = sweep_set_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A way's owner, whether or not an abort has cleared its enable since.
  function automatic logic owns(logic [STREAM_W-1:0] n, logic [WAY_W-1:0] w);
    return way_taken_r[w] ? (way_taker_r[w] == n) : (way_named_r[w] && (way_namer_r[w] == n));
  endfunction

  // No way is held by two streams: a running stream owns every way of its
  // active mask (from the cycle after its invalidation), and invalidations of
  // one cycle never share a way. Active masks of idle streams may overlap.
  function automatic logic ways_exclusive();
    logic [CACHE_WAYS-1:0] inv_seen;
    inv_seen = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (i_invalidate[n]) begin
        if ((inv_seen & i_stream_cfg[n].way_mask) != '0) begin
          return 1'b0;
        end
        inv_seen = inv_seen | i_stream_cfg[n].way_mask;
      end else if (i_frame[n].running) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          if (i_stream_cfg[n].way_mask[w] && !owns(STREAM_W'(n), WAY_W'(w))) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  a_way_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ways_exclusive());
`endif

endmodule
