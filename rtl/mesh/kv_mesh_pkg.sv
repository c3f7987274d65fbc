// Types and the row program of the mesh generator.
package kv_mesh_pkg;

  localparam int WORD_W = 32;
  localparam int COL_W = kv_pkg::VCOL_W;
  localparam int NUM_COLS = kv_pkg::MESH_VTX_X;
  localparam int NUM_ROWS = kv_pkg::MESH_VTX_Y;
  localparam int NUM_SLOTS = 3;  // shared multipliers
  localparam int SHIFT_W = 6;
  localparam int RING_DEPTH = kv_pkg::NUM_STREAMS * NUM_COLS;
  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int VERTEX_W = 2 * kv_pkg::COORD_W;
  localparam int ITERATIONS = 2;  // rolling-shutter solve
  localparam int Q28_ONE = 1 << 28;
  localparam int SZ_MIN = 1 << 24;  // 1/16 in Q4.28
  localparam int DOT_LAT = 10;  // dot step, issue to write
  localparam int ROW_Q8_W = kv_pkg::SRC_Y_W + kv_pkg::COORD_FRAC;
  localparam int LENS_LAT = 21;  // lens step, issue to write
  localparam int SCAN_TAG = NUM_COLS;  // tag of a row's scan-out query
  localparam int LIMIT_LAT = 5;  // limit step, issue to store

  // COLUMN REGISTERS
  typedef enum logic [4:0] {
    REG_DX = 5'd0,
    REG_DY = 5'd1,
    REG_TX = 5'd2,
    REG_TY = 5'd3,
    REG_TZ = 5'd4,
    REG_WX = 5'd5,
    REG_WY = 5'd6,
    REG_WZ = 5'd7,
    REG_SX = 5'd8,
    REG_SY = 5'd9,
    REG_SZ = 5'd10,
    REG_RM = 5'd11,  // reciprocal mantissa, Q2.30
    REG_RE = 5'd12,  // reciprocal exponent, bit 5 marks s.z out of range
    REG_XS = 5'd13,
    REG_YS = 5'd14,
    REG_QW = 5'd15,  // queried orientation
    REG_QX = 5'd16,
    REG_QY = 5'd17,
    REG_QZ = 5'd18
  } reg_e;

  localparam int NUM_REGS = 19;
  localparam int RE_INVALID = 5;

  // OPERAND SOURCES
  typedef enum logic [4:0] {
    SRC_ZERO    = 5'd0,
    SRC_ONE     = 5'd1,   // 1.0 in Q4.28
    SRC_DX      = 5'd2,
    SRC_DY      = 5'd3,
    SRC_TX      = 5'd4,
    SRC_TY      = 5'd5,
    SRC_TZ      = 5'd6,
    SRC_WX      = 5'd7,
    SRC_WY      = 5'd8,
    SRC_WZ      = 5'd9,
    SRC_SX      = 5'd10,
    SRC_SY      = 5'd11,
    SRC_SZ      = 5'd12,
    SRC_RM      = 5'd13,
    SRC_VW      = 5'd14,  // virtual orientation
    SRC_VX      = 5'd15,
    SRC_VY      = 5'd16,
    SRC_VZ      = 5'd17,
    SRC_MW      = 5'd18,  // measured orientation, frame or queried
    SRC_MX      = 5'd19,
    SRC_MY      = 5'd20,
    SRC_MZ      = 5'd21,
    SRC_SCALE_X = 5'd22,
    SRC_SCALE_Y = 5'd23,
    SRC_U2P1    = 5'd24,  // 2 u + 1 of the column
    SRC_V2P1    = 5'd25,  // 2 v + 1 of the row
    SRC_FX      = 5'd26,
    SRC_FY      = 5'd27,
    SRC_KX      = 5'd28,  // crop offset terms, Q15.17
    SRC_KY      = 5'd29,
    SRC_CX      = 5'd30,
    SRC_CY      = 5'd31
  } src_e;

  typedef enum logic [2:0] {
    OP_DOT   = 3'd0,  // sum of products, saturated to 32 bits
    OP_OUT   = 3'd1,  // sum of products rounded to a vertex coordinate
    OP_RECIP = 3'd2,
    OP_QUERY = 3'd3,
    OP_LENS  = 3'd4,  // lens offset added to the vertex
    OP_LIMIT = 3'd5   // row limit, stores the vertex
  } op_e;

  typedef struct packed {
    op_e                  op;
    src_e [NUM_SLOTS-1:0] a;
    src_e [NUM_SLOTS-1:0] b;
    logic [NUM_SLOTS-1:0] neg;
    src_e                 c;
    logic [SHIFT_W-1:0]   shift;
    logic                 use_exp;  // add the reciprocal exponent to the shift
    reg_e                 dst;
  } instr_t;

  // PROGRAM
  localparam int PC_W = 5;
  localparam int PC_VIRTUAL = 6;  // first step that reads q_v
  localparam int PC_QUERY = 12;
  localparam int PC_LAST = 23;
  localparam int PC_LENS = 24;  // after PC_LAST when the frame has a lens table
  localparam int PC_LIMIT = 25;  // after the last estimate of a rolling-shutter row

  function automatic instr_t dot3(input reg_e dst, input src_e c, input logic [SHIFT_W-1:0] shift,
                                  input src_e a0, input src_e b0, input logic n0, input src_e a1,
                                  input src_e b1, input logic n1, input src_e a2, input src_e b2,
                                  input logic n2);
    instr_t instr;
    instr.op      = OP_DOT;
    instr.a       = {a2, a1, a0};
    instr.b       = {b2, b1, b0};
    instr.neg     = {n2, n1, n0};
    instr.c       = c;
    instr.shift   = shift;
    instr.use_exp = 1'b0;
    instr.dst     = dst;
    return instr;
  endfunction

  function automatic instr_t dot1(input reg_e dst, input src_e c, input logic [SHIFT_W-1:0] shift,
                                  input logic use_exp, input src_e a0, input src_e b0);
    instr_t instr;
    instr = dot3(dst, c, shift, a0, b0, 1'b0, SRC_ZERO, SRC_ZERO, 1'b0, SRC_ZERO, SRC_ZERO, 1'b0);
    instr.use_exp = use_exp;
    return instr;
  endfunction

  function automatic instr_t special(input op_e op, input reg_e dst, input src_e a0);
    instr_t instr;
    instr = dot1(dst, SRC_ZERO, '0, 1'b0, a0, SRC_ZERO);
    instr.op = op;
    return instr;
  endfunction

  // The direction d = (DX, DY, 1) is rotated by q_v into w and then by the
  // conjugate of q_m into s, each as v + 2 w0 h + 2 u x h with h = u x v. The
  // T registers hold h, not t = 2 h: |v| < sqrt(33), so |h| stays below 5.75 and
  // fits Q4.28, where t reaches 11.5 at a half turn.
  // The projection holds s.x / s.z and s.y / s.z in Q8.24: with s.z at least
  // 1/16 (the marker threshold) each is below 16 sqrt(33), about 92, in size.
  function automatic instr_t program_step(input logic [PC_W-1:0] pc);
    instr_t instr;
    case (pc)
      // crop point offsets
      5'd0: instr = dot1(REG_DX, SRC_KX, 6'd0, 1'b0, SRC_SCALE_X, SRC_U2P1);
      5'd1: instr = dot1(REG_DY, SRC_KY, 6'd0, 1'b0, SRC_SCALE_Y, SRC_V2P1);
      // virtual direction
      5'd2: instr = special(OP_RECIP, REG_RM, SRC_FX);
      5'd3: instr = dot1(REG_DX, SRC_ZERO, 6'd3, 1'b1, SRC_DX, SRC_RM);
      5'd4: instr = special(OP_RECIP, REG_RM, SRC_FY);
      5'd5: instr = dot1(REG_DY, SRC_ZERO, 6'd3, 1'b1, SRC_DY, SRC_RM);
      // rotation by q_v
      5'd6:
      instr = dot3(
          REG_TX,
          SRC_ZERO,
          6'd30,
          SRC_VY,
          SRC_ONE,
          1'b0,
          SRC_VZ,
          SRC_DY,
          1'b1,
          SRC_ZERO,
          SRC_ZERO,
          1'b0
      );
      5'd7:
      instr = dot3(
          REG_TY,
          SRC_ZERO,
          6'd30,
          SRC_VZ,
          SRC_DX,
          1'b0,
          SRC_VX,
          SRC_ONE,
          1'b1,
          SRC_ZERO,
          SRC_ZERO,
          1'b0
      );
      5'd8:
      instr = dot3(
          REG_TZ,
          SRC_ZERO,
          6'd30,
          SRC_VX,
          SRC_DY,
          1'b0,
          SRC_VY,
          SRC_DX,
          1'b1,
          SRC_ZERO,
          SRC_ZERO,
          1'b0
      );
      5'd9:
      instr = dot3(REG_WX, SRC_DX, 6'd29, SRC_VW, SRC_TX, 1'b0, SRC_VY, SRC_TZ, 1'b0, SRC_VZ,
                   SRC_TY, 1'b1);
      5'd10:
      instr = dot3(REG_WY, SRC_DY, 6'd29, SRC_VW, SRC_TY, 1'b0, SRC_VZ, SRC_TX, 1'b0, SRC_VX,
                   SRC_TZ, 1'b1);
      5'd11:
      instr = dot3(REG_WZ, SRC_ONE, 6'd29, SRC_VW, SRC_TZ, 1'b0, SRC_VX, SRC_TY, 1'b0, SRC_VY,
                   SRC_TX, 1'b1);
      // orientation at the row estimate
      5'd12: instr = special(OP_QUERY, REG_QW, SRC_ZERO);
      // rotation by the conjugate of q_m
      5'd13:
      instr = dot3(
          REG_TX,
          SRC_ZERO,
          6'd30,
          SRC_MZ,
          SRC_WY,
          1'b0,
          SRC_MY,
          SRC_WZ,
          1'b1,
          SRC_ZERO,
          SRC_ZERO,
          1'b0
      );
      5'd14:
      instr = dot3(
          REG_TY,
          SRC_ZERO,
          6'd30,
          SRC_MX,
          SRC_WZ,
          1'b0,
          SRC_MZ,
          SRC_WX,
          1'b1,
          SRC_ZERO,
          SRC_ZERO,
          1'b0
      );
      5'd15:
      instr = dot3(
          REG_TZ,
          SRC_ZERO,
          6'd30,
          SRC_MY,
          SRC_WX,
          1'b0,
          SRC_MX,
          SRC_WY,
          1'b1,
          SRC_ZERO,
          SRC_ZERO,
          1'b0
      );
      5'd16:
      instr = dot3(REG_SX, SRC_WX, 6'd29, SRC_MW, SRC_TX, 1'b0, SRC_MZ, SRC_TY, 1'b0, SRC_MY,
                   SRC_TZ, 1'b1);
      5'd17:
      instr = dot3(REG_SY, SRC_WY, 6'd29, SRC_MW, SRC_TY, 1'b0, SRC_MX, SRC_TZ, 1'b0, SRC_MZ,
                   SRC_TX, 1'b1);
      5'd18:
      instr = dot3(REG_SZ, SRC_WZ, 6'd29, SRC_MW, SRC_TZ, 1'b0, SRC_MY, SRC_TX, 1'b0, SRC_MX,
                   SRC_TY, 1'b1);
      // projection
      5'd19: instr = special(OP_RECIP, REG_RM, SRC_SZ);
      5'd20: instr = dot1(REG_SX, SRC_ZERO, 6'd6, 1'b1, SRC_SX, SRC_RM);
      5'd21: instr = dot1(REG_SY, SRC_ZERO, 6'd6, 1'b1, SRC_SY, SRC_RM);
      5'd22: begin
        instr    = dot1(REG_XS, SRC_CX, 6'd24, 1'b0, SRC_FX, SRC_SX);
        instr.op = OP_OUT;
      end
      5'd23: begin
        instr    = dot1(REG_YS, SRC_CY, 6'd24, 1'b0, SRC_FY, SRC_SY);
        instr.op = OP_OUT;
      end
      // lens offset
      5'd24: instr = special(OP_LENS, REG_XS, SRC_ZERO);
      // row limit
      5'd25: instr = special(OP_LIMIT, REG_XS, SRC_ZERO);
      default: instr = special(OP_DOT, REG_DX, SRC_ZERO);
    endcase
    return instr;
  endfunction

  // DOT STEP SIDE BAND
  typedef struct packed {
    logic                 out;
    reg_e                 dst;
    logic [COL_W-1:0]     col;
    logic [NUM_SLOTS-1:0] neg;
    logic [WORD_W-1:0]    c;
    logic [SHIFT_W-1:0]   shift;
    logic                 invalid;
    logic [WORD_W-1:0]    aux;
    logic                 store;
  } dot_side_t;

  // JOB
  typedef struct packed {
    logic [kv_pkg::STREAM_W-1:0] stream;
    logic [kv_pkg::VROW_W-1:0]   vrow;
    logic [kv_pkg::SEQ_W-1:0]    frame_id;
    logic [kv_pkg::STAMP_W-1:0]  horizon;
    logic [kv_pkg::STAMP_W-1:0]  scan_time;  // t_scan of the row
    logic                        give_up;
  } job_t;

endpackage
