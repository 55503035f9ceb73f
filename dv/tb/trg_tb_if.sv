interface trg_tb_if;
  import trg_dpi_pkg::*;

  logic        clk;
  logic        rst_n;
  logic        presetn;

  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        bus_order_checks = 1'b1;

  logic        in_valid;
  logic        in_sof;
  data_t       in_data;
  int          in_index;

  logic        out_valid;
  logic        out_sof;
  data_t       out_data;
  pilot_t      out_pilot;
  logic        out_lock;
  logic [1:0]  out_slip;

  // edge count, advanced by the monitor
  longint      cycle;
endinterface
