module trg_slip_scan #(
    parameter int GROUP  = 16,
    parameter int FIRST  = 0,
    parameter int LANE_W = 8,
    parameter int STEP_W = 6
) (
    input  logic [ GROUP-1:0][       1:0] turn,
    input  logic [ GROUP-1:0][STEP_W-1:0] step,
    input  logic [ GROUP-1:0]             pilot,
    input  logic                          head,
    output logic [       1:0]             turn_total,
    output logic                          peak_head,
    output logic [STEP_W-1:0]             peak_value,
    output logic [LANE_W-1:0]             peak_index,
    output logic                          tail_end,
    output logic [STEP_W-1:0]             tail_value,
    input  logic [       1:0]             turn_carry,
    input  logic [STEP_W-1:0]             peak_carry_value,
    input  logic [LANE_W-1:0]             peak_carry_index,
    input  logic [STEP_W-1:0]             tail_carry,
    output logic [ GROUP-1:0][       1:0] turn_sum,
    output logic [ GROUP-1:0]             after,
    output logic [LANE_W-1:0]             pilot_lane,
    output logic [       1:0]             pilot_turn,
    output logic [STEP_W-1:0]             pilot_value,
    output logic [LANE_W-1:0]             pilot_index,
    output logic [STEP_W-1:0]             last_value,
    output logic [LANE_W-1:0]             last_index
);
  localparam int LEVELS = $clog2(GROUP);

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

  logic  [ LEVELS:0][ GROUP-1:0][1:0] turn_level;
  peak_t [ LEVELS:0][ GROUP-1:0]      peak_level;
  tail_t [ LEVELS:0][ GROUP-1:0]      tail_level;
  peak_t [GROUP-1:0]                  peak;
  tail_t [GROUP-1:0]                  rest;
  logic  [GROUP-1:0][STEP_W-1:0]      later;

  // local scans, free of the carries
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      turn_level[0][lane] = turn[lane];
      peak_level[0][lane].head = (lane == 0) ? head : pilot[(lane+GROUP-1)%GROUP];
      peak_level[0][lane].value = step[lane];
      peak_level[0][lane].index = LANE_W'(FIRST + lane);
      tail_level[0][lane] = '{ends: pilot[lane], value: step[lane]};
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << level;

    always_comb begin
      for (int lane = 0; lane < GROUP; lane++) begin
        if (lane >= SPAN) begin
          turn_level[level+1][lane] = turn_level[level][lane] + turn_level[level][lane-SPAN];
          peak_level[level+1][lane] =
              peak_join(peak_level[level][lane-SPAN], peak_level[level][lane]);
        end else begin
          turn_level[level+1][lane] = turn_level[level][lane];
          peak_level[level+1][lane] = peak_level[level][lane];
        end
        if (lane + SPAN < GROUP) begin
          tail_level[level+1][lane] =
              tail_join(tail_level[level][lane], tail_level[level][lane+SPAN]);
        end else begin
          tail_level[level+1][lane] = tail_level[level][lane];
        end
      end
    end
  end

  assign turn_total = turn_level[LEVELS][GROUP-1];
  assign peak_head  = peak_level[LEVELS][GROUP-1].head;
  assign peak_value = peak_level[LEVELS][GROUP-1].value;
  assign peak_index = peak_level[LEVELS][GROUP-1].index;
  assign tail_end   = tail_level[LEVELS][0].ends;
  assign tail_value = tail_level[LEVELS][0].value;

  // carries from the groups on either side
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      turn_sum[lane] = turn_level[LEVELS][lane] + turn_carry;
      peak[lane] = peak_join('{head: 1'b0, value: peak_carry_value, index: peak_carry_index},
                             peak_level[LEVELS][lane]);
      rest[lane] = tail_join(tail_level[LEVELS][lane], '{ends: 1'b0, value: tail_carry});
    end
    for (int lane = 0; lane < GROUP; lane++) begin
      if (pilot[lane]) later[lane] = '0;
      else if (lane == GROUP - 1) later[lane] = tail_carry;
      else later[lane] = rest[lane+1].value;
    end
  end

  // at or after the earliest largest step of its segment
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      after[lane] = peak[lane].value >= later[lane];
    end
  end

  // at most one pilot in a group, since the spacing is 32 or more
  always_comb begin
    pilot_lane  = '0;
    pilot_turn  = '0;
    pilot_value = '0;
    pilot_index = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      if (pilot[lane]) begin
        pilot_lane |= LANE_W'(FIRST + lane);
        pilot_turn |= turn_sum[lane];
        pilot_value |= peak[lane].value;
        pilot_index |= peak[lane].index;
      end
    end
  end

  assign last_value = peak[GROUP-1].value;
  assign last_index = peak[GROUP-1].index;
endmodule
