BUILD ?= build
# make lint runs Verilator and slang at every shipped size. The Verilator run
# at LANES = 256 took 8 min 21 s at 6.0 GB peak on a shared machine. Yosys
# does not hold that build with the complete BPS in 24 GB, so make elab runs
# reduced.
LINT_LANES ?= 256 16 4
SLANG_LANES ?= 256 16 4
ELAB_LANES ?= 16 4
RTL_F := rtl/trg_top.f
RTL_SRC := $(shell cat $(RTL_F))
export TMPDIR := /tmp

.PHONY: all lint elab test mutants sim tables clean

# one test on one model: TEST, SEED, SIM_LANES, SIM_ARGS
SIM_LANES ?= 16
SIM_ARGS ?= +WORDS=512
SIM_SECONDS ?= 600
SIM_COVERAGE = $(call dv_coverage_file,$(BUILD)/sim/$(TEST))
MUTANT_JOBS ?= 4

all: lint elab test

lint: $(RTL_SRC)
	@for lanes in $(LINT_LANES); do \
	  echo "lint LANES=$$lanes"; \
	  verilator --lint-only -Wall --top-module trg_top -GLANES=$$lanes rtl/lint.vlt -f $(RTL_F) || exit 1; \
	done
	@for lanes in $(SLANG_LANES); do \
	  echo "slang LANES=$$lanes"; \
	  slang --quiet -f $(RTL_F) --top trg_top -G LANES=$$lanes || exit 1; \
	done

elab: $(RTL_SRC)
	@mkdir -p $(BUILD); for lanes in $(ELAB_LANES); do \
	  echo "elab LANES=$$lanes"; \
	  yosys -q -l $(BUILD)/elab_$$lanes.log -p "read_slang -f $(RTL_F) --top trg_top -G LANES=$$lanes; hierarchy -check -top trg_top; proc; flatten; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" || exit 1; \
	done

$(RTL_SRC): ;

tables:
	python3 scripts/gen_tables.py rtl/trg_tables_pkg.sv

# the mutant builds share one job server, MUTANT_JOBS wide unless make -j gives
# one; MUTANT_ROWS names a subset of rows (M05,M17), all rows if empty
MUTANT_ROWS ?=
mutants:
	+python3 scripts/mutants.py run --build $(abspath $(BUILD))/mutants --cache $(DV_CACHE_DIR) \
	  --jobs $(MUTANT_JOBS) --rows "$(MUTANT_ROWS)"

sim: $(BUILD)/l$(SIM_LANES)/Vtb
	@echo '$(TEST) $(BUILD)/l$(SIM_LANES)/Vtb +TEST=$(TEST) +SEED=$(SEED) $(SIM_ARGS) $(SIM_COVERAGE)' | \
	  python3 scripts/verdict.py $(BUILD)/sim --jobs 1 --seconds $(SIM_SECONDS)

clean:
	rm -rf $(BUILD)

-include dv/dv.mk
-include syn/syn.mk dv/formal/formal.mk dv/qloss.mk dv/coverage.mk dv/gate/gate.mk
