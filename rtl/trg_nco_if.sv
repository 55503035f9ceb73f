interface trg_nco_if
  import trg_pkg::*;
#(
    parameter int LANES = 256
);
  // accepted word, from the input register
  logic                              acc_valid;
  logic [SEQ_W-1:0]                  acc_seq;
  // lane phases of the word in the input register (stage 1)
  logic [LANES-1:0][PH_W-1:0]        lane_phase_early;
  // lane phases of the word at the estimate stage
  logic [LANES-1:0][PH_W-1:0]        lane_phase;

  modport fo(
      input acc_valid,
      input acc_seq,
      output lane_phase_early,
      output lane_phase
  );

  modport ingress(
      output acc_valid,
      output acc_seq,
      input lane_phase_early
  );

  modport interp(input lane_phase);
endinterface
