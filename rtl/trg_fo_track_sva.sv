module trg_fo_track_sva
  import trg_pkg::*;
#(
    parameter int LANES = 256,
    parameter int AHEAD = 5
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       acc_valid,
    input logic [SEQ_W-1:0]           acc_seq,
    input logic [LANES-1:0][PH_W-1:0] lane_phase_early,
    input logic                       slope_valid,
    input logic [SEQ_W-1:0]           slope_seq,
    input logic                       reinit_valid,
    input logic [SEQ_W-1:0]           reinit_seq,
    input logic                       loop_valid,
    input logic [NCO_W-1:0]           freq
);
  localparam int FETCH_START = K_FO - AHEAD;
  localparam int K_LOCK = k_lock(LANES);
  localparam int PENDING = 1 << $clog2(K_LOCK);
  localparam logic signed [NCO_W-1:0] LIMIT = NCO_W'(FMAX);

  // words, slope records and loop outputs since reset
  logic [SEQ_W-1:0] words;
  logic [SEQ_W-1:0] records;
  int               words_seen;
  int               records_seen;
  int               loop_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words <= '0;
      records <= '0;
      words_seen <= 0;
      records_seen <= 0;
      loop_seen <= 0;
    end else begin
      if (acc_valid) begin
        words <= words + 1'b1;
        words_seen <= words_seen + 1;
      end
      if (slope_valid) begin
        records <= records + 1'b1;
        records_seen <= records_seen + 1;
      end
      if (loop_valid) loop_seen <= loop_seen + 1;
    end
  end

  // sequence numbers count accepted words from 0
  a_acc_seq :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> acc_seq == words);

  a_slope_seq :
  assert property (@(posedge clk) disable iff (!rst_n) slope_valid |-> slope_seq == records);

  a_slope_order :
  assert property (@(posedge clk) disable iff (!rst_n) slope_valid |-> records_seen < words_seen);

  // the increment of word n + AHEAD is read while word n is at stage 1, so
  // the loop must already have written L(n + AHEAD - K_FO)
  a_loop_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid && words_seen >= FETCH_START |-> loop_seen > words_seen - FETCH_START);

  // reinitialization word ahead of the loop, less than PENDING words
  a_reinit_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      reinit_valid |-> SEQ_W'(reinit_seq + SEQ_W'(K_LOCK) - records) < SEQ_W'(PENDING));

  logic signed [NCO_W-1:0] freq_value;

  assign freq_value = $signed(freq);

  a_freq_range :
  assert property (@(posedge clk) disable iff (!rst_n) freq_value <= LIMIT && freq_value >= -LIMIT);

  a_phase_known :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> !$isunknown(lane_phase_early));
endmodule
