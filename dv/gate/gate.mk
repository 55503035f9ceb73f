GATE_LANES ?= 4
GATE_DIR ?= $(abspath $(BUILD))/gate
GATE_SECONDS ?= 1800
GATE_FLOW = $(GATE_DIR)/flow
GATE_RESULTS = $(GATE_FLOW)/results/asap7/trg_top_l$(GATE_LANES)/base
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_TIME = /usr/bin/time -f 'wall %e s, peak %M KB'
GATE_RUN_TIME = /usr/bin/time -f "wall %e s, peak %M KB"

.PHONY: gate gate-synth

gate-synth: $(GATE_RESULTS)/1_2_yosys.v

# whole top through the flow synthesis of make synth
$(GATE_RESULTS)/1_2_yosys.v: $(SYN_SRC)
	@rm -rf $(GATE_FLOW); mkdir -p $(GATE_FLOW)
	@echo "synth trg_top LANES=$(GATE_LANES)"
	@$(GATE_TIME) -o $(GATE_DIR)/synth.time $(call ORFS,synth,$(GATE_FLOW)) TRG_TOP=trg_top TRG_LANES=$(GATE_LANES) \
		WORK_HOME=$(GATE_FLOW) $(SYN_FLOW_ARGS) synth > $(GATE_FLOW)/flow.log 2>&1 || \
		(tail -n 20 $(GATE_FLOW)/flow.log; exit 1)
	@cat $(GATE_DIR)/synth.time

GATE_NETLIST = $(GATE_DIR)/trg_top_gate.v

# the flow's hierarchical netlist with its top renamed, so that both benches
# instantiate trg_top_gate
$(GATE_NETLIST): $(GATE_RESULTS)/1_2_yosys.v
	sed 's/^module trg_top(/module trg_top_gate(/' $< > $@
	@grep -q '^module trg_top_gate(' $@ || (echo "no trg_top in $<"; exit 1)

# Each cell becomes the logic function of its Liberty entry, since the
# platform's cell models hold UDP tables that Verilator cannot read. Every
# module instantiated by the top, or by a module named in GATE_SPLIT, is a
# unit: it is kept, with everything below it flattened into it, and written to
# its own file. A cell without a function (a clock gate) would stay a black
# box, which the conversion refuses.
GATE_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GATE_PLAIN = $(GATE_DIR)/plain
GATE_SPLIT ?= trg_bps

$(GATE_PLAIN)/units.txt: $(GATE_NETLIST) dv/gate/plain_units.tcl
	@test -n "$(GATE_LIBERTY)" || (echo "no ASAP7 Liberty files under $(FLOW_HOME)"; exit 1)
	@rm -rf $(GATE_PLAIN); mkdir -p $(GATE_PLAIN)
	$(GATE_TIME) -o $(GATE_DIR)/plain.time yosys -q -l $(GATE_DIR)/plain.log -c dv/gate/plain_units.tcl \
		-- $< trg_top_gate $(GATE_PLAIN) "$(GATE_SPLIT)" $(GATE_LIBERTY) > /dev/null || \
		(tail -20 $(GATE_DIR)/plain.log; exit 1)
	@cat $(GATE_DIR)/plain.time

# stimulus and expected words of one configuration, written by the C model
GATE_SEED ?= 107
GATE_VECTOR_ARGS ?= FORMAT=1 EST=2 PHASES=16 SLIDING=0 WINDOW=16 JOINT=1 POL_AVG=0 \
	LOCK=0x00010123 STEP=150 GAPS=5 WORDS=96
GATE_VECTORS = $(GATE_DIR)/vectors

$(GATE_DIR)/trg_gate_vectors: dv/gate/trg_gate_vectors.c $(call dv_objects,$(DV_MODEL_C) dv/model/trg_channel.c)
	@mkdir -p $(@D)
	$(DV_CC) $(DV_CFLAGS) $^ -o $@ -lm

.PHONY: gate-vectors
gate-vectors: $(GATE_DIR)/trg_gate_vectors
	@mkdir -p $(GATE_VECTORS)
	$< $(GATE_VECTORS) $(GATE_LANES) $(GATE_SEED) $(GATE_VECTOR_ARGS) | tee $(GATE_VECTORS)/vectors.log

# registers start at random values (+verilator+rand+reset+2 in the runs)
GATE_BENCH_OPTIONS = --binary --timing --output-split 20000 -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps --x-initial unique --x-assign unique --top-module tb_gate_vectors -GLANES=$(GATE_LANES)
GATE_BENCH_VERILATOR = verilator --verilate-jobs $(DV_BUILD_JOBS) $(GATE_BENCH_OPTIONS)

# The whole plain netlist does not fit one Verilator process here, and the
# planning step of --hierarchical holds all of it as well. Each unit is
# therefore verilated and compiled on its own into a library, one at a time
# and inner units first, and the bench is built on the top with the wrappers
# of the units. A library newer than both its unit's file and the stamp below
# is kept. The libraries are linked outer units first, so that each finds the
# inner ones it calls.
# Verilator would join the C++ of a large unit into one file per build job,
# which gcc takes hours over, so that grouping is turned off. The DFG
# optimizer takes trg_bps past 7 GB (1.5 GB without it), and the units are
# compiled at -O0, which builds about four times faster than -O1.
GATE_LIB_OPTIONS = --cc --build --output-split 20000 --output-groups 0 -fno-dfg -Wno-fatal -Wno-lint \
	-Wno-style --x-initial unique --x-assign unique -CFLAGS -O0
GATE_LIB_VERILATOR = verilator --verilate-jobs $(DV_BUILD_JOBS) --build-jobs $(DV_BUILD_JOBS) $(GATE_LIB_OPTIONS)
GATE_LIB = $(GATE_DIR)/lib

# Each stamp holds the Verilator version and the options that shape a build,
# job counts aside, and a library or bench older than its stamp is built
# again. A stamp is rewritten only when its text changes. The comparison runs
# Verilator, so it is made only when a goal of this file is given.
GATE_LIB_STAMP = $(GATE_LIB)/options.txt
GATE_BENCH_STAMP = $(GATE_DIR)/bench_options.txt
GATE_VERSION := $(if $(filter gate% $(GATE_DIR)/%,$(MAKECMDGOALS) $(abspath $(MAKECMDGOALS))),$(shell verilator --version))
GATE_LIB_TEXT = $(strip $(GATE_VERSION) $(GATE_LIB_OPTIONS))
GATE_BENCH_TEXT = $(strip $(GATE_VERSION) $(GATE_BENCH_OPTIONS))
GATE_LIB_SAVED = $(strip $(file < $(GATE_LIB_STAMP)))
GATE_BENCH_SAVED = $(strip $(file < $(GATE_BENCH_STAMP)))

ifneq ($(GATE_VERSION),)
ifneq ($(GATE_LIB_SAVED),$(GATE_LIB_TEXT))
$(GATE_LIB_STAMP): gate-stamp-force
endif
ifneq ($(GATE_BENCH_SAVED),$(GATE_BENCH_TEXT))
$(GATE_BENCH_STAMP): gate-stamp-force
endif
endif

.PHONY: gate-stamp-force
gate-stamp-force:

$(GATE_LIB_STAMP):
	@mkdir -p $(@D)
	echo '$(GATE_LIB_TEXT)' > $@

$(GATE_BENCH_STAMP):
	@mkdir -p $(@D)
	echo '$(GATE_BENCH_TEXT)' > $@

$(GATE_DIR)/top/Vtb: dv/gate/tb_gate_vectors.sv $(GATE_PLAIN)/units.txt $(GATE_LIB_STAMP) $(GATE_BENCH_STAMP)
	@mkdir -p $(GATE_LIB); wrappers=; \
	for unit in $$(cat $(GATE_PLAIN)/units.txt); do \
	  if test $(GATE_LIB)/$$unit.a -nt $(GATE_PLAIN)/$$unit.v && test $(GATE_LIB)/$$unit.a -nt $(GATE_LIB_STAMP); then \
	    wrappers="$$wrappers $(GATE_LIB)/$$unit/$$unit.sv"; continue; \
	  fi; \
	  echo "verilate $$unit"; rm -rf $(GATE_LIB)/$$unit $(GATE_LIB)/$$unit.a; \
	  $(GATE_TIME) -o $(GATE_LIB)/$$unit.time $(GATE_LIB_VERILATOR) --lib-create $$unit --top-module $$unit \
	    --Mdir $(GATE_LIB)/$$unit $(GATE_PLAIN)/$$unit.v $$wrappers > $(GATE_LIB)/$$unit.log 2>&1 || \
	    { tail -40 $(GATE_LIB)/$$unit.log; exit 1; }; \
	  mv $(GATE_LIB)/$$unit/lib$$unit.a $(GATE_LIB)/$$unit.a && cat $(GATE_LIB)/$$unit.time || exit 1; \
	  wrappers="$$wrappers $(GATE_LIB)/$$unit/$$unit.sv"; \
	done
	@rm -rf $(@D); mkdir -p $(@D)
	$(GATE_TIME) -o $(@D)/build.time $(GATE_BENCH_VERILATOR) --Mdir $(@D) -o Vtb --build-jobs $(DV_BUILD_JOBS) \
		-CFLAGS -O1 dv/gate/tb_gate_vectors.sv $(GATE_PLAIN)/trg_top_gate.v \
		$$(for unit in $$(tac $(GATE_PLAIN)/units.txt); do echo $(GATE_LIB)/$$unit/$$unit.sv $(GATE_LIB)/$$unit.a; done) \
		> $(GATE_DIR)/top.log 2>&1 || (tail -40 $(GATE_DIR)/top.log; exit 1)
	@cat $(@D)/build.time

# the same bench and vectors on the RTL top
$(GATE_DIR)/rtl/Vtb: dv/gate/tb_gate_vectors.sv dv/gate/trg_top_gate_rtl.sv $(RTL_SRC) $(GATE_BENCH_STAMP)
	@mkdir -p $(@D)
	@rm -f $@
	$(GATE_TIME) -o $(@D)/build.time $(GATE_BENCH_VERILATOR) --Mdir $(@D) -o Vtb --build-jobs $(DV_BUILD_JOBS) \
		+define+TRG_GATE_LANES=$(GATE_LANES) -f $(RTL_F) dv/gate/trg_top_gate_rtl.sv \
		dv/gate/tb_gate_vectors.sv > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
	@cat $(@D)/build.time

$(GATE_DIR)/reset.vvp: dv/gate/tb_gate_reset.sv $(GATE_NETLIST)
	$(GATE_TIME) -o $(GATE_DIR)/reset_build.time iverilog -g2012 -o $@ -s tb_gate_reset \
		-P tb_gate_reset.LANES=$(GATE_LANES) dv/gate/tb_gate_reset.sv $(GATE_NETLIST) \
		$(GATE_CELL_MODELS) > $(GATE_DIR)/reset_build.log 2>&1 || (tail -40 $(GATE_DIR)/reset_build.log; exit 1)
	@cat $(GATE_DIR)/reset_build.time

# The planted runs must fail: one output bit inverted, and no reset at all.
# They are listed as expected failures, and the summary must show them so.
gate_vector_runs = '$(1) $(GATE_RUN_TIME) $(2) +verilator+rand+reset+2 +VECTORS=$(GATE_VECTORS)' \
	'$(1)_fault $(GATE_RUN_TIME) $(2) +verilator+rand+reset+2 +VECTORS=$(GATE_VECTORS) +GATE_FAULT'
GATE_RESET_RUNS = 'gate_reset $(GATE_RUN_TIME) vvp -n $(GATE_DIR)/reset.vvp' \
	'gate_no_reset $(GATE_RUN_TIME) vvp -n $(GATE_DIR)/reset.vvp +NO_RESET'

GATE_VECTOR_FAULT = FAIL gate vectors: [0-9]+ errors, [0-9]+ of [0-9]+ words came out

# runs, log folder, planted label, its failure line
define gate_verdict
	@mkdir -p $(2); echo '$(3) $(4)' > $(2)/planted.txt
	@printf '%s\n' $(1) | python3 scripts/verdict.py $(2) --known $(2)/planted.txt \
		--jobs 2 --seconds $(GATE_SECONDS) --title "gate LANES=$(GATE_LANES)"
	@grep -q "^known $(3):" $(2)/summary || { echo "$(3) was not caught"; exit 1; }
endef

.PHONY: gate-test gate-test-rtl gate-reset

gate-test: $(GATE_DIR)/top/Vtb gate-vectors
	$(call gate_verdict,$(call gate_vector_runs,gate_test,$<),$(GATE_DIR)/logs_test,gate_test_fault,$(GATE_VECTOR_FAULT))

gate-test-rtl: $(GATE_DIR)/rtl/Vtb gate-vectors
	$(call gate_verdict,$(call gate_vector_runs,gate_rtl,$<),$(GATE_DIR)/logs_rtl,gate_rtl_fault,$(GATE_VECTOR_FAULT))

gate-reset: $(GATE_DIR)/reset.vvp
	$(call gate_verdict,$(GATE_RESET_RUNS),$(GATE_DIR)/logs_reset,gate_no_reset,FAIL gate_reset: [0-9]+ errors in [0-9]+ cycles after reset)

gate: gate-test gate-reset
