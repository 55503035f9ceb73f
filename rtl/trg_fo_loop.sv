module trg_fo_loop
  import trg_pkg::*;
#(
    parameter int LANES = 256,
    parameter int INC_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // slope error of one word at the slope stage
    input  logic                      slope_valid,
    input  logic        [  SEQ_W-1:0] slope_seq,
    // only the loop fields of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_cfg_t                 slope_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [SLOPE_W-1:0] slope_err,
    // reinitialization decided after word reinit_seq
    input  logic                      reinit_valid,
    input  logic        [  SEQ_W-1:0] reinit_seq,
    // loop output of one word, two clocks after the slope stage
    output logic                      out_valid,
    output logic        [  SEQ_W-1:0] out_seq,
    output logic signed [  INC_W-1:0] out_value
);
  localparam int K_LOCK = k_lock(LANES);
  localparam int PENDING = 1 << $clog2(K_LOCK);
  localparam int PENDING_W = $clog2(PENDING);
  localparam int SUM_W = SLOPE_W + 1;
  localparam logic signed [INC_W-1:0] LIMIT = INC_W'(FMAX);

  function automatic logic signed [INC_W-1:0] clamp_sum(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(LIMIT)) return LIMIT;
    if (value < -SUM_W'(LIMIT)) return -LIMIT;
    return INC_W'(value);
  endfunction

  function automatic logic signed [INC_W-1:0] clamp_init(logic signed [NCO_W-1:0] value);
    if (value > NCO_W'(LIMIT)) return LIMIT;
    if (value < -NCO_W'(LIMIT)) return -LIMIT;
    return INC_W'(value);
  endfunction

  // pending reinitialization words
  logic [  PENDING-1:0] pending;
  logic [    SEQ_W-1:0] expected_seq;
  logic [    SEQ_W-1:0] reinit_target;
  logic [    SEQ_W-1:0] reinit_distance;
  logic                 reinit_late;
  logic [    SEQ_W-1:0] reinit_word_seq;
  logic                 reinit_bypass;
  logic                 reinit_store;
  logic                 reinit_word;
  logic [PENDING_W-1:0] slope_slot;
  logic [PENDING_W-1:0] reinit_slot;

  assign reinit_target = reinit_seq + SEQ_W'(K_LOCK);
  assign reinit_distance = reinit_target - expected_seq;

  // a request for a word the loop has already run moves to the next word it has
  // not, and one PENDING or more words ahead would alias in the ring and is
  // dropped. the lock machine's timing allows neither case.
  assign reinit_late = reinit_distance[SEQ_W-1];
  assign reinit_word_seq = reinit_late ? expected_seq : reinit_target;
  assign reinit_bypass = reinit_valid && slope_valid && (reinit_word_seq == slope_seq);
  assign reinit_store = reinit_valid && !reinit_bypass &&
      (reinit_late || reinit_distance < SEQ_W'(PENDING));

  assign slope_slot = slope_seq[PENDING_W-1:0];
  assign reinit_slot = reinit_word_seq[PENDING_W-1:0];
  assign reinit_word = pending[slope_slot] || reinit_bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= PENDING'(1);
      expected_seq <= '0;
    end else begin
      for (int slot = 0; slot < PENDING; slot++) begin
        if (slope_valid && slope_slot == PENDING_W'(slot)) begin
          pending[slot] <= 1'b0;
        end else if (reinit_store && reinit_slot == PENDING_W'(slot)) begin
          pending[slot] <= 1'b1;
        end
      end
      if (slope_valid) expected_seq <= slope_seq + 1'b1;
    end
  end

  // gains and initial value
  logic signed [SLOPE_W-1:0] error_integral;
  logic signed [SLOPE_W-1:0] error_proportional;
  logic signed [  INC_W-1:0] init_value;

  assign error_integral = $signed(slope_err) >>> slope_cfg.gain_i;
  assign error_proportional = $signed(slope_err) >>> slope_cfg.gain_p;
  assign init_value = clamp_init($signed(slope_cfg.loop_init));

  logic                      prep_valid;
  logic        [  SEQ_W-1:0] prep_seq;
  logic                      prep_reinit;
  logic                      prep_enable;
  logic signed [  INC_W-1:0] prep_init;
  logic signed [SLOPE_W-1:0] prep_integral;
  logic signed [SLOPE_W-1:0] prep_proportional;

  always_ff @(posedge clk) begin
    if (!rst_n) prep_valid <= 1'b0;
    else prep_valid <= slope_valid;
  end

  always_ff @(posedge clk) begin
    prep_seq <= slope_seq;
    prep_reinit <= reinit_word;
    prep_enable <= slope_cfg.loop_en;
    prep_init <= init_value;
    prep_integral <= error_integral;
    prep_proportional <= error_proportional;
  end

  // integrator
  logic signed [INC_W-1:0] integrator;
  logic signed [INC_W-1:0] integrator_start;

  assign integrator_start = prep_reinit ? prep_init : integrator;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      integrator <= '0;
    end else if (prep_valid) begin
      if (prep_enable) integrator <= clamp_sum(SUM_W'(integrator_start) + SUM_W'(prep_integral));
      else integrator <= prep_init;
    end
  end

  // output
  logic                      sum_valid;
  logic        [  SEQ_W-1:0] sum_seq;
  logic                      sum_enable;
  logic signed [  INC_W-1:0] sum_init;
  logic signed [SLOPE_W-1:0] sum_proportional;

  always_ff @(posedge clk) begin
    if (!rst_n) sum_valid <= 1'b0;
    else sum_valid <= prep_valid;
  end

  always_ff @(posedge clk) begin
    sum_seq <= prep_seq;
    sum_enable <= prep_enable;
    sum_init <= prep_init;
    sum_proportional <= prep_proportional;
  end

  assign out_valid = sum_valid;
  assign out_seq = sum_seq;
  assign out_value = sum_enable ? clamp_sum(
      SUM_W'(integrator) + SUM_W'(sum_proportional)
  ) : sum_init;
endmodule
