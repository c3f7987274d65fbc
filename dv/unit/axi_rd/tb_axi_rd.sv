// Read master testbench: request source, AXI memory and fill checker.
module tb_axi_rd;
  import kv_pkg::*;
  import kv_tb_checks_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int NUM = NUM_MSHRS;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_prev = 1'b1;
  logic rst_n = 1'b0;
  always #CLK_HALF clk = ~clk;

  // DUT PORTS
  stream_cfg_t                  cfg         [NUM_STREAMS];
  logic                         rrq_valid;
  logic                         rrq_ready;
  rd_req_t                      rrq;
  logic                         fill_valid;
  logic                         fill_ready;
  rd_fill_t                     fill;
  logic                         rd_err_valid[NUM_STREAMS];
  err_e                         rd_err_code [NUM_STREAMS];
  logic                         rd_busy     [NUM_STREAMS];
  logic        [  AXI_ID_W-1:0] arid;
  logic        [    ADDR_W-1:0] araddr;
  logic        [           7:0] arlen;
  logic        [           2:0] arsize;
  logic        [           1:0] arburst;
  logic        [           3:0] arcache;
  logic        [           2:0] arprot;
  logic        [           3:0] arqos;
  logic                         arvalid;
  logic                         arready;
  logic        [  AXI_ID_W-1:0] rid;
  logic        [AXI_DATA_W-1:0] rdata;
  logic        [           1:0] rresp;
  logic                         rlast;
  logic                         rvalid;
  logic                         rready;
  logic [NUM_SOURCES-1:0]                sof;
  logic [NUM_SOURCES-1:0][BUF_IDX_W-1:0] sof_buf;
  frame_t                       frame       [NUM_STREAMS];
  logic                         frame_start [NUM_STREAMS];
  logic        [ ROW_CNT_W-1:0] rows_avail  [NUM_STREAMS];

  kv_axi_rd u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_stream_cfg  (cfg),
      .i_sof         (sof),
      .i_sof_buf     (sof_buf),
      .i_frame       (frame),
      .i_frame_start (frame_start),
      .i_rows_avail  (rows_avail),
      .i_rrq_valid   (rrq_valid),
      .o_rrq_ready   (rrq_ready),
      .i_rrq         (rrq),
      .o_fill_valid  (fill_valid),
      .i_fill_ready  (fill_ready),
      .o_fill        (fill),
      .o_rd_err_valid(rd_err_valid),
      .o_rd_err_code (rd_err_code),
      .o_rd_busy     (rd_busy),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .o_axi_arcache (arcache),
      .o_axi_arprot  (arprot),
      .o_axi_arqos   (arqos),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (rresp),
      .i_axi_rlast   (rlast),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready)
  );

  function automatic logic [LINE_W-1:0] mem_line(input logic [ADDR_W-1:0] a);
    logic [LINE_W-1:0] d;
    for (int k = 0; k < 16; k++) begin
      d[32*k+:32] = 32'(a[ADDR_W-1:6]) * 32'h9E37_79B1 + 32'(k) * 32'h7F4A_7C15;
    end
    return d;
  endfunction

  // WINDOWS
  // Each stream reads a 1 MB window of its own.
  function automatic logic [ADDR_W-1:0] win_lo(input int n);
    return ADDR_W'(40'h10_0000_0000 + n * 40'h0_0100_0000);
  endfunction

  // MODEL STATE
  typedef struct {
    int                stream;
    logic [ADDR_W-1:0] addr;
    bit                in_window;
    bit                error;         // an error beat was sent for it
    longint            accept_cycle;
    bit                shown;         // its address has been on AR
    bit                doomed;        // its frame was overwritten before it was shown
    int                need;          // released rows the line needs
    bit                above;         // taken while its rows were not released
  } req_t;

  req_t reqs[int];  // by MSHR index, from acceptance to fill
  req_t offered[int];  // by MSHR index, from offer to fill
  int free_idx[$];
  int busy_cnt[NUM_STREAMS];
  int outside_pct = 0;
  int err_pct = 0;
  int rrq_pct = 60;
  int fill_ready_pct = 80;
  int arready_pct = 80;
  int rvalid_pct = 80;
  int lat_min = 5;
  int lat_max = 80;
  int requests_total = 3000;
  int requests_sent = 0;
  int fills_seen = 0;
  int err_seen[NUM_STREAMS];
  int stall_stream = -1;  // stream whose reads the memory holds back
  bit traffic_on = 1'b0;
  bit trace = 1'b0;

  // overrun model: a stream is stale from the cycle after an SOF that names the
  // buffer of its frame until its next frame start
  bit hold_stream[NUM_STREAMS];
  bit tb_stale[NUM_STREAMS];
  bit sof_pending[NUM_SOURCES];
  int sof_pending_buf[NUM_SOURCES];
  bit ar_wait_prev = 1'b0;
  int doomed_total = 0;
  int doomed_seen = 0;

  // released-row model: the count of each running stream rises, and falls at a
  // lost SOF; the three requests after a fall still name rows of the old count
  bit rows_on = 1'b0;
  int row_count[NUM_STREAMS];
  int row_height = 1200;
  int fall_left[NUM_STREAMS];
  int fall_need[NUM_STREAMS];
  int avail_hist[NUM_STREAMS][8];
  int above_count = 0;  // requests accepted while their rows were not released
  int above_shown = 0;
  bit stopped_short[NUM_STREAMS];

  // expected error reports, per stream, for the next cycle
  err_e exp_err[NUM_STREAMS];
  bit exp_valid[NUM_STREAMS];
  err_e exp2_err[NUM_STREAMS];
  bit exp2_valid[NUM_STREAMS];
  int timeout_reports[NUM_STREAMS];
  longint timeout_cycle[NUM_STREAMS];

  // AXI MEMORY
  typedef struct {
    int                idx;       // request index the burst serves, from the address
    logic [ADDR_W-1:0] addr;
    longint            due;
    int                beat;
    bit                err[2];
    longint            ar_cycle;
  } burst_t;

  burst_t id_q            [NUM_STREAMS]                                             [$];
  bit     r_active = 1'b0;
  int     r_id;
  longint ar_seen         [NUM_STREAMS];  // cycle of the oldest AR not yet answered

  // order of AR issue, for the class test
  int     ar_order        [          $];

  function automatic int find_idx(input int n, input logic [ADDR_W-1:0] a);
    foreach (reqs[i]) begin
      if (reqs[i].stream == n && reqs[i].addr == a) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit addr_offered(input int n, input logic [ADDR_W-1:0] a);
    foreach (offered[i]) begin
      if (offered[i].stream == n && offered[i].addr == a) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (rrq_valid && rrq_ready) begin
        $display("%0d req mshr %0d stream %0d addr %h", cycle, rrq.mshr, rrq.stream, rrq.addr);
      end
      if (arvalid && arready) begin
        $display("%0d ar id %0d addr %h", cycle, arid, araddr);
      end
      if (rvalid && rready) begin
        $display("%0d r id %0d last %0d outst %0d", cycle, rid, rlast, u_dut.outst_r[rid]);
      end
      if (fill_valid && fill_ready) begin
        $display("%0d fill mshr %0d error %0d", cycle, fill.mshr, fill.error);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_prev <= rst_n;
    if (!rst_n && !rst_prev) begin
      // handshakes close at the first edge of reset
      check(!arvalid && !rready && !rrq_ready, "AXI valid or ready in reset");
    end else if (traffic_on) begin
      // first presentation of an address on AR; a stale stream shows nothing new
      for (int n = 0; n < NUM_STREAMS; n++) begin
        avail_hist[n][cycle%8] = int'(rows_avail[n]);
      end
      if (arvalid && !ar_wait_prev) begin
        int idx;
        idx = find_idx(int'(arid), araddr);
        check(!tb_stale[int'(arid)], $sformatf(
              "stream %0d showed a read of an overwritten frame on AR (%h)", arid, araddr));
        if (idx >= 0) begin
          reqs[idx].shown = 1'b1;
          // with AR always ready a read is shown two cycles after its grant
          if (rows_on && frame[int'(arid)].running) begin
            check(reqs[idx].need <= avail_hist[int'(arid)][(cycle-2)%8], $sformatf(
                  "stream %0d showed a read of %0d rows with %0d released", arid, reqs[idx].need,
                  avail_hist[int'(arid)][(cycle-2)%8]));
            if (reqs[idx].above) begin
              above_shown++;
            end
          end
        end
      end
      ar_wait_prev = arvalid && !arready;

      // an SOF driven at the last edge was seen by the design in the cycle just ended
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (sof_pending[s]) begin
          for (int n = 0; n < NUM_STREAMS; n++) begin
            if (int'(cfg[n].source) == s && int'(frame[n].src_buf) == sof_pending_buf[s]) begin
              tb_stale[n] = 1'b1;
              foreach (reqs[i]) begin
                if (reqs[i].stream == n && !reqs[i].shown && reqs[i].in_window && !reqs[i].doomed) begin
                  reqs[i].doomed = 1'b1;
                  reqs[i].error  = 1'b1;
                  doomed_total++;
                end
              end
            end
          end
          sof_pending[s] = 1'b0;
        end
      end

      // error reports
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (rd_err_valid[n] && rd_err_code[n] == ERR_RD_TIMEOUT) begin
          timeout_reports[n]++;
          timeout_cycle[n] = cycle;
          check(
              id_q[n].size() != 0 && (cycle - id_q[n][0].ar_cycle) >= longint'(cfg[n].rd_timeout) - 4,
              $sformatf("stream %0d timeout without a read outstanding past the limit", n));
          check(!exp_valid[n] || exp_err[n] == ERR_RD_TIMEOUT, $sformatf(
                "stream %0d reported a timeout, expected %s", n, exp_err[n].name()));
        end else begin
          check(rd_err_valid[n] == exp_valid[n], $sformatf(
                "stream %0d error report %0b, expected %0b", n, rd_err_valid[n], exp_valid[n]));
          if (exp_valid[n]) begin
            check(
                rd_err_code[n] == exp_err[n], $sformatf(
                "stream %0d error code %s, expected %s", n, rd_err_code[n].name(), exp_err[n].name()
                ));
          end
        end
        // a request or beat is registered before it is handled, so its report
        // comes two cycles after the handshake
        exp_valid[n]  = exp2_valid[n];
        exp_err[n]    = exp2_err[n];
        exp2_valid[n] = 1'b0;
        exp2_err[n]   = ERR_NONE;
        check(rd_busy[n] == (busy_cnt[n] != 0), $sformatf(
              "stream %0d busy %0b with %0d reads", n, rd_busy[n], busy_cnt[n]));
      end

      // requests
      if (rrq_valid && rrq_ready) begin
        req_t r;
        r.stream = int'(rrq.stream);
        r.addr = rrq.addr;
        r.in_window = (rrq.addr >= cfg[r.stream].rd_win_lo) &&
                   ({1'b0, rrq.addr} + 41'd64 <= {1'b0, cfg[r.stream].rd_win_hi});
        r.error = !r.in_window;
        r.accept_cycle = cycle;
        r.shown = 1'b0;
        r.need = int'(rrq.need);
        r.above = rows_on && frame[r.stream].running && (r.need > int'(rows_avail[r.stream]));
        if (r.above) begin
          above_count++;
        end
        r.doomed = (tb_stale[r.stream] || stopped_short[r.stream]) && r.in_window;
        if (r.doomed) begin
          r.error = 1'b1;
          doomed_total++;
        end
        check(!reqs.exists(int'(rrq.mshr)), "request of a busy MSHR accepted");
        reqs[int'(rrq.mshr)] = r;
        busy_cnt[r.stream]++;
        requests_sent++;
        if (!r.in_window) begin
          exp2_valid[r.stream] = 1'b1;
          exp2_err[r.stream]   = ERR_RD_FIREWALL;
        end
        rrq_valid <= 1'b0;
      end
      if (!(rrq_valid && !rrq_ready)) begin
        if (requests_sent < requests_total && free_idx.size() != 0 && $urandom_range(
                99
            ) < rrq_pct) begin
          int idx;
          int n;
          logic [ADDR_W-1:0] a;
          free_idx.shuffle();
          idx = free_idx.pop_front();
          n   = $urandom_range(NUM_STREAMS - 1);
          while (hold_stream[n]) begin
            n = (n + 1) % NUM_STREAMS;
          end
          a   = win_lo(n) + ADDR_W'($urandom_range(16383)) * 64;
          if ($urandom_range(99) < outside_pct) begin
            case ($urandom_range(
                2
            ))
              0: a = win_lo(n) - 64;
              1: a = cfg[n].rd_win_hi;
              default: a = cfg[n].rd_win_hi - 32;
            endcase
          end
          while (addr_offered(
              n, a
          )) begin
            a = a + 64;
          end
          rrq_valid  <= 1'b1;
          rrq.mshr   <= MSHR_W'(idx);
          rrq.stream <= STREAM_W'(n);
          rrq.addr   <= a;
          if (rows_on) begin
            if (fall_left[n] > 0) begin
              rrq.need <= ROW_CNT_W'(fall_need[n] - fall_left[n]);
              fall_left[n]--;
            end else begin
              rrq.need <= ROW_CNT_W'($urandom_range(row_count[n], (row_count[n] > 0) ? 1 : 0));
            end
          end
          offered[idx] = '{stream: n, addr: a, in_window: 1'b0, error: 1'b0, accept_cycle: -1,
                           shown: 1'b0, doomed: 1'b0, need: 0, above: 1'b0};
        end
      end

      // read address channel
      if (arvalid && arready) begin
        burst_t b;
        int n;
        n = int'(arid);
        check(
            arlen == 8'd1 && arsize == 3'd5 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000,
            "AR burst fields");
        check(arqos == ((cfg[n].cls == CLASS_PREVIEW) ? 4'hC : 4'h4), "AR QoS of the class");
        b.idx = find_idx(n, araddr);
        check(b.idx >= 0, $sformatf("AR of stream %0d to %h matches no request", n, araddr));
        if (b.idx >= 0) begin
          check(reqs[b.idx].in_window, $sformatf(
                "AR to %h outside the window of stream %0d", araddr, n));
          check(!reqs[b.idx].doomed, $sformatf(
                "AR to %h of stream %0d after its frame was overwritten", araddr, n));
        end
        b.addr = araddr;
        b.due  = cycle + $urandom_range(lat_max, lat_min);
        if (n == stall_stream) begin
          b.due = cycle + 400;
        end
        b.beat = 0;
        b.err[0] = ($urandom_range(99) < err_pct);
        b.err[1] = ($urandom_range(99) < err_pct);
        b.ar_cycle = cycle;
        id_q[n].push_back(b);
        ar_order.push_back(n);
        if (trace) begin
          $display("%0d   burst due %0d queue %0d", cycle, b.due, id_q[n].size());
        end
      end
      arready <= ($urandom_range(99) < arready_pct);

      // read data channel: any ID whose oldest burst is due may send a beat
      if (rvalid && rready) begin
        burst_t b;
        b = id_q[r_id][0];
        if (b.err[b.beat] && b.idx >= 0) begin
          reqs[b.idx].error = 1'b1;
        end
        if (b.beat == 1) begin
          void'(id_q[r_id].pop_front());
          if (b.idx >= 0 && reqs[b.idx].error && reqs[b.idx].in_window) begin
            exp2_valid[r_id] = 1'b1;
            exp2_err[r_id]   = ERR_RD_RESP;
          end
        end else begin
          id_q[r_id][0].beat = 1;
        end
        r_active = 1'b0;
      end
      if (!r_active && $urandom_range(99) < rvalid_pct) begin
        int ids[$];
        ids.delete();
        for (int n = 0; n < NUM_STREAMS; n++) begin
          if (id_q[n].size() != 0 && id_q[n][0].due <= cycle) begin
            ids.push_back(n);
          end
        end
        if (ids.size() != 0) begin
          r_id = ids[$urandom_range(ids.size()-1)];
          r_active = 1'b1;
        end
      end
      rvalid <= r_active;
      if (r_active) begin
        burst_t b;
        logic [LINE_W-1:0] line;
        b = id_q[r_id][0];
        line = mem_line(b.addr);
        rid   <= AXI_ID_W'(r_id);
        rdata <= line[256*b.beat+:256];
        rresp <= b.err[b.beat] ? 2'b10 : 2'b00;
        rlast <= (b.beat == 1);
      end

      // fills
      if (fill_valid && fill_ready) begin
        int idx;
        idx = int'(fill.mshr);
        check(reqs.exists(idx), $sformatf("fill of MSHR %0d that has no request", idx));
        if (reqs.exists(idx)) begin
          check(fill.error == reqs[idx].error, $sformatf(
                "fill of MSHR %0d error %0b, expected %0b", idx, fill.error, reqs[idx].error));
          if (!reqs[idx].error) begin
            check(fill.data == mem_line(reqs[idx].addr), $sformatf("fill data of MSHR %0d", idx));
          end
          busy_cnt[reqs[idx].stream]--;
          if (reqs[idx].doomed) begin
            doomed_seen++;
          end
          if (fill.error) begin
            err_seen[reqs[idx].stream]++;
          end
          reqs.delete(idx);
          offered.delete(idx);
          free_idx.push_back(idx);
          fills_seen++;
        end
      end
      fill_ready <= ($urandom_range(99) < fill_ready_pct);
    end
  end

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid && !fill_ready |=> fill_valid && $stable(
      fill
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arid
  ));

  // SEQUENCES
  task automatic reset_models();
    reqs.delete();
    offered.delete();
    free_idx.delete();
    for (int i = 0; i < NUM; i++) begin
      free_idx.push_back(i);
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      id_q[n].delete();
      busy_cnt[n] = 0;
      exp_valid[n] = 1'b0;
      exp_err[n] = ERR_NONE;
      exp2_valid[n] = 1'b0;
      exp2_err[n] = ERR_NONE;
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      hold_stream[n] = 1'b0;
      tb_stale[n] = 1'b0;
      frame_start[n] = 1'b0;
      stopped_short[n] = 1'b0;
      fall_left[n] = 0;
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      sof_pending[s] = 1'b0;
    end
    sof = '0;
    sof_buf = '0;
    ar_wait_prev = 1'b0;
    r_active = 1'b0;
    rrq_valid = 1'b0;
    rrq = '0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    arready = 1'b0;
    fill_ready = 1'b0;
  endtask

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    reset_models();
    rst_n <= 1'b1;
  endtask

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while ((requests_sent < requests_total || reqs.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(reqs.size() == 0, $sformatf("%0d requests never filled", reqs.size()));
    repeat (4) @(posedge clk);
    for (int n = 0; n < NUM_STREAMS; n++) begin
      check(!rd_busy[n], $sformatf("stream %0d busy at the end", n));
    end
  endtask

  // OVERRUN
  // Pulses an SOF of source s into buffer b in the next cycle.
  task automatic pulse_sof(input int s, input int b);
    sof[s]     <= 1'b1;
    sof_buf[s] <= BUF_IDX_W'(b);
    @(posedge clk);
    sof_pending[s]  = 1'b1;
    sof_pending_buf[s] = b;
    sof[s] <= 1'b0;
  endtask

  // Begins the next frame of every stale stream once its reads have completed,
  // as the scheduler does, with a buffer that the last SOF did not name. With
  // late set, the producer starts writing the new buffer zero, one or two cycles
  // before the frame start, which the scheduler does not catch, so the new frame
  // is stale from its start.
  int late_starts = 0;

  task automatic restart_stale(input int limit, input bit late);
    bit restarted;
    restarted = 1'b0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (tb_stale[n]) begin
        int waited;
        int lag;
        logic [BUF_IDX_W-1:0] next_buf;
        // A second restart waits for the next edge, because its SOF would otherwise be written
        // twice in the time step that ends the first, and Verilator keeps the first write.
        if (restarted) @(posedge clk);
        restarted = 1'b1;
        hold_stream[n] = 1'b1;
        waited = 0;
        while ((busy_cnt[n] != 0 || (rrq_valid && int'(rrq.stream) == n)) && waited < limit) begin
          @(posedge clk);
          waited++;
        end
        check(busy_cnt[n] == 0, $sformatf("stream %0d: discarded reads never completed", n));
        next_buf = frame[n].src_buf + 1'b1;
        lag = late ? $urandom_range(2) : -1;
        if (lag > 0) begin
          pulse_sof(int'(cfg[n].source), int'(next_buf));
          repeat (lag - 1) @(posedge clk);
        end
        if (lag == 0) begin
          sof[cfg[n].source]     <= 1'b1;
          sof_buf[cfg[n].source] <= next_buf;
        end
        frame_start[n] <= 1'b1;
        frame[n].src_buf <= next_buf;
        @(posedge clk);
        frame_start[n] <= 1'b0;
        if (lag == 0) begin
          // as in pulse_sof, so another stream that reads this buffer goes stale too
          sof_pending[cfg[n].source] = 1'b1;
          sof_pending_buf[cfg[n].source] = int'(next_buf);
          sof[cfg[n].source] <= 1'b0;
        end
        tb_stale[n] = (lag >= 0);
        if (lag >= 0) begin
          late_starts++;
        end
        hold_stream[n] = 1'b0;
      end
    end
  endtask

  task automatic run_overrun();
    for (int k = 0; k < 24; k++) begin
      int n;
      repeat ($urandom_range(100, 600)) @(posedge clk);
      n = $urandom_range(NUM_STREAMS - 1);
      if (k % 4 == 3) begin
        // an SOF into a buffer that no stream reads changes nothing
        int unread;
        unread = 0;
        for (int b = 0; b < 4; b++) begin
          bit used;
          used = 1'b0;
          for (int m = 0; m < NUM_STREAMS; m++) begin
            if (cfg[m].source == cfg[n].source && int'(frame[m].src_buf) == b) used = 1'b1;
          end
          if (!used) unread = b;
        end
        pulse_sof(int'(cfg[n].source), unread);
        repeat (20) @(posedge clk);
        for (int m = 0; m < NUM_STREAMS; m++) begin
          check(!tb_stale[m], "SOF of an unread buffer made a stream stale");
        end
      end else begin
        pulse_sof(int'(cfg[n].source), int'(frame[n].src_buf));
        repeat ($urandom_range(10, 150)) @(posedge clk);
        restart_stale(20000, (k % 4 == 1));
        // a stream that began stale discards the reads of its new frame too
        repeat ($urandom_range(20, 120)) @(posedge clk);
        restart_stale(20000, 1'b0);
      end
    end
    drain(100000);
    $display("%s: %0d reads discarded, %0d of them seen as error fills", test_name, doomed_total,
             doomed_seen);
    check(doomed_total > 50, $sformatf("only %0d reads were discarded", doomed_total));
    check(late_starts > 3, $sformatf("only %0d frames began on a buffer overwritten late", late_starts));
    check(doomed_seen == doomed_total, "a discarded read did not complete as an error fill");
  endtask

  // LOST SOF
  always @(posedge clk) begin
    if (rows_on) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (frame[n].running && (cycle % 2 == 0) && (row_count[n] < row_height)) begin
          row_count[n]++;
        end
        rows_avail[n] <= ROW_CNT_W'(frame[n].running ? row_count[n] : 0);
      end
    end
  end

  task automatic run_rows();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      frame[n].running = 1'b1;
      row_count[n] = 100;
    end
    rows_on = 1'b1;

    // counts that fall with reads queued and in flight, and rise again
    for (int k = 0; k < 40; k++) begin
      int n;
      repeat ($urandom_range(60, 250)) @(posedge clk);
      n = $urandom_range(NUM_STREAMS - 1);
      fall_need[n] = row_count[n] + 1;
      row_count[n] = (k % 3 == 0) ? 0 : $urandom_range(row_count[n] / 2);
      fall_left[n] = 3;
      if (row_count[n] + 400 > row_height) begin
        row_count[n] = 0;
      end
    end

    // a stream that stops while held: its reads that were never shown complete
    // without a bus read, as error fills (held reads of the other streams first
    // give back their MSHRs)
    repeat (2 * row_height) @(posedge clk);
    fall_need[0] = row_height;
    fall_left[0] = 3;
    row_count[0] = 0;
    repeat (40) @(posedge clk);
    hold_stream[0] = 1'b1;
    frame[0].running <= 1'b0;
    @(posedge clk);
    stopped_short[0] = 1'b1;
    foreach (reqs[i]) begin
      if (reqs[i].stream == 0 && !reqs[i].shown && reqs[i].in_window && !reqs[i].doomed) begin
        reqs[i].doomed = 1'b1;
        reqs[i].error  = 1'b1;
        doomed_total++;
      end
    end
    begin
      int waited;
      waited = 0;
      while ((busy_cnt[0] != 0 || (rrq_valid && int'(rrq.stream) == 0)) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      check(busy_cnt[0] == 0, "stream 0: reads of the stopped stream never completed");
    end
    frame_start[0] <= 1'b1;
    frame[0].running <= 1'b1;
    row_count[0] = 300;
    @(posedge clk);
    frame_start[0] <= 1'b0;
    stopped_short[0] = 1'b0;
    hold_stream[0] = 1'b0;

    drain(100000);
    $display("%s: %0d reads taken above the count, %0d shown once released, %0d discarded",
             test_name, above_count, above_shown, doomed_total);
    check(above_count > 20, $sformatf("only %0d reads were taken above the count", above_count));
    check(above_shown > 10, $sformatf("only %0d held reads were shown later", above_shown));
    check(doomed_total > 0, "no read of the stopped stream was discarded");
    check(doomed_seen == doomed_total, "a discarded read did not complete as an error fill");
  endtask

  // MAIN
  initial begin
    read_test("axi_random");
    trace = $test$plusargs("trace");
    for (int n = 0; n < NUM_STREAMS; n++) begin
      cfg[n] = '0;
      cfg[n].enable = 1'b1;
      cfg[n].cls = (n == 1) ? CLASS_PREVIEW : CLASS_BULK;
      cfg[n].rd_win_lo = win_lo(n);
      cfg[n].rd_win_hi = win_lo(n) + 40'h0010_0000;
      cfg[n].rd_timeout = '0;
      cfg[n].source = SOURCE_W'(n % NUM_SOURCES);
      timeout_reports[n] = 0;
      err_seen[n] = 0;
      frame[n] = '0;
      rows_avail[n] = '0;
      // streams 0 and 2 share source 0 and its buffer 0; 1 and 3 read buffers 1 and 2
      frame[n].src_buf = BUF_IDX_W'((n < 2) ? 0 : n - 1);
      if (n == 2) begin
        frame[n].src_buf = '0;
      end
    end
    reset_models();
    case (test_kind)
      "axi_firewall": outside_pct = 15;
      "axi_error": err_pct = 5;
      "axi_timeout", "axi_class": begin
        outside_pct = 0;
        err_pct = 0;
      end
      "axi_backpressure": begin
        fill_ready_pct = 30;
        arready_pct = 30;
        rvalid_pct = 50;
      end
      "axi_rows": begin
        outside_pct = 2;
        err_pct = 1;
        arready_pct = 100;
        rrq_pct = 80;
        requests_total = 8000;
      end
      "axi_overrun": begin
        outside_pct = 2;
        err_pct = 1;
        arready_pct = 50;
        rrq_pct = 80;
        requests_total = 6000;
      end
      default: begin
        outside_pct = 2;
        err_pct = 1;
      end
    endcase
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    traffic_on = 1'b1;

    case (test_kind)
      "axi_timeout": begin
        // stream 2 waits 400 cycles for its data, past a limit of 150; the
        // request rate is low so that the others are answered within it
        rrq_pct = 10;
        for (int n = 0; n < NUM_STREAMS; n++) begin
          cfg[n].rd_timeout = 24'd150;
        end
        stall_stream   = 2;
        requests_total = 200;
        drain(5000);
        check(timeout_reports[2] >= 1, "no timeout of the held stream");
        check(timeout_reports[0] == 0 && timeout_reports[1] == 0 && timeout_reports[3] == 0,
              "timeout of a stream that was answered in time");
        // once reported, the timeout waits for the stream to go idle
        begin
          int reports_before;
          reports_before = timeout_reports[2];
          stall_stream   = -1;
          requests_total += 200;
          drain(5000);
          check(timeout_reports[2] == reports_before, "timeout reported again without a new hold");
          stall_stream = 2;
          requests_total += 100;
          drain(5000);
          check(timeout_reports[2] > reports_before,
                "timeout not armed again after the stream went idle");
        end
      end
      "axi_class": begin
        // hold AR while requests of all streams queue up, then release it;
        // past the few already in the issue queue, PREVIEW goes first
        int seen_bulk;
        arready_pct = 0;
        rrq_pct = 100;
        requests_total = 40;
        repeat (60) @(posedge clk);
        arready_pct = 100;
        drain(5000);
        seen_bulk = 0;
        for (int k = 4; k < ar_order.size(); k++) begin
          if (ar_order[k] != 1) begin
            seen_bulk = 1;
          end else begin
            check(!seen_bulk, $sformatf("PREVIEW read issued at position %0d after a BULK read", k
                  ));
          end
        end
        check(ar_order.size() == 40, $sformatf("%0d reads issued of 40", ar_order.size()));
        $display("%s: AR order %p", test_name, ar_order);
      end
      "axi_reset": begin
        requests_total = 100000;
        repeat (1500) @(posedge clk);
        traffic_on = 1'b0;
        do_reset(4);
        requests_sent  = 0;
        requests_total = 1500;
        @(posedge clk);
        traffic_on = 1'b1;
        drain(20000);
      end
      "axi_overrun": run_overrun();
      "axi_rows": run_rows();
      default: drain(100000);
    endcase

    $display("%s: %0d requests, %0d fills, errors by stream %p", test_name, requests_sent,
             fills_seen, err_seen);
    finish_test();
  end

  // WATCHDOG
  initial begin
    run_watchdog(200000);
  end

endmodule
