interface trg_fine_if
  import trg_pkg::*;
#(
    parameter int LANES = 256
);
  localparam int NSLOT = nslot(LANES);

  // fine index per lane and quadrant of each fine-rotated pilot
  logic [1:0][LANES-1:0][IDX_W-1:0] idx;
  logic [1:0][NSLOT-1:0][1:0]       pquad;

  modport src(output idx, output pquad);
  modport snk(input idx, input pquad);
endinterface
