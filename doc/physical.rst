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
are not buffered before placement, so a timing figure taken before placement
covers data pins only.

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

Cell counts and areas below count the cells inside the unit only. The
wrapper registers are excluded. Cells per lane are the unit cells divided by
the lane count, and a lane carries one symbol of each polarization.

Synthesis and timing
--------------------

``make synth`` runs the flow's synthesis step for each unit and then a
static timing analysis of the synthesized netlist at the slow corner, before
placement. The units run at LANES = 256 (``SYN_LANES``), so that logic that
spans the whole word is timed at its full depth. ``trg_bps`` runs at
``SYN_BPS_LANES``, which is 16 by default because no run of the unit has
finished yet. ``trg_csr`` has no lane count. One unit is run with, for example,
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
sine table is kept and mapped by an ABC run of its own. With a keep size of
20,000 the tables of a ``trg_interp`` group are mapped inside the group
instead. At LANES = 4 (eight tables) this raises the peak memory of the
synthesis step from 0.56 GB to 0.94 GB, and at LANES = 16 (32 tables) such a
run did not finish within 3.5 GB. With 2,000 the LANES = 16 run peaks at
2.2 GB, in the ABC run of the group without its tables.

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
       worst path
   * - ``<unit>/paths.rpt``
     - The ten worst setup paths of the unit, in full
   * - ``<unit>/endpoints.rpt``
     - The same ten paths, one line each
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

Layout
------

``make pnr UNIT=<unit>`` runs the complete flow on one unit at LANES = 16
(``trg_bps`` at LANES = 4, ``trg_csr`` without a lane count). It prints the
stage reached, and the cell count, area and worst setup and hold slack after
placement, clock tree synthesis, routing and the final report. It fails
unless the final stage is reached with every figure present. Units are
placed one at a time because the flow routes about 30,000 ASAP7 cells an
hour and a unit past about 60,000 cells does not fit the layout machine.

Results at LANES = 256
----------------------

Each row names the command that measured it, run from a clean build folder
with the default ``SYN_FLOW_ARGS`` and ``SYN_CORES=2``. Slack is the worst
setup slack at the slow corner before placement. Wall time is that of the
synthesis and the timing step together, and peak memory the larger of the
two.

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
     - 173,536
     - 678
     - 43,100
     - 368.2
     - 0:14:32
     - 1,119 MB
     - ``make synth SYN_UNITS=trg_ingress``
   * - trg_pilot_est
     - 198,983
     - 777
     - 23,154
     - 686.6
     - 0:01:56
     - 1,049 MB
     - ``make synth SYN_UNITS=trg_pilot_est``
   * - trg_fo_track
     - 154,117
     - 602
     - 20,898
     - 797.3
     - 0:01:42
     - 917 MB
     - ``make synth SYN_UNITS=trg_fo_track``
   * - trg_interp
     - not run
     -
     -
     -
     -
     -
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
     - 304,721
     - 1,190
     - 33,622
     - -192.0
     - 0:13:37
     - 1,567 MB
     - ``make synth SYN_UNITS=trg_slip``
   * - trg_comp
     - 2,348,314
     - 9,173
     - 256,534
     - 444.9
     - 0:29:44
     - 9,605 MB
     - ``make synth SYN_UNITS=trg_comp``
   * - trg_csr
     - 8,796
     - ``-``
     - 1,188
     - 824.9
     - 0:01:01
     - 317 MB
     - ``make synth SYN_UNITS=trg_csr``

The rows of trg_ingress, trg_pilot_est, trg_fo_track and trg_csr come from
one run of ``make synth SYN_CORES=2`` with ``SYN_UNITS`` set to those units,
and the rows of trg_slip and trg_comp from a later run with
``SYN_CORES=3`` beside other work. trg_comp meets the clock at LANES = 256,
with about 4,590 cells per lane and polarization. trg_slip misses the clock at LANES = 256 (total negative slack
-7,225 ps). Its worst path starts at the peak register of a step group,
runs through the cross-group carry of the peak and the scan of the last
group, and ends at the peak context register of the pilot stage, so the
cross-group carry, which is a chain over the 16 groups, needs a shorter
form or a register stage of its own. This is a known issue and was not
fixed in the RTL. Every unit is synthesized and timed on its
own, so the command of a row gives the same figures. Total negative slack
was zero in each of the first four. The worst paths at LANES = 256 are these:

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - Unit
     - Start
     - End
   * - trg_ingress
     - ``in_q``, the pilot offset of the active configuration
     - ``pilots.sin_theta``, through the lane match, the slot selection over
       the word and the sine table
   * - trg_pilot_est
     - ``wrap_up_q`` (``trg_pilot_est_slope``)
     - ``slope_err``, through the wrap count over all 16 estimates
   * - trg_fo_track
     - ``in_q``
     - ``pending`` (``trg_fo_loop``)
   * - trg_csr
     - ``close_shift`` (``trg_csr_lock``)
     - ``live`` (``trg_csr``), the counters

In trg_fo_track the 16 groups of ``trg_fo_lanes`` share one mapped module,
and no lane NCO path is among the ten worst. In trg_pilot_est the 16 pilot
products and the 16 CORDIC instances share one mapped module each.

Results at reduced lane counts
------------------------------

These runs predate the shared group netlists and the group index port of
``trg_fo_lanes``. Each row is one run of the command given, from a clean
build folder, with the default ``SYN_FLOW_ARGS``. Slack is the worst setup
slack at the slow corner before placement. Total negative slack was zero in
every run.

.. list-table::
   :header-rows: 1
   :widths: 15 7 10 9 10 9 40

   * - Unit
     - Lanes
     - Cells
     - Cells per lane
     - Area (um2)
     - Slack (ps)
     - Measured by
   * - trg_ingress
     - 16
     - 28,914
     - 1,807
     - 5,419
     - 567.0
     - ``make synth SYN_LANES=16``
   * - trg_pilot_est
     - 16
     - 26,757
     - 1,672
     - 3,369
     - 696.7
     - ``make synth SYN_LANES=16``
   * - trg_fo_track
     - 64
     - 50,083
     - 783
     - 6,593
     - 840.0
     - ``make synth SYN_UNITS=trg_fo_track SYN_LANES=64``
   * - trg_fo_track
     - 16
     - 19,880
     - 1,242
     - 2,656
     - 812.6
     - ``make synth SYN_LANES=16``
   * - trg_interp
     - 16
     - 193,905
     - 12,119
     - 25,928
     - 478.9
     - ``make synth SYN_UNITS=trg_interp SYN_LANES=16``
   * - trg_slip
     - 16
     - 22,051
     - 1,378
     - 3,129
     - 330.3
     - ``make synth SYN_LANES=16``
   * - trg_comp
     - 16
     - 211,920
     - 13,245
     - 29,217
     - 486.1
     - ``make synth SYN_LANES=16``, earlier run
   * - trg_csr
     - ``-``
     - 8,796
     - ``-``
     - 1,188
     - 824.9
     - ``make synth SYN_UNITS=trg_csr``

The worst path of each unit runs between these registers. A start named
``in_q`` is the input register of the wrapper.

.. list-table::
   :header-rows: 1
   :widths: 15 30 40 15

   * - Unit
     - Start
     - End
     - Arrival (ps)
   * - trg_ingress
     - ``pos_s1`` (``trg_ingress``)
     - ``pilots.sin_theta`` (``trg_ingress``), through the sine table
     - 1,120
   * - trg_pilot_est
     - ``vec_q`` (``trg_pilot_est``)
     - ``x_stage[0]``, the first stage of ``trg_cordic``
     - 991
   * - trg_fo_track
     - ``integrator`` (``trg_fo_loop``) at LANES = 64, ``in_q`` at
       LANES = 16
     - ``integrator`` at LANES = 64, ``pending`` (``trg_fo_loop``) at
       LANES = 16
     - 857, 874
   * - trg_interp
     - ``target`` (``trg_interp``)
     - ``group_diff`` (``trg_interp_group``), through the estimate position
       match and the interval selection
     - 1,219
   * - trg_slip
     - ``in_q``
     - ``peak`` (``trg_slip_step``), the step scan of a 16-lane group
     - 1,357
   * - trg_comp
     - ``in_q``
     - ``out_q`` (``trg_comp_power``), the pilot power accumulation
     - 1,212
   * - trg_csr
     - ``close_shift`` (``trg_csr_lock``)
     - ``live`` (``trg_csr``), the counters
     - 873

The trg_interp and trg_comp rows at LANES = 16 were measured before the
changes described in the next two subsections.

trg_interp
~~~~~~~~~~

Every ``trg_interp_group`` instance has the same parameters. The first lane
of a group is a port, driven with a constant by ``trg_interp``, so one
group definition can serve all 16 instances at LANES = 256. The flow's
front end still maps every instance on its own (see Not run below). The
group derotates with three products per symbol instead of
four::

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

trg_comp
~~~~~~~~

``trg_comp_group`` uses the same three-product form for the fine
derotation, with the table index selecting RC, RS and RC - RS. The 32-entry
difference is a function of the 5-bit index and maps to a small table. The
multipliers are 10 x 11 bits for ci (RC - RS) and 11 x 11 bits for
RS (ci + cq) and RC (cq - ci), and each product fits the 20-bit sum.

Only the bits that the rounding needs wait for the quadrant. For a sum
x = 2048 h + l, with 0 <= l < 2048, the rounded value is h when l is below
1024 and h + 1 otherwise, and the rounded negation is -h - 1 when l is above
1024 and -h otherwise. The hold therefore carries h (9 bits) and the two
comparisons of l, 11 bits per component instead of 20, and the final
rounding is a 10-bit addition.

trg_slip
~~~~~~~~

The lane logic of trg_slip is built from three 16-lane group modules:
``trg_slip_step`` (fine index steps and the scans within the group),
``trg_slip_scan`` (the group's scans joined with the carries from the other
groups) and ``trg_slip_quad`` (the quadrant of each lane). Every instance of
a group module has the same parameters. The index of the group's first lane
is an input port, tied to a constant by the parent, so synthesis with
``SYNTH_HIERARCHICAL`` maps each group module once at any lane count. The
group modules have plain ports and are never reached by a hierarchical
reference, and they carry Verilator's ``hier_block`` mark, so a model built
with ``--hierarchical`` compiles each of them once.

The logic that spans the word stays in ``trg_slip`` itself. Its depth grows
with the lane count, and at LANES = 16, where the word is a single group, it
is at its shallowest.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Stage
     - Registers at the end
     - Logic that spans the word at LANES = 256
   * - 1
     - Fine index steps and the scans within each group
     - None
   * - 2
     - Pilot views, lane results, segment context
     - Carries across the 16 groups (four levels of the prefix), their
       fan-out to every lane of the group, and the pilot selection among the
       groups
   * - 3 to 2 + LOOK
     - Look-ahead views, and in stage 3 the symbols corrected per pilot
       slot
     - None
   * - 3 + LOOK
     - Quadrants, slip flags and counts
     - Decisions over the 8 pilot slots, the fan-out of the decided offsets
       to the 16 quadrant groups, and the sum of the corrected symbols

The symbols that a slip at each pilot would correct are counted from the
slot's lane and step location in stage 3, so that the subtraction does not
follow the carries and the pilot selection in stage 2.

LOOK is one word at LANES = 256. ``make synth`` has not yet timed trg_slip
at LANES = 256 (see below), so stages 2 and 3 + LOOK are timed only at their
LANES = 16 depth. The trg_slip row of the results above was measured before
the first lane became a port and before the count moved to stage 3, and it
has not been measured again since.

``make pnr UNIT=trg_csr`` was run with the flow's default scripts and
reached the final stage with no router DRC violations. The cell counts
include the wrapper registers and the buffers and clock tree inserted by the
flow.

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 23 23

   * - After
     - Cells
     - Area (um2)
     - Setup slack (ps)
     - Hold slack (ps)
   * - Placement
     - 8,728
     - 1,255
     - 357.8
     - 36.7
   * - Clock tree
     - 9,731
     - 1,373
     - 346.9
     - 0.5
   * - Routing
     - 9,731
     - 1,373
     - 301.8
     - 6.7
   * - Final report
     - 9,731
     - 1,373
     - 350.5
     - 20.8

``make pnr UNIT=trg_pilot_est`` at LANES = 16 was placed and its clock tree
built, and then the detailed router was stopped by the operating system when
the machine ran out of memory (at 5.3 GB). The flow was then resumed from the
same work folder with the flow's own ``finish`` target and the same
configuration (two cores), so the routing and final figures below come from
that second flow call, not from one ``make pnr`` run. The router ended with no
DRC violation and peaked at about 6 GB.

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 23 23

   * - After
     - Cells
     - Area (um2)
     - Setup slack (ps)
     - Hold slack (ps)
   * - Placement
     - 20,764
     - 2,940
     - 226.3
     - 36.7
   * - Clock tree
     - 22,171
     - 3,114
     - 208.4
     - 0.1
   * - Routing
     - 22,171
     - 3,114
     - 135.1
     - 23.3
   * - Final report
     - 22,171
     - 3,114
     - 195.8
     - 26.4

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
reference into it, so Verilator can compile it as a hierarchical block and
synthesis maps it once.

Two changes reduced the per-lane-phase logic:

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
  word, so all groups are searched on arrival as before.

The sums were already sized for the longest window (16 bits for 64
symbols of joint distances, 14 bits along a group), so no width was
reduced there. The widths of the search itself (``BPS_RED_W``,
``BPS_COEF_SHIFT``, ``BPS_ERR_MAX``) are fixed by the bit-true model.

Runs of single modules
~~~~~~~~~~~~~~~~~~~~~~

To find where synthesis of trg_bps stalls, each module was read alone with
the LANES = 256 parameters and taken through the coarse script of Yosys. No
make target runs this. The call was ``yosys -p "read_slang -f
rtl/trg_top.f --top <module> -G ...; synth -top <module> -flatten -run
:fine"``, and cell counts came from the same call continued with
``synth -run fine:``, ``dfflibmap`` and ``abc`` against the slow-corner RVT
libraries of the platform. ``read_slang`` without ``--keep-hierarchy``
flattens submodules, so the group run contains its 32 lanes. The machine
ran at a load of 13 to 25 on 8 cores, so wall times are four to five times
the CPU times.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Module (form)
     - Wall time
     - CPU time
     - Peak memory
     - Cells
   * - trg_bps_lane (earlier)
     - 82 s
     - 10.3 s
     - 185 MB
     - 6,913
   * - trg_bps_lane (current)
     - 42 s
     - 8.4 s
     - 177 MB
     - 6,255
   * - trg_bps_pick
     - 11 s
     - 4.6 s
     - 84 MB
     - ``-``
   * - trg_bps_window (earlier)
     - 5 min 10 s
     - ``-``
     - 585 MB
     - ``-``
   * - trg_bps_window (current)
     - 4 min 54 s
     - 62 s
     - 570 MB
     - ``-``
   * - trg_bps_window (current, mapped)
     - 4 min 51 s
     - 154 s
     - 761 MB
     - 140,034
   * - trg_bps_group with 32 lanes (earlier)
     - 10 min 7 s
     - 144 s
     - 1.04 GB
     - ``-``

The lane runs and the mapped window run include mapping, the others stop
after the coarse script.
Every module finished its coarse script, and the window with its coverage
written in 32-bit integers took about as long as with the real widths. None of the modules stalls. A flat read of the whole earlier unit at
LANES = 256 spent 10 minutes in ``read_slang`` alone and was stopped after
15 minutes at 4.5 GB, in the first optimization pass, because the machine
was running out of memory. The flow reads with ``--keep-hierarchy`` and maps each
group module once, which these runs show to be within minutes per module.

In the lane the current form has 144 flip-flops for 16 lane-phases, against
304 in the earlier one, and 391 cells per lane-phase against 432. The
look-ahead change removes the held sums of 14 of the 16 groups at
LANES = 256, 14 bits per lane-phase, so about 12 flip-flops per lane-phase
(a count from the RTL). The window module maps to 274 cells per
lane-phase, mostly the two carry-save rows and the carry-propagate add of
every window sum and the selection of the run taps. The lane alone is about
twice the budget, so the budget is not met with the widths of the model,
and the reduction was stopped after these two changes.

The glue of the unit was read the same way with ``--keep-hierarchy`` and
the three group modules as black boxes. At LANES = 16 it maps to 108,884
cells (6 minutes, 0.48 GB), 38,822 of them flip-flops: the sums of three
look-ahead words and of the context groups, each with its gating for
visibility and restart. That is 213 cells per lane-phase at LANES = 16, where
every group is a leading group. At LANES = 256 the held sums shrink to two
leading groups and two context groups per word, and the glue is dominated by
the word delay line (about 10 flip-flops per lane-phase, a count from the
RTL).

Each group module has a registered wrapper of its own
(``trg_bps_group_flat``, ``trg_bps_window_flat`` and ``trg_bps_pick_flat``),
so ``make synth SYN_UNITS="trg_bps_group trg_bps_window trg_bps_pick"
SYN_LANES=256`` maps and times the three modules at their LANES = 256
parameters with every boundary registered. Timed this way the window path
misses the gating of the glue in front of it, one AND gate per bit, and
the wire from the context and look-ahead registers, which at LANES = 256
spans up to three groups.

Of these runs only the argmin module had finished when this manual was
written. The window and group modules were still running.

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
     - 67,153
     - 131
     - 9,049
     - 864.0
     - 0:06:56
     - 721 MB
     - ``make synth SYN_UNITS=trg_bps_pick``

Not run
-------

The following were not run, so no figure above stands for them:

- ``make synth`` at LANES = 256 for trg_interp and trg_bps. The
  estimate position match and interval selection of trg_interp are timed
  only at the reduced depth of the runs below.
- ``make synth`` for trg_bps and for its group modules. The runs of the
  group modules at LANES = 256 and of the unit at LANES = 16 waited 80
  minutes for the machine's synthesis slot without starting and were
  withdrawn, so the current form has no flow figure and no slack. An
  earlier run of the unit at LANES = 16 was stopped after 35 minutes in the
  coarse script of Yosys. The runs of single modules above suggest that it
  was slow, not hung.
- ``make synth SYN_UNITS=trg_bps SYN_BPS_LANES=256``. From the lane figure
  the unit is above 3 million cells at LANES = 256, far beyond the size that
  the flow times in memory on this machine, so it would be timed per group
  module as described above.
- ``make synth`` for trg_interp and trg_comp after the three-product
  derotation and the shorter hold of trg_comp. A run at LANES = 256 without
  instance caching in the front end mapped every one of the 16
  ``trg_interp_group`` modules and their 512 ``trg_sincos`` tables on its
  own, and was stopped after about an hour, still in the first group, at
  7.1 GB.
- Hold timing and reset paths before placement. Resets are false paths
  there, and hold is checked only by ``make pnr``.
- ``make pnr`` for any unit but trg_csr and trg_pilot_est, and a passing
  ``make gate`` (see the verification chapter).
