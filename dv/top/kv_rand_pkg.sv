// Random stream settings, random environment and port checks of the four-stream regression.
package kv_rand_pkg;

  import kv_pkg::*;
  import kv_bfm_pkg::*;
  import kv_reg_pkg::*;
  import kv_frame_io_pkg::*;
  import kv_sb_pkg::*;

  localparam longint ONE_Q16 = 65536;
  localparam int MSHR_COUNT = 128;

  // CONFIGURATION CHECK
  // Footprint bound F of the cache section, on the Q2.16 scale fields.
  function automatic int footprint_ways(bit p010, int scale_x, int scale_y);
    longint rows_q16, bytes_q16;
    int n;
    rows_q16 = 16 * longint'(scale_y) + 8 * longint'(scale_x) + 6 * ONE_Q16;
    n = int'((rows_q16 + 32 * ONE_Q16 - 1) / (32 * ONE_Q16));
    bytes_q16 = (128 * longint'(scale_x) + 2 * longint'(scale_y) + 16 * ONE_Q16) * (p010 ? 2 : 1);
    return (bytes_q16 <= 320 * ONE_Q16) ? n : n + 1;
  endfunction

  function automatic int popcount8(bit [7:0] value);
    int count = 0;
    for (int k = 0; k < 8; k++) count += value[k];
    return count;
  endfunction

  // The first rule of the configuration check that a bank breaks against a source record, or
  // an empty string for a legal bank.
  function automatic string config_error(kv_stream_config cfg, kv_src_config src);
    longint width_q16, height_q16;
    int bps;
    bps = src.p010 ? 2 : 1;
    width_q16 = longint'(src.width) * ONE_Q16;
    height_q16 = longint'(src.height) * ONE_Q16;
    if (cfg.out_w % 4 != 0 || cfg.out_w < 256 || cfg.out_w > 4096) return "out_w";
    if (cfg.out_h % 2 != 0 || cfg.out_h < 256 || cfg.out_h > 4096) return "out_h";
    if (cfg.scale_x < 'h4000 || cfg.scale_x > 'h20000) return "scale_x";
    if (cfg.scale_y < 'h4000 || cfg.scale_y > 'h20000) return "scale_y";
    if (longint'(cfg.crop_x) - 256 * longint'(cfg.margin_x) < 0 ||
        256 * longint'(cfg.crop_x) + longint'(cfg.scale_x) * cfg.out_w +
        ONE_Q16 * cfg.margin_x > width_q16)
      return "crop horizontal";
    if (longint'(cfg.crop_y) - 256 * longint'(cfg.margin_y) < 0 ||
        256 * longint'(cfg.crop_y) + longint'(cfg.scale_y) * cfg.out_h +
        ONE_Q16 * cfg.margin_y > height_q16)
      return "crop vertical";
    if (popcount8(cfg.way_mask) < footprint_ways(src.p010, cfg.scale_x, cfg.scale_y))
      return "way_mask";
    if (cfg.mshr_quota < 1 || cfg.mshr_quota > MSHR_COUNT || cfg.mshr_reserve > cfg.mshr_quota)
      return "mshr";
    if (cfg.rd_win_lo >= cfg.rd_win_hi) return "read window";
    if (cfg.wr_win_lo >= cfg.wr_win_hi) return "write window";
    if (cfg.dst_count < 1 || cfg.dst_count > 4 || cfg.dst_base % 256 != 0 ||
        cfg.dst_stride % 256 != 0 || cfg.dst_pitch % 256 != 0 ||
        cfg.dst_chroma_offset % 256 != 0 || cfg.dst_pitch < cfg.out_w * bps)
      return "destination";
    if (cfg.weight < 1) return "weight";
    if (cfg.preview && (cfg.bucket_depth < 1 || cfg.bucket_depth > 16 || cfg.bucket_period < 1))
      return "bucket";
    return "";
  endfunction

  function automatic int scale_bin(int scale);
    if (scale < 32768) return 0;
    if (scale < 65536) return 1;
    if (scale == 65536) return 2;
    if (scale < 98304) return 3;
    if (scale < 131072) return 4;
    return 5;
  endfunction

  // COVER POINTS
  covergroup kv_cg_rand_frame with function sample (bit p010, bit bicubic, bit preview, bit ext,
                                                    bit eis, bit rs, bit lock, bit aligned,
                                                    int scale_x_bin, int scale_y_bin,
                                                    bit margin_zero, int dst_count);
    coverpoint p010;
    coverpoint bicubic;
    coverpoint preview;
    coverpoint ext;
    coverpoint eis;
    coverpoint rs;
    coverpoint lock;
    coverpoint aligned;
    coverpoint margin_zero;
    coverpoint scale_x_bin {
      bins quarter = {0};
      bins below_one = {1};
      bins one = {2};
      bins above_one = {3};
      bins above_one_half = {4};
      bins two = {5};
    }
    coverpoint scale_y_bin {
      bins quarter = {0};
      bins below_one = {1};
      bins one = {2};
      bins above_one = {3};
      bins above_one_half = {4};
    }
    coverpoint dst_count {
      bins count[] = {[1:4]};
    }
    format_filter_class: cross p010, bicubic, preview;
  endgroup

  typedef enum int {
    EV_COMMIT_FOUR_RUNNING = 0,
    EV_SWITCH_EARLY = 1,
    EV_SWITCH_MIDDLE = 2,
    EV_SWITCH_LATE = 3,
    EV_SWITCH_VBLANK = 4,
    EV_SWITCH_SOF = 5,
    EV_RESET_IN_TRAFFIC = 6,
    EV_AT_QUOTA = 7,
    EV_OVERRUN_DROP = 8,
    EV_CONFIG_DROP = 9,
    EV_SKIPPED = 10,
    EV_OLD_RECORD_KEEPS_BANK = 11,
    EV_RANDOM_INIT_FOUR = 12
  } rand_event_e;

  covergroup kv_cg_rand_event with function sample (int point);
    coverpoint point {
      bins commit_four_running = {EV_COMMIT_FOUR_RUNNING};
      bins switch_early = {EV_SWITCH_EARLY};
      bins switch_middle = {EV_SWITCH_MIDDLE};
      bins switch_late = {EV_SWITCH_LATE};
      bins switch_vblank = {EV_SWITCH_VBLANK};
      bins switch_sof = {EV_SWITCH_SOF};
      bins reset_in_traffic = {EV_RESET_IN_TRAFFIC};
      bins at_quota = {EV_AT_QUOTA};
      bins overrun_drop = {EV_OVERRUN_DROP};
      bins config_drop = {EV_CONFIG_DROP};
      bins skipped = {EV_SKIPPED};
      bins old_record_keeps_bank = {EV_OLD_RECORD_KEEPS_BANK};
      bins random_init_four = {EV_RANDOM_INIT_FOUR};
    }
  endgroup

  // STREAM SETTINGS
  localparam int SCALE_FREE = 0;
  localparam int SCALE_X_ONE = 1;
  localparam int SCALE_Y_ONE = 2;
  localparam int SCALE_X_TWO = 3;
  localparam int SCALE_Y_HIGH = 4;

  class kv_rand_stream;
    // Source and room of the stream, set before randomize()
    int        src_width = 512;
    int        src_height = 384;
    bit        p010 = 0;
    int        line_time = 192;
    int        ways = 2;
    int        max_w = 320;
    int        max_h = 288;
    int        keep_preview = -1;  // 0 or 1 forces the class
    int        keep_ext = -1;  // 0 or 1 forces the trigger mode
    int        keep_trig_rows = -1;
    int        zero_margin = -1;  // 0 or 1 forces a zero margin on x or y, with stabilization on
    int        scale_x_min = 16384;  // Q2.16 range of the scales
    int        scale_x_max = 131072;
    int        scale_y_min = 16384;
    int        scale_y_max = 131072;
    int        keep_rd_timeout = -1;
    int        quota_max = 128;
    bit [39:0] src_lo;
    bit [39:0] src_hi;
    bit [39:0] out_region;

    rand bit preview;
    rand bit bicubic;
    rand bit eis_en;
    rand bit rs_en;
    rand bit horizon_lock;
    rand bit ext_trigger;
    rand bit aligned_size;
    rand int out_w;
    rand int out_h;
    rand int scale_x;
    rand int scale_y;
    int      margin_x;
    int      margin_y;
    int      scale_pick;
    rand int crop_x;
    rand int crop_y;
    rand bit wide_block;
    rand int weight;
    rand int bucket_depth;
    rand int bucket_period;
    rand int mshr_quota;
    rand int mshr_reserve;
    rand int trig_rows;
    rand int lead;
    rand int dst_count;
    rand int dst_offset;  // 256-byte units
    rand int pitch_pad;
    rand int chroma_pad;
    rand int stride_pad;
    rand bit wide_windows;
    rand int prod_timeout;
    rand int rd_timeout;
    rand int smooth_base;
    bit [15:0] smooth_coef[];

    constraint c_kept {
      zero_margin >= 0 -> eis_en;
      keep_preview == 0 -> !preview;
      keep_preview == 1 -> preview;
      keep_ext == 0 -> !ext_trigger;
      keep_ext == 1 -> ext_trigger;
      keep_trig_rows >= 0 -> trig_rows == keep_trig_rows;
      scale_x inside {[scale_x_min : scale_x_max]};
      scale_y inside {[scale_y_min : scale_y_max]};
      keep_rd_timeout >= 0 -> rd_timeout == keep_rd_timeout;
    }

    constraint c_size {
      out_w inside {[256 : max_w]};
      out_w % 4 == 0;
      out_h inside {[256 : max_h]};
      out_h % 2 == 0;
      aligned_size -> (out_w % 128 == 0 && out_h % 16 == 0);
      !aligned_size -> (out_w % 128 != 0 || out_h % 16 != 0);
    }

    constraint c_scale {
      scale_x inside {[16384 : 131072]};
      scale_y inside {[16384 : 131072]};
      scale_pick == SCALE_X_ONE -> scale_x == 65536;
      scale_pick == SCALE_Y_ONE -> scale_y == 65536;
      scale_pick == SCALE_X_TWO -> scale_x == 131072;
      scale_pick == SCALE_Y_HIGH -> scale_y == 98304;
    }

    constraint c_crop {
      crop_x inside {[0 : 256 * src_width]};
      crop_y inside {[0 : 256 * src_height]};
      crop_x >= 256 * margin_x;
      256 * crop_x + scale_x * out_w + 65536 * margin_x <= 65536 * src_width;
      crop_y >= 256 * margin_y;
      256 * crop_y + scale_y * out_h + 65536 * margin_y <= 65536 * src_height;
    }

    // F ways at most, with F as the cache section defines it
    constraint c_footprint {
      wide_block == ((128 * scale_x + 2 * scale_y + 16 * 65536) * (p010 ? 2 : 1) > 320 * 65536);
      16 * scale_y + 8 * scale_x + 6 * 65536 <= 32 * 65536 * (ways - wide_block);
    }

    constraint c_sched {
      weight inside {[1 : 255]};
      preview -> bucket_depth inside {[1 : 16]};
      !preview -> bucket_depth inside {[0 : 31]};
      preview -> bucket_period inside {[1 : 65535]};
      !preview -> bucket_period inside {[0 : 65535]};
      mshr_quota inside {[12 : 128]};
      mshr_quota <= quota_max;
      mshr_reserve inside {[0 : 24]};
      mshr_reserve <= mshr_quota;
    }

    constraint c_frame {
      trig_rows inside {[0 : src_height]};
      lead inside {[-3000 : 16 * line_time]};
      dst_count inside {[1 : 4]};
      dst_offset inside {[0 : 64]};
      pitch_pad inside {[0 : 2]};
      chroma_pad inside {[0 : 4]};
      stride_pad inside {[0 : 16]};
      prod_timeout == 0 || prod_timeout inside {[400000 : 16777215]};
      rd_timeout == 0 || rd_timeout inside {[60000 : 16777215]};
      smooth_base inside {[512 : 16384]};
    }

    // The solver favours bounds, so a zero margin is drawn here, about one time in forty.
    // Exact scales are drawn here too, because a uniform draw almost never lands on one. A
    // scale of 2.0 fills the source width, so it needs a zero horizontal margin, and in P010 it
    // leaves two ways only 0.625 down. A vertical scale of 1.5 fills the source height, so it
    // needs a zero vertical margin, and in P010 it leaves two ways only 1.1 across.
    function void pre_randomize();
      int draw;
      margin_x = ($urandom_range(0, 39) == 0 || zero_margin == 0) ? 0 : $urandom_range(1, 64);
      margin_y = ($urandom_range(0, 39) == 0 || zero_margin == 1) ? 0 : $urandom_range(1, 48);
      draw = $urandom_range(0, 7);
      scale_pick = SCALE_FREE;
      if (scale_x_min != 16384 || scale_x_max != 131072 || scale_y_min != 16384 || scale_y_max != 131072)
        return;
      if (draw == 0) scale_pick = SCALE_X_ONE;
      else if (draw == 1) scale_pick = SCALE_Y_ONE;
      else if (draw <= 3 && margin_x == 0 && src_width >= 512) scale_pick = SCALE_X_TWO;
      else if (draw <= 5 && margin_y == 0 && src_height >= 384) scale_pick = SCALE_Y_HIGH;
    endfunction

    // Low-pass table rising from the base to one.
    function void post_randomize();
      smooth_coef = new[8];
      foreach (smooth_coef[k]) smooth_coef[k] = 16'(smooth_base + ((65535 - smooth_base) * k * k) / 49);
    endfunction

    function kv_stream_config to_config(int source, bit [7:0] way_mask);
      kv_stream_config cfg;
      int bps;
      bps = p010 ? 2 : 1;
      cfg = new();
      cfg.enable = 1;
      cfg.source = source;
      cfg.preview = preview;
      cfg.bicubic = bicubic;
      cfg.eis_en = eis_en;
      cfg.rs_en = rs_en;
      cfg.horizon_lock = horizon_lock;
      cfg.ext_trigger = ext_trigger;
      cfg.out_w = out_w;
      cfg.out_h = out_h;
      cfg.scale_x = scale_x;
      cfg.scale_y = scale_y;
      cfg.margin_x = margin_x;
      cfg.margin_y = margin_y;
      cfg.crop_x = crop_x;
      cfg.crop_y = crop_y;
      cfg.weight = weight;
      cfg.bucket_depth = bucket_depth;
      cfg.bucket_period = bucket_period;
      cfg.way_mask = way_mask;
      cfg.mshr_quota = mshr_quota;
      cfg.mshr_reserve = mshr_reserve;
      cfg.trig_rows = trig_rows;
      cfg.lead = lead;
      cfg.prod_timeout = prod_timeout;
      cfg.rd_timeout = rd_timeout;
      foreach (smooth_coef[k]) cfg.smooth_coef[k] = smooth_coef[k];
      cfg.dst_pitch = ((out_w * bps + 255) / 256 + pitch_pad) * 256;
      cfg.dst_chroma_offset = 32'(((cfg.dst_pitch * out_h + 255) / 256 + chroma_pad) * 256);
      cfg.dst_stride = 32'(((cfg.dst_chroma_offset + cfg.dst_pitch * out_h / 2 + 255) / 256 +
                            stride_pad) * 256);
      cfg.dst_base = out_region + 40'(256 * dst_offset);
      cfg.dst_count = dst_count;
      cfg.wr_win_lo = cfg.dst_base - (wide_windows ? 40'h1000 : 40'h0);
      cfg.wr_win_hi = cfg.dst_base + 40'(cfg.dst_stride) * dst_count + (wide_windows ? 40'h1_0000 : 40'h0);
      cfg.rd_win_lo = src_lo - (wide_windows ? 40'h1_0000 : 40'h0);
      cfg.rd_win_hi = src_hi + (wide_windows ? 40'h1_0000 : 40'h0);
      return cfg;
    endfunction
  endclass

  // Break one rule of the configuration check; returns the rule as config_error() names it.
  function automatic string break_rule(kv_stream_config cfg, kv_src_config src, int kind);
    int bps;
    bps = src.p010 ? 2 : 1;
    case (kind)
      0: cfg.out_w = cfg.out_w + 2;
      1: cfg.out_h = cfg.out_h + 1;
      2: cfg.out_w = 252;
      3: cfg.scale_x = 'h20001;
      4: cfg.scale_y = 'h3FFF;
      5: cfg.crop_x = 256 * src.width - (cfg.scale_x * cfg.out_w) / 256 - 256 * cfg.margin_x + 1;
      6: cfg.crop_y = 256 * cfg.margin_y - 1;
      7: begin
        while (cfg.way_mask != 0 &&
               popcount8(cfg.way_mask) >= footprint_ways(src.p010, cfg.scale_x, cfg.scale_y))
          cfg.way_mask = cfg.way_mask & (cfg.way_mask - 8'd1);
      end
      8: cfg.mshr_quota = 0;
      9: cfg.mshr_reserve = cfg.mshr_quota + 1;
      10: cfg.mshr_quota = 129;
      11: cfg.rd_win_lo = cfg.rd_win_hi;
      12: cfg.wr_win_hi = cfg.wr_win_lo;
      13: cfg.dst_count = 0;
      14: cfg.dst_base = cfg.dst_base + 64;
      15: cfg.dst_pitch = ((cfg.out_w * bps) / 256) * 256 - ((cfg.out_w * bps) % 256 == 0 ? 256 : 0);
      16: cfg.weight = 0;
      17: begin
        cfg.preview = 1;
        cfg.bucket_depth = 17;
      end
      default: begin
        cfg.preview = 1;
        cfg.bucket_depth = 4;
        cfg.bucket_period = 0;
      end
    endcase
    return config_error(cfg, src);
  endfunction

  // ENVIRONMENT
  class kv_rand_env;
    rand int lat_min;
    rand int lat_spread;
    rand int b_lat_min;
    rand int b_lat_spread;
    rand int ar_ready_pct;
    rand int aw_ready_pct;
    rand int w_ready_pct;
    rand int r_valid_pct;
    rand int b_valid_pct;
    rand int imu_delay_max;
    rand int imu_gaps;
    rand int imu_bursts;
    rand int stalls;
    int gap_at[];
    int gap_len[];
    int burst_at[];
    int burst_len[];
    int stall_source[];
    int stall_from[];
    int stall_len[];

    constraint c_axi {
      lat_min inside {[20 : 250]};
      lat_spread inside {[0 : 150]};
      b_lat_min inside {[1 : 100]};
      b_lat_spread inside {[0 : 200]};
      ar_ready_pct inside {[40 : 100]};
      aw_ready_pct inside {[40 : 100]};
      w_ready_pct inside {[40 : 100]};
      r_valid_pct inside {[40 : 100]};
      b_valid_pct inside {[40 : 100]};
    }

    constraint c_sources {
      imu_delay_max inside {[0 : 20]};
      imu_gaps inside {[0 : 3]};
      imu_bursts inside {[0 : 3]};
      stalls inside {[0 : 2]};
    }

    // Gaps and bursts fall in the first 300,000 cycles, stalls in the first 250,000.
    function void post_randomize();
      gap_at = new[imu_gaps];
      gap_len = new[imu_gaps];
      burst_at = new[imu_bursts];
      burst_len = new[imu_bursts];
      stall_source = new[stalls];
      stall_from = new[stalls];
      stall_len = new[stalls];
      foreach (gap_at[k]) begin
        gap_at[k] = $urandom_range(40, 2400);
        gap_len[k] = $urandom_range(1, 6);
      end
      foreach (burst_at[k]) begin
        burst_at[k] = $urandom_range(40, 2400);
        burst_len[k] = $urandom_range(2, 8);
      end
      foreach (stall_from[k]) begin
        stall_source[k] = k % 2;
        stall_from[k] = $urandom_range(10000, 250000);
        stall_len[k] = $urandom_range(500, 6000);
      end
    endfunction

    function void apply(kv_axi_mem mem, kv_imu_gen imu, kv_producer producer[2]);
      mem.lat_min = lat_min;
      mem.lat_max = lat_min + lat_spread;
      mem.b_lat_min = b_lat_min;
      mem.b_lat_max = b_lat_min + b_lat_spread;
      mem.ar_ready_pct = ar_ready_pct;
      mem.aw_ready_pct = aw_ready_pct;
      mem.w_ready_pct = w_ready_pct;
      mem.r_valid_pct = r_valid_pct;
      mem.b_valid_pct = b_valid_pct;
      imu.delay_max = imu_delay_max;
      foreach (gap_at[k]) imu.add_gap(gap_at[k], gap_len[k]);
      foreach (burst_at[k]) imu.add_burst(burst_at[k], burst_len[k]);
      foreach (stall_from[k]) producer[stall_source[k]].stall(stall_from[k], stall_len[k]);
    endfunction

    function string describe();
      return $sformatf("read latency %0d to %0d, write response %0d to %0d, ready AR %0d AW %0d W %0d, valid R %0d B %0d percent, IMU jitter %0d, gaps %0d, bursts %0d, stalls %0d",
                       lat_min, lat_min + lat_spread, b_lat_min, b_lat_min + b_lat_spread,
                       ar_ready_pct, aw_ready_pct, w_ready_pct, r_valid_pct, b_valid_pct,
                       imu_delay_max, imu_gaps, imu_bursts, stalls);
    endfunction
  endclass

  // BANK MODEL
  // A commit of a source bank, with the frames the producer writes under it.
  class kv_src_commit;
    longint       cycle;
    int           gen;
    kv_src_config cfg;
    kv_frame_set  images;
  endclass

  // A commit of a stream bank, waiting for a frame begin.
  class kv_stream_commit;
    longint          cycle;
    int              gen;
    kv_stream_config cfg;
  endclass

  // Predicts from the commits the test made which bank and which source settings each frame
  // runs with, following the frame begin rules, and checks the bank against the record.
  class kv_bank_model extends kv_frame_rule;
    kv_scoreboard    sb;
    kv_src_commit    commits[2][$];
    int              gen[2];
    kv_stream_commit pending[4][$];  // in commit order; the last is the register block's pending bank
    kv_stream_config active[4];
    int              old_bank_frames = 0;
    int              late_commit_frames = 0;  // begins with a commit two or fewer cycles before
    kv_cg_rand_frame frame_cover;

    function new(kv_scoreboard sb);
      this.sb = sb;
      if (sb.ways == null) sb.ways = new();
      frame_cover = new();
      reset();
    endfunction

    function void reset();
      foreach (commits[s]) begin
        commits[s].delete();
        gen[s] = 0;
      end
      foreach (pending[n]) begin
        pending[n].delete();
        active[n] = null;
      end
    endfunction

    // One COMMIT write whose access phase was in the given cycle.
    function void commit(bit [3:0] streams, kv_stream_config cfg[4], kv_src_config src[2],
                         kv_frame_set images[2], longint cycle);
      bit selected[2];
      selected[0] = 0;
      selected[1] = 0;
      for (int n = 0; n < 4; n++) if (streams[n]) selected[cfg[n].source] = 1;
      for (int s = 0; s < 2; s++)
        if (selected[s]) begin
          kv_src_commit entry;
          gen[s] = (gen[s] + 1) % 256;
          entry = new();
          entry.cycle = cycle;
          entry.gen = gen[s];
          entry.cfg = src[s];
          entry.images = images[s];
          commits[s].push_back(entry);
        end
      for (int n = 0; n < 4; n++)
        if (streams[n]) begin
          kv_stream_commit entry;
          entry = new();
          entry.cfg = cfg[n];
          entry.gen = gen[cfg[n].source];
          entry.cycle = cycle;
          pending[n].push_back(entry);
          sb.ways.commit(n, cfg[n], config_error(cfg[n], src[cfg[n].source]) == "" &&
                         lens_error(cfg[n], src[cfg[n].source], 1) == "");
        end

      // A legal bank must not meet the claims of the other streams, or it would be refused.
      for (int n = 0; n < 4; n++)
        if (streams[n] && sb.ways.pending_legal[n]) begin
          string why;
          why = sb.ways.refusal(n, cfg[n]);
          kv_report::check(why == "", $sformatf("stream %0d drawn a bank that the claim rules refuse: %s",
                                                n, why));
        end
    endfunction

    // The source bank of a frame whose SOF was in the given cycle: a commit in the SOF cycle
    // or the cycle after still reaches it.
    function kv_src_commit record_commit(int s, longint sof_cycle);
      kv_src_commit found;
      found = null;
      for (int k = 0; k < commits[s].size(); k++)
        if (commits[s][k].cycle <= sof_cycle + 1) found = commits[s][k];
      return found;
    endfunction

    static function bit older(int record_gen, int pending_gen);
      int diff;
      diff = (pending_gen - record_gen + 256) % 256;
      return diff >= 1 && diff <= 127;
    endfunction

    // The bank a begin checks is the one pending three or more cycles before o_frame_start: a
    // commit in that window restarts the begin, and a later one waits for the next frame while
    // the pulse still copies the checked bank.
    virtual function void begin_frame(int n, frame_t record, longint cycle, kv_frame_state frame);
      int s;
      int checked;
      longint sof_cycle;
      kv_producer prod;
      kv_src_commit source_bank;
      kv_stream_commit candidate;
      string rule;
      checked = -1;
      for (int k = 0; k < pending[n].size(); k++) if (pending[n][k].cycle <= cycle - 3) checked = k;
      // replaced before this begin
      for (int k = 0; k < checked; k++) void'(pending[n].pop_front());
      candidate = (checked >= 0) ? pending[n][0] : null;
      if (pending[n].size() > ((checked >= 0) ? 1 : 0)) late_commit_frames++;
      s = (candidate != null) ? candidate.cfg.source : (active[n] != null) ? active[n].source : 0;
      prod = sb.producer[s];
      sof_cycle = -1;
      foreach (prod.frames[k])
        if (prod.frames[k].buffer == record.src_buf && 64'(prod.frames[k].stamp) == record.sof_stamp)
          sof_cycle = prod.frames[k].sof_cycle;
      if (sof_cycle < 0) begin
        kv_report::error($sformatf("stream %0d began on buffer %0d stamp %0d, which source %0d never started",
                                   n, record.src_buf, record.sof_stamp, s));
        return;
      end
      source_bank = record_commit(s, sof_cycle);
      if (source_bank == null) begin
        kv_report::error($sformatf("stream %0d began on a frame of source %0d that predates every commit",
                                   n, s));
        return;
      end
      if (candidate != null) begin
        if (!older(source_bank.gen, candidate.gen)) begin
          active[n] = candidate.cfg;
          void'(pending[n].pop_front());
        end else old_bank_frames++;
      end
      frame.cfg = active[n];
      frame.src = source_bank.cfg;
      frame.images = source_bank.images;
      sb.active_cfg[n] = active[n];
      if (frame.cfg == null) return;
      rule = config_error(frame.cfg, frame.src);
      kv_report::check(rule == "",
                       $sformatf("stream %0d began frame %0d with a bank that breaks the %s rule",
                                 n, record.frame_id, rule));
      frame_cover.sample(frame.src.p010, frame.cfg.bicubic, frame.cfg.preview, frame.cfg.ext_trigger,
                         frame.cfg.eis_en, frame.cfg.rs_en, frame.cfg.horizon_lock,
                         frame.cfg.out_w % 128 == 0 && frame.cfg.out_h % 16 == 0,
                         scale_bin(frame.cfg.scale_x), scale_bin(frame.cfg.scale_y),
                         frame.cfg.margin_x == 0 || frame.cfg.margin_y == 0, frame.cfg.dst_count);
    endfunction
  endclass

  // PORT CHECKS
  // Reads outstanding per ARID against the stream's MSHR quota, and every read inside the
  // buffer of the source frame its stream runs.
  class kv_port_check;
    virtual kv_axi_if vif;
    kv_scoreboard     sb;
    kv_axi_mem        mem;
    int               outstanding[4];
    int               peak[4];
    int               at_quota[4];
    int               total = 0;
    int               peak_total = 0;
    int               reads = 0;

    function new(virtual kv_axi_if vif, kv_scoreboard sb, kv_axi_mem mem);
      this.vif = vif;
      this.sb = sb;
      this.mem = mem;
      clear();
      foreach (peak[n]) begin
        peak[n] = 0;
        at_quota[n] = 0;
      end
    endfunction

    function void clear();
      foreach (outstanding[n]) outstanding[n] = 0;
      total = 0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        sample();
      end
    endtask

    function void sample();
      if (mem.in_reset) begin
        clear();
        return;
      end
      // A read that issues at the edge of another read's last beat still holds its MSHR.
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) read_issued(int'(vif.arid), vif.araddr);
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1) begin
        int id;
        id = int'(vif.rid);
        if (outstanding[id] == 0)
          kv_report::error($sformatf("last read beat of ID %0d with no read outstanding", id));
        else begin
          outstanding[id]--;
          total--;
        end
      end
    endfunction

    function void read_issued(int id, bit [39:0] addr);
      kv_frame_state frame;
      bit [39:0] lo, hi;
      outstanding[id]++;
      total++;
      reads++;
      if (outstanding[id] > peak[id]) peak[id] = outstanding[id];
      if (total > peak_total) peak_total = total;
      kv_report::check(total <= MSHR_COUNT,
                       $sformatf("%0d reads outstanding, more than the %0d MSHRs", total, MSHR_COUNT));
      frame = sb.current[id];
      if (frame == null || frame.cfg == null || frame.src == null) begin
        kv_report::error($sformatf("read of ID %0d at 0x%010h with no frame running", id, addr));
        return;
      end
      if (outstanding[id] == frame.cfg.mshr_quota) at_quota[id]++;
      kv_report::check(outstanding[id] <= frame.cfg.mshr_quota,
                       $sformatf("ID %0d has %0d reads outstanding, quota %0d", id,
                                 outstanding[id], frame.cfg.mshr_quota));
      lo = frame.src.buffer_base(int'(frame.record.src_buf));
      hi = lo + 40'(frame.src.chroma_offset) + 40'(frame.src.pitch) * (frame.src.height / 2);
      kv_report::check(addr >= lo && addr + 64 <= hi,
                       $sformatf("ID %0d read 0x%010h outside buffer %0d of its source frame (0x%010h to 0x%010h)",
                                 id, addr, frame.record.src_buf, lo, hi));
    endfunction

    function string describe();
      return $sformatf("reads %0d, peak outstanding %0d %0d %0d %0d (total %0d), reads at quota %0d %0d %0d %0d",
                       reads, peak[0], peak[1], peak[2], peak[3], peak_total, at_quota[0],
                       at_quota[1], at_quota[2], at_quota[3]);
    endfunction
  endclass

  // LENS TABLES
  // Ways that a mask needs for a footprint bound F, in the lens rules and the lens tests
  // (Frames, Configuration check, way_mask).
  function automatic int lens_ways_needed(int bound);
    return bound;
  endfunction

  // The lens rules of the configuration check (Frames) that a stream bank breaks against a
  // source bank with its table, one name each: incomplete table, a stretch value over 0x8000,
  // B over 704, a crop edge at rest moved outside the source, a way mask too small for the
  // lensed F.
  function automatic string lens_error(kv_stream_config cfg, kv_src_config src, bit complete);
    string broken;
    real ex, ey;
    broken = "";
    if (!src.lens_en || src.lens == null) return broken;
    if (!complete) broken = {broken, " incomplete"};
    for (int k = 0; k < 4; k++)
      if (src.lens.stretch(k) > 16'h8000) begin
        broken = {broken, " stretch"};
        break;
      end
    if (cfg.footprint_bytes(src) > 704.0) broken = {broken, " B"};
    if (!cfg.lens_crop_inside(src, ex, ey)) broken = {broken, " crop"};
    if (popcount8(cfg.way_mask) < lens_ways_needed(cfg.footprint_bound(src))) broken = {broken, " mask"};
    return broken;
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom_range(0, 1_000_000)) / 1_000_000.0;
  endfunction

  // A random table for a source: zero, a radial lens (barrel or pincushion) about a principal
  // point near the center, a constant shift, or two smooth waves.
  function automatic kv_geom_pkg::kv_lens_table draw_lens_table(int width, int height,
                                                                output string shape);
    kv_geom_pkg::kv_lens_table lens;
    int pick;
    lens = new();
    pick = $urandom_range(0, 9);
    if (pick == 0) shape = "zero";
    else if (pick <= 5) begin
      real f, k1, k2, cx, cy;
      f = real'(width) * uniform(0.55, 1.2);
      k1 = uniform(-0.12, 0.08);
      k2 = uniform(0.0, 0.02);
      cx = (width - 1) / 2.0 + uniform(-8.0, 8.0);
      cy = (height - 1) / 2.0 + uniform(-8.0, 8.0);
      lens.radial(width, height, f, cx, cy, k1, k2);
      shape = $sformatf("radial f %.0f k1 %.3f k2 %.3f", f, k1, k2);
    end else if (pick <= 7) begin
      int dx, dy;
      dx = $urandom_range(0, 12 * 32) - 6 * 32;
      dy = $urandom_range(0, 8 * 32) - 4 * 32;
      foreach (lens.dx[k]) begin
        lens.dx[k] = dx;
        lens.dy[k] = dy;
      end
      shape = $sformatf("shift %.2f %.2f", dx / 32.0, dy / 32.0);
    end else begin
      real amplitude_x, amplitude_y, fa, fb, phase;
      amplitude_x = uniform(0.0, 8.0);
      amplitude_y = uniform(0.0, 8.0);
      fa = uniform(0.0, 2.0);
      fb = uniform(0.0, 2.0);
      phase = uniform(0.0, 6.2832);
      for (int b = 0; b < kv_geom_pkg::LENS_ROWS; b++)
        for (int a = 0; a < kv_geom_pkg::LENS_COLS; a++) begin
          real angle;
          angle = 6.2832 * (fa * a / 32.0 + fb * b / 16.0) + phase;
          lens.dx[kv_geom_pkg::LENS_COLS*b+a] = kv_geom_pkg::kv_lens_table::saturate(amplitude_x * $sin(angle));
          lens.dy[kv_geom_pkg::LENS_COLS*b+a] = kv_geom_pkg::kv_lens_table::saturate(amplitude_y * $cos(angle));
        end
      shape = $sformatf("waves %.2f %.2f", amplitude_x, amplitude_y);
    end
    return lens;
  endfunction

  // The table with every offset scaled, to the nearest step.
  function automatic kv_geom_pkg::kv_lens_table scaled_lens(kv_geom_pkg::kv_lens_table lens,
                                                            real factor);
    kv_geom_pkg::kv_lens_table scaled;
    scaled = new();
    foreach (lens.dx[k]) begin
      scaled.dx[k] = int'($floor(lens.dx[k] * factor + 0.5));
      scaled.dy[k] = int'($floor(lens.dy[k] * factor + 0.5));
    end
    return scaled;
  endfunction

  // A source bank with a drawn table that every given stream bank accepts: the table is halved
  // until the lens rules pass for all of them, and a zero table is taken after six halvings.
  function automatic kv_src_config fit_lens(kv_src_config src, kv_geom_pkg::kv_lens_table lens,
                                            bit enable, kv_stream_config streams[$],
                                            output real factor);
    kv_src_config bank;
    factor = 1.0;
    for (int halving = 0; halving <= 7; halving++) begin
      bit legal;
      bank = src.copy();
      if (halving == 7) begin
        factor = 0.0;
        bank.set_lens(scaled_lens(lens, 0.0), enable);
        return bank;
      end
      bank.set_lens(scaled_lens(lens, factor), enable);
      legal = 1;
      foreach (streams[k]) if (lens_error(streams[k], bank, 1) != "") legal = 0;
      if (legal) return bank;
      factor = factor / 2.0;
    end
    return bank;
  endfunction

endpackage
