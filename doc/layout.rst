Tinker-UOC layout
=================

The full front end synthesizes to 503,373 cells (``make synth``), which
is past the requirements' limit of 40,000 cells for a block laid out
whole. We therefore lay out units one at a time, each from the same flow
settings and constraints, and keep the full netlist for gate-level tests.
``make pnr`` takes every unit in ``PNR_UNITS`` (``pnr/pnr.mk``) through the
same four steps, one unit after another:

#. The unit is synthesized alone with the settings of ``make synth``, at the
   size given by ``PNR_PARAMETERS_<unit>``.
#. OpenROAD-flow-scripts for ASAP7 takes the netlist from floorplan to GDS
   with ``pnr/config.mk`` and ``pnr/tk_frontend.sdc``.
#. The routed netlist is proved equal to the unit's RTL.
#. ``pnr/layout_report.py`` reads the flow's reports and prints one row of
   the layout table.

A unit that fails a step does not stop the next one, and ``make pnr`` fails
at the end if any unit failed. Each unit works in ``build/pnr/<unit>``, and
``make pnr-<unit>`` runs one unit alone. The tools that run each step are
listed in ``tools/README.rst``.

Units
-----

Units are laid out at their shipped size where the layout takes minutes
rather than hours on two cores, and otherwise at a size that the parameter
builds of the top-level tests already run (``PARAM_BUILDS`` in
``dv/tests.mk``). The guide is about 40,000 cells. The aligner and the
micro-op cache data banks are above it but are laid out whole, because
neither has a smaller build and each finishes in about ten minutes. The cell
counts and slacks in this section come from the synthesis step of
``make pnr-<unit>``, in the same runs as the layout table, except the
48-entry micro-op queue, which ``make pnr-synth-tk_uop_queue
PNR_PARAMETERS_tk_uop_queue=ENTRIES=48`` synthesized alone. The flow's
count at floorplan, in the layout table, is higher by the tie cells that the
floorplan step adds for constant pins, 2,673 of them in the instruction
cache and under 0.5% of the cells elsewhere.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - reason
   * - ``tk_path_ctrl``
     - shipped
     - path choice, issue queue and write order, 3,449 ports
   * - ``tk_decoder``
     - shipped
     - four decode slots with fusion
   * - ``tk_uop_queue``
     - ``ENTRIES=24``
     - 48 entries synthesize to 56,985 cells, 24 entries to 31,600
   * - ``tk_ftq``
     - shipped
     - 32 blocks, translation and breakpoints
   * - ``tk_aligner``
     - shipped
     - 53,317 cells, above the guide
   * - ``tk_icache``
     - shipped
     - 24 macros (eight each of 128x64 tags, 256x256 and 256x32 data) and
       the data clock gate
   * - ``tk_uop_cache_data``
     - shipped
     - the micro-op cache data banks and line buffer, with 26 macros of
       128x64 and a clock gate, at 72,147 cells above the guide

Every unit meets the clock at synthesis, on its wire estimate. The aligner
has the least slack, +48.2 ps, on an input path from ``window_i[167]``
through the boundary search into the stage register
``u_stage.entry_q[446]`` (34 cells deep), and the FTQ follows with
+76.6 ps. The aligner's worst input path after layout has +480.7 ps at WC
(``make pnr-tk_aligner``).

The following unit is not laid out by ``make pnr``:

- ``tk_uop_cache`` synthesizes to 103,326 cells even at 8 sets by 4 ways,
  because its tags and build buffer sit in flops. Its data banks are laid
  out alone.

Constraints
-----------

The SDC sets one clock of 2,353 ps (425 MHz) on ``clk_i``. Every data input
and output has a maximum delay of 20% of the period and a minimum delay of
25 ps, with a ``BUFx2`` driving each input and 4 fF on each output, as in
synthesis.

The port delays count from the clock's arrival at one register of the unit
(``-reference_pin``), the first by name that ``clk_i`` reaches without a
clock gate. The units are laid out alone, so a port stands for a register of
a neighbour, and that register sits on the same balanced tree and sees the
clock when ours do. Before clock tree synthesis the clock is ideal and the
arrival is the clock edge. From the tree on, the arrival follows the tree at
each corner and through every repair, including the one that the flow runs
inside its clock tree step. The SDC that each step writes keeps the
reference, so the final report times the ports the same way. Timed against
the ideal edge instead, every input would be credited with the unit's own
insertion delay at setup and charged with it at hold, and every output the
reverse, which a neighbour on the same tree never gives.

A virtual clock for the ports, with the unit's insertion delay as source
latency, would not serve. It carries one latency for both corners, while
the tree's delay at BC is little more than half of that at WC, so hold at
BC would be credited with the difference. The flow also repairs timing
inside its clock tree step before the step's hook (``POST_CTS_TCL``) runs,
so a latency measured in the hook would come after that repair.

The reference register stands for every register of a neighbour, so a port
path can be off by the skew between registers of the tree, which is
bounded at 60 ps (see "Clock trees").

The reset is unbuffered until placement, so the flow reads the SDC twice.
Before the floorplan only data pins are timed. ``PRE_CTS_TCL`` sources the
same file again before clock tree synthesis, and the second pass finds the
clock already defined and sets the reset's delays, from the same reference
register, and its driving cell. From there on the reset's recovery and
removal checks are timed and repaired with the rest.

There are no timing exceptions.

Clock trees
-----------

The router's tree builder delays registers for setup slack unless the skew
is bounded, and unbounded it gave the instruction cache and the micro-op
cache data banks trees of up to 13 levels with about 300 ps of skew. The
flow bounds the skew at 60 ps (``tools/README.rst``). The instruction cache
and the data banks still have the deepest trees, because their dies, sized
around the macros, are 4.7 and 2.8 times the aligner's.

The trees of the last ``make pnr``, as the clock tree step reports them
(deepest level from the root to a register, insertion delay at WC), and the
hold buffers in each routed netlist:

.. list-table::
   :header-rows: 1

   * - unit
     - levels
     - insertion delay
     - skew
     - hold buffers
   * - ``tk_path_ctrl``
     - 4
     - 88 to 116 ps
     - 27 ps
     - 1
   * - ``tk_decoder``
     - 3
     - 93 to 114 ps
     - 21 ps
     - 0
   * - ``tk_uop_queue``
     - 4
     - 163 to 174 ps
     - 11 ps
     - 1
   * - ``tk_ftq``
     - 4
     - 145 to 160 ps
     - 14 ps
     - 2
   * - ``tk_aligner``
     - 5
     - 195 to 218 ps
     - 23 ps
     - 0
   * - ``tk_icache``
     - 8
     - 307 to 345 ps
     - 38 ps
     - 4
   * - ``tk_uop_cache_data``
     - 8
     - 272 to 317 ps
     - 45 ps
     - 11

Corners
-------

.. list-table::
   :header-rows: 1

   * - corner
     - cells
   * - WC
     - RVT, SS, 0.63 V, 100 C
   * - BC
     - RVT, FF, 0.77 V, 25 C

Every step of the flow reads both corners (``CORNERS``), timing repair
looks at both, and the layout table gives setup and hold slack at each.
Hold is repaired to 10 ps beyond zero (``HOLD_SLACK_MARGIN``), because the
micro-op cache data banks, repaired to zero before routing, ended 2.4 ps
short of hold at WC once routed. The
fakeram macros have one timing view, which is read at both corners.
Both corners use the parasitics extracted from the routed layout. The flow
reports the worst slack over both corners together, so ``pnr/corners.tcl``
(``POST_FINAL_REPORT_TCL``) reports the worst setup and hold path of each
corner and counts signal nets with two or more pins and no wire.

Floorplan
---------

The units are small cores with many ports, so pins take every track on M4
and M5 (``PLACE_PINS_ARGS``) and the core is sized at 30% utilization. At
45% with pins on every second track, ``make pnr-tk_path_ctrl`` found room
for only 1,620 of its 3,449 pins.
Macros keep a halo of 2 um.

Reports
-------

``pnr/layout_report.py`` reads, for each unit, the flow's metrics at
floorplan, after detailed routing and at the final report, the routing DRC
report, the per-corner report, the GDS, the equivalence result and the start
and end times of the unit. It fails on a missing file or metric and on any
line of the per-corner report that it cannot parse. It also fails a unit
with negative setup or hold slack at either corner, a DRC violation, an
unrouted net or an equivalence result other than equal.

Results
-------

``make pnr`` prints the layout table, and the README gives it under
"Layout". Cells synthesized are the flow's count at floorplan, and cells
routed include buffers, tap and tie cells but not fill. Area is the standard
cell and macro area, and minutes are the unit's wall time for all four
steps, with ``PNR_CORES`` cores for the flow (2 unless set) on a shared
machine.

Gate-level tests
----------------

``make gate`` runs the netlist of ``make synth`` in the four-state
simulator, on the platform's RVT cell models with timing off and the
fakeram models, so every flop and RAM row starts unknown.

- ``make gate-reset`` holds reset for 8 cycles with idle inputs and then
  requires every valid, ready, done and error output, and the micro-op
  valids, to be known for 64 cycles.
- ``make gate-kernel`` builds the top-level harness on the netlist and runs
  the crc32 kernel with the micro-op cache on, with the settings of the
  ``kernel-crc32-uoc`` run but without its figures. The monitor ports are
  simulation only, so the wrapper ``dv/gate/tk_gate_frontend.sv`` holds
  them low, and tests that time the wake or count pairs cannot run at gate
  level. The run takes ``--no-monitors``, which turns off the stale-delivery
  generation monitor and its build count, because both read those ports.

The results are in the README under "Gate-level tests".
