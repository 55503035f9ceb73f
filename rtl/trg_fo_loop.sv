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
  localparam int ACC_W = INC_W + LOOP_FRAC;
  localparam int STEP_W = SLOPE_W + LOOP_FRAC;
  localparam int ACC_SUM_W = STEP_W + 1;
  localparam logic signed [ACC_W-1:0] HALF = ACC_W'(1) << (LOOP_FRAC - 1);
  localparam logic signed [ACC_W-1:0] ACC_TOP = (ACC_W'(FMAX) << LOOP_FRAC) + HALF;
  localparam logic signed [ACC_W-1:0] ACC_BOTTOM = HALF - (ACC_W'(FMAX) << LOOP_FRAC);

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
  logic signed [ STEP_W-1:0] error_step;
  logic signed [SLOPE_W-1:0] error_proportional;
  logic signed [  INC_W-1:0] init_value;

  assign error_step = STEP_W'($signed(slope_err)) <<< (4'(LOOP_FRAC) - slope_cfg.gain_i);
  assign error_proportional = $signed(slope_err) >>> slope_cfg.gain_p;
  assign init_value = clamp_init($signed(slope_cfg.loop_init));

  logic                      prep_valid;
  logic        [  SEQ_W-1:0] prep_seq;
  logic                      prep_reinit;
  logic                      prep_enable;
  logic signed [  INC_W-1:0] prep_init;
  logic signed [ STEP_W-1:0] prep_step;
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
    prep_step <= error_step;
    prep_proportional <= error_proportional;
  end

  // integrator
  // The register holds I + HALF, so RND(I, LOOP_FRAC) at the output is a plain
  // shift. Both clamp tests are sums of their own, in parallel with the
  // update, to keep one carry chain in the feedback path.
  logic signed [    ACC_W-1:0] integrator;
  logic signed [    ACC_W-1:0] integrator_init;
  logic signed [    ACC_W-1:0] integrator_start;
  logic signed [    ACC_W-1:0] integrator_sum;
  logic signed [ACC_SUM_W-1:0] integrator_over;
  logic signed [ACC_SUM_W-1:0] integrator_under;
  logic signed [    ACC_W-1:0] integrator_next;

  assign integrator_init = {prep_init, HALF[LOOP_FRAC-1:0]};
  assign integrator_start = prep_reinit ? integrator_init : integrator;

  assign integrator_sum = integrator_start + ACC_W'(prep_step);
  assign integrator_over = ACC_SUM_W'(integrator_start) + ACC_SUM_W'(prep_step) -
      ACC_SUM_W'(ACC_TOP + 1);
  assign integrator_under = ACC_SUM_W'(integrator_start) + ACC_SUM_W'(prep_step) -
      ACC_SUM_W'(ACC_BOTTOM);

  always_comb begin
    if (!integrator_over[ACC_SUM_W-1]) integrator_next = ACC_TOP;
    else if (integrator_under[ACC_SUM_W-1]) integrator_next = ACC_BOTTOM;
    else integrator_next = integrator_sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      integrator <= HALF;
    end else if (prep_valid) begin
      if (prep_enable) integrator <= integrator_next;
      else integrator <= integrator_init;
    end
  end

  // output
  // the clamp bounds are folded into the proportional term one stage early
  logic                    sum_valid;
  logic        [SEQ_W-1:0] sum_seq;
  logic                    sum_enable;
  logic signed [INC_W-1:0] sum_init;
  logic signed [INC_W-1:0] sum_proportional;
  logic signed [SUM_W-1:0] sum_over;
  logic signed [SUM_W-1:0] sum_under;

  always_ff @(posedge clk) begin
    if (!rst_n) sum_valid <= 1'b0;
    else sum_valid <= prep_valid;
  end

  always_ff @(posedge clk) begin
    sum_seq <= prep_seq;
    sum_enable <= prep_enable;
    sum_init <= prep_init;
    sum_proportional <= INC_W'(prep_proportional);
    sum_over <= SUM_W'(prep_proportional) - SUM_W'(LIMIT + 1);
    sum_under <= SUM_W'(prep_proportional) + SUM_W'(LIMIT);
  end

  logic signed [INC_W-1:0] rounded;
  logic signed [INC_W-1:0] output_sum;
  logic signed [SUM_W-1:0] output_over;
  logic signed [SUM_W-1:0] output_under;
  logic signed [INC_W-1:0] output_value;

  assign rounded = integrator[ACC_W-1:LOOP_FRAC];
  assign output_sum = rounded + sum_proportional;
  assign output_over = SUM_W'(rounded) + sum_over;
  assign output_under = SUM_W'(rounded) + sum_under;

  always_comb begin
    if (!output_over[SUM_W-1]) output_value = LIMIT;
    else if (output_under[SUM_W-1]) output_value = -LIMIT;
    else output_value = output_sum;
  end

  assign out_valid = sum_valid;
  assign out_seq   = sum_seq;
  assign out_value = sum_enable ? output_value : sum_init;
endmodule
