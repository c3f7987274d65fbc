// Frame records of one source: the frame being written and the last complete frame.
module kv_sched_source
  import kv_pkg::*;
  import kv_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // producer
    input logic                 i_sof,
    input logic [BUF_IDX_W-1:0] i_sof_buf,
    input logic [  STAMP_W-1:0] i_sof_stamp,
    input logic [ROW_CNT_W-1:0] i_rows_released,

    // active source bank
    input  src_cfg_t             i_src_cfg,
    input  logic     [GEN_W-1:0] i_src_gen,
    output logic                 o_switch,

    // records as seen by the stream event stage
    output logic                      o_sof_event,
    output logic     [ BUF_IDX_W-1:0] o_event_buf,
    output logic     [ ROW_CNT_W-1:0] o_event_rows,
    output src_rec_t                  o_writing,
    output src_rec_t                  o_complete,
    output logic     [FRAME_NO_W-1:0] o_frame_count
);

  // PRODUCER PIPELINE
  // The record is taken two cycles after the SOF, once the switch pulsed in the
  // cycle after it has reached the active source bank.
  logic                      sof_d1_r;
  logic                      sof_d2_r;
  logic     [ BUF_IDX_W-1:0] buf_d1_r;
  logic     [ BUF_IDX_W-1:0] buf_d2_r;
  logic     [   STAMP_W-1:0] stamp_d1_r;
  logic     [   STAMP_W-1:0] stamp_d2_r;
  logic     [ ROW_CNT_W-1:0] rows_d1_r;
  logic     [ ROW_CNT_W-1:0] rows_d2_r;
  logic     [FRAME_NO_W-1:0] frame_no_d1_r;
  logic     [FRAME_NO_W-1:0] frame_no_d2_r;
  logic     [FRAME_NO_W-1:0] count_r;
  src_rec_t                  writing_r;
  src_rec_t                  complete_r;
  src_rec_t                  started;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sof_d1_r <= 1'b0;
      sof_d2_r <= 1'b0;
      count_r  <= '0;
    end else begin
      sof_d1_r <= i_sof;
      sof_d2_r <= sof_d1_r;
      if (i_sof) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    buf_d1_r   <= i_sof_buf;
    buf_d2_r   <= buf_d1_r;
    stamp_d1_r <= i_sof_stamp;
    stamp_d2_r <= stamp_d1_r;
    rows_d1_r  <= i_rows_released;
    rows_d2_r  <= rows_d1_r;
  end

  // The frame number travels with its SOF. Taken from the count two cycles
  // later it would also count an SOF of the next cycle, and the first frame of
  // such a pair would look live.
  always_ff @(posedge i_clk) begin
    frame_no_d1_r <= count_r + 1'b1;
    frame_no_d2_r <= frame_no_d1_r;
  end

  // RECORDS
  always_comb begin
    started          = '0;
    started.valid    = 1'b1;
    started.cfg      = i_src_cfg;
    started.gen      = i_src_gen;
    started.buf_idx  = buf_d2_r;
    started.stamp    = stamp_d2_r;
    started.frame_no = frame_no_d2_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writing_r  <= '0;
      complete_r <= '0;
    end else if (sof_d2_r) begin
      writing_r  <= started;
      complete_r <= writing_r;
    end
  end

  // OUTPUTS
  assign o_switch      = sof_d1_r;
  assign o_sof_event   = sof_d2_r;
  assign o_event_buf   = buf_d2_r;
  assign o_event_rows  = rows_d2_r;
  assign o_writing     = sof_d2_r ? started : writing_r;
  assign o_complete    = sof_d2_r ? writing_r : complete_r;
  assign o_frame_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rows_zero_at_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sof |-> i_rows_released == '0)
  else $error("rows released not zero in the SOF cycle");

  a_frame_no :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sof_d2_r && !sof_d1_r |-> frame_no_d2_r == count_r)
  else $error("frame number of a lone SOF differs from the source count");

  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete_r.valid |-> writing_r.valid)
  else $error("complete record without a record being written");
`endif

endmodule
