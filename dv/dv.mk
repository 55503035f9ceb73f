BUILD ?= build
DV_JOBS ?= 4
DV_WORDS ?= 512
RSNR_WORDS ?= 1954

DV_TB = dv/tb/trg_dpi_pkg.sv dv/tb/trg_tb_if.sv dv/tb/trg_scoreboard.sv \
        dv/tb/trg_monitor.sv dv/tb/trg_stream_driver.sv dv/tb/trg_apb_driver.sv \
        dv/tb/trg_tests.sv dv/tb/trg_tests_regs.sv \
        dv/tb/trg_tests_modes.sv dv/tb/trg_tests_slip.sv dv/tb/trg_tests_lock.sv \
        $(DV_TB_EXTRA) dv/tb/tb_top.sv
DV_MODEL_C ?= $(wildcard dv/model/trg_model*.c)
DV_C = $(abspath $(DV_MODEL_C) dv/model/trg_channel.c $(DV_C_EXTRA))
DV_RTL ?= -f rtl/trg_top.f
DV_CC ?= gcc

DV_BUILD_JOBS ?= 2
DV_VERILATOR = verilator --binary --timing --assert -j $(DV_BUILD_JOBS) --output-split 20000 \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_top --timescale 1ns/1ps \
	-CFLAGS "-O1 -I$(abspath dv/model)" -LDFLAGS -lm

# label, test, seed, plusargs
DV_TESTS = \
	format_qpsk:format:1:+FORMAT=0 \
	format_16qam:format:2:+FORMAT=1 \
	format_64qam:format:3:+FORMAT=2 \
	pilots_s32_o0:pilot_lanes:4:+SPACING=32,+OFFSET=0 \
	pilots_s32_o31:pilot_lanes:5:+SPACING=32,+OFFSET=31 \
	pilots_s64_o63:pilot_lanes:6:+SPACING=64,+OFFSET=63 \
	pilots_s128_o127:pilot_lanes:7:+SPACING=128,+OFFSET=127 \
	phase_wrap:phase_wrap:8: \
	gaps:gaps:9: \
	commit_traffic:commit_traffic:10: \
	reset_datapath:reset_datapath:11: \
	reset_register:reset_register:12: \
	random_regs_1:random_regs:13: \
	random_regs_2:random_regs:14: \
	random_regs_3:random_regs:15: \
	lfsr_jump:lfsr_jump:16: \
	pilot_values:pilot_values:17: \
	rotation_table:rotation_table:18: \
	ber_awgn:ber_awgn:19:+WORDS=2000

-include dv/tests_regs.mk dv/tests_modes.mk dv/tests_perf.mk dv/tests_slip.mk
DV_TESTS += $(DV_TESTS_REGS) $(DV_TESTS_MODES) $(DV_TESTS_PERF) $(DV_TESTS_SLIP)
DV_TESTS_16 = $(DV_TESTS_REGS_16) $(DV_TESTS_MODES_16) $(DV_TESTS_PERF_16) $(DV_TESTS_SLIP_16)
DV_RUNS = $(addprefix 256:,$(DV_TESTS)) $(addprefix 16:,$(DV_TESTS_16))

# tests that fail today and are listed in the README as known issues; they run
# and report, but do not fail the regression
DV_KNOWN := $(shell grep -v '^\#' dv/known_failures.txt 2>/dev/null)

.PHONY: build-256 build-16 test rsnr

$(BUILD)/l%/Vtb: $(DV_TB) $(DV_C) dv/model/trg_channel.h dv/model/trg_model.h $(wildcard rtl/*.sv rtl/*.f)
	@mkdir -p $(@D)/c
	cd $(@D)/c && $(DV_CC) -O2 -std=gnu11 -c $(DV_C) && ar rcs ../libdvc.a *.o
	$(DV_VERILATOR) -GLANES=$* --Mdir $(@D) -o Vtb $(DV_RTL) $(DV_TB) $(abspath $(@D))/libdvc.a \
		> $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

build-256: $(BUILD)/l256/Vtb
build-16: $(BUILD)/l16/Vtb

test: $(BUILD)/l256/Vtb $(if $(DV_TESTS_16),$(BUILD)/l16/Vtb)
	@mkdir -p $(BUILD)/logs
	@printf '%s\n' $(DV_RUNS) | xargs -P $(DV_JOBS) -I{} sh -c '\
		lanes=$$(echo {} | cut -d: -f1); label=$$(echo {} | cut -d: -f2); \
		test=$$(echo {} | cut -d: -f3); seed=$$(echo {} | cut -d: -f4); \
		args=$$(echo {} | cut -d: -f5 | tr , " "); log=$(BUILD)/logs/$$label.log; \
		$(BUILD)/l$$lanes/Vtb +TEST=$$test +SEED=$$seed $$args +WORDS=$(DV_WORDS) > $$log 2>&1; \
		if grep -q "^PASS " $$log; then echo "pass $$label"; \
		elif echo " $(DV_KNOWN) " | grep -q " $$label "; then \
			echo "known $$label: $$(grep -m1 -E "^FAIL|Error|error" $$log)"; \
		else echo "FAIL $$label: $$(grep -m1 -E "^FAIL|Error|error" $$log)"; fi' \
		| sort -k2 | tee $(BUILD)/logs/summary
	@awk '$$1 == "pass" { p++ } $$1 == "FAIL" { f++ } $$1 == "known" { k++ } \
		END { printf "known issues failing: %d\n%d passed, %d failed\n", k, p, f; exit f > 0 }' \
		$(BUILD)/logs/summary

rsnr: $(BUILD)/l256/Vtb
	@mkdir -p $(BUILD)/l256/logs
	$(BUILD)/l256/Vtb +TEST=rsnr +SEED=1 +WORDS=$(RSNR_WORDS) | tee $(BUILD)/l256/logs/rsnr.log
	@grep -q "^PASS " $(BUILD)/l256/logs/rsnr.log

-include dv/perf.mk dv/unit/unit.mk
