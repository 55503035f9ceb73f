BUILD ?= build
QLOSS_BUILD ?= $(BUILD)/qloss
QLOSS_CC ?= gcc
QLOSS_JOBS ?= 4
QLOSS_WORDS ?= 4000
QLOSS_SEED ?= 1

# BPS widths as G:RW:KW:EMAX. The first set is the one in trg_pkg, and the
# second is wide enough to stand for an unquantized search.
QLOSS_WIDTHS ?= 4:8:6:15 6:12:12:4095 3:6:6:7 3:5:6:7 3:6:5:7 3:6:7:7 3:6:6:15 \
	4:7:6:7 4:7:6:15 4:7:5:15 4:7:7:15

# format, mode, linewidth (Hz), dispersion (ps/nm), first SNR (dB, 0 starts
# just below theory); 16 phases, sliding 32, joint
QLOSS_RUNS ?= 16qam:pb:100e3:0:0 16qam:blind:100e3:0:0 64qam:pb:100e3:0:0 \
	64qam:blind:100e3:0:0 qpsk:pb:100e3:0:0 qpsk:blind:100e3:0:0 \
	16qam:pb:1e6:10000:15.5 16qam:blind:1e6:10000:15.5

QLOSS_SRC = dv/model/trg_qloss.c $(wildcard dv/model/trg_model*.c) dv/model/trg_channel.c
QLOSS_BINS = $(foreach w,$(QLOSS_WIDTHS),$(QLOSS_BUILD)/trg_qloss_$(subst :,_,$(w)))

.PHONY: qloss

$(QLOSS_BUILD)/trg_qloss_%: $(QLOSS_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	set -- $(subst _, ,$*); $(QLOSS_CC) -O2 -std=gnu11 -Idv/model -DTRG_BPS_GRID=$$1 \
		-DTRG_BPS_RED_W=$$2 -DTRG_BPS_COEF_SHIFT=$$3 -DTRG_BPS_ERR_MAX=$$4 -o $@ $(QLOSS_SRC) -lm

# every run prints one result line; a run that fails leaves none and fails
# the target. A result newer than its program is kept.
qloss: $(QLOSS_BINS)
	@mkdir -p $(QLOSS_BUILD)/logs
	@for w in $(QLOSS_WIDTHS); do for r in $(QLOSS_RUNS); do echo $$w $$r; done; done | \
	xargs -P $(QLOSS_JOBS) -L 1 sh -c '\
		widths=$$(echo $$0 | tr : _); set -- $$(echo $$1 | tr : " "); \
		program=$(QLOSS_BUILD)/trg_qloss_$$widths; \
		log=$(QLOSS_BUILD)/logs/$$widths-$$1-$$2-$$3-$$4.log; \
		if [ $$log -nt $$program ] && grep -q "^result" $$log; then exit 0; fi; \
		$$program -f $$1 -m $$2 -l $$3 -d $$4 -r $$5 -n $(QLOSS_WORDS) -s $(QLOSS_SEED) \
			> $$log 2>&1 || { echo "FAIL $$log"; tail -1 $$log; }'
	@cat $(QLOSS_BUILD)/logs/*.log | grep '^result' | sort > $(QLOSS_BUILD)/results
	@awk '{ printf "%-6s %-6s %-5s %-6s %-5s %-6s %-8s %-6s loss %6.3f cost %6.3f\n", \
		$$2, $$3, $$4, $$5, $$6, $$7, $$8, $$9, $$17, $$19 }' $(QLOSS_BUILD)/results
	@test $$(wc -l < $(QLOSS_BUILD)/results) -eq $$(( $(words $(QLOSS_WIDTHS)) * $(words $(QLOSS_RUNS)) ))

# Pilot-only mode with phase noise off: both models on one channel per run,
# format, pilot averaging across polarizations and spacing, with the carrier
# turned by 0.5 rad as in the AWGN test. The program built with the package
# widths serves, because the search is idle in this mode.
PILOT_NOISE_WORDS ?= 4000
PILOT_NOISE_PHASE ?= 0.5
PILOT_NOISE_RUNS ?= qpsk:0:32 qpsk:1:32 16qam:0:32 16qam:1:32 64qam:0:32 64qam:1:32
PILOT_NOISE_DIR = $(QLOSS_BUILD)/pilot
PILOT_NOISE_PROGRAM = $(QLOSS_BUILD)/trg_qloss_$(subst :,_,$(firstword $(QLOSS_WIDTHS)))

.PHONY: pilot-noise

pilot-noise: $(PILOT_NOISE_PROGRAM)
	@mkdir -p $(PILOT_NOISE_DIR)
	@rm -f $(PILOT_NOISE_DIR)/*.log
	@printf '%s\n' $(PILOT_NOISE_RUNS) | xargs -P $(QLOSS_JOBS) -L 1 sh -c '\
		set -- $$(echo $$0 | tr : " "); log=$(PILOT_NOISE_DIR)/$$1-avg$$2-s$$3.log; \
		$(PILOT_NOISE_PROGRAM) -f $$1 -m pilot -v $$2 -S $$3 -o $(PILOT_NOISE_PHASE) -l 0 -d 0 \
			-n $(PILOT_NOISE_WORDS) -s $(QLOSS_SEED) > $$log 2>&1 || { echo "FAIL $$log"; tail -1 $$log; }'
	@cat $(PILOT_NOISE_DIR)/*.log | grep '^pilot ' | sort -k2,2 -k4,4n > $(PILOT_NOISE_DIR)/results
	@echo "penalty at BER 1e-2 in dB, phase error variance in rad^2 at the SNR of BER 1e-2"
	@printf '%-6s %-3s %-4s %-7s %-8s %-10s %-9s %-13s %-22s %s\n' format avg S double bit-true difference \
		predicted from-measured "estimate pred/double" "interpolated pred/double/bit-true"
	@awk '{ printf "%-6s %-3s %-4s %-7.3f %-8.3f %-10.3f %-9.3f %-13.3f %.2e %.2e      %.2e %.2e %.2e\n", \
		$$2, $$4, $$6, $$9, $$11, $$13, $$15, $$17, $$21, $$23, $$29, $$31, $$33 }' $(PILOT_NOISE_DIR)/results
	@test $$(wc -l < $(PILOT_NOISE_DIR)/results) -eq $(words $(PILOT_NOISE_RUNS))

# Blind 64QAM with phase noise off, both models on one channel per run, 16
# phases, joint sliding 32, S = 32 and 16 words per superframe as in the AWGN
# test. A run is LANES:LOOP:seed:carrier (rad). LOOP 0 stops the loop, so the
# coarse phase stays 0 and the carrier sits 0 to pi/64 from the test angle
# 5pi/32. With the loop on (0xa51) the carrier is the 0.5 rad of the AWGN test.
# The 0xa41 runs take GAIN_P = 4, at which err >>> GAIN_P drops no bit at
# LANES = 256.
BLIND_GRID_WORDS ?= 4000
BLIND_GRID_SEEDS ?= 318 319 320 321 322 323 324 325
BLIND_GRID_RUNS ?= 16:0:1:0.490874 16:0:1:0.503146 16:0:1:0.515418 16:0:1:0.527689 \
	16:0:1:0.539961 256:0:1:0.539961 \
	$(foreach l,16 256,$(foreach s,$(BLIND_GRID_SEEDS),$(l):0xa51:$(s):0.5)) \
	256:0xa41:318:0.5 256:0xa41:319:0.5
BLIND_GRID_DIR = $(QLOSS_BUILD)/blind

.PHONY: blind-grid

blind-grid: $(PILOT_NOISE_PROGRAM)
	@mkdir -p $(BLIND_GRID_DIR)
	@rm -f $(BLIND_GRID_DIR)/*.log
	@printf '%s\n' $(BLIND_GRID_RUNS) | xargs -P $(QLOSS_JOBS) -L 1 sh -c '\
		set -- $$(echo $$0 | tr : " "); log=$(BLIND_GRID_DIR)/l$$1-loop$$2-s$$3-$$4.log; \
		$(PILOT_NOISE_PROGRAM) -f 64qam -m blind -L $$1 -g $$2 -s $$3 -o $$4 -l 0 -d 0 -F 16 \
			-n $$(( $(BLIND_GRID_WORDS) * 256 / $$1 )) > $$log 2>&1 || { echo "FAIL $$log"; tail -1 $$log; }'
	@cat $(BLIND_GRID_DIR)/*.log | grep '^offset ' | sort -k7,7 -k5,5n -k9,9n -k11,11n \
		> $(BLIND_GRID_DIR)/results
	@echo "blind 64QAM, phase noise off, each pair bit-true and double: mean coarse phase and offset of"
	@echo "the residual carrier from the nearest test angle in rad, derotation error variance in rad^2"
	@echo "over the symbols within pi/4, penalty at BER 1e-2 in dB"
	@printf '%-5s %-5s %-4s %-7s %-15s %-15s %-17s %-9s %-9s %-9s %-9s %s\n' lanes loop seed carrier \
		coarse offset variance wrong slips corrected detector penalty
	@awk '{ printf "%-5s %-5s %-4s %-7s %7.4f %7.4f %7.4f %7.4f %.2e %.2e %4s %-4s %4s %-4s %4s %-4s %4s %-4s %.3f %.3f\n", \
		$$5, $$7, $$9, $$11, $$15, $$16, $$18, $$19, $$21, $$22, $$24, $$25, $$27, $$28, $$30, $$31, \
		$$33, $$34, $$39, $$40 }' $(BLIND_GRID_DIR)/results
	@test $$(wc -l < $(BLIND_GRID_DIR)/results) -eq $(words $(BLIND_GRID_RUNS))
