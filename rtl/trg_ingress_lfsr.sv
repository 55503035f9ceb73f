module trg_ingress_lfsr
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             word_valid,
    input  logic                                             word_sof,
    input  logic                                             word_pilots,
    // the word commits, with its seed and the engine tables
    input  logic                                             commit,
    input  logic [               1:0][            31:0]      seed,
    input  logic [              31:0][            31:0]      engine_matrix,
    input  logic [2*nslot(LANES)-1:0][            31:0]      engine_rows,
    output logic [               1:0][nslot(LANES)-1:0][1:0] code
);
  localparam int STATE_W = 32;
  localparam int NSLOT = nslot(LANES);
  localparam int NROW = 2 * NSLOT;

  typedef logic [STATE_W-1:0][STATE_W-1:0] matrix_t;
  typedef logic [NROW-1:0][STATE_W-1:0] rows_t;

  function automatic logic [STATE_W-1:0] lfsr_step(logic [STATE_W-1:0] state,
                                                   logic [STATE_W-1:0] mask);
    return (state >> 1) ^ (state[0] ? mask : '0);
  endfunction

  function automatic matrix_t jump_matrix(logic [STATE_W-1:0] mask, int steps);
    matrix_t column;
    matrix_t result;
    for (int j = 0; j < STATE_W; j++) column[j] = STATE_W'(1) << j;
    for (int t = 0; t < steps; t++) begin
      for (int j = 0; j < STATE_W; j++) column[j] = lfsr_step(column[j], mask);
    end
    for (int i = 0; i < STATE_W; i++) begin
      for (int j = 0; j < STATE_W; j++) result[i][j] = column[j][i];
    end
    return result;
  endfunction

  function automatic rows_t output_rows(logic [STATE_W-1:0] mask, int steps);
    matrix_t column;
    rows_t   result;
    result = '0;
    for (int j = 0; j < STATE_W; j++) column[j] = STATE_W'(1) << j;
    for (int t = 0; t < steps; t++) begin
      for (int j = 0; j < STATE_W; j++) begin
        result[t][j] = column[j][0];
        column[j] = lfsr_step(column[j], mask);
      end
    end
    return result;
  endfunction

  // default taps at the default spacing of 32
  localparam int DEFAULT_STEPS = NROW;
  localparam matrix_t MATRIX_DEFAULT = jump_matrix(TAPS_DEFAULT, DEFAULT_STEPS);
  localparam rows_t ROWS_DEFAULT = output_rows(TAPS_DEFAULT, DEFAULT_STEPS);

  matrix_t                    active_matrix;
  rows_t                      active_rows;
  matrix_t                    use_matrix;
  rows_t                      use_rows;
  logic    [1:0][STATE_W-1:0] state;
  logic    [1:0][STATE_W-1:0] start;
  logic    [1:0][STATE_W-1:0] jumped;
  logic    [1:0][   NROW-1:0] bits;

  // The commit word reads the engine tables directly, because the active
  // copy is only written at the edge that moves it out of the slot register.
  assign use_matrix = commit ? engine_matrix : active_matrix;
  assign use_rows   = commit ? engine_rows : active_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_matrix <= MATRIX_DEFAULT;
      active_rows   <= ROWS_DEFAULT;
    end else if (commit) begin
      active_matrix <= engine_matrix;
      active_rows   <= engine_rows;
    end
  end

  // pilot bits and jump
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      start[p] = word_sof ? seed[p] : state[p];
      for (int t = 0; t < NROW; t++) bits[p][t] = ^(use_rows[t] & start[p]);
      for (int i = 0; i < STATE_W; i++) jumped[p][i] = ^(use_matrix[i] & start[p]);
      for (int k = 0; k < NSLOT; k++) code[p][k] = {bits[p][2*k+1], bits[p][2*k]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '0;
    end else if (word_valid) begin
      for (int p = 0; p < 2; p++) state[p] <= word_pilots ? jumped[p] : start[p];
    end
  end
endmodule
