// Execute lanes of the tile cache: acceptance, hit decision, data read and answers.
module kv_cache_lanes
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    // execute lookups
    input  logic    i_ex_valid    [   EX_LANES],
    output logic    o_ex_ready    [   EX_LANES],
    input  ex_req_t i_ex_req      [   EX_LANES],
    output logic    o_ex_rsp_valid[   EX_LANES],
    output ex_rsp_t o_ex_rsp      [   EX_LANES],
    output logic    o_ex_miss     [NUM_STREAMS],

    // bank access
    input  logic [   EX_LANES-1:0] i_block_nxt,           // lanes held back in the next cycle
    output logic [CACHE_BANKS-1:0] o_lane_bank,           // banks a lane takes in this cycle
    output logic [      SET_W-1:0] o_ex_set   [EX_LANES],

    // decision stage of the banks
    input logic [CACHE_WAYS-1:0] i_s1_match  [CACHE_BANKS],
    input logic [CACHE_WAYS-1:0] i_s1_pending[CACHE_BANKS],
    input logic [     SET_W-1:0] i_s1_set    [CACHE_BANKS],

    // data read of a hit, data one cycle later
    output logic [CACHE_BANKS-1:0] o_data_rd_valid,
    output logic [LINE_ADDR_W-1:0] o_data_rd_addr [CACHE_BANKS],
    input  logic [     LINE_W-1:0] i_bank_data    [CACHE_BANKS]
);

  logic [  BANK_W-1:0] ex_bank         [EX_LANES];
  logic                lane_take       [EX_LANES];
  logic [EX_LANES-1:0] lane_block_r;

  logic                lane_s1_valid_r [EX_LANES];
  logic [  BANK_W-1:0] lane_s1_bank_r  [EX_LANES];
  logic [EX_TAG_W-1:0] lane_s1_id_r    [EX_LANES];
  logic [STREAM_W-1:0] lane_s1_stream_r[EX_LANES];
  logic                lane_s1_hit     [EX_LANES];
  logic [   WAY_W-1:0] lane_s1_way     [EX_LANES];
  logic                lane_s2_valid_r [EX_LANES];
  logic [  BANK_W-1:0] lane_s2_bank_r  [EX_LANES];
  logic [EX_TAG_W-1:0] lane_s2_id_r    [EX_LANES];
  logic [STREAM_W-1:0] lane_s2_stream_r[EX_LANES];
  logic                lane_s2_miss_r  [EX_LANES];
  logic                lane_s3_valid_r [EX_LANES];
  logic [  BANK_W-1:0] lane_s3_bank_r  [EX_LANES];
  logic [EX_TAG_W-1:0] lane_s3_id_r    [EX_LANES];
  logic [STREAM_W-1:0] lane_s3_stream_r[EX_LANES];
  logic                lane_s3_miss_r  [EX_LANES];

  // ACCEPTANCE
  // Lane i only reaches banks i and i + 4, so lanes never meet in a bank and
  // a lane is held back only by a registered reservation.
  always_comb begin
    for (int i = 0; i < EX_LANES; i++) begin
      ex_bank[i]    = line_bank(i_ex_req[i].tag.row[2:0], i_ex_req[i].tag.col[0]);
      o_ex_set[i]   = line_set(i_ex_req[i].tag);
      o_ex_ready[i] = i_run && !lane_block_r[i];
      lane_take[i]  = i_ex_valid[i] && o_ex_ready[i];
    end
    for (int b = 0; b < CACHE_BANKS; b++) begin
      o_lane_bank[b] = lane_take[b%EX_LANES] && (ex_bank[b%EX_LANES][2] == b[2]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_block_r <= '0;
    end else begin
      lane_block_r <= i_block_nxt;
    end
  end

  // DECISION
  always_comb begin
    for (int i = 0; i < EX_LANES; i++) begin
      logic [CACHE_WAYS-1:0] ready_ways;
      ready_ways     = i_s1_match[lane_s1_bank_r[i]] & ~i_s1_pending[lane_s1_bank_r[i]];
      lane_s1_hit[i] = ready_ways != '0;
      lane_s1_way[i] = first_way(ready_ways);
    end
  end

  // PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_data_rd_valid <= '0;
      for (int i = 0; i < EX_LANES; i++) begin
        lane_s1_valid_r[i] <= 1'b0;
        lane_s2_valid_r[i] <= 1'b0;
        lane_s3_valid_r[i] <= 1'b0;
      end
    end else begin
      o_data_rd_valid <= '0;
      for (int i = 0; i < EX_LANES; i++) begin
        lane_s1_valid_r[i] <= lane_take[i];
        lane_s2_valid_r[i] <= lane_s1_valid_r[i];
        lane_s3_valid_r[i] <= lane_s2_valid_r[i];
        if (lane_s1_valid_r[i] && lane_s1_hit[i]) begin
          o_data_rd_valid[lane_s1_bank_r[i]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < EX_LANES; i++) begin
      if (lane_take[i]) begin
        lane_s1_bank_r[i]   <= ex_bank[i];
        lane_s1_id_r[i]     <= i_ex_req[i].id;
        lane_s1_stream_r[i] <= i_ex_req[i].stream;
      end
      if (lane_s1_valid_r[i] && lane_s1_hit[i]) begin
        o_data_rd_addr[lane_s1_bank_r[i]] <= {i_s1_set[lane_s1_bank_r[i]], lane_s1_way[i]};
      end
      lane_s2_bank_r[i]   <= lane_s1_bank_r[i];
      lane_s2_id_r[i]     <= lane_s1_id_r[i];
      lane_s2_stream_r[i] <= lane_s1_stream_r[i];
      lane_s2_miss_r[i]   <= !lane_s1_hit[i];
      lane_s3_bank_r[i]   <= lane_s2_bank_r[i];
      lane_s3_id_r[i]     <= lane_s2_id_r[i];
      lane_s3_stream_r[i] <= lane_s2_stream_r[i];
      lane_s3_miss_r[i]   <= lane_s2_miss_r[i];
    end
  end

  // ANSWERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < EX_LANES; i++) begin
        o_ex_rsp_valid[i] <= 1'b0;
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_ex_miss[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_ex_miss[n] <= 1'b0;
      end
      for (int i = 0; i < EX_LANES; i++) begin
        o_ex_rsp_valid[i] <= lane_s3_valid_r[i];
        if (lane_s3_valid_r[i] && lane_s3_miss_r[i]) begin
          o_ex_miss[lane_s3_stream_r[i]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < EX_LANES; i++) begin
      o_ex_rsp[i].id   <= lane_s3_id_r[i];
      o_ex_rsp[i].miss <= lane_s3_miss_r[i];
      o_ex_rsp[i].data <= lane_s3_miss_r[i] ? '0 : i_bank_data[lane_s3_bank_r[i]];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar i = 0; i < EX_LANES; i++) begin : g_lane_assert
    a_ex_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ex_valid[i] && o_ex_ready[i] |-> ##EX_LAT o_ex_rsp_valid[i]);
    a_ex_lane_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ex_valid[i] |-> ex_bank[i][1:0] == 2'(i));
  end
`endif

endmodule
