package trg_slip_pkg;

  // a quadrant needs the reference down to pi/64, the step of the fine index
  localparam int REF_W = trg_pkg::PH_W - 5;

  // symbols of one segment, and the corrected symbols of one word
  localparam int COUNT_W = 8;
  localparam int CORR_W = 10;

  // a pilot is left out when it lies more than pi/4 from both neighbours
  localparam int FAR_PHASE = 512;

  typedef struct packed {
    logic                     avail;
    logic [trg_pkg::PH_W-1:0] phase;
  } pilot_t;

  function automatic logic far(logic [trg_pkg::PH_W-1:0] a, logic [trg_pkg::PH_W-1:0] b);
    logic [trg_pkg::PH_W-1:0] diff;
    diff = a - b;
    return (diff > trg_pkg::PH_W'(FAR_PHASE)) && (diff < trg_pkg::PH_W'(4096 - FAR_PHASE));
  endfunction

  // quarter turn that brings the fine angle nearest to the reference: the top two bits of
  // reference + 32 - idx, with the borrow of the low bits
  function automatic logic [1:0] nearest(logic [REF_W-1:0] reference, logic [4:0] idx);
    return reference[REF_W-1-:2] + 2'd1 - 2'(reference[4:0] < idx);
  endfunction

endpackage
