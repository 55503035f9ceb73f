package trg_slip_pkg;

  // a quadrant needs the reference down to pi/64, the step of the fine index
  localparam int REF_W = trg_pkg::PH_W - 5;

  // symbols of one segment, and the corrected symbols of one word
  localparam int COUNT_W = 8;
  localparam int CORR_W = 10;

  // a pilot is left out when it lies more than pi/4 from both neighbours
  localparam int FAR_PHASE = 512;

  // two pilots further apart than 3pi/8 split their segment at its largest step
  localparam int SPLIT_PHASE = 768;

  // unwrapped step, at most pi/4 either way
  localparam int STEP_W = trg_pkg::IDX_W + 1;

  // a segment runs from the lane after a pilot up to and including the next pilot
  typedef struct packed {
    logic              head;
    logic [STEP_W-1:0] value;
  } peak_t;

  typedef struct packed {
    logic              ends;
    logic [STEP_W-1:0] value;
  } tail_t;

  // the earlier operand wins a tie, so a location is the earliest largest step
  function automatic peak_t peak_join(peak_t early, peak_t late);
    peak_t joined;
    joined.head  = early.head | late.head;
    joined.value = (late.head || late.value > early.value) ? late.value : early.value;
    return joined;
  endfunction

  function automatic tail_t tail_join(tail_t early, tail_t late);
    tail_t joined;
    joined.ends  = early.ends | late.ends;
    joined.value = (early.ends || early.value >= late.value) ? early.value : late.value;
    return joined;
  endfunction

  typedef struct packed {
    logic                     avail;
    logic [trg_pkg::PH_W-1:0] phase;
  } pilot_t;

  function automatic logic beyond(logic [trg_pkg::PH_W-1:0] a, logic [trg_pkg::PH_W-1:0] b,
                                  int limit);
    logic [trg_pkg::PH_W-1:0] diff;
    diff = a - b;
    return (diff > trg_pkg::PH_W'(limit)) && (diff < trg_pkg::PH_W'(4096 - limit));
  endfunction

  // quarter turn that brings the fine angle nearest to the reference: the top two bits of
  // reference + 32 - idx, with the borrow of the low bits
  function automatic logic [1:0] nearest(logic [REF_W-1:0] reference, logic [4:0] idx);
    return reference[REF_W-1-:2] + 2'd1 - 2'(reference[4:0] < idx);
  endfunction

  // pi/64 steps beyond which the search angle, turned by the nearest quadrant, is far from the
  // reference, and beyond which the two polarizations of a lane disagree under joint references
  localparam int FAR_STEPS = 6;
  localparam int PAIR_STEPS = 10;

  // search angle turned by the nearest quadrant, less the reference, in -16 to 15 steps
  function automatic logic signed [5:0] residual_of(logic [4:0] reference, logic [4:0] idx);
    logic [4:0] diff;
    diff = reference - idx;
    return $signed({1'b0, diff}) - 6'sd16;
  endfunction

  function automatic logic outside(logic signed [6:0] value, logic signed [6:0] limit);
    return (value > limit) || (value < -limit);
  endfunction

  // fine index moved seven eighths of the way towards the reference, below the quarter turns
  // that the move crosses (-1, 0 or +1)
  function automatic logic [6:0] toward(logic [4:0] idx, logic signed [5:0] residual);
    logic [4:0] magnitude;
    logic [6:0] pull;
    magnitude = (residual < 0) ? 5'(-residual) : 5'(residual);
    pull = (7'(magnitude) * 7'd7) >> 3;
    return (residual < 0) ? 7'({2'b0, idx}) - 7'(pull) : 7'({2'b0, idx}) + 7'(pull);
  endfunction

endpackage
