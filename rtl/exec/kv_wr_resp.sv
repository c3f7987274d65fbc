// Write responses of the output writer: per-stream response queues, written rows and busy counts.
module kv_wr_resp
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    // Only the output width of the active bank is read, at the frame start.
    // verilator lint_off UNUSEDSIGNAL
    input stream_cfg_t i_stream_cfg [NUM_STREAMS],
    // verilator lint_on UNUSEDSIGNAL
    input frame_t      i_frame      [NUM_STREAMS],
    input logic        i_frame_start[NUM_STREAMS],
    input logic        i_stream_drop[NUM_STREAMS],

    // bursts from the address stages
    input  logic                    i_rsp_push,
    input  rsp_rec_t                i_rsp_rec,
    output logic                    o_rsp_ready  [NUM_STREAMS],
    input  logic                    i_skip,
    input  logic     [STREAM_W-1:0] i_skip_stream,

    // rows completed by the assembly
    input logic [STREAM_W-1:0] i_row_stream,
    input logic [         1:0] i_row_bursts,
    input logic                i_asm_open,
    input logic [STREAM_W-1:0] i_asm_stream,

    // AXI write response
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    // verilator lint_off UNUSEDSIGNAL
    // bit 1 alone separates OKAY and EXOKAY from SLVERR and DECERR
    input  logic [         1:0] i_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,

    // status
    output logic                                    o_blk_written_valid,
    output block_t                                  o_blk_written,
    output logic                                    o_wr_busy          [NUM_STREAMS],
    output logic   [NUM_STREAMS-1:0][ROW_CNT_W-1:0] o_written_rows,
    output logic   [NUM_STREAMS-1:0][BUF_IDX_W-1:0] o_written_buf,
    output logic   [  BUF_IDX_W-1:0]                o_dst_buf          [NUM_STREAMS]
);

  localparam int BUSY_W = 7;
  localparam int BAND_W = BX_W + 1;  // blocks of a band, 1 to 32

  logic     [          BUF_IDX_W-1:0] dst_buf_r    [NUM_STREAMS];

  // RESPONSES
  logic                               rsp_push     [NUM_STREAMS];
  logic                               rsp_ready    [NUM_STREAMS];
  logic                               rsp_valid    [NUM_STREAMS];
  logic                               rsp_pop      [NUM_STREAMS];
  rsp_rec_t                           rsp_head     [NUM_STREAMS];
  // verilator lint_off UNUSEDSIGNAL
  // occupancy is not needed, the push side uses the ready
  logic     [$clog2(RSP_DEPTH+1)-1:0] rsp_count    [NUM_STREAMS];
  // verilator lint_on UNUSEDSIGNAL
  logic                               failed_r     [NUM_STREAMS];
  logic     [             BUSY_W-1:0] busy_r       [NUM_STREAMS];
  logic                               b_fire;
  rsp_rec_t                           b_rec;
  logic                               b_error;

  // BAND COUNT
  // The blocks of a band come in either order, so the written rows move when
  // as many blocks of the band have been answered as it has.
  logic     [             BAND_W-1:0] band_blocks_r[NUM_STREAMS];
  logic     [             BAND_W-1:0] band_left_r  [NUM_STREAMS];
  logic     [             BAND_W-1:0] frame_blocks [NUM_STREAMS];
  logic                               b_block;

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      frame_blocks[n] = BAND_W'((32'(i_stream_cfg[n].out_w) + BLOCK_W - 1) >> $clog2(BLOCK_W));
    end
  end

  // The response record is queued when the burst leaves stage B, ahead of its AW handshake.
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_rsp
    assign rsp_push[n] = i_rsp_push && (i_rsp_rec.stream == STREAM_W'(n));
    assign rsp_pop[n]  = b_fire && (i_axi_bid == AXI_ID_W'(n));

    kv_fifo #(
        .WIDTH($bits(rsp_rec_t)),
        .DEPTH(RSP_DEPTH)
    ) u_rsp_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(rsp_push[n]),
        .o_push_ready(rsp_ready[n]),
        .i_push_data (i_rsp_rec),
        .o_pop_valid (rsp_valid[n]),
        .i_pop_ready (rsp_pop[n]),
        .o_pop_data  (rsp_head[n]),
        .o_count     (rsp_count[n])
    );
  end

  always_ff @(posedge i_clk) begin
    o_axi_bready <= i_rst_n;
  end

  assign b_fire = i_axi_bvalid && o_axi_bready;
  assign b_rec = rsp_head[i_axi_bid];
  assign b_error = i_axi_bresp[1];
  assign b_block = b_fire && b_rec.block_last && !b_error && !failed_r[i_axi_bid]
                && !i_stream_drop[i_axi_bid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_blk_written_valid <= 1'b0;
      o_blk_written       <= '0;
      o_written_rows      <= '0;
      o_written_buf       <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        failed_r[n]      <= 1'b0;
        dst_buf_r[n]     <= '0;
        band_blocks_r[n] <= BAND_W'(1);
        band_left_r[n]   <= BAND_W'(1);
      end
    end else begin
      o_blk_written_valid <= 1'b0;
      if (b_block) begin
        o_blk_written_valid <= 1'b1;
        o_blk_written <= '{stream: b_rec.stream, seq: b_rec.seq, bx: b_rec.bx, by: b_rec.by};
        if (band_left_r[i_axi_bid] == BAND_W'(1)) begin
          o_written_rows[i_axi_bid] <= b_rec.rows_done;
          band_left_r[i_axi_bid]    <= band_blocks_r[i_axi_bid];
        end else begin
          band_left_r[i_axi_bid] <= band_left_r[i_axi_bid] - 1'b1;
        end
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_frame_start[n]) begin
          failed_r[n]       <= 1'b0;
          o_written_rows[n] <= '0;
          o_written_buf[n]  <= i_frame[n].dst_buf;
          dst_buf_r[n]      <= i_frame[n].dst_buf;
          band_blocks_r[n]  <= frame_blocks[n];
          band_left_r[n]    <= frame_blocks[n];
        end else if (i_stream_drop[n] || (b_fire && b_error && (i_axi_bid == AXI_ID_W'(n)))) begin
          failed_r[n] <= 1'b1;
        end
      end
    end
  end

  // BUSY
  // bursts of a stream from row completion to response, or to their discard before AW
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        busy_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        logic [BUSY_W-1:0] add;
        logic [BUSY_W-1:0] sub;
        add = '0;
        sub = '0;
        if (i_row_stream == STREAM_W'(n)) begin
          add = BUSY_W'(i_row_bursts);
        end
        if (i_skip && (i_skip_stream == STREAM_W'(n))) begin
          sub = sub + 1'b1;
        end
        if (rsp_pop[n]) begin
          sub = sub + 1'b1;
        end
        busy_r[n] <= busy_r[n] + add - sub;
      end
    end
  end

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_busy
    assign o_wr_busy[n] = (busy_r[n] != '0) || (i_asm_open && (i_asm_stream == STREAM_W'(n)));
  end
  assign o_dst_buf   = dst_buf_r;
  assign o_rsp_ready = rsp_ready;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> rsp_valid[i_axi_bid]);

  // Every band holds its last column once, and its blocks are answered together.
  logic [BY_W-1:0] band_by_r [NUM_STREAMS];
  logic            last_col_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (b_block) begin
      band_by_r[i_axi_bid] <= b_rec.by;
      last_col_r[i_axi_bid] <= (band_left_r[i_axi_bid] != BAND_W'(1)) &&
          (last_col_r[i_axi_bid] || b_rec.band_last);
    end
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (i_frame_start[n]) begin
        last_col_r[n] <= 1'b0;
      end
    end
  end

  a_band_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_block && (band_left_r[i_axi_bid] != band_blocks_r[i_axi_bid])
    |-> b_rec.by == band_by_r[i_axi_bid]);
  a_band_last_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_block && (band_left_r[i_axi_bid] == BAND_W'(1))
    |-> last_col_r[i_axi_bid] || b_rec.band_last);
  a_band_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_block |-> (band_left_r[i_axi_bid] != '0) && (band_left_r[i_axi_bid] <= band_blocks_r[i_axi_bid]));
`endif

endmodule
