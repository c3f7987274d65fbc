// Issue arbitration of the AXI read master: row hold, class priority and round robin.
module kv_axi_rd_issue
  import kv_pkg::*;
#(
    parameter  int NUM   = NUM_MSHRS,
    localparam int IDX_W = $clog2(NUM),
    localparam int CNT_W = $clog2(NUM + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_ar_room,              // the address queue takes one more read
    input logic i_preview[NUM_STREAMS],

    // frames
    // Only the running flag of a frame record is read here.
    // verilator lint_off UNUSEDSIGNAL
    input frame_t                 i_frame     [NUM_STREAMS],
    // verilator lint_on UNUSEDSIGNAL
    input logic   [ROW_CNT_W-1:0] i_rows_avail[NUM_STREAMS],

    // list state
    input logic [ STREAM_W-1:0] i_list_stream,
    input logic                 i_list,                      // request listed this cycle
    input logic [ROW_CNT_W-1:0] i_list_need,
    input logic [    CNT_W-1:0] i_queued     [NUM_STREAMS],
    input logic [    IDX_W-1:0] i_issue      [NUM_STREAMS],
    input logic                 i_stale      [NUM_STREAMS],
    input logic                 i_short      [NUM_STREAMS],  // stopped while held

    output logic                o_held         [NUM_STREAMS],
    output logic                o_grant,
    output logic [STREAM_W-1:0] o_grant_stream,
    output logic [   IDX_W-1:0] o_grant_idx,
    output logic                o_grant_discard
);

  logic [ROW_CNT_W-1:0] need_max_r[NUM_STREAMS];
  logic [ STREAM_W-1:0] rr_r;

  // ROWS NOT RELEASED
  // A stream is held while the highest need of the reads listed since its queue
  // was last empty exceeds its rows available. That can hold a read longer than
  // its own row calls for, but nothing is held in normal operation, because the
  // walk sends a line only once its rows are released and the count falls within
  // a frame only after a lost SOF.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        need_max_r[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        if (i_list && (i_list_stream == STREAM_W'(n))) begin
          if ((i_queued[n] == '0) || (i_list_need > need_max_r[n])) begin
            need_max_r[n] <= i_list_need;
          end
        end
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NUM_STREAMS; n++) begin
      o_held[n] = i_frame[n].running && (i_queued[n] != '0) && (need_max_r[n] > i_rows_avail[n]);
    end
  end

  // ISSUE ARBITRATION
  // PREVIEW streams go first; the search starts after the last stream served.
  always_comb begin
    logic found_preview;
    logic found_bulk;
    logic [STREAM_W-1:0] pick_preview;
    logic [STREAM_W-1:0] pick_bulk;
    found_preview = 1'b0;
    found_bulk    = 1'b0;
    pick_preview  = '0;
    pick_bulk     = '0;
    for (int k = 1; k <= NUM_STREAMS; k++) begin
      logic [STREAM_W-1:0] n;
      n = rr_r + STREAM_W'(k);
      if ((i_queued[n] != '0) && !o_held[n]) begin
        if (i_preview[n]) begin
          if (!found_preview) begin
            found_preview = 1'b1;
            pick_preview  = n;
          end
        end else if (!found_bulk) begin
          found_bulk = 1'b1;
          pick_bulk  = n;
        end
      end
    end
    o_grant        = i_enable && (found_preview || found_bulk) && i_ar_room;
    o_grant_stream = found_preview ? pick_preview : pick_bulk;
    o_grant_idx    = i_issue[o_grant_stream];
  end

  // A read of a stale stream, or of a stream that stopped while held, is
  // granted as usual but goes no further.
  assign o_grant_discard = o_grant && (i_stale[o_grant_stream]
      || (!i_frame[o_grant_stream].running && i_short[o_grant_stream]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (o_grant) begin
      rr_r <= o_grant_stream;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_stream_checks
    a_held_not_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant && (o_grant_stream == STREAM_W'(n)) |-> !o_held[n]);
  end
`endif

endmodule
