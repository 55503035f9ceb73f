module trg_slip_pilot
  import trg_pkg::*;
  import trg_slip_pkg::*;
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
    input  logic [NGROUP-1:0]             lead_group,
    input  logic [NGROUP-1:0][STEP_W-1:0] group_front,
    output logic [STEP_W-1:0]             lead,
    output logic [       1:0]             base,
    output logic [ NSLOT-1:0][       1:0] turn,
    output logic [ NSLOT-1:0][ IDX_W-1:0] idx
);
  logic [      1:0]      turn_context;
  logic [NSLOT-1:0][1:0] slot_turn;

  localparam int LEVELS = $clog2(NGROUP);

  logic [LEVELS:0][NGROUP-1:0][STEP_W-1:0] lead_level;

  assign base = restart ? 2'd0 : turn_context;

  // largest step up to the first pilot, or over the whole word
  always_comb begin
    lead_level = '0;
    for (int group = 0; group < NGROUP; group++) begin
      lead_level[0][group] = lead_group[group] ? group_front[group] : '0;
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int group = 0; group < (NGROUP >> (level + 1)); group++) begin
        if (lead_level[level][2*group+1] > lead_level[level][2*group]) begin
          lead_level[level+1][group] = lead_level[level][2*group+1];
        end else begin
          lead_level[level+1][group] = lead_level[level][2*group];
        end
      end
    end
    lead = lead_level[LEVELS][0];
  end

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
