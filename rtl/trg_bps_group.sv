module trg_bps_group
  import trg_pkg::*;
  import trg_bps_pkg::*;
#(
    parameter int GROUP  = 16,
    parameter int PHASES = 16
) (
    input  logic                                                  clk,
    input  logic [      1:0][ GROUP-1:0][2*CSYM_W-1:0]            sym,
    input  fmt_e                                                  fmt_reduce,
    input  logic                                                  blind,
    input  fmt_e                                                  fmt_slice,
    input  logic [GROUP-1:0]                                      pilot,
    input  logic [GROUP-1:0]                                      count,
    input  logic                                                  joint,
    output logic [      1:0][PHASES-1:0][         1:0]            psign,
    output logic [      1:0][PHASES-1:0][   RUN_W-1:0]            total,
    output logic [      1:0][ GROUP-1:0][  PHASES-1:0][RUN_W-1:0] run
);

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

  // signs of the pilot lane, taken before the error register
  always_ff @(posedge clk) begin
    logic [1:0][PHASES-1:0][1:0] sign_or;
    sign_or = '0;
    for (int p = 0; p < 2; p++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        if (pilot[lane]) sign_or[p] |= lane_sign[p][lane];
      end
    end
    psign <= sign_or;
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
  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < PHASES; b++) begin
        pair_t chain;
        chain = '0;
        for (int lane = 0; lane < GROUP; lane++) begin
          run[p][lane][b] <= RUN_W'(chain[0] + chain[1]);
          chain = compress(chain[0], chain[1], SUM_W'(distance[p][lane][b]));
        end
        total[p][b] <= RUN_W'(chain[0] + chain[1]);
      end
    end
  end
endmodule
