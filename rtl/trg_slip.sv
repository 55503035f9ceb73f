module trg_slip
  import trg_pkg::*;
  import trg_slip_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic            clk,
    input logic            rst_n,
          trg_word_if.snk  word,
          trg_est_if.slip  est,
          trg_fine_if.snk  fine,
          trg_quad_if.src  quad,
          trg_stat_if.slip stat
);
  localparam int LOOK = la_slip(LANES);
  localparam int DEPTH = st_quad(LANES) - st_fine(LANES);
  localparam int NSLOT = nslot(LANES);
  localparam int GROUP = (LANES < 16) ? LANES : 16;
  localparam int NGROUP = LANES / GROUP;
  localparam int GLEVELS = $clog2(NGROUP);
  localparam int POS_W = $clog2(GROUP);
  localparam int NPILOT_W = $clog2(NSLOT + 1);
  localparam int NCOUNT_W = 4;
  localparam int BIN_W = $clog2(GROUP + 1);

  // word fields needed after the step stage
  typedef struct packed {
    logic                            restart;
    logic                            cut;
    logic                            blind;
    logic                            joint;
    logic [LANES-1:0]                pilot;
    logic [1:0][NSLOT-1:0][PH_W-1:0] phase;
    logic [1:0][NSLOT-1:0]           pass;
    logic [NGROUP-1:0]               has;
    logic [NGROUP-1:0][POS_W-1:0]    pos;
    logic [NGROUP-1:0][NPILOT_W-1:0] rank;
    logic [NSLOT-1:0][NGROUP-1:0]    pick;
    logic [NPILOT_W-1:0]             npilot;
  } head_t;

  // what the decisions need from each word
  typedef struct packed {
    logic                             restart;
    logic                             cut;
    logic                             blind;
    logic                             joint;
    logic [NPILOT_W-1:0]              npilot;
    logic [1:0][NSLOT-1:0][PH_W-1:0]  phase;
    logic [1:0][NSLOT-1:0]            pass;
    logic [1:0][NSLOT-1:0][1:0]       turn;
    logic [1:0][NSLOT-1:0][IDX_W-1:0] idx;
    logic [1:0][STEP_W-1:0]           lead;
  } view_t;

  // pilot groups of a word
  typedef struct packed {
    logic [NGROUP-1:0]               has;
    logic [NGROUP-1:0][POS_W-1:0]    pos;
    logic [NGROUP-1:0][NPILOT_W-1:0] rank;
  } place_t;

  // what the count stage needs of each group part: the offset of its pilot, whether that pilot
  // slipped, and whether the part is still open at the end of the word
  typedef struct packed {
    logic [1:0] offset;
    logic       counted;
    logic       open;
  } part_t;

  // unused word and estimate fields
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{
    word.sof, word.sym, word.cfg, word.pval, fine.pquad, est.valid, est.seq, est.est_valid, est.pmag
  };
  // verilator lint_on UNUSEDSIGNAL

  // pilot phases, from the estimate stage to the word they belong to
  logic [1:0][NSLOT-1:0][PH_W-1:0] phase_in;

  trg_delay #(
      .W    (2 * NSLOT * PH_W),
      .DEPTH(st_fine(LANES) - ST_EST)
  ) u_phase (
      .clk (clk),
      .din (est.pphase),
      .dout(phase_in)
  );

  // stage 0: the word as it arrives
  logic                                           blind_in;
  logic  [NGROUP-1:0]                             has_in;
  logic  [NGROUP-1:0][   POS_W-1:0]               pos_in;
  logic  [ GLEVELS:0][  NGROUP-1:0][NPILOT_W-1:0] count_level;
  logic  [NGROUP-1:0][NPILOT_W-1:0]               rank_in;
  logic  [ NSLOT-1:0][  NGROUP-1:0]               pick_in;
  logic  [       1:0][   NSLOT-1:0]               pass_in;
  head_t                                          head_in;
  head_t                                          head;
  logic  [       1:0][   IDX_W-1:0]               idx_context;
  logic  [       1:0][   LANES-1:0][         1:0] turn;
  peak_t [       1:0][   LANES-1:0]               peak;
  tail_t [       1:0][   LANES-1:0]               tail;
  logic  [       1:0][   LANES-1:0][   IDX_W-1:0] idx_step;
  logic                                           valid_step;

  assign blind_in = word.framed & (est_eff(word.cfg.est) == EST_BLIND);

  // pilot groups and slots
  always_comb begin
    for (int group = 0; group < NGROUP; group++) begin
      has_in[group] = |word.pilot[group*GROUP+:GROUP];
      pos_in[group] = '0;
      for (int lane = 0; lane < GROUP; lane++) begin
        if (word.pilot[group*GROUP+lane]) pos_in[group] |= POS_W'(lane);
      end
      count_level[0][group] = NPILOT_W'(has_in[group]);
    end
    for (int pol = 0; pol < 2; pol++) begin
      for (int slot = 0; slot < NSLOT; slot++) begin
        pass_in[pol][slot] = word.pmag[pol][slot] >= word.cfg.floor;
      end
    end
  end

  for (genvar level = 0; level < GLEVELS; level++) begin : g_count_level
    localparam int SPAN = 1 << level;

    always_comb begin
      for (int group = 0; group < NGROUP; group++) begin
        count_level[level+1][group] = count_level[level][group];
        if (group >= SPAN) count_level[level+1][group] += count_level[level][group-SPAN];
      end
    end
  end

  always_comb begin
    for (int group = 0; group < NGROUP; group++) begin
      rank_in[group] = count_level[GLEVELS][group] - NPILOT_W'(has_in[group]);
      for (int slot = 0; slot < NSLOT; slot++) begin
        pick_in[slot][group] = has_in[group] & (rank_in[group] == NPILOT_W'(slot));
      end
    end
  end

  assign head_in = '{
          restart: word.restart,
          cut: word.cut_after,
          blind: blind_in,
          joint: word.cfg.pol_avg,
          pilot: word.pilot,
          phase: phase_in,
          pass: pass_in,
          has: has_in,
          pos: pos_in,
          rank: rank_in,
          pick: pick_in,
          npilot: count_level[GLEVELS][NGROUP-1]
      };

  always_ff @(posedge clk) begin
    head <= head_in;
    idx_step <= fine.idx;
  end

  // quarter-turn steps and their count within each group
  for (genvar pol = 0; pol < 2; pol++) begin : g_step_pol
    for (genvar group = 0; group < NGROUP; group++) begin : g_group
      trg_slip_step #(
          .GROUP(GROUP)
      ) u_step (
          .clk(clk),
          .idx(fine.idx[pol][group*GROUP+:GROUP]),
          .idx_before((group == 0) ? idx_context[pol] : fine.idx[pol][(group*GROUP+LANES-1)%LANES]),
          .restart((group == 0) && word.restart),
          .pilot(word.pilot[group*GROUP+:GROUP]),
          .head((group == 0) || word.pilot[(group*GROUP+LANES-1)%LANES]),
          .turn(turn[pol][group*GROUP+:GROUP]),
          .peak(peak[pol][group*GROUP+:GROUP]),
          .tail(tail[pol][group*GROUP+:GROUP])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idx_context <= {2{IDX_W'(ZERO_IDX)}};
    end else if (word.valid) begin
      idx_context <= {fine.idx[1][LANES-1], fine.idx[0][LANES-1]};
    end
  end

  trg_valid_delay #(
      .DEPTH(1)
  ) u_valid_step (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (valid_step)
  );

  // stage 1: count carries across the groups, and the count and fine index of each pilot
  logic  [       1:0][NGROUP-1:0][       1:0] turn_total;
  logic  [       1:0][NGROUP-1:0][       1:0] turn_carry;
  logic  [       1:0][       1:0]             turn_word;
  logic  [       1:0][NGROUP-1:0][       1:0] group_turn;
  logic  [       1:0][NGROUP-1:0][ IDX_W-1:0] group_idx;
  logic  [       1:0][       1:0]             base;
  logic  [       1:0][ NSLOT-1:0][       1:0] pilot_turn;
  logic  [       1:0][ NSLOT-1:0][ IDX_W-1:0] pilot_idx;
  peak_t [       1:0][NGROUP-1:0]             peak_total;
  tail_t [       1:0][NGROUP-1:0]             tail_total;
  logic  [       1:0][NGROUP-1:0][STEP_W-1:0] peak_carry;
  logic  [       1:0][NGROUP-1:0][STEP_W-1:0] tail_carry;
  logic  [       1:0][NGROUP-1:0][STEP_W-1:0] group_front;
  logic  [NGROUP-1:0]                         lead_group;
  logic  [       1:0][STEP_W-1:0]             lead;

  // at most one pilot in a group, since the spacing is 32 or more
  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int group = 0; group < NGROUP; group++) begin
        turn_total[pol][group]  = turn[pol][group*GROUP+GROUP-1];
        peak_total[pol][group]  = peak[pol][group*GROUP+GROUP-1];
        tail_total[pol][group]  = tail[pol][group*GROUP];
        group_turn[pol][group]  = '0;
        group_idx[pol][group]   = '0;
        group_front[pol][group] = peak[pol][group*GROUP+GROUP-1].value;
        for (int lane = 0; lane < GROUP; lane++) begin
          if (head.pilot[group*GROUP+lane]) begin
            group_turn[pol][group] |= turn[pol][group*GROUP+lane];
            group_idx[pol][group] |= idx_step[pol][group*GROUP+lane];
            group_front[pol][group] = peak[pol][group*GROUP+lane].value;
          end
        end
      end
    end
  end

  for (genvar pol = 0; pol < 2; pol++) begin : g_pilot_pol
    trg_slip_carry #(
        .NGROUP(NGROUP)
    ) u_carry (
        .turn_total(turn_total[pol]),
        .peak_total(peak_total[pol]),
        .tail_total(tail_total[pol]),
        .turn_carry(turn_carry[pol]),
        .peak_carry(peak_carry[pol]),
        .tail_carry(tail_carry[pol]),
        .turn_word (turn_word[pol])
    );

    trg_slip_pilot #(
        .LANES(LANES)
    ) u_pilot (
        .clk        (clk),
        .rst_n      (rst_n),
        .valid      (valid_step),
        .restart    (head.restart),
        .pick       (head.pick),
        .group_turn (group_turn[pol]),
        .group_idx  (group_idx[pol]),
        .turn_carry (turn_carry[pol]),
        .turn_word  (turn_word[pol]),
        .lead_group (lead_group),
        .group_front(group_front[pol]),
        .lead       (lead[pol]),
        .base       (base[pol]),
        .turn       (pilot_turn[pol]),
        .idx        (pilot_idx[pol])
    );
  end

  // groups up to and including the first pilot
  always_comb begin
    for (int group = 0; group < NGROUP; group++) lead_group[group] = head.rank[group] == '0;
  end

  // views of the words for the decisions, and one stage later for the count stage
  view_t            view_in;
  view_t [LOOK+1:1] view_pipe;

  assign view_in = '{
          restart: head.restart,
          cut: head.cut,
          blind: head.blind,
          joint: head.joint,
          npilot: head.npilot,
          phase: head.phase,
          pass: head.pass,
          turn: pilot_turn,
          idx: pilot_idx,
          lead: lead
      };

  always_ff @(posedge clk) begin
    view_pipe[1] <= view_in;
    for (int stage = 2; stage <= LOOK + 1; stage++) view_pipe[stage] <= view_pipe[stage-1];
  end

  // carries and lane steps for the scans
  // the carries are registered before the scans use them, because a path across the word and
  // then across a group does not fit one clock at LANES = 256
  logic   [      1:0][NGROUP-1:0][       1:0] scan_turn_carry;
  logic   [      1:0][NGROUP-1:0][STEP_W-1:0] scan_peak_carry;
  logic   [      1:0][NGROUP-1:0][STEP_W-1:0] scan_tail_carry;
  logic   [      1:0][ LANES-1:0][       1:0] scan_turn;
  peak_t  [      1:0][ LANES-1:0]             scan_peak;
  tail_t  [      1:0][ LANES-1:0]             scan_tail;
  logic   [LANES-1:0]                         scan_pilot;
  place_t                                     place_in;
  place_t                                     place_scan;
  logic                                       valid_scan;

  assign place_in = '{has: head.has, pos: head.pos, rank: head.rank};

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int group = 0; group < NGROUP; group++) begin
        scan_turn_carry[pol][group] <= base[pol] + turn_carry[pol][group];
      end
    end
    scan_peak_carry <= peak_carry;
    scan_tail_carry <= tail_carry;
    scan_turn       <= turn;
    scan_peak       <= peak;
    scan_tail       <= tail;
    scan_pilot      <= head.pilot;
    place_scan      <= place_in;
  end

  trg_valid_delay #(
      .DEPTH(2)
  ) u_valid_scan (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (valid_scan)
  );

  // stage 2: count of every lane and its place against the largest step of its segment
  logic [1:0][ LANES-1:0][       1:0] turn_sum;
  logic [1:0][ LANES-1:0]             after;
  logic [1:0][NGROUP-1:0][STEP_W-1:0] last_value;
  logic [1:0][ LANES-1:0][       1:0] turn_hold;
  logic [1:0][ LANES-1:0]             after_hold;

  for (genvar pol = 0; pol < 2; pol++) begin : g_scan_pol
    for (genvar group = 0; group < NGROUP; group++) begin : g_group
      trg_slip_scan #(
          .GROUP(GROUP)
      ) u_scan (
          .turn      (scan_turn[pol][group*GROUP+:GROUP]),
          .peak      (scan_peak[pol][group*GROUP+:GROUP]),
          .tail      (scan_tail[pol][group*GROUP+:GROUP]),
          .pilot     (scan_pilot[group*GROUP+:GROUP]),
          .turn_carry(scan_turn_carry[pol][group]),
          .peak_carry(scan_peak_carry[pol][group]),
          .tail_carry(scan_tail_carry[pol][group]),
          .turn_sum  (turn_sum[pol][group*GROUP+:GROUP]),
          .after     (after[pol][group*GROUP+:GROUP]),
          .last_value(last_value[pol][group])
      );
    end
  end

  trg_delay #(
      .W    (2 * LANES * 3),
      .DEPTH(LOOK)
  ) u_lane_hold (
      .clk (clk),
      .din ({after, turn_sum}),
      .dout({after_hold, turn_hold})
  );

  // The segment open at the start of the word has its largest step in the words before when
  // none of its steps here is larger. The largest step of the segment open at its end so far
  // is carried to the next word.
  logic [1:0][STEP_W-1:0] peak_context;
  logic [1:0][STEP_W-1:0] open_peak;
  logic [1:0]             early;
  logic [1:0][STEP_W-1:0] trail;
  logic [1:0]             early_hold;
  logic [1:0][STEP_W-1:0] trail_hold;

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      open_peak[pol] = view_pipe[1].restart ? '0 : peak_context[pol];
      early[pol] = view_pipe[1].lead[pol] <= open_peak[pol];
      if (view_pipe[1].npilot != '0)
        trail[pol] = scan_pilot[LANES-1] ? '0 : last_value[pol][NGROUP-1];
      else if (early[pol]) trail[pol] = open_peak[pol];
      else trail[pol] = last_value[pol][NGROUP-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) peak_context <= '0;
    else if (valid_scan) peak_context <= trail;
  end

  trg_delay #(
      .W    (2 + 2 * STEP_W),
      .DEPTH(LOOK)
  ) u_open_hold (
      .clk (clk),
      .din ({early, trail}),
      .dout({early_hold, trail_hold})
  );

  // stage 1 + LOOK: decisions with the views of the look-ahead words, the newest from stage 1
  view_t  [  LOOK:0]                                    window;
  logic                                                 valid_decide;
  logic   [LOOK-1:0]                                    window_cut;
  logic   [  LOOK:0][NPILOT_W-1:0]                      window_npilot;
  logic   [     1:0][      LOOK:0][NSLOT-1:0][PH_W-1:0] window_phase;
  logic   [     1:0][      LOOK:0][NSLOT-1:0]           window_pass;
  logic   [     1:0][     NSLOT:0][REF_W-1:0]           first;
  logic   [     1:0][     NSLOT:0][REF_W-1:0]           second;
  logic   [     1:0][     NSLOT:0]                      none;
  logic   [     1:0][   NSLOT-1:0][      1:0]           offset;
  logic   [     1:0][   NSLOT-1:0]                      slip;
  place_t                                               place;
  logic   [     1:0][   LANES-1:0][IDX_W-1:0]           idx_decide;

  for (genvar ahead = 0; ahead <= LOOK; ahead++) begin : g_window
    if (ahead < LOOK) begin : g_held
      assign window[ahead] = view_pipe[LOOK-ahead];
      assign window_cut[ahead] = window[ahead].cut;
    end else begin : g_newest
      assign window[ahead] = view_in;
    end
    assign window_npilot[ahead]   = window[ahead].npilot;
    assign window_phase[0][ahead] = window[ahead].phase[0];
    assign window_phase[1][ahead] = window[ahead].phase[1];
    assign window_pass[0][ahead]  = window[ahead].pass[0];
    assign window_pass[1][ahead]  = window[ahead].pass[1];
  end

  trg_valid_delay #(
      .DEPTH(LOOK + 1)
  ) u_valid_decide (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (valid_decide)
  );

  trg_delay #(
      .W    ($bits(place_t)),
      .DEPTH(LOOK - 1)
  ) u_place (
      .clk (clk),
      .din (place_scan),
      .dout(place)
  );

  trg_delay #(
      .W    (2 * LANES * IDX_W),
      .DEPTH(LOOK)
  ) u_idx_hold (
      .clk (clk),
      .din (idx_step),
      .dout(idx_decide)
  );

  for (genvar pol = 0; pol < 2; pol++) begin : g_decide_pol
    trg_slip_decide #(
        .LANES(LANES)
    ) u_decide (
        .clk       (clk),
        .rst_n     (rst_n),
        .valid     (valid_decide),
        .restart   (window[0].restart),
        .blind     (window[0].blind),
        .cut       (window_cut),
        .npilot    (window_npilot),
        .phase     (window_phase[pol]),
        .pass      (window_pass[pol]),
        .pilot_turn(window[0].turn[pol]),
        .pilot_idx (window[0].idx[pol]),
        .first     (first[pol]),
        .second    (second[pol]),
        .none      (none[pol]),
        .offset    (offset[pol]),
        .slip      (slip[pol])
    );
  end

  // references of the segments in each group, and the parts of each group for the count stage
  logic  [       1:0][NGROUP-1:0][REF_W-1:0] first_here;
  logic  [       1:0][NGROUP-1:0][REF_W-1:0] second_here;
  logic  [       1:0][NGROUP-1:0][REF_W-1:0] first_next;
  logic  [       1:0][NGROUP-1:0][REF_W-1:0] second_next;
  logic  [NGROUP-1:0]                        opening_in;
  logic  [       1:0][NGROUP-1:0]            none_here;
  logic  [       1:0][NGROUP-1:0]            none_next;
  part_t [       1:0][NGROUP-1:0]            here_in;
  part_t [       1:0][NGROUP-1:0]            past_in;

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int group = 0; group < NGROUP; group++) begin
        first_here[pol][group] = '0;
        second_here[pol][group] = '0;
        first_next[pol][group] = '0;
        second_next[pol][group] = '0;
        none_here[pol][group] = 1'b0;
        none_next[pol][group] = 1'b0;
        here_in[pol][group] = '0;
        past_in[pol][group] = '0;
        for (int entry = 0; entry <= NSLOT; entry++) begin
          if (place.rank[group] == NPILOT_W'(entry)) begin
            first_here[pol][group] |= first[pol][entry];
            second_here[pol][group] |= second[pol][entry];
            none_here[pol][group] |= none[pol][entry];
            here_in[pol][group].open = NPILOT_W'(entry) == window[0].npilot;
          end
          if (place.rank[group] + NPILOT_W'(1) == NPILOT_W'(entry)) begin
            first_next[pol][group] |= first[pol][entry];
            second_next[pol][group] |= second[pol][entry];
            none_next[pol][group] |= none[pol][entry];
            past_in[pol][group].open = place.has[group] && NPILOT_W'(entry) == window[0].npilot;
          end
        end
      end
    end
  end

  always_comb begin
    for (int group = 0; group < NGROUP; group++) opening_in[group] = place.rank[group] == '0;
  end

  // stage 2 + LOOK: quadrants and corrected symbols
  part_t [         1:0][  NGROUP-1:0]                 here;
  part_t [         1:0][  NGROUP-1:0]                 past;
  logic                                               blind_count;
  logic                                               joint_count;
  logic  [         1:0][   LANES-1:0][5:0]            residual;
  logic  [         1:0][   LANES-1:0]                 aimed;
  logic                                               restart_count;
  logic                                               cut_count;
  logic                                               lead_count;
  logic  [  NGROUP-1:0]                               opening;
  logic  [         1:0]                               rise;
  logic  [         1:0][   NSLOT-1:0]                 slip_count_in;
  logic  [         1:0][         1:0]                 first_offset;
  logic  [         1:0][   NSLOT-1:0][1:0]            offset_count;
  logic  [  NGROUP-1:0][NPILOT_W-1:0]                 rank_count;
  logic  [NPILOT_W-1:0]                               npilot_count;
  part_t [         1:0][  NGROUP-1:0]                 here_part;
  part_t [         1:0][  NGROUP-1:0]                 past_part;
  logic  [         1:0][  NGROUP-1:0][3:0][BIN_W-1:0] bins_here;
  logic  [         1:0][  NGROUP-1:0][3:0][BIN_W-1:0] bins_past;

  always_ff @(posedge clk) begin
    here          <= here_in;
    past          <= past_in;
    blind_count   <= window[0].blind;
    joint_count   <= window[0].joint;
    restart_count <= window[0].restart;
    cut_count     <= window[0].cut;
    lead_count    <= window[0].npilot == '0;
    opening       <= opening_in;
    slip_count_in <= slip;
    offset_count  <= offset;
    rank_count    <= place.rank;
    npilot_count  <= window[0].npilot;
    for (int pol = 0; pol < 2; pol++) first_offset[pol] <= offset[pol][0];
  end

  // The offset and slip of the pilot of each group part are picked after the register, because
  // the decisions and the pick do not fit one clock at LANES = 256.
  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int group = 0; group < NGROUP; group++) begin
        here_part[pol][group] = '{offset: 2'd0, counted: 1'b0, open: here[pol][group].open};
        past_part[pol][group] = '{offset: 2'd0, counted: 1'b0, open: past[pol][group].open};
        for (int entry = 0; entry < NSLOT; entry++) begin
          if (NPILOT_W'(entry) < npilot_count) begin
            if (rank_count[group] == NPILOT_W'(entry)) begin
              here_part[pol][group].offset  = offset_count[pol][entry];
              here_part[pol][group].counted = slip_count_in[pol][entry];
            end
            if (rank_count[group] + NPILOT_W'(1) == NPILOT_W'(entry)) begin
              past_part[pol][group].offset  = offset_count[pol][entry];
              past_part[pol][group].counted = slip_count_in[pol][entry];
            end
          end
        end
      end
    end
  end

  // the segment open at the end of the word has its largest step in a later word when a later
  // part up to the next pilot holds a larger one
  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      logic open;
      open = 1'b1;
      rise[pol] = 1'b0;
      for (int ahead = 1; ahead <= LOOK; ahead++) begin
        if (open) begin
          rise[pol] = rise[pol] | (view_pipe[LOOK+1-ahead].lead[pol] > trail_hold[pol]);
          if (view_pipe[LOOK+1-ahead].npilot != '0) open = 1'b0;
        end
      end
    end
  end

  for (genvar pol = 0; pol < 2; pol++) begin : g_quad_pol
    for (genvar group = 0; group < NGROUP; group++) begin : g_group
      trg_slip_quad #(
          .GROUP(GROUP),
          .POS_W(POS_W)
      ) u_quad (
          .clk           (clk),
          .has_pilot     (place.has[group]),
          .pilot_pos     (place.pos[group]),
          .idx           (idx_decide[pol][group*GROUP+:GROUP]),
          .first_here    (first_here[pol][group]),
          .second_here   (second_here[pol][group]),
          .first_next    (first_next[pol][group]),
          .second_next   (second_next[pol][group]),
          .none_here     (none_here[pol][group]),
          .none_next     (none_next[pol][group]),
          .blind         (blind_count),
          .joint         (joint_count),
          .opening       (opening[group]),
          .open_here     (here[pol][group].open),
          .open_past     (past[pol][group].open),
          .early         (early_hold[pol]),
          .rise          (rise[pol]),
          .after         (after_hold[pol][group*GROUP+:GROUP]),
          .turn_sum      (turn_hold[pol][group*GROUP+:GROUP]),
          .residual_other(residual[1-pol][group*GROUP+:GROUP]),
          .aimed_other   (aimed[1-pol][group*GROUP+:GROUP]),
          .residual      (residual[pol][group*GROUP+:GROUP]),
          .aimed         (aimed[pol][group*GROUP+:GROUP]),
          .quad          (quad.quad[pol][group*GROUP+:GROUP]),
          .idx_out       (quad.idx[pol][group*GROUP+:GROUP]),
          .bins_here     (bins_here[pol][group]),
          .bins_past     (bins_past[pol][group])
      );
    end
  end

  // bins, and the count-stage inputs one clock later to meet them
  localparam int NTERM = 2 * NGROUP;
  localparam int NPART = (NTERM >= 8) ? NTERM / 8 : 1;
  localparam int PART_TERMS = NTERM / NPART;

  part_t [1:0][NGROUP-1:0] here_bin;
  part_t [1:0][NGROUP-1:0] past_bin;
  logic  [1:0][ NSLOT-1:0] slip_bin;
  logic  [1:0][       1:0] first_offset_bin;
  logic                    restart_bin;
  logic                    cut_bin;
  logic                    lead_bin;

  always_ff @(posedge clk) begin
    here_bin         <= here_part;
    past_bin         <= past_part;
    slip_bin         <= slip_count_in;
    first_offset_bin <= first_offset;
    restart_bin      <= restart_count;
    cut_bin          <= cut_count;
    lead_bin         <= lead_count;
  end

  // counted and open symbols of each group part, summed by a tree into partial sums
  logic [1:0][NPART-1:0][CORR_W-1:0] corr_part_next;
  logic [1:0][NPART-1:0][3:0][COUNT_W-1:0] open_part_next;

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      logic [NTERM-1:0][CORR_W-1:0] corr_node;
      logic [NTERM-1:0][3:0][COUNT_W-1:0] open_node;
      for (int group = 0; group < NGROUP; group++) begin
        corr_node[2*group] = here_bin[pol][group].counted ?
            CORR_W'(bins_here[pol][group][here_bin[pol][group].offset]) : '0;
        corr_node[2*group+1] = past_bin[pol][group].counted ?
            CORR_W'(bins_past[pol][group][past_bin[pol][group].offset]) : '0;
        for (int value = 0; value < 4; value++) begin
          open_node[2*group][value] = here_bin[pol][group].open ?
              COUNT_W'(bins_here[pol][group][value]) : '0;
          open_node[2*group+1][value] = past_bin[pol][group].open ?
              COUNT_W'(bins_past[pol][group][value]) : '0;
        end
      end
      for (int span = 1; span < PART_TERMS; span *= 2) begin
        for (int term = 0; term + span < NTERM; term += 2 * span) begin
          corr_node[term] = corr_node[term] + corr_node[term+span];
          for (int value = 0; value < 4; value++) begin
            open_node[term][value] = open_node[term][value] + open_node[term+span][value];
          end
        end
      end
      for (int part = 0; part < NPART; part++) begin
        corr_part_next[pol][part] = corr_node[part*PART_TERMS];
        open_part_next[pol][part] = open_node[part*PART_TERMS];
      end
    end
  end

  logic [1:0][NPART-1:0][CORR_W-1:0]              corr_part;
  logic [1:0][NPART-1:0][       3:0][COUNT_W-1:0] open_part;
  logic [1:0][NSLOT-1:0]                          slip_sum;
  logic [1:0][      1:0]                          first_offset_sum;
  logic                                           restart_sum;
  logic                                           cut_sum;
  logic                                           lead_sum;
  logic                                           valid_sum;

  always_ff @(posedge clk) begin
    corr_part        <= corr_part_next;
    open_part        <= open_part_next;
    slip_sum         <= slip_bin;
    first_offset_sum <= first_offset_bin;
    restart_sum      <= restart_bin;
    cut_sum          <= cut_bin;
    lead_sum         <= lead_bin;
  end

  trg_valid_delay #(
      .DEPTH(LOOK + 4)
  ) u_valid_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (valid_sum)
  );

  // Symbols of a segment open at the end of a word are kept per offset until its pilot decides,
  // and forgotten at a cut because later pilots are not seen from them.
  logic [1:0][         3:0][COUNT_W-1:0] open_context;
  logic [1:0][         3:0][COUNT_W-1:0] open_seen;
  logic [1:0][         3:0][COUNT_W-1:0] open_word;
  logic [1:0][         3:0][COUNT_W-1:0] open_end;
  logic [1:0][  CORR_W-1:0]              corr_word;
  logic [1:0][  CORR_W-1:0]              corr_next;
  logic [1:0][NCOUNT_W-1:0]              slip_count_next;
  logic [1:0]                            slip_next;

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      logic [NPART-1:0][CORR_W-1:0] corr_node;
      logic [NPART-1:0][3:0][COUNT_W-1:0] open_node;
      corr_node = corr_part[pol];
      open_node = open_part[pol];
      for (int span = 1; span < NPART; span *= 2) begin
        for (int part = 0; part + span < NPART; part += 2 * span) begin
          corr_node[part] = corr_node[part] + corr_node[part+span];
          for (int value = 0; value < 4; value++) begin
            open_node[part][value] = open_node[part][value] + open_node[part+span][value];
          end
        end
      end
      corr_word[pol] = corr_node[0];
      open_word[pol] = open_node[0];
      open_seen[pol] = restart_sum ? '0 : open_context[pol];
      corr_next[pol] = corr_word[pol] +
          (slip_sum[pol][0] ? CORR_W'(open_seen[pol][first_offset_sum[pol]]) : '0);
      for (int value = 0; value < 4; value++) begin
        open_end[pol][value] = open_word[pol][value] + (lead_sum ? open_seen[pol][value] : '0);
      end
      if (cut_sum) open_end[pol] = '0;
      slip_count_next[pol] = '0;
      for (int slot = 0; slot < NSLOT; slot++) begin
        slip_count_next[pol] += NCOUNT_W'(slip_sum[pol][slot]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) open_context <= '0;
    else if (valid_sum) open_context <= open_end;
  end

  // slip flags and counts
  logic [1:0]               slip_flag;
  logic [1:0][NCOUNT_W-1:0] slip_count;
  logic [1:0][  CORR_W-1:0] corr_count;

  always_comb begin
    for (int pol = 0; pol < 2; pol++) slip_next[pol] = |slip_count_in[pol];
  end

  always_ff @(posedge clk) begin
    slip_flag  <= slip_next;
    slip_count <= slip_count_next;
    corr_count <= corr_next;
  end

  assign quad.slip = slip_flag;
  assign stat.slip_count = slip_count;
  assign stat.corr_count = corr_count;

  trg_valid_delay #(
      .DEPTH(DEPTH + 2)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (stat.slip_valid)
  );

  trg_delay #(
      .W    (SEQ_W),
      .DEPTH(DEPTH + 2)
  ) u_seq (
      .clk (clk),
      .din (word.seq),
      .dout(stat.slip_seq)
  );
endmodule
