// Address stages of the output writer: row and buffer offsets, write window and the AW channel.
module kv_wr_addr
  import kv_pkg::*;
  import kv_exec_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input stream_cfg_t                 i_stream_cfg [NUM_STREAMS],
    input frame_t                      i_frame      [NUM_STREAMS],
    input logic                        i_stream_drop[NUM_STREAMS],
    input logic        [BUF_IDX_W-1:0] i_dst_buf    [NUM_STREAMS],

    // burst queue head
    input  logic      i_bq_valid,
    output logic      o_bq_pop,
    input  bq_entry_t i_bq_head,

    // W queue and response room
    input logic [$clog2(WQ_DEPTH+1)-1:0] i_wq_count,
    input logic                          i_wq_room,
    input logic                          i_rsp_ready[NUM_STREAMS],

    // bursts leaving stage B and the AW channel
    output logic     o_skip,        // a burst given up before AW
    output burst_t   o_skip_burst,
    output logic     o_rsp_push,
    output rsp_rec_t o_rsp_rec,
    output logic     o_aw_fire,
    output burst_t   o_aw_burst,
    output logic     o_aw_zero,

    // AXI write address
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [  ADDR_W-1:0] o_axi_awaddr,
    output logic [         7:0] o_axi_awlen,
    output logic [         2:0] o_axi_awsize,
    output logic [         1:0] o_axi_awburst,
    output logic [         3:0] o_axi_awcache,
    output logic [         2:0] o_axi_awprot,
    output logic [         3:0] o_axi_awqos,
    output logic                o_axi_awvalid,
    input  logic                i_axi_awready,

    // write responses, for the error codes
    input logic [AXI_ID_W-1:0] i_axi_bid,
    // verilator lint_off UNUSEDSIGNAL
    // bit 1 alone separates OKAY and EXOKAY from SLVERR and DECERR
    input logic [         1:0] i_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input logic                i_axi_bvalid,
    input logic                i_axi_bready,

    output logic o_wr_err_valid[NUM_STREAMS],
    output err_e o_wr_err_code [NUM_STREAMS]
);

  // The address stages read registered copies of the configuration, so that each starts from
  // flops. A bank changes only at a frame start, long before the frame's first burst.
  // verilator lint_off UNUSEDSIGNAL
  // the writer reads the destination, window, size and class fields
  stream_cfg_t cfg_r [NUM_STREAMS];
  // verilator lint_on UNUSEDSIGNAL
  logic        p010_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      cfg_r[n]  <= i_stream_cfg[n];
      p010_r[n] <= (i_frame[n].src.format == FMT_P010);
    end
  end

  // The start of each stream's buffer and plane is formed from the registered settings, off the
  // burst path. The settings hold from a frame start until long after, so the two 40-bit sums are
  // taken in halves over two cycles, the carry of the low half being registered between them.
  localparam int HALF_W = ADDR_W / 2;

  logic [33:0] buf_off_r[NUM_STREAMS];  // start of each stream's output buffer
  logic [HALF_W:0] luma_low_r[NUM_STREAMS];  // low half of the luma start, with its carry
  logic [HALF_W:0] chroma_low_r[NUM_STREAMS];
  logic [ADDR_W-1:0] plane_base_r[NUM_STREAMS][2];  // by plane

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      logic [ADDR_W-1:0] offset;
      logic [ADDR_W-1:0] chroma;
      offset = ADDR_W'(buf_off_r[n]);
      chroma = ADDR_W'(cfg_r[n].dst_chroma_offset);
      buf_off_r[n] <= 34'(i_dst_buf[n]) * 34'(cfg_r[n].dst_stride);
      luma_low_r[n] <= {1'b0, cfg_r[n].dst_base[HALF_W-1:0]} + {1'b0, offset[HALF_W-1:0]};
      plane_base_r[n][0] <= {
        cfg_r[n].dst_base[ADDR_W-1:HALF_W] + offset[ADDR_W-1:HALF_W] + HALF_W'(luma_low_r[n][HALF_W]),
        luma_low_r[n][HALF_W-1:0]
      };
      chroma_low_r[n] <= {1'b0, plane_base_r[n][0][HALF_W-1:0]} + {1'b0, chroma[HALF_W-1:0]};
      plane_base_r[n][1] <= {
        plane_base_r[n][0][ADDR_W-1:HALF_W] + chroma[ADDR_W-1:HALF_W]
            + HALF_W'(chroma_low_r[n][HALF_W]),
        chroma_low_r[n][HALF_W-1:0]
      };
    end
  end

  logic a_valid_r;
  bq_entry_t a_r;
  logic [20:0] a_row_lo_r;  // row times the low byte of the pitch
  logic [20:0] a_row_hi_r;  // row times the high byte of the pitch
  logic [ADDR_W-1:0] a_base_r;
  logic s_valid_r;
  bq_entry_t s_r;
  logic [ADDR_W-1:0] s_addr_r;
  logic s_free;
  logic b_valid_r;
  bq_entry_t b_r;
  logic [ADDR_W-1:0] b_addr_r;
  logic b_inside_r;
  logic aw_valid_r;
  // verilator lint_off UNUSEDSIGNAL
  // the skip flag of a burst on AW is never read, AW cannot be withdrawn
  bq_entry_t aw_r;
  // verilator lint_on UNUSEDSIGNAL
  logic aw_zero_r;
  logic a_go;
  logic b_go;
  logic b_free;
  logic aw_free;
  logic aw_room;
  logic rsp_room;
  rsp_rec_t rsp_in;
  logic wq_room;
  logic b_issue;
  logic b_skip;
  logic aw_fire;

  logic bq_head_valid;
  bq_entry_t bq_head;

  assign bq_head_valid = i_bq_valid;
  assign bq_head       = i_bq_head;
  assign wq_room       = i_wq_room;

  // stage A: row and buffer offsets
  assign a_go          = bq_head_valid && (!a_valid_r || s_free);

  assign o_bq_pop      = a_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (a_go) begin
      a_valid_r <= 1'b1;
    end else if (s_free) begin
      a_valid_r <= 1'b0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // stage locals read a few fields of the configuration record
  always_ff @(posedge i_clk) begin
    stream_cfg_t cfg;
    logic [12:0] plane_row;
    cfg = cfg_r[bq_head.burst.stream];
    plane_row = (bq_head.burst.plane == PLANE_LUMA) ? {1'b0, bq_head.burst.by, bq_head.burst.row}
                                                    : {2'b00, bq_head.burst.by, bq_head.burst.row[2:0]};
    if (a_go) begin
      a_r        <= bq_head;
      a_row_lo_r <= 21'(plane_row) * 21'(cfg.dst_pitch[7:0]);
      a_row_hi_r <= 21'(plane_row) * 21'(cfg.dst_pitch[15:8]);
      a_base_r   <= plane_base_r[bq_head.burst.stream][bq_head.burst.plane==PLANE_CHROMA];
      if (i_stream_drop[bq_head.burst.stream]) begin
        a_r.skip <= 1'b1;
      end
    end else if (a_valid_r && i_stream_drop[a_r.burst.stream]) begin
      a_r.skip <= 1'b1;
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // stage S: address
  assign s_free = !s_valid_r || b_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else if (a_valid_r && s_free) begin
      s_valid_r <= 1'b1;
    end else if (b_free) begin
      s_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [ADDR_W-1:0] addr;
    addr = a_base_r + (ADDR_W'(a_row_hi_r) << 8) + ADDR_W'(a_row_lo_r)
         + (p010_r[a_r.burst.stream] ? ADDR_W'({a_r.burst.bx, 8'h00})
                                     : ADDR_W'({a_r.burst.bx, 7'h00}));
    if (a_valid_r && s_free) begin
      s_r      <= a_r;
      s_addr_r <= addr;
      if (i_stream_drop[a_r.burst.stream]) begin
        s_r.skip <= 1'b1;
      end
    end else if (s_valid_r && i_stream_drop[s_r.burst.stream]) begin
      s_r.skip <= 1'b1;
    end
  end

  // stage B: write window
  assign b_free = !b_valid_r || b_go;
  // A skip waits for an empty AW stage so that its words are given back in ring order.
  assign b_go = b_valid_r && (b_skip ? (!aw_valid_r && wq_room) : (aw_free && aw_room && rsp_room));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (s_valid_r && b_free) begin
      b_valid_r <= 1'b1;
    end else if (b_go) begin
      b_valid_r <= 1'b0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // the window compare reads a few fields of the configuration record
  always_ff @(posedge i_clk) begin
    stream_cfg_t            cfg;
    logic        [ADDR_W:0] last;  // last start address that fits the window
    cfg = cfg_r[s_r.burst.stream];
    last = {1'b0, cfg.wr_win_hi} - (ADDR_W + 1)'({s_r.burst.beats, 5'h00})
         - (ADDR_W + 1)'(BEAT_BYTES);
    if (s_valid_r && b_free) begin
      b_r        <= s_r;
      b_addr_r   <= s_addr_r;
      b_inside_r <= (s_addr_r >= cfg.wr_win_lo) && !last[ADDR_W] && ({1'b0, s_addr_r} <= last);
      if (i_stream_drop[s_r.burst.stream]) begin
        b_r.skip <= 1'b1;
      end
    end else if (b_valid_r && i_stream_drop[b_r.burst.stream]) begin
      b_r.skip <= 1'b1;
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  assign b_skip  = b_r.skip || !b_inside_r || i_stream_drop[b_r.burst.stream];
  assign b_issue = b_go && !b_skip;

  // stage C: AW channel
  // A burst enters the AW stage only with a W queue entry kept for it, so the handshake always
  // has somewhere to go. It enters only an empty AW stage, so that AWREADY, which arrives late,
  // reaches only this stage and the W queue. This allows one AW every two cycles, which bursts of
  // two or more beats do not notice.
  assign aw_fire = aw_valid_r && i_axi_awready;
  assign aw_free = !aw_valid_r;
  assign aw_room = (32'(i_wq_count) + 32'(aw_valid_r)) < WQ_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (b_issue) begin
      aw_valid_r <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_issue) begin
      aw_r <= b_r;
      o_axi_awaddr <= b_addr_r;
      o_axi_awqos <= (cfg_r[b_r.burst.stream].cls == CLASS_PREVIEW) ? QOS_PREVIEW : QOS_BULK;
      aw_zero_r <= 1'b0;
    end else if (aw_valid_r && i_stream_drop[aw_r.burst.stream]) begin
      // AW cannot be withdrawn, so the burst goes out with its strobes cleared
      aw_zero_r <= 1'b1;
    end
  end

  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awid    = aw_r.burst.stream;
  assign o_axi_awlen   = 8'(aw_r.burst.beats);
  assign o_axi_awsize  = 3'd5;
  assign o_axi_awburst = 2'b01;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot  = 3'b000;

  // write window errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_wr_err_valid[n] <= 1'b0;
        o_wr_err_code[n]  <= ERR_NONE;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        o_wr_err_valid[n] <= 1'b0;
        if (b_go && b_skip && !b_r.skip && !i_stream_drop[n] && !b_inside_r
            && (b_r.burst.stream == STREAM_W'(n))) begin
          o_wr_err_valid[n] <= 1'b1;
          o_wr_err_code[n]  <= ERR_WR_FIREWALL;
        end
        if (i_axi_bvalid && i_axi_bready && (i_axi_bid == AXI_ID_W'(n)) && i_axi_bresp[1]) begin
          o_wr_err_valid[n] <= 1'b1;
          o_wr_err_code[n]  <= ERR_WR_RESP;
        end
      end
    end
  end

  // RESPONSE RECORD
  // verilator lint_off UNUSEDSIGNAL
  // the response record reads the output size of the configuration record
  always_comb begin
    stream_cfg_t               cfg;
    logic        [     BX_W:0] last_bx;
    logic        [ROW_CNT_W:0] band_end;
    cfg = cfg_r[b_r.burst.stream];
    last_bx = (BX_W + 1)'((32'(cfg.out_w) + 127) >> 7) - 1'b1;
    band_end = ((ROW_CNT_W + 1)'(b_r.burst.by) << 4) + (ROW_CNT_W + 1)'(16);
    rsp_in.stream = b_r.burst.stream;
    rsp_in.seq = b_r.burst.seq;
    rsp_in.bx = b_r.burst.bx;
    rsp_in.by = b_r.burst.by;
    rsp_in.block_last = b_r.burst.block_last;
    rsp_in.band_last = b_r.burst.block_last && ({1'b0, b_r.burst.bx} == last_bx);
    rsp_in.rows_done  = (band_end > (ROW_CNT_W + 1)'(cfg.out_h)) ? ROW_CNT_W'(cfg.out_h)
                                                                 : ROW_CNT_W'(band_end);
    rsp_room = i_rsp_ready[b_r.burst.stream];
  end
  // verilator lint_on UNUSEDSIGNAL

  assign o_rsp_push   = b_issue;
  assign o_rsp_rec    = rsp_in;
  assign o_skip       = b_go && b_skip;
  assign o_skip_burst = b_r.burst;
  assign o_aw_fire    = aw_fire;
  assign o_aw_burst   = aw_r.burst;
  assign o_aw_zero    = aw_zero_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // explicit copies of the payloads for the hold check
  logic                aw_wait_r;
  logic [  ADDR_W-1:0] awaddr_prev_r;
  logic [         7:0] awlen_prev_r;
  logic [AXI_ID_W-1:0] awid_prev_r;
  logic [         3:0] awqos_prev_r;

  always_ff @(posedge i_clk) begin
    aw_wait_r     <= o_axi_awvalid && !i_axi_awready;
    awaddr_prev_r <= o_axi_awaddr;
    awlen_prev_r  <= o_axi_awlen;
    awid_prev_r   <= o_axi_awid;
    awqos_prev_r  <= o_axi_awqos;
  end

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_wait_r |-> o_axi_awvalid && (o_axi_awaddr == awaddr_prev_r) && (o_axi_awlen == awlen_prev_r)
                  && (o_axi_awid == awid_prev_r) && (o_axi_awqos == awqos_prev_r));
`endif

endmodule
