interface trg_quad_if
  import trg_pkg::*;
#(
    parameter int LANES = 256
);
  logic [1:0][LANES-1:0][1:0] quad;
  logic [1:0]                 slip;

  modport src(output quad, output slip);
  modport snk(input quad, input slip);
endinterface
