package trg_tests_modes_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_regs_pkg::*;
  import trg_stream_pkg::*;

  import "DPI-C" function void trg_channel_set_step(chandle channel, longint symbol, real radians);
  import "DPI-C" function real trg_channel_turned(chandle channel, int point);
  import "DPI-C" function real trg_channel_outlived(chandle channel, int point);
  import "DPI-C" function real trg_channel_longest(chandle channel, int point);
  import "DPI-C" function real trg_channel_bad_pilots(chandle channel, int point);
  import "DPI-C" function void trg_channel_set_skew(chandle channel, real radians);
  import "DPI-C" function int trg_channel_turn(chandle channel, longint first, longint last, int p);

  localparam bit [11:0] REG_SLIPS_Y = 12'h044;
  localparam bit [11:0] REG_CORR_X  = 12'h048;
  localparam bit [11:0] REG_CORR_Y  = 12'h04c;
  localparam bit [11:0] REG_LOSSES  = 12'h050;

  localparam real PI = 3.14159265358979;
  localparam real BAUD = 150e9;
  localparam int FMAX = 22369;

  localparam int EST_PILOT = 0;
  localparam int EST_BPS = 1;
  localparam int EST_BLIND = 2;

  class trg_mode_test extends trg_reg_test;
    // BPS, LOOP and LOOP_INIT as written
    int        phases = 16;
    bit        sliding = 1'b1;
    int        window = 32;
    bit        joint = 1'b1;
    bit        loop_enable = 1'b1;
    int        gain_p = 5;
    int        gain_i = 10;
    int        loop_init = 0;

    // output words as seen at the ports, numbered like the sent words
    longint    out_words;
    longint    slip_words[2][$];
    longint    first_lock = -1;
    bit        locked_out;
    longint    lock_rises;
    longint    rise_word = -1;
    longint    fall_word = -1;

    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    function bit [31:0] bps_register();
      int code = window == 16 ? 0 : window == 32 ? 1 : 2;
      return 32'(phases == 16) | 32'(sliding) << 1 | 32'(code) << 2 | 32'(joint) << 4;
    endfunction

    function bit [31:0] loop_register();
      return 32'(loop_enable) | 32'(gain_p & 15) << 4 | 32'(gain_i & 15) << 8;
    endfunction

    virtual task write_modes();
      reg_write(REG_BPS, bps_register());
      reg_write(REG_LOOP, loop_register());
      reg_write(REG_LOOP_INIT, 32'(loop_init) & 32'h00ff_ffff);
    endtask

    task commit_modes(bit write_seeds = 1'b1);
      write_modes();
      commit_set(write_seeds);
    endtask

    task start_modes(longint lock = -1, longint floor = -1);
      start(1'b1, lock, floor);
    endtask

    // BPS alone ahead of the set, then STATUS until the commit is taken
    task commit_bps(int superframes, string what);
      bit [31:0] status;
      longint    limit;
      reg_write(REG_BPS, bps_register());
      commit_set(1'b0);
      limit = stream.words + superframes * sf_words;
      do begin
        reg_read(REG_STATUS, status);
        if (stream.words > limit) fail({what, " not taken"});
      end while (status[1]);
    endtask

    function void set_bps(int test_phases, bit sliding_window, int window_size, bit joint_sums);
      phases  = test_phases;
      sliding = sliding_window;
      window  = window_size;
      joint   = joint_sums;
    endfunction

    // a test's own estimation mode and format, with the plusargs over every field
    function void choose_mode(int est, int fmt = FORMAT_16QAM);
      est_mode = est;
      format   = fmt;
      modes_from_plusargs();
    endfunction

    function void modes_from_plusargs();
      int value;
      if ($value$plusargs("FORMAT=%d", value)) format = value;
      if ($value$plusargs("EST=%d", value)) est_mode = value;
      if ($value$plusargs("PHASES=%d", value)) phases = value;
      if ($value$plusargs("SLIDING=%d", value)) sliding = value != 0;
      if ($value$plusargs("WINDOW=%d", value)) window = value;
      if ($value$plusargs("JOINT=%d", value)) joint = value != 0;
      if ($value$plusargs("SPACING=%d", value)) spacing = value;
      if ($value$plusargs("OFFSET=%d", value)) offset = value;
      if ($value$plusargs("POL_AVG=%d", value)) pol_avg = value != 0;
      if ($value$plusargs("GAIN_P=%d", value)) gain_p = value;
      if ($value$plusargs("GAIN_I=%d", value)) gain_i = value;
    endfunction

    function string mode_text();
      return $sformatf("format %0d est %0d phases %0d %s window %0d %s, S %0d offset %0d pol_avg %0d",
                       format, est_mode, phases, sliding ? "sliding" : "block", window,
                       joint ? "joint" : "per pol", spacing, offset, pol_avg);
    endfunction

    function void note_mode(string detail = "");
      notes.push_back({mode_text(), detail});
    endfunction

    task watch_ports();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          locked_out = 1'b0;
        end else if (vif.out_valid === 1'b1) begin
          for (int p = 0; p < 2; p++) if (vif.out_slip[p] === 1'b1) slip_words[p].push_back(out_words);
          if (vif.out_lock === 1'b1 && !locked_out) begin
            lock_rises++;
            rise_word = out_words;
            if (first_lock < 0) first_lock = out_words;
          end
          if (vif.out_lock !== 1'b1 && locked_out) fall_word = out_words;
          locked_out = vif.out_lock === 1'b1;
          out_words++;
        end
      end
    endtask

    // symbol time of a lane of a word still to be sent, no dispersion
    function longint symbol_of(longint word, int lane);
      return word * lanes + lane;
    endfunction

    // how far an averaging window can move a clean step
    function int smear();
      return sliding ? window / 4 : window;
    endfunction

    function int first_pilot_lane();
      return offset % spacing;
    endfunction

    // positions count from stream word 0, a superframe start, and every
    // superframe of these tests is a whole number of pilot spacings
    function longint pilot_from(longint symbol);
      return symbol + ((offset % spacing - symbol) % spacing + spacing) % spacing;
    endfunction

    function longint word_of(longint symbol);
      return symbol / lanes;
    endfunction

    task wait_sent(longint word);
      while (stream.words <= word) @(negedge vif.clk);
    endtask

    task await_lock(longint limit, string what);
      longint target = stream.words + limit;
      while (!locked_out && stream.words < target) @(negedge vif.clk);
      if (!locked_out) fail($sformatf("no lock within %0d words %s", limit, what));
    endtask

    task read_counters(output bit [31:0] value[6]);
      bit [11:0] list[6] = '{REG_SLIPS_X, REG_SLIPS_Y, REG_CORR_X, REG_CORR_Y, REG_LOSSES,
                             REG_SUPERFRAMES};
      reg_write(REG_CTRL, 32'h2, 4'h1);
      foreach (list[k]) reg_read(list[k], value[k]);
    endtask

    function longint slips_between(int p, longint first, longint last);
      longint count = 0;
      foreach (slip_words[p][k]) if (slip_words[p][k] >= first && slip_words[p][k] <= last) count++;
      return count;
    endfunction

    function void note_counts(string what, bit [31:0] earlier[6], bit [31:0] later[6]);
      notes.push_back($sformatf("%s: slips %0d %0d, corrected %0d %0d", what, later[0] - earlier[0],
                                later[1] - earlier[1], later[2] - earlier[2], later[3] - earlier[3]));
    endfunction

    function void note_channel(int point, string what);
      notes.push_back($sformatf(
          "%s: %0.0f bits, %0.0f errors, %0d and %0d slip flags, %0.0f turned segments, %0.0f outlived pilots, longest %0.0f, %0.0f bad pilots received",
          what, trg_channel_bits(channel, point), trg_channel_errors(channel, point),
          slip_words[0].size(), slip_words[1].size(), trg_channel_turned(channel, point),
          trg_channel_outlived(channel, point), trg_channel_longest(channel, point),
          trg_channel_bad_pilots(channel, point)));
    endfunction

    // no turn may outlive a pilot once locked
    task drain_after_lock();
      drain();
      note_channel(1, "after lock");
      if (trg_channel_outlived(channel, 1) != 0)
        fail($sformatf("%0.0f pilots outlived by a turn", trg_channel_outlived(channel, 1)));
    endtask

    // estimation modes

    // one combination of the BPS fields from plusargs, with phase noise, a
    // frequency offset and a turned start
    task test_bps_mode();
      real snr[3] = '{12.0, 18.0, 24.0};
      real ber;
      choose_mode(EST_BPS);
      trg_channel_set_noise(channel, snr[format > 2 ? 2 : format]);
      trg_channel_set_phase(channel, 1e6, 20e6, 0.1 + 0.7 * trg_rng_below(setup, 9));
      trg_channel_set_point(channel, 0, 8);
      note_mode();
      start_modes();
      run_words(scale);
      drain();
      note_channel(0, "stream");
      if (trg_channel_bits(channel, 0) == 0) fail("no payload bit was counted");
      ber = trg_channel_errors(channel, 0) / trg_channel_bits(channel, 0);
      notes.push_back($sformatf("BER %0.3e, theory %0.3e", ber,
                                trg_ber_theory(format, snr[format > 2 ? 2 : format])));
      // a wrong quadrant or a wrong test angle shows as a BER of 0.1 or more
      if (ber > 2e-2) fail($sformatf("BER %0.3e", ber));
      if (est_mode != EST_BLIND && slip_words[0].size() + slip_words[1].size() != 0)
        fail("slip flag outside blind mode");
    endtask

    // averaging windows cut by gaps of every kind, in both averaging modes
    task test_bps_gaps();
      window = 64;
      choose_mode(EST_BLIND);
      trg_channel_set_noise(channel, 20.0);
      trg_channel_set_phase(channel, 1e6, 10e6, 0.4);
      note_mode();
      start_modes();
      stream.periodic_gaps(1, 1);
      run_words(scale / 4);
      stream.periodic_gaps(3, 2);
      run_words(scale / 4);
      stream.random_gaps(30);
      run_words(scale / 4);
      stream.long_gaps(5, 2 * latency);
      run_words(scale / 4);
      stream.gap_kind = GAP_NONE;
      drain();
      note_channel(0, "stream");
      if (trg_channel_bits(channel, 0) == 0) fail("no payload bit was counted");
      if (trg_channel_errors(channel, 0) > 2e-2 * trg_channel_bits(channel, 0))
        fail("BER above 2e-2");
    endtask

    // BPS fields and the estimation mode committed under traffic
    task test_bps_commit();
      int plan[8][6] = '{'{EST_BPS, 8, 0, 16, 1, FORMAT_QPSK},
                         '{EST_BLIND, 16, 1, 64, 0, FORMAT_16QAM},
                         '{EST_BPS, 16, 0, 32, 0, FORMAT_64QAM},
                         '{EST_BLIND, 8, 1, 16, 1, FORMAT_QPSK},
                         '{EST_PILOT, 16, 1, 32, 1, FORMAT_16QAM},
                         '{EST_BLIND, 16, 0, 64, 1, FORMAT_64QAM},
                         '{EST_BPS, 8, 1, 64, 0, FORMAT_16QAM},
                         '{EST_BLIND, 8, 0, 32, 0, FORMAT_16QAM}};
      sf_words = words_at_16(8);
      est_mode = EST_BPS;
      trg_channel_set_noise(channel, 26.0);
      trg_channel_set_phase(channel, 500e3, 5e6, 0.0);
      start_modes();
      run_words(sf_words + 3);
      foreach (plan[k]) begin
        est_mode = plan[k][0];
        format   = plan[k][5];
        set_bps(plan[k][1], plan[k][2] != 0, plan[k][3], plan[k][4] != 0);
        spacing  = 32 << (k % 3);
        offset   = (k * 37) % spacing;
        commit_modes(1'b0);
        run_words(2 * sf_words + trg_rng_below(rng, sf_words));
      end
      drain();
    endtask

    // every combination of format, span, phases, averaging, window and joint
    // committed in a seeded order under traffic, one or two superframes each
    task test_bps_walk();
      real snr[3] = '{13.0, 19.0, 25.0};
      int order[144];
      int gap_percent = 0;
      int pick;
      int choice;
      // a set written just after a superframe start is taken at the next
      // one without holding it back for the jump tables
      sf_words = words_at_16(36);
      void'($value$plusargs("GAPS=%d", gap_percent));
      trg_channel_set_phase(channel, 1e6, 20e6, 0.1 * trg_rng_below(setup, 63));
      trg_channel_set_noise(channel, 19.0);
      start_modes();
      if (gap_percent > 0) stream.random_gaps(gap_percent);
      run_words(sf_words + 3);

      foreach (order[k]) order[k] = k;
      for (int k = 143; k > 0; k--) begin
        pick = trg_rng_below(setup, k + 1);
        choice = order[k];
        order[k] = order[pick];
        order[pick] = choice;
      end

      foreach (order[k]) begin
        choice   = order[k];
        format   = choice % 3;
        est_mode = choice / 3 % 2 ? EST_BLIND : EST_BPS;
        set_bps(choice / 6 % 2 ? 16 : 8, choice / 12 % 2 != 0, 16 << (choice / 24 % 3), choice / 72 != 0);
        spacing  = trg_rng_below(rng, 4) == 0 ? 64 : 32;
        offset   = trg_rng_below(rng, spacing);
        pol_avg  = trg_rng_below(rng, 2) != 0;
        trg_channel_set_noise(channel, snr[format] + trg_rng_below(rng, 4));
        commit_bps(2, $sformatf("commit of combination %0d", choice));
        run_words((stream.words / sf_words + trg_rng_below(rng, 2)) * sf_words + 1 - stream.words);
      end
      stream.gap_kind = GAP_NONE;
      run_words(sf_words);
      drain();
      notes.push_back($sformatf("144 combinations, superframes of %0d words, %0d%% gaps, %0d words out",
                                sf_words, gap_percent, out_words));
      if (out_words < 144 * sf_words) fail($sformatf("only %0d words out", out_words));
    endtask

    // table indices of the test phases of the active span, as a mask
    function bit [31:0] test_angles(int count);
      int step = (est_mode == EST_BLIND ? 32 : 16) / count;
      bit [31:0] angles = '0;
      for (int b = 0; b < count; b++) angles[16+(b-count/2)*step] = 1'b1;
      return angles;
    endfunction

    // Y turned against X by a skew that sweeps a quarter turn in steps of
    // pi/256, up with 8 test phases and down with 16. Pilot averaging across
    // the polarizations leaves X and Y at -skew/2 and +skew/2 after the pilot
    // stage, and blind mode leaves Y at the common phase plus the skew, so
    // every test angle of the span is chosen somewhere in each sweep.
    task test_rotation_sweep();
      int        dwell = 6;
      int        steps = 128;
      int        group;
      real       skew;
      real       ber;
      set_bps(8, 1'b1, 32, 1'b0);
      pol_avg = 1'b1;
      choose_mode(EST_BLIND);
      trg_channel_set_noise(channel, 20.0);
      trg_channel_set_phase(channel, 0.0, 0.0, 0.2);
      trg_channel_set_skew(channel, -PI / 4);
      note_mode($sformatf(", skew swept over pi/2 in %0d steps of %0d words", steps, dwell));
      start_modes();
      run_words(2 * sf_words);
      trg_channel_set_point(channel, 1, 0);

      for (int sweep = 0; sweep < 2; sweep++) begin
        for (int k = 0; k <= steps; k++) begin
          skew = (sweep == 0 ? k : steps - k) * PI / 2 / steps - PI / 4;
          trg_channel_set_skew(channel, skew);
          run_words(dwell);
        end
        if (sweep == 0) begin
          phases = 16;
          commit_bps(3, "commit of 16 test phases");
          run_words(2 * dwell);
        end
      end
      drain();

      note_channel(1, "sweeps");
      ber = trg_channel_errors(channel, 1) / trg_channel_bits(channel, 1);
      if (trg_channel_bits(channel, 1) == 0) fail("no payload bit was counted");
      if (ber > 2e-2) fail($sformatf("BER %0.3e over the sweeps", ber));
      // in blind mode slip correction may move a symbol off the test angles, so every test angle
      // must be used there, and exactly the test angles after the pilot stage
      for (int count = 8; count <= 16; count += 8) begin
        bit [31:0] used;
        group = (est_mode == EST_BLIND ? 2 : 0) + (count == 16 ? 1 : 0);
        used = monitor.seen.rotation[group];
        notes.push_back($sformatf("%0d phases: rotation indices %h, test angles %h", count, used,
                                  test_angles(count)));
        if (est_mode == EST_BLIND) used &= test_angles(count);
        if (used != test_angles(count))
          fail($sformatf("%0d phases: rotation indices %h used, test angles %h", count,
                         monitor.seen.rotation[group], test_angles(count)));
      end
    endtask

    // slip correction

    // phase noise strong enough for the unwrap to slip; every slip must be
    // put right by the pilots, and a turn may outlive one pilot only where
    // that pilot is itself received in error
    task test_slip_noise();
      real linewidth = 5e6;
      real snr = 12.0;
      bit [31:0] counters[6];
      choose_mode(EST_BLIND);
      void'($value$plusargs("LINEWIDTH=%f", linewidth));
      void'($value$plusargs("SNR=%f", snr));
      trg_channel_set_noise(channel, snr);
      trg_channel_set_phase(channel, linewidth, 0.0, 0.0);
      trg_channel_set_point(channel, 0, 48);
      note_mode($sformatf(", %0.1f dB, %0.0f kHz", snr, linewidth / 1e3));
      start_modes();
      run_words(scale);
      quiet_register_port();
      read_counters(counters);
      drain();
      note_channel(0, "stream");
      notes.push_back($sformatf("counters: slips %0d %0d, corrected %0d %0d, lock losses %0d",
                                counters[0], counters[1], counters[2], counters[3], counters[4]));
      if (slip_words[0].size() + slip_words[1].size() == 0) fail("no slip was declared");
      if (trg_channel_longest(channel, 0) > 1)
        fail($sformatf("a turn outlived %0.0f pilots", trg_channel_longest(channel, 0)));
    endtask

    // a phase step of a quarter turn and a visible eighth between two
    // pilots, a pure quarter turn, and the eighth taken back
    task test_slip_step();
      bit [31:0] earlier[6];
      bit [31:0] later[6];
      longint expected;
      longint step;
      longint flagged;
      real steps[3] = '{PI / 2 + PI / 8, -PI / 2, -PI / 8 - PI};
      choose_mode(EST_BLIND);
      trg_channel_set_noise(channel, 24.0);
      note_mode();
      start_modes();
      await_lock(400 * 256 / lanes, "before the steps");
      trg_channel_set_point(channel, 1, 0);
      foreach (steps[k]) begin
        quiet_register_port();
        read_counters(earlier);
        step = pilot_from(symbol_of(stream.words + 4, 0)) + spacing / 2 - 5 + 7 * k;
        flagged = word_of(pilot_from(step));
        trg_channel_set_step(channel, step, steps[k]);
        run_words(word_of(pilot_from(step) + spacing) - stream.words + 8);
        clocks(latency + 8);
        read_counters(later);
        reading = 1'b1;
        note_counts($sformatf("step %0.3f rad at symbol %0d, pilot in word %0d", steps[k], step, flagged), earlier,
                    later);
        // the pilots around each step differ by more than 3pi/8, so the
        // reference changes at the largest step and every symbol from the
        // step up to its pilot is corrected; the averaging window moves the
        // decision by a few symbols
        expected = pilot_from(step) - step + 1;
        for (int p = 0; p < 2; p++) begin
          if (slips_between(p, flagged, flagged) != 1)
            fail($sformatf("pol %0d: %0d slip flags on word %0d, the pilot after the step", p,
                           slips_between(p, flagged, flagged), flagged));
          if (later[p] - earlier[p] != 1)
            fail($sformatf("pol %0d: %0d slips counted for one step", p, later[p] - earlier[p]));
          if (k != 1 && (int'(later[2+p] - earlier[2+p]) > expected + smear() ||
                         int'(later[2+p] - earlier[2+p]) < expected - smear()))
            fail($sformatf("pol %0d: %0d symbols corrected, %0d lie between the step and its pilot",
                           p, later[2+p] - earlier[2+p], expected));
          // a pure quarter turn moves no decision, so it may be placed anywhere in the segment
          if (k == 1 && (later[2+p] - earlier[2+p] < 1 || later[2+p] - earlier[2+p] > spacing))
            fail($sformatf("pol %0d: %0d symbols corrected in a segment of %0d", p,
                           later[2+p] - earlier[2+p], spacing));
        end
        run_words(2 * sf_words);
      end
      drain_after_lock();
    endtask

    // constellation turned by whole quarter turns from the first symbol, no
    // noise and no offset: the first pilot has no pilot before it, so it is
    // never left out, and its offset is the one slip of the run
    task test_slip_start();
      int turns = 1;
      longint first;
      choose_mode(EST_BLIND);
      void'($value$plusargs("TURNS=%d", turns));
      trg_channel_set_phase(channel, 0.0, 0.0, turns * PI / 2);
      note_mode($sformatf(", %0d quarter turns", turns));
      start_modes();
      run_words(scale);
      drain();
      note_channel(0, "stream");
      if (turns % 4 != 0) begin
        first = word_of(pilot_from(0));
        if (slips_between(0, first, first) != 1 || slips_between(1, first, first) != 1)
          fail($sformatf("word %0d does not carry the slip flags of the first pilot", first));
        if (slip_words[0].size() != 1 || slip_words[1].size() != 1)
          fail($sformatf("%0d and %0d slip flags, one each expected", slip_words[0].size(),
                         slip_words[1].size()));
      end
      if (first_lock < 0) fail("no lock");
      notes.push_back($sformatf("lock from word %0d", first_lock));
      if (trg_channel_turned(channel, 0) != 0) fail("turned segments after the correction");
      check_ber_zero();
    endtask

    // S = 128, offset 0: a step 10 symbols after a pilot, and one idle
    // clock after the word of the next pilot, so the pilot after that is not
    // visible from the segment of the step. The next pilot then cannot be
    // left out, and it counts the slip with the symbols from the largest
    // step on.
    task test_slip_gap();
      longint word;
      longint step;
      bit [31:0] earlier[6];
      bit [31:0] later[6];
      real step_size = PI / 2 + PI / 8;
      spacing = 128;
      offset = 0;
      choose_mode(EST_BLIND);
      if ($test$plusargs("QUARTER")) step_size = PI / 2;
      trg_channel_set_noise(channel, 24.0);
      note_mode($sformatf(", step %0.3f rad", step_size));
      start_modes();
      await_lock(400 * 256 / lanes, "before the step");
      trg_channel_set_point(channel, 1, 0);
      quiet_register_port();
      read_counters(earlier);
      step = pilot_from(symbol_of(stream.words + 4, 0)) + 10;
      word = word_of(pilot_from(step));
      trg_channel_set_step(channel, step, step_size);
      wait_sent(word);
      stream.gap_left = 1;
      run_words(8 + 2 * spacing / lanes);
      clocks(latency + 8);
      read_counters(later);
      reading = 1'b1;
      run_words(2 * sf_words);
      note_counts($sformatf("step at symbol %0d, pilot in word %0d", step, word), earlier, later);
      for (int p = 0; p < 2; p++) begin
        if (slips_between(p, word, word) != 1) fail($sformatf("pol %0d: no slip flag on word %0d", p, word));
        if (slips_between(p, word + 1, word + 1) != 0)
          fail($sformatf("pol %0d: slip flag on the word after the gap", p));
        if (later[p] - earlier[p] != 1) fail($sformatf("pol %0d: %0d slips counted", p, later[p] - earlier[p]));
        // a visible step is located exactly, a pure quarter turn anywhere in the segment
        if (step_size != PI / 2 && (int'(later[2+p] - earlier[2+p]) > 119 + smear() ||
                               int'(later[2+p] - earlier[2+p]) < 119 - smear()))
          fail($sformatf("pol %0d: %0d symbols corrected, 119 lie between the step and its pilot", p,
                         later[2+p] - earlier[2+p]));
      end
      drain_after_lock();
    endtask

    // payload segments on either side of each lone turned pilot, once the
    // next pilot is out: turned, checked, not received
    function void lone_segments(ref longint pilots[$], input bit final_check, ref longint counts[3]);
      longint pilot;
      int     turn;
      while (pilots.size() > 0 && (final_check || out_words > word_of(pilots[0] + spacing) + 2)) begin
        pilot = pilots.pop_front();
        for (int p = 0; p < 2; p++)
          for (int side = 0; side < 2; side++) begin
            turn = trg_channel_turn(channel, pilot + 1 - (1 - side) * spacing, pilot - 1 + side * spacing, p);
            if (turn < 0) counts[2]++;
            else if (turn != 0) counts[0]++;
            counts[1]++;
          end
      end
    endfunction

    // lone pilots turned by a quarter turn in the channel, at low SNR
    // without phase noise. Outside blind mode nothing is declared. In blind
    // mode a lone wrong pilot lies more than pi/4 from both neighbours and is
    // left out, so it turns no payload. It is kept where the noise of the
    // pilot and of a neighbour brings the two within pi/4 of each other. The
    // turned segments of the run are held to the count expected if each
    // needed a neighbour received in error, plus three standard deviations
    // and one, and none at all without noise pairs (STRICT). The segments
    // next to the lone pilots are counted apart for the log.
    task test_false_slips();
      real snr = 7.0;
      bit strict;
      longint turned_words[$];
      longint word;
      longint pilot;
      int per_word;
      real turned;
      real pair;
      real expected;
      real allowed;
      bit [31:0] counters[6];
      longint pilots[$];
      longint lone[3];
      int settle = words_at_16(48);
      choose_mode(EST_BLIND, FORMAT_QPSK);
      void'($value$plusargs("SNR=%f", snr));
      strict = $test$plusargs("STRICT");
      per_word = lanes > spacing ? lanes / spacing : 1;
      trg_channel_set_noise(channel, snr);
      trg_channel_set_point(channel, 0, settle);
      note_mode($sformatf(", %0.1f dB", snr));
      start_modes();
      run_words(settle);
      while (stream.words < scale) begin
        word = stream.words + 4;
        pilot = pilot_from(symbol_of(word, 0)) + spacing * (word % per_word);
        trg_channel_set_step(channel, pilot, PI / 2);
        trg_channel_set_step(channel, pilot + 1, -PI / 2);
        turned_words.push_back(word_of(pilot));
        pilots.push_back(pilot);
        run_words(word_of(pilot) - word + words_at_16(7 + trg_rng_below(rng, 5)));
        lone_segments(pilots, 1'b0, lone);
      end
      quiet_register_port();
      read_counters(counters);
      drain();
      lone_segments(pilots, 1'b1, lone);
      note_channel(0, "stream");
      notes.push_back($sformatf("%0d of %0d segments next to a lone turned pilot turned, %0d not received, %0.0f of about %0d turned in all",
                                lone[0], lone[1], lone[2], trg_channel_turned(channel, 0),
                                2 * (out_words - settle) * lanes / spacing));
      notes.push_back($sformatf("%0d lone pilots turned, counters: slips %0d %0d, corrected %0d %0d",
                                turned_words.size(), counters[0], counters[1], counters[2], counters[3]));
      if (turned_words.size() < 10) fail("too few turned pilots");
      if (est_mode != EST_BLIND) begin
        if (slip_words[0].size() + slip_words[1].size() != 0)
          fail($sformatf("%0d and %0d slip flags", slip_words[0].size(), slip_words[1].size()));
      end else begin
        turned = trg_channel_turned(channel, 0);
        pair = (trg_channel_bad_pilots(channel, 0) - 2.0 * turned_words.size()) /
               (2.0 * (out_words - settle) * lanes / spacing);
        expected = strict ? 0.0 : 2.0 * pair * turned_words.size();
        allowed = strict ? 0.0 : expected + 3.0 * $sqrt(expected) + 1.0;
        notes.push_back($sformatf("%0.0f turned segments, %0.2f expected from pilot pairs, slip flags %0d %0d",
                                  turned, expected, slip_words[0].size(), slip_words[1].size()));
        if (turned > allowed)
          fail($sformatf("%0.0f payload segments turned around %0d lone turned pilots", turned,
                         turned_words.size()));
      end
    endtask

    // frequency loop

    function real freq_hz(bit [31:0] value);
      return real'(signed'(value)) * BAUD / 16777216.0;
    endfunction

    function int increment_of(real hz);
      return int'(hz / BAUD * 16777216.0);
    endfunction

    function int clamped_increment(int value);
      return value > FMAX ? FMAX : value < -FMAX ? -FMAX : value;
    endfunction

    // err >>> GAIN_I leaves the integrator alone for a positive error below
    // 2^GAIN_I, so the loop settles only that close
    function int dead_zone();
      return (1 << gain_i) + 128;
    endfunction

    // runs words and reads FREQ every 8 words; acquisition is the first read
    // from which every read stays within the tolerance
    task track(real hz, longint words, int tolerance, string what, output longint acquired);
      bit [31:0] value;
      int target = clamped_increment(increment_of(hz));
      longint begin_words = stream.words;
      longint end_words = stream.words + words;
      acquired = -1;
      while (stream.words < end_words) begin
        run_words(8);
        reg_read(REG_FREQ, value);
        if (signed'(value) > FMAX || signed'(value) < -FMAX)
          fail($sformatf("FREQ %0d beyond the clamp", signed'(value)));
        if ((signed'(value) - target) > tolerance || (target - signed'(value)) > tolerance) acquired = -1;
        else if (acquired < 0) acquired = stream.words - begin_words;
      end
      notes.push_back($sformatf("%s: %0.0f MHz, FREQ %0d (%0.2f MHz) target %0d, acquired after %0d words",
                                what, hz / 1e6, signed'(value), freq_hz(value) / 1e6, target, acquired));
      if (acquired < 0) fail($sformatf("%s: loop not within %0d of %0d after %0d words", what, tolerance,
                                       target, words));
    endtask

    // steps and ramps of the offset through 0, +/-100 and +/-200 MHz
    task test_freq_track();
      real plan[] = '{100e6, -100e6, 200e6, -200e6, 0.0};
      real from = 0.0;
      int ramp_words = 1024;
      int tolerance;
      longint acquired;
      choose_mode(EST_PILOT);
      tolerance = dead_zone();
      void'($value$plusargs("RAMP=%d", ramp_words));
      trg_channel_set_noise(channel, 20.0);
      trg_channel_set_phase(channel, 100e3, 0.0, 0.0);
      note_mode();
      start_modes();
      track(0.0, scale, tolerance, "start", acquired);
      foreach (plan[k]) begin
        if ($test$plusargs("RAMPS")) begin
          for (int w = 1; w <= ramp_words; w += 4) begin
            trg_channel_set_phase(channel, 100e3, from + (plan[k] - from) * w / ramp_words, 0.0);
            run_words(4);
          end
        end
        trg_channel_set_phase(channel, 100e3, plan[k], 0.0);
        track(plan[k], scale, tolerance, $sformatf("%s to", $test$plusargs("RAMPS") ? "ramp" : "step"), acquired);
        from = plan[k];
      end
      drain();
    endtask

    // a long noise-only stretch, then signal at +200 MHz and S = 128
    task test_freq_noise();
      longint acquired;
      longint rises;
      spacing = 128;
      choose_mode(EST_PILOT);
      trg_channel_set_noise(channel, 20.0);
      trg_channel_set_phase(channel, 100e3, 0.0, 0.0);
      note_mode();
      start_modes();
      track(0.0, scale / 2, dead_zone(), "before the stretch", acquired);
      await_lock(400 * 256 / lanes, "before the stretch");
      trg_channel_set_signal(channel, 0.0);
      trg_channel_set_point(channel, 1, 1 << 30);
      track(0.0, 2 * scale, FMAX, "noise only", acquired);
      if (locked_out) fail("lock held through the noise-only stretch");
      rises = lock_rises;
      trg_channel_set_signal(channel, 1.0);
      trg_channel_set_phase(channel, 100e3, 200e6, 0.0);
      trg_channel_set_point(channel, 2, scale);
      track(200e6, 2 * scale, dead_zone(), "signal back", acquired);
      if (lock_rises == rises || !locked_out) fail("no lock after the signal came back");
      drain();
      note_channel(2, "after reacquisition");
      if (trg_channel_bits(channel, 2) == 0) fail("no bit counted after reacquisition");
      if (trg_channel_errors(channel, 2) > 1e-4 * trg_channel_bits(channel, 2))
        fail("bit errors after reacquisition");
    endtask

    // the loop restarts after a commit that disables it and one that enables
    // it, and after a datapath reset
    task test_freq_restart();
      longint acquired;
      real hz = 100e6;
      spacing = 64;
      choose_mode(EST_PILOT);
      void'($value$plusargs("HZ=%f", hz));
      trg_channel_set_noise(channel, 20.0);
      trg_channel_set_phase(channel, 100e3, hz, 0.0);
      note_mode();
      start_modes();
      track(hz, scale, dead_zone(), "first", acquired);

      loop_enable = 1'b0;
      loop_init = increment_of(-50e6);
      commit_modes(1'b0);
      track(-50e6, scale / 4, 0, "disabled at LOOP_INIT", acquired);

      loop_enable = 1'b1;
      loop_init = 0;
      commit_modes(1'b0);
      track(hz, scale, dead_zone(), "enabled again", acquired);

      quiet_register_port();
      reset_and_commit(3);
      reading = 1'b1;
      track(hz, scale, dead_zone(), "after a datapath reset", acquired);
      drain();
    endtask

    virtual task run_extra(output bit known);
      fork
        watch_ports();
      join_none
      known = 1'b1;
      budget = 100 * longint'(scale) + 100000;
      case (name)
        "bps_mode":     test_bps_mode();
        "bps_gaps":     test_bps_gaps();
        "bps_commit":   test_bps_commit();
        "bps_walk":     test_bps_walk();
        "slip_noise":   test_slip_noise();
        "slip_step":    test_slip_step();
        "slip_start":   test_slip_start();
        "slip_gap":     test_slip_gap();
        "false_slips":  test_false_slips();
        "freq_track":   test_freq_track();
        "freq_noise":   test_freq_noise();
        "freq_restart": test_freq_restart();
        "rotation_sweep": test_rotation_sweep();
        default:        super.run_extra(known);
      endcase
    endtask
  endclass

endpackage
