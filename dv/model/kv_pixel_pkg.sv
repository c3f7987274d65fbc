// Bit-exact pixel model: coordinate interpolation, phases and separable filters.
package kv_pixel_pkg;

  localparam int VTX_X = 33;
  localparam int VTX_Y = 17;
  localparam int WEIGHT_ONE = 4096;

  // SAMPLE PLANE
  class kv_plane;
    int width;
    int height;
    int sample[];

    function new(int width, int height);
      this.width = width;
      this.height = height;
      sample = new[width * height];
    endfunction

    // Taps outside the plane take the nearest edge sample.
    function int at(int x, int y);
      if (x < 0) x = 0;
      if (x > width - 1) x = width - 1;
      if (y < 0) y = 0;
      if (y > height - 1) y = height - 1;
      return sample[y * width + x];
    endfunction
  endclass

  // SOURCE FRAME
  // Luma plane and the two chroma planes of one frame buffer.
  class kv_frame_planes;
    kv_plane luma;
    kv_plane cb;
    kv_plane cr;
    bit      p010;
  endclass

  // VERTEX GRID
  class kv_mesh_grid;
    longint vx[VTX_Y][VTX_X];
    longint vy[VTX_Y][VTX_X];
    bit     seen[VTX_Y][VTX_X];

    function void clear();
      foreach (seen[j, i]) begin
        seen[j][i] = 0;
        vx[j][i] = 0;
        vy[j][i] = 0;
      end
    endfunction

    function bit complete();
      foreach (seen[j, i]) if (!seen[j][i]) return 0;
      return 1;
    endfunction
  endclass

  // PIXEL MODEL
  class kv_pixel_model;
    int coef[64][4];  // Catmull-Rom, each phase sums to 256
    longint last_sum;  // exact s of the last sample, 16 fraction bits

    function new();
      build_table();
    endfunction

    static function int round_away(real x);
      if (x >= 0.0) return int'($floor(x + 0.5));
      return -int'($floor(-x + 0.5));
    endfunction

    function void build_table();
      for (int ph = 0; ph < 64; ph++) begin
        real t;
        real c[4];
        int  anchor;
        int  sum;
        t = ph / 64.0;
        c[0] = (-t * t * t + 2.0 * t * t - t) / 2.0;
        c[1] = (3.0 * t * t * t - 5.0 * t * t + 2.0) / 2.0;
        c[2] = (-3.0 * t * t * t + 4.0 * t * t + t) / 2.0;
        c[3] = (t * t * t - t * t) / 2.0;
        anchor = (ph < 32) ? 1 : 2;
        sum = 0;
        for (int k = 0; k < 4; k++) begin
          if (k != anchor) begin
            coef[ph][k] = round_away(256.0 * c[k]);
            sum += coef[ph][k];
          end
        end
        coef[ph][anchor] = 256 - sum;
      end
    endfunction

    // CELL GEOMETRY
    static function int cell_w(int out_w);
      return (out_w + 31) >> 5;
    endfunction

    static function int cell_h(int out_h);
      return (out_h + 15) >> 4;
    endfunction

    static function longint cell_recip(int size);
      return ((64'd1 << 20) + (size / 2)) / size;
    endfunction

    // Interpolate one coordinate between the four vertices of a cell.
    static function longint blend(longint v00, longint v01, longint v10, longint v11, longint wx,
                                  longint wy);
      longint ci;
      longint ci1;
      ci  = v00 * (WEIGHT_ONE - wy) + v01 * wy;
      ci1 = v10 * (WEIGHT_ONE - wy) + v11 * wy;
      return (ci * (WEIGHT_ONE - wx) + ci1 * wx + (64'sd1 <<< 23)) >>> 24;
    endfunction

    // Luma plane coordinate of output pixel (u, v), raw with 8 fraction bits.
    static function void luma_coord(kv_mesh_grid grid, int out_w, int out_h, int u, int v,
                                    output longint xs, output longint ys);
      int cw, ch, i, j, ax, ay;
      longint rx, ry, wx, wy;
      cw = cell_w(out_w);
      ch = cell_h(out_h);
      rx = cell_recip(cw);
      ry = cell_recip(ch);
      i  = u / cw;
      j  = v / ch;
      ax = u - i * cw;
      ay = v - j * ch;
      wx = (ax * rx + 128) >> 8;
      wy = (ay * ry + 128) >> 8;
      xs = blend(grid.vx[j][i], grid.vx[j+1][i], grid.vx[j][i+1], grid.vx[j+1][i+1], wx, wy);
      ys = blend(grid.vy[j][i], grid.vy[j+1][i], grid.vy[j][i+1], grid.vy[j+1][i+1], wx, wy);
    endfunction

    // Chroma plane coordinate of output chroma pair (m, n), raw with 8 fraction bits.
    static function void chroma_coord(kv_mesh_grid grid, int out_w, int out_h, int m, int n,
                                      output longint xcp, output longint ycp);
      int cw, ch, i, j, ax, ay, u, v;
      longint rx, ry, wx, wy, xs, ys;
      cw = cell_w(out_w);
      ch = cell_h(out_h);
      rx = cell_recip(cw);
      ry = cell_recip(ch);
      u  = 2 * m;
      v  = 2 * n;
      i  = u / cw;
      j  = v / ch;
      ax = u - i * cw;
      ay = v - j * ch;
      wx = (ax * rx + 128) >> 8;
      wy = ((2 * ay + 1) * ry + 256) >> 9;
      xs = blend(grid.vx[j][i], grid.vx[j+1][i], grid.vx[j][i+1], grid.vx[j+1][i+1], wx, wy);
      ys = blend(grid.vy[j][i], grid.vy[j+1][i], grid.vy[j][i+1], grid.vy[j+1][i+1], wx, wy);
      xcp = xs >>> 1;
      ycp = (ys - 128) >>> 1;
    endfunction

    // TAPS AND PHASE
    static function void split(longint c, output int origin, output int phase);
      longint p;
      p = (c + 2) >>> 2;
      origin = int'(p >>> 6);
      phase = int'(p & 63);
    endfunction

    function void weights(bit bicubic, int phase, output int w[4]);
      if (bicubic) begin
        for (int k = 0; k < 4; k++) w[k] = coef[phase][k];
      end else begin
        w[0] = 0;
        w[1] = 256 - 4 * phase;
        w[2] = 4 * phase;
        w[3] = 0;
      end
    endfunction

    // Filter one plane at a raw coordinate pair.
    function int sample(kv_plane plane, longint x, longint y, bit bicubic, int max_value);
      int x0, y0, phx, phy;
      int wx[4];
      int wy[4];
      longint h, s;
      int result;
      split(x, x0, phx);
      split(y, y0, phy);
      weights(bicubic, phx, wx);
      weights(bicubic, phy, wy);
      s = 0;
      for (int r = 0; r < 4; r++) begin
        h = 0;
        for (int k = 0; k < 4; k++) h += longint'(wx[k]) * plane.at(x0 - 1 + k, y0 - 1 + r);
        s += longint'(wy[r]) * h;
      end
      last_sum = s;
      result = int'((s + (64'sd1 <<< 15)) >>> 16);
      if (result < 0) result = 0;
      if (result > max_value) result = max_value;
      return result;
    endfunction
  endclass

endpackage
