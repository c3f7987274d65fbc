// Sizes, formats and quaternion helpers private to the orientation path.
package kv_orient_pkg;

  import kv_pkg::*;

  // SIZES
  localparam int SAMPLE_PERIOD = 128;  // cycles between samples leaving ingress
  localparam int IMU_FIFO_DEPTH = 4;
  localparam int HIST_DEPTH = 512;
  localparam int HIST_W = 9;
  localparam int SEG_LEN = 16;
  localparam int SEG_W = 4;
  localparam int NUM_SEGS = HIST_DEPTH / SEG_LEN;
  localparam int SEGNUM_W = 5;
  localparam int PAIR_DEPTH = HIST_DEPTH / 2;
  localparam int PAIR_W = HIST_W - 1;
  localparam int Q_LAT = 32;  // query accept to response
  localparam int NLERP_LAT = 23;  // fraction, nlerp and normalization
  /* verilator lint_off UNUSEDPARAM */
  localparam int EXTRAP_LAT = 24;  // step past the horizon, added to Q_LAT with late latch
  /* verilator lint_on UNUSEDPARAM */
  localparam int GIVEUP_W = 24;

  // FORMATS
  localparam int ACC_W = 68;  // lane accumulator, 60 fraction bits for Q2.30 products
  localparam int SUM_W = 70;
  localparam int MANT_W = 32;
  localparam int EXP_W = 5;
  localparam int DT_W = 31;
  localparam int HDT_W = 31;  // dt / 2 in seconds, 35 fraction bits
  localparam logic signed [QUAT_W-1:0] Q_ONE = 32'sh4000_0000;
  localparam logic signed [QUAT_W-1:0] H_LIMIT = 32'sh0400_0000;  // 2^-4 rad

  typedef logic signed [QUAT_W-1:0] lane_t;
  typedef lane_t [3:0] lanes_t;  // index 0 is w
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic [MANT_W-1:0] mant;  // Q1.31, 1 / interval = mant * 2^-exp
    logic [EXP_W-1:0]  exp;
  } recip_t;

  // one history entry as stored in the even and odd banks
  typedef struct packed {
    quat_t [NUM_SOURCES-1:0] q;
    recip_t                  recip;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);
  localparam int SEGWORD_W = SEG_LEN * STAMP_W;

  // LOOKUP
  localparam int QPORT_W = $clog2(kv_pkg::NUM_QPORTS);
  localparam int STAMP_HALF_W = kv_pkg::STAMP_W / 2;

  typedef struct packed {
    logic [QPORT_W-1:0]        port;
    logic [kv_pkg::QTAG_W-1:0] tag;
    logic                      before_oldest;
    logic                      after_newest;
    logic                      give_up;
  } query_info_t;

  // a found pair, with the stamp difference taken over its low half
  typedef struct packed {
    query_info_t                 info;
    logic [kv_pkg::SOURCE_W-1:0] source;
    logic                        lower_odd;
    logic                        lower_newest;
    logic                        upper_newest;
    logic                        empty;
    logic                        f_zero;
    logic [STAMP_HALF_W:0]       offset_low;
    logic [STAMP_HALF_W-1:0]     time_high;
    logic [STAMP_HALF_W-1:0]     lower_high;
  } pair_sel_t;

  // QUATERNION HELPERS
  function automatic lanes_t quat_to_lanes(input quat_t q);
    lanes_t lanes;
    lanes[0] = q.w;
    lanes[1] = q.x;
    lanes[2] = q.y;
    lanes[3] = q.z;
    return lanes;
  endfunction

  function automatic quat_t lanes_to_quat(input lanes_t lanes);
    quat_t q;
    q.w = lanes[0];
    q.x = lanes[1];
    q.y = lanes[2];
    q.z = lanes[3];
    return q;
  endfunction

  function automatic quat_t quat_identity();
    quat_t q;
    q.w = Q_ONE;
    q.x = '0;
    q.y = '0;
    q.z = '0;
    return q;
  endfunction

  function automatic lane_t neg_sat(input lane_t value);
    if (value == {1'b1, {(QUAT_W - 1) {1'b0}}}) begin
      return {1'b0, {(QUAT_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  function automatic lane_t sub_sat(input lane_t a, input lane_t b);
    logic signed [QUAT_W:0] diff;
    diff = {a[QUAT_W-1], a} - {b[QUAT_W-1], b};
    if (diff[QUAT_W] != diff[QUAT_W-1]) begin
      return diff[QUAT_W] ? {1'b1, {(QUAT_W - 1) {1'b0}}} : {1'b0, {(QUAT_W - 1) {1'b1}}};
    end
    return diff[QUAT_W-1:0];
  endfunction

  // Saturate a wide signed value to 32 bits.
  localparam logic signed [SUM_W-1:0] LANE_MAX = SUM_W'(32'sh7fff_ffff);
  localparam logic signed [SUM_W-1:0] LANE_MIN = SUM_W'(32'sh8000_0000);

  function automatic lane_t sat_lane(input logic signed [SUM_W-1:0] value);
    if (value > LANE_MAX) begin
      return LANE_MAX[QUAT_W-1:0];
    end
    if (value < LANE_MIN) begin
      return LANE_MIN[QUAT_W-1:0];
    end
    return value[QUAT_W-1:0];
  endfunction

  // Round an accumulator with 60 fraction bits to Q2.30, ties toward plus infinity.
  function automatic lane_t round30(input acc_t acc);
    logic signed [SUM_W-1:0] wide;
    wide = (SUM_W'(acc) + SUM_W'(64'sd1 << 29)) >>> 30;
    return sat_lane(wide);
  endfunction

  // Hamilton product term j of a (x) b: lane c multiplies a[j] by b[c ^ j].
  // Signs of the twelve cross terms, bit c of entry j set where negative.
  localparam logic [3:0] QMUL_NEG[4] = '{4'b0000, 4'b0101, 4'b1001, 4'b0011};

  function automatic lanes_t qmul_term_a(input lanes_t a, input logic conj_a, input int unsigned j);
    lanes_t lanes;
    lane_t  aj;
    aj = (conj_a && j != 0) ? neg_sat(a[j]) : a[j];
    for (int c = 0; c < 4; c++) begin
      lanes[c] = QMUL_NEG[j][c] ? neg_sat(aj) : aj;
    end
    return lanes;
  endfunction

  function automatic lanes_t qmul_term_b(input lanes_t b, input int unsigned j);
    lanes_t lanes;
    for (int c = 0; c < 4; c++) begin
      lanes[c] = b[c^j];
    end
    return lanes;
  endfunction

  function automatic lanes_t broadcast(input lane_t value);
    lanes_t lanes;
    for (int c = 0; c < 4; c++) begin
      lanes[c] = value;
    end
    return lanes;
  endfunction

  // Newton gain (3 - n) / 2 in Q2.30 from a squared norm n >= 0 with 60 fraction bits.
  // With n = nh 2^31 + nl this is (3 2^60 - n + 2^30) >>> 31 exactly, formed
  // without a 70-bit subtraction: 3 2^29 - nh, less one when nl exceeds 2^30.
  localparam int GAIN_W = 35;

  function automatic lane_t newton_gain(input logic signed [SUM_W-1:0] norm);
    logic signed [GAIN_W-1:0] high;
    logic signed [GAIN_W-1:0] gain;
    logic                     low_over;
    high     = GAIN_W'(norm >>> 31);
    low_over = (norm[30:0] > 31'h4000_0000);
    gain     = (GAIN_W'(3) <<< 29) - high - GAIN_W'(low_over);
    if (norm > (SUM_W'(1) <<< 64)) begin
      return LANE_MIN[QUAT_W-1:0];
    end
    if (gain > GAIN_W'(32'sh7fff_ffff)) begin
      return LANE_MAX[QUAT_W-1:0];
    end
    if (gain < GAIN_W'(32'sh8000_0000)) begin
      return LANE_MIN[QUAT_W-1:0];
    end
    return gain[QUAT_W-1:0];
  endfunction

endpackage
