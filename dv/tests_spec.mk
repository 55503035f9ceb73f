DV_TB_EXTRA += dv/tb/trg_tests_spec.sv

# label, test, seed, plusargs; run with the main list on the model of DV_LANES.
# spec_apb_sequences, spec_tables_writes, spec_tables_edge, spec_commit_early,
# spec_freq_edge and spec_loop_init drive bus sequences outside the protocol,
# so they hold the bus order assertions of the trg_csr checker off while they
# do.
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
	spec_random_init:spec_reset_defaults:409:+verilator+rand+reset+2,+verilator+seed+409 \
	spec_event_meet:spec_event_meet:411: \
	spec_reset_sof:spec_reset_sof:412: \
	spec_rst_n_port:spec_rst_n_port:413: \
	spec_tables_writes:spec_tables_writes:414: \
	spec_commit_early:spec_commit_early:415: \
	spec_presetn_write:spec_presetn_write:416: \
	spec_freq_edge:spec_freq_edge:417: \
	spec_loop_init:spec_loop_init:418: \
	spec_taps_commit_e2:spec_taps_commit:419:+SOF_AFTER=2,+TAPS_BIT=21 \
	spec_taps_commit_e3:spec_taps_commit:420:+SOF_AFTER=3,+TAPS_BIT=22
