// Scheduler types, sizes and small helpers.
package kv_sched_pkg;

  import kv_pkg::*;

  // SIZES
  localparam int FRAME_NO_W = 4;  // source frame count, compared only near its SOF
  localparam int CHECK_LAT = 3;  // configuration check pipeline depth
  localparam int CHECK_CNT_W = $clog2(CHECK_LAT);
  localparam int LENS_CHECK_CYCLES = 1024;  // table check, first result to second
  localparam int LENS_CNT_W = $clog2(LENS_CHECK_CYCLES);
  localparam int LENS_SLOT_W = STREAM_W;  // the check port serves the streams in turn
  localparam int LENS_POS_W = 26;  // Q16.8 crop edge positions, within +/-2^25
  localparam int LENS_GRID_W = 38;  // Q.32 grid positions up to 32 cells
  localparam int LENS_CELL_W = 6;  // grid index along an edge
  localparam int LENS_WT_W = 18;  // signed weight, 0 to 65536
  localparam int LENS_LIM_W = 44;  // W lens_scale, Q.24
  localparam int DRAIN_MIN = 64;  // cycles before a drain may end
  localparam int DRAIN_CNT_W = $clog2(DRAIN_MIN + 1);
  localparam int TOKEN_W = 5;
  localparam int DEFICIT_W = 8;
  localparam int RES_SUM_W = MSHR_CNT_W + STREAM_W;
  localparam int DST_MOD = 12;  // every legal dst_count divides 12
  localparam int DST_MOD_W = 4;
  localparam int CELL_H_W = 9;  // (4096 + 15) >> 4 = 256
  localparam int WAIT_W = 24;  // prod_timeout width
  localparam int INFLIGHT_W = SLOT_W + 1;  // 0..LOOKAHEAD blocks between dispatch and retirement

  // Execute beats of issued blocks. A full block is QUADS_PER_ROW x BLOCK_H beats.
  localparam int BLOCK_BEATS = QUADS_PER_ROW * BLOCK_H;
  localparam int BEATS_W = $clog2(LOOKAHEAD * BLOCK_BEATS + 1);  // one stream
  localparam int EXEC_BEATS_W = BEATS_W + STREAM_W;  // all streams
  localparam int COLS_W = $clog2(QUADS_PER_ROW + 1);
  localparam int ROWS_W = $clog2(BLOCK_H + 1);

  // Issue hold and cap. A PREVIEW hold lasts at most HOLD_CYCLES per block, about
  // a read latency plus the return of a full preview quota. While a PREVIEW
  // stream runs, step 2 issues only below EXEC_AHEAD beats of issued work, the
  // block being sent and one more.
  localparam int HOLD_CYCLES = 1024;
  localparam int EXEC_AHEAD = 2 * BLOCK_BEATS;

  // Destination alignment, 256 bytes.
  localparam int DST_ALIGN_BITS = 8;

  // LENS TABLE CHECK
  // Setup of one stream's check as the walk along the crop edges reads it.
  // Positions are signed.
  typedef struct packed {
    logic [LENS_BANK_W-1:0]  bank;
    logic [SOURCE_W-1:0]     source;
    logic [LENS_SCALE_W-1:0] scale_x;
    logic [LENS_SCALE_W-1:0] scale_y;
    logic [LENS_POS_W-1:0]   x_left;  // crop edges at rest
    logic [LENS_POS_W-1:0]   x_right;
    logic [LENS_POS_W-1:0]   y_top;
    logic [LENS_POS_W-1:0]   y_bottom;
    logic [LENS_POS_W-1:0]   top_x;  // W - 0.5, the last position inside the source
    logic [LENS_POS_W-1:0]   top_y;
    logic [LENS_GRID_W-1:0]  tx_left;  // edges on the grid
    logic [LENS_GRID_W-1:0]  tx_right;
    logic [LENS_GRID_W-1:0]  ty_top;
    logic [LENS_GRID_W-1:0]  ty_bottom;
    logic [LENS_CELL_W-1:0]  a_left;  // cells of the edges
    logic [LENS_CELL_W-1:0]  a_right;
    logic [LENS_CELL_W-1:0]  b_top;
    logic [LENS_CELL_W-1:0]  b_bottom;
    logic [LENS_WT_W-1:0]    u_left;  // edges within their cells
    logic [LENS_WT_W-1:0]    u_right;
    logic [LENS_WT_W-1:0]    v_top;
    logic [LENS_WT_W-1:0]    v_bottom;
    logic [LENS_LIM_W-1:0]   lim_x;
    logic [LENS_LIM_W-1:0]   lim_y;
  } lens_edges_t;

  // Walk of the crop edges, one pass for each edge
  typedef enum logic [1:0] {
    PASS_LEFT   = 2'd0,
    PASS_RIGHT  = 2'd1,
    PASS_TOP    = 2'd2,
    PASS_BOTTOM = 2'd3
  } lens_pass_e;

  // FRAME CONTROL STATES
  typedef enum logic [3:0] {
    FS_IDLE     = 4'd0,
    FS_CHECK    = 4'd1,
    FS_HANDOVER = 4'd2,
    FS_APPLY    = 4'd3,
    FS_CONFIRM  = 4'd4,
    FS_RUN      = 4'd5,
    FS_DRAIN    = 4'd6,
    FS_SETTLE   = 4'd7,
    FS_LENS     = 4'd8
  } frame_state_e;

  // SOURCE FRAME RECORD
  typedef struct packed {
    logic                  valid;
    src_cfg_t              cfg;
    logic [GEN_W-1:0]      gen;
    logic [BUF_IDX_W-1:0]  buf_idx;
    logic [STAMP_W-1:0]    stamp;
    logic [FRAME_NO_W-1:0] frame_no;
  } src_rec_t;

  // RASTER POSITION
  typedef struct packed {
    logic [BX_W-1:0] bx;
    logic [BY_W-1:0] by;
  } raster_t;

  // Position of a block in the window of dispatched blocks.
  typedef struct packed {
    logic [BX_W-1:0] bx;
    logic [BY_W-1:0] by;
    logic            band_last;  // last of its band in dispatch order
  } block_pos_t;

  function automatic logic [BX_W-1:0] last_bx(input logic [OUT_DIM_W-1:0] out_w);
    logic [OUT_DIM_W-1:0] blocks;
    blocks = (out_w + OUT_DIM_W'(BLOCK_W - 1)) >> $clog2(BLOCK_W);
    return BX_W'(blocks - 1'b1);
  endfunction

  function automatic logic [BY_W-1:0] last_by(input logic [OUT_DIM_W-1:0] out_h);
    logic [OUT_DIM_W-1:0] bands;
    bands = (out_h + OUT_DIM_W'(BLOCK_H - 1)) >> $clog2(BLOCK_H);
    return BY_W'(bands - 1'b1);
  endfunction

  // Beats per row of a block in the last column, from the width bits below a
  // block (legal widths are whole beats), and rows of a block in the last band.
  function automatic logic [COLS_W-1:0] edge_quads(input logic [COLS_W-2:0] width_quads);
    return (width_quads == '0) ? COLS_W'(QUADS_PER_ROW) : COLS_W'(width_quads);
  endfunction

  function automatic logic [ROWS_W-1:0] edge_lines(input logic [ROWS_W-2:0] height_rows);
    return (height_rows == '0) ? ROWS_W'(BLOCK_H) : ROWS_W'(height_rows);
  endfunction

  // Generation a is older than b when b - a mod 2^GEN_W lies in 1 .. 2^(GEN_W-1) - 1.
  function automatic logic gen_older(input logic [GEN_W-1:0] a, input logic [GEN_W-1:0] b);
    logic [GEN_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[GEN_W-1];
  endfunction

  function automatic logic [3:0] popcount8(input logic [CACHE_WAYS-1:0] mask);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < CACHE_WAYS; i++) begin
      count = count + 4'(mask[i]);
    end
    return count;
  endfunction

  // Destination buffer of a frame from the frames begun modulo DST_MOD.
  function automatic logic [BUF_IDX_W-1:0] dst_index(input logic [DST_MOD_W-1:0] begun,
                                                     input logic [2:0] count);
    logic [BUF_IDX_W-1:0] index;
    case (count)
      3'd2: index = {1'b0, begun[0]};
      3'd3:
      index = (begun >= 4'd9) ? BUF_IDX_W'(begun - 4'd9)
                     : (begun >= 4'd6) ? BUF_IDX_W'(begun - 4'd6)
                     : (begun >= 4'd3) ? BUF_IDX_W'(begun - 4'd3) : BUF_IDX_W'(begun);
      3'd4: index = begun[1:0];
      default: index = '0;
    endcase
    return index;
  endfunction

  // Smallest error code of a set of causes, ERR_NONE for none.
  function automatic err_e first_error(input logic [3:0] a, input logic [3:0] b,
                                       input logic [3:0] c, input logic [3:0] d);
    logic [3:0] ab;
    logic [3:0] cd;
    ab = ((a != 4'd0) && ((b == 4'd0) || (a < b))) ? a : b;
    cd = ((c != 4'd0) && ((d == 4'd0) || (c < d))) ? c : d;
    return err_e'(((ab != 4'd0) && ((cd == 4'd0) || (ab < cd))) ? ab : cd);
  endfunction

  // Index of the first set bit at or after start, wrapping round.
  function automatic logic [STREAM_W-1:0] rr_pick(input logic [NUM_STREAMS-1:0] request,
                                                  input logic [STREAM_W-1:0] start);
    logic [STREAM_W-1:0] pick;
    logic [STREAM_W-1:0] index;
    pick = start;
    for (int i = NUM_STREAMS - 1; i >= 0; i--) begin
      index = start + STREAM_W'(i);
      if (request[index]) begin
        pick = index;
      end
    end
    return pick;
  endfunction

endpackage
