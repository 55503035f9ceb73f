module trg_top
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     presetn,
    // register port
    input  logic [11:0]              paddr,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [31:0]              pwdata,
    input  logic [3:0]               pstrb,
    input  logic [2:0]               pprot,
    output logic [31:0]              prdata,
    output logic                     pready,
    output logic                     pslverr,
    // input stream
    input  logic                     in_valid,
    input  logic                     in_sof,
    input  logic [2*LANES*16-1:0]    in_data,
    // output stream
    output logic                     out_valid,
    output logic                     out_sof,
    output logic [2*LANES*16-1:0]    out_data,
    output logic [LANES-1:0]         out_pilot,
    output logic                     out_lock,
    output logic [1:0]               out_slip
);
  trg_cfg_if cfg_bus ();
  trg_stat_if stat_bus ();
  trg_nco_if #(.LANES(LANES)) nco_bus ();
  trg_pilot_if #(.LANES(LANES)) pilot_bus ();
  trg_est_if #(.LANES(LANES)) est_bus ();
  trg_word_if #(.LANES(LANES), .W(SYM_W)) raw_word ();
  trg_word_if #(.LANES(LANES), .W(CSYM_W)) coarse_word ();
  trg_word_if #(.LANES(LANES), .W(CSYM_W)) fine_word ();
  trg_fine_if #(.LANES(LANES)) fine_bus ();
  trg_quad_if #(.LANES(LANES)) quad_bus ();

  trg_csr u_csr (
      .clk     (clk),
      .rst_n   (rst_n),
      .presetn (presetn),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .cfg     (cfg_bus.csr),
      .stat    (stat_bus.csr)
  );

  trg_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_sof  (in_sof),
      .in_data (in_data),
      .cfg     (cfg_bus.ingress),
      .nco     (nco_bus.ingress),
      .stat    (stat_bus.ingress),
      .pilots  (pilot_bus.src),
      .raw     (raw_word.src)
  );

  trg_fo_track #(
      .LANES(LANES)
  ) u_fo_track (
      .clk  (clk),
      .rst_n(rst_n),
      .nco  (nco_bus.fo),
      .est  (est_bus.fo),
      .cfg  (cfg_bus.fo),
      .stat (stat_bus.fo)
  );

  trg_pilot_est #(
      .LANES(LANES)
  ) u_pilot_est (
      .clk   (clk),
      .rst_n (rst_n),
      .pilots(pilot_bus.snk),
      .est   (est_bus.src)
  );

  trg_interp #(
      .LANES(LANES)
  ) u_interp (
      .clk   (clk),
      .rst_n (rst_n),
      .raw   (raw_word.snk),
      .est   (est_bus.interp),
      .nco   (nco_bus.interp),
      .coarse(coarse_word.src)
  );

  trg_bps #(
      .LANES(LANES)
  ) u_bps (
      .clk     (clk),
      .rst_n   (rst_n),
      .coarse  (coarse_word.snk),
      .word_out(fine_word.src),
      .fine    (fine_bus.src)
  );

  trg_slip #(
      .LANES(LANES)
  ) u_slip (
      .clk  (clk),
      .rst_n(rst_n),
      .word (fine_word.snk),
      .est  (est_bus.slip),
      .fine (fine_bus.snk),
      .quad (quad_bus.src),
      .stat (stat_bus.slip)
  );

  trg_comp #(
      .LANES(LANES)
  ) u_comp (
      .clk      (clk),
      .rst_n    (rst_n),
      .word     (fine_word.snk),
      .fine     (fine_bus.snk),
      .quad     (quad_bus.snk),
      .stat     (stat_bus.comp),
      .out_valid(out_valid),
      .out_sof  (out_sof),
      .out_data (out_data),
      .out_pilot(out_pilot),
      .out_lock (out_lock),
      .out_slip (out_slip)
  );
endmodule
