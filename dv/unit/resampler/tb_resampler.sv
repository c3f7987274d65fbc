// Unit testbench of the resampler with a fixed-latency cache model and a spec-based sample model.
module tb_resampler;

  import kv_pkg::*;
  import rs_model_pkg::*;
  import tb_unit_pkg::*;

  // TEST KNOBS
  string  test_name;
  int     lat;  // cache lane latency
  int     refuse_pct;  // lane refused in a cycle
  int     stall_pct;  // output sink not ready
  int     gap_pct;  // coordinate source idle
  int     blocks;
  bit     p010;
  bit     bicubic;
  real    scale;
  real    roll_deg;
  real    offset_x;
  real    offset_y;
  int     out_w;
  int     out_h;
  int     drop_at;  // beat index of the drop pulse, -1 for none
  int     hold_block;
  int     hold_beat;  // beat of block hold_block whose handover starts a long sink stall
  int     hold_len;  // cycles of that stall
  int     drop_delay;  // cycles from the stall start to a drop of block 1's stream, -1 for none
  int     two_streams;
  int     reset_beat;  // beats taken before a reset in traffic, -1 for none
  int     reset_len;
  int     watchdog;

  // CLOCK AND RESET
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = ~i_clk;

  // DUT PORTS
  stream_cfg_t i_stream_cfg   [NUM_STREAMS];
  frame_t      i_frame        [NUM_STREAMS];
  logic        i_stream_drop  [NUM_STREAMS];
  logic        i_beat_valid;
  logic        o_beat_ready;
  coord_beat_t i_beat;
  logic        o_ex_valid     [EX_LANES];
  logic        i_ex_ready     [EX_LANES];
  ex_req_t     o_ex_req       [EX_LANES];
  logic        i_ex_rsp_valid [EX_LANES];
  ex_rsp_t     i_ex_rsp       [EX_LANES];
  logic        o_pix_valid;
  wire         i_pix_ready;
  pix_beat_t   o_pix;
  logic        o_read_done_valid;
  block_t      o_read_done;

  kv_resampler u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_stream_cfg     (i_stream_cfg),
    .i_frame          (i_frame),
    .i_stream_drop    (i_stream_drop),
    .i_beat_valid     (i_beat_valid),
    .o_beat_ready     (o_beat_ready),
    .i_beat           (i_beat),
    .o_ex_valid       (o_ex_valid),
    .i_ex_ready       (i_ex_ready),
    .o_ex_req         (o_ex_req),
    .i_ex_rsp_valid   (i_ex_rsp_valid),
    .i_ex_rsp         (i_ex_rsp),
    .o_pix_valid      (o_pix_valid),
    .i_pix_ready      (i_pix_ready),
    .o_pix            (o_pix),
    .o_read_done_valid(o_read_done_valid),
    .o_read_done      (o_read_done)
  );

  // SCOREBOARD
  tb_tally tally = new(10);
  pix_beat_t expected[$];
  block_t    blocks_sent[$];
  source_t   src[NUM_STREAMS];
  longint    cycle = 0;
  longint    first_out = -1;
  longint    last_out = 0;
  int        out_beats = 0;
  int        lookups = 0;
  int        beats_in = 0;

  task automatic check(bit ok, string what);
    tally.check(ok, {test_name, ": ", what});
  endtask

  always @(posedge i_clk) cycle <= cycle + 1;

  // CACHE LANE MODEL
  typedef struct {
    longint  due;
    ex_rsp_t rsp;
  } pending_t;
  pending_t lane_q[EX_LANES][$];
  int       lane_owner[EX_LANES][$];  // stream of each pending lookup

  function automatic logic [LINE_W-1:0] line_data(source_t s, bit chroma, int row, int col);
    logic [LINE_W-1:0] data;
    longint unsigned addr;
    addr = s.line_addr(chroma, row, col);
    for (int b = 0; b < LINE_BYTES; b++) data[8*b+:8] = mem_byte(addr + b);
    return data;
  endfunction

  always @(posedge i_clk) begin
    // the cache is reset with the resampler and forgets its open lookups
    if (!i_rst_n) begin
      for (int l = 0; l < EX_LANES; l++) begin
        lane_q[l].delete();
        lane_owner[l].delete();
      end
    end
    for (int l = 0; l < EX_LANES; l++) begin
      if (i_rst_n && o_ex_valid[l] && i_ex_ready[l]) begin
        pending_t p;
        source_t  s;
        int       plane_h;
        int       lines;
        s = src[o_ex_req[l].stream];
        plane_h = (o_ex_req[l].tag.plane == PLANE_CHROMA) ? s.height / 2 : s.height;
        lines = (s.width * s.bps() + 63) / 64;
        check(int'(o_ex_req[l].tag.row) < plane_h && int'(o_ex_req[l].tag.col) < lines,
              $sformatf("lookup outside plane row %0d col %0d", o_ex_req[l].tag.row,
                        o_ex_req[l].tag.col));
        check(o_ex_req[l].tag.buffer == BUF_IDX_W'(s.buffer), "lookup names the wrong buffer");
        check(int'(o_ex_req[l].tag.row) % EX_LANES == l, "lookup on the wrong lane");
        p.due = cycle + lat;
        p.rsp.data = line_data(s, o_ex_req[l].tag.plane == PLANE_CHROMA, int'(o_ex_req[l].tag.row),
                               int'(o_ex_req[l].tag.col));
        p.rsp.id = o_ex_req[l].id;
        p.rsp.miss = 1'b0;
        lane_q[l].push_back(p);
        lane_owner[l].push_back(int'(o_ex_req[l].stream));
        lookups++;
      end
    end

    // responses, after this cycle's requests so that any latency from 1 works
    for (int l = 0; l < EX_LANES; l++) begin
      i_ex_ready[l] <= ($urandom_range(99) >= refuse_pct);
      check(lane_q[l].size() == 0 || lane_q[l][0].due > cycle, "cache model missed a due response");
      // response exactly lat cycles after acceptance
      if (lane_q[l].size() > 0 && lane_q[l][0].due == cycle + 1) begin
        i_ex_rsp_valid[l] <= 1'b1;
        i_ex_rsp[l] <= lane_q[l][0].rsp;
        void'(lane_q[l].pop_front());
        void'(lane_owner[l].pop_front());
      end else begin
        i_ex_rsp_valid[l] <= 1'b0;
        i_ex_rsp[l] <= 'x;
      end
    end
  end

  // LATE DROP
  // The stream of block 1 is dropped while the sink stalls, behind beats of the other stream that
  // wait for the sink. From the cycle after the pulse it makes no lookup, and its remaining beats
  // are never sent.
  longint hold_until = -1;
  longint late_drop_cycle = -1;
  longint late_pulse_cycle = -1;
  int     late_stream = -1;
  int     late_lookups = 0;
  int     late_done = 0;  // read done of the dropped stream after the pulse
  int     late_done_min;
  int     late_done_within;  // cycles from the pulse to the last such read done, -1 for no bound
  longint late_done_cycle = -1;

  always @(posedge i_clk) begin
    if (i_rst_n && late_pulse_cycle >= 0 && cycle > late_pulse_cycle) begin
      for (int l = 0; l < EX_LANES; l++) begin
        if (o_ex_valid[l] && i_ex_ready[l] && int'(o_ex_req[l].stream) == late_stream) begin
          late_lookups++;
          check(0, $sformatf("lookup of stream %0d %0d cycles after its drop", late_stream,
                             cycle - late_pulse_cycle));
        end
      end
    end
    // the scheduler's drain ends 64 cycles after the pulse at the earliest
    if (i_rst_n && late_pulse_cycle >= 0 && cycle == late_pulse_cycle + 64) begin
      int open;
      open = 0;
      for (int l = 0; l < EX_LANES; l++) begin
        for (int j = 0; j < lane_owner[l].size(); j++) if (lane_owner[l][j] == late_stream) open++;
      end
      check(open == 0, $sformatf("%0d lookups of the dropped stream still open after 64 cycles",
                                 open));
    end
  end

  // OUTPUT CHECK
  int   dropped_expect = 0;
  logic sink_ready;
  logic drop_any;

  // the writer takes a beat of a stream in the cycle of its drop
  assign drop_any    = o_pix_valid && i_stream_drop[o_pix.stream];
  assign i_pix_ready = sink_ready || drop_any;

  block_t done_expect[$];
  always @(posedge i_clk) begin
    if (i_rst_n && o_read_done_valid) begin
      if (late_pulse_cycle >= 0 && cycle >= late_pulse_cycle
          && int'(o_read_done.stream) == late_stream) begin
        late_done++;
        late_done_cycle = cycle;
      end
      if (done_expect.size() == 0) begin
        check(0, "read done with no block");
      end else begin
        check(o_read_done == done_expect.pop_front(), "read done out of order");
      end
    end
  end

  // COORDINATE SOURCE
  function automatic int to_raw(real value);
    return int'($floor(value * 256.0 + 0.5));
  endfunction

  typedef struct {
    coord_beat_t beat;
    pix_beat_t   want;
    bit          drop;  // drop the stream once this beat is taken
    bit          hold;  // start the long sink stall once this beat is taken
  } stim_t;
  stim_t stim[$];

  task automatic make_block(int stream, int seq, int bx, int by, real cx, real cy, real sc,
                            real roll, bit drop_here);
    int       quads;
    int       rows;
    int       beats;
    real      cs;
    real      sn;
    source_t  s;
    s = src[stream];
    quads = ((out_w - bx * 128) >= 128) ? 32 : (out_w - bx * 128) / 4;
    rows = ((out_h - by * 16) >= 16) ? 16 : (out_h - by * 16);
    beats = quads * rows;
    cs = $cos(roll * 3.14159265358979 / 180.0) * sc;
    sn = $sin(roll * 3.14159265358979 / 180.0) * sc;
    for (int i = 0; i < beats; i++) begin
      stim_t       t;
      coord_beat_t b;
      pix_beat_t   e;
      int          r;
      int          q;
      int          m;
      int          n;
      real         xs;
      real         ys;
      r = i / quads;
      q = i % quads;
      b = coord_beat(block_beat(stream, seq, bx, by, quads, rows, i));
      for (int k = 0; k < 4; k++) begin
        real u;
        real v;
        u = real'(bx * 128 + 4 * q + k);
        v = real'(by * 16 + r);
        b.luma[k].x = COORD_W'(to_raw(cx + cs * u - sn * v));
        b.luma[k].y = COORD_W'(to_raw(cy + sn * u + cs * v));
      end
      m = bx * 64 + int'(b.ccol);
      n = by * 8 + int'(b.crow);
      xs = cx + cs * (2.0 * m) - sn * (2.0 * n + 0.5);
      ys = cy + sn * (2.0 * m) + cs * (2.0 * n + 0.5);
      b.chroma.x = COORD_W'(to_raw(xs) >>> 1);
      b.chroma.y = COORD_W'((to_raw(ys) - 128) >>> 1);

      e = pix_beat(block_beat(stream, seq, bx, by, quads, rows, i));
      for (int k = 0; k < 4; k++) begin
        e.luma[k] = container(sample(s, 0, bicubic, int'($signed(b.luma[k].x)),
                                     int'($signed(b.luma[k].y))), s.p010);
      end
      e.cb = container(sample(s, 1, bicubic, int'($signed(b.chroma.x)), int'($signed(b.chroma.y))),
                       s.p010);
      e.cr = container(sample(s, 2, bicubic, int'($signed(b.chroma.x)), int'($signed(b.chroma.y))),
                       s.p010);
      t.beat = b;
      t.want = e;
      t.drop = drop_here && (i == drop_at);
      t.hold = (seq == hold_block) && (i == hold_beat);
      stim.push_back(t);
      if (t.drop) return;
    end
  endtask

  // One process takes the output, then drives the source, so their order in a cycle is fixed.
  always @(posedge i_clk) begin
    bit late_pulse;
    sink_ready <= ($urandom_range(99) >= stall_pct) && (cycle + 1 >= hold_until);
    if (i_rst_n && o_pix_valid && i_pix_ready && i_stream_drop[o_pix.stream]) begin
      dropped_expect++;
    end else if (i_rst_n && o_pix_valid && i_pix_ready) begin
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      out_beats++;
      if (expected.size() == 0) begin
        check(0, "output beat with none expected");
      end else begin
        pix_beat_t e;
        e = expected.pop_front();
        check(o_pix == e, $sformatf(
              "beat s%0d blk(%0d,%0d) row %0d quad %0d: got %h %h %h %h cb %h cr %h, want %h %h %h %h cb %h cr %h",
              e.stream, e.bx, e.by, e.row, e.quad, o_pix.luma[0], o_pix.luma[1], o_pix.luma[2],
              o_pix.luma[3], o_pix.cb, o_pix.cr, e.luma[0], e.luma[1], e.luma[2], e.luma[3], e.cb, e.cr));
      end
    end

    // the drop pulse is high in the next cycle, where the source already withdraws the stream
    late_pulse = i_rst_n && (cycle == late_drop_cycle);
    for (int n = 0; n < NUM_STREAMS; n++) i_stream_drop[n] <= 1'b0;
    if (late_pulse) begin
      i_stream_drop[late_stream] <= 1'b1;
      late_pulse_cycle = cycle + 1;
    end
    if (i_rst_n && i_beat_valid && o_beat_ready) begin
      stim_t t;
      t = stim.pop_front();
      beats_in++;
      // read done comes for every block whose last beat was taken
      if (t.beat.block_last) begin
        done_expect.push_back('{stream: t.beat.stream, seq: t.beat.seq, bx: t.beat.bx,
                               by: t.beat.by});
      end
      if (t.hold) begin
        hold_until = cycle + hold_len;
        if (drop_delay >= 0) begin
          late_drop_cycle = cycle + drop_delay;
          late_stream = two_streams ? 1 : 0;
        end
      end
      if (t.drop) begin
        pix_beat_t keep[$];
        int        stream;
        stream = int'(t.beat.stream);
        i_stream_drop[stream] <= 1'b1;
        foreach (expected[j]) if (int'(expected[j].stream) != stream) keep.push_back(expected[j]);
        dropped_expect += expected.size() - keep.size() + 1;
        expected = keep;
      end else begin
        expected.push_back(t.want);
      end
    end
    if (late_pulse) begin
      // beats already taken never come out, the rest of the frame is never sent, and a beat on
      // offer is withdrawn
      pix_beat_t keep[$];
      stim_t     rest[$];
      foreach (expected[j]) if (int'(expected[j].stream) != late_stream) keep.push_back(expected[j]);
      dropped_expect += expected.size() - keep.size();
      expected = keep;
      foreach (stim[j]) if (int'(stim[j].beat.stream) != late_stream) rest.push_back(stim[j]);
      stim = rest;
    end
    // The source is reset with the resampler, so no beat stays on offer across a reset.
    if (i_rst_n && i_beat_valid && !o_beat_ready
        && !(late_pulse && int'(i_beat.stream) == late_stream)) begin
      i_beat_valid <= 1'b1;
    end else if (i_rst_n && stim.size() > 0 && $urandom_range(99) >= gap_pct) begin
      i_beat <= stim[0].beat;
      i_beat_valid <= 1'b1;
    end else begin
      i_beat_valid <= 1'b0;
    end
  end

  // STREAM SETUP
  task automatic setup_stream(int n, bit use_p010, int buffer);
    src[n] = new();
    src[n].base = 64'h8_0000_0000 + 64'h1000_0000 * n;
    src[n].buf_stride = 64'h0100_0000;
    src[n].buffer = buffer;
    src[n].width = 1024;
    src[n].height = 512;
    src[n].pitch = use_p010 ? 2048 : 1024;
    src[n].chroma_offset = 64'h0080_0000;
    src[n].p010 = use_p010;
    i_stream_cfg[n] = '0;
    i_stream_cfg[n].enable = 1'b1;
    i_stream_cfg[n].source = SOURCE_W'(n % 2);
    i_stream_cfg[n].interp = bicubic ? INTERP_BICUBIC : INTERP_BILINEAR;
    i_stream_cfg[n].out_w = OUT_DIM_W'(out_w);
    i_stream_cfg[n].out_h = OUT_DIM_W'(out_h);
    i_frame[n] = '0;
    i_frame[n].running = 1'b1;
    i_frame[n].frame_id = SEQ_W'(n + 1);
    i_frame[n].src.base = ADDR_W'(src[n].base);
    i_frame[n].src.buf_stride = 32'(src[n].buf_stride);
    i_frame[n].src.width = SRC_X_W'(src[n].width);
    i_frame[n].src.height = SRC_Y_W'(src[n].height);
    i_frame[n].src.pitch = PITCH_W'(src[n].pitch);
    i_frame[n].src.chroma_offset = 32'(src[n].chroma_offset);
    i_frame[n].src.format = use_p010 ? FMT_P010 : FMT_NV12;
    i_frame[n].src_buf = BUF_IDX_W'(buffer);
  endtask

  task automatic make_blocks();
    for (int b = 0; b < blocks; b++) begin
      int stream;
      int bx;
      int by;
      int nbx;
      nbx = (out_w + 127) / 128;
      stream = two_streams ? (b % 2) : 0;
      bx = b % nbx;
      by = (b / nbx) % ((out_h + 15) / 16);
      make_block(stream, b, bx, by, offset_x, offset_y, scale, roll_deg,
                 (drop_at >= 0) && (b == 1));
    end
  endtask

  // WATCHDOG
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 200000;
    repeat (watchdog) @(posedge i_clk);
    $fatal(1, "%s: watchdog expired after %0d cycles", test_name, watchdog);
  end

  // MAIN
  initial begin
    real cpb;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rs_basic";
    if (!$value$plusargs("lat=%d", lat)) lat = EX_LAT;
    if (!$value$plusargs("refuse=%d", refuse_pct)) refuse_pct = 0;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 4;
    if (!$value$plusargs("p010=%d", p010)) p010 = 1'b0;
    if (!$value$plusargs("bicubic=%d", bicubic)) bicubic = 1'b1;
    if (!$value$plusargs("scale=%f", scale)) scale = 1.0;
    if (!$value$plusargs("roll=%f", roll_deg)) roll_deg = 0.0;
    if (!$value$plusargs("ox=%f", offset_x)) offset_x = 100.25;
    if (!$value$plusargs("oy=%f", offset_y)) offset_y = 60.75;
    if (!$value$plusargs("out_w=%d", out_w)) out_w = 512;
    if (!$value$plusargs("out_h=%d", out_h)) out_h = 64;
    if (!$value$plusargs("drop_at=%d", drop_at)) drop_at = -1;
    if (!$value$plusargs("hold_block=%d", hold_block)) hold_block = 1;
    if (!$value$plusargs("hold_beat=%d", hold_beat)) hold_beat = -1;
    if (!$value$plusargs("hold_len=%d", hold_len)) hold_len = 0;
    if (!$value$plusargs("drop_delay=%d", drop_delay)) drop_delay = -1;
    if (!$value$plusargs("reset_beat=%d", reset_beat)) reset_beat = -1;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 4;
    if (!$value$plusargs("late_done_min=%d", late_done_min)) late_done_min = 0;
    if (!$value$plusargs("late_done_within=%d", late_done_within)) late_done_within = -1;
    if (!$value$plusargs("two_streams=%d", two_streams)) two_streams = 0;

    for (int n = 0; n < NUM_STREAMS; n++) begin
      i_stream_drop[n] = 1'b0;
      setup_stream(n, (n % 2 == 1) ? !p010 : p010, n % 4);
    end
    for (int l = 0; l < EX_LANES; l++) begin
      i_ex_ready[l] = 1'b0;
      i_ex_rsp_valid[l] = 1'b0;
      i_ex_rsp[l] = '0;
    end
    i_beat_valid = 1'b0;
    i_beat = '0;
    sink_ready = 1'b0;
    repeat (5) @(posedge i_clk);

    make_blocks();
    i_rst_n <= 1'b1;

    if (reset_beat >= 0) begin
      // Reset in traffic. The count is read and the reset driven between clock edges, so the
      // reset edge does not depend on the order of processes at a clock edge. The ports are quiet
      // from the first reset edge on.
      while (beats_in < reset_beat) @(negedge i_clk);
      i_rst_n <= 1'b0;
      @(posedge i_clk);
      for (int c = 0; c < reset_len; c++) begin
        bit quiet;
        @(negedge i_clk);
        quiet = !o_beat_ready && !o_pix_valid && !o_read_done_valid;
        for (int l = 0; l < EX_LANES; l++) quiet &= !o_ex_valid[l];
        check(quiet, $sformatf("a port is active in reset cycle %0d", c + 1));
      end

      // the whole run again, with a beat offered in the first cycle after reset
      stim.delete();
      expected.delete();
      done_expect.delete();
      out_beats = 0;
      lookups = 0;
      first_out = -1;
      make_blocks();
      @(posedge i_clk);
      i_rst_n <= 1'b1;
      @(negedge i_clk);
      @(negedge i_clk);
      check(i_beat_valid && o_beat_ready, "no beat taken in the first cycle after reset");
    end

    // drain
    // the watchdog bounds the drain
    @(posedge i_clk);
    while (stim.size() > 0 || expected.size() > 0 || done_expect.size() > 0) @(posedge i_clk);
    repeat (20) @(posedge i_clk);
    check(expected.size() == 0, $sformatf("%0d beats never came out", expected.size()));
    check(done_expect.size() == 0, $sformatf("%0d blocks never reported read done",
                                             done_expect.size()));
    if (drop_at >= 0) check(dropped_expect > 0, "drop test dropped nothing");
    if (drop_delay >= 0) begin
      check(late_pulse_cycle >= 0, "the late drop never happened");
      check(dropped_expect > 0, "late drop test dropped nothing");
      check(late_done >= late_done_min, $sformatf("%0d read done of the dropped stream, want %0d",
                                                  late_done, late_done_min));
      // marked beats take no output credit, so a stalled sink does not hold their read done
      if (late_done_within >= 0 && late_done > 0) begin
        check(late_done_cycle - late_pulse_cycle <= late_done_within,
              $sformatf("read done of the dropped stream %0d cycles after the pulse",
                        late_done_cycle - late_pulse_cycle));
      end
      $display("%s: drop pulse at cycle %0d, %0d beats dropped, %0d late lookups, %0d read done",
               test_name, late_pulse_cycle, dropped_expect, late_lookups, late_done);
    end

    cpb = (out_beats > 0) ? real'(last_out - first_out + 1) / real'(out_beats) * 512.0 : 0.0;
    $display("%s: %0d beats out, %0d lookups (%.2f per beat), %.1f cycles per 512 beats",
             test_name, out_beats, lookups, real'(lookups) / real'(out_beats > 0 ? out_beats : 1),
             cpb);
    if ($test$plusargs("rate_check")) begin
      // 4 pixels per clock is one beat per cycle; the first output is the reference, so only end effects are allowed
      check(real'(last_out - first_out + 1) <= real'(out_beats) + 16.0,
            $sformatf("throughput %.1f cycles per 512 beats", cpb));
    end

    tally.close(test_name);
  end

endmodule
