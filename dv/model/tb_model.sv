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

  initial begin
    void'($value$plusargs("test=%s", test_name));
    case (test_name)
      "model_pixel": run_pixel();
      "model_orient": run_orient();
      "model_lens": run_lens();
      default: check(0, {"unknown test ", test_name});
    endcase
    finish();
  end

endmodule
