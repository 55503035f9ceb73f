module trg_slip_scan
  import trg_slip_pkg::*;
#(
    parameter int GROUP = 16
) (
    input  logic  [ GROUP-1:0][1:0] turn,
    input  peak_t [ GROUP-1:0]      peak,
    input  tail_t [ GROUP-1:0]      tail,
    input  logic  [ GROUP-1:0]      pilot,
    input  logic  [       1:0]      turn_carry,
    input  logic  [STEP_W-1:0]      peak_carry,
    input  logic  [STEP_W-1:0]      tail_carry,
    output logic  [ GROUP-1:0][1:0] turn_sum,
    output logic  [ GROUP-1:0]      after,
    output logic  [STEP_W-1:0]      last_value
);
  peak_t                         carry;
  logic  [GROUP-1:0][STEP_W-1:0] joined;
  tail_t [GROUP-1:0]             rest;
  logic  [GROUP-1:0][STEP_W-1:0] later;

  // the head flag of the last join is not needed
  // verilator lint_off UNUSEDSIGNAL
  peak_t                         last;
  // verilator lint_on UNUSEDSIGNAL

  assign carry = '{head: 1'b0, value: peak_carry};

  // carries from the groups on either side
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      turn_sum[lane] = turn[lane] + turn_carry;
      joined[lane] = peak_join(carry, peak[lane]).value;
      rest[lane] = tail_join(tail[lane], '{ends: 1'b0, value: tail_carry});
    end
    for (int lane = 0; lane < GROUP; lane++) begin
      if (pilot[lane]) later[lane] = '0;
      else if (lane == GROUP - 1) later[lane] = tail_carry;
      else later[lane] = rest[lane+1].value;
    end
  end

  // at or after the earliest largest step of its segment within the word
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      after[lane] = joined[lane] >= later[lane];
    end
  end

  assign last = peak_join(carry, peak[GROUP-1]);
  assign last_value = last.value;
endmodule
