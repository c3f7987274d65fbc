// Unit testbench of the fetch planner with models of the scheduler, producer, mesh and cache.
module tb_planner;
  import kv_pkg::*;
  import coord_model_pkg::*;

  localparam int WATCHDOG = 2000000;
  localparam int MAX_OUT = 16;

  // PLUSARGS
  string                       test_name;
  int                          blocks_per_stream;
  int                          pf_ready_pct;
  int                          retry_pct;
  int                          rsp_delay;
  int                          drop_pct;
  int                          rows_step;
  int                          stall_pct;
  int                          mesh_lag;
  int                          max_roll;
  int                          max_errors;
  int                          num_active;
  bit                          expect_wait;
  int                          reset_at;
  int                          freeze;
  int                          fp_err_pm;
  int                          fall_at;
  bit                          product;
  int                          noise;
  bit                          stairs;
  int                          takeover_pm;
  bit                          last_row_loss;
  int                          watchdog;
  int                          ways_full;
  int                          stale_hold;
  int                          oldest_refuse;
  int                          row_gap;
  int                          gap_stream;

  // DUT PORTS
  logic                        clk;
  logic                        rst_n;
  stream_cfg_t                 stream_cfg        [NUM_STREAMS];
  frame_t                      frame             [NUM_STREAMS];
  logic                        stream_drop       [NUM_STREAMS];
  logic                        plan_valid;
  logic                        plan_ready;
  block_t                      plan;
  logic                        walk_done_valid;
  block_t                      walk_done;
  logic        [ROW_CNT_W-1:0] rows_avail        [NUM_STREAMS];
  logic                        row_wait          [NUM_STREAMS];
  logic        [    SEQ_W-1:0] retired_seq       [NUM_STREAMS];
  logic        [   VROW_W-1:0] mesh_rows         [NUM_STREAMS];
  logic                        mrd_valid;
  logic        [ STREAM_W-1:0] mrd_stream;
  logic        [   VCOL_W-1:0] mrd_col;
  vertex_t                     mrd_data          [  MESH_RING];
  logic                        pf_valid;
  logic                        pf_ready;
  pf_req_t                     pf;
  logic                        pf_rsp_valid;
  pf_rsp_t                     pf_rsp;
  logic                        pf_lost_valid;
  logic        [ STREAM_W-1:0] pf_lost_stream;
  logic        [LOOKAHEAD-1:0] pf_lost_slots;
  logic                        pf_freed          [NUM_STREAMS];
  logic                        fp_err_valid;
  logic        [ STREAM_W-1:0] fp_err_stream;

  kv_planner u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_stream_cfg     (stream_cfg),
      .i_frame          (frame),
      .i_stream_drop    (stream_drop),
      .i_plan_valid     (plan_valid),
      .o_plan_ready     (plan_ready),
      .i_plan           (plan),
      .o_walk_done_valid(walk_done_valid),
      .o_walk_done      (walk_done),
      .i_rows_avail     (rows_avail),
      .o_row_wait       (row_wait),
      .i_retired_seq    (retired_seq),
      .i_mesh_rows      (mesh_rows),
      .o_mrd_valid      (mrd_valid),
      .o_mrd_stream     (mrd_stream),
      .o_mrd_col        (mrd_col),
      .i_mrd_data       (mrd_data),
      .o_pf_valid       (pf_valid),
      .i_pf_ready       (pf_ready),
      .o_pf             (pf),
      .i_pf_rsp_valid   (pf_rsp_valid),
      .i_pf_rsp         (pf_rsp),
      .i_pf_lost_valid  (pf_lost_valid),
      .i_pf_lost_stream (pf_lost_stream),
      .i_pf_lost_slots  (pf_lost_slots),
      .i_pf_freed       (pf_freed),
      .o_fp_err_valid   (fp_err_valid),
      .o_fp_err_stream  (fp_err_stream)
  );

  // COORDINATE UNIT
  // Walked blocks run through the coordinate unit, and the lines its beats
  // reach are checked against the lookups answered for the block.
  logic                       exec_valid;
  logic                       exec_ready;
  block_t                     exec_blk;
  logic                       cmrd_valid;
  logic        [STREAM_W-1:0] cmrd_stream;
  logic        [  VCOL_W-1:0] cmrd_col;
  vertex_t                    cmrd_data   [MESH_RING];
  logic                       beat_valid;
  logic                       beat_ready;
  coord_beat_t                beat;

  kv_coord u_coord (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_stream_cfg (stream_cfg),
      .i_stream_drop(stream_drop),
      .i_blk_valid  (exec_valid),
      .o_blk_ready  (exec_ready),
      .i_blk        (exec_blk),
      .o_mrd_valid  (cmrd_valid),
      .o_mrd_stream (cmrd_stream),
      .o_mrd_col    (cmrd_col),
      .i_mrd_data   (cmrd_data),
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

  // STREAM SETUP
  int unsigned out_w  [NUM_STREAMS];
  int unsigned out_h  [NUM_STREAMS];
  int unsigned src_w  [NUM_STREAMS];
  int unsigned src_h  [NUM_STREAMS];
  int          bps    [NUM_STREAMS];
  bit          bicubic[NUM_STREAMS];
  bit          active [NUM_STREAMS];
  int          vx     [NUM_STREAMS] [MESH_VTX_X][MESH_VTX_Y];
  int          vy     [NUM_STREAMS] [MESH_VTX_X][MESH_VTX_Y];

  function automatic int cell_w_of(int n);
    return cell_w_of_out(out_w[n]);
  endfunction

  function automatic int cell_h_of(int n);
    return cell_h_of_out(out_h[n]);
  endfunction

  function automatic int blocks_across(int n);
    return (out_w[n] + 127) / 128;
  endfunction

  task automatic setup_streams();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      real scale_x, scale_y, angle, cos_a, sin_a;
      real shift_x, shift_y;
      active[n]     = (n < num_active);
      stream_cfg[n] = '0;
      frame[n]      = '0;
      out_w[n]      = 4 * $urandom_range(64, 1024);
      out_h[n]      = 2 * $urandom_range(128, 2048);
      scale_x       = 0.25 + 1.75 * ($urandom_range(1000) / 1000.0);
      scale_y       = scale_x * (0.9 + 0.2 * ($urandom_range(100) / 100.0));
      if ($urandom_range(3) == 0 || stairs) begin
        out_w[n] = 4 * $urandom_range(64, 200);
        out_h[n] = 2 * $urandom_range(128, 300);
      end
      src_w[n] = 2 * ((int'(out_w[n] * scale_x) + 64) / 2);
      src_h[n] = 2 * ((int'(out_h[n] * scale_y) + 32) / 2);
      if (src_w[n] > 8192) src_w[n] = 8192;
      if (src_h[n] > 4096) src_h[n] = 4096;
      if (src_w[n] < 64) src_w[n] = 64;
      if (src_h[n] < 32) src_h[n] = 32;
      bps[n] = $urandom_range(1, 2);
      bicubic[n] = $urandom_range(1);

      // the product viewfinder: 2048x1536 from a 4608x2592 P010 source with a
      // 10% margin, which sets the scale by the source height
      if (product) begin
        out_w[n]   = 2048;
        out_h[n]   = 1536;
        src_w[n]   = 4608;
        src_h[n]   = 2592;
        scale_y    = 0.9 * 2592.0 / 1536.0;
        scale_x    = scale_y;
        bps[n]     = 2;
        bicubic[n] = 1'b1;
      end
      if (stairs) begin
        bicubic[n] = (n % 2 == 0);
      end
      // Fixed sizes for the walk order test, so that its windows do not depend on
      // the draws: a viewfinder at 1.4 and a bulk stream at 1.0, both P010 bicubic.
      if (oldest_refuse > 0) begin
        out_w[n]   = (n == 0) ? 1024 : 2048;
        out_h[n]   = (n == 0) ? 768 : 1024;
        scale_x    = (n == 0) ? 1.4 : 1.0;
        scale_y    = scale_x;
        src_w[n]   = 2 * ((int'(out_w[n] * scale_x) + 64) / 2);
        src_h[n]   = 2 * ((int'(out_h[n] * scale_y) + 32) / 2);
        bps[n]     = 2;
        bicubic[n] = 1'b1;
      end
      // Takeovers after a whole walk: 256 rows from a 64-row source, as in a
      // wide band, so the taps of the last band are clamped to its last row.
      if (last_row_loss) begin
        out_w[n] = 512;
        out_h[n] = 256;
        scale_x  = 1.0;
        scale_y  = 0.25;
        src_w[n] = 576;
        src_h[n] = 64;
      end
      stream_cfg[n].enable = active[n];
      stream_cfg[n].source = SOURCE_W'(n % 2);
      stream_cfg[n].out_w = OUT_DIM_W'(out_w[n]);
      stream_cfg[n].out_h = OUT_DIM_W'(out_h[n]);
      stream_cfg[n].interp = bicubic[n] ? INTERP_BICUBIC : INTERP_BILINEAR;
      stream_cfg[n].cls = ($urandom_range(1) == 1 || product) ? CLASS_PREVIEW : CLASS_BULK;
      if (oldest_refuse > 0) begin
        stream_cfg[n].cls = (n == 0) ? CLASS_PREVIEW : CLASS_BULK;
      end
      frame[n].running = 1'b1;
      frame[n].src.width = SRC_X_W'(src_w[n]);
      frame[n].src.height = SRC_Y_W'(src_h[n]);
      frame[n].src.format = (bps[n] == 2) ? FMT_P010 : FMT_NV12;
      frame[n].src.pitch = PITCH_W'(64 * ((src_w[n] * bps[n] + 63) / 64 + $urandom_range(2)));
      frame[n].src.base = {$urandom_range(255), 32'h0} | (ADDR_W'($urandom()) & 40'h00_FFFF_F000);
      frame[n].src.buf_stride = 32'h0100_0000 + 32'h1000 * $urandom_range(15);
      frame[n].src.chroma_offset = 32'h0080_0000 + 32'h40 * $urandom_range(1000);
      frame[n].src_buf = BUF_IDX_W'($urandom_range(3));

      // a mesh of scale, roll and shift with some noise, reaching past the edges
      angle = (($urandom_range(2000) / 1000.0) - 1.0) * max_roll * 3.14159265 / 180.0;
      cos_a = $cos(angle);
      sin_a = $sin(angle);
      shift_x = (($urandom_range(1000) / 1000.0) - 0.5) * 0.2 * src_w[n];
      shift_y = (($urandom_range(1000) / 1000.0) - 0.5) * 0.2 * src_h[n];
      if (last_row_loss) begin
        shift_x = 0.0;
        shift_y = 0.0;
      end
      if (product) begin
        shift_x = (($urandom_range(1000) / 1000.0) - 0.5) * 100.0;
        shift_y = (($urandom_range(1000) / 1000.0) - 0.5) * 100.0;
      end
      for (int i = 0; i < MESH_VTX_X; i++) begin
        for (int j = 0; j < MESH_VTX_Y; j++) begin
          real px, py, sx, sy;
          px = (i * cell_w_of(n) - out_w[n] / 2.0) * scale_x;
          py = (j * cell_h_of(n) - out_h[n] / 2.0) * scale_y;
          sx = cos_a * px - sin_a * py + src_w[n] / 2.0 + shift_x;
          sy = sin_a * px + cos_a * py + src_h[n] / 2.0 + shift_y;
          vx[n][i][j] = int'(sx * 256.0);
          vy[n][i][j] = int'(sy * 256.0);
          if (noise > 0) begin
            vx[n][i][j] += $urandom_range(2 * noise) - noise;
            vy[n][i][j] += $urandom_range(2 * noise) - noise;
          end
        end
      end
      if (stairs) begin
        stair_mesh(n);
      end
      $display("%s: stream %0d %s out %0dx%0d src %0dx%0d %s %s %s roll %.3f deg scale %.4f", test_name,
               n, active[n] ? "on" : "off", out_w[n], out_h[n], src_w[n], src_h[n],
               (bps[n] == 2) ? "P010" : "NV12", bicubic[n] ? "bicubic" : "bilinear",
               (stream_cfg[n].cls == CLASS_PREVIEW) ? "PREVIEW" : "BULK",
               angle * 180.0 / 3.14159265, scale_y);
    end
  endtask

  // A staircase mesh: vertex columns and rows come in equal pairs, so every
  // other cell column is flat in x and every other cell row flat in y, and
  // each flat value lies one LSB below, on or one LSB above a tap boundary
  // (c + 2 a multiple of 256) of the luma or of the chroma plane.
  function automatic int stair_value(int raw, int target, bit vertical);
    int offset = (target % 3) - 1;
    if (target < 3) begin
      return (raw & ~255) + ((offset - 2) & 255);
    end
    // chroma plane: x >>> 1 and (y - 128) >>> 1
    return 2 * (((raw >>> 1) & ~255) + ((offset - 2) & 255)) + (vertical ? 128 : 0)
         + $urandom_range(1);
  endfunction

  task automatic stair_mesh(int n);
    int x_step = ((src_w[n] - 128) * 256) / 17;
    int y_step = ((src_h[n] - 96) * 256) / 9;
    for (int i = 0; i < MESH_VTX_X; i++) begin
      for (int j = 0; j < MESH_VTX_Y; j++) begin
        vx[n][i][j] = stair_value(64 * 256 + (i / 2) * x_step, (i / 2 + n + 1) % 6, 1'b0);
        vy[n][i][j] = stair_value(48 * 256 + (j / 2) * y_step, (j / 2 + n) % 6, 1'b1);
      end
    end
  endtask

  // COORDINATE MODEL
  // One coordinate of cell (i, j) at given weights, before any plane conversion.
  function automatic void model_weights(input int n, input int i, input int j, input longint wx,
                                        input longint wy, output int px, output int py);
    px = bilerp(vx[n][i][j], vx[n][i][j+1], vx[n][i+1][j], vx[n][i+1][j+1], wx, wy);
    py = bilerp(vy[n][i][j], vy[n][i][j+1], vy[n][i+1][j], vy[n][i+1][j+1], wx, wy);
  endfunction

  function automatic void model_point(input int n, input int u, input int v, input bit chroma,
                                      output int px, output int py);
    int     i, j;
    longint wx, wy;
    cell_weights(u, v, cell_w_of(n), cell_h_of(n), chroma, i, j, wx, wy);
    model_weights(n, i, j, wx, wy, px, py);
    if (chroma) begin
      px = px >>> 1;
      py = (py - 128) >>> 1;
    end
  endfunction

  function automatic int clamp(int value, int lo, int hi);
    return (value < lo) ? lo : (value > hi) ? hi : value;
  endfunction

  function automatic int unsigned line_key(int plane, int row, int col);
    return (plane << 30) | (row << 8) | col;
  endfunction

  // Every line the window loader reads for the block's beats, from the tap rule.
  task automatic needed_lines(input block_t b, ref bit need[int unsigned]);
    int n = b.stream;
    int u0 = b.bx * 128;
    int v0 = b.by * 16;
    int q = ((out_w[n] - u0) >= 128) ? 32 : (out_w[n] - u0) / 4;
    int r = ((out_h[n] - v0) >= 16) ? 16 : (out_h[n] - v0);
    int lo = bicubic[n] ? 1 : 0;
    int hi = bicubic[n] ? 2 : 1;
    for (int plane = 0; plane < 2; plane++) begin
      int pw = plane ? src_w[n] / 2 : src_w[n];
      int ph = plane ? src_h[n] / 2 : src_h[n];
      int pixels_w = plane ? 2 * q : 4 * q;
      int pixels_h = plane ? r / 2 : r;
      int line_shift = plane ? ((bps[n] == 2) ? 4 : 5) : ((bps[n] == 2) ? 5 : 6);
      for (int y = 0; y < pixels_h; y++) begin
        for (int x = 0; x < pixels_w; x++) begin
          int px, py, ix, iy;
          if (plane) begin
            model_point(n, 2 * (b.bx * 64 + x), 2 * (b.by * 8 + y), 1'b1, px, py);
          end else begin
            model_point(n, u0 + x, v0 + y, 1'b0, px, py);
          end
          ix = ((px + 2) >>> 2) >>> 6;
          iy = ((py + 2) >>> 2) >>> 6;
          for (int ty = iy - lo; ty <= iy + hi; ty++) begin
            for (int tx = ix - lo; tx <= ix + hi; tx++) begin
              need[line_key(plane, clamp(ty, 0, ph-1), clamp(tx, 0, pw-1)>>line_shift)] = 1'b1;
            end
          end
        end
      end
    end
  endtask

  // The line set of a block by the footprint rule: corner points of each strip
  // piece, chroma at the last pairs, tap range with no allowance, clamping.
  task automatic rule_lines(input block_t b, ref bit lines[int unsigned]);
    int     n = b.stream;
    int     cw = cell_w_of(n);
    int     ch = cell_h_of(n);
    longint rx = recip_of(cw);
    longint ry = recip_of(ch);
    int     u0 = b.bx * 128;
    int     v0 = b.by * 16;
    int     q = ((out_w[n] - u0) >= 128) ? 32 : (out_w[n] - u0) / 4;
    int     r = ((out_h[n] - v0) >= 16) ? 16 : (out_h[n] - v0);
    int     reach_lo = bicubic[n] ? 1 : 0;
    int     reach_hi = bicubic[n] ? 2 : 1;
    int     rows[$];
    int     kinds[$];  // 0 first row, 1 cell row boundary, 2 last row
    int     boundary = (v0 / ch + 1) * ch;
    rows.push_back(v0);
    kinds.push_back(0);
    if (boundary <= v0 + r - 1) begin
      rows.push_back(boundary);
      kinds.push_back(1);
    end
    rows.push_back(v0 + r - 1);
    kinds.push_back(2);
    for (int k = 0; 32 * k < 4 * q; k++) begin
      int u_s = u0 + 32 * k;
      int u_e = u0 + ((32 * k + 31 < 4 * q - 1) ? 32 * k + 31 : 4 * q - 1);
      int cols[$];
      int lo[2][2];
      int hi[2][2];
      cols.push_back(u_s);
      for (int u = u_s + 1; u <= u_e; u++) begin
        if (u % cw == 0 || u == u_e) cols.push_back(u);
      end
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < 2; c++) begin
          lo[p][c] = 32'h7fff_ffff;
          hi[p][c] = -32'h7fff_ffff;
        end
      end
      foreach (cols[a]) begin
        foreach (rows[e]) begin
          int     u = cols[a];
          int     v = rows[e];
          int     i = u / cw;
          int     ax = u - i * cw;
          int     j = v / ch;
          int     ay = v - j * ch;
          int     cax = (u == u_e && ax > 0) ? ax - 1 : ax;
          longint wy_chroma;
          int     pix[2][2];
          model_weights(n, i, j, luma_weight(ax, rx), luma_weight(ay, ry), pix[0][0], pix[0][1]);
          case (kinds[e])
            0: wy_chroma = chroma_weight(ay, ry);
            1: wy_chroma = 0;
            default: wy_chroma = (ay > 0) ? chroma_weight(ay - 1, ry) : 0;
          endcase
          model_weights(n, i, j, luma_weight(cax, rx), wy_chroma, pix[1][0], pix[1][1]);
          pix[1][0] = pix[1][0] >>> 1;
          pix[1][1] = (pix[1][1] - 128) >>> 1;
          for (int p = 0; p < 2; p++) begin
            for (int c = 0; c < 2; c++) begin
              if (pix[p][c] < lo[p][c]) lo[p][c] = pix[p][c];
              if (pix[p][c] > hi[p][c]) hi[p][c] = pix[p][c];
            end
          end
        end
      end
      for (int p = 0; p < 2; p++) begin
        int pw = p ? src_w[n] / 2 : src_w[n];
        int ph = p ? src_h[n] / 2 : src_h[n];
        int line_shift = p ? ((bps[n] == 2) ? 4 : 5) : ((bps[n] == 2) ? 5 : 6);
        int x_lo = clamp(((lo[p][0] + 2) >>> 8) - reach_lo, 0, pw - 1) >> line_shift;
        int x_hi = clamp(((hi[p][0] + 2) >>> 8) + reach_hi, 0, pw - 1) >> line_shift;
        int y_lo = clamp(((lo[p][1] + 2) >>> 8) - reach_lo, 0, ph - 1);
        int y_hi = clamp(((hi[p][1] + 2) >>> 8) + reach_hi, 0, ph - 1);
        for (int y = y_lo; y <= y_hi; y++) begin
          for (int x = x_lo; x <= x_hi; x++) begin
            lines[line_key(p, y, x)] = 1'b1;
          end
        end
      end
    end
  endtask

  // SCHEDULER MODEL
  int dispatched[NUM_STREAMS];
  int retired[NUM_STREAMS];
  logic [SEQ_W-1:0] seq_base[NUM_STREAMS];
  bit walked[NUM_STREAMS][int];  // by dispatch index
  int drop_floor[NUM_STREAMS];  // blocks below were dropped
  int drops;
  bit done_lines[NUM_STREAMS][int][int unsigned];
  bit rule_cache[NUM_STREAMS][int][int unsigned];  // line set by the footprint rule, by index
  // Lines answered PF_DONE with no refusal of the block answered between the
  // lookup and its answer, since the planner ignores the answers that follow a refusal.
  bit kept_lines[NUM_STREAMS][int][int unsigned];
  int refusals[NUM_STREAMS][int];
  int lookups;
  int needed_total;
  int planned_total;

  function automatic block_t block_of(int n, int index);
    block_t b;
    int     cols = blocks_across(n);
    int     bands = (out_h[n] + 15) / 16;
    int     k = index % (cols * bands);
    b.stream = STREAM_W'(n);
    b.seq    = seq_base[n] + SEQ_W'(index);
    b.bx     = BX_W'(k % cols);
    b.by     = BY_W'(k / cols);
    return b;
  endfunction

  function automatic int index_of(int n, logic [SEQ_W-1:0] seq);
    logic [SEQ_W-1:0] delta = seq - (seq_base[n] + SEQ_W'(retired[n]));
    return retired[n] + int'(delta);
  endfunction

  // Blocks follow the frame in raster order; the ring base is the oldest unretired block.
  function automatic int ring_base(int n);
    block_t b = block_of(n, retired[n]);
    return (b.by * 16) / cell_h_of(n);
  endfunction

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      retired_seq[n] = seq_base[n] + SEQ_W'(retired[n]);
    end
  end

  pf_rsp_t rsp_queue [          $];
  int      rsp_time  [          $];
  int      now;
  bit      executed  [NUM_STREAMS] [int];
  block_t  exec_queue[          $];
  int      exec_next [NUM_STREAMS];

  // A reset in traffic abandons every block, lookup and response of the models.
  int      resets;
  logic    rst_seen;

  task automatic model_restart();
    rsp_queue.delete();
    rsp_oldest.delete();
    rsp_index.delete();
    rsp_epoch.delete();
    rsp_time.delete();
    exec_queue.delete();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      dispatched[n] = 0;
      retired[n]    = 0;
      drop_floor[n] = 0;
      exec_next[n]  = 0;
      seq_base[n]   = SEQ_W'($urandom());
      walked[n].delete();
      executed[n].delete();
      done_lines[n].delete();
      rule_cache[n].delete();
      kept_lines[n].delete();
      refusals[n].delete();
      way_wait[n].delete();
      stale_victim[n].delete();
    end
  endtask

  // dispatch port
  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n) begin
      plan_valid <= 1'b0;
      if (now > 0) begin
        if (rst_seen) begin
          check(!plan_ready && !pf_valid && !walk_done_valid, "ports idle in reset");
        end
        model_restart();
      end
    end else begin
      automatic int choices[$];
      if (plan_valid && plan_ready) begin
        dispatched[plan.stream]++;
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (stream_drop[n]) begin
          // every block of the stream is gone; the scheduler retires them
          drops++;
          for (int k = retired[n]; k < dispatched[n]; k++) begin
            walked[n][k] = 1'b1;
          end
          drop_floor[n] = dispatched[n];
          done_lines[n].delete();
          way_wait[n].delete();
        end
      end
      plan_valid <= 1'b0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        automatic int next = dispatched[n];
        if (active[n] && next < blocks_per_stream && next - retired[n] < MAX_OUT && !stream_drop[n]) begin
          choices.push_back(n);
        end
      end
      if (choices.size() > 0 && $urandom_range(3) != 0) begin
        automatic int n = choices[$urandom_range(choices.size()-1)];
        automatic int next = dispatched[n];
        plan_valid <= 1'b1;
        plan       <= block_of(n, next);
      end
    end
  end

  // retirement, oldest first, once its beats are out
  // The cache tells the planner of a freed way in the cycle after a retirement.
  int freed_at[NUM_STREAMS];  // cycle in which the planner takes a freed pulse

  always @(posedge clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      pf_freed[n] <= 1'b0;
    end
    if (rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (retired[n] < dispatched[n] && executed[n].exists(
                retired[n]
            ) && $urandom_range(
                3
            ) == 0) begin
          done_lines[n].delete(retired[n]);
          rule_cache[n].delete(retired[n]);
          kept_lines[n].delete(retired[n]);
          refusals[n].delete(retired[n]);
          retired[n]++;
          if (n == 0 && win_open && now < win_wake) begin
            win_wake = now;
          end
          pf_freed[n] <= 1'b1;
        end
      end
    end
  end

  // execute issue, in order within a stream
  int beat_lines_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      exec_valid <= 1'b0;
      beat_ready <= 1'b0;
    end else begin
      beat_ready <= ($urandom_range(99) < 80);
      if (exec_valid && exec_ready) begin
        void'(exec_queue.pop_front());
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (stream_drop[n]) begin
          automatic block_t kept[$];
          foreach (exec_queue[k]) begin
            if (exec_queue[k].stream != n) kept.push_back(exec_queue[k]);
          end
          exec_queue = kept;
          for (int k = retired[n]; k < dispatched[n]; k++) begin
            executed[n][k] = 1'b1;
          end
          exec_next[n] = drop_floor[n];
        end else if (exec_next[n] < dispatched[n] && walked[n].exists(
                exec_next[n]
            ) && exec_next[n] >= drop_floor[n]) begin
          exec_queue.push_back(block_of(n, exec_next[n]));
          exec_next[n]++;
        end
      end
      exec_valid <= 1'b0;
      if (exec_queue.size() > 0 && !stream_drop[exec_queue[0].stream]) begin
        exec_valid <= 1'b1;
        exec_blk   <= exec_queue[0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready) begin
      automatic int n = beat.stream;
      automatic int idx = index_of(n, beat.seq);
      automatic int lo = bicubic[n] ? 1 : 0;
      automatic int hi = bicubic[n] ? 2 : 1;
      for (int p = 0; p <= PIX_PER_CLK; p++) begin
        automatic int plane = (p == PIX_PER_CLK) ? 1 : 0;
        automatic int cx = (p == PIX_PER_CLK) ? int'(beat.chroma.x) : int'(beat.luma[p].x);
        automatic int cy = (p == PIX_PER_CLK) ? int'(beat.chroma.y) : int'(beat.luma[p].y);
        automatic int pw = plane ? src_w[n] / 2 : src_w[n];
        automatic int ph = plane ? src_h[n] / 2 : src_h[n];
        automatic int line_shift = plane ? ((bps[n] == 2) ? 4 : 5) : ((bps[n] == 2) ? 5 : 6);
        automatic int ix = ((cx + 2) >>> 2) >>> 6;
        automatic int iy = ((cy + 2) >>> 2) >>> 6;
        for (int ty = iy - lo; ty <= iy + hi; ty++) begin
          for (int tx = ix - lo; tx <= ix + hi; tx++) begin
            automatic
            int unsigned
            key = line_key(
                plane, clamp(ty, 0, ph - 1), clamp(tx, 0, pw - 1) >> line_shift
            );
            beat_lines_checked++;
            if (!done_lines[n][idx].exists(key)) begin
              check(1'b0, $sformatf(
                    "beat of stream %0d seq %0d reads %s row %0d col %0d, not looked up",
                    n,
                    beat.seq,
                    plane ? "chroma" : "luma",
                    clamp(
                        ty, 0, ph - 1
                    ),
                    clamp(
                        tx, 0, pw - 1
                    ) >> line_shift
                    ));
            end
          end
        end
      end
      passed++;
      if (beat.block_last) begin
        executed[n][idx] = 1'b1;
      end
    end
  end

  // PRODUCER AND MESH
  int rows_cycle;

  // A lost SOF: when the walk sends a lookup of stream 0 after cycle FALL_AT,
  // the released count falls to zero in the next cycle and starts again. Lookups already past the walk
  // engine may still name rows above the new count, at most three of them.
  bit fall_seen;
  bit fall_armed;
  int fall_row;
  int fall_late;

  function automatic bit fall_slack(input int n);
    if (n == 0 && fall_seen && fall_late < 3) begin
      fall_late++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && fall_at > 0 && !fall_seen && !fall_armed && rows_cycle >= fall_at
        && u_dut.issue && u_dut.act_stream_r == '0) begin
      fall_armed = 1'b1;
      fall_row   = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        rows_avail[n] <= '0;
        mesh_rows[n]  <= '0;
      end
    end else begin
      rows_cycle++;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        automatic int limit = ring_base(n) + 4;
        // a frozen producer releases no row of stream 0
        if (n == 0 && fall_armed) begin
          rows_avail[n] <= ROW_CNT_W'(fall_row);
          fall_armed = 1'b0;
          fall_seen  = 1'b1;
        end else if (n == gap_stream && row_gap > 0) begin
          // One row in every ROW_GAP cycles, so the blocks of a band walk a row each
          // in turn, and four more as a refused oldest walk may walk again.
          if (now == gap_release_at) begin
            rows_avail[n] <= ROW_CNT_W'(clamp(rows_avail[n] + 4, 0, src_h[n]));
            gap_released = now;
          end else if (rows_cycle % row_gap == 0 && rows_avail[n] < src_h[n]) begin
            rows_avail[n] <= rows_avail[n] + 1'b1;
          end
        end else if ($urandom_range(
                99
            ) >= stall_pct && rows_avail[n] < src_h[n] && !(n == 0 && rows_cycle < freeze)) begin
          rows_avail[n] <=
              ROW_CNT_W'(clamp(rows_avail[n] + $urandom_range(rows_step), 0, src_h[n]));
        end
        if (limit > MESH_VTX_Y) limit = MESH_VTX_Y;
        if (mesh_rows[n] < limit && (mesh_lag == 0 || rows_cycle % mesh_lag == 0)) begin
          mesh_rows[n] <= mesh_rows[n] + 1'b1;
        end
      end
    end
  end

  // MESH READ PORTS
  // Port B of the planner (0) and port A of the coordinate unit (1) both return
  // the ring's stored rows MESH_RD_LAT cycles after the request.
  for (genvar p = 0; p < 2; p++) begin : g_mesh_port
    logic                valid_d [MESH_RD_LAT];
    logic [STREAM_W-1:0] stream_d[MESH_RD_LAT];
    logic [  VCOL_W-1:0] col_d   [MESH_RD_LAT];
    vertex_t             data    [  MESH_RING];

    always @(posedge clk) begin
      valid_d[0]  <= (p == 0) ? mrd_valid : cmrd_valid;
      stream_d[0] <= (p == 0) ? mrd_stream : cmrd_stream;
      col_d[0]    <= (p == 0) ? mrd_col : cmrd_col;
      for (int d = 1; d < MESH_RD_LAT; d++) begin
        valid_d[d]  <= valid_d[d-1];
        stream_d[d] <= stream_d[d-1];
        col_d[d]    <= col_d[d-1];
      end
    end

    always_comb begin
      for (int s = 0; s < MESH_RING; s++) begin
        data[s] = 'x;
      end
      if (valid_d[MESH_RD_LAT-1]) begin
        automatic int n = stream_d[MESH_RD_LAT-1];
        automatic int base = ring_base(n);
        for (int s = 0; s < MESH_RING; s++) begin
          automatic int row = ring_row(base, s);
          if (row < mesh_rows[n]) begin
            data[s].x = COORD_W'(vx[n][col_d[MESH_RD_LAT-1]][row]);
            data[s].y = COORD_W'(vy[n][col_d[MESH_RD_LAT-1]][row]);
          end
        end
      end
    end

    if (p == 0) begin : g_planner
      assign mrd_data = data;
    end else begin : g_coord
      assign cmrd_data = data;
    end
  end

  // CACHE MODEL
  // Responses come back in request order, each no earlier than its own delay.
  int          late_lookups;
  bit          rsp_oldest   [$];
  int          rsp_index    [$];  // block index of the lookup, by dispatch
  int          rsp_epoch    [$];  // refusals of the block answered before the lookup
  int          takeovers;
  int          lost_blocks;
  int          last_row_losses;  // blocks that lost a line after a whole walk to the last row
  int          way_waits;
  int          way_wait     [NUM_STREAMS] [int];  // refused younger block -> lookups since
  int          full_oldest = -1;  // oldest walk of the full stream
  bit          full_younger;  // a younger block of it sent a lookup since
  int          full_refusals;

  // Footprint overflow: one line of the oldest unretired block is answered
  // PF_FOOTPRINT, as the cache does when every way of its set is pinned, on
  // every lookup until the stream is dropped.
  int          fp_victim    [NUM_STREAMS];
  int unsigned fp_line      [NUM_STREAMS];
  int          fp_answered  [NUM_STREAMS];  // cycle of the last PF_FOOTPRINT answer
  bit          fp_reported  [NUM_STREAMS];
  int          fp_after     [NUM_STREAMS];  // lookups taken after the report
  int          fp_injected;
  int          fp_pulses;

  // Answers of dropped blocks held back for the slot's next block
  int          stale_from = -1;  // cycle in which the head answer began to wait
  int          stale_answers;
  int          stale_hits;  // given while a block of the next frame holds the slot
  bit          stale_victim [NUM_STREAMS] [int];  // blocks of the next frame so answered

  // The first block at or after the drop floor that takes the slot of block index.
  function automatic int same_slot_next(int n, int index);
    return index + LOOKAHEAD * ((drop_floor[n] - index + LOOKAHEAD - 1) / LOOKAHEAD);
  endfunction

  // The answer at the head waits while it belongs to a dropped block whose slot
  // has not been dispatched again, for at most STALE_HOLD cycles.
  function automatic bit stale_wait();
    int n;
    if (stale_hold == 0 || rsp_index[0] >= drop_floor[rsp_queue[0].stream]) return 1'b0;
    n = rsp_queue[0].stream;
    if (dispatched[n] > same_slot_next(n, rsp_index[0])
        || same_slot_next(n, rsp_index[0]) >= blocks_per_stream) begin
      return 1'b0;
    end
    if (stale_from < 0) stale_from = now;
    return (now - stale_from) < stale_hold;
  endfunction

  // A stream with an answer of its last drop still queued, or with a block that
  // such an answer reached and that has not finished its walk, is not dropped,
  // so a block that took a stale answer as its own shows as a hang.
  function automatic bit stale_open(int n);
    foreach (rsp_queue[k]) begin
      if (rsp_queue[k].stream == n && rsp_index[k] < drop_floor[n]) return 1'b1;
    end
    foreach (stale_victim[n][k]) begin
      if (!walked[n].exists(k)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every line of the block's set is answered, so its walk is over, and the set
  // holds the last row of a plane, so its walk ended past the source.
  task automatic walk_at_bottom(input int n, input int k, output bit at_bottom);
    block_t b = block_of(n, k);
    bit     last_row = 1'b0;
    at_bottom = 1'b0;
    if (!kept_lines[n].exists(k)) return;
    if (!rule_cache[n].exists(k)) begin
      automatic bit lines[int unsigned];
      rule_lines(b, lines);
      rule_cache[n][k] = lines;
    end
    foreach (rule_cache[n][k][key]) begin
      if (!kept_lines[n][k].exists(key)) return;
      if ((key >> 30) == 0 && int'((key >> 8) & 16'h3fff) == src_h[n] - 1) last_row = 1'b1;
      if ((key >> 30) == 1 && int'((key >> 8) & 16'h3fff) == src_h[n] / 2 - 1) last_row = 1'b1;
    end
    at_bottom = last_row;
  endtask

  initial begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      fp_victim[n]   = -1;
      fp_answered[n] = -100;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_ready     <= 1'b0;
      pf_rsp_valid <= 1'b0;
    end else begin
      now++;
      pf_ready <= ($urandom_range(99) < pf_ready_pct);
      // The freed pulse is read here, in the cycle the planner takes it, so the
      // model's view of it never depends on the order of the processes.
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (pf_freed[n] === 1'b1) begin
          freed_at[n] = now;
          way_wait[n].delete();
        end
      end
      if (pf_valid && pf_ready) begin
        automatic pf_rsp_t              r;
        automatic int                   n = pf.stream;
        automatic int                   idx = index_of(n, pf.seq);
        automatic logic    [ADDR_W-1:0] want;
        automatic int                   row_limit;
        lookups++;
        r.stream = pf.stream;
        r.seq    = pf.seq;
        r.tag    = pf.tag;
        r.status = PF_DONE;
        // The walk order test refuses only blocks of even index of the bulk stream,
        // and only for ways, so that the bulk stream has new walks and retries
        // at once; an MSHR refusal would stop all of its walks.
        if ((oldest_refuse == 0 || (n != 0 && idx % 2 == 0)) && $urandom_range(999) < retry_pct) begin
          r.status = ($urandom_range(1) == 1) ? PF_RETRY_MSHR : PF_RETRY_WAY;
          if (oldest_refuse > 0) r.status = PF_RETRY_WAY;
        end
        // The viewfinder's oldest walk is refused a way, as for ways of its
        // stream still pending or held by older unretired blocks.
        if (oldest_refuse > 0 && n == 0 && pf.oldest && $urandom_range(999) < oldest_refuse) begin
          r.status = PF_RETRY_WAY;
        end
        if (oldest_refuse > 0) begin
          oldest_rank_take(n, idx, line_key(pf.tag.plane, pf.tag.row, pf.tag.col));
        end
        // A stream whose ways are all held refuses every younger miss, and its
        // oldest walk is refused too, for ways still pending, until a younger
        // block has sent a lookup or four times, so the younger block's
        // refusal comes while the oldest walk waits.
        if ((ways_full == n) && !pf.oldest) begin
          r.status = PF_RETRY_WAY;
          full_younger = 1'b1;
        end
        if ((ways_full == n) && pf.oldest) begin
          if (idx != full_oldest) begin
            full_oldest   = idx;
            full_younger  = 1'b0;
            full_refusals = 0;
          end
          if (!full_younger && full_refusals < 4) begin
            r.status = PF_RETRY_WAY;
            full_refusals++;
          end
        end
        // A block refused for a way walks again only after a freed way or as the
        // oldest walk. Lookups already in the planner's pipeline still come out.
        if (!pf.oldest && way_wait[n].exists(idx)) begin
          way_wait[n][idx]++;
          check(way_wait[n][idx] <= 8, $sformatf(
                "stream %0d seq %0d sent %0d lookups after a way refusal with no way freed", n,
                pf.seq, way_wait[n][idx]));
        end
        if (fp_err_pm > 0 && fp_victim[n] < 0 && pf.oldest && idx == retired[n]
            && idx >= drop_floor[n] && !stream_drop[n] && fp_injected < 8
            && $urandom_range(
                999
            ) < fp_err_pm) begin
          fp_victim[n] = idx;
          fp_line[n]   = line_key(pf.tag.plane, pf.tag.row, pf.tag.col);
          fp_injected++;
        end
        if (fp_victim[n] == idx && fp_line[n] == line_key(
                pf.tag.plane, pf.tag.row, pf.tag.col
            )) begin
          r.status = PF_FOOTPRINT;
        end
        if (fp_reported[n]) begin
          fp_after[n]++;
          check(fp_after[n] <= 3, $sformatf(
                "stream %0d sent %0d lookups after its footprint error", n, fp_after[n]));
        end
        rsp_queue.push_back(r);
        rsp_oldest.push_back(pf.oldest);
        rsp_index.push_back(idx);
        rsp_epoch.push_back(refusals[n].exists(idx) ? refusals[n][idx] : 0);
        rsp_time.push_back(now + $urandom_range(1, rsp_delay));

        // gate, tag and address
        if (pf.tag.plane == PLANE_LUMA) begin
          check(pf.tag.row < rows_avail[n] || fall_slack(n), $sformatf(
                "luma row %0d with %0d released", pf.tag.row, rows_avail[n]));
          row_limit = src_h[n];
        end else begin
          check(2 * pf.tag.row + 2 <= rows_avail[n] || fall_slack(n), $sformatf(
                "chroma row %0d with %0d released", pf.tag.row, rows_avail[n]));
          row_limit = src_h[n] / 2;
        end
        check(pf.tag.row < row_limit, "row inside the plane");
        check((pf.tag.source == n % 2) && (pf.tag.buffer == frame[n].src_buf),
              "tag source and buffer");
        want = frame[n].src.base + ADDR_W'(frame[n].src_buf) * ADDR_W'(frame[n].src.buf_stride)
             + ((pf.tag.plane == PLANE_CHROMA) ? ADDR_W'(frame[n].src.chroma_offset) : '0)
             + ADDR_W'(pf.tag.row) * ADDR_W'(frame[n].src.pitch) + ADDR_W'(pf.tag.col) * 64;
        check(pf.addr == want, $sformatf("address %h, want %h", pf.addr, want));
        if (stream_drop[n] || idx < drop_floor[n]) begin
          late_lookups++;
        end else begin
          check(idx >= retired[n] && idx < dispatched[n] && !walked[n].exists(idx), $sformatf(
                "lookup of stream %0d seq %0d, not a block being walked", n, pf.seq));
          if (pf.oldest) begin
            automatic int oldest = retired[n];
            while (walked[n].exists(oldest)) oldest++;
            check(idx == oldest, $sformatf("oldest flag on stream %0d seq %0d", n, pf.seq));
          end
        end
      end
      pf_rsp_valid  <= 1'b0;
      pf_lost_valid <= 1'b0;
      if (rsp_queue.size() > 0 && rsp_time[0] <= now + 1 && !stale_wait()
          && $urandom_range(3) != 0) begin
        automatic pf_rsp_t r = rsp_queue.pop_front();
        automatic bit r_oldest = rsp_oldest.pop_front();
        automatic int r_idx = rsp_index.pop_front();
        automatic int r_epoch = rsp_epoch.pop_front();
        void'(rsp_time.pop_front());
        stale_from = -1;
        // A dropped block's answer may still come while its slot holds a block
        // of the next frame; the planner must ignore it, so it is given any status.
        if (stale_hold > 0 && r_idx < drop_floor[r.stream]) begin
          automatic int next = same_slot_next(r.stream, r_idx);
          stale_answers++;
          if (dispatched[r.stream] > next && !walked[r.stream].exists(next)) begin
            stale_hits++;
            stale_victim[r.stream][next] = 1'b1;
          end
          case ($urandom_range(2))
            0: r.status = PF_DONE;
            1: r.status = PF_RETRY_WAY;
            default: r.status = PF_RETRY_MSHR;
          endcase
        end
        // A takeover by the oldest walk: younger blocks that hold the line lose
        // it, whether they have finished their walks or not, and must look it up again.
        if ((r.status == PF_DONE) && r_oldest && (takeover_pm > 0) && !stream_drop[r.stream]
            && (r_idx >= drop_floor[r.stream]) && ($urandom_range(999) < takeover_pm)) begin
          automatic int n = r.stream;
          automatic logic [LOOKAHEAD-1:0] slots = '0;
          for (int k = r_idx + 1; k < dispatched[n]; k++) begin
            automatic bit pick = 1'b0;
            if (!walked[n].exists(k) && done_lines[n].exists(k) && (done_lines[n][k].size() > 0)) begin
              if (last_row_loss) begin
                walk_at_bottom(n, k, pick);
              end else begin
                pick = ($urandom_range(2) == 0);
              end
            end
            if (pick) begin
              automatic int unsigned keys[$];
              automatic int unsigned lost_key;
              foreach (done_lines[n][k][key]) keys.push_back(key);
              lost_key = keys[$urandom_range(keys.size() - 1)];
              done_lines[n][k].delete(lost_key);
              if (kept_lines[n].exists(k)) kept_lines[n][k].delete(lost_key);
              slots[SLOT_W'(seq_base[n] + SEQ_W'(k))] = 1'b1;
              lost_blocks++;
              if (last_row_loss) last_row_losses++;
            end
          end
          if (slots != '0) begin
            takeovers++;
            pf_lost_valid  <= 1'b1;
            pf_lost_stream <= STREAM_W'(n);
            pf_lost_slots  <= slots;
          end
        end
        // The planner treats a refusal answered in the cycle of a freed pulse or
        // in the two after as older than it; the model keeps a margin.
        // Checked where every refusal is a way refusal, so the first one is never
        // hidden behind an earlier refusal of the same block.
        if ((r.status == PF_RETRY_WAY) && !r_oldest && (ways_full == r.stream)
            && (now - freed_at[r.stream] > 4) && !way_wait[r.stream].exists(r_idx)) begin
          way_wait[r.stream][r_idx] = 0;
          way_waits++;
        end
        if (oldest_refuse > 0) begin
          oldest_rank_answer(r, r_oldest, r_idx);
        end
        pf_rsp_valid <= 1'b1;
        pf_rsp       <= r;
        if (r.status == PF_FOOTPRINT) begin
          fp_answered[r.stream] = now;
        end
        if (r.status == PF_DONE && r_idx >= drop_floor[r.stream]) begin
          done_lines[r.stream][r_idx][line_key(r.tag.plane, r.tag.row, r.tag.col)] = 1'b1;
          if (r_epoch == (refusals[r.stream].exists(r_idx) ? refusals[r.stream][r_idx] : 0)) begin
            kept_lines[r.stream][r_idx][line_key(r.tag.plane, r.tag.row, r.tag.col)] = 1'b1;
          end
        end
        if (r.status != PF_DONE && r_idx >= drop_floor[r.stream]) begin
          refusals[r.stream][r_idx]++;
        end
      end
    end
  end

  // OLDEST WALK RANK
  // From a way refusal of the viewfinder's (stream 0) oldest walk until that
  // block looks up its refused line again, the window counts the walks of the
  // bulk stream (stream 1) begun once the refused block can be walked again:
  // 64 cycles after the answer or at a retirement of its stream, whichever is
  // first, plus a margin for the walk choice and the lookup pipeline. The
  // oldest walk never counts as refused and is PREVIEW, so it ranks ahead of
  // the bulk stream's new walks and retries alike, and only a bulk walk chosen
  // before it could be may begin in the window. Bulk rows released as the refused
  // block may walk again give the bulk stream's waiting blocks new walks then.
  localparam int WIN_MARGIN = 10;
  localparam int WIN_BUSY = 20;  // a bulk row released this close before the window
  bit          win_open;
  int          win_idx;
  int unsigned win_line;
  int          win_wake;
  bit          win_armed;  // the refused block can be walked again
  int          win_starts;
  int          win_new;
  int          win_retry;
  int          windows;
  int          windows_busy;  // bulk blocks waiting and a bulk row just released
  int          windows_retry;  // the bulk stream had blocks refused and not yet done
  int          win_worst;
  int          bulk_new_starts;
  int          bulk_retry_starts;
  int          last_stream = -1;
  int          last_idx = -1;
  int          gap_release_at = -1;  // cycle of the next bulk rows for a window
  int          gap_released = -100;
  bit          bulk_mark[int];  // bulk blocks refused, refused line not yet done
  int unsigned bulk_mark_line[int];

  function automatic int oldest_unreported(int n);
    int oldest = retired[n];
    while (walked[n].exists(oldest)) oldest++;
    return oldest;
  endfunction

  // The window begins once the refused block can be walked again.
  always @(posedge clk) begin
    if (rst_n && win_open && !win_armed && now >= win_wake + WIN_MARGIN) begin
      automatic bit pending = 1'b0;
      automatic int oldest = oldest_unreported(1);
      win_armed = 1'b1;
      foreach (bulk_mark[k]) begin
        if (k != oldest && !walked[1].exists(k)) pending = 1'b1;
      end
      if (now - gap_released <= WIN_BUSY && dispatched[1] > oldest_unreported(1)) begin
        windows_busy++;
      end
      if (pending) windows_retry++;
    end
  end

  task automatic oldest_rank_take(input int n, input int idx, input int unsigned key);
    if (win_open && n == 0 && idx == win_idx && key == win_line) begin
      windows++;
      if (win_starts > win_worst) win_worst = win_starts;
      check(win_starts <= 1, $sformatf(
            "stream 0 seq %0d, the oldest walk, resumed after %0d bulk walks (%0d new, %0d %s",
            block_of(0, idx).seq, win_starts, win_new, win_retry,
            "retries) begun once it could walk"));
      win_open = 1'b0;
    end else if (win_armed && n == 1 && !(last_stream == 1 && last_idx == idx)) begin
      automatic bit retry = bulk_mark.exists(idx) && idx != oldest_unreported(1);
      win_starts++;
      if (retry) begin
        win_retry++;
        bulk_retry_starts++;
      end else begin
        win_new++;
        bulk_new_starts++;
      end
    end
    last_stream = n;
    last_idx = idx;
  endtask

  task automatic oldest_rank_answer(input pf_rsp_t r, input bit r_oldest, input int r_idx);
    automatic int unsigned key = line_key(r.tag.plane, r.tag.row, r.tag.col);
    if (r.stream == 0 && r_oldest && r.status == PF_RETRY_WAY && !win_open) begin
      win_open   = 1'b1;
      win_armed  = 1'b0;
      win_idx    = r_idx;
      win_line   = key;
      win_wake   = now + 1 + 64;
      gap_release_at = win_wake + 2;
      win_starts = 0;
      win_new    = 0;
      win_retry  = 0;
    end
    if (r.stream == 1) begin
      if (r.status != PF_DONE && !bulk_mark.exists(r_idx)) begin
        bulk_mark[r_idx] = 1'b1;
        bulk_mark_line[r_idx] = key;
      end else if (r.status == PF_DONE && bulk_mark.exists(r_idx)
                   && bulk_mark_line[r_idx] == key) begin
        bulk_mark.delete(r_idx);
        bulk_mark_line.delete(r_idx);
      end
    end
  endtask

  // WALK DONE AND DROPS
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        stream_drop[n] <= 1'b0;
      end
    end else begin
      if (walk_done_valid) begin
        automatic int n = walk_done.stream;
        automatic int idx = index_of(n, walk_done.seq);
        if (idx < drop_floor[n]) begin
          // finished before the drop took effect
        end else begin
          automatic bit need[int unsigned];
          automatic int missing = 0;
          check(idx >= retired[n] && idx < dispatched[n] && !walked[n].exists(idx), $sformatf(
                "walk done of stream %0d seq %0d", n, walk_done.seq));
          check(walk_done == block_of(n, idx), "walk done block fields");
          for (int k = retired[n]; k < idx; k++) begin
            check(walked[n].exists(k), $sformatf(
                  "walk done of stream %0d seq %0d before block %0d", n, walk_done.seq, k));
          end
          walked[n][idx] = 1'b1;
          needed_lines(walk_done, need);
          foreach (need[key]) begin
            if (!done_lines[n][idx].exists(key)) begin
              missing++;
              if (missing <= 3) begin
                check(1'b0, $sformatf(
                      "stream %0d seq %0d block (%0d,%0d) misses %s row %0d col %0d",
                      n,
                      walk_done.seq,
                      walk_done.bx,
                      walk_done.by,
                      key[30] ? "chroma" : "luma",
                      (key >> 8) & 16'h3fff,
                      key & 8'hff
                      ));
              end
            end else begin
              passed++;
            end
          end
          check(missing == 0, $sformatf("block %0d of stream %0d covers its pixels", idx, n));
          needed_total += need.size();
          planned_total += done_lines[n][idx].size();
          measure_reach(walk_done, need, done_lines[n][idx]);
          check_rule(walk_done, done_lines[n][idx]);
        end
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        stream_drop[n] <= 1'b0;
        // With held answers, an answer is never more than one drop old.
        if (active[n] && $urandom_range(99999) < drop_pct && retired[n] < dispatched[n]
            && !(stale_hold > 0 && stale_open(n))) begin
          stream_drop[n] <= 1'b1;
        end
        if (stream_drop[n]) begin
          fp_victim[n]   = -1;
          fp_reported[n] = 1'b0;
          fp_after[n]    = 0;
        end
      end
      // the scheduler drops the frame of a stream that reports an overflow
      if (fp_err_valid) begin
        automatic int n = fp_err_stream;
        fp_pulses++;
        check(fp_victim[n] >= 0 && !fp_reported[n], $sformatf(
              "footprint error of stream %0d without an overflow", n));
        check(now - fp_answered[n] <= 3, $sformatf(
              "footprint error of stream %0d %0d cycles after the answer", n, now - fp_answered[n]
              ));
        fp_reported[n] = 1'b1;
        stream_drop[n] <= 1'b1;
      end
    end
  end

  // EXACT LINE SET
  int rule_blocks;

  task automatic check_rule(input block_t b, input bit looked[int unsigned]);
    automatic bit rule[int unsigned];
    automatic int extra = 0;
    automatic int missing = 0;
    rule_lines(b, rule);
    foreach (rule[key]) begin
      if (!looked.exists(key)) begin
        missing++;
        if (missing <= 3) begin
          check(1'b0, $sformatf("stream %0d block (%0d,%0d) did not look up %s row %0d col %0d",
                                b.stream, b.bx, b.by, key[30] ? "chroma" : "luma",
                                (key >> 8) & 16'h3fff, key & 8'hff));
        end
      end
    end
    foreach (looked[key]) begin
      if (!rule.exists(key)) begin
        extra++;
        if (extra <= 3) begin
          check(1'b0, $sformatf("stream %0d block (%0d,%0d) looked up %s row %0d col %0d",
                                b.stream, b.bx, b.by, key[30] ? "chroma" : "luma",
                                (key >> 8) & 16'h3fff, key & 8'hff));
        end
      end
    end
    check(missing == 0 && extra == 0, $sformatf(
          "stream %0d block (%0d,%0d) line set by the footprint rule", b.stream, b.bx, b.by));
    rule_blocks++;
  endtask

  // BOX REACH
  // How far the rows looked up for a block reach past the highest row that a
  // tap of the block reads, per plane and as released rows of the gate.
  localparam int REACH_BINS = 8;
  int reach_luma  [REACH_BINS];
  int reach_chroma[REACH_BINS];
  int reach_gate  [REACH_BINS];
  int band_need   [NUM_STREAMS][int];  // released rows the taps of a band need
  int band_gate   [NUM_STREAMS][int];  // released rows the looked-up rows of a band need
  int band_blocks [NUM_STREAMS][int];
  int reach_blocks;

  function automatic int top_row(ref bit lines[int unsigned], input int plane);
    int top = -1;
    foreach (lines[key]) begin
      if (int'(key >> 30) == plane && int'((key >> 8) & 16'h3fff) > top) begin
        top = int'((key >> 8) & 16'h3fff);
      end
    end
    return top;
  endfunction

  function automatic int bin_of(int over);
    return (over < 0) ? 0 : (over >= REACH_BINS - 1) ? REACH_BINS - 1 : over;
  endfunction

  task automatic measure_reach(input block_t b, input bit need[int unsigned],
                               input bit looked[int unsigned]);
    int n = b.stream;
    int need_luma = top_row(need, 0);
    int need_chroma = top_row(need, 1);
    int got_luma = top_row(looked, 0);
    int got_chroma = top_row(looked, 1);
    int need_gate = (need_luma + 1 > 2 * need_chroma + 2) ? need_luma + 1 : 2 * need_chroma + 2;
    int got_gate = (got_luma + 1 > 2 * got_chroma + 2) ? got_luma + 1 : 2 * got_chroma + 2;
    check(got_luma >= need_luma && got_chroma >= need_chroma && got_gate >= need_gate,
          $sformatf("stream %0d block (%0d,%0d) box below its taps", n, b.bx, b.by));
    reach_blocks++;
    reach_luma[bin_of(got_luma - need_luma)]++;
    reach_chroma[bin_of(got_chroma - need_chroma)]++;
    reach_gate[bin_of(got_gate - need_gate)]++;
    if (!band_need[n].exists(b.by)) begin
      band_need[n][b.by]   = 0;
      band_gate[n][b.by]   = 0;
      band_blocks[n][b.by] = 0;
    end
    if (need_gate > band_need[n][b.by]) band_need[n][b.by] = need_gate;
    if (got_gate > band_gate[n][b.by]) band_gate[n][b.by] = got_gate;
    band_blocks[n][b.by]++;
  endtask

  function automatic string histogram(int counts[REACH_BINS]);
    string text = "";
    for (int k = 0; k < REACH_BINS; k++) begin
      if (counts[k] > 0) begin
        text = {text, $sformatf(" %0d%s:%0d", k, (k == REACH_BINS - 1) ? "+" : "", counts[k])};
      end
    end
    return text;
  endfunction

  task automatic report_reach();
    int bands = 0;
    int bands_over = 0;
    int worst = 0;
    // One loop per dimension, because Verilator does not build a two-index foreach over
    // an array of associative arrays.
    for (int n = 0; n < NUM_STREAMS; n++) begin
      foreach (band_blocks[n][by]) begin
        if (band_blocks[n][by] == blocks_across(n)) begin
          bands++;
          if (band_gate[n][by] > band_need[n][by]) bands_over++;
          if (band_gate[n][by] - band_need[n][by] > worst) worst = band_gate[n][by] - band_need[n][by];
        end
      end
    end
    $display("%s: rows past the highest tap over %0d blocks, luma%s, chroma%s", test_name,
             reach_blocks, histogram(reach_luma), histogram(reach_chroma));
    $display("%s: gate past the taps' need in released rows, blocks%s", test_name,
             histogram(reach_gate));
    $display("%s: %0d of %0d whole bands gated later than their taps need, worst by %0d rows",
             test_name, bands_over, bands, worst);
  endtask

  // ROW WAIT
  int row_wait_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (row_wait[n]) begin
          row_wait_cycles++;
          check(retired[n] < dispatched[n], "row wait with no block outstanding");
        end
      end
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "planner";
    if (!$value$plusargs("BLOCKS=%d", blocks_per_stream)) blocks_per_stream = 40;
    if (!$value$plusargs("PF_READY_PCT=%d", pf_ready_pct)) pf_ready_pct = 90;
    if (!$value$plusargs("RETRY_PERMILLE=%d", retry_pct)) retry_pct = 0;
    if (!$value$plusargs("RSP_DELAY=%d", rsp_delay)) rsp_delay = 6;
    if (!$value$plusargs("DROP=%d", drop_pct)) drop_pct = 0;
    if (!$value$plusargs("ROWS_STEP=%d", rows_step)) rows_step = 1;
    if (!$value$plusargs("STALL_PCT=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("MESH_LAG=%d", mesh_lag)) mesh_lag = 0;
    if (!$value$plusargs("MAX_ROLL=%d", max_roll)) max_roll = 3;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = 20;
    if (!$value$plusargs("STREAMS=%d", num_active)) num_active = NUM_STREAMS;
    expect_wait = $test$plusargs("EXPECT_ROW_WAIT");
    if (!$value$plusargs("RESET_AT=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("FREEZE=%d", freeze)) freeze = 0;
    if (!$value$plusargs("FP_ERR=%d", fp_err_pm)) fp_err_pm = 0;
    if (!$value$plusargs("FALL_AT=%d", fall_at)) fall_at = 0;
    if (!$value$plusargs("NOISE=%d", noise)) noise = 256;
    product = $test$plusargs("PRODUCT");
    stairs = $test$plusargs("STAIRS");
    if (!$value$plusargs("TAKEOVER_PERMILLE=%d", takeover_pm)) takeover_pm = 0;
    last_row_loss = $test$plusargs("LAST_ROW_LOSS");
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = WATCHDOG;
    if (!$value$plusargs("WAYS_FULL=%d", ways_full)) ways_full = -1;
    if (!$value$plusargs("STALE_HOLD=%d", stale_hold)) stale_hold = 0;
    if (!$value$plusargs("OLDEST_REFUSE=%d", oldest_refuse)) oldest_refuse = 0;
    if (!$value$plusargs("ROW_GAP=%d", row_gap)) row_gap = 0;
    if (!$value$plusargs("GAP_STREAM=%d", gap_stream)) gap_stream = 0;
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      seq_base[n] = SEQ_W'($urandom());
    end
    setup_streams();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (active[n] && blocks_per_stream > blocks_across(n) * ((out_h[n] + 15) / 16)) begin
        blocks_per_stream = blocks_across(n) * ((out_h[n] + 15) / 16);
      end
    end
    // State is undefined until the first edge in reset, so the design's assertions start at
    // the second.
    $assertoff(0, u_dut);
    repeat (2) @(posedge clk);
    $asserton(0, u_dut);
    repeat (3) @(posedge clk);
    check(!plan_ready && !pf_valid && !walk_done_valid, "ports idle in reset");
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
    if (freeze > 0) begin
      fork
        begin
          // every other stream finishes while stream 0 waits for its producer
          repeat (freeze - 10) @(posedge clk);
          check(retired[0] < blocks_per_stream, "stream 0 held by its producer");
          for (int n = 1; n < NUM_STREAMS; n++) begin
            if (active[n]) begin
              check(retired[n] == blocks_per_stream, $sformatf(
                    "stream %0d finished while stream 0 waited", n));
            end
          end
        end
      join_none
    end
    fork
      begin
        for (int n = 0; n < NUM_STREAMS; n++) begin
          if (active[n]) begin
            wait (retired[n] == blocks_per_stream || (drops > 0 && dispatched[n] == blocks_per_stream
                  && retired[n] == dispatched[n]));
          end
        end
        repeat (50) @(posedge clk);
      end
      begin
        repeat (watchdog) @(posedge clk);
        for (int n = 0; n < NUM_STREAMS; n++) begin
          $display("%s: stream %0d dispatched %0d retired %0d rows %0d mesh %0d", test_name, n,
                   dispatched[n], retired[n], rows_avail[n], mesh_rows[n]);
        end
        $fatal(1, "%s: watchdog expired", test_name);
      end
    join_any
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (active[n]) begin
        check(dispatched[n] == blocks_per_stream && retired[n] == dispatched[n], $sformatf(
              "stream %0d finished its blocks", n));
      end
    end
    check(rsp_queue.size() == 0, "every lookup answered");
    if (reset_at > 0) begin
      check(resets == 1, "reset in traffic applied");
    end
    if (expect_wait) begin
      check(row_wait_cycles > 0, "walks stopped at unreleased rows");
    end
    check(late_lookups <= drops, $sformatf("%0d lookups after %0d drops", late_lookups, drops));
    if (fp_err_pm > 0) begin
      check(fp_injected > 0 && fp_pulses == fp_injected, $sformatf(
            "%0d footprint overflows reported of %0d", fp_pulses, fp_injected));
    end
    check(fp_err_pm > 0 || fp_pulses == 0, "footprint error without an overflow");
    if (fall_at > 0) begin
      check(fall_seen, "the released count fell");
    end
    if (takeover_pm > 0) begin
      check(takeovers > 0, $sformatf("%0d takeovers of %0d blocks", takeovers, lost_blocks));
    end
    if (last_row_loss) begin
      $display("%s: %0d blocks lost a line after a whole walk to the last source row", test_name,
               last_row_losses);
      check(last_row_losses > 0, $sformatf(
            "%0d blocks lost a line after a whole walk to the last source row", last_row_losses));
    end
    if (stale_hold > 0) begin
      check(stale_hits > 0, $sformatf(
            "%0d of %0d answers of dropped blocks came to a slot dispatched again", stale_hits,
            stale_answers));
    end
    if (oldest_refuse > 0) begin
      $display("%s: %0d refusals of the oldest walk resumed, %0d with a bulk row just released, %0d %s",
               test_name, windows, windows_busy, windows_retry, "with bulk retries waiting");
      $display("%s: worst %0d bulk walks begun in a window, %0d new and %0d retried in all",
               test_name, win_worst, bulk_new_starts, bulk_retry_starts);
      check(windows >= 10 && windows_busy >= 5 && windows_retry >= 1, $sformatf(
            "%0d oldest walk refusals resumed, %0d with a bulk row just released, %0d with bulk retries",
            windows, windows_busy, windows_retry));
    end
    if (ways_full >= 0) begin
      check(way_waits > 0, $sformatf("%0d way refusals waited for a freed way", way_waits));
    end
    $display("%s: %0d takeovers of %0d blocks, %0d way refusals waited for a freed way",
             test_name, takeovers, lost_blocks, way_waits);
    $display("%s: %0d answers of dropped blocks, %0d to a slot dispatched again", test_name,
             stale_answers, stale_hits);
    $display(
        "%s: %0d lookups, %0d lines needed, %0d looked up, %0d beat taps checked, %0d drops, %0d row-wait cycles, %0d footprint errors, %0d cycles",
        test_name, lookups, needed_total, planned_total, beat_lines_checked, drops,
        row_wait_cycles, fp_pulses, now);
    report_reach();
    $display("%s: %0d line sets checked against the footprint rule", test_name, rule_blocks);
    check(rule_blocks > 0 || drops > 0 || reset_at > 0, "line sets checked against the rule");
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed > 0 || passed == 0) begin
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule
