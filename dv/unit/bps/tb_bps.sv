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

  chandle unit;
  string  test;
  int     seed;
  int     words;
  longint checked;
  int     failures;
  word_t  sent[DELAY];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // stimulus from the seeded generator, applied after each rising edge
  task automatic drive();
    int reset_value, valid, sof, framed, restart, cut_after, seq;
    int fmt, est, spacing, offset, pol_avg, phases16, sliding, window, joint, floor_value;
    sym_t sym;
    pilot_t pilot;
    pval_t pval, pquad;
    pmag_t pmag;
    idx_t idx;
    word_cfg_t cfg;
    trg_unit_drive(unit, reset_value, valid, sof, framed, restart, cut_after, seq, fmt, est, spacing,
                   offset, pol_avg, phases16, sliding, window, joint, floor_value, sym, pilot, pval,
                   pmag, idx, pquad);
    cfg = CFG_DEFAULT;
    cfg.fmt = fmt_e'(fmt);
    cfg.est = est_e'(est);
    cfg.spacing = spacing_e'(spacing);
    cfg.offset = 7'(offset);
    cfg.pol_avg = pol_avg[0];
    cfg.phases16 = phases16[0];
    cfg.sliding = sliding[0];
    cfg.window = window_e'(window);
    cfg.joint = joint[0];
    cfg.floor = 12'(floor_value);
    rst_n <= reset_value[0];
    coarse.valid <= valid[0];
    coarse.sof <= sof[0];
    coarse.framed <= framed[0];
    coarse.restart <= restart[0];
    coarse.cut_after <= cut_after[0];
    coarse.seq <= SEQ_W'(seq);
    coarse.cfg <= cfg;
    coarse.sym <= sym[2*LANES*2*CSYM_W-1:0];
    coarse.pilot <= pilot[LANES-1:0];
    coarse.pval <= pval[2*NSLOT*2-1:0];
    coarse.pmag <= pmag[2*NSLOT*MAG_W-1:0];
  endtask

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
      $display("MISMATCH seed %0d word seq %0d: word_out.%s differs from the word sent", seed, w.seq,
               field);
      failures++;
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
    if (word_out.valid === 1'b1) checked++;
    if (trg_unit_sample(unit, int'(rst_n), int'(w.valid), int'(w.sof), int'(w.framed),
                        int'(w.restart), int'(w.cut_after), int'(w.cfg.fmt), int'(w.cfg.est),
                        int'(w.cfg.spacing), int'(w.cfg.offset), int'(w.cfg.pol_avg),
                        int'(w.cfg.phases16), int'(w.cfg.sliding), int'(w.cfg.window),
                        int'(w.cfg.joint), int'(w.cfg.floor), sym, pilot, pval, pmag, '0, pquad,
                        int'(word_out.valid === 1'b1), out_idx, out_pquad, 0, 0, 0, '0) != 0)
      failures++;

    for (int k = DELAY - 1; k > 0; k--) sent[k] = sent[k-1];
    sent[0] = w;
    if (!rst_n) foreach (sent[k]) sent[k].valid = 1'b0;
  endtask

  initial begin
    int result;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WORDS=%d", words)) words = 6000;
    $display("RUN bps %s seed %0d lanes %0d delay %0d", test, seed, LANES, DELAY);
    unit = trg_unit_new(0, LANES, DELAY, seed, test);
    foreach (sent[k]) sent[k].valid = 1'b0;
    rst_n = 1'b0;
    coarse.valid = 1'b0;
    fork
      forever begin
        @(posedge clk);
        drive();
      end
      forever begin
        @(negedge clk);
        sample();
      end
    join_none
    while (checked < words && failures == 0) @(posedge clk);
    result = trg_unit_finish(unit, test == "random" ? 1 : 0);
    if (failures != 0 || result != 0) $display("FAIL bps %s seed %0d", test, seed);
    else $display("PASS bps %s seed %0d: %0d words checked", test, seed, checked);
    $finish;
  end
endmodule
