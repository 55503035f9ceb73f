module trg_ingress_sva
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           valid_s1,
    input logic                                           sof_s1,
    input logic                                           framed_s1,
    input logic                                           restart_s1,
    input logic [       SEQ_W-1:0]                        seq_s1,
    input logic                                           commit_s1,
    input logic                                           tables_ready,
    input logic                                           engine_running,
    input logic                                           valid_s2,
    input logic                                           framed_s2,
    input logic [nslot(LANES)-1:0]                        slot_valid_s2,
    input logic [             1:0][nslot(LANES)-1:0][1:0] pval_s2,
    input logic [       LANES-1:0]                        pilot_s2,
    input logic                                           raw_in_valid,
    input logic [       SEQ_W-1:0]                        raw_in_seq,
    input logic                                           raw_valid,
    input logic [       SEQ_W-1:0]                        raw_seq
);
  localparam int NSLOT = nslot(LANES);
  localparam int RAW_DEPTH = ST_EST - ST_SLOT;

  // edges since the last datapath reset
  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < RAW_DEPTH) since_reset <= since_reset + 1;
  end

  // reference counts of accepted words and of words leaving the raw line
  logic [SEQ_W-1:0] accepted;
  logic [SEQ_W-1:0] delivered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= '0;
      delivered <= '0;
    end else begin
      if (valid_s1) accepted <= accepted + 1'b1;
      if (raw_valid) delivered <= delivered + 1'b1;
    end
  end

  int unsigned pilot_count;
  int unsigned slot_count;

  always_comb begin
    pilot_count = 0;
    slot_count  = 0;
    for (int l = 0; l < LANES; l++) pilot_count += 32'(pilot_s2[l]);
    for (int k = 0; k < NSLOT; k++) slot_count += 32'(slot_valid_s2[k]);
  end

  a_ready_finished :
  assert property (@(posedge clk) disable iff (!rst_n) tables_ready |-> !engine_running);

  // commit only on an accepted superframe start, with the tables ready
  a_commit_sof :
  assert property (@(posedge clk) disable iff (!rst_n) commit_s1 |-> valid_s1 && sof_s1 && tables_ready);

  a_sof_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sof_s1 |-> valid_s1);

  a_restart_sof :
  assert property (@(posedge clk) disable iff (!rst_n) restart_s1 |-> valid_s1 && sof_s1 && framed_s1);

  a_seq_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |-> seq_s1 == accepted);

  // slots fill from slot 0, only on framed words, one per pilot mark
  a_slot_framed :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_valid_s2 != '0) |-> valid_s2 && framed_s2);

  a_unframed_no_pilot :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 && !framed_s2 |-> pilot_s2 == '0);

  a_slot_per_pilot :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |-> pilot_count == slot_count);

  for (genvar k = 1; k < NSLOT; k++) begin : g_prefix
    a_slot_prefix :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid_s2[k] |-> slot_valid_s2[k-1]);
  end

  for (genvar k = 0; k < NSLOT; k++) begin : g_code
    a_code_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_s2 && !slot_valid_s2[k] |-> pval_s2[0][k] == 2'b00 && pval_s2[1][k] == 2'b00);
  end

  // the raw word leaves the delay line a fixed number of clocks later
  a_raw_valid :
  assert property (@(posedge clk) disable iff (!rst_n) raw_valid == ($past(
      raw_in_valid, RAW_DEPTH
  ) && since_reset >= RAW_DEPTH));

  // every word leaves the raw line RAW_DEPTH clocks after it entered, in order
  a_raw_seq_delay :
  assert property (@(posedge clk) disable iff (!rst_n) raw_valid |-> raw_seq == $past(
      raw_in_seq, RAW_DEPTH
  ));

  a_raw_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n) raw_valid |-> raw_seq == delivered);

  c_commit :
  cover property (@(posedge clk) commit_s1);

  c_restart_without_commit :
  cover property (@(posedge clk) restart_s1 && !commit_s1);
endmodule
