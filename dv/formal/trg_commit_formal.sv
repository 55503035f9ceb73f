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
  localparam int SETTLE_CLOCKS = 20;
  localparam int SINCE_W = 5;

  `include "trg_formal_top.svh"

  // both resets at the first edge
  always_comb begin
    if (!started) assume (!rst_n && !presetn);
  end

  // port events
  logic [11:0] addr;
  logic        write_done;
  logic        commit_write;
  logic        tables_write;
  logic        sof_accepted;
  logic        tables_ready;
  logic        commit_due;

  assign addr         = {paddr[11:2], 2'b00};
  assign write_done   = psel && penable && pready && pwrite;
  assign commit_write = write_done && addr == ADDR_CTRL && pstrb[0] && pwdata[0];
  assign tables_write = write_done && (addr == ADDR_MODE || addr == ADDR_LFSR_TAPS);
  assign sof_accepted = rst_n && in_valid && in_sof;
  assign tables_ready = dut.cfg_bus.tables_ready;

  // reference request bit and jump table timer
  logic               pending;
  logic [SINCE_W-1:0] since_restart;

  assign commit_due = sof_accepted && pending && tables_ready;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      pending <= 1'b0;
    end else if (commit_write) begin
      pending <= 1'b1;
    end else if (commit_due) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn || !rst_n || tables_write) begin
      since_restart <= '0;
    end else if (since_restart != '1) begin
      since_restart <= since_restart + 1'b1;
    end
  end

  // active and shadow sets before each edge
  logic [SET_W-1:0] active_set;
  logic [SET_W-1:0] shadow_set;
  logic [SET_W-1:0] active_before;
  logic [SET_W-1:0] shadow_before;
  logic             reset_before;
  logic             due_before;

  assign active_set = {dut.cfg_bus.cfg, dut.cfg_bus.seed_x, dut.cfg_bus.seed_y};
  assign shadow_set = {dut.u_csr.shadow, dut.u_csr.shadow_seed_x, dut.u_csr.shadow_seed_y};

  always_ff @(posedge clk) begin
    active_before <= active_set;
    shadow_before <= shadow_set;
    reset_before  <= !rst_n;
    due_before    <= commit_due;
  end

  // properties
  always_comb begin
    if (started) begin
      a_reset_default : assert (!reset_before || (active_set == SET_DEFAULT && !dut.cfg_bus.commit));
      a_commit_copy : assert (reset_before || !due_before || (active_set == shadow_before && dut.cfg_bus.commit));
      a_commit_only : assert (reset_before || due_before || (active_set == active_before && !dut.cfg_bus.commit));
      a_tables_ready : assert (tables_ready == (since_restart >= SINCE_W'(SETTLE_CLOCKS)));
    end
  end

  // The request bit is compared directly, because its read path through PRDATA would pull the
  // whole datapath into the proof. The jump timer is compared so that induction closes in one step.
  always_comb begin
    if (started) begin
      a_request_state : assert (dut.u_csr.commit_request == pending);
      a_settle_state : assert (since_restart >= SINCE_W'(SETTLE_CLOCKS - 1) ||
          dut.u_ingress.u_lfsr_jump.settle == since_restart);
    end
  end
endmodule
