DV_TB_EXTRA += dv/tb/trg_tests_spec.sv

# label, test, seed, plusargs; run with the main list on the model of DV_LANES.
# spec_apb_sequences drives bus sequences outside the protocol, so it holds
# the bus order assertions of the trg_csr checker off while it does.
DV_TESTS += \
	spec_reset_defaults:spec_reset_defaults:401: \
	spec_presetn_keep:spec_presetn_keep:402: \
	spec_tables_edge:spec_tables_edge:403: \
	spec_commit_meet:spec_commit_meet:404: \
	spec_apb_strobes:spec_apb_strobes:405: \
	spec_apb_sequences:spec_apb_sequences:410: \
	spec_lock_reserved:spec_lock_reserved:406: \
	spec_format_reserved:spec_format_reserved:407: \
	spec_freq_limit:spec_freq_limit:408: \
	spec_random_init:spec_reset_defaults:409:+verilator+rand+reset+2,+verilator+seed+409
