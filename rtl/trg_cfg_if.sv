interface trg_cfg_if
  import trg_pkg::*;
();
  // superframe start at the input port, for the commit decision
  logic             sof_in;
  // active set and the commit taken by the word in the input register
  word_cfg_t        cfg;
  logic             commit;
  logic [31:0]      seed_x;
  logic [31:0]      seed_y;
  // shadow values for the jump engine
  logic [31:0]      shadow_taps;
  spacing_e         shadow_spacing;
  logic             tables_restart;
  logic             tables_ready;
  // reinitialization decided after word reinit_seq, applied k_lock(LANES) words later
  logic             reinit_valid;
  logic [SEQ_W-1:0] reinit_seq;

  modport csr(
      input sof_in,
      output cfg,
      output commit,
      output seed_x,
      output seed_y,
      output shadow_taps,
      output shadow_spacing,
      output tables_restart,
      input tables_ready,
      output reinit_valid,
      output reinit_seq
  );

  modport ingress(
      output sof_in,
      input cfg,
      input commit,
      input seed_x,
      input seed_y,
      input shadow_taps,
      input shadow_spacing,
      input tables_restart,
      output tables_ready
  );

  modport fo(input reinit_valid, input reinit_seq);
endinterface
