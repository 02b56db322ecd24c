Timing and layout
=================

We time Kinglet-DAQ with the stock OpenROAD flow on ASAP7 at its one clock,
``clk``, with a period of 2222 ps (450 MHz). One flow configuration
(``syn/config.mk``) and one SDC (``syn/constraint.sdc``) serve the full chip
and every unit. ``KGL_UNIT`` picks the top module and ``KGL_NUM_BLOCKS``,
``KGL_SAMPLE_WIDTH`` and ``KGL_MERGE_DEPTH`` set its parameters, which a unit
without that parameter ignores. The RTL comes from ``rtl/kgl_rtl.f``. The RAM
wrappers keep arrays of up to 4,096 bits in flops and map larger ones to the
platform's ``fakeram`` and ``fakeregfile`` macros, which synthesis reads as
blackboxes with their Liberty files.

Constraints
-----------

Every port except ``clk`` carries a budget for the logic outside it. The
same numbers apply at the chip ports and at the ports of a unit laid out on
its own, so a unit keeps 60% of the cycle for logic between a port and a
register, and 20% for a path straight through it.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Meaning
   * - input delay, max
     - 888.8 ps (40%)
     - logic and wire in front of the port
   * - input delay, min
     - 20 ps
     - fastest clock-to-output of the driving flop
   * - output delay, max
     - 888.8 ps (40%)
     - logic and wire behind the port
   * - output delay, min
     - -20 ps
     - hold time of the receiving flop
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``
     - on every input
   * - load
     - 4 fF
     - on every output

The chip reset ``rst_n`` is a false path at ``kgl_top`` only. It is
asynchronous to ``clk`` and reaches nothing but ``kgl_reset_sync``, whose two
flops retime its release. At a unit, ``rst_n`` is the synchronized reset and
is timed like any other input. Until placement the reset nets are not
buffered, so the synthesis runs switch off recovery and removal checks and
time data pins only. The layout runs time them.

Running
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - synthesizes ``kgl_top`` in the default build (16 blocks, 14-bit
       samples, merge depth 128) and times it at the slow corner
   * - ``make synth-unit KGL_UNIT=kgl_admit``
     - the same for one unit at 4 blocks
   * - ``make pnr``
     - lays out each unit of ``PNR_UNITS`` at 4 blocks and checks it

Synthesis is the flow's own (``make -f $FLOW_HOME/Makefile synth``) with the
slang front end, and OpenSTA (``sta``) then times the netlist with
``syn/sta.tcl``. For ``kgl_top`` every unit is kept as a module of its own
(``syn/synth.tcl``), so that the report can give cells and area per unit
instance. A unit run is flat. Both targets start from a clean synthesis and
fail when a flow step fails, a Liberty cell is missing, ``check_setup`` finds
an unclocked or unconstrained point, or no path is constrained. A negative
slack does not fail them, because it is the figure we want to see.

The console and ``build/syn/<unit>_b<blocks>.log`` show the summary. The
full report, with the detailed worst path, is
``build/syn/reports/asap7/<unit>_b<blocks>/base/sta_1_2_yosys_WC.rpt``. It
lists the following:

- cells, area and macros per unit instance, where the row named after the
  top module holds the glue logic at the top level
- the worst setup slack and the number of failing endpoints
- the worst path of each group, where ``clk`` holds the paths between
  registers and RAM macros, ``input`` the paths from input ports and
  ``output`` the paths to output ports
- the 20 worst endpoints with their start points and logic depth, which is
  the number of cells on the path after the launching flop or port

The flow's synthesis maps every flop to ``DFFHQx4`` or ``DFFASRHQNx1``,
whose clock-to-output is about 100 ps at the slow corner, and it inserts its
own buffers on high-fanout nets, so the figures are close to what placement
starts from.

Layout
------

``make pnr`` runs the full flow (``finish``) on ``kgl_lane``,
``kgl_blockbuild``, ``kgl_admit``, ``kgl_merge``, ``kgl_coinc``,
``kgl_egress`` and ``kgl_ctrl`` one after the other, each at 4 blocks,
because a 4-block build of the whole chip is already past 40,000 cells. A
unit passes when the flow finishes (the router stops the run on an unrouted
net), the router's final DRC report has no violation, and OpenSTA on the
routed netlist with its extracted parasitics finds no negative setup or hold
slack at either corner. We read the slow corner (WC, SS, 0.63 V, 100 C) and
the fast corner (BC, FF, 0.77 V, 25 C) one after the other with the same
script, and its reports go to ``sta_6_final_WC.rpt`` and
``sta_6_final_BC.rpt`` beside the flow's own. Every unit's run lives in
``build/syn/pnr``, away from the synthesis runs, and its log is
``build/syn/pnr/<unit>.log``.

A unit of about 25,000 cells takes about an hour with four cores. Set
``PNR_UNITS`` to run fewer units and ``NUM_CORES`` (default ``nproc``) to
leave cores for others, for example ``make pnr PNR_UNITS=kgl_admit
NUM_CORES=3``.

Results
-------

All figures are at the slow corner after synthesis, with 4 blocks and
14-bit samples.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Worst setup slack (ps)
     - Measured by
   * - ``kgl_admit``
     - 23,393
     - 3,639
     - 2
     - 296.5
     - ``make synth-unit KGL_UNIT=kgl_admit``
   * - ``kgl_blockbuild``
     - 31,490
     - 11,133
     - 8
     - 243.9
     - ``make synth-unit KGL_UNIT=kgl_blockbuild``
   * - ``kgl_lane``
     - 41,077
     - 7,555
     - 6
     - -3.0
     - ``make synth-unit KGL_UNIT=kgl_lane``
   * - ``kgl_merge``
     - 11,604
     - 1,624
     - 0
     - 23.0
     - ``make synth-unit KGL_UNIT=kgl_merge``
   * - ``kgl_coinc``
     - 47,622
     - 7,612
     - 4
     - 392.6
     - ``make synth-unit KGL_UNIT=kgl_coinc``
   * - ``kgl_ctrl``
     - 44,434
     - 6,605
     - 0
     - 946.3
     - ``make synth-unit KGL_UNIT=kgl_ctrl``
   * - ``kgl_egress``
     - 25,510
     - 4,910
     - 6
     - 567.5
     - ``make synth-unit KGL_UNIT=kgl_egress``

The first ``kgl_lane`` run missed by 119.6 ps (75.7 ps on a later tree) on
paths from the per-channel settings in ``ctrl_lane_cfg`` straight into the
MWD, gain and CFT multiplies. The settings are now selected into a register
one stage ahead of each multiply. The remaining 3.0 ps miss is on the
effective hold-off in ``kgl_hitdet``, which clamps and compares the window
fields in one stage, and three endpoints fail. Registering the three hold-off
candidates before the maximum closes it in a trial, but that change is not in
the design yet.

Not yet run
-----------

``make synth`` of the full chip and ``make pnr`` have not completed.
