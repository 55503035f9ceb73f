module trg_bps_window #(
    parameter  int GROUP   = 16,
    parameter  int PHASES  = 16,
    parameter  int RUN_W   = 12,
    parameter  int SUM_W   = 14,
    parameter  int REACH   = 3,
    parameter  int INDEX_W = 4,
    parameter  int POS_W   = 6,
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

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [1:0][SUM_W-1:0] pair_t;

  // carry-save add of three terms, sum in [0] and carry in [1]
  function automatic pair_t compress(sum_t a, sum_t b, sum_t c);
    pair_t result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // groups covered, for lanes in the lower and upper half of a 16-symbol window
  logic [1:0][SPAN-1:0] covered;

  // window and block sizes are powers of two, so positions within them are masks and shifts
  always_comb begin
    int half;
    int size;
    int start;
    int offset;
    half = 8 << window;
    size = (2 * half) >> GROUP_LOG2;
    offset = (int'(pos) + int'(index) * GROUP) & (2 * half - 1);
    covered = '0;
    for (int c = 0; c < 2; c++) begin
      if (sliding) begin
        start = REACH + ((c * (half & (GROUP - 1)) - half) >>> GROUP_LOG2);
      end else begin
        start = REACH - (offset >> GROUP_LOG2);
      end
      for (int e = 0; e < SPAN; e++) covered[c][e] = e >= start && e < start + size;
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
