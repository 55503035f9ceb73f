package trg_flat_pkg;
  import trg_pkg::*;

  localparam int CFG_W = $bits(word_cfg_t);

  // widths of the interface bundles, in the field order of the wrappers
  function automatic int word_bits(int lanes, int width);
    return 5 + SEQ_W + CFG_W + 2 * lanes * 2 * width + lanes + 2 * nslot(lanes) * (2 + MAG_W);
  endfunction

  function automatic int pilot_bits(int lanes);
    return 4 + SEQ_W + CFG_W + nslot(lanes) * (1 + 8 + 2 * 2 * SYM_W + 2 * 2 + 2 * CS_W);
  endfunction

  function automatic int est_bits(int lanes);
    return 1 + SEQ_W + nslot(lanes) * (2 + 2 * PH_W + 10 + 2 * MAG_W);
  endfunction

  localparam int SLOPE_BITS = 1 + SEQ_W + CFG_W + SLOPE_W;

  function automatic int fine_bits(int lanes);
    return 2 * lanes * IDX_W + 2 * nslot(lanes) * 2;
  endfunction

  function automatic int quad_bits(int lanes);
    return 2 * lanes * 2 + 2;
  endfunction
endpackage
