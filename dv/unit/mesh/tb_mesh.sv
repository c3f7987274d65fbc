// Mesh generator testbench with a double-precision reference solve.
module tb_mesh;
  import kv_pkg::*;

  localparam real TOLERANCE = 1.0 / 16.0;
  localparam real PI = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string test_name;
  int    passed = 0;
  int    failed = 0;
  int    frames_per_stream = 6;
  int    watchdog_cycles = 4000000;
  int    orient_lat = 32;  // query answer latency, 56 in the orientation unit
  real   worst_error = 0.0;
  int    cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $error("%s", what);
    end
  endtask

  // DUT PORTS
  imu_cfg_t            imu_cfg;
  stream_cfg_t         stream_cfg   [NUM_STREAMS];
  frame_t              frame        [NUM_STREAMS];
  logic                frame_start  [NUM_STREAMS];
  logic                stream_drop  [NUM_STREAMS];
  logic [STAMP_W-1:0]  newest_stamp [NUM_SOURCES];
  logic                fo_valid;
  logic                fo_ready;
  frame_orient_t       fo;
  logic                q_valid;
  logic                q_ready;
  orient_req_t         q_req;
  logic                r_valid;
  orient_rsp_t         r_rsp;
  logic                wr_valid;
  mesh_wr_t            wr;
  logic [VROW_W-1:0]   mesh_rows    [NUM_STREAMS];
  logic [VROW_W-1:0]   mesh_free    [NUM_STREAMS];
  logic                rda_valid;
  logic [STREAM_W-1:0] rda_stream;
  logic [VCOL_W-1:0]   rda_col;
  vertex_t             rda_data     [MESH_RING];
  logic                rdb_valid;
  logic [STREAM_W-1:0] rdb_stream;
  logic [VCOL_W-1:0]   rdb_col;
  vertex_t             rdb_data     [MESH_RING];
  logic                lens_wr_valid;
  lens_wr_t            lens_wr;
  logic                lens_chk_valid;
  lens_rd_t            lens_chk;
  lens_word_t          lens_chk_data;
  logic                budget_event [NUM_STREAMS];

  kv_mesh u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_imu_cfg      (imu_cfg),
    .i_stream_cfg   (stream_cfg),
    .i_frame        (frame),
    .i_frame_start  (frame_start),
    .i_stream_drop  (stream_drop),
    .i_newest_stamp (newest_stamp),
    .i_fo_valid     (fo_valid),
    .o_fo_ready     (fo_ready),
    .i_fo           (fo),
    .o_q_valid      (q_valid),
    .i_q_ready      (q_ready),
    .o_q_req        (q_req),
    .i_r_valid      (r_valid),
    .i_r_rsp        (r_rsp),
    .o_mesh_wr_valid(wr_valid),
    .o_mesh_wr      (wr),
    .o_mesh_rows    (mesh_rows),
    .i_mesh_free    (mesh_free),
    .i_rda_valid    (rda_valid),
    .i_rda_stream   (rda_stream),
    .i_rda_col      (rda_col),
    .o_rda_data     (rda_data),
    .i_rdb_valid    (rdb_valid),
    .i_rdb_stream   (rdb_stream),
    .i_rdb_col      (rdb_col),
    .o_rdb_data     (rdb_data),
    .i_lens_wr_valid (lens_wr_valid),
    .i_lens_wr       (lens_wr),
    .i_lens_chk_valid(lens_chk_valid),
    .i_lens_chk      (lens_chk),
    .o_lens_chk_data (lens_chk_data),
    .o_budget_event  (budget_event)
  );

  // QUATERNION MATH
  typedef real vec3_t[3];
  typedef real quat4_t[4];  // w, x, y, z

  function automatic quat4_t qmul(quat4_t a, quat4_t b);
    quat4_t r;
    r[0] = a[0] * b[0] - a[1] * b[1] - a[2] * b[2] - a[3] * b[3];
    r[1] = a[0] * b[1] + a[1] * b[0] + a[2] * b[3] - a[3] * b[2];
    r[2] = a[0] * b[2] - a[1] * b[3] + a[2] * b[0] + a[3] * b[1];
    r[3] = a[0] * b[3] + a[1] * b[2] - a[2] * b[1] + a[3] * b[0];
    return r;
  endfunction

  function automatic quat4_t axis_angle(real ax, real ay, real az, real angle);
    quat4_t r;
    real n = $sqrt(ax * ax + ay * ay + az * az);
    if (n == 0.0) begin
      r = '{1.0, 0.0, 0.0, 0.0};
      return r;
    end
    r[0] = $cos(angle / 2.0);
    r[1] = $sin(angle / 2.0) * ax / n;
    r[2] = $sin(angle / 2.0) * ay / n;
    r[3] = $sin(angle / 2.0) * az / n;
    return r;
  endfunction

  // R(q) v as a rotation matrix product
  function automatic vec3_t rotate(quat4_t q, vec3_t v);
    vec3_t r;
    real w = q[0], x = q[1], y = q[2], z = q[3];
    r[0] = (1 - 2 * (y * y + z * z)) * v[0] + 2 * (x * y - w * z) * v[1] + 2 * (x * z + w * y) * v[2];
    r[1] = 2 * (x * y + w * z) * v[0] + (1 - 2 * (x * x + z * z)) * v[1] + 2 * (y * z - w * x) * v[2];
    r[2] = 2 * (x * z - w * y) * v[0] + 2 * (y * z + w * x) * v[1] + (1 - 2 * (x * x + y * y)) * v[2];
    return r;
  endfunction

  function automatic vec3_t rotate_inverse(quat4_t q, vec3_t v);
    quat4_t c;
    c = '{q[0], -q[1], -q[2], -q[3]};
    return rotate(c, v);
  endfunction

  function automatic quat_t to_fixed(quat4_t q);
    quat_t r;
    r.w = QUAT_W'($rtoi($floor(q[0] * 2.0 ** 30 + 0.5)));
    r.x = QUAT_W'($rtoi($floor(q[1] * 2.0 ** 30 + 0.5)));
    r.y = QUAT_W'($rtoi($floor(q[2] * 2.0 ** 30 + 0.5)));
    r.z = QUAT_W'($rtoi($floor(q[3] * 2.0 ** 30 + 0.5)));
    return r;
  endfunction

  function automatic quat4_t from_fixed(quat_t q);
    quat4_t r;
    r[0] = real'(q.w) / 2.0 ** 30;
    r[1] = real'(q.x) / 2.0 ** 30;
    r[2] = real'(q.y) / 2.0 ** 30;
    r[3] = real'(q.z) / 2.0 ** 30;
    return r;
  endfunction

  // ORIENTATION MODEL
  // Each source turns at a constant rate about a fixed axis from a base
  // orientation, restarting every 40 million ticks where the frames are
  // spaced, which stands in for the gyro history.
  quat4_t src_base  [NUM_SOURCES];
  real    src_rate  [NUM_SOURCES][3];  // rad per tick

  function automatic quat4_t orientation_at(int source, longint unsigned t);
    real    elapsed = real'(t % 64'd40_000_000) - 2.0e6;
    quat4_t step;
    step = axis_angle(src_rate[source][0], src_rate[source][1], src_rate[source][2],
                      elapsed * $sqrt(src_rate[source][0] ** 2 + src_rate[source][1] ** 2
                                      + src_rate[source][2] ** 2));
    return qmul(src_base[source], step);
  endfunction

  // QUERY RESPONDER
  typedef struct {
    int          due;
    orient_rsp_t rsp;
  } pending_t;

  pending_t pending [$];
  int       queries = 0;
  int       queries_given_up = 0;
  int       queries_extrapolated = 0;
  int       queries_span_limited = 0;
  int       queries_scan = 0;
  int       ready_percent = 80;

  // A request with extrapolate set is advanced from its horizon at the rate
  // of the history interval that holds the horizon, which for a constant rate
  // is the orientation at the horizon plus the span. That interval is
  // complete only once a sample is stamped after the horizon, and a request
  // raised before is answered as without extrapolation.
  always @(posedge clk) begin
    if (rst_n && q_valid && q_ready) begin
      pending_t       p;
      longint unsigned t;
      p.rsp = '0;
      t = (q_req.time_stamp < q_req.horizon) ? q_req.time_stamp : q_req.horizon;
      if (q_req.extrapolate && !q_req.give_up && q_req.time_stamp > q_req.horizon
          && q_req.horizon < newest_stamp[q_req.source]) begin
        longint unsigned span;
        span = q_req.time_stamp - q_req.horizon;
        p.rsp.extrapolated = 1'b1;
        if (span > 64'(q_req.span_limit)) begin
          span = 64'(q_req.span_limit);
          p.rsp.span_limited = 1'b1;
          queries_span_limited++;
        end
        t = q_req.horizon + span;
        queries_extrapolated++;
      end
      p.due = cycle + orient_lat;
      p.rsp.q = to_fixed(orientation_at(q_req.source, t));
      p.rsp.tag = q_req.tag;
      p.rsp.before_oldest = 1'b0;
      p.rsp.after_newest = q_req.give_up;
      pending.push_back(p);
      queries++;
      if (q_req.give_up) queries_given_up++;
      if (int'(q_req.tag) == MESH_VTX_X) queries_scan++;
    end
  end

  always @(negedge clk) begin
    q_ready <= rst_n && ($urandom_range(0, 99) < ready_percent);
    r_valid <= 1'b0;
    if (pending.size() > 0 && pending[0].due <= cycle) begin
      r_valid <= 1'b1;
      r_rsp <= pending.pop_front().rsp;
    end
  end

  // STREAM SETUP
  typedef struct {
    real    fx, fy, cx, cy;
    int     width, height;
    longint line_time, exposure, lead;
    longint unsigned sof;
    real    crop_x, crop_y, scale_x, scale_y;
    int     out_w, out_h, margin_y;
    int     margin_x;  // 0.1 width unless margin_x_set
    bit     margin_x_set;
    bit     rs_en;
    int     source;
    quat4_t q_v, q_f;
    int     frame_id;
    bit     lens_en;
    int     lens_scale_x, lens_scale_y;  // Q0.24
    int     lens_pad, lens_bank;
    bit     preview;
    // late latch
    bit     ll_en, eis_off, reread;
    longint unsigned event_stamp;
    longint ll_offset, ll_step, ll_lead, ll_span;
    int     ll_budget;  // Q.20 half angle
    quat4_t q_scan;
    int     row_budget;  // fo.row_budget, ll_budget unless row_budget_set
    bit     row_budget_set;
  } setup_t;

  // LENS TABLES
  // Offsets in Q10.5 pixels, by source, bank and word 33 b + a.
  int lens_dx [NUM_SOURCES][LENS_BANKS][LENS_WORDS];
  int lens_dy [NUM_SOURCES][LENS_BANKS][LENS_WORDS];

  task automatic write_table(int source, int bank);
    for (int i = 0; i < LENS_WORDS; i++) begin
      @(negedge clk);
      lens_wr_valid = 1'b1;
      lens_wr.source = SOURCE_W'(source);
      lens_wr.bank = LENS_BANK_W'(bank);
      lens_wr.index = LENS_INDEX_W'(i);
      lens_wr.data.dx = 16'(lens_dx[source][bank][i]);
      lens_wr.data.dy = 16'(lens_dy[source][bank][i]);
    end
    @(negedge clk);
    lens_wr_valid = 1'b0;
  endtask

  // Offset in pixels interpolated in double precision at a source position.
  function automatic void lens_offset_real(setup_t s, real x, real y, output real ox,
                                           output real oy);
    real gx, gy, u, v;
    int  a, b;
    int  w00, w10, w01, w11;
    gx = (x + 0.5) * real'(s.lens_scale_x) / 2.0 ** 24;
    gy = (y + 0.5) * real'(s.lens_scale_y) / 2.0 ** 24;
    if (gx < 0.0) gx = 0.0;
    if (gx > 32.0) gx = 32.0;
    if (gy < 0.0) gy = 0.0;
    if (gy > 16.0) gy = 16.0;
    a = $rtoi($floor(gx));
    b = $rtoi($floor(gy));
    if (a > 31) a = 31;
    if (b > 15) b = 15;
    u = gx - a;
    v = gy - b;
    w00 = 33 * b + a;
    w10 = w00 + 1;
    w01 = w00 + 33;
    w11 = w01 + 1;
    ox = ((1.0 - v) * ((1.0 - u) * lens_dx[s.source][s.lens_bank][w00] + u * lens_dx[s.source][s.lens_bank][w10])
          + v * ((1.0 - u) * lens_dx[s.source][s.lens_bank][w01] + u * lens_dx[s.source][s.lens_bank][w11])) / 32.0;
    oy = ((1.0 - v) * ((1.0 - u) * lens_dy[s.source][s.lens_bank][w00] + u * lens_dy[s.source][s.lens_bank][w10])
          + v * ((1.0 - u) * lens_dy[s.source][s.lens_bank][w01] + u * lens_dy[s.source][s.lens_bank][w11])) / 32.0;
  endfunction

  // Offset in Q16.8 of the integer interpolation that the mesh specification gives.
  function automatic void lens_offset_exact(setup_t s, longint xu, longint yu, output longint ox,
                                            output longint oy, output int kind);
    longint tx, ty, a, b, u, v;
    longint p00, p10, p01, p11, h0, h1, o;
    tx = (xu + 128) * longint'(s.lens_scale_x);
    ty = (yu + 128) * longint'(s.lens_scale_y);
    kind = 0;
    if (tx < 0 || tx > (64'sd32 <<< 32) || ty < 0 || ty > (64'sd16 <<< 32)) kind = 3;
    if (tx < 0) tx = 0;
    if (tx > (64'sd32 <<< 32)) tx = 64'sd32 <<< 32;
    if (ty < 0) ty = 0;
    if (ty > (64'sd16 <<< 32)) ty = 64'sd16 <<< 32;
    a = tx >>> 32;
    b = ty >>> 32;
    if (a > 31) a = 31;
    if (b > 15) b = 15;
    u = (tx - (a <<< 32)) >>> 16;
    v = (ty - (b <<< 32)) >>> 16;
    if (kind == 0) kind = (u == 0 && v == 0) ? 1 : (u == 0 || v == 0 || u == 65536 || v == 65536) ? 2 : 0;
    for (int c = 0; c < 2; c++) begin
      int w;
      w = 33 * int'(b) + int'(a);
      p00 = c ? lens_dy[s.source][s.lens_bank][w] : lens_dx[s.source][s.lens_bank][w];
      p10 = c ? lens_dy[s.source][s.lens_bank][w+1] : lens_dx[s.source][s.lens_bank][w+1];
      p01 = c ? lens_dy[s.source][s.lens_bank][w+33] : lens_dx[s.source][s.lens_bank][w+33];
      p11 = c ? lens_dy[s.source][s.lens_bank][w+34] : lens_dx[s.source][s.lens_bank][w+34];
      h0 = (p00 * 65536 + u * (p10 - p00)) >>> 5;
      h1 = (p01 * 65536 + u * (p11 - p01)) >>> 5;
      o = h0 * 65536 + v * (h1 - h0);
      if (c == 0) ox = (o + (64'sd1 <<< 23)) >>> 24;
      else oy = (o + (64'sd1 <<< 23)) >>> 24;
    end
  endfunction

  setup_t setup [NUM_STREAMS];

  function automatic real quantize(real value, int frac);
    return $floor(value * 2.0 ** frac + 0.5) / 2.0 ** frac;
  endfunction

  // Builds a random legal frame for stream n: scale 0.25 to 2.0 on each axis,
  // a crop inside the source with its margin, and a correction of up to the
  // margin angle plus up to 3 degrees of roll.
  function automatic setup_t random_setup(int n, int frame_id, int rs_mode);
    setup_t s;
    real    max_scale, angle_x, angle_y, roll;
    real    crop_w, crop_h, margin_x;
    s.source = n % NUM_SOURCES;
    s.width = 2 * $urandom_range(1024, 4096);
    s.height = 2 * $urandom_range(768, 2048);
    s.fx = quantize(real'(s.width) * (0.7 + 0.5 * $urandom_range(0, 1000) / 1000.0), 16);
    s.fy = quantize(s.fx * (0.98 + 0.04 * $urandom_range(0, 1000) / 1000.0), 16);
    s.cx = quantize(real'(s.width) / 2.0 + $urandom_range(0, 2000) / 100.0 - 10.0, 16);
    s.cy = quantize(real'(s.height) / 2.0 + $urandom_range(0, 2000) / 100.0 - 10.0, 16);
    s.line_time = $urandom_range(2000, 9000);
    s.exposure = $urandom_range(1000, 4000000);
    s.lead = longint'($urandom_range(0, 200000)) - 100000;
    s.sof = 64'd2_000_000 + 64'(frame_id) * 64'd40_000_000 + 64'($urandom_range(0, 1000));
    s.out_w = 4 * $urandom_range(64, 1024);
    s.out_h = 2 * $urandom_range(128, 2048);
    s.margin_y = int'(0.1 * s.height);
    margin_x = 0.1 * s.width;
    // scale so that the crop with its margin fits the source
    max_scale = (real'(s.width) - 2.0 * margin_x) / real'(s.out_w);
    if ((real'(s.height) - 2.0 * s.margin_y) / real'(s.out_h) < max_scale) begin
      max_scale = (real'(s.height) - 2.0 * s.margin_y) / real'(s.out_h);
    end
    if (max_scale > 2.0) max_scale = 2.0;
    if (max_scale < 0.25) begin
      // shrink the output until a scale of 0.25 fits
      s.out_w = 4 * $rtoi((real'(s.width) - 2.0 * margin_x) / 0.25 / 4.0);
      if (s.out_w > 4096) s.out_w = 4096;
      s.out_h = 2 * $rtoi((real'(s.height) - 2.0 * s.margin_y) / 0.25 / 2.0);
      if (s.out_h > 4096) s.out_h = 4096;
      max_scale = 0.25;
    end
    s.scale_x = quantize(0.25 + (max_scale - 0.25) * $urandom_range(0, 1000) / 1000.0, 16);
    s.scale_y = quantize(0.25 + (max_scale - 0.25) * $urandom_range(0, 1000) / 1000.0, 16);
    if (s.scale_x * s.out_w > s.width - 2.0 * margin_x) s.scale_x = 0.25;
    if (s.scale_y * s.out_h > s.height - 2.0 * s.margin_y) s.scale_y = 0.25;
    crop_w = s.scale_x * s.out_w;
    crop_h = s.scale_y * s.out_h;
    s.crop_x = quantize(margin_x + (real'(s.width) - 2.0 * margin_x - crop_w) * $urandom_range(0, 1000) / 1000.0, 8);
    s.crop_y = quantize(s.margin_y + (real'(s.height) - 2.0 * s.margin_y - crop_h) * $urandom_range(0, 1000) / 1000.0, 8);
    s.rs_en = (rs_mode == 2) ? ($urandom_range(0, 1) == 1) : (rs_mode == 1);
    // correction: pan and tilt up to the margin angle, roll up to 3 degrees
    angle_x = $atan(margin_x / s.fx) * ($urandom_range(0, 2000) / 1000.0 - 1.0);
    angle_y = $atan(s.margin_y / s.fy) * ($urandom_range(0, 2000) / 1000.0 - 1.0);
    roll = 3.0 * PI / 180.0 * ($urandom_range(0, 2000) / 1000.0 - 1.0);
    s.q_f = orientation_at(s.source, s.sof + 64'(s.exposure >> 1));
    s.q_v = qmul(s.q_f, qmul(axis_angle(0, 1, 0, angle_x), qmul(axis_angle(1, 0, 0, angle_y),
                                                                 axis_angle(0, 0, 1, roll))));
    s.frame_id = frame_id;
    return s;
  endfunction

  function automatic void apply_setup(int n, setup_t s);
    stream_cfg_t c;
    frame_t      f;
    c = '0;
    f = '0;
    c.enable = 1'b1;
    c.source = SOURCE_W'(s.source);
    c.out_w = OUT_DIM_W'(s.out_w);
    c.out_h = OUT_DIM_W'(s.out_h);
    c.crop_x = 24'($rtoi(s.crop_x * 256.0));
    c.crop_y = 24'($rtoi(s.crop_y * 256.0));
    c.scale_x = 18'($rtoi(s.scale_x * 65536.0));
    c.scale_y = 18'($rtoi(s.scale_y * 65536.0));
    c.margin_x = s.margin_x_set ? 16'(s.margin_x) : 16'($rtoi(0.1 * s.width));
    c.margin_y = 16'(s.margin_y);
    c.eis_en = !s.eis_off;
    c.rs_en = s.rs_en;
    c.ll_en = s.ll_en;
    c.ll_offset = 32'(s.ll_offset);
    c.ll_step = LL_STEP_W'(s.ll_step);
    c.ll_lead = 32'(s.ll_lead);
    c.ll_span = LL_SPAN_W'(s.ll_span);
    c.ll_budget = LL_BUDGET_W'(s.ll_budget);
    c.lead = 32'(s.lead);
    c.cls = s.preview ? CLASS_PREVIEW : CLASS_BULK;
    f.running = 1'b1;
    f.frame_id = SEQ_W'(s.frame_id);
    f.src.width = SRC_X_W'(s.width);
    f.src.height = SRC_Y_W'(s.height);
    f.src.line_time = 32'(s.line_time);
    f.src.exposure = 32'(s.exposure);
    f.src.fx = 32'($rtoi(s.fx * 65536.0));
    f.src.fy = 32'($rtoi(s.fy * 65536.0));
    f.src.cx = 32'($rtoi(s.cx * 65536.0));
    f.src.cy = 32'($rtoi(s.cy * 65536.0));
    f.src.lens_en = s.lens_en;
    f.src.lens_scale_x = LENS_SCALE_W'(s.lens_scale_x);
    f.src.lens_scale_y = LENS_SCALE_W'(s.lens_scale_y);
    f.src.lens_row_pad = LENS_PAD_W'(s.lens_pad);
    f.src.lens_bank = LENS_BANK_W'(s.lens_bank);
    f.sof_stamp = s.sof;
    f.event_stamp = s.event_stamp;
    f.reread = s.reread;
    stream_cfg[n] = c;
    frame[n] = f;
  endfunction

  // REFERENCE SOLVE
  // A horizon below zero is taken as zero. The stamps of these tests stay far below 2^63, so
  // signed arithmetic shows the borrow.
  function automatic longint unsigned source_horizon(setup_t s, int j);
    longint yc_q17, nominal, cell_h, h;
    cell_h = (s.out_h + 15) >> 4;
    yc_q17 = longint'($rtoi(s.crop_y * 256.0)) * 512 + longint'($rtoi(s.scale_y * 65536.0)) * (2 * j * cell_h + 1) - 65536;
    nominal = (yc_q17 >>> 17) + s.margin_y + (s.lens_en ? s.lens_pad : 0);
    if (nominal < 0) nominal = 0;
    if (nominal > s.height - 1) nominal = s.height - 1;
    h = longint'(s.sof) + nominal * s.line_time + (s.exposure >> 1) - s.lead;
    return (h < 0) ? 64'd0 : 64'(h);
  endfunction

  function automatic longint unsigned scan_time(setup_t s, int j);
    return s.event_stamp + 64'(s.ll_offset) + 64'(j) * 64'(s.ll_step);
  endfunction

  function automatic longint unsigned latch_horizon(setup_t s, int j);
    longint h;
    h = longint'(scan_time(s, j)) - s.ll_lead;
    return (h < 0) ? 64'd0 : 64'(h);
  endfunction

  // H_ll of a late-latch row, the earlier of both terms unless the frame re-reads
  function automatic longint unsigned horizon_of(setup_t s, int j);
    longint unsigned source, latch;
    source = source_horizon(s, j);
    if (!s.ll_en) return source;
    latch = latch_horizon(s, j);
    if (s.reread || latch < source) return latch;
    return source;
  endfunction

  // The answer to a query of row j at time t, extrapolated past the horizon
  // with late latch and held there without.
  function automatic quat4_t answer_of(setup_t s, int j, longint unsigned t);
    longint unsigned horizon, span;
    horizon = horizon_of(s, j);
    if (t <= horizon) return orientation_at(s.source, t);
    if (!s.ll_en) return orientation_at(s.source, horizon);
    span = t - horizon;
    if (span > 64'(s.ll_span)) span = 64'(s.ll_span);
    return orientation_at(s.source, horizon + span);
  endfunction

  // The smoother's row budget of the frame, which a test may set below or above ll_budget.
  function automatic int row_budget_of(setup_t s);
    return s.row_budget_set ? s.row_budget : s.ll_budget;
  endfunction

  function automatic quat4_t normalized(quat4_t q);
    real n;
    quat4_t r;
    n = $sqrt(q[0] * q[0] + q[1] * q[1] + q[2] * q[2] + q[3] * q[3]);
    foreach (q[k]) r[k] = q[k] / n;
    return r;
  endfunction

  // The virtual camera of row j, its own with stabilization off under late
  // latch: the turn from the scan-out of row 0 to that of row j, limited to
  // the budget on each axis, on top of the frame's. near_limit reports a turn
  // component within a few units of 2^-30 of the budget.
  function automatic quat4_t row_camera(setup_t s, int j, output bit clamped, output bit near_limit);
    quat4_t q_s, r;
    real    budget;
    clamped = 1'b0;
    near_limit = 1'b0;
    if (!(s.ll_en && s.eis_off)) return s.q_v;
    q_s = from_fixed(to_fixed(answer_of(s, j, scan_time(s, j))));
    r = qmul('{s.q_scan[0], -s.q_scan[1], -s.q_scan[2], -s.q_scan[3]}, q_s);
    if (r[0] < 0.0) foreach (r[k]) r[k] = -r[k];
    budget = real'(row_budget_of(s)) / 2.0 ** 20;
    for (int k = 1; k < 4; k++) begin
      real size;
      size = (r[k] < 0.0) ? -r[k] : r[k];
      if (size > budget - 16.0 / 2.0 ** 30 && size < budget + 16.0 / 2.0 ** 30) near_limit = 1'b1;
      if (r[k] > budget) begin
        r[k] = budget;
        clamped = 1'b1;
      end else if (r[k] < -budget) begin
        r[k] = -budget;
        clamped = 1'b1;
      end
    end
    if (r[0] < 63.0 / 64.0) r[0] = 63.0 / 64.0;
    return normalized(qmul(s.q_v, normalized(r)));
  endfunction

  // s.z of the reference's last projection, and the largest component of 2 u x v in the
  // rotations of its last vertex, for the steep-direction test.
  real ref_sz = 1.0;
  real ref_turn = 0.0;

  function automatic void note_turn(quat4_t q, vec3_t v);
    real t[3];
    t[0] = 2.0 * (q[2] * v[2] - q[3] * v[1]);
    t[1] = 2.0 * (q[3] * v[0] - q[1] * v[2]);
    t[2] = 2.0 * (q[1] * v[1] - q[2] * v[0]);
    foreach (t[k]) begin
      if (t[k] > ref_turn) ref_turn = t[k];
      if (-t[k] > ref_turn) ref_turn = -t[k];
    end
  endfunction

  function automatic void project(setup_t s, vec3_t w, quat4_t q_m, output real xs, output real ys);
    vec3_t d;
    quat4_t c;
    c = '{q_m[0], -q_m[1], -q_m[2], -q_m[3]};
    note_turn(c, w);
    d = rotate_inverse(q_m, w);
    ref_sz = d[2];
    if (d[2] < 1.0 / 16.0) begin
      xs = -32768.0;
      ys = -32768.0;
      return;
    end
    xs = s.fx * d[0] / d[2] + s.cx;
    ys = s.fy * d[1] / d[2] + s.cy;
    if (xs < -32768.0) xs = -32768.0;
    if (xs > 32768.0 - 1.0 / 256) xs = 32768.0 - 1.0 / 256;
    if (ys < -32768.0) ys = -32768.0;
    if (ys > 32768.0 - 1.0 / 256) ys = 32768.0 - 1.0 / 256;
  endfunction

  // Undistorted position to distorted, with the marker of a direction behind the source kept.
  function automatic void distort(setup_t s, inout real xs, inout real ys);
    real ox, oy;
    if (!s.lens_en || (xs == -32768.0 && ys == -32768.0)) return;
    lens_offset_real(s, xs, ys, ox, oy);
    xs += ox;
    ys += oy;
    if (xs < -32768.0) xs = -32768.0;
    if (xs > 32768.0 - 1.0 / 256) xs = 32768.0 - 1.0 / 256;
    if (ys < -32768.0) ys = -32768.0;
    if (ys > 32768.0 - 1.0 / 256) ys = 32768.0 - 1.0 / 256;
  endfunction

  // Estimate 0 of vertex (i, j), and estimate 2 unless only the first is asked for. Without
  // rolling-shutter correction estimate 2 is estimate 0.
  function automatic void solve_vertex(setup_t s, int i, int j, bit first_only, output real x0,
                                       output real y0, output real xs, output real ys);
    longint      cell_w, cell_h;
    real         xc, yc;
    vec3_t       d, w;
    longint unsigned t;
    real         row;
    quat4_t      q_v;
    bit          clamped, near_limit;
    cell_w = (s.out_w + 31) >> 5;
    cell_h = (s.out_h + 15) >> 4;
    xc = s.crop_x + s.scale_x * (real'(i * cell_w) + 0.5) - 0.5;
    yc = s.crop_y + s.scale_y * (real'(j * cell_h) + 0.5) - 0.5;
    d = '{(xc - s.cx) / s.fx, (yc - s.cy) / s.fy, 1.0};
    q_v = row_camera(s, j, clamped, near_limit);
    ref_turn = 0.0;
    note_turn(q_v, d);
    w = rotate(q_v, d);
    project(s, w, s.q_f, xs, ys);
    distort(s, xs, ys);
    x0 = xs;
    y0 = ys;
    if (!s.rs_en || first_only) return;
    for (int k = 0; k < 2; k++) begin
      row = quantize(ys, 8);
      if (row < 0.0) row = 0.0;
      if (row > s.height - 1) row = s.height - 1;
      t = s.sof + longint'($floor(row * real'(s.line_time))) + (s.exposure >> 1);
      project(s, w, answer_of(s, j, t), xs, ys);
      distort(s, xs, ys);
    end
  endfunction

  // A coordinate as the engine stores it, rounded to 1/256 pixel and saturated.
  function automatic real stored_coord(real value);
    value = quantize(value, 8);
    if (value < -32768.0) value = -32768.0;
    if (value > 32768.0 - 1.0 / 256) value = 32768.0 - 1.0 / 256;
    return value;
  endfunction

  // ROW LIMIT
  // A row with rs_en set is checked at its line of output pixels: output row j cell_h, or for
  // row 16 output row out_h - 1 between row 15 as stored and row 16. The line points are exact
  // integers in 2^-32 pixel, formed from estimate 2 as the engine would store it.
  localparam real    MOVE_TOLERANCE = 33.0 / 256.0;  // a row that the row limit moves
  localparam longint LINE_NEAR = 64'sd9 <<< 26;  // 9/64 pixel, past any engine's own error
  localparam longint WIDTH_NEAR = (64'sd1 <<< 29) + (64'sd1 <<< 25);  // 1/8 + 1/128 pixel
  localparam longint RAW_LIMIT = 64'sd1 <<< 23;  // of the 24-bit coordinate format

  typedef longint coord_row_t[MESH_VTX_X];

  function automatic int last_read_column(setup_t s);
    int cell_w;
    cell_w = (s.out_w + 31) >> 5;
    return (s.out_w - 1) / cell_w + 1;
  endfunction

  function automatic longint cell_weight(int size, int offset);
    longint reciprocal;
    reciprocal = ((64'sd1 <<< 20) + size / 2) / size;
    return (longint'(offset) * reciprocal + 128) >>> 8;
  endfunction

  function automatic longint column_weight(setup_t s);
    int cell_w;
    cell_w = (s.out_w + 31) >> 5;
    return cell_weight(cell_w, s.out_w - 1 - (last_read_column(s) - 1) * cell_w);
  endfunction

  function automatic longint row_weight(setup_t s);
    int cell_h;
    cell_h = (s.out_h + 15) >> 4;
    return cell_weight(cell_h, s.out_h - 1 - 15 * cell_h);
  endfunction

  function automatic longint line_weight(setup_t s, int j);
    return (j < MESH_VTX_Y - 1) ? 64'sd4096 : row_weight(s);
  endfunction

  // Line points of one axis over columns 0 to I; the entries past I repeat that of I.
  function automatic coord_row_t line_points(setup_t s, int j, coord_row_t e, coord_row_t b);
    coord_row_t p, q;
    longint     w, wx;
    int         last;
    last = last_read_column(s);
    w = line_weight(s, j);
    wx = column_weight(s);
    for (int i = 0; i <= last; i++) q[i] = 4096 * b[i] + w * (e[i] - b[i]);
    for (int i = 0; i < last; i++) p[i] = 4096 * q[i];
    p[last] = (4096 - wx) * q[last-1] + wx * q[last];
    for (int i = last + 1; i < MESH_VTX_X; i++) p[i] = p[last];
    return p;
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Bounds of a line point whose rounded pixel lies inside the source
  function automatic longint line_low();
    return -(64'sd128 <<< 24) - (64'sd1 <<< 23);
  endfunction

  function automatic longint line_high(int size);
    return ((256 * longint'(size) - 128) <<< 24) + (64'sd1 <<< 23) - 1;
  endfunction

  typedef struct {
    longint offset;     // c, in 1/256 pixel
    bit     fits;       // the offset is taken, else the coordinate is clamped
    bit     near;       // an extreme point lies so near an edge that the engine may decide otherwise
    bit     wide_near;  // the line about as wide as the source, or a read column near saturation
  } axis_limit_t;

  // The offset is taken only where the moved line lies inside and no read column saturates.
  function automatic axis_limit_t limit_axis(coord_row_t p, coord_row_t e, int last, longint w,
                                             int size);
    axis_limit_t a;
    longint      lo, hi, k, least, most, band;
    lo = line_low();
    hi = line_high(size);
    k = 4096 * w;
    least = p[0];
    most = p[0];
    foreach (p[i]) begin
      if (p[i] < least) least = p[i];
      if (p[i] > most) most = p[i];
    end
    a.offset = 0;
    if (least < lo) a.offset = (lo - least + k - 1) / k;
    else if (most > hi) a.offset = -((most - hi + k - 1) / k);
    a.fits = (least + a.offset * k >= lo) && (most + a.offset * k <= hi);
    a.near = magnitude(least - lo) <= LINE_NEAR || magnitude(most - hi) <= LINE_NEAR;
    a.wide_near = magnitude((most - least) - (hi - lo)) <= WIDTH_NEAR + k;
    // A read column within the engine's own error of saturation, on its estimate and on the
    // offset, can go either way. Any column further past must give the clamp.
    band = (LINE_NEAR >>> 24) + (LINE_NEAR + k - 1) / k;
    for (int i = 0; i <= last; i++) begin
      if (e[i] + a.offset < -RAW_LIMIT || e[i] + a.offset > RAW_LIMIT - 1) a.fits = 1'b0;
      if (magnitude(e[i] + a.offset + RAW_LIMIT) <= band
          || magnitude(e[i] + a.offset - (RAW_LIMIT - 1)) <= band) begin
        a.wide_near = 1'b1;
      end
    end
    return a;
  endfunction

  function automatic real clamp_real(real value, real low, real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic real distance(real a, real b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic real least_of(real a, real b);
    return (a < b) ? a : b;
  endfunction

  function automatic real saturate_real(real value);
    return clamp_real(value, -32768.0, 32768.0 - 1.0 / 256);
  endfunction

  function automatic longint clamp_raw(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Reference of one vertex row, with row 16 formed on the given row 15 as stored, which the
  // write monitor takes from the engine. Where the line's width is about the source's, the
  // other decision (moved or clamped) is accepted as well. A row that is moved, or that lies
  // near an edge, is held to 33/256 pixel (Mesh, Accuracy), and any other row to 1/16.
  typedef struct {
    int          row;
    bit          limited;  // rs_en set
    axis_limit_t axis[2];
    real         x[MESH_VTX_X];
    real         y[MESH_VTX_X];
    bit          other[2];
    real         x_other[MESH_VTX_X];
    real         y_other[MESH_VTX_X];
    real         tolerance[2];
    coord_row_t  raw_x;  // as the model stores it
    coord_row_t  raw_y;
    coord_row_t  line_x;
    coord_row_t  line_y;
    real         sz[MESH_VTX_X];
    real         turn[MESH_VTX_X];
  } row_ref_t;

  function automatic void row_reference(setup_t s, int j, row_ref_t above, output row_ref_t r);
    coord_row_t estimate_x, estimate_y, base_x, base_y;
    real        x0, y0;
    longint     w;
    r.row = j;
    for (int i = 0; i < MESH_VTX_X; i++) begin
      solve_vertex(s, i, j, 1'b0, x0, y0, r.x[i], r.y[i]);
      r.sz[i] = ref_sz;
      r.turn[i] = ref_turn;
      estimate_x[i] = longint'($rtoi(stored_coord(r.x[i]) * 256.0));
      estimate_y[i] = longint'($rtoi(stored_coord(r.y[i]) * 256.0));
      base_x[i] = (j == MESH_VTX_Y - 1) ? above.raw_x[i] : 0;
      base_y[i] = (j == MESH_VTX_Y - 1) ? above.raw_y[i] : 0;
    end
    r.raw_x = estimate_x;
    r.raw_y = estimate_y;
    r.x_other = r.x;
    r.y_other = r.y;
    r.other = '{default: 1'b0};
    r.tolerance = '{default: TOLERANCE};
    w = line_weight(s, j);
    r.limited = s.rs_en;
    for (int k = 0; k < 2; k++) begin
      r.axis[k].offset = 0;
      r.axis[k].fits = 1'b1;
      r.axis[k].near = 1'b0;
      r.axis[k].wide_near = 1'b0;
    end
    if (r.limited) begin
      r.axis[0] = limit_axis(line_points(s, j, estimate_x, base_x), estimate_x,
                             last_read_column(s), w, s.width);
      r.axis[1] = limit_axis(line_points(s, j, estimate_y, base_y), estimate_y,
                             last_read_column(s), w, s.height);
      for (int k = 0; k < 2; k++) begin
        int     size;
        longint far_edge;
        size = k ? s.height : s.width;
        far_edge = 256 * longint'(size) - 128;
        for (int i = 0; i < MESH_VTX_X; i++) begin
          real    value, moved, held;
          longint raw;
          value = k ? r.y[i] : r.x[i];
          raw = k ? estimate_y[i] : estimate_x[i];
          moved = saturate_real(value + real'(r.axis[k].offset) / 256.0);
          held = clamp_real(value, -0.5, real'(size) - 0.5);
          if (r.axis[k].fits) raw = clamp_raw(raw + r.axis[k].offset, -RAW_LIMIT, RAW_LIMIT - 1);
          else raw = clamp_raw(raw, -128, far_edge);
          if (k == 0) begin
            r.x[i] = r.axis[k].fits ? moved : held;
            r.x_other[i] = r.axis[k].fits ? held : moved;
            r.raw_x[i] = raw;
          end else begin
            r.y[i] = r.axis[k].fits ? moved : held;
            r.y_other[i] = r.axis[k].fits ? held : moved;
            r.raw_y[i] = raw;
          end
        end
        r.other[k] = r.axis[k].wide_near;
        if (r.axis[k].wide_near
            || (r.axis[k].fits && (r.axis[k].offset != 0 || r.axis[k].near))) begin
          r.tolerance[k] = MOVE_TOLERANCE;
        end
      end
    end
    r.line_x = line_points(s, j, r.raw_x, base_x);
    r.line_y = line_points(s, j, r.raw_y, base_y);
  endfunction

  // Row 16 formed on the model's own row 15, for stimuli that are set up before the frame runs
  function automatic void row_reference_at(setup_t s, int j, output row_ref_t r);
    row_ref_t above;
    if (j == MESH_VTX_Y - 1) row_reference(s, j - 1, above, above);
    row_reference(s, j, above, r);
  endfunction

  function automatic void reference_vertex(setup_t s, int i, int j, output real xs, output real ys);
    row_ref_t r;
    row_reference_at(s, j, r);
    xs = r.x[i];
    ys = r.y[i];
  endfunction

  int dump_fd = 0;
  initial begin
    string dump_name;
    if ($value$plusargs("dump=%s", dump_name)) dump_fd = $fopen(dump_name, "w");
  end

  // WRITE MONITOR
  vertex_t stored [NUM_STREAMS][MESH_VTX_Y][MESH_VTX_X];
  int      expect_row [NUM_STREAMS];
  int      expect_col [NUM_STREAMS];
  int      rows_done [NUM_STREAMS];
  int      vertices_checked = 0;
  int      vertices_saturated = 0;
  int      vertices_behind = 0;
  // Vertices of directions far off the source axis, in front of the marker threshold: a
  // coordinate inside the vertex range beyond 8 focal lengths from the principal point, a
  // rotation with a component of 2 u x v above 8, and at a focal length of 16,384 pixels or
  // more with s.z below 1/8, with the worst error of such coordinates and the least s.z.
  int      vertices_off [NUM_STREAMS] = '{default: 0};  // beyond the tolerance, per stream
  int      vertices_steep = 0;
  int      vertices_wide_turn = 0;
  int      vertices_long_steep = 0;
  real     worst_error_long = 0.0;
  real     least_sz = 1.0e9;
  bit      expect_give_up = 1'b0;
  bit      dropped [NUM_STREAMS];

  // Read rows with rs_en set in the reference, those stored as solved clear of every edge,
  // those moved right, left, down and up, those clamped on x and y, and those near an edge.
  row_ref_t row_ref [NUM_STREAMS];
  int       rows_limited = 0;
  int       rows_as_solved = 0;
  int       rows_moved[4] = '{default: 0};
  int       rows_held[2] = '{default: 0};
  int       rows_near = 0;

  // Row j of stream n as the engine stored it, as the base of row 16
  function automatic void engine_row(int n, int j, output row_ref_t r);
    r.row = j;
    for (int i = 0; i < MESH_VTX_X; i++) begin
      r.raw_x[i] = longint'(stored[n][j][i].x);
      r.raw_y[i] = longint'(stored[n][j][i].y);
    end
  endfunction

  function automatic void count_limit(row_ref_t r);
    bit near;
    if (!r.limited) return;
    rows_limited++;
    near = r.axis[0].near || r.axis[1].near || r.axis[0].wide_near || r.axis[1].wide_near;
    if (near) rows_near++;
    if (!near && r.axis[0].fits && r.axis[1].fits && r.axis[0].offset == 0
        && r.axis[1].offset == 0) begin
      rows_as_solved++;
    end
    for (int k = 0; k < 2; k++) begin
      if (r.axis[k].fits && r.axis[k].offset > 0) rows_moved[2*k]++;
      if (r.axis[k].fits && r.axis[k].offset < 0) rows_moved[2*k+1]++;
      if (!r.axis[k].fits) rows_held[k]++;
    end
  endfunction

  // The row as the engine stored it: every line point inside the source, a row that the
  // model moves by a clear margin moved by the least offset, and row 16 at its line points
  // within 33/256 pixel of the model.
  task automatic check_stored_row(int n, setup_t s, row_ref_t r);
    int j;
    j = r.row;
    for (int k = 0; k < 2; k++) begin
      coord_row_t got, base, p, model;
      longint     lo, hi, step, least, most, worst;
      string      axis;
      axis = k ? "y" : "x";
      for (int i = 0; i < MESH_VTX_X; i++) begin
        got[i] = k ? longint'(stored[n][j][i].y) : longint'(stored[n][j][i].x);
        base[i] = 0;
        if (j == MESH_VTX_Y - 1) begin
          base[i] = k ? longint'(stored[n][j-1][i].y) : longint'(stored[n][j-1][i].x);
        end
      end
      p = line_points(s, j, got, base);
      model = k ? r.line_y : r.line_x;
      lo = line_low();
      hi = line_high(k ? s.height : s.width);
      step = 4096 * line_weight(s, j);
      least = p[0];
      most = p[0];
      worst = 0;
      foreach (p[i]) begin
        if (p[i] < least) least = p[i];
        if (p[i] > most) most = p[i];
        if (magnitude(p[i] - model[i]) > worst) worst = magnitude(p[i] - model[i]);
      end
      check(least >= lo && most <= hi,
            $sformatf("stream %0d row %0d: line points on %s from %f to %f, outside the source", n,
                      j, axis, real'(least) / 2.0 ** 32, real'(most) / 2.0 ** 32));
      if (r.axis[k].fits && !r.axis[k].near && !r.axis[k].wide_near) begin
        if (r.axis[k].offset > 0) begin
          check(least < lo + step,
                $sformatf("stream %0d row %0d: line moved on %s to %f, past the least offset", n,
                          j, axis, real'(least) / 2.0 ** 32));
        end
        if (r.axis[k].offset < 0) begin
          check(most > hi - step,
                $sformatf("stream %0d row %0d: line moved on %s to %f, past the least offset", n,
                          j, axis, real'(most) / 2.0 ** 32));
        end
      end
      if (j == MESH_VTX_Y - 1 && !r.axis[k].wide_near) begin
        check(real'(worst) / 2.0 ** 32 <= MOVE_TOLERANCE,
              $sformatf("stream %0d row 16: a line point on %s %f pixel from the model's", n, axis,
                        real'(worst) / 2.0 ** 32));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && wr_valid) begin
      int     n;
      real    xs, ys, ex, ey;
      setup_t s;
      n = int'(wr.stream);
      s = setup[n];
      check(!dropped[n], $sformatf("stream %0d: vertex written after its frame was dropped", n));
      check(int'(wr.vrow) == expect_row[n] && int'(wr.vcol) == expect_col[n],
            $sformatf("stream %0d: vertex (%0d, %0d) out of order, expected (%0d, %0d)", n,
                      wr.vcol, wr.vrow, expect_col[n], expect_row[n]));
      check(int'(wr.frame_id) == s.frame_id, $sformatf("stream %0d: frame_id %0d, expected %0d",
                                                        n, wr.frame_id, s.frame_id));
      check(wr.horizon == horizon_of(s, int'(wr.vrow)),
            $sformatf("stream %0d row %0d: horizon %0d, expected %0d", n, wr.vrow, wr.horizon,
                      horizon_of(s, int'(wr.vrow))));
      check(int'(wr.vrow) < int'(mesh_free[n]) + MESH_RING,
            $sformatf("stream %0d: row %0d written with free row %0d", n, wr.vrow, mesh_free[n]));
      if (int'(wr.vcol) == 0 || row_ref[n].row != int'(wr.vrow)) begin
        row_ref_t above;
        check(!s.rs_en || (s.out_h % 2 == 0 && s.out_h >= 256),
              $sformatf("stream %0d: output height %0d, which the row limit does not cover", n,
                        s.out_h));
        if (int'(wr.vrow) == MESH_VTX_Y - 1) engine_row(n, MESH_VTX_Y - 2, above);
        row_reference(s, int'(wr.vrow), above, row_ref[n]);
        count_limit(row_ref[n]);
      end
      xs = row_ref[n].x[wr.vcol];
      ys = row_ref[n].y[wr.vcol];
      ref_sz = row_ref[n].sz[wr.vcol];
      ref_turn = row_ref[n].turn[wr.vcol];
      ex = real'(wr.vtx.x) / 256.0 - xs;
      ey = real'(wr.vtx.y) / 256.0 - ys;
      if (ex < 0.0) ex = -ex;
      if (ey < 0.0) ey = -ey;
      if (row_ref[n].other[0]) begin
        ex = least_of(ex, distance(real'(wr.vtx.x) / 256.0, row_ref[n].x_other[wr.vcol]));
      end
      if (row_ref[n].other[1]) begin
        ey = least_of(ey, distance(real'(wr.vtx.y) / 256.0, row_ref[n].y_other[wr.vcol]));
      end
      if (ex > worst_error) worst_error = ex;
      if (ey > worst_error) worst_error = ey;
      if (ex > row_ref[n].tolerance[0] || ey > row_ref[n].tolerance[1]) vertices_off[n]++;
      check(ex <= row_ref[n].tolerance[0] && ey <= row_ref[n].tolerance[1],
            $sformatf("stream %0d vertex (%0d, %0d): (%f, %f), reference (%f, %f) within (%f, %f)",
                      n, wr.vcol, wr.vrow, real'(wr.vtx.x) / 256.0, real'(wr.vtx.y) / 256.0, xs,
                      ys, row_ref[n].tolerance[0], row_ref[n].tolerance[1]));
      if (!(xs == -32768.0 && ys == -32768.0)) begin
        bit x_in, y_in;
        x_in = xs > -32768.0 && xs < 32768.0 - 1.0 / 256;
        y_in = ys > -32768.0 && ys < 32768.0 - 1.0 / 256;
        if ((x_in && (xs - s.cx > 8.0 * s.fx || s.cx - xs > 8.0 * s.fx))
            || (y_in && (ys - s.cy > 8.0 * s.fy || s.cy - ys > 8.0 * s.fy))) begin
          vertices_steep++;
        end
        if (ref_turn > 8.0) vertices_wide_turn++;
        if (ref_sz < least_sz) least_sz = ref_sz;
        if (ref_sz < 0.125 && ((x_in && s.fx >= 16384.0) || (y_in && s.fy >= 16384.0))) begin
          vertices_long_steep++;
          if (x_in && s.fx >= 16384.0 && ex > worst_error_long) worst_error_long = ex;
          if (y_in && s.fy >= 16384.0 && ey > worst_error_long) worst_error_long = ey;
        end
      end
      stored[n][wr.vrow][wr.vcol] = wr.vtx;
      if (int'(wr.vcol) == MESH_VTX_X - 1 && row_ref[n].limited) check_stored_row(n, s, row_ref[n]);
      if (dump_fd != 0) $fdisplay(dump_fd, "%0d %0d %0d %0d %0d %0d %0d", n, wr.frame_id, wr.vrow, wr.vcol, wr.vtx.x, wr.vtx.y, wr.horizon);
      if (int'(wr.vcol) == 0) count_row(s, int'(wr.vrow));
      vertices_checked++;
      if (xs == -32768.0 && ys == -32768.0) begin
        vertices_behind++;
      end else if (xs <= -32768.0 || xs >= 32768.0 - 1.0 / 256 || ys <= -32768.0 ||
                   ys >= 32768.0 - 1.0 / 256) begin
        vertices_saturated++;
      end
      if (expect_col[n] == MESH_VTX_X - 1) begin
        expect_col[n] = 0;
        expect_row[n]++;
      end else begin
        expect_col[n]++;
      end
    end
  end

  // Rows by the horizon term that binds, and by their camera.
  int rows_latch_bound = 0;
  int rows_source_bound = 0;
  int rows_min_differs = 0;
  int rows_own_camera = 0;
  int rows_clamped = 0;
  int rows_near_limit = 0;
  int rows_turn_negated = 0;
  int rows_floored = 0;
  int budget_events [NUM_STREAMS];

  // The scalar part of q_scan* (x) q_sj is the dot product of the two.
  function automatic bit turn_negated(setup_t s, int j);
    quat4_t q_s;
    real    w;
    q_s = from_fixed(to_fixed(answer_of(s, j, scan_time(s, j))));
    w = 0.0;
    foreach (q_s[k]) w += s.q_scan[k] * q_s[k];
    return w < 0.0;
  endfunction

  // The row's turn has a scalar part below the floor of 63/64, either sign.
  function automatic bit turn_floored(setup_t s, int j);
    quat4_t q_s;
    real    w;
    q_s = from_fixed(to_fixed(answer_of(s, j, scan_time(s, j))));
    w = 0.0;
    foreach (q_s[k]) w += s.q_scan[k] * q_s[k];
    return w < 63.0 / 64.0 && w > -63.0 / 64.0;
  endfunction

  function automatic void count_row(setup_t s, int j);
    longint unsigned source, latch;
    bit clamped, near_limit;
    quat4_t q;
    if (!s.ll_en) return;
    source = source_horizon(s, j);
    latch = latch_horizon(s, j);
    if (latch < source) rows_latch_bound++;
    else rows_source_bound++;
    if (s.reread && source < latch) rows_min_differs++;
    q = row_camera(s, j, clamped, near_limit);
    if (s.eis_off) rows_own_camera++;
    if (clamped) rows_clamped++;
    if (s.eis_off && turn_negated(s, j)) rows_turn_negated++;
    if (s.eis_off && turn_floored(s, j)) rows_floored++;
    if (near_limit) rows_near_limit++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (budget_event[n]) budget_events[n]++;
      end
    end
  end

  // Queries must carry the give-up flag only when the test holds the newest
  // stamp back, and extrapolate exactly with late latch. With one stream in a
  // test, each query must also carry the horizon and span of the row in progress.
  int query_stream = -1;
  int expect_extrapolate = 0;  // 0 clear, 1 set, -1 not checked

  always @(posedge clk) begin
    if (rst_n && q_valid && q_ready) begin
      check(q_req.give_up == expect_give_up, $sformatf("query give_up %0d, expected %0d",
                                                       q_req.give_up, expect_give_up));
      if (expect_extrapolate >= 0) begin
        check(q_req.extrapolate == expect_extrapolate[0],
              $sformatf("query extrapolate %0d, expected %0d", q_req.extrapolate, expect_extrapolate));
      end
      if (query_stream >= 0) begin
        setup_t s;
        s = setup[query_stream];
        check(q_req.horizon == horizon_of(s, expect_row[query_stream]),
              $sformatf("row %0d query horizon %0d, expected %0d", expect_row[query_stream],
                        q_req.horizon, horizon_of(s, expect_row[query_stream])));
        check(64'(q_req.span_limit) == (s.ll_en ? 64'(s.ll_span) : 64'd0),
              $sformatf("query span limit %0d, expected %0d", q_req.span_limit, s.ll_span));
        if (int'(q_req.tag) == MESH_VTX_X) begin
          check(s.ll_en && s.eis_off, "scan-out query of a row without a camera of its own");
          check(q_req.time_stamp == scan_time(s, expect_row[query_stream]),
                $sformatf("row %0d scan-out query at %0d, expected %0d", expect_row[query_stream],
                          q_req.time_stamp, scan_time(s, expect_row[query_stream])));
        end
      end
    end
  end

  // CONSUMER AND READ PORTS
  // The free row trails the stored rows by a random distance, so the ring
  // fills and the generator must wait for it.
  int hold [NUM_STREAMS];

  typedef struct {
    int due;
    int stream;
    int col;
    int rows;
    int free;
    int port;
  } read_t;

  read_t reads [$];

  bit paced [NUM_STREAMS];

  always @(negedge clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (paced[n]) begin
        // the pacing test frees rows itself
      end else if (hold[n] > 0) begin
        hold[n]--;
      end else if (int'(mesh_free[n]) + 2 < int'(mesh_rows[n])) begin
        mesh_free[n] <= mesh_free[n] + 1'b1;
        hold[n] = $urandom_range(0, 3000);
      end else if (int'(mesh_rows[n]) == MESH_VTX_Y && int'(mesh_free[n]) < MESH_VTX_Y) begin
        mesh_free[n] <= mesh_free[n] + 1'b1;
      end
    end
    rda_valid <= $urandom_range(0, 1);
    rda_stream <= STREAM_W'($urandom_range(0, NUM_STREAMS - 1));
    rda_col <= VCOL_W'($urandom_range(0, MESH_VTX_X - 1));
    rdb_valid <= $urandom_range(0, 1);
    rdb_stream <= STREAM_W'($urandom_range(0, NUM_STREAMS - 1));
    rdb_col <= VCOL_W'($urandom_range(0, MESH_VTX_X - 1));
  end

  always @(posedge clk) begin
    if (rst_n) begin
      read_t r;
      if (rda_valid) begin
        r = '{cycle + MESH_RD_LAT, int'(rda_stream), int'(rda_col), int'(mesh_rows[rda_stream]),
              int'(mesh_free[rda_stream]), 0};
        reads.push_back(r);
      end
      if (rdb_valid) begin
        r = '{cycle + MESH_RD_LAT, int'(rdb_stream), int'(rdb_col), int'(mesh_rows[rdb_stream]),
              int'(mesh_free[rdb_stream]), 1};
        reads.push_back(r);
      end
      while (reads.size() > 0 && reads[0].due == cycle) begin
        r = reads.pop_front();
        // every stored row the consumers may still use must read back
        for (int row = r.free; row < r.rows; row++) begin
          vertex_t got;
          got = (r.port == 0) ? rda_data[row % MESH_RING] : rdb_data[row % MESH_RING];
          check(got == stored[r.stream][row][r.col],
                $sformatf("port %0d stream %0d row %0d col %0d: read %h, stored %h", r.port,
                          r.stream, row, r.col, got, stored[r.stream][row][r.col]));
        end
      end
    end
  end

  // FRAME DRIVER
  semaphore fo_lock;

  task automatic run_frame(int n, setup_t s);
    setup[n] = s;
    @(negedge clk);
    apply_setup(n, s);
    dropped[n] = 1'b0;
    frame_start[n] = 1'b1;
    @(negedge clk);
    frame_start[n] = 1'b0;
    mesh_free[n] <= '0;
    expect_row[n] = 0;
    expect_col[n] = 0;
    repeat ($urandom_range(1, 50)) @(negedge clk);
    check(mesh_rows[n] == '0, $sformatf("stream %0d: rows not zeroed at frame start", n));
    fo_lock.get(1);
    fo.stream = STREAM_W'(n);
    fo.q_virtual = to_fixed(s.q_v);
    fo.q_frame = to_fixed(s.q_f);
    fo.q_scan = to_fixed(s.q_scan);
    fo.row_budget = LL_BUDGET_W'(row_budget_of(s));
    fo.clamped = 1'b0;
    fo_valid = 1'b1;
    do @(posedge clk); while (!fo_ready);
    @(negedge clk);
    fo_valid = 1'b0;
    fo_lock.put(1);
    // the reference uses the quaternions as the engine received them
    setup[n].q_v = from_fixed(to_fixed(s.q_v));
    setup[n].q_f = from_fixed(to_fixed(s.q_f));
    setup[n].q_scan = from_fixed(to_fixed(s.q_scan));
    if (dump_fd != 0) begin
      // the frame's raw settings, for a bit-exact model outside the testbench
      quat_t qv, qf;
      qv = to_fixed(s.q_v);
      qf = to_fixed(s.q_f);
      $fdisplay(dump_fd, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                n, s.frame_id, frame[n].src.fx, frame[n].src.fy, $signed(frame[n].src.cx),
                $signed(frame[n].src.cy), $signed(stream_cfg[n].crop_x), $signed(stream_cfg[n].crop_y),
                stream_cfg[n].scale_x, stream_cfg[n].scale_y, stream_cfg[n].out_w, stream_cfg[n].out_h,
                $signed(qv.w), $signed(qv.x), $signed(qv.y), $signed(qv.z), $signed(qf.w),
                $signed(qf.x), $signed(qf.y), $signed(qf.z), s.rs_en, s.lens_en, s.ll_en, s.eis_off,
                s.fx >= 16384.0);
    end
    while (int'(mesh_rows[n]) < MESH_VTX_Y || expect_row[n] < MESH_VTX_Y) @(negedge clk);
    check(expect_row[n] == MESH_VTX_Y && expect_col[n] == 0,
          $sformatf("stream %0d: frame ended at vertex (%0d, %0d)", n, expect_col[n], expect_row[n]));
    rows_done[n] += MESH_VTX_Y;
    repeat ($urandom_range(1, 200)) @(negedge clk);
  endtask

  task automatic run_stream(int n, int frames, int rs_mode);
    for (int f = 0; f < frames; f++) begin
      run_frame(n, random_setup(n, f + 1, rs_mode));
    end
  endtask

  task automatic start_frame_only(int n, setup_t s);
    setup[n] = s;
    @(negedge clk);
    apply_setup(n, s);
    dropped[n] = 1'b0;
    frame_start[n] = 1'b1;
    @(negedge clk);
    frame_start[n] = 1'b0;
    mesh_free[n] <= '0;
    expect_row[n] = 0;
    expect_col[n] = 0;
    fo_lock.get(1);
    fo.stream = STREAM_W'(n);
    fo.q_virtual = to_fixed(s.q_v);
    fo.q_frame = to_fixed(s.q_f);
    fo.q_scan = to_fixed(s.q_scan);
    fo.row_budget = LL_BUDGET_W'(row_budget_of(s));
    fo_valid = 1'b1;
    do @(posedge clk); while (!fo_ready);
    @(negedge clk);
    fo_valid = 1'b0;
    fo_lock.put(1);
    setup[n].q_v = from_fixed(to_fixed(s.q_v));
    setup[n].q_f = from_fixed(to_fixed(s.q_f));
    setup[n].q_scan = from_fixed(to_fixed(s.q_scan));
  endtask

  // LENS TESTS
  // Fills a table with random offsets of up to range_q5 in Q10.5.
  function automatic void random_table(int source, int bank, int range_q5);
    for (int i = 0; i < LENS_WORDS; i++) begin
      lens_dx[source][bank][i] = $urandom_range(0, 2 * range_q5) - range_q5;
      lens_dy[source][bank][i] = $urandom_range(0, 2 * range_q5) - range_q5;
    end
  endfunction

  // Fills a table from a radial lens model over the grid, scale_px pixels at r = 1.
  function automatic void radial_table(int source, int bank, real k1, real k2, real scale_px);
    for (int b = 0; b < LENS_GRID_Y; b++) begin
      for (int a = 0; a < LENS_GRID_X; a++) begin
        real xn, yn, r2, factor;
        xn = (a - 16.0) / 16.0;
        yn = (b - 8.0) / 16.0;
        r2 = xn * xn + yn * yn;
        factor = (k1 * r2 + k2 * r2 * r2) * scale_px * 32.0;
        lens_dx[source][bank][LENS_GRID_X*b+a] = $rtoi($floor(xn * factor + 0.5));
        lens_dy[source][bank][LENS_GRID_X*b+a] = $rtoi($floor(yn * factor + 0.5));
      end
    end
  endfunction

  function automatic int table_pad(int source, int bank);
    int most = 0;
    for (int i = 0; i < LENS_WORDS; i++) begin
      if (lens_dy[source][bank][i] > most) most = lens_dy[source][bank][i];
    end
    return (most + 31) / 32;
  endfunction

  // Reads random words through the check port and compares them with the tables.
  typedef struct {
    int due;
    int dx;
    int dy;
  } check_read_t;

  check_read_t check_reads[$];
  int          check_reads_done = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      while (check_reads.size() > 0 && check_reads[0].due == cycle) begin
        check_read_t r;
        r = check_reads.pop_front();
        check(int'(lens_chk_data.dx) == r.dx && int'(lens_chk_data.dy) == r.dy,
              $sformatf("check port read (%0d, %0d), expected (%0d, %0d)", lens_chk_data.dx,
                        lens_chk_data.dy, r.dx, r.dy));
        check_reads_done++;
      end
      if (lens_chk_valid) begin
        check_reads.push_back('{cycle + LENS_RD_LAT, lens_dx[lens_chk.source][lens_chk.bank][lens_chk.index],
                                lens_dy[lens_chk.source][lens_chk.bank][lens_chk.index]});
      end
    end
  end

  task automatic check_port_reads(int reads);
    int issued = 0;
    while (issued < reads) begin
      @(negedge clk);
      lens_chk_valid = ($urandom_range(0, 3) != 0);
      lens_chk.source = SOURCE_W'($urandom_range(0, NUM_SOURCES - 1));
      lens_chk.bank = LENS_BANK_W'($urandom_range(0, LENS_BANKS - 1));
      lens_chk.index = LENS_INDEX_W'($urandom_range(0, LENS_WORDS - 1));
      if (lens_chk_valid) issued++;
    end
    @(negedge clk);
    lens_chk_valid = 1'b0;
    repeat (LENS_RD_LAT + 2) @(negedge clk);
    check(check_reads.size() == 0 && check_reads_done == reads,
          $sformatf("%0d check port reads answered of %0d", check_reads_done, reads));
  endtask

  // A frame with no correction, so the undistorted vertex is the crop point,
  // unit scales and cells of 32 pixels. The lens grid spacing is spacing pixels.
  function automatic setup_t lens_setup(int frame_id, real crop_x, real crop_y, int spacing,
                                        int bank);
    setup_t s;
    s = random_setup(0, frame_id, 0);
    s.fx = 16000.0;
    s.fy = 16000.0;
    s.q_v = s.q_f;
    s.scale_x = 1.0;
    s.scale_y = 1.0;
    s.out_w = 1024;
    s.out_h = 512;
    s.crop_x = crop_x;
    s.crop_y = crop_y;
    s.lens_scale_x = (1 << 24) / spacing;
    s.lens_scale_y = (1 << 24) / spacing;
    s.lens_pad = 0;
    s.lens_bank = bank;
    return s;
  endfunction

  // Runs the frame without and then with the table, and checks every vertex
  // moved by exactly the offset of the integer interpolation at its own
  // undistorted position. Counts the vertices at grid points, on cell edges
  // and outside the grid.
  int lens_kinds[4];

  task automatic lens_exact_case(setup_t s);
    vertex_t base[MESH_VTX_Y][MESH_VTX_X];
    setup_t  with_table;
    s.lens_en = 1'b0;
    run_frame(0, s);
    base = stored[0];
    with_table = s;
    with_table.lens_en = 1'b1;
    with_table.frame_id = s.frame_id + 1;
    run_frame(0, with_table);
    for (int j = 0; j < MESH_VTX_Y; j++) begin
      for (int i = 0; i < MESH_VTX_X; i++) begin
        longint xu, yu, ox, oy, ex, ey;
        int     kind;
        xu = longint'(base[j][i].x);
        yu = longint'(base[j][i].y);
        lens_offset_exact(with_table, xu, yu, ox, oy, kind);
        lens_kinds[kind]++;
        ex = xu + ox;
        ey = yu + oy;
        if (ex > 64'sd8388607) ex = 64'sd8388607;
        if (ex < -64'sd8388608) ex = -64'sd8388608;
        if (ey > 64'sd8388607) ey = 64'sd8388607;
        if (ey < -64'sd8388608) ey = -64'sd8388608;
        check(longint'(stored[0][j][i].x) == ex && longint'(stored[0][j][i].y) == ey,
              $sformatf("lens vertex (%0d, %0d): (%0d, %0d) from (%0d, %0d), expected (%0d, %0d)",
                        i, j, stored[0][j][i].x, stored[0][j][i].y, xu, yu, ex, ey));
      end
    end
  endtask

  task automatic test_lens_exact();
    int     saturated_before;
    setup_t wide;
    for (int b = 0; b < LENS_BANKS; b++) begin
      random_table(0, b, 1023 * 32);
      random_table(1, b, 1023 * 32);
      write_table(0, b);
      write_table(1, b);
    end
    check_port_reads(400);
    // grid points
    lens_exact_case(lens_setup(1, -0.5, -0.5, 32, 0));
    check(lens_kinds[1] >= 500, $sformatf("only %0d vertices on grid points", lens_kinds[1]));
    // cell edges and insides
    lens_exact_case(lens_setup(3, 7.5, -0.5, 32, 1));
    lens_exact_case(lens_setup(5, -0.5, 11.25, 32, 2));
    lens_exact_case(lens_setup(7, 7.25, 5.5, 32, 0));
    check(lens_kinds[2] >= 500, $sformatf("only %0d vertices on cell edges", lens_kinds[2]));
    check(lens_kinds[0] >= 300, $sformatf("only %0d vertices inside cells", lens_kinds[0]));
    // the far grid edge at vertex 16 across and 8 down, and outside beyond it
    lens_exact_case(lens_setup(9, -0.5, -0.5, 16, 1));
    // outside above and to the left
    lens_exact_case(lens_setup(11, -300.5, -200.25, 32, 2));
    check(lens_kinds[3] >= 400, $sformatf("only %0d vertices outside the grid", lens_kinds[3]));
    // turned far off the axis, where vertices and offsets reach the coordinate range
    saturated_before = vertices_saturated;
    wide = lens_setup(13, -0.5, -0.5, 32, 0);
    wide.fx = 25000.0;
    wide.fy = 25000.0;
    wide.q_v = qmul(wide.q_f, qmul(axis_angle(0, 1, 0, 52.0 * PI / 180.0),
                                   axis_angle(1, 0, 0, 52.0 * PI / 180.0)));
    lens_exact_case(wide);
    wide.frame_id = 15;
    wide.q_v = qmul(wide.q_f, qmul(axis_angle(0, 1, 0, -52.0 * PI / 180.0),
                                   axis_angle(1, 0, 0, -52.0 * PI / 180.0)));
    lens_exact_case(wide);
    wide.frame_id = 17;
    wide.q_v = qmul(wide.q_f, qmul(axis_angle(0, 1, 0, 52.0 * PI / 180.0),
                                   axis_angle(1, 0, 0, -52.0 * PI / 180.0)));
    lens_exact_case(wide);
    check(vertices_saturated > saturated_before, "no saturated vertex near the range limit");
    $display("%s: %0d vertices at grid points, %0d on cell edges, %0d inside, %0d outside",
             test_name, lens_kinds[1], lens_kinds[2], lens_kinds[0], lens_kinds[3]);
  endtask

  // A table of zeros with the enable set gives exactly the vertices of no table.
  task automatic test_lens_zero();
    for (int src = 0; src < NUM_SOURCES; src++) begin
      for (int i = 0; i < LENS_WORDS; i++) begin
        lens_dx[src][2][i] = 0;
        lens_dy[src][2][i] = 0;
      end
      write_table(src, 2);
    end
    fork
      lens_zero_stream(0);
      lens_zero_stream(1);
      lens_zero_stream(2);
      lens_zero_stream(3);
    join
  endtask

  task automatic lens_zero_stream(int n);
    for (int f = 0; f < 2; f++) begin
      setup_t  s;
      vertex_t base[MESH_VTX_Y][MESH_VTX_X];
      s = random_setup(n, 2 * f + 1, 2);
      run_frame(n, s);
      base = stored[n];
      s.lens_en = 1'b1;
      s.lens_bank = 2;
      s.lens_scale_x = $urandom_range(1 << 16, 1 << 20);
      s.lens_scale_y = $urandom_range(1 << 16, 1 << 20);
      s.frame_id++;
      run_frame(n, s);
      check(stored[n] == base, $sformatf("stream %0d: a zero table moved a vertex", n));
    end
  endtask

  // Radial tables on every bank, random frames with rolling-shutter correction
  // on four streams, each vertex against the double-precision solve.
  task automatic test_lens_accuracy();
    for (int src = 0; src < NUM_SOURCES; src++) begin
      radial_table(src, 0, -0.08, 0.01, 600.0);
      radial_table(src, 1, 0.06, 0.02, 600.0);
      random_table(src, 2, 200 * 32);
      for (int b = 0; b < LENS_BANKS; b++) write_table(src, b);
    end
    fork
      lens_stream(0);
      lens_stream(1);
      lens_stream(2);
      lens_stream(3);
    join
  endtask

  task automatic lens_stream(int n);
    for (int f = 0; f < frames_per_stream; f++) begin
      setup_t s;
      s = random_setup(n, f + 1, 2);
      s.lens_en = 1'b1;
      s.lens_bank = (n + f) % LENS_BANKS;
      s.lens_scale_x = int'((64'd1 << 24) * 32 / s.width);
      s.lens_scale_y = int'((64'd1 << 24) * 16 / s.height);
      s.lens_pad = table_pad(s.source, s.lens_bank);
      run_frame(n, s);
    end
  endtask

  // TESTS
  task automatic test_accuracy(int rs_mode);
    fork
      run_stream(0, frames_per_stream, rs_mode);
      run_stream(1, frames_per_stream, rs_mode);
      run_stream(2, frames_per_stream, rs_mode);
      run_stream(3, frames_per_stream, rs_mode);
    join
  endtask

  // Turns the virtual camera 70 or 84 degrees off the source axis with a long
  // focal length, so vertices saturate on each side and near the 1/16 limit of
  // s.z, or 120 degrees, so every direction lies behind the sensor. Signs
  // alternate from frame to frame, and rolling-shutter correction is on in
  // every other pair of frames, the first included. The row limit keeps the
  // vertices of those frames inside the source, so the others show the
  // saturated vertices and the markers.
  function automatic setup_t extreme_setup(int n, int frame_id);
    setup_t s;
    real    angle;
    s = random_setup(n, frame_id, 1);
    s.rs_en = ((frame_id / 2) % 2 == 0);
    s.fx = quantize(real'($urandom_range(24000, 30000)), 16);
    s.fy = quantize(s.fx * (0.98 + 0.04 * $urandom_range(0, 1000) / 1000.0), 16);
    angle = ((frame_id % 2) ? 1.0 : -1.0) * ((n == 2) ? 120.0 : (frame_id % 2) ? 70.0 : 84.0);
    angle = angle * PI / 180.0;
    case (n)
      0, 3:    s.q_v = qmul(s.q_f, axis_angle(0, 1, 0, (n == 3) ? -angle : angle));
      default: s.q_v = qmul(s.q_f, axis_angle(1, 0, 0, angle));
    endcase
    return s;
  endfunction

  task automatic test_extreme();
    fork
      for (int f = 0; f < frames_per_stream; f++) run_frame(0, extreme_setup(0, f + 1));
      for (int f = 0; f < frames_per_stream; f++) run_frame(1, extreme_setup(1, f + 1));
      for (int f = 0; f < frames_per_stream; f++) run_frame(2, extreme_setup(2, f + 1));
      for (int f = 0; f < frames_per_stream; f++) run_frame(3, extreme_setup(3, f + 1));
    join
    check(vertices_saturated > 0, "no saturated vertex");
    check(vertices_behind > 0, "no vertex behind the sensor");
  endtask

  // STEEP DIRECTIONS
  // The direction component of the outermost vertex column (vertical clear) or row (set) on
  // the near or far side of the crop.
  function automatic real edge_d(setup_t s, bit vertical, bit far);
    longint cells;
    real    c;
    if (vertical) begin
      cells = far ? 16 * ((s.out_h + 15) >> 4) : 0;
      c = s.crop_y + s.scale_y * (real'(cells) + 0.5) - 0.5;
      return (c - s.cy) / s.fy;
    end
    cells = far ? 32 * ((s.out_w + 31) >> 5) : 0;
    c = s.crop_x + s.scale_x * (real'(cells) + 0.5) - 0.5;
    return (c - s.cx) / s.fx;
  endfunction

  // The turn about the x or y axis at which the direction (e, 0, 1) or (0, e, 1) on the side of
  // the turn reaches s.z = 1/16, the marker threshold.
  function automatic real critical_angle(real e);
    if (e < 0.0) e = -e;
    return $acos(1.0 / (16.0 * $sqrt(1.0 + e * e))) - $atan(e);
  endfunction

  // A 512-pixel-wide source with a short focal length and the crop of the filed case: 200
  // source pixels centred, output 256x256 at scale 0.78125, so the crop edges lie 3.8 to 3.9
  // focal lengths from the principal point at fx = 26.
  function automatic setup_t wide_setup(int n, int frame_id, real fx, int height);
    setup_t s;
    s = random_setup(n, frame_id, 2);
    s.width = 512;
    s.height = height;
    s.fx = quantize(fx, 16);
    s.fy = s.fx;
    s.cx = 255.5;
    s.cy = real'(height - 1) / 2.0;
    s.out_w = 256;
    s.out_h = 256;
    s.scale_x = 0.78125;
    s.scale_y = 0.78125;
    s.crop_x = 156.0;
    s.crop_y = real'(height - 200) / 2.0;
    s.margin_y = 10;
    return s;
  endfunction

  real steep_fraction[5] = '{0.9, 0.97, 0.995, 0.999, 0.9999};

  // Stream 0: the filed case (fx = 26, 8 degrees of yaw, so the left crop edge looks 83.4
  // degrees off the axis), then yaws to a fraction of the marker threshold at the crop edge
  // on alternating sides. Stream 1: the same with pitch on a source that is upside down
  // (turned half a turn about an axis near the image diagonal). Stream 2: focal lengths of
  // 16,384 to 32,767 pixels turned about 86 degrees about an axis near x or y, so rows and
  // columns lie on both sides of the threshold with the other coordinate in range, with
  // rolling-shutter correction off in frames 2 and 3 of every four. Stream 3:
  // the upside-down source with a short focal length and a small random turn, where 2 u x v
  // of both rotations exceeds 8 at the crop corners.
  function automatic setup_t steep_setup(int n, int frame_id);
    setup_t s;
    real    fx, e, angle, frac, psi;
    int     sign;
    sign = (frame_id % 2) ? 1 : -1;
    frac = steep_fraction[frame_id % 5];
    fx = 25.6 + 14.4 * $urandom_range(0, 1000) / 1000.0;
    case (n)
      0: begin
        if (frame_id == 1) begin
          s = wide_setup(n, frame_id, 26.0, 256);
          s.rs_en = 1'b0;
          angle = -8.0 * PI / 180.0;
        end else begin
          s = wide_setup(n, frame_id, fx, 256);
          s.rs_en = frame_id % 2;
          e = edge_d(s, 1'b0, sign > 0);
          angle = sign * frac * critical_angle(e);
        end
        s.q_v = qmul(s.q_f, axis_angle(0, 1, 0, angle));
      end
      1: begin
        s = wide_setup(n, frame_id, fx, 512);
        s.rs_en = frame_id % 2;
        // a positive pitch lowers s.z on the upper side
        e = edge_d(s, 1'b1, sign < 0);
        angle = sign * frac * critical_angle(e);
        s.q_v = qmul(s.q_f, axis_angle(1, 0, 0, angle));
      end
      2: begin
        s = random_setup(n, frame_id, 2);
        s.rs_en = (frame_id % 4 < 2);
        s.fx = quantize(real'($urandom_range(16384, 32766)) + $urandom_range(0, 1000) / 1000.0, 16);
        s.fy = quantize(s.fx * (0.98 + 0.02 * $urandom_range(0, 1000) / 1000.0), 16);
        psi = (($urandom_range(0, 2000) / 1000.0 - 1.0) * 15.0 + ((frame_id % 2) ? 90.0 : 0.0)) * PI / 180.0;
        angle = sign * ($acos(1.0 / 16.0) + ($urandom_range(0, 8000) / 1000.0 - 6.0) * PI / 180.0);
        s.q_v = qmul(s.q_f, axis_angle($cos(psi), $sin(psi), 0, angle));
      end
      default: begin
        s = wide_setup(n, frame_id, fx, 512);
        angle = 6.0 * PI / 180.0 * $urandom_range(0, 1000) / 1000.0;
        s.q_v = qmul(s.q_f, axis_angle($urandom_range(0, 2000) / 1000.0 - 1.0,
                                       $urandom_range(0, 2000) / 1000.0 - 1.0,
                                       $urandom_range(0, 2000) / 1000.0 - 1.0, angle));
      end
    endcase
    return s;
  endfunction

  task automatic test_steep();
    // source 1 upside down, half a turn about an axis near the image diagonal
    src_base[1] = qmul(axis_angle(1.0, -1.0, 0.15, PI), src_base[1]);
    fork
      for (int f = 0; f < frames_per_stream; f++) run_frame(0, steep_setup(0, f + 1));
      for (int f = 0; f < frames_per_stream; f++) run_frame(1, steep_setup(1, f + 1));
      for (int f = 0; f < frames_per_stream; f++) run_frame(2, steep_setup(2, f + 1));
      for (int f = 0; f < frames_per_stream; f++) run_frame(3, steep_setup(3, f + 1));
    join
    check(vertices_steep > 0, "no vertex in range beyond 8 focal lengths");
    check(vertices_wide_turn > 0, "no rotation with a component of 2 u x v above 8");
    check(vertices_long_steep > 0, "no coordinate in range at a long focal length with s.z below 1/8");
    check(least_sz < 0.0625 * 1.05, $sformatf("least s.z %f, not near the marker threshold", least_sz));
    check(vertices_behind > 0, "no vertex past the marker threshold");
    $display("%s: %0d vertices beyond 8 focal lengths, %0d with 2 u x v above 8, least s.z %f",
             test_name, vertices_steep, vertices_wide_turn, least_sz);
    $display("%s: worst error %f pixel over %0d coordinates in range at fx or fy of 16,384 or more with s.z below 1/8",
             test_name, worst_error_long, vertices_long_steep);
  endtask

  // Holds the newest stamp below every horizon, so each row waits out the
  // give-up limit and queries with give_up set.
  task automatic test_give_up();
    int start;
    expect_give_up = 1'b1;
    newest_stamp[0] = '0;
    newest_stamp[1] = '0;
    imu_cfg.giveup_limit = 24'd500;
    start = cycle;
    run_frame(0, random_setup(0, 1, 1));
    check(queries_given_up == queries && queries == 2 * MESH_VTX_X * MESH_VTX_Y,
          $sformatf("give-up queries %0d of %0d", queries_given_up, queries));
    check(cycle - start > MESH_VTX_Y * 500, $sformatf("frame took only %0d cycles", cycle - start));
  endtask

  // Drops stream 0 in the middle of a frame while stream 1 runs, restarts it,
  // then resets the block in the middle of a stream 2 frame and runs again.
  // The drop lands in the cycle that writes the last column of a row, which
  // is still written but never counted.
  task automatic test_drop_reset();
    int rows_before;
    int rows_at_drop;
    int waited;
    fork
      run_stream(1, 2, 1);
      begin
        start_frame_only(0, random_setup(0, 1, 1));
        while (int'(mesh_rows[0]) < 3) @(negedge clk);
        repeat ($urandom_range(0, 600)) @(negedge clk);
        waited = 0;
        while (!(wr_valid && wr.stream == 0 && int'(wr.vcol) == MESH_VTX_X - 1) && waited < 20000) begin
          @(negedge clk);
          waited++;
        end
        check(waited < 20000, "no last column of stream 0 to drop on");
        rows_before = int'(mesh_rows[0]);
        stream_drop[0] = 1'b1;
        @(negedge clk);
        stream_drop[0] = 1'b0;
        dropped[0] = 1'b1;
        check(expect_col[0] == 0, $sformatf("last column not written in the drop cycle, next %0d",
                                            expect_col[0]));
        rows_at_drop = int'(mesh_rows[0]);
        check(rows_at_drop == rows_before,
              $sformatf("row cut by the drop counted: rows %0d, before the drop %0d", rows_at_drop,
                        rows_before));
        repeat (5000) @(negedge clk);
        check(int'(mesh_rows[0]) == rows_at_drop,
              $sformatf("rows moved from %0d to %0d after the drop", rows_at_drop, mesh_rows[0]));
        run_frame(0, random_setup(0, 2, 1));
      end
    join
    start_frame_only(2, random_setup(2, 1, 1));
    while (int'(mesh_rows[2]) < 2) @(negedge clk);
    repeat ($urandom_range(0, 900)) @(negedge clk);
    rst_n = 1'b0;
    dropped[2] = 1'b1;
    repeat (3) @(negedge clk);
    pending.delete();
    rst_n = 1'b1;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      check(mesh_rows[n] == '0, $sformatf("stream %0d: rows %0d after reset", n, mesh_rows[n]));
    end
    check(!q_valid && !wr_valid, "query or write in the first cycle after reset");
    check(fo_ready == 1'b0, "fo accepted in the first cycle after reset");
    run_frame(2, random_setup(2, 2, 1));
  endtask

  // PRODUCT LOAD PACING
  // Source 0 at 4608x2592 with 2304 cycles per row, one tick per cycle, gyro
  // samples every 45,000 ticks with 3,600 ticks of group delay. Stream 1 is the
  // viewfinder with the lead that the mesh specification derives for it, and
  // stream 2 the bulk stream with a lead of -360,000 ticks. Both start at the
  // source SOF, with the crop moved up by nearly the whole margin and 2.9
  // degrees of roll. The last source row of a band comes from the reference
  // vertices (the band's bottom row, two filter taps below). A consumer frees
  // a vertex row 11,000 cycles after the last row of its last band can be
  // released. Each preview band must find its vertex rows stored before its
  // last row reaches its exposure midpoint.
  localparam longint PACE_LINE = 2304;
  localparam longint PACE_EXPOSURE = 720000;
  localparam longint PACE_PERIOD = 45000;
  localparam longint PACE_DELAY = 3600;
  localparam int PACE_BANDS = 256;

  longint unsigned pace_sof;
  int              pace_sof_cycle;
  int              row_stored_cycle[NUM_STREAMS][MESH_VTX_Y];
  longint          band_row        [NUM_STREAMS][PACE_BANDS];

  function automatic setup_t product_setup(bit preview, real pitch);
    setup_t s;
    s.source = 0;
    s.width = 4608;
    s.height = 2592;
    s.fx = 3600.0;
    s.fy = 3600.0;
    s.cx = 2303.5;
    s.cy = 1295.5;
    s.line_time = PACE_LINE;
    s.exposure = PACE_EXPOSURE;
    s.sof = pace_sof;
    s.rs_en = 1'b1;
    s.margin_y = 129;
    if (preview) begin
      s.out_w = 2048;
      s.out_h = 1536;
      s.scale_x = 99533.0 / 65536.0;
      s.crop_x = 191692.0 / 256.0;
      s.lead = 406 * PACE_LINE;
    end else begin
      s.out_w = 3840;
      s.out_h = 2160;
      s.scale_x = 70779.0 / 65536.0;
      s.crop_x = 58981.0 / 256.0;
      s.lead = -360000;
    end
    s.scale_y = s.scale_x;
    s.crop_y = 33177.0 / 256.0;
    s.q_f = orientation_at(s.source, s.sof + 64'(s.exposure >> 1));
    s.q_v = qmul(s.q_f, qmul(axis_angle(1, 0, 0, pitch), axis_angle(0, 0, 1, 0.05)));
    s.frame_id = 1;
    return s;
  endfunction

  // The pitch that moves the crop up by 95% of the margin.
  function automatic real pace_pitch();
    setup_t s;
    real angle, x0, y0, x1, y1;
    angle = 0.95 * $atan(129.0 / 3600.0);
    s = product_setup(1'b1, angle);
    s.rs_en = 1'b0;
    reference_vertex(s, 16, 8, x0, y0);
    s = product_setup(1'b1, -angle);
    s.rs_en = 1'b0;
    reference_vertex(s, 16, 8, x1, y1);
    return (y0 < y1) ? angle : -angle;
  endfunction

  function automatic void pace_band_rows(int n, setup_t s);
    int cell_h, bands, j;
    real top[MESH_VTX_X];
    real bottom[MESH_VTX_X];
    real y, t, worst;
    row_ref_t rows[MESH_VTX_Y];
    cell_h = (s.out_h + 15) >> 4;
    bands  = (s.out_h + 15) / 16;
    for (int k = 0; k < MESH_VTX_Y; k++) row_reference(s, k, rows[(k > 0) ? k - 1 : 0], rows[k]);
    for (int k = 0; k < bands; k++) begin
      j = (16 * k + 15) / cell_h;
      if (j > MESH_VTX_Y - 2) j = MESH_VTX_Y - 2;
      t = real'(16 * k + 15 - j * cell_h) / real'(cell_h);
      worst = -1.0e9;
      for (int i = 0; i < MESH_VTX_X; i++) begin
        top[i] = rows[j].y[i];
        bottom[i] = rows[j+1].y[i];
        y = top[i] + t * (bottom[i] - top[i]);
        if (y > worst) worst = y;
      end
      band_row[n][k] = longint'($ceil(worst)) + 2;
      if (band_row[n][k] < 0) band_row[n][k] = 0;
      if (band_row[n][k] > s.height - 1) band_row[n][k] = s.height - 1;
    end
  endfunction

  function automatic int pace_cycle(longint unsigned stamp);
    return pace_sof_cycle + int'(longint'(stamp - pace_sof));
  endfunction

  // gyro history: a sample accepted every period, stamped at acceptance minus
  // the group delay, reaches the history 200 cycles later
  task automatic pace_imu();
    longint unsigned accepted;
    accepted = pace_sof - 64'(2 * PACE_PERIOD);
    forever begin
      while (pace_cycle(accepted + 64'(200)) > cycle) @(negedge clk);
      newest_stamp[0] = accepted - 64'(PACE_DELAY);
      newest_stamp[1] = newest_stamp[0];
      accepted += 64'(PACE_PERIOD);
    end
  endtask

  task automatic pace_consumer(int n);
    setup_t s;
    int cell_h, bands, last_band, done_cycle;
    s = setup[n];
    cell_h = (s.out_h + 15) >> 4;
    bands = (s.out_h + 15) / 16;
    for (int j = 0; j < MESH_VTX_Y; j++) begin
      last_band = ((j + 1) * cell_h - 1) / 16;
      if (last_band >= bands) last_band = bands - 1;
      done_cycle = pace_sof_cycle + int'(band_row[n][last_band] * s.line_time + s.exposure) + 11000;
      while (cycle < done_cycle || int'(mesh_rows[n]) <= j) @(negedge clk);
      mesh_free[n] <= VROW_W'(j + 1);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && wr_valid && (int'(wr.vcol) == MESH_VTX_X - 1)) begin
      row_stored_cycle[wr.stream][wr.vrow] = cycle;
    end
  end

  // The frame orientation comes once the history passes the smoother's horizon,
  // the exposure midpoint of row 0 less the lead.
  task automatic pace_frame(int n, setup_t s);
    longint unsigned horizon;
    horizon = s.sof + 64'(s.exposure >> 1) - 64'(s.lead);
    while (newest_stamp[s.source] < horizon) @(negedge clk);
    run_frame(n, s);
  endtask

  // engine occupancy from the source SOF on
  int busy_cycles = 0;
  int busy_from = -1;

  always @(posedge clk) begin
    if (busy_from >= 0 && cycle >= busy_from && u_dut.engine_busy) busy_cycles++;
  end

  // ROW JOB CYCLES
  // The longest row job with rolling-shutter correction, from its start to the engine's
  // idle, by whether the row has a camera of its own and the lens table, and the same apart
  // for rows below 16 and for row 16, which the row limit judges on row 15.
  int row_job_start = 0;
  int row_job_row = 0;
  int longest_row_job[2][2] = '{default: 0};
  int longest_job_by_row[2][2][2] = '{default: 0};  // row 16, camera, lens
  bit engine_busy_last = 1'b0;

  always @(posedge clk) begin
    engine_busy_last <= u_dut.engine_busy;
    if (rst_n && wr_valid) row_job_row = int'(wr.vrow);
    if (rst_n && u_dut.start) row_job_start = cycle;
    if (rst_n && engine_busy_last && !u_dut.engine_busy && u_dut.u_engine.rs_en_r) begin
      int camera, lens, row16;
      camera = u_dut.u_engine.own_camera_r;
      lens = u_dut.u_engine.lens_en_r;
      if (cycle - row_job_start > longest_row_job[camera][lens]) begin
        longest_row_job[camera][lens] = cycle - row_job_start;
      end
      row16 = (row_job_row == MESH_VTX_Y - 1);
      if (cycle - row_job_start > longest_job_by_row[row16][camera][lens]) begin
        longest_job_by_row[row16][camera][lens] = cycle - row_job_start;
      end
    end
  end

  task automatic test_product_pace(bit lens, bit late_latch);
    setup_t preview, bulk;
    int cell_h, bands, j, worst_slack, midpoint, pad, job_bound;
    real pitch;
    pace_sof = 64'd42_000_000;
    pace_sof_cycle = cycle + 1000;
    pitch = pace_pitch();
    preview = product_setup(1'b1, pitch);
    bulk = product_setup(1'b0, pitch);
    if (lens) begin
      // A barrel table on the product sensor. The lead grows by the row pad
      // and the 2,000 cycles that the lens steps add to the rule's A.
      radial_table(0, 0, -0.06, 0.01, 1200.0);
      write_table(0, 0);
      pad = table_pad(0, 0);
      preview.lens_en = 1'b1;
      preview.lens_scale_x = int'((64'd1 << 24) * 32 / 4608);
      preview.lens_scale_y = int'((64'd1 << 24) * 16 / 2592);
      preview.lens_pad = pad;
      preview.lead = preview.lead + pad * PACE_LINE + 2000;
      bulk.lens_en = 1'b1;
      bulk.lens_scale_x = preview.lens_scale_x;
      bulk.lens_scale_y = preview.lens_scale_y;
      bulk.lens_pad = pad;
      $display("%s: barrel table with a row pad of %0d rows", test_name, pad);
    end
    if (late_latch) begin
      // Late latch on the viewfinder with stabilization off and the 120 Hz
      // display timing of the test plan. Its source horizons bind, and its
      // rows extrapolate where they held before.
      preview.ll_en = 1'b1;
      preview.eis_off = 1'b1;
      preview.event_stamp = preview.sof;
      preview.ll_offset = 3500000;
      preview.ll_step = 187500;
      preview.ll_lead = 400000;
      preview.ll_span = 7200000;
      preview.ll_budget = 8192;
      preview.q_scan = orientation_at(preview.source, scan_time(preview, 0));
      expect_extrapolate = -1;
      for (int j = 0; j < MESH_VTX_Y; j++) begin
        check(source_horizon(preview, j) < scan_time(preview, j) - 64'(preview.ll_lead),
              $sformatf("row %0d: the latch term binds", j));
      end
    end
    pace_band_rows(1, preview);
    pace_band_rows(2, bulk);
    busy_from = pace_sof_cycle;
    pace_band_rows(1, preview);
    pace_band_rows(2, bulk);
    paced[1] = 1'b1;
    paced[2] = 1'b1;
    fork
      pace_imu();
    join_none
    // the limit that the mesh specification gives for the product, so any row that
    // gives up fails the give-up check of every query
    imu_cfg.giveup_limit = 24'd1_000_000;
    while (cycle < pace_sof_cycle) @(negedge clk);
    fork
      pace_frame(1, preview);
      pace_frame(2, bulk);
      begin
        @(negedge clk);
        pace_consumer(1);
      end
      begin
        @(negedge clk);
        pace_consumer(2);
      end
    join
    cell_h = (preview.out_h + 15) >> 4;
    bands = preview.out_h / 16;
    worst_slack = 1 << 30;
    for (int k = 0; k < bands; k++) begin
      j = (16 * k + 15) / cell_h + 1;
      if (j > MESH_VTX_Y - 1) j = MESH_VTX_Y - 1;
      midpoint = pace_sof_cycle + int'(band_row[1][k] * preview.line_time + (preview.exposure >> 1));
      if (midpoint - row_stored_cycle[1][j] < worst_slack) begin
        worst_slack = midpoint - row_stored_cycle[1][j];
      end
      check(row_stored_cycle[1][j] <= midpoint, $sformatf(
            "preview band %0d: vertex row %0d stored in cycle %0d, after the midpoint of row %0d in cycle %0d",
            k,
            j,
            row_stored_cycle[1][j],
            band_row[1][k],
            midpoint
            ));
    end
    $display(
        "%s: preview vertex rows stored at least %0d cycles before their bands' last rows reach the exposure midpoint, over %0d bands",
        test_name, worst_slack, bands);
    $display(
        "%s: preview band 0 needs row %0d, rows 0 and 1 stored %0d and %0d cycles after the source SOF",
        test_name, band_row[1][0], row_stored_cycle[1][0] - pace_sof_cycle,
        row_stored_cycle[1][1] - pace_sof_cycle);
    if (late_latch) begin
      $display("%s: %0d of %0d queries extrapolated, %0d rows with their own camera", test_name,
               queries_extrapolated, queries, rows_own_camera);
    end
    $display("%s: row engine busy %0d of %0d cycles (%.2f%%) from the source SOF to the last row",
             test_name, busy_cycles, cycle - pace_sof_cycle,
             100.0 * busy_cycles / real'(cycle - pace_sof_cycle));

    // A of the lead rule holds 200 cycles of ingress and two row jobs
    job_bound = lens ? (6000 - 200) / 2 : (4000 - 200) / 2;
    check(longest_row_job[0][lens] > 0, "no row job with rs_en measured");
    for (int camera = 0; camera < 2; camera++) begin
      check(longest_row_job[camera][lens] <= job_bound,
            $sformatf("a row job of %0d cycles, %0d with the lead rule's A",
                      longest_row_job[camera][lens], job_bound));
    end
  endtask


  // ROW ORDER
  // Frames start with the newest stamp below every horizon, so no row is
  // ready, and the ring is left free for all 17 rows. Once the stamp passes
  // every horizon, each stream has a ready row whenever the engine is free, so
  // the order of stored rows must be the rule of Mesh (Scheduling of row jobs)
  // applied in turn: a ready row of a PREVIEW stream that follows its producer
  // first, then the lowest horizon, then the lowest stream.
  typedef struct {
    int stream;
    int vrow;
  } row_id_t;

  row_id_t stored_order[$];
  bit      follows     [NUM_STREAMS];

  always @(posedge clk) begin
    if (rst_n && wr_valid && int'(wr.vcol) == MESH_VTX_X - 1) begin
      stored_order.push_back('{int'(wr.stream), int'(wr.vrow)});
    end
  end

  function automatic bit order_ahead(int n, int jn, int m, int jm);
    bit first_n, first_m;
    longint unsigned h_n, h_m;
    first_n = setup[n].preview && follows[n];
    first_m = setup[m].preview && follows[m];
    if (first_n != first_m) return first_n;
    h_n = horizon_of(setup[n], jn);
    h_m = horizon_of(setup[m], jm);
    if (h_n != h_m) return h_n < h_m;
    return n < m;
  endfunction

  // Streams not in the case keep their frames idle.
  task automatic row_order_case(string name, int streams[$], setup_t setups[$], bit following[$]);
    int      next [NUM_STREAMS];
    bit      used [NUM_STREAMS];
    row_id_t expected[$];
    int      total, mismatches, first_wrong;
    foreach (used[n]) begin
      used[n] = 1'b0;
      next[n] = MESH_VTX_Y;
    end
    foreach (setups[k]) newest_stamp[setups[k].source] = '0;
    foreach (streams[k]) begin
      int n;
      n = streams[k];
      used[n] = 1'b1;
      next[n] = 0;
      paced[n] = 1'b1;
      follows[n] = following[k];
      setups[k].reread = !following[k];
      start_frame_only(n, setups[k]);
      @(negedge clk);
      mesh_free[n] <= VROW_W'(MESH_VTX_Y - MESH_RING);
    end
    repeat (200) @(negedge clk);
    foreach (streams[k]) begin
      check(int'(mesh_rows[streams[k]]) == 0,
            $sformatf("%s: stream %0d stored a row before its horizon", name, streams[k]));
    end

    // the order by the rule, every stream ready until its last row
    total = MESH_VTX_Y * streams.size();
    for (int r = 0; r < total; r++) begin
      int best;
      best = -1;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (used[n] && next[n] < MESH_VTX_Y) begin
          if (best < 0 || order_ahead(n, next[n], best, next[best])) best = n;
        end
      end
      expected.push_back('{best, next[best]});
      next[best]++;
    end

    stored_order.delete();
    foreach (setups[k]) newest_stamp[setups[k].source] = '1;
    foreach (streams[k]) begin
      while (int'(mesh_rows[streams[k]]) < MESH_VTX_Y || expect_row[streams[k]] < MESH_VTX_Y)
        @(negedge clk);
    end
    check(stored_order.size() == total, $sformatf("%s: %0d rows stored, expected %0d", name,
                                                  stored_order.size(), total));
    mismatches = 0;
    first_wrong = -1;
    foreach (expected[r]) begin
      if (r >= stored_order.size() || stored_order[r] != expected[r]) begin
        mismatches++;
        if (first_wrong < 0) first_wrong = r;
      end
    end
    check(mismatches == 0, $sformatf(
          "%s: %0d of %0d rows out of order, first at position %0d: stream %0d row %0d, expected stream %0d row %0d",
          name, mismatches, total, first_wrong,
          (first_wrong >= 0 && first_wrong < stored_order.size()) ? stored_order[first_wrong].stream : -1,
          (first_wrong >= 0 && first_wrong < stored_order.size()) ? stored_order[first_wrong].vrow : -1,
          (first_wrong >= 0) ? expected[first_wrong].stream : -1,
          (first_wrong >= 0) ? expected[first_wrong].vrow : -1));
    $display("%s: %s, first stored rows: stream %0d row %0d, stream %0d row %0d; %0d rows checked",
             test_name, name, stored_order[0].stream, stored_order[0].vrow,
             stored_order[MESH_VTX_Y].stream, stored_order[MESH_VTX_Y].vrow, total);
    foreach (streams[k]) begin
      paced[streams[k]] = 1'b0;
      rows_done[streams[k]] += MESH_VTX_Y;
    end
  endtask


  // HORIZONS BELOW ZERO
  // Frames that start within a lead of the timebase's start. Every row's horizon is checked
  // on the write interface and in its queries, and no query may give up unless the case
  // expects it.
  function automatic setup_t early_setup(int frame_id);
    setup_t s;
    s = random_setup(0, frame_id, 1);
    s.sof = 64'(1000 * frame_id);
    s.q_f = orientation_at(s.source, s.sof + 64'(s.exposure >> 1));
    s.q_v = s.q_f;
    return s;
  endfunction

  function automatic int zero_rows(setup_t s);
    int count = 0;
    for (int j = 0; j < MESH_VTX_Y; j++) if (horizon_of(s, j) == 0) count++;
    return count;
  endfunction

  task automatic test_early_horizon();
    setup_t s;
    longint unsigned raw_first, raw_last;
    int given_up;
    imu_cfg.giveup_limit = 24'd2000;
    query_stream = 0;

    // Every row below zero on an empty history: the rows pass the test at once.
    expect_extrapolate = 0;
    s = early_setup(1);
    s.lead = longint'(s.sof) + longint'(s.height) * s.line_time + (s.exposure >> 1) + 1000;
    check(zero_rows(s) == MESH_VTX_Y, "empty history case: a horizon above zero");
    newest_stamp[s.source] = '0;
    run_frame(0, s);

    // Half the rows below zero, on a running history.
    newest_stamp[s.source] = '1;
    s = early_setup(2);
    s.lead = 0;
    raw_first = source_horizon(s, 0);
    raw_last = source_horizon(s, MESH_VTX_Y - 1);
    s.lead = longint'((raw_first + raw_last) / 2);
    check(zero_rows(s) > 0 && zero_rows(s) < MESH_VTX_Y, $sformatf(
          "part case: %0d rows at zero", zero_rows(s)));
    run_frame(0, s);

    // Late latch, a following frame whose scan-out term is below zero on the first rows and
    // whose source term is above zero on every row.
    expect_extrapolate = 1;
    s = early_setup(3);
    s.ll_en = 1'b1;
    s.lead = -100000;
    s.event_stamp = s.sof;
    s.ll_offset = 0;
    s.ll_step = 100000;
    s.ll_lead = 800000;
    s.ll_span = (1 << LL_SPAN_W) - 1;
    s.ll_budget = 1000;
    s.q_scan = orientation_at(s.source, scan_time(s, 0));
    check(zero_rows(s) == 8, $sformatf("following case: %0d rows at zero", zero_rows(s)));
    run_frame(0, s);

    // the same frame re-read, and with the source term below zero as well
    s.frame_id = 4;
    s.reread = 1'b1;
    run_frame(0, s);
    s.frame_id = 5;
    s.reread = 1'b0;
    s.lead = longint'(s.sof) + longint'(s.height) * s.line_time + (s.exposure >> 1) + 1000;
    check(zero_rows(s) == MESH_VTX_Y, "both terms case: a horizon above zero");
    run_frame(0, s);

    // An empty history holds a late-latch row, whose test is strict, until the give-up. A
    // span limit of zero gives the extrapolated answer the give-up answer, which is held at
    // the horizon.
    s.frame_id = 6;
    s.ll_span = 0;
    newest_stamp[s.source] = '0;
    given_up = queries_given_up;
    expect_give_up = 1'b1;
    run_frame(0, s);
    check(queries_given_up - given_up == 2 * MESH_VTX_X * MESH_VTX_Y, $sformatf(
          "empty history, late latch: %0d give-up queries", queries_given_up - given_up));
    expect_give_up = 1'b0;
    newest_stamp[s.source] = '1;
    $display("%s: %0d queries, %0d given up", test_name, queries, queries_given_up);
  endtask

  // LATE LATCH
  // A late-latch frame on a random setup. The event is the source SOF, or for
  // a re-read frame a trigger after the frame's last row.
  function automatic setup_t ll_setup(int n, int frame_id, int rs_mode, bit reread, bit eis_off);
    setup_t s;
    s = random_setup(n, frame_id, rs_mode);
    s.ll_en = 1'b1;
    s.reread = reread;
    s.eis_off = eis_off;
    s.event_stamp = s.sof + 64'($urandom_range(0, 1000));
    if (reread) s.event_stamp += 64'(s.height * s.line_time) + 64'($urandom_range(0, 1000000));
    s.ll_offset = $urandom_range(0, 20000000);
    s.ll_step = $urandom_range(0, 1000000);
    s.ll_lead = longint'($urandom_range(0, 6000000)) - 1000000;
    s.ll_span = $urandom_range(1000, (1 << LL_SPAN_W) - 1);
    s.ll_budget = $urandom_range(50, 5000);
    s.q_scan = orientation_at(s.source, scan_time(s, 0));
    return s;
  endfunction

  // Places the scan-out so that t_scan(j) - ll_lead meets H(j) at row 8 and
  // rises half again as fast, so the latch term binds above it and the source
  // term below it.
  function automatic setup_t crossing_setup(int n, int frame_id);
    setup_t s;
    longint slope, offset;
    s = ll_setup(n, frame_id, 1, 1'b0, 1'b0);
    s.rs_en = 1'b1;
    slope = longint'(source_horizon(s, MESH_VTX_Y - 1) - source_horizon(s, 0)) / (MESH_VTX_Y - 1);
    s.ll_step = slope + slope / 2;
    s.ll_lead = 50000;
    s.event_stamp = s.sof;
    offset = longint'(source_horizon(s, 8) - s.sof) + s.ll_lead - 8 * s.ll_step;
    if (offset < 0) begin
      s.ll_lead -= offset;
      offset = 0;
    end
    s.ll_offset = offset;
    s.q_scan = orientation_at(s.source, scan_time(s, 0));
    return s;
  endfunction

  // The horizon of a following frame is the earlier of both terms, each
  // binding on some rows, and that of a re-read frame the scan-out term alone,
  // also on rows whose source term is earlier.
  task automatic test_ll_horizon();
    setup_t s;
    query_stream = 0;
    expect_extrapolate = 1;
    for (int f = 0; f < 3; f++) begin
      s = crossing_setup(0, 2 * f + 1);
      check(s.ll_step < (1 << LL_STEP_W), "row step out of range");
      run_frame(0, s);
      s.frame_id++;
      s.reread = 1'b1;
      s.event_stamp = s.sof + 64'(s.height * s.line_time) + 64'($urandom_range(0, 1000000));
      run_frame(0, s);
    end
    check(rows_latch_bound >= 9 && rows_source_bound >= 9,
          $sformatf("latch term binds on %0d rows and source term on %0d", rows_latch_bound,
                    rows_source_bound));
    check(rows_min_differs >= 9, $sformatf("only %0d re-read rows where the minimum differs",
                                           rows_min_differs));
    $display("%s: latch term earlier on %0d rows, source term on %0d, re-read rows with an earlier source term %0d",
             test_name, rows_latch_bound, rows_source_bound, rows_min_differs);
  endtask

  // The newest stamp steps onto each row's horizon exactly, stays there, and
  // then passes it. No row may query before the stamp passes, because the
  // answer would then be held at the horizon instead of extrapolated. The same
  // frame then runs with every stamp in the past and must store the same
  // vertices. Without late latch, a stamp on the horizon is enough.
  task automatic test_ll_stamp();
    setup_t  s;
    vertex_t stepped[MESH_VTX_Y][MESH_VTX_X];
    int      held = 0;
    int      start;
    query_stream = 0;
    expect_extrapolate = 1;
    s = crossing_setup(0, 1);
    newest_stamp[s.source] = '0;
    start_frame_only(0, s);
    for (int j = 0; j < MESH_VTX_Y; j++) begin
      longint unsigned h;
      int queries_before;
      h = horizon_of(setup[0], j);
      if (newest_stamp[s.source] > h) continue;
      newest_stamp[s.source] = h;
      queries_before = queries;
      repeat (3000) @(negedge clk);
      check(int'(mesh_rows[0]) == j && queries == queries_before,
            $sformatf("row %0d went ahead with the newest stamp on its horizon: %0d rows, %0d queries",
                      j, mesh_rows[0], queries - queries_before));
      held++;
      newest_stamp[s.source] = h + 1;
      while (int'(mesh_rows[0]) <= j) @(negedge clk);
    end
    while (expect_row[0] < MESH_VTX_Y) @(negedge clk);
    stepped = stored[0];
    check(held >= 9, $sformatf("only %0d rows held on their horizon", held));
    check(queries_extrapolated > 0, "no query was extrapolated");
    newest_stamp[s.source] = '1;
    repeat (100) @(negedge clk);
    s.frame_id++;
    run_frame(0, s);
    check(stored[0] == stepped, "vertices depend on when the stamps arrived");

    s = random_setup(0, 5, 1);
    s.rs_en = 1'b1;
    expect_extrapolate = 0;
    newest_stamp[s.source] = '0;
    start_frame_only(0, s);
    newest_stamp[s.source] = source_horizon(setup[0], 0);
    start = cycle;
    while (int'(mesh_rows[0]) == 0 && cycle - start < 20000) @(negedge clk);
    check(int'(mesh_rows[0]) > 0, "without late latch a row waited past a stamp on its horizon");
    newest_stamp[s.source] = '1;
    while (expect_row[0] < MESH_VTX_Y) @(negedge clk);
    $display("%s: %0d rows held with the newest stamp on their horizon, %0d queries extrapolated",
             test_name, held, queries_extrapolated);
  endtask

  // Late horizons against early exposures: rolling-shutter queries past the
  // horizon are extrapolated, and with a short span limit held at it.
  task automatic test_ll_extrapolate();
    setup_t s;
    query_stream = 0;
    expect_extrapolate = 1;
    for (int f = 0; f < 4; f++) begin
      s = ll_setup(0, f + 1, 1, f % 2, 1'b0);
      s.rs_en = 1'b1;
      // the latch term at the middle exposure or before the first
      s.ll_lead = longint'(scan_time(s, 0) - s.sof) + $urandom_range(0, 200000);
      if (f % 2 == 0) s.ll_lead -= longint'(s.height / 2) * s.line_time;
      s.ll_span = (f < 2) ? (1 << LL_SPAN_W) - 1 : $urandom_range(2000, 200000);
      run_frame(0, s);
    end
    check(queries_extrapolated > 0 && queries_extrapolated < queries,
          $sformatf("%0d of %0d queries extrapolated", queries_extrapolated, queries));
    check(queries_span_limited > 0, "no query held at its span limit");
    $display("%s: %0d of %0d queries extrapolated, %0d held at the span limit", test_name,
             queries_extrapolated, queries, queries_span_limited);
  endtask

  // Stabilization off: each row takes its own camera from its scan-out query,
  // with and without rolling-shutter correction, a budget that never binds
  // and one that binds on the later rows.
  task automatic test_ll_camera();
    setup_t s;
    int     frames = 0;
    query_stream = 0;
    expect_extrapolate = 1;
    src_rate[0] = '{1.2e-9, -0.8e-9, 0.5e-9};
    src_rate[1] = '{-0.6e-9, 1.1e-9, -0.9e-9};
    for (int f = 0; f < 6; f++) begin
      s = ll_setup(0, f + 1, 1, f % 2, 1'b1);
      s.rs_en = (f < 4);
      s.ll_step = $urandom_range(300000, 500000);
      s.ll_budget = (f % 3 == 0) ? 60000 : $urandom_range(1500, 3000);
      s.q_scan = orientation_at(s.source, scan_time(s, 0));
      run_frame(0, s);
      frames++;
    end
    check(queries_scan == frames * MESH_VTX_Y,
          $sformatf("%0d scan-out queries for %0d rows", queries_scan, frames * MESH_VTX_Y));
    check(rows_clamped > 0 && rows_clamped < rows_own_camera,
          $sformatf("%0d of %0d rows clamped", rows_clamped, rows_own_camera));
    check(budget_events[0] >= rows_clamped - rows_near_limit
          && budget_events[0] <= rows_clamped + rows_near_limit,
          $sformatf("%0d budget events for %0d clamped rows, %0d near the limit", budget_events[0],
                    rows_clamped, rows_near_limit));
    for (int n = 1; n < NUM_STREAMS; n++) begin
      check(budget_events[n] == 0, $sformatf("budget event on idle stream %0d", n));
    end
    $display("%s: %0d rows with their own camera, %0d clamped, %0d budget events, %0d scan-out queries",
             test_name, rows_own_camera, rows_clamped, budget_events[0], queries_scan);
  endtask

  // The frame's scan-out orientation with the opposite sign names the same
  // rotation. Every row's turn then has a negative scalar part, and the
  // vertices must be those of the positive sign.
  task automatic test_ll_camera_sign();
    setup_t s;
    int     frames = 0;
    query_stream = 0;
    expect_extrapolate = 1;
    src_rate[0] = '{1.2e-9, -0.8e-9, 0.5e-9};
    src_rate[1] = '{-0.6e-9, 1.1e-9, -0.9e-9};
    for (int f = 0; f < 4; f++) begin
      s = ll_setup(0, f + 1, 1, f % 2, 1'b1);
      s.rs_en = (f < 2);
      s.ll_step = $urandom_range(300000, 500000);
      s.ll_budget = (f % 2 == 0) ? 60000 : $urandom_range(1500, 3000);
      s.q_scan = orientation_at(s.source, scan_time(s, 0));
      foreach (s.q_scan[k]) s.q_scan[k] = -s.q_scan[k];
      run_frame(0, s);
      frames++;
    end
    check(rows_own_camera == frames * MESH_VTX_Y,
          $sformatf("%0d rows with their own camera in %0d frames", rows_own_camera, frames));
    check(rows_turn_negated == rows_own_camera,
          $sformatf("%0d of %0d rows with a negated turn", rows_turn_negated, rows_own_camera));
    check(rows_clamped > 0 && rows_clamped < rows_own_camera,
          $sformatf("%0d of %0d rows clamped", rows_clamped, rows_own_camera));
    check(budget_events[0] >= rows_clamped - rows_near_limit
          && budget_events[0] <= rows_clamped + rows_near_limit,
          $sformatf("%0d budget events for %0d clamped rows, %0d near the limit", budget_events[0],
                    rows_clamped, rows_near_limit));
  endtask

  // The query port takes a request in few cycles, so the scan-out answer of
  // a row without rolling-shutter queries comes after the engine's first
  // steps, and the engine must wait for the row camera.
  task automatic test_ll_camera_wait();
    setup_t s;
    int     frames = 0;
    query_stream = 0;
    expect_extrapolate = 1;
    ready_percent = 2;
    src_rate[0] = '{1.2e-9, -0.8e-9, 0.5e-9};
    src_rate[1] = '{-0.6e-9, 1.1e-9, -0.9e-9};
    for (int f = 0; f < 3; f++) begin
      s = ll_setup(0, f + 1, 0, f % 2, 1'b1);
      s.rs_en = 1'b0;
      s.ll_step = $urandom_range(300000, 500000);
      s.ll_budget = (f == 0) ? 60000 : $urandom_range(1500, 3000);
      s.q_scan = orientation_at(s.source, scan_time(s, 0));
      run_frame(0, s);
      frames++;
    end
    check(queries == frames * MESH_VTX_Y && queries_scan == queries,
          $sformatf("%0d queries and %0d scan-out queries for %0d rows", queries, queries_scan,
                    frames * MESH_VTX_Y));
    check(rows_own_camera == frames * MESH_VTX_Y,
          $sformatf("%0d rows with their own camera in %0d frames", rows_own_camera, frames));
  endtask

  // A late-latch row without rolling-shutter correction and with
  // stabilization on makes no query and waits for no gyro data.
  task automatic test_ll_no_query();
    setup_t s;
    int     start;
    query_stream = 0;
    expect_extrapolate = 1;
    imu_cfg.giveup_limit = 24'hffffff;
    for (int f = 0; f < 3; f++) begin
      s = ll_setup(0, f + 1, 0, f % 2, 1'b0);
      newest_stamp[s.source] = '0;
      start = cycle;
      run_frame(0, s);
      check(cycle - start < 200000, $sformatf("frame without queries took %0d cycles", cycle - start));
    end
    check(queries == 0, $sformatf("%0d queries from rows without queries", queries));
  endtask

  // Random late-latch frames of every kind on four streams.
  task automatic ll_stream(int n);
    for (int f = 0; f < frames_per_stream; f++) begin
      run_frame(n, ll_setup(n, f + 1, 2, $urandom_range(0, 1), $urandom_range(0, 1)));
    end
  endtask

  task automatic test_ll_accuracy();
    expect_extrapolate = 1;
    fork
      ll_stream(0);
      ll_stream(1);
      ll_stream(2);
      ll_stream(3);
    join
    check(budget_events[0] + budget_events[1] + budget_events[2] + budget_events[3] >= rows_clamped - rows_near_limit
          && budget_events[0] + budget_events[1] + budget_events[2] + budget_events[3] <= rows_clamped + rows_near_limit,
          $sformatf("%0d budget events for %0d clamped rows", budget_events.sum(), rows_clamped));
    check(queries_extrapolated > 0 && rows_own_camera > 0 && rows_clamped > 0,
          $sformatf("%0d queries extrapolated, %0d rows with their own camera, %0d clamped",
                    queries_extrapolated, rows_own_camera, rows_clamped));
    $display("%s: %0d queries extrapolated, %0d held at the span limit, %0d rows with their own camera, %0d clamped",
             test_name, queries_extrapolated, queries_span_limited, rows_own_camera, rows_clamped);
  endtask

  // ROW LIMIT TESTS
  // A 2000x1500 source with a unit-scale crop and no correction, so each estimate 0 is the
  // crop point. The horizons lie past every row, so the queries are never held.
  function automatic setup_t limit_setup(int frame_id, real crop_x, real crop_y, int out_w,
                                         int out_h);
    setup_t s;
    s = random_setup(0, frame_id, 1);
    s.width = 2000;
    s.height = 1500;
    s.fx = 1600.0;
    s.fy = 1600.0;
    s.cx = 999.5;
    s.cy = 749.5;
    s.line_time = 5000;
    s.exposure = 20000;
    s.lead = -10000000;
    s.out_w = out_w;
    s.out_h = out_h;
    s.scale_x = 1.0;
    s.scale_y = 1.0;
    s.crop_x = crop_x;
    s.crop_y = crop_y;
    s.margin_y = 150;
    s.q_f = orientation_at(s.source, s.sof + 64'(s.exposure >> 1));
    s.q_v = s.q_f;
    return s;
  endfunction

  // Turns source 0 about its own x and y axes at the given rates, with the signs that move
  // estimate 2 of vertex (i, j) toward the given sides.
  function automatic setup_t readout_turn_rates(setup_t s, real tilt, real pan, bit right, bit down,
                                                int i, int j);
    real x0, y0, x2, y2;
    for (int k = 0; k < 4; k++) begin
      src_rate[0] = '{(k % 2) ? tilt : -tilt, (k / 2) ? pan : -pan, 0.0};
      s.q_f = orientation_at(s.source, s.sof + 64'(s.exposure >> 1));
      s.q_v = s.q_f;
      solve_vertex(s, i, j, 1'b0, x0, y0, x2, y2);
      if ((x2 > x0) == right && (y2 > y0) == down) return s;
    end
    return s;
  endfunction

  function automatic setup_t readout_turn(setup_t s, real rate, bit right, bit down, int i, int j);
    return readout_turn_rates(s, rate, rate, right, down, i, j);
  endfunction

  // Runs the frame without and then with rolling-shutter correction; the write monitor holds
  // the second to the row limit's reference. With held_inside set, every estimate 0 of the
  // columns that pixels read must lie inside the source.
  vertex_t estimate0[MESH_VTX_Y][MESH_VTX_X];

  task automatic row_limit_case(setup_t s, bit held_inside);
    longint edge_x, edge_y, x, y;
    s.rs_en = 1'b0;
    run_frame(0, s);
    estimate0 = stored[0];
    s.rs_en = 1'b1;
    s.frame_id++;
    run_frame(0, s);
    if (!held_inside) return;
    edge_x = 256 * longint'(s.width) - 128;
    edge_y = 256 * longint'(s.height) - 128;
    for (int j = 0; j < MESH_VTX_Y; j++) begin
      for (int i = 0; i <= last_read_column(s); i++) begin
        x = longint'(estimate0[j][i].x);
        y = longint'(estimate0[j][i].y);
        check(x >= -128 && x <= edge_x && y >= -128 && y <= edge_y,
              $sformatf("estimate 0 of vertex (%0d, %0d) at (%0d, %0d) outside the source", i, j,
                        x, y));
      end
    end
  endtask

  // The crop lies 200 pixels from the left edge and 150 from the bottom, and the readout
  // turn moves the lower rows further than that toward both, so they are moved back.
  task automatic test_row_limit(bit lens);
    setup_t s;
    if (lens) begin
      radial_table(0, 0, -0.05, 0.01, 800.0);
      write_table(0, 0);
    end
    for (int f = 0; f < 2; f++) begin
      s = limit_setup(2 * f + 1, 200.0, 350.0, 1600, 1000);
      if (lens) begin
        s.lens_en = 1'b1;
        s.lens_bank = 0;
        s.lens_scale_x = int'((64'd1 << 24) * 32 / s.width);
        s.lens_scale_y = int'((64'd1 << 24) * 16 / s.height);
        s.lens_pad = table_pad(0, 0);
      end
      s = readout_turn(s, (f == 0) ? 3.0e-8 : 4.5e-8, 1'b0, 1'b1, 0, MESH_VTX_Y - 1);
      row_limit_case(s, 1'b1);
    end
    check(rows_moved[0] >= 10 && rows_moved[3] >= 4,
          $sformatf("only %0d rows moved right and %0d up", rows_moved[0], rows_moved[3]));
    check(rows_as_solved >= 2, $sformatf("only %0d rows stored as solved", rows_as_solved));
  endtask

  // Vertex column 32 lies 24 output pixels past the crop, which ends 10 pixels from the right
  // edge, so every row's estimate 0 there lies past the edge. A turn to the right moves every
  // row back to the left. A turn to the left leaves every line inside, so the rows, column 32
  // included, are stored as solved. With an output of 260 pixels the cells are 9 pixels wide,
  // pixels read columns 0 to 29, and columns 30 to 32 lie past the edge.
  task automatic test_row_limit_overhang();
    setup_t s;
    int     frame_id = 1;
    int     moved_before, x_before;
    longint far_edge;
    for (int f = 0; f < 3; f++) begin
      if (f < 2) begin
        s = limit_setup(frame_id, 990.0, 250.0, 1000, 1000);
      end else begin
        s = limit_setup(frame_id, 1730.0, 250.0, 260, 1000);
      end
      s = readout_turn(s, 1.5e-8, f != 1, 1'b1, MESH_VTX_X - 1, MESH_VTX_Y - 1);
      moved_before = rows_moved[1];
      x_before = rows_moved[0] + rows_moved[1] + rows_held[0];
      row_limit_case(s, 1'b0);
      frame_id += 2;
      far_edge = 256 * longint'(s.width) - 128;
      for (int j = 0; j < MESH_VTX_Y; j++) begin
        check(longint'(estimate0[j][MESH_VTX_X-1].x) > far_edge,
              $sformatf("estimate 0 of vertex column 32 of row %0d inside the source", j));
        if (f == 1) begin
          real x0, y0, x2, y2;
          solve_vertex(setup[0], MESH_VTX_X - 1, j, 1'b0, x0, y0, x2, y2);
          check(distance(real'(stored[0][j][MESH_VTX_X-1].x) / 256.0, x2) <= TOLERANCE,
                $sformatf("row %0d: vertex column 32 stored at x %f, solved at %f", j,
                          real'(stored[0][j][MESH_VTX_X-1].x) / 256.0, x2));
        end
        if (f == 2) begin
          check(longint'(estimate0[j][last_read_column(s)].x) < far_edge
                && longint'(estimate0[j][last_read_column(s) + 1].x) > far_edge,
                $sformatf("row %0d: estimates 0 of columns %0d and %0d not on both sides of the edge",
                          j, last_read_column(s), last_read_column(s) + 1));
        end
      end
      if (f != 1) begin
        check(rows_moved[1] - moved_before >= 10,
              $sformatf("frame %0d: only %0d rows moved left", f, rows_moved[1] - moved_before));
      end else begin
        check(rows_moved[0] + rows_moved[1] + rows_held[0] == x_before,
              "frame 1: a row moved or clamped on x");
      end
    end
    check(last_read_column(s) == 29, $sformatf("columns read up to %0d", last_read_column(s)));
  endtask

  // STILL CAMERA
  // Every orientation is the source's base, so estimates 0 and 2 are the crop points of
  // Vertex geometry, and the frame must be the crop with rs_en set as with it clear.
  function automatic setup_t still_setup(int frame_id, int width, int height, int out_w,
                                         int out_h, real crop_x, real crop_y, int margin_x,
                                         int margin_y);
    setup_t s;
    src_rate[0] = '{0.0, 0.0, 0.0};
    s = limit_setup(frame_id, crop_x, crop_y, out_w, out_h);
    s.width = width;
    s.height = height;
    s.fx = quantize(1.2 * width, 16);
    s.fy = s.fx;
    s.cx = real'(width - 1) / 2.0;
    s.cy = real'(height - 1) / 2.0;
    s.margin_x = margin_x;
    s.margin_x_set = 1'b1;
    s.margin_y = margin_y;
    s.q_f = orientation_at(s.source, s.sof + 64'(s.exposure >> 1));
    s.q_v = s.q_f;
    return s;
  endfunction

  function automatic real crop_x_of(setup_t s, real u);
    return s.crop_x + s.scale_x * (u + 0.5) - 0.5;
  endfunction

  function automatic real crop_y_of(setup_t s, real v);
    return s.crop_y + s.scale_y * (v + 0.5) - 0.5;
  endfunction

  // Source point of output pixel (u, v) of stream n from its stored vertices.
  function automatic void pixel_point(setup_t s, int n, int u, int v, output real xs,
                                      output real ys);
    int     cell_w, cell_h, i, j;
    longint wx, wy;
    cell_w = (s.out_w + 31) >> 5;
    cell_h = (s.out_h + 15) >> 4;
    i = u / cell_w;
    j = v / cell_h;
    wx = cell_weight(cell_w, u - i * cell_w);
    wy = cell_weight(cell_h, v - j * cell_h);
    for (int k = 0; k < 2; k++) begin
      longint top_left, bottom_left, top_right, bottom_right, left, right, p;
      top_left = k ? longint'(stored[n][j][i].y) : longint'(stored[n][j][i].x);
      bottom_left = k ? longint'(stored[n][j+1][i].y) : longint'(stored[n][j+1][i].x);
      top_right = k ? longint'(stored[n][j][i+1].y) : longint'(stored[n][j][i+1].x);
      bottom_right = k ? longint'(stored[n][j+1][i+1].y) : longint'(stored[n][j+1][i+1].x);
      left = top_left * (4096 - wy) + bottom_left * wy;
      right = top_right * (4096 - wy) + bottom_right * wy;
      p = (left * (4096 - wx) + right * wx + (64'sd1 <<< 23)) >>> 24;
      if (k == 0) xs = real'(p) / 256.0;
      else ys = real'(p) / 256.0;
    end
  endfunction

  task automatic check_pixel(setup_t s, int u, int v, inout real worst);
    real x, y, error;
    pixel_point(s, 0, u, v, x, y);
    error = distance(x, crop_x_of(s, u));
    if (distance(y, crop_y_of(s, v)) > error) error = distance(y, crop_y_of(s, v));
    if (error > worst) worst = error;
    check(error <= TOLERANCE + 1.0 / 256,
          $sformatf("pixel (%0d, %0d) at (%f, %f), crop point (%f, %f)", u, v, x, y,
                    crop_x_of(s, u), crop_y_of(s, v)));
  endtask

  // Every vertex and every pixel of the last two output rows and columns against the crop,
  // and every vertex against the frame with rs_en clear.
  task automatic still_case(setup_t s);
    vertex_t clear_frame[MESH_VTX_Y][MESH_VTX_X];
    int      cell_w, cell_h, last;
    real     x, y, worst, row_x, row_y, column_x, column_y;
    s.rs_en = 1'b0;
    run_frame(0, s);
    clear_frame = stored[0];
    s.rs_en = 1'b1;
    s.frame_id++;
    run_frame(0, s);
    s = setup[0];
    cell_w = (s.out_w + 31) >> 5;
    cell_h = (s.out_h + 15) >> 4;
    last = last_read_column(s);
    for (int j = 0; j < MESH_VTX_Y; j++) begin
      for (int i = 0; i < MESH_VTX_X; i++) begin
        x = real'(stored[0][j][i].x) / 256.0;
        y = real'(stored[0][j][i].y) / 256.0;
        check(distance(x, crop_x_of(s, i * cell_w)) <= TOLERANCE
              && distance(y, crop_y_of(s, j * cell_h)) <= TOLERANCE,
              $sformatf("vertex (%0d, %0d) at (%f, %f), crop point (%f, %f)", i, j, x, y,
                        crop_x_of(s, i * cell_w), crop_y_of(s, j * cell_h)));
        check(stored[0][j][i] == clear_frame[j][i],
              $sformatf("vertex (%0d, %0d) at (%f, %f) with rs_en set, (%f, %f) with it clear", i,
                        j, x, y, real'(clear_frame[j][i].x) / 256.0,
                        real'(clear_frame[j][i].y) / 256.0));
      end
    end
    worst = 0.0;
    for (int u = 0; u < s.out_w; u++) begin
      check_pixel(s, u, s.out_h - 2, worst);
      check_pixel(s, u, s.out_h - 1, worst);
    end
    for (int v = 0; v < s.out_h - 2; v++) begin
      check_pixel(s, s.out_w - 2, v, worst);
      check_pixel(s, s.out_w - 1, v, worst);
    end
    pixel_point(s, 0, 0, s.out_h - 1, x, row_y);
    pixel_point(s, 0, s.out_w - 1, 0, column_x, y);
    $display("%s: vertex (0, 16) at y %f (crop %f), vertex (%0d, 0) at x %f (crop %f)", test_name,
             real'(stored[0][MESH_VTX_Y-1][0].y) / 256.0, crop_y_of(s, 16 * cell_h), last,
             real'(stored[0][0][last].x) / 256.0, crop_x_of(s, last * cell_w));
    $display("%s: pixel (0, %0d) at y %f (crop %f), pixel (%0d, 0) at x %f (crop %f), worst pixel error %f",
             test_name, s.out_h - 1, row_y, crop_y_of(s, s.out_h - 1), s.out_w - 1, column_x,
             crop_x_of(s, s.out_w - 1), worst);
  endtask

  // Output 256x258 (cells of 8x17) on a 270x260 source: vertex row 16 lies at output row 272,
  // 14 rows past the last, and 13.5 pixels below the source.
  task automatic test_limit_still_rows();
    setup_t s;
    s = still_setup(1, 270, 260, 256, 258, 7.0, 1.0, 6, 0);
    check(crop_y_of(s, 272) > real'(s.height) - 0.5, "vertex row 16 inside the source");
    still_case(s);
  endtask

  // Output 292x256 (cells of 10x16) on a 298x272 source: vertex column 30 lies at output
  // column 300, 9 pixels past the last, and 5.5 pixels right of the source.
  task automatic test_limit_still_cols();
    setup_t s;
    s = still_setup(1, 298, 272, 292, 256, 3.0, 8.0, 2, 8);
    check(last_read_column(s) == 30 && crop_x_of(s, 300) > real'(s.width) - 0.5,
          "vertex column 30 not read or inside the source");
    still_case(s);
  endtask

  // Output 1920x1080 (cells of 61x68) on a 2000x1080 source with margin_y 0: vertex row 16
  // lies at output row 1088, 8.5 pixels below the source.
  task automatic test_limit_still_1080();
    setup_t s;
    s = still_setup(1, 2000, 1080, 1920, 1080, 40.0, 0.0, 40, 0);
    check(crop_y_of(s, 1088) > real'(s.height) - 0.5, "vertex row 16 inside the source");
    still_case(s);
  endtask

  // ROW 16 AND THE CLAMP
  // The crop ends 1.5 pixels above the source's lower edge, and vertex row 16 lies 7.5 pixels
  // below it. A tilt during the readout moves the last output row past the edge while rows 0
  // to 15 keep room, so row 16 alone moves up, by 4096 / wy times the line's overshoot. The
  // faster tilt of the second frame moves row 15 as well, and row 16 is formed on row 15 as
  // the engine stored it.
  task automatic test_limit_row16();
    setup_t   s;
    row_ref_t rows[MESH_VTX_Y];
    row_ref_t base;
    real      rate[2] = '{8.0e-10, 6.0e-9};
    int       last;
    last = 0;
    for (int f = 0; f < 2; f++) begin
      real    e[MESH_VTX_X];
      real    x0, y0, x2, line, most, wx, wy, overshoot, expected;
      s = limit_setup(f + 1, 200.0, 499.0, 1600, 1000);
      s = readout_turn_rates(s, rate[f], rate[f] / 4.0, 1'b1, 1'b1, 16, MESH_VTX_Y - 1);
      run_frame(0, s);
      s = setup[0];
      last = last_read_column(s);
      for (int j = 0; j < MESH_VTX_Y - 1; j++) row_reference(s, j, base, rows[j]);
      engine_row(0, MESH_VTX_Y - 2, base);
      row_reference(s, MESH_VTX_Y - 1, base, rows[MESH_VTX_Y-1]);
      check(crop_y_of(s, 1008) > real'(s.height) - 0.5, "vertex row 16 inside the source at rest");
      for (int j = 0; j < MESH_VTX_Y - 2; j++) begin
        check(rows[j].axis[0].offset == 0 && rows[j].axis[1].offset == 0 && rows[j].axis[0].fits
              && rows[j].axis[1].fits,
              $sformatf("frame %0d: row %0d moved in the model", f, j));
      end
      check((rows[15].axis[1].offset < 0) == (f == 1) && rows[15].axis[0].offset == 0,
            $sformatf("frame %0d: row 15 offset (%0d, %0d) in the model", f,
                      rows[15].axis[0].offset, rows[15].axis[1].offset));
      check(rows[16].limited && rows[16].axis[1].fits && rows[16].axis[1].offset < 0
            && !rows[16].axis[1].near && rows[16].axis[0].offset == 0,
            $sformatf("frame %0d: row 16 offset (%0d, %0d) in the model", f,
                      rows[16].axis[0].offset, rows[16].axis[1].offset));

      // the model's offset against the line's overshoot in double precision
      wx = real'(column_weight(s)) / 4096.0;
      wy = real'(row_weight(s)) / 4096.0;
      most = -1.0e9;
      for (int i = 0; i <= last; i++) begin
        solve_vertex(s, i, MESH_VTX_Y - 1, 1'b0, x0, y0, x2, e[i]);
        e[i] = real'(base.raw_y[i]) / 256.0 + wy * (e[i] - real'(base.raw_y[i]) / 256.0);
      end
      for (int i = 0; i <= last; i++) begin
        line = (i < last) ? e[i] : (1.0 - wx) * e[last-1] + wx * e[last];
        if (line > most) most = line;
      end
      overshoot = most - (real'(s.height) - 0.5 + 0.5 / 256.0);
      expected = -overshoot / wy * 256.0;
      check(distance(real'(rows[16].axis[1].offset), expected) <= 2.0,
            $sformatf("frame %0d: row 16 offset %0d in the model, %f for an overshoot of %f", f,
                      rows[16].axis[1].offset, expected, overshoot));
      $display("%s: frame %0d: row 16 line %f pixel past the edge, offset %f pixel with wy %0d, vertex (0, 16) stored at y %f, model %f",
               test_name, f, overshoot, real'(rows[16].axis[1].offset) / 256.0, row_weight(s),
               real'(stored[0][MESH_VTX_Y-1][0].y) / 256.0, rows[16].y[0]);
    end
  endtask

  // A table that stretches grid row 8 by 25 pixels to each side, on a still camera whose crop
  // leaves 10 pixels on each side. Vertex row 8 lies on that grid row, and its line is wider
  // than the source, so its x is clamped per vertex. Rows 7 and 9 take a third of the stretch
  // and still fit, so they are stored as solved. A second frame holds a marker in a read
  // column of every row.
  task automatic test_limit_clamp();
    setup_t   s;
    row_ref_t rows[MESH_VTX_Y];
    int       held[2];
    longint   far_edge;
    for (int i = 0; i < LENS_WORDS; i++) begin
      lens_dx[0][0][i] = 0;
      lens_dy[0][0][i] = 0;
    end
    for (int a = 0; a < LENS_GRID_X; a++) lens_dx[0][0][LENS_GRID_X*8+a] = (a - 16) * 50;
    write_table(0, 0);
    s = still_setup(1, 1620, 1500, 1600, 1000, 10.0, 246.0, 10, 150);
    s.lens_en = 1'b1;
    s.lens_bank = 0;
    s.lens_scale_x = int'((64'd1 << 24) * 32 / s.width);
    s.lens_scale_y = int'((64'd1 << 24) * 16 / s.height);
    s.lens_pad = 0;
    run_frame(0, s);
    s = setup[0];
    for (int j = 0; j < MESH_VTX_Y; j++) row_reference(s, j, rows[(j > 0) ? j - 1 : 0], rows[j]);
    for (int j = 0; j < MESH_VTX_Y; j++) begin
      check((rows[j].axis[0].fits == (j != 8)) && !rows[j].axis[0].wide_near
            && rows[j].axis[1].fits && (j == 8 || rows[j].axis[0].offset == 0)
            && rows[j].axis[1].offset == 0,
            $sformatf("row %0d: offset (%0d, %0d), fits (%0d, %0d) in the model", j,
                      rows[j].axis[0].offset, rows[j].axis[1].offset, rows[j].axis[0].fits,
                      rows[j].axis[1].fits));
    end
    check(!rows[7].axis[0].near && !rows[9].axis[0].near, "rows 7 and 9 near an edge");
    far_edge = 256 * longint'(s.width) - 128;
    held = '{0, 0};
    for (int i = 0; i < MESH_VTX_X; i++) begin
      real x0, y0, x2, y2;
      solve_vertex(s, i, 8, 1'b0, x0, y0, x2, y2);
      if (x2 < -0.5 - TOLERANCE) begin
        held[0]++;
        check(longint'(stored[0][8][i].x) == -128,
              $sformatf("vertex (%0d, 8) at x %f, solved at %f, not on the left edge", i,
                        real'(stored[0][8][i].x) / 256.0, x2));
      end
      if (x2 > real'(s.width) - 0.5 + TOLERANCE) begin
        held[1]++;
        check(longint'(stored[0][8][i].x) == far_edge,
              $sformatf("vertex (%0d, 8) at x %f, solved at %f, not on the right edge", i,
                        real'(stored[0][8][i].x) / 256.0, x2));
      end
    end
    check(held[0] > 0 && held[1] > 0,
          $sformatf("row 8: %0d vertices past the left edge and %0d past the right", held[0],
                    held[1]));
    $display("%s: row 8 clamped on x with %0d vertices past the left edge and %0d past the right, vertex (0, 8) stored at x %f",
             test_name, held[0], held[1], real'(stored[0][8][0].x) / 256.0);

    // The filed case of the steep test yawed just past the marker threshold of the crop's
    // left edge, so column 0 of every row is a marker, which must be stored as (-0.5, -0.5).
    s = wide_setup(0, 3, 26.0, 256);
    s.rs_en = 1'b1;
    s.q_v = qmul(s.q_f, axis_angle(0, 1, 0, -1.01 * critical_angle(edge_d(s, 1'b0, 1'b0))));
    run_frame(0, s);
    s = setup[0];
    for (int j = 0; j < MESH_VTX_Y; j++) begin
      real x0, y0, x2, y2;
      solve_vertex(s, 0, j, 1'b0, x0, y0, x2, y2);
      check(x2 == -32768.0 && y2 == -32768.0,
            $sformatf("estimate 2 of vertex (0, %0d) at (%f, %f), not a marker", j, x2, y2));
      check(longint'(stored[0][j][0].x) == -128 && longint'(stored[0][j][0].y) == -128,
            $sformatf("marker of vertex (0, %0d) stored at (%f, %f)", j,
                      real'(stored[0][j][0].x) / 256.0, real'(stored[0][j][0].y) / 256.0));
    end
    check(rows_held[0] >= MESH_VTX_Y + 1 && rows_held[1] >= MESH_VTX_Y,
          $sformatf("%0d rows clamped on x and %0d on y", rows_held[0], rows_held[1]));
  endtask

  // A 2000x1500 source at a focal length of 16,000 pixels without correction, and a table that
  // moves grid columns 0 to 31 left by 110 and up by 1,023 pixels and grid column 32 down by
  // 1,023. Grid column 32 lies between vertex columns 31 and 32, so columns 0 to 31 take the
  // first row's time, and column 32 takes the last row's. The source yaws 65 degrees during the
  // readout, so estimate 2 of column 32 saturates at +32768, while columns 0 to 31 stay at
  // their crop points moved by the table. With 900 output columns the cells are 29 pixels wide
  // and the last output column lies on vertex column 31, so column 32 is read with a weight
  // of zero. Column 0 lies 9 pixels past the left edge and the line fits the source once moved
  // right, but column 32 would leave the coordinate format, so x of every row is clamped per
  // vertex.
  task automatic test_limit_saturate();
    setup_t s;
    int     last;
    longint far_edge, k;
    for (int b = 0; b < LENS_GRID_Y; b++) begin
      for (int a = 0; a < LENS_GRID_X; a++) begin
        lens_dx[0][0][LENS_GRID_X*b+a] = (a < LENS_GRID_X - 1) ? -110 * 32 : 0;
        lens_dy[0][0][LENS_GRID_X*b+a] = (a < LENS_GRID_X - 1) ? -32736 : 32736;
      end
    end
    write_table(0, 0);
    s = still_setup(1, 2000, 1500, 900, 256, 100.0, 718.0, 10, 150);
    s.fx = 16000.0;
    s.fy = 16000.0;
    s.scale_x = 2.0;
    s.scale_y = 0.25;
    s.lens_en = 1'b1;
    s.lens_bank = 0;
    s.lens_scale_x = int'((64'd1 << 24) * 100 / 6112);
    s.lens_scale_y = int'((64'd1 << 24) * 16 / s.height);
    s.lens_pad = table_pad(0, 0);
    src_rate[0] = '{0.0, -65.0 * PI / 180.0 / real'((s.height - 1) * s.line_time), 0.0};
    s.q_f = orientation_at(s.source, s.sof + 64'(s.exposure >> 1));
    s.q_v = s.q_f;
    run_frame(0, s);
    s = setup[0];
    last = last_read_column(s);
    far_edge = 256 * longint'(s.width) - 128;
    k = 4096 * line_weight(s, 0);
    check(last == MESH_VTX_X - 1 && column_weight(s) == 0,
          $sformatf("columns read up to %0d with weight %0d", last, column_weight(s)));

    for (int j = 0; j < MESH_VTX_Y - 1; j++) begin
      coord_row_t e, zero, p;
      row_ref_t   r;
      longint     least, most;
      real        x2[MESH_VTX_X];
      for (int i = 0; i < MESH_VTX_X; i++) begin
        real x0, y0, y2;
        solve_vertex(s, i, j, 1'b0, x0, y0, x2[i], y2);
        e[i] = longint'($rtoi(stored_coord(x2[i]) * 256.0));
        zero[i] = 0;
      end
      p = line_points(s, j, e, zero);
      least = p[0];
      most = p[0];
      foreach (p[i]) begin
        if (p[i] < least) least = p[i];
        if (p[i] > most) most = p[i];
      end
      row_reference(s, j, r, r);

      // the case in the model
      check(r.axis[0].offset > 0 && least + r.axis[0].offset * k >= line_low()
            && most + r.axis[0].offset * k <= line_high(s.width)
            && e[last] + r.axis[0].offset > RAW_LIMIT - 1,
            $sformatf("row %0d: offset %0d, line from %f to %f, column %0d at raw %0d", j,
                      r.axis[0].offset, real'(least) / 2.0 ** 32, real'(most) / 2.0 ** 32, last,
                      e[last]));
      check(!r.axis[0].fits && !r.axis[0].wide_near && !r.axis[0].near,
            $sformatf("row %0d: fits %0d, wide_near %0d, near %0d in the model", j,
                      r.axis[0].fits, r.axis[0].wide_near, r.axis[0].near));

      // the row as stored
      check(longint'(stored[0][j][last].x) == far_edge,
            $sformatf("row %0d: vertex column %0d at raw x %0d, solved at %f, not on the right edge",
                      j, last, stored[0][j][last].x, x2[last]));
      check(longint'(stored[0][j][0].x) == -128,
            $sformatf("row %0d: vertex column 0 at x %f, solved at %f, not on the left edge", j,
                      real'(stored[0][j][0].x) / 256.0, x2[0]));
      for (int i = 1; i < last; i++) begin
        check(distance(real'(stored[0][j][i].x) / 256.0, x2[i]) <= TOLERANCE,
              $sformatf("row %0d: vertex column %0d at x %f, solved at %f", j, i,
                        real'(stored[0][j][i].x) / 256.0, x2[i]));
      end
      if (j == 0) begin
        $display("%s: row 0 offset %0d, column %0d at raw %0d, column 1 stored at x %f, solved at %f",
                 test_name, r.axis[0].offset, last, e[last], real'(stored[0][0][1].x) / 256.0,
                 x2[1]);
      end
    end
    check(rows_held[0] == MESH_VTX_Y, $sformatf("%0d rows clamped on x", rows_held[0]));
  endtask

  // The frame's row budget binds where the stream's budget does not, and a row budget of
  // zero, which the smoother gives where the margin is used up, holds every row at row 0's
  // camera.
  task automatic test_ll_row_budget();
    setup_t s;
    query_stream = 0;
    expect_extrapolate = 1;
    src_rate[0] = '{1.2e-9, -0.8e-9, 0.5e-9};
    src_rate[1] = '{-0.6e-9, 1.1e-9, -0.9e-9};
    for (int f = 0; f < 4; f++) begin
      s = ll_setup(0, f + 1, 1, f % 2, 1'b1);
      s.rs_en = (f < 2);
      s.ll_step = $urandom_range(300000, 500000);
      s.ll_budget = 60000;
      s.row_budget_set = 1'b1;
      s.row_budget = (f < 3) ? $urandom_range(1500, 3000) : 0;
      s.q_scan = orientation_at(s.source, scan_time(s, 0));
      run_frame(0, s);
    end
    check(rows_clamped > MESH_VTX_Y && rows_clamped < rows_own_camera,
          $sformatf("%0d of %0d rows clamped", rows_clamped, rows_own_camera));
    check(budget_events[0] >= rows_clamped - rows_near_limit
          && budget_events[0] <= rows_clamped + rows_near_limit,
          $sformatf("%0d budget events for %0d clamped rows, %0d near the limit", budget_events[0],
                    rows_clamped, rows_near_limit));
    $display("%s: %0d rows with their own camera, %0d clamped, %0d budget events", test_name,
             rows_own_camera, rows_clamped, budget_events[0]);
  endtask

  // The frame's scan-out orientation is turned by nearly half a turn, either way, so every
  // row's turn has a scalar part far below the floor and is clamped on every axis.
  task automatic test_ll_half_turn();
    setup_t s;
    real    angle[4] = '{172.0, -176.0, 179.0, 184.0};
    query_stream = 0;
    expect_extrapolate = 1;
    for (int f = 0; f < 4; f++) begin
      s = ll_setup(0, f + 1, 1, f % 2, 1'b1);
      s.rs_en = (f < 2);
      s.ll_step = $urandom_range(300000, 500000);
      s.ll_budget = $urandom_range(1500, 3000);
      s.q_scan = qmul(orientation_at(s.source, scan_time(s, 0)),
                      axis_angle($urandom_range(1, 1000) / 1000.0, $urandom_range(0, 2000) / 1000.0 - 1.0,
                                 $urandom_range(0, 2000) / 1000.0 - 1.0, angle[f] * PI / 180.0));
      run_frame(0, s);
    end
    check(rows_floored == rows_own_camera && rows_clamped == rows_own_camera
          && rows_own_camera == 4 * MESH_VTX_Y,
          $sformatf("%0d rows with their own camera, %0d below the floor, %0d clamped",
                    rows_own_camera, rows_floored, rows_clamped));
    check(budget_events[0] == rows_clamped,
          $sformatf("%0d budget events for %0d clamped rows", budget_events[0], rows_clamped));
    $display("%s: %0d rows below the floor, %0d budget events", test_name, rows_floored,
             budget_events[0]);
  endtask

  task automatic test_row_order();
    setup_t bulk, viewfinder, reread, other;

    // A bulk stream running behind: every horizon of its frame lies below the
    // following preview's, and the preview is on the higher stream number.
    bulk = random_setup(0, 1, 1);
    viewfinder = random_setup(2, 2, 1);
    bulk.rs_en = 1'b1;
    viewfinder.rs_en = 1'b1;
    viewfinder.preview = 1'b1;
    check(horizon_of(bulk, MESH_VTX_Y - 1) < horizon_of(viewfinder, 0),
          "bulk horizons not below the preview's");
    row_order_case("bulk behind a following preview", '{0, 2}, '{bulk, viewfinder}, '{1'b1, 1'b1});
    check(stored_order[0].stream == 2 && stored_order[MESH_VTX_Y - 1].stream == 2,
          "the following preview's rows did not go first");

    // A PREVIEW stream re-reading a complete frame, with the lower horizons
    // and the lower stream number, beside a following viewfinder.
    reread = random_setup(1, 3, 1);
    viewfinder = random_setup(3, 4, 1);
    reread.rs_en = 1'b1;
    viewfinder.rs_en = 1'b1;
    reread.preview = 1'b1;
    viewfinder.preview = 1'b1;
    check(horizon_of(reread, MESH_VTX_Y - 1) < horizon_of(viewfinder, 0),
          "re-read horizons not below the viewfinder's");
    row_order_case("re-reading preview beside a following viewfinder", '{1, 3}, '{reread, viewfinder},
                   '{1'b0, 1'b1});
    check(stored_order[0].stream == 3 && stored_order[MESH_VTX_Y - 1].stream == 3,
          "the re-reading preview went ahead of the following viewfinder");

    // All four at once, with two following previews whose horizons interleave.
    bulk = random_setup(0, 5, 1);
    reread = random_setup(1, 5, 1);
    viewfinder = random_setup(2, 6, 1);
    other = random_setup(3, 6, 1);
    bulk.rs_en = 1'b1;
    reread.rs_en = 1'b1;
    viewfinder.rs_en = 1'b1;
    other.rs_en = 1'b1;
    reread.preview = 1'b1;
    viewfinder.preview = 1'b1;
    other.preview = 1'b1;
    row_order_case("four streams", '{0, 1, 2, 3}, '{bulk, reread, viewfinder, other},
                   '{1'b1, 1'b0, 1'b1, 1'b1});
  endtask

  initial begin
    int rs_mode;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mesh_accuracy";
    void'($value$plusargs("frames=%d", frames_per_stream));
    void'($value$plusargs("orient_lat=%d", orient_lat));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    fo_lock = new(1);
    imu_cfg = '0;
    imu_cfg.giveup_limit = 24'hffffff;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      src_base[s] = axis_angle(0.3, -0.2, 1.0, 0.1 * (s + 1));
      for (int k = 0; k < 3; k++) src_rate[s][k] = ($urandom_range(0, 2000) / 1000.0 - 1.0) * 1.5e-9;
      newest_stamp[s] = '1;
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      stream_cfg[n] = '0;
      frame[n] = '0;
      frame_start[n] = 1'b0;
      stream_drop[n] = 1'b0;
      mesh_free[n] = '0;
      budget_events[n] = 0;
      hold[n] = 0;
      expect_row[n] = 0;
      expect_col[n] = 0;
      rows_done[n] = 0;
      dropped[n] = 1'b0;
      paced[n] = 1'b0;
    end
    fo_valid = 1'b0;
    fo = '0;
    lens_wr_valid = 1'b0;
    lens_wr = '0;
    lens_chk_valid = 1'b0;
    lens_chk = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    case (test_name)
      "mesh_accuracy": test_accuracy(2);
      "mesh_rs_off": test_accuracy(0);
      "mesh_give_up": test_give_up();
      "mesh_drop_reset": test_drop_reset();
      "mesh_extreme": test_extreme();
      "mesh_steep": test_steep();
      "mesh_product_pace": test_product_pace(1'b0, 1'b0);
      "mesh_lens_product_pace": test_product_pace(1'b1, 1'b0);
      "mesh_lens_exact": test_lens_exact();
      "mesh_lens_zero": test_lens_zero();
      "mesh_lens_accuracy": test_lens_accuracy();
      "mesh_row_order": test_row_order();
      "mesh_ll_horizon": test_ll_horizon();
      "mesh_ll_stamp": test_ll_stamp();
      "mesh_ll_extrapolate": test_ll_extrapolate();
      "mesh_ll_camera": test_ll_camera();
      "mesh_ll_camera_sign": test_ll_camera_sign();
      "mesh_ll_camera_wait": test_ll_camera_wait();
      "mesh_ll_no_query": test_ll_no_query();
      "mesh_ll_accuracy": test_ll_accuracy();
      "mesh_ll_product_pace": test_product_pace(1'b0, 1'b1);
      "mesh_early_horizon": test_early_horizon();
      "mesh_row_limit": test_row_limit(1'b0);
      "mesh_row_limit_lens": test_row_limit(1'b1);
      "mesh_row_limit_overhang": test_row_limit_overhang();
      "mesh_ll_row_budget": test_ll_row_budget();
      "mesh_ll_half_turn": test_ll_half_turn();
      "mesh_limit_still_rows": test_limit_still_rows();
      "mesh_limit_still_cols": test_limit_still_cols();
      "mesh_limit_still_1080": test_limit_still_1080();
      "mesh_limit_row16": test_limit_row16();
      "mesh_limit_clamp": test_limit_clamp();
      "mesh_limit_saturate": test_limit_saturate();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (100) @(negedge clk);
    check(vertices_checked > 0, "no vertex was checked");
    $display("%s: worst vertex error %f pixel over %0d vertices, %0d queries", test_name,
             worst_error, vertices_checked, queries);
    $display("%s: %0d vertices saturated, %0d behind the sensor", test_name, vertices_saturated,
             vertices_behind);
    $display("%s: row limit on %0d rows, %0d as solved, moved right %0d, left %0d, down %0d, up %0d, clamped on x %0d, on y %0d, %0d near an edge",
             test_name, rows_limited, rows_as_solved, rows_moved[0], rows_moved[1], rows_moved[2],
             rows_moved[3], rows_held[0], rows_held[1], rows_near);
    $display("%s: longest row job with rs_en %0d cycles, %0d with the row camera, %0d and %0d with the lens table (query latency %0d)",
             test_name, longest_row_job[0][0], longest_row_job[1][0], longest_row_job[0][1],
             longest_row_job[1][1], orient_lat);
    for (int row16 = 0; row16 < 2; row16++) begin
      $display("%s: longest job %s %0d cycles, %0d with the row camera, %0d and %0d with the lens table",
               test_name, row16 ? "of row 16" : "below row 16", longest_job_by_row[row16][0][0],
               longest_job_by_row[row16][1][0], longest_job_by_row[row16][0][1],
               longest_job_by_row[row16][1][1]);
    end
    if (failed > 0) begin
      $display("%s: vertices beyond the tolerance by stream: %0d %0d %0d %0d", test_name,
               vertices_off[0], vertices_off[1], vertices_off[2], vertices_off[3]);
    end
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

  initial begin
    #1;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "%s: watchdog expired after %0d cycles", test_name, watchdog_cycles);
  end

endmodule
