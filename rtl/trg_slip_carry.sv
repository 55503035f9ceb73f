module trg_slip_carry
  import trg_slip_pkg::*;
#(
    parameter int NGROUP = 16
) (
    input  logic  [NGROUP-1:0][       1:0] turn_total,
    input  peak_t [NGROUP-1:0]             peak_total,
    input  tail_t [NGROUP-1:0]             tail_total,
    output logic  [NGROUP-1:0][       1:0] turn_carry,
    output logic  [NGROUP-1:0][STEP_W-1:0] peak_carry,
    output logic  [NGROUP-1:0][STEP_W-1:0] tail_carry,
    output logic  [       1:0]             turn_word
);
  localparam int LEVELS = $clog2(NGROUP);

  logic  [LEVELS:0][NGROUP-1:0][1:0] turn_level;
  peak_t [LEVELS:0][NGROUP-1:0]      peak_level;
  tail_t [LEVELS:0][NGROUP-1:0]      tail_level;

  assign turn_level[0] = turn_total;
  assign peak_level[0] = peak_total;
  assign tail_level[0] = tail_total;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << level;

    always_comb begin
      for (int group = 0; group < NGROUP; group++) begin
        if (group >= SPAN) begin
          turn_level[level+1][group] = turn_level[level][group] + turn_level[level][group-SPAN];
          peak_level[level+1][group] =
              peak_join(peak_level[level][group-SPAN], peak_level[level][group]);
        end else begin
          turn_level[level+1][group] = turn_level[level][group];
          peak_level[level+1][group] = peak_level[level][group];
        end
        if (group + SPAN < NGROUP) begin
          tail_level[level+1][group] =
              tail_join(tail_level[level][group], tail_level[level][group+SPAN]);
        end else begin
          tail_level[level+1][group] = tail_level[level][group];
        end
      end
    end
  end

  // each group takes the scan of the groups before it and the tail of those after
  always_comb begin
    for (int group = 0; group < NGROUP; group++) begin
      turn_carry[group] = (group == 0) ? 2'd0 : turn_level[LEVELS][group-1];
      peak_carry[group] = (group == 0) ? '0 : peak_level[LEVELS][group-1].value;
      tail_carry[group] = (group == NGROUP - 1) ? '0 : tail_level[LEVELS][group+1].value;
    end
  end

  assign turn_word = turn_level[LEVELS][NGROUP-1];
endmodule
