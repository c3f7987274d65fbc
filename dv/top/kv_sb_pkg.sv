// Scoreboard: compares the observation points and the output memory with the reference model.
package kv_sb_pkg;

  import kv_pkg::*;
  import kv_bfm_pkg::*;
  import kv_reg_pkg::*;
  import kv_pixel_pkg::*;
  import kv_frame_io_pkg::*;
  import kv_geom_pkg::*;

  localparam int QUERY_LATENCY = 56;  // Q_LAT of Orientation, Queries
  localparam real ORIENT_LIMIT_DEG = 0.01;
  localparam real SMOOTH_LIMIT = 1.0 / 16777216.0;  // 2^-24
  localparam longint VERTEX_LIMIT = 16;  // 1/16 pixel in 1/256 units

  // Rounding bias check. The filter sum has 16 fraction bits and is exact, so a sample can
  // legitimately differ from the model only where that sum lies within NEAR_BOUNDARY units
  // (2^-8 LSB) of a half-LSB rounding boundary.
  localparam int ROUND_HALF = 32768;
  localparam int NEAR_BOUNDARY = 256;
  localparam int NUM_PLANES = 3;
  localparam string PLANE_NAME[NUM_PLANES] = '{"luma", "cb", "cr"};

  // PENDING QUERY
  class kv_query;
    orient_req_t req;
    longint      cycle;
    int          newest;  // last history entry visible at acceptance
    bit          resolved;
  endclass

  // ANSWER SEEN ON THE MESH PORT
  class kv_answer;
    orient_req_t req;
    quat_r       q;
    int          newest;  // history view at acceptance
  endclass

  // ONE STREAM FRAME
  class kv_frame_state;
    int             stream;
    frame_t         record;
    longint         start_cycle;
    kv_stream_config cfg;
    kv_src_config   src;
    kv_mesh_grid    grid;
    bit             fo_seen;
    quat_r          q_virtual;
    quat_r          q_frame;
    bit             checked;
    bit             dropped;
    int             bands_done;
    longint         band_cycle[$];
    int             bands_checked;
    longint         end_cycle = -1;  // last write response of the frame
    longint         bytes_start;  // bytes written by every stream when the frame began
    longint         bytes_end;  // and when its last band was reported written
    int             output_crc;
    kv_frame_set    images;  // source frames of the record, when a frame rule chose them

    // rounding statistics by plane
    int             compared[NUM_PLANES];
    longint         signed_sum[NUM_PLANES];  // sum of seen - model
    int             near_boundary[NUM_PLANES];
    int             off_far[NUM_PLANES];  // off by one away from a rounding boundary
  endclass

  // Optional rule for the bank and source settings a frame runs with, for tests that commit
  // under running streams. It sets cfg, src and images of the frame it is given.
  virtual class kv_frame_rule;
    pure virtual function void begin_frame(int n, frame_t record, longint cycle,
                                           kv_frame_state frame);
  endclass

  // ONE TIMED PREVIEW BAND
  typedef struct {
    int     stream;
    int     frame_id;
    int     band;
    int     row;
    longint released;
    longint written;
    longint latency;
    bit     from_release;
    bit     after_earlier;  // released after every earlier band of its frame was written
  } band_time_t;

  class kv_scoreboard extends kv_axi_observer;
    kv_pixel_model     pixel;
    kv_orient_model    orient;
    kv_smoother_model  smoother;
    kv_imu_gen         imu;
    kv_producer        producer[2];
    kv_trigger_gen     triggers;
    kv_axi_mem         mem;
    kv_frame_set       frames[2];  // source images by source
    kv_src_config      src_cfg[2];  // settings the test programmed and committed
    kv_stream_config   pending_cfg[4];
    kv_stream_config   active_cfg[4];
    kv_imu_config      imu_cfg;
    kv_frame_rule      frame_rule;

    // observation state
    int            imu_fed = 0;
    longint        newest_stamp[2];
    kv_query       queries[2][$];
    kv_query       unresolved[$];
    kv_answer      mesh_answers[string][$];
    kv_frame_state current[4];
    kv_frame_state finished[4][$];
    int            frames_begun[4];
    int            frames_checked[4];
    bit [31:0]     wr_once[bit [34:0]];  // bytes written at least once, by 32-byte beat
    bit [31:0]     wr_more[bit [34:0]];  // bytes written more than once
    longint        wr_ack_cycle[bit [34:0]];  // cycle of the OKAY response of the beat's burst
    int            last_written_rows[4];
    bit            check_outputs = 1;
    bit            check_reads = 1;
    bit            strict_vertices = 1;
    real           worst_vertex = 0.0;
    real           worst_vertex_answers = 0.0;
    real           worst_orient = 0.0;
    real           worst_smooth = 0.0;
    int            sample_mismatch_1lsb = 0;
    int            off_far_total = 0;
    int            near_total = 0;
    int            record_row_faults = 0;  // reads above the released count of their record
    real           worst_mean_diff = 0.0;
    int            vertices = 0;
    int            answers = 0;
    int            fo_count = 0;
    int            clamp_count[4];
    int            give_ups = 0;
    int            drops_noted = 0;
    bit            verbose_latency = 0;
    int            early_answers = 0;
    longint        worst_latency = 0;
    int            latency_bands = 0;
    longint        worst_start_latency = 0;
    longint        cycle = 0;
    bit            in_reset = 1;

    // Product-size frames are checked band by band as their rows are written, up to band_limit
    // bands of each stream (-1 for every band), and their latency is timed per band.
    bit            band_checks = 0;
    int            band_limit[4];
    band_time_t    band_times[$];
    longint        last_bresp[4];
    int            completed[4];  // frames whose written rows reached their height since reset
    int            bands_verified[4];

    // With ack_checks, every advance of o_written_rows must cover only rows whose bytes were all
    // written once and whose bursts had their OKAY response in an earlier cycle.
    bit            ack_checks = 0;
    int            ack_advances = 0;
    int            ack_faults = 0;

    // Register block prediction from the events at its inputs
    bit [9:0]      irq_status = '0;
    bit [9:0]      irq_enable = '0;
    bit            irq_expected = 0;
    bit            irq_known = 0;
    int            irq_mismatches = 0;
    longint        irq_checks = 0;
    int unsigned   done_count[4];
    int unsigned   dropped_count[4];
    int unsigned   skipped_count[4];
    int unsigned   clamp_events[4];
    int            last_error[4];
    int unsigned   gap_count = 0;
    int unsigned   early_count = 0;
    int unsigned   giveup_count = 0;
    bit [31:0]     read_snapshot;
    bit            read_snapshot_valid = 0;
    int            register_reads = 0;
    int            race_seen[10];  // W1C of a bit in the cycle its event sets it

    function new();
      pixel = new();
      orient = new();
      smoother = new();
      foreach (current[n]) begin
        current[n] = null;
        frames_begun[n] = 0;
        frames_checked[n] = 0;
        last_written_rows[n] = 0;
        clamp_count[n] = 0;
        band_limit[n] = -1;
        last_bresp[n] = -1;
        completed[n] = 0;
        bands_verified[n] = 0;
      end
      foreach (race_seen[b]) race_seen[b] = 0;
      clear_registers();
    endfunction

    // Settings the orientation model takes from the IMU registers.
    function void set_imu(kv_imu_config cfg);
      imu_cfg = cfg;
      orient.group_delay = cfg.group_delay;
      orient.gap_limit = cfg.gap_limit;
      orient.tick_scale = cfg.tick_scale;
      for (int i = 0; i < 3; i++) orient.bias[i] = cfg.bias[i];
      foreach (cfg.mount[s, k]) orient.mount[s][k] = cfg.mount[s][k];
    endfunction

    // Block reset: every history and frame is forgotten.
    function void reset();
      orient.reset();
      smoother.reset();
      imu_fed = imu.accepted.size();
      foreach (queries[p]) queries[p].delete();
      unresolved.delete();
      mesh_answers.delete();
      foreach (current[n]) begin
        current[n] = null;
        frames_begun[n] = 0;
        last_written_rows[n] = 0;
        completed[n] = 0;
      end
      newest_stamp[0] = 0;
      newest_stamp[1] = 0;
    endfunction

    // A new run after a block reset starts its frame accounting afresh.
    function void new_phase();
      give_ups = 0;
      early_answers = 0;
      foreach (frames_checked[n]) begin
        frames_checked[n] = 0;
        finished[n].delete();
        pending_cfg[n] = null;
        active_cfg[n] = null;
      end
      wr_once.delete();
      wr_more.delete();
      wr_ack_cycle.delete();
      worst_latency = 0;
      latency_bands = 0;
    endfunction

    // IMU SAMPLES
    function void feed_imu();
      while (imu_fed < imu.accepted.size()) begin
        kv_imu_sample sample;
        sample = imu.accepted[imu_fed];
        orient.add_sample(sample.stamp, sample.raw, sample.count);
        imu_fed++;
      end
    endfunction

    // ORIENTATION QUERIES
    function void on_query(int port, orient_req_t req);
      kv_query query;
      // A requester that did not give up must have seen the history reach its horizon.
      if (req.give_up) give_ups++;
      else
        kv_report::check(unsigned'(newest_stamp[req.source]) >= unsigned'(longint'(req.horizon)),
                         $sformatf("port %0d query with horizon %0d raised at newest stamp %0d without give_up",
                                   port, req.horizon, newest_stamp[req.source]));
      query = new();
      query.req = req;
      query.cycle = cycle;
      query.resolved = 0;
      queries[port].push_back(query);
      unresolved.push_back(query);
    endfunction

    // The newest stamp changes the cycle after an entry becomes visible, so it is read one
    // cycle after acceptance.
    function void on_newest(longint stamp0, longint stamp1);
      newest_stamp[0] = stamp0;
      newest_stamp[1] = stamp1;
      while (unresolved.size() > 0 && unresolved[0].cycle < cycle) begin
        kv_query query;
        query = unresolved.pop_front();
        query.newest = (stamp0 == 0 && orient.size() == 0) ? -1 : orient.index_at(stamp0);
        query.resolved = 1;
      end
    endfunction

    function void on_answer(int port, orient_rsp_t rsp);
      kv_query query;
      quat_r expected, seen;
      bit early, late;
      real error;
      if (queries[port].size() == 0) begin
        kv_report::error($sformatf("orientation answer on port %0d without a query", port));
        return;
      end
      query = queries[port].pop_front();
      kv_report::check(cycle - query.cycle == QUERY_LATENCY,
                       $sformatf("port %0d answer after %0d cycles, expected %0d", port,
                                 cycle - query.cycle, QUERY_LATENCY));
      kv_report::check(rsp.tag == query.req.tag,
                       $sformatf("port %0d answer tag %0d, query tag %0d", port, rsp.tag,
                                 query.req.tag));
      if (!query.resolved) begin
        kv_report::error("orientation answer before the history view was taken");
        return;
      end
      expected = orient.query(query.req.source, query.req.time_stamp, query.req.horizon,
                              query.newest, early, late);
      if (early) early_answers++;
      seen = from_q30(rsp.q);
      error = angle_deg(expected, seen);
      if (error > worst_orient) worst_orient = error;
      answers++;
      kv_report::check(error <= ORIENT_LIMIT_DEG,
                       $sformatf("port %0d answer at time %0d is %.5f degree from the model",
                                 port, query.req.time_stamp, error));
      kv_report::check(rsp.before_oldest == early && rsp.after_newest == late,
                       $sformatf("port %0d flags before %0d after %0d, model %0d %0d", port,
                                 rsp.before_oldest, rsp.after_newest, early, late));
      if (port == 1) begin
        kv_answer answer;
        string key;
        answer = new();
        answer.req = query.req;
        answer.q = seen;
        answer.newest = query.newest;
        key = $sformatf("%0d:%0d", query.req.horizon, query.req.tag);
        mesh_answers[key].push_back(answer);
      end
    endfunction

    // Smoother query fields follow from the frame record.
    function void check_frame_query(orient_req_t req);
      int n;
      longint time_stamp, horizon;
      n = req.tag;
      if (n > 3 || current[n] == null) begin
        kv_report::error($sformatf("smoother query with tag %0d for no running frame", n));
        return;
      end
      time_stamp = current[n].record.sof_stamp + (current[n].src.exposure >> 1);
      horizon = time_stamp - longint'(current[n].cfg.lead);
      kv_report::check(req.source == current[n].cfg.source && req.time_stamp == time_stamp &&
                       req.horizon == horizon,
                       $sformatf("smoother query of stream %0d: source %0d time %0d horizon %0d, expected %0d %0d %0d",
                                 n, req.source, req.time_stamp, req.horizon,
                                 current[n].cfg.source, time_stamp, horizon));
    endfunction

    // SMOOTHER OUTPUT
    function void on_fo(frame_orient_t fo);
      int n;
      kv_frame_state frame;
      smooth_cfg_t cfg;
      quat_r q_m, q_v, best;
      real best_error;
      bit best_clamped;
      quat_r best_ref;
      bit best_ref_valid;
      n = fo.stream;
      frame = current[n];
      fo_count++;
      if (frame == null) begin
        kv_report::error($sformatf("smoother output for stream %0d with no frame", n));
        return;
      end
      q_m = from_q30(fo.q_frame);
      q_v = from_q30(fo.q_virtual);
      frame.fo_seen = 1;
      frame.q_frame = q_m;
      frame.q_virtual = q_v;
      cfg.fx = frame.src.fx_real();
      cfg.fy = frame.src.fy_real();
      cfg.out_w = frame.cfg.out_w;
      cfg.out_h = frame.cfg.out_h;
      cfg.scale_x = frame.cfg.scale_x_real();
      cfg.scale_y = frame.cfg.scale_y_real();
      cfg.margin_x = frame.cfg.margin_x;
      cfg.margin_y = frame.cfg.margin_y;
      cfg.eis_en = frame.cfg.eis_en;
      cfg.horizon_lock = frame.cfg.horizon_lock;
      for (int k = 0; k < 8; k++) cfg.coef[k] = real'(frame.cfg.smooth_coef[k]) / 65536.0;
      cfg = frame.cfg.with_lens_margin(frame.src, cfg);
      best_error = 1.0e9;
      best_clamped = 0;
      best = q_m;
      best_ref = identity();
      best_ref_valid = 0;
      // Near a table step or the clamp point either decision is allowed.
      for (int shift = 0; shift < 2; shift++)
        for (int flip = 0; flip < 2; flip++) begin
          bit clamped, valid, near_index, near_clamp, ref_valid;
          quat_r candidate, ref_next;
          real error;
          candidate = smoother.step(n, q_m, cfg, shift, flip, clamped, valid, near_index,
                                    near_clamp, ref_next, ref_valid);
          if (!valid) continue;
          error = component_error(candidate, q_v);
          if (clamped != fo.clamped) error += 1.0;
          if (error < best_error) begin
            best_error = error;
            best = candidate;
            best_clamped = clamped;
            best_ref = ref_next;
            best_ref_valid = ref_valid;
          end
        end
      if (best_error < 1.0 && best_error > worst_smooth) worst_smooth = best_error;
      if (best_error > SMOOTH_LIMIT)
        kv_report::note($sformatf("cycle %0d stream %0d smoother: q_m (%.6f %.6f %.6f %.6f) previous (%.6f %.6f %.6f %.6f) design (%.6f %.6f %.6f %.6f) model (%.6f %.6f %.6f %.6f)",
                                  cycle, n, q_m.w, q_m.x, q_m.y, q_m.z, smoother.qv[n].w, smoother.qv[n].x,
                                  smoother.qv[n].y, smoother.qv[n].z, q_v.w, q_v.x, q_v.y, q_v.z,
                                  best.w, best.x, best.y, best.z));
      kv_report::check(best_error <= SMOOTH_LIMIT,
                       $sformatf("stream %0d q_virtual differs by %.3e (clamped %0d, model %0d)",
                                 n, best_error, fo.clamped, best_clamped));
      if (fo.clamped) clamp_count[n]++;
      smoother.accept(n, q_v, best_ref, best_ref_valid);
    endfunction

    // A dropped frame is not checked and may be left incomplete.
    function void on_drop(int n);
      if (drops_noted < 20) begin
        drops_noted++;
        kv_report::note($sformatf("cycle %0d stream %0d drops frame %0d", cycle, n,
                                  (current[n] != null) ? current[n].record.frame_id : 0));
      end
      if (current[n] != null) current[n].dropped = 1;
    endfunction

    // FRAME RECORDS
    function void on_frame_start(int n, frame_t record);
      kv_frame_state frame;
      if (current[n] != null && !current[n].checked && !current[n].dropped)
        kv_report::error($sformatf("stream %0d began frame %0d before frame %0d was written",
                                   n, record.frame_id, current[n].record.frame_id));
      if (frame_rule == null && pending_cfg[n] != null) begin
        active_cfg[n] = pending_cfg[n];
        pending_cfg[n] = null;
      end
      if (current[n] != null && !current[n].checked) finished[n].push_back(current[n]);
      frame = new();
      frame.stream = n;
      frame.record = record;
      frame.start_cycle = cycle;
      frame.bytes_start = written_total();
      frame.cfg = active_cfg[n];
      frame.grid = new();
      frame.grid.clear();
      frame.fo_seen = 0;
      frame.checked = 0;
      frame.dropped = 0;
      frame.bands_done = 0;
      current[n] = frame;
      if (frame_rule != null) frame_rule.begin_frame(n, record, cycle, frame);
      if (frame.cfg == null) begin
        kv_report::error($sformatf("stream %0d began a frame with no committed bank", n));
        return;
      end
      if (frame.src == null) frame.src = src_cfg[frame.cfg.source];
      kv_report::check(record.running == 1'b0 || record.running == 1'b1, "frame record known");
      kv_report::check(record.frame_id == 8'(frames_begun[n]),
                       $sformatf("stream %0d frame_id %0d, expected %0d", n, record.frame_id,
                                 frames_begun[n] % 256));
      kv_report::check(record.dst_buf == 2'(frames_begun[n] % frame.cfg.dst_count),
                       $sformatf("stream %0d dst_buf %0d, expected %0d", n, record.dst_buf,
                                 frames_begun[n] % frame.cfg.dst_count));
      check_source_record(n, record, frame.src);
      check_source_choice(n, frame);
      frames_begun[n]++;
      // A new frame of a buffer starts its byte accounting afresh.
      clear_output_counts(frame);
    endfunction

    function void check_source_record(int n, frame_t record, kv_src_config src);
      src_cfg_t s;
      s = record.src;
      kv_report::check(s.base == src.base && s.buf_stride == src.buf_stride &&
                       s.width == src.width && s.height == src.height && s.pitch == src.pitch &&
                       s.chroma_offset == src.chroma_offset && s.line_time == src.line_time &&
                       s.exposure == src.exposure && s.format == fmt_e'(src.p010) &&
                       s.fx == src.fx && s.fy == src.fy && s.cx == src.cx && s.cy == src.cy,
                       $sformatf("stream %0d frame record source settings differ from the committed bank", n));
    endfunction

    // The record must be a frame the producer wrote, chosen as the start-of-frame rules say.
    function void check_source_choice(int n, kv_frame_state frame);
      kv_producer prod;
      int found;
      prod = producer[frame.cfg.source];
      found = -1;
      foreach (prod.frames[k])
        if (prod.frames[k].buffer == frame.record.src_buf &&
            64'(prod.frames[k].stamp) == frame.record.sof_stamp)
          found = k;
      kv_report::check(found >= 0,
                       $sformatf("stream %0d frame reads buffer %0d stamp %0d, which the producer never started",
                                 n, frame.record.src_buf, frame.record.sof_stamp));
      if (found < 0) return;
      if (frame.cfg.ext_trigger) begin
        int trigger_index;
        longint trigger_cycle;
        int writing, released;
        trigger_index = -1;
        for (int k = 0; k < triggers.pulses[n].size(); k++)
          if (triggers.pulses[n][k] <= cycle - 3) trigger_index = k;
        if (trigger_index < 0) begin
          kv_report::error($sformatf("stream %0d began on the trigger with no trigger", n));
          return;
        end
        trigger_cycle = triggers.pulses[n][trigger_index];
        writing = -1;
        foreach (prod.frames[k])
          if (prod.frames[k].sof_cycle <= trigger_cycle && !prod.frames[k].lost) writing = k;
        released = 0;
        if (writing >= 0)
          for (int r = 0; r < prod.frames[writing].release_cycle.size(); r++)
            if (prod.frames[writing].release_cycle[r] != 0 &&
                prod.frames[writing].release_cycle[r] <= trigger_cycle)
              released++;
        // One cycle either way of the threshold may go to either frame.
        if (released > frame.cfg.trig_rows + 1 || released + 1 < frame.cfg.trig_rows)
          kv_report::check(found == ((released >= frame.cfg.trig_rows) ? writing : writing - 1),
                           $sformatf("stream %0d trigger at cycle %0d with %0d rows released took source frame %0d, writing %0d",
                                     n, trigger_cycle, released, found, writing));
      end else begin
        int newest;
        newest = -1;
        // A frame whose SOF pulse was lost is no event.
        foreach (prod.frames[k]) if (prod.frames[k].sof_cycle <= cycle - 3 && !prod.frames[k].lost) newest = k;
        kv_report::check(found == newest,
                         $sformatf("stream %0d on SOF took source frame %0d, newest started is %0d",
                                   n, found, newest));
      end
    endfunction

    // OUTPUT BYTES
    function bit [39:0] out_base(kv_frame_state frame);
      return frame.cfg.dst_base + 40'(frame.record.dst_buf) * frame.cfg.dst_stride;
    endfunction

    function void clear_output_counts(kv_frame_state frame);
      bit [39:0] base;
      int bps;
      if (frame.cfg == null) return;
      base = out_base(frame);
      bps = frame.src.p010 ? 2 : 1;
      for (int v = 0; v < frame.cfg.out_h; v++) begin
        forget_bytes(base + v * frame.cfg.dst_pitch, frame.cfg.out_w * bps);
        if (v < frame.cfg.out_h / 2)
          forget_bytes(base + frame.cfg.dst_chroma_offset + v * frame.cfg.dst_pitch,
                       frame.cfg.out_w * bps);
      end
    endfunction

    // Byte mask of the part of beat that lies in [first, first + count).
    static function bit [31:0] beat_mask(bit [34:0] beat, bit [39:0] first, int count);
      bit [39:0] last;
      bit [31:0] mask;
      last = first + 40'(count) - 1;
      mask = '1;
      if (beat == first[39:5]) mask &= 32'hFFFF_FFFF << first[4:0];
      if (beat == last[39:5]) mask &= 32'hFFFF_FFFF >> (31 - last[4:0]);
      return mask;
    endfunction

    function void forget_bytes(bit [39:0] first, int count);
      bit [39:0] last;
      last = first + 40'(count) - 1;
      for (bit [34:0] beat = first[39:5]; beat <= last[39:5]; beat++) begin
        bit [31:0] mask;
        mask = beat_mask(beat, first, count);
        if (wr_once.exists(beat)) wr_once[beat] &= ~mask;
        if (wr_more.exists(beat)) wr_more[beat] &= ~mask;
        if (wr_ack_cycle.exists(beat)) wr_ack_cycle.delete(beat);
      end
    endfunction

    // Bytes of [first, first + count) not written exactly once.
    function int bytes_not_once(bit [39:0] first, int count);
      bit [39:0] last;
      int bad;
      last = first + 40'(count) - 1;
      bad = 0;
      for (bit [34:0] beat = first[39:5]; beat <= last[39:5]; beat++) begin
        bit [31:0] mask, once, more;
        mask = beat_mask(beat, first, count);
        once = wr_once.exists(beat) ? wr_once[beat] : '0;
        more = wr_more.exists(beat) ? wr_more[beat] : '0;
        bad += $countones(mask & ~once) + $countones(mask & more);
      end
      return bad;
    endfunction

    // Whether a byte lies in the current output frame of a stream.
    function bit in_output_frame(kv_frame_state frame, bit [39:0] a, bit [39:0] base, int bps);
      longint offset, row, column;
      if (a < base) return 0;
      offset = a - base;
      if (offset >= frame.cfg.dst_chroma_offset) begin
        offset -= frame.cfg.dst_chroma_offset;
        row = offset / frame.cfg.dst_pitch;
        column = offset % frame.cfg.dst_pitch;
        return row < frame.cfg.out_h / 2 && column < frame.cfg.out_w * bps;
      end
      row = offset / frame.cfg.dst_pitch;
      column = offset % frame.cfg.dst_pitch;
      return row < frame.cfg.out_h && column < frame.cfg.out_w * bps;
    endfunction

    // Every strobed byte must fall in the current frame of its stream. A beat never spans two
    // rows, because pitches and planes are 256-byte aligned, so its first and last strobed
    // bytes decide for the whole beat.
    virtual function void on_write(bit [1:0] id, bit [39:0] addr, bit [31:0] strb, longint cycle);
      kv_frame_state frame;
      bit [39:0] base, first, last;
      bit [34:0] beat;
      int bps, low, high;
      frame = current[id];
      if (frame == null || frame.cfg == null) begin
        kv_report::error($sformatf("write of stream %0d at 0x%010h with no frame", id, addr));
        return;
      end
      if (addr[4:0] != 5'd0) begin
        kv_report::error($sformatf("stream %0d write beat at 0x%010h not beat aligned", id, addr));
        return;
      end
      base = out_base(frame);
      bps = frame.src.p010 ? 2 : 1;
      low = 0;
      while (!strb[low]) low++;
      high = 31;
      while (!strb[high]) high--;
      first = addr + 40'(low);
      last = addr + 40'(high);
      if (!in_output_frame(frame, first, base, bps) || !in_output_frame(frame, last, base, bps) ||
          first < frame.cfg.wr_win_lo || last >= frame.cfg.wr_win_hi) begin
        kv_report::error($sformatf("stream %0d wrote bytes 0x%010h to 0x%010h outside its output frame",
                                   id, first, last));
        return;
      end
      beat = addr[39:5];
      if (!wr_once.exists(beat)) wr_once[beat] = '0;
      if (!wr_more.exists(beat)) wr_more[beat] = '0;
      wr_more[beat] |= wr_once[beat] & strb;
      wr_once[beat] |= strb;
    endfunction

    // Reads must stay in the window and name released rows only.
    virtual function void on_read(bit [1:0] id, bit [39:0] addr, longint cycle, longint presented);
      kv_stream_config cfg;
      kv_src_config src;
      longint offset, offset_in_buffer, row;
      int buffer;
      bit chroma;
      if (!check_reads) return;
      cfg = (current[id] != null) ? current[id].cfg : active_cfg[id];
      if (cfg == null) begin
        kv_report::error($sformatf("read of stream %0d at 0x%010h with no configuration", id, addr));
        return;
      end
      src = (current[id] != null && current[id].src != null) ? current[id].src : src_cfg[cfg.source];
      kv_report::check(addr >= cfg.rd_win_lo && addr + 64 <= cfg.rd_win_hi,
                       $sformatf("stream %0d read 0x%010h outside its read window", id, addr));
      if (addr < src.base) begin
        kv_report::error($sformatf("stream %0d read 0x%010h below its source", id, addr));
        return;
      end
      offset = addr - src.base;
      buffer = int'(offset / src.buf_stride);
      offset_in_buffer = offset % src.buf_stride;
      chroma = offset_in_buffer >= src.chroma_offset;
      if (chroma) offset_in_buffer -= src.chroma_offset;
      row = offset_in_buffer / src.pitch;
      if (buffer >= src.ring_count || row >= (chroma ? src.height / 2 : src.height) ||
          (offset_in_buffer % src.pitch) >= src.width * (src.p010 ? 2 : 1)) begin
        kv_report::error($sformatf("stream %0d read 0x%010h outside the source planes", id, addr));
        return;
      end
      kv_report::check(producer[cfg.source].released_at(buffer, chroma, int'(row), presented - 1),
                       $sformatf("stream %0d read buffer %0d %s row %0d (address presented in cycle %0d) before the producer released it",
                                 id, buffer, chroma ? "chroma" : "luma", row, presented));
      begin
        int count;
        if (!record_released(cfg.source, buffer, chroma, int'(row), presented - 1, count)) begin
          record_row_faults++;
          kv_report::check(0, (record_row_faults > 5) ? "" :
                           $sformatf("stream %0d read buffer %0d %s row %0d (address presented in cycle %0d), the frame being written of that buffer has %0d rows released",
                                     id, buffer, chroma ? "chroma" : "luma", row, presented, count));
        end
      end
    endfunction

    // A read of the buffer of the frame being written must name a row below its released count.
    // That frame is the one of the newest SOF pulse that arrived, and its count is the port's
    // count until the next SOF, so after a lost pulse it is the count of the frame whose pulse
    // was lost. Reads of any other buffer are left to the producer check above.
    function bit record_released(int s, int buffer, bit chroma, int row, longint when,
                                 output int count);
      kv_producer prod;
      int writing, latest, needed;
      prod = producer[s];
      count = 0;
      writing = -1;
      latest = -1;
      foreach (prod.frames[k])
        if (prod.frames[k].sof_cycle <= when) begin
          latest = k;
          if (!prod.frames[k].lost) writing = k;
        end
      if (writing < 0 || prod.frames[writing].buffer != buffer) return 1;
      while (count < prod.frames[latest].release_cycle.size() &&
             prod.frames[latest].release_cycle[count] != 0 &&
             prod.frames[latest].release_cycle[count] <= when)
        count++;
      needed = chroma ? 2 * row + 1 : row;
      return needed < count;
    endfunction

    // MESH VERTICES
    function mesh_cfg_t mesh_config(kv_frame_state frame);
      mesh_cfg_t cfg;
      cfg.fx = frame.src.fx_real();
      cfg.fy = frame.src.fy_real();
      cfg.cx = frame.src.cx_real();
      cfg.cy = frame.src.cy_real();
      cfg.height = frame.src.height;
      cfg.line_time = frame.src.line_time;
      cfg.exposure = frame.src.exposure;
      cfg.sof_stamp = longint'(frame.record.sof_stamp);
      cfg.crop_x = frame.cfg.crop_x;
      cfg.crop_y = frame.cfg.crop_y;
      cfg.scale_x = frame.cfg.scale_x;
      cfg.scale_y = frame.cfg.scale_y;
      cfg.margin_y = frame.cfg.margin_y;
      cfg.out_w = frame.cfg.out_w;
      cfg.out_h = frame.cfg.out_h;
      cfg.lead = frame.cfg.lead;
      cfg = frame.src.with_lens(cfg);
      return cfg;
    endfunction

    function void on_vertex(mesh_wr_t wr);
      kv_frame_state frame;
      mesh_cfg_t cfg;
      longint xs, ys, horizon, dx, dy;
      real xr, yr;
      int i, j;
      frame = current[wr.stream];
      i = wr.vcol;
      j = wr.vrow;
      vertices++;
      if (frame == null || frame.cfg == null || !frame.fo_seen) begin
        kv_report::error($sformatf("vertex of stream %0d before its frame orientation", wr.stream));
        return;
      end
      kv_report::check(wr.frame_id == frame.record.frame_id,
                       $sformatf("vertex of stream %0d has frame_id %0d, frame is %0d", wr.stream,
                                 wr.frame_id, frame.record.frame_id));
      if (i > 32 || j > 16) begin
        kv_report::error($sformatf("vertex (%0d, %0d) outside the grid", i, j));
        return;
      end
      cfg = mesh_config(frame);
      horizon = kv_mesh_model::horizon(cfg, j);
      kv_report::check(wr.horizon == 64'(horizon),
                       $sformatf("stream %0d vertex row %0d horizon %0d, expected %0d", wr.stream,
                                 j, wr.horizon, horizon));
      kv_report::check(!frame.grid.seen[j][i],
                       $sformatf("stream %0d vertex (%0d, %0d) written twice", wr.stream, i, j));
      frame.grid.vx[j][i] = longint'(wr.vtx.x);
      frame.grid.vy[j][i] = longint'(wr.vtx.y);
      frame.grid.seen[j][i] = 1;

      // Solve with the model's own orientation history, seen as the design's query saw it.
      kv_mesh_model::project(cfg, frame.q_virtual, frame.q_frame, i, j, xs, ys, xr, yr);
      if (frame.cfg.rs_en) begin
        string view_key;
        view_key = $sformatf("%0d:%0d", horizon, i);
        for (int k = 1; k <= 2; k++) begin
          longint t;
          bit early, late;
          quat_r q_m;
          int newest;
          newest = orient.index_at(longint'(newest_stamp[frame.cfg.source]));
          if (mesh_answers.exists(view_key) && mesh_answers[view_key].size() >= k)
            newest = mesh_answers[view_key][k-1].newest;
          t = kv_mesh_model::query_time(cfg, ys);
          q_m = orient.query(frame.cfg.source, t, horizon, newest, early, late);
          kv_mesh_model::project(cfg, frame.q_virtual, q_m, i, j, xs, ys, xr, yr);
        end
      end
      dx = longint'(wr.vtx.x) - xs;
      dy = longint'(wr.vtx.y) - ys;
      if (dx < 0) dx = -dx;
      if (dy < 0) dy = -dy;
      if (real'(dx > dy ? dx : dy) / 256.0 > worst_vertex) worst_vertex = real'(dx > dy ? dx : dy) / 256.0;
      kv_report::check(dx <= VERTEX_LIMIT && dy <= VERTEX_LIMIT,
                       $sformatf("stream %0d vertex (%0d, %0d) is (%0d, %0d), model (%0d, %0d)",
                                 wr.stream, i, j, wr.vtx.x, wr.vtx.y, xs, ys));

      // Solve again with the design's own answers, which isolates the mesh arithmetic.
      if (frame.cfg.rs_en) begin
        string key;
        key = $sformatf("%0d:%0d", horizon, i);
        if (!mesh_answers.exists(key) || mesh_answers[key].size() < 2) begin
          kv_report::error($sformatf("stream %0d vertex (%0d, %0d) written without two queries",
                                     wr.stream, i, j));
          return;
        end
        for (int k = 1; k <= 2; k++) begin
          kv_answer answer;
          answer = mesh_answers[key].pop_front();
          kv_report::check(answer.req.source == frame.cfg.source && answer.req.horizon == horizon,
                           "mesh query source and horizon");
          kv_mesh_model::project(cfg, frame.q_virtual, answer.q, i, j, xs, ys, xr, yr);
        end
        if (mesh_answers[key].size() == 0) mesh_answers.delete(key);
        dx = longint'(wr.vtx.x) - xs;
        dy = longint'(wr.vtx.y) - ys;
        if (dx < 0) dx = -dx;
        if (dy < 0) dy = -dy;
        if (real'(dx > dy ? dx : dy) / 256.0 > worst_vertex_answers)
          worst_vertex_answers = real'(dx > dy ? dx : dy) / 256.0;
        kv_report::check(dx <= VERTEX_LIMIT && dy <= VERTEX_LIMIT,
                         $sformatf("stream %0d vertex (%0d, %0d) is (%0d, %0d), solve with its answers (%0d, %0d)",
                                   wr.stream, i, j, wr.vtx.x, wr.vtx.y, xs, ys));
      end
    endfunction

    // WRITE RESPONSES
    // The memory numbers its cycles as the scoreboard does, so a response taken at the edge
    // that ends cycle c carries c whichever process runs first at that edge.
    virtual function void on_bresp(bit [1:0] id, bit [39:0] addr, int len, bit [1:0] resp,
                                   longint cycle);
      if (resp != 2'b00) return;
      for (int k = 0; k <= len; k++) begin
        bit [39:0] beat_addr;
        beat_addr = addr + 40'(32 * k);
        wr_ack_cycle[beat_addr[39:5]] = cycle;
      end
    endfunction

    // Bytes of [first, first + count) that are not written once with their response taken
    // before this cycle.
    function int bytes_not_acked(bit [39:0] first, int count);
      bit [39:0] last;
      int bad;
      last = first + 40'(count) - 1;
      bad = 0;
      for (bit [34:0] beat = first[39:5]; beat <= last[39:5]; beat++)
        if (!wr_ack_cycle.exists(beat) || wr_ack_cycle[beat] >= cycle)
          bad += $countones(beat_mask(beat, first, count));
      return bad + bytes_not_once(first, count);
    endfunction

    // Output rows [from, to) of a frame, luma and chroma, against the written-row count.
    function void check_rows_acked(kv_frame_state frame, int from, int to);
      bit [39:0] base;
      int bps, missing, first_bad;
      base = out_base(frame);
      bps = frame.src.p010 ? 2 : 1;
      missing = 0;
      first_bad = -1;
      for (int v = from; v < to; v++) begin
        int bad;
        bad = bytes_not_acked(base + v * frame.cfg.dst_pitch, frame.cfg.out_w * bps);
        if (v % 2 == 0)
          bad += bytes_not_acked(base + frame.cfg.dst_chroma_offset + (v / 2) * frame.cfg.dst_pitch,
                                 frame.cfg.out_w * bps);
        if (bad > 0 && first_bad < 0) first_bad = v;
        missing += bad;
      end
      ack_advances++;
      if (missing > 0) begin
        ack_faults++;
        if (ack_faults <= 5)
          kv_report::error($sformatf("cycle %0d stream %0d frame %0d written rows %0d to %0d: %0d bytes not written and acknowledged, first in row %0d",
                                     cycle, frame.stream, frame.record.frame_id, from, to, missing,
                                     first_bad));
        else kv_report::check(0, "");
      end else kv_report::check(1, "");
    endfunction

    // OUTPUT FRAMES
    function void on_written_rows(int n, int rows);
      kv_frame_state frame;
      int covered;
      frame = current[n];
      if (rows == last_written_rows[n]) return;
      last_written_rows[n] = rows;
      if (frame == null || frame.cfg == null || rows == 0) return;
      if (ack_checks && !frame.dropped && !frame.checked) begin
        covered = frame.band_cycle.size() * 16;
        if (covered > frame.cfg.out_h) covered = frame.cfg.out_h;
        kv_report::check(rows > covered && rows <= frame.cfg.out_h &&
                         (rows % 16 == 0 || rows == frame.cfg.out_h),
                         $sformatf("cycle %0d stream %0d written rows %0d after %0d, not a later band boundary of %0d rows",
                                   cycle, n, rows, covered, frame.cfg.out_h));
        if (rows > covered) check_rows_acked(frame, covered, (rows > frame.cfg.out_h) ? frame.cfg.out_h : rows);
      end
      // A jump over several bands completes each of them in this cycle.
      while (frame.band_cycle.size() < (rows + 15) / 16) frame.band_cycle.push_back(cycle);
      if (band_checks)
        while (frame.bands_checked < frame.band_cycle.size() &&
               (band_limit[n] < 0 || frame.bands_checked < band_limit[n])) begin
          check_band(frame, frame.bands_checked);
          frame.bands_checked++;
        end
      if (rows == frame.cfg.out_h && !frame.checked) begin
        frame.end_cycle = last_bresp[n];
        frame.bytes_end = written_total();
        completed[n]++;
        check_output(frame);
      end
    endfunction

    // One band of a product-size frame: every sample against the model and every byte written
    // once, as soon as the band's rows are reported written.
    function void check_band(kv_frame_state frame, int band);
      kv_frame_planes src;
      bit [39:0] base;
      int bps, max_value, bad, missing, cell_rows, v_end, j_first, j_last;
      if (!check_outputs || frame.cfg == null || frame.dropped) return;
      cell_rows = kv_pixel_model::cell_h(frame.cfg.out_h);
      v_end = (band * 16 + 16 > frame.cfg.out_h) ? frame.cfg.out_h : band * 16 + 16;
      j_first = band * 16 / cell_rows;
      j_last = (v_end - 1) / cell_rows + 1;
      if (j_last > 16) j_last = 16;
      for (int j = j_first; j <= j_last; j++)
        for (int i = 0; i <= 32; i++)
          if (!frame.grid.seen[j][i]) begin
            kv_report::error($sformatf("stream %0d frame %0d band %0d written before vertex (%0d, %0d)",
                                       frame.stream, frame.record.frame_id, band, i, j));
            return;
          end
      src = frames[frame.cfg.source].planes[frame.record.src_buf];
      base = out_base(frame);
      bps = frame.src.p010 ? 2 : 1;
      max_value = frame.src.p010 ? 1023 : 255;
      bad = 0;
      missing = 0;
      for (int v = band * 16; v < v_end; v++) begin
        for (int u = 0; u < frame.cfg.out_w; u++) begin
          longint xs, ys;
          kv_pixel_model::luma_coord(frame.grid, frame.cfg.out_w, frame.cfg.out_h, u, v, xs, ys);
          compare_sample(frame, "luma", u, v, base + v * frame.cfg.dst_pitch + u * bps,
                         pixel.sample(src.luma, xs, ys, frame.cfg.bicubic, max_value), bad);
        end
        missing += bytes_not_once(base + v * frame.cfg.dst_pitch, frame.cfg.out_w * bps);
      end
      for (int n = band * 8; n < v_end / 2; n++) begin
        bit [39:0] row_base;
        row_base = base + frame.cfg.dst_chroma_offset + n * frame.cfg.dst_pitch;
        for (int m = 0; m < frame.cfg.out_w / 2; m++) begin
          longint xs, ys;
          kv_pixel_model::chroma_coord(frame.grid, frame.cfg.out_w, frame.cfg.out_h, m, n, xs, ys);
          compare_sample(frame, "cb", m, n, row_base + 2 * m * bps,
                         pixel.sample(src.cb, xs, ys, frame.cfg.bicubic, max_value), bad);
          compare_sample(frame, "cr", m, n, row_base + 2 * m * bps + bps,
                         pixel.sample(src.cr, xs, ys, frame.cfg.bicubic, max_value), bad);
        end
        missing += bytes_not_once(row_base, frame.cfg.out_w * bps);
      end
      kv_report::check(missing == 0,
                       $sformatf("stream %0d frame %0d band %0d has %0d bytes not written exactly once",
                                 frame.stream, frame.record.frame_id, band, missing));
      bands_verified[frame.stream]++;
      if (bad > 0 || verbose_latency)
        kv_report::note($sformatf("stream %0d frame %0d band %0d checked in cycle %0d: %0d bad samples",
                                  frame.stream, frame.record.frame_id, band, cycle, bad));
      if (frame.cfg.preview) time_band(frame, band);
    endfunction

    // Band latency from the release of its last needed source row. A band whose row came before
    // its frame began is timed from the frame start.
    function void time_band(kv_frame_state frame, int band);
      kv_producer prod;
      kv_src_frame source_frame;
      band_time_t entry;
      prod = producer[frame.cfg.source];
      source_frame = null;
      foreach (prod.frames[k])
        if (prod.frames[k].buffer == frame.record.src_buf &&
            64'(prod.frames[k].stamp) == frame.record.sof_stamp)
          source_frame = prod.frames[k];
      if (source_frame == null) begin
        kv_report::error($sformatf("stream %0d frame %0d reads a source frame the producer never wrote",
                                   frame.stream, frame.record.frame_id));
        return;
      end
      entry.stream = frame.stream;
      entry.frame_id = frame.record.frame_id;
      entry.band = band;
      entry.row = band_last_row(frame, band);
      entry.released = source_frame.release_cycle[entry.row];
      entry.written = frame.band_cycle[band];
      // The bound covers every band whose last needed row is released after the frame began
      // (interface, Preview latency). Whether the row also came after the earlier bands were
      // written is kept for reports only.
      entry.from_release = entry.released > frame.start_cycle && entry.released > 0;
      entry.after_earlier = entry.from_release &&
          (band == 0 || entry.released > frame.band_cycle[band-1]);
      if (entry.from_release) begin
        entry.latency = entry.written - entry.released;
        latency_bands++;
        if (entry.latency > worst_latency) worst_latency = entry.latency;
      end else begin
        entry.latency = entry.written - frame.start_cycle;
        if (entry.latency > worst_start_latency) worst_start_latency = entry.latency;
      end
      band_times.push_back(entry);
      if (verbose_latency)
        kv_report::note($sformatf("stream %0d frame %0d band %0d: row %0d released in cycle %0d, written in cycle %0d, %s %0d",
                                  entry.stream, entry.frame_id, band, entry.row, entry.released,
                                  entry.written, entry.from_release ? "latency" : "from frame start",
                                  entry.latency));
    endfunction

    function int sample_at(bit [39:0] addr, bit p010, output bit low_bits_clear);
      int value;
      low_bits_clear = 1;
      if (!p010) return mem.read_byte(addr);
      value = (int'(mem.read_byte(addr + 1)) << 8) | mem.read_byte(addr);
      low_bits_clear = (value & 63) == 0;
      return value >> 6;
    endfunction

    // The model's exact sum of the expected sample is read from pixel.last_sum, so the model must
    // have computed exactly that sample last.
    function void compare_sample(kv_frame_state frame, string plane, int u, int v,
                                 bit [39:0] addr, int expected, inout int bad);
      int seen;
      bit clean;
      int diff;
      int index;
      longint fraction, distance;
      seen = sample_at(addr, frame.src.p010, clean);

      // rounding statistics
      index = (plane == "luma") ? 0 : (plane == "cb") ? 1 : 2;
      fraction = pixel.last_sum & 64'hFFFF;
      distance = fraction - ROUND_HALF;
      if (distance < 0) distance = -distance;
      frame.compared[index]++;
      frame.signed_sum[index] += seen - expected;
      if (distance <= NEAR_BOUNDARY) frame.near_boundary[index]++;
      else if (seen - expected == 1 || seen - expected == -1) frame.off_far[index]++;

      diff = seen - expected;
      if (diff < 0) diff = -diff;
      if (diff == 1) sample_mismatch_1lsb++;
      if (diff > 1 || !clean) begin
        bad++;
        if (bad <= 5)
          kv_report::error($sformatf("stream %0d frame %0d %s (%0d, %0d) is %0d, model %0d",
                                     frame.stream, frame.record.frame_id, plane, u, v, seen,
                                     expected));
        else kv_report::check(0, "");
      end else kv_report::check(1, "");
    endfunction

    // Per plane, no sample off by one away from a rounding boundary, and a signed sum of
    // differences no larger than the count of samples near one.
    function void check_rounding(kv_frame_state frame);
      for (int p = 0; p < NUM_PLANES; p++) begin
        longint magnitude;
        real mean;
        if (frame.compared[p] == 0) continue;
        magnitude = (frame.signed_sum[p] < 0) ? -frame.signed_sum[p] : frame.signed_sum[p];
        mean = real'(frame.signed_sum[p]) / real'(frame.compared[p]);
        if ((mean < 0.0 ? -mean : mean) > worst_mean_diff) worst_mean_diff = (mean < 0.0 ? -mean : mean);
        off_far_total += frame.off_far[p];
        near_total += frame.near_boundary[p];
        kv_report::check(frame.off_far[p] == 0,
                         $sformatf("stream %0d frame %0d %s has %0d of %0d samples off by one more than 2^-8 LSB from a rounding boundary",
                                   frame.stream, frame.record.frame_id, PLANE_NAME[p],
                                   frame.off_far[p], frame.compared[p]));
        kv_report::check(magnitude <= longint'(frame.near_boundary[p]),
                         $sformatf("stream %0d frame %0d %s mean difference from the model %.5f LSB (sum %0d over %0d samples, %0d near a rounding boundary)",
                                   frame.stream, frame.record.frame_id, PLANE_NAME[p], mean,
                                   frame.signed_sum[p], frame.compared[p], frame.near_boundary[p]));
      end
    endfunction

    function void check_output(kv_frame_state frame);
      kv_frame_planes src;
      bit [39:0] base;
      int bps, max_value, bad, missing;
      frame.checked = 1;
      frames_checked[frame.stream]++;
      if (!check_outputs) return;
      if (!frame.grid.complete()) begin
        kv_report::error($sformatf("stream %0d frame %0d complete with vertices missing",
                                   frame.stream, frame.record.frame_id));
        return;
      end
      src = (frame.images != null) ? frame.images.planes[frame.record.src_buf] :
          frames[frame.cfg.source].planes[frame.record.src_buf];
      base = out_base(frame);
      bps = frame.src.p010 ? 2 : 1;
      max_value = frame.src.p010 ? 1023 : 255;
      bad = 0;
      missing = 0;
      frame.output_crc = 0;
      // In band mode the samples were compared as each band was written.
      if (!band_checks) begin
        for (int v = 0; v < frame.cfg.out_h; v++)
          for (int u = 0; u < frame.cfg.out_w; u++) begin
            longint xs, ys;
            bit [39:0] addr;
            kv_pixel_model::luma_coord(frame.grid, frame.cfg.out_w, frame.cfg.out_h, u, v, xs, ys);
            addr = base + v * frame.cfg.dst_pitch + u * bps;
            compare_sample(frame, "luma", u, v, addr,
                           pixel.sample(src.luma, xs, ys, frame.cfg.bicubic, max_value), bad);
          end
        for (int n = 0; n < frame.cfg.out_h / 2; n++)
          for (int m = 0; m < frame.cfg.out_w / 2; m++) begin
            longint xs, ys;
            bit [39:0] addr;
            kv_pixel_model::chroma_coord(frame.grid, frame.cfg.out_w, frame.cfg.out_h, m, n, xs, ys);
            addr = base + frame.cfg.dst_chroma_offset + n * frame.cfg.dst_pitch + 2 * m * bps;
            compare_sample(frame, "cb", m, n, addr,
                           pixel.sample(src.cb, xs, ys, frame.cfg.bicubic, max_value), bad);
            compare_sample(frame, "cr", m, n, addr + bps,
                           pixel.sample(src.cr, xs, ys, frame.cfg.bicubic, max_value), bad);
          end
      end

      // Every byte of the frame written exactly once, and a digest for isolation runs.
      for (int v = 0; v < frame.cfg.out_h * 3 / 2; v++) begin
        bit [39:0] row_base;
        row_base = (v < frame.cfg.out_h) ? base + v * frame.cfg.dst_pitch :
            base + frame.cfg.dst_chroma_offset + (v - frame.cfg.out_h) * frame.cfg.dst_pitch;
        missing += bytes_not_once(row_base, frame.cfg.out_w * bps);
        if (!band_checks)
          for (int b = 0; b < frame.cfg.out_w * bps; b++)
            frame.output_crc = (frame.output_crc * 31 + mem.read_byte(row_base + b)) & 32'h7FFF_FFFF;
      end
      kv_report::check(missing == 0,
                       $sformatf("stream %0d frame %0d has %0d bytes not written exactly once",
                                 frame.stream, frame.record.frame_id, missing));
      check_rounding(frame);
      if (frame.cfg.preview && !band_checks) band_latency(frame, src);
      if (band_checks)
        kv_report::note($sformatf("stream %0d frame %0d (source stamp %0d, buffer %0d, began %0d) written in full, bands checked as written",
                                  frame.stream, frame.record.frame_id, frame.record.sof_stamp,
                                  frame.record.src_buf, frame.start_cycle));
      else
        kv_report::note($sformatf("stream %0d frame %0d (source stamp %0d, buffer %0d, began %0d) checked: %0d bad samples, digest %08h",
                                  frame.stream, frame.record.frame_id, frame.record.sof_stamp,
                                  frame.record.src_buf, frame.start_cycle, bad, frame.output_crc));
      finished[frame.stream].push_back(frame);
    endfunction

    // Highest source luma row that a tap of any output sample of a band reads.
    function int band_last_row(kv_frame_state frame, int band);
      int last, reach;
      last = 0;
      reach = frame.cfg.bicubic ? 2 : 1;
      for (int v = band * 16; v < band * 16 + 16 && v < frame.cfg.out_h; v++)
        for (int u = 0; u < frame.cfg.out_w; u++) begin
          longint xs, ys;
          int x0, y0, px, py;
          kv_pixel_model::luma_coord(frame.grid, frame.cfg.out_w, frame.cfg.out_h, u, v, xs, ys);
          kv_pixel_model::split(ys, y0, py);
          if (y0 + reach > last) last = y0 + reach;
          if (v % 2 == 0 && u % 2 == 0) begin
            kv_pixel_model::chroma_coord(frame.grid, frame.cfg.out_w, frame.cfg.out_h, u / 2, v / 2,
                                         xs, ys);
            kv_pixel_model::split(ys, y0, py);
            if (2 * (y0 + reach) + 1 > last) last = 2 * (y0 + reach) + 1;
          end
        end
      if (last > frame.src.height - 1) last = frame.src.height - 1;
      return last;
    endfunction

    // Band latency from the release of the band's last needed row to its written rows.
    function void band_latency(kv_frame_state frame, kv_frame_planes src);
      kv_producer prod;
      kv_src_frame source_frame;
      prod = producer[frame.cfg.source];
      source_frame = null;
      foreach (prod.frames[k])
        if (prod.frames[k].buffer == frame.record.src_buf &&
            64'(prod.frames[k].stamp) == frame.record.sof_stamp)
          source_frame = prod.frames[k];
      if (source_frame == null) return;
      for (int band = 0; band < frame.band_cycle.size(); band++) begin
        int row;
        longint released, latency;
        row = band_last_row(frame, band);
        released = source_frame.release_cycle[row];
        if (released > frame.start_cycle && released > 0) begin
          latency = frame.band_cycle[band] - released;
          latency_bands++;
          if (verbose_latency)
            kv_report::note($sformatf("stream %0d frame %0d band %0d: row %0d released in cycle %0d, written in cycle %0d, latency %0d",
                                      frame.stream, frame.record.frame_id, band, row, released,
                                      frame.band_cycle[band], latency));
          if (latency > worst_latency) worst_latency = latency;
        end else begin
          latency = frame.band_cycle[band] - frame.start_cycle;
          if (latency > worst_start_latency) worst_start_latency = latency;
        end
      end
    endfunction

    function longint written_total();
      return mem.write_bytes[0] + mem.write_bytes[1] + mem.write_bytes[2] + mem.write_bytes[3];
    endfunction

    // REGISTER BLOCK
    function void clear_registers();
      irq_status = '0;
      irq_enable = '0;
      irq_expected = 0;
      irq_known = 0;
      foreach (done_count[n]) begin
        done_count[n] = 0;
        dropped_count[n] = 0;
        skipped_count[n] = 0;
        clamp_events[n] = 0;
        last_error[n] = 0;
      end
      gap_count = 0;
      early_count = 0;
      giveup_count = 0;
      read_snapshot_valid = 0;
    endfunction

    // The prediction of a register in the current cycle; known is clear for registers that are
    // not predicted here, and mask leaves out fields that are not.
    function bit [31:0] predicted_register(bit [11:0] addr, output bit known, output bit [31:0] mask);
      int n, offset;
      known = 1;
      mask = '1;
      if (addr == REG_IRQ_STATUS) return 32'(irq_status);
      if (addr == REG_IRQ_ENABLE) return 32'(irq_enable);
      if (addr == REG_GAP_COUNT) return gap_count;
      if (addr == REG_EARLY_COUNT) return early_count;
      if (addr == REG_GIVEUP_COUNT) return giveup_count;
      if (addr >= STM_STATUS_BASE && addr < STM_STATUS_BASE + 4 * STATUS_SPAN) begin
        n = (int'(addr) - int'(STM_STATUS_BASE)) / STATUS_SPAN;
        offset = (int'(addr) - int'(STM_STATUS_BASE)) % STATUS_SPAN;
        case (offset)
          // The state field shows the scheduler's state, which is not predicted.
          ST_STATUS: begin
            mask = 32'hFFFF_FFFC;
            return {20'h0, 4'(last_error[n]), 8'h0};
          end
          ST_DONE: return done_count[n];
          ST_DROPPED: return dropped_count[n];
          ST_SKIPPED: return skipped_count[n];
          ST_CLAMPED: return clamp_events[n];
          default: ;
        endcase
      end
      known = 0;
      return '0;
    endfunction

    // One clock edge seen by the register block: the APB phase of the ending cycle, its events
    // and o_irq. Status bits and counters change at the edge that ends the event's cycle, a W1C
    // write at the edge that ends its access phase, and o_irq follows one cycle later.
    bit [11:0] snapshot_addr;
    bit        snapshot_known;
    bit [31:0] snapshot_mask;

    function void on_register_cycle(bit psel, bit penable, bit pwrite, bit [11:0] paddr,
                                    bit [31:0] pwdata, bit [3:0] pstrb, bit pready,
                                    bit [31:0] prdata, logic irq,
                                    stream_event_t events[NUM_STREAMS],
                                    logic clamp[NUM_STREAMS], logic gap, logic early,
                                    logic late);
      bit [9:0] set, clear;
      bit [31:0] lanes;
      bit access_done;
      if (irq_known) begin
        irq_checks++;
        if (irq !== irq_expected) begin
          irq_mismatches++;
          if (irq_mismatches <= 5)
            kv_report::error($sformatf("cycle %0d o_irq %b, expected %b (IRQ_STATUS 0x%03h, IRQ_ENABLE 0x%03h a cycle before)",
                                       cycle, irq, irq_expected, irq_status, irq_enable));
          else kv_report::check(0, "");
        end else kv_report::check(1, "");
      end

      // Read data is the contents of the setup cycle, or of the last cycle of a wait.
      access_done = psel && penable && pready;
      if (psel && !access_done) begin
        snapshot_addr = paddr;
        read_snapshot = predicted_register(paddr, snapshot_known, snapshot_mask);
        read_snapshot_valid = 1;
      end
      if (access_done && !pwrite && read_snapshot_valid && snapshot_addr == paddr && snapshot_known) begin
        register_reads++;
        kv_report::check((prdata & snapshot_mask) == (read_snapshot & snapshot_mask),
                         $sformatf("cycle %0d read of 0x%03h returned 0x%08h, expected 0x%08h (mask 0x%08h)",
                                   cycle, paddr, prdata, read_snapshot, snapshot_mask));
      end
      if (access_done) read_snapshot_valid = 0;

      irq_expected = |(irq_status & irq_enable);
      irq_known = 1;

      lanes = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
      clear = '0;
      if (access_done && pwrite && paddr == REG_IRQ_STATUS) clear = 10'(pwdata & lanes);
      if (access_done && pwrite && paddr == REG_IRQ_ENABLE)
        irq_enable = 10'((32'(irq_enable) & ~lanes) | (pwdata & lanes));
      set = '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (events[n].frame_done === 1'b1) begin
          set[n] = 1'b1;
          done_count[n]++;
        end
        if (events[n].frame_dropped === 1'b1) begin
          set[4+n] = 1'b1;
          dropped_count[n]++;
          last_error[n] = int'(events[n].error);
        end
        if (events[n].frame_skipped === 1'b1) skipped_count[n]++;
        if (clamp[n] === 1'b1) clamp_events[n]++;
      end
      if (gap === 1'b1) begin
        set[8] = 1'b1;
        gap_count++;
      end
      if (early === 1'b1) early_count++;
      if (late === 1'b1) begin
        set[9] = 1'b1;
        giveup_count++;
      end
      for (int b = 0; b < 10; b++) if (set[b] && clear[b]) race_seen[b]++;
      irq_status = (irq_status & ~clear) | set;
    endfunction

    function void summary();
      kv_report::note($sformatf("orientation answers %0d, worst %.2e degree", answers, worst_orient));
      kv_report::note($sformatf("smoother outputs %0d, worst %.2e, clamped %0d %0d %0d %0d", fo_count,
                                worst_smooth, clamp_count[0], clamp_count[1], clamp_count[2],
                                clamp_count[3]));
      kv_report::note($sformatf("queries that gave up %0d, answers before the oldest entry %0d",
                                give_ups, early_answers));
      kv_report::note($sformatf("vertices %0d, worst %.4f pixel (own orientation), %.4f pixel (design answers)",
                                vertices, worst_vertex, worst_vertex_answers));
      kv_report::note($sformatf("output frames checked %0d %0d %0d %0d, samples off by one LSB %0d",
                                frames_checked[0], frames_checked[1], frames_checked[2],
                                frames_checked[3], sample_mismatch_1lsb));
      kv_report::note($sformatf("samples off by one away from a rounding boundary %0d, samples near one %0d, worst plane mean difference %.5f LSB",
                                off_far_total, near_total, worst_mean_diff));
      if (band_checks)
        kv_report::note($sformatf("bands checked %0d %0d %0d %0d", bands_verified[0], bands_verified[1],
                                  bands_verified[2], bands_verified[3]));
      kv_report::note($sformatf("reads above the released count of the frame being written %0d",
                                record_row_faults));
      kv_report::note($sformatf("o_irq compared in %0d cycles, %0d mismatches; %0d register reads predicted",
                                irq_checks, irq_mismatches, register_reads));
    endfunction
  endclass

endpackage
