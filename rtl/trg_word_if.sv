interface trg_word_if
  import trg_pkg::*;
#(
    parameter int LANES = 256,
    parameter int W = SYM_W
);
  localparam int NSLOT = nslot(LANES);

  logic                                 valid;
  logic                                 sof;
  logic                                 framed;
  logic                                 restart;
  logic                                 cut_after;
  logic      [SEQ_W-1:0]                seq;
  word_cfg_t                            cfg;
  // symbols as {Q, I}
  logic      [1:0][LANES-1:0][2*W-1:0]  sym;
  logic      [LANES-1:0]                pilot;
  logic      [1:0][NSLOT-1:0][1:0]      pval;
  logic      [1:0][NSLOT-1:0][MAG_W-1:0] pmag;

  modport src(
      output valid,
      output sof,
      output framed,
      output restart,
      output cut_after,
      output seq,
      output cfg,
      output sym,
      output pilot,
      output pval,
      output pmag
  );

  modport snk(
      input valid,
      input sof,
      input framed,
      input restart,
      input cut_after,
      input seq,
      input cfg,
      input sym,
      input pilot,
      input pval,
      input pmag
  );
endinterface
