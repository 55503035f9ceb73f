package trg_tests_slip_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_regs_pkg::*;
  import trg_tests_modes_pkg::*;
  import trg_stream_pkg::*;

  import "DPI-C" function void trg_channel_set_skew(chandle channel, real radians);
  import "DPI-C" function int trg_channel_turn(chandle channel, longint first, longint last, int p);
  import "DPI-C" function int trg_channel_symbol_turn(chandle channel, longint symbol, int p);

  class trg_slip_test extends trg_mode_test;
    int        floor_value = 32;
    bit [31:0] lock_value = 32'h0004_0426;
    longint    status_reads;
    bit        status_polling;
    bit        last_pilot;
    longint    segment_start;

    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    static function bit handles(string name);
      return name inside {"slip_random", "slip_counted", "slip_floor_words", "slip_floor_edge", "pol_skew",
                          "slip_idle", "slip_step_edge", "slip_turn_end", "slip_right_payload",
                          "slip_outlived", "slip_lone_step", "slip_first_pilot"};
    endfunction

    task commit_floor(int value);
      floor_value = value;
      reg_write(REG_SLIP, 32'(floor_value));
      commit_modes(1'b0);
    endtask

    // STATUS every few clocks, each read checked against the model by the scoreboard
    task poll_status();
      forever begin
        clocks(1 + trg_rng_below(rng, 4));
        if (status_polling && reading) begin
          reg_check(REG_STATUS);
          status_reads++;
        end
      end
    endtask

    // a step at a lane of a word still to be generated
    task step_ahead(int words_ahead, int lane, real radians);
      trg_channel_set_step(channel, symbol_of(stream.words + words_ahead, lane), radians);
    endtask

    function real quarter_step();
      case (trg_rng_below(rng, 6))
        0: return PI / 2;
        1: return -PI / 2;
        2: return PI / 2 + PI / 8;
        3: return -PI / 2 - PI / 8;
        4: return PI;
        default: return PI / 2 - PI / 16;
      endcase
    endfunction

    // random blind configuration, phase noise strong enough to slip, and
    // quarter-turn steps on top, with STATUS read every few clocks
    task test_slip_random();
      real snr_base[3] = '{13.0, 19.0, 25.0};
      real snr;
      real linewidth;
      real offset_hz;
      longint next_step;
      bit [31:0] counters[6];
      format   = trg_rng_below(setup, 3);
      phases   = trg_rng_below(setup, 2) ? 16 : 8;
      sliding  = trg_rng_below(setup, 2) != 0;
      window   = 16 << trg_rng_below(setup, 3);
      joint    = trg_rng_below(setup, 2) != 0;
      spacing  = 32 << trg_rng_below(setup, 3);
      offset   = trg_rng_below(setup, spacing);
      pol_avg  = trg_rng_below(setup, 2) != 0;
      sf_words = words_at_16(4 + trg_rng_below(setup, 24));
      // a superframe that ends before the pilot offset carries no pilot
      while (sf_words * lanes <= offset) sf_words = words_at_16(4 + trg_rng_below(setup, 24));
      floor_value = 16 + trg_rng_below(setup, 120);
      // short lock windows and runs, so lock comes and goes within the test
      lock_value = 32'(3 + trg_rng_below(setup, 2)) | 32'(1 + trg_rng_below(setup, 2)) << 4 |
                   32'(1 + trg_rng_below(setup, 3)) << 8 | 32'(1 + trg_rng_below(setup, 2)) << 16;
      snr = snr_base[format] + trg_rng_below(setup, 5);
      // wider pilot spacing tracks less phase noise
      linewidth = 5e5 * (1 + trg_rng_below(setup, 4)) * 32 / spacing;
      offset_hz = 1e5 * (trg_rng_below(setup, 41) - 20);
      choose_mode(EST_BLIND, format);
      trg_channel_set_noise(channel, snr);
      trg_channel_set_phase(channel, linewidth, offset_hz, 0.1 * trg_rng_below(setup, 63));
      note_mode($sformatf(", floor %0d, LOCK %h, %0.0f dB, %0.1f MHz linewidth, %0.1f MHz offset, superframe %0d words",
                          floor_value, lock_value, snr, linewidth / 1e6, offset_hz / 1e6, sf_words));
      start_modes(lock_value, floor_value);
      if (trg_rng_below(setup, 2) != 0) stream.random_gaps(3);
      status_polling = 1'b1;
      next_step = stream.words + 1024 / lanes + 1;
      while (stream.words < scale) begin
        if (stream.words >= next_step) begin
          step_ahead(3, trg_rng_below(rng, lanes), quarter_step());
          next_step = stream.words + (1024 + trg_rng_below(rng, 4096)) / lanes + 1;
        end
        if (trg_rng_below(rng, 16) == 0) begin
          read_counters(counters);
        end
        run_words(1);
      end
      stream.gap_kind = GAP_NONE;
      status_polling = 1'b0;
      drain();
      notes.push_back($sformatf("%0d STATUS reads, %0d and %0d slip flags, lock from word %0d, %0d lock rises",
                                status_reads, slip_words[0].size(), slip_words[1].size(), first_lock,
                                lock_rises));
      if (status_reads < scale / 16) fail($sformatf("only %0d STATUS reads in %0d words", status_reads, scale));
      if (slip_words[0].size() + slip_words[1].size() == 0) fail("no slip was declared");
    endtask

    // quarter-turn steps while locked, each followed by a counter snapshot,
    // so a slip that is not counted shows in the reads
    task test_slip_counted();
      bit [31:0] earlier[6];
      bit [31:0] later[6];
      longint counted = 0;
      est_mode = EST_BLIND;
      format = FORMAT_16QAM;
      // windows of 8 pilot positions and two good windows to lock, so lock
      // comes early at any lane count
      lock_value = 32'h0002_0823;
      trg_channel_set_noise(channel, 24.0);
      note_mode();
      start_modes(lock_value, floor_value);
      await_lock(400 * 256 / lanes, "before the steps");
      for (int k = 0; k < 6; k++) begin
        quiet_register_port();
        read_counters(earlier);
        step_ahead(4, (first_pilot_lane() + 9 + 5 * k) % lanes, k % 2 ? -PI / 2 - PI / 8 : PI / 2 + PI / 8);
        run_words(8 + 2 * spacing / lanes);
        clocks(latency + 8);
        if (!locked_out) fail($sformatf("lock lost at step %0d", k));
        read_counters(later);
        reading = 1'b1;
        for (int p = 0; p < 2; p++) counted += (later[p] - earlier[p]) + (later[2+p] - earlier[2+p]);
        run_words(sf_words);
      end
      drain();
      notes.push_back($sformatf("%0d slips and corrected symbols counted over six steps", counted));
      if (counted == 0) fail("no slip counted while locked");
    endtask

    // pilot magnitudes change from word to word around the floor, so a
    // magnitude taken from another word moves the slip decisions
    task test_slip_floor_words();
      real gain[2] = '{1.0, 0.5};
      est_mode = EST_BLIND;
      format = FORMAT_QPSK;
      // pilots give a magnitude of about 287 at unit gain and 143 at half gain
      floor_value = 200;
      trg_channel_set_phase(channel, 0.0, 0.0, PI / 2);
      note_mode($sformatf(", floor %0d", floor_value));
      start_modes(lock_value, floor_value);
      while (stream.words < scale) begin
        trg_channel_set_signal(channel, gain[trg_rng_below(rng, 2)]);
        if (stream.words % 16 == 5) step_ahead(2, trg_rng_below(rng, lanes), quarter_step());
        run_words(1);
      end
      trg_channel_set_signal(channel, 1.0);
      drain();
      notes.push_back($sformatf("%0d and %0d slip flags", slip_words[0].size(), slip_words[1].size()));
      if (slip_words[0].size() == 0 || slip_words[1].size() == 0) fail("no slip was declared");
    endtask

    // at gain 4 the pilots saturate, and those with a component at -128 have
    // a magnitude of exactly 1023; the floor is set there, then one above,
    // then back
    task test_slip_floor_edge();
      est_mode = EST_BLIND;
      format = FORMAT_16QAM;
      sf_words = words_at_16(8);
      floor_value = 1023;
      trg_channel_set_signal(channel, 4.0);
      trg_channel_set_phase(channel, 0.0, 0.0, PI);
      note_mode(", gain 4, floors 1023, 1024, 1023");
      start_modes(lock_value, floor_value);
      run_words(scale / 3);
      commit_floor(1024);
      run_words(scale / 3);
      commit_floor(1023);
      while (stream.words < scale) begin
        if (stream.words % 12 == 3) step_ahead(2, trg_rng_below(rng, lanes), PI / 2);
        run_words(1);
      end
      drain();
      notes.push_back($sformatf("%0d and %0d slip flags", slip_words[0].size(), slip_words[1].size()));
      if (slip_words[0].size() == 0 || slip_words[1].size() == 0) fail("no slip was declared");
    endtask

    task counters_now(output bit [31:0] value[6]);
      bit [31:0] read[6];
      quiet_register_port();
      read_counters(read);
      reading = 1'b1;
      value = read;
    endtask

    // a quarter turn and an eighth, so that blind mode declares one slip
    // per polarization and corrects the symbols before the next pilot
    task locked_step(string what);
      bit [31:0] earlier[6];
      bit [31:0] later[6];
      counters_now(earlier);
      step_ahead(4, (first_pilot_lane() + 9) % lanes, PI / 2 + PI / 8);
      run_words(8 + 2 * spacing / lanes);
      clocks(latency + 8);
      counters_now(later);
      if (!locked_out) fail($sformatf("%s: lock lost at the step", what));
      notes.push_back($sformatf("%s: slips %0d %0d, corrected %0d %0d", what, later[0] - earlier[0],
                                later[1] - earlier[1], later[2] - earlier[2], later[3] - earlier[3]));
      for (int p = 0; p < 2; p++)
        if (est_mode == EST_BLIND && (later[p] == earlier[p] || later[2+p] == earlier[2+p]))
          fail($sformatf("%s: pol %0d slip not counted while locked", what, p));
        else if (est_mode != EST_BLIND && (later[p] != earlier[p] || later[2+p] != earlier[2+p]))
          fail($sformatf("%s: pol %0d slip counted outside blind mode", what, p));
    endtask

    // Lock on a clean stream, then all-zero input, then AWGN alone at the
    // signal's power, then the signal again. Lock must fall within the bad
    // windows that LOSS_RUN allows and must return with the signal. While
    // the lock flag is low, slip flags may come and go but the slip and
    // corrected-symbol counters must not move, and CLEAR must zero them.
    task test_slip_idle();
      bit [31:0] lost[6];
      bit [31:0] idle[6];
      bit [31:0] cleared[6];
      bit [31:0] status;
      real       noise_snr = 0.0;
      int        window_words;
      int        loss_run;
      int        lock_run;
      longint    first_zero;
      longint    first_noise;
      longint    first_signal;
      longint    cleared_at;
      longint    rises;
      longint    latest;
      longint    earliest;
      longint    flags[2];
      choose_mode(EST_BLIND);
      void'($value$plusargs("NOISE_SNR=%f", noise_snr));
      window_words = words_per_window(int'(lock_value[3:0]));
      loss_run = lock_value[15:8] == 0 ? 1 : int'(lock_value[15:8]);
      lock_run = lock_value[23:16] == 0 ? 1 : int'(lock_value[23:16]);
      budget = 200000 + 40 * longint'((lock_run + loss_run + 6) * window_words);
      trg_channel_set_noise(channel, 24.0);
      trg_channel_set_phase(channel, 100e3, 0.0, 0.3);
      note_mode($sformatf(", LOCK %h, %0d words per window, noise alone at %0.1f dB", lock_value,
                          window_words, noise_snr));
      start_modes(lock_value, floor_value);
      status_polling = 1'b1;
      await_lock((lock_run + 3) * window_words + 4 * sf_words + latency, "on the clean stream");
      run_words(window_words);
      locked_step("locked, before the idle input");

      // the idle input and the signal start at a seeded point of their window
      run_words(trg_rng_below(setup, window_words));

      // all-zero input
      first_zero = stream.words;
      trg_channel_set_signal(channel, 0.0);
      trg_channel_set_noise(channel, 200.0);
      latest = first_zero + (loss_run + 1) * window_words + K_FLAG;
      earliest = first_zero + (loss_run - 1) * window_words + K_FLAG;
      while (locked_out) begin
        @(negedge vif.clk);
        if (out_words > latest)
          fail($sformatf("lock held past word %0d on all-zero input from word %0d", latest, first_zero));
      end
      notes.push_back($sformatf("all-zero from word %0d, lock flag low from word %0d (limits %0d to %0d)",
                                first_zero, fall_word, earliest, latest));
      if (fall_word < earliest)
        fail($sformatf("lock flag low from word %0d, before %0d bad windows can close", fall_word, loss_run));
      clocks(8);
      counters_now(lost);
      rises = lock_rises;
      run_words(2 * window_words);

      // noise alone, with CLEAR on the way
      first_noise = stream.words;
      trg_channel_set_noise(channel, noise_snr);
      run_words((loss_run + 1) * window_words);
      counters_now(idle);
      for (int c = 0; c < 5; c++)
        if (idle[c] != lost[c])
          fail($sformatf("%s went from %0d to %0d while unlocked", counter_names[c], lost[c], idle[c]));
      if (idle[5] <= lost[5]) fail("SUPERFRAMES stopped on idle input");
      for (int p = 0; p < 2; p++) flags[p] = slips_between(p, fall_word, out_words);
      notes.push_back($sformatf("unlocked: %0d and %0d slip flags, counters slips %0d %0d corrected %0d %0d",
                                flags[0], flags[1], idle[0], idle[1], idle[2], idle[3]));
      if (est_mode == EST_BLIND && flags[0] + flags[1] == 0)
        fail("no slip flag on idle input, so the counter gate was not exercised");
      if (est_mode != EST_BLIND && slip_words[0].size() + slip_words[1].size() != 0)
        fail("slip flag outside blind mode");
      if (idle[0] + idle[1] + idle[2] + idle[3] + idle[4] == 0)
        fail("every counter was already zero before CLEAR");

      quiet_register_port();
      cleared_at = stream.words;
      command("CTRL_CLEAR");
      read_counters(cleared);
      reading = 1'b1;
      for (int c = 0; c < 5; c++)
        if (cleared[c] != 0) fail($sformatf("%s %0d after CLEAR", counter_names[c], cleared[c]));
      if (cleared[5] > (stream.words - cleared_at) / sf_words + 1)
        fail($sformatf("SUPERFRAMES %0d after CLEAR", cleared[5]));
      run_words(window_words);
      counters_now(idle);
      for (int c = 0; c < 5; c++)
        if (idle[c] != 0) fail($sformatf("%s %0d on noise after CLEAR", counter_names[c], idle[c]));
      if (lock_rises != rises) fail("lock on noise-only input");
      run_words(trg_rng_below(setup, window_words));

      // signal again
      first_signal = stream.words;
      trg_channel_set_signal(channel, 1.0);
      trg_channel_set_noise(channel, 24.0);
      earliest = first_signal + (lock_run - 1) * window_words + K_FLAG;
      latest = first_signal + (lock_run + loss_run + 2) * window_words + K_FLAG + latency;
      while (!locked_out) begin
        @(negedge vif.clk);
        if (out_words > latest)
          fail($sformatf("no lock by word %0d with the signal back from word %0d", latest, first_signal));
      end
      notes.push_back($sformatf("noise from word %0d, signal from word %0d, lock flag high from word %0d (limits %0d to %0d)",
                                first_noise, first_signal, rise_word, earliest, latest));
      if (rise_word < earliest)
        fail($sformatf("lock flag high from word %0d, before %0d good windows can close", rise_word, lock_run));
      run_words(window_words);
      reg_read(REG_STATUS, status);
      if (!status[0]) fail("STATUS.LOCK clear with the signal back");
      locked_step("locked again");
    endtask

    // Y turned by pi/8 against X, no phase noise. BPS per polarization
    // follows each, so the BER stays near AWGN theory. Joint sums would leave
    // both polarizations about pi/16 off.
    task test_pol_skew();
      real snr;
      joint = 1'b0;
      choose_mode(EST_BLIND);
      snr = trg_snr_for_ber(format, 1e-2);
      trg_channel_set_noise(channel, snr);
      trg_channel_set_phase(channel, 0.0, 0.0, 0.1);
      trg_channel_set_skew(channel, PI / 8);
      trg_channel_set_point(channel, 0, 2 * sf_words);
      note_mode(", Y at pi/8 from X");
      start_modes();
      run_words(scale + 2 * sf_words);
      drain();
      check_awgn(0, format, snr, 0.5, 1'b0, $sformatf("est %0d %s", est_mode, joint ? "joint" : "per pol"));
    endtask

    // Blind QPSK without noise and with the loop off, the carrier taking
    // -pi/8 and +pi/8 in turn. Each step lies on a block boundary halfway
    // between two pilots, so the block decision moves by exactly pi/4, up at
    // one step and down at the next. The carrier steps in every second
    // segment only, the first step after the second pilot. Pilots that
    // alternate between the two angles would lie about pi/4 from both
    // judges, where leaving a pilot out turns on the rounding of its phase.
    // Here every pilot has a judge at its own angle, the first pilot of the
    // run included, and a segment with a step takes its reference halfway
    // between them. No symbol may turn and no slip may be reported.
    task test_slip_step_edge();
      longint next_step;
      int     steps;
      est_mode    = EST_BLIND;
      format      = FORMAT_QPSK;
      spacing     = 64;
      offset      = 0;
      loop_enable = 1'b0;
      set_bps(16, 1'b0, 16, 1'b0);
      trg_channel_set_noise(channel, 200.0);
      trg_channel_set_phase(channel, 0.0, 0.0, -PI / 8);
      next_step = spacing + spacing / 2;
      note_mode();
      start_modes(lock_value, floor_value);
      while (stream.words < scale) begin
        // a step needs the pilot after it, so none falls in the last segment
        while (word_of(next_step) <= stream.words + 3 && next_step + spacing / 2 < scale * lanes) begin
          trg_channel_set_step(channel, next_step, steps % 2 ? -PI / 4 : PI / 4);
          steps++;
          next_step += 2 * spacing;
        end
        run_words(1);
      end
      drain();
      notes.push_back($sformatf("%0d steps, %0d and %0d slip flags", steps, slip_words[0].size(),
                                slip_words[1].size()));
      if (slip_words[0].size() + slip_words[1].size() != 0) fail("slip reported on a step of pi/4");
      check_ber_zero();
    endtask

    // carrier phase of each symbol in pi/64 steps, set as steps before the
    // first word, with the loop off so that the NCO stays at 0
    task phase_profile(int units[]);
      trg_channel_set_phase(channel, 0.0, 0.0, units[0] * PI / 64);
      for (int n = 1; n < units.size(); n++)
        if (units[n] != units[n-1]) trg_channel_set_step(channel, n, (units[n] - units[n-1]) * PI / 64);
    endtask

    // blind 16QAM, 16 phases, sliding window of 16 per polarization, no noise
    task pilot_case(int case_seed, int pilot_spacing, int pilot_offset, longint cut, int units[]);
      if (seed != case_seed) fail($sformatf("the stimulus is built on the payload of seed %0d", case_seed));
      if ((cut + 1) % lanes != 0) fail($sformatf("symbol %0d does not end a word at LANES = %0d", cut, lanes));
      est_mode    = EST_BLIND;
      format      = FORMAT_16QAM;
      spacing     = pilot_spacing;
      offset      = pilot_offset;
      loop_enable = 1'b0;
      set_bps(16, 1'b1, 16, 1'b0);
      trg_channel_set_noise(channel, 200.0);
      phase_profile(units);
      note_mode($sformatf(", idle clock after symbol %0d", cut));
      start_modes(lock_value, floor_value);
      wait_sent(word_of(cut));
      stream.gap_left = 1;
      run_words(scale - stream.words);
      drain();
    endtask

    function void check_right(longint first, longint last, string what);
      int turn;
      for (int p = 0; p < 2; p++) begin
        turn = trg_channel_turn(channel, first, last, p);
        notes.push_back($sformatf("pol %0d: %s (symbols %0d to %0d) turned by %0d", p, what, first, last, turn));
        if (turn < 0) fail($sformatf("pol %0d: symbols %0d to %0d were not all received", p, first, last));
        else if (turn != 0)
          fail($sformatf("pol %0d: %s (symbols %0d to %0d) turned by %0d quarter turns", p, what, first, last,
                         turn));
      end
    endfunction

    // S = 64, offset 78. The payload takes a step of 5 pi/16 40 symbols
    // before the pilot at symbol 526, which the unwrap sees as -3 pi/16, and
    // a step of -5 pi/16 40 symbols after it, which takes the quarter turn
    // back. Five symbols before the pilot lie pi/4 below the payload and the
    // clock after symbol 527 is idle. On the payload of seed 9 the search
    // decides pi/4 above the payload just before the pilot in one
    // polarization, so the pilot, pi/8 below the payload and judged at the
    // angle of the symbol before it, lands in another quadrant there than in
    // the other. The pilots on either side of each carrier step lie within
    // 3pi/8 of each other, so their mean keeps the quarter turn of the
    // payload, and the idle clock hides the next pilot from the word of the
    // pilot. The payload before and after the pilot must be right.
    task test_slip_turn_end();
      longint pilot = 8 * 64 + 14;
      int units[] = new[pilot + 128];
      foreach (units[n]) begin
        units[n] = n < pilot - 40 ? 2 : n < pilot + 40 ? 22 : 2;
        if ((n - pilot) inside {-8, -5, -4, -3, -1}) units[n] -= 16;
        if (n == pilot) units[n] -= 8;
      end
      pilot_case(9, 64, 78, pilot + 1, units);
      check_right(pilot - 63, pilot - 9, "payload before the pilot");
      check_right(pilot + 1, pilot + 63, "payload after the pilot");
    endtask

    // S = 128, offset 9. The payload steps by -pi/4 100 symbols before the
    // pilot at symbol 777, which moves the search by exactly pi/4 and leaves
    // it right. Ten symbols around the pilot lie pi/4 above the payload and
    // the clock after symbol 783 is idle. On the payload of seed 47 the
    // search decides pi/4 above the payload around the pilot in one
    // polarization. The pilot lies pi/8 below the payload, so it lies about
    // 3pi/8 from the pilot before it, where the mean of the two and the
    // split at the largest step meet. Either keeps the payload right,
    // because the largest step of the segment is the carrier step, and the
    // next pilot lies within pi/8 of this one. No payload on either side of
    // the pilot may be turned.
    task test_slip_right_payload();
      longint pilot = 6 * 128 + 9;
      int units[] = new[pilot + 256];
      foreach (units[n]) begin
        units[n] = n < pilot - 100 ? 6 : -10;
        if ((n - pilot) inside {-8, -7, -5, -4, -3, -2, 1, 3, 4, 6}) units[n] += 16;
        if (n == pilot) units[n] -= 8;
      end
      pilot_case(47, 128, 9, pilot + 6, units);
      check_right(pilot - 127, pilot - 9, "payload before the pilot");
      check_right(pilot + 7, pilot + 127, "payload after the pilot");
    endtask

    // the same segment turns as the channel counts them, taken from the
    // output as it leaves, to name the pilots that a turn outlived
    function void locate_outlived(ref longint pilot, ref int previous[2], input bit final_check);
      int turn;
      while (final_check ? word_of(pilot + spacing - 1) < out_words : word_of(pilot + spacing) + 2 < out_words) begin
        for (int p = 0; p < 2; p++) begin
          turn = trg_channel_turn(channel, pilot + 1, pilot + spacing - 1, p);
          if (turn > 0 && turn == previous[p])
            notes.push_back($sformatf("pol %0d: segment after pilot %0d (word %0d lane %0d) turned by %0d like the one before, expected 0",
                                      p, pilot, word_of(pilot), pilot % lanes, turn));
          previous[p] = turn;
        end
        pilot += spacing;
      end
    endfunction

    // DP-16QAM at 8 dB and 1 MHz, blind, 16 phases, joint sliding window of
    // 16, S = 32, no gaps. No segment between two pilots may keep the quarter
    // turn of the segment before it. SUPERFRAME counts words like WORDS.
    task test_slip_outlived();
      int superframe;
      longint pilot;
      int previous[2] = '{-1, -1};
      est_mode = EST_BLIND;
      format   = FORMAT_16QAM;
      spacing  = 32;
      offset   = 0;
      set_bps(16, 1'b1, 16, 1'b1);
      modes_from_plusargs();
      if ($value$plusargs("SUPERFRAME=%d", superframe)) sf_words = words_at_16(superframe);
      trg_channel_set_noise(channel, 8.0);
      trg_channel_set_phase(channel, 1e6, 0.0, 0.0);
      trg_channel_set_point(channel, 0, 2 * sf_words);
      note_mode($sformatf(", 8 dB, 1 MHz, superframe %0d words", sf_words));
      start_modes(lock_value, floor_value);
      pilot = pilot_from(symbol_of(2 * sf_words, 0));
      while (stream.words < scale) begin
        run_words(1);
        locate_outlived(pilot, previous, 1'b0);
      end
      drain();
      locate_outlived(pilot, previous, 1'b1);
      note_channel(0, "stream");
      if (trg_channel_bits(channel, 0) == 0) fail("no payload bit was counted");
      if (trg_channel_outlived(channel, 0) != 0)
        fail($sformatf("%0.0f of %0.0f turned segments kept their turn past the next pilot",
                       trg_channel_outlived(channel, 0), trg_channel_turned(channel, 0)));
    endtask

    // every payload symbol of the segments around a lone turned pilot, once
    // the last word is out, and the slip flags of the word of the pilot
    // where no other pilot shares it
    function void check_lone_pilots(ref longint pilots[$], input bit final_check, ref longint counts[6]);
      longint pilot;
      int     turn;
      while (pilots.size() > 0 && (final_check || out_words > word_of(pilots[0] + 2 * spacing) + 2)) begin
        pilot = pilots.pop_front();
        if (word_of(pilot - spacing) != word_of(pilot) && word_of(pilot + spacing) != word_of(pilot)) begin
          for (int p = 0; p < 2; p++) counts[4] += slips_between(p, word_of(pilot), word_of(pilot));
          counts[5]++;
        end
        for (longint n = pilot - spacing + 1; n < pilot + 2 * spacing; n++) begin
          if ((n - pilot) % spacing == 0) continue;
          for (int p = 0; p < 2; p++) begin
            turn = trg_channel_symbol_turn(channel, n, p);
            if (turn < 0) counts[3]++;
            else if (turn != 0 && n > pilot && n < pilot + 16) counts[1]++;
            else if (turn != 0) counts[2]++;
            counts[0]++;
          end
        end
      end
    endfunction

    // Blind 16QAM at 26 dB without phase noise. Once locked, pilot j comes a
    // quarter turn off on both polarizations and the carrier steps by STEP
    // radians at the 16th symbol after it, with pilots j - 1 to j + 2
    // otherwise right. Each of the EVENTS pilots is ten or more spacings from
    // the last. No payload symbol around it may come out turned. Pilot j
    // lies more than pi/4 from both neighbours, so it is left out and keeps
    // the offset in force, and its word may carry no slip flag. The search
    // can still slip across the carrier step, which pilot j + 1 then counts.
    task test_slip_lone_step();
      real    step = 0.45;
      int     events = 48;
      int     placed;
      longint next;
      longint pilots[$];
      longint counts[6];
      est_mode = EST_BLIND;
      format   = FORMAT_16QAM;
      spacing  = 32;
      set_bps(16, 1'b1, 16, 1'b1);
      modes_from_plusargs();
      void'($value$plusargs("STEP=%f", step));
      void'($value$plusargs("EVENTS=%d", events));
      budget = 200000 + longint'(events) * 32 * spacing * 16 / lanes;
      trg_channel_set_noise(channel, 26.0);
      note_mode($sformatf(", 26 dB, steps of %0.2f rad", step));
      start_modes(lock_value, floor_value);
      await_lock(400 * 256 / lanes, "before the first turned pilot");

      next = 0;
      while (placed < events) begin
        if (word_of(next) < stream.words + 4) next = pilot_from(symbol_of(stream.words + 4, 0));
        if (word_of(next) == stream.words + 4) begin
          trg_channel_set_step(channel, next, PI / 2);
          trg_channel_set_step(channel, next + 1, -PI / 2);
          trg_channel_set_step(channel, next + 16, step);
          // the carrier goes back in small steps well after pilot j + 2, so
          // that every step starts near the same fine angle and stays inside
          // the search range
          for (int k = 0; k < 9; k++) trg_channel_set_step(channel, next + 4 * spacing + 12 * k, -step / 9);
          pilots.push_back(next);
          placed++;
          next += spacing * (10 + trg_rng_below(rng, 4));
        end
        run_words(1);
        check_lone_pilots(pilots, 1'b0, counts);
      end
      run_words(3 * spacing / lanes + 4);
      drain();
      check_lone_pilots(pilots, 1'b1, counts);
      note_channel(0, "stream");
      notes.push_back($sformatf("%0d lone turned pilots, %0d payload symbols checked, %0d turned between pilot and step, %0d elsewhere, %0d slip flags on %0d of their words, %0d lock rises",
                                placed, counts[0], counts[1], counts[2], counts[4], counts[5], lock_rises));
      if (counts[3] != 0) fail($sformatf("%0d payload symbols around the turned pilots were not received", counts[3]));
      if (counts[1] + counts[2] != 0)
        fail($sformatf("%0d of %0d payload symbols turned around %0d lone turned pilots next to a phase step",
                       counts[1] + counts[2], counts[0], placed));
      if (counts[4] != 0)
        fail($sformatf("%0d slip flags on the words of %0d lone turned pilots", counts[4], counts[5]));
      if (lanes <= spacing && counts[5] == 0) fail("no word of a lone turned pilot was checked for slip flags");
    endtask

    function longint turned_pilot(longint restart);
      return pilot_from(symbol_of(restart, 0) - (last_pilot ? spacing : 0));
    endfunction

    // Payload around the turned pilot of each case, once its last word is
    // out, counted as checked, not received and turned in three parts. With
    // the first pilot turned, the payload runs from the restart word up to
    // pilot j + 2 and the parts end at pilots j, j + 1 and j + 2. With the
    // last pilot turned, it runs from pilot j - 2, or the restart before if
    // later, up to the restart word, and the parts end at pilots j - 1 and j
    // and at the restart word.
    function void check_restarts(ref longint restarts[$], input bit final_check, ref longint counts[5]);
      longint first;
      longint pilot;
      longint from;
      longint to;
      longint split;
      int     turn;
      int     part;
      while (restarts.size() > 0) begin
        first = symbol_of(restarts[0], 0);
        pilot = turned_pilot(restarts[0]);
        from  = last_pilot ? pilot - 2 * spacing : first;
        to    = last_pilot ? first : pilot + 2 * spacing;
        if (!final_check && out_words <= word_of(to) + 2) break;
        void'(restarts.pop_front());
        if (from < segment_start) from = segment_start;
        segment_start = first;
        split = last_pilot ? pilot - spacing : pilot;
        for (longint n = from; n < to; n++) begin
          if ((n - pilot) % spacing == 0) continue;
          part = n < split ? 2 : n < split + spacing ? 3 : 4;
          for (int p = 0; p < 2; p++) begin
            turn = trg_channel_symbol_turn(channel, n, p);
            counts[0]++;
            if (turn < 0) begin
              counts[1]++;
            end else if (turn != 0) begin
              if (counts[2] + counts[3] + counts[4] < 8)
                notes.push_back($sformatf("word %0d lane %0d pol %0d, symbol %0d from the turned pilot: expected turn 0, got %0d",
                                          word_of(n), n % lanes, p, n - pilot, turn));
              counts[part]++;
            end
          end
        end
      end
    endfunction

    // Blind 16QAM at 26 dB without phase noise or frequency offset. Once
    // locked, COMMIT is written with the shadow set unchanged, so every
    // second superframe start is a restart word. The first pilot of each
    // restart segment comes a quarter turn off on both polarizations, and
    // every other pilot is right. The first pilot has no pilot before it to
    // be judged against, so no payload symbol from the restart word up to
    // pilot j + 2 may come out turned. With LAST set the last pilot before
    // each restart word is turned instead, and no payload symbol from pilot
    // j - 2 up to the restart word may come out turned.
    task test_slip_first_pilot();
      int     events = 24;
      int     superframe = 32;
      int     last = 0;
      int     placed;
      longint restart;
      longint pilot;
      int unsigned commits;
      longint restarts[$];
      longint counts[5];
      est_mode = EST_BLIND;
      format   = FORMAT_16QAM;
      spacing  = 32;
      offset   = 0;
      set_bps(16, 1'b1, 16, 1'b1);
      modes_from_plusargs();
      void'($value$plusargs("EVENTS=%d", events));
      void'($value$plusargs("SUPERFRAME=%d", superframe));
      void'($value$plusargs("LAST=%d", last));
      last_pilot = last != 0;
      sf_words = words_at_16(superframe);
      budget = 200000 + longint'(events) * 4 * sf_words;
      trg_channel_set_noise(channel, 26.0);
      note_mode($sformatf(", 26 dB, superframe %0d words, %s pilot turned", sf_words, last_pilot ? "last" : "first"));
      start_modes(lock_value, floor_value);
      await_lock(400 * 256 / lanes, "before the first restart");
      segment_start = symbol_of(stream.words, 0);

      while (placed < events) begin
        restart = (stream.words / sf_words + 2) * sf_words;
        pilot = turned_pilot(restart);
        trg_channel_set_step(channel, pilot, PI / 2);
        trg_channel_set_step(channel, pilot + 1, -PI / 2);

        // the request goes in after the superframe start before the restart word
        wait_sent(restart - sf_words);
        commits = trg_model_commits(model);
        commit_set(1'b0, 1'b0);
        wait_sent(restart + 1);
        clocks(2);
        if (trg_model_commits(model) != commits + 1)
          fail($sformatf("%0d commits instead of one by restart word %0d", trg_model_commits(model) - commits,
                         restart));
        restarts.push_back(restart);
        placed++;
        check_restarts(restarts, 1'b0, counts);
      end
      // the last restart needs its pilot j + 2 sent
      run_words((offset + 2 * spacing) / lanes + 4);
      drain();
      check_restarts(restarts, 1'b1, counts);
      note_channel(0, "stream");
      if (last_pilot)
        notes.push_back($sformatf("%0d restarts, %0d payload symbols checked, %0d not received, turned %0d up to pilot j - 1, %0d up to the last pilot, %0d after it, %0d lock rises",
                                  placed, counts[0], counts[1], counts[2], counts[3], counts[4], lock_rises));
      else
        notes.push_back($sformatf("%0d restarts, %0d payload symbols checked, %0d not received, turned %0d before the first pilot, %0d up to the second, %0d up to the third, %0d lock rises",
                                  placed, counts[0], counts[1], counts[2], counts[3], counts[4], lock_rises));
      if (counts[0] == counts[1])
        fail($sformatf("none of %0d payload symbols around the restarts was received", counts[0]));
      if (counts[2] + counts[3] + counts[4] != 0) begin
        if (last_pilot)
          fail($sformatf("%0d of %0d payload symbols turned before %0d restarts with a turned last pilot (%0d and %0d in the two segments up to it, %0d after it)",
                         counts[2] + counts[3] + counts[4], counts[0], placed, counts[2], counts[3], counts[4]));
        else
          fail($sformatf("%0d of %0d payload symbols turned after %0d restarts with a turned first pilot (%0d before it, %0d and %0d in the next two segments)",
                         counts[2] + counts[3] + counts[4], counts[0], placed, counts[2], counts[3], counts[4]));
      end
    endtask

    virtual task run_extra(output bit known);
      known = 1'b1;
      case (name)
        "slip_random", "slip_counted", "slip_floor_words", "slip_floor_edge": begin
          fork
            watch_ports();
            poll_status();
          join_none
          budget = 100 * longint'(scale) + 100000;
          case (name)
            "slip_random": test_slip_random();
            "slip_counted": test_slip_counted();
            "slip_floor_words": test_slip_floor_words();
            default: test_slip_floor_edge();
          endcase
        end
        "pol_skew": begin
          budget = 100 * longint'(scale) + 100000;
          test_pol_skew();
        end
        "slip_idle": begin
          fork
            watch_ports();
            poll_status();
          join_none
          test_slip_idle();
        end
        "slip_step_edge", "slip_turn_end", "slip_right_payload", "slip_outlived", "slip_lone_step",
            "slip_first_pilot": begin
          fork
            watch_ports();
          join_none
          budget = 100 * longint'(scale) + 100000;
          case (name)
            "slip_step_edge": test_slip_step_edge();
            "slip_turn_end": test_slip_turn_end();
            "slip_right_payload": test_slip_right_payload();
            "slip_lone_step": test_slip_lone_step();
            "slip_first_pilot": test_slip_first_pilot();
            default: test_slip_outlived();
          endcase
        end
        default: super.run_extra(known);
      endcase
    endtask
  endclass

endpackage
