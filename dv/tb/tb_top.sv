module tb_top;
  import trg_dpi_pkg::*;
  import trg_tests_pkg::*;
  import trg_tests_regs_pkg::*;
  import trg_tests_modes_pkg::*;
  import trg_tests_slip_pkg::*;
  import trg_tests_perf_pkg::*;
  import trg_tests_figures_pkg::*;
  import trg_tests_lock_pkg::*;
  import trg_tests_commit_pkg::*;
  import trg_tests_reset_pkg::*;
  import trg_tests_spec_pkg::*;

  parameter int LANES = 256;

  localparam int LA_INTERP = 1 + 254 / LANES;
  localparam int LA_BPS = LANES >= 64 ? 1 :
                          (1 + 30 / LANES > 64 / LANES - 1 ? 1 + 30 / LANES : 64 / LANES - 1);
  localparam int LA_SLIP = 1 + 254 / LANES;
  localparam int LATENCY = 29 + LA_INTERP + LA_BPS + LA_SLIP;

  trg_tb_if bus ();

  logic [2*LANES*16-1:0] out_data;
  logic [LANES-1:0]      out_pilot;

  trg_top #(
      .LANES(LANES)
  ) dut (
      .clk      (bus.clk),
      .rst_n    (bus.rst_n),
      .presetn  (bus.presetn),
      .paddr    (bus.paddr),
      .psel     (bus.psel),
      .penable  (bus.penable),
      .pwrite   (bus.pwrite),
      .pwdata   (bus.pwdata),
      .pstrb    (bus.pstrb),
      .pprot    (bus.pprot),
      .prdata   (bus.prdata),
      .pready   (bus.pready),
      .pslverr  (bus.pslverr),
      .in_valid (bus.in_valid),
      .in_sof   (bus.in_sof),
      .in_data  (bus.in_data[2*LANES*16-1:0]),
      .out_valid(bus.out_valid),
      .out_sof  (bus.out_sof),
      .out_data (out_data),
      .out_pilot(out_pilot),
      .out_lock (bus.out_lock),
      .out_slip (bus.out_slip)
  );

  assign bus.out_data  = data_t'(out_data);
  assign bus.out_pilot = pilot_t'(out_pilot);

  trg_mode_test test;

  initial begin
    bus.clk = 1'b0;
    forever #1 bus.clk = ~bus.clk;
  end

  initial begin
    string name;
    int    seed;
    bus.rst_n    = 1'b0;
    bus.presetn  = 1'b0;
    bus.in_valid = 1'b0;
    bus.in_sof   = 1'b0;
    bus.in_data  = '0;
    bus.in_index = -1;
    bus.psel     = 1'b0;
    bus.penable  = 1'b0;
    bus.cycle    = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "format";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("RUN %s seed %0d lanes %0d latency %0d", name, seed, LANES, LATENCY);
    if (trg_slip_test::handles(name)) test = trg_slip_test::new(bus, LANES, LATENCY, name, seed);
    else if (trg_commit_test::handles(name)) test = trg_commit_test::new(bus, LANES, LATENCY, name, seed);
    else if (trg_reset_test::handles(name)) test = trg_reset_test::new(bus, LANES, LATENCY, name, seed);
    else if (trg_spec_test::handles(name)) test = trg_spec_test::new(bus, LANES, LATENCY, name, seed);
    else if (trg_lock_test::handles(name)) test = trg_lock_test::new(bus, LANES, LATENCY, name, seed);
    else test = trg_figure_test::new(bus, LANES, LATENCY, name, seed);
    test.run();
    $finish;
  end

  // also after a failure, so that a failing test still shows what it reached
  final if (test != null) test.monitor.report();
endmodule
