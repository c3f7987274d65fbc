// Per-lane queues of window line lookups, written one cycle after the tag compare.
module kv_rs_lanes
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stream_drop[NUM_STREAMS],

    // misses of the beat leaving the lookup stage
    input  logic                      i_push,
    input  logic                      i_live,
    input  logic      [LANE_CAND-1:0] i_miss [EX_LANES],
    input  lane_req_t                 i_req  [EX_LANES][LANE_CAND],
    input  logic      [          3:0] i_total[EX_LANES],
    output logic                      o_full,

    // cache lanes
    output logic    o_ex_valid[EX_LANES],
    input  logic    i_ex_ready[EX_LANES],
    output ex_req_t o_ex_req  [EX_LANES],

    // lookups of dropped streams, retired without a request
    output logic                         o_dead     [EX_LANES],
    output logic [WIN_ROW_W+WIN_COL_W:0] o_dead_slot[EX_LANES]   // {plane, row slot, column slot}
);

  localparam int CAND = LANE_CAND;

  // LANE QUEUES
  lane_req_t                          lane_mem_r  [EX_LANES]                      [LANE_DEPTH];
  logic      [$clog2(LANE_DEPTH)-1:0] lane_wr_r   [EX_LANES];
  logic      [$clog2(LANE_DEPTH)-1:0] lane_rd_r   [EX_LANES];
  logic      [        LANE_CNT_W-1:0] lane_cnt_r  [EX_LANES];  // reserved entries
  logic      [        LANE_CNT_W-1:0] lane_avail_r[EX_LANES];  // written entries
  logic                               lane_pop    [EX_LANES];
  logic      [        LANE_DEPTH-1:0] lane_live_r [EX_LANES];
  logic                               lane_dead   [EX_LANES];
  logic                               enq_valid_r;
  logic                               enq_live_r;
  logic      [              CAND-1:0] enq_miss_r  [EX_LANES];
  lane_req_t                          enq_req_r   [EX_LANES]                      [      CAND];
  logic      [                   3:0] enq_total_r [EX_LANES];

  // A lane takes a beat only with room for the most a beat can add, so the check does not wait
  // for the tag compare.
  always_comb begin
    o_full = 1'b0;
    for (int lane = 0; lane < EX_LANES; lane++) begin
      if (32'(lane_cnt_r[lane]) > LANE_DEPTH - CAND) begin
        o_full = 1'b1;
      end
    end
  end

  // ENQUEUE STAGE
  // The misses of a beat are written into the lanes in the cycle after it leaves the lookup stage,
  // which reserves their entries, so the tag compare and the queue write are in separate cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r <= 1'b0;
      enq_live_r  <= 1'b0;
    end else begin
      enq_valid_r <= i_push;
      if (i_push) begin
        enq_live_r <= i_live;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      enq_miss_r  <= i_miss;
      enq_req_r   <= i_req;
      enq_total_r <= i_total;
    end
  end

  // The head select drives every bit of the lookup port, so it is kept in copies that each select
  // one slice of the request.
  localparam int SEL_COPIES = 3;
  localparam int SLICE_W = ($bits(lane_req_t) + SEL_COPIES - 1) / SEL_COPIES;

  for (genvar lane = 0; lane < EX_LANES; lane++) begin : g_lane
    logic                       enq_write;
    lane_req_t                  head;
    logic                       head_live;
    lane_req_t                  dead_head;

    (* keep *)logic      [LANE_DEPTH-1:0] head_sel_r [SEL_COPIES];  // read pointer, one-hot
    // The slot of a dead lookup fans out to the slot flags of the loader, so it is selected by a
    // copy of its own and never loads the port.
    (* keep *)logic      [LANE_DEPTH-1:0] dead_sel_r;

    // head select as an and-or of the one-hot pointer, which keeps the port path short
    always_comb begin
      head      = '0;
      head_live = 1'b0;
      for (int entry = 0; entry < LANE_DEPTH; entry++) begin
        for (int b = 0; b < $bits(lane_req_t); b++) begin
          head[b] = head[b] | (lane_mem_r[lane][entry][b] & head_sel_r[b/SLICE_W][entry]);
        end
        head_live = head_live | (lane_live_r[lane][entry] & head_sel_r[0][entry]);
      end
    end

    always_comb begin
      dead_head = '0;
      for (int entry = 0; entry < LANE_DEPTH; entry++) begin
        if (dead_sel_r[entry]) begin
          dead_head = dead_head | lane_mem_r[lane][entry];
        end
      end
    end

    assign o_dead_slot[lane] = {dead_head.plane, dead_head.slot_row, dead_head.slot_col};

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < SEL_COPIES; k++) begin
        if (!i_rst_n) begin
          head_sel_r[k] <= LANE_DEPTH'(1);
        end else if (lane_pop[lane]) begin
          head_sel_r[k] <= {head_sel_r[k][LANE_DEPTH-2:0], head_sel_r[k][LANE_DEPTH-1]};
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dead_sel_r <= LANE_DEPTH'(1);
      end else if (lane_pop[lane]) begin
        dead_sel_r <= {dead_sel_r[LANE_DEPTH-2:0], dead_sel_r[LANE_DEPTH-1]};
      end
    end

    assign enq_write        = enq_valid_r && (enq_total_r[lane] != '0);
    assign o_ex_valid[lane] = (lane_avail_r[lane] != '0) && head_live;
    assign lane_dead[lane]  = (lane_avail_r[lane] != '0) && !head_live;
    assign lane_pop[lane]   = (o_ex_valid[lane] && i_ex_ready[lane]) || lane_dead[lane];
    always_comb begin
      o_ex_req[lane].stream     = head.stream;
      o_ex_req[lane].tag.source = head.source;
      o_ex_req[lane].tag.buffer = head.buffer;
      o_ex_req[lane].tag.plane  = head.plane;
      o_ex_req[lane].tag.row    = SRC_Y_W'(head.row);
      o_ex_req[lane].tag.col    = head.col;
      o_ex_req[lane].id         = EX_TAG_W'({head.plane, head.slot_row, head.slot_col});
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_wr_r[lane]    <= '0;
        lane_rd_r[lane]    <= '0;
        lane_cnt_r[lane]   <= '0;
        lane_avail_r[lane] <= '0;
      end else begin
        lane_wr_r[lane] <= lane_wr_r[lane] + (enq_valid_r ? enq_total_r[lane] : 4'd0);
        lane_rd_r[lane] <= lane_rd_r[lane] + 4'(lane_pop[lane]);
        lane_cnt_r[lane] <= lane_cnt_r[lane] + (i_push ? LANE_CNT_W'(i_total[lane]) : '0)
                          - LANE_CNT_W'(lane_pop[lane]);
        lane_avail_r[lane] <= lane_avail_r[lane]
                            + (enq_valid_r ? LANE_CNT_W'(enq_total_r[lane]) : '0)
                            - LANE_CNT_W'(lane_pop[lane]);
      end
    end

    // queue entry of each candidate, by its rank among the misses
    logic [$clog2(LANE_DEPTH)-1:0] cand_slot[CAND];

    always_comb begin
      logic [$clog2(LANE_DEPTH)-1:0] next;
      next = lane_wr_r[lane];
      for (int q = 0; q < CAND; q++) begin
        cand_slot[q] = next;
        next = next + $clog2(LANE_DEPTH)'(enq_miss_r[lane][q]);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int entry = 0; entry < LANE_DEPTH; entry++) begin
        for (int q = 0; q < CAND; q++) begin
          if (enq_write && enq_miss_r[lane][q] && (int'(cand_slot[q]) == entry)) begin
            lane_mem_r[lane][entry] <= enq_req_r[lane][q];
          end
        end
      end
    end

    // live flags
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_live_r[lane] <= '0;
      end else begin
        for (int entry = 0; entry < LANE_DEPTH; entry++) begin
          if (i_stream_drop[lane_mem_r[lane][entry].stream]) begin
            lane_live_r[lane][entry] <= 1'b0;
          end
          for (int q = 0; q < CAND; q++) begin
            if (enq_write && enq_miss_r[lane][q] && (int'(cand_slot[q]) == entry)) begin
              lane_live_r[lane][entry] <= enq_live_r && !i_stream_drop[enq_req_r[lane][q].stream];
            end
          end
        end
      end
    end
  end

  assign o_dead = lane_dead;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < EX_LANES; lane++) begin : g_lane_check
    // explicit copy instead of $stable, which one simulator samples wrongly on this struct
    ex_req_t req_prev_r;
    logic    req_held_r;
    // a request of a stream being dropped may be withdrawn
    always_ff @(posedge i_clk) begin
      req_prev_r <= o_ex_req[lane];
      req_held_r <= i_rst_n && o_ex_valid[lane] && !i_ex_ready[lane]
                 && !i_stream_drop[o_ex_req[lane].stream];
    end
    a_lane_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_cnt_r[lane] <= LANE_CNT_W'(LANE_DEPTH));
    a_lane_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_avail_r[lane] <= lane_cnt_r[lane]);
    for (genvar k = 0; k < SEL_COPIES; k++) begin : g_copy
      a_head_pointer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_lane[lane].head_sel_r[k] == (LANE_DEPTH'(1) << lane_rd_r[lane]));
    end
    a_dead_pointer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_lane[lane].dead_sel_r == (LANE_DEPTH'(1) << lane_rd_r[lane]));
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_held_r |-> o_ex_valid[lane] && (o_ex_req[lane] == req_prev_r));
    // no lookup of a stream in the cycle after its drop
    logic [NUM_STREAMS-1:0] drop_prev_r;
    always_ff @(posedge i_clk) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        drop_prev_r[n] <= i_stream_drop[n];
      end
    end
    a_no_lookup_after_drop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ex_valid[lane] |-> !drop_prev_r[o_ex_req[lane].stream]);
  end
`endif

endmodule
