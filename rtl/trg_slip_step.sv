module trg_slip_step
  import trg_pkg::*;
#(
    parameter int GROUP  = 16,
    parameter int STEP_W = 6
) (
    input  logic                         clk,
    input  logic [GROUP-1:0][ IDX_W-1:0] idx,
    input  logic [IDX_W-1:0]             idx_before,
    input  logic                         restart,
    output logic [GROUP-1:0][       1:0] turn,
    output logic [GROUP-1:0][STEP_W-1:0] step
);
  localparam int DELTA_W = IDX_W + 1;
  localparam logic [IDX_W-1:0] TURN_LIMIT = IDX_W'(16);

  logic signed [GROUP-1:0][DELTA_W-1:0] delta;
  logic        [GROUP-1:0][  IDX_W-1:0] size;
  logic        [GROUP-1:0]              wrap;
  logic        [GROUP-1:0][        1:0] turn_next;
  logic        [GROUP-1:0][ STEP_W-1:0] step_next;

  // fine angle change from the lane before
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      delta[lane] = {1'b0, idx[lane]} - {1'b0, (lane == 0) ? idx_before : idx[lane-1]};
      size[lane]  = delta[lane][DELTA_W-1] ? IDX_W'(-delta[lane]) : delta[lane][IDX_W-1:0];
      wrap[lane]  = size[lane] > TURN_LIMIT;
    end
  end

  // the count drops on a rise past 16 and climbs on a fall past 16, and the
  // unwrapped step then has |s| = 32 - |delta|
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      turn_next[lane] = wrap[lane] ? (delta[lane][DELTA_W-1] ? 2'd1 : 2'd3) : 2'd0;
      step_next[lane] = wrap[lane] ? STEP_W'(6'd32 - 6'(size[lane])) : STEP_W'(size[lane]);
    end
    if (restart) begin
      turn_next[0] = 2'd0;
      step_next[0] = '0;
    end
  end

  always_ff @(posedge clk) begin
    turn <= turn_next;
    step <= step_next;
  end
endmodule
