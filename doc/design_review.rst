Design review
=============

The architecture was reviewed in two rounds before the RTL was written. The
first round worked concrete cases through it in ordinary operation, at limits
and errors, and against the budgets. The second round read the revised
architecture against the requirements. Each finding below names the test or
run that checks its fix, or says that none does. Tests are top-level labels of
``make test``. Labels in the ``DV_SIZED_256_*`` lists run only on the
LANES = 256 model, and every other label runs on the LANES = 16 model in CI.

First round
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The pipeline advanced only on valid words, so a word before a 3-clock
       gap left after 33 clocks and words stayed inside when traffic
       stopped.
     - critical
     - The pipeline runs every clock with a valid bit per word and a fixed
       latency. A gap cuts look-ahead, words carry a cut-after flag, and
       loops count words by sequence number.
     - ``gaps`` (random, periodic and long gaps, traffic stopped), and the
       latency and ordering checker of every test.
   * - 2
     - BPS at about 800 cells per lane and test phase did not fit the layout
       machine, and flat synthesis took hours.
     - critical
     - About 200 cells per lane-phase, 16-lane group modules, hierarchical
       synthesis, layout unit by unit.
     - No test. ``make synth`` per unit at LANES = 256 (physical design
       chapter) maps each group module once. The budget is not met (known
       issue), because plain Yosys mappings at the LANES = 256 parameters
       give 391 cells per lane-phase for the trg_bps lane and 274 for its window
       module, and trg_bps has no ``make synth`` figure. trg_interp_group
       maps to about 11,000 cells per lane and trg_comp_group to about
       4,550 per lane and polarization, so BPS is not the only large unit.
   * - 3
     - QPSK at 7.3 dB: a lone wrong pilot declared a slip and turned about S
       symbols; in pilot and BPS mode every declared slip was false.
     - critical
     - A new quadrant needs the next pilot's confirmation and the pilot
       floor. Slip correction runs in blind mode only, where a quadrant
       ambiguity exists.
     - ``false_slips_qpsk7_blind``, ``false_slips_qpsk7_pb``,
       ``false_slips_16qam8_blind``, ``false_slips_16qam8_pb``,
       ``false_slips_block_two_pilots``, ``false_slips_block_qpsk7`` and
       their twins ``false_slips16_*`` with 16 times the words, all passing
       on the LANES = 16 model.
   * - 4
     - A datapath reset alone copied a half-written shadow set into the
       active set, and both resets together loaded X.
     - major
     - ``rst_n`` loads the defaults into the active set; only a requested
       commit at a superframe start changes it otherwise.
     - ``reset_datapath``, ``reset_register``.
   * - 5
     - At LANES = 16 and S = 128 most lock windows held no pilot and counted
       as good, so all-zero input never dropped lock.
     - major
     - Lock windows count 2^k known pilots.
     - ``regs_lock_zero_s128`` and, at LANES = 16, ``regs16_lock_zero_s128``
       (no lock before the first superframe start, loss and reacquisition).
   * - 6
     - All-zero input declared about 12 slips per word and saturated the
       counters.
     - major
     - Pilot floor, counting only while locked, and a clear command.
     - ``regs_lock_zero``, ``regs_counters_idle`` and, at LANES = 16,
       ``regs16_counters_idle_s128`` in pilot-only mode. The slip storm itself
       needs blind mode: ``slip16_noise_16qam`` and ``slip16_noise_block``
       pass, ``slip16_noise_block_130`` fails (known issue).
   * - 7
     - After a long noise-only stretch the loop integrator walked to about
       1 GHz and settled on an alias when signal returned at +200 MHz and
       S = 128.
     - major
     - Integrator and increment clamp at +/-200 MHz; the loop is
       reinitialized after every run of bad windows while out of lock.
     - ``freq16_noise_s128`` at LANES = 16 (a noise-only stretch, then
       +200 MHz at S = 128: FREQ stays within range and lock returns), and
       ``freq_noise_s128`` with 6000 noise-only words on the LANES = 256
       model.
   * - 8
     - The CORDIC and BPS stage counts added up to 33 clocks.
     - major
     - Unwrap and slope error leave the payload path; carry-save trees in
       BPS; 30 clocks.
     - The latency checker of every test (30 clocks at LANES = 256 in
       ``make test DV_LANES=256`` and ``make perf PERF_LANES=256``, and 62
       clocks at LANES = 16). Slack at the
       slow corner before placement at LANES = 256 (``make synth``):
       trg_ingress +368 ps, trg_pilot_est +687 ps, trg_fo_track +797 ps,
       trg_comp +445 ps, trg_csr +825 ps, and trg_slip -192 ps on its
       cross-group carry (known issue). trg_interp and trg_bps were not
       timed at LANES = 256.
   * - 9
     - Sixteen unrolled LFSR steps with programmable taps form a one-clock
       loop of about twice the period.
     - major
     - GF(2) jump matrix built by a sequential engine from the shadow taps;
       a commit waits until the tables are ready.
     - ``lfsr_jump`` (non-default taps, random seeds, commits to every
       spacing, zero bit errors).
   * - 10
     - The known pilot values reached only the estimator, so slip check and
       error power had nothing to compare with.
     - major
     - Two bits per pilot slot travel with the word.
     - ``pilot_values`` (pilot marks, pilot symbols and the pilot and error
       power registers).
   * - 11
     - A 16-entry derotation table cannot hold the 24 test angles of all
       modes.
     - minor
     - One 32-entry table in pi/64 steps shared by BPS and the final
       derotation.
     - ``rotation_table`` reaches index 16 in pilot-only mode, and
       ``bps_walk`` with the ``bps_*`` tests reaches the test angles of all
       144 BPS settings (``make coverage``).
   * - 12
     - After a restart the first word's estimate differences span 192
       symbols, which needed a divide.
     - minor
     - A word whose differences do not span exactly max(LANES, S) symbols
       gives zero slope error.
     - ``freq16_restart`` at LANES = 16 and ``freq_restart`` on the
       LANES = 256 model (commit and datapath reset), through the model
       comparison of every output word.

Second round
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Blind mode with the constellation turned by a quarter turn from the
       start: no segment has a step, so every confirmed pilot is rejected
       and the payload stays turned.
     - major
     - The step only locates a slip. With no step the new offset applies
       from the first symbol of the segment.
     - ``slip16_start_quarter``, ``slip16_start_half_s128``,
       ``slip16_start_three_block`` (one, two and three quarter turns from
       the first symbol, no noise); the ``slip_start_*`` labels are their
       LANES = 256 forms.
   * - 2
     - A slip shortly before a valid gap: the confirming pilot lies after
       the gap, so the slip outlived its next pilot.
     - major
     - When the confirming pilot is cut off by a gap, a restart or the
       floor, the pilot decides alone.
     - ``slip_gap_s128``, ``slip_gap_quarter`` and their twins
       ``slip16_gap_s128`` and ``slip16_gap_quarter``, all passing on
       the LANES = 16 model.
   * - 3
     - The lock flag of a word cannot be the state after its own pilots and
       leave with the word within 32 clocks.
     - major
     - The lock flag of word n is the state after word n - K_FLAG,
       K_FLAG = 8.
     - The model comparison of ``out_lock`` in every test, with lock gained
       and lost in ``regs_lock_zero``.
