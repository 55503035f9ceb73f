interface trg_quad_if
  import trg_pkg::*;
#(
    parameter int LANES = 256
);
  // quadrant and rotation table index of every lane, and the slip flags
  logic [1:0][LANES-1:0][1:0]       quad;
  logic [1:0][LANES-1:0][IDX_W-1:0] idx;
  logic [1:0]                       slip;

  modport src(output quad, output idx, output slip);
  modport snk(input quad, input idx, input slip);
endinterface
