ifndef DV_RUNS
include dv/dv.mk
endif

COVERAGE_LABELS = $(foreach run,$(DV_RUNS),$(word 2,$(subst :, ,$(run))))
COVERAGE_MINIMUM ?= 90

# Functions that only ever see constant arguments: they fill tables at
# elaboration or take loop indices, so the build folds them and simulation
# never reaches their lines. They are given by file and name, and their line
# ranges are looked up at every build so that the exclusions follow edits.
COVERAGE_CONSTANT = \
	trg_bps_lane:log2_floor trg_bps_lane:odd_rest \
	trg_cordic:step_table \
	trg_ingress_lfsr:lfsr_step trg_ingress_lfsr:jump_matrix trg_ingress_lfsr:output_rows \
	trg_lfsr_jump:jump_steps \
	trg_pilot_est_slope:steps_per_word trg_pilot_est_slope:cover_table \
	trg_pilot_est_slope:last_table trg_pilot_est_slope:shift_table

.PHONY: coverage

$(BUILD)/coverage_constant.vlt: dv/coverage.mk $(wildcard rtl/*.sv)
	@mkdir -p $(@D)
	@echo '`verilator_config' > $@.tmp
	@for entry in $(COVERAGE_CONSTANT); do \
	  file=rtl/$${entry%%:*}.sv; name=$${entry#*:}; \
	  first=$$(grep -n -m1 "^ *function .*[ ]$$name *(" $$file | cut -d: -f1); \
	  last=$$(test -n "$$first" && awk -v first=$$first 'NR > first && /endfunction/ { print NR; exit }' $$file); \
	  if [ -z "$$last" ]; then echo "no function $$name in $$file"; rm -f $@.tmp; exit 1; fi; \
	  echo "coverage_off -file \"*$$file\" -lines $$first-$$last" >> $@.tmp; \
	done
	@mv $@.tmp $@

# data of the last make test: one log and one coverage file for every label
coverage:
	python3 scripts/coverage.py $(BUILD)/logs $(COVERAGE_LABELS) --code $(BUILD)/coverage \
	  --minimum $(COVERAGE_MINIMUM)
