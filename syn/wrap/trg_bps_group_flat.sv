module trg_bps_group_flat
  import trg_pkg::*;
  import trg_bps_pkg::*;
#(
    parameter  int LANES  = 256,
    localparam int GROUP  = (LANES < 16) ? LANES : 16,
    localparam int PHASES = 16
) (
    input logic clk,
    // unused, the constraint file names it
    input logic rst_n,
    input logic [2*GROUP*2*CSYM_W+2*GROUP+6-1:0] in_bits,
    output logic [2*PHASES*2+2*PHASES*RUN_W+2*GROUP*PHASES*RUN_W-1:0] out_bits
);
  typedef struct packed {
    logic [1:0][GROUP-1:0][2*CSYM_W-1:0] sym;
    fmt_e fmt_reduce;
    logic blind;
    fmt_e fmt_slice;
    logic [GROUP-1:0] pilot;
    logic [GROUP-1:0] count;
    logic joint;
  } in_t;

  typedef struct packed {
    logic [1:0][PHASES-1:0][1:0] psign;
    logic [1:0][PHASES-1:0][RUN_W-1:0] total;
    logic [1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] run;
  } out_t;

  in_t  in_q;
  out_t out_d;

  always_ff @(posedge clk) begin
    in_q <= in_bits;
  end

  trg_bps_group #(
      .GROUP (GROUP),
      .PHASES(PHASES)
  ) u_unit (
      .clk       (clk),
      .sym       (in_q.sym),
      .fmt_reduce(in_q.fmt_reduce),
      .blind     (in_q.blind),
      .fmt_slice (in_q.fmt_slice),
      .pilot     (in_q.pilot),
      .count     (in_q.count),
      .joint     (in_q.joint),
      .psign     (out_d.psign),
      .total     (out_d.total),
      .run       (out_d.run)
  );

  always_ff @(posedge clk) begin
    out_bits <= out_d;
  end
endmodule
