// Testbench interfaces to the engine's ports.

// APB4
interface kv_apb_if (
  input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

// AXI4 MANAGER PORT
interface kv_axi_if (
  input logic clk
);
  logic [1:0]   awid;
  logic [39:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic [3:0]   awcache;
  logic [2:0]   awprot;
  logic [3:0]   awqos;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [31:0]  wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [1:0]   bid;
  logic [1:0]   bresp;
  logic         bvalid;
  logic         bready;
  logic [1:0]   arid;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic [3:0]   arcache;
  logic [2:0]   arprot;
  logic [3:0]   arqos;
  logic         arvalid;
  logic         arready;
  logic [1:0]   rid;
  logic [255:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface

// PRODUCERS, TRIGGERS AND TIMEBASE
interface kv_prod_if (
  input logic clk
);
  logic [63:0]      cycle;  // clock count since time zero
  logic [63:0]      timebase;
  logic [1:0]       sof;
  logic [1:0][1:0]  sof_buf;
  logic [1:0][63:0] sof_stamp;
  logic [1:0][12:0] rows_released;
  logic [3:0]       trigger;
  logic [3:0][12:0] written_rows;
  logic [3:0][1:0]  written_buf;
  logic             irq;
endinterface

// IMU STREAM
interface kv_imu_if (
  input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
endinterface
