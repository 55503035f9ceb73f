UNIT_BUILD = $(BUILD)/unit
UNIT_JOBS ?= 4
UNIT_C = $(wildcard dv/model/trg_model*.c) dv/unit/trg_unit.c
UNIT_SV = dv/unit/trg_unit_pkg.sv $(filter-out dv/unit/trg_unit_pkg.sv,$(wildcard dv/unit/*.sv))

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
	bps:16:groups:11:2000 \
	bps:4:groups:12:4000 \
	bps:64:random:41:3000 \
	bps:64:ties:42:400 \
	bps:64:pilots:43:400 \
	bps:64:short:44:800 \
	bps:64:gaps:45:1000 \
	bps:64:groups:46:1500 \
	slip:16:random:21:6000 \
	slip:4:random:22:12000 \
	slip:16:sweep:23:4000 \
	slip:4:sweep:24:8000 \
	slip:16:floor:25:3000 \
	slip:4:floor:26:6000 \
	slip:16:gaps:27:3000 \
	slip:16:short:28:2000 \
	slip:16:slots:29:3000 \
	slip:4:slots:30:6000 \
	slip:64:random:51:6000 \
	slip:64:sweep:52:4000 \
	slip:64:floor:53:3000 \
	slip:64:gaps:54:3000 \
	slip:64:short:55:2000 \
	slip:64:slots:56:4000

.PHONY: test-unit unit-build

$(BUILD)/c/libunit.a: $(call dv_objects,$(UNIT_C))
	rm -f $@ && ar rcs $@ $^

# a model folder is named bench_lanes
unit_bench = $(word 1,$(subst _, ,$(1)))
unit_args = -GLANES=$(word 2,$(subst _, ,$(1))) -f rtl/trg_top.f $(UNIT_SV) \
	dv/unit/$(call unit_bench,$(1))/tb_$(call unit_bench,$(1)).sv

$(UNIT_BUILD)/%/Vtb: $(BUILD)/c/libunit.a $(UNIT_SV) $(wildcard dv/unit/*/tb_*.sv) \
		$(wildcard rtl/*.sv rtl/*.f)
	$(call dv_build,tb_$(call unit_bench,$*),$(call unit_args,$*) $(abspath $<))

UNIT_MODELS = $(sort $(foreach r,$(UNIT_RUNS),$(UNIT_BUILD)/$(word 1,$(subst :, ,$(r)))_$(word 2,$(subst :, ,$(r)))/Vtb))
unit_run = $(word 1,$(1))$(word 2,$(1))_$(word 3,$(1))_$(word 4,$(1)) \
	$(UNIT_BUILD)/$(word 1,$(1))_$(word 2,$(1))/Vtb +TEST=$(word 3,$(1)) +SEED=$(word 4,$(1)) +WORDS=$(word 5,$(1))

unit-build: $(UNIT_MODELS)

test-unit: $(UNIT_MODELS)
	@printf '%s\n' $(foreach run,$(UNIT_RUNS),'$(call unit_run,$(subst :, ,$(run)))') | \
		python3 scripts/verdict.py $(UNIT_BUILD)/logs --known $(DV_KNOWN) --title "unit benches" \
		--jobs $(UNIT_JOBS) --seconds $(DV_SECONDS)
