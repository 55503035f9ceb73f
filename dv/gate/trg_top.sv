module trg_top #(
    parameter int LANES = 256
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  presetn,
    input  logic [          11:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    input  logic                  in_valid,
    input  logic                  in_sof,
    input  logic [2*LANES*16-1:0] in_data,
    output logic                  out_valid,
    output logic                  out_sof,
    output logic [2*LANES*16-1:0] out_data,
    output logic [     LANES-1:0] out_pilot,
    output logic                  out_lock,
    output logic [           1:0] out_slip
);
  localparam int DATA_W = 2 * LANES * 16;

  logic [DATA_W-1:0] netlist_data;
  logic              fault;

  // the netlist has fixed port widths, so a testbench at another lane count
  // would be connected with truncated words
  if (LANES != `TRG_GATE_LANES) begin : g_lanes
    $error("netlist synthesized at LANES = %0d, testbench at %0d", `TRG_GATE_LANES, LANES);
  end

  // +GATE_FAULT inverts one output bit, so the same run shows that it can fail
  initial fault = $test$plusargs("GATE_FAULT");

  trg_top_gate u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .in_valid (in_valid),
      .in_sof   (in_sof),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_sof  (out_sof),
      .out_data (netlist_data),
      .out_pilot(out_pilot),
      .out_lock (out_lock),
      .out_slip (out_slip)
  );

  assign out_data = {netlist_data[DATA_W-1:1], netlist_data[0] ^ fault};
endmodule
