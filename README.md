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
| `make test` | Top-level regression at LANES = 256 against the bit-true C model |
| `make mutants` | Deliberate one-line faults of the tested units, each against its test |
| `make tables` | Regenerates `rtl/trg_tables_pkg.sv` |
