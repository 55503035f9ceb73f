`timescale 1ns / 1ps

module tb_gate_reset;
  parameter int LANES = 4;
  parameter int RESET_CYCLES = 4;

  localparam int LA_INTERP = 1 + 254 / LANES;
  localparam int LA_BPS = LANES >= 64 ? 1 :
                          (1 + 30 / LANES > 64 / LANES - 1 ? 1 + 30 / LANES : 64 / LANES - 1);
  localparam int LA_SLIP = 1 + 254 / LANES;
  localparam int LATENCY = 29 + LA_INTERP + LA_BPS + LA_SLIP;

  localparam int DATA_W = 2 * LANES * 16;
  localparam logic [11:0] ID_ADDR = 12'h000;
  localparam logic [11:0] STATUS_ADDR = 12'h008;
  localparam logic [11:0] UNMAPPED_ADDR = 12'hffc;
  localparam logic [31:0] ID_VALUE = 32'h5452_4743;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                presetn;
  logic   [      11:0] paddr;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic   [      31:0] pwdata;
  logic   [       3:0] pstrb;
  logic   [       2:0] pprot;
  logic   [      31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                in_valid;
  logic                in_sof;
  logic   [DATA_W-1:0] in_data;
  logic                out_valid;
  logic                out_sof;
  logic   [DATA_W-1:0] out_data;
  logic   [ LANES-1:0] out_pilot;
  logic                out_lock;
  logic   [       1:0] out_slip;

  logic                checking = 1'b0;
  integer              cycle = 0;
  integer              checks = 0;
  integer              errors = 0;

  always #1 clk = ~clk;

  trg_top_gate u_gate (.*);

  task automatic fail(input string message);
    errors = errors + 1;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Outputs are sampled a quarter period after the falling edge, at which the
  // inputs change, so that combinational outputs have settled.
  always @(negedge clk) begin
    #0.5;
    cycle = cycle + 1;
    if (checking) begin
      checks = checks + 1;
      if ((^{out_valid, out_sof, out_pilot, out_lock, out_slip, pready, pslverr}) === 1'bx) begin
        fail($sformatf(
             "out_valid %b out_sof %b out_pilot %b out_lock %b out_slip %b pready %b pslverr %b",
             out_valid,
             out_sof,
             out_pilot,
             out_lock,
             out_slip,
             pready,
             pslverr
             ));
      end
    end
  end

  // inputs change at the falling edge, so the netlist samples them stable
  task automatic apb_read(input logic [11:0] address, input logic error_expected,
                          input logic [31:0] data_expected, input logic compare_data);
    integer waits;
    paddr   = address;
    pwrite  = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #0.5;
    while (pready !== 1'b1 && waits < 8) begin
      @(negedge clk);
      #0.5;
      waits = waits + 1;
    end
    if (waits != 0) fail($sformatf("read of 0x%03h took %0d wait states", address, waits));
    else if (pslverr !== error_expected)
      fail($sformatf("read of 0x%03h: pslverr %b, expected %b", address, pslverr, error_expected));
    else if ((^prdata) === 1'bx) fail($sformatf("read of 0x%03h: prdata %h", address, prdata));
    else if (compare_data && prdata !== data_expected)
      fail($sformatf("read of 0x%03h: prdata %h, expected %h", address, prdata, data_expected));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    integer seed;
    integer words;
    integer word;
    seed = 1;
    if (!$value$plusargs("WORDS=%d", words)) words = 0;
    rst_n    = 1'b1;
    presetn  = 1'b1;
    paddr    = '0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    pwdata   = '0;
    pstrb    = '0;
    pprot    = '0;
    in_valid = 1'b0;
    in_sof   = 1'b0;
    in_data  = '0;

    // +NO_RESET leaves both resets high, so the registers keep their X
    @(negedge clk);
    if (!$test$plusargs("NO_RESET")) begin
      rst_n   = 1'b0;
      presetn = 1'b0;
    end
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n   = 1'b1;
    presetn = 1'b1;

    // first cycle after both resets
    @(negedge clk);
    checking = 1'b1;
    apb_read(ID_ADDR, 1'b0, ID_VALUE, 1'b1);
    apb_read(STATUS_ADDR, 1'b0, '0, 1'b0);
    apb_read(UNMAPPED_ADDR, 1'b1, '0, 1'b1);

    // Known traffic takes about a minute a cycle in Icarus at LANES = 4, so
    // by default the pipeline is only run idle for its latency.
    for (word = 0; word < words; word = word + 1) begin
      in_valid = 1'b1;
      in_sof   = word == 0;
      for (int chunk = 0; chunk < DATA_W / 32; chunk = chunk + 1) begin
        in_data[32*chunk+:32] = $random(seed);
      end
      @(negedge clk);
    end
    in_valid = 1'b0;
    in_sof   = 1'b0;
    repeat (LATENCY + 16) @(negedge clk);

    if (errors == 0 && checks > 0)
      $display(
          "PASS gate_reset: control outputs known in %0d cycles after reset, %0d words",
          checks,
          words
      );
    else $display("FAIL gate_reset: %0d errors in %0d cycles after reset", errors, checks);
    $finish;
  end
endmodule
