  // GEOMETRY AT THE EDGES OF THE MARGIN AND THE FIELD

  localparam int  GEOM_SAMPLE_PERIOD = 150;  // ticks between gyro samples
  localparam int  GEOM_FIRST_SOF = 6000;  // ticks after the timebase start
  localparam int  GEOM_VBLANK = 14000;
  localparam real GEOM_PAN_START = 0.006;  // seconds after the gyro starts
  localparam real GEOM_PAN_LENGTH = 0.020;
  localparam int  GEOM_OUT = 256;
  localparam int  GEOM_RS_LINE_TIME = 20;
  localparam int  GEOM_RS_EXPOSURE = 400;
  localparam int  GEOM_RS_GROUP_DELAY = 100;
  localparam int  GEOM_RS_PAN_BEFORE = 20000;  // ticks of pan between frame 0 and the SOF of frame 1
  localparam int  GEOM_RS_PAN_AFTER = 8760;  // ticks of pan after that SOF

  // One frame solved again from the model alone: the measured orientation from the model's
  // history, the virtual camera from a smoother of the test's own, and the vertices of both.
  class kv_geom_frame;
    kv_frame_state frame;
    int            frame_id;
    quat_r         q_m;
    quat_r         q_v;
    bit            clamped;
    bit            near;  // a decision of the smoother lies in its accuracy band
    real           use_before;  // margin use of the correction before smoothing
    kv_mesh_grid   grid;
    kv_mesh_grid   grid_free;  // with rs_en, the vertices before the row limit
    real           widest;  // largest |s.x / s.z| or |s.y / s.z| of a vertex
    int            markers;  // vertices of a direction behind the source
  endclass

  // Focal length that gives the crop a half field of the given angle, measured to the centres
  // of its outer pixels.
  function automatic real geom_focal(int scale, real half_field_deg);
    return (real'(GEOM_OUT) * real'(scale) / 65536.0 - 1.0) / 2.0 / $tan(half_field_deg * PI / 180.0);
  endfunction

  // SET-UP
  // One source from a recipe with square pixels and its principal point at the centre, a still
  // gyro with one pan, and one stream with its crop centred, stabilization on, rolling-shutter
  // correction off and the slowest filter. The source stops after its second frame, so frame 0
  // sees the camera still and frame 1 the camera after the pan.
  task automatic geom_run(string recipe, real focal, int scale, int margin, real rate_x,
                          real rate_y);
    kv_stream_config cfg;
    foreach (imu_gen.shake_amp[i]) imu_gen.shake_amp[i] = 0.0;
    imu_gen.period = GEOM_SAMPLE_PERIOD;
    imu_gen.add_pan(GEOM_PAN_START, GEOM_PAN_START + GEOM_PAN_LENGTH, rate_x, rate_y, 0.0);
    bring_up(recipe);
    src_cfg[0].fx = 32'(longint'($floor(focal * 65536.0 + 0.5)));
    src_cfg[0].fy = src_cfg[0].fx;
    producer[0].vblank = GEOM_VBLANK;
    cfg = stream_for(0, src_cfg[0], 0, GEOM_OUT, GEOM_OUT, 10);
    cfg.set_scale(src_cfg[0], scale);
    cfg.margin_x = margin;
    cfg.margin_y = margin;
    cfg.eis_en = 1;
    cfg.rs_en = 0;
    cfg.horizon_lock = 0;
    cfg.lead = 0;
    foreach (cfg.smooth_coef[k]) cfg.smooth_coef[k] = 16'h0100;
    kv_report::note($sformatf("%s: fx %.3f, crop %0dx%0d at (%.2f, %.2f), scale %.5f, margins %0d %0d",
                              recipe, src_cfg[0].fx_real(), cfg.out_w, cfg.out_h, cfg.crop_x_real(),
                              cfg.crop_y_real(), cfg.scale_x_real(), cfg.margin_x, cfg.margin_y));
    start_stream(0, cfg);
    producer[0].start_at(TIMEBASE_START + GEOM_FIRST_SOF);
    while (producer[0].frames.size() < 2) @(posedge clk);
    producer[0].stop_at_end = 1;
    wait_frames(0, 2);
    expect_status(0, 2, 0, 0);
  endtask

  // The same with rolling-shutter correction on, a short readout and a yaw or tilt that starts
  // when frame 0 is complete and goes on through the readout of frame 1. The gyro has no bias
  // and a group delay of 100 ticks.
  task automatic geom_rs_run(string recipe, real focal, int margin, real rate_x, real rate_y);
    kv_frame_set set;
    kv_stream_config cfg;
    real pan_start;
    set = load_frames(recipe);
    src_cfg[0] = source_from(set, SRC0_BASE);
    src_cfg[1] = source_from(set, SRC1_BASE);
    for (int s = 0; s < 2; s++) begin
      src_cfg[s].line_time = GEOM_RS_LINE_TIME;
      src_cfg[s].exposure = GEOM_RS_EXPOSURE;
    end
    src_cfg[0].fx = 32'(longint'($floor(focal * 65536.0 + 0.5)));
    src_cfg[0].fy = src_cfg[0].fx;
    sb.frames[0] = set;
    sb.frames[1] = set;
    sb.src_cfg[0] = src_cfg[0];
    sb.src_cfg[1] = src_cfg[1];
    preload(set, src_cfg[0]);
    producer[0].line_time = src_cfg[0].line_time;
    producer[0].height = src_cfg[0].height;
    producer[0].ring_count = src_cfg[0].ring_count;
    producer[0].exposure = src_cfg[0].exposure;
    producer[0].vblank = GEOM_RS_PAN_BEFORE;

    imu_cfg = new();
    imu_cfg.group_delay = GEOM_RS_GROUP_DELAY;
    if (giveup_short) imu_cfg.giveup_limit = 3000;
    imu_gen.bias_raw = imu_cfg.bias;
    foreach (imu_gen.shake_amp[i]) imu_gen.shake_amp[i] = 0.0;
    imu_gen.period = GEOM_SAMPLE_PERIOD;
    // The gyro starts 200 ticks after the timebase and frame 0 is complete one readout after
    // its SOF.
    pan_start = real'(GEOM_FIRST_SOF - 200 + src_cfg[0].height * GEOM_RS_LINE_TIME) * 1.0e-6;
    imu_gen.add_pan(pan_start, pan_start + real'(GEOM_RS_PAN_BEFORE + GEOM_RS_PAN_AFTER) * 1.0e-6,
                    rate_x, rate_y, 0.0);
    sb.set_imu(imu_cfg);
    wait_until_ready();
    regs.program_imu(imu_cfg);
    imu_gen.start(TIMEBASE_START + 200);

    cfg = stream_for(0, src_cfg[0], 0, GEOM_OUT, GEOM_OUT, 10);
    cfg.set_scale(src_cfg[0], 65536);
    cfg.margin_x = margin;
    cfg.margin_y = margin;
    cfg.eis_en = 1;
    cfg.rs_en = 1;
    cfg.horizon_lock = 0;
    cfg.lead = 0;
    foreach (cfg.smooth_coef[k]) cfg.smooth_coef[k] = 16'h0100;
    kv_report::note($sformatf("%s: fx %.3f, crop %0dx%0d at (%.2f, %.2f), margins %0d %0d, rates (%.1f, %.1f) rad/s",
                              recipe, src_cfg[0].fx_real(), cfg.out_w, cfg.out_h, cfg.crop_x_real(),
                              cfg.crop_y_real(), cfg.margin_x, cfg.margin_y, rate_x, rate_y));
    start_stream(0, cfg);
    producer[0].start_at(TIMEBASE_START + GEOM_FIRST_SOF);
    while (producer[0].frames.size() < 2) @(posedge clk);
    producer[0].stop_at_end = 1;
    wait_frames(0, 2);
    expect_status(0, 2, 0, 0);
  endtask

  // MODEL SOLVE
  function automatic smooth_cfg_t geom_smooth_config(kv_frame_state frame);
    smooth_cfg_t cfg;
    cfg.fx = frame.src.fx_real();
    cfg.fy = frame.src.fy_real();
    cfg.out_w = frame.cfg.out_w;
    cfg.out_h = frame.cfg.out_h;
    cfg.scale_x = frame.cfg.scale_x_real();
    cfg.scale_y = frame.cfg.scale_y_real();
    cfg.margin_x = frame.cfg.margin_x;
    cfg.margin_y = frame.cfg.margin_y;
    cfg.eis_en = frame.cfg.eis_en;
    cfg.horizon_lock = frame.cfg.horizon_lock;
    for (int k = 0; k < 8; k++) cfg.coef[k] = real'(frame.cfg.smooth_coef[k]) / 65536.0;
    cfg.crop_known = 1;
    cfg.crop_x = frame.cfg.crop_x_real();
    cfg.crop_y = frame.cfg.crop_y_real();
    cfg.cx = frame.src.cx_real();
    cfg.cy = frame.src.cy_real();
    return frame.cfg.with_lens_margin(frame.src, cfg);
  endfunction

  // Index of the first history entry at or past a horizon, or -1 when the history ends before.
  function automatic int geom_view(longint horizon);
    int view;
    view = sb.orient.index_at(horizon);
    if (view >= 0 && sb.orient.stamp[view] != horizon) view++;
    if (view < 0 || view >= sb.orient.size()) return -1;
    return view;
  endfunction

  // The frames of stream n written in full, in order, solved again. The history view of each
  // frame query is the first entry at or past its horizon, which the design waited for.
  function automatic bit geom_solve(int n, ref kv_geom_frame solved[$]);
    kv_smoother_model smoother;
    smoother = new();
    solved.delete();
    for (int k = 0; k < sb.finished[n].size(); k++) begin
      kv_frame_state frame;
      kv_geom_frame result;
      smooth_cfg_t cfg;
      mesh_cfg_t mesh;
      longint time_stamp, horizon;
      int view;
      bit early, late, valid, near_index, near_clamp, ref_valid;
      quat_r ref_next;
      frame = sb.finished[n][k];
      if (!frame.checked || frame.dropped) continue;
      // The solve here takes one virtual camera per frame.
      if (frame.cfg.ll_en) begin
        kv_report::error($sformatf("stream %0d frame %0d has ll_en set, which the geometry solve does not model",
                                   n, frame.record.frame_id));
        return 0;
      end
      result = new();
      result.frame = frame;
      result.frame_id = frame.record.frame_id;

      time_stamp = longint'(frame.record.sof_stamp) + longint'(frame.src.exposure >> 1);
      horizon = time_stamp - longint'(frame.cfg.lead);
      view = geom_view(horizon);
      if (view < 0) begin
        kv_report::error($sformatf("stream %0d frame %0d: the model's history does not reach horizon %0d",
                                   n, result.frame_id, horizon));
        return 0;
      end
      result.q_m = sb.orient.query(frame.cfg.source, time_stamp, horizon, view, early, late);

      cfg = geom_smooth_config(frame);
      result.use_before = 0.0;
      if (smoother.qv_valid[n]) begin
        quat_r c0;
        c0 = mul(conj(result.q_m), smoother.qv[n]);
        if (c0.w < 0.0) c0 = negate(c0);
        result.use_before = kv_smoother_model::margin_use(c0, cfg);
      end
      result.q_v = smoother.step(n, result.q_m, cfg, 0, 0, result.clamped, valid, near_index,
                                 near_clamp, ref_next, ref_valid);
      result.near = near_index || near_clamp;
      smoother.accept(n, result.q_v, ref_next, ref_valid);

      mesh = sb.mesh_config(frame);
      result.grid = new();
      result.grid.clear();
      result.grid_free = new();
      result.grid_free.clear();
      result.widest = 0.0;
      result.markers = 0;
      // With rs_en each row queries the history as the design saw it at the row's horizon.
      // Row 16 is limited against row 15 as stored.
      if (frame.cfg.rs_en) begin
        longint base_x[33], base_y[33];
        foreach (base_x[i]) begin
          base_x[i] = 0;
          base_y[i] = 0;
        end
        for (int j = 0; j <= 16; j++) begin
          longint xs[33], ys[33], xf[33], yf[33];
          row_limit_t limit;
          int row_view;
          row_view = geom_view(kv_mesh_model::horizon(mesh, j));
          if (row_view < 0) begin
            kv_report::error($sformatf("stream %0d frame %0d: the model's history does not reach the horizon of row %0d",
                                       n, result.frame_id, j));
            return 0;
          end
          kv_mesh_model::solve_row(mesh, 1, sb.orient, frame.cfg.source, row_view, result.q_v,
                                   result.q_m, j, base_x, base_y, xs, ys, limit);
          kv_mesh_model::solve_row(mesh, 1, sb.orient, frame.cfg.source, row_view, result.q_v,
                                   result.q_m, j, base_x, base_y, xf, yf, limit, 0, 0);
          for (int i = 0; i <= 32; i++) begin
            result.grid_free.vx[j][i] = xf[i];
            result.grid_free.vy[j][i] = yf[i];
            result.grid_free.seen[j][i] = 1;
            result.grid.vx[j][i] = xs[i];
            result.grid.vy[j][i] = ys[i];
            result.grid.seen[j][i] = 1;
          end
          base_x = xs;
          base_y = ys;
        end
      end
      for (int j = 0; j <= 16; j++)
        for (int i = 0; i <= 32; i++) begin
          longint xs, ys;
          real xr, yr, ratio_x, ratio_y;
          if (frame.cfg.rs_en) begin
            xs = result.grid.vx[j][i];
            ys = result.grid.vy[j][i];
            xr = real'(xs) / 256.0;
            yr = real'(ys) / 256.0;
          end else
            kv_mesh_model::project(mesh, result.q_v, result.q_m, i, j, xs, ys, xr, yr);
          result.grid.vx[j][i] = xs;
          result.grid.vy[j][i] = ys;
          result.grid.seen[j][i] = 1;
          if (xs == kv_mesh_model::COORD_MIN && ys == kv_mesh_model::COORD_MIN) begin
            result.markers++;
            continue;
          end
          ratio_x = magnitude(xr - mesh.cx) / mesh.fx;
          ratio_y = magnitude(yr - mesh.cy) / mesh.fy;
          if (ratio_x > result.widest) result.widest = ratio_x;
          if (ratio_y > result.widest) result.widest = ratio_y;
        end
      kv_report::note($sformatf("stream %0d frame %0d model: use before smoothing %.4f, clamped %0d, widest vertex direction %.3f, %0d markers",
                                n, result.frame_id, result.use_before, result.clamped,
                                result.widest, result.markers));
      solved.push_back(result);
    end
    return 1;
  endfunction

  // SOURCE POINTS
  // Every luma sample's source point, interpolated from the model's vertices, against the source
  // from -0.5 to W - 0.5 and from -0.5 to H - 0.5. Returns the samples outside.
  function automatic int geom_outside(kv_frame_state frame, kv_geom_frame solved);
    int outside;
    outside = geom_outside_of(frame, solved.grid, $sformatf("frame %0d model", solved.frame_id), 1);
    return outside;
  endfunction

  // The same for any vertex grid of a frame, checked or only noted.
  function automatic int geom_outside_of(kv_frame_state frame, kv_mesh_grid grid, string label,
                                         bit must_hold);
    longint x_high, y_high;
    int outside, worst_u, worst_v;
    real worst;
    x_high = longint'(frame.src.width) * 256 - 128;
    y_high = longint'(frame.src.height) * 256 - 128;
    outside = 0;
    worst = 0.0;
    worst_u = -1;
    worst_v = -1;
    for (int v = 0; v < frame.cfg.out_h; v++)
      for (int u = 0; u < frame.cfg.out_w; u++) begin
        longint xs, ys, beyond;
        kv_pixel_model::luma_coord(grid, frame.cfg.out_w, frame.cfg.out_h, u, v, xs, ys);
        beyond = 0;
        if (-128 - xs > beyond) beyond = -128 - xs;
        if (xs - x_high > beyond) beyond = xs - x_high;
        if (-128 - ys > beyond) beyond = -128 - ys;
        if (ys - y_high > beyond) beyond = ys - y_high;
        if (beyond > 0) outside++;
        if (real'(beyond) / 256.0 > worst) begin
          worst = real'(beyond) / 256.0;
          worst_u = u;
          worst_v = v;
        end
      end
    for (int corner = 0; corner < 4; corner++) begin
      int u, v;
      longint xs, ys;
      u = (corner % 2) ? frame.cfg.out_w - 1 : 0;
      v = (corner / 2) ? frame.cfg.out_h - 1 : 0;
      kv_pixel_model::luma_coord(grid, frame.cfg.out_w, frame.cfg.out_h, u, v, xs, ys);
      kv_report::note($sformatf("stream %0d %s: pixel (%0d, %0d) takes source point (%.2f, %.2f) of %0dx%0d",
                                frame.stream, label, u, v, real'(xs) / 256.0,
                                real'(ys) / 256.0, frame.src.width, frame.src.height));
    end
    // The figure is printed also when the check has shown its quota of failures.
    if (outside > 0 || !must_hold)
      kv_report::note($sformatf("stream %0d %s: %0d luma samples take source points outside the source, worst pixel (%0d, %0d) by %.2f pixels",
                                frame.stream, label, outside, worst_u, worst_v, worst));
    if (must_hold)
      kv_report::check(outside == 0,
                       $sformatf("stream %0d %s: %0d luma samples take source points outside the source",
                                 frame.stream, label, outside));
    return outside;
  endfunction

  // Rows of a grid whose line points (Mesh, Row limit) leave the source, checked.
  function automatic int geom_lines_outside(kv_frame_state frame, kv_mesh_grid grid, string label);
    mesh_cfg_t mesh;
    longint base_x[33], base_y[33];
    int rows;
    mesh = sb.mesh_config(frame);
    rows = 0;
    for (int j = 0; j <= 16; j++) begin
      longint xs[33], ys[33], low[2], high[2];
      for (int i = 0; i <= 32; i++) begin
        xs[i] = grid.vx[j][i];
        ys[i] = grid.vy[j][i];
      end
      if (!kv_mesh_model::line_inside(mesh, j, xs, ys, base_x, base_y, low, high)) begin
        if (rows == 0)
          kv_report::note($sformatf("stream %0d %s: row %0d line from (%.3f, %.3f) to (%.3f, %.3f)",
                                    frame.stream, label, j, real'(low[0]) / 2.0 ** 32,
                                    real'(low[1]) / 2.0 ** 32, real'(high[0]) / 2.0 ** 32,
                                    real'(high[1]) / 2.0 ** 32));
        rows++;
      end
      base_x = xs;
      base_y = ys;
    end
    kv_report::check(rows == 0, $sformatf("stream %0d %s: %0d rows with line points outside the source",
                                          frame.stream, label, rows));
    return rows;
  endfunction

  // Samples of a frame that differ from those filtered at the model's own vertices. The check
  // of the scoreboard filters at the design's vertices, so this figure shows how far a vertex
  // error reaches the image.
  function automatic int geom_samples_off(kv_frame_state frame, kv_geom_frame solved);
    kv_frame_planes src;
    bit [39:0] base;
    int bps, max_value, off;
    bit clean;
    src = sb.frames[frame.cfg.source].planes[frame.record.src_buf];
    base = sb.out_base(frame);
    bps = frame.src.p010 ? 2 : 1;
    max_value = frame.src.p010 ? 1023 : 255;
    off = 0;
    for (int v = 0; v < frame.cfg.out_h; v++)
      for (int u = 0; u < frame.cfg.out_w; u++) begin
        longint xs, ys;
        int expected, seen;
        kv_pixel_model::luma_coord(solved.grid, frame.cfg.out_w, frame.cfg.out_h, u, v, xs, ys);
        expected = sb.pixel.sample(src.luma, xs, ys, frame.cfg.bicubic, max_value);
        seen = sb.sample_at(base + v * frame.cfg.dst_pitch + u * bps, frame.src.p010, clean);
        if (seen - expected > 1 || expected - seen > 1) begin
          if (off == 0)
            kv_report::note($sformatf("stream %0d frame %0d luma (%0d, %0d) is %0d, %0d at the model's vertices",
                                      frame.stream, solved.frame_id, u, v, seen, expected));
          off++;
        end
      end
    for (int n = 0; n < frame.cfg.out_h / 2; n++)
      for (int m = 0; m < frame.cfg.out_w / 2; m++) begin
        longint xs, ys;
        bit [39:0] addr;
        addr = base + frame.cfg.dst_chroma_offset + n * frame.cfg.dst_pitch + 2 * m * bps;
        kv_pixel_model::chroma_coord(solved.grid, frame.cfg.out_w, frame.cfg.out_h, m, n, xs, ys);
        for (int plane = 0; plane < 2; plane++) begin
          int expected, seen;
          expected = sb.pixel.sample(plane ? src.cr : src.cb, xs, ys, frame.cfg.bicubic, max_value);
          seen = sb.sample_at(addr + plane * bps, frame.src.p010, clean);
          if (seen - expected > 1 || expected - seen > 1) off++;
        end
      end
    return off;
  endfunction

  // Source point of vertex (i, j) with rotation matrices, apart from the model's quaternion
  // products: s = R(q_m)^T R(q_v) d.
  function automatic void geom_matrix_point(mesh_cfg_t mesh, quat_r q_v, quat_r q_m, int i, int j,
                                            output real xs, output real ys);
    real rv[3][3], rm[3][3], d[3], w[3], s[3];
    real xc, yc;
    geom_matrix(normalize(q_v), rv);
    geom_matrix(normalize(q_m), rm);
    xc = real'(mesh.crop_x) / 256.0 + real'(mesh.scale_x) / 65536.0 *
        (real'(i * kv_mesh_model::cell_w(mesh)) + 0.5) - 0.5;
    yc = real'(mesh.crop_y) / 256.0 + real'(mesh.scale_y) / 65536.0 *
        (real'(j * kv_mesh_model::cell_h(mesh)) + 0.5) - 0.5;
    d = '{(xc - mesh.cx) / mesh.fx, (yc - mesh.cy) / mesh.fy, 1.0};
    for (int r = 0; r < 3; r++) w[r] = rv[r][0] * d[0] + rv[r][1] * d[1] + rv[r][2] * d[2];
    for (int r = 0; r < 3; r++) s[r] = rm[0][r] * w[0] + rm[1][r] * w[1] + rm[2][r] * w[2];
    xs = mesh.fx * s[0] / s[2] + mesh.cx;
    ys = mesh.fy * s[1] / s[2] + mesh.cy;
  endfunction

  function automatic void geom_matrix(quat_r q, output real m[3][3]);
    m[0][0] = 1.0 - 2.0 * (q.y * q.y + q.z * q.z);
    m[0][1] = 2.0 * (q.x * q.y - q.w * q.z);
    m[0][2] = 2.0 * (q.x * q.z + q.w * q.y);
    m[1][0] = 2.0 * (q.x * q.y + q.w * q.z);
    m[1][1] = 1.0 - 2.0 * (q.x * q.x + q.z * q.z);
    m[1][2] = 2.0 * (q.y * q.z - q.w * q.x);
    m[2][0] = 2.0 * (q.x * q.z - q.w * q.y);
    m[2][1] = 2.0 * (q.y * q.z + q.w * q.x);
    m[2][2] = 1.0 - 2.0 * (q.x * q.x + q.y * q.y);
  endfunction

  // TESTS
  // Frame 1 follows a pan that takes the correction far past the margin, so the clamp decides
  // where the crop lies. Its output, virtual camera and clamp flag are checked by the
  // scoreboard. Here the model alone must clamp frame 1 and keep every source point inside the
  // source, and CLAMP_COUNT must count the one clamped frame.
  task automatic test_margin_exhaust(string recipe, real half_field_deg, int margin, real rate_x,
                                     real rate_y);
    kv_geom_frame solved[$];
    int state, error, done, drops, skipped, clamped, expected;
    geom_run(recipe, geom_focal(65536, half_field_deg), 65536, margin, rate_x, rate_y);
    if (!geom_solve(0, solved)) return;
    kv_report::check(solved.size() == 2, $sformatf("%0d frames solved, expected 2", solved.size()));
    if (solved.size() != 2) return;
    kv_report::check(!solved[0].clamped && solved[1].clamped && solved[1].use_before > 1.5,
                     $sformatf("model: frame 0 clamped %0d, frame 1 clamped %0d with a use of %.3f before smoothing",
                               solved[0].clamped, solved[1].clamped, solved[1].use_before));
    foreach (solved[k]) void'(geom_outside(solved[k].frame, solved[k]));
    expected = 0;
    foreach (solved[k]) expected += solved[k].clamped;
    regs.status(0, state, error, done, drops, skipped, clamped);
    kv_report::check(clamped == expected,
                     $sformatf("CLAMP_COUNT %0d, the model clamps %0d frames", clamped, expected));
  endtask

  // A 200-pixel crop at a focal length of 26 pixels sees 75 degrees off the source axis at its
  // edges. In projection_wide_angle 8 degrees of yaw take one edge to 83.4 degrees (s.x / s.z
  // near 8.6) and move its corners by about 125 pixels across and 120 up or down, so margins of
  // 150 on a 512x512 source let frame 1 through unclamped. In projection_steep 9.7 degrees take
  // the edge to 85.1 degrees (s.x / s.z near 11.7) on a 1024x1024 source with margins of 400. The
  // scoreboard holds every vertex to 1/16 pixel of the model, which here must itself reach past
  // the given s.x / s.z without a marker and agree with a solve by rotation matrices.
  task automatic test_projection(string recipe, int margin, real rate_y, real widest);
    kv_geom_frame solved[$];
    kv_frame_state frame;
    mesh_cfg_t mesh;
    int state, error, done, drops, skipped, clamped, disagree;
    geom_run(recipe, 26.0, 51200, margin, 0.0, rate_y);
    if (!geom_solve(0, solved)) return;
    kv_report::check(solved.size() == 2, $sformatf("%0d frames solved, expected 2", solved.size()));
    if (solved.size() != 2) return;
    kv_report::check(!solved[0].clamped && !solved[1].clamped && !solved[1].near,
                     $sformatf("model: frame 0 clamped %0d, frame 1 clamped %0d (near a decision %0d), use %.3f",
                               solved[0].clamped, solved[1].clamped, solved[1].near,
                               solved[1].use_before));
    kv_report::check(solved[1].widest > widest && solved[1].markers == 0,
                     $sformatf("model frame 1: widest vertex direction %.3f, %0d markers", solved[1].widest,
                               solved[1].markers));

    frame = solved[1].frame;
    mesh = sb.mesh_config(frame);
    disagree = 0;
    for (int j = 0; j <= 16; j++)
      for (int i = 0; i <= 32; i++) begin
        real xs, ys;
        longint dx, dy;
        geom_matrix_point(mesh, solved[1].q_v, solved[1].q_m, i, j, xs, ys);
        dx = solved[1].grid.vx[j][i] - kv_mesh_model::to_raw(xs);
        dy = solved[1].grid.vy[j][i] - kv_mesh_model::to_raw(ys);
        if (dx > 1 || dx < -1 || dy > 1 || dy < -1) begin
          if (disagree == 0)
            kv_report::note($sformatf("model vertex (%0d, %0d) at (%0d, %0d), rotation matrices give (%.3f, %.3f)",
                                      i, j, solved[1].grid.vx[j][i], solved[1].grid.vy[j][i],
                                      xs * 256.0, ys * 256.0));
          disagree++;
        end
      end
    kv_report::check(disagree == 0,
                     $sformatf("%0d model vertices of frame 1 off the solve by rotation matrices", disagree));
    kv_report::note($sformatf("frame 1: %0d samples differ by more than 1 LSB from those at the model's vertices",
                              geom_samples_off(frame, solved[1])));
    regs.status(0, state, error, done, drops, skipped, clamped);
    kv_report::check(clamped == 0, $sformatf("CLAMP_COUNT %0d, the model clamps no frame", clamped));
  endtask

  // Frame 1 is clamped against its row-0 exposure, and the yaw or tilt during its readout would
  // take the lower rows past the source edge. The row limit moves those rows back until their
  // line points lie inside, so every output pixel's source point, by the model's vertices and by
  // the design's, must be inside. The model without the limit must leave the source, so the case
  // reaches the limit. The scoreboard checks the vertices and output pixels against the model.
  task automatic test_margin_exhaust_rs(string recipe, real focal, int margin, real rate_x,
                                        real rate_y);
    kv_geom_frame solved[$];
    kv_frame_state frame;
    int state, error, done, drops, skipped, clamped, expected, beyond_free;
    geom_rs_run(recipe, focal, margin, rate_x, rate_y);
    if (!geom_solve(0, solved)) return;
    kv_report::check(solved.size() == 2, $sformatf("%0d frames solved, expected 2", solved.size()));
    if (solved.size() != 2) return;
    kv_report::check(!solved[0].clamped && solved[1].clamped,
                     $sformatf("model: frame 0 clamped %0d, frame 1 clamped %0d with a use of %.3f before smoothing",
                               solved[0].clamped, solved[1].clamped, solved[1].use_before));
    foreach (solved[k]) begin
      frame = solved[k].frame;
      void'(geom_outside(frame, solved[k]));
      void'(geom_outside_of(frame, frame.grid, $sformatf("frame %0d design", solved[k].frame_id), 1));
      // Vertices past the last pixel may lie outside, so the rows are held at their line points.
      void'(geom_lines_outside(frame, solved[k].grid, $sformatf("frame %0d model", solved[k].frame_id)));
    end
    frame = solved[1].frame;
    beyond_free = geom_outside_of(frame, solved[1].grid_free,
                                  $sformatf("frame %0d model without the row limit", solved[1].frame_id),
                                  0);
    kv_report::check(beyond_free > 0,
                     $sformatf("frame %0d: the model without the row limit keeps every source point inside, so the case does not reach the limit",
                               solved[1].frame_id));
    expected = 0;
    foreach (solved[k]) expected += solved[k].clamped;
    regs.status(0, state, error, done, drops, skipped, clamped);
    kv_report::check(clamped == expected,
                     $sformatf("CLAMP_COUNT %0d, the model clamps %0d frames", clamped, expected));
  endtask

  // STILL CAMERA WITH THE CROP'S CELLS PAST THE SOURCE
  localparam int LIMIT_LINE_TIME = 8;
  localparam int LIMIT_SAMPLE_PERIOD = 160;
  localparam int LIMIT_SOF_DELAY = 800;  // cycles from the commit to the SOF
  localparam bit [31:0] LIMIT_TICK_SCALE = 32'h000B_EE33;

  // SOF of source 0 with every row released in the next cycle. The pulse and the count are
  // driven from falling edges, and the producer stays off so that it drives neither.
  task automatic limit_sof_all_rows();
    kv_producer prod;
    kv_src_frame frame;
    prod = producer[0];
    prod.enabled = 0;
    @(negedge clk);
    frame = new();
    frame.sof_cycle = prod.cycle + 1;
    frame.buffer = (prod.buffer + 1) % prod.ring_count;
    frame.stamp = longint'(prod.vif.timebase) - prod.exposure;
    frame.release_cycle = new[prod.height];
    foreach (frame.release_cycle[r]) frame.release_cycle[r] = frame.sof_cycle + 1;
    frame.complete = 0;
    frame.lost = 0;
    prod.vif.sof[0] = 1'b1;
    prod.vif.sof_buf[0] = 2'(frame.buffer);
    prod.vif.sof_stamp[0] = 64'(frame.stamp);
    prod.vif.rows_released[0] = '0;
    prod.frames.push_back(frame);
    prod.buffer = frame.buffer;
    prod.complete_buffer[frame.buffer] = 0;
    kv_report::note($sformatf("cycle %0d source 0 SOF into buffer %0d, every row released in the next cycle",
                              frame.sof_cycle, frame.buffer));
    @(negedge clk);
    prod.vif.rows_released[0] = 13'(prod.height);
    frame.complete = 1;
    prod.complete_buffer[frame.buffer] = 1;
  endtask

  // Every output sample of a frame against the samples filtered at a grid of vertices. The first
  // few differences are printed as notes, because the report shows only the first failures.
  function automatic int limit_samples_off(kv_frame_state frame, kv_mesh_grid grid, string label);
    kv_frame_planes src;
    bit [39:0] base;
    int bps, max_value, off;
    src = sb.frames[frame.cfg.source].planes[frame.record.src_buf];
    base = sb.out_base(frame);
    bps = frame.src.p010 ? 2 : 1;
    max_value = frame.src.p010 ? 1023 : 255;
    off = 0;
    for (int v = 0; v < frame.cfg.out_h; v++)
      for (int u = 0; u < frame.cfg.out_w; u++) begin
        longint xs, ys;
        int expected, seen;
        bit clean;
        kv_pixel_model::luma_coord(grid, frame.cfg.out_w, frame.cfg.out_h, u, v, xs, ys);
        expected = sb.pixel.sample(src.luma, xs, ys, frame.cfg.bicubic, max_value);
        seen = sb.sample_at(base + v * frame.cfg.dst_pitch + u * bps, frame.src.p010, clean);
        if (seen - expected > 1 || expected - seen > 1) begin
          if (off < 5)
            kv_report::note($sformatf("stream %0d frame %0d luma (%0d, %0d) is %0d, %s %0d at source point (%.3f, %.3f)",
                                       frame.stream, frame.record.frame_id, u, v, seen, label,
                                       expected, real'(xs) / 256.0, real'(ys) / 256.0));
          off++;
        end
      end
    for (int n = 0; n < frame.cfg.out_h / 2; n++)
      for (int m = 0; m < frame.cfg.out_w / 2; m++) begin
        longint xs, ys;
        bit [39:0] addr;
        addr = base + frame.cfg.dst_chroma_offset + n * frame.cfg.dst_pitch + 2 * m * bps;
        kv_pixel_model::chroma_coord(grid, frame.cfg.out_w, frame.cfg.out_h, m, n, xs, ys);
        for (int plane = 0; plane < 2; plane++) begin
          int expected, seen;
          bit clean;
          expected = sb.pixel.sample(plane ? src.cr : src.cb, xs, ys, frame.cfg.bicubic, max_value);
          seen = sb.sample_at(addr + plane * bps, frame.src.p010, clean);
          if (seen - expected > 1 || expected - seen > 1) begin
            if (off < 5)
              kv_report::note($sformatf("stream %0d frame %0d %s (%0d, %0d) is %0d, %s %0d",
                                         frame.stream, frame.record.frame_id, plane ? "cr" : "cb",
                                         m, n, seen, label, expected));
            off++;
          end
        end
      end
    return off;
  endfunction

  // A still camera with rolling-shutter correction on, one frame at scale 1.0 whose last vertex
  // row or column lies past the source edge by more than the margin. The frame must be the
  // scaled crop: the model's rows with rs_en set must equal its rows with rs_en clear and the
  // crop points, and every output sample must match the samples filtered at them. The
  // scoreboard checks the vertices and the samples at the design's vertices as well.
  task automatic test_limit_still(string recipe, int out_w, int out_h, int crop_x, int crop_y,
                                  int margin_x, int margin_y, bit eis_en);
    kv_frame_set set;
    kv_stream_config cfg;
    kv_geom_frame solved[$];
    kv_frame_state frame;
    mesh_cfg_t mesh;
    int off_plain, off_crop, overhang, last, bad;
    set = load_frames(recipe);
    src_cfg[0] = source_from(set, SRC0_BASE);
    src_cfg[1] = source_from(set, SRC1_BASE);
    for (int s = 0; s < 2; s++) src_cfg[s].line_time = LIMIT_LINE_TIME;
    sb.frames[0] = set;
    sb.frames[1] = set;
    sb.src_cfg[0] = src_cfg[0];
    sb.src_cfg[1] = src_cfg[1];
    preload(set, src_cfg[0]);
    producer[0].line_time = src_cfg[0].line_time;
    producer[0].height = src_cfg[0].height;
    producer[0].ring_count = src_cfg[0].ring_count;
    producer[0].exposure = src_cfg[0].exposure;

    imu_cfg = new();
    imu_cfg.group_delay = 100;
    imu_cfg.gap_limit = 0;
    imu_cfg.tick_scale = LIMIT_TICK_SCALE;
    imu_gen.bias_raw = imu_cfg.bias;
    foreach (imu_gen.shake_amp[i]) imu_gen.shake_amp[i] = 0.0;
    imu_gen.period = LIMIT_SAMPLE_PERIOD;
    imu_gen.delay_max = 0;
    imu_gen.tick_seconds = imu_cfg.tick_seconds();
    sb.set_imu(imu_cfg);
    wait_until_ready();
    regs.program_imu(imu_cfg);
    imu_gen.start();

    cfg = stream_for(0, src_cfg[0], 0, out_w, out_h, 10);
    cfg.scale_x = 65536;
    cfg.scale_y = 65536;
    cfg.crop_x = crop_x;
    cfg.crop_y = crop_y;
    cfg.margin_x = margin_x;
    cfg.margin_y = margin_y;
    cfg.rs_en = 1;
    cfg.eis_en = eis_en;
    cfg.bicubic = 1;
    cfg.horizon_lock = 0;
    cfg.lead = 0;
    kv_report::note($sformatf("%s: output %0dx%0d, crop (%.2f, %.2f), margins %0d %0d, eis_en %0d",
                              recipe, cfg.out_w, cfg.out_h, cfg.crop_x_real(), cfg.crop_y_real(),
                              cfg.margin_x, cfg.margin_y, eis_en));
    start_stream(0, cfg);
    repeat (LIMIT_SOF_DELAY) @(posedge clk);
    limit_sof_all_rows();
    wait_frames(0, 1);
    expect_status(0, 1, 0, 0);

    if (!geom_solve(0, solved)) return;
    kv_report::check(solved.size() == 1, $sformatf("%0d frames solved, expected 1", solved.size()));
    if (solved.size() != 1) return;
    frame = solved[0].frame;
    mesh = sb.mesh_config(frame);
    last = kv_mesh_model::last_read_column(mesh);

    // model with rs_en set against rs_en clear and the crop points
    off_plain = 0;
    off_crop = 0;
    overhang = 0;
    for (int j = 0; j <= 16; j++)
      for (int i = 0; i <= 32; i++) begin
        longint x0, y0, xc, yc;
        real xr, yr;
        kv_mesh_model::project(mesh, solved[0].q_v, solved[0].q_m, i, j, x0, y0, xr, yr);
        xc = kv_mesh_model::to_raw(real'(mesh.crop_x) / 256.0 + real'(mesh.scale_x) / 65536.0 *
                                   (real'(i * kv_mesh_model::cell_w(mesh)) + 0.5) - 0.5);
        yc = kv_mesh_model::to_raw(real'(mesh.crop_y) / 256.0 + real'(mesh.scale_y) / 65536.0 *
                                   (real'(j * kv_mesh_model::cell_h(mesh)) + 0.5) - 0.5);
        if (solved[0].grid.vx[j][i] != x0 || solved[0].grid.vy[j][i] != y0) off_plain++;
        if (solved[0].grid.vx[j][i] != xc || solved[0].grid.vy[j][i] != yc) begin
          if (off_crop == 0)
            kv_report::note($sformatf("model vertex (%0d, %0d) at (%.3f, %.3f), crop point (%.3f, %.3f)",
                                      i, j, real'(solved[0].grid.vx[j][i]) / 256.0,
                                      real'(solved[0].grid.vy[j][i]) / 256.0, real'(xc) / 256.0,
                                      real'(yc) / 256.0));
          off_crop++;
        end
        if (i <= last && (xc > 256 * longint'(frame.src.width) - 128 ||
                          yc > 256 * longint'(frame.src.height) - 128))
          overhang++;
      end
    kv_report::check(off_plain == 0,
                     $sformatf("model: %0d vertices with rs_en set differ from rs_en clear", off_plain));
    kv_report::check(off_crop == 0,
                     $sformatf("model: %0d vertices off their crop points", off_crop));
    kv_report::check(overhang > 0, "no crop point of the read columns lies past the source edge");
    kv_report::note($sformatf("%0d crop points of columns 0 to %0d lie past the source edge",
                              overhang, last));
    kv_report::note($sformatf("design vertex (0, 16) at (%.3f, %.3f), (%0d, 0) at (%.3f, %.3f); model (%.3f, %.3f) and (%.3f, %.3f)",
                              real'(frame.grid.vx[16][0]) / 256.0,
                              real'(frame.grid.vy[16][0]) / 256.0, last,
                              real'(frame.grid.vx[0][last]) / 256.0,
                              real'(frame.grid.vy[0][last]) / 256.0,
                              real'(solved[0].grid.vx[16][0]) / 256.0,
                              real'(solved[0].grid.vy[16][0]) / 256.0,
                              real'(solved[0].grid.vx[0][last]) / 256.0,
                              real'(solved[0].grid.vy[0][last]) / 256.0));
    void'(geom_lines_outside(frame, solved[0].grid, "model"));
    bad = limit_samples_off(frame, solved[0].grid, "crop");
    kv_report::note($sformatf("%0d samples differ from the scaled crop by more than 1 LSB", bad));
    kv_report::check(bad == 0, $sformatf("stream 0 frame %0d: %0d samples off the scaled crop",
                                         solved[0].frame_id, bad));
  endtask

  task automatic geometry_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "margin_exhaust_yaw": test_margin_exhaust("src_nv12_square312", 30.0, 27, 0.0, -11.0);
      "margin_exhaust_wide": test_margin_exhaust("src_p010_square322", 34.0, 32, -10.0, -15.0);
      "margin_exhaust_rs": test_margin_exhaust_rs("src_nv12_square338", 230.0, 40, 0.0, 15.0);
      "margin_exhaust_rs_neg":
      test_margin_exhaust_rs("src_p010_square322", geom_focal(65536, 36.0), 25, 0.0, -15.0);
      "margin_exhaust_rs_tilt": test_margin_exhaust_rs("src_nv12_square338", 230.0, 40, 15.0, 0.0);
      "projection_wide_angle": test_projection("src_p010_square512", 150, 7.0, 8.0);
      "projection_steep": test_projection("src_p010_square1024", 400, 8.5, 10.0);
      "limit_still_rows": test_limit_still("src_p010_limit270", 256, 258, 1792, 256, 6, 0, 0);
      "limit_still_rows_nv12": test_limit_still("src_nv12_limit270", 256, 258, 1792, 256, 6, 0, 0);
      "limit_still_rows_eis": test_limit_still("src_p010_limit270", 256, 258, 1792, 256, 6, 0, 1);
      "limit_still_cols": test_limit_still("src_p010_limit298", 292, 256, 768, 256, 2, 0, 0);
      default: found = 1'b0;
    endcase
  endtask
