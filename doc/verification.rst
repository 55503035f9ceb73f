Verification
============

The block is tested at the top level against a bit-true C reference model,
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

The reset edges and the output paths of the register port are checked as the
interface chapter gives them. The word due at the output at the first edge at
which ``rst_n`` is sampled low must appear and match the model, and no word
may appear at the later edges of the reset. At every edge ``pready`` must equal
``presetn`` at the edge before, so an access phase that ends at the first edge
at which ``presetn`` is sampled low completes there. ``pslverr`` must be low
except at an edge that completes a transfer. ``prdata`` must be 0 unless a read
is selected, and must show the addressed register from the setup phase on.
The APB driver abandons a transfer caught by ``presetn`` unless a test asks it
to hold the transfer through the reset.

Running
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Content
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the top at LANES = 256, 16 and 4.
       Every waiver is in ``rtl/lint.vlt`` with its reason. The Verilator
       run at LANES = 256 took 8 min 21 s at 6.0 GB peak on a shared machine.
   * - ``make test``
     - The regression with fixed seeds on the LANES = 16 model, and on the
       LANES = 256 model with ``DV_LANES=256``. Each line of
       ``dv/known_failures.txt`` names a run that fails today and the
       failure line it prints, as a regular expression for the whole line.
       Such a run is reported as known and does not fail the regression,
       but a listed run that prints any other failure line fails it. An
       entry ``label@N`` holds for the run at LANES = N only, and a bare
       label for the run at every lane count. A listed run that passes is
       reported on a ``known failure passes`` line and does not fail the
       regression. A time-out, a crash or a log without a verdict fails a
       test even when it is listed.
   * - ``make coverage``
     - Functional and code coverage of the last ``make test`` (below).
   * - ``make sim TEST=name SEED=n``
     - One test on the LANES = 16 model (``SIM_LANES`` selects another).
   * - ``make rsnr``
     - RSNR at BER 1e-2 for DP-16QAM, 100 kHz, S = 32, 0 ps/nm, 10^6
       symbols per SNR point.
   * - ``make test-unit``
     - The unit testbenches of trg_bps and trg_slip at LANES = 64, 16 and 4.
   * - ``make perf``
     - The performance figures on the RTL over 10^6 payload symbols per
       point: RSNR cost, quantization loss, AWGN penalty per format and mode,
       slips per averaging mode, throughput and latency. ``PERF_LANES``
       selects the model.
   * - ``make qloss``
     - The same losses from the C models alone, bit-true against double
       precision, for each candidate set of BPS widths.
   * - ``make pilot-noise``
     - The AWGN penalty of pilot-only mode from the C models alone, bit-true
       and double precision on one channel, with the derotation phase error
       and the estimator noise of the algorithm chapter.
   * - ``make blind-grid``
     - The AWGN penalty of blind 64QAM from the C models alone at LANES = 16
       and 256, against the offset of the residual carrier from the nearest
       test angle and over eight seeds.
   * - ``make formal``
     - The SymbiYosys proofs at LANES = 4 (see the formal chapter).
   * - ``make mutants``
     - The mutant table ``dv/mutants.tsv`` against its tests.
   * - ``make gate``
     - The synthesized netlist of the top at LANES = 4 against the model and
       from X out of reset (below). Not part of CI.

The main list is written for LANES = 256, where every word holds a whole
number of pilot spacings. ``make test`` runs it on the LANES = 16 model,
because the LANES = 256 model takes over an hour to build (below). The
testbench and the model take the lane count as a parameter, and the tests
place pilots, steps and gaps by symbol position, so they hold at either size.
Labels whose word counts are sized for LANES = 256 (``DV_SIZED_256_*`` in
``dv/tests_*.mk``) run only on that model. Each has a twin with sixteen times
the words in the LANES = 16 list, except the ``loop_step``, ``loop_ramp`` and
``loop_restart`` tests, whose twins would take several minutes each.
``slip_turn_end``, ``slip_right_payload`` and the ``slip_outlived`` runs
other than the ``slip_outlived256`` runs join the main list at LANES = 16
and 4 only.
The first two place an idle clock after a symbol that ends a word at those
sizes alone, and the others have the same symbol count at both. The ten
``slip_outlived256`` runs (four seeds of sliding 16 joint and the six other
blind averaging modes, 400 words with superframes of 16 words) are sized for
LANES = 256 and have no twin, because the ``slip_outlived`` runs at LANES = 16
cover more symbols. ``DV_SELECT`` picks runs of ``make test`` by a regular
expression on their labels.

The lists of ``dv/dv.mk`` and ``dv/tests_*.mk`` give these runs (``DV_MAIN``
on the model of ``DV_LANES``, ``DV_TESTS_16`` on the LANES = 16 model):

.. list-table:: Runs of ``make test``
   :header-rows: 1

   * - Command
     - Main list
     - LANES = 16 lists
     - Runs
   * - ``make test``
     - 138
     - 61
     - 199
   * - ``make test DV_LANES=4 DV_TESTS_16=``
     - 138
     - none
     - 138
   * - ``make test DV_LANES=64 DV_TESTS_16=``
     - 138 (127 and 11 twins)
     - none
     - 138
   * - ``make test DV_LANES=256``
     - 157
     - 61
     - 218

Full-size model
~~~~~~~~~~~~~~~

``make build-256`` builds the LANES = 256 model, and
``make test DV_LANES=256`` runs the main list on it. The build of this RTL
and testbench (commit 4dc970a) took these resources, measured with
``/usr/bin/time`` with eight jobs on an 8-core machine that ran ``.ci/run``
beside it:

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - Verilation, 8 threads (1,340 C++ files)
     - 13 min 27 s
     - 11.7 GB
   * - Whole build
     - 32 min 14 s
     - 12.0 GB

A test on this model takes about 0.3 GB. Half of the generated code is that
of ``trg_bps_lane``, which Verilator writes once for every instance.

The model of this revision has run only the slip runs below. The list
figures after them come from the model of an earlier RTL, which differs from
this one in slip correction, the fine index of pilot lanes, the commit, the
register file reset and the latency, and in two further places. In that model the
argument of the slicer error in ``trg_bps_lane`` is declared with a signed
typedef (see Gate-level simulation), where this RTL has a plain signed
vector. The two forms differ in how the synthesis front end reads a
part-select and not in what the simulator reads, and ``make test`` at
LANES = 16 and 4 and ``make test-unit`` gave the same results on both forms.
The look-ahead visibility of trg_interp is a chain in the model and a
parallel-prefix AND in this RTL. At LANES = 256 the look-ahead is one word,
and the prefix AND over one word is the same expression as the chain. The
tests ``bps_commit_stream``, ``slip_blind_idle``, ``slip_pb_idle``,
``rotation_sweep_pb``, ``rotation_sweep_blind``, ``reset_edges``,
``apb_presetn``, the ``spec_*`` tests and the ``slip_lone_step`` runs are not
in its testbench, whose throughput tests do not wait one superframe and the
latency after each commit, so these have run at LANES = 16 and 4 (and all but
the ``spec_*`` and ``slip_lone_step`` runs at LANES = 64) only. The ten
``slip_outlived256`` runs, which are sized for LANES = 256, and the
``slip_first_pilot`` and ``slip_last_pilot`` runs are not in it either.

On the model of this revision, ``make test DV_LANES=256 DV_TESTS_16=
DV_SELECT='^slip_(outlived256|first_pilot|last_pilot)'`` ran 24 runs in
5 min with eight jobs. The ten ``slip_outlived256`` runs keep no segment
turned past a pilot (at most one turned segment a run), the nine
``slip_first_pilot`` runs pass, ``slip_first_pilot_s128_o20`` included, and
the five ``slip_last_pilot`` runs fail as listed. No run differs from the
model. The rest of the list has not run on this model.

With that testbench ``make test DV_LANES=256`` ran 90 runs of the main list
on this model (the 157 of the current list less the 67 above) and the 61
LANES = 16 runs on the LANES = 16 model of the same revision. All passed
except the known issues of that revision: the AWGN penalties of pilot-only
mode in ``ber_awgn``, ``awgn_qpsk_pilot``, ``awgn_16qam_pilot`` and
``awgn_64qam_pilot`` (0.49 to 0.65 dB) at LANES = 256, and
``awgn16_qpsk_pilot`` and ``slip16_noise_block_130`` at LANES = 16. It took
30 min 18 s with four jobs. Every ``loop_step`` run holds FREQ within
0.074 MHz of each step over its last 256 words, and the latency is 30 clocks
on every word in every mode.

Smallest model
~~~~~~~~~~~~~~

``make test DV_LANES=4`` runs the main list on the LANES = 4 model, the
smallest lane count of the design, and the LANES = 16 lists as usual.
``DV_TESTS_16=`` on the same line leaves the LANES = 16 lists out, and CI
runs it that way after ``make coverage``. The latency at LANES = 4 is
172 clocks, because the look-ahead of interpolation and of slip correction
spans 64 words each and that of BPS 15 words.

Below LANES = 16 the testbench keeps the symbol counts of LANES = 16. WORDS
and every superframe length are multiplied by 16 / LANES (``words_at_16`` in
the test class), and so are the settling time of ``false_slips`` and the
distance between its turned pilots. Counted in words, these runs would not
test at LANES = 4 what they test at 16:

* A superframe of 16 words holds 64 symbols, less than one spacing of 128.
  Its start would be a restart word, because the position before it is not
  a multiple of S, and a restart word discards the open lock window. A
  window of 2^6 pilot positions would never fill, so the block would never
  lock (``slip_gap``, ``lock_loss`` at S = 128), and offsets of 64 and above
  would hold no pilot (``pilot_values``, ``bps_mode`` at offset 127). The
  algorithm chapter specifies this, and the bit-true model behaves the same.
* Random superframes of 4 words hold 16 symbols, which would leave
  ``slip_random`` without pilots at offsets of 16 and above.
* Runs of 200 words give too few bit errors for a BER figure (``awgn``).
* Turned pilots placed 7 to 11 words apart are neighbours at LANES = 4, so
  ``false_slips`` would no longer turn lone pilots.

At LANES = 256 every superframe is a whole number of spacings, so no restart
word comes from a position. In a reduced build whose superframes are not a
whole number of spacings, every superframe start is a restart word, and a
lock window closes only when one superframe holds its 2^k pilot positions.

``throughput`` follows every commit with one superframe, the latency and an
eighth of WORDS, so the words of the new mode leave before the latency of
the step is checked at every lane count, and the words leaving in the drain
are checked as well.

.. list-table:: ``make test DV_LANES=4 DV_TESTS_16=`` in ``.ci/run``
   :header-rows: 1

   * - Step
     - Result
   * - 138 runs on the LANES = 4 model
     - 9 are listed in ``dv/known_failures.txt`` at this size:
       ``ber_awgn`` and ``awgn_64qam_pilot`` (pilot-only AWGN penalty),
       ``slip_first_pilot_s128_o20``, ``slip_outlived_block32_pol_single``
       and the five ``slip_last_pilot`` runs.
   * - Build of the LANES = 4 model and the runs, 8 cores shared with a
       LANES = 256 model build
     - 112 s

Turned segments past the next pilot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``slip_outlived`` compares the output with the sent symbols one pilot
segment at a time, at 8 dB SNR and 1 MHz linewidth in blind mode with 16
test phases, S = 32, polarization averaging on and no gaps. A segment is
turned when a quarter turn of the sent constellation matches its payload with
fewer bit errors than the unturned one, and it outlives a pilot when the
segment before it carries the same turn. The counts cover both polarizations
and leave out the first 32 words, which leaves 7,468 segments in a run of
7,500 words at LANES = 16. The scoreboard compared every output word with the
bit-true model in each run, so the counts are those of the specified
algorithm.

.. list-table:: ``make sim TEST=slip_outlived SEED=250 SIM_LANES=16 SIM_ARGS='+WORDS=7500 <mode>'``
   :header-rows: 1

   * - Averaging (plusargs)
     - Slip flags (X, Y)
     - Turned segments
     - Outlived a pilot
   * - sliding 16, joint (none, ``slip_outlived_8db``)
     - 638, 638
     - 0
     - 0
   * - sliding 16, per polarization (``+JOINT=0``)
     - 938, 945
     - 0
     - 0
   * - block 16, joint (``+SLIDING=0``)
     - 250, 250
     - 0
     - 0
   * - block 16, per polarization (``+SLIDING=0 +JOINT=0``)
     - 460, 483
     - 0
     - 0

At LANES = 4 ``slip_outlived_8db`` and ``slip_outlived_8db_long_sf`` (30,000
words, superframes of 1,024 words) turn no segment. The slip flags mark the
pilots at which the offset changes, so they count the quarter-turn steps of
the search that the pilots correct.

Over 10^6 symbols at LANES = 16 the ``slip_count`` runs of ``make perf``
(``make perf PERF_LANES=16 PERF_SELECT=slips``) keep no turned segment past
a pilot in any mode. The blind modes turn 0 or 1 segment each (block 16,
block 32 and sliding 16 and 64 per polarization turn one), and the pilot and
BPS modes 0 to 5, which are single segments between right pilots.

Model at LANES = 64
~~~~~~~~~~~~~~~~~~~

LANES = 64 is the smallest lane count at which trg_bps splits a word into
leading and later groups and at which a word holds two pilot slots (at
S = 32). ``make test DV_LANES=64 DV_TESTS_16=`` runs the main list on the
LANES = 64 model together with ``DV_TESTS_64``, the twins of the labels sized
for LANES = 256 with four times their words. It is not part of CI.

The ``loop_step``, ``loop_ramp`` and ``loop_restart`` tests have no twin at
LANES = 64. With the word counts of LANES = 256 (``make test DV_LANES=64
DV_TESTS_16= DV_SIZED_256= DV_SELECT='loop_(step|ramp|restart)'``), nine of
the eleven miss the 0.2 MHz tolerance of 22.4 units. At S = 128 only every
second word carries a slope error, and the loop takes 12,600 to 15,300 words
to acquire a step, more than the 10,000 words that each step is given, so
the five runs that reach S = 128 read 93.6 units low at 100 MHz. At
+/-200 MHz the offset equals FMAX, so the clamp pulls the mean of the noisy
increment inside the offset, by 27 to 35 units at S = 32. The two S = 64
``loop_step`` runs pass at 17.4 to 19.7 units. Every FREQ read of these runs
matches the model, so the tolerance, not the block, is sized for
LANES = 256.

The figures below were measured on commit f79c303 of this RTL, whose list
lacked the five ``slip_last_pilot`` runs of the present list, on two jobs of
the shared 8-core machine at a load of 8 to 17.

.. list-table:: ``make test DV_LANES=64 DV_TESTS_16=``
   :header-rows: 1

   * - Step
     - Result
   * - 133 runs on the LANES = 64 model (122 of the main list and 11 twins)
     - 129 pass. ``ber_awgn``, ``awgn_64qam_pilot`` and
       ``awgn64_qpsk_pilot`` fail as known issues (pilot-only AWGN penalty
       of 0.51, 0.69 and 0.56 dB), and ``slip_lone_down_block_joint_o21``
       fails with one turned symbol (known issue). No run differs from the
       model. The latency is 38 clocks on every word in every mode.
   * - Build of the LANES = 64 model, two jobs
     - 20 min 48 s, 2,118 CPU seconds, 2.99 GB peak. Verilation takes
       2 min 47 s at the peak and writes 503 C++ files (393 MB).
   * - The 133 runs, two jobs
     - 13 min 28 s, 1,324 CPU seconds, 0.19 GB a run. The longest are
       ``seq_wrap`` (299 s) and the two ``freq64`` twins (230 s and
       212 s).
   * - The eleven ``loop`` runs sized for LANES = 256, two jobs
     - 9 min 12 s, 0.18 GB a run.

Mutants
-------

``dv/mutants.tsv`` holds deliberate one-line test faults. Rows M01 to M30
were drawn once with ``shuf`` across the units, half of them in control
logic, each fault taken from the fixed operator list of
``scripts/mutants.py``. Rows M31 to M44 were chosen by hand in trg_slip and
trg_bps as the slips an RTL engineer makes there (window edges, ties, pilot
exclusion, joint and per-polarization sums, carries across words, the
reference of a segment, the split at its largest step and the floor). M47
sits on the prefix AND of the trg_interp look-ahead visibility and was
placed by hand in place of M09, whose line is gone. Its fault is the one
that the operator list gives for its line. M48 to M50 were chosen by hand in
trg_slip on the judges of a pilot, the angle rule and its test of the two
polarizations. A row leaves the table only when
its line is gone, which is why M05, M07, M09, M10, M33, M42, M45 and M46 are
missing. Each row gives the
old and new text of one line and the test that must catch it, written
``test:seed`` with an optional lane count (16 unless given) and plusargs
(``+WORDS=512`` unless given). A mutant is a test bug applied to a copy of
the committed tree, never a switch in the product. The rows of the units
listed in ``dv/mutants_units.txt`` run in CI.

A row is found by its old text rather than by its line number, so edits
elsewhere in the file do not lose it. Where the text occurs more than once,
the occurrence nearest to the recorded line is taken, and the run prints the
line it used.

``make mutants`` builds and runs its models as targets of one make under one
job server (``MUTANT_JOBS`` wide) in three steps:

1. Rows of one lane count whose fault can be selected at run time share one
   model. Its copy holds each such fault behind a compare of the package
   variable ``trg_mutant_pkg::active`` with the row number, set by the
   plusarg ``+MUTANT=n``. A statement, an ``if`` condition, a continuous
   assignment and a field of an assignment pattern can be selected. Where
   the faulty line is one line of a longer statement (M24), the whole
   statement is selected and written on its first line. A line that the
   copy does not lint with, a parameter override (M20) and the only row of
   its lane count (M17) are built as models of their own.
2. Every test named by a row runs on an unmutated copy and on each shared
   copy with ``+MUTANT=0``. A test that fails on the unmutated copy kills
   nothing, and its rows are reported as survivors. A row whose shared copy
   fails its test while the unmutated copy passes it runs again afterwards
   on a model of its own.
3. Each row runs its test, on the shared model with its own number or on
   its own model. Rows with the status ``equivalent`` are proved instead by
   the SymbiYosys configuration that the row names, against the unmutated
   tree. A configuration whose tasks ``sby --dumptasks`` cannot list leaves
   its row unproved.

A mutant counts as killed only when its test reports a failure, which
includes the cycle watchdog of the testbench and every assertion. A build
error, a crash or a wall-clock time-out is no kill. At most two rows may be
waived, and the run fails when more are.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Settled without a kill
   * - M11
     - Waived as equivalent. The signal has no load and only marks fields
       as read for lint.
   * - M15
     - Proved equivalent by ``dv/equiv/trg_fo_loop.sby``, a k-induction of
       depth 4 in SymbiYosys, once for each lane count from 4 to 256,
       because K_LOCK and PENDING depend on it. The miter
       ``dv/equiv/trg_fo_loop_miter.sv`` drives two copies of the harness
       ``dv/equiv/trg_fo_loop_env.sv`` from the same inputs, one with
       trg_fo_loop from the unmutated tree and one from the mutated tree,
       and asserts that their outputs agree on every clock from reset. The
       harness numbers the slope words in order and lets a reinitialization
       name any word from the next one that the loop has not taken back to
       K_LOCK words before it, from reset on, so a request may also name a
       word before the reset. That covers every request of the lock
       machine, which sits after the loop and less than K_LOCK words behind
       it.

       To close the induction the miter also asserts that the two copies
       hold the same word count, pending ring, valid bits and integrator,
       that the unmutated loop expects the word after the last one it took,
       and that the mutated loop expects that last word itself, or word 0
       before it has taken one. These invariants are proven together with
       the outputs and nothing is assumed. The fault therefore adds one word
       to the distance from the expected word to the requested one, which
       stays between 0 and K_LOCK + 1 across the wrap of the word numbers.
       Neither the late test nor the store window changes as long as
       K_LOCK + 1 is less than PENDING. PENDING exceeds K_LOCK by at least
       2 at every lane count (62 and 64 at LANES = 32). The proof fails
       when the harness allows a lag of K_LOCK + 1.
       ``make mutants MUTANT_ROWS=M15`` took 33 s on 8 shared cores, and
       the seven proofs take about 30 s of one core.

The proofs run first, one SymbiYosys task at a time outside the job
server, while the models build. A model of its own is built after the
unmutated model of its lane count and takes from the compiler cache every
object that the fault leaves unchanged. Verilator includes every class header
in every generated file, so a fault that changes a class header, such as the
delay depth of M20, recompiles the whole model. The unmutated LANES = 16
model is built from the same sources and flags as the regression
model of ``make test``, so after that target it comes from the cache.

A model that does not build fails each of its rows as a build error. Its
build log is kept in ``build/mutants/logs`` when the work copies are removed
at the end of the step, and its last lines are printed under the verdict.
The test log of a row that crashes or times out is kept there as well.

In ``.ci/run`` the step runs as ``make mutants DV_BUILD_JOBS=2
MUTANT_JOBS=<cores>`` after the regression, from a clean clone with an
empty compiler cache. On this RTL it killed the 40 rows with a test, proved
M15 equivalent and waived M11.

.. list-table:: Cost of ``make mutants`` in ``.ci/run``
   :header-rows: 1
   :widths: 60 40

   * - Machine
     - Wall time
   * - 8 cores shared with a LANES = 256 model build (``MUTANT_JOBS=8``)
     - 495 s
   * - 2 cores pinned with ``taskset`` on an 8-core machine loaded with a
       layout run (``MUTANT_JOBS=2``), earlier RTL with 43 rows
     - 1,359 s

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
     - Start from random register state, reserved encodings included. The
       estimation mode stays pilot only unless ``+ANY_EST`` draws it from
       the seed as well, so that the random BPS, LOCK and SLIP values act on
       the output.
   * - ``reserved_codes``
     - The reserved estimation-mode and spacing codes committed under
       traffic in every estimation mode and format, with the reserved window
       code, and beside the encodings they act as.
   * - ``full_scale``
     - The signal at 2.5 times its normal level, clipped to 8 bits at the
       input, in each estimation mode, and in blind mode with the loop held
       at an increment beyond FMAX and at a fixed one, so that the coarse
       and 8-bit values saturate.
   * - ``lfsr_jump``
     - Non-default taps, random seeds and commits to every spacing.
   * - ``pilot_values``
     - Pilot marks, pilot symbols and the power registers.
   * - ``rotation_table``
     - Phases swept through the final derotation.
   * - ``rotation_sweep``
     - Y turned against X by a skew that sweeps a quarter turn in steps of
       pi/256, first with 8 and then with 16 test phases, per-polarization
       BPS and pilot averaging on, 16QAM at 20 dB. The pilot stage leaves X
       and Y at minus and plus half the skew in pilot and BPS mode
       (``rotation_sweep_pb``), and blind mode leaves Y at the common phase
       plus the skew (``rotation_sweep_blind``), so each sweep reaches every
       test angle of its span. The final derotation must use every test
       angle of each setting, and in pilot and BPS mode no other entry,
       and the BER must stay below 2e-2.
   * - ``ber_awgn``, ``awgn``
     - BER against AWGN theory with phase noise off, for each format in
       pilot-only, pilot and BPS, and blind mode. The SNR penalty must stay
       within 0.3 dB plus three standard deviations of the run's own error
       count (``+STRICT`` drops the margin, as ``make perf`` does).
   * - ``rsnr``
     - RSNR cost in pilot-only mode (outside the regression).
   * - ``lock_loss``
     - All-zero input with loss of lock and reacquisition, at LANES = 256 and
       at LANES = 16 with S = 128, and no lock before the first superframe
       start.
   * - ``counters_idle``
     - All-zero and noise-only input leave the counters unchanged while out
       of lock.
   * - ``slip_idle``
     - Lock on 16QAM at 24 dB and S = 32 with the default LOCK register, then
       all-zero input, then AWGN alone at the signal's power, then the signal
       again, in blind mode (``slip_blind_idle``) and in pilot and BPS mode
       (``slip_pb_idle``). The lock flag must fall between LOSS_RUN - 1 and
       LOSS_RUN + 1 windows plus K_FLAG words after the first zero word. It
       must rise again no earlier than LOCK_RUN - 1 windows plus K_FLAG words
       after the signal returns, and no later than LOCK_RUN + LOSS_RUN + 2
       windows plus K_FLAG and LATENCY words, which leaves room for one loop
       reinitialization. While it is low, the slip, corrected-symbol
       and lock-loss counters must not move and CLEAR must zero them. In
       blind mode the unlocked stretch must carry slip flags, and a
       quarter-turn step before the idle input and after the return must be
       counted, which pilot and BPS mode must not do.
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
       windows, and commits of BPS fields under traffic. ``bps_commit``
       holds each superframe start back for 24 clocks after its writes, so
       every one of its commits follows a gap.
   * - ``bps_walk``
     - All 144 combinations of format, phases, span, averaging, window and
       joint or per-polarization averaging, committed in a seeded order under
       traffic, each held for one or two superframes, with random spacing,
       offset and pilot averaging, and with random gaps (``+GAPS``).
   * - ``bps_commit_stream``
     - Every value of the BPS register, the reserved window codes included,
       committed in pilot and BPS or blind mode under traffic without a gap,
       with pilot-only steps between them so that the estimation mode changes
       in every direction. Superframes are 32 words long (512 symbols below
       LANES = 16). Commits follow in consecutive superframes or one
       superframe apart, one cuts a sliding window of 64 symbols and one
       repeats the active set. The seeded order is drawn again until no
       other step acts as the set before it (window code 3 after 2 with the
       other fields and the mode alike), because the late copy of such a
       step can differ only by the restart. COMMIT is written early in the
       superframe, on the clock before a superframe start, or on the
       superframe start itself.
       The test derives the commit word of every request from the commit rule
       of the interface chapter and requires the model to commit there. A
       copy of the model that misses the commit runs beside the block for one
       superframe and must differ from it in at least one word, so a commit
       taken a superframe late would be seen.
   * - ``slip_noise``, ``slip_step``, ``slip_start``, ``slip_gap``
     - Real slips from phase noise, a directed step corrected back to its
       location, a constellation turned from the start, and a step before a
       gap that hides the pilot after the next one. The pilots around each
       step differ by more than 3pi/8, so the reference changes at the
       largest step. Each step must set the slip flag of the word of the
       pilot after it and count one slip per polarization, with the symbols
       from the step to that pilot corrected, within the averaging window,
       or 1 to S symbols for a pure quarter turn. The first pilot after a
       turned start sets the only slip flags of the run.
   * - ``false_slips``
     - Lone pilots turned by a quarter turn in the channel at QPSK 7 dB and
       16QAM 8 dB. Outside blind mode no slip flag may appear. In blind mode
       a lone turned pilot is left out unless the noise of the pilot and of a
       neighbour brings the two within pi/4 of each other. The count of
       turned segments may exceed the count expected from pilots received in
       error next to a lone one by at most three standard deviations and
       one, and the log gives the turned segments next to the lone pilots
       apart. ``false_slips_block_two_pilots`` (16 dB, two pilots in one
       block, ``+STRICT``) may turn none.
   * - ``loop_step``, ``loop_ramp``
     - Frequency steps through 0, +/-100 and +/-200 MHz at every spacing in
       each estimation mode, phase noise off at 20 dB. FREQ averaged over the
       last 256 words must lie within 0.2 MHz of the offset. Ramps must lag
       by no more than r 2^GAIN_I max(1, S / LANES) + 0.2 MHz, the
       steady-state lag of the integrator for a ramp of r per word.
   * - ``loop_restart``, ``loop_reinit``, ``freq_restart``
     - Restarts after a commit and a datapath reset, and a reinitialization
       by the lock state machine while the loop holds a state other than its
       initial value.
   * - ``freq_noise``
     - Reacquisition at +200 MHz and S = 128 after a long noise-only stretch.
   * - ``power_reset``
     - The power registers right after a datapath reset.
   * - ``reset_edges``
     - Twelve datapath resets of one to three clocks under traffic with 20 %
       random gaps, alternately at an edge where a word is due at the output
       and at one where none is, each followed by an APB access set up in the
       first cycle after the reset. Both kinds must be seen six times.
   * - ``apb_presetn``
     - Transfers against ``presetn`` of one to three clocks under traffic.
       An access phase that ends at the first low edge completes there, so a
       write of SEED_X acts and the register file reset at the next edge
       restores the default, a read of ID returns the identifier, a write of
       ID sets ``pslverr`` and a COMMIT leaves no request. Further transfers
       have their setup edge at the first low edge or one or two edges after
       it. Those whose access
       phase meets the reset wait and complete at the second high edge, and
       the others complete without wait states. Their writes of SEED_X land,
       a read outside the map returns 0 with ``pslverr``, and a COMMIT held
       through the reset is set and then taken. The test derives the
       completion edge from the reset edges and measures it at the driver.
   * - ``seq_wrap``
     - 65,536 words and four superframes after the datapath reset in blind
       mode with a 20 MHz offset and 3 % gaps, so the 16-bit sequence number
       wraps under traffic. The 128 words around the wrap must be locked.
       It runs at LANES = 64, 16 and 4 only, because that many words take too
       long on the LANES = 256 model. ``freq16_restart`` also passes the wrap
       twice, in pilot-only mode at LANES = 16.
   * - ``spec_reset_defaults``
     - A datapath reset under traffic with every mode register away from
       its default and no commit after it. The next superframe runs on the
       default active set and jump tables, FREQ reads 0 after the reset and
       the shadow set is kept. A commit on the first word after a second
       reset holds the increment at 0 for K_FO words before LOOP_INIT takes
       over.
   * - ``spec_random_init``
     - ``spec_reset_defaults`` started from random register values
       (``+verilator+rand+reset+2``).
   * - ``spec_presetn_keep``
     - ``presetn`` while locked, with an active set away from the defaults
       and the loop held at 5 MHz. STATUS.LOCK, STATUS.FRAMED, FREQ and the
       active set are kept, the snapshot and live counters restart from 0,
       the shadow set reads its defaults, and TABLES_READY is 0 in the first
       cycle after the reset and then read back to back.
   * - ``spec_tables_edge``
     - Superframe starts with a request pending at e + 3 and e + 4 after
       ``rst_n`` or the register file reset at edge e, over other and over
       the default taps, at e and e + 3 after a new LFSR_TAPS value, and at e
       and e + 1 after a MODE write and an LFSR_TAPS write without strobes or
       of the value it holds. STATUS is held from e + 2 across the edge where
       TABLES_READY rises after a reset. A copy of the model runs each round
       first and gives the commit and every read, and the channel frames the
       word with the set that the model gives it. At least one round must
       leave the request pending and one must commit.
   * - ``spec_commit_meet``
     - Reads of CTRL, STATUS and MODE at a commit edge. COMMIT written at a
       commit edge (taken by that commit) and at the edge after it
       (committed again a superframe later), a MODE write at the edge after
       a commit, ``rst_n`` at the edge after a commit (the request stays and
       the superframe is counted), COMMIT written under ``rst_n``, and
       ``presetn`` at a commit edge (the word commits and the register file
       then holds its defaults and no request).
   * - ``spec_apb_strobes``
     - SNAPSHOT and CLEAR without ``pstrb[0]``, writes of 0 to CTRL with a
       request pending, MODE and LFSR_TAPS writes without strobes that must
       leave the tables ready, and writes to read-only and unmapped offsets
       with strobes 0, 5, 10 and 15.
   * - ``spec_apb_sequences``
     - The bus sequences outside APB4 that the interface chapter defines,
       driven at the pins: an access without a setup phase, ``psel`` low in
       the access phase, held reads and held writes of MODE, CLEAR and
       COMMIT, and address and strobes changed between setup and access.
       The bus order assertions of the trg_csr checker, which expect a
       compliant master, are held off (``bus_order_checks``) while it runs.
   * - ``spec_lock_reserved``
     - WIN_LOG2 1, LOSS_RUN 0 and LOCK_RUN 0 through a loss on all-zero
       input and a return, then ERR_SHIFT 7 (no lock) and 3 (lock) at 17 dB.
   * - ``spec_format_reserved``
     - FORMAT 3 beside FORMAT 2 in pilot and BPS mode and in blind mode.
   * - ``spec_freq_limit``
     - Offsets of +/-250 and +/-200 MHz with the loop started at the clamp.
       FREQ never passes +/-FMAX. Over the second half of each offset its
       mean lies within 0.2 MHz of the clamp at +/-250 MHz, and within one
       spread of the proportional term at +/-200 MHz. The spread follows from the estimator noise of the algorithm
       chapter (73 units, about 0.65 MHz, for 16QAM at 22 dB, S = 32 and
       GAIN_P = 5 at LANES = 16 and 4). At +/-200 MHz, 0.6 units beyond
       FMAX, noise lifts the mean 9 to 34 units inside the clamp at
       LANES = 16 and 6 to 12 at LANES = 4 over the seeds 1 to 19 and 408.
       The mean rises with LANES below S, because the proportional term acts
       only on the words with a slope error, one in S / LANES.
   * - ``spec_event_meet``
     - Requests of the register file at the edge at which a closed lock
       window turns STATUS.LOCK, with lock windows of at least 16 words and
       LOSS_RUN and LOCK_RUN of 1. All-zero superframes take the lock away
       and the signal brings it back. The edge is found ahead by a copy of
       the model that runs the planned words first. SNAPSHOT, CLEAR and both
       in one write meet a lock loss, a read of STATUS meets a return, and
       ``presetn`` meets a loss and a return, each checked on the LOSSES
       counter, STATUS and the power registers as the interface chapter
       gives them. CLEAR written between two reads of each power register
       and before a read of the LOSSES snapshot must leave all three.
   * - ``spec_reset_sof``
     - ``presetn`` at the edge that accepts the first superframe start after
       ``rst_n``, which sets STATUS.FRAMED and loses the superframe count,
       with a read of STATUS at that edge. Then both resets at a superframe
       start with a commit request pending, after which no request is
       pending, MODE holds its default and no superframe is counted.
   * - ``spec_rst_n_port``
     - The register port through ``rst_n`` held for two superframe lengths
       and about 25 transfers, with traffic running into it. STATUS reads 0
       in LOCK, FRAMED and TABLES_READY and FREQ reads 0. The counters and
       the power registers keep their values and count nothing, CLEAR
       zeroes the counters and leaves the snapshot and the power registers,
       and shadow writes and a commit request land and are committed after
       the reset.
   * - ``spec_tables_writes``
     - With a commit pending and TABLES_READY at 1, writes of MODE,
       BPS, the seeds, LOOP, LOOP_INIT, LOCK, SLIP and CTRL, a write of
       LFSR_TAPS with the value it holds, writes to read-only offsets and to
       offsets that differ from MODE or LFSR_TAPS above bit 6, reads of MODE
       and LFSR_TAPS, and MODE and LFSR_TAPS writes with ``psel`` low in
       the access phase, each followed by a read of STATUS whose
       TABLES_READY must match the model. The next superframe start commits.
       Held LFSR_TAPS writes of one new value and of data that alternates at
       every edge follow, with STATUS read back to back after them against
       the model. The bus order assertions are held off for the sequences
       outside APB4.
   * - ``spec_commit_early``
     - MODE written at edge E, COMMIT at E + 2 and a superframe start at
       E + 10, which must commit, with STATUS and CTRL read around it. Then
       LFSR_TAPS writes without strobes and of the value it holds, and a new
       value at edge T with STATUS held from T + 2 and a superframe start at
       T + 3 or T + 4. A copy of the model gives the commit and the reads.
   * - ``spec_taps_commit``
     - Both resets long released and no traffic. MODE, BPS, the seeds, LOOP,
       LOOP_INIT, LOCK and SLIP are written, and 25 clocks later a new
       LFSR_TAPS value (the default with bit 21 or bit 22 flipped) completes
       at edge E, COMMIT at E + 2, and a superframe start is accepted at
       E + 2 (``spec_taps_commit_e2``) or E + 3 (``spec_taps_commit_e3``).
       Then, each with a request pending, new taps complete at E - 3, E - 2,
       E - 1 and E before a superframe start at E. Every one of these words
       must commit: the model must take it, CTRL.COMMIT and
       STATUS.COMMIT_PENDING must read 0 after it, and the channel frames it
       and the words after it with the new set, so pilots on the old taps
       would show in the scoreboard and in the bit errors.
   * - ``spec_presetn_write``
     - Writes of SEED_X and MODE whose access phase ends at the only edge at
       which ``presetn`` is sampled low. Each completes without
       ``pslverr`` and shows in the next cycle, ``pready`` is low at the
       edge after, and the register then reads its default. Then
       ``presetn`` at the edge after a commit, COMMIT at the edge of
       ``presetn`` that also accepts a superframe start, which commits, and
       COMMIT at the edge of ``presetn`` with the superframe start at the
       reset edge after it, which commits nothing.
   * - ``spec_freq_edge``
     - Pilot-only mode with the loop tracking 5 MHz at 18 dB, words accepted
       at every second edge and FREQ read at every edge by a held read. The
       increment of a word accepted at edge a must show from the read at
       a + 2 and not at a + 1, FREQ must change on at least one word in
       eight, and after ``rst_n`` at the edge after the last word FREQ must
       read 0.
   * - ``spec_loop_init``
     - Pilot-only mode at 30 dB with a 5 MHz offset, FREQ read at every
       edge. LOOP_INIT committed with ENABLE 0 (inside, beyond and at the
       other sign of FMAX, and with its write or the COMMIT completing at
       the superframe-start edge) must hold the old FREQ through word
       E + 23 of commit word E and read CLAMP(LOOP_INIT, FMAX) from
       E + 24. With ENABLE 1 the committed value must not pull FREQ from
       the tracked offset, and ENABLE 1 to 0 must load LOOP_INIT at E + 24.
   * - ``lock_reset``
     - Datapath resets while locked under traffic, with STATUS read from the
       first cycle after each reset, then the power registers and a counter
       snapshot.
   * - ``slip_random``
     - Random blind-mode configurations with phase-noise slips and directed
       quarter-turn steps, reading STATUS often.
   * - ``slip_counted``, ``slip_floor_words``, ``slip_floor_edge``
     - A slip counted while locked, and pilot magnitudes at, below and above
       the floor deciding a slip.
   * - ``pol_skew``
     - Y turned by pi/8 against X with phase noise off, BPS per polarization
       in blind mode (block 32, sliding 64) and in pilot and BPS mode
       (sliding 32). The BER of both polarizations must stay within 0.5 dB
       of AWGN theory plus three standard deviations, so a per-polarization
       setting that acts as joint fails without relying on the model (the
       same runs with ``+JOINT=1`` show a penalty of about 4.3 dB).
   * - ``slip_step_edge``
     - Blind QPSK without noise, the carrier stepping between -pi/8 and
       +pi/8 on block boundaries halfway between pilots, so the fine index
       rises and falls by exactly pi/4. The carrier steps in every second
       segment, so every pilot has a neighbour at its own angle and is never
       left out. No quarter turn and no slip may be reported, and no bit may
       be in error.
   * - ``slip_turn_end``
     - Blind 16QAM without noise and with the loop off, S = 64, on the
       payload of seed 9. A carrier profile steps by 5pi/16 in the segment
       before a pilot, which the search sees as -3pi/16, puts the search at
       the pilot pi/4 away from that of the symbol before it in one
       polarization, and leaves the clock after the pilot's word idle. The
       pilots around the step lie within 3pi/8 of each other, so the payload
       before and after the pilot must not be turned in either polarization.
   * - ``slip_right_payload``
     - The same at S = 128 on the payload of seed 47, with a carrier step of
       -pi/4 100 symbols before the pilot, the symbols around it pi/4 above
       the payload and the pilot pi/8 below it. The pilot lies about 3pi/8
       from the pilot before it, where the mean and the split at the largest
       step meet, and either keeps the payload on both sides of it right.
   * - ``slip_outlived``
     - Blind DP-16QAM at 8 dB and 1 MHz, 16 phases, joint sliding window of
       16, S = 32, 7,500 words (``slip_outlived_8db``). No payload segment
       between two pilots may keep the quarter turn of the segment before
       it, where the turn of a segment is the rotation with the fewest bit
       errors. ``slip_outlived_8db_long_sf`` takes superframes of 4,096
       symbols (``+SUPERFRAME=256``, counted like WORDS), so 30,000 words
       with superframes of 1,024 words at LANES = 4, and the
       ``slip_outlived256_8db`` runs take 400 words with superframes of 16
       words at LANES = 256 on four seeds. The ``slip_outlived_block32``,
       ``_block64``, ``_slide16`` and ``_slide64`` runs take six more blind
       modes (block 32 and 64, joint and per polarization, and sliding 16
       and 64 per polarization) over 5,000 words with superframes of 256
       words, so 2,500 pilot segments per polarization at LANES = 16 and 4,
       and the six ``slip_outlived256`` runs of the same modes take 400 words
       with superframes of 16 words at LANES = 256.
       ``slip_outlived_block32_pol_single`` takes block 32 per polarization
       with polarization averaging off.
   * - ``slip_lone_step``
     - Blind DP-16QAM at 26 dB without phase noise, 16 phases, window of 16,
       S = 32. Once locked, 48 pilots, each ten or more spacings from the
       last, are sent a quarter turn off on both polarizations, and the
       carrier steps by 0.45 rad (``+STEP``) at the 16th symbol after each,
       then returns in nine small steps, 12 symbols apart, from the fourth
       pilot after it. The ``slip_lone`` runs cover both signs of the step,
       sliding and block averaging, joint and per polarization, and offsets
       0 and 21. No payload symbol from the pilot before to the second pilot
       after may come out turned, where a symbol is turned when it equals a
       quarter turn of the sent symbol and differs from the sent one. The
       turned pilot is left out, so its word may carry no slip flag where it
       holds no other pilot. The search can still slip across the carrier
       step, and the pilot after it then counts a slip.
   * - ``slip_first_pilot``
     - Blind DP-16QAM at 26 dB without phase noise or frequency offset, 16
       phases, joint sliding window of 16, superframes of 32 words
       (``+SUPERFRAME``, counted like WORDS). Once locked, COMMIT is written
       24 times (``+EVENTS``) with the shadow set unchanged, so every second
       superframe start is a restart word, and the first pilot of each
       restart segment is sent a quarter turn off on both polarizations.
       The model must take each commit at its word. No payload symbol from
       the restart word up to the third pilot of the segment may come out
       turned. The ``slip_first_pilot`` runs take S = 32 at offsets 0, 5, 20
       and 31, S = 64 at offsets 20 and 63, S = 128 at offset 20,
       polarization averaging off (``_single``) and block averaging per
       polarization (``_block``). The stream runs on until pilot j + 2 of
       the last restart is sent.
   * - ``slip_first_pilot`` with ``+LAST=1``
     - As above, but the last pilot before each restart word is sent a quarter
       turn off instead. No payload symbol from pilot j - 2 of that pilot, or
       the restart before it if later, up to the restart word may come out
       turned. The ``slip_last_pilot`` runs take S = 32 at offsets 0 and 20,
       S = 64 and 128 at offset 20, and polarization averaging off at S = 32
       offset 20 (``_single``). They fail today, because pilot j - 1 is the
       only judge of that pilot, so it stays usable. Over 24 restarts at
       LANES = 16 and 4 every run turns all the payload after it (1,488
       symbols at S = 32 offset 0, 528 at offset 20, 2,064 at S = 64 and 5,136
       at S = 128) and none in the segment of pilot j - 1. The segment of the
       pilot itself follows it from its largest step on, because the pilot
       lies more than 3pi/8 from pilot j - 1, which turns 1,258 to 1,482 of
       its 1,488 payload symbols at S = 32, 2,596 and 2,672 of 3,024 at S = 64
       and 5,010 and 5,646 of 6,096 at S = 128.
   * - ``throughput``
     - Latency of every word measured apart from the scoreboard, through
       commits of estimation mode, format and spacing, and in the drain.
   * - ``rsnr_check``
     - Short runs of the RSNR cost and quantization-loss figures (2 x 10^5
       symbols per point), each checked against its target plus three
       standard deviations of its own error counts. A run whose three
       deviations exceed 0.1 dB fails as too short.
   * - ``rsnr_cost``
     - RSNR at BER 1e-2 of the block and, with ``+DOUBLE``, of the double
       model, over 10^6 payload symbols per point (``make perf`` only). The
       quantization loss must stay within 0.15 dB, and with ``+COST`` the
       RSNR cost within 0.3 dB.
   * - ``slip_count``
     - Slips and corrected symbols per averaging mode, against the model,
       with the rotation-matching detector at the output. The turned
       segments and those past a pilot are reported, not checked.

The assertion checkers of trg_csr, trg_pilot_est, trg_fo_track, trg_comp,
trg_ingress and trg_interp are bound in every test. The ingress and interp
checkers assert that the sequence number leaving each delay line is the one
that entered it the line's depth earlier, in order. The pilot estimate
checker compares the phase of every pilot with the model's phase extraction
of the same pilot products and requires phase 0 in slots without a pilot.

Unit testbenches
----------------

The unit testbenches drive trg_bps and trg_slip through their own ports at
LANES = 64, 16 and 4. Expected values come from the model's own BPS and slip
functions, fed through a small DPI layer with what the bench drives. The BPS
bench checks the fine index of every lane and the quadrant of every pilot
over all 144 combinations of format, phases, span, averaging, window and
joint or per-polarization averaging, with gaps, restarts, commits and resets,
and directed ties, pilot exclusion and short windows. The slip bench places
slips at every lane position, at word boundaries and before gaps, and pilot
magnitudes at and around the floor. Its pilot lanes carry the fine index of
the lane before them, as trg_bps delivers it. It checks the quadrant of every
lane and the slip flags of every word, and the slip and corrected-symbol
counts of every word with a slip event.

LANES = 64 is the smallest lane count at which trg_bps splits a word into
leading groups, which the windows of the previous word reach into, and later
groups. It is also the smallest at which a word holds two pilot slots (at
S = 32), so that trg_slip adds the corrected symbols of more than one slot.
Two directed tests aim at these structures and run at every lane count:

* ``groups`` makes every 16-lane group of a word either flat (all symbols
  zero, which ties every test phase) or turned by a phase of its own, and
  leaves 30 % of the clocks empty. A flat symbol then takes its decision only
  from the groups and words its sum can see. The run fails unless some flat
  symbols were decided away from the first test phase.
* ``slots`` places one slip in the segment of each pilot of a word with even
  odds, on the segment's first symbol, on the pilot itself or in between,
  and in 30 % of the words one more after the last pilot.
  A random quadrant replaces the reported one at 1 % of the pilots and the
  magnitude falls below the floor at 5 %, so that most slips are accepted.
  The run fails unless a slip was accepted, and at LANES = 64 unless one was
  accepted at slot 1.

Consecutive pilots can both change the offset, so from LANES = 64 on a word
can count two slips per polarization.

.. list-table:: Unit runs and words per run
   :header-rows: 1

   * - Bench
     - LANES
     - Runs
   * - trg_bps
     - 64
     - random 3,000, ties 400, pilots 400, short 800, gaps 1,000,
       groups 1,500
   * - trg_bps
     - 16
     - random 8,000 (two seeds), ties 800, pilots 800, short 1,500,
       gaps 2,000, groups 2,000
   * - trg_bps
     - 4
     - random 16,000, ties 1,600, pilots 1,600, short 3,000, groups 4,000
   * - trg_slip
     - 64
     - random 6,000, sweep 4,000, floor 3,000, gaps 3,000, short 2,000,
       slots 4,000
   * - trg_slip
     - 16
     - random 6,000, sweep 4,000, floor 3,000, gaps 3,000, short 2,000,
       slots 3,000
   * - trg_slip
     - 4
     - random 12,000, sweep 8,000, floor 6,000, slots 6,000

The cost of the LANES = 64 benches was measured with ``make test-unit
UNIT_JOBS=4 DV_BUILD_JOBS=4`` on the shared 8-core machine at a load of 15
to 30, on an RTL whose trg_slip does not register the cross-group carry.
The models were built one at a time, the LANES = 64 benches without a
compiler-cache hit.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - Build of the trg_bps bench, LANES = 64 (211 MB of C++)
     - 18 min 54 s
     - 2.15 GB
   * - Build of the trg_slip bench, LANES = 64
     - 8 min 8 s
     - 0.32 GB
   * - Build of the four benches at LANES = 16 and 4
     - 6 min 15 s
     - 0.58 GB
   * - The 12 runs at LANES = 64
     - 10 s
     -
   * - The 22 runs at LANES = 16 and 4
     - 5 s
     -
   * - All 34 runs
     - 11 to 14 s
     -

The build of the trg_bps bench at LANES = 64 is most of what the unit step
adds to CI.

Gate-level simulation
---------------------

``make gate`` synthesizes the whole top at LANES = 4, the smallest lane count
of the design, and runs the netlist in two benches. It is not part of CI,
because it needs the OpenROAD flow scripts with the ASAP7 platform and takes
far longer than the CI budget.

Synthesis is the flow's synthesis step with ``syn/config.mk`` and
``SYN_FLOW_ARGS``, as ``make synth`` runs a unit, but with ``trg_top`` as the
top, whose ports are already flat. ``SYN_LAUNCH`` and ``SYN_CORES`` apply as
there. The top of the hierarchical netlist is renamed to ``trg_top_gate``.
Netlists, vectors, logs and the flow's work area stay in ``$(BUILD)/gate``.

Top-level test
~~~~~~~~~~~~~~

The test on the netlist replays vectors written by the C model, so its bench
needs no DPI. ``dv/gate/trg_gate_vectors.c`` is linked with the model and the
channel. For one configuration and seed it writes the stimulus of every clock
(both resets, the APB signals, ``in_valid``, ``in_sof`` and ``in_data``) to
``stimulus.txt``, feeds the same edges to the bit-true model, and writes each
output word of the model with the cycle in which it is due to
``expected.txt``. The stimulus holds both resets low for four clocks, writes
BPS, LOOP, LOOP_INIT, SLIP, LOCK, MODE, LFSR_TAPS, SEED_X and SEED_Y, requests
a commit, and holds the first superframe start for 24 clocks after the last
MODE or LFSR_TAPS write. The words follow with random gaps. Idle clocks carry
changing data and a random ``in_sof``, which the block must ignore. STATUS is read every 16
clocks alongside the traffic, and after the drain a snapshot is taken and
STATUS, FREQ, the six counters and both power registers are read. The vectors
are written at run time and are not committed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value (``GATE_SEED``, ``GATE_VECTOR_ARGS``)
   * - Seed
     - 107
   * - Modes
     - 16QAM, blind BPS with pilot slip correction, 16 phases, block
       averaging over 16 symbols, joint, no pilot averaging across the
       polarizations, S = 32, offset 0, as in
       ``bps_16qam_blind_16_block16_joint``
   * - Channel
     - 18 dB SNR, 1 MHz linewidth, 20 MHz offset, and a quarter-turn phase
       step at symbol 150
   * - LOCK
     - 0x00010123, windows of 8 pilot positions and runs of one, so that lock
       is reached within the test
   * - Traffic
     - 96 words with 5% gaps, 348 clocks in all

Of the 96 expected words, 12 carry pilot marks, 6 start a superframe, 32 are
locked and 2 carry slip flags on both polarizations.

``dv/gate/tb_gate_vectors.sv`` drives the inputs at the falling edge and
samples the outputs a quarter period later. From the cycle after the first
reset edge it checks in every cycle that:

- ``out_valid`` is 0 or 1, and high exactly in the cycles in which expected
  words are due;
- each output word equals the next expected word in ``out_data``,
  ``out_pilot``, ``out_sof``, ``out_lock`` and ``out_slip``;
- ``out_sof``, ``out_lock``, ``out_slip`` and ``out_pilot`` are 0 while
  ``out_valid`` is low;
- every APB access completes in its access phase with ``pslverr`` low, and
  every read returns the model's value.

A run passes only when every expected word came out and no check failed.
``dv/gate/trg_top_gate_rtl.sv`` gives the RTL top the netlist's module name,
so the same bench and vectors also run on the RTL (``make gate-test-rtl``,
Verilator).

The platform's cell models cannot be used for this test. Verilator cannot
read their UDP tables, and Icarus takes about a minute for each cycle with
words in the pipeline. ``dv/gate/plain_units.tcl`` therefore has Yosys read
the ASAP7 Liberty files (RVT, typical corner) with
``read_liberty -ignore_miss_func``, so that every cell becomes the logic
function of its Liberty entry. The netlist is split into units: every module
that the top instantiates, and every module instantiated by a module named in
``GATE_SPLIT`` (``trg_bps`` by default). The flow flattens a module below its
keep size into its parent, so trg_comp, trg_fo_track and trg_ingress appear
as their parts. Each unit is renamed to its definition name, with a number
added where two definitions differ in parameters (``trg_delay_5``), flattened
down to gates with redundant wire names purged, and written to its own file
in ``$(BUILD)/gate/plain``. A unit port named after an interface member
(``cfg.sof_s1``) is renamed (``cfg_sof_s1``) in every file, because Verilator
writes the wrapper of a library without escaped names. The step fails if any
cell other than a gate or a unit is left, which is how a cell without a
function is caught.

The plain netlist as one model does not fit Verilator on a 24 GB machine, and
the planning step of its hierarchical verilation (``--hierarchical``) parses
and elaborates the whole design in one process before it splits it. Each unit
is therefore verilated and compiled into a library of its own with
``--lib-create``. This is the mechanism that hierarchical verilation uses for
a marked block, but each step is given only the unit's own file and the
wrappers of the units inside it. The units are built one at a time, inner
units first, and the bench is then built on the top with the wrappers and
libraries of all units. A unit used several times (trg_comp_group) is built
once. A library is kept while it is newer than its unit's file and than
``$(BUILD)/gate/lib/options.txt``, which holds the Verilator version and the
library options and is rewritten only when they change. The benches depend
on ``$(BUILD)/gate/bench_options.txt`` in the same way. Every build uses
``--x-initial unique``, and the runs start every register at a random value
(``+verilator+rand+reset+2``), which reaches the registers inside the
libraries as well.

Reset from X
~~~~~~~~~~~~

``dv/gate/tb_gate_reset.sv`` runs the hierarchical netlist in Icarus with the
platform's cell models, in which every flip-flop starts at X. Both resets are
held low for four cycles and released. From the first cycle after reset,
``out_valid``, ``out_sof``, ``out_pilot``, ``out_lock``, ``out_slip``,
``pready`` and ``pslverr`` must be 0 or 1 in every cycle. The bench reads ID
(and checks its value), STATUS and an unmapped address (and checks
``pslverr``) from the first cycle after reset without wait states, then runs
idle for the latency plus 16 cycles. ``+WORDS=n`` sends n words of known data
before that. None are sent by default because of the speed of the cell
models.

Runs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Run
     - Check
   * - ``gate_test``
     - The vectors on the plain netlist (``make gate-test``).
   * - ``gate_test_fault``
     - The same with ``+GATE_FAULT``, which inverts bit 0 of ``out_data``
       between the netlist and the checks. It must fail.
   * - ``gate_rtl``, ``gate_rtl_fault``
     - The same two runs on the RTL top (``make gate-test-rtl``).
   * - ``gate_reset``
     - Reset from X (``make gate-reset``).
   * - ``gate_no_reset``
     - The reset bench with ``+NO_RESET``, which never asserts either reset.
       It must fail.

``make gate`` runs ``make gate-test`` and ``make gate-reset``. Each target
fails unless its real run passes and its planted run reports its own failure.

The synthesis front end (slang) types a part-select of a variable declared
with a signed typedef as signed, although IEEE Std 1800-2017 (section
11.8.1) makes every part-select unsigned and the simulator follows it. In
the slicer error of trg_bps_lane this sign-extended ``value[G-2:0]`` and
turned the BPS decision of some blocks in the netlist, so that argument is
a plain signed vector. The other part-selects of signed typedef variables
(in trg_bps_lane, trg_comp_group and trg_pilot_est) go to targets of their
own width or reduce to one bit, and only this test exercises them.

The figures below are of commit 45aded0, whose RTL differs from this one
only in the early pilot gather of trg_slip_decide, which changes no output
on any clock. ``make gate`` took 1 h 57 min with the default ``SYN_CORES``
and no ``-j``, on an 8-core machine that also ran a layout and simulations,
at a peak of 7.9 GB (the Icarus build). Times below are wall clock with peak
resident memory.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Result
   * - ``make gate-synth``
     - 739,822 cells, 109,344 um2. 2,647 s, peak 4.5 GB.
   * - Conversion to plain units
     - 16 units and the top. 1,684 s, peak 5.6 GB (part of
       ``make gate-test``).
   * - ``make gate-test``
     - Passes. All 96 words come out in their cycles and match the model in
       data, pilot marks, superframe starts, lock and slip flags (12 words
       with pilot marks, 32 locked, 2 with slip flags), and 18 reads and 11
       writes complete as expected. The unit libraries take 2,286 s of
       Verilator one after the other, the largest (trg_bps_window) 524 s at
       a peak of 2.6 GB, and the run under 4 s. ``gate_test_fault`` fails as
       planted, with all 96 words wrong.
   * - ``make gate-reset``
     - Passes on the same netlist. Every control output is 0 or 1 in all
       194 cycles after reset. The Icarus build takes 178 s at a peak of
       7.9 GB.
   * - ``gate_no_reset``
     - Fails as planted, with unknown outputs in 167 of 194 cycles.
   * - ``make gate-test-rtl``
     - Passes. All 96 words match, and 18 reads and 11 writes complete as
       expected. The target takes 161 s at a peak of 0.5 GB.
       ``gate_rtl_fault`` fails as planted, with all 96 words wrong.

Results
-------

Bit errors count a Gray mapping per axis, and theory is that of Gray-mapped
square QAM.

``make perf PERF_LANES=256`` measured RSNR cost, quantization loss and the
AWGN penalty in every mode on the full-size model of an earlier RTL (see
Full-size model), and 39 of the 40 rows of its table met their targets. The
pilot-only RSNR cost is the miss (below). It took 12 minutes with two jobs,
beside the main list. The seven further seeds of blind 64QAM
(``awgn_64qam_blind_s319`` to ``_s325``) have not run at LANES = 256.

Pilot-only mode
~~~~~~~~~~~~~~~

Pilot-only mode misses the AWGN penalty limit in every format.
``make pilot-noise`` measures the cause with the C models alone at
LANES = 256. The bit-true and the double-precision model run on one channel
stream per row (seed 1, phase noise off, carrier turned by 0.5 rad, S = 32),
with 4,000 words per SNR point, about 10^6 payload symbols per polarization,
and points 0.25 dB apart. The penalty is the SNR at BER 1e-2, interpolated in
log10(BER), less that of AWGN theory. The program also reads back the phase
that the coarse derotation applied to every payload symbol and compares it
with the carrier. The predicted penalty is that of the estimator noise in the
algorithm chapter. The target takes about 5 minutes with three jobs.

.. list-table:: Pilot-only AWGN penalty at BER 1e-2, C models, LANES = 256
   :header-rows: 1

   * - Format
     - Polarization averaging
     - Double precision
     - Bit-true
     - Difference
     - Predicted
     - Interpolated phase variance, double precision
   * - QPSK
     - on
     - 0.544 dB
     - 0.549 dB
     - 0.005 dB
     - 0.536 dB
     - 1.99e-2 rad^2
   * - QPSK
     - off
     - 1.114 dB
     - 1.122 dB
     - 0.008 dB
     - 1.049 dB
     - 4.04e-2 rad^2
   * - 16QAM
     - on
     - 0.471 dB
     - 0.507 dB
     - 0.036 dB
     - 0.468 dB
     - 4.26e-3 rad^2
   * - 16QAM
     - off
     - 0.910 dB
     - 0.951 dB
     - 0.041 dB
     - 0.910 dB
     - 8.52e-3 rad^2
   * - 64QAM
     - on
     - 0.503 dB
     - 0.616 dB
     - 0.113 dB
     - 0.492 dB
     - 1.17e-3 rad^2
   * - 64QAM
     - off
     - 0.943 dB
     - 1.071 dB
     - 0.128 dB
     - 0.933 dB
     - 2.33e-3 rad^2

The double-precision model has the whole penalty, so it comes from the
algorithm and not from the fixed-point arithmetic. For 16QAM and 64QAM its
phase error variance lies within 1.5 % of the first-order value and its
penalty within 0.011 dB of the prediction. For QPSK the variance is 3 to 5 %
above the first-order value, because the expansion understates the angle
noise at a pilot SNR near 7 dB. The same computation fed with the measured
variance gives 0.550 dB with averaging and 1.094 dB without.

The bit-true model adds 0.005 to 0.041 dB for QPSK and 16QAM and 0.113 to
0.128 dB for 64QAM, within the quantization-loss target of 0.15 dB in every
row. Its phase error variance is within 2 % of that of the double model, so
the pilot products, the CORDIC and the interpolation fraction cost about
0.01 dB at most. The larger 64QAM difference is the loss of the rest of the
path, which the quantization-loss table of the algorithm chapter also shows
for 64QAM with an unquantized search (0.084 to 0.093 dB). Note that the
double model's output is floored onto the integer grid for the demapper,
which keeps its decisions exact, while the block rounds to 8 bits.

The RSNR cost of pilot-only mode (``rsnr_pilot_100k``) is checked against the
RSNR target of 0.3 dB, because the specification sets it for DP-16QAM at
100 kHz, S = 32 and 0 ps/nm without naming a mode.
``make perf PERF_LANES=256`` and
``make perf PERF_LANES=16 PERF_SELECT=rsnr_pilot_100k`` measured it over
10^6 payload symbols per point.

.. list-table:: Pilot-only RSNR
   :header-rows: 1

   * - Figure
     - Target
     - LANES = 256
     - LANES = 16
   * - RSNR cost, DP-16QAM, 100 kHz, S = 32, 0 ps/nm
     - at most 0.3 dB
     - 0.515 dB (sigma 0.021 dB), RSNR 14.418 dB, miss
     - 0.518 dB (sigma 0.015 dB), RSNR 14.421 dB, miss
   * - Quantization loss against the double model, same run
     - within 0.15 dB
     - 0.041 dB (sigma 0.005 dB), pass
     - 0.033 dB (sigma 0.002 dB), pass

Blind 64QAM
~~~~~~~~~~~

In blind mode with 16 phases the test angles are pi/32 apart. With phase noise
off the residual carrier that the search sees (channel phase less the coarse
phase of the NCO) is constant, so every 64QAM payload symbol is derotated with
the offset of that residual from the nearest test angle, and this offset alone
sets the AWGN penalty. The bit-true penalty rises from 0.11 dB at no offset to
1.10 dB at pi/64, halfway between two angles, and does not depend on LANES.
With no frequency offset the loop leaves the NCO at a constant phase that
changes with the seed and the lane count, so the penalty of one seed is one
draw between those limits. The miss of ``awgn_64qam_blind`` at LANES = 16
(0.496 dB) and its pass on the full-size model (0.117 dB) are
two such draws, not an effect of the reduced size. Over eight seeds the
bit-true penalty lies between 0.11 and 0.93 dB at LANES = 16 and between 0.14
and 1.05 dB at LANES = 256, and blind 64QAM meets the 0.3 dB limit only where
the offset is below about 0.02 rad. This is a property of the specified search
resolution. The LANES = 16 block matched the bit-true model on every word of
its runs below.

``make blind-grid`` runs the bit-true and the double-precision model on one
channel stream per row: 64QAM, phase noise off, 16 phases, joint sliding
averaging over 32 symbols, S = 32, 16 words per superframe as in the AWGN
test, 10^6 payload symbols per polarization per SNR point at either lane
count, and points 0.25 dB apart. The penalty is found as in
``make pilot-noise``. The program reads back the whole derotation of every
payload symbol (coarse phase, test angle and quadrant) and compares it with
the carrier. It also counts the slips and corrected symbols of the model and
the slips of the detector at the output. The target takes 12 to 15 minutes with
two jobs.

In the first rows the loop is off (LOOP = 0), so the coarse phase stays 0 and
the carrier is set 0 to pi/64 away from the test angle 5pi/32. The variance
is that of the derotation error of the bit-true model.

.. list-table:: Blind 64QAM penalty against the offset, loop off
   :header-rows: 1

   * - LANES
     - Offset
     - Variance
     - Penalty, bit-true
     - Penalty, double precision
   * - 16
     - 0
     - 4.7e-6 rad^2
     - 0.107 dB
     - 0.035 dB
   * - 16
     - pi/256 (0.0123 rad)
     - 1.61e-4 rad^2
     - 0.182 dB
     - 0.101 dB
   * - 16
     - pi/128 (0.0245 rad)
     - 6.49e-4 rad^2
     - 0.398 dB
     - 0.317 dB
   * - 16
     - 3pi/256 (0.0368 rad)
     - 1.52e-3 rad^2
     - 0.747 dB
     - 0.692 dB
   * - 16
     - pi/64 (0.0491 rad)
     - 2.41e-3 rad^2
     - 1.101 dB
     - 0.985 dB
   * - 256
     - pi/64 (0.0491 rad)
     - 2.41e-3 rad^2
     - 1.101 dB
     - 0.985 dB

With the loop off, LANES = 16 and 256 give the same error count at every
point in both models. Windows and blocks cut at word edges, the look-ahead
depth, the slip correction and the pilots per word therefore cost nothing at
the reduced size. No run of the target had a slip, a corrected symbol, a
symbol more than pi/4 off the carrier or a detector slip, so cycle slips play
no part either.

In the other rows the loop has its register defaults and the carrier is
0.5 rad, as in the AWGN test, on the seeds of the ``awgn_64qam_blind`` rows
of ``make perf``. The offset is that of the bit-true model. The last column
is the single-point penalty of the LANES = 16 block at 19.74 dB from
``make perf PERF_LANES=16 PERF_SELECT=awgn_64qam_blind`` (about 10^6 payload
symbols, sigma 0.008 to 0.009 dB, 90 s with two jobs).

.. list-table:: Blind 64QAM penalty in dB by seed, loop on, carrier 0.5 rad
   :header-rows: 1

   * - Seed
     - Offset, LANES = 16
     - Bit-true, 16
     - Double, 16
     - Offset, LANES = 256
     - Bit-true, 256
     - Double, 256
     - Block, 16
   * - 318
     - -0.0312 rad
     - 0.566
     - 0.463
     - -0.0162 rad
     - 0.235
     - 0.885
     - 0.496
   * - 319
     - 0.0360 rad
     - 0.730
     - 0.684
     - 0.0274 rad
     - 0.487
     - 0.029
     - 0.667
   * - 320
     - 0.0419 rad
     - 0.931
     - 0.897
     - 0.0351 rad
     - 0.791
     - 0.083
     - 0.736
   * - 321
     - 0.0282 rad
     - 0.491
     - 0.422
     - -0.0465 rad
     - 1.014
     - 0.270
     - 0.421
   * - 322
     - -0.0192 rad
     - 0.257
     - 0.183
     - 0.0439 rad
     - 1.046
     - 0.198
     - 0.260
   * - 323
     - -0.0193 rad
     - 0.268
     - 0.173
     - 0.0272 rad
     - 0.512
     - 0.038
     - 0.187
   * - 324
     - -0.0052 rad
     - 0.114
     - 0.030
     - -0.0114 rad
     - 0.140
     - 0.623
     - 0.123
   * - 325
     - -0.0096 rad
     - 0.142
     - 0.058
     - -0.0364 rad
     - 0.751
     - 0.703
     - 0.123

Every run lies close to the curve of the first table, and the spread between
seeds is far above the counting error of a figure (below 0.01 dB). The mean
bit-true penalty is 0.44 dB at LANES = 16 and 0.62 dB at LANES = 256, and that
of the double model 0.36 and 0.35 dB, so the double model is not worse at the
reduced size either. The block at LANES = 16, whose stream starts differently,
ranks the seeds nearly as the model does (0.12 to 0.74 dB, mean 0.38 dB). The
``awgn_64qam_blind_s*`` rows have not run at LANES = 256.

At LANES = 256 the two models leave the NCO about 0.025 rad apart for every
seed, which is why their penalties differ there by more than the quantization
loss. The slope error of a word there is D << 4, so ``err >>> GAIN_P`` with
the default GAIN_P = 5 floors D/2 and biases the bit-true increment by about
-1/4 unit. The integrator cancels the bias by holding the summed phase
differences 16 units of the 12-bit phase (0.025 rad) away from where the
double model holds them.
With GAIN_P = 4 (LOOP = 0xa41) the two models agree within 0.001 rad on seeds
318 and 319, and the coarse phase of the double model does not change.

Slip analysis
-------------

With ``TRG_SLIP_TRACE`` set in the environment the bit-true model prints a
``SLIP`` line for every pilot symbol of each polarization in blind mode. It
gives the pilot, the polarization, the word from which the pilot is seen,
the pilot phase, the fine index, whether the pilots at the left and right
ends of its segment are usable, the reference and the quadrant. Symbols are
counted from the first valid word after the datapath reset. Whether a pilot
was right is not printed and has to be found from the carrier phase inside
the channel.

Coverage
--------

``make coverage`` reads the logs and coverage data that ``make test`` leaves
in ``$(BUILD)/logs`` and counts only the passing tests. It fails when a log or
a data file of a passing test is missing or cannot be read, when a functional
bin, a BPS combination or a rotation bin is never hit, when a rotation index
outside the test angles of its setting appears, and when fewer than 90 % of
the RTL lines or branches are reached.

Functional coverage
~~~~~~~~~~~~~~~~~~~

The monitor of the top-level testbench prints one ``COVER`` line per test,
also when the test fails. It follows the active register set through the
bit-true model: a word at which the model commits copies the shadow MODE and
BPS registers, and a datapath reset restores the defaults. Every framed word is
counted under its format, estimation mode, spacing, polarization averaging,
number of phases, averaging mode, window and joint setting, with each reserved
encoding as a bin of its own. A word in pilot and BPS mode or in blind mode
also marks one of the 144 BPS combinations of format, phases, span, averaging
mode, window and joint. The line also counts valid gaps (and those between two BPS words of one
superframe), commits (those that change MODE or BPS, and those on a word that
directly follows another), datapath resets after traffic, register resets
after the first, slip flags per polarization, and lock losses and
acquisitions at the output. The regression hits all 35 bins and all 144 BPS
combinations. The reserved estimation-mode and spacing codes on framed words
come from ``reserved_codes``.

The line also records which entries of the rotation table the final
derotation used. For every output symbol of a framed word in pilot and BPS
mode or in blind mode, the bit-true model gives the fine index, which is the
table index, and the monitor marks it under the span and number of test
phases of the word. The bins are the test angles of each setting: 8 and 16
in pilot and BPS mode (indices 8 to 22 in steps of 2, and 8 to 23), 8 and 16
in blind mode (0 to 28 in steps of 4, and 0 to 30 in steps of 2). These are
48 bins over 24 distinct entries. In pilot and BPS mode an entry outside the
bins fails the target. In blind mode the angle rule of slip correction may
use any entry, and those outside the bins are printed but not counted. The
regression hits all 48 bins. ``rotation_sweep_pb`` hits the 24 bins of pilot
and BPS mode and ``rotation_sweep_blind`` the 24 of blind mode, each test
failing unless it uses all of them. ``bps_walk_gaps`` and ``bps16_walk_gaps`` hit all 48 as
well.

A log without exactly one ``COVER`` line, or with a line that cannot be
read, fails the target. ``scripts/coverage.py`` prints every bin with its
count and the number of tests that hit it, a grid of the 144 BPS
combinations, and a grid of the rotation bins with the number of tests that
hit each.

Code coverage
~~~~~~~~~~~~~

The LANES = 16 model of ``make test`` is always built with Verilator's line
coverage (``--coverage-line``). It counts every statement block, here called
a line, and every arm of an ``if``, ``case`` or conditional operator, here
called a branch. The counts of all instances of a module inside one unit are
added, so a point is reached when any lane or polarization reaches it. Every
test writes its own data file next to its log. ``make coverage`` merges the
files of the passing tests with ``verilator_coverage`` into
``$(BUILD)/coverage/merged.dat``, counts the points of ``rtl/`` per unit (the
instance under ``trg_top`` that holds them, or ``shared`` for a module that
Verilator merges across units), and lists every point never reached in
``$(BUILD)/coverage/missed.txt``.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 30 30 40

   * - Excluded
     - Given in
     - Reason
   * - The testbench, ``dv/tb/``
     - ``dv/coverage.vlt``
     - Not part of the design.
   * - The bound assertion checkers, ``rtl/*_sva.sv``
     - ``dv/coverage.vlt``
     - Bound only in simulation and never synthesized.
   * - Functions of constant arguments: ``log2_floor`` and ``odd_rest`` of
       trg_bps_lane, ``step_table`` of trg_cordic, ``lfsr_step``,
       ``jump_matrix`` and ``output_rows`` of trg_ingress_lfsr,
       ``jump_steps`` of trg_lfsr_jump, ``steps_per_word``, ``cover_table``,
       ``last_table`` and ``shift_table`` of trg_pilot_est_slope
     - ``COVERAGE_CONSTANT`` in ``dv/coverage.mk``
     - They fill constant tables at elaboration or take only loop indices,
       so Verilator folds them and no simulation executes their lines. The
       make rule looks up each function's lines by name at every build and
       fails when one is gone, so the exclusion follows edits.

``make test`` followed by ``make coverage`` in ``.ci/run`` gave these
figures at LANES = 16 over the 199 runs of the regression, the ten listed
as known failures left out.

.. list-table:: Code coverage of ``rtl/``
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - trg_ingress
     - 45 of 45 (100.0 %)
     - 43 of 43 (100.0 %)
   * - trg_pilot_est
     - 59 of 63 (93.7 %)
     - 40 of 43 (93.0 %)
   * - trg_fo_track
     - 24 of 24 (100.0 %)
     - 42 of 44 (95.5 %)
   * - trg_interp
     - 61 of 61 (100.0 %)
     - 43 of 45 (95.6 %)
   * - trg_bps
     - 98 of 98 (100.0 %)
     - 94 of 102 (92.2 %)
   * - trg_slip
     - 138 of 144 (95.8 %)
     - 130 of 136 (95.6 %)
   * - trg_comp
     - 41 of 42 (97.6 %)
     - 24 of 26 (92.3 %)
   * - trg_csr
     - 35 of 35 (100.0 %)
     - 111 of 113 (98.2 %)
   * - shared (modules of several units)
     - 7 of 7 (100.0 %)
     - 10 of 10 (100.0 %)
   * - Total
     - 508 of 519 (97.9 %)
     - 537 of 562 (95.6 %)

The 36 points not reached fall into these groups:

- Logic for more than one pilot slot per word, more than one 16-lane group
  or delay lines longer than one stage, which LANES = 16 does not build into
  use: points in trg_pilot_est, trg_pilot_est_slope, trg_slip (the sum of the
  corrected symbols over the slots), trg_slip_pilot (the tree over the group
  fronts), trg_slip_decide, trg_slip_carry, trg_delay (in the power path of
  trg_comp) and trg_valid_delay (in trg_slip). Only a larger model reaches
  them.
- An ``if`` arm that leaves a function by ``return``, which Verilator 5.052
  never counts even when it runs: the saturation of ``round_sat``
  (trg_comp_group, trg_interp_group), ``reduce`` and the zero coefficient of
  ``product`` (trg_bps_lane), ``add_pairs`` (trg_bps_group) and
  ``clamp_init`` (trg_fo_loop). In ``full_scale`` the model saturates coarse
  components and 8-bit components several thousand times each, and
  ``commit_fields`` and ``full_scale`` commit increments beyond FMAX, but the
  figure cannot show it.
- The saturation of the 32-bit counters (trg_csr) and of the lock-window
  power sums (trg_csr_lock).
- The clamp of the pilot magnitude (trg_pilot_est), which no test
  reaches.
- A conditional in ``column_steps`` of trg_lfsr_jump, whose arms depend
  only on parameters.

Cost
~~~~

Coverage is always on in the LANES = 16 model because a second model would
cost more. The figures below were measured side by side on the shared 8-core
machine at a load of about 25.

.. list-table::
   :header-rows: 1

   * - Figure
     - Without coverage
     - With coverage
   * - Build of the LANES = 16 model, CPU time (wall time at two jobs)
     - 652 s (20 min 55 s)
     - 621 s (20 min 37 s)
   * - Regression of an earlier list of 124 runs, simulation CPU time summed
       from the logs
     - 361 s
     - 435 s (+20 %)

The build costs the same within the noise of the machine, and the
regression gains about 74 CPU seconds, about 10 s of wall time on 8 cores.
The mutant models are built by the same rule and carry coverage too, so they
keep sharing the compiler cache with the regression model.
A second model would add a whole build and a second regression run.
``make coverage`` itself takes about 3 s.

