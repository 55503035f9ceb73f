module tb_bps;
  import trg_pkg::*;
  import trg_unit_pkg::*;

  parameter int LANES = 16;

  localparam int NSLOT = nslot(LANES);
  localparam int DELAY = st_fine(LANES) - st_coarse(LANES);

  typedef struct {
    bit                                   valid;
    bit                                   sof;
    bit                                   framed;
    bit                                   restart;
    bit                                   cut_after;
    bit [SEQ_W-1:0]                       seq;
    word_cfg_t                            cfg;
    bit [1:0][LANES-1:0][2*CSYM_W-1:0]    sym;
    bit [LANES-1:0]                       pilot;
    bit [1:0][NSLOT-1:0][1:0]             pval;
    bit [1:0][NSLOT-1:0][MAG_W-1:0]       pmag;
  } word_t;

  logic clk;
  logic rst_n;

  trg_word_if #(.LANES(LANES), .W(CSYM_W)) coarse ();
  trg_word_if #(.LANES(LANES), .W(CSYM_W)) word_out ();
  trg_fine_if #(.LANES(LANES)) fine ();

  trg_bps #(
      .LANES(LANES)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .coarse  (coarse),
      .word_out(word_out),
      .fine    (fine)
  );

  word_t sent[DELAY];

  trg_unit_driver #(
      .LANES (LANES),
      .KIND  (0),
      .NAME  ("bps"),
      .DELAY (DELAY),
      .COMBOS(1'b1)
  ) driver (
      .clk  (clk),
      .rst_n(rst_n),
      .word (coarse),
      .idx  (),
      .pquad(),
      .pphase()
  );

  function automatic word_t input_word();
    word_t w;
    w.valid = coarse.valid && rst_n;
    w.sof = coarse.sof;
    w.framed = coarse.framed;
    w.restart = coarse.restart;
    w.cut_after = coarse.cut_after;
    w.seq = coarse.seq;
    w.cfg = coarse.cfg;
    w.sym = coarse.sym;
    w.pilot = coarse.pilot;
    w.pval = coarse.pval;
    w.pmag = coarse.pmag;
    return w;
  endfunction

  // the word leaves with the fine index, unchanged
  function automatic void check_word_out(word_t w);
    string field = "";
    if (word_out.sof !== w.sof) field = "sof";
    else if (word_out.framed !== w.framed) field = "framed";
    else if (word_out.restart !== w.restart) field = "restart";
    else if (word_out.cut_after !== w.cut_after) field = "cut_after";
    else if (word_out.seq !== w.seq) field = "seq";
    else if (word_out.cfg !== w.cfg) field = "cfg";
    else if (word_out.sym !== w.sym) field = "sym";
    else if (word_out.pilot !== w.pilot) field = "pilot";
    else if (word_out.pval !== w.pval) field = "pval";
    else if (word_out.pmag !== w.pmag) field = "pmag";
    if (field != "") begin
      $display("MISMATCH seed %0d word seq %0d: word_out.%s differs from the word sent", driver.seed,
               w.seq, field);
      driver.failures++;
    end
  endfunction

  task automatic sample();
    word_t w = input_word();
    sym_t sym = '0;
    pilot_t pilot = '0;
    pval_t pval = '0;
    pval_t pquad = '0;
    pval_t out_pquad = '0;
    pmag_t pmag = '0;
    idx_t out_idx = '0;
    sym[2*LANES*2*CSYM_W-1:0] = coarse.sym;
    pilot[LANES-1:0] = coarse.pilot;
    pval[2*NSLOT*2-1:0] = coarse.pval;
    pmag[2*NSLOT*MAG_W-1:0] = coarse.pmag;
    out_idx[2*LANES*IDX_W-1:0] = fine.idx;
    out_pquad[2*NSLOT*2-1:0] = fine.pquad;

    if (sent[DELAY-1].valid && word_out.valid === 1'b1) check_word_out(sent[DELAY-1]);
    if (word_out.valid === 1'b1) driver.checked++;
    if (trg_unit_sample(driver.unit, int'(rst_n), int'(w.valid), int'(w.sof), int'(w.framed),
                        int'(w.restart), int'(w.cut_after), int'(w.cfg.fmt), int'(w.cfg.est),
                        int'(w.cfg.spacing), int'(w.cfg.offset), int'(w.cfg.pol_avg),
                        int'(w.cfg.phases16), int'(w.cfg.sliding), int'(w.cfg.window),
                        int'(w.cfg.joint), int'(w.cfg.floor), sym, pilot, pval, pmag, '0, '0, pquad,
                        int'(word_out.valid === 1'b1), out_idx, out_pquad, '0, 0, 0, 0, '0) != 0)
      driver.failures++;

    for (int k = DELAY - 1; k > 0; k--) sent[k] = sent[k-1];
    sent[0] = w;
    if (!rst_n) foreach (sent[k]) sent[k].valid = 1'b0;
  endtask

  initial begin
    foreach (sent[k]) sent[k].valid = 1'b0;
    forever begin
      @(negedge clk);
      sample();
    end
  end
endmodule
