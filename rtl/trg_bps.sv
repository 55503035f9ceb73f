module trg_bps
  import trg_pkg::*;
  import trg_bps_pkg::*;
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
  localparam int LOOK = la_bps(LANES);
  localparam int DEPTH = st_fine(LANES) - st_coarse(LANES);
  localparam int PHASES = 16;
  localparam int COL_W = $clog2(PHASES);
  localparam int GROUP = (LANES < 16) ? LANES : 16;
  localparam int NGROUP = LANES / GROUP;
  localparam int SUBGROUPS = PGROUP / GROUP;
  // groups kept behind the word, for half a sliding window or a block started in an earlier word
  localparam int BEHIND = ((LANES < 64 && 64 - LANES > 32) ? 64 - LANES : 32) / GROUP;
  localparam int EXT = BEHIND + NGROUP * (LOOK + 1);
  // running sums are kept only for the groups that half a sliding window reaches
  localparam int BEHIND_RUN = 32 / GROUP;
  // Leading groups that a window of an earlier word reaches into. They are searched as the word
  // arrives and their sums wait for the word in registers, while the other groups are searched
  // from the delayed symbols, so look-ahead costs symbol registers rather than sums.
  localparam int REACH_AHEAD = (LANES < 64 && 64 - LANES > 32) ? 64 - LANES : 32;
  localparam int AHEAD = (REACH_AHEAD / GROUP < NGROUP) ? REACH_AHEAD / GROUP : NGROUP;
  localparam int POS_W = 6;
  // groups a window or block can reach on either side of its own
  localparam int REACH = (64 / GROUP - 1 > 32 / GROUP) ? 64 / GROUP - 1 : 32 / GROUP;
  localparam int INDEX_W = (NGROUP > 1) ? $clog2(NGROUP) : 1;
  localparam int GROUP_POS_W = POS_W - $clog2(GROUP);

  // stages after the input registers
  localparam int ST_ROTATE = 1;
  localparam int ST_COUNT = 2;
  localparam int ST_SIGN = ST_COUNT + LOOK;
  localparam int ST_WINDOW = 4 + LOOK;
  localparam int ST_PICK = 5 + LOOK;
  localparam int ST_LAST = 6 + LOOK;

  typedef struct packed {
    logic sof;
    logic framed;
    logic restart;
    logic cut_after;
    logic [SEQ_W-1:0] seq;
    word_cfg_t cfg;
    logic [LANES-1:0] pilot;
    logic [1:0][NSLOT-1:0][1:0] pval;
    logic [1:0][NSLOT-1:0][MAG_W-1:0] pmag;
  } header_t;

  typedef struct packed {
    logic sof;
    logic restart;
    logic cut_after;
    logic active;
    logic blind;
    fmt_e fmt;
    logic sliding;
    logic phases16;
    logic joint;
    logic [1:0] window;
  } ctl_t;

  header_t header_in;
  header_t header_out;
  ctl_t ctl_in;
  ctl_t [ST_LAST:0] ctl;
  logic [ST_LAST:0] valid;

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

  logic [1:0][LANES-1:0][2*CSYM_W-1:0] sym_late;

  trg_delay #(
      .W    (2 * LANES * 2 * CSYM_W),
      .DEPTH(LOOK)
  ) u_sym_look (
      .clk (clk),
      .din (coarse.sym),
      .dout(sym_late)
  );

  trg_delay #(
      .W    (2 * LANES * 2 * CSYM_W),
      .DEPTH(DEPTH - LOOK)
  ) u_sym (
      .clk (clk),
      .din (sym_late),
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

  // decoded word configuration at every stage
  always_comb begin
    ctl_in.sof = coarse.sof;
    ctl_in.restart = coarse.restart;
    ctl_in.cut_after = coarse.cut_after;
    ctl_in.active = coarse.framed && coarse.cfg.est != EST_PILOT;
    ctl_in.blind = est_eff(coarse.cfg.est) == EST_BLIND;
    ctl_in.fmt = fmt_eff(coarse.cfg.fmt);
    ctl_in.sliding = coarse.cfg.sliding;
    ctl_in.phases16 = coarse.cfg.phases16;
    ctl_in.joint = coarse.cfg.joint;
    ctl_in.window = 2'(window_log2(coarse.cfg.window) - 4);
  end

  assign ctl[0]   = ctl_in;
  assign valid[0] = coarse.valid;

  for (genvar s = 1; s <= ST_LAST; s++) begin : g_stage
    always_ff @(posedge clk) begin
      ctl[s] <= ctl[s-1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) valid[s] <= 1'b0;
      else valid[s] <= valid[s-1];
    end
  end

  // pilot marks
  logic [ST_LAST:0][LANES-1:0] pilot;

  assign pilot[0] = coarse.pilot;

  for (genvar s = 1; s <= ST_LAST; s++) begin : g_pilot
    always_ff @(posedge clk) begin
      pilot[s] <= pilot[s-1];
    end
  end

  // distances and running sums per group, leading groups ahead of the others
  logic [NGROUP-1:0][1:0][PHASES-1:0][1:0] group_sign;
  logic [NGROUP-1:0][LOOK:0][1:0][PHASES-1:0][RUN_W-1:0] group_total;
  logic [NGROUP-1:0][LOOK:0][1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] group_run;

  for (genvar g = 0; g < NGROUP; g++) begin : g_group
    localparam int START = (g < AHEAD) ? 0 : LOOK;

    logic [1:0][GROUP-1:0][2*CSYM_W-1:0] group_sym;
    logic [1:0][PHASES-1:0][1:0] sign;
    logic [1:0][PHASES-1:0][RUN_W-1:0] total;
    logic [1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] run;

    if (g < AHEAD) begin : g_early
      assign group_sym[0] = coarse.sym[0][g*GROUP+:GROUP];
      assign group_sym[1] = coarse.sym[1][g*GROUP+:GROUP];
    end else begin : g_late
      assign group_sym[0] = sym_late[0][g*GROUP+:GROUP];
      assign group_sym[1] = sym_late[1][g*GROUP+:GROUP];
    end

    trg_bps_group #(
        .GROUP (GROUP),
        .PHASES(PHASES)
    ) u_group (
        .clk       (clk),
        .sym       (group_sym),
        .fmt_reduce(ctl[START].fmt),
        .blind     (ctl[START+ST_ROTATE].blind),
        .fmt_slice (ctl[START+ST_ROTATE].fmt),
        .pilot     (pilot[START+ST_ROTATE][g*GROUP+:GROUP]),
        .count     ({GROUP{ctl[START+ST_COUNT].active}} & ~pilot[START+ST_COUNT][g*GROUP+:GROUP]),
        .joint     (ctl[START+ST_COUNT].joint),
        .psign     (sign),
        .total     (total),
        .run       (run)
    );

    // sums of the leading groups wait for the rest of their word
    assign group_total[g][0] = total;
    assign group_run[g][0]   = run;

    if (g < AHEAD) begin : g_hold
      trg_delay #(
          .W    ($bits(sign)),
          .DEPTH(LOOK)
      ) u_sign (
          .clk (clk),
          .din (sign),
          .dout(group_sign[g])
      );

      for (genvar k = 1; k <= LOOK; k++) begin : g_word
        always_ff @(posedge clk) begin
          group_total[g][k] <= group_total[g][k-1];
          group_run[g][k]   <= group_run[g][k-1];
        end
      end
    end else begin : g_now
      assign group_sign[g] = sign;
      assign group_total[g][LOOK:1] = '0;
      assign group_run[g][LOOK:1] = '0;
    end
  end

  // pilot signs per slot group, and the slot each group feeds
  logic [NSLOT-1:0][1:0][PHASES-1:0][1:0] slot_sign;
  logic [NSLOT-1:0][NSLOT-1:0] slot_select;
  logic [NSLOT-1:0][1:0][PHASES-1:0][1:0] slot_sign_last;
  logic [NSLOT-1:0][NSLOT-1:0] slot_select_last;

  always_ff @(posedge clk) begin
    logic [SLOT_W:0] rank;
    rank = '0;
    slot_sign   <= '0;
    slot_select <= '0;
    for (int sg = 0; sg < NSLOT; sg++) begin
      logic has_pilot;
      logic [1:0][PHASES-1:0][1:0] sign_or;
      has_pilot = |pilot[ST_SIGN][sg*PGROUP+:PGROUP];
      sign_or   = '0;
      for (int sub = 0; sub < SUBGROUPS; sub++) sign_or |= group_sign[sg*SUBGROUPS+sub];
      slot_sign[sg] <= sign_or;
      for (int slot = 0; slot < NSLOT; slot++) begin
        if (has_pilot && rank == (SLOT_W + 1)'(slot)) slot_select[slot][sg] <= 1'b1;
      end
      rank = rank + (SLOT_W + 1)'(has_pilot);
    end
  end

  trg_delay #(
      .W    ($bits(slot_sign) + $bits(slot_select)),
      .DEPTH(ST_LAST - ST_SIGN - 1)
  ) u_slot (
      .clk (clk),
      .din ({slot_sign, slot_select}),
      .dout({slot_sign_last, slot_select_last})
  );

  // visibility of the look-ahead words
  logic own_sof;
  logic own_restart;
  logic own_sliding;
  logic [1:0] own_window;
  logic [LOOK:0] visible;

  assign own_sof = ctl[ST_WINDOW].sof;
  assign own_restart = ctl[ST_WINDOW].restart;
  assign own_sliding = ctl[ST_WINDOW].sliding;
  assign own_window = ctl[ST_WINDOW].window;

  assign visible[0] = 1'b1;

  // a block also ends at the next superframe start
  for (genvar j = 1; j <= LOOK; j++) begin : g_visible
    assign visible[j] = visible[j-1] && !ctl[ST_WINDOW-j+1].cut_after &&
        (own_sliding || !ctl[ST_WINDOW-j].sof);
  end

  // trailing groups and position of the last valid word
  logic [BEHIND-1:0][1:0][PHASES-1:0][RUN_W-1:0] context_total;
  logic [BEHIND-1:BEHIND-BEHIND_RUN][1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] context_run;
  logic [POS_W-1:0] context_pos;
  logic [POS_W-1:0] pos;

  logic [EXT-1:0][1:0][PHASES-1:0][RUN_W-1:0] ext_total;
  logic [EXT-1:0][1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] ext_run;

  for (genvar e = 0; e < EXT; e++) begin : g_ext
    if (e < BEHIND) begin : g_context
      assign ext_total[e] = own_restart ? '0 : context_total[e];

      if (e < BEHIND - BEHIND_RUN) begin : g_total
        assign ext_run[e] = '0;
      end else begin : g_run
        assign ext_run[e] = own_restart ? '0 : context_run[e];
      end
    end else begin : g_word
      localparam int WORD = (e - BEHIND) / NGROUP;
      localparam int G = (e - BEHIND) % NGROUP;

      if (G < AHEAD) begin : g_early
        assign ext_total[e] = visible[WORD] ? group_total[G][LOOK-WORD] : '0;
        assign ext_run[e]   = visible[WORD] ? group_run[G][LOOK-WORD] : '0;
      end else if (WORD == 0) begin : g_late
        assign ext_total[e] = group_total[G][0];
        assign ext_run[e]   = group_run[G][0];
      end else begin : g_beyond
        assign ext_total[e] = '0;
        assign ext_run[e]   = '0;
      end
    end
  end

  assign pos = own_sof ? '0 : context_pos + POS_W'(LANES % (1 << POS_W));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < BEHIND; i++) context_total[i] <= '0;
      for (int i = BEHIND - BEHIND_RUN; i < BEHIND; i++) context_run[i] <= '0;
      context_pos <= '0;
    end else if (valid[ST_WINDOW]) begin
      for (int i = 0; i < BEHIND; i++) context_total[i] <= ext_total[i+NGROUP];
      for (int i = BEHIND - BEHIND_RUN; i < BEHIND; i++) context_run[i] <= ext_run[i+NGROUP];
      context_pos <= pos;
    end
  end

  // window sums and decisions per group
  logic [1:0][LANES-1:0][IDX_W-1:0] fine_idx;
  logic [NGROUP-1:0][1:0][COL_W-1:0] pilot_col;
  logic [NGROUP-1:0][1:0][COL_W-1:0] col_last;
  logic [1:0][COL_W-1:0] col_context;

  for (genvar g = 0; g < NGROUP; g++) begin : g_window
    localparam int FIRST = BEHIND + g - REACH;

    logic [1:0][GROUP-1:0][PHASES-1:0][SUM_W-1:0] window_sum;
    logic [1:0][GROUP-1:0][IDX_W-1:0] idx;
    logic [2*REACH:0][1:0][PHASES-1:0][RUN_W-1:0] near_total;
    logic [2*REACH:0][1:0][GROUP-1:0][PHASES-1:0][RUN_W-1:0] near_run;

    // groups within reach of this one, zero beyond the extended word
    for (genvar e = 0; e <= 2 * REACH; e++) begin : g_near
      if (FIRST + e >= 0 && FIRST + e < EXT) begin : g_inside
        assign near_total[e] = ext_total[FIRST+e];
        assign near_run[e]   = ext_run[FIRST+e];
      end else begin : g_outside
        assign near_total[e] = '0;
        assign near_run[e]   = '0;
      end
    end

    trg_bps_window #(
        .GROUP  (GROUP),
        .PHASES (PHASES),
        .REACH  (REACH),
        .INDEX_W(INDEX_W),
        .POS_W  (GROUP_POS_W)
    ) u_window (
        .index  (INDEX_W'(g)),
        .pos    (pos[POS_W-1:POS_W-GROUP_POS_W]),
        .sliding(own_sliding),
        .window (own_window),
        .total  (near_total),
        .run    (near_run),
        .sum    (window_sum)
    );

    trg_bps_pick #(
        .GROUP (GROUP),
        .PHASES(PHASES)
    ) u_pick (
        .clk       (clk),
        .window_sum(window_sum),
        .phases16  (ctl[ST_PICK].phases16),
        .active    (ctl[ST_LAST].active),
        .blind     (ctl[ST_LAST].blind),
        .pilot     (pilot[ST_LAST][g*GROUP+:GROUP]),
        .first     ((g == 0) && ctl[ST_LAST].restart),
        .col_before((g == 0) ? col_context : col_last[(g+NGROUP-1)%NGROUP]),
        .idx       (idx),
        .pilot_col (pilot_col[g]),
        .col_last  (col_last[g])
    );

    assign fine_idx[0][g*GROUP+:GROUP] = idx[0];
    assign fine_idx[1][g*GROUP+:GROUP] = idx[1];
  end

  assign fine.idx = fine_idx;

  // column of the last symbol, for a pilot on lane 0 of the next word
  always_ff @(posedge clk) begin
    if (!rst_n) col_context <= '0;
    else if (valid[ST_LAST]) col_context <= col_last[NGROUP-1];
  end

  // quadrant of each pilot at the fine index of the symbol before it
  always_ff @(posedge clk) begin
    logic [1:0][NSLOT-1:0][1:0] quad;
    quad = '0;
    for (int sg = 0; sg < NSLOT; sg++) begin
      for (int p = 0; p < 2; p++) begin
        logic [COL_W-1:0] col;
        logic [1:0] sign;
        col = '0;
        for (int sub = 0; sub < SUBGROUPS; sub++) col |= pilot_col[sg*SUBGROUPS+sub][p];
        sign = slot_sign_last[sg][p][col];
        for (int slot = 0; slot < NSLOT; slot++) begin
          if (slot_select_last[slot][sg]) quad[p][slot] |= {sign[1], sign[1] ^ sign[0]};
        end
      end
    end
    fine.pquad <= quad;
  end
endmodule
