interface trg_stat_if
  import trg_pkg::*;
();
  // framing
  logic                  framed;
  // loop
  logic [NCO_W-1:0]      freq;
  // slip events of the word at the quadrant stage
  logic                  slip_valid;
  logic [SEQ_W-1:0]      slip_seq;
  logic [1:0][3:0]       slip_count;
  logic [1:0][9:0]       corr_count;
  // pilot and error power of the word leaving the block
  logic                  pow_valid;
  logic                  pow_restart;
  word_cfg_t             pow_cfg;
  logic [SEQ_W-1:0]      pow_seq;
  logic [4:0]            pow_npilot;
  logic [POW_W-1:0]      pilot_pow;
  logic [POW_W-1:0]      error_pow;
  // lock flag lookup for the word one stage before the output register
  logic [SEQ_W-1:0]      flag_seq;
  logic                  lock_flag;

  modport ingress(output framed);
  modport fo(output freq);
  modport slip(output slip_valid, output slip_seq, output slip_count, output corr_count);
  modport comp(
      output pow_valid,
      output pow_restart,
      output pow_cfg,
      output pow_seq,
      output pow_npilot,
      output pilot_pow,
      output error_pow,
      output flag_seq,
      input lock_flag
  );
  modport csr(
      input framed,
      input freq,
      input slip_valid,
      input slip_seq,
      input slip_count,
      input corr_count,
      input pow_valid,
      input pow_restart,
      input pow_cfg,
      input pow_seq,
      input pow_npilot,
      input pilot_pow,
      input error_pow,
      input flag_seq,
      output lock_flag
  );
endinterface
