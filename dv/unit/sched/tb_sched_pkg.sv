// Bank builders and the configuration rules of the scheduler testbench.
package tb_sched_pkg;

  import kv_pkg::*;

  localparam int SCALE_ONE = 32'h10000;

  function automatic src_cfg_t default_src(input int s);
    src_cfg_t cfg;
    cfg               = '0;
    cfg.base          = ADDR_W'(64'h8000_0000 + 64'h1000_0000 * s);
    cfg.buf_stride    = 32'h0100_0000;
    cfg.ring_count    = 3'd3;
    cfg.width         = SRC_X_W'(1024);
    cfg.height        = SRC_Y_W'(512);
    cfg.pitch         = PITCH_W'(1024);
    cfg.chroma_offset = 32'h0008_0000;
    cfg.line_time     = 32'd100;
    cfg.exposure      = 32'd1000;
    cfg.format        = FMT_NV12;
    cfg.fx            = 32'd1000 << 16;
    cfg.fy            = 32'd1000 << 16;
    cfg.cx            = 32'd512 << 16;
    cfg.cy            = 32'd256 << 16;
    return cfg;
  endfunction

  // A legal bank for a 1024x512 source: 256x256 output at scale 1.0.
  function automatic stream_cfg_t default_stream(input int n);
    stream_cfg_t cfg;
    cfg                   = '0;
    cfg.enable            = 1'b1;
    cfg.source            = '0;
    cfg.out_w             = OUT_DIM_W'(256);
    cfg.out_h             = OUT_DIM_W'(256);
    cfg.crop_x            = 24'(32 * 256);
    cfg.crop_y            = 24'(32 * 256);
    cfg.scale_x           = 18'(SCALE_ONE);
    cfg.scale_y           = 18'(SCALE_ONE);
    cfg.margin_x          = 16'd16;
    cfg.margin_y          = 16'd16;
    cfg.cls               = CLASS_BULK;
    cfg.weight            = 8'd1;
    cfg.bucket_period     = 16'd8;
    cfg.bucket_depth      = 5'd2;
    cfg.way_mask          = 8'b11 << (2 * n);
    cfg.mshr_quota        = 8'd32;
    cfg.mshr_reserve      = 8'd16;
    cfg.rd_win_lo         = 40'h00_0000_0000;
    cfg.rd_win_hi         = 40'hff_ffff_ffff;
    cfg.wr_win_lo         = 40'h00_9000_0000;
    cfg.wr_win_hi         = 40'h00_a000_0000;
    cfg.dst_base          = ADDR_W'(64'h9000_0000 + 64'h0100_0000 * n);
    cfg.dst_stride        = 32'h0010_0000;
    cfg.dst_count         = 3'd3;
    cfg.dst_pitch         = PITCH_W'(512);
    cfg.dst_chroma_offset = 32'h0008_0000;
    cfg.trigger           = TRIG_SOF;
    cfg.trig_rows         = '0;
    cfg.lead              = '0;
    cfg.prod_timeout      = '0;
    cfg.rd_timeout        = '0;
    return cfg;
  endfunction

  function automatic int popcount(input logic [7:0] mask);
    int count = 0;
    for (int i = 0; i < 8; i++) begin
      count += int'(mask[i]);
    end
    return count;
  endfunction

  // The way-mask rule of the check table, the one place the testbench states it.
  function automatic bit ways_fit(input logic [7:0] mask, input int footprint);
    return popcount(mask) >= footprint;
  endfunction

  // Configuration rules, written from the check table of the specification with
  // integer arithmetic wide enough to be exact.
  function automatic bit bank_legal(input stream_cfg_t b, input src_cfg_t src);
    longint crop_x, crop_y, low_x, low_y, high_x, high_y;
    int bps;
    bit ok = 1'b1;
    if ((b.out_w % 4) != 0 || b.out_w < 256 || b.out_w > 4096) ok = 0;
    if ((b.out_h % 2) != 0 || b.out_h < 256 || b.out_h > 4096) ok = 0;
    if (b.scale_x < 18'h04000 || b.scale_x > 18'h20000) ok = 0;
    if (b.scale_y < 18'h04000 || b.scale_y > 18'h20000) ok = 0;
    crop_x = longint'(b.crop_x);
    crop_y = longint'(b.crop_y);
    low_x  = crop_x - 256 * longint'(b.margin_x);
    low_y  = crop_y - 256 * longint'(b.margin_y);
    high_x = 256 * crop_x + longint'(b.scale_x) * longint'(b.out_w) + 65536 * longint'(b.margin_x);
    high_y = 256 * crop_y + longint'(b.scale_y) * longint'(b.out_h) + 65536 * longint'(b.margin_y);
    if (low_x < 0 || low_y < 0) ok = 0;
    if (high_x > 65536 * longint'(src.width) || high_y > 65536 * longint'(src.height)) ok = 0;
    if (!ways_fit(b.way_mask, int'(kv_cache_pkg::footprint_ways(src.format, b.scale_x, b.scale_y))))
      ok = 0;
    if (b.mshr_quota == 0 || b.mshr_quota > 128 || b.mshr_reserve > b.mshr_quota) ok = 0;
    if (!(b.rd_win_lo < b.rd_win_hi) || !(b.wr_win_lo < b.wr_win_hi)) ok = 0;
    bps = (src.format == FMT_P010) ? 2 : 1;
    if (b.dst_count < 1 || b.dst_count > 4) ok = 0;
    if ((b.dst_base % 256) != 0 || (b.dst_stride % 256) != 0 || (b.dst_pitch % 256) != 0
        || (b.dst_chroma_offset % 256) != 0)
      ok = 0;
    if (int'(b.dst_pitch) < int'(b.out_w) * bps) ok = 0;
    if (b.weight == 0) ok = 0;
    if (b.cls == CLASS_PREVIEW && (b.bucket_depth < 1 || b.bucket_depth > 16 || b.bucket_period == 0))
      ok = 0;
    return ok;
  endfunction

  // LENS TABLE CHECK
  // Written from Frames, Configuration check and Mesh, Lens distortion
  // correction. Offsets use the specified integer interpolation, the crop edge
  // positions and grid lines are formed in double precision, and the bound is
  // evaluated on exact 64-bit integers.
  localparam int LENS_CHECK_CYCLES = 1024;

  typedef lens_word_t lens_table_t[LENS_WORDS];

  typedef struct {
    bit     ok;
    bit     table_ok;  // lens rules other than the mask
    int     footprint;
    longint ex;
    longint ey;
  } lens_result_t;

  function automatic longint clamp64(input longint v, input longint lo, input longint hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  // Offset of Mesh, Interpolation at grid positions tx, ty (Q.32 cells, clamped).
  function automatic void lens_offset(input lens_table_t t, input longint tx, input longint ty,
                                      output longint dx, output longint dy);
    longint a, b, u, v, h0, h1, o;
    longint p00, p10, p01, p11;
    a = tx >>> 32;
    if (a > 31) a = 31;
    b = ty >>> 32;
    if (b > 15) b = 15;
    u = (tx - (a <<< 32)) >>> 16;
    v = (ty - (b <<< 32)) >>> 16;
    for (int c = 0; c < 2; c++) begin
      p00 = (c == 0) ? longint'(t[33 * b + a].dx) : longint'(t[33 * b + a].dy);
      p10 = (c == 0) ? longint'(t[33 * b + a + 1].dx) : longint'(t[33 * b + a + 1].dy);
      p01 = (c == 0) ? longint'(t[33 * (b + 1) + a].dx) : longint'(t[33 * (b + 1) + a].dy);
      p11 = (c == 0) ? longint'(t[33 * (b + 1) + a + 1].dx) : longint'(t[33 * (b + 1) + a + 1].dy);
      h0 = (p00 * 65536 + u * (p10 - p00)) >>> 5;
      h1 = (p01 * 65536 + u * (p11 - p01)) >>> 5;
      o  = h0 * 65536 + v * (h1 - h0);
      if (c == 0) dx = (o + (longint'(1) <<< 23)) >>> 24;
      else dy = (o + (longint'(1) <<< 23)) >>> 24;
    end
  endfunction

  function automatic longint round_q8(input real x);
    return longint'($floor(x * 256.0 + 0.5));
  endfunction

  function automatic lens_result_t lens_check(input stream_cfg_t b, input src_cfg_t src,
                                              input lens_table_t t);
    lens_result_t r;
    real    sx, sy, kx, ky, w, h;
    longint xl, xr, yt, yb;  // crop edges at rest, Q16.8
    longint txl, txr, tyt, tyb;
    longint gx_end, gy_end;
    longint dx, dy;
    longint kxx, kxy, kyx, kyy, sv, sh, shb, rows, bytes, luma, chroma;
    real    line;
    r.ok = 1;
    r.table_ok = 1;
    r.ex = 0;
    r.ey = 0;
    sx = real'(b.scale_x) / 65536.0;
    sy = real'(b.scale_y) / 65536.0;
    kx = real'(src.lens_scale_x) / 16777216.0;
    ky = real'(src.lens_scale_y) / 16777216.0;
    w  = real'(src.width);
    h  = real'(src.height);
    xl = round_q8(real'(b.crop_x) / 256.0 + sx * 0.5 - 0.5);
    xr = round_q8(real'(b.crop_x) / 256.0 + sx * (real'(b.out_w) - 0.5) - 0.5);
    yt = round_q8(real'(b.crop_y) / 256.0 + sy * 0.5 - 0.5);
    yb = round_q8(real'(b.crop_y) / 256.0 + sy * (real'(b.out_h) - 0.5) - 0.5);
    gx_end = longint'(32) <<< 32;
    gy_end = longint'(16) <<< 32;
    txl = clamp64((xl + 128) * longint'(src.lens_scale_x), 0, gx_end);
    txr = clamp64((xr + 128) * longint'(src.lens_scale_x), 0, gx_end);
    tyt = clamp64((yt + 128) * longint'(src.lens_scale_y), 0, gy_end);
    tyb = clamp64((yb + 128) * longint'(src.lens_scale_y), 0, gy_end);
    // corners
    for (int i = 0; i < 4; i++) begin
      longint px, py;
      px = (i % 2 == 0) ? xl : xr;
      py = (i < 2) ? yt : yb;
      lens_offset(t, (i % 2 == 0) ? txl : txr, (i < 2) ? tyt : tyb, dx, dy);
      if (px + dx < -128 || px + dx > 256 * longint'(src.width) - 128) r.table_ok = 0;
      if (py + dy < -128 || py + dy > 256 * longint'(src.height) - 128) r.table_ok = 0;
      if (i % 2 == 0 && -dx > r.ex) r.ex = -dx;
      if (i % 2 == 1 && dx > r.ex) r.ex = dx;
      if (i < 2 && -dy > r.ey) r.ey = -dy;
      if (i >= 2 && dy > r.ey) r.ey = dy;
    end
    // row lines crossed by the left and right edges
    for (int k = 0; k <= 16; k++) begin
      longint pos = longint'(k) <<< 32;
      if (pos > tyt && pos < tyb) begin
        line = real'(k) / ky - 0.5;
        for (int e = 0; e < 2; e++) begin
          longint px = (e == 0) ? xl : xr;
          lens_offset(t, (e == 0) ? txl : txr, pos, dx, dy);
          if (px + dx < -128 || px + dx > 256 * longint'(src.width) - 128) r.table_ok = 0;
          if (line + real'(dy) / 256.0 < -0.5 || line + real'(dy) / 256.0 > h - 0.5) r.table_ok = 0;
          if (e == 0 && -dx > r.ex) r.ex = -dx;
          if (e == 1 && dx > r.ex) r.ex = dx;
        end
      end
    end
    // column lines crossed by the top and bottom edges
    for (int k = 0; k <= 32; k++) begin
      longint pos = longint'(k) <<< 32;
      if (pos > txl && pos < txr) begin
        line = real'(k) / kx - 0.5;
        for (int e = 0; e < 2; e++) begin
          longint py = (e == 0) ? yt : yb;
          lens_offset(t, pos, (e == 0) ? tyt : tyb, dx, dy);
          if (py + dy < -128 || py + dy > 256 * longint'(src.height) - 128) r.table_ok = 0;
          if (line + real'(dx) / 256.0 < -0.5 || line + real'(dx) / 256.0 > w - 0.5) r.table_ok = 0;
          if (e == 0 && -dy > r.ey) r.ey = -dy;
          if (e == 1 && dy > r.ey) r.ey = dy;
        end
      end
    end
    // footprint bound with the stretch, k' rounded up to 16 fraction bits
    kxx = (longint'(src.lens_stretch.xx) * longint'(src.lens_scale_x) + 8191) / 8192;
    kxy = (longint'(src.lens_stretch.xy) * longint'(src.lens_scale_y) + 8191) / 8192;
    kyx = (longint'(src.lens_stretch.yx) * longint'(src.lens_scale_x) + 8191) / 8192;
    kyy = (longint'(src.lens_stretch.yy) * longint'(src.lens_scale_y) + 8191) / 8192;
    sv  = 16 * longint'(b.scale_y) + 8 * longint'(b.scale_x);
    sh  = 128 * longint'(b.scale_x) + longint'(b.scale_y);
    shb = 128 * longint'(b.scale_x) + 2 * longint'(b.scale_y);
    rows  = sv * (65536 + kyy) + sh * kyx + (longint'(6) <<< 32);
    bytes = (shb * (65536 + kxx) + sv * kxy + (longint'(16) <<< 32))
        * ((src.format == FMT_P010) ? 2 : 1);
    luma   = (rows + (longint'(1) <<< 37) - 1) >>> 37;
    chroma = (rows + (longint'(6) <<< 32) + (longint'(1) <<< 38) - 1) >>> 38;
    r.footprint = int'(luma + ((bytes > (longint'(320) <<< 32)) ? chroma : 0));
    if (r.footprint > 15) r.footprint = 15;
    if (!src.lens_complete) r.table_ok = 0;
    if (src.lens_stretch.xx > 16'h8000 || src.lens_stretch.xy > 16'h8000
        || src.lens_stretch.yx > 16'h8000 || src.lens_stretch.yy > 16'h8000)
      r.table_ok = 0;
    if (bytes > (longint'(704) <<< 32)) r.table_ok = 0;
    r.ok = r.table_ok && ways_fit(b.way_mask, r.footprint);
    return r;
  endfunction

  // Stretch values of a table as the register block forms them in a sweep.
  function automatic lens_stretch_t lens_stretch_of(input lens_table_t t);
    lens_stretch_t st;
    int d;
    st = '0;
    for (int bb = 0; bb < 17; bb++) begin
      for (int a = 0; a < 33; a++) begin
        if (a > 0) begin
          d = int'(t[33 * bb + a].dx) - int'(t[33 * bb + a - 1].dx);
          if (d < 0) d = -d;
          if (d > int'(st.xx)) st.xx = 16'(d);
          d = int'(t[33 * bb + a].dy) - int'(t[33 * bb + a - 1].dy);
          if (d < 0) d = -d;
          if (d > int'(st.yx)) st.yx = 16'(d);
        end
        if (bb > 0) begin
          d = int'(t[33 * bb + a].dx) - int'(t[33 * (bb - 1) + a].dx);
          if (d < 0) d = -d;
          if (d > int'(st.xy)) st.xy = 16'(d);
          d = int'(t[33 * bb + a].dy) - int'(t[33 * (bb - 1) + a].dy);
          if (d < 0) d = -d;
          if (d > int'(st.yy)) st.yy = 16'(d);
        end
      end
    end
    return st;
  endfunction

  function automatic int blocks_across(input stream_cfg_t b);
    return (int'(b.out_w) + 127) / 128;
  endfunction

  function automatic int bands(input stream_cfg_t b);
    return (int'(b.out_h) + 15) / 16;
  endfunction

endpackage
