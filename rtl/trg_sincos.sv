module trg_sincos
  import trg_pkg::*;
  import trg_tables_pkg::*;
(
    input  logic        [PH_W-1:0] phase,
    output logic signed [CS_W-1:0] cos_out,
    output logic signed [CS_W-1:0] sin_out
);
  logic [9:0] table_phase;
  logic [1:0] quadrant;
  logic [8:0] index;
  logic signed [CS_W-1:0] near_value;
  logic signed [CS_W-1:0] far_value;

  // round to the 10-bit table phase
  assign table_phase = 10'((phase + 12'd2) >> 2);
  assign quadrant = table_phase[9:8];
  assign index = {1'b0, table_phase[7:0]};

  assign near_value = CS_W'(quarter_wave(index));
  assign far_value = CS_W'(quarter_wave(9'd256 - index));

  always_comb begin
    case (quadrant)
      2'd0: begin
        cos_out = far_value;
        sin_out = near_value;
      end
      2'd1: begin
        cos_out = -near_value;
        sin_out = far_value;
      end
      2'd2: begin
        cos_out = -far_value;
        sin_out = -near_value;
      end
      default: begin
        cos_out = near_value;
        sin_out = -far_value;
      end
    endcase
  end
endmodule
