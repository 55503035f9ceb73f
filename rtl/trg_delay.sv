module trg_delay #(
    parameter int W = 1,
    parameter int DEPTH = 1
) (
    input  logic         clk,
    input  logic [W-1:0] din,
    output logic [W-1:0] dout
);
  if (DEPTH == 0) begin : g_wire
    logic unused_clk;

    assign unused_clk = clk;
    assign dout = din;
  end else begin : g_regs
    logic [DEPTH-1:0][W-1:0] stage;

    always_ff @(posedge clk) begin
      stage[0] <= din;
      for (int i = 1; i < DEPTH; i++) stage[i] <= stage[i-1];
    end

    assign dout = stage[DEPTH-1];
  end
endmodule
