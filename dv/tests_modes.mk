# label, test, seed, plusargs; each BPS field value runs at least twice and
# every format runs in both averaging modes
DV_TESTS_MODES = \
	bps_qpsk_pb_8_block16_joint:bps_mode:101:+FORMAT=0,+EST=1,+PHASES=8,+SLIDING=0,+WINDOW=16,+JOINT=1,+WORDS=256 \
	bps_qpsk_blind_16_slide32_pol:bps_mode:102:+FORMAT=0,+EST=2,+PHASES=16,+SLIDING=1,+WINDOW=32,+JOINT=0,+SPACING=64,+WORDS=256 \
	bps_qpsk_blind_8_slide64_joint:bps_mode:103:+FORMAT=0,+EST=2,+PHASES=8,+SLIDING=1,+WINDOW=64,+JOINT=1,+SPACING=128,+POL_AVG=0,+WORDS=256 \
	bps_qpsk_pb_16_block64_pol:bps_mode:104:+FORMAT=0,+EST=1,+PHASES=16,+SLIDING=0,+WINDOW=64,+JOINT=0,+OFFSET=31,+WORDS=256 \
	bps_16qam_pb_16_slide16_pol:bps_mode:105:+FORMAT=1,+EST=1,+PHASES=16,+SLIDING=1,+WINDOW=16,+JOINT=0,+WORDS=256 \
	bps_16qam_blind_8_block32_joint:bps_mode:106:+FORMAT=1,+EST=2,+PHASES=8,+SLIDING=0,+WINDOW=32,+JOINT=1,+SPACING=128,+OFFSET=127,+WORDS=256 \
	bps_16qam_blind_16_block16_joint:bps_mode:107:+FORMAT=1,+EST=2,+PHASES=16,+SLIDING=0,+WINDOW=16,+JOINT=1,+POL_AVG=0,+WORDS=256 \
	bps_16qam_pb_8_slide64_pol:bps_mode:108:+FORMAT=1,+EST=1,+PHASES=8,+SLIDING=1,+WINDOW=64,+JOINT=0,+SPACING=64,+OFFSET=63,+WORDS=256 \
	bps_64qam_blind_8_slide16_pol:bps_mode:109:+FORMAT=2,+EST=2,+PHASES=8,+SLIDING=1,+WINDOW=16,+JOINT=0,+OFFSET=5,+WORDS=256 \
	bps_64qam_pb_16_block32_joint:bps_mode:110:+FORMAT=2,+EST=1,+PHASES=16,+SLIDING=0,+WINDOW=32,+JOINT=1,+SPACING=64,+POL_AVG=0,+WORDS=256 \
	bps_64qam_blind_16_slide64_joint:bps_mode:111:+FORMAT=2,+EST=2,+PHASES=16,+SLIDING=1,+WINDOW=64,+JOINT=1,+SPACING=128,+WORDS=256 \
	bps_64qam_pb_8_block32_pol:bps_mode:112:+FORMAT=2,+EST=1,+PHASES=8,+SLIDING=0,+WINDOW=32,+JOINT=0,+WORDS=256 \
	bps_gaps_slide64:bps_gaps:120:+EST=2,+SLIDING=1,+WINDOW=64,+WORDS=400 \
	bps_gaps_block64:bps_gaps:121:+EST=1,+SLIDING=0,+WINDOW=64,+JOINT=0,+SPACING=64,+WORDS=400 \
	bps_commit:bps_commit:122: \
	bps_commit_stream:bps_commit_stream:123: \
	bps_walk:bps_walk:150: \
	bps_walk_gaps:bps_walk:151:+GAPS=5 \
	rotation_sweep_pb:rotation_sweep:160:+EST=1 \
	rotation_sweep_blind:rotation_sweep:161:+EST=2 \
	slip_noise_16qam:slip_noise:130:+FORMAT=1,+SNR=10,+LINEWIDTH=5e6,+WORDS=1000 \
	slip_noise_block:slip_noise:131:+FORMAT=1,+SNR=10,+LINEWIDTH=5e6,+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=1000 \
	slip_step_s32:slip_step:132: \
	slip_step_s64_block:slip_step:133:+SPACING=64,+OFFSET=20,+SLIDING=0,+WINDOW=32,+JOINT=0 \
	slip_start_quarter:slip_start:134:+TURNS=1,+WORDS=128 \
	slip_start_half_s128:slip_start:135:+TURNS=2,+FORMAT=0,+SPACING=128,+OFFSET=77,+WORDS=256 \
	slip_start_three_block:slip_start:136:+TURNS=3,+FORMAT=2,+SLIDING=0,+WINDOW=64,+WORDS=128 \
	slip_gap_s128:slip_gap:137: \
	slip_gap_quarter:slip_gap:138:+QUARTER \
	false_slips_qpsk7_blind:false_slips:140:+FORMAT=0,+SNR=7,+EST=2,+WORDS=1000 \
	false_slips_qpsk7_pb:false_slips:141:+FORMAT=0,+SNR=7,+EST=1,+WORDS=1000 \
	false_slips_16qam8_blind:false_slips:142:+FORMAT=1,+SNR=8,+EST=2,+WORDS=1000 \
	false_slips_16qam8_pb:false_slips:143:+FORMAT=1,+SNR=8,+EST=1,+WORDS=1000 \
	false_slips_block_two_pilots:false_slips:144:+FORMAT=1,+SNR=16,+EST=2,+SLIDING=0,+WINDOW=64,+STRICT,+WORDS=600 \
	false_slips_block_qpsk7:false_slips:145:+FORMAT=0,+SNR=7,+EST=2,+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=1000 \
	freq_noise_s128:freq_noise:155:+WORDS=3000 \
	freq_restart:freq_restart:156:+WORDS=4000

# run on the LANES = 16 model; random runs carry sixteen times the words of
# their LANES = 256 labels
DV_TESTS_MODES_16 = \
	bps16_qpsk_pb_8_block16_joint:bps_mode:101:+FORMAT=0,+EST=1,+PHASES=8,+SLIDING=0,+WINDOW=16,+JOINT=1,+WORDS=4096 \
	bps16_qpsk_blind_16_slide32_pol:bps_mode:102:+FORMAT=0,+EST=2,+PHASES=16,+SLIDING=1,+WINDOW=32,+JOINT=0,+SPACING=64,+WORDS=4096 \
	bps16_qpsk_blind_8_slide64_joint:bps_mode:103:+FORMAT=0,+EST=2,+PHASES=8,+SLIDING=1,+WINDOW=64,+JOINT=1,+SPACING=128,+POL_AVG=0,+WORDS=4096 \
	bps16_qpsk_pb_16_block64_pol:bps_mode:104:+FORMAT=0,+EST=1,+PHASES=16,+SLIDING=0,+WINDOW=64,+JOINT=0,+OFFSET=31,+WORDS=4096 \
	bps16_16qam_pb_16_slide16_pol:bps_mode:105:+FORMAT=1,+EST=1,+PHASES=16,+SLIDING=1,+WINDOW=16,+JOINT=0,+WORDS=4096 \
	bps16_16qam_blind_8_block32_joint:bps_mode:106:+FORMAT=1,+EST=2,+PHASES=8,+SLIDING=0,+WINDOW=32,+JOINT=1,+SPACING=128,+OFFSET=127,+WORDS=4096 \
	bps16_16qam_blind_16_block16_joint:bps_mode:107:+FORMAT=1,+EST=2,+PHASES=16,+SLIDING=0,+WINDOW=16,+JOINT=1,+POL_AVG=0,+WORDS=4096 \
	bps16_16qam_pb_8_slide64_pol:bps_mode:108:+FORMAT=1,+EST=1,+PHASES=8,+SLIDING=1,+WINDOW=64,+JOINT=0,+SPACING=64,+OFFSET=63,+WORDS=4096 \
	bps16_64qam_blind_8_slide16_pol:bps_mode:109:+FORMAT=2,+EST=2,+PHASES=8,+SLIDING=1,+WINDOW=16,+JOINT=0,+OFFSET=5,+WORDS=4096 \
	bps16_64qam_pb_16_block32_joint:bps_mode:110:+FORMAT=2,+EST=1,+PHASES=16,+SLIDING=0,+WINDOW=32,+JOINT=1,+SPACING=64,+POL_AVG=0,+WORDS=4096 \
	bps16_64qam_blind_16_slide64_joint:bps_mode:111:+FORMAT=2,+EST=2,+PHASES=16,+SLIDING=1,+WINDOW=64,+JOINT=1,+SPACING=128,+WORDS=4096 \
	bps16_64qam_pb_8_block32_pol:bps_mode:112:+FORMAT=2,+EST=1,+PHASES=8,+SLIDING=0,+WINDOW=32,+JOINT=0,+WORDS=4096 \
	bps16_gaps_slide64:bps_gaps:120:+EST=2,+SLIDING=1,+WINDOW=64,+WORDS=6400 \
	bps16_gaps_block64:bps_gaps:121:+EST=1,+SLIDING=0,+WINDOW=64,+JOINT=0,+SPACING=64,+WORDS=6400 \
	bps16_commit:bps_commit:122: \
	bps16_walk:bps_walk:150: \
	bps16_walk_gaps:bps_walk:151:+GAPS=5 \
	slip16_noise_16qam:slip_noise:130:+FORMAT=1,+SNR=10,+LINEWIDTH=5e6,+WORDS=16000 \
	slip16_noise_block:slip_noise:131:+FORMAT=1,+SNR=10,+LINEWIDTH=5e6,+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=16000 \
	slip16_noise_block_130:slip_noise:130:+FORMAT=1,+SNR=10,+LINEWIDTH=5e6,+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=16000 \
	slip16_step_s32:slip_step:132: \
	slip16_step_s64_block:slip_step:133:+SPACING=64,+OFFSET=20,+SLIDING=0,+WINDOW=32,+JOINT=0 \
	slip16_start_quarter:slip_start:134:+TURNS=1,+WORDS=2048 \
	slip16_start_half_s128:slip_start:135:+TURNS=2,+FORMAT=0,+SPACING=128,+OFFSET=77,+WORDS=4096 \
	slip16_start_three_block:slip_start:136:+TURNS=3,+FORMAT=2,+SLIDING=0,+WINDOW=64,+WORDS=2048 \
	slip16_gap_s128:slip_gap:137: \
	slip16_gap_quarter:slip_gap:138:+QUARTER \
	false_slips16_qpsk7_blind:false_slips:140:+FORMAT=0,+SNR=7,+EST=2,+WORDS=16000 \
	false_slips16_qpsk7_pb:false_slips:141:+FORMAT=0,+SNR=7,+EST=1,+WORDS=16000 \
	false_slips16_16qam8_blind:false_slips:142:+FORMAT=1,+SNR=8,+EST=2,+WORDS=16000 \
	false_slips16_16qam8_pb:false_slips:143:+FORMAT=1,+SNR=8,+EST=1,+WORDS=16000 \
	false_slips16_block_two_pilots:false_slips:144:+FORMAT=1,+SNR=16,+EST=2,+SLIDING=0,+WINDOW=64,+STRICT,+WORDS=9600 \
	false_slips16_block_qpsk7:false_slips:145:+FORMAT=0,+SNR=7,+EST=2,+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=16000 \
	freq16_noise_s128:freq_noise:155:+WORDS=48000 \
	freq16_restart:freq_restart:156:+WORDS=64000

# run on the LANES = 64 model in place of the labels below, with four times
# their words
DV_TESTS_MODES_64 = \
	slip64_noise_16qam:slip_noise:130:+FORMAT=1,+SNR=10,+LINEWIDTH=5e6,+WORDS=4000 \
	slip64_noise_block:slip_noise:131:+FORMAT=1,+SNR=10,+LINEWIDTH=5e6,+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=4000 \
	slip64_noise_block_130:slip_noise:130:+FORMAT=1,+SNR=10,+LINEWIDTH=5e6,+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=4000 \
	slip64_start_quarter:slip_start:134:+TURNS=1,+WORDS=512 \
	slip64_start_half_s128:slip_start:135:+TURNS=2,+FORMAT=0,+SPACING=128,+OFFSET=77,+WORDS=1024 \
	slip64_start_three_block:slip_start:136:+TURNS=3,+FORMAT=2,+SLIDING=0,+WINDOW=64,+WORDS=512 \
	freq64_noise_s128:freq_noise:155:+WORDS=12000 \
	freq64_restart:freq_restart:156:+WORDS=16000

# word counts sized for LANES = 256, run only on that model; twins above
DV_SIZED_256_MODES = slip_noise_16qam slip_noise_block slip_start_quarter \
	slip_start_half_s128 slip_start_three_block freq_noise_s128 freq_restart
