module trg_lfsr_jump
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                regs_live,
    // the shadow taps as they will stand after the next edge, and the shadow spacing
    input  logic     [              31:0]       taps,
    input  spacing_e                            spacing,
    output logic                                ready,
    output logic     [              31:0][31:0] matrix,
    output logic     [2*nslot(LANES)-1:0][31:0] rows
);
  localparam int STATE_W = 32;
  localparam int NROW = 2 * nslot(LANES);
  localparam int START_CLOCKS = 4;

  // two steps per pilot of a pilot-bearing word
  function automatic int jump_steps(int spacing_shift);
    return ((LANES >> spacing_shift) > 0) ? 2 * (LANES >> spacing_shift) : 2;
  endfunction

  localparam int STEPS_32 = jump_steps(5);
  localparam int STEPS_64 = jump_steps(6);
  localparam int STEPS_128 = jump_steps(7);
  localparam int FIRST_STEPS = (STEPS_32 + 1) / 2;
  localparam int SECOND_STEPS = STEPS_32 - FIRST_STEPS;

  if (NROW > STEPS_32 + 1 || FIRST_STEPS > 8) begin : g_check
    $error("jump engine stages too short for LANES = %0d", LANES);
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

  // output row, bit 0 of every column
  function automatic logic [STATE_W-1:0] low_bits(columns_t column);
    logic [STATE_W-1:0] row;
    for (int j = 0; j < STATE_W; j++) row[j] = column[j][0];
    return row;
  endfunction

  // start-up
  // The stages hold the tables of the shadow taps two clocks after either
  // reset. Ready waits four, the start-up time of TABLES_READY at every LANES.
  logic [START_CLOCKS-1:0] filled;
  // start-up under way, for the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    running;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n || !regs_live) filled <= '0;
    else filled <= {filled[START_CLOCKS-2:0], 1'b1};
  end

  assign ready   = filled[START_CLOCKS-1];
  assign running = !ready;

  // stage 1, the first half of the steps
  // chain_1[k] holds the columns after k steps, one basis vector per column
  columns_t [FIRST_STEPS:0] chain_1;

  always_comb begin
    columns_t state;
    state = identity();
    chain_1[0] = state;
    for (int k = 1; k <= FIRST_STEPS; k++) begin
      for (int j = 0; j < STATE_W; j++) state[j] = lfsr_step(state[j], taps);
      chain_1[k] = state;
    end
  end

  logic     [    STATE_W-1:0]              taps_1;
  columns_t                                column_1;
  logic     [FIRST_STEPS-1:0][STATE_W-1:0] rows_1;

  always_ff @(posedge clk) begin
    taps_1   <= taps;
    column_1 <= chain_1[FIRST_STEPS];
    for (int t = 0; t < FIRST_STEPS; t++) rows_1[t] <= low_bits(chain_1[t]);
  end

  // stage 2, the remaining steps
  columns_t [SECOND_STEPS:0] chain_2;

  always_comb begin
    columns_t state;
    state = column_1;
    chain_2[0] = state;
    for (int k = 1; k <= SECOND_STEPS; k++) begin
      for (int j = 0; j < STATE_W; j++) state[j] = lfsr_step(state[j], taps_1);
      chain_2[k] = state;
    end
  end

  // output rows
  for (genvar t = 0; t < NROW; t++) begin : g_row
    if (t < FIRST_STEPS) begin : g_early
      always_ff @(posedge clk) rows[t] <= rows_1[t];
    end else begin : g_late
      always_ff @(posedge clk) rows[t] <= low_bits(chain_2[t-FIRST_STEPS]);
    end
  end

  // matrices of the spacings of 64 and 128, kept from stage 1 where their
  // jump ends there
  columns_t column_64;
  columns_t column_128;

  if (STEPS_64 < FIRST_STEPS) begin : g_early_64
    always_ff @(posedge clk) column_64 <= chain_1[STEPS_64];
  end else begin : g_late_64
    assign column_64 = chain_2[STEPS_64-FIRST_STEPS];
  end

  if (STEPS_128 < FIRST_STEPS) begin : g_early_128
    always_ff @(posedge clk) column_128 <= chain_1[STEPS_128];
  end else begin : g_late_128
    assign column_128 = chain_2[STEPS_128-FIRST_STEPS];
  end

  // The matrix is kept for the shadow spacing only. That is the spacing of a
  // word that commits at the edge before, the only word that reads it.
  columns_t selected;

  always_ff @(posedge clk) begin
    case (spacing)
      SPACING_32: selected <= chain_2[SECOND_STEPS];
      SPACING_64: selected <= column_64;
      default: selected <= column_128;
    endcase
  end

  // state bit i of the jumped word is row i
  always_comb begin
    for (int i = 0; i < STATE_W; i++) begin
      for (int j = 0; j < STATE_W; j++) matrix[i][j] = selected[j][i];
    end
  end
endmodule
