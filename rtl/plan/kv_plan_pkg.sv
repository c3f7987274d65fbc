// Types and arithmetic shared by the coordinate unit and the planner.
package kv_plan_pkg;

  import kv_pkg::*;

  // SIZES
  localparam int CELL_W = 9;  // cell size in output pixels, 8..256
  localparam int OFS_W = 8;  // offset inside a cell
  localparam int RECIP_W = CELL_RECIP_W;
  localparam int BLK_COLS = 17;  // vertex columns kept per block
  localparam int BLK_VROWS = 3;  // vertex rows kept per block
  localparam int TCOL_W = 5;  // column index inside a block buffer
  localparam int Q_W = 6;  // quads per block row, 1..32
  localparam int R_W = 5;  // rows per block, 2..16
  localparam int LERP_W = 38;  // column value, 4096 x coordinate
  localparam int SUM_W = 52;  // pixel value, 2^24 x coordinate
  localparam int DIV_STEPS = 21;  // quotient bits of 2^20 / cell

  // CELL CONSTANTS
  typedef struct packed {
    logic [CELL_W-1:0]  cell_w;
    logic [CELL_W-1:0]  cell_h;
    logic [RECIP_W-1:0] recip_x;
    logic [RECIP_W-1:0] recip_y;
  } cell_const_t;

  // BLOCK GEOMETRY
  typedef struct packed {
    logic [Q_W-1:0]    quads;      // quads per row
    logic [R_W-1:0]    rows;
    logic [VCOL_W-1:0] col_first;  // cell column of the first pixel
    logic [OFS_W-1:0]  ax_first;
    logic [VROW_W-1:0] row_first;  // cell row of the first row
    logic [OFS_W-1:0]  ay_first;
    logic [TCOL_W-1:0] col_last;   // offset of the last vertex column read
    logic              row_cross;  // rows reach into the next cell row
  } blk_geom_t;

  // FOOTPRINT
  localparam int NUM_STRIPS = BLOCK_W / 32;
  // verilator lint_off UNUSEDPARAM
  // Only the planner walks strips; the coordinate unit linted alone does not use it.
  localparam int STRIP_W = 3;  // strip index, NUM_STRIPS marks a row end
  // verilator lint_on UNUSEDPARAM

  typedef struct packed {
    logic [SRC_Y_W-1:0]    row_lo;
    logic [SRC_Y_W-1:0]    row_hi;
    logic [LINE_COL_W-1:0] col_lo;
    logic [LINE_COL_W-1:0] col_hi;
  } box_t;

  typedef struct packed {
    box_t [NUM_STRIPS-1:0] luma;
    box_t [NUM_STRIPS-1:0] chroma;
    logic [SRC_Y_W-1:0]    luma_lo;
    logic [SRC_Y_W-1:0]    luma_hi;
    logic [SRC_Y_W-1:0]    chroma_lo;
    logic [SRC_Y_W-1:0]    chroma_hi;
  } footprint_t;

  // WALK
  // verilator lint_off UNUSEDPARAM
  localparam int PLAN_GEN_W = 2;  // drop generation of a stream's lookups
  localparam int TRK_DEPTH = 32;  // lookups between the walk and their responses
  localparam int TRK_CNT_W = $clog2(TRK_DEPTH + 1);
  localparam int KEY_W = SRC_Y_W + 2;  // released rows a plane row needs
  // verilator lint_on UNUSEDPARAM

  // Resume point of a block walk.
  typedef struct packed {
    plane_e                plane;
    logic [SRC_Y_W-1:0]    luma_row;    // next luma row
    logic [SRC_Y_W-1:0]    chroma_row;  // next chroma row
    logic [STRIP_W-1:0]    strip;
    logic [LINE_COL_W-1:0] col;         // next line, or the column after the covered run
    logic [LINE_COL_W-1:0] cov_lo;      // first column of the covered run
    logic                  cov_valid;
    logic                  in_strip;    // col lies inside the strip's range
  } cursor_t;

  // A lookup in flight.
  typedef struct packed {
    logic [STREAM_W-1:0]   stream;
    logic [SLOT_W-1:0]     slot;
    logic [PLAN_GEN_W-1:0] gen;
    logic [SEQ_W-1:0]      seq;
    cursor_t               cursor;  // at the lookup, for a resume
  } track_t;

  // First line of a walk: the lower of the two planes' first rows, luma on a tie.
  // verilator lint_off UNUSEDSIGNAL
  function automatic cursor_t start_cursor(input footprint_t fp);
    cursor_t start;
    start.luma_row = fp.luma_lo;
    start.chroma_row = fp.chroma_lo;
    start.plane      = (({1'b0, fp.chroma_lo, 1'b0} + KEY_W'(2)) < (KEY_W'(fp.luma_lo) + KEY_W'(1)))
                     ? PLANE_CHROMA : PLANE_LUMA;
    start.strip = '0;
    start.col = '0;
    start.cov_lo = '0;
    start.cov_valid = 1'b0;
    start.in_strip = 1'b0;
    return start;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Released rows a plane row needs: r + 1 for luma, 2 l + 2 for chroma.
  function automatic logic [KEY_W-1:0] key_of(input plane_e plane,
                                              input logic [SRC_Y_W-1:0] luma_row,
                                              input logic [SRC_Y_W-1:0] chroma_row);
    if (plane == PLANE_CHROMA) begin
      return {1'b0, chroma_row, 1'b0} + KEY_W'(2);
    end
    return KEY_W'(luma_row) + KEY_W'(1);
  endfunction

  function automatic logic [SRC_Y_W-1:0] track_row(input plane_e plane,
                                                   input logic [SRC_Y_W-1:0] luma_row,
                                                   input logic [SRC_Y_W-1:0] chroma_row);
    return (plane == PLANE_CHROMA) ? chroma_row : luma_row;
  endfunction

  // Slots are searched in age order, starting at the oldest unretired block.
  function automatic logic [SLOT_W:0] first_from(input logic [LOOKAHEAD-1:0] mask,
                                                 input logic [SLOT_W-1:0] start);
    logic [LOOKAHEAD-1:0] rotated;
    for (int k = 0; k < LOOKAHEAD; k++) begin
      rotated[k] = mask[SLOT_W'(start+SLOT_W'(k))];
    end
    for (int k = 0; k < LOOKAHEAD; k++) begin
      if (rotated[k]) begin
        return {1'b1, SLOT_W'(start + SLOT_W'(k))};
      end
    end
    return '0;
  endfunction

  // ONE-HOT SEARCH
  // The searches of the walk and job choices keep their result one-hot, so a
  // flag of the chosen slot is an AND-OR and not a mux on the encoded index.
  function automatic logic [LOOKAHEAD-1:0] lowest_hot(input logic [LOOKAHEAD-1:0] mask);
    logic [LOOKAHEAD-1:0] below;
    below = mask << 1;
    for (int span = 1; span < LOOKAHEAD; span = span * 2) begin
      below = below | (below << span);
    end
    return mask & ~below;
  endfunction

  // Same order as first_from, with the oldest block given as the slots at or
  // after it (from[s] set for s >= oldest).
  function automatic logic [LOOKAHEAD-1:0] first_hot(input logic [LOOKAHEAD-1:0] mask,
                                                     input logic [LOOKAHEAD-1:0] from);
    logic [LOOKAHEAD-1:0] ahead;
    ahead = mask & from;
    return (ahead != '0) ? lowest_hot(ahead) : lowest_hot(mask);
  endfunction

  function automatic logic [SLOT_W-1:0] hot_slot(input logic [LOOKAHEAD-1:0] hot);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    for (int s = 0; s < LOOKAHEAD; s++) begin
      slot = slot | (hot[s] ? SLOT_W'(s) : '0);
    end
    return slot;
  endfunction

  // Streams in turn from start, one-hot.
  function automatic logic [NUM_STREAMS-1:0] turn_hot(input logic [NUM_STREAMS-1:0] mask,
                                                      input logic [STREAM_W-1:0] start);
    logic [NUM_STREAMS-1:0] ahead;
    logic [NUM_STREAMS-1:0] pool;
    logic [NUM_STREAMS-1:0] hot;
    logic                   seen;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      ahead[n] = mask[n] && (STREAM_W'(n) >= start);
    end
    pool = (ahead != '0) ? ahead : mask;
    seen = 1'b0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      hot[n] = pool[n] && !seen;
      seen   = seen || pool[n];
    end
    return hot;
  endfunction

  function automatic logic [STREAM_W-1:0] hot_stream(input logic [NUM_STREAMS-1:0] hot);
    logic [STREAM_W-1:0] stream;
    stream = '0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      stream = stream | (hot[n] ? STREAM_W'(n) : '0);
    end
    return stream;
  endfunction

  function automatic logic [CELL_W-1:0] cell_width(input logic [OUT_DIM_W-1:0] out_w);
    logic [OUT_DIM_W:0] sum;
    sum = {1'b0, out_w} + (OUT_DIM_W + 1)'(31);
    return CELL_W'(sum >> 5);
  endfunction

  function automatic logic [CELL_W-1:0] cell_height(input logic [OUT_DIM_W-1:0] out_h);
    logic [OUT_DIM_W:0] sum;
    sum = {1'b0, out_h} + (OUT_DIM_W + 1)'(15);
    return CELL_W'(sum >> 4);
  endfunction

  // INTERPOLATION WEIGHTS
  function automatic logic [WEIGHT_W-1:0] weight(input logic [OFS_W-1:0] ofs,
                                                 input logic [RECIP_W-1:0] recip);
    logic [OFS_W+RECIP_W-1:0] prod;
    prod = (OFS_W + RECIP_W)'(ofs) * (OFS_W + RECIP_W)'(recip) + (OFS_W + RECIP_W)'(128);
    return WEIGHT_W'(prod >> 8);
  endfunction

  // Chroma rows sit half a luma row lower.
  function automatic logic [WEIGHT_W-1:0] weight_half(input logic [OFS_W-1:0] ofs,
                                                      input logic [RECIP_W-1:0] recip);
    logic [OFS_W+RECIP_W:0] prod;
    prod = (OFS_W + RECIP_W + 1)'({ofs, 1'b1}) * (OFS_W + RECIP_W + 1)'(recip)
         + (OFS_W + RECIP_W + 1)'(256);
    return WEIGHT_W'(prod >> 9);
  endfunction

  // LERP STEPS
  // Each product is formed as two partial products on the upper and lower six
  // bits of the weight, and the partial sums are added with the base in the
  // next stage, so no stage holds a full multiply and a wide add.
  localparam int WEIGHT_SPLIT = 6;
  localparam int LPART_W = COORD_W + 1 + WEIGHT_W - WEIGHT_SPLIT + 1;
  localparam int PPART_W = LERP_W + 1 + WEIGHT_W - WEIGHT_SPLIT + 1;

  typedef struct packed {
    logic signed [LPART_W-1:0] hi;
    logic signed [LPART_W-1:0] lo;
  } lerp_prod_t;

  typedef struct packed {
    logic signed [PPART_W-1:0] hi;
    logic signed [PPART_W-1:0] lo;
  } pixel_prod_t;

  function automatic logic signed [COORD_W:0] lerp_diff(input logic signed [COORD_W-1:0] a,
                                                        input logic signed [COORD_W-1:0] b);
    return (COORD_W + 1)'(b) - (COORD_W + 1)'(a);
  endfunction

  function automatic lerp_prod_t lerp_scale(input logic signed [COORD_W:0] diff,
                                            input logic [WEIGHT_W-1:0] w);
    lerp_prod_t prod;
    logic signed [WEIGHT_W-WEIGHT_SPLIT:0] w_hi;
    logic signed [WEIGHT_SPLIT:0] w_lo;
    w_hi = {1'b0, w[WEIGHT_W-1:WEIGHT_SPLIT]};
    w_lo = {1'b0, w[WEIGHT_SPLIT-1:0]};
    prod.hi = diff * w_hi;
    prod.lo = diff * w_lo;
    return prod;
  endfunction

  function automatic logic signed [LERP_W-1:0] lerp_base(input logic signed [COORD_W-1:0] a,
                                                         input lerp_prod_t scaled);
    return (LERP_W'(a) <<< 12) + (LERP_W'(scaled.hi) <<< WEIGHT_SPLIT) + LERP_W'(scaled.lo);
  endfunction

  function automatic pixel_prod_t pixel_scale(input logic signed [LERP_W:0] diff,
                                              input logic [WEIGHT_W-1:0] w);
    pixel_prod_t prod;
    logic signed [WEIGHT_W-WEIGHT_SPLIT:0] w_hi;
    logic signed [WEIGHT_SPLIT:0] w_lo;
    w_hi = {1'b0, w[WEIGHT_W-1:WEIGHT_SPLIT]};
    w_lo = {1'b0, w[WEIGHT_SPLIT-1:0]};
    prod.hi = diff * w_hi;
    prod.lo = diff * w_lo;
    return prod;
  endfunction

  function automatic logic signed [COORD_W-1:0] pixel_round(input logic signed [LERP_W-1:0] base,
                                                            input pixel_prod_t scaled);
    logic signed [SUM_W-1:0] sum;
    sum = (SUM_W'(base) <<< 12) + (SUM_W'(scaled.hi) <<< WEIGHT_SPLIT) + SUM_W'(scaled.lo)
        + SUM_W'(1 << 23);
    return COORD_W'(sum >>> 24);
  endfunction

  // CHROMA PLANE
  function automatic vertex_t to_chroma(input vertex_t luma);
    vertex_t chroma;
    logic signed [COORD_W:0] y_shift;
    y_shift  = (COORD_W + 1)'(luma.y) - (COORD_W + 1)'(128);
    chroma.x = luma.x >>> 1;
    chroma.y = COORD_W'(y_shift >>> 1);
    return chroma;
  endfunction

endpackage
