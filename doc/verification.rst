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
   * - ``lock_loss``
     - All-zero input with loss of lock and reacquisition, at LANES = 256 and
       at LANES = 16 with S = 128, and no lock before the first superframe
       start.
   * - ``counters_idle``
     - All-zero and noise-only input leave the counters unchanged while out
       of lock.
   * - ``resets``
     - Each reset alone, both together and overlapping, with an access in the
       first cycle after each.
   * - ``commit_fields``, ``collisions``, ``registers``
     - Commits of every mode register under traffic, every collision of the
       interface chapter that the ports can produce, reset values, access
       types, strobes and reserved encodings, all through the C register
       header.
   * - ``bps_mode``, ``bps_gaps``, ``bps_commit``
     - Every value of every BPS field in all formats, gaps inside averaging
       windows, and commits of BPS fields under traffic.
   * - ``slip_noise``, ``slip_step``, ``slip_start``, ``slip_gap``
     - Real slips from phase noise, a directed step corrected back to its
       location, a constellation turned from the start, and a slip before a
       gap whose confirming pilot is cut off.
   * - ``false_slips``
     - No false slip from a lone bad pilot at QPSK 7 dB and 16QAM 8 dB, and
       none from two pilots in one block.
   * - ``freq_track``, ``freq_noise``, ``freq_restart``
     - Frequency steps and ramps through 0, +/-100 and +/-200 MHz at every
       spacing, reacquisition at +200 MHz and S = 128 after a long
       noise-only stretch, and restarts after a commit and a datapath reset.

The assertion checkers of trg_csr, trg_pilot_est, trg_fo_track and trg_comp
are bound in every test. The checkers of trg_ingress and trg_interp are not
bound yet, because their ports name internal signals.
