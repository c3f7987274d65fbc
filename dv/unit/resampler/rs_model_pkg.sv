// Resampling model written from the interface specification (Resampling, Sample formats).
package rs_model_pkg;

  import kv_pkg::*;

  // SOURCE MEMORY
  // Every byte of memory is a fixed hash of its address.
  function automatic logic [7:0] mem_byte(input longint unsigned addr);
    longint unsigned h;
    h = addr * 64'h9E3779B97F4A7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58476D1CE4E5B9;
    return h[39:32];
  endfunction

  class source_t;
    longint unsigned base;
    longint unsigned buf_stride;
    int              buffer;
    int              width;
    int              height;
    int              pitch;
    longint unsigned chroma_offset;
    bit              p010;

    function longint unsigned plane_base(bit chroma);
      return base + longint'(buffer) * buf_stride + (chroma ? chroma_offset : 0);
    endfunction

    function longint unsigned line_addr(bit chroma, int row, int col);
      return plane_base(chroma) + longint'(row) * pitch + 64 * col;
    endfunction

    function int bps();
      return p010 ? 2 : 1;
    endfunction

    function int sample_at(longint unsigned addr);
      if (p010) begin
        return (int'(mem_byte(addr + 1)) * 256 + int'(mem_byte(addr))) >> 6;
      end
      return int'(mem_byte(addr));
    endfunction

    function int luma(int x, int y);
      return sample_at(plane_base(0) + longint'(y) * pitch + longint'(x) * bps());
    endfunction

    // component 0 Cb, 1 Cr
    function int chroma(int m, int l, int component);
      return sample_at(plane_base(1) + longint'(l) * pitch + longint'(2 * m + component) * bps());
    endfunction
  endclass

  // FILTER TABLE
  function automatic int round_away(real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  function automatic void cubic_taps(input int phase, output int taps[4]);
    real t;
    real c[4];
    int  anchor;
    int  sum;
    t = real'(phase) / 64.0;
    c[0] = (-t * t * t + 2.0 * t * t - t) / 2.0;
    c[1] = (3.0 * t * t * t - 5.0 * t * t + 2.0) / 2.0;
    c[2] = (-3.0 * t * t * t + 4.0 * t * t + t) / 2.0;
    c[3] = (t * t * t - t * t) / 2.0;
    anchor = (phase < 32) ? 1 : 2;
    sum = 0;
    for (int k = 0; k < 4; k++) begin
      if (k != anchor) begin
        taps[k] = round_away(256.0 * c[k]);
        sum += taps[k];
      end
    end
    taps[anchor] = 256 - sum;
  endfunction

  function automatic void weights(input int phase, input bit bicubic, output int taps[4]);
    if (bicubic) begin
      cubic_taps(phase, taps);
    end else begin
      taps[0] = 0;
      taps[1] = 256 - 4 * phase;
      taps[2] = 4 * phase;
      taps[3] = 0;
    end
  endfunction

  // raw coordinate to tap origin and phase
  function automatic void split_coord(input int raw, output int origin, output int phase);
    int p;
    p = (raw + 2) >>> 2;
    origin = p >>> 6;
    phase = p & 63;
  endfunction

  function automatic int clamp_index(int index, int size);
    if (index < 0) return 0;
    if (index > size - 1) return size - 1;
    return index;
  endfunction

  // One output sample. plane 0 luma, 1 Cb, 2 Cr.
  function automatic int sample(source_t src, int plane, bit bicubic, int raw_x, int raw_y);
    int     ox, oy, phx, phy;
    int     wx[4];
    int     wy[4];
    int     plane_w, plane_h;
    longint h[4];
    longint s;
    longint rounded;
    int     top;
    split_coord(raw_x, ox, phx);
    split_coord(raw_y, oy, phy);
    weights(phx, bicubic, wx);
    weights(phy, bicubic, wy);
    plane_w = (plane == 0) ? src.width : src.width / 2;
    plane_h = (plane == 0) ? src.height : src.height / 2;
    for (int r = 0; r < 4; r++) begin
      int row;
      row = clamp_index(oy - 1 + r, plane_h);
      h[r] = 0;
      for (int c = 0; c < 4; c++) begin
        int col;
        int value;
        col = clamp_index(ox - 1 + c, plane_w);
        value = (plane == 0) ? src.luma(col, row) : src.chroma(col, row, plane - 1);
        h[r] += longint'(wx[c]) * value;
      end
    end
    s = 0;
    for (int r = 0; r < 4; r++) s += longint'(wy[r]) * h[r];
    rounded = (s + 64'sd32768) >>> 16;
    top = src.p010 ? 1023 : 255;
    if (rounded < 0) return 0;
    if (rounded > top) return top;
    return int'(rounded);
  endfunction

  function automatic logic [15:0] container(int value, bit p010);
    return p010 ? 16'(value << 6) : 16'(value);
  endfunction

endpackage
