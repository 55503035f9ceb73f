module trg_bps
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic           clk,
    input logic           rst_n,
          trg_word_if.snk coarse,
          trg_word_if.src word_out,
          trg_fine_if.src fine
);
  localparam int NSLOT = nslot(LANES);
  localparam int PGROUP = LANES / NSLOT;
  localparam int SLOT_W = (NSLOT > 1) ? $clog2(NSLOT) : 1;
  localparam int DEPTH = st_fine(LANES) - st_coarse(LANES);
  localparam int QUAD_STAGES = 2;

  typedef struct packed {
    logic                             sof;
    logic                             framed;
    logic                             restart;
    logic                             cut_after;
    logic [SEQ_W-1:0]                 seq;
    word_cfg_t                        cfg;
    logic [LANES-1:0]                 pilot;
    logic [1:0][NSLOT-1:0][1:0]       pval;
    logic [1:0][NSLOT-1:0][MAG_W-1:0] pmag;
  } header_t;

  header_t                              header_in;
  header_t                              header_out;
  logic    [      1:0][ NSLOT-1:0]      sign_i;
  logic    [      1:0][ NSLOT-1:0]      sign_q;
  logic    [NSLOT-1:0]                  group_flag;
  logic    [NSLOT-1:0][SLOT_W-1:0]      group_rank;
  logic    [      1:0][ NSLOT-1:0]      pilot_sign_i;
  logic    [      1:0][ NSLOT-1:0]      pilot_sign_q;
  logic    [NSLOT-1:0]                  pilot_flag;
  logic    [      1:0][ NSLOT-1:0][1:0] slot_quad;
  logic    [      1:0][ NSLOT-1:0][1:0] pilot_quad;

  // word delay
  assign header_in = '{
          sof: coarse.sof,
          framed: coarse.framed,
          restart: coarse.restart,
          cut_after: coarse.cut_after,
          seq: coarse.seq,
          cfg: coarse.cfg,
          pilot: coarse.pilot,
          pval: coarse.pval,
          pmag: coarse.pmag
      };

  trg_valid_delay #(
      .DEPTH(DEPTH)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (coarse.valid),
      .dout (word_out.valid)
  );

  trg_delay #(
      .W    ($bits(header_t)),
      .DEPTH(DEPTH)
  ) u_header (
      .clk (clk),
      .din (header_in),
      .dout(header_out)
  );

  trg_delay #(
      .W    (2 * LANES * 2 * CSYM_W),
      .DEPTH(DEPTH)
  ) u_sym (
      .clk (clk),
      .din (coarse.sym),
      .dout(word_out.sym)
  );

  assign word_out.sof = header_out.sof;
  assign word_out.framed = header_out.framed;
  assign word_out.restart = header_out.restart;
  assign word_out.cut_after = header_out.cut_after;
  assign word_out.seq = header_out.seq;
  assign word_out.cfg = header_out.cfg;
  assign word_out.pilot = header_out.pilot;
  assign word_out.pval = header_out.pval;
  assign word_out.pmag = header_out.pmag;

  // every lane at the zero angle
  assign fine.idx = {(2 * LANES) {IDX_W'(ZERO_IDX)}};

  // signs of the pilot lane of every group, where RND(c * 512, 9) = c
  always_comb begin
    sign_i = '0;
    sign_q = '0;
    for (int group = 0; group < NSLOT; group++) begin
      group_flag[group] = |coarse.pilot[group*PGROUP+:PGROUP];
      for (int lane = group * PGROUP; lane < (group + 1) * PGROUP; lane++) begin
        for (int pol = 0; pol < 2; pol++) begin
          sign_i[pol][group] |= coarse.pilot[lane] & coarse.sym[pol][lane][CSYM_W-1];
          sign_q[pol][group] |= coarse.pilot[lane] & coarse.sym[pol][lane][2*CSYM_W-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pilot_flag   <= group_flag;
    pilot_sign_i <= sign_i;
    pilot_sign_q <= sign_q;
  end

  // slot k is the k-th group holding a pilot
  if (NSLOT > 1) begin : g_rank
    always_comb begin
      logic [SLOT_W-1:0] count;
      count = '0;
      for (int group = 0; group < NSLOT; group++) begin
        group_rank[group] = count;
        count = count + SLOT_W'(pilot_flag[group]);
      end
    end
  end else begin : g_single
    assign group_rank = '0;
  end

  always_comb begin
    slot_quad = '0;
    for (int slot = 0; slot < NSLOT; slot++) begin
      for (int group = slot; group < NSLOT; group++) begin
        for (int pol = 0; pol < 2; pol++) begin
          if (pilot_flag[group] && group_rank[group] == SLOT_W'(slot)) begin
            slot_quad[pol][slot] |= {
              pilot_sign_q[pol][group], pilot_sign_i[pol][group] ^ pilot_sign_q[pol][group]
            };
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pilot_quad <= slot_quad;
  end

  trg_delay #(
      .W    (2 * NSLOT * 2),
      .DEPTH(DEPTH - QUAD_STAGES)
  ) u_quad (
      .clk (clk),
      .din (pilot_quad),
      .dout(fine.pquad)
  );
endmodule
