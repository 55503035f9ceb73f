package trg_bps_pkg;

  // slicer error, squared distance of one polarization and of both
  localparam int ERR_W = $clog2(trg_pkg::BPS_ERR_MAX + 1);
  localparam int DIST_W = 2 * ERR_W + 1;
  localparam int CH_W = DIST_W + 1;

  // sums within a 16-lane group and over the longest window of 64 symbols
  localparam int RUN_W = CH_W + 4;
  localparam int SUM_W = CH_W + 6;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [1:0][SUM_W-1:0] pair_t;

  // carry-save add of three terms, sum in [0] and carry in [1]
  function automatic pair_t compress(sum_t a, sum_t b, sum_t c);
    pair_t result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

endpackage
