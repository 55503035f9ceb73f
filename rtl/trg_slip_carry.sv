module trg_slip_carry #(
    parameter int NGROUP = 16
) (
    input  logic [NGROUP-1:0][1:0] turn_total,
    output logic [NGROUP-1:0][1:0] turn_carry,
    output logic [       1:0]      turn_word
);
  localparam int LEVELS = $clog2(NGROUP);

  logic [LEVELS:0][NGROUP-1:0][1:0] turn_level;

  assign turn_level[0] = turn_total;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << level;

    always_comb begin
      for (int group = 0; group < NGROUP; group++) begin
        if (group >= SPAN) begin
          turn_level[level+1][group] = turn_level[level][group] + turn_level[level][group-SPAN];
        end else begin
          turn_level[level+1][group] = turn_level[level][group];
        end
      end
    end
  end

  // each group takes the count of the groups before it
  always_comb begin
    for (int group = 0; group < NGROUP; group++) begin
      turn_carry[group] = (group == 0) ? 2'd0 : turn_level[LEVELS][group-1];
    end
  end

  assign turn_word = turn_level[LEVELS][NGROUP-1];
endmodule
