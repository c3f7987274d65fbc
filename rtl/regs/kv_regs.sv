// APB4 register block with shadow, pending and active configuration banks.
module kv_regs
  import kv_pkg::*;
  import kv_regs_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  logic          [  APB_ADDR_W-1:0] i_paddr,
    input  logic          [  APB_DATA_W-1:0] i_pwdata,
    input  logic          [APB_DATA_W/8-1:0] i_pstrb,
    // Protection attributes are accepted and ignored, every access has the same rights.
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [             2:0] i_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic          [  APB_DATA_W-1:0] o_prdata,
    output logic                             o_pready,
    output logic                             o_pslverr,
    output imu_cfg_t                         o_imu_cfg,
    output stream_cfg_t                      o_stream_cfg         [NUM_STREAMS],
    output logic                             o_stream_pending     [NUM_STREAMS],
    output stream_cfg_t                      o_stream_pend_cfg    [NUM_STREAMS],
    output src_cfg_t                         o_stream_pend_src    [NUM_STREAMS],
    output logic          [       GEN_W-1:0] o_stream_pend_gen    [NUM_STREAMS],
    input  logic                             i_stream_activate    [NUM_STREAMS],
    input  logic          [    SOURCE_W-1:0] i_stream_activate_src[NUM_STREAMS],
    input  logic          [       GEN_W-1:0] i_stream_activate_gen[NUM_STREAMS],
    output logic                             o_src_pending        [NUM_SOURCES],
    output src_cfg_t                         o_src_pend_cfg       [NUM_SOURCES],
    input  logic                             i_src_switch         [NUM_SOURCES],
    output src_cfg_t                         o_src_cfg            [NUM_SOURCES],
    output logic          [       GEN_W-1:0] o_src_gen            [NUM_SOURCES],
    output logic                             o_lens_wr_valid,
    output lens_wr_t                         o_lens_wr,
    input  logic          [  LENS_BANKS-1:0] i_lens_held          [NUM_SOURCES],
    output logic                             o_abort              [NUM_STREAMS],
    input  stream_event_t                    i_stream_event       [NUM_STREAMS],
    input  stream_state_e                    i_stream_state       [NUM_STREAMS],
    input  logic                             i_gap_event,
    input  logic                             i_query_early,
    input  logic                             i_query_late,
    input  logic                             i_clamp_event        [NUM_STREAMS],
    output logic                             o_irq
);

  localparam int STATUS_WORDS = 5;
  localparam int STM_WORDS = 30;
  localparam int LENS_LAST = LENS_WORDS - 1;
  localparam int LENS_LINE = LENS_GRID_X;

  // APB PHASES
  logic       ready_r;
  logic       ready_nxt;
  logic       access;
  logic       write;
  logic       prepare;
  logic       slverr_r;
  logic       slverr_nxt;
  logic       error_r;

  // MAP DECODE
  logic [4:0] map_page;
  logic       map_global;
  logic       map_imu;
  logic       map_src_shadow;
  logic       map_src_active;
  logic       map_stm_shadow;
  logic       map_stm_active;
  logic       map_status;
  logic       map_lens;
  logic [4:0] map_glb_index;
  logic [5:0] map_imu_index;
  logic [3:0] map_src_index;
  logic [4:0] map_stm_index;
  logic [2:0] map_sts_index;
  logic [2:0] map_lens_index;
  logic       map_lens_sel;
  logic       lens_data_error;
  logic       glb_mapped;
  logic       glb_writable;
  logic       mapped;
  logic       writable;

  // READ BANKS
  localparam int RD_GLOBAL = 0;
  localparam int RD_IMU = 1;
  localparam int RD_SRC_SHADOW = 2;  // + source
  localparam int RD_SRC_ACTIVE = RD_SRC_SHADOW + NUM_SOURCES;  // + source
  localparam int RD_STM_SHADOW = RD_SRC_ACTIVE + NUM_SOURCES;  // + stream
  localparam int RD_STM_ACTIVE = RD_STM_SHADOW + NUM_STREAMS;  // + stream
  localparam int RD_STATUS = RD_STM_ACTIVE + NUM_STREAMS;  // + stream
  localparam int RD_LENS = RD_STATUS + NUM_STREAMS;  // + source
  localparam int RD_BANKS = RD_LENS + NUM_SOURCES;

  logic          [      WORD_W-1:0] bank_word        [   RD_BANKS];
  logic          [    RD_BANKS-1:0] bank_pick;
  logic          [      WORD_W-1:0] rdata_nxt;
  logic          [      WORD_W-1:0] rdata_r;

  // REQUEST OF THE ACCESS PHASE
  logic                             req_valid_r;
  logic          [  APB_ADDR_W-1:0] req_addr_r;
  logic                             req_write_r;
  logic          [      WORD_W-1:0] req_wdata_r;
  logic          [      STRB_W-1:0] req_strb_r;
  logic          [             4:0] page;
  logic                             sel_global;
  logic                             sel_imu;
  logic                             sel_src_shadow;
  logic                             sel_src_active;
  logic                             sel_stm_shadow;
  logic                             sel_stm_active;
  logic                             sel_status;
  logic          [             4:0] glb_index;
  logic          [             5:0] imu_index;
  logic          [             3:0] src_index;
  logic          [    SOURCE_W-1:0] src_sel;
  logic          [             4:0] stm_index;
  logic          [    STREAM_W-1:0] stm_sel;
  logic          [             2:0] sts_index;
  logic          [    STREAM_W-1:0] sts_sel;
  logic                             sel_lens;
  logic          [             2:0] lens_index;
  logic          [    SOURCE_W-1:0] lens_sel;

  // WRITE ACTIONS
  logic          [       IRQ_W-1:0] wdata_lanes;
  logic          [ NUM_STREAMS-1:0] commit;
  logic          [ NUM_STREAMS-1:0] abort;
  logic          [       IRQ_W-1:0] irq_clear;
  logic                             write_imu;
  logic                             write_src;
  logic                             write_stm;
  logic                             write_irq_enable;
  logic                             write_lens_index [NUM_SOURCES];
  logic                             write_lens_data  [NUM_SOURCES];

  // BANKS
  imu_cfg_t                         imu_r;
  imu_cfg_t                         imu_nxt;
  src_cfg_t                         src_shadow_r     [NUM_SOURCES];
  src_cfg_t                         src_shadow_nxt   [NUM_SOURCES];
  src_cfg_t                         src_pend_r       [NUM_SOURCES];
  src_cfg_t                         src_pend_nxt     [NUM_SOURCES];
  logic                             src_pending_r    [NUM_SOURCES];
  logic                             src_pending_nxt  [NUM_SOURCES];
  src_cfg_t                         src_active_r     [NUM_SOURCES];
  src_cfg_t                         src_active_nxt   [NUM_SOURCES];
  logic          [       GEN_W-1:0] src_gen_r        [NUM_SOURCES];
  logic          [       GEN_W-1:0] src_gen_nxt      [NUM_SOURCES];
  logic          [       GEN_W-1:0] gen_count_r      [NUM_SOURCES];
  logic          [       GEN_W-1:0] gen_count_nxt    [NUM_SOURCES];
  logic          [       GEN_W-1:0] gen_commit       [NUM_SOURCES];
  logic                             src_commit       [NUM_SOURCES];
  src_cfg_t                         src_commit_cfg   [NUM_SOURCES];
  src_cfg_t                         src_shadow_view  [NUM_SOURCES];
  stream_cfg_t                      stm_shadow_r     [NUM_STREAMS];
  stream_cfg_t                      stm_shadow_nxt   [NUM_STREAMS];
  stream_cfg_t                      stm_pend_r       [NUM_STREAMS];
  stream_cfg_t                      stm_pend_nxt     [NUM_STREAMS];
  src_cfg_t                         stm_pend_src_r   [NUM_STREAMS];
  src_cfg_t                         stm_pend_src_nxt [NUM_STREAMS];
  logic          [       GEN_W-1:0] stm_pend_gen_r   [NUM_STREAMS];
  logic          [       GEN_W-1:0] stm_pend_gen_nxt [NUM_STREAMS];
  logic                             stm_pending_r    [NUM_STREAMS];
  logic                             stm_pending_nxt  [NUM_STREAMS];
  stream_cfg_t                      stm_active_r     [NUM_STREAMS];
  stream_cfg_t                      stm_active_nxt   [NUM_STREAMS];
  logic          [ NUM_STREAMS-1:0] abort_r;
  logic          [ NUM_STREAMS-1:0] activate_ok;

  // LENS TABLE BANKS
  logic          [LENS_INDEX_W-1:0] lens_index_r     [NUM_SOURCES];
  logic                             lens_ready_r     [NUM_SOURCES];
  logic                             lens_written_r   [NUM_SOURCES];
  logic                             lens_complete_r  [NUM_SOURCES];
  logic                             lens_sweep_r     [NUM_SOURCES];
  logic          [             5:0] lens_col_r       [NUM_SOURCES];
  lens_stretch_t                    lens_stretch_r   [NUM_SOURCES];
  logic          [ LENS_BANK_W-1:0] lens_shadow_r    [NUM_SOURCES];
  lens_word_t                       lens_line_r      [NUM_SOURCES] [LENS_LINE];  // last 33 words
  logic          [  LENS_BANKS-1:0] lens_held        [NUM_SOURCES];
  logic                             lens_free_any    [NUM_SOURCES];
  logic          [ LENS_BANK_W-1:0] lens_free        [NUM_SOURCES];
  lens_stretch_t                    lens_stretch_nxt [NUM_SOURCES];
  logic                             lens_wr_valid_r;
  lens_wr_t                         lens_wr_r;

  // STATUS AND COUNTERS
  logic          [     COUNT_W-1:0] frames_done_r    [NUM_STREAMS];
  logic          [     COUNT_W-1:0] frames_dropped_r [NUM_STREAMS];
  logic          [     COUNT_W-1:0] frames_skipped_r [NUM_STREAMS];
  logic          [     COUNT_W-1:0] clamp_count_r    [NUM_STREAMS];
  err_e                             last_error_r     [NUM_STREAMS];
  logic          [     COUNT_W-1:0] gap_count_r;
  logic          [     COUNT_W-1:0] early_count_r;
  logic          [     COUNT_W-1:0] giveup_count_r;
  logic          [       IRQ_W-1:0] irq_status_r;
  logic          [       IRQ_W-1:0] irq_status_nxt;
  logic          [       IRQ_W-1:0] irq_set;
  logic          [       IRQ_W-1:0] irq_enable_r;
  logic                             irq_r;

  // registered events
  logic                             done_event_r     [NUM_STREAMS];
  logic                             dropped_event_r  [NUM_STREAMS];
  logic                             skipped_event_r  [NUM_STREAMS];
  err_e                             error_event_r    [NUM_STREAMS];
  logic                             clamp_event_r    [NUM_STREAMS];
  logic                             gap_event_r;
  logic                             early_event_r;
  logic                             late_event_r;

  // counts as read
  logic          [     COUNT_W-1:0] frames_done_view [NUM_STREAMS];
  logic          [     COUNT_W-1:0] frames_drop_view [NUM_STREAMS];
  logic          [     COUNT_W-1:0] frames_skip_view [NUM_STREAMS];
  logic          [     COUNT_W-1:0] clamp_count_view [NUM_STREAMS];
  err_e                             last_error_view  [NUM_STREAMS];
  logic          [     COUNT_W-1:0] gap_count_view;
  logic          [     COUNT_W-1:0] early_count_view;
  logic          [     COUNT_W-1:0] giveup_view;

  // APB PHASES
  // A write completes in the cycle after its setup phase. A read waits one more
  // cycle, so that its word is decoded from the registered address and leaves a
  // flop, which keeps the APB inputs off the read multiplexer.
  assign access  = i_psel && i_penable && ready_r;
  assign prepare = i_psel && !access;
  assign write   = req_valid_r && ready_r && req_write_r;

  // The request is registered in every cycle that prepares an access, so the
  // write of the access phase decodes flops and not the late APB inputs. APB
  // holds the address, direction, data and strobes from setup to completion,
  // and a cycle that prepares an access is always followed by its access
  // phase, which completes when the block is ready.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= prepare;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prepare) begin
      req_addr_r  <= i_paddr;
      req_write_r <= i_pwrite;
      req_wdata_r <= i_pwdata;
      req_strb_r  <= i_pstrb;
    end
  end

  // A write is ready in the cycle after it is first prepared and a read in the
  // cycle after that. The error response rises only with the ready, so it stays
  // low while a read waits.
  always_comb begin
    if (!i_psel || access) begin
      ready_nxt = 1'b1;
    end else begin
      ready_nxt = i_pwrite || req_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r  <= 1'b0;
      slverr_r <= 1'b0;
      error_r  <= 1'b0;
    end else begin
      ready_r  <= ready_nxt;
      slverr_r <= prepare && ready_nxt && slverr_nxt;
      if (prepare) begin
        error_r <= slverr_nxt;
      end
    end
  end

  assign o_pready = ready_r;
  assign o_prdata = rdata_r;
  assign o_pslverr = slverr_r;
  assign slverr_nxt = !mapped || (i_pwrite && !writable) || lens_data_error;

  // MAP DECODE
  assign map_page = i_paddr[11:7];
  assign map_global = (map_page == PAGE_GLOBAL);
  assign map_imu = (i_paddr[11:8] == BLOCK_IMU);
  assign map_src_shadow = (map_page == PAGE_SRC_SHADOW);
  assign map_src_active = (map_page == PAGE_SRC_ACTIVE);
  assign map_stm_shadow = (i_paddr[11:9] == BLOCK_STM_SHADOW);
  assign map_stm_active = (i_paddr[11:9] == BLOCK_STM_ACTIVE);
  assign map_status = (map_page == PAGE_STATUS);
  assign map_glb_index = i_paddr[6:2];
  assign map_imu_index = i_paddr[7:2];
  assign map_src_index = i_paddr[5:2];
  assign map_stm_index = i_paddr[6:2];
  assign map_sts_index = i_paddr[4:2];
  assign map_lens = (map_page == PAGE_LENS) && !i_paddr[6];
  assign map_lens_index = i_paddr[4:2];
  assign map_lens_sel = i_paddr[5];

  // A table word is refused unless the shadow table bank is ready, the index is
  // inside the table and the whole word is written.
  assign lens_data_error = map_lens && i_pwrite && (map_lens_index == LENS_DATA)
      && (!lens_ready_r[map_lens_sel] || (int'(lens_index_r[map_lens_sel]) > LENS_LAST)
          || (i_pstrb != '1));

  always_comb begin
    glb_mapped   = 1'b0;
    glb_writable = 1'b0;
    case (map_glb_index)
      GLB_ID, GLB_GAP_COUNT, GLB_EARLY_COUNT, GLB_GIVEUP_COUNT: begin
        glb_mapped = 1'b1;
      end
      GLB_COMMIT, GLB_ABORT, GLB_IRQ_STATUS, GLB_IRQ_ENABLE: begin
        glb_mapped   = 1'b1;
        glb_writable = 1'b1;
      end
      default: glb_mapped = 1'b0;
    endcase
    mapped = (map_global && glb_mapped) || (map_imu && imu_mapped(map_imu_index)) ||
        (map_src_shadow && (map_src_index != SRC_GEN)) || map_src_active ||
        ((map_stm_shadow || map_stm_active) && (int'(map_stm_index) < STM_WORDS)) ||
        (map_status && (int'(map_sts_index) < STATUS_WORDS)) ||
        (map_lens && (map_lens_index <= LENS_STRETCH_Y));
    writable = (map_global && glb_writable) || (map_imu && imu_mapped(map_imu_index)) ||
        (map_src_shadow && (map_src_index != SRC_GEN)) ||
        (map_stm_shadow && (int'(map_stm_index) < STM_WORDS)) ||
        (map_lens && ((map_lens_index == LENS_INDEX) || (map_lens_index == LENS_DATA)));
  end

  // REQUEST DECODE
  assign page = req_addr_r[11:7];
  assign sel_global = (page == PAGE_GLOBAL);
  assign sel_imu = (req_addr_r[11:8] == BLOCK_IMU);
  assign sel_src_shadow = (page == PAGE_SRC_SHADOW);
  assign sel_src_active = (page == PAGE_SRC_ACTIVE);
  assign sel_stm_shadow = (req_addr_r[11:9] == BLOCK_STM_SHADOW);
  assign sel_stm_active = (req_addr_r[11:9] == BLOCK_STM_ACTIVE);
  assign sel_status = (page == PAGE_STATUS);
  assign glb_index = req_addr_r[6:2];
  assign imu_index = req_addr_r[7:2];
  assign src_index = req_addr_r[5:2];
  assign src_sel = req_addr_r[6];
  assign stm_index = req_addr_r[6:2];
  assign stm_sel = req_addr_r[8:7];
  assign sts_index = req_addr_r[4:2];
  assign sts_sel = req_addr_r[6:5];
  assign sel_lens = (page == PAGE_LENS) && !req_addr_r[6];
  assign lens_index = req_addr_r[4:2];
  assign lens_sel = req_addr_r[5];

  // READ DATA
  always_comb begin
    bank_word[RD_GLOBAL] = '0;
    case (glb_index)
      GLB_ID: bank_word[RD_GLOBAL] = ID_VALUE;
      GLB_COMMIT: begin
        for (int n = 0; n < NUM_STREAMS; n++) begin
          bank_word[RD_GLOBAL][n] = stm_pending_r[n];
        end
        for (int s = 0; s < NUM_SOURCES; s++) begin
          bank_word[RD_GLOBAL][COMMIT_SRC_LSB+s] = src_pending_r[s];
        end
      end
      GLB_IRQ_STATUS: bank_word[RD_GLOBAL][IRQ_W-1:0] = irq_status_r;
      GLB_IRQ_ENABLE: bank_word[RD_GLOBAL][IRQ_W-1:0] = irq_enable_r;
      GLB_GAP_COUNT: bank_word[RD_GLOBAL] = gap_count_view;
      GLB_EARLY_COUNT: bank_word[RD_GLOBAL] = early_count_view;
      GLB_GIVEUP_COUNT: bank_word[RD_GLOBAL] = giveup_view;
      default: bank_word[RD_GLOBAL] = '0;
    endcase

    bank_word[RD_IMU] = imu_read(imu_r, imu_index);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      bank_word[RD_SRC_SHADOW+s] = src_read(src_shadow_view[s], src_index);
      bank_word[RD_SRC_ACTIVE+s] = (src_index == SRC_GEN) ? WORD_W'(src_gen_r[s]) :
          src_read(src_active_r[s], src_index);
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      bank_word[RD_STM_SHADOW+n] = stream_read(stm_shadow_r[n], stm_index);
      bank_word[RD_STM_ACTIVE+n] = stream_read(stm_active_r[n], stm_index);
      bank_word[RD_STATUS+n] = '0;
      case (sts_index)
        STS_STATUS: begin
          bank_word[RD_STATUS+n][1:0] = i_stream_state[n];
          bank_word[RD_STATUS+n][STATUS_ERROR_LSB+:4] = last_error_view[n];
        end
        STS_FRAMES_DONE: bank_word[RD_STATUS+n] = frames_done_view[n];
        STS_FRAMES_DROPPED: bank_word[RD_STATUS+n] = frames_drop_view[n];
        STS_FRAMES_SKIPPED: bank_word[RD_STATUS+n] = frames_skip_view[n];
        STS_CLAMP_COUNT: bank_word[RD_STATUS+n] = clamp_count_view[n];
        default: bank_word[RD_STATUS+n] = '0;
      endcase
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      bank_word[RD_LENS+s] = '0;
      case (lens_index)
        LENS_INDEX: bank_word[RD_LENS+s][LENS_INDEX_W-1:0] = lens_index_r[s];
        LENS_STATUS: begin
          bank_word[RD_LENS+s][LENS_ST_READY] = lens_ready_r[s];
          bank_word[RD_LENS+s][LENS_ST_WRITTEN] = lens_written_r[s];
          bank_word[RD_LENS+s][LENS_ST_COMPLETE] = lens_complete_r[s];
          bank_word[RD_LENS+s][LENS_ST_SHADOW_LSB+:LENS_BANK_W] = lens_shadow_r[s];
          bank_word[RD_LENS+s][LENS_ST_PENDING_LSB+:LENS_BANK_W] = src_pend_r[s].lens_bank;
          bank_word[RD_LENS+s][LENS_ST_PENDING_VALID] = src_pending_r[s];
          bank_word[RD_LENS+s][LENS_ST_ACTIVE_LSB+:LENS_BANK_W] = src_active_r[s].lens_bank;
          bank_word[RD_LENS+s][LENS_ST_HELD_LSB+:LENS_BANKS] = i_lens_held[s];
        end
        LENS_STRETCH_X: bank_word[RD_LENS+s] = {lens_stretch_r[s].xy, lens_stretch_r[s].xx};
        LENS_STRETCH_Y: bank_word[RD_LENS+s] = {lens_stretch_r[s].yy, lens_stretch_r[s].yx};
        default: bank_word[RD_LENS+s] = '0;
      endcase
    end

    // An unmapped address and a write read zero.
    bank_pick = '0;
    if (!error_r && !req_write_r) begin
      bank_pick[RD_GLOBAL] = sel_global;
      bank_pick[RD_IMU] = sel_imu;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        bank_pick[RD_SRC_SHADOW+s] = sel_src_shadow && (int'(src_sel) == s);
        bank_pick[RD_SRC_ACTIVE+s] = sel_src_active && (int'(src_sel) == s);
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        bank_pick[RD_STM_SHADOW+n] = sel_stm_shadow && (int'(stm_sel) == n);
        bank_pick[RD_STM_ACTIVE+n] = sel_stm_active && (int'(stm_sel) == n);
        bank_pick[RD_STATUS+n] = sel_status && (int'(sts_sel) == n);
      end
      for (int s = 0; s < NUM_SOURCES; s++) begin
        bank_pick[RD_LENS+s] = sel_lens && (int'(lens_sel) == s);
      end
    end

    rdata_nxt = '0;
    for (int k = 0; k < RD_BANKS; k++) begin
      rdata_nxt = rdata_nxt | (bank_pick[k] ? bank_word[k] : '0);
    end
  end

  // The word is taken in every cycle of a prepared request. A read completes in
  // the cycle after the first of these, so it returns the contents of that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (req_valid_r) begin
      rdata_r <= rdata_nxt;
    end
  end

  // WRITE ACTIONS
  // Action and W1C bits take only the lanes whose strobe is set.
  assign wdata_lanes = IRQ_W'(req_wdata_r & lane_mask(req_strb_r));
  assign commit           = (write && sel_global && glb_index == GLB_COMMIT) ?
      wdata_lanes[NUM_STREAMS-1:0] : '0;
  assign abort            = (write && sel_global && glb_index == GLB_ABORT) ?
      wdata_lanes[NUM_STREAMS-1:0] : '0;
  assign irq_clear        = (write && sel_global && glb_index == GLB_IRQ_STATUS) ?
      wdata_lanes[IRQ_W-1:0] : '0;
  assign write_irq_enable = write && sel_global && (glb_index == GLB_IRQ_ENABLE);
  assign write_imu = write && sel_imu && imu_mapped(imu_index);
  assign write_src = write && sel_src_shadow && (src_index != SRC_GEN);

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_lens_write
    assign write_lens_index[s] = write && sel_lens && (int'(lens_sel) == s)
        && (lens_index == LENS_INDEX);
    assign write_lens_data[s] = write && sel_lens && (int'(lens_sel) == s)
        && (lens_index == LENS_DATA) && !error_r;
  end
  assign write_stm = write && sel_stm_shadow && (int'(stm_index) < STM_WORDS);

  // IMU BANK
  always_comb begin
    imu_nxt = imu_r;
    if (write_imu) begin
      imu_nxt = imu_write(imu_r, imu_index,
                          merge_lanes(imu_read(imu_r, imu_index), req_wdata_r, req_strb_r));
    end
  end

  // SOURCE BANKS
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      src_commit[s] = 1'b0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (commit[n] && int'(stm_shadow_r[n].source) == s) begin
          src_commit[s] = 1'b1;
        end
      end
      gen_commit[s]     = gen_count_r[s] + 1'b1;
      gen_count_nxt[s]  = src_commit[s] ? gen_commit[s] : gen_count_r[s];

      src_shadow_nxt[s] = src_shadow_r[s];
      if (write_src && int'(src_sel) == s) begin
        src_shadow_nxt[s] = src_write(
          src_shadow_r[s],
          src_index,
          merge_lanes(
            src_read(src_shadow_r[s], src_index), req_wdata_r, req_strb_r)
        );
      end

      // The committed settings take the shadow table if it was written, and
      // otherwise keep the table that the source would use next.
      src_commit_cfg[s] = src_shadow_r[s];
      if (lens_written_r[s]) begin
        src_commit_cfg[s].lens_bank     = lens_shadow_r[s];
        src_commit_cfg[s].lens_complete = lens_complete_r[s];
        src_commit_cfg[s].lens_stretch  = lens_stretch_r[s];
      end else if (src_pending_r[s]) begin
        src_commit_cfg[s].lens_bank     = src_pend_r[s].lens_bank;
        src_commit_cfg[s].lens_complete = src_pend_r[s].lens_complete;
        src_commit_cfg[s].lens_stretch  = src_pend_r[s].lens_stretch;
      end else begin
        src_commit_cfg[s].lens_bank     = src_active_r[s].lens_bank;
        src_commit_cfg[s].lens_complete = src_active_r[s].lens_complete;
        src_commit_cfg[s].lens_stretch  = src_active_r[s].lens_stretch;
      end

      src_shadow_view[s]           = src_shadow_r[s];
      src_shadow_view[s].lens_bank = lens_shadow_r[s];

      src_pend_nxt[s]              = src_commit[s] ? src_commit_cfg[s] : src_pend_r[s];
      src_pending_nxt[s]           = (src_commit[s] || src_pending_r[s]) && !i_src_switch[s];

      // A commit on the switch cycle goes straight to the active bank.
      src_active_nxt[s]            = src_active_r[s];
      src_gen_nxt[s]               = src_gen_r[s];
      if (i_src_switch[s] && src_commit[s]) begin
        src_active_nxt[s] = src_commit_cfg[s];
        src_gen_nxt[s]    = gen_commit[s];
      end else if (i_src_switch[s] && src_pending_r[s]) begin
        src_active_nxt[s] = src_pend_r[s];
        src_gen_nxt[s]    = gen_count_r[s];
      end
    end
  end

  // STREAM BANKS
  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      stm_shadow_nxt[n] = stm_shadow_r[n];
      if (write_stm && int'(stm_sel) == n) begin
        stm_shadow_nxt[n] = stream_write(
          stm_shadow_r[n],
          stm_index,
          merge_lanes(
            stream_read(stm_shadow_r[n], stm_index), req_wdata_r, req_strb_r)
        );
      end

      stm_pend_nxt[n]     = stm_pend_r[n];
      stm_pend_src_nxt[n] = stm_pend_src_r[n];
      stm_pend_gen_nxt[n] = stm_pend_gen_r[n];
      if (commit[n]) begin
        stm_pend_nxt[n]     = stm_shadow_r[n];
        stm_pend_src_nxt[n] = src_commit_cfg[stm_shadow_r[n].source];
        stm_pend_gen_nxt[n] = gen_commit[stm_shadow_r[n].source];
      end
      // The activation takes the pending bank only if it is the bank that the
      // scheduler checked, named by its source and generation. A commit in the
      // same cycle stays pending.
      activate_ok[n] = i_stream_activate[n] && stm_pending_r[n]
          && (stm_pend_r[n].source == i_stream_activate_src[n])
          && (stm_pend_gen_r[n] == i_stream_activate_gen[n]);
      stm_pending_nxt[n] = commit[n] || (stm_pending_r[n] && !activate_ok[n]);
      stm_active_nxt[n] = stm_active_r[n];
      if (activate_ok[n]) begin
        stm_active_nxt[n] = stm_pend_r[n];
      end

      if (abort[n]) begin
        stm_shadow_nxt[n].enable = 1'b0;
        stm_pend_nxt[n].enable   = 1'b0;
        stm_active_nxt[n].enable = 1'b0;
      end
    end
  end

  // BANK REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      imu_r   <= imu_reset();
      abort_r <= '0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        src_shadow_r[s]  <= '0;
        src_pend_r[s]    <= '0;
        src_pending_r[s] <= 1'b0;
        src_active_r[s]  <= '0;
        src_gen_r[s]     <= '0;
        gen_count_r[s]   <= '0;
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        stm_shadow_r[n]   <= '0;
        stm_pend_r[n]     <= '0;
        stm_pend_src_r[n] <= '0;
        stm_pend_gen_r[n] <= '0;
        stm_pending_r[n]  <= 1'b0;
        stm_active_r[n]   <= '0;
      end
    end else begin
      imu_r   <= imu_nxt;
      abort_r <= abort;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        src_shadow_r[s]  <= src_shadow_nxt[s];
        src_pend_r[s]    <= src_pend_nxt[s];
        src_pending_r[s] <= src_pending_nxt[s];
        src_active_r[s]  <= src_active_nxt[s];
        src_gen_r[s]     <= src_gen_nxt[s];
        gen_count_r[s]   <= gen_count_nxt[s];
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        stm_shadow_r[n]   <= stm_shadow_nxt[n];
        stm_pend_r[n]     <= stm_pend_nxt[n];
        stm_pend_src_r[n] <= stm_pend_src_nxt[n];
        stm_pend_gen_r[n] <= stm_pend_gen_nxt[n];
        stm_pending_r[n]  <= stm_pending_nxt[n];
        stm_active_r[n]   <= stm_active_nxt[n];
      end
    end
  end

  // LENS TABLE BANKS
  // A bank is held while it is the shadow, pending or active table of its
  // source, or while a record, event or frame names it. The next shadow table
  // bank is the lowest bank that nothing holds.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      lens_held[s] = i_lens_held[s];
      lens_held[s][src_active_r[s].lens_bank] = 1'b1;
      if (src_pending_r[s]) begin
        lens_held[s][src_pend_r[s].lens_bank] = 1'b1;
      end
      if (lens_ready_r[s]) begin
        lens_held[s][lens_shadow_r[s]] = 1'b1;
      end
      lens_free_any[s] = 1'b0;
      lens_free[s]     = '0;
      for (int b = LENS_BANKS - 1; b >= 0; b--) begin
        if (!lens_held[s][b]) begin
          lens_free_any[s] = 1'b1;
          lens_free[s]     = LENS_BANK_W'(b);
        end
      end
    end
  end

  // stretch of the sweep so far
  // The difference of two Q10.5 words is at most 0xFFFF in size, so the
  // 16-bit field never saturates.
  function automatic logic [LENS_STRETCH_W-1:0] stretch_max(
      input logic [LENS_STRETCH_W-1:0] old_max, input logic signed [LENS_OFF_W-1:0] a,
      input logic signed [LENS_OFF_W-1:0] b);
    logic signed [      LENS_OFF_W:0] diff;
    logic        [LENS_STRETCH_W-1:0] size;
    diff = (LENS_OFF_W + 1)'(a) - (LENS_OFF_W + 1)'(b);
    size = LENS_STRETCH_W'((diff < 0) ? -diff : diff);
    return (size > old_max) ? size : old_max;
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      lens_word_t word;
      lens_word_t left;
      lens_word_t above;
      word = lens_word_t'(req_wdata_r);
      left = lens_line_r[s][0];
      above = lens_line_r[s][LENS_LINE-1];
      lens_stretch_nxt[s] = lens_stretch_r[s];
      if (lens_col_r[s] != '0) begin
        lens_stretch_nxt[s].xx = stretch_max(lens_stretch_r[s].xx, word.dx, left.dx);
        lens_stretch_nxt[s].yx = stretch_max(lens_stretch_r[s].yx, word.dy, left.dy);
      end
      if (int'(lens_index_r[s]) >= LENS_GRID_X) begin
        lens_stretch_nxt[s].xy = stretch_max(lens_stretch_r[s].xy, word.dx, above.dx);
        lens_stretch_nxt[s].yy = stretch_max(lens_stretch_r[s].yy, word.dy, above.dy);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        lens_index_r[s]    <= '0;
        lens_ready_r[s]    <= 1'b1;
        lens_written_r[s]  <= 1'b0;
        lens_complete_r[s] <= 1'b0;
        lens_sweep_r[s]    <= 1'b1;
        lens_col_r[s]      <= '0;
        lens_stretch_r[s]  <= '0;
        lens_shadow_r[s]   <= LENS_BANK_W'(1);
      end
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (write_lens_index[s]) begin
          lens_index_r[s] <= LENS_INDEX_W'(merge_lanes(
              WORD_W'(lens_index_r[s]), req_wdata_r, req_strb_r
          ));
          lens_sweep_r[s] <= (merge_lanes(
              WORD_W'(lens_index_r[s]), req_wdata_r, req_strb_r
          ) [LENS_INDEX_W-1:0] == '0);
          lens_col_r[s] <= '0;
          lens_complete_r[s] <= 1'b0;
          lens_stretch_r[s] <= '0;
        end

        if (write_lens_data[s]) begin
          lens_index_r[s]   <= lens_index_r[s] + 1'b1;
          lens_written_r[s] <= 1'b1;
          lens_col_r[s]     <= (int'(lens_col_r[s]) == LENS_GRID_X - 1) ? '0 : lens_col_r[s] + 1'b1;
          if (lens_sweep_r[s]) begin
            lens_stretch_r[s] <= lens_stretch_nxt[s];
            if (int'(lens_index_r[s]) == LENS_LAST) begin
              lens_complete_r[s] <= 1'b1;
            end
          end
        end

        // A commit of a written table hands the bank over.
        if (src_commit[s] && lens_written_r[s]) begin
          lens_ready_r[s]    <= 1'b0;
          lens_written_r[s]  <= 1'b0;
          lens_index_r[s]    <= '0;
          lens_complete_r[s] <= 1'b0;
          lens_stretch_r[s]  <= '0;
          lens_sweep_r[s]    <= 1'b0;
        end

        // Taking a new shadow table bank starts a sweep.
        if (!lens_ready_r[s] && lens_free_any[s]) begin
          lens_shadow_r[s]   <= lens_free[s];
          lens_ready_r[s]    <= 1'b1;
          lens_index_r[s]    <= '0;
          lens_sweep_r[s]    <= 1'b1;
          lens_col_r[s]      <= '0;
          lens_complete_r[s] <= 1'b0;
          lens_stretch_r[s]  <= '0;
        end
      end
    end
  end

  // The line of the last 33 words gives the neighbours above and to the left.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (write_lens_data[s]) begin
        lens_line_r[s][0] <= lens_word_t'(req_wdata_r);
        for (int k = 1; k < LENS_LINE; k++) begin
          lens_line_r[s][k] <= lens_line_r[s][k-1];
        end
      end
    end
  end

  // table write port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lens_wr_valid_r <= 1'b0;
    end else begin
      lens_wr_valid_r <= 1'b0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (write_lens_data[s]) begin
          lens_wr_valid_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lens_wr_r.source <= lens_sel;
    lens_wr_r.bank   <= lens_shadow_r[lens_sel];
    lens_wr_r.index  <= lens_index_r[lens_sel];
    lens_wr_r.data   <= lens_word_t'(req_wdata_r);
  end

  // STATUS AND COUNTERS
  // Counter events are registered on arrival, to keep the ports off the
  // incrementers, and are counted a cycle later. A read adds the registered
  // event to its count, so it returns what a count taken at once would hold.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_event_r   <= 1'b0;
      early_event_r <= 1'b0;
      late_event_r  <= 1'b0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        done_event_r[n]    <= 1'b0;
        dropped_event_r[n] <= 1'b0;
        skipped_event_r[n] <= 1'b0;
        error_event_r[n]   <= ERR_NONE;
        clamp_event_r[n]   <= 1'b0;
      end
    end else begin
      gap_event_r   <= i_gap_event;
      early_event_r <= i_query_early;
      late_event_r  <= i_query_late;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        done_event_r[n]    <= i_stream_event[n].frame_done;
        dropped_event_r[n] <= i_stream_event[n].frame_dropped;
        skipped_event_r[n] <= i_stream_event[n].frame_skipped;
        error_event_r[n]   <= i_stream_event[n].error;
        clamp_event_r[n]   <= i_clamp_event[n];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_count_r    <= '0;
      early_count_r  <= '0;
      giveup_count_r <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        frames_done_r[n]    <= '0;
        frames_dropped_r[n] <= '0;
        frames_skipped_r[n] <= '0;
        clamp_count_r[n]    <= '0;
        last_error_r[n]     <= ERR_NONE;
      end
    end else begin
      if (gap_event_r) begin
        gap_count_r <= gap_count_r + 1'b1;
      end
      if (early_event_r) begin
        early_count_r <= early_count_r + 1'b1;
      end
      if (late_event_r) begin
        giveup_count_r <= giveup_count_r + 1'b1;
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (done_event_r[n]) begin
          frames_done_r[n] <= frames_done_r[n] + 1'b1;
        end
        if (dropped_event_r[n]) begin
          frames_dropped_r[n] <= frames_dropped_r[n] + 1'b1;
          last_error_r[n]     <= error_event_r[n];
        end
        if (skipped_event_r[n]) begin
          frames_skipped_r[n] <= frames_skipped_r[n] + 1'b1;
        end
        if (clamp_event_r[n]) begin
          clamp_count_r[n] <= clamp_count_r[n] + 1'b1;
        end
      end
    end
  end

  // counts as read
  always_comb begin
    gap_count_view   = gap_event_r ? gap_count_r + 1'b1 : gap_count_r;
    early_count_view = early_event_r ? early_count_r + 1'b1 : early_count_r;
    giveup_view      = late_event_r ? giveup_count_r + 1'b1 : giveup_count_r;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      frames_done_view[n] = done_event_r[n] ? frames_done_r[n] + 1'b1 : frames_done_r[n];
      frames_drop_view[n] = dropped_event_r[n] ? frames_dropped_r[n] + 1'b1 : frames_dropped_r[n];
      frames_skip_view[n] = skipped_event_r[n] ? frames_skipped_r[n] + 1'b1 : frames_skipped_r[n];
      clamp_count_view[n] = clamp_event_r[n] ? clamp_count_r[n] + 1'b1 : clamp_count_r[n];
      last_error_view[n]  = dropped_event_r[n] ? error_event_r[n] : last_error_r[n];
    end
  end

  // INTERRUPTS
  always_comb begin
    irq_set             = '0;
    irq_set[IRQ_GAP]    = i_gap_event;
    irq_set[IRQ_GIVEUP] = i_query_late;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      irq_set[IRQ_DONE_LSB+n] = i_stream_event[n].frame_done;
      irq_set[IRQ_DROP_LSB+n] = i_stream_event[n].frame_dropped;
    end
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      if (write_irq_enable) begin
        irq_enable_r <= merge_lanes(WORD_W'(irq_enable_r), req_wdata_r, req_strb_r) [IRQ_W-1:0];
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // OUTPUTS
  assign o_imu_cfg       = imu_r;
  assign o_irq           = irq_r;
  assign o_lens_wr_valid = lens_wr_valid_r;
  assign o_lens_wr       = lens_wr_r;

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      o_src_pending[s]  = src_pending_r[s];
      o_src_pend_cfg[s] = src_pend_r[s];
      o_src_cfg[s]      = src_active_r[s];
      o_src_gen[s]      = src_gen_r[s];
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_stream_cfg[n]      = stm_active_r[n];
      o_stream_pending[n]  = stm_pending_r[n];
      o_stream_pend_cfg[n] = stm_pend_r[n];
      o_stream_pend_src[n] = stm_pend_src_r[n];
      o_stream_pend_gen[n] = stm_pend_gen_r[n];
      o_abort[n]           = abort_r[n];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_not_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);
  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> req_valid_r && (i_paddr == req_addr_r) && (i_pwrite == req_write_r)
               && (!i_pwrite || ((i_pwdata == req_wdata_r) && (i_pstrb == req_strb_r))));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_pick));
  a_read_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable && !i_pwrite |=> !o_pready);
  a_slverr_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_request_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r && ready_r |-> access);
  a_slverr_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable);
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ));

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_stream_checks
    a_abort_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort[n] |=> !o_abort[n]);
    a_abort_disables :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort[n] |-> !o_stream_cfg[n].enable && !o_stream_pend_cfg[n].enable);
    a_activate_clears :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      activate_ok[n] && !commit[n] |=> !o_stream_pending[n]);
    a_commit_pends :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) commit[n] |=> o_stream_pending[n]);
    a_activate_keeps_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      activate_ok[n] && !abort[n] |-> stm_active_nxt[n] == stm_pend_r[n]);
    a_stale_activate_ignored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !activate_ok[n] && !abort[n] |-> stm_active_nxt[n] == stm_active_r[n]);
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source_checks
    a_switch_clears :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_src_switch[s] |=> !o_src_pending[s]);
    a_lens_write_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_lens_data[s] |-> lens_ready_r[s] && (int'(lens_index_r[s]) <= LENS_LAST));
    a_lens_shadow_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lens_ready_r[s] |-> (lens_shadow_r[s] != src_active_r[s].lens_bank)
                          && (!src_pending_r[s] || (lens_shadow_r[s] != src_pend_r[s].lens_bank)));
    a_lens_bank_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(lens_shadow_r[s]) < LENS_BANKS) && (int'(src_active_r[s].lens_bank) < LENS_BANKS));
  end
`endif

endmodule
