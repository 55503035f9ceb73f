module trg_delay_formal #(
    parameter int DEPTH = 9,
    parameter int TAG_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid
);
  logic             started;
  logic [TAG_W-1:0] in_count;
  logic [TAG_W-1:0] out_count;
  logic [DEPTH-1:0] expect_valid;
  logic [TAG_W-1:0] out_tag;
  logic             out_valid;

  initial started = 1'b0;

  // the first edge is a reset
  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // the tag of a word is its count since reset
  trg_delay #(
      .W    (TAG_W),
      .DEPTH(DEPTH)
  ) u_data (
      .clk (clk),
      .din (in_count),
      .dout(out_tag)
  );

  trg_valid_delay #(
      .DEPTH(DEPTH)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (in_valid),
      .dout (out_valid)
  );

  // reference
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count     <= '0;
      out_count    <= '0;
      expect_valid <= '0;
    end else begin
      if (in_valid) in_count <= in_count + 1'b1;
      if (out_valid) out_count <= out_count + 1'b1;
      expect_valid <= {expect_valid[DEPTH-2:0], in_valid};
    end
  end

  // tag of the newest word at or past each stage
  logic [DEPTH-1:0]            stage_valid;
  logic [DEPTH-1:0][TAG_W-1:0] stage_tag;
  logic [  DEPTH:0][TAG_W-1:0] newest;

  assign stage_valid = u_valid.g_regs.stage;
  assign stage_tag   = u_data.g_regs.stage;

  always_comb begin
    newest[DEPTH] = out_count - 1'b1;
    for (int i = DEPTH - 1; i >= 0; i--) newest[i] = stage_valid[i] ? stage_tag[i] : newest[i+1];
  end

  // properties
  always_comb begin
    if (started) begin
      a_latency : assert (out_valid == expect_valid[DEPTH-1]);
      a_order : assert (!out_valid || out_tag == out_count);
      a_in_flight : assert (in_count == newest[0] + 1'b1);
    end
  end

  // Each stage is checked against its neighbour, so that induction closes in a few steps
  // at any depth. Sums over the whole line do not close in useful time.
  for (genvar i = 0; i < DEPTH; i++) begin : g_stage
    always_comb begin
      if (started) begin
        a_stage_valid : assert (stage_valid[i] == expect_valid[i]);
        a_stage_tag : assert (!stage_valid[i] || stage_tag[i] == newest[i+1] + 1'b1);
      end
    end
  end
endmodule
