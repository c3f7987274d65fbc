// Port-only observation of the engine for gate-level runs, where no internal signal has a name.
package kv_gate_pkg;

  import kv_pkg::*;
  import kv_bfm_pkg::*;
  import kv_reg_pkg::*;
  import kv_pixel_pkg::*;
  import kv_geom_pkg::*;
  import kv_sb_pkg::*;

  // The scheduler raises frame_done two cycles after the writer reports the last block, and the
  // writer moves o_written_rows in the cycle it reports the block.
  localparam int DONE_DELAY = 2;

  // ONE WAITING START-OF-FRAME EVENT
  typedef struct {
    bit     valid;
    int     buffer;
    longint stamp;
  } sof_event_t;

  class kv_gate_monitor;
    kv_scoreboard  sb;
    kv_producer    producer[2];
    sof_event_t    waiting[NUM_STREAMS];
    longint        done_due[NUM_STREAMS];
    int            last_rows[NUM_STREAMS];
    longint        irq_high_cycles = 0;
    int            frames_predicted = 0;

    function new(kv_scoreboard sb, kv_producer producer[2]);
      this.sb = sb;
      this.producer = producer;
      reset();
    endfunction

    function void reset();
      foreach (waiting[n]) begin
        waiting[n].valid = 0;
        done_due[n] = -1;
        last_rows[n] = 0;
      end
    endfunction

    // Bank a stream runs with once its next frame begins.
    function kv_stream_config next_bank(int n);
      return (sb.pending_cfg[n] != null) ? sb.pending_cfg[n] : sb.active_cfg[n];
    endfunction

    // START-OF-FRAME EVENTS
    // A stream on its source's SOF takes the frame just started. The event waits in a one-entry
    // queue while the stream's previous frame is still being written, and a newer one replaces it.
    function void on_sof(logic [NUM_SOURCES-1:0] sof);
      for (int n = 0; n < NUM_STREAMS; n++) begin
        kv_stream_config cfg;
        kv_producer prod;
        cfg = next_bank(n);
        if (cfg == null) continue;
        if (sof[cfg.source] !== 1'b1) continue;
        if (cfg.ext_trigger) begin
          kv_report::error($sformatf("stream %0d runs on its trigger, which the port monitor does not follow", n));
          continue;
        end
        prod = producer[cfg.source];
        if (prod.frames.size() == 0 || prod.frames[$].sof_cycle != sb.cycle) begin
          kv_report::error($sformatf("SOF of source %0d in cycle %0d that the producer did not start",
                                     cfg.source, sb.cycle));
          continue;
        end
        if (waiting[n].valid) sb.skipped_count[n]++;
        waiting[n].valid = 1;
        waiting[n].buffer = prod.frames[$].buffer;
        waiting[n].stamp = prod.frames[$].stamp;
      end
    endfunction

    // FRAME BEGIN
    // The scoreboard's frame state is built from the waiting event and the committed bank, and
    // its vertices come from the mesh model. With stabilization and rolling-shutter correction
    // off, q_virtual equals q_frame, so every vertex is the crop point of the specification and
    // needs no orientation.
    function void begin_waiting();
      for (int n = 0; n < NUM_STREAMS; n++) begin
        kv_frame_state frame;
        frame_t record;
        mesh_cfg_t mesh;
        if (!waiting[n].valid) continue;
        if (sb.current[n] != null && !sb.current[n].checked && !sb.current[n].dropped) continue;
        waiting[n].valid = 0;
        if (sb.pending_cfg[n] != null) begin
          sb.active_cfg[n] = sb.pending_cfg[n];
          sb.pending_cfg[n] = null;
        end
        frame = new();
        frame.stream = n;
        frame.cfg = sb.active_cfg[n];
        frame.src = sb.src_cfg[frame.cfg.source];
        record = '0;
        record.running = 1'b1;
        record.frame_id = SEQ_W'(sb.frames_begun[n]);
        record.src_buf = BUF_IDX_W'(waiting[n].buffer);
        record.sof_stamp = STAMP_W'(waiting[n].stamp);
        record.dst_buf = BUF_IDX_W'(sb.frames_begun[n] % frame.cfg.dst_count);
        frame.record = record;
        frame.start_cycle = sb.cycle;
        frame.bytes_start = sb.written_total();
        frame.grid = new();
        frame.grid.clear();
        frame.fo_seen = 1;
        frame.checked = 0;
        frame.dropped = 0;
        frame.bands_done = 0;
        if (sb.current[n] != null && !sb.current[n].checked) sb.finished[n].push_back(sb.current[n]);
        sb.current[n] = frame;
        sb.frames_begun[n]++;
        sb.clear_output_counts(frame);
        if (frame.cfg.eis_en || frame.cfg.rs_en) begin
          kv_report::error($sformatf("stream %0d: vertices are predicted at the ports only with stabilization and rolling-shutter correction off",
                                     n));
          continue;
        end
        mesh = sb.mesh_config(frame);
        for (int j = 0; j < VTX_Y; j++)
          for (int i = 0; i < VTX_X; i++) begin
            longint xs, ys;
            real xr, yr;
            kv_mesh_model::project(mesh, identity(), identity(), i, j, xs, ys, xr, yr);
            frame.grid.vx[j][i] = xs;
            frame.grid.vy[j][i] = ys;
            frame.grid.seen[j][i] = 1;
          end
        frames_predicted++;
      end
    endfunction

    // EVENTS AT THE REGISTER BLOCK
    // frame_done is the only event this set-up raises. It is placed DONE_DELAY cycles after the
    // cycle in which o_written_rows of the stream first covers its frame.
    function void events(logic [NUM_STREAMS-1:0][ROW_CNT_W-1:0] written_rows,
                         output stream_event_t event_out[NUM_STREAMS]);
      for (int n = 0; n < NUM_STREAMS; n++) begin
        int rows;
        event_out[n] = '0;
        rows = int'(written_rows[n]);
        if (rows != last_rows[n] && sb.current[n] != null && sb.current[n].cfg != null &&
            rows == sb.current[n].cfg.out_h)
          done_due[n] = sb.cycle + DONE_DELAY;
        last_rows[n] = rows;
        if (done_due[n] == sb.cycle) begin
          event_out[n].frame_done = 1'b1;
          done_due[n] = -1;
        end
      end
    endfunction

    function void summary();
      kv_report::note($sformatf("port monitor: %0d frames predicted from the model's vertices, o_irq high in %0d cycles",
                                frames_predicted, irq_high_cycles));
    endfunction
  endclass

endpackage
