module trg_csr_sva
  import trg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   presetn,
    input logic                   presetn_q,
    // low while a test drives bus sequences outside the protocol on purpose
    input logic                   bus_order_checks,
    // register port
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic      [11:0]       paddr,
    input logic      [31:0]       pwdata,
    input logic      [31:0]       prdata,
    input logic                   pready,
    input logic                   pslverr,
    // commit
    input logic                   tables_ready,
    input logic                   commit_request,
    input logic                   commit_write,
    input logic                   commit_take,
    input word_cfg_t              active,
    input word_cfg_t              shadow,
    input logic      [31:0]       active_seed_x,
    input logic      [31:0]       active_seed_y,
    input logic      [31:0]       shadow_seed_x,
    input logic      [31:0]       shadow_seed_y,
    input logic      [31:0]       shadow_taps,
    input logic      [31:0]       taps_next,
    // slip record queue
    input logic                   slip_push,
    input logic                   slip_pop,
    input logic      [ 3:0]       slip_write,
    input logic      [ 3:0]       slip_read,
    // word effects
    input logic                   clear,
    input logic                   locked,
    // the superframe counter is not a word effect
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [ 5:0][31:0] live,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [31:0]       pilot_power,
    input logic      [31:0]       error_power
);
  localparam int SET_W = $bits(word_cfg_t) + 64;
  localparam logic [SET_W-1:0] SET_DEFAULT = {CFG_DEFAULT, SEED_X_DEFAULT, SEED_Y_DEFAULT};
  localparam int SLIP_DEPTH = 8;
  localparam int BUS_W = $bits(paddr) + 1 + $bits(pwdata);
  localparam int TABLE_CLOCKS = 4;

  logic [SET_W-1:0] active_set;
  logic [SET_W-1:0] shadow_set;
  logic [BUS_W-1:0] transfer;
  logic [      3:0] slip_fill;

  assign active_set = {active, active_seed_x, active_seed_y};
  assign shadow_set = {shadow, shadow_seed_x, shadow_seed_y};
  assign transfer   = {paddr, pwrite, pwdata};
  assign slip_fill  = slip_write - slip_read;

  default clocking cb @(posedge clk);
  endclocking

  // ready follows presetn by one edge, and the register file resets behind it
  a_ready_low :
  assert property (!presetn |=> !pready);
  a_ready_high :
  assert property (presetn |=> pready);
  a_no_transfer_in_reset :
  assert property (!presetn_q |-> !pready);
  a_file_reset :
  assert property (!presetn_q |=> !commit_request && shadow == CFG_DEFAULT);

  // bus order
  a_setup_access :
  assert property (disable iff (!presetn || !bus_order_checks) psel && !penable |=> psel && penable);
  a_access_stable :
  assert property (disable iff (!presetn || !bus_order_checks) psel && !penable |=> $stable(
      transfer
  ));
  a_access_done :
  assert property (disable iff (!presetn || !bus_order_checks) psel && penable && pready |=> !penable);

  // error response
  a_error_in_access :
  assert property (pslverr |-> psel && penable && pready);
  a_error_read_zero :
  assert property (pslverr && !pwrite |-> prdata == '0);

  // the active set follows the word that committed at the edge before
  a_commit_value :
  assert property (commit_take |=> active_set == $past(shadow_set));
  a_active_held :
  assert property (rst_n && !commit_take |=> $stable(active_set));
  a_active_default :
  assert property (!rst_n |=> active_set == SET_DEFAULT);
  a_commit_ready :
  assert property (commit_take |-> tables_ready && commit_request);
  a_request_clears :
  assert property (commit_take && presetn_q && !commit_write |=> !commit_request);
  a_request_kept :
  assert property (!rst_n && presetn_q && commit_request |=> commit_request);

  // tables ready a fixed number of edges after the last reset of either kind
  logic        reset_before;
  int unsigned quiet_count;
  int unsigned quiet;

  always_ff @(posedge clk) begin
    reset_before <= !rst_n || !presetn_q;
  end

  assign quiet = reset_before ? 0 : quiet_count;

  always_ff @(posedge clk) begin
    if (!rst_n) quiet_count <= 1;
    else if (quiet < TABLE_CLOCKS) quiet_count <= quiet + 1;
  end

  a_tables_ready :
  assert property (disable iff (!rst_n) tables_ready == (quiet >= TABLE_CLOCKS));

  // the jump engine reads the taps one edge ahead from a compliant master
  logic file_reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!presetn_q) file_reset_seen <= 1'b1;
  end

  a_taps_next :
  assert property (disable iff (!bus_order_checks) file_reset_seen |=> shadow_taps == $past(
      taps_next
  ));

  // nothing pending at a datapath reset lands, up to the first record after it
  localparam int WORD_COUNTERS = 5;

  logic                           no_record;
  logic [WORD_COUNTERS-1:0][31:0] word_counts;

  assign word_counts = live[WORD_COUNTERS-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      no_record <= 1'b1;
    end else if (slip_pop) begin
      no_record <= 1'b0;
    end
  end

  a_reset_drops_lock :
  assert property ((!rst_n || no_record) |=> !locked);
  a_reset_drops_powers :
  assert property ((!rst_n || no_record) && presetn_q |=> $stable({pilot_power, error_power}));
  a_reset_drops_counts :
  assert property ((!rst_n || no_record) && presetn_q && !clear |=> $stable(word_counts));

  // every power record finds the slip record of its word
  a_slip_no_overflow :
  assert property (disable iff (!rst_n) slip_push && !slip_pop |-> slip_fill < 4'(SLIP_DEPTH));
  a_slip_no_underflow :
  assert property (disable iff (!rst_n) slip_pop |-> slip_fill != '0);
endmodule
