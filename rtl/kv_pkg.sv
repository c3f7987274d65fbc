// Types, sizes and register fields shared by every unit of the engine.
package kv_pkg;

  // Shared sizes; a build of one unit leaves most of them unused.
  /* verilator lint_off UNUSEDPARAM */

  // SIZES
  localparam int NUM_STREAMS = 4;
  localparam int STREAM_W = 2;
  localparam int NUM_SOURCES = 2;
  localparam int SOURCE_W = 1;

  localparam int ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 2;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int IMU_DATA_W = 128;
  localparam int STAMP_W = 64;

  localparam int SRC_X_W = 14;  // source width up to 8192
  localparam int SRC_Y_W = 13;  // source height up to 4096
  localparam int ROW_CNT_W = 13;  // released and written row counts
  localparam int OUT_DIM_W = 13;  // output up to 4096 on each axis
  localparam int PITCH_W = 16;
  localparam int BUF_IDX_W = 2;

  localparam int BLOCK_W = 128;
  localparam int BLOCK_H = 16;
  localparam int BX_W = 5;  // up to 32 blocks across
  localparam int BY_W = 8;  // up to 256 bands
  localparam int SEQ_W = 8;  // stream-local block sequence number
  localparam int LOOKAHEAD = 16;
  localparam int SLOT_W = 4;
  localparam int PIX_PER_CLK = 4;
  localparam int MUL_LAT = 4;  // kv_mul, any size up to 32x32
  localparam int RECIP_LAT = 22;  // kv_recip, input to result
  localparam int QUADS_PER_ROW = BLOCK_W / PIX_PER_CLK;

  // mesh
  localparam int MESH_CELLS_X = 32;
  localparam int MESH_CELLS_Y = 16;
  localparam int MESH_VTX_X = MESH_CELLS_X + 1;
  localparam int MESH_VTX_Y = MESH_CELLS_Y + 1;
  localparam int VCOL_W = 6;
  localparam int VROW_W = 5;
  localparam int MESH_RING = 4;  // vertex rows held per stream
  localparam int MESH_RD_LAT = 2;
  localparam int COORD_W = 24;  // signed, 8 fraction bits
  localparam int COORD_FRAC = 8;
  localparam int WEIGHT_W = 13;  // interpolation weight, 0..4096
  localparam int WEIGHT_ONE = 4096;
  localparam int CELL_RECIP_W = 21;  // round(2^20 / cell size)

  // lens offset table
  localparam int LENS_GRID_X = 33;
  localparam int LENS_GRID_Y = 17;
  localparam int LENS_WORDS = LENS_GRID_X * LENS_GRID_Y;
  localparam int LENS_INDEX_W = 10;
  localparam int LENS_BANKS = 3;  // table banks per source
  localparam int LENS_BANK_W = 2;
  localparam int LENS_OFF_W = 16;  // signed Q10.5 pixels
  localparam int LENS_OFF_FRAC = 5;
  localparam int LENS_SCALE_W = 24;  // unsigned Q0.24 grid cells per source pixel
  localparam int LENS_PAD_W = 11;
  localparam int LENS_STRETCH_W = 16;
  localparam int LENS_RD_LAT = 2;  // check port, request to word
  localparam int LENS_EXT_W = 24;  // unsigned Q16.8 pixels
  localparam int FP_W = 4;  // footprint bound F, lines of one block in one set

  // orientation
  localparam int QUAT_W = 32;  // Q2.30
  localparam int QUAT_FRAC = 30;
  localparam int QTAG_W = 8;
  localparam int RATE_W = 32;  // rad/s, 20 fraction bits
  localparam int RATE_FRAC = 20;
  localparam int IMU_CNT_W = 16;
  localparam int NUM_QPORTS = 2;  // smoother, mesh
  localparam int GEN_W = 8;  // source commit generation

  // late latch
  localparam int LL_STEP_W = 24;  // ticks per vertex row
  localparam int LL_SPAN_W = 24;  // longest extrapolation, ticks
  localparam int LL_BUDGET_W = 16;  // half angle per axis, radians
  localparam int LL_BUDGET_FRAC = 20;

  // cache and read path
  localparam int LINE_BYTES = 64;
  localparam int LINE_W = LINE_BYTES * 8;
  localparam int LINE_COL_W = 8;  // 16 KB of row / 64 B
  localparam int CACHE_WAYS = 8;
  localparam int CACHE_SETS = 384;
  localparam int CACHE_BANKS = 8;
  localparam int SETS_PER_BANK = CACHE_SETS / CACHE_BANKS;
  localparam int NUM_MSHRS = 128;
  localparam int MSHR_W = 7;
  localparam int MSHR_CNT_W = 8;
  localparam int EX_LANES = 4;  // execute lookup lanes into the cache
  localparam int EX_TAG_W = 8;
  localparam int EX_LAT = 4;  // execute lookup, accept to data

  // resampling
  localparam int PHASE_W = 6;
  localparam int COEF_W = 10;  // signed filter tap, taps of a phase sum to 256
  localparam int COEF_ONE = 256;
  localparam int SAMPLE_W = 16;  // P010 container, NV12 uses the low byte

  // CODES
  typedef enum logic [0:0] {
    FMT_NV12 = 1'b0,
    FMT_P010 = 1'b1
  } fmt_e;

  typedef enum logic [0:0] {
    INTERP_BILINEAR = 1'b0,
    INTERP_BICUBIC  = 1'b1
  } interp_e;

  typedef enum logic [0:0] {
    CLASS_BULK    = 1'b0,
    CLASS_PREVIEW = 1'b1
  } class_e;

  typedef enum logic [0:0] {
    TRIG_SOF = 1'b0,
    TRIG_EXT = 1'b1
  } trig_e;

  typedef enum logic [0:0] {
    PLANE_LUMA   = 1'b0,
    PLANE_CHROMA = 1'b1
  } plane_e;

  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_CONFIG       = 4'd1,
    ERR_RD_RESP      = 4'd2,
    ERR_RD_TIMEOUT   = 4'd3,
    ERR_RD_FIREWALL  = 4'd4,
    ERR_WR_RESP      = 4'd5,
    ERR_WR_FIREWALL  = 4'd6,
    ERR_PROD_TIMEOUT = 4'd7,
    ERR_OVERRUN      = 4'd8,
    ERR_EXEC_MISS    = 4'd9,
    ERR_ABORT        = 4'd10,
    ERR_FOOTPRINT    = 4'd11
  } err_e;

  typedef enum logic [1:0] {
    STATE_IDLE     = 2'd0,
    STATE_WAITING  = 2'd1,
    STATE_RUNNING  = 2'd2,
    STATE_DRAINING = 2'd3
  } stream_state_e;

  // LENS TABLE
  // largest differences between neighbouring grid points, Q10.5 pixels
  typedef struct packed {
    logic [LENS_STRETCH_W-1:0] xx;  // dx across
    logic [LENS_STRETCH_W-1:0] xy;  // dx down
    logic [LENS_STRETCH_W-1:0] yx;  // dy across
    logic [LENS_STRETCH_W-1:0] yy;  // dy down
  } lens_stretch_t;

  typedef struct packed {
    logic signed [LENS_OFF_W-1:0] dy;
    logic signed [LENS_OFF_W-1:0] dx;
  } lens_word_t;

  typedef struct packed {
    logic [SOURCE_W-1:0]     source;
    logic [LENS_BANK_W-1:0]  bank;
    logic [LENS_INDEX_W-1:0] index;
    lens_word_t              data;
  } lens_wr_t;

  typedef struct packed {
    logic [SOURCE_W-1:0]     source;
    logic [LENS_BANK_W-1:0]  bank;
    logic [LENS_INDEX_W-1:0] index;
  } lens_rd_t;

  // CONFIGURATION BANKS
  typedef struct packed {
    logic [ADDR_W-1:0]       base;           // luma plane of buffer 0
    logic [31:0]             buf_stride;     // bytes between ring buffers
    logic [2:0]              ring_count;     // buffers in the ring, 1..4
    logic [SRC_X_W-1:0]      width;
    logic [SRC_Y_W-1:0]      height;
    logic [PITCH_W-1:0]      pitch;          // bytes, multiple of 64
    logic [31:0]             chroma_offset;  // bytes from luma plane to chroma plane
    logic [31:0]             line_time;      // timebase ticks per row
    logic [31:0]             exposure;       // timebase ticks
    fmt_e                    format;
    logic [31:0]             fx;             // Q16.16 source pixels
    logic [31:0]             fy;
    logic signed [31:0]      cx;             // Q16.16 source pixels
    logic signed [31:0]      cy;
    logic                    lens_en;
    logic [LENS_SCALE_W-1:0] lens_scale_x;
    logic [LENS_SCALE_W-1:0] lens_scale_y;
    logic [LENS_PAD_W-1:0]   lens_row_pad;   // source rows added to every nominal row
    logic [LENS_BANK_W-1:0]  lens_bank;      // table bank of this bank of settings
    logic                    lens_complete;  // the table was written by a whole sweep
    lens_stretch_t           lens_stretch;
  } src_cfg_t;

  typedef struct packed {
    logic enable;
    logic [SOURCE_W-1:0] source;
    logic [OUT_DIM_W-1:0] out_w;  // multiple of 4, 256..4096
    logic [OUT_DIM_W-1:0] out_h;  // even, 256..4096
    logic signed [23:0] crop_x;  // Q14.8 source pixels, crop top-left edge
    logic signed [23:0] crop_y;
    logic [17:0] scale_x;  // Q2.16 source pixels per output pixel
    logic [17:0] scale_y;
    logic [15:0] margin_x;  // source pixels the crop may shift
    logic [15:0] margin_y;
    logic eis_en;
    logic rs_en;
    logic horizon_lock;
    interp_e interp;
    class_e cls;
    logic [7:0] weight;  // DRR quantum in blocks
    logic [15:0] bucket_period;  // cycles per token
    logic [4:0] bucket_depth;  // tokens, 1..16
    logic [CACHE_WAYS-1:0] way_mask;
    logic [MSHR_CNT_W-1:0] mshr_quota;
    logic [MSHR_CNT_W-1:0] mshr_reserve;
    logic [ADDR_W-1:0] rd_win_lo;  // inclusive
    logic [ADDR_W-1:0] rd_win_hi;  // exclusive
    logic [ADDR_W-1:0] wr_win_lo;
    logic [ADDR_W-1:0] wr_win_hi;
    logic [ADDR_W-1:0] dst_base;  // luma plane of buffer 0
    logic [31:0] dst_stride;
    logic [2:0] dst_count;  // 1..4
    logic [PITCH_W-1:0] dst_pitch;
    logic [31:0] dst_chroma_offset;
    trig_e trigger;
    logic [ROW_CNT_W-1:0] trig_rows;  // rows released before a trigger takes the frame in progress
    logic signed [31:0] lead;  // horizon lead, ticks
    logic [23:0] prod_timeout;  // cycles, 0 disables
    logic [23:0] rd_timeout;  // cycles, 0 disables
    logic [7:0][15:0] smooth_coef;  // Q0.16 low-pass coefficient by correction eighths
    logic ll_en;  // late latch
    logic [31:0] ll_offset;  // event stamp to scan-out of vertex row 0, ticks
    logic [LL_STEP_W-1:0] ll_step;  // scan-out ticks per vertex row
    logic signed [31:0] ll_lead;  // latch lead, ticks
    logic [LL_SPAN_W-1:0] ll_span;  // extrapolation span limit, ticks
    logic [LL_BUDGET_W-1:0] ll_budget;  // per-row half angle per axis, 20 fraction bits
  } stream_cfg_t;

  typedef struct packed {
    logic [2:0][31:0]                  bias;          // rate units, signed
    logic [31:0]                       group_delay;   // ticks
    logic [31:0]                       gap_limit;     // ticks
    logic [31:0]                       tick_scale;    // seconds per tick, 48 fraction bits
    logic [23:0]                       giveup_limit;  // cycles a requester waits for its horizon
    logic [NUM_SOURCES-1:0][8:0][17:0] mount;         // Q2.16 signed, row-major
  } imu_cfg_t;

  // FRAME RECORD
  typedef struct packed {
    logic                 running;
    logic [SEQ_W-1:0]     frame_id;
    src_cfg_t             src;        // source settings of the frame taken
    logic [BUF_IDX_W-1:0] src_buf;
    logic [STAMP_W-1:0]   sof_stamp;
    logic [BUF_IDX_W-1:0] dst_buf;
    logic [LENS_EXT_W-1:0] lens_ex;  // outward shift of the crop edges by the table
    logic [LENS_EXT_W-1:0] lens_ey;
    logic [FP_W-1:0]      footprint;  // F of the frame, with the table's stretch
    logic [STAMP_W-1:0]   event_stamp;  // SOF stamp, or timebase in the trigger cycle
    logic                 reread;       // the event took the last complete frame of the source
  } frame_t;

  // ORIENTATION
  typedef struct packed {
    logic signed [QUAT_W-1:0] w;
    logic signed [QUAT_W-1:0] x;
    logic signed [QUAT_W-1:0] y;
    logic signed [QUAT_W-1:0] z;
  } quat_t;

  // one gyro sample after ingress, rotated into each source frame
  typedef struct packed {
    logic [STAMP_W-1:0]                      stamp;  // timebase at acceptance minus group delay
    logic [31:0]                             dt;     // ticks since the previous sample
    logic [NUM_SOURCES-1:0][2:0][RATE_W-1:0] rate;   // signed, RATE_FRAC fraction bits
    logic                                    gap;
  } imu_sample_t;

  typedef struct packed {
    logic [SOURCE_W-1:0] source;
    logic [STAMP_W-1:0]  time_stamp;
    logic [STAMP_W-1:0]  horizon;
    logic                give_up;
    logic [QTAG_W-1:0]   tag;
    logic                extrapolate;  // advance past the horizon instead of holding
    logic [LL_SPAN_W-1:0] span_limit;
  } orient_req_t;

  typedef struct packed {
    quat_t             q;
    logic [QTAG_W-1:0] tag;
    logic              before_oldest;
    logic              after_newest;
    logic              extrapolated;
    logic              span_limited;  // span held at the limit
  } orient_rsp_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    quat_t               q_virtual;  // virtual camera after the clamp
    quat_t               q_frame;    // measured at the row-0 exposure midpoint
    logic                clamped;
    quat_t               q_scan;     // predicted at scan-out of vertex row 0
    logic [LL_BUDGET_W-1:0] row_budget;  // rows' half angle per axis, 20 fraction bits
  } frame_orient_t;

  // MESH
  typedef struct packed {
    logic signed [COORD_W-1:0] x;
    logic signed [COORD_W-1:0] y;
  } vertex_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    frame_id;
    logic [VROW_W-1:0]   vrow;
    logic [VCOL_W-1:0]   vcol;
    vertex_t             vtx;
    logic [STAMP_W-1:0]  horizon;
  } mesh_wr_t;

  // BLOCKS
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [BX_W-1:0]     bx;
    logic [BY_W-1:0]     by;
  } block_t;

  // CACHE LINES
  typedef struct packed {
    logic [SOURCE_W-1:0]   source;
    logic [BUF_IDX_W-1:0]  buffer;
    plane_e                plane;
    logic [SRC_Y_W-1:0]    row;
    logic [LINE_COL_W-1:0] col;
  } line_tag_t;

  typedef enum logic [1:0] {
    PF_DONE       = 2'd0,
    PF_RETRY_WAY  = 2'd1,
    PF_RETRY_MSHR = 2'd2,
    PF_FOOTPRINT  = 2'd3   // oldest block cannot place its line: footprint past F
  } pf_status_e;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic                oldest;  // block is the oldest being walked
    line_tag_t           tag;
    logic [ADDR_W-1:0]   addr;
  } pf_req_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    line_tag_t           tag;
    pf_status_e          status;
  } pf_rsp_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    line_tag_t           tag;
    logic [EX_TAG_W-1:0] id;
  } ex_req_t;

  typedef struct packed {
    logic [LINE_W-1:0]   data;
    logic [EX_TAG_W-1:0] id;
    logic                miss;
  } ex_rsp_t;

  typedef struct packed {
    logic [MSHR_W-1:0]    mshr;
    logic [STREAM_W-1:0]  stream;
    logic [ADDR_W-1:0]    addr;    // 64-byte aligned
    logic [ROW_CNT_W-1:0] need;    // released rows that the line needs
  } rd_req_t;

  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [LINE_W-1:0] data;
    logic              error;  // any beat had an error response
  } rd_fill_t;

  // EXECUTE STREAM
  // Position of a beat in its block, without the coordinates or samples.
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [BX_W-1:0]     bx;
    logic [BY_W-1:0]     by;
    logic [3:0]          row;         // luma row in block
    logic [4:0]          quad;        // luma quad in row
    logic [2:0]          crow;        // chroma row in block
    logic [5:0]          ccol;        // chroma pair in row
    logic                row_last;    // last quad of the luma row
    logic                crow_last;   // last pair of the chroma row
    logic                block_last;
  } beat_meta_t;

  typedef struct packed {
    logic [STREAM_W-1:0]       stream;
    logic [SEQ_W-1:0]          seq;
    logic [BX_W-1:0]           bx;
    logic [BY_W-1:0]           by;
    logic [3:0]                row;         // luma row in block
    logic [4:0]                quad;        // luma quad in row
    logic [2:0]                crow;        // chroma row in block
    logic [5:0]                ccol;        // chroma pair in row
    logic                      row_last;    // last quad of the luma row
    logic                      crow_last;   // last pair of the chroma row
    logic                      block_last;
    vertex_t [PIX_PER_CLK-1:0] luma;        // luma plane coordinates
    vertex_t                   chroma;      // chroma plane coordinates
  } coord_beat_t;

  typedef struct packed {
    logic [STREAM_W-1:0]                  stream;
    logic [SEQ_W-1:0]                     seq;
    logic [BX_W-1:0]                      bx;
    logic [BY_W-1:0]                      by;
    logic [3:0]                           row;
    logic [4:0]                           quad;
    logic [2:0]                           crow;
    logic [5:0]                           ccol;
    logic                                 row_last;
    logic                                 crow_last;
    logic                                 block_last;
    logic [PIX_PER_CLK-1:0][SAMPLE_W-1:0] luma;
    logic [SAMPLE_W-1:0]                  cb;
    logic [SAMPLE_W-1:0]                  cr;
  } pix_beat_t;

  // STATUS EVENTS
  typedef struct packed {
    logic frame_done;
    logic frame_dropped;
    logic frame_skipped;
    logic sof_taken;      // frame began
    err_e error;          // with frame_dropped
  } stream_event_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
