interface trg_cfg_if
  import trg_pkg::*;
();
  // active set, loaded one edge after the commit word
  word_cfg_t             cfg;
  logic      [     31:0] seed_x;
  logic      [     31:0] seed_y;
  // shadow set and commit request
  word_cfg_t             shadow;
  logic      [     31:0] shadow_seed_x;
  logic      [     31:0] shadow_seed_y;
  logic                  request;
  // the shadow taps as they will stand after the next edge
  logic      [     31:0] taps_next;
  // register file out of its presetn reset
  logic                  regs_live;
  // superframe start of the word in the input register
  logic                  sof_s1;
  // jump tables out of their start-up
  logic                  tables_ready;
  // reinitialization decided after word reinit_seq, applied k_lock(LANES) words later
  logic                  reinit_valid;
  logic      [SEQ_W-1:0] reinit_seq;

  modport csr(
      output cfg,
      output seed_x,
      output seed_y,
      output shadow,
      output shadow_seed_x,
      output shadow_seed_y,
      output request,
      output taps_next,
      output regs_live,
      input sof_s1,
      input tables_ready,
      output reinit_valid,
      output reinit_seq
  );

  modport ingress(
      input cfg,
      input seed_x,
      input seed_y,
      input shadow,
      input shadow_seed_x,
      input shadow_seed_y,
      input request,
      input taps_next,
      input regs_live,
      output sof_s1,
      output tables_ready
  );

  modport fo(input reinit_valid, input reinit_seq);
endinterface
