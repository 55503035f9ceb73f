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
- Blind phase search with 8 or 16 test phases and block or sliding-window
  averaging on a reduced-precision copy of the symbol is specified and
  modelled; the RTL unit in this tree is the pilot-only form (see known
  issues).
- APB4 registers with shadow and active sets committed at a superframe start,
  counters with snapshot, lock state machine.

The specification is in `doc/` (reStructuredText): `doc/interface.rst` for
ports, registers and ordering, `doc/algorithm.rst` for the bit-true
arithmetic, `doc/physical.rst` for synthesis and layout, `doc/formal.rst`
for the proofs. Software uses `include/trg_cpe_regs.h`.

## Build and test

The test command is `.ci/run`, which runs `make lint`, `make elab`,
`make test`, `make test-unit`, `make formal` and `make mutants`.
Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys with Yices and
Python 3 are needed; `make synth` and `make pnr` need the OpenROAD flow
scripts with the ASAP7 platform.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the LANES = 256, 16 and 4 builds |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | Top-level regression at LANES = 256 (and a few tests at LANES = 16) against the bit-true C model |
| `make test-unit` | Unit testbenches of trg_bps and trg_slip at LANES = 16 and 4 |
| `make formal` | SymbiYosys proofs at LANES = 4: delay lines, stream order, commit rule |
| `make sim TEST=name SEED=n` | One test on the LANES = 16 model (`SIM_LANES` selects another) |
| `make perf` | Performance figures on the RTL over 10^6 symbols per point (`PERF_LANES`) |
| `make rsnr` | RSNR cost at BER 1e-2 in pilot-only mode, 10^6 symbols per SNR point |
| `make qloss` | Quantization loss of the BPS widths from the C models alone |
| `make synth` | Per-unit synthesis on ASAP7 and timing at the slow corner before placement |
| `make pnr UNIT=name` | Layout of one unit at LANES = 16 (trg_bps at LANES = 4) |
| `make mutants` | Deliberate one-line faults of the tested units, each against its test |
| `make tables` | Regenerates `rtl/trg_tables_pkg.sv` |

`make pnr` runs the same configuration as `make synth`, unit by unit at
LANES = 16, because a full-size unit does not fit the layout machine.

## Measured results

| Figure | Target | Result | Target of make |
|---|---|---|---|
| Latency | at most 32 clocks, equal in all modes | 30 clocks at LANES = 256, checked on every word of every test | `make test` (`throughput` measures it apart from the scoreboard) |
| Throughput | 512 symbols in and out on every valid clock | met in every test, including commits and gaps | `make test` |
| Bit-true match with the C model | every symbol, mark, flag and register read | every test outside the known issues | `make test` |
| Frequency steps to 0, +/-100, +/-200 MHz, phase noise off | FREQ within 0.2 MHz | within 0.075 MHz at S = 32, 64 and 128 in pilot-only mode (largest error 0.074 MHz at +200 MHz, S = 128), acquired after 6,336 to 7,872 words | `make test` (`loop_step_*`) |
| Reacquisition at +200 MHz, S = 128, after 6000 noise-only words | reacquires within range | passes | `make test` (`freq_noise_s128`) |
| AWGN penalty at BER 1e-2, pilot-only mode, LANES = 16 | tracks theory (at most 0.3 dB) | QPSK 0.57, 16QAM 0.48, 64QAM 0.59 dB | `make perf PERF_LANES=16` |
| RSNR cost, DP-16QAM, 100 kHz, S = 32, 0 ps/nm, pilot-only RTL at LANES = 16 | at most 0.3 dB | 0.49 dB | `make perf PERF_LANES=16` |
| Quantization loss, RTL against the double model, pilot-only, LANES = 16 | within 0.15 dB | 0.030 dB (100 kHz, 0 ps/nm), 0.046 dB (1 MHz, 10,000 ps/nm) | `make perf PERF_LANES=16` |
| Quantization loss of the BPS widths, C models, DP-16QAM, S = 32 | within 0.15 dB | 0.045 dB pilot and BPS, 0.033 dB blind (64QAM 0.10 dB) | `make qloss` |
| RSNR cost of the algorithm with BPS, C bit-true model | at most 0.3 dB | 0.13 dB pilot and BPS, 0.17 dB blind | `make qloss` |
| Slack at the slow corner before placement | positive | +330 to +965 ps for trg_fo_track, trg_csr, trg_comp, trg_ingress, trg_pilot_est, trg_slip | `make synth` (lane counts in `doc/physical.rst`) |
| Layout of trg_csr (flow corners WC and BC) | setup and hold met, no DRC violation from the router | setup +350.5 ps, hold +20.8 ps, 9,731 cells, 0 router DRC violations | `make pnr UNIT=trg_csr` |
| Mutants of the tested units | every row killed or settled | 24 killed, 2 waived as equivalent, 4 without a catching test that passes on this tree (M01, M15, M20, M24) | `make mutants` |

## Known issues

- `trg_bps` in this tree is the pilot-only form (zero-angle index on every
  lane). The complete unit on the reduced-precision arithmetic of the
  specification matches the model at LANES = 16 (all 15 `bps_*` and all six
  `false_slips_*` tests), but it is about 980 cells per lane-phase at
  LANES = 16 in a Yosys mapping run outside the make targets, against the
  budget of about 200 and the ceiling of 400, its window stage still chains
  two carry-propagate adds, and its LANES = 256 Verilator model produced
  1,148 C++ files that had not compiled after many minutes. So it is not
  merged. Until it lands, the pilot and BPS mode and the blind mode do not
  match the model, and every test in `dv/known_failures.txt` that needs
  them fails: the `bps_*`, `slip_*` (but `slip_start_*`), `false_slips_*`,
  `slip_random_*`, `slip_counted`, `slip_floor_*` and BPS-mode `awgn_*` and
  `loop_*` tests, and the BPS unit-bench runs.
- Pilot-only mode misses the RSNR-cost goal (0.49 dB) and the AWGN penalty
  (0.48 to 0.59 dB), so `ber_awgn` and `awgn_*_pilot` fail as listed. The
  C models put the RSNR cost with BPS at 0.13 dB.
- The performance runs of `make perf` were run at LANES = 16 only; the
  LANES = 256 figures and the slip table per averaging mode need the complete
  trg_bps.
- `trg_comp` is about 6,600 cells per lane and polarization at LANES = 16
  (`make synth`), so it too is far above what the full-size block can hold.
  The layout of the whole top at LANES = 4 synthesized to 212,714 cells, two
  thirds of them flip-flops of the look-ahead delay lines.
- In trg_slip the cross-group carry and the offset broadcast still share a
  stage with other logic. The unit meets timing before placement at
  LANES = 16 (+330 ps) but has not been synthesized at LANES = 256.
- `make synth` has not run at LANES = 256 for trg_ingress, trg_pilot_est,
  trg_interp, trg_slip and trg_comp, nor at all for trg_interp and trg_bps.
  `make pnr` has finished for trg_csr only.
- Two adjacent pilots both received in the wrong quadrant confirm a false
  slip, or let a real one outlive one pilot, as the confirmation rule allows.
  A single bad pilot decides alone when the next pilot fails the floor or is
  cut off by a gap.
- Mutant M15 survives every test (suspected equivalent, not shown). M01, M20
  and M24 are killed by `slip_counted`, `slip_floor_words` and
  `slip_floor_edge` only with a complete trg_bps.
- `slip_random` never reached lock at LANES = 4, so the lock-status check it
  was written for has not been exercised there. The STATUS.LOCK mismatch
  seen earlier was found: the model applied register effects of words that
  had left before a datapath reset; `lock_reset` covers it.
- Coverage collection is not written.
- `.ci/run` took 43 minutes on 8 cores against an aim of ten. Most of it is
  the mutant step, which builds a LANES = 256 model for row M17 with two
  compile jobs, and the two full regression models.
