module trg_slip_step
  import trg_pkg::*;
  import trg_slip_pkg::*;
#(
    parameter int GROUP = 16
) (
    input  logic                         clk,
    input  logic  [GROUP-1:0][IDX_W-1:0] idx,
    input  logic  [IDX_W-1:0]            idx_before,
    input  logic                         restart,
    input  logic  [GROUP-1:0]            pilot,
    input  logic                         head,
    output logic  [GROUP-1:0][      1:0] turn,
    output peak_t [GROUP-1:0]            peak,
    output tail_t [GROUP-1:0]            tail
);
  localparam int DELTA_W = IDX_W + 1;
  localparam int LEVELS = $clog2(GROUP);

  logic  [GROUP-1:0][  IDX_W-1:0]      prior;
  logic  [GROUP-1:0][DELTA_W-1:0]      delta;
  logic  [GROUP-1:0][  IDX_W-1:0]      back;
  logic  [GROUP-1:0]                   over;
  logic  [GROUP-1:0]                   wrap;
  logic  [GROUP-1:0][ STEP_W-1:0]      step;
  logic  [ LEVELS:0][  GROUP-1:0][1:0] turn_level;
  peak_t [ LEVELS:0][  GROUP-1:0]      peak_level;
  tail_t [ LEVELS:0][  GROUP-1:0]      tail_level;

  // fine angle change from the lane before, modulo 32 and with its borrow
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      prior[lane] = (lane == 0) ? idx_before : idx[lane-1];
      delta[lane] = {1'b0, idx[lane]} - {1'b0, prior[lane]};
      back[lane]  = prior[lane] - idx[lane];
      over[lane]  = delta[lane][IDX_W-1] & (|delta[lane][IDX_W-2:0]);
      wrap[lane]  = delta[lane][DELTA_W-1] ? ~delta[lane][IDX_W-1] : over[lane];
    end
  end

  // the count drops on a rise past 16 and climbs on a fall past 16; the
  // unwrapped step is the shorter way round, taken from both differences at
  // once so that no negation follows the subtraction
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      turn_level[0][lane] = wrap[lane] ? (delta[lane][DELTA_W-1] ? 2'd1 : 2'd3) : 2'd0;
      step[lane] = STEP_W'(over[lane] ? back[lane] : delta[lane][IDX_W-1:0]);
    end
    if (restart) begin
      turn_level[0][0] = 2'd0;
      step[0] = '0;
    end
  end

  // scans within the group, free of the carries
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      peak_level[0][lane] = '{
          head: (lane == 0) ? head : pilot[(lane+GROUP-1)%GROUP],
          value: step[lane]
      };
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

  always_ff @(posedge clk) begin
    turn <= turn_level[LEVELS];
    peak <= peak_level[LEVELS];
    tail <= tail_level[LEVELS];
  end
endmodule
