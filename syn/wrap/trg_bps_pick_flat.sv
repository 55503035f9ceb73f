module trg_bps_pick_flat
  import trg_pkg::*;
  import trg_bps_pkg::*;
#(
    parameter  int LANES  = 256,
    localparam int GROUP  = (LANES < 16) ? LANES : 16,
    localparam int PHASES = 16,
    localparam int COL_W  = $clog2(PHASES)
) (
    input logic clk,
    // unused, the constraint file names it
    input logic rst_n,
    input logic [2*GROUP*PHASES*SUM_W+GROUP+4+2*COL_W-1:0] in_bits,
    output logic [2*GROUP*IDX_W+4*COL_W-1:0] out_bits
);
  typedef struct packed {
    logic [1:0][GROUP-1:0][PHASES-1:0][SUM_W-1:0] window_sum;
    logic phases16;
    logic active;
    logic blind;
    logic [GROUP-1:0] pilot;
    logic first;
    logic [1:0][COL_W-1:0] col_before;
  } in_t;

  typedef struct packed {
    logic [1:0][GROUP-1:0][IDX_W-1:0] idx;
    logic [1:0][COL_W-1:0] pilot_col;
    logic [1:0][COL_W-1:0] col_last;
  } out_t;

  in_t  in_q;
  out_t out_d;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  trg_bps_pick #(
      .GROUP (GROUP),
      .PHASES(PHASES)
  ) u_unit (
      .clk       (clk),
      .window_sum(in_q.window_sum),
      .phases16  (in_q.phases16),
      .active    (in_q.active),
      .blind     (in_q.blind),
      .pilot     (in_q.pilot),
      .first     (in_q.first),
      .col_before(in_q.col_before),
      .idx       (out_d.idx),
      .pilot_col (out_d.pilot_col),
      .col_last  (out_d.col_last)
  );

  always_ff @(posedge clk) begin
    out_bits <= out_d;
  end
endmodule
