// Mesh coordinate interpolation of the interface rule for the coordinate and planner testbenches.
package coord_model_pkg;
  import kv_pkg::*;

  // CELL SIZES
  function automatic int cell_w_of_out(int unsigned out_w);
    return (out_w + 31) >> 5;
  endfunction

  function automatic int cell_h_of_out(int unsigned out_h);
    return (out_h + 15) >> 4;
  endfunction

  function automatic longint recip_of(int size);
    return ((longint'(1) << 20) + size / 2) / size;
  endfunction

  // WEIGHTS
  function automatic longint luma_weight(int offset, longint recip);
    return (longint'(offset) * recip + 128) >>> 8;
  endfunction

  // Chroma pairs are sited half a luma row down.
  function automatic longint chroma_weight(int offset, longint recip);
    return ((2 * longint'(offset) + 1) * recip + 256) >>> 9;
  endfunction

  // Cell (i, j) of output pixel (u, v) and its weights in the cell.
  function automatic void cell_weights(input int u, input int v, input int cell_w,
                                       input int cell_h, input bit chroma, output int i,
                                       output int j, output longint wx, output longint wy);
    i  = u / cell_w;
    j  = v / cell_h;
    wx = luma_weight(u - i * cell_w, recip_of(cell_w));
    wy = chroma ? chroma_weight(v - j * cell_h, recip_of(cell_h))
                : luma_weight(v - j * cell_h, recip_of(cell_h));
  endfunction

  // INTERPOLATION
  // Two-term weights, both products summed before the one rounding shift.
  function automatic longint lerp(longint a, longint b, longint w);
    return a * (4096 - w) + b * w;
  endfunction

  // Vertices (i, j), (i, j + 1), (i + 1, j) and (i + 1, j + 1) of one cell.
  function automatic int bilerp(longint v00, longint v01, longint v10, longint v11, longint wx,
                                longint wy);
    return int'((lerp(lerp(v00, v01, wy), lerp(v10, v11, wy), wx) + (longint'(1) << 23)) >>> 24);
  endfunction

  // MESH RING
  // Slot s of a ring whose lowest row is base holds the row congruent to s.
  function automatic int ring_row(int base, int slot);
    return base + ((slot - base) % MESH_RING + MESH_RING) % MESH_RING;
  endfunction

endpackage
