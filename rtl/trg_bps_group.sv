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

  // Sums before each lane and the group total. A carry-save chain runs along each block of four
  // lanes, seeded with the sum of the blocks below, which small trees form beside the chains.
  // One chain along the whole group misses the clock at the slow corner.
  localparam int BLOCK = 4;
  localparam int BLOCKS = GROUP / BLOCK;

  if (GROUP % BLOCK != 0 || BLOCKS > 4) begin : g_check
    $error("trg_bps_group: GROUP must be 4, 8 or 16");
  end

  // carry-save sum of one to three carry-save pairs
  function automatic pair_t add_pairs(pair_t [2:0] part, int pairs);
    pair_t first;
    pair_t second;
    pair_t third;
    if (pairs == 1) return part[0];
    first = compress(part[0][0], part[0][1], part[1][0]);
    if (pairs == 2) return compress(first[0], first[1], part[1][1]);
    second = compress(part[1][1], part[2][0], part[2][1]);
    third  = compress(first[0], first[1], second[0]);
    return compress(third[0], third[1], second[1]);
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < PHASES; b++) begin
        pair_t [BLOCKS-1:0] block_sum;
        pair_t [2:0] below;
        pair_t chain;

        // each block alone, the first two lanes as a raw pair
        for (int j = 0; j < BLOCKS; j++) begin
          block_sum[j][0] = sum_t'(distance[p][j*BLOCK][b]);
          block_sum[j][1] = sum_t'(distance[p][j*BLOCK+1][b]);
          for (int i = 2; i < BLOCK; i++) begin
            block_sum[j] =
                compress(block_sum[j][0], block_sum[j][1], sum_t'(distance[p][j*BLOCK+i][b]));
          end
        end

        // taps of each block, from the sum of the blocks below
        below = '0;
        for (int j = 0; j < BLOCKS; j++) begin
          if (j == 0) chain = '0;
          else begin
            below[j-1] = block_sum[j-1];
            chain = add_pairs(below, j);
          end
          for (int i = 0; i < BLOCK; i++) begin
            run[p][j*BLOCK+i][b] <= RUN_W'(chain[0] + chain[1]);
            if (j == 0 && i == 0) chain[0] = sum_t'(distance[p][0][b]);
            else if (j == 0 && i == 1) chain[1] = sum_t'(distance[p][1][b]);
            else chain = compress(chain[0], chain[1], sum_t'(distance[p][j*BLOCK+i][b]));
          end
        end
        total[p][b] <= RUN_W'(chain[0] + chain[1]);
      end
    end
  end
endmodule
