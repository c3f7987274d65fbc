// Scoreboard: compares the observation points and the output memory with the reference model.
package kv_sb_pkg;

  import kv_pkg::*;
  import kv_bfm_pkg::*;
  import kv_reg_pkg::*;
  import kv_pixel_pkg::*;
  import kv_frame_io_pkg::*;
  import kv_geom_pkg::*;

  localparam int QUERY_LATENCY = 56;  // Q_LAT of Orientation, Queries

  // late-latch cover points
  localparam int LL_COVER_POINTS = 9;
  localparam int LLC_EXTRAPOLATED = 0;  // inside the span limit
  localparam int LLC_SPAN_LIMITED = 1;
  localparam int LLC_GIVE_UP = 2;  // an extrapolating request that gave up
  localparam int LLC_H_BINDS = 3;  // H(j) is the horizon of a following row
  localparam int LLC_LATCH_BINDS = 4;  // t_scan(j) - ll_lead is, or the frame re-reads
  localparam int LLC_BUDGET = 5;  // a row's turn held at the budget
  localparam int LLC_CLAMP_EIS_OFF = 6;  // the smoother clamped with stabilization off
  localparam int LLC_TOGGLE = 7;  // a frame whose ll_en differs from the stream's last
  localparam int LLC_REREAD = 8;
  localparam real ORIENT_LIMIT_DEG = 0.01;
  localparam real SMOOTH_LIMIT = 1.0 / 16777216.0;  // 2^-24
  localparam longint VERTEX_LIMIT = 16;  // 1/16 pixel in 1/256 units
  localparam longint MOVED_LIMIT = 33;  // a row that the row limit moves, 1/256 units
  localparam longint LINE_UNIT = 64'sd1 << 24;  // 1/256 pixel in line-point units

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

    // late latch
    longint         event_stamp;  // expected stamp of the event that began the frame
    bit             event_known;
    bit             reread;  // the event took the last complete frame of the source
    quat_r          q_scan;
    bit [127:0]     smoother_answers[$];  // port-0 answers of the frame, in order
    int             smoother_queries;
    int             budget_rows_min;  // rows whose turn was clamped, and those that may be
    int             budget_rows_max;
    longint         row_budget;  // of the real values, units of 2^-20 rad
    longint         row_budget_low;  // least that the design may take
    kv_mesh_grid    model_grid;  // the model's vertices of a late-latch frame
    int             vertices_outside;  // vertices beyond the source edges
    real            worst_outside;
    longint         row_stored[17];  // cycle of each vertex row's last vertex

    // row limit, each row solved once at its first vertex
    bit             row_solved[17];
    bit             row_answered[17];  // every column had its two answers
    row_limit_t     row_limit[17];  // of the solve with the model's history
    row_limit_t     answer_limit[17];  // of the solve with the design's answers
    kv_mesh_grid    limit_grid;  // rows as the model stores them
    kv_mesh_grid    answer_grid;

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

  // WAY AND RESERVE CLAIMS
  // Frames, Ways and MSHR reserves, followed at the level of commits, frame begins, frame ends
  // and refusals. Tests tell it of every commit. A begin takes the pending bank when the frame
  // runs with it and the active bank otherwise, and aborts are not followed.
  class kv_way_model;
    localparam int MSHRS = 128;
    kv_stream_config active[4];
    kv_stream_config pending[4];
    bit              pending_legal[4];  // the pending bank passes every field rule
    bit [7:0]        held[4];
    bit              blocked[4];  // refused, until the next commit
    bit              busy[4];  // a frame runs or drains
    int              refusals[4];
    int              begins[4];
    int              faults = 0;
    int              checks = 0;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (held[n]) begin
        active[n] = null;
        pending[n] = null;
        pending_legal[n] = 0;
        held[n] = '0;
        blocked[n] = 0;
        busy[n] = 0;
        refusals[n] = 0;
        begins[n] = 0;
      end
    endfunction

    function kv_way_model copy();
      kv_way_model other;
      other = new this;
      return other;
    endfunction

    function bit disabled(int n);
      return active[n] == null || !active[n].enable || (pending[n] != null && !pending[n].enable);
    endfunction

    // Claims outside a handover. In its handover a stream claims the whole mask and the reserve of
    // the bank it applies, which the model does not time, so a refusal is also accepted when that
    // larger claim explains it.
    function bit [7:0] handover_way_claim(int n);
      if (blocked[n] || busy[n] || next_bank(n) == null || !next_bank(n).enable) return way_claim(n);
      return way_claim(n) | next_bank(n).way_mask;
    endfunction

    function int handover_reserve_claim(int n);
      if (blocked[n] || busy[n] || next_bank(n) == null || !next_bank(n).enable) return reserve_claim(n);
      return (next_bank(n).mshr_reserve > reserve_claim(n)) ? next_bank(n).mshr_reserve : reserve_claim(n);
    endfunction

    // Held ways between frames, cut as the pending bank and a refusal allow.
    function void cut(int n);
      if (busy[n]) return;
      if (blocked[n] || active[n] == null || !active[n].enable) held[n] = '0;
      else if (pending[n] != null) held[n] &= pending[n].way_mask;
    endfunction

    function bit [7:0] way_claim(int n);
      if (blocked[n] || disabled(n)) return '0;
      return (pending[n] != null) ? (held[n] & pending[n].way_mask) : held[n];
    endfunction

    function int reserve_claim(int n);
      if (blocked[n] || disabled(n)) return 0;
      if (pending[n] != null && pending[n].mshr_reserve < active[n].mshr_reserve)
        return pending[n].mshr_reserve;
      return active[n].mshr_reserve;
    endfunction

    function void commit(int n, kv_stream_config cfg, bit legal);
      pending[n] = cfg;
      pending_legal[n] = legal;
      blocked[n] = 0;
      cut(n);
    endfunction

    // The bank that the next handover of stream n applies.
    function kv_stream_config next_bank(int n);
      return (pending[n] != null) ? pending[n] : active[n];
    endfunction

    // Why the handover of stream n with a bank is refused, or an empty string. With wide set the
    // other streams count with their handover claims.
    function string refusal(int n, kv_stream_config cfg, bit wide = 0);
      int sum;
      if (cfg == pending[n] && !pending_legal[n]) return "field rule";
      sum = cfg.mshr_reserve;
      for (int m = 0; m < 4; m++) begin
        bit [7:0] claim;
        if (m == n) continue;
        claim = wide ? handover_way_claim(m) : way_claim(m);
        if ((cfg.way_mask & claim) != 0)
          return $sformatf("ways 0x%02h meet the claim 0x%02h of stream %0d", cfg.way_mask, claim, m);
        sum += wide ? handover_reserve_claim(m) : reserve_claim(m);
      end
      if (sum > MSHRS) return $sformatf("reserve %0d with the claims of the others is %0d",
                                        cfg.mshr_reserve, sum);
      return "";
    endfunction

    function string expect_handover(int n);
      if (next_bank(n) == null) return "no bank";
      return refusal(n, next_bank(n));
    endfunction

    // Ways that another stream holds now.
    function bit [7:0] held_by_others(int n);
      bit [7:0] ways = '0;
      for (int m = 0; m < 4; m++) if (m != n) ways |= held[m];
      return ways;
    endfunction

    function void granted(int n, kv_stream_config cfg);
      if (pending[n] != null && cfg == pending[n]) pending[n] = null;
      active[n] = cfg;
      held[n] = cfg.way_mask;
      busy[n] = 1;
      begins[n]++;
    endfunction

    function void refused(int n);
      blocked[n] = 1;
      held[n] = '0;
      refusals[n]++;
    endfunction

    function void ended(int n);
      busy[n] = 0;
      cut(n);
    endfunction

    // A frame begin seen at o_frame_start: the bank must pass the claim rules and take no way
    // that another stream holds.
    function void began(int n, kv_stream_config cfg, longint cycle);
      string why;
      bit [7:0] others;
      why = refusal(n, cfg);
      others = held_by_others(n);
      checks++;
      if (why != "" || (cfg.way_mask & others) != 0) begin
        faults++;
        kv_report::error($sformatf("cycle %0d stream %0d began on ways 0x%02h with other streams holding 0x%02h%s",
                                   cycle, n, cfg.way_mask, others, (why == "") ? "" : {", but ", why}));
      end else kv_report::check(1, "");
      granted(n, cfg);
    endfunction

    // A frame_dropped event. Without a frame it is a refusal at the check or the handover, which
    // the bank must deserve.
    function void dropped(int n, int code, longint cycle);
      string why;
      if (busy[n]) begin
        ended(n);
        return;
      end
      checks++;
      why = (next_bank(n) == null) ? "" : refusal(n, next_bank(n), 1);
      if (code != int'(ERR_CONFIG) || why == "") begin
        faults++;
        kv_report::error($sformatf("cycle %0d stream %0d dropped with error %0d and no frame, model %s",
                                   cycle, n, code, (why == "") ? "expects no refusal" : why));
      end else kv_report::check(1, "");
      refused(n);
    endfunction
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
    kv_way_model       ways;  // claim rules, when a test follows them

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
    int            early_discards = 0;  // samples accepted below the group delay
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

    // Late latch. ll_checks adds the checks of late latch that also hold with ll_en clear, which
    // the tests written before late latch leave out.
    bit            ll_checks = 0;
    longint        trigger_timebase[4][longint];  // timebase of each trigger's port cycle
    longint        span_cycles[$];  // cycles of answers with span_limited
    int            extrapolated_answers = 0;
    int            budget_min[4];
    int            budget_max[4];
    int            outside_vertices = 0;
    int            limited_rows = 0;  // rows that the model's row limit moved
    int            line_rows = 0;  // stored rows whose line points were checked
    int            ambiguous_rows = 0;  // rows whose branch the design may take the other way
    real           worst_outside = 0.0;
    real           worst_extrap = 0.0;
    int            extrap_dump = 0;  // SciPy dump of the design's extrapolated answers
    int            ll_cover[LL_COVER_POINTS];  // times each late-latch cover point was seen
    bit            active_ll[4];  // ll_en of each stream's last frame
    bit            active_ll_known[4];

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
        budget_min[n] = 0;
        budget_max[n] = 0;
      end
      foreach (ll_cover[k]) ll_cover[k] = 0;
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
      early_discards = 0;
      if (ways != null) ways.reset();
      span_cycles.delete();
      foreach (budget_min[n]) begin
        budget_min[n] = 0;
        budget_max[n] = 0;
      end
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
        // A sample accepted while the timebase is still below the group delay would be stamped
        // past 2^64. It is discarded with a gap event and does not become prev.
        if (unsigned'(sample.stamp) < unsigned'(orient.group_delay)) begin
          orient.gaps++;
          orient.discarded++;
          early_discards++;
          imu_fed++;
          continue;
        end
        orient.add_sample(sample.stamp, sample.raw, sample.count);
        if (extrap_dump != 0)
          $fdisplay(extrap_dump, "S %s %0d %0d %0d %0d", kv_report::test_name,
                    sample.stamp - orient.group_delay, sample.raw[0] - orient.bias[0],
                    sample.raw[1] - orient.bias[1], sample.raw[2] - orient.bias[2]);
        imu_fed++;
      end
    endfunction

    // ORIENTATION QUERIES
    function void on_query(int port, orient_req_t req);
      kv_query query;
      // A requester that did not give up must have seen the history reach its horizon.
      if (req.give_up) give_ups++;
      else if (req.extrapolate === 1'b1)
        kv_report::check(unsigned'(newest_stamp[req.source]) > unsigned'(longint'(req.horizon)),
                         $sformatf("port %0d extrapolated query with horizon %0d raised at newest stamp %0d without give_up",
                                   port, req.horizon, newest_stamp[req.source]));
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
      seen = from_q30(rsp.q);
      if (query.req.extrapolate === 1'b1) begin
        check_extrapolated(port, query, rsp, seen);
        early = rsp.before_oldest;
      end else begin
        expected = orient.query(query.req.source, query.req.time_stamp, query.req.horizon,
                                query.newest, early, late);
        error = angle_deg(expected, seen);
        if (error > worst_orient) worst_orient = error;
        kv_report::check(error <= ORIENT_LIMIT_DEG,
                         $sformatf("port %0d answer at time %0d is %.5f degree from the model",
                                   port, query.req.time_stamp, error));
        kv_report::check(rsp.before_oldest == early && rsp.after_newest == late,
                         $sformatf("port %0d flags before %0d after %0d, model %0d %0d", port,
                                   rsp.before_oldest, rsp.after_newest, early, late));
        if (ll_checks)
          kv_report::check(rsp.extrapolated === 1'b0 && rsp.span_limited === 1'b0,
                           $sformatf("port %0d answer to a plain query has extrapolated %b span_limited %b",
                                     port, rsp.extrapolated, rsp.span_limited));
      end
      if (early) early_answers++;
      answers++;
      if (port == 0 && query.req.tag < 4 && current[query.req.tag] != null)
        current[query.req.tag].smoother_answers.push_back(rsp.q);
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

    // An extrapolated answer against the model's step from the same history view, within the
    // orientation limit plus the bound of Orientation, Accuracy in angle. The flags are exact.
    function void check_extrapolated(int port, kv_query query, orient_rsp_t rsp, quat_r seen);
      quat_r expected;
      bit early, late, extrapolated, limited;
      real error, ratio, bound;
      int e;
      longint h;
      h = longint'(query.req.horizon);
      expected = orient.query_ll(query.req.source, query.req.time_stamp, h, query.newest, 1,
                                 query.req.give_up, longint'(query.req.span_limit), early, late,
                                 extrapolated, limited);
      ratio = 0.0;
      if (extrapolated) begin
        e = orient.interval_at(h, kv_orient_model::oldest_index(query.newest), query.newest);
        ratio = real'(limited ? longint'(query.req.span_limit) : longint'(query.req.time_stamp) - h) /
            real'(orient.stamp[e+1] - orient.stamp[e]);
        extrapolated_answers++;
        ll_cover[limited ? LLC_SPAN_LIMITED : LLC_EXTRAPOLATED]++;
        if (extrap_dump != 0) begin
          quat_r q_e, q_e1;
          q_e = orient.entry(query.req.source, e);
          q_e1 = orient.entry(query.req.source, e + 1);
          $fdisplay(extrap_dump, "D %s %0d %0d %0d %0d %0d %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e %.17e",
                    kv_report::test_name, longint'(query.req.time_stamp) - h, h, query.req.time_stamp,
                    orient.stamp[e], orient.stamp[e+1], q_e.w, q_e.x, q_e.y, q_e.z, q_e1.w, q_e1.x,
                    q_e1.y, q_e1.z, seen.w, seen.x, seen.y, seen.z);
        end
      end
      bound = ORIENT_LIMIT_DEG + 4.0 * (1.0 / 67108864.0 + (2.0 + ratio) / 536870912.0) * 180.0 / PI;
      error = angle_deg(expected, seen);
      if (error > worst_extrap) worst_extrap = error;
      kv_report::check(error <= bound,
                       $sformatf("port %0d extrapolated query at %0d from horizon %0d: %.5f degree from the model, bound %.5f",
                                 port, query.req.time_stamp, h, error, bound));
      kv_report::check(rsp.extrapolated === extrapolated && rsp.span_limited === limited &&
                       rsp.before_oldest === early && rsp.after_newest === late,
                       $sformatf("port %0d flags extrapolated %b limited %b before %b after %b, model %0d %0d %0d %0d",
                                 port, rsp.extrapolated, rsp.span_limited, rsp.before_oldest,
                                 rsp.after_newest, extrapolated, limited, early, late));
      if (rsp.span_limited === 1'b1) span_cycles.push_back(cycle);
      if (query.req.give_up) ll_cover[LLC_GIVE_UP]++;
    endfunction

    // SPAN_COUNT read in a window: at least the answers flagged four cycles before the setup
    // phase, at most those flagged by the end of the access.
    function bit span_count_fits(int value, longint setup_cycle, longint end_cycle);
      int low, high;
      low = 0;
      high = 0;
      foreach (span_cycles[k]) begin
        if (span_cycles[k] <= setup_cycle - 4) low++;
        if (span_cycles[k] <= end_cycle) high++;
      end
      return value >= low && value <= high;
    endfunction

    // Smoother query fields follow from the frame record. With late latch the frame makes two
    // queries, at the exposure midpoint and at the scan-out of vertex row 0.
    function void check_frame_query(orient_req_t req);
      int n;
      longint time_stamp, horizon;
      n = req.tag;
      if (n > 3 || current[n] == null) begin
        kv_report::error($sformatf("smoother query with tag %0d for no running frame", n));
        return;
      end
      time_stamp = current[n].record.sof_stamp + (current[n].src.exposure >> 1);
      horizon = minus_lead(time_stamp, longint'(current[n].cfg.lead));
      current[n].smoother_queries++;
      if (current[n].cfg.ll_en) begin
        longint t_scan0, latch;
        int k;
        k = current[n].smoother_queries;
        t_scan0 = current[n].event_stamp + longint'(current[n].cfg.ll_offset);
        latch = minus_lead(t_scan0, longint'(current[n].cfg.ll_lead));
        if (current[n].reread || unsigned'(latch) < unsigned'(horizon)) horizon = latch;
        // The exposure query is held at the horizon, the scan-out query extrapolated.
        kv_report::check(k <= 2 && req.source == current[n].cfg.source &&
                         req.time_stamp == ((k == 1) ? time_stamp : t_scan0) &&
                         req.horizon == horizon && req.extrapolate === (k == 2) &&
                         req.span_limit == current[n].cfg.ll_span,
                         $sformatf("late-latch smoother query %0d of stream %0d: source %0d time %0d horizon %0d extrapolate %b span %0d, expected %0d %0d %0d %0d %0d",
                                   k, n, req.source, req.time_stamp, req.horizon, req.extrapolate,
                                   req.span_limit, current[n].cfg.source,
                                   (k == 1) ? time_stamp : t_scan0, horizon, k == 2,
                                   current[n].cfg.ll_span));
        return;
      end
      if (ll_checks)
        kv_report::check(req.extrapolate === 1'b0 && current[n].smoother_queries == 1,
                         $sformatf("smoother query %0d of stream %0d with late latch off, extrapolate %b",
                                   current[n].smoother_queries, n, req.extrapolate));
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
      quat_r q_m, q_v, q_p, best;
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
      cfg.crop_known = 1;
      cfg.crop_x = frame.cfg.crop_x_real();
      cfg.crop_y = frame.cfg.crop_y_real();
      cfg.cx = frame.src.cx_real();
      cfg.cy = frame.src.cy_real();
      for (int k = 0; k < 8; k++) cfg.coef[k] = real'(frame.cfg.smooth_coef[k]) / 65536.0;
      cfg = frame.cfg.with_lens_margin(frame.src, cfg);
      q_p = q_m;
      if (frame.cfg.ll_en) begin
        q_p = from_q30(fo.q_scan);
        frame.q_scan = q_p;
        cfg.ll_en = 1;
        cfg = kv_smoother_model::with_row_budget(frame.cfg.ll_budget, cfg);
        kv_smoother_model::row_budget(frame.cfg.ll_budget, cfg, frame.row_budget,
                                      frame.row_budget_low);
        kv_report::check(fo.row_budget >= frame.row_budget_low && fo.row_budget <= frame.row_budget,
                         $sformatf("stream %0d row budget %0d, model %0d to %0d (ll_budget %0d)", n,
                                   fo.row_budget, frame.row_budget_low, frame.row_budget,
                                   frame.cfg.ll_budget));
        kv_report::check(frame.smoother_answers.size() == 2 &&
                         fo.q_scan == frame.smoother_answers[1] &&
                         fo.q_frame == frame.smoother_answers[0],
                         $sformatf("stream %0d q_frame and q_scan are not the answers of its two queries (%0d answers)",
                                   n, frame.smoother_answers.size()));
      end else if (ll_checks)
        kv_report::check(fo.q_scan === '0 && fo.row_budget === '0,
                         $sformatf("stream %0d q_scan %h row budget %0d with late latch off", n,
                                   fo.q_scan, fo.row_budget));
      best_error = 1.0e9;
      best_clamped = 0;
      best = q_m;
      best_ref = identity();
      best_ref_valid = 0;
      // Near a table step or the clamp point either decision is allowed, and with the rooms of
      // a row budget every clamp outcome of their band.
      for (int choice = 0; choice < ((cfg.ll_room_slack > 0.0) ? 8192 : 4); choice++) begin
        bit clamped, valid, near_index, near_clamp, ref_valid;
        quat_r candidate, ref_next;
        real error;
        candidate = smoother.step_ll(n, q_m, q_p, cfg, 0, choice, clamped, valid, near_index,
                                     near_clamp, ref_next, ref_valid);
        if (!valid) break;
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
      if (fo.clamped && frame.cfg.ll_en && !frame.cfg.eis_en) ll_cover[LLC_CLAMP_EIS_OFF]++;
      smoother.accept(n, q_v, best_ref, best_ref_valid, frame.cfg.ll_en);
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
      if (ways != null) ways.began(n, frame.cfg, cycle);
      kv_report::check(record.running == 1'b0 || record.running == 1'b1, "frame record known");
      kv_report::check(record.frame_id == 8'(frames_begun[n]),
                       $sformatf("stream %0d frame_id %0d, expected %0d", n, record.frame_id,
                                 frames_begun[n] % 256));
      kv_report::check(record.dst_buf == 2'(frames_begun[n] % frame.cfg.dst_count),
                       $sformatf("stream %0d dst_buf %0d, expected %0d", n, record.dst_buf,
                                 frames_begun[n] % frame.cfg.dst_count));
      check_source_record(n, record, frame.src);
      check_source_choice(n, frame);
      expect_event_stamp(n, frame);
      frames_begun[n]++;
      // A new frame of a buffer starts its byte accounting afresh.
      clear_output_counts(frame);
    endfunction

    // The stamp of the event that began the frame: the SOF stamp, or the timebase of the
    // trigger's port cycle (Frames, Start-of-frame events).
    // A trigger frame re-reads when the frame it took is not the one being written at the
    // trigger, as check_source_choice found it.
    function void expect_event_stamp(int n, kv_frame_state frame);
      frame.event_known = 0;
      frame.reread = 0;
      frame.event_stamp = longint'(frame.record.sof_stamp);
      if (frame.cfg.ext_trigger) begin
        longint pulse;
        int writing;
        kv_producer prod;
        pulse = -1;
        for (int k = 0; k < triggers.pulses[n].size(); k++)
          if (triggers.pulses[n][k] <= cycle - 3) pulse = triggers.pulses[n][k];
        if (pulse < 0 || !trigger_timebase[n].exists(pulse)) begin
          if (ll_checks || frame.cfg.ll_en)
            kv_report::error($sformatf("stream %0d began on a trigger whose timebase was not seen", n));
          return;
        end
        frame.event_stamp = trigger_timebase[n][pulse];
        prod = producer[frame.cfg.source];
        writing = -1;
        foreach (prod.frames[k]) if (prod.frames[k].sof_cycle <= pulse && !prod.frames[k].lost) writing = k;
        frame.reread = writing < 0 || !(prod.frames[writing].buffer == frame.record.src_buf &&
                                        64'(prod.frames[writing].stamp) == frame.record.sof_stamp);
      end
      frame.event_known = 1;
      if (frame.cfg.ll_en && frame.reread) ll_cover[LLC_REREAD]++;
      if (active_ll_known[n] && active_ll[n] != frame.cfg.ll_en) ll_cover[LLC_TOGGLE]++;
      active_ll[n] = frame.cfg.ll_en;
      active_ll_known[n] = 1;
      if (ll_checks || frame.cfg.ll_en)
        kv_report::check(longint'(frame.record.event_stamp) == frame.event_stamp &&
                         frame.record.reread === frame.reread,
                         $sformatf("stream %0d frame %0d event stamp %0d reread %b, expected %0d %0d", n,
                                   frame.record.frame_id, frame.record.event_stamp, frame.record.reread,
                                   frame.event_stamp, frame.reread));
    endfunction

    function void on_trigger(int n, longint port_cycle, longint timebase);
      trigger_timebase[n][port_cycle] = timebase;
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
      cfg.width = frame.src.width;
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
      cfg.eis_en = frame.cfg.eis_en;
      if (frame.cfg.ll_en) begin
        cfg.ll_en = 1;
        cfg.ll_reread = frame.reread;
        cfg.event_stamp = frame.event_stamp;
        cfg.ll_offset = longint'(frame.cfg.ll_offset);
        cfg.ll_step = frame.cfg.ll_step;
        cfg.ll_lead = frame.cfg.ll_lead;
        cfg.ll_span = frame.cfg.ll_span;
        cfg.ll_budget = frame.row_budget;
        cfg.ll_budget_low = frame.row_budget_low;
      end
      return cfg;
    endfunction

    function void on_vertex(mesh_wr_t wr);
      kv_frame_state frame;
      mesh_cfg_t cfg;
      longint xs, ys, horizon;
      real xr, yr;
      int i, j;
      bit queries, give_up;
      quat_r q_row, q_row_answers;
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
      horizon = kv_mesh_model::row_horizon(cfg, j);
      if (cfg.ll_en && i == 0)
        ll_cover[(horizon == kv_mesh_model::horizon(cfg, j)) ? LLC_H_BINDS : LLC_LATCH_BINDS]++;
      kv_report::check(wr.horizon == 64'(horizon),
                       $sformatf("stream %0d vertex row %0d horizon %0d, expected %0d", wr.stream,
                                 j, wr.horizon, horizon));
      kv_report::check(!frame.grid.seen[j][i],
                       $sformatf("stream %0d vertex (%0d, %0d) written twice", wr.stream, i, j));
      frame.grid.vx[j][i] = longint'(wr.vtx.x);
      frame.grid.vy[j][i] = longint'(wr.vtx.y);
      frame.grid.seen[j][i] = 1;
      queries = frame.cfg.rs_en;
      give_up = 0;
      q_row = frame.q_virtual;
      q_row_answers = frame.q_virtual;
      if (cfg.ll_en) begin
        queries = kv_mesh_model::row_queries(cfg, frame.cfg.rs_en);
        if (kv_mesh_model::own_camera(cfg) &&
            !row_camera(frame, cfg, i, j, horizon, q_row, q_row_answers, give_up))
          return;
        if (frame.cfg.rs_en && !kv_mesh_model::own_camera(cfg)) begin
          string key;
          key = $sformatf("%0d:%0d", horizon, i);
          if (mesh_answers.exists(key) && mesh_answers[key].size() > 0)
            give_up = mesh_answers[key][0].req.give_up;
        end
      end

      // Solve with the model's own orientation history, seen as the design's query saw it. With
      // rs_en the row limit needs the whole row, so the row is solved at its first vertex.
      if (frame.cfg.rs_en) begin
        if (!frame.row_solved[j]) solve_limit_row(frame, cfg, j, horizon, q_row, q_row_answers, give_up);
        xs = frame.limit_grid.vx[j][i];
        ys = frame.limit_grid.vy[j][i];
      end else kv_mesh_model::project(cfg, q_row, frame.q_frame, i, j, xs, ys, xr, yr);
      // A row whose branch the two solves may decide differently is held by its line points
      // alone, in check_row_lines.
      if (!frame.cfg.rs_en) check_vertex(wr, xs, ys, VERTEX_LIMIT, "model", worst_vertex);
      else if (!frame.row_limit[j].ambiguous)
        check_vertex(wr, xs, ys, limit_near(cfg, frame.row_limit[j]) ? MOVED_LIMIT : VERTEX_LIMIT,
                     "model", worst_vertex);
      if (cfg.ll_en) begin
        note_outside(frame, wr);
        if (frame.model_grid == null) begin
          frame.model_grid = new();
          frame.model_grid.clear();
        end
        frame.model_grid.vx[j][i] = xs;
        frame.model_grid.vy[j][i] = ys;
        frame.model_grid.seen[j][i] = 1;
      end
      if (i == 32) frame.row_stored[j] = cycle;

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
          if (cfg.ll_en || ll_checks)
            kv_report::check(answer.req.extrapolate === cfg.ll_en &&
                             (!cfg.ll_en || answer.req.span_limit == cfg.ll_span),
                             $sformatf("stream %0d vertex (%0d, %0d) query %0d: extrapolate %b span %0d",
                                       wr.stream, i, j, k, answer.req.extrapolate,
                                       answer.req.span_limit));
        end
        if (mesh_answers[key].size() == 0) mesh_answers.delete(key);
        if (frame.row_answered[j] && !frame.answer_limit[j].ambiguous)
          check_vertex(wr, frame.answer_grid.vx[j][i], frame.answer_grid.vy[j][i],
                       limit_near(cfg, frame.answer_limit[j]) ? MOVED_LIMIT : VERTEX_LIMIT,
                       "solve with its answers", worst_vertex_answers);
        if (i == 32) check_row_lines(frame, cfg, j);
      end
      if (!queries && cfg.ll_en) begin
        string key;
        key = $sformatf("%0d:%0d", horizon, i);
        kv_report::check(!mesh_answers.exists(key),
                         $sformatf("stream %0d late-latch row %0d without queries has answers", wr.stream, j));
      end
    endfunction

    function void check_vertex(mesh_wr_t wr, longint xs, longint ys, longint limit, string label,
                               inout real worst);
      longint dx, dy;
      dx = longint'(wr.vtx.x) - xs;
      dy = longint'(wr.vtx.y) - ys;
      if (dx < 0) dx = -dx;
      if (dy < 0) dy = -dy;
      if (real'(dx > dy ? dx : dy) / 256.0 > worst) worst = real'(dx > dy ? dx : dy) / 256.0;
      kv_report::check(dx <= limit && dy <= limit,
                       $sformatf("stream %0d vertex (%0d, %0d) in cycle %0d is (%0d, %0d), %s (%0d, %0d)",
                                 wr.stream, wr.vcol, wr.vrow, cycle, wr.vtx.x, wr.vtx.y, label,
                                 xs, ys));
    endfunction

    // A row that the model moves, or whose estimate-2 line lies within the moved-row tolerance of
    // a source edge, so that the design may move it where the model does not.
    static function bit limit_near(mesh_cfg_t cfg, row_limit_t limit);
      longint margin;
      if (limit.moved) return 1;
      margin = MOVED_LIMIT * LINE_UNIT;
      return limit.low[0] < kv_mesh_model::line_low() + margin ||
          limit.high[0] > kv_mesh_model::line_high(cfg.width) - margin ||
          limit.low[1] < kv_mesh_model::line_low() + margin ||
          limit.high[1] > kv_mesh_model::line_high(cfg.height) - margin;
    endfunction

    // Both solves of row j over all 33 columns, from the answers queued for the row, and the row
    // limit on each. Row 16 is limited against row 15 as the design stored it, so that its error
    // does not reach row 16 divided by wy.
    function void solve_limit_row(kv_frame_state frame, mesh_cfg_t cfg, int j, longint horizon,
                                  quat_r q_row, quat_r q_row_answers, bit camera_give_up);
      longint xs[33], ys[33], xa[33], ya[33], base_x[33], base_y[33], answer_x[33], answer_y[33];
      bit answered;
      if (frame.limit_grid == null) begin
        frame.limit_grid = new();
        frame.limit_grid.clear();
        frame.answer_grid = new();
        frame.answer_grid.clear();
      end
      answered = 1;
      for (int i = 0; i <= 32; i++) begin
        string key;
        real xr, yr;
        bit give_up, queued;
        key = $sformatf("%0d:%0d", horizon, i);
        queued = mesh_answers.exists(key) && mesh_answers[key].size() >= 2;
        give_up = camera_give_up;
        if (cfg.ll_en && !kv_mesh_model::own_camera(cfg))
          give_up = (mesh_answers.exists(key) && mesh_answers[key].size() > 0) ?
              mesh_answers[key][0].req.give_up : 1'b0;
        kv_mesh_model::project(cfg, q_row, frame.q_frame, i, j, xs[i], ys[i], xr, yr);
        for (int k = 1; k <= 2; k++) begin
          longint t;
          bit early, late, extrapolated, limited;
          quat_r q_m;
          int newest;
          newest = orient.index_at(longint'(newest_stamp[frame.cfg.source]));
          if (mesh_answers.exists(key) && mesh_answers[key].size() >= k)
            newest = mesh_answers[key][k-1].newest;
          t = kv_mesh_model::query_time(cfg, ys[i]);
          if (cfg.ll_en)
            q_m = orient.query_ll(frame.cfg.source, t, horizon, newest, 1, give_up, cfg.ll_span,
                                  early, late, extrapolated, limited);
          else q_m = orient.query(frame.cfg.source, t, horizon, newest, early, late);
          kv_mesh_model::project(cfg, q_row, q_m, i, j, xs[i], ys[i], xr, yr);
        end
        xa[i] = 0;
        ya[i] = 0;
        if (!queued) begin
          answered = 0;
          continue;
        end
        kv_mesh_model::project(cfg, q_row_answers, frame.q_frame, i, j, xa[i], ya[i], xr, yr);
        for (int k = 1; k <= 2; k++)
          kv_mesh_model::project(cfg, q_row_answers, mesh_answers[key][k-1].q, i, j, xa[i], ya[i],
                                 xr, yr);
      end
      for (int i = 0; i <= 32; i++) begin
        base_x[i] = frame.grid.vx[15][i];
        base_y[i] = frame.grid.vy[15][i];
        if (j == 16 && !frame.grid.seen[15][i]) begin
          kv_report::error($sformatf("stream %0d row 16 written before column %0d of row 15",
                                     frame.stream, i));
          base_x[i] = 0;
          base_y[i] = 0;
        end
      end
      kv_mesh_model::limit_row(cfg, j, xs, ys, base_x, base_y, frame.row_limit[j]);
      if (answered) kv_mesh_model::limit_row(cfg, j, xa, ya, base_x, base_y, frame.answer_limit[j]);
      for (int i = 0; i <= 32; i++) begin
        frame.limit_grid.vx[j][i] = xs[i];
        frame.limit_grid.vy[j][i] = ys[i];
        frame.limit_grid.seen[j][i] = 1;
        frame.answer_grid.vx[j][i] = xa[i];
        frame.answer_grid.vy[j][i] = ya[i];
        frame.answer_grid.seen[j][i] = answered;
      end
      frame.row_solved[j] = 1;
      frame.row_answered[j] = answered;
      if (frame.row_limit[j].moved) limited_rows++;
      if (frame.row_limit[j].ambiguous || (answered && frame.answer_limit[j].ambiguous)) begin
        ambiguous_rows++;
        kv_report::note($sformatf("stream %0d frame %0d row %0d: row limit branch within 1/8 pixel of the other one, vertices not compared",
                                  frame.stream, frame.record.frame_id, j));
      end
    endfunction

    // Rows of the design's grid, and of a solve's grid, for the line points of row j.
    function void grid_rows(kv_mesh_grid grid, int j, output longint xs[33], output longint ys[33],
                            output longint base_x[33], output longint base_y[33]);
      for (int i = 0; i <= 32; i++) begin
        xs[i] = grid.vx[j][i];
        ys[i] = grid.vy[j][i];
        base_x[i] = (j == 16) ? grid.vx[15][i] : 0;
        base_y[i] = (j == 16) ? grid.vy[15][i] : 0;
      end
    endfunction

    // Once row j is written, every line point of the design's stored row lies inside the source.
    function void check_row_lines(kv_frame_state frame, mesh_cfg_t cfg, int j);
      longint xs[33], ys[33], base_x[33], base_y[33], low[2], high[2];
      int last;
      last = kv_mesh_model::last_read_column(cfg);
      for (int i = 0; i <= last; i++)
        if (!frame.grid.seen[j][i] || (j == 16 && !frame.grid.seen[15][i])) begin
          kv_report::error($sformatf("stream %0d row %0d complete without column %0d", frame.stream,
                                     j, i));
          return;
        end
      grid_rows(frame.grid, j, xs, ys, base_x, base_y);
      line_rows++;
      kv_report::check(kv_mesh_model::line_inside(cfg, j, xs, ys, base_x, base_y, low, high),
                       $sformatf("stream %0d frame %0d row %0d as stored has line points from (%.4f, %.4f) to (%.4f, %.4f), outside the %0dx%0d source",
                                 frame.stream, frame.record.frame_id, j,
                                 real'(low[0]) / 2.0 ** 32, real'(low[1]) / 2.0 ** 32,
                                 real'(high[0]) / 2.0 ** 32, real'(high[1]) / 2.0 ** 32,
                                 cfg.width, cfg.height));
    endfunction

    // Camera of a late-latch row with stabilization off, from the model's own prediction at the
    // row's scan-out and from the design's answer to the row's tag-33 query. The answer stays
    // queued until the last vertex of the row, and the budget decision is counted once per row.
    function bit row_camera(kv_frame_state frame, mesh_cfg_t cfg, int i, int j, longint horizon,
                            output quat_r q_row, output quat_r q_row_answers, output bit give_up);
      string key;
      kv_answer answer;
      quat_r q_sj;
      bit early, late, extrapolated, limited, clamped, near;
      longint t_scan;
      q_row = frame.q_virtual;
      q_row_answers = frame.q_virtual;
      give_up = 0;
      key = $sformatf("%0d:%0d", horizon, 33);
      if (!mesh_answers.exists(key) || mesh_answers[key].size() == 0) begin
        kv_report::error($sformatf("stream %0d vertex (%0d, %0d) written without its scan-out query",
                                   frame.stream, i, j));
        return 0;
      end
      answer = mesh_answers[key][0];
      t_scan = kv_mesh_model::scan_time(cfg, j);
      give_up = answer.req.give_up;
      if (i == 0)
        kv_report::check(answer.req.source == frame.cfg.source && answer.req.time_stamp == t_scan &&
                         answer.req.extrapolate === 1'b1 && answer.req.span_limit == cfg.ll_span,
                         $sformatf("stream %0d row %0d scan-out query: source %0d time %0d extrapolate %b span %0d, expected time %0d span %0d",
                                   frame.stream, j, answer.req.source, answer.req.time_stamp,
                                   answer.req.extrapolate, answer.req.span_limit, t_scan, cfg.ll_span));
      q_sj = orient.query_ll(frame.cfg.source, t_scan, horizon, answer.newest, 1, give_up,
                             cfg.ll_span, early, late, extrapolated, limited);
      q_row = kv_mesh_model::row_camera(frame.q_virtual, frame.q_scan, q_sj, cfg.ll_budget, clamped,
                                        near, cfg.ll_budget_low);
      q_row_answers = kv_mesh_model::row_camera(frame.q_virtual, frame.q_scan, answer.q,
                                                cfg.ll_budget, clamped, near, cfg.ll_budget_low);
      if (i == 32) begin
        void'(mesh_answers[key].pop_front());
        if (mesh_answers[key].size() == 0) mesh_answers.delete(key);
        if (clamped && !near) frame.budget_rows_min++;
        if (clamped || near) frame.budget_rows_max++;
        if (clamped && !near) budget_min[frame.stream]++;
        if (clamped || near) budget_max[frame.stream]++;
        if (clamped) ll_cover[LLC_BUDGET]++;
      end
      return 1;
    endfunction

    // How long before its scan-out each band of a late-latch frame was written, a figure with no
    // target: the display scans cell row j from t_scan(j). The timebase of a cycle comes from the
    // SOF of the producer's first frame.
    function void scan_out_margin(kv_frame_state frame);
      mesh_cfg_t cfg;
      kv_producer prod;
      longint offset, worst;
      int cell_rows, worst_band;
      prod = producer[frame.cfg.source];
      if (prod.frames.size() == 0) return;
      offset = prod.frames[0].stamp + prod.exposure - prod.frames[0].sof_cycle;
      cfg = mesh_config(frame);
      cell_rows = int'(kv_mesh_model::cell_h(cfg));
      worst = 64'h7FFF_FFFF_FFFF_FFFF;
      worst_band = -1;
      for (int band = 0; band < frame.band_cycle.size(); band++) begin
        longint ahead;
        ahead = kv_mesh_model::scan_time(cfg, band * 16 / cell_rows) - (frame.band_cycle[band] + offset);
        if (ahead < worst) begin
          worst = ahead;
          worst_band = band;
        end
      end
      kv_report::note($sformatf("stream %0d frame %0d (%s): band %0d written %0d ticks before its scan-out, the least of the frame",
                                frame.stream, frame.record.frame_id,
                                frame.reread ? "re-read" : "following", worst_band, worst));
      // and how long after its horizon each vertex row was stored
      worst = 0;
      worst_band = -1;
      for (int j = 0; j <= 16; j++) begin
        longint after;
        after = frame.row_stored[j] + offset - kv_mesh_model::row_horizon(cfg, j);
        if (after > worst) begin
          worst = after;
          worst_band = j;
        end
      end
      kv_report::note($sformatf("stream %0d frame %0d: vertex row %0d stored %0d ticks after its horizon, the most of the frame",
                                frame.stream, frame.record.frame_id, worst_band, worst));
    endfunction

    // Vertices beyond the source edges, by the design's coordinates (DR-16 of the review).
    function void note_outside(kv_frame_state frame, mesh_wr_t wr);
      longint x, y, limit_x, limit_y;
      real beyond;
      x = longint'(wr.vtx.x);
      y = longint'(wr.vtx.y);
      limit_x = longint'(frame.src.width) * 256 - 128;
      limit_y = longint'(frame.src.height) * 256 - 128;
      beyond = 0.0;
      if (-128 - x > beyond * 256.0) beyond = (-128 - x) / 256.0;
      if (x - limit_x > beyond * 256.0) beyond = (x - limit_x) / 256.0;
      if (-128 - y > beyond * 256.0) beyond = (-128 - y) / 256.0;
      if (y - limit_y > beyond * 256.0) beyond = (y - limit_y) / 256.0;
      if (beyond > 0.0) begin
        frame.vertices_outside++;
        outside_vertices++;
      end
      if (beyond > frame.worst_outside) frame.worst_outside = beyond;
      if (beyond > worst_outside) worst_outside = beyond;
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
      if (frame.cfg.ll_en) scan_out_margin(frame);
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
        if (ways != null && events[n].frame_done === 1'b1) ways.ended(n);
        if (ways != null && events[n].frame_dropped === 1'b1) ways.dropped(n, int'(events[n].error), cycle);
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
      kv_report::note($sformatf("row limit: %0d rows moved by the model, %0d stored rows held inside at their line points, %0d rows not compared for an ambiguous branch",
                                limited_rows, line_rows, ambiguous_rows));
      if (ll_checks)
        kv_report::note($sformatf("extrapolated answers %0d, worst %.2e degree; vertices outside the source %0d, worst %.2f pixel; budget rows %0d to %0d %0d to %0d %0d to %0d %0d to %0d",
                                  extrapolated_answers, worst_extrap, outside_vertices, worst_outside,
                                  budget_min[0], budget_max[0], budget_min[1], budget_max[1],
                                  budget_min[2], budget_max[2], budget_min[3], budget_max[3]));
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
      if (ways != null)
        kv_report::note($sformatf("way model: %0d begins and refusals checked, %0d faults, refusals %0d %0d %0d %0d",
                                  ways.checks, ways.faults, ways.refusals[0], ways.refusals[1],
                                  ways.refusals[2], ways.refusals[3]));
    endfunction
  endclass

endpackage
