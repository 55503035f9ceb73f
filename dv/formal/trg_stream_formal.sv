module trg_stream_formal
  import trg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  presetn,
    input logic [          11:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  in_valid,
    input logic                  in_sof,
    input logic [2*LANES*16-1:0] in_data
);
  localparam int LATENCY = latency(LANES);
  localparam int NBOUND = 5;
  localparam int BOUND_STAGE[NBOUND] = '{
      ST_EST,
      st_coarse(LANES),
      st_fine(LANES),
      st_quad(LANES) + 2,
      LATENCY - 2
  };

  `include "trg_formal_top.svh"

  // the first edge is a datapath reset
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // accepted words, as the port shows them, numbered from the datapath reset
  logic [LATENCY-1:0]            expect_valid;
  logic [LATENCY-1:0]            expect_sof;
  logic [LATENCY-1:0][SEQ_W-1:0] expect_seq;
  logic [  SEQ_W-1:0]            in_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= '0;
      expect_sof   <= '0;
    end else begin
      expect_valid <= {expect_valid[LATENCY-2:0], in_valid};
      expect_sof   <= {expect_sof[LATENCY-2:0], in_valid & in_sof};
    end
  end

  always_ff @(posedge clk) begin
    expect_seq <= {expect_seq[LATENCY-2:0], in_count};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count <= '0;
    end else if (in_valid) begin
      in_count <= in_count + 1'b1;
    end
  end

  // words seen at each unit boundary
  logic [NBOUND-1:0]            bound_valid;
  logic [NBOUND-1:0][SEQ_W-1:0] bound_seq;

  assign bound_valid[0] = dut.raw_word.valid;
  assign bound_seq[0]   = dut.raw_word.seq;
  assign bound_valid[1] = dut.coarse_word.valid;
  assign bound_seq[1]   = dut.coarse_word.seq;
  assign bound_valid[2] = dut.fine_word.valid;
  assign bound_seq[2]   = dut.fine_word.seq;
  assign bound_valid[3] = dut.stat_bus.slip_valid;
  assign bound_seq[3]   = dut.stat_bus.slip_seq;
  assign bound_valid[4] = dut.u_comp.valid_flag;
  assign bound_seq[4]   = dut.stat_bus.flag_seq;

  // stages of the word fields, numbered in registers from the input port
  localparam int CFG_W = $bits(word_cfg_t);
  localparam int NSLOT = nslot(LANES);
  localparam int RAW_DEPTH = ST_EST - ST_SLOT;
  localparam int INTERP_DEPTH = st_coarse(LANES) - ST_EST;
  localparam int BPS_DEPTH = st_fine(LANES) - st_coarse(LANES);
  localparam int FLAG_DEPTH = LATENCY - 2 - st_fine(LANES);
  localparam int SLIP_DEPTH = st_quad(LANES) + 2 - st_fine(LANES);
  localparam int LAST = LATENCY - 2;

  // field positions in the delay line words
  localparam int PVAL_W = 2 * NSLOT * 2;
  localparam int PMAG_W = 2 * NSLOT * MAG_W;
  localparam int RAW_SEQ = 1 + 2 * LANES * 2 * SYM_W + PVAL_W + LANES + CFG_W;
  localparam int RAW_SOF = RAW_SEQ + SEQ_W + 2;
  localparam int INTERP_SEQ = PMAG_W + PVAL_W + LANES + CFG_W;
  localparam int INTERP_SOF = INTERP_SEQ + SEQ_W + 3;
  localparam int FLAG_SEQ = PVAL_W + LANES + CFG_W;
  localparam int FLAG_SOF = FLAG_SEQ + SEQ_W + 2;

  logic [LAST:1]            stage_valid;
  logic [LAST:1]            stage_sof;
  logic [LAST:1][SEQ_W-1:0] stage_seq;

  assign stage_valid[1] = dut.u_ingress.valid_s1;
  assign stage_sof[1] = dut.u_ingress.sof_s1;
  assign stage_seq[1] = dut.u_ingress.seq_s1;
  assign stage_valid[2] = dut.u_ingress.valid_s2;
  assign stage_sof[2] = dut.u_ingress.word_s2.sof;
  assign stage_seq[2] = dut.u_ingress.word_s2.seq;

  // the raw line starts with the code register of stage 3
  assign stage_sof[ST_SLOT+1] = dut.u_ingress.word_s3.sof;
  assign stage_seq[ST_SLOT+1] = dut.u_ingress.word_s3.seq;

  for (genvar i = 0; i < RAW_DEPTH; i++) begin : g_raw
    assign stage_valid[ST_SLOT+1+i] = dut.u_ingress.u_raw_valid.g_regs.stage[i];
  end

  for (genvar i = 0; i < RAW_DEPTH - 1; i++) begin : g_raw_word
    localparam int S = ST_SLOT + 2 + i;
    assign stage_sof[S] = dut.u_ingress.u_raw_delay.g_regs.stage[i][RAW_SOF];
    assign stage_seq[S] = dut.u_ingress.u_raw_delay.g_regs.stage[i][RAW_SEQ+:SEQ_W];
  end

  for (genvar i = 0; i < INTERP_DEPTH; i++) begin : g_interp
    localparam int S = ST_EST + 1 + i;
    assign stage_valid[S] = dut.u_interp.u_valid_delay.g_regs.stage[i];
    assign stage_sof[S]   = dut.u_interp.u_field_delay.g_regs.stage[i][INTERP_SOF];
    assign stage_seq[S]   = dut.u_interp.u_field_delay.g_regs.stage[i][INTERP_SEQ+:SEQ_W];
  end

  // the blind phase search header has the field order of the interpolation word
  for (genvar i = 0; i < BPS_DEPTH; i++) begin : g_bps
    localparam int S = st_coarse(LANES) + 1 + i;
    assign stage_valid[S] = dut.u_bps.u_valid.g_regs.stage[i];
    assign stage_sof[S]   = dut.u_bps.u_header.g_regs.stage[i][INTERP_SOF];
    assign stage_seq[S]   = dut.u_bps.u_header.g_regs.stage[i][INTERP_SEQ+:SEQ_W];
  end

  for (genvar i = 0; i < FLAG_DEPTH; i++) begin : g_flag
    localparam int S = st_fine(LANES) + 1 + i;
    assign stage_valid[S] = dut.u_comp.u_valid.g_regs.stage[i];
    assign stage_sof[S]   = dut.u_comp.u_header.g_regs.stage[i][FLAG_SOF];
    assign stage_seq[S]   = dut.u_comp.u_header.g_regs.stage[i][FLAG_SEQ+:SEQ_W];
  end

  // symbols up to the interpolation input
  localparam int SYM_BITS = 2 * LANES * 2 * SYM_W;

  logic [ST_EST-1:0][SYM_BITS-1:0] expect_sym;
  logic [  ST_EST:1][SYM_BITS-1:0] stage_sym;

  always_ff @(posedge clk) begin
    expect_sym <= {expect_sym[ST_EST-2:0], in_data};
  end

  assign stage_sym[1] = dut.u_ingress.sym_s1;
  assign stage_sym[2] = dut.u_ingress.word_s2.sym;

  assign stage_sym[ST_SLOT+1] = dut.u_ingress.word_s3.sym;

  for (genvar i = 0; i < RAW_DEPTH - 1; i++) begin : g_raw_sym
    assign stage_sym[ST_SLOT+2+i] = dut.u_ingress.u_raw_delay.g_regs.stage[i][1+:SYM_BITS];
  end

  // slip records branch off after the blind phase search
  logic [st_quad(LANES)+2:st_fine(LANES)+1]            slip_valid;
  logic [st_quad(LANES)+2:st_fine(LANES)+1][SEQ_W-1:0] slip_seq;

  for (genvar i = 0; i < SLIP_DEPTH; i++) begin : g_slip
    localparam int S = st_fine(LANES) + 1 + i;
    assign slip_valid[S] = dut.u_slip.u_valid.g_regs.stage[i];
    assign slip_seq[S]   = dut.u_slip.u_seq.g_regs.stage[i];
  end

  // properties
  always_comb begin
    if (started) begin
      a_out_valid : assert (out_valid == expect_valid[LATENCY-1]);
      a_out_sof : assert (out_sof == expect_sof[LATENCY-1]);
    end
  end

  for (genvar b = 0; b < NBOUND; b++) begin : g_bound
    always_comb begin
      if (started) begin
        a_bound_valid : assert (bound_valid[b] == expect_valid[BOUND_STAGE[b]-1]);
        a_bound_seq : assert (!bound_valid[b] || bound_seq[b] == expect_seq[BOUND_STAGE[b]-1]);
      end
    end
  end

  // Every register stage is compared with the expected word, so that induction closes in one
  // step. A comparison with the count of words that left needs sums over the whole line and
  // does not close in useful time.
  always_comb begin
    if (started) begin
      a_expect_sof : assert ((expect_sof & ~expect_valid) == '0);
      a_seq_count : assert (dut.u_ingress.seq_next == in_count);
      a_last_valid : assert (dut.u_comp.valid_last == expect_valid[LATENCY-2]);
      a_last_sof :
      assert (!dut.u_comp.valid_last || dut.u_comp.header_last.sof == expect_sof[LATENCY-2]);
    end
  end

  always_comb begin
    if (started)
      a_raw_sym : assert (!dut.raw_word.valid || dut.raw_word.sym == expect_sym[ST_EST-1]);
  end

  for (genvar s = 1; s <= ST_EST; s++) begin : g_sym_stage
    always_comb begin
      if (started) a_stage_sym : assert (!stage_valid[s] || stage_sym[s] == expect_sym[s-1]);
    end
  end

  for (genvar s = 1; s <= LAST; s++) begin : g_stage
    always_comb begin
      if (started) begin
        a_stage_valid : assert (stage_valid[s] == expect_valid[s-1]);
        a_stage_sof : assert (!stage_valid[s] || stage_sof[s] == expect_sof[s-1]);
        a_stage_seq : assert (!stage_valid[s] || stage_seq[s] == expect_seq[s-1]);
      end
    end
  end

  for (genvar s = st_fine(LANES) + 1; s <= st_quad(LANES) + 2; s++) begin : g_slip_stage
    always_comb begin
      if (started) begin
        a_slip_valid : assert (slip_valid[s] == expect_valid[s-1]);
        a_slip_seq : assert (!slip_valid[s] || slip_seq[s] == expect_seq[s-1]);
      end
    end
  end
endmodule
