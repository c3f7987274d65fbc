// Lens table window of the register block: write index, sweep stretch and the table write port.
module kv_regs_lens
  import kv_pkg::*;
  import kv_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // register writes
    input logic [  WORD_W-1:0] i_wdata,
    input logic [  STRB_W-1:0] i_strb,
    input logic [SOURCE_W-1:0] i_sel,                       // source of the window word
    input logic                i_write_index[NUM_SOURCES],
    input logic                i_write_data [NUM_SOURCES],

    // shadow table bank
    input logic [LENS_BANK_W-1:0] i_shadow[NUM_SOURCES],
    input logic                   i_commit[NUM_SOURCES],  // source settings committed
    input logic                   i_take  [NUM_SOURCES],  // a new shadow bank is taken

    output logic          [LENS_INDEX_W-1:0] o_index   [NUM_SOURCES],
    output logic                             o_written [NUM_SOURCES],
    output logic                             o_complete[NUM_SOURCES],
    output lens_stretch_t                    o_stretch [NUM_SOURCES],
    output logic                             o_wr_valid,
    output lens_wr_t                         o_wr
);

  localparam int LENS_LAST = LENS_WORDS - 1;
  localparam int LENS_LINE = LENS_GRID_X;

  logic          [LENS_INDEX_W-1:0] lens_index_r    [NUM_SOURCES];
  logic                             lens_written_r  [NUM_SOURCES];
  logic                             lens_complete_r [NUM_SOURCES];
  logic                             lens_sweep_r    [NUM_SOURCES];
  logic          [             5:0] lens_col_r      [NUM_SOURCES];
  lens_stretch_t                    lens_stretch_r  [NUM_SOURCES];
  lens_word_t                       lens_line_r     [NUM_SOURCES] [LENS_LINE];  // last 33 words
  lens_stretch_t                    lens_stretch_nxt[NUM_SOURCES];
  logic                             lens_wr_valid_r;
  lens_wr_t                         lens_wr_r;

  // STRETCH OF THE SWEEP
  // The difference of two Q10.5 words is at most 0xFFFF in size, so the
  // 16-bit field never saturates.
  function automatic logic [LENS_STRETCH_W-1:0] stretch_max(
      input logic [LENS_STRETCH_W-1:0] old_max, input logic signed [LENS_OFF_W-1:0] a,
      input logic signed [LENS_OFF_W-1:0] b);
    logic signed [      LENS_OFF_W:0] diff;
    logic        [LENS_STRETCH_W-1:0] size;
    diff = (LENS_OFF_W + 1)'(a) - (LENS_OFF_W + 1)'(b);
    size = LENS_STRETCH_W'((diff < 0) ? -diff : diff);
    return (size > old_max) ? size : old_max;
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      lens_word_t word;
      lens_word_t left;
      lens_word_t above;
      word = lens_word_t'(i_wdata);
      left = lens_line_r[s][0];
      above = lens_line_r[s][LENS_LINE-1];
      lens_stretch_nxt[s] = lens_stretch_r[s];
      if (lens_col_r[s] != '0) begin
        lens_stretch_nxt[s].xx = stretch_max(lens_stretch_r[s].xx, word.dx, left.dx);
        lens_stretch_nxt[s].yx = stretch_max(lens_stretch_r[s].yx, word.dy, left.dy);
      end
      if (int'(lens_index_r[s]) >= LENS_GRID_X) begin
        lens_stretch_nxt[s].xy = stretch_max(lens_stretch_r[s].xy, word.dx, above.dx);
        lens_stretch_nxt[s].yy = stretch_max(lens_stretch_r[s].yy, word.dy, above.dy);
      end
    end
  end

  // WINDOW REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        lens_index_r[s]    <= '0;
        lens_written_r[s]  <= 1'b0;
        lens_complete_r[s] <= 1'b0;
        lens_sweep_r[s]    <= 1'b1;
        lens_col_r[s]      <= '0;
        lens_stretch_r[s]  <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (i_write_index[s]) begin
          lens_index_r[s] <= LENS_INDEX_W'(merge_lanes(WORD_W'(lens_index_r[s]), i_wdata, i_strb));
          lens_sweep_r[s] <= (merge_lanes(
              WORD_W'(lens_index_r[s]), i_wdata, i_strb
          ) [LENS_INDEX_W-1:0] == '0);
          lens_col_r[s] <= '0;
          lens_complete_r[s] <= 1'b0;
          lens_stretch_r[s] <= '0;
        end

        if (i_write_data[s]) begin
          lens_index_r[s]   <= lens_index_r[s] + 1'b1;
          lens_written_r[s] <= 1'b1;
          lens_col_r[s]     <= (int'(lens_col_r[s]) == LENS_GRID_X - 1) ? '0 : lens_col_r[s] + 1'b1;
          if (lens_sweep_r[s]) begin
            lens_stretch_r[s] <= lens_stretch_nxt[s];
            if (int'(lens_index_r[s]) == LENS_LAST) begin
              lens_complete_r[s] <= 1'b1;
            end
          end
        end

        // A commit of a written table hands the bank over.
        if (i_commit[s] && lens_written_r[s]) begin
          lens_written_r[s]  <= 1'b0;
          lens_index_r[s]    <= '0;
          lens_complete_r[s] <= 1'b0;
          lens_stretch_r[s]  <= '0;
          lens_sweep_r[s]    <= 1'b0;
        end

        // Taking a new shadow table bank starts a sweep.
        if (i_take[s]) begin
          lens_index_r[s]    <= '0;
          lens_sweep_r[s]    <= 1'b1;
          lens_col_r[s]      <= '0;
          lens_complete_r[s] <= 1'b0;
          lens_stretch_r[s]  <= '0;
        end
      end
    end
  end

  // The line of the last 33 words gives the neighbours above and to the left.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (i_write_data[s]) begin
        lens_line_r[s][0] <= lens_word_t'(i_wdata);
        for (int k = 1; k < LENS_LINE; k++) begin
          lens_line_r[s][k] <= lens_line_r[s][k-1];
        end
      end
    end
  end

  // TABLE WRITE PORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lens_wr_valid_r <= 1'b0;
    end else begin
      lens_wr_valid_r <= 1'b0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (i_write_data[s]) begin
          lens_wr_valid_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lens_wr_r.source <= i_sel;
    lens_wr_r.bank   <= i_shadow[i_sel];
    lens_wr_r.index  <= lens_index_r[i_sel];
    lens_wr_r.data   <= lens_word_t'(i_wdata);
  end

  // OUTPUTS
  assign o_index    = lens_index_r;
  assign o_written  = lens_written_r;
  assign o_complete = lens_complete_r;
  assign o_stretch  = lens_stretch_r;
  assign o_wr_valid = lens_wr_valid_r;
  assign o_wr       = lens_wr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source_checks
    a_write_in_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_data[s] |-> (int'(lens_index_r[s]) <= LENS_LAST));
  end
`endif

endmodule
