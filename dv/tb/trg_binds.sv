bind trg_csr trg_csr_sva u_csr_sva (
    .*,
    .sof_in       (cfg.sof_in),
    .commit       (cfg.commit),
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
    .est_valid      (est.est_valid)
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
