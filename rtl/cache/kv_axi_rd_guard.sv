// Read master checks per stream: overwritten frames, address window, read timeout and errors.
module kv_axi_rd_guard
  import kv_pkg::*;
#(
    parameter  int NUM   = NUM_MSHRS,
    localparam int IDX_W = $clog2(NUM),
    localparam int CNT_W = $clog2(NUM + 1)
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input stream_cfg_t i_stream_cfg[NUM_STREAMS],

    // producers and frames
    input  logic   [NUM_SOURCES-1:0]                i_sof,
    input  logic   [NUM_SOURCES-1:0][BUF_IDX_W-1:0] i_sof_buf,
    // Only the source buffer of a frame record names the reads of a stream.
    // verilator lint_off UNUSEDSIGNAL
    input  frame_t                                  i_frame      [NUM_STREAMS],
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    i_frame_start[NUM_STREAMS],
    output logic                                    o_stale      [NUM_STREAMS],

    // request placed this cycle
    input  logic                i_accept,
    input  logic [STREAM_W-1:0] i_acc_stream,
    input  logic [  ADDR_W-1:0] i_acc_addr,
    output logic                o_acc_in_window,

    // list state
    input logic                i_grant,
    input logic [STREAM_W-1:0] i_grant_stream,
    input logic [   IDX_W-1:0] i_grant_idx,
    input logic                i_done,                        // last beat of a line this cycle
    input logic [STREAM_W-1:0] i_done_stream,
    input logic                i_done_error,
    input logic [   IDX_W-1:0] i_done_next_idx,               // read after the completed head
    input logic [   CNT_W-1:0] i_queued       [NUM_STREAMS],
    input logic [   CNT_W-1:0] i_outst        [NUM_STREAMS],

    // scheduler side
    output logic o_rd_err_valid[NUM_STREAMS],
    output err_e o_rd_err_code [NUM_STREAMS]
);

  localparam int STAMP_BITS = 24;

  // STREAM SETTINGS
  logic [    ADDR_W-1:0] win_lo_r        [NUM_STREAMS];
  logic [    ADDR_W-1:0] win_hi_r        [NUM_STREAMS];
  logic [          23:0] timeout_r       [NUM_STREAMS];

  // TIMEOUT
  logic [STAMP_BITS-1:0] now_r;
  logic [STAMP_BITS-1:0] head_stamp_r    [NUM_STREAMS];
  logic                  reload_r;
  logic [  STREAM_W-1:0] reload_stream_r;
  logic [STAMP_BITS-1:0] stamp_rdata;
  logic                  stamp_rd;
  logic                  timeout_armed_r [NUM_STREAMS];
  logic                  timeout_hit     [NUM_STREAMS];

  // OVERWRITTEN FRAMES
  logic                  stale_r         [NUM_STREAMS];
  logic                  stale_hit       [NUM_STREAMS];

  // ERRORS
  logic                  acc_local;
  logic                  resp_err        [NUM_STREAMS];
  logic                  fw_err          [NUM_STREAMS];

  // STREAM SETTINGS
  // Settings reach the checks through a register, one cycle after a change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        win_lo_r[n]  <= '0;
        win_hi_r[n]  <= '0;
        timeout_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        win_lo_r[n]  <= i_stream_cfg[n].rd_win_lo;
        win_hi_r[n]  <= i_stream_cfg[n].rd_win_hi;
        timeout_r[n] <= i_stream_cfg[n].rd_timeout;
      end
    end
  end

  // OVERWRITTEN FRAMES
  // Once the producer starts writing the buffer of a stream's frame, every read
  // of that stream still waiting here belongs to the overwritten frame. Such
  // reads are never shown on AR. They complete locally as errors, in list
  // order, until the stream begins its next frame, which it can only do once
  // all of them have completed. The scheduler discards a waiting event whose
  // buffer is overwritten up to three cycles before its frame start, so the
  // SOFs of the last two cycles are also held against a new record.
  logic [NUM_SOURCES-1:0]                sof_d1_r;
  logic [NUM_SOURCES-1:0]                sof_d2_r;
  logic [NUM_SOURCES-1:0][BUF_IDX_W-1:0] sof_buf_d1_r;
  logic [NUM_SOURCES-1:0][BUF_IDX_W-1:0] sof_buf_d2_r;
  logic                                  stale_late   [NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sof_d1_r <= '0;
      sof_d2_r <= '0;
    end else begin
      sof_d1_r <= i_sof;
      sof_d2_r <= sof_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sof_buf_d1_r <= i_sof_buf;
    sof_buf_d2_r <= sof_buf_d1_r;
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [SOURCE_W-1:0] source;
      source = i_stream_cfg[n].source;
      stale_hit[n] = i_sof[source] && (i_sof_buf[source] == i_frame[n].src_buf);
      stale_late[n] = (sof_d1_r[source] && (sof_buf_d1_r[source] == i_frame[n].src_buf))
          || (sof_d2_r[source] && (sof_buf_d2_r[source] == i_frame[n].src_buf));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        stale_r[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_frame_start[n]) begin
          stale_r[n] <= stale_hit[n] || stale_late[n];
        end else begin
          stale_r[n] <= stale_r[n] || stale_hit[n];
        end
      end
    end
  end

  assign o_stale = stale_r;

  // FIREWALL
  assign o_acc_in_window = (i_acc_addr >= win_lo_r[i_acc_stream]) &&
                           (({1'b0, i_acc_addr} + (ADDR_W + 1)'(LINE_BYTES)) <=
                            {1'b0, win_hi_r[i_acc_stream]});
  assign acc_local = i_accept && !o_acc_in_window;

  // TIMEOUT
  // The stamp of a read is written when it is granted. When the head of a
  // list completes, the stamp of the next outstanding read is read back and
  // used directly in the following cycle.
  kv_ram_1r1w #(
      .WIDTH(STAMP_BITS),
      .DEPTH(NUM)
  ) u_stamp_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_grant),
      .i_wr_addr(i_grant_idx),
      .i_wr_data(now_r),
      .i_rd_en  (stamp_rd),
      .i_rd_addr(i_done_next_idx),
      .o_rd_data(stamp_rdata)
  );

  assign stamp_rd = i_done && (i_outst[i_done_stream] > CNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r           <= '0;
      reload_r        <= 1'b0;
      reload_stream_r <= '0;
    end else begin
      now_r           <= now_r + 1'b1;
      reload_r        <= stamp_rd;
      reload_stream_r <= i_done_stream;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      if (reload_r && (reload_stream_r == STREAM_W'(n))) begin
        head_stamp_r[n] <= stamp_rdata;
      end
      if (i_grant && (i_grant_stream == STREAM_W'(n)) &&
          ((i_outst[n] == '0) ||
           (i_done && (i_done_stream == STREAM_W'(n)) && (i_outst[n] == CNT_W'(1))))) begin
        head_stamp_r[n] <= now_r;
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      // The stamp read back for a new head is taken into the head register
      // first and not compared in its read cycle, which keeps the RAM output off
      // the compare; the head is not timed in that cycle. The head stamp is not
      // reloaded after a local completion, and a stale stream is dropping
      // anyway, so its reads are not timed.
      timeout_hit[n] = timeout_armed_r[n] && (i_outst[n] != '0) && !stale_r[n] &&
                       !(reload_r && (reload_stream_r == STREAM_W'(n))) &&
                       (timeout_r[n] != '0) &&
                       ((now_r - head_stamp_r[n]) > timeout_r[n]);
      resp_err[n] = i_done && (i_done_stream == STREAM_W'(n)) && i_done_error;
      fw_err[n] = acc_local && (i_acc_stream == STREAM_W'(n));
    end
  end

  // ERROR REPORTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_rd_err_valid[n]  <= 1'b0;
        o_rd_err_code[n]   <= ERR_NONE;
        timeout_armed_r[n] <= 1'b1;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_rd_err_valid[n] <= resp_err[n] || fw_err[n] || timeout_hit[n];
        if (resp_err[n]) begin
          o_rd_err_code[n] <= ERR_RD_RESP;
        end else if (fw_err[n]) begin
          o_rd_err_code[n] <= ERR_RD_FIREWALL;
        end else if (timeout_hit[n]) begin
          o_rd_err_code[n] <= ERR_RD_TIMEOUT;
        end

        if (timeout_hit[n]) begin
          timeout_armed_r[n] <= 1'b0;
        end else if ((i_queued[n] == '0) && (i_outst[n] == '0)) begin
          timeout_armed_r[n] <= 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_done_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> i_outst[i_done_stream] != '0);
`endif

endmodule
