module trg_comp_group
  import trg_pkg::*;
  import trg_tables_pkg::*;
#(
    parameter int GROUP = 16,
    parameter int HOLD  = 2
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
  typedef logic signed [CS_W-1:0] coef_t;
  typedef logic signed [ROT_W-1:0] rot_t;

  localparam rot_t HALF = rot_t'(1 << (OUT_SHIFT - 1));
  localparam rot_t HALF_NEGATE = HALF + rot_t'(1);

  // -x is taken as ~x + 1 inside the rounding add, so one adder serves both signs
  function automatic logic [SYM_W-1:0] round_sat(rot_t value, logic negate);
    rot_t rounded;
    rounded = ((negate ? ~value : value) + (negate ? HALF_NEGATE : HALF)) >>> OUT_SHIFT;
    if (rounded > rot_t'(SAT_MAX)) return SYM_W'(SAT_MAX);
    if (rounded < rot_t'(SAT_MIN)) return SYM_W'(SAT_MIN);
    return rounded[SYM_W-1:0];
  endfunction

  coarse_t [GROUP-1:0] coarse_i;
  coarse_t [GROUP-1:0] coarse_q;
  coef_t [GROUP-1:0] table_cos;
  coef_t [GROUP-1:0] table_sin;
  rot_t [GROUP-1:0] prod_ic;
  rot_t [GROUP-1:0] prod_qs;
  rot_t [GROUP-1:0] prod_qc;
  rot_t [GROUP-1:0] prod_is;
  rot_t [GROUP-1:0] fine_i;
  rot_t [GROUP-1:0] fine_q;
  rot_t [GROUP-1:0] held_i;
  rot_t [GROUP-1:0] held_q;

  // partial products
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      coarse_i[lane]  = coarse[lane][CSYM_W-1:0];
      coarse_q[lane]  = coarse[lane][2*CSYM_W-1:CSYM_W];
      table_cos[lane] = rot_cos(idx[lane]);
      table_sin[lane] = rot_sin(idx[lane]);
    end
  end

  // both factors are at most 512 in magnitude, so the top product bit only repeats the sign
  // verilator lint_off UNUSEDSIGNAL
  function automatic rot_t product(coarse_t sym, coef_t coef);
    logic signed [CSYM_W+CS_W-1:0] full;
    full = sym * coef;
    return full[ROT_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP; lane++) begin
      prod_ic[lane] <= product(coarse_i[lane], table_cos[lane]);
      prod_qs[lane] <= product(coarse_q[lane], table_sin[lane]);
      prod_qc[lane] <= product(coarse_q[lane], table_cos[lane]);
      prod_is[lane] <= product(coarse_i[lane], table_sin[lane]);
    end
  end

  // y = c * (RC - j RS)
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP; lane++) begin
      fine_i[lane] <= prod_ic[lane] + prod_qs[lane];
      fine_q[lane] <= prod_qc[lane] - prod_is[lane];
    end
  end

  // wait for the quadrant
  trg_delay #(
      .W    (2 * GROUP * ROT_W),
      .DEPTH(HOLD)
  ) u_hold (
      .clk (clk),
      .din ({fine_q, fine_i}),
      .dout({held_q, held_i})
  );

  // quarter turns, exact ahead of the rounding
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      result[lane] = {
        round_sat(quad[lane][0] ? held_i[lane] : held_q[lane], ^quad[lane]),
        round_sat(quad[lane][0] ? held_q[lane] : held_i[lane], quad[lane][1])
      };
    end
  end
endmodule
