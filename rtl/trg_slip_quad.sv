module trg_slip_quad #(
    parameter int GROUP = 16,
    parameter int POS_W = 4
) (
    input  logic                  clk,
    input  logic                  blind,
    input  logic                  early,
    input  logic                  first,
    input  logic                  has_pilot,
    input  logic [POS_W-1:0]      pilot_pos,
    input  logic [GROUP-1:0][1:0] turn_sum,
    input  logic [GROUP-1:0]      after,
    input  logic [      1:0]      before_here,
    input  logic [      1:0]      after_here,
    input  logic [      1:0]      before_next,
    input  logic [      1:0]      after_next,
    input  logic                  point_here,
    input  logic                  point_next,
    output logic [GROUP-1:0][1:0] quad
);
  logic [GROUP-1:0]      past;
  logic [GROUP-1:0]      late;
  logic [GROUP-1:0][1:0] offset;
  logic [GROUP-1:0][1:0] quad_next;

  // Lanes past the group's pilot belong to the next pilot. A slip located at its pilot turns
  // that lane alone.
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      past[lane] = has_pilot & (POS_W'(lane) > pilot_pos);
      if (past[lane]) late[lane] = after[lane] & ~point_next;
      else if (point_here) late[lane] = has_pilot & (POS_W'(lane) == pilot_pos);
      else late[lane] = after[lane] | (first & early);
      if (past[lane]) offset[lane] = late[lane] ? after_next : before_next;
      else offset[lane] = late[lane] ? after_here : before_here;
      quad_next[lane] = blind ? turn_sum[lane] + offset[lane] : 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    quad <= quad_next;
  end
endmodule
