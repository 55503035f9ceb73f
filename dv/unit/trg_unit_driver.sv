module trg_unit_driver
  import trg_pkg::*;
  import trg_unit_pkg::*;
#(
    parameter int    LANES  = 16,
    parameter int    KIND   = 0,
    parameter string NAME   = "bps",
    parameter int    DELAY  = 1,
    parameter bit    COMBOS = 1'b0,
    parameter int    LEAD   = 0
) (
    output logic                           clk,
    output logic                           rst_n,
           trg_word_if                     word,
    output logic [2*LANES*IDX_W-1:0]       idx,
    output logic [2*nslot(LANES)*2-1:0]    pquad,
    output logic [2*nslot(LANES)*PH_W-1:0] pphase
);

  localparam int NSLOT = nslot(LANES);

  // Pilot phases come from the estimate stage, LEAD clocks ahead of their word, so the word and
  // its other inputs wait in a queue that starts in reset.
  typedef struct {
    bit                        reset_n;
    bit                        valid;
    bit                        sof;
    bit                        framed;
    bit                        restart;
    bit                        cut_after;
    bit [SEQ_W-1:0]            seq;
    word_cfg_t                 cfg;
    bit [2*LANES*2*CSYM_W-1:0] sym;
    bit [LANES-1:0]            pilot;
    bit [2*NSLOT*2-1:0]        pval;
    bit [2*NSLOT*MAG_W-1:0]    pmag;
    bit [2*NSLOT*PH_W-1:0]     pphase;
    bit [2*LANES*IDX_W-1:0]    idx;
    bit [2*NSLOT*2-1:0]        pquad;
  } stim_t;

  stim_t queue[LEAD+1];

  // phases of the word now at the unit inputs
  bit [2*NSLOT*PH_W-1:0] word_pphase;

  chandle unit;
  string  test;
  int     seed;
  int     words;
  longint checked;
  int     failures;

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
    pval_t pval, pquad_value;
    pmag_t pmag;
    pmag_t pphase_value;
    idx_t idx_value;
    word_cfg_t cfg;
    stim_t now;
    trg_unit_drive(unit, reset_value, valid, sof, framed, restart, cut_after, seq, fmt, est, spacing,
                   offset, pol_avg, phases16, sliding, window, joint, floor_value, sym, pilot, pval,
                   pmag, pphase_value, idx_value, pquad_value);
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
    now = '{
        reset_n: reset_value[0],
        valid: valid[0],
        sof: sof[0],
        framed: framed[0],
        restart: restart[0],
        cut_after: cut_after[0],
        seq: SEQ_W'(seq),
        cfg: cfg,
        sym: sym[2*LANES*2*CSYM_W-1:0],
        pilot: pilot[LANES-1:0],
        pval: pval[2*NSLOT*2-1:0],
        pmag: pmag[2*NSLOT*MAG_W-1:0],
        pphase: pphase_value[2*NSLOT*PH_W-1:0],
        idx: idx_value[2*LANES*IDX_W-1:0],
        pquad: pquad_value[2*NSLOT*2-1:0]
    };
    for (int k = LEAD; k > 0; k--) queue[k] = queue[k-1];
    queue[0] = now;
    pphase <= now.pphase;
    word_pphase <= queue[LEAD].pphase;
    rst_n <= queue[LEAD].reset_n;
    word.valid <= queue[LEAD].valid;
    word.sof <= queue[LEAD].sof;
    word.framed <= queue[LEAD].framed;
    word.restart <= queue[LEAD].restart;
    word.cut_after <= queue[LEAD].cut_after;
    word.seq <= queue[LEAD].seq;
    word.cfg <= queue[LEAD].cfg;
    word.sym <= queue[LEAD].sym;
    word.pilot <= queue[LEAD].pilot;
    word.pval <= queue[LEAD].pval;
    word.pmag <= queue[LEAD].pmag;
    idx <= queue[LEAD].idx;
    pquad <= queue[LEAD].pquad;
  endtask

  // the bench samples at the falling edge and counts into checked and failures
  initial begin
    int result;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WORDS=%d", words)) words = 6000;
    $display("RUN %s %s seed %0d lanes %0d delay %0d", NAME, test, seed, LANES, DELAY);
    unit = trg_unit_new(KIND, LANES, DELAY, seed, test);
    for (int k = 0; k <= LEAD; k++) begin
      queue[k] = '{default: '0};
      queue[k].cfg = CFG_DEFAULT;
    end
    rst_n = 1'b0;
    word.valid = 1'b0;
    fork
      forever begin
        @(posedge clk);
        drive();
      end
    join_none
    while (checked < words && failures == 0) @(posedge clk);
    result = trg_unit_finish(unit, COMBOS && test == "random");
    if (failures != 0 || result != 0) $display("FAIL %s %s seed %0d", NAME, test, seed);
    else $display("PASS %s %s seed %0d: %0d words checked", NAME, test, seed, checked);
    $finish;
  end
endmodule
