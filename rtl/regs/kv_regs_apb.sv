// APB port of the register block: access phases, address decode and write actions.
module kv_regs_apb
  import kv_pkg::*;
  import kv_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // shadow table banks
    input logic                    i_lens_ready[NUM_SOURCES],
    input logic [LENS_INDEX_W-1:0] i_lens_index[NUM_SOURCES],

    // request
    output logic              o_req_valid,
    output logic              o_req_write,
    output logic [WORD_W-1:0] o_req_wdata,
    output logic [STRB_W-1:0] o_req_strb,
    output logic              o_req_error,

    // decode
    output logic                o_sel_global,
    output logic                o_sel_imu,
    output logic                o_sel_src_shadow,
    output logic                o_sel_src_active,
    output logic                o_sel_stm_shadow,
    output logic                o_sel_stm_active,
    output logic                o_sel_status,
    output logic                o_sel_lens,
    output logic [         4:0] o_glb_index,
    output logic [         5:0] o_imu_index,
    output logic [         3:0] o_src_index,
    output logic [SOURCE_W-1:0] o_src_sel,
    output logic [         4:0] o_stm_index,
    output logic [STREAM_W-1:0] o_stm_sel,
    output logic [         2:0] o_sts_index,
    output logic [STREAM_W-1:0] o_sts_sel,
    output logic [         2:0] o_lens_index,
    output logic [SOURCE_W-1:0] o_lens_sel,

    // write actions
    output logic [NUM_STREAMS-1:0] o_commit,
    output logic [NUM_STREAMS-1:0] o_abort,
    output logic [      IRQ_W-1:0] o_irq_clear,
    output logic                   o_write_irq_enable,
    output logic                   o_write_imu,
    output logic                   o_write_src,
    output logic                   o_write_stm,
    output logic                   o_write_lens_index[NUM_SOURCES],
    output logic                   o_write_lens_data [NUM_SOURCES]
);

  localparam int STATUS_WORDS = 5;
  localparam int STM_WORDS = 30;
  localparam int LENS_LAST = LENS_WORDS - 1;

  // APB PHASES
  logic                   ready_r;
  logic                   ready_nxt;
  logic                   access;
  logic                   write;
  logic                   prepare;
  logic                   slverr_r;
  logic                   slverr_nxt;
  logic                   error_r;

  // MAP DECODE
  logic [            4:0] map_page;
  logic                   map_global;
  logic                   map_imu;
  logic                   map_src_shadow;
  logic                   map_src_active;
  logic                   map_stm_shadow;
  logic                   map_stm_active;
  logic                   map_status;
  logic                   map_lens;
  logic [            4:0] map_glb_index;
  logic [            5:0] map_imu_index;
  logic [            3:0] map_src_index;
  logic [            4:0] map_stm_index;
  logic [            2:0] map_sts_index;
  logic [            2:0] map_lens_index;
  logic                   map_lens_sel;
  logic                   lens_data_error;
  logic                   glb_mapped;
  logic                   glb_writable;
  logic                   mapped;
  logic                   writable;

  // REQUEST OF THE ACCESS PHASE
  logic                   req_valid_r;
  logic [ APB_ADDR_W-1:0] req_addr_r;
  logic                   req_write_r;
  logic [     WORD_W-1:0] req_wdata_r;
  logic [     STRB_W-1:0] req_strb_r;
  logic [            4:0] page;
  logic                   sel_global;
  logic                   sel_imu;
  logic                   sel_src_shadow;
  logic                   sel_src_active;
  logic                   sel_stm_shadow;
  logic                   sel_stm_active;
  logic                   sel_status;
  logic [            4:0] glb_index;
  logic [            5:0] imu_index;
  logic [            3:0] src_index;
  logic [   SOURCE_W-1:0] src_sel;
  logic [            4:0] stm_index;
  logic [   STREAM_W-1:0] stm_sel;
  logic [            2:0] sts_index;
  logic [   STREAM_W-1:0] sts_sel;
  logic                   sel_lens;
  logic [            2:0] lens_index;
  logic [   SOURCE_W-1:0] lens_sel;

  // WRITE ACTIONS
  logic [      IRQ_W-1:0] wdata_lanes;
  logic [NUM_STREAMS-1:0] commit;
  logic [NUM_STREAMS-1:0] abort;
  logic [      IRQ_W-1:0] irq_clear;
  logic                   write_imu;
  logic                   write_src;
  logic                   write_stm;
  logic                   write_irq_enable;
  logic                   write_lens_index [NUM_SOURCES];
  logic                   write_lens_data  [NUM_SOURCES];

  // APB PHASES
  // A write completes in the cycle after its setup phase. A read waits one more
  // cycle, so that its word is decoded from the registered address and leaves a
  // flop, which keeps the APB inputs off the read multiplexer.
  assign access  = i_psel && i_penable && ready_r;
  assign prepare = i_psel && !access;
  assign write   = req_valid_r && ready_r && req_write_r;

  // The request is registered in every cycle that prepares an access, so the
  // write of the access phase decodes flops and not the late APB inputs. APB
  // holds the address, direction, data and strobes from setup to completion,
  // and a cycle that prepares an access is always followed by its access
  // phase, which completes when the block is ready.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= prepare;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prepare) begin
      req_addr_r  <= i_paddr;
      req_write_r <= i_pwrite;
      req_wdata_r <= i_pwdata;
      req_strb_r  <= i_pstrb;
    end
  end

  // A write is ready in the cycle after it is first prepared and a read in the
  // cycle after that. The error response rises only with the ready, so it stays
  // low while a read waits.
  always_comb begin
    if (!i_psel || access) begin
      ready_nxt = 1'b1;
    end else begin
      ready_nxt = i_pwrite || req_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r  <= 1'b0;
      slverr_r <= 1'b0;
      error_r  <= 1'b0;
    end else begin
      ready_r  <= ready_nxt;
      slverr_r <= prepare && ready_nxt && slverr_nxt;
      if (prepare) begin
        error_r <= slverr_nxt;
      end
    end
  end

  assign o_pready = ready_r;
  assign o_pslverr = slverr_r;
  assign slverr_nxt = !mapped || (i_pwrite && !writable) || lens_data_error;

  // MAP DECODE
  assign map_page = i_paddr[11:7];
  assign map_global = (map_page == PAGE_GLOBAL);
  assign map_imu = (i_paddr[11:8] == BLOCK_IMU);
  assign map_src_shadow = (map_page == PAGE_SRC_SHADOW);
  assign map_src_active = (map_page == PAGE_SRC_ACTIVE);
  assign map_stm_shadow = (i_paddr[11:9] == BLOCK_STM_SHADOW);
  assign map_stm_active = (i_paddr[11:9] == BLOCK_STM_ACTIVE);
  assign map_status = (map_page == PAGE_STATUS);
  assign map_glb_index = i_paddr[6:2];
  assign map_imu_index = i_paddr[7:2];
  assign map_src_index = i_paddr[5:2];
  assign map_stm_index = i_paddr[6:2];
  assign map_sts_index = i_paddr[4:2];
  assign map_lens = (map_page == PAGE_LENS) && !i_paddr[6];
  assign map_lens_index = i_paddr[4:2];
  assign map_lens_sel = i_paddr[5];

  // A table word is refused unless the shadow table bank is ready, the index is
  // inside the table and the whole word is written.
  assign lens_data_error = map_lens && i_pwrite && (map_lens_index == LENS_DATA)
      && (!i_lens_ready[map_lens_sel] || (int'(i_lens_index[map_lens_sel]) > LENS_LAST)
          || (i_pstrb != '1));

  always_comb begin
    glb_mapped   = 1'b0;
    glb_writable = 1'b0;
    case (map_glb_index)
      GLB_ID, GLB_GAP_COUNT, GLB_EARLY_COUNT, GLB_GIVEUP_COUNT: begin
        glb_mapped = 1'b1;
      end
      GLB_COMMIT, GLB_ABORT, GLB_IRQ_STATUS, GLB_IRQ_ENABLE: begin
        glb_mapped   = 1'b1;
        glb_writable = 1'b1;
      end
      default: glb_mapped = 1'b0;
    endcase
    mapped = (map_global && glb_mapped) || (map_imu && imu_mapped(map_imu_index)) ||
        (map_src_shadow && (map_src_index != SRC_GEN)) || map_src_active ||
        ((map_stm_shadow || map_stm_active) && (int'(map_stm_index) < STM_WORDS)) ||
        (map_status && (int'(map_sts_index) < STATUS_WORDS)) ||
        (map_lens && (map_lens_index <= LENS_STRETCH_Y));
    writable = (map_global && glb_writable) || (map_imu && imu_mapped(map_imu_index)) ||
        (map_src_shadow && (map_src_index != SRC_GEN)) ||
        (map_stm_shadow && (int'(map_stm_index) < STM_WORDS)) ||
        (map_lens && ((map_lens_index == LENS_INDEX) || (map_lens_index == LENS_DATA)));
  end

  // REQUEST DECODE
  assign page = req_addr_r[11:7];
  assign sel_global = (page == PAGE_GLOBAL);
  assign sel_imu = (req_addr_r[11:8] == BLOCK_IMU);
  assign sel_src_shadow = (page == PAGE_SRC_SHADOW);
  assign sel_src_active = (page == PAGE_SRC_ACTIVE);
  assign sel_stm_shadow = (req_addr_r[11:9] == BLOCK_STM_SHADOW);
  assign sel_stm_active = (req_addr_r[11:9] == BLOCK_STM_ACTIVE);
  assign sel_status = (page == PAGE_STATUS);
  assign glb_index = req_addr_r[6:2];
  assign imu_index = req_addr_r[7:2];
  assign src_index = req_addr_r[5:2];
  assign src_sel = req_addr_r[6];
  assign stm_index = req_addr_r[6:2];
  assign stm_sel = req_addr_r[8:7];
  assign sts_index = req_addr_r[4:2];
  assign sts_sel = req_addr_r[6:5];
  assign sel_lens = (page == PAGE_LENS) && !req_addr_r[6];
  assign lens_index = req_addr_r[4:2];
  assign lens_sel = req_addr_r[5];

  // WRITE ACTIONS
  // Action and W1C bits take only the lanes whose strobe is set.
  assign wdata_lanes = IRQ_W'(req_wdata_r & lane_mask(req_strb_r));
  assign commit           = (write && sel_global && glb_index == GLB_COMMIT) ?
      wdata_lanes[NUM_STREAMS-1:0] : '0;
  assign abort            = (write && sel_global && glb_index == GLB_ABORT) ?
      wdata_lanes[NUM_STREAMS-1:0] : '0;
  assign irq_clear        = (write && sel_global && glb_index == GLB_IRQ_STATUS) ?
      wdata_lanes[IRQ_W-1:0] : '0;
  assign write_irq_enable = write && sel_global && (glb_index == GLB_IRQ_ENABLE);
  assign write_imu = write && sel_imu && imu_mapped(imu_index);
  assign write_src = write && sel_src_shadow && (src_index != SRC_GEN);

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_lens_write
    assign write_lens_index[s] = write && sel_lens && (int'(lens_sel) == s)
        && (lens_index == LENS_INDEX);
    assign write_lens_data[s] = write && sel_lens && (int'(lens_sel) == s)
        && (lens_index == LENS_DATA) && !error_r;
  end
  assign write_stm          = write && sel_stm_shadow && (int'(stm_index) < STM_WORDS);

  // OUTPUTS
  assign o_req_valid        = req_valid_r;
  assign o_req_write        = req_write_r;
  assign o_req_wdata        = req_wdata_r;
  assign o_req_strb         = req_strb_r;
  assign o_req_error        = error_r;
  assign o_sel_global       = sel_global;
  assign o_sel_imu          = sel_imu;
  assign o_sel_src_shadow   = sel_src_shadow;
  assign o_sel_src_active   = sel_src_active;
  assign o_sel_stm_shadow   = sel_stm_shadow;
  assign o_sel_stm_active   = sel_stm_active;
  assign o_sel_status       = sel_status;
  assign o_sel_lens         = sel_lens;
  assign o_glb_index        = glb_index;
  assign o_imu_index        = imu_index;
  assign o_src_index        = src_index;
  assign o_src_sel          = src_sel;
  assign o_stm_index        = stm_index;
  assign o_stm_sel          = stm_sel;
  assign o_sts_index        = sts_index;
  assign o_sts_sel          = sts_sel;
  assign o_lens_index       = lens_index;
  assign o_lens_sel         = lens_sel;
  assign o_commit           = commit;
  assign o_abort            = abort;
  assign o_irq_clear        = irq_clear;
  assign o_write_irq_enable = write_irq_enable;
  assign o_write_imu        = write_imu;
  assign o_write_src        = write_src;
  assign o_write_stm        = write_stm;
  assign o_write_lens_index = write_lens_index;
  assign o_write_lens_data  = write_lens_data;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_not_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);
  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> req_valid_r && (i_paddr == req_addr_r) && (i_pwrite == req_write_r)
               && (!i_pwrite || ((i_pwdata == req_wdata_r) && (i_pstrb == req_strb_r))));
  a_read_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable && !i_pwrite |=> !o_pready);
  a_slverr_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_request_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r && ready_r |-> access);
  a_slverr_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable);
`endif

endmodule
