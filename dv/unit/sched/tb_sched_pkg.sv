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
    if (popcount(b.way_mask) < int'(kv_cache_pkg::footprint_ways(src.format, b.scale_x, b.scale_y)))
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

  function automatic int blocks_across(input stream_cfg_t b);
    return (int'(b.out_w) + 127) / 128;
  endfunction

  function automatic int bands(input stream_cfg_t b);
    return (int'(b.out_h) + 15) / 16;
  endfunction

endpackage
