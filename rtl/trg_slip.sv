module trg_slip
  import trg_pkg::*;
  import trg_slip_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic            clk,
    input logic            rst_n,
          trg_word_if.snk  word,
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
  localparam int CORR_W = 10;
  localparam int SUM_W = $clog2(LANES + 128) + 1;

  // word fields needed after the step stage
  typedef struct packed {
    logic                             restart;
    logic                             cut;
    logic                             blind;
    logic [MAG_W-1:0]                 floor;
    logic [LANES-1:0]                 pilot;
    logic [1:0][NSLOT-1:0][1:0]       pval;
    logic [1:0][NSLOT-1:0][MAG_W-1:0] pmag;
    logic [1:0][NSLOT-1:0][1:0]       pquad;
    logic [NGROUP-1:0]                has;
    logic [NGROUP-1:0][POS_W-1:0]     pos;
    logic [NGROUP-1:0][NPILOT_W-1:0]  rank;
    logic [NSLOT-1:0][NGROUP-1:0]     pick;
    logic [NPILOT_W-1:0]              npilot;
  } head_t;

  // what the pilot decisions of other words need from this one
  typedef struct packed {
    logic                       restart;
    logic                       cut;
    logic                       blind;
    logic [NPILOT_W-1:0]        npilot;
    logic [1:0][NSLOT-1:0][1:0] cand;
    logic [1:0][NSLOT-1:0]      pass;
    logic [1:0][STEP_W-1:0]     lead;
  } view_t;

  // word fields needed by the scans
  typedef struct packed {
    logic [LANES-1:0]                pilot;
    logic [NGROUP-1:0]               has;
    logic [NGROUP-1:0][POS_W-1:0]    pos;
    logic [NGROUP-1:0][NPILOT_W-1:0] rank;
    logic [NSLOT-1:0][NGROUP-1:0]    pick;
  } scan_t;

  // what the quadrant stage needs from this one
  typedef struct packed {
    logic                            blind;
    logic [1:0]                      early;
    logic [NGROUP-1:0]               has;
    logic [NGROUP-1:0][POS_W-1:0]    pos;
    logic [NGROUP-1:0][NPILOT_W-1:0] rank;
  } hold_t;

  // unused word fields
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{word.sof, word.sym, word.cfg};
  // verilator lint_on UNUSEDSIGNAL

  // stage 0: the word as it arrives
  logic                                           blind_in;
  logic  [NGROUP-1:0]                             has_in;
  logic  [NGROUP-1:0][   POS_W-1:0]               pos_in;
  logic  [ GLEVELS:0][  NGROUP-1:0][NPILOT_W-1:0] count_level;
  logic  [NGROUP-1:0][NPILOT_W-1:0]               rank_in;
  logic  [ NSLOT-1:0][  NGROUP-1:0]               pick_in;
  head_t                                          head_in;
  head_t                                          head;
  logic  [       1:0][   IDX_W-1:0]               idx_context;
  logic  [       1:0][   LANES-1:0][         1:0] turn;
  peak_t [       1:0][   LANES-1:0]               peak;
  tail_t [       1:0][   LANES-1:0]               tail;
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
          floor: word.cfg.floor,
          pilot: word.pilot,
          pval: word.pval,
          pmag: word.pmag,
          pquad: fine.pquad,
          has: has_in,
          pos: pos_in,
          rank: rank_in,
          pick: pick_in,
          npilot: count_level[GLEVELS][NGROUP-1]
      };

  always_ff @(posedge clk) begin
    head <= head_in;
  end

  // fine index steps and the scans within each group
  for (genvar pol = 0; pol < 2; pol++) begin : g_step_pol
    for (genvar group = 0; group < NGROUP; group++) begin : g_group
      trg_slip_step #(
          .GROUP(GROUP)
      ) u_step (
          .clk(clk),
          .first(LANE_W'(group * GROUP)),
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

  // stage 1: carries across the groups and the pilot candidates
  logic  [       1:0][NGROUP-1:0][       1:0] turn_total;
  peak_t [       1:0][NGROUP-1:0]             peak_total;
  tail_t [       1:0][NGROUP-1:0]             tail_total;
  logic  [       1:0][NGROUP-1:0][       1:0] turn_carry;
  logic  [       1:0][NGROUP-1:0][STEP_W-1:0] peak_carry_value;
  logic  [       1:0][NGROUP-1:0][LANE_W-1:0] peak_carry_index;
  logic  [       1:0][NGROUP-1:0][STEP_W-1:0] tail_carry;
  logic  [       1:0][       1:0]             turn_word;
  logic  [       1:0][NGROUP-1:0][       1:0] group_turn;
  peak_t [       1:0][NGROUP-1:0]             group_peak;
  logic  [       1:0][NGROUP-1:0][STEP_W-1:0] group_front;
  logic  [NGROUP-1:0]                         lead_group;

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int group = 0; group < NGROUP; group++) begin
        turn_total[pol][group] = turn[pol][group*GROUP+GROUP-1];
        peak_total[pol][group] = peak[pol][group*GROUP+GROUP-1];
        tail_total[pol][group] = tail[pol][group*GROUP];
      end
    end
  end

  for (genvar pol = 0; pol < 2; pol++) begin : g_carry_pol
    trg_slip_carry #(
        .NGROUP(NGROUP)
    ) u_carry (
        .turn_total      (turn_total[pol]),
        .peak_total      (peak_total[pol]),
        .tail_total      (tail_total[pol]),
        .turn_carry      (turn_carry[pol]),
        .peak_carry_value(peak_carry_value[pol]),
        .peak_carry_index(peak_carry_index[pol]),
        .tail_carry      (tail_carry[pol]),
        .turn_word       (turn_word[pol])
    );
  end

  for (genvar pol = 0; pol < 2; pol++) begin : g_front_pol
    for (genvar group = 0; group < NGROUP; group++) begin : g_group
      trg_slip_front #(
          .GROUP(GROUP)
      ) u_front (
          .turn      (turn[pol][group*GROUP+:GROUP]),
          .peak      (peak[pol][group*GROUP+:GROUP]),
          .pilot     (head.pilot[group*GROUP+:GROUP]),
          .pilot_turn(group_turn[pol][group]),
          .pilot_peak(group_peak[pol][group]),
          .front     (group_front[pol][group])
      );
    end
  end

  // groups up to and including the first pilot
  always_comb begin
    for (int group = 0; group < NGROUP; group++) lead_group[group] = head.rank[group] == '0;
  end

  logic [1:0][ NSLOT-1:0][1:0] cand;
  logic [1:0][ NSLOT-1:0]      pass;
  logic [1:0][       1:0]      base;
  logic [1:0][STEP_W-1:0]      lead;

  for (genvar pol = 0; pol < 2; pol++) begin : g_pilot_pol
    trg_slip_pilot #(
        .LANES(LANES)
    ) u_pilot (
        .clk        (clk),
        .rst_n      (rst_n),
        .valid      (valid_step),
        .restart    (head.restart),
        .floor      (head.floor),
        .pick       (head.pick),
        .pquad      (head.pquad[pol]),
        .pval       (head.pval[pol]),
        .pmag       (head.pmag[pol]),
        .group_turn (group_turn[pol]),
        .turn_carry (turn_carry[pol]),
        .lead_group (lead_group),
        .group_front(group_front[pol]),
        .turn_word  (turn_word[pol]),
        .base       (base[pol]),
        .cand       (cand[pol]),
        .pass       (pass[pol]),
        .lead       (lead[pol])
    );
  end

  // views of the words for the pilot decisions
  view_t          view_in;
  view_t [LOOK:0] view_pipe;

  assign view_in = '{
          restart: head.restart,
          cut: head.cut,
          blind: head.blind,
          npilot: head.npilot,
          cand: cand,
          pass: pass,
          lead: lead
      };

  // the decisions read registered views only, so the newest look-ahead word
  // has no combinational path from the carries into them
  always_ff @(posedge clk) begin
    view_pipe[0] <= view_in;
    for (int stage = 1; stage <= LOOK; stage++) view_pipe[stage] <= view_pipe[stage-1];
  end

  // carries and lane steps for the scans
  // the carries are registered before the scans use them, because a path across
  // the word and then across a group does not fit one clock at LANES = 256
  scan_t                               scan_word;
  logic  [1:0][NGROUP-1:0][       1:0] scan_turn_carry;
  logic  [1:0][NGROUP-1:0][STEP_W-1:0] scan_peak_value;
  logic  [1:0][NGROUP-1:0][LANE_W-1:0] scan_peak_index;
  logic  [1:0][NGROUP-1:0][STEP_W-1:0] scan_tail_carry;
  peak_t [1:0][NGROUP-1:0]             scan_pilot_peak;
  logic  [1:0][NGROUP-1:0][LANE_W-1:0] scan_last_index;
  logic  [1:0][ LANES-1:0][       1:0] scan_turn;
  logic  [1:0][ LANES-1:0]             scan_head;
  logic  [1:0][ LANES-1:0][STEP_W-1:0] scan_value;
  tail_t [1:0][ LANES-1:0]             scan_tail;
  logic                                valid_scan;

  always_ff @(posedge clk) begin
    scan_word <= '{
        pilot: head.pilot,
        has: head.has,
        pos: head.pos,
        rank: head.rank,
        pick: head.pick
    };
    for (int pol = 0; pol < 2; pol++) begin
      for (int group = 0; group < NGROUP; group++) begin
        scan_turn_carry[pol][group] <= base[pol] + turn_carry[pol][group];
        scan_last_index[pol][group] <= peak[pol][group*GROUP+GROUP-1].index;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        scan_head[pol][lane]  <= peak[pol][lane].head;
        scan_value[pol][lane] <= peak[pol][lane].value;
      end
    end
    scan_peak_value <= peak_carry_value;
    scan_peak_index <= peak_carry_index;
    scan_tail_carry <= tail_carry;
    scan_pilot_peak <= group_peak;
    scan_turn       <= turn;
    scan_tail       <= tail;
  end

  trg_valid_delay #(
      .DEPTH(2)
  ) u_valid_scan (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (valid_scan)
  );

  // stage 2: scans with the carries and the open segment
  logic [1:0][ LANES-1:0][       1:0] turn_sum;
  logic [1:0][ LANES-1:0]             after;
  logic [1:0][NGROUP-1:0][LANE_W-1:0] group_lane;
  logic [1:0][NGROUP-1:0][LANE_W-1:0] group_index;
  logic [1:0][NGROUP-1:0]             group_steep;
  logic [1:0][NGROUP-1:0][STEP_W-1:0] group_last_value;
  logic [1:0][NGROUP-1:0][LANE_W-1:0] group_last_index;

  for (genvar pol = 0; pol < 2; pol++) begin : g_scan_pol
    for (genvar group = 0; group < NGROUP; group++) begin : g_group
      trg_slip_scan #(
          .GROUP(GROUP)
      ) u_scan (
          .first           (LANE_W'(group * GROUP)),
          .turn            (scan_turn[pol][group*GROUP+:GROUP]),
          .peak_head       (scan_head[pol][group*GROUP+:GROUP]),
          .peak_value      (scan_value[pol][group*GROUP+:GROUP]),
          .last_peak_index (scan_last_index[pol][group]),
          .tail            (scan_tail[pol][group*GROUP+:GROUP]),
          .pilot           (scan_word.pilot[group*GROUP+:GROUP]),
          .pilot_peak      (scan_pilot_peak[pol][group]),
          .turn_carry      (scan_turn_carry[pol][group]),
          .peak_carry_value(scan_peak_value[pol][group]),
          .peak_carry_index(scan_peak_index[pol][group]),
          .tail_carry      (scan_tail_carry[pol][group]),
          .turn_sum        (turn_sum[pol][group*GROUP+:GROUP]),
          .after           (after[pol][group*GROUP+:GROUP]),
          .pilot_lane      (group_lane[pol][group]),
          .pilot_index     (group_index[pol][group]),
          .pilot_steep     (group_steep[pol][group]),
          .last_value      (group_last_value[pol][group]),
          .last_index      (group_last_index[pol][group])
      );
    end
  end

  logic [1:0][  NSLOT-1:0][LANE_W-1:0] slot_lane;
  logic [1:0][  NSLOT-1:0][LANE_W-1:0] slot_index;
  logic [1:0][  NSLOT-1:0]             slot_steep;
  logic [1:0][COUNT_W-1:0]             open_count;
  logic [1:0]                          early;
  logic [1:0][ STEP_W-1:0]             trail;

  for (genvar pol = 0; pol < 2; pol++) begin : g_open_pol
    trg_slip_open #(
        .LANES(LANES)
    ) u_open (
        .clk        (clk),
        .rst_n      (rst_n),
        .valid      (valid_scan),
        .restart    (view_pipe[0].restart),
        .cut        (view_pipe[0].cut),
        .last_pilot (scan_word.pilot[LANES-1]),
        .npilot     (view_pipe[0].npilot),
        .lead       (view_pipe[0].lead[pol]),
        .pick       (scan_word.pick),
        .group_lane (group_lane[pol]),
        .group_index(group_index[pol]),
        .group_steep(group_steep[pol]),
        .last_value (group_last_value[pol][NGROUP-1]),
        .last_index (group_last_index[pol][NGROUP-1]),
        .slot_lane  (slot_lane[pol]),
        .slot_index (slot_index[pol]),
        .slot_steep (slot_steep[pol]),
        .open_count (open_count[pol]),
        .early      (early[pol]),
        .trail      (trail[pol])
    );
  end

  // symbols corrected per slot
  logic [1:0][NSLOT-1:0][COUNT_W-1:0] count_next;
  logic [1:0][NSLOT-1:0][COUNT_W-1:0] count;

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int slot = 0; slot < NSLOT; slot++) begin
        count_next[pol][slot] = COUNT_W'(SUM_W'(slot_lane[pol][slot]) + SUM_W'(1) -
                                         SUM_W'(slot_index[pol][slot]));
      end

      // the first segment reaches back into the words before when its largest step lies there
      if (early[pol]) begin
        count_next[pol][0] = COUNT_W'(SUM_W'(slot_lane[pol][0]) + SUM_W'(1) + SUM_W'(open_count[pol]));
      end
    end
  end

  // symbols of each segment that see its pilot, the same for both polarizations
  logic [  NSLOT-1:0][COUNT_W-1:0] span_next;
  logic [  NSLOT-1:0][COUNT_W-1:0] span;
  logic [COUNT_W-1:0]              span_context;
  logic [COUNT_W-1:0]              span_open;
  logic [COUNT_W-1:0]              span_end;

  assign span_open = view_pipe[0].restart ? '0 : span_context;

  always_comb begin
    for (int slot = 0; slot < NSLOT; slot++) begin
      if (slot == 0) begin
        span_next[slot] = COUNT_W'(SUM_W'(slot_lane[0][0]) + SUM_W'(1) + SUM_W'(span_open));
      end else begin
        span_next[slot] = COUNT_W'(slot_lane[0][slot] - slot_lane[0][slot-1]);
      end
    end
    span_end = COUNT_W'(SUM_W'(span_open) + SUM_W'(LANES));
    for (int slot = 0; slot < NSLOT; slot++) begin
      if (view_pipe[0].npilot == NPILOT_W'(slot + 1)) begin
        span_end = COUNT_W'(SUM_W'(LANES - 1) - SUM_W'(slot_lane[0][slot]));
      end
    end
    if (view_pipe[0].cut) span_end = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) span_context <= '0;
    else if (valid_scan) span_context <= span_end;
  end

  trg_delay #(
      .W    (2 * NSLOT * COUNT_W),
      .DEPTH(LOOK)
  ) u_count_hold (
      .clk (clk),
      .din (count_next),
      .dout(count)
  );

  trg_delay #(
      .W    (NSLOT * COUNT_W),
      .DEPTH(LOOK)
  ) u_span_hold (
      .clk (clk),
      .din (span_next),
      .dout(span)
  );

  // per-lane results and the open segment wait for the look-ahead words
  hold_t                        hold_in;
  hold_t                        hold;
  logic  [1:0][ LANES-1:0][2:0] lane_in;
  logic  [1:0][ LANES-1:0][2:0] lane_hold;
  logic  [1:0][STEP_W-1:0]      trail_hold;
  logic  [1:0][ NSLOT-1:0]      steep_hold;

  assign hold_in = '{
          blind: view_pipe[0].blind,
          early: early,
          has: scan_word.has,
          pos: scan_word.pos,
          rank: scan_word.rank
      };

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_in[pol][lane] = {after[pol][lane], turn_sum[pol][lane]};
      end
    end
  end

  trg_delay #(
      .W    ($bits(hold_t)),
      .DEPTH(LOOK)
  ) u_hold (
      .clk (clk),
      .din (hold_in),
      .dout(hold)
  );

  trg_delay #(
      .W    (2 * LANES * 3),
      .DEPTH(LOOK)
  ) u_lane_hold (
      .clk (clk),
      .din (lane_in),
      .dout(lane_hold)
  );

  trg_delay #(
      .W    (2 * STEP_W),
      .DEPTH(LOOK)
  ) u_trail_hold (
      .clk (clk),
      .din (trail),
      .dout(trail_hold)
  );

  trg_delay #(
      .W    (2 * NSLOT),
      .DEPTH(LOOK)
  ) u_steep_hold (
      .clk (clk),
      .din (slot_steep),
      .dout(steep_hold)
  );

  // pilot decisions over the word and the look-ahead words
  view_t [  LOOK:0]                                window;
  logic                                            valid_decide;
  logic  [LOOK-1:0]                                window_cut;
  logic  [  LOOK:0][NPILOT_W-1:0]                  window_npilot;
  logic  [     1:0][      LOOK:0][ NSLOT-1:0][1:0] window_cand;
  logic  [     1:0][      LOOK:0][ NSLOT-1:0]      window_pass;
  logic  [     1:0][      LOOK:1][STEP_W-1:0]      window_lead;
  logic  [     1:0][     NSLOT:0][       1:0]      offset_before;
  logic  [     1:0][     NSLOT:0][       1:0]      offset_after;
  logic  [     1:0][   NSLOT-1:0]                  accept;
  logic  [     1:0][   NSLOT-1:0]                  whole;
  logic  [     1:0][   NSLOT-1:0]                  point;

  for (genvar ahead = 0; ahead <= LOOK; ahead++) begin : g_window
    assign window[ahead] = view_pipe[LOOK-ahead];
    if (ahead < LOOK) begin : g_held
      assign window_cut[ahead] = window[ahead].cut;
    end
    if (ahead > 0) begin : g_ahead
      assign window_lead[0][ahead] = window[ahead].lead[0];
      assign window_lead[1][ahead] = window[ahead].lead[1];
    end
    assign window_npilot[ahead]  = window[ahead].npilot;
    assign window_cand[0][ahead] = window[ahead].cand[0];
    assign window_cand[1][ahead] = window[ahead].cand[1];
    assign window_pass[0][ahead] = window[ahead].pass[0];
    assign window_pass[1][ahead] = window[ahead].pass[1];
  end

  trg_valid_delay #(
      .DEPTH(LOOK + 2)
  ) u_valid_decide (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (valid_decide)
  );

  for (genvar pol = 0; pol < 2; pol++) begin : g_decide_pol
    trg_slip_decide #(
        .LANES(LANES)
    ) u_decide (
        .clk          (clk),
        .rst_n        (rst_n),
        .valid        (valid_decide),
        .restart      (window[0].restart),
        .blind        (window[0].blind),
        .cut          (window_cut),
        .npilot       (window_npilot),
        .cand         (window_cand[pol]),
        .pass         (window_pass[pol]),
        .lead         (window_lead[pol]),
        .trail        (trail_hold[pol]),
        .steep        (steep_hold[pol]),
        .offset_before(offset_before[pol]),
        .offset_after (offset_after[pol]),
        .accept       (accept[pol]),
        .whole        (whole[pol]),
        .point        (point[pol])
    );
  end

  // quadrants
  logic [1:0][NGROUP-1:0][1:0] before_here;
  logic [1:0][NGROUP-1:0][1:0] after_here;
  logic [1:0][NGROUP-1:0][1:0] before_next;
  logic [1:0][NGROUP-1:0][1:0] after_next;
  logic [1:0][NGROUP-1:0]      point_here;
  logic [1:0][NGROUP-1:0]      point_next;
  logic [1:0][ LANES-1:0][1:0] lane_turn;
  logic [1:0][ LANES-1:0]      lane_after;

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_turn[pol][lane]  = lane_hold[pol][lane][1:0];
        lane_after[pol][lane] = lane_hold[pol][lane][2];
      end
      for (int group = 0; group < NGROUP; group++) begin
        before_here[pol][group] = '0;
        after_here[pol][group]  = '0;
        before_next[pol][group] = '0;
        after_next[pol][group]  = '0;
        point_here[pol][group]  = 1'b0;
        point_next[pol][group]  = 1'b0;
        for (int entry = 0; entry <= NSLOT; entry++) begin
          if (hold.rank[group] == NPILOT_W'(entry)) begin
            before_here[pol][group] |= offset_before[pol][entry];
            after_here[pol][group] |= offset_after[pol][entry];
            if (entry < NSLOT) point_here[pol][group] |= point[pol][entry%NSLOT];
          end
          if (hold.rank[group] + NPILOT_W'(1) == NPILOT_W'(entry)) begin
            before_next[pol][group] |= offset_before[pol][entry];
            after_next[pol][group] |= offset_after[pol][entry];
            if (entry < NSLOT) point_next[pol][group] |= point[pol][entry%NSLOT];
          end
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
          .clk        (clk),
          .blind      (hold.blind),
          .early      (hold.early[pol]),
          .first      (hold.rank[group] == '0),
          .has_pilot  (hold.has[group]),
          .pilot_pos  (hold.pos[group]),
          .turn_sum   (lane_turn[pol][group*GROUP+:GROUP]),
          .after      (lane_after[pol][group*GROUP+:GROUP]),
          .before_here(before_here[pol][group]),
          .after_here (after_here[pol][group]),
          .before_next(before_next[pol][group]),
          .after_next (after_next[pol][group]),
          .point_here (point_here[pol][group]),
          .point_next (point_next[pol][group]),
          .quad       (quad.quad[pol][group*GROUP+:GROUP])
      );
    end
  end

  // slip flags and counts
  localparam int SLOT_LEVELS = $clog2(NSLOT);

  logic [1:0]                                       slip_next;
  logic [1:0][ NCOUNT_W-1:0]                        slip_count_next;
  logic [1:0][SLOT_LEVELS:0][NSLOT-1:0][CORR_W-1:0] corr_level;
  logic [1:0][   CORR_W-1:0]                        corr_count_next;
  logic [1:0]                                       slip_flag;
  logic [1:0][ NCOUNT_W-1:0]                        slip_count;
  logic [1:0][   CORR_W-1:0]                        corr_count;

  // the corrected symbols are summed as a tree because the accept flags come late
  always_comb begin
    corr_level = '0;
    for (int pol = 0; pol < 2; pol++) begin
      slip_next[pol] = |accept[pol];
      slip_count_next[pol] = '0;
      for (int slot = 0; slot < NSLOT; slot++) begin
        slip_count_next[pol] += NCOUNT_W'(accept[pol][slot]);
        if (accept[pol][slot]) begin
          if (whole[pol][slot]) corr_level[pol][0][slot] = CORR_W'(span[slot]);
          else if (point[pol][slot]) corr_level[pol][0][slot] = CORR_W'(1);
          else corr_level[pol][0][slot] = CORR_W'(count[pol][slot]);
        end
      end
      for (int level = 0; level < SLOT_LEVELS; level++) begin
        for (int slot = 0; slot < (NSLOT >> (level + 1)); slot++) begin
          corr_level[pol][level+1][slot] = corr_level[pol][level][2*slot] +
              corr_level[pol][level][2*slot+1];
        end
      end
      corr_count_next[pol] = corr_level[pol][SLOT_LEVELS][0];
    end
  end

  always_ff @(posedge clk) begin
    slip_flag  <= slip_next;
    slip_count <= slip_count_next;
    corr_count <= corr_count_next;
  end

  assign quad.slip = slip_flag;
  assign stat.slip_count = slip_count;
  assign stat.corr_count = corr_count;

  trg_valid_delay #(
      .DEPTH(DEPTH)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (word.valid),
      .dout (stat.slip_valid)
  );

  trg_delay #(
      .W    (SEQ_W),
      .DEPTH(DEPTH)
  ) u_seq (
      .clk (clk),
      .din (word.seq),
      .dout(stat.slip_seq)
  );
endmodule
