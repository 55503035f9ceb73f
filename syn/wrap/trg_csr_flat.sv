module trg_csr_flat
  import trg_pkg::*;
  import trg_flat_pkg::*;
#(
    localparam int IN_W  = 12 + 3 + 32 + 4 + 3 + 2 + 1 + NCO_W + 1 + SEQ_W + 2 * 4 + 2 * 10
        + 2 + CFG_W + SEQ_W + 5 + 2 * POW_W + SEQ_W,
    localparam int OUT_W = 32 + 2 + 2 * CFG_W + 5 * 32 + 1 + 1 + 1 + SEQ_W + 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             presetn,
    input  logic [ IN_W-1:0] in_bits,
    output logic [OUT_W-1:0] out_bits
);
  trg_cfg_if cfg ();
  trg_stat_if stat ();

  logic [    11:0] paddr;
  logic            psel;
  logic            penable;
  logic            pwrite;
  logic [    31:0] pwdata;
  logic [     3:0] pstrb;
  logic [     2:0] pprot;
  logic [    31:0] prdata;
  logic            pready;
  logic            pslverr;
  logic [IN_W-1:0] in_q;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  assign {
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    cfg.sof_s1,
    cfg.tables_ready,
    stat.framed,
    stat.freq,
    stat.slip_valid,
    stat.slip_seq,
    stat.slip_count,
    stat.corr_count,
    stat.pow_valid,
    stat.pow_restart,
    stat.pow_cfg,
    stat.pow_seq,
    stat.pow_npilot,
    stat.pilot_pow,
    stat.error_pow,
    stat.flag_seq
  } = in_q;

  trg_csr u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .presetn(presetn),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .cfg    (cfg.csr),
      .stat   (stat.csr)
  );

  always_ff @(posedge clk) begin
    out_bits <= {
      prdata,
      pready,
      pslverr,
      cfg.cfg,
      cfg.seed_x,
      cfg.seed_y,
      cfg.shadow,
      cfg.shadow_seed_x,
      cfg.shadow_seed_y,
      cfg.request,
      cfg.taps_next,
      cfg.regs_live,
      cfg.reinit_valid,
      cfg.reinit_seq,
      stat.lock_flag
    };
  end
endmodule
