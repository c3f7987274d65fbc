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
    kv_report::check(cfg.footprint_bound(bank) + 1 <= $countones(cfg.way_mask),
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
      kv_report::check(preview.footprint_bound(bank) < 4 && bulk.footprint_bound(bank) < 4,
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

  // Commits the configuration check must refuse: an incomplete table, a table that alone moves
  // the crop at rest outside the source, a table whose stretch makes the way mask too small, one
  // whose stretch takes B past 704 and one with a stretch value over 1,024 pixels.
  // A frame that fails a lens rule alone does not block its stream, so every event of the stream
  // may drop until the next commit; each commit must drop at least one frame and begin none.
  task automatic test_lens_illegal();
    kv_stream_config preview, bulk;
    kv_stream_config quarter;
    kv_lens_table incomplete, shifted, stretched, wide, steep, legal;
    kv_src_config banks[5];
    string what[5] = '{"incomplete table", "crop at rest outside the source", "way mask below F + 1",
                       "B over 704", "stretch over 1,024 pixels"};
    int begun, state, error, done, drops, skipped, clamped;
    real ex, ey;
    src_line_time = 128;
    lens_bring_up(lens_imu());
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
    legal = lens_preset_table(LENS_MAIN_BARREL);
    incomplete = lens_preset_table(LENS_WIDE_BARREL);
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
    banks[0] = lens_bank(1, incomplete);
    banks[1] = lens_bank(1, shifted);
    banks[2] = lens_bank(1, stretched);
    banks[3] = lens_bank(1, wide);
    // Rows 512.5 pixels left and right in turn at the left edge, falling to zero by column 24, and
    // a crop of 64x64 source pixels at scale 0.25 right of it: kxy is 1,025 pixels while kxx' is
    // 1.33, which keeps B near 696 and F at 2.
    steep = new();
    for (int b = 0; b < LENS_ROWS; b++)
      for (int a = 0; a < 24; a++)
        steep.dx[LENS_COLS*b+a] = ((b % 2 == 0) ? 1 : -1) * int'(16400.0 * (1.0 - a / 24.0));
    banks[4] = lens_bank(1, steep);
    // The smallest mask without a table, which the stretched table must make too small.
    bulk.way_mask = 8'hFF << (7 - bulk.footprint_bound(src_cfg[1]));
    kv_report::check(bulk.footprint_bound(lens_bank(1, legal)) == bulk.footprint_bound(src_cfg[1]) &&
                     bulk.lens_crop_inside(lens_bank(1, legal), ex, ey),
                     "the legal table does not fit the bulk mask");
    if (!lens_dry) begin
      kv_report::check(!bulk.lens_crop_inside(banks[1], ex, ey), "the shifted table keeps the crop inside");
      kv_report::check(bulk.lens_crop_inside(banks[2], ex, ey) && bulk.footprint_bytes(banks[2]) <= 704.0 &&
                       bulk.footprint_bound(banks[2]) > bulk.footprint_bound(src_cfg[1]),
                       $sformatf("the stretched table gives F %0d (B %.1f), %0d without it",
                                 bulk.footprint_bound(banks[2]), bulk.footprint_bytes(banks[2]),
                                 bulk.footprint_bound(src_cfg[1])));
      kv_report::check(bulk.lens_crop_inside(banks[3], ex, ey) && bulk.footprint_bytes(banks[3]) > 704.0 &&
                       bulk.footprint_bound(banks[3]) == bulk.footprint_bound(src_cfg[1]),
                       $sformatf("the wide table gives F %0d and B %.1f", bulk.footprint_bound(banks[3]),
                                 bulk.footprint_bytes(banks[3])));
    end
    quarter = stream_for(1, src_cfg[1], 1, 256, 256, 10);
    quarter.set_scale(src_cfg[1], 16384);
    quarter.crop_x = 420 * 256;
    quarter.margin_x = 0;
    quarter.mshr_quota = bulk.mshr_quota;
    quarter.mshr_reserve = bulk.mshr_reserve;
    quarter.lead = bulk.lead;
    quarter.way_mask = bulk.way_mask;
    quarter.place_output(src_cfg[1], bulk.dst_base, bulk.dst_count);
    if (!lens_dry)
      kv_report::check(steep.stretch(1) > 16'h8000 && quarter.lens_crop_inside(banks[4], ex, ey) &&
                       quarter.footprint_bytes(banks[4]) <= 704.0 &&
                       quarter.footprint_bound(banks[4]) + 1 <= $countones(quarter.way_mask),
                       $sformatf("the steep table: kxy 0x%04h, B %.1f, F %0d", steep.stretch(1),
                                 quarter.footprint_bytes(banks[4]), quarter.footprint_bound(banks[4])));
    stream_cfg[1] = bulk;
    lens_rule.stream_bank[1] = bulk;
    regs.program_stream(1, bulk);
    mem.fill_pattern(bulk.dst_base, longint'(bulk.dst_stride) * bulk.dst_count);
    producer[0].start(2000);
    producer[1].start(2000);
    lens_expect_hook(0);
    begun = sb.frames_begun[1];
    for (int kind = 0; kind < 5; kind++) begin
      int dropped_before;
      longint waited;
      // Commit in the middle of a source frame, then give the next SOF time to be refused.
      lens_mid_frame(1, 30);
      if (kind == 4) regs.program_stream(1, quarter);
      dropped_before = int'(sb.dropped_count[1]);
      lens_write(1, banks[kind].lens, (kind == 0) ? kv_geom_pkg::LENS_WORDS - 1 : kv_geom_pkg::LENS_WORDS);
      lens_commit(1, banks[kind], 4'b0010);
      waited = 0;
      while (int'(sb.dropped_count[1]) == dropped_before && waited < 60000) begin
        @(posedge clk);
        waited++;
      end
      kv_report::note($sformatf("%s: dropped after %0d cycles, code %0d", what[kind], waited, sb.last_error[1]));
      kv_report::check(int'(sb.dropped_count[1]) > dropped_before && sb.last_error[1] == int'(ERR_CONFIG),
                       $sformatf("%s: drops %0d to %0d, last error %0d", what[kind], dropped_before,
                                 sb.dropped_count[1], sb.last_error[1]));
      kv_report::check(sb.frames_begun[1] == begun,
                       $sformatf("%s: %0d frames begun with an illegal bank", what[kind],
                                 sb.frames_begun[1] - begun));
    end
    // A legal table afterwards runs.
    lens_mid_frame(1, 30);
    regs.program_stream(1, bulk);
    lens_write(1, legal);
    lens_commit(1, lens_bank(1, legal), 4'b0010);
    wait_frames(1, 1);
    expect_status(0, 2, 0, 0);
    regs.status(1, state, error, done, drops, skipped, clamped);
    kv_report::check(done >= 1 && drops >= 5 && error == int'(ERR_CONFIG),
                     $sformatf("bulk done %0d, dropped %0d, last error %0d", done, drops, error));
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
    ways0 = preview.footprint_bound(bank0) + 1;
    ways1 = bulk.footprint_bound(bank1) + 1;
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
      default: found = 0;
    endcase
  endtask
