package trg_tests_regs_pkg;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;

  class trg_reg_test extends trg_test;
    function new(virtual trg_tb_if vif, int lanes, int latency, string name, int seed);
      super.new(vif, lanes, latency, name, seed);
    endfunction

    virtual task run_extra(output bit known);
      super.run_extra(known);
    endtask
  endclass

endpackage
