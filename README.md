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

- 512 symbols in and out on every valid clock, no backpressure, fixed latency
  of 30 clocks at LANES = 256 in every mode.
- QPSK, 16QAM or 64QAM chosen at run time.
- Pilot spacing 32, 64 or 128 with programmable offset, pilot values from a
  programmable Galois LFSR advanced by a jump matrix.
- Pilot pair averaging, optional polarization averaging, CORDIC phase
  extraction and parallel-prefix unwrap.
- Second-order frequency loop with fraction bits in the integrator and a
  per-lane NCO, range +/-200 MHz.
- Linear interpolation between pilot estimates with one word of look-ahead.
- Pilot-resolved cycle-slip correction in blind mode, with pilot
  confirmation and slip location at the largest unwrapped step.
- Blind phase search with 8 or 16 test phases over +/-pi/8 after the pilot
  stage or +/-pi/4 blind, block or sliding-window averaging over 16, 32 or
  64 symbols, joint or per polarization, on an 8-bit copy of the symbol.
- APB4 registers with shadow and active sets committed at a superframe start,
  counters with snapshot, lock state machine.

The reference manual is in `doc/` (reStructuredText). Its interface chapter
specifies the ports, registers and ordering, the algorithm chapter the
bit-true arithmetic, and the physical design chapter the synthesis and layout
flow. Software uses the register header `include/trg_cpe_regs.h`.

## Build and test

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test`,
`make coverage`, `make test-unit`, `make formal` and `make mutants`. These
need Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys with Yices,
eqy and Python 3. `make synth`, `make pnr` and `make gate` also need the
OpenROAD flow scripts with the ASAP7 platform.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` at LANES = 16 and 4, slang at 256, 16 and 4 |
| `make elab` | Yosys reads the whole design at LANES = 16 and 4 and fails on a latch, loop, undriven or multiply driven net |
| `make test` | Top-level regression against the bit-true C model on the LANES = 16 model (`DV_LANES=256` runs the main list at full size, with the labels sized for it) |
| `make coverage` | Functional coverage of the last `make test` from the `COVER` line of every passing test, and line and branch coverage of `rtl/` merged from the data each passing test writes; fails on a missed bin or under 90 % |
| `make test-unit` | Unit testbenches of trg_bps and trg_slip at LANES = 16 and 4 |
| `make formal` | SymbiYosys proofs at LANES = 4: delay lines, stream order, commit rule |
| `make sim TEST=name SEED=n` | One test on the LANES = 16 model (`SIM_LANES` selects another) |
| `make perf` | Performance figures on the RTL over 10^6 symbols per point, one table (`PERF_LANES`, `PERF_SELECT`) |
| `make rsnr` | RSNR cost at BER 1e-2 in pilot-only mode, 10^6 symbols per SNR point |
| `make qloss` | Quantization loss of the BPS widths from the C models alone |
| `make synth` | Per-unit synthesis on ASAP7 and timing at the slow corner before placement |
| `make pnr UNIT=name` | Layout of one unit at LANES = 16 (trg_bps, trg_interp and trg_comp at LANES = 4) |
| `make gate` | The top synthesized at LANES = 4: top-level tests on the netlist in Verilator (`make gate-test`) and reset from X in Icarus (`make gate-reset`), not in CI |
| `make build-256` | The LANES = 256 model (about two hours and 12 GB, not in CI) |
| `make mutants` | Deliberate one-line faults of the tested units, each against its test, or proved equivalent by eqy (`MUTANT_ROWS` selects rows) |
| `make tables` | Regenerates `rtl/trg_tables_pkg.sv` |

`make pnr` places the block unit by unit at LANES = 16 (trg_bps,
trg_interp and trg_comp at LANES = 4) with the same flow configuration and constraints as `make synth`,
because a full-size unit does not fit the layout machine.

## Measured results

The simulation figures at LANES = 256, the code coverage and the gate-level
figures were measured on the RTL before the area changes of trg_bps,
trg_interp, trg_comp and trg_slip. Those changes are bit-exact with the C
model at LANES = 16 and 4 (see known issues).

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Latency | at most 32 clocks at LANES = 256, equal in all modes | 30 clocks on every word in every mode and through commits at LANES = 256; 62 at LANES = 16 | `make perf PERF_LANES=256` (`throughput_modes`), `make test` |
| Throughput | 512 symbols in and out on every valid clock | met in every test at LANES = 256 and 16, including commits and gaps | `make test DV_LANES=256`, `make test` |
| Bit-true match with the C model | every symbol, mark, flag and register read | every test at LANES = 256 (88 runs) and LANES = 16 (126 runs) outside the known issues | `make test DV_LANES=256`, `make test` |
| Frequency steps to 0, +/-100, +/-200 MHz, phase noise off, S = 32, 64, 128, pilot-only and pilot and BPS | FREQ within 0.2 MHz over the last 256 words | within 0.074 MHz in all 7 runs, LANES = 256; ramps and restarts pass | `make test DV_LANES=256` (`loop_*`) |
| RSNR cost, DP-16QAM, 100 kHz, S = 32, 0 ps/nm, 10^6 symbols per point | at most 0.3 dB | 0.129 dB pilot and BPS, 0.166 dB blind (LANES = 256) | `make perf PERF_LANES=256` |
| Quantization loss against the double model, 100 kHz, 0 ps/nm | within 0.15 dB | 0.049 dB pilot and BPS, 0.027 dB blind (LANES = 256) | `make perf PERF_LANES=256` |
| Quantization loss against the double model, 1 MHz, 10,000 ps/nm | within 0.15 dB | 0.059 dB pilot and BPS, 0.028 dB blind (LANES = 256) | `make perf PERF_LANES=256` |
| AWGN penalty at BER 1e-2, phase noise off | at most 0.3 dB | pilot and BPS: QPSK 0.120, 16QAM 0.141, 64QAM 0.237 dB; blind: QPSK 0.147, 16QAM 0.169, 64QAM 0.117 dB; pilot-only: QPSK 0.566, 16QAM 0.525, 64QAM 0.650 dB (miss) (LANES = 256) | `make perf PERF_LANES=256`, `make test DV_LANES=256` (`awgn_*_pilot`) |
| Slips at 8 dB, 1 MHz, DP-16QAM, every averaging mode, 10^6 symbols | reported | none in pilot and BPS mode; 52 (block 64, joint) to 2,835 (sliding 16, joint) in blind mode, LANES = 256, table in the verification chapter | `make perf PERF_LANES=256` |
| Quantization loss of the BPS widths, C models, DP-16QAM, S = 32 | within 0.15 dB | 0.045 dB pilot and BPS, 0.033 dB blind (64QAM 0.10 dB) | `make qloss` |
| Slack at the slow corner before placement, LANES = 256 | positive | trg_ingress +368, trg_pilot_est +687, trg_fo_track +797, trg_comp +445, trg_csr +825 ps; trg_slip -192 ps (miss); trg_interp and trg_bps not timed at 256 | `make synth SYN_UNITS=<unit>` (table in the physical design chapter) |
| Cells at LANES = 256 | reported | trg_ingress 173,536, trg_pilot_est 198,983, trg_fo_track 154,117, trg_slip 304,721, trg_comp 2,348,314 (about 4,590 per lane and polarization), trg_csr 8,796 | `make synth SYN_UNITS=<unit>` |
| Layout of trg_csr (flow corners WC and BC) | setup and hold met, no DRC violation from the router | setup +350.5 ps, hold +20.8 ps, 9,731 cells, 0 router DRC violations | `make pnr UNIT=trg_csr` |
| Layout of trg_pilot_est, LANES = 16 | setup and hold met, no DRC violation from the router | setup +195.8 ps, hold +26.4 ps, 22,171 cells, 0 router DRC violations (routing and final figures from the flow's `finish` step in the same work area, see the physical design chapter) | `make pnr UNIT=trg_pilot_est` |
| Functional coverage | every bin | all 35 bins and all 144 BPS combinations | `make coverage` |
| Code coverage of `rtl/`, LANES = 16, exclusions in the verification chapter | 90 % of lines and branches | 98.6 % of lines (410 of 416), 96.1 % of branches (499 of 519) | `make coverage` |
| Mutants of the tested units | every row killed or settled, at most two waived | 43 rows: 40 killed, 1 proved equivalent by eqy (M15), 2 waived as equivalent (M09, M11). M32 is killed by `slip_step_edge` and M17 at LANES = 32 | `make mutants` |
| Gate level, top at LANES = 4 from X | every control output known after reset | known in all 192 cycles after reset (675,857-cell netlist, Icarus). No test has run on the netlist (known issues) | `make gate-reset` |
| LANES = 256 model build | reported | 2 h 9 min, 12.3 GB peak (30 min of verilation at 12.0 GB), shared 8-core machine | `make build-256` |

## Known issues

Every test label in `dv/known_failures.txt` is named below.

- No LANES = 256 model of the current RTL has been built, so the figures at
  that size come from the RTL before the area changes of trg_bps, trg_interp,
  trg_comp and trg_slip and the group ports of trg_fo_track. Those changes
  are bit-exact in `make test` and `make test-unit` at LANES = 16 and 4, but
  the split of trg_bps into leading and later groups (LANES = 64 and above)
  was run against the model only outside CI, and the trg_slip counts of the
  later pilot slots of a word have not been simulated since they moved one
  stage later.
- The LANES = 256 model takes 2 h 9 min and 12.3 GB to build, over the aim
  of 90 minutes, because Verilator writes the code of `trg_bps_lane` once
  per instance. CI therefore runs the main list at LANES = 16, where the
  loop tests sized for 256 are represented only by `loop16_reinit`,
  `freq16_noise_s128` and `freq16_restart`.
- trg_slip misses the clock at LANES = 256 by 192 ps
  (`make synth SYN_UNITS=trg_slip`), because the cross-group carry of the
  step peak is a chain over the 16 groups. The carry needs a shorter form or
  a register stage of its own.
- trg_interp and trg_bps have no `make synth` figure at LANES = 256.
  trg_bps is above 3 million cells at that size, beyond what the flow times
  in memory, and trg_interp has not been run on the current RTL.
- trg_bps misses its area budget of about 200 cells per lane-phase (ceiling
  400), because at the widths of the bit-true model the lane alone maps to
  391 cells per lane-phase and the window module to 274. With
  trg_interp_group at about 11,000 cells per lane and trg_comp at 2.35
  million cells, the full-size block is far larger than its area budget.
- Pilot-only mode misses the AWGN penalty of 0.3 dB in every format (0.53 to
  0.65 dB), so `ber_awgn`, `awgn_qpsk_pilot`, `awgn_16qam_pilot`,
  `awgn_64qam_pilot` and `awgn16_qpsk_pilot` fail. Blind 64QAM misses it at
  LANES = 16 (0.496 dB in `make perf PERF_LANES=16`) but meets it at
  LANES = 256 (0.117 dB).
- `slip16_noise_block_130` fails because a false slip outlives three pilots.
  Two adjacent wrong pilots confirmed it, and the next right pilot was
  refused because its block ended with a fine-index jump of exactly pi/4,
  which the unwrap does not count. The rule that no slip outlives the next
  pilot therefore holds only where the pilots are right, and in blind mode
  at 8 dB and 1 MHz turned segments outlive a pilot in every averaging mode.
- `make pnr` has completed for trg_csr only, and the routing of
  trg_pilot_est was finished by the flow's `finish` step after `make pnr`
  stopped. The other units have not been placed.
- `make gate` does not pass, because the Verilator build of the LANES = 4
  netlist for `make gate-test` did not finish within 77 minutes, so no
  top-level test has run on a netlist. `make gate-reset` passes on a
  netlist synthesized from the RTL before the area changes.
- Mutant M15 is settled by an eqy proof, not by a test, because the fault
  changes only reinitialization requests that the lock machine never makes.
  The simulation assertion `a_reinit_window` checks a wider window than the
  proof harness assumes.
- `.ci/run` has neither been timed on a 2-core machine nor run in full on
  this revision. On 8 cores an earlier revision took 32 minutes
  (`make test` 332 s, `make test-unit` 152 s, `make mutants` 1,419 s, most
  of it the single-threaded eqy proof of M15), and the mutant step alone is
  estimated at about 40 minutes on 2 cores.
- `bps_commit` commits BPS settings only after gaps. Commits under unbroken
  traffic are exercised by `bps_walk`.
- Release 1.0 is not tagged, because `make pnr` and `make gate` have not
  passed and trg_slip misses the clock at full size.
