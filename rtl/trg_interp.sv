module trg_interp
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic             clk,
    input logic             rst_n,
          trg_word_if.snk   raw,
          trg_est_if.interp est,
          trg_nco_if.interp nco,
          trg_word_if.src   coarse
);
  localparam int NSLOT = nslot(LANES);
  localparam int LOOK = la_interp(LANES);
  localparam int DEPTH = st_coarse(LANES) - ST_EST;
  localparam int GROUP = (LANES < 16) ? LANES : 16;
  localparam int NGROUP = LANES / GROUP;
  // estimate intervals that can touch one word, and their end points
  localparam int NSPAN = (LANES + 30) / 32 + 1;
  localparam int NGRID = NSPAN + 1;
  localparam int POS_W = 12;
  localparam int EST_POS_W = 10;
  localparam int GRID_W = 7;

  typedef struct packed {
    logic                            restart;
    logic                            framed;
    logic                            cut_after;
    logic                            blind;
    spacing_e                        spacing;
    logic [GRID_W-1:0]               grid_offset;
    logic [1:0][NSLOT-1:0]           est_valid;
    logic [1:0][NSLOT-1:0][PH_W-1:0] psi;
    logic [NSLOT-1:0][EST_POS_W-1:0] est_pos;
  } look_t;

  // symbol position modulo the largest spacing
  logic [GRID_W-1:0] next_position;
  logic [GRID_W-1:0] word_position;

  assign word_position = raw.sof ? '0 : next_position;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_position <= '0;
    end else if (raw.valid) begin
      next_position <= word_position + GRID_W'(LANES % 128);
    end
  end

  // distance from the last estimate position at or before lane 0 to lane 0
  function automatic logic [GRID_W-1:0] grid_offset(logic [GRID_W-1:0] position, spacing_e spacing,
                                                    logic [GRID_W-1:0] offset);
    logic [GRID_W-1:0] mask;
    logic [GRID_W-1:0] half;
    mask = GRID_W'((1 << spacing_log2(spacing)) - 1);
    half = GRID_W'(1 << (spacing_log2(spacing) - 1));
    return (position - offset_eff(offset, spacing) + half) & mask;
  endfunction

  function automatic spacing_e spacing_used(spacing_e spacing);
    return (spacing == SPACING_RSVD) ? SPACING_128 : spacing;
  endfunction

  // look-ahead words, index 0 at the input and LOOK the word in process
  look_t look_in;
  look_t [LOOK:1] look_reg;
  logic [LOOK:1] look_reg_valid;
  look_t [LOOK:0] look;
  logic [LOOK:0] look_valid;

  assign look_in = '{
          restart: raw.restart,
          framed: raw.framed,
          cut_after: raw.cut_after,
          blind: est_eff(raw.cfg.est) == EST_BLIND,
          spacing: spacing_used(raw.cfg.spacing),
          grid_offset: grid_offset(word_position, raw.cfg.spacing, raw.cfg.offset),
          est_valid: est.est_valid,
          psi: est.psi,
          est_pos: est.est_pos
      };
  assign look = {look_reg, look_in};
  assign look_valid = {look_reg_valid, raw.valid};

  always_ff @(posedge clk) begin
    for (int c = 1; c <= LOOK; c++) look_reg[c] <= look[c-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_reg_valid <= '0;
    end else begin
      for (int c = 1; c <= LOOK; c++) look_reg_valid[c] <= look_valid[c-1];
    end
  end

  // estimate positions of the word in process, relative to lane 0 of look-ahead word d
  function automatic logic [POS_W-1:0] grid_target(int d, int j, spacing_e spacing,
                                                   logic [GRID_W-1:0] offset);
    int step;
    case (spacing)
      SPACING_32: step = 32;
      SPACING_64: step = 64;
      default: step = 128;
    endcase
    return POS_W'(j * step - d * LANES) - POS_W'(offset);
  endfunction

  logic [LOOK:0][NGRID-1:0][POS_W-1:0] target;

  always_ff @(posedge clk) begin
    for (int d = 0; d <= LOOK; d++) begin
      for (int j = 0; j < NGRID; j++) begin
        target[d][j] <= grid_target(d, j, look[LOOK-1].spacing, look[LOOK-1].grid_offset);
      end
    end
  end

  // visible look-ahead
  // Word d is visible while no word before it has a gap after it. The run is
  // a parallel prefix AND, because a chain of one gate per word misses the
  // clock at LANES = 4 (64 look-ahead words).
  logic [LOOK-1:0] open_run;
  logic [  LOOK:0] visible;

  always_comb begin
    for (int d = 0; d < LOOK; d++) open_run[d] = ~look[LOOK-d].cut_after;
    for (int step = 1; step < LOOK; step *= 2) begin
      // d counts down so that every step reads the flags of the step before
      for (int d = LOOK - 1; d >= step; d--) begin
        open_run[d] = open_run[d] & open_run[d-step];
      end
    end
  end

  assign visible = {open_run, 1'b1};

  // estimates on the grid of the word in process
  // Every grid point is a flat OR over all look-ahead slots. Written as an
  // accumulation it maps to a chain of (LOOK + 1) * NSLOT gates, which at
  // LANES = 4 is 65 deep.
  localparam int NCAND = (LOOK + 1) * NSLOT;

  logic [1:0][NGRID-1:0] grid_valid;
  logic [1:0][NGRID-1:0][PH_W-1:0] grid_psi;

  for (genvar p = 0; p < 2; p++) begin : g_grid_pol
    for (genvar j = 0; j < NGRID; j++) begin : g_grid_point
      logic [NCAND-1:0] hit;
      logic [PH_W-1:0][NCAND-1:0] hit_bit;

      always_comb begin
        for (int d = 0; d <= LOOK; d++) begin
          for (int s = 0; s < NSLOT; s++) begin
            hit[d*NSLOT+s] = visible[d] && look[LOOK-d].est_valid[p][s] &&
                ({{(POS_W - EST_POS_W) {look[LOOK-d].est_pos[s][EST_POS_W-1]}}, look[LOOK-d].est_pos[s]} == target[d][j]);
            for (int b = 0; b < PH_W; b++) begin
              hit_bit[b][d*NSLOT+s] = hit[d*NSLOT+s] & look[LOOK-d].psi[p][s][b];
            end
          end
        end
      end

      assign grid_valid[p][j] = |hit;

      for (genvar b = 0; b < PH_W; b++) begin : g_bit
        assign grid_psi[p][j][b] = |hit_bit[b];
      end
    end
  end

  // context from earlier words
  logic [1:0] context_valid;
  logic [1:0][PH_W-1:0] context_psi;
  logic [1:0] own_valid;
  logic [1:0][PH_W-1:0] own_last;

  always_comb begin
    own_valid = '0;
    own_last  = '0;
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < NSLOT; s++) begin
        if (look[LOOK].est_valid[p][s]) begin
          own_valid[p] = 1'b1;
          own_last[p]  = look[LOOK].psi[p][s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_valid <= '0;
      context_psi   <= '0;
    end else if (look_valid[LOOK]) begin
      for (int p = 0; p < 2; p++) begin
        if (own_valid[p]) begin
          context_valid[p] <= 1'b1;
          context_psi[p]   <= own_last[p];
        end else if (look[LOOK].restart) begin
          context_valid[p] <= 1'b0;
        end
      end
    end
  end

  // left and right estimate of every interval
  // one-sided and empty intervals carry a zero difference, so every lane uses the same formula
  logic [1:0][NSPAN-1:0][PH_W-1:0] span_base;
  logic [1:0][NSPAN-1:0][PH_W-1:0] span_diff;

  always_comb begin
    span_base = '0;
    span_diff = '0;
    for (int p = 0; p < 2; p++) begin
      logic [NSPAN-1:0] left_valid;
      logic [NSPAN-1:0][PH_W-1:0] left_psi;
      logic [NSPAN-1:0] right_valid;
      logic [NSPAN-1:0][PH_W-1:0] right_psi;
      logic carry_valid;
      logic [PH_W-1:0] carry_psi;

      // the context lies at or before grid point 0, so it only stands in for a missing left end
      carry_valid = context_valid[p] & ~look[LOOK].restart;
      carry_psi   = context_psi[p];
      for (int j = 0; j < NSPAN; j++) begin
        if (grid_valid[p][j]) begin
          carry_valid = 1'b1;
          carry_psi   = grid_psi[p][j];
        end
        left_valid[j] = carry_valid;
        left_psi[j]   = carry_psi;
      end

      carry_valid = 1'b0;
      carry_psi   = '0;
      for (int j = NSPAN - 1; j >= 0; j--) begin
        if (grid_valid[p][j+1]) begin
          carry_valid = 1'b1;
          carry_psi   = grid_psi[p][j+1];
        end
        right_valid[j] = carry_valid;
        right_psi[j]   = carry_psi;
      end

      if (look[LOOK].framed && !look[LOOK].blind) begin
        for (int j = 0; j < NSPAN; j++) begin
          if (left_valid[j]) begin
            span_base[p][j] = left_psi[j];
            if (right_valid[j]) span_diff[p][j] = right_psi[j] - left_psi[j];
          end else if (right_valid[j]) begin
            span_base[p][j] = right_psi[j];
          end
        end
      end
    end
  end

  // The intervals are registered before they fan out to every group, because
  // that broadcast crosses the whole word and needs a stage of its own.
  logic [1:0][NSPAN-1:0][PH_W-1:0] span_base_q;
  logic [1:0][NSPAN-1:0][PH_W-1:0] span_diff_q;

  always_ff @(posedge clk) begin
    span_base_q <= span_base;
    span_diff_q <= span_diff;
  end

  // lane groups
  localparam int LANE_W = 9;

  logic [1:0][LANES-1:0][2*CSYM_W-1:0] coarse_sym;

  for (genvar g = 0; g < NGROUP; g++) begin : g_group
    logic [1:0][GROUP-1:0][ 2*SYM_W-1:0] group_raw;
    logic [1:0][GROUP-1:0][2*CSYM_W-1:0] group_coarse;

    for (genvar p = 0; p < 2; p++) begin : g_pol
      assign group_raw[p] = raw.sym[p][g*GROUP+:GROUP];
      assign coarse_sym[p][g*GROUP+:GROUP] = group_coarse[p];
    end

    trg_interp_group #(
        .LANES(LANES),
        .GROUP(GROUP),
        .NSPAN(NSPAN)
    ) u_group (
        .clk        (clk),
        .raw_sym    (group_raw),
        .lane_phase (nco.lane_phase[g*GROUP+:GROUP]),
        .first_lane (LANE_W'(g * GROUP)),
        .spacing    (look[LOOK].spacing),
        .grid_offset(look[LOOK].grid_offset),
        .span_base  (span_base_q),
        .span_diff  (span_diff_q),
        .coarse_sym (group_coarse)
    );
  end

  assign coarse.sym = coarse_sym;

  // the estimate word tag is for the bound checker, and pmag is taken from the estimate port
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{est.valid, est.seq, raw.pmag};
  // verilator lint_on UNUSEDSIGNAL

  // word fields
  trg_valid_delay #(
      .DEPTH(DEPTH)
  ) u_valid_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (raw.valid),
      .dout (coarse.valid)
  );

  localparam int CFG_W = $bits(word_cfg_t);
  localparam int FIELD_W = 4 + SEQ_W + CFG_W + LANES + 2 * NSLOT * 2 + 2 * NSLOT * MAG_W;

  logic [FIELD_W-1:0] field_in;
  logic [FIELD_W-1:0] field_out;

  assign field_in = {
    raw.sof, raw.framed, raw.restart, raw.cut_after, raw.seq, raw.cfg, raw.pilot, raw.pval, est.pmag
  };

  trg_delay #(
      .W    (FIELD_W),
      .DEPTH(DEPTH)
  ) u_field_delay (
      .clk (clk),
      .din (field_in),
      .dout(field_out)
  );

  assign {
    coarse.sof,
    coarse.framed,
    coarse.restart,
    coarse.cut_after,
    coarse.seq,
    coarse.cfg,
    coarse.pilot,
    coarse.pval,
    coarse.pmag
  } = field_out;
endmodule
