// the RTL top under the netlist's name, so that the vector bench runs on
// either without change
module trg_top_gate (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            presetn,
    input  logic [                    11:0] paddr,
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic [                    31:0] pwdata,
    input  logic [                     3:0] pstrb,
    input  logic [                     2:0] pprot,
    output logic [                    31:0] prdata,
    output logic                            pready,
    output logic                            pslverr,
    input  logic                            in_valid,
    input  logic                            in_sof,
    input  logic [2*`TRG_GATE_LANES*16-1:0] in_data,
    output logic                            out_valid,
    output logic                            out_sof,
    output logic [2*`TRG_GATE_LANES*16-1:0] out_data,
    output logic [     `TRG_GATE_LANES-1:0] out_pilot,
    output logic                            out_lock,
    output logic [                     1:0] out_slip
);
  trg_top #(.LANES(`TRG_GATE_LANES)) u_top (.*);
endmodule
