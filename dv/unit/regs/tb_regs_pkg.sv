// Register map and cycle model of the register block, typed from the Registers section.
package tb_regs_pkg;
  import kv_pkg::*;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_W1A,
    ACC_WO
  } access_e;

  typedef struct {
    string   name;
    access_e access;
    int      addr;
    int      mask;   // bits that hold a field
    int      reset;
  } reg_t;

  localparam int A_ID = 'h000;
  localparam int A_COMMIT = 'h004;
  localparam int A_ABORT = 'h008;
  localparam int A_IRQ_STATUS = 'h010;
  localparam int A_IRQ_ENABLE = 'h014;
  localparam int A_GAP_COUNT = 'h020;
  localparam int A_EARLY_COUNT = 'h024;
  localparam int A_GIVEUP_COUNT = 'h028;
  localparam int A_SPAN_COUNT = 'h02C;
  localparam int A_IMU = 'h100;
  localparam int A_MOUNT = 'h120;
  localparam int A_SRC = 'h200;
  localparam int A_SRC_ACTIVE = 'h280;
  localparam int A_STM = 'h400;
  localparam int A_STM_ACTIVE = 'h600;
  localparam int A_STATUS = 'h800;
  localparam int A_LL = 'h900;
  localparam int A_LL_ACTIVE = 'h980;
  localparam int LL_SPAN = 'h20;
  localparam int LL_REGS = 6;
  localparam int STATUS_REGS = 6;
  localparam int SRC_SPAN = 'h40;
  localparam int STM_SPAN = 'h80;
  localparam int STATUS_SPAN = 'h20;
  localparam int A_LENS = 'h300;
  localparam int LENS_SPAN = 'h20;
  localparam int SRC_REGS = 16;  // word 12 is the generation, in the active view only
  localparam int SRC_GEN_WORD = 12;
  localparam int SRC_PAD_WORD = 15;
  localparam int LENS_LAST_WORD = 560;
  localparam int LENS_STATUS_RESET = 'h11;  // ready, shadow bank 1
  localparam int STM_REGS = 30;
  localparam int ID_VALUE = 'h4B56_0100;
  localparam int IRQ_MASK = 'h3FF;

  // field masks of the source bank, by word
  localparam int SRC_MASK[SRC_REGS] = '{
      'hFFFF_FFFF,
      'h0000_00FF,
      'hFFFF_FFFF,
      'h1FFF_3FFF,
      'h0107_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'h0000_0000,
      'h80FF_FFFF,  // LENS_X
      'h00FF_FFFF,  // LENS_Y
      'h0000_07FF   // LENS_PAD, the bank number is read-only
  };

  // table bank that a bank of source settings carries
  typedef struct {
    int bank;
    bit complete;
    int stretch[4];  // xx, xy, yx, yy
  } lens_info_t;

  // field masks of the stream bank, by word
  localparam int STM_MASK[STM_REGS] = '{
      'h0000_7711,  // CTRL
      'h1FFF_1FFF,  // OUT_SIZE
      'h00FF_FFFF,  // CROP_X
      'h00FF_FFFF,  // CROP_Y
      'h0003_FFFF,  // SCALE_X
      'h0003_FFFF,  // SCALE_Y
      'hFFFF_FFFF,  // MARGIN
      'hFFFF_1FFF,  // SCHED
      'h00FF_FFFF,  // CACHE
      'hFFFF_FFFF,
      'h0000_00FF,
      'hFFFF_FFFF,
      'h0000_00FF,
      'hFFFF_FFFF,
      'h0000_00FF,
      'hFFFF_FFFF,
      'h0000_00FF,
      'hFFFF_FFFF,
      'h0000_00FF,
      'hFFFF_FFFF,  // DST_STRIDE
      'h0007_FFFF,  // DST_LAYOUT
      'hFFFF_FFFF,  // DST_CHROMA
      'h0000_1FFF,  // TRIG_ROWS
      'hFFFF_FFFF,  // LEAD
      'h00FF_FFFF,  // PROD_TIMEOUT
      'h00FF_FFFF,  // RD_TIMEOUT
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF
  };

  // late-latch words: CTRL, OFFSET, STEP, LEAD, SPAN, BUDGET
  localparam int LL_MASK[LL_REGS] = '{
      'h0000_0001,
      'hFFFF_FFFF,
      'h00FF_FFFF,
      'hFFFF_FFFF,
      'h00FF_FFFF,
      'h0000_FFFF
  };

  localparam int IMU_MASK[7] = '{
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'h00FF_FFFF
  };

  function automatic int mount_addr(int s, int k);
    return A_MOUNT + 'h40 * s + 4 * k;
  endfunction

  // Every mapped register with its access, field mask and reset value.
  function automatic void build_map(ref reg_t regs[$]);
    regs.delete();
    regs.push_back('{"ID", ACC_RO, A_ID, 'hFFFF_FFFF, ID_VALUE});
    regs.push_back('{"COMMIT", ACC_W1A, A_COMMIT, 'h0000_030F, 0});
    regs.push_back('{"ABORT", ACC_WO, A_ABORT, 'h0000_000F, 0});
    regs.push_back('{"IRQ_STATUS", ACC_W1C, A_IRQ_STATUS, IRQ_MASK, 0});
    regs.push_back('{"IRQ_ENABLE", ACC_RW, A_IRQ_ENABLE, IRQ_MASK, 0});
    regs.push_back('{"GAP_COUNT", ACC_RO, A_GAP_COUNT, 'hFFFF_FFFF, 0});
    regs.push_back('{"EARLY_COUNT", ACC_RO, A_EARLY_COUNT, 'hFFFF_FFFF, 0});
    regs.push_back('{"GIVEUP_COUNT", ACC_RO, A_GIVEUP_COUNT, 'hFFFF_FFFF, 0});
    regs.push_back('{"SPAN_COUNT", ACC_RO, A_SPAN_COUNT, 'hFFFF_FFFF, 0});
    for (int k = 0; k < 7; k++) begin
      regs.push_back('{$sformatf("IMU_%0d", k), ACC_RW, A_IMU + 4 * k, IMU_MASK[k], 0});
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int k = 0; k < 9; k++) begin
        regs.push_back('{$sformatf("IMU_MOUNT%0d_%0d", s, k), ACC_RW, mount_addr(s, k),
                         'h0003_FFFF, (k % 4 == 0) ? 'h1_0000 : 0});
      end
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int k = 0; k < SRC_REGS; k++) begin
        if (k == SRC_GEN_WORD) continue;
        // the shadow view of LENS_PAD shows the shadow table bank, 1 after reset
        regs.push_back('{$sformatf("SRC%0d_%0d", s, k), ACC_RW, A_SRC + SRC_SPAN * s + 4 * k,
                         SRC_MASK[k], (k == SRC_PAD_WORD) ? 'h1_0000 : 0});
        regs.push_back('{$sformatf("SRC%0d_ACTIVE_%0d", s, k), ACC_RO,
                         A_SRC_ACTIVE + SRC_SPAN * s + 4 * k, SRC_MASK[k], 0});
      end
      regs.push_back('{$sformatf("SRC%0d_GEN", s), ACC_RO, A_SRC_ACTIVE + SRC_SPAN * s + 'h30,
                       'hFF, 0});
      regs.push_back('{$sformatf("LENS%0d_INDEX", s), ACC_RW, A_LENS + LENS_SPAN * s, 'h3FF, 0});
      regs.push_back('{$sformatf("LENS%0d_DATA", s), ACC_WO, A_LENS + LENS_SPAN * s + 4,
                       'hFFFF_FFFF, 0});
      regs.push_back('{$sformatf("LENS%0d_STATUS", s), ACC_RO, A_LENS + LENS_SPAN * s + 8,
                       'h0007_373F, LENS_STATUS_RESET});
      regs.push_back('{$sformatf("LENS%0d_STRETCH_X", s), ACC_RO, A_LENS + LENS_SPAN * s + 'hC,
                       'hFFFF_FFFF, 0});
      regs.push_back('{$sformatf("LENS%0d_STRETCH_Y", s), ACC_RO, A_LENS + LENS_SPAN * s + 'h10,
                       'hFFFF_FFFF, 0});
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      for (int k = 0; k < STM_REGS; k++) begin
        regs.push_back('{$sformatf("STM%0d_%0d", n, k), ACC_RW, A_STM + STM_SPAN * n + 4 * k,
                         STM_MASK[k], 0});
        regs.push_back('{$sformatf("STM%0d_ACTIVE_%0d", n, k), ACC_RO,
                         A_STM_ACTIVE + STM_SPAN * n + 4 * k, STM_MASK[k], 0});
      end
      regs.push_back('{$sformatf("STM%0d_STATUS", n), ACC_RO, A_STATUS + STATUS_SPAN * n,
                       'h0000_0F03, 0});
      for (int k = 1; k < STATUS_REGS; k++) begin
        regs.push_back('{$sformatf("STM%0d_COUNT_%0d", n, k), ACC_RO,
                         A_STATUS + STATUS_SPAN * n + 4 * k, 'hFFFF_FFFF, 0});
      end
      for (int k = 0; k < LL_REGS; k++) begin
        regs.push_back('{$sformatf("STM%0d_LL_%0d", n, k), ACC_RW, A_LL + LL_SPAN * n + 4 * k,
                         LL_MASK[k], 0});
        regs.push_back('{$sformatf("STM%0d_LL_ACTIVE_%0d", n, k), ACC_RO,
                         A_LL_ACTIVE + LL_SPAN * n + 4 * k, LL_MASK[k], 0});
      end
    end
  endfunction

  function automatic int lanes(logic [3:0] strb);
    int mask = 0;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) mask |= 'hFF << (8 * lane);
    end
    return mask;
  endfunction

  // STRUCTS FROM REGISTER WORDS
  function automatic stream_cfg_t stream_struct(int w[STM_REGS], int ll[LL_REGS]);
    stream_cfg_t c;
    c = '0;
    c.enable = w[0][0];
    c.source = w[0][4];
    c.eis_en = w[0][8];
    c.rs_en = w[0][9];
    c.horizon_lock = w[0][10];
    c.interp = interp_e'(w[0][12]);
    c.cls = class_e'(w[0][13]);
    c.trigger = trig_e'(w[0][14]);
    c.out_w = w[1][12:0];
    c.out_h = w[1][28:16];
    c.crop_x = w[2][23:0];
    c.crop_y = w[3][23:0];
    c.scale_x = w[4][17:0];
    c.scale_y = w[5][17:0];
    c.margin_x = w[6][15:0];
    c.margin_y = w[6][31:16];
    c.weight = w[7][7:0];
    c.bucket_depth = w[7][12:8];
    c.bucket_period = w[7][31:16];
    c.way_mask = w[8][7:0];
    c.mshr_quota = w[8][15:8];
    c.mshr_reserve = w[8][23:16];
    c.rd_win_lo = {w[10][7:0], w[9]};
    c.rd_win_hi = {w[12][7:0], w[11]};
    c.wr_win_lo = {w[14][7:0], w[13]};
    c.wr_win_hi = {w[16][7:0], w[15]};
    c.dst_base = {w[18][7:0], w[17]};
    c.dst_stride = w[19];
    c.dst_pitch = w[20][15:0];
    c.dst_count = w[20][18:16];
    c.dst_chroma_offset = w[21];
    c.trig_rows = w[22][12:0];
    c.lead = w[23];
    c.prod_timeout = w[24][23:0];
    c.rd_timeout = w[25][23:0];
    for (int j = 0; j < 4; j++) begin
      c.smooth_coef[2*j] = w[26+j][15:0];
      c.smooth_coef[2*j+1] = w[26+j][31:16];
    end
    c.ll_en = ll[0][0];
    c.ll_offset = ll[1];
    c.ll_step = ll[2][23:0];
    c.ll_lead = ll[3];
    c.ll_span = ll[4][23:0];
    c.ll_budget = ll[5][15:0];
    return c;
  endfunction

  function automatic src_cfg_t src_struct(int w[SRC_REGS], lens_info_t lens);
    src_cfg_t c;
    c.base = {w[1][7:0], w[0]};
    c.buf_stride = w[2];
    c.width = w[3][13:0];
    c.height = w[3][28:16];
    c.pitch = w[4][15:0];
    c.ring_count = w[4][18:16];
    c.format = fmt_e'(w[4][24]);
    c.chroma_offset = w[5];
    c.line_time = w[6];
    c.exposure = w[7];
    c.fx = w[8];
    c.fy = w[9];
    c.cx = w[10];
    c.cy = w[11];
    c.lens_en = w[13][31];
    c.lens_scale_x = w[13][23:0];
    c.lens_scale_y = w[14][23:0];
    c.lens_row_pad = w[15][10:0];
    c.lens_bank = LENS_BANK_W'(lens.bank);
    c.lens_complete = lens.complete;
    c.lens_stretch.xx = 16'(lens.stretch[0]);
    c.lens_stretch.xy = 16'(lens.stretch[1]);
    c.lens_stretch.yx = 16'(lens.stretch[2]);
    c.lens_stretch.yy = 16'(lens.stretch[3]);
    return c;
  endfunction

  function automatic imu_cfg_t imu_struct(int w[7], int m[NUM_SOURCES][9]);
    imu_cfg_t c;
    c.bias[0] = w[0];
    c.bias[1] = w[1];
    c.bias[2] = w[2];
    c.group_delay = w[3];
    c.gap_limit = w[4];
    c.tick_scale = w[5];
    c.giveup_limit = w[6][23:0];
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int k = 0; k < 9; k++) begin
        c.mount[s][k] = m[s][k][17:0];
      end
    end
    return c;
  endfunction

  function automatic int max_diff(int old_max, int a, logic [15:0] b);
    int diff;
    diff = a - int'($signed(b));
    if (diff < 0) diff = -diff;
    return (diff > old_max) ? diff : old_max;
  endfunction

  // CYCLE MODEL
  // Inputs seen at one clock edge.
  typedef struct {
    logic          rst_n;
    logic          psel;
    logic          penable;
    logic          pwrite;
    int            paddr;
    int            pwdata;
    logic [3:0]    pstrb;
    logic          activate[NUM_STREAMS];
    int            activate_src[NUM_STREAMS];
    int            activate_gen[NUM_STREAMS];
    logic          src_switch[NUM_SOURCES];
    stream_event_t events[NUM_STREAMS];
    stream_state_e states[NUM_STREAMS];
    logic          clamp[NUM_STREAMS];
    logic          budget[NUM_STREAMS];
    logic          gap;
    logic          early;
    logic          late;
    logic          span;
    int            lens_held[NUM_SOURCES];
  } edge_t;

  class regs_model;
    int imu[7];
    int mount[NUM_SOURCES][9];
    int src_shadow[NUM_SOURCES][SRC_REGS];
    int src_pend[NUM_SOURCES][SRC_REGS];
    int src_active[NUM_SOURCES][SRC_REGS];
    bit src_pending[NUM_SOURCES];
    int src_gen[NUM_SOURCES];
    int gen_count[NUM_SOURCES];
    int stm_shadow[NUM_STREAMS][STM_REGS];
    int stm_pend[NUM_STREAMS][STM_REGS];
    int stm_pend_src[NUM_STREAMS][SRC_REGS];
    int stm_pend_gen[NUM_STREAMS];
    bit stm_pending[NUM_STREAMS];
    int stm_active[NUM_STREAMS][STM_REGS];
    int ll_shadow[NUM_STREAMS][LL_REGS];
    int ll_pend[NUM_STREAMS][LL_REGS];
    int ll_active[NUM_STREAMS][LL_REGS];
    int budget_count[NUM_STREAMS];
    int span_count;
    bit abort_pulse[NUM_STREAMS];
    int frames_done[NUM_STREAMS];
    int frames_dropped[NUM_STREAMS];
    int frames_skipped[NUM_STREAMS];
    int clamp_count[NUM_STREAMS];
    int last_error[NUM_STREAMS];
    stream_state_e last_states[NUM_STREAMS];  // stream states of the cycle before this edge's
    int gap_count;
    int early_count;
    int giveup_count;
    int irq_status;
    int irq_enable;
    bit irq;
    bit ready;
    bit prepared;  // the cycle before prepared an access
    int prdata;
    bit slverr;
    // lens table banks
    int lens_index[NUM_SOURCES];
    bit lens_ready[NUM_SOURCES];
    bit lens_written[NUM_SOURCES];
    bit lens_complete[NUM_SOURCES];
    bit lens_sweep[NUM_SOURCES];
    int lens_col[NUM_SOURCES];
    int lens_stretch[NUM_SOURCES][4];
    int lens_shadow[NUM_SOURCES];
    int lens_line[NUM_SOURCES][$];  // last words written, newest first
    int lens_held_in[NUM_SOURCES];
    lens_info_t src_pend_lens[NUM_SOURCES];
    lens_info_t src_active_lens[NUM_SOURCES];
    lens_info_t stm_pend_src_lens[NUM_STREAMS];
    bit lens_wr_valid;
    int lens_wr_source;
    int lens_wr_bank;
    int lens_wr_index;
    int lens_wr_data;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (imu[k]) imu[k] = 0;
      foreach (mount[s, k]) mount[s][k] = (k % 4 == 0) ? 'h1_0000 : 0;
      foreach (src_shadow[s, k]) begin
        src_shadow[s][k] = 0;
        src_pend[s][k]   = 0;
        src_active[s][k] = 0;
      end
      foreach (src_pending[s]) begin
        src_pending[s] = 0;
        src_gen[s]     = 0;
        gen_count[s]   = 0;
      end
      foreach (stm_shadow[n, k]) begin
        stm_shadow[n][k] = 0;
        stm_pend[n][k]   = 0;
        stm_active[n][k] = 0;
      end
      foreach (stm_pend_src[n, k]) stm_pend_src[n][k] = 0;
      foreach (ll_shadow[n, k]) begin
        ll_shadow[n][k] = 0;
        ll_pend[n][k]   = 0;
        ll_active[n][k] = 0;
      end
      foreach (budget_count[n]) budget_count[n] = 0;
      foreach (last_states[n]) last_states[n] = STATE_IDLE;
      span_count = 0;
      foreach (stm_pending[n]) begin
        stm_pending[n]    = 0;
        stm_pend_gen[n]   = 0;
        abort_pulse[n]    = 0;
        frames_done[n]    = 0;
        frames_dropped[n] = 0;
        frames_skipped[n] = 0;
        clamp_count[n]    = 0;
        last_error[n]     = 0;
      end
      gap_count = 0;
      early_count = 0;
      giveup_count = 0;
      irq_status = 0;
      irq_enable = 0;
      irq = 0;
      ready = 0;
      prepared = 0;
      prdata = 0;
      slverr = 0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        lens_index[s] = 0;
        lens_ready[s] = 1;
        lens_written[s] = 0;
        lens_complete[s] = 0;
        lens_sweep[s] = 1;
        lens_col[s] = 0;
        for (int k = 0; k < 4; k++) lens_stretch[s][k] = 0;
        lens_shadow[s] = 1;
        lens_line[s].delete();
        lens_held_in[s] = 0;
        src_pend_lens[s] = '{0, 0, '{0, 0, 0, 0}};
        src_active_lens[s] = '{0, 0, '{0, 0, 0, 0}};
      end
      foreach (stm_pend_src_lens[n]) stm_pend_src_lens[n] = '{0, 0, '{0, 0, 0, 0}};
      lens_wr_valid = 0;
    endfunction

    function int lens_status(int s);
      return int'(lens_ready[s]) | (int'(lens_written[s]) << 1) | (int'(lens_complete[s]) << 2)
          | (lens_shadow[s] << 4) | (src_pend_lens[s].bank << 8) | (int'(src_pending[s]) << 10)
          | (src_active_lens[s].bank << 12) | (lens_held_in[s] << 16);
    endfunction

    // The table that a commit of source s gives its pending bank.
    function lens_info_t lens_commit_view(int s);
      lens_info_t info;
      if (lens_written[s]) begin
        info.bank = lens_shadow[s];
        info.complete = lens_complete[s];
        info.stretch = lens_stretch[s];
      end else if (src_pending[s]) begin
        info = src_pend_lens[s];
      end else begin
        info = src_active_lens[s];
      end
      return info;
    endfunction

    // Returns whether addr is mapped, whether it may be written, and its read value.
    function void lookup(int addr, stream_state_e states[NUM_STREAMS], output bit mapped,
                         output bit writable, output int value);
      int word;
      mapped = 0;
      writable = 0;
      value = 0;
      addr = addr & 'hFFC;
      if (addr == A_ID) begin
        mapped = 1;
        value  = ID_VALUE;
      end else if (addr == A_COMMIT) begin
        mapped = 1;
        writable = 1;
        foreach (stm_pending[n]) value |= int'(stm_pending[n]) << n;
        foreach (src_pending[s]) value |= int'(src_pending[s]) << (8 + s);
      end else if (addr == A_ABORT) begin
        mapped = 1;
        writable = 1;
      end else if (addr == A_IRQ_STATUS) begin
        mapped = 1;
        writable = 1;
        value = irq_status;
      end else if (addr == A_IRQ_ENABLE) begin
        mapped = 1;
        writable = 1;
        value = irq_enable;
      end else if (addr == A_GAP_COUNT) begin
        mapped = 1;
        value  = gap_count;
      end else if (addr == A_EARLY_COUNT) begin
        mapped = 1;
        value  = early_count;
      end else if (addr == A_GIVEUP_COUNT) begin
        mapped = 1;
        value  = giveup_count;
      end else if (addr == A_SPAN_COUNT) begin
        mapped = 1;
        value  = span_count;
      end else if (addr >= A_IMU && addr < A_IMU + 7 * 4) begin
        mapped = 1;
        writable = 1;
        value = imu[(addr-A_IMU)/4];
      end else if (addr >= A_MOUNT && addr < A_MOUNT + 'h80) begin
        word = (addr - A_MOUNT) % 'h40 / 4;
        if (word < 9) begin
          mapped = 1;
          writable = 1;
          value = mount[(addr-A_MOUNT)/'h40][word];
        end
      end else if (addr >= A_SRC && addr < A_SRC + 2 * SRC_SPAN) begin
        int s;
        s = (addr - A_SRC) / SRC_SPAN;
        word = (addr - A_SRC) % SRC_SPAN / 4;
        if (word != SRC_GEN_WORD) begin
          mapped = 1;
          writable = 1;
          value = src_shadow[s][word];
          if (word == SRC_PAD_WORD) value |= lens_shadow[s] << 16;
        end
      end else if (addr >= A_SRC_ACTIVE && addr < A_SRC_ACTIVE + 2 * SRC_SPAN) begin
        int s;
        s = (addr - A_SRC_ACTIVE) / SRC_SPAN;
        word = (addr - A_SRC_ACTIVE) % SRC_SPAN / 4;
        mapped = 1;
        if (word == SRC_GEN_WORD) begin
          value = src_gen[s];
        end else begin
          value = src_active[s][word];
          if (word == SRC_PAD_WORD) value |= src_active_lens[s].bank << 16;
        end
      end else if (addr >= A_LENS && addr < A_LENS + NUM_SOURCES * LENS_SPAN) begin
        int s;
        s = (addr - A_LENS) / LENS_SPAN;
        word = (addr - A_LENS) % LENS_SPAN / 4;
        mapped = (word <= 4);
        writable = (word <= 1);
        case (word)
          0: value = lens_index[s];
          2: value = lens_status(s);
          3: value = lens_stretch[s][0] | (lens_stretch[s][1] << 16);
          4: value = lens_stretch[s][2] | (lens_stretch[s][3] << 16);
          default: value = 0;
        endcase
      end else if (addr >= A_STM && addr < A_STM + 4 * STM_SPAN) begin
        word = (addr - A_STM) % STM_SPAN / 4;
        if (word < STM_REGS) begin
          mapped = 1;
          writable = 1;
          value = stm_shadow[(addr-A_STM)/STM_SPAN][word];
        end
      end else if (addr >= A_STM_ACTIVE && addr < A_STM_ACTIVE + 4 * STM_SPAN) begin
        word = (addr - A_STM_ACTIVE) % STM_SPAN / 4;
        if (word < STM_REGS) begin
          mapped = 1;
          value  = stm_active[(addr-A_STM_ACTIVE)/STM_SPAN][word];
        end
      end else if (addr >= A_STATUS && addr < A_STATUS + 4 * STATUS_SPAN) begin
        int n;
        n = (addr - A_STATUS) / STATUS_SPAN;
        word = (addr - A_STATUS) % STATUS_SPAN / 4;
        mapped = (word < STATUS_REGS);
        case (word)
          0: value = int'(states[n]) | (last_error[n] << 8);
          1: value = frames_done[n];
          2: value = frames_dropped[n];
          3: value = frames_skipped[n];
          4: value = clamp_count[n];
          5: value = budget_count[n];
          default: value = 0;
        endcase
      end else if (addr >= A_LL && addr < A_LL + NUM_STREAMS * LL_SPAN) begin
        word = (addr - A_LL) % LL_SPAN / 4;
        if (word < LL_REGS) begin
          mapped = 1;
          writable = 1;
          value = ll_shadow[(addr-A_LL)/LL_SPAN][word];
        end
      end else if (addr >= A_LL_ACTIVE && addr < A_LL_ACTIVE + NUM_STREAMS * LL_SPAN) begin
        word = (addr - A_LL_ACTIVE) % LL_SPAN / 4;
        if (word < LL_REGS) begin
          mapped = 1;
          value  = ll_active[(addr-A_LL_ACTIVE)/LL_SPAN][word];
        end
      end
    endfunction

    // Advances the model by one clock edge.
    function void step(edge_t e);
      bit mapped, writable;
      int value, merged, commit, abort_mask, clear, set, addr, data;
      bit src_commit[NUM_SOURCES];
      int new_gen[NUM_SOURCES];
      bit access, prepare;
      int old_stm_shadow[NUM_STREAMS][STM_REGS];
      int old_ll_shadow[NUM_STREAMS][LL_REGS];
      int old_src_shadow[NUM_SOURCES][SRC_REGS];
      int old_irq_status, old_irq_enable;
      lens_info_t commit_view[NUM_SOURCES];
      bit take[NUM_SOURCES];
      int free_bank[NUM_SOURCES];
      bit lens_error;

      if (!e.rst_n) begin
        reset();
        return;
      end

      old_stm_shadow = stm_shadow;
      old_ll_shadow = ll_shadow;
      old_src_shadow = src_shadow;
      old_irq_status = irq_status;
      old_irq_enable = irq_enable;
      access  = e.psel && e.penable && ready;
      prepare = e.psel && !access;
      addr = e.paddr & 'hFFC;
      data = e.pwdata;
      commit = 0;
      abort_mask = 0;
      clear = 0;

      foreach (lens_held_in[s]) lens_held_in[s] = e.lens_held[s];
      // The word of a read is taken at the edge that ends its first access cycle, with the
      // stream states of the cycle before, its setup phase.
      lookup(addr, last_states, mapped, writable, value);
      last_states = e.states;

      // Table state before this edge: commit view, held banks and the next shadow bank.
      for (int s = 0; s < NUM_SOURCES; s++) begin
        int held;
        commit_view[s] = lens_commit_view(s);
        held = e.lens_held[s] | (1 << src_active_lens[s].bank);
        if (src_pending[s]) held |= 1 << src_pend_lens[s].bank;
        if (lens_ready[s]) held |= 1 << lens_shadow[s];
        take[s] = 0;
        free_bank[s] = 0;
        if (!lens_ready[s]) begin
          for (int b = 2; b >= 0; b--) begin
            if (!held[b]) begin
              take[s] = 1;
              free_bank[s] = b;
            end
          end
        end
      end

      lens_error = 0;
      if (e.pwrite && addr >= A_LENS && addr < A_LENS + NUM_SOURCES * LENS_SPAN
          && (addr % LENS_SPAN) == 4) begin
        int s;
        s = (addr - A_LENS) / LENS_SPAN;
        lens_error = !lens_ready[s] || lens_index[s] > LENS_LAST_WORD || e.pstrb != 4'hF;
      end
      if (prepare) begin
        prdata = (mapped && !e.pwrite) ? value : 0;
        slverr = !mapped || (e.pwrite && !writable) || lens_error;
      end

      lens_wr_valid = 0;

      // register writes
      if (access && e.pwrite && mapped && writable) begin
        merged = (value & ~lanes(e.pstrb)) | (data & lanes(e.pstrb));
        if (addr == A_COMMIT) commit = data & lanes(e.pstrb) & 'hF;
        else if (addr == A_ABORT) abort_mask = data & lanes(e.pstrb) & 'hF;
        else if (addr == A_IRQ_STATUS) clear = data & lanes(e.pstrb) & IRQ_MASK;
        else if (addr == A_IRQ_ENABLE) irq_enable = merged & IRQ_MASK;
        else if (addr < A_MOUNT) imu[(addr-A_IMU)/4] = merged & IMU_MASK[(addr-A_IMU)/4];
        else if (addr < A_SRC)
          mount[(addr-A_MOUNT)/'h40][(addr-A_MOUNT)%'h40/4] = merged & 'h3FFFF;
        else if (addr >= A_LENS && addr < A_STM) begin
          int s;
          s = (addr - A_LENS) / LENS_SPAN;
          if (addr % LENS_SPAN == 0) begin
            lens_index[s] = merged & 'h3FF;
            lens_sweep[s] = (lens_index[s] == 0);
            lens_col[s] = 0;
            lens_complete[s] = 0;
            for (int k = 0; k < 4; k++) lens_stretch[s][k] = 0;
          end else if (!slverr) begin
            int dx, dy;
            dx = int'($signed(data[15:0]));
            dy = int'($signed(data[31:16]));
            lens_wr_valid  = 1;
            lens_wr_source = s;
            lens_wr_bank   = lens_shadow[s];
            lens_wr_index  = lens_index[s];
            lens_wr_data   = data;
            if (lens_sweep[s]) begin
              if (lens_col[s] != 0) begin
                lens_stretch[s][0] = max_diff(lens_stretch[s][0], dx, lens_line[s][0][15:0]);
                lens_stretch[s][2] = max_diff(lens_stretch[s][2], dy, lens_line[s][0][31:16]);
              end
              if (lens_index[s] >= 33) begin
                lens_stretch[s][1] = max_diff(lens_stretch[s][1], dx, lens_line[s][32][15:0]);
                lens_stretch[s][3] = max_diff(lens_stretch[s][3], dy, lens_line[s][32][31:16]);
              end
              if (lens_index[s] == LENS_LAST_WORD) lens_complete[s] = 1;
            end
            lens_line[s].push_front(data);
            if (lens_line[s].size() > 33) void'(lens_line[s].pop_back());
            lens_index[s]++;
            lens_written[s] = 1;
            lens_col[s] = (lens_col[s] + 1) % 33;
          end
        end else if (addr < A_STM)
          src_shadow[(addr-A_SRC)/SRC_SPAN][(addr-A_SRC)%SRC_SPAN/4] =
              merged & SRC_MASK[(addr-A_SRC)%SRC_SPAN/4];
        else if (addr >= A_LL)
          ll_shadow[(addr-A_LL)/LL_SPAN][(addr-A_LL)%LL_SPAN/4] =
              merged & LL_MASK[(addr-A_LL)%LL_SPAN/4];
        else
          stm_shadow[(addr-A_STM)/STM_SPAN][(addr-A_STM)%STM_SPAN/4] =
              merged & STM_MASK[(addr-A_STM)%STM_SPAN/4];
      end

      // sources
      foreach (src_commit[s]) begin
        src_commit[s] = 0;
        for (int n = 0; n < NUM_STREAMS; n++) begin
          if (commit[n] && int'(old_stm_shadow[n][0][4]) == s) src_commit[s] = 1;
        end
        new_gen[s] = (gen_count[s] + 1) % 256;
        if (src_commit[s]) begin
          src_pend[s] = old_src_shadow[s];
          src_pend_lens[s] = commit_view[s];
        end
        if (e.src_switch[s] && src_commit[s]) begin
          src_active[s] = old_src_shadow[s];
          src_active_lens[s] = commit_view[s];
          src_gen[s] = new_gen[s];
          src_pending[s] = 0;
        end else if (e.src_switch[s]) begin
          if (src_pending[s]) begin
            src_active[s] = src_pend[s];
            src_active_lens[s] = src_pend_lens[s];
            src_gen[s] = gen_count[s];
          end
          src_pending[s] = 0;
        end else if (src_commit[s]) begin
          src_pending[s] = 1;
        end
        if (src_commit[s]) gen_count[s] = new_gen[s];

        // table banks
        if (src_commit[s] && lens_written[s]) begin
          lens_ready[s] = 0;
          lens_written[s] = 0;
          lens_index[s] = 0;
          lens_complete[s] = 0;
          for (int k = 0; k < 4; k++) lens_stretch[s][k] = 0;
          lens_sweep[s] = 0;
        end
        if (take[s]) begin
          lens_shadow[s] = free_bank[s];
          lens_ready[s] = 1;
          lens_index[s] = 0;
          lens_sweep[s] = 1;
          lens_col[s] = 0;
          lens_complete[s] = 0;
          for (int k = 0; k < 4; k++) lens_stretch[s][k] = 0;
        end
      end

      // streams
      for (int n = 0; n < NUM_STREAMS; n++) begin
        int s;
        s = int'(old_stm_shadow[n][0][4]);
        // the activation takes the bank pending before this cycle's commit, and
        // only the bank it names by source and generation
        begin
          bit match;
          match = e.activate[n] && stm_pending[n] && (int'(stm_pend[n][0][4]) == e.activate_src[n])
              && (int'(stm_pend_gen[n]) == e.activate_gen[n]);
          if (match) begin
            stm_active[n] = stm_pend[n];
            ll_active[n]  = ll_pend[n];
          end
          stm_pending[n] = commit[n] || (stm_pending[n] && !match);
        end
        if (commit[n]) begin
          stm_pend[n] = old_stm_shadow[n];
          ll_pend[n] = old_ll_shadow[n];
          stm_pend_src[n] = old_src_shadow[s];
          stm_pend_src_lens[n] = commit_view[s];
          stm_pend_gen[n] = new_gen[s];
        end
        abort_pulse[n] = abort_mask[n];
        if (abort_mask[n]) begin
          stm_shadow[n][0] &= ~1;
          stm_pend[n][0]   &= ~1;
          stm_active[n][0] &= ~1;
        end
      end

      // status and counters
      set = 0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (e.events[n].frame_done) begin
          frames_done[n]++;
          set |= 1 << n;
        end
        if (e.events[n].frame_dropped) begin
          frames_dropped[n]++;
          last_error[n] = int'(e.events[n].error);
          set |= 1 << (4 + n);
        end
        if (e.events[n].frame_skipped) frames_skipped[n]++;
        if (e.clamp[n]) clamp_count[n]++;
        if (e.budget[n]) budget_count[n]++;
      end
      if (e.gap) begin
        gap_count++;
        set |= 1 << 8;
      end
      if (e.early) early_count++;
      if (e.span) span_count++;
      if (e.late) begin
        giveup_count++;
        set |= 1 << 9;
      end
      irq_status = ((old_irq_status & ~clear) | set) & IRQ_MASK;
      irq = (old_irq_status & old_irq_enable) != 0;

      // A write is ready one cycle after it is first prepared and a read two.
      if (!e.psel || access) ready = 1;
      else ready = e.pwrite || prepared;
      prepared = prepare;
    endfunction
  endclass

endpackage
