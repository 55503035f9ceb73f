module trg_fo_track_flat
  import trg_pkg::*;
  import trg_flat_pkg::*;
#(
    parameter  int LANES = 256,
    localparam int IN_W  = 1 + SEQ_W + SLOPE_BITS + 1 + SEQ_W,
    localparam int OUT_W = 2 * LANES * PH_W + NCO_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] in_bits,
    output logic [OUT_W-1:0] out_bits
);
  trg_cfg_if cfg ();
  trg_stat_if stat ();
  trg_nco_if #(.LANES(LANES)) nco ();
  trg_est_if #(.LANES(LANES)) est ();

  logic [IN_W-1:0] in_q;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  assign {
    nco.acc_valid,
    nco.acc_seq,
    est.slope_valid,
    est.slope_seq,
    est.slope_cfg,
    est.slope_err,
    cfg.reinit_valid,
    cfg.reinit_seq
  } = in_q;

  trg_fo_track #(
      .LANES(LANES)
  ) u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .nco  (nco.fo),
      .est  (est.fo),
      .cfg  (cfg.fo),
      .stat (stat.fo)
  );

  always_ff @(posedge clk) begin
    out_bits <= {nco.lane_phase_early, nco.lane_phase, stat.freq};
  end
endmodule
