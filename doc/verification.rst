Verification
============

The block is verified at the top level against a bit-true C reference model,
called over DPI from a SystemVerilog testbench. The model and the tests are
written from this manual, and the model decides every expected value. A
double-precision model of the same algorithm serves the quantization-loss
measurement.

Testbench
---------

The testbench drives both resets, the APB4 port and the input stream, and
gives the model every clock edge with exactly what the block sampled. A seeded
C channel produces the input: a PRBS payload mapped to the format's grid,
pilots from the LFSR at the programmed positions, superframe starts,
chromatic dispersion applied and compensated with the local-oscillator phase
noise between the two so that equalization-enhanced phase noise appears,
Wiener phase noise of variance 2 pi LW / fb per symbol, a frequency offset,
AWGN and rounding to 8 bits. A demapper counts bit errors, and a
rotation-matching detector (Cycle-Slip Rate Analysis of Blind Phase Search DSP
Circuit Implementations, section 3) counts cycle slips.

The scoreboard checks every output word against the model: all symbols, pilot
marks and the superframe, lock and slip flags. Independently of the model it
checks that ``out_valid`` is ``in_valid`` delayed by the specified latency,
that every accepted word leaves once and in order, that flags are low without
``out_valid``, and that a test ends within its cycle budget. Every APB read is
compared with the model's register file.

Running
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Content
   * - ``make test``
     - The regression at LANES = 256 with fixed seeds. Tests listed in
       ``dv/known_failures.txt`` run and report but do not fail it.
   * - ``make sim TEST=name SEED=n``
     - One test on the LANES = 16 model (``SIM_LANES`` selects another).
   * - ``make rsnr``
     - RSNR at BER 1e-2 for DP-16QAM, 100 kHz, S = 32, 0 ps/nm, 10^6
       symbols per SNR point.
   * - ``make mutants``
     - The mutant table ``dv/mutants.tsv`` against its tests.

Mutants
-------

``dv/mutants.tsv`` holds deliberate one-line test faults, drawn once with
``shuf`` across the units, half of them in control logic, each fault taken
from the fixed operator list of ``scripts/mutants.py``. Each row gives the
old and new text and the test that must catch it. A mutant is applied to a
copy of the committed tree and counts as killed only when the test reports a
failure; a build error, a crash or a wall-clock time-out is no kill. The rows
of the units listed in ``dv/mutants_units.txt`` run in CI.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Content
   * - ``format``
     - QPSK, 16QAM and 64QAM with phase noise and a frequency offset.
   * - ``pilot_lanes``
     - Spacings 32, 64 and 128, offsets 0 and S - 1, so pilots sit on lane 0
       and lane 255.
   * - ``phase_wrap``
     - The carrier crosses +/-pi inside a word.
   * - ``gaps``
     - Single, periodic and long gaps, and traffic that stops.
   * - ``commit_traffic``
     - Commits of spacing, offset and format under traffic.
   * - ``reset_datapath``, ``reset_register``
     - Each reset alone in mid-traffic with a half-written shadow set and an
       APB access in the first cycle after the reset.
   * - ``random_regs``
     - Start from random register state, reserved encodings included.
   * - ``lfsr_jump``
     - Non-default taps, random seeds and commits to every spacing.
   * - ``pilot_values``
     - Pilot marks, pilot symbols and the power registers.
   * - ``rotation_table``
     - Phases swept through the final derotation.
   * - ``ber_awgn``
     - 16QAM BER against AWGN theory with phase noise off.
   * - ``rsnr``
     - RSNR cost in pilot-only mode (outside the regression).
   * - ``lock_zero``, ``lock_zero_l16``
     - All-zero input with loss of lock and reacquisition, at LANES = 256
       and at LANES = 16 with S = 128 (planned).
   * - ``noise_counters``
     - All-zero and noise-only input leave the counters unchanged while out
       of lock (planned).
   * - ``regs_map``, ``regs_collide``
     - Reset values, access types, strobes, reserved encodings and every
       collision of the interface chapter (planned).
   * - ``bps_sweep``
     - Every combination of BPS phases, span, averaging, window and joint
       or per-polarization sums in all formats (planned).
   * - ``slip_directed``, ``slip_quarter_start``, ``slip_gap_confirm``,
       ``slip_lone_pilot``
     - A quarter-turn step corrected back to its location, a constellation
       turned from the start, a slip before a gap, and no false slip from a
       lone bad pilot (planned).
   * - ``loop_steps``, ``loop_noise_200``
     - Frequency steps and ramps up to +/-200 MHz at every spacing, and
       reacquisition after a long noise-only stretch (planned).
