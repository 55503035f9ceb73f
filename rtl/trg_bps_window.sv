module trg_bps_window
  import trg_bps_pkg::*;
#(
    parameter  int GROUP   = 16,
    parameter  int PHASES  = 16,
    parameter  int REACH   = 3,
    parameter  int INDEX_W = 4,
    parameter  int POS_W   = 2,
    localparam int SPAN    = 2 * REACH + 1
) (
    input  logic [INDEX_W-1:0]                                               index,
    input  logic [  POS_W-1:0]                                               pos,
    input  logic                                                             sliding,
    input  logic [        1:0]                                               window,
    input  logic [   SPAN-1:0][      1:0][PHASES-1:0][ RUN_W-1:0]            total,
    input  logic [   SPAN-1:0][      1:0][ GROUP-1:0][PHASES-1:0][RUN_W-1:0] run,
    output logic [        1:0][GROUP-1:0][PHASES-1:0][ SUM_W-1:0]            sum
);

  localparam int GROUP_LOG2 = $clog2(GROUP);
  localparam int SIZES = 3;
  localparam int SPAN_W = $clog2(SPAN + 1);

  // first group of a sliding window, for lanes in the lower or upper half of a 16-symbol window
  function automatic int slide_first(int size, int upper);
    int half;
    half = 8 << size;
    return REACH + ((upper * (half & (GROUP - 1)) - half) >>> GROUP_LOG2);
  endfunction

  // Groups covered, for lanes in the lower and upper half of a 16-symbol window. Window and
  // block sizes are powers of two, so a block starts at the group position masked to its size.
  logic [POS_W-1:0] group_pos;
  logic [POS_W-1:0] block_pos;
  logic [SPAN_W-1:0] length;
  logic [1:0][SPAN_W-1:0] start;
  logic [1:0][SPAN-1:0] covered;

  assign group_pos = pos + POS_W'(index);

  always_comb begin
    block_pos = '0;
    length = '0;
    start = '0;
    for (int size = 0; size < SIZES; size++) begin
      if (window == 2'(size)) begin
        block_pos = group_pos & POS_W'((16 << size) / GROUP - 1);
        length = SPAN_W'((16 << size) / GROUP);
        for (int c = 0; c < 2; c++) begin
          start[c] = sliding ? SPAN_W'(slide_first(size, c)) : SPAN_W'(REACH) - SPAN_W'(block_pos);
        end
      end
    end
    for (int c = 0; c < 2; c++) begin
      for (int e = 0; e < SPAN; e++) begin
        covered[c][e] = (SPAN_W + 1)'(e) >= (SPAN_W + 1)'(start[c]) &&
            (SPAN_W + 1)'(e) < (SPAN_W + 1)'(start[c]) + (SPAN_W + 1)'(length);
      end
    end
  end

  // covered group totals, kept in carry-save form
  pair_t [1:0][1:0][PHASES-1:0] base;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 2; c++) begin
        for (int b = 0; b < PHASES; b++) begin
          pair_t chain;
          chain = '0;
          for (int e = 0; e < SPAN; e++) begin
            chain = compress(chain[0], chain[1], covered[c][e] ? sum_t'(total[e][p][b]) : '0);
          end
          base[p][c][b] = chain;
        end
      end
    end
  end

  // Sliding windows add the sums before the lane's position in the group where the window ends
  // and subtract those in the group where it starts. Both ends are constants for each window
  // size, so every lane picks them with a small multiplexer.
  logic [GROUP-1:0] upper;
  logic [1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] ahead;
  logic [1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] behind;

  always_comb begin
    upper  = '0;
    ahead  = '0;
    behind = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      for (int size = 0; size < SIZES; size++) begin
        int half;
        int offset;
        int first;
        int last;
        int at;
        half = 8 << size;
        offset = lane - half;
        first = REACH + (offset >>> GROUP_LOG2);
        last = first + ((2 * half) >> GROUP_LOG2);
        at = offset & (GROUP - 1);
        if (window == 2'(size)) begin
          upper[lane] = first != REACH + ((0 - half) >>> GROUP_LOG2);
          if (sliding) begin
            for (int p = 0; p < 2; p++) begin
              ahead[p][lane]  = run[last][p][at];
              behind[p][lane] = run[first][p][at];
            end
          end
        end
      end
    end
  end

  // window sums, one carry-propagate add per lane and phase
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        for (int b = 0; b < PHASES; b++) begin
          pair_t part;
          pair_t whole;
          part = compress(base[p][upper[lane]][b][0], base[p][upper[lane]][b][1],
                          sum_t'(ahead[p][lane][b]));
          whole = compress(part[0], part[1], ~sum_t'(behind[p][lane][b]));
          sum[p][lane][b] = whole[0] + (whole[1] | sum_t'(1));
        end
      end
    end
  end
endmodule
