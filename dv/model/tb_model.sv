// Self-test of the reference model against the specification's rules.
module tb_model;

  import kv_pixel_pkg::*;
  import kv_frame_io_pkg::*;
  import kv_geom_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;
  string test_name = "model_pixel";

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("%s: FAIL %s", test_name, what);
    end
  endfunction

  function automatic void finish();
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed + 1);
    $fatal(1, "%s: watchdog after %0d cycles", test_name, WATCHDOG_CYCLES);
  end

  function automatic real magnitude(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // TABLE RULES
  task automatic check_table(kv_pixel_model model);
    for (int ph = 0; ph < 64; ph++) begin
      int sum;
      sum = 0;
      for (int k = 0; k < 4; k++) sum += model.coef[ph][k];
      check(sum == 256, $sformatf("phase %0d sums to %0d", ph, sum));
      if (ph > 0)
        for (int k = 0; k < 4; k++)
          check(model.coef[ph][k] == model.coef[64-ph][3-k],
                $sformatf("phase %0d tap %0d not mirrored", ph, k));
    end
    check(model.coef[0][0] == 0 && model.coef[0][1] == 256 && model.coef[0][2] == 0,
          "phase 0 is not the identity");
    check(model.coef[32][0] == -16 && model.coef[32][1] == 144, "phase 32 taps");
  endtask

  // RANDOM MESH
  // A rotated, scaled and shifted grid with a random wobble, reaching past the sensor edges.
  function automatic kv_mesh_grid random_grid(int out_w, int out_h, int src_w, int src_h);
    kv_mesh_grid grid;
    real scale, roll, cx, cy, wobble;
    int cw, ch;
    grid = new();
    grid.clear();
    cw = kv_pixel_model::cell_w(out_w);
    ch = kv_pixel_model::cell_h(out_h);
    scale = 0.25 + 1.75 * ($urandom_range(0, 1000) / 1000.0);
    roll = (($urandom_range(0, 2000) / 1000.0) - 1.0) * 0.1;
    cx = src_w * ($urandom_range(0, 1000) / 1000.0);
    cy = src_h * ($urandom_range(0, 1000) / 1000.0);
    wobble = 3.0 * ($urandom_range(0, 1000) / 1000.0);
    for (int j = 0; j < VTX_Y; j++)
      for (int i = 0; i < VTX_X; i++) begin
        real du, dv, x, y;
        du = (i * cw - out_w / 2.0) * scale;
        dv = (j * ch - out_h / 2.0) * scale;
        x = cx + du * $cos(roll) - dv * $sin(roll) + wobble * $sin(0.7 * i + 1.3 * j);
        y = cy + du * $sin(roll) + dv * $cos(roll) + wobble * $cos(1.1 * i - 0.4 * j);
        grid.vx[j][i] = longint'($floor(x * 256.0 + 0.5));
        grid.vy[j][i] = longint'($floor(y * 256.0 + 0.5));
        grid.seen[j][i] = 1;
      end
    return grid;
  endfunction

  function automatic real lerp_grid(kv_mesh_grid grid, bit y_axis, int i, int j, real fx,
                                    real fy);
    real v00, v01, v10, v11;
    v00 = y_axis ? grid.vy[j][i] : grid.vx[j][i];
    v01 = y_axis ? grid.vy[j+1][i] : grid.vx[j+1][i];
    v10 = y_axis ? grid.vy[j][i+1] : grid.vx[j][i+1];
    v11 = y_axis ? grid.vy[j+1][i+1] : grid.vx[j+1][i+1];
    return (v00 * (1.0 - fy) + v01 * fy) * (1.0 - fx) + (v10 * (1.0 - fy) + v11 * fy) * fx;
  endfunction

  // Largest difference between the four vertices of a cell, on either axis.
  function automatic real spread(kv_mesh_grid grid, int i, int j);
    longint xlo, xhi, ylo, yhi;
    xlo = grid.vx[j][i];
    xhi = xlo;
    ylo = grid.vy[j][i];
    yhi = ylo;
    for (int a = 0; a < 2; a++)
      for (int b = 0; b < 2; b++) begin
        if (grid.vx[j+b][i+a] < xlo) xlo = grid.vx[j+b][i+a];
        if (grid.vx[j+b][i+a] > xhi) xhi = grid.vx[j+b][i+a];
        if (grid.vy[j+b][i+a] < ylo) ylo = grid.vy[j+b][i+a];
        if (grid.vy[j+b][i+a] > yhi) yhi = grid.vy[j+b][i+a];
      end
    return (xhi - xlo > yhi - ylo) ? real'(xhi - xlo) : real'(yhi - ylo);
  endfunction

  // PIXEL TEST
  // Checks the coordinate rule against real bilinear interpolation and dumps samples for SciPy.
  task automatic run_pixel();
    kv_pixel_model model;
    kv_frame_set frames;
    string frame_dir;
    string dump_name;
    int dump;
    int grids;
    int points;
    model = new();
    check_table(model);

    if (!$value$plusargs("frames=%s", frame_dir)) frame_dir = "build/frames/src_p010_testsrc2";
    if (!$value$plusargs("dump=%s", dump_name)) dump_name = "build/pixel_dump.txt";
    if (!$value$plusargs("grids=%d", grids)) grids = 6;
    if (!$value$plusargs("points=%d", points)) points = 4000;
    frames = new(frame_dir);
    check(frames.load(), {"frame set ", frame_dir, " loads"});
    if (frames.planes.size() == 0) finish();
    dump = $fopen(dump_name, "w");
    check(dump != 0, {"dump file ", dump_name, " opens"});
    if (dump == 0) finish();
    $fdisplay(dump, "frames %s", frame_dir);

    for (int g = 0; g < grids; g++) begin
      kv_frame_planes src;
      kv_mesh_grid grid;
      int out_w, out_h, cw, ch, buffer;
      int max_value;
      buffer = g % frames.planes.size();
      src = frames.planes[buffer];
      max_value = src.p010 ? 1023 : 255;
      out_w = 4 * $urandom_range(64, 128);
      out_h = 2 * $urandom_range(128, 256);
      cw = kv_pixel_model::cell_w(out_w);
      ch = kv_pixel_model::cell_h(out_h);
      grid = random_grid(out_w, out_h, frames.width, frames.height);

      for (int n = 0; n < points; n++) begin
        int u, v, m, l;
        longint xs, ys;
        real fx, fy, ex, ey, tolerance;
        u = $urandom_range(0, out_w - 1);
        v = $urandom_range(0, out_h - 1);
        kv_pixel_model::luma_coord(grid, out_w, out_h, u, v, xs, ys);
        fx = real'(u % cw) / cw;
        fy = real'(v % ch) / ch;
        ex = lerp_grid(grid, 0, u / cw, v / ch, fx, fy);
        ey = lerp_grid(grid, 1, u / cw, v / ch, fx, fy);
        tolerance = 1.0 + 2.0 * spread(grid, u / cw, v / ch) / 4096.0;
        check(magnitude(xs - ex) <= tolerance && magnitude(ys - ey) <= tolerance,
              $sformatf("luma coord (%0d,%0d) is (%0d,%0d), real (%.2f,%.2f)", u, v, xs, ys, ex,
                        ey));
        $fdisplay(dump, "L %0d %0d %0d %0d %0d", buffer, xs, ys,
                  model.sample(src.luma, xs, ys, 0, max_value),
                  model.sample(src.luma, xs, ys, 1, max_value));
        if (n % 4 == 0) begin
          m = $urandom_range(0, out_w / 2 - 1);
          l = $urandom_range(0, out_h / 2 - 1);
          kv_pixel_model::chroma_coord(grid, out_w, out_h, m, l, xs, ys);
          $fdisplay(dump, "B %0d %0d %0d %0d %0d", buffer, xs, ys,
                    model.sample(src.cb, xs, ys, 0, max_value),
                    model.sample(src.cb, xs, ys, 1, max_value));
          $fdisplay(dump, "R %0d %0d %0d %0d %0d", buffer, xs, ys,
                    model.sample(src.cr, xs, ys, 0, max_value),
                    model.sample(src.cr, xs, ys, 1, max_value));
        end
      end
    end
    $fclose(dump);
  endtask

  // ORIENTATION TEST
  // Integrates hand shake plus pans and dumps rates and orientations for scipy Rotation.
  task automatic run_orient();
    kv_orient_model model;
    string dump_name;
    int dump;
    int samples;
    int period;
    real amp[3], freq[3], phase[3];
    model = new();
    model.group_delay = 30;
    model.gap_limit = 190;
    model.tick_scale = 64'd281474977;
    for (int i = 0; i < 3; i++) model.bias[i] = 100 * (i + 1);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 9; k++) model.mount[s][k] = (k % 4 == 0) ? 65536 : 0;
    // Source 1 is mounted with a quarter turn about the optical axis.
    model.mount[1] = '{0, -65536, 0, 65536, 0, 0, 0, 0, 65536};
    if (!$value$plusargs("dump=%s", dump_name)) dump_name = "build/orient_dump.txt";
    if (!$value$plusargs("samples=%d", samples)) samples = 64000;
    period = 125;
    for (int i = 0; i < 3; i++) begin
      amp[i] = (0.2 + 0.1 * i) * PI / 180.0;
      freq[i] = 2.0 + 1.7 * i;
      phase[i] = 0.5 * i;
    end
    dump = $fopen(dump_name, "w");
    check(dump != 0, {"dump file ", dump_name, " opens"});
    if (dump == 0) finish();
    $fdisplay(dump, "tick %0d delay %0d", model.tick_scale, model.group_delay);
    for (int k = 0; k < samples; k++) begin
      int raw[3];
      longint accept;
      real t;
      t = k * period * 1.0e-6;
      for (int i = 0; i < 3; i++) begin
        real rate;
        rate = amp[i] * 2.0 * PI * freq[i] * $cos(2.0 * PI * freq[i] * t + phase[i]);
        if (t > 1.0 && t < 2.0) rate += (i == 1) ? 1.5 : 0.3;
        if (t > 4.0 && t < 4.5) rate -= (i == 2) ? 2.0 : 0.0;
        raw[i] = int'($floor(rate * 1048576.0 + 0.5)) + 100 * (i + 1);
      end
      accept = 1000000 + longint'(k) * period + (k % 3);
      model.add_sample(accept, raw, k & 16'hFFFF);
      $fdisplay(dump, "S %0d %0d %0d %0d", accept - model.group_delay, raw[0] - 100,
                raw[1] - 200, raw[2] - 300);
      if (k % 1000 == 999 || k == samples - 1)
        for (int s = 0; s < 2; s++) begin
          quat_r q;
          q = model.entry(s, k);
          $fdisplay(dump, "Q %0d %0d %.15e %.15e %.15e %.15e", k, s, q.w, q.x, q.y, q.z);
        end
    end
    check(model.gaps == 0, $sformatf("%0d gaps in a gapless stream", model.gaps));
    check(model.size() == samples, "every sample enters the history");
    check(kv_orient_model::oldest_index(511) == 0 && kv_orient_model::oldest_index(512) == 16 &&
          kv_orient_model::oldest_index(527) == 16 && kv_orient_model::oldest_index(528) == 32,
          "history retires whole segments");
    $fclose(dump);
  endtask

  // LENS TEST
  // Radial tables of the two sensors: the double-precision interpolation against the table at
  // its grid points, against the integer rule of the specification and against a zero table,
  // with positions and offsets dumped for SciPy.
  task automatic run_lens();
    string dump_name;
    int dump;
    int points;
    if (!$value$plusargs("dump=%s", dump_name)) dump_name = "build/lens_dump.txt";
    if (!$value$plusargs("points=%d", points)) points = 3000;
    dump = $fopen(dump_name, "w");
    check(dump != 0, {"dump file ", dump_name, " opens"});
    if (dump == 0) finish();

    for (int t = 0; t < 4; t++) begin
      kv_lens_table lens;
      lens_model_t model;
      longint scale_x, scale_y;
      real kx, ky, cx, cy, worst_integer, limit;
      int largest_step;
      lens = new();
      model = lens_preset(t);
      cx = (model.width - 1) / 2.0;
      cy = (model.height - 1) / 2.0;
      lens.radial_preset(t, model.width, model.height);
      scale_x = kv_lens_table::scale_for(32, model.width);
      scale_y = kv_lens_table::scale_for(16, model.height);
      kx = real'(scale_x) / 16777216.0;
      ky = real'(scale_y) / 16777216.0;
      $fdisplay(dump, "table %s %0d %0d %0d %0d %.17g %.17g %.17g %.17g %.17g", model.name,
                model.width, model.height, scale_x, scale_y, model.focal, cx, cy, model.k1, model.k2);
      for (int k = 0; k < LENS_WORDS; k++) $fdisplay(dump, "T %0d %0d %0d", k, lens.dx[k], lens.dy[k]);
      check(lens.row_pad() > 0 || model.k1 < 0.0, $sformatf("%s moves no row down", model.name));

      // At a grid point the offset is the entry.
      for (int b = 0; b < LENS_ROWS; b += 4)
        for (int a = 0; a < LENS_COLS; a += 8) begin
          real ox, oy;
          lens.offset_real(kx, ky, real'(a) / kx - 0.5, real'(b) / ky - 0.5, ox, oy);
          check(magnitude(ox - lens.dx[LENS_COLS*b+a] / 32.0) < 1.0e-9 &&
                magnitude(oy - lens.dy[LENS_COLS*b+a] / 32.0) < 1.0e-9,
                $sformatf("%s grid point (%0d, %0d) interpolates to (%.6f, %.6f)", model.name, a, b,
                          ox, oy));
        end

      // The integer rule stays within half an LSB of Q16.8 plus 2^-15 of the largest step.
      largest_step = 0;
      for (int w = 0; w < 4; w++) if (lens.stretch(w) > largest_step) largest_step = lens.stretch(w);
      limit = 1.0 / 512.0 + 2.0 * (largest_step / 32.0) / 65536.0 + 1.0 / 65536.0;
      worst_integer = 0.0;
      for (int n = 0; n < points; n++) begin
        longint xu, yu, ix, iy;
        real x, y, ox, oy, error;
        // Positions reach a tenth of the source past each edge, where the grid edge applies.
        xu = longint'($urandom_range(0, 12 * model.width * 256 / 10)) - model.width * 256 / 10;
        yu = longint'($urandom_range(0, 12 * model.height * 256 / 10)) - model.height * 256 / 10;
        x = real'(xu) / 256.0;
        y = real'(yu) / 256.0;
        lens.offset_real(kx, ky, x, y, ox, oy);
        lens.offset_raw(scale_x, scale_y, xu, yu, ix, iy);
        error = magnitude(ix / 256.0 - ox);
        if (magnitude(iy / 256.0 - oy) > error) error = magnitude(iy / 256.0 - oy);
        if (error > worst_integer) worst_integer = error;
        check(error <= limit, $sformatf("%s at (%0d, %0d): integer (%0d, %0d), double (%.5f, %.5f)",
                                        model.name, xu, yu, ix, iy, ox, oy));
        $fdisplay(dump, "P %.17g %.17g %.17g %.17g", x, y, ox, oy);
      end
      $display("%s: %s integer rule worst %.6f pixel, limit %.6f", test_name, model.name,
               worst_integer, limit);
    end
    $fclose(dump);

    // With the table disabled or all zero, every vertex is the vertex without it.
    begin
      mesh_cfg_t plain, zero, off;
      kv_lens_table empty, pincushion;
      int differ;
      plain.fx = 500.0;
      plain.fy = 500.0;
      plain.cx = 255.5;
      plain.cy = 191.5;
      plain.height = 384;
      plain.line_time = 64;
      plain.exposure = 2000;
      plain.sof_stamp = 1000000;
      plain.crop_x = 20 * 256;
      plain.crop_y = 16 * 256;
      plain.scale_x = 60000;
      plain.scale_y = 60000;
      plain.margin_y = 16;
      plain.out_w = 256;
      plain.out_h = 256;
      plain.lead = 640;
      empty = new();
      pincushion = new();
      pincushion.radial_preset(LENS_MAIN_PINCUSHION, 512, 384);
      zero = plain;
      zero.lens_en = 1;
      zero.lens_table = empty.enter();
      zero.lens_scale_x = kv_lens_table::scale_for(32, 512);
      zero.lens_scale_y = kv_lens_table::scale_for(16, 384);
      zero.lens_row_pad = 0;
      off = zero;
      off.lens_en = 0;
      off.lens_table = pincushion.enter();
      off.lens_row_pad = 7;
      differ = 0;
      for (int n = 0; n < 200; n++) begin
        quat_r q_v, q_m;
        longint xs[3], ys[3];
        real xr, yr;
        int i, j;
        q_v = normalize(quat(1.0, 0.01 * ($urandom_range(0, 200) - 100) / 100.0,
                             0.01 * ($urandom_range(0, 200) - 100) / 100.0,
                             0.02 * ($urandom_range(0, 200) - 100) / 100.0));
        q_m = normalize(quat(1.0, 0.01 * ($urandom_range(0, 200) - 100) / 100.0, 0.0, 0.0));
        i = $urandom_range(0, 32);
        j = $urandom_range(0, 16);
        kv_mesh_model::project(plain, q_v, q_m, i, j, xs[0], ys[0], xr, yr);
        kv_mesh_model::project(zero, q_v, q_m, i, j, xs[1], ys[1], xr, yr);
        kv_mesh_model::project(off, q_v, q_m, i, j, xs[2], ys[2], xr, yr);
        check(xs[0] == xs[1] && ys[0] == ys[1] && xs[0] == xs[2] && ys[0] == ys[2],
              $sformatf("vertex (%0d, %0d): plain (%0d, %0d), zero table (%0d, %0d), disabled (%0d, %0d)",
                        i, j, xs[0], ys[0], xs[1], ys[1], xs[2], ys[2]));
        check(kv_mesh_model::horizon(plain, j) == kv_mesh_model::horizon(off, j) &&
              kv_mesh_model::horizon(plain, j) == kv_mesh_model::horizon(zero, j),
              $sformatf("vertex row %0d horizon changes with the table off or zero", j));
      end

      // Enabled, the pad moves every horizon by whole rows, and the vertex moves by the offset.
      off.lens_en = 1;
      for (int j = 0; j <= 16; j++) begin
        longint row_plain, row_lens;
        row_plain = kv_mesh_model::nominal_row(plain, j);
        row_lens = kv_mesh_model::nominal_row(off, j);
        check(row_lens == ((row_plain + 7 > 383) ? 383 : row_plain + 7),
              $sformatf("vertex row %0d nominal row %0d with a pad of 7, %0d without", j, row_lens,
                        row_plain));
      end
      for (int n = 0; n < 200; n++) begin
        longint xs[2], ys[2];
        real xr, yr, ox, oy, xu, yu;
        bit behind;
        int i, j;
        i = $urandom_range(0, 32);
        j = $urandom_range(0, 16);
        kv_mesh_model::undistorted(plain, identity(), identity(), i, j, xu, yu, behind);
        kv_mesh_model::project(plain, identity(), identity(), i, j, xs[0], ys[0], xr, yr);
        kv_mesh_model::project(off, identity(), identity(), i, j, xs[1], ys[1], xr, yr);
        pincushion.offset_real(real'(off.lens_scale_x) / 16777216.0, real'(off.lens_scale_y) / 16777216.0,
                           xu, yu, ox, oy);
        if (xs[0] != xs[1] || ys[0] != ys[1]) differ++;
        check(!behind && magnitude(real'(xs[1]) / 256.0 - (xu + ox)) <= 1.0 / 512.0 &&
              magnitude(real'(ys[1]) / 256.0 - (yu + oy)) <= 1.0 / 512.0,
              $sformatf("vertex (%0d, %0d) with the table is (%0d, %0d), expected (%.4f, %.4f)", i, j,
                        xs[1], ys[1], xu + ox, yu + oy));
      end
      check(differ > 100, $sformatf("the table moved only %0d of 200 vertices", differ));
    end
  endtask

  // PROJECTION RANGE TEST
  // The vertex solve against the closed form of a pure yaw or pitch turn of the measured camera,
  // s.x / s.z = tan(alpha - theta) or s.y / s.z = tan(beta + phi), for directions up to and past
  // the marker threshold s.z = 1/16. The crop is that of the wide-angle top-level test, 200
  // pixels at a focal length of 26 pixels, 75 degrees off the axis at its edges.
  task automatic run_projection();
    mesh_cfg_t mesh;
    int wide, markers;
    mesh.fx = 26.0;
    mesh.fy = 26.0;
    mesh.cx = 255.5;
    mesh.cy = 127.5;
    mesh.height = 256;
    mesh.crop_x = 156 * 256;
    mesh.crop_y = 28 * 256;
    mesh.scale_x = 51200;
    mesh.scale_y = 51200;
    mesh.out_w = 256;
    mesh.out_h = 256;
    mesh.lens_en = 0;
    wide = 0;
    markers = 0;
    for (int axis = 0; axis < 2; axis++)
      for (int step = -125; step <= 125; step++) begin
        real angle;
        quat_r q_m;
        angle = 0.002 * step;
        q_m = (axis == 0) ? quat($cos(angle / 2.0), 0.0, $sin(angle / 2.0), 0.0) :
            quat($cos(angle / 2.0), $sin(angle / 2.0), 0.0, 0.0);
        for (int k = 0; k <= 32; k++) begin
          int i, j;
          real a, b, s_x, s_y, s_z, x_expected, y_expected;
          longint xs, ys;
          real xr, yr;
          i = (axis == 0) ? k : 16;
          j = (axis == 0) ? 8 : k / 2;
          a = (real'(mesh.crop_x) / 256.0 + 0.78125 * (real'(i * 8) + 0.5) - 0.5 - mesh.cx) / mesh.fx;
          b = (real'(mesh.crop_y) / 256.0 + 0.78125 * (real'(j * 16) + 0.5) - 0.5 - mesh.cy) / mesh.fy;
          if (axis == 0) begin
            s_x = $cos(angle) * a - $sin(angle);
            s_y = b;
            s_z = $sin(angle) * a + $cos(angle);
          end else begin
            s_x = a;
            s_y = $cos(angle) * b + $sin(angle);
            s_z = $cos(angle) - $sin(angle) * b;
          end
          kv_mesh_model::project(mesh, identity(), q_m, i, j, xs, ys, xr, yr);
          if (magnitude(s_z - 1.0 / 16.0) < 1.0e-9) continue;
          if (s_z < 1.0 / 16.0) begin
            markers++;
            check(xs == kv_mesh_model::COORD_MIN && ys == kv_mesh_model::COORD_MIN,
                  $sformatf("axis %0d turn %.3f vertex (%0d, %0d): s.z %.4f is not the marker", axis,
                            angle, i, j, s_z));
            continue;
          end
          x_expected = mesh.fx * s_x / s_z + mesh.cx;
          y_expected = mesh.fy * s_y / s_z + mesh.cy;
          if (magnitude(s_x / s_z) > 8.0 || magnitude(s_y / s_z) > 8.0) wide++;
          check(xs != kv_mesh_model::COORD_MIN && ys != kv_mesh_model::COORD_MIN &&
                magnitude(real'(xs) - x_expected * 256.0) <= 0.5 + 1.0e-6 &&
                magnitude(real'(ys) - y_expected * 256.0) <= 0.5 + 1.0e-6,
                $sformatf("axis %0d turn %.3f vertex (%0d, %0d): (%0d, %0d), closed form (%.3f, %.3f)",
                          axis, angle, i, j, xs, ys, x_expected * 256.0, y_expected * 256.0));
        end
      end
    $display("%s: %0d directions past s.x / s.z = 8 short of the marker, %0d past the marker",
             test_name, wide, markers);
    check(wide > 100 && markers > 10,
          $sformatf("%0d directions past 8 and %0d markers reached", wide, markers));
  endtask

  // MARGIN CLAMP TEST
  // The clamp of Orientation, Margin clamp, against the crop's corners projected directly by the
  // rotation of each correction. Without the table its tests are exact, so a correction that
  // passes keeps every corner inside the crop grown by the rooms, a clamped one stops inside,
  // and for a turn that moves the corners steadily outward one step of lambda more leaves. The filed cases of margin exhaustion (half fields of 30
  // and 34 degrees) are among them, and an alternative outcome exists at a test within the
  // tolerance.

  // Worst direct test of a correction's corners (and midpoints with the table), pixels: how far
  // a moved point, widened by the table's spread, lies outside the crop grown by the rooms. A
  // corner is tested on all four edges and a midpoint on its own. With the table the shift
  // sizes are the shifts themselves.
  function automatic real direct_test(quat_r e, smooth_cfg_t cfg, output bit behind);
    real x0, x1, y0, y1, worst, room_x, room_y;
    real px[8], py[8];
    bit [3:0] tests[8];
    int count;
    kv_smoother_model::test_points(cfg, px, py, tests, count, x0, x1, y0, y1);
    kv_smoother_model::rooms(cfg, room_x, room_y);
    behind = 0;
    worst = -1.0e30;
    for (int p = 0; p < count; p++) begin
      vec_r d, s;
      real dx, dy, spread_x, spread_y, value[4];
      d.x = (px[p] - cfg.cx) / cfg.fx;
      d.y = (py[p] - cfg.cy) / cfg.fy;
      d.z = 1.0;
      s = rotate(normalize(e), d);
      if (s.z <= 0.0) begin
        behind = 1;
        return 1.0e30;
      end
      dx = cfg.cx + cfg.fx * s.x / s.z - px[p];
      dy = cfg.cy + cfg.fy * s.y / s.z - py[p];
      spread_x = cfg.lens_kxx * magnitude(dx) + cfg.lens_kxy * magnitude(dy);
      spread_y = cfg.lens_kyy * magnitude(dy) + cfg.lens_kyx * magnitude(dx);
      // the moved point, widened by the spread, against the crop grown by the rooms
      value = '{(x0 - room_x) - (px[p] + dx - spread_x), (px[p] + dx + spread_x) - (x1 + room_x),
                (y0 - room_y) - (py[p] + dy - spread_y), (py[p] + dy + spread_y) - (y1 + room_y)};
      for (int t = 0; t < 4; t++) if (tests[p][t] && value[t] > worst) worst = value[t];
    end
    return worst;
  endfunction

  function automatic quat_r candidate(quat_r c, int k);
    real lambda;
    lambda = real'(k) / 4096.0;
    return quat(1.0 - lambda + lambda * c.w, lambda * c.x, lambda * c.y, lambda * c.z);
  endfunction

  // A crop of out_w x out_h at a scale, centred on a square source of the given size with the
  // principal point at its centre, and a focal length that gives a half field in degrees.
  function automatic smooth_cfg_t clamp_cfg(int size, int out, real scale, real half_field_deg,
                                            int margin);
    smooth_cfg_t cfg;
    cfg.out_w = out;
    cfg.out_h = out;
    cfg.scale_x = scale;
    cfg.scale_y = scale;
    cfg.fx = (real'(out) * scale - scale) / 2.0 / $tan(half_field_deg * 3.14159265358979 / 180.0);
    cfg.fy = cfg.fx;
    cfg.margin_x = margin;
    cfg.margin_y = margin;
    cfg.eis_en = 1;
    cfg.crop_known = 1;
    cfg.cx = (size - 1) / 2.0;
    cfg.cy = (size - 1) / 2.0;
    cfg.crop_x = $floor((real'(size) - real'(out) * scale) / 2.0 * 256.0) / 256.0;
    cfg.crop_y = cfg.crop_x;
    return cfg;
  endfunction

  // Turn about the axis (x, y, z) by an angle, as the correction c of a clamp.
  function automatic quat_r turn(real angle, real x, real y, real z);
    real len;
    len = $sqrt(x * x + y * y + z * z);
    return quat($cos(angle / 2.0), $sin(angle / 2.0) * x / len, $sin(angle / 2.0) * y / len,
                $sin(angle / 2.0) * z / len);
  endfunction

  // The clamp of one correction: outcomes, then the direct test of the result and of the next
  // step. Returns the real-arithmetic k, or -1 where the correction passes.
  function automatic int clamp_case(string name, quat_r c, smooth_cfg_t cfg, bit exact);
    int outcomes[$];
    bit near, behind;
    real value, next;
    kv_smoother_model::clamp_outcomes(c, cfg, outcomes, near);
    check(outcomes.size() >= 1, $sformatf("%s: no outcome", name));
    if (outcomes.size() == 0) return -1;
    if (outcomes[0] < 0) begin
      value = direct_test(c, cfg, behind);
      check(!behind && value <= 1.0e-9, $sformatf("%s passes with a corner %.6f pixel out", name, value));
      return -1;
    end
    value = direct_test(candidate(c, outcomes[0]), cfg, behind);
    check(!behind && value <= 1.0e-9,
          $sformatf("%s clamped at k %0d with a corner %.6f pixel out", name, outcomes[0], value));
    if (exact && outcomes[0] < 4095) begin
      next = direct_test(candidate(c, outcomes[0] + 1), cfg, behind);
      check(behind || next > -1.0e-9,
            $sformatf("%s clamped at k %0d, and k + 1 passes as well (%.6f)", name, outcomes[0], next));
    end
    return outcomes[0];
  endfunction

  task automatic run_clamp();
    smooth_cfg_t cfg;
    int k, clamped, passed_cases, alternatives;

    // Filed cases: a yaw pan on a 312x312 source at a half field of 30 degrees and margin 27,
    // and yaw with pitch on a 322x322 source at 34 degrees and margin 32. The clamped crop
    // stays half a pixel inside the source.
    for (int filed = 0; filed < 2; filed++) begin
      quat_r c;
      real worst_x, worst_y;
      int size;
      size = filed ? 322 : 312;
      cfg = clamp_cfg(size, 256, 1.0, filed ? 34.0 : 30.0, filed ? 32 : 27);
      c = filed ? turn(0.3606, 0.2, 0.3, 0.0) : turn(0.22, 0.0, 1.0, 0.0);
      k = clamp_case(filed ? "filed wide case" : "filed yaw case", c, cfg, 1);
      check(k >= 0, $sformatf("filed case %0d not clamped", filed));
      worst_x = 0.0;
      worst_y = 0.0;
      for (int corner = 0; corner < 4; corner++) begin
        vec_r d, s;
        real px, py, xs, ys;
        px = cfg.crop_x + ((corner % 2) ? 255.5 : 0.5) - 0.5;
        py = cfg.crop_y + ((corner / 2) ? 255.5 : 0.5) - 0.5;
        d.x = (px - cfg.cx) / cfg.fx;
        d.y = (py - cfg.cy) / cfg.fy;
        d.z = 1.0;
        s = rotate(normalize(candidate(c, k)), d);
        xs = cfg.cx + cfg.fx * s.x / s.z;
        ys = cfg.cy + cfg.fy * s.y / s.z;
        check(xs >= 0.0 && xs <= size - 1.0 && ys >= 0.0 && ys <= size - 1.0,
              $sformatf("filed case %0d corner %0d at (%.3f, %.3f) of %0dx%0d", filed, corner, xs, ys,
                        size, size));
        $display("%s: filed case %0d clamped at k %0d, corner %0d at (%.3f, %.3f)", test_name, filed,
                 k, corner, xs, ys);
      end
    end

    // The filed range: margins of 26 to 40 and half fields of 28 to 34 degrees, on a source that
    // the crop and its margins just fill, with pans of 0.2 to 0.32 rad.
    for (int margin = 26; margin <= 40; margin += 7)
      for (int half = 28; half <= 34; half += 2)
        for (int pan = 0; pan < 3; pan++) begin
          quat_r c;
          cfg = clamp_cfg(256 + 2 * margin + 2, 256, 1.0, real'(half), margin);
          c = (pan == 0) ? turn(0.2, 0.0, 1.0, 0.0) : (pan == 1) ? turn(0.32, 0.0, -1.0, 0.0) :
              turn(0.32, 0.6, 0.8, 0.0);
          k = clamp_case($sformatf("margin %0d half field %0d pan %0d", margin, half, pan), c, cfg, 1);
          check(k >= 0, $sformatf("margin %0d half field %0d pan %0d not clamped", margin, half, pan));
        end

    // A roll of 3 rad turns a crop 10 pixels off the principal point nearly onto itself, but
    // carries each corner 20 pixels past the far edges, more than the room of 5.
    cfg = clamp_cfg(320, 256, 1.0, 30.0, 5);
    cfg.cx += 10.0;
    cfg.cy += 10.0;
    k = clamp_case("roll of 3 rad off the principal point", turn(3.0, 0.0, 0.0, 1.0), cfg, 0);
    check(k >= 0, "a roll of 3 rad off the principal point is not clamped");

    // Random crops, focal lengths and turns, without and with stretch values.
    clamped = 0;
    passed_cases = 0;
    for (int n = 0; n < 600; n++) begin
      quat_r c;
      real scale, half;
      int size, out, margin;
      out = 256 + 4 * $urandom_range(0, 64);
      scale = 0.5 + $urandom_range(0, 1000) / 1000.0;
      margin = $urandom_range(0, 60);
      size = int'($ceil(real'(out) * scale)) + 2 * margin + 2 * $urandom_range(1, 20);
      half = 10.0 + $urandom_range(0, 600) / 10.0;
      cfg = clamp_cfg(size, out, scale, half, margin);
      // an off-centre crop on half the cases
      if (n % 2) begin
        cfg.crop_x += $urandom_range(0, 8) - 4.0;
        cfg.cy += $urandom_range(0, 16) / 4.0 - 2.0;
      end
      if (n % 3 == 0) begin
        cfg.lens_en = 1;
        cfg.lens_kxx = $urandom_range(0, 200) / 1000.0;
        cfg.lens_kxy = $urandom_range(0, 100) / 1000.0;
        cfg.lens_kyx = $urandom_range(0, 100) / 1000.0;
        cfg.lens_kyy = $urandom_range(0, 200) / 1000.0;
        cfg.lens_extent_x = $urandom_range(0, 40) / 4.0;
        cfg.lens_extent_y = $urandom_range(0, 40) / 4.0;
      end
      // a tenth of them with turns of up to a radian, which can carry a corner across the crop
      c = turn($urandom_range(0, (n % 10 == 9) ? 1000 : 150) / 1000.0,
               $urandom_range(0, 2000) / 1000.0 - 1.0, $urandom_range(0, 2000) / 1000.0 - 1.0,
               ($urandom_range(0, 2000) / 1000.0 - 1.0) * 0.3);
      k = clamp_case($sformatf("random case %0d", n), c, cfg, !cfg.lens_en && n % 10 != 9);
      if (k >= 0) clamped++;
      else passed_cases++;

      // The quadratic form of the unit and the direct projection agree at lambda = 1 without
      // the table, to rounding.
      if (!cfg.lens_en) begin
        bit behind_q, behind_d;
        real value_q, value_d, sz;
        vec_r s;
        value_q = kv_smoother_model::candidate_test(c, 1.0, cfg, behind_q);
        value_d = direct_test(c, cfg, behind_d);
        check(behind_q == behind_d && (behind_q || value_q <= 0.0 == value_d <= 0.0),
              $sformatf("random case %0d: the clamp's test %.6f and the direct test %.6f differ",
                        n, value_q, value_d));
      end
    end
    $display("%s: %0d random corrections passed, %0d clamped", test_name, passed_cases, clamped);
    check(clamped > 100 && passed_cases > 100,
          $sformatf("%0d random corrections passed and %0d clamped", passed_cases, clamped));

    // A correction whose worst corner lies on the room's edge is taken both ways.
    cfg = clamp_cfg(312, 256, 1.0, 30.0, 27);
    begin
      real low, high, middle, value;
      bit behind, near;
      int outcomes[$];
      low = 0.0;
      high = 0.3;
      repeat (60) begin
        middle = (low + high) / 2.0;
        value = kv_smoother_model::candidate_test(turn(middle, 0.0, -1.0, 0.0), 1.0, cfg, behind);
        if (value <= 0.0) low = middle;
        else high = middle;
      end
      kv_smoother_model::clamp_outcomes(turn(low, 0.0, -1.0, 0.0), cfg, outcomes, near);
      alternatives = outcomes.size();
      check(near && outcomes.size() >= 2 && outcomes[0] == -1 && outcomes[1] >= 4000,
            $sformatf("a correction on the edge of the room: near %0d, %0d outcomes, first %0d",
                      near, outcomes.size(), outcomes[0]));
      $display("%s: a turn of %.6f rad puts a corner on the room's edge, %0d outcomes", test_name,
               low, alternatives);
    end

    // With no room, a correction far inside the tolerance (a filter that nearly reaches q_m)
    // clamps to q_m in real arithmetic, and passing unclamped is the next outcome.
    cfg = clamp_cfg(312, 256, 1.0, 30.0, 0);
    begin
      bit near;
      int outcomes[$];
      kv_smoother_model::clamp_outcomes(turn(1.0e-7, 0.3, -0.4, 0.5), cfg, outcomes, near);
      check(near && outcomes.size() >= 2 && outcomes[0] == 0 && outcomes[1] == -1,
            $sformatf("a tiny correction with no room: near %0d, %0d outcomes, first %0d %0d", near,
                      outcomes.size(), outcomes[0], (outcomes.size() > 1) ? outcomes[1] : 99));
    end
  endtask

  // LATE LATCH TEST
  // Extrapolation on the hand-shake and pan traces of the testbench's gyro model, the rules at the
  // edges of a span, the late-latch horizons, the per-row camera and the smoother with the
  // budget, and a fast tilt of a re-read frame against the margin. The answers and the gyro
  // samples are dumped for SciPy.
  localparam longint LL_SPAN_LIMIT = 20000;  // ticks of 1 us, the tests' 20 ms
  localparam int LL_BIAS[3] = '{310, -120, 55};

  function automatic kv_orient_model ll_model();
    kv_orient_model model;
    model = new();
    model.group_delay = 30;
    model.gap_limit = 190;
    model.tick_scale = 64'd281474977;
    for (int i = 0; i < 3; i++) model.bias[i] = LL_BIAS[i];
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 9; k++) model.mount[s][k] = (k % 4 == 0) ? 65536 : 0;
    return model;
  endfunction

  // The samples the testbench's gyro model sends, each accepted a cycle after it is due.
  function automatic kv_orient_model ll_history(kv_bfm_pkg::kv_imu_gen gen, int samples, int dump,
                                                string trace);
    kv_orient_model model;
    model = ll_model();
    for (int k = 0; k < samples; k++) begin
      int raw[3];
      longint accept;
      real t;
      if (gen.missing(k)) continue;
      t = real'(k * gen.period) * gen.tick_seconds;
      for (int i = 0; i < 3; i++)
        raw[i] = int'(longint'($floor(gen.rate(i, t) * 1048576.0 + 0.5)) + LL_BIAS[i]);
      accept = gen.due_at(k) + 1;
      model.add_sample(accept, raw, k & 16'hFFFF);
      if (dump != 0)
        $fdisplay(dump, "S %s %0d %0d %0d %0d", trace, accept - model.group_delay,
                  raw[0] - LL_BIAS[0], raw[1] - LL_BIAS[1], raw[2] - LL_BIAS[2]);
    end
    return model;
  endfunction

  function automatic kv_bfm_pkg::kv_imu_gen ll_gen(bit pan);
    kv_bfm_pkg::kv_imu_gen gen;
    gen = new(null, null);
    gen.origin = 1000200;
    gen.hand_shake(0.4);
    // Pan at 86 degrees per second with some roll, and a gap of four samples inside it.
    if (pan) begin
      gen.add_pan(0.10, 0.45, 0.0, 1.5, 0.3);
      gen.add_gap(2400, 4);
    end
    return gen;
  endfunction

  task automatic ll_trace(string trace, bit pan, int dump, int points);
    kv_bfm_pkg::kv_imu_gen gen;
    kv_orient_model model;
    int samples, last;
    longint spans[3] = '{2000, 4000, 8000};
    samples = 4800;
    gen = ll_gen(pan);
    model = ll_history(gen, samples, dump, trace);
    last = model.size() - 1;
    check(model.size() > samples - 8, $sformatf("%s trace holds %0d entries", trace, model.size()));
    foreach (spans[k]) begin
      real worst, sum2;
      int count;
      worst = 0.0;
      sum2 = 0.0;
      count = 0;
      for (int n = 0; n < points; n++) begin
        longint h, t;
        int newest, later;
        quat_r q, q_late, truth, q_e, q_e1;
        bit b, a, x, lim;
        int e;
        real angle;
        h = model.stamp[$urandom_range(600, last - 100)] + $urandom_range(0, 124);
        t = h + spans[k];
        if (t > model.stamp[last]) continue;
        // The least view that holds an entry stamped after the horizon.
        newest = model.index_at(h) + 1;
        q = model.query_ll(0, t, h, newest, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
        check(x && !lim && !b && !a,
              $sformatf("%s answer at %0d from %0d: extrapolated %0d limited %0d flags %0d %0d",
                        trace, t, h, x, lim, b, a));
        // The answer does not depend on the entries that arrived after the interval.
        later = (newest + 40 > last) ? last : newest + 40;
        q_late = model.query_ll(0, t, h, later, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
        check(component_error(q, q_late) == 0.0,
              $sformatf("%s answer at %0d from %0d changes with a later view by %.3e", trace, t, h,
                        component_error(q, q_late)));
        // The history as it stands once the samples up to t have arrived.
        truth = model.query(0, t, t, model.index_at(t) + 1 > last ? last : model.index_at(t) + 1, b, a);
        angle = angle_deg(q, truth);
        if (angle > worst) worst = angle;
        sum2 += angle * angle;
        count++;
        e = model.interval_at(h, kv_orient_model::oldest_index(newest), newest);
        q_e = model.entry(0, e);
        q_e1 = model.entry(0, e + 1);
        $fdisplay(dump, "X %s %0d %0d %0d %0d %0d %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e",
                  trace, spans[k], h, t, model.stamp[e], model.stamp[e+1], q_e.w, q_e.x, q_e.y, q_e.z,
                  q_e1.w, q_e1.x, q_e1.y, q_e1.z, q.w, q.x, q.y, q.z);
      end
      check(count > points / 2, $sformatf("%s span %0d: %0d answers", trace, spans[k], count));
      $display("%s: %s span %0d ticks, predicted against integrated orientation: worst %.5f, rms %.5f degree over %0d answers",
               test_name, trace, spans[k], worst, $sqrt(sum2 / (count > 0 ? count : 1)), count);
    end
  endtask

  // Rules at the edges of a span, on the pan trace.
  task automatic ll_edges();
    kv_bfm_pkg::kv_imu_gen gen;
    kv_orient_model model;
    int last, e, newest;
    longint h;
    quat_r q, q_ref, q_h;
    bit b, a, x, lim, b2, a2;
    gen = ll_gen(1);
    model = ll_history(gen, 4800, 0, "pan");
    last = model.size() - 1;
    e = 1500;
    h = model.stamp[e] + 60;
    newest = e + 1;
    q_h = model.query(0, h, h, newest, b, a);

    // t = h is not extrapolated
    q = model.query_ll(0, h, h, newest, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
    check(!x && !lim && component_error(q, q_h) == 0.0, "a time on the horizon is not extrapolated");

    // a span limit of zero holds the horizon's answer, with span_limited
    q = model.query_ll(0, h + 500, h, newest, 1, 0, 0, b, a, x, lim);
    check(x && lim && component_error(q, q_h) < 1.0e-15,
          $sformatf("span limit 0: extrapolated %0d limited %0d, %.3e from the horizon", x, lim,
                    component_error(q, q_h)));

    // exactly at the limit, and past it
    q_ref = model.query_ll(0, h + LL_SPAN_LIMIT, h, newest, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
    check(x && !lim, "a span exactly at the limit is not limited");
    q = model.query_ll(0, h + LL_SPAN_LIMIT + 777, h, newest, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
    check(x && lim && component_error(q, q_ref) == 0.0, "a span past the limit is held at it");
    check(angle_deg(q_ref, q_h) > 0.5, $sformatf("20 ms of the pan turn %.4f degree",
                                                 angle_deg(q_ref, q_h)));

    // A horizon on a stamp takes the interval that starts there, whatever the view.
    h = model.stamp[e];
    q = model.query_ll(0, h + 4000, h, e + 1, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
    q_ref = model.query_ll(0, h + 4000, h, e + 30, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
    check(x && component_error(q, q_ref) == 0.0, "a horizon on a stamp depends on the view");
    q_ref = model.query_ll(0, h + 4001, h + 1, e + 1, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
    check(angle_deg(q, q_ref) < 1.0e-3,
          $sformatf("a horizon on a stamp is %.2e degree from one a tick later", angle_deg(q, q_ref)));

    // A request that gave up takes Queries at min(t, h): the newest entry, after_newest.
    h = model.stamp[e] + 60;
    q = model.query_ll(0, h + 4000, h, e, 1, 1, LL_SPAN_LIMIT, b, a, x, lim);
    check(!x && !lim && a && !b && component_error(q, normalize(model.entry(0, e))) == 0.0,
          $sformatf("give-up answer: extrapolated %0d after_newest %0d", x, a));

    // no extrapolate flag, and a horizon before the oldest entry
    q = model.query_ll(0, h + 4000, h, newest, 0, 0, LL_SPAN_LIMIT, b, a, x, lim);
    q_ref = model.query(0, h + 4000, h, newest, b2, a2);
    check(!x && component_error(q, q_ref) == 0.0 && b == b2 && a == a2,
          "a request without extrapolate is a plain query");
    q = model.query_ll(0, model.stamp[0] + 4000, model.stamp[0], last, 1, 0, LL_SPAN_LIMIT, b, a,
                       x, lim);
    check(!x && b && component_error(q, normalize(model.entry(0, kv_orient_model::oldest_index(last)))) == 0.0,
          "a horizon before the oldest entry takes the oldest entry");

    // The interval of the gap takes the rate of the sample after it.
    begin
      int g;
      g = 0;
      for (int k = 1; k <= last; k++) if (model.stamp[k] - model.stamp[k-1] > 400) g = k;
      check(g > 0, "the pan trace has its gap");
      h = model.stamp[g-1] + 200;
      q = model.query_ll(0, h + 2000, h, g, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
      q_h = model.query(0, h, h, g, b, a);
      q_ref = mul(conj(model.entry(0, g - 1)), model.entry(0, g));
      begin
        real k_span;
        k_span = 2000.0 / real'(model.stamp[g] - model.stamp[g-1]);
        q_ref = normalize(mul(q_h, quat(1.0, q_ref.x * k_span, q_ref.y * k_span, q_ref.z * k_span)));
      end
      check(x && component_error(q, q_ref) < 1.0e-15, "a horizon in a gap takes the rate across it");
    end
  endtask

  // A turn of 8 rad/s over 20 ms reaches the integrator's clamp of 2^-4 rad of half angle.
  task automatic ll_clamp();
    kv_bfm_pkg::kv_imu_gen gen;
    kv_orient_model model;
    quat_r q, q_h;
    longint h;
    bit b, a, x, lim;
    real expected;
    gen = new(null, null);
    gen.origin = 1000200;
    gen.add_pan(0.0, 1.0, 8.0, 0.0, 0.0);
    model = ll_history(gen, 400, 0, "spin");
    h = model.stamp[200] + 10;
    q_h = model.query(0, h, h, 201, b, a);
    q = model.query_ll(0, h + 20000, h, 201, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
    expected = 2.0 * $atan(0.0625) * 180.0 / PI;
    check(x && model.step_clamped(0, h + 20000, h, 201, LL_SPAN_LIMIT) &&
          magnitude(angle_deg(q_h, q) - expected) < 1.0e-6,
          $sformatf("clamped step turns %.6f degree, expected %.6f", angle_deg(q_h, q), expected));
    check(!model.step_clamped(0, h + 2000, h, 201, LL_SPAN_LIMIT), "2 ms at 8 rad/s is clamped");
  endtask

  function automatic mesh_cfg_t ll_mesh_cfg();
    mesh_cfg_t cfg;
    cfg.fx = 500.0;
    cfg.fy = 500.0;
    cfg.cx = 255.5;
    cfg.cy = 191.5;
    cfg.height = 384;
    cfg.line_time = 128;
    cfg.exposure = 2000;
    cfg.sof_stamp = 1000000;
    cfg.crop_x = 20 * 256;
    cfg.crop_y = 16 * 256;
    cfg.scale_x = 60000;
    cfg.scale_y = 60000;
    cfg.margin_y = 16;
    cfg.out_w = 256;
    cfg.out_h = 256;
    cfg.lead = 1280;
    cfg.ll_en = 1;
    cfg.event_stamp = 1002000;
    cfg.ll_step = 1600;
    cfg.ll_span = LL_SPAN_LIMIT;
    return cfg;
  endfunction

  // Horizons of the late-latch rows.
  task automatic ll_horizons();
    mesh_cfg_t cfg, off;
    longint h0, h16;
    cfg = ll_mesh_cfg();
    h0 = kv_mesh_model::horizon(cfg, 0);
    h16 = kv_mesh_model::horizon(cfg, 16);
    // The latch term binds at row 0 by 100 ticks, and H at row 16.
    cfg.ll_lead = 4000;
    cfg.ll_step = 3000;
    cfg.ll_offset = h0 - 100 + 4000 - cfg.event_stamp;
    check(kv_mesh_model::scan_time(cfg, 0) == h0 + 3900 &&
          kv_mesh_model::scan_time(cfg, 16) == h0 + 3900 + 16 * 3000,
          "scan-out times of rows 0 and 16");
    check(kv_mesh_model::row_horizon(cfg, 0) == h0 - 100,
          $sformatf("row 0 horizon %0d, expected %0d", kv_mesh_model::row_horizon(cfg, 0), h0 - 100));
    check(h16 < h0 + 3900 + 16 * 3000 - 4000 && kv_mesh_model::row_horizon(cfg, 16) == h16,
          $sformatf("row 16 horizon %0d, H(16) %0d", kv_mesh_model::row_horizon(cfg, 16), h16));
    for (int j = 0; j <= 16; j++)
      check(unsigned'(kv_mesh_model::row_horizon(cfg, j)) <= unsigned'(kv_mesh_model::horizon(cfg, j)),
            $sformatf("row %0d horizon later than H", j));
    // A negative latch lead puts the latch term past the scan-out.
    cfg.ll_lead = -5000;
    cfg.ll_offset = 0;
    check(kv_mesh_model::row_horizon(cfg, 0) == h0, "negative latch lead, row 0 keeps H(0)");
    cfg.event_stamp = h0 - 5000 - 300;
    check(kv_mesh_model::row_horizon(cfg, 0) == h0 - 300, "negative latch lead binding at row 0");
    // A latch term whose subtraction borrows is zero, so it binds.
    cfg.event_stamp = 10;
    cfg.ll_lead = 20;
    check(kv_mesh_model::row_horizon(cfg, 0) == 0, "a borrowed latch term is zero and binds");
    // Both terms just below 2^64.
    cfg.sof_stamp = -64'sd50000;
    h0 = kv_mesh_model::horizon(cfg, 0);
    cfg.event_stamp = -64'sd40000;
    check(h0 < 0 && kv_mesh_model::row_horizon(cfg, 0) == h0,
          $sformatf("wrapped frame: H(0) %0d, horizon %0d", h0, kv_mesh_model::row_horizon(cfg, 0)));
    cfg.event_stamp = h0 - 30;
    check(kv_mesh_model::row_horizon(cfg, 0) == h0 - 50,
          $sformatf("wrapped frame, latch binding: horizon %0d, expected %0d",
                    kv_mesh_model::row_horizon(cfg, 0), h0 - 50));
    // A re-read frame takes the scan-out term even where H(j) is earlier.
    cfg = ll_mesh_cfg();
    cfg.ll_lead = 4000;
    cfg.ll_offset = 900000;
    cfg.ll_reread = 1;
    for (int j = 0; j <= 16; j++)
      check(kv_mesh_model::row_horizon(cfg, j) == cfg.event_stamp + 900000 + j * cfg.ll_step - 4000 &&
            kv_mesh_model::row_horizon(cfg, j) > kv_mesh_model::horizon(cfg, j),
            $sformatf("re-read row %0d horizon %0d", j, kv_mesh_model::row_horizon(cfg, j)));
    // Off, every horizon is H(j) whatever the other fields hold.
    off = ll_mesh_cfg();
    off.ll_en = 0;
    off.ll_lead = 400000;
    for (int j = 0; j <= 16; j++)
      check(kv_mesh_model::row_horizon(off, j) == kv_mesh_model::horizon(off, j),
            $sformatf("late latch off changes the horizon of row %0d", j));
    check(!kv_mesh_model::row_queries(off, 0) && kv_mesh_model::row_queries(cfg, 0) == 1,
          "a late-latch row with stabilization off has queries");
  endtask

  // The row camera: the turn from row 0 on top of the camera of row 0, held to the budget.
  task automatic ll_row_camera();
    for (int n = 0; n < 200; n++) begin
      quat_r q_virtual, q_scan, q_sj, q_vj, r;
      bit clamped, near;
      real b;
      q_virtual = normalize(quat(1.0, 0.02 * (int'($urandom_range(0, 200)) - 100) / 100.0,
                                 0.02 * (int'($urandom_range(0, 200)) - 100) / 100.0,
                                 0.01 * (int'($urandom_range(0, 200)) - 100) / 100.0));
      q_scan = normalize(quat(1.0, 0.05 * (int'($urandom_range(0, 200)) - 100) / 100.0,
                              0.05 * (int'($urandom_range(0, 200)) - 100) / 100.0, 0.0));
      q_sj = normalize(mul(q_scan, quat(1.0, 0.01 * (int'($urandom_range(0, 200)) - 100) / 100.0,
                                        0.01 * (int'($urandom_range(0, 200)) - 100) / 100.0,
                                        0.004 * (int'($urandom_range(0, 200)) - 100) / 100.0)));
      // A budget of 2^-4 rad holds no turn of these.
      q_vj = kv_mesh_model::row_camera(q_virtual, q_scan, q_sj, 65535, clamped, near);
      check(!clamped && magnitude(angle_deg(q_virtual, q_vj) - angle_deg(q_scan, q_sj)) < 1.0e-9,
            $sformatf("row camera turns %.6f degree from row 0, the prediction %.6f",
                      angle_deg(q_virtual, q_vj), angle_deg(q_scan, q_sj)));
      // A budget of 2^-9 rad holds most of them.
      q_vj = kv_mesh_model::row_camera(q_virtual, q_scan, q_sj, 2048, clamped, near);
      r = mul(conj(q_virtual), q_vj);
      if (r.w < 0.0) r = negate(r);
      b = 2048.0 / 1048576.0;
      // The normalization after the clamp lengthens the clamped turn by a factor of
      // 1 / |r'|, at most 64/63 with the floor on r.w.
      check(magnitude(r.x) <= b * 64.0 / 63.0 && magnitude(r.y) <= b * 64.0 / 63.0 &&
            magnitude(r.z) <= b * 64.0 / 63.0,
            $sformatf("row turn (%.6f %.6f %.6f) past the budget %.6f", r.x, r.y, r.z, b));
      r = mul(conj(q_scan), q_sj);
      check(clamped == (magnitude(r.x) > b || magnitude(r.y) > b || magnitude(r.z) > b),
            "budget clamp flag");
    end
  endtask

  function automatic smooth_cfg_t ll_smooth_cfg(bit eis_en, longint budget);
    smooth_cfg_t cfg;
    cfg.fx = 500.0;
    cfg.fy = 500.0;
    cfg.out_w = 256;
    cfg.out_h = 256;
    cfg.scale_x = 1.35;
    cfg.scale_y = 1.35;
    cfg.margin_x = 25.0;
    cfg.margin_y = 19.0;
    cfg.eis_en = eis_en;
    cfg.ll_en = 1;
    for (int k = 0; k < 8; k++) cfg.coef[k] = 1.0;
    if (!eis_en) kv_smoother_model::budget_terms(budget, cfg, cfg.ll_bx, cfg.ll_by);
    return cfg;
  endfunction

  // Smoother with late latch: filter on q_p, clamp against q_m with the budget terms.
  task automatic ll_smoother();
    kv_smoother_model smoother;
    smooth_cfg_t cfg;
    quat_r q_m, q_p, q_v, q_ref;
    bit clamped, valid, near_index, near_clamp, ref_valid;
    real m, turn_x, turn_y;
    smoother = new();
    cfg = ll_smooth_cfg(0, 4096);
    // Orientation, Late latch: the crop grown by its margins reaches 1.35 * 128 + 25 and
    // 1.35 * 128 + 19 pixels from the principal point.
    begin
      real a, bb, sx, sy;
      a = (1.35 * 128.0 + 25.0) / 500.0;
      bb = (1.35 * 128.0 + 19.0) / 500.0;
      sx = 500.0 * (1.0 + a * a + bb * bb / 2.0);
      sy = 500.0 * (1.0 + bb * bb + a * a / 2.0);
      turn_x = 113.0 / 32.0 * sx;
      turn_y = 113.0 / 32.0 * sy;
    end
    check(magnitude(cfg.ll_bx - 4096.0 / 1048576.0 * turn_x) < 1.0e-9 &&
          magnitude(cfg.ll_by - 4096.0 / 1048576.0 * turn_y) < 1.0e-9,
          $sformatf("bx %.6f by %.6f", cfg.ll_bx, cfg.ll_by));
    q_m = normalize(quat(1.0, 0.001, 0.002, 0.0));
    // A small turn to the scan-out is the virtual camera.
    q_p = normalize(mul(q_m, quat(1.0, 0.002, 0.0, 0.0)));
    q_v = smoother.step_ll(0, q_m, q_p, cfg, 0, 0, clamped, valid, near_index, near_clamp, q_ref,
                           ref_valid);
    check(!clamped && valid && component_error(q_v, q_p) == 0.0,
          "stabilization off: the virtual camera is the prediction");
    // A large one is clamped, so that a corner takes the room left by the budget to within one
    // step of the clamp factor (under 0.01 pixel here).
    q_p = normalize(mul(q_m, quat(1.0, 0.03, 0.0, 0.0)));
    q_v = smoother.step_ll(0, q_m, q_p, cfg, 0, 0, clamped, valid, near_index, near_clamp, q_ref,
                           ref_valid);
    begin
      bit behind;
      m = kv_smoother_model::clamp_test(q_m, q_v, cfg, behind);
      check(clamped && !behind && m <= 0.0 && m > -0.01,
            $sformatf("stabilization off: clamped %0d, worst test %.6f pixel", clamped, m));
    end
    // A budget past what the margins hold is lowered to b_fit, set by the vertical margin here,
    // and the clamp is then left less than one budget step of room.
    begin
      longint high, low, fit;
      fit = longint'($floor(19.0 * 1048576.0 / turn_y));
      kv_smoother_model::row_budget(25000, ll_smooth_cfg(0, 0), high, low);
      check(high == fit && low == fit - 2,
            $sformatf("row budget %0d to %0d, b_fit %0d", low, high, fit));
    end
    cfg = ll_smooth_cfg(0, 25000);
    q_p = normalize(mul(q_m, quat(1.0, 0.0001, 0.0, 0.0)));
    q_v = smoother.step_ll(0, q_m, q_p, cfg, 0, 0, clamped, valid, near_index, near_clamp, q_ref,
                           ref_valid);
    check(clamped && component_error(q_v, q_m) < 5.0e-6,
          "a budget lowered to b_fit leaves the correction no more than a budget step");
    // Stabilization on: the filter follows q_p, and with a coefficient of one it reaches it.
    cfg = ll_smooth_cfg(1, 4096);
    check(cfg.ll_bx == 0.0 && cfg.ll_by == 0.0, "stabilization on keeps no budget");
    smoother.accept(1, q_m, identity(), 0);
    q_p = normalize(mul(q_m, quat(1.0, 0.004, 0.0, 0.001)));
    q_v = smoother.step_ll(1, q_m, q_p, cfg, 0, 0, clamped, valid, near_index, near_clamp, q_ref,
                           ref_valid);
    check(!clamped && component_error(q_v, q_p) < 1.0e-12, "stabilization on: the filter follows q_p");
    // A q_v stored without late latch does not enter a late-latch frame: with a coefficient of
    // zero the filter would hold it, but the frame starts afresh at q_p.
    for (int k = 0; k < 8; k++) cfg.coef[k] = 0.0;
    smoother.accept(1, normalize(mul(q_m, quat(1.0, 0.0, 0.003, 0.0))), identity(), 0, 0);
    q_v = smoother.step_ll(1, q_m, q_p, cfg, 0, 0, clamped, valid, near_index, near_clamp, q_ref,
                           ref_valid);
    check(!clamped && component_error(q_v, q_p) < 1.0e-12, "a q_v of the other ll_en is used");
    smoother.accept(1, q_v, identity(), 0, 1);
    q_v = smoother.step_ll(1, q_m, q_p, cfg, 0, 0, clamped, valid, near_index, near_clamp, q_ref,
                           ref_valid);
    check(!clamped && component_error(q_v, smoother.qv[1]) < 1.0e-12,
          "a q_v of the same ll_en is not held");
    // Late latch off ignores q_p and a late-latch q_v.
    cfg.ll_en = 0;
    q_v = smoother.step_ll(1, q_m, q_p, cfg, 0, 0, clamped, valid, near_index, near_clamp, q_ref,
                           ref_valid);
    check(!clamped && component_error(q_v, q_m) < 1.0e-12, "late latch off: the filter follows q_m");
  endtask

  // A fast tilt (120 degrees per second) seen by a re-read frame, with its scan-out 60 ms after
  // the row-0 exposure. The smoother clamps against the exposure and each row turns within the
  // budget, so no vertex of the crop may leave the source. The programmed margins keep a quarter
  // of the room in reserve for the growth of the shift toward the edges.
  task automatic ll_tilt(bit eis_en, bit rs_en);
    kv_bfm_pkg::kv_imu_gen gen;
    kv_orient_model model;
    kv_smoother_model smoother;
    mesh_cfg_t mesh;
    smooth_cfg_t cfg;
    quat_r q_m, q_p, q_v, q_ref;
    bit clamped, valid, near_index, near_clamp, ref_valid;
    longint time_stamp, t_scan0, horizon;
    int newest, outside;
    real worst;
    gen = new(null, null);
    gen.origin = 1000200;
    gen.hand_shake(0.4);
    gen.add_pan(0.0, 0.5, 2.094, 0.0, 0.0);
    model = ll_history(gen, 2400, 0, "tilt");
    smoother = new();
    mesh = ll_mesh_cfg();
    mesh.eis_en = eis_en;
    mesh.sof_stamp = 1060000;
    mesh.crop_x = 21299;  // scale 1.35, centred on a 512x384 source
    mesh.crop_y = 4915;
    mesh.scale_x = 88474;
    mesh.scale_y = 88474;
    mesh.margin_y = 19;
    mesh.ll_reread = 1;
    mesh.event_stamp = mesh.sof_stamp + 2000 + 40000;
    mesh.ll_offset = 25600;
    mesh.ll_lead = 8000;
    mesh.ll_budget = 2048;
    cfg = ll_smooth_cfg(eis_en, mesh.ll_budget);
    cfg.margin_x = 62.0;
    cfg.margin_y = 14.0;
    cfg.crop_known = 1;
    cfg.crop_x = real'(mesh.crop_x) / 256.0;
    cfg.crop_y = real'(mesh.crop_y) / 256.0;
    cfg.cx = mesh.cx;
    cfg.cy = mesh.cy;
    if (!eis_en) kv_smoother_model::budget_terms(mesh.ll_budget, cfg, cfg.ll_bx, cfg.ll_by);
    time_stamp = mesh.sof_stamp + 1000;
    t_scan0 = mesh.event_stamp + mesh.ll_offset;
    horizon = t_scan0 - mesh.ll_lead;
    newest = model.index_at(horizon) + 1;
    begin
      bit b, a, x, lim;
      q_m = model.query_ll(0, time_stamp, horizon, newest, 0, 0, LL_SPAN_LIMIT, b, a, x, lim);
      q_p = model.query_ll(0, t_scan0, horizon, newest, 1, 0, LL_SPAN_LIMIT, b, a, x, lim);
    end
    q_v = smoother.step_ll(0, q_m, q_p, cfg, 0, 0, clamped, valid, near_index, near_clamp, q_ref,
                           ref_valid);
    check(clamped, $sformatf("tilt eis %0d: %.3f degree from exposure to scan-out is not clamped",
                             eis_en, angle_deg(q_m, q_p)));
    outside = 0;
    worst = 0.0;
    for (int j = 0; j <= 16; j++) begin
      quat_r q_vj, q_sj;
      bit b, a, x, lim, row_clamped, near;
      longint h;
      int row_newest;
      h = kv_mesh_model::row_horizon(mesh, j);
      row_newest = model.index_at(h) + 1;
      q_vj = q_v;
      if (!eis_en) begin
        q_sj = model.query_ll(0, kv_mesh_model::scan_time(mesh, j), h, row_newest, 1, 0,
                              LL_SPAN_LIMIT, b, a, x, lim);
        q_vj = kv_mesh_model::row_camera(q_v, q_p, q_sj, mesh.ll_budget, row_clamped, near);
      end
      for (int i = 0; i <= 32; i++) begin
        longint xs, ys;
        real beyond;
        kv_mesh_model::solve_vertex(mesh, rs_en, model, 0, row_newest, q_vj, q_m, i, j, xs, ys);
        beyond = 0.0;
        if (-128 - xs > beyond * 256.0) beyond = (-128 - xs) / 256.0;
        if (xs - (512 * 256 - 128) > beyond * 256.0) beyond = (xs - (512 * 256 - 128)) / 256.0;
        if (-128 - ys > beyond * 256.0) beyond = (-128 - ys) / 256.0;
        if (ys - (384 * 256 - 128) > beyond * 256.0) beyond = (ys - (384 * 256 - 128)) / 256.0;
        if (beyond > 0.0) outside++;
        if (beyond > worst) worst = beyond;
      end
    end
    $display("%s: tilt eis %0d rs %0d: %.3f degree exposure to scan-out, %0d of 561 vertices outside the source, worst %.2f pixel",
             test_name, eis_en, rs_en, angle_deg(q_m, q_p), outside, worst);
    // The clamp measures the correction at row 0 only, so the motion over the rolling-shutter
    // readout takes the crop outside in a fast tilt (doc/known_issues.rst). Only the frame
    // without the solve is held to the source.
    if (!rs_en)
      check(outside == 0, $sformatf("tilt eis %0d: %0d vertices outside the source, worst %.2f pixel",
                                    eis_en, outside, worst));
  endtask

  task automatic run_ll();
    string dump_name;
    int dump;
    int points;
    if (!$value$plusargs("dump=%s", dump_name)) dump_name = "build/extrap_dump.txt";
    if (!$value$plusargs("points=%d", points)) points = 300;
    dump = $fopen(dump_name, "w");
    check(dump != 0, {"dump file ", dump_name, " opens"});
    if (dump == 0) finish();
    $fdisplay(dump, "tick 281474977 delay 30 limit %0d", LL_SPAN_LIMIT);
    ll_trace("shake", 0, dump, points);
    ll_trace("pan", 1, dump, points);
    $fclose(dump);
    ll_edges();
    ll_clamp();
    ll_horizons();
    ll_row_camera();
    ll_smoother();
    for (int eis = 0; eis < 2; eis++)
      for (int rs = 0; rs < 2; rs++) ll_tilt(eis, rs);
  endtask

  // ROW LIMIT TEST
  localparam int RL_PERIOD = 150;
  localparam int RL_LINE_TIME = 20;
  localparam int RL_EXPOSURE = 400;
  localparam int RL_PAN_BEFORE = 20000;
  localparam int RL_PAN_AFTER = 8760;
  localparam int RL_OUT = 256;

  function automatic mesh_cfg_t rl_plain_cfg(longint width, longint height, longint out_w,
                                             longint out_h);
    mesh_cfg_t cfg;
    cfg.width = width;
    cfg.height = height;
    cfg.out_w = out_w;
    cfg.out_h = out_h;
    return cfg;
  endfunction

  // The rule on hand-made rows, with the expected values worked out by hand.
  task automatic rl_rule();
    mesh_cfg_t cfg;
    longint xs[33], ys[33], bx[33], by[33], wx, wy, low[2], high[2];
    row_limit_t limit;

    // out 256x258: cells 8x17, I = 32, ax = 7 and ay = 2
    cfg = rl_plain_cfg(100, 50, 256, 258);
    kv_mesh_model::last_weights(cfg, wx, wy);
    check(kv_mesh_model::reciprocal(8) == 131072 && kv_mesh_model::reciprocal(17) == 61681 &&
              kv_mesh_model::last_read_column(cfg) == 32 && wx == 3584 && wy == 482,
          $sformatf("out 256x258: RY %0d, I %0d, wx %0d, wy %0d", kv_mesh_model::reciprocal(17),
                    kv_mesh_model::last_read_column(cfg), wx, wy));

    // Row 3 with column 32 past the right edge (25480 > 25472) but its line inside: the last
    // point is (512 * 24690 + 3584 * 25480) / 4096 = 25381.25, so nothing moves.
    for (int i = 0; i <= 32; i++) begin
      xs[i] = 790 * i + 200;
      ys[i] = 5000 + i;
      bx[i] = 0;
      by[i] = 0;
    end
    kv_mesh_model::limit_row(cfg, 3, xs, ys, bx, by, limit);
    check(!limit.moved && xs[32] == 25480 && ys[7] == 5007 &&
              limit.high[0] == (64'sd2538125 <<< 24) / 100,
          $sformatf("overhanging vertex with its line inside: moved %0d, x(32) %0d, high %0d",
                    limit.moved, xs[32], limit.high[0]));

    // 100 more on x takes the last point to 25481.25, past the pixel bound 25472.5 by 8.75
    // and a unit of 2^-32, so c = -9.
    for (int i = 0; i <= 32; i++) xs[i] = 790 * i + 300;
    kv_mesh_model::limit_row(cfg, 3, xs, ys, bx, by, limit);
    check(limit.moved && limit.offset[0] == -9 && !limit.clamp[0] && limit.offset[1] == 0 &&
              xs[0] == 291 && xs[32] == 25571 && ys[0] == 5000,
          $sformatf("line past the right edge: offset %0d clamp %0d, x(0) %0d, y(0) %0d",
                    limit.offset[0], limit.clamp[0], xs[0], ys[0]));
    check(kv_mesh_model::line_inside(cfg, 3, xs, ys, bx, by, low, high),
          "the moved row's line lies inside");

    // Past the top edge at the last point, (512 * -100 + 3584 * -150) / 4096 = -143.75, below
    // the pixel bound -128.5 by 15.25, so c = 16 and column 32 stays past the edge.
    for (int i = 0; i <= 32; i++) begin
      xs[i] = 700 * i;
      ys[i] = 0;
    end
    ys[31] = -100;
    ys[32] = -150;
    kv_mesh_model::limit_row(cfg, 3, xs, ys, bx, by, limit);
    check(limit.offset[0] == 0 && limit.offset[1] == 16 && ys[0] == 16 && ys[32] == -134 &&
              xs[5] == 3500,
          $sformatf("line past the top edge: offsets %0d %0d, y(0) %0d, y(32) %0d",
                    limit.offset[0], limit.offset[1], ys[0], ys[32]));

    // A line wider than the source on x is clamped per coordinate, y keeps its offset rule.
    for (int i = 0; i <= 32; i++) begin
      xs[i] = 1000 * i - 500;
      ys[i] = 12800 + i;
    end
    kv_mesh_model::limit_row(cfg, 5, xs, ys, bx, by, limit);
    check(limit.clamp[0] && !limit.clamp[1] && xs[0] == -128 && xs[1] == 500 &&
              xs[30] == 25472 && xs[32] == 25472 && limit.offset[1] < 0 &&
              ys[32] == 12800 + 32 + limit.offset[1],
          $sformatf("wide line: clamp %0d %0d, x %0d %0d %0d, y offset %0d", limit.clamp[0],
                    limit.clamp[1], xs[0], xs[1], xs[30], limit.offset[1]));
    check(kv_mesh_model::line_inside(cfg, 5, xs, ys, bx, by, low, high),
          "the clamped row's line lies inside");

    // Row 16 between row 15 at y = 12500 and itself at 14000 on a 50-row source:
    // q = 4096 * 12500 + 482 * 1500 = 51923000, so M - hi = 4096 * 18488 - 2^23 + 1 =
    // 67338241 and c = -ceil(67338241 / (4096 * 482)) = -35. The vertices move by 35, the line
    // by 35 * 482 / 4096.
    for (int i = 0; i <= 32; i++) begin
      bx[i] = 700 * i;
      by[i] = 12500;
      xs[i] = 700 * i;
      ys[i] = 14000;
    end
    kv_mesh_model::limit_row(cfg, 16, xs, ys, bx, by, limit);
    check(limit.weight == 482 && limit.offset[1] == -35 && !limit.clamp[1] && ys[4] == 13965 &&
              limit.offset[0] == 0 && xs[4] == 2800,
          $sformatf("row 16: w %0d, offset %0d, y(4) %0d", limit.weight, limit.offset[1], ys[4]));
    check(kv_mesh_model::line_inside(cfg, 16, xs, ys, bx, by, low, high),
          "row 16 moved back lies inside along its line");

    // The same with row 15 on the bottom edge and row 16 at 12720: M - hi = 4096 * 482 * 48 -
    // 2^23 + 1, so c = -ceil(43.75) = -44.
    for (int i = 0; i <= 32; i++) begin
      by[i] = 12672;
      ys[i] = 12720;
    end
    kv_mesh_model::limit_row(cfg, 16, xs, ys, bx, by, limit);
    check(limit.offset[1] == -44 && ys[0] == 12676,
          $sformatf("row 16 over row 15 on the edge: offset %0d, y(0) %0d", limit.offset[1], ys[0]));

    // A row of markers is moved like any other value, onto the top-left pixel bound.
    for (int i = 0; i <= 32; i++) begin
      xs[i] = kv_mesh_model::COORD_MIN;
      ys[i] = kv_mesh_model::COORD_MIN;
    end
    kv_mesh_model::limit_row(cfg, 2, xs, ys, bx, by, limit);
    check(xs[0] == -128 && ys[0] == -128 && !limit.clamp[0] &&
              limit.offset[0] == 8388608 - 128,
          $sformatf("marker row: offset %0d, vertex (%0d, %0d)", limit.offset[0], xs[0], ys[0]));

    // One marker in a read column: the offset would take the other columns out of the format,
    // so both coordinates are clamped and the marker is stored as (-0.5, -0.5).
    for (int i = 0; i <= 32; i++) begin
      xs[i] = 700 * i;
      ys[i] = 5000;
    end
    xs[5] = kv_mesh_model::COORD_MIN;
    ys[5] = kv_mesh_model::COORD_MIN;
    kv_mesh_model::limit_row(cfg, 4, xs, ys, bx, by, limit);
    check(limit.clamp[0] && limit.clamp[1] && xs[5] == -128 && ys[5] == -128 && xs[4] == 2800 &&
              ys[4] == 5000 && xs[32] == 22400,
          $sformatf("marker in column 5: clamp %0d %0d, vertex (%0d, %0d)", limit.clamp[0],
                    limit.clamp[1], xs[5], ys[5]));

    // Row 16 with a saturated read column (8192-pixel source, out 364x258: cells 12x17, I = 31,
    // wx 1024). Row 15 holds x(30) = 1500 and x(31) = -4400 pixels, its line ending at 25.0.
    // Row 16 has x(30) = -11179 and x(31) saturated, which puts its last point at -0.565, so
    // c = ceil(271550464 / 1974272) = 138, and x(31) + 138 leaves the format: x is clamped.
    cfg = rl_plain_cfg(8192, 50, 364, 258);
    for (int i = 0; i <= 32; i++) begin
      bx[i] = 3072 * i;
      by[i] = 1000;
      xs[i] = 3072 * i;
      ys[i] = 1000;
    end
    bx[30] = 384000;
    bx[31] = -1126400;
    xs[30] = -2861824;
    xs[31] = kv_mesh_model::COORD_MAX;
    check(kv_mesh_model::line_inside(cfg, 15, bx, by, bx, by, low, high),
          "row 15 of the saturation case lies inside along its line");
    kv_mesh_model::limit_row(cfg, 16, xs, ys, bx, by, limit);
    check(limit.clamp[0] && limit.offset[0] == 138 && !limit.clamp[1] && xs[30] == -128 &&
              xs[31] == 8192 * 256 - 128 && xs[3] == 9216 &&
              limit.low[0] == -2427422720,
          $sformatf("saturated column: clamp %0d, offset %0d, low %0d, x(30) %0d, x(31) %0d",
                    limit.clamp[0], limit.offset[0], limit.low[0], xs[30], xs[31]));
    check(kv_mesh_model::line_inside(cfg, 16, xs, ys, bx, by, low, high),
          "row 16 clamped after a saturated column lies inside along its line");

    // Every legal output height keeps ay at 2 or more and wy at 482 or more, and every legal
    // width reads columns 29 to 32 with ax in the last cell.
    begin
      int bad_h, bad_w;
      longint least_wy;
      bad_h = 0;
      bad_w = 0;
      least_wy = 4096;
      for (int h = 256; h <= 4096; h += 2) begin
        cfg = rl_plain_cfg(100, 50, 256, h);
        kv_mesh_model::last_weights(cfg, wx, wy);
        if (h - 1 - 15 * kv_mesh_model::cell_h(cfg) < 2 || wy < 482) bad_h++;
        if (wy < least_wy) least_wy = wy;
      end
      for (int w = 256; w <= 4096; w += 4) begin
        int last;
        cfg = rl_plain_cfg(100, 50, w, 256);
        last = kv_mesh_model::last_read_column(cfg);
        if (last < 29 || last > 32 || w - 1 < (last - 1) * kv_mesh_model::cell_w(cfg) ||
            w - 1 >= last * kv_mesh_model::cell_w(cfg))
          bad_w++;
      end
      check(bad_h == 0 && bad_w == 0 && least_wy == 482,
            $sformatf("legal outputs: %0d heights and %0d widths off, least wy %0d", bad_h, bad_w,
                      least_wy));
    end

    // out_w 292 has cells of 10, I = 30 and ax = 1, so wx = 410; column 30 is past the
    // last pixel and columns 31 and 32 are not in the line.
    cfg = rl_plain_cfg(298, 272, 292, 256);
    kv_mesh_model::last_weights(cfg, wx, wy);
    check(kv_mesh_model::last_read_column(cfg) == 30 && wx == 410 && wy == 3840,
          $sformatf("out 292x256: I %0d, wx %0d, wy %0d", kv_mesh_model::last_read_column(cfg), wx,
                    wy));
    for (int i = 0; i <= 32; i++) begin
      xs[i] = 2560 * i + 300;
      ys[i] = 300;
    end
    xs[31] = 1000000;
    xs[32] = 1000000;
    kv_mesh_model::limit_row(cfg, 0, xs, ys, bx, by, limit);
    check(!limit.moved && xs[30] == 77100 && xs[31] == 1000000,
          $sformatf("out_w 292: columns past I ignored, moved %0d", limit.moved));
  endtask

  // Zero-rate or panning gyro history with the settings of the top-level geometry tests.
  function automatic kv_orient_model rl_history(kv_bfm_pkg::kv_imu_gen gen, longint last);
    kv_orient_model model;
    int samples;
    model = new();
    model.group_delay = 100;
    model.gap_limit = 190;
    model.tick_scale = 64'd281474977;
    for (int i = 0; i < 3; i++) model.bias[i] = 0;
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 9; k++) model.mount[s][k] = (k % 4 == 0) ? 65536 : 0;
    samples = int'((last - gen.origin) / gen.period);
    for (int k = 0; k < samples; k++) begin
      int raw[3];
      real t;
      t = real'(k * gen.period) * gen.tick_seconds;
      for (int i = 0; i < 3; i++) raw[i] = int'(longint'($floor(gen.rate(i, t) * 1048576.0 + 0.5)));
      model.add_sample(gen.due_at(k) + 1, raw, k & 16'hFFFF);
    end
    return model;
  endfunction

  // A still camera: every row, rs_en set, is its crop points, as with rs_en clear.
  task automatic rl_still(string name, longint width, longint height, longint out_w,
                          longint out_h, longint crop_x, longint crop_y, longint margin_y);
    kv_bfm_pkg::kv_imu_gen gen;
    kv_orient_model model;
    mesh_cfg_t mesh;
    longint bx[33], by[33];
    int moved, off_crop, off_plain;
    gen = new(null, null);
    gen.origin = 1000200;
    gen.period = 160;
    mesh.fx = 300.0;
    mesh.fy = 300.0;
    mesh.cx = real'(width - 1) / 2.0;
    mesh.cy = real'(height - 1) / 2.0;
    mesh.width = width;
    mesh.height = height;
    mesh.line_time = 8;
    mesh.exposure = 2000;
    mesh.sof_stamp = 1001000;
    mesh.crop_x = crop_x;
    mesh.crop_y = crop_y;
    mesh.scale_x = 65536;
    mesh.scale_y = 65536;
    mesh.margin_y = margin_y;
    mesh.out_w = out_w;
    mesh.out_h = out_h;
    mesh.lead = 0;
    mesh.lens_en = 0;
    model = rl_history(gen, mesh.sof_stamp + 20000);
    moved = 0;
    off_crop = 0;
    off_plain = 0;
    for (int i = 0; i <= 32; i++) begin
      bx[i] = 0;
      by[i] = 0;
    end
    for (int j = 0; j <= 16; j++) begin
      longint xs[33], ys[33];
      row_limit_t limit;
      int newest;
      quat_r q;
      bit early, late;
      newest = model.index_at(kv_mesh_model::horizon(mesh, j)) + 1;
      q = model.query(0, mesh.sof_stamp, mesh.sof_stamp, newest, early, late);
      kv_mesh_model::solve_row(mesh, 1, model, 0, newest, q, q, j, bx, by, xs, ys, limit);
      if (limit.moved) moved++;
      for (int i = 0; i <= 32; i++) begin
        longint x0, y0, xc, yc;
        real xr, yr;
        kv_mesh_model::project(mesh, q, q, i, j, x0, y0, xr, yr);
        // crop point of output (i cell_w, j cell_h) at scale 1
        xc = crop_x + 256 * (i * kv_mesh_model::cell_w(mesh));
        yc = crop_y + 256 * (j * kv_mesh_model::cell_h(mesh));
        if (xs[i] != xc || ys[i] != yc) begin
          if (off_crop == 0)
            $display("%s: %s vertex (%0d, %0d) at (%0d, %0d), crop point (%0d, %0d)", test_name,
                     name, i, j, xs[i], ys[i], xc, yc);
          off_crop++;
        end
        if (xs[i] != x0 || ys[i] != y0) off_plain++;
      end
      bx = xs;
      by = ys;
    end
    $display("%s: %s still: %0d rows moved, %0d vertices off the crop points, %0d off rs_en clear",
             test_name, name, moved, off_crop, off_plain);
    check(moved == 0 && off_crop == 0 && off_plain == 0,
          $sformatf("%s still camera: %0d rows moved, %0d vertices off the crop, %0d off rs_en clear",
                    name, moved, off_crop, off_plain));
  endtask

  // One frame read out during a fast turn about one axis (0 pitch, 1 yaw, 2 roll), after a still
  // frame whose correction the smoother takes up. Every stored row must lie inside along its
  // line, a row must move only when its line leaves, an unmoved row is estimate 2 exactly, and a
  // moved row keeps its shape on an axis that is not clamped.
  task automatic rl_case(int margin, real half_field_deg, int axis, real rate, output int moved,
                         output int outside_free, output int clamped_rows);
    kv_bfm_pkg::kv_imu_gen gen;
    kv_orient_model model;
    kv_smoother_model smoother;
    smooth_cfg_t cfg;
    mesh_cfg_t mesh;
    quat_r q_m[2], q_v[2];
    bit clamped[2], valid, near_index, near_clamp, ref_valid;
    quat_r q_ref;
    longint sof[2];
    string name;
    int size;
    name = $sformatf("margin %0d half field %.0f axis %0d rate %.1f", margin, half_field_deg, axis,
                     rate);
    size = RL_OUT + 2 * margin + 2;
    sof[0] = 1006000 - RL_EXPOSURE;
    sof[1] = sof[0] + longint'(size) * RL_LINE_TIME + RL_PAN_BEFORE;
    gen = new(null, null);
    gen.origin = 1000200;
    gen.period = RL_PERIOD;
    gen.add_pan(real'(sof[0] + RL_EXPOSURE + size * RL_LINE_TIME - gen.origin) * 1.0e-6,
                real'(sof[1] + RL_EXPOSURE + RL_PAN_AFTER - gen.origin) * 1.0e-6,
                (axis == 0) ? rate : 0.0, (axis == 1) ? rate : 0.0, (axis == 2) ? rate : 0.0);
    model = rl_history(gen, sof[1] + 20000);

    cfg = clamp_cfg(size, RL_OUT, 1.0, half_field_deg, margin);
    cfg.coef = '{default: 1.0 / 256.0};
    cfg.horizon_lock = 0;
    smoother = new();
    for (int f = 0; f < 2; f++) begin
      longint t;
      int newest;
      bit early, late;
      t = sof[f] + RL_EXPOSURE / 2;
      newest = model.index_at(t) + 1;
      q_m[f] = model.query(0, t, t, newest, early, late);
      q_v[f] = smoother.step(0, q_m[f], cfg, 0, 0, clamped[f], valid, near_index, near_clamp,
                             q_ref, ref_valid);
      smoother.accept(0, q_v[f], q_ref, ref_valid);
    end
    if (axis != 2)
      check(!clamped[0] && clamped[1],
            $sformatf("%s: frames clamped %0d %0d", name, clamped[0], clamped[1]));

    mesh.fx = cfg.fx;
    mesh.fy = cfg.fy;
    mesh.cx = cfg.cx;
    mesh.cy = cfg.cy;
    mesh.width = size;
    mesh.height = size;
    mesh.line_time = RL_LINE_TIME;
    mesh.exposure = RL_EXPOSURE;
    mesh.crop_x = longint'(cfg.crop_x * 256.0);
    mesh.crop_y = longint'(cfg.crop_y * 256.0);
    mesh.scale_x = 65536;
    mesh.scale_y = 65536;
    mesh.margin_y = margin;
    mesh.out_w = RL_OUT;
    mesh.out_h = RL_OUT;
    mesh.lead = 0;
    mesh.lens_en = 0;
    moved = 0;
    outside_free = 0;
    clamped_rows = 0;
    for (int f = 0; f < 2; f++) begin
      longint bx[33], by[33];
      mesh.sof_stamp = sof[f];
      for (int i = 0; i <= 32; i++) begin
        bx[i] = 0;
        by[i] = 0;
      end
      for (int j = 0; j <= 16; j++) begin
        longint xs[33], ys[33], xf[33], yf[33], low[2], high[2];
        row_limit_t limit, free;
        bit leaves, same, shape;
        int newest;
        newest = model.index_at(kv_mesh_model::horizon(mesh, j)) + 1;
        kv_mesh_model::solve_row(mesh, 1, model, 0, newest, q_v[f], q_m[f], j, bx, by, xs, ys,
                                 limit);
        kv_mesh_model::solve_row(mesh, 1, model, 0, newest, q_v[f], q_m[f], j, bx, by, xf, yf,
                                 free, 0, 0);
        leaves = !kv_mesh_model::line_inside(mesh, j, xf, yf, bx, by, low, high);
        check(kv_mesh_model::line_inside(mesh, j, xs, ys, bx, by, low, high),
              $sformatf("%s frame %0d row %0d: line points (%0d..%0d, %0d..%0d) outside the source",
                        name, f, j, low[0] >>> 24, high[0] >>> 24, low[1] >>> 24, high[1] >>> 24));
        check(limit.moved == leaves,
              $sformatf("%s frame %0d row %0d: moved %0d, estimate 2 leaves %0d", name, f, j,
                        limit.moved, leaves));
        same = 1;
        shape = 1;
        for (int i = 0; i <= 32; i++) begin
          if (xs[i] != xf[i] || ys[i] != yf[i]) same = 0;
          if (!limit.clamp[0] && xs[i] - xf[i] != limit.offset[0]) shape = 0;
          if (!limit.clamp[1] && ys[i] - yf[i] != limit.offset[1]) shape = 0;
        end
        check(limit.moved || same,
              $sformatf("%s frame %0d row %0d: unmoved row differs from estimate 2", name, f, j));
        check(shape, $sformatf("%s frame %0d row %0d: moved row not shifted as a whole", name, f, j));
        if (f == 0)
          check(!limit.moved, $sformatf("%s: still frame row %0d moved", name, j));
        if (f == 1 && leaves) outside_free++;
        if (f == 1 && limit.moved) moved++;
        if (limit.clamp[0] || limit.clamp[1]) clamped_rows++;
        bx = xs;
        by = ys;
      end
    end
  endtask

  task automatic run_row_limit();
    int cases, reached[3], moved_total[3];
    rl_rule();
    rl_still("limit_still_rows", 270, 260, 256, 258, 7 * 256, 256, 0);
    rl_still("limit_still_cols", 298, 272, 292, 256, 3 * 256, 256, 0);
    cases = 0;
    foreach (reached[a]) begin
      reached[a] = 0;
      moved_total[a] = 0;
    end
    for (int axis = 0; axis < 3; axis++)
      for (int margin = 25; margin <= 40; margin += 5)
        for (int half = 28; half <= 36; half += 4)
          for (int k = 0; k < 4; k++) begin
            real rate;
            int moved, outside_free, clamped_rows;
            rate = (k < 2) ? -15.0 + 3.0 * k : 12.0 + 3.0 * (k - 2);
            if (axis == 2) rate = rate * 4.0;
            rl_case(margin, real'(half), axis, rate, moved, outside_free, clamped_rows);
            $display("%s: axis %0d margin %0d half field %0d rate %6.1f: %2d rows leave at estimate 2, %2d moved, %0d clamped",
                     test_name, axis, margin, half, rate, outside_free, moved, clamped_rows);
            cases++;
            if (moved > 0) reached[axis]++;
            moved_total[axis] += moved;
          end
    $display("%s: %0d cases, cases with moved rows by axis %0d %0d %0d", test_name, cases,
             reached[0], reached[1], reached[2]);
    check(reached[0] > 0 && reached[1] > 0 && reached[2] > 0,
          $sformatf("the sweep moves rows about every axis: %0d %0d %0d cases", reached[0],
                    reached[1], reached[2]));
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    case (test_name)
      "model_pixel": run_pixel();
      "model_orient": run_orient();
      "model_lens": run_lens();
      "model_ll": run_ll();
      "model_projection": run_projection();
      "model_clamp": run_clamp();
      "model_row_limit": run_row_limit();
      default: check(0, {"unknown test ", test_name});
    endcase
    finish();
  end

endmodule
