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
	slip_outlived_8db:slip_outlived:250:+WORDS=7500 \
	slip_outlived_8db_long_sf:slip_outlived:251:+WORDS=7500,+SUPERFRAME=256
DV_TESTS_SLIP += $(if $(filter 4 16,$(DV_LANES)),$(DV_TESTS_SLIP_PILOT))

# Outlived turns in the six blind modes that kept one over 10^6 symbols.
# WORDS and SUPERFRAME scale below LANES = 16, so each run holds 80,000
# symbols, 2,500 pilot segments per polarization, at LANES = 16 and 4.
DV_TESTS_SLIP_OUTLIVED = \
	slip_outlived_block32_joint:slip_outlived:286:+SLIDING=0,+WINDOW=32,+JOINT=1,+WORDS=5000,+SUPERFRAME=256 \
	slip_outlived_block32_pol:slip_outlived:287:+SLIDING=0,+WINDOW=32,+JOINT=0,+WORDS=5000,+SUPERFRAME=256 \
	slip_outlived_block64_joint:slip_outlived:288:+SLIDING=0,+WINDOW=64,+JOINT=1,+WORDS=5000,+SUPERFRAME=256 \
	slip_outlived_block64_pol:slip_outlived:289:+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=5000,+SUPERFRAME=256 \
	slip_outlived_slide16_pol:slip_outlived:290:+SLIDING=1,+WINDOW=16,+JOINT=0,+WORDS=5000,+SUPERFRAME=256 \
	slip_outlived_slide64_pol:slip_outlived:291:+SLIDING=1,+WINDOW=64,+JOINT=0,+WORDS=5000,+SUPERFRAME=256 \
	slip_outlived_block32_pol_single:slip_outlived:351:+SLIDING=0,+WINDOW=32,+JOINT=0,+POL_AVG=0,+WORDS=5000,+SUPERFRAME=256
DV_TESTS_SLIP += $(if $(filter 4 16,$(DV_LANES)),$(DV_TESTS_SLIP_OUTLIVED))

# A first pilot of a restart segment a quarter turn off, 24 restarts a run
DV_TESTS_SLIP_RESTART = \
	slip_first_pilot_s32_o0:slip_first_pilot:292:+SPACING=32,+OFFSET=0 \
	slip_first_pilot_s32_o5:slip_first_pilot:293:+SPACING=32,+OFFSET=5 \
	slip_first_pilot_s32_o20:slip_first_pilot:294:+SPACING=32,+OFFSET=20 \
	slip_first_pilot_s32_o31:slip_first_pilot:295:+SPACING=32,+OFFSET=31 \
	slip_first_pilot_s64_o20:slip_first_pilot:296:+SPACING=64,+OFFSET=20 \
	slip_first_pilot_s64_o63:slip_first_pilot:346:+SPACING=64,+OFFSET=63 \
	slip_first_pilot_s32_o5_single:slip_first_pilot:297:+SPACING=32,+OFFSET=5,+POL_AVG=0 \
	slip_first_pilot_s32_o20_block:slip_first_pilot:298:+SPACING=32,+OFFSET=20,+SLIDING=0,+JOINT=0 \
	slip_first_pilot_s128_o20:slip_first_pilot:299:+SPACING=128,+OFFSET=20

# the last pilot before each restart word a quarter turn off instead
DV_TESTS_SLIP_RESTART += \
	slip_last_pilot_s32_o0:slip_first_pilot:347:+SPACING=32,+OFFSET=0,+LAST=1 \
	slip_last_pilot_s32_o20:slip_first_pilot:348:+SPACING=32,+OFFSET=20,+LAST=1 \
	slip_last_pilot_s64_o20:slip_first_pilot:349:+SPACING=64,+OFFSET=20,+LAST=1 \
	slip_last_pilot_s128_o20:slip_first_pilot:350:+SPACING=128,+OFFSET=20,+LAST=1 \
	slip_last_pilot_s32_o20_single:slip_first_pilot:351:+SPACING=32,+OFFSET=20,+POL_AVG=0,+LAST=1
DV_TESTS_SLIP += $(DV_TESTS_SLIP_RESTART)

# A lone pilot a quarter turn off with a carrier step 16 symbols after it,
# repeated a fixed number of times, so the runs fit every lane count.
DV_TESTS_SLIP += \
	slip_lone_up_slide_joint_o0:slip_lone_step:270:+STEP=0.45,+SLIDING=1,+JOINT=1,+OFFSET=0 \
	slip_lone_up_slide_joint_o21:slip_lone_step:271:+STEP=0.45,+SLIDING=1,+JOINT=1,+OFFSET=21 \
	slip_lone_up_slide_pol_o0:slip_lone_step:272:+STEP=0.45,+SLIDING=1,+JOINT=0,+OFFSET=0 \
	slip_lone_up_slide_pol_o21:slip_lone_step:273:+STEP=0.45,+SLIDING=1,+JOINT=0,+OFFSET=21 \
	slip_lone_up_block_joint_o0:slip_lone_step:274:+STEP=0.45,+SLIDING=0,+JOINT=1,+OFFSET=0 \
	slip_lone_up_block_joint_o21:slip_lone_step:275:+STEP=0.45,+SLIDING=0,+JOINT=1,+OFFSET=21 \
	slip_lone_up_block_pol_o0:slip_lone_step:276:+STEP=0.45,+SLIDING=0,+JOINT=0,+OFFSET=0 \
	slip_lone_up_block_pol_o21:slip_lone_step:277:+STEP=0.45,+SLIDING=0,+JOINT=0,+OFFSET=21 \
	slip_lone_down_slide_joint_o0:slip_lone_step:278:+STEP=-0.45,+SLIDING=1,+JOINT=1,+OFFSET=0 \
	slip_lone_down_slide_joint_o21:slip_lone_step:279:+STEP=-0.45,+SLIDING=1,+JOINT=1,+OFFSET=21 \
	slip_lone_down_slide_pol_o0:slip_lone_step:280:+STEP=-0.45,+SLIDING=1,+JOINT=0,+OFFSET=0 \
	slip_lone_down_slide_pol_o21:slip_lone_step:281:+STEP=-0.45,+SLIDING=1,+JOINT=0,+OFFSET=21 \
	slip_lone_down_block_joint_o0:slip_lone_step:282:+STEP=-0.45,+SLIDING=0,+JOINT=1,+OFFSET=0 \
	slip_lone_down_block_joint_o21:slip_lone_step:283:+STEP=-0.45,+SLIDING=0,+JOINT=1,+OFFSET=21 \
	slip_lone_down_block_pol_o0:slip_lone_step:284:+STEP=-0.45,+SLIDING=0,+JOINT=0,+OFFSET=0 \
	slip_lone_down_block_pol_o21:slip_lone_step:285:+STEP=-0.45,+SLIDING=0,+JOINT=0,+OFFSET=21

# 400 words with superframes of 16 words, on the LANES = 256 model only
DV_TESTS_SLIP += \
	slip_outlived256_8db_252:slip_outlived:252:+WORDS=400,+SUPERFRAME=16 \
	slip_outlived256_8db_253:slip_outlived:253:+WORDS=400,+SUPERFRAME=16 \
	slip_outlived256_8db_254:slip_outlived:254:+WORDS=400,+SUPERFRAME=16 \
	slip_outlived256_8db_255:slip_outlived:255:+WORDS=400,+SUPERFRAME=16
DV_TESTS_SLIP += \
	slip_outlived256_block32_joint:slip_outlived:340:+SLIDING=0,+WINDOW=32,+JOINT=1,+WORDS=400,+SUPERFRAME=16 \
	slip_outlived256_block32_pol:slip_outlived:341:+SLIDING=0,+WINDOW=32,+JOINT=0,+WORDS=400,+SUPERFRAME=16 \
	slip_outlived256_block64_joint:slip_outlived:342:+SLIDING=0,+WINDOW=64,+JOINT=1,+WORDS=400,+SUPERFRAME=16 \
	slip_outlived256_block64_pol:slip_outlived:343:+SLIDING=0,+WINDOW=64,+JOINT=0,+WORDS=400,+SUPERFRAME=16 \
	slip_outlived256_slide16_pol:slip_outlived:344:+SLIDING=1,+WINDOW=16,+JOINT=0,+WORDS=400,+SUPERFRAME=16 \
	slip_outlived256_slide64_pol:slip_outlived:345:+SLIDING=1,+WINDOW=64,+JOINT=0,+WORDS=400,+SUPERFRAME=16
DV_SIZED_256_SLIP = slip_outlived256_8db_252 slip_outlived256_8db_253 slip_outlived256_8db_254 \
	slip_outlived256_8db_255 slip_outlived256_block32_joint slip_outlived256_block32_pol \
	slip_outlived256_block64_joint slip_outlived256_block64_pol slip_outlived256_slide16_pol \
	slip_outlived256_slide64_pol
