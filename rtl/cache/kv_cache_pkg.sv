// Types, set index and replacement functions of the tile cache.
package kv_cache_pkg;

  import kv_pkg::*;

  // SIZES
  localparam int BANK_W = $clog2(CACHE_BANKS);
  localparam int SET_W = $clog2(SETS_PER_BANK);  // set within a bank
  localparam int WAY_W = $clog2(CACHE_WAYS);
  localparam int WAY_CNT_W = WAY_W + 1;
  localparam int LINE_ADDR_W = SET_W + WAY_W;  // data RAM word of a bank
  localparam int DATA_DEPTH = SETS_PER_BANK * CACHE_WAYS;
  localparam int ENTRY_W = 32;  // tag and MSHR index of one way
  localparam int TAG_WORD_W = ENTRY_W * CACHE_WAYS;
  localparam int PLRU_W = CACHE_WAYS - 1;
  localparam int F_W = FP_W;
  localparam int RRQ_DEPTH = 4;

  localparam logic [3:0] QOS_PREVIEW = 4'hC;
  localparam logic [3:0] QOS_BULK = 4'h4;

  typedef struct packed {
    line_tag_t         tag;
    logic [MSHR_W-1:0] mshr;
  } way_entry_t;

  // Lookahead slots of the blocks that hold the line of each way of a set.
  typedef logic [CACHE_WAYS-1:0][LOOKAHEAD-1:0] holders_t;

  // Ways of a set classified for a prefetch lookup, passed from the
  // classification cycle to the decision cycle.
  typedef struct packed {
    logic                              found;           // the line is in a way of the stream
    logic [WAY_W-1:0]                  hit_way;
    logic                              stuck;           // footprint overflow
    logic [CACHE_WAYS-1:0]             cand;            // neither pending nor held
    logic [CACHE_WAYS-1:0]             empty;           // candidates not valid
    logic [CACHE_WAYS-1:0]             take;            // ways the oldest walk may take over
    logic [WAY_W-1:0]                  take_way;        // the one it takes
    logic [LOOKAHEAD-1:0]              take_holders;    // blocks that hold its line
    logic                              over_footprint;  // miss of a block already holding F ways
  } pf_class_t;

  // SET INDEX
  function automatic logic [BANK_W-1:0] line_bank(input logic [2:0] row, input logic col);
    return {row[2] ^ col, row[1:0]};
  endfunction

  // col mod 48 is 16 * ((col >> 4) mod 3) + col[3:0]
  function automatic logic [1:0] mod3_nibble(input logic [3:0] value);
    logic [2:0] sum;
    sum = 3'(value[0]) + 3'(value[2]) + 3'({value[1], 1'b0}) + 3'({value[3], 1'b0});
    if (sum >= 3'd6) begin
      return 2'(sum - 3'd6);
    end else if (sum >= 3'd3) begin
      return 2'(sum - 3'd3);
    end
    return 2'(sum);
  endfunction

  function automatic logic [SET_W-1:0] line_set(input line_tag_t tag);
    logic [1:0] group;
    logic [6:0] sum;
    group = tag.row[4:3] + tag.buffer + {tag.source, 1'b0};
    sum = {1'b0, mod3_nibble(tag.col[7:4]), tag.col[3:0]} + 7'(12 * int'(group)) +
        (tag.plane == PLANE_CHROMA ? 7'd6 : 7'd0);
    if (sum >= 7'd48) begin
      sum = sum - 7'd48;
    end
    return SET_W'(sum);
  endfunction

  // FOOTPRINT BOUND
  // Most lines that one block can place in one set, from the source format
  // and the Q2.16 scales. A way mask needs at least this many ways.
  function automatic logic [F_W-1:0] footprint_ways(input fmt_e format, input logic [17:0] scale_x,
                                                    input logic [17:0] scale_y);
    logic [23:0] rows;  // 16 sy + 8 sx + 6, 16 fraction bits
    logic [27:0] bytes;  // (128 sx + 2 sy + 16) * bps, 16 fraction bits
    logic [F_W-1:0] luma;
    rows  = (24'(scale_y) << 4) + (24'(scale_x) << 3) + 24'(6 << 16);
    bytes = (28'(scale_x) << 7) + (28'(scale_y) << 1) + 28'(16 << 16);
    if (format == FMT_P010) begin
      bytes = bytes << 1;
    end
    if (rows <= 24'(32 << 16)) begin
      luma = F_W'(1);
    end else if (rows <= 24'(64 << 16)) begin
      luma = F_W'(2);
    end else if (rows <= 24'(96 << 16)) begin
      luma = F_W'(3);
    end else begin
      luma = F_W'(4);
    end
    if (bytes <= 28'(320 << 16)) begin
      return luma;
    end
    return luma + 1'b1;
  endfunction

  // SEQUENCE NUMBERS
  // Distance of a block from the stream's oldest unretired block.
  function automatic logic [SEQ_W-1:0] seq_age(input logic [SEQ_W-1:0] seq,
                                               input logic [SEQ_W-1:0] base);
    return seq - base;
  endfunction

  function automatic logic seq_live(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] retired);
    return !seq_age(seq, retired) [SEQ_W-1];
  endfunction

  // PSEUDO-LRU
  // Bit 0 picks the half, bits 1-2 the pair, bits 3-6 the way; 0 marks the
  // lower side as the older one.
  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] bits,
                                                   input logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] result;
    result = bits;
    result[0] = ~way[2];
    result[1+way[2]] = ~way[1];
    result[3+way[2:1]] = ~way[0];
    return result;
  endfunction

  function automatic logic [WAY_W-1:0] plru_pick(input logic [PLRU_W-1:0] bits,
                                                 input logic [CACHE_WAYS-1:0] cand);
    logic half;
    logic pair;
    logic way;
    logic [3:0] half_cand;
    logic [1:0] pair_cand;
    half = bits[0];
    if (half ? (cand[7:4] == '0) : (cand[3:0] == '0)) begin
      half = ~half;
    end
    half_cand = half ? cand[7:4] : cand[3:0];
    pair = bits[1+half];
    if (pair ? (half_cand[3:2] == '0) : (half_cand[1:0] == '0)) begin
      pair = ~pair;
    end
    pair_cand = pair ? half_cand[3:2] : half_cand[1:0];
    way = bits[3+{half, pair}];
    if (!pair_cand[way]) begin
      way = ~way;
    end
    return {half, pair, way};
  endfunction

  function automatic logic [WAY_CNT_W-1:0] count_ways(input logic [CACHE_WAYS-1:0] ways);
    logic [WAY_CNT_W-1:0] count;
    count = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      count = count + WAY_CNT_W'(ways[w]);
    end
    return count;
  endfunction

  function automatic logic [WAY_W-1:0] first_way(input logic [CACHE_WAYS-1:0] ways);
    logic [WAY_W-1:0] result;
    result = '0;
    for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        result = WAY_W'(w);
      end
    end
    return result;
  endfunction

endpackage
