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
| `make test-unit` | Unit testbenches of trg_bps and trg_slip at LANES = 64, 16 and 4 |
| `make formal` | SymbiYosys proofs at LANES = 4: delay lines, stream order, commit rule |
| `make sim TEST=name SEED=n` | One test on the LANES = 16 model (`SIM_LANES` selects another) |
| `make perf` | Performance figures on the RTL over 10^6 symbols per point, one table (`PERF_LANES`, `PERF_SELECT`) |
| `make rsnr` | RSNR cost at BER 1e-2 in pilot-only mode, 10^6 symbols per SNR point |
| `make qloss` | Quantization loss of the BPS widths from the C models alone |
| `make synth` | Per-unit synthesis on ASAP7 and timing at the slow corner before placement |
| `make pnr UNIT=name` | Layout of one unit at LANES = 16 (trg_bps, trg_interp and trg_comp at LANES = 4) |
| `make gate` | The top synthesized at LANES = 4: one top-level test replayed from the C model's vectors on the flattened netlist in Verilator (`make gate-test`, on the RTL top with `make gate-test-rtl`) and reset from X in Icarus (`make gate-reset`), not in CI |
| `make build-256` | The LANES = 256 model (about two hours and 12 GB, not in CI) |
| `make mutants` | Deliberate one-line faults of the tested units, each against its test, or proved equivalent by eqy (`MUTANT_ROWS` selects rows) |
| `make tables` | Regenerates `rtl/trg_tables_pkg.sv` |

`make pnr` places the block unit by unit at LANES = 16 (trg_bps,
trg_interp and trg_comp at LANES = 4) with the same flow configuration and constraints as `make synth`,
because a full-size unit does not fit the layout machine.

## Measured results

The simulation figures at LANES = 256 and the gate-level reset figure were
measured on the RTL before the area and timing changes of
trg_bps, trg_interp, trg_comp and trg_slip. Those changes are bit-exact with
the C model in `make test` at LANES = 16 and `make test-unit` at LANES = 64,
16 and 4 (see known issues).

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
| Slack at the slow corner before placement, LANES = 256 | positive | trg_ingress +368, trg_pilot_est +687, trg_fo_track +797, trg_interp +348, trg_slip +259, trg_comp +445 (older RTL), trg_csr +825 ps; of trg_bps, the group module +292 and the argmin module +864 ps, the window and the whole unit not timed by the flow | `make synth SYN_UNITS=<unit>` (table in the physical design chapter) |
| Cells at LANES = 256 | reported | trg_ingress 173,536, trg_pilot_est 198,983, trg_fo_track 154,117, trg_interp 3,627,607 (14,170 per lane), trg_slip 306,580, trg_comp 2,348,314 (older RTL), trg_csr 8,796 | `make synth SYN_UNITS=<unit>` |
| Layout of trg_csr (flow corners WC and BC) | setup and hold met, no DRC violation from the router | setup +350.5 ps, hold +20.8 ps, 9,731 cells, 0 router DRC violations | `make pnr UNIT=trg_csr` |
| Layout of trg_pilot_est, LANES = 16 | setup and hold met, no DRC violation from the router | setup +195.8 ps, hold +26.4 ps, 22,171 cells, 0 router DRC violations (routing and final figures from the flow's `finish` step in the same work area, see the physical design chapter) | `make pnr UNIT=trg_pilot_est` |
| Layout of trg_fo_track, LANES = 16 | setup and hold met, no DRC violation from the router | setup +555.3 ps (WC), hold +25.2 ps (BC), 17,927 cells, 0 router DRC violations | `make pnr UNIT=trg_fo_track` |
| trg_bps cells per lane-phase, LANES = 256 | about 200, at most 400 | 1,508 without the glue through the flow (miss): group 794 (+292 ps), window 583 (timing not finished), argmin 131 (+864 ps) | `make synth SYN_UNITS="trg_bps_group trg_bps_window trg_bps_pick" SYN_LANES=256` |
| RSNR cost in pilot-only mode, DP-16QAM, 100 kHz, S = 32, 0 ps/nm | at most 0.3 dB | 0.518 dB (miss), LANES = 16 | `make perf PERF_LANES=16 PERF_SELECT=rsnr_pilot_100k` |
| Pilot-only AWGN penalty, double and bit-true C models, LANES = 256, S = 32 | bit-true within 0.15 dB of double | averaging on: QPSK 0.544/0.549, 16QAM 0.471/0.507, 64QAM 0.503/0.616 dB; off: 1.114/1.122, 0.910/0.951, 0.943/1.071 dB | `make pilot-noise` |
| Functional coverage | every bin | all 35 bins and all 144 BPS combinations | `make coverage` |
| Code coverage of `rtl/`, LANES = 16, exclusions in the verification chapter | 90 % of lines and branches | 97.8 % of lines (444 of 454), 94.8 % of branches (507 of 535) | `make coverage` |
| Mutants of the tested units | every row killed or settled, at most two waived | 43 rows: 40 killed, 1 proved equivalent by eqy (M15), 2 waived as equivalent (M09, M11). M32 is killed by `slip_step_edge` and M17 at LANES = 32 | `make mutants` |
| CI time, `.ci/run` from a clean clone, empty HOME | half an hour on 8 cores, inside 120 minutes on 2 | 26 min on 8 cores beside a synthesis run (6,905 CPU seconds, so about 58 min on 2 cores, not measured there); `make test` and `make test-unit` 558 s, `make mutants` 1,002 s | `.ci/run` |
| Gate level, top at LANES = 4 | one top-level test on the netlist, every control output known after reset from X | reset: known in all 192 cycles after reset (675,857-cell netlist of older RTL, Icarus). The vector test passes on the RTL top (96 words) and fails on the 702,560-cell netlist of this RTL with 36 of 96 words wrong (known issues) | `make gate-reset`, `make gate-test-rtl`, `make gate-test` |
| LANES = 256 model build | reported | 2 h 9 min, 12.3 GB peak (30 min of verilation at 12.0 GB), shared 8-core machine | `make build-256` |

## Known issues

Every test label in `dv/known_failures.txt` is named below.

- The LANES = 256 simulation figures and the gate reset figure come from
  RTL older than this revision, because the 256 model is rebuilt only once
  the RTL has settled. The changes since are bit-exact in
  `make test` (LANES = 16) and `make test-unit` (LANES = 64, 16 and 4).
- `make build-256` takes 2 h 9 min and 12.3 GB, over its 90-minute aim,
  because Verilator writes the code of `trg_bps_lane` once per instance.
- trg_bps misses its area budget (1,508 cells per lane-phase before the
  glue through the flow, against a ceiling of 400), because the distance
  and sum widths of the bit-true model leave the lane and window logic
  several times over the budget.
- trg_bps has no `make synth` figure as a whole and trg_bps_window no slack
  at LANES = 256, because the unit (above 12 million cells) does not fit the
  machine and the window's timing step had not finished at this revision.
- trg_comp has no `make synth` figure at LANES = 256 for the current RTL,
  because its run was not reached in this revision (the row comes from the
  RTL before the three-product derotation).
- trg_interp misses the clock at LANES = 4 by 138 ps (`make synth
  SYN_UNITS=trg_interp SYN_LANES=4`), because the visibility of its 64
  look-ahead words is a chain of one gate per word.
- Pilot-only mode misses the 0.3 dB AWGN penalty (`ber_awgn`,
  `awgn_qpsk_pilot`, `awgn_16qam_pilot`, `awgn_64qam_pilot`,
  `awgn16_qpsk_pilot`) and the RSNR target (0.518 dB at LANES = 16),
  because each estimate averages one pilot pair and the double-precision
  model shows the same penalty (`make pilot-noise`).
- Blind 64QAM misses the AWGN penalty at LANES = 16 (0.496 dB, measured on
  older RTL) while meeting it at LANES = 256 (0.117 dB); the cause has not
  been analysed.
- `slip16_noise_block_130` fails, because two adjacent wrong pilots confirm
  a false slip and the next right pilot is refused when its block ends with
  a fine-index jump of exactly pi/4, so no slip outlives the next pilot
  only where the pilots are right.
- `make test DV_LANES=4` (not in CI) fails `throughput` and
  `throughput_modes`, because they run fewer words than the 170-clock
  latency at that size, and `slip_gap_s128` and `slip_gap_quarter`
  (no lock within 25,600 words), whose cause has not been analysed.
- The double-precision model floors its output where the block rounds to
  8 bits, so the 64QAM quantization loss (about 0.1 dB) includes about
  0.07 dB of that difference.
- `make pnr` has passed for trg_csr and trg_fo_track only (trg_pilot_est's
  routing comes from the flow's `finish` step after `make pnr` stopped),
  because a layout takes one to two hours here and trg_interp (90,858
  cells) and trg_comp (60,924 cells) exceed the routable size even at
  LANES = 4.
- `gate_test` (`make gate-test`) fails on the LANES = 4 netlist with 36
  words off by a small rotation and both power registers off, because the
  slang front end of synthesis reads the part-select `value[G-2:0]` of the
  signed typedef `v_t` in the slicer error of trg_bps_lane as signed and
  sign-extends it, where Verilator and IEEE Std 1800-2017 (section 11.8.1)
  take it as unsigned.
- Mutant M15 is settled by an eqy proof, not by a test, because the fault
  changes only reinitialization requests that the lock machine never makes.
- `.ci/run` has not been timed on a 2-core machine, because none is
  available here; from its CPU time it should take about 58 minutes there.
- `bps_commit` commits BPS settings only after gaps, so commits under
  unbroken traffic rest on `bps_walk`.
- Release 1.0 is not tagged, because `make pnr` and `make gate` have not
  passed and trg_bps misses its area budget.
