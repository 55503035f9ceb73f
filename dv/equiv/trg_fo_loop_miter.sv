module trg_fo_loop_miter
  import trg_pkg::*;
#(
    parameter int LANES = 16,
    parameter int INC_W = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     slope_valid,
    input word_cfg_t                slope_cfg,
    input logic       [SLOPE_W-1:0] slope_err,
    input logic                     reinit_valid,
    input logic       [  SEQ_W-1:0] reinit_lag
);
  logic                    gold_valid;
  logic        [SEQ_W-1:0] gold_seq;
  logic signed [INC_W-1:0] gold_value;
  logic                    gate_valid;
  logic        [SEQ_W-1:0] gate_seq;
  logic signed [INC_W-1:0] gate_value;

  trg_fo_loop_env #(
      .LANES(LANES),
      .INC_W(INC_W)
  ) gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .slope_valid (slope_valid),
      .slope_cfg   (slope_cfg),
      .slope_err   (slope_err),
      .reinit_valid(reinit_valid),
      .reinit_lag  (reinit_lag),
      .out_valid   (gold_valid),
      .out_seq     (gold_seq),
      .out_value   (gold_value)
  );

  trg_fo_loop_env #(
      .LANES(LANES),
      .INC_W(INC_W)
  ) gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .slope_valid (slope_valid),
      .slope_cfg   (slope_cfg),
      .slope_err   (slope_err),
      .reinit_valid(reinit_valid),
      .reinit_lag  (reinit_lag),
      .out_valid   (gate_valid),
      .out_seq     (gate_seq),
      .out_value   (gate_value)
  );

  // outputs
  always_comb begin
    assert (gate_valid == gold_valid);
    assert (gate_seq == gold_seq);
    assert (gate_value == gold_value);
  end

  // The state that outlives the pipeline is tied between the copies here, so
  // that the proof closes by induction over a few clocks. These are asserts
  // proven together with the outputs, never assumed. The unmutated loop
  // expects the word after the last one it took and the mutated loop that
  // word itself, or word 0 while it has taken none since reset.
  always_comb begin
    assert (gate.started == gold.started);
    if (gold.started) begin
      assert (gate.records == gold.records);
      assert (gold.u_loop.expected_seq == gold.records);
      assert (gate.u_loop.expected_seq == SEQ_W'(gate.records - 1'b1) ||
              (gate.u_loop.expected_seq == '0 && gate.records == '0));
      assert (gate.u_loop.pending == gold.u_loop.pending);
      assert (gate.u_loop.prep_valid == gold.u_loop.prep_valid);
      assert (gate.u_loop.sum_valid == gold.u_loop.sum_valid);
      assert (gate.u_loop.integrator == gold.u_loop.integrator);
    end
  end
endmodule

// each copy takes trg_fo_loop from its own tree
config trg_fo_loop_proof;
  design work.trg_fo_loop_miter;
  default liblist work;
  instance trg_fo_loop_miter.gold.u_loop use gold.trg_fo_loop;
  instance trg_fo_loop_miter.gate.u_loop use gate.trg_fo_loop;
endconfig
