// Register map and bank field layout of the register block.
package kv_regs_pkg;
  import kv_pkg::*;

  localparam int WORD_W = APB_DATA_W;
  localparam int STRB_W = APB_DATA_W / 8;
  localparam logic [WORD_W-1:0] ID_VALUE = 32'h4B56_0100;

  // BLOCK BASES (byte address bits 11:7)
  localparam logic [4:0] PAGE_GLOBAL = 5'h00;  // 0x000..0x07F
  localparam logic [3:0] BLOCK_IMU = 4'h1;  // 0x100..0x1FF, address bits 11:8
  localparam logic [4:0] PAGE_SRC_SHADOW = 5'h04;  // 0x200..0x27F
  localparam logic [4:0] PAGE_SRC_ACTIVE = 5'h05;  // 0x280..0x2FF
  localparam logic [4:0] PAGE_LENS = 5'h06;  // 0x300..0x37F
  localparam logic [2:0] BLOCK_STM_SHADOW = 3'h2;  // 0x400..0x5FF, address bits 11:9
  localparam logic [2:0] BLOCK_STM_ACTIVE = 3'h3;  // 0x600..0x7FF
  localparam logic [4:0] PAGE_STATUS = 5'h10;  // 0x800..0x87F
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [4:0] PAGE_LL_SHADOW = 5'h12;  // 0x900..0x97F
  localparam logic [4:0] PAGE_LL_ACTIVE = 5'h13;  // 0x980..0x9FF
  /* verilator lint_on UNUSEDPARAM */

  // GLOBAL WORDS (byte address bits 6:2)
  localparam logic [4:0] GLB_ID = 5'h00;
  localparam logic [4:0] GLB_COMMIT = 5'h01;
  localparam logic [4:0] GLB_ABORT = 5'h02;
  localparam logic [4:0] GLB_IRQ_STATUS = 5'h04;
  localparam logic [4:0] GLB_IRQ_ENABLE = 5'h05;
  localparam logic [4:0] GLB_GAP_COUNT = 5'h08;
  localparam logic [4:0] GLB_EARLY_COUNT = 5'h09;
  localparam logic [4:0] GLB_GIVEUP_COUNT = 5'h0A;
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [4:0] GLB_SPAN_COUNT = 5'h0B;
  /* verilator lint_on UNUSEDPARAM */

  localparam int COMMIT_SRC_LSB = 8;

  // INTERRUPT BITS
  localparam int IRQ_W = 10;
  localparam int IRQ_DONE_LSB = 0;
  localparam int IRQ_DROP_LSB = 4;
  localparam int IRQ_GAP = 8;
  localparam int IRQ_GIVEUP = 9;

  // IMU WORDS (byte address bits 7:2)
  localparam logic [5:0] IMU_BIAS_X = 6'h00;
  localparam logic [5:0] IMU_BIAS_Y = 6'h01;
  localparam logic [5:0] IMU_BIAS_Z = 6'h02;
  localparam logic [5:0] IMU_GROUP_DELAY = 6'h03;
  localparam logic [5:0] IMU_GAP_LIMIT = 6'h04;
  localparam logic [5:0] IMU_TICK_SCALE = 6'h05;
  localparam logic [5:0] IMU_GIVEUP_LIMIT = 6'h06;
  localparam logic [5:0] IMU_MOUNT_BASE = 6'h08;  // source s at 0x08 + 0x10 s
  localparam int MOUNT_STRIDE = 16;
  localparam int MOUNT_ELEMS = 9;
  localparam int MOUNT_W = 18;
  localparam logic [MOUNT_W-1:0] MOUNT_ONE = 18'h1_0000;  // 1.0 in Q2.16

  // SOURCE WORDS (byte address bits 5:2)
  localparam logic [3:0] SRC_BASE_L = 4'h0;
  localparam logic [3:0] SRC_BASE_H = 4'h1;
  localparam logic [3:0] SRC_STRIDE = 4'h2;
  localparam logic [3:0] SRC_SIZE = 4'h3;
  localparam logic [3:0] SRC_LAYOUT = 4'h4;
  localparam logic [3:0] SRC_CHROMA = 4'h5;
  localparam logic [3:0] SRC_LINE_TIME = 4'h6;
  localparam logic [3:0] SRC_EXPOSURE = 4'h7;
  localparam logic [3:0] SRC_FX = 4'h8;
  localparam logic [3:0] SRC_FY = 4'h9;
  localparam logic [3:0] SRC_CX = 4'hA;
  localparam logic [3:0] SRC_CY = 4'hB;
  localparam logic [3:0] SRC_GEN = 4'hC;  // active view only
  localparam logic [3:0] SRC_LENS_X = 4'hD;
  localparam logic [3:0] SRC_LENS_Y = 4'hE;
  localparam logic [3:0] SRC_LENS_PAD = 4'hF;

  localparam int SIZE_HEIGHT_LSB = 16;
  localparam int LAYOUT_RING_LSB = 16;
  localparam int LAYOUT_FORMAT = 24;
  localparam int LENS_EN_BIT = 31;
  localparam int LENS_BANK_LSB = 16;

  // LENS WINDOW WORDS (byte address bits 4:2, source in bit 5)
  localparam logic [2:0] LENS_INDEX = 3'h0;
  localparam logic [2:0] LENS_DATA = 3'h1;
  localparam logic [2:0] LENS_STATUS = 3'h2;
  localparam logic [2:0] LENS_STRETCH_X = 3'h3;
  localparam logic [2:0] LENS_STRETCH_Y = 3'h4;

  localparam int LENS_ST_READY = 0;
  localparam int LENS_ST_WRITTEN = 1;
  localparam int LENS_ST_COMPLETE = 2;
  localparam int LENS_ST_SHADOW_LSB = 4;
  localparam int LENS_ST_PENDING_LSB = 8;
  localparam int LENS_ST_PENDING_VALID = 10;
  localparam int LENS_ST_ACTIVE_LSB = 12;
  localparam int LENS_ST_HELD_LSB = 16;

  // STREAM WORDS (byte address bits 6:2)
  localparam logic [4:0] STM_CTRL = 5'h00;
  localparam logic [4:0] STM_OUT_SIZE = 5'h01;
  localparam logic [4:0] STM_CROP_X = 5'h02;
  localparam logic [4:0] STM_CROP_Y = 5'h03;
  localparam logic [4:0] STM_SCALE_X = 5'h04;
  localparam logic [4:0] STM_SCALE_Y = 5'h05;
  localparam logic [4:0] STM_MARGIN = 5'h06;
  localparam logic [4:0] STM_SCHED = 5'h07;
  localparam logic [4:0] STM_CACHE = 5'h08;
  localparam logic [4:0] STM_RD_WIN_LO_L = 5'h09;
  localparam logic [4:0] STM_RD_WIN_LO_H = 5'h0A;
  localparam logic [4:0] STM_RD_WIN_HI_L = 5'h0B;
  localparam logic [4:0] STM_RD_WIN_HI_H = 5'h0C;
  localparam logic [4:0] STM_WR_WIN_LO_L = 5'h0D;
  localparam logic [4:0] STM_WR_WIN_LO_H = 5'h0E;
  localparam logic [4:0] STM_WR_WIN_HI_L = 5'h0F;
  localparam logic [4:0] STM_WR_WIN_HI_H = 5'h10;
  localparam logic [4:0] STM_DST_BASE_L = 5'h11;
  localparam logic [4:0] STM_DST_BASE_H = 5'h12;
  localparam logic [4:0] STM_DST_STRIDE = 5'h13;
  localparam logic [4:0] STM_DST_LAYOUT = 5'h14;
  localparam logic [4:0] STM_DST_CHROMA = 5'h15;
  localparam logic [4:0] STM_TRIG_ROWS = 5'h16;
  localparam logic [4:0] STM_LEAD = 5'h17;
  localparam logic [4:0] STM_PROD_TIMEOUT = 5'h18;
  localparam logic [4:0] STM_RD_TIMEOUT = 5'h19;
  localparam logic [4:0] STM_SMOOTH0 = 5'h1A;
  localparam logic [4:0] STM_SMOOTH1 = 5'h1B;
  localparam logic [4:0] STM_SMOOTH2 = 5'h1C;
  localparam logic [4:0] STM_SMOOTH3 = 5'h1D;

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_SOURCE = 4;
  localparam int CTRL_EIS = 8;
  localparam int CTRL_RS = 9;
  localparam int CTRL_HORIZON = 10;
  localparam int CTRL_INTERP = 12;
  localparam int CTRL_CLASS = 13;
  localparam int CTRL_TRIGGER = 14;
  localparam int SCHED_DEPTH_LSB = 8;
  localparam int SCHED_PERIOD_LSB = 16;
  localparam int CACHE_QUOTA_LSB = 8;
  localparam int CACHE_RESERVE_LSB = 16;
  localparam int ADDR_HI_W = ADDR_W - 32;

  // LATE-LATCH WORDS (byte address bits 4:2, stream in bits 6:5)
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [2:0] LL_CTRL = 3'h0;
  localparam logic [2:0] LL_OFFSET = 3'h1;
  localparam logic [2:0] LL_STEP = 3'h2;
  localparam logic [2:0] LL_LEAD = 3'h3;
  localparam logic [2:0] LL_SPAN = 3'h4;
  localparam logic [2:0] LL_BUDGET = 3'h5;
  localparam int LL_CTRL_ENABLE = 0;
  /* verilator lint_on UNUSEDPARAM */

  // STATUS WORDS (byte address bits 4:2)
  localparam logic [2:0] STS_STATUS = 3'h0;
  localparam logic [2:0] STS_FRAMES_DONE = 3'h1;
  localparam logic [2:0] STS_FRAMES_DROPPED = 3'h2;
  localparam logic [2:0] STS_FRAMES_SKIPPED = 3'h3;
  localparam logic [2:0] STS_CLAMP_COUNT = 3'h4;
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [2:0] STS_BUDGET_COUNT = 3'h5;
  /* verilator lint_on UNUSEDPARAM */
  localparam int STATUS_ERROR_LSB = 8;
  localparam int COUNT_W = 32;

  // BYTE LANES
  function automatic logic [WORD_W-1:0] lane_mask(input logic [STRB_W-1:0] strb);
    logic [WORD_W-1:0] mask;
    for (int lane = 0; lane < STRB_W; lane++) begin
      mask[lane*8+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  function automatic logic [WORD_W-1:0] merge_lanes(input logic [WORD_W-1:0] old_word,
                                                    input logic [WORD_W-1:0] new_word,
                                                    input logic [STRB_W-1:0] strb);
    logic [WORD_W-1:0] mask;
    mask = lane_mask(strb);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // IMU BANK
  function automatic logic imu_mapped(input logic [5:0] index);
    logic [5:0] offset;
    offset = index - IMU_MOUNT_BASE;
    if (index <= IMU_GIVEUP_LIMIT) begin
      return 1'b1;
    end
    if (index < IMU_MOUNT_BASE) begin
      return 1'b0;
    end
    return (offset[3:0] < 4'(MOUNT_ELEMS)) && (int'(offset[5:4]) < NUM_SOURCES);
  endfunction

  function automatic logic [WORD_W-1:0] imu_read(input imu_cfg_t cfg, input logic [5:0] index);
    logic [WORD_W-1:0] word;
    logic [5:0] offset;
    word   = '0;
    offset = index - IMU_MOUNT_BASE;
    case (index)
      IMU_BIAS_X: word = cfg.bias[0];
      IMU_BIAS_Y: word = cfg.bias[1];
      IMU_BIAS_Z: word = cfg.bias[2];
      IMU_GROUP_DELAY: word = cfg.group_delay;
      IMU_GAP_LIMIT: word = cfg.gap_limit;
      IMU_TICK_SCALE: word = cfg.tick_scale;
      IMU_GIVEUP_LIMIT: word[23:0] = cfg.giveup_limit;
      default: begin
        for (int s = 0; s < NUM_SOURCES; s++) begin
          for (int k = 0; k < MOUNT_ELEMS; k++) begin
            if (index >= IMU_MOUNT_BASE && offset == 6'(s * MOUNT_STRIDE + k)) begin
              word[MOUNT_W-1:0] = cfg.mount[s][k];
            end
          end
        end
      end
    endcase
    return word;
  endfunction

  function automatic imu_cfg_t imu_write(input imu_cfg_t cfg, input logic [5:0] index,
                                         input logic [WORD_W-1:0] word);
    imu_cfg_t next;
    logic [5:0] offset;
    next   = cfg;
    offset = index - IMU_MOUNT_BASE;
    case (index)
      IMU_BIAS_X: next.bias[0] = word;
      IMU_BIAS_Y: next.bias[1] = word;
      IMU_BIAS_Z: next.bias[2] = word;
      IMU_GROUP_DELAY: next.group_delay = word;
      IMU_GAP_LIMIT: next.gap_limit = word;
      IMU_TICK_SCALE: next.tick_scale = word;
      IMU_GIVEUP_LIMIT: next.giveup_limit = word[23:0];
      default: begin
        for (int s = 0; s < NUM_SOURCES; s++) begin
          for (int k = 0; k < MOUNT_ELEMS; k++) begin
            if (index >= IMU_MOUNT_BASE && offset == 6'(s * MOUNT_STRIDE + k)) begin
              next.mount[s][k] = word[MOUNT_W-1:0];
            end
          end
        end
      end
    endcase
    return next;
  endfunction

  function automatic imu_cfg_t imu_reset();
    imu_cfg_t cfg;
    cfg = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      cfg.mount[s][0] = MOUNT_ONE;
      cfg.mount[s][4] = MOUNT_ONE;
      cfg.mount[s][8] = MOUNT_ONE;
    end
    return cfg;
  endfunction

  // SOURCE BANK
  // The table's completion and stretch travel with the bank but have no register.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [WORD_W-1:0] src_read(input src_cfg_t cfg, input logic [3:0] index);
    logic [WORD_W-1:0] word;
    word = '0;
    case (index)
      SRC_BASE_L: word = cfg.base[31:0];
      SRC_BASE_H: word[ADDR_HI_W-1:0] = cfg.base[ADDR_W-1:32];
      SRC_STRIDE: word = cfg.buf_stride;
      SRC_SIZE: begin
        word[SRC_X_W-1:0] = cfg.width;
        word[SIZE_HEIGHT_LSB+:SRC_Y_W] = cfg.height;
      end
      SRC_LAYOUT: begin
        word[PITCH_W-1:0] = cfg.pitch;
        word[LAYOUT_RING_LSB+:3] = cfg.ring_count;
        word[LAYOUT_FORMAT] = cfg.format;
      end
      SRC_CHROMA: word = cfg.chroma_offset;
      SRC_LINE_TIME: word = cfg.line_time;
      SRC_EXPOSURE: word = cfg.exposure;
      SRC_FX: word = cfg.fx;
      SRC_FY: word = cfg.fy;
      SRC_CX: word = cfg.cx;
      SRC_CY: word = cfg.cy;
      SRC_LENS_X: begin
        word[LENS_SCALE_W-1:0] = cfg.lens_scale_x;
        word[LENS_EN_BIT] = cfg.lens_en;
      end
      SRC_LENS_Y: word[LENS_SCALE_W-1:0] = cfg.lens_scale_y;
      SRC_LENS_PAD: begin
        word[LENS_PAD_W-1:0] = cfg.lens_row_pad;
        word[LENS_BANK_LSB+:LENS_BANK_W] = cfg.lens_bank;
      end
      default: word = '0;
    endcase
    return word;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic src_cfg_t src_write(input src_cfg_t cfg, input logic [3:0] index,
                                         input logic [WORD_W-1:0] word);
    src_cfg_t next;
    next = cfg;
    case (index)
      SRC_BASE_L:    next.base[31:0] = word;
      SRC_BASE_H:    next.base[ADDR_W-1:32] = word[ADDR_HI_W-1:0];
      SRC_STRIDE:    next.buf_stride = word;
      SRC_SIZE: begin
        next.width  = word[SRC_X_W-1:0];
        next.height = word[SIZE_HEIGHT_LSB+:SRC_Y_W];
      end
      SRC_LAYOUT: begin
        next.pitch      = word[PITCH_W-1:0];
        next.ring_count = word[LAYOUT_RING_LSB+:3];
        next.format     = fmt_e'(word[LAYOUT_FORMAT]);
      end
      SRC_CHROMA:    next.chroma_offset = word;
      SRC_LINE_TIME: next.line_time = word;
      SRC_EXPOSURE:  next.exposure = word;
      SRC_FX:        next.fx = word;
      SRC_FY:        next.fy = word;
      SRC_CX:        next.cx = word;
      SRC_CY:        next.cy = word;
      SRC_LENS_X: begin
        next.lens_scale_x = word[LENS_SCALE_W-1:0];
        next.lens_en      = word[LENS_EN_BIT];
      end
      SRC_LENS_Y:    next.lens_scale_y = word[LENS_SCALE_W-1:0];
      SRC_LENS_PAD:  next.lens_row_pad = word[LENS_PAD_W-1:0];
      default:       next = cfg;
    endcase
    return next;
  endfunction

  // STREAM BANK
  // The late-latch fields of the bank sit in a page of their own, not in this one.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [WORD_W-1:0] stream_read(input stream_cfg_t cfg,
                                                    input logic [4:0] index);
    logic [WORD_W-1:0] word;
    word = '0;
    case (index)
      STM_CTRL: begin
        word[CTRL_ENABLE]  = cfg.enable;
        word[CTRL_SOURCE]  = cfg.source;
        word[CTRL_EIS]     = cfg.eis_en;
        word[CTRL_RS]      = cfg.rs_en;
        word[CTRL_HORIZON] = cfg.horizon_lock;
        word[CTRL_INTERP]  = cfg.interp;
        word[CTRL_CLASS]   = cfg.cls;
        word[CTRL_TRIGGER] = cfg.trigger;
      end
      STM_OUT_SIZE: begin
        word[OUT_DIM_W-1:0] = cfg.out_w;
        word[16+:OUT_DIM_W] = cfg.out_h;
      end
      STM_CROP_X: word[23:0] = cfg.crop_x;
      STM_CROP_Y: word[23:0] = cfg.crop_y;
      STM_SCALE_X: word[17:0] = cfg.scale_x;
      STM_SCALE_Y: word[17:0] = cfg.scale_y;
      STM_MARGIN: word = {cfg.margin_y, cfg.margin_x};
      STM_SCHED: begin
        word[7:0] = cfg.weight;
        word[SCHED_DEPTH_LSB+:5] = cfg.bucket_depth;
        word[SCHED_PERIOD_LSB+:16] = cfg.bucket_period;
      end
      STM_CACHE: begin
        word[CACHE_WAYS-1:0] = cfg.way_mask;
        word[CACHE_QUOTA_LSB+:MSHR_CNT_W] = cfg.mshr_quota;
        word[CACHE_RESERVE_LSB+:MSHR_CNT_W] = cfg.mshr_reserve;
      end
      STM_RD_WIN_LO_L: word = cfg.rd_win_lo[31:0];
      STM_RD_WIN_LO_H: word[ADDR_HI_W-1:0] = cfg.rd_win_lo[ADDR_W-1:32];
      STM_RD_WIN_HI_L: word = cfg.rd_win_hi[31:0];
      STM_RD_WIN_HI_H: word[ADDR_HI_W-1:0] = cfg.rd_win_hi[ADDR_W-1:32];
      STM_WR_WIN_LO_L: word = cfg.wr_win_lo[31:0];
      STM_WR_WIN_LO_H: word[ADDR_HI_W-1:0] = cfg.wr_win_lo[ADDR_W-1:32];
      STM_WR_WIN_HI_L: word = cfg.wr_win_hi[31:0];
      STM_WR_WIN_HI_H: word[ADDR_HI_W-1:0] = cfg.wr_win_hi[ADDR_W-1:32];
      STM_DST_BASE_L: word = cfg.dst_base[31:0];
      STM_DST_BASE_H: word[ADDR_HI_W-1:0] = cfg.dst_base[ADDR_W-1:32];
      STM_DST_STRIDE: word = cfg.dst_stride;
      STM_DST_LAYOUT: begin
        word[PITCH_W-1:0] = cfg.dst_pitch;
        word[LAYOUT_RING_LSB+:3] = cfg.dst_count;
      end
      STM_DST_CHROMA: word = cfg.dst_chroma_offset;
      STM_TRIG_ROWS: word[ROW_CNT_W-1:0] = cfg.trig_rows;
      STM_LEAD: word = cfg.lead;
      STM_PROD_TIMEOUT: word[23:0] = cfg.prod_timeout;
      STM_RD_TIMEOUT: word[23:0] = cfg.rd_timeout;
      STM_SMOOTH0: word = {cfg.smooth_coef[1], cfg.smooth_coef[0]};
      STM_SMOOTH1: word = {cfg.smooth_coef[3], cfg.smooth_coef[2]};
      STM_SMOOTH2: word = {cfg.smooth_coef[5], cfg.smooth_coef[4]};
      STM_SMOOTH3: word = {cfg.smooth_coef[7], cfg.smooth_coef[6]};
      default: word = '0;
    endcase
    return word;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic stream_cfg_t stream_write(input stream_cfg_t cfg, input logic [4:0] index,
                                               input logic [WORD_W-1:0] word);
    stream_cfg_t next;
    next = cfg;
    case (index)
      STM_CTRL: begin
        next.enable       = word[CTRL_ENABLE];
        next.source       = word[CTRL_SOURCE];
        next.eis_en       = word[CTRL_EIS];
        next.rs_en        = word[CTRL_RS];
        next.horizon_lock = word[CTRL_HORIZON];
        next.interp       = interp_e'(word[CTRL_INTERP]);
        next.cls          = class_e'(word[CTRL_CLASS]);
        next.trigger      = trig_e'(word[CTRL_TRIGGER]);
      end
      STM_OUT_SIZE: begin
        next.out_w = word[OUT_DIM_W-1:0];
        next.out_h = word[16+:OUT_DIM_W];
      end
      STM_CROP_X:       next.crop_x = word[23:0];
      STM_CROP_Y:       next.crop_y = word[23:0];
      STM_SCALE_X:      next.scale_x = word[17:0];
      STM_SCALE_Y:      next.scale_y = word[17:0];
      STM_MARGIN: begin
        next.margin_x = word[15:0];
        next.margin_y = word[31:16];
      end
      STM_SCHED: begin
        next.weight        = word[7:0];
        next.bucket_depth  = word[SCHED_DEPTH_LSB+:5];
        next.bucket_period = word[SCHED_PERIOD_LSB+:16];
      end
      STM_CACHE: begin
        next.way_mask     = word[CACHE_WAYS-1:0];
        next.mshr_quota   = word[CACHE_QUOTA_LSB+:MSHR_CNT_W];
        next.mshr_reserve = word[CACHE_RESERVE_LSB+:MSHR_CNT_W];
      end
      STM_RD_WIN_LO_L:  next.rd_win_lo[31:0] = word;
      STM_RD_WIN_LO_H:  next.rd_win_lo[ADDR_W-1:32] = word[ADDR_HI_W-1:0];
      STM_RD_WIN_HI_L:  next.rd_win_hi[31:0] = word;
      STM_RD_WIN_HI_H:  next.rd_win_hi[ADDR_W-1:32] = word[ADDR_HI_W-1:0];
      STM_WR_WIN_LO_L:  next.wr_win_lo[31:0] = word;
      STM_WR_WIN_LO_H:  next.wr_win_lo[ADDR_W-1:32] = word[ADDR_HI_W-1:0];
      STM_WR_WIN_HI_L:  next.wr_win_hi[31:0] = word;
      STM_WR_WIN_HI_H:  next.wr_win_hi[ADDR_W-1:32] = word[ADDR_HI_W-1:0];
      STM_DST_BASE_L:   next.dst_base[31:0] = word;
      STM_DST_BASE_H:   next.dst_base[ADDR_W-1:32] = word[ADDR_HI_W-1:0];
      STM_DST_STRIDE:   next.dst_stride = word;
      STM_DST_LAYOUT: begin
        next.dst_pitch = word[PITCH_W-1:0];
        next.dst_count = word[LAYOUT_RING_LSB+:3];
      end
      STM_DST_CHROMA:   next.dst_chroma_offset = word;
      STM_TRIG_ROWS:    next.trig_rows = word[ROW_CNT_W-1:0];
      STM_LEAD:         next.lead = word;
      STM_PROD_TIMEOUT: next.prod_timeout = word[23:0];
      STM_RD_TIMEOUT:   next.rd_timeout = word[23:0];
      STM_SMOOTH0:      next.smooth_coef[1:0] = word;
      STM_SMOOTH1:      next.smooth_coef[3:2] = word;
      STM_SMOOTH2:      next.smooth_coef[5:4] = word;
      STM_SMOOTH3:      next.smooth_coef[7:6] = word;
      default:          next = cfg;
    endcase
    return next;
  endfunction

endpackage
