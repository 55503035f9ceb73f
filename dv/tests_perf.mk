DV_TB_EXTRA += dv/tb/trg_tests_perf.sv dv/tb/trg_tests_figures.sv

# label, test, seed, plusargs
DV_TESTS_PERF = \
	loop_step_s32_pilot:loop_step:201:+SPACING=32,+EST=0,+WORDS=10000 \
	loop_step_s64_pb:loop_step:202:+SPACING=64,+EST=1,+WORDS=10000 \
	loop_step_s128_blind:loop_step:203:+SPACING=128,+EST=2,+WORDS=10000 \
	loop_step_s64_pilot:loop_step:204:+SPACING=64,+EST=0,+OFFSET=40,+WORDS=10000 \
	loop_step_s128_pilot:loop_step:205:+SPACING=128,+EST=0,+WORDS=10000 \
	loop_step_s32_pb:loop_step:212:+SPACING=32,+EST=1,+WORDS=10000 \
	loop_step_s128_pb:loop_step:213:+SPACING=128,+EST=1,+WORDS=10000 \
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
	throughput:throughput:229:+WORDS=512 \
	throughput_modes:throughput:230:+MODES,+WORDS=512

# Short runs of the make perf figures, 2 x 10^5 symbols per point, each
# checked against its target plus three standard deviations of its own error
# counts; a run whose three deviations exceed 0.1 dB fails as too short.
DV_FIGURE_ARGS = +POINTS=4,+DOUBLE,+MARGIN=3,+MAX_MARGIN=0.1,+WORDS=6400

# run on the LANES = 16 model
DV_TESTS_PERF_16 = \
	loop16_reinit:loop_reinit:210: \
	power16_reset:power_reset:211: \
	power16_reset_any_phase:power_reset:211:+ANY_PHASE \
	rsnr16_pb_100k:rsnr_check:240:+EST=1,+COST,+SNR_LOW=13.75,+SNR_STEP=0.25,$(DV_FIGURE_ARGS) \
	rsnr16_blind_100k:rsnr_check:241:+EST=2,+COST,+SNR_LOW=13.75,+SNR_STEP=0.25,$(DV_FIGURE_ARGS) \
	qloss16_pb_1m:rsnr_check:242:+EST=1,+LINEWIDTH=1e6,+CD=10000,+SNR_LOW=15,+SNR_STEP=0.5,$(DV_FIGURE_ARGS) \
	qloss16_blind_1m:rsnr_check:243:+EST=2,+LINEWIDTH=1e6,+CD=10000,+SNR_LOW=15,+SNR_STEP=0.5,$(DV_FIGURE_ARGS) \
	slips16_pb_block64_pol:slip_count:244:+EST=1,+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=3200 \
	slips16_blind_sliding16_joint:slip_count:245:+EST=2,+SLIDING=1,+WINDOW=16,+JOINT=1,+WORDS=3200 \
	throughput16_modes:throughput:246:+MODES,+WORDS=1024 \
	awgn16_qpsk_pilot:awgn:220:+FORMAT=0,+EST=0,+WORDS=3200 \
	awgn16_qpsk_pb:awgn:223:+FORMAT=0,+EST=1,+WORDS=3200 \
	awgn16_qpsk_blind:awgn:226:+FORMAT=0,+EST=2,+PHASES=16,+WORDS=3200

# run on the LANES = 64 model, four times the words of their LANES = 256 labels
DV_TESTS_PERF_64 = \
	awgn64_qpsk_pilot:awgn:220:+FORMAT=0,+EST=0,+WORDS=800 \
	awgn64_qpsk_pb:awgn:223:+FORMAT=0,+EST=1,+WORDS=800 \
	awgn64_qpsk_blind:awgn:226:+FORMAT=0,+EST=2,+PHASES=16,+WORDS=800

# Word counts sized for LANES = 256: the loop settles over words, and QPSK
# needs the symbols of 200 full words for a BER figure. These run only on the
# LANES = 256 model; the QPSK runs have twins above.
DV_SIZED_256_PERF = loop_step_s32_pilot loop_step_s64_pb loop_step_s128_blind \
	loop_step_s64_pilot loop_step_s128_pilot loop_step_s32_pb loop_step_s128_pb loop_ramp_s32_pilot loop_ramp_s128_blind \
	loop_restart_s64 loop_restart_s32_pb awgn_qpsk_pilot awgn_qpsk_pb awgn_qpsk_blind
