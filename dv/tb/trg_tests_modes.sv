package trg_tests_modes_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_regs_pkg::*;

  class trg_mode_test extends trg_reg_test;
    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    virtual task run_extra(output bit known);
      super.run_extra(known);
    endtask
  endclass

endpackage
