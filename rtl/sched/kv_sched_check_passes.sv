// Two passes of one stream's configuration check, around its lens table check.
module kv_sched_check_passes
  import kv_pkg::*;
  import kv_sched_pkg::*;
#(
    parameter int STREAM = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // frame begin
    input frame_state_e                i_state,
    input logic                        i_launch,
    input logic                        i_launch_use_pending,  // bank that the launch picks
    input logic                        i_use_pending,  // bank of the last launch
    input logic                        i_restart,  // read by the assertions only
    input logic                        i_confirm,  // read by the assertions only
    input stream_cfg_t                 i_active,
    input stream_cfg_t                 i_pend_cfg,
    input src_cfg_t                    i_src,
    input logic         [SOURCE_W-1:0] i_source,

    // lens table check
    output logic                  o_lens_run,
    output stream_cfg_t           o_lens_bank,
    output src_cfg_t              o_lens_src,
    output logic [  SOURCE_W-1:0] o_lens_source,
    input  logic                  i_lens_done,
    input  logic                  i_lens_ok,
    input  logic [LENS_EXT_W-1:0] i_lens_ex,
    input  logic [LENS_EXT_W-1:0] i_lens_ey,
    input  logic [      FP_W-1:0] i_lens_fp,

    // results
    output logic                  o_done,
    output logic                  o_ok,
    output logic                  o_relaunch,
    output logic                  o_lens_pass,
    output logic                  o_lens_ok,
    output logic [      FP_W-1:0] o_footprint,  // of the pass that lets the frame begin
    output logic [LENS_EXT_W-1:0] o_lens_ex,
    output logic [LENS_EXT_W-1:0] o_lens_ey
);

  logic [CHECK_CNT_W-1:0] check_count_r;

  // CONFIGURATION CHECK
  // A record with lens_en set passes the check twice: the field rules first,
  // then, LENS_CHECK_CYCLES later, the same rules with F of the table check
  // and the table rules.
  logic                  check_ok;
  logic [      FP_W-1:0] check_fp;
  logic [      FP_W-1:0] check_fp_r;
  logic                  check_valid;
  logic                  check_done;
  logic                  lens_pass_r;
  logic [LENS_CNT_W-1:0] lens_count_r;
  logic                  lens_relaunch;
  logic                  lens_run;
  logic                  lens_done;
  logic                  lens_ok;
  logic [LENS_EXT_W-1:0] lens_ex;
  logic [LENS_EXT_W-1:0] lens_ey;
  logic [      FP_W-1:0] lens_fp;
  logic                  lens_ok_r;
  logic [LENS_EXT_W-1:0] lens_ex_r;
  logic [LENS_EXT_W-1:0] lens_ey_r;
  logic [      FP_W-1:0] lens_fp_r;
  stream_cfg_t           check_bank;

  assign lens_run = (i_state == FS_LENS);
  // The second pass picks its bank as the launch did. The choice can differ
  // from the launch's only after a commit, and a commit restarts the begin, so
  // the pass is then never read.
  assign lens_relaunch = lens_run
      && (lens_count_r == LENS_CNT_W'(LENS_CHECK_CYCLES - CHECK_LAT - 1));
  assign check_bank = i_launch_use_pending ? i_pend_cfg : i_active;

  kv_sched_check u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_launch || lens_relaunch),
      .i_bank     (check_bank),
      .i_lens_pass(lens_relaunch),
      .i_footprint(lens_fp),
      .i_src      (i_src),
      .o_valid    (check_valid),
      .o_ok       (check_ok),
      .o_footprint(check_fp)
  );

  assign check_done = (i_state == FS_CHECK) && (check_count_r == CHECK_CNT_W'(CHECK_LAT - 1));

  assign o_lens_run    = lens_run;
  assign o_lens_bank   = i_use_pending ? i_pend_cfg : i_active;
  assign o_lens_src    = i_src;
  assign o_lens_source = i_source;
  assign lens_done     = i_lens_done;
  assign lens_ok       = i_lens_ok;
  assign lens_ex       = i_lens_ex;
  assign lens_ey       = i_lens_ey;
  assign lens_fp       = i_lens_fp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lens_pass_r   <= 1'b0;
      lens_count_r  <= '0;
      lens_ok_r     <= 1'b0;
      check_count_r <= '0;
    end else begin
      lens_count_r  <= lens_run ? lens_count_r + 1'b1 : '0;
      check_count_r <= (i_state == FS_CHECK) ? check_count_r + 1'b1 : '0;
      if (i_launch) begin
        lens_pass_r <= 1'b0;
      end else if (lens_relaunch) begin
        lens_pass_r <= 1'b1;
        lens_ok_r   <= lens_ok;
      end
    end
  end

  // F of the last check pass, which is the pass that lets the frame begin.
  always_ff @(posedge i_clk) begin
    if (check_done) begin
      check_fp_r <= check_fp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lens_relaunch) begin
      lens_ex_r <= lens_ex;
      lens_ey_r <= lens_ey;
      lens_fp_r <= lens_fp;
    end
  end

  // OUTPUTS
  assign o_done      = check_done;
  assign o_ok        = check_ok;
  assign o_relaunch  = lens_relaunch;
  assign o_lens_pass = lens_pass_r;
  assign o_lens_ok   = lens_ok_r;
  assign o_footprint = check_fp_r;
  assign o_lens_ex   = lens_ex_r;
  assign o_lens_ey   = lens_ey_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_check_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_done |-> check_valid)
  else $error("stream %0d: check result not aligned", STREAM);

  a_lens_done_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lens_relaunch |-> lens_done)
  else $error("stream %0d: table check not done within its cycles", STREAM);

  a_footprint_of_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_confirm && !i_src.lens_en
                   |-> check_fp_r == FP_W'(kv_cache_pkg::footprint_ways(i_src.format,
                                                                       i_active.scale_x,
                                                                       i_active.scale_y)))
  else $error("stream %0d: F of the check differs from that of the applied bank", STREAM);

  a_relaunch_same_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lens_relaunch && !i_restart |-> i_launch_use_pending == i_use_pending)
  else $error("stream %0d: second check pass on another bank", STREAM);

  a_footprint_of_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_confirm && i_src.lens_en |-> check_fp_r == lens_fp_r)
  else $error("stream %0d: F of the check differs from that of the table check", STREAM);

  a_lens_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_confirm && i_src.lens_en |-> lens_pass_r && lens_ok_r)
  else $error("stream %0d: frame with the table begins without its table check", STREAM);
`endif

endmodule
