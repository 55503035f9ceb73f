module trg_csr_lock
  import trg_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // register file reset, presetn one edge late
    input  logic             presetn_q,
    // power record of each valid word
    input  logic             pow_valid,
    input  logic             pow_restart,
    input  logic [      3:0] pow_win_log2,
    input  logic [      2:0] pow_err_shift,
    input  logic [      7:0] pow_loss_run,
    input  logic [      7:0] pow_lock_run,
    input  logic [SEQ_W-1:0] pow_seq,
    input  logic [      4:0] pow_npilot,
    input  logic [POW_W-1:0] pilot_pow,
    input  logic [POW_W-1:0] error_pow,
    // flag lookups, indexed by the low bits of the sequence number
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SEQ_W-1:0] flag_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             lock_flag,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SEQ_W-1:0] slip_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             slip_locked,
    // state and events
    output logic             locked,
    output logic             lock_loss,
    output logic             reinit_valid,
    output logic [SEQ_W-1:0] reinit_seq,
    output logic [     31:0] pilot_power,
    output logic [     31:0] error_power
);
  localparam int COUNT_W = 16;
  localparam int SUM_W = 32;
  localparam int SHIFT_MAX = 7;
  localparam int SCALED_W = SUM_W + SHIFT_MAX;
  localparam int RUN_W = 8;
  localparam int MIN_WIN_LOG2 = 3;
  // a flag is written K_FLAG words before it is read and must survive K_FLAG more
  localparam int HIST_DEPTH = 2 * K_FLAG;
  localparam int HIST_IDX_W = $clog2(HIST_DEPTH);

  function automatic logic [SUM_W-1:0] add_sat(logic [SUM_W-1:0] acc, logic [POW_W-1:0] value);
    logic [SUM_W:0] sum;
    sum = {1'b0, acc} + (SUM_W + 1)'(value);
    return sum[SUM_W] ? '1 : sum[SUM_W-1:0];
  endfunction

  // a run of 0 acts as 1, so the last count of a run is max(run, 1) - 1
  function automatic logic [RUN_W-1:0] run_last(logic [RUN_W-1:0] run);
    return (run == '0) ? '0 : run - 1'b1;
  endfunction

  // open window
  logic [COUNT_W-1:0] win_count;
  logic [  SUM_W-1:0] win_pilot;
  logic [  SUM_W-1:0] win_error;

  logic [COUNT_W-1:0] count_sum;
  logic [  SUM_W-1:0] pilot_sum;
  logic [  SUM_W-1:0] error_sum;
  logic [        3:0] win_log2;
  logic               window_close;

  always_comb begin
    count_sum = (pow_restart ? '0 : win_count) + COUNT_W'(pow_npilot);
    pilot_sum = add_sat(pow_restart ? '0 : win_pilot, pilot_pow);
    error_sum = add_sat(pow_restart ? '0 : win_error, error_pow);
    win_log2 = (pow_win_log2 < 4'(MIN_WIN_LOG2)) ? 4'(MIN_WIN_LOG2) : pow_win_log2;
    window_close = count_sum >= (COUNT_W'(1) << win_log2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_count <= '0;
      win_pilot <= '0;
      win_error <= '0;
    end else if (pow_valid) begin
      if (window_close) begin
        win_count <= '0;
        win_pilot <= '0;
        win_error <= '0;
      end else begin
        win_count <= count_sum;
        win_pilot <= pilot_sum;
        win_error <= error_sum;
      end
    end
  end

  // closed window to the run counters
  logic             close_valid;
  logic             close_window;
  logic [SEQ_W-1:0] close_seq;
  logic [SUM_W-1:0] close_pilot;
  logic [SUM_W-1:0] close_error;
  logic [      2:0] close_shift;
  logic [RUN_W-1:0] loss_last;
  logic [RUN_W-1:0] lock_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_valid  <= 1'b0;
      close_window <= 1'b0;
    end else begin
      close_valid  <= pow_valid;
      close_window <= pow_valid && window_close;
    end
  end

  always_ff @(posedge clk) begin
    close_seq   <= pow_seq;
    close_pilot <= pilot_sum;
    close_error <= error_sum;
    close_shift <= pow_err_shift;
    loss_last   <= run_last(pow_loss_run);
    lock_last   <= run_last(pow_lock_run);
  end

  // run counters and lock state
  logic [   RUN_W-1:0] bad_run;
  logic [   RUN_W-1:0] good_run;
  logic [SCALED_W-1:0] error_scaled;
  logic                bad;
  logic                locked_next;
  logic [   RUN_W-1:0] bad_run_next;
  logic [   RUN_W-1:0] good_run_next;
  logic                reinit;

  always_comb begin
    error_scaled = SCALED_W'(close_error) << close_shift;
    bad = error_scaled > SCALED_W'(close_pilot);

    locked_next = locked;
    bad_run_next = bad_run;
    good_run_next = good_run;
    lock_loss = 1'b0;
    reinit = 1'b0;
    if (close_window) begin
      if (bad) begin
        good_run_next = '0;
        if (bad_run >= loss_last) begin
          bad_run_next = '0;
          locked_next = 1'b0;
          lock_loss = locked;
          reinit = 1'b1;
        end else begin
          bad_run_next = bad_run + 1'b1;
        end
      end else begin
        bad_run_next = '0;
        if (!locked) begin
          if (good_run >= lock_last) begin
            good_run_next = '0;
            locked_next   = 1'b1;
          end else begin
            good_run_next = good_run + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked       <= 1'b0;
      bad_run      <= '0;
      good_run     <= '0;
      reinit_valid <= 1'b0;
    end else begin
      locked       <= locked_next;
      bad_run      <= bad_run_next;
      good_run     <= good_run_next;
      reinit_valid <= reinit;
    end
  end

  always_ff @(posedge clk) begin
    reinit_seq <= close_seq;
  end

  // last closed window, written with the state so that a word's effects share one edge
  always_ff @(posedge clk) begin
    if (!presetn_q) begin
      pilot_power <= '0;
      error_power <= '0;
    end else if (rst_n && close_window) begin
      pilot_power <= close_pilot;
      error_power <= close_error;
    end
  end

  // state after each word, by sequence number
  // Entries reset to unlocked, so the first K_FLAG words after rst_n read 0 without a word count.
  logic [HIST_DEPTH-1:0] history;
  logic [HIST_IDX_W-1:0] close_index;
  logic [HIST_IDX_W-1:0] flag_index;
  logic [HIST_IDX_W-1:0] slip_index;

  always_comb begin
    close_index = close_seq[HIST_IDX_W-1:0];
    flag_index  = flag_seq[HIST_IDX_W-1:0] - HIST_IDX_W'(K_FLAG);
    slip_index  = slip_seq[HIST_IDX_W-1:0] - HIST_IDX_W'(K_FLAG);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else if (close_valid) begin
      history[close_index] <= locked_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_flag <= 1'b0;
    end else begin
      lock_flag <= history[flag_index];
    end
  end

  assign slip_locked = history[slip_index];
endmodule
