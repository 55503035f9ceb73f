module trg_bps_flat
  import trg_pkg::*;
  import trg_flat_pkg::*;
#(
    parameter  int LANES = 256,
    localparam int IN_W  = word_bits(LANES, CSYM_W),
    localparam int OUT_W = word_bits(LANES, CSYM_W) + fine_bits(LANES)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [ IN_W-1:0] in_bits,
    output logic [OUT_W-1:0] out_bits
);
  trg_word_if #(
      .LANES(LANES),
      .W(CSYM_W)
  ) coarse ();
  trg_word_if #(
      .LANES(LANES),
      .W(CSYM_W)
  ) word_out ();
  trg_fine_if #(.LANES(LANES)) fine ();

  logic [IN_W-1:0] in_q;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  assign {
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
  } = in_q;

  trg_bps #(
      .LANES(LANES)
  ) u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .coarse  (coarse.snk),
      .word_out(word_out.src),
      .fine    (fine.src)
  );

  always_ff @(posedge clk) begin
    out_bits <= {
      word_out.valid,
      word_out.sof,
      word_out.framed,
      word_out.restart,
      word_out.cut_after,
      word_out.seq,
      word_out.cfg,
      word_out.sym,
      word_out.pilot,
      word_out.pval,
      word_out.pmag,
      fine.idx,
      fine.pquad
    };
  end
endmodule
