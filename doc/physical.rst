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
     - not run
     -
     -
     -
     -
     -
     - ``make synth SYN_UNITS=trg_slip``
   * - trg_comp
     - not run
     -
     -
     -
     -
     -
     - ``make synth SYN_UNITS=trg_comp``
   * - trg_csr
     - 8,796
     - ``-``
     - 1,188
     - 824.9
     - 0:01:01
     - 317 MB
     - ``make synth SYN_UNITS=trg_csr``

The rows with figures come from one run of ``make synth SYN_CORES=2`` with
``SYN_UNITS`` set to those units. Every unit is synthesized and timed on its
own, so the command of a row gives the same figures. Total negative slack
was zero in each of them. The worst paths at LANES = 256 are these:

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

In trg_interp the 16-lane group holds 140,401 cells of its own, and each of
its 32 sine tables 993 cells. The estimate position match in ``trg_interp``
compares every estimate slot of every look-ahead word with every interval
end, so its worst path grows with the lane count and has not been timed at
LANES = 256.

The trg_comp row comes from an earlier run of the same command. The
trg_comp modules and the widths of its wrapper buses have not changed since.
In trg_comp the two 16-lane groups hold 101,000 cells each, about 6,300
cells per lane and polarization. The four 10 x 11 bit products of the fine
derotation and their sums make up most of it, and 680 flip-flops per lane
are the quadrant hold, which at LANES = 16 is 17 stages deep and at
LANES = 256 two stages.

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

Not run
-------

The following were not run, so no figure above stands for them:

- ``make synth`` at LANES = 256 for trg_interp, trg_bps, trg_slip and
  trg_comp. Their paths that span the word (the estimate position match of
  trg_interp, the cross-group carry and offset broadcast of trg_slip) are
  timed only at the reduced depth of the runs below.
- ``make synth`` for trg_bps. The complete unit at LANES = 16 was still in
  the coarse optimization of Yosys after 35 minutes, and at no more than
  0.6 GB, when the run was stopped.
- Hold timing and reset paths before placement. Resets are false paths
  there, and hold is checked only by ``make pnr``.
- ``make pnr`` for any unit but trg_csr and trg_pilot_est, and the
  gate-level simulation of a synthesized or routed netlist.
