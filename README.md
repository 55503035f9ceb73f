# Trogon-CPE

Trogon-CPE is a dual-polarization carrier phase recovery engine for a 1.2 Tb/s
coherent optical DSP. It takes 2 x 256 symbols of 8-bit I and Q per clock at
585.9375 MHz (150 GBaud per polarization) and removes laser phase noise and
residual frequency offset with pilot-aided coarse estimation, a frequency
tracking loop, blind phase search and pilot-resolved cycle-slip correction.

```
in ──► trg_ingress ──┬── pilot slots ──► trg_pilot_est ── estimates ──┐
                     │                        ▲     └── slope ──► trg_fo_track
                     │                        └─── NCO cos/sin ◄───────┤
                     └── raw word ─────────────────────────────► trg_interp
                                                                       │ coarse
                                                 trg_bps ◄─────────────┘
                                                   │ fine index
                                          trg_slip ─► trg_comp ──► out
APB4 ◄──► trg_csr: registers, commit, counters, lock state machine
```

## Features

- 512 symbols in and out on every valid clock at a fixed latency of 32
  clocks at LANES = 256, in every mode and through commits. There is no
  backpressure, and valid may drop for any number of clocks.
- QPSK, 16QAM or 64QAM chosen at run time.
- One QPSK pilot every 32, 64 or 128 symbols at a programmable offset, with
  pilot values from a programmable Galois LFSR advanced by a jump matrix.
  Pilots are marked per lane and stay in the output.
- Pilot pair averaging, optional averaging across the polarizations, CORDIC
  phase to 12 bits and parallel-prefix unwrap within and across words.
- Second-order frequency loop and per-lane NCO, tracking up to +/-200 MHz.
- Linear interpolation between pilot estimates with one word of look-ahead.
- Blind phase search with 8 or 16 test phases over +/-pi/8 after the pilot
  stage or +/-pi/4 blind, block or sliding-window averaging over 16, 32 or
  64 symbols, joint or per polarization, on an 8-bit copy of the symbol.
- Pilot-resolved cycle-slip correction in blind mode. Every symbol takes the
  quarter turn nearest to the mean phase of the pilots of its segment, a
  pilot far from both of its judges is left out, and pilots more than 3pi/8
  apart split their segment at its largest step. A payload symbol whose
  search angle lies more than 3pi/32 from that reference moves seven
  eighths of the way to it.
- Per-word lock and slip flags, and a loss-of-lock and reacquisition state
  machine on the pilot and error power of each lock window. Both powers are
  readable as a pilot-based SNR estimate.
- APB4 registers. Mode registers are shadowed and committed at a superframe
  start. Saturating counters of slips, corrected symbols, lock losses and
  superframes have a snapshot and a clear command.

The reference manual is in `doc/` (reStructuredText). Its interface chapter
specifies the ports, registers and ordering, the algorithm chapter the
bit-true arithmetic, and the physical design chapter the synthesis and layout
flow. Software uses the register header `include/trg_cpe_regs.h`.

## Build and test

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test`
(at LANES = 16 and 4), `make coverage`, `make test-unit`, `make formal` and
`make mutants`. These
need Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys with Yices
and Python 3. `make synth`, `make pnr` and `make gate` also need the
OpenROAD flow scripts with the ASAP7 platform.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang at LANES = 256, 16 and 4, with every waiver and its reason in `rtl/lint.vlt` (the Verilator run at 256 took 8 min 21 s at 6.0 GB peak on a shared machine) |
| `make elab` | Yosys reads the whole design at LANES = 16 and 4 and fails on a latch, loop, undriven or multiply driven net |
| `make test` | Top-level regression against the bit-true C model on the LANES = 16 model (`DV_LANES=256`, `DV_LANES=64` or `DV_LANES=4` runs the main list at that size) |
| `make coverage` | Functional coverage of the last `make test` from the `COVER` line of every passing test, and line and branch coverage of `rtl/` merged from the data each passing test writes, failing on a missed bin or under 90 % |
| `make test-unit` | Unit testbenches of trg_bps and trg_slip at LANES = 64, 16 and 4 |
| `make formal` | SymbiYosys proofs at LANES = 4: delay lines, stream order, commit rule |
| `make sim TEST=name SEED=n` | One test on the LANES = 16 model (`SIM_LANES` selects another) |
| `make perf` | Performance figures on the RTL over 10^6 symbols per point, one table (`PERF_LANES`, `PERF_SELECT`) |
| `make rsnr` | RSNR cost at BER 1e-2 in pilot-only mode, 10^6 symbols per SNR point |
| `make qloss` | Quantization loss of the BPS widths from the C models alone |
| `make pilot-noise` | Pilot-only AWGN penalty of the bit-true and double C models at LANES = 256 |
| `make blind-grid` | Blind 64QAM AWGN penalty of the C models against the carrier's offset from the test angles, and over eight seeds |
| `make synth` | Per-unit synthesis on ASAP7 and timing at the slow corner before placement |
| `make synth-bps-glue` | The glue of trg_bps with its group modules as black boxes, mapped by plain Yosys at `SYN_LANES` |
| `make pnr UNIT=name` | Layout of one unit at LANES = 16 (trg_bps, trg_interp and trg_comp at LANES = 4), failing on a missed check |
| `make pnr-final UNIT=name` | Slack at each corner and unrouted nets of an existing routed layout |
| `make gate` | The top synthesized at LANES = 4: one top-level test replayed from the C model's vectors on the netlist in Verilator, one library per unit (`make gate-test`, on the RTL top with `make gate-test-rtl`) and reset from X in Icarus (`make gate-reset`), not in CI |
| `make build-256` | The LANES = 256 model (about 70 minutes and 12 GB, not in CI) |
| `make mutants` | Deliberate one-line faults of the tested units, each against its test, or proved equivalent by SymbiYosys (`MUTANT_ROWS` selects rows) |
| `make tables` | Regenerates `rtl/trg_tables_pkg.sv` |

`make pnr` places the block unit by unit at LANES = 16 (trg_bps,
trg_interp and trg_comp at LANES = 4) with the same flow configuration and
constraint file as `make synth`, because a full-size unit does not fit the
layout machine. In the layout the port delays are referenced to the clock
pin of a wrapper output register instead of the ideal clock.

## Measured results

The simulation figures at LANES = 256 come from a model (`make build-256`)
of the RTL before the current slip correction, pilot-lane fine index, commit
and register-file reset, in which also the slicer error argument of
trg_bps_lane is declared with a signed typedef and the trg_interp look-ahead
visibility is a chain instead of a prefix AND. Neither difference changes what is simulated at LANES = 256 (the
verification chapter says why). Its testbench lacks the directed tests that
the known issues list as not run at LANES = 256 and the longer throughput
steps, which have run at LANES = 16 and 4.

Bit errors count a Gray mapping per axis, and theory is that of Gray-mapped
square QAM.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Latency | at most 32 clocks at LANES = 256, equal in all modes | 64 clocks on every word in every mode and through commits at LANES = 16, 38 at LANES = 64 and 172 at LANES = 4. The stage functions give 32 at LANES = 256, where no model of this RTL has run | `make test`, `make test DV_LANES=64 DV_TESTS_16=`, `make test DV_LANES=4` |
| Throughput | 512 symbols in and out on every valid clock | met in every test at LANES = 256, 64, 16 and 4, including commits and gaps | `make test DV_LANES=256`, `make test DV_LANES=64`, `make test`, `make test DV_LANES=4` |
| Bit-true match with the C model | every symbol, mark, flag and register read | every test at LANES = 16 (199 runs) and LANES = 4 (138 runs) outside the known issues, 133 runs at LANES = 64 (commit f79c303, before the `slip_last_pilot` runs), and 90 runs at LANES = 256 on earlier RTL, before the current slip correction, latency, commit and reset changes | `make test DV_LANES=256`, `make test DV_LANES=64`, `make test`, `make test DV_LANES=4` |
| Frequency steps to 0, +/-100, +/-200 MHz, phase noise off, S = 32, 64, 128, every estimation mode | FREQ within 0.2 MHz over the last 256 words | within 0.074 MHz in all 7 runs at LANES = 256, and ramps and restarts pass | `make test DV_LANES=256` (`loop_*`) |
| RSNR cost, DP-16QAM, 100 kHz, S = 32, 0 ps/nm, 10^6 symbols per point | at most 0.3 dB | 0.129 dB pilot and BPS, 0.166 dB blind, 0.515 dB pilot-only (miss), LANES = 256 on earlier RTL. Blind on this RTL at LANES = 16: 0.171 dB | `make perf PERF_LANES=256`, `make perf PERF_LANES=16 PERF_SELECT=rsnr_blind` |
| Quantization loss against the double model, 100 kHz, 0 ps/nm | within 0.15 dB | 0.049 dB pilot and BPS, 0.027 dB blind, 0.041 dB pilot-only (LANES = 256, earlier RTL). Blind on this RTL at LANES = 16: 0.032 dB | `make perf PERF_LANES=256`, `make perf PERF_LANES=16 PERF_SELECT=rsnr_blind` |
| Quantization loss against the double model, 1 MHz, 10,000 ps/nm | within 0.15 dB | 0.059 dB pilot and BPS, 0.028 dB blind (LANES = 256, earlier RTL). Blind on this RTL at LANES = 16: 0.030 dB | `make perf PERF_LANES=256`, `make perf PERF_LANES=16 PERF_SELECT=qloss_blind` |
| AWGN penalty at BER 1e-2, phase noise off | at most 0.3 dB | at LANES = 256, pilot and BPS QPSK 0.120, 16QAM 0.141 and 64QAM 0.237 dB, blind QPSK 0.147, 16QAM 0.169 and 64QAM 0.117 dB, pilot-only QPSK 0.566, 16QAM 0.525 and 64QAM 0.650 dB (miss). Blind 64QAM over seeds 318 to 325 at LANES = 16: 0.123 to 0.736 dB (miss on four). Blind on this RTL at LANES = 16: QPSK 0.248, 16QAM 0.203 and 64QAM 0.496 dB (seed 318, miss) | `make perf PERF_LANES=256`, `make test DV_LANES=256` (`awgn_*_pilot`), `make perf PERF_LANES=16 PERF_SELECT=awgn_64qam_blind`, `make perf PERF_LANES=16 PERF_SELECT='awgn_(qpsk\|16qam\|64qam)_blind:'` |
| Slips at 8 dB, 1 MHz, DP-16QAM, every averaging mode, 10^6 symbols | reported, none outliving the next pilot | none in pilot and BPS mode, and in blind mode 52 (block 64, joint) to 8,127 (sliding 16, per polarization) slips, with 0 or 1 turned segment and none past a pilot in every mode, LANES = 16, polarization averaging on. With it off the miss in the known issues. At LANES = 256 the ten `slip_outlived256` runs of seven blind modes (400 words each) keep no turn past a pilot | `make perf PERF_LANES=16 PERF_SELECT=slips`, `make test DV_LANES=256` (`slip_outlived256_*`) |
| Quantization loss of the BPS widths, C models, DP-16QAM, S = 32 | within 0.15 dB | 0.045 dB pilot and BPS, 0.033 dB blind (64QAM 0.10 dB) | `make qloss` |
| Pilot-only AWGN penalty, double and bit-true C models, LANES = 256, S = 32 | bit-true within 0.15 dB of double | with averaging QPSK 0.544/0.549, 16QAM 0.471/0.507 and 64QAM 0.503/0.616 dB, without it 1.114/1.122, 0.910/0.951 and 0.943/1.071 dB | `make pilot-noise` |
| Slack at the slow corner before placement, LANES = 256 | positive | trg_ingress +273, trg_pilot_est +652, trg_fo_track +797, trg_interp +542, trg_slip +203 (commit 45aded0), trg_comp +445, trg_csr +817 ps, and of trg_bps the group module +245, the window module +193 and the argmin module +882 ps, the whole unit not timed | `make synth SYN_UNITS=<unit>` (table in the physical design chapter) |
| Slack of trg_slip at the slow corner before placement, LANES = 16 (the layout size) | positive | +186.7 ps, TNS 0, 46,389 cells (-496.2 ps on commit 45aded0) | `make synth SYN_UNITS=trg_slip SYN_LANES=16` |
| Slack of trg_interp at the slow corner before placement, LANES = 4 (the layout size) | positive | +556.5 ps, TNS 0, 93,335 cells | `make synth SYN_UNITS=trg_interp SYN_LANES=4` |
| Cells at LANES = 256 | reported | trg_ingress 180,493, trg_pilot_est 286,321, trg_fo_track 154,071, trg_interp 3,651,203 (14,263 per lane), trg_slip 558,296, trg_comp 2,379,640, trg_csr 9,061 | `make synth SYN_UNITS=<unit>` |
| trg_bps cells per lane-phase, LANES = 256 | about 200, at most 400 | about 1,528 (miss): group 775, window 583 and argmin 146 through the flow, glue 24 by plain Yosys with the commands of `make synth-bps-glue` | `make synth SYN_UNITS="trg_bps_group trg_bps_window trg_bps_pick" SYN_LANES=256`, `make synth-bps-glue` |
| Layout of trg_csr | setup and hold met at WC and BC, every net routed, no DRC violation from the router | setup +372.0 ps (WC), hold +28.1 ps (BC) and +54.4 ps (WC), 9,308 cells, 0 router DRC violations, no unrouted net, port delays referenced to an output register | `make pnr UNIT=trg_csr SYN_CORES=6` |
| Layout of trg_pilot_est, LANES = 16 | setup and hold met at WC and BC, every net routed, no DRC violation from the router | setup +168.5 ps (WC), hold +25.3 ps (BC) and +50.9 ps (WC), 32,159 cells, 0 router DRC violations, no unrouted net, port delays referenced to an output register | `make pnr UNIT=trg_pilot_est SYN_CORES=6` |
| Layout of trg_fo_track, LANES = 16 | setup and hold met at WC and BC, every net routed, no DRC violation from the router | setup +544.1 ps (WC), hold +19.5 ps (BC) and +47.1 ps (WC), 17,550 cells, 0 router DRC violations, no unrouted net, port delays referenced to an output register | `make pnr UNIT=trg_fo_track SYN_CORES=8` |
| Layout of trg_ingress, LANES = 16 | setup and hold met at WC and BC, every net routed, no DRC violation from the router | setup +54.5 ps (WC), hold +18.9 ps (BC) and +49.1 ps (WC), 29,870 cells, 0 router DRC violations, no unrouted net, port delays referenced to an output register, 1 h 20 min at 12.7 GB peak on 6 cores | `make pnr UNIT=trg_ingress SYN_CORES=6` |
| Layout of trg_slip, LANES = 16 | setup and hold met at WC and BC, every net routed, no DRC violation from the router | setup -149.9 ps at WC (miss) and +846.5 ps at BC, hold +17.6 ps (BC) and +40.3 ps (WC), 42,776 cells, 0 router DRC violations, no unrouted net, port delays referenced to an output register, 2 h 22 min at 15.0 GB peak on 8 shared cores, on commit 45aded0 (before the early pilot gather of trg_slip_decide) | `make pnr UNIT=trg_slip SYN_CORES=8` |
| Layout of trg_comp, LANES = 4 | setup and hold met at WC and BC, every net routed, no DRC violation from the router | setup +90.4 ps (WC), hold +19.0 ps (BC) and +42.5 ps (WC), 52,968 cells, 0 router DRC violations, no unrouted net, port delays referenced to an output register, on the RTL before the current slip correction and latency | `make pnr UNIT=trg_comp SYN_CORES=8` |
| Functional coverage | every bin | all 35 bins, all 144 BPS combinations and all 48 rotation bins | `make coverage` |
| Code coverage of `rtl/`, LANES = 16, exclusions in the verification chapter | 90 % of lines and branches | 97.9 % of lines (508 of 519), 95.6 % of branches (537 of 562) | `make coverage` |
| Mutants of the tested units | every row killed or settled, at most two waived | 42 rows: 40 killed, 1 proved equivalent by SymbiYosys (M15), 1 waived as equivalent (M11). M32 is killed by `slip_step_edge`, and M17 at LANES = 32 | `make mutants` |
| CI time, `.ci/run` from a clean clone, empty HOME | half an hour on 8 cores, inside 120 minutes on 2 | 16 min 58 s on 8 cores shared with a LANES = 256 model build (6.0 GB peak), of which `make test` and `make test-unit` 409 s, `make test DV_LANES=4` 112 s, `make mutants` 495 s and `make lint` 570 s. Not measured on 2 cores with the LANES = 256 lint in `make lint` | `.ci/run` |
| Gate level, top at LANES = 4 | one top-level test on the netlist, every control output known after reset from X | the vector test passes on the 739,822-cell netlist (96 words with data, marks and flags, 18 reads and 11 writes, Verilator), and every control output known in all 194 cycles after reset from X (Icarus, same netlist), on commit 45aded0, whose RTL differs only in the early pilot gather of trg_slip_decide, which changes no output | `make gate-test`, `make gate-reset`, `make gate-test-rtl` |
| LANES = 256 model build | reported | 32 min 14 s, 12.0 GB peak (13 min 27 s of verilation on 8 threads at 11.7 GB), 8 jobs on an 8-core machine shared with `.ci/run`, on the RTL and testbench of this revision (commit 4dc970a) | `make build-256` |
| LANES = 64 model build and list | reported | build 20 min 48 s at 2.99 GB peak, 133 runs in 13 min 28 s, both on two jobs of a shared 8-core machine (commit f79c303) | `make test DV_LANES=64 DV_TESTS_16=` |

## Known issues

Every run in `dv/known_failures.txt` is named below, and the file gives the
failure line that the run prints for the reason given here. Every failing
run of the `make test` lists named below is in that list.

- trg_bps misses its area budget with about 1,528 cells per lane-phase at
  LANES = 256 against a ceiling of 400, because the distance and sum widths
  of the bit-true model put the lane and window logic several times over it.
- trg_bps has no `make synth` figure as a whole and its glue is not timed,
  because the unit (about 12.5 million cells at LANES = 256) does not fit
  the machine, so it is timed per group module.
- Pilot-only mode misses the 0.3 dB AWGN penalty (`ber_awgn` and
  `awgn_64qam_pilot` at LANES = 256, 64, 16 and 4, `awgn_qpsk_pilot` and
  `awgn_16qam_pilot` at LANES = 256, `awgn64_qpsk_pilot`,
  `awgn16_qpsk_pilot`) and the RSNR
  target (0.515 dB at LANES = 256),
  because each estimate averages one pilot pair, as the double-precision
  model shows too (`make pilot-noise`).
- Blind 64QAM misses the 0.3 dB AWGN penalty on four of eight seeds at
  LANES = 16 (0.123 to 0.736 dB), because with phase noise off the residual
  carrier lies up to pi/64 from the nearest of the 16 blind test angles,
  which costs 0.11 to 1.10 dB at any lane count (`make blind-grid`), so the
  0.117 dB at LANES = 256 is that of a favourable seed.
- `slip_first_pilot_s128_o20` (LANES = 16 and 4) turns the payload before
  a wrong first pilot of a restart segment in the words before the word of
  that pilot, because below LANES = 256 pilot j + 2 lies beyond their
  look-ahead and two pilots a quarter turn apart cannot tell a wrong first
  pilot from a wrong second one (at LANES = 256 pilot j + 2 always lies in
  the next word).
- The `slip_last_pilot` runs (LANES = 256, 16 and 4) turn the payload after a
  wrong last pilot before a restart word up to that word, and most of the
  pilot's own segment, because context never crosses a restart word, so
  that pilot has pilot j - 1 as its only judge and stays usable (at every
  LANES).
- At 8 dB and 1 MHz slip correction can still keep a segment turned past a
  pilot, about once in 10^6 segments (9 of 600 model runs of 20,000 words
  at LANES = 16, block 32 per polarization, outside the test lists),
  because a pilot about 1 rad off whose next pilot is off to the same side
  stays within pi/4 of that judge, turns its own segment and moves the next
  segment's reference about 0.6 rad, where a per-polarization search near
  pi/4 from the carrier stays inside the 3pi/32 limit of the angle rule.
- With polarization averaging off, blind mode at 8 dB and 1 MHz keeps
  segments turned past a pilot far more often (74 in 24 model runs of
  20,000 words at LANES = 16, block 32 per polarization, and
  `slip_outlived_block32_pol_single` at LANES = 16 and 4), because the pilot phase of one polarization alone is about 3 dB
  noisier, so wrong pilots and wrong pilot pairs are correspondingly more
  frequent.
- The angle rule costs blind QPSK about 0.1 dB at 7.3 dB without phase
  noise (`awgn_qpsk_blind` 0.248 dB at LANES = 16, BER 1.22e-2 against
  1.09e-2 for the rule before it in the model), because at that SNR the
  noise of the pilot reference exceeds 3pi/32 often enough to move
  symbols that the search has right.
- With polarization averaging on, a fixed phase near pi/4 or more
  between X and Y lets the angle rule move symbols that the search has
  right, because the joint reference does not follow that phase, so
  `rotation_sweep_blind`, which sweeps that phase over +/-pi/4, has a BER of
  1.75e-2 at LANES = 16 (`make test`) against its limit of 2e-2.
- The layout of trg_slip misses setup at WC by 149.9 ps and is of commit
  45aded0, because its pilot gather in trg_slip_decide spans the 16-word
  look-ahead of LANES = 16 in one clock. This RTL gathers those pilots a
  clock early (+186.7 ps before placement) and has not been laid out, nor
  has trg_comp since it rotates after the slip decision, because the
  machine runs one layout at a time and each takes over two hours.
- The interface chapter's outcome for an LFSR_TAPS write that breaks the
  APB4 protocol is not modelled or tested, because the model and the
  testbench keep to the protocol.
- Every figure at LANES = 256 from `make test DV_LANES=256` and
  `make perf PERF_LANES=256` (latency, bit-true runs, RSNR cost,
  quantization loss, AWGN penalties) other than the 24 slip runs is of the
  RTL before the current slip correction and the latency of 32 clocks,
  because the LANES = 256 model of this RTL was built at the end of the
  work on it and has run only those, so the slip counts are given at
  LANES = 16.
- At LANES = 256 the bit-true and double models leave the NCO about
  0.025 rad apart (`make blind-grid`), because with GAIN_P = 5 the shift of
  the proportional path rounds the small slope error of a full word down and
  the integrator offsets it with a constant phase.
- The 64QAM quantization loss (about 0.1 dB) is mostly not that of the
  search (0.084 to 0.093 dB with an unquantized search, `make qloss`),
  because the double-precision model floors its output where the block
  rounds to 8 bits.
- `bps_commit_stream`, `slip_blind_idle`, `slip_pb_idle`,
  `rotation_sweep_pb`, `rotation_sweep_blind`, `reset_edges`, `apb_presetn`,
  the `spec_*` tests, the longer throughput steps and the `make perf` runs
  `awgn_64qam_blind_s319` to `awgn_64qam_blind_s325` have not run at
  LANES = 256, and the `spec_*` tests not at LANES = 64, because the
  testbenches of those models do not contain them.
- `seq_wrap` does not run at LANES = 256, because its 65,536 words take too
  long on that model.
- `make pnr` has not run for trg_interp and trg_bps at LANES = 4, because
  detailed routing, the peak of every layout, grows by about 0.8 MB per um2
  of die (trg_comp, 24,733 um2, peaked at 21.2 GB), which puts trg_interp at
  about 26 to 31 GB and trg_bps at about 53 GB against the 24 GB of the
  layout machine.
- Mutant M15 is settled by a SymbiYosys proof of equivalence, not by a
  test, because the fault changes only reinitialization requests that the
  lock machine never makes.
- The APB read path is timed before placement only, so its wire delay and
  the delay of the bus outside the block are not measured.
- No `make synth` or `make pnr` figure includes the reset network, because
  both resets are false paths, so the system must drive them from flops
  clocked by `clk`.
- `slip_step` with a window of 16 corrects up to a whole segment on seeds
  20248 and 80579 (LANES = 16) and 70689, 90580, 30251 and 30254
  (LANES = 4), outside the regression, because the window spreads the step
  into steps no larger than the noise and the slip goes to the earliest
  largest step, as in the model.
- `slip_gap` seeds 50742 and 70739 at LANES = 4, outside the regression,
  place the slip at the pilot symbol, because a gap after the pilot word cuts
  its block to 3 symbols and that fine-angle step is the largest, as in the
  model.
- `bps_commit_stream` fails its check of a late commit on seeds 154 and
  200 (LANES = 16 and 4) and seed 133 (LANES = 16), outside the regression,
  because in blind mode a step from joint to per-polarization averaging, or
  with block averaging from a window of 64 to 16, gives the same output for
  that superframe as the set before, as in the model.
- `slip_lone_down_block_joint_o21` fails at LANES = 64 (outside CI) with
  one payload symbol of 8,928 turned, 13 symbols after a lone turned pilot
  and 3 before the carrier step, where the block average spans the step and
  the symbol is decided to the neighbouring inner point that is also its
  quarter turn, as in the model (not traced further).
- At LANES = 64, outside CI, nine of the eleven `loop_step`, `loop_ramp` and
  `loop_restart` runs miss the 0.2 MHz tolerance with the word counts of
  LANES = 256, because S = 128 acquires a step in more words there and the
  clamp at FMAX biases the noisy increment at +/-200 MHz, as in the model.
- Release 1.0 is not tagged, because `make pnr` has not passed for
  trg_interp and trg_bps.
