module trg_ingress
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                in_valid,
    input logic                                in_sof,
    input logic               [2*LANES*16-1:0] in_data,
          trg_cfg_if.ingress                   cfg,
          trg_nco_if.ingress                   nco,
          trg_stat_if.ingress                  stat,
          trg_pilot_if.src                     pilots,
          trg_word_if.src                      raw
);
  localparam int NSLOT = nslot(LANES);
  localparam int NROW = 2 * NSLOT;
  localparam int SYMBOL_W = 2 * SYM_W;
  localparam int LANE_W = 8;
  localparam int SLOT_LANE_W = 10;
  // Positions are kept modulo the largest spacing. Their bits below log2(LANES)
  // are always zero and are masked off, so nothing is left of the position
  // logic at LANES = 128 and above.
  localparam int POS_W = 7;
  localparam logic [POS_W-1:0] POS_STEP = POS_W'(LANES);
  localparam logic [POS_W-1:0] POS_USED = ~POS_W'(LANES - 1);
  localparam int RAW_DEPTH = ST_EST - ST_SLOT;
  localparam int STATE_W = 32;

  typedef logic [1:0][LANES-1:0][SYMBOL_W-1:0] word_sym_t;
  typedef logic [1:0][NSLOT-1:0][1:0] word_pval_t;

  typedef struct packed {
    logic             sof;
    logic             framed;
    logic             restart;
    logic [SEQ_W-1:0] seq;
    word_cfg_t        cfg;
    logic [LANES-1:0] pilot;
    word_pval_t       pval;
    word_sym_t        sym;
  } slot_word_t;

  typedef struct packed {
    logic             sof;
    logic             framed;
    logic             restart;
    logic [SEQ_W-1:0] seq;
    word_cfg_t        cfg;
    logic [LANES-1:0] pilot;
  } slot_head_t;

  typedef struct packed {
    slot_word_t word;
    logic       cut_after;
  } raw_word_t;

  // input register
  logic                  valid_s1;
  logic                  sof_s1;
  word_sym_t             sym_s1;
  logic      [SEQ_W-1:0] seq_s1;
  logic      [POS_W-1:0] pos_s1;
  logic      [POS_W-1:0] prior_pos_s1;
  logic                  first_s1;

  // framing context
  logic      [SEQ_W-1:0] seq_next;
  logic      [POS_W-1:0] pos_next;
  logic                  framed_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      sof_s1   <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      sof_s1   <= in_valid & in_sof;
    end
  end

  always_ff @(posedge clk) begin
    sym_s1       <= in_data;
    seq_s1       <= seq_next;
    pos_s1       <= in_sof ? '0 : pos_next;
    prior_pos_s1 <= pos_next;
    first_s1     <= ~framed_seen;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_next    <= '0;
      pos_next    <= '0;
      framed_seen <= 1'b0;
    end else if (in_valid) begin
      seq_next <= seq_next + 1'b1;
      pos_next <= (in_sof ? '0 : pos_next) + POS_STEP;
      if (in_sof) framed_seen <= 1'b1;
    end
  end

  assign nco.acc_valid = valid_s1;
  assign nco.acc_seq   = seq_s1;
  assign stat.framed   = framed_seen;
  assign cfg.sof_s1    = sof_s1;

  // commit of the word at stage 1
  // trg_csr takes the same decision from the same registers one edge later
  logic                         tables_ready;
  logic                         commit_s1;
  word_cfg_t                    cfg_s1;
  logic      [1:0][STATE_W-1:0] seed_s1;

  assign commit_s1 = sof_s1 & cfg.request & tables_ready;
  assign cfg_s1 = commit_s1 ? cfg.shadow : cfg.cfg;
  assign seed_s1 = commit_s1 ? {cfg.shadow_seed_y, cfg.shadow_seed_x} : {cfg.seed_y, cfg.seed_x};

  // framing of the word at stage 1
  typedef struct packed {
    logic [POS_W-1:0] mask;
    logic [POS_W-1:0] first_lane;
    logic             is32;
    logic             is64;
  } grid_t;

  // lane of the first pilot, modulo S
  function automatic grid_t grid_of(spacing_e spacing, logic [6:0] offset, logic [POS_W-1:0] pos);
    grid_t grid;
    case (spacing)
      SPACING_32: grid.mask = POS_W'('h1F);
      SPACING_64: grid.mask = POS_W'('h3F);
      default: grid.mask = POS_W'('h7F);
    endcase
    grid.is32 = (spacing == SPACING_32);
    grid.is64 = (spacing == SPACING_64);
    grid.first_lane = (offset_eff(offset, spacing) - (pos & POS_USED)) & grid.mask;
    return grid;
  endfunction

  logic              framed_s1;
  logic              restart_s1;
  logic              misaligned_s1;
  grid_t             grid_s1;
  logic  [POS_W-1:0] spacing_mask;
  logic  [POS_W-1:0] first_lane;
  logic              spacing_is32;
  logic              spacing_is64;

  // Both sets are decoded side by side, so the commit decision selects late
  // in the lane match.
  assign grid_s1 = commit_s1 ? grid_of(
      cfg.shadow.spacing, cfg.shadow.offset, pos_s1
  ) : grid_of(
      cfg.cfg.spacing, cfg.cfg.offset, pos_s1
  );
  assign spacing_mask = grid_s1.mask;
  assign first_lane = grid_s1.first_lane;
  assign spacing_is32 = grid_s1.is32;
  assign spacing_is64 = grid_s1.is64;

  assign misaligned_s1 = |(prior_pos_s1 & POS_USED & spacing_mask);
  assign framed_s1 = valid_s1 & framed_seen;
  assign restart_s1 = sof_s1 & (first_s1 | commit_s1 | misaligned_s1);

  // pilot lanes
  logic [LANES-1:0] lane_match;
  logic [LANES-1:0] pilot_s1;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_match[l] = ((POS_W'(l) & spacing_mask) == first_lane);
    assign pilot_s1[l]   = framed_s1 & lane_match[l];
  end

  // slot k holds the pilot at lane k * S + first_lane
  logic [NSLOT-1:0][SLOT_LANE_W-1:0]               slot_lane_s1;
  logic [NSLOT-1:0]                                slot_valid_s1;
  logic [NSLOT-1:0][      LANES-1:0]               slot_hit;
  logic [      1:0][      NSLOT-1:0][SYMBOL_W-1:0] slot_rx_s1;
  logic [NSLOT-1:0][       PH_W-1:0]               slot_phase_s1;
  logic [NSLOT-1:0][       CS_W-1:0]               slot_cos_s1;
  logic [NSLOT-1:0][       CS_W-1:0]               slot_sin_s1;

  for (genvar k = 0; k < NSLOT; k++) begin : g_slot
    localparam logic [SLOT_LANE_W-1:0] BASE_32 = SLOT_LANE_W'(k * 32);
    localparam logic [SLOT_LANE_W-1:0] BASE_64 = SLOT_LANE_W'(k * 64);
    localparam logic [SLOT_LANE_W-1:0] BASE_128 = SLOT_LANE_W'(k * 128);

    assign slot_lane_s1[k] = (spacing_is32 ? BASE_32 : spacing_is64 ? BASE_64 : BASE_128) +
        SLOT_LANE_W'(first_lane);
    assign slot_valid_s1[k] = framed_s1 & (slot_lane_s1[k] < SLOT_LANE_W'(LANES));

    for (genvar l = 0; l < LANES; l++) begin : g_hit
      localparam bit IN_32 = ((l >> 5) == k);
      localparam bit IN_64 = ((l >> 6) == k);
      localparam bit IN_128 = ((l >> 7) == k);

      assign slot_hit[k][l] = lane_match[l] &
          (spacing_is32 ? IN_32 : spacing_is64 ? IN_64 : IN_128);
    end

    // lane to slot, one hot
    always_comb begin
      slot_rx_s1[0][k] = '0;
      slot_rx_s1[1][k] = '0;
      slot_phase_s1[k] = '0;
      for (int l = 0; l < LANES; l++) begin
        slot_rx_s1[0][k] |= sym_s1[0][l] & {SYMBOL_W{slot_hit[k][l]}};
        slot_rx_s1[1][k] |= sym_s1[1][l] & {SYMBOL_W{slot_hit[k][l]}};
        slot_phase_s1[k] |= nco.lane_phase_early[l] & {PH_W{slot_hit[k][l]}};
      end
    end

    trg_sincos u_sincos (
        .phase  (slot_phase_s1[k]),
        .cos_out(slot_cos_s1[k]),
        .sin_out(slot_sin_s1[k])
    );
  end

  // slot register, stage 2
  logic                                              valid_s2;
  logic                                              commit_s2;
  logic                                              cut_after_s2;
  slot_head_t                                        head_s2;
  word_sym_t                                         sym_s2;
  logic       [      1:0][STATE_W-1:0]               seed_s2;
  logic       [NSLOT-1:0]                            slot_valid_s2;
  logic       [NSLOT-1:0][ LANE_W-1:0]               slot_lane_s2;
  logic       [      1:0][  NSLOT-1:0][SYMBOL_W-1:0] slot_rx_s2;
  logic       [NSLOT-1:0][   CS_W-1:0]               slot_cos_s2;
  logic       [NSLOT-1:0][   CS_W-1:0]               slot_sin_s2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_s2      <= 1'b0;
      commit_s2     <= 1'b0;
      slot_valid_s2 <= '0;
    end else begin
      valid_s2      <= valid_s1;
      commit_s2     <= commit_s1;
      slot_valid_s2 <= slot_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    head_s2.sof     <= sof_s1;
    head_s2.framed  <= framed_s1;
    head_s2.restart <= restart_s1;
    head_s2.seq     <= seq_s1;
    head_s2.cfg     <= cfg_s1;
    head_s2.pilot   <= pilot_s1;
    sym_s2          <= sym_s1;
    seed_s2         <= seed_s1;
    for (int k = 0; k < NSLOT; k++) slot_lane_s2[k] <= LANE_W'(slot_lane_s1[k]);
    slot_rx_s2  <= slot_rx_s1;
    slot_cos_s2 <= slot_cos_s1;
    slot_sin_s2 <= slot_sin_s1;
  end

  // the next clock decides the cut
  assign cut_after_s2 = valid_s2 & (~valid_s1 | restart_s1);

  // pilot codes at stage 2
  // The jump tables of taps that change at edge E are ready one edge after E,
  // so the codes of a word are formed a stage after its commit.
  logic       [    31:0][STATE_W-1:0] engine_matrix;
  logic       [NROW-1:0][STATE_W-1:0] engine_rows;
  word_pval_t                         code_s2;
  word_pval_t                         pval_s2;
  slot_word_t                         word_s2;

  trg_lfsr_jump #(
      .LANES(LANES)
  ) u_lfsr_jump (
      .clk      (clk),
      .rst_n    (rst_n),
      .regs_live(cfg.regs_live),
      .taps     (cfg.taps_next),
      .spacing  (cfg.shadow.spacing),
      .ready    (tables_ready),
      .matrix   (engine_matrix),
      .rows     (engine_rows)
  );

  assign cfg.tables_ready = tables_ready;

  trg_ingress_lfsr #(
      .LANES(LANES)
  ) u_lfsr (
      .clk          (clk),
      .rst_n        (rst_n),
      .word_valid   (valid_s2),
      .word_sof     (head_s2.sof),
      .word_pilots  (slot_valid_s2[0]),
      .commit       (commit_s2),
      .seed         (seed_s2),
      .engine_matrix(engine_matrix),
      .engine_rows  (engine_rows),
      .code         (code_s2)
  );

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < NSLOT; k++) pval_s2[p][k] = slot_valid_s2[k] ? code_s2[p][k] : 2'b00;
    end
  end

  assign word_s2 = '{
          sof: head_s2.sof,
          framed: head_s2.framed,
          restart: head_s2.restart,
          seq: head_s2.seq,
          cfg: head_s2.cfg,
          pilot: head_s2.pilot,
          pval: pval_s2,
          sym: sym_s2
      };

  // stage 3, the codes one clock behind the slots
  slot_word_t word_s3;
  logic       cut_after_s3;

  always_ff @(posedge clk) begin
    word_s3      <= word_s2;
    cut_after_s3 <= cut_after_s2;
  end

  assign pilots.valid = valid_s2;
  assign pilots.framed = head_s2.framed;
  assign pilots.restart = head_s2.restart;
  assign pilots.cut_after = cut_after_s2;
  assign pilots.seq = head_s2.seq;
  assign pilots.cfg = head_s2.cfg;
  assign pilots.slot_valid = slot_valid_s2;
  assign pilots.lane = slot_lane_s2;
  assign pilots.rx = slot_rx_s2;
  assign pilots.pval = word_s3.pval;
  assign pilots.cos_theta = slot_cos_s2;
  assign pilots.sin_theta = slot_sin_s2;

  // raw delay line to the estimate stage
  raw_word_t raw_in;
  raw_word_t raw_out;

  assign raw_in = '{word: word_s3, cut_after: cut_after_s3};

  trg_delay #(
      .W    ($bits(raw_word_t)),
      .DEPTH(RAW_DEPTH - 1)
  ) u_raw_delay (
      .clk (clk),
      .din (raw_in),
      .dout(raw_out)
  );

  trg_valid_delay #(
      .DEPTH(RAW_DEPTH)
  ) u_raw_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (valid_s2),
      .dout (raw.valid)
  );

  assign raw.sof = raw_out.word.sof;
  assign raw.framed = raw_out.word.framed;
  assign raw.restart = raw_out.word.restart;
  assign raw.cut_after = raw_out.cut_after;
  assign raw.seq = raw_out.word.seq;
  assign raw.cfg = raw_out.word.cfg;
  assign raw.sym = raw_out.word.sym;
  assign raw.pilot = raw_out.word.pilot;
  assign raw.pval = raw_out.word.pval;
  assign raw.pmag = '0;
endmodule
