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
`make test`, `make coverage`, `make test-unit`, `make formal` and
`make mutants`.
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
| `make gate` | The top synthesized at LANES = 4: one top-level test on the netlist in Verilator, reset from X in Icarus (not in CI) |
| `make build-256` | The LANES = 256 model (about two hours and 12 GB, not in CI) |
| `make mutants` | Deliberate one-line faults of the tested units, each against its test, or proved equivalent by eqy (`MUTANT_ROWS` selects rows) |
| `make tables` | Regenerates `rtl/trg_tables_pkg.sv` |

`make pnr` runs the same configuration as `make synth`, unit by unit at
LANES = 16, because a full-size unit does not fit the layout machine.

## Measured results

The LANES = 256 figures were measured on a model built from the RTL before
this release's area changes of trg_bps, trg_interp, trg_comp and trg_slip,
which are bit-exact with the model at LANES = 16 and 4 (known issues).

| Figure | Target | Result | Target of make |
|---|---|---|---|
| Latency | at most 32 clocks at LANES = 256, equal in all modes | 30 clocks on every word in every mode and through commits at LANES = 256; 62 at LANES = 16 | `make perf PERF_LANES=256` (`throughput_modes`), `make test` |
| Throughput | 512 symbols in and out on every valid clock | met in every test at LANES = 256 and 16, including commits and gaps | `make test DV_LANES=256`, `make test` |
| Bit-true match with the C model | every symbol, mark, flag and register read | every test at LANES = 256 (88 runs) and LANES = 16 (126 runs) outside the known issues | `make test DV_LANES=256`, `make test` |
| Frequency steps to 0, +/-100, +/-200 MHz, phase noise off, S = 32, 64, 128, pilot-only and pilot and BPS | FREQ within 0.2 MHz over the last 256 words | within 0.074 MHz in all 7 runs, LANES = 256; ramps and restarts pass | `make test DV_LANES=256` (`loop_*`) |
| RSNR cost, DP-16QAM, 100 kHz, S = 32, 0 ps/nm, 10^6 symbols per point | at most 0.3 dB | 0.129 dB pilot and BPS, 0.166 dB blind (LANES = 256) | `make perf PERF_LANES=256` |
| Quantization loss against the double model, 100 kHz, 0 ps/nm | within 0.15 dB | 0.049 dB pilot and BPS, 0.027 dB blind (LANES = 256) | `make perf PERF_LANES=256` |
| Quantization loss against the double model, 1 MHz, 10,000 ps/nm | within 0.15 dB | 0.059 dB pilot and BPS, 0.028 dB blind (LANES = 256) | `make perf PERF_LANES=256` |
| AWGN penalty at BER 1e-2, phase noise off | at most 0.3 dB | pilot and BPS: QPSK 0.120, 16QAM 0.141, 64QAM 0.237 dB; blind: QPSK 0.147, 16QAM 0.169, 64QAM 0.117 dB; pilot-only: QPSK 0.566, 16QAM 0.525, 64QAM 0.650 dB (miss) (LANES = 256) | `make perf PERF_LANES=256`, `make test DV_LANES=256` (`awgn_*_pilot`) |
| Slips at 8 dB, 1 MHz, DP-16QAM, every averaging mode, 10^6 symbols | reported | none in pilot and BPS mode; 52 (block 64, joint) to 2,835 (sliding 16, joint) in blind mode, LANES = 256, table in `doc/verification.rst` | `make perf PERF_LANES=256` |
| Quantization loss of the BPS widths, C models, DP-16QAM, S = 32 | within 0.15 dB | 0.045 dB pilot and BPS, 0.033 dB blind (64QAM 0.10 dB) | `make qloss` |
| Slack at the slow corner before placement, LANES = 256 | positive | trg_ingress +368, trg_pilot_est +687, trg_fo_track +797, trg_comp +445, trg_csr +825 ps; trg_slip -192 ps (miss); trg_interp and trg_bps not timed at 256 | `make synth SYN_UNITS=<unit>` (table in `doc/physical.rst`) |
| Cells at LANES = 256 | reported | trg_ingress 173,536, trg_pilot_est 198,983, trg_fo_track 154,117, trg_slip 304,721, trg_comp 2,348,314 (about 4,590 per lane and polarization), trg_csr 8,796 | `make synth SYN_UNITS=<unit>` |
| Layout of trg_csr (flow corners WC and BC) | setup and hold met, no DRC violation from the router | setup +350.5 ps, hold +20.8 ps, 9,731 cells, 0 router DRC violations | `make pnr UNIT=trg_csr` |
| Layout of trg_pilot_est, LANES = 16 | setup and hold met, no DRC violation from the router | setup +195.8 ps, hold +26.4 ps, 22,171 cells, 0 router DRC violations (routing resumed once after the machine ran out of memory, see `doc/physical.rst`) | `make pnr UNIT=trg_pilot_est` |
| Functional coverage | every bin | all 35 bins and all 144 BPS combinations | `make coverage` |
| Code coverage of `rtl/`, LANES = 16, exclusions in `doc/verification.rst` | 90 % of lines and branches | 98.6 % of lines (410 of 416), 96.1 % of branches (499 of 519) | `make coverage` |
| Mutants of the tested units | every row killed or settled, at most two waived | 43 rows: 40 killed, 1 proved equivalent by eqy (M15), 2 waived as equivalent (M09, M11); M32 is killed by `slip_step_edge`, M17 at LANES = 32; M42, M45 and M46 left the table with their lines | `make mutants` |
| Gate level, top at LANES = 4 from X | every control output known after reset | known in all 192 cycles after reset (675,857-cell netlist, Icarus); the test on the netlist in Verilator did not build in 77 minutes (known issues) | `make gate-reset` |
| LANES = 256 model build | reported | 2 h 9 min, 12.3 GB peak (30 min of verilation at 12.0 GB), shared 8-core machine | `make build-256` |

## Known issues

- No model of the current RTL has been built at LANES = 256. The figures at
  that size come from a model built from the RTL before the area changes of
  trg_bps, trg_interp, trg_comp and trg_slip and the group ports of
  trg_fo_track. Those changes are bit-exact in `make test` and
  `make test-unit` at LANES = 16 and 4, and the trg_bps split into leading
  and later groups, which exists only from LANES = 64, was run against the
  model at LANES = 64 by hand, but not in CI. In trg_slip, the counts of
  the second and later pilot slots of a word (LANES = 64 and above) were not
  simulated after they moved one stage later.
- The LANES = 256 model takes 2 h 9 min and 12.3 GB to build, past the
  aim of 90 minutes. Half of its code is `trg_bps_lane`, written once per
  instance; hierarchical verilation did not take `trg_bps_group` apart
  with Verilator 5.052 (see the verification chapter). CI therefore runs
  the main list at LANES = 16, where the loop tests sized for 256 do not
  run; they are checked at LANES = 16 only through `loop16_reinit`,
  `freq16_noise_s128` and `freq16_restart`.
- trg_slip misses the clock at LANES = 256 by 192 ps (`make synth
  SYN_UNITS=trg_slip`). The worst path runs from a step group's peak
  register through the cross-group carry of the peak, a chain over the 16
  groups, and the scan of the last group to the pilot stage.
- trg_interp and trg_bps have no `make synth` figure at
  LANES = 256 (runs in `doc/physical.rst`). trg_bps misses its area budget
  of about 200 cells per lane-phase (ceiling 400): the lane alone maps to
  391 cells per lane-phase and the window module to 274 in plain Yosys
  mappings at the LANES = 256 parameters. trg_interp_group maps to about
  11,000 cells per lane, and trg_comp takes 2.35 million cells at
  LANES = 256, so the full-size block is far larger than the plan's
  budget.
- Pilot-only mode misses the AWGN penalty in every format (0.53 to
  0.65 dB), so `ber_awgn`, `awgn_*_pilot` and `awgn16_qpsk_pilot` fail as
  listed. At LANES = 16 blind 64QAM also misses it (0.496 dB in
  `make perf PERF_LANES=16`), while at LANES = 256 it meets it (0.117 dB).
- No slip outlives the next pilot only where the pilots themselves are
  right. Blind mode at 16QAM, 10 dB and 5 MHz with block averaging over 64
  symbols per polarization lets a turn outlive three pilots at LANES = 16
  (`slip16_noise_block_130`; seeds 131 to 133 pass, and seed 131 at
  LANES = 256). Two adjacent pilots outside their true quadrants confirmed a false
  slip, and the next right pilot was refused because its block ended with a
  fine-index jump of exactly pi/4, which the unwrap does not count. The
  limits of the rule are stated in the slip section of `doc/algorithm.rst`.
  In the slip table, blind mode at 8 dB and 1 MHz lets turned segments
  outlive a pilot in every averaging mode.
- `make pnr` has finished for trg_csr and trg_pilot_est only.
- `make gate` has not passed as a whole. The top at LANES = 4 synthesized
  to 675,857 cells. `make gate-reset` passes: in Icarus, started from X,
  every control output is known in all 192 cycles after reset, and the
  planted run without reset fails (26 minutes, 7.5 GB). The Verilator
  build of the netlist for `make gate-test` did not finish in 77 minutes,
  so no top-level test has run on the netlist. The netlist was synthesized
  from the RTL before this release's area changes.
- M15 is settled by an eqy proof under a harness that allows every
  reinitialization request the lock machine can make (see the verification
  chapter), not by a test. The simulation assertion `a_reinit_window` checks
  a wider window than that harness assumes.
- `.ci/run` took 32 minutes on 8 cores from a clean clone with an empty
  HOME, beside two synthesis runs of three cores each: `make test` 332 s,
  `make test-unit` 152 s, `make mutants` 1,419 s (its longest part is the
  single-threaded eqy proof of M15, about 20 minutes), with lint, elab and
  formal beside them. That run failed on three mutant rows whose lines
  were gone, which have left the table since. A second `make mutants`
  failed because the unmutated models of two lane counts built the same C
  objects at once, which is fixed; after the fix `make mutants` passed all
  rows but M15 in 228 s from the compiler cache (M15 was left out of that
  run for time, and was proved in the full run before). The whole
  `.ci/run` has not been repeated since. It was not timed on a 2-core
  machine; the mutant step
  alone is estimated at about 40 minutes there.
- `bps_commit` commits only after gaps; commits of BPS settings under
  unbroken traffic are covered by `bps_walk`.
- Release 1.0 is not tagged, because `make pnr` and `make gate` have not
  passed and trg_slip misses the clock at full size.
