module trg_ingress_flat
  import trg_pkg::*;
  import trg_flat_pkg::*;
#(
    parameter  int LANES = 256,
    localparam int IN_W  = 2 + 2 * LANES * 16 + 2 * CFG_W + 5 * 32 + 1 + 1 + LANES * PH_W,
    localparam int OUT_W = 2 + 1 + SEQ_W + 1 + pilot_bits(LANES) + word_bits(LANES, SYM_W)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] in_bits,
    output logic [OUT_W-1:0] out_bits
);
  trg_cfg_if cfg ();
  trg_stat_if stat ();
  trg_nco_if #(.LANES(LANES)) nco ();
  trg_pilot_if #(.LANES(LANES)) pilots ();
  trg_word_if #(
      .LANES(LANES),
      .W(SYM_W)
  ) raw ();

  logic                  in_valid;
  logic                  in_sof;
  logic [2*LANES*16-1:0] in_data;
  logic [      IN_W-1:0] in_q;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  assign {
    in_valid,
    in_sof,
    in_data,
    cfg.cfg,
    cfg.seed_x,
    cfg.seed_y,
    cfg.shadow,
    cfg.shadow_seed_x,
    cfg.shadow_seed_y,
    cfg.request,
    cfg.taps_next,
    cfg.regs_live,
    nco.lane_phase_early
  } = in_q;

  trg_ingress #(
      .LANES(LANES)
  ) u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_sof  (in_sof),
      .in_data (in_data),
      .cfg     (cfg.ingress),
      .nco     (nco.ingress),
      .stat    (stat.ingress),
      .pilots  (pilots.src),
      .raw     (raw.src)
  );

  always_ff @(posedge clk) begin
    out_bits <= {
      cfg.sof_s1,
      cfg.tables_ready,
      nco.acc_valid,
      nco.acc_seq,
      stat.framed,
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
      pilots.sin_theta,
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
      raw.pmag
    };
  end
endmodule
