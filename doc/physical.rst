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
input and output delays. The widths of the buses come from ``trg_flat_pkg``.
Before each run ``make synth`` elaborates the wrapper with slang and stops
when a bus width does not match its fields.

Cell counts and areas below count the cells inside the unit only. The
wrapper registers are excluded.

Synthesis and timing
--------------------

``make synth`` runs the flow's synthesis step for each unit and then a
static timing analysis of the synthesized netlist at the slow corner, before
placement. Units run at LANES = 256, except ``trg_bps``, which runs at
LANES = 16 because its full size does not fit one run. ``trg_csr`` has no
lane count.

At full size the flow's default ABC script takes hours per unit, because
every kept module is mapped with several rounds of delay optimization.
``make synth`` therefore maps with the flow's area script
(``ABC_AREA = 1``) and keeps only modules above 2,000 gate equivalents
(``SYNTH_MINIMUM_KEEP_SIZE``), so that small modules such as the sine tables
are mapped inside their group. Both are set in ``SYN_FLOW_ARGS`` and can be
cleared for a run with the flow's defaults. Cell counts and slack differ
between the two scripts in both directions. For ``trg_csr`` the default
script gave 584.7 ps of slack and the area script 964.6 ps.

The results go to ``$(BUILD)/syn``:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File
     - Content
   * - ``summary.txt``
     - Cells, area, worst setup slack and total negative slack per unit
   * - ``<unit>/paths.rpt``
     - The ten worst setup paths of the unit, in full
   * - ``<unit>/endpoints.rpt``
     - The same ten paths, one line each
   * - ``<unit>/sta.txt``
     - The figures that ``summary.txt`` is made from

The target fails when a unit's synthesis or timing fails, or when its
summary is missing or cannot be parsed.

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

Results
-------

The figures below were measured on the design with the pilot-only BPS unit.
The first trg_slip row is its earlier form, the second its current form,
with the scans registered ahead of the slip decision.
Slack is the worst setup slack at the slow corner before placement. Total
negative slack was zero in every run but that of ``trg_slip``, where it was
-4,850 ps. Rows at LANES = 16 were run with ``SYN_LANES=16`` because the
full-size runs did not finish, and all rows were run with a keep size of
20,000 gate equivalents except those marked.

.. list-table::
   :header-rows: 1
   :widths: 18 8 12 12 12 38

   * - Unit
     - Lanes
     - Cells
     - Area (um2)
     - Slack (ps)
     - Measured by
   * - trg_fo_track
     - 256
     - 134,220
     - 17,704
     - 794.2
     - ``make synth``
   * - trg_csr
     - ``-``
     - 8,265
     - 1,148
     - 964.6
     - ``make synth``
   * - trg_comp
     - 16
     - 211,920
     - 29,217
     - 486.1
     - ``make synth SYN_LANES=16``
   * - trg_ingress
     - 16
     - 27,178
     - 5,138
     - 525.7
     - ``make synth SYN_LANES=16``
   * - trg_pilot_est
     - 16
     - 26,757
     - 3,369
     - 696.7
     - ``make synth SYN_LANES=16``, keep size 2,000
   * - trg_slip
     - 16
     - 23,342
     - 3,201
     - -134.8
     - ``make synth SYN_LANES=16``, keep size 2,000 (earlier form)
   * - trg_slip
     - 16
     - 22,051
     - 3,129
     - 330.3
     - ``make synth SYN_UNITS=trg_slip SYN_LANES=16``

The worst path of each unit ends at a register inside the unit:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Worst path
   * - trg_fo_track
     - Loop integrator to the increment ring of the NCO (904 ps)
   * - trg_csr
     - Wrapper input to the pilot count of the lock window (719 ps)
   * - trg_comp
     - Pilot power accumulation in ``trg_comp_power`` (1,212 ps)
   * - trg_ingress
     - Pilot slot NCO phase through the sine table (1,159 ps)
   * - trg_pilot_est
     - First CORDIC stage (991 ps)
   * - trg_slip
     - Earlier form: unwrapped step through the step scan of a 16-lane group
       into the slip decision (1,820 ps), which failed. The current form
       registers the scans first and meets timing.

In ``trg_comp`` the two 16-lane groups hold 101,000 cells each, about
6,300 cells per lane. The four 10 x 11 bit products of the fine derotation
and their sums make up most of it, and 680 flip-flops per lane are the
quadrant hold, which at LANES = 16 is 17 stages deep and at LANES = 256 two
stages.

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

Not run
-------

The following were not run, so no figure above stands for them:

- ``make synth`` at LANES = 256 for trg_ingress, trg_pilot_est,
  trg_interp, trg_slip and trg_comp. Each needs several gigabytes and more
  than an hour on the layout machine.
- ``make synth`` for trg_interp at any lane count. At LANES = 16 the
  mapping of one 16-lane group with its 32 sine tables needs more than
  3.5 GB.
- ``make synth`` for trg_bps, because its redesign to the area budget of
  the specification had not landed.
- Hold timing and reset paths before placement. Resets are false paths
  there, and hold is checked only by ``make pnr``.
- ``make pnr`` for any unit but trg_csr, and the gate-level simulation of a
  synthesized or routed netlist.
