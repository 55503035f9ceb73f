package trg_slip_pkg;

  // unwrapped step and lane index, sized for the largest lane count
  localparam int STEP_W = trg_pkg::IDX_W + 1;
  localparam int LANE_W = 8;

  // symbols corrected by one slip
  localparam int COUNT_W = 8;

  // a segment with a step of pi/8 or more is never taken back whole
  localparam int STEP_STEEP = 8;

  // a segment runs from the lane after a pilot up to and including the next pilot
  typedef struct packed {
    logic              head;
    logic [STEP_W-1:0] value;
    logic [LANE_W-1:0] index;
  } peak_t;

  typedef struct packed {
    logic              ends;
    logic [STEP_W-1:0] value;
  } tail_t;

  // the earlier operand wins a tie, so the index is the earliest largest step
  function automatic peak_t peak_join(peak_t early, peak_t late);
    peak_t joined;
    joined.head = early.head | late.head;
    if (late.head || late.value > early.value) begin
      joined.value = late.value;
      joined.index = late.index;
    end else begin
      joined.value = early.value;
      joined.index = early.index;
    end
    return joined;
  endfunction

  function automatic tail_t tail_join(tail_t early, tail_t late);
    tail_t joined;
    joined.ends  = early.ends | late.ends;
    joined.value = (early.ends || early.value >= late.value) ? early.value : late.value;
    return joined;
  endfunction

  // pilot code {b1, b0} to its quadrant
  function automatic logic [1:0] code_quadrant(logic [1:0] code);
    return {code[1], code[1] ^ code[0]};
  endfunction

endpackage
