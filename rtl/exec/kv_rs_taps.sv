// Input queue, drop epochs and tap decode of the window loader.
module kv_rs_taps
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input stream_cfg_t i_stream_cfg [NUM_STREAMS],
    input frame_t      i_frame      [NUM_STREAMS],
    input logic        i_stream_drop[NUM_STREAMS],

    // coordinate beats
    input  logic        i_beat_valid,
    output logic        o_beat_ready,
    input  coord_beat_t i_beat,

    // decoded beat
    output logic o_tap_valid,
    input logic i_tap_take,  // the window stage takes its last pass
    output tap_beat_t o_tap,
    output logic [EPOCH_W-1:0] o_epoch[NUM_STREAMS]
);

  // TAP ORIGINS AND EDGE CLAMP
  function automatic taps_t plane_taps(input vertex_t coord, input logic [SRC_X_W-1:0] width,
                                       input logic [SRC_Y_W-1:0] height, input interp_e interp);
    taps_t taps;
    logic signed [COORD_W:0] px;
    logic signed [COORD_W:0] py;
    logic signed [16:0] ox;
    logic signed [16:0] oy;
    logic signed [16:0] tx;
    logic signed [16:0] ty;
    logic signed [16:0] last_x;
    logic signed [16:0] last_y;
    px = ($signed({coord.x[COORD_W-1], coord.x}) + 25'sd2) >>> 2;
    py = ($signed({coord.y[COORD_W-1], coord.y}) + 25'sd2) >>> 2;
    ox = $signed(17'(px >>> PHASE_W));
    oy = $signed(17'(py >>> PHASE_W));
    last_x = 17'(width) - 17'sd1;
    last_y = 17'(height) - 17'sd1;
    taps.phase_x = px[PHASE_W-1:0];
    taps.phase_y = py[PHASE_W-1:0];
    for (int k = 0; k < TAPS; k++) begin
      // Bilinear reads taps i0, i0, i0+1, i0+1 so that no line outside its reach is looked up.
      if (interp == INTERP_BICUBIC) begin
        tx = ox + $signed(17'(k - 1));
        ty = oy + $signed(17'(k - 1));
      end else begin
        tx = ox + $signed(17'(k / 2));
        ty = oy + $signed(17'(k / 2));
      end
      if (tx < 0) begin
        tx = '0;
      end else if (tx > last_x) begin
        tx = last_x;
      end
      if (ty < 0) begin
        ty = '0;
      end else if (ty > last_y) begin
        ty = last_y;
      end
      taps.x[k] = TAP_X_W'(tx);
      taps.y[k] = TAP_Y_W'(ty);
    end
    return taps;
  endfunction

  tap_beat_t                 tap_r;
  logic                      tap_valid_r;
  logic                      tap_load;
  logic                      tap_free;
  logic        [EPOCH_W-1:0] epoch_r     [NUM_STREAMS];
  // verilator lint_off UNUSEDSIGNAL
  // Only a few fields of the configuration and frame records matter here.
  stream_cfg_t               beat_cfg;
  frame_t                    beat_frame;
  stream_cfg_t               cfg_r       [NUM_STREAMS];
  frame_t                    frame_r     [NUM_STREAMS];
  // verilator lint_on UNUSEDSIGNAL
  tap_beat_t                 tap_nxt;

  // INPUT QUEUE
  // The beat is registered before the tap decode, and the queue's ready is a count compare. Each
  // beat keeps the drop epoch of its stream from the cycle it is accepted.
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    coord_beat_t        beat;
  } in_beat_t;

  localparam int IN_CNT_W = $clog2(IN_DEPTH + 1);

  in_beat_t                in_head;
  logic                    in_valid;
  logic                    in_ready;
  logic                    run_r;  // out of reset, so that no beat is taken in reset
  // verilator lint_off UNUSEDSIGNAL
  logic     [IN_CNT_W-1:0] in_count;  // not needed, the ready comes from the queue
  // verilator lint_on UNUSEDSIGNAL

  kv_fifo #(
      .WIDTH($bits(in_beat_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_beat_valid && run_r),
      .o_push_ready(in_ready),
      .i_push_data ({epoch_r[i_beat.stream], i_beat}),
      .o_pop_valid (in_valid),
      .i_pop_ready (tap_free),
      .o_pop_data  (in_head),
      .o_count     (in_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // The tap decode reads registered copies of the settings. They change only at a frame start,
  // long before the frame's first beat.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      cfg_r[n]   <= i_stream_cfg[n];
      frame_r[n] <= i_frame[n];
    end
  end

  assign o_beat_ready = in_ready && run_r;
  assign beat_cfg     = cfg_r[in_head.beat.stream];
  assign beat_frame   = frame_r[in_head.beat.stream];

  always_comb begin
    tap_nxt.info.stream     = in_head.beat.stream;
    tap_nxt.info.seq        = in_head.beat.seq;
    tap_nxt.info.bx         = in_head.beat.bx;
    tap_nxt.info.by         = in_head.beat.by;
    tap_nxt.info.row        = in_head.beat.row;
    tap_nxt.info.quad       = in_head.beat.quad;
    tap_nxt.info.crow       = in_head.beat.crow;
    tap_nxt.info.ccol       = in_head.beat.ccol;
    tap_nxt.info.row_last   = in_head.beat.row_last;
    tap_nxt.info.crow_last  = in_head.beat.crow_last;
    tap_nxt.info.block_last = in_head.beat.block_last;
    tap_nxt.epoch           = in_head.epoch;
    tap_nxt.frame_id        = beat_frame.frame_id;
    tap_nxt.source          = beat_cfg.source;
    tap_nxt.buffer          = beat_frame.src_buf;
    tap_nxt.format          = beat_frame.src.format;
    tap_nxt.interp          = beat_cfg.interp;
    for (int k = 0; k < PIX_PER_CLK; k++) begin
      tap_nxt.luma[k] = plane_taps(in_head.beat.luma[k], beat_frame.src.width,
                                   beat_frame.src.height, beat_cfg.interp);
    end
    tap_nxt.chroma = plane_taps(in_head.beat.chroma, beat_frame.src.width >> 1,
                                beat_frame.src.height >> 1, beat_cfg.interp);
  end

  assign tap_load = in_valid && tap_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_valid_r <= 1'b0;
    end else if (tap_load) begin
      tap_valid_r <= 1'b1;
    end else if (tap_free) begin
      tap_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap_load) begin
      tap_r <= tap_nxt;
    end
  end

  // DROP EPOCHS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        epoch_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_stream_drop[n]) begin
          epoch_r[n] <= epoch_r[n] + 1'b1;
        end
      end
    end
  end

  assign o_epoch     = epoch_r;

  // The tap stage holds a beat that does not fit for four passes.
  assign tap_free    = !tap_valid_r || i_tap_take;

  assign o_tap_valid = tap_valid_r;
  assign o_tap       = tap_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // a beat on offer may be withdrawn in the cycle its stream is dropped
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && !o_beat_ready |=> i_stream_drop[$past(
      i_beat.stream
  )] || (i_beat_valid && $stable(
      i_beat
  )));
`endif

endmodule
