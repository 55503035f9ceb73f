module trg_fo_loop_env
  import trg_pkg::*;
#(
    parameter int LANES = 256,
    parameter int INC_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      slope_valid,
    input  word_cfg_t                 slope_cfg,
    input  logic        [SLOPE_W-1:0] slope_err,
    input  logic                      reinit_valid,
    input  logic        [  SEQ_W-1:0] reinit_lag,
    output logic                      out_valid,
    output logic        [  SEQ_W-1:0] out_seq,
    output logic signed [  INC_W-1:0] out_value
);
  localparam int K_LOCK = k_lock(LANES);

  logic                    started = 1'b0;
  logic                    reset_n;
  logic        [SEQ_W-1:0] records;
  logic                    lag_ok;
  logic                    loop_valid;
  logic        [SEQ_W-1:0] loop_seq;
  logic signed [INC_W-1:0] loop_value;

  // the first clock is a reset, so the proof starts from the reset state
  assign reset_n = rst_n & started;

  // The lock machine decides on word n after the loop has taken it and less
  // than K_LOCK words later. Any lag of 0 to K_LOCK words between reinit_seq
  // and the next word of the loop is allowed here, from the first clock on,
  // which covers that and also requests that name words before the reset.
  assign lag_ok  = reinit_lag <= SEQ_W'(K_LOCK);

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!reset_n) records <= '0;
    else if (slope_valid) records <= records + 1'b1;
  end

  trg_fo_loop #(
      .LANES(LANES),
      .INC_W(INC_W)
  ) u_loop (
      .clk         (clk),
      .rst_n       (reset_n),
      .slope_valid (slope_valid),
      .slope_seq   (records),
      .slope_cfg   (slope_cfg),
      .slope_err   (slope_err),
      .reinit_valid(reinit_valid & lag_ok),
      .reinit_seq  (records - reinit_lag),
      .out_valid   (loop_valid),
      .out_seq     (loop_seq),
      .out_value   (loop_value)
  );

  assign out_valid = started & loop_valid;
  assign out_seq   = out_valid ? loop_seq : '0;
  assign out_value = out_valid ? loop_value : '0;
endmodule
