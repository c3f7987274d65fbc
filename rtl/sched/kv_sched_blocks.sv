// Block sequencing of one stream: dispatch, walk, issue, retirement and writes in band order.
module kv_sched_blocks
  import kv_pkg::*;
  import kv_sched_pkg::*;
#(
    parameter int STREAM = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // frame control
    input  logic                 i_confirm,
    input  logic [OUT_DIM_W-1:0] i_out_w,
    input  logic [OUT_DIM_W-1:0] i_out_h,
    input  logic                 i_frame_start,
    input  logic                 i_running,
    input  logic                 i_draining,
    input  logic                 i_drop,
    input  logic                 i_drain_end,
    input  logic                 i_hold,
    output logic                 o_done,
    output logic                 o_all_retired,

    // vertex rows of the frame, stored in row order
    input logic              i_vrow_done,
    input logic [VROW_W-1:0] i_vrow,
    input logic              i_right_first, // right end higher in the source

    // planner
    output logic                   o_plan_request,
    output block_t                 o_plan_block,
    input  logic                   i_plan_take,
    input  logic                   i_walk_done,
    input  logic   [    SEQ_W-1:0] i_walk_done_seq,
    input  logic   [LOOKAHEAD-1:0] i_fill_busy,

    // execute and cache
    output logic                 o_head_ready,
    output logic                 o_head_filling,     // walked, waits only for fills
    output block_t               o_head_block,
    output logic   [BEATS_W-1:0] o_exec_beats,       // issued and not retired
    input  logic                 i_issue_take,
    input  logic                 i_read_done,
    input  logic   [  SEQ_W-1:0] i_read_done_seq,
    input  logic                 i_blk_written,
    input  logic   [  SEQ_W-1:0] i_blk_written_seq,
    output logic   [  SEQ_W-1:0] o_retired_seq,
    output logic   [ VROW_W-1:0] o_mesh_free
);

  // BLOCK POINTERS
  logic       [    SEQ_W-1:0] dispatch_seq_r;
  logic       [    SEQ_W-1:0] issue_seq_r;
  logic       [    SEQ_W-1:0] retire_seq_r;
  logic       [    SEQ_W-1:0] written_seq_r;
  raster_t                    dispatch_pos_r;
  block_pos_t                 issue_pos_r;
  block_pos_t                 retire_pos_r;
  logic                       dispatch_done_r;
  logic       [LOOKAHEAD-1:0] walked_r;
  logic       [ CELL_H_W-1:0] retire_offset_r;
  logic       [   VROW_W-1:0] retire_vrow_r;

  // BLOCK GEOMETRY
  // The frame geometry is taken once, in the confirm cycle, when the active bank
  // already holds the bank of the frame.
  logic       [     BX_W-1:0] bx_last;
  logic       [     BY_W-1:0] by_last;
  logic       [ CELL_H_W-1:0] cell_h;
  logic       [   COLS_W-1:0] edge_cols;
  logic       [   ROWS_W-1:0] edge_rows;
  logic       [  BEATS_W-1:0] corner_beats;

  logic       [   COLS_W-1:0] frame_cols;
  logic       [   ROWS_W-1:0] frame_rows;

  assign frame_cols = edge_quads(i_out_w[$clog2(BLOCK_W)-1:$clog2(PIX_PER_CLK)]);
  assign frame_rows = edge_lines(i_out_h[$clog2(BLOCK_H)-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bx_last      <= '0;
      by_last      <= '0;
      cell_h       <= CELL_H_W'(BLOCK_H);
      edge_cols    <= COLS_W'(QUADS_PER_ROW);
      edge_rows    <= ROWS_W'(BLOCK_H);
      corner_beats <= BEATS_W'(BLOCK_BEATS);
    end else if (i_confirm) begin
      bx_last      <= last_bx(i_out_w);
      by_last      <= last_by(i_out_h);
      cell_h       <= CELL_H_W'((i_out_h + OUT_DIM_W'(15)) >> 4);
      edge_cols    <= frame_cols;
      edge_rows    <= frame_rows;
      corner_beats <= BEATS_W'(frame_cols) * BEATS_W'(frame_rows);
    end
  end

  // Beats of a block: a full block, or one in the last column or band.
  function automatic logic [BEATS_W-1:0] block_beats(input logic [BX_W-1:0] bx,
                                                     input logic [BY_W-1:0] by);
    logic last_col;
    logic last_row;
    last_col = (bx == bx_last);
    last_row = (by == by_last);
    if (last_col && last_row) begin
      return corner_beats;
    end else if (last_col) begin
      return BEATS_W'(edge_cols) * BEATS_W'(BLOCK_H);
    end else if (last_row) begin
      return BEATS_W'(QUADS_PER_ROW) * BEATS_W'(edge_rows);
    end
    return BEATS_W'(BLOCK_BEATS);
  endfunction

  // BAND DIRECTION
  // A band opens once the vertex row below its last output row is stored, and
  // is dispatched from the end that this row shows higher in the source.
  // Rows past the mesh are never written and read only after the last band,
  // so the full index range is kept and those bits stay at their reset value.
  logic [(1<<VROW_W)-1:0] right_first_r;  // by vertex row
  logic [     VROW_W-1:0] rows_seen_r;
  logic [     VROW_W-1:0] band_vrow_r;
  logic [   CELL_H_W-1:0] band_offset_r;  // last output row of the band within its cell
  logic                   band_open_r;
  logic                   band_right_r;  // right to left
  logic                   band_ready;
  logic                   dispatch_take;
  logic                   dispatch_band_last;
  logic                   pointers_move;  // no frame event moves the pointers

  assign pointers_move = !i_drop && !i_frame_start && !i_drain_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      right_first_r <= '0;
      rows_seen_r   <= '0;
    end else if (i_vrow_done && (i_vrow == rows_seen_r)
                 && (rows_seen_r < VROW_W'(MESH_VTX_Y))) begin
      right_first_r[i_vrow] <= i_right_first;
      rows_seen_r           <= rows_seen_r + 1'b1;
    end
  end

  // Cells are at least 16 rows high, so a band moves its last row on by one cell at most.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_confirm) begin
      band_vrow_r   <= VROW_W'(1);
      band_offset_r <= CELL_H_W'(BLOCK_H - 1);
    end else if (dispatch_take && dispatch_band_last) begin
      if ((band_offset_r + CELL_H_W'(BLOCK_H)) >= cell_h) begin
        band_offset_r <= band_offset_r + CELL_H_W'(BLOCK_H) - cell_h;
        band_vrow_r   <= band_vrow_r + 1'b1;
      end else begin
        band_offset_r <= band_offset_r + CELL_H_W'(BLOCK_H);
      end
    end
  end

  always_comb begin
    band_ready = i_running && !band_open_r && !dispatch_done_r && (rows_seen_r > band_vrow_r);
    dispatch_take = i_plan_take && pointers_move;
    dispatch_band_last = band_right_r ? (dispatch_pos_r.bx == '0) : (dispatch_pos_r.bx == bx_last);
  end

  // BLOCK POSITIONS
  // The position of every block in the window is kept by its slot, for the
  // issue and retire pointers. Both are reloaded every cycle from the slot they
  // will point at, and the late takes only select between two reloads.
  block_pos_t              slot_pos_r       [LOOKAHEAD];
  block_pos_t              dispatch_entry;
  block_pos_t              issue_same;
  block_pos_t              issue_step;
  block_pos_t              retire_same;
  block_pos_t              retire_step;
  logic       [SLOT_W-1:0] dispatch_slot;
  logic       [SLOT_W-1:0] issue_slot_step;
  logic       [SLOT_W-1:0] retire_slot_step;

  always_comb begin
    dispatch_entry.bx        = dispatch_pos_r.bx;
    dispatch_entry.by        = dispatch_pos_r.by;
    dispatch_entry.band_last = dispatch_band_last;
    dispatch_slot            = dispatch_seq_r[SLOT_W-1:0];
    issue_slot_step          = issue_seq_r[SLOT_W-1:0] + 1'b1;
    retire_slot_step         = retire_seq_r[SLOT_W-1:0] + 1'b1;

    issue_same               = slot_pos_r[issue_seq_r[SLOT_W-1:0]];
    issue_step               = slot_pos_r[issue_slot_step];
    retire_same              = slot_pos_r[retire_seq_r[SLOT_W-1:0]];
    retire_step              = slot_pos_r[retire_slot_step];
    if (dispatch_take) begin
      if (dispatch_slot == issue_seq_r[SLOT_W-1:0]) begin
        issue_same = dispatch_entry;
      end
      if (dispatch_slot == issue_slot_step) begin
        issue_step = dispatch_entry;
      end
      if (dispatch_slot == retire_seq_r[SLOT_W-1:0]) begin
        retire_same = dispatch_entry;
      end
      if (dispatch_slot == retire_slot_step) begin
        retire_step = dispatch_entry;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < LOOKAHEAD; k++) begin
        slot_pos_r[k] <= '0;
      end
    end else if (dispatch_take) begin
      slot_pos_r[dispatch_slot] <= dispatch_entry;
    end
  end

  // BLOCK FLOW
  logic [INFLIGHT_W-1:0] inflight;
  logic [INFLIGHT_W-1:0] issued_span;
  logic [ LOOKAHEAD-1:0] fill_mask;
  logic                  head_valid;
  logic                  walk_in_window;
  logic                  walk_done_r;
  logic                  read_done_r;
  logic [     SEQ_W-1:0] read_seq_r;
  logic                  written_r;
  logic [     SEQ_W-1:0] written_in_seq_r;
  logic [     SEQ_W-1:0] walk_seq_r;
  logic [ LOOKAHEAD-1:0] fill_busy_r;
  logic                  retire_take;
  logic                  written_take;
  logic                  done_now;
  logic [    SLOT_W-1:0] slot_offset;

  always_comb begin
    inflight    = INFLIGHT_W'(dispatch_seq_r - retire_seq_r);
    issued_span = INFLIGHT_W'(issue_seq_r - retire_seq_r);
    for (int k = 0; k < LOOKAHEAD; k++) begin
      slot_offset  = SLOT_W'(k) - retire_seq_r[SLOT_W-1:0];
      fill_mask[k] = INFLIGHT_W'(slot_offset) <= issued_span;
    end
    head_valid = issue_seq_r != dispatch_seq_r;
    walk_in_window = (walk_seq_r - issue_seq_r) < (dispatch_seq_r - issue_seq_r);
    retire_take = (i_running || i_draining) && read_done_r
        && (read_seq_r == retire_seq_r)
        && (retire_seq_r != issue_seq_r);
    written_take = i_running && written_r && (written_in_seq_r == written_seq_r)
        && (written_seq_r != issue_seq_r);
    done_now = written_take && dispatch_done_r && (SEQ_W'(written_seq_r + 1'b1) == dispatch_seq_r);
  end

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dispatch_seq_r  <= '0;
      issue_seq_r     <= '0;
      retire_seq_r    <= '0;
      written_seq_r   <= '0;
      dispatch_pos_r  <= '0;
      dispatch_done_r <= 1'b1;
      band_open_r     <= 1'b0;
      band_right_r    <= 1'b0;
      walked_r        <= '0;
    end else if (i_drop) begin
      issue_seq_r     <= dispatch_seq_r;
      dispatch_done_r <= 1'b1;
      band_open_r     <= 1'b0;
      walked_r        <= '0;
    end else if (i_frame_start) begin
      // Nothing is dispatched in the first running cycle, so the positions restart here.
      dispatch_pos_r  <= '0;
      dispatch_done_r <= 1'b0;
      band_open_r     <= 1'b0;
      walked_r        <= '0;
    end else if (i_drain_end) begin
      // Blocks still in execute have had DRAIN_MIN cycles to finish their
      // lookups, so everything dispatched now counts as retired and its pins die.
      retire_seq_r  <= dispatch_seq_r;
      written_seq_r <= dispatch_seq_r;
    end else begin
      if (band_ready) begin
        band_open_r       <= 1'b1;
        band_right_r      <= right_first_r[band_vrow_r];
        dispatch_pos_r.bx <= right_first_r[band_vrow_r] ? bx_last : '0;
      end
      if (i_plan_take) begin
        dispatch_seq_r <= dispatch_seq_r + 1'b1;
        walked_r[dispatch_seq_r[SLOT_W-1:0]] <= 1'b0;
        if (dispatch_band_last) begin
          band_open_r       <= 1'b0;
          dispatch_pos_r.by <= dispatch_pos_r.by + 1'b1;
          if (dispatch_pos_r.by == by_last) begin
            dispatch_done_r <= 1'b1;
          end
        end else if (band_right_r) begin
          dispatch_pos_r.bx <= dispatch_pos_r.bx - 1'b1;
        end else begin
          dispatch_pos_r.bx <= dispatch_pos_r.bx + 1'b1;
        end
      end
      if (i_running && walk_done_r && walk_in_window) begin
        walked_r[walk_seq_r[SLOT_W-1:0]] <= 1'b1;
      end
      if (i_issue_take) begin
        issue_seq_r <= issue_seq_r + 1'b1;
      end
      if (retire_take) begin
        retire_seq_r <= retire_seq_r + 1'b1;
      end
      if (written_take) begin
        written_seq_r <= written_seq_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_pos_r  <= '0;
      retire_pos_r <= '0;
    end else begin
      issue_pos_r  <= (i_issue_take && pointers_move) ? issue_step : issue_same;
      retire_pos_r <= (retire_take && pointers_move) ? retire_step : retire_same;
    end
  end

  // MESH ROW OF THE OLDEST BLOCK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_confirm) begin
      retire_offset_r <= '0;
      retire_vrow_r   <= '0;
    end else if (retire_take && !i_drop && retire_pos_r.band_last) begin
      if ((retire_offset_r + CELL_H_W'(BLOCK_H)) >= cell_h) begin
        retire_offset_r <= retire_offset_r + CELL_H_W'(BLOCK_H) - cell_h;
        retire_vrow_r   <= retire_vrow_r + 1'b1;
      end else begin
        retire_offset_r <= retire_offset_r + CELL_H_W'(BLOCK_H);
      end
    end
  end

  // EXECUTE BEATS
  // Beats of the blocks issued and not yet retired, the offer included. A drop
  // clears them at once, because execute discards the stream's blocks. Both sums
  // are formed from flops, so the late issue only selects between them.
  logic [BEATS_W-1:0] exec_beats_r;
  logic [BEATS_W-1:0] beats_kept;
  logic [BEATS_W-1:0] beats_issued;

  always_comb begin
    beats_kept = exec_beats_r - (retire_take ? block_beats(retire_pos_r.bx, retire_pos_r.by) : '0);
    beats_issued = beats_kept + block_beats(issue_pos_r.bx, issue_pos_r.by);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_running || i_drop) begin
      exec_beats_r <= '0;
    end else begin
      exec_beats_r <= i_issue_take ? beats_issued : beats_kept;
    end
  end

  // WALK AND FILL INPUTS
  // Both are registered, so a block is ready from the second cycle after its walk
  // is done and is judged by the fill flags of the previous cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_done_r      <= 1'b0;
      walk_seq_r       <= '0;
      fill_busy_r      <= '0;
      read_done_r      <= 1'b0;
      read_seq_r       <= '0;
      written_r        <= 1'b0;
      written_in_seq_r <= '0;
    end else begin
      read_done_r      <= i_read_done;
      read_seq_r       <= i_read_done ? i_read_done_seq : read_seq_r;
      written_r        <= i_blk_written;
      written_in_seq_r <= i_blk_written ? i_blk_written_seq : written_in_seq_r;
      walk_done_r      <= i_walk_done;
      walk_seq_r       <= i_walk_done ? i_walk_done_seq : walk_seq_r;
      fill_busy_r      <= i_fill_busy;
    end
  end

  // OUTPUTS
  always_comb begin
    o_plan_request = i_running && band_open_r && !dispatch_done_r
        && (inflight < INFLIGHT_W'(LOOKAHEAD)) && !i_hold;
    o_plan_block.stream = STREAM_W'(STREAM);
    o_plan_block.seq = dispatch_seq_r;
    o_plan_block.bx = dispatch_pos_r.bx;
    o_plan_block.by = dispatch_pos_r.by;

    o_head_ready = i_running && head_valid && walked_r[issue_seq_r[SLOT_W-1:0]]
        && ((fill_busy_r & fill_mask) == '0) && !i_hold;
    o_head_filling = i_running && head_valid && walked_r[issue_seq_r[SLOT_W-1:0]]
        && ((fill_busy_r & fill_mask) != '0) && !i_hold;
    o_head_block.stream = STREAM_W'(STREAM);
    o_head_block.seq = issue_seq_r;
    o_head_block.bx = issue_pos_r.bx;
    o_head_block.by = issue_pos_r.by;
  end

  assign o_done        = done_now;
  assign o_all_retired = dispatch_done_r && (retire_seq_r == dispatch_seq_r);
  assign o_retired_seq = retire_seq_r;
  assign o_mesh_free   = retire_vrow_r;
  assign o_exec_beats  = exec_beats_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight <= INFLIGHT_W'(LOOKAHEAD))
  else $error("stream %0d: more than %0d blocks in flight", STREAM, LOOKAHEAD);

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   SEQ_W'(issue_seq_r - retire_seq_r) <= SEQ_W'(dispatch_seq_r - retire_seq_r))
  else $error("stream %0d: block pointers out of order", STREAM);

  a_read_done_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_running && read_done_r && (SEQ_W'(read_seq_r - retire_seq_r) < SEQ_W'(issue_seq_r - retire_seq_r))
    |-> retire_take)
  else $error("stream %0d: read done of block %0d, expected %0d", STREAM, read_seq_r, retire_seq_r);

  a_written_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_running && written_r |-> written_take)
  else
    $error("stream %0d: block %0d written, expected %0d", STREAM, written_in_seq_r, written_seq_r);

  a_walk_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_running && walk_done_r |-> walk_in_window)
  else $error("stream %0d: walk done for a block not dispatched", STREAM);

  a_issue_only_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_take |-> o_head_ready)
  else $error("stream %0d: issue of a block that is not ready", STREAM);

  a_ready_or_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_head_ready && o_head_filling))
  else $error("stream %0d: head both ready and waiting for fills", STREAM);

  a_beats_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   exec_beats_r <= BEATS_W'(issued_span) * BEATS_W'(BLOCK_BEATS))
  else
    $error(
        "stream %0d: %0d execute beats for %0d issued blocks", STREAM, exec_beats_r, issued_span
    );

  a_band_row_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_plan_take |-> rows_seen_r > band_vrow_r)
  else $error("stream %0d: band %0d dispatched before its vertex row", STREAM, dispatch_pos_r.by);

  a_band_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_running && !dispatch_done_r |-> band_vrow_r < VROW_W'(MESH_VTX_Y))
  else $error("stream %0d: band needs vertex row %0d", STREAM, band_vrow_r);

  a_vrow_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_running && i_vrow_done && !i_frame_start |-> i_vrow == rows_seen_r)
  else $error("stream %0d: vertex row %0d stored, expected %0d", STREAM, i_vrow, rows_seen_r);

  a_issue_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   head_valid |-> issue_pos_r == slot_pos_r[issue_seq_r[SLOT_W-1:0]])
  else $error("stream %0d: issue position differs from its slot", STREAM);

  a_retire_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (retire_seq_r != dispatch_seq_r)
                   |-> retire_pos_r == slot_pos_r[retire_seq_r[SLOT_W-1:0]])
  else $error("stream %0d: retire position differs from its slot", STREAM);

  a_plan_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_plan_take |-> o_plan_request)
  else $error("stream %0d: dispatch without a request", STREAM);
`endif

endmodule
