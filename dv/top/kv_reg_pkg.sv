// Register layer written from the register map of the interface specification.
package kv_reg_pkg;

  import kv_bfm_pkg::*;
  import kv_geom_pkg::*;

  // GLOBAL MAP
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_COMMIT = 12'h004;
  localparam bit [11:0] REG_ABORT = 12'h008;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam bit [11:0] REG_GAP_COUNT = 12'h020;
  localparam bit [11:0] REG_EARLY_COUNT = 12'h024;
  localparam bit [11:0] REG_GIVEUP_COUNT = 12'h028;
  localparam bit [11:0] REG_SPAN_COUNT = 12'h02C;
  localparam bit [31:0] ID_VALUE = 32'h4B56_0100;

  // IMU
  localparam bit [11:0] REG_IMU_BIAS = 12'h100;
  localparam bit [11:0] REG_IMU_GROUP_DELAY = 12'h10C;
  localparam bit [11:0] REG_IMU_GAP_LIMIT = 12'h110;
  localparam bit [11:0] REG_IMU_TICK_SCALE = 12'h114;
  localparam bit [11:0] REG_IMU_GIVEUP_LIMIT = 12'h118;
  localparam bit [11:0] REG_IMU_MOUNT = 12'h120;

  // BANKS
  localparam bit [11:0] SRC_SHADOW = 12'h200;
  localparam bit [11:0] SRC_ACTIVE = 12'h280;
  localparam int SRC_SPAN = 'h40;
  localparam bit [11:0] STM_SHADOW = 12'h400;
  localparam bit [11:0] STM_ACTIVE = 12'h600;
  localparam int STM_SPAN = 'h80;
  localparam bit [11:0] STM_STATUS_BASE = 12'h800;
  localparam int STATUS_SPAN = 'h20;

  // LENS TABLES
  localparam bit [11:0] LENS_BASE = 12'h300;
  localparam int LENS_SPAN = 'h20;
  localparam int LENS_INDEX = 'h00;
  localparam int LENS_DATA = 'h04;
  localparam int LENS_STATUS = 'h08;
  localparam int LENS_STRETCH_X = 'h0C;
  localparam int LENS_STRETCH_Y = 'h10;
  localparam int SRC_LENS_X = 'h34;
  localparam int SRC_LENS_Y = 'h38;
  localparam int SRC_LENS_PAD = 'h3C;

  // LATE LATCH
  localparam bit [11:0] LL_SHADOW = 12'h900;
  localparam bit [11:0] LL_ACTIVE = 12'h980;
  localparam int LL_BLOCK_SPAN = 'h20;
  localparam int LL_WORDS = 6;  // 0x00 to 0x14, then two unmapped words

  // stream status offsets
  localparam int ST_STATUS = 'h00;
  localparam int ST_DONE = 'h04;
  localparam int ST_DROPPED = 'h08;
  localparam int ST_SKIPPED = 'h0C;
  localparam int ST_CLAMPED = 'h10;
  localparam int ST_BUDGET = 'h14;

  // Writable bits of each shadow register, by offset.
  function automatic bit [31:0] src_mask(int offset);
    case (offset)
      'h04: return 32'h0000_00FF;
      'h0C: return 32'h1FFF_3FFF;
      'h10: return 32'h0107_FFFF;
      SRC_LENS_X: return 32'h80FF_FFFF;
      SRC_LENS_Y: return 32'h00FF_FFFF;
      SRC_LENS_PAD: return 32'h0000_07FF;
      default: return (offset <= 'h2C) ? 32'hFFFF_FFFF : 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] ll_mask(int offset);
    case (offset)
      'h00: return 32'h0000_0001;
      'h04, 'h0C: return 32'hFFFF_FFFF;
      'h08, 'h10: return 32'h00FF_FFFF;
      'h14: return 32'h0000_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] stm_mask(int offset);
    case (offset)
      'h00: return 32'h0000_7711;
      'h04: return 32'h1FFF_1FFF;
      'h08, 'h0C, 'h20, 'h60, 'h64: return 32'h00FF_FFFF;
      'h10, 'h14: return 32'h0003_FFFF;
      'h1C: return 32'hFFFF_1FFF;
      'h28, 'h30, 'h38, 'h40, 'h48: return 32'h0000_00FF;
      'h50: return 32'h0007_FFFF;
      'h58: return 32'h0000_1FFF;
      default: return (offset <= 'h74) ? 32'hFFFF_FFFF : 32'h0;
    endcase
  endfunction

  // SOURCE SETTINGS
  class kv_src_config;
    bit [39:0] base = 40'h00_1000_0000;
    bit [31:0] buf_stride = 32'h0010_0000;
    int        ring_count = 3;
    int        width = 512;
    int        height = 384;
    int        pitch = 1024;
    int        chroma_offset = 393216;
    int        line_time = 64;
    int        exposure = 2000;
    bit        p010 = 1;
    bit [31:0] fx = 32'd500 << 16;  // Q16.16
    bit [31:0] fy = 32'd500 << 16;
    bit [31:0] cx = 32'h00FF_8000;  // 255.5
    bit [31:0] cy = 32'h00BF_8000;  // 191.5
    bit        lens_en = 0;
    int        lens_scale_x = 0;  // Q0.24
    int        lens_scale_y = 0;
    int        lens_row_pad = 0;
    kv_lens_table lens;  // table this bank's frames read
    int        lens_number = 0;  // the table's number in kv_lens_table

    function kv_src_config copy();
      kv_src_config other;
      other = new this;
      return other;
    endfunction

    // The table with the scales and pad that firmware derives from it.
    function void set_lens(kv_lens_table table_words, bit enable = 1);
      lens = table_words;
      lens_number = table_words.enter();
      lens_en = enable;
      lens_scale_x = int'(kv_lens_table::scale_for(32, width));
      lens_scale_y = int'(kv_lens_table::scale_for(16, height));
      lens_row_pad = table_words.row_pad();
    endfunction

    // Lens settings of a mesh configuration; with lens_en clear they are those of no table.
    function mesh_cfg_t with_lens(mesh_cfg_t cfg);
      cfg.lens_en = lens_en && lens != null;
      cfg.lens_table = lens_number;
      cfg.lens_scale_x = lens_scale_x;
      cfg.lens_scale_y = lens_scale_y;
      cfg.lens_row_pad = lens_row_pad;
      return cfg;
    endfunction

    // Stretch values in pixels of offset per source pixel, kxx', kxy', kyx' and kyy', rounded up
    // to 16 fraction bits.
    function void stretch(output real kxx, output real kxy, output real kyx, output real kyy);
      kxx = 0.0;
      kxy = 0.0;
      kyx = 0.0;
      kyy = 0.0;
      if (!lens_en || lens == null) return;
      kxx = stretch_up(lens.stretch(0), lens_scale_x);
      kxy = stretch_up(lens.stretch(1), lens_scale_y);
      kyx = stretch_up(lens.stretch(2), lens_scale_x);
      kyy = stretch_up(lens.stretch(3), lens_scale_y);
    endfunction

    static function real stretch_up(int value, int scale);
      longint product;
      product = longint'(value) * scale;  // 2^-29 pixels per pixel
      return real'((product + (64'sd1 <<< 13) - 1) >>> 13) / 65536.0;
    endfunction

    function void center_principal_point();
      cx = 32'((width - 1) * 32768);
      cy = 32'((height - 1) * 32768);
    endfunction

    function real fx_real();
      return real'(fx) / 65536.0;
    endfunction

    function real fy_real();
      return real'(fy) / 65536.0;
    endfunction

    function real cx_real();
      return real'($signed(cx)) / 65536.0;
    endfunction

    function real cy_real();
      return real'($signed(cy)) / 65536.0;
    endfunction

    function bit [39:0] buffer_base(int index);
      return base + 40'(index) * buf_stride;
    endfunction

    function bit [31:0] word(int offset);
      case (offset)
        'h00: return base[31:0];
        'h04: return {24'h0, base[39:32]};
        'h08: return buf_stride;
        'h0C: return {3'b0, 13'(height), 2'b0, 14'(width)};
        'h10: return {7'b0, p010, 5'b0, 3'(ring_count), 16'(pitch)};
        'h14: return 32'(chroma_offset);
        'h18: return 32'(line_time);
        'h1C: return 32'(exposure);
        'h20: return fx;
        'h24: return fy;
        'h28: return cx;
        'h2C: return cy;
        SRC_LENS_X: return {lens_en, 7'b0, 24'(lens_scale_x)};
        SRC_LENS_Y: return {8'b0, 24'(lens_scale_y)};
        SRC_LENS_PAD: return {21'b0, 11'(lens_row_pad)};
        default: return 32'h0;
      endcase
    endfunction
  endclass

  // STREAM SETTINGS
  class kv_stream_config;
    bit        enable = 1;
    int        source = 0;
    bit        eis_en = 1;
    bit        rs_en = 1;
    bit        horizon_lock = 0;
    bit        bicubic = 1;
    bit        preview = 0;
    bit        ext_trigger = 0;
    int        out_w = 256;
    int        out_h = 256;
    int        crop_x = 0;  // Q14.8, left edge
    int        crop_y = 0;
    int        scale_x = 1 << 16;  // Q2.16
    int        scale_y = 1 << 16;
    int        margin_x = 0;
    int        margin_y = 0;
    int        weight = 16;
    int        bucket_depth = 4;
    int        bucket_period = 600;
    bit [7:0]  way_mask = 8'hFF;
    int        mshr_quota = 96;
    int        mshr_reserve = 16;
    bit [39:0] rd_win_lo = 40'h0;
    bit [39:0] rd_win_hi = 40'hFF_FFFF_FFFF;
    bit [39:0] wr_win_lo = 40'h0;
    bit [39:0] wr_win_hi = 40'hFF_FFFF_FFFF;
    bit [39:0] dst_base = 40'h0;
    bit [31:0] dst_stride = 32'h0010_0000;
    int        dst_pitch = 1024;
    int        dst_count = 2;
    bit [31:0] dst_chroma_offset = 32'h0004_0000;
    int        trig_rows = 0;
    int        lead = 0;
    int        prod_timeout = 0;
    int        rd_timeout = 0;
    bit [15:0] smooth_coef[8];
    // late latch, written to its own block only when ll_program is set
    bit        ll_program = 0;
    bit        ll_en = 0;
    bit [31:0] ll_offset = 0;
    int        ll_step = 0;
    int        ll_lead = 0;
    int        ll_span = 0;
    int        ll_budget = 0;

    function new();
      // Light smoothing that rises to one near the margin.
      smooth_coef = '{16'h0666, 16'h0666, 16'h0CCD, 16'h1999, 16'h3333, 16'h6666, 16'hB333, 16'hFFFF};
    endfunction

    // Crop of a margin in percent, centered, as firmware derives it.
    function void set_margin(kv_src_config src, int percent);
      longint scale;
      scale = (longint'(src.height) * (100 - percent) * 65536 * 2 + 100 * out_h) / (200 * out_h);
      set_scale(src, int'(scale));
    endfunction

    // Centered crop at a given scale; the margins take the room left on each side.
    function void set_scale(kv_src_config src, int scale);
      longint x, y;
      scale_x = scale;
      scale_y = scale;
      x = (longint'(src.width) * 65536 - longint'(scale) * out_w);
      y = (longint'(src.height) * 65536 - longint'(scale) * out_h);
      crop_x = int'(x >>> 9);
      crop_y = int'(y >>> 9);
      margin_x = (crop_x < 0) ? 0 : crop_x >> 8;
      margin_y = (crop_y < 0) ? 0 : crop_y >> 8;
    endfunction

    function int bytes_per_sample(kv_src_config src);
      return src.p010 ? 2 : 1;
    endfunction

    // Output buffers at a base, each luma plane followed by its chroma plane.
    function void place_output(kv_src_config src, bit [39:0] base, int count);
      int bps;
      bps = bytes_per_sample(src);
      dst_base = base;
      dst_count = count;
      dst_pitch = ((out_w * bps + 255) / 256) * 256;
      dst_chroma_offset = 32'(((dst_pitch * out_h + 255) / 256) * 256);
      dst_stride = 32'(((dst_chroma_offset + dst_pitch * out_h / 2 + 4095) / 4096) * 4096);
      wr_win_lo = base;
      wr_win_hi = base + 40'(dst_stride) * count;
    endfunction

    function bit [31:0] word(int offset);
      case (offset)
        'h00:
        return {17'b0, ext_trigger, preview, bicubic, 1'b0, horizon_lock, rs_en, eis_en, 3'b0,
                1'(source), 3'b0, enable};
        'h04: return {3'b0, 13'(out_h), 3'b0, 13'(out_w)};
        'h08: return {8'b0, 24'(crop_x)};
        'h0C: return {8'b0, 24'(crop_y)};
        'h10: return {14'b0, 18'(scale_x)};
        'h14: return {14'b0, 18'(scale_y)};
        'h18: return {16'(margin_y), 16'(margin_x)};
        'h1C: return {16'(bucket_period), 3'b0, 5'(bucket_depth), 8'(weight)};
        'h20: return {8'b0, 8'(mshr_reserve), 8'(mshr_quota), way_mask};
        'h24: return rd_win_lo[31:0];
        'h28: return {24'h0, rd_win_lo[39:32]};
        'h2C: return rd_win_hi[31:0];
        'h30: return {24'h0, rd_win_hi[39:32]};
        'h34: return wr_win_lo[31:0];
        'h38: return {24'h0, wr_win_lo[39:32]};
        'h3C: return wr_win_hi[31:0];
        'h40: return {24'h0, wr_win_hi[39:32]};
        'h44: return dst_base[31:0];
        'h48: return {24'h0, dst_base[39:32]};
        'h4C: return dst_stride;
        'h50: return {13'b0, 3'(dst_count), 16'(dst_pitch)};
        'h54: return dst_chroma_offset;
        'h58: return {19'b0, 13'(trig_rows)};
        'h5C: return 32'(lead);
        'h60: return {8'b0, 24'(prod_timeout)};
        'h64: return {8'b0, 24'(rd_timeout)};
        'h68, 'h6C, 'h70, 'h74: begin
          int j;
          j = (offset - 'h68) / 4;
          return {smooth_coef[2*j+1], smooth_coef[2*j]};
        end
        default: return 32'h0;
      endcase
    endfunction

    function bit [31:0] ll_word(int offset);
      case (offset)
        'h00: return {31'b0, ll_en};
        'h04: return ll_offset;
        'h08: return {8'b0, 24'(ll_step)};
        'h0C: return 32'(ll_lead);
        'h10: return {8'b0, 24'(ll_span)};
        'h14: return {16'b0, 16'(ll_budget)};
        default: return 32'h0;
      endcase
    endfunction

    // Lens rules of the configuration check (Frames, Configuration check). Each crop edge at rest
    // is tested at its two ends, moved by the table with the integer rule of the mesh generator,
    // and at every grid line strictly between the clamped grid positions of its ends, with the
    // weight across that line zero. Across the edge the moved point is tested in Q16.8, along it
    // in grid units, against -0.5 to W - 0.5; ex and ey are the largest outward moves of those
    // points in pixels.
    function bit lens_crop_inside(kv_src_config src, output real ex, output real ey);
      longint left, right, top, bottom;
      bit all_in;
      ex = 0.0;
      ey = 0.0;
      all_in = 1;
      if (!src.lens_en || src.lens == null) return 1;
      left = raw_q8(crop_x_real() + scale_x_real() * 0.5 - 0.5);
      right = raw_q8(crop_x_real() + scale_x_real() * (real'(out_w - 1) + 0.5) - 0.5);
      top = raw_q8(crop_y_real() + scale_y_real() * 0.5 - 0.5);
      bottom = raw_q8(crop_y_real() + scale_y_real() * (real'(out_h - 1) + 0.5) - 0.5);
      for (int side = 0; side < 4; side++) begin
        bit vertical;
        longint across, first, last, scale, first_t, last_t, limit;
        int lines;
        vertical = side < 2;  // left and right edges run down
        across = (side == 0) ? left : (side == 1) ? right : (side == 2) ? top : bottom;
        first = vertical ? top : left;
        last = vertical ? bottom : right;
        scale = vertical ? src.lens_scale_y : src.lens_scale_x;
        lines = vertical ? LENS_ROWS : LENS_COLS;
        limit = 64'(lines - 1) <<< 32;
        first_t = grid_position(first, scale, limit);
        last_t = grid_position(last, scale, limit);
        // ends
        for (int end_point = 0; end_point < 2; end_point++) begin
          longint x, y, ox, oy;
          x = vertical ? across : (end_point == 0 ? first : last);
          y = vertical ? (end_point == 0 ? first : last) : across;
          src.lens.offset_raw(src.lens_scale_x, src.lens_scale_y, x, y, ox, oy);
          if (!inside_q8(x + ox, src.width) || !inside_q8(y + oy, src.height)) all_in = 0;
          extent(side, ox, oy, ex, ey);
        end
        // grid lines crossed
        for (int g = 1; g < lines - 1; g++) begin
          longint line_t, x, y, ox, oy, along_offset, along_scale, along_size;
          line_t = 64'(g) <<< 32;
          if (!(line_t > first_t && line_t < last_t)) continue;
          x = vertical ? across : 0;
          y = vertical ? 0 : across;
          src.lens.offset_on_line(src.lens_scale_x, src.lens_scale_y, x, y, !vertical, g, ox, oy);
          if (!inside_q8(across + (vertical ? ox : oy), vertical ? src.width : src.height)) all_in = 0;
          along_offset = vertical ? oy : ox;
          along_scale = vertical ? src.lens_scale_y : src.lens_scale_x;
          along_size = vertical ? src.height : src.width;
          if (line_t + along_offset * along_scale < 0 ||
              line_t + along_offset * along_scale > (along_size * along_scale) <<< 8)
            all_in = 0;
          extent(side, ox, oy, ex, ey);
        end
      end
      return all_in;
    endfunction

    static function longint raw_q8(real value);
      return longint'($floor(value * 256.0 + 0.5));
    endfunction

    // Clamped grid position (tx or ty of Mesh, Interpolation) of a raw Q16.8 coordinate.
    static function longint grid_position(longint raw, longint scale, longint limit);
      longint t;
      t = (raw + 128) * scale;
      if (t < 0) t = 0;
      if (t > limit) t = limit;
      return t;
    endfunction

    static function bit inside_q8(longint raw, int size);
      return raw >= -128 && raw <= longint'(size) * 256 - 128;
    endfunction

    // Outward move of a point of an edge: -dx on the left, dx on the right, -dy on the top and
    // dy on the bottom edge.
    static function void extent(int side, longint ox, longint oy, inout real ex, inout real ey);
      longint outward;
      case (side)
        0: outward = -ox;
        1: outward = ox;
        2: outward = -oy;
        default: outward = oy;
      endcase
      if (side < 2 && outward / 256.0 > ex) ex = outward / 256.0;
      if (side >= 2 && outward / 256.0 > ey) ey = outward / 256.0;
    endfunction

    // Footprint bound F of the Cache section, with the table's stretch when it is enabled.
    function int footprint_bound(kv_src_config src);
      real kxx, kxy, kyx, kyy, sx, sy, rows, bytes;
      int extra;
      src.stretch(kxx, kxy, kyx, kyy);
      sx = scale_x_real();
      sy = scale_y_real();
      rows = (16.0 * sy + 8.0 * sx) * (1.0 + kyy) + (128.0 * sx + sy) * kyx + 6.0;
      bytes = ((128.0 * sx + 2.0 * sy) * (1.0 + kxx) + (16.0 * sy + 8.0 * sx) * kxy + 16.0) *
              bytes_per_sample(src);
      extra = (bytes > 320.0) ? int'($ceil((rows / 2.0 + 3.0) / 32.0)) : 0;
      // Frames, Configuration check: F with the table is held at 15.
      if (int'($ceil(rows / 32.0)) + extra > 15) return 15;
      return int'($ceil(rows / 32.0)) + extra;
    endfunction

    // Bytes term B of the bound with the table, which the configuration check limits to 704.
    function real footprint_bytes(kv_src_config src);
      real kxx, kxy, kyx, kyy, sx, sy;
      src.stretch(kxx, kxy, kyx, kyy);
      sx = scale_x_real();
      sy = scale_y_real();
      return ((128.0 * sx + 2.0 * sy) * (1.0 + kxx) + (16.0 * sy + 8.0 * sx) * kxy + 16.0) *
             bytes_per_sample(src);
    endfunction

    // Smoother settings of a frame that the lens table changes.
    function smooth_cfg_t with_lens_margin(kv_src_config src, smooth_cfg_t cfg);
      cfg.lens_en = src.lens_en && src.lens != null;
      void'(lens_crop_inside(src, cfg.lens_extent_x, cfg.lens_extent_y));
      src.stretch(cfg.lens_kxx, cfg.lens_kxy, cfg.lens_kyx, cfg.lens_kyy);
      return cfg;
    endfunction

    function real crop_x_real();
      return real'(crop_x) / 256.0;
    endfunction

    function real crop_y_real();
      return real'(crop_y) / 256.0;
    endfunction

    function real scale_x_real();
      return real'(scale_x) / 65536.0;
    endfunction

    function real scale_y_real();
      return real'(scale_y) / 65536.0;
    endfunction
  endclass

  // IMU SETTINGS
  class kv_imu_config;
    int        bias[3];
    bit [31:0] group_delay = 30;
    bit [31:0] gap_limit = 190;
    bit [31:0] tick_scale = 32'd281474977;  // 1 us per tick, 48 fraction bits
    int        giveup_limit = 200000;
    int        mount[2][9];  // Q2.16

    function new();
      foreach (bias[i]) bias[i] = 0;
      foreach (mount[s, k]) mount[s][k] = (k % 4 == 0) ? 65536 : 0;
    endfunction

    function real tick_seconds();
      return real'(tick_scale[30:0]) / 281474976710656.0;
    endfunction
  endclass

  // REGISTER ACCESS
  class kv_regs;
    kv_apb_driver apb;

    function new(kv_apb_driver apb);
      this.apb = apb;
    endfunction

    task program_imu(kv_imu_config cfg);
      for (int i = 0; i < 3; i++) apb.write(12'(REG_IMU_BIAS + 4 * i), 32'(cfg.bias[i]));
      apb.write(REG_IMU_GROUP_DELAY, cfg.group_delay);
      apb.write(REG_IMU_GAP_LIMIT, cfg.gap_limit);
      apb.write(REG_IMU_TICK_SCALE, cfg.tick_scale);
      apb.write(REG_IMU_GIVEUP_LIMIT, 32'(cfg.giveup_limit));
      for (int s = 0; s < 2; s++)
        for (int k = 0; k < 9; k++)
          apb.write(12'(REG_IMU_MOUNT + SRC_SPAN * s + 4 * k), {14'b0, 18'(cfg.mount[s][k])});
    endtask

    task program_source(int s, kv_src_config cfg);
      for (int offset = 0; offset <= 'h2C; offset += 4)
        apb.write(12'(SRC_SHADOW + SRC_SPAN * s + offset), cfg.word(offset));
    endtask

    // Lens fields of a source shadow bank.
    task program_lens_fields(int s, kv_src_config cfg);
      for (int offset = SRC_LENS_X; offset <= SRC_LENS_PAD; offset += 4)
        apb.write(12'(SRC_SHADOW + SRC_SPAN * s + offset), cfg.word(offset));
    endtask

    task lens_status(int s, output bit [31:0] value);
      apb.read(12'(LENS_BASE + LENS_SPAN * s + LENS_STATUS), value);
    endtask

    // Wait for a shadow table bank, up to a number of status reads; a read answered with
    // PSLVERR fails and ends the wait.
    task wait_lens_ready(int s, int tries, output bit ready);
      bit [31:0] value;
      bit err;
      ready = 0;
      for (int k = 0; k < tries && !ready; k++) begin
        apb.access(1'b0, 12'(LENS_BASE + LENS_SPAN * s + LENS_STATUS), 32'h0, 4'h0, value, err);
        if (err) begin
          kv_report::error($sformatf("LENS_STATUS of source %0d answered PSLVERR", s));
          return;
        end
        ready = value[0];
      end
    endtask

    // One sweep of a table into the shadow table bank of source s: words first to count of them
    // (561 for a whole sweep).
    task write_lens_table(int s, kv_lens_table table_words, int count = LENS_WORDS);
      apb.write(12'(LENS_BASE + LENS_SPAN * s + LENS_INDEX), 32'h0);
      for (int k = 0; k < count; k++)
        apb.write(12'(LENS_BASE + LENS_SPAN * s + LENS_DATA), table_words.word(k));
    endtask

    task program_stream(int n, kv_stream_config cfg);
      for (int offset = 0; offset <= 'h74; offset += 4)
        apb.write(12'(STM_SHADOW + STM_SPAN * n + offset), cfg.word(offset));
      if (cfg.ll_program) program_ll(n, cfg);
    endtask

    task program_ll(int n, kv_stream_config cfg);
      for (int offset = 0; offset < 4 * LL_WORDS; offset += 4)
        apb.write(12'(LL_SHADOW + LL_BLOCK_SPAN * n + offset), cfg.ll_word(offset));
    endtask

    task budget_count(int n, output int count);
      bit [31:0] value;
      apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_BUDGET), value);
      count = value;
    endtask

    task commit(bit [3:0] streams);
      apb.write(REG_COMMIT, {28'h0, streams});
    endtask

    task abort(bit [3:0] streams);
      apb.write(REG_ABORT, {28'h0, streams});
    endtask

    task status(int n, output int state, output int last_error, output int done,
                output int dropped, output int skipped, output int clamped);
      bit [31:0] value;
      apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_STATUS), value);
      state = value[1:0];
      last_error = value[11:8];
      apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_DONE), value);
      done = value;
      apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_DROPPED), value);
      dropped = value;
      apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_SKIPPED), value);
      skipped = value;
      apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_CLAMPED), value);
      clamped = value;
    endtask
  endclass

endpackage
