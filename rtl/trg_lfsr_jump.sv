module trg_lfsr_jump
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                regs_live,
    // shadow taps, and the shadow spacing that selects the matrix
    input  logic     [              31:0]       taps,
    input  spacing_e                            spacing,
    output logic                                ready,
    output logic                                done,
    output logic     [              31:0]       run_taps,
    output logic     [              31:0][31:0] matrix,
    output logic     [2*nslot(LANES)-1:0][31:0] rows
);
  localparam int STATE_W = 32;
  localparam int NROW = 2 * nslot(LANES);
  localparam int STEPS_PER_CLOCK = 4;
  // The rows and the matrix of S = 32 take 16 steps at LANES = 256. Smaller
  // lane counts run as long, so the ready time is one number at every LANES.
  localparam int RUN_CLOCKS = 4;
  localparam int INDEX_W = $clog2(RUN_CLOCKS);

  // two steps per pilot of a pilot-bearing word
  function automatic int jump_steps(int spacing_shift);
    return ((LANES >> spacing_shift) > 0) ? 2 * (LANES >> spacing_shift) : 2;
  endfunction

  localparam int STEPS_32 = jump_steps(5);
  localparam int STEPS_64 = jump_steps(6);
  localparam int STEPS_128 = jump_steps(7);

  if (NROW > RUN_CLOCKS * STEPS_PER_CLOCK || STEPS_32 > RUN_CLOCKS * STEPS_PER_CLOCK) begin : g_check
    $error("jump engine run too short for LANES = %0d", LANES);
  end

  typedef logic [STATE_W-1:0][STATE_W-1:0] columns_t;

  function automatic logic [STATE_W-1:0] lfsr_step(logic [STATE_W-1:0] state,
                                                   logic [STATE_W-1:0] mask);
    return (state >> 1) ^ (state[0] ? mask : '0);
  endfunction

  function automatic columns_t identity();
    columns_t basis;
    for (int j = 0; j < STATE_W; j++) basis[j] = STATE_W'(1) << j;
    return basis;
  endfunction

  // run control
  // A run starts after rst_n, after the reset of the register file, and
  // whenever the shadow taps differ from those of the last run, also in the
  // middle of a run. The register file reset restarts it even where the taps
  // keep their value, because the taps of a run after power-up are unknown.
  logic               running;
  logic [INDEX_W-1:0] clock_count;
  logic               start;
  logic               stepping;
  logic [INDEX_W-1:0] clock_index;

  assign start = (!running && !done) || (run_taps != taps);
  assign stepping = start || running;
  assign clock_index = start ? '0 : clock_count;
  assign ready = done && (run_taps == taps);

  always_ff @(posedge clk) begin
    if (!rst_n || !regs_live) begin
      running     <= 1'b0;
      done        <= 1'b0;
      clock_count <= '0;
    end else if (start) begin
      running     <= 1'b1;
      done        <= 1'b0;
      clock_count <= INDEX_W'(1);
    end else if (running) begin
      clock_count <= clock_count + 1'b1;
      if (clock_count == INDEX_W'(RUN_CLOCKS - 1)) begin
        running <= 1'b0;
        done    <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) run_taps <= taps;
  end

  // four steps per clock
  // chain[k] holds the columns after 4 * clock_index + k steps, one basis
  // vector per column, so bit 0 of every column gives an output row
  columns_t                     column;
  columns_t [STEPS_PER_CLOCK:0] chain;
  logic     [      STATE_W-1:0] step_taps;

  assign step_taps = start ? taps : run_taps;

  always_comb begin
    columns_t state;
    state = start ? identity() : column;
    chain[0] = state;
    for (int k = 1; k <= STEPS_PER_CLOCK; k++) begin
      for (int j = 0; j < STATE_W; j++) state[j] = lfsr_step(state[j], step_taps);
      chain[k] = state;
    end
  end

  // output rows, the same prefix for every spacing
  always_ff @(posedge clk) begin
    if (stepping) begin
      for (int t = 0; t < NROW; t++) begin
        if (clock_index == INDEX_W'(t / STEPS_PER_CLOCK)) begin
          for (int j = 0; j < STATE_W; j++) rows[t][j] <= chain[t%STEPS_PER_CLOCK][j][0];
        end
      end
    end
  end

  // matrices, snapshots of the run
  // The columns stop at the matrix of S = 32, the longest jump. The shorter
  // jumps are kept only where they differ from it.
  function automatic int column_steps(int clock);
    int left = STEPS_32 - clock * STEPS_PER_CLOCK;
    return (left > STEPS_PER_CLOCK) ? STEPS_PER_CLOCK : (left > 0) ? left : 0;
  endfunction

  columns_t column_next;

  always_comb begin
    column_next = column;
    for (int c = 0; c < RUN_CLOCKS; c++) begin
      if (clock_index == INDEX_W'(c)) column_next = chain[column_steps(c)];
    end
  end

  always_ff @(posedge clk) begin
    if (stepping) column <= column_next;
  end

  columns_t column_64;
  columns_t column_128;

  if (STEPS_64 == STEPS_32) begin : g_same_64
    assign column_64 = column;
  end else begin : g_snap_64
    localparam int CLOCK = (STEPS_64 - 1) / STEPS_PER_CLOCK;

    always_ff @(posedge clk) begin
      if (stepping && clock_index == INDEX_W'(CLOCK)) begin
        column_64 <= chain[STEPS_64-CLOCK*STEPS_PER_CLOCK];
      end
    end
  end

  if (STEPS_128 == STEPS_32) begin : g_same_128
    assign column_128 = column;
  end else begin : g_snap_128
    localparam int CLOCK = (STEPS_128 - 1) / STEPS_PER_CLOCK;

    always_ff @(posedge clk) begin
      if (stepping && clock_index == INDEX_W'(CLOCK)) begin
        column_128 <= chain[STEPS_128-CLOCK*STEPS_PER_CLOCK];
      end
    end
  end

  // matrix of the shadow spacing, state bit i of the jumped word is row i
  columns_t selected;

  always_comb begin
    case (spacing)
      SPACING_32: selected = column;
      SPACING_64: selected = column_64;
      default: selected = column_128;
    endcase
    for (int i = 0; i < STATE_W; i++) begin
      for (int j = 0; j < STATE_W; j++) matrix[i][j] = selected[j][i];
    end
  end
endmodule
