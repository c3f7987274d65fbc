// Environment of the MSHR file for the proof that it loses and duplicates nothing.
module mshr_check #(
    parameter int NUM = 8
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic [            3:0][7:0] i_quota,
    input logic [            3:0][7:0] i_reserve,
    input logic                        i_alloc,
    input logic [            1:0]      i_alloc_stream,
    input logic [            7:0]      i_alloc_seq,
    input logic                        i_merge,
    input logic [$clog2(NUM)-1:0]      i_merge_idx,
    input logic [            7:0]      i_merge_seq,
    input logic [            7:0]      i_merge_retired,
    input logic [$clog2(NUM)-1:0]      i_fill_idx,
    input logic                        i_free,
    input logic [$clog2(NUM)-1:0]      i_free_idx
);

  import kv_pkg::*;

  localparam int IDX_W = $clog2(NUM);

  logic [MSHR_CNT_W-1:0] quota       [NUM_STREAMS];
  logic [MSHR_CNT_W-1:0] reserve     [NUM_STREAMS];
  logic [     IDX_W-1:0] free_idx;
  logic                  alloc_ok    [NUM_STREAMS];
  logic                  fill_held;
  logic [  STREAM_W-1:0] fill_stream;
  logic [           2:0] fill_bank;
  logic [           5:0] fill_set;
  logic [           2:0] fill_way;
  logic [ LOOKAHEAD-1:0] fill_busy   [NUM_STREAMS];
  logic                  mshr_busy   [NUM_STREAMS];

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      quota[n]   = i_quota[n];
      reserve[n] = i_reserve[n];
    end
  end

  kv_cache_mshr #(
      .NUM(NUM)
  ) u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_quota        (quota),
      .i_reserve      (reserve),
      .o_free_idx     (free_idx),
      .o_alloc_ok     (alloc_ok),
      .i_alloc        (i_alloc),
      .i_alloc_stream (i_alloc_stream),
      .i_alloc_seq    (i_alloc_seq),
      .i_alloc_bank   (3'd0),
      .i_alloc_set    (6'd0),
      .i_alloc_way    (3'd0),
      .i_merge        (i_merge),
      .i_merge_idx    (i_merge_idx),
      .i_merge_seq    (i_merge_seq),
      .i_merge_retired(i_merge_retired),
      .o_merge_held   (),
      .i_fill_idx     (i_fill_idx),
      .o_fill_held    (fill_held),
      .o_fill_stream  (fill_stream),
      .o_fill_bank    (fill_bank),
      .o_fill_set     (fill_set),
      .o_fill_way     (fill_way),
      .i_free         (i_free),
      .i_free_idx     (i_free_idx),
      .o_fill_busy    (fill_busy),
      .o_mshr_busy    (mshr_busy)
  );

  // ENVIRONMENT
  // Reset covers the first cycle, settings hold still, reserves fit in the
  // file, the cache allocates only when the check allows it, and fills and
  // merges name held MSHRs.
  logic first_r = 1'b1;
  logic [3:0][7:0] quota_r;
  logic [3:0][7:0] reserve_r;

  always_ff @(posedge i_clk) begin
    first_r   <= 1'b0;
    quota_r   <= i_quota;
    reserve_r <= i_reserve;
  end

  always_comb begin
    assume (i_rst_n == !first_r);
    if (!first_r) begin
      assume (i_quota == quota_r);
      assume (i_reserve == reserve_r);
    end
    assume ((10'(i_reserve[0]) + 10'(i_reserve[1]) + 10'(i_reserve[2]) + 10'(i_reserve[3])) <= 10'(NUM));
    if (i_alloc) begin
      assume (alloc_ok[i_alloc_stream]);
    end
    if (i_free) begin
      assume (i_fill_idx == i_free_idx);
      assume (fill_held);
    end
  end

endmodule
