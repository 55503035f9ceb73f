PERF_JOBS ?= 4
PERF_LANES ?= 256
# 10^6 payload symbols at S = 32
PERF_WORDS ?= $(shell expr 2020 \* 256 / $(PERF_LANES))

# label, test, seed, plusargs
PERF_RUNS = \
	rsnr_100k_0:rsnr_cost:301:+LINEWIDTH=100e3,+CD=0,+SNR_LOW=13.5,+POINTS=5,+COST,+DOUBLE \
	qloss_1m_10000:rsnr_cost:302:+LINEWIDTH=1e6,+CD=10000,+SNR_LOW=14,+POINTS=7,+DOUBLE \
	awgn_qpsk_pilot:awgn:310:+FORMAT=0,+EST=0,+STRICT \
	awgn_16qam_pilot:awgn:311:+FORMAT=1,+EST=0,+STRICT \
	awgn_64qam_pilot:awgn:312:+FORMAT=2,+EST=0,+STRICT \
	awgn_qpsk_pb:awgn:313:+FORMAT=0,+EST=1,+STRICT \
	awgn_16qam_pb:awgn:314:+FORMAT=1,+EST=1,+STRICT \
	awgn_64qam_pb:awgn:315:+FORMAT=2,+EST=1,+STRICT \
	awgn_qpsk_blind:awgn:316:+FORMAT=0,+EST=2,+PHASES=16,+STRICT \
	awgn_16qam_blind:awgn:317:+FORMAT=1,+EST=2,+PHASES=16,+STRICT \
	awgn_64qam_blind:awgn:318:+FORMAT=2,+EST=2,+PHASES=16,+STRICT \
	slips_block16:slip_count:320:+SLIDING=0,+WINDOW=16 \
	slips_block32:slip_count:321:+SLIDING=0,+WINDOW=32 \
	slips_block64:slip_count:322:+SLIDING=0,+WINDOW=64 \
	slips_sliding16:slip_count:323:+SLIDING=1,+WINDOW=16 \
	slips_sliding32:slip_count:324:+SLIDING=1,+WINDOW=32 \
	slips_sliding64:slip_count:325:+SLIDING=1,+WINDOW=64 \
	throughput_pilot:throughput:331:+WORDS=1024 \
	throughput_modes:throughput:330:+MODES,+WORDS=1024

.PHONY: perf

perf: $(BUILD)/l$(PERF_LANES)/Vtb
	@mkdir -p $(BUILD)/perf
	@echo "LANES = $(PERF_LANES), $(PERF_WORDS) words per point"
	@printf '%s\n' $(PERF_RUNS) | xargs -P $(PERF_JOBS) -I{} sh -c '\
		label=$$(echo {} | cut -d: -f1); test=$$(echo {} | cut -d: -f2); \
		seed=$$(echo {} | cut -d: -f3); args=$$(echo {} | cut -d: -f4 | tr , " "); \
		log=$(BUILD)/perf/$$label.log; \
		$(BUILD)/l$(PERF_LANES)/Vtb +TEST=$$test +SEED=$$seed $$args +WORDS=$(PERF_WORDS) > $$log 2>&1; \
		if grep -q "^PASS " $$log; then echo "pass $$label"; \
		else echo "FAIL $$label: $$(grep -m1 -E "^FAIL|Error|error" $$log)"; fi' \
		| sort -k2 | tee $(BUILD)/perf/summary
	@for figure in rsnr rsnr-summary awgn slips throughput; do \
		echo; echo "$$figure"; grep -h "^TABLE $$figure " $(BUILD)/perf/*.log | cut -d" " -f3- | sort; done
	@awk '$$1 == "pass" { p++ } $$1 == "FAIL" { f++ } \
		END { printf "%d passed, %d failed\n", p, f; exit f > 0 }' $(BUILD)/perf/summary
