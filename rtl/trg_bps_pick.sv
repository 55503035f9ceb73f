module trg_bps_pick
  import trg_pkg::*;
  import trg_bps_pkg::*;
#(
    parameter  int GROUP  = 16,
    parameter  int PHASES = 16,
    localparam int COL_W  = $clog2(PHASES)
) (
    input  logic                                               clk,
    input  logic [      1:0][GROUP-1:0][PHASES-1:0][SUM_W-1:0] window_sum,
    input  logic                                               phases16,
    input  logic                                               active,
    input  logic                                               blind,
    input  logic [GROUP-1:0]                                   pilot,
    input  logic                                               first,
    input  logic [      1:0][COL_W-1:0]                        col_before,
    output logic [      1:0][GROUP-1:0][ IDX_W-1:0]            idx,
    output logic [      1:0][COL_W-1:0]                        pilot_col,
    output logic [      1:0][COL_W-1:0]                        col_last
);

  localparam int QUARTERS = 4;
  localparam int CENTER = PHASES / 2;

  typedef struct packed {
    logic [SUM_W-1:0] sum;
    logic [COL_W-1:0] col;
  } cand_t;

  logic  [      1:0][GROUP-1:0][  PHASES-1:0][SUM_W-1:0] sum;
  cand_t [      1:0][GROUP-1:0][QUARTERS-1:0]            quarter;
  logic  [      1:0][GROUP-1:0][   COL_W-1:0]            choice;
  logic  [GROUP-1:0]                                     borrow;
  logic  [      1:0][GROUP-1:0][   COL_W-1:0]            col;

  function automatic cand_t lower(cand_t left, cand_t right);
    return (right.sum < left.sum) ? right : left;
  endfunction

  function automatic logic [COL_W-1:0] lower_col(cand_t left, cand_t right);
    return (right.sum < left.sum) ? right.col : left.col;
  endfunction

  always_ff @(posedge clk) begin
    sum <= window_sum;
  end

  // argmin over quarters, the lower phase winning ties; eight phases use the even columns
  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        for (int q = 0; q < QUARTERS; q++) begin
          cand_t pair0;
          cand_t pair1;
          pair0 = '{sum: sum[p][lane][4*q], col: COL_W'(4 * q)};
          if (phases16 && sum[p][lane][4*q+1] < sum[p][lane][4*q])
            pair0 = '{sum: sum[p][lane][4*q+1], col: COL_W'(4 * q + 1)};
          pair1 = '{sum: sum[p][lane][4*q+2], col: COL_W'(4 * q + 2)};
          if (phases16 && sum[p][lane][4*q+3] < sum[p][lane][4*q+2])
            pair1 = '{sum: sum[p][lane][4*q+3], col: COL_W'(4 * q + 3)};
          quarter[p][lane][q] <= lower(pair0, pair1);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        cand_t half0;
        cand_t half1;
        half0 = lower(quarter[p][lane][0], quarter[p][lane][1]);
        half1 = lower(quarter[p][lane][2], quarter[p][lane][3]);
        choice[p][lane] = active ? lower_col(half0, half1) : COL_W'(CENTER);
      end
    end
  end

  // A pilot lane takes the column of the lane before it, which is never a pilot, so no chain
  // forms. Only the first lane of a restart segment keeps its own.
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) borrow[lane] = pilot[lane] && !(lane == 0 && first);
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        if (!borrow[lane]) col[p][lane] = choice[p][lane];
        else if (lane == 0) col[p][lane] = col_before[p];
        else col[p][lane] = choice[p][lane-1];
      end
      col_last[p] = choice[p][GROUP-1];
    end
  end

  // column of the pilot lane, for its quadrant, straight from the argmin to keep the path short
  always_comb begin
    pilot_col = '0;
    for (int p = 0; p < 2; p++) begin
      if (borrow[0]) pilot_col[p] |= col_before[p];
      for (int lane = 0; lane < GROUP; lane++) begin
        if ((pilot[lane] && !borrow[lane]) || (lane + 1 < GROUP && borrow[(lane+1)%GROUP]))
          pilot_col[p] |= choice[p][lane];
      end
    end
  end

  // fine index, two table steps per column when blind
  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        if (!active) idx[p][lane] <= IDX_W'(ZERO_IDX);
        else if (blind) idx[p][lane] <= {col[p][lane], 1'b0};
        else idx[p][lane] <= IDX_W'(col[p][lane]) + IDX_W'(ZERO_IDX - CENTER);
      end
    end
  end
endmodule
