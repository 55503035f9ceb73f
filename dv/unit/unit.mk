UNIT_BUILD = $(BUILD)/unit
UNIT_JOBS ?= 4
UNIT_VERILATOR_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
UNIT_C = $(abspath $(wildcard dv/model/trg_model*.c) dv/unit/trg_unit.c)
UNIT_VERILATOR = verilator --binary --timing --assert -j $(DV_BUILD_JOBS) --output-split 20000 \
	-Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -CFLAGS -O1 -LDFLAGS -lm

# bench:lanes:test:seed:words
UNIT_RUNS = \
	bps:16:random:1:8000 \
	bps:16:random:2:8000 \
	bps:4:random:3:16000 \
	bps:16:ties:4:800 \
	bps:4:ties:5:1600 \
	bps:16:pilots:6:800 \
	bps:4:pilots:7:1600 \
	bps:16:short:8:1500 \
	bps:4:short:9:3000 \
	bps:16:gaps:10:2000 \
	slip:16:random:21:6000 \
	slip:4:random:22:12000 \
	slip:16:sweep:23:4000 \
	slip:4:sweep:24:8000 \
	slip:16:floor:25:3000 \
	slip:4:floor:26:6000 \
	slip:16:gaps:27:3000 \
	slip:16:short:28:2000

.PHONY: test-unit unit-build

$(UNIT_BUILD)/c/libunit.a: $(UNIT_C) dv/model/trg_model_core.h dv/model/trg_model.h
	@mkdir -p $(@D)
	cd $(@D) && $(DV_CC) -O2 -std=gnu11 -I$(abspath dv/model) -I$(UNIT_VERILATOR_ROOT)/include/vltstd \
		-c $(UNIT_C) && ar rcs libunit.a *.o

$(UNIT_BUILD)/%/Vtb: $(UNIT_BUILD)/c/libunit.a dv/unit/trg_unit_pkg.sv $(wildcard dv/unit/*/tb_*.sv) \
		$(wildcard rtl/*.sv rtl/*.f)
	@mkdir -p $(@D)
	@rm -f $@
	bench=$$(echo $* | cut -d_ -f1); lanes=$$(echo $* | cut -d_ -f2); \
	$(UNIT_VERILATOR) --top-module tb_$$bench -GLANES=$$lanes --Mdir $(@D) -o Vtb -f rtl/trg_top.f \
		dv/unit/trg_unit_pkg.sv dv/unit/$$bench/tb_$$bench.sv $(abspath $<) \
		> $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

UNIT_MODELS = $(sort $(foreach r,$(UNIT_RUNS),$(UNIT_BUILD)/$(word 1,$(subst :, ,$(r)))_$(word 2,$(subst :, ,$(r)))/Vtb))

unit-build: $(UNIT_MODELS)

test-unit: $(UNIT_MODELS)
	@mkdir -p $(UNIT_BUILD)/logs
	@printf '%s\n' $(UNIT_RUNS) | xargs -P $(UNIT_JOBS) -I{} sh -c '\
		bench=$$(echo {} | cut -d: -f1); lanes=$$(echo {} | cut -d: -f2); \
		test=$$(echo {} | cut -d: -f3); seed=$$(echo {} | cut -d: -f4); \
		words=$$(echo {} | cut -d: -f5); label=$${bench}$${lanes}_$${test}_$$seed; \
		log=$(UNIT_BUILD)/logs/$$label.log; \
		$(UNIT_BUILD)/$${bench}_$$lanes/Vtb +TEST=$$test +SEED=$$seed +WORDS=$$words > $$log 2>&1; \
		if grep -q "^PASS " $$log; then echo "pass $$label: $$(grep -m1 ^RESULT $$log)"; \
		elif echo " $(DV_KNOWN) " | grep -q " $$label "; then \
			echo "known $$label: $$(grep -m1 -E "^MISMATCH|^FAIL|Error|error" $$log)"; \
		else echo "FAIL $$label: $$(grep -m1 -E "^MISMATCH|^FAIL|Error|error" $$log)"; fi' \
		| sort -k2 | tee $(UNIT_BUILD)/logs/summary
	@awk '$$1 == "pass" { p++ } $$1 == "FAIL" { f++ } $$1 == "known" { k++ } \
		END { printf "unit benches: known issues failing: %d\n%d passed, %d failed\n", k, p, f; \
		exit f > 0 || p == 0 }' \
		$(UNIT_BUILD)/logs/summary
