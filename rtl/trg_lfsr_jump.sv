module trg_lfsr_jump
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic     [              31:0]       taps,
    input  spacing_e                            spacing,
    input  logic                                restart,
    output logic                                ready,
    output logic     [              31:0][31:0] matrix,
    output logic     [2*nslot(LANES)-1:0][31:0] rows
);
  localparam int STATE_W = 32;
  localparam int NROW = 2 * nslot(LANES);
  localparam int STEP_W = 5;
  localparam int SETTLE_W = 5;
  // the tables are reported ready a fixed 20 clocks after the last restart
  localparam int SETTLE_CLOCKS = 20;

  // two steps per pilot of a pilot-bearing word
  function automatic int jump_steps(int spacing_shift);
    return ((LANES >> spacing_shift) > 0) ? 2 * (LANES >> spacing_shift) : 2;
  endfunction

  localparam logic [STEP_W-1:0] STEPS_32 = STEP_W'(jump_steps(5));
  localparam logic [STEP_W-1:0] STEPS_64 = STEP_W'(jump_steps(6));
  localparam logic [STEP_W-1:0] STEPS_128 = STEP_W'(jump_steps(7));

  function automatic logic [STATE_W-1:0] lfsr_step(logic [STATE_W-1:0] state,
                                                   logic [STATE_W-1:0] mask);
    return (state >> 1) ^ (state[0] ? mask : '0);
  endfunction

  logic                             restart_q;
  logic                             running;
  logic [  STEP_W-1:0]              step;
  logic [  STEP_W-1:0]              steps_needed;
  logic [ STATE_W-1:0][STATE_W-1:0] column;
  logic [SETTLE_W-1:0]              settle;

  always_comb begin
    case (spacing)
      SPACING_32: steps_needed = STEPS_32;
      SPACING_64: steps_needed = STEPS_64;
      default: steps_needed = STEPS_128;
    endcase
  end

  // The run starts one clock after the restart request, so a commit taken
  // at the request edge still copies the finished tables of the previous run.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_q <= 1'b1;
    end else begin
      restart_q <= restart;
    end
  end

  // One basis vector per column, one step per clock. The finished tables are
  // frozen by the running flag, because the shadow spacing can change before
  // the restart that follows it takes effect.
  always_ff @(posedge clk) begin
    if (!rst_n || restart_q) begin
      running <= 1'b1;
      step <= '0;
      for (int j = 0; j < STATE_W; j++) column[j] <= STATE_W'(1) << j;
      rows <= '0;
    end else if (running) begin
      if (step + 1'b1 >= steps_needed) running <= 1'b0;
      step <= step + 1'b1;
      for (int j = 0; j < STATE_W; j++) column[j] <= lfsr_step(column[j], taps);
      for (int t = 0; t < NROW; t++) begin
        if (step == STEP_W'(t)) begin
          for (int j = 0; j < STATE_W; j++) rows[t][j] <= column[j][0];
        end
      end
    end
  end

  // transpose, state bit i of the jumped word is row i
  always_comb begin
    for (int i = 0; i < STATE_W; i++) begin
      for (int j = 0; j < STATE_W; j++) matrix[i][j] = column[j][i];
    end
  end

  // ready flag
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      settle <= '0;
      ready  <= 1'b0;
    end else begin
      if (settle != SETTLE_W'(SETTLE_CLOCKS - 1)) settle <= settle + 1'b1;
      if (settle == SETTLE_W'(SETTLE_CLOCKS - 1)) ready <= 1'b1;
    end
  end
endmodule
