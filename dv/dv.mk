BUILD ?= build
DV_JOBS ?= 4
DV_WORDS ?= 512
RSNR_WORDS ?= 1954

DV_TB = dv/tb/trg_dpi_pkg.sv dv/tb/trg_tb_if.sv dv/tb/trg_scoreboard.sv \
        dv/tb/trg_monitor.sv dv/tb/trg_stream_driver.sv dv/tb/trg_apb_driver.sv \
        dv/tb/trg_tests.sv dv/tb/trg_tests_regs.sv \
        dv/tb/trg_tests_modes.sv dv/tb/trg_tests_slip.sv dv/tb/trg_tests_lock.sv \
        dv/tb/trg_tests_commit.sv \
        $(DV_TB_EXTRA) dv/tb/tb_top.sv
DV_MODEL_C ?= $(wildcard dv/model/trg_model*.c)
DV_C = $(DV_MODEL_C) dv/model/trg_channel.c $(DV_C_EXTRA)
DV_RTL ?= -f rtl/trg_top.f
DV_CC ?= gcc
DV_SECONDS ?= 1200
VERILATOR_ROOT ?= $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)

# compiler cache in the build folder, shared by every model and mutant
DV_CACHE_DIR ?= $(abspath $(BUILD))/ccache
DV_CCACHE ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
DV_CACHE_SLOPPINESS = pch_defines,time_macros,include_file_mtime,include_file_ctime
DV_CACHE_ENV = $(if $(DV_CCACHE),CCACHE_DIR=$(DV_CACHE_DIR) CCACHE_BASEDIR=$(CURDIR) \
	CCACHE_NOHASHDIR=1 CCACHE_MAXSIZE=40G CCACHE_SLOPPINESS=$(DV_CACHE_SLOPPINESS))

# Verilation and the C++ compile are separate steps, so that the compile joins
# the job server of an enclosing make -j. Without one it runs DV_BUILD_JOBS
# wide. Files are never grouped, because a group changes with any of its
# modules and would miss the cache. Constructors and initial code build at -O0.
DV_BUILD_JOBS ?= 2
DV_MAKE_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(DV_BUILD_JOBS))
DV_VERILATOR = verilator --cc --exe --main --timing --assert --verilate-jobs $(DV_BUILD_JOBS) \
	--output-split 20000 --output-groups 0 \
	-Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -CFLAGS "-I$(abspath dv/model)" -LDFLAGS -lm
# The regression model always counts line and branch coverage of rtl/, which
# costs less than a second model (see the verification chapter).
DV_COVERAGE_FILES = dv/coverage.vlt $(BUILD)/coverage_constant.vlt
DV_COVERAGE = --coverage-line $(DV_COVERAGE_FILES)
# every run names its own coverage data file, so parallel runs never share one
dv_coverage_file = +verilator+coverage+file+$(1).dat
DV_COMPILE = $(DV_CACHE_ENV) $(MAKE) -s $(DV_MAKE_JOBS) OBJCACHE=$(DV_CCACHE) \
	OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# C models and DPI code, one object per source for every model of the build
DV_CFLAGS = -O2 -std=gnu11 -Idv/model -I$(VERILATOR_ROOT)/include/vltstd
dv_objects = $(patsubst %.c,$(BUILD)/c/%.o,$(1))

$(BUILD)/c/%.o: %.c $(wildcard dv/model/*.h include/*.h)
	@mkdir -p $(@D)
	$(DV_CACHE_ENV) $(DV_CCACHE) $(DV_CC) $(DV_CFLAGS) -c $< -o $@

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

-include dv/tests_regs.mk dv/tests_modes.mk dv/tests_perf.mk dv/tests_slip.mk dv/tests_reset.mk dv/tests_spec.mk
DV_TESTS += $(DV_TESTS_REGS) $(DV_TESTS_MODES) $(DV_TESTS_PERF) $(DV_TESTS_SLIP) $(DV_TESTS_RESET)
DV_TESTS_16 = $(DV_TESTS_REGS_16) $(DV_TESTS_MODES_16) $(DV_TESTS_PERF_16) $(DV_TESTS_SLIP_16)
DV_TESTS_64 = $(DV_TESTS_MODES_64) $(DV_TESTS_PERF_64)
# The main list runs on the model of DV_LANES, LANES = 16 unless set (see the
# verification chapter for why not 256). Its labels whose word counts are sized
# for LANES = 256 run only there, and each has a twin sized for LANES = 16.
# At LANES = 64 the twins of DV_TESTS_64 join the main list.
DV_LANES ?= 16
DV_SIZED_256 = $(DV_SIZED_256_PERF) $(DV_SIZED_256_MODES) $(DV_SIZED_256_SLIP)
DV_MAIN = $(if $(filter 256,$(DV_LANES)),$(filter-out $(addsuffix :%,$(DV_BELOW_256)),$(DV_TESTS)),$(filter-out $(addsuffix :%,$(DV_SIZED_256)),$(DV_TESTS)))
DV_MAIN += $(if $(filter 64,$(DV_LANES)),$(DV_TESTS_64))
DV_RUNS = $(addprefix $(DV_LANES):,$(DV_MAIN)) $(addprefix 16:,$(DV_TESTS_16))

# Tests that fail today, each named in the README known issues with the
# failure line that it may print. A listed run still runs and reports, and
# fails the regression only on another failure line. An entry label@N excuses
# the runs at LANES = N only, a bare label every lane count.
DV_KNOWN = dv/known_failures.txt
# runs whose label matches this extended regular expression
DV_SELECT ?= .

.PHONY: build-256 build-16 test rsnr

$(BUILD)/c/libdvc.a: $(call dv_objects,$(DV_C))
	rm -f $@ && ar rcs $@ $^

# verilate top module $(1) with the sources and options $(2) into the folder
# of the target and compile it there, with one build log for both steps
define dv_build
	@mkdir -p $(@D)
	@rm -f $@
	$(DV_VERILATOR) --top-module $(1) --Mdir $(@D) -o Vtb $(2) > $(@D)/build.log 2>&1 || \
		(tail -40 $(@D)/build.log; exit 1)
	+$(DV_COMPILE) -C $(@D) -f V$(1).mk >> $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
endef

$(BUILD)/l%/Vtb: $(BUILD)/c/libdvc.a $(DV_TB) $(wildcard rtl/*.sv rtl/*.f) $(DV_COVERAGE_FILES)
	$(call dv_build,tb_top,$(DV_COVERAGE) -GLANES=$* $(DV_RTL) $(DV_TB) $(abspath $<))

build-256: $(BUILD)/l256/Vtb
build-16: $(BUILD)/l16/Vtb

comma := ,
dv_run = $(word 2,$(1))@$(word 1,$(1)) $(BUILD)/l$(word 1,$(1))/Vtb +TEST=$(word 3,$(1)) +SEED=$(word 4,$(1)) \
	$(wordlist 5,$(words $(1)),$(1)) +WORDS=$(DV_WORDS) $(call dv_coverage_file,$(BUILD)/logs/$(word 2,$(1)))

test: $(if $(DV_TESTS),$(BUILD)/l$(DV_LANES)/Vtb) $(if $(DV_TESTS_16),$(BUILD)/l16/Vtb)
	@rm -f $(BUILD)/logs/*.dat
	@printf '%s\n' $(foreach run,$(DV_RUNS),'$(call dv_run,$(subst :, ,$(subst $(comma), ,$(run))))') | \
		grep -E '^[^ @]*($(DV_SELECT))' | python3 scripts/verdict.py $(BUILD)/logs --known $(DV_KNOWN) \
		--jobs $(DV_JOBS) --seconds $(DV_SECONDS)

rsnr: $(BUILD)/l256/Vtb
	@mkdir -p $(BUILD)/l256/logs
	$(BUILD)/l256/Vtb +TEST=rsnr +SEED=1 +WORDS=$(RSNR_WORDS) \
		$(call dv_coverage_file,$(BUILD)/l256/logs/rsnr) | tee $(BUILD)/l256/logs/rsnr.log
	@grep -q "^PASS " $(BUILD)/l256/logs/rsnr.log

-include dv/perf.mk dv/unit/unit.mk
