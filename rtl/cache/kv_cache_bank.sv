// One cache bank: tag and data RAMs, line state and pseudo-LRU of 48 sets.
module kv_cache_bank
  import kv_pkg::*;
  import kv_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tag read of a lookup
    input logic                  i_lk_valid,
    input logic      [SET_W-1:0] i_lk_set,
    input line_tag_t             i_lk_tag,

    // decision stage
    input  logic [CACHE_WAYS-1:0]            i_s1_mask,
    output logic [     SET_W-1:0]            o_s1_set,
    output logic [TAG_WORD_W-1:0]            o_s1_word,
    output logic [CACHE_WAYS-1:0]            o_s1_match,
    output logic [CACHE_WAYS-1:0]            o_s1_valid,
    output logic [CACHE_WAYS-1:0]            o_s1_pending,
    output logic [CACHE_WAYS-1:0]            o_s1_pin,
    output logic [CACHE_WAYS-1:0][SEQ_W-1:0] o_s1_pin_seq,
    output logic [    PLRU_W-1:0]            o_s1_plru,

    // decision of a prefetch lookup, two cycles after its set left the decision stage
    input logic              i_upd_valid,
    input logic [ SET_W-1:0] i_upd_set,
    input logic              i_upd_alloc,
    input logic [ WAY_W-1:0] i_upd_way,
    input logic [ SEQ_W-1:0] i_upd_seq,
    input logic [PLRU_W-1:0] i_upd_plru,

    // tag write after an allocation
    input logic                  i_tag_wr_valid,
    input logic [     SET_W-1:0] i_tag_wr_set,
    input logic [TAG_WORD_W-1:0] i_tag_wr_word,

    // data read of an execute hit
    input  logic                   i_data_rd_valid,
    input  logic [LINE_ADDR_W-1:0] i_data_rd_addr,
    output logic [     LINE_W-1:0] o_data,

    // fill
    input logic              i_fill_valid,
    input logic              i_fill_error,
    input logic [ SET_W-1:0] i_fill_set,
    input logic [ WAY_W-1:0] i_fill_way,
    input logic [LINE_W-1:0] i_fill_data,

    // invalidation and pin sweep
    input logic [CACHE_WAYS-1:0]            i_inv_ways,
    input logic [     SET_W-1:0]            i_sweep_set,
    input logic [CACHE_WAYS-1:0]            i_way_owned,
    input logic [CACHE_WAYS-1:0][SEQ_W-1:0] i_way_retired
);

  // LINE STATE
  logic [CACHE_WAYS-1:0] valid_r[SETS_PER_BANK];
  logic [CACHE_WAYS-1:0] pending_r[SETS_PER_BANK];
  logic [CACHE_WAYS-1:0] pin_r[SETS_PER_BANK];
  logic [CACHE_WAYS-1:0][SEQ_W-1:0] pin_seq_r[SETS_PER_BANK];
  logic [PLRU_W-1:0] plru_r[SETS_PER_BANK];

  logic [SET_W-1:0] s1_set_r;
  logic s1_busy_r;  // a lookup is in the decision stage
  line_tag_t s1_tag_r;
  logic [TAG_WORD_W-1:0] tag_rdata;
  logic [CACHE_WAYS-1:0] sweep_dead;
  logic data_write;

  // TAG RAM
  kv_ram_sp #(
      .WIDTH(TAG_WORD_W),
      .DEPTH(SETS_PER_BANK)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (i_lk_valid || i_tag_wr_valid)),
      .i_we   (i_tag_wr_valid),
      .i_addr (i_tag_wr_valid ? i_tag_wr_set : i_lk_set),
      .i_wdata(i_tag_wr_word),
      .o_rdata(tag_rdata)
  );

  // The set and tag are taken in every cycle, so the late lookup valid does
  // not enable them; they are used only while s1_busy_r is set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_set_r  <= '0;
      s1_busy_r <= 1'b0;
    end else begin
      s1_busy_r <= i_lk_valid;
      s1_set_r  <= i_lk_set;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r <= i_lk_tag;
  end

  // DECISION STAGE READ
  // The word of an allocation decided one cycle earlier is written in this
  // cycle, after this lookup read the RAM, so it is taken from the write port.
  assign o_s1_set  = s1_set_r;
  assign o_s1_word = (i_tag_wr_valid && (i_tag_wr_set == s1_set_r)) ? i_tag_wr_word : tag_rdata;

  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      o_s1_match[w] = i_s1_mask[w] && o_s1_valid[w] &&
          (o_s1_word[w*ENTRY_W+MSHR_W+:$bits(line_tag_t)] == s1_tag_r);
    end
  end

  // The set index can name more sets than a bank has. The set hash never names
  // one past them, and such a set reads as empty rather than as an undefined word.
  assign o_s1_valid   = (s1_set_r < SET_W'(SETS_PER_BANK)) ? valid_r[s1_set_r] : '0;
  assign o_s1_pending = (s1_set_r < SET_W'(SETS_PER_BANK)) ? pending_r[s1_set_r] : '0;
  assign o_s1_pin     = (s1_set_r < SET_W'(SETS_PER_BANK)) ? pin_r[s1_set_r] : '0;
  assign o_s1_pin_seq = (s1_set_r < SET_W'(SETS_PER_BANK)) ? pin_seq_r[s1_set_r] : '0;
  assign o_s1_plru    = (s1_set_r < SET_W'(SETS_PER_BANK)) ? plru_r[s1_set_r] : '0;

  // DATA RAM
  assign data_write   = i_fill_valid && !i_fill_error;

  kv_ram_sp #(
      .WIDTH(LINE_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (i_data_rd_valid || data_write)),
      .i_we   (data_write),
      .i_addr (data_write ? {i_fill_set, i_fill_way} : i_data_rd_addr),
      .i_wdata(i_fill_data),
      .o_rdata(o_data)
  );

  // PIN SWEEP
  // The sweep counter wraps at the last set, and the guard only defines the
  // values it never takes.
  logic [CACHE_WAYS-1:0]            sweep_pin;
  logic [CACHE_WAYS-1:0][SEQ_W-1:0] sweep_pin_seq;

  assign sweep_pin     = (i_sweep_set < SET_W'(SETS_PER_BANK)) ? pin_r[i_sweep_set] : '0;
  assign sweep_pin_seq = (i_sweep_set < SET_W'(SETS_PER_BANK)) ? pin_seq_r[i_sweep_set] : '0;

  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      sweep_dead[w] = sweep_pin[w] &&
          (!i_way_owned[w] || !seq_live(sweep_pin_seq[w], i_way_retired[w]));
    end
  end

  // STATE UPDATE
  // Later assignments win: sweep, decision, fill, invalidation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        valid_r[s]   <= '0;
        pending_r[s] <= '0;
        pin_r[s]     <= '0;
        plru_r[s]    <= '0;
      end
    end else begin
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          if ((SET_W'(s) == i_sweep_set) && sweep_dead[w]) begin
            pin_r[s][w] <= 1'b0;
          end

          if (i_upd_valid && (SET_W'(s) == i_upd_set) && (WAY_W'(w) == i_upd_way)) begin
            pin_r[s][w] <= 1'b1;
            if (i_upd_alloc) begin
              valid_r[s][w]   <= 1'b1;
              pending_r[s][w] <= 1'b1;
            end
          end

          if (i_fill_valid && (SET_W'(s) == i_fill_set) && (WAY_W'(w) == i_fill_way)) begin
            pending_r[s][w] <= 1'b0;
            if (i_fill_error) begin
              valid_r[s][w] <= 1'b0;
              pin_r[s][w]   <= 1'b0;
            end
          end

          if (i_inv_ways[w]) begin
            valid_r[s][w]   <= 1'b0;
            pending_r[s][w] <= 1'b0;
            pin_r[s][w]     <= 1'b0;
          end
        end

        if (i_upd_valid && (SET_W'(s) == i_upd_set)) begin
          plru_r[s] <= i_upd_plru;
        end
      end
    end
  end

  // Pin numbers carry no control meaning without their pin bit.
  always_ff @(posedge i_clk) begin
    if (i_upd_valid) begin
      pin_seq_r[i_upd_set][i_upd_way] <= i_upd_seq;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tag_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lk_valid && i_tag_wr_valid));
  a_data_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_data_rd_valid && data_write));
  a_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_busy_r |-> s1_set_r < SET_W'(SETS_PER_BANK));
  a_sweep_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_set < SET_W'(SETS_PER_BANK));
  a_match_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_busy_r |-> $onehot0(o_s1_match));
  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> pending_r[i_fill_set][i_fill_way]);
  a_alloc_free_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid && i_upd_alloc |-> !pending_r[i_upd_set][i_upd_way]);
  function automatic logic pending_valid();
    for (int s = 0; s < SETS_PER_BANK; s++) begin
      if ((pending_r[s] & ~valid_r[s]) != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_pending_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_valid());
`endif

endmodule
