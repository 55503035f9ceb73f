module trg_slip_front
  import trg_slip_pkg::*;
#(
    parameter int GROUP = 16
) (
    input  logic  [ GROUP-1:0][1:0] turn,
    input  peak_t [ GROUP-1:0]      peak,
    input  logic  [ GROUP-1:0]      pilot,
    output logic  [       1:0]      pilot_turn,
    output peak_t                   pilot_peak,
    output logic  [STEP_W-1:0]      front
);
  // at most one pilot in a group, since the spacing is 32 or more
  always_comb begin
    pilot_turn = '0;
    pilot_peak = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      if (pilot[lane]) begin
        pilot_turn |= turn[lane];
        pilot_peak |= peak[lane];
      end
    end
  end

  // largest step up to the group's pilot, or over the whole group
  assign front = (|pilot) ? pilot_peak.value : peak[GROUP-1].value;
endmodule
