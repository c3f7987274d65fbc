// Lens table check of the four streams on one datapath: table rules, crop edges moved by the table, extents and footprint bound.
module kv_sched_lens
  import kv_pkg::*;
  import kv_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // check requests, each held from its start until its result is taken
    input logic                i_run   [NUM_STREAMS],
    input stream_cfg_t         i_bank  [NUM_STREAMS],
    input src_cfg_t            i_src   [NUM_STREAMS],
    input logic [SOURCE_W-1:0] i_source[NUM_STREAMS],

    // table reads, one in each slot, for the stream that owns the slot
    input  logic [LENS_SLOT_W-1:0] i_slot,
    output logic                   o_rd_valid,
    output lens_rd_t               o_rd,
    input  lens_word_t             i_rd_data,

    // results
    output logic                  o_done     [NUM_STREAMS],
    output logic                  o_ok       [NUM_STREAMS],
    output logic [LENS_EXT_W-1:0] o_ex       [NUM_STREAMS],
    output logic [LENS_EXT_W-1:0] o_ey       [NUM_STREAMS],
    output logic [      FP_W-1:0] o_footprint[NUM_STREAMS]
);

  localparam int POS_W = LENS_POS_W;
  localparam int K_W = LENS_CELL_W;
  localparam int OFF_W = 24;  // Q16.8 pixels
  localparam int SUM_W = 52;  // Q.32 sums along an edge
  localparam int RET_LAT = LENS_RD_LAT + 2;  // request and word registered in kv_sched
  localparam int DRAIN_CYCLES = 32;  // last read to the last extent written back
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // REQUESTS
  // A check starts when its i_run rises, and everything of that stream stops
  // while it is low.
  logic busy_r[NUM_STREAMS];
  logic start [NUM_STREAMS];
  logic cancel[NUM_STREAMS];

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      start[s]  = i_run[s] && !busy_r[s];
      cancel[s] = !i_run[s];
    end
  end

  // SETUP
  lens_edges_t            edges          [NUM_STREAMS];
  logic                   positions_ready[NUM_STREAMS];
  logic                   setup_done     [NUM_STREAMS];
  logic                   rules_ok       [NUM_STREAMS];
  logic [     FP_W-1:0]   footprint      [NUM_STREAMS];

  kv_sched_lens_setup u_setup (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (start),
      .i_cancel         (cancel),
      .i_bank           (i_bank),
      .i_src            (i_src),
      .i_source         (i_source),
      .i_slot           (i_slot),
      .o_edges          (edges),
      .o_positions_ready(positions_ready),
      .o_setup_done     (setup_done),
      .o_rules_ok       (rules_ok),
      .o_footprint      (footprint)
  );

  // READS
  // The vertical edges read the column pair of their cell on every row from the
  // top cell to the row below the bottom cell, and the horizontal edges read the
  // row pair of their cell on every column line strictly inside the crop. The
  // walk of each stream is kept in its own registers and stepped in its slot.
  logic                  reading_r [NUM_STREAMS];
  logic                  read_end_r[NUM_STREAMS];
  lens_pass_e            pass_r    [NUM_STREAMS];
  logic        [K_W-1:0] k_r       [NUM_STREAMS];
  logic                  half_r    [NUM_STREAMS];
  logic        [ STREAM_W-1:0] rd_stream;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t           rd_edges;
  // verilator lint_on UNUSEDSIGNAL
  lens_pass_e            rd_pass;
  logic        [K_W-1:0] rd_k;
  logic                  rd_half;
  logic                  pass_empty;
  logic        [K_W-1:0] k_last;
  logic                  issue;
  logic        [K_W-1:0] col;
  logic        [K_W-1:0] row;
  logic                  step_next_pass;

  function automatic logic [K_W-1:0] pass_first(input lens_pass_e pass, input logic [K_W-1:0] top,
                                                input logic [K_W-1:0] left);
    return ((pass == PASS_LEFT) || (pass == PASS_RIGHT)) ? top : left + 1'b1;
  endfunction

  assign rd_stream = i_slot;

  always_comb begin
    rd_edges   = edges[rd_stream];
    rd_pass    = pass_r[rd_stream];
    rd_k       = k_r[rd_stream];
    rd_half    = half_r[rd_stream];
    k_last     = ((rd_pass == PASS_LEFT) || (rd_pass == PASS_RIGHT)) ? rd_edges.b_bottom + 1'b1
        : rd_edges.a_right;
    pass_empty = ((rd_pass == PASS_TOP) || (rd_pass == PASS_BOTTOM))
        && (rd_edges.a_right == rd_edges.a_left);
    issue      = i_run[rd_stream] && reading_r[rd_stream] && !pass_empty;
    step_next_pass = pass_empty || (rd_half && (rd_k == k_last));
    case (rd_pass)
      PASS_LEFT: begin
        col = rd_edges.a_left + K_W'(rd_half);
        row = rd_k;
      end
      PASS_RIGHT: begin
        col = rd_edges.a_right + K_W'(rd_half);
        row = rd_k;
      end
      PASS_TOP: begin
        col = rd_k;
        row = rd_edges.b_top + K_W'(rd_half);
      end
      default: begin
        col = rd_k;
        row = rd_edges.b_bottom + K_W'(rd_half);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!i_rst_n) begin
        reading_r[s]  <= 1'b0;
        read_end_r[s] <= 1'b0;
        pass_r[s]     <= PASS_LEFT;
        k_r[s]        <= '0;
        half_r[s]     <= 1'b0;
      end else if (cancel[s] || start[s]) begin
        reading_r[s]  <= 1'b0;
        read_end_r[s] <= 1'b0;
        pass_r[s]     <= PASS_LEFT;
        half_r[s]     <= 1'b0;
      end else if (!reading_r[s] && !read_end_r[s] && positions_ready[s]) begin
        reading_r[s] <= 1'b1;
        k_r[s]       <= edges[s].b_top;
      end else if (reading_r[s] && (rd_stream == STREAM_W'(s))) begin
        if (step_next_pass) begin
          half_r[s] <= 1'b0;
          if (rd_pass == PASS_BOTTOM) begin
            reading_r[s]  <= 1'b0;
            read_end_r[s] <= 1'b1;
          end else begin
            pass_r[s] <= lens_pass_e'(rd_pass + 1'b1);
            k_r[s]    <= pass_first(lens_pass_e'(rd_pass + 1'b1), rd_edges.b_top, rd_edges.a_left);
          end
        end else begin
          half_r[s] <= !rd_half;
          if (rd_half) begin
            k_r[s] <= rd_k + 1'b1;
          end
        end
      end
    end
  end

  assign o_rd_valid = issue;
  always_comb begin
    o_rd        = '0;
    o_rd.source = rd_edges.source;
    o_rd.bank   = rd_edges.bank;
    o_rd.index  = LENS_INDEX_W'(row) * LENS_INDEX_W'(LENS_GRID_X) + LENS_INDEX_W'(col);
  end

  // RETURNED WORDS
  // Every item in the pipeline carries its stream, and is dropped where that
  // stream's check is cancelled. The two words of a pair return in consecutive
  // slots of one stream, so the first is the word of four cycles before.
  logic       [RET_LAT-1:0] ret_valid_r;
  logic       [     STREAM_W-1:0] ret_stream_r[RET_LAT];
  lens_pass_e               ret_pass_r  [RET_LAT];
  logic       [    K_W-1:0] ret_k_r     [RET_LAT];
  logic       [RET_LAT-1:0] ret_half_r;
  lens_word_t               word_r      [NUM_STREAMS];
  lens_word_t               word0;
  logic                     lerp_issue;
  logic        [STREAM_W-1:0] lerp_stream;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= '0;
    end else begin
      ret_valid_r[0] <= issue;
      for (int i = 1; i < RET_LAT; i++) begin
        ret_valid_r[i] <= ret_valid_r[i-1] && !cancel[ret_stream_r[i-1]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ret_stream_r[0] <= rd_stream;
    ret_pass_r[0]   <= rd_pass;
    ret_k_r[0]      <= rd_k;
    ret_half_r[0]   <= rd_half;
    for (int i = 1; i < RET_LAT; i++) begin
      ret_stream_r[i] <= ret_stream_r[i-1];
      ret_pass_r[i]   <= ret_pass_r[i-1];
      ret_k_r[i]      <= ret_k_r[i-1];
      ret_half_r[i]   <= ret_half_r[i-1];
    end
    word_r[0] <= i_rd_data;
    for (int i = 1; i < NUM_STREAMS; i++) begin
      word_r[i] <= word_r[i-1];
    end
  end

  assign word0 = word_r[NUM_STREAMS-1];
  assign lerp_issue  = ret_valid_r[RET_LAT-1] && ret_half_r[RET_LAT-1];
  assign lerp_stream = ret_stream_r[RET_LAT-1];

  // POINTS AND CORNERS
  logic                      along_valid;
  logic signed [  SUM_W-1:0] along_p;
  logic        [STREAM_W-1:0] along_stream;
  logic                      along_vertical;
  logic signed [  POS_W-1:0] along_cross;  // moved coordinate across the edge
  logic signed [  OFF_W-1:0] along_out;  // outward offset
  logic        [STREAM_W-1:0] limit_stream;
  logic                      limit_vertical;
  logic                      corner_valid;
  logic        [STREAM_W-1:0] corner_stream;
  logic signed [  POS_W-1:0] corner_x;
  logic signed [  POS_W-1:0] corner_y;
  logic signed [  OFF_W-1:0] corner_out_x;
  logic signed [  OFF_W-1:0] corner_out_y;

  kv_sched_lens_points #(
      .OFF_W(OFF_W),
      .SUM_W(SUM_W)
  ) u_points (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cancel        (cancel),
      .i_edges         (edges),
      .i_done          (o_done),
      .i_valid         (lerp_issue),
      .i_stream        (lerp_stream),
      .i_pass          (ret_pass_r[RET_LAT-1]),
      .i_k             (ret_k_r[RET_LAT-1]),
      .i_first         (word0),
      .i_second        (i_rd_data),
      .o_along_valid   (along_valid),
      .o_along_p       (along_p),
      .o_along_stream  (along_stream),
      .o_along_vertical(along_vertical),
      .o_along_cross   (along_cross),
      .o_along_out     (along_out),
      .o_limit_stream  (limit_stream),
      .o_limit_vertical(limit_vertical),
      .o_corner_valid  (corner_valid),
      .o_corner_stream (corner_stream),
      .o_corner_x      (corner_x),
      .o_corner_y      (corner_y),
      .o_corner_out_x  (corner_out_x),
      .o_corner_out_y  (corner_out_y)
  );

  // MOVED POINTS INSIDE THE SOURCE
  // Across an edge the moved coordinate is compared in Q.8 with -0.5 and
  // W - 0.5. Along it the grid line sits at k / kx - 0.5, so the test is made
  // in Q.32 grid cells, k 2^32 + off scale between 0 and W scale 2^8, which
  // needs no divide. Each test is split over registered steps so that no step
  // carries across more than half a sum. The limits of the product's stream
  // are picked a cycle ahead of the product.
  localparam int CMP_W = SUM_W / 2;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t             limit_edges;
  // verilator lint_on UNUSEDSIGNAL
  logic        [SUM_W-1:0] along_lim_r;
  logic signed [POS_W-1:0] cross_top_r;

  always_ff @(posedge i_clk) begin
    along_lim_r <= limit_vertical ? SUM_W'({limit_edges.lim_y, 8'd0})
        : SUM_W'({limit_edges.lim_x, 8'd0});
    cross_top_r <= limit_vertical ? limit_edges.top_x : limit_edges.top_y;
  end

  assign limit_edges = edges[limit_stream];

  // along-edge results, one step after the product
  logic                    ar_valid_r;
  logic        [ STREAM_W-1:0]   ar_stream_r;
  logic                    ar_vertical_r;
  logic signed [OFF_W-1:0] ar_out_r;
  logic                    ar_sign_r;
  logic                    ar_hi_lt_r;
  logic                    ar_hi_eq_r;
  logic                    ar_lo_le_r;
  logic                    ar_cross_ok_r;
  logic                    along_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else begin
      ar_valid_r <= along_valid && !cancel[along_stream];
    end
  end

  always_ff @(posedge i_clk) begin
    ar_stream_r   <= along_stream;
    ar_vertical_r <= along_vertical;
    ar_out_r      <= along_out;
    ar_sign_r     <= along_p[SUM_W-1];
    ar_hi_lt_r    <= along_p[SUM_W-1:CMP_W] < along_lim_r[SUM_W-1:CMP_W];
    ar_hi_eq_r    <= along_p[SUM_W-1:CMP_W] == along_lim_r[SUM_W-1:CMP_W];
    ar_lo_le_r    <= along_p[CMP_W-1:0] <= along_lim_r[CMP_W-1:0];
    ar_cross_ok_r <= (along_cross >= -POS_W'(128))
        && (along_cross <= cross_top_r);
  end

  assign along_ok = !ar_sign_r && (ar_hi_lt_r || (ar_hi_eq_r && ar_lo_le_r)) && ar_cross_ok_r;

  // corner results: the moved corner, then its tests
  logic                    cm_valid_r;
  logic        [ STREAM_W-1:0]   cm_stream_r;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t             test_edges;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [POS_W-1:0] cm_x_r;
  logic signed [POS_W-1:0] cm_y_r;
  logic signed [OFF_W-1:0] cm_out_x_r;
  logic signed [OFF_W-1:0] cm_out_y_r;
  logic                    ct_valid_r;
  logic        [ STREAM_W-1:0]   ct_stream_r;
  logic                    ct_ok_r;
  logic signed [OFF_W-1:0] ct_out_x_r;
  logic signed [OFF_W-1:0] ct_out_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cm_valid_r <= 1'b0;
      ct_valid_r <= 1'b0;
    end else begin
      cm_valid_r <= corner_valid && !cancel[corner_stream];
      ct_valid_r <= cm_valid_r && !cancel[cm_stream_r];
    end
  end

  assign test_edges = edges[cm_stream_r];

  always_ff @(posedge i_clk) begin
    cm_stream_r <= corner_stream;
    cm_x_r      <= corner_x;
    cm_y_r      <= corner_y;
    cm_out_x_r  <= corner_out_x;
    cm_out_y_r  <= corner_out_y;
    ct_stream_r <= cm_stream_r;
    ct_ok_r     <= (cm_x_r >= -POS_W'(128)) && (cm_x_r <= $signed(test_edges.top_x))
        && (cm_y_r >= -POS_W'(128)) && (cm_y_r <= $signed(test_edges.top_y));
    ct_out_x_r  <= cm_out_x_r;
    ct_out_y_r  <= cm_out_y_r;
  end

  // EXTENTS
  // Along-edge and corner results keep their own extents in each stream's
  // registers, joined in the stream's slot.
  logic                  points_ok_r[NUM_STREAMS];
  logic [LENS_EXT_W-1:0] ex_along_r [NUM_STREAMS];
  logic [LENS_EXT_W-1:0] ey_along_r [NUM_STREAMS];
  logic [LENS_EXT_W-1:0] ex_corner_r[NUM_STREAMS];
  logic [LENS_EXT_W-1:0] ey_corner_r[NUM_STREAMS];
  logic [LENS_EXT_W-1:0] ex_r       [NUM_STREAMS];
  logic [LENS_EXT_W-1:0] ey_r       [NUM_STREAMS];
  logic [LENS_EXT_W-1:0] along_ext;
  logic [LENS_EXT_W-1:0] corner_ex;
  logic [LENS_EXT_W-1:0] corner_ey;
  logic [        STREAM_W-1:0] join_stream;

  function automatic logic [LENS_EXT_W-1:0] ext_max(input logic [LENS_EXT_W-1:0] old,
                                                    input logic signed [OFF_W-1:0] value);
    if (value > 0 && LENS_EXT_W'(value) > old) begin
      return LENS_EXT_W'(value);
    end
    return old;
  endfunction

  always_comb begin
    along_ext = ext_max(ar_vertical_r ? ex_along_r[ar_stream_r] : ey_along_r[ar_stream_r],
                        ar_out_r);
    corner_ex = ext_max(ex_corner_r[ct_stream_r], ct_out_x_r);
    corner_ey = ext_max(ey_corner_r[ct_stream_r], ct_out_y_r);
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (start[s]) begin
        points_ok_r[s] <= 1'b1;
        ex_along_r[s]  <= '0;
        ey_along_r[s]  <= '0;
        ex_corner_r[s] <= '0;
        ey_corner_r[s] <= '0;
      end else begin
        points_ok_r[s] <= points_ok_r[s]
            && !(ar_valid_r && (ar_stream_r == STREAM_W'(s)) && !along_ok)
            && !(ct_valid_r && (ct_stream_r == STREAM_W'(s)) && !ct_ok_r);
        if (ar_valid_r && (ar_stream_r == STREAM_W'(s)) && ar_vertical_r) begin
          ex_along_r[s] <= along_ext;
        end
        if (ar_valid_r && (ar_stream_r == STREAM_W'(s)) && !ar_vertical_r) begin
          ey_along_r[s] <= along_ext;
        end
        if (ct_valid_r && (ct_stream_r == STREAM_W'(s))) begin
          ex_corner_r[s] <= corner_ex;
          ey_corner_r[s] <= corner_ey;
        end
      end
    end
  end

  assign join_stream = i_slot;

  always_ff @(posedge i_clk) begin
    ex_r[join_stream] <= (ex_along_r[join_stream] > ex_corner_r[join_stream])
        ? ex_along_r[join_stream] : ex_corner_r[join_stream];
    ey_r[join_stream] <= (ey_along_r[join_stream] > ey_corner_r[join_stream])
        ? ey_along_r[join_stream] : ey_corner_r[join_stream];
  end

  // DONE
  // A check is done a fixed time after its last read and its last setup
  // product, longer than any of its items takes to reach the extents and be
  // joined.
  logic [DRAIN_W-1:0] drain_r[NUM_STREAMS];
  logic               done_r [NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!i_rst_n || cancel[s]) begin
        busy_r[s]  <= 1'b0;
        done_r[s]  <= 1'b0;
        drain_r[s] <= '0;
      end else if (start[s]) begin
        busy_r[s]  <= 1'b1;
        done_r[s]  <= 1'b0;
        drain_r[s] <= '0;
      end else if (read_end_r[s] && setup_done[s] && !done_r[s]) begin
        drain_r[s] <= drain_r[s] + 1'b1;
        if (drain_r[s] == DRAIN_W'(DRAIN_CYCLES - 1)) begin
          done_r[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_done[s]      = done_r[s];
      o_ok[s]        = rules_ok[s] && points_ok_r[s];
      o_ex[s]        = ex_r[s];
      o_ey[s]        = ey_r[s];
      o_footprint[s] = footprint[s];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_index_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_valid |-> o_rd.index < LENS_INDEX_W'(LENS_WORDS))
  else $error("table read past the last grid point");

  a_one_lerp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lerp_issue |-> !$past(lerp_issue, NUM_STREAMS)
                   || ($past(lerp_stream, NUM_STREAMS) != lerp_stream))
  else $error("two pairs of one stream in consecutive slots");

  // Shared units see one stream at a time, each in a phase of its own slot.
  a_word_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lerp_issue |-> $past(ret_valid_r[RET_LAT-1] && !ret_half_r[RET_LAT-1], NUM_STREAMS)
                   && ($past(lerp_stream, NUM_STREAMS) == lerp_stream))
  else $error("second word of a pair without its first");

  a_return_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ret_valid_r[RET_LAT-1] |-> ret_stream_r[RET_LAT-1] == i_slot)
  else $error("table word returned outside its stream's slot");

  // Nothing of a stream is in flight here once its check is done.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check
    logic in_flight;

    always_comb begin
      in_flight = 1'b0;
      for (int i = 0; i < RET_LAT; i++) begin
        in_flight = in_flight || (ret_valid_r[i] && (ret_stream_r[i] == STREAM_W'(s)));
      end
      in_flight = in_flight || (ar_valid_r && (ar_stream_r == STREAM_W'(s)))
          || (cm_valid_r && (cm_stream_r == STREAM_W'(s))) || (ct_valid_r && (ct_stream_r == STREAM_W'(s)));
    end

    a_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     done_r[s] |-> !in_flight)
    else $error("stream %0d check done with work in flight", s);
  end
`endif

endmodule
