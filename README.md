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

The specification is in `doc/` (reStructuredText): `doc/interface.rst` for
ports, registers and ordering, `doc/algorithm.rst` for the bit-true
arithmetic, `doc/physical.rst` for synthesis and layout, `doc/formal.rst`
for the proofs. Software uses `include/trg_cpe_regs.h`.

## Build and test

The test command is `.ci/run`, which runs `make lint`, `make elab`,
`make test`, `make test-unit`, `make formal` and `make mutants`.
Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys with Yices,
eqy and Python 3 are needed; `make synth` and `make pnr` need the OpenROAD flow
scripts with the ASAP7 platform.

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
| `make pnr UNIT=name` | Layout of one unit at LANES = 16 (trg_bps at LANES = 4) |
| `make mutants` | Deliberate one-line faults of the tested units, each against its test, or proved equivalent by eqy (`MUTANT_ROWS` selects rows) |
| `make tables` | Regenerates `rtl/trg_tables_pkg.sv` |

`make pnr` runs the same configuration as `make synth`, unit by unit at
LANES = 16, because a full-size unit does not fit the layout machine.

## Measured results

| Figure | Target | Result | Target of make |
|---|---|---|---|
| Latency | at most 32 clocks at LANES = 256, equal in all modes | 62 clocks at LANES = 16 on every word in every mode with the complete trg_bps; 30 clocks at LANES = 256 with the earlier pilot-only trg_bps of the same stage count (no LANES = 256 model with the complete unit was built) | `make test` (`throughput16_modes`), `make perf PERF_LANES=16` |
| Throughput | 512 symbols in and out on every valid clock | met in every test at LANES = 16 (32 symbols per clock there), including commits and gaps | `make test` |
| Bit-true match with the C model | every symbol, mark, flag and register read | every test outside the known issues, at LANES = 16 | `make test` |
| Frequency steps to 0, +/-100, +/-200 MHz, phase noise off | FREQ within 0.2 MHz | within 0.075 MHz at S = 32, 64 and 128 in pilot-only mode at LANES = 256, measured before the complete trg_bps landed; not run since (known issues) | `make test DV_LANES=256` (`loop_step_*`) |
| Reacquisition at +200 MHz, S = 128, after a noise-only stretch | reacquires within range | passes at LANES = 16 | `make test` (`freq16_noise_s128`) |
| RSNR cost, DP-16QAM, 100 kHz, S = 32, 0 ps/nm, 10^6 symbols per point, LANES = 16 | at most 0.3 dB | 0.130 dB pilot and BPS, 0.171 dB blind | `make perf PERF_LANES=16` |
| Quantization loss against the double model, 100 kHz, 0 ps/nm, LANES = 16 | within 0.15 dB | 0.050 dB pilot and BPS, 0.032 dB blind | `make perf PERF_LANES=16` |
| Quantization loss against the double model, 1 MHz, 10,000 ps/nm, LANES = 16 | within 0.15 dB | 0.061 dB pilot and BPS, 0.031 dB blind | `make perf PERF_LANES=16` |
| AWGN penalty at BER 1e-2, phase noise off, LANES = 16 | at most 0.3 dB | pilot and BPS: QPSK 0.121, 16QAM 0.138, 64QAM 0.241 dB; blind: QPSK 0.101, 16QAM 0.200, 64QAM 0.496 dB (miss); pilot-only: QPSK 0.57, 16QAM 0.48, 64QAM 0.59 dB (miss) | `make perf PERF_LANES=16` |
| Slips at 8 dB, 1 MHz, DP-16QAM, every averaging mode, LANES = 16 | reported | none in pilot and BPS mode; 34 (block 64, joint) to 3,066 (sliding 16, joint) per 10^6 symbols in blind mode, table in `doc/verification.rst` | `make perf PERF_LANES=16` |
| Quantization loss of the BPS widths, C models, DP-16QAM, S = 32 | within 0.15 dB | 0.045 dB pilot and BPS, 0.033 dB blind (64QAM 0.10 dB) | `make qloss` |
| Slack at the slow corner before placement | positive | +368 to +825 ps at LANES = 256 for trg_ingress, trg_pilot_est, trg_fo_track and trg_csr; +330 to +840 ps for the other units but trg_bps at LANES = 16 | `make synth` (runs in `doc/physical.rst`) |
| Layout of trg_csr (flow corners WC and BC) | setup and hold met, no DRC violation from the router | setup +350.5 ps, hold +20.8 ps, 9,731 cells, 0 router DRC violations | `make pnr UNIT=trg_csr` |
| Layout of trg_pilot_est, LANES = 16 | setup and hold met, no DRC violation from the router | setup +195.8 ps, hold +26.4 ps, 22,171 cells, 0 router DRC violations (routing resumed once after the machine ran out of memory, see `doc/physical.rst`) | `make pnr UNIT=trg_pilot_est` |
| Functional coverage | every bin | all 35 bins and all 144 BPS combinations | `make coverage` |
| Code coverage of `rtl/`, LANES = 16, exclusions in `doc/verification.rst` | 90 % of lines and branches | 98.6 % of lines (410 of 416), 96.1 % of branches (499 of 519) | `make coverage` |
| Mutants of the tested units | every row killed or settled, at most two waived | 46 rows: 43 killed, 1 proved equivalent by eqy (M15), 2 waived as equivalent (M09, M11); M32 is killed by `slip_step_edge`, M17 at LANES = 32 | `make mutants`, run in parts (known issues); M17 by hand with the same commands |

## Known issues

- No LANES = 256 model with the complete trg_bps has been built. Its
  Verilator build verilated in 11 minutes with 12 GB allocated and wrote
  1,538 C++ files (1.4 GB of source), whose compile was stopped because it
  would have run far past the time of a CI run; an earlier try on a loaded
  machine did not get through verilation.
  The main list of `make test` therefore runs on the LANES = 16 model. The
  labels whose word counts are sized for LANES = 256 (the `loop_step_*`,
  `loop_ramp_*`, `loop_restart_*`, `awgn_qpsk_*`, `slip_noise_*`,
  `slip_start_*`, `freq_noise_s128` and `freq_restart` tests) run only with
  `DV_LANES=256`, which has not been run since the complete unit landed. All
  but the loop tests have twins sized for LANES = 16 in the suite. The loop
  tests reach the 0.2 MHz bound at LANES = 16 only after far more words than
  the suite can spend (`loop_step_s32_pilot` with 160,000 words still ended
  0.39 MHz from the 200 MHz step), so the frequency steps and ramps are checked in
  CI only through `loop16_reinit`, `freq16_noise_s128` and
  `freq16_restart`.
- Every figure of `make perf` was measured at LANES = 16, not at the
  LANES = 256 the requirements name, for the same reason.
- trg_bps misses its area budget of about 200 cells per lane-phase (ceiling
  400) and has no `make synth` figure yet. With the search widths of the
  model, the lane alone (rotation, slicer error and distance of 16 phases)
  maps to 391 cells per lane-phase in a plain Yosys mapping and the window
  module to 274, before the group sums and the argmin. At LANES = 16 the glue adds 213 cells per
  lane-phase for the look-ahead and context sums. Figures and the calls
  that measured them are in `doc/physical.rst`.
- Blind 64QAM misses the AWGN penalty (0.496 dB against 0.3 dB), and
  pilot-only mode misses it in every format (0.48 to 0.66 dB), so
  `ber_awgn`, `awgn_64qam_pilot` and `awgn16_qpsk_pilot` fail as listed
  (`awgn_64qam_blind` passes in the suite on its shorter run with its
  three-sigma margin).
- Blind mode at 16QAM, 10 dB and 5 MHz with block averaging over 64 symbols
  per polarization lets a turn outlive three pilots (`slip16_noise_block_130`,
  seed 130; seeds 131 to 133 pass). The block matches the model, so this is
  a limit of the slip algorithm as specified. In the slip table, blind mode
  at 8 dB and 1 MHz lets turned segments outlive a pilot in every averaging
  mode. In the block-32 per-polarization run of that table the two
  polarizations reported exactly the same slip and corrected-symbol counts
  (451 and 513 each); two other seeds gave different counts per
  polarization, and the coincidence has not been explained.
- `trg_comp` is about 6,300 cells per lane and polarization and `trg_interp`
  about 12,100 cells per lane at LANES = 16 (`make synth`), so they too are
  far above what the full-size block can hold. `make synth` has run at
  LANES = 256 only for trg_ingress, trg_pilot_est, trg_fo_track and
  trg_csr, and not at all for trg_bps, and `make pnr` has
  finished for trg_csr and trg_pilot_est only.
- Two adjacent pilots both received in the wrong quadrant confirm a false
  slip, or let a real one outlive one pilot, as the confirmation rule allows.
  A single bad pilot decides alone when the next pilot fails the floor or is
  cut off by a gap.
- M15 is settled by an eqy proof under a harness that allows every
  reinitialization request the lock machine can make (see the verification
  chapter), not by a test. The simulation assertion `a_reinit_window` checks
  a wider window than that harness assumes.
- M17 needs a model with more than one 16-lane group, so it runs at
  LANES = 32 and costs two LANES = 32 builds (the unmutated check and the
  mutant) of about 18 CPU minutes each.
- `bps_commit` commits only after gaps; commits of BPS settings under
  unbroken traffic are covered by `bps_walk`.
- `.ci/run` took 38 minutes on 8 cores (with a layout run beside it on two
  of them) before the mutant step shared its models, 32 of them in
  `make mutants`, against an aim of half an hour. `.ci/run` has not been
  timed since. Parts of `make mutants`, each run with its own row list
  (`MUTANT_ROWS`), were timed with `/usr/bin/time` on the shared 8-core
  machine at a load of 25 to 35 (other builds and a LANES = 256 Verilator
  build beside them):

  | Part | Wall | CPU | Peak memory |
  |---|---|---|---|
  | One row on a LANES = 16 model of its own, as every row ran before (M32), 2 build jobs | 18.2 min | 620 s | 0.9 GB |
  | 38 rows on one shared LANES = 16 model, with the unmutated and `+MUTANT=0` checks, both models built without cache, `MUTANT_JOBS=4` | 26.4 min | 1,352 s | 0.9 GB |
  | M16, M20, M24 and M33 on models of their own, `MUTANT_JOBS=4` | 14.2 min | 959 s | 0.9 GB |
  | M15 proof by eqy, one job | 20.1 min | 941 s | 0.7 GB |
  | M17: unmutated and mutated LANES = 32 models, 2 build jobs each, run by hand | 20.7 and 21.6 min | 1,140 and 1,083 s | 1.6 GB |

  A model of its own costs a full compile whenever the fault changes a
  class header (M32, M20), because every generated file includes all of
  them; M16, M24 and M33 left the headers alone and took about 6 minutes
  from the cache. Summed, the step needs about 80 CPU minutes once
  `make test` has filled the cache with the unmutated LANES = 16 model,
  which gives about 40 minutes on a 2-core machine. That figure is an
  estimate from the parts above; no run with `CI_JOBS=2` or
  `MUTANT_JOBS=2` was made.
