PERF_JOBS ?= 4
PERF_LANES ?= 256
# 10^6 payload symbols at S = 32
PERF_WORDS ?= $(shell expr 2020 \* 256 / $(PERF_LANES))
PERF_DIR ?= $(BUILD)/perf/l$(PERF_LANES)
# runs whose label matches this extended regular expression
PERF_SELECT ?= .

# A model built elsewhere can be named with PERF_MODEL; it is run as it is
# and never rebuilt from this tree.
ifdef PERF_MODEL
PERF_VTB = $(PERF_MODEL)
else
PERF_VTB = $(BUILD)/l$(PERF_LANES)/Vtb
endif

PERF_RSNR = +POINTS=4,+DOUBLE
PERF_SLIPS = block:0 sliding:1
PERF_WINDOWS = 16 32 64
PERF_JOINT = joint:1 pol:0
PERF_MODES = pb:1 blind:2
perf_field = $(word $(2),$(subst :, ,$(1)))

# one slip run per estimation mode and averaging mode, seeded by its fields
PERF_SLIP_RUNS = $(foreach m,$(PERF_MODES),$(foreach a,$(PERF_SLIPS),$(foreach w,$(PERF_WINDOWS),$(foreach j,$(PERF_JOINT),\
	slips_$(call perf_field,$(m),1)_$(call perf_field,$(a),1)$(w)_$(call perf_field,$(j),1):slip_count:$\
	4$(call perf_field,$(m),2)$(call perf_field,$(a),2)$(w)$(call perf_field,$(j),2):$\
	+EST=$(call perf_field,$(m),2),+SLIDING=$(call perf_field,$(a),2),+WINDOW=$(w),+JOINT=$(call perf_field,$(j),2)))))

# Blind 64QAM runs on seven more seeds, because its penalty depends on where
# the residual carrier falls between two test angles, and that changes with
# the seed.
PERF_AWGN_SEEDS = 319 320 321 322 323 324 325
PERF_AWGN_SEED_RUNS = $(foreach s,$(PERF_AWGN_SEEDS),awgn_64qam_blind_s$(s):awgn:$(s):+FORMAT=2,+EST=2,+STRICT)

# label, test, seed, plusargs
PERF_RUNS = \
	rsnr_pb_100k:rsnr_cost:301:+EST=1,+LINEWIDTH=100e3,+CD=0,+SNR_LOW=13.75,+SNR_STEP=0.25,$(PERF_RSNR) \
	rsnr_blind_100k:rsnr_cost:302:+EST=2,+LINEWIDTH=100e3,+CD=0,+SNR_LOW=13.75,+SNR_STEP=0.25,$(PERF_RSNR) \
	rsnr_pilot_100k:rsnr_cost:305:+EST=0,+LINEWIDTH=100e3,+CD=0,+SNR_LOW=14,+SNR_STEP=0.25,$(PERF_RSNR) \
	qloss_pb_1m:rsnr_cost:303:+EST=1,+LINEWIDTH=1e6,+CD=10000,+SNR_LOW=15,+SNR_STEP=0.5,$(PERF_RSNR) \
	qloss_blind_1m:rsnr_cost:304:+EST=2,+LINEWIDTH=1e6,+CD=10000,+SNR_LOW=15,+SNR_STEP=0.5,$(PERF_RSNR) \
	throughput_modes:throughput:330:+MODES,+WORDS=1024 \
	$(PERF_SLIP_RUNS) \
	awgn_qpsk_pb:awgn:313:+FORMAT=0,+EST=1,+STRICT \
	awgn_16qam_pb:awgn:314:+FORMAT=1,+EST=1,+STRICT \
	awgn_64qam_pb:awgn:315:+FORMAT=2,+EST=1,+STRICT \
	awgn_qpsk_blind:awgn:316:+FORMAT=0,+EST=2,+STRICT \
	awgn_16qam_blind:awgn:317:+FORMAT=1,+EST=2,+STRICT \
	awgn_64qam_blind:awgn:318:+FORMAT=2,+EST=2,+STRICT \
	$(PERF_AWGN_SEED_RUNS)

PERF_SELECTED = $(shell printf '%s\n' $(PERF_RUNS) | grep -E '^[^:]*($(PERF_SELECT))')

.PHONY: perf perf-table

# Every run writes its log; the table is built from the logs of the runs
# selected and fails on a missed target or a run without figures.
perf: $(if $(PERF_MODEL),,$(PERF_VTB))
	@test -x $(PERF_VTB) || { echo "no model $(PERF_VTB)"; exit 1; }
	@mkdir -p $(PERF_DIR)
	@echo "LANES = $(PERF_LANES), $(PERF_WORDS) words per point, model $(PERF_VTB)"
	@printf '%s\n' $(PERF_SELECTED) | xargs -P $(PERF_JOBS) -I{} sh -c '\
		label=$$(echo {} | cut -d: -f1); test=$$(echo {} | cut -d: -f2); \
		seed=$$(echo {} | cut -d: -f3); args=$$(echo {} | cut -d: -f4 | tr , " "); \
		log=$(PERF_DIR)/$$label.log; start=$$(date +%s); \
		echo "$(PERF_VTB) +TEST=$$test +SEED=$$seed $$args +WORDS=$(PERF_WORDS)" > $$log; \
		$(PERF_VTB) +TEST=$$test +SEED=$$seed $$args +WORDS=$(PERF_WORDS) \
			$(call dv_coverage_file,$(PERF_DIR)/$$label) >> $$log 2>&1; \
		echo "done $$label in $$(( $$(date +%s) - start )) s"'
	@$(MAKE) -s -f $(firstword $(MAKEFILE_LIST)) perf-table

# the table alone, from the logs in PERF_DIR
perf-table:
	@python3 dv/perf_table.py --lanes $(PERF_LANES) --logs $(PERF_DIR) \
		$(foreach r,$(PERF_SELECTED),$(call perf_field,$(r),1):$(call perf_field,$(r),2)) \
		> $(PERF_DIR)/table.md; status=$$?; cat $(PERF_DIR)/table.md; exit $$status
