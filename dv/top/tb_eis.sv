// Top-level testbench of the engine with the reference model and scoreboard.
module tb_eis;

  import kv_pkg::*;
  import kv_bfm_pkg::*;
  import kv_reg_pkg::*;
  import kv_pixel_pkg::*;
  import kv_frame_io_pkg::*;
  import kv_geom_pkg::*;
  import kv_sb_pkg::*;

  localparam longint TIMEBASE_START = 64'd1_000_000;
  localparam bit [39:0] SRC0_BASE = 40'h00_1000_0000;
  localparam bit [39:0] SRC1_BASE = 40'h00_2000_0000;
  localparam bit [39:0] OUT_BASE = 40'h00_4000_0000;
  localparam bit [39:0] OUT_SPAN = 40'h00_0100_0000;

  // CLOCK, RESET AND TIMEBASE
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [63:0] cycle = '0;
  logic [63:0] timebase = TIMEBASE_START;
  logic        timebase_load = 1'b0;
  logic [63:0] timebase_value = TIMEBASE_START;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    timebase <= timebase_load ? timebase_value : timebase + 1;
  end

  kv_apb_if  apb (.clk(clk));
  kv_axi_if  axi (.clk(clk));
  kv_prod_if prod (.clk(clk));
  kv_imu_if  imu (.clk(clk));

  assign prod.cycle = cycle;
  assign prod.timebase = timebase;

  // DESIGN
  kv_eis u_eis (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_psel         (apb.psel),
    .i_penable      (apb.penable),
    .i_pwrite       (apb.pwrite),
    .i_paddr        (apb.paddr),
    .i_pwdata       (apb.pwdata),
    .i_pstrb        (apb.pstrb),
    .i_pprot        (apb.pprot),
    .o_prdata       (apb.prdata),
    .o_pready       (apb.pready),
    .o_pslverr      (apb.pslverr),
    .i_imu_tvalid   (imu.tvalid),
    .o_imu_tready   (imu.tready),
    .i_imu_tdata    (imu.tdata),
    .i_timebase     (timebase),
    .i_sof          (prod.sof),
    .i_sof_buf      (prod.sof_buf),
    .i_sof_stamp    (prod.sof_stamp),
    .i_rows_released(prod.rows_released),
    .i_trigger      (prod.trigger),
    .o_axi_awid     (axi.awid),
    .o_axi_awaddr   (axi.awaddr),
    .o_axi_awlen    (axi.awlen),
    .o_axi_awsize   (axi.awsize),
    .o_axi_awburst  (axi.awburst),
    .o_axi_awcache  (axi.awcache),
    .o_axi_awprot   (axi.awprot),
    .o_axi_awqos    (axi.awqos),
    .o_axi_awvalid  (axi.awvalid),
    .i_axi_awready  (axi.awready),
    .o_axi_wdata    (axi.wdata),
    .o_axi_wstrb    (axi.wstrb),
    .o_axi_wlast    (axi.wlast),
    .o_axi_wvalid   (axi.wvalid),
    .i_axi_wready   (axi.wready),
    .i_axi_bid      (axi.bid),
    .i_axi_bresp    (axi.bresp),
    .i_axi_bvalid   (axi.bvalid),
    .o_axi_bready   (axi.bready),
    .o_axi_arid     (axi.arid),
    .o_axi_araddr   (axi.araddr),
    .o_axi_arlen    (axi.arlen),
    .o_axi_arsize   (axi.arsize),
    .o_axi_arburst  (axi.arburst),
    .o_axi_arcache  (axi.arcache),
    .o_axi_arprot   (axi.arprot),
    .o_axi_arqos    (axi.arqos),
    .o_axi_arvalid  (axi.arvalid),
    .i_axi_arready  (axi.arready),
    .i_axi_rid      (axi.rid),
    .i_axi_rdata    (axi.rdata),
    .i_axi_rresp    (axi.rresp),
    .i_axi_rlast    (axi.rlast),
    .i_axi_rvalid   (axi.rvalid),
    .o_axi_rready   (axi.rready),
    .o_written_rows (prod.written_rows),
    .o_written_buf  (prod.written_buf),
    .o_irq          (prod.irq)
  );

  // ENVIRONMENT
  string          test_name;
  kv_apb_driver   apb_driver;
  kv_regs         regs;
  kv_axi_mem      mem;
  kv_producer     producer[2];
  kv_trigger_gen  triggers;
  kv_imu_gen      imu_gen;
  kv_scoreboard   sb;
  kv_imu_config   imu_cfg;
  kv_src_config   src_cfg[2];
  kv_stream_config stream_cfg[4];
  int             watchdog_cycles;
  int             high_edges = 3;
  bit             quiet_required = 1'b0;
  int             quiet_notes = 0;
  int             src_line_time = 64;
  bit             lock_all = 0;
  bit             smooth_low = 0;
  bit             giveup_short = 0;
  int             bulk_line_time = 0;
  int             bulk_w = 320;
  bit [7:0]       bulk_ways = 8'hF0;
  int             preview_h = 256;
  int             bulk_h = 256;
  bit             quiet_fault = 0;

  // RESET CHECK
  // Ports are quiet from the first edge that samples reset low until the units leave reset at
  // the third edge that samples it high (E2). Before the first reset edge they are unknown.
  always @(posedge clk) begin
    if (quiet_required) begin
      if (imu.tready !== 1'b0 || apb.pready !== 1'b0 || axi.awvalid !== 1'b0 ||
          axi.wvalid !== 1'b0 || axi.arvalid !== 1'b0 || axi.bready !== 1'b0 ||
          axi.rready !== 1'b0 || prod.irq !== 1'b0 || prod.written_rows !== '0 ||
          prod.written_buf !== '0) begin
        if (quiet_notes < 8)
          kv_report::note($sformatf("cycle %0d reset %0d: tready %b pready %b awvalid %b wvalid %b arvalid %b bready %b rready %b irq %b",
                                    cycle, rst_n, imu.tready, apb.pready, axi.awvalid, axi.wvalid,
                                    axi.arvalid, axi.bready, axi.rready, prod.irq));
        quiet_fault <= 1'b1;
        quiet_notes <= quiet_notes + 1;
      end
    end
    if (!rst_n) begin
      high_edges <= 0;
      quiet_required <= 1'b1;
    end else begin
      high_edges <= high_edges + 1;
      quiet_required <= quiet_required && high_edges + 1 < 3;
    end
  end

`ifndef KV_GATE
  // OBSERVATION
  always @(posedge clk) begin
    if (sb != null && rst_n) begin
      // Cycle numbers count the cycle that ends at this edge, as the memory and producers do.
      sb.cycle = longint'(cycle) + 1;
      sb.feed_imu();
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (u_eis.stream_drop[n] === 1'b1) sb.on_drop(n);
        if (u_eis.frame_start[n] === 1'b1) sb.on_frame_start(n, u_eis.frame[n]);
      end
      sb.on_newest(longint'(u_eis.newest_stamp[0]), longint'(u_eis.newest_stamp[1]));
      for (int p = 0; p < NUM_QPORTS; p++)
        if (u_eis.orient_q_valid[p] === 1'b1 && u_eis.orient_q_ready[p] === 1'b1) begin
          sb.on_query(p, u_eis.orient_q_req[p]);
          if (p == 0) sb.check_frame_query(u_eis.orient_q_req[p]);
        end
      for (int p = 0; p < NUM_QPORTS; p++)
        if (u_eis.orient_r_valid[p] === 1'b1) sb.on_answer(p, u_eis.orient_r_rsp[p]);
      if (u_eis.fo_valid === 1'b1 && u_eis.fo_ready === 1'b1) sb.on_fo(u_eis.fo);
      if (u_eis.mesh_wr_valid === 1'b1) sb.on_vertex(u_eis.mesh_wr);
      for (int n = 0; n < NUM_STREAMS; n++) sb.on_written_rows(n, int'(prod.written_rows[n]));
    end
  end

  // REGISTER BLOCK PREDICTION AND WRITE RESPONSES
  always @(posedge clk) begin
    if (sb != null) begin
      if (!rst_n) sb.clear_registers();
      else begin
        sb.on_register_cycle(apb.psel === 1'b1, apb.penable === 1'b1, apb.pwrite === 1'b1,
                             apb.paddr, apb.pwdata, apb.pstrb, apb.pready === 1'b1, apb.prdata,
                             prod.irq, u_eis.stream_event, u_eis.clamp_event, u_eis.gap_event,
                             u_eis.query_early, u_eis.query_late);
        if (axi.bvalid === 1'b1 && axi.bready === 1'b1) sb.last_bresp[axi.bid] = longint'(cycle) + 1;
      end
    end
  end
`else
  `include "kv_gate_observe.svh"
`endif

  // COVER POINTS
  covergroup cg_frame with function sample (bit p010, bit bicubic, bit eis, bit rs, bit lock,
                                            int scale_bin, bit ext);
    coverpoint p010;
    coverpoint bicubic;
    coverpoint eis;
    coverpoint rs;
    coverpoint lock;
    coverpoint ext;
    coverpoint scale_bin {
      bins below_one = {0};
      bins one = {1};
      bins above_one = {2};
      bins two = {3};
    }
    format_interp: cross p010, bicubic;
  endgroup

  covergroup cg_drop with function sample (int code);
    coverpoint code {
      bins config_error = {1};
      bins read_error = {2};
      bins read_timeout = {3};
      bins read_firewall = {4};
      bins write_error = {5};
      bins write_firewall = {6};
      bins producer_timeout = {7};
      bins overrun = {8};
      bins abort = {10};
    }
  endgroup

  covergroup cg_orient with function sample (bit before_oldest, bit after_newest, bit give_up,
                                             bit clamped, bit gap);
    coverpoint before_oldest;
    coverpoint after_newest;
    coverpoint give_up;
    coverpoint clamped;
    coverpoint gap;
  endgroup

  cg_frame  frame_cover = new();
  cg_drop   drop_cover = new();
  cg_orient orient_cover = new();

  function automatic int scale_bin(int scale);
    if (scale < 65536) return 0;
    if (scale == 65536) return 1;
    if (scale < 131072) return 2;
    return 3;
  endfunction

  always @(posedge clk) begin
    if (sb != null && rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (u_eis.frame_start[n] === 1'b1 && sb.current[n] != null && sb.current[n].cfg != null)
          frame_cover.sample(sb.current[n].src.p010, sb.current[n].cfg.bicubic,
                             sb.current[n].cfg.eis_en, sb.current[n].cfg.rs_en,
                             sb.current[n].cfg.horizon_lock, scale_bin(sb.current[n].cfg.scale_x),
                             sb.current[n].cfg.ext_trigger);
        if (u_eis.stream_event[n].frame_dropped === 1'b1)
          drop_cover.sample(int'(u_eis.stream_event[n].error));
      end
      for (int p = 0; p < NUM_QPORTS; p++)
        if (u_eis.orient_r_valid[p] === 1'b1)
          orient_cover.sample(u_eis.orient_r_rsp[p].before_oldest, u_eis.orient_r_rsp[p].after_newest,
                              1'b0, 1'b0, 1'b0);
      if (u_eis.orient_q_valid[1] === 1'b1 && u_eis.orient_q_ready[1] === 1'b1)
        orient_cover.sample(1'b0, 1'b0, u_eis.orient_q_req[1].give_up, 1'b0, 1'b0);
      if (u_eis.fo_valid === 1'b1 && u_eis.fo_ready === 1'b1)
        orient_cover.sample(1'b0, 1'b0, 1'b0, u_eis.fo.clamped, 1'b0);
      if (u_eis.gap_event === 1'b1) orient_cover.sample(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    end
  end

  // POWER-UP
  // The units take reset at the second edge that samples i_rst_n low, and
  // their state is undefined before it, so the design's assertions start then.
  initial begin
    $assertoff(0, u_eis);
    repeat (3) @(posedge clk);
    $asserton(0, u_eis);
  end

  // WATCHDOG
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    repeat (watchdog_cycles) @(posedge clk);
    finish_test(1);
  end

  function automatic void finish_test(bit timed_out);
    if (sb != null) sb.summary();
    if (mem != null)
      kv_report::note($sformatf("AXI reads %0d (%0d with error), write bursts %0d (%0d with error)",
                                mem.reads, mem.read_errors, mem.writes, mem.write_errors));
    if (timed_out) kv_report::error($sformatf("watchdog after %0d cycles", watchdog_cycles));
    $display("%s: %0d passed, %0d failed", test_name, kv_report::passed, kv_report::failed);
    if (kv_report::failed > 0 || kv_report::passed == 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

  // SET-UP
  function automatic kv_frame_set load_frames(string recipe);
    kv_frame_set set;
    string root;
    if (!$value$plusargs("frames=%s", root)) root = "build/frames";
    set = new({root, "/", recipe});
    if (!set.load()) begin
      kv_report::error({"cannot load frames of ", recipe, "; run dv/scripts/gen_frames.py first"});
      finish_test(0);
    end
    return set;
  endfunction

  function automatic kv_src_config source_from(kv_frame_set set, bit [39:0] base);
    kv_src_config cfg;
    cfg = new();
    cfg.base = base;
    cfg.width = set.width;
    cfg.height = set.height;
    cfg.pitch = set.pitch;
    cfg.chroma_offset = set.chroma_offset;
    cfg.p010 = set.p010;
    cfg.ring_count = set.buffers;
    cfg.buf_stride = 32'((((set.chroma_offset + set.pitch * set.height / 2) + 65535) / 65536) * 65536);
    cfg.center_principal_point();
    return cfg;
  endfunction

  // Copy every buffer of a frame set into memory.
  function automatic void preload(kv_frame_set set, kv_src_config cfg);
    for (int b = 0; b < set.buffers; b++)
      foreach (set.images[b].line[k]) mem.load_line(cfg.buffer_base(b) + 40'(k) * 64, set.images[b].line[k]);
  endfunction

  function automatic kv_stream_config stream_for(int n, kv_src_config src, int source, int out_w,
                                                 int out_h, int margin);
    kv_stream_config cfg;
    cfg = new();
    cfg.source = source;
    cfg.out_w = out_w;
    cfg.out_h = out_h;
    cfg.set_margin(src, margin);
    cfg.place_output(src, OUT_BASE + OUT_SPAN * n, 2);
    cfg.rd_win_lo = src.base;
    cfg.rd_win_hi = src.base + 40'(src.buf_stride) * src.ring_count;
    cfg.lead = 10 * src.line_time;
    cfg.rd_timeout = 20000;
    cfg.horizon_lock = lock_all;
    if (smooth_low) foreach (cfg.smooth_coef[k]) cfg.smooth_coef[k] = 16'h0400;
    return cfg;
  endfunction

  // With release_timebase set, the timebase holds that value in the first cycle with reset
  // released and counts from there.
  task automatic apply_reset(int length, longint release_timebase = -1);
    rst_n <= 1'b0;
    mem.reset(1);
    repeat (length - 1) @(posedge clk);
    if (release_timebase >= 0) begin
      timebase_value <= 64'(release_timebase);
      timebase_load <= 1'b1;
    end
    @(posedge clk);
    timebase_load <= 1'b0;
    // Stop the gyro only once the units are in reset, because a sample it offers must stay
    // valid until TREADY or reset takes it.
    imu_gen.enabled = 0;
    producer[0].reset();
    producer[1].reset();
    triggers.stop_all();
    sb.reset();
    rst_n <= 1'b1;
    @(posedge clk);
    mem.reset(0);
    wait_until_ready();
    @(posedge clk);
    kv_report::check(!quiet_fault, "ports quiet in reset and until the units leave it");
    quiet_fault <= 1'b0;
  endtask

  task automatic wait_until_ready();
    while (quiet_required || !rst_n) @(posedge clk);
  endtask

  // Common start: IMU settings, source 0 from a recipe, IMU running.
  task automatic bring_up(string recipe);
    kv_frame_set set;
    set = load_frames(recipe);
    src_cfg[0] = source_from(set, SRC0_BASE);
    src_cfg[1] = source_from(set, SRC1_BASE);
    src_cfg[0].line_time = src_line_time;
    src_cfg[1].line_time = src_line_time;
    sb.frames[0] = set;
    sb.frames[1] = set;
    sb.src_cfg[0] = src_cfg[0];
    sb.src_cfg[1] = src_cfg[1];
    preload(set, src_cfg[0]);
    producer[0].line_time = src_cfg[0].line_time;
    producer[0].height = src_cfg[0].height;
    producer[0].ring_count = src_cfg[0].ring_count;
    producer[0].exposure = src_cfg[0].exposure;
    imu_cfg = new();
    imu_cfg.bias = '{310, -120, 55};
    if (giveup_short) imu_cfg.giveup_limit = 3000;
    imu_gen.bias_raw = imu_cfg.bias;
    sb.set_imu(imu_cfg);
    wait_until_ready();
    regs.program_imu(imu_cfg);
    imu_gen.start(TIMEBASE_START + 200);
  endtask

  task automatic start_stream(int n, kv_stream_config cfg);
    stream_cfg[n] = cfg;
    mem.fill_pattern(cfg.dst_base, longint'(cfg.dst_stride) * cfg.dst_count);
    regs.program_source(cfg.source, src_cfg[cfg.source]);
    regs.program_stream(n, cfg);
    sb.pending_cfg[n] = cfg;
    regs.commit(4'(1 << n));
  endtask

  task automatic wait_frames(int n, int count);
    while (sb.frames_checked[n] < count) @(posedge clk);
  endtask

  task automatic expect_status(int n, int done_min, int dropped, int last_error);
    int state, error, done, drops, skipped, clamped;
    regs.status(n, state, error, done, drops, skipped, clamped);
    kv_report::check(done >= done_min, $sformatf("stream %0d frames done %0d, expected at least %0d",
                                                 n, done, done_min));
    kv_report::check(drops == dropped, $sformatf("stream %0d frames dropped %0d, expected %0d", n,
                                                 drops, dropped));
    kv_report::check(error == last_error, $sformatf("stream %0d last error %0d, expected %0d", n,
                                                    error, last_error));
  endtask

  // TESTS
  task automatic single_stream(string recipe, bit bicubic, bit eis, bit rs, bit lock, int frames);
    kv_stream_config cfg;
    bring_up(recipe);
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.bicubic = bicubic;
    cfg.eis_en = eis;
    cfg.rs_en = rs;
    cfg.horizon_lock = lock;
    start_stream(0, cfg);
    producer[0].start(3000);
    wait_frames(0, frames);
    expect_status(0, frames, 0, 0);
  endtask

  task automatic test_reg_access();
    bit [31:0] value;
    bit err;
    wait_until_ready();
    regs.apb.read(REG_ID, value);
    kv_report::check(value == ID_VALUE, $sformatf("ID reads 0x%08h", value));
    for (int s = 0; s < 2; s++)
      for (int offset = 0; offset <= 'h2C; offset += 4) begin
        bit [31:0] pattern;
        bit [11:0] addr;
        addr = 12'(SRC_SHADOW + SRC_SPAN * s + offset);
        regs.apb.read(addr, value);
        kv_report::check(value == 0, $sformatf("source shadow 0x%03h resets to 0x%08h", addr, value));
        pattern = $urandom;
        regs.apb.write(addr, pattern);
        regs.apb.read(addr, value);
        kv_report::check(value == (pattern & src_mask(offset)),
                         $sformatf("source shadow 0x%03h reads 0x%08h after 0x%08h", addr, value, pattern));
        regs.apb.access(1'b1, 12'(SRC_ACTIVE + SRC_SPAN * s + offset), pattern, 4'hF, value, err);
        kv_report::check(err == 1'b1, $sformatf("write to active view 0x%03h accepted",
                                                SRC_ACTIVE + SRC_SPAN * s + offset));
      end
    for (int n = 0; n < 4; n++)
      for (int offset = 0; offset <= 'h74; offset += 4) begin
        bit [31:0] pattern;
        bit [11:0] addr;
        addr = 12'(STM_SHADOW + STM_SPAN * n + offset);
        regs.apb.read(addr, value);
        kv_report::check(value == 0, $sformatf("stream shadow 0x%03h resets to 0x%08h", addr, value));
        pattern = $urandom;
        regs.apb.write(addr, pattern);
        regs.apb.read(addr, value);
        kv_report::check(value == (pattern & stm_mask(offset)),
                         $sformatf("stream shadow 0x%03h reads 0x%08h after 0x%08h", addr, value, pattern));
        // Byte strobes: only lane 1 changes.
        regs.apb.write(addr, ~pattern, 4'b0010);
        regs.apb.read(addr, value);
        kv_report::check(value == (((pattern & 32'hFFFF_00FF) | (~pattern & 32'h0000_FF00)) & stm_mask(offset)),
                         $sformatf("stream shadow 0x%03h strobe write reads 0x%08h", addr, value));
      end
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 9; k++) begin
        bit [11:0] addr;
        addr = 12'(REG_IMU_MOUNT + SRC_SPAN * s + 4 * k);
        regs.apb.read(addr, value);
        kv_report::check(value == ((k % 4 == 0) ? 32'h0001_0000 : 32'h0),
                         $sformatf("mount 0x%03h resets to 0x%08h", addr, value));
      end
    // Unmapped words and read-only registers answer PSLVERR.
    for (int k = 0; k < 6; k++) begin
      bit [11:0] unmapped[6];
      unmapped = '{12'h00C, 12'h0FC, 12'h230, 12'h478, 12'h818, 12'hFFC};
      regs.apb.access(1'b0, unmapped[k], 0, 4'h0, value, err);
      kv_report::check(err == 1'b1 && value == 0, $sformatf("unmapped 0x%03h read err %0d value 0x%08h",
                                                           unmapped[k], err, value));
    end
    regs.apb.access(1'b1, REG_ID, 32'h1234_5678, 4'hF, value, err);
    kv_report::check(err == 1'b1, "write to ID accepted");
    regs.apb.access(1'b1, REG_GAP_COUNT, 32'h1, 4'hF, value, err);
    kv_report::check(err == 1'b1, "write to GAP_COUNT accepted");
    regs.apb.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    regs.apb.read(REG_IRQ_ENABLE, value);
    kv_report::check(value == 32'h3FF, $sformatf("IRQ_ENABLE reads 0x%08h", value));
  endtask

  // Reset lands while a frame is being read, then an access in the first cycle allowed.
  task automatic test_reset_first_access();
    bit [31:0] value;
    bit err;
    kv_stream_config cfg;
    bring_up("src_p010_testsrc2");
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    start_stream(0, cfg);
    producer[0].start(2000);
    while (mem.outstanding_reads() < 8) @(posedge clk);
    repeat ($urandom_range(0, 50)) @(posedge clk);
    rst_n <= 1'b0;
    mem.reset(1);
    repeat (5) @(posedge clk);
    producer[0].reset();
    sb.reset();
    imu_gen.reset();
    sb.imu_fed = 0;
    rst_n <= 1'b1;
    // E0 and E1 sample reset high with the units still in reset; the setup phase follows E1 and
    // the access phase follows E2, the first cycle in which o_pready may be high. A read takes
    // one wait state.
    @(posedge clk);
    mem.reset(0);
    @(posedge clk);
    begin
      longint setup_cycle;
      setup_cycle = longint'(cycle);
      regs.apb.access(1'b0, REG_ID, 0, 4'h0, value, err, 1'b1);
      kv_report::check(longint'(cycle) == setup_cycle + 3,
                       $sformatf("first access after reset took %0d cycles", cycle - setup_cycle));
    end
    kv_report::check(value == ID_VALUE && err == 1'b0, $sformatf("first access after reset read 0x%08h", value));
    kv_report::check(!quiet_fault, "ports quiet in reset and until the units leave it");
    regs.apb.read(REG_COMMIT, value);
    kv_report::check(value == 0, $sformatf("COMMIT reads 0x%08h after reset", value));
    regs.apb.read(12'(STM_SHADOW + 'h04), value);
    kv_report::check(value == 0, $sformatf("stream 0 shadow reads 0x%08h after reset", value));
    // A full frame after reset.
    regs.program_imu(imu_cfg);
    start_stream(0, cfg);
    producer[0].start(2000);
    wait_frames(0, 1);
    expect_status(0, 1, 0, 0);
  endtask

  task automatic test_crop_scales();
    kv_stream_config cfg;
    int scales[4] = '{49152, 65536, 98304, 131072};
    bring_up("src_nv12_large");
    for (int k = 0; k < 4; k++) begin
      cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
      cfg.set_scale(src_cfg[0], scales[k]);
      cfg.bicubic = k % 2;
      if (k == 0) begin
        start_stream(0, cfg);
        producer[0].start(2000);
      end else begin
        // The new bank goes with the frame after the one running now.
        while (sb.frames_begun[0] < k) @(posedge clk);
        regs.program_stream(0, cfg);
        sb.pending_cfg[0] = cfg;
        regs.commit(4'b0001);
      end
      wait_frames(0, k + 1);
    end
    expect_status(0, 4, 0, 0);
  endtask

  task automatic test_abort();
    kv_stream_config cfg;
    bring_up("src_p010_testsrc2");
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    start_stream(0, cfg);
    producer[0].start(2000);
    wait_frames(0, 1);
    while (mem.outstanding_reads() < 8) @(posedge clk);
    regs.abort(4'b0001);
    repeat (4000) @(posedge clk);
    expect_status(0, 1, 1, int'(ERR_ABORT));
    kv_report::check(mem.outstanding_reads() == 0, "reads of the aborted stream completed");
    start_stream(0, cfg);
    wait_frames(0, 2);
  endtask

  task automatic test_margin_pan();
    int state, error, done, drops, skipped, clamped;
    // A slow virtual camera lags a pan of 4 degrees, so the correction outgrows the margin.
    smooth_low = 1;
    imu_gen.add_pan(0.005, 0.080, 1.0, 0.0, 0.0);
    imu_gen.add_pan(0.085, 0.100, 0.0, -2.0, 0.0);
    single_stream("src_p010_testsrc2", 1, 1, 1, 0, 3);
    regs.status(0, state, error, done, drops, skipped, clamped);
    kv_report::check(clamped > 0 && clamped == sb.clamp_count[0],
                     $sformatf("clamp count %0d, clamped results seen %0d", clamped, sb.clamp_count[0]));
  endtask

  task automatic test_imu_gap();
    bit [31:0] value;
    imu_gen.add_gap(60, 6);
    imu_gen.add_gap(400, 3);
    single_stream("src_p010_testsrc2", 1, 1, 1, 0, 2);
    regs.apb.read(REG_GAP_COUNT, value);
    kv_report::check(value == 32'(sb.orient.gaps) && value >= 2,
                     $sformatf("GAP_COUNT %0d, model gaps %0d", value, sb.orient.gaps));
  endtask

  // One stream with one fault; the frame must drop with the code of the specification.
  task automatic test_fault(string kind);
    kv_stream_config cfg;
    int state, error, done, drops, skipped, clamped;
    int expected;
    bring_up("src_p010_testsrc2");
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    case (kind)
      "read_firewall": begin
        // Rows past 200 of every buffer lie outside the window.
        cfg.rd_win_hi = src_cfg[0].base + 40'(src_cfg[0].pitch) * 200;
        expected = int'(ERR_RD_FIREWALL);
      end
      "write_firewall": begin
        cfg.wr_win_hi = cfg.dst_base + 40'(cfg.dst_pitch) * 100;
        expected = int'(ERR_WR_FIREWALL);
      end
      "write_error": begin
        mem.err_ranges.push_back('{lo: cfg.dst_base + 40'(cfg.dst_pitch) * 64,
                                   hi: cfg.dst_base + 40'(cfg.dst_stride) * cfg.dst_count,
                                   resp: 2'b11, on_write: 1'b1});
        expected = int'(ERR_WR_RESP);
      end
      "read_decerr": begin
        mem.err_ranges.push_back('{lo: src_cfg[0].base + 40'h2_0000,
                                   hi: src_cfg[0].base + 40'(src_cfg[0].buf_stride) * 3,
                                   resp: 2'b11, on_write: 1'b0});
        expected = int'(ERR_RD_RESP);
      end
      "read_timeout": begin
        cfg.rd_timeout = 120;
        expected = int'(ERR_RD_TIMEOUT);
      end
      "producer_timeout": begin
        cfg.prod_timeout = 3000;
        producer[0].stall(9000, 12000);
        expected = int'(ERR_PROD_TIMEOUT);
      end
      "overrun": begin
        // One buffer and a source faster than the stream: every SOF overwrites the frame read.
        src_cfg[0].ring_count = 1;
        src_cfg[0].line_time = 16;
        producer[0].ring_count = 1;
        producer[0].line_time = 16;
        producer[0].vblank = 500;
        cfg.rd_win_hi = src_cfg[0].base + 40'(src_cfg[0].buf_stride);
        expected = int'(ERR_OVERRUN);
      end
      default: kv_report::error({"unknown fault ", kind});
    endcase
    start_stream(0, cfg);
    producer[0].start(2000);
    while (1) begin
      repeat (2000) @(posedge clk);
      regs.status(0, state, error, done, drops, skipped, clamped);
      if (drops > 0 && state != int'(STATE_DRAINING)) break;
    end
    kv_report::check(error == expected, $sformatf("%s: last error %0d, expected %0d", kind, error, expected));
    kv_report::note($sformatf("%s: %0d frames done, %0d dropped", kind, done, drops));
  endtask

  // The gyro stops for longer than the give-up limit; requesters go on with the newest entry.
  task automatic test_imu_stop();
    bit [31:0] value;
    imu_gen.add_gap(120, 400);
    giveup_short = 1;
    single_stream("src_p010_testsrc2", 1, 1, 1, 0, 3);
    regs.apb.read(REG_GIVEUP_COUNT, value);
    kv_report::check(value == 32'(sb.give_ups) && value > 0,
                     $sformatf("GIVEUP_COUNT %0d, queries seen with give_up %0d", value, sb.give_ups));
    regs.apb.read(REG_EARLY_COUNT, value);
    kv_report::check(value == 32'(sb.early_answers),
                     $sformatf("EARLY_COUNT %0d, model answers before the oldest entry %0d", value,
                               sb.early_answers));
    regs.apb.read(REG_IRQ_STATUS, value);
    kv_report::check(value[9] == 1'b1 && value[8] == 1'b1,
                     $sformatf("IRQ_STATUS 0x%08h after a give-up and a gap", value));
  endtask

  task automatic test_outside_sensor();
    kv_stream_config cfg;
    bring_up("src_p010_testsrc2");
    cfg = stream_for(0, src_cfg[0], 0, 508, 380, 0);
    cfg.crop_x = 0;
    cfg.crop_y = 0;
    cfg.scale_x = 65536;
    cfg.scale_y = 65536;
    cfg.margin_x = 0;
    cfg.margin_y = 0;
    cfg.eis_en = 0;
    cfg.rs_en = 1;
    cfg.place_output(src_cfg[0], OUT_BASE, 2);
    imu_gen.add_pan(0.0, 0.2, 0.3, 0.4, 0.2);
    start_stream(0, cfg);
    producer[0].start(2000);
    wait_frames(0, 2);
    expect_status(0, 2, 0, 0);
  endtask

  task automatic test_commit_on_sof();
    kv_stream_config cfg, next_cfg;
    longint sof_cycle;
    bring_up("src_p010_testsrc2");
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    producer[0].vblank = 20000;
    start_stream(0, cfg);
    producer[0].start(2000);
    wait_frames(0, 1);
    next_cfg = stream_for(0, src_cfg[0], 0, 256, 256, 20);
    next_cfg.bicubic = 0;
    regs.program_stream(0, next_cfg);
    // Put the access phase of the commit on the SOF cycle. The producer drives SOF at the edge
    // that ends cycle next_event, and an aligned access has its setup phase after the current edge.
    while (producer[0].writing) @(posedge clk);
    sof_cycle = producer[0].next_event;
    while (longint'(cycle) < sof_cycle - 2) @(posedge clk);
    sb.pending_cfg[0] = next_cfg;
    begin
      bit [31:0] unused;
      bit err;
      regs.apb.access(1'b1, REG_COMMIT, 32'h1, 4'hF, unused, err, 1'b1);
      kv_report::check(longint'(cycle) == sof_cycle && prod.sof[0] === 1'b1,
                       $sformatf("commit access phase in cycle %0d, SOF in cycle %0d", cycle, sof_cycle));
    end
    wait_frames(0, 3);
    expect_status(0, 3, 0, 0);
  endtask

  // Restart the block and the timebase, so a second run sees the same gyro and producer timing.
  task automatic restart();
    timebase_value <= TIMEBASE_START;
    timebase_load <= 1'b1;
    @(posedge clk);
    timebase_load <= 1'b0;
    apply_reset(10);
    sb.new_phase();
    mem.err_ranges.delete();
  endtask

  // Preview on source 0 and bulk on source 1, which holds the same frames and timing.
  // The fault applies to the bulk stream only.
  task automatic two_streams(string fault, int preview_frames, output int digests[$]);
    kv_stream_config preview, bulk;
    kv_frame_set set;
    restart();
    bring_up("src_p010_testsrc2");
    set = sb.frames[0];
    if (bulk_line_time > 0) src_cfg[1].line_time = bulk_line_time;
    preload(set, src_cfg[1]);
    producer[1].line_time = src_cfg[1].line_time;
    producer[1].height = src_cfg[1].height;
    producer[1].ring_count = src_cfg[1].ring_count;
    producer[1].exposure = src_cfg[1].exposure;
    preview = stream_for(0, src_cfg[0], 0, 256, preview_h, 10);
    preview.preview = 1;
    preview.way_mask = ~bulk_ways;
    preview.mshr_quota = 96;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = 300;
    bulk = stream_for(1, src_cfg[1], 1, bulk_w, bulk_h, 10);
    bulk.way_mask = bulk_ways;
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.lead = -2000;
    if (fault == "slverr")
      mem.err_ranges.push_back('{lo: src_cfg[1].base + 40'h4_0000,
                                 hi: src_cfg[1].base + 40'(src_cfg[1].buf_stride) * 3, resp: 2'b10,
                                 on_write: 1'b0});
    if (fault == "illegal") bulk.out_w = 250;
    start_stream(0, preview);
    if (fault == "illegal") begin
      stream_cfg[1] = bulk;
      regs.program_source(1, src_cfg[1]);
      regs.program_stream(1, bulk);
      regs.commit(4'b0010);
    end else start_stream(1, bulk);
    producer[0].start_at(TIMEBASE_START + 6000);
    producer[1].start_at(TIMEBASE_START + 6000);
    if (fault == "stall") begin
      producer[1].stall(30000, 9000);
    end
    wait_frames(0, preview_frames);
    if (fault == "none" || fault == "stall") wait_frames(1, 1);
    for (int k = 0; k < sb.finished[0].size(); k++)
      if (sb.finished[0][k].checked) digests.push_back(sb.finished[0][k].output_crc);
  endtask

  // Preview frames of the same source frame must match bit for bit with and without the fault.
  task automatic test_isolation(string fault);
    int clean[$];
    int faulty[$];
    longint clean_stamp[$];
    longint faulty_stamp[$];
    int state, error, done, drops, skipped, clamped;
    int matched;
    src_line_time = 128;
    two_streams("none", 3, clean);
    for (int k = 0; k < sb.finished[0].size(); k++)
      if (sb.finished[0][k].checked) clean_stamp.push_back(longint'(sb.finished[0][k].record.sof_stamp));
    two_streams(fault, 3, faulty);
    for (int k = 0; k < sb.finished[0].size(); k++)
      if (sb.finished[0][k].checked) faulty_stamp.push_back(longint'(sb.finished[0][k].record.sof_stamp));
    regs.status(1, state, error, done, drops, skipped, clamped);
    if (fault == "slverr")
      kv_report::check(drops > 0 && error == int'(ERR_RD_RESP),
                       $sformatf("bulk dropped %0d frames, last error %0d", drops, error));
    if (fault == "illegal")
      kv_report::check(drops > 0 && error == int'(ERR_CONFIG),
                       $sformatf("bulk dropped %0d frames, last error %0d", drops, error));
    if (fault == "stall")
      kv_report::check(done > 0, $sformatf("bulk finished %0d frames after its stall", done));
    expect_status(0, 3, 0, 0);
    matched = 0;
    for (int k = 0; k < faulty.size(); k++)
      for (int c = 0; c < clean.size(); c++)
        if (faulty_stamp[k] == clean_stamp[c]) begin
          matched++;
          kv_report::check(clean[c] == faulty[k],
                           $sformatf("preview frame of source stamp %0d: digest %08h with the bulk fault, %08h without",
                                     faulty_stamp[k], faulty[k], clean[c]));
        end
    kv_report::check(matched >= 2, $sformatf("%0d preview frames of the same source frame in both runs", matched));
  endtask

  // One commit swaps the ways of two running streams; each must wait for the other to release
  // them and neither may stall for good.
  task automatic test_way_handover();
    int digests[$];
    kv_stream_config preview, bulk;
    int done_before[2];
    src_line_time = 128;
    fork
      two_streams("none", 1000, digests);
      begin
        while (sb.frames_checked[0] < 1 || sb.frames_checked[1] < 1) @(posedge clk);
        preview = stream_cfg[0];
        bulk = stream_cfg[1];
        preview.way_mask = 8'hF0;
        bulk.way_mask = 8'h0F;
        regs.program_stream(0, preview);
        regs.program_stream(1, bulk);
        sb.pending_cfg[0] = preview;
        sb.pending_cfg[1] = bulk;
        regs.commit(4'b0011);
        done_before[0] = sb.frames_checked[0];
        done_before[1] = sb.frames_checked[1];
        while (sb.frames_checked[0] < done_before[0] + 2 || sb.frames_checked[1] < done_before[1] + 2)
          @(posedge clk);
      end
    join_any
    expect_status(0, 3, 0, 0);
    expect_status(1, 3, 0, 0);
  endtask

  // A bulk stream that cannot keep up with its source: events queue, replace each other and
  // overwritten buffers must never be read.
  task automatic test_bulk_backlog(bit smallest_mask);
    int digests[$];
    int frames;
    int state, error, done, drops, skipped, clamped;
    bulk_w = 448;
    bulk_h = 320;
    // At scale 1.08 in P010 a block places at most one line in a set, so two ways are legal.
    if (smallest_mask) bulk_ways = 8'hC0;
    if (!$value$plusargs("preview_frames=%d", frames)) frames = 4;
    two_streams("backlog", frames, digests);
    repeat (60000) @(posedge clk);
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("bulk: %0d done, %0d dropped (last error %0d), %0d skipped", done, drops,
                              error, skipped));
    kv_report::check(done + drops > 0 && skipped > 0,
                     $sformatf("bulk done %0d, dropped %0d, skipped %0d", done, drops, skipped));
    kv_report::check(drops == 0 || error == int'(ERR_OVERRUN),
                     $sformatf("bulk last error %0d", error));
    expect_status(0, frames, 0, 0);
  endtask

  // Both streams overrun their one-buffer-per-frame budget, so frames drop while the smoother
  // and the mesh are busy; their state must follow the accepted frames only.
  task automatic test_drop_storm();
    int digests[$];
    imu_gen.add_pan(0.012, 0.0295, 0.0, 0.0, 3.0);
    src_line_time = 16;
    lock_all = 1;
    fork
      two_streams("none", 1000, digests);
      begin
        while (sb.fo_count < 24) @(posedge clk);
      end
    join_any
    kv_report::check(sb.fo_count >= 24, $sformatf("%0d smoother outputs checked", sb.fo_count));
  endtask

  // The targets are stated for latency alone, so the memory adds no backpressure here.
  function automatic void full_speed_memory();
    mem.ar_ready_pct = 100;
    mem.aw_ready_pct = 100;
    mem.w_ready_pct = 100;
    mem.r_valid_pct = 100;
    mem.b_valid_pct = 100;
  endfunction

  // Two bicubic P010 streams at 3 degrees of roll ask for about 4 pixels per cycle together, so
  // both stay busy and their SOF events queue. The output is counted over whole frames, from
  // the start of the second frame of each stream to the last write response of its fourth.
  task automatic test_throughput();
    int digests[$];
    longint start_cycle, end_cycle;
    int frames;
    real rate;
    // Roll the camera by 3 degrees after the lock reference is taken.
    imu_gen.add_pan(0.012, 0.0295, 0.0, 0.0, 3.0);
    full_speed_memory();
    src_line_time = 128;
    bulk_w = 448;
    bulk_h = 320;
    lock_all = 1;
    fork
      two_streams("none", 1000, digests);
      begin
        while (sb.frames_checked[0] < 4 || sb.frames_checked[1] < 4) @(posedge clk);
      end
    join_any
    rate = whole_frame_rate(1, start_cycle, end_cycle, frames);
    for (int n = 0; n < 2; n++)
      for (int k = 0; k < sb.finished[n].size(); k++)
        if (sb.finished[n][k].checked && sb.finished[n][k].record.frame_id >= 1)
          kv_report::note($sformatf("stream %0d frame %0d from cycle %0d to its last write response in cycle %0d",
                                    n, sb.finished[n][k].record.frame_id,
                                    sb.finished[n][k].start_cycle, sb.finished[n][k].end_cycle));
    kv_report::note($sformatf("throughput %.3f output pixels per cycle over %0d whole frames from cycle %0d to %0d (target 3.4)",
                              rate, frames, start_cycle, end_cycle));
    kv_report::check(frames >= 4, $sformatf("%0d whole frames measured", frames));
    kv_report::check(rate >= 3.4, $sformatf("throughput %.3f below 3.4", rate));
  endtask

  // With tall the preview has 512 rows at scale 0.675, so a mesh cell spans two bands (the
  // product's cells span six), and the source rows come slower.
  task automatic test_preview_latency(bit tall);
    int digests[$];
    sb.verbose_latency = 1;
    if (tall) preview_h = 512;
    full_speed_memory();
    // The bulk source runs faster, so the bulk stream always has a newer frame waiting.
    src_line_time = tall ? 192 : 128;
    bulk_line_time = 40;
    two_streams("none", tall ? 3 : 4, digests);
    kv_report::note($sformatf("preview band latency worst %0d cycles over %0d bands (target 11000); from frame start %0d",
                              sb.worst_latency, sb.latency_bands, sb.worst_start_latency));
    kv_report::check(sb.latency_bands > 0, "preview bands timed from a row release");
    kv_report::check(sb.worst_latency <= 11000,
                     $sformatf("preview band latency %0d cycles", sb.worst_latency));
  endtask

  // Viewfinder at twice the source rate on the external trigger.
  task automatic test_trigger_120hz(int phase);
    kv_stream_config cfg;
    int state, error, done, drops, skipped, clamped;
    src_line_time = 128;
    bring_up("src_p010_testsrc2");
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.preview = 1;
    cfg.ext_trigger = 1;
    cfg.trig_rows = 200;
    start_stream(0, cfg);
    producer[0].start(2000);
    triggers.start(0, (src_cfg[0].height * src_cfg[0].line_time + producer[0].vblank) / 2,
                   2000 + phase);
    wait_frames(0, 4);
    regs.status(0, state, error, done, drops, skipped, clamped);
    kv_report::note($sformatf("120 Hz trigger: %0d triggers, %0d frames done, %0d skipped",
                              triggers.pulses[0].size(), done, skipped));
    kv_report::check(done + skipped + 1 >= triggers.pulses[0].size() - 1 && drops == 0,
                     $sformatf("triggers %0d, done %0d, skipped %0d, dropped %0d",
                               triggers.pulses[0].size(), done, skipped, drops));
  endtask

  // TEST GROUPS
  `include "tests_random.svh"
  `include "tests_product.svh"
  `include "tests_isolation.svh"
  `include "tests_release.svh"
  `include "tests_cover.svh"
  `include "tests_lens.svh"
  `include "tests_closure.svh"
  `include "tests_band.svh"
  `include "tests_latch.svh"
  `include "tests_control.svh"
  `include "tests_geometry.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "one_p010_bicubic";
    kv_report::test_name = test_name;
    apb_driver = new(apb);
    regs = new(apb_driver);
    mem = new(axi);
    producer[0] = new(prod, 0);
    producer[1] = new(prod, 1);
    triggers = new(prod);
    imu_gen = new(imu, prod);
    sb = new();
    sb.imu = imu_gen;
    sb.producer = producer;
    sb.triggers = triggers;
    sb.mem = mem;
    mem.observer = sb;
    apb_driver.idle();
    fork
      mem.run();
      producer[0].run();
      producer[1].run();
      triggers.run();
      imu_gen.run();
    join_none
    imu_gen.hand_shake(0.4);
    apply_reset(10);
    case (test_name)
      "reg_access": test_reg_access();
      "reset_first_access": test_reset_first_access();
      "one_p010_bicubic": single_stream("src_p010_testsrc2", 1, 1, 1, 0, 3);
      "one_nv12_bilinear": single_stream("src_nv12_mandelbrot", 0, 1, 1, 0, 3);
      "one_nv12_bicubic": single_stream("src_nv12_testsrc2", 1, 1, 1, 0, 2);
      "one_eis_off": single_stream("src_p010_gradients", 1, 0, 0, 0, 2);
      "one_horizon_lock": begin
        imu_gen.add_pan(0.005, 0.030, 0.0, 0.0, 1.0);
        single_stream("src_p010_testsrc2", 1, 1, 1, 1, 3);
      end
      "random_start": single_stream("src_p010_testsrc2", 1, 1, 1, 0, 2);
      "crop_scales": test_crop_scales();
      "abort_in_flight": test_abort();
      "margin_pan": test_margin_pan();
      "imu_gap": test_imu_gap();
      "imu_stop": test_imu_stop();
      "read_firewall", "write_firewall", "write_error", "read_decerr", "read_timeout",
          "producer_timeout", "overrun":
      test_fault(test_name);
      "outside_sensor": test_outside_sensor();
      "commit_on_sof": test_commit_on_sof();
      "two_bulk_slverr": test_isolation("slverr");
      "two_bulk_stall": test_isolation("stall");
      "two_bulk_illegal": test_isolation("illegal");
      "throughput": test_throughput();
      "bulk_backlog": test_bulk_backlog(0);
      "drop_storm": test_drop_storm();
      "way_handover": test_way_handover();
      "bulk_two_ways": test_bulk_backlog(1);
      "preview_latency": test_preview_latency(0);
      "preview_latency_tall": test_preview_latency(1);
      "trigger_120hz_a": test_trigger_120hz(0);
      "trigger_120hz_b": test_trigger_120hz(9001);
      "trigger_120hz_c": test_trigger_120hz(21017);
      default: begin
        bit found;
        random_tests(test_name, found);
        if (!found) product_tests(test_name, found);
        if (!found) isolation_tests(test_name, found);
        if (!found) release_tests(test_name, found);
        if (!found) cover_tests(test_name, found);
        if (!found) lens_tests(test_name, found);
        if (!found) closure_tests(test_name, found);
        if (!found) band_tests(test_name, found);
        if (!found) latch_tests(test_name, found);
        if (!found) control_tests(test_name, found);
        if (!found) geometry_tests(test_name, found);
`ifdef KV_GATE
        if (!found) gate_tests(test_name, found);
`endif
        if (!found) kv_report::error({"unknown test ", test_name});
      end
    endcase
    check_status_registers();
    finish_test(0);
  end

endmodule
