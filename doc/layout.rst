Tinker-UOC layout
=================

The full front end synthesizes to about 420,000 cells (``make synth``),
which is past the requirements' limit of 40,000 cells for a block laid out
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
``dv/tests.mk``). The guide is about 40,000 cells, and the aligner and the
micro-op cache data banks, a little above it, are laid out whole. The cell
counts and slacks in this section were measured by ``make pnr-synth-<unit>``,
which runs the synthesis step of a unit alone and prints its summary. The
flow's count at floorplan, in the layout table, is up to 2% higher, after
the floorplan step's tie cell and timing changes.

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
     - 56,681 cells, above the guide, but it has no smaller build and
       finishes in about 10 minutes
   * - ``tk_icache``
     - shipped
     - 24 macros (eight each of 128x64 tags, 256x256 and 256x32 data) and
       the data clock gate
   * - ``tk_uop_cache_data``
     - shipped
     - the micro-op cache data banks, with 26 macros of 128x64 and a clock
       gate, at 48,942 cells a little above the guide

Two units miss the clock at synthesis, on its wire estimate, and are
closed by the layout flow's repair. The aligner misses by 95.6 ps, from
``window_i[353]`` into the fetch buffer entry ``u_fetch_buffer.entry_q[199]``
(38 cells deep). The instruction cache misses by 127.2 ps, from the miss
unit's ``written_q[0]`` through 11 cells into the address pins of the
256x256 data macros.

The instruction cache and the micro-op cache data banks, the two units with
clock gates and macros, get clock trees of 12 and 18 levels from
``make pnr``, with up to 510 and 630 ps of insertion delay after clock tree
synthesis, against 4 and 5 levels elsewhere. We have not found what makes
these trees deep. The input ports are timed against the ideal clock, so
every path from an input to a register needs that delay again in hold
buffers. The instruction cache takes about 17,000 of them, and its hold is
met only after the repair that follows global routing.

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

The reset is unbuffered until placement, so the flow reads the SDC twice.
Before the floorplan only data pins are timed. ``PRE_CTS_TCL`` sources the
same file again before clock tree synthesis, and the second pass finds the
clock already defined and sets the reset's delays and driving cell. From
there on the reset's recovery and removal checks are timed and repaired
with the rest.

There are no timing exceptions.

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
steps, with two cores for the flow on a shared machine.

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
