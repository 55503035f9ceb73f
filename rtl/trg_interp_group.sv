module trg_interp_group
  import trg_pkg::*;
#(
    parameter  int LANES  = 256,
    parameter  int GROUP  = 16,
    parameter  int NSPAN  = 9,
    localparam int GRID_W = 7,
    localparam int LANE_W = 9
) (
    input  logic                                           clk,
    input  logic     [       1:0][GROUP-1:0][ 2*SYM_W-1:0] raw_sym,
    input  logic     [ GROUP-1:0][ PH_W-1:0]               lane_phase,
    input  logic     [LANE_W-1:0]                          first_lane,
    input  spacing_e                                       spacing,
    input  logic     [GRID_W-1:0]                          grid_offset,
    input  logic     [       1:0][NSPAN-1:0][    PH_W-1:0] span_base,
    input  logic     [       1:0][NSPAN-1:0][    PH_W-1:0] span_diff,
    output logic     [       1:0][GROUP-1:0][2*CSYM_W-1:0] coarse_sym
);
  localparam int LOOK = la_interp(LANES);
  localparam int FRAC_W = 7;
  localparam int SPAN_W = 4;
  localparam logic [FRAC_W-1:0] HALF = 1 << (FRAC_W - 1);
  localparam int SUM_W = PH_W + FRAC_W;
  localparam int PROD_W = SYM_W + CS_W;

  // payload delays
  logic [1:0][GROUP-1:0][2*SYM_W-1:0] sym_late;
  logic [GROUP-1:0][PH_W-1:0] nco_late;

  trg_delay #(
      .W    (2 * GROUP * 2 * SYM_W),
      .DEPTH(LOOK + 3)
  ) u_sym_delay (
      .clk (clk),
      .din (raw_sym),
      .dout(sym_late)
  );

  trg_delay #(
      .W    (GROUP * PH_W),
      .DEPTH(LOOK)
  ) u_nco_delay (
      .clk (clk),
      .din (lane_phase),
      .dout(nco_late)
  );

  // a group of at most 16 lanes meets two intervals at most, because the spacing is 32 or more
  logic [LANE_W-1:0] group_position;
  logic [SPAN_W-1:0] first_span;
  logic [1:0][NSPAN-1:0] pick_span;
  logic [GROUP-1:0] pick_upper;
  logic [GROUP-1:0][FRAC_W-1:0] pick_frac;

  assign group_position = first_lane + LANE_W'(grid_offset);

  always_comb begin
    case (spacing)
      SPACING_32: first_span = SPAN_W'(group_position >> 5);
      SPACING_64: first_span = SPAN_W'(group_position >> 6);
      default: first_span = SPAN_W'(group_position >> 7);
    endcase
  end

  always_comb begin
    for (int j = 0; j < NSPAN; j++) begin
      pick_span[0][j] = first_span == SPAN_W'(j);
      pick_span[1][j] = first_span + 1'b1 == SPAN_W'(j);
    end
  end

  // lane offset in the interval, scaled to 1/128 of the spacing
  always_comb begin
    for (int l = 0; l < GROUP; l++) begin
      logic [GRID_W:0] lane_position;
      lane_position = (GRID_W + 1)'(group_position) + (GRID_W + 1)'(l);
      case (spacing)
        SPACING_32: begin
          pick_upper[l] = lane_position[5] != group_position[5];
          pick_frac[l]  = {lane_position[4:0], 2'b00};
        end
        SPACING_64: begin
          pick_upper[l] = lane_position[6] != group_position[6];
          pick_frac[l]  = {lane_position[5:0], 1'b0};
        end
        default: begin
          pick_upper[l] = lane_position[7] != group_position[7];
          pick_frac[l]  = lane_position[FRAC_W-1:0];
        end
      endcase
    end
  end

  logic [1:0][NSPAN-1:0] group_span;
  logic [GROUP-1:0] lane_upper;
  logic [GROUP-1:0][FRAC_W-1:0] lane_frac;
  logic [GROUP-1:0][PH_W-1:0] lane_nco;

  always_ff @(posedge clk) begin
    group_span <= pick_span;
    lane_upper <= pick_upper;
    lane_frac  <= pick_frac;
    lane_nco   <= nco_late;
  end

  // The intervals arrive one clock after the grid offset, from a register in
  // the parent, so the selection is registered and applied to them here.
  logic [1:0][1:0][PH_W-1:0] group_base;
  logic [1:0][1:0][PH_W-1:0] group_diff;

  always_comb begin
    group_base = '0;
    group_diff = '0;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < NSPAN; j++) begin
          group_base[p][k] |= group_span[k][j] ? span_base[p][j] : '0;
          group_diff[p][k] |= group_span[k][j] ? span_diff[p][j] : '0;
        end
      end
    end
  end

  // interpolation and phase add
  logic [1:0][GROUP-1:0][PH_W-1:0] phase_next;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < GROUP; l++) begin
        logic [PH_W-1:0] base;
        logic signed [PH_W-1:0] diff;
        logic signed [SUM_W-1:0] product;
        logic [SUM_W-1:0] sum;
        base = lane_upper[l] ? group_base[p][1] : group_base[p][0];
        diff = lane_upper[l] ? group_diff[p][1] : group_diff[p][0];
        product = $signed({1'b0, lane_frac[l]}) * diff;
        // base and nco sit above the fraction, and bit 6 rounds half up
        sum = product + {base, HALF} + {lane_nco[l], FRAC_W'(0)};
        phase_next[p][l] = PH_W'(sum >> FRAC_W);
      end
    end
  end

  logic [1:0][GROUP-1:0][PH_W-1:0] phase;

  always_ff @(posedge clk) begin
    phase <= phase_next;
  end

  // sine and cosine
  logic [1:0][GROUP-1:0][CS_W-1:0] cos_next;
  logic [1:0][GROUP-1:0][CS_W-1:0] sin_next;

  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar l = 0; l < GROUP; l++) begin : g_lane
      trg_sincos u_sincos (
          .phase  (phase[p][l]),
          .cos_out(cos_next[p][l]),
          .sin_out(sin_next[p][l])
      );
    end
  end

  logic [1:0][GROUP-1:0][CS_W-1:0] cos_value;
  logic [1:0][GROUP-1:0][CS_W-1:0] sin_value;

  always_ff @(posedge clk) begin
    cos_value <= cos_next;
    sin_value <= sin_next;
  end

  // derotation products
  // ic + qs = i (c - s) + s (i + q) and qc - is = i (c - s) + c (q - i)
  localparam int PAIR_W = SYM_W + 1;
  localparam int COEF_W = CS_W + 1;

  logic [1:0][GROUP-1:0][PROD_W-1:0] prod_diff_next;
  logic [1:0][GROUP-1:0][PROD_W-1:0] prod_sin_next;
  logic [1:0][GROUP-1:0][PROD_W-1:0] prod_cos_next;

  // every product stays inside PROD_W bits, so the top bit of the full width only repeats the sign
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [PROD_W-1:0] product(logic signed [PAIR_W-1:0] sym,
                                                logic signed [COEF_W-1:0] coef);
    logic signed [PAIR_W+COEF_W-1:0] full;
    full = sym * coef;
    return full[PROD_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < GROUP; l++) begin
        logic signed [PAIR_W-1:0] sym_i;
        logic signed [PAIR_W-1:0] sym_q;
        logic signed [COEF_W-1:0] cos_wide;
        logic signed [COEF_W-1:0] sin_wide;
        sym_i = PAIR_W'($signed(sym_late[p][l][SYM_W-1:0]));
        sym_q = PAIR_W'($signed(sym_late[p][l][2*SYM_W-1:SYM_W]));
        cos_wide = COEF_W'($signed(cos_value[p][l]));
        sin_wide = COEF_W'($signed(sin_value[p][l]));
        prod_diff_next[p][l] = product(sym_i, cos_wide - sin_wide);
        prod_sin_next[p][l] = product(sym_i + sym_q, sin_wide);
        prod_cos_next[p][l] = product(sym_q - sym_i, cos_wide);
      end
    end
  end

  logic [1:0][GROUP-1:0][PROD_W-1:0] prod_diff;
  logic [1:0][GROUP-1:0][PROD_W-1:0] prod_sin;
  logic [1:0][GROUP-1:0][PROD_W-1:0] prod_cos;

  always_ff @(posedge clk) begin
    prod_diff <= prod_diff_next;
    prod_sin  <= prod_sin_next;
    prod_cos  <= prod_cos_next;
  end

  // sum, round and saturate
  function automatic logic [CSYM_W-1:0] round_sat(logic signed [PROD_W:0] value);
    logic signed [PROD_W:0] rounded;
    rounded = (value + (PROD_W + 1)'(128)) >>> 8;
    if (rounded > (PROD_W + 1)'(2 ** (CSYM_W - 1) - 1)) return CSYM_W'(2 ** (CSYM_W - 1) - 1);
    if (rounded < -(PROD_W + 1)'(2 ** (CSYM_W - 1))) return CSYM_W'(2 ** (CSYM_W - 1));
    return rounded[CSYM_W-1:0];
  endfunction

  logic [1:0][GROUP-1:0][2*CSYM_W-1:0] coarse_next;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < GROUP; l++) begin
        logic signed [PROD_W:0] sum_i;
        logic signed [PROD_W:0] sum_q;
        sum_i = (PROD_W + 1)'($signed(prod_diff[p][l])) + (PROD_W + 1)'($signed(prod_sin[p][l]));
        sum_q = (PROD_W + 1)'($signed(prod_diff[p][l])) + (PROD_W + 1)'($signed(prod_cos[p][l]));
        coarse_next[p][l][CSYM_W-1:0] = round_sat(sum_i);
        coarse_next[p][l][2*CSYM_W-1:CSYM_W] = round_sat(sum_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    coarse_sym <= coarse_next;
  end
endmodule
