package trg_tests_spec_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_regs_pkg::*;
  import trg_tests_modes_pkg::*;
  import trg_stream_pkg::*;
  import trg_tests_perf_pkg::K_FO;

  localparam bit [31:0] DEFAULT_TAPS = 32'h4800_0000;
  localparam bit [31:0] DEFAULT_SEED_X = 32'h0000_0001;
  localparam bit [31:0] DEFAULT_SEED_Y = 32'h0000_ace1;
  localparam bit [31:0] OTHER_TAPS = 32'h8020_0003;
  localparam int TABLES_BUSY = 4;
  localparam int UNCHECKED = 32'h8000_0000;

  typedef enum {
    MEET_NONE,
    MEET_INIT,
    MEET_COMMIT
  } meet_e;

  // what the block sampled at one edge
  typedef struct {
    longint    index;
    bit        rst_n;
    bit        presetn;
    bit        sof;
    bit        done;
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0]  strb;
  } sampled_t;

  // one edge of stimulus drawn ahead, so that a copy of the model can run it first
  typedef struct {
    bit    valid;
    bit    sof;
    data_t data;
    int    index;
  } planned_t;

  // a transfer placed to complete at an offset into the planned edges; a
  // held one completes again at each of the held - 1 edges after it
  typedef struct {
    int        at;
    int        held;
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    bit [31:0] got;
  } access_t;

  class trg_spec_test extends trg_mode_test;
    // what the last edges held
    sampled_t  history[$];
    longint    sof_edges[$];

    // active framing, as the channel must follow it
    int        active_offset;
    bit [31:0] active_seed_x = DEFAULT_SEED_X;
    bit [31:0] active_taps = DEFAULT_TAPS;

    // planned edges, with the transfers and resets placed on them
    planned_t  planned[$];
    access_t   accesses[$];
    int        presetn_at = -1;
    int        rst_n_at = -1;

    // the register port before each planned edge: prdata, pready, pslverr
    bit [31:0] bus_data[int];
    bit        bus_ready[int];
    bit        bus_error[int];

    // FREQ at every edge of the last loop_init_round, and the word after the
    // commit word that each read shows
    bit [31:0] freq_reads[$];
    int        read_words[$];

    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    static function bit handles(string name);
      return name inside {"spec_reset_defaults", "spec_presetn_keep", "spec_tables_edge",
                          "spec_commit_meet", "spec_apb_strobes", "spec_apb_sequences", "spec_lock_reserved",
                          "spec_format_reserved", "spec_freq_limit", "spec_event_meet", "spec_reset_sof",
                          "spec_rst_n_port", "spec_tables_writes", "spec_commit_early",
                          "spec_presetn_write", "spec_freq_edge", "spec_loop_init", "spec_taps_commit"};
    endfunction

    // edges

    // Shortly after a falling edge the monitor has counted the coming rising
    // edge, and the inputs still hold what that edge samples.
    task watch_edges();
      sampled_t s;
      forever begin
        @(negedge vif.clk);
        #0.1;
        s.index   = vif.cycle - 1;
        s.rst_n   = vif.rst_n === 1'b1;
        s.presetn = vif.presetn === 1'b1;
        s.sof     = s.rst_n && vif.in_valid === 1'b1 && vif.in_sof === 1'b1;
        s.done    = vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1;
        s.write   = s.done && vif.pwrite === 1'b1;
        s.addr    = {vif.paddr[11:2], 2'b00};
        s.wdata   = vif.pwdata;
        s.strb    = vif.pstrb;
        if (s.sof) sof_edges.push_back(s.index);
        history.push_front(s);
        if (history.size() > 64) void'(history.pop_back());
      end
    endtask

    // after settle(), the edge that samples what is driven now
    function longint next_edge();
      return vif.cycle;
    endfunction

    function sampled_t sampled_at(longint index);
      foreach (history[k]) if (history[k].index == index) return history[k];
      fail($sformatf("edge %0d is not in the history", index));
      return history[0];
    endfunction

    function bit model_pending();
      return trg_model_read(model, int'(REG_CTRL)) & 32'h1;
    endfunction

    function void frame(int frame_offset, bit [31:0] frame_seed_x, bit [31:0] frame_taps);
      trg_channel_set_frame(channel, 1, format, spacing, frame_offset, frame_taps, frame_seed_x, seed_y,
                            sf_words);
    endfunction

    // tests

    // A datapath reset loads the defaults into the active set and the jump
    // tables. The set in force before it differs from the defaults in every
    // register, and no commit follows, so the words after the next
    // superframe start must be framed and estimated with the defaults.
    task test_reset_defaults();
      bit [31:0] value;
      longint    first_word;
      format   = FORMAT_QPSK;
      est_mode = EST_BLIND;
      spacing  = 64;
      offset   = 21;
      pol_avg  = 1'b0;
      taps     = 32'h8020_0003;
      seed_x   = trg_rng_u32(setup) | 1;
      seed_y   = trg_rng_u32(setup) | 2;
      set_bps(8, 1'b0, 16, 1'b0);
      loop_enable = 1'b0;
      gain_p = 3;
      gain_i = 8;
      loop_init = increment_of(30e6);
      sf_words = words_at_16(16);
      trg_channel_set_phase(channel, 0.0, 0.0, 0.3);
      note_mode(", LOOP_INIT 30 MHz with the loop off");
      start_modes(32'h0001_0123, 77);
      run_words(3 * sf_words);

      quiet_register_port();
      stream.hold_sof = 1'b1;
      settle();
      vif.rst_n = 1'b0;
      repeat (2) settle();
      vif.rst_n = 1'b1;
      reg_read(REG_FREQ, value);
      if (value != 0) fail($sformatf("FREQ %h in the first cycle after rst_n", value));

      // the shadow set is kept and differs from the active defaults
      expect_named("MODE", mode_word(), "shadow MODE after rst_n");
      expect_named("LOOP_INIT", 32'(loop_init) & 32'h00ff_ffff, "shadow LOOP_INIT after rst_n");
      expect_pending(1'b0, "after rst_n");
      tables_written();
      format   = FORMAT_16QAM;
      spacing  = 32;
      taps     = DEFAULT_TAPS;
      trg_channel_set_frame(channel, 1, FORMAT_16QAM, 32, 0, DEFAULT_TAPS, DEFAULT_SEED_X, DEFAULT_SEED_Y,
                            sf_words);
      trg_channel_set_point(channel, 1, 2 * sf_words);
      stream.hold_sof = 1'b0;
      reading = 1'b1;
      run_words(6 * sf_words);
      reg_read(REG_FREQ, value);
      notes.push_back($sformatf("FREQ %0d after the reset, LOOP_INIT %0d before it", signed'(value),
                                loop_init));

      // The sequence number restarts with rst_n, so a commit on the first
      // word after a reset holds the increment at 0 for K_FO words before
      // LOOP_INIT takes over.
      quiet_register_port();
      trg_channel_set_point(channel, 2, 0);
      est_mode = EST_BPS;
      offset   = 0;
      pol_avg  = 1'b1;
      seed_x   = DEFAULT_SEED_X;
      seed_y   = DEFAULT_SEED_Y;
      stream.hold_sof = 1'b1;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_BPS, default_value("BPS"));
      reg_write(REG_LFSR_TAPS, taps);
      reg_write(REG_SEED_X, seed_x);
      reg_write(REG_SEED_Y, seed_y);
      hold_at_sof();
      stream.running = 1'b0;
      reg_write(REG_CTRL, 32'h1, 4'h1);
      settle();
      vif.rst_n = 1'b0;
      settle();
      vif.rst_n = 1'b1;
      tables_written();
      do settle(); while (vif.cycle < stream.hold_sof_until);
      if (trg_channel_peek_sof(channel) == 0) fail("the channel is not at a superframe start");
      stream.hold_sof = 1'b0;
      stream.running = 1'b1;
      first_word = stream.words;
      for (int w = 0; w < 2 * K_FO; w++) begin
        reg_read(REG_FREQ, value);
        if (trg_model_read(model, int'(REG_FREQ)) != 0) break;
      end
      notes.push_back($sformatf("FREQ left 0 after %0d words sent from the reset", stream.words - first_word));
      if (trg_model_read(model, int'(REG_FREQ)) != 32'(loop_init) || stream.words - first_word <= K_FO ||
          stream.words - first_word > K_FO + 4)
        fail($sformatf("FREQ %0d in the model %0d words after the restart, LOOP_INIT %0d from word %0d",
                       signed'(trg_model_read(model, int'(REG_FREQ))), stream.words - first_word, loop_init,
                       K_FO));
      reading = 1'b1;
      run_words(2 * sf_words);
      drain();
      check_ber_zero(1);
    endtask

    // A register file reset leaves the active set, STATUS.LOCK,
    // STATUS.FRAMED and FREQ alone, clears the live counters and their
    // snapshot, and restarts the jump engine on the default taps.
    task test_presetn_keep();
      bit [31:0] status;
      bit [31:0] value;
      bit [31:0] earlier[6];
      bit [31:0] later[6];
      bit [31:0] freq_before;
      longint    words_before;
      est_mode = EST_BPS;
      offset = 9;
      taps = 32'h8020_0003;
      loop_enable = 1'b0;
      loop_init = increment_of(5e6);
      sf_words = words_at_16(16);
      trg_channel_set_phase(channel, 0.0, 5e6, 0.2);
      trg_channel_set_noise(channel, 30.0);
      trg_channel_set_point(channel, 1, 2 * sf_words);
      note_mode(", loop off at 5 MHz");
      start_modes(32'h0001_0123);
      await_lock(8 * sf_words + 4 * words_per_window(3) + latency, "before presetn");
      run_words(2 * sf_words);
      read_counters(earlier);
      if (earlier[5] == 0) fail("no superframe counted before presetn");

      quiet_register_port();
      freq_before = trg_model_read(model, int'(REG_FREQ));
      words_before = stream.words;
      settle();
      vif.presetn = 1'b0;
      repeat (2) settle();
      vif.presetn = 1'b1;
      reg_read(REG_STATUS, status);
      if (field("STATUS_LOCK", status) != 1 || field("STATUS_FRAMED", status) != 1 ||
          field("STATUS_TABLES_READY", status) != 0)
        fail($sformatf("STATUS %h in the first cycle after presetn, lock and framed expected", status));
      reg_read(REG_FREQ, value);
      if (value != freq_before) fail($sformatf("FREQ %h after presetn, %h before", value, freq_before));
      expect_named("SUPERFRAMES", 0, "snapshot after presetn");
      expect_named("LOCK", default_value("LOCK"), "shadow after presetn");
      expect_named("LFSR_TAPS", DEFAULT_TAPS, "shadow after presetn");
      repeat (12) reg_check(REG_STATUS);

      // live counters restart from zero, the active set keeps framing
      read_counters(later);
      if (later[5] > (stream.words - words_before) / sf_words + 1)
        fail($sformatf("SUPERFRAMES %0d after presetn, %0d words later", later[5], stream.words - words_before));
      reading = 1'b1;
      run_words(4 * sf_words);
      quiet_register_port();
      reg_read(REG_STATUS, status);
      if (field("STATUS_LOCK", status) != 1) fail("lock lost after presetn");
      read_counters(later);
      reading = 1'b1;
      drain();
      check_ber_zero(1);
    endtask

    // A request is pending around an event at edge e: a new LFSR_TAPS
    // value, rst_n, the register file reset over other and over the default
    // taps, a MODE write, or LFSR_TAPS written without strobes or with the
    // value it holds. A superframe start follows at e + delta, and STATUS is
    // read at every edge up to e + TABLES_BUSY + 2. A copy of the model runs
    // the round first and gives the commit and every read, so the channel
    // frames the word with the set that the model gives it. The reset of
    // either kind over other taps must make TABLES_READY rise inside the
    // held read.
    task boundary_round(int kind, int delta, ref int held_back);
      string     kinds[7] = '{"LFSR_TAPS write of a new value", "rst_n", "presetn over other taps", "MODE write",
                              "LFSR_TAPS write without strobes", "LFSR_TAPS write of the value it holds",
                              "presetn over the default taps"};
      string     what = $sformatf("%s, superframe start at e + %0d", kinds[kind], delta);
      bit [31:0] ctrl_model[];
      bit [31:0] status_model[];
      bit        commit;
      longint    first;
      int        e;
      int        last_write;
      int        hold_from;
      int        hold_to;
      int        sof_at;
      int        ctrl_at;
      quiet_register_port();
      hold_at_sof();
      stream.running = 1'b0;
      plan_start();
      case (kind)
        0: begin
          taps = taps == DEFAULT_TAPS ? OTHER_TAPS : DEFAULT_TAPS;
          place(1, 1'b1, REG_CTRL, 32'h1);
          place(3, 1'b1, REG_LFSR_TAPS, taps);
          e = 3;
          last_write = 3;
        end
        1: begin
          offset = (active_offset + 11) % spacing;
          place(1, 1'b1, REG_MODE, mode_word());
          place(3, 1'b1, REG_CTRL, 32'h1);
          rst_n_at = 5;
          e = 5;
          last_write = 3;
          // rst_n brings the active set back to the defaults
          active_offset = 0;
          active_seed_x = DEFAULT_SEED_X;
          active_taps = DEFAULT_TAPS;
        end
        2: begin
          // the register file reset at edge 2 brings the default taps
          if (taps == DEFAULT_TAPS) fail($sformatf("%s: shadow taps %h", what, taps));
          presetn_at = 1;
          offset = 0;
          seed_x = DEFAULT_SEED_X;
          taps = DEFAULT_TAPS;
          place(3, 1'b1, REG_CTRL, 32'h1);
          e = 2;
          last_write = 3;
        end
        6: begin
          // the shadow set holds the defaults, and a new seed makes the commit visible
          if (taps != DEFAULT_TAPS) fail($sformatf("%s: shadow taps %h", what, taps));
          presetn_at = 1;
          offset = 0;
          seed_x = trg_rng_u32(setup) | 1;
          place(3, 1'b1, REG_SEED_X, seed_x);
          place(5, 1'b1, REG_CTRL, 32'h1);
          e = 2;
          last_write = 5;
        end
        3: begin
          offset = (active_offset + 5) % spacing;
          place(1, 1'b1, REG_CTRL, 32'h1);
          place(3, 1'b1, REG_MODE, mode_word());
          e = 3;
          last_write = 3;
        end
        default: begin
          seed_x = trg_rng_u32(setup) | 1;
          place(1, 1'b1, REG_SEED_X, seed_x);
          place(3, 1'b1, REG_CTRL, 32'h1);
          place(5, 1'b1, REG_LFSR_TAPS, kind == 4 ? ~taps : taps, kind == 4 ? 4'h0 : 4'hf);
          e = 5;
          last_write = 5;
        end
      endcase

      // the superframe start at e + delta, STATUS held, then CTRL
      sof_at = e + delta;
      if (sof_at < last_write) fail($sformatf("%s: superframe start before the request", what));
      hold_from = e + 2 > last_write + 2 ? e + 2 : last_write + 2;
      hold_to = e + TABLES_BUSY + 2;
      place(hold_from, 1'b0, REG_STATUS, 0, 4'h0, hold_to - hold_from + 1);
      ctrl_at = hold_to + 3;
      place(ctrl_at, 1'b0, REG_CTRL);
      plan_idle(sof_at);
      commit = predict(sof_at, ctrl_model, status_model);
      if (commit) frame(offset, seed_x, taps);
      else frame(active_offset, active_seed_x, active_taps);
      plan_words(1);
      first = next_edge();
      play();

      if ((kind == 1 || kind == 2) && (field("STATUS_TABLES_READY", status_model[hold_from]) != 0 ||
                                       field("STATUS_TABLES_READY", status_model[hold_to]) != 1))
        fail($sformatf("%s: TABLES_READY of the model does not rise between edges %0d and %0d", what,
                       first + hold_from, first + hold_to));
      for (int x = hold_from; x <= hold_to; x++) begin
        if (!bus_ready[x]) fail($sformatf("%s: the held STATUS read did not complete at edge %0d", what, first + x));
        if (field("STATUS_TABLES_READY", bus_data[x]) != field("STATUS_TABLES_READY", status_model[x]))
          fail($sformatf("%s: STATUS %h read at edge %0d, the model gives %h, event at edge %0d", what, bus_data[x],
                         first + x, status_model[x], first + e));
      end
      if (got_at(ctrl_at) != ctrl_model[ctrl_at])
        fail($sformatf("%s: CTRL %h read at edge %0d, the model gives %h", what, got_at(ctrl_at), first + ctrl_at,
                       ctrl_model[ctrl_at]));
      if (model_pending() == commit)
        fail($sformatf("%s: the model %s the commit that its copy %s", what, commit ? "did not take" : "took",
                       commit ? "took" : "left"));
      notes.push_back($sformatf("%s: event at edge %0d, superframe start at edge %0d, commit %0d", what, first + e,
                                first + sof_at, commit));

      // the request left pending is taken at the next superframe start
      active_offset = offset;
      active_seed_x = seed_x;
      active_taps = taps;
      if (!commit) begin
        held_back++;
        frame(offset, seed_x, taps);
        stream.hold_sof = 1'b0;
        wait_commit(what);
      end
    endtask

    task start_bps_run();
      sf_words = words_at_16(8);
      est_mode = EST_BPS;
      trg_channel_set_phase(channel, 0.0, 1e6, 0.4);
      trg_channel_set_point(channel, 1, 4 * sf_words);
      start_modes();
      run_words(3 * sf_words);
    endtask

    task finish_bps_run();
      reading = 1'b1;
      run_words(2 * sf_words);
      drain();
      check_ber_zero(1);
    endtask

    task test_tables_edge();
      int rounds[14][2] = '{'{0, 0}, '{2, TABLES_BUSY - 1}, '{0, TABLES_BUSY - 1}, '{2, TABLES_BUSY},
                            '{1, TABLES_BUSY - 1}, '{1, TABLES_BUSY}, '{3, 0}, '{3, 1}, '{4, 0}, '{4, 1}, '{5, 0},
                            '{5, 1}, '{6, TABLES_BUSY - 1}, '{6, TABLES_BUSY}};
      int held_back = 0;
      start_bps_run();
      active_offset = offset;
      foreach (rounds[r]) boundary_round(rounds[r][0], rounds[r][1], held_back);
      if (held_back == 0) fail("no round left the request pending");
      if (held_back == $size(rounds)) fail("no round committed at its superframe start");
      stream.hold_sof = 1'b0;
      run_words(2 * sf_words);
      drain();
      check_ber_zero(1);
    endtask

    // a read that completes at the edge of a superframe start
    task read_at_sof(bit [11:0] addr, output bit [31:0] data);
      logic [31:0] value;
      sampled_t s;
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1'b1;
      hold_at_sof();
      stream.hold_sof = 1'b0;
      apb.read(addr, value);
      apb_busy = 1'b0;
      s = sampled_at(vif.cycle - 1);
      if (!s.sof || !s.done || s.write || s.addr != addr)
        fail($sformatf("the read of %h did not meet a superframe start", addr));
      data = value;
    endtask

    // a commit of a new offset, requested while superframe starts are held
    task commit_offset_held(int value);
      stream.hold_sof = 1'b1;
      offset = value;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_CTRL, 32'h1, 4'h1);
      channel_follow();
    endtask

    // collisions of the interface chapter that no other test drives
    task test_commit_meet();
      bit [31:0] data;
      sampled_t  s;
      start_bps_run();
      quiet_register_port();

      // a read at the commit edge returns the values from before it
      commit_offset_held(3);
      read_at_sof(REG_CTRL, data);
      if (data != 1) fail($sformatf("CTRL %h read at the commit edge", data));
      settle();
      if (model_pending()) fail("read and commit: the model did not commit");
      run_words(sf_words);
      commit_offset_held(6);
      read_at_sof(REG_STATUS, data);
      if (field("STATUS_COMMIT_PENDING", data) != 1 || field("STATUS_TABLES_READY", data) != 1)
        fail($sformatf("STATUS %h read at the commit edge", data));
      run_words(sf_words);
      commit_offset_held(10);
      read_at_sof(REG_MODE, data);
      if (data != mode_word()) fail($sformatf("MODE %h read at the commit edge", data));
      run_words(sf_words);

      // COMMIT written at the edge of a commit counts in that commit
      commit_offset_held(14);
      write_at_sof("CTRL", 32'h1, "COMMIT at a commit");
      expect_pending(1'b0, "COMMIT at a commit");
      run_words(sf_words);

      // COMMIT written at the edge after a commit sets the request again
      commit_offset_held(17);
      hold_at_sof();
      stream.running = 1'b0;
      plan_start();
      plan_idle(1);
      plan_words(1);
      place(2, 1'b1, REG_CTRL, 32'h1);
      place(4, 1'b0, REG_CTRL);
      play();
      if (got_at(4) != 1) fail($sformatf("CTRL %h after COMMIT at the edge after a commit", got_at(4)));
      offset = 21;
      reg_write(REG_MODE, mode_word());
      channel_follow();
      stream.hold_sof = 1'b0;
      wait_commit("second commit of a COMMIT written after a commit");
      run_words(sf_words);

      // a MODE write at the edge after a commit lands in the shadow set only
      commit_offset_held(23);
      hold_at_sof();
      stream.running = 1'b0;
      offset = 27;
      plan_start();
      plan_idle(1);
      plan_words(1);
      place(2, 1'b1, REG_MODE, mode_word());
      place(4, 1'b0, REG_CTRL);
      place(6, 1'b0, REG_MODE);
      play();
      if (got_at(4) != 0 || got_at(6) != mode_word())
        fail($sformatf("MODE write after a commit: CTRL %h MODE %h", got_at(4), got_at(6)));
      stream.hold_sof = 1'b0;
      run_words(sf_words);

      // rst_n at the edge after a commit discards the word and the commit,
      // and the superframe counter counts the word. The words up to the next
      // superframe start are unframed, so their bit errors go to a point of
      // their own.
      trg_channel_set_point(channel, 2, 0);
      commit_offset_held(29);
      hold_at_sof();
      stream.running = 1'b0;
      reg_write(REG_CTRL, 32'h2, 4'h1);
      reg_read(REG_SUPERFRAMES, data);
      plan_start();
      plan_idle(1);
      plan_words(1);
      rst_n_at = 2;
      place(3, 1'b1, REG_CTRL, 32'h2);
      place(5, 1'b0, REG_CTRL);
      place(7, 1'b0, REG_SUPERFRAMES);
      play();
      if (got_at(5) != 1) fail($sformatf("CTRL %h after rst_n at the edge after a commit", got_at(5)));
      if (got_at(7) != data + 1)
        fail($sformatf("SUPERFRAMES %0d after rst_n at the edge after the count, %0d before", got_at(7), data));
      if (!model_pending()) fail("rst_n after a commit: the model cleared the request");
      stream.hold_sof = 1'b0;
      wait_commit("request kept by rst_n at the edge after its commit");
      run_words(sf_words);

      // COMMIT written while rst_n is asserted: the request is set. The
      // words up to the next superframe start are unframed and derotated by
      // the NCO alone.
      stream.hold_sof = 1'b1;
      offset = 20;
      reg_write(REG_MODE, mode_word());
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1'b1;
      fork
        apb.write(REG_CTRL, 32'h1, 4'h1);
        begin
          settle();
          vif.rst_n = 1'b0;
          settle();
          vif.rst_n = 1'b1;
        end
      join
      apb_busy = 1'b0;
      s = sampled_at(vif.cycle - 1);
      if (!s.write || s.rst_n || s.addr != REG_CTRL)
        fail("the COMMIT write did not meet the edge of rst_n");
      expect_pending(1'b1, "COMMIT under rst_n");
      tables_written();
      channel_follow();
      stream.hold_sof = 1'b0;
      wait_commit("COMMIT written under rst_n");
      trg_channel_set_point(channel, 3, sf_words);
      run_words(2 * sf_words);

      // presetn at the commit edge: the word takes the set, and the register
      // file reset an edge later leaves the defaults and no request
      quiet_register_port();
      stream.hold_sof = 1'b1;
      offset = 25;
      seed_x = trg_rng_u32(setup) | 1;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_SEED_X, seed_x);
      reg_write(REG_CTRL, 32'h1, 4'h1);
      channel_follow();
      hold_at_sof();
      stream.running = 1'b0;
      plan_start();
      plan_idle(1);
      plan_words(1);
      presetn_at = 1;
      place(3, 1'b0, REG_CTRL);
      place(5, 1'b0, REG_MODE);
      place(7, 1'b0, REG_SEED_X);
      play();
      if (data_at(2) != 1 || got_at(3) != 0)
        fail($sformatf("presetn at a commit: CTRL shows %h after the edge and %h after the next", data_at(2),
                       got_at(3)));
      if (got_at(5) != default_value("MODE") || got_at(7) != DEFAULT_SEED_X)
        fail($sformatf("presetn at a commit: MODE %h SEED_X %h", got_at(5), got_at(7)));
      if (model_pending()) fail("presetn and commit: request left pending");
      stream.hold_sof = 1'b0;
      reading = 1'b1;
      run_words(3 * sf_words);
      drain();
      check_ber_zero(1);
      check_ber_zero(3);
    endtask

    // bus sequences outside the protocol, driven at the pins

    task bus(bit sel, bit enable, bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      settle();
      vif.psel    = sel;
      vif.penable = enable;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = data;
      vif.pstrb   = strb;
    endtask

    task bus_idle();
      bus(1'b0, 1'b0, 1'b0, 12'(trg_rng_u32(rng)), trg_rng_u32(rng), 4'(trg_rng_u32(rng)));
    endtask

    task take_bus();
      quiet_register_port();
      apb_busy = 1'b1;
    endtask

    task give_bus();
      bus_idle();
      apb_busy = 1'b0;
    endtask

    task expect_value(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] data;
      reg_read(addr, data);
      if (data != expected) fail($sformatf("%s: %h reads %h, expected %h", what, addr, data, expected));
    endtask

    // transfers within the protocol whose strobes or data are unusual
    task test_apb_strobes();
      bit [31:0] value;
      bit [31:0] data;
      bit [31:0] counters[6];
      bit        error;
      bit [11:0] read_only[] = '{REG_ID, REG_STATUS, REG_FREQ, REG_SLIPS_X, REG_SUPERFRAMES,
                                 REG_PILOT_POWER, REG_ERROR_POWER};
      bit [11:0] unmapped[] = '{12'h034, 12'h05c, 12'h068, 12'h070, 12'hffc};
      start_bps_run();

      // SNAPSHOT and CLEAR without pstrb[0] do nothing
      read_counters(counters);
      if (counters[5] < 2) fail($sformatf("SUPERFRAMES %0d after three superframes", counters[5]));
      run_words(2 * sf_words);
      reg_write(REG_CTRL, 32'h6, 4'he);
      value = counters[5];
      expect_value(REG_SUPERFRAMES, value, "SNAPSHOT without pstrb[0]");
      read_counters(counters);
      if (counters[5] < value + 2)
        fail($sformatf("SUPERFRAMES %0d, %0d before a CLEAR without pstrb[0]", counters[5], value));

      // writes of 0 leave a pending request, and MODE and LFSR_TAPS writes
      // without strobes change nothing and leave the tables ready
      quiet_register_port();
      stream.hold_sof = 1'b1;
      reg_write(REG_CTRL, 32'h1, 4'h1);
      reg_write(REG_CTRL, 32'h0, 4'hf);
      reg_write(REG_CTRL, 32'h0, 4'h1);
      expect_pending(1'b1, "after writes of 0 to CTRL");
      reg_write(REG_MODE, 32'hffff_ffff, 4'h0);
      reg_read(REG_STATUS, data);
      if (field("STATUS_TABLES_READY", data) != 1)
        fail($sformatf("STATUS %h after a MODE write without strobes", data));
      expect_value(REG_MODE, mode_word(), "MODE write without strobes");
      reg_write(REG_LFSR_TAPS, ~taps, 4'h0);
      reg_read(REG_STATUS, data);
      if (field("STATUS_TABLES_READY", data) != 1)
        fail($sformatf("STATUS %h after an LFSR_TAPS write without strobes", data));
      expect_value(REG_LFSR_TAPS, taps, "LFSR_TAPS write without strobes");
      stream.hold_sof = 1'b0;
      wait_commit("request after writes of 0");

      // writes to read-only and unmapped offsets set pslverr whatever their
      // strobes and change nothing
      for (int strb = 0; strb < 16; strb += 5) begin
        foreach (read_only[r]) begin
          access(1'b1, read_only[r], trg_rng_u32(setup), 4'(strb), data, error);
          if (!error) fail($sformatf("write of %h with strobes %b without pslverr", read_only[r], 4'(strb)));
        end
        foreach (unmapped[a]) begin
          access(1'b1, unmapped[a], trg_rng_u32(setup), 4'(strb), data, error);
          if (!error) fail($sformatf("write of %h with strobes %b without pslverr", unmapped[a], 4'(strb)));
        end
      end
      expect_named("ID", hdr("ID_VALUE"), "after writes to read-only offsets");
      finish_bps_run();
    endtask

    // bus sequences outside the protocol, with the outcomes of the interface chapter
    task test_apb_sequences();
      bit [31:0] value;
      bit [31:0] data;
      start_bps_run();

      // the checker's bus order assertions expect a compliant master
      vif.bus_order_checks = 1'b0;

      // penable high without a setup phase completes a transfer
      value = trg_rng_u32(setup);
      take_bus();
      bus(1'b1, 1'b1, 1'b1, REG_SEED_Y, value, 4'hf);
      bus(1'b1, 1'b1, 1'b0, REG_ID, 0, 4'h0);
      give_bus();
      expect_value(REG_SEED_Y, value, "write without a setup phase");
      seed_y = value;

      // psel low in the access phase completes nothing
      take_bus();
      bus(1'b1, 1'b0, 1'b1, REG_SEED_Y, ~value, 4'hf);
      bus(1'b0, 1'b1, 1'b1, REG_SEED_Y, ~value, 4'hf);
      bus(1'b1, 1'b0, 1'b0, REG_SEED_Y, 0, 4'h0);
      bus(1'b0, 1'b1, 1'b0, REG_SEED_Y, 0, 4'h0);
      give_bus();
      expect_value(REG_SEED_Y, value, "write with psel low in the access phase");

      // held reads repeat; a held MODE write leaves the jump engine alone
      take_bus();
      bus(1'b1, 1'b0, 1'b0, REG_STATUS, 0, 4'h0);
      repeat (6) bus(1'b1, 1'b1, 1'b0, REG_STATUS, 0, 4'h0);
      repeat (4) bus(1'b1, 1'b1, 1'b0, REG_FREQ, 0, 4'h0);
      bus(1'b1, 1'b0, 1'b1, REG_MODE, mode_word(), 4'hf);
      repeat (9) bus(1'b1, 1'b1, 1'b1, REG_MODE, mode_word(), 4'h1);
      bus(1'b1, 1'b0, 1'b0, REG_STATUS, 0, 4'h0);
      repeat (26) bus(1'b1, 1'b1, 1'b0, REG_STATUS, 0, 4'h0);
      give_bus();

      // a held CLEAR zeroes the counters at every edge while superframes are counted
      reg_write(REG_CTRL, 32'h2, 4'h1);
      take_bus();
      bus(1'b1, 1'b0, 1'b1, REG_CTRL, 32'h4, 4'h1);
      repeat (3 * sf_words) bus(1'b1, 1'b1, 1'b1, REG_CTRL, 32'h4, 4'h1);
      give_bus();
      reg_write(REG_CTRL, 32'h2, 4'h1);
      reg_read(REG_SUPERFRAMES, data);
      if (data > 1) fail($sformatf("SUPERFRAMES %0d right after a held CLEAR", data));

      // a COMMIT held across a commit sets the request again
      quiet_register_port();
      stream.hold_sof = 1'b1;
      offset = 7;
      reg_write(REG_MODE, mode_word());
      channel_follow();
      take_bus();
      hold_at_sof();
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b1;
      vif.paddr   = REG_CTRL;
      vif.pwdata  = 32'h1;
      vif.pstrb   = 4'h1;
      // the first COMMIT completes an edge ahead of the superframe start
      bus(1'b1, 1'b1, 1'b1, REG_CTRL, 32'h1, 4'h1);
      stream.hold_sof = 1'b0;
      bus(1'b1, 1'b1, 1'b1, REG_CTRL, 32'h1, 4'h1);
      stream.hold_sof = 1'b1;
      repeat (4) bus(1'b1, 1'b1, 1'b1, REG_CTRL, 32'h1, 4'h1);
      give_bus();
      if (sof_edges.size() == 0 || !sampled_at(sof_edges[$]).write || sampled_at(sof_edges[$]).addr != REG_CTRL ||
          sampled_at(sof_edges[$] - 1).addr != REG_CTRL || !sampled_at(sof_edges[$] - 1).write)
        fail("the superframe start did not fall inside the held COMMIT");
      expect_pending(1'b1, "COMMIT held across a commit");
      offset = 12;
      reg_write(REG_MODE, mode_word());
      channel_follow();
      stream.hold_sof = 1'b0;
      wait_commit("second commit of a held COMMIT");

      // the values at the completing edge count, not those of the setup phase
      take_bus();
      value = trg_rng_u32(setup);
      bus(1'b1, 1'b0, 1'b1, REG_SEED_Y, ~value, 4'hf);
      bus(1'b1, 1'b1, 1'b1, REG_LOOP_INIT, value, 4'h3);
      bus(1'b1, 1'b0, 1'b1, REG_SEED_Y, ~value, 4'hf);
      bus(1'b1, 1'b1, 1'b0, REG_ID, ~value, 4'hf);
      give_bus();
      expect_value(REG_SEED_Y, seed_y, "address changed in the access phase");
      expect_value(REG_LOOP_INIT, value & 32'h0000_ffff, "strobes changed in the access phase");
      reg_write(REG_LOOP_INIT, 0);
      vif.bus_order_checks = 1'b1;
      finish_bps_run();
    endtask

    // LOCK with the reserved WIN_LOG2, LOSS_RUN and LOCK_RUN codes through a
    // loss and a return, then ERR_SHIFT on either side of the pilot SNR. At
    // 17 dB the estimate is about 50, below 2^7 - 1 and above 2^3 - 1, and
    // windows of 32 pilot positions keep it within a few percent.
    task test_lock_reserved();
      int        window_words = words_per_window(3);
      int        long_words = words_per_window(5);
      longint    rises;
      est_mode = EST_BPS;
      sf_words = words_at_16(16);
      trg_channel_set_noise(channel, 17.0);
      trg_channel_set_phase(channel, 100e3, 0.0, 0.3);
      start_modes(prep("LOCK_WIN_LOG2", 1) | prep("LOCK_ERR_SHIFT", 2));
      await_lock(8 * sf_words + 4 * window_words + latency, "with reserved LOCK codes");
      inject_until_unlocked(FILL_ZERO, window_words, 3, "all-zero input with LOSS_RUN 0");
      await_lock(4 * sf_words + 4 * window_words + latency, "signal back with LOCK_RUN 0");
      notes.push_back($sformatf("lock fell at word %0d and rose again at word %0d", fall_word, rise_word));

      quiet_register_port();
      write_named("LOCK", prep("LOCK_WIN_LOG2", 5) | prep("LOCK_ERR_SHIFT", 7) | prep("LOCK_LOSS_RUN", 1) |
                          prep("LOCK_LOCK_RUN", 1));
      commit_set(1'b0);
      wait_commit("LOCK with ERR_SHIFT 7");
      reading = 1'b1;
      run_words(3 * long_words + 2 * latency);
      rises = lock_rises;
      run_words(4 * long_words);
      if (locked_out || lock_rises != rises) fail("lock with ERR_SHIFT 7 at 17 dB");
      quiet_register_port();
      write_named("LOCK", prep("LOCK_WIN_LOG2", 5) | prep("LOCK_ERR_SHIFT", 3) | prep("LOCK_LOSS_RUN", 1) |
                          prep("LOCK_LOCK_RUN", 2));
      commit_set(1'b0);
      reading = 1'b1;
      await_lock(4 * sf_words + 4 * long_words + latency, "with ERR_SHIFT 3 at 17 dB");
      run_words(long_words);
    endtask

    // FORMAT 3 acts as 64QAM in both BPS modes, beside FORMAT 2
    task test_format_reserved();
      real ber;
      est_mode = EST_BPS;
      format = FORMAT_64QAM;
      sf_words = words_at_16(16);
      trg_channel_set_noise(channel, 30.0);
      trg_channel_set_phase(channel, 100e3, 2e6, 0.5);
      trg_channel_set_point(channel, 1, 4 * sf_words);
      note_mode(", FORMAT 3 and 2 in turn");
      start_modes();
      for (int step = 0; step < 4; step++) begin
        est_mode = step < 2 ? EST_BPS : EST_BLIND;
        quiet_register_port();
        stream.hold_sof = 1'b1;
        reg_write(REG_MODE, mode_word() | (step % 2 ? 32'h0 : 32'h3));
        reg_write(REG_CTRL, 32'h1, 4'h1);
        stream.hold_sof = 1'b0;
        wait_commit($sformatf("MODE step %0d", step));
        reading = 1'b1;
        run_words(4 * sf_words);
      end
      drain();
      ber = trg_channel_errors(channel, 1) / trg_channel_bits(channel, 1);
      notes.push_back($sformatf("BER %0.3e", ber));
      if (trg_channel_bits(channel, 1) == 0) fail("no payload bit was counted");
      // a wrong slicer shows as a BER of 0.1 or more
      if (ber > 2e-2) fail($sformatf("BER %0.3e with FORMAT 3 and 2", ber));
    endtask

    // Spread of the proportional term err >>> GAIN_P. Every slope error in
    // pilot-only mode is one estimate difference of variance v / 2, or v when
    // LANES > S, scaled by 2^(12 - log2(SPAN)). With polarization averaging
    // off, v doubles and the two differences are summed at half that scale,
    // so both settings give the spread of v at V = 1 and 2^(11 - log2(SPAN)).
    function real proportional_spread(real snr_db);
      real payload = format == FORMAT_QPSK ? 2592.0 : format == FORMAT_16QAM ? 2560.0 : 2688.0;
      real noise = payload / 10.0 ** (snr_db / 10.0) + 1.0 / 6.0;
      int  span = lanes > spacing ? lanes : spacing;
      real pairs = lanes > spacing ? 2.0 : 1.0;
      real radians = $sqrt(pairs * noise / (2.0 * 2592.0));
      return radians * 4096.0 / (2.0 * $acos(-1.0)) * 2048.0 / span / 2.0 ** gain_p;
    endfunction

    // FREQ read through a stretch must never pass the clamp, and its mean
    // over the second half must lie within the tolerance of the expected value
    task freq_stretch(longint words, int expected, real tolerance, string what);
      bit [31:0] value;
      longint    stop = stream.words + words;
      longint    settled = stream.words + words / 2;
      real       sum = 0.0;
      int        reads = 0;
      real       mean;
      while (stream.words < stop) begin
        reg_read(REG_FREQ, value);
        if (signed'(value) > FMAX || signed'(value) < -FMAX)
          fail($sformatf("%s: FREQ %0d beyond the clamp", what, signed'(value)));
        if (stream.words >= settled) begin
          sum += real'(signed'(value));
          reads++;
        end
        clocks(3);
      end
      mean = sum / reads;
      notes.push_back($sformatf("%s: FREQ mean %0.1f over %0d reads of the second half, %0d +/- %0.1f expected",
                                what, mean, reads, expected, tolerance));
      if (mean < expected - tolerance || mean > expected + tolerance)
        fail($sformatf("%s: FREQ mean %0.1f, %0d +/- %0.1f expected", what, mean, expected, tolerance));
    endtask

    // offsets beyond and at the tracking limit on both sides; the loop
    // starts at the clamp so that it needs no long acquisition
    task test_freq_limit();
      real   plan[4] = '{-250e6, 250e6, -200e6, 200e6};
      int    words = words_at_16(384);
      real   snr = 22.0;
      real   tolerance;
      est_mode = EST_PILOT;
      trg_channel_set_noise(channel, snr);
      trg_channel_set_phase(channel, 0.0, plan[0], 0.2);
      trg_channel_set_point(channel, 1, 0);
      loop_init = -(FMAX + 1000);
      note_mode(", offsets of 250 and 200 MHz");
      start_modes();
      for (int k = 0; k < 4; k++) begin
        // a commit with the loop off loads the integrator from LOOP_INIT
        if (k > 0) begin
          loop_init = plan[k] > 0 ? FMAX + 1000 : -(FMAX + 1000);
          trg_channel_set_phase(channel, 0.0, plan[k], 0.2);
          quiet_register_port();
          loop_enable = 1'b0;
          commit_modes(1'b0);
          wait_commit($sformatf("LOOP_INIT for %0.0f MHz", plan[k] / 1e6));
          run_words(K_FO + 8);
          loop_enable = 1'b1;
          commit_modes(1'b0);
          wait_commit($sformatf("loop enable for %0.0f MHz", plan[k] / 1e6));
          reading = 1'b1;
        end
        // 250 MHz holds the loop on the clamp, so 0.2 MHz applies there. 200 MHz
        // lies only 0.6 units beyond FMAX, so the loop is hardly pulled onto
        // the clamp and noise lifts FREQ inward of it. The proportional term
        // adds 0.4 of its spread on each word with a slope error, and the
        // integrator, held on one side by the clamp, a little more, so that
        // mean may lie up to one spread inside the clamp.
        if (plan[k] > 210e6 || plan[k] < -210e6) tolerance = 0.2e6 / BAUD * 16777216.0;
        else tolerance = proportional_spread(snr);
        freq_stretch(words, plan[k] > 0 ? FMAX : -FMAX, tolerance,
                     $sformatf("%0.0f MHz", plan[k] / 1e6));
      end
      drain();
    endtask

    // planned edges

    function void plan_start();
      planned.delete();
      accesses.delete();
      presetn_at = -1;
      rst_n_at = -1;
    endfunction

    // the channel's next superframes, drawn now while it waits at a superframe start
    function void plan_channel(int superframes);
      data_t    data;
      pilot_t   pilot;
      int       sof;
      planned_t edge_plan;
      for (int w = 0; w < superframes * sf_words; w++) begin
        edge_plan.index = trg_channel_next(channel, data, sof, pilot);
        edge_plan.valid = 1'b1;
        edge_plan.sof   = sof[0];
        edge_plan.data  = data;
        if (w % sf_words == 0 && !sof[0]) fail("the channel is not at a superframe start");
        planned.push_back(edge_plan);
      end
    endfunction

    // whole superframes of all-zero words in place of the channel's, so its framing carries on after them
    function void plan_zero(int superframes);
      planned_t edge_plan;
      for (int w = 0; w < superframes * sf_words; w++) begin
        edge_plan.index = -1;
        edge_plan.valid = 1'b1;
        edge_plan.sof   = w % sf_words == 0;
        edge_plan.data  = '0;
        planned.push_back(edge_plan);
      end
    endfunction

    // the channel's next words, the first of them a superframe start unless told
    function void plan_words(int words, bit from_sof = 1'b1);
      data_t    data;
      pilot_t   pilot;
      int       sof;
      planned_t edge_plan;
      for (int w = 0; w < words; w++) begin
        edge_plan.index = trg_channel_next(channel, data, sof, pilot);
        edge_plan.valid = 1'b1;
        edge_plan.sof   = sof[0];
        edge_plan.data  = data;
        if (w == 0 && from_sof && !sof[0]) fail("the channel is not at a superframe start");
        planned.push_back(edge_plan);
      end
    endfunction

    function void plan_idle(int edges);
      planned_t edge_plan;
      edge_plan.index = -1;
      edge_plan.valid = 1'b0;
      edge_plan.sof   = 1'b0;
      edge_plan.data  = '0;
      repeat (edges) planned.push_back(edge_plan);
    endfunction

    function void place(int at, bit write, bit [11:0] addr, bit [31:0] data = 0, bit [3:0] strb = 4'hf,
                        int held = 1);
      access_t access;
      if (at < 1) fail($sformatf("a transfer placed at edge offset %0d has no setup phase", at));
      foreach (accesses[k])
        if (accesses[k].at - 1 < at + held && at - 1 < accesses[k].at + accesses[k].held)
          fail($sformatf("transfers placed at edge offsets %0d and %0d overlap", accesses[k].at, at));
      access.at    = at;
      access.held  = held;
      access.write = write;
      access.addr  = addr;
      access.data  = data;
      access.strb  = write ? strb : 4'h0;
      access.got   = 0;
      accesses.push_back(access);
    endfunction

    function bit [31:0] data_at(int at);
      if (!bus_data.exists(at)) fail($sformatf("edge offset %0d was not played", at));
      return bus_data[at];
    endfunction

    function bit [31:0] got_at(int at);
      foreach (accesses[k]) if (accesses[k].at == at && !accesses[k].write) return accesses[k].got;
      fail($sformatf("no read was placed at edge offset %0d", at));
      return 0;
    endfunction

    // A copy of the model runs the planned edges with the transfers and
    // resets placed on them, and a superframe-start word at offset sof_at
    // where no word is planned yet. Returns whether the copy commits, and
    // gives what reads of CTRL and STATUS that complete at each offset return.
    function bit predict(int sof_at, output bit [31:0] ctrl_read[], output bit [31:0] status_read[]);
      chandle      copy = trg_model_copy(model);
      int unsigned commits_before = trg_model_commits(copy);
      int          last = planned.size() > sof_at ? planned.size() - 1 : sof_at;
      bit          ready = vif.pready === 1'b1;
      bit          commit;
      bit          valid;
      bit          sof;
      data_t       data;
      bit          write;
      bit [11:0]   addr;
      bit [31:0]   wdata;
      bit [3:0]    strb;
      foreach (accesses[k])
        if (accesses[k].at + accesses[k].held - 1 > last) last = accesses[k].at + accesses[k].held - 1;
      if (presetn_at > last) last = presetn_at;
      if (rst_n_at > last) last = rst_n_at;
      ctrl_read = new[last + 1];
      status_read = new[last + 1];
      for (int t = 0; t <= last; t++) begin
        valid = t == sof_at;
        sof   = valid;
        data  = '0;
        write = 1'b0;
        addr  = 0;
        wdata = 0;
        strb  = 0;
        if (t < planned.size()) begin
          valid = planned[t].valid;
          sof   = planned[t].sof;
          data  = planned[t].data;
        end
        foreach (accesses[k])
          if (accesses[k].write && t >= accesses[k].at && t < accesses[k].at + accesses[k].held) begin
            write = ready;
            addr  = accesses[k].addr;
            wdata = accesses[k].data;
            strb  = accesses[k].strb;
          end
        ctrl_read[t] = trg_model_read(copy, int'(REG_CTRL));
        status_read[t] = trg_model_read(copy, int'(REG_STATUS));
        trg_model_edge(copy, int'(t != rst_n_at), int'(t != presetn_at), int'(valid), int'(sof), data, int'(write),
                       int'(addr), wdata, int'(strb));
        ready = t != presetn_at;
      end
      commit = trg_model_commits(copy) != commits_before;
      trg_model_free(copy);
      return commit;
    endfunction

    function bit model_locked();
      return trg_model_read(model, int'(REG_STATUS)) & 32'h1;
    endfunction

    // A copy of the model runs the planned edges, from the next one on,
    // without the transfers and resets placed on them. Returns the offset
    // of the first edge after which its STATUS.LOCK reads as given, or -1.
    function int lock_edge(bit locked);
      chandle copy = trg_model_copy(model);
      int     found = -1;
      foreach (planned[t]) begin
        trg_model_edge(copy, 1, 1, int'(planned[t].valid), int'(planned[t].sof), planned[t].data, 0, 0, 0, 0);
        if ((trg_model_read(copy, int'(REG_STATUS)) & 32'h1) == 32'(locked)) begin
          found = t;
          break;
        end
      end
      trg_model_free(copy);
      return found;
    endfunction

    // Drives the planned edges from the next one on, with the placed
    // transfers and resets, and then one idle edge. The stream is left
    // waiting at the channel's next superframe start.
    task play();
      longint first = next_edge();
      int     last = planned.size() - 1;
      bit     reset_seen = presetn_at >= 0 || rst_n_at >= 0;
      bit     held = 1'b0;
      foreach (accesses[k]) begin
        if (accesses[k].at + accesses[k].held - 1 > last) last = accesses[k].at + accesses[k].held - 1;
        if (accesses[k].held > 1) held = 1'b1;
      end
      if (presetn_at > last) last = presetn_at;
      if (rst_n_at > last) last = rst_n_at;
      bus_data.delete();
      bus_ready.delete();
      bus_error.delete();
      // held transfers are outside the protocol that the checker's bus order assertions expect
      if (held) vif.bus_order_checks = 1'b0;
      apb_busy = 1'b1;
      for (int t = 0; t <= last + 1; t++) begin
        if (t > 0) settle();
        if (next_edge() != first + t) fail($sformatf("planned edge %0d driven for edge %0d", first + t, next_edge()));
        if (t < planned.size()) begin
          vif.in_valid = planned[t].valid;
          vif.in_sof   = planned[t].sof;
          vif.in_data  = planned[t].data;
          vif.in_index = planned[t].index;
        end else begin
          vif.in_valid = 1'b0;
          vif.in_sof   = 1'b0;
          vif.in_data  = '0;
          vif.in_index = -1;
        end
        vif.presetn = t != presetn_at;
        vif.rst_n   = t != rst_n_at;
        vif.psel    = 1'b0;
        vif.penable = 1'b0;
        foreach (accesses[k])
          if (t >= accesses[k].at - 1 && t < accesses[k].at + accesses[k].held) begin
            vif.psel    = 1'b1;
            vif.penable = t >= accesses[k].at;
            vif.pwrite  = accesses[k].write;
            vif.paddr   = accesses[k].addr;
            vif.pwdata  = accesses[k].data;
            vif.pstrb   = accesses[k].strb;
          end
        // the read data shows from the setup phase on and is sampled before
        // the edge; the idle edge at the end returns right after its drivers
        if (t <= last) begin
          #0.6;
          bus_data[t]  = vif.prdata;
          bus_ready[t] = vif.pready === 1'b1;
          bus_error[t] = vif.pslverr === 1'b1;
        end
      end
      foreach (accesses[k]) if (!accesses[k].write) accesses[k].got = bus_data[accesses[k].at];
      if (held) vif.bus_order_checks = 1'b1;
      apb_busy = 1'b0;
      if (reset_seen) tables_written();
      planned.delete();
      stream.hold_sof = 1'b1;
      stream.running  = 1'b1;
    endtask

    // event meets

    // BPS at 24 dB and 100 kHz, superframes of 16 words at LANES = 16
    function void noisy_bps();
      est_mode = EST_BPS;
      sf_words = words_at_16(16);
      trg_channel_set_noise(channel, 24.0);
      trg_channel_set_phase(channel, 100e3, 0.0, 0.3);
    endfunction

    // lock windows of at least 16 words, so that no other window closes
    // within 16 edges of the one that turns the lock
    function bit [31:0] meet_lock();
      int k = 3;
      while (words_per_window(k) < 16) k++;
      return prep("LOCK_WIN_LOG2", k) | prep("LOCK_ERR_SHIFT", 2) | prep("LOCK_LOSS_RUN", 1) |
             prep("LOCK_LOCK_RUN", 1);
    endfunction

    function int meet_words();
      return words_per_window(int'(field("LOCK_WIN_LOG2", meet_lock())));
    endfunction

    task await_model_lock(string what);
      longint limit = stream.words + 8 * sf_words + 4 * meet_words() + latency;
      while (!model_locked()) begin
        @(posedge vif.clk);
        if (stream.words > limit) fail($sformatf("no lock within %0d words %s", limit, what));
      end
    endtask

    // The lock returns on the channel's superframes or falls on all-zero
    // ones in their place. at is the offset of the edge at which STATUS.LOCK
    // turns, as the model decides it.
    task lock_turn(bit locked, output int at);
      int superframes = (4 * meet_words() + latency + 8 + sf_words - 1) / sf_words;
      string what = locked ? "lock" : "loss of lock";
      quiet_register_port();
      hold_at_sof();
      stream.running = 1'b0;
      plan_start();
      if (model_locked() == locked) fail($sformatf("the model is already in the state of the %s", what));
      if (locked) plan_channel(superframes);
      else plan_zero(superframes);
      at = lock_edge(locked);
      if (at < 2) fail($sformatf("no %s within the %0d planned words", what, planned.size()));
      notes.push_back($sformatf("%s at edge %0d", what, next_edge() + at));
    endtask

    // Requests of the register file meet the edge at which a closed lock
    // window turns STATUS.LOCK: SNAPSHOT, CLEAR, both in one write, a read
    // and presetn. The lock-loss counter shows the increment. Every read is
    // also held to the model by the scoreboard.
    task test_event_meet();
      bit [31:0] counters[6];
      bit [31:0] value;
      bit [31:0] losses;
      int        at;
      noisy_bps();
      note_mode($sformatf(", LOCK %h, windows of %0d words", meet_lock(), meet_words()));
      start_modes(meet_lock());
      await_model_lock("after the first commit");
      run_words(sf_words);
      quiet_register_port();
      read_counters(counters);
      losses = counters[4];

      // SNAPSHOT and a lock loss
      lock_turn(1'b0, at);
      place(at, 1'b1, REG_CTRL, 32'h2);
      place(at + 2, 1'b0, REG_LOSSES);
      place(at + 4, 1'b0, REG_STATUS);
      play();
      value = got_at(at + 2);
      if (value != losses) fail($sformatf("SNAPSHOT at a lock loss gave LOSSES %0d, %0d before it", value, losses));
      value = got_at(at + 4);
      if (value[0] != 1'b0) fail($sformatf("STATUS %h after the lock loss", value));
      read_counters(counters);
      if (counters[4] != losses + 1)
        fail($sformatf("LOSSES %0d after a loss met by SNAPSHOT, %0d before", counters[4], losses));
      losses = counters[4];

      // a read at the edge where the lock returns, then CLEAR between two
      // reads of each power register and a read of the snapshot
      lock_turn(1'b1, at);
      place(at, 1'b0, REG_STATUS);
      place(at + 2, 1'b0, REG_STATUS);
      place(at + 4, 1'b0, REG_PILOT_POWER);
      place(at + 6, 1'b0, REG_ERROR_POWER);
      place(at + 8, 1'b1, REG_CTRL, 32'h4);
      place(at + 10, 1'b0, REG_PILOT_POWER);
      place(at + 12, 1'b0, REG_ERROR_POWER);
      place(at + 14, 1'b0, REG_LOSSES);
      play();
      value = got_at(at);
      if (value[0] != 1'b0) fail($sformatf("STATUS %h read at the edge of the lock", value));
      value = got_at(at + 2);
      if (value[0] != 1'b1) fail($sformatf("STATUS %h read after the edge of the lock", value));
      if (got_at(at + 4) == 0 || got_at(at + 6) == 0)
        fail($sformatf("PILOT_POWER %0d ERROR_POWER %0d after a window of noisy pilots", got_at(at + 4),
                       got_at(at + 6)));
      if (got_at(at + 10) != got_at(at + 4) || got_at(at + 12) != got_at(at + 6))
        fail($sformatf("CLEAR changed PILOT_POWER from %0d to %0d and ERROR_POWER from %0d to %0d", got_at(at + 4),
                       got_at(at + 10), got_at(at + 6), got_at(at + 12)));
      if (got_at(at + 14) != losses)
        fail($sformatf("CLEAR changed the LOSSES snapshot from %0d to %0d", losses, got_at(at + 14)));
      read_counters(counters);
      if (counters[4] != 0) fail($sformatf("LOSSES %0d after CLEAR", counters[4]));

      // CLEAR and a lock loss
      lock_turn(1'b0, at);
      place(at, 1'b1, REG_CTRL, 32'h4);
      place(at + 2, 1'b1, REG_CTRL, 32'h2);
      place(at + 4, 1'b0, REG_LOSSES);
      play();
      if (got_at(at + 4) != 0) fail($sformatf("LOSSES %0d after CLEAR at a lock loss", got_at(at + 4)));

      // presetn and the window that brings the lock back
      lock_turn(1'b1, at);
      presetn_at = at;
      place(at + 2, 1'b0, REG_STATUS);
      place(at + 4, 1'b0, REG_PILOT_POWER);
      place(at + 6, 1'b0, REG_ERROR_POWER);
      play();
      value = got_at(at + 2);
      if (value[0] != 1'b1) fail($sformatf("STATUS %h after presetn at the edge of the lock", value));
      if (got_at(at + 4) != 0 || got_at(at + 6) != 0)
        fail($sformatf("PILOT_POWER %0d ERROR_POWER %0d after presetn at a window close", got_at(at + 4),
                       got_at(at + 6)));

      // presetn and a lock loss
      lock_turn(1'b0, at);
      presetn_at = at;
      place(at + 2, 1'b0, REG_STATUS);
      place(at + 4, 1'b1, REG_CTRL, 32'h2);
      place(at + 6, 1'b0, REG_LOSSES);
      place(at + 8, 1'b0, REG_ERROR_POWER);
      play();
      value = got_at(at + 2);
      if (value[0] != 1'b0) fail($sformatf("STATUS %h after presetn at a lock loss", value));
      if (got_at(at + 6) != 0 || got_at(at + 8) != 0)
        fail($sformatf("LOSSES %0d ERROR_POWER %0d after presetn at a lock loss", got_at(at + 6), got_at(at + 8)));

      // one loss counted, then SNAPSHOT and CLEAR in one write meet the next
      lock_turn(1'b1, at);
      play();
      lock_turn(1'b0, at);
      play();
      lock_turn(1'b1, at);
      play();
      lock_turn(1'b0, at);
      place(at, 1'b1, REG_CTRL, 32'h6);
      place(at + 2, 1'b0, REG_LOSSES);
      place(at + 4, 1'b1, REG_CTRL, 32'h2);
      place(at + 6, 1'b0, REG_LOSSES);
      play();
      if (got_at(at + 2) != 1 || got_at(at + 6) != 0)
        fail($sformatf("SNAPSHOT and CLEAR at a lock loss: snapshot %0d, then %0d; 1 and 0 expected", got_at(at + 2),
                       got_at(at + 6)));

      stream.hold_sof = 1'b0;
      reading = 1'b1;
      await_model_lock("after the last loss");
      run_words(2 * sf_words);
    endtask

    // presetn at the edge that accepts the first superframe start after
    // rst_n, then both resets at a superframe start with a request pending
    task test_reset_sof();
      bit [31:0] counters[6];
      bit [31:0] value;
      noisy_bps();
      note_mode();
      start_modes();
      run_words(3 * sf_words);
      quiet_register_port();
      read_counters(counters);
      if (counters[5] == 0) fail("no superframe counted");

      // rst_n with the channel held at a superframe start
      hold_at_sof();
      stream.running = 1'b0;
      vif.rst_n = 1'b0;
      settle();
      vif.rst_n = 1'b1;
      tables_written();
      reg_read(REG_STATUS, value);
      if (field("STATUS_FRAMED", value) != 0) fail($sformatf("STATUS %h after rst_n", value));
      hold_at_sof();
      stream.running = 1'b0;
      plan_start();
      plan_idle(2);
      plan_channel(1);
      presetn_at = 2;
      place(2, 1'b0, REG_STATUS);
      place(4, 1'b0, REG_STATUS);
      place(6, 1'b1, REG_CTRL, 32'h2);
      place(8, 1'b0, REG_SUPERFRAMES);
      play();
      value = got_at(2);
      if (field("STATUS_FRAMED", value) != 0)
        fail($sformatf("STATUS %h read at the edge of the first superframe start", value));
      value = got_at(4);
      if (field("STATUS_FRAMED", value) != 1)
        fail($sformatf("STATUS %h after presetn at the first superframe start", value));
      if (got_at(8) != 0)
        fail($sformatf("SUPERFRAMES %0d after presetn at a superframe start, 0 expected", got_at(8)));
      stream.hold_sof = 1'b0;
      run_words(2 * sf_words);

      // both resets at a superframe start: the shadow set, the request and the framing are gone
      quiet_register_port();
      stream.hold_sof = 1'b1;
      offset = 9;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_CTRL, 32'h1, 4'h1);
      expect_pending(1'b1, "before both resets");
      hold_at_sof();
      stream.running = 1'b0;
      plan_start();
      plan_idle(2);
      plan_channel(1);
      presetn_at = 2;
      rst_n_at = 2;
      place(4, 1'b0, REG_CTRL);
      place(6, 1'b0, REG_STATUS);
      place(8, 1'b0, REG_MODE);
      place(10, 1'b1, REG_CTRL, 32'h2);
      place(12, 1'b0, REG_SUPERFRAMES);
      play();
      offset = 0;
      if (got_at(4) != 0) fail($sformatf("CTRL %h after both resets with a request pending", got_at(4)));
      value = got_at(6);
      if (field("STATUS_FRAMED", value) != 0 || field("STATUS_COMMIT_PENDING", value) != 0)
        fail($sformatf("STATUS %h after both resets at a superframe start", value));
      if (got_at(8) != default_value("MODE")) fail($sformatf("MODE %h after both resets", got_at(8)));
      if (got_at(12) != 0) fail($sformatf("SUPERFRAMES %0d after both resets at a superframe start", got_at(12)));
      stream.hold_sof = 1'b0;
      reading = 1'b1;
      run_words(sf_words + 2);
      if (model_pending()) fail("a request pending after both resets");
      run_words(2 * sf_words);
    endtask

    // TABLES_READY of a STATUS read that completed at the last edge
    function void expect_tables(bit [31:0] status, string what);
      sampled_t s = history[0];
      if (!s.done || s.write || s.addr != REG_STATUS) fail($sformatf("%s: no STATUS read at edge %0d", what, s.index));
      expect_read_field("STATUS_TABLES_READY", status, $sformatf("%s, read at edge %0d", what, s.index));
    endfunction

    task status_check(string what);
      bit [31:0] status;
      reg_read(REG_STATUS, status);
      expect_tables(status, what);
    endtask

    // the register port under a long rst_n, traffic running into it
    task test_rst_n_port();
      bit [31:0] earlier[6];
      bit [31:0] first[6];
      bit [31:0] second[6];
      bit [31:0] cleared[6];
      bit [31:0] status;
      bit [31:0] value;
      bit [31:0] pilot_power;
      bit [31:0] error_power;
      bit [31:0] new_seed_y;
      longint    reset_edge;
      sampled_t  s;
      noisy_bps();
      note_mode($sformatf(", LOCK %h", meet_lock()));
      start_modes(meet_lock());
      await_model_lock("before rst_n");
      run_words(2 * sf_words);
      quiet_register_port();
      read_counters(earlier);
      if (earlier[5] == 0) fail("no superframe counted before rst_n");

      stream.hold_sof = 1'b1;
      settle();
      reset_edge = next_edge();
      vif.rst_n = 1'b0;
      settle();
      reg_read(REG_STATUS, status);
      expect_tables(status, "first read under rst_n");
      if (field("STATUS_LOCK", status) != 0 || field("STATUS_FRAMED", status) != 0)
        fail($sformatf("STATUS %h under rst_n", status));
      expect_value(REG_FREQ, 0, "under rst_n");
      reg_read(REG_PILOT_POWER, pilot_power);
      reg_read(REG_ERROR_POWER, error_power);
      if (pilot_power == 0 || error_power == 0)
        fail($sformatf("PILOT_POWER %0d ERROR_POWER %0d after windows of noisy pilots", pilot_power, error_power));

      // counters keep their values and count nothing, commands act
      read_counters(first);
      if (first[5] < earlier[5])
        fail($sformatf("SUPERFRAMES %0d under rst_n, %0d before it", first[5], earlier[5]));
      clocks(2 * sf_words);
      read_counters(second);
      foreach (second[c]) begin
        value = second[c];
        if (value != first[c]) fail($sformatf("%s went from %0d to %0d under rst_n", counter_names[c], first[c], value));
      end
      reg_write(REG_CTRL, 32'h4, 4'h1);
      value = second[5];
      expect_value(REG_SUPERFRAMES, value, "snapshot after CLEAR under rst_n");
      expect_value(REG_PILOT_POWER, pilot_power, "after CLEAR under rst_n");
      expect_value(REG_ERROR_POWER, error_power, "after CLEAR under rst_n");
      read_counters(cleared);
      foreach (cleared[c]) begin
        value = cleared[c];
        if (value != 0) fail($sformatf("%s %0d after CLEAR under rst_n", counter_names[c], value));
      end

      // shadow writes and a commit request
      new_seed_y = trg_rng_u32(setup) | 2;
      reg_write(REG_SEED_Y, new_seed_y);
      expect_value(REG_SEED_Y, new_seed_y, "written under rst_n");
      offset = 13;
      reg_write(REG_MODE, mode_word());
      expect_value(REG_MODE, mode_word(), "written under rst_n");
      reg_write(REG_CTRL, 32'h1, 4'h1);
      reg_read(REG_STATUS, status);
      expect_tables(status, "under rst_n after a MODE write");
      if (field("STATUS_COMMIT_PENDING", status) != 1 || field("STATUS_LOCK", status) != 0 ||
          field("STATUS_FRAMED", status) != 0)
        fail($sformatf("STATUS %h under rst_n after COMMIT", status));
      expect_named("ID", hdr("ID_VALUE"), "under rst_n");
      s = sampled_at(vif.cycle - 1);
      if (s.rst_n) fail("rst_n was released before the last access");
      notes.push_back($sformatf("rst_n low from edge %0d to edge %0d", reset_edge, next_edge()));

      // the powers are kept through the reset; no window closes before the commit
      settle();
      vif.rst_n = 1'b1;
      expect_value(REG_PILOT_POWER, pilot_power, "after rst_n");
      expect_value(REG_ERROR_POWER, error_power, "after rst_n");
      reg_read(REG_STATUS, status);
      expect_tables(status, "after rst_n");
      if (field("STATUS_COMMIT_PENDING", status) != 1) fail($sformatf("STATUS %h after rst_n", status));
      tables_written();
      seed_y = new_seed_y;
      channel_follow();
      trg_channel_set_point(channel, 1, 2 * sf_words);
      stream.hold_sof = 1'b0;
      wait_commit("request written under rst_n");
      reading = 1'b1;
      run_words(4 * sf_words);
      drain();
      check_ber_zero(1);
    endtask

    // a transfer that must leave the jump engine alone, then STATUS
    task keep_tables(bit write, bit [11:0] addr, bit [31:0] data, bit error_expected, string what);
      bit [31:0] rdata;
      bit        error;
      access(write, addr, data, 4'hf, rdata, error);
      if (error != error_expected) fail($sformatf("%s: pslverr %0d", what, error));
      status_check(what);
    endtask

    // Writes of every register and of LFSR_TAPS with the value it holds,
    // writes that set pslverr, reads, and MODE and LFSR_TAPS writes whose
    // psel drops in the access phase, each with STATUS read after it, come
    // with a commit pending, and the superframe start after them commits.
    // Held LFSR_TAPS writes follow, with STATUS read back to back.
    task test_tables_writes();
      bit [31:0] status;
      bit [31:0] value;
      bit [31:0] old_taps;
      longint    last_access;
      est_mode = EST_BPS;
      sf_words = words_at_16(16);
      trg_channel_set_phase(channel, 0.0, 1e6, 0.4);
      trg_channel_set_point(channel, 1, 4 * sf_words);
      note_mode();
      start_modes();
      run_words(3 * sf_words);

      for (int round = 0; round < 3; round++) begin
        quiet_register_port();
        stream.hold_sof = 1'b1;
        offset = (offset + 7) % spacing;
        reg_write(REG_MODE, mode_word());
        reg_write(REG_CTRL, 32'h1, 4'h1);
        hold_at_sof();
        case (round)
          0: begin
            seed_x = trg_rng_u32(setup) | 1;
            seed_y = trg_rng_u32(setup) | 2;
            keep_tables(1'b1, REG_MODE, mode_word(), 1'b0, "MODE write");
            keep_tables(1'b1, REG_LFSR_TAPS, taps, 1'b0, "LFSR_TAPS write of the value it holds");
            keep_tables(1'b1, REG_BPS, bps_register(), 1'b0, "BPS write");
            keep_tables(1'b1, REG_SEED_X, seed_x, 1'b0, "SEED_X write");
            keep_tables(1'b1, REG_SEED_Y, seed_y, 1'b0, "SEED_Y write");
            keep_tables(1'b1, REG_LOOP, loop_register(), 1'b0, "LOOP write");
            keep_tables(1'b1, REG_LOOP_INIT, 32'(loop_init) & 32'h00ff_ffff, 1'b0, "LOOP_INIT write");
            keep_tables(1'b1, REG_LOCK, default_value("LOCK"), 1'b0, "LOCK write");
            keep_tables(1'b1, REG_SLIP, default_value("SLIP"), 1'b0, "SLIP write");
            keep_tables(1'b1, REG_CTRL, 32'h3, 1'b0, "CTRL write");
          end
          1: begin
            keep_tables(1'b1, REG_STATUS, 32'hffff_ffff, 1'b1, "STATUS write");
            keep_tables(1'b1, REG_ID, trg_rng_u32(setup), 1'b1, "ID write");
            keep_tables(1'b1, REG_SUPERFRAMES, trg_rng_u32(setup), 1'b1, "SUPERFRAMES write");
            keep_tables(1'b1, REG_MODE | 12'h400, ~mode_word(), 1'b1, "write at MODE + 0x400");
            keep_tables(1'b1, REG_LFSR_TAPS | 12'h800, ~taps, 1'b1, "write at LFSR_TAPS + 0x800");
            keep_tables(1'b1, REG_MODE | 12'h080, ~mode_word(), 1'b1, "write at MODE + 0x080");
            keep_tables(1'b0, REG_MODE, 0, 1'b0, "MODE read");
            keep_tables(1'b0, REG_LFSR_TAPS, 0, 1'b0, "LFSR_TAPS read");
          end
          default: begin
            vif.bus_order_checks = 1'b0;
            take_bus();
            bus(1'b1, 1'b0, 1'b1, REG_MODE, mode_word() ^ 32'h0000_0100, 4'hf);
            bus(1'b0, 1'b1, 1'b1, REG_MODE, mode_word() ^ 32'h0000_0100, 4'hf);
            bus(1'b1, 1'b0, 1'b1, REG_LFSR_TAPS, ~taps, 4'hf);
            bus(1'b0, 1'b1, 1'b1, REG_LFSR_TAPS, ~taps, 4'hf);
            give_bus();
            status_check("MODE and LFSR_TAPS writes with psel low in the access phase");
            vif.bus_order_checks = 1'b1;
            expect_value(REG_MODE, mode_word(), "write with psel low in the access phase");
            expect_value(REG_LFSR_TAPS, taps, "write with psel low in the access phase");
          end
        endcase
        channel_follow();
        stream.hold_sof = 1'b0;
        wait_sof_sent();
        repeat (2) settle();
        if (model_pending()) fail($sformatf("round %0d: the model did not commit", round));
        expect_pending(1'b0, $sformatf("round %0d", round));
      end

      // held LFSR_TAPS writes of one new value, then of data that alternates
      quiet_register_port();
      vif.bus_order_checks = 1'b0;
      for (int alternate = 0; alternate < 2; alternate++) begin
        old_taps = taps;
        value = taps == DEFAULT_TAPS ? OTHER_TAPS : DEFAULT_TAPS;
        take_bus();
        bus(1'b1, 1'b0, 1'b1, REG_LFSR_TAPS, value, 4'hf);
        for (int k = 0; k < 6; k++) begin
          value = alternate && k % 2 ? old_taps : taps == DEFAULT_TAPS ? OTHER_TAPS : DEFAULT_TAPS;
          bus(1'b1, 1'b1, 1'b1, REG_LFSR_TAPS, value, 4'hf);
        end
        last_access = next_edge();
        give_bus();
        taps = value;
        while (next_edge() <= last_access + TABLES_BUSY + 3) begin
          reg_read(REG_STATUS, status);
          expect_tables(status, "after a held LFSR_TAPS write");
        end
        expect_value(REG_LFSR_TAPS, taps, "after a held LFSR_TAPS write");
      end
      vif.bus_order_checks = 1'b1;
      finish_bps_run();
    endtask

    // After a quiet start, MODE is written at edge E, COMMIT at E + 2 and a
    // superframe start is accepted at E + 10. A MODE write leaves the jump
    // tables ready, so that word commits and it and every later word carry
    // the set. The request reads as pending up to the edge after the commit.
    task test_commit_early();
      string     names[7] = '{"BPS", "SEED_X", "SEED_Y", "LOOP", "LOOP_INIT", "LOCK", "SLIP"};
      string     name;
      bit [31:0] status;
      bit [31:0] old_taps;
      bit [31:0] ctrl_model[];
      bit [31:0] status_model[];
      bit        commit;
      sampled_t  s;
      longint    first;
      int        write_at;
      int        sof_at;
      int        ctrl_at;
      stream.running = 1'b0;
      apb.idle();
      reset_both(4);
      clocks(100);
      format   = FORMAT_64QAM;
      est_mode = EST_BPS;
      spacing  = 64;
      pol_avg  = 1'b1;
      offset   = 9;
      sf_words = words_at_16(16);
      if (mode_word() != 32'h0000_0956) fail($sformatf("MODE %h for the set of this test", mode_word()));
      note_mode();
      trg_channel_set_phase(channel, 0.0, 0.0, 0.3);
      trg_channel_set_point(channel, 1, 2 * sf_words);
      channel_follow();
      foreach (names[r]) begin
        name = names[r];
        write_named(name, default_value(name));
      end
      clocks(25);
      reg_read(REG_STATUS, status);
      if (field("STATUS_TABLES_READY", status) != 1 || field("STATUS_COMMIT_PENDING", status) != 0)
        fail($sformatf("STATUS %h before the MODE write", status));

      plan_start();
      plan_idle(11);
      plan_words(4);
      place(1, 1'b1, REG_MODE, mode_word());
      place(3, 1'b1, REG_CTRL, 32'h1);
      place(5, 1'b0, REG_STATUS);
      place(7, 1'b0, REG_STATUS);
      place(9, 1'b0, REG_STATUS);
      place(12, 1'b0, REG_CTRL);
      place(14, 1'b0, REG_CTRL);
      place(16, 1'b0, REG_STATUS);
      first = next_edge();
      play();
      notes.push_back($sformatf("MODE written at edge %0d, superframe start at edge %0d", first + 1, first + 11));
      s = sampled_at(first + 11);
      if (!s.sof) fail($sformatf("no superframe start at edge %0d", first + 11));
      for (int at = 5; at <= 9; at += 2)
        if (field("STATUS_TABLES_READY", got_at(at)) != 1 || field("STATUS_COMMIT_PENDING", got_at(at)) != 1)
          fail($sformatf("STATUS %h read at E + %0d after the MODE write at E", got_at(at), at - 1));
      if (got_at(12) != 1) fail($sformatf("CTRL %h read at the edge after the commit", got_at(12)));
      if (got_at(14) != 0) fail($sformatf("CTRL %h read two edges after the commit", got_at(14)));
      if (field("STATUS_COMMIT_PENDING", got_at(16)) != 0 || field("STATUS_TABLES_READY", got_at(16)) != 1)
        fail($sformatf("STATUS %h after the commit", got_at(16)));
      reading = 1'b1;
      stream.hold_sof = 1'b0;
      run_words(3 * sf_words);

      // LFSR_TAPS written without strobes and with the value it holds, then
      // a new value at edge T, with STATUS held from T + 2 and a superframe
      // start at T + delta. A copy of the model gives the commit and the
      // reads.
      active_taps = taps;
      for (int delta = TABLES_BUSY - 1; delta <= TABLES_BUSY; delta++) begin
        quiet_register_port();
        hold_at_sof();
        stream.running = 1'b0;
        old_taps = taps;
        taps = taps == DEFAULT_TAPS ? OTHER_TAPS : DEFAULT_TAPS;
        write_at = 11;
        sof_at = write_at + delta;
        ctrl_at = write_at + TABLES_BUSY + 5;
        plan_start();
        place(1, 1'b1, REG_CTRL, 32'h1);
        place(3, 1'b1, REG_LFSR_TAPS, ~old_taps, 4'h0);
        place(5, 1'b1, REG_LFSR_TAPS, old_taps);
        place(7, 1'b0, REG_STATUS, 0, 4'h0, 3);
        place(write_at, 1'b1, REG_LFSR_TAPS, taps);
        place(write_at + 2, 1'b0, REG_STATUS, 0, 4'h0, TABLES_BUSY + 2);
        place(ctrl_at, 1'b0, REG_CTRL);
        plan_idle(sof_at);
        commit = predict(sof_at, ctrl_model, status_model);
        trg_channel_set_frame(channel, 1, format, spacing, offset, commit ? taps : active_taps, seed_x, seed_y,
                              sf_words);
        plan_words(1);
        first = next_edge();
        play();
        for (int x = 7; x <= write_at + TABLES_BUSY + 3; x++)
          if ((x <= 9 || x >= write_at + 2) && (!bus_ready[x] || field("STATUS_TABLES_READY", bus_data[x]) !=
                                                 field("STATUS_TABLES_READY", status_model[x])))
            fail($sformatf("STATUS %h read at T + %0d after a new LFSR_TAPS value at edge T = %0d, the model gives %h",
                           bus_data[x], x - write_at, first + write_at, status_model[x]));
        if (got_at(ctrl_at) != ctrl_model[ctrl_at])
          fail($sformatf("CTRL %h after a superframe start at T + %0d, the model gives %h", got_at(ctrl_at), delta,
                         ctrl_model[ctrl_at]));
        notes.push_back($sformatf("taps %h written at edge %0d, superframe start at T + %0d, commit %0d", taps,
                                  first + write_at, delta, commit));
        if (!commit) begin
          channel_follow();
          stream.hold_sof = 1'b0;
          wait_commit("request left by the superframe start before the tables");
        end
        active_taps = taps;
      end
      stream.hold_sof = 1'b0;
      reading = 1'b1;
      run_words(2 * sf_words);
      drain();
      check_ber_zero(1);
    endtask

    // A new LFSR_TAPS value, COMMIT and a superframe start placed at the
    // given offsets, and the rest of the superframe without a gap. The word
    // must commit and carry the new taps: the copy of the model must take the
    // commit, CTRL and STATUS must read it after the word as the model gives
    // them, and the channel frames the word and all later ones with the new
    // set.
    task taps_round(int taps_at, int ctrl_at, int sof_at, string what);
      bit [31:0] ctrl_model[];
      bit [31:0] status_model[];
      longint    first;
      plan_start();
      place(taps_at, 1'b1, REG_LFSR_TAPS, taps);
      place(ctrl_at, 1'b1, REG_CTRL, 32'h1, 4'h1);
      place(sof_at + 2, 1'b0, REG_CTRL);
      place(sof_at + 4, 1'b0, REG_STATUS);
      plan_idle(sof_at);
      if (!predict(sof_at, ctrl_model, status_model))
        fail($sformatf("%s: the model leaves the request pending at the superframe start", what));
      channel_follow();
      plan_words(sf_words);
      first = next_edge();
      play();
      if (got_at(sof_at + 2) != ctrl_model[sof_at + 2] || field("STATUS_COMMIT_PENDING", got_at(sof_at + 4)) !=
                                                             field("STATUS_COMMIT_PENDING", status_model[sof_at + 4]))
        fail($sformatf("%s: CTRL %h and STATUS %h after the superframe start, the model gives %h and %h", what,
                       got_at(sof_at + 2), got_at(sof_at + 4), ctrl_model[sof_at + 2], status_model[sof_at + 4]));
      if (field("CTRL_COMMIT", got_at(sof_at + 2)) != 0 || field("STATUS_COMMIT_PENDING", got_at(sof_at + 4)) != 0)
        fail($sformatf("%s: CTRL %h and STATUS %h after the superframe start", what, got_at(sof_at + 2),
                       got_at(sof_at + 4)));
      if (model_pending()) fail($sformatf("%s: the model left the request pending", what));
      notes.push_back($sformatf("%s: taps %h at edge %0d, COMMIT at edge %0d, superframe start at edge %0d", what,
                                taps, first + taps_at, first + ctrl_at, first + sof_at));
    endtask

    // Both resets long released and no traffic. The mode registers other
    // than LFSR_TAPS are written, and 25 clocks later the default taps with
    // bit TAPS_BIT flipped complete at edge E, COMMIT at E + 2, and a
    // superframe start is accepted at E + SOF_AFTER. Then, each time with a
    // request pending and the other bit flipped, new taps complete at E - 3,
    // E - 2, E - 1 and E before a superframe start at E.
    task test_taps_commit();
      string     names[8] = '{"MODE", "BPS", "SEED_X", "SEED_Y", "LOOP", "LOOP_INIT", "LOCK", "SLIP"};
      bit [31:0] values[8];
      int        sof_after;
      int        taps_bit;
      int        quiet = 40;
      if (!$value$plusargs("SOF_AFTER=%d", sof_after)) sof_after = 2;
      if (!$value$plusargs("TAPS_BIT=%d", taps_bit)) taps_bit = 21;
      stream.running = 1'b0;
      apb.idle();
      reset_both(4);
      clocks(100);
      format   = FORMAT_16QAM;
      est_mode = EST_BPS;
      spacing  = 64;
      offset   = 9;
      seed_x   = trg_rng_u32(setup) | 1;
      seed_y   = trg_rng_u32(setup) | 2;
      sf_words = words_at_16(16);
      note_mode($sformatf(", superframe start at E + %0d, taps bit %0d", sof_after, taps_bit));
      trg_channel_set_phase(channel, 0.0, 0.0, 0.3);
      trg_channel_set_point(channel, 1, 2 * sf_words);
      values = '{mode_word(), bps_register(), seed_x, seed_y, loop_register(), 32'(loop_init) & 32'h00ff_ffff,
                 default_value("LOCK"), default_value("SLIP")};
      foreach (names[r]) write_named(names[r], values[r]);
      clocks(25);

      taps = DEFAULT_TAPS ^ 32'(1) << taps_bit;
      taps_round(2, 4, 2 + sof_after, $sformatf("superframe start at E + %0d", sof_after));
      stream.hold_sof = 1'b0;
      reading = 1'b1;
      run_words(3 * sf_words);

      for (int ahead = 3; ahead >= 0; ahead--) begin
        quiet_register_port();
        hold_at_sof();
        stream.running = 1'b0;
        taps_bit = taps_bit == 21 ? 22 : 21;
        taps = DEFAULT_TAPS ^ 32'(1) << taps_bit;
        taps_round(quiet - ahead, 1, quiet, $sformatf("request pending, taps at E - %0d", ahead));
        stream.hold_sof = 1'b0;
        reading = 1'b1;
        run_words(2 * sf_words);
      end
      drain();
      check_ber_zero(1);
    endtask

    // One write whose access phase ends at the only edge E at which presetn
    // is sampled low, then a read whose setup phase is the cycle after E.
    // The write completes and acts, and the register file takes the reset
    // at E + 1, where pready is low, so the written value shows only in
    // that cycle and the default after it.
    task presetn_write_round(bit [11:0] addr, bit [31:0] value, bit [31:0] reset_value, string what);
      plan_start();
      presetn_at = 2;
      place(2, 1'b1, addr, value);
      place(4, 1'b0, addr);
      place(6, 1'b0, REG_STATUS);
      play();
      if (!bus_ready[2] || bus_error[2])
        fail($sformatf("%s: pready %0d pslverr %0d at the edge of presetn", what, bus_ready[2], bus_error[2]));
      if (bus_ready[3]) fail($sformatf("%s: pready high at the edge after presetn", what));
      if (data_at(3) != value) fail($sformatf("%s: %h shows %h in the cycle after the write", what, addr, data_at(3)));
      if (got_at(4) != reset_value) fail($sformatf("%s: %h reads %h after the reset", what, addr, got_at(4)));
    endtask

    task test_presetn_write();
      bit [31:0] value;
      int        commits;
      start_bps_run();
      quiet_register_port();
      stream.running = 1'b0;
      clocks(latency + 4);

      presetn_write_round(REG_SEED_X, 32'h1234_5678, DEFAULT_SEED_X, "SEED_X write");
      value = default_value("MODE") ^ prep("MODE_OFFSET", 13) ^ prep("MODE_FORMAT", 3);
      presetn_write_round(REG_MODE, value, default_value("MODE"), "MODE write");
      if (field("STATUS_TABLES_READY", got_at(6)) != 0)
        fail($sformatf("STATUS %h within four edges of the register file reset", got_at(6)));
      notes.push_back($sformatf("writes at the edge of presetn %0d", next_edge()));

      // presetn at the edge after a commit: the shadow set shows in the
      // cycle after that edge and the register file takes its reset at the next
      stream.hold_sof = 1'b0;
      run_words(sf_words);
      quiet_register_port();
      offset = 3;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_CTRL, 32'h1, 4'h1);
      hold_at_sof();
      stream.running = 1'b0;
      commits = trg_model_commits(model);
      plan_start();
      plan_idle(1);
      channel_follow();
      plan_words(1);
      presetn_at = 2;
      place(4, 1'b0, REG_MODE);
      place(6, 1'b0, REG_CTRL);
      play();
      if (data_at(3) != mode_word() || got_at(4) != default_value("MODE"))
        fail($sformatf("presetn after a commit: MODE shows %h after the edge, reads %h after the reset", data_at(3),
                       got_at(4)));
      if (got_at(6) != 0) fail($sformatf("presetn after a commit: CTRL %h", got_at(6)));
      if (trg_model_commits(model) != commits + 1) fail("the model did not commit before presetn");

      // COMMIT at the edge of presetn and of a superframe start commits the
      // shadow set after that edge's write
      stream.hold_sof = 1'b0;
      run_words(sf_words);
      quiet_register_port();
      offset = 5;
      seed_x = trg_rng_u32(setup) | 1;
      reg_write(REG_MODE, mode_word());
      reg_write(REG_SEED_X, seed_x);
      hold_at_sof();
      stream.running = 1'b0;
      commits = trg_model_commits(model);
      plan_start();
      plan_idle(2);
      channel_follow();
      plan_words(1);
      presetn_at = 2;
      place(2, 1'b1, REG_CTRL, 32'h1);
      place(4, 1'b0, REG_CTRL);
      place(6, 1'b0, REG_MODE);
      play();
      if (!bus_ready[2] || bus_error[2]) fail("COMMIT at the edge of presetn did not complete");
      if (data_at(3) != 1 || got_at(4) != 0)
        fail($sformatf("COMMIT at presetn and a superframe start: CTRL shows %h after the edge, %h after the reset",
                       data_at(3), got_at(4)));
      if (got_at(6) != default_value("MODE")) fail($sformatf("MODE %h after presetn at a commit", got_at(6)));
      if (trg_model_commits(model) != commits + 1) fail("the model did not commit at the edge of presetn");

      // COMMIT at the edge of presetn with the superframe start at the reset edge after it commits nothing
      stream.hold_sof = 1'b0;
      run_words(sf_words);
      quiet_register_port();
      reg_write(REG_MODE, mode_word() ^ prep("MODE_OFFSET", 6));
      reg_write(REG_SEED_X, trg_rng_u32(setup) | 1);
      hold_at_sof();
      stream.running = 1'b0;
      commits = trg_model_commits(model);
      plan_start();
      plan_idle(3);
      plan_words(1);
      presetn_at = 2;
      place(2, 1'b1, REG_CTRL, 32'h1);
      place(4, 1'b0, REG_CTRL);
      play();
      if (data_at(3) != 1 || got_at(4) != 0)
        fail($sformatf("COMMIT at presetn, superframe start at the reset: CTRL shows %h, then %h", data_at(3),
                       got_at(4)));
      if (trg_model_commits(model) != commits) fail("the model committed at the reset edge");
      stream.hold_sof = 1'b0;
      reading = 1'b1;
      run_words(2 * sf_words);
      drain();
      check_ber_zero(1);
    endtask

    // With the loop tracking an offset in noise, the increment changes from
    // word to word. Words are accepted at every second edge and FREQ is read
    // at every edge, so a word accepted at edge a shows in the reads at a + 2
    // and a + 3 and the read at a + 1 still shows the word before. rst_n at
    // the edge after the last word wins over its increment.
    task test_freq_edge();
      int words = words_at_16(32);
      int last;
      int changes = 0;
      est_mode = EST_PILOT;
      sf_words = words_at_16(16);
      trg_channel_set_noise(channel, 18.0);
      trg_channel_set_phase(channel, 100e3, 5e6, 0.2);
      note_mode(", loop tracking 5 MHz");
      start_modes();
      run_words(4 * sf_words + K_FO);
      quiet_register_port();
      hold_at_sof();
      stream.running = 1'b0;
      plan_start();
      for (int w = 0; w < words; w++) begin
        plan_words(1, w == 0);
        plan_idle(1);
      end
      last = 2 * (words - 1);
      rst_n_at = last + 1;
      place(1, 1'b0, REG_FREQ, 0, 4'h0, last + 3);
      play();
      for (int x = 2; x <= last + 1; x++) begin
        if (!bus_ready[x]) fail($sformatf("the held FREQ read did not complete at edge offset %0d", x));
        if (x % 2 && data_at(x) != data_at(x - 1))
          fail($sformatf("FREQ went from %0d to %0d at edge offset %0d, after no word", signed'(data_at(x - 1)),
                         signed'(data_at(x)), x - 1));
        if (x % 2 == 0 && data_at(x) != data_at(x - 1)) changes++;
      end
      if (data_at(last + 2) != 0 || data_at(last + 3) != 0)
        fail($sformatf("FREQ %0d and %0d after rst_n at the edge after the last word", signed'(data_at(last + 2)),
                       signed'(data_at(last + 3))));
      notes.push_back($sformatf("FREQ changed %0d times over %0d words", changes, words));
      if (changes < words / 8) fail($sformatf("FREQ changed only %0d times over %0d words", changes, words));
      stream.hold_sof = 1'b0;
      run_words(2 * sf_words);
    endtask

    // LOOP and LOOP_INIT committed at the next superframe start, with words
    // at every second edge and FREQ read at every edge. A word accepted at
    // edge a shows in the reads at a + 2 and a + 3. Where told, the
    // LOOP_INIT write or the COMMIT write completes at the superframe start.
    task loop_init_round(int init, meet_e meet = MEET_NONE);
      int words = K_FO + 8;
      int lead = meet == MEET_NONE ? 0 : 2;
      int first_read = lead + (meet == MEET_NONE ? 1 : 2);
      int last_read = lead + 2 * words;
      quiet_register_port();
      hold_at_sof();
      stream.running = 1'b0;
      reg_write(REG_LOOP, loop_register());
      if (meet != MEET_INIT) reg_write(REG_LOOP_INIT, 32'(init) & 32'h00ff_ffff);
      if (meet != MEET_COMMIT) reg_write(REG_CTRL, 32'h1, 4'h1);
      settle();
      if ((trg_model_read(model, int'(REG_STATUS)) & 32'h4) == 0 ||
          (meet != MEET_COMMIT && (trg_model_read(model, int'(REG_STATUS)) & 32'h2) == 0))
        fail($sformatf("STATUS %h before the superframe start, ready tables and the request expected",
                       trg_model_read(model, int'(REG_STATUS))));
      plan_start();
      plan_idle(lead);
      for (int w = 0; w < words; w++) begin
        plan_words(1, w == 0);
        plan_idle(1);
      end
      if (meet == MEET_INIT) place(lead, 1'b1, REG_LOOP_INIT, 32'(init) & 32'h00ff_ffff);
      if (meet == MEET_COMMIT) place(lead, 1'b1, REG_CTRL, 32'h1, 4'h1);
      place(first_read, 1'b0, REG_FREQ, 0, 4'h0, last_read - first_read + 1);
      play();
      freq_reads.delete();
      read_words.delete();
      for (int x = first_read; x <= last_read; x++) begin
        if (!bus_ready[x]) fail($sformatf("the held FREQ read did not complete at edge offset %0d", x));
        freq_reads.push_back(data_at(x));
        read_words.push_back(x < lead + 2 ? -1 : (x - lead - 2) / 2);
      end
      expect_pending(1'b0, "after the superframe start");
      stream.hold_sof = 1'b0;
    endtask

    // FREQ reads old_value up to word K_FO after the commit and new_value
    // from there on; UNCHECKED leaves the words before K_FO to the scoreboard
    function void expect_held(int old_value, int new_value, string what);
      int expected;
      foreach (freq_reads[k]) begin
        int word = read_words[k];
        if (word < K_FO && old_value == UNCHECKED) continue;
        expected = word < K_FO ? old_value : new_value;
        if (freq_reads[k] != 32'(expected))
          fail($sformatf("%s: FREQ %0d in read %0d (word %0d after the commit), %0d expected", what,
                         signed'(freq_reads[k]), k, word, expected));
      end
    endfunction

    function int distance(int a, int b);
      return a > b ? a - b : b - a;
    endfunction

    // LOOP_INIT committed with the loop off reaches FREQ and the NCO K_FO
    // words after the commit word, also where its write or the COMMIT write
    // completes at the superframe start. With the loop on it waits for a
    // reinitialization word, and turning the loop off holds it at the
    // LOOP_INIT of the set. Every output word is held to the model.
    task test_loop_init();
      int        channel_increment = increment_of(5e6);
      int        far = -(FMAX / 2);
      int        values[3] = '{-increment_of(3e6), -(FMAX + 3000), channel_increment};
      int        held;
      est_mode = EST_PILOT;
      sf_words = words_at_16(16);
      trg_channel_set_noise(channel, 30.0);
      trg_channel_set_phase(channel, 100e3, 5e6, 0.2);
      loop_enable = 1'b0;
      loop_init = channel_increment;
      note_mode(", loop held at 5 MHz");
      start_modes();
      run_words(2 * sf_words + K_FO);

      // loop off, LOOP_INIT alone
      held = channel_increment;
      foreach (values[k]) begin
        int value = values[k];
        loop_init_round(value);
        expect_held(held, clamped_increment(value), $sformatf("LOOP_INIT %0d with the loop off", value));
        held = clamped_increment(value);
        run_words(sf_words);
      end

      // the LOOP_INIT write, then the COMMIT write, at the superframe start
      loop_init_round(-increment_of(8e6), MEET_INIT);
      expect_held(held, -increment_of(8e6), "LOOP_INIT written at the superframe start");
      run_words(sf_words);
      loop_init_round(channel_increment, MEET_COMMIT);
      expect_held(-increment_of(8e6), channel_increment, "COMMIT written at the superframe start");
      run_words(sf_words);

      // loop on, then LOOP_INIT far from the channel
      loop_enable = 1'b1;
      loop_init_round(channel_increment);
      run_words(4 * sf_words);
      loop_init_round(far);
      foreach (freq_reads[k])
        if (read_words[k] >= K_FO &&
            distance(signed'(freq_reads[k]), far) <= distance(signed'(freq_reads[k]), channel_increment))
          fail($sformatf("LOOP_INIT %0d with the loop on: FREQ %0d at word %0d after the commit, %0d tracked",
                         far, signed'(freq_reads[k]), read_words[k], channel_increment));

      // loop turned off, with the LOOP_INIT in force and with a new one
      loop_enable = 1'b0;
      loop_init_round(far);
      expect_held(UNCHECKED, far, "loop off with LOOP_INIT in force");
      run_words(sf_words);
      loop_init_round(channel_increment);
      expect_held(far, channel_increment, "LOOP_INIT back at the channel with the loop off");
      run_words(sf_words);
      loop_enable = 1'b1;
      loop_init_round(channel_increment);
      run_words(4 * sf_words);
      loop_enable = 1'b0;
      loop_init_round(FMAX + 3000);
      expect_held(UNCHECKED, FMAX, "loop off with a new LOOP_INIT");
      run_words(2 * sf_words);
    endtask

    virtual task run_extra(output bit known);
      if (!handles(name)) begin
        super.run_extra(known);
        return;
      end
      known = 1'b1;
      fork
        watch_edges();
        watch_ports();
        watch();
      join_none
      budget = 100 * longint'(scale) + 200000;
      case (name)
        "spec_reset_defaults": test_reset_defaults();
        "spec_presetn_keep": test_presetn_keep();
        "spec_tables_edge": test_tables_edge();
        "spec_commit_meet": test_commit_meet();
        "spec_apb_strobes": test_apb_strobes();
        "spec_apb_sequences": test_apb_sequences();
        "spec_lock_reserved": test_lock_reserved();
        "spec_format_reserved": test_format_reserved();
        "spec_event_meet": test_event_meet();
        "spec_reset_sof": test_reset_sof();
        "spec_rst_n_port": test_rst_n_port();
        "spec_tables_writes": test_tables_writes();
        "spec_commit_early": test_commit_early();
        "spec_presetn_write": test_presetn_write();
        "spec_freq_edge": test_freq_edge();
        "spec_loop_init": test_loop_init();
        "spec_taps_commit": test_taps_commit();
        default: test_freq_limit();
      endcase
    endtask
  endclass

endpackage
