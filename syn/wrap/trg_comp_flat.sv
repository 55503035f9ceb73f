module trg_comp_flat
  import trg_pkg::*;
  import trg_flat_pkg::*;
#(
    parameter int LANES = 256,
    localparam int IN_W = word_bits(LANES, CSYM_W) + fine_bits(LANES) + quad_bits(LANES) + 1,
    localparam int OUT_W = 2 + CFG_W + SEQ_W + 5 + 2 * POW_W + SEQ_W
        + 2 + 2 * LANES * 16 + LANES + 1 + 2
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
  trg_fine_if #(.LANES(LANES)) fine ();
  trg_quad_if #(.LANES(LANES)) quad ();
  trg_stat_if stat ();

  logic                  out_valid;
  logic                  out_sof;
  logic [2*LANES*16-1:0] out_data;
  logic [     LANES-1:0] out_pilot;
  logic                  out_lock;
  logic [           1:0] out_slip;
  logic [      IN_W-1:0] in_q;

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
    quad.quad,
    quad.slip,
    stat.lock_flag
  } = in_q;

  trg_comp #(
      .LANES(LANES)
  ) u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .word     (word.snk),
      .fine     (fine.snk),
      .quad     (quad.snk),
      .stat     (stat.comp),
      .out_valid(out_valid),
      .out_sof  (out_sof),
      .out_data (out_data),
      .out_pilot(out_pilot),
      .out_lock (out_lock),
      .out_slip (out_slip)
  );

  always_ff @(posedge clk) begin
    out_bits <= {
      stat.pow_valid,
      stat.pow_restart,
      stat.pow_cfg,
      stat.pow_seq,
      stat.pow_npilot,
      stat.pilot_pow,
      stat.error_pow,
      stat.flag_seq,
      out_valid,
      out_sof,
      out_data,
      out_pilot,
      out_lock,
      out_slip
    };
  end
endmodule
