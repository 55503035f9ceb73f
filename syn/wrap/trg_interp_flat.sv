module trg_interp_flat
  import trg_pkg::*;
  import trg_flat_pkg::*;
#(
    parameter  int LANES = 256,
    localparam int IN_W  = word_bits(LANES, SYM_W) + est_bits(LANES) + LANES * PH_W,
    localparam int OUT_W = word_bits(LANES, CSYM_W)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] in_bits,
    output logic [OUT_W-1:0] out_bits
);
  trg_word_if #(
      .LANES(LANES),
      .W(SYM_W)
  ) raw ();
  trg_est_if #(.LANES(LANES)) est ();
  trg_nco_if #(.LANES(LANES)) nco ();
  trg_word_if #(
      .LANES(LANES),
      .W(CSYM_W)
  ) coarse ();

  logic [IN_W-1:0] in_q;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  assign {
    raw.valid,
    raw.sof,
    raw.framed,
    raw.restart,
    raw.cut_after,
    raw.seq,
    raw.cfg,
    raw.sym,
    raw.pilot,
    raw.pval,
    raw.pmag,
    est.valid,
    est.seq,
    est.est_valid,
    est.psi,
    est.est_pos,
    est.pmag,
    nco.lane_phase
  } = in_q;

  trg_interp #(
      .LANES(LANES)
  ) u_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .raw   (raw.snk),
      .est   (est.interp),
      .nco   (nco.interp),
      .coarse(coarse.src)
  );

  always_ff @(posedge clk) begin
    out_bits <= {
      coarse.valid,
      coarse.sof,
      coarse.framed,
      coarse.restart,
      coarse.cut_after,
      coarse.seq,
      coarse.cfg,
      coarse.sym,
      coarse.pilot,
      coarse.pval,
      coarse.pmag
    };
  end
endmodule
