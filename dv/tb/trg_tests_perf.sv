package trg_tests_perf_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_regs_pkg::*;
  import trg_tests_modes_pkg::*;
  import trg_stream_pkg::*;

  import "DPI-C" function chandle trg_dmodel_new(int lanes);
  import "DPI-C" function void trg_dmodel_edge(
    chandle model, int rst_n, int presetn, int in_valid, int in_sof, input data_t in_data,
    int apb_write, int apb_addr, int unsigned apb_wdata, int apb_strb);
  import "DPI-C" function int trg_dmodel_pop(
    chandle model, output real out_sym[4*MAX_LANES], output pilot_t out_pilot, output int out_sof);

  localparam int K_FO = 24;
  localparam real TOLERANCE_HZ = 0.2e6;

  // WIN_LOG2 3, ERR_SHIFT 2, LOSS_RUN 2, LOCK_RUN 2
  localparam bit [31:0] SHORT_LOCK = 32'h0002_0223;

  class trg_perf_test extends trg_mode_test;
    // double-precision model, fed from a second channel with the same seed
    chandle dmodel;
    chandle twin;
    int     twin_index[$];
    real    twin_sym[4*MAX_LANES];

    // independent latency record
    longint in_cycles[$];
    int     latency_min;
    int     latency_max;
    longint valid_in;
    longint valid_out;

    bit     freq_reading;
    bit     power_reading;
    bit [31:0] pilot_power_seen;
    longint power_change = -1;
    string  acquisitions[$];

    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    // channel settings. The second channel generates each word half a clock
    // after the first, so a setting reaches it only from the word that the
    // first channel generates next.
    typedef struct {
      longint word;
      int     kind;
      real    value[3];
      int     number[2];
    } setting_t;
    setting_t settings[$];

    function void later(int kind, real a = 0.0, real b = 0.0, real c = 0.0, int i = 0, int j = 0);
      if (twin != null) settings.push_back('{stream.words, kind, '{a, b, c}, '{i, j}});
    endfunction

    function void twin_settle(longint word);
      while (settings.size() > 0 && settings[0].word <= word) begin
        setting_t s = settings.pop_front();
        case (s.kind)
          0: trg_channel_set_noise(twin, s.value[0]);
          1: trg_channel_set_phase(twin, s.value[0], s.value[1], s.value[2]);
          2: trg_channel_set_point(twin, s.number[0], s.number[1]);
          3: trg_channel_set_dispersion(twin, s.value[0]);
          default: trg_channel_set_frame(twin, 1, format, spacing, offset, taps, seed_x, seed_y, sf_words);
        endcase
      end
    endfunction

    function void set_noise(real snr);
      trg_channel_set_noise(channel, snr);
      later(0, snr);
    endfunction

    function void set_phase(real linewidth, real hz, real phase0);
      trg_channel_set_phase(channel, linewidth, hz, phase0);
      later(1, linewidth, hz, phase0);
    endfunction

    function void set_dispersion(real cd);
      trg_channel_set_dispersion(channel, cd);
      later(3, cd);
    endfunction

    function void set_point(int point, int skip);
      trg_channel_set_point(channel, point, skip);
      later(2, 0.0, 0.0, 0.0, point, skip);
    endfunction

    // framing settings are not changed while the double path runs
    virtual function void channel_follow();
      super.channel_follow();
      later(4);
    endfunction

    // double-precision path

    function void double_path();
      dmodel = trg_dmodel_new(lanes);
      twin = trg_channel_new(lanes, seed);
    endfunction

    // the output is floored onto the integer grid, which keeps every
    // decision of the demapper because its thresholds are integers
    function data_t pack_double();
      data_t data = '0;
      for (int k = 0; k < 2 * lanes; k++)
        for (int c = 0; c < 2; c++) begin
          real v = $floor(twin_sym[2*k+c]);
          int  component = v > 127.0 ? 127 : v < -128.0 ? -128 : int'(v);
          data[k*16+c*8+:8] = 8'(component);
        end
      return data;
    endfunction

    task twin_run();
      data_t  data;
      pilot_t pilot;
      int     sof;
      int     index;
      bit     apb_write;
      data_t  mask = '0;
      for (int i = 0; i < 2 * lanes * 16; i++) mask[i] = 1'b1;
      forever begin
        @(negedge vif.clk);
        if (vif.in_valid && vif.in_index >= 0) begin
          twin_settle(vif.in_index);
          index = trg_channel_next(twin, data, sof, pilot);
          if (index != vif.in_index || ((data ^ vif.in_data) & mask) != '0)
            fail($sformatf("second channel word %0d differs from word %0d sent", index, vif.in_index));
        end
        apb_write = vif.psel && vif.penable && vif.presetn && vif.pwrite && vif.pready === 1'b1;
        trg_dmodel_edge(dmodel, vif.rst_n, vif.presetn, vif.in_valid, vif.in_sof, vif.in_data,
                        apb_write, int'(vif.paddr), vif.pwdata, int'(vif.pstrb));
        if (!vif.rst_n) twin_index.delete();
        else if (vif.in_valid) twin_index.push_back(vif.in_index);
        while (trg_dmodel_pop(dmodel, twin_sym, pilot, sof) != 0) begin
          if (twin_index.size() == 0) fail("the double model gave a word that was not sent");
          index = twin_index.pop_front();
          if (index >= 0) void'(trg_channel_receive(twin, index, pack_double()));
        end
      end
    endtask

    // latency of every word, measured at the ports
    task latency_run();
      latency_min = 1 << 30;
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          in_cycles.delete();
        end else begin
          if (vif.out_valid === 1'b1) begin
            int delay;
            if (in_cycles.size() == 0) fail("a word left that had not entered");
            delay = int'(vif.cycle - in_cycles.pop_front());
            if (delay < latency_min) latency_min = delay;
            if (delay > latency_max) latency_max = delay;
            valid_out++;
          end
          if (vif.in_valid) begin
            in_cycles.push_back(vif.cycle);
            valid_in++;
          end
        end
      end
    endtask

    // register readers

    task freq_reader();
      bit [31:0] value;
      forever begin
        if (freq_reading && reading && apb_waiting == 0) reg_read(REG_FREQ, value);
        else @(posedge vif.clk);
      end
    endtask

    // notes the cycle of every change of PILOT_POWER that it reads
    task power_reader();
      bit [31:0] value;
      forever begin
        if (power_reading && reading && apb_waiting == 0) begin
          reg_read(REG_PILOT_POWER, value);
          if (value != pilot_power_seen) power_change = vif.cycle;
          pilot_power_seen = value;
          reg_read(REG_ERROR_POWER, value);
        end else begin
          @(posedge vif.clk);
        end
      end
    endtask

    function real units(real hz);
      return hz / BAUD * 16777216.0;
    endfunction

    function real clamped(real value);
      return value > FMAX ? FMAX : value < -FMAX ? -FMAX : value;
    endfunction

    function real magnitude(real value);
      return value < 0.0 ? -value : value;
    endfunction

    // frequency loop

    task freq_mean(longint words, output real mean);
      bit [31:0] value;
      real sum = 0.0;
      int reads = 0;
      longint stop = stream.words + words;
      while (stream.words < stop || reads == 0) begin
        reg_read(REG_FREQ, value);
        sum += real'(signed'(value));
        reads++;
      end
      mean = sum / reads;
    endtask

    // holds an offset and reads FREQ in blocks of 32 words. Acquisition is
    // the end of the first block whose mean lies within the tolerance; the
    // mean over the last 256 words must lie within it.
    task hold_offset(real hz, longint words, string what);
      real target = clamped(units(hz));
      real tolerance = units(TOLERANCE_HZ);
      real block[$];
      real mean;
      real last = 0.0;
      longint acquired = -1;
      longint blocks = (words < 256 ? 256 : words) / 32;
      for (longint b = 0; b < blocks; b++) begin
        freq_mean(32, mean);
        block.push_back(mean);
        if (acquired < 0 && magnitude(mean - target) <= tolerance) acquired = 32 * (b + 1);
      end
      for (int b = 0; b < 8; b++) last += block[block.size()-1-b] / 8.0;
      notes.push_back($sformatf("%s: FREQ mean %0.1f (%0.3f MHz) against %0.1f, acquired after %0d words",
                                what, last, last * BAUD / 16777216.0 / 1e6, target, acquired));
      acquisitions.push_back($sformatf("%-28s %8.1f MHz %8d words", what, hz / 1e6, acquired));
      if (magnitude(last - target) > tolerance)
        fail($sformatf("%s: FREQ mean %0.1f over the last 256 words is %0.1f from the offset (%0.1f allowed)",
                       what, last, last - target, tolerance));
    endtask

    // In steady state the integrator climbs the ramp's r units per word only
    // with a frequency error of r * 2^GAIN_I times the words per slope error
    // (S / LANES when LANES is below S), and a loop this slow next to K_FO
    // approaches that lag from below, so it bounds the lag of every 64-word
    // mean, with the tolerance added for noise.
    task ramp(real from, real to, int words, string what);
      real rate = (units(to) - units(from)) / words;
      real tolerance = units(TOLERANCE_HZ);
      real steady = magnitude(rate) * (1 << gain_i) * (spacing > lanes ? spacing / lanes : 1);
      real bound = steady + tolerance;
      real worst = 0.0;
      longint first = stream.words;
      fork
        for (int w = 1; w <= words; w++) begin
          set_phase(0.0, from + (to - from) * w / words, 0.0);
          run_words(1);
        end
        for (int b = 0; b < words / 64; b++) begin
          real mean;
          real lag;
          longint begin_words = stream.words;
          freq_mean(64, mean);
          lag = (clamped(units(from) + rate * ((begin_words + stream.words) / 2.0 - first)) - mean) *
                (rate < 0.0 ? -1.0 : 1.0);
          if (lag > worst) worst = lag;
          if (lag > bound || lag < -tolerance)
            fail($sformatf("%s: lag %0.1f at word %0d outside -%0.1f to %0.1f", what, lag,
                           stream.words - first, tolerance, bound));
        end
      join
      notes.push_back($sformatf("%s: %0.2f units per word, largest lag %0.1f, steady-state lag %0.1f",
                                what, rate, worst, steady));
    endtask

    // steps to +/-100 and +/-200 MHz with phase noise off at 20 dB
    task test_loop_step();
      real plan[] = '{100e6, -100e6, 200e6, -200e6};
      choose_mode(EST_PILOT);
      set_noise(20.0);
      set_phase(0.0, 0.0, 0.4);
      note_mode();
      start_modes();
      hold_offset(0.0, 512, "start");
      foreach (plan[k]) begin
        set_phase(0.0, plan[k], 0.0);
        hold_offset(plan[k], scale, $sformatf("step to %0.0f MHz", plan[k] / 1e6));
      end
      report_acquisition();
    endtask

    task test_loop_ramp();
      int ramp_words = 4096;
      choose_mode(EST_PILOT);
      void'($value$plusargs("RAMP=%d", ramp_words));
      set_noise(20.0);
      set_phase(0.0, 0.0, 0.4);
      note_mode();
      start_modes();
      hold_offset(0.0, 512, "start");
      ramp(0.0, 200e6, ramp_words, "ramp to 200 MHz");
      hold_offset(200e6, scale, "after the ramp to 200 MHz");
      ramp(200e6, -200e6, 2 * ramp_words, "ramp to -200 MHz");
      hold_offset(-200e6, scale, "after the ramp to -200 MHz");
      report_acquisition();
    endtask

    // restarts after commits that disable and enable the loop, a spacing
    // commit with the loop running, and a datapath reset
    task test_loop_restart();
      bit [31:0] value;
      real hz = 100e6;
      spacing = 64;
      choose_mode(EST_PILOT);
      void'($value$plusargs("HZ=%f", hz));
      set_noise(20.0);
      set_phase(0.0, hz, 0.4);
      note_mode();
      start_modes();
      hold_offset(hz, scale, "first acquisition");

      loop_enable = 1'b0;
      loop_init = increment_of(-50e6);
      commit_modes(1'b0);
      run_words(K_FO + 2 * sf_words);
      reg_read(REG_FREQ, value);
      if (signed'(value) != loop_init)
        fail($sformatf("FREQ %0d with the loop disabled, LOOP_INIT %0d", signed'(value), loop_init));

      loop_enable = 1'b1;
      loop_init = 0;
      commit_modes(1'b0);
      hold_offset(hz, scale, "enabled again");

      spacing = spacing == 128 ? 32 : 128;
      commit_modes(1'b0);
      hold_offset(hz, 512, "spacing commit");

      quiet_register_port();
      reset_and_commit(3);
      reading = 1'b1;
      hold_offset(hz, scale, "after a datapath reset");
      report_acquisition();
    endtask

    function void report_acquisition();
      foreach (acquisitions[k])
        $display("TABLE acquisition %-24s %s", $sformatf("%s S=%0d est=%0d", name, spacing, est_mode),
                 acquisitions[k]);
    endfunction

    // The loop locks away from LOOP_INIT, then noise-only input takes the
    // lock away; each run of bad windows reinitializes the loop while it
    // integrates noise, and FREQ is read throughout.
    task test_loop_reinit();
      real hz = 150e6;
      real freq;
      longint limit;
      choose_mode(EST_PILOT);
      gain_p = 4;
      gain_i = 7;
      loop_init = increment_of(hz);
      set_noise(20.0);
      set_phase(0.0, hz, 0.4);
      start_modes(SHORT_LOCK);
      freq_reading = 1'b1;
      await_lock(sf_words + 16 * words_per_window(3) + 2 * latency, "with the signal");

      loop_init = 0;
      commit_modes(1'b0);
      run_words(2 * sf_words);
      freq = real'(signed'(trg_model_read(model, int'(REG_FREQ))));
      if (freq < units(hz) / 2.0) fail($sformatf("FREQ %0.0f before the noise, loop not near %0.0f", freq, units(hz)));

      trg_channel_set_signal(channel, 0.0);
      limit = stream.words + 8 * words_per_window(3) + 4 * latency;
      while (locked_out && stream.words < limit) @(negedge vif.clk);
      if (locked_out) fail("lock held through noise-only input");
      run_words(2 * (2 * words_per_window(3) + latency + 16));

      // the proportional path swings FREQ widely on noise, so the model's
      // value is averaged over 64 words
      freq = 0.0;
      for (int w = 0; w < 64; w++) begin
        run_words(1);
        freq += real'(signed'(trg_model_read(model, int'(REG_FREQ)))) / 64.0;
      end
      notes.push_back($sformatf("mean FREQ %0.0f after the reinitializations, %0.0f before", freq, units(hz)));
      if (magnitude(freq) > units(hz) / 2.0) fail("no loop reinitialization in the model");

      trg_channel_set_signal(channel, 1.0);
      run_words(4 * sf_words);
    endtask

    // smallest window of at least 8 words
    function bit [31:0] lock_of_8_words();
      int k = 3;
      while (words_per_window(k) < 8) k++;
      return (SHORT_LOCK & ~32'hf) | 32'(k);
    endfunction

    // Datapath resets of one to three clocks, each followed by a commit; the
    // power registers are read back to back from the reset through the first
    // windows after it. A reset is placed a few clocks after a window close
    // has been seen, unless +ANY_PHASE, so that no close is due while it is
    // asserted.
    task test_power_reset();
      bit any_phase = $test$plusargs("ANY_PHASE");
      bit [31:0] lock = lock_of_8_words();
      int window_words = words_per_window(int'(lock & 32'hf));
      set_noise(18.0);
      set_phase(100e3, 1e6, 0.4);
      start_modes(lock);
      run_words(2 * sf_words);
      power_reading = 1'b1;
      for (int k = 0; k < 6; k++) begin
        if (any_phase) begin
          clocks(1 + trg_rng_below(setup, 2 * spacing / lanes + 3));
        end else begin
          longint seen = power_change;
          longint limit = stream.words + 4 * window_words;
          while (power_change == seen && stream.words < limit) @(posedge vif.clk);
          if (power_change == seen) fail("no window close seen");
          clocks(trg_rng_below(setup, 3));
        end
        $display("NOTE %s: reset of %0d clocks at cycle %0d", name, 1 + k % 3, vif.cycle);
        reset_and_commit(1 + k % 3);
        run_words(sf_words + 3 * window_words + 2 * latency);
      end
      power_reading = 1'b0;
    endtask

    // BER with phase noise off at the SNR of BER 1e-2
    task test_awgn();
      real snr;
      real limit = 0.3;
      choose_mode(EST_PILOT);
      snr = trg_snr_for_ber(format, 1e-2);
      void'($value$plusargs("SNR=%f", snr));
      void'($value$plusargs("LIMIT=%f", limit));
      set_noise(snr);
      set_phase(0.0, 0.0, 0.5);
      set_point(0, 2 * sf_words);
      start_modes();
      run_words(scale + 2 * sf_words);
      drain();
      check_awgn(0, format, snr, limit, $test$plusargs("STRICT"),
                 $sformatf("%s est %0d", format == 0 ? "QPSK" : format == 1 ? "16QAM" : "64QAM", est_mode));
    endtask

    // SNR sweep low + k step, one measurement point each, with the double
    // model beside the block on +DOUBLE; the arguments hold the defaults
    task rsnr_sweep(inout real low, inout real step, inout int count, inout real linewidth,
                    inout real dispersion);
      void'($value$plusargs("LINEWIDTH=%f", linewidth));
      void'($value$plusargs("CD=%f", dispersion));
      void'($value$plusargs("SNR_LOW=%f", low));
      void'($value$plusargs("SNR_STEP=%f", step));
      void'($value$plusargs("POINTS=%d", count));
      if ($test$plusargs("DOUBLE")) begin
        double_path();
        fork
          twin_run();
        join_none
      end
      set_phase(linewidth, 0.0, 0.0);
      set_dispersion(dispersion);
      set_noise(low);
      set_point(0, 8);
      start_modes();
      quiet_register_port();
      for (int k = 0; k < count; k++) begin
        set_noise(low + k * step);
        set_point(k, 8);
        run_words(scale + 8);
      end
      drain();
      if (twin != null && twin_index.size() != 0)
        fail($sformatf("the double model holds %0d words after the stream", twin_index.size()));
    endtask

    // table lines of a sweep, with the double model figures when it runs
    function void show_rsnr(real low, real step, int count, real linewidth, real dispersion,
                            real value, real theory, real double_value);
      for (int k = 0; k < count; k++)
        $display("TABLE rsnr %-8s LW %8.0f Hz CD %6.0f ps/nm SNR %6.2f dB BER rtl %0.4e double %0.4e theory %0.4e bits %0.0f slips %0.0f",
                 name, linewidth, dispersion, low + k * step,
                 trg_channel_errors(channel, k) / trg_channel_bits(channel, k),
                 twin == null ? -1.0 : trg_channel_errors(twin, k) / trg_channel_bits(twin, k),
                 trg_ber_theory(format, low + k * step), trg_channel_bits(channel, k),
                 trg_channel_slips(channel, k));
      $display("TABLE rsnr-summary LW %8.0f Hz CD %6.0f ps/nm est %0d: RSNR rtl %0.3f dB theory %0.3f dB cost %0.3f dB%s",
               linewidth, dispersion, est_mode, value, theory, value - theory,
               twin == null ? "" : $sformatf(", double %0.3f dB quantization loss %0.3f dB", double_value,
                                             value - double_value));
    endfunction

    // RSNR at BER 1e-2 of the block and, with +DOUBLE, of the double model
    task test_rsnr_cost();
      real low = 13.5;
      real step = 0.5;
      int count = 5;
      real linewidth = 100e3;
      real dispersion = 0.0;
      real theory;
      real required;
      real required_double = -1.0;
      choose_mode(EST_PILOT);
      rsnr_sweep(low, step, count, linewidth, dispersion);

      theory = trg_snr_for_ber(format, 1e-2);
      required = trg_channel_required_snr(channel, count, 1e-2);
      if (twin != null) required_double = trg_channel_required_snr(twin, count, 1e-2);
      show_rsnr(low, step, count, linewidth, dispersion, required, theory, required_double);
      if (required < 0.0) fail("the points do not bracket BER 1e-2 for the block");
      if (twin != null && required_double < 0.0) fail("the points do not bracket BER 1e-2 for the double model");
      if ($test$plusargs("COST") && required - theory > 0.3)
        fail($sformatf("RSNR cost %0.3f dB above 0.3 dB", required - theory));
      if (twin != null && required - required_double > 0.15)
        fail($sformatf("quantization loss %0.3f dB above 0.15 dB", required - required_double));
    endtask

    // slips at 8 dB and 1 MHz, one averaging mode per run
    task test_slip_count();
      bit [31:0] value[6];
      real snr = 8.0;
      choose_mode(EST_BLIND);
      void'($value$plusargs("SNR=%f", snr));
      set_noise(snr);
      set_phase(1e6, 0.0, 0.0);
      set_point(0, 2 * sf_words);
      start_modes();
      run_words(2 * sf_words);
      reg_write(REG_CTRL, 32'h4, 4'h1);
      run_words(scale);
      quiet_register_port();
      reading = 1'b1;
      read_counters(value);
      drain();
      if (trg_channel_bits(channel, 0) == 0) fail("no payload bit was counted");
      $display("TABLE slips format %0d est %0d %-7s W %2d %-5s SNR %0.1f dB LW 1 MHz: slips %0d/%0d corrected %0d/%0d losses %0d, detector slips %0.0f turned %0.0f outlived %0.0f, BER %0.4e over %0.0f bits",
               format, est_mode, sliding ? "sliding" : "block", window, joint ? "joint" : "pol", snr,
               value[0], value[1], value[2], value[3], value[4], trg_channel_slips(channel, 0),
               trg_channel_turned(channel, 0), trg_channel_outlived(channel, 0),
               trg_channel_errors(channel, 0) / trg_channel_bits(channel, 0), trg_channel_bits(channel, 0));
    endtask

    // full-rate traffic through commits of format, spacing and, with
    // +MODES, estimation mode; latency measured on every word
    task test_throughput();
      int formats[] = '{FORMAT_QPSK, FORMAT_64QAM, FORMAT_16QAM};
      int spacings[] = '{64, 128, 32};
      int modes[] = '{EST_PILOT};
      if ($test$plusargs("MODES")) modes = '{EST_BPS, EST_BLIND, EST_PILOT};
      fork
        latency_run();
      join_none
      set_noise(20.0);
      set_phase(100e3, 1e6, 0.0);
      start_modes();
      run_words(2 * sf_words);
      foreach (modes[m])
        foreach (formats[f]) begin
          longint words_before = valid_in;
          latency_min = 1 << 30;
          latency_max = 0;
          est_mode = modes[m];
          format = formats[f];
          spacing = spacings[f];
          commit_modes(1'b0);
          // long enough for words of the new mode to come out
          run_words(sf_words + latency + scale / 8);
          $display("TABLE throughput est %0d format %0d S %3d: %0d words of %0d symbols, latency %0d to %0d clocks",
                   est_mode, format, spacing, valid_in - words_before, 2 * lanes, latency_min, latency_max);
          if (latency_min != latency || latency_max != latency)
            fail($sformatf("latency %0d to %0d clocks, %0d expected", latency_min, latency_max, latency));
        end
      drain();
      if (valid_out != valid_in) fail($sformatf("%0d words in, %0d out", valid_in, valid_out));
      if (latency_min != latency || latency_max != latency)
        fail($sformatf("latency %0d to %0d clocks in the drain, %0d expected", latency_min, latency_max, latency));
      if (lanes == 256 && latency > 32) fail($sformatf("latency %0d clocks above 32", latency));
    endtask

    virtual task run_extra(output bit known);
      known = 1'b1;
      case (name)
        "loop_step", "loop_ramp", "loop_restart", "loop_reinit", "power_reset", "awgn",
        "rsnr_cost", "slip_count", "throughput": ;
        default: begin
          super.run_extra(known);
          return;
        end
      endcase
      fork
        watch_ports();
        freq_reader();
        power_reader();
      join_none
      budget = 64 * longint'(scale) + 400000;
      case (name)
        "loop_step":    test_loop_step();
        "loop_ramp":    test_loop_ramp();
        "loop_restart": test_loop_restart();
        "loop_reinit":  test_loop_reinit();
        "power_reset":  test_power_reset();
        "awgn":         test_awgn();
        "rsnr_cost":    test_rsnr_cost();
        "slip_count":   test_slip_count();
        "throughput":   test_throughput();
        default: ;
      endcase
    endtask
  endclass

endpackage
