module trg_pilot_est
  import trg_pkg::*;
#(
    parameter int LANES = 256
) (
    input logic            clk,
    input logic            rst_n,
          trg_pilot_if.snk pilots,
          trg_est_if.src   est
);
  localparam int NSLOT = nslot(LANES);
  localparam int NPOL = 2;
  localparam int ROT_W = SYM_W + CS_W;
  localparam int PROD_W = ROT_W + 1;
  localparam int PAIR_W = PROD_W + 1;
  localparam int JOINT_W = PAIR_W + 1;
  localparam int VEC_W = 16;
  localparam int VEC_SHIFT = JOINT_W - VEC_W;
  localparam int ABS_W = PROD_W + 1;
  localparam int MAG_SHIFT = 8;
  localparam int POS_W = 10;
  localparam int ST_PROD = ST_SLOT + 2;
  localparam int ST_PAIR = ST_PROD + 1;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    word_cfg_t        cfg;
    logic             restart;
  } meta_t;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [JOINT_W-1:0] joint_t;

  // word flags and pilot lanes
  meta_t                        meta_slot;
  meta_t                        meta_prod;
  meta_t                        meta_est;
  logic                         valid_prod;
  logic                         valid_est;
  logic  [NSLOT-1:0]            live_slot;
  logic  [NSLOT-1:0]            live_prod;
  logic  [POS_W-1:0]            half_spacing;
  logic  [NSLOT-1:0][POS_W-1:0] pos_slot;
  logic  [NSLOT-1:0][POS_W-1:0] pos_est;

  // estimates look back only, so the cut flag has no use here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         cut_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cut_unused = pilots.cut_after;
  assign meta_slot.seq = pilots.seq;
  assign meta_slot.cfg = pilots.cfg;
  assign meta_slot.restart = pilots.restart;
  assign live_slot = pilots.slot_valid & {NSLOT{pilots.valid & pilots.framed}};

  always_comb begin
    case (pilots.cfg.spacing)
      SPACING_32: half_spacing = POS_W'(16);
      SPACING_64: half_spacing = POS_W'(32);
      default:    half_spacing = POS_W'(64);
    endcase
    for (int k = 0; k < NSLOT; k++) begin
      pos_slot[k] = POS_W'(pilots.lane[k]) - half_spacing;
    end
  end

  trg_valid_delay #(
      .DEPTH(ST_PROD - ST_SLOT)
  ) u_valid_prod (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (pilots.valid),
      .dout (valid_prod)
  );

  trg_valid_delay #(
      .DEPTH(ST_EST - ST_PROD)
  ) u_valid_est (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (valid_prod),
      .dout (valid_est)
  );

  trg_delay #(
      .W    ($bits(meta_t)),
      .DEPTH(ST_PROD - ST_SLOT)
  ) u_meta_prod (
      .clk (clk),
      .din (meta_slot),
      .dout(meta_prod)
  );

  trg_delay #(
      .W    ($bits(meta_t)),
      .DEPTH(ST_EST - ST_PROD)
  ) u_meta_est (
      .clk (clk),
      .din (meta_prod),
      .dout(meta_est)
  );

  trg_delay #(
      .W    (NSLOT),
      .DEPTH(ST_PROD - ST_SLOT)
  ) u_live_prod (
      .clk (clk),
      .din (live_slot),
      .dout(live_prod)
  );

  trg_delay #(
      .W    (NSLOT * POS_W),
      .DEPTH(ST_EST - ST_SLOT)
  ) u_pos_est (
      .clk (clk),
      .din (pos_slot),
      .dout(pos_est)
  );

  // pilot products
  prod_t prod_i[NPOL][NSLOT];
  prod_t prod_q[NPOL][NSLOT];

  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    for (genvar k = 0; k < NSLOT; k++) begin : g_slot
      trg_pilot_est_product u_product (
          .clk      (clk),
          .rx       (pilots.rx[p][k]),
          .code     (pilots.pval[p][k]),
          .cos_theta(pilots.cos_theta[k]),
          .sin_theta(pilots.sin_theta[k]),
          .prod_i   (prod_i[p][k]),
          .prod_q   (prod_q[p][k])
      );
    end
  end

  // last pilot product of the segment so far
  logic  last_valid;
  prod_t last_i     [NPOL];
  prod_t last_q     [NPOL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_i     <= '{default: '0};
      last_q     <= '{default: '0};
    end else if (valid_prod) begin
      if (|live_prod) begin
        last_valid <= 1'b1;
        for (int k = 0; k < NSLOT; k++) begin
          if (live_prod[k]) begin
            last_i <= '{prod_i[0][k], prod_i[1][k]};
            last_q <= '{prod_q[0][k], prod_q[1][k]};
          end
        end
      end else if (meta_prod.restart) begin
        last_valid <= 1'b0;
      end
    end
  end

  // pair sums, polarization averaging and pilot magnitude
  logic        [ NSLOT-1:0] prev_valid;
  prod_t                    prev_i     [ NPOL] [NSLOT];
  prod_t                    prev_q     [ NPOL] [NSLOT];
  logic signed [PAIR_W-1:0] pair_i     [ NPOL] [NSLOT];
  logic signed [PAIR_W-1:0] pair_q     [ NPOL] [NSLOT];
  joint_t                   joint_i    [NSLOT];
  joint_t                   joint_q    [NSLOT];
  joint_t                   sum_i      [ NPOL] [NSLOT];
  joint_t                   sum_q      [ NPOL] [NSLOT];
  logic        [ ABS_W-1:0] abs_sum    [ NPOL] [NSLOT];
  logic        [ MAG_W-1:0] mag        [ NPOL] [NSLOT];

  always_comb begin
    prev_valid[0] = last_valid & !meta_prod.restart;
    for (int p = 0; p < NPOL; p++) begin
      prev_i[p][0] = last_i[p];
      prev_q[p][0] = last_q[p];
    end
    for (int k = 1; k < NSLOT; k++) begin
      prev_valid[k] = live_prod[k-1];
      for (int p = 0; p < NPOL; p++) begin
        prev_i[p][k] = prod_i[p][k-1];
        prev_q[p][k] = prod_q[p][k-1];
      end
    end

    for (int k = 0; k < NSLOT; k++) begin
      for (int p = 0; p < NPOL; p++) begin
        pair_i[p][k] = PAIR_W'(prev_i[p][k]) + PAIR_W'(prod_i[p][k]);
        pair_q[p][k] = PAIR_W'(prev_q[p][k]) + PAIR_W'(prod_q[p][k]);
      end
      joint_i[k] = JOINT_W'(pair_i[0][k]) + JOINT_W'(pair_i[1][k]);
      joint_q[k] = JOINT_W'(pair_q[0][k]) + JOINT_W'(pair_q[1][k]);
      for (int p = 0; p < NPOL; p++) begin
        sum_i[p][k] = meta_prod.cfg.pol_avg ? joint_i[k] : JOINT_W'(pair_i[p][k]);
        sum_q[p][k] = meta_prod.cfg.pol_avg ? joint_q[k] : JOINT_W'(pair_q[p][k]);
      end
    end

    // |zI| + |zQ| as one adder over the inverted negative terms
    for (int p = 0; p < NPOL; p++) begin
      for (int k = 0; k < NSLOT; k++) begin
        abs_sum[p][k] = ABS_W'(prod_i[p][k] ^ {PROD_W{prod_i[p][k][PROD_W-1]}}) +
            ABS_W'(prod_q[p][k] ^ {PROD_W{prod_q[p][k][PROD_W-1]}}) +
            ABS_W'({prod_i[p][k][PROD_W-1] & prod_q[p][k][PROD_W-1],
                    prod_i[p][k][PROD_W-1] ^ prod_q[p][k][PROD_W-1]});
        mag[p][k] = (abs_sum[p][k] >> MAG_SHIFT) > ABS_W'(MAG_MAX) ? MAG_MAX :
            abs_sum[p][k][MAG_SHIFT+:MAG_W];
      end
    end
  end

  // single-pilot products for the pilot phase, joint with polarization averaging
  joint_t single_i[NPOL][NSLOT];
  joint_t single_q[NPOL][NSLOT];

  always_comb begin
    for (int k = 0; k < NSLOT; k++) begin
      for (int p = 0; p < NPOL; p++) begin
        if (!live_prod[k]) begin
          single_i[p][k] = '0;
          single_q[p][k] = '0;
        end else if (meta_prod.cfg.pol_avg) begin
          single_i[p][k] = JOINT_W'(prod_i[0][k]) + JOINT_W'(prod_i[1][k]);
          single_q[p][k] = JOINT_W'(prod_q[0][k]) + JOINT_W'(prod_q[1][k]);
        end else begin
          single_i[p][k] = JOINT_W'(prod_i[p][k]);
          single_q[p][k] = JOINT_W'(prod_q[p][k]);
        end
      end
    end
  end

  logic        [NSLOT-1:0]                       est_valid_pair;
  logic        [NSLOT-1:0]                       est_valid_est;
  logic signed [VEC_W-1:0]                       vec_i          [NPOL][NSLOT];
  logic signed [VEC_W-1:0]                       vec_q          [NPOL][NSLOT];
  logic signed [VEC_W-1:0]                       single_vec_i   [NPOL][NSLOT];
  logic signed [VEC_W-1:0]                       single_vec_q   [NPOL][NSLOT];
  logic        [ NPOL-1:0][NSLOT-1:0][MAG_W-1:0] mag_pair;
  logic        [ NPOL-1:0][NSLOT-1:0][MAG_W-1:0] mag_est;

  always_ff @(posedge clk) begin
    est_valid_pair <= live_prod & prev_valid;
    for (int p = 0; p < NPOL; p++) begin
      for (int k = 0; k < NSLOT; k++) begin
        vec_i[p][k]    <= sum_i[p][k][JOINT_W-1:VEC_SHIFT];
        vec_q[p][k]    <= sum_q[p][k][JOINT_W-1:VEC_SHIFT];
        single_vec_i[p][k]   <= single_i[p][k][JOINT_W-1:VEC_SHIFT];
        single_vec_q[p][k]   <= single_q[p][k][JOINT_W-1:VEC_SHIFT];
        mag_pair[p][k] <= mag[p][k];
      end
    end
  end

  trg_delay #(
      .W    (NSLOT),
      .DEPTH(ST_EST - ST_PAIR)
  ) u_est_valid (
      .clk (clk),
      .din (est_valid_pair),
      .dout(est_valid_est)
  );

  trg_delay #(
      .W    (NPOL * NSLOT * MAG_W),
      .DEPTH(ST_EST - ST_PAIR)
  ) u_mag_est (
      .clk (clk),
      .din (mag_pair),
      .dout(mag_est)
  );

  // phase extraction of the pair sums and of the single pilots
  logic [NPOL-1:0][NSLOT-1:0][PH_W-1:0] psi_est;
  logic [NPOL-1:0][NSLOT-1:0][PH_W-1:0] pphase_est;

  for (genvar p = 0; p < NPOL; p++) begin : g_pol_phase
    for (genvar k = 0; k < NSLOT; k++) begin : g_slot_phase
      trg_cordic u_cordic (
          .clk  (clk),
          .x_in (vec_i[p][k]),
          .y_in (vec_q[p][k]),
          .phase(psi_est[p][k])
      );

      trg_cordic u_pilot_cordic (
          .clk  (clk),
          .x_in (single_vec_i[p][k]),
          .y_in (single_vec_q[p][k]),
          .phase(pphase_est[p][k])
      );
    end
  end

  // estimates
  logic [NSLOT-1:0] est_live;

  assign est_live = est_valid_est & {NSLOT{valid_est}};

  assign est.valid = valid_est;
  assign est.seq = meta_est.seq;
  assign est.est_valid = {est_live, est_live};
  assign est.psi = psi_est;
  assign est.est_pos = pos_est;
  assign est.pmag = mag_est;
  assign est.pphase = pphase_est;

  // unwrap and slope error
  logic                    slope_valid;
  logic      [  SEQ_W-1:0] slope_seq;
  word_cfg_t               slope_cfg;
  logic      [SLOPE_W-1:0] slope_err;

  trg_pilot_est_slope #(
      .LANES(LANES)
  ) u_slope (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (valid_est),
      .restart    (meta_est.restart),
      .seq        (meta_est.seq),
      .cfg        (meta_est.cfg),
      .est_valid  (est_live),
      .psi        (psi_est),
      .slope_valid(slope_valid),
      .slope_seq  (slope_seq),
      .slope_cfg  (slope_cfg),
      .slope_err  (slope_err)
  );

  assign est.slope_valid = slope_valid;
  assign est.slope_seq   = slope_seq;
  assign est.slope_cfg   = slope_cfg;
  assign est.slope_err   = slope_err;
endmodule
