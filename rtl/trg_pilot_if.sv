interface trg_pilot_if
  import trg_pkg::*;
#(
    parameter int LANES = 256
);
  localparam int NSLOT = nslot(LANES);

  logic                                          valid;
  logic                                          framed;
  logic                                          restart;
  logic                                          cut_after;
  logic      [SEQ_W-1:0]                         seq;
  word_cfg_t                                     cfg;
  // pilot slots: received symbol {Q, I}, known code {b1, b0}, lane, NCO cos and sin
  // pval is one clock behind the other members
  logic      [NSLOT-1:0]                         slot_valid;
  logic      [NSLOT-1:0][      7:0]              lane;
  logic      [      1:0][NSLOT-1:0][2*SYM_W-1:0] rx;
  logic      [      1:0][NSLOT-1:0][        1:0] pval;
  logic      [NSLOT-1:0][ CS_W-1:0]              cos_theta;
  logic      [NSLOT-1:0][ CS_W-1:0]              sin_theta;

  modport src(
      output valid,
      output framed,
      output restart,
      output cut_after,
      output seq,
      output cfg,
      output slot_valid,
      output lane,
      output rx,
      output pval,
      output cos_theta,
      output sin_theta
  );

  modport snk(
      input valid,
      input framed,
      input restart,
      input cut_after,
      input seq,
      input cfg,
      input slot_valid,
      input lane,
      input rx,
      input pval,
      input cos_theta,
      input sin_theta
  );
endinterface
