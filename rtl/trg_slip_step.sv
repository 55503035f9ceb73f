module trg_slip_step
  import trg_pkg::*;
#(
    parameter int GROUP = 16
) (
    input  logic                        clk,
    input  logic [GROUP-1:0][IDX_W-1:0] idx,
    input  logic [IDX_W-1:0]            idx_before,
    input  logic                        restart,
    output logic [GROUP-1:0][      1:0] turn
);
  localparam int DELTA_W = IDX_W + 1;
  localparam int LEVELS = $clog2(GROUP);

  logic [GROUP-1:0][  IDX_W-1:0]      prior;
  logic [GROUP-1:0][DELTA_W-1:0]      delta;
  logic [GROUP-1:0]                   wrap;
  logic [ LEVELS:0][  GROUP-1:0][1:0] turn_level;

  // the count drops on a rise past 16 and climbs on a fall past 16
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      prior[lane] = (lane == 0) ? idx_before : idx[lane-1];
      delta[lane] = {1'b0, idx[lane]} - {1'b0, prior[lane]};
      wrap[lane] = delta[lane][DELTA_W-1] ? ~delta[lane][IDX_W-1] :
          delta[lane][IDX_W-1] & (|delta[lane][IDX_W-2:0]);
      turn_level[0][lane] = wrap[lane] ? (delta[lane][DELTA_W-1] ? 2'd1 : 2'd3) : 2'd0;
    end
    if (restart) turn_level[0][0] = 2'd0;
  end

  // count within the group, free of the carries
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << level;

    always_comb begin
      for (int lane = 0; lane < GROUP; lane++) begin
        if (lane >= SPAN)
          turn_level[level+1][lane] = turn_level[level][lane] + turn_level[level][lane-SPAN];
        else turn_level[level+1][lane] = turn_level[level][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    turn <= turn_level[LEVELS];
  end
endmodule
