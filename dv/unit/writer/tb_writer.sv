// Unit testbench of the output writer with an AXI write slave and a layout model.
module tb_writer;

  import kv_pkg::*;
  import tb_unit_pkg::*;

  // TEST KNOBS
  string test_name;
  int    aw_stall;
  int    w_stall;
  int    b_delay;
  int    gap_pct;
  int    out_w[NUM_STREAMS];
  int    out_h[NUM_STREAMS];
  bit    p010[NUM_STREAMS];
  int    streams;
  int    bands;
  int    err_stream;  // stream whose responses are SLVERR, -1 for none
  int    err_after;  // responses of that stream before the first error
  int    drop_stream;
  int    drop_beat;  // beats sent before the drop, -1 for none
  int    fw_cut;  // bytes cut from the top of the write window of stream 0
  int    reset_beat;  // beats sent before a reset in traffic, -1 for none
  int    watchdog;
  string order;  // blocks within a band: raster, rtl or shuffle
  int    want_rows;  // written rows of err_stream at the end, -1 for no check
  int    want_blocks;  // blocks written of err_stream at the end, -1 for no check

  // CLOCK AND RESET
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = ~i_clk;

  // DUT PORTS
  stream_cfg_t                           i_stream_cfg  [NUM_STREAMS];
  frame_t                                i_frame       [NUM_STREAMS];
  logic                                  i_frame_start [NUM_STREAMS];
  logic                                  i_stream_drop [NUM_STREAMS];
  logic                                  i_pix_valid;
  logic                                  o_pix_ready;
  pix_beat_t                             i_pix;
  logic                                  o_blk_written_valid;
  block_t                                o_blk_written;
  logic                                  o_wr_err_valid[NUM_STREAMS];
  err_e                                  o_wr_err_code [NUM_STREAMS];
  logic                                  o_wr_busy     [NUM_STREAMS];
  logic [NUM_STREAMS-1:0][ROW_CNT_W-1:0] o_written_rows;
  logic [NUM_STREAMS-1:0][BUF_IDX_W-1:0] o_written_buf;
  logic [AXI_ID_W-1:0]                   o_axi_awid;
  logic [ADDR_W-1:0]                     o_axi_awaddr;
  logic [7:0]                            o_axi_awlen;
  logic [2:0]                            o_axi_awsize;
  logic [1:0]                            o_axi_awburst;
  logic [3:0]                            o_axi_awcache;
  logic [2:0]                            o_axi_awprot;
  logic [3:0]                            o_axi_awqos;
  logic                                  o_axi_awvalid;
  logic                                  i_axi_awready;
  logic [AXI_DATA_W-1:0]                 o_axi_wdata;
  logic [AXI_STRB_W-1:0]                 o_axi_wstrb;
  logic                                  o_axi_wlast;
  logic                                  o_axi_wvalid;
  logic                                  i_axi_wready;
  logic [AXI_ID_W-1:0]                   i_axi_bid;
  logic [1:0]                            i_axi_bresp;
  logic                                  i_axi_bvalid;
  logic                                  o_axi_bready;

  kv_writer u_dut (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_stream_cfg       (i_stream_cfg),
    .i_frame            (i_frame),
    .i_frame_start      (i_frame_start),
    .i_stream_drop      (i_stream_drop),
    .i_pix_valid        (i_pix_valid),
    .o_pix_ready        (o_pix_ready),
    .i_pix              (i_pix),
    .o_blk_written_valid(o_blk_written_valid),
    .o_blk_written      (o_blk_written),
    .o_wr_err_valid     (o_wr_err_valid),
    .o_wr_err_code      (o_wr_err_code),
    .o_wr_busy          (o_wr_busy),
    .o_written_rows     (o_written_rows),
    .o_written_buf      (o_written_buf),
    .o_axi_awid         (o_axi_awid),
    .o_axi_awaddr       (o_axi_awaddr),
    .o_axi_awlen        (o_axi_awlen),
    .o_axi_awsize       (o_axi_awsize),
    .o_axi_awburst      (o_axi_awburst),
    .o_axi_awcache      (o_axi_awcache),
    .o_axi_awprot       (o_axi_awprot),
    .o_axi_awqos        (o_axi_awqos),
    .o_axi_awvalid      (o_axi_awvalid),
    .i_axi_awready      (i_axi_awready),
    .o_axi_wdata        (o_axi_wdata),
    .o_axi_wstrb        (o_axi_wstrb),
    .o_axi_wlast        (o_axi_wlast),
    .o_axi_wvalid       (o_axi_wvalid),
    .i_axi_wready       (i_axi_wready),
    .i_axi_bid          (i_axi_bid),
    .i_axi_bresp        (i_axi_bresp),
    .i_axi_bvalid       (i_axi_bvalid),
    .o_axi_bready       (o_axi_bready)
  );

  // SCOREBOARD
  tb_tally tally = new(10);
  longint  cycle = 0;

  task automatic check(bit ok, string what);
    tally.check(ok, {test_name, ": ", what});
  endtask

  // LAYOUT MODEL
  typedef struct {
    int          stream;
    longint      addr;
    int          len;
    int          band;  // luma band of the burst
    bit          block_last;
    block_t      blk;
  } burst_t;

  localparam int MAX_BANDS = 256;

  byte unsigned expect_mem[longint];  // bytes the frame should hold
  int           band_bursts[NUM_STREAMS][MAX_BANDS];  // bursts of each band
  int           band_answered[NUM_STREAMS][MAX_BANDS];
  longint       band_done_cycle[NUM_STREAMS][MAX_BANDS];  // response of the band's last burst
  byte unsigned got_mem[longint];
  burst_t       expect_aw[NUM_STREAMS][$];
  pix_beat_t    stim[$];
  bit           stim_drop[$];

  function automatic int bps(int n);
    return p010[n] ? 2 : 1;
  endfunction

  function automatic longint plane_addr(int n, bit chroma, int row, int byte_col);
    return longint'(i_stream_cfg[n].dst_base) + longint'(i_frame[n].dst_buf) * i_stream_cfg[n].dst_stride
         + (chroma ? longint'(i_stream_cfg[n].dst_chroma_offset) : 0)
         + longint'(row) * i_stream_cfg[n].dst_pitch + byte_col;
  endfunction

  function automatic bit in_window(int n, longint addr, int len);
    return addr >= longint'(i_stream_cfg[n].wr_win_lo)
        && addr + 32 * (len + 1) <= longint'(i_stream_cfg[n].wr_win_hi);
  endfunction

  function automatic logic [15:0] rand_sample(bit is_p010);
    return is_p010 ? {10'($urandom), 6'h00} : {8'h00, 8'($urandom)};
  endfunction

  task automatic make_block(int n, int seq, int bx, int by);
    int quads;
    int rows;
    int bytes;
    int len;
    quads = ((out_w[n] - bx * 128) >= 128) ? 32 : (out_w[n] - bx * 128) / 4;
    rows = ((out_h[n] - by * 16) >= 16) ? 16 : (out_h[n] - by * 16);
    bytes = 4 * quads * bps(n);
    len = (bytes + 31) / 32 - 1;
    for (int i = 0; i < quads * rows; i++) begin
      pix_beat_t b;
      int        r;
      int        q;
      int        m;
      int        l;
      r = i / quads;
      q = i % quads;
      b = pix_beat(block_beat(n, seq, bx, by, quads, rows, i));
      for (int k = 0; k < 4; k++) b.luma[k] = rand_sample(p010[n]);
      b.cb = rand_sample(p010[n]);
      b.cr = rand_sample(p010[n]);
      stim.push_back(b);
      // bytes of this beat, as the output layout places them
      for (int k = 0; k < 4; k++) begin
        longint a;
        a = plane_addr(n, 0, by * 16 + r, (bx * 128 + 4 * q + k) * bps(n));
        expect_mem[a] = b.luma[k][7:0];
        if (p010[n]) expect_mem[a + 1] = b.luma[k][15:8];
      end
      m = bx * 64 + int'(b.ccol);
      l = by * 8 + int'(b.crow);
      begin
        longint a;
        a = plane_addr(n, 1, l, 2 * m * bps(n));
        expect_mem[a] = b.cb[7:0];
        expect_mem[a + bps(n)] = b.cr[7:0];
        if (p010[n]) begin
          expect_mem[a + 1] = b.cb[15:8];
          expect_mem[a + 3] = b.cr[15:8];
        end
      end
      // bursts complete with the row
      if (b.row_last) begin
        burst_t t;
        t.stream = n;
        t.addr = plane_addr(n, 0, by * 16 + r, bx * 128 * bps(n));
        t.len = len;
        t.band = by;
        t.block_last = 1'b0;
        t.blk = '{stream: STREAM_W'(n), seq: SEQ_W'(seq), bx: BX_W'(bx), by: BY_W'(by)};
        if (in_window(n, t.addr, t.len)) expect_aw[n].push_back(t);
        band_bursts[n][by]++;
      end
      if (b.crow_last) begin
        burst_t t;
        t.stream = n;
        t.addr = plane_addr(n, 1, by * 8 + int'(b.crow), bx * 128 * bps(n));
        t.len = len;
        t.band = by;
        t.block_last = b.block_last;
        t.blk = '{stream: STREAM_W'(n), seq: SEQ_W'(seq), bx: BX_W'(bx), by: BY_W'(by)};
        if (in_window(n, t.addr, t.len)) expect_aw[n].push_back(t);
        band_bursts[n][by]++;
      end
    end
  endtask

  // AXI SLAVE
  typedef struct {
    int     id;
    longint addr;
    int     len;
    int     beat;
  } aw_rec_t;
  aw_rec_t w_q[$];
  typedef struct {
    int     id;
    longint due;
    int     resp;
  } b_rec_t;
  b_rec_t  b_q[$];
  int      resp_count[NUM_STREAMS];
  int      fw_errors[NUM_STREAMS];
  int      resp_errors[NUM_STREAMS];
  int      aw_count = 0;
  int      zero_beats = 0;
  longint  drop_cycle = -1;
  int      aw_after_drop = 0;
  int      live_w_after_drop = 0;
  burst_t  answered[NUM_STREAMS][$];  // bursts with their response, in order
  burst_t  issued[NUM_STREAMS][$];
  int      blocks_written[NUM_STREAMS];

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    // write address
    if (i_rst_n && o_axi_awvalid && i_axi_awready) begin
      aw_rec_t a;
      a.id = int'(o_axi_awid);
      a.addr = longint'(o_axi_awaddr);
      a.len = int'(o_axi_awlen);
      a.beat = 0;
      w_q.push_back(a);
      aw_count++;
      check(o_axi_awsize == 3'd5 && o_axi_awburst == 2'b01 && o_axi_awcache == 4'b0011
            && o_axi_awprot == 3'b000, "fixed AW fields");
      check(o_axi_awqos == ((i_stream_cfg[a.id].cls == CLASS_PREVIEW) ? 4'hC : 4'h4), "AWQOS");
      check((a.addr >> 12) == ((a.addr + 32 * (a.len + 1) - 1) >> 12), "burst crosses 4 KB");
      check(a.addr >= longint'(i_stream_cfg[a.id].wr_win_lo)
            && a.addr + 32 * (a.len + 1) <= longint'(i_stream_cfg[a.id].wr_win_hi),
            $sformatf("AW %h outside the write window", a.addr));
      if (drop_cycle >= 0 && a.id == drop_stream) begin
        aw_after_drop++;
      end else begin
        if (expect_aw[a.id].size() == 0) begin
          check(0, "unexpected AW");
        end else begin
          burst_t e;
          e = expect_aw[a.id].pop_front();
          check(e.stream == a.id && e.addr == a.addr && e.len == a.len,
                $sformatf("AW s%0d %h len %0d, want s%0d %h len %0d", a.id, a.addr, a.len,
                          e.stream, e.addr, e.len));
          issued[a.id].push_back(e);
        end
      end
    end

    // write data
    if (i_rst_n && o_axi_wvalid && i_axi_wready) begin
      if (w_q.size() == 0) begin
        check(0, "W beat before its AW");
      end else begin
        longint base;
        base = w_q[0].addr + 32 * w_q[0].beat;
        check(o_axi_wlast == (w_q[0].beat == w_q[0].len), "WLAST");
        if (o_axi_wstrb == '0) zero_beats++;
        if (drop_cycle >= 0 && w_q[0].id == drop_stream && o_axi_wstrb != '0) live_w_after_drop++;
        for (int b = 0; b < 32; b++) begin
          if (o_axi_wstrb[b]) begin
            if (!expect_mem.exists(base + b)) begin
              check(0, $sformatf("write outside the frame at %h", base + b));
            end else begin
              check(expect_mem[base + b] == o_axi_wdata[8*b+:8],
                    $sformatf("byte %h: got %h want %h", base + b, o_axi_wdata[8*b+:8],
                              expect_mem[base + b]));
              got_mem[base + b] = o_axi_wdata[8*b+:8];
            end
          end
        end
        if (w_q[0].beat == w_q[0].len) begin
          b_rec_t r;
          r.id = w_q[0].id;
          r.due = cycle + 1 + $urandom_range(b_delay);
          r.resp = (w_q[0].id == err_stream && resp_count[w_q[0].id] >= err_after) ? 2 : 0;
          resp_count[w_q[0].id]++;
          // responses stay in order per ID by never passing the previous one
          if (b_q.size() > 0 && r.due < b_q[$].due) r.due = b_q[$].due;
          b_q.push_back(r);
          void'(w_q.pop_front());
        end else begin
          w_q[0].beat++;
        end
      end
    end

    // write response
    if (i_rst_n && i_axi_bvalid && o_axi_bready) begin
      int id;
      id = int'(i_axi_bid);
      if (issued[id].size() > 0) begin
        automatic int band = issued[id][0].band;
        band_answered[id][band]++;
        if (band_answered[id][band] == band_bursts[id][band]) band_done_cycle[id][band] = cycle;
        answered[id].push_back(issued[id].pop_front());
      end
      if (i_axi_bresp[1]) err_seen[id] = 1;
      void'(b_q.pop_front());
    end
    i_axi_awready <= ($urandom_range(99) >= aw_stall);
    i_axi_wready <= ($urandom_range(99) >= w_stall);
    if (b_q.size() > 0 && b_q[0].due <= cycle && !(i_axi_bvalid && !o_axi_bready)) begin
      i_axi_bvalid <= 1'b1;
      i_axi_bid <= AXI_ID_W'(b_q[0].id);
      i_axi_bresp <= 2'(b_q[0].resp);
    end else if (!(i_axi_bvalid && !o_axi_bready)) begin
      i_axi_bvalid <= 1'b0;
    end
  end

  // STATUS CHECKS
  int last_rows[NUM_STREAMS];
  bit err_seen[NUM_STREAMS];
  bit rows_after_error = 0;
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (o_written_rows[n] != ROW_CNT_W'(last_rows[n])) begin
          int rows;
          rows = int'(o_written_rows[n]);
          check(rows > last_rows[n] && (rows % 16 == 0 || rows == out_h[n]),
                $sformatf("written rows %0d after %0d", rows, last_rows[n]));
          // every burst of the bands below must be answered
          foreach (issued[n][j]) check(issued[n][j].band * 16 >= rows,
                                       "rows advanced before a burst of the band was answered");
          for (int b = 0; b < (rows + 15) / 16; b++) begin
            check(band_answered[n][b] == band_bursts[n][b],
                  $sformatf("stream %0d: rows %0d with %0d of %0d bursts of band %0d answered", n,
                            rows, band_answered[n][b], band_bursts[n][b], b));
          end
          // the rows of a band show two cycles after the response that completes it
          check(band_done_cycle[n][(rows + 15) / 16 - 1] == cycle - 2,
                $sformatf("stream %0d: rows %0d in cycle %0d, band complete in cycle %0d", n, rows,
                          cycle, band_done_cycle[n][(rows + 15) / 16 - 1]));
          if (err_seen[n]) rows_after_error = 1;
          last_rows[n] = rows;
        end
        if (o_wr_err_valid[n]) begin
          if (o_wr_err_code[n] == ERR_WR_FIREWALL) fw_errors[n]++;
          else if (o_wr_err_code[n] == ERR_WR_RESP) resp_errors[n]++;
          else check(0, "unknown write error code");
        end
      end
      if (o_blk_written_valid) begin
        int n;
        n = int'(o_blk_written.stream);
        blocks_written[n]++;
        begin
          bit found;
          found = 0;
          foreach (answered[n][j]) if (answered[n][j].block_last && answered[n][j].blk == o_blk_written) found = 1;
          check(found, "block written before its last response");
        end
      end
    end
  end

  // STIMULUS
  always @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) i_stream_drop[n] <= 1'b0;
    if (i_rst_n && i_pix_valid && o_pix_ready) begin
      bit d;
      d = stim_drop.pop_front();
      void'(stim.pop_front());
      if (d) begin
        int keep_idx[$];
        i_stream_drop[drop_stream] <= 1'b1;
        drop_cycle = cycle;
        // no beat of the dropped frame arrives after the drop
        begin
          pix_beat_t rest[$];
          foreach (stim[j]) if (int'(stim[j].stream) != drop_stream) rest.push_back(stim[j]);
          stim = rest;
          stim_drop.delete();
          foreach (stim[j]) stim_drop.push_back(1'b0);
        end
      end
    end
    if (!i_rst_n) begin
      i_pix_valid <= 1'b0;
    end else if (i_pix_valid && !o_pix_ready) begin
      i_pix_valid <= 1'b1;
    end else if (i_rst_n && stim.size() > 0 && $urandom_range(99) >= gap_pct) begin
      i_pix <= stim[0];
      i_pix_valid <= 1'b1;
    end else begin
      i_pix_valid <= 1'b0;
    end
  end

  // BLOCK ORDER
  // Column of the k-th block of a band in the order of the test. The sequence
  // numbers follow that order.
  int band_cols[NUM_STREAMS][$];

  function automatic int order_col(int n, int k, int nbx);
    if (k == 0) begin
      band_cols[n].delete();
      for (int c = 0; c < nbx; c++) band_cols[n].push_back((order == "rtl") ? nbx - 1 - c : c);
      if (order == "shuffle") band_cols[n].shuffle();
    end
    return band_cols[n][k];
  endfunction

  task automatic make_frames(ref int sent[NUM_STREAMS]);
    for (int step = 0; step < 64; step++) begin
      for (int n = 0; n < streams; n++) begin
        int nbx;
        int nby;
        nbx = (out_w[n] + 127) / 128;
        nby = (out_h[n] + 15) / 16;
        if (sent[n] < nbx * nby) begin
          make_block(n, sent[n], order_col(n, sent[n] % nbx, nbx), sent[n] / nbx);
          sent[n]++;
        end
      end
    end
  endtask

  // SETUP
  task automatic setup_stream(int n);
    i_stream_cfg[n] = '0;
    i_stream_cfg[n].enable = 1'b1;
    i_stream_cfg[n].out_w = OUT_DIM_W'(out_w[n]);
    i_stream_cfg[n].out_h = OUT_DIM_W'(out_h[n]);
    i_stream_cfg[n].cls = (n == 1) ? CLASS_PREVIEW : CLASS_BULK;
    i_stream_cfg[n].dst_base = ADDR_W'(64'h90_0000_0000 + 64'h0100_0000 * n);
    i_stream_cfg[n].dst_stride = 32'h0040_0000;
    i_stream_cfg[n].dst_count = 3'd2;
    i_stream_cfg[n].dst_pitch = PITCH_W'(((out_w[n] * (p010[n] ? 2 : 1) + 255) / 256) * 256 + 256);
    i_stream_cfg[n].dst_chroma_offset = 32'h0020_0000;
    i_stream_cfg[n].wr_win_lo = i_stream_cfg[n].dst_base;
    i_stream_cfg[n].wr_win_hi = i_stream_cfg[n].dst_base + ADDR_W'(64'h0100_0000);
    i_frame[n] = '0;
    i_frame[n].running = 1'b1;
    i_frame[n].src.format = p010[n] ? FMT_P010 : FMT_NV12;
    i_frame[n].dst_buf = BUF_IDX_W'(n % 2 + 1);
  endtask

  // WATCHDOG
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 300000;
    repeat (watchdog) @(posedge i_clk);
    $fatal(1, "%s: watchdog expired after %0d cycles", test_name, watchdog);
  end

  // MAIN
  initial begin
    int     total;
    int     blocks_sent[NUM_STREAMS];
    longint t0;
    longint t1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "wr_basic";
    if (!$value$plusargs("aw_stall=%d", aw_stall)) aw_stall = 0;
    if (!$value$plusargs("w_stall=%d", w_stall)) w_stall = 0;
    if (!$value$plusargs("b_delay=%d", b_delay)) b_delay = 0;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("streams=%d", streams)) streams = 1;
    if (!$value$plusargs("err_stream=%d", err_stream)) err_stream = -1;
    if (!$value$plusargs("err_after=%d", err_after)) err_after = 0;
    if (!$value$plusargs("drop_stream=%d", drop_stream)) drop_stream = 0;
    if (!$value$plusargs("drop_beat=%d", drop_beat)) drop_beat = -1;
    if (!$value$plusargs("fw_cut=%d", fw_cut)) fw_cut = 0;
    if (!$value$plusargs("reset_beat=%d", reset_beat)) reset_beat = -1;
    if (!$value$plusargs("order=%s", order)) order = "raster";
    if (!$value$plusargs("want_rows=%d", want_rows)) want_rows = -1;
    if (!$value$plusargs("want_blocks=%d", want_blocks)) want_blocks = -1;
    check(order == "raster" || order == "rtl" || order == "shuffle", {"unknown order ", order});
    for (int n = 0; n < NUM_STREAMS; n++) begin
      int v;
      if (!$value$plusargs($sformatf("w%0d=%%d", n), out_w[n])) out_w[n] = 512;
      if (!$value$plusargs($sformatf("h%0d=%%d", n), out_h[n])) out_h[n] = 32;
      if (!$value$plusargs($sformatf("p010_%0d=%%d", n), v)) v = n % 2;
      p010[n] = v[0];
      setup_stream(n);
      i_frame_start[n] = 1'b0;
      i_stream_drop[n] = 1'b0;
      resp_count[n] = 0;
      fw_errors[n] = 0;
      resp_errors[n] = 0;
      last_rows[n] = 0;
      err_seen[n] = 0;
      blocks_written[n] = 0;
      blocks_sent[n] = 0;
      for (int b = 0; b < MAX_BANDS; b++) begin
        band_bursts[n][b] = 0;
        band_answered[n][b] = 0;
        band_done_cycle[n][b] = -1;
      end
    end
    if (fw_cut > 0) i_stream_cfg[0].wr_win_hi = i_stream_cfg[0].dst_base + ADDR_W'(fw_cut);

    // blocks of the streams interleaved, each band in the order the test names
    make_frames(blocks_sent);
    total = stim.size();
    for (int i = 0; i < total; i++) stim_drop.push_back(i == drop_beat);

    i_pix_valid = 1'b0;
    i_pix = '0;
    i_axi_awready = 1'b0;
    i_axi_wready = 1'b0;
    i_axi_bvalid = 1'b0;
    i_axi_bid = '0;
    i_axi_bresp = '0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    for (int n = 0; n < NUM_STREAMS; n++) i_frame_start[n] <= 1'b1;
    @(posedge i_clk);
    for (int n = 0; n < NUM_STREAMS; n++) i_frame_start[n] <= 1'b0;
    @(posedge i_clk);
    check(o_written_buf[0] == i_frame[0].dst_buf && o_written_rows[0] == '0,
          "frame start sets the buffer and clears the rows");

    if (reset_beat >= 0) begin
      // reset in traffic, then the whole frame again from the first cycle after reset
      while (total - stim.size() < reset_beat) @(posedge i_clk);
      i_rst_n <= 1'b0;
      @(posedge i_clk);
      @(posedge i_clk);
      check(!o_axi_awvalid && !o_axi_wvalid && !o_axi_bready && !o_pix_ready
            && o_written_rows == '0, "reset state");
      stim.delete();
      stim_drop.delete();
      for (int n = 0; n < NUM_STREAMS; n++) expect_aw[n].delete();
      w_q.delete();
      b_q.delete();
      i_axi_bvalid <= 1'b0;
      expect_mem.delete();
      got_mem.delete();
      for (int n = 0; n < NUM_STREAMS; n++) begin
        issued[n].delete();
        answered[n].delete();
        for (int b = 0; b < MAX_BANDS; b++) begin
          band_bursts[n][b] = 0;
          band_answered[n][b] = 0;
          band_done_cycle[n][b] = -1;
        end
        last_rows[n] = 0;
        blocks_written[n] = 0;
        blocks_sent[n] = 0;
        resp_count[n] = 0;
      end
      make_frames(blocks_sent);
      total = stim.size();
      for (int i = 0; i < total; i++) stim_drop.push_back(1'b0);
      reset_beat = -1;
      i_rst_n <= 1'b1;
      @(posedge i_clk);
      for (int n = 0; n < NUM_STREAMS; n++) i_frame_start[n] <= 1'b1;
      @(posedge i_clk);
      check(o_pix_ready, "samples refused in the first cycle after reset");
      for (int n = 0; n < NUM_STREAMS; n++) i_frame_start[n] <= 1'b0;
    end

    t0 = cycle;
    while (stim.size() > 0) @(posedge i_clk);
    t1 = cycle;
    // drain: every busy flag falls (the watchdog bounds it)
    begin
      bit busy;
      do begin
        @(posedge i_clk);
        busy = 0;
        for (int n = 0; n < NUM_STREAMS; n++) busy |= o_wr_busy[n];
      end while (busy || w_q.size() > 0 || b_q.size() > 0 || i_axi_bvalid);
    end
    repeat (10) @(posedge i_clk);

    // RESULTS
    if (drop_beat < 0 && err_stream < 0 && fw_cut == 0) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        check(expect_aw[n].size() == 0, $sformatf("%0d bursts never issued", expect_aw[n].size()));
      end
      foreach (expect_mem[a]) check(got_mem.exists(a), $sformatf("byte %h never written", a));
      for (int n = 0; n < streams; n++) begin
        int nbx;
        nbx = (out_w[n] + 127) / 128;
        check(last_rows[n] == out_h[n], $sformatf("stream %0d written rows %0d, want %0d", n,
                                                   last_rows[n], out_h[n]));
        check(blocks_written[n] == nbx * ((out_h[n] + 15) / 16), "blocks written count");
      end
      check(zero_beats == 0, "beats with WSTRB zero without a drop");
    end
    if (fw_cut > 0) begin
      check(fw_errors[0] > 0, "no write window error reported");
      check(last_rows[0] < out_h[0], "rows advanced past a refused burst");
    end
    if (err_stream >= 0) begin
      check(resp_errors[err_stream] > 0, "no write response error reported");
      check(!rows_after_error, "rows advanced after a write error");
      for (int n = 0; n < streams; n++) begin
        if (n != err_stream) check(last_rows[n] == out_h[n], "other stream disturbed by the error");
      end
    end
    if (want_rows >= 0) begin
      check(last_rows[err_stream] == want_rows,
            $sformatf("stream %0d ended at %0d written rows, want %0d", err_stream,
                      last_rows[err_stream], want_rows));
    end
    if (want_blocks >= 0) begin
      check(blocks_written[err_stream] == want_blocks,
            $sformatf("stream %0d wrote %0d blocks, want %0d", err_stream,
                      blocks_written[err_stream], want_blocks));
    end
    if (drop_beat >= 0) begin
      check(aw_after_drop <= 1, $sformatf("%0d AW of the dropped stream after the drop",
                                          aw_after_drop));
      check(live_w_after_drop <= 3, $sformatf("%0d live W beats of the dropped stream after the drop",
                                              live_w_after_drop));
      for (int n = 0; n < streams; n++) begin
        if (n != drop_stream) check(last_rows[n] == out_h[n], "other stream disturbed by the drop");
      end
      if ($test$plusargs("want_zero")) check(zero_beats > 0, "the drop cleared no strobes");
    end
    for (int n = 0; n < NUM_STREAMS; n++) check(!o_wr_busy[n], "busy after the drain");
    // every word has left the rings, so samples must be taken again
    check(o_pix_ready, "samples refused after the drain");

    $display("%s: %0d bursts, %0d beats in %0d cycles, %0d zero-strobe beats", test_name,
             aw_count, total, t1 - t0, zero_beats);
    tally.close(test_name);
  end

endmodule
