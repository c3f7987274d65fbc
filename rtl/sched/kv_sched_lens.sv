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
  localparam int GRID_W = LENS_GRID_W;
  localparam int K_W = LENS_CELL_W;
  localparam int WT_W = LENS_WT_W;
  localparam int DIFF_W = LENS_OFF_W + 1;
  localparam int LERP_W = DIFF_W + WT_W;
  localparam int H_W = 28;  // Q.16 pixels after the first lerp, a blend of two words
  localparam int HD_W = H_W + 1;
  localparam int CORNER_W = HD_W + WT_W;
  localparam int OFF_W = 24;  // Q16.8 pixels
  localparam int ALONG_W = OFF_W + LENS_SCALE_W + 1;
  localparam int AOFF_W = 20;  // an offset along an edge is within +/-2^18 in Q.8
  localparam int SUM_W = 52;  // Q.32 sums along an edge
  localparam int RET_LAT = LENS_RD_LAT + 2;  // request and word registered in kv_sched
  localparam int DEFER = NUM_STREAMS;  // a second corner waits for its stream's next slot
  localparam int DRAIN_CYCLES = 32;  // last read to the last extent written back
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [1:0] {
    PASS_LEFT   = 2'd0,
    PASS_RIGHT  = 2'd1,
    PASS_TOP    = 2'd2,
    PASS_BOTTOM = 2'd3
  } pass_e;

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
  pass_e                 pass_r    [NUM_STREAMS];
  logic        [K_W-1:0] k_r       [NUM_STREAMS];
  logic                  half_r    [NUM_STREAMS];
  logic        [ STREAM_W-1:0] rd_stream;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t           rd_edges;
  // verilator lint_on UNUSEDSIGNAL
  pass_e                 rd_pass;
  logic        [K_W-1:0] rd_k;
  logic                  rd_half;
  logic                  pass_empty;
  logic        [K_W-1:0] k_last;
  logic                  issue;
  logic        [K_W-1:0] col;
  logic        [K_W-1:0] row;
  logic                  step_next_pass;

  function automatic logic [K_W-1:0] pass_first(input pass_e pass, input logic [K_W-1:0] top,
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
            pass_r[s] <= pass_e'(rd_pass + 1'b1);
            k_r[s]    <= pass_first(pass_e'(rd_pass + 1'b1), rd_edges.b_top, rd_edges.a_left);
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
  pass_e                    ret_pass_r  [RET_LAT];
  logic       [    K_W-1:0] ret_k_r     [RET_LAT];
  logic       [RET_LAT-1:0] ret_half_r;
  lens_word_t               word_r      [NUM_STREAMS];
  lens_word_t               word0;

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

  // FIRST LERP
  // Vertical edges interpolate across with u, horizontal edges down with v.
  logic                     lerp_issue;
  logic        [    STREAM_W-1:0] lerp_stream;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t              lerp_edges;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [  WT_W-1:0] lerp_weight;
  logic signed [DIFF_W-1:0] diff_x;
  logic signed [DIFF_W-1:0] diff_y;
  logic                     lerp_valid;
  logic signed [LERP_W-1:0] lerp_x;
  logic signed [LERP_W-1:0] lerp_y;
  logic                     lerp_y_valid;

  always_comb begin
    lerp_issue  = ret_valid_r[RET_LAT-1] && ret_half_r[RET_LAT-1];
    lerp_stream = ret_stream_r[RET_LAT-1];
    lerp_edges  = edges[lerp_stream];
    case (ret_pass_r[RET_LAT-1])
      PASS_LEFT:  lerp_weight = lerp_edges.u_left;
      PASS_RIGHT: lerp_weight = lerp_edges.u_right;
      PASS_TOP:   lerp_weight = lerp_edges.v_top;
      default:    lerp_weight = lerp_edges.v_bottom;
    endcase
    diff_x = DIFF_W'(i_rd_data.dx) - DIFF_W'(word0.dx);
    diff_y = DIFF_W'(i_rd_data.dy) - DIFF_W'(word0.dy);
  end

  kv_mul #(
      .A_W(DIFF_W),
      .B_W(WT_W)
  ) u_lerp_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lerp_issue),
      .i_a    (diff_x),
      .i_b    (lerp_weight),
      .o_valid(lerp_valid),
      .o_p    (lerp_x)
  );

  kv_mul #(
      .A_W(DIFF_W),
      .B_W(WT_W)
  ) u_lerp_y (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lerp_issue),
      .i_a    (diff_y),
      .i_b    (lerp_weight),
      .o_valid(lerp_y_valid),
      .o_p    (lerp_y)
  );

  logic       [   STREAM_W-1:0] lp_stream_r[MUL_LAT];
  pass_e                  lp_pass_r  [MUL_LAT];
  logic       [  K_W-1:0] lp_k_r     [MUL_LAT];
  lens_word_t             lp_word_r  [MUL_LAT];

  always_ff @(posedge i_clk) begin
    lp_stream_r[0] <= lerp_stream;
    lp_pass_r[0]   <= ret_pass_r[RET_LAT-1];
    lp_k_r[0]      <= ret_k_r[RET_LAT-1];
    lp_word_r[0]   <= word0;
    for (int i = 1; i < MUL_LAT; i++) begin
      lp_stream_r[i] <= lp_stream_r[i-1];
      lp_pass_r[i]   <= lp_pass_r[i-1];
      lp_k_r[i]      <= lp_k_r[i-1];
      lp_word_r[i]   <= lp_word_r[i-1];
    end
  end

  // h = (P0 2^16 + w (P1 - P0)) >>> 5, Q.16 pixels. The offset on a grid line,
  // (h + 128) >>> 8, is formed from the same sum in parallel.
  logic signed [  H_W+7:0] blend_x;
  logic signed [  H_W+7:0] blend_y;
  logic signed [  H_W-1:0] h_x;
  logic signed [  H_W-1:0] h_y;
  logic signed [OFF_W-1:0] h_line_x;
  logic signed [OFF_W-1:0] h_line_y;
  pass_e                   h_pass;
  logic        [  K_W-1:0] h_k;
  logic        [   STREAM_W-1:0] h_stream;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t             h_edges;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    blend_x  = ((H_W + 8)'(lp_word_r[MUL_LAT-1].dx) <<< 16) + (H_W + 8)'(lerp_x);
    blend_y  = ((H_W + 8)'(lp_word_r[MUL_LAT-1].dy) <<< 16) + (H_W + 8)'(lerp_y);
    h_x      = H_W'(blend_x >>> 5);
    h_y      = H_W'(blend_y >>> 5);
    h_line_x = OFF_W'((blend_x + (H_W + 8)'(4096)) >>> 13);
    h_line_y = OFF_W'((blend_y + (H_W + 8)'(4096)) >>> 13);
    h_pass   = lp_pass_r[MUL_LAT-1];
    h_k      = lp_k_r[MUL_LAT-1];
    h_stream = lp_stream_r[MUL_LAT-1];
    h_edges  = edges[h_stream];
  end

  // POINTS
  // The last two points of each stream stay in its own registers, where the
  // corners of its vertical edges find them.
  logic                    point_valid_r;
  logic        [   STREAM_W-1:0] point_stream_r;
  pass_e                   point_pass_r;
  logic        [  K_W-1:0] point_k_r;
  logic signed [  H_W-1:0] h_x_r    [NUM_STREAMS];
  logic signed [  H_W-1:0] h_y_r    [NUM_STREAMS];
  logic signed [  H_W-1:0] hprev_x_r[NUM_STREAMS];
  logic signed [  H_W-1:0] hprev_y_r[NUM_STREAMS];
  logic signed [OFF_W-1:0] line_dx;
  logic signed [OFF_W-1:0] line_dy;
  logic                    point_vertical_r;
  logic                    point_inward_r;  // left and top edges move outward by -d
  logic signed [POS_W-1:0] point_edge_r;  // the edge's own coordinate

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      point_valid_r <= 1'b0;
    end else begin
      point_valid_r <= lerp_valid && !cancel[h_stream];
    end
  end

  always_ff @(posedge i_clk) begin
    if (lerp_valid) begin
      point_stream_r      <= h_stream;
      point_pass_r        <= h_pass;
      point_k_r           <= h_k;
      h_x_r[h_stream]     <= h_x;
      h_y_r[h_stream]     <= h_y;
      hprev_x_r[h_stream] <= h_x_r[h_stream];
      hprev_y_r[h_stream] <= h_y_r[h_stream];
      line_dx             <= h_line_x;
      line_dy             <= h_line_y;
      point_vertical_r    <= (h_pass == PASS_LEFT) || (h_pass == PASS_RIGHT);
      point_inward_r      <= (h_pass == PASS_LEFT) || (h_pass == PASS_TOP);
      case (h_pass)
        PASS_LEFT:   point_edge_r <= h_edges.x_left;
        PASS_RIGHT:  point_edge_r <= h_edges.x_right;
        PASS_TOP:    point_edge_r <= h_edges.y_top;
        default:     point_edge_r <= h_edges.y_bottom;
      endcase
    end
  end

  // A vertical edge crosses row line k strictly between its ends, a horizontal
  // edge column line k. The offset on a line is h rounded to Q.8.
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t             point_edges;
  // verilator lint_on UNUSEDSIGNAL
  logic                    vertical;
  logic                    line_cross;
  logic       [GRID_W-1:0] line_pos;
  logic                    corner_top;
  logic                    corner_bottom;

  always_comb begin
    point_edges = edges[point_stream_r];
    vertical    = point_vertical_r;
    line_pos    = GRID_W'(point_k_r) << 32;
    if (vertical) begin
      line_cross = (line_pos > point_edges.ty_top) && (line_pos < point_edges.ty_bottom);
    end else begin
      line_cross = (line_pos > point_edges.tx_left) && (line_pos < point_edges.tx_right);
    end
    corner_top    = point_valid_r && vertical && (point_k_r == point_edges.b_top + 1'b1);
    corner_bottom = point_valid_r && vertical && (point_k_r == point_edges.b_bottom + 1'b1);
  end

  // position along the edge: k 2^32 + off lens_scale, Q.32 grid cells
  logic        [         K_W-1:0] al_k_r[MUL_LAT];
  logic                           along_issue;
  logic signed [      AOFF_W-1:0] along_off;
  logic        [LENS_SCALE_W-1:0] along_scale;
  logic                           along_valid;
  logic signed [       SUM_W-1:0] along_p;
  logic signed [       SUM_W-1:0] along_p_r;

  always_comb begin
    along_issue = point_valid_r && line_cross;
    along_off   = AOFF_W'(vertical ? line_dy : line_dx);
    along_scale = vertical ? point_edges.scale_y : point_edges.scale_x;
  end

  // Three 20x8 products of the offset with the bytes of the scale, summed a
  // cycle later, in the MUL_LAT cycles of the other products.
  localparam int SLICE_W = LENS_SCALE_W / 3;
  localparam int PART_W = AOFF_W + SLICE_W + 1;
  logic        [MUL_LAT-1:0] along_v_r;
  logic signed [ AOFF_W-1:0] along_off_r;
  logic        [SLICE_W-1:0] along_s_r   [3];
  logic signed [ PART_W-1:0] along_part_r[3];
  logic signed [ALONG_W-1:0] along_sum_r;
  logic        [     STREAM_W-1:0] al_stream_r [MUL_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      along_v_r <= '0;
    end else begin
      along_v_r[0] <= along_issue && !cancel[point_stream_r];
      for (int i = 1; i < MUL_LAT; i++) begin
        along_v_r[i] <= along_v_r[i-1] && !cancel[al_stream_r[i-1]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    along_off_r <= along_off;
    for (int i = 0; i < 3; i++) begin
      along_s_r[i]    <= along_scale[SLICE_W*i+:SLICE_W];
      along_part_r[i] <= along_off_r * $signed({1'b0, along_s_r[i]});
    end
    along_sum_r <= (ALONG_W'(along_part_r[2]) <<< (2 * SLICE_W))
        + (ALONG_W'(along_part_r[1]) <<< SLICE_W) + ALONG_W'(along_part_r[0]);
    along_p_r   <= (SUM_W'(al_k_r[MUL_LAT-2]) <<< 32) + SUM_W'(along_sum_r);
  end

  assign along_valid = along_v_r[MUL_LAT-1];
  assign along_p     = along_p_r;

  // The edge's own coordinate and outward offset travel with the product.
  logic                    al_vertical_r[MUL_LAT];
  logic signed [POS_W-1:0] al_cross_r   [MUL_LAT];  // moved coordinate across the edge
  logic signed [OFF_W-1:0] al_out_r     [MUL_LAT];  // outward offset
  logic signed [POS_W-1:0] cross_pos;
  logic signed [OFF_W-1:0] out_off;
  logic signed [OFF_W-1:0] cross_off;

  always_comb begin
    cross_off = vertical ? line_dx : line_dy;
    cross_pos = point_edge_r + POS_W'(cross_off);
    out_off   = point_inward_r ? -cross_off : cross_off;
  end

  always_ff @(posedge i_clk) begin
    al_stream_r[0]   <= point_stream_r;
    al_vertical_r[0] <= vertical;
    al_k_r[0]        <= point_k_r;
    al_cross_r[0]    <= cross_pos;
    al_out_r[0]      <= out_off;
    for (int i = 1; i < MUL_LAT; i++) begin
      al_stream_r[i]   <= al_stream_r[i-1];
      al_vertical_r[i] <= al_vertical_r[i-1];
      al_k_r[i]        <= al_k_r[i-1];
      al_cross_r[i]    <= al_cross_r[i-1];
      al_out_r[i]      <= al_out_r[i-1];
    end
  end

  // CORNERS
  // o = h(b) 2^16 + v (h(b+1) - h(b)), rounded to Q.8 as the mesh generator does.
  // With both corners of a vertical edge in one cell row the bottom corner
  // waits four cycles, for its stream's next corner cycle. No point takes that
  // cycle, because a stream's points are at least eight cycles apart and the
  // other streams' points fall in other phases of the slots.
  logic        [   DEFER-1:0] defer_valid_r;
  logic        [      STREAM_W-1:0] defer_stream_r[DEFER];
  logic        [   DEFER-1:0] defer_left_r;
  logic                       deferred;
  logic                       corner_issue;
  logic                       corner_is_bottom;
  logic                       corner_left;
  logic        [      STREAM_W-1:0] corner_stream;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t                corner_edges;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [    WT_W-1:0] corner_weight;
  logic signed [    HD_W-1:0] corner_dx;
  logic signed [    HD_W-1:0] corner_dy;
  logic                       corner_valid;
  logic signed [CORNER_W-1:0] corner_px;
  logic signed [CORNER_W-1:0] corner_py;
  logic                       corner_y_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      defer_valid_r <= '0;
    end else begin
      defer_valid_r[0] <= corner_top && corner_bottom && !cancel[point_stream_r];
      for (int i = 1; i < DEFER; i++) begin
        defer_valid_r[i] <= defer_valid_r[i-1] && !cancel[defer_stream_r[i-1]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    defer_stream_r[0] <= point_stream_r;
    defer_left_r[0]   <= point_pass_r == PASS_LEFT;
    for (int i = 1; i < DEFER; i++) begin
      defer_stream_r[i] <= defer_stream_r[i-1];
      defer_left_r[i]   <= defer_left_r[i-1];
    end
  end

  always_comb begin
    deferred         = defer_valid_r[DEFER-1];
    corner_issue     = corner_top || corner_bottom || deferred;
    corner_is_bottom = deferred || (corner_bottom && !corner_top);
    corner_left      = deferred ? defer_left_r[DEFER-1] : (point_pass_r == PASS_LEFT);
    corner_stream    = deferred ? defer_stream_r[DEFER-1] : point_stream_r;
    corner_edges     = edges[corner_stream];
    corner_weight    = corner_is_bottom ? corner_edges.v_bottom : corner_edges.v_top;
    corner_dx        = HD_W'(h_x_r[corner_stream]) - HD_W'(hprev_x_r[corner_stream]);
    corner_dy        = HD_W'(h_y_r[corner_stream]) - HD_W'(hprev_y_r[corner_stream]);
  end

  kv_mul #(
      .A_W(HD_W),
      .B_W(WT_W)
  ) u_corner_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(corner_issue),
      .i_a    (corner_dx),
      .i_b    (corner_weight),
      .o_valid(corner_valid),
      .o_p    (corner_px)
  );

  kv_mul #(
      .A_W(HD_W),
      .B_W(WT_W)
  ) u_corner_y (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(corner_issue),
      .i_a    (corner_dy),
      .i_b    (corner_weight),
      .o_valid(corner_y_valid),
      .o_p    (corner_py)
  );

  logic        [ STREAM_W-1:0] cr_stream_r[MUL_LAT];
  logic                  cr_bottom_r[MUL_LAT];
  logic                  cr_left_r  [MUL_LAT];
  logic signed [H_W-1:0] cr_base_x_r[MUL_LAT];
  logic signed [H_W-1:0] cr_base_y_r[MUL_LAT];

  always_ff @(posedge i_clk) begin
    cr_stream_r[0] <= corner_stream;
    cr_bottom_r[0] <= corner_is_bottom;
    cr_left_r[0]   <= corner_left;
    cr_base_x_r[0] <= hprev_x_r[corner_stream];
    cr_base_y_r[0] <= hprev_y_r[corner_stream];
    for (int i = 1; i < MUL_LAT; i++) begin
      cr_stream_r[i] <= cr_stream_r[i-1];
      cr_bottom_r[i] <= cr_bottom_r[i-1];
      cr_left_r[i]   <= cr_left_r[i-1];
      cr_base_x_r[i] <= cr_base_x_r[i-1];
      cr_base_y_r[i] <= cr_base_y_r[i-1];
    end
  end

  logic signed [OFF_W-1:0] corner_off_x;
  logic signed [OFF_W-1:0] corner_off_y;
  logic signed [POS_W-1:0] corner_x;
  logic signed [POS_W-1:0] corner_y;
  logic signed [OFF_W-1:0] corner_out_x;
  logic signed [OFF_W-1:0] corner_out_y;

  // The rounded offsets are registered before the moved corner is formed.
  logic                    corner_valid_r;
  logic        [ STREAM_W-1:0]   corner_stream_r;
  // verilator lint_off UNUSEDSIGNAL
  lens_edges_t             moved_edges;
  // verilator lint_on UNUSEDSIGNAL
  logic                    corner_left_r;
  logic                    corner_bottom_r;
  logic signed [OFF_W-1:0] corner_off_x_r;
  logic signed [OFF_W-1:0] corner_off_y_r;

  always_comb begin
    corner_off_x = OFF_W'(((56'(cr_base_x_r[MUL_LAT-1]) <<< 16) + 56'(corner_px) + 56'sd8388608)
        >>> 24);
    corner_off_y = OFF_W'(((56'(cr_base_y_r[MUL_LAT-1]) <<< 16) + 56'(corner_py) + 56'sd8388608)
        >>> 24);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corner_valid_r <= 1'b0;
    end else begin
      corner_valid_r <= corner_valid && !cancel[cr_stream_r[MUL_LAT-1]];
    end
  end

  always_ff @(posedge i_clk) begin
    corner_stream_r <= cr_stream_r[MUL_LAT-1];
    corner_left_r   <= cr_left_r[MUL_LAT-1];
    corner_bottom_r <= cr_bottom_r[MUL_LAT-1];
    corner_off_x_r  <= corner_off_x;
    corner_off_y_r  <= corner_off_y;
  end

  always_comb begin
    moved_edges  = edges[corner_stream_r];
    corner_x     = $signed(corner_left_r ? moved_edges.x_left : moved_edges.x_right)
        + POS_W'(corner_off_x_r);
    corner_y     = $signed(corner_bottom_r ? moved_edges.y_bottom : moved_edges.y_top)
        + POS_W'(corner_off_y_r);
    corner_out_x = corner_left_r ? -corner_off_x_r : corner_off_x_r;
    corner_out_y = corner_bottom_r ? corner_off_y_r : -corner_off_y_r;
  end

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
    along_lim_r <= al_vertical_r[MUL_LAT-2] ? SUM_W'({limit_edges.lim_y, 8'd0})
        : SUM_W'({limit_edges.lim_x, 8'd0});
    cross_top_r <= al_vertical_r[MUL_LAT-2] ? limit_edges.top_x : limit_edges.top_y;
  end

  assign limit_edges = edges[al_stream_r[MUL_LAT-2]];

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
      ar_valid_r <= along_valid && !cancel[al_stream_r[MUL_LAT-1]];
    end
  end

  always_ff @(posedge i_clk) begin
    ar_stream_r   <= al_stream_r[MUL_LAT-1];
    ar_vertical_r <= al_vertical_r[MUL_LAT-1];
    ar_out_r      <= al_out_r[MUL_LAT-1];
    ar_sign_r     <= along_p[SUM_W-1];
    ar_hi_lt_r    <= along_p[SUM_W-1:CMP_W] < along_lim_r[SUM_W-1:CMP_W];
    ar_hi_eq_r    <= along_p[SUM_W-1:CMP_W] == along_lim_r[SUM_W-1:CMP_W];
    ar_lo_le_r    <= along_p[CMP_W-1:0] <= along_lim_r[CMP_W-1:0];
    ar_cross_ok_r <= (al_cross_r[MUL_LAT-1] >= -POS_W'(128))
        && (al_cross_r[MUL_LAT-1] <= cross_top_r);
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
      cm_valid_r <= corner_valid_r && !cancel[corner_stream_r];
      ct_valid_r <= cm_valid_r && !cancel[cm_stream_r];
    end
  end

  assign test_edges = edges[cm_stream_r];

  always_ff @(posedge i_clk) begin
    cm_stream_r <= corner_stream_r;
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

  a_lerp_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lerp_valid == lerp_y_valid)
  else $error("lerp multipliers out of step");

  a_corner_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) corner_valid == corner_y_valid)
  else $error("corner multipliers out of step");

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

  a_deferred_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   deferred |-> !point_valid_r)
  else $error("deferred corner meets a point");

  a_deferred_same_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   deferred |-> !$past(lerp_valid && (h_stream == corner_stream), 1)
                   && !$past(lerp_valid && (h_stream == corner_stream), 2)
                   && !$past(lerp_valid && (h_stream == corner_stream), 3)
                   && !$past(lerp_valid && (h_stream == corner_stream), 4))
  else $error("point of the stream replaced before its deferred corner");

  // Nothing of a stream is in flight once its check is done.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check
    logic in_flight;

    always_comb begin
      in_flight = point_valid_r && (point_stream_r == STREAM_W'(s));
      for (int i = 0; i < RET_LAT; i++) begin
        in_flight = in_flight || (ret_valid_r[i] && (ret_stream_r[i] == STREAM_W'(s)));
      end
      for (int i = 0; i < MUL_LAT; i++) begin
        in_flight = in_flight || (along_v_r[i] && (al_stream_r[i] == STREAM_W'(s)));
      end
      for (int i = 0; i < DEFER; i++) begin
        in_flight = in_flight || (defer_valid_r[i] && (defer_stream_r[i] == STREAM_W'(s)));
      end
      in_flight = in_flight || (ar_valid_r && (ar_stream_r == STREAM_W'(s)))
          || (corner_valid_r && (corner_stream_r == STREAM_W'(s)))
          || (cm_valid_r && (cm_stream_r == STREAM_W'(s))) || (ct_valid_r && (ct_stream_r == STREAM_W'(s)));
    end

    a_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     done_r[s] |-> !in_flight)
    else $error("stream %0d check done with work in flight", s);
  end
`endif

endmodule
