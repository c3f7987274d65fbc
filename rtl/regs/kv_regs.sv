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

  localparam int LENS_LAST = LENS_WORDS - 1;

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

  // APB PORT
  logic                             req_valid;
  logic                             req_write;
  logic          [      WORD_W-1:0] req_wdata;
  logic          [      STRB_W-1:0] req_strb;
  logic                             req_error;
  logic                             sel_global;
  logic                             sel_imu;
  logic                             sel_src_shadow;
  logic                             sel_src_active;
  logic                             sel_stm_shadow;
  logic                             sel_stm_active;
  logic                             sel_status;
  logic                             sel_lens;
  logic          [             4:0] glb_index;
  logic          [             5:0] imu_index;
  logic          [             3:0] src_index;
  logic          [    SOURCE_W-1:0] src_sel;
  logic          [             4:0] stm_index;
  logic          [    STREAM_W-1:0] stm_sel;
  logic          [             2:0] sts_index;
  logic          [    STREAM_W-1:0] sts_sel;
  logic          [             2:0] lens_index;
  logic          [    SOURCE_W-1:0] lens_sel;
  logic          [ NUM_STREAMS-1:0] commit;
  logic          [ NUM_STREAMS-1:0] abort;
  logic          [       IRQ_W-1:0] irq_clear;
  logic                             write_irq_enable;
  logic                             write_imu;
  logic                             write_src;
  logic                             write_stm;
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
  logic                             lens_ready_r     [NUM_SOURCES];
  logic          [ LENS_BANK_W-1:0] lens_shadow_r    [NUM_SOURCES];
  logic          [  LENS_BANKS-1:0] lens_held        [NUM_SOURCES];
  logic                             lens_free_any    [NUM_SOURCES];
  logic          [ LENS_BANK_W-1:0] lens_free        [NUM_SOURCES];
  logic                             lens_take        [NUM_SOURCES];
  logic          [LENS_INDEX_W-1:0] window_index     [NUM_SOURCES];
  logic                             window_written   [NUM_SOURCES];
  logic                             window_complete  [NUM_SOURCES];
  lens_stretch_t                    window_stretch   [NUM_SOURCES];

  // STATUS AND COUNTERS
  logic          [      WORD_W-1:0] status_word      [NUM_STREAMS];
  logic          [     COUNT_W-1:0] gap_count_view;
  logic          [     COUNT_W-1:0] early_count_view;
  logic          [     COUNT_W-1:0] giveup_view;
  logic          [       IRQ_W-1:0] irq_status;
  logic          [       IRQ_W-1:0] irq_enable;

  // APB PORT
  kv_regs_apb u_apb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_paddr           (i_paddr),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .i_lens_ready      (lens_ready_r),
      .i_lens_index      (window_index),
      .o_req_valid       (req_valid),
      .o_req_write       (req_write),
      .o_req_wdata       (req_wdata),
      .o_req_strb        (req_strb),
      .o_req_error       (req_error),
      .o_sel_global      (sel_global),
      .o_sel_imu         (sel_imu),
      .o_sel_src_shadow  (sel_src_shadow),
      .o_sel_src_active  (sel_src_active),
      .o_sel_stm_shadow  (sel_stm_shadow),
      .o_sel_stm_active  (sel_stm_active),
      .o_sel_status      (sel_status),
      .o_sel_lens        (sel_lens),
      .o_glb_index       (glb_index),
      .o_imu_index       (imu_index),
      .o_src_index       (src_index),
      .o_src_sel         (src_sel),
      .o_stm_index       (stm_index),
      .o_stm_sel         (stm_sel),
      .o_sts_index       (sts_index),
      .o_sts_sel         (sts_sel),
      .o_lens_index      (lens_index),
      .o_lens_sel        (lens_sel),
      .o_commit          (commit),
      .o_abort           (abort),
      .o_irq_clear       (irq_clear),
      .o_write_irq_enable(write_irq_enable),
      .o_write_imu       (write_imu),
      .o_write_src       (write_src),
      .o_write_stm       (write_stm),
      .o_write_lens_index(write_lens_index),
      .o_write_lens_data (write_lens_data)
  );

  assign o_prdata = rdata_r;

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
      GLB_IRQ_STATUS: bank_word[RD_GLOBAL][IRQ_W-1:0] = irq_status;
      GLB_IRQ_ENABLE: bank_word[RD_GLOBAL][IRQ_W-1:0] = irq_enable;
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
      bank_word[RD_STATUS+n] = status_word[n];
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      bank_word[RD_LENS+s] = '0;
      case (lens_index)
        LENS_INDEX: bank_word[RD_LENS+s][LENS_INDEX_W-1:0] = window_index[s];
        LENS_STATUS: begin
          bank_word[RD_LENS+s][LENS_ST_READY] = lens_ready_r[s];
          bank_word[RD_LENS+s][LENS_ST_WRITTEN] = window_written[s];
          bank_word[RD_LENS+s][LENS_ST_COMPLETE] = window_complete[s];
          bank_word[RD_LENS+s][LENS_ST_SHADOW_LSB+:LENS_BANK_W] = lens_shadow_r[s];
          bank_word[RD_LENS+s][LENS_ST_PENDING_LSB+:LENS_BANK_W] = src_pend_r[s].lens_bank;
          bank_word[RD_LENS+s][LENS_ST_PENDING_VALID] = src_pending_r[s];
          bank_word[RD_LENS+s][LENS_ST_ACTIVE_LSB+:LENS_BANK_W] = src_active_r[s].lens_bank;
          bank_word[RD_LENS+s][LENS_ST_HELD_LSB+:LENS_BANKS] = i_lens_held[s];
        end
        LENS_STRETCH_X: bank_word[RD_LENS+s] = {window_stretch[s].xy, window_stretch[s].xx};
        LENS_STRETCH_Y: bank_word[RD_LENS+s] = {window_stretch[s].yy, window_stretch[s].yx};
        default: bank_word[RD_LENS+s] = '0;
      endcase
    end

    // An unmapped address and a write read zero.
    bank_pick = '0;
    if (!req_error && !req_write) begin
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
    end else if (req_valid) begin
      rdata_r <= rdata_nxt;
    end
  end

  // IMU BANK
  always_comb begin
    imu_nxt = imu_r;
    if (write_imu) begin
      imu_nxt =
          imu_write(imu_r, imu_index, merge_lanes(imu_read(imu_r, imu_index), req_wdata, req_strb));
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
            src_read(src_shadow_r[s], src_index), req_wdata, req_strb)
        );
      end

      // The committed settings take the shadow table if it was written, and
      // otherwise keep the table that the source would use next.
      src_commit_cfg[s] = src_shadow_r[s];
      if (window_written[s]) begin
        src_commit_cfg[s].lens_bank     = lens_shadow_r[s];
        src_commit_cfg[s].lens_complete = window_complete[s];
        src_commit_cfg[s].lens_stretch  = window_stretch[s];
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
            stream_read(stm_shadow_r[n], stm_index), req_wdata, req_strb)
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
      lens_take[s] = !lens_ready_r[s] && lens_free_any[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        lens_ready_r[s]  <= 1'b1;
        lens_shadow_r[s] <= LENS_BANK_W'(1);
      end
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        // A commit of a written table hands the bank over.
        if (src_commit[s] && window_written[s]) begin
          lens_ready_r[s] <= 1'b0;
        end

        // Taking a new shadow table bank starts a sweep.
        if (lens_take[s]) begin
          lens_shadow_r[s] <= lens_free[s];
          lens_ready_r[s]  <= 1'b1;
        end
      end
    end
  end

  kv_regs_lens u_lens (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wdata      (req_wdata),
      .i_strb       (req_strb),
      .i_sel        (lens_sel),
      .i_write_index(write_lens_index),
      .i_write_data (write_lens_data),
      .i_shadow     (lens_shadow_r),
      .i_commit     (src_commit),
      .i_take       (lens_take),
      .o_index      (window_index),
      .o_written    (window_written),
      .o_complete   (window_complete),
      .o_stretch    (window_stretch),
      .o_wr_valid   (o_lens_wr_valid),
      .o_wr         (o_lens_wr)
  );

  // STATUS AND COUNTERS
  kv_regs_status u_status (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stream_event    (i_stream_event),
      .i_stream_state    (i_stream_state),
      .i_gap_event       (i_gap_event),
      .i_query_early     (i_query_early),
      .i_query_late      (i_query_late),
      .i_clamp_event     (i_clamp_event),
      .i_irq_clear       (irq_clear),
      .i_write_irq_enable(write_irq_enable),
      .i_wdata           (req_wdata),
      .i_strb            (req_strb),
      .i_sts_index       (sts_index),
      .o_status_word     (status_word),
      .o_gap_count       (gap_count_view),
      .o_early_count     (early_count_view),
      .o_giveup_count    (giveup_view),
      .o_irq_status      (irq_status),
      .o_irq_enable      (irq_enable),
      .o_irq             (o_irq)
  );

  // OUTPUTS
  assign o_imu_cfg = imu_r;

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
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_pick));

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
      write_lens_data[s] |-> lens_ready_r[s] && (int'(window_index[s]) <= LENS_LAST));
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
