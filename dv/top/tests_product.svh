  // PRODUCT LOAD
  localparam int PRODUCT_LINE = 2304;  // cycles per source row, the timebase counts the clock
  localparam int PRODUCT_PERIOD = 6_000_000;  // cycles between SOFs at 60 Hz
  localparam int PRODUCT_TRIGGER = 3_000_000;  // cycles between 120 Hz triggers
  localparam int PRODUCT_GYRO_LEAD = 1_000_000;  // cycles of gyro before the first SOF
  localparam int PRODUCT_SAMPLE = 45_000;  // ticks between 8 kHz gyro samples
  localparam real PRODUCT_TICK = 1.0 / 360.0e6;
  localparam real ROLL_3DEG = 3.0 * 3.14159265358979 / 180.0;

  // Register words of the worked example, offsets 0x00 to 0x74 of the stream banks and 0x00 to
  // 0x2C of the source bank, as the register specification lists them.
  localparam bit [31:0] EXAMPLE_SOURCE[12] = '{
      32'h8000_0000, 32'h0000_0000, 32'h0240_0000, 32'h0A20_1200, 32'h0103_2400, 32'h016C_8000,
      32'h0000_0900, 32'h000A_FC80, 32'h0E10_0000, 32'h0E10_0000, 32'h08FF_8000, 32'h050F_8000};
  localparam bit [31:0] EXAMPLE_PREVIEW[30] = '{
      32'h0000_3301, 32'h0600_0800, 32'h0002_ECCC, 32'h0000_8199, 32'h0001_84CD, 32'h0001_84CD,
      32'h0081_02EC, 32'h05DC_1040, 32'h0020_700F, 32'h8000_0000, 32'h0000_0000, 32'h86C0_0000,
      32'h0000_0000, 32'hA000_0000, 32'h0000_0000, 32'hA120_0000, 32'h0000_0000, 32'hA000_0000,
      32'h0000_0000, 32'h0090_0000, 32'h0002_1000, 32'h0060_0000, 32'h0000_0000, 32'h000E_4600,
      32'h000A_FC80, 32'h0000_1000, 32'h0666_0666, 32'h1999_0CCD, 32'h6666_3333, 32'hFFFF_B333};
  localparam bit [31:0] EXAMPLE_BULK[30] = '{
      32'h0000_1301, 32'h0870_0F00, 32'h0000_E665, 32'h0000_8199, 32'h0001_147B, 32'h0001_147B,
      32'h0081_00E6, 32'h0000_0180, 32'h0010_6080, 32'h8000_0000, 32'h0000_0000, 32'h86C0_0000,
      32'h0000_0000, 32'h9000_0000, 32'h0000_0000, 32'h9480_0000, 32'h0000_0000, 32'h9000_0000,
      32'h0000_0000, 32'h0180_0000, 32'h0003_1E00, 32'h00FD_2000, 32'h0000_0000, 32'hFFFA_81C0,
      32'h000A_FC80, 32'h0000_1000, 32'h0666_0666, 32'h1999_0CCD, 32'h6666_3333, 32'hFFFF_B333};

  localparam bit [31:0] EXAMPLE_INBETWEEN[30] = '{
      32'h0000_5301, 32'h0600_0800, 32'h0002_ECCC, 32'h0000_8199, 32'h0001_84CD, 32'h0001_84CD,
      32'h0081_02EC, 32'h0000_0140, 32'h0000_4070, 32'h8000_0000, 32'h0000_0000, 32'h86C0_0000,
      32'h0000_0000, 32'hA200_0000, 32'h0000_0000, 32'hA320_0000, 32'h0000_0000, 32'hA200_0000,
      32'h0000_0000, 32'h0090_0000, 32'h0002_1000, 32'h0060_0000, 32'h0000_1FFF, 32'hFFFA_81C0,
      32'h000A_FC80, 32'h0000_1000, 32'h0666_0666, 32'h1999_0CCD, 32'h6666_3333, 32'hFFFF_B333};

  longint product_sof;  // cycle of the first SOF of source 0

  // PACING PROBES
  // Over one frame of a chosen stream, every cycle in which execute hands the writer no beat is
  // given one cause, taken in this order: the writer holds a beat (write channel), execute holds
  // issued work (execute pipeline), some stream's head block is ready (scheduler), some head is
  // walked and waits for fills (fills), and otherwise the state of the chosen stream's head
  // block in the planner (footprint, walks, ways, MSHR quota, rows), or no block dispatched
  // (scheduler). The walk engine's cycles, lookups and refusals are counted by stream.
`ifndef KV_GATE
  typedef enum int {
    PACE_WRITE, PACE_EXEC, PACE_SCHED, PACE_FILLS, PACE_FOOTPRINT, PACE_WALKS, PACE_WAYS,
    PACE_MSHR, PACE_ROWS, PACE_NO_BLOCK, PACE_CAUSES
  } pace_cause_e;

  bit     pace_enable = 0;
  int     pace_stream = 2;
  bit     pace_active = 0;
  bit     pace_finished = 0;
  longint pace_start, pace_end, pace_beats;
  longint pace_idle[PACE_CAUSES];
  longint pace_walking[NUM_STREAMS];
  longint pace_loading[NUM_STREAMS];
  longint pace_lookups[NUM_STREAMS];
  longint pace_refused[NUM_STREAMS][4];
  longint pace_engine_idle;
  longint pace_takeovers[NUM_STREAMS];
  longint read_outstanding[4];  // beats requested and not yet returned, by AXI ID
  longint read_beats;
  longint read_in_flight[4];  // sum over the window of read_outstanding
  pf_status_e pace_refusal[NUM_STREAMS][LOOKAHEAD];

  logic                 pace_head_valid [NUM_STREAMS];
  logic                 pace_head_walked[NUM_STREAMS];
  logic [SEQ_W-1:0]     pace_head_seq   [NUM_STREAMS];
  logic                 pace_frame_done [NUM_STREAMS];

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_pace
    assign pace_head_seq[n] = u_eis.u_sched.g_stream[n].u_frame.u_blocks.issue_seq_r;
    assign pace_head_valid[n] = u_eis.u_sched.g_stream[n].u_frame.u_blocks.head_valid;
    assign pace_head_walked[n] =
        u_eis.u_sched.g_stream[n].u_frame.u_blocks.walked_r[pace_head_seq[n][SLOT_W-1:0]];
    assign pace_frame_done[n] = u_eis.u_sched.g_stream[n].u_frame.u_blocks.o_done;
  end

  function automatic pace_cause_e pace_classify();
    int b, s;
    if (u_eis.pix_valid === 1'b1 && u_eis.pix_ready !== 1'b1) return PACE_WRITE;
    if (u_eis.exec_valid === 1'b1 || u_eis.u_sched.exec_beats_all != '0) return PACE_EXEC;
    for (int n = 0; n < NUM_STREAMS; n++)
      if (u_eis.u_sched.head_ready[n] === 1'b1) return PACE_SCHED;
    for (int n = 0; n < NUM_STREAMS; n++)
      if (u_eis.u_sched.head_filling[n] === 1'b1) return PACE_FILLS;
    b = pace_stream;
    if (pace_head_valid[b] !== 1'b1) return PACE_NO_BLOCK;
    if (pace_head_walked[b] === 1'b1) return PACE_SCHED;
    s = int'(pace_head_seq[b][SLOT_W-1:0]);
    if (u_eis.u_planner.slot_valid_r[b][s] !== 1'b1) return PACE_WALKS;
    if (u_eis.u_planner.fp_ready_r[b][s] !== 1'b1) return PACE_FOOTPRINT;
    if (u_eis.u_planner.retry_r[b][s] === 1'b1 || u_eis.u_planner.wait_r[b][s] === 1'b1
        || u_eis.u_planner.rewound_r[b][s] === 1'b1)
      return (pace_refusal[b][s] == PF_RETRY_MSHR) ? PACE_MSHR : PACE_WAYS;
    if (u_eis.u_planner.hold_r[b] === 1'b1) return PACE_MSHR;
    if (u_eis.u_planner.lost_r[b][s] === 1'b1) return PACE_WAYS;
    if (u_eis.u_planner.issued_r[b][s] !== 1'b1 && u_eis.u_planner.ready_row[b][s] !== 1'b1)
      return PACE_ROWS;
    return PACE_WALKS;
  endfunction

  // Reads at the AXI port, one ID per stream. The count is kept from reset so that reads
  // issued before the window are known when it opens.
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (read_outstanding[i]) read_outstanding[i] = 0;
    end else begin
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1)
        read_outstanding[axi.arid] += longint'(axi.arlen) + 1;
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1) read_outstanding[axi.rid]--;
    end
  end

  always @(posedge clk) begin
    if (pace_enable && rst_n && !pace_finished) begin
      if (!pace_active && u_eis.frame_start[pace_stream] === 1'b1) begin
        pace_active = 1;
        pace_start = longint'(cycle);
        pace_beats = 0;
        pace_engine_idle = 0;
        foreach (pace_idle[c]) pace_idle[c] = 0;
        for (int n = 0; n < NUM_STREAMS; n++) begin
          pace_walking[n] = 0;
          pace_loading[n] = 0;
          pace_lookups[n] = 0;
          pace_takeovers[n] = 0;
          for (int k = 0; k < 4; k++) pace_refused[n][k] = 0;
        end
        read_beats = 0;
        foreach (read_in_flight[i]) read_in_flight[i] = 0;
      end else if (pace_active) begin
        if (axi.rvalid === 1'b1 && axi.rready === 1'b1) read_beats++;
        foreach (read_in_flight[i]) read_in_flight[i] += read_outstanding[i];
        if (u_eis.pix_valid === 1'b1 && u_eis.pix_ready === 1'b1) pace_beats++;
        else pace_idle[pace_classify()]++;
        if (u_eis.u_planner.act_valid_r === 1'b1) pace_walking[u_eis.u_planner.act_stream_r]++;
        else if (u_eis.u_planner.load_valid_r === 1'b1) pace_loading[u_eis.u_planner.load_stream_r]++;
        else pace_engine_idle++;
        if (u_eis.u_planner.issue === 1'b1) pace_lookups[u_eis.u_planner.act_stream_r]++;
        if (u_eis.u_planner.rsp_refuse === 1'b1)
          pace_refused[u_eis.u_planner.trk_head.stream][int'(u_eis.pf_rsp.status)]++;
        if (u_eis.pf_lost_valid === 1'b1) pace_takeovers[u_eis.pf_lost_stream]++;
        if (pace_frame_done[pace_stream] === 1'b1) begin
          pace_active = 0;
          pace_finished = 1;
          pace_end = longint'(cycle);
        end
      end
      if (u_eis.u_planner.rsp_refuse === 1'b1)
        pace_refusal[u_eis.u_planner.trk_head.stream][u_eis.u_planner.trk_head.slot] =
            u_eis.pf_rsp.status;
    end
  end

  function automatic void report_pacing();
    string names[PACE_CAUSES] = '{"write channel", "execute pipeline", "scheduler", "fills",
                                  "footprint", "walks", "ways", "MSHR quota", "rows",
                                  "no block dispatched"};
    longint span, idle;
    string line;
    if (!pace_finished) begin
      kv_report::check(0, $sformatf("stream %0d frame not finished, no pacing figures", pace_stream));
      return;
    end
    span = pace_end - pace_start;
    idle = 0;
    foreach (pace_idle[c]) idle += pace_idle[c];
    kv_report::check(idle + pace_beats == span,
                     $sformatf("pacing: %0d beats and %0d idle cycles in %0d", pace_beats, idle, span));
    kv_report::note($sformatf("pacing over stream %0d frame, cycles %0d to %0d (%0d): %0d beats (%.3f pixels per cycle), %0d execute idle",
                              pace_stream, pace_start, pace_end, span, pace_beats,
                              4.0 * real'(pace_beats) / real'(span), idle));
    line = "";
    foreach (pace_idle[c])
      line = {line, $sformatf(" %s %0d (%.1f%%);", names[c], pace_idle[c],
                              100.0 * real'(pace_idle[c]) / real'(span))};
    kv_report::note({"execute idle by cause:", line});
    for (int n = 0; n < NUM_STREAMS; n++)
      if (pace_walking[n] + pace_loading[n] + pace_lookups[n] > 0)
        kv_report::note($sformatf("walk engine, stream %0d: %0d cycles walking (%.1f%%), %0d loading, %0d lookups, refused %0d for ways, %0d for MSHRs, %0d footprint, %0d takeovers",
                                  n, pace_walking[n], 100.0 * real'(pace_walking[n]) / real'(span),
                                  pace_loading[n], pace_lookups[n], pace_refused[n][PF_RETRY_WAY],
                                  pace_refused[n][PF_RETRY_MSHR], pace_refused[n][PF_FOOTPRINT],
                                  pace_takeovers[n]));
    kv_report::note($sformatf("walk engine idle %0d cycles (%.1f%%)", pace_engine_idle,
                              100.0 * real'(pace_engine_idle) / real'(span)));
    // A line is 64 bytes, two beats of the read port.
    line = "";
    for (int n = 0; n < 4; n++)
      line = {line, $sformatf(" stream %0d %.1f;", n, real'(read_in_flight[n]) / 2.0 / real'(span))};
    kv_report::note($sformatf("read port: %0d beats, busy %.1f%% of the window; mean lines in flight by stream:%s",
                              read_beats, 100.0 * real'(read_beats) / real'(span), line));
  endfunction
`else
  bit pace_enable = 0;
  int pace_stream = 2;
  function automatic void report_pacing();
    kv_report::check(0, "the pacing probes read RTL state and do not run on the netlist");
  endfunction
`endif

  // Source 0 of the worked example, with its pitch and planes checked against the frames.
  function automatic kv_src_config example_source(kv_frame_set set);
    kv_src_config cfg;
    cfg = new();
    cfg.base = 40'h00_8000_0000;
    cfg.buf_stride = 32'h0240_0000;
    cfg.width = 4608;
    cfg.height = 2592;
    cfg.pitch = 9216;
    cfg.ring_count = 3;
    cfg.p010 = 1;
    cfg.chroma_offset = 32'h016C_8000;
    cfg.line_time = PRODUCT_LINE;
    cfg.exposure = 720000;
    cfg.fx = 32'h0E10_0000;
    cfg.fy = 32'h0E10_0000;
    cfg.cx = 32'h08FF_8000;
    cfg.cy = 32'h050F_8000;
    kv_report::check(set.width == cfg.width && set.height == cfg.height && set.p010 &&
                     set.pitch == cfg.pitch && set.chroma_offset == cfg.chroma_offset &&
                     set.buffers == cfg.ring_count,
                     $sformatf("product frames are %0dx%0d pitch %0d chroma at %0d in %0d buffers",
                               set.width, set.height, set.pitch, set.chroma_offset, set.buffers));
    return cfg;
  endfunction

  // Streams 1, 2 and 3 of the worked example, derived as firmware does from a 10% margin.
  function automatic kv_stream_config example_stream(int n, kv_src_config src);
    kv_stream_config cfg;
    cfg = new();
    cfg.source = 0;
    cfg.eis_en = 1;
    cfg.rs_en = 1;
    cfg.bicubic = 1;
    cfg.rd_win_lo = 40'h00_8000_0000;
    cfg.rd_win_hi = 40'h00_86C0_0000;
    cfg.prod_timeout = 720000;
    cfg.rd_timeout = 4096;
    if (n == 3) begin
      cfg.out_w = 2048;
      cfg.out_h = 1536;
      cfg.ext_trigger = 1;
      cfg.trig_rows = 8191;
      cfg.weight = 64;
      cfg.bucket_depth = 1;
      cfg.bucket_period = 0;
      cfg.way_mask = 8'h70;
      cfg.mshr_quota = 64;
      cfg.mshr_reserve = 0;
      cfg.lead = -360000;
      cfg.place_output(src, 40'h00_A200_0000, 2);
    end else if (n == 1) begin
      cfg.out_w = 2048;
      cfg.out_h = 1536;
      cfg.preview = 1;
      cfg.weight = 64;
      cfg.bucket_depth = 16;
      cfg.bucket_period = 1500;
      cfg.way_mask = 8'h0F;
      cfg.mshr_quota = 112;
      cfg.mshr_reserve = 32;
      cfg.place_output(src, 40'h00_A000_0000, 2);
      cfg.dst_stride = 32'h0090_0000;
      cfg.wr_win_hi = 40'h00_A120_0000;
    end else begin
      cfg.out_w = 3840;
      cfg.out_h = 2160;
      cfg.weight = 128;
      cfg.bucket_depth = 1;
      cfg.bucket_period = 0;
      cfg.way_mask = 8'h80;
      cfg.mshr_quota = 96;
      cfg.mshr_reserve = 16;
      cfg.lead = -360000;
      cfg.place_output(src, 40'h00_9000_0000, 3);
      cfg.dst_pitch = 7680;
      cfg.dst_chroma_offset = 32'h00FD_2000;
      cfg.dst_stride = 32'h0180_0000;
      cfg.wr_win_hi = 40'h00_9480_0000;
    end
    cfg.set_margin(src, 10);
    if (n == 1) cfg.lead = preview_lead_rule(cfg, src);
    return cfg;
  endfunction

  // Every register word the register layer will write must equal the specification's table.
  function automatic void check_example_words(kv_src_config src, kv_stream_config preview,
                                              kv_stream_config bulk);
    int bad;
    bad = 0;
    for (int k = 0; k < 12; k++)
      if (src.word(4 * k) != EXAMPLE_SOURCE[k]) begin
        bad++;
        kv_report::note($sformatf("source word 0x%02h is 0x%08h, example 0x%08h", 4 * k,
                                  src.word(4 * k), EXAMPLE_SOURCE[k]));
      end
    for (int k = 0; k < 30; k++) begin
      if (preview.word(4 * k) != EXAMPLE_PREVIEW[k]) begin
        bad++;
        kv_report::note($sformatf("stream 1 word 0x%02h is 0x%08h, example 0x%08h", 4 * k,
                                  preview.word(4 * k), EXAMPLE_PREVIEW[k]));
      end
      if (bulk.word(4 * k) != EXAMPLE_BULK[k]) begin
        bad++;
        kv_report::note($sformatf("stream 2 word 0x%02h is 0x%08h, example 0x%08h", 4 * k,
                                  bulk.word(4 * k), EXAMPLE_BULK[k]));
      end
    end
    kv_report::check(bad == 0, $sformatf("%0d register words differ from the worked example", bad));
  endfunction

  function automatic void check_inbetween_words(kv_stream_config reread);
    int bad;
    bad = 0;
    for (int k = 0; k < 30; k++)
      if (reread.word(4 * k) != EXAMPLE_INBETWEEN[k]) begin
        bad++;
        kv_report::note($sformatf("stream 3 word 0x%02h is 0x%08h, example 0x%08h", 4 * k,
                                  reread.word(4 * k), EXAMPLE_INBETWEEN[k]));
      end
    kv_report::check(bad == 0, $sformatf("%0d stream 3 words differ from the worked example", bad));
  endfunction

  // Common start of the product runs: IMU registers of the example, source 0 preloaded with
  // its three buffers, gyro at 8 kHz with hand shake, and the producer at 2304 cycles a row.
  task automatic product_bring_up(output kv_frame_set set);
    set = load_frames("product_p010_4608");
    src_cfg[0] = example_source(set);
    src_cfg[1] = src_cfg[0];
    sb.frames[0] = set;
    sb.frames[1] = set;
    sb.src_cfg[0] = src_cfg[0];
    sb.src_cfg[1] = src_cfg[1];
    sb.band_checks = 1;
    sb.verbose_latency = 1;
    preload(set, src_cfg[0]);
    producer[0].line_time = PRODUCT_LINE;
    producer[0].height = src_cfg[0].height;
    producer[0].ring_count = src_cfg[0].ring_count;
    producer[0].exposure = src_cfg[0].exposure;
    producer[0].vblank = PRODUCT_PERIOD - PRODUCT_LINE * src_cfg[0].height;
    imu_cfg = new();
    imu_cfg.group_delay = 32'h0000_0E10;
    imu_cfg.gap_limit = 32'h0001_07AC;
    imu_cfg.tick_scale = 32'h000B_EE33;
    imu_cfg.giveup_limit = 32'h000F_4240;
    imu_gen.tick_seconds = PRODUCT_TICK;
    imu_gen.period = PRODUCT_SAMPLE;
    imu_gen.bias_raw = imu_cfg.bias;
    sb.set_imu(imu_cfg);
    wait_until_ready();
    regs.apb.write(REG_IMU_GROUP_DELAY, imu_cfg.group_delay);
    regs.apb.write(REG_IMU_GAP_LIMIT, imu_cfg.gap_limit);
    regs.apb.write(REG_IMU_TICK_SCALE, imu_cfg.tick_scale);
    regs.apb.write(REG_IMU_GIVEUP_LIMIT, 32'(imu_cfg.giveup_limit));
    imu_gen.start(TIMEBASE_START + 200);
    fork
      forever begin
        repeat (250_000) @(posedge clk);
        kv_report::note($sformatf("cycle %0d: bands checked %0d %0d, frames begun %0d %0d", cycle,
                                  sb.bands_verified[1], sb.bands_verified[2], sb.frames_begun[1],
                                  sb.frames_begun[2]));
      end
    join_none
  endtask

  // The calls of the firmware example: both streams and source 0 in one commit.
  task automatic product_commit(kv_stream_config preview, kv_stream_config bulk);
    bit [31:0] value;
    stream_cfg[1] = preview;
    stream_cfg[2] = bulk;
    regs.program_source(0, src_cfg[0]);
    regs.program_stream(1, preview);
    regs.program_stream(2, bulk);
    sb.pending_cfg[1] = preview;
    sb.pending_cfg[2] = bulk;
    regs.commit(4'b0110);
    regs.apb.read(REG_COMMIT, value);
    kv_report::check(value == 32'h0000_0106, $sformatf("COMMIT reads 0x%08h after the commit", value));
    regs.apb.write(REG_IRQ_ENABLE, 32'h0000_0066);
  endtask

  // kv_status(2) as the example reads it.
  task automatic product_status(int n, int done_min);
    bit [31:0] done, dropped, status;
    regs.apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_DONE), done);
    regs.apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_DROPPED), dropped);
    regs.apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_STATUS), status);
    kv_report::note($sformatf("kv_status(%0d): frames_done %0d, frames_dropped %0d, last_error %0d",
                              n, done, dropped, status[11:8]));
    kv_report::check(done >= done_min && dropped == 0 && status[11:8] == 0,
                     $sformatf("stream %0d status: done %0d dropped %0d last_error %0d", n, done,
                               dropped, status[11:8]));
  endtask

  // Bytes the streams wrote so far; P010 output has three bytes per pixel.
  function automatic longint written_bytes();
    return mem.write_bytes[0] + mem.write_bytes[1] + mem.write_bytes[2] + mem.write_bytes[3];
  endfunction

  // Preview bands of the first frame of a stream: worst from a release and the worst of each
  // mesh cell, with the first count bands only when count is not negative.
  function automatic void report_bands(int stream, int count);
    longint worst, cell_worst[16];
    int timed, counted, worst_band, cell_rows;
    string cells;
    worst = 0;
    timed = 0;
    counted = 0;
    worst_band = -1;
    foreach (cell_worst[c]) cell_worst[c] = -1;
    cell_rows = kv_pixel_model::cell_h(stream_cfg[stream].out_h);
    foreach (sb.band_times[k])
      if (sb.band_times[k].stream == stream && sb.band_times[k].frame_id == 0 &&
          (count < 0 || counted < count)) begin
        int c;
        counted++;
        c = sb.band_times[k].band * 16 / cell_rows;
        if (sb.band_times[k].latency > cell_worst[c]) cell_worst[c] = sb.band_times[k].latency;
        if (sb.band_times[k].from_release) begin
          timed++;
          if (sb.band_times[k].latency > worst) begin
            worst = sb.band_times[k].latency;
            worst_band = sb.band_times[k].band;
          end
        end
      end
    cells = "";
    foreach (cell_worst[c]) if (cell_worst[c] >= 0) cells = {cells, $sformatf(" %0d", cell_worst[c])};
    kv_report::note($sformatf("preview bands %0d, %0d timed from a row release, worst %0d cycles (band %0d, target 11000); worst band of each mesh cell:%s",
                              counted, timed, worst, worst_band, cells));
  endfunction

  // Aggregate output over whole frames. The window runs from the start of the earliest counted
  // frame to the last write response of the latest, and counts every byte written in it.
  function automatic real whole_frame_rate(int first_frame, output longint start_cycle,
                                           output longint end_cycle, output int frames,
                                           input int only_stream = -1);
    longint bytes_start, bytes_end;
    start_cycle = -1;
    end_cycle = -1;
    frames = 0;
    bytes_start = 0;
    bytes_end = 0;
    for (int n = 0; n < NUM_STREAMS; n++)
      for (int k = 0; k < sb.finished[n].size(); k++) begin
        kv_frame_state frame;
        frame = sb.finished[n][k];
        if (!frame.checked || frame.dropped || frame.end_cycle < 0 ||
            int'(frame.record.frame_id) < first_frame || (only_stream >= 0 && n != only_stream))
          continue;
        frames++;
        if (start_cycle < 0 || frame.start_cycle < start_cycle) begin
          start_cycle = frame.start_cycle;
          bytes_start = frame.bytes_start;
        end
        if (frame.end_cycle > end_cycle) begin
          end_cycle = frame.end_cycle;
          bytes_end = frame.bytes_end;
        end
      end
    if (frames == 0 || end_cycle <= start_cycle) return 0.0;
    return real'(bytes_end - bytes_start) / 3.0 / real'(end_cycle - start_cycle);
  endfunction

  // Roll of about 3 degrees across a stretch of time, in seconds of the gyro stream, clockwise
  // for a negative sign and none for zero.
  function automatic void add_roll(longint from_cycle, longint to_cycle, int sign = 1);
    real start_s, stop_s;
    if (sign == 0) return;
    start_s = real'(from_cycle) * PRODUCT_TICK;
    stop_s = real'(to_cycle) * PRODUCT_TICK;
    imu_gen.add_pan(start_s, stop_s, 0.0, 0.0, real'(sign) * ROLL_3DEG / (stop_s - start_s));
  endfunction

  // Firmware example of the requirements, register for register. Streams 1 and 2 follow the
  // first SOF of source 0. Stream 3 is committed with them and gets no trigger in this run,
  // because no source frame is complete before the first frames of the others end.
  task automatic test_product_example();
    kv_frame_set set;
    kv_stream_config preview, bulk, reread;
    int bands;
    if (!$value$plusargs("product_bands=%d", bands)) bands = -1;
    product_bring_up(set);
    preview = example_stream(1, src_cfg[0]);
    bulk = example_stream(2, src_cfg[0]);
    reread = example_stream(3, src_cfg[0]);
    check_example_words(src_cfg[0], preview, bulk);
    check_inbetween_words(reread);
    commit_120hz(preview, bulk, reread);
    product_sof = longint'(cycle) + PRODUCT_GYRO_LEAD;
    producer[0].start_at(TIMEBASE_START + longint'(cycle) + PRODUCT_GYRO_LEAD);
    // The gyro stream starts near cycle 0, so its seconds count from there.
    add_roll(product_sof, product_sof + PRODUCT_PERIOD);
    if (bands < 0) begin
      while (sb.frames_checked[1] < 1 || sb.frames_checked[2] < 1) @(posedge clk);
    end else begin
      while (sb.bands_verified[1] < bands || sb.bands_verified[2] < bands) @(posedge clk);
    end
    kv_report::note($sformatf("bands checked bit for bit: stream 1 %0d of 96, stream 2 %0d of 135",
                              sb.bands_verified[1], sb.bands_verified[2]));
    report_bands(1, -1);
    if (bands < 0) begin
      longint start_cycle, end_cycle;
      int frames;
      real rate;
      for (int n = 1; n <= 2; n++) begin
        rate = whole_frame_rate(0, start_cycle, end_cycle, frames, n);
        kv_report::note($sformatf("stream %0d frame 0 from cycle %0d to its last write response in cycle %0d; output of both streams %.3f pixels per cycle in that time",
                                  n, start_cycle, end_cycle, rate));
      end
    end
    product_status(2, bands < 0 ? 1 : 0);
    product_status(1, bands < 0 ? 1 : 0);
  endtask

  // Preview latency under product load. Source 0 writes one frame first with no stream
  // running. Then the bulk stream reads that complete frame (external trigger with a row
  // threshold above the height, so it always takes the last complete frame), which keeps it
  // backlogged: every row is released and every horizon has passed. The preview follows the
  // next frame from its top, so every band is timed from the release of its last row. The
  // camera rolls by about 3 degrees over each of the two frames, in the sense of product_roll
  // (1, -1, or 0 for no roll).
  task automatic test_product_latency();
    kv_frame_set set;
    kv_stream_config preview, bulk;
    int bands, roll;
    bit whole;
    longint second_sof, busy_start, busy_end, busy_bytes;
    real busy_rate;
    if (!$value$plusargs("product_bands=%d", bands)) bands = 18;
    whole = $test$plusargs("whole_frames");
    if (!$value$plusargs("product_roll=%d", roll)) roll = 1;
    kv_report::check(roll >= -1 && roll <= 1, $sformatf("product_roll %0d is not -1, 0 or 1", roll));
    kv_report::note($sformatf("roll of %0d degrees over each frame", 3 * roll));
    product_bring_up(set);
    preview = example_stream(1, src_cfg[0]);
    bulk = example_stream(2, src_cfg[0]);
    preview.ext_trigger = 1;
    preview.trig_rows = 0;
    // A diagnostic run may deepen the preview's token bucket; the test itself keeps the example's.
    if ($value$plusargs("preview_depth=%d", preview.bucket_depth))
      kv_report::note($sformatf("diagnostic run: preview token bucket depth %0d", preview.bucket_depth));
    bulk.ext_trigger = 1;
    bulk.trig_rows = 8191;
    override_settings(preview, bulk);
    pace_enable = whole;
    pace_stream = 2;
    product_commit(preview, bulk);
    product_sof = longint'(cycle) + PRODUCT_GYRO_LEAD;
    second_sof = product_sof + PRODUCT_PERIOD;
    producer[0].start_at(TIMEBASE_START + longint'(cycle) + PRODUCT_GYRO_LEAD);
    add_roll(product_sof, second_sof, roll);
    add_roll(second_sof, second_sof + 1_350_000, roll);
    kv_report::note($sformatf("preview lead %0d ticks (%.1f rows)", preview.lead,
                              real'(preview.lead) / PRODUCT_LINE));
    triggers.start(2, PRODUCT_PERIOD, int'(second_sof + 16 - triggers.cycle));
    triggers.start(1, PRODUCT_TRIGGER, int'(second_sof + 2 * PRODUCT_LINE - triggers.cycle));
    while (sb.frames_begun[1] < 1) @(posedge clk);
    busy_start = longint'(cycle);
    busy_bytes = written_bytes();
    kv_report::check(sb.frames_begun[2] == 1 && sb.current[2] != null && !sb.current[2].checked,
                     "bulk frame running when the preview frame begins");
    while (sb.bands_verified[1] < bands) @(posedge clk);
    busy_end = longint'(cycle);
    busy_rate = real'(written_bytes() - busy_bytes) / 3.0 / real'(busy_end - busy_start);
    kv_report::check(sb.frames_checked[2] == 0,
                     $sformatf("bulk frame still running after %0d preview bands", bands));
    kv_report::note($sformatf("aggregate output %.3f pixels per cycle from cycle %0d to %0d, both streams busy",
                              busy_rate, busy_start, busy_end));
    report_bands(1, bands);
    check_band_bound(1, bands);
    if (whole) begin
      longint start_cycle, end_cycle;
      int frames;
      real rate;
      while (sb.frames_checked[1] < 1 || sb.frames_checked[2] < 1) @(posedge clk);
      // The preview follows the producer, so the whole frame of the backlogged bulk stream sets
      // the window, and the preview's output in it counts too.
      rate = whole_frame_rate(0, start_cycle, end_cycle, frames, 2);
      kv_report::note($sformatf("output over the whole bulk frame %.3f pixels per cycle from cycle %0d to %0d (target 3.4)",
                                rate, start_cycle, end_cycle));
      kv_report::check(rate >= 3.4, $sformatf("output over whole frames %.3f below 3.4", rate));
      report_bands(1, -1);
      check_band_bound(1, -1);
      report_pacing();
    end
    product_status(2, whole ? 1 : 0);
    product_status(1, whole ? 1 : 0);
  endtask

  // Cache settings other than the worked example's, for measuring them at the product sizes.
  function automatic void override_settings(kv_stream_config preview, kv_stream_config bulk);
    int value;
    if ($value$plusargs("preview_ways=%h", value)) preview.way_mask = 8'(value);
    if ($value$plusargs("bulk_ways=%h", value)) bulk.way_mask = 8'(value);
    if ($value$plusargs("preview_quota=%d", value)) preview.mshr_quota = value;
    if ($value$plusargs("preview_reserve=%d", value)) preview.mshr_reserve = value;
    if ($value$plusargs("bulk_quota=%d", value)) bulk.mshr_quota = value;
    if ($value$plusargs("bulk_reserve=%d", value)) bulk.mshr_reserve = value;
    kv_report::note($sformatf("settings: preview ways 0x%02h quota %0d reserve %0d, bulk ways 0x%02h quota %0d reserve %0d",
                              preview.way_mask, preview.mshr_quota, preview.mshr_reserve,
                              bulk.way_mask, bulk.mshr_quota, bulk.mshr_reserve));
  endfunction

  // Every band of the first count bands of a stream whose last needed row is released after
  // its frame began, within 11,000 cycles of that release. The scoreboard times a band that was
  // released while an earlier band was still unwritten from the frame start, so the start is
  // recovered from that figure and the band is bounded here as well.
  function automatic bit band_follows(band_time_t entry);
    longint start_cycle;
    if (entry.from_release) return 1;
    start_cycle = entry.written - entry.latency;
    return entry.released > start_cycle && entry.released > 0;
  endfunction

  function automatic void check_band_bound(int stream, int count, int frame_id = -1);
    int counted, timed;
    counted = 0;
    timed = 0;
    foreach (sb.band_times[k])
      if (sb.band_times[k].stream == stream && (frame_id < 0 || sb.band_times[k].frame_id == frame_id)
          && (count < 0 || counted < count)) begin
        counted++;
        if (band_follows(sb.band_times[k])) begin
          timed++;
          kv_report::check(sb.band_times[k].written - sb.band_times[k].released <= 11000,
                           $sformatf("preview frame %0d band %0d written %0d cycles after row %0d was released",
                                     sb.band_times[k].frame_id, sb.band_times[k].band,
                                     sb.band_times[k].written - sb.band_times[k].released,
                                     sb.band_times[k].row));
        end
      end
    kv_report::check(count < 0 || timed >= count,
                     $sformatf("%0d of %0d preview bands timed from a row release", timed, count));
  endfunction

  // Ways of the 120 Hz configuration other than the worked example's, for measuring them.
  function automatic void settings_120hz(kv_stream_config viewfinder, kv_stream_config bulk,
                                         kv_stream_config reread);
    int value;
    if ($value$plusargs("viewfinder_ways=%h", value)) viewfinder.way_mask = 8'(value);
    if ($value$plusargs("reread_ways=%h", value)) reread.way_mask = 8'(value);
    if ($value$plusargs("bulk_ways=%h", value)) bulk.way_mask = 8'(value);
    kv_report::note($sformatf("settings: viewfinder ways 0x%02h quota %0d reserve %0d, bulk ways 0x%02h quota %0d reserve %0d, in-between stream ways 0x%02h quota %0d reserve %0d weight %0d",
                              viewfinder.way_mask, viewfinder.mshr_quota, viewfinder.mshr_reserve,
                              bulk.way_mask, bulk.mshr_quota, bulk.mshr_reserve, reread.way_mask,
                              reread.mshr_quota, reread.mshr_reserve, reread.weight));
  endfunction

  // 120 Hz viewfinder over source 0. Stream 1 follows every SOF from the first. Stream 3 takes
  // the last complete frame at the display's in-between trigger, half a source period after
  // each SOF from the second on. Stream 2 re-reads the last complete frame at every 120 Hz
  // trigger from the second SOF, so a trigger is always waiting when its frame ends and it
  // stays backlogged. Every band of every viewfinder frame is bounded, and the frames of
  // product_frames source periods after the first are counted, all with the other two streams
  // running.
  task automatic test_product_120hz();
    kv_frame_set set;
    kv_stream_config viewfinder, bulk, reread;
    int roll, periods;
    longint second_sof, start_cycle, end_cycle;
    int frames;
    real rate;
    if (!$value$plusargs("product_frames=%d", periods)) periods = 2;
    if (!$value$plusargs("product_roll=%d", roll)) roll = 1;
    kv_report::check(roll >= -1 && roll <= 1, $sformatf("product_roll %0d is not -1, 0 or 1", roll));
    kv_report::note($sformatf("roll of %0d degrees over each source frame", 3 * roll));
    product_bring_up(set);
    viewfinder = example_stream(1, src_cfg[0]);
    bulk = example_stream(2, src_cfg[0]);
    reread = example_stream(3, src_cfg[0]);
    settings_120hz(viewfinder, bulk, reread);
    bulk.ext_trigger = 1;
    bulk.trig_rows = 8191;
    pace_enable = 1;
    pace_stream = 2;
    commit_120hz(viewfinder, bulk, reread);
    product_sof = longint'(cycle) + PRODUCT_GYRO_LEAD;
    second_sof = product_sof + PRODUCT_PERIOD;
    producer[0].start_at(TIMEBASE_START + longint'(cycle) + PRODUCT_GYRO_LEAD);
    for (int k = 0; k <= periods; k++)
      add_roll(product_sof + k * PRODUCT_PERIOD, product_sof + (k + 1) * PRODUCT_PERIOD, roll);
    triggers.start(2, PRODUCT_TRIGGER, int'(second_sof + 16 - triggers.cycle));
    triggers.start(3, PRODUCT_PERIOD, int'(second_sof + PRODUCT_TRIGGER - triggers.cycle));
    while (sb.frames_checked[1] < periods + 1) @(posedge clk);
    kv_report::check(sb.frames_checked[2] >= periods && sb.frames_checked[3] >= periods,
                     $sformatf("%0d bulk and %0d in-between frames written beside %0d viewfinder frames",
                               sb.frames_checked[2], sb.frames_checked[3], sb.frames_checked[1]));
    for (int f = 0; f <= periods; f++) begin
      report_frame_bands(1, f);
      check_band_bound(1, -1, f);
      check_every_band_timed(1, f, viewfinder.out_h / 16);
    end
    for (int k = 0; k < sb.finished[3].size(); k++)
      kv_report::note($sformatf("in-between frame %0d: began in cycle %0d, %0d cycles to its last write response",
                                sb.finished[3][k].record.frame_id, sb.finished[3][k].start_cycle,
                                sb.finished[3][k].end_cycle - sb.finished[3][k].start_cycle));
    rate = whole_frame_rate(0, start_cycle, end_cycle, frames, 2);
    kv_report::note($sformatf("output of the three streams over %0d whole bulk frames %.3f pixels per cycle from cycle %0d to %0d",
                              frames, rate, start_cycle, end_cycle));
    report_pacing();
    product_status(1, periods + 1);
    product_status(2, periods);
    product_status(3, periods);
  endtask

  task automatic commit_120hz(kv_stream_config viewfinder, kv_stream_config bulk,
                              kv_stream_config reread);
    bit [31:0] value;
    stream_cfg[1] = viewfinder;
    stream_cfg[2] = bulk;
    stream_cfg[3] = reread;
    regs.program_source(0, src_cfg[0]);
    regs.program_stream(1, viewfinder);
    regs.program_stream(2, bulk);
    regs.program_stream(3, reread);
    sb.pending_cfg[1] = viewfinder;
    sb.pending_cfg[2] = bulk;
    sb.pending_cfg[3] = reread;
    regs.commit(4'b1110);
    regs.apb.read(REG_COMMIT, value);
    kv_report::check(value == 32'h0000_010E, $sformatf("COMMIT reads 0x%08h after the commit", value));
    regs.apb.write(REG_IRQ_ENABLE, 32'h0000_00EE);
  endtask

  // Worst band of one frame of a stream from the release of its last needed row.
  function automatic void report_frame_bands(int stream, int frame_id);
    longint worst;
    int counted, worst_band;
    worst = -1;
    counted = 0;
    worst_band = -1;
    foreach (sb.band_times[k])
      if (sb.band_times[k].stream == stream && sb.band_times[k].frame_id == frame_id) begin
        counted++;
        if (band_follows(sb.band_times[k]) &&
            sb.band_times[k].written - sb.band_times[k].released > worst) begin
          worst = sb.band_times[k].written - sb.band_times[k].released;
          worst_band = sb.band_times[k].band;
        end
      end
    kv_report::note($sformatf("stream %0d frame %0d: %0d bands, worst %0d cycles from the release (band %0d, target 11000)",
                              stream, frame_id, counted, worst, worst_band));
  endfunction

  // A following viewfinder frame has every band timed from a release after its start.
  function automatic void check_every_band_timed(int stream, int frame_id, int bands);
    int timed;
    timed = 0;
    foreach (sb.band_times[k])
      if (sb.band_times[k].stream == stream && sb.band_times[k].frame_id == frame_id &&
          band_follows(sb.band_times[k]))
        timed++;
    kv_report::check(timed == bands, $sformatf("stream %0d frame %0d: %0d of %0d bands released after the frame began",
                                               stream, frame_id, timed, bands));
  endfunction

  // Lead of a viewfinder by the rule of the mesh specification (Viewfinder lead), rounded up to
  // whole line times as the worked example programs it.
  function automatic int preview_lead_rule(kv_stream_config cfg, kv_src_config src);
    longint cell_rows, dv, rows, least;
    cell_rows = kv_pixel_model::cell_h(cfg.out_h);
    dv = (cell_rows % 16 == 0) ? cell_rows - 15 : cell_rows;
    rows = ((dv * cfg.scale_y + 65535) >>> 16) + 2 * longint'(cfg.margin_y) + 1;
    least = rows * src.line_time + longint'(imu_cfg.group_delay) + PRODUCT_SAMPLE + 3600;
    return int'((least + src.line_time - 1) / src.line_time * src.line_time);
  endfunction

  // INTERRUPTS
  // A W1C write of IRQ_STATUS.imu_gap whose access phase is the cycle in which a gap sets the
  // bit. The latency from the acceptance of the sample after a gap to the gap event is taken
  // from the first gap and used to aim the writes at the next ones.
  task automatic test_irq_clear_race();
    kv_stream_config cfg;
    bit [31:0] value;
    longint accept_cycle, latency;
    int seen, aimed;
    for (int k = 1; k <= 6; k++) imu_gen.add_gap(40 * k, 1);
    bring_up("src_p010_testsrc2");
    regs.apb.write(REG_IRQ_ENABLE, 32'h0000_0301);
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    start_stream(0, cfg);
    producer[0].start(2000);
    latency = -1;
    seen = imu_gen.accepted.size();
    aimed = 0;
    while (aimed < 5) begin
      bit gapped;
      @(posedge clk);
      if (latency < 0 && u_eis.gap_event === 1'b1) begin
        latency = longint'(cycle) - accept_cycle;
        kv_report::note($sformatf("gap event %0d cycles after the sample was accepted", latency));
      end
      if (imu_gen.accepted.size() == seen) continue;
      seen = imu_gen.accepted.size();
      gapped = seen > 1 &&
          imu_gen.accepted[seen-1].count != ((imu_gen.accepted[seen-2].count + 1) & 16'hFFFF);
      if (!gapped) continue;
      accept_cycle = imu_gen.accepted[seen-1].cycle;
      if (latency < 0) continue;
      // The setup phase begins at the edge two before the one that ends the event cycle.
      while (longint'(cycle) < accept_cycle + latency - 2) @(posedge clk);
      begin
        bit err;
        int races;
        races = sb.race_seen[8];
        regs.apb.access(1'b1, REG_IRQ_STATUS, 32'h0000_0100, 4'hF, value, err, 1'b1);
        repeat (2) @(posedge clk);
        kv_report::note($sformatf("clear aimed at cycle %0d: %s", accept_cycle + latency,
                                  (sb.race_seen[8] > races) ? "met the gap event" : "missed it"));
        regs.apb.read(REG_IRQ_STATUS, value);
        if (sb.race_seen[8] > races)
          kv_report::check(value[8] == 1'b1 && prod.irq === 1'b1,
                           $sformatf("IRQ_STATUS 0x%03h, o_irq %b after a clear in the set cycle",
                                     value, prod.irq));
      end
      aimed++;
      // A plain clear afterwards.
      regs.apb.write(REG_IRQ_STATUS, 32'h0000_0100);
      regs.apb.read(REG_IRQ_STATUS, value);
      kv_report::check(value[8] == 1'b0, $sformatf("IRQ_STATUS 0x%03h after a plain clear", value));
    end
    kv_report::check(latency > 2, $sformatf("gap event latency %0d cycles", latency));
    kv_report::check(sb.race_seen[8] >= 1,
                     $sformatf("%0d of %0d clears met the gap event", sb.race_seen[8], aimed));
    wait_frames(0, 1);
    regs.apb.write(REG_IRQ_STATUS, 32'h0000_03FF);
    regs.apb.read(REG_IRQ_STATUS, value);
    repeat (3) @(posedge clk);
    kv_report::check(sb.irq_checks > 0 && sb.irq_mismatches == 0,
                     $sformatf("o_irq compared in %0d cycles with %0d mismatches", sb.irq_checks,
                               sb.irq_mismatches));
  endtask

  // End of every run: all status registers read (the register monitor checks each against its
  // prediction) and the frame_done events matched with the frames seen complete at the ports.
  task automatic check_status_registers();
    int state, error, done, drops, skipped, clamped;
    bit [31:0] value;
    int reads_before;
    if (!rst_n) return;
    repeat (2) @(posedge clk);
    reads_before = sb.register_reads;
    for (int n = 0; n < NUM_STREAMS; n++) regs.status(n, state, error, done, drops, skipped, clamped);
    regs.apb.read(REG_IRQ_STATUS, value);
    regs.apb.read(REG_IRQ_ENABLE, value);
    regs.apb.read(REG_GAP_COUNT, value);
    regs.apb.read(REG_EARLY_COUNT, value);
    regs.apb.read(REG_GIVEUP_COUNT, value);
    // The monitor counts the last read at the edge that ends it.
    repeat (2) @(posedge clk);
    kv_report::check(sb.register_reads - reads_before == 4 * 5 + 5,
                     $sformatf("%0d of 25 status reads predicted", sb.register_reads - reads_before));
    for (int n = 0; n < NUM_STREAMS; n++) begin
      int waited;
      waited = 0;
      while (int'(sb.done_count[n]) != sb.completed[n] && waited < 4096) begin
        @(posedge clk);
        waited++;
      end
      kv_report::check(int'(sb.done_count[n]) == sb.completed[n],
                       $sformatf("stream %0d: %0d frame_done events, %0d frames written in full at the port",
                                 n, sb.done_count[n], sb.completed[n]));
    end
  endtask

  // COVER POINTS OF THE REGISTER CHECKS
  covergroup cg_irq with function sample (bit raised, bit masked, bit race);
    coverpoint raised;  // o_irq expected high
    coverpoint masked;  // a status bit set with its enable clear
    coverpoint race;  // a W1C in the cycle its event sets the bit
  endgroup

  cg_irq    irq_cover = new();
  bit [9:0] irq_status_seen = '0;
  bit [9:0] irq_enable_seen = '0;
  int       irq_races_seen = 0;

  always @(posedge clk) begin
    if (sb != null && rst_n) begin
      int races;
      races = 0;
      foreach (sb.race_seen[b]) races += sb.race_seen[b];
      if (sb.irq_status != irq_status_seen || sb.irq_enable != irq_enable_seen ||
          races != irq_races_seen)
        irq_cover.sample(|(sb.irq_status & sb.irq_enable), |(sb.irq_status & ~sb.irq_enable),
                         races != irq_races_seen);
      irq_status_seen = sb.irq_status;
      irq_enable_seen = sb.irq_enable;
      irq_races_seen = races;
    end
  end

  task automatic product_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "product_example": test_product_example();
      "product_latency": test_product_latency();
      "product_120hz": test_product_120hz();
      "irq_clear_race": test_irq_clear_race();
      default: found = 1'b0;
    endcase
  endtask
