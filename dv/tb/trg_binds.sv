bind trg_csr trg_csr_sva u_csr_sva (
    .*,
    .bus_order_checks(tb_top.bus.bus_order_checks),
    .active       (cfg.cfg),
    .active_seed_x(cfg.seed_x),
    .active_seed_y(cfg.seed_y),
    .slip_push    (stat.slip_valid),
    .slip_pop     (stat.pow_valid)
);

bind trg_pilot_est trg_pilot_est_sva #(
    .LANES(LANES)
) u_pilot_est_sva (
    .*,
    .slot_word_valid(pilots.valid),
    .est_word_valid (est.valid),
    .est_valid      (est.est_valid),
    .prod_live      (live_prod),
    .prod_pol_avg   (meta_prod.cfg.pol_avg),
    .pphase         (est.pphase)
);

bind trg_fo_track trg_fo_track_sva #(
    .LANES(LANES)
) u_fo_track_sva (
    .*,
    .acc_valid       (nco.acc_valid),
    .acc_seq         (nco.acc_seq),
    .lane_phase_early(nco.lane_phase_early),
    .slope_valid     (est.slope_valid),
    .slope_seq       (est.slope_seq),
    .reinit_valid    (cfg.reinit_valid),
    .reinit_seq      (cfg.reinit_seq),
    .freq            (stat.freq)
);

bind trg_comp trg_comp_sva #(
    .LANES(LANES)
) u_comp_sva (
    .*,
    .pow_valid(stat.pow_valid)
);

bind trg_ingress trg_ingress_sva #(
    .LANES(LANES)
) u_ingress_sva (
    .*,
    .engine_running(u_lfsr_jump.running),
    .framed_s2     (word_s2.framed),
    .pval_s2       (word_s2.pval),
    .pilot_s2      (word_s2.pilot),
    .raw_in_valid  (valid_s2),
    .raw_in_seq    (word_s2.seq),
    .raw_valid     (raw.valid),
    .raw_seq       (raw.seq)
);

bind trg_interp trg_interp_sva #(
    .LANES(LANES)
) u_interp_sva (
    .*,
    .raw_valid     (raw.valid),
    .raw_seq       (raw.seq),
    .raw_framed    (raw.framed),
    .est_valid_word(est.valid),
    .est_seq       (est.seq),
    .est_valid     (est.est_valid),
    .est_pos       (est.est_pos),
    .spacing       (look_in.spacing),
    .grid_offset   (look_in.grid_offset),
    .work_valid    (look_valid[LOOK]),
    .work_framed   (look[LOOK].framed),
    .coarse_valid  (coarse.valid),
    .coarse_seq    (coarse.seq)
);
