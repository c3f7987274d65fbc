  // LENS TESTS

  // BANK OF EACH FRAME
  // Every stream frame takes the source bank, lens table included, that was committed last
  // before the SOF of the source frame it reads. Tests commit away from the SOF cycles.
  class kv_lens_rule extends kv_frame_rule;
    kv_stream_config stream_bank[4];
    kv_producer      producer[2];
    longint          commit_cycle[2][$];
    kv_src_config    committed[2][$];

    function void add(int s, longint cycle, kv_src_config bank);
      commit_cycle[s].push_back(cycle);
      committed[s].push_back(bank.copy());
    endfunction

    // Source bank of the source frame that began at an SOF cycle.
    function kv_src_config bank_at(int s, longint sof_cycle);
      kv_src_config bank;
      bank = null;
      for (int k = 0; k < committed[s].size(); k++) if (commit_cycle[s][k] < sof_cycle) bank = committed[s][k];
      return bank;
    endfunction

    virtual function void begin_frame(int n, frame_t record, longint cycle, kv_frame_state frame);
      kv_producer prod;
      frame.cfg = stream_bank[n];
      if (frame.cfg == null) return;
      prod = producer[frame.cfg.source];
      foreach (prod.frames[k])
        if (prod.frames[k].buffer == record.src_buf && 64'(prod.frames[k].stamp) == record.sof_stamp)
          frame.src = bank_at(frame.cfg.source, prod.frames[k].sof_cycle);
      if (frame.src == null)
        kv_report::error($sformatf("stream %0d frame %0d reads a source frame (stamp %0d) with no committed bank",
                                   n, record.frame_id, record.sof_stamp));
    endfunction
  endclass

  kv_lens_rule lens_rule;
  bit          lens_dry = 0;  // no lens register access and no table, to try a set-up on a design without them
`ifndef KV_GATE
  int          lens_misses = 0;

  always @(posedge clk)
    if (rst_n && lens_rule != null)
      for (int n = 0; n < NUM_STREAMS; n++) if (u_eis.ex_miss[n] === 1'b1) lens_misses++;
`else
  // The netlist has no execute miss probe, so the checks on it fail there.
  int          lens_misses = -1;
`endif

  // SET-UP
  task automatic lens_bring_up(kv_imu_config imu);
    kv_frame_set set;
    set = load_frames("src_p010_testsrc2");
    lens_dry = $test$plusargs("lens_dry");
    if (lens_dry) kv_report::note("dry run: lens registers are not written and every table is off");
    lens_rule = new();
    lens_rule.producer = producer;
    sb.frame_rule = lens_rule;
    for (int s = 0; s < 2; s++) begin
      src_cfg[s] = source_from(set, s ? SRC1_BASE : SRC0_BASE);
      src_cfg[s].line_time = src_line_time;
      sb.frames[s] = set;
      sb.src_cfg[s] = src_cfg[s];
      preload(set, src_cfg[s]);
      producer[s].line_time = src_cfg[s].line_time;
      producer[s].height = src_cfg[s].height;
      producer[s].ring_count = src_cfg[s].ring_count;
      producer[s].exposure = src_cfg[s].exposure;
    end
    imu_cfg = imu;
    imu_gen.bias_raw = imu.bias;
    sb.set_imu(imu);
    wait_until_ready();
    regs.program_imu(imu);
    imu_gen.start(TIMEBASE_START + 200);
  endtask

  function automatic kv_imu_config lens_imu();
    kv_imu_config imu;
    imu = new();
    imu.bias = '{310, -120, 55};
    return imu;
  endfunction

  // A table of the presets for the test sources.
  function automatic kv_lens_table lens_preset_table(int kind);
    kv_lens_table lens;
    lens = new();
    lens.radial_preset(kind, src_cfg[0].width, src_cfg[0].height);
    return lens;
  endfunction

  // Source bank s with a table; the table is entered and the scales and pad set as firmware does.
  function automatic kv_src_config lens_bank(int s, kv_lens_table lens);
    kv_src_config bank;
    bank = src_cfg[s].copy();
    if (lens != null && !lens_dry) bank.set_lens(lens);
    else begin
      bank.lens = null;
      bank.lens_en = 0;
    end
    return bank;
  endfunction

  // Write a table into the shadow table bank of source s, once a bank is ready.
  task automatic lens_write(int s, kv_lens_table lens, int count = kv_geom_pkg::LENS_WORDS);
    bit ready;
    bit [31:0] value;
    if (lens_dry) return;
    regs.wait_lens_ready(s, 2000, ready);
    kv_report::check(ready, $sformatf("source %0d has no shadow table bank ready", s));
    if (!ready) return;
    regs.write_lens_table(s, lens, count);
    regs.lens_status(s, value);
    kv_report::check(value[1] == 1'b1 && value[2] == (count == kv_geom_pkg::LENS_WORDS),
                     $sformatf("source %0d LENS_STATUS 0x%08h after %0d words", s, value, count));
    if (count == kv_geom_pkg::LENS_WORDS) begin
      bit [31:0] stretch_x, stretch_y;
      regs.apb.read(12'(LENS_BASE + LENS_SPAN * s + LENS_STRETCH_X), stretch_x);
      regs.apb.read(12'(LENS_BASE + LENS_SPAN * s + LENS_STRETCH_Y), stretch_y);
      kv_report::check(stretch_x == {16'(lens.stretch(1)), 16'(lens.stretch(0))} &&
                       stretch_y == {16'(lens.stretch(3)), 16'(lens.stretch(2))},
                       $sformatf("source %0d stretch 0x%08h 0x%08h, table gives 0x%04h%04h 0x%04h%04h",
                                 s, stretch_x, stretch_y, lens.stretch(1), lens.stretch(0),
                                 lens.stretch(3), lens.stretch(2)));
    end
  endtask

  // Program source bank s and commit it through a stream of that source; the commit cycle goes
  // to the frame rule.
  task automatic lens_commit(int s, kv_src_config bank, bit [3:0] streams);
    regs.program_source(s, bank);
    if (!lens_dry) regs.program_lens_fields(s, bank);
    regs.commit(streams);
    lens_rule.add(s, longint'(cycle), bank);
  endtask

  // Stream bank, source bank with its table, and the commit of both.
  task automatic lens_start(int n, kv_stream_config cfg, kv_src_config bank, bit write_table);
    kv_report::check(kv_rand_pkg::lens_ways_needed(cfg.footprint_bound(bank)) <= $countones(cfg.way_mask),
                     $sformatf("stream %0d has %0d ways for a footprint bound of %0d", n,
                               $countones(cfg.way_mask), cfg.footprint_bound(bank)));
    stream_cfg[n] = cfg;
    lens_rule.stream_bank[n] = cfg;
    mem.fill_pattern(cfg.dst_base, longint'(cfg.dst_stride) * cfg.dst_count);
    if (write_table && bank.lens != null) lens_write(cfg.source, bank.lens);
    regs.program_stream(n, cfg);
    lens_commit(cfg.source, bank, 4'(1 << n));
  endtask

  // Wait until source s is writing a frame and has released a given share of its rows, far from
  // both of its SOF cycles.
  task automatic lens_mid_frame(int s, int percent);
    int frames_seen;
    frames_seen = producer[s].frames.size();
    while (producer[s].frames.size() == frames_seen) @(posedge clk);
    while (!producer[s].writing || producer[s].rows < producer[s].height * percent / 100)
      @(posedge clk);
  endtask

  // The scoreboard must hand the frame's lens settings to the mesh model, or its vertex check
  // would compare with a solve without the table.
  task automatic lens_expect_hook(int n);
    mesh_cfg_t cfg;
    while (sb.current[n] == null || sb.current[n].src == null) @(posedge clk);
    cfg = sb.mesh_config(sb.current[n]);
    kv_report::check(cfg.lens_en == (sb.current[n].src.lens_en && sb.current[n].src.lens != null) &&
                     cfg.lens_table == sb.current[n].src.lens_number,
                     $sformatf("scoreboard gives the mesh model lens_en %0d table %0d, frame has %0d table %0d",
                               cfg.lens_en, cfg.lens_table, sb.current[n].src.lens_en,
                               sb.current[n].src.lens_number));
  endtask

  // Vertices of every written frame of a stream without rolling-shutter correction, solved again
  // here with the table of the frame's source frame.
  function automatic int lens_own_check(int n);
    int frames;
    frames = 0;
    for (int k = 0; k < sb.finished[n].size(); k++) begin
      kv_frame_state frame;
      mesh_cfg_t cfg;
      int bad;
      frame = sb.finished[n][k];
      if (!frame.checked || frame.dropped || frame.cfg.rs_en || frame.src == null) continue;
      cfg = frame.src.with_lens(sb.mesh_config(frame));
      bad = 0;
      for (int j = 0; j <= 16; j++)
        for (int i = 0; i <= 32; i++) begin
          longint xs, ys, dx, dy;
          real xr, yr;
          kv_mesh_model::project(cfg, frame.q_virtual, frame.q_frame, i, j, xs, ys, xr, yr);
          dx = frame.grid.vx[j][i] - xs;
          dy = frame.grid.vy[j][i] - ys;
          if (dx < 0) dx = -dx;
          if (dy < 0) dy = -dy;
          if (dx > VERTEX_LIMIT || dy > VERTEX_LIMIT) begin
            if (bad < 3)
              kv_report::note($sformatf("stream %0d frame %0d vertex (%0d, %0d) is (%0d, %0d), table %0d gives (%0d, %0d)",
                                        n, frame.record.frame_id, i, j, frame.grid.vx[j][i],
                                        frame.grid.vy[j][i], cfg.lens_table, xs, ys));
            bad++;
          end
        end
      kv_report::check(bad == 0, $sformatf("stream %0d frame %0d (source stamp %0d): %0d vertices off the table of its source frame",
                                           n, frame.record.frame_id, frame.record.sof_stamp, bad));
      frames++;
    end
    return frames;
  endfunction

  // Two streams on two sources, each with a radial table; rolling-shutter correction on.
  task automatic test_lens_radial(int kind0, int kind1);
    kv_stream_config first, second;
    src_line_time = 128;
    lens_bring_up(lens_imu());
    first = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    first.preview = 1;
    first.way_mask = 8'h0F;
    first.mshr_quota = 96;
    first.mshr_reserve = 32;
    first.bucket_depth = 8;
    first.bucket_period = 300;
    // At scale 1.0 the wide lens tables need four ways, which leaves the other four to the first.
    second = stream_for(1, src_cfg[1], 1, 256, 256, 10);
    second.set_scale(src_cfg[1], 65536);
    second.bicubic = 0;
    second.way_mask = 8'hF0;
    second.mshr_quota = 64;
    second.mshr_reserve = 16;
    second.lead = -2000;
    lens_start(0, first, lens_bank(0, lens_preset_table(kind0)), 1);
    lens_start(1, second, lens_bank(1, lens_preset_table(kind1)), 1);
    producer[0].start_at(TIMEBASE_START + 6000);
    producer[1].start_at(TIMEBASE_START + 6000);
    lens_expect_hook(0);
    lens_expect_hook(1);
    wait_frames(0, 2);
    wait_frames(1, 2);
    expect_status(0, 2, 0, 0);
    expect_status(1, 2, 0, 0);
    kv_report::check(lens_misses == 0, $sformatf("%0d execute misses", lens_misses));
  endtask

  // A new table at every source frame. A 120 Hz preview re-reads frames and a bulk stream runs
  // behind on the same source, and every frame must use its source frame's table.
  task automatic test_lens_switch_every_frame();
    kv_stream_config preview, bulk;
    int state, error, done, drops, skipped, clamped;
    int switches, own;
    src_line_time = 128;
    lens_bring_up(lens_imu());
    preview = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    preview.preview = 1;
    preview.ext_trigger = 1;
    preview.trig_rows = 200;
    preview.rs_en = 0;
    preview.way_mask = 8'h0F;
    preview.mshr_quota = 96;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = 300;
    bulk = stream_for(1, src_cfg[0], 0, 320, 256, 10);
    bulk.rs_en = 0;
    bulk.way_mask = 8'hF0;
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.weight = 4;
    bulk.lead = -2000;
    bulk.place_output(src_cfg[0], OUT_BASE + OUT_SPAN, 2);
    begin
      kv_src_config first;
      first = lens_bank(0, lens_preset_table(LENS_MAIN_BARREL));
      lens_start(0, preview, first, 1);
      lens_start(1, bulk, first, 0);
    end
    producer[0].start(2000);
    triggers.start(0, (src_cfg[0].height * src_cfg[0].line_time + producer[0].vblank) / 2, 2000);
    lens_expect_hook(0);
    switches = 0;
    for (int k = 1; k <= 4; k++) begin
      kv_lens_table lens;
      kv_src_config bank;
      bit ready;
      // Each table differs from the last: barrel and pincushion of the main sensor in turn, each
      // scaled a little.
      lens = new();
      begin
        lens_model_t model;
        model = lens_preset((k % 2 == 0) ? LENS_MAIN_BARREL : LENS_MAIN_PINCUSHION);
        lens.radial(src_cfg[0].width, src_cfg[0].height,
                    model.focal * src_cfg[0].width / model.width, (src_cfg[0].width - 1) / 2.0,
                    (src_cfg[0].height - 1) / 2.0, model.k1 * (1.0 + 0.05 * k), model.k2);
      end
      bank = lens_bank(0, lens);
      kv_report::check(kv_rand_pkg::lens_ways_needed(preview.footprint_bound(bank)) <= 4 &&
                       kv_rand_pkg::lens_ways_needed(bulk.footprint_bound(bank)) <= 4,
                       $sformatf("table %0d needs more than four ways", k));
      lens_mid_frame(0, 25);
      if (!lens_dry) begin
        regs.wait_lens_ready(0, 200, ready);
        if (!ready) begin
          kv_report::note($sformatf("source frame %0d: no table bank free, no new table", k));
          continue;
        end
        regs.write_lens_table(0, lens);
      end
      // The commit must land well before the next SOF.
      kv_report::check(producer[0].writing && producer[0].rows < producer[0].height - 20,
                       $sformatf("table %0d written too late in its source frame", k));
      lens_commit(0, bank, 4'b0001);
      switches++;
    end
    wait_frames(1, 3);
    triggers.stop_all();
    regs.status(0, state, error, done, drops, skipped, clamped);
    kv_report::check(drops == 0, $sformatf("preview dropped %0d frames", drops));
    kv_report::check(switches >= 3, $sformatf("only %0d of 4 table switches found a free bank", switches));
    own = lens_own_check(0) + lens_own_check(1);
    kv_report::note($sformatf("%0d table switches, %0d frames solved again with their tables", switches, own));
    kv_report::check(own >= 7, $sformatf("%0d frames checked against their source frame's table", own));
    kv_report::check(lens_misses == 0, $sformatf("%0d execute misses", lens_misses));
  endtask

  // A table written into the shadow bank during a frame must not reach that frame, nor any frame
  // before the commit; after the commit it reaches the frame of the next SOF.
  task automatic test_lens_shadow_write();
    kv_stream_config cfg;
    kv_src_config first, second;
    kv_lens_table table_a, table_b;
    bit [31:0] value;
    int begun_before, own;
    src_line_time = 128;
    lens_bring_up(lens_imu());
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.rs_en = 0;
    table_a = lens_preset_table(LENS_MAIN_BARREL);
    table_b = lens_preset_table(LENS_MAIN_PINCUSHION);
    first = lens_bank(0, table_a);
    second = lens_bank(0, table_b);
    lens_start(0, cfg, first, 1);
    producer[0].start(2000);
    lens_expect_hook(0);

    // Write table B in the middle of a frame, with no commit.
    lens_mid_frame(0, 40);
    begun_before = sb.frames_begun[0];
    lens_write(0, table_b);
    if (!lens_dry) begin
      regs.lens_status(0, value);
      kv_report::check(value[10] == 1'b0, $sformatf("a table is pending with no commit (LENS_STATUS 0x%08h)", value));
    end
    lens_mid_frame(0, 40);
    kv_report::check(sb.frames_begun[0] > begun_before, "a frame began after the shadow write");

    // Commit in the next frame; the frame after its SOF takes table B.
    regs.program_source(0, second);
    if (!lens_dry) regs.program_lens_fields(0, second);
    regs.commit(4'b0001);
    lens_rule.add(0, longint'(cycle), second);
    begun_before = sb.frames_begun[0];
    if (!lens_dry) begin
      bit [31:0] after;
      regs.lens_status(0, after);
      kv_report::check(after[10] == 1'b1 && after[9:8] == value[5:4] && after[13:12] != value[5:4],
                       $sformatf("after the commit LENS_STATUS 0x%08h, shadow bank was %0d", after, value[5:4]));
    end
    // Frames are written in order, so this one began after the commit and reads table B.
    wait_frames(0, begun_before + 1);
    if (!lens_dry) begin
      bit [31:0] later;
      regs.lens_status(0, later);
      kv_report::check(later[13:12] == value[5:4] && later[10] == 1'b0,
                       $sformatf("after the SOF LENS_STATUS 0x%08h, the written bank was %0d", later, value[5:4]));
    end
    expect_status(0, 3, 0, 0);
    own = lens_own_check(0);
    kv_report::check(own >= 3, $sformatf("%0d frames checked against their source frame's table", own));
  endtask

  // A pincushion table moves the crop edges outward, to just inside the source at rest, and a
  // pan with rolling-shutter correction and no stabilization takes the rows further out: source
  // coordinates fall outside the sensor and the output replicates the edges.
  task automatic test_lens_outside();
    kv_stream_config cfg;
    kv_src_config bank;
    real ex, ey;
    int inset, outside;
    src_line_time = 128;
    imu_gen.add_pan(0.0, 0.2, 0.3, 0.4, 0.2);
    lens_bring_up(lens_imu());
    bank = lens_bank(0, lens_preset_table(LENS_WIDE_PINCUSHION));
    // The smallest inset of the crop that the table leaves legal.
    for (inset = 1; inset < 40; inset++) begin
      cfg = stream_for(0, src_cfg[0], 0, (src_cfg[0].width - 2 * inset) / 4 * 4,
                       (src_cfg[0].height - 2 * inset) / 2 * 2, 0);
      cfg.crop_x = inset * 256;
      cfg.crop_y = inset * 256;
      cfg.scale_x = 65536;
      cfg.scale_y = 65536;
      cfg.margin_x = inset;
      cfg.margin_y = inset;
      if (lens_dry || cfg.lens_crop_inside(bank, ex, ey)) break;
    end
    kv_report::note($sformatf("crop %0dx%0d at an inset of %0d pixels, table extents %.2f %.2f pixels",
                              cfg.out_w, cfg.out_h, inset, ex, ey));
    kv_report::check(inset < 40, "no inset leaves the table legal");
    cfg.eis_en = 0;
    cfg.rs_en = 1;
    cfg.place_output(src_cfg[0], OUT_BASE, 2);
    lens_start(0, cfg, bank, 1);
    producer[0].start(2000);
    lens_expect_hook(0);
    wait_frames(0, 2);
    expect_status(0, 2, 0, 0);
    // The premise: the design's vertices of the written frames leave the source.
    outside = 0;
    for (int k = 0; k < sb.finished[0].size(); k++)
      if (sb.finished[0][k].checked)
        for (int j = 0; j <= 16; j++)
          for (int i = 0; i <= 32; i++)
            if (sb.finished[0][k].grid.vx[j][i] < 0 || sb.finished[0][k].grid.vy[j][i] < 0 ||
                sb.finished[0][k].grid.vx[j][i] > (bank.width - 1) * 256 ||
                sb.finished[0][k].grid.vy[j][i] > (bank.height - 1) * 256)
              outside++;
    kv_report::note($sformatf("%0d vertices outside the source", outside));
    kv_report::check(outside >= 8, $sformatf("only %0d vertices left the source", outside));
  endtask

  // DROPS OF THE CONFIGURATION CHECK
  // Frames, Configuration check: an event in cycle t is dropped in cycle t + 7 on a field rule
  // and in cycle t + 7 + LENS_CHECK_CYCLES on a lens rule, or on a way mask too small for the
  // lensed F that holds F of the scales.
  localparam longint LENS_CHECK_CYCLES = 1024;
  localparam longint LENS_FIELD_DELAY = 7;
  localparam longint LENS_TABLE_DELAY = 7 + LENS_CHECK_CYCLES;
  localparam longint LENS_CHECK_WINDOW = 2000;

  // Cycle and error code of every dropped frame, in the cycle numbers of the producers.
  longint lens_drop_cycle[4][$];
  int     lens_drop_code[4][$];
`ifndef KV_GATE
  always @(posedge clk)
    if (rst_n && lens_rule != null)
      for (int n = 0; n < NUM_STREAMS; n++)
        if (u_eis.stream_event[n].frame_dropped === 1'b1) begin
          lens_drop_cycle[n].push_back(longint'(cycle) + 1);
          lens_drop_code[n].push_back(int'(u_eis.stream_event[n].error));
        end
`endif

  // Wait until source s has released a given share of the rows of the frame it writes, or of
  // its next frame once that share has passed.
  task automatic lens_mid_current(int s, int percent);
    if (producer[s].writing && producer[s].rows < producer[s].height * percent / 100)
      while (producer[s].rows < producer[s].height * percent / 100) @(posedge clk);
    else lens_mid_frame(s, percent);
  endtask

  // Drops of stream n after a cycle, for the log.
  function automatic string lens_drop_list(int n, longint from);
    string text;
    text = "";
    for (int k = 0; k < lens_drop_cycle[n].size(); k++)
      if (lens_drop_cycle[n][k] > from)
        text = {text, $sformatf(" %0d:%0d", lens_drop_cycle[n][k], lens_drop_code[n][k])};
    return text;
  endfunction

  // Whether the table moves a corner or an edge midpoint of the crop at rest outside the
  // source, the test that misses a peak between them.
  function automatic bit lens_crop_corners_out(kv_stream_config cfg, kv_src_config src);
    real xs[3], ys[3];
    xs[0] = cfg.crop_x_real() + cfg.scale_x_real() * 0.5 - 0.5;
    xs[2] = cfg.crop_x_real() + cfg.scale_x_real() * (real'(cfg.out_w - 1) + 0.5) - 0.5;
    xs[1] = (xs[0] + xs[2]) / 2.0;
    ys[0] = cfg.crop_y_real() + cfg.scale_y_real() * 0.5 - 0.5;
    ys[2] = cfg.crop_y_real() + cfg.scale_y_real() * (real'(cfg.out_h - 1) + 0.5) - 0.5;
    ys[1] = (ys[0] + ys[2]) / 2.0;
    for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++) begin
        longint ox, oy, x, y;
        if (i == 1 && j == 1) continue;
        x = longint'($floor(xs[i] * 256.0 + 0.5));
        y = longint'($floor(ys[j] * 256.0 + 0.5));
        src.lens.offset_raw(src.lens_scale_x, src.lens_scale_y, x, y, ox, oy);
        if (x + ox < -128 || x + ox > longint'(src.width) * 256 - 128 || y + oy < -128 ||
            y + oy > longint'(src.height) * 256 - 128)
          return 1;
      end
    return 0;
  endfunction

  // Wait for the first SOF of source s after a number of frames, and return its cycle.
  task automatic lens_sof_after(int s, int frames_before, output longint sof);
    while (producer[s].frames.size() <= frames_before) @(posedge clk);
    sof = producer[s].frames[frames_before].sof_cycle;
  endtask

  // Drops of stream n from cycle first to cycle last, waiting until last has passed.
  task automatic lens_drops_in(int n, longint first, longint last, output longint drops[$],
                               output int codes[$]);
    drops.delete();
    codes.delete();
    while (longint'(cycle) < last + 2) @(posedge clk);
    for (int k = 0; k < lens_drop_cycle[n].size(); k++)
      if (lens_drop_cycle[n][k] >= first && lens_drop_cycle[n][k] <= last) begin
        drops.push_back(lens_drop_cycle[n][k]);
        codes.push_back(lens_drop_code[n][k]);
      end
  endtask

  // The event of stream n at the SOF of cycle t must be dropped with ERR_CONFIG in cycle
  // t + delay and begin no frame; the window runs to the next SOF's earliest begin.
  task automatic lens_expect_drop(int n, string what, longint t, longint delay);
    longint drops[$];
    int codes[$];
    int begun;
    begun = sb.frames_begun[n];
    lens_drops_in(n, t + 1, t + LENS_CHECK_WINDOW, drops, codes);
    kv_report::check(drops.size() == 1 && drops[0] == t + delay && codes[0] == int'(ERR_CONFIG),
                     $sformatf("%s: SOF in cycle %0d, %0d drops (first in cycle %0d, code %0d), expected one with ERR_CONFIG in cycle %0d",
                               what, t, drops.size(), drops.size() ? drops[0] : -1,
                               codes.size() ? codes[0] : -1, t + delay));
    kv_report::check(sb.frames_begun[n] == begun,
                     $sformatf("%s: %0d frames begun after the SOF of cycle %0d", what,
                               sb.frames_begun[n] - begun, t));
  endtask

  // Commits that the configuration check must refuse, each breaking one rule and no other (as
  // the register layer computes the rules): a table one word short of a sweep, a table that
  // alone moves the crop at rest outside the source, a stretch that makes the way mask too
  // small, a stretch that takes B past 704, a stretch value over 1,024 pixels, and a peak that
  // moves the crop's left edge outside the source between its corners and midpoint. A failed
  // lens rule drops the frame of the next SOF (cycle t) in cycle t + 7 + 1,024 and does not block
  // the stream, so the SOF after it is taken and dropped the same way. A field rule broken
  // with the table enabled comes first: it drops in cycle t + 7 and blocks the stream, which
  // then ignores the next SOF. An enabled zero table with a crop at scale 0.5 and zero margin
  // in the corner of the source is legal and runs, and so does a legal table at the end.
  task automatic test_lens_illegal();
    kv_stream_config preview, bulk, quarter, narrow;
    kv_stream_config stream_of[7];
    kv_stream_config edge_crop, half;
    kv_lens_table peak;
    kv_lens_table shifted, stretched, wide, steep, legal;
    kv_src_config banks[7];
    string what[7] = '{"field rule out_w with the table on", "incomplete table",
                       "crop at rest outside the source", "way mask too small for the lensed F",
                       "B over 704", "stretch over 1,024 pixels",
                       "outward peak between the crop corners and midpoints"};
    string rule[7] = '{"", " incomplete", " crop", " mask", " B", " stretch", " crop"};
    int begun, state, error, done, drops, skipped, clamped;
    real ex, ey;
    src_line_time = 128;
    lens_bring_up(lens_imu());
    // Short source frames on source 1 keep the twelve source frames of the cases short.
    src_cfg[1].line_time = 32;
    producer[1].line_time = 32;
    preview = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    preview.preview = 1;
    preview.way_mask = 8'h0F;
    preview.mshr_quota = 96;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = 300;
    lens_start(0, preview, lens_bank(0, lens_preset_table(LENS_MAIN_BARREL)), 1);
    bulk = stream_for(1, src_cfg[1], 1, 256, 256, 10);
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.lead = -2000;
    // The smallest mask without a table, which the stretched table must make too small.
    bulk.way_mask = 8'hFF << (8 - kv_rand_pkg::lens_ways_needed(bulk.footprint_bound(src_cfg[1])));
    legal = lens_preset_table(LENS_MAIN_BARREL);
    // 120 pixels to the right everywhere.
    shifted = new();
    foreach (shifted.dx[k]) shifted.dx[k] = 120 * 32;
    // Columns 2 pixels up and down in turn: kyx' is 4 pixels per 16, 0.25 at this width, which
    // takes the bound from 3 to 5.
    stretched = new();
    foreach (stretched.dy[k]) stretched.dy[k] = ((k % LENS_COLS) % 2 == 0) ? 2 * 32 : -2 * 32;
    // Columns 16 pixels left and right in turn inside the crop, clear of its edges: kxx' is 2.0,
    // which takes B past 704 and leaves F at 3.
    wide = new();
    for (int b = 2; b <= 14; b++)
      for (int a = 7; a <= 25; a++) wide.dx[LENS_COLS*b+a] = (a % 2 == 0) ? 16 * 32 : -16 * 32;
    // Rows 512.5 pixels left and right in turn at the left edge, falling to zero by column 24, and
    // a crop of 64x64 source pixels at scale 0.25 right of it: kxy is 1,025 pixels while kxx' is
    // 1.33, which keeps B near 696 and F at 2.
    steep = new();
    for (int b = 0; b < LENS_ROWS; b++)
      for (int a = 0; a < 24; a++)
        steep.dx[LENS_COLS*b+a] = ((b % 2 == 0) ? 1 : -1) * int'(16400.0 * (1.0 - a / 24.0));
    quarter = stream_for(1, src_cfg[1], 1, 256, 256, 10);
    quarter.set_scale(src_cfg[1], 16384);
    quarter.crop_x = 420 * 256;
    quarter.margin_x = 0;
    quarter.mshr_quota = bulk.mshr_quota;
    quarter.mshr_reserve = bulk.mshr_reserve;
    quarter.lead = bulk.lead;
    quarter.way_mask = bulk.way_mask;
    quarter.place_output(src_cfg[1], bulk.dst_base, bulk.dst_count);
    narrow = stream_for(1, src_cfg[1], 1, 252, 256, 10);
    narrow.scale_x = bulk.scale_x;
    narrow.scale_y = bulk.scale_y;
    narrow.crop_x = bulk.crop_x;
    narrow.crop_y = bulk.crop_y;
    narrow.margin_x = bulk.margin_x;
    narrow.margin_y = bulk.margin_y;
    narrow.mshr_quota = bulk.mshr_quota;
    narrow.mshr_reserve = bulk.mshr_reserve;
    narrow.lead = bulk.lead;
    narrow.way_mask = bulk.way_mask;
    banks[0] = lens_bank(1, legal);
    banks[1] = lens_bank(1, legal);
    banks[2] = lens_bank(1, shifted);
    banks[3] = lens_bank(1, stretched);
    banks[4] = lens_bank(1, wide);
    banks[5] = lens_bank(1, steep);
    // A crop 4 pixels from the left edge of the source, and a peak 10 pixels to the left on
    // grid row 4 at the two columns around that edge. The crop's corners and left midpoint lie
    // in cells of rows 0 to 1 and 7 to 8, where the table is zero, so only the test at the grid
    // line of row 4 finds the edge moved outside the source.
    edge_crop = stream_for(1, src_cfg[1], 1, 256, 256, 10);
    edge_crop.scale_x = bulk.scale_x;
    edge_crop.scale_y = bulk.scale_y;
    edge_crop.crop_y = bulk.crop_y;
    edge_crop.margin_y = bulk.margin_y;
    edge_crop.crop_x = 4 * 256;
    edge_crop.margin_x = 4;
    edge_crop.mshr_quota = bulk.mshr_quota;
    edge_crop.mshr_reserve = bulk.mshr_reserve;
    edge_crop.lead = bulk.lead;
    edge_crop.way_mask = bulk.way_mask;
    edge_crop.place_output(src_cfg[1], bulk.dst_base, bulk.dst_count);
    peak = new();
    peak.dx[LENS_COLS*4+0] = -10 * 32;
    peak.dx[LENS_COLS*4+1] = -10 * 32;
    banks[6] = lens_bank(1, peak);
    stream_of = '{narrow, bulk, bulk, bulk, bulk, quarter, edge_crop};
    // Each case breaks its own rule and no other, and no field rule without the table.
    if (!lens_dry)
      for (int kind = 0; kind < 7; kind++) begin
        string broken, field;
        broken = kv_rand_pkg::lens_error(stream_of[kind], banks[kind], kind != 1);
        field = kv_rand_pkg::config_error(stream_of[kind], src_cfg[1]);
        kv_report::note($sformatf("%s: lens rules broken:%s; F %0d (%0d without the table), B %.1f, %0d ways, stretch 0x%04h 0x%04h 0x%04h 0x%04h",
                                  what[kind], broken, stream_of[kind].footprint_bound(banks[kind]),
                                  stream_of[kind].footprint_bound(src_cfg[1]),
                                  stream_of[kind].footprint_bytes(banks[kind]),
                                  $countones(stream_of[kind].way_mask), banks[kind].lens.stretch(0),
                                  banks[kind].lens.stretch(1), banks[kind].lens.stretch(2),
                                  banks[kind].lens.stretch(3)));
        kv_report::check(broken == rule[kind] && field == ((kind == 0) ? "out_w" : ""),
                         $sformatf("%s breaks the lens rules '%s' and the field rule '%s'", what[kind],
                                   broken, field));
      end
    stream_cfg[1] = bulk;
    lens_rule.stream_bank[1] = bulk;
    mem.fill_pattern(bulk.dst_base, longint'(bulk.dst_stride) * bulk.dst_count);
    producer[0].start(2000);
    producer[1].start(2000);
    lens_expect_hook(0);
    begun = sb.frames_begun[1];
    if (!lens_dry) begin
      kv_report::check(!lens_crop_corners_out(edge_crop, banks[6]),
                       "the peak table moves a corner or midpoint of the crop outside the source");
    end
    for (int kind = 0; kind < 7; kind++) begin
      int frames_before;
      longint first_sof, second_sof;
      // Commit in the middle of a source frame.
      lens_mid_current(1, 30);
      regs.program_stream(1, stream_of[kind]);
      lens_write(1, banks[kind].lens, (kind == 1) ? kv_geom_pkg::LENS_WORDS - 1 : kv_geom_pkg::LENS_WORDS);
      frames_before = producer[1].frames.size();
      lens_commit(1, banks[kind], 4'b0010);
      kv_report::check(producer[1].frames.size() == frames_before && producer[1].writing,
                       $sformatf("%s: committed outside the source frame", what[kind]));
      lens_sof_after(1, frames_before, first_sof);
      lens_expect_drop(1, what[kind], first_sof, (kind == 0) ? LENS_FIELD_DELAY : LENS_TABLE_DELAY);
      lens_sof_after(1, frames_before + 1, second_sof);
      if (kind == 0) begin
        // Blocked: the next SOF is ignored, with no drop and no frame.
        longint later[$];
        int codes[$];
        int begun_before;
        begun_before = sb.frames_begun[1];
        lens_drops_in(1, second_sof + 1, second_sof + LENS_CHECK_WINDOW, later, codes);
        kv_report::check(later.size() == 0 && sb.frames_begun[1] == begun_before,
                         $sformatf("%s: the blocked stream took the SOF of cycle %0d (%0d drops, %0d frames begun)",
                                   what[kind], second_sof, later.size(), sb.frames_begun[1] - begun_before));
      end else
        lens_expect_drop(1, {what[kind], ", next SOF"}, second_sof, LENS_TABLE_DELAY);
      kv_report::note($sformatf("%s: SOFs in cycles %0d and %0d, drops (cycle:code) %s", what[kind],
                                first_sof, second_sof, lens_drop_list(1, first_sof)));
    end
    // An enabled zero table with a crop at scale 0.5 and zero margin at the top left corner of
    // the source, whose outer pixel centers lie a quarter pixel outside [0, W - 1], is legal.
    half = stream_for(1, src_cfg[1], 1, 256, 256, 0);
    half.set_scale(src_cfg[1], 32768);
    half.crop_x = 0;
    half.crop_y = 0;
    half.margin_x = 0;
    half.margin_y = 0;
    half.eis_en = 0;
    half.mshr_quota = bulk.mshr_quota;
    half.mshr_reserve = bulk.mshr_reserve;
    half.lead = bulk.lead;
    half.way_mask = bulk.way_mask;
    half.place_output(src_cfg[1], bulk.dst_base, bulk.dst_count);
    begin
      kv_src_config zero_bank;
      kv_lens_table zero_table;
      int done_before;
      zero_table = new();
      zero_bank = lens_bank(1, zero_table);
      kv_report::check(kv_rand_pkg::config_error(half, src_cfg[1]) == "" &&
                       kv_rand_pkg::lens_error(half, zero_bank, 1) == "",
                       "the zero table at scale 0.5 with zero margin breaks a rule");
      lens_mid_current(1, 30);
      stream_cfg[1] = half;
      lens_rule.stream_bank[1] = half;
      regs.program_stream(1, half);
      lens_write(1, zero_table);
      done_before = sb.frames_checked[1];
      lens_commit(1, zero_bank, 4'b0010);
      wait_frames(1, done_before + 1);
    end
    // A legal table afterwards runs, at the line time of source 0: at 32 cycles a line the
    // source would overwrite the buffer before a bulk frame at this scale is written.
    lens_mid_frame(1, 30);
    src_cfg[1].line_time = 128;
    producer[1].line_time = 128;
    stream_cfg[1] = bulk;
    lens_rule.stream_bank[1] = bulk;
    regs.program_stream(1, bulk);
    lens_write(1, legal);
    begin
      int done_before;
      done_before = sb.frames_checked[1];
      lens_commit(1, lens_bank(1, legal), 4'b0010);
      wait_frames(1, done_before + 1);
    end
    expect_status(0, 2, 0, 0);
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::check(done >= 2 && drops == 13 && error == int'(ERR_CONFIG) &&
                     drops == lens_drop_cycle[1].size(),
                     $sformatf("bulk done %0d, dropped %0d (%0d seen), last error %0d; expected 13 drops",
                               done, drops, lens_drop_cycle[1].size(), error));
  endtask


  // A pincushion table that reaches the corners, on the smallest legal masks of two streams.
  task automatic test_lens_corner_masks();
    kv_stream_config preview, bulk;
    kv_src_config bank0, bank1;
    int ways0, ways1;
    src_line_time = 128;
    lens_bring_up(lens_imu());
    bank0 = lens_bank(0, lens_preset_table(LENS_WIDE_PINCUSHION));
    bank1 = lens_bank(1, lens_preset_table(LENS_WIDE_PINCUSHION));
    preview = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    preview.preview = 1;
    preview.mshr_quota = 96;
    preview.mshr_reserve = 32;
    preview.bucket_depth = 8;
    preview.bucket_period = 300;
    // At scale 1.08 the table takes the bulk stream's bound from one line per set to three.
    bulk = stream_for(1, src_cfg[1], 1, 448, 320, 10);
    bulk.mshr_quota = 64;
    bulk.mshr_reserve = 16;
    bulk.lead = -2000;
    ways0 = kv_rand_pkg::lens_ways_needed(preview.footprint_bound(bank0));
    ways1 = kv_rand_pkg::lens_ways_needed(bulk.footprint_bound(bank1));
    kv_report::note($sformatf("smallest legal masks: %0d ways for the preview, %0d for the bulk", ways0, ways1));
    kv_report::check(ways0 + ways1 <= 8, "both masks fit in eight ways");
    preview.way_mask = 8'((1 << ways0) - 1);
    bulk.way_mask = 8'(((1 << ways1) - 1) << (8 - ways1));
    lens_start(0, preview, bank0, 1);
    lens_start(1, bulk, bank1, 1);
    producer[0].start_at(TIMEBASE_START + 6000);
    producer[1].start_at(TIMEBASE_START + 6000);
    lens_expect_hook(1);
    wait_frames(0, 3);
    wait_frames(1, 2);
    expect_status(0, 3, 0, 0);
    expect_status(1, 2, 0, 0);
    kv_report::check(lens_misses == 0, $sformatf("%0d execute misses", lens_misses));
  endtask

  // A fast pan against the margin with a strong pincushion table: the clamp must keep every
  // output sample inside the source, and the clamp events must match the clamped results.
  task automatic test_lens_fast_pan();
    kv_stream_config cfg;
    kv_src_config bank;
    kv_lens_table lens;
    int state, error, done, drops, skipped, clamped, frames, worst_x, worst_y;
    real ex, ey;
    src_line_time = 128;
    smooth_low = 1;
    // The pans of the margin test, on a long lens, where the quarter-angle bound is close.
    imu_gen.add_pan(0.005, 0.080, 1.0, 0.0, 0.0);
    imu_gen.add_pan(0.085, 0.100, 0.0, -2.0, 0.0);
    lens_bring_up(lens_imu());
    for (int s = 0; s < 2; s++) begin
      src_cfg[s].fx = 32'd2000 << 16;
      src_cfg[s].fy = 32'd2000 << 16;
    end
    lens = new();
    lens.radial(src_cfg[0].width, src_cfg[0].height, 256.0, (src_cfg[0].width - 1) / 2.0,
                (src_cfg[0].height - 1) / 2.0, 0.06, 0.0);
    bank = lens_bank(0, lens);
    cfg = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg.rs_en = 0;
    // Two pixels of each margin are kept in reserve for the quarter-angle bound.
    cfg.margin_x -= 2;
    cfg.margin_y -= 2;
    if (!lens_dry) begin
      kv_report::check(cfg.lens_crop_inside(bank, ex, ey), "the crop at rest leaves the source");
      kv_report::note($sformatf("table extents %.2f %.2f pixels against margins %0d %0d", ex, ey,
                                cfg.margin_x, cfg.margin_y));
    end
    lens_start(0, cfg, bank, 1);
    producer[0].start(2000);
    lens_expect_hook(0);
    wait_frames(0, 3);
    regs.status(0, state, error, done, drops, skipped, clamped);
    kv_report::check(clamped > 0 && clamped == sb.clamp_count[0],
                     $sformatf("clamp count %0d, clamped results seen %0d", clamped, sb.clamp_count[0]));
    // Every output sample inside the source: the coordinates of the crop's corners and edge
    // midpoints bound those of the rest of a frame.
    frames = 0;
    worst_x = 0;
    worst_y = 0;
    for (int k = 0; k < sb.finished[0].size(); k++) begin
      kv_frame_state frame;
      frame = sb.finished[0][k];
      if (!frame.checked || frame.dropped) continue;
      frames++;
      for (int row = 0; row < 3; row++)
        for (int column = 0; column < 3; column++) begin
          longint xs, ys;
          int u, v;
          u = (column == 0) ? 0 : (column == 1) ? cfg.out_w / 2 : cfg.out_w - 1;
          v = (row == 0) ? 0 : (row == 1) ? cfg.out_h / 2 : cfg.out_h - 1;
          kv_pixel_model::luma_coord(frame.grid, cfg.out_w, cfg.out_h, u, v, xs, ys);
          if (-xs > worst_x) worst_x = int'(-xs);
          if (xs - (bank.width - 1) * 256 > worst_x) worst_x = int'(xs - (bank.width - 1) * 256);
          if (-ys > worst_y) worst_y = int'(-ys);
          if (ys - (bank.height - 1) * 256 > worst_y) worst_y = int'(ys - (bank.height - 1) * 256);
          kv_report::check(xs >= 0 && ys >= 0 && xs <= (bank.width - 1) * 256 &&
                           ys <= (bank.height - 1) * 256,
                           $sformatf("frame %0d output (%0d, %0d) samples source (%.2f, %.2f)",
                                     frame.record.frame_id, u, v, xs / 256.0, ys / 256.0));
        end
    end
    kv_report::note($sformatf("%0d frames, %0d clamped; furthest beyond the source %.2f and %.2f pixels (negative: inside)",
                              frames, clamped, worst_x / 256.0, worst_y / 256.0));
    kv_report::check(frames >= 3, $sformatf("%0d frames checked", frames));
  endtask

  // PRODUCT SIZES
  // Viewfinder lead of Mesh, Viewfinder lead, with the table: D takes lens_row_pad and A is
  // 5,600 cycles. The timebase counts the clock at the product sizes.
  function automatic int lens_preview_lead(kv_stream_config cfg, kv_src_config src);
    longint cell_rows, dv, rows, least;
    cell_rows = kv_pixel_model::cell_h(cfg.out_h);
    dv = (cell_rows % 16 == 0) ? cell_rows - 15 : cell_rows;
    rows = ((dv * cfg.scale_y + 65535) >>> 16) + 2 * longint'(cfg.margin_y) + 1 + src.lens_row_pad;
    least = rows * src.line_time + longint'(imu_cfg.group_delay) + PRODUCT_SAMPLE + 5600;
    return int'((least + src.line_time - 1) / src.line_time * src.line_time);
  endfunction

  // The worked firmware example at the product sizes with the main sensor's barrel table:
  // the example's registers, with the table written into the shadow table bank of source 0,
  // the lens fields set from it, and the way masks and the preview lead that firmware derives
  // with the table (the ways of the lensed F, and the lead rule with lens_row_pad and A of 5,600
  // cycles). Both streams are checked band for band as product_example checks them, over one
  // whole frame each, or over the first product_bands bands of each.
  task automatic test_product_lens_example();
    kv_frame_set set;
    kv_stream_config preview, bulk;
    kv_src_config bank;
    kv_lens_table lens;
    int bands, ways_preview, ways_bulk;
    longint trigger_at;
    real ex, ey;
    if (!$value$plusargs("product_bands=%d", bands)) bands = -1;
    product_bring_up(set);
    // The frame rule stays the scoreboard's own, with one commit; this one only turns on the
    // miss count.
    lens_rule = new();
    lens_rule.producer = producer;
    preview = example_stream(1, src_cfg[0]);
    bulk = example_stream(2, src_cfg[0]);
    check_example_words(src_cfg[0], preview, bulk);
    lens = new();
    lens.radial_preset(LENS_MAIN_BARREL, src_cfg[0].width, src_cfg[0].height);
    bank = src_cfg[0].copy();
    bank.set_lens(lens);
    src_cfg[0] = bank;
    src_cfg[1] = bank;
    sb.src_cfg[0] = bank;
    sb.src_cfg[1] = bank;
    ways_preview = kv_rand_pkg::lens_ways_needed(preview.footprint_bound(bank));
    ways_bulk = kv_rand_pkg::lens_ways_needed(bulk.footprint_bound(bank));
    kv_report::note($sformatf("barrel table: stretch 0x%04h 0x%04h 0x%04h 0x%04h, row pad %0d; the preview needs %0d ways (%0d without the table) and the bulk %0d (%0d without)",
                              lens.stretch(0), lens.stretch(1), lens.stretch(2), lens.stretch(3),
                              bank.lens_row_pad, ways_preview,
                              kv_rand_pkg::lens_ways_needed(kv_rand_pkg::footprint_ways(1, preview.scale_x, preview.scale_y)),
                              ways_bulk, kv_rand_pkg::lens_ways_needed(kv_rand_pkg::footprint_ways(1, bulk.scale_x, bulk.scale_y))));
    kv_report::check(ways_preview + ways_bulk <= 8, "the two masks fit in eight ways");
    // The bulk takes the high ways it needs and the preview keeps the rest of the low ones, as
    // in the example.
    if ($countones(bulk.way_mask) < ways_bulk) begin
      bulk.way_mask = 8'(((1 << ways_bulk) - 1) << (8 - ways_bulk));
      preview.way_mask = 8'((1 << (8 - ways_bulk)) - 1);
    end
    kv_report::check($countones(preview.way_mask) >= ways_preview,
                     $sformatf("preview mask 0x%02h below %0d ways", preview.way_mask, ways_preview));
    kv_report::check((preview.way_mask & bulk.way_mask) == 8'h00,
                     $sformatf("way masks 0x%02h and 0x%02h overlap", preview.way_mask, bulk.way_mask));
    preview.lead = lens_preview_lead(preview, bank);
    kv_report::check(preview.lens_crop_inside(bank, ex, ey) && bulk.lens_crop_inside(bank, ex, ey) &&
                     preview.footprint_bytes(bank) <= 704.0 && bulk.footprint_bytes(bank) <= 704.0 &&
                     kv_rand_pkg::lens_error(preview, bank, 1) == "" && kv_rand_pkg::lens_error(bulk, bank, 1) == "",
                     "the barrel table breaks a lens rule of the example's streams");
    kv_report::note($sformatf("masks 0x%02h and 0x%02h, preview lead %0d ticks (%.1f rows), bulk extents %.2f %.2f pixels",
                              preview.way_mask, bulk.way_mask, preview.lead,
                              real'(preview.lead) / PRODUCT_LINE, ex, ey));
    lens_write(0, lens);
    regs.program_lens_fields(0, bank);
    product_commit(preview, bulk);
    product_sof = longint'(cycle) + PRODUCT_GYRO_LEAD;
    producer[0].start_at(TIMEBASE_START + longint'(cycle) + PRODUCT_GYRO_LEAD);
    add_roll(product_sof, product_sof + PRODUCT_PERIOD);
    trigger_at = product_sof + 1300 * PRODUCT_LINE;
    triggers.start(1, PRODUCT_TRIGGER, int'(trigger_at - triggers.cycle));
    lens_expect_hook(2);
    lens_expect_hook(1);
    if (bands < 0) begin
      while (sb.frames_checked[1] < 1 || sb.frames_checked[2] < 1) @(posedge clk);
    end else begin
      while (sb.bands_verified[1] < bands || sb.bands_verified[2] < bands) @(posedge clk);
    end
    kv_report::note($sformatf("bands checked bit for bit: stream 1 %0d (96 a frame), stream 2 %0d (135 a frame)",
                              sb.bands_verified[1], sb.bands_verified[2]));
    kv_report::check(bands >= 0 || (sb.bands_verified[1] >= 96 && sb.bands_verified[2] >= 135),
                     "every band of both frames checked");
    report_bands(1, -1);
    product_status(2, bands < 0 ? 1 : 0);
    product_status(1, bands < 0 ? 1 : 0);
    kv_report::note($sformatf("%0d execute misses", lens_misses));
  endtask

  // RANDOM REGRESSION WITH TABLES
  // Four random streams, two on each source, as in the rand_* tests, with scales of at most
  // 0.9, so the two ways of each stream leave room for a table's stretch. Each source starts
  // with a drawn table (zero, radial, a shift or smooth waves, enabled three times in four) and
  // takes new tables, or the same with its enable changed, at random times while the streams
  // run. Every table is halved until all streams of its source accept it. The bank model gives
  // each frame the source bank, table included, of its source frame.
  int rand_lens_switches = 0;
  int rand_lens_busy = 0;

  // Draw, fit and write a table for source s into its shadow table bank and set its lens
  // fields; the source bank with the table becomes src_cfg[s]. No bank ready leaves src_cfg[s].
  task automatic rand_lens_source(int s, output bit written);
    kv_lens_table lens;
    kv_stream_config streams[$];
    kv_src_config bank;
    string shape;
    real factor;
    bit enable, ready;
    written = 0;
    for (int n = 0; n < 4; n++) if (rand_source_of[n] == s) streams.push_back(rand_cfg[n]);
    lens = kv_rand_pkg::draw_lens_table(src_cfg[s].width, src_cfg[s].height, shape);
    enable = $urandom_range(0, 3) != 0;
    bank = kv_rand_pkg::fit_lens(src_cfg[s], lens, enable, streams, factor);
    regs.wait_lens_ready(s, 40, ready);
    if (!ready) begin
      rand_lens_busy++;
      kv_report::note($sformatf("cycle %0d: source %0d has no shadow table bank ready", cycle, s));
      return;
    end
    lens_write(s, bank.lens);
    regs.program_lens_fields(s, bank);
    src_cfg[s] = bank;
    written = 1;
    kv_report::note($sformatf("cycle %0d: source %0d table %s at %.4f, enable %0d, stretch 0x%04h 0x%04h 0x%04h 0x%04h, row pad %0d",
                              cycle, s, shape, factor, enable, bank.lens.stretch(0),
                              bank.lens.stretch(1), bank.lens.stretch(2), bank.lens.stretch(3),
                              bank.lens_row_pad));
  endtask

  task automatic test_rand_lens();
    int formats[2];
    string recipe[2];
    int line_time[2];
    int order[4];
    int switches, lensed, frames;
    longint last_switch;
    // random_tests attaches the bank model and the port checks to every test named rand_*.
    if (rand_banks == null) rand_attach();
    for (int n = 0; n < 4; n++) begin
      rand_scale_x_max[n] = 58982;
      rand_scale_y_max[n] = 58982;
    end
    formats[0] = $urandom_range(0, 1);
    formats[1] = ($urandom_range(0, 2) == 0) ? formats[0] : 1 - formats[0];

    // Bring-up of rand_bring_up, with the tables written before the first commit.
    rand_env = new();
    if (!rand_env.randomize()) kv_report::error("environment could not be randomized");
    kv_report::note({"environment: ", rand_env.describe()});
    rand_env.apply(mem, imu_gen, producer);
    for (int s = 0; s < 2; s++) begin
      recipe[s] = rand_recipe(formats[s]);
      line_time[s] = $urandom_range(rand_line_min[s], rand_line_max[s]);
    end
    rand_sources(recipe, line_time);
    order = '{0, 0, 1, 1};
    order.shuffle();
    foreach (order[n]) rand_source_of[n] = order[n];
    rand_ways();
    begin
      int first_preview, first_bulk;
      first_preview = $urandom_range(0, 3);
      first_bulk = (first_preview + $urandom_range(1, 3)) % 4;
      for (int n = 0; n < 4; n++)
        rand_cfg[n] = rand_bank(n, src_cfg[rand_source_of[n]],
                                n == first_preview ? 1 : n == first_bulk ? 0 : -1, -1, -1);
    end
    for (int s = 0; s < 2; s++) begin
      bit written;
      rand_lens_source(s, written);
      kv_report::check(written, $sformatf("source %0d took no table before its first frame", s));
    end
    rand_program(4'hF, 1);
    rand_start();
    rand_wait_running();

    // Table switches under running streams, each committed through the streams of its source
    // with their banks unchanged.
    switches = $urandom_range(3, 5);
    last_switch = longint'(cycle);
    for (int k = 0; k < switches; k++) begin
      int s;
      bit written;
      bit [3:0] streams;
      repeat ($urandom_range(2000, 30000)) @(posedge clk);
      s = $urandom_range(0, 1);
      rand_lens_source(s, written);
      if (!written) continue;
      streams = '0;
      for (int n = 0; n < 4; n++) if (rand_source_of[n] == s) streams[n] = 1'b1;
      rand_commit(streams);
      rand_lens_switches++;
      last_switch = longint'(cycle);
    end

    // A frame of every stream begun after the last switch, and the frames the wind-down
    // finishes.
    for (int n = 0; n < 4; n++) while (rand_done_since(n, last_switch) < 1) @(posedge clk);
    rand_wind_down();
    rand_check_status(2);
    lensed = 0;
    frames = 0;
    for (int n = 0; n < 4; n++)
      for (int k = 0; k < sb.finished[n].size(); k++)
        if (sb.finished[n][k].checked && sb.finished[n][k].src != null) begin
          string broken;
          frames++;
          if (sb.finished[n][k].src.lens_en) lensed++;
          // The bank model checks the field rules with F of the scales; the lens rules here.
          broken = kv_rand_pkg::lens_error(sb.finished[n][k].cfg, sb.finished[n][k].src, 1);
          kv_report::check(broken == "",
                           $sformatf("stream %0d frame %0d ran with a table that breaks the lens rules:%s", n,
                                     sb.finished[n][k].record.frame_id, broken));
        end
    kv_report::note($sformatf("%0d of %0d table switches committed (%0d found no bank ready); %0d of %0d checked frames with a table enabled",
                              rand_lens_switches, switches, rand_lens_busy, lensed, frames));
    kv_report::check(rand_lens_switches >= 2, $sformatf("only %0d table switches committed", rand_lens_switches));
  endtask

  task automatic lens_tests(string name, output bit found);
    found = 1;
    case (name)
      "lens_barrel": test_lens_radial(LENS_MAIN_BARREL, LENS_WIDE_BARREL);
      "lens_pincushion": test_lens_radial(LENS_MAIN_PINCUSHION, LENS_WIDE_PINCUSHION);
      "lens_switch_every_frame": test_lens_switch_every_frame();
      "lens_shadow_write": test_lens_shadow_write();
      "lens_outside": test_lens_outside();
      "lens_illegal": test_lens_illegal();
      "lens_corner_masks": test_lens_corner_masks();
      "lens_fast_pan": test_lens_fast_pan();
      "product_lens_example": test_product_lens_example();
      "rand_lens_0": test_rand_lens();
      default: found = 0;
    endcase
  endtask
