  // RANDOM REGRESSION STATE
  localparam bit [39:0] SRC0_ALT_BASE = 40'h00_1800_0000;

  kv_rand_pkg::kv_bank_model    rand_banks;
  kv_rand_pkg::kv_port_check    rand_ports;
  kv_rand_pkg::kv_cg_rand_event rand_events = new();
  kv_rand_pkg::kv_rand_env      rand_env;
  kv_stream_config              rand_cfg[4];
  kv_frame_set                  rand_images[2];
  int                           rand_source_of[4];
  bit [7:0]                     rand_masks[4];
  int                           rand_config_drops[4];
  int                           rand_last_error[4];
  int                           rand_overrun_drops[4];
  int                           rand_events_base[4];
  longint                       rand_period[2];
  kv_frame_state                rand_may_overrun[$];
  kv_frame_state                rand_drops_seen[$];
  bit                           rand_illegal_stream[4];
  int                           rand_min_done[4];  // least frames done, -1 for the common floor
  longint                       rand_blocked_from[4];  // illegal commit to the commit that lifts it
  longint                       rand_blocked_to[4];
  kv_frame_set                  rand_nv12_set;
  int                           rand_line_min[2] = '{256, 256};
  int                           rand_line_max[2] = '{320, 320};
  int                           rand_vblank_min[2] = '{1000, 1000};
  int                           rand_vblank_max[2] = '{4000, 4000};
  bit                           rand_source0_sof = 0;
  int                           rand_zero_margin[4] = '{-1, -1, -1, -1};
  int                           rand_scale_x_min[4] = '{16384, 16384, 16384, 16384};
  int                           rand_scale_x_max[4] = '{131072, 131072, 131072, 131072};
  int                           rand_scale_y_min[4] = '{16384, 16384, 16384, 16384};
  int                           rand_scale_y_max[4] = '{131072, 131072, 131072, 131072};
  int                           rand_rd_timeout[4] = '{-1, -1, -1, -1};
  int                           rand_quota_max[4] = '{128, 128, 128, 128};
  bit                           rand_flat_table = 0;
  bit [3:0]                     rand_hold_ids = 4'h0;
  bit                           rand_hold_to_vblank = 0;
  bit                           rand_hold_to_sof = 0;

  task automatic rand_attach();
    rand_banks = new(sb);
    sb.frame_rule = rand_banks;
    rand_ports = new(axi, sb, mem);
    foreach (rand_config_drops[n]) begin
      rand_config_drops[n] = 0;
      rand_last_error[n] = 0;
      rand_overrun_drops[n] = 0;
      rand_illegal_stream[n] = 0;
      rand_min_done[n] = -1;
    end
    fork
      rand_ports.run();
      rand_watch_drops();
    join_none
  endtask

  function automatic bit rand_listed(kv_frame_state list[$], kv_frame_state frame);
    foreach (list[k]) if (list[k] == frame) return 1;
    return 0;
  endfunction

  // An SOF into the buffer that a running frame reads allows that frame, and only that frame,
  // to drop with ERR_OVERRUN.
  task automatic rand_watch_drops();
    int seen[2];
    seen[0] = producer[0].frames.size();
    seen[1] = producer[1].frames.size();
    forever begin
      @(posedge clk);
      for (int s = 0; s < 2; s++) begin
        if (producer[s].frames.size() < seen[s]) seen[s] = 0;
        while (seen[s] < producer[s].frames.size()) begin
          kv_src_frame started;
          started = producer[s].frames[seen[s]];
          seen[s]++;
          for (int n = 0; n < 4; n++)
            if (sb.current[n] != null && sb.current[n].cfg != null && sb.current[n].cfg.source == s &&
                !sb.current[n].checked && !sb.current[n].dropped &&
                int'(sb.current[n].record.src_buf) == started.buffer)
              rand_may_overrun.push_back(sb.current[n]);
        end
      end
      for (int n = 0; n < 4; n++)
        if (sb.current[n] != null && sb.current[n].dropped && !rand_listed(rand_drops_seen, sb.current[n])) begin
          rand_drops_seen.push_back(sb.current[n]);
          kv_report::check(rand_listed(rand_may_overrun, sb.current[n]),
                           $sformatf("stream %0d dropped frame %0d in cycle %0d with no overrun of its buffer and no fault injected",
                                     n, sb.current[n].record.frame_id, cycle));
          rand_overrun_drops[n]++;
          rand_last_error[n] = int'(ERR_OVERRUN);
          rand_events.sample(kv_rand_pkg::EV_OVERRUN_DROP);
        end
    end
  endtask

  // Hold back the read data of the IDs in rand_hold_ids, all but a burst already on the bus.
  task automatic rand_hold_reads();
    forever begin
      @(negedge clk);
      for (int id = 0; id < 4; id++)
        if (rand_hold_ids[id])
          for (int k = 0; k < mem.rq[id].size(); k++)
            if (!(k == 0 && mem.r_busy && mem.r_id == id)) mem.rq[id][k].due = longint'(mem.cycle) + 300;
    end
  endtask

  // SET-UP
  // Source frames, producer timing and the IMU. A source on an NV12 recipe can later switch to
  // the P010 frames held at its alternative base.
  task automatic rand_sources(string recipe[2], int line_time[2]);
    for (int s = 0; s < 2; s++) begin
      kv_frame_set set;
      set = load_frames(recipe[s]);
      rand_images[s] = set;
      src_cfg[s] = source_from(set, s == 0 ? SRC0_BASE : SRC1_BASE);
      src_cfg[s].line_time = line_time[s];
      src_cfg[s].fx = 32'($urandom_range(350, 700)) << 16;
      src_cfg[s].fy = src_cfg[s].fx;
      sb.frames[s] = set;
      sb.src_cfg[s] = src_cfg[s];
      preload(set, src_cfg[s]);
      producer[s].line_time = line_time[s];
      producer[s].height = src_cfg[s].height;
      producer[s].ring_count = src_cfg[s].ring_count;
      producer[s].exposure = src_cfg[s].exposure;
      producer[s].vblank = $urandom_range(rand_vblank_min[s], rand_vblank_max[s]);
      rand_period[s] = longint'(src_cfg[s].height) * line_time[s] + producer[s].vblank;
    end
    imu_cfg = new();
    imu_cfg.bias = '{$urandom_range(0, 600) - 300, $urandom_range(0, 600) - 300, $urandom_range(0, 600) - 300};
    imu_gen.bias_raw = imu_cfg.bias;
    sb.set_imu(imu_cfg);
    wait_until_ready();
    regs.program_imu(imu_cfg);
    imu_gen.start(TIMEBASE_START + 200);
  endtask

  function automatic string rand_recipe(int format);
    if (format == 1) return "src_p010_testsrc2";
    return ($urandom_range(0, 1) == 0) ? "src_nv12_testsrc2" : "src_nv12_mandelbrot";
  endfunction

  // Two ways for each stream, drawn at random from the eight.
  task automatic rand_ways();
    int order[8];
    foreach (order[k]) order[k] = k;
    for (int k = 7; k > 0; k--) begin
      int j, t;
      j = $urandom_range(0, k);
      t = order[k];
      order[k] = order[j];
      order[j] = t;
    end
    for (int n = 0; n < 4; n++) rand_masks[n] = 8'((1 << order[2 * n]) | (1 << order[2 * n + 1]));
  endtask

  // A legal random bank for stream n on source settings src.
  function automatic kv_stream_config rand_bank(int n, kv_src_config src, int keep_preview,
                                                int keep_ext, int keep_trig_rows);
    kv_rand_pkg::kv_rand_stream draw;
    kv_stream_config cfg;
    string rule;
    draw = new();
    draw.src_width = src.width;
    draw.src_height = src.height;
    draw.p010 = src.p010;
    draw.line_time = src.line_time;
    draw.ways = kv_rand_pkg::popcount8(rand_masks[n]);
    draw.src_lo = src.base;
    draw.src_hi = src.base + 40'(src.buf_stride) * src.ring_count;
    draw.out_region = OUT_BASE + OUT_SPAN * n;
    draw.keep_preview = keep_preview;
    draw.keep_ext = keep_ext;
    draw.keep_trig_rows = keep_trig_rows;
    draw.zero_margin = rand_zero_margin[n];
    draw.scale_x_min = rand_scale_x_min[n];
    draw.scale_x_max = rand_scale_x_max[n];
    draw.scale_y_min = rand_scale_y_min[n];
    draw.scale_y_max = rand_scale_y_max[n];
    draw.keep_rd_timeout = rand_rd_timeout[n];
    draw.quota_max = rand_quota_max[n];
    // The read data of source 0 streams held for a frame must not time out, and their
    // quotas leave MSHRs to the streams of source 1.
    if (rand_hold_to_sof && rand_source_of[n] == 0) begin
      draw.keep_rd_timeout = 0;
      draw.quota_max = 48;
    end
    if (!draw.randomize()) begin
      kv_report::error($sformatf("stream %0d settings could not be randomized", n));
      return null;
    end
    cfg = draw.to_config(rand_source_of[n], rand_masks[n]);
    if (rand_flat_table) foreach (cfg.smooth_coef[k]) cfg.smooth_coef[k] = 16'hFFFF;
    rule = kv_rand_pkg::config_error(cfg, src);
    kv_report::check(rule == "", $sformatf("random bank of stream %0d breaks the %s rule", n, rule));
    kv_report::note($sformatf("stream %0d bank: source %0d %s %s %s %s eis %0d rs %0d lock %0d, %0dx%0d, scale %0d %0d, crop %0d %0d, margin %0d %0d, ways %02h, quota %0d reserve %0d, weight %0d bucket %0d/%0d, lead %0d, trig_rows %0d, dst_count %0d",
                              n, cfg.source, src.p010 ? "P010" : "NV12", cfg.bicubic ? "bicubic" : "bilinear",
                              cfg.preview ? "PREVIEW" : "BULK", cfg.ext_trigger ? "trigger" : "SOF",
                              cfg.eis_en, cfg.rs_en, cfg.horizon_lock, cfg.out_w, cfg.out_h,
                              cfg.scale_x, cfg.scale_y, cfg.crop_x, cfg.crop_y, cfg.margin_x,
                              cfg.margin_y, cfg.way_mask, cfg.mshr_quota, cfg.mshr_reserve,
                              cfg.weight, cfg.bucket_depth, cfg.bucket_period, cfg.lead,
                              cfg.trig_rows, cfg.dst_count));
    return cfg;
  endfunction

  // One COMMIT write of the given streams, recorded with the cycle of its access phase.
  task automatic rand_commit(bit [3:0] streams);
    regs.commit(streams);
    rand_banks.commit(streams, rand_cfg, src_cfg, rand_images, longint'(cycle) + 1);
  endtask

  // Program and commit new banks of the given streams. The output pattern is only laid down
  // before the streams first run, because a new bank's buffers can cover those of a frame
  // still being written.
  task automatic rand_program(bit [3:0] streams, bit fill = 0);
    for (int s = 0; s < 2; s++) regs.program_source(s, src_cfg[s]);
    for (int n = 0; n < 4; n++)
      if (streams[n]) begin
        stream_cfg[n] = rand_cfg[n];
        if (fill)
          mem.fill_pattern(rand_cfg[n].dst_base, longint'(rand_cfg[n].dst_stride) * rand_cfg[n].dst_count);
        regs.program_stream(n, rand_cfg[n]);
      end
    rand_commit(streams);
  endtask

  // Sources, streams and environment of one random run; two streams on each source.
  task automatic rand_bring_up(int formats[2], bit start_now);
    string recipe[2];
    int line_time[2];
    int order[4];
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
                                n == first_preview ? 1 : n == first_bulk ? 0 : -1,
                                (rand_source0_sof && rand_source_of[n] == 0) ? 0 : -1, -1);
    end
    rand_program(4'hF, 1);
    if (start_now) rand_start();
  endtask

  task automatic rand_start();
    for (int s = 0; s < 2; s++) producer[s].start($urandom_range(1000, 12000));
    for (int n = 0; n < 4; n++) begin
      rand_events_base[n] = triggers.pulses[n].size();
      if (rand_cfg[n].ext_trigger)
        triggers.start(n, int'(rand_period[rand_source_of[n]]), $urandom_range(500, int'(rand_period[rand_source_of[n]])));
    end
  endtask

  // WAITS
  function automatic bit rand_all_running();
    for (int n = 0; n < 4; n++)
      if (sb.current[n] == null || sb.current[n].checked || sb.current[n].dropped) return 0;
    return 1;
  endfunction

  // All four streams in a frame at once, or failing that, each past its first frame.
  task automatic rand_wait_running();
    while (!rand_all_running()) begin
      bit past_first;
      past_first = 1;
      for (int n = 0; n < 4; n++) if (sb.frames_begun[n] < 2) past_first = 0;
      if (past_first) break;
      @(posedge clk);
    end
  endtask

  function automatic int rand_done_since(int n, longint since);
    int count = 0;
    for (int k = 0; k < sb.finished[n].size(); k++)
      if (sb.finished[n][k].checked && sb.finished[n][k].start_cycle > since) count++;
    return count;
  endfunction

  // Stop the producers at the end of their frames and the triggers, then wait until every
  // stream is idle.
  task automatic rand_wind_down();
    int state[4];
    bit idle;
    triggers.stop_all();
    producer[0].stop_at_end = 1;
    producer[1].stop_at_end = 1;
    while (producer[0].enabled || producer[1].enabled) @(posedge clk);
    idle = 0;
    while (!idle) begin
      repeat (4000) @(posedge clk);
      idle = 1;
      for (int n = 0; n < 4; n++) begin
        bit [31:0] value;
        regs.apb.read(12'(STM_STATUS_BASE + STATUS_SPAN * n + ST_STATUS), value);
        state[n] = value[1:0];
        if (state[n] != int'(STATE_IDLE)) idle = 0;
      end
    end
    kv_report::check(mem.outstanding_reads() == 0, "no read outstanding once every stream is idle");
  endtask

  // STATUS AGAINST THE MODEL
  // Every frame begun is done or dropped with a cause the model allowed, and every event
  // of a stream without a configuration error began a frame or was skipped.
  task automatic rand_check_status(int min_frames);
    for (int n = 0; n < 4; n++) begin
      int state, error, done, drops, skipped, clamped;
      int events, dropped_frames, with_record, floor;
      regs.status(n, state, error, done, drops, skipped, clamped);
      if (rand_cfg[n].ext_trigger) events = triggers.pulses[n].size() - rand_events_base[n];
      else events = producer[rand_source_of[n]].frames.size();

      // The common floor counts only the events that find a record, and a stream that got
      // fewer of them than min_frames must finish them all.
      with_record = events - rand_triggers_without_record(n);
      floor = rand_min_done[n] >= 0 ? rand_min_done[n] : with_record < min_frames ? with_record : min_frames;
      dropped_frames = 0;
      for (int k = 0; k < sb.finished[n].size(); k++) if (sb.finished[n][k].dropped && !sb.finished[n][k].checked) dropped_frames++;
      if (sb.current[n] != null && sb.current[n].dropped && !sb.current[n].checked) dropped_frames++;
      kv_report::check(dropped_frames == rand_overrun_drops[n],
                       $sformatf("stream %0d: %0d frames dropped, %0d with a cause the model allowed", n,
                                 dropped_frames, rand_overrun_drops[n]));
      kv_report::check(done == sb.frames_checked[n],
                       $sformatf("stream %0d frames done %0d, model %0d", n, done, sb.frames_checked[n]));
      kv_report::check(sb.frames_begun[n] == sb.frames_checked[n] + dropped_frames,
                       $sformatf("stream %0d began %0d frames, %0d checked and %0d dropped", n,
                                 sb.frames_begun[n], sb.frames_checked[n], dropped_frames));
      kv_report::check(drops == rand_config_drops[n] + rand_overrun_drops[n],
                       $sformatf("stream %0d frames dropped %0d, model %0d", n, drops,
                                 rand_config_drops[n] + rand_overrun_drops[n]));
      kv_report::check(error == rand_last_error[n],
                       $sformatf("stream %0d last error %0d, model %0d", n, error, rand_last_error[n]));
      kv_report::check(done >= floor,
                       $sformatf("stream %0d finished %0d frames, fewer than %0d (%0d of %0d events found a record)",
                                 n, done, floor, with_record, events));
      kv_report::check(sb.frames_begun[n] <= with_record,
                       $sformatf("stream %0d began %0d frames, more than the %0d events that found a record", n,
                                 sb.frames_begun[n], with_record));
      kv_report::check(clamped == sb.clamp_count[n],
                       $sformatf("stream %0d clamp count %0d, clamped results seen %0d", n, clamped,
                                 sb.clamp_count[n]));
      if (!rand_illegal_stream[n]) begin
        kv_report::check(events == sb.frames_begun[n] + skipped,
                         $sformatf("stream %0d: %0d events, %0d frames begun and %0d skipped", n,
                                   events, sb.frames_begun[n], skipped));
      end else begin
        // One event takes the illegal bank and is dropped with ERR_CONFIG. The stream then
        // ignores its events until the next commit of it is pending, so every other event
        // that neither began a frame nor was skipped lies between the two commits. The
        // refused event can be one queued before the illegal commit, so the bound keeps it.
        int ignored, window;
        ignored = events - sb.frames_begun[n] - skipped - 1;
        window = rand_events_between(n, rand_blocked_from[n], rand_blocked_to[n] + 4);
        kv_report::check(ignored >= 0 && ignored <= window,
                         $sformatf("stream %0d: %0d events, %0d frames begun, %0d skipped, one refused, so %0d ignored; %0d events between the illegal commit and the next",
                                   n, events, sb.frames_begun[n], skipped, ignored, window));
      end
      if (skipped > 0) rand_events.sample(kv_rand_pkg::EV_SKIPPED);
      kv_report::note($sformatf("stream %0d: %0d events (%0d with a record), %0d done, %0d dropped (last error %0d), %0d skipped, %0d clamped",
                                n, events, with_record, done, drops, error, skipped, clamped));
    end
    for (int n = 0; n < 4; n++) if (rand_ports.at_quota[n] > 0) rand_events.sample(kv_rand_pkg::EV_AT_QUOTA);
    if (rand_banks.old_bank_frames > 0) rand_events.sample(kv_rand_pkg::EV_OLD_RECORD_KEEPS_BANK);
    kv_report::note($sformatf("frames that kept the active bank under a newer pending one: %0d",
                              rand_banks.old_bank_frames));
    kv_report::note({"AXI port: ", rand_ports.describe()});
    kv_report::note($sformatf("status checked in cycle %0d", cycle));
  endtask

  // Triggers of stream n that find no record of its source, so the specification skips them:
  // those before the source's first SOF, and those before its second SOF while fewer than
  // trig_rows rows of the frame being written are released. The trigger and the SOF are
  // compared at the port, because the scheduler sees both two cycles late. An SOF of the
  // trigger's cycle already counts, with no rows released.
  function automatic int rand_triggers_without_record(int n);
    int count = 0;
    int s;
    if (!rand_cfg[n].ext_trigger) return 0;
    s = rand_cfg[n].source;
    for (int k = rand_events_base[n]; k < triggers.pulses[n].size(); k++) begin
      longint at;
      int sofs, rows;
      kv_src_frame writing;
      at = triggers.pulses[n][k];
      sofs = 0;
      writing = null;
      foreach (producer[s].frames[f])
        if (producer[s].frames[f].sof_cycle <= at) begin
          writing = producer[s].frames[f];
          if (!writing.lost) sofs++;
        end
      rows = 0;
      if (writing != null)
        foreach (writing.release_cycle[r])
          if (writing.release_cycle[r] != 0 && writing.release_cycle[r] <= at) rows++;
      if (sofs == 0 || (sofs == 1 && rows < int'(rand_cfg[n].trig_rows))) count++;
    end
    return count;
  endfunction

  // Events of stream n at the port from cycle first to cycle last.
  function automatic int rand_events_between(int n, longint first, longint last);
    int count = 0;
    if (rand_cfg[n].ext_trigger) begin
      for (int k = rand_events_base[n]; k < triggers.pulses[n].size(); k++)
        if (triggers.pulses[n][k] >= first && triggers.pulses[n][k] <= last) count++;
    end else begin
      foreach (producer[rand_source_of[n]].frames[k])
        if (producer[rand_source_of[n]].frames[k].sof_cycle >= first &&
            producer[rand_source_of[n]].frames[k].sof_cycle <= last)
          count++;
    end
    return count;
  endfunction

  // TESTS
  // Four streams with one reconfiguration of some of them while the others run, and with
  // illegal set an illegal bank before it.
  task automatic rand_mix(bit illegal);
    int formats[2];
    bit [3:0] subset;
    longint commit_cycle;
    int members[$];
    bit [7:0] pairs[$];
    formats[0] = $urandom_range(0, 1);
    formats[1] = ($urandom_range(0, 2) == 0) ? formats[0] : 1 - formats[0];
    rand_bring_up(formats, 1);
    rand_wait_running();
    repeat ($urandom_range(0, 40000)) @(posedge clk);

    if (illegal) begin
      int victim, kind, state, error, done, drops, skipped, clamped;
      kv_stream_config bad;
      string rule;
      victim = $urandom_range(0, 3);
      kind = $urandom_range(0, 18);
      bad = rand_bank(victim, src_cfg[rand_source_of[victim]], int'(rand_cfg[victim].preview),
                      int'(rand_cfg[victim].ext_trigger), rand_cfg[victim].trig_rows);
      rule = kv_rand_pkg::break_rule(bad, src_cfg[rand_source_of[victim]], kind);
      kv_report::check(rule != "", $sformatf("illegal bank of kind %0d breaks no rule", kind));
      kv_report::note($sformatf("stream %0d: illegal bank breaking the %s rule committed in cycle %0d",
                                victim, rule, cycle));
      rand_illegal_stream[victim] = 1;
      regs.program_stream(victim, bad);
      rand_blocked_from[victim] = longint'(cycle);
      regs.commit(4'(1 << victim));
      begin
        kv_stream_config saved;
        saved = rand_cfg[victim];
        rand_cfg[victim] = bad;
        rand_banks.commit(4'(1 << victim), rand_cfg, src_cfg, rand_images, longint'(cycle) + 1);
        rand_cfg[victim] = saved;
      end
      drops = 0;
      while (drops == 0) begin
        repeat (3000) @(posedge clk);
        regs.status(victim, state, error, done, drops, skipped, clamped);
      end
      kv_report::check(error == int'(ERR_CONFIG) && drops == 1,
                       $sformatf("stream %0d after the illegal bank: %0d dropped, last error %0d",
                                 victim, drops, error));
      rand_config_drops[victim]++;
      rand_last_error[victim] = int'(ERR_CONFIG);
      rand_events.sample(kv_rand_pkg::EV_CONFIG_DROP);
      repeat ($urandom_range(0, 20000)) @(posedge clk);
      rand_cfg[victim] = rand_bank(victim, src_cfg[rand_source_of[victim]], -1,
                                   int'(rand_cfg[victim].ext_trigger), rand_cfg[victim].trig_rows);
      rand_program(4'(1 << victim));
      rand_blocked_to[victim] = longint'(cycle);
      // How many frames the victim finishes before its bank is refused depends on where the
      // commit falls in its frames. Counted are those done now and those waited for below.
      rand_min_done[victim] = sb.frames_checked[victim];
    end

    // New banks for one to three streams; they trade their way pairs among themselves.
    subset = 4'($urandom_range(1, 14));
    for (int n = 0; n < 4; n++)
      if (subset[n]) begin
        members.push_back(n);
        pairs.push_back(rand_masks[n]);
      end
    pairs.shuffle();
    foreach (members[k]) rand_masks[members[k]] = pairs[k];
    foreach (members[k])
      rand_cfg[members[k]] = rand_bank(members[k], src_cfg[rand_source_of[members[k]]], -1,
                                       int'(rand_cfg[members[k]].ext_trigger),
                                       rand_cfg[members[k]].trig_rows);
    if (rand_all_running()) rand_events.sample(kv_rand_pkg::EV_COMMIT_FOUR_RUNNING);
    commit_cycle = longint'(cycle);
    kv_report::note($sformatf("cycle %0d: new banks for streams %b", cycle, subset));
    rand_program(subset);
    for (int n = 0; n < 4; n++)
      if (rand_min_done[n] >= 0) rand_min_done[n] += subset[n] ? 2 : 1;

    // Two frames with the new bank on every stream that took one, and two more elsewhere.
    begin
      int earlier[4];
      foreach (earlier[n]) earlier[n] = sb.frames_checked[n];
      for (int n = 0; n < 4; n++)
        if (subset[n]) while (rand_done_since(n, commit_cycle) < 2) @(posedge clk);
        else while (sb.frames_checked[n] < earlier[n] + 1) @(posedge clk);
    end
    rand_wind_down();
    rand_check_status(3);
  endtask

  // Source 0 changes format under both of its streams, once to P010 and once back to NV12,
  // with each commit at a chosen phase of the source 0 frame.
  task automatic rand_switch_commit(string phase, bit to_p010);
    bit [3:0] streams;
    kv_frame_set set;
    kv_src_config next;
    longint sof_cycle;
    int index;
    set = to_p010 ? load_frames("src_p010_testsrc2") : rand_nv12_set;
    next = source_from(set, to_p010 ? SRC0_ALT_BASE : SRC0_BASE);
    next.line_time = src_cfg[0].line_time;
    next.fx = src_cfg[0].fx;
    next.fy = src_cfg[0].fy;
    if (to_p010) preload(set, next);
    src_cfg[0] = next;
    rand_images[0] = set;
    streams = 0;
    for (int n = 0; n < 4; n++)
      if (rand_source_of[n] == 0) begin
        streams[n] = 1;
        rand_cfg[n] = rand_bank(n, next, -1, int'(rand_cfg[n].ext_trigger), rand_cfg[n].trig_rows);
        stream_cfg[n] = rand_cfg[n];
        regs.program_stream(n, rand_cfg[n]);
      end
    regs.program_source(0, next);

    // Place the commit.
    index = producer[0].frames.size();
    if (phase == "sof" || phase == "sof_plus_1" || phase == "sof_plus_2") begin
      bit [31:0] unused;
      bit err;
      int lag;
      lag = (phase == "sof") ? 0 : (phase == "sof_plus_1") ? 1 : 2;
      // With rand_hold_to_sof the read data of both streams is held from their begin at the
      // next SOF, so both are still in that frame at the SOF of the commit.
      if (rand_hold_to_sof) begin
        int begun[4];
        while (producer[0].frames.size() == index) @(posedge clk);
        foreach (begun[n]) begun[n] = sb.frames_begun[n];
        while ((rand_hold_ids & streams) != streams) begin
          @(posedge clk);
          for (int n = 0; n < 4; n++)
            if (streams[n] && sb.frames_begun[n] > begun[n]) rand_hold_ids[n] = 1'b1;
        end
      end
      while (producer[0].writing) @(posedge clk);
      sof_cycle = producer[0].next_event;
      while (longint'(cycle) < sof_cycle - 2 + lag) @(posedge clk);
      regs.apb.access(1'b1, REG_COMMIT, {28'h0, streams}, 4'hF, unused, err, 1'b1);
      kv_report::check(err == 1'b0 && longint'(cycle) == sof_cycle + lag,
                       $sformatf("commit access phase in cycle %0d, SOF seen in cycle %0d", cycle,
                                 sof_cycle));
      rand_banks.commit(streams, rand_cfg, src_cfg, rand_images, longint'(cycle) + 1);
    end else begin
      real fraction;
      fraction = (phase == "early") ? 0.1 : (phase == "middle") ? 0.5 : 0.9;
      while (producer[0].frames.size() == index) @(posedge clk);
      // With rand_hold_to_vblank the read data of both streams is held from the SOF, so both
      // are still in a frame when the blank begins.
      if (phase == "vblank" && rand_hold_to_vblank) rand_hold_ids = streams;
      if (phase == "vblank") while (producer[0].writing) @(posedge clk);
      else repeat (int'(fraction * src_cfg[0].height * src_cfg[0].line_time)) @(posedge clk);
      rand_commit(streams);
    end
    begin
      int running;
      running = 0;
      for (int n = 0; n < 4; n++)
        if (streams[n] && sb.current[n] != null && !sb.current[n].checked && !sb.current[n].dropped)
          running++;
      kv_report::note($sformatf("cycle %0d: source 0 to %s at phase %s with %0d of its streams running",
                                cycle, to_p010 ? "P010" : "NV12", phase, running));
      if (running == 2)
        rand_events.sample(phase == "early" ? kv_rand_pkg::EV_SWITCH_EARLY :
                           phase == "middle" ? kv_rand_pkg::EV_SWITCH_MIDDLE :
                           phase == "late" ? kv_rand_pkg::EV_SWITCH_LATE :
                           phase == "vblank" ? kv_rand_pkg::EV_SWITCH_VBLANK : kv_rand_pkg::EV_SWITCH_SOF);
      if (phase == "vblank" && rand_hold_to_vblank) begin
        kv_report::check(running == 2, $sformatf("%0d of the source 0 streams in a frame at the vertical blank",
                                                 running));
        rand_hold_ids = 4'h0;
      end
      if (phase.substr(0, 2) == "sof" && rand_hold_to_sof) begin
        kv_report::check(running == 2, $sformatf("%0d of the source 0 streams in a frame at the SOF",
                                                 running));
        rand_hold_ids = 4'h0;
      end
    end
  endtask

  task automatic rand_switch(string first_phase, string second_phase);
    int formats[2];
    longint since;
    formats[0] = 0;
    formats[1] = $urandom_range(0, 1);
    // Source 0 streams follow the producer from its SOF, and a short vertical blank keeps
    // their last bands in execute across the next SOF.
    rand_source0_sof = 1;
    rand_vblank_min[0] = 100;
    rand_vblank_max[0] = 400;
    rand_bring_up(formats, 0);
    rand_nv12_set = rand_images[0];
    // Stalls of source 0 would move its SOF under a commit placed on it.
    producer[0].stall_from = -1;
    producer[0].stall_until = -1;
    rand_start();
    for (int k = 0; k < 2; k++) begin
      for (int n = 0; n < 4; n++)
        if (rand_source_of[n] == 0) while (sb.frames_checked[n] < 1 + 2 * k) @(posedge clk);
      since = longint'(cycle);
      rand_switch_commit(k == 0 ? first_phase : second_phase, k == 0);
      for (int n = 0; n < 4; n++)
        if (rand_source_of[n] == 0) while (rand_done_since(n, since) < 2) @(posedge clk);
    end
    rand_wind_down();
    rand_check_status(3);
  endtask

  // Reset with all four streams moving data, an APB access in the first cycle allowed, then
  // a clean frame on every stream.
  task automatic rand_reset_in_traffic();
    int formats[2];
    bit [31:0] value;
    bit err;
    longint setup_cycle;
    formats[0] = $urandom_range(0, 1);
    formats[1] = 1 - formats[0];
    rand_bring_up(formats, 1);
    rand_wait_running();
    while (mem.outstanding_reads() < 8 || mem.awq.size() + mem.wq.size() == 0) @(posedge clk);
    repeat ($urandom_range(0, 30)) @(posedge clk);
    kv_report::note($sformatf("cycle %0d: reset with %0d reads outstanding and write data queued",
                              cycle, mem.outstanding_reads()));
    rand_events.sample(kv_rand_pkg::EV_RESET_IN_TRAFFIC);
    rst_n <= 1'b0;
    mem.reset(1);
    repeat (5) @(posedge clk);
    // The IMU registers hold their reset values until they are written again, so the gyro
    // stays off until then, as firmware would keep it.
    imu_gen.enabled = 0;
    producer[0].reset();
    producer[1].reset();
    triggers.stop_all();
    sb.reset();
    imu_gen.reset();
    sb.imu_fed = 0;
    rand_banks.reset();
    rand_may_overrun.delete();
    rand_drops_seen.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    mem.reset(0);
    @(posedge clk);
    setup_cycle = longint'(cycle);
    regs.apb.access(1'b0, REG_ID, 0, 4'h0, value, err, 1'b1);
    kv_report::check(longint'(cycle) == setup_cycle + 3,
                     $sformatf("first access after reset took %0d cycles", cycle - setup_cycle));
    kv_report::check(value == ID_VALUE && err == 1'b0,
                     $sformatf("first access after reset read 0x%08h", value));
    kv_report::check(!quiet_fault, "ports quiet in reset and until the units leave it");
    for (int n = 0; n < 4; n++) begin
      int state, error, done, drops, skipped, clamped;
      regs.status(n, state, error, done, drops, skipped, clamped);
      kv_report::check(state == 0 && error == 0 && done == 0 && drops == 0 && skipped == 0,
                       $sformatf("stream %0d status after reset: state %0d error %0d done %0d dropped %0d skipped %0d",
                                 n, state, error, done, drops, skipped));
    end
    regs.apb.read(REG_COMMIT, value);
    kv_report::check(value == 0, $sformatf("COMMIT reads 0x%08h after reset", value));

    // A clean frame on every stream.
    sb.new_phase();
    foreach (rand_overrun_drops[n]) begin
      rand_overrun_drops[n] = 0;
      rand_last_error[n] = 0;
    end
    foreach (sb.clamp_count[n]) sb.clamp_count[n] = 0;
    regs.program_imu(imu_cfg);
    imu_gen.start(longint'(timebase) + 200);
    rand_program(4'hF, 1);
    rand_start();
    for (int n = 0; n < 4; n++) while (sb.frames_checked[n] < 1) @(posedge clk);
    rand_wind_down();
    rand_check_status(1);
  endtask

  // Four streams from a random two-state start of the engine.
  task automatic rand_random_init();
    int formats[2];
    formats[0] = $urandom_range(0, 1);
    formats[1] = $urandom_range(0, 1);
    rand_events.sample(kv_rand_pkg::EV_RANDOM_INIT_FOUR);
    rand_bring_up(formats, 1);
    for (int n = 0; n < 4; n++) while (sb.frames_checked[n] < 1) @(posedge clk);
    rand_wind_down();
    rand_check_status(1);
  endtask

  // COMMITS AT THE FRAME BEGIN
  // Cycles from the SOF of a stream's record to its o_frame_start.
  function automatic longint rand_begin_delay(int n);
    kv_producer prod;
    prod = producer[rand_source_of[n]];
    foreach (prod.frames[k])
      if (prod.frames[k].buffer == sb.current[n].record.src_buf &&
          64'(prod.frames[k].stamp) == sb.current[n].record.sof_stamp)
        return sb.current[n].start_cycle - prod.frames[k].sof_cycle;
    return -1;
  endfunction

  // Wait in a vertical blank of source 0 until stream n has been idle for 100 cycles with at
  // least 5,000 cycles left before the next SOF. The stream can still be finishing its frame
  // when the next SOF arrives, and a begin then waits for that frame. Returns the SOFs passed.
  task automatic rand_idle_before_sof(int n, output int passed);
    longint idle_from;
    passed = 0;
    forever begin
      while (producer[0].writing) @(posedge clk);
      idle_from = -1;
      while (!producer[0].writing && longint'(cycle) + 5000 < producer[0].next_event) begin
        if (sb.current[n] != null && !sb.current[n].checked && !sb.current[n].dropped) idle_from = -1;
        else if (idle_from < 0) idle_from = longint'(cycle);
        if (idle_from >= 0 && longint'(cycle) - idle_from >= 100) return;
        @(posedge clk);
      end
      passed++;
      while (!producer[0].writing) @(posedge clk);
    end
  endtask

  // A long vertical blank leaves a source 0 stream idle at most SOFs, and a begin at an SOF that
  // finds it idle takes a fixed D cycles. Only such SOFs are measured and aimed at. Each round
  // commits a bank X in the blank, then a bank Y whose access phase lies k = 1, 2 or 3 cycles
  // before the expected o_frame_start. With k of 1 or 2 the begin must
  // not restart and runs with X while Y waits. With k of 3 it restarts, its record predates Y's
  // generation, and the frame runs with the bank before X. The frame after that runs with Y.
  task automatic rand_commit_edge();
    int formats[2];
    int offsets[$];
    int n, begun, passed;
    longint delay[2], sof, at;
    formats[0] = $urandom_range(0, 1);
    formats[1] = $urandom_range(0, 1);
    rand_source0_sof = 1;
    rand_vblank_min[0] = 20000;
    rand_vblank_max[0] = 24000;
    rand_bring_up(formats, 0);
    producer[0].stall_from = -1;
    producer[0].stall_until = -1;
    rand_start();
    n = -1;
    for (int m = 0; m < 4; m++) if (rand_source_of[m] == 0 && (n < 0 || $urandom_range(0, 1) == 1)) n = m;

    // begin delay, twice, each at an SOF that finds the stream idle
    while (sb.frames_begun[n] < 1) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      rand_idle_before_sof(n, passed);
      begun = sb.frames_begun[n];
      sof = producer[0].next_event + 1;
      while (sb.frames_begun[n] == begun) @(posedge clk);
      delay[k] = rand_begin_delay(n);
      kv_report::check(sb.current[n].start_cycle - delay[k] == sof,
                       $sformatf("stream %0d began a frame of another SOF than that of cycle %0d", n, sof));
      if (passed > 0)
        kv_report::note($sformatf("stream %0d still in a frame at %0d SOFs before the one of cycle %0d",
                                  n, passed, sof));
    end
    kv_report::note($sformatf("stream %0d begins %0d and %0d cycles after the SOF", n, delay[0], delay[1]));
    kv_report::check(delay[0] == delay[1] && delay[0] > 3,
                     $sformatf("stream %0d begin delay not repeatable: %0d and %0d cycles", n,
                               delay[0], delay[1]));

    offsets = '{1, 2, 3};
    offsets.shuffle();
    foreach (offsets[r]) begin
      kv_stream_config checked, late;
      int k;
      k = offsets[r];
      rand_idle_before_sof(n, passed);
      rand_cfg[n] = rand_bank(n, src_cfg[0], int'(rand_cfg[n].preview), 0, -1);
      checked = rand_cfg[n];
      stream_cfg[n] = checked;
      regs.program_stream(n, checked);
      rand_commit(4'(1 << n));
      rand_cfg[n] = rand_bank(n, src_cfg[0], int'(rand_cfg[n].preview), 0, -1);
      late = rand_cfg[n];
      stream_cfg[n] = late;
      regs.program_stream(n, late);
      kv_report::check(!producer[0].writing, "second bank programmed before the SOF");
      sof = producer[0].next_event + 1;
      at = sof + delay[1] - k;
      begun = sb.frames_begun[n];
      iso_commit_at(4'(1 << n), at);
      rand_banks.commit(4'(1 << n), rand_cfg, src_cfg, rand_images, at);
      while (sb.frames_begun[n] == begun) @(posedge clk);
      kv_report::note($sformatf("stream %0d: SOF in cycle %0d, second commit in cycle %0d, frame start in cycle %0d (%0d cycles later)",
                                n, sof, at, sb.current[n].start_cycle, sb.current[n].start_cycle - at));
      if (k <= 2)
        kv_report::check(sb.current[n].start_cycle == sof + delay[1],
                         $sformatf("stream %0d began in cycle %0d after a commit %0d cycles before the expected start %0d",
                                   n, sb.current[n].start_cycle, k, sof + delay[1]));
      else
        kv_report::check(sb.current[n].start_cycle > at + 3,
                         $sformatf("stream %0d began in cycle %0d, not restarted by the commit of cycle %0d",
                                   n, sb.current[n].start_cycle, at));
      while (sb.frames_begun[n] == begun + 1) @(posedge clk);
      kv_report::check(sb.current[n].cfg == late,
                       $sformatf("stream %0d: the frame after the late commit does not run its bank", n));
    end
    kv_report::check(rand_banks.late_commit_frames >= 2,
                     $sformatf("%0d begins with a commit two or fewer cycles before them",
                               rand_banks.late_commit_frames));
    rand_wind_down();
    rand_check_status(3);
  endtask

  // WAY MASKS OF EXACTLY F WAYS
  // Four P010 streams, each on a way mask of exactly its footprint bound F: a preview at scale
  // 1.35 (F = 3), a bulk stream at 2.0 across and 1.5 down, the largest footprint that the
  // source holds (F = 3), one at 1.08 (F = 1) and one at 0.25 (F = 1). The eight ways are all
  // in use. With K = F every stream must run with no drop, so no execute miss and no
  // footprint overflow, and every frame must match the model.
  task automatic test_mask_f_ways();
    kv_stream_config cfg[4];
    src_line_time = 160;
    rel_bring_up(load_frames("src_p010_testsrc2"), rel_default_imu());
    cfg[0] = stream_for(0, src_cfg[0], 0, 256, 256, 10);
    cfg[0].preview = 1;
    cfg[0].way_mask = 8'h07;
    cfg[0].mshr_quota = 80;
    cfg[0].mshr_reserve = 32;
    cfg[0].bucket_depth = 8;
    cfg[0].bucket_period = 300;
    cfg[1] = stream_for(1, src_cfg[1], 1, 256, 256, 0);
    cfg[1].scale_x = 131072;
    cfg[1].scale_y = 98304;
    cfg[1].crop_x = 0;
    cfg[1].crop_y = 0;
    cfg[1].margin_x = 0;
    cfg[1].margin_y = 0;
    cfg[1].way_mask = 8'h38;
    cfg[2] = stream_for(2, src_cfg[0], 0, 256, 256, 10);
    cfg[2].set_scale(src_cfg[0], 70779);
    cfg[2].way_mask = 8'h40;
    cfg[3] = stream_for(3, src_cfg[1], 1, 256, 256, 10);
    cfg[3].set_scale(src_cfg[1], 16384);
    cfg[3].way_mask = 8'h80;
    for (int n = 1; n < 4; n++) begin
      cfg[n].mshr_quota = 48;
      cfg[n].mshr_reserve = 16;
      cfg[n].lead = -2000;
    end
    for (int n = 0; n < 4; n++) begin
      int bound;
      string rule;
      bound = kv_rand_pkg::footprint_ways(1'b1, cfg[n].scale_x, cfg[n].scale_y);
      rule = kv_rand_pkg::config_error(cfg[n], src_cfg[cfg[n].source]);
      kv_report::note($sformatf("stream %0d: scale %0d %0d, F = %0d, way mask %02h", n, cfg[n].scale_x,
                                cfg[n].scale_y, bound, cfg[n].way_mask));
      kv_report::check(kv_rand_pkg::popcount8(cfg[n].way_mask) == bound && rule == "",
                       $sformatf("stream %0d: %0d ways for F = %0d, rule broken '%s'", n,
                                 kv_rand_pkg::popcount8(cfg[n].way_mask), bound, rule));
    end
    for (int n = 0; n < 4; n++) start_stream(n, cfg[n]);
    producer[0].start_at(TIMEBASE_START + 6000);
    producer[1].start_at(TIMEBASE_START + 6000);
    for (int n = 0; n < 4; n++) wait_frames(n, 2);
    for (int n = 0; n < 4; n++) expect_status(n, 2, 0, 0);
  endtask

  task automatic random_tests(string name, output bit found);
    found = 1'b1;
    if (name.substr(0, 4) == "rand_") rand_attach();
    case (name)
      "rand_mix_0", "rand_mix_1", "rand_mix_2", "rand_mix_3", "rand_mix_4", "rand_mix_5":
      rand_mix(0);
      "rand_illegal_0", "rand_illegal_1": rand_mix(1);
      "rand_zero_margin": begin
        rand_zero_margin[0] = 0;
        rand_zero_margin[3] = 1;
        rand_mix(0);
      end
      // Hand shake mostly in pitch and a table of ones leave a correction whose yaw and roll
      // parts lie below one LSB of Q2.30, against a zero horizontal margin.
      "rand_zero_margin_tiny": begin
        foreach (rand_zero_margin[n]) rand_zero_margin[n] = 0;
        rand_flat_table = 1;
        imu_gen.shake_amp[1] = imu_gen.shake_amp[1] * 0.001;
        imu_gen.shake_amp[2] = imu_gen.shake_amp[2] * 0.001;
        rand_mix(0);
      end
      // The switch back is placed at an SOF that finds both source 0 streams in a frame, which
      // the streams no longer reach by their own pace.
      "rand_switch_a": begin
        rand_hold_to_sof = 1;
        fork
          rand_hold_reads();
        join_none
        rand_switch("middle", "sof");
      end
      "rand_switch_b": rand_switch("sof", "early");
      "rand_switch_c": rand_switch("late", "sof_plus_1");
      "rand_switch_d": rand_switch("sof_plus_2", "middle");
      "mask_f_ways": test_mask_f_ways();
      "rand_reset_traffic": rand_reset_in_traffic();
      "rand_init_four": rand_random_init();
      "rand_commit_edge": rand_commit_edge();
      default: found = 1'b0;
    endcase
  endtask
