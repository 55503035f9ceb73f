module trg_interp_sva
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           raw_valid,
    input logic     [       SEQ_W-1:0]                    raw_seq,
    input logic                                           raw_framed,
    input logic                                           est_valid_word,
    input logic     [       SEQ_W-1:0]                    est_seq,
    input logic     [             1:0][ nslot(LANES)-1:0] est_valid,
    input logic     [nslot(LANES)-1:0][              9:0] est_pos,
    input spacing_e                                       spacing,
    input logic     [             6:0]                    grid_offset,
    input logic                                           work_valid,
    input logic                                           work_framed,
    input logic     [             1:0][(LANES+30)/32+1:0] grid_valid,
    input logic                                           coarse_valid,
    input logic     [       SEQ_W-1:0]                    coarse_seq
);
  localparam int NSLOT = nslot(LANES);
  localparam int DEPTH = st_coarse(LANES) - ST_EST;

  function automatic logic on_grid(logic [9:0] position, spacing_e spacing_value,
                                   logic [6:0] offset);
    logic [9:0] mask;
    case (spacing_value)
      SPACING_32: mask = 10'd31;
      SPACING_64: mask = 10'd63;
      default: mask = 10'd127;
    endcase
    return ((position + {3'b000, offset}) & mask) == '0;
  endfunction

  function automatic logic contiguous(logic [(LANES+30)/32+1:0] value);
    logic [(LANES+30)/32+1:0] lowest;
    lowest = value & (~value + 1'b1);
    return ((value + lowest) & value) == '0;
  endfunction

  // estimates belong to the raw word beside them
  a_est_tag :
  assert property (@(posedge clk) disable iff (!rst_n) raw_valid |-> est_valid_word && est_seq == raw_seq);

  a_est_framed :
  assert property (@(posedge clk) disable iff (!rst_n) raw_valid && !raw_framed |-> est_valid == '0);

  // the position count of the unit agrees with the estimate positions
  for (genvar s = 0; s < NSLOT; s++) begin : g_slot
    a_est_grid :
    assert property (@(posedge clk) disable iff (!rst_n)
        raw_valid && (est_valid[0][s] || est_valid[1][s]) |-> on_grid(
        est_pos[s], spacing, grid_offset
    ));
  end

  // interpolation takes the left end of an interval as the left estimate, so no grid point may be missing inside
  for (genvar p = 0; p < 2; p++) begin : g_pol
    a_grid_run :
    assert property (@(posedge clk) disable iff (!rst_n) work_valid && work_framed |-> contiguous(
        grid_valid[p]
    ));
  end

  // output valid is the input valid of DEPTH clocks before, outside reset
  logic [DEPTH-1:0]            valid_history;
  logic [DEPTH-1:0]            run_history;
  logic [DEPTH-1:0][SEQ_W-1:0] seq_history;

  always_ff @(posedge clk) begin
    valid_history <= {valid_history[DEPTH-2:0], raw_valid};
    seq_history   <= {seq_history[DEPTH-2:0], raw_seq};
    if (!rst_n) run_history <= '0;
    else run_history <= {run_history[DEPTH-2:0], 1'b1};
  end

  a_coarse_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      &run_history |-> coarse_valid == valid_history[DEPTH-1]);

  // word order through the field line, checked against a history because a $past this deep is slow
  a_coarse_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      coarse_valid |-> coarse_seq == seq_history[DEPTH-1]);
endmodule
