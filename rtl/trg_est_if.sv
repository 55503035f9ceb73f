interface trg_est_if
  import trg_pkg::*;
#(
    parameter int LANES = 256
);
  localparam int NSLOT = nslot(LANES);

  // estimates of the word at the estimate stage, slot k formed with its predecessor
  logic                                  valid;
  logic      [SEQ_W-1:0]                 seq;
  logic      [1:0][NSLOT-1:0]            est_valid;
  logic      [1:0][NSLOT-1:0][PH_W-1:0]  psi;
  // estimate position relative to lane 0 of the word
  logic      [NSLOT-1:0][9:0]            est_pos;
  logic      [1:0][NSLOT-1:0][MAG_W-1:0] pmag;
  // phase of pilot k of the word alone, 0 in slots without a pilot
  logic      [1:0][NSLOT-1:0][PH_W-1:0]  pphase;
  // slope error at the slope stage
  logic                                  slope_valid;
  logic      [SEQ_W-1:0]                 slope_seq;
  word_cfg_t                             slope_cfg;
  logic      [SLOPE_W-1:0]               slope_err;

  modport src(
      output valid,
      output seq,
      output est_valid,
      output psi,
      output est_pos,
      output pmag,
      output pphase,
      output slope_valid,
      output slope_seq,
      output slope_cfg,
      output slope_err
  );

  modport interp(
      input valid,
      input seq,
      input est_valid,
      input psi,
      input est_pos,
      input pmag
  );

  modport slip(
      input valid,
      input seq,
      input est_valid,
      input pmag,
      input pphase
  );

  modport fo(
      input slope_valid,
      input slope_seq,
      input slope_cfg,
      input slope_err
  );
endinterface
