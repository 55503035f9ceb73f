module trg_slip_scan
  import trg_slip_pkg::*;
#(
    parameter int GROUP = 16
) (
    input  logic  [LANE_W-1:0]             first,
    input  logic  [ GROUP-1:0][       1:0] turn,
    input  logic  [ GROUP-1:0]             peak_head,
    input  logic  [ GROUP-1:0][STEP_W-1:0] peak_value,
    input  logic  [LANE_W-1:0]             last_peak_index,
    input  tail_t [ GROUP-1:0]             tail,
    input  logic  [ GROUP-1:0]             pilot,
    input  peak_t                          pilot_peak,
    input  logic  [       1:0]             turn_carry,
    input  logic  [STEP_W-1:0]             peak_carry_value,
    input  logic  [LANE_W-1:0]             peak_carry_index,
    input  logic  [STEP_W-1:0]             tail_carry,
    output logic  [ GROUP-1:0][       1:0] turn_sum,
    output logic  [ GROUP-1:0]             after,
    output logic  [LANE_W-1:0]             pilot_lane,
    output logic  [LANE_W-1:0]             pilot_index,
    output logic                           pilot_steep,
    output logic  [STEP_W-1:0]             last_value,
    output logic  [LANE_W-1:0]             last_index
);
  peak_t                         carry;
  logic  [GROUP-1:0][STEP_W-1:0] joined;
  tail_t [GROUP-1:0]             rest;
  logic  [GROUP-1:0][STEP_W-1:0] later;

  // the head flag of the last join is not needed
  // verilator lint_off UNUSEDSIGNAL
  peak_t                         last;
  // verilator lint_on UNUSEDSIGNAL

  assign carry = '{head: 1'b0, value: peak_carry_value, index: peak_carry_index};

  // carries from the groups on either side
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      turn_sum[lane] = turn[lane] + turn_carry;
      joined[lane] =
          peak_join(carry, '{head: peak_head[lane], value: peak_value[lane], index: '0}).value;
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
      after[lane] = joined[lane] >= later[lane];
    end
  end

  // location of the largest step up to the group's pilot
  always_comb begin
    pilot_lane  = '0;
    pilot_index = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      if (pilot[lane]) pilot_lane |= first | LANE_W'(lane);
    end
    if (|pilot) begin
      if (pilot_peak.head || pilot_peak.value > peak_carry_value) pilot_index = pilot_peak.index;
      else pilot_index = peak_carry_index;
    end
  end

  // a step of pi/8 or more up to the group's pilot
  assign pilot_steep = (pilot_peak.value >= STEP_W'(STEP_STEEP)) |
      (~pilot_peak.head & (peak_carry_value >= STEP_W'(STEP_STEEP)));

  assign last = peak_join(
      carry, '{head: peak_head[GROUP-1], value: peak_value[GROUP-1], index: last_peak_index}
  );
  assign last_value = last.value;
  assign last_index = last.index;
endmodule
