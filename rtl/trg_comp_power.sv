module trg_comp_power
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 valid,
    input  logic                                                 restart,
    input  logic      [SEQ_W-1:0]                                seq,
    input  word_cfg_t                                            cfg,
    input  logic      [LANES-1:0]                                pilot,
    input  logic      [      1:0][nslot(LANES)-1:0][        1:0] pval,
    input  logic      [      1:0][       LANES-1:0][2*SYM_W-1:0] sym,
    output logic                                                 pow_valid,
    output logic                                                 pow_restart,
    output word_cfg_t                                            pow_cfg,
    output logic      [SEQ_W-1:0]                                pow_seq,
    output logic      [      4:0]                                pow_npilot,
    output logic      [POW_W-1:0]                                pilot_pow,
    output logic      [POW_W-1:0]                                error_pow
);
  // one group per slot, and a spacing of 32 or more leaves at most one pilot in a group
  localparam int NSLOT = nslot(LANES);
  localparam int PGROUP = LANES / NSLOT;
  localparam int SLOT_W = (NSLOT > 1) ? $clog2(NSLOT) : 1;
  localparam int COUNT_W = $clog2(NSLOT + 1);
  // |o - p| <= 164, so two squares stay below 2^16
  localparam int ERR_W = SYM_W + 1;
  localparam int TERM_W = 2 * SYM_W;
  localparam int NTERM = 2 * NSLOT;
  localparam int LEVELS = $clog2(NTERM);
  localparam int SUM_W = TERM_W + LEVELS;
  localparam int TREE_STAGES = (LEVELS + 1) / 2;
  // records leave at stage LATENCY + EVENT_DELAY - 1, two clocks ahead of the register effects
  localparam int RECORD_STAGES = EVENT_DELAY - 1;
  localparam int PAD_STAGES = RECORD_STAGES - 1 - TREE_STAGES;

  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [TERM_W-1:0] square_t;

  localparam err_t PILOT_POS = err_t'(PILOT_AMP);
  localparam err_t PILOT_NEG = -err_t'(PILOT_AMP);

  logic      [  NSLOT-1:0]                          group_flag;
  logic      [        1:0][ NSLOT-1:0][        1:0] group_code;
  logic      [        1:0][ NSLOT-1:0][2*SYM_W-1:0] group_sym;
  logic                                             sel_valid;
  logic                                             sel_restart;
  logic      [  SEQ_W-1:0]                          sel_seq;
  word_cfg_t                                        sel_cfg;
  logic      [  NSLOT-1:0]                          sel_flag;
  logic      [        1:0][ NSLOT-1:0][        1:0] sel_code;
  logic      [        1:0][ NSLOT-1:0][2*SYM_W-1:0] sel_sym;
  logic      [COUNT_W-1:0]                          sel_npilot;
  err_t      [        1:0][ NSLOT-1:0]              out_i;
  err_t      [        1:0][ NSLOT-1:0]              out_q;
  err_t      [        1:0][ NSLOT-1:0]              ref_i;
  err_t      [        1:0][ NSLOT-1:0]              ref_q;
  logic                                             term_valid;
  logic                                             term_restart;
  logic      [  SEQ_W-1:0]                          term_seq;
  word_cfg_t                                        term_cfg;
  logic      [COUNT_W-1:0]                          term_npilot;
  logic      [  NTERM-1:0][TERM_W-1:0]              pilot_term;
  logic      [  NTERM-1:0][TERM_W-1:0]              error_term;
  logic      [  SUM_W-1:0]                          pilot_sum;
  logic      [  SUM_W-1:0]                          error_sum;
  logic                                             meta_restart;
  logic      [  SEQ_W-1:0]                          meta_seq;
  word_cfg_t                                        meta_cfg;
  logic      [COUNT_W-1:0]                          sum_npilot;

  // pilot lane of every group
  always_comb begin
    group_sym = '0;
    for (int group = 0; group < NSLOT; group++) begin
      group_flag[group] = |pilot[group*PGROUP+:PGROUP];
      for (int lane = group * PGROUP; lane < (group + 1) * PGROUP; lane++) begin
        for (int pol = 0; pol < 2; pol++) begin
          group_sym[pol][group] |= pilot[lane] ? sym[pol][lane] : '0;
        end
      end
    end
  end

  // known code of the slot, slot k being the k-th group with a pilot
  if (NSLOT > 1) begin : g_rank
    logic [NSLOT-1:0][SLOT_W-1:0] group_rank;

    always_comb begin
      logic [SLOT_W-1:0] count;
      count = '0;
      for (int group = 0; group < NSLOT; group++) begin
        group_rank[group] = count;
        count = count + SLOT_W'(group_flag[group]);
      end
      for (int pol = 0; pol < 2; pol++) begin
        for (int group = 0; group < NSLOT; group++) begin
          group_code[pol][group] = pval[pol][group_rank[group]];
        end
      end
    end
  end else begin : g_single
    assign group_code = pval;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= valid;
    end
  end

  always_ff @(posedge clk) begin
    sel_restart <= restart;
    sel_seq <= seq;
    sel_cfg <= cfg;
    sel_flag <= group_flag;
    sel_code <= group_code;
    sel_sym <= group_sym;
    sel_npilot <= COUNT_W'($countones(group_flag));
  end

  // squares against the known pilot symbol
  function automatic logic [TERM_W-1:0] square(err_t value);
    return TERM_W'(square_t'(value) * square_t'(value));
  endfunction

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int group = 0; group < NSLOT; group++) begin
        out_i[pol][group] = err_t'($signed(sel_sym[pol][group][SYM_W-1:0]));
        out_q[pol][group] = err_t'($signed(sel_sym[pol][group][2*SYM_W-1:SYM_W]));
        ref_i[pol][group] = sel_code[pol][group][0] ? PILOT_NEG : PILOT_POS;
        ref_q[pol][group] = sel_code[pol][group][1] ? PILOT_NEG : PILOT_POS;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= sel_valid;
    end
  end

  always_ff @(posedge clk) begin
    term_restart <= sel_restart;
    term_seq <= sel_seq;
    term_cfg <= sel_cfg;
    term_npilot <= sel_npilot;
    for (int pol = 0; pol < 2; pol++) begin
      for (int group = 0; group < NSLOT; group++) begin
        if (sel_flag[group]) begin
          pilot_term[pol*NSLOT+group] <= square(out_i[pol][group]) + square(out_q[pol][group]);
          error_term[pol*NSLOT+group] <= square(
              out_i[pol][group] - ref_i[pol][group]
          ) + square(
              out_q[pol][group] - ref_q[pol][group]
          );
        end else begin
          pilot_term[pol*NSLOT+group] <= '0;
          error_term[pol*NSLOT+group] <= '0;
        end
      end
    end
  end

  // adder tree, registered after every second level and after the last
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = NTERM >> level;

    logic [COUNT-1:0][SUM_W-1:0] pilot_node;
    logic [COUNT-1:0][SUM_W-1:0] error_node;

    if (level == 0) begin : g_leaf
      for (genvar term = 0; term < NTERM; term++) begin : g_term
        assign pilot_node[term] = SUM_W'(pilot_term[term]);
        assign error_node[term] = SUM_W'(error_term[term]);
      end
    end else begin : g_add
      logic [COUNT-1:0][SUM_W-1:0] pilot_next;
      logic [COUNT-1:0][SUM_W-1:0] error_next;

      always_comb begin
        for (int node = 0; node < COUNT; node++) begin
          pilot_next[node] = g_level[level-1].pilot_node[2*node] + g_level[level-1].pilot_node[2*node+1];
          error_next[node] = g_level[level-1].error_node[2*node] + g_level[level-1].error_node[2*node+1];
        end
      end

      if (level % 2 == 0 || level == LEVELS) begin : g_reg
        always_ff @(posedge clk) begin
          pilot_node <= pilot_next;
          error_node <= error_next;
        end
      end else begin : g_wire
        assign pilot_node = pilot_next;
        assign error_node = error_next;
      end
    end
  end

  if (PAD_STAGES > 0) begin : g_pad
    trg_delay #(
        .W    (2 * SUM_W),
        .DEPTH(PAD_STAGES)
    ) u_sum (
        .clk (clk),
        .din ({g_level[LEVELS].pilot_node[0], g_level[LEVELS].error_node[0]}),
        .dout({pilot_sum, error_sum})
    );
  end else begin : g_no_pad
    assign pilot_sum = g_level[LEVELS].pilot_node[0];
    assign error_sum = g_level[LEVELS].error_node[0];
  end

  // record fields follow the tree
  trg_valid_delay #(
      .DEPTH(TREE_STAGES + PAD_STAGES)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (term_valid),
      .dout (pow_valid)
  );

  trg_delay #(
      .W    (1 + SEQ_W + $bits(word_cfg_t) + COUNT_W),
      .DEPTH(TREE_STAGES + PAD_STAGES)
  ) u_meta (
      .clk (clk),
      .din ({term_restart, term_seq, term_cfg, term_npilot}),
      .dout({meta_restart, meta_seq, meta_cfg, sum_npilot})
  );

  assign pow_restart = meta_restart;
  assign pow_seq = meta_seq;
  assign pow_cfg = meta_cfg;
  assign pow_npilot = 5'(sum_npilot);
  assign pilot_pow = POW_W'(pilot_sum);
  assign error_pow = POW_W'(error_sum);
endmodule
