// Lens table check for the scheduler gate proof, whose source has no lens table.
module kv_sched_lens
  import kv_pkg::*;
  import kv_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_run   [NUM_STREAMS],
    input stream_cfg_t         i_bank  [NUM_STREAMS],
    input src_cfg_t            i_src   [NUM_STREAMS],
    input logic [SOURCE_W-1:0] i_source[NUM_STREAMS],

    input  logic [LENS_SLOT_W-1:0] i_slot,
    output logic                   o_rd_valid,
    output lens_rd_t               o_rd,
    input  lens_word_t             i_rd_data,

    output logic                  o_done     [NUM_STREAMS],
    output logic                  o_ok       [NUM_STREAMS],
    output logic [LENS_EXT_W-1:0] o_ex       [NUM_STREAMS],
    output logic [LENS_EXT_W-1:0] o_ey       [NUM_STREAMS],
    output logic [      FP_W-1:0] o_footprint[NUM_STREAMS]
);

  // The harness clears lens_en, so no frame starts a check or reads these.
  assign o_rd_valid = 1'b0;
  assign o_rd       = '0;

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_done[n]      = 1'b0;
      o_ok[n]        = 1'b0;
      o_ex[n]        = '0;
      o_ey[n]        = '0;
      o_footprint[n] = '0;
    end
  end

  // The real check runs only for a source with its table enabled.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        assert (!i_run[n]);
      end
    end
  end

endmodule
