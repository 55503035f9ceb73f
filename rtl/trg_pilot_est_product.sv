module trg_pilot_est_product
  import trg_pkg::*;
#(
    localparam int ROT_W  = SYM_W + CS_W,
    localparam int PROD_W = ROT_W + 1
) (
    input  logic                      clk,
    input  logic        [2*SYM_W-1:0] rx,
    input  logic        [        1:0] code,
    input  logic signed [   CS_W-1:0] cos_theta,
    input  logic signed [   CS_W-1:0] sin_theta,
    output logic signed [ PROD_W-1:0] prod_i,
    output logic signed [ PROD_W-1:0] prod_q
);
  typedef logic signed [PROD_W-1:0] prod_t;

  // (+/-a) + (+/-b) in one adder with a two-bit carry
  function automatic prod_t signed_sum(prod_t a, logic negate_a, prod_t b, logic negate_b);
    return (a ^ {PROD_W{negate_a}}) + (b ^ {PROD_W{negate_b}}) + PROD_W'({negate_a & negate_b,
                                                                         negate_a ^ negate_b});
  endfunction

  logic signed [SYM_W-1:0] rx_i;
  logic signed [SYM_W-1:0] rx_q;
  logic signed [ROT_W-1:0] rot_i;
  logic signed [ROT_W-1:0] rot_q;

  assign rx_i = rx[SYM_W-1:0];
  assign rx_q = rx[2*SYM_W-1:SYM_W];

  // received pilot rotated by the NCO phase, r * (C - jS)
  always_ff @(posedge clk) begin
    rot_i <= ROT_W'(rx_i) * ROT_W'(cos_theta) + ROT_W'(rx_q) * ROT_W'(sin_theta);
    rot_q <= ROT_W'(rx_q) * ROT_W'(cos_theta) - ROT_W'(rx_i) * ROT_W'(sin_theta);
  end

  // times conj(p), where bit 0 negates the I sign and bit 1 the Q sign
  // the code arrives a clock after rx, with the rotated symbol
  always_ff @(posedge clk) begin
    prod_i <= signed_sum(PROD_W'(rot_i), code[0], PROD_W'(rot_q), code[1]);
    prod_q <= signed_sum(PROD_W'(rot_q), code[0], PROD_W'(rot_i), !code[1]);
  end
endmodule
