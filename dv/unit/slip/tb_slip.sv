module tb_slip;
  import trg_pkg::*;
  import trg_unit_pkg::*;

  parameter int LANES = 16;

  localparam int NSLOT = nslot(LANES);
  localparam int LAG = 2;
  localparam int DELAY = st_quad(LANES) - st_fine(LANES) + LAG;

  logic clk;
  logic rst_n;

  trg_word_if #(.LANES(LANES), .W(CSYM_W)) word ();
  trg_est_if #(.LANES(LANES)) est ();
  trg_fine_if #(.LANES(LANES)) fine ();
  trg_quad_if #(.LANES(LANES)) quad ();
  trg_stat_if stat ();

  trg_slip #(
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .word (word),
      .est  (est),
      .fine (fine),
      .quad (quad),
      .stat (stat)
  );

  bit in_flight[DELAY];

  // the quadrants, rotations and slip flags are held until the slip record of their word leaves
  logic [LAG-1:0][1:0][LANES-1:0][1:0] quad_hold;
  logic [LAG-1:0][1:0][LANES-1:0][IDX_W-1:0] rot_hold;
  logic [LAG-1:0][1:0]                 slip_hold;

  trg_unit_driver #(
      .LANES(LANES),
      .KIND (1),
      .NAME ("slip"),
      .DELAY(DELAY),
      .LEAD (st_fine(LANES) - ST_EST)
  ) driver (
      .clk   (clk),
      .rst_n (rst_n),
      .word  (word),
      .idx   (fine.idx),
      .pquad (fine.pquad),
      .pphase(est.pphase)
  );

  // estimate fields that the unit does not read
  assign est.valid = 1'b0;
  assign est.seq = '0;
  assign est.est_valid = '0;
  assign est.pmag = '0;

  task automatic sample();
    bit valid = word.valid && rst_n;
    pilot_t pilot = '0;
    pval_t pval = '0;
    pval_t pquad = '0;
    pmag_t pmag = '0;
    pmag_t pphase = '0;
    idx_t idx = '0;
    idx_t out_quad = '0;
    idx_t out_rot = '0;
    counts_t counts;
    pilot[LANES-1:0] = word.pilot;
    pval[2*NSLOT*2-1:0] = word.pval;
    pmag[2*NSLOT*MAG_W-1:0] = word.pmag;
    pphase[2*NSLOT*PH_W-1:0] = driver.word_pphase;
    idx[2*LANES*IDX_W-1:0] = fine.idx;
    pquad[2*NSLOT*2-1:0] = fine.pquad;
    out_quad[2*LANES*2-1:0] = quad_hold[LAG-1];
    out_rot[2*LANES*IDX_W-1:0] = rot_hold[LAG-1];
    counts = {stat.corr_count, stat.slip_count};

    if (in_flight[DELAY-1]) driver.checked++;
    if (trg_unit_sample(driver.unit, int'(rst_n), int'(valid), int'(word.sof), int'(word.framed),
                        int'(word.restart), int'(word.cut_after), int'(word.cfg.fmt),
                        int'(word.cfg.est), int'(word.cfg.spacing), int'(word.cfg.offset),
                        int'(word.cfg.pol_avg), int'(word.cfg.phases16), int'(word.cfg.sliding),
                        int'(word.cfg.window), int'(word.cfg.joint), int'(word.cfg.floor), '0, pilot,
                        pval, pmag, pphase, idx, pquad, int'(in_flight[DELAY-1]), out_quad, '0,
                        out_rot, int'(slip_hold[LAG-1]), int'(stat.slip_valid === 1'b1), int'(stat.slip_seq),
                        counts) != 0)
      driver.failures++;

    // quad has no valid bit, so the bench tracks the words in flight itself
    for (int k = LAG - 1; k > 0; k--) begin
      quad_hold[k] = quad_hold[k-1];
      rot_hold[k]  = rot_hold[k-1];
      slip_hold[k] = slip_hold[k-1];
    end
    quad_hold[0] = quad.quad;
    rot_hold[0]  = quad.idx;
    slip_hold[0] = quad.slip;
    for (int k = DELAY - 1; k > 0; k--) in_flight[k] = in_flight[k-1];
    in_flight[0] = valid;
    if (!rst_n) in_flight = '{default: 1'b0};
  endtask

  initial begin
    in_flight = '{default: 1'b0};
    forever begin
      @(negedge clk);
      sample();
    end
  end
endmodule
