Interface
=========

Trogon-CPE has one clock, two synchronous active-low resets, a streaming
input, a streaming output and an APB4 register port. All ports are sampled
and driven on the rising edge of ``clk``. LANES is a parameter of
``trg_top``, a power of two from 4 to 256, and is 256 in the product.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 16 7 16 15 46

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - ``clk``
     - in
     - 1
     -
     - Clock, 585.9375 MHz in the product.
   * - ``rst_n``
     - in
     - 1
     -
     - Datapath reset, synchronous, active low.
   * - ``presetn``
     - in
     - 1
     -
     - Register file reset, synchronous, active low.
   * - ``paddr``
     - in
     - 12
     -
     - APB address. Bits 1:0 are ignored.
   * - ``psel``
     - in
     - 1
     -
     - APB select.
   * - ``penable``
     - in
     - 1
     -
     - APB enable.
   * - ``pwrite``
     - in
     - 1
     -
     - APB write.
   * - ``pwdata``
     - in
     - 32
     -
     - APB write data.
   * - ``pstrb``
     - in
     - 4
     -
     - APB write strobes, one per byte.
   * - ``pprot``
     - in
     - 3
     -
     - APB protection. Ignored, so every access is permitted.
   * - ``prdata``
     - out
     - 32
     - not reset
     - APB read data (see Output paths).
   * - ``pready``
     - out
     - 1
     - 0 (``presetn``)
     - APB ready.
   * - ``pslverr``
     - out
     - 1
     - 0 (``presetn``)
     - APB error (see Output paths).
   * - ``in_valid``
     - in
     - 1
     -
     - The input word is valid.
   * - ``in_sof``
     - in
     - 1
     -
     - The input word starts a superframe. Ignored when ``in_valid`` is low.
   * - ``in_data``
     - in
     - 2 x LANES x 16
     -
     - Input symbols. Ignored when ``in_valid`` is low.
   * - ``out_valid``
     - out
     - 1
     - 0 (``rst_n``)
     - The output word is valid.
   * - ``out_sof``
     - out
     - 1
     - 0 (``rst_n``)
     - The output word started a superframe. Low when ``out_valid`` is low.
   * - ``out_data``
     - out
     - 2 x LANES x 16
     - undefined
     - Output symbols. Undefined when ``out_valid`` is low.
   * - ``out_pilot``
     - out
     - LANES
     - 0 (``rst_n``)
     - Pilot mark per lane, common to both polarizations. Low when
       ``out_valid`` is low.
   * - ``out_lock``
     - out
     - 1
     - 0 (``rst_n``)
     - Lock flag of the word. Low when ``out_valid`` is low.
   * - ``out_slip``
     - out
     - 2
     - 0 (``rst_n``)
     - Slip flag of the word, bit 0 for X and bit 1 for Y. Low when
       ``out_valid`` is low.

The reset column gives the value that an output holds while the named reset
is in effect (see Resets). After both resets every output except
``out_data`` is 0 or 1, also when the registers started unknown.
Constraints on the input and output delays are given in the physical design
chapter.

Output paths
------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Output
     - Source
   * - ``out_valid``, ``out_sof``, ``out_data``, ``out_pilot``,
       ``out_lock``, ``out_slip``
     - Registers.
   * - ``pready``
     - A register that takes the value of ``presetn`` at every edge. The
       register file takes its reset from the same register (see Resets).
   * - ``prdata``
     - Combinational from ``paddr``, ``psel`` and ``pwrite``. It shows the
       addressed register while ``psel`` is high and ``pwrite`` low, and is
       0 in every other cycle, in reset as well. ``penable`` is not used, so
       the read data is present from the setup phase on.
   * - ``pslverr``
     - Combinational from ``paddr``, ``psel``, ``penable`` and ``pwrite``,
       gated by the ``pready`` register. It can be high only in an access
       phase with ``pready`` high.

The paths from ``paddr``, ``psel``, ``penable`` and ``pwrite`` to ``prdata``
and ``pslverr`` are the only paths from an input to an output within one
clock. No other input and neither reset reaches an output without passing a
register. The unit runs of the physical design chapter register every port of
``trg_csr``, so they time these two paths from register to register and not
against the port delays.

Symbol packing
--------------

Symbol i (lane i) of polarization p occupies bits
``(p * LANES + i) * 16 + 15`` down to ``(p * LANES + i) * 16`` of
``in_data`` and ``out_data``. Within the 16 bits, bits 7:0 hold I and bits
15:8 hold Q, both 8-bit two's complement. Lane 0 is the earliest symbol of the
word. Polarization 0 is X and polarization 1 is Y.

Streaming
---------

A word is accepted on every rising edge at which ``rst_n`` and ``in_valid``
are high. There is no backpressure. Valid may drop for any number of clocks.

Every accepted word leaves exactly once and in order unless a datapath reset
discards it (see Resets). A word presented at the input in cycle c is
presented at the output in cycle c + LATENCY, so ``out_valid`` is
``in_valid`` delayed by LATENCY cycles outside reset. LATENCY is 32 at
LANES = 256 in every mode and through every commit.

At other LANES the look-ahead of interpolation, blind phase search and slip
correction spans several words, which lengthens the pipeline. With integer
division::

    LA_INTERP = 1 + 254 / LANES
    LA_BPS    = 1                                   (LANES >= 64)
                max(1 + 30 / LANES, 64 / LANES - 1)   (LANES < 64)
    LA_SLIP   = 1 + 254 / LANES
    LATENCY   = 29 + LA_INTERP + LA_BPS + LA_SLIP

.. list-table::
   :header-rows: 1

   * - LANES
     - 256
     - 128
     - 64
     - 32
     - 16
     - 8
     - 4
   * - LATENCY
     - 32
     - 34
     - 38
     - 46
     - 64
     - 100
     - 172

No word stays inside when traffic stops. The symbols of a word see later
symbols only up to the first clock without a valid word after it, as the
visibility rule of the algorithm chapter states, so a gap changes the result
of the words before it but never delays them.

Each accepted word gets a 16-bit sequence number that counts accepted words
from 0 after the datapath reset and wraps. Loops count words through it, so
their results depend on the sequence of valid words and not on the clocks
between them. The wrap is not visible. The start-up rules of the algorithm
chapter for the first K_FO and K_FLAG words apply once after each datapath
reset.

Output flags
------------

``out_pilot`` marks the pilot lanes of the word. Pilots are derotated like
every other symbol and are not removed. ``out_sof`` repeats ``in_sof`` of the
word. ``out_lock`` is the lock flag of the word and ``out_slip`` its slip
flags, as the algorithm chapter defines them. Unframed words have no pilot
marks, ``out_lock`` low and ``out_slip`` zero.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Reset
     - Effect
   * - ``rst_n``
     - Clears every valid bit, so the words inside are discarded and never
       appear at the output. Clears the sequence number, the framing state,
       the NCO, the loop, all context and the lock state machine, and loads
       the documented defaults into the active register set and the active
       jump tables. TABLES_READY then restarts its start-up (see Commit).
       While it is asserted ``in_valid`` is ignored and ``out_valid`` is
       low. The superframe in progress is not resumed, and words stay
       unframed until the next superframe start. The APB port keeps working. The shadow
       set, a pending commit request, the counters, their snapshot and the
       power registers keep their values. Note that the active set then differs
       from the shadow set until the next commit.
   * - ``presetn``
     - Resets the register file one edge late: loads the defaults into the
       shadow register set and clears the commit request, the counters,
       their snapshot and the power registers. ``pready`` is low meanwhile,
       so no transfer completes at an edge at which the register file takes
       its reset. It does not touch the active register set, the datapath,
       STATUS.LOCK, STATUS.FRAMED or FREQ. TABLES_READY restarts its
       start-up after the reset of the register file (see Commit).

Both resets must be applied after power-up, because no control register has
an initial value. A reset of one clock is enough.

A reset is in effect at every rising edge at which it is sampled low. The
effect of ``rst_n`` shows in the cycle after such an edge. ``out_valid`` is
low from the cycle after the first edge at which ``rst_n`` is sampled low, so
a word due at the output in the cycle in which ``rst_n`` is first asserted
still appears.
The first word accepted after ``rst_n`` is the word present at the first edge
at which ``rst_n`` is sampled high. A transfer in progress when ``rst_n`` is
asserted completes normally.

``pready`` is low from the cycle after the first edge at which ``presetn`` is
sampled low, and ``pslverr`` is low with it. The register file takes its reset
at the edge after every edge at which ``presetn`` is sampled low, because its
reset comes from the register that drives ``pready``. An access phase that
ends at the first edge at which ``presetn`` is sampled low still completes
with ``pready`` high, because ``pready`` was loaded at the edge before, and
the transfer acts in full. A read returns the value held before the edge,
with ``pslverr`` set by the usual rules, and a write takes effect before the
reset lands at the next edge. A write of COMMIT there sets the request, so a
superframe-start word accepted at the same edge can still commit (see
Requests that meet). While ``presetn`` is in effect ``prdata`` still shows
the addressed register whenever ``psel`` is high and ``pwrite`` low.
``pready`` rises in the cycle after the first edge at which ``presetn`` is
sampled high, which is the last edge at which the register file takes its
reset, so an access whose setup phase is in the first cycle after the reset
completes without wait states and sees the reset values. A transfer that
reaches its access phase while ``presetn`` is in effect waits, because
``pready`` is low, and completes at the second edge at which ``presetn`` is
sampled high.

APB4 protocol
-------------

Transfers have no wait states outside reset, so a transfer completes at the
edge that ends its access phase, with ``pready`` high. ``pready`` is high in
every cycle outside reset, also between transfers while ``psel`` is low.
Transfers can follow one another without an idle cycle, which completes one
transfer at every second edge. A read returns the value held before the edge
at which it completes, so an event at that edge shows only in a later read,
and a read sees every write that completed at an earlier edge.

The register map covers the offsets 0x000 to 0x030, 0x040 to 0x054, 0x060
and 0x064. ``pslverr`` is set for a read or write at any other offset and for
a write to a read-only register, whatever its strobes. Such a write has no
effect, and a read outside the map returns 0. Reads of mapped registers never
set ``pslverr``. A write to a read-write register writes each byte whose
``pstrb`` bit is set and leaves the other bytes unchanged. Reads ignore
``pstrb``. Bits not defined in a register read as 0 and ignore writes.

The block does not track the phases of a transfer. Every edge at which
``psel``, ``penable`` and ``pready`` are high completes a transfer with the
``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` present at that edge. Only
the jump tables for LFSR_TAPS are formed from the bus one edge ahead, from
any cycle in which ``psel`` is high with ``pwrite`` and the LFSR_TAPS
address (see Commit). Bus sequences outside the APB4 protocol therefore have
the following outcomes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Sequence
     - Outcome
   * - ``penable`` high without a setup phase before it
     - The cycle acts as an access phase, and the transfer completes at its
       end. A write takes effect.
   * - ``psel`` low in the access phase
     - No transfer completes and nothing is written. ``pready`` stays high,
       ``pslverr`` low and ``prdata`` 0.
   * - ``psel`` and ``penable`` held high after the edge that completed a
       transfer
     - Every further edge completes another transfer. A read is repeated
       without side effects. A write is repeated, so a held CLEAR zeroes the
       counters at every edge, and a held COMMIT keeps the request set
       through a commit taken during the hold, which commits the set a
       second time at a later superframe start. A held write to MODE or
       LFSR_TAPS writes the same value again, so the shadow taps change at
       most at the first edge.
   * - ``paddr``, ``pwrite``, ``pwdata`` or ``pstrb`` changed between the
       setup and the access phase
     - The transfer uses the values at the edge at which it completes.
   * - A write that changes LFSR_TAPS at edge E without the same transfer
       on the bus in the cycle before E, or a write to LFSR_TAPS in the
       cycle before E that does not complete at E
     - A word that commits at E takes its pilot codes, and the later words
       of its set theirs, from the taps that the transfer of the cycle
       before E would have written at E, or from the shadow taps after
       E - 1 if that cycle held no write to LFSR_TAPS. The shadow and
       active sets take their values as usual. A commit at any other edge
       is not affected.

The bus master must therefore follow the APB4 protocol. Every access phase
must follow a setup phase with ``penable`` low, ``psel`` must stay high
through the access phase, ``penable`` must be low in the cycle after the edge
that completed a transfer, and ``paddr``, ``pwrite``, ``pwdata`` and
``pstrb`` must be stable from the setup phase to the end of the access phase.

Register map
------------

Offsets are byte addresses, and the register header
``include/trg_cpe_regs.h`` gives the same offsets and fields to software.
The mode registers from MODE to SLIP form the
shadow set. Software writes them and then writes COMMIT, and the set is copied
to the active set at the next superframe start, as described under Commit.
Reads of the mode registers return the shadow value, and the active set
cannot be read.

The reset column gives the value after both resets. ``presetn`` alone resets
every register except STATUS.LOCK, STATUS.FRAMED and FREQ, which belong to the
datapath and read 0 after ``rst_n``. STATUS.TABLES_READY reads 0 for four
edges after either reset (see Commit).

.. list-table::
   :header-rows: 1
   :widths: 9 14 7 12 58

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x54524743
     - Block identifier.
   * - 0x004
     - CTRL
     - RW
     - 0x00000000
     - Commands, taken when a write with ``pstrb[0]`` set holds a 1.
       Bit 0 COMMIT requests a commit and reads as the commit pending bit.
       Bit 1 SNAPSHOT copies the counters to their readable registers.
       Bit 2 CLEAR zeroes the counters and leaves their snapshot, PILOT_POWER
       and ERROR_POWER unchanged. Bits 1 and 2 read as 0. A write of 0 has
       no effect, so a pending request is removed only by a commit or by
       ``presetn``.
   * - 0x008
     - STATUS
     - RO
     - 0x00000000
     - Bit 0 LOCK, the state of the lock state machine after the last word
       whose register effects have taken place (see Counters). Bit 1
       COMMIT_PENDING. Bit 2 TABLES_READY, the datapath is out of its reset
       start-up and can commit (see Commit). Bit 3 FRAMED, a superframe
       start has been received since the datapath reset.
   * - 0x00C
     - FREQ
     - RO
     - 0x00000000
     - The NCO increment of an accepted word in bits 23:0, with bit 23
       repeated in bits 31:24, taken one edge after the word is accepted
       (see Counters). Units of 2^-24 turns per symbol. A positive value
       removes a carrier phase that grows from symbol to symbol.
   * - 0x010
     - MODE
     - RW
     - 0x00000045
     - Bits 1:0 FORMAT, bits 3:2 EST_MODE, bits 5:4 SPACING, bit 6 POL_AVG,
       bits 14:8 OFFSET.
   * - 0x014
     - BPS
     - RW
     - 0x00000017
     - Bit 0 PHASES (0: 8, 1: 16), bit 1 SLIDING (0: block, 1: sliding
       window), bits 3:2 WINDOW, bit 4 JOINT.
   * - 0x018
     - LFSR_TAPS
     - RW
     - 0x48000000
     - Bits 31:0, the tap mask T of the pilot LFSRs.
   * - 0x01C
     - SEED_X
     - RW
     - 0x00000001
     - Bits 31:0, the LFSR seed of polarization X.
   * - 0x020
     - SEED_Y
     - RW
     - 0x0000ACE1
     - Bits 31:0, the LFSR seed of polarization Y.
   * - 0x024
     - LOOP
     - RW
     - 0x00000A51
     - Bit 0 ENABLE, bits 7:4 GAIN_P, bits 11:8 GAIN_I. The slope error is
       scaled by 2^-GAIN_P on the proportional path and by 2^-GAIN_I on the
       integral path.
   * - 0x028
     - LOOP_INIT
     - RW
     - 0x00000000
     - Bits 23:0 INCREMENT, the initial increment, two's complement,
       clamped to +/-FMAX when used.
   * - 0x02C
     - LOCK
     - RW
     - 0x00040426
     - Bits 3:0 WIN_LOG2, bits 6:4 ERR_SHIFT, bits 15:8 LOSS_RUN,
       bits 23:16 LOCK_RUN.
   * - 0x030
     - SLIP
     - RW
     - 0x00000020
     - Bits 11:0 PILOT_FLOOR.
   * - 0x040
     - SLIPS_X
     - RO
     - 0x00000000
     - Snapshot of the slip counter of X.
   * - 0x044
     - SLIPS_Y
     - RO
     - 0x00000000
     - Snapshot of the slip counter of Y.
   * - 0x048
     - CORR_X
     - RO
     - 0x00000000
     - Snapshot of the corrected-symbol counter of X.
   * - 0x04C
     - CORR_Y
     - RO
     - 0x00000000
     - Snapshot of the corrected-symbol counter of Y.
   * - 0x050
     - LOSSES
     - RO
     - 0x00000000
     - Snapshot of the lock-loss counter.
   * - 0x054
     - SUPERFRAMES
     - RO
     - 0x00000000
     - Snapshot of the superframe counter.
   * - 0x060
     - PILOT_POWER
     - RO
     - 0x00000000
     - Pilot power of the last closed lock window, saturated to 32 bits.
   * - 0x064
     - ERROR_POWER
     - RO
     - 0x00000000
     - Error power of the last closed lock window, saturated to 32 bits and
       not scaled by ERR_SHIFT.

Field encodings and defaults
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - Field
     - Encoding
     - Reserved
     - Default
   * - FORMAT
     - 0 QPSK, 1 16QAM, 2 64QAM
     - 3 acts as 64QAM
     - 1
   * - EST_MODE
     - 0 pilot only, 1 pilot and BPS, 2 blind BPS with pilot slip correction
     - 3 acts as 2
     - 1
   * - SPACING
     - 0: S = 32, 1: S = 64, 2: S = 128
     - 3 acts as 2
     - 0
   * - OFFSET
     - Pilot offset, used modulo S
     - none
     - 0
   * - POL_AVG
     - 1 averages the pilot estimates of X and Y
     - none
     - 1
   * - PHASES
     - 0: 8, 1: 16 test phases
     - none
     - 1
   * - SLIDING
     - 0 block, 1 sliding window
     - none
     - 1
   * - WINDOW
     - 0: 16, 1: 32, 2: 64 symbols
     - 3 acts as 2
     - 1
   * - JOINT
     - 1 adds the sums of X and Y
     - none
     - 1
   * - LFSR_TAPS
     - Tap mask
     - none
     - 0x48000000
   * - SEED_X
     - Seed
     - none
     - 0x00000001
   * - SEED_Y
     - Seed
     - none
     - 0x0000ACE1
   * - ENABLE
     - 1 runs the loop
     - none
     - 1
   * - GAIN_P
     - Shift 0 to 15
     - none
     - 5
   * - GAIN_I
     - Shift 0 to 15
     - none
     - 10
   * - INCREMENT
     - Initial increment
     - beyond +/-FMAX acts clamped
     - 0
   * - WIN_LOG2
     - Window of 2^WIN_LOG2 pilot positions
     - 0 to 2 act as 3
     - 6
   * - ERR_SHIFT
     - Error power scale
     - none
     - 2
   * - LOSS_RUN
     - Bad windows to leave lock
     - 0 acts as 1
     - 4
   * - LOCK_RUN
     - Good windows to enter lock
     - 0 acts as 1
     - 4
   * - PILOT_FLOOR
     - Minimum pilot magnitude
     - none
     - 32

Reserved encodings are stored, read back and committed as written, and the
datapath treats them as the table states.

Commit
------

The commit request bit is set by a write of 1 to CTRL.COMMIT and reads as
STATUS.COMMIT_PENDING. A superframe-start word accepted at edge E commits
when, after edge E, the request is set and TABLES_READY is 1. The word
carries the shadow set as it stands after edge E, including a write that
completes at E. Its pilot codes and those of every later word up to the next
commit follow the shadow LFSR_TAPS as they stand after E, also where the
taps changed at E. At edge E + 1 the active set takes the values that the
word carries, and every later word carries the active set. The request
clears at E + 1 unless a write of COMMIT completes there too. CTRL.COMMIT,
STATUS.COMMIT_PENDING and the active set therefore change at E + 1. A
superframe start without a request commits nothing. A commit always
restarts context at its word.

TABLES_READY covers the start-up after a reset only. With e the last edge at
which the register file took its reset or ``rst_n`` was sampled low,
TABLES_READY reads 0 after edges e to e + 3 and 1 from edge e + 4 on, at
every LANES. Writes to LFSR_TAPS and to the other mode registers do not
affect it, so no write delays a commit. After a datapath reset no word
accepted at edges e + 1 to e + 3 commits, and a superframe start there
leaves a pending request pending.

The jump tables for the shadow taps are formed from the transfer that is on
the bus in the cycle before the edge at which an LFSR_TAPS write completes,
which the APB4 protocol holds stable. A master outside the protocol can
therefore give a word that commits at that edge the tables of other taps
(see APB4 protocol).

Requests that meet
------------------

In the table, E is the edge that accepts a superframe-start word, and a
commit at E is one taken by the word accepted there.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Write to a mode register completing at E, and a commit at E
     - The word and the active set take the written value.
   * - Write to a mode register completing at E + 1, after a commit at E
     - The active set takes the value from before the write, which the
       word carries, and the write lands in the shadow set.
   * - Write to any mode register, LFSR_TAPS included, at E or earlier
       while a request is pending
     - The commit is not delayed.
   * - Write to LFSR_TAPS completing at E + 1, after a commit at E
     - The word and the later words of its set keep the taps from before
       the write, and the written taps take effect at the next commit.
   * - Read completing at E + 1, after a commit at E
     - The read returns the value from before the edge, so CTRL.COMMIT and
       STATUS.COMMIT_PENDING still read 1. The mode registers read the
       shadow set, which a commit does not change.
   * - Write of COMMIT completing at E, no request pending before
     - The request is set after E, so the word commits if TABLES_READY is 1
       after E, and the request then clears at E + 1.
   * - Write of COMMIT completing at E + 1, after a commit at E
     - The commit is taken and the request stays set, so the set is
       committed again at the next superframe start.
   * - ``rst_n`` sampled low at E, a request pending
     - The reset wins, so the word is not accepted and nothing is
       committed. The active set takes the defaults and the request stays
       pending.
   * - ``rst_n`` sampled low at E + 1, after the word at E met a pending
       request with TABLES_READY at 1
     - The word is discarded, so nothing is committed. The active set takes
       the defaults, the request stays pending and the superframe counter
       counts the word.
   * - Write of COMMIT and ``rst_n`` asserted
     - The request is set.
   * - Word accepted at t, and ``rst_n`` sampled low at t + 1
     - The reset wins, so FREQ reads 0 after t + 1 and the increment of the
       word never shows.
   * - SNAPSHOT and a counter increment
     - The snapshot receives the value before the increment, and the
       counter keeps the increment.
   * - CLEAR and a counter increment
     - The counter becomes 0 and the increment is lost.
   * - SNAPSHOT and CLEAR in one write
     - The snapshot receives the values before the clear, and the counters
       become 0.
   * - ``presetn`` and any APB transfer
     - A transfer that completes at the first edge at which ``presetn`` is
       sampled low acts in full, and the register file takes its reset at
       the next edge. ``pready`` is low at every edge at which the register
       file takes its reset, so no transfer completes there.
   * - ``presetn`` sampled low at E - 1, so that the register file takes its
       reset at E
     - The request is clear and the shadow set holds its defaults after E,
       so the word does not commit.
   * - ``presetn`` first sampled low at E, a request pending
     - The word commits if TABLES_READY is 1 after E, and carries the shadow
       set as it stands after E. At E + 1 the active set takes that set,
       and the register file takes its reset, so the shadow set holds its
       defaults and the request is clear.
   * - ``presetn`` first sampled low at E + 1, after a commit at E
     - The commit completes at E + 1, and the register file takes its reset
       at E + 2.
   * - Register file reset and a counter increment or a closed lock window
       at the same edge
     - The reset wins, so the counters, their snapshot, PILOT_POWER and
       ERROR_POWER become 0 and the increment or the powers of the window
       are lost. STATUS.LOCK takes the state after the window, and
       STATUS.FRAMED is set by a superframe start at that edge.
   * - ``rst_n`` and ``presetn``
     - Each reset has its own effect. The active set takes its defaults at
       once and the shadow set one edge later. After that no request is
       pending, and no word is accepted while ``rst_n`` is low.

Counters
--------

The register effects of a word (the slip, corrected-symbol and lock-loss
counters, STATUS.LOCK, PILOT_POWER and ERROR_POWER) take place at the edge
LATENCY + 4 clocks after the edge that accepted it. An edge at which ``rst_n`` is sampled low discards every effect
due at that edge or later, also for words that have already left the output,
so no effect of a word accepted before a datapath reset takes place after it.
STATUS.LOCK therefore reads 0 from the cycle after that edge until words
accepted after the reset bring the state machine back into lock, and the
reset itself is not counted as a lock loss.

STATUS.FRAMED is set at the edge that accepts a superframe-start word, and the
superframe counter counts the word at the next edge, also when ``rst_n`` is
sampled low there. FREQ takes the increment of each accepted word at the edge
after the one that accepts it. An edge at which ``rst_n`` is sampled low sets
FREQ to 0 and wins over an increment due at that edge. A read that completes
at edge X therefore returns the increment of the last word accepted at edge
X - 2 or earlier, or 0 if ``rst_n`` was sampled low at a later edge before X.

The live counters are 32 bits and saturate at 0xFFFFFFFF. Slips and corrected
symbols count per polarization, and only for words with the lock flag set.
The lock-loss counter counts transitions out of lock, and the superframe
counter counts accepted superframe-start words. The counters are readable
only through their snapshot registers.

A closed window loads PILOT_POWER and ERROR_POWER at the same edge, but they
are read in two transfers, so a window can close between the two reads.

SNR estimate
------------

PILOT_POWER sums oI^2 + oQ^2 and ERROR_POWER sums (oI - pI)^2 + (oQ - pQ)^2
over the pilots of both polarizations in the last closed lock window, where o
is the output symbol and p the known pilot, both at the scale of the 8-bit
output (pilot components of +/-36). The pilot power includes the noise,
because it is taken from the received symbols, so the noise is subtracted to
obtain the signal. The SNR at the pilot symbols is estimated as::

    SNR = (PILOT_POWER - ERROR_POWER) / ERROR_POWER

Both sums run over the same pilots, so the pilot count cancels and WIN_LOG2
does not enter. A window is bad for the lock state machine when this estimate
is below 2^ERR_SHIFT - 1. The error power also contains the residual phase
error, the rounding of the output to 8 bits and any gain error of the input
against the pilot amplitude, so the estimate reads low when these are not
small against the noise. It is not defined when ERROR_POWER is 0, when
ERROR_POWER is not below PILOT_POWER or when either register is saturated.
Neither sum can reach 2^32 at the largest window (WIN_LOG2 = 15), where the
pilot power is at most 2^31 and the error power about 3.53e9, so the
saturation does not act in operation and is not tested.
The pilot symbols have the power 2592, so a payload of mean symbol power Es
at the same scale has the SNR estimate times Es / 2592.
