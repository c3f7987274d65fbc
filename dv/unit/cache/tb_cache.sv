// Tile cache testbench: planner, scheduler, window loader and read models.
module tb_cache;
  import kv_pkg::*;
  import kv_tb_checks_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int MAX_BLOCKS = 64;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #CLK_HALF clk = ~clk;

  // DUT PORTS
  stream_cfg_t                                   cfg          [NUM_STREAMS];
  frame_t                                        frame        [NUM_STREAMS];
  logic                                          invalidate   [NUM_STREAMS];
  logic        [      SEQ_W-1:0]                 retired_seq  [NUM_STREAMS];
  logic                                          pf_valid;
  logic                                          pf_ready;
  pf_req_t                                       pf;
  logic                                          pf_rsp_valid;
  pf_rsp_t                                       pf_rsp;
  logic                                          pf_lost_valid;
  logic        [   STREAM_W-1:0]                 pf_lost_stream;
  logic        [  LOOKAHEAD-1:0]                 pf_lost_slots;
  logic                                          pf_freed     [NUM_STREAMS];
  logic                                          ex_valid     [   EX_LANES];
  logic                                          ex_ready     [   EX_LANES];
  ex_req_t                                       ex_req       [   EX_LANES];
  logic                                          ex_rsp_valid [   EX_LANES];
  ex_rsp_t                                       ex_rsp       [   EX_LANES];
  logic        [  LOOKAHEAD-1:0]                 fill_busy    [NUM_STREAMS];
  logic                                          mshr_busy    [NUM_STREAMS];
  logic                                          ex_miss      [NUM_STREAMS];
  logic                                          rrq_valid;
  logic                                          rrq_ready;
  rd_req_t                                       rrq;
  logic                                          fill_valid;
  logic                                          fill_ready;
  rd_fill_t                                      fill;
  logic        [NUM_STREAMS-1:0][MSHR_CNT_W-1:0] reserve_held;

  kv_cache u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_stream_cfg  (cfg),
      .i_frame       (frame),
      .i_invalidate  (invalidate),
      .i_retired_seq (retired_seq),
      .i_reserve_held(reserve_held),
      .i_pf_valid    (pf_valid),
      .o_pf_ready    (pf_ready),
      .i_pf          (pf),
      .o_pf_rsp_valid(pf_rsp_valid),
      .o_pf_rsp      (pf_rsp),
      .o_pf_lost_valid (pf_lost_valid),
      .o_pf_lost_stream(pf_lost_stream),
      .o_pf_lost_slots (pf_lost_slots),
      .o_pf_freed      (pf_freed),
      .i_ex_valid    (ex_valid),
      .o_ex_ready    (ex_ready),
      .i_ex_req      (ex_req),
      .o_ex_rsp_valid(ex_rsp_valid),
      .o_ex_rsp      (ex_rsp),
      .o_fill_busy   (fill_busy),
      .o_mshr_busy   (mshr_busy),
      .o_ex_miss     (ex_miss),
      .o_rrq_valid   (rrq_valid),
      .i_rrq_ready   (rrq_ready),
      .o_rrq         (rrq),
      .i_fill_valid  (fill_valid),
      .o_fill_ready  (fill_ready),
      .i_fill        (fill)
  );

  // LINE MODEL
  // Set index and addresses from the specification, written independently.
  function automatic int model_bank(input line_tag_t t);
    return (int'(t.row) % 8) ^ (4 * (int'(t.col) % 2));
  endfunction

  function automatic int model_set(input line_tag_t t);
    int g;
    g = ((int'(t.row) / 8) + int'(t.buffer) + 2 * int'(t.source)) % 4;
    return ((int'(t.col) % 48) + 12 * g + 6 * int'(t.plane)) % 48;
  endfunction

  function automatic int set_key(input line_tag_t t);
    return model_bank(t) * 48 + model_set(t);
  endfunction

  function automatic logic [ADDR_W-1:0] line_addr(input line_tag_t t);
    logic [ADDR_W-1:0] a;
    a = (ADDR_W'(t.source) << 36) + (ADDR_W'(t.buffer) << 32) + (ADDR_W'(t.plane) << 28) +
        (ADDR_W'(t.row) << 14) + (ADDR_W'(t.col) << 6);
    return a;
  endfunction

  // The memory changes between frames, so a stale line shows in the data.
  int mem_gen = 0;

  function automatic logic [LINE_W-1:0] mem_line(input logic [ADDR_W-1:0] a);
    logic [LINE_W-1:0] d;
    for (int k = 0; k < 16; k++) begin
      d[32*k+:32] = 32'(a[ADDR_W-1:6]) * 32'h9E37_79B1 + 32'(k) * 32'h7F4A_7C15 + 32'(a[ADDR_W-1:32]) +
          32'(mem_gen) * 32'h0101_0101;
    end
    return d;
  endfunction

  // BLOCKS
  class block_c;
    int        stream;
    int        seq;
    line_tag_t lines                                                [$];
    int        todo                                                 [$];
    int        in_flight;
    int        done_cnt;
    bit        walk_done;
    int        hold_until;
    longint    done_at[int];  // cycle of each line's PF_DONE answer
  endclass

  int     ways_k      [NUM_STREAMS];
  int     foot_f      [NUM_STREAMS];
  int     limit_l     [NUM_STREAMS];
  bit     active      [NUM_STREAMS];
  int     src_of      [NUM_STREAMS];
  int     blocks_total[NUM_STREAMS];
  int     next_seq    [NUM_STREAMS];
  int     retired     [NUM_STREAMS];
  block_c blocks      [NUM_STREAMS] [$];
  int     cursor_row  [NUM_STREAMS];
  int     buf_of      [NUM_STREAMS];
  int     cursor_col  [NUM_STREAMS];
  int     max_rows    [NUM_STREAMS];
  int     max_cols    [NUM_STREAMS];
  int     pf_gap = 0;

  // pinned lines of one set of a stream: line key -> youngest block, and every holder
  class set_pins_c;
    int youngest[int];
    int holders [int][$];
  endclass

  int takeovers = 0;
  int takeover_losers = 0;

  // lines whose last fill was an error, by stream: line key -> cycle of the fill
  longint    poisoned          [NUM_STREAMS] [int];
  longint    error_at          [NUM_STREAMS] [int];  // last error fill of each line
  bit        had_error         [NUM_STREAMS];
  int        poison_misses = 0;

  set_pins_c pinned            [NUM_STREAMS] [int];

  function automatic int line_key(input line_tag_t t);
    return int'(t);
  endfunction

  // Drops the pins of retired blocks from one set of the pin model.
  function automatic set_pins_c pins_of(input int n, input int key);
    set_pins_c sp;
    int keys[$];
    if (!pinned[n].exists(key)) begin
      pinned[n][key] = new();
    end
    sp = pinned[n][key];
    // pins retired a while ago can no longer matter to a decision in flight
    foreach (sp.youngest[lk]) begin
      if (sp.youngest[lk] < retired[n] - 8) begin
        keys.push_back(lk);
      end
    end
    foreach (keys[i]) begin
      sp.youngest.delete(keys[i]);
      sp.holders.delete(keys[i]);
    end
    return sp;
  endfunction

  function automatic int oldest_walk(input int n);
    for (int i = 0; i < blocks[n].size(); i++) begin
      if (!blocks[n][i].walk_done) begin
        return blocks[n][i].seq;
      end
    end
    return next_seq[n];
  endfunction

  function automatic void new_block(input int n);
    block_c b;
    int rows;
    int cols;
    int crow;
    int count[int];
    b = new();
    b.stream = n;
    b.seq = next_seq[n];
    next_seq[n]++;
    rows = 4 + $urandom_range(max_rows[n] - 4);
    cols = 1 + $urandom_range(max_cols[n] - 1);
    for (int r = 0; r < rows; r++) begin
      for (int c = 0; c < cols; c++) begin
        line_tag_t t;
        t.source = SOURCE_W'(src_of[n]);
        t.buffer = BUF_IDX_W'(buf_of[n]);
        t.plane  = PLANE_LUMA;
        t.row    = SRC_Y_W'(cursor_row[n] + r);
        t.col    = LINE_COL_W'(cursor_col[n] + c);
        b.lines.push_back(t);
      end
    end
    crow = cursor_row[n] / 2;
    for (int r = 0; r < (rows + 1) / 2 + 2; r++) begin
      for (int c = 0; c < cols; c++) begin
        line_tag_t t;
        t.source = SOURCE_W'(src_of[n]);
        t.buffer = BUF_IDX_W'(buf_of[n]);
        t.plane  = PLANE_CHROMA;
        t.row    = SRC_Y_W'(crow + r);
        t.col    = LINE_COL_W'(cursor_col[n] + c);
        b.lines.push_back(t);
      end
    end
    b.lines.shuffle();

    // The footprint must respect the bound of the specification.
    foreach (b.lines[i]) begin
      int k;
      k = set_key(b.lines[i]);
      if (count.exists(k)) begin
        count[k]++;
      end else begin
        count[k] = 1;
      end
      check(count[k] <= foot_f[n], $sformatf(
            "footprint of stream %0d puts %0d lines in set %0d", n, count[k], k));
    end

    foreach (b.lines[i]) begin
      b.todo.push_back(i);
    end
    blocks[n].push_back(b);

    // next block overlaps the last column of this one
    cursor_col[n] += (cols > 1) ? cols - 1 : 1;
    if (cursor_col[n] > 200) begin
      cursor_col[n] = $urandom_range(7);
      cursor_row[n] += 16;
    end
  endfunction

  // PREFETCH MODEL
  // One lookup on the prefetch port, held by the caller until it is taken.
  task automatic offer_lookup(input int n, input line_tag_t t, input int seq, input bit oldest);
    pf_valid <= 1'b1;
    pf.stream <= STREAM_W'(n);
    pf.seq <= SEQ_W'(seq);
    pf.oldest <= oldest;
    pf.tag <= t;
    pf.addr <= line_addr(t);
  endtask

  typedef struct {
    block_c blk;
    int     idx;
    bit     oldest;
    longint take_cycle;
  } pf_exp_t;

  pf_exp_t pf_exp       [$];
  block_c  pf_blk;
  int      pf_idx;
  int      rsp_done = 0;
  int      rsp_way = 0;
  int      rsp_mshr = 0;

  function automatic void stream_order(output int order[$]);
    order.delete();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      order.push_back(n);
    end
    order.shuffle();
  endfunction

  function automatic bit pick_lookup(output block_c blk, output int idx);
    int order[$];
    stream_order(order);
    foreach (order[o]) begin
      int n;
      block_c cands[$];
      n = order[o];
      for (int i = 0; i < blocks[n].size(); i++) begin
        if ((blocks[n][i].todo.size() != 0) && (blocks[n][i].hold_until <= cycle)) begin
          cands.push_back(blocks[n][i]);
        end
      end
      if (cands.size() != 0) begin
        if ($urandom_range(99) < 50) begin
          blk = cands[0];
        end else begin
          blk = cands[$urandom_range(cands.size()-1)];
        end
        idx = blk.todo.pop_front();
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // retirement seen by the cache in each recent cycle, which it takes one
  // cycle late through a register
  int retired_hist[NUM_STREAMS][16];

  function automatic int retired_at(input int n, input longint c);
    return retired_hist[n][int'(c%16)];
  endfunction

  function automatic int live_count(input set_pins_c sp, input int r);
    int count;
    count = 0;
    foreach (sp.youngest[lk]) begin
      if (sp.youngest[lk] >= r) begin
        count++;
      end
    end
    return count;
  endfunction

  // The line a takeover replaces is read from the tag word in its decision
  // cycle, because two lines of a set can have the same holders.
  line_tag_t taken_tags[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.takeover) begin
      kv_cache_pkg::way_entry_t entry;
      entry = u_dut.u_decide.pf_d2_word_r[u_dut.pf_way*kv_cache_pkg::ENTRY_W+:kv_cache_pkg::ENTRY_W];
      taken_tags.push_back(entry.tag);
    end
  end

  // A takeover by the oldest walk: the replaced line loses its holders, which
  // must be exactly the blocks named, every one younger than the taker and
  // none in execution, and each walks that line again.
  function automatic void take_over(input pf_exp_t e, input set_pins_c sp, input int taker_line,
                                    input int r_dec);
    int n;
    int taken_lines[$];
    int held[$];
    logic [LOOKAHEAD-1:0] slots;
    n = e.blk.stream;
    takeovers++;
    check(e.oldest, "takeover by a lookup without the oldest flag");
    check(pf_lost_stream == STREAM_W'(n), "takeover names another stream");
    check(taken_tags.size() != 0, "takeover answer without a takeover decision");
    if (taken_tags.size() == 0) begin
      return;
    end
    taken_lines.push_back(line_key(taken_tags.pop_front()));
    // An error fill racing a lookup can leave an emptied way held; its old tag
    // is then unknown to the model.
    if (had_error[n] && !sp.holders.exists(taken_lines[0])) begin
      return;
    end
    check(taken_lines[0] != taker_line && sp.holders.exists(taken_lines[0]), $sformatf(
          "takeover by block %0d of a line the model does not hold", e.blk.seq));
    if (!sp.holders.exists(taken_lines[0])) begin
      return;
    end
    held = sp.holders[taken_lines[0]];
    slots = '0;
    foreach (held[i]) begin
      if (held[i] >= r_dec) begin
        slots[held[i]%LOOKAHEAD] = 1'b1;
      end
    end
    check(slots == pf_lost_slots, $sformatf(
          "takeover by block %0d names slots %h, the line is held by %h", e.blk.seq, pf_lost_slots,
          slots));
    foreach (held[i]) begin
      int seq;
      seq = held[i];
      if (seq < r_dec) begin
        continue;
      end
      check(seq > e.blk.seq, $sformatf("block %0d took a line held by block %0d", e.blk.seq, seq));
      foreach (blocks[n][b]) begin
        if (blocks[n][b].seq == seq) begin
          block_c loser;
          loser = blocks[n][b];
          check(loser != exec_blk, $sformatf("block %0d lost a line in execution", seq));
          foreach (loser.lines[k]) begin
            if (line_key(loser.lines[k]) == taken_lines[0]) begin
              loser.todo.push_back(k);
              loser.done_cnt--;
              loser.walk_done = 1'b0;
              loser.done_at.delete(taken_lines[0]);
            end
          end
          takeover_losers++;
        end
      end
    end
    sp.holders.delete(taken_lines[0]);
    sp.youngest.delete(taken_lines[0]);
  endfunction

  function automatic void handle_pf_rsp();
    pf_exp_t e;
    line_tag_t t;
    int n;
    int key;
    int lk;
    set_pins_c sp;
    longint decided;
    int r_dec;
    int pinned_before;
    e = pf_exp.pop_front();
    t = e.blk.lines[e.idx];
    n = e.blk.stream;
    check(pf_rsp.stream == STREAM_W'(n) && pf_rsp.seq == SEQ_W'(e.blk.seq) && pf_rsp.tag == t,
          "prefetch answer out of order");
    check(cycle >= e.take_cycle + 5, $sformatf(
          "prefetch answer after %0d cycles", cycle - e.take_cycle));
    e.blk.in_flight--;
    key = set_key(t);
    lk = line_key(t);
    // the answer leaves two cycles after the decision, and the ways are
    // classified the cycle before it with the retirement registered a cycle late
    decided = cycle - 2;
    r_dec = retired_at(n, decided - 2);
    sp = pins_of(n, key);
    pinned_before = live_count(sp, r_dec);
    case (pf_rsp.status)
      PF_DONE: begin
        rsp_done++;
        e.blk.done_cnt++;
        e.blk.done_at[lk] = cycle;
        if (poisoned[n].exists(lk) && (poisoned[n][lk] == decided)) begin
          // decided in the cycle of an error fill of the line, which empties it
        end else if (sp.youngest.exists(lk)) begin
          if (sp.youngest[lk] < e.blk.seq) begin
            sp.youngest[lk] = e.blk.seq;
          end
        end else begin
          sp.youngest[lk] = e.blk.seq;
        end
        if (!(poisoned[n].exists(lk) && (poisoned[n][lk] == decided))) begin
          int held[$];
          int found[$];
          // The holders are updated through a copy, because Verilator compiles a push onto
          // an element of a class member's associative array against a constant queue.
          if (sp.holders.exists(lk)) begin
            held = sp.holders[lk];
          end
          found = held.find_first_index(x) with (x == e.blk.seq);
          if (found.size() == 0) begin
            held.push_back(e.blk.seq);
            sp.holders[lk] = held;
          end
        end
        if (pf_lost_valid) begin
          take_over(e, sp, lk, r_dec);
        end
        check(live_count(sp, r_dec) <= ways_k[n], $sformatf(
              "stream %0d pins %0d lines in set %0d with %0d ways",
              n,
              live_count(
                  sp, r_dec
              ),
              key,
              ways_k[n]
              ));
        if ((e.blk.done_cnt == e.blk.lines.size()) && (e.blk.todo.size() == 0)) begin
          e.blk.walk_done = 1'b1;
        end
      end
      PF_RETRY_WAY: begin
        rsp_way++;
        check(!pf_lost_valid, "blocks named as losers with a refusal");
        if (e.oldest) begin
          check(pinned_before >= ways_k[n], $sformatf(
                "oldest block %0d refused a way with %0d of %0d ways pinned",
                e.blk.seq,
                pinned_before,
                ways_k[n]
                ));
        end
        e.blk.todo.push_back(e.idx);
        e.blk.hold_until = int'(cycle) + $urandom_range(30);
      end
      PF_RETRY_MSHR: begin
        rsp_mshr++;
        check(!pf_lost_valid, "blocks named as losers with a refusal");
        e.blk.todo.push_back(e.idx);
        e.blk.hold_until = int'(cycle) + $urandom_range(30);
      end
      default: check(1'b0, "prefetch answer with an unknown status");
    endcase
  endfunction

  // READ MODEL
  typedef struct {
    logic [MSHR_W-1:0] mshr;
    int                stream;
    logic [ADDR_W-1:0] addr;
    longint            due;
    bit                error;
    line_tag_t         tag;
  } read_t;

  read_t reads              [          $];
  read_t fill_wait          [int];
  bit    fill_active = 1'b0;
  read_t fill_cur;
  int    outstanding        [NUM_STREAMS];
  int    fill_lat_min = 4;
  int    fill_lat_max = 120;
  int    rrq_ready_pct = 80;
  int    fills_done = 0;
  int    err_pct = 0;


  function automatic line_tag_t tag_of(input int n, input logic [ADDR_W-1:0] a);
    for (int i = 0; i < blocks[n].size(); i++) begin
      block_c b;
      b = blocks[n][i];
      foreach (b.lines[j]) begin
        if (line_addr(b.lines[j]) == a) begin
          return b.lines[j];
        end
      end
    end
    return '0;
  endfunction

  // An error fill empties the line and drops its pin.
  function automatic void fill_taken(input read_t r);
    int lk;
    set_pins_c sp;
    lk = line_key(r.tag);
    if (r.error) begin
      poisoned[r.stream][lk] = cycle;
      error_at[r.stream][lk] = cycle;
      had_error[r.stream] = 1'b1;
      sp = pins_of(r.stream, set_key(r.tag));
      if (sp.youngest.exists(lk)) begin
        sp.youngest.delete(lk);
      end
      sp.holders.delete(lk);
    end else if (poisoned[r.stream].exists(lk)) begin
      poisoned[r.stream].delete(lk);
    end
  endfunction

  function automatic bit addr_known(input int n, input logic [ADDR_W-1:0] a);
    for (int i = 0; i < blocks[n].size(); i++) begin
      block_c b;
      b = blocks[n][i];
      foreach (b.lines[j]) begin
        if (line_addr(b.lines[j]) == a) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void handle_rrq();
    read_t r;
    int n;
    n = int'(rrq.stream);
    foreach (reads[i]) begin
      check(reads[i].mshr != rrq.mshr, $sformatf("MSHR %0d issued twice", rrq.mshr));
      check(!(reads[i].stream == n && reads[i].addr == rrq.addr), $sformatf(
            "line %h of stream %0d read twice", rrq.addr, n));
    end
    if (fill_active) begin
      check(fill_cur.mshr != rrq.mshr, "MSHR issued while its fill is offered");
    end
    check(active[n] && addr_known(n, rrq.addr), $sformatf("read of unknown line %h", rrq.addr));
    outstanding[n]++;
    check(outstanding[n] <= int'(cfg[n].mshr_quota), $sformatf(
          "stream %0d holds %0d reads over quota %0d", n, outstanding[n], cfg[n].mshr_quota));
    r.mshr   = rrq.mshr;
    r.stream = n;
    r.addr   = rrq.addr;
    r.due    = cycle + $urandom_range(fill_lat_max, fill_lat_min);
    r.error  = ($urandom_range(99) < err_pct);
    r.tag    = tag_of(n, rrq.addr);
    reads.push_back(r);
  endfunction

  // EXECUTE MODEL
  typedef struct {
    line_tag_t tag;
    logic [EX_TAG_W-1:0] id;
    longint    take_cycle;
  } ex_exp_t;

  ex_exp_t   ex_exp               [EX_LANES][$];
  line_tag_t lane_todo            [EX_LANES][$];
  block_c    exec_blk;
  int        exec_left = 0;
  int        exec_done_blocks = 0;
  int        ex_checked = 0;
  int        ex_valid_pct = 85;

  function automatic bit block_ready(input int n);
    block_c b;
    if (blocks[n].size() == 0) begin
      return 1'b0;
    end
    b = blocks[n][0];
    return b.walk_done && (fill_busy[n][b.seq%LOOKAHEAD] == 1'b0);
  endfunction

  function automatic void start_exec();
    int order[$];
    stream_order(order);
    foreach (order[o]) begin
      int n;
      n = order[o];
      if (active[n] && block_ready(n)) begin
        exec_blk  = blocks[n][0];
        exec_left = exec_blk.lines.size();
        foreach (exec_blk.lines[i]) begin
          lane_todo[int'(exec_blk.lines[i].row)%EX_LANES].push_back(exec_blk.lines[i]);
        end
        return;
      end
    end
  endfunction

  function automatic void retire_exec();
    int n;
    n = exec_blk.stream;
    void'(blocks[n].pop_front());
    retired[n]++;
    exec_done_blocks++;
    exec_blk = null;
  endfunction

  // CONFIGURATION
  function automatic void set_stream(input int n, input logic [7:0] mask, input fmt_e fmt,
                                     input logic [17:0] scale, input int quota, input int reserve,
                                     input class_e cls, input int rows, input int cols,
                                     input int total);
    cfg[n] = '0;
    frame[n] = '0;
    cfg[n].enable = (mask != '0);
    cfg[n].way_mask = mask;
    cfg[n].scale_x = scale;
    cfg[n].scale_y = scale;
    cfg[n].mshr_quota = MSHR_CNT_W'(quota);
    cfg[n].mshr_reserve = MSHR_CNT_W'(reserve);
    reserve_held[n] = (mask != '0) ? MSHR_CNT_W'(reserve) : '0;
    cfg[n].cls = cls;
    frame[n].src.format = fmt;
    active[n] = (mask != '0);
    ways_k[n] = $countones(mask);
    max_rows[n] = rows;
    max_cols[n] = cols;
    blocks_total[n] = total;
  endfunction

  // Q2.16 scales and the F they give, from the table of the specification
  localparam logic [17:0] SCALE_1_00 = 18'h10000;
  localparam logic [17:0] SCALE_1_08 = 18'h1147B;
  localparam logic [17:0] SCALE_1_52 = 18'h18520;
  localparam logic [17:0] SCALE_2_00 = 18'h20000;

  function automatic int model_f(input fmt_e fmt, input logic [17:0] sc);
    real s;
    real rows;
    real bytes;
    int  n;
    s = real'(sc) / 65536.0;
    rows = 24.0 * s + 6.0;
    bytes = (130.0 * s + 16.0) * ((fmt == FMT_P010) ? 2.0 : 1.0);
    n = 1;
    while (rows > 32.0 * n) begin
      n++;
    end
    return (bytes <= 320.0) ? n : n + 1;
  endfunction

  function automatic void finish_config();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      foot_f[n] = model_f(frame[n].src.format, cfg[n].scale_x);
      frame[n].footprint = FP_W'(foot_f[n]);
      limit_l[n] = (ways_k[n] > foot_f[n]) ? ways_k[n] - foot_f[n] : 0;
      src_of[n] = n / 2;
      buf_of[n] = n % 4;
      cursor_row[n] = 8 * n;
      cursor_col[n] = 0;
    end
  endfunction

  // A miss is excused for a line whose last fill was an error, and for a line
  // that had an error fill after the executing block's own lookup: that fill
  // emptied the line and dropped the block's pin, so a later good fill for
  // another block does not keep the line for this one.
  function automatic bit miss_excused(input line_tag_t t);
    int n;
    int lk;
    n  = exec_blk.stream;
    lk = line_key(t);
    if (poisoned[n].exists(lk)) begin
      return 1'b1;
    end
    return error_at[n].exists(
        lk
    ) && exec_blk.done_at.exists(
        lk
    ) && (error_at[n][lk] + 4 >= exec_blk.done_at[lk]);
  endfunction

  // CYCLE LOOP
  bit traffic_on = 1'b0;
  bit done_flag = 1'b0;

  function automatic bit all_done();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (active[n] && (retired[n] < blocks_total[n])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  bit trace = 1'b0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_dut.alloc) begin
        $display("%0d alloc mshr %0d bank %0d set %0d way %0d stream %0d tag %h seq %0d", cycle,
                 u_dut.free_idx, u_dut.pf_d2_bank, u_dut.pf_d2_set, u_dut.pf_way,
                 u_dut.pf_d2_stream, u_dut.pf_d2_tag, u_dut.pf_d2_seq);
      end
      if (fill_valid) begin
        $display("%0d offer mshr %0d ready %0d", cycle, fill.mshr, fill_ready);
      end
      if (u_dut.fill_write) begin
        $display("%0d fill mshr %0d bank %0d set %0d way %0d error %0d", cycle, u_dut.fill_q.mshr,
                 u_dut.fill_bank, u_dut.fill_set, u_dut.fill_way, u_dut.fill_q.error);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && traffic_on) begin
      // answers first, so the pin model taken_lines the decision in flight
      if (pf_rsp_valid) begin
        check(pf_exp.size() != 0, "prefetch answer without a lookup");
        if (pf_exp.size() != 0) begin
          handle_pf_rsp();
        end
      end

      // prefetch port
      if (pf_valid && pf_ready) begin
        pf_exp_t e;
        e.blk = pf_blk;
        e.idx = pf_idx;
        e.oldest = pf.oldest;
        e.take_cycle = cycle;
        pf_exp.push_back(e);
        pf_blk.in_flight++;
        pf_valid <= 1'b0;
      end
      if (!(pf_valid && !pf_ready)) begin
        block_c b;
        int idx;
        if (($urandom_range(99) >= pf_gap) && pick_lookup(b, idx)) begin
          pf_blk <= b;
          pf_idx <= idx;
          offer_lookup(b.stream, b.lines[idx], b.seq, oldest_walk(b.stream) == b.seq);
        end else begin
          pf_valid <= 1'b0;
        end
      end

      // read requests and fills
      if (rrq_valid && rrq_ready) begin
        handle_rrq();
      end
      rrq_ready <= ($urandom_range(99) < rrq_ready_pct);
      // the cache writes a fill some cycles after taking it; the pin model
      // follows the write
      if (u_dut.fill_write) begin
        check(fill_wait.exists(int'(u_dut.fill_q.mshr)), "fill written that was never offered");
        if (fill_wait.exists(int'(u_dut.fill_q.mshr))) begin
          fill_taken(fill_wait[int'(u_dut.fill_q.mshr)]);
          fill_wait.delete(int'(u_dut.fill_q.mshr));
        end
      end
      if (fill_valid && fill_ready) begin
        outstanding[fill_cur.stream]--;
        fill_wait[int'(fill_cur.mshr)] = fill_cur;
        fills_done++;
        fill_active = 1'b0;
      end
      if (!fill_active) begin
        int due[$];
        due.delete();
        foreach (reads[i]) begin
          if (reads[i].due <= cycle) begin
            due.push_back(i);
          end
        end
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom_range(due.size()-1)];
          fill_cur = reads[pick];
          reads.delete(pick);
          fill_active = 1'b1;
        end
      end
      fill_valid <= fill_active;
      fill.mshr  <= fill_cur.mshr;
      fill.error <= fill_cur.error;
      fill.data  <= mem_line(fill_cur.addr);

      // execute lanes
      for (int i = 0; i < EX_LANES; i++) begin
        if (ex_rsp_valid[i]) begin
          ex_exp_t x;
          check(ex_exp[i].size() != 0, $sformatf("lane %0d answer without a lookup", i));
          if (ex_exp[i].size() != 0) begin
            x = ex_exp[i].pop_front();
            check(cycle == x.take_cycle + EX_LAT, $sformatf(
                  "lane %0d answer after %0d cycles", i, cycle - x.take_cycle));
            check(ex_rsp[i].id == x.id, $sformatf("lane %0d answer id", i));
            if (miss_excused(x.tag) && ex_rsp[i].miss) begin
              poison_misses++;
            end else begin
              check(!ex_rsp[i].miss, $sformatf("lane %0d missed line %h", i, line_addr(x.tag)));
              check(ex_rsp[i].data == mem_line(line_addr(x.tag)), $sformatf(
                    "lane %0d data of line %h", i, line_addr(x.tag)));
            end
            ex_checked++;
            exec_left--;
          end
        end
        if (ex_valid[i] && ex_ready[i]) begin
          ex_exp_t x;
          x.tag = ex_req[i].tag;
          x.id = ex_req[i].id;
          x.take_cycle = cycle;
          ex_exp[i].push_back(x);
          void'(lane_todo[i].pop_front());
        end
        if (lane_todo[i].size() != 0 && ($urandom_range(
                99
            ) < ex_valid_pct || (ex_valid[i] && !ex_ready[i]))) begin
          ex_valid[i] <= 1'b1;
          ex_req[i].stream <= STREAM_W'(exec_blk.stream);
          ex_req[i].tag <= lane_todo[i][0];
          if (!ex_valid[i] || ex_ready[i]) begin
            ex_req[i].id <= EX_TAG_W'($urandom);
          end
        end else begin
          ex_valid[i] <= 1'b0;
        end
      end
      if (exec_blk != null && exec_left == 0) begin
        retire_exec();
      end
      if (exec_blk == null) begin
        start_exec();
      end

      for (int n = 0; n < NUM_STREAMS; n++) begin
        check(!ex_miss[n] || had_error[n], $sformatf("execute miss of stream %0d", n));
        retired_seq[n] <= SEQ_W'(retired[n]);
        retired_hist[n][int'((cycle+1)%16)] = retired[n];
        while (active[n] && (blocks[n].size() < LOOKAHEAD) && (next_seq[n] < blocks_total[n])) begin
          new_block(n);
        end
      end
      if (all_done()) begin
        done_flag = 1'b1;
      end
    end
  end

  // A lookup that is offered is held unchanged until taken.
  a_pf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_valid && !pf_ready |=> pf_valid && $stable(
      pf
  ));

  // TEST SEQUENCES
  task automatic reset_models();
    pf_exp.delete();
    taken_tags.delete();
    reads.delete();
    fill_wait.delete();
    fill_active = 1'b0;
    exec_blk = null;
    exec_left = 0;
    for (int n = 0; n < NUM_STREAMS; n++) begin
      poisoned[n].delete();
      error_at[n].delete();
      had_error[n] = 1'b0;
      for (int k = 0; k < 16; k++) begin
        retired_hist[n][k] = 0;
      end
      blocks[n].delete();
      pinned[n].delete();
      next_seq[n] = 0;
      retired[n] = 0;
      outstanding[n] = 0;
      retired_seq[n] = '0;
      invalidate[n] = 1'b0;
    end
    for (int i = 0; i < EX_LANES; i++) begin
      ex_exp[i].delete();
      lane_todo[i].delete();
      ex_valid[i] = 1'b0;
      ex_req[i]   = '0;
    end
    pf_valid = 1'b0;
    pf = '0;
    fill_valid = 1'b0;
    fill = '0;
    rrq_ready = 1'b0;
  endtask

  task automatic run_traffic();
    traffic_on = 1'b1;
    done_flag  = 1'b0;
    wait (done_flag);
    traffic_on = 1'b0;
    @(posedge clk);
    pf_valid <= 1'b0;
    for (int i = 0; i < EX_LANES; i++) begin
      ex_valid[i] <= 1'b0;
    end
    repeat (20) @(posedge clk);
    for (int n = 0; n < NUM_STREAMS; n++) begin
      check(!mshr_busy[n], $sformatf("stream %0d holds an MSHR at the end", n));
      check(fill_busy[n] == '0, $sformatf("stream %0d has fills busy at the end", n));
      check(outstanding[n] == 0, $sformatf(
            "stream %0d has %0d reads never filled", n, outstanding[n]));
    end
    check(reads.size() == 0 && !fill_active, "reads left in the fill model");
    $display(
        "%s: %0d blocks, %0d lookups done, %0d way retries, %0d MSHR retries, %0d fills, %0d line reads, %0d misses after error fills",
        test_name, exec_done_blocks, rsp_done, rsp_way, rsp_mshr, fills_done, ex_checked,
        poison_misses);
    $display("%s: %0d takeovers, %0d blocks walked a lost line again", test_name, takeovers,
             takeover_losers);
  endtask

  // Frame begin of one stream: the new bank and the invalidation in one cycle.
  task automatic new_frame(input int n, input logic [7:0] mask, input int row);
    @(posedge clk);
    cfg[n].way_mask <= mask;
    invalidate[n]   <= 1'b1;
    @(posedge clk);
    invalidate[n] <= 1'b0;
    ways_k[n] = $countones(mask);
    limit_l[n] = (ways_k[n] > foot_f[n]) ? ways_k[n] - foot_f[n] : 0;
    cursor_row[n] = row;
    cursor_col[n] = 0;
    blocks_total[n] = next_seq[n] + 12;
    repeat (3) @(posedge clk);
  endtask

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    check(!pf_ready && !fill_ready && !ex_ready[0] && !ex_ready[1] && !ex_ready[2] && !ex_ready[3],
          "a port is ready in reset");
    reset_models();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Luma lines of rows 0, 32, 64, 96 and 128 at column 0 of source 0, buffer 0,
  // which the set index of the specification puts in one set; the first count
  // of them are checked to share it.
  typedef line_tag_t set_lines_t[5];

  function automatic set_lines_t same_set_lines(input int count, input string what);
    set_lines_t lines;
    bit same;
    same = 1'b1;
    foreach (lines[i]) begin
      lines[i] = '0;
      lines[i].row = SRC_Y_W'(32 * i);
    end
    for (int i = 1; i < count; i++) begin
      same &= (set_key(lines[i]) == set_key(lines[0]));
    end
    check(same, what);
    return lines;
  endfunction

  // Fills of stream 0 done five cycles after the last step of a case.
  task automatic fills_complete(input string what);
    repeat (5) @(posedge clk);
    check(fill_busy[0] == 16'h0000, what);
  endtask

  // Review case: blocks N+1 and N+2 hit A and B of one set while N waits,
  // then N misses C in that set and takes over the way of the youngest holder.
  // Two ways, F = 1.
  task automatic directed_review();
    set_lines_t lines;
    line_tag_t  a;
    line_tag_t  b;
    line_tag_t  c;
    lines = same_set_lines(3, "review lines share one set");
    a = lines[0];
    b = lines[1];
    c = lines[2];
    @(posedge clk);
    // blocks 0 and 1 bring A and B in, then retire
    review_lookup(a, 0, 1'b1, PF_DONE);
    review_lookup(b, 1, 1'b1, PF_DONE);
    review_fill();
    review_fill();
    retired_seq[0] <= SEQ_W'(2);
    repeat (3) @(posedge clk);
    // younger blocks may pin every way: block 3 pins A, block 4 pins B
    review_lookup(a, 3, 1'b0, PF_DONE);
    review_lookup(b, 4, 1'b0, PF_DONE);
    // block 2 takes over B, whose holder is the youngest, and block 4 loses it
    review_lookup(c, 2, 1'b1, PF_DONE, 16'h0010);
    review_fill();
    // with block 2 still walking, block 4 cannot take any way of the set
    review_lookup(b, 4, 1'b0, PF_RETRY_WAY);
    fills_complete("fills of the review case complete");
  endtask

  // Takeover cases of one two-way set (F = 1). Line A is held by blocks 0, 1
  // and 5; after block 0 retires, block 1 still holds it, so the oldest walk
  // may not take it although its oldest and youngest holders are outside it.
  task automatic directed_takeover();
    set_lines_t lines;
    line_tag_t a;
    line_tag_t b;
    line_tag_t c;
    line_tag_t d;
    line_tag_t e;
    int        pulses;
    lines = same_set_lines(5, "takeover lines share one set");
    a = lines[0];
    b = lines[1];
    c = lines[2];
    d = lines[3];
    e = lines[4];
    @(posedge clk);
    review_lookup(a, 0, 1'b1, PF_DONE);
    review_lookup(a, 1, 1'b0, PF_DONE);
    review_lookup(a, 5, 1'b0, PF_DONE);
    review_lookup(b, 3, 1'b0, PF_DONE);
    review_fill();
    review_fill();
    // block 0 retires, and the cache tells of a freed way
    pulses = freed_pulses[0];
    retired_seq[0] <= SEQ_W'(1);
    repeat (4) @(posedge clk);
    check(freed_pulses[0] == pulses + 1, "a retirement frees a way once");
    // block 2, the oldest walk, may take B (held by 3) but not A (held by 1)
    review_lookup(c, 2, 1'b1, PF_DONE, 16'h0008);
    // block 3 is refused B while block 2 walks, even after block 1 retires
    review_lookup(b, 3, 1'b0, PF_RETRY_WAY);
    review_fill();
    retired_seq[0] <= SEQ_W'(2);
    repeat (4) @(posedge clk);
    review_lookup(b, 3, 1'b0, PF_RETRY_WAY);
    // block 2 is now the oldest unretired block: it takes A from block 5
    review_lookup(d, 2, 1'b1, PF_DONE, 16'h0020);
    // a line still filling is left to its fill
    review_lookup(e, 2, 1'b1, PF_RETRY_WAY);
    review_fill();
    // every way of the set is held by block 2 alone
    review_lookup(e, 2, 1'b1, PF_FOOTPRINT);
    expect_hit(0, c);
    expect_hit(0, d);
    // once block 2 retires, block 3 finds a free way
    retired_seq[0] <= SEQ_W'(3);
    repeat (4) @(posedge clk);
    review_lookup(b, 3, 1'b1, PF_DONE);
    review_fill();
    expect_hit(0, b);
    fills_complete("fills of the takeover case complete");
  endtask

  // TAKEOVER EVENTS
  // Lookups sent back to back, with their answers and losers taken in order.
  typedef struct {
    pf_status_e           status;
    logic [LOOKAHEAD-1:0] lost;
  } answer_t;

  answer_t answers[$];

  always @(posedge clk) begin
    if (rst_n && (pf_rsp_valid === 1'b1)) begin
      answers.push_back('{pf_rsp.status, pf_lost_valid ? pf_lost_slots : '0});
    end
  end

  task automatic queue_lookup(input int n, input line_tag_t t, input int seq, input bit oldest);
    offer_lookup(n, t, seq, oldest);
    @(posedge clk);
    while (!pf_ready) begin
      @(posedge clk);
    end
    pf_valid <= 1'b0;
  endtask

  task automatic take_answer(output answer_t a);
    int waited;
    waited = 0;
    while ((answers.size() == 0) && (waited < 50)) begin
      @(posedge clk);
      waited++;
    end
    check(answers.size() != 0, "a lookup is answered within 50 cycles");
    a = (answers.size() != 0) ? answers.pop_front() : '{PF_RETRY_WAY, '0};
  endtask

  // Three lines placed by younger blocks and filled, then the retirement
  // given, with the answers seen so far dropped.
  task automatic place_three(input line_tag_t t0, input int seq0, input line_tag_t t1,
                             input int seq1, input line_tag_t t2, input int seq2,
                             input int retire);
    review_lookup(t0, seq0, 1'b0, PF_DONE);
    review_lookup(t1, seq1, 1'b0, PF_DONE);
    review_lookup(t2, seq2, 1'b0, PF_DONE);
    review_fill();
    review_fill();
    retired_seq[0] <= SEQ_W'(retire);
    repeat (4) @(posedge clk);
    answers.delete();
  endtask

  task automatic restart_directed();
    retired_seq[0] <= '0;
    retired_seq[1] <= '0;
    answers.delete();
    do_reset(3);
    repeat (3) @(posedge clk);
  endtask

  // Stream 0 has two ways (F = 1) and lines A to E of one set. Stream 1 has
  // two other ways and reads the same source lines.
  task automatic directed_takeover_events();
    set_lines_t lines;
    line_tag_t a;
    line_tag_t b;
    line_tag_t c;
    line_tag_t d;
    line_tag_t e;
    answer_t   first;
    answer_t   second;
    int        pulses;
    lines = same_set_lines(5, "event lines share one set");
    a = lines[0];
    b = lines[1];
    c = lines[2];
    d = lines[3];
    e = lines[4];

    // A refused lookup of the losing block is in flight when block 2 takes A
    // (way 0) from block 3: blocks 3 and 4 hold B, block 3 holds A.
    place_three(a, 3, b, 3, b, 4, 2);
    queue_lookup(0, d, 3, 1'b0);
    queue_lookup(0, c, 2, 1'b1);
    take_answer(first);
    take_answer(second);
    check(first.status == PF_RETRY_WAY && first.lost == '0, $sformatf(
          "block 3 is refused beside the takeover (%s, lost %h)", first.status.name(), first.lost));
    check(second.status == PF_DONE && second.lost == 16'h0008, $sformatf(
          "block 2 takes A from block 3 alone (%s, lost %h)", second.status.name(), second.lost));
    // block 3's lookup of A right behind the takeover misses and is refused
    queue_lookup(0, c, 2, 1'b1);
    queue_lookup(0, a, 3, 1'b0);
    take_answer(first);
    take_answer(second);
    check(first.status == PF_DONE && first.lost == '0, "block 2 merges into its own fill");
    check(second.status == PF_RETRY_WAY && second.lost == '0, $sformatf(
          "the lost line A is gone for block 3 (%s)", second.status.name()));
    review_fill();
    expect_hit(0, c);
    expect_hit(0, b);

    // Stream 1 allocates in the same set while stream 0's ways are full.
    review_lookup_of(1, a, 0, 1'b1, PF_DONE);
    review_lookup_of(1, d, 1, 1'b0, PF_DONE);
    review_fill();
    review_fill();
    expect_hit(1, a);
    expect_hit(1, d);
    review_lookup(d, 4, 1'b0, PF_RETRY_WAY);

    // A frame begin after a takeover (the way a drop, an abort or a SOF
    // reaches the cache) leaves no holder: younger blocks take both ways.
    new_frame(0, 8'b0000_0011, 0);
    review_lookup(d, 3, 1'b0, PF_DONE);
    review_lookup(e, 4, 1'b0, PF_DONE);
    review_fill();
    review_fill();
    expect_hit(0, d);
    expect_hit(0, e);
    repeat (5) @(posedge clk);
    check(fill_busy[0] == 16'h0000 && fill_busy[1] == 16'h0000, "fills of the first cases complete");

    // Same-set lookups 0 to 4 cycles behind a takeover. Block 2 takes A (way 0)
    // from block 3; block 4's lookup of A behind it must not find A, and block
    // 2's next miss must take B from blocks 3 and 4, not the way just taken.
    for (int gap = 0; gap < 5; gap++) begin
      answer_t third;
      restart_directed();
      place_three(a, 3, b, 3, b, 4, 2);
      queue_lookup(0, c, 2, 1'b1);
      repeat (gap) @(posedge clk);
      queue_lookup(0, a, 4, 1'b0);
      queue_lookup(0, e, 2, 1'b1);
      take_answer(first);
      take_answer(second);
      take_answer(third);
      $display("%s: lookups %0d cycles behind the takeover: %s %h, %s %h, %s %h", test_name, gap,
               first.status.name(), first.lost, second.status.name(), second.lost,
               third.status.name(), third.lost);
      check(first.status == PF_DONE && first.lost == 16'h0008, $sformatf(
            "gap %0d: block 2 takes A from block 3 (%s, lost %h)", gap, first.status.name(),
            first.lost));
      check(second.status == PF_RETRY_WAY && second.lost == '0, $sformatf(
            "gap %0d: block 4 does not find the taken line A (%s, lost %h)", gap,
            second.status.name(), second.lost));
      check(third.status == PF_DONE && third.lost == 16'h0018, $sformatf(
            "gap %0d: block 2's next miss takes B from blocks 3 and 4 (%s, lost %h)", gap,
            third.status.name(), third.lost));
      review_fill();
      review_fill();
      expect_hit(0, c);
      expect_hit(0, e);
      fills_complete("fills of the same-set case complete");
    end

    // A retirement races the takeover. A is held by blocks 1 and 5, B by block
    // 3. With block 1 live the oldest walk (block 2) may take only B; once
    // block 1 retires it takes A, whose oldest holder is younger. Block 1 never
    // loses its line.
    for (int offset = 0; offset < 6; offset++) begin
      restart_directed();
      place_three(a, 1, a, 5, b, 3, 1);
      fork
        queue_lookup(0, c, 2, 1'b1);
        begin
          repeat (offset) @(posedge clk);
          retired_seq[0] <= SEQ_W'(2);
        end
      join
      take_answer(first);
      $display("%s: retirement %0d cycles into the takeover: %s, lost %h", test_name, offset,
               first.status.name(), first.lost);
      check(first.status == PF_DONE && (first.lost == 16'h0008 || first.lost == 16'h0020),
            $sformatf("retirement %0d cycles into the takeover: %s, lost %h", offset,
                      first.status.name(), first.lost));
      review_fill();
      expect_hit(0, c);
      if (first.lost == 16'h0008) begin
        expect_hit(0, a);
      end else begin
        expect_hit(0, b);
      end
    end

    // An error fill races the oldest walk. Block 2 holds A, block 4's miss of
    // B is pending, so block 2 must wait for B's fill; the error empties B,
    // frees a way once, and block 2 then places C without a loser.
    for (int offset = 0; offset < 12; offset++) begin
      restart_directed();
      review_lookup(a, 2, 1'b0, PF_DONE);
      review_fill();
      retired_seq[0] <= SEQ_W'(2);
      repeat (4) @(posedge clk);
      review_lookup(b, 4, 1'b0, PF_DONE);
      review_lookup(c, 2, 1'b1, PF_RETRY_WAY);
      pulses = freed_pulses[0];
      // the answer just seen is queued in this same time step
      #1;
      answers.delete();
      fork
        review_fill(1'b1);
        begin
          repeat (offset) @(posedge clk);
          queue_lookup(0, c, 2, 1'b1);
        end
      join
      take_answer(first);
      $display("%s: lookup %0d cycles into the error fill: %s, lost %h", test_name, offset,
               first.status.name(), first.lost);
      check((first.status == PF_RETRY_WAY && first.lost == '0)
            || (first.status == PF_DONE && (first.lost == '0 || first.lost == 16'h0010)),
            $sformatf("lookup %0d cycles into the error fill: %s, lost %h", offset,
                      first.status.name(), first.lost));
      repeat (6) @(posedge clk);
      check(freed_pulses[0] == pulses + 1, "an error fill frees a way once");
      if (first.status != PF_DONE) begin
        review_lookup(c, 2, 1'b1, PF_DONE);
      end
      review_fill();
      expect_hit(0, a);
      expect_hit(0, c);
      fills_complete("fills of the error case complete");
    end
  endtask

  int freed_pulses[NUM_STREAMS];

  always @(posedge clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (rst_n && (pf_freed[n] === 1'b1)) begin
        freed_pulses[n]++;
      end
    end
  end

  task automatic review_lookup(input line_tag_t t, input int seq, input bit oldest,
                               input pf_status_e expect_status,
                               input logic [LOOKAHEAD-1:0] expect_lost = '0);
    review_lookup_of(0, t, seq, oldest, expect_status, expect_lost);
  endtask

  task automatic review_lookup_of(input int n, input line_tag_t t, input int seq, input bit oldest,
                                  input pf_status_e expect_status,
                                  input logic [LOOKAHEAD-1:0] expect_lost = '0);
    pf_status_e status;
    send_lookup(n, t, seq, oldest, status);
    check(status == expect_status, $sformatf(
          "review lookup row %0d of block %0d: status %s, expected %s",
          t.row,
          seq,
          status.name(),
          expect_status.name()
          ));
    check((pf_lost_valid ? pf_lost_slots : '0) == expect_lost, $sformatf(
          "review lookup row %0d of block %0d: blocks %h lost their line, expected %h", t.row, seq,
          pf_lost_valid ? pf_lost_slots : '0, expect_lost));
  endtask

  // Takes the next read request and answers it with the line, or with an error
  // fill and no data.
  task automatic review_fill(input bit error = 1'b0);
    rd_req_t r;
    rrq_ready <= 1'b1;
    while (!rrq_valid) begin
      @(posedge clk);
    end
    r = rrq;
    @(posedge clk);
    rrq_ready  <= 1'b0;
    fill_valid <= 1'b1;
    fill.mshr  <= r.mshr;
    fill.error <= error;
    fill.data  <= error ? '0 : mem_line(r.addr);
    @(posedge clk);
    while (!fill_ready) begin
      @(posedge clk);
    end
    fill_valid <= 1'b0;
    fill.error <= 1'b0;
  endtask


  // RESERVE MODEL
  // Directed lookups with the fills held back, so every MSHR a stream takes
  // stays held. Each miss is checked against the allocation rule of the
  // specification on the reserves the scheduler hands over.
  int      held_cnt          [NUM_STREAMS];
  int      line_cnt          [NUM_STREAMS];
  bit      hold_reads = 1'b0;
  rd_req_t held_reads        [          $];

  always @(posedge clk) begin
    if (rst_n && hold_reads && rrq_valid && rrq_ready) begin
      held_reads.push_back(rrq);
    end
  end

  function automatic bit model_may_alloc(input int n);
    int free;
    int others;
    free   = NUM_MSHRS;
    others = 0;
    for (int m = 0; m < NUM_STREAMS; m++) begin
      free -= held_cnt[m];
      if ((m != n) && (int'(reserve_held[m]) > held_cnt[m])) begin
        others += int'(reserve_held[m]) - held_cnt[m];
      end
    end
    return (held_cnt[n] < int'(cfg[n].mshr_quota)) && (free > others);
  endfunction

  typedef struct {
    bit low;   // allowed with the smaller reserve
    bit high;  // allowed with the larger reserve
  } bool_pair_t;

  // The rule with stream m's reserve at each of two values.
  function automatic bool_pair_t may_alloc_either(input int n, input int m, input int low,
                                                  input int high);
    bool_pair_t result;
    logic [MSHR_CNT_W-1:0] saved;
    saved = reserve_held[m];
    reserve_held[m] = MSHR_CNT_W'(low);
    result.low = model_may_alloc(n);
    reserve_held[m] = MSHR_CNT_W'(high);
    result.high = model_may_alloc(n);
    reserve_held[m] = saved;
    return result;
  endfunction

  // One line per set for each stream, so an oldest lookup always finds a way.
  function automatic line_tag_t fresh_line(input int n);
    line_tag_t t;
    int i;
    i = line_cnt[n];
    line_cnt[n]++;
    t = '0;
    t.buffer = BUF_IDX_W'(n);
    t.plane = PLANE_LUMA;
    t.row = SRC_Y_W'(i % 8);
    t.col = LINE_COL_W'(i / 8);
    return t;
  endfunction

  task automatic send_lookup(input int n, input line_tag_t t, input int seq, input bit oldest,
                             output pf_status_e status);
    queue_lookup(n, t, seq, oldest);
    while (!pf_rsp_valid) begin
      @(posedge clk);
    end
    status = pf_rsp.status;
  endtask

  // Misses of stream n until the first refusal or until limit lines; returns
  // the MSHRs taken.
  task automatic take_mshrs(input int n, input int limit, output int taken);
    pf_status_e status;
    bit expect_ok;
    taken = 0;
    for (int k = 0; k < limit; k++) begin
      expect_ok = model_may_alloc(n);
      send_lookup(n, fresh_line(n), 0, 1'b1, status);
      check(status == (expect_ok ? PF_DONE : PF_RETRY_MSHR), $sformatf(
            "stream %0d holding %0d MSHRs (reserves held %0d %0d %0d %0d): status %s, expected %s",
            n,
            held_cnt[n],
            reserve_held[0],
            reserve_held[1],
            reserve_held[2],
            reserve_held[3],
            status.name(),
            expect_ok ? "PF_DONE" : "PF_RETRY_MSHR"
            ));
      if (status != PF_DONE) begin
        break;
      end
      held_cnt[n]++;
      taken++;
    end
    repeat (6) @(posedge clk);
  endtask

  // Fills every held read of stream n, then waits past the cycles in which a
  // freed MSHR still counts as held.
  task automatic release_mshrs(input int n);
    rd_req_t kept[$];
    repeat (6) @(posedge clk);
    foreach (held_reads[i]) begin
      if (int'(held_reads[i].stream) != n) begin
        kept.push_back(held_reads[i]);
        continue;
      end
      fill_valid <= 1'b1;
      fill.mshr  <= held_reads[i].mshr;
      fill.error <= 1'b0;
      fill.data  <= mem_line(held_reads[i].addr);
      @(posedge clk);
      while (!fill_ready) begin
        @(posedge clk);
      end
      held_cnt[n]--;
    end
    // Fills go back to back, so FILL_VALID drops only after the last. Lowering it after each
    // would write it twice in one time step, where Verilator keeps the first write.
    fill_valid <= 1'b0;
    held_reads = kept;
    repeat (6) @(posedge clk);
    check(held_cnt[n] == 0 && !mshr_busy[n], $sformatf("stream %0d released its MSHRs", n));
  endtask

  task automatic expect_mshrs(input int n, input int limit, input int expected, input string why);
    int taken;
    take_mshrs(n, limit, taken);
    check(taken == expected, $sformatf("stream %0d took %0d MSHRs, expected %0d %s", n, taken,
                                       expected, why));
  endtask

  task automatic set_reserves(input int r0, input int r1, input int r2, input int r3);
    reserve_held[0] <= MSHR_CNT_W'(r0);
    reserve_held[1] <= MSHR_CNT_W'(r1);
    reserve_held[2] <= MSHR_CNT_W'(r2);
    reserve_held[3] <= MSHR_CNT_W'(r3);
    repeat (4) @(posedge clk);
  endtask

  // An aborted stream whose active bank still names a large reserve, while
  // the scheduler says it holds none.
  task automatic directed_reserve_abort();
    hold_reads = 1'b1;
    rrq_ready <= 1'b1;
    set_reserves(0, 0, 20, 0);
    expect_mshrs(1, 200, 100, "at its quota");
    expect_mshrs(2, 200, 28, "with the rest free");
    release_mshrs(1);
    release_mshrs(2);

    // the stream starts again and is granted 60, while stream 1 needs MSHRs
    cfg[0].enable <= 1'b1;
    set_reserves(60, 0, 20, 0);
    expect_mshrs(1, 200, 48, "next to reserves of 80");
    expect_mshrs(0, 200, 60, "with a reserve of 60");
    expect_mshrs(2, 200, 20, "with a reserve of 20");
    release_mshrs(0);
    release_mshrs(1);
    release_mshrs(2);
    hold_reads = 1'b0;
  endtask

  // Streams 0 and 1 swap reserves of 90 and 20 while both run, and stream 2,
  // which has none, must not lose the MSHRs that are left.
  task automatic directed_reserve_handover();
    hold_reads = 1'b1;
    rrq_ready <= 1'b1;
    set_reserves(90, 20, 0, 0);
    expect_mshrs(0, 30, 30, "inside its reserve");
    expect_mshrs(2, 200, 18, "next to reserves of 80");
    release_mshrs(2);

    // stream 1 has switched to its new bank, stream 0 not yet
    cfg[1].mshr_reserve <= MSHR_CNT_W'(90);
    repeat (4) @(posedge clk);
    expect_mshrs(2, 200, 18, "during the handover");
    expect_mshrs(1, 200, 20, "before its reserve grew");
    release_mshrs(1);
    release_mshrs(2);

    // stream 0 gives up 70, then the scheduler grants them to stream 1
    cfg[0].mshr_reserve <= MSHR_CNT_W'(20);
    set_reserves(20, 20, 0, 0);
    set_reserves(20, 90, 0, 0);
    expect_mshrs(2, 200, 8, "after the handover");
    expect_mshrs(1, 200, 90, "with a reserve of 90");
    expect_mshrs(0, 200, 0, "with its reserve used");
    release_mshrs(1);
    release_mshrs(2);

    // Stream 1's reserve moves between 20 and 90 every few cycles while stream
    // 2 allocates. A decision may use the reserve of either value, so an
    // allocation must be allowed by the smaller one and a refusal by the larger.
    fork
      begin
        for (int k = 0; k < 80; k++) begin
          reserve_held[1] <= MSHR_CNT_W'((k % 2 == 0) ? 90 : 20);
          repeat ($urandom_range(3, 1)) @(posedge clk);
        end
        reserve_held[1] <= MSHR_CNT_W'(90);
      end
      begin
        for (int k = 0; k < 40; k++) begin
          pf_status_e status;
          bool_pair_t allowed;
          allowed = may_alloc_either(2, 1, 20, 90);
          send_lookup(2, fresh_line(2), 0, 1'b1, status);
          check((status == PF_DONE) ? allowed.low : !allowed.high, $sformatf(
                "stream 2 holding %0d MSHRs while reserve 1 moves: status %s",
                held_cnt[2],
                status.name()
                ));
          if (status == PF_DONE) begin
            held_cnt[2]++;
          end
        end
      end
    join
    repeat (6) @(posedge clk);
    check(held_cnt[2] >= 8, $sformatf("stream 2 took %0d MSHRs while reserve 1 moved", held_cnt[2]
          ));
    release_mshrs(0);
    release_mshrs(2);
    hold_reads = 1'b0;
  endtask


  task automatic expect_lookup(input int n, input line_tag_t t, input int seq, input bit oldest,
                               input pf_status_e expect_status, input string what);
    pf_status_e status;
    send_lookup(n, t, seq, oldest, status);
    check(status == expect_status, $sformatf(
          "%s: status %s, expected %s", what, status.name(), expect_status.name()));
  endtask

  // One execute lookup on the lane of its row, checked against the memory.
  task automatic expect_hit(input int n, input line_tag_t t);
    int lane;
    lane = int'(t.row) % EX_LANES;
    ex_valid[lane] <= 1'b1;
    ex_req[lane].stream <= STREAM_W'(n);
    ex_req[lane].tag <= t;
    ex_req[lane].id <= EX_TAG_W'(lane + 1);
    @(posedge clk);
    while (!ex_ready[lane]) begin
      @(posedge clk);
    end
    ex_valid[lane] <= 1'b0;
    repeat (EX_LAT - 1) @(posedge clk);
    #1;
    check(
        ex_rsp_valid[lane] && !ex_rsp[lane].miss && (ex_rsp[lane].id == EX_TAG_W'(lane + 1))
          && (ex_rsp[lane].data == mem_line(
        line_addr(t))), $sformatf(
        "execute lookup of stream %0d row %0d hits with its data", n, t.row));
    @(posedge clk);
  endtask

  // Footprint overflow: block 0 of stream 0 places lines A and B of one set in
  // its two ways (F = 1) and then needs C of that set. With no older block
  // left to retire it can never place C, and the cache answers PF_FOOTPRINT.
  // Stream 1 runs beside it. After the drop the next frame proceeds.
  task automatic directed_footprint();
    set_lines_t lines;
    line_tag_t  a;
    line_tag_t  b;
    line_tag_t  c;
    line_tag_t  x;
    lines = same_set_lines(3, "overflow lines share one set");
    a = lines[0];
    b = lines[1];
    c = lines[2];
    x = '0;
    x.buffer = BUF_IDX_W'(1);
    x.row = 13'd5;
    @(posedge clk);
    expect_lookup(1, x, 0, 1'b1, PF_DONE, "stream 1 line X");
    review_fill();
    expect_lookup(0, a, 0, 1'b1, PF_DONE, "block 0 line A");
    review_fill();
    expect_lookup(0, b, 0, 1'b1, PF_DONE, "block 0 line B, past F");
    // a way still filling may come free through an error fill
    expect_lookup(0, c, 0, 1'b1, PF_RETRY_WAY, "block 0 line C while B fills");
    review_fill();
    expect_lookup(0, c, 0, 1'b1, PF_FOOTPRINT, "block 0 line C, every way pinned by it");
    expect_lookup(0, c, 0, 1'b1, PF_FOOTPRINT, "block 0 line C again");
    expect_lookup(0, a, 0, 1'b1, PF_DONE, "block 0 line A still hits");
    check(fill_busy[0] == '0 && !rrq_valid, "an overflow answer takes no MSHR");
    expect_hit(1, x);

    // the scheduler drops the frame, discards block 0 and begins the next frame
    retired_seq[0] <= SEQ_W'(1);
    repeat (60) @(posedge clk);
    new_frame(0, cfg[0].way_mask, 0);
    expect_lookup(0, a, 1, 1'b1, PF_DONE, "next frame, block 1 line A");
    review_fill();
    // block 2 is the oldest walk while block 1 waits to execute; block 1 will
    // retire, so the same set gives no overflow
    expect_lookup(0, b, 2, 1'b1, PF_DONE, "block 2 line B");
    review_fill();
    expect_lookup(0, c, 2, 1'b1, PF_RETRY_WAY, "block 2 line C before block 1 retires");
    retired_seq[0] <= SEQ_W'(2);
    repeat (4) @(posedge clk);
    expect_lookup(0, c, 2, 1'b1, PF_DONE, "block 2 line C after block 1 retires");
    review_fill();
    expect_hit(0, c);
    expect_lookup(1, x, 1, 1'b1, PF_DONE, "stream 1 line X after the drop");
    expect_hit(1, x);
    repeat (5) @(posedge clk);
    check(fill_busy[0] == '0 && fill_busy[1] == '0, "fills of the overflow case complete");
  endtask

  // PREFETCH RATE UNDER EXECUTION
  // The product preview load: P010 at scale 1.52, six ways (F = 3). The lanes
  // follow the window loader, one beat of four pixels per cycle on one block,
  // while the row walk of another block is offered back to back on the
  // prefetch port. Each line is read once per output row, on the lane of its
  // row, and a beat waits while a lane queue has no room for a full beat.
  localparam real RATE_SCALE = 1.52;
  localparam int RATE_LANE_DEPTH = 16;
  localparam int RATE_LANE_CAND = 8;
  localparam int RATE_BEATS = 512;

  line_tag_t rate_lines[$];  // footprint gathered by rate_beat_lines

  function automatic line_tag_t rate_tag(input plane_e plane, input int row, input int col);
    line_tag_t t;
    t = '0;
    t.plane = plane;
    t.row = SRC_Y_W'(row);
    t.col = LINE_COL_W'(col);
    return t;
  endfunction

  // Lines of beat t of the block whose source origin is (x0, y0): one luma quad
  // of row t / 32 and one chroma pair of chroma row t / 64, 4x4 taps each.
  // P010 holds 32 luma samples or 16 chroma pairs in a line.
  function automatic void rate_beat_lines(input int t, input real x0, input real y0,
                                          output line_tag_t lines[$]);
    int row;
    int quad;
    int crow;
    int ccol;
    int y_lo;
    int x_lo;
    int x_hi;
    lines.delete();
    row  = t / 32;
    quad = t % 32;
    y_lo = $floor(y0 + row * RATE_SCALE) - 1;
    x_lo = $floor(x0 + 4 * quad * RATE_SCALE) - 1;
    x_hi = $floor(x0 + (4 * quad + 3) * RATE_SCALE) + 2;
    for (int r = 0; r < 4; r++) begin
      for (int c = x_lo / 32; c <= x_hi / 32; c++) begin
        lines.push_back(rate_tag(PLANE_LUMA, y_lo + r, c));
      end
    end
    crow = t / 64;
    ccol = t % 64;
    y_lo = $floor(y0 / 2 + crow * RATE_SCALE) - 1;
    x_lo = $floor(x0 / 2 + ccol * RATE_SCALE) - 1;
    x_hi = x_lo + 3;
    for (int r = 0; r < 4; r++) begin
      for (int c = x_lo / 16; c <= x_hi / 16; c++) begin
        lines.push_back(rate_tag(PLANE_CHROMA, y_lo + r, c));
      end
    end
  endfunction

  // Footprint of a block in walk order: row by row, luma then chroma.
  function automatic void rate_footprint(input real x0, input real y0, output line_tag_t walk[$]);
    bit seen[int];
    line_tag_t all[$];
    line_tag_t lines[$];
    int count[int];
    for (int t = 0; t < RATE_BEATS; t++) begin
      rate_beat_lines(t, x0, y0, lines);
      foreach (lines[i]) begin
        if (!seen.exists(line_key(lines[i]))) begin
          seen[line_key(lines[i])] = 1'b1;
          all.push_back(lines[i]);
        end
      end
    end
    all.sort() with ({item.plane, item.row, item.col});
    walk = all;
    foreach (walk[i]) begin
      int k;
      k = set_key(walk[i]);
      count[k] = count.exists(k) ? count[k] + 1 : 1;
      check(count[k] <= foot_f[1], $sformatf("rate block puts %0d lines in set %0d", count[k], k));
    end
  endfunction

  // Lane traffic of one block.
  int rate_exec_cycles;
  int rate_exec_lookups;
  int rate_lane_busy[EX_LANES];

  task automatic rate_execute(input real x0, input real y0);
    line_tag_t queue[EX_LANES][$];
    ex_exp_t pending[EX_LANES][$];
    bit asked[int];
    int beat;
    int span;
    int lookups;
    int last_row;
    int last_crow;
    beat = 0;
    span = 0;
    lookups = 0;
    last_row = -1;
    last_crow = -1;
    for (int i = 0; i < EX_LANES; i++) begin
      rate_lane_busy[i] = 0;
    end
    while ((beat < RATE_BEATS) || (queue[0].size() + queue[1].size() + queue[2].size()
                                   + queue[3].size() + pending[0].size() + pending[1].size()
                                   + pending[2].size() + pending[3].size() != 0)) begin
      @(posedge clk);
      for (int i = 0; i < EX_LANES; i++) begin
        if (ex_rsp_valid[i]) begin
          ex_exp_t x;
          check(pending[i].size() != 0, $sformatf("lane %0d answer without a lookup", i));
          if (pending[i].size() != 0) begin
            x = pending[i].pop_front();
            check(cycle == x.take_cycle + EX_LAT, $sformatf("lane %0d answer latency", i));
            check(!ex_rsp[i].miss && (ex_rsp[i].data == mem_line(line_addr(x.tag))), $sformatf(
                  "lane %0d line row %0d col %0d plane %0d", i, x.tag.row, x.tag.col, x.tag.plane));
          end
        end
        if (ex_valid[i] && ex_ready[i]) begin
          ex_exp_t x;
          x.tag = queue[i][0];
          x.id = ex_req[i].id;
          x.take_cycle = cycle;
          pending[i].push_back(x);
          void'(queue[i].pop_front());
          rate_lane_busy[i]++;
        end
      end
      if (beat < RATE_BEATS) begin
        bit room;
        room = 1'b1;
        for (int i = 0; i < EX_LANES; i++) begin
          if (queue[i].size() > RATE_LANE_DEPTH - RATE_LANE_CAND) begin
            room = 1'b0;
          end
        end
        if (room) begin
          line_tag_t lines[$];
          // the window keeps a line for the rest of its output row
          if ((beat / 32 != last_row) || (beat / 64 != last_crow)) begin
            foreach (asked[k]) begin
              line_tag_t t;
              t = line_tag_t'(k);
              if (((t.plane == PLANE_LUMA) && (beat / 32 != last_row)) ||
                  ((t.plane == PLANE_CHROMA) && (beat / 64 != last_crow))) begin
                asked.delete(k);
              end
            end
            last_row  = beat / 32;
            last_crow = beat / 64;
          end
          rate_beat_lines(beat, x0, y0, lines);
          foreach (lines[i]) begin
            if (!asked.exists(line_key(lines[i]))) begin
              asked[line_key(lines[i])] = 1'b1;
              queue[int'(lines[i].row)%EX_LANES].push_back(lines[i]);
              lookups++;
            end
          end
          beat++;
        end
      end
      if (beat < RATE_BEATS) begin
        span++;
      end
      for (int i = 0; i < EX_LANES; i++) begin
        ex_valid[i] <= (queue[i].size() != 0);
        if (queue[i].size() != 0) begin
          ex_req[i].stream <= STREAM_W'(1);
          ex_req[i].tag <= queue[i][0];
          ex_req[i].id <= EX_TAG_W'(line_key(queue[i][0]));
        end
      end
    end
    @(posedge clk);
    for (int i = 0; i < EX_LANES; i++) begin
      ex_valid[i] <= 1'b0;
    end
    rate_exec_cycles  = span + 1;
    rate_exec_lookups = lookups;
  endtask

  // Read model of the rate test: every request is taken, the line comes back
  // 150 to 250 cycles later, and at most one fill every two cycles (two beats).
  bit    rate_on = 1'b0;
  read_t rate_reads        [$];
  int    rate_fill_gap = 0;

  always @(posedge clk) begin
    if (rst_n && rate_on) begin
      if (rrq_valid && rrq_ready) begin
        read_t r;
        r.mshr = rrq.mshr;
        r.stream = int'(rrq.stream);
        r.addr = rrq.addr;
        r.due = cycle + $urandom_range(250, 150);
        r.error = 1'b0;
        rate_reads.push_back(r);
      end
      if (fill_valid && fill_ready) begin
        fill_valid <= 1'b0;
        rate_fill_gap = 1;
      end else if (!fill_valid) begin
        if (rate_fill_gap > 0) begin
          rate_fill_gap--;
        end else begin
          int pick;
          pick = -1;
          foreach (rate_reads[i]) begin
            if ((pick < 0) && (rate_reads[i].due <= cycle)) begin
              pick = i;
            end
          end
          if (pick >= 0) begin
            fill_valid <= 1'b1;
            fill.mshr  <= rate_reads[pick].mshr;
            fill.error <= 1'b0;
            fill.data  <= mem_line(rate_reads[pick].addr);
            rate_reads.delete(pick);
          end
        end
      end
    end
  end

  // Offers a walk back to back; a line refused for want of an MSHR goes to the
  // end of the walk. Returns the cycles from the first offer to the last
  // answer, the lookups answered and those answered PF_DONE.
  task automatic rate_walk(input line_tag_t walk[$], input int seq, input bit expect_hit,
                           output int cycles, output int decided, output int done);
    line_tag_t todo[$];
    line_tag_t sent[$];
    longint first;
    todo = walk;
    decided = 0;
    done = 0;
    first = cycle + 1;
    while (todo.size() != 0 || sent.size() != 0 || pf_valid) begin
      @(posedge clk);
      if (pf_rsp_valid) begin
        line_tag_t t;
        check(sent.size() != 0, "prefetch answer without a lookup");
        t = sent.pop_front();
        check(pf_rsp.tag == t && pf_rsp.seq == SEQ_W'(seq), "prefetch answer out of order");
        decided++;
        if (pf_rsp.status == PF_DONE) begin
          done++;
        end else begin
          check(!expect_hit && (pf_rsp.status == PF_RETRY_MSHR), $sformatf(
                "walk of block %0d row %0d: status %s", seq, t.row, pf_rsp.status.name()));
          todo.push_back(t);
        end
      end
      if (pf_valid && pf_ready) begin
        sent.push_back(todo.pop_front());
      end
      if (todo.size() != 0) begin
        offer_lookup(1, todo[0], seq, 1'b1);
      end else begin
        pf_valid <= 1'b0;
      end
    end
    cycles = int'(cycle - first);
  endtask

  task automatic rate_settle();
    while (rate_reads.size() != 0 || fill_valid || mshr_busy[1]) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
  endtask

  function automatic void rate_report(input string what, input int cycles, input int decided,
                                      input int done);
    $display("%s: %s: %0d lookups answered (%0d PF_DONE) in %0d cycles, %0.3f per cycle",
             test_name, what, decided, done, cycles, real'(decided) / real'(cycles));
  endfunction

  function automatic void check_window_pace();
    check(rate_exec_cycles <= RATE_BEATS, $sformatf(
          "lanes held back the window loader: %0d beats in %0d cycles", RATE_BEATS, rate_exec_cycles
          ));
  endfunction

  task automatic directed_rate();
    line_tag_t walk_a[$];
    line_tag_t walk_b[$];
    line_tag_t walk_c[$];
    real x_step;
    int cycles;
    int decided;
    int done;
    x_step = 128.0 * RATE_SCALE;
    rate_footprint(16.0, 8.0, walk_a);
    rate_footprint(16.0 + x_step, 8.0, walk_b);
    rate_footprint(16.0 + 2.0 * x_step, 8.0, walk_c);
    rrq_ready <= 1'b1;
    rate_on = 1'b1;
    @(posedge clk);

    rate_walk(walk_a, 0, 1'b0, cycles, decided, done);
    rate_settle();
    rate_walk(walk_b, 1, 1'b0, cycles, decided, done);
    rate_report("misses, lanes idle", cycles, decided, done);
    rate_settle();
    rate_walk(walk_b, 1, 1'b1, cycles, decided, done);
    rate_report("hits, lanes idle", cycles, decided, done);

    // block 0 executes while block 1 walks again, every line a hit
    fork
      rate_execute(16.0, 8.0);
      begin
        repeat (64) @(posedge clk);
        rate_walk(walk_b, 1, 1'b1, cycles, decided, done);
      end
    join
    rate_report("hits, lanes busy", cycles, decided, done);
    // a prefetch waits at most two cycles for the lanes
    check(3 * decided >= cycles, "prefetch lookups of a walk slower than one in three cycles");
    check_window_pace();
    $display("%s: block 0: %0d beats in %0d cycles, %0d line reads, lane reads %0d %0d %0d %0d",
             test_name, RATE_BEATS, rate_exec_cycles, rate_exec_lookups, rate_lane_busy[0],
             rate_lane_busy[1], rate_lane_busy[2], rate_lane_busy[3]);

    // block 0 retires, block 1 executes while block 2 walks
    retired_seq[1] <= SEQ_W'(1);
    repeat (4) @(posedge clk);
    fork
      rate_execute(16.0 + x_step, 8.0);
      begin
        repeat (64) @(posedge clk);
        rate_walk(walk_c, 2, 1'b0, cycles, decided, done);
      end
    join
    rate_report("misses, lanes busy", cycles, decided, done);
    $display("%s: block 1: %0d beats in %0d cycles, %0d line reads", test_name, RATE_BEATS,
             rate_exec_cycles, rate_exec_lookups);
    check_window_pace();
    rate_settle();
    rate_on = 1'b0;
  endtask

  // PREFETCH SHARE OF A PREVIEW BAND
  // Sixteen blocks of one band at the product preview load, side by side,
  // while the last luma row and the last chroma row of the band are not yet
  // released. Block 0 is the oldest walk and stops at the first unreleased
  // row. Each younger block then walks its released lines, stopping at its
  // first refusal or, with skip set, going on past it. The lines placed by
  // then are the share of the band present at the release. After the release
  // each block in turn becomes the oldest walk with every block before it
  // retired, and must be able to place all its remaining lines.
  localparam int BAND_BLOCKS = 16;

  function automatic int band_order(input line_tag_t t);
    return (t.plane == PLANE_LUMA) ? 4 * int'(t.row) : 8 * int'(t.row) + 1;
  endfunction

  // Answer of the rules of Prefetch lookups before the release, when block 0
  // is the oldest walk and every line placed so far is pinned.
  // Before the release nothing retires and block 0 walks first, so every miss
  // finds a free way or none, and no walk takes over a line.
  function automatic pf_status_e band_expect(input set_pins_c pins[int], input line_tag_t t,
                                             input int seq);
    int key;
    int unpinned;
    key = set_key(t);
    unpinned = ways_k[1];
    if (pins.exists(key)) begin
      unpinned -= pins[key].youngest.size();
      if (pins[key].youngest.exists(line_key(t))) begin
        return PF_DONE;
      end
    end
    return (unpinned >= 1) ? PF_DONE : PF_RETRY_WAY;
  endfunction

  function automatic void band_pin(ref set_pins_c pins[int], input line_tag_t t, input int seq);
    int key;
    key = set_key(t);
    if (!pins.exists(key)) begin
      pins[key] = new();
    end
    if (!pins[key].youngest.exists(line_key(t)) || (pins[key].youngest[line_key(t)] < seq)) begin
      pins[key].youngest[line_key(t)] = seq;
    end
  endfunction

  // A takeover in a band: the replaced line is no longer placed for the blocks
  // that lost it, which walk it again as the oldest walk.
  function automatic void band_lost(ref bit done[BAND_BLOCKS][int]);
    int k;
    check(taken_tags.size() != 0, "takeover answer without a takeover decision");
    if (taken_tags.size() == 0) begin
      return;
    end
    k = line_key(taken_tags.pop_front());
    for (int b = 0; b < BAND_BLOCKS; b++) begin
      if (pf_lost_slots[b]) begin
        check(done[b].exists(k), $sformatf("block %0d lost a line it never placed", b));
        done[b].delete(k);
        band_losses++;
      end
    end
  endfunction

  int band_losses = 0;

  // The oldest walk is refused only while the ways it could take are filling,
  // so it offers the line again; other blocks give up at a way refusal.
  task automatic band_lookup(input line_tag_t t, input int seq, input bit oldest,
                             output pf_status_e status);
    forever begin
      send_lookup(1, t, seq, oldest, status);
      if ((status != PF_RETRY_MSHR) && !(oldest && (status == PF_RETRY_WAY))) begin
        break;
      end
      repeat (20) @(posedge clk);
    end
  endtask

  // After the release_cycle, paced by execution: the blocks are walked in order,
  // each as the oldest walk once the walk before it is done, and each block
  // executes on the lanes once its walk is done, its fills are in and the
  // block before it has retired. A refused line is offered again after the
  // rest of the walk.
  bit band_walked[BAND_BLOCKS];

  task automatic band_paced(input line_tag_t walk[BAND_BLOCKS][$],
                            ref bit done[BAND_BLOCKS][int]);
    longint release_cycle;
    longint last_done;
    longint last_retire;
    int refused_way;
    int refused_mshr;
    release_cycle = cycle;
    last_done = cycle;
    refused_way = 0;
    refused_mshr = 0;
    foreach (band_walked[b]) begin
      band_walked[b] = 1'b0;
    end
    fork
      for (int b = 0; b < BAND_BLOCKS; b++) begin
        line_tag_t todo[$];
        line_tag_t sent[$];
        for (int i = 0; i < walk[b].size(); i++) begin
          if (!done[b].exists(line_key(walk[b][i]))) begin
            todo.push_back(walk[b][i]);
          end
        end
        while (todo.size() != 0 || sent.size() != 0 || pf_valid) begin
          @(posedge clk);
          if (pf_rsp_valid) begin
            line_tag_t t;
            t = sent.pop_front();
            check(pf_rsp.tag == t && pf_rsp.seq == SEQ_W'(b), "prefetch answer out of order");
            if (pf_rsp.status == PF_DONE) begin
              last_done = cycle;
              if (pf_lost_valid) begin
                band_lost(done);
              end
            end else begin
              check(pf_rsp.status != PF_FOOTPRINT, $sformatf(
                    "oldest block %0d row %0d after the release_cycle: PF_FOOTPRINT", b, t.row));
              if (pf_rsp.status == PF_RETRY_WAY) begin
                refused_way++;
              end else begin
                refused_mshr++;
              end
              todo.push_back(t);
            end
          end
          if (pf_valid && pf_ready) begin
            sent.push_back(todo.pop_front());
          end
          if (todo.size() != 0 && !(pf_valid && !pf_ready && sent.size() > 8)) begin
            offer_lookup(1, todo[0], b, 1'b1);
          end else begin
            pf_valid <= 1'b0;
          end
        end
        band_walked[b] = 1'b1;
      end
      for (int b = 0; b < BAND_BLOCKS; b++) begin
        wait (band_walked[b]);
        repeat (2) @(posedge clk);
        while (fill_busy[1][b%LOOKAHEAD]) begin
          @(posedge clk);
        end
        rate_execute(16.0 + b * 128.0 * RATE_SCALE, 8.0);
        check(rate_exec_cycles <= RATE_BEATS, $sformatf(
              "block %0d: %0d beats in %0d cycles", b, RATE_BEATS, rate_exec_cycles));
        retired_seq[1] <= SEQ_W'(b + 1);
        last_retire = cycle;
      end
    join
    $display(
        "%s: after the release, last line placed at %0d cycles, last block retired at %0d cycles, %0d way and %0d MSHR refusals",
        test_name, last_done - release_cycle, last_retire - release_cycle, refused_way,
        refused_mshr);
  endtask

  task automatic directed_band(input bit skip, input bit paced);
    line_tag_t walk[BAND_BLOCKS][$];
    bit done[BAND_BLOCKS][int];
    int band_lines[int];
    int luma_last;
    int chroma_last;
    set_pins_c pins[int];
    int placed;
    int total;
    pf_status_e status;
    luma_last   = 0;
    chroma_last = 0;
    for (int b = 0; b < BAND_BLOCKS; b++) begin
      rate_footprint(16.0 + b * 128.0 * RATE_SCALE, 8.0, walk[b]);
      walk[b].sort() with (band_order(item));
      for (int i = 0; i < walk[b].size(); i++) begin
        band_lines[line_key(walk[b][i])] = 1;
        if (walk[b][i].plane == PLANE_LUMA && int'(walk[b][i].row) > luma_last) begin
          luma_last = int'(walk[b][i].row);
        end
        if (walk[b][i].plane == PLANE_CHROMA && int'(walk[b][i].row) > chroma_last) begin
          chroma_last = int'(walk[b][i].row);
        end
      end
    end
    rrq_ready <= 1'b1;
    rate_on = 1'b1;
    @(posedge clk);

    // walks before the release
    for (int b = 0; b < BAND_BLOCKS; b++) begin
      for (int i = 0; i < walk[b].size(); i++) begin
        line_tag_t t;
        t = walk[b][i];
        if ((t.plane == PLANE_LUMA) ? (int'(t.row) >= luma_last) : (int'(t.row) >= chroma_last)) begin
          if (skip) begin
            continue;
          end
          break;
        end
        band_lookup(t, b, b == 0, status);
        check(!pf_lost_valid, $sformatf("block %0d took over a line before the release", b));
        check(status == band_expect(pins, t, b), $sformatf(
              "block %0d row %0d before the release: status %s, expected %s",
              b,
              t.row,
              status.name(),
              band_expect(
                  pins, t, b
              ).name()
              ));
        if (status == PF_DONE) begin
          done[b][line_key(t)] = 1'b1;
          band_pin(pins, t, b);
        end else if (!skip) begin
          break;
        end
      end
    end
    placed = 0;
    foreach (band_lines[k]) begin
      for (int b = 0; b < BAND_BLOCKS; b++) begin
        if (done[b].exists(k)) begin
          placed++;
          break;
        end
      end
    end
    total = band_lines.size();
    $display("%s: %0d of %0d band lines placed before the release (%0.1f%%)", test_name, placed,
             total, 100.0 * real'(placed) / real'(total));
    check(band_losses == 0, "no line lost before the release");

    if (paced) begin
      band_paced(walk, done);
    end else begin
      // after the release, oldest walk by oldest walk
      for (int b = 0; b < BAND_BLOCKS; b++) begin
        retired_seq[1] <= SEQ_W'(b);
        repeat (4) @(posedge clk);
        for (int i = 0; i < walk[b].size(); i++) begin
          if (!done[b].exists(line_key(walk[b][i]))) begin
            band_lookup(walk[b][i], b, 1'b1, status);
            if (pf_lost_valid) begin
              band_lost(done);
            end
            check(status == PF_DONE, $sformatf(
                  "oldest block %0d row %0d after the release: status %s",
                  b,
                  walk[b][i].row,
                  status.name()
                  ));
          end
        end
      end
    end
    rate_settle();
    expect_hit(1, walk[BAND_BLOCKS-1][0]);
    rate_on = 1'b0;
  endtask

  // MAIN
  initial begin
    read_test("cache_random");
    trace = $test$plusargs("trace");
    for (int n = 0; n < NUM_STREAMS; n++) begin
      set_stream(n, '0, FMT_NV12, SCALE_1_00, 0, 0, CLASS_BULK, 4, 1, 0);
    end
    reset_models();

    case (test_kind)
      "cache_pressure": begin
        set_stream(0, 8'b0000_0011, FMT_NV12, SCALE_1_00, 128, 0, CLASS_BULK, 30, 6, 36);
      end
      "cache_quota": begin
        set_stream(0, 8'b0000_0111, FMT_NV12, SCALE_1_52, 6, 4, CLASS_PREVIEW, 24, 5, 14);
        set_stream(1, 8'b0011_1000, FMT_NV12, SCALE_1_00, 10, 4, CLASS_BULK, 24, 5, 14);
        set_stream(2, 8'b1100_0000, FMT_P010, SCALE_1_08, 12, 0, CLASS_BULK, 24, 5, 14);
        fill_lat_min = 60;
        fill_lat_max = 200;
      end
      "cache_band", "cache_band_skip", "cache_band_paced", "cache_rate": begin
        set_stream(1, 8'b0011_1111, FMT_P010, SCALE_1_52, 96, 48, CLASS_PREVIEW, 4, 1, 0);
        set_stream(2, 8'b1100_0000, FMT_P010, SCALE_1_08, 64, 0, CLASS_BULK, 4, 1, 0);
      end
      "cache_review", "cache_takeover": begin
        set_stream(0, 8'b0000_0011, FMT_NV12, SCALE_1_00, 128, 0, CLASS_BULK, 4, 1, 0);
      end
      "cache_takeover_events": begin
        set_stream(0, 8'b0000_0011, FMT_NV12, SCALE_1_00, 64, 0, CLASS_BULK, 4, 1, 0);
        set_stream(1, 8'b0000_1100, FMT_NV12, SCALE_1_00, 64, 0, CLASS_PREVIEW, 4, 1, 0);
      end
      "cache_footprint": begin
        set_stream(0, 8'b0000_0011, FMT_NV12, SCALE_1_00, 40, 0, CLASS_BULK, 4, 1, 0);
        set_stream(1, 8'b0000_1100, FMT_NV12, SCALE_1_00, 40, 0, CLASS_PREVIEW, 4, 1, 0);
      end
      "cache_reserve_abort": begin
        set_stream(0, 8'b0000_0011, FMT_NV12, SCALE_1_00, 120, 120, CLASS_BULK, 4, 1, 0);
        set_stream(1, 8'b0000_1100, FMT_NV12, SCALE_1_00, 100, 0, CLASS_PREVIEW, 4, 1, 0);
        set_stream(2, 8'b1111_0000, FMT_NV12, SCALE_1_00, 100, 20, CLASS_BULK, 4, 1, 0);
        // aborted: the enable is clear, the active bank keeps its reserve and
        // the scheduler has taken the held reserve back
        cfg[0].enable   = 1'b0;
        reserve_held[0] = '0;
      end
      "cache_reserve_handover": begin
        set_stream(0, 8'b0000_1111, FMT_NV12, SCALE_1_00, 100, 90, CLASS_PREVIEW, 4, 1, 0);
        set_stream(1, 8'b0011_0000, FMT_NV12, SCALE_1_00, 100, 20, CLASS_BULK, 4, 1, 0);
        set_stream(2, 8'b1100_0000, FMT_NV12, SCALE_1_00, 64, 0, CLASS_BULK, 4, 1, 0);
      end
      "cache_error": begin
        set_stream(0, 8'b0000_0011, FMT_NV12, SCALE_1_00, 40, 8, CLASS_PREVIEW, 28, 6, 18);
        set_stream(1, 8'b0001_1100, FMT_NV12, SCALE_1_52, 40, 8, CLASS_BULK, 56, 6, 12);
        set_stream(2, 8'b1110_0000, FMT_P010, SCALE_1_08, 40, 8, CLASS_BULK, 28, 6, 12);
        err_pct = 3;
      end
      "cache_invalidate": begin
        set_stream(0, 8'b0000_0011, FMT_NV12, SCALE_1_00, 40, 8, CLASS_PREVIEW, 28, 6, 12);
        set_stream(1, 8'b0001_1100, FMT_NV12, SCALE_1_52, 40, 8, CLASS_BULK, 56, 6, 8);
        set_stream(2, 8'b1110_0000, FMT_P010, SCALE_1_08, 40, 8, CLASS_BULK, 28, 6, 8);
      end
      "cache_wide": begin
        set_stream(0, 8'b0000_1111, FMT_P010, SCALE_2_00, 64, 8, CLASS_PREVIEW, 50, 10, 18);
        set_stream(1, 8'b1111_0000, FMT_NV12, SCALE_1_00, 64, 8, CLASS_BULK, 28, 6, 24);
      end
      // the smallest legal masks, K = F, at the largest footprints
      "cache_wide_min": begin
        set_stream(0, 8'b0000_0111, FMT_P010, SCALE_2_00, 48, 8, CLASS_PREVIEW, 50, 10, 18);
        set_stream(1, 8'b0011_1000, FMT_P010, SCALE_1_52, 40, 8, CLASS_BULK, 50, 8, 18);
        set_stream(2, 8'b0100_0000, FMT_NV12, SCALE_1_00, 20, 4, CLASS_BULK, 28, 6, 18);
        set_stream(3, 8'b1000_0000, FMT_P010, SCALE_1_08, 20, 4, CLASS_BULK, 28, 6, 18);
      end
      default: begin
        set_stream(0, 8'b0000_0011, FMT_NV12, SCALE_1_00, 40, 8, CLASS_PREVIEW, 28, 6, 24);
        set_stream(1, 8'b0001_1100, FMT_NV12, SCALE_1_52, 40, 8, CLASS_BULK, 56, 6, 18);
        set_stream(2, 8'b1110_0000, FMT_P010, SCALE_1_08, 40, 8, CLASS_BULK, 28, 6, 18);
      end
    endcase
    finish_config();
    do_reset(5);
    repeat (3) @(posedge clk);
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (active[n]) begin
        check(int'(u_dut.u_ways.footprint_r[n]) == foot_f[n], $sformatf(
              "F of stream %0d is %0d, the specification gives %0d",
              n,
              u_dut.u_ways.footprint_r[n],
              foot_f[n]
              ));
      end
    end

    case (test_kind)
      "cache_review": directed_review();
      "cache_takeover": directed_takeover();
      "cache_takeover_events": directed_takeover_events();
      "cache_rate": directed_rate();
      "cache_band": directed_band(1'b0, 1'b0);
      "cache_band_skip": directed_band(1'b1, 1'b0);
      "cache_band_paced": directed_band(1'b0, 1'b1);
      "cache_reserve_abort": directed_reserve_abort();
      "cache_footprint": directed_footprint();
      "cache_reserve_handover": directed_reserve_handover();
      "cache_reset": begin
        fork
          run_traffic();
          begin
            repeat (1200) @(posedge clk);
            check(!all_done() && (reads.size() != 0 || pf_exp.size() != 0),
                  "reset lands in mid-traffic");
            traffic_on = 1'b0;
            do_reset(3);
            traffic_on = 1'b1;
          end
        join
      end
      "cache_invalidate": begin
        run_traffic();
        // new frame of stream 0 over the same lines, with new memory contents
        mem_gen++;
        active[1] = 1'b0;
        active[2] = 1'b0;
        new_frame(0, cfg[0].way_mask, 8 * 0);
        run_traffic();
        // ways 5 to 7 move from stream 2 to stream 0, which now reads the
        // lines stream 2 read, with new memory contents again
        mem_gen++;
        cfg[2].enable = 1'b0;
        cfg[2].way_mask = '0;
        src_of[0] = src_of[2];
        buf_of[0] = buf_of[2];
        new_frame(0, 8'b1110_0011, 8 * 2);
        run_traffic();
      end
      default: run_traffic();
    endcase

    finish_test();
  end

  // WATCHDOG
  initial begin
    run_watchdog(400000);
  end

endmodule
