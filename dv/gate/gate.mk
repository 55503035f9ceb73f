GATE_LANES ?= 4
GATE_DIR ?= $(abspath $(BUILD))/gate
# label, test, seed, plusargs; the first also runs with the planted fault
GATE_TESTS ?= \
	format_16qam:format:2:+FORMAT=1,+WORDS=64 \
	bps_16qam_pb_16_slide16_pol:bps_mode:105:+FORMAT=1,+EST=1,+PHASES=16,+SLIDING=1,+WINDOW=16,+JOINT=0,+WORDS=256
GATE_SECONDS ?= 1800
GATE_FLOW = $(GATE_DIR)/flow
GATE_RESULTS = $(GATE_FLOW)/results/asap7/trg_top_l$(GATE_LANES)/base
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_TB = $(filter-out rtl/% dv/tb/trg_binds.sv,$(DV_TB))
GATE_TIME = /usr/bin/time -f 'wall %e s, peak %M KB'
GATE_RUN_TIME = /usr/bin/time -f "wall %e s, peak %M KB"

.PHONY: gate gate-synth

gate-synth: $(GATE_RESULTS)/1_2_yosys.v

# whole top through the flow synthesis of make synth
$(GATE_RESULTS)/1_2_yosys.v: $(SYN_SRC)
	@rm -rf $(GATE_FLOW); mkdir -p $(GATE_FLOW)
	@echo "synth trg_top LANES=$(GATE_LANES)"
	@$(GATE_TIME) -o $(GATE_DIR)/synth.time $(ORFS) TRG_TOP=trg_top TRG_LANES=$(GATE_LANES) \
		WORK_HOME=$(GATE_FLOW) $(SYN_FLOW_ARGS) synth > $(GATE_FLOW)/flow.log 2>&1 || \
		(tail -n 20 $(GATE_FLOW)/flow.log; exit 1)
	@cat $(GATE_DIR)/synth.time

GATE_NETLIST = $(GATE_DIR)/trg_top_gate.v
GATE_COMB_MODELS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELL_DIR)/*RVT*.v))

# the flow's hierarchical netlist with its top renamed for the stand-in top
$(GATE_NETLIST): $(GATE_RESULTS)/1_2_yosys.v
	sed 's/^module trg_top(/module trg_top_gate(/' $< > $@
	@grep -q '^module trg_top_gate(' $@ || (echo "no trg_top in $<"; exit 1)

# Verilator takes at most 40,000 tokens on a line, so long port lists are split
$(GATE_DIR)/trg_top_gate_split.v: $(GATE_NETLIST)
	awk 'length($$0) > 20000 { gsub(/, /, ",\n") } { print }' $< > $@

# combinational cell models without their UDP tables, which Verilator cannot
# read, and the flip-flop of dv/gate in place of the sequential models
$(GATE_DIR)/cells_verilator.v: $(GATE_COMB_MODELS)
	awk '/^primitive/ { skip = 1 } !skip { print } /^endprimitive/ { skip = 0 }' $^ > $@

# the testbench of make test, without the checkers bound into the RTL
GATE_VERILATOR_CELLS = $(GATE_DIR)/cells_verilator.v dv/gate/DFFHQx4_ASAP7_75t_R.v

$(GATE_DIR)/sim/Vtb: $(BUILD)/c/libdvc.a $(GATE_TB) dv/gate/trg_top.sv $(GATE_DIR)/trg_top_gate_split.v \
		$(GATE_VERILATOR_CELLS)
	@mkdir -p $(@D)
	@rm -f $@
	$(GATE_TIME) -o $(@D)/build.time $(DV_VERILATOR) --top-module tb_top -GLANES=$(GATE_LANES) \
		+define+TRG_GATE_LANES=$(GATE_LANES) --Mdir $(@D) -o Vtb dv/gate/trg_top.sv \
		$(GATE_DIR)/trg_top_gate_split.v $(GATE_VERILATOR_CELLS) $(GATE_TB) $(abspath $<) > $(@D)/build.log 2>&1 || \
		(tail -40 $(@D)/build.log; exit 1)
	+$(GATE_TIME) -a -o $(@D)/build.time env $(DV_COMPILE) -C $(@D) -f Vtb_top.mk >> $(@D)/build.log 2>&1 || \
		(tail -40 $(@D)/build.log; exit 1)
	@cat $(@D)/build.time

$(GATE_DIR)/reset.vvp: dv/gate/tb_gate_reset.sv $(GATE_NETLIST)
	$(GATE_TIME) -o $(GATE_DIR)/reset_build.time iverilog -g2012 -o $@ -s tb_gate_reset \
		-P tb_gate_reset.LANES=$(GATE_LANES) dv/gate/tb_gate_reset.sv $(GATE_NETLIST) \
		$(GATE_CELL_MODELS) > $(GATE_DIR)/reset_build.log 2>&1 || (tail -40 $(GATE_DIR)/reset_build.log; exit 1)
	@cat $(GATE_DIR)/reset_build.time

# The planted runs must fail: one output bit inverted, and no reset at all.
# They are listed as expected failures, and the summary must show them so.
gate_fields = $(subst :, ,$(subst $(comma), ,$(1)))
gate_run = '$(1) $(GATE_RUN_TIME) $(GATE_DIR)/sim/Vtb +TEST=$(word 2,$(2)) +SEED=$(word 3,$(2)) \
	$(wordlist 4,$(words $(2)),$(2)) $(3)'
GATE_TEST_RUNS = $(foreach test,$(GATE_TESTS),$(call gate_run,$(firstword $(subst :, ,$(test))),$(call gate_fields,$(test)))) \
	$(call gate_run,gate_fault,$(call gate_fields,$(firstword $(GATE_TESTS))),+GATE_FAULT)
GATE_RESET_RUNS = 'gate_reset $(GATE_RUN_TIME) vvp -n $(GATE_DIR)/reset.vvp' \
	'gate_no_reset $(GATE_RUN_TIME) vvp -n $(GATE_DIR)/reset.vvp +NO_RESET'

# runs, log folder, planted label
define gate_verdict
	@mkdir -p $(2); echo $(3) > $(2)/planted.txt
	@printf '%s\n' $(1) | python3 scripts/verdict.py $(2) --known $(2)/planted.txt \
		--jobs 2 --seconds $(GATE_SECONDS) --title "gate LANES=$(GATE_LANES)"
	@grep -q "^known $(3):" $(2)/summary || { echo "$(3) was not caught"; exit 1; }
endef

.PHONY: gate-test gate-reset

gate-test: $(GATE_DIR)/sim/Vtb
	$(call gate_verdict,$(GATE_TEST_RUNS),$(GATE_DIR)/logs_test,gate_fault)

gate-reset: $(GATE_DIR)/reset.vvp
	$(call gate_verdict,$(GATE_RESET_RUNS),$(GATE_DIR)/logs_reset,gate_no_reset)

gate: gate-test gate-reset
