module trg_bps_window_flat
  import trg_bps_pkg::*;
#(
    parameter  int LANES   = 256,
    localparam int GROUP   = (LANES < 16) ? LANES : 16,
    localparam int NGROUP  = LANES / GROUP,
    localparam int PHASES  = 16,
    localparam int REACH   = (64 / GROUP - 1 > 32 / GROUP) ? 64 / GROUP - 1 : 32 / GROUP,
    localparam int SPAN    = 2 * REACH + 1,
    localparam int INDEX_W = (NGROUP > 1) ? $clog2(NGROUP) : 1,
    localparam int POS_W   = 6 - $clog2(GROUP)
) (
    input logic clk,
    // unused, the constraint file names it
    input logic rst_n,
    input logic [INDEX_W+POS_W+3+SPAN*2*PHASES*RUN_W*(GROUP+1)-1:0] in_bits,
    output logic [2*GROUP*PHASES*SUM_W-1:0] out_bits
);
  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [POS_W-1:0] pos;
    logic sliding;
    logic [1:0] window;
    logic [SPAN-1:0][1:0][PHASES-1:0][RUN_W-1:0] total;
    logic [SPAN-1:0][1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] run;
  } in_t;

  in_t in_q;
  logic [1:0][GROUP-1:0][PHASES-1:0][SUM_W-1:0] sum;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  trg_bps_window #(
      .GROUP  (GROUP),
      .PHASES (PHASES),
      .REACH  (REACH),
      .INDEX_W(INDEX_W),
      .POS_W  (POS_W)
  ) u_unit (
      .index  (in_q.index),
      .pos    (in_q.pos),
      .sliding(in_q.sliding),
      .window (in_q.window),
      .total  (in_q.total),
      .run    (in_q.run),
      .sum    (sum)
  );

  always_ff @(posedge clk) begin
    out_bits <= sum;
  end
endmodule
