# label, test, seed, plusargs
DV_TESTS_SLIP = \
	slip_random_201:slip_random:201:+WORDS=1500 \
	slip_random_202:slip_random:202:+WORDS=1500 \
	slip_blind_idle:slip_idle:260:+EST=2 \
	slip_pb_idle:slip_idle:261:+EST=1

# run on the LANES = 16 model
DV_TESTS_SLIP_16 = \
	slip_random_211:slip_random:211:+WORDS=3000 \
	slip_random_212:slip_random:212:+WORDS=3000 \
	slip_random_213:slip_random:213:+WORDS=3000 \
	slip_counted:slip_counted:214: \
	slip_floor_words:slip_floor_words:215: \
	slip_floor_edge:slip_floor_edge:216: \
	pol_skew16_blind_block32:pol_skew:217:+EST=2,+SLIDING=0,+WINDOW=32,+WORDS=1600 \
	pol_skew16_blind_slide64:pol_skew:218:+EST=2,+SLIDING=1,+WINDOW=64,+WORDS=1600 \
	pol_skew16_pb_slide32:pol_skew:219:+EST=1,+SLIDING=1,+WINDOW=32,+WORDS=1600

# fine phase steps of exactly pi/4
DV_TESTS_SLIP_16 += slip_step_edge:slip_step_edge:217:+WORDS=512

# A pilot against the payload around it. The first two cut the look-ahead
# after a symbol that ends a word at LANES = 16 and 4 only, and the third
# keeps its symbol count at both, so the three join the main list there.
DV_TESTS_SLIP_PILOT = \
	slip_turn_end:slip_turn_end:9:+WORDS=128 \
	slip_right_payload:slip_right_payload:47:+WORDS=128 \
	slip_outlived_8db:slip_outlived:250:+WORDS=7500
DV_TESTS_SLIP += $(if $(filter 4 16,$(DV_LANES)),$(DV_TESTS_SLIP_PILOT))
