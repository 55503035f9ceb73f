  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  out_valid;
  logic                  out_sof;
  logic [2*LANES*16-1:0] out_data;
  logic [     LANES-1:0] out_pilot;
  logic                  out_lock;
  logic [           1:0] out_slip;

  trg_top #(
      .LANES(LANES)
  ) dut (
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
      .out_data (out_data),
      .out_pilot(out_pilot),
      .out_lock (out_lock),
      .out_slip (out_slip)
  );

  // low only before the first edge
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end
