Physical design
===============

The block is synthesized, timed and placed with the OpenROAD flow scripts on
the ASAP7 PDK. Every run reads the one flow configuration (``syn/config.mk``)
and the one constraint file (``syn/constraint.sdc``), and only the top module
and the lane count change between runs. The full-size block is too large for
one run, so synthesis and layout are done unit by unit.

Flow settings
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - slang
     - The RTL uses interfaces, packages and structures.
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Without it Yosys maps adders to slow ripple chains.
   * - ``ADDER_MAP_FILE``
     - empty
     - Adders are left to the flow's own carry-lookahead map.
   * - ``SYNTH_HIERARCHICAL``
     - 1
     - Keeps the 16-lane group modules as separate blocks.
   * - ``SYNTH_SLANG_ARGS``
     - ``--disable-instance-caching=false``
     - Instances with the same module and parameters share one elaborated
       body, so a group module is mapped once and not once per group.
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 5120
     - The quarter-wave sine table of ``trg_sincos`` is inferred as a
       512 x 10 read-only memory and maps to logic. No RAM is inferred.
   * - ``CORNER``, ``CORNERS``
     - WC, then WC and BC
     - Synthesis and setup timing at the slow corner, hold at both.

The constraint file defines one clock of 1706.7 ps (585.9375 MHz). Data
inputs and outputs have a maximum delay of 20 % and a minimum delay of 5 % of
the period. The resets ``rst_n`` and ``presetn`` are false paths because they
are not buffered before placement. ``make pnr`` reads the same constraint
file, so they stay false paths after placement and clock tree synthesis, and
every timing figure in this chapter covers data pins only.

Both resets are synchronous. Every register that ``rst_n`` resets samples it
at the rising edge of ``clk``, and it also enters the next-state logic of some
registers in ``trg_csr`` (the commit, the counters and the power registers).
``presetn`` reaches one register, which drives ``pready`` and resets the
register file of ``trg_csr`` one edge later. The design therefore assumes
that the system drives each reset from a register clocked by ``clk`` and
asserts and releases it synchronously, and that the reset net with its buffer
tree meets setup and hold at every register like a data input. A change of
``rst_n`` close to an edge can be taken by some registers and missed by
others, which splits its effect across two cycles. ``rst_n`` reaches
registers in every unit, so at LANES = 256 its tree must be built and timed
when the block is integrated.

Unit wrappers
-------------

A unit with interface ports cannot be the top of a flow run. Each unit is
therefore wrapped by ``trg_<unit>_flat`` in ``syn/wrap/``, which has one flat
input bus and one flat output bus, both registered, and connects them to the
unit's interfaces field by field. Every path into and out of the unit then
starts or ends at a register, so the unit's timing is complete without
input and output delays, at any lane count. The widths of the buses come
from ``trg_flat_pkg``. Before each run ``make synth`` elaborates the wrapper
with slang and stops when a bus width does not match its fields.

Every signal that passes from one unit to another leaves its unit from a
register, apart from the two named below. A path between two units is then
timed in two parts: the run of the sending unit ends at the register of the
signal, and the run of the receiving unit starts at the wrapper register that
stands for it, so together the unit runs time every such path. The signals
that pass between units are these:

.. list-table::
   :header-rows: 1
   :widths: 16 20 22 42

   * - Interface
     - From
     - To
     - Signals
   * - ``trg_cfg_if``
     - trg_csr
     - trg_ingress
     - Active set and seeds, shadow set with seeds, shadow taps as they
       will stand after the next edge, commit request
   * - ``trg_cfg_if``
     - trg_ingress
     - trg_csr
     - Superframe flag of the word in the input register, TABLES_READY
   * - ``trg_cfg_if``
     - trg_csr
     - trg_fo_track
     - Reinitialization
   * - ``trg_nco_if``
     - trg_ingress
     - trg_fo_track
     - Valid bit and sequence number of the word in the input register
   * - ``trg_nco_if``
     - trg_fo_track
     - trg_ingress, trg_interp
     - Lane phases
   * - ``trg_stat_if``
     - trg_ingress, trg_fo_track
     - trg_csr
     - FRAMED flag, FREQ increment
   * - ``trg_stat_if``
     - trg_slip, trg_comp
     - trg_csr
     - Slip records, power records, lock flag lookup
   * - ``trg_stat_if``
     - trg_csr
     - trg_comp
     - Lock flag
   * - ``trg_pilot_if``
     - trg_ingress
     - trg_pilot_est
     - Pilot slots of the word, and their codes one clock later
   * - ``trg_est_if``
     - trg_pilot_est
     - trg_interp, trg_fo_track
     - Estimates, slope error
   * - ``trg_word_if``
     - trg_ingress, trg_interp, trg_bps
     - trg_interp, trg_bps, trg_slip, trg_comp
     - Raw, coarse and fine words
   * - ``trg_fine_if``
     - trg_bps
     - trg_slip, trg_comp
     - Fine index and pilot quadrants
   * - ``trg_quad_if``
     - trg_slip
     - trg_comp
     - Quadrant and slip flags

Two signals are formed by logic after the last register of their unit.
``cut_after`` of ``trg_pilot_if`` is formed in trg_ingress from the word in
its input register and its commit decision, but trg_pilot_est does not use
it, so no path starts from it. ``est_valid`` of ``trg_est_if`` is the AND of
two registers of trg_pilot_est, and the run of trg_interp leaves the delay of
that one gate out. The APB outputs of trg_csr leave the block, not a unit, and
are described under APB read path.

Cell counts and areas below count the cells inside the unit only. The
wrapper registers are excluded. Cells per lane are the unit cells divided by
the lane count, and a lane carries one symbol of each polarization.

Synthesis and timing
--------------------

``make synth`` runs the flow's synthesis step for each unit and then a
static timing analysis of the synthesized netlist at the slow corner, before
placement. The units run at LANES = 256 (``SYN_LANES``), so that logic that
spans the whole word is timed at its full depth. ``trg_bps`` runs at
``SYN_BPS_LANES``, which is 16 by default because the full-size unit is too
large to be timed in memory (see Not run below). ``trg_csr`` has no lane
count. One unit is run with, for example,
``make synth SYN_UNITS=trg_pilot_est``. A reduced lane count times the same
register-to-register stages as the full-size unit, but logic that spans the
word (prefix scans, carries across 16-lane groups, selection among estimate
intervals) is shallower than at LANES = 256.

Synthesis keeps the hierarchy (``SYNTH_HIERARCHICAL``). Every group module
has one parameter set within its unit, so it is synthesized once and all its
instances share the netlist. A value that differs between the groups of a
unit arrives on a port, such as the group index of ``trg_fo_lanes``, which
sets the lane offset of the group's NCO phases. Without instance caching the
slang front end copies the module body for every instance, so the groups of a
unit would each be mapped on their own. With caching on, the flattened
netlists of trg_ingress, trg_pilot_est and trg_fo_track (LANES = 64),
trg_slip (LANES = 16) and trg_csr were proven equivalent by Yosys
(``equiv_induct``) to those read without it.

At full size the flow's default ABC script takes hours per unit, because
every kept module is mapped with several rounds of delay optimization.
``make synth`` therefore maps with the flow's area script
(``ABC_AREA = 1``) and keeps only modules above 2,000 gate equivalents
(``SYNTH_MINIMUM_KEEP_SIZE``). Smaller modules are mapped inside their
parent. Both are set in ``SYN_FLOW_ARGS`` and can be cleared for a run with
the flow's defaults. Cell counts and slack differ between the two scripts in
both directions.

The keep size must stay below the size of one ``trg_sincos``, so that each
sine table is kept and mapped by an ABC run of its own. Tables mapped inside
their ``trg_interp`` group take the synthesis step of that unit past 3.5 GB
at LANES = 16, against 2.2 GB with each table kept.

The timing step reads the constraints as the synthesis step writes them back,
with one input delay for every input bit. OpenSTA keeps a search tag for each
input delay and hashes these tags alike, so the arrival search grows with the
square of the number of constrained inputs. On the netlist of
``trg_bps_window`` at LANES = 256, which has 53,321 inputs, the search with every
input constrained had not ended after 50 minutes. The timing step therefore turns
the input delays into path delays from the ports, grouped by value: a
``set_max_delay`` of the period less the maximum input delay and a
``set_min_delay`` of the negated minimum input delay. With one clock and
rising-edge registers the required times do not change, and the search of
that netlist takes 14 s. The reports and figures of trg_csr and of
trg_fo_track at LANES = 256 are identical with either form. An input path is
reported from its port without a launching clock, against a ``max_delay`` or
``min_delay`` required time.

The results go to ``$(BUILD)/syn``:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File
     - Content
   * - ``summary.txt``
     - Cells, cells per lane, area, worst setup slack, total negative slack,
       wall time of the synthesis and timing steps and their larger peak
       memory per unit, then the start and end registers of each unit's
       worst path, and for trg_csr the APB read path
   * - ``<unit>/paths.rpt``
     - The ten worst setup paths of the unit, in full
   * - ``<unit>/endpoints.rpt``
     - The same ten paths, one line each
   * - ``trg_csr/apb_read.rpt``
     - The APB read paths of least setup and least hold slack at WC and BC,
       in full
   * - ``<unit>/sta.txt``
     - The figures that ``summary.txt`` is made from
   * - ``<unit>/synth_time.txt``, ``<unit>/sta_time.txt``
     - Wall time and peak resident memory of the synthesis and the timing
       step, from ``/usr/bin/time -v``

The target fails when a unit's synthesis or timing fails, or when a figure,
the path report or a time record of the unit is missing or cannot be parsed.
The time records are taken inside ``SYN_LAUNCH``, so a wait for a lock is
not counted.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Variable
     - Use
   * - ``SYN_UNITS``
     - Units to run, all by default
   * - ``SYN_LANES``, ``SYN_BPS_LANES``
     - Lane counts, 256 and 16 by default
   * - ``SYN_CORES``
     - Threads for each flow run
   * - ``SYN_LAUNCH``
     - Command prefix for each flow run, for example a lock
   * - ``SYN_FLOW_ARGS``
     - Extra flow variables for ``make synth``

Synthesis results at LANES = 256
--------------------------------

Each row names the command that measured it, run from a clean build folder
with the default ``SYN_FLOW_ARGS``. Slack is the worst setup slack at the slow
corner before placement. Wall time is that of the synthesis and the timing
step together, and peak memory the larger of the two. The trg_interp row
ran with ``SYN_CORES=6`` beside other work, trg_comp and trg_slip with
``SYN_CORES=4`` beside simulations, trg_pilot_est with ``SYN_CORES=2``
beside layouts and simulations, trg_fo_track
with ``SYN_CORES=6`` beside the gate-level run, and trg_ingress and trg_csr
with ``SYN_CORES=4`` in one run of ``make synth SYN_UNITS="trg_ingress
trg_csr"``, which took 5 min 9 s. trg_pilot_est grew by its 16 pilot phase
extractions, which trg_slip reads.

.. list-table::
   :header-rows: 1
   :widths: 14 9 8 9 8 8 9 35

   * - Unit
     - Cells
     - Cells per lane
     - Area (um2)
     - Slack (ps)
     - Wall time
     - Peak memory
     - Measured by
   * - trg_ingress
     - 180,493
     - 705
     - 43,532
     - 273.4
     - 0:04:28
     - 1,119 MB
     - ``make synth SYN_UNITS=trg_ingress``
   * - trg_pilot_est
     - 286,321
     - 1,118
     - 33,191
     - 651.7
     - 0:03:55
     - 1,379 MB
     - ``make synth SYN_UNITS=trg_pilot_est``
   * - trg_fo_track
     - 154,071
     - 602
     - 20,889
     - 797.3
     - 0:01:01
     - 917 MB
     - ``make synth SYN_UNITS=trg_fo_track``
   * - trg_interp
     - 3,651,203
     - 14,263
     - 396,160
     - 542.1
     - 0:13:08
     - 14,516 MB
     - ``make synth SYN_UNITS=trg_interp``
   * - trg_bps
     - not run
     -
     -
     -
     -
     -
     - ``make synth SYN_UNITS=trg_bps SYN_BPS_LANES=256``
   * - trg_slip
     - 558,296
     - 2,181
     - 64,590
     - 202.7
     - 0:07:36
     - 2,496 MB
     - ``make synth SYN_UNITS=trg_slip``
   * - trg_comp
     - 2,379,640
     - 9,295
     - 264,834
     - 444.7
     - 0:09:51
     - 9,187 MB
     - ``make synth SYN_UNITS=trg_comp``
   * - trg_csr
     - 9,061
     - ``-``
     - 1,233
     - 816.9
     - 0:00:37
     - 383 MB
     - ``make synth SYN_UNITS=trg_csr``

Every unit is synthesized and timed on its own, so the command of a row
gives the same figures. The trg_slip row is of commit 45aded0. At
LANES = 256 the look-ahead is one word, so the early pilot gather of
trg_slip_decide in this RTL leaves the gather of that word on the decision
clock as before, and the unit has not been synthesized again at that size. trg_comp meets the clock with about 4,650 cells per
lane and polarization. Total negative slack is zero in every unit. The worst
paths are these:

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - Unit
     - Start
     - End
   * - trg_ingress
     - ``sof_s1``, the superframe flag of the word in the input register
     - ``pilots.sin_theta``, through the commit of the word, the slot
       selection over the word and the sine table
   * - trg_pilot_est
     - ``wrap_down_q`` (``trg_pilot_est_slope``)
     - ``slope_err``, through the wrap count over all 16 estimates
   * - trg_fo_track
     - ``in_q``
     - ``pending`` (``trg_fo_loop``)
   * - trg_interp
     - ``span_diff_q``, the registered interval difference
     - ``phase`` of the first group, through the interpolation product
   * - trg_comp
     - ``u_hold``, the coarse delay line of the first group
     - ``prod_sin`` of that group, through the product RS (ci + cq)
   * - trg_slip
     - ``u_open_hold``, the held largest step of the open segment
     - ``idx_out`` of a group of Y, through the late test, the residuals
       and the angle rule
   * - trg_csr
     - ``close_shift`` (``trg_csr_lock``)
     - ``live`` (``trg_csr``), the counters

In trg_fo_track the 16 groups of ``trg_fo_lanes`` share one mapped module,
and no lane NCO path is among the ten worst. In trg_pilot_est the 16 pilot
products and the 32 CORDIC instances (16 for the pair estimates and 16 for
the pilot phases) share one mapped module each.

Apart from trg_interp and trg_comp at LANES = 4, the lane count of their
layout (below), no run of ``make synth`` at a reduced lane count is given.

APB read path
-------------

The read path of trg_csr is combinational. ``prdata`` follows ``paddr``,
``psel`` and ``pwrite`` in the same cycle, and ``pslverr`` follows these and
``penable``. The unit wrapper registers these ports, so ``make synth``
times the path between wrapper registers and reports it on its own. The
delay is taken from the output of the launching register to the input of the
capturing register. It leaves out their clock-to-output delay and setup
time, which outside the block belong to the input and output delays. The
figures are taken before placement and include no wire delay.

.. list-table::
   :header-rows: 1
   :widths: 12 18 18 52

   * - Corner
     - Longest (ps)
     - Shortest (ps)
     - Measured by
   * - WC
     - 362.6
     - 62.4
     - ``make synth SYN_UNITS=trg_csr``
   * - BC
     - 180.5
     - 30.7
     - ``make synth SYN_UNITS=trg_csr``

The longest path at WC ends at ``prdata[18]``.

The constraint file has no budget of its own for the APB ports. They take
the delays of every data port, a maximum of 341.3 ps and a minimum of
85.3 ps. A path from an APB input to an APB output therefore has
1706.7 - 341.3 - 341.3 = 1024.0 ps, of which the longest read path takes
362.6 ps at WC, leaving 661.4 ps. Both minimum delays are positive, so the
hold requirement at an APB output is met by a path of any delay.

Unit structure
--------------

trg_interp
~~~~~~~~~~

Every ``trg_interp_group`` instance has the same parameters. The first lane
of a group is a port, driven with a constant by ``trg_interp``, so one
group definition serves all 16 instances at LANES = 256.

The unit holds LOOK words of look-ahead (one word at LANES = 256) and
takes 5 + LOOK clocks in every mode.

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Stage
     - Registers at the end
     - Logic
   * - 1 to LOOK
     - Look-ahead words, and in stage LOOK the grid positions of the next
       word to be processed (``target``)
     - Grid positions from the spacing and the grid offset
   * - LOOK + 1
     - Interval ends and differences (``span_base_q``, ``span_diff_q``) in
       ``trg_interp``, and in each group its two interval selections and
       the lane fractions
     - Match of every estimate position in the look-ahead against the grid,
       left and right carries over the grid points, difference of the ends
   * - LOOK + 2
     - Lane phases
     - Broadcast of the intervals to the groups, interval selection,
       interpolation product, NCO phase add
   * - LOOK + 3
     - Cosine and sine
     - Quarter-wave table
   * - LOOK + 4
     - Derotation products
     - Three products per symbol
   * - LOOK + 5
     - Coarse symbols
     - Sums, rounding and saturation

The intervals are registered before they fan out to the groups, because at
LANES = 256 that broadcast crosses the whole word. Each group registers a
one-hot selection of its two intervals in stage LOOK + 1, from the grid
offset alone, and applies it after the broadcast. The coarse symbols are
the same as with the selection ahead of the register.

The group derotates with three products per symbol instead of four::

   iC + qS = i (C - S) + S (i + q)
   qC - iS = i (C - S) + C (q - i)

The identity is exact in integers, and every product stays inside 19 bits,
so the coarse symbols do not change. The multipliers are built at the width
of their operands:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Product
     - Operands (bits)
     - Result (bits)
     - Per group
   * - Interpolation, fraction times estimate difference
     - 8 x 12
     - 19
     - 32
   * - i (C - S)
     - 8 x 12
     - 19
     - 32
   * - S (i + q) and C (q - i)
     - 9 x 11
     - 19
     - 64

These widths and counts are those of the ``$mul`` cells in a Yosys netlist
of ``trg_interp_group`` at LANES = 16, read with ``read_slang`` and taken
through the coarse script and ``wreduce``. No make target runs this check.

At LANES = 256 (results table above) the worst path runs from the
registered interval difference (``span_diff_q``) into the interpolation of
the first group, so the estimate position match and the interval selection
in front of that register are not among the worst paths. Synthesis took
8 min 30 s and the timing step 4 min 38 s.

Each grid point of the match is an OR over every look-ahead slot, written as
a reduction so that it maps to a tree and not to a chain of one gate per
slot. The visibility of the look-ahead words, which ends at the first word
with a gap after it, is a parallel prefix AND over the gap flags, with
log2(LOOK) levels (six at LANES = 4, where LOOK is 64). At LANES = 256 the
prefix has no level and the visibility of the one look-ahead word is its
inverted gap flag, which is the same logic that the figures above were
measured on. The unit has not been synthesized at LANES = 256 with the
prefix.

.. list-table::
   :header-rows: 1
   :widths: 8 10 10 10 10 10 10 32

   * - Lanes
     - Cells
     - Cells per lane
     - Area (um2)
     - Slack (ps)
     - TNS (ps)
     - Wall time
     - Measured by
   * - 4
     - 93,335
     - 23,334
     - 16,409
     - 556.5
     - 0.0
     - 0:05:09
     - ``make synth SYN_UNITS=trg_interp SYN_LANES=4``

The unit meets the clock at LANES = 4, the lane count that ``make pnr``
uses. Its worst path runs from the symbol delay of the first group
(``u_sym_delay``) into the cosine product of that group (``prod_cos``).
Synthesis took 4 min 39 s and the timing step 30 s, and the run peaked at
645 MB with ``SYN_CORES=2``.

trg_comp
~~~~~~~~

``trg_comp_group`` uses the same three-product form for the fine
derotation, with the table index selecting RC, RS and RC - RS. The 32-entry
difference is a function of the 5-bit index and maps to a small table. The
multipliers are 10 x 11 bits for ci (RC - RS) and 11 x 11 bits for
RS (ci + cq) and RC (cq - ci), and each product fits the 20-bit sum. The
same Yosys check on ``trg_comp_group`` (GROUP = 16) finds 16 multipliers of
10 x 11 bits and 32 of 11 x 11 bits, each with a 20-bit result.

The coarse symbols wait in a delay line for the index and quadrant that
trg_slip delivers. The table lookup and the three products take one stage,
and the sums, reduced to what the rounding needs, take the next. For a sum
x = 2048 h + l, with 0 <= l < 2048, the rounded value is h when l is below
1024 and h + 1 otherwise, and the rounded negation is -h - 1 when l is above
1024 and -h otherwise. The reduced sum therefore carries h (9 bits) and the
two comparisons of l, 11 bits per component instead of 20, and the final
rounding after the quadrant is a 10-bit addition.

At LANES = 256 the unit is in the results table above, with its worst path
from the coarse delay line of the first group to ``prod_sin``. At
LANES = 4:

.. list-table::
   :header-rows: 1
   :widths: 8 10 10 10 10 10 10 32

   * - Lanes
     - Cells
     - Cells per lane
     - Area (um2)
     - Slack (ps)
     - TNS (ps)
     - Wall time
     - Measured by
   * - 4
     - 59,769
     - 14,942
     - 11,343
     - 472.1
     - 0.0
     - 0:01:07
     - ``make synth SYN_UNITS=trg_comp SYN_LANES=4``

Its worst path runs from the coarse delay line of the first group
(``u_hold``) through the product RC (cq - ci) to ``prod_cos``. The run
peaked at 512 MB with ``SYN_CORES=2``.

trg_slip
~~~~~~~~

The lane logic of trg_slip is built from three 16-lane group modules:
``trg_slip_step`` (the quarter-turn steps and unwrapped steps of the fine
index and their scans within the group), ``trg_slip_scan`` (those scans
joined with the carries from the other groups) and ``trg_slip_quad`` (the
quarter turns of each lane nearest to the references before and from the
largest step, the quadrant, the angle rule and the rotation index, and the counts of the lanes of each offset on
either side of the group's pilot). Every instance of a group module has the
same parameters, so synthesis with ``SYNTH_HIERARCHICAL`` maps each group
module once at any lane count.

The logic that spans the word is in ``trg_slip`` and in its word modules
``trg_slip_carry`` (carries across the groups), ``trg_slip_pilot`` (count
and fine index of each pilot, and the lead of each word) and
``trg_slip_decide`` (usable pilots, references and pilot offsets). The pilot
phases enter from the estimate interface and are delayed inside trg_slip to
the word they belong to. No clock holds both a reduction across the groups
and a scan across the lanes of a group.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Stage
     - Registers at the end
     - Logic that spans the word at LANES = 256
   * - 1
     - Scans within each group (``turn``, ``peak``, ``tail``), pilot ranks,
       pass flags and word fields (``head``), the fine index
     - Rank of each group's pilot, a prefix count over the 16 groups
   * - 2
     - Carries of each group and the lane steps (``scan_*``), pilot views
       (``view_pipe``), count context
     - Carries across the 16 groups (four levels of the prefix), the count
       and fine index of each pilot, and the lead as a four-level maximum
       over the groups
   * - 3
     - Lane counts and places against the largest step, open-segment context
     - None
   * - 4 to 1 + LOOK
     - Look-ahead views and lane results, and at stage 1 + LOOK the
       pilots of the look-ahead words after the next one, gathered a clock
       early (below LANES = 256 only)
     - None at LANES = 256. Below it, the gather of those pilots in stream
       order, which at LANES = 16 spans 15 words
   * - 2 + LOOK
     - Nearest quarter turns and reference flag of every lane, pilot offsets,
       the group parts for the count stage, pilot context
     - Usable pilots over the word, two pilots before it and three after
       it, references of the segments, the fan-out to the 16 quadrant groups
   * - 3 + LOOK
     - Quadrants and rotation indices, slip flags and counts
     - The angle rule, which compares the residuals of both polarizations
       of a lane, whether the segment open at the end of the word has its largest step
       in a later word, offset counts of every group part, their sum over the
       groups and the counts per offset of the segment open at the end of the
       word

The decision of a word reads the view of the newest look-ahead word at stage
2, straight from the registered word fields, because it needs only the pilot
count, phases and pass flags of that word. The lead of that word, which
places the largest step of a segment that spans words, is registered in its
view and read one stage later by the count stage. The corrected symbols need
the offset of every lane and are counted in that stage too, while the
quadrants wait one register. LOOK is one word at LANES = 256, where stage
3 + LOOK is stage 4.

trg_bps
-------

The area budget of trg_bps is counted per lane-phase, the cells of the unit
over 2 x LANES x 16 (8,192 lane-phases at LANES = 256). It is about 200
cells, with a ceiling of 400.

The unit is built from three 16-lane group modules in generate loops:
``trg_bps_group`` (rotation, slicer error, squared distance and the sums
along the group, for both polarizations), ``trg_bps_window`` (window and
block sums of one group) and ``trg_bps_pick`` (argmin and fine index). The
glue in ``trg_bps`` holds the symbols and the word, the context groups of
the previous word and the pilot quadrant selection. Each group module has
plain ports, exactly one parameter set per lane count, and no hierarchical
reference into it, so synthesis maps it once.

Two choices keep the per-lane-phase logic down:

- The slicer error (two 4-bit magnitudes) is registered in place of the
  rotated symbol (two 9-bit values). The error is formed from the low bits
  of the rotated value inside the outer levels and needs a subtraction only
  in the outer bands, and the rounding constant is added once per column
  pair. The signs for the pilot quadrant are taken from the rotated value
  and registered in the group.
- Look-ahead is held on the symbols instead of on the sums. Only the
  leading groups that a window of the previous word reaches (two groups
  at LANES = 64 and above) are searched as the word arrives, and their sums
  wait one word in registers. The other groups are searched from the coarse
  symbols tapped from the word delay line, which the unit holds anyway. At
  LANES = 32 and below every group is reached by a window of an earlier
  word, so all groups are searched on arrival.

The sums are sized for the longest window (16 bits for 64 symbols of joint
distances, 14 bits along a group). The widths of the search itself
(``BPS_RED_W``, ``BPS_COEF_SHIFT``, ``BPS_ERR_MAX``) are fixed by the
bit-true model.

The sums before each lane of a group take one stage. The 16 lanes are taken
in four blocks of four, and a carry-save chain runs along each block, seeded
with the carry-save sum of the blocks below it. Small trees form these seeds
beside the chains, and every lane resolves its tap with one carry-propagate
add. The group total, the deepest sum, passes nine carry-save rows, where a
single chain along the group passes fifteen. The rows are written at 16
bits, and synthesis removes the bits above the 14 that are kept. In the
coarse netlist of ``trg_bps_group`` the widest adders, carry-save gates and
registers of the sums are 14 bits wide.

Runs of single modules
~~~~~~~~~~~~~~~~~~~~~~

The modules of trg_bps can be read alone with the LANES = 256 parameters and
taken through the coarse script of Yosys. No make target runs this. The call
is ``yosys -p "read_slang -f rtl/trg_top.f --top <module> -G ...; synth -top
<module> -flatten -run :fine"``, and cell counts come from the same call
continued with ``synth -run fine:``, ``dfflibmap`` and ``abc`` against the
slow-corner RVT libraries of the platform. The wall times below were taken at
a machine load of 13 to 25 on 8 cores and are four to five times the CPU
times.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Module (run)
     - Wall time
     - CPU time
     - Peak memory
     - Cells
   * - trg_bps_lane (mapped)
     - 42 s
     - 8.4 s
     - 177 MB
     - 6,255
   * - trg_bps_pick (coarse script)
     - 11 s
     - 4.6 s
     - 84 MB
     - ``-``
   * - trg_bps_window (coarse script)
     - 4 min 54 s
     - 62 s
     - 570 MB
     - ``-``
   * - trg_bps_window (mapped)
     - 4 min 51 s
     - 154 s
     - 761 MB
     - 140,034

The lane has 144 flip-flops for 16 lane-phases and maps to 391 cells per
lane-phase. The look-ahead on the symbols removes the held sums of 14 of the
16 groups at LANES = 256, 14 bits per lane-phase, which is about 12
flip-flops per lane-phase (a count from the RTL). The window module maps to
274 cells per lane-phase, mostly the two carry-save rows and the
carry-propagate add of every window sum and the selection of the run taps.
The lane alone is about twice the budget, so the budget is not met with the
widths of the model (known issue).

The glue of the unit is mapped by ``make synth-bps-glue
SYN_LANES=<lanes>``. It reads ``trg_bps`` with ``--keep-hierarchy`` and the
three group modules as black boxes (``--blackboxed-module``) and takes the
rest through the same plain Yosys script, so the delay lines of the unit are
counted and the wrapper registers are not. It prints the mapped cells,
flip-flops, area, cells per lane-phase, wall time and peak memory, and fails
when Yosys fails or a report is missing. Results go to
``$(BUILD)/syn/trg_bps_glue_l<lanes>``.

.. list-table::
   :header-rows: 1

   * - Lanes
     - Cells
     - Flip-flops
     - Area (um2)
     - Cells per lane-phase
     - Wall time
     - Peak memory
   * - 16
     - 132,653
     - 46,923
     - 23,118
     - 259
     - 0:02:02
     - 550 MB
   * - 64
     - 130,063
     - 53,444
     - 24,624
     - 64
     - 0:03:10
     - 714 MB
   * - 128
     - 152,510
     - 75,432
     - 32,674
     - 37
     - 0:07:53
     - 1,154 MB
   * - 256
     - 197,510
     - 119,456
     - 48,798
     - 24
     - 0:38:41
     - 1,612 MB

The rows at 16, 64 and 128 lanes were measured by the target, the row at
256 by the same Yosys commands run outside make under a 4 GB memory limit.
At LANES = 16 every group is a leading group, and the sums of three
look-ahead words are held with their gating for visibility and restart.
From LANES = 64 on the held sums shrink to two leading groups and two
context groups per word, and the glue is dominated by the delay lines of
the word. At LANES = 256 three in five of its cells are flip-flops (about
15 per lane-phase, 89 % of the area). With the glue the unit comes to about
1,528 cells per lane-phase, the glue mapped by plain Yosys and the group
modules by the flow.

The wall time grows much faster than the glue. The coarse script takes 2 to
4 minutes at LANES = 64 and 128 and 29 minutes at 256, where every pass over
the flattened glue (1.8 million wire bits) is 8 to 12 times slower than at
128 for less than twice the logic.

Each group module has a registered wrapper of its own
(``trg_bps_group_flat``, ``trg_bps_window_flat`` and ``trg_bps_pick_flat``),
so ``make synth SYN_UNITS="trg_bps_group trg_bps_window trg_bps_pick"
SYN_LANES=256`` maps and times the three modules at their LANES = 256
parameters with every boundary registered. Timed this way the window path
misses the gating of the glue in front of it, one AND gate per bit, and
the wire from the context and look-ahead registers, which at LANES = 256
spans up to three groups.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Cells per lane-phase
     - Area (um2)
     - Slack (ps)
     - Wall time
     - Peak memory
     - Measured by
   * - trg_bps_pick
     - 74,682
     - 146
     - 9,854
     - 881.6
     - 0:01:39
     - 661 MB
     - ``make synth SYN_UNITS=trg_bps_pick``
   * - trg_bps_group
     - 396,603
     - 775
     - 44,795
     - 245.4
     - 0:05:19
     - 1,968 MB
     - ``make synth SYN_UNITS=trg_bps_group``
   * - trg_bps_window
     - 298,687
     - 583
     - 29,501
     - 193.1
     - 0:16:59
     - 7,097 MB
     - ``make synth SYN_UNITS=trg_bps_window``

Through the flow the three modules come to 775 + 583 + 146 = 1,504 cells per
lane-phase at LANES = 256 before the glue. The group row was measured with
the slicer error argument of trg_bps_lane as the plain signed vector of this
RTL (see Gate-level simulation in the verification chapter). The window and
argmin modules do not contain the lane.

The window row was synthesized with ``SYN_CORES=6`` in 13 min 27 s at a peak
of 7,097 MB, and its slack was taken by the timing step of ``make synth``
(``syn/sta.tcl``) on the netlist of that run, with two threads, in
3 min 32 s at a peak of 1,806 MB. Total negative slack is zero. The worst
path runs from the wrapper register of the window size (``window``) through
the tap selection and the carry-save rows to the final add of a window sum
(polarization 1, lane 13, phase 1, bit 11).

The group run, with ``SYN_LANES=256`` and ``SYN_CORES=2``, maps the 32 lanes
inside the group, so its 775 cells per lane-phase include the lanes. It is
larger than the plain Yosys figure below (547), because the flow maps with its
own area script. Its worst path runs from the reduced symbol of a lane to the
pilot sign register of the group, and total negative slack is zero.

The stages of the lane and the group were also timed outside the flow. The
group was read with its lanes as black boxes
(``--blackboxed-module trg_bps_lane``), mapped as
the flow maps it (``techmap``, then ``abc`` with the flow's area script and
``-D 1706.7``), and its register-to-register paths were timed by OpenSTA at
the slow corner without wires. The worst slack is +462 ps. The lane was mapped
and timed the same way on its own. Its rotation stage, from the reduced
symbol to the slicer error registers, has a slack of +458 ps, and the squared
distance leaves the lane 1,002 ps after the clock edge. The joint add and the
gating that follow it in the group were not timed together with the lane.

The group without its lanes maps to 79,825 cells (11,600 flip-flops) with
the plain Yosys script above, and to 114,760 cells with the flow's area
script. The plain Yosys figures of the lane and the group, and the timing of
the lane stages above, were taken with the slicer error argument of the lane
declared with a signed typedef, which adds a sign extension of three bits in
each lane against the plain signed vector of this RTL. With 16 instances of
each group module the unit at LANES = 256 adds up as follows:

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 46

   * - Part
     - Cells at LANES = 256
     - Cells per lane-phase
     - Source
   * - ``trg_bps_group``
     - 4,479,760
     - 547
     - Plain Yosys, 32 lanes of 6,255 cells and the group's own 79,825 per
       instance
   * - ``trg_bps_window``
     - 2,240,544
     - 274
     - Plain Yosys, 140,034 per instance
   * - ``trg_bps_pick``
     - 1,194,912
     - 146
     - ``make synth SYN_UNITS=trg_bps_pick``, 74,682 per instance
   * - Glue
     - 197,510
     - 24
     - Plain Yosys, the commands of ``make synth-bps-glue``
   * - Unit
     - 8,112,726
     - 990
     - Sum of the rows above

The unit is more than twice its ceiling, and the glue adds less than 3 % to
it (known issue).

Layout
------

``make pnr UNIT=<unit>`` runs the complete flow on one unit at LANES = 16
(``trg_csr`` without a lane count). The three lane datapaths ``trg_bps``,
``trg_interp`` and ``trg_comp`` are placed at LANES = 4
(``PNR_SMALL_UNITS``, ``PNR_SMALL_LANES``), because at LANES = 16 each maps
to roughly 100,000 to 200,000 cells, beyond what the layout machine routes.
Units are placed one at a time because the flow routes about 30,000 ASAP7
cells an hour and a unit past about 60,000 cells does not fit the layout
machine.

The layout reads the same constraint file as synthesis, with the port
delays referenced to the clock pin of a wrapper output register
(``-reference_pin``, selected by ``TRG_IO_REFERENCE``, which ``make pnr``
sets). After clock tree synthesis the outside registers are then assumed to
see the insertion delay of the unit's own tree, not an ideal clock. With
ports referenced to the ideal clock the 875 input registers of trg_ingress,
which see 210 to 350 ps of insertion delay, miss hold at the BC corner by
up to 275 ps, more than the hold repair can buffer. An output register is
used because it drives a port. An input register of an unused field is
removed as dead logic in the floorplan, and OpenSTA then crashes on the
reference pin left behind. With an ideal clock the reference adds nothing,
so the layout stages before clock tree synthesis are timed as in synthesis,
and ``make synth``, which does not set ``TRG_IO_REFERENCE``, gives the same
figures.

After the flow, ``make pnr`` times the routed design at each corner with the
extracted parasitics and counts the signal nets without a wire
(``syn/final.tcl``). ``make pnr-final UNIT=<unit>`` repeats this step on an
existing work area. The target prints the cells, area and worst slack after
placement, clock tree synthesis, routing and the final report, the router
DRC count, the slack of each corner and the unrouted nets. It fails unless
the final stage is reached with every figure present, no router DRC
violation, no unrouted net and no negative setup or hold slack at WC or BC.

The results below count every cell of the layout, including the wrapper
registers and the buffers and clock tree inserted by the flow. Setup slack
is taken at WC and hold slack at BC and WC, on the final design.

.. list-table::
   :header-rows: 1
   :widths: 12 6 8 8 8 8 6 8 8 11 17

   * - Unit
     - Lanes
     - Cells
     - Setup, WC (ps)
     - Hold, BC (ps)
     - Hold, WC (ps)
     - Router DRC
     - Wall time
     - Peak memory
     - Port delays
     - Measured by
   * - trg_csr
     - ``-``
     - 9,308
     - 372.0
     - 28.1
     - 54.4
     - 0
     - 0:30:58
     - 4,778 MB
     - output register
     - ``make pnr UNIT=trg_csr SYN_CORES=6``
   * - trg_pilot_est
     - 16
     - 32,159
     - 168.5
     - 25.3
     - 50.9
     - 0
     - 0:42:34
     - 10,459 MB
     - output register
     - ``make pnr UNIT=trg_pilot_est SYN_CORES=6``
   * - trg_fo_track
     - 16
     - 17,550
     - 544.1
     - 19.5
     - 47.1
     - 0
     - 0:25:41
     - 7,358 MB
     - output register
     - ``make pnr UNIT=trg_fo_track SYN_CORES=8``
   * - trg_ingress
     - 16
     - 29,870
     - 54.5
     - 18.9
     - 49.1
     - 0
     - 1:19:40
     - 12,666 MB
     - output register
     - ``make pnr UNIT=trg_ingress SYN_CORES=6``
   * - trg_slip, commit 45aded0 (before the early pilot gather)
     - 16
     - 42,776
     - -149.9 (miss)
     - 17.6
     - 40.3
     - 0
     - 2:21:32
     - 14,973 MB
     - output register
     - ``make pnr UNIT=trg_slip SYN_CORES=8``
   * - trg_interp
     - 4
     - not run
     -
     -
     -
     -
     -
     -
     -
     - ``make pnr UNIT=trg_interp``
   * - trg_comp, RTL before the current slip correction and latency
     - 4
     - 52,968
     - 90.4
     - 19.0
     - 42.5
     - 0
     - 1:51:53
     - 21,193 MB
     - output register
     - ``make pnr UNIT=trg_comp SYN_CORES=8``
   * - trg_bps
     - 4
     - not run
     -
     -
     -
     -
     -
     -
     -
     - ``make pnr UNIT=trg_bps``


The port delays column names the reference of each run. Every unit ran
with the constraint file of this revision. trg_csr, trg_ingress,
trg_pilot_est and trg_fo_track ran on the RTL of this revision. trg_comp ran
on the RTL before it rotated by the index of trg_slip after the slip
decision, and its layout has not been repeated. trg_slip ran on commit
45aded0, before trg_slip_decide gathered the look-ahead pilots a clock
early, and has not been laid out since.

trg_pilot_est, on six cores of a machine shared with simulations and
syntheses, routed every one of its 30,878 nets with no DRC violation and met
setup by +1,014.6 ps at BC.
trg_fo_track, on eight cores of an otherwise idle machine, routed every one
of its 16,518 signal nets with no DRC violation and met setup by +1,181.4 ps
at BC.

trg_ingress routed every one of its 28,805 nets with no DRC violation, and
met setup by +887.2 ps at BC. Its placement gave 28,878 cells (5,814 um2)
and clock tree synthesis 29,870 (6,129 um2). The run took 1 h 20 min on six
cores of a machine shared with simulations and syntheses.

trg_slip at commit 45aded0, on eight cores of a machine shared with
simulations and the gate-level flow, routed every one of its 40,879 nets
with no DRC violation, met hold at both corners and setup by +846.5 ps at
BC, and missed setup at WC by 149.9 ps (TNS -8,351 ps). Placement gave
41,887 cells (6,458 um2) at -163.4 ps, and the repair after clock tree
synthesis reached -154.9 ps. The failing paths run from the look-ahead views
(``view_pipe``) through the pilot gather of trg_slip_decide, the usable
pilots and references, to the slip counts and the quadrant groups. At
LANES = 16 the look-ahead spans 16 words with one pilot slot each, so the
gather of the pilots in stream order is a chain over 15 words that does not
exist at LANES = 256. trg_slip_decide now gathers the pilots of the
look-ahead words after the next one a clock early, which changes no output,
and ``make synth SYN_UNITS=trg_slip SYN_LANES=16`` gives +186.7 ps (46,389 cells) before
placement on this RTL (-496.2 ps on commit 45aded0). Detailed routing took
the peak of the run.

trg_comp at LANES = 4 routed every one of its 49,507 nets with no DRC
violation and met setup by +962.6 ps at BC. Placement gave 50,892 cells
(10,839 um2) and clock tree synthesis 52,968 (11,499 um2). Global routing
took 38 min at 1.6 GB. Detailed routing on eight threads took 51 min and
set the peak of the run at 21,193 MB, against 2.2 GB for the final report.
The machine ran two-job simulations beside it.

trg_csr routed every one of its 8,962 signal nets with no DRC violation and
met setup by +1,060.7 ps at BC, on eight cores of a machine shared with
simulations. Its worst setup path runs from
``close_shift`` of the lock machine to the counters (``live``), and its
worst hold path at BC from a configuration register to an output register.

Not run
-------

The following were not run, so no figure above stands for them:

- ``make synth`` for the whole trg_bps at any lane count. From the flow
  figures above the unit is about 12.5 million cells at LANES = 256 with
  the glue, beyond the size that the flow times in memory on this machine,
  so at that size it is timed per group module.
- Timing of the trg_bps glue. ``make synth-bps-glue`` counts its cells
  only, and the paths from the glue into the window module (gating and the
  wire from the context registers) are not timed.
- ``make synth SYN_UNITS=trg_bps_window SYN_LANES=64``. With
  ``SYN_CORES=2`` under a 5 GB memory limit, ABC failed at that limit after
  14 min 20 s. The window module has the same logic at LANES = 64 as at 256,
  because the lane count changes only the width of its group index, of
  which it uses the two low bits.
- Timing of the reset paths, before or after placement. Resets are false
  paths in every run.
- Hold timing before placement. Hold is checked only by ``make pnr``, and
  only the shortest APB read path is reported before placement.
- The APB read path after placement. ``make pnr`` times it only between the
  wrapper registers, within the slack of the unit, and does not report it.
- ``make pnr`` for trg_interp and trg_bps at LANES = 4. Detailed routing sets
  the peak of every layout, at 6 to 10 times the memory of any other step,
  and its memory grows with the die area, by about 0.8 MB per um2 between
  trg_fo_track at LANES = 4 (3,797 um2, 4.1 GB, ``make pnr UNIT=trg_fo_track
  PNR_LANES=4 SYN_CORES=2``) and trg_comp (24,733 um2, 21.2 GB). trg_interp,
  with 93,335 cells after synthesis, comes to about 26 to 31 GB, and
  trg_bps, with about 190,000 cells by its cells per lane-phase, to about
  53 GB, against the 24 GB of the machine.
