module trg_slip
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic            clk,
    input logic            rst_n,
          trg_word_if.snk  word,
          trg_fine_if.snk  fine,
          trg_quad_if.src  quad,
          trg_stat_if.slip stat
);
  localparam int DEPTH = st_quad(LANES) - st_fine(LANES);

  // quadrant 0 and no slips on every word, so nothing of the word or the fine indices is read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{
    word.sof,
    word.framed,
    word.restart,
    word.cut_after,
    word.cfg,
    word.sym,
    word.pilot,
    word.pval,
    word.pmag,
    fine.idx,
    fine.pquad
  };
  // verilator lint_on UNUSEDSIGNAL

  // pilot-only decision
  assign quad.quad = '0;
  assign quad.slip = '0;

  // slip events
  trg_valid_delay #(
      .DEPTH(DEPTH)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (stat.slip_valid)
  );

  trg_delay #(
      .W    (SEQ_W),
      .DEPTH(DEPTH)
  ) u_seq (
      .clk (clk),
      .din (word.seq),
      .dout(stat.slip_seq)
  );

  assign stat.slip_count = '0;
  assign stat.corr_count = '0;
endmodule
