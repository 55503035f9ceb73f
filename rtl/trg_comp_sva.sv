module trg_comp_sva
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic             clk,
    input logic             rst_n,
    input logic             out_valid,
    input logic             out_sof,
    input logic [LANES-1:0] out_pilot,
    input logic             out_lock,
    input logic [      1:0] out_slip,
    input logic             pow_valid
);
  localparam int NSLOT = nslot(LANES);
  localparam int PGROUP = LANES / NSLOT;
  localparam int POW_DELAY = EVENT_DELAY - 1;

  logic [POW_DELAY:0] valid_history;
  logic [POW_DELAY:0] reset_history;

  always_ff @(posedge clk) begin
    valid_history <= {valid_history[POW_DELAY-1:0], out_valid};
    reset_history <= {reset_history[POW_DELAY-1:0], rst_n};
  end

  flags_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid |-> !out_sof && out_pilot == '0 && !out_lock && out_slip == '0);

  // the power stage takes one pilot per group
  for (genvar group = 0; group < NSLOT; group++) begin : g_group
    one_pilot_per_group :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(out_pilot[group*PGROUP+:PGROUP]));
  end

  // one power record per output word, at a fixed distance
  power_follows_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      &reset_history |-> pow_valid == valid_history[POW_DELAY-1]);
endmodule
