// Check counts, the closing line and block beat positions shared by unit testbenches.
package tb_unit_pkg;

  import kv_pkg::*;

  // CHECK TALLY
  class tb_tally;
    int passed;
    int failed;
    int shown;  // failures reported, every one where 0

    function new(int shown = 0);
      this.passed = 0;
      this.failed = 0;
      this.shown  = shown;
    endfunction

    function void check(bit ok, string message);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (shown == 0 || failed <= shown) $error("%s", message);
      end
    endfunction

    // The test runner reads the closing line, and a test with no check passed fails.
    function void close(string name);
      $display("%s: %0d passed, %0d failed", name, passed, failed);
      if (failed > 0 || passed == 0) $fatal(1, "%s failed", name);
      $finish;
    endfunction
  endclass

  // BLOCK BEATS
  // Position fields of beat index of a block whose luma rows hold quads quads each.
  function automatic beat_meta_t block_beat(int stream, int seq, int bx, int by, int quads,
                                            int rows, int index);
    beat_meta_t meta;
    meta.stream = STREAM_W'(stream);
    meta.seq = SEQ_W'(seq);
    meta.bx = BX_W'(bx);
    meta.by = BY_W'(by);
    meta.row = 4'(index / quads);
    meta.quad = 5'(index % quads);
    meta.crow = 3'(index / (2 * quads));
    meta.ccol = 6'(index % (2 * quads));
    meta.row_last = ((index % quads) == quads - 1);
    meta.crow_last = ((index % (2 * quads)) == 2 * quads - 1);
    meta.block_last = (index == quads * rows - 1);
    return meta;
  endfunction

  // Beats with the position fields set, in the order of beat_meta_t, and the rest zero.
  function automatic coord_beat_t coord_beat(beat_meta_t meta);
    coord_beat_t beat;
    beat = '0;
    {beat.stream, beat.seq, beat.bx, beat.by, beat.row, beat.quad, beat.crow, beat.ccol,
     beat.row_last, beat.crow_last, beat.block_last} = meta;
    return beat;
  endfunction

  function automatic pix_beat_t pix_beat(beat_meta_t meta);
    pix_beat_t beat;
    beat = '0;
    {beat.stream, beat.seq, beat.bx, beat.by, beat.row, beat.quad, beat.crow, beat.ccol,
     beat.row_last, beat.crow_last, beat.block_last} = meta;
    return beat;
  endfunction

endpackage
