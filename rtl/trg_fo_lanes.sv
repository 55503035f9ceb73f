module trg_fo_lanes
  import trg_pkg::*;
#(
    parameter  int LANES   = 256,
    parameter  int GROUP   = 16,
    parameter  int INC_W   = 16,
    parameter  int SCALE_W = INC_W + $clog2(GROUP),
    localparam int GROUPS  = LANES / GROUP,
    localparam int INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // a port rather than a parameter, so that every group is one module
    input  logic [INDEX_W-1:0]              group_index,
    // look-ahead feed, advanced by every word at stage 1
    input  logic                            acc_valid,
    input  logic [  INC_W-1:0]              inc_ahead_next,
    input  logic [  GROUP-1:0][SCALE_W-1:0] scale_next,
    output logic [  GROUP-1:0][   PH_W-1:0] phase_early,
    // base and increment of the word at stage 7, lane scales at stage 9
    input  logic [  NCO_W-1:0]              est_base,
    input  logic [  INC_W-1:0]              est_inc,
    input  logic [  GROUP-1:0][SCALE_W-1:0] est_scale,
    output logic [  GROUP-1:0][   PH_W-1:0] lane_phase
);
  localparam int GROUP_LOG2 = $clog2(GROUP);
  localparam logic [NCO_W-1:0] HALF = NCO_W'(1) << (NCO_W - PH_W - 1);

  function automatic logic [NCO_W-1:0] scale(logic signed [INC_W-1:0] step,
                                             logic [NCO_W-1:0] factor);
    logic signed [NCO_W-1:0] wide;
    wide = NCO_W'(step);
    return wide * factor;
  endfunction

  // increment times the first lane of the group
  function automatic logic [NCO_W-1:0] group_offset(logic signed [INC_W-1:0] step,
                                                    logic [INDEX_W-1:0] index);
    logic signed [INC_W+INDEX_W:0] product;
    product = step * $signed({1'b0, index});
    return NCO_W'(product) << GROUP_LOG2;
  endfunction

  // with n the next word to reach stage 1, the registers below hold
  // phase_early = nco(n), lane_scale = j * inc(n + 1),
  // group_base = base(n + 1) + HALF + first lane * inc(n + 1),
  // base_after = base(n + 2) + HALF, offset_after = first lane * inc(n + 2),
  // inc_after = inc(n + 2) and inc_ahead = inc(n + 3).
  logic [INC_W-1:0]              inc_ahead;
  logic [INC_W-1:0]              inc_after;
  logic [NCO_W-1:0]              offset_after;
  logic [NCO_W-1:0]              base_after;
  logic [NCO_W-1:0]              group_base;
  logic [GROUP-1:0][SCALE_W-1:0] lane_scale;
  logic [GROUP-1:0][  NCO_W-1:0] phase_sum;

  for (genvar lane = 0; lane < GROUP; lane++) begin : g_sum
    assign phase_sum[lane] = group_base + NCO_W'($signed(lane_scale[lane]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_ahead <= '0;
      inc_after <= '0;
      offset_after <= '0;
      base_after <= HALF;
      group_base <= HALF;
      lane_scale <= '0;
      phase_early <= '0;
    end else if (acc_valid) begin
      inc_ahead <= inc_ahead_next;
      inc_after <= inc_ahead;
      offset_after <= group_offset(inc_ahead, group_index);
      base_after <= base_after + scale(inc_after, NCO_W'(LANES));
      group_base <= base_after + offset_after;
      lane_scale <= scale_next;
      for (int lane = 0; lane < GROUP; lane++) begin
        phase_early[lane] <= phase_sum[lane][NCO_W-1-:PH_W];
      end
    end
  end

  // estimate stage phases
  logic [NCO_W-1:0]              est_base_copy;
  logic [INC_W-1:0]              est_inc_copy;
  logic [NCO_W-1:0]              est_base_held;
  logic [NCO_W-1:0]              est_offset;
  logic [NCO_W-1:0]              est_group_base;
  logic [GROUP-1:0][SCALE_W-1:0] est_scale_copy;
  logic [GROUP-1:0][  NCO_W-1:0] est_sum;

  for (genvar lane = 0; lane < GROUP; lane++) begin : g_est_sum
    assign est_sum[lane] = est_group_base + NCO_W'($signed(est_scale_copy[lane]));
  end

  always_ff @(posedge clk) begin
    est_base_copy <= est_base;
    est_inc_copy <= est_inc;
    est_base_held <= est_base_copy;
    est_offset <= group_offset(est_inc_copy, group_index);
    est_group_base <= est_base_held + est_offset;
    est_scale_copy <= est_scale;
    for (int lane = 0; lane < GROUP; lane++) begin
      lane_phase[lane] <= est_sum[lane][NCO_W-1-:PH_W];
    end
  end
endmodule
