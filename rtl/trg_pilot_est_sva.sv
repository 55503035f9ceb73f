module trg_pilot_est_sva
  import trg_pkg::*;
#(
    parameter  int LANES = 256,
    localparam int NSLOT = nslot(LANES)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          slot_word_valid,
    input logic                          est_word_valid,
    input logic [        1:0][NSLOT-1:0] est_valid,
    input logic                          slope_valid,
    input logic [SLOPE_W-1:0]            slope_err
);
  localparam int EST_DEPTH = ST_EST - ST_SLOT;
  localparam int SLOPE_DEPTH = ST_SLOPE - ST_EST;
  localparam logic signed [SLOPE_W-1:0] SLOPE_MAX = 1 << 18;

  logic [ST_SLOPE-ST_SLOT:0] valid_history;
  logic [ST_SLOPE-ST_SLOT:0] reset_history;

  // word valid history, cleared by reset like the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history <= '0;
      reset_history <= '0;
    end else begin
      valid_history <= {valid_history[ST_SLOPE-ST_SLOT-1:0], slot_word_valid};
      reset_history <= {reset_history[ST_SLOPE-ST_SLOT-1:0], 1'b1};
    end
  end

  a_est_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_history[EST_DEPTH-1] |-> est_word_valid == valid_history[EST_DEPTH-1]);

  a_slope_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_history[EST_DEPTH+SLOPE_DEPTH-1] |->
      slope_valid == valid_history[EST_DEPTH+SLOPE_DEPTH-1]);

  a_est_in_word :
  assert property (@(posedge clk) disable iff (!rst_n) !est_word_valid |-> est_valid == '0);

  a_est_same_slots :
  assert property (@(posedge clk) disable iff (!rst_n) est_valid[0] == est_valid[1]);

  // the largest slope error is two full-scale differences per S symbols
  logic signed [SLOPE_W-1:0] slope_value;

  assign slope_value = slope_err;

  a_slope_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      slope_valid |-> slope_value <= SLOPE_MAX && slope_value >= -SLOPE_MAX);

  a_no_reset_leak :
  assert property (@(posedge clk) !rst_n |=> !est_word_valid && !slope_valid);
endmodule
