module trg_bps_lane
  import trg_pkg::*;
  import trg_tables_pkg::*;
  import trg_bps_pkg::*;
#(
    parameter int PHASES = 16
) (
    input  logic                            clk,
    input  logic [2*CSYM_W-1:0]             sym,
    input  fmt_e                            fmt_reduce,
    input  logic                            blind,
    input  fmt_e                            fmt_slice,
    output logic [  PHASES-1:0][       1:0] sign,
    output logic [  PHASES-1:0][DIST_W-1:0] distance
);

  localparam int CENTER = PHASES / 2;
  localparam int KW = BPS_COEF_SHIFT;
  localparam int RW = BPS_RED_W;
  localparam int G = BPS_GRID;
  localparam int ODD_W = RW + KW;
  localparam int PROD_W = RW + KW + 1;
  localparam int ACC_W = PROD_W + 1;
  localparam int V_W = RW + 1;
  localparam int ODDS = 1 << (KW - 1);
  localparam int SHIFT_QAM64 = 6 - G;
  localparam int SHIFT_OTHER = 7 - G;
  localparam int LEVEL_QPSK = 144 >> SHIFT_OTHER;

  typedef logic signed [ODD_W-1:0] odd_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [V_W-1:0] v_t;

  // coefficient magnitudes, m table steps from the zero angle
  function automatic int cos_mag(int m);
    return int'(bps_cos(5'(ZERO_IDX - m)));
  endfunction

  function automatic int sin_mag(int m);
    return -int'(bps_sin(5'(ZERO_IDX - m)));
  endfunction

  function automatic int log2_floor(int value);
    int result;
    result = 0;
    while ((2 << result) <= value) result++;
    return result;
  endfunction

  function automatic int trailing_zeros(int value);
    int result;
    result = 0;
    while (((value >> result) & 1) == 0) result++;
    return result;
  endfunction

  // odd multiple m from a smaller one, m = 2^k + rest or 2^(k+1) - rest
  function automatic int odd_rest(int m);
    int low;
    low = 1 << log2_floor(m);
    return (m - low <= 2 * low - m) ? m - low : 2 * low - m;
  endfunction

  function automatic logic signed [RW-1:0] reduce(logic signed [CSYM_W-1:0] x, int shift);
    logic signed [CSYM_W:0] rounded;
    rounded = (CSYM_W + 1)'(x) + (CSYM_W + 1)'(1 << (shift - 1));
    rounded = rounded >>> shift;
    if (rounded > (CSYM_W + 1)'((1 << (RW - 1)) - 1)) return RW'((1 << (RW - 1)) - 1);
    if (rounded < -(CSYM_W + 1)'(1 << (RW - 1))) return RW'(-(1 << (RW - 1)));
    return rounded[RW-1:0];
  endfunction

  // Slicer levels are the odd multiples of half a grid step, so inside the outer levels the
  // error is the position within the grid step and only the outer bands need a subtraction.
  // Negative values are folded by their ones' complement, which shifts those bands by one.
  // A plain signed vector rather than v_t, because the synthesis front end reads a part-select
  // of a signed typedef as signed and would sign-extend value[G-2:0] below, which the language
  // zero-extends.
  function automatic logic [ERR_W-1:0] error(logic signed [V_W-1:0] value, fmt_e format);
    logic negative;
    logic [V_W-2:0] folded;
    logic [V_W-2:0] level;
    logic [V_W-2:0] size;
    logic [V_W-G-2:0] outer;
    logic [G:0] band;
    negative = value[V_W-1];
    folded   = negative ? ~value[V_W-2:0] : value[V_W-2:0];
    if (format == FMT_QPSK) begin
      level = negative ? (V_W - 1)'(LEVEL_QPSK - 1) : (V_W - 1)'(LEVEL_QPSK);
      size  = (folded >= level) ? folded - level : level - folded;
      return (size > (V_W - 1)'(BPS_ERR_MAX)) ? ERR_W'(BPS_ERR_MAX) : size[ERR_W-1:0];
    end
    outer = (format == FMT_16QAM) ? (V_W - G - 1)'(2) : (V_W - G - 1)'(4);
    if (folded[V_W-2:G] < outer) begin
      return value[G-1] ? ERR_W'(value[G-2:0]) : ERR_W'(1 << (G - 1)) - ERR_W'(value[G-2:0]);
    end
    if (folded[V_W-2:G-1] != {outer, 1'b0}) return ERR_W'(BPS_ERR_MAX);
    band = (G + 1)'(1 << (G - 1)) + (G + 1)'(folded[G-2:0]) + (G + 1)'(negative);
    return (band > (G + 1)'(BPS_ERR_MAX)) ? ERR_W'(BPS_ERR_MAX) : band[ERR_W-1:0];
  endfunction

  // reduced symbol
  logic signed [RW-1:0] red_i;
  logic signed [RW-1:0] red_q;

  always_ff @(posedge clk) begin
    if (fmt_reduce == FMT_64QAM) begin
      red_i <= reduce(sym[CSYM_W-1:0], SHIFT_QAM64);
      red_q <= reduce(sym[2*CSYM_W-1:CSYM_W], SHIFT_QAM64);
    end else begin
      red_i <= reduce(sym[CSYM_W-1:0], SHIFT_OTHER);
      red_q <= reduce(sym[2*CSYM_W-1:CSYM_W], SHIFT_OTHER);
    end
  end

  // odd multiples, shared by every coefficient
  odd_t [ODDS-1:0] odd_i;
  odd_t [ODDS-1:0] odd_q;

  assign odd_i[0] = ODD_W'(red_i);
  assign odd_q[0] = ODD_W'(red_q);

  for (genvar k = 1; k < ODDS; k++) begin : g_odd
    localparam int M = 2 * k + 1;
    localparam int REST = odd_rest(M);
    localparam int LOW = log2_floor(M);

    if (M - (1 << LOW) == REST) begin : g_add
      assign odd_i[k] = (odd_i[0] <<< LOW) + odd_i[REST/2];
      assign odd_q[k] = (odd_q[0] <<< LOW) + odd_q[REST/2];
    end else begin : g_sub
      assign odd_i[k] = (odd_i[0] <<< (LOW + 1)) - odd_i[REST/2];
      assign odd_q[k] = (odd_q[0] <<< (LOW + 1)) - odd_q[REST/2];
    end
  end

  function automatic prod_t product(odd_t [ODDS-1:0] odd, int coef);
    if (coef == 0) return '0;
    return prod_t'(odd[(coef>>trailing_zeros(coef))/2]) <<< trailing_zeros(coef);
  endfunction

  // products of each column pair, d steps from the centre, 2d steps when blind; the rounding
  // constant goes into the cosine terms, which both columns of a pair share
  acc_t  [CENTER:0] ic;
  prod_t [CENTER:0] qs;
  acc_t  [CENTER:0] qc;
  prod_t [CENTER:0] is;

  for (genvar d = 0; d <= CENTER; d++) begin : g_pair
    prod_t cos_i;
    prod_t cos_q;

    assign cos_i = blind ? product(odd_i, cos_mag(2 * d)) : product(odd_i, cos_mag(d));
    assign cos_q = blind ? product(odd_q, cos_mag(2 * d)) : product(odd_q, cos_mag(d));
    assign ic[d] = acc_t'(cos_i) + acc_t'(1 << (KW - 1));
    assign qc[d] = acc_t'(cos_q) + acc_t'(1 << (KW - 1));
    assign qs[d] = blind ? product(odd_q, sin_mag(2 * d)) : product(odd_q, sin_mag(d));
    assign is[d] = blind ? product(odd_i, sin_mag(2 * d)) : product(odd_i, sin_mag(d));
  end

  // rotated symbol and its slicer error per column
  logic [PHASES-1:0][ERR_W-1:0] err_i;
  logic [PHASES-1:0][ERR_W-1:0] err_q;

  for (genvar b = 0; b < PHASES; b++) begin : g_column
    localparam int D = (b < CENTER) ? CENTER - b : b - CENTER;

    acc_t sum_i;
    acc_t sum_q;
    v_t   rot_i;
    v_t   rot_q;

    if (b < CENTER) begin : g_below
      assign sum_i = ic[D] - acc_t'(qs[D]);
      assign sum_q = qc[D] + acc_t'(is[D]);
    end else begin : g_above
      assign sum_i = ic[D] + acc_t'(qs[D]);
      assign sum_q = qc[D] - acc_t'(is[D]);
    end

    assign rot_i   = V_W'(sum_i >>> KW);
    assign rot_q   = V_W'(sum_q >>> KW);
    assign sign[b] = {rot_q[V_W-1], rot_i[V_W-1]};

    always_ff @(posedge clk) begin
      err_i[b] <= error(rot_i, fmt_slice);
      err_q[b] <= error(rot_q, fmt_slice);
    end
  end

  // squared clamped slicer error
  always_comb begin
    for (int b = 0; b < PHASES; b++) begin
      distance[b] = DIST_W'(err_i[b]) * DIST_W'(err_i[b]) + DIST_W'(err_q[b]) * DIST_W'(err_q[b]);
    end
  end
endmodule
