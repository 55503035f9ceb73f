module trg_nco
  import trg_pkg::*;
#(
    parameter int LANES = 256,
    parameter int INC_W = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // loop output, one record per word in order
    input  logic                       loop_valid,
    // the ring and the fetch use only the low sequence bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SEQ_W-1:0]           loop_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [INC_W-1:0]           loop_value,
    // word at stage 1
    input  logic                       acc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SEQ_W-1:0]           acc_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [LANES-1:0][PH_W-1:0] lane_phase_early,
    // word at the estimate stage
    output logic [LANES-1:0][PH_W-1:0] lane_phase,
    output logic [NCO_W-1:0]           inc
);
  localparam int GROUP = (LANES < 16) ? LANES : 16;
  localparam int GROUPS = LANES / GROUP;
  localparam int INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  // lane scales j * inc with j below GROUP
  localparam int SCALE_W = INC_W + $clog2(GROUP);
  localparam int RING = 32;
  localparam int RING_W = $clog2(RING);
  localparam int AHEAD = 5;
  localparam int FETCH_START = K_FO - AHEAD;
  localparam int COUNT_W = $clog2(FETCH_START + 1);
  localparam int GROUP_STAGES = 4;
  localparam int EST_DELAY = ST_EST - 1 - GROUP_STAGES;
  localparam logic [NCO_W-1:0] HALF = NCO_W'(1) << (NCO_W - PH_W - 1);

  function automatic logic [NCO_W-1:0] scale(logic signed [INC_W-1:0] step,
                                             logic [NCO_W-1:0] factor);
    logic signed [NCO_W-1:0] wide;
    wide = NCO_W'(step);
    return wide * factor;
  endfunction

  // loop output by sequence number
  logic [INC_W-1:0] loop_ring[RING];

  always_ff @(posedge clk) begin
    if (loop_valid) loop_ring[loop_seq[RING_W-1:0]] <= loop_value;
  end

  // increment fetch
  // while word n is at stage 1 the fetch reads L(n + AHEAD - K_FO), which the
  // loop wrote at least four clocks earlier. the first K_FO words after a reset
  // take 0, found by a saturating count because the sequence number wraps.
  logic [COUNT_W-1:0] accepted;
  logic               fetch_enable;
  logic [ RING_W-1:0] fetch_slot;
  logic [  INC_W-1:0] inc_fetch;

  assign fetch_enable = (accepted == COUNT_W'(FETCH_START));
  assign fetch_slot = acc_seq[RING_W-1:0] - RING_W'(FETCH_START);
  assign inc_fetch = fetch_enable ? loop_ring[fetch_slot] : '0;

  // with n the next word to reach stage 1, inc_queue[k] = inc(n + k),
  // base_next = base(n) + HALF and scale_next[j] = j * inc(n + 2).
  logic [AHEAD-1:0][  INC_W-1:0] inc_queue;
  logic [NCO_W-1:0]              base_next;
  logic [GROUP-1:0][SCALE_W-1:0] scale_next;
  logic [INC_W-1:0]              inc_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted   <= '0;
      inc_queue  <= '0;
      base_next  <= HALF;
      scale_next <= '0;
      inc_last   <= '0;
    end else if (acc_valid) begin
      if (!fetch_enable) accepted <= accepted + 1'b1;
      inc_queue <= {inc_fetch, inc_queue[AHEAD-1:1]};
      base_next <= base_next + scale(inc_queue[0], NCO_W'(LANES));
      for (int lane = 0; lane < GROUP; lane++) begin
        scale_next[lane] <= SCALE_W'(scale(inc_queue[3], NCO_W'(lane)));
      end
      inc_last <= inc_queue[0];
    end
  end

  // increment of the last word, one edge after it leaves stage 1
  assign inc = NCO_W'($signed(inc_last));

  // base and increment carried to the estimate stage
  logic [NCO_W-1:0]              est_base;
  logic [INC_W-1:0]              est_inc;
  logic [INC_W-1:0]              est_inc_held;
  logic [GROUP-1:0][SCALE_W-1:0] est_scale;

  trg_delay #(
      .W    (NCO_W + INC_W),
      .DEPTH(EST_DELAY)
  ) u_est_delay (
      .clk (clk),
      .din ({base_next, inc_queue[0]}),
      .dout({est_base, est_inc})
  );

  always_ff @(posedge clk) begin
    est_inc_held <= est_inc;
    for (int lane = 0; lane < GROUP; lane++) begin
      est_scale[lane] <= SCALE_W'(scale(est_inc_held, NCO_W'(lane)));
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    trg_fo_lanes #(
        .LANES  (LANES),
        .GROUP  (GROUP),
        .INC_W  (INC_W),
        .SCALE_W(SCALE_W)
    ) u_lanes (
        .clk           (clk),
        .rst_n         (rst_n),
        .group_index   (INDEX_W'(group)),
        .acc_valid     (acc_valid),
        .inc_ahead_next(inc_queue[AHEAD-1]),
        .scale_next    (scale_next),
        .phase_early   (lane_phase_early[group*GROUP+:GROUP]),
        .est_base      (est_base),
        .est_inc       (est_inc),
        .est_scale     (est_scale),
        .lane_phase    (lane_phase[group*GROUP+:GROUP])
    );
  end
endmodule
