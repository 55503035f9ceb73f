// stands in for the PDK model of the one flip-flop that synthesis maps to,
// whose UDP table cannot be read by Verilator
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule
