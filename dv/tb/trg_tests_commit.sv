package trg_tests_commit_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_modes_pkg::*;

  import "DPI-C" function void trg_model_drop_commit(chandle model);

  // where the COMMIT write completes against the superframe start that takes it
  typedef enum int {
    REQUEST_EARLY,
    REQUEST_LAST,
    REQUEST_ON_SOF
  } request_e;

  typedef struct {
    int        est;
    bit [31:0] bps;
    int        hold;
    request_e  request;
  } step_t;

  // a copy of the model that misses one commit, run beside the block
  typedef struct {
    chandle model;
    longint commit_word;
    bit     first_edge;
    bit     request_due;
    longint differing;
  } late_t;

  class trg_commit_test extends trg_mode_test;
    localparam int STARTUP_EDGES = 4;
    localparam int REDRAWS = 1000;

    step_t  plan[$];
    int     draws;
    string  steps_text[$];
    longint planned_commits[$];
    longint model_commits[$];
    longint expected_commits[$];
    late_t  late[$];
    longint late_differing[longint];

    // edges as the block samples them
    longint    edge_count;
    longint    accepted;
    longint    out_count;
    bit        request;
    bit        request_clears;
    bit        presetn_before = 1'b1;
    longint    startup_edge = -100;
    bit        watching;
    bit        unbroken;

    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    static function bit handles(string name);
      return name == "bps_commit_stream";
    endfunction

    static function bit is_bps(int est);
      return est != EST_PILOT;
    endfunction

    static function bit [31:0] bps_code(bit sixteen_phases, bit sliding_window, int window_code, bit joint_sums);
      return 32'(sixteen_phases) | 32'(sliding_window) << 1 | 32'(window_code) << 2 | 32'(joint_sums) << 4;
    endfunction

    static function string step_text(int est, bit [31:0] bps);
      string est_names[4] = '{"pilot", "pilot and BPS", "blind", "blind (code 3)"};
      string averaging = bps[1] ? "sliding" : "block";
      string reserved = bps[3:2] == 3 ? " (code 3)" : "";
      string pairing = bps[4] ? "joint" : "per pol";
      return $sformatf("%s, %0d phases, %s %0d%s, %s", est_names[est], bps[0] ? 16 : 8, averaging,
                       16 << (bps[3:2] == 3 ? 2 : bps[3:2]), reserved, pairing);
    endfunction

    // commit rule of the interface

    // The request as it stands after this edge's writes decides, outside the
    // start-up after either reset, and a commit clears the request at the
    // next edge.
    function void expect_commit(bit apb_write, bit [11:0] address);
      bit sof = vif.rst_n === 1'b1 && vif.in_valid === 1'b1 && vif.in_sof === 1'b1;

      if (request_clears) request = 1'b0;
      request_clears = 1'b0;
      if (apb_write && address == REG_CTRL && vif.pstrb[0] && vif.pwdata[0]) request = 1'b1;
      if (!presetn_before) begin
        request = 1'b0;
        startup_edge = edge_count;
      end
      presetn_before = vif.presetn === 1'b1;
      if (vif.rst_n !== 1'b1) startup_edge = edge_count;

      if (sof && request && edge_count >= startup_edge + STARTUP_EDGES) begin
        expected_commits.push_back(accepted);
        request_clears = 1'b1;
      end
    endfunction

    // late copies

    // A copy of the model is taken ahead of every superframe start, without
    // its request, and kept where the model commits at that edge.
    task watch_commits();
      late_t       entry;
      int unsigned commits_before;
      forever begin
        settle();
        if (vif.rst_n === 1'b1 && vif.in_valid === 1'b1 && vif.in_sof === 1'b1) begin
          commits_before = trg_model_commits(model);
          entry.model = trg_model_copy(model);
          trg_model_drop_commit(entry.model);
          entry.commit_word = accepted;
          entry.first_edge = 1'b1;
          entry.request_due = 1'b1;
          entry.differing = 0;
          late.push_back(entry);
          settle();
          if (trg_model_commits(model) != commits_before) begin
            model_commits.push_back(entry.commit_word);
          end else begin
            trg_model_free(late[$].model);
            void'(late.pop_back());
          end
        end
      end
    endtask

    function void compare_late();
      data_t  data;
      pilot_t pilot;
      int     sof;
      int     lock;
      int     slip;
      foreach (late[k]) begin
        if (!trg_model_pop(late[k].model, data, pilot, sof, lock, slip))
          fail($sformatf("the copy for the commit at word %0d has no output word %0d", late[k].commit_word,
                         out_count));
        if (((vif.out_data ^ data) & board.data_mask) != '0 ||
            ((vif.out_pilot ^ pilot) & board.pilot_mask) != '0 || vif.out_sof !== sof[0] ||
            vif.out_lock !== lock[0] || vif.out_slip !== slip[1:0])
          late[k].differing++;
      end
      while (late.size() > 0 && out_count >= late[0].commit_word + sf_words - 1) begin
        late_differing[late[0].commit_word] = late[0].differing;
        trg_model_free(late[0].model);
        void'(late.pop_front());
      end
    endfunction

    // A copy misses a COMMIT written at the superframe start that the block
    // commits on and takes its request again at a later edge, so it commits
    // one superframe later.
    function void drive_late(bit apb_write);
      bit due;
      bit write;
      foreach (late[k]) begin
        due = late[k].request_due && !late[k].first_edge && !apb_write;
        write = apb_write && !(late[k].first_edge && {vif.paddr[11:2], 2'b00} == REG_CTRL && vif.pwdata[0]);
        trg_model_edge(late[k].model, vif.rst_n, vif.presetn, vif.in_valid, vif.in_sof, vif.in_data,
                       due ? 1 : int'(write), due ? int'(REG_CTRL) : int'(vif.paddr),
                       due ? 1 : vif.pwdata, due ? 1 : int'(vif.pstrb));
        if (due) late[k].request_due = 1'b0;
        late[k].first_edge = 1'b0;
      end
    endfunction

    task follow_edges();
      bit apb_write;
      forever begin
        @(negedge vif.clk);
        edge_count++;
        apb_write = vif.psel && vif.penable && vif.pready === 1'b1 && vif.pwrite;

        if (vif.rst_n === 1'b1 && vif.out_valid === 1'b1) begin
          compare_late();
          out_count++;
        end
        expect_commit(apb_write, {vif.paddr[11:2], 2'b00});
        drive_late(apb_write);

        if (vif.rst_n === 1'b1 && vif.in_valid === 1'b1) begin
          if (vif.in_index != accepted) fail($sformatf("word %0d accepted as word %0d", vif.in_index, accepted));
          if (watching) unbroken = 1'b1;
          accepted++;
        end else if (unbroken && watching) begin
          fail($sformatf("no valid word at the edge after word %0d", accepted - 1));
        end
      end
    endtask

    // schedule

    // returns after the rising edge before the one that accepts the word;
    // the short wait lets the drivers of the current edge settle first
    task word_on_bus(longint index);
      #0.1;
      while (vif.in_index < index) settle();
      if (vif.in_index != index || vif.in_valid !== 1'b1)
        fail($sformatf("word %0d was due on the bus, word %0d is there", index, vif.in_index));
    endtask

    task quiet_until(longint index);
      if (vif.in_index < index - 6) word_on_bus(index - 6);
      quiet_register_port();
      word_on_bus(index);
    endtask

    function void shuffle(ref step_t steps[$]);
      step_t swap;
      int    pick;
      for (int k = steps.size() - 1; k > 0; k--) begin
        pick = trg_rng_below(setup, k + 1);
        swap = steps[k];
        steps[k] = steps[pick];
        steps[pick] = swap;
      end
    endfunction

    // what the datapath does with a set, with the reserved codes folded into
    // the codes they act as and the BPS fields dropped in pilot only
    static function int behaviour(int est, bit [31:0] bps);
      int active_est = est == 3 ? EST_BLIND : est;
      int window_code = bps[3:2] == 3 ? 2 : int'(bps[3:2]);
      if (!is_bps(active_est)) return active_est;
      return active_est << 8 | int'(bps[0]) | int'(bps[1]) << 1 | window_code << 2 | int'(bps[4]) << 4;
    endfunction

    // first step that acts as the one before it, or -1
    function int first_repeat(step_t steps[$]);
      for (int k = 1; k < steps.size(); k++)
        if (behaviour(steps[k].est, steps[k].bps) == behaviour(steps[k-1].est, steps[k-1].bps)) return k;
      return -1;
    endfunction

    function int find_change(int from_est, int to_est, int start);
      for (int k = start; k < plan.size(); k++)
        if (plan[k-1].est == from_est && plan[k].est == to_est) return k;
      return -1;
    endfunction

    // Every BPS register value, reserved window codes included, is committed
    // in pilot and BPS or blind mode. Two pilot-only steps give the changes
    // of estimation mode into and out of pilot only.
    function void build_plan();
      step_t steps[$];
      step_t step;
      int    shift = trg_rng_below(setup, 4);
      int    at;

      for (int code = 0; code < 32; code++) begin
        step.bps = 32'(code);
        step.est = EST_BPS;
        step.hold = trg_rng_below(setup, 3) == 0;
        step.request = REQUEST_EARLY;
        steps.push_back(step);
      end

      // a 64-symbol sliding window cut by a commit in the next superframe,
      // and the same set committed again
      step.est = EST_BLIND;
      step.bps = bps_code(1'b1, 1'b1, 2, 1'b1);
      step.hold = 0;
      plan.push_back(step);
      step.est = EST_BPS;
      step.bps = bps_code(1'b0, 1'b1, 0, 1'b0);
      plan.push_back(step);
      plan.push_back(step);

      // A step that acts as the one before it (window code 3 after 2, the
      // other fields and the mode alike) leaves a late commit with nothing to
      // show but the restart, so the order is drawn again until none does.
      for (draws = 1; ; draws++) begin
        if (draws > REDRAWS) begin
          fail($sformatf("no order of the 32 BPS register values in %0d draws without a repeated set", REDRAWS));
          return;
        end
        shuffle(steps);
        foreach (steps[k]) steps[k].est = (k + shift) / 2 % 2 != 0 ? EST_BLIND : EST_BPS;
        steps.push_front(plan[$]);
        at = first_repeat(steps);
        void'(steps.pop_front());
        if (at < 0) break;
      end
      foreach (steps[k]) plan.push_back(steps[k]);

      at = find_change(EST_BPS, EST_BLIND, 4);
      if (at < 0) fail("no change from pilot and BPS to blind in the plan");
      step.est = EST_PILOT;
      step.bps = bps_code(1'b1, 1'b1, 1, 1'b1);
      step.hold = 1;
      plan.insert(at, step);
      at = find_change(EST_BLIND, EST_BPS, at + 2);
      if (at < 0) fail("no change from blind to pilot and BPS in the plan");
      step.bps = bps_code(1'b0, 1'b0, 2, 1'b0);
      step.hold = 0;
      plan.insert(at, step);

      // one blind step with the reserved code, requests at both edges of a superframe start
      at = 3 + trg_rng_below(setup, plan.size() - 3);
      while (plan[at].est != EST_BLIND) at = at == plan.size() - 1 ? 3 : at + 1;
      plan[at].est = 3;
      plan[5].request = REQUEST_LAST;
      plan[9].request = REQUEST_ON_SOF;
      plan[20].request = REQUEST_LAST;
      plan[27].request = REQUEST_ON_SOF;
    endfunction

    // checks of what the plan holds, so that an edit cannot drop a case unseen
    function void check_plan();
      bit    changes[4][4];
      bit    straddled;
      bit    codes[32];
      int    last_est = est_mode;
      bit    last_sliding = sliding;
      int    code_count = 0;
      int    last_behaviour = behaviour(est_mode, bps_code(phases == 16, sliding, $clog2(window) - 4, joint));
      int    repeats[$];
      foreach (plan[k]) begin
        int est = plan[k].est == 3 ? EST_BLIND : plan[k].est;
        changes[last_est][est] = 1'b1;
        if (is_bps(last_est) && last_sliding && is_bps(est)) straddled = 1'b1;
        if (is_bps(est)) codes[plan[k].bps[4:0]] = 1'b1;
        if (behaviour(plan[k].est, plan[k].bps) == last_behaviour) repeats.push_back(k);
        last_est = est;
        last_sliding = plan[k].bps[1];
        last_behaviour = behaviour(plan[k].est, plan[k].bps);
      end
      if (repeats.size() != 1 || repeats[0] != 2)
        fail($sformatf("the plan repeats the active set at steps %p, only step 2 should", repeats));
      foreach (codes[c]) code_count += codes[c];
      for (int from = 0; from < 3; from++)
        for (int to = 0; to < 3; to++)
          if (from != to && !changes[from][to])
            fail($sformatf("the plan has no change of estimation mode from %0d to %0d", from, to));
      if (!straddled) fail("the plan has no commit under a sliding window");
      if (code_count != 32) fail($sformatf("the plan commits %0d of the 32 BPS register values", code_count));
    endfunction

    task test_bps_commit_stream();
      real       snr[3] = '{13.0, 19.0, 25.0};
      bit [31:0] status;
      longint    sof_word;
      longint    commit_word;
      longint    consecutive = 0;
      longint    fewest = -1;
      int        written_est;

      // A superframe of 32 clocks leaves room for the writes and the jump
      // tables. Small models get longer superframes, because a short one may
      // hold too few symbols to tell two BPS settings apart.
      sf_words = lanes >= 16 ? 32 : 512 / lanes;
      format   = trg_rng_below(setup, 3);
      spacing  = 32 << trg_rng_below(setup, 3);
      offset   = trg_rng_below(setup, spacing);
      pol_avg  = trg_rng_below(setup, 2) != 0;
      est_mode = EST_BLIND;
      set_bps(16, 1'b1, 32, 1'b1);
      build_plan();
      check_plan();
      trg_channel_set_noise(channel, snr[format]);
      trg_channel_set_phase(channel, 1e6, 20e6, 0.1 * trg_rng_below(setup, 63));
      note_mode($sformatf(", %0d steps in the order of draw %0d, superframes of %0d words", plan.size(), draws,
                         sf_words));
      start_modes();
      written_est = est_mode;
      watching = 1'b1;
      sof_word = 2 * sf_words;
      quiet_until(sof_word);

      foreach (plan[k]) begin
        est_mode = plan[k].est;
        reg_write(REG_BPS, plan[k].bps);
        if (est_mode != written_est) reg_write(REG_MODE, mode_word());
        written_est = est_mode;
        reg_read(REG_STATUS, status);
        if (status[1]) fail($sformatf("commit pending after the superframe start at word %0d", sof_word));

        case (plan[k].request)
          REQUEST_LAST: quiet_until(sof_word + sf_words - 2);
          REQUEST_ON_SOF: quiet_until(sof_word + sf_words - 1);
          default: ;
        endcase
        reg_write(REG_CTRL, 32'h1, 4'h1);
        commit_word = sof_word + sf_words;
        steps_text.push_back(step_text(plan[k].est, plan[k].bps));
        planned_commits.push_back(commit_word);

        // a COMMIT taken at its own superframe start completes as that word is
        // accepted, and the next step starts with the word after it
        sof_word = commit_word + plan[k].hold * sf_words;
        if (sof_word - vif.in_index > 12) reading = 1'b1;
        if (plan[k].request == REQUEST_ON_SOF && plan[k].hold == 0) quiet_until(sof_word + 1);
        else quiet_until(sof_word);
      end
      reading = 1'b1;
      run_words(2 * sf_words);
      watching = 1'b0;
      drain();

      // The scoreboard holds the block to the model word by word. Here the
      // model is held to the commit rule, and every late copy must differ from
      // the block, so a commit taken a superframe late cannot pass unseen.
      if (model_commits.size() != plan.size() + 1)
        fail($sformatf("%0d commits taken by the model, %0d requested", model_commits.size(), plan.size() + 1));
      if (expected_commits.size() != model_commits.size())
        fail($sformatf("%0d commits due by the interface rule, %0d taken by the model", expected_commits.size(),
                       model_commits.size()));
      foreach (model_commits[k]) begin
        if (model_commits[k] != expected_commits[k])
          fail($sformatf("commit %0d taken at word %0d, due at word %0d", k, model_commits[k], expected_commits[k]));
        if (k > 0 && model_commits[k] - model_commits[k-1] == sf_words) consecutive++;
        if (k == 0) continue;
        if (model_commits[k] != planned_commits[k-1])
          fail($sformatf("commit %0d taken at word %0d, the schedule aimed at word %0d", k, model_commits[k],
                         planned_commits[k-1]));
        if (!late_differing.exists(model_commits[k]))
          fail($sformatf("no late copy was compared for the commit at word %0d", model_commits[k]));
        if (late_differing[model_commits[k]] == 0)
          fail($sformatf("the commit at word %0d taken a superframe late gives the same output: %s after %s",
                         model_commits[k], steps_text[k-1], k > 1 ? steps_text[k-2] : "the starting set"));
        if (fewest < 0 || late_differing[model_commits[k]] < fewest) fewest = late_differing[model_commits[k]];
        notes.push_back($sformatf("word %0d: %s, %0d words differ with the commit a superframe late", model_commits[k],
                                  steps_text[k-1], late_differing[model_commits[k]]));
      end
      if (consecutive == 0) fail("no two commits in consecutive superframes");
      notes.push_back($sformatf(
          "%0d commits at the due words without a gap, %0d in consecutive superframes, a late commit changes at least %0d words",
          model_commits.size(), consecutive, fewest));
    endtask

    virtual task run_extra(output bit known);
      if (!handles(name)) begin
        super.run_extra(known);
        return;
      end
      known = 1'b1;
      budget = 100000;
      fork
        watch_ports();
        follow_edges();
        watch_commits();
      join_none
      test_bps_commit_stream();
    endtask
  endclass

endpackage
