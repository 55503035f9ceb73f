module trg_slip_scan
  import trg_slip_pkg::*;
#(
    parameter int GROUP = 16
) (
    input  logic  [LANE_W-1:0]      first,
    input  logic  [ GROUP-1:0][1:0] turn,
    input  peak_t [ GROUP-1:0]      peak,
    input  tail_t [ GROUP-1:0]      tail,
    input  logic  [ GROUP-1:0]      pilot,
    input  logic  [       1:0]      turn_carry,
    input  logic  [STEP_W-1:0]      peak_carry_value,
    input  logic  [LANE_W-1:0]      peak_carry_index,
    input  logic  [STEP_W-1:0]      tail_carry,
    output logic  [ GROUP-1:0][1:0] turn_sum,
    output logic  [ GROUP-1:0]      after,
    output logic  [LANE_W-1:0]      pilot_lane,
    output logic  [       1:0]      pilot_turn,
    output logic  [STEP_W-1:0]      pilot_value,
    output logic  [LANE_W-1:0]      pilot_index,
    output logic  [STEP_W-1:0]      last_value,
    output logic  [LANE_W-1:0]      last_index
);
  peak_t [GROUP-1:0]             joined;
  tail_t [GROUP-1:0]             rest;
  logic  [GROUP-1:0][STEP_W-1:0] later;

  // carries from the groups on either side
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      turn_sum[lane] = turn[lane] + turn_carry;
      joined[lane] =
          peak_join('{head: 1'b0, value: peak_carry_value, index: peak_carry_index}, peak[lane]);
      rest[lane] = tail_join(tail[lane], '{ends: 1'b0, value: tail_carry});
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
      after[lane] = joined[lane].value >= later[lane];
    end
  end

  // at most one pilot in a group, since the spacing is 32 or more, so the
  // pilot lane is picked before the carry is joined to keep the carry path short
  logic        has_pilot;
  peak_t       pilot_peak;
  logic  [1:0] pilot_local;

  always_comb begin
    has_pilot   = |pilot;
    pilot_peak  = '0;
    pilot_local = '0;
    pilot_lane  = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      if (pilot[lane]) begin
        pilot_peak |= peak[lane];
        pilot_local |= turn[lane];
        pilot_lane |= first | LANE_W'(lane);
      end
    end
    pilot_turn  = has_pilot ? pilot_local + turn_carry : 2'd0;
    pilot_value = '0;
    pilot_index = '0;
    if (has_pilot && (pilot_peak.head || pilot_peak.value > peak_carry_value)) begin
      pilot_value = pilot_peak.value;
      pilot_index = pilot_peak.index;
    end else if (has_pilot) begin
      pilot_value = peak_carry_value;
      pilot_index = peak_carry_index;
    end
  end

  assign last_value = joined[GROUP-1].value;
  assign last_index = joined[GROUP-1].index;
endmodule
