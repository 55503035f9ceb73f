package trg_monitor_pkg;
  import trg_dpi_pkg::*;
  import trg_scoreboard_pkg::*;

  // the falling edge shows what the next rising edge will sample
  class trg_monitor;
    virtual trg_tb_if vif;
    trg_scoreboard    board;

    function new(virtual trg_tb_if vif, trg_scoreboard board);
      this.vif   = vif;
      this.board = board;
    endfunction

    task run();
      edge_t s;
      forever begin
        @(negedge vif.clk);
        s.rst_n     = vif.rst_n;
        s.presetn   = vif.presetn;
        s.psel      = vif.psel;
        s.penable   = vif.penable;
        s.pwrite    = vif.pwrite;
        s.paddr     = vif.paddr;
        s.pwdata    = vif.pwdata;
        s.pstrb     = vif.pstrb;
        s.prdata    = vif.prdata;
        s.pready    = vif.pready;
        s.pslverr   = vif.pslverr;
        s.in_valid  = vif.in_valid;
        s.in_sof    = vif.in_sof;
        s.in_data   = vif.in_data;
        s.in_index  = vif.in_index;
        s.out_valid = vif.out_valid;
        s.out_sof   = vif.out_sof;
        s.out_data  = vif.out_data;
        s.out_pilot = vif.out_pilot;
        s.out_lock  = vif.out_lock;
        s.out_slip  = vif.out_slip;
        board.sample(s);
        vif.cycle = board.cycle;
      end
    endtask
  endclass

endpackage
