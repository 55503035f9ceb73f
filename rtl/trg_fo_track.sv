module trg_fo_track
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic          clk,
    input logic          rst_n,
          trg_nco_if.fo  nco,
          trg_est_if.fo  est,
          trg_cfg_if.fo  cfg,
          trg_stat_if.fo stat
);
  // FMAX fits a 16-bit increment, widened to NCO_W at the ports
  localparam int INC_W = 16;

  logic             loop_valid;
  logic [SEQ_W-1:0] loop_seq;
  logic [INC_W-1:0] loop_value;
  logic [NCO_W-1:0] inc;

  trg_fo_loop #(
      .LANES(LANES),
      .INC_W(INC_W)
  ) u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .slope_valid (est.slope_valid),
      .slope_seq   (est.slope_seq),
      .slope_cfg   (est.slope_cfg),
      .slope_err   (est.slope_err),
      .reinit_valid(cfg.reinit_valid),
      .reinit_seq  (cfg.reinit_seq),
      .out_valid   (loop_valid),
      .out_seq     (loop_seq),
      .out_value   (loop_value)
  );

  trg_nco #(
      .LANES(LANES),
      .INC_W(INC_W)
  ) u_nco (
      .clk             (clk),
      .rst_n           (rst_n),
      .loop_valid      (loop_valid),
      .loop_seq        (loop_seq),
      .loop_value      (loop_value),
      .acc_valid       (nco.acc_valid),
      .acc_seq         (nco.acc_seq),
      .lane_phase_early(nco.lane_phase_early),
      .lane_phase      (nco.lane_phase),
      .inc             (inc)
  );

  assign stat.freq = inc;
endmodule
