// Types and sizes private to the resampler and the output writer.
package kv_exec_pkg;

  import kv_pkg::*;

  // verilator lint_off UNUSEDPARAM
  // The resampler and the writer each use their own part of this package.

  // WINDOW BUFFER
  localparam int WIN_ROWS = 8;  // row slots per plane, line row mod 8
  localparam int WIN_COLS = 8;  // column slots per plane, line column mod 8
  localparam int WIN_ROW_W = 3;
  localparam int WIN_COL_W = 3;
  localparam int WIN_RAM_DEPTH = WIN_COLS / 2;  // a RAM per row slot and column parity
  localparam int WIN_SAMPLES = 16;  // luma samples per window row
  localparam int CHROMA_TAPS = 4;
  localparam int TAPS = 4;
  localparam int TAP_X_W = 13;  // clamped tap column
  localparam int TAP_Y_W = 12;  // clamped tap row
  localparam int LINE_ROW_W = 12;
  localparam int PIX_W = 10;  // sample value, P010 range
  localparam int RS_SEQ_W = 8;
  localparam int IN_DEPTH = 2;  // coordinate beats ahead of the tap stage
  localparam int BEAT_DEPTH = 16;  // loaded beats waiting for the filter
  localparam int LANE_DEPTH = 16;  // queued lookups per lane
  localparam int LANE_CNT_W = $clog2(LANE_DEPTH + 1);
  localparam int OUT_DEPTH = 13;  // filtered beats waiting for the writer
  localparam int FILTER_LAT = 10;  // issue to output push
  localparam int EPOCH_W = 2;

  // BEATS
  // placement of one beat's lines in the window buffer of a plane
  typedef struct packed {
    logic [WIN_ROW_W-1:0] row_base;  // first line row mod 8
    logic [3:0]           rows;      // 1..8
    logic [WIN_COL_W-1:0] col_base;  // column slot of the first line in the first row
    logic                 two_cols;
    logic [5:0]           shift;     // window start, samples into the first line
  } window_t;

  typedef struct packed {
    logic [TAPS-1:0][WIN_ROW_W-1:0] row_idx;  // row slot of each tap row
    logic [TAPS-1:0][3:0]           col_idx;  // tap column from the window start
    logic [PHASE_W-1:0]             phase_x;
    logic [PHASE_W-1:0]             phase_y;
  } pix_taps_t;

  typedef struct packed {
    beat_meta_t                  info;
    logic [EPOCH_W-1:0]          epoch;
    fmt_e                        format;
    interp_e                     interp;
    logic [PIX_PER_CLK-1:0]      mask;        // luma pixels this pass computes
    logic                        final_pass;
    window_t                     luma_win;
    window_t                     chroma_win;
    pix_taps_t [PIX_PER_CLK-1:0] luma;
    pix_taps_t                   chroma;
  } rs_beat_t;

  // DECODED TAPS
  typedef struct packed {
    logic [TAPS-1:0][TAP_X_W-1:0] x;
    logic [TAPS-1:0][TAP_Y_W-1:0] y;
    logic [PHASE_W-1:0]           phase_x;
    logic [PHASE_W-1:0]           phase_y;
  } taps_t;

  typedef struct packed {
    beat_meta_t              info;
    logic [EPOCH_W-1:0]      epoch;
    logic [SEQ_W-1:0]        frame_id;
    logic [SOURCE_W-1:0]     source;
    logic [BUF_IDX_W-1:0]    buffer;
    fmt_e                    format;
    interp_e                 interp;
    taps_t [PIX_PER_CLK-1:0] luma;
    taps_t                   chroma;
  } tap_beat_t;

  // LOOKUPS
  localparam int LANE_CAND = 8;  // lookups a lane can take from one beat

  typedef struct packed {
    logic [STREAM_W-1:0]   stream;
    logic [SOURCE_W-1:0]   source;
    logic [BUF_IDX_W-1:0]  buffer;
    plane_e                plane;
    logic [WIN_ROW_W-1:0]  slot_row;
    logic [WIN_COL_W-1:0]  slot_col;
    logic [LINE_ROW_W-1:0] row;
    logic [LINE_COL_W-1:0] col;
  } lane_req_t;

  // WRITER
  localparam int LUMA_WORDS = 32;  // 256-bit words buffered for luma rows
  localparam int CHROMA_WORDS = 16;
  localparam int BURST_DEPTH = 8;  // bursts waiting for AW
  localparam int RSP_DEPTH = 32;  // bursts awaiting a response, per stream
  localparam int WQ_DEPTH = 8;  // bursts between AW and W
  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  localparam logic [3:0] QOS_PREVIEW = 4'hC;
  localparam logic [3:0] QOS_BULK = 4'h4;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [BX_W-1:0]     bx;
    logic [BY_W-1:0]     by;
    plane_e              plane;
    logic [3:0]          row;         // luma row or chroma row of the block
    logic [3:0]          beats;       // AWLEN
    logic [4:0]          last_bytes;  // valid bytes of the last beat, 0 means 32
    logic [5:0]          word;        // first buffer word
    logic                block_last;
  } burst_t;

  typedef struct packed {
    logic [STREAM_W-1:0]  stream;
    logic [SEQ_W-1:0]     seq;
    logic [BX_W-1:0]      bx;
    logic [BY_W-1:0]      by;
    logic                 block_last;
    logic                 band_last;
    logic [ROW_CNT_W-1:0] rows_done;   // written rows once this burst is answered
  } rsp_rec_t;

  typedef struct packed {
    burst_t burst;
    logic   skip;   // dropped before AW
  } bq_entry_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    plane_e              plane;
    logic [3:0]          beats;
    logic [4:0]          last_bytes;
    logic                skip;        // release the words, send nothing
    logic                zero;        // send with WSTRB zero
  } w_entry_t;

  // verilator lint_on UNUSEDPARAM

endpackage
