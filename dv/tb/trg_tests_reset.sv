package trg_tests_reset_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_modes_pkg::*;
  import trg_stream_pkg::*;

  localparam bit [31:0] ID_VALUE = 32'h5452_4743;
  localparam bit [31:0] SEED_X_DEFAULT = 32'h0000_0001;
  localparam bit [11:0] UNMAPPED = 12'h070;

  // the sequence number is 16 bits wide
  localparam longint SEQ_WRAP = 65536;
  localparam int WRAP_WINDOW = 64;

  class trg_reset_test extends trg_mode_test;
    // inputs as the block samples them, newest first
    bit     accepted_history[$];
    bit     last_rst_n;
    int     edges_with_word;
    int     edges_without_word;

    longint words_since_reset;
    longint wrap_words;
    longint wrap_lock_words;

    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    static function bit handles(string name);
      return name == "reset_edges" || name == "apb_presetn" || name == "seq_wrap";
    endfunction

    // a word is due at the next edge when the input latency - 1 edges before
    // the last one was accepted and no reset came after it; the scoreboard
    // checks what the block shows
    function bit word_due();
      return accepted_history.size() >= latency && accepted_history[latency-1];
    endfunction

    task watch_resets();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          if (last_rst_n) begin
            if (word_due()) edges_with_word++;
            else edges_without_word++;
          end
          foreach (accepted_history[i]) accepted_history[i] = 1'b0;
          words_since_reset = 0;
        end else if (vif.out_valid === 1'b1) begin
          if (words_since_reset >= SEQ_WRAP - WRAP_WINDOW &&
              words_since_reset < SEQ_WRAP + WRAP_WINDOW) begin
            wrap_words++;
            if (vif.out_lock === 1'b1) wrap_lock_words++;
          end
          words_since_reset++;
        end
        last_rst_n = vif.rst_n === 1'b1;
        accepted_history.push_front(vif.rst_n === 1'b1 && vif.in_valid === 1'b1);
        if (accepted_history.size() > latency + 1) void'(accepted_history.pop_back());
      end
    endtask

    // Datapath resets of one to three clocks under traffic with gaps, placed
    // alternately where a word is due at the output and where none is. The
    // configuration stays at the defaults, so the active set that a reset
    // loads matches the channel and no commit is needed after it.
    task test_reset_edges();
      int tries;
      bit due;
      est_mode = EST_BPS;
      trg_channel_set_phase(channel, 100e3, 2e6, 0.5);
      trg_channel_set_noise(channel, 24.0);
      start_modes();
      stream.random_gaps(20);

      for (int k = 0; k < 12; k++) begin
        run_words(latency + trg_rng_below(setup, 2 * sf_words));
        quiet_register_port();

        // wait for the wanted phase, then reset at the next edge
        due = k % 2 == 0;
        tries = 0;
        do begin
          @(posedge vif.clk);
          tries++;
        end while (word_due() != due && tries < 8 * latency);
        if (word_due() != due)
          fail($sformatf("reset %0d: no edge of the wanted kind within %0d clocks", k, tries));
        vif.rst_n <= 1'b0;
        clocks(1 + k % 3);
        vif.rst_n <= 1'b1;

        // an access whose setup phase is the first cycle after the reset
        reg_check(REG_STATUS);
        reading = 1'b1;
      end
      run_words(2 * sf_words);
      notes.push_back($sformatf("%0d first reset edges with a word due, %0d without",
                                edges_with_word, edges_without_word));
      if (edges_with_word < 6 || edges_without_word < 6)
        fail($sformatf("%0d reset edges with a word due and %0d without, expected 6 of each",
                       edges_with_word, edges_without_word));
    endtask

    // One transfer against presetn. Edges count from the transfer's setup
    // edge, which is edge 1, and presetn is sampled low at edges first_low to
    // first_low + length - 1. pready at an edge is presetn at the edge before,
    // so the transfer completes at the first edge n >= 2 after a high edge n - 1.
    task presetn_transfer(bit write, bit [11:0] addr, bit [31:0] data, int first_low, int length,
                          output logic [31:0] rdata, output bit error, output int finish_edge);
      int     from = first_low - 1 < 0 ? first_low - 1 : 0;
      int     expected = 2;
      longint base;
      bit     done;
      string  what;
      while (expected - 1 >= first_low && expected - 1 < first_low + length) expected++;

      quiet_register_port();
      apb_busy = 1'b1;
      apb.wait_through_reset = 1'b1;
      @(posedge vif.clk);
      base = vif.cycle - from;
      fork
        begin
          clocks(-from);
          apb.transfer(write, addr, data, 4'hf, rdata, error, done);
          finish_edge = int'(vif.cycle - base);
        end
        begin
          clocks(first_low - 1 - from);
          vif.presetn <= 1'b0;
          clocks(length);
          vif.presetn <= 1'b1;
        end
      join
      apb.wait_through_reset = 1'b0;
      apb_busy = 1'b0;
      tables_written();

      if (write) what = $sformatf("write of %h", addr);
      else what = $sformatf("read of %h", addr);
      what = {what, $sformatf(" with presetn at edges %0d to %0d", first_low,
                              first_low + length - 1)};
      if (!done) fail($sformatf("%s did not complete", what));
      else if (finish_edge != expected)
        fail($sformatf("%s completed at edge %0d, expected %0d", what, finish_edge, expected));
    endtask

    task expect_register(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] value;
      reg_read(addr, value);
      if (value != expected)
        fail($sformatf("%s: %h reads %h, expected %h", what, addr, value, expected));
    endtask

    // Transfers meeting presetn under traffic. An access phase that ends at
    // the first low edge completes there, and a write in it acts before the
    // register file takes the reset at the next edge. A transfer whose access
    // phase meets the reset waits until the second high edge, and a write in
    // it lands.
    task test_apb_presetn();
      logic [31:0] rdata;
      bit          error;
      int          finish_edge;
      bit [31:0]   value;
      est_mode = EST_BPS;
      trg_channel_set_phase(channel, 100e3, 1e6, 0.0);
      trg_channel_set_noise(channel, 24.0);
      start_modes();
      run_words(sf_words + 3);

      for (int length = 1; length <= 3; length++) begin
        // access phase ends at the first low edge
        value = trg_rng_u32(setup);
        presetn_transfer(1'b1, REG_SEED_X, value, 2, length, rdata, error, finish_edge);
        expect_register(REG_SEED_X, SEED_X_DEFAULT, "write at the first edge of presetn");
        presetn_transfer(1'b0, REG_ID, 0, 2, length, rdata, error, finish_edge);
        if (rdata !== ID_VALUE || error !== 1'b0)
          fail($sformatf("read of ID at the first edge of presetn gave %h, error %b", rdata,
                         error));
        presetn_transfer(1'b1, REG_ID, value, 2, length, rdata, error, finish_edge);
        if (error !== 1'b1)
          fail("write of ID at the first edge of presetn completed without pslverr");
        run_words(2);

        // reset from the setup edge or up to two edges before it
        for (int first_low = 1; first_low >= -1; first_low--) begin
          value = trg_rng_u32(setup);
          presetn_transfer(1'b1, REG_SEED_X, value, first_low, length, rdata, error, finish_edge);
          expect_register(REG_SEED_X, value,
                          $sformatf("write held through presetn from edge %0d", first_low));
          presetn_transfer(1'b0, UNMAPPED, 0, first_low, length, rdata, error, finish_edge);
          if (rdata !== 32'h0 || error !== 1'b1)
            fail($sformatf("read of %h held through presetn gave %h, error %b", UNMAPPED, rdata,
                           error));
          presetn_transfer(1'b0, REG_ID, 0, first_low, length, rdata, error, finish_edge);
          if (rdata !== ID_VALUE || error !== 1'b0)
            fail($sformatf("read of ID held through presetn gave %h, error %b", rdata, error));
          run_words(2);
        end

        // a commit request held through the reset is set and taken; the
        // shadow set holds the defaults, which are also active
        presetn_transfer(1'b1, REG_CTRL, 32'h1, 1, length, rdata, error, finish_edge);
        expect_register(REG_CTRL, 32'h1, "COMMIT held through presetn");
        wait_commit("COMMIT held through presetn");
        presetn_transfer(1'b1, REG_CTRL, 32'h1, 2, length, rdata, error, finish_edge);
        expect_register(REG_CTRL, 32'h0, "COMMIT at the first edge of presetn");
        reading = 1'b1;
        run_words(sf_words);
      end
      run_words(2 * sf_words);
    endtask

    // Past the wrap of the sequence number in blind mode with slip
    // correction, a tracked offset and gaps. Every word is checked bit for
    // bit by the scoreboard, and the words around the wrap must be locked so
    // that the start-up rules would show if the wrap repeated them.
    task test_seq_wrap();
      longint total = SEQ_WRAP + 4 * sf_words + 2 * latency;
      est_mode = EST_BLIND;
      trg_channel_set_phase(channel, 100e3, 20e6, 0.0);
      trg_channel_set_noise(channel, 22.0);
      start_modes();
      stream.random_gaps(3);
      run_words(total);
      drain();
      notes.push_back($sformatf("%0d words after the reset, %0d of %0d around the wrap locked",
                                words_since_reset, wrap_lock_words, wrap_words));
      if (wrap_words != 2 * WRAP_WINDOW || wrap_lock_words != wrap_words)
        fail($sformatf("%0d of %0d words around the wrap locked, expected all %0d", wrap_lock_words,
                       wrap_words, 2 * WRAP_WINDOW));
    endtask

    virtual task run_extra(output bit known);
      if (!handles(name)) begin
        super.run_extra(known);
        return;
      end
      known = 1'b1;
      fork
        watch_resets();
      join_none
      budget = 100 * longint'(scale) + 100000;
      case (name)
        "reset_edges": test_reset_edges();
        "apb_presetn": test_apb_presetn();
        default: begin
          budget = 3 * SEQ_WRAP + 100000;
          test_seq_wrap();
        end
      endcase
    endtask
  endclass

endpackage
