package trg_tests_pkg;
  import trg_dpi_pkg::*;
  import trg_scoreboard_pkg::*;
  import trg_monitor_pkg::*;
  import trg_stream_pkg::*;
  import trg_apb_pkg::*;

  localparam bit [11:0] REG_ID          = 12'h000;
  localparam bit [11:0] REG_CTRL        = 12'h004;
  localparam bit [11:0] REG_STATUS      = 12'h008;
  localparam bit [11:0] REG_FREQ        = 12'h00c;
  localparam bit [11:0] REG_MODE        = 12'h010;
  localparam bit [11:0] REG_BPS         = 12'h014;
  localparam bit [11:0] REG_LFSR_TAPS   = 12'h018;
  localparam bit [11:0] REG_SEED_X      = 12'h01c;
  localparam bit [11:0] REG_SEED_Y      = 12'h020;
  localparam bit [11:0] REG_LOOP        = 12'h024;
  localparam bit [11:0] REG_LOOP_INIT   = 12'h028;
  localparam bit [11:0] REG_LOCK        = 12'h02c;
  localparam bit [11:0] REG_SLIP        = 12'h030;
  localparam bit [11:0] REG_SLIPS_X     = 12'h040;
  localparam bit [11:0] REG_SUPERFRAMES = 12'h054;
  localparam bit [11:0] REG_PILOT_POWER = 12'h060;
  localparam bit [11:0] REG_ERROR_POWER = 12'h064;

  localparam int FORMAT_QPSK = 0;
  localparam int FORMAT_16QAM = 1;
  localparam int FORMAT_64QAM = 2;

  // superframe starts wait this long after a reset and after MODE and
  // LFSR_TAPS writes, well past the start-up after a reset
  localparam int TABLE_CLOCKS = 24;

  class trg_test;
    virtual trg_tb_if vif;
    int               lanes;
    int               latency;
    string            name;
    int               seed;
    int               scale;

    chandle           model;
    chandle           channel;
    chandle           rng;
    chandle           setup;
    trg_scoreboard    board;
    trg_monitor       monitor;
    trg_stream_driver stream;
    trg_apb_driver    apb;

    // shadow set as written
    int               format = FORMAT_16QAM;
    int               est_mode = 0;
    int               spacing = 32;
    int               offset = 0;
    bit               pol_avg = 1'b1;
    bit [31:0]        taps = 32'h4800_0000;
    bit [31:0]        seed_x = 32'h0000_0001;
    bit [31:0]        seed_y = 32'h0000_ace1;
    int               sf_words;

    longint           budget = 100000;
    bit               apb_busy;
    int               apb_waiting;
    bit               reading;
    string            notes[$];

    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      this.vif     = vif;
      this.lanes   = lanes;
      this.latency = latency;
      this.name    = name;
      this.seed    = seed;
      if (!$value$plusargs("WORDS=%d", scale)) scale = 128;
      scale = words_at_16(scale);
      sf_words = words_at_16(16);
      model   = trg_model_new(lanes);
      channel = trg_channel_new(lanes, seed);
      rng     = trg_rng_new(seed);
      setup   = trg_rng_new(seed + 1000);
      board   = new(lanes, latency, name, seed, model, channel);
      monitor = new(vif, board);
      stream  = new(vif, channel, rng, board);
      apb     = new(vif, rng);
    endfunction

    // Below LANES = 16 a run and its superframes keep their LANES = 16 length
    // in symbols. 16 words of 4 lanes hold less than one spacing of 128, so
    // every superframe start would be a restart word and no lock window would
    // close, and 200 words give too few bit errors for a BER figure.
    function int words_at_16(int words);
      return lanes < 16 ? words * 16 / lanes : words;
    endfunction

    task clocks(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    function void fail(string msg);
      show_notes();
      board.fail(msg);
    endfunction

    function void show_notes();
      foreach (notes[i]) $display("NOTE %s: %s", name, notes[i]);
      notes.delete();
    endfunction

    // register access

    // apb_waiting lets a back-to-back reader stand aside for other accesses
    task reg_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
      apb_waiting++;
      while (apb_busy) @(posedge vif.clk);
      apb_waiting--;
      apb_busy = 1'b1;
      apb.write(addr, data, strb);
      apb_busy = 1'b0;
      if (addr == REG_MODE || addr == REG_LFSR_TAPS) tables_written();
    endtask

    task reg_read(bit [11:0] addr, output bit [31:0] data);
      logic [31:0] value;
      apb_waiting++;
      while (apb_busy) @(posedge vif.clk);
      apb_waiting--;
      apb_busy = 1'b1;
      apb.read(addr, value);
      apb_busy = 1'b0;
      data = value;
    endtask

    task reg_check(bit [11:0] addr);
      bit [31:0] data;
      reg_read(addr, data);
    endtask

    function void tables_written();
      longint ready = vif.cycle + TABLE_CLOCKS;
      if (ready > stream.hold_sof_until) stream.hold_sof_until = ready;
    endfunction

    function int spacing_code(int s);
      return s == 32 ? 0 : s == 64 ? 1 : 2;
    endfunction

    function bit [31:0] mode_word();
      return 32'(format & 3) | 32'(est_mode & 3) << 2 | 32'(spacing_code(spacing)) << 4 |
             32'(pol_avg) << 6 | 32'(offset & 127) << 8;
    endfunction

    virtual function void channel_follow();
      trg_channel_set_frame(channel, 1, format, spacing, offset, taps, seed_x, seed_y, sf_words);
    endfunction

    // superframe starts are held back until the commit can be taken, so the
    // channel and the block change framing at the same word
    task commit_set(bit write_seeds = 1'b1, bit follow = 1'b1);
      stream.hold_sof = 1'b1;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_LFSR_TAPS, taps);
      if (write_seeds) begin
        reg_write(REG_SEED_X, seed_x);
        reg_write(REG_SEED_Y, seed_y);
      end
      reg_write(REG_CTRL, 32'h1, 4'h1);
      if (follow) channel_follow();
      stream.hold_sof = 1'b0;
    endtask

    // BPS and LOOP belong to the mode tests
    virtual task write_modes();
    endtask

    task background_reads();
      bit [11:0] list[] = '{REG_ID, REG_CTRL, REG_STATUS, REG_FREQ, REG_MODE, REG_BPS,
                            REG_LFSR_TAPS, REG_LOOP, REG_LOCK, REG_SLIP, REG_PILOT_POWER,
                            REG_ERROR_POWER, REG_SUPERFRAMES, REG_SLIPS_X, 12'h070, 12'h03c};
      forever begin
        clocks(20 + trg_rng_below(rng, 40));
        if (reading && !apb_busy) begin
          if (trg_rng_below(rng, 8) == 0) reg_write(REG_CTRL, 32'h2, 4'h1);
          else reg_check(list[trg_rng_below(rng, list.size())]);
        end
      end
    endtask

    task quiet_register_port();
      reading = 1'b0;
      while (apb_busy) @(posedge vif.clk);
    endtask

    task reset_both(int length);
      vif.rst_n   <= 1'b0;
      vif.presetn <= 1'b0;
      clocks(length);
      vif.rst_n   <= 1'b1;
      vif.presetn <= 1'b1;
      clocks(1);
      tables_written();
    endtask

    task run_words(longint count);
      longint target = stream.words + count;
      while (stream.words < target) @(posedge vif.clk);
    endtask

    task drain();
      quiet_register_port();
      stream.running = 1'b0;
      clocks(latency + 8);
    endtask

    // SLIP and LOCK are written ahead of the set where given. An unframed
    // start leaves the channel unframed and the background reads off.
    task start(bit modes = 1'b0, longint lock = -1, longint floor = -1, bit framed = 1'b1);
      stream.running = 1'b0;
      apb.idle();
      reset_both(4);
      if (floor >= 0) reg_write(REG_SLIP, 32'(floor));
      if (lock >= 0) reg_write(REG_LOCK, 32'(lock));
      if (modes) write_modes();
      commit_set(1'b1, framed);
      stream.running = 1'b1;
      if (framed) reading = 1'b1;
    endtask

    // the active set is back at its defaults after rst_n, so the commit is requested again
    task reset_and_commit(int length);
      stream.hold_sof = 1'b1;
      vif.rst_n <= 1'b0;
      clocks(length);
      vif.rst_n <= 1'b1;
      tables_written();
      reg_write(REG_CTRL, 32'h1, 4'h1);
      stream.hold_sof = 1'b0;
    endtask

    function void check_ber_zero(int point = 0);
      real bits = trg_channel_bits(channel, point);
      real errors = trg_channel_errors(channel, point);
      if (bits <= 0) fail("no payload bit was counted");
      if (errors != 0) fail($sformatf("%0.0f bit errors in %0.0f bits of an unimpaired stream", errors, bits));
      notes.push_back($sformatf("%0.0f payload bits without error", bits));
    endfunction

    // tests

    task test_format();
      real snr[3] = '{12.0, 20.0, 26.0};
      if (!$value$plusargs("FORMAT=%d", format)) format = FORMAT_16QAM;
      trg_channel_set_noise(channel, snr[format]);
      trg_channel_set_phase(channel, 100e3, 5e6, 0.3);
      start();
      run_words(scale);
    endtask

    task test_pilot_lanes();
      if (!$value$plusargs("SPACING=%d", spacing)) spacing = 32;
      if (!$value$plusargs("OFFSET=%d", offset)) offset = spacing - 1;
      trg_channel_set_noise(channel, 30.0);
      trg_channel_set_phase(channel, 100e3, 0.0, 0.0);
      start();
      run_words(scale);
      drain();
      if (board.marks_out == 0) fail("no pilot mark came out");
      notes.push_back($sformatf("%0d pilot marks checked", board.marks_out));
    endtask

    // the carrier crosses +/-pi at lane 100 of the first word and then
    // every 3750 symbols
    task test_phase_wrap();
      real step = 2.0 * 3.14159265358979 * 40e6 / 150e9;
      trg_channel_set_phase(channel, 0.0, 40e6, 3.14159265358979 - 100.0 * step);
      trg_channel_set_point(channel, 0, 2);
      start();
      run_words(scale);
      drain();
      check_ber_zero();
    endtask

    // fixed latency through gaps and stopped traffic
    task test_gaps();
      trg_channel_set_phase(channel, 0.0, 2e6, 0.0);
      start();
      stream.random_gaps(25);
      run_words(scale / 4);
      stream.periodic_gaps(3, 1);
      run_words(scale / 4);
      stream.periodic_gaps(5, 4);
      run_words(scale / 4);
      stream.long_gaps(5, 2 * latency);
      run_words(scale / 4);
      stream.gap_kind = GAP_NONE;
      stream.running = 1'b0;
      clocks(latency + 5);
      stream.running = 1'b1;
      run_words(scale / 8);
      stream.running = 1'b0;
      clocks(3);
      stream.running = 1'b1;
      run_words(scale / 8);
      drain();
      check_ber_zero();
    endtask

    task commit_under_traffic(int new_format, int new_spacing, int new_offset);
      format  = new_format;
      spacing = new_spacing;
      offset  = new_offset;
      commit_set(1'b0);
      run_words(2 * sf_words);
    endtask

    task test_commit_traffic();
      sf_words = words_at_16(8);
      start();
      run_words(sf_words + 3);
      commit_under_traffic(FORMAT_QPSK, 64, 17);
      commit_under_traffic(FORMAT_64QAM, 128, 127);
      commit_under_traffic(FORMAT_16QAM, 32, 31);
      commit_under_traffic(FORMAT_64QAM, 64, 0);
      commit_under_traffic(FORMAT_QPSK, 32, 0);
      drain();
      check_ber_zero();
    endtask

    // traffic past the first superframe, then the register port quiet and
    // the next superframe start held back
    task traffic_before_reset();
      trg_channel_set_phase(channel, 100e3, 0.0, 0.0);
      trg_channel_set_noise(channel, 24.0);
      start();
      run_words(sf_words + 5);
      quiet_register_port();
      stream.hold_sof = 1'b1;
    endtask

    // a datapath reset loads the defaults into the active set and leaves a
    // half-written shadow set and a pending commit alone
    task test_reset_datapath();
      bit [31:0] data;
      traffic_before_reset();

      // half-written set, then the reset, then a read in the first cycle after
      spacing = 64;
      offset = 5;
      taps = 32'hb400_0000;
      seed_x = 32'h0000_1234;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_LFSR_TAPS, taps);
      clocks(3);
      vif.rst_n <= 1'b0;
      clocks(3);
      vif.rst_n <= 1'b1;
      reg_read(REG_MODE, data);
      reg_check(REG_STATUS);
      tables_written();
      reg_write(REG_SEED_X, seed_x);
      reg_write(REG_CTRL, 32'h1, 4'h1);
      channel_follow();
      stream.hold_sof = 1'b0;
      reading = 1'b1;
      run_words(3 * sf_words);

      // a commit pending across the reset is taken at the first superframe after it
      quiet_register_port();
      stream.hold_sof = 1'b1;
      spacing = 128;
      offset = 64;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_CTRL, 32'h1, 4'h1);
      clocks(2);
      vif.rst_n <= 1'b0;
      clocks(1);
      vif.rst_n <= 1'b1;
      reg_check(REG_CTRL);
      reg_check(REG_STATUS);
      tables_written();
      channel_follow();
      stream.hold_sof = 1'b0;
      reading = 1'b1;
      run_words(3 * sf_words);
    endtask

    task test_reset_register();
      bit [31:0] data;
      traffic_before_reset();

      // reset with a pending commit, an access in the first cycle after
      reg_write(REG_SEED_Y, 32'h0bad_5eed);
      reg_write(REG_CTRL, 32'h1, 4'h1);
      vif.presetn <= 1'b0;
      clocks(4);
      vif.presetn <= 1'b1;
      reg_read(REG_SEED_Y, data);
      reg_check(REG_CTRL);
      reg_check(REG_STATUS);
      tables_written();
      stream.hold_sof = 1'b0;
      run_words(sf_words + 3);

      // reset during the access phase of a write
      fork
        reg_write(REG_SEED_X, 32'h0000_7777);
        begin
          clocks(1);
          vif.presetn <= 1'b0;
        end
      join
      clocks(2);
      vif.presetn <= 1'b1;
      reg_check(REG_SEED_X);
      tables_written();
      run_words(sf_words);

      // shadow set is back to the defaults, so write it again before committing
      seed_x = 32'h1;
      seed_y = 32'hace1;
      taps = 32'h4800_0000;
      format = FORMAT_QPSK;
      commit_set();
      reading = 1'b1;
      run_words(3 * sf_words);
    endtask

    // random shadow values with reserved encodings, committed before
    // traffic. Estimation stays pilot only unless +ANY_EST draws it too, so
    // that the random BPS, LOCK and SLIP values act on the output.
    task test_random_regs();
      bit [31:0] value;
      apb.idle();
      stream.running = 1'b0;
      reset_both(3);
      stream.hold_sof = 1'b1;
      format   = trg_rng_below(setup, 4);
      spacing  = 32 << trg_rng_below(setup, 3);
      offset   = trg_rng_below(setup, 128);
      pol_avg  = trg_rng_below(setup, 2) != 0;
      if ($test$plusargs("ANY_EST")) est_mode = trg_rng_below(setup, 4);
      taps     = trg_rng_u32(setup) | 32'h8000_0000;
      seed_x   = trg_rng_u32(setup);
      seed_y   = trg_rng_u32(setup);
      value    = trg_rng_u32(setup);
      reg_write(REG_MODE, mode_word() | (value & 32'hffff_8080));
      if (trg_rng_below(setup, 4) == 0) begin
        // a reserved spacing acts as 128
        reg_write(REG_MODE, mode_word() | 32'h30, 4'h1);
        spacing = 128;
      end
      reg_write(REG_BPS, trg_rng_u32(setup), 4'(trg_rng_u32(setup)));
      reg_write(REG_LFSR_TAPS, taps);
      reg_write(REG_SEED_X, seed_x);
      reg_write(REG_SEED_Y, seed_y);
      reg_write(REG_LOOP, trg_rng_u32(setup), 4'(trg_rng_u32(setup)));
      reg_write(REG_LOOP_INIT, trg_rng_u32(setup), 4'(trg_rng_u32(setup)));
      reg_write(REG_LOCK, trg_rng_u32(setup), 4'(trg_rng_u32(setup)));
      reg_write(REG_SLIP, trg_rng_u32(setup), 4'(trg_rng_u32(setup)));
      reg_write(REG_STATUS, trg_rng_u32(setup));
      for (int a = 0; a < 'h70; a += 4) reg_check(12'(a));
      reg_write(REG_CTRL, 32'h1, 4'h1);
      sf_words = words_at_16(4 + trg_rng_below(setup, 20));
      channel_follow();
      trg_channel_set_noise(channel, 25.0);
      trg_channel_set_phase(channel, 100e3, 1e6, 1.0);
      stream.hold_sof = 1'b0;
      stream.running = 1'b1;
      reading = 1'b1;
      $display("NOTE %s: MODE %h, format %0d est %0d spacing %0d offset %0d taps %h superframe %0d words",
               name, mode_word(), format, est_mode, spacing, offset, taps, sf_words);
      run_words(scale);
    endtask

    // long runs at every spacing with non-default taps, so wrong jump tables
    // would give wrong pilot codes
    task test_lfsr_jump();
      taps = 32'h8020_0003;
      seed_x = trg_rng_u32(setup) | 1;
      seed_y = trg_rng_u32(setup) | 2;
      sf_words = words_at_16(40);
      start();
      run_words(2 * sf_words);
      commit_under_traffic(FORMAT_16QAM, 64, 63);
      run_words(sf_words);
      commit_under_traffic(FORMAT_16QAM, 128, 1);
      run_words(sf_words);
      drain();
      check_ber_zero();
    endtask

    // known pilots reach the output unchanged with their marks, and the
    // pilot and error powers see them
    task test_pilot_values();
      bit [31:0] pilot_power;
      bit [31:0] error_power;
      sf_words = words_at_16(16);
      board.check_pilots = 1'b1;
      start();
      run_words(4 * sf_words);
      commit_under_traffic(FORMAT_64QAM, 128, 127);
      // a lock window of 64 pilot positions has to close at S = 128
      run_words(64 * 128 / lanes * 3 / 2 + 2 * sf_words);
      quiet_register_port();
      reg_read(REG_PILOT_POWER, pilot_power);
      reg_read(REG_ERROR_POWER, error_power);
      // default window of 64 pilot positions, two pilots of 2 x 36^2 each
      if (pilot_power != 64 * 2 * 2592 || error_power != 0)
        fail($sformatf("pilot power %0d error power %0d, expected %0d and 0", pilot_power,
                       error_power, 64 * 2 * 2592));
      drain();
      if (board.pilot_words == 0) fail("no pilot word was checked");
      notes.push_back($sformatf("%0d words checked for pilot values", board.pilot_words));
      check_ber_zero();
    endtask

    // every phase of the circle is derotated; in pilot only mode the fine
    // index is always 16
    task test_rotation_table();
      trg_channel_set_phase(channel, 1e6, 150e6, 0.0);
      trg_channel_set_noise(channel, 22.0);
      start();
      run_words(scale);
    endtask

    // BER against AWGN theory at one SNR. The limit applies to the SNR
    // penalty; unless strict, three standard deviations of the measured
    // penalty are added, from the error count taken as Poisson with every
    // error counted twice (errors of one symbol or one estimate come together)
    // and the slope of the theory curve.
    function void check_awgn(int point, int fmt, real snr, real limit, bit strict, string what);
      real bits = trg_channel_bits(channel, point);
      real errors = trg_channel_errors(channel, point);
      real ber;
      real slope;
      real spread;
      real penalty;
      real allowance;
      if (bits < 2e4 || errors < 100) begin
        fail($sformatf("%s: %0.0f errors in %0.0f bits are too few for a BER figure", what, errors, bits));
        return;
      end
      ber = errors / bits;
      slope = ($ln(trg_ber_theory(fmt, snr - 0.05)) - $ln(trg_ber_theory(fmt, snr + 0.05))) / 0.1;
      spread = $sqrt(2.0 / errors) / slope;
      penalty = snr - trg_snr_for_ber(fmt, ber);
      allowance = strict ? 0.0 : 3.0 * spread;
      notes.push_back($sformatf(
          "%s: SNR %0.2f dB BER %0.4e theory %0.4e penalty %0.3f dB (sigma %0.3f dB) over %0.0f bits, limit %0.3f dB",
          what, snr, ber, trg_ber_theory(fmt, snr), penalty, spread, bits, limit + allowance));
      $display("TABLE awgn %-24s format %0d SNR %6.2f dB BER %0.4e theory %0.4e penalty %6.3f dB sigma %0.3f dB symbols %0.0f",
               what, fmt, snr, ber, trg_ber_theory(fmt, snr), penalty, spread,
               bits / (2 * (fmt + 1)));
      if (penalty > limit + allowance)
        fail($sformatf("%s: SNR penalty %0.3f dB against AWGN theory, limit %0.3f dB", what, penalty,
                       limit + allowance));
      if (penalty < -3.0 * spread - 0.05)
        fail($sformatf("%s: BER %0.4e is better than AWGN theory by %0.3f dB", what, ber, -penalty));
    endfunction

    // 16QAM without phase noise against AWGN theory
    task test_ber_awgn();
      real snr = 14.0;
      void'($value$plusargs("SNR=%f", snr));
      trg_channel_set_noise(channel, snr);
      trg_channel_set_point(channel, 0, 4);
      start();
      run_words(scale);
      drain();
      check_awgn(0, FORMAT_16QAM, snr, 0.3, $test$plusargs("STRICT"), "16QAM pilot only");
    endtask

    // RSNR cost at BER 1e-2, DP-16QAM, 100 kHz, S = 32, no dispersion
    task test_rsnr();
      real points[] = '{13.5, 14.0, 14.5, 15.0, 15.5};
      real required;
      real cost;
      real linewidth = 100e3;
      real dispersion = 0.0;
      void'($value$plusargs("LINEWIDTH=%f", linewidth));
      void'($value$plusargs("CD=%f", dispersion));
      trg_channel_set_phase(channel, linewidth, 0.0, 0.0);
      trg_channel_set_dispersion(channel, dispersion);
      trg_channel_set_noise(channel, points[0]);
      trg_channel_set_point(channel, 0, 8);
      start();
      // register reads are checked by the regression, not by the measurement
      quiet_register_port();
      foreach (points[k]) begin
        trg_channel_set_noise(channel, points[k]);
        trg_channel_set_point(channel, k, 8);
        run_words(scale + 8);
      end
      drain();
      foreach (points[k])
        notes.push_back($sformatf("SNR %0.2f dB BER %0.4e theory %0.4e bits %0.0f slips %0.0f",
                                  points[k], trg_channel_errors(channel, k) / trg_channel_bits(channel, k),
                                  trg_ber_theory(FORMAT_16QAM, points[k]),
                                  trg_channel_bits(channel, k), trg_channel_slips(channel, k)));
      required = trg_channel_required_snr(channel, points.size(), 1e-2);
      if (required < 0) fail("the measured points do not bracket BER 1e-2");
      cost = required - trg_snr_for_ber(FORMAT_16QAM, 1e-2);
      notes.push_back($sformatf("RSNR %0.3f dB, theory %0.3f dB, cost %0.3f dB (target 0.3 dB)",
                                required, trg_snr_for_ber(FORMAT_16QAM, 1e-2), cost));
      if (cost > 0.3) fail($sformatf("RSNR cost %0.3f dB above the 0.3 dB target", cost));
    endtask

    // tests of the estimation modes and of the register file live in their own classes
    virtual task run_extra(output bit known);
      known = 1'b0;
    endtask

    task run();
      fork
        monitor.run();
        stream.run();
        background_reads();
        watchdog();
      join_none
      budget = 40 * longint'(scale) + 20000;
      case (name)
        "format":        test_format();
        "pilot_lanes":   test_pilot_lanes();
        "phase_wrap":    test_phase_wrap();
        "gaps":          test_gaps();
        "commit_traffic": test_commit_traffic();
        "reset_datapath": test_reset_datapath();
        "reset_register": test_reset_register();
        "random_regs":   test_random_regs();
        "lfsr_jump":     test_lfsr_jump();
        "pilot_values":  test_pilot_values();
        "rotation_table": test_rotation_table();
        "ber_awgn":      test_ber_awgn();
        "rsnr":          test_rsnr();
        default: begin
          bit known;
          run_extra(known);
          if (!known) fail($sformatf("unknown test %s", name));
        end
      endcase
      drain();
      board.finish();
      show_notes();
      $display("PASS %s seed %0d: %0d words in, %0d out, %0d reads, %0d writes, %0d cycles", name,
               seed, board.words_in, board.words_out, board.reads, board.writes, board.cycle);
    endtask

    task watchdog();
      forever begin
        @(posedge vif.clk);
        if (vif.cycle > budget) fail($sformatf("cycle budget of %0d exceeded", budget));
      end
    endtask
  endclass

endpackage
