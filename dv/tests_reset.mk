DV_TB_EXTRA += dv/tb/trg_tests_reset.sv

# label, test, seed, plusargs
DV_TESTS_RESET = \
	reset_edges:reset_edges:301: \
	apb_presetn:apb_presetn:302: \
	seq_wrap:seq_wrap:303:

# a fixed word count past the sequence wrap, too long for the LANES = 256 model
DV_BELOW_256 = seq_wrap
