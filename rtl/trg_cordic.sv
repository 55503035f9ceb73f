module trg_cordic
  import trg_pkg::*;
#(
    localparam int IN_W = 16
) (
    input  logic                   clk,
    input  logic signed [IN_W-1:0] x_in,
    input  logic signed [IN_W-1:0] y_in,
    output logic        [PH_W-1:0] phase
);
  localparam int XY_W = 18;
  localparam int ACC_W = 16;
  localparam int ITERATIONS = 12;
  localparam int STAGES = ITERATIONS / 2;
  localparam logic [ACC_W-1:0] HALF_TURN = 16'h8000;
  localparam logic [ACC_W-1:0] ROUND_BIAS = 16'd8;
  localparam logic [ITERATIONS-1:0][ACC_W-1:0] ATAN = {
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  typedef logic signed [XY_W-1:0] xy_t;

  // a + b, or a - b when subtract is set, in one adder
  function automatic xy_t add_sub(xy_t a, xy_t b, logic subtract);
    return a + (b ^ {XY_W{subtract}}) + XY_W'(subtract);
  endfunction

  // (+/-a) + (+/-b) in one adder with a two-bit carry
  function automatic xy_t signed_sum(xy_t a, logic negate_a, xy_t b, logic negate_b);
    return (a ^ {XY_W{negate_a}}) + (b ^ {XY_W{negate_b}}) + XY_W'({negate_a & negate_b,
                                                                     negate_a ^ negate_b});
  endfunction

  // accumulator steps of iterations 2s and 2s + 1, indexed by both directions;
  // the first entry also carries the rounding bias of the final shift
  function automatic logic [STAGES-1:0][3:0][ACC_W-1:0] step_table();
    logic [STAGES-1:0][3:0][ACC_W-1:0] steps;
    for (int s = 0; s < STAGES; s++) begin
      for (int d = 0; d < 4; d++) begin
        steps[s][d] = (d[1] ? ATAN[2*s] : -ATAN[2*s]) + (d[0] ? ATAN[2*s+1] : -ATAN[2*s+1]) +
            ((s == 0) ? ROUND_BIAS : '0);
      end
    end
    return steps;
  endfunction

  localparam logic [STAGES-1:0][3:0][ACC_W-1:0] STEP = step_table();

  xy_t              x_stage   [STAGES-1];
  xy_t              y_stage   [STAGES-1];
  logic [ACC_W-1:0] acc_stage [STAGES-1];
  logic             zero_stage[STAGES-1];

  // pre-rotation by pi merged into iteration 0
  xy_t              x_ext;
  xy_t              y_ext;
  xy_t              x_first;
  xy_t              y_first;
  xy_t              x_second;
  xy_t              y_second;
  logic             flip;
  logic             turn;
  logic             up_zero;
  logic             up_one;
  logic [ACC_W-1:0] acc_start;

  always_comb begin
    x_ext = XY_W'(x_in);
    y_ext = XY_W'(y_in);
    flip = x_in < 0;
    // turn is set when X has to be subtracted from the pre-rotated Y
    turn = flip ? (y_in > 0) : (y_in >= 0);
    up_zero = turn ^ flip;
    x_first = signed_sum(x_ext, flip, y_ext, !turn);
    y_first = signed_sum(y_ext, flip, x_ext, turn);
    up_one = !y_first[XY_W-1];
    x_second = add_sub(x_first, y_first >>> 1, !up_one);
    y_second = add_sub(y_first, x_first >>> 1, up_one);
    acc_start = STEP[0][{up_zero, up_one}] ^ (flip ? HALF_TURN : '0);
  end

  always_ff @(posedge clk) begin
    x_stage[0]    <= x_second;
    y_stage[0]    <= y_second;
    acc_stage[0]  <= acc_start;
    zero_stage[0] <= (x_in == 0) && (y_in == 0);
  end

  // iterations 2 to 9, two per stage
  for (genvar s = 1; s < STAGES - 1; s++) begin : g_stage
    localparam int I = 2 * s;
    xy_t  x_mid;
    xy_t  y_mid;
    logic up_even;
    logic up_odd;

    always_comb begin
      up_even = !y_stage[s-1][XY_W-1];
      x_mid   = add_sub(x_stage[s-1], y_stage[s-1] >>> I, !up_even);
      y_mid   = add_sub(y_stage[s-1], x_stage[s-1] >>> I, up_even);
      up_odd  = !y_mid[XY_W-1];
    end

    always_ff @(posedge clk) begin
      x_stage[s]    <= add_sub(x_mid, y_mid >>> (I + 1), !up_odd);
      y_stage[s]    <= add_sub(y_mid, x_mid >>> (I + 1), up_odd);
      acc_stage[s]  <= acc_stage[s-1] + STEP[s][{up_even, up_odd}];
      zero_stage[s] <= zero_stage[s-1];
    end
  end

  // iterations 10 and 11 need only the direction of the last one
  localparam int LAST = STAGES - 2;
  localparam int I_LAST = ITERATIONS - 2;
  xy_t y_last;
  logic up_ten;
  logic up_eleven;
  // the low bits of the accumulator are rounded off
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACC_W-1:0] acc_end;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    up_ten = !y_stage[LAST][XY_W-1];
    y_last = add_sub(y_stage[LAST], x_stage[LAST] >>> I_LAST, up_ten);
    up_eleven = !y_last[XY_W-1];
    acc_end = acc_stage[LAST] + STEP[STAGES-1][{up_ten, up_eleven}];
  end

  always_ff @(posedge clk) begin
    phase <= zero_stage[LAST] ? '0 : acc_end[ACC_W-1-:PH_W];
  end
endmodule
