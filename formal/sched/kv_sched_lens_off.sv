// Lens table check for the scheduler gate proof, whose source has no lens table.
module kv_sched_lens
  import kv_pkg::*;
  import kv_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_run,
    input stream_cfg_t           i_bank,
    input src_cfg_t              i_src,
    input logic [SOURCE_W-1:0]   i_source,

    input  logic       i_slot,
    output logic       o_rd_valid,
    output lens_rd_t   o_rd,
    input  lens_word_t i_rd_data,

    output logic                  o_done,
    output logic                  o_ok,
    output logic [LENS_EXT_W-1:0] o_ex,
    output logic [LENS_EXT_W-1:0] o_ey,
    output logic [      FP_W-1:0] o_footprint
);

  // The harness clears lens_en, so the frame never starts a check and never reads these.
  assign o_rd_valid  = 1'b0;
  assign o_rd        = '0;
  assign o_done      = 1'b0;
  assign o_ok        = 1'b0;
  assign o_ex        = '0;
  assign o_ey        = '0;
  assign o_footprint = '0;

  // The real check runs only for a source with its table enabled.
  a_never_run : assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run);

endmodule
