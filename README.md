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
- Second-order frequency loop with a per-lane NCO, range +/-200 MHz.
- Linear interpolation between pilot estimates with one word of look-ahead.
- Pilot-resolved cycle-slip correction in blind mode, with pilot
  confirmation and slip location at the largest unwrapped step.
- Blind phase search with 8 or 16 test phases and block or sliding-window
  averaging is specified and modelled; the RTL unit is the pilot-only form
  (see known issues).
- APB4 registers with shadow and active sets committed at a superframe start,
  counters with snapshot, lock state machine.

The specification is in `doc/` (reStructuredText): `doc/interface.rst` for
ports, registers and ordering, `doc/algorithm.rst` for the bit-true
arithmetic. Software uses `include/trg_cpe_regs.h`.

## Build and test

The test command is `.ci/run`, which runs `make lint`, `make elab`,
`make test` and `make mutants`. Verilator 5.052, Yosys with `read_slang`,
slang and Python 3 are needed.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the LANES = 256, 16 and 4 builds |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | Top-level regression at LANES = 256 (and two tests at LANES = 16) against the bit-true C model |
| `make sim TEST=name SEED=n` | One test on the LANES = 16 model (`SIM_LANES` selects another) |
| `make rsnr` | RSNR cost at BER 1e-2, 10^6 symbols per SNR point, outside the regression |
| `make mutants` | Deliberate one-line faults of the tested units, each against its test |
| `make tables` | Regenerates `rtl/trg_tables_pkg.sv` |

## Measured results

All figures come from the RTL at LANES = 256 in the pilot-only estimation
mode unless stated.

| Figure | Target | Result | Target of make |
|---|---|---|---|
| Latency | at most 32 clocks, equal in all modes | 30 clocks, checked on every word of every test | `make test` |
| Throughput | 512 symbols in and out on every valid clock | met in every test, including commits and gaps | `make test` |
| Bit-true match with the C model | every symbol, mark, flag and register read | every test outside the known issues | `make test` |
| BER with phase noise off, 16QAM at 14 dB | tracks AWGN theory | 1.28e-2 against 9.38e-3 (0.49 dB) | `make test` (`ber_awgn`) |
| RSNR cost, DP-16QAM, 100 kHz, S = 32, 0 ps/nm | at most 0.3 dB | 0.50 dB (pilot only) | `make rsnr` |
| Frequency acquisition, steps to +/-100 and +/-200 MHz, default gains | not set | 2689 to 4106 words at S = 32 and S = 128 | `make test` (`freq_step_*`) |
| Reacquisition at +200 MHz, S = 128, after 6000 noise-only words | reacquires within range | FREQ within +/-408 during noise, lock back, 195.1 MHz after 3655 words | `make test` (`freq_noise_s128`) |
| Mutants of the tested units | every row killed or settled | 22 killed, 2 waived as equivalent, 6 without a catching test | `make mutants` |

## Known issues

- `trg_bps` in this tree is the pilot-only form (zero-angle index on every
  lane). The complete unit exists and matches the model at LANES = 16 and 4,
  but it is about 1,680 cells per lane-phase against the budget of about 200,
  its window sums chain several carry-propagate adds in one stage, and its
  LANES = 256 Verilator model did not compile in useful time. Until it lands,
  the pilot and BPS mode and the blind mode do not match the model, and the
  27 `bps_*`, `slip_*` and `false_slips_*` tests listed in
  `dv/known_failures.txt` fail. The three `slip_start_*` tests pass, because
  without noise the complete unit would also pick the zero angle.
- `trg_slip` is complete but, apart from the `slip_start_*` tests, has been
  checked against the model only with a stand-in fine index at LANES = 16
  and 4 (and five of six long runs at 256), because the blind mode needs the
  complete BPS unit. One run at LANES = 256
  (seed 2 of a random slip test outside the repository) read STATUS.LOCK as 0
  where the model gave 1; the cause is not found.
- The RSNR cost in pilot-only mode is 0.50 dB against the 0.3 dB target
  (`make rsnr`). The fine estimate of the blind phase search is meant to close
  the gap.
- The loop integrator keeps no fraction bits, and its gain is an arithmetic
  shift that floors, so a positive slope error below 2^GAIN_I per word never
  moves it. The frequency estimate settles 4 to 7 MHz below the offset at the
  default gains; interpolation removes the remainder.
- Two adjacent pilots both received in the wrong quadrant confirm a false
  slip, or let a real one outlive one pilot, as the confirmation rule allows.
- Six mutants (M01, M15, M20, M23, M24, M29 in `dv/mutants.tsv`) have no test
  that catches them yet.
- The assertion checkers of trg_ingress and trg_interp are not bound, because
  their ports name internal signals.
- `make synth`, `make pnr`, the formal proofs at LANES = 4 and the coverage
  target are not written yet. Stage timing has been estimated per unit only,
  from Yosys synthesis without placement.
