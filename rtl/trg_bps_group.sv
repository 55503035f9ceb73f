module trg_bps_group
  import trg_pkg::*;
#(
    parameter  int GROUP  = 16,
    parameter  int LOOK   = 1,
    parameter  int PHASES = 16,
    localparam int ERR_W  = $clog2(BPS_ERR_MAX + 1),
    localparam int CH_W   = 2 * ERR_W + 2,
    localparam int RUN_W  = CH_W + $clog2(GROUP)
) (
    input  logic                                                              clk,
    input  logic [      1:0][ GROUP-1:0][2*CSYM_W-1:0]                        sym,
    input  fmt_e                                                              fmt_reduce,
    input  logic                                                              blind,
    input  fmt_e                                                              fmt_slice,
    input  logic [GROUP-1:0]                                                  pilot,
    input  logic [GROUP-1:0]                                                  count,
    input  logic                                                              joint,
    output logic [      1:0][PHASES-1:0][         1:0]                        psign,
    output logic [   LOOK:0][       1:0][  PHASES-1:0][ RUN_W-1:0]            total,
    output logic [   LOOK:0][       1:0][   GROUP-1:0][PHASES-1:0][RUN_W-1:0] run
);

  localparam int DIST_W = 2 * ERR_W + 1;

  typedef logic [RUN_W-1:0] run_t;
  typedef logic [1:0][RUN_W-1:0] pair_t;

  // carry-save add of three terms, sum in [0] and carry in [1]
  function automatic pair_t compress(run_t a, run_t b, run_t c);
    pair_t result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  logic [1:0][GROUP-1:0][PHASES-1:0][DIST_W-1:0] lane_dist;
  logic [1:0][GROUP-1:0][PHASES-1:0][       1:0] lane_sign;
  logic [1:0][GROUP-1:0][PHASES-1:0][  CH_W-1:0] distance;

  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar lane = 0; lane < GROUP; lane++) begin : g_lane
      trg_bps_lane #(
          .PHASES(PHASES)
      ) u_lane (
          .clk       (clk),
          .sym       (sym[p][lane]),
          .fmt_reduce(fmt_reduce),
          .blind     (blind),
          .fmt_slice (fmt_slice),
          .sign      (lane_sign[p][lane]),
          .distance  (lane_dist[p][lane])
      );
    end
  end

  // signs of the pilot lane
  always_comb begin
    psign = '0;
    for (int p = 0; p < 2; p++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        if (pilot[lane]) psign[p] |= lane_sign[p][lane];
      end
    end
  end

  // pilots and idle words add nothing, joint sums add both polarizations
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP; lane++) begin
      for (int b = 0; b < PHASES; b++) begin
        for (int p = 0; p < 2; p++) begin
          if (!count[lane]) distance[p][lane][b] <= '0;
          else if (joint)
            distance[p][lane][b] <= CH_W'(lane_dist[0][lane][b]) + CH_W'(lane_dist[1][lane][b]);
          else distance[p][lane][b] <= CH_W'(lane_dist[p][lane][b]);
        end
      end
    end
  end

  // Sums before each lane and the group total. One carry-save chain runs along the group and
  // every lane resolves its tap with a single carry-propagate add.
  logic [1:0][PHASES-1:0][RUN_W-1:0] new_total;
  logic [1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] new_run;

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < PHASES; b++) begin
        pair_t chain;
        chain = '0;
        for (int lane = 0; lane < GROUP; lane++) begin
          new_run[p][lane][b] <= chain[0] + chain[1];
          chain = compress(chain[0], chain[1], run_t'(distance[p][lane][b]));
        end
        new_total[p][b] <= chain[0] + chain[1];
      end
    end
  end

  // look-ahead words
  assign total[0] = new_total;
  assign run[0]   = new_run;

  if (LOOK > 0) begin : g_look
    logic [LOOK:1][1:0][PHASES-1:0][RUN_W-1:0] total_hold;
    logic [LOOK:1][1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] run_hold;

    always_ff @(posedge clk) begin
      total_hold[1] <= new_total;
      run_hold[1]   <= new_run;
      for (int k = 2; k <= LOOK; k++) begin
        total_hold[k] <= total_hold[k-1];
        run_hold[k]   <= run_hold[k-1];
      end
    end

    assign total[LOOK:1] = total_hold;
    assign run[LOOK:1]   = run_hold;
  end
endmodule
