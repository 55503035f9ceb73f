module tb_slip;
  import trg_pkg::*;
  import trg_unit_pkg::*;

  parameter int LANES = 16;

  localparam int NSLOT = nslot(LANES);
  localparam int DELAY = st_quad(LANES) - st_fine(LANES);

  logic clk;
  logic rst_n;

  trg_word_if #(.LANES(LANES), .W(CSYM_W)) word ();
  trg_fine_if #(.LANES(LANES)) fine ();
  trg_quad_if #(.LANES(LANES)) quad ();
  trg_stat_if stat ();

  trg_slip #(
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .word (word),
      .fine (fine),
      .quad (quad),
      .stat (stat)
  );

  chandle unit;
  string  test;
  int     seed;
  int     words;
  longint checked;
  int     failures;
  bit     in_flight[DELAY];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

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
    word.valid <= valid[0];
    word.sof <= sof[0];
    word.framed <= framed[0];
    word.restart <= restart[0];
    word.cut_after <= cut_after[0];
    word.seq <= SEQ_W'(seq);
    word.cfg <= cfg;
    word.sym <= sym[2*LANES*2*CSYM_W-1:0];
    word.pilot <= pilot[LANES-1:0];
    word.pval <= pval[2*NSLOT*2-1:0];
    word.pmag <= pmag[2*NSLOT*MAG_W-1:0];
    fine.idx <= idx[2*LANES*IDX_W-1:0];
    fine.pquad <= pquad[2*NSLOT*2-1:0];
  endtask

  task automatic sample();
    bit valid = word.valid && rst_n;
    pilot_t pilot = '0;
    pval_t pval = '0;
    pval_t pquad = '0;
    pmag_t pmag = '0;
    idx_t idx = '0;
    idx_t out_quad = '0;
    counts_t counts;
    pilot[LANES-1:0] = word.pilot;
    pval[2*NSLOT*2-1:0] = word.pval;
    pmag[2*NSLOT*MAG_W-1:0] = word.pmag;
    idx[2*LANES*IDX_W-1:0] = fine.idx;
    pquad[2*NSLOT*2-1:0] = fine.pquad;
    out_quad[2*LANES*2-1:0] = quad.quad;
    counts = {stat.corr_count, stat.slip_count};

    if (in_flight[DELAY-1]) checked++;
    if (trg_unit_sample(unit, int'(rst_n), int'(valid), int'(word.sof), int'(word.framed),
                        int'(word.restart), int'(word.cut_after), int'(word.cfg.fmt),
                        int'(word.cfg.est), int'(word.cfg.spacing), int'(word.cfg.offset),
                        int'(word.cfg.pol_avg), int'(word.cfg.phases16), int'(word.cfg.sliding),
                        int'(word.cfg.window), int'(word.cfg.joint), int'(word.cfg.floor), '0, pilot,
                        pval, pmag, idx, pquad, int'(in_flight[DELAY-1]), out_quad, '0,
                        int'(quad.slip), int'(stat.slip_valid === 1'b1), int'(stat.slip_seq),
                        counts) != 0)
      failures++;

    // quad has no valid bit, so the bench tracks the words in flight itself
    for (int k = DELAY - 1; k > 0; k--) in_flight[k] = in_flight[k-1];
    in_flight[0] = valid;
    if (!rst_n) in_flight = '{default: 1'b0};
  endtask

  initial begin
    int result;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WORDS=%d", words)) words = 6000;
    $display("RUN slip %s seed %0d lanes %0d delay %0d", test, seed, LANES, DELAY);
    unit = trg_unit_new(1, LANES, DELAY, seed, test);
    in_flight = '{default: 1'b0};
    rst_n = 1'b0;
    word.valid = 1'b0;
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
    result = trg_unit_finish(unit, 0);
    if (failures != 0 || result != 0) $display("FAIL slip %s seed %0d", test, seed);
    else $display("PASS slip %s seed %0d: %0d words checked", test, seed, checked);
    $finish;
  end
endmodule
