// Bank admission of one stream: configuration block, handover, held ways and reserve, activation.
module kv_sched_bank
  import kv_pkg::*;
  import kv_sched_pkg::*;
#(
    parameter int STREAM = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // frame control
    input  frame_state_e                i_state,
    input  logic                        i_use_pending,
    input  logic         [SOURCE_W-1:0] i_launch_source,
    input  logic         [   GEN_W-1:0] i_launch_gen,
    input  logic                        i_restart,
    input  logic                        i_begin_lost,     // the begin restarts after its grant
    input  logic                        i_frame_end,      // frame written or drain ended
    input  logic                        i_config_error,
    input  logic                        i_disable_apply,
    output logic                        o_blocked,

    // banks
    input logic                  i_active_enable,
    input logic [CACHE_WAYS-1:0] i_active_ways,
    input logic [MSHR_CNT_W-1:0] i_active_reserve,
    input logic                  i_pending,
    input logic                  i_pend_enable,
    input logic [  SOURCE_W-1:0] i_pend_source,
    input logic [     GEN_W-1:0] i_pend_gen,
    input logic [CACHE_WAYS-1:0] i_pend_ways,
    input logic [MSHR_CNT_W-1:0] i_pend_reserve,

    // activation
    output logic                o_activate,
    output logic [SOURCE_W-1:0] o_activate_src,
    output logic [   GEN_W-1:0] o_activate_gen,

    // other streams
    input  logic [CACHE_WAYS-1:0] i_others_ways,
    input  logic [ RES_SUM_W-1:0] i_others_reserve,
    input  logic [CACHE_WAYS-1:0] i_others_way_claim,
    input  logic [ RES_SUM_W-1:0] i_others_claim,
    input  logic [ RES_SUM_W-1:0] i_others_load,       // larger of held reserve and claim
    output logic                  o_apply_request,
    input  logic                  i_apply_grant,
    output logic                  o_refuse_request,
    input  logic                  i_refuse_grant,
    output logic [CACHE_WAYS-1:0] o_held_ways,
    output logic [MSHR_CNT_W-1:0] o_held_reserve,
    output logic [CACHE_WAYS-1:0] o_way_claim,
    output logic [MSHR_CNT_W-1:0] o_claim
);

  // CONFIGURATION ERROR BLOCK
  // A refused bank blocks events until a new commit of the stream is pending.
  logic                blocked_r;
  logic                blocked_pending_r;
  logic [SOURCE_W-1:0] blocked_source_r;
  logic [   GEN_W-1:0] blocked_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r         <= 1'b0;
      blocked_pending_r <= 1'b0;
      blocked_source_r  <= '0;
      blocked_gen_r     <= '0;
    end else if (i_config_error) begin
      blocked_r         <= 1'b1;
      blocked_pending_r <= i_use_pending;
      blocked_source_r  <= i_launch_source;
      blocked_gen_r     <= i_launch_gen;
    end else if (blocked_r && i_pending && (!blocked_pending_r
        || (i_pend_source != blocked_source_r) || (i_pend_gen != blocked_gen_r))) begin
      blocked_r <= 1'b0;
    end
  end

  assign o_blocked = blocked_r;

  // HANDOVER CHECK
  // The reserve of the bank applied is registered, which keeps the bank ports
  // off the reserve sums. The configuration check takes three cycles and a
  // commit restarts the begin, so in a handover cycle without a restart the
  // register holds the current bank.
  logic [CACHE_WAYS-1:0] new_ways;
  logic [MSHR_CNT_W-1:0] new_reserve_r;
  logic                  ways_free;
  logic                  ways_never;
  logic                  reserve_never;
  logic                  never;
  logic                  handover;
  logic                  fallback;
  logic                  take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_reserve_r <= '0;
    end else begin
      new_reserve_r <= i_use_pending ? i_pend_reserve : i_active_reserve;
    end
  end

  always_comb begin
    handover = (i_state == FS_HANDOVER);
    fallback = i_pending && !i_use_pending;
    new_ways = i_use_pending ? i_pend_ways : i_active_ways;
    ways_free = ((new_ways & i_others_ways) == '0)
        && ((RES_SUM_W'(new_reserve_r) + i_others_reserve) <= RES_SUM_W'(NUM_MSHRS));
    // The other streams keep their way claims and hold at least their reserve
    // claims once each has moved to its next bank, so a bank that meets either
    // can never be met. An old active bank used in place of a newer pending one
    // also counts the reserves held now: several such frames taking turns could
    // otherwise keep a waiting stream out for ever.
    ways_never = (new_ways & i_others_way_claim) != '0;
    reserve_never = (RES_SUM_W'(new_reserve_r) + (fallback ? i_others_load : i_others_claim))
        > RES_SUM_W'(NUM_MSHRS);
    never = ways_never || reserve_never;
    take = handover && i_apply_grant && !i_restart;
  end

  assign o_apply_request  = handover && ways_free && !never && !i_restart;
  assign o_refuse_request = handover && never && !i_restart;

  // ACTIVATION
  // The pulse leaves from a register with the source and generation of the bank
  // it names, which equal those checked. The register block copies its pending
  // bank only if that bank still has them, so a commit that lands before the
  // pulse leaves the active bank alone.
  logic                activate_r;
  logic [SOURCE_W-1:0] activate_src_r;
  logic [   GEN_W-1:0] activate_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      activate_r     <= 1'b0;
      activate_src_r <= '0;
      activate_gen_r <= '0;
    end else begin
      activate_r     <= i_disable_apply || ((i_state == FS_APPLY) && i_use_pending && !i_restart);
      activate_src_r <= i_pend_source;
      activate_gen_r <= i_pend_gen;
    end
  end

  assign o_activate     = activate_r;
  assign o_activate_src = activate_src_r;
  assign o_activate_gen = activate_gen_r;

  // HELD WAYS AND RESERVE
  // Between frames a stream keeps only the ways its next frame can still use.
  // The reserve is held from the grant until the frame is written or its drain
  // ends.
  logic                  idle_like;
  logic                  releasing;
  logic                  claim_none;
  logic                  claim_bank;
  logic [CACHE_WAYS-1:0] keep_ways;
  logic [CACHE_WAYS-1:0] held_ways_r;
  logic [MSHR_CNT_W-1:0] held_reserve_r;
  logic [CACHE_WAYS-1:0] way_claim_r;
  logic [MSHR_CNT_W-1:0] claim_r;

  always_comb begin
    idle_like = (i_state == FS_IDLE) || (i_state == FS_CHECK) || (i_state == FS_LENS) || handover;
    releasing = idle_like || i_frame_end || i_begin_lost;
    if (blocked_r || i_config_error || !i_active_enable) begin
      keep_ways = '0;
    end else if (i_pending) begin
      keep_ways = i_pend_ways;
    end else begin
      keep_ways = '1;
    end
    claim_none = blocked_r || i_config_error || (i_pending && !i_pend_enable);
    claim_bank = handover && !fallback && !i_restart;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_ways_r <= '0;
    end else if (take) begin
      held_ways_r <= new_ways;
    end else if (i_config_error) begin
      held_ways_r <= '0;
    end else if (handover) begin
      held_ways_r <= held_ways_r & keep_ways & new_ways;
    end else if (idle_like) begin
      held_ways_r <= held_ways_r & keep_ways;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_reserve_r <= '0;
    end else if (take) begin
      held_reserve_r <= new_reserve_r;
    end else if (releasing) begin
      held_reserve_r <= '0;
    end
  end

  // CLAIMS
  // The way claim is what the stream holds and will keep, and the reserve claim
  // the least reserve of its next frame. A waiting stream claims the whole bank
  // it applies, so no other begin can take what it waits for. Both drop with a
  // refusal.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      way_claim_r <= '0;
      claim_r     <= '0;
    end else if (claim_none) begin
      way_claim_r <= '0;
      claim_r     <= '0;
    end else if (claim_bank) begin
      way_claim_r <= new_ways;
      claim_r     <= new_reserve_r;
    end else if (!i_active_enable) begin
      way_claim_r <= '0;
      claim_r     <= '0;
    end else begin
      way_claim_r <= held_ways_r & keep_ways;
      if (i_pending && (i_pend_reserve < i_active_reserve)) begin
        claim_r <= i_pend_reserve;
      end else begin
        claim_r <= i_active_reserve;
      end
    end
  end

  assign o_held_ways    = held_ways_r;
  assign o_held_reserve = held_reserve_r;
  assign o_way_claim    = way_claim_r;
  assign o_claim        = claim_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply_grant |-> o_apply_request)
  else $error("stream %0d: handover granted without a request", STREAM);

  a_request_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_apply_request |-> ((new_ways & i_others_ways) == '0))
  else $error("stream %0d: handover requested with a way held by another stream", STREAM);

  a_refuse_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse_grant |-> o_refuse_request)
  else $error("stream %0d: refused without a request", STREAM);

  a_refuse_or_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_refuse_request && o_apply_request))
  else $error("stream %0d: handover both refused and requested", STREAM);

  // Between frames the held ways follow the claim one cycle later, which is
  // what bounds the wait of every stream that is not refused.
  a_idle_holds_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   idle_like && !take && !claim_none |=> (held_ways_r & ~way_claim_r) == '0)
  else $error("stream %0d: holds ways beyond its claim between frames", STREAM);

  a_idle_holds_no_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_state == FS_IDLE) |=> (held_reserve_r == '0))
  else $error("stream %0d: idle stream holds a reserve", STREAM);
`endif

endmodule
