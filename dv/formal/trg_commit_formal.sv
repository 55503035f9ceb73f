module trg_commit_formal
  import trg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  presetn,
    input logic [          11:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  in_valid,
    input logic                  in_sof,
    input logic [2*LANES*16-1:0] in_data
);
  localparam int SET_W = $bits(word_cfg_t) + 64;
  localparam logic [SET_W-1:0] SET_DEFAULT = {CFG_DEFAULT, SEED_X_DEFAULT, SEED_Y_DEFAULT};
  localparam int TABLE_CLOCKS = 4;
  localparam int SINCE_W = 3;

  `include "trg_formal_top.svh"

  // both resets at the first edge, and the register file reset lands at the second
  logic file_started;

  initial file_started = 1'b0;

  always_ff @(posedge clk) begin
    file_started <= started;
  end

  always_comb begin
    if (!started) assume (!rst_n && !presetn);
  end

  // port events
  logic [11:0] addr;
  logic        presetn_before;
  logic        write_done;
  logic        commit_write;
  logic        sof_word;

  assign addr         = {paddr[11:2], 2'b00};
  assign write_done   = psel && penable && presetn_before && pwrite;
  assign commit_write = write_done && addr == ADDR_CTRL && pstrb[0] && pwdata[0];

  always_ff @(posedge clk) begin
    presetn_before <= presetn;
    sof_word       <= rst_n && in_valid && in_sof;
  end

  // jump table timer, edges since the last register file reset or datapath reset
  logic               reset_before;
  logic               file_reset_before;
  logic               table_event;
  logic [SINCE_W-1:0] since_count;
  logic [SINCE_W-1:0] since;
  logic               tables_ready;

  assign table_event = reset_before || file_reset_before;
  assign since = table_event ? '0 : since_count;
  assign tables_ready = since >= SINCE_W'(TABLE_CLOCKS);

  always_ff @(posedge clk) begin
    reset_before <= !rst_n;
    file_reset_before <= !presetn_before;
    if (since != '1) since_count <= since + 1'b1;
    else since_count <= since;
  end

  // bus order at each edge
  // The jump engine reads the taps of a write one edge ahead, so its taps are
  // checked only across edges at which the master keeps to the protocol.
  logic [48:0] transfer;
  logic [48:0] transfer_before;
  logic        open_before;
  logic        bus_kept;
  logic        kept;
  logic [31:0] taps_next_before;

  assign transfer = {paddr, pwrite, pwdata, pstrb};
  assign bus_kept = open_before ? psel && penable && transfer == transfer_before : !penable;

  always_ff @(posedge clk) begin
    transfer_before  <= transfer;
    open_before      <= psel && !(penable && pready);
    kept             <= bus_kept;
    taps_next_before <= dut.u_csr.taps_next;
  end

  // reference request bit and commit
  // the word in the input register commits, and the register file follows at the next edge
  logic pending;
  logic commit_word;
  logic commit_file;

  assign commit_word = sof_word && pending && tables_ready;
  assign commit_file = commit_word && rst_n;

  always_ff @(posedge clk) begin
    if (!presetn_before) begin
      pending <= 1'b0;
    end else if (commit_write) begin
      pending <= 1'b1;
    end else if (commit_file) begin
      pending <= 1'b0;
    end
  end

  // active and shadow sets before each edge
  logic      [SET_W-1:0] active_set;
  logic      [SET_W-1:0] shadow_set;
  logic      [SET_W-1:0] active_before;
  logic      [SET_W-1:0] shadow_before;
  word_cfg_t             word_cfg_before;
  logic                  commit_word_before;
  logic                  commit_file_before;

  assign active_set = {dut.cfg_bus.cfg, dut.cfg_bus.seed_x, dut.cfg_bus.seed_y};
  assign shadow_set = {dut.u_csr.shadow, dut.u_csr.shadow_seed_x, dut.u_csr.shadow_seed_y};

  always_ff @(posedge clk) begin
    active_before      <= active_set;
    shadow_before      <= shadow_set;
    word_cfg_before    <= commit_word ? dut.u_csr.shadow : dut.cfg_bus.cfg;
    commit_word_before <= commit_word;
    commit_file_before <= commit_file;
  end

  // properties
  always_comb begin
    if (started) begin
      a_commit_word : assert (dut.u_ingress.commit_s1 == commit_word);
      a_word_set : assert (!dut.u_ingress.valid_s2 || dut.u_ingress.word_s2.cfg == word_cfg_before);
      a_reset_default : assert (!reset_before || active_set == SET_DEFAULT);
      a_commit_copy : assert (reset_before || !commit_file_before || active_set == shadow_before);
      a_commit_only : assert (reset_before || commit_file_before || active_set == active_before);
      a_tables_ready :
      assert (dut.u_ingress.tables_ready == tables_ready && dut.u_csr.tables_ready == tables_ready);
    end
  end

  always_comb begin
    if (file_started) a_request_state : assert (dut.u_csr.commit_request == pending);
  end

  always_comb begin
    if (file_started && kept) a_taps_next : assert (taps_next_before == dut.u_csr.shadow_taps);
  end

  // The request bit is compared directly, because its read path through PRDATA would pull the
  // whole datapath into the proof. The start-up state is compared so that induction closes.
  for (genvar k = 0; k < TABLE_CLOCKS; k++) begin : g_start
    always_comb begin
      if (started)
        a_engine_start : assert (dut.u_ingress.u_lfsr_jump.filled[k] == (since > SINCE_W'(k)));
    end
  end
endmodule
