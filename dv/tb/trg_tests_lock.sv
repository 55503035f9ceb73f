package trg_tests_lock_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_modes_pkg::*;

  localparam bit [11:0] REG_LOSSES = 12'h050;

  // WIN_LOG2 3, ERR_SHIFT 2, LOSS_RUN 1, LOCK_RUN 1
  localparam bit [31:0] QUICK_LOCK = 32'h0001_0123;

  class trg_lock_test extends trg_mode_test;
    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    static function bit handles(string name);
      return name == "lock_reset";
    endfunction

    function bit model_locked();
      return trg_model_read(model, int'(REG_STATUS)) & 32'h1;
    endfunction

    // Datapath resets of one to three clocks while locked and under traffic,
    // each at its own phase against the window closes. STATUS is read back to
    // back from the first cycle after the reset until the last words before
    // it have had their effects, then the power registers and a snapshot.
    task test_lock_reset();
      bit [31:0] status;
      longint    limit;
      trg_channel_set_phase(channel, 100e3, 0.0, 0.0);
      trg_channel_set_noise(channel, 24.0);
      start(.lock(QUICK_LOCK));

      for (int k = 0; k < 8; k++) begin
        limit = stream.words + 8 * sf_words;
        while (!model_locked() && stream.words < limit) @(posedge vif.clk);
        if (!model_locked()) fail($sformatf("no lock before reset %0d", k));
        clocks(trg_rng_below(setup, 2 * sf_words));

        quiet_register_port();
        stream.hold_sof = 1'b1;
        vif.rst_n <= 1'b0;
        clocks(1 + k % 3);
        vif.rst_n <= 1'b1;

        // no word is framed before the commit below, so no window closes and LOCK stays low
        limit = vif.cycle + latency + 8;
        while (vif.cycle < limit) begin
          reg_read(REG_STATUS, status);
          if (status[0]) fail($sformatf("STATUS %h after reset %0d", status, k));
        end
        reg_check(REG_PILOT_POWER);
        reg_check(REG_ERROR_POWER);
        reg_write(REG_CTRL, 32'h2, 4'h1);
        reg_check(REG_LOSSES);
        reg_check(REG_SLIPS_X);

        tables_written();
        reg_write(REG_CTRL, 32'h1, 4'h1);
        stream.hold_sof = 1'b0;
        reading = 1'b1;
      end
      run_words(2 * sf_words);
    endtask

    virtual task run_extra(output bit known);
      if (name != "lock_reset") begin
        super.run_extra(known);
        return;
      end
      known = 1'b1;
      test_lock_reset();
    endtask
  endclass

endpackage
