rtl/trg_pkg.sv
rtl/trg_tables_pkg.sv
rtl/trg_cfg_if.sv
rtl/trg_est_if.sv
rtl/trg_fine_if.sv
rtl/trg_nco_if.sv
rtl/trg_pilot_if.sv
rtl/trg_quad_if.sv
rtl/trg_stat_if.sv
rtl/trg_word_if.sv
rtl/trg_bps_pkg.sv
rtl/trg_bps_lane.sv
rtl/trg_bps_group.sv
rtl/trg_bps_pick.sv
rtl/trg_bps_window.sv
rtl/trg_bps.sv
rtl/trg_comp.sv
rtl/trg_comp_group.sv
rtl/trg_comp_power.sv
rtl/trg_cordic.sv
rtl/trg_csr.sv
rtl/trg_csr_lock.sv
rtl/trg_delay.sv
rtl/trg_fo_lanes.sv
rtl/trg_fo_loop.sv
rtl/trg_fo_track.sv
rtl/trg_ingress.sv
rtl/trg_ingress_lfsr.sv
rtl/trg_interp.sv
rtl/trg_interp_group.sv
rtl/trg_lfsr_jump.sv
rtl/trg_nco.sv
rtl/trg_pilot_est.sv
rtl/trg_pilot_est_product.sv
rtl/trg_pilot_est_slope.sv
rtl/trg_sincos.sv
rtl/trg_slip_pkg.sv
rtl/trg_slip_step.sv
rtl/trg_slip_scan.sv
rtl/trg_slip_carry.sv
rtl/trg_slip_pilot.sv
rtl/trg_slip_decide.sv
rtl/trg_slip_quad.sv
rtl/trg_slip.sv
rtl/trg_valid_delay.sv
rtl/trg_top.sv
