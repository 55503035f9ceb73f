module trg_slip_pilot
  import trg_pkg::*;
#(
    parameter  int LANES  = 256,
    localparam int NSLOT  = nslot(LANES),
    localparam int NGROUP = (LANES < 16) ? 1 : LANES / 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          valid,
    input  logic                          restart,
    input  logic [ NSLOT-1:0][NGROUP-1:0] pick,
    input  logic [NGROUP-1:0][       1:0] group_turn,
    input  logic [NGROUP-1:0][ IDX_W-1:0] group_idx,
    input  logic [NGROUP-1:0][       1:0] turn_carry,
    input  logic [       1:0]             turn_word,
    output logic [       1:0]             base,
    output logic [ NSLOT-1:0][       1:0] turn,
    output logic [ NSLOT-1:0][ IDX_W-1:0] idx
);
  logic [      1:0]      turn_context;
  logic [NSLOT-1:0][1:0] slot_turn;

  assign base = restart ? 2'd0 : turn_context;

  // count and fine index of each pilot
  always_comb begin
    for (int slot = 0; slot < NSLOT; slot++) begin
      slot_turn[slot] = '0;
      idx[slot] = '0;
      for (int group = 0; group < NGROUP; group++) begin
        if (pick[slot][group]) begin
          slot_turn[slot] |= group_turn[group] + turn_carry[group];
          idx[slot] |= group_idx[group];
        end
      end
      turn[slot] = base + slot_turn[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_context <= '0;
    end else if (valid) begin
      turn_context <= base + turn_word;
    end
  end
endmodule
