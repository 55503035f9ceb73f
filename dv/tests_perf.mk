DV_TB_EXTRA += dv/tb/trg_tests_perf.sv

# label, test, seed, plusargs
DV_TESTS_PERF = \
	loop_step_s32_pilot:loop_step:201:+SPACING=32,+EST=0,+WORDS=10000 \
	loop_step_s64_pb:loop_step:202:+SPACING=64,+EST=1,+WORDS=10000 \
	loop_step_s128_blind:loop_step:203:+SPACING=128,+EST=2,+WORDS=10000 \
	loop_step_s64_pilot:loop_step:204:+SPACING=64,+EST=0,+OFFSET=40,+WORDS=10000 \
	loop_step_s128_pilot:loop_step:205:+SPACING=128,+EST=0,+WORDS=10000 \
	loop_ramp_s32_pilot:loop_ramp:206:+SPACING=32,+EST=0,+WORDS=10000 \
	loop_ramp_s128_blind:loop_ramp:207:+SPACING=128,+EST=2,+WORDS=10000 \
	loop_restart_s64:loop_restart:208:+SPACING=64,+WORDS=10000 \
	loop_restart_s32_pb:loop_restart:209:+SPACING=32,+EST=1,+WORDS=10000 \
	loop_reinit:loop_reinit:210: \
	power_reset:power_reset:211: \
	awgn_qpsk_pilot:awgn:220:+FORMAT=0,+EST=0,+WORDS=200 \
	awgn_16qam_pilot:awgn:221:+FORMAT=1,+EST=0,+WORDS=200 \
	awgn_64qam_pilot:awgn:222:+FORMAT=2,+EST=0,+WORDS=200 \
	awgn_qpsk_pb:awgn:223:+FORMAT=0,+EST=1,+WORDS=200 \
	awgn_16qam_pb:awgn:224:+FORMAT=1,+EST=1,+WORDS=200 \
	awgn_64qam_pb:awgn:225:+FORMAT=2,+EST=1,+WORDS=200 \
	awgn_qpsk_blind:awgn:226:+FORMAT=0,+EST=2,+PHASES=16,+WORDS=200 \
	awgn_16qam_blind:awgn:227:+FORMAT=1,+EST=2,+PHASES=16,+WORDS=200 \
	awgn_64qam_blind:awgn:228:+FORMAT=2,+EST=2,+PHASES=16,+WORDS=200 \
	throughput:throughput:229:+WORDS=512

# run on the LANES = 16 model
DV_TESTS_PERF_16 = \
	loop16_reinit:loop_reinit:210: \
	power16_reset:power_reset:211: \
	power16_reset_any_phase:power_reset:211:+ANY_PHASE
