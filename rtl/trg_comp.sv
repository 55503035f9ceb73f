module trg_comp
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input  logic                             clk,
    input  logic                             rst_n,
           trg_word_if.snk                   word,
           trg_fine_if.snk                   fine,
           trg_quad_if.snk                   quad,
           trg_stat_if.comp                  stat,
    output logic                             out_valid,
    output logic                             out_sof,
    output logic            [2*LANES*16-1:0] out_data,
    output logic            [     LANES-1:0] out_pilot,
    output logic                             out_lock,
    output logic            [           1:0] out_slip
);
  localparam int NSLOT = nslot(LANES);
  localparam int GROUP = (LANES < 16) ? LANES : 16;
  localparam int NGROUP = LANES / GROUP;
  localparam int HOLD = st_quad(LANES) - st_fine(LANES);
  localparam int FLAG_DEPTH = latency(LANES) - 2 - st_fine(LANES);

  typedef struct packed {
    logic                       sof;
    logic                       framed;
    logic                       restart;
    logic [SEQ_W-1:0]           seq;
    word_cfg_t                  cfg;
    logic [LANES-1:0]           pilot;
    logic [1:0][NSLOT-1:0][1:0] pval;
  } header_t;

  header_t                               header_in;
  header_t                               header_flag;
  header_t                               header_last;
  logic                                  valid_flag;
  logic                                  valid_last;
  logic    [1:0][LANES-1:0][2*SYM_W-1:0] result;
  logic    [1:0][LANES-1:0][2*SYM_W-1:0] out_sym;
  logic    [1:0]                         slip_last;

  // the gap flag, the pilot magnitudes and the fine search results end at the slip decision
  // verilator lint_off UNUSEDSIGNAL
  logic                                  unused_fields;
  assign unused_fields = ^{word.cut_after, word.pmag, fine.idx, fine.pquad};
  // verilator lint_on UNUSEDSIGNAL

  // rotation by the index and quadrant of the slip decision, and rounding
  for (genvar pol = 0; pol < 2; pol++) begin : g_pol
    for (genvar group = 0; group < NGROUP; group++) begin : g_group
      trg_comp_group #(
          .GROUP(GROUP),
          .HOLD (HOLD)
      ) u_group (
          .clk   (clk),
          .coarse(word.sym[pol][group*GROUP+:GROUP]),
          .idx   (quad.idx[pol][group*GROUP+:GROUP]),
          .quad  (quad.quad[pol][group*GROUP+:GROUP]),
          .result(result[pol][group*GROUP+:GROUP])
      );
    end
  end

  always_ff @(posedge clk) begin
    out_sym <= result;
  end

  assign out_data = out_sym;

  // word fields up to the lock flag lookup
  assign header_in = '{
          sof: word.sof,
          framed: word.framed,
          restart: word.restart,
          seq: word.seq,
          cfg: word.cfg,
          pilot: word.pilot,
          pval: word.pval
      };

  trg_valid_delay #(
      .DEPTH(FLAG_DEPTH)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (valid_flag)
  );

  trg_delay #(
      .W    ($bits(header_t)),
      .DEPTH(FLAG_DEPTH)
  ) u_header (
      .clk (clk),
      .din (header_in),
      .dout(header_flag)
  );

  assign stat.flag_seq = header_flag.seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_last <= 1'b0;
    end else begin
      valid_last <= valid_flag;
    end
  end

  always_ff @(posedge clk) begin
    header_last <= header_flag;
  end

  // slip flags up to the output stage
  trg_delay #(
      .W    (2),
      .DEPTH(latency(LANES) - 1 - st_quad(LANES))
  ) u_slip (
      .clk (clk),
      .din (quad.slip),
      .dout(slip_last)
  );

  // output flags, low outside valid words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sof   <= 1'b0;
      out_pilot <= '0;
      out_lock  <= 1'b0;
      out_slip  <= '0;
    end else begin
      out_valid <= valid_last;
      out_sof   <= valid_last & header_last.sof;
      out_pilot <= valid_last ? header_last.pilot : '0;
      out_lock  <= valid_last & header_last.framed & stat.lock_flag;
      out_slip  <= valid_last ? slip_last : '0;
    end
  end

  // pilot and error power
  trg_comp_power #(
      .LANES(LANES)
  ) u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (valid_last),
      .restart    (header_last.restart),
      .seq        (header_last.seq),
      .cfg        (header_last.cfg),
      .pilot      (header_last.pilot),
      .pval       (header_last.pval),
      .sym        (result),
      .pow_valid  (stat.pow_valid),
      .pow_restart(stat.pow_restart),
      .pow_cfg    (stat.pow_cfg),
      .pow_seq    (stat.pow_seq),
      .pow_npilot (stat.pow_npilot),
      .pilot_pow  (stat.pilot_pow),
      .error_pow  (stat.error_pow)
  );
endmodule
