// Unit testbench of the coordinate unit against a model of the interpolation rule.

module tb_coord;
  import kv_pkg::*;
  import coord_model_pkg::*;

  localparam int WATCHDOG = 400000;

  // PLUSARGS
  string                      test_name;
  int                         num_blocks;
  int                         ready_pct;
  int                         drop_pct;
  int                         extreme_pct;
  int                         max_errors;
  bit                         throughput;
  int                         reset_at;
  int                         edge_pairs;
  int                         edge_rows;

  // DUT PORTS
  logic                       clk;
  logic                       rst_n;
  stream_cfg_t                stream_cfg  [NUM_STREAMS];
  logic                       stream_drop [NUM_STREAMS];
  logic                       blk_valid;
  logic                       blk_ready;
  block_t                     blk;
  logic                       mrd_valid;
  logic        [STREAM_W-1:0] mrd_stream;
  logic        [  VCOL_W-1:0] mrd_col;
  vertex_t                    mrd_data    [  MESH_RING];
  logic                       beat_valid;
  logic                       beat_ready;
  coord_beat_t                beat;

  kv_coord u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_stream_cfg (stream_cfg),
      .i_stream_drop(stream_drop),
      .i_blk_valid  (blk_valid),
      .o_blk_ready  (blk_ready),
      .i_blk        (blk),
      .o_mrd_valid  (mrd_valid),
      .o_mrd_stream (mrd_stream),
      .o_mrd_col    (mrd_col),
      .i_mrd_data   (mrd_data),
      .o_beat_valid (beat_valid),
      .i_beat_ready (beat_ready),
      .o_beat       (beat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CHECK COUNTS
  int passed;
  int failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= max_errors) begin
        $error("%s: %s", test_name, what);
      end
    end
  endtask

  // MESH AND MODEL
  int unsigned out_w[NUM_STREAMS];
  int unsigned out_h[NUM_STREAMS];
  int          vx   [NUM_STREAMS] [MESH_VTX_X][MESH_VTX_Y];
  int          vy   [NUM_STREAMS] [MESH_VTX_X][MESH_VTX_Y];

  function automatic int cell_w_of(int n);
    return cell_w_of_out(out_w[n]);
  endfunction

  function automatic int cell_h_of(int n);
    return cell_h_of_out(out_h[n]);
  endfunction

  function automatic void model_point(input int n, input int u, input int v, input bit chroma,
                                      output int px, output int py);
    int     i, j;
    longint wx, wy;
    cell_weights(u, v, cell_w_of(n), cell_h_of(n), chroma, i, j, wx, wy);
    px = bilerp(vx[n][i][j], vx[n][i][j+1], vx[n][i+1][j], vx[n][i+1][j+1], wx, wy);
    py = bilerp(vy[n][i][j], vy[n][i][j+1], vy[n][i+1][j], vy[n][i+1][j+1], wx, wy);
  endfunction

  function automatic int sext24(int value);
    return (value << 8) >>> 8;
  endfunction

  // Expected beats in the order blocks were taken.
  coord_beat_t expected     [$];
  int          blocks_taken;
  int          beats_seen;

  function automatic void expect_block(block_t b);
    int n = b.stream;
    int u0 = b.bx * 128;
    int v0 = b.by * 16;
    int q = ((out_w[n] - u0) >= 128) ? 32 : (out_w[n] - u0) / 4;
    int r = ((out_h[n] - v0) >= 16) ? 16 : (out_h[n] - v0);
    for (int t = 0; t < q * r; t++) begin
      coord_beat_t e;
      int px, py;
      e            = '0;
      e.stream     = b.stream;
      e.seq        = b.seq;
      e.bx         = b.bx;
      e.by         = b.by;
      e.row        = 4'(t / q);
      e.quad       = 5'(t % q);
      e.crow       = 3'(t / (2 * q));
      e.ccol       = 6'(t % (2 * q));
      e.row_last   = (t % q) == q - 1;
      e.crow_last  = (t % (2 * q)) == 2 * q - 1;
      e.block_last = t == q * r - 1;
      for (int k = 0; k < 4; k++) begin
        model_point(n, u0 + 4 * (t % q) + k, v0 + t / q, 1'b0, px, py);
        e.luma[k].x = COORD_W'(px);
        e.luma[k].y = COORD_W'(py);
      end
      model_point(n, 2 * (b.bx * 64 + t % (2 * q)), 2 * (b.by * 8 + t / (2 * q)), 1'b1, px, py);
      e.chroma.x = COORD_W'(px >>> 1);
      e.chroma.y = COORD_W'((py - 128) >>> 1);
      expected.push_back(e);
    end
  endfunction

  // MESH RING
  // Each stream's ring holds four vertex rows from the lowest row of its oldest
  // unfinished block, as the scheduler and mesh generator keep it.
  block_t                open_blocks[NUM_STREAMS] [$];
  logic                  rd_valid_d [MESH_RD_LAT];
  logic   [STREAM_W-1:0] rd_stream_d[MESH_RD_LAT];
  logic   [  VCOL_W-1:0] rd_col_d   [MESH_RD_LAT];

  function automatic int ring_base(int n);
    if (open_blocks[n].size() == 0) begin
      return 0;
    end
    return (open_blocks[n][0].by * 16) / cell_h_of(n);
  endfunction

  always @(posedge clk) begin
    rd_valid_d[0]  <= mrd_valid;
    rd_stream_d[0] <= mrd_stream;
    rd_col_d[0]    <= mrd_col;
    for (int d = 1; d < MESH_RD_LAT; d++) begin
      rd_valid_d[d]  <= rd_valid_d[d-1];
      rd_stream_d[d] <= rd_stream_d[d-1];
      rd_col_d[d]    <= rd_col_d[d-1];
    end
  end

  always_comb begin
    for (int s = 0; s < MESH_RING; s++) begin
      mrd_data[s] = 'x;
    end
    if (rd_valid_d[MESH_RD_LAT-1]) begin
      automatic int n = rd_stream_d[MESH_RD_LAT-1];
      automatic int base = ring_base(n);
      for (int s = 0; s < MESH_RING; s++) begin
        automatic int row = ring_row(base, s);
        if (row < MESH_VTX_Y) begin
          mrd_data[s].x = COORD_W'(vx[n][rd_col_d[MESH_RD_LAT-1]][row]);
          mrd_data[s].y = COORD_W'(vy[n][rd_col_d[MESH_RD_LAT-1]][row]);
        end
      end
    end
  end

  // STIMULUS
  block_t             pending         [          $];
  int                 next_bx         [NUM_STREAMS];
  bit                 exhausted       [NUM_STREAMS];
  int                 next_by         [NUM_STREAMS];
  logic   [SEQ_W-1:0] next_seq        [NUM_STREAMS];
  int                 cycle;
  int                 last_beat_cycle;
  int                 gaps;
  int                 gap_cycles;

  function automatic block_t next_block(int n);
    block_t b;
    int     bands = (out_h[n] + 15) / 16;
    int     cols = (out_w[n] + 127) / 128;
    b.stream = STREAM_W'(n);
    b.seq    = next_seq[n];
    b.bx     = BX_W'(next_bx[n]);
    b.by     = BY_W'(next_by[n]);
    next_seq[n]++;
    next_bx[n]++;
    if (next_bx[n] == cols) begin
      next_bx[n] = 0;
      next_by[n]++;
      if (next_by[n] == bands) begin
        exhausted[n] = 1'b1;
      end
    end
    return b;
  endfunction

  task automatic setup_streams();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      int extreme = ($urandom_range(99) < extreme_pct);
      stream_cfg[n] = '0;
      case ($urandom_range(
          3
      ))
        0: out_w[n] = 4 * $urandom_range(64, 1024);
        1: out_w[n] = 128 * $urandom_range(2, 32);
        2: out_w[n] = 128 * $urandom_range(2, 31) + 4 * $urandom_range(1, 31);
        default: out_w[n] = 4 * $urandom_range(64, 128);
      endcase
      case ($urandom_range(
          2
      ))
        0: out_h[n] = 2 * $urandom_range(128, 2048);
        1: out_h[n] = 16 * $urandom_range(16, 256);
        default: out_h[n] = 16 * $urandom_range(16, 64) + 2 * $urandom_range(1, 7);
      endcase
      if (throughput) begin
        out_w[n] = 128 * $urandom_range(2, 32);
        out_h[n] = 16 * $urandom_range(16, 256);
      end
      stream_cfg[n].enable = 1'b1;
      stream_cfg[n].out_w  = OUT_DIM_W'(out_w[n]);
      stream_cfg[n].out_h  = OUT_DIM_W'(out_h[n]);
      for (int i = 0; i < MESH_VTX_X; i++) begin
        for (int j = 0; j < MESH_VTX_Y; j++) begin
          if (extreme) begin
            vx[n][i][j] = sext24(int'($urandom()));
            vy[n][i][j] = sext24(int'($urandom()));
          end else begin
            vx[n][i][j] = (i * cell_w_of(n) * 300 + $urandom_range(0, 20000)) - 30000;
            vy[n][i][j] = (j * cell_h_of(n) * 300 + $urandom_range(0, 20000)) - 30000;
          end
        end
      end
      $display("%s: stream %0d out %0dx%0d cell %0dx%0d%s", test_name, n, out_w[n], out_h[n],
               cell_w_of(n), cell_h_of(n), extreme ? " random vertices" : "");
      next_bx[n]   = $urandom_range((out_w[n] + 127) / 128 - 1);
      next_by[n]   = $urandom_range((out_h[n] + 15) / 16 - 1);
      next_seq[n]  = SEQ_W'($urandom());
      exhausted[n] = 1'b0;
    end
  endtask

  // NARROW EDGE PAIRS
  // Streams 0 and 1 end each block row with a block four pixels wide, and stream 2 has full blocks
  // over the most vertex columns a block can touch. Each round offers the two edge blocks and then
  // a full block, back to back. With EDGE_ROWS under 16 the edge blocks are the bottom corners.
  task automatic setup_edge_pairs();
    for (int n = 0; n < 2; n++) begin
      out_w[n] = 128 * $urandom_range(2, 31) + 4;
      out_h[n] = 16 * $urandom_range(16, 64) + ((edge_rows < 16) ? edge_rows : 0);
      stream_cfg[n].out_w = OUT_DIM_W'(out_w[n]);
      stream_cfg[n].out_h = OUT_DIM_W'(out_h[n]);
    end
    out_w[2] = 256;
    out_h[2] = 16 * $urandom_range(16, 64);
    stream_cfg[2].out_w = OUT_DIM_W'(out_w[2]);
    stream_cfg[2].out_h = OUT_DIM_W'(out_h[2]);
    for (int n = 0; n < 3; n++) begin
      for (int i = 0; i < MESH_VTX_X; i++) begin
        for (int j = 0; j < MESH_VTX_Y; j++) begin
          vx[n][i][j] = (i * cell_w_of(n) * 300 + $urandom_range(0, 20000)) - 30000;
          vy[n][i][j] = (j * cell_h_of(n) * 300 + $urandom_range(0, 20000)) - 30000;
        end
      end
      $display("%s: edge pairs, stream %0d out %0dx%0d cell %0dx%0d", test_name, n, out_w[n],
               out_h[n], cell_w_of(n), cell_h_of(n));
    end
    // A full block leads, so that every round starts from a running unit.
    for (int k = -1; k < edge_pairs; k++) begin
      for (int n = (k < 0) ? 2 : 0; n < 3; n++) begin
        block_t b;
        b.stream = STREAM_W'(n);
        b.seq    = next_seq[n];
        b.bx     = BX_W'((n < 2) ? (out_w[n] + 127) / 128 - 1 : (k + 1) % 2);
        b.by     = BY_W'((n < 2) ? ((edge_rows < 16) ? (out_h[n] + 15) / 16 - 1 : k) : (k + 1) / 2);
        next_seq[n]++;
        pending.push_back(b);
      end
    end
  endtask

  // Blocks are offered from a queue, so a block is held until it is taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      blk_valid <= 1'b0;
    end else begin
      if (blk_valid && blk_ready) begin
        void'(pending.pop_front());
      end
      if (pending.size() > 0) begin
        blk_valid <= 1'b1;
        blk       <= pending[0];
      end else begin
        blk_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_ready <= 1'b0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        stream_drop[n] <= 1'b0;
      end
    end else begin
      beat_ready <= ($urandom_range(99) < ready_pct);
      for (int n = 0; n < NUM_STREAMS; n++) begin
        stream_drop[n] <= ($urandom_range(9999) < drop_pct);
      end
    end
  end

  // SCOREBOARD
  int   resets;
  logic rst_seen;

  // The reset is synchronous, so the ports are checked from its second cycle.
  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && cycle > 0) begin
      // a reset in traffic abandons every block taken so far
      if (rst_seen) begin
        check(!blk_ready && !beat_valid, "ports idle in reset");
      end
      expected.delete();
      for (int n = 0; n < NUM_STREAMS; n++) begin
        open_blocks[n].delete();
      end
    end
    if (rst_n) begin
      cycle++;
      if (blk_valid && blk_ready) begin
        blocks_taken++;
        if (!stream_drop[blk.stream]) begin
          expect_block(blk);
          open_blocks[blk.stream].push_back(blk);
        end
      end
      if (beat_valid) begin
        check(!stream_drop[beat.stream], "beat offered in its stream's drop cycle");
      end
      if (beat_valid && beat_ready) begin
        beats_seen++;
        if ((last_beat_cycle != 0) && (cycle != last_beat_cycle + 1)) begin
          gaps++;
          gap_cycles += cycle - last_beat_cycle - 1;
        end
        last_beat_cycle = cycle;
        if (expected.size() == 0) begin
          check(1'b0, "beat with none expected");
        end else begin
          automatic coord_beat_t e = expected.pop_front();
          check(beat == e, $sformatf(
                "beat s%0d seq %0d blk (%0d,%0d) row %0d quad %0d crow %0d ccol %0d: got %p want %p",
                e.stream,
                e.seq,
                e.bx,
                e.by,
                e.row,
                e.quad,
                e.crow,
                e.ccol,
                beat,
                e
                ));
          if (beat.block_last) begin
            if (open_blocks[beat.stream].size() != 0) begin
              void'(open_blocks[beat.stream].pop_front());
            end
          end
        end
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (stream_drop[n]) begin
          automatic coord_beat_t kept[$];
          foreach (expected[k]) begin
            if (expected[k].stream != n) begin
              kept.push_back(expected[k]);
            end
          end
          expected = kept;
          open_blocks[n].delete();
        end
      end
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "coord";
    if (!$value$plusargs("BLOCKS=%d", num_blocks)) num_blocks = 60;
    if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("DROP=%d", drop_pct)) drop_pct = 0;
    if (!$value$plusargs("EXTREME_PCT=%d", extreme_pct)) extreme_pct = 25;
    throughput = $test$plusargs("THROUGHPUT");
    if (!$value$plusargs("RESET_AT=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = 20;
    if (!$value$plusargs("EDGE_PAIRS=%d", edge_pairs)) edge_pairs = 0;
    if (!$value$plusargs("EDGE_ROWS=%d", edge_rows)) edge_rows = 16;
    // Two edge blocks, even bottom corner blocks of two rows, may not cost a cycle once the unit
    // runs: the full block behind them is fetched while the full block ahead of them is sent.
    throughput = throughput || (edge_pairs > 0);
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    setup_streams();
    if (edge_pairs > 0) begin
      setup_edge_pairs();
      num_blocks = 0;
    end
    // A stream stops at the end of its frame, because the mesh ring of the
    // model follows one frame.
    for (int k = 0; k < num_blocks; k++) begin
      automatic int n = $urandom_range(NUM_STREAMS - 1);
      for (int tries = 0; tries < NUM_STREAMS && exhausted[n]; tries++) begin
        n = (n + 1) % NUM_STREAMS;
      end
      if (exhausted[n]) break;
      pending.push_back(next_block(n));
    end
    repeat (5) @(posedge clk);
    check(!blk_ready && !beat_valid, "ports idle in reset");
    rst_n <= 1'b1;
    if (reset_at > 0) begin
      fork
        begin
          repeat (reset_at) @(posedge clk);
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
          resets++;
        end
      join_none
    end
    fork
      begin
        wait (pending.size() == 0 && !blk_valid);
        wait (expected.size() == 0);
        repeat (20) @(posedge clk);
      end
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "%s: watchdog expired with %0d beats expected", test_name, expected.size());
      end
    join_any
    check(expected.size() == 0, "every expected beat seen");
    if (reset_at > 0) begin
      check(resets == 1, "reset in traffic applied");
    end
    check(!beat_valid, "no beat left over");
    if (throughput) begin
      check(gaps == 0, $sformatf("%0d gaps between beats", gaps));
    end
    $display("%s: %0d blocks, %0d beats, %0d cycles, %0d gaps of %0d cycles in all", test_name,
             blocks_taken, beats_seen, cycle, gaps, gap_cycles);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed > 0 || passed == 0) begin
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule
