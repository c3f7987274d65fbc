// Unit testbench of the scheduler with behavioural register, producer, planner, cache and execute models.
module tb_sched;

  import kv_pkg::*;
  import tb_sched_pkg::*;

  localparam int NS = NUM_STREAMS;
  localparam int NSRC = NUM_SOURCES;
  localparam int DRAIN_MIN = 64;

  // CLOCK, RESET AND BOOKKEEPING
  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  string test_name;
  int    checks = 0;
  int    errors = 0;
  longint cyc = 0;
  int    watchdog = 200000;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("[%0d] %s", cyc, what);
    end
  endtask

  // DUT PORTS
  stream_cfg_t            act_cfg       [NS];
  logic                   pend          [NS];
  stream_cfg_t            pend_cfg      [NS];
  src_cfg_t               pend_src      [NS];
  logic [GEN_W-1:0]       pend_gen      [NS];
  logic                   activate      [NS];
  logic [SOURCE_W-1:0]    activate_src  [NS];
  logic [GEN_W-1:0]       activate_gen  [NS];
  logic                   src_pend_v    [NSRC];
  src_cfg_t               src_pend      [NSRC];
  logic                   src_switch    [NSRC];
  src_cfg_t               src_act       [NSRC];
  logic [GEN_W-1:0]       src_gen_act   [NSRC];
  logic                   abort_pulse   [NS];
  stream_event_t          stream_event  [NS];
  stream_state_e          stream_state  [NS];
  logic [NSRC-1:0]                 sof;
  logic [NSRC-1:0][BUF_IDX_W-1:0]  sof_buf;
  logic [NSRC-1:0][STAMP_W-1:0]    sof_stamp;
  logic [NSRC-1:0][ROW_CNT_W-1:0]  rows_released;
  logic [NS-1:0]                   trigger;
  logic [STAMP_W-1:0]              timebase;
  logic [NS-1:0][MSHR_CNT_W-1:0]   reserve_held;
  frame_t                 frame         [NS];
  logic                   frame_start   [NS];
  logic                   stream_drop   [NS];
  logic [VROW_W-1:0]      mesh_free     [NS];
  logic                   mesh_wr_valid;
  mesh_wr_t               mesh_wr;
  logic                   plan_valid;
  logic                   plan_ready;
  block_t                 plan_blk;
  logic                   walk_done_valid;
  block_t                 walk_done;
  logic [ROW_CNT_W-1:0]   rows_avail    [NS];
  logic                   row_wait      [NS];
  logic                   fp_err_valid;
  logic [STREAM_W-1:0]    fp_err_stream;
  logic                   invalidate    [NS];
  logic [SEQ_W-1:0]       retired_seq   [NS];
  logic [LOOKAHEAD-1:0]   fill_busy     [NS];
  logic                   mshr_busy     [NS];
  logic                   ex_miss       [NS];
  logic                   exec_valid;
  logic                   exec_ready;
  block_t                 exec_blk;
  logic                   read_done_valid;
  block_t                 read_done;
  logic                   blk_written_valid;
  block_t                 blk_written;
  logic                   rd_err_valid  [NS];
  err_e                   rd_err_code   [NS];
  logic                   rd_busy       [NS];
  logic                   wr_err_valid  [NS];
  err_e                   wr_err_code   [NS];
  logic                   wr_busy       [NS];
  logic [LENS_BANKS-1:0]  lens_held     [NSRC];
  logic                   lens_chk_valid;
  lens_rd_t               lens_chk;
  lens_word_t             lens_chk_data;

  kv_sched u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_stream_cfg       (act_cfg),
    .i_stream_pending   (pend),
    .i_stream_pend_cfg  (pend_cfg),
    .i_stream_pend_src  (pend_src),
    .i_stream_pend_gen  (pend_gen),
    .o_stream_activate  (activate),
    .o_stream_activate_src(activate_src),
    .o_stream_activate_gen(activate_gen),
    .i_src_pending      (src_pend_v),
    .i_src_pend_cfg     (src_pend),
    .o_src_switch       (src_switch),
    .i_src_cfg          (src_act),
    .i_src_gen          (src_gen_act),
    .o_lens_held        (lens_held),
    .i_abort            (abort_pulse),
    .o_stream_event     (stream_event),
    .o_stream_state     (stream_state),
    .o_lens_chk_valid   (lens_chk_valid),
    .o_lens_chk         (lens_chk),
    .i_lens_chk_data    (lens_chk_data),
    .i_sof              (sof),
    .i_sof_buf          (sof_buf),
    .i_sof_stamp        (sof_stamp),
    .i_rows_released    (rows_released),
    .i_trigger          (trigger),
    .i_timebase         (timebase),
    .o_reserve_held     (reserve_held),
    .o_frame            (frame),
    .o_frame_start      (frame_start),
    .o_stream_drop      (stream_drop),
    .o_mesh_free        (mesh_free),
    .i_mesh_wr_valid    (mesh_wr_valid),
    .i_mesh_wr          (mesh_wr),
    .o_plan_valid       (plan_valid),
    .i_plan_ready       (plan_ready),
    .o_plan             (plan_blk),
    .i_walk_done_valid  (walk_done_valid),
    .i_walk_done        (walk_done),
    .o_rows_avail       (rows_avail),
    .i_row_wait         (row_wait),
    .i_fp_err_valid     (fp_err_valid),
    .i_fp_err_stream    (fp_err_stream),
    .o_invalidate       (invalidate),
    .o_retired_seq      (retired_seq),
    .i_fill_busy        (fill_busy),
    .i_mshr_busy        (mshr_busy),
    .i_ex_miss          (ex_miss),
    .o_exec_valid       (exec_valid),
    .i_exec_ready       (exec_ready),
    .o_exec             (exec_blk),
    .i_read_done_valid  (read_done_valid),
    .i_read_done        (read_done),
    .i_blk_written_valid(blk_written_valid),
    .i_blk_written      (blk_written),
    .i_rd_err_valid     (rd_err_valid),
    .i_rd_err_code      (rd_err_code),
    .i_rd_busy          (rd_busy),
    .i_wr_err_valid     (wr_err_valid),
    .i_wr_err_code      (wr_err_code),
    .i_wr_busy          (wr_busy)
  );

  // LENS TABLE MODEL
  // The table banks of the mesh generator behind the check port, read in
  // LENS_RD_LAT cycles. A read outside the stored table returns unknowns.
  lens_word_t lens_table[NSRC][LENS_BANKS][LENS_WORDS];
  lens_word_t lens_rd_d1;
  int         lens_reads = 0;

  initial begin
    for (int s = 0; s < NSRC; s++) begin
      for (int b = 0; b < LENS_BANKS; b++) begin
        for (int i = 0; i < LENS_WORDS; i++) lens_table[s][b][i] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    lens_rd_d1    <= 'x;
    if (lens_chk_valid) begin
      lens_rd_d1 <= lens_table[lens_chk.source][lens_chk.bank][lens_chk.index];
      lens_reads <= lens_reads + 1;
    end
    lens_chk_data <= lens_rd_d1;
  end

  // REGISTER BLOCK MODEL
  // Shadow banks, commit, activation, source switch and abort as the
  // register map specifies them.
  stream_cfg_t      shadow_stream[NS];
  src_cfg_t         shadow_src   [NSRC];
  logic [NS-1:0]    commit_mask = '0;
  logic [NS-1:0]    abort_mask = '0;
  logic [GEN_W-1:0] gen_count  [NSRC];
  logic [GEN_W-1:0] src_gen_pend[NSRC];

  always @(posedge clk) begin
    logic [NSRC-1:0] src_commit;
    logic [GEN_W-1:0] gen_new[NSRC];
    if (!rst_n) begin
      for (int n = 0; n < NS; n++) begin
        act_cfg[n]     <= '0;
        pend[n]        <= 1'b0;
        pend_cfg[n]    <= '0;
        pend_src[n]    <= '0;
        pend_gen[n]    <= '0;
        abort_pulse[n] <= 1'b0;
      end
      for (int s = 0; s < NSRC; s++) begin
        src_pend_v[s]   <= 1'b0;
        src_pend[s]     <= '0;
        src_act[s]      <= '0;
        src_gen_act[s]  <= '0;
        gen_count[s]    <= '0;
        src_gen_pend[s] <= '0;
      end
    end else begin
      src_commit = '0;
      for (int n = 0; n < NS; n++) begin
        if (commit_mask[n]) src_commit[shadow_stream[n].source] = 1'b1;
      end
      for (int s = 0; s < NSRC; s++) begin
        gen_new[s] = gen_count[s] + GEN_W'(src_commit[s]);
        gen_count[s] <= gen_new[s];
        if (src_commit[s]) begin
          src_pend[s]     <= shadow_src[s];
          src_gen_pend[s] <= gen_new[s];
        end
        src_pend_v[s] <= (src_commit[s] || src_pend_v[s]) && !src_switch[s];
        if (src_switch[s] && src_commit[s]) begin
          src_act[s]     <= shadow_src[s];
          src_gen_act[s] <= gen_new[s];
        end else if (src_switch[s] && src_pend_v[s]) begin
          src_act[s]     <= src_pend[s];
          src_gen_act[s] <= src_gen_pend[s];
        end
      end
      for (int n = 0; n < NS; n++) begin
        stream_cfg_t next_act;
        stream_cfg_t next_pend;
        logic activate_match;
        next_act  = act_cfg[n];
        next_pend = pend_cfg[n];
        if (commit_mask[n]) begin
          next_pend   = shadow_stream[n];
          pend_src[n] <= shadow_src[shadow_stream[n].source];
          pend_gen[n] <= gen_new[shadow_stream[n].source];
        end
        // the activation takes the pending bank only if it is the one named
        activate_match = activate[n] && pend[n] && (pend_cfg[n].source == activate_src[n])
            && (pend_gen[n] == activate_gen[n]);
        pend[n] <= commit_mask[n] || (pend[n] && !activate_match);
        if (activate_match) next_act = pend_cfg[n];
        if (abort_mask[n]) begin
          next_act.enable  = 1'b0;
          next_pend.enable = 1'b0;
          shadow_stream[n].enable = 1'b0;
        end
        act_cfg[n]     <= next_act;
        pend_cfg[n]    <= next_pend;
        abort_pulse[n] <= abort_mask[n];
      end
    end
  end

  // Returns at the next falling edge, so the caller's next shadow writes cannot
  // race the register model's copy at the rising edge.
  task automatic commit(input logic [NS-1:0] mask);
    commit_mask <= mask;
    @(posedge clk);
    commit_mask <= '0;
    @(negedge clk);
  endtask

  task automatic abort(input int n);
    abort_mask[n] <= 1'b1;
    @(posedge clk);
    abort_mask[n] <= 1'b0;
  endtask

  // PRODUCER MODEL
  bit  prod_on     [NSRC];
  int  line_cycles [NSRC];
  int  prod_height [NSRC];
  int  prod_gap    [NSRC];
  int  prod_ring   [NSRC];
  int  prod_frames [NSRC];
  int  prod_count  [NSRC];
  int  prod_row    [NSRC];
  bit  prod_in_gap [NSRC];
  bit  manual_sof  [NSRC];
  logic [BUF_IDX_W-1:0] manual_buf[NSRC];

  function automatic logic [STAMP_W-1:0] stamp_of(input int s, input int index);
    return STAMP_W'(64'd1_000_000 * (s + 1) + 64'd1000 * index);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NSRC; s++) begin
        sof[s]           <= 1'b0;
        sof_buf[s]       <= '0;
        sof_stamp[s]     <= '0;
        rows_released[s] <= '0;
        prod_frames[s]   <= 0;
        prod_count[s]    <= 0;
        prod_row[s]      <= 0;
        prod_in_gap[s]   <= 1'b1;
      end
    end else begin
      for (int s = 0; s < NSRC; s++) begin
        sof[s] <= 1'b0;
        if (manual_sof[s] || (prod_on[s] && prod_in_gap[s] && prod_count[s] >= prod_gap[s])) begin
          sof[s]           <= 1'b1;
          sof_buf[s]       <= manual_sof[s] ? manual_buf[s]
                                            : BUF_IDX_W'(prod_frames[s] % prod_ring[s]);
          sof_stamp[s]     <= stamp_of(s, prod_frames[s]);
          rows_released[s] <= '0;
          prod_frames[s]   <= prod_frames[s] + 1;
          prod_row[s]      <= 0;
          prod_count[s]    <= 0;
          prod_in_gap[s]   <= 1'b0;
        end else if (prod_on[s] && !prod_in_gap[s]) begin
          if (prod_count[s] + 1 >= line_cycles[s]) begin
            prod_count[s] <= 0;
            if (prod_row[s] + 1 >= prod_height[s]) begin
              prod_in_gap[s] <= 1'b1;
            end
            prod_row[s]      <= prod_row[s] + 1;
            rows_released[s] <= ROW_CNT_W'(prod_row[s] + 1);
          end else begin
            prod_count[s] <= prod_count[s] + 1;
          end
        end else begin
          prod_count[s] <= prod_count[s] + 1;
        end
      end
    end
  end

  // The timebase advances by one to three ticks a cycle, so a stamp taken in
  // the wrong cycle shows.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timebase <= 64'h0000_0123_0000_0000;
    end else begin
      timebase <= timebase + STAMP_W'($urandom_range(1, 3));
    end
  end

  // Source frames as the testbench sees them: SOF cycle, buffer, stamp and the
  // active source bank of the cycle after the switch.
  typedef struct {
    longint   sof_cycle;
    int       buf_idx;
    logic [STAMP_W-1:0] stamp;
    src_cfg_t cfg;
    logic [GEN_W-1:0] gen;
  } src_frame_t;

  src_frame_t src_frames[NSRC][$];

  // PLANNER AND CACHE MODEL
  typedef struct {
    block_t blk;
    int     timer;
  } timed_block_t;

  timed_block_t walks[$];
  int  plan_ready_pct = 100;
  int  walk_max = 6;
  int  fill_max = 8;
  int  fill_timer[NS][LOOKAHEAD];
  int  fill_extra[NS];  // added to every fill time of the stream
  bit  mshr_hold [NS];
  bit  rd_hold   [NS];
  bit  wr_hold   [NS];
  bit  walk_random = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walks.delete();
      walk_done_valid <= 1'b0;
      walk_done       <= '0;
      plan_ready      <= 1'b0;
      for (int n = 0; n < NS; n++) begin
        for (int k = 0; k < LOOKAHEAD; k++) fill_timer[n][k] <= 0;
      end
    end else begin
      automatic int pick;
      automatic int ready_count;
      plan_ready <= ($urandom_range(99) < plan_ready_pct);
      for (int i = 0; i < walks.size(); i++) begin
        if (walks[i].timer > 0) walks[i].timer--;
      end
      for (int n = 0; n < NS; n++) begin
        if (stream_drop[n]) begin
          for (int i = walks.size() - 1; i >= 0; i--) begin
            if (walks[i].blk.stream == STREAM_W'(n)) walks.delete(i);
          end
        end
        for (int k = 0; k < LOOKAHEAD; k++) begin
          if (fill_timer[n][k] > 0) fill_timer[n][k] <= fill_timer[n][k] - 1;
        end
      end
      walk_done_valid <= 1'b0;
      ready_count = 0;
      pick = -1;
      for (int i = 0; i < walks.size(); i++) begin
        if (walks[i].timer == 0) begin
          ready_count++;
          if (pick < 0 || (walk_random && $urandom_range(ready_count - 1) == 0)) pick = i;
        end
      end
      if (pick >= 0) begin
        walk_done_valid <= 1'b1;
        walk_done       <= walks[pick].blk;
        walks.delete(pick);
      end
      if (plan_valid && plan_ready) begin
        automatic timed_block_t entry;
        entry.blk   = plan_blk;
        entry.timer = $urandom_range(walk_max);
        walks.push_back(entry);
        fill_timer[plan_blk.stream][plan_blk.seq[SLOT_W-1:0]] <= $urandom_range(fill_max)
            + fill_extra[plan_blk.stream];
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NS; n++) begin
      for (int k = 0; k < LOOKAHEAD; k++) fill_busy[n][k] = fill_timer[n][k] > 0;
      mshr_busy[n] = (fill_busy[n] != '0) || mshr_hold[n];
      rd_busy[n]   = mshr_busy[n] || rd_hold[n];
    end
  end

  // EXECUTE AND WRITER MODEL
  timed_block_t exec_q[$];
  timed_block_t write_q[$];
  int  exec_ready_pct = 100;
  int  exec_time_max = 4;
  int  exec_time_min = 0;
  int  write_time_max = 6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_q.delete();
      write_q.delete();
      exec_ready        <= 1'b0;
      read_done_valid   <= 1'b0;
      read_done         <= '0;
      blk_written_valid <= 1'b0;
      blk_written       <= '0;
    end else begin
      exec_ready <= ($urandom_range(99) < exec_ready_pct);
      for (int n = 0; n < NS; n++) begin
        if (stream_drop[n]) begin
          for (int i = exec_q.size() - 1; i >= 0; i--) begin
            if (exec_q[i].blk.stream == STREAM_W'(n)) exec_q.delete(i);
          end
          for (int i = write_q.size() - 1; i >= 0; i--) begin
            if (write_q[i].blk.stream == STREAM_W'(n)) write_q.delete(i);
          end
        end
      end
      read_done_valid <= 1'b0;
      if (exec_q.size() > 0) begin
        if (exec_q[0].timer > 0) begin
          exec_q[0].timer--;
        end else begin
          automatic timed_block_t entry;
          read_done_valid <= 1'b1;
          read_done       <= exec_q[0].blk;
          entry.blk   = exec_q[0].blk;
          entry.timer = $urandom_range(write_time_max);
          write_q.push_back(entry);
          void'(exec_q.pop_front());
        end
      end
      blk_written_valid <= 1'b0;
      if (write_q.size() > 0) begin
        if (write_q[0].timer > 0) begin
          write_q[0].timer--;
        end else begin
          blk_written_valid <= 1'b1;
          blk_written       <= write_q[0].blk;
          void'(write_q.pop_front());
        end
      end
      if (exec_valid && exec_ready) begin
        automatic timed_block_t entry;
        entry.blk   = exec_blk;
        entry.timer = $urandom_range(exec_time_min, exec_time_max);
        exec_q.push_back(entry);
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NS; n++) begin
      wr_busy[n] = wr_hold[n];
      foreach (write_q[i]) begin
        if (write_q[i].blk.stream == STREAM_W'(n)) wr_busy[n] = 1'b1;
      end
      foreach (exec_q[i]) begin
        if (exec_q[i].blk.stream == STREAM_W'(n)) wr_busy[n] = 1'b1;
      end
    end
  end

  // MESH MODEL
  // Vertex rows of every running frame on the mesh buffer write interface: the
  // vertices of a row in consecutive cycles, in column order, while the row is
  // within MESH_RING rows of o_mesh_free. The source rows of the two end
  // columns follow mesh_tilt, the inner columns are random. A drop cuts the row
  // being written. With mesh_stale_pct set, a row with the next row number but
  // the previous frame number is sometimes written first, and must be ignored.
  // With mesh_full clear only columns 0 and 32 are written, two cycles a row,
  // so that the tests written for a scheduler without a mesh keep their pace:
  // 33 columns of four streams take longer than their producers' frames.
  localparam int MESH_COLS = MESH_VTX_X;
  localparam int MESH_ROWS = MESH_VTX_Y;
  typedef enum int {TILT_LEVEL, TILT_RIGHT_UP, TILT_LEFT_UP, TILT_RANDOM} tilt_e;

  tilt_e  mesh_tilt = TILT_LEVEL;
  int     mesh_gap = 0;         // idle cycles before every row
  int     mesh_stale_pct = 0;
  bit     mesh_full = 0;
  bit     mesh_on     [NS];
  logic [SEQ_W-1:0] mesh_frame[NS];
  int     mesh_rows   [NS];     // rows of the frame written whole
  longint mesh_row_cyc[NS][MESH_ROWS];  // cycle of column 32 of each row
  int     mesh_left   [NS][MESH_ROWS];
  int     mesh_right  [NS][MESH_ROWS];
  int     mesh_ties, mesh_rights, mesh_lefts;
  int     mesh_stream = -1;     // row in progress
  int     mesh_col;
  bit     mesh_stale;
  int     mesh_row_left, mesh_row_right;
  int     mesh_idle = 0;
  int     mesh_next = 0;

  function automatic int tilt_pick(input tilt_e tilt);
    if (tilt != TILT_RANDOM) return int'(tilt);
    return $urandom_range(0, 2);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mesh_wr_valid <= 1'b0;
      mesh_wr       <= '0;
      mesh_stream   = -1;
      mesh_idle     = 0;
      for (int n = 0; n < NS; n++) begin
        mesh_on[n]   = 0;
        mesh_rows[n] = 0;
      end
    end else begin
      mesh_wr_valid <= 1'b0;
      for (int n = 0; n < NS; n++) begin
        if (frame_start[n]) begin
          mesh_on[n]    = 1;
          mesh_frame[n] = frame[n].frame_id;
          mesh_rows[n]  = 0;
          for (int j = 0; j < MESH_ROWS; j++) mesh_row_cyc[n][j] = -1;
        end
        if (stream_drop[n]) mesh_on[n] = 0;
      end
      if (mesh_stream >= 0 && !mesh_on[mesh_stream]) mesh_stream = -1;
      if (mesh_stream < 0) begin
        if (mesh_idle > 0) begin
          mesh_idle--;
        end else begin
          for (int k = 0; k < NS && mesh_stream < 0; k++) begin
            automatic int n = (mesh_next + k) % NS;
            if (mesh_on[n] && mesh_rows[n] < MESH_ROWS && mesh_rows[n] < int'(mesh_free[n]) + MESH_RING) begin
              automatic int kind = tilt_pick(mesh_tilt);
              automatic int delta = ($urandom_range(0, 3) == 0) ? 1 : $urandom_range(1, 40000);
              mesh_stream    = n;
              mesh_col       = 0;
              mesh_stale     = ($urandom_range(0, 99) < mesh_stale_pct);
              mesh_row_left  = $urandom_range(0, 1 << 22) - (1 << 20);
              mesh_row_right = (kind == TILT_RIGHT_UP) ? mesh_row_left - delta
                             : (kind == TILT_LEFT_UP) ? mesh_row_left + delta : mesh_row_left;
              mesh_next = (n + 1) % NS;
            end
          end
        end
      end
      if (mesh_stream >= 0) begin
        automatic int n = mesh_stream;
        automatic int y;
        y = (mesh_col == 0) ? mesh_row_left : (mesh_col == MESH_COLS - 1) ? mesh_row_right
          : $urandom_range(0, 1 << 22) - (1 << 20);
        mesh_wr_valid    <= 1'b1;
        mesh_wr.stream   <= STREAM_W'(n);
        mesh_wr.frame_id <= mesh_stale ? mesh_frame[n] - 1'b1 : mesh_frame[n];
        mesh_wr.vrow     <= VROW_W'(mesh_rows[n]);
        mesh_wr.vcol     <= VCOL_W'(mesh_col);
        mesh_wr.vtx.x    <= COORD_W'($urandom_range(0, 1 << 20));
        mesh_wr.vtx.y    <= COORD_W'(y);
        mesh_wr.horizon  <= STAMP_W'(cyc);
        mesh_col = (mesh_full || mesh_col == MESH_COLS - 1) ? mesh_col + 1 : MESH_COLS - 1;
        if (mesh_col == MESH_COLS) begin
          if (!mesh_stale) begin
            mesh_left[n][mesh_rows[n]]    = mesh_row_left;
            mesh_right[n][mesh_rows[n]]   = mesh_row_right;
            mesh_row_cyc[n][mesh_rows[n]] = cyc + 1;
            if (mesh_row_right < mesh_row_left) mesh_rights++;
            else if (mesh_row_right > mesh_row_left) mesh_lefts++;
            else mesh_ties++;
            mesh_rows[n]++;
          end
          mesh_stream = -1;
          mesh_idle = mesh_gap;
        end
      end
    end
  end

  // ERROR INPUTS
  task automatic pulse_rd_error(input int n, input err_e code);
    rd_err_valid[n] <= 1'b1;
    rd_err_code[n]  <= code;
    @(posedge clk);
    rd_err_valid[n] <= 1'b0;
  endtask

  task automatic pulse_wr_error(input int n, input err_e code);
    wr_err_valid[n] <= 1'b1;
    wr_err_code[n]  <= code;
    @(posedge clk);
    wr_err_valid[n] <= 1'b0;
  endtask

  task automatic pulse_fp_err(input int n);
    fp_err_valid  <= 1'b1;
    fp_err_stream <= STREAM_W'(n);
    @(posedge clk);
    fp_err_valid  <= 1'b0;
  endtask

  task automatic pulse_ex_miss(input int n);
    ex_miss[n] <= 1'b1;
    @(posedge clk);
    ex_miss[n] <= 1'b0;
  endtask

  task automatic pulse_trigger(input int n);
    trigger[n] <= 1'b1;
    @(posedge clk);
    trigger[n] <= 1'b0;
  endtask

  task automatic pulse_sof(input int s, input int buf_idx);
    manual_sof[s] <= 1'b1;
    manual_buf[s] <= BUF_IDX_W'(buf_idx);
    @(posedge clk);
    manual_sof[s] <= 1'b0;
  endtask

  // SCOREBOARD STATE
  // Everything below is the testbench's own account of the streams, built from
  // the handshakes it sees and the rules of the specification.
  int  ev_done    [NS];
  int  ev_dropped [NS];
  int  ev_skipped [NS];
  int  ev_taken   [NS];
  err_e last_error[NS];
  int  drops      [NS];
  longint drop_cycle[NS];
  longint start_cycle[NS];
  bit  tb_run     [NS];
  bit  tb_drain   [NS];
  bit  frame_open [NS];
  int  begun      [NS];
  int  disp_seq   [NS];
  int  iss_seq    [NS];
  int  ret_seq    [NS];
  int  wr_seq     [NS];
  int  disp_idx   [NS];
  int  iss_idx    [NS];
  int  ret_idx    [NS];
  int  wr_idx     [NS];
  int  frame_nbx  [NS];
  int  frame_nby  [NS];
  int  frame_cellh[NS];
  int  frame_outw [NS];
  int  frame_outh [NS];
  int  frame_src  [NS];
  int  frame_index[NS];
  longint walked_at[NS][256];
  int  issued_count[NS];
  int  exp_rows   [NS];
  int  band_rtl_count[NS];  // bands begun from each end
  int  band_ltr_count[NS];
  int  band_waited[NS];     // bands offered just after their vertex row was stored
  bit  exp_rows_on[NS];
  int  expected_error[NS];
  int  sof_seen   [NSRC];
  bit  check_rows_on = 1'b1;
  bit  check_mesh_on = 1'b1;

  // lens table checks
  int     lens_begun[NS];
  longint frame_lens_start[NS];
  longint drop_event_cycle[NS];
  bit     lens_end_check_on = 1'b1;
  bit     lens_held_check_on = 1'b1;
  bit     lens_exact_on = 1'b0;
  int     lens_held_checks = 0;
  int     lens_exact_checks = 0;
  int     lens_frame_only[NS];  // cycles a frame holds a bank that no record names

  // expected source frame of the next frame begin
  typedef struct {
    bit     valid;
    longint event_cycle;
    int     source;
    logic [STAMP_W-1:0] stamp;
    logic [STAMP_W-1:0] event_stamp;  // SOF stamp, or timebase in the trigger cycle
    bit     reread;                   // took the last complete frame
  } queued_t;

  queued_t tb_queue[NS];
  int  stamp_checks = 0;
  int  reread_checks = 0;
  logic [LENS_BANKS-1:0] lens_need_prev[NSRC];
  bit  lens_need_valid = 0;
  bit  lens_quiet_prev = 0;
  bit  queue_check_on = 1'b1;
  int  exp_skips[NS];

  // exact issue arbitration reference
  bit  arb_check_on = 1'b0;
  int  ref_current;
  int  ref_deficit[NS];
  int  ref_prio_next;
  int  ref_tokens[NS];
  int  ref_count[NS];
  bit  offer_expected;
  bit  offer_valid_exp;
  block_t offer_exp;
  int  issue_order[$];

  // step 2 closing reference and what the directed tests look for in it
  localparam int REF_HOLD_CYCLES = 1024;
  localparam int REF_AHEAD_BEATS = 1024;
  int  ref_hold[NS];            // hold count
  int  ref_held[NS];            // cycles the stream held
  int  ref_hold_limit[NS];      // holds that reached the limit
  int  ref_hold_blocked;        // free offer, ready block, closed by a hold
  int  ref_cap_blocked;         // free offer, ready block, closed by the cap
  int  ref_step1_in_hold;       // step 1 issues while another stream held
  int  ref_hold_issue[NS];      // issues of a stream that held for that block
  int  ref_tokenless_wait[NS];  // cycles a walked PREVIEW head waited for fills without a token
  int  ref_beats_max;
  int  ref_drr_empty;           // step 2 issues while a PREVIEW head waited with execute empty
  int  ref_drr_after_limit;     // step 2 issues while a PREVIEW head waited past the limit
  int  ref_drr_tokenless;       // step 2 issues while a PREVIEW head waited without a token

  // Beats of block idx of the running frame of stream n, from its output size.
  function automatic int ref_block_beats(input int n, input int idx);
    int bx = order_bx(n, idx);
    int by = idx / frame_nbx[n];
    int w = (bx == frame_nbx[n] - 1) ? frame_outw[n] - 128 * (frame_nbx[n] - 1) : 128;
    int h = (by == frame_nby[n] - 1) ? frame_outh[n] - 16 * (frame_nby[n] - 1) : 16;
    return (w / 4) * h;
  endfunction

  function automatic int frame_of_stamp(input int s, input logic [STAMP_W-1:0] stamp);
    for (int i = 0; i < src_frames[s].size(); i++) begin
      if (src_frames[s][i].stamp == stamp) return i;
    end
    return -1;
  endfunction

  // Source frame whose SOF was at the port in cycle e. SOFs can come in
  // consecutive cycles, so the newest frame is not always the one meant.
  function automatic int frame_of_cycle(input int s, input longint e);
    for (int i = src_frames[s].size() - 1; i >= 0; i--) begin
      if (src_frames[s][i].sof_cycle == e) return i;
    end
    $fatal(1, "source %0d: no SOF recorded in cycle %0d", s, e);
    return -1;
  endfunction

  // Frame a stream event at cycle e takes, from the specification.
  function automatic int frame_for_event(input int s, input longint e, input bit external,
                                         input int trig_rows, input int rows_at_event);
    int writing = -1;
    for (int i = 0; i < src_frames[s].size(); i++) begin
      if (src_frames[s][i].sof_cycle <= e) writing = i;
    end
    if (!external) return writing;
    if (writing >= 0 && rows_at_event >= trig_rows) return writing;
    return writing - 1;
  endfunction

  function automatic int rr_first(input bit request[NS], input int start);
    for (int i = 0; i < NS; i++) begin
      if (request[(start + i) % NS]) return (start + i) % NS;
    end
    return -1;
  endfunction

  // offers loaded at the last edge and the cache state they were chosen with
  logic plan_new;
  logic exec_new;
  logic plan_prev_valid;
  logic plan_prev_taken;
  logic exec_prev_valid;
  logic exec_prev_taken;
  logic [LOOKAHEAD-1:0] prev_fill[NS];
  logic [LOOKAHEAD-1:0] prev2_fill[NS];
  int   prev_ret[NS];
  // retirement as the scheduler sees it: its read-done input is registered, so its
  // pointer trails the testbench's count by one cycle
  int   ret_hist1[NS];
  int   ret_hist2[NS];
  int   ret_hist3[NS];
  int   idx_hist1[NS];
  int   idx_hist2[NS];

  // per-cycle history used by the event model
  stream_cfg_t     event_bank_prev[NS];
  stream_cfg_t     arb_cfg[NS];  // active bank of the last cycle, as the arbiters see it
  logic [NSRC-1:0] sof_d1, sof_d2;
  logic [NS-1:0]   trig_d1, trig_d2;
  logic [STAMP_W-1:0] tbase_d1, tbase_d2;
  int              rows_d1[NSRC], rows_d2[NSRC];

  // Band order by the rule of the specification: the vertex row below the
  // band's last output row, right to left when its column 32 lies higher.
  function automatic int band_vrow(input int n, input int by);
    return (16 * by + 15) / frame_cellh[n] + 1;
  endfunction

  function automatic bit band_right(input int n, input int by);
    automatic int v = band_vrow(n, by);
    return mesh_right[n][v] < mesh_left[n][v];
  endfunction

  // Column of the block with index idx in dispatch order.
  function automatic int order_bx(input int n, input int idx);
    automatic int by = idx / frame_nbx[n];
    automatic int k = idx % frame_nbx[n];
    return band_right(n, by) ? frame_nbx[n] - 1 - k : k;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > watchdog) begin
      $display("%s: %0d passed, %0d failed", test_name, checks, errors + 1);
      $fatal(1, "watchdog: %s ran past %0d cycles", test_name, watchdog);
    end
    if (!rst_n) begin
      lens_need_valid = 0;
      for (int n = 0; n < NS; n++) begin
        tb_run[n] = 0;
        tb_drain[n] = 0;
        frame_open[n] = 0;
        begun[n] = 0;
        disp_seq[n] = 0;
        iss_seq[n] = 0;
        ret_seq[n] = 0;
        wr_seq[n] = 0;
        tb_queue[n].valid = 0;
        exp_rows_on[n] = 0;
        arb_cfg[n] = '0;
        event_bank_prev[n] = '0;
        ret_hist1[n] = 0;
        ret_hist2[n] = 0;
        ret_hist3[n] = 0;
        idx_hist1[n] = 0;
        idx_hist2[n] = 0;
        ref_deficit[n] = 0;
        ref_tokens[n] = 0;
        ref_count[n] = 0;
        ref_hold[n] = 0;
        for (int k = 0; k < 256; k++) walked_at[n][k] = -1;
      end
      for (int s = 0; s < NSRC; s++) begin
        src_frames[s].delete();
        sof_seen[s] = 0;
        rows_d1[s] = 0;
        rows_d2[s] = 0;
      end
      sof_d1 = '0;
      sof_d2 = '0;
      trig_d1 = '0;
      trig_d2 = '0;
      tbase_d1 = '0;
      tbase_d2 = '0;
      ref_current = 0;
      ref_prio_next = 0;
      offer_expected = 0;
    end else begin
      // source frames
      for (int s = 0; s < NSRC; s++) begin
        if (sof[s]) begin
          automatic src_frame_t f;
          f.sof_cycle = cyc;
          f.buf_idx = int'(sof_buf[s]);
          f.stamp = sof_stamp[s];
          f.cfg = '0;
          f.gen = '0;
          src_frames[s].push_back(f);
        end
        if (sof_d2[s]) begin
          automatic int index = frame_of_cycle(s, cyc - 2);
          src_frames[s][index].cfg = src_act[s];
          src_frames[s][index].gen = src_gen_act[s];
        end
      end

      // frame state as the ports show it in this cycle
      for (int n = 0; n < NS; n++) begin
        if (frame_start[n]) begin
          automatic int exp_dst;
          check(!frame_open[n], $sformatf("stream %0d: frame begins before the previous one ended", n));
          check(frame[n].running, $sformatf("stream %0d: running low at frame start", n));
          check(invalidate[n], $sformatf("stream %0d: no invalidate at frame start", n));
          check(stream_event[n].sof_taken, $sformatf("stream %0d: no sof_taken event", n));
          check(frame[n].frame_id == SEQ_W'(begun[n]), $sformatf("stream %0d: frame_id %0d, expected %0d", n, frame[n].frame_id, begun[n] % 256));
          exp_dst = begun[n] % int'(act_cfg[n].dst_count == 0 ? 1 : act_cfg[n].dst_count);
          check(int'(frame[n].dst_buf) == exp_dst, $sformatf("stream %0d: dst_buf %0d, expected %0d", n, frame[n].dst_buf, exp_dst));
          frame_src[n] = int'(act_cfg[n].source);
          frame_index[n] = frame_of_stamp(frame_src[n], frame[n].sof_stamp);
          check(frame_index[n] >= 0, $sformatf("stream %0d: frame stamp %0d matches no source frame", n, frame[n].sof_stamp));
          if (frame_index[n] >= 0) begin
            automatic src_frame_t f;
            f = src_frames[frame_src[n]][frame_index[n]];
            check(int'(frame[n].src_buf) == f.buf_idx, $sformatf("stream %0d: src_buf mismatch", n));
            check(frame[n].src == f.cfg, $sformatf("stream %0d: source settings of the frame differ from its record", n));
          end
          if (frame[n].src.lens_en) begin
            automatic lens_result_t r;
            r = lens_check(act_cfg[n], frame[n].src, lens_table[frame_src[n]][frame[n].src.lens_bank]);
            check(r.ok, $sformatf("stream %0d: frame begins with a table that fails the check", n));
            check(int'(frame[n].footprint) == r.footprint,
                  $sformatf("stream %0d: footprint %0d, model %0d", n, frame[n].footprint, r.footprint));
            check(longint'(frame[n].lens_ex) == r.ex && longint'(frame[n].lens_ey) == r.ey,
                  $sformatf("stream %0d: extents %0d %0d, model %0d %0d", n, frame[n].lens_ex,
                            frame[n].lens_ey, r.ex, r.ey));
            if (queue_check_on) begin
              check(cyc - tb_queue[n].event_cycle >= 3 + LENS_CHECK_CYCLES,
                    $sformatf("stream %0d: frame with the table began within %0d cycles of its event", n,
                              3 + LENS_CHECK_CYCLES));
            end
            lens_begun[n]++;
          end else begin
            check(int'(frame[n].footprint)
                  == int'(kv_cache_pkg::footprint_ways(frame[n].src.format, act_cfg[n].scale_x,
                                                       act_cfg[n].scale_y)),
                  $sformatf("stream %0d: footprint %0d without the table", n, frame[n].footprint));
            check(frame[n].lens_ex == '0 && frame[n].lens_ey == '0,
                  $sformatf("stream %0d: extents without the table", n));
          end
          frame_lens_start[n] = cyc;
          if (queue_check_on) begin
            check(tb_queue[n].valid, $sformatf("stream %0d: frame begins with no event waiting", n));
            check(frame[n].sof_stamp == tb_queue[n].stamp,
                  $sformatf("stream %0d: frame took stamp %0d, expected %0d", n, frame[n].sof_stamp, tb_queue[n].stamp));
            check(frame[n].event_stamp == tb_queue[n].event_stamp,
                  $sformatf("stream %0d: event stamp %0d, expected %0d", n, frame[n].event_stamp,
                            tb_queue[n].event_stamp));
            check(frame[n].reread == tb_queue[n].reread,
                  $sformatf("stream %0d: reread %0b, expected %0b", n, frame[n].reread,
                            tb_queue[n].reread));
            stamp_checks++;
            if (frame[n].reread) reread_checks++;
            check(cyc - tb_queue[n].event_cycle >= 3, $sformatf("stream %0d: frame began within 3 cycles of its event", n));
          end
          tb_queue[n].valid = 0;
          begun[n]++;
          tb_run[n] = 1;
          frame_open[n] = 1;
          start_cycle[n] = cyc;
          disp_idx[n] = 0;
          iss_idx[n] = 0;
          ret_idx[n] = 0;
          idx_hist1[n] = 0;
          idx_hist2[n] = 0;
          wr_idx[n] = 0;
          frame_nbx[n] = blocks_across(act_cfg[n]);
          frame_nby[n] = bands(act_cfg[n]);
          frame_cellh[n] = (int'(act_cfg[n].out_h) + 15) >> 4;
          frame_outw[n] = int'(act_cfg[n].out_w);
          frame_outh[n] = int'(act_cfg[n].out_h);
          ev_taken[n]++;
        end else begin
          check(!invalidate[n], $sformatf("stream %0d: invalidate without frame start", n));
          check(!stream_event[n].sof_taken, $sformatf("stream %0d: sof_taken without frame start", n));
        end
        if (stream_drop[n]) begin
          check(tb_run[n], $sformatf("stream %0d: drop with no frame running", n));
          tb_run[n] = 0;
          tb_drain[n] = 1;
          drops[n]++;
          drop_cycle[n] = cyc;
          for (int k = 0; k < 256; k++) walked_at[n][k] = -1;
          iss_seq[n] = disp_seq[n];
        end
        if (stream_event[n].frame_done && frame[n].src.lens_en && lens_end_check_on) begin
          // the table of the frame is the one it was checked with
          automatic lens_result_t r;
          r = lens_check(act_cfg[n], frame[n].src, lens_table[frame_src[n]][frame[n].src.lens_bank]);
          check(longint'(frame[n].lens_ex) == r.ex && longint'(frame[n].lens_ey) == r.ey,
                $sformatf("stream %0d: table bank %0d changed while its frame ran", n,
                          frame[n].src.lens_bank));
        end
        if (stream_event[n].frame_done) begin
          check(frame_open[n] && !tb_drain[n], $sformatf("stream %0d: frame_done with no frame", n));
          check(wr_idx[n] == frame_nbx[n] * frame_nby[n], $sformatf("stream %0d: frame_done after %0d of %0d blocks", n, wr_idx[n], frame_nbx[n] * frame_nby[n]));
          tb_run[n] = 0;
          frame_open[n] = 0;
          ev_done[n]++;
        end
        if (stream_event[n].frame_dropped) begin
          ev_dropped[n]++;
          drop_event_cycle[n] = cyc;
          last_error[n] = stream_event[n].error;
          if (stream_event[n].error != ERR_CONFIG) begin
            check(tb_drain[n], $sformatf("stream %0d: frame_dropped without a drain", n));
            check(cyc - drop_cycle[n] > DRAIN_MIN, $sformatf("stream %0d: drain shorter than %0d cycles", n, DRAIN_MIN));
            check(int'(retired_seq[n]) == disp_seq[n] % 256,
                  $sformatf("stream %0d: retired_seq %0d did not move past the discarded blocks (%0d)", n, retired_seq[n], disp_seq[n] % 256));
            tb_drain[n] = 0;
            frame_open[n] = 0;
            ret_seq[n] = disp_seq[n];
            wr_seq[n] = disp_seq[n];
          end
          if (expected_error[n] >= 0) begin
            check(int'(stream_event[n].error) == expected_error[n], $sformatf("stream %0d: error %0d, expected %0d", n, stream_event[n].error, expected_error[n]));
          end
        end
        if (stream_event[n].frame_skipped) ev_skipped[n]++;
        if (tb_drain[n]) begin
          check(stream_state[n] == STATE_DRAINING || stream_event[n].frame_dropped,
                $sformatf("stream %0d: state %0d while draining", n, stream_state[n]));
        end
        if (tb_run[n]) begin
          check(stream_state[n] == STATE_RUNNING, $sformatf("stream %0d: state %0d while running", n, stream_state[n]));
        end
      end

      // MSHR reserves: a running or draining stream holds the reserve of its
      // frame's bank, an idle one holds none, and the sum never passes the count
      begin
        automatic int reserve_sum = 0;
        for (int n = 0; n < NS; n++) begin
          reserve_sum += int'(reserve_held[n]);
          if (stream_state[n] == STATE_RUNNING || stream_state[n] == STATE_DRAINING) begin
            check(reserve_held[n] == act_cfg[n].mshr_reserve,
                  $sformatf("stream %0d: holds reserve %0d while its frame's bank has %0d", n, reserve_held[n], act_cfg[n].mshr_reserve));
          end else if (stream_state[n] == STATE_IDLE) begin
            check(reserve_held[n] == '0, $sformatf("stream %0d: holds reserve %0d while idle", n, reserve_held[n]));
          end
        end
        check(reserve_sum <= NUM_MSHRS, $sformatf("held reserves sum to %0d", reserve_sum));
      end

      // exact arbitration: the offer of this cycle against the last decision
      if (arb_check_on && offer_expected) begin
        check(exec_valid == offer_valid_exp, $sformatf("issue offer valid %0b, reference %0b", exec_valid, offer_valid_exp));
        if (exec_valid && offer_valid_exp) begin
          check(exec_blk.stream == offer_exp.stream && exec_blk.seq == offer_exp.seq,
                $sformatf("issue offer stream %0d seq %0d, reference stream %0d seq %0d", exec_blk.stream, exec_blk.seq, offer_exp.stream, offer_exp.seq));
        end
      end
      offer_expected = 0;

      // dispatch and issue loads of the last cycle show as new offers now
      if (plan_valid && plan_new) begin
        automatic int n = int'(plan_blk.stream);
        check(tb_run[n], $sformatf("stream %0d: dispatch with no frame running", n));
        check(int'(plan_blk.seq) == disp_seq[n] % 256, $sformatf("stream %0d: dispatch seq %0d, expected %0d", n, plan_blk.seq, disp_seq[n] % 256));
        begin
          automatic int by_exp = disp_idx[n] / frame_nbx[n];
          automatic int vrow = band_vrow(n, by_exp);
          check(mesh_row_cyc[n][vrow] >= 0 && mesh_row_cyc[n][vrow] < cyc,
                $sformatf("stream %0d: band %0d dispatched before vertex row %0d was stored", n, by_exp, vrow));
          check(int'(plan_blk.bx) == order_bx(n, disp_idx[n]) && int'(plan_blk.by) == by_exp,
                $sformatf("stream %0d: dispatch position %0d,%0d, expected %0d,%0d", n, plan_blk.bx,
                          plan_blk.by, order_bx(n, disp_idx[n]), by_exp));
          if (disp_idx[n] % frame_nbx[n] == 0) begin
            if (band_right(n, by_exp)) band_rtl_count[n]++;
            else band_ltr_count[n]++;
            if (cyc - mesh_row_cyc[n][vrow] < 12) band_waited[n]++;
          end
        end
        check(disp_seq[n] - ret_hist3[n] < LOOKAHEAD, $sformatf("stream %0d: more than 16 blocks in flight", n));
        walked_at[n][disp_seq[n] % 256] = -1;
        disp_seq[n]++;
        disp_idx[n]++;
      end
      if (exec_valid && exec_new) begin
        automatic int n = int'(exec_blk.stream);
        automatic int head = iss_seq[n];
        automatic logic [LOOKAHEAD-1:0] mask;
        check(tb_run[n], $sformatf("stream %0d: issue with no frame running", n));
        check(int'(exec_blk.seq) == head % 256, $sformatf("stream %0d: issue seq %0d, expected %0d", n, exec_blk.seq, head % 256));
        check(int'(exec_blk.bx) == order_bx(n, iss_idx[n]) && int'(exec_blk.by) == iss_idx[n] / frame_nbx[n],
              $sformatf("stream %0d: issue position %0d,%0d out of dispatch order", n, exec_blk.bx, exec_blk.by));
        check(head < disp_seq[n], $sformatf("stream %0d: issue of a block not dispatched", n));
        check(walked_at[n][head % 256] >= 0 && walked_at[n][head % 256] < cyc - 2,
              $sformatf("stream %0d: issue of seq %0d before its walk was done", n, head % 256));
        mask = '0;
        for (int q = ret_hist3[n]; q <= head; q++) mask[q % LOOKAHEAD] = 1'b1;
        check((prev2_fill[n] & mask) == '0, $sformatf("stream %0d: issue of seq %0d with a fill outstanding (%h)", n, head % 256, prev2_fill[n] & mask));
        iss_seq[n]++;
        iss_idx[n]++;
        issued_count[n]++;
        issue_order.push_back(n);
      end

      // retired sequence and mesh row
      for (int n = 0; n < NS; n++) begin
        if (tb_run[n] && !frame_start[n]) begin
          automatic int by_ret;
          automatic int vrow;
          check(int'(retired_seq[n]) == ret_hist2[n] % 256, $sformatf("stream %0d: retired_seq %0d, expected %0d", n, retired_seq[n], ret_hist2[n] % 256));
          by_ret = idx_hist2[n] / frame_nbx[n];
          vrow = by_ret * 16 / frame_cellh[n];
          if (check_mesh_on) begin
            check(int'(mesh_free[n]) == vrow, $sformatf("stream %0d: mesh_free %0d, expected %0d", n, mesh_free[n], vrow));
          end
        end
        if (!tb_run[n] && !tb_drain[n] && frame_open[n] == 0 && begun[n] > 0) begin
          check(int'(retired_seq[n]) == disp_seq[n] % 256, $sformatf("stream %0d: retired_seq %0d after the frame, expected %0d", n, retired_seq[n], disp_seq[n] % 256));
        end
        if (check_rows_on && exp_rows_on[n]) begin
          check(int'(rows_avail[n]) == exp_rows[n], $sformatf("stream %0d: rows_avail %0d, expected %0d", n, rows_avail[n], exp_rows[n]));
        end
      end

      // issue decision of this cycle by the reference arbiter
      if (arb_check_on) begin
        automatic bit ready[NS];
        automatic bit filling[NS];
        automatic bit prio[NS];
        automatic bit hold[NS];
        automatic bit any_ready = 0;
        automatic bit any_prio = 0;
        automatic bit any_hold = 0;
        automatic bit preview_running = 0;
        automatic bit ahead_full;
        automatic bit preview[NS];
        automatic bit exec_free = !exec_valid || exec_ready;
        automatic int beats = 0;
        automatic int w = -1;
        for (int n = 0; n < NS; n++) begin
          automatic int head = iss_seq[n];
          automatic bit fills_clear = 1;
          automatic bit walked;
          for (int q = ret_hist2[n]; q <= head; q++) begin
            if (prev_fill[n][q % LOOKAHEAD]) fills_clear = 0;
          end
          preview[n] = arb_cfg[n].enable && arb_cfg[n].cls == CLASS_PREVIEW;
          walked = tb_run[n] && head < disp_seq[n] && walked_at[n][head % 256] >= 0
              && walked_at[n][head % 256] < cyc - 1;
          ready[n] = walked && fills_clear;
          filling[n] = walked && !fills_clear;
          prio[n] = ready[n] && preview[n] && ref_tokens[n] > 0;
          any_ready |= ready[n];
          any_prio |= prio[n];
          preview_running |= preview[n] && tb_run[n];
          // issued work not yet retired, as the scheduler sees its retirement
          if (tb_run[n]) begin
            for (int q = ret_hist2[n]; q < iss_seq[n]; q++) begin
              beats += ref_block_beats(n, iss_idx[n] - (iss_seq[n] - q));
            end
          end
          if (filling[n] && preview[n] && ref_tokens[n] == 0) ref_tokenless_wait[n]++;
        end
        if (beats > ref_beats_max) ref_beats_max = beats;
        for (int n = 0; n < NS; n++) begin
          hold[n] = preview[n] && ref_tokens[n] > 0 && filling[n] && beats > 0
              && ref_hold[n] < REF_HOLD_CYCLES;
          any_hold |= hold[n];
        end
        ahead_full = preview_running && beats >= REF_AHEAD_BEATS;
        if (exec_free) begin
          offer_expected = 1;
          if (any_prio) begin
            w = rr_first(prio, ref_prio_next);
            if (any_hold) ref_step1_in_hold++;
            if (ref_hold[w] > 0) ref_hold_issue[w]++;
            ref_tokens[w]--;
            ref_prio_next = (w + 1) % NS;
          end else if (any_ready && any_hold) begin
            ref_hold_blocked++;
          end else if (any_ready && ahead_full) begin
            ref_cap_blocked++;
          end else if (any_ready) begin
            for (int n = 0; n < NS; n++) begin
              if (filling[n] && preview[n] && ref_tokens[n] > 0 && beats == 0) ref_drr_empty++;
              if (filling[n] && preview[n] && ref_tokens[n] > 0 && ref_hold[n] >= REF_HOLD_CYCLES)
                ref_drr_after_limit++;
              if (filling[n] && preview[n] && ref_tokens[n] == 0) ref_drr_tokenless++;
            end
            if (ready[ref_current] && ref_deficit[ref_current] > 0) begin
              w = ref_current;
              ref_deficit[w]--;
            end else begin
              w = rr_first(ready, (ref_current + 1) % NS);
              ref_current = w;
              ref_deficit[w] = (arb_cfg[w].weight == 0) ? 0 : int'(arb_cfg[w].weight) - 1;
            end
          end
          offer_valid_exp = (w >= 0);
          if (w >= 0) begin
            offer_exp.stream = STREAM_W'(w);
            offer_exp.seq = SEQ_W'(iss_seq[w]);
          end
        end
        for (int n = 0; n < NS; n++) begin
          if (hold[n]) ref_held[n]++;
          if (!preview[n] || !(filling[n] || ready[n]) || (w == n)) begin
            ref_hold[n] = 0;
          end else if (hold[n]) begin
            ref_hold[n]++;
            if (ref_hold[n] == REF_HOLD_CYCLES) ref_hold_limit[n]++;
          end
        end
        for (int n = 0; n < NS; n++) begin
          if (!preview[n]) begin
            ref_tokens[n] = 0;
            ref_count[n] = 0;
          end else begin
            automatic bit refill = (ref_count[n] + 1 >= int'(arb_cfg[n].bucket_period));
            ref_count[n] = refill ? 0 : ref_count[n] + 1;
            ref_tokens[n] = ref_tokens[n] + int'(refill);
            if (ref_tokens[n] > int'(arb_cfg[n].bucket_depth)) ref_tokens[n] = int'(arb_cfg[n].bucket_depth);
          end
        end
      end

      // events of this cycle
      for (int n = 0; n < NS; n++) begin
        prev2_fill[n] = prev_fill[n];
        prev_fill[n] = fill_busy[n];
        prev_ret[n] = ret_seq[n];
      end
      if (walk_done_valid) begin
        automatic int n = int'(walk_done.stream);
        if (tb_run[n]) begin
          automatic int seq = -1;
          for (int q = iss_seq[n]; q < disp_seq[n]; q++) begin
            if (q % 256 == int'(walk_done.seq)) seq = q;
          end
          if (seq >= 0) walked_at[n][seq % 256] = cyc;
        end
      end
      if (read_done_valid) begin
        automatic int n = int'(read_done.stream);
        if (tb_run[n]) begin
          check(int'(read_done.seq) == ret_seq[n] % 256, $sformatf("stream %0d: testbench read_done out of order", n));
          ret_seq[n]++;
          ret_idx[n]++;
        end
      end
      if (blk_written_valid) begin
        automatic int n = int'(blk_written.stream);
        if (tb_run[n]) begin
          wr_seq[n]++;
          wr_idx[n]++;
        end
      end

      // HELD TABLE BANKS
      // Every bank that a record, a waiting event or a frame named in the cycle
      // before must be held now; with no event or frame anywhere, exactly the
      // banks of the records.
      begin
        automatic logic [LENS_BANKS-1:0] need[NSRC];
        automatic bit quiet = 1;
        for (int s = 0; s < NSRC; s++) begin
          automatic int found = 0;
          need[s] = '0;
          for (int i = src_frames[s].size() - 1; i >= 0 && found < 2; i--) begin
            if (src_frames[s][i].sof_cycle <= cyc - 2) begin
              found++;
              if (src_frames[s][i].cfg.lens_en) need[s][src_frames[s][i].cfg.lens_bank] = 1'b1;
            end
          end
        end
        for (int n = 0; n < NS; n++) begin
          if ((tb_run[n] || tb_drain[n]) && frame[n].src.lens_en) begin
            if (!need[frame_src[n]][frame[n].src.lens_bank]) lens_frame_only[n]++;
          end
        end
        for (int n = 0; n < NS; n++) begin
          if ((tb_run[n] || tb_drain[n]) && frame[n].src.lens_en) begin
            need[frame_src[n]][frame[n].src.lens_bank] = 1'b1;
          end
          if (tb_run[n] || tb_drain[n] || tb_queue[n].valid || stream_state[n] != STATE_IDLE) begin
            quiet = 0;
          end
        end
        if (lens_held_check_on && lens_need_valid) begin
          for (int s = 0; s < NSRC; s++) begin
            lens_held_checks++;
            check((lens_held[s] & lens_need_prev[s]) == lens_need_prev[s],
                  $sformatf("source %0d: banks %b named, held %b", s, lens_need_prev[s], lens_held[s]));
            if (lens_exact_on && lens_quiet_prev && quiet) begin
              lens_exact_checks++;
              check(lens_held[s] == lens_need_prev[s],
                    $sformatf("source %0d: banks %b held with only records naming %b", s, lens_held[s],
                              lens_need_prev[s]));
            end
          end
        end
        for (int s = 0; s < NSRC; s++) lens_need_prev[s] = need[s];
        lens_need_valid = 1;
        lens_quiet_prev = quiet;
      end

      // expected released rows of the next cycle
      for (int n = 0; n < NS; n++) begin
        exp_rows_on[n] = 1;
        exp_rows[n] = 0;
        if (tb_run[n] && frame_index[n] >= 0) begin
          automatic int s = frame_src[n];
          automatic bit live = (frame_index[n] == src_frames[s].size() - 1) && !sof[s];
          exp_rows[n] = live ? int'(rows_released[s]) : int'(frame[n].src.height);
        end
      end

      // stream events, two cycles after the port as the specification times them
      for (int s = 0; s < NSRC; s++) begin
        if (sof_d2[s]) begin
          automatic int last = frame_of_cycle(s, cyc - 2);
          for (int n = 0; n < NS; n++) begin
            if (tb_queue[n].valid && queue_check_on) begin
              automatic int qs = tb_queue[n].source;
              automatic int qi = frame_of_stamp(qs, tb_queue[n].stamp);
              if (qs == s && qi >= 0 && src_frames[s][qi].buf_idx == src_frames[s][last].buf_idx && qi != last) begin
                tb_queue[n].valid = 0;
                exp_skips[n]++;
              end
            end
          end
        end
      end
      for (int n = 0; n < NS; n++) begin
        automatic stream_cfg_t bank;
        automatic int s;
        automatic bit fire;
        bank = event_bank_prev[n];
        s = int'(bank.source);
        fire = bank.enable && !abort_pulse[n]
            && ((bank.trigger == TRIG_SOF) ? sof_d2[s] : trig_d2[n]);
        if (fire && queue_check_on) begin
          automatic int index = frame_for_event(s, cyc - 2, bank.trigger == TRIG_EXT, int'(bank.trig_rows), rows_d2[s]);
          if (index < 0) begin
            exp_skips[n]++;
          end else begin
            if (tb_queue[n].valid) exp_skips[n]++;
            tb_queue[n].valid = 1;
            tb_queue[n].event_cycle = cyc - 2;
            tb_queue[n].source = s;
            tb_queue[n].stamp = src_frames[s][index].stamp;
            tb_queue[n].event_stamp = (bank.trigger == TRIG_SOF) ? src_frames[s][index].stamp
                                                                 : tbase_d2;
            tb_queue[n].reread = (index != frame_for_event(s, cyc - 2, 1'b0, 0, 0));
          end
        end
        if (abort_pulse[n]) tb_queue[n].valid = 0;
      end

      for (int n = 0; n < NS; n++) begin
        ret_hist3[n] = ret_hist2[n];
        ret_hist2[n] = ret_hist1[n];
        ret_hist1[n] = ret_seq[n];
        idx_hist2[n] = idx_hist1[n];
        idx_hist1[n] = ret_idx[n];
        event_bank_prev[n] = pend[n] ? pend_cfg[n] : act_cfg[n];
        arb_cfg[n] = act_cfg[n];
      end
      for (int s = 0; s < NSRC; s++) begin
        rows_d2[s] = rows_d1[s];
        rows_d1[s] = int'(rows_released[s]);
      end
      sof_d2 = sof_d1;
      sof_d1 = sof;
      trig_d2 = trig_d1;
      trig_d1 = trigger;
      tbase_d2 = tbase_d1;
      tbase_d1 = timebase;
    end
  end

  // new offers: the register loaded at the last edge

  always @(posedge clk) begin
    plan_prev_valid <= rst_n && plan_valid;
    plan_prev_taken <= plan_valid && plan_ready;
    exec_prev_valid <= rst_n && exec_valid;
    exec_prev_taken <= exec_valid && exec_ready;
  end

  assign plan_new = !plan_prev_valid || plan_prev_taken;
  assign exec_new = !exec_prev_valid || exec_prev_taken;

  // TEST HELPERS
  task automatic idle_all();
    fp_err_valid = 1'b0;
    fp_err_stream = '0;
    for (int s = 0; s < NSRC; s++) begin
      prod_on[s] = 0;
      line_cycles[s] = 2;
      prod_height[s] = 512;
      prod_gap[s] = 200;
      prod_ring[s] = 3;
      manual_sof[s] = 0;
      manual_buf[s] = '0;
      shadow_src[s] = default_src(s);
    end
    for (int n = 0; n < NS; n++) begin
      shadow_stream[n] = default_stream(n);
      shadow_stream[n].enable = 1'b0;
      trigger[n] = 1'b0;
      row_wait[n] = 1'b0;
      ex_miss[n] = 1'b0;
      rd_err_valid[n] = 1'b0;
      rd_err_code[n] = ERR_NONE;
      wr_err_valid[n] = 1'b0;
      wr_err_code[n] = ERR_NONE;
      mshr_hold[n] = 0;
      rd_hold[n] = 0;
      wr_hold[n] = 0;
      fill_extra[n] = 0;
      expected_error[n] = -1;
    end
    mesh_tilt = TILT_LEVEL;
    mesh_gap = 0;
    mesh_stale_pct = 0;
    mesh_full = 0;
  endtask

  task automatic clear_counts();
    for (int n = 0; n < NS; n++) begin
      ev_done[n] = 0;
      ev_dropped[n] = 0;
      ev_skipped[n] = 0;
      ev_taken[n] = 0;
      last_error[n] = ERR_NONE;
      drops[n] = 0;
      exp_skips[n] = 0;
      issued_count[n] = 0;
      band_rtl_count[n] = 0;
      band_ltr_count[n] = 0;
      band_waited[n] = 0;
      ref_held[n] = 0;
      ref_hold_limit[n] = 0;
      ref_hold_issue[n] = 0;
      ref_tokenless_wait[n] = 0;
    end
    ref_hold_blocked = 0;
    ref_cap_blocked = 0;
    ref_step1_in_hold = 0;
    ref_beats_max = 0;
    ref_drr_empty = 0;
    ref_drr_after_limit = 0;
    ref_drr_tokenless = 0;
    mesh_ties = 0;
    mesh_rights = 0;
    mesh_lefts = 0;
    issue_order.delete();
  endtask

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_done(input int n, input int count, input int limit);
    int start = ev_done[n];
    int waited = 0;
    while (ev_done[n] < start + count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(ev_done[n] >= start + count, $sformatf("stream %0d: %0d frames not done within %0d cycles", n, count, limit));
  endtask

  task automatic wait_state(input int n, input stream_state_e state, input int limit);
    int waited = 0;
    while (stream_state[n] != state && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(stream_state[n] == state, $sformatf("stream %0d: state %0d not reached within %0d cycles", n, state, limit));
    // let the monitor count the events of that cycle
    wait_cycles(2);
  endtask

  task automatic start_stream(input int n, input stream_cfg_t cfg);
    shadow_stream[n] = cfg;
    commit(NS'(1) << n);
  endtask

  task automatic finish_test();
    $display("%s: %0d passed, %0d failed", test_name, checks, errors);
    if (errors > 0 || checks == 0) begin
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  endtask

  // TESTS
  `include "tb_sched_tests.svh"

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sched_basic";
    void'($value$plusargs("watchdog=%d", watchdog));
    idle_all();
    clear_counts();
    do_reset(4);
    run_test(test_name);
    void'($value$plusargs("name=%s", test_name));
    finish_test();
  end

endmodule
