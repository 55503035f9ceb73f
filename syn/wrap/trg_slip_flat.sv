module trg_slip_flat
  import trg_pkg::*;
  import trg_flat_pkg::*;
#(
    parameter  int LANES = 256,
    localparam int IN_W  = word_bits(LANES, CSYM_W) + fine_bits(LANES) + 2 * nslot(LANES) * PH_W,
    localparam int OUT_W = quad_bits(LANES) + 1 + SEQ_W + 2 * 4 + 2 * 10
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] in_bits,
    output logic [OUT_W-1:0] out_bits
);
  trg_word_if #(
      .LANES(LANES),
      .W(CSYM_W)
  ) word ();
  trg_est_if #(.LANES(LANES)) est ();
  trg_fine_if #(.LANES(LANES)) fine ();
  trg_quad_if #(.LANES(LANES)) quad ();
  trg_stat_if stat ();

  logic [IN_W-1:0] in_q;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  assign {
    word.valid,
    word.sof,
    word.framed,
    word.restart,
    word.cut_after,
    word.seq,
    word.cfg,
    word.sym,
    word.pilot,
    word.pval,
    word.pmag,
    fine.idx,
    fine.pquad,
    est.pphase
  } = in_q;

  // estimate fields that the unit does not read
  assign est.valid = 1'b0;
  assign est.seq = '0;
  assign est.est_valid = '0;
  assign est.pmag = '0;

  trg_slip #(
      .LANES(LANES)
  ) u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .word (word.snk),
      .est  (est.slip),
      .fine (fine.snk),
      .quad (quad.src),
      .stat (stat.slip)
  );

  always_ff @(posedge clk) begin
    out_bits <= {
      quad.quad, quad.slip, stat.slip_valid, stat.slip_seq, stat.slip_count, stat.corr_count
    };
  end
endmodule
