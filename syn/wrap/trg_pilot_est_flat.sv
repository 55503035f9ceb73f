module trg_pilot_est_flat
  import trg_pkg::*;
  import trg_flat_pkg::*;
#(
    parameter  int LANES = 256,
    localparam int IN_W  = pilot_bits(LANES),
    localparam int OUT_W = est_bits(LANES) + 2 * nslot(LANES) * PH_W + SLOPE_BITS
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] in_bits,
    output logic [OUT_W-1:0] out_bits
);
  trg_pilot_if #(.LANES(LANES)) pilots ();
  trg_est_if #(.LANES(LANES)) est ();

  logic [IN_W-1:0] in_q;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  assign {
    pilots.valid,
    pilots.framed,
    pilots.restart,
    pilots.cut_after,
    pilots.seq,
    pilots.cfg,
    pilots.slot_valid,
    pilots.lane,
    pilots.rx,
    pilots.pval,
    pilots.cos_theta,
    pilots.sin_theta
  } = in_q;

  trg_pilot_est #(
      .LANES(LANES)
  ) u_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .pilots(pilots.snk),
      .est   (est.src)
  );

  always_ff @(posedge clk) begin
    out_bits <= {
      est.valid,
      est.seq,
      est.est_valid,
      est.psi,
      est.est_pos,
      est.pmag,
      est.pphase,
      est.slope_valid,
      est.slope_seq,
      est.slope_cfg,
      est.slope_err
    };
  end
endmodule
