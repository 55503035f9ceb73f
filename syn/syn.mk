SYN_DIR ?= $(abspath $(BUILD))/syn
PNR_DIR ?= $(abspath $(BUILD))/pnr
SYN_UNITS ?= trg_ingress trg_pilot_est trg_fo_track trg_interp trg_bps trg_slip trg_comp trg_csr
SYN_LANES ?= 256
SYN_BPS_LANES ?= 16
PNR_LANES ?= 16
# units placed at the reduced lane count: past about 60,000 cells at LANES = 16
PNR_SMALL_UNITS ?= trg_bps trg_interp trg_comp
PNR_SMALL_LANES ?= 4
SYN_CORES ?= 4
# prefix for the flow runs, for example a lock that serializes large jobs
SYN_LAUNCH ?=
# Full-size units take hours with the flow's speed script of ABC, so they are
# mapped with its area script, and modules under 2,000 gate equivalents are
# mapped inside their parent. Keep the limit below the size of trg_sincos.
# Mapped inside a 16-lane group of trg_interp, its 32 tables take that ABC run
# out of memory.
SYN_FLOW_ARGS ?= ABC_AREA=1 SYNTH_MINIMUM_KEEP_SIZE=2000
SYN_SRC = $(RTL_SRC) $(wildcard syn/wrap/*.sv) syn/config.mk syn/constraint.sdc syn/sta.tcl

# wall time and peak memory of each flow call go to <step>_time.txt beside its log
ORFS = $(SYN_LAUNCH) /usr/bin/time -v -o $(2)/$(1)_time.txt env MAKEFLAGS= $(MAKE) \
	--no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) TRG_ROOT=$(CURDIR) NUM_CORES=$(SYN_CORES)

# lane count of a unit: none for trg_csr, $(3) for the units of $(2), else $(4)
unit_lanes = $(if $(filter trg_csr,$(1)),,$(if $(filter $(2),$(1)),$(3),$(4)))
syn_lanes = $(call unit_lanes,$(1),trg_bps,$(SYN_BPS_LANES),$(SYN_LANES))
pnr_lanes = $(call unit_lanes,$(1),$(PNR_SMALL_UNITS),$(PNR_SMALL_LANES),$(PNR_LANES))

.PHONY: synth synth-bps-glue pnr pnr-final

synth:
	@mkdir -p $(SYN_DIR)
	-@$(MAKE) --no-print-directory -k $(foreach unit,$(SYN_UNITS),$(SYN_DIR)/$(unit)/sta.txt)
	@python3 syn/summary.py synth $(SYN_DIR) $(SYN_UNITS) > $(SYN_DIR)/summary.txt; \
		status=$$?; cat $(SYN_DIR)/summary.txt; exit $$status

$(SYN_DIR)/%/sta.txt: $(SYN_SRC)
	@rm -rf $(@D); mkdir -p $(@D)
	@echo "synth $* LANES=$(call syn_lanes,$*)"
	@slang --quiet -f $(RTL_F) $(wildcard syn/wrap/*.sv) --top $*_flat \
		$(addprefix -G LANES=,$(call syn_lanes,$*)) \
		-Werror=width-trunc -Werror=width-expand > $(@D)/wrap.log 2>&1 || (cat $(@D)/wrap.log; exit 1)
	@$(call ORFS,synth,$(@D)) TRG_TOP=$*_flat TRG_LANES=$(call syn_lanes,$*) \
		WORK_HOME=$(@D) $(SYN_FLOW_ARGS) synth > $(@D)/flow.log 2>&1 || (tail -n 20 $(@D)/flow.log; exit 1)
	@$(call ORFS,sta,$(@D)) TRG_TOP=$*_flat TRG_LANES=$(call syn_lanes,$*) \
		WORK_HOME=$(@D) $(SYN_FLOW_ARGS) TRG_REPORT_DIR=$(@D) RUN_SCRIPT=$(abspath syn/sta.tcl) \
		RUN_LOG_NAME_STEM=sta run > $(@D)/sta.log 2>&1 || (tail -n 20 $(@D)/sta.log; exit 1)
	@test -s $@ || (echo "no STA summary for $*"; exit 1)

# trg_bps with its three group modules as black boxes, mapped by plain Yosys
# against the slow-corner libraries: make synth-bps-glue SYN_LANES=64
BPS_GLUE_DIR = $(SYN_DIR)/trg_bps_glue_l$(SYN_LANES)
BPS_GLUE_TOP = trg_bps\$$trg_bps_flat.u_unit
BPS_GLUE_NLDM = $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_
BPS_GLUE_LIBS = $(addprefix -liberty $(BPS_GLUE_NLDM),AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib)

synth-bps-glue:
	@rm -rf $(BPS_GLUE_DIR); mkdir -p $(BPS_GLUE_DIR)
	@echo "bps glue LANES=$(SYN_LANES)"
	@/usr/bin/time -v -o $(BPS_GLUE_DIR)/glue_time.txt yosys -q -t -d -l $(BPS_GLUE_DIR)/glue.log -p "\
		read_slang -f $(RTL_F) syn/wrap/trg_flat_pkg.sv syn/wrap/trg_bps_flat.sv \
		  --top trg_bps_flat -G LANES=$(SYN_LANES) --keep-hierarchy \
		  $(addprefix --blackboxed-module ,trg_bps_group trg_bps_window trg_bps_pick); \
		hierarchy -top $(BPS_GLUE_TOP); \
		synth -top $(BPS_GLUE_TOP) -flatten -run :fine; \
		tee -o $(BPS_GLUE_DIR)/coarse.stat stat; \
		synth -top $(BPS_GLUE_TOP) -flatten -run fine:; \
		dfflibmap -liberty $(BPS_GLUE_NLDM)SEQ_RVT_SS_nldm_220123.lib; \
		abc $(BPS_GLUE_LIBS); \
		opt_clean; \
		tee -o $(BPS_GLUE_DIR)/mapped.stat stat $(BPS_GLUE_LIBS)" \
		> $(BPS_GLUE_DIR)/glue.out 2>&1 || (tail -n 20 $(BPS_GLUE_DIR)/glue.log; exit 1)
	@python3 syn/summary.py glue $(BPS_GLUE_DIR) $(SYN_LANES) > $(BPS_GLUE_DIR)/summary.txt; \
		status=$$?; cat $(BPS_GLUE_DIR)/summary.txt; exit $$status

# one unit at a time: make pnr UNIT=trg_comp
pnr:
	@test -n "$(UNIT)" || (echo "pnr needs UNIT, one of: $(SYN_UNITS)"; exit 1)
	@rm -rf $(PNR_DIR)/$(UNIT); mkdir -p $(PNR_DIR)/$(UNIT)
	@echo "pnr $(UNIT) LANES=$(call pnr_lanes,$(UNIT))"
	-@$(call ORFS,pnr,$(PNR_DIR)/$(UNIT)) TRG_TOP=$(UNIT)_flat TRG_LANES=$(call pnr_lanes,$(UNIT)) \
		TRG_IO_REFERENCE=1 WORK_HOME=$(PNR_DIR)/$(UNIT) > $(PNR_DIR)/$(UNIT)/flow.log 2>&1
	-@test ! -e $(PNR_DIR)/$(UNIT)/results/*/*/*/6_final.odb || $(MAKE) --no-print-directory pnr-final
	@python3 syn/summary.py pnr $(PNR_DIR)/$(UNIT) $(UNIT) > $(PNR_DIR)/$(UNIT)/summary.txt; \
		status=$$?; cat $(PNR_DIR)/$(UNIT)/summary.txt; exit $$status

# slack of each corner and unrouted nets of the routed design of UNIT, read
# into the summary of make pnr
pnr-final:
	@test -n "$(UNIT)" || (echo "pnr-final needs UNIT"; exit 1)
	@rm -f $(PNR_DIR)/$(UNIT)/final.txt
	@$(call ORFS,final,$(PNR_DIR)/$(UNIT)) TRG_TOP=$(UNIT)_flat TRG_LANES=$(call pnr_lanes,$(UNIT)) \
		WORK_HOME=$(PNR_DIR)/$(UNIT) TRG_REPORT_DIR=$(PNR_DIR)/$(UNIT) RUN_SCRIPT=$(abspath syn/final.tcl) \
		RUN_LOG_NAME_STEM=final run > $(PNR_DIR)/$(UNIT)/final.log 2>&1 \
		|| (tail -n 20 $(PNR_DIR)/$(UNIT)/final.log; exit 1)
	@cat $(PNR_DIR)/$(UNIT)/final.txt
