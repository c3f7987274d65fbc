// Bus functional models around the engine: APB driver, AXI memory, producers and IMU.
package kv_bfm_pkg;

  // CHECK ACCOUNTING
  class kv_report;
    static string test_name = "tb_eis";
    static int    passed = 0;
    static int    failed = 0;
    static int    shown = 0;

    static function void check(bit ok, string what);
      if (ok) begin
        passed++;
        return;
      end
      failed++;
      if (what != "" && shown < 40) begin
        shown++;
        $display("%s: FAIL %s", test_name, what);
      end
    endfunction

    static function void error(string what);
      check(0, what);
    endfunction

    static function void note(string what);
      $display("%s: %s", test_name, what);
    endfunction
  endclass

  // APB DRIVER
  class kv_apb_driver;
    virtual kv_apb_if vif;
    int unsigned accesses = 0;

    function new(virtual kv_apb_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    // With aligned set the caller is at a clock edge and the setup phase starts there.
    task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit err, input bit aligned = 0);
      if (!aligned) @(posedge vif.clk);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : 32'h0;
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'($urandom_range(0, 7));
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
      end
      rdata = vif.prdata;
      err = vif.pslverr;
      accesses++;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      bit err;
      access(1'b1, addr, data, strb, unused, err);
      kv_report::check(err === 1'b0, $sformatf("APB write of 0x%03h answered PSLVERR", addr));
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit err;
      access(1'b0, addr, 32'h0, 4'h0, data, err);
      kv_report::check(err === 1'b0, $sformatf("APB read of 0x%03h answered PSLVERR", addr));
    endtask
  endclass

  // AXI MEMORY
  typedef struct {
    bit [1:0]  id;
    bit [39:0] addr;
    longint    due;
    bit [1:0]  resp;
  } rd_txn_t;

  typedef struct {
    bit [1:0]  id;
    bit [39:0] addr;
    int        len;
  } aw_txn_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  strb;
    bit         last;
  } w_beat_t;

  typedef struct {
    bit [1:0]  id;
    bit [1:0]  resp;
    longint    due;
    bit [39:0] addr;  // burst the response answers
    int        len;
  } b_txn_t;

  typedef struct {
    bit [39:0] lo;
    bit [39:0] hi;
    bit [1:0]  resp;
    bit        on_write;
  } err_range_t;

  // Hooks for the scoreboard, called as transactions are accepted.
  virtual class kv_axi_observer;
    pure virtual function void on_read(bit [1:0] id, bit [39:0] addr, longint cycle,
                                       longint presented);
    pure virtual function void on_write(bit [1:0] id, bit [39:0] addr, bit [31:0] strb,
                                        longint cycle);
    // Called as the design takes a write response.
    virtual function void on_bresp(bit [1:0] id, bit [39:0] addr, int len, bit [1:0] resp,
                                   longint cycle);
    endfunction
  endclass

  class kv_axi_mem;
    virtual kv_axi_if vif;
    kv_axi_observer   observer;

    bit [511:0]  line[bit [33:0]];  // 64-byte lines by address / 64
    err_range_t  err_ranges[$];

    // latency and backpressure
    int lat_min = 150;
    int lat_max = 250;
    int b_lat_min = 8;
    int b_lat_max = 60;
    int ar_ready_pct = 70;
    int aw_ready_pct = 70;
    int w_ready_pct = 75;
    int r_valid_pct = 85;
    int b_valid_pct = 85;

    // channel state
    rd_txn_t rq[4][$];
    aw_txn_t awq[$];
    w_beat_t wq[$];
    b_txn_t  bq[4][$];
    bit      r_busy = 0;
    int      r_id = 0;
    int      r_beat = 0;
    bit      b_busy = 0;
    int      b_id = 0;
    bit      in_reset = 1;
    longint  cycle = 0;

    // previous cycle, for the stability rule
    bit          ar_wait = 0;
    longint      ar_since = 0;
    bit [41:0]   ar_prev;
    bit          aw_wait = 0;
    bit [49:0]   aw_prev;
    bit          w_wait = 0;
    bit [288:0]  w_prev;

    // statistics
    int      reads = 0;
    int      writes = 0;
    int      read_errors = 0;
    int      write_errors = 0;
    longint  write_bytes[4];
    longint  first_write[4];
    longint  last_write[4];

    function new(virtual kv_axi_if vif);
      this.vif = vif;
      foreach (write_bytes[n]) begin
        write_bytes[n] = 0;
        first_write[n] = -1;
        last_write[n] = -1;
      end
    endfunction

    function void load_line(bit [39:0] addr, bit [511:0] data);
      line[addr[39:6]] = data;
    endfunction

    function bit [7:0] read_byte(bit [39:0] addr);
      bit [511:0] word;
      if (!line.exists(addr[39:6])) return 8'h00;
      word = line[addr[39:6]];
      return word[addr[5:0]*8+:8];
    endfunction

    // Fill a range with a pattern that no frame produces by chance.
    function void fill_pattern(bit [39:0] base, longint bytes);
      for (longint offset = 0; offset < bytes; offset += 64) begin
        bit [511:0] word;
        for (int b = 0; b < 64; b++) word[b*8+:8] = pattern_byte(base + offset + b);
        line[(base + offset) >> 6] = word;
      end
    endfunction

    static function bit [7:0] pattern_byte(bit [39:0] addr);
      return 8'hA5 ^ addr[7:0] ^ {addr[11:8], addr[15:12]};
    endfunction

    function bit [1:0] error_for(bit [39:0] addr, bit on_write);
      foreach (err_ranges[k])
        if (err_ranges[k].on_write == on_write && addr >= err_ranges[k].lo && addr < err_ranges[k].hi)
          return err_ranges[k].resp;
      return 2'b00;
    endfunction

    // Abandon everything in flight, as the interconnect does when the block is reset.
    function void reset(bit asserted);
      in_reset = asserted;
      foreach (rq[n]) rq[n].delete();
      foreach (bq[n]) bq[n].delete();
      awq.delete();
      wq.delete();
      r_busy = 0;
      b_busy = 0;
      ar_wait = 0;
      aw_wait = 0;
      w_wait = 0;
    endfunction

    function bit chance(int pct);
      return $urandom_range(0, 99) < pct;
    endfunction

    task run();
      vif.arready <= 1'b0;
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.rvalid  <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.rid     <= '0;
      vif.rdata   <= '0;
      vif.rresp   <= '0;
      vif.rlast   <= 1'b0;
      vif.bid     <= '0;
      vif.bresp   <= '0;
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (in_reset) begin
          vif.arready <= 1'b0;
          vif.awready <= 1'b0;
          vif.wready  <= 1'b0;
          vif.rvalid  <= 1'b0;
          vif.bvalid  <= 1'b0;
          continue;
        end
        sample_ar();
        sample_aw();
        sample_w();
        sample_r();
        sample_b();
        complete_writes();
        vif.arready <= chance(ar_ready_pct);
        vif.awready <= chance(aw_ready_pct);
        vif.wready  <= chance(w_ready_pct);
        drive_r();
        drive_b();
      end
    endtask

    // READ ADDRESS
    function void sample_ar();
      bit [41:0] now;
      now = {vif.arid, vif.araddr};
      if (ar_wait)
        kv_report::check(vif.arvalid === 1'b1 && now == ar_prev,
                         "ARVALID dropped or AR payload changed before ARREADY");
      // Remember the first cycle of each address, the one in which the design decided to read.
      if (vif.arvalid === 1'b1 && !ar_wait) ar_since = cycle;
      ar_wait = (vif.arvalid === 1'b1) && (vif.arready !== 1'b1);
      ar_prev = now;
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        rd_txn_t txn;
        kv_report::check(vif.arlen == 8'd1 && vif.arsize == 3'd5 && vif.arburst == 2'b01,
                         $sformatf("AR len %0d size %0d burst %0d, expected a 2-beat INCR of 32 bytes",
                                   vif.arlen, vif.arsize, vif.arburst));
        kv_report::check(vif.arcache == 4'b0011 && vif.arprot == 3'b000,
                         $sformatf("AR cache %b prot %b", vif.arcache, vif.arprot));
        kv_report::check(vif.araddr[5:0] == 6'd0,
                         $sformatf("AR address 0x%010h is not line aligned", vif.araddr));
        txn.id = vif.arid;
        txn.addr = vif.araddr;
        txn.due = cycle + $urandom_range(lat_min, lat_max);
        txn.resp = error_for(vif.araddr, 1'b0);
        if (txn.resp != 2'b00) read_errors++;
        rq[txn.id].push_back(txn);
        reads++;
        if (observer != null) observer.on_read(txn.id, txn.addr, cycle, ar_since);
      end
    endfunction

    // WRITE ADDRESS AND DATA
    function void sample_aw();
      bit [49:0] now;
      now = {vif.awid, vif.awaddr, vif.awlen};
      if (aw_wait)
        kv_report::check(vif.awvalid === 1'b1 && now == aw_prev,
                         "AWVALID dropped or AW payload changed before AWREADY");
      aw_wait = (vif.awvalid === 1'b1) && (vif.awready !== 1'b1);
      aw_prev = now;
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        aw_txn_t txn;
        kv_report::check(vif.awsize == 3'd5 && vif.awburst == 2'b01,
                         $sformatf("AW size %0d burst %0d", vif.awsize, vif.awburst));
        kv_report::check(vif.awcache == 4'b0011 && vif.awprot == 3'b000,
                         $sformatf("AW cache %b prot %b", vif.awcache, vif.awprot));
        kv_report::check(vif.awaddr[4:0] == 5'd0,
                         $sformatf("AW address 0x%010h is not beat aligned", vif.awaddr));
        kv_report::check((vif.awaddr >> 12) == ((vif.awaddr + 32 * (vif.awlen + 1) - 1) >> 12),
                         $sformatf("AW burst at 0x%010h len %0d crosses 4 KB", vif.awaddr,
                                   vif.awlen));
        txn.id = vif.awid;
        txn.addr = vif.awaddr;
        txn.len = vif.awlen;
        awq.push_back(txn);
      end
    endfunction

    function void sample_w();
      bit [288:0] now;
      now = {vif.wdata, vif.wstrb, vif.wlast};
      if (w_wait)
        kv_report::check(vif.wvalid === 1'b1 && now == w_prev,
                         "WVALID dropped or W payload changed before WREADY");
      w_wait = (vif.wvalid === 1'b1) && (vif.wready !== 1'b1);
      w_prev = now;
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        w_beat_t beat;
        beat.data = vif.wdata;
        beat.strb = vif.wstrb;
        beat.last = vif.wlast;
        wq.push_back(beat);
      end
    endfunction

    // Apply a burst once its address and all of its beats have arrived.
    function void complete_writes();
      while (awq.size() > 0 && wq.size() >= awq[0].len + 1) begin
        aw_txn_t txn;
        b_txn_t  rsp;
        txn = awq.pop_front();
        rsp.id = txn.id;
        rsp.resp = error_for(txn.addr, 1'b1);
        rsp.due = cycle + $urandom_range(b_lat_min, b_lat_max);
        rsp.addr = txn.addr;
        rsp.len = txn.len;
        if (rsp.resp != 2'b00) write_errors++;
        for (int k = 0; k <= txn.len; k++) begin
          w_beat_t beat;
          bit [39:0] addr;
          beat = wq.pop_front();
          addr = txn.addr + 32 * k;
          kv_report::check(beat.last == (k == txn.len),
                           $sformatf("WLAST %0d on beat %0d of a burst of %0d", beat.last, k,
                                     txn.len + 1));
          if (observer != null && beat.strb != 0) observer.on_write(txn.id, addr, beat.strb, cycle);
          if (rsp.resp == 2'b00)
            for (int b = 0; b < 32; b++)
              if (beat.strb[b]) begin
                bit [511:0] word;
                bit [39:0] byte_addr;
                byte_addr = addr + b;
                word = line.exists(byte_addr[39:6]) ? line[byte_addr[39:6]] : '0;
                word[byte_addr[5:0]*8+:8] = beat.data[b*8+:8];
                line[byte_addr[39:6]] = word;
                write_bytes[txn.id]++;
              end
        end
        if (first_write[txn.id] < 0) first_write[txn.id] = cycle;
        last_write[txn.id] = cycle;
        writes++;
        bq[txn.id].push_back(rsp);
      end
    endfunction

    // READ DATA
    function void sample_r();
      if (r_busy && vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
        r_beat++;
        if (r_beat == 2) begin
          void'(rq[r_id].pop_front());
          r_busy = 0;
        end
      end
    endfunction

    function void drive_r();
      bit [511:0] data;
      rd_txn_t txn;
      // Hold a beat that was not taken.
      if (vif.rvalid === 1'b1 && vif.rready !== 1'b1 && r_busy) return;
      if (!r_busy) begin
        int ready_ids[$];
        for (int n = 0; n < 4; n++) if (rq[n].size() > 0 && rq[n][0].due <= cycle) ready_ids.push_back(n);
        if (ready_ids.size() == 0 || !chance(r_valid_pct)) begin
          vif.rvalid <= 1'b0;
          return;
        end
        r_id = ready_ids[$urandom_range(0, ready_ids.size() - 1)];
        r_beat = 0;
        r_busy = 1;
      end else if (!chance(r_valid_pct)) begin
        vif.rvalid <= 1'b0;
        return;
      end
      txn = rq[r_id][0];
      data = line.exists(txn.addr[39:6]) ? line[txn.addr[39:6]] : {16{32'hDEAD_BEEF}};
      vif.rvalid <= 1'b1;
      vif.rid    <= 2'(r_id);
      vif.rdata  <= (r_beat == 0) ? data[255:0] : data[511:256];
      vif.rresp  <= txn.resp;
      vif.rlast  <= (r_beat == 1);
    endfunction

    // WRITE RESPONSE
    function void sample_b();
      if (b_busy && vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
        if (observer != null)
          observer.on_bresp(2'(b_id), bq[b_id][0].addr, bq[b_id][0].len, bq[b_id][0].resp, cycle);
        void'(bq[b_id].pop_front());
        b_busy = 0;
      end
    endfunction

    function void drive_b();
      int ready_ids[$];
      if (b_busy && vif.bvalid === 1'b1) return;
      for (int n = 0; n < 4; n++) if (bq[n].size() > 0 && bq[n][0].due <= cycle) ready_ids.push_back(n);
      if (ready_ids.size() == 0 || !chance(b_valid_pct)) begin
        vif.bvalid <= 1'b0;
        return;
      end
      b_id = ready_ids[$urandom_range(0, ready_ids.size() - 1)];
      b_busy = 1;
      vif.bvalid <= 1'b1;
      vif.bid    <= 2'(b_id);
      vif.bresp  <= bq[b_id][0].resp;
    endfunction

    function int outstanding_reads();
      int total = 0;
      foreach (rq[n]) total += rq[n].size();
      return total;
    endfunction
  endclass

  // ISP PRODUCER
  class kv_src_frame;
    longint sof_cycle;
    int     buffer;
    longint stamp;
    longint release_cycle[];  // cycle in which each row was released
    bit     complete;
    bit     lost;  // its SOF pulse was left out
  endclass

  class kv_producer;
    virtual kv_prod_if vif;
    int     src;
    int     height = 384;
    int     line_time = 64;  // cycles per released row
    int     vblank = 2000;
    int     ring_count = 3;
    int     exposure = 2000;  // ticks between row-0 exposure start and the SOF
    bit     enabled = 0;
    bit     stop_at_end = 0;  // stop once the frame being written is complete
    longint stall_from = -1;
    longint stall_until = -1;
    int     lose_sof = 0;  // frame starts whose SOF pulse is left out

    longint cycle = 0;
    int     rows = 0;
    int     buffer = -1;
    bit     writing = 0;
    longint next_event = 0;
    bit     complete_buffer[4];
    kv_src_frame frames[$];

    function new(virtual kv_prod_if vif, int src);
      this.vif = vif;
      this.src = src;
      foreach (complete_buffer[b]) complete_buffer[b] = 0;
    endfunction

    // First SOF after the given number of cycles.
    function void start(int delay);
      enabled = 1;
      stop_at_end = 0;
      next_event = cycle + delay;
    endfunction

    // First SOF when the timebase reaches a value, so runs after a reset line up.
    function void start_at(longint at_timebase);
      enabled = 1;
      stop_at_end = 0;
      next_event = cycle + (at_timebase - longint'(vif.timebase));
    endfunction

    function void stall(int from_now, int length);
      stall_from = cycle + from_now;
      stall_until = cycle + from_now + length;
    endfunction

    function void reset();
      rows = 0;
      writing = 0;
      enabled = 0;
      stop_at_end = 0;
      buffer = -1;
      stall_from = -1;
      stall_until = -1;
      foreach (complete_buffer[b]) complete_buffer[b] = 0;
      frames.delete();
    endfunction

    task run();
      vif.sof[src] <= 1'b0;
      vif.sof_buf[src] <= '0;
      vif.sof_stamp[src] <= '0;
      vif.rows_released[src] <= '0;
      forever begin
        @(posedge vif.clk);
        cycle++;
        vif.sof[src] <= 1'b0;
        if (!enabled) continue;
        if (cycle >= stall_from && cycle < stall_until) begin
          next_event++;
          continue;
        end
        if (cycle < next_event) continue;
        if (!writing && stop_at_end) begin
          enabled = 0;
          continue;
        end
        if (!writing) begin
          kv_src_frame frame;
          buffer = (buffer + 1) % ring_count;
          complete_buffer[buffer] = 0;
          frame = new();
          frame.sof_cycle = cycle + 1;
          frame.buffer = buffer;
          // The timebase of the SOF cycle is one above the value seen at this edge.
          frame.stamp = longint'(vif.timebase) + 1 - exposure;
          frame.release_cycle = new[height];
          frame.complete = 0;
          frame.lost = lose_sof > 0;
          frames.push_back(frame);
          if (frames.size() <= 40)
            kv_report::note($sformatf("cycle %0d source %0d SOF into buffer %0d", cycle + 1, src, buffer));
          // A lost pulse leaves the buffer index and stamp of the frame before at the port.
          if (lose_sof > 0) begin
            lose_sof--;
            kv_report::note($sformatf("cycle %0d source %0d SOF pulse lost", cycle + 1, src));
          end else begin
            vif.sof[src] <= 1'b1;
            vif.sof_buf[src] <= 2'(buffer);
            vif.sof_stamp[src] <= 64'(frame.stamp);
          end
          vif.rows_released[src] <= '0;
          rows = 0;
          writing = 1;
          next_event = cycle + line_time;
        end else begin
          frames[$].release_cycle[rows] = cycle + 1;
          rows++;
          vif.rows_released[src] <= 13'(rows);
          if (rows == height) begin
            writing = 0;
            if (stop_at_end) enabled = 0;
            frames[$].complete = 1;
            complete_buffer[buffer] = 1;
            next_event = cycle + vblank;
          end else begin
            next_event = cycle + line_time;
          end
        end
      end
    endtask

    // Whether a luma row (or a chroma row) of a buffer had been released in a given cycle.
    function bit released_at(int buf_index, bit chroma, int row, longint when);
      int luma_row;
      luma_row = chroma ? 2 * row + 1 : row;
      for (int k = frames.size() - 1; k >= 0; k--)
        if (frames[k].buffer == buf_index && frames[k].sof_cycle <= when)
          return luma_row < frames[k].release_cycle.size() && frames[k].release_cycle[luma_row] != 0 &&
              frames[k].release_cycle[luma_row] <= when;
      return 0;
    endfunction

    // Whether a luma row (or a chroma row) of a buffer may be read now.
    function bit released(int buf_index, bit chroma, int row);
      int luma_row;
      luma_row = chroma ? 2 * row + 1 : row;
      if (frames.size() > 0 && frames[$].buffer == buf_index && !frames[$].complete)
        return luma_row < rows;
      return complete_buffer[buf_index];
    endfunction
  endclass

  // DISPLAY TRIGGERS
  class kv_trigger_gen;
    virtual kv_prod_if vif;
    int     period[4];
    longint next[4];
    bit     enabled[4];
    longint cycle = 0;
    longint pulses[4][$];

    function new(virtual kv_prod_if vif);
      this.vif = vif;
      foreach (enabled[n]) enabled[n] = 0;
    endfunction

    function void start(int stream, int period_cycles, int phase);
      enabled[stream] = 1;
      period[stream] = period_cycles;
      next[stream] = cycle + phase;
    endfunction

    function void stop_all();
      foreach (enabled[n]) enabled[n] = 0;
    endfunction

    task run();
      vif.trigger <= '0;
      forever begin
        @(posedge vif.clk);
        cycle++;
        for (int n = 0; n < 4; n++) begin
          bit pulse;
          pulse = enabled[n] && cycle == next[n];
          vif.trigger[n] <= pulse;
          if (pulse) begin
            next[n] += period[n];
            pulses[n].push_back(cycle + 1);
          end
        end
      end
    endtask
  endclass

  // IMU STREAM
  class kv_imu_sample;
    longint stamp;  // timebase in the cycle of acceptance
    int     raw[3];
    int     count;
    longint cycle;
  endclass

  class kv_imu_gen;
    virtual kv_imu_if  vif;
    virtual kv_prod_if pvif;
    real    tick_seconds = 1.0e-6;
    int     period = 125;  // ticks between samples
    int     bias_raw[3];  // added to every sample, removed by the bias registers
    real    shake_amp[3];  // rad
    real    shake_freq[3];  // Hz
    real    shake_phase[3];
    real    pan_start[$];  // seconds since the stream began
    real    pan_stop[$];
    real    pan_x[$];  // rad/s
    real    pan_y[$];
    real    pan_z[$];
    int     gap_at[$];  // sample numbers at which samples go missing
    int     gap_len[$];
    int     burst_at[$];  // samples held back and then sent back to back
    int     burst_len[$];
    int     delay_max = 3;  // cycles a sample may wait before TVALID
    bit     enabled = 0;
    longint origin = 0;
    int     number = 0;
    bit [15:0] count = 0;
    kv_imu_sample accepted[$];

    function new(virtual kv_imu_if vif, virtual kv_prod_if pvif);
      this.vif = vif;
      this.pvif = pvif;
      foreach (bias_raw[i]) begin
        bias_raw[i] = 0;
        shake_amp[i] = 0.0;
        shake_freq[i] = 1.0;
        shake_phase[i] = 0.0;
      end
    endfunction

    // Hand shake of a few hertz with sub-degree amplitude on every axis.
    function void hand_shake(real degrees);
      for (int i = 0; i < 3; i++) begin
        shake_amp[i] = degrees * 3.14159265358979 / 180.0 * (0.5 + $urandom_range(0, 500) / 1000.0);
        shake_freq[i] = 2.0 + $urandom_range(0, 6000) / 1000.0;
        shake_phase[i] = $urandom_range(0, 6283) / 1000.0;
      end
    endfunction

    function void add_pan(real start_s, real stop_s, real rate_x, real rate_y, real rate_z);
      pan_start.push_back(start_s);
      pan_stop.push_back(stop_s);
      pan_x.push_back(rate_x);
      pan_y.push_back(rate_y);
      pan_z.push_back(rate_z);
    endfunction

    function void add_gap(int at_sample, int length);
      gap_at.push_back(at_sample);
      gap_len.push_back(length);
    endfunction

    function real rate(int axis, real t);
      real value;
      value = shake_amp[axis] * 2.0 * 3.14159265358979 * shake_freq[axis] *
          $cos(2.0 * 3.14159265358979 * shake_freq[axis] * t + shake_phase[axis]);
      foreach (pan_start[k])
        if (t >= pan_start[k] && t < pan_stop[k])
          value += (axis == 0) ? pan_x[k] : (axis == 1) ? pan_y[k] : pan_z[k];
      return value;
    endfunction

    function void add_burst(int at_sample, int length);
      burst_at.push_back(at_sample);
      burst_len.push_back(length);
    endfunction

    // A held sample becomes due with the first sample after its burst.
    function longint due_at(int sample);
      longint due;
      due = origin + longint'(sample) * period + ((sample * 7919) % (delay_max + 1));
      foreach (burst_at[k])
        if (sample >= burst_at[k] && sample < burst_at[k] + burst_len[k])
          due = origin + longint'(burst_at[k] + burst_len[k]) * period;
      return due;
    endfunction

    function bit missing(int sample);
      foreach (gap_at[k]) if (sample >= gap_at[k] && sample < gap_at[k] + gap_len[k]) return 1;
      return 0;
    endfunction

    function void start(longint at_timebase = -1);
      enabled = 1;
      origin = (at_timebase < 0) ? longint'(pvif.timebase) : at_timebase;
      number = 0;
      count = 0;
    endfunction

    function void reset();
      accepted.delete();
    endfunction

    task run();
      vif.tvalid <= 1'b0;
      vif.tdata <= '0;
      forever begin
        longint due;
        real t;
        bit [127:0] data;
        @(posedge vif.clk);
        if (!enabled) continue;
        // Jitter is a function of the sample number, so a run replays exactly after a reset.
        due = due_at(number);
        if (longint'(pvif.timebase) < due) continue;
        if (missing(number)) begin
          number++;
          count++;
          continue;
        end
        t = real'(number * period) * tick_seconds;
        data = '0;
        for (int i = 0; i < 3; i++)
          data[32*i+:32] = 32'(longint'($floor(rate(i, t) * 1048576.0 + 0.5)) + bias_raw[i]);
        data[111:96] = count;
        data[127:112] = 16'($urandom);
        vif.tvalid <= 1'b1;
        vif.tdata <= data;
        forever begin
          @(posedge vif.clk);
          if (vif.tready === 1'b1 || !enabled) break;
        end
        // A stopped source withdraws its sample, as the system resets it with the block.
        if (vif.tready !== 1'b1) begin
          vif.tvalid <= 1'b0;
          continue;
        end
        begin
          kv_imu_sample sample;
          sample = new();
          sample.stamp = longint'(pvif.timebase);
          for (int i = 0; i < 3; i++) sample.raw[i] = int'(data[32*i+:32]);
          sample.count = data[111:96];
          sample.cycle = longint'(pvif.cycle);
          accepted.push_back(sample);
        end
        vif.tvalid <= 1'b0;
        number++;
        count++;
      end
    endtask
  endclass

endpackage
