`timescale 1ns / 1ps

module tb_gate_vectors;
  parameter int LANES = 4;
  parameter int MAX_WORDS = 4096;

  localparam int DATA_W = 2 * LANES * 16;
  localparam int CHECK_WRITE = 1;
  localparam int CHECK_READ = 2;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                presetn;
  logic   [      11:0] paddr;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic   [      31:0] pwdata;
  logic   [       3:0] pstrb;
  logic   [       2:0] pprot = '0;
  logic   [      31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                in_valid;
  logic                in_sof;
  logic   [DATA_W-1:0] in_data;
  logic                out_valid;
  logic                out_sof;
  logic   [DATA_W-1:0] dut_data;
  logic   [DATA_W-1:0] out_data;
  logic   [ LANES-1:0] out_pilot;
  logic                out_lock;
  logic   [       1:0] out_slip;
  logic                fault;

  integer              expected_cycle     [MAX_WORDS];
  logic                expected_sof       [MAX_WORDS];
  logic                expected_lock      [MAX_WORDS];
  logic   [       1:0] expected_slip      [MAX_WORDS];
  logic   [ LANES-1:0] expected_pilot     [MAX_WORDS];
  logic   [DATA_W-1:0] expected_data      [MAX_WORDS];

  integer              errors = 0;
  integer              words = 0;
  integer              checked_reads = 0;
  integer              checked_writes = 0;
  integer              lock_words = 0;
  integer              slip_words = 0;
  integer              pilot_words = 0;

  always #1 clk = ~clk;

  trg_top_gate u_dut (
      .*,
      .out_data(dut_data)
  );

  // +GATE_FAULT inverts one output bit on its way to the checks, so the same
  // run shows that a wrong bit is caught
  assign out_data = {dut_data[DATA_W-1:1], dut_data[0] ^ fault};

  task automatic error(input integer cycle, input string message);
    errors = errors + 1;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic check_word(input integer cycle);
    if (words >= MAX_WORDS || expected_cycle[words] < 0) begin
      error(cycle, "output word beyond the expected ones");
      return;
    end
    if (cycle != expected_cycle[words])
      error(cycle, $sformatf("word %0d expected in cycle %0d", words, expected_cycle[words]));
    if ({out_sof, out_lock, out_slip} !== {expected_sof[words], expected_lock[words], expected_slip[words]})
      error(cycle, $sformatf(
            "word %0d flags sof %b lock %b slip %b, expected %b %b %b",
            words,
            out_sof,
            out_lock,
            out_slip,
            expected_sof[words],
            expected_lock[words],
            expected_slip[words]
            ));
    if (out_pilot !== expected_pilot[words])
      error(cycle, $sformatf(
            "word %0d pilot marks %h, expected %h", words, out_pilot, expected_pilot[words]));
    if (out_data !== expected_data[words])
      error(cycle, $sformatf("word %0d data %h, expected %h", words, out_data, expected_data[words]
            ));
    lock_words = lock_words + (expected_lock[words] ? 1 : 0);
    slip_words = slip_words + (expected_slip[words] != 0 ? 1 : 0);
    pilot_words = pilot_words + (expected_pilot[words] != 0 ? 1 : 0);
    words = words + 1;
  endtask

  task automatic check_cycle(input integer cycle, input integer check,
                             input logic [31:0] read_data);
    if (out_valid === 1'b1) begin
      check_word(cycle);
    end else if (out_valid !== 1'b0) begin
      error(cycle, $sformatf("out_valid %b", out_valid));
    end else begin
      if (words < MAX_WORDS && expected_cycle[words] == cycle)
        error(cycle, $sformatf("word %0d missing", words));
      if ({out_sof, out_lock, out_slip, out_pilot} !== '0)
        error(cycle, $sformatf(
              "flags sof %b lock %b slip %b pilot %b without out_valid",
              out_sof,
              out_lock,
              out_slip,
              out_pilot
              ));
    end

    if (check != 0) begin
      if (pready !== 1'b1 || pslverr !== 1'b0)
        error(cycle, $sformatf("access to 0x%03h: pready %b pslverr %b", paddr, pready, pslverr));
      else if (check == CHECK_READ && prdata !== read_data)
        error(cycle, $sformatf("read of 0x%03h: %h, expected %h", paddr, prdata, read_data));
      if (check == CHECK_READ) checked_reads = checked_reads + 1;
      else checked_writes = checked_writes + 1;
    end
  endtask

  initial begin
    string               folder;
    integer              stimulus;
    integer              expected;
    integer              lanes;
    integer              cycles;
    integer              count;
    integer              fields;
    integer              cycle;
    integer              check;
    integer              in_reset_seen;
    logic                sof;
    logic                lock;
    logic   [       1:0] slip;
    logic   [ LANES-1:0] pilot;
    logic   [DATA_W-1:0] data;
    logic   [      31:0] read_data;

    fault = $test$plusargs("GATE_FAULT");
    if (!$value$plusargs("VECTORS=%s", folder)) folder = ".";
    rst_n    = 1'b1;
    presetn  = 1'b1;
    paddr    = '0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    pwdata   = '0;
    pstrb    = '0;
    in_valid = 1'b0;
    in_sof   = 1'b0;
    in_data  = '0;
    for (int k = 0; k < MAX_WORDS; k++) expected_cycle[k] = -1;

    // expected words
    expected = $fopen({folder, "/expected.txt"}, "r");
    if (expected == 0) begin
      $display("FAIL gate vectors: no %s/expected.txt", folder);
      $finish;
    end
    fields = $fscanf(expected, "%d %d\n", lanes, count);
    if (fields != 2 || lanes != LANES || count > MAX_WORDS || count <= 0) begin
      $display("FAIL gate vectors: expected.txt holds %0d words at LANES = %0d, bench is at %0d",
               count, lanes, LANES);
      $finish;
    end
    for (int k = 0; k < count; k++) begin
      fields = $fscanf(expected, "%d %h %h %h %h %h\n", cycle, sof, lock, slip, pilot, data);
      if (fields != 6) begin
        $display("FAIL gate vectors: expected.txt line %0d not read", k + 2);
        $finish;
      end
      expected_cycle[k] = cycle;
      expected_sof[k]   = sof;
      expected_lock[k]  = lock;
      expected_slip[k]  = slip;
      expected_pilot[k] = pilot;
      expected_data[k]  = data;
    end
    $fclose(expected);

    stimulus = $fopen({folder, "/stimulus.txt"}, "r");
    if (stimulus == 0) begin
      $display("FAIL gate vectors: no %s/stimulus.txt", folder);
      $finish;
    end
    fields = $fscanf(stimulus, "%d %d\n", lanes, cycles);
    if (fields != 2 || lanes != LANES) begin
      $display("FAIL gate vectors: stimulus.txt is for LANES = %0d, bench is at %0d", lanes, LANES);
      $finish;
    end

    // Inputs change at the falling edge and outputs are sampled a quarter
    // period later, after combinational outputs such as prdata have settled.
    in_reset_seen = 0;
    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      fields = $fscanf(
          stimulus,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rst_n,
          presetn,
          psel,
          penable,
          pwrite,
          paddr,
          pwdata,
          pstrb,
          in_valid,
          in_sof,
          in_data,
          check,
          read_data
      );
      if (fields != 13) begin
        $display("FAIL gate vectors: stimulus.txt line %0d not read", cycle + 2);
        $finish;
      end
      #0.5;
      if (in_reset_seen != 0) check_cycle(cycle, check, read_data);
      if (rst_n === 1'b0) in_reset_seen = 1;
    end
    $fclose(stimulus);

    if (words != count) error(cycles, $sformatf("%0d of %0d words came out", words, count));
    if (errors == 0)
      $display(
          "PASS gate vectors: %0d words over %0d cycles, %0d with pilot marks, %0d locked, %0d with slip flags, %0d reads and %0d writes",
          words,
          cycles,
          pilot_words,
          lock_words,
          slip_words,
          checked_reads,
          checked_writes
      );
    else $display("FAIL gate vectors: %0d errors, %0d of %0d words came out", errors, words, count);
    $finish;
  end
endmodule
