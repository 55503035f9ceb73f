DV_TB_EXTRA = rtl/trg_csr_sva.sv rtl/trg_pilot_est_sva.sv rtl/trg_fo_track_sva.sv \
              rtl/trg_ingress_sva.sv rtl/trg_interp_sva.sv \
              rtl/trg_comp_sva.sv dv/tb/trg_binds.sv
DV_C_EXTRA = dv/tb/trg_regs_dpi.c

# label, test, seed, plusargs
DV_TESTS_REGS = \
	regs_lock_zero:lock_loss:31: \
	regs_lock_zero_s128:lock_loss:32:+SPACING=128 \
	regs_counters_idle:counters_idle:33: \
	regs_resets_1:resets:34: \
	regs_resets_2:resets:38: \
	regs_commit_fields:commit_fields:35: \
	regs_collisions:collisions:36: \
	regs_registers:registers:37: \
	regs_lock_reset:lock_reset:39: \
	regs_reserved_codes:reserved_codes:40: \
	regs_full_scale:full_scale:43:

# run on the LANES = 16 model
DV_TESTS_REGS_16 = \
	regs16_lock_zero_s128:lock_loss:41:+SPACING=128 \
	regs16_counters_idle_s128:counters_idle:42:+SPACING=128 \
	regs16_lock_reset:lock_reset:51:
