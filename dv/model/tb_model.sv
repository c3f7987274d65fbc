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

  initial begin
    void'($value$plusargs("test=%s", test_name));
    case (test_name)
      "model_pixel": run_pixel();
      "model_orient": run_orient();
      default: check(0, {"unknown test ", test_name});
    endcase
    finish();
  end

endmodule
