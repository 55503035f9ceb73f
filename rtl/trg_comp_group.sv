module trg_comp_group
  import trg_pkg::*;
  import trg_tables_pkg::*;
#(
    parameter int GROUP = 16,
    parameter int HOLD  = 4
) (
    input  logic                           clk,
    input  logic [GROUP-1:0][2*CSYM_W-1:0] coarse,
    input  logic [GROUP-1:0][   IDX_W-1:0] idx,
    input  logic [GROUP-1:0][         1:0] quad,
    output logic [GROUP-1:0][ 2*SYM_W-1:0] result
);
  // |c| <= 512 and |RC| + |RS| <= 724 keep both sums inside 20 bits
  localparam int ROT_W = 20;
  localparam int OUT_SHIFT = 11;
  localparam int SAT_MAX = (1 << (SYM_W - 1)) - 1;
  localparam int SAT_MIN = -(1 << (SYM_W - 1));

  typedef logic signed [CSYM_W-1:0] coarse_t;
  typedef logic signed [CSYM_W:0] pair_t;
  typedef logic signed [CS_W-1:0] coef_t;
  typedef logic signed [ROT_W-1:0] rot_t;

  localparam int HIGH_W = ROT_W - OUT_SHIFT;

  // a sum reduced to what the rounding of it and of its negation needs
  typedef struct packed {
    logic signed [HIGH_W-1:0] high;
    logic                     half;
    logic                     above;
  } part_t;

  typedef logic signed [HIGH_W:0] round_t;

  function automatic part_t reduce(rot_t value);
    part_t part;
    part.high  = value[ROT_W-1:OUT_SHIFT];
    part.half  = value[OUT_SHIFT-1];
    part.above = value[OUT_SHIFT-1] & |value[OUT_SHIFT-2:0];
    return part;
  endfunction

  // round(x) = high + half and round(-x) = -high - above = ~high + ~above
  function automatic logic [SYM_W-1:0] round_sat(part_t part, logic negate);
    logic signed [HIGH_W-1:0] high;
    logic carry;
    round_t rounded;
    high = negate ? ~part.high : part.high;
    carry = negate ? ~part.above : part.half;
    rounded = round_t'(high) + round_t'({1'b0, carry});
    if (rounded > round_t'(SAT_MAX)) return SYM_W'(SAT_MAX);
    if (rounded < round_t'(SAT_MIN)) return SYM_W'(SAT_MIN);
    return rounded[SYM_W-1:0];
  endfunction

  logic [GROUP-1:0][2*CSYM_W-1:0] coarse_held;
  logic [GROUP-1:0][1:0] quad_prod;
  logic [GROUP-1:0][1:0] quad_fine;
  coarse_t [GROUP-1:0] coarse_i;
  pair_t [GROUP-1:0] coarse_sum;
  pair_t [GROUP-1:0] coarse_diff;
  coef_t [GROUP-1:0] table_cos;
  coef_t [GROUP-1:0] table_sin;
  coef_t [GROUP-1:0] table_diff;
  rot_t [GROUP-1:0] prod_diff;
  rot_t [GROUP-1:0] prod_sin;
  rot_t [GROUP-1:0] prod_cos;
  part_t [GROUP-1:0] fine_i;
  part_t [GROUP-1:0] fine_q;

  // wait for the rotation index and quadrant
  trg_delay #(
      .W    (GROUP * 2 * CSYM_W),
      .DEPTH(HOLD)
  ) u_hold (
      .clk (clk),
      .din (coarse),
      .dout(coarse_held)
  );

  // three products per symbol
  // ci RC + cq RS = ci (RC - RS) + RS (ci + cq) and cq RC - ci RS = ci (RC - RS) + RC (cq - ci)
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      coarse_t coarse_q;
      coarse_i[lane] = coarse_held[lane][CSYM_W-1:0];
      coarse_q = coarse_held[lane][2*CSYM_W-1:CSYM_W];
      coarse_sum[lane] = pair_t'(coarse_i[lane]) + pair_t'(coarse_q);
      coarse_diff[lane] = pair_t'(coarse_q) - pair_t'(coarse_i[lane]);
      table_cos[lane] = rot_cos(idx[lane]);
      table_sin[lane] = rot_sin(idx[lane]);
      table_diff[lane] = table_cos[lane] - table_sin[lane];
    end
  end

  // no product reaches 2^19 in magnitude, so the top bits only repeat the sign
  // verilator lint_off UNUSEDSIGNAL
  function automatic rot_t product(pair_t sym, coef_t coef);
    logic signed [CSYM_W+CS_W:0] full;
    full = sym * coef;
    return full[ROT_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP; lane++) begin
      prod_diff[lane] <= product(pair_t'(coarse_i[lane]), table_diff[lane]);
      prod_sin[lane]  <= product(coarse_sum[lane], table_sin[lane]);
      prod_cos[lane]  <= product(coarse_diff[lane], table_cos[lane]);
    end
    quad_prod <= quad;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP; lane++) begin
      fine_i[lane] <= reduce(prod_diff[lane] + prod_sin[lane]);
      fine_q[lane] <= reduce(prod_diff[lane] + prod_cos[lane]);
    end
    quad_fine <= quad_prod;
  end

  // quarter turns, exact ahead of the rounding
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      result[lane] = {
        round_sat(quad_fine[lane][0] ? fine_i[lane] : fine_q[lane], ^quad_fine[lane]),
        round_sat(quad_fine[lane][0] ? fine_q[lane] : fine_i[lane], quad_fine[lane][1])
      };
    end
  end
endmodule
