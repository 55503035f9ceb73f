Design review
=============

The architecture was reviewed before the RTL was written. The reviewers
worked concrete cases through it in ordinary operation, at limits and
errors, and against the budgets. The findings of later changes to the
architecture follow in a second table. Each finding names the test, proof or
run that checks its fix and gives its result on this revision.

Tests are top-level labels of ``make test``. Labels in the
``DV_SIZED_256_*`` lists run only on the LANES = 256 model. Every other label
runs on the LANES = 16 model in CI, and the labels of the main list also on
the LANES = 4 model. Results on the LANES = 256 model come from
``make test DV_LANES=256`` on the model described under Full-size model in
the verification chapter.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 4 22 7 20 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - 1
     - The pipeline advanced only on valid words, so a word before a 3-clock
       gap left after 33 clocks and words stayed inside when traffic
       stopped.
     - critical
     - The pipeline runs every clock with a valid bit per word and a fixed
       latency. A gap cuts look-ahead, words carry a cut-after flag, and
       loops count words by sequence number.
     - ``gaps`` (random, periodic and long gaps, traffic stopped and
       restarted), the latency and order checks of the scoreboard in every
       test, and the ``delay`` and ``stream`` proofs of ``make formal``.
     - Pass. ``gaps`` passes, every run at LANES = 16 keeps 64 clocks,
       and both proofs pass at LANES = 4. The LANES = 256 model of this
       RTL (32 clocks) has not run (known issue).
   * - 2
     - BPS at about 800 cells per lane and test phase did not fit the layout
       machine, and flat synthesis took hours.
     - critical
     - About 200 cells per lane-phase, 16-lane group modules, hierarchical
       synthesis, layout unit by unit.
     - ``make synth`` per unit at LANES = 256, which maps each group module
       once, and ``make pnr`` unit by unit.
     - Budget missed (known issue), about 1,528 cells per lane-phase
       against a ceiling of 400, summed over the group modules and the glue.
       No ``make synth`` figure for the whole trg_bps. trg_interp and
       trg_comp are large as well (14,263 and 9,295 cells per lane).
       ``make pnr`` has passed for trg_csr, trg_ingress, trg_pilot_est and
       trg_fo_track, and for trg_comp on the RTL before the current slip
       correction. trg_slip at commit 45aded0 misses setup at WC by
       149.9 ps, and this RTL has not been laid out. It has not run for
       trg_interp and trg_bps (known issues).
   * - 3
     - QPSK at 7.3 dB: a lone wrong pilot declared a slip and turned about S
       symbols. In pilot and BPS mode every declared slip was false.
     - critical
     - The quadrant of every symbol follows the reference of its segment,
       and a pilot more than pi/4 from both of its judges is left out. A pilot
       below the floor gives no phase. Slip correction runs in blind mode
       only, where a quadrant ambiguity exists.
     - ``false_slips_*`` and their twins ``false_slips16_*``: lone pilots
       turned by a quarter turn at QPSK 7 dB and 16QAM 8 dB. No slip flag
       may appear in pilot and BPS mode, nor a turned segment with two
       pilots in one block (``+STRICT``). In blind mode the turned segments
       may not exceed what chance pairs of wrong pilots explain. The
       ``slip_lone_*`` runs: a lone turned pilot before a carrier step of
       0.45 rad at 26 dB, checked per payload symbol. The
       ``slip_first_pilot`` runs: the first pilot of a restart segment
       turned, checked per payload symbol up to the third pilot. The
       ``slip_last_pilot`` runs: the last pilot before a restart word
       turned, checked per payload symbol from pilot j - 2 to that word.
     - Pass at LANES = 16 and 4, except ``slip_first_pilot_s128_o20`` and
       the ``slip_last_pilot`` runs (known issues).
   * - 4
     - A datapath reset alone copied a half-written shadow set into the
       active set, and both resets together loaded X.
     - major
     - ``rst_n`` loads the defaults into the active set. Only a requested
       commit at a superframe start changes it otherwise.
     - ``reset_datapath`` (``rst_n`` alone over a half-written set and a
       pending commit), ``reset_register``, ``regs_resets_1`` and
       ``regs_resets_2`` (both resets together for one cycle over a
       half-written set, and overlapping), and the ``commit`` proof.
     - Pass at LANES = 16. The proof passes at LANES = 4.
   * - 5
     - At LANES = 16 and S = 128 most lock windows held no pilot and counted
       as good, so all-zero input never dropped lock.
     - major
     - Lock windows count 2^k known pilots.
     - ``regs_lock_zero_s128`` and ``regs16_lock_zero_s128``, both at
       LANES = 16 and S = 128: no lock before the first superframe start,
       loss on all-zero input counted once, and reacquisition.
     - Pass at LANES = 16.
   * - 6
     - All-zero input declared about 12 slips per word and saturated the
       counters.
     - major
     - Pilot floor, counting only while locked, and a clear command.
     - ``slip_blind_idle``: lock in blind mode at S = 32, then all-zero
       input, AWGN alone at the signal's power and the signal again. The
       slip, corrected-symbol and lock-loss counters may not move while the
       lock flag is low, although the noise raises slip flags, CLEAR must
       zero them, lock must fall after LOSS_RUN bad windows and return
       with the signal, and a step is counted while locked.
       ``slip_pb_idle`` is the same in pilot and BPS mode.
       ``slip_floor_words`` and ``slip_floor_edge`` (the floor),
       ``slip_counted`` and ``regs_counters_idle`` (counting while locked
       only), ``regs_counters_idle`` and ``regs_collisions`` (CLEAR).
     - Pass at LANES = 16, and with seeds 1 to 8. In blind mode the
       unlocked stretch carries 38 to 58 slip flags per polarization and
       no count.
   * - 7
     - After a long noise-only stretch the loop integrator walked to about
       1 GHz and settled on an alias when signal returned at +200 MHz and
       S = 128.
     - major
     - Integrator and increment clamp at +/-200 MHz. The loop is
       reinitialized after every run of bad windows while out of lock.
     - ``freq16_noise_s128`` and, on the LANES = 256 model,
       ``freq_noise_s128``: a noise-only stretch, then +200 MHz at S = 128.
       FREQ must stay within FMAX, lock must drop and return, and the BER
       after reacquisition must stay below 1e-4. ``loop_reinit`` and
       ``loop16_reinit`` check the reinitialization.
     - Pass at LANES = 16. ``freq_noise_s128`` passed on the LANES = 256
       model of an earlier RTL.
   * - 8
     - The CORDIC and BPS stage counts added up to 33 clocks.
     - major
     - Unwrap and slope error leave the payload path, BPS sums in
       carry-save trees, and the pipeline takes 32 clocks.
     - The latency check of every test, and the slack of ``make synth`` at
       the slow corner before placement, LANES = 256.
     - Latency passes at LANES = 16 (64 clocks) and LANES = 4 (172
       clocks). The LANES = 256 model of this RTL (32 clocks) has not run
       (known issue). Slack is positive in every unit and in each group module of
       trg_bps (physical design chapter). The whole trg_bps is not timed
       (known issue).
   * - 9
     - Sixteen unrolled LFSR steps with programmable taps form a one-clock
       loop of about twice the period.
     - major
     - GF(2) jump matrix built from the shadow taps by an engine of two
       pipeline stages. trg_csr hands the engine the taps one edge ahead,
       so the tables for taps written at edge E are ready at E + 1 and no
       commit waits for them.
     - ``lfsr_jump`` (non-default taps, random seeds, commits from S = 32
       to 64 and 128 under traffic, no bit error), ``spec_taps_commit``
       (new taps at E, COMMIT at E + 2 and a superframe start at E + 2 or
       E + 3, then a pending request and new taps at E - 3 to E before a
       superframe start at E, each of which must commit on the new taps),
       the ``commit`` proof (``a_tables_ready``, ``a_taps_next``), and the
       slack of trg_ingress at LANES = 256.
     - Pass at LANES = 16 and 4. The proof passes. trg_ingress +273.4 ps
       at LANES = 256 before placement.
   * - 10
     - The known pilot values reached only the estimator, so slip check and
       error power had nothing to compare with.
     - major
     - Two bits per pilot slot travel with the word.
     - ``pilot_values`` (pilot marks and symbols at the output, PILOT_POWER
       of a clean stream against 64 x 2 x 2592 and ERROR_POWER against 0),
       and the slip tests, whose quadrant checks use the carried values.
     - Pass at LANES = 16.
   * - 11
     - A 16-entry derotation table cannot hold the 24 test angles of all
       modes.
     - minor
     - One 32-entry table in pi/64 steps shared by BPS and the final
       derotation.
     - ``rotation_sweep_pb`` and ``rotation_sweep_blind``: the skew of Y
       against X swept over a quarter turn with 8 and with 16 test phases,
       so that the final derotation uses every test angle of its span,
       with every symbol compared with the model. The rotation bins of
       ``make coverage`` count the table index of every output symbol.
     - Pass at LANES = 16, and with seeds 1 to 8. Each sweep uses every
       test angle of its setting, and the pilot and BPS sweep no other
       entry. ``make coverage`` counts all 48 bins, the 24 angles of the
       four settings. ``bps_walk_gaps`` and ``bps16_walk_gaps`` reach all 48
       as well. Entries 1, 3, 5, 7, 25, 27, 29 and 31 are no test angle, and
       only the angle rule of slip correction in blind mode can select
       them.
   * - 12
     - After a restart the first word's estimate differences span 192
       symbols, which needed a divide.
     - minor
     - A word whose differences do not span exactly max(LANES, S) symbols
       gives zero slope error.
     - ``freq16_restart``, and on the LANES = 256 model ``freq_restart``,
       ``loop_restart_s64`` and ``loop_restart_s32_pb`` (restarts after
       commits and a datapath reset), through the model comparison of every
       output word. A LANES = 16 word holds at most one pilot, so the
       partial span of the finding arises only on the LANES = 256 model.
     - Pass at LANES = 16. The LANES = 256 labels passed on the model of an
       earlier RTL.

Later architecture changes
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 22 7 20 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - 1
     - Blind mode with the constellation turned by a quarter turn from the
       start, so that no segment has a step at which a slip could be
       placed.
     - major
     - The quadrant follows the pilot phases and needs no step, so a
       constellation turned from the start is taken back in every segment,
       and the first pilot counts the slip.
     - ``slip16_start_quarter``, ``slip16_start_half_s128`` and
       ``slip16_start_three_block``: one, two and three quarter turns from
       the first symbol, no noise, one slip flag per polarization at the
       first pilot and no turned segment after it. The ``slip_start_*``
       labels are their LANES = 256 forms.
     - Pass at LANES = 16. The LANES = 256 forms passed on the model of an
       earlier RTL and have not run on the current slip correction.
   * - 2
     - A slip shortly before a valid gap, whose next pilot lies after the
       gap and is cut off from the symbols before it.
     - major
     - When the pilot at one end of a segment is cut off by a gap, a
       restart or the floor, the pilot at the other end gives the
       reference alone.
     - ``slip_gap_s128``, ``slip_gap_quarter`` and their twins
       ``slip16_gap_s128`` and ``slip16_gap_quarter``: a step before the
       gap, one slip flag on the word of its pilot, none after the gap, and
       no pilot outlived. The ``gaps`` runs of the trg_slip unit bench.
     - Pass at LANES = 16 and 4, and the unit bench at LANES = 64 and 16.
   * - 3
     - The lock flag of a word cannot be the state after its own pilots and
       leave with the word within 32 clocks.
     - major
     - The lock flag of word n is the state after word n - K_FLAG,
       K_FLAG = 8.
     - The model comparison of ``out_lock`` in every test, with lock gained,
       lost and regained in ``regs_lock_zero``.
     - Pass at LANES = 16.
   * - 4
     - After power-up, rst_n and then presetn: whether TABLES_READY dropped
       after presetn depended on whether the unknown taps of the first run
       equalled the defaults.
     - major
     - TABLES_READY restarts its start-up of four edges after either
       reset, whatever the taps, and no register write clears it.
     - ``spec_presetn_write`` and ``spec_tables_edge`` (``rst_n`` and
       presetn over other and over the default taps, new taps, and writes
       that keep the taps), ``spec_tables_writes`` and
       ``spec_commit_early`` (writes of every register with a request
       pending), ``regs_collisions`` (new taps and a MODE write just before
       a superframe start with a request pending), the ``commit`` proof
       (``a_tables_ready``), and the TABLES_READY checker in every test.
     - Pass at LANES = 16 and 4. The proof passes.
   * - 5
     - A wrong pilot next to one that fails the floor is not left out,
       because the exclusion needs both neighbours, so it sets the reference
       of the segment after it up to the pilot below the floor.
     - major
     - A pilot whose predecessor is not available is judged by the two
       pilots after it (Usable pilots of slip correction). A wrong pilot
       just before one that fails the floor is still not left out, and a
       segment without a usable pilot takes an outer one.
     - ``slip_outlived_8db``, ``slip_outlived_8db_long_sf`` and the six
       ``slip_outlived`` mode runs count every such turn with the others,
       and so do the ``slip_count`` runs of ``make perf`` in every
       averaging mode.
     - The ``slip_outlived`` runs with polarization averaging on pass at
       LANES = 16 and 4, and over 10^6 symbols at LANES = 16 no mode keeps
       a segment turned past a pilot. ``slip_outlived_block32_pol_single``,
       with it off, fails at both sizes (known issue).
   * - 6
     - A word accepted at t and rst_n at t + 1 had two outcomes for FREQ.
     - minor
     - rst_n wins, stated in Requests that meet.
     - ``spec_freq_edge``.
     - Pass at LANES = 16 and 4.
   * - 7
     - The first pilot of a restart segment that disagrees with the offset
       0 of the restart counts a slip, although nothing slipped.
     - minor
     - None. Its segment takes the reference of that pilot alone, so no
       symbol leaves turned.
     - ``slip16_start_quarter`` and the other ``slip16_start_*`` runs.
     - Pass at LANES = 16.
   * - 8
     - A carrier step of about 3pi/8 between two pilots leaves the symbols
       on one side of it near pi/4 from the mean of the pilots, and a split
       at the largest step can miss the carrier step.
     - minor
     - Pilots within 3pi/8 of each other take the mean, which keeps both
       sides of a step up to that size right, and pilots farther apart split
       the segment at its largest step.
     - ``slip_turn_end`` and ``slip_right_payload``.
     - Pass at LANES = 16 and 4.
   * - 9
     - A wrong pilot that is kept, because noise brings a neighbour within
       pi/4 of it, can change the offset, and the next right pilot changes
       it back, which counts two slips.
     - minor
     - None, stated under Events of slip correction. A wrong pilot that is
       left out counts none.
     - ``false_slips_*`` (slip flags in the notes), and the ``slip_lone_*``
       runs, where the word of a lone turned pilot may carry no slip flag
       when it holds no other pilot.
     - Pass at LANES = 16 and 4.
