Architecture
============

Trogon-CPE removes laser phase noise and residual frequency offset from the
output of the adaptive equalizer of a dual-polarization coherent receiver. It
takes 2 x LANES symbols on every valid clock and returns them derotated, with
the pilots marked and per-word lock and slip flags. Estimation runs in three
steps: a pilot-aided coarse estimate with a residual frequency loop, a blind
phase search (BPS) fine estimate, and a pilot-resolved cycle-slip correction.

Units
-----

.. code-block:: text

   in --> trg_ingress --+-- pilot slots --> trg_pilot_est -- estimates --+
                        |                      ^        +-- slope --> trg_fo_track
                        |                      +--- NCO cos/sin <--------+
                        |                                                | NCO per lane
                        +-- raw word (stage 11) ---------------------> trg_interp
                                                                         | coarse word
                                                    trg_bps <-----------+
                                                      |  fine index, pilot quadrant
                                                      v
                                           trg_slip --> trg_comp --> out
   APB4 <--> trg_csr: registers, commit, counters, lock state machine <--> units

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Function
   * - trg_ingress
     - Input register, sequence numbers, framing and restarts, pilot lane
       mask, jump-ahead Galois LFSR with its table engine, pilot slot
       selection with the NCO cosine and sine at each slot, and the delay line
       that brings the raw word to trg_interp.
   * - trg_pilot_est
     - Pilot products against the NCO-rotated references, pair and
       polarization sums, CORDIC to 12 bits of every pair sum and of every
       single pilot (its own product, or the sum over both polarizations
       with polarization averaging on), pilot magnitude, unwrap and slope
       error.
   * - trg_fo_track
     - NCO phases for every lane, computed ahead for the next word, and the
       second-order frequency loop.
   * - trg_interp
     - Look-ahead on the estimates, interpolation, sine and cosine, and the
       coarse derotation.
   * - trg_bps
     - Test rotations, per-format distances, block and sliding sums, argmin
       and the quadrant of each fine-rotated pilot.
   * - trg_slip
     - Pilot phases from the estimate interface, usable pilots, the
       reference of every segment and its largest step, the per-lane
       quadrant and rotation index, and the quarter-turn unwrap for the slip
       events and counts.
   * - trg_comp
     - Final derotation, rounding to 8 bits, output register and flags, and
       pilot and error power.
   * - trg_csr
     - APB4 slave, shadow and active sets with commit, counters with snapshot,
       and the lock state machine with the lock flag history.

The units connect through SystemVerilog interfaces with modports, declared in
their own files, and share the types and constants of ``trg_pkg``. The top
level, ``trg_top``, has flat ports only.

Pipeline
--------

The pipeline runs every clock. Each word carries a valid bit, a sequence
number, its superframe, framed, restart and cut-after flags and its own
configuration, so the latency is fixed in clocks and nothing waits for a later
word. Payload and delay-line registers have neither reset nor enable. Context
registers advance only on valid words.

.. list-table::
   :header-rows: 1

   * - Stage at LANES = 256
     - Unit
     - Work
   * - 1
     - trg_ingress, trg_fo_track
     - Input register, commit, lane phases of the word
   * - 2
     - trg_ingress
     - Pilot slots, cosine and sine at the slots
   * - 3 to 11
     - trg_ingress at 3, trg_pilot_est
     - LFSR codes beside the first product stage, products (2), pair and
       polarization sums (1), CORDIC (6)
   * - 12, 13
     - trg_pilot_est, trg_fo_track
     - Unwrap and slope error beside the payload path, loop update
   * - 12 to 17
     - trg_interp
     - Look-ahead word, broadcast, interpolation, sine and cosine,
       derotation (2)
   * - 18 to 25
     - trg_bps
     - Rotations, distances, sums with the look-ahead word, argmin
   * - 26 to 29
     - trg_slip, trg_comp
     - Slip decision, with the coarse symbols held beside it
   * - 30, 31
     - trg_comp
     - Table lookup at the slip index, fine multiply (2)
   * - 32
     - trg_comp
     - Quadrant, rounding, output register

At smaller LANES the look-ahead spans more words, and the stage functions of
``trg_pkg`` (``st_coarse``, ``st_fine``, ``st_quad``, ``latency``) give the
boundaries.

Feedback loops count words through the sequence number. The loop increment of
word m is fixed by the slope errors of the words up to m - K_FO, which lets
the NCO phases of every lane of the next word be computed before it arrives.
A reinitialization decided by the lock state machine after word n applies to
word n + K_LOCK, and the lock flag of word n is the state after word
n - K_FLAG, because the pilot error power of a word is known only after its
output stage.

Configuration travels with the word. A superframe-start word in the input
register of trg_ingress commits when the commit request of trg_csr is set and
the datapath is out of its reset start-up, and it takes the shadow set. Both
conditions are registers, so the decision adds one gate in front of the slot
logic. trg_csr takes the same decision from the same registers one edge later
and copies the shadow set to the active set, which the later words take.
The LFSR codes of a word are formed one stage after the commit, in the slot
register, and reach trg_pilot_est one clock after the slots, where the first
product stage takes them. The jump engine runs 32 LFSRs side by side, one per
basis vector, as a pipeline of two stages of up to eight steps each. It
builds the output rows and the 32 x 32 jump matrix of the shadow spacing, so
each state and pilot bit of a word is one 32-input XOR. trg_csr hands the
engine the shadow taps one edge ahead, taken from the bus in the cycle before
an LFSR_TAPS write completes, so the tables for the taps after edge E are
ready from edge E + 1 on, when the word that commits at E reaches the slot
register. A commit word reads the engine tables, and trg_ingress keeps a copy
for the later words of its set. No write to a mode register, LFSR_TAPS
included, delays a commit.

The coarse symbols travel through trg_bps with the word. trg_comp receives
them at the fine-index stage and holds them while trg_slip decides the
rotation index and quadrant of every lane, and its fine multiply starts from
that index.

Design rules
------------

The following rules add to or refine the block outline above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Topic
     - Rule and reason
   * - Slip correction in pilot modes
     - Runs in blind mode only. After the pilot stage the coarse phase has no
       quarter-turn ambiguity and BPS spans +/-pi/8, so a slip can only be a
       false one.
   * - Pilot reference
     - A pilot lane takes the fine index of the symbol before it, which makes
       its quadrant comparable with the payload around it. trg_bps_pick takes
       the column of the lane before, of the previous group for lane 0 of a
       group, and of a register holding the last lane of the previous valid
       word for lane 0 of the word. The lane before a pilot is never a pilot,
       and no chain forms.
   * - Slip quadrant
     - Every symbol takes the quarter turn that brings its fine angle nearest
       to the reference of its segment, the mean of the phases of the usable
       pilots at its ends. A pilot more than pi/4 from both of its judges
       (the pilots next to it, or the two after it when the one before is
       missing) is left out, so a single wrong pilot turns no payload
       symbol, the first of a restart segment included. A segment without a
       usable pilot takes an outer one. Pilots more than 3pi/8 apart are
       taken as a carrier step and split their segment at its largest
       fine-angle step. A payload symbol whose fine angle lies more than
       3pi/32 from the reference after its quarter turn moves seven eighths
       of the way to the reference, because BPS at low SNR can settle near
       pi/4 from the carrier for a whole block, where no quarter turn is
       right. Under joint references the two polarizations of the lane must
       also disagree, so that a fixed phase between them moves no symbol. No slip is
       searched for. A slip is counted where the offset between quadrant and
       unwrap changes at a pilot.
   * - Pilot phases
     - trg_pilot_est extracts the phase of every pilot next to the pair
       phases, and trg_slip takes it from the estimate interface and delays
       it to the word it belongs to, so the word interfaces between the
       units carry no phase.
   * - Lock flag
     - The flag of word n is the state after word n - K_FLAG, because the
       window sums of a word end several clocks after its output stage.
   * - Loop changes
     - Every change of the increment, including a commit of ENABLE or
       LOOP_INIT, reaches the NCO K_FO words later, so the NCO never waits
       for a configuration.
   * - Coarse delay line
     - Held inside trg_bps with the word rather than in trg_ingress.
   * - BPS widths
     - The search runs on an 8-bit copy of the symbol (BPS_RED_W), with
       levels 16 units apart and errors clamped at 15 before squaring. A
       7-bit copy clips the 64QAM corner points in blind mode, where the
       symbol is still turned by the carrier, and an error clamp of 7 costs
       QPSK 0.17 dB (``make qloss``).
   * - Loop integrator
     - The integrator carries LOOP_FRAC = 15 fraction bits, so every gain
       keeps the whole scaled error and the loop settles with no dead zone.
   * - Datapath reset and register effects
     - An edge at which ``rst_n`` is low discards every register effect due
       at that edge or later, including effects of words already out, so no
       effect of a word accepted before the reset lands after it.
