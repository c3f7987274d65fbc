// Gate-level stand-in for kv_eis: the synthesized netlist under the ports and probe names the testbench uses.
module kv_eis
  import kv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // IMU stream
    input  logic                  i_imu_tvalid,
    output logic                  o_imu_tready,
    input  logic [IMU_DATA_W-1:0] i_imu_tdata,
    input  logic [   STAMP_W-1:0] i_timebase,

    // ISP producers
    input logic [NUM_SOURCES-1:0]                i_sof,
    input logic [NUM_SOURCES-1:0][BUF_IDX_W-1:0] i_sof_buf,
    input logic [NUM_SOURCES-1:0][  STAMP_W-1:0] i_sof_stamp,
    input logic [NUM_SOURCES-1:0][ROW_CNT_W-1:0] i_rows_released,

    // display triggers
    input logic [NUM_STREAMS-1:0] i_trigger,

    // AXI4 manager, write address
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

    // write data
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,

    // write response
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,

    // read address
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [  ADDR_W-1:0] o_axi_araddr,
    output logic [         7:0] o_axi_arlen,
    output logic [         2:0] o_axi_arsize,
    output logic [         1:0] o_axi_arburst,
    output logic [         3:0] o_axi_arcache,
    output logic [         2:0] o_axi_arprot,
    output logic [         3:0] o_axi_arqos,
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,

    // read data
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    // display side
    output logic [NUM_STREAMS-1:0][ROW_CNT_W-1:0] o_written_rows,
    output logic [NUM_STREAMS-1:0][BUF_IDX_W-1:0] o_written_buf,
    output logic                                  o_irq
);

  // NETLIST
  kv_eis_netlist u_netlist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .i_imu_tvalid   (i_imu_tvalid),
      .o_imu_tready   (o_imu_tready),
      .i_imu_tdata    (i_imu_tdata),
      .i_timebase     (i_timebase),
      .i_sof          (i_sof),
      .i_sof_buf      (i_sof_buf),
      .i_sof_stamp    (i_sof_stamp),
      .i_rows_released(i_rows_released),
      .i_trigger      (i_trigger),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_awqos    (o_axi_awqos),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .o_axi_arqos    (o_axi_arqos),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .o_written_rows (o_written_rows),
      .o_written_buf  (o_written_buf),
      .o_irq          (o_irq)
  );

  // PROBES
  // The netlist keeps no names for the signals between units, so the probes are held idle.
  // The gate-level build of the testbench (KV_GATE) observes the ports instead, and only the
  // cover points still name these.
  logic                 frame_start   [NUM_STREAMS];
  logic                 stream_drop   [NUM_STREAMS];
  frame_t               frame         [NUM_STREAMS];
  stream_event_t        stream_event  [NUM_STREAMS];
  logic                 clamp_event   [NUM_STREAMS];
  logic                 gap_event;
  logic                 query_early;
  logic                 query_late;
  logic [STAMP_W-1:0]   newest_stamp  [NUM_SOURCES];
  logic                 orient_q_valid[ NUM_QPORTS];
  logic                 orient_q_ready[ NUM_QPORTS];
  orient_req_t          orient_q_req  [ NUM_QPORTS];
  logic                 orient_r_valid[ NUM_QPORTS];
  orient_rsp_t          orient_r_rsp  [ NUM_QPORTS];
  logic                 fo_valid;
  logic                 fo_ready;
  frame_orient_t        fo;
  logic                 mesh_wr_valid;
  mesh_wr_t             mesh_wr;

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      frame_start[n]  = 1'b0;
      stream_drop[n]  = 1'b0;
      frame[n]        = '0;
      stream_event[n] = '0;
      clamp_event[n]  = 1'b0;
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      newest_stamp[s] = '0;
    end
    for (int p = 0; p < NUM_QPORTS; p++) begin
      orient_q_valid[p] = 1'b0;
      orient_q_ready[p] = 1'b0;
      orient_q_req[p]   = '0;
      orient_r_valid[p] = 1'b0;
      orient_r_rsp[p]   = '0;
    end
    gap_event     = 1'b0;
    query_early   = 1'b0;
    query_late    = 1'b0;
    fo_valid      = 1'b0;
    fo_ready      = 1'b0;
    fo            = '0;
    mesh_wr_valid = 1'b0;
    mesh_wr       = '0;
  end

  // KNOWN CONTROL OUTPUTS
  kv_gate_xcheck u_xcheck (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pready     (o_pready),
      .i_pslverr    (o_pslverr),
      .i_imu_tready (o_imu_tready),
      .i_awvalid    (o_axi_awvalid),
      .i_wvalid     (o_axi_wvalid),
      .i_bready     (o_axi_bready),
      .i_arvalid    (o_axi_arvalid),
      .i_rready     (o_axi_rready),
      .i_irq        (o_irq),
      .i_written_rows(o_written_rows),
      .i_written_buf(o_written_buf)
  );

endmodule
