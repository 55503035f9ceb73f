package trg_tests_regs_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;

  // macros of include/trg_cpe_regs.h, by name without the TRG_CPE_ prefix
  import "DPI-C" function int trg_header(string name, output int unsigned value);

  typedef enum int {
    FILL_ZERO,
    FILL_NOISE
  } fill_e;

  typedef string names_t[$];

  class trg_reg_test extends trg_test;
    localparam int K_FLAG = 8;

    // what the watcher saw at the falling edges
    longint    valid_words;
    longint    lock_words;
    bit        lock_now;
    int        sof_writes;
    longint    edges_seen;
    longint    sof_edge = -1;
    longint    write_edge = -1;
    bit [11:0] write_addr;
    bit [31:0] write_data;

    string     counter_names[6] = '{"SLIPS_X", "SLIPS_Y", "CORR_X", "CORR_Y", "LOSSES", "SUPERFRAMES"};

    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    // header

    function bit [31:0] hdr(string name);
      int unsigned value;
      if (trg_header(name, value) == 0) fail($sformatf("include/trg_cpe_regs.h has no TRG_CPE_%s", name));
      return value;
    endfunction

    function bit [11:0] offset_of(string reg_name);
      return 12'(hdr(reg_name));
    endfunction

    function bit [31:0] mask(string field);
      return hdr({field, "_MASK"});
    endfunction

    function bit [31:0] prep(string field, bit [31:0] value);
      return (value << hdr({field, "_SHIFT"})) & mask(field);
    endfunction

    function bit [31:0] field(string name, bit [31:0] word);
      return (word & mask(name)) >> hdr({name, "_SHIFT"});
    endfunction

    function names_t fields_of(string reg_name);
      names_t list;
      case (reg_name)
        "MODE": list = '{"MODE_FORMAT", "MODE_EST_MODE", "MODE_SPACING", "MODE_POL_AVG", "MODE_OFFSET"};
        "BPS": list = '{"BPS_PHASES", "BPS_SLIDING", "BPS_WINDOW", "BPS_JOINT"};
        "LOOP": list = '{"LOOP_ENABLE", "LOOP_GAIN_P", "LOOP_GAIN_I"};
        "LOOP_INIT": list = '{"LOOP_INIT_INCREMENT"};
        "LOCK": list = '{"LOCK_WIN_LOG2", "LOCK_ERR_SHIFT", "LOCK_LOSS_RUN", "LOCK_LOCK_RUN"};
        "SLIP": list = '{"SLIP_PILOT_FLOOR"};
        default: ;
      endcase
      return list;
    endfunction

    // name of the field default, which drops the register prefix
    function string default_of(string name);
      case (name)
        "MODE_FORMAT": return "FORMAT_DEFAULT";
        "MODE_EST_MODE": return "EST_MODE_DEFAULT";
        "MODE_SPACING": return "SPACING_DEFAULT";
        "MODE_POL_AVG": return "POL_AVG_DEFAULT";
        "MODE_OFFSET": return "OFFSET_DEFAULT";
        "BPS_PHASES": return "PHASES_DEFAULT";
        "BPS_SLIDING": return "SLIDING_DEFAULT";
        "BPS_WINDOW": return "WINDOW_DEFAULT";
        "BPS_JOINT": return "JOINT_DEFAULT";
        "LOOP_ENABLE": return "ENABLE_DEFAULT";
        "LOOP_GAIN_P": return "GAIN_P_DEFAULT";
        "LOOP_GAIN_I": return "GAIN_I_DEFAULT";
        "LOOP_INIT_INCREMENT": return "LOOP_INIT_DEFAULT";
        "LOCK_WIN_LOG2": return "WIN_LOG2_DEFAULT";
        "LOCK_ERR_SHIFT": return "ERR_SHIFT_DEFAULT";
        "LOCK_LOSS_RUN": return "LOSS_RUN_DEFAULT";
        "LOCK_LOCK_RUN": return "LOCK_RUN_DEFAULT";
        default: return "PILOT_FLOOR_DEFAULT";
      endcase
    endfunction

    // bits a register stores; taps and seeds have no field macros and use all 32
    function bit [31:0] defined_bits(string reg_name);
      names_t    list = fields_of(reg_name);
      bit [31:0] bits = list.size() == 0 ? 32'hffff_ffff : 32'h0;
      foreach (list[k]) bits |= mask(list[k]);
      return bits;
    endfunction

    function bit [31:0] default_value(string reg_name);
      bit [31:0] value = hdr({reg_name, "_DEFAULT"});
      names_t    list = fields_of(reg_name);
      bit [31:0] composed = 0;
      foreach (list[k]) composed |= prep(list[k], hdr(default_of(list[k])));
      if (list.size() != 0 && composed != value)
        fail($sformatf("header %s_DEFAULT %h, its field defaults give %h", reg_name, value, composed));
      return value;
    endfunction

    // register port

    task access(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strb,
                output bit [31:0] rdata, output bit error);
      logic [31:0] value;
      bit          done;
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1'b1;
      apb.transfer(write, address, data, strb, value, error, done);
      apb_busy = 1'b0;
      if (!done) fail($sformatf("%s of %h did not complete", write ? "write" : "read", address));
      rdata = value;
      if (write && ({address[11:2], 2'b00} == REG_MODE || {address[11:2], 2'b00} == REG_LFSR_TAPS))
        tables_written();
    endtask

    task write_named(string reg_name, bit [31:0] data, bit [3:0] strb = 4'hf);
      reg_write(offset_of(reg_name), data, strb);
    endtask

    task read_named(string reg_name, output bit [31:0] data);
      reg_read(offset_of(reg_name), data);
    endtask

    task expect_named(string reg_name, bit [31:0] expected, string what);
      bit [31:0] data;
      read_named(reg_name, data);
      if (data != expected) fail($sformatf("%s: %s reads %h, expected %h", what, reg_name, data, expected));
    endtask

    task command(string name);
      write_named("CTRL", mask(name), 4'h1);
    endtask

    // array elements are copied to locals before a task call, because a
    // task that waits frees such an argument twice under Verilator 5.052
    task snapshot(output bit [31:0] values[6]);
      string     counter;
      bit [31:0] value;
      command("CTRL_SNAPSHOT");
      for (int c = 0; c < 6; c++) begin
        counter = counter_names[c];
        read_named(counter, value);
        values[c] = value;
      end
    endtask

    task expect_pending(bit expected, string what);
      bit [31:0] data;
      read_named("CTRL", data);
      if (field("CTRL_COMMIT", data) != 32'(expected))
        fail($sformatf("%s: commit pending %0d, expected %0d", what, field("CTRL_COMMIT", data), expected));
    endtask

    // a field of the read that completed last, against the model's value for it
    function void expect_read_field(string field_name, bit [31:0] data, string what);
      bit [31:0] expected = field(field_name, board.read_expected);
      if (field(field_name, data) != expected)
        fail($sformatf("%s: %s %0d, the model gives %0d", what, field_name, field(field_name, data), expected));
    endfunction

    // whether the model commits at a superframe start accepted at the next edge
    function bit model_commits_next();
      chandle      copy = trg_model_copy(model);
      int unsigned commits_before = trg_model_commits(copy);
      bit          commit;
      trg_model_edge(copy, 1, 1, 1, 1, '0, 0, 0, 0, 0);
      commit = trg_model_commits(copy) != commits_before;
      trg_model_free(copy);
      return commit;
    endfunction

    task wait_commit(string what);
      bit [31:0] data;
      longint    limit = vif.cycle + 2 * sf_words + TABLE_CLOCKS + 64;
      forever begin
        read_named("CTRL", data);
        if (field("CTRL_COMMIT", data) == 0) break;
        if (vif.cycle > limit) fail($sformatf("%s: the commit was not taken", what));
      end
    endtask

    // timing

    // just after a rising edge, once the drivers have updated the inputs
    task settle();
      @(posedge vif.clk);
      #0.5;
    endtask

    // the channel waits in front of its next superframe start, and the
    // tables are ready for a commit there
    task hold_at_sof();
      stream.hold_sof = 1'b1;
      do settle(); while (trg_channel_peek_sof(channel) == 0 || vif.cycle < stream.hold_sof_until);
    endtask

    task wait_sof_sent();
      do settle(); while (!(vif.in_valid && vif.in_sof));
    endtask

    // the chosen resets asserted from the next edge for length edges
    task pulse_resets(bit datapath, bit registers, int length);
      settle();
      if (datapath) vif.rst_n = 1'b0;
      if (registers) vif.presetn = 1'b0;
      repeat (length) settle();
      if (datapath) vif.rst_n = 1'b1;
      if (registers) vif.presetn = 1'b1;
    endtask

    // a write in its access phase when one reset is asserted, the reset
    // released an edge after the write ends
    task write_under_reset(bit datapath, string reg_name, bit [31:0] data);
      fork
        write_named(reg_name, data);
        begin
          settle();
          if (datapath) vif.rst_n = 1'b0;
          else vif.presetn = 1'b0;
        end
      join
      settle();
      if (datapath) vif.rst_n = 1'b1;
      else vif.presetn = 1'b1;
    endtask

    task watch();
      forever begin
        @(negedge vif.clk);
        if (vif.out_valid === 1'b1) begin
          valid_words++;
          lock_now = vif.out_lock === 1'b1;
          if (lock_now) lock_words++;
        end
        edges_seen++;
        if (vif.rst_n && vif.in_valid && vif.in_sof) sof_edge = edges_seen;
        if (vif.psel && vif.penable && vif.pwrite && vif.pready === 1'b1) begin
          write_edge = edges_seen;
          write_addr = vif.paddr;
          write_data = vif.pwdata;
          if (write_edge == sof_edge) sof_writes++;
        end
      end
    endtask

    // a register write completes at the edge that accepts the channel's
    // next superframe start, or the given number of edges after it
    task write_at_sof(string reg_name, bit [31:0] data, string what, int after = 0);
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1'b1;
      hold_at_sof();
      stream.hold_sof = 1'b0;
      repeat (after) settle();
      apb.write(offset_of(reg_name), data, reg_name == "CTRL" ? 4'h1 : 4'hf);
      apb_busy = 1'b0;
      if (write_edge != sof_edge + after || write_addr != offset_of(reg_name) || write_data != data)
        fail($sformatf("%s: the write of %s did not complete %0d edges after a superframe start", what, reg_name,
                       after));
    endtask

    // stimulus other than the channel

    function int words_per_window(int win_log2);
      int k = win_log2 < 3 ? 3 : win_log2;
      int words = ((1 << k) * spacing) / lanes;
      return words < 1 ? 1 : words;
    endfunction

    // whole superframes of zero or noise words replace the channel, so its
    // framing continues unchanged afterwards; the words are driven after the
    // stream driver's update so that they win. An unframed channel is
    // stopped instead, as it never reaches a superframe start.
    task inject(fill_e fill, int superframes, bit resume = 1'b1, bit framed = 1'b1);
      data_t data;
      if (framed) begin
        hold_at_sof();
      end else begin
        stream.running = 1'b0;
        do settle(); while (vif.cycle < stream.hold_sof_until);
      end
      for (int f = 0; f < superframes; f++)
        for (int w = 0; w < sf_words; w++) begin
          data = '0;
          if (fill == FILL_NOISE)
            for (int k = 0; k < lanes; k++) begin
              bit [31:0] r = trg_rng_u32(rng) >> 1 & 32'h7f7f_7f7f;
              data[k*32+:32] = r | (r & 32'h4040_4040) << 1;
            end
          if (f > 0 || w > 0) settle();
          vif.in_valid = 1'b1;
          vif.in_sof   = w == 0;
          vif.in_data  = data;
          vif.in_index = -1;
        end
      settle();
      if (resume) begin
        stream.hold_sof = 1'b0;
        stream.running  = 1'b1;
      end
    endtask

    task inject_until_unlocked(fill_e fill, int window_words, int windows, string what);
      int limit = (windows * window_words + K_FLAG + latency) / sf_words + 3;
      for (int f = 0; lock_now; f++) begin
        if (f > limit) fail($sformatf("%s: lock held through %0d superframes", what, f));
        inject(fill, 1, 1'b0);
      end
      stream.hold_sof = 1'b0;
    endtask

    task wait_lock(int window_words, int windows, string what);
      longint limit = valid_words + windows * window_words + K_FLAG + latency + 4 * sf_words;
      while (!lock_now) begin
        @(posedge vif.clk);
        if (valid_words > limit) fail($sformatf("%s: no lock within %0d windows", what, windows));
      end
    endtask

    function void expect_same(bit [31:0] now[6], bit [31:0] then[6], string what);
      for (int c = 0; c < 5; c++)
        if (now[c] != then[c])
          fail($sformatf("%s: %s went from %0d to %0d", what, counter_names[c], then[c], now[c]));
    endfunction

    // tests

    // lock on a clean stream, loss on all-zero words, lock again when the
    // signal returns; windows close only on pilots, so nothing locks before
    // the first superframe start
    task test_lock_loss();
      bit [31:0] status;
      bit [31:0] earlier[6];
      bit [31:0] later[6];
      int        window_words;
      int        lock_run = hdr("LOCK_RUN_DEFAULT");
      int        loss_run = hdr("LOSS_RUN_DEFAULT");
      if (!$value$plusargs("SPACING=%d", spacing)) spacing = 32;
      window_words = words_per_window(hdr("WIN_LOG2_DEFAULT"));
      trg_channel_set_noise(channel, 24.0);
      trg_channel_set_phase(channel, 100e3, 0.0, 0.0);
      start(.framed(1'b0));

      run_words((lock_run + 2) * window_words + K_FLAG + latency);
      read_named("STATUS", status);
      if (lock_words != 0 || field("STATUS_LOCK", status) != 0 || field("STATUS_FRAMED", status) != 0)
        fail($sformatf("lock before the first superframe start: %0d locked words, STATUS %h", lock_words, status));
      notes.push_back($sformatf("%0d unframed words without lock", valid_words));

      channel_follow();
      wait_lock(window_words, lock_run + 3, "clean stream");
      snapshot(earlier);

      inject_until_unlocked(FILL_ZERO, window_words, loss_run + 3, "all-zero input");
      snapshot(later);
      if (later[4] != earlier[4] + 1) fail($sformatf("LOSSES %0d after one loss of lock, %0d before", later[4], earlier[4]));
      read_named("STATUS", status);
      if (field("STATUS_LOCK", status) != 0) fail("STATUS.LOCK set after the loss of lock");

      wait_lock(window_words, lock_run + 3, "signal back");
      run_words(2 * window_words);
      snapshot(earlier);
      if (earlier[4] != later[4]) fail($sformatf("LOSSES went from %0d to %0d while reacquiring", later[4], earlier[4]));
      read_named("STATUS", status);
      if (field("STATUS_LOCK", status) != 1) fail("STATUS.LOCK clear after reacquisition");
      notes.push_back($sformatf("%0d words per lock window, %0d locked words", window_words, lock_words));
    endtask

    // in pilot-only mode no slip is ever declared, so SLIPS and CORR stay 0
    // throughout; the check that matters here is that LOSSES counts only the
    // transition out of lock, however long the bad input lasts
    task test_counters_idle();
      bit [31:0] first[6];
      bit [31:0] now[6];
      bit [31:0] then[6];
      int        window_words;
      int        lock_run = hdr("LOCK_RUN_DEFAULT");
      int        loss_run = hdr("LOSS_RUN_DEFAULT");
      int        idle_frames;
      if (!$value$plusargs("SPACING=%d", spacing)) spacing = 32;
      window_words = words_per_window(hdr("WIN_LOG2_DEFAULT"));
      idle_frames = (2 * loss_run * window_words + sf_words - 1) / sf_words;
      trg_channel_set_noise(channel, 24.0);
      start(.framed(1'b0));

      // noise from the first superframe on, never locked
      inject(FILL_NOISE, idle_frames, 1'b1, 1'b0);
      clocks(latency + K_FLAG);
      snapshot(first);
      if (lock_words != 0) fail($sformatf("%0d locked words on noise-only input", lock_words));
      for (int c = 0; c < 5; c++)
        if (first[c] != 0) fail($sformatf("%s %0d before any lock", counter_names[c], first[c]));
      if (first[5] == 0) fail("no superframe counted");

      channel_follow();
      wait_lock(window_words, lock_run + 3, "clean stream");
      snapshot(then);
      inject_until_unlocked(FILL_NOISE, window_words, loss_run + 3, "noise-only input");
      snapshot(now);
      if (now[4] != then[4] + 1) fail($sformatf("LOSSES %0d after one loss, %0d before", now[4], then[4]));
      then = now;

      inject(FILL_NOISE, idle_frames);
      snapshot(now);
      expect_same(now, then, "noise out of lock");
      if (now[5] <= then[5]) fail("SUPERFRAMES stopped on noise-only input");
      then = now;

      inject(FILL_ZERO, idle_frames);
      snapshot(now);
      expect_same(now, then, "all-zero out of lock");
      then = now;

      wait_lock(window_words, lock_run + 3, "signal back");
      snapshot(now);
      expect_same(now, then, "reacquisition");

      command("CTRL_CLEAR");
      snapshot(now);
      for (int c = 0; c < 5; c++)
        if (now[c] != 0) fail($sformatf("%s %0d after CLEAR", counter_names[c], now[c]));
      notes.push_back($sformatf("pilot-only mode declares no slips; LOSSES %0d, %0d locked words", then[4], lock_words));
    endtask

    // each reset alone and together in mid-traffic, with a register access
    // in the first cycle after each
    task test_resets();
      bit [31:0] status;
      trg_channel_set_phase(channel, 100e3, 1e6, 0.0);
      trg_channel_set_noise(channel, 26.0);
      start();
      run_words(2 * sf_words + 5);

      // datapath reset alone; FRAMED is clear right after it
      quiet_register_port();
      stream.hold_sof = 1'b1;
      pulse_resets(1'b1, 1'b0, 1 + trg_rng_below(setup, 3));
      read_named("STATUS", status);
      if (field("STATUS_FRAMED", status) != 0) fail($sformatf("STATUS %h right after rst_n", status));
      write_named("SEED_Y", seed_y);
      commit_set();
      wait_commit("after rst_n");
      read_named("STATUS", status);
      if (field("STATUS_FRAMED", status) != 1) fail($sformatf("STATUS %h after the first superframe", status));
      reading = 1'b1;
      run_words(2 * sf_words);

      // register file reset alone; the datapath keeps its active set
      quiet_register_port();
      pulse_resets(1'b0, 1'b1, 1 + trg_rng_below(setup, 3));
      expect_named("MODE", default_value("MODE"), "first access after presetn");
      expect_named("SEED_X", default_value("SEED_X"), "after presetn");
      tables_written();
      reading = 1'b1;
      run_words(2 * sf_words);
      quiet_register_port();
      commit_set();
      run_words(2 * sf_words);

      // both for one cycle over a half-written shadow set
      quiet_register_port();
      stream.hold_sof = 1'b1;
      spacing = 64;
      offset = 9;
      taps = 32'h8020_0003;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_LFSR_TAPS, taps);
      pulse_resets(1'b1, 1'b1, 1);
      expect_named("LFSR_TAPS", default_value("LFSR_TAPS"), "first access after both resets");
      expect_pending(1'b0, "after both resets");
      tables_written();
      commit_set();
      wait_commit("after both resets");
      reading = 1'b1;
      run_words(2 * sf_words);

      // overlapping, each released first in turn
      for (int order = 0; order < 2; order++) begin
        quiet_register_port();
        stream.hold_sof = 1'b1;
        settle();
        vif.rst_n   = 1'b0;
        vif.presetn = 1'b0;
        settle();
        if (order == 0) vif.rst_n = 1'b1;
        else vif.presetn = 1'b1;
        repeat (2) settle();
        vif.rst_n   = 1'b1;
        vif.presetn = 1'b1;
        read_named("STATUS", status);
        expect_named("MODE", default_value("MODE"), "after overlapping resets");
        tables_written();
        commit_set();
        reading = 1'b1;
        run_words(2 * sf_words);
      end

      // a superframe start under rst_n with a commit pending: the reset
      // wins and the request stays
      quiet_register_port();
      offset = 3;
      stream.hold_sof = 1'b1;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_CTRL, 32'h1, 4'h1);
      hold_at_sof();
      stream.hold_sof = 1'b0;
      wait_sof_sent();
      stream.hold_sof = 1'b1;
      vif.rst_n = 1'b0;
      settle();
      vif.rst_n = 1'b1;
      expect_pending(1'b1, "superframe start under rst_n");
      tables_written();
      channel_follow();
      stream.hold_sof = 1'b0;
      wait_commit("after rst_n at a superframe start");

      // a write under way when rst_n is asserted completes normally
      stream.hold_sof = 1'b1;
      write_under_reset(1'b1, "SEED_Y", 32'h0000_5a5a);
      expect_named("SEED_Y", 32'h0000_5a5a, "write across rst_n");
      seed_y = 32'h0000_5a5a;
      commit_set();
      reading = 1'b1;
      run_words(3 * sf_words);
    endtask

    task commit_field(string reg_name, bit [31:0] value);
      quiet_register_port();
      stream.hold_sof = 1'b1;
      write_named(reg_name, value);
      command("CTRL_COMMIT");
      channel_follow();
      stream.hold_sof = 1'b0;
      wait_commit({"commit of ", reg_name});
      expect_named(reg_name, value & defined_bits(reg_name), {"after the commit of ", reg_name});
      reading = 1'b1;
      run_words(2 * sf_words);
    endtask

    // MODE of the test's settings in the header's encodings; a reserved
    // format has no name there and is written as its number
    function bit [31:0] header_mode();
      bit [31:0] code = format == FORMAT_QPSK ? hdr("FORMAT_QPSK") :
                        format == FORMAT_16QAM ? hdr("FORMAT_16QAM") :
                        format == FORMAT_64QAM ? hdr("FORMAT_64QAM") : 32'(format);
      bit [31:0] gap = spacing == 32 ? hdr("SPACING_32") : spacing == 64 ? hdr("SPACING_64") : hdr("SPACING_128");
      return prep("MODE_FORMAT", code) | prep("MODE_EST_MODE", hdr("EST_MODE_PILOT")) |
             prep("MODE_SPACING", gap) | prep("MODE_POL_AVG", pol_avg) | prep("MODE_OFFSET", offset);
    endfunction

    function bit [31:0] loop_word(bit enable, int gain_p, int gain_i);
      return prep("LOOP_ENABLE", enable) | prep("LOOP_GAIN_P", gain_p) | prep("LOOP_GAIN_I", gain_i);
    endfunction

    // every mode register committed on its own under traffic
    task test_commit_fields();
      int init = 224;
      sf_words = words_at_16(8);
      trg_channel_set_phase(channel, 0.0, 2e6, 0.0);
      start();
      run_words(2 * sf_words);

      format = FORMAT_QPSK;
      spacing = 64;
      offset = 70;
      pol_avg = 1'b0;
      commit_field("MODE", header_mode());
      format = 3;
      spacing = 128;
      offset = 127;
      pol_avg = 1'b1;
      commit_field("MODE", header_mode());
      commit_field("BPS", trg_rng_u32(setup));
      taps = 32'h8020_0003;
      commit_field("LFSR_TAPS", taps);
      seed_x = trg_rng_u32(setup);
      commit_field("SEED_X", seed_x);
      seed_y = 0;
      commit_field("SEED_Y", seed_y);
      seed_y = trg_rng_u32(setup);
      commit_field("SEED_Y", seed_y);

      // the loop held at LOOP_INIT, then running with other gains
      commit_field("LOOP_INIT", prep("LOOP_INIT_INCREMENT", init));
      commit_field("LOOP", loop_word(0, 5, 10));
      run_words(4 * sf_words);
      commit_field("LOOP", loop_word(1, 3, 8));
      commit_field("LOOP_INIT", prep("LOOP_INIT_INCREMENT", -(hdr("FMAX") + 5000)));

      // the increment clamped to -FMAX is far off the channel, so payload
      // errors are not counted there
      trg_channel_set_point(channel, 1, 0);
      commit_field("LOOP", loop_word(0, 3, 8));
      commit_field("LOOP_INIT", prep("LOOP_INIT_INCREMENT", init));
      commit_field("LOOP", default_value("LOOP"));
      trg_channel_set_point(channel, 2, 4 * sf_words);

      // reserved lock encodings act as 3, 1 and 1
      commit_field("LOCK", prep("LOCK_WIN_LOG2", 1) | prep("LOCK_ERR_SHIFT", 7) |
                           prep("LOCK_LOSS_RUN", 0) | prep("LOCK_LOCK_RUN", 0));
      run_words(4 * sf_words);
      commit_field("LOCK", default_value("LOCK"));
      commit_field("SLIP", prep("SLIP_PILOT_FLOOR", 100));

      format = FORMAT_16QAM;
      spacing = 32;
      offset = 5;
      commit_field("MODE", header_mode());
      run_words(4 * sf_words);
      drain();
      // at small LANES a lock window outlasts the time between commits
      if (lock_words == 0 && words_per_window(hdr("WIN_LOG2_DEFAULT")) <= sf_words)
        fail("no locked word through the commits");
      check_ber_zero(0);
      check_ber_zero(2);
    endtask

    // MODE with the spacing field forced to its reserved code, which acts as
    // S = 128, so the channel frames at 128
    function bit [31:0] mode_reserved_spacing();
      spacing = 128;
      return mode_word() | prep("MODE_SPACING", 3);
    endfunction

    // reserved estimation-mode and spacing codes on framed words under
    // traffic, each beside the encoding it acts as
    task test_reserved_codes();
      sf_words = words_at_16(16);
      trg_channel_set_phase(channel, 0.0, 2e6, 0.0);
      start();
      run_words(2 * sf_words);

      est_mode = 3;
      offset = 7;
      commit_field("MODE", mode_word());
      run_words(2 * sf_words);
      offset = 100;
      commit_field("MODE", mode_reserved_spacing());
      commit_field("BPS", prep("BPS_PHASES", 0) | prep("BPS_SLIDING", 0) | prep("BPS_WINDOW", 3) |
                          prep("BPS_JOINT", 0));
      run_words(2 * sf_words);

      est_mode = 1;
      format = FORMAT_QPSK;
      offset = 31;
      commit_field("MODE", mode_reserved_spacing());
      commit_field("BPS", default_value("BPS"));
      est_mode = 0;
      format = FORMAT_64QAM;
      commit_field("MODE", mode_reserved_spacing());

      // the encodings the reserved codes act as
      est_mode = 2;
      format = FORMAT_16QAM;
      spacing = 128;
      commit_field("MODE", mode_word());
      est_mode = 3;
      spacing = 32;
      offset = 0;
      commit_field("MODE", mode_word());
      run_words(2 * sf_words);
      drain();
      check_ber_zero();
    endtask

    // the signal at 2.5 times its normal level is clipped to 8 bits at the
    // input, -128 included, in every estimation mode
    task test_full_scale();
      sf_words = words_at_16(16);
      format = FORMAT_64QAM;
      est_mode = 1;
      trg_channel_set_signal(channel, 2.5);
      trg_channel_set_phase(channel, 0.0, 20e6, 0.7);
      start();
      run_words(scale / 4);
      est_mode = 2;
      commit_field("MODE", mode_word());
      run_words(scale / 4);

      // In blind mode the coarse stage turns by the NCO alone, so a loop held
      // at a fixed increment turns the clipped corners through every angle
      // and the coarse and 8-bit values saturate. The increment beyond FMAX
      // acts clamped.
      commit_field("LOOP_INIT", prep("LOOP_INIT_INCREMENT", hdr("FMAX") + 4000));
      commit_field("LOOP", loop_word(0, 5, 10));
      run_words(scale / 4);
      commit_field("LOOP_INIT", prep("LOOP_INIT_INCREMENT", 3000));
      format = FORMAT_16QAM;
      commit_field("MODE", mode_word());
      run_words(scale / 4);

      commit_field("LOOP", default_value("LOOP"));
      est_mode = 0;
      format = FORMAT_QPSK;
      commit_field("MODE", mode_word());
      run_words(scale / 4);
    endtask

    // requests that meet at one edge
    task test_collisions();
      bit [31:0] first[6];
      bit [31:0] second[6];
      bit [31:0] data;
      bit [31:0] next_taps = 32'hb400_0000;
      int        changes;
      sf_words = words_at_16(16);
      trg_channel_set_phase(channel, 0.0, 1e6, 0.0);
      start();
      run_words(3 * sf_words);
      quiet_register_port();

      // a mode register write at the commit edge is carried by the word
      stream.hold_sof = 1'b1;
      write_named("SEED_X", 32'h0000_3c3c);
      command("CTRL_COMMIT");
      seed_x = 32'h0000_7e7e;
      channel_follow();
      write_at_sof("SEED_X", seed_x, "write and commit");
      expect_pending(1'b0, "write and commit");
      expect_named("SEED_X", seed_x, "write and commit");
      run_words(sf_words);
      commit_field("SEED_X", seed_x);
      quiet_register_port();

      stream.hold_sof = 1'b1;
      offset = 12;
      write_named("MODE", mode_word());
      command("CTRL_COMMIT");
      offset = 12 ^ 7;
      channel_follow();
      write_at_sof("MODE", mode_word(), "MODE write and commit");
      expect_pending(1'b0, "MODE write and commit");
      run_words(sf_words);
      commit_field("MODE", header_mode());
      quiet_register_port();

      // COMMIT written at a superframe start commits at that word
      stream.hold_sof = 1'b1;
      offset = 20;
      write_named("MODE", mode_word());
      channel_follow();
      write_at_sof("CTRL", mask("CTRL_COMMIT"), "COMMIT at a superframe start");
      expect_pending(1'b0, "COMMIT at a superframe start");
      run_words(sf_words);

      // With a commit pending, a new LFSR_TAPS value or MODE written just
      // before the superframe start. The model decides whether that word
      // commits, and the channel follows it.
      for (int kind = 0; kind < 2; kind++) begin
        string what = kind ? "MODE write with a commit pending" : "LFSR_TAPS write with a commit pending";
        bit    commit;
        stream.hold_sof = 1'b1;
        spacing = kind ? 32 : 64;
        offset = kind ? 17 : 33;
        write_named("MODE", mode_word());
        command("CTRL_COMMIT");
        if (kind) offset = 18;
        else taps = next_taps;
        hold_at_sof();
        while (apb_busy) @(posedge vif.clk);
        apb_busy = 1'b1;
        if (kind) apb.write(offset_of("MODE"), mode_word());
        else apb.write(offset_of("LFSR_TAPS"), taps);
        apb_busy = 1'b0;
        commit = model_commits_next();
        if (commit) channel_follow();
        stream.hold_sof = 1'b0;
        wait_sof_sent();
        stream.hold_sof = 1'b1;
        // the request clears one edge after the word, so read after that edge
        settle();
        expect_pending(!commit, what);
        if (!commit) begin
          channel_follow();
          stream.hold_sof = 1'b0;
          wait_commit(what);
        end
        notes.push_back($sformatf("%s: commit at the superframe start after it %0d", what, commit));
        stream.hold_sof = 1'b0;
        run_words(2 * sf_words);
      end

      // SNAPSHOT and CLEAR in one write
      snapshot(first);
      write_named("CTRL", mask("CTRL_SNAPSHOT") | mask("CTRL_CLEAR"), 4'h1);
      read_named("SUPERFRAMES", data);
      if (data < first[5]) fail($sformatf("SNAPSHOT with CLEAR gave SUPERFRAMES %0d, %0d before", data, first[5]));
      snapshot(second);
      if (second[5] > 1) fail($sformatf("SUPERFRAMES %0d right after CLEAR", second[5]));

      // SNAPSHOT and CLEAR at a superframe start, and at the count an edge later
      write_at_sof("CTRL", mask("CTRL_SNAPSHOT"), "SNAPSHOT at a superframe start");
      read_named("SUPERFRAMES", data);
      snapshot(second);
      if (second[5] != data + 1)
        fail($sformatf("SUPERFRAMES %0d after the count, snapshot at the superframe start gave %0d", second[5], data));
      write_at_sof("CTRL", mask("CTRL_SNAPSHOT"), "SNAPSHOT at a count", 1);
      read_named("SUPERFRAMES", data);
      snapshot(second);
      if (second[5] != data + 1)
        fail($sformatf("SUPERFRAMES %0d after the count, snapshot at the count gave %0d", second[5], data));
      write_at_sof("CTRL", mask("CTRL_CLEAR"), "CLEAR at a superframe start");
      snapshot(second);
      if (second[5] != 1) fail($sformatf("SUPERFRAMES %0d after CLEAR at a superframe start", second[5]));
      write_at_sof("CTRL", mask("CTRL_CLEAR"), "CLEAR at a count", 1);
      snapshot(second);
      if (second[5] != 0) fail($sformatf("SUPERFRAMES %0d after CLEAR at a count", second[5]));
      write_at_sof("CTRL", mask("CTRL_CLEAR") | mask("CTRL_SNAPSHOT"), "SNAPSHOT and CLEAR at a count", 1);
      snapshot(second);
      if (second[5] != 0) fail($sformatf("SUPERFRAMES %0d after CLEAR at a count", second[5]));

      // a write that completes at the first edge of presetn is followed by the reset
      write_under_reset(1'b0, "SLIP", 32'h0000_0123);
      expect_named("SLIP", default_value("SLIP"), "write under presetn");
      tables_written();
      commit_set();
      run_words(sf_words);
      drain();
      check_ber_zero();

      // back-to-back power reads meet window closes; noisy pilots make the
      // values differ from window to window
      trg_channel_set_point(channel, 1, 0);
      trg_channel_set_noise(channel, 18.0);
      stream.running = 1'b1;
      run_words(sf_words);
      read_named("PILOT_POWER", first[0]);
      for (int k = 0; k < 16 * words_per_window(hdr("WIN_LOG2_DEFAULT")); k++) begin
        if (k % 2) read_named("PILOT_POWER", data);
        else read_named("ERROR_POWER", data);
        if (k % 2 && data != first[0]) begin
          changes++;
          first[0] = data;
        end
      end
      if (changes == 0) fail("PILOT_POWER never changed");
      notes.push_back($sformatf("%0d writes met a superframe start, PILOT_POWER changed %0d times", sof_writes, changes));
    endtask

    // reset values, access types, strobes and reserved encodings
    task test_registers();
      string     writable[] = '{"MODE", "BPS", "LFSR_TAPS", "SEED_X", "SEED_Y", "LOOP", "LOOP_INIT", "LOCK", "SLIP"};
      string     readable[] = '{"ID", "STATUS", "FREQ", "SLIPS_X", "SLIPS_Y", "CORR_X", "CORR_Y", "LOSSES",
                                "SUPERFRAMES", "PILOT_POWER", "ERROR_POWER"};
      bit [11:0] unmapped[] = '{12'h034, 12'h038, 12'h03c, 12'h058, 12'h05c, 12'h068, 12'h06c, 12'h070,
                                12'h100, 12'h800, 12'hffc};
      bit [31:0] value;
      bit [31:0] data;
      bit [31:0] bits;
      bit        error;
      string     name;
      string     what;
      start();
      run_words(2 * sf_words);

      // reset values after presetn, with the stream stopped so that no lock
      // window closes and loads the power registers again
      drain();
      pulse_resets(1'b0, 1'b1, 3);
      foreach (writable[r]) begin
        name = writable[r];
        expect_named(name, default_value(name), "reset value");
      end
      expect_named("ID", hdr("ID_VALUE"), "reset value");
      expect_named("CTRL", 0, "reset value");
      foreach (counter_names[c]) begin
        name = counter_names[c];
        expect_named(name, 0, "snapshot after presetn");
      end
      expect_named("PILOT_POWER", 0, "reset value");
      expect_named("ERROR_POWER", 0, "reset value");
      tables_written();

      // stored bits, all ones and all zeros
      foreach (writable[r]) begin
        name = writable[r];
        bits = defined_bits(name);
        write_named(name, 32'hffff_ffff);
        expect_named(name, bits, "all ones written");
        write_named(name, 32'h0);
        expect_named(name, 32'h0, "all zeros written");
      end

      // byte strobes
      foreach (writable[r]) begin
        name = writable[r];
        bits = defined_bits(name);
        value = trg_rng_u32(setup) & bits;
        write_named(name, value);
        for (int strb = 0; strb < 16; strb++) begin
          bit [31:0] bytes = 0;
          bit [31:0] next = trg_rng_u32(setup);
          for (int b = 0; b < 4; b++) if (strb[b]) bytes[b*8+:8] = 8'hff;
          write_named(name, next, 4'(strb));
          value = (value & ~bytes | next & bytes) & bits;
          what = $sformatf("write with strobes %b", 4'(strb));
          expect_named(name, value, what);
        end
      end

      // commands are taken only with pstrb[0], SNAPSHOT and CLEAR read as 0
      write_named("CTRL", mask("CTRL_COMMIT"), 4'he);
      expect_named("CTRL", 0, "COMMIT without pstrb[0]");
      write_named("CTRL", mask("CTRL_SNAPSHOT") | mask("CTRL_CLEAR"), 4'h1);
      expect_named("CTRL", 0, "SNAPSHOT and CLEAR");

      // reserved encodings read back as written
      write_named("MODE", prep("MODE_FORMAT", 3) | prep("MODE_EST_MODE", 3) | prep("MODE_SPACING", 3) |
                          prep("MODE_OFFSET", 127));
      read_named("MODE", data);
      if (field("MODE_FORMAT", data) != 3 || field("MODE_EST_MODE", data) != 3 ||
          field("MODE_SPACING", data) != 3 || field("MODE_OFFSET", data) != 127)
        fail($sformatf("reserved MODE encodings read back as %h", data));
      write_named("BPS", prep("BPS_WINDOW", 3));
      expect_named("BPS", prep("BPS_WINDOW", 3), "reserved WINDOW");
      for (int w = 0; w < 3; w++) begin
        value = prep("LOCK_WIN_LOG2", w) | prep("LOCK_LOSS_RUN", 0) | prep("LOCK_LOCK_RUN", 0);
        write_named("LOCK", value);
        expect_named("LOCK", value, "reserved LOCK encodings");
      end
      for (int sign = 0; sign < 2; sign++) begin
        value = prep("LOOP_INIT_INCREMENT", sign ? -(hdr("FMAX") + 1) : hdr("FMAX") + 1);
        write_named("LOOP_INIT", value);
        expect_named("LOOP_INIT", value, "LOOP_INIT beyond FMAX");
      end

      // read-only registers answer writes with an error and keep their value
      foreach (readable[r]) begin
        name = readable[r];
        access(1'b1, offset_of(name), trg_rng_u32(setup), 4'hf, data, error);
        if (!error) fail($sformatf("write to read-only %s without PSLVERR", name));
        access(1'b0, offset_of(name), 0, 0, data, error);
        if (error) fail($sformatf("read of %s with PSLVERR", name));
      end
      expect_named("ID", hdr("ID_VALUE"), "after a write to ID");

      // unmapped addresses
      foreach (unmapped[a]) begin
        access(1'b1, unmapped[a], 32'hffff_ffff, 4'hf, data, error);
        if (!error) fail($sformatf("write to unmapped %h without PSLVERR", unmapped[a]));
        access(1'b0, unmapped[a], 0, 0, data, error);
        if (!error || data != 0) fail($sformatf("read of unmapped %h: PSLVERR %0d data %h", unmapped[a], error, data));
      end
      foreach (writable[r]) begin
        name = writable[r];
        access(1'b0, offset_of(name), 0, 0, data, error);
        if (error) fail($sformatf("read of %s with PSLVERR", name));
      end

      // address bits 1:0 are ignored
      write_named("SEED_X", 32'h1234_5678);
      for (int low = 1; low < 4; low++) begin
        access(1'b0, offset_of("SEED_X") | 12'(low), 0, 0, data, error);
        if (error || data != 32'h1234_5678) fail($sformatf("read of SEED_X + %0d gave %h", low, data));
      end
      access(1'b1, offset_of("SEED_Y") | 12'h3, 32'h0bad_cafe, 4'hf, data, error);
      expect_named("SEED_Y", 32'h0bad_cafe, "write at SEED_Y + 3");

      // TABLES_READY right after a MODE write and a new LFSR_TAPS value, and 20 clocks later
      write_named("MODE", default_value("MODE"));
      read_named("STATUS", data);
      expect_read_field("STATUS_TABLES_READY", data, "right after a MODE write");
      read_named("LFSR_TAPS", value);
      write_named("LFSR_TAPS", ~value);
      read_named("STATUS", data);
      expect_read_field("STATUS_TABLES_READY", data, "right after an LFSR_TAPS write");
      clocks(20);
      read_named("STATUS", data);
      expect_read_field("STATUS_TABLES_READY", data, "20 clocks after an LFSR_TAPS write");

      // the shadow set is the test's again before traffic resumes
      stream.running = 1'b1;
      commit_set();
      reading = 1'b1;
      run_words(2 * sf_words);
    endtask

    virtual task run_extra(output bit known);
      known = 1'b1;
      fork
        watch();
      join_none
      case (name)
        "lock_loss": test_lock_loss();
        "counters_idle": test_counters_idle();
        "resets": test_resets();
        "commit_fields": test_commit_fields();
        "reserved_codes": test_reserved_codes();
        "full_scale": test_full_scale();
        "collisions": test_collisions();
        "registers": test_registers();
        default: super.run_extra(known);
      endcase
    endtask
  endclass

endpackage
