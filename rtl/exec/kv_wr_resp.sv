// Write responses of the output writer: per-stream response queues, written rows and busy counts.
module kv_wr_resp
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input frame_t i_frame      [NUM_STREAMS],
    input logic   i_frame_start[NUM_STREAMS],
    input logic   i_stream_drop[NUM_STREAMS],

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

  logic     [          BUF_IDX_W-1:0] dst_buf_r[NUM_STREAMS];

  // RESPONSES
  logic                               rsp_push [NUM_STREAMS];
  logic                               rsp_ready[NUM_STREAMS];
  logic                               rsp_valid[NUM_STREAMS];
  logic                               rsp_pop  [NUM_STREAMS];
  rsp_rec_t                           rsp_head [NUM_STREAMS];
  // verilator lint_off UNUSEDSIGNAL
  // occupancy is not needed, the push side uses the ready
  logic     [$clog2(RSP_DEPTH+1)-1:0] rsp_count[NUM_STREAMS];
  // verilator lint_on UNUSEDSIGNAL
  logic                               failed_r [NUM_STREAMS];
  logic     [             BUSY_W-1:0] busy_r   [NUM_STREAMS];
  logic                               b_fire;
  rsp_rec_t                           b_rec;
  logic                               b_error;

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

  assign b_fire  = i_axi_bvalid && o_axi_bready;
  assign b_rec   = rsp_head[i_axi_bid];
  assign b_error = i_axi_bresp[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_blk_written_valid <= 1'b0;
      o_blk_written       <= '0;
      o_written_rows      <= '0;
      o_written_buf       <= '0;
      for (int n = 0; n < NUM_STREAMS; n++) begin
        failed_r[n]  <= 1'b0;
        dst_buf_r[n] <= '0;
      end
    end else begin
      o_blk_written_valid <= 1'b0;
      if (b_fire && !b_error && !failed_r[i_axi_bid] && !i_stream_drop[i_axi_bid]) begin
        if (b_rec.block_last) begin
          o_blk_written_valid <= 1'b1;
          o_blk_written <= '{stream: b_rec.stream, seq: b_rec.seq, bx: b_rec.bx, by: b_rec.by};
        end
        if (b_rec.band_last) begin
          o_written_rows[i_axi_bid] <= b_rec.rows_done;
        end
      end
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_frame_start[n]) begin
          failed_r[n]       <= 1'b0;
          o_written_rows[n] <= '0;
          o_written_buf[n]  <= i_frame[n].dst_buf;
          dst_buf_r[n]      <= i_frame[n].dst_buf;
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
`endif

endmodule
