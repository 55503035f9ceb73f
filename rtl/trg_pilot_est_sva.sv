module trg_pilot_est_sva
  import trg_pkg::*;
#(
    parameter  int LANES  = 256,
    localparam int NSLOT  = nslot(LANES),
    localparam int PROD_W = SYM_W + CS_W + 1
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           slot_word_valid,
    input logic                                           est_word_valid,
    input logic        [        1:0][NSLOT-1:0]           est_valid,
    input logic                                           slope_valid,
    input logic        [SLOPE_W-1:0]                      slope_err,
    input logic        [  NSLOT-1:0]                      prod_live,
    input logic                                           prod_pol_avg,
    input logic signed [ PROD_W-1:0]                      prod_i         [2][NSLOT],
    input logic signed [ PROD_W-1:0]                      prod_q         [2][NSLOT],
    input logic        [        1:0][NSLOT-1:0][PH_W-1:0] pphase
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

  // pilot phase from the model's phase extraction of the products
  import "DPI-C" function int trg_cordic(
    longint ei,
    longint eq
  );

  localparam int PHASE_DEPTH = ST_EST - ST_SLOT - 2;

  logic [PHASE_DEPTH-1:0][NSLOT-1:0] live_history;
  logic [PHASE_DEPTH-1:0][1:0][NSLOT-1:0][PH_W-1:0] phase_history;

  always_ff @(posedge clk) begin
    logic [1:0][NSLOT-1:0][PH_W-1:0] expected;
    longint ei;
    longint eq;

    expected = '0;
    for (int k = 0; k < NSLOT; k++) begin
      for (int p = 0; p < 2; p++) begin
        ei = longint'(prod_i[p][k]);
        eq = longint'(prod_q[p][k]);
        if (prod_pol_avg) begin
          ei = longint'(prod_i[0][k]) + longint'(prod_i[1][k]);
          eq = longint'(prod_q[0][k]) + longint'(prod_q[1][k]);
        end
        if (prod_live[k]) expected[p][k] = PH_W'(trg_cordic(ei, eq));
      end
    end
    live_history  <= {live_history[PHASE_DEPTH-2:0], prod_live};
    phase_history <= {phase_history[PHASE_DEPTH-2:0], expected};
  end

  a_pphase_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_history[EST_DEPTH-1] |-> pphase == phase_history[PHASE_DEPTH-1]);

  for (genvar k = 0; k < NSLOT; k++) begin : g_slot
    a_pphase_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        reset_history[EST_DEPTH-1] && !live_history[PHASE_DEPTH-1][k] |->
        pphase[0][k] == '0 && pphase[1][k] == '0);
  end

  a_no_reset_leak :
  assert property (@(posedge clk) !rst_n |=> !est_word_valid && !slope_valid);
endmodule
