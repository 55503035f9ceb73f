module trg_slip_open
  import trg_pkg::*;
  import trg_slip_pkg::*;
#(
    parameter  int LANES    = 256,
    localparam int NSLOT    = nslot(LANES),
    localparam int NGROUP   = (LANES < 16) ? 1 : LANES / 16,
    localparam int NPILOT_W = $clog2(NSLOT + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            valid,
    input  logic                            restart,
    input  logic                            cut,
    input  logic                            last_pilot,
    input  logic [NPILOT_W-1:0]             npilot,
    input  logic [  STEP_W-1:0]             lead,
    input  logic [   NSLOT-1:0][NGROUP-1:0] pick,
    input  logic [  NGROUP-1:0][LANE_W-1:0] group_lane,
    input  logic [  NGROUP-1:0][LANE_W-1:0] group_index,
    input  logic [  NGROUP-1:0]             group_steep,
    input  logic [  STEP_W-1:0]             last_value,
    input  logic [  LANE_W-1:0]             last_index,
    output logic [   NSLOT-1:0][LANE_W-1:0] slot_lane,
    output logic [   NSLOT-1:0][LANE_W-1:0] slot_index,
    output logic [   NSLOT-1:0]             slot_steep,
    output logic [ COUNT_W-1:0]             open_count,
    output logic                            early,
    output logic [  STEP_W-1:0]             trail
);
  localparam int SUM_W = $clog2(LANES + 128) + 1;

  logic [ STEP_W-1:0] peak_context;
  logic [COUNT_W-1:0] count_context;
  logic [ STEP_W-1:0] open_peak;
  logic [COUNT_W-1:0] last_count;
  logic [COUNT_W-1:0] trail_count;

  assign open_peak  = restart ? '0 : peak_context;
  assign open_count = restart ? '0 : count_context;

  // pilot slots, the first segment reaching back into the words before
  always_comb begin
    for (int slot = 0; slot < NSLOT; slot++) begin
      slot_lane[slot]  = '0;
      slot_index[slot] = '0;
      slot_steep[slot] = (slot == 0) && (open_peak >= STEP_W'(STEP_STEEP));
      for (int group = 0; group < NGROUP; group++) begin
        if (pick[slot][group]) begin
          slot_lane[slot] |= group_lane[group];
          slot_index[slot] |= group_index[group];
          slot_steep[slot] |= group_steep[group];
        end
      end
    end
  end

  assign early = lead <= open_peak;

  // open segment at the end of the word
  always_comb begin
    last_count = COUNT_W'(SUM_W'(LANES) - SUM_W'(last_index));
    if (npilot != '0) begin
      trail = last_pilot ? '0 : last_value;
      trail_count = last_pilot ? '0 : last_count;
    end else if (early) begin
      trail = open_peak;
      trail_count = COUNT_W'(SUM_W'(open_count) + SUM_W'(LANES));
    end else begin
      trail = last_value;
      trail_count = last_count;
    end
    if (cut) trail_count = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_context  <= '0;
      count_context <= '0;
    end else if (valid) begin
      peak_context  <= trail;
      count_context <= trail_count;
    end
  end
endmodule
