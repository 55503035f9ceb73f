module trg_pilot_est_slope
  import trg_pkg::*;
#(
    parameter  int LANES = 256,
    localparam int NSLOT = nslot(LANES),
    localparam int NPOL  = 2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // word at the estimate stage
    input  logic                                         valid,
    input  logic                                         restart,
    input  logic      [  SEQ_W-1:0]                      seq,
    input  word_cfg_t                                    cfg,
    input  logic      [  NSLOT-1:0]                      est_valid,
    input  logic      [   NPOL-1:0][NSLOT-1:0][PH_W-1:0] psi,
    // same word two stages later
    output logic                                         slope_valid,
    output logic      [  SEQ_W-1:0]                      slope_seq,
    output word_cfg_t                                    slope_cfg,
    output logic      [SLOPE_W-1:0]                      slope_err
);
  localparam int LANES_LOG2 = $clog2(LANES);
  localparam int SPACINGS = 3;
  localparam int MIN_SPACING_LOG2 = 5;
  localparam int DIFF_W = PH_W + 1;
  localparam int SHIFT_W = 3;
  localparam int TERMS = NPOL * NSLOT;
  localparam int LEVELS = $clog2(TERMS);
  localparam int WRAPS_W = LEVELS + 2;
  localparam int SLOT_W = (NSLOT > 1) ? $clog2(NSLOT) : 1;

  // differences per word: LANES / S, or one when the word is shorter than S
  function automatic int steps_per_word(int spacing_bits);
    return (LANES >> spacing_bits) > 0 ? (LANES >> spacing_bits) : 1;
  endfunction

  function automatic logic [SPACINGS-1:0][NSLOT-1:0] cover_table();
    logic [SPACINGS-1:0][NSLOT-1:0] masks;
    for (int s = 0; s < SPACINGS; s++) begin
      for (int k = 0; k < NSLOT; k++) begin
        masks[s][k] = k < steps_per_word(s + MIN_SPACING_LOG2);
      end
    end
    return masks;
  endfunction

  function automatic logic [SPACINGS-1:0][SLOT_W-1:0] last_table();
    logic [SPACINGS-1:0][SLOT_W-1:0] slots;
    for (int s = 0; s < SPACINGS; s++) begin
      slots[s] = SLOT_W'(steps_per_word(s + MIN_SPACING_LOG2) - 1);
    end
    return slots;
  endfunction

  // err = (D_X + D_Y) << (11 - log2(SPAN))
  function automatic logic [SPACINGS-1:0][SHIFT_W-1:0] shift_table();
    logic [SPACINGS-1:0][SHIFT_W-1:0] shifts;
    int span_bits;
    for (int s = 0; s < SPACINGS; s++) begin
      span_bits = (LANES_LOG2 > s + MIN_SPACING_LOG2) ? LANES_LOG2 : s + MIN_SPACING_LOG2;
      shifts[s] = SHIFT_W'(PH_W - 1 - span_bits);
    end
    return shifts;
  endfunction

  localparam logic [SPACINGS-1:0][NSLOT-1:0] COVER = cover_table();
  localparam logic [SPACINGS-1:0][SLOT_W-1:0] LAST = last_table();
  localparam logic [SPACINGS-1:0][SHIFT_W-1:0] SHIFT = shift_table();

  logic [1:0] spacing_index;

  always_comb begin
    case (cfg.spacing)
      SPACING_32: spacing_index = 2'd0;
      SPACING_64: spacing_index = 2'd1;
      default:    spacing_index = 2'd2;
    endcase
  end

  // last estimate of the segment so far
  logic                      last_valid;
  logic [NPOL-1:0][PH_W-1:0] last_psi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_psi   <= '0;
    end else if (valid) begin
      if (|est_valid) begin
        last_valid <= 1'b1;
        for (int k = 0; k < NSLOT; k++) begin
          if (est_valid[k]) begin
            last_psi <= {psi[1][k], psi[0][k]};
          end
        end
      end else if (restart) begin
        last_valid <= 1'b0;
      end
    end
  end

  // raw differences and their wraps
  logic [NSLOT-1:0] prev_valid;
  logic [NPOL-1:0][NSLOT-1:0][PH_W-1:0] prev_psi;
  logic [NSLOT-1:0] step_valid;
  logic signed [DIFF_W-1:0] raw_diff[NPOL][NSLOT];
  logic [NPOL-1:0][NSLOT-1:0] wrap_up;
  logic [NPOL-1:0][NSLOT-1:0] wrap_down;
  logic signed [DIFF_W-1:0] span_diff[NPOL];

  always_comb begin
    prev_valid[0] = last_valid;
    for (int p = 0; p < NPOL; p++) begin
      prev_psi[p][0] = last_psi[p];
    end
    for (int k = 1; k < NSLOT; k++) begin
      prev_valid[k] = est_valid[k-1];
      for (int p = 0; p < NPOL; p++) begin
        prev_psi[p][k] = psi[p][k-1];
      end
    end
    step_valid = est_valid & prev_valid;

    for (int p = 0; p < NPOL; p++) begin
      for (int k = 0; k < NSLOT; k++) begin
        raw_diff[p][k]  = DIFF_W'($signed(psi[p][k])) - DIFF_W'($signed(prev_psi[p][k]));
        wrap_up[p][k]   = !raw_diff[p][k][DIFF_W-1] & raw_diff[p][k][DIFF_W-2];
        wrap_down[p][k] = raw_diff[p][k][DIFF_W-1] & !raw_diff[p][k][DIFF_W-2];
      end
      span_diff[p] = DIFF_W'($signed(psi[p][LAST[spacing_index]])) - DIFF_W'($signed(last_psi[p]));
    end
  end

  // The wrapped differences of a covered word telescope, so only the span from the previous
  // estimate to the last one and the number of wraps each way are carried to the sum.
  logic                                 valid_diff;
  logic        [  SEQ_W-1:0]            seq_diff;
  word_cfg_t                            cfg_diff;
  logic                                 covered_diff;
  logic        [SHIFT_W-1:0]            shift_diff;
  logic signed [ DIFF_W-1:0]            span_diff_q  [NPOL];
  logic        [   NPOL-1:0][NSLOT-1:0] wrap_up_q;
  logic        [   NPOL-1:0][NSLOT-1:0] wrap_down_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_diff <= 1'b0;
    end else begin
      valid_diff <= valid;
    end
  end

  always_ff @(posedge clk) begin
    seq_diff     <= seq;
    cfg_diff     <= cfg;
    covered_diff <= step_valid == COVER[spacing_index];
    shift_diff   <= SHIFT[spacing_index];
    span_diff_q  <= span_diff;
    for (int p = 0; p < NPOL; p++) begin
      wrap_up_q[p]   <= wrap_up[p] & COVER[spacing_index];
      wrap_down_q[p] <= wrap_down[p] & COVER[spacing_index];
    end
  end

  // net wrap count, balanced tree
  logic signed [WRAPS_W-1:0] wrap_tree[LEVELS+1][TERMS];
  logic signed [SLOPE_W-1:0] diff_sum;

  always_comb begin
    wrap_tree = '{default: '0};
    for (int p = 0; p < NPOL; p++) begin
      for (int k = 0; k < NSLOT; k++) begin
        wrap_tree[0][p*NSLOT+k] = WRAPS_W'(wrap_up_q[p][k]) - WRAPS_W'(wrap_down_q[p][k]);
      end
    end
    for (int l = 0; l < LEVELS; l++) begin
      for (int j = 0; j < (TERMS >> (l + 1)); j++) begin
        wrap_tree[l+1][j] = wrap_tree[l][2*j] + wrap_tree[l][2*j+1];
      end
    end
    // with polarization averaging both polarizations carry the joint phase, so D_X + D_Y = 2D
    diff_sum = SLOPE_W'(span_diff_q[0]) + SLOPE_W'(span_diff_q[1]) -
        (SLOPE_W'(wrap_tree[LEVELS][0]) << PH_W);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slope_valid <= 1'b0;
    end else begin
      slope_valid <= valid_diff;
    end
  end

  always_ff @(posedge clk) begin
    slope_seq <= seq_diff;
    slope_cfg <= cfg_diff;
    slope_err <= covered_diff ? diff_sum << shift_diff : '0;
  end
endmodule
