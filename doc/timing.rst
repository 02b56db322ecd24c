Timing and layout
=================

We time Kinglet-DAQ with the stock OpenROAD flow on ASAP7 at its one clock,
``clk``, with a period of 2222 ps (450 MHz). One flow configuration
(``syn/config.mk``) and one SDC (``syn/constraint.sdc``) serve the full chip
and every unit. ``KGL_UNIT`` picks the top module, and ``KGL_NUM_BLOCKS``,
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
register, and 20% (444 ps) for a path straight through it.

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

Port delays count from the clock pin of one of the unit's own flops, not
from the ideal clock edge. The logic on the other side of a port hangs on the
same clock tree, so once the tree is built its flops launch and capture at
about the same time as ours. Counted from the ideal edge, every port to
register path would need hold buffers worth the whole insertion delay. The
reference is the flop with the lowest instance name, leaving out the RAM
macros, and escapes are dropped before names are compared. That way the flow
and the sign-off run on the flat routed netlist pick the same flop (for
``kgl_merge`` it is ``active_q``). While the clock is ideal, which covers
every synthesis figure below, the reference pin changes nothing.

The chip reset ``rst_n`` is a false path at ``kgl_top`` only. It is
asynchronous to ``clk`` and reaches nothing but ``kgl_reset_sync``, whose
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
     - synthesizes ``kgl_top`` with 16 blocks and times it at the slow corner
   * - ``make synth-unit KGL_UNIT=kgl_admit``
     - the same for one unit, by default at 4 blocks
   * - ``make pnr``
     - lays out each unit of ``PNR_UNITS`` at the layout size and checks it
   * - ``make pnr-reset``
     - resets the routed netlist of each unit of ``PNR_UNITS`` from X in
       Icarus
   * - ``make gate-test``
     - synthesizes ``kgl_top`` at the layout size and runs the chain test on
       the netlist in Verilator
   * - ``make gate-reset``
     - resets that ``kgl_top`` netlist from X in Icarus

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Sets
   * - ``SYN_UNIT_BLOCKS``
     - 4
     - ``NUM_BLOCKS`` of ``synth-unit``
   * - ``SYN_SAMPLE_WIDTH``
     - 14
     - ``SAMPLE_WIDTH`` of ``synth`` and ``synth-unit``
   * - ``SYN_MERGE_DEPTH``
     - 128
     - ``MERGE_DEPTH`` of ``synth`` and ``synth-unit``
   * - ``PNR_UNITS``
     - every unit but ``kgl_cascade``, smallest first
     - the units that ``pnr`` lays out
   * - ``PNR_BLOCKS``
     - 4
     - ``NUM_BLOCKS`` of ``pnr``, ``pnr-reset`` and ``gate-test``
   * - ``PNR_SAMPLE_WIDTH``
     - 12
     - ``SAMPLE_WIDTH`` of ``pnr``, ``pnr-reset`` and ``gate-test``
   * - ``PNR_MERGE_DEPTH``
     - 64
     - ``MERGE_DEPTH`` of ``pnr``, ``pnr-reset`` and ``gate-test``
   * - ``GATE_TEST``
     - ``kgl_top_sweep_small``
     - the test of ``dv/top/top.mk`` that ``gate-test`` runs on the netlist
   * - ``GATE_SEED``
     - 1
     - its seed
   * - ``GATE_PLUSARGS``
     - empty
     - further plusargs of its run
   * - ``PNR_RESET_STEM``
     - ``6_final``
     - the netlist that ``pnr-reset`` reads in each run folder
   * - ``NUM_CORES``
     - ``nproc``
     - threads of the flow

For example, ``make synth-unit KGL_UNIT=kgl_lane SYN_SAMPLE_WIDTH=12`` times
the lane with 12-bit samples, and ``make synth-unit KGL_UNIT=kgl_coinc
SYN_UNIT_BLOCKS=32`` times the coincidence unit at the largest block count.
Every build has a run folder of its own, named after the unit and the three
parameters (``kgl_lane_b4_w12_d128``), so several builds can run side by
side in one ``BUILD`` folder.

Synthesis is the flow's own (``make -f $FLOW_HOME/Makefile synth``) with the
slang front end, and OpenSTA (``sta``) then times the netlist with
``syn/sta.tcl``. Each ``kgl_`` submodule of the top module is kept as a
module of its own (``syn/synth.tcl``), so that the report can give cells,
area, flops and macros per instance. Deeper levels are flattened into their
parent. Note that slang gives every instance a module of its own, so the 16
lanes of ``kgl_top`` are 16 modules that are synthesized one by one, not one
module placed 16 times. Both targets start from a clean synthesis and fail
when a flow step fails, a Liberty cell is missing, ``check_setup`` finds an
unclocked or unconstrained point, or no path is constrained. A negative slack
does not fail them, because it is the figure we want to see.

The console and ``build/syn/<unit>_b<blocks>_w<width>_d<depth>.log`` show the
summary. The full report, with the detailed worst path of each group, is
``build/syn/reports/asap7/<unit>_b<blocks>_w<width>_d<depth>/base/sta_1_2_yosys_WC.rpt``.
It lists the following:

- cells, area, flops and macros per kept instance, where the row named after
  the top module holds its own logic
- the worst setup slack and the number of failing endpoints
- the worst path of each group, where ``clk`` holds the paths between
  registers and RAM macros, ``input`` the paths from input ports and
  ``output`` the paths to output ports
- the 20 worst endpoints with their start points and logic depth, which is
  the number of cells on the path after the launching flop or port

Synthesis buffers a high-fanout net only inside the module that drives it.
A net that fans out across a kept module boundary reaches placement
unbuffered, and its slack after synthesis is pessimistic until
``repair_design`` has run.

Layout
------

The whole chip is far past the 40,000 cells that one layout run can take
here, so ``make pnr`` lays out the units one by one at the smallest
legal build: 4 blocks, 12-bit samples and a merge depth of 64. Each unit is
taken whole. It runs the full flow (``finish``) from a clean start, with the
same ``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis, so every
port has its own minimum and maximum delay. The units go in order of their
cell count after synthesis at that size (``kgl_merge``, ``kgl_admit``,
``kgl_egress``, ``kgl_blockbuild``, ``kgl_lane``, ``kgl_ctrl``,
``kgl_coinc``), which is listed under Results. ``kgl_cascade`` is not in
``PNR_UNITS`` and has not been laid out. The lane has no block count,
and at 4 blocks ``kgl_ctrl`` and ``kgl_coinc`` are the smallest they can be,
so these three are laid out past 40,000 cells. Their detailed routing took
16.2 to 20.0 GB, so only one of them runs at a time.

A unit passes when all of the following hold:

- the flow finishes, which means every net is routed, because the detailed
  route step stops the run on an unrouted net
- the router's final DRC report (``5_route_drc.rpt``) lists no violation
- OpenSTA on the routed netlist (``6_final.v``) with its extracted
  parasitics finds no negative setup or hold slack at the slow corner (WC,
  SS, 0.63 V, 100 C) and none at the fast corner (BC, FF, 0.77 V, 0 C)

Both corners are read with ``syn/sta.tcl`` and ``syn/constraint.sdc``, and
their reports are ``sta_6_final_WC.rpt`` and ``sta_6_final_BC.rpt`` beside
the flow's own. The parasitics come from one extraction and serve both
corners. The runs live in ``build/syn/pnr``, away from the synthesis runs,
and the log of each is ``build/syn/pnr/<unit>_b4_w12_d64.log``. It ends with
the flow runtime, the router DRC count and both timing summaries. Set
``PNR_UNITS`` to run fewer units and ``NUM_CORES`` to leave cores for
others, for example ``make pnr PNR_UNITS=kgl_admit NUM_CORES=4``.

Netlist simulation
------------------

A release is signed off on a netlist that passes one top-level test and,
started from X, leaves reset with every control output known. Both run on
``kgl_top`` synthesized at the layout size, and the reset check also runs
on the routed netlist of every unit of ``PNR_UNITS``.

Top-level test on the netlist
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make gate-test`` synthesizes ``kgl_top`` at 4 blocks, 12-bit samples and
a merge depth of 64 with the same flow, configuration and SDC as ``make
synth``, in a run folder of its own (``build/syn/gate``). It then builds
the top-level testbench ``tb_kgl_top`` on the netlist in Verilator, with the
parameters and sources that ``dv/top/top.mk`` gives the build of
``GATE_TEST``, and runs the chain test of that size
(``+test=kgl_top_sweep_small``) on seed 1. The run passes as it would in
``make test``, with exit code 0, its ``PASS`` line and no error.

Three parts of the build stand in for what Verilator cannot read or the
netlist does not have:

- Verilator cannot read the UDP tables of the platform's cell models, so
  Yosys flattens the netlist into plain gates, with each cell replaced by
  its Liberty function from the slow-corner files, and drops the wires that
  only join two ports (``build/syn/gate/kgl_top_gates.v``). The clock gates
  have no function there and are not read. Synthesis does not use them,
  and a netlist that did would stop the flattening. Gates built from cell
  functions have no timing, like the Icarus runs below.
- The RAM macros are the models in ``rtl/macros``, as in the RTL tests.
- The netlist has no parameters, so the flattened copy has its top module
  renamed to ``kgl_top_netlist``, and ``syn/kgl_top_gate.sv``
  takes the place of ``kgl_top``. It has the RTL parameters and ports,
  stops the build when a bench asks for another size, and passes the ports
  through.

The bench drives and observes the ports only, and its stream checker
compares every packet on ``m_axis`` with the C model, as in the RTL run.
The test then reconciles the singles and counters of both blocks with the
model. The checkers that bind into the units are left out, because the
netlist has no such modules or nets. That includes ``kgl_top_model_chk``,
which compares lane hits and built singles with the model inside
``kgl_blockbuild``. A wrong hit or single that reaches the stream still
fails the test there, but one that is dropped on the way is no longer seen.
``kgl_top_chk`` binds to ``kgl_top`` but also reads eight internal nets, so
the gate build binds it to the ports alone (``syn/kgl_top_gate_bind.sv``)
and ties those inputs off. It takes ``rst_n`` in place of the synchronized
reset, which starts its checks two cycles early while the outputs are still
held quiet. Its drain check (``a_apply_after_drain``) and its admission
clear checks (``a_clear_after_singles`` and ``a_relock_clear_before_hits``)
have nothing to look at there, so they do not run on the netlist.

Reset from X
^^^^^^^^^^^^

``make gate-reset`` checks the synthesized ``kgl_top`` of ``gate-test``,
and ``make pnr-reset`` the routed netlist (``6_final.v``) of each unit of
``PNR_UNITS``. Both compile the netlist in Icarus with the platform's RVT
cell models (``*RVT*.v`` and ``empty.v`` from
``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and the RAM macro models of
``rtl/macros``. ``syn/reset_tb.py`` writes the bench from the port list of
the netlist's top module, and ``syn/kgl_reset_check.sv`` runs it. Every
flop and ``rst_n`` start at X. The bench asserts ``rst_n`` in the first
half cycle, holds it low for 4 cycles with every input idle, releases it
and runs 32 more cycles. At each falling clock edge, both in reset and
after it, every checked output must be known. Icarus ignores the
``specify`` blocks of the cell models (it prints a ``sorry`` for each), so
the run has zero delay.

Idle means that every input is held at zero except the ready inputs in the
table, which are held at one. An output is left out only where its flops
are not reset and it counts only while its valid, done or read strobe is
set. Both lists are in ``syn/syn.mk`` (``RESET_HIGH_<module>`` and
``RESET_PAYLOAD_<module>``).

.. list-table::
   :header-rows: 1

   * - Module
     - Inputs held at one
     - Outputs left out
   * - ``kgl_top``
     - ``m_axis_tready``, ``m_casc_tready``
     - ``m_casc_tdata``
   * - ``kgl_merge``
     - ``coinc_merge_single_ready``
     - ``merge_coinc_single``, ``merge_egress_single``
   * - ``kgl_admit``
     - none
     - ``admit_merge_head``, block and kind of ``admit_ctrl_event``
   * - ``kgl_egress``
     - ``m_axis_tready``
     - none
   * - ``kgl_blockbuild``
     - none
     - ``build_admit_single``, block and kind of ``build_ctrl_event``,
       ``build_ctrl_table_data``
   * - ``kgl_lane``
     - none
     - ``lane_build_hit``, ``lane_egress_snap_data``, all of
       ``lane_egress_snap_desc`` but the address, ``lane_ctrl_walk_data``
       (the walk table is never reset)
   * - ``kgl_ctrl``
     - none
     - ``ctrl_lane_walk_data``, ``ctrl_lane_walk_index``,
       ``ctrl_build_table_req`` (flops without reset, so that a reset cannot
       move or change a table write)
   * - ``kgl_coinc``
     - ``egress_coinc_prompt_ready``, ``egress_coinc_delayed_ready``
     - ``coinc_egress_prompt``, ``coinc_egress_delayed``

``pnr-reset`` fails for a unit of ``PNR_UNITS`` whose run folder holds no
routed netlist. To try the check before a layout exists, it can read the
netlists of ``synth-unit`` instead, for example ``make pnr-reset
PNR_DIR=$PWD/build/syn PNR_RESET_STEM=1_2_yosys`` after ``make synth-unit
KGL_UNIT=<unit> SYN_UNIT_BLOCKS=4 SYN_SAMPLE_WIDTH=12 SYN_MERGE_DEPTH=64``.

Results
-------

Each figure names the make target, the build and the commit it was measured
on. Flops do not include the RAM macros. Where a unit's RTL is the same on
two commits, we name the one it ran on. The synthesis figures are at the
slow corner with an ideal clock, 14-bit samples and a merge depth of 128
unless the text says otherwise.

Routed units
^^^^^^^^^^^^

``make pnr PNR_UNITS=<unit>`` at 4 blocks, 12-bit samples and a merge depth
of 64 gives the following. The ``kgl_merge`` row is from commit e753b7b,
whose merge RTL and ``syn/config.mk`` are the current ones, and the commits
of the other rows are given below. Cells are counted on the routed netlist without the
physical-only cells (tap, fill and decap), and the runtime is that of the
flow alone, on a shared machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Nets routed
     - Router DRC
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Runtime
     - Result
   * - ``kgl_merge``
     - 12,836
     - all
     - 0
     - 407.7
     - 36.5
     - 895.4
     - 23.2
     - 108 min
     - pass
   * - ``kgl_admit``
     - 18,923
     - all
     - 0
     - 184.8
     - 45.7
     - 769.0
     - 20.4
     - 81 min
     - pass
   * - ``kgl_egress``
     - 26,878
     - all
     - 0
     - 397.7
     - 30.1
     - 836.2
     - 16.7
     - 190 min
     - pass
   * - ``kgl_blockbuild``
     - 31,542
     - all
     - 0
     - 203.6
     - 42.0
     - 329.6
     - 0.1
     - 35 min
     - pass
   * - ``kgl_ctrl``
     - 64,264
     - all
     - 0
     - 545.6
     - 30.5
     - 883.5
     - 20.7
     - 96 min
     - pass
   * - ``kgl_lane``
     - 47,351
     - all
     - 0
     - 252.8
     - 24.1
     - 786.3
     - 18.3
     - 47 min
     - pass
   * - ``kgl_coinc``
     - 50,771
     - all
     - 0
     - 187.9
     - 24.7
     - 744.3
     - 21.4
     - 168 min
     - pass

The ``kgl_egress`` row is from commit 7ecc618, with the weighted rounds of
the singles list and the snapshot round hold, run with ``NUM_CORES=3``
beside the lane layout and a CI run. Its detailed routing was held for 36
minutes at its start to leave memory to the lane, which is counted in the
runtime, then took 74 minutes and peaked at 9.0 GB. The worst setup path at
the slow corner is a singles enable input into the singles queue's flop
storage (``ctrl_egress_singles_enable[1]`` to ``u_singles_queue``, 10 cells),
and the tightest hold path at the fast corner is the input
``coinc_egress_prompt`` straight into the write data of the prompt queue's
register file macro (16.7 ps). The first layout of the unit (commit 7c889a0)
missed hold at the fast corner by 2.9 ps on 12 paths from the input port
``coinc_egress_delayed`` straight into the write data pins of the delayed
queue's register file macro. The routed parasitics made those wires faster
than the estimates that CTS and global route repair against, so
``syn/config.mk`` sets ``HOLD_SLACK_MARGIN`` to 20 ps for every layout. Its
layout of commit 4778814, before the scheduler change and with rows cut 2 um
around the macros, had WC +333.9 / +35.2 ps and BC +835.6 / +10.3 ps.

The ``kgl_blockbuild`` row is from commit 2669f1d, with the table writes
decided from flops without reset and a flag for the captured word. It ran
with ``NUM_CORES=6`` beside the gate-level checks, and its detailed routing
took 17 minutes for five iterations (6,838 violations after the first, none
after the fifth) and peaked at 13.7 GB. The block builder has changed twice
since (033afb5, a position write without its own word is dropped, and
d074b3d, one flop per access state and a one-cycle table start). Layouts of
both with ``NUM_CORES=4`` were stopped in detailed routing to leave memory to
other runs, so the current block builder has not been laid out.
``syn/config.mk`` cuts rows 3 um around every macro (``MACRO_ROWS_HALO_X``
and ``_Y``), one more than the placement halo, because with rows cut at the
halo the resizer once put buffers into a sliver of rows between two
position table macros that the detailed placer could not legalize. The
worst setup path at the slow corner runs straight through the unit
(``lane_build_hit_valid[2]`` to ``build_ctrl_idle``, 5 cells). The tightest
hold path at the fast corner is a position write enable register into the
write enable of its macro, with 0.1 ps to spare. That is positive but thin,
and the flow's hold margin of 20 ps is applied before routing only. The
layout of commit 52f309f had WC +163.5 / +58.0 ps and BC +312.4 / +17.2 ps,
and that of the release block builder (commit f098847, 31,458 cells) WC
+111.7 / +26.4 ps and BC +283.4 / +20.7 ps. ``kgl_merge`` has no macro, so
the row cut does not change its layout.

The ``kgl_ctrl`` row is from commit f6de989, with the access states one
flop each, a one-cycle table start and an access taken only in its setup
cycle or in the first cycle after reset. The unit is the largest laid out
(9,729 flops). The detailed routing peaked at 19.7 GB, which is more than
this machine can give beside any other large build, so it was run with
``NUM_CORES=6`` and, from global routing on, nothing else beside it.
Detailed routing took 57 minutes for seven iterations (15,933 violations
after the first, none after the seventh). The worst setup path at the slow
corner runs from the input ``egress_ctrl_frame_taken`` into a frame-mark
count capture (``u_frame/current_counts_q[223]``, 8 cells), and the
tightest hold path at the fast corner is a block event input straight into
its counter stage (``lane_ctrl_events[12]`` to
``u_counters/g_block[1].events_s1_q[0]``, 20.7 ps). The layout of commit
2669f1d, before the access states became one flop each, had WC +456.3 /
+39.1 ps and BC +825.4 / +21.5 ps (64,389 cells), that of commit 0a58551
WC +522.0 / +19.2 ps and BC +887.3 / +17.1 ps, and that of the release
controller (commit a0f9315, 57,636 cells) WC +534.9 / +26.3 ps and BC
+884.0 / +19.6 ps, with a peak of 17.3 GB.

The ``kgl_coinc`` row is from commit 05737af, whose coincidence RTL is the
release's, run with ``NUM_CORES=6`` beside other builds. Its peak memory
was 17.3 GB in detailed routing, which took 68 minutes for five iterations
(12,077 violations after the first, none after the fifth). The worst setup
path at the slow corner is the input ``merge_coinc_progress[52]`` into the
input skid of the delayed window (16 cells), the same path that limits the
unit in synthesis, and the tightest hold path at the fast corner is a
setting input straight into its register (21.4 ps).

The ``kgl_lane`` row is from a copy of commit e67cb50 with the lane change
of efdde35, whose lane RTL is the current one, run with ``NUM_CORES=6``
beside other builds. Its detailed routing took 25 minutes for five
iterations (9,650 violations after the first, none after the fifth) and
peaked at 16.2 GB. The worst setup path at the slow corner is a setting
input into a CFT record register (``ctrl_lane_cfg[417]`` to
``u_cft/cft_record_ts[188]``, 17 cells), and the tightest hold path at the
fast corner is a setting input straight into a hold-off candidate register
of the arrival logic (``ctrl_lane_cfg[400]`` to
``u_hitdet/holdoff_candidate_q[5]``, 18.3 ps). The layout of the lane of
commit e753b7b had WC +273.1 / +27.8 ps and BC +787.8 / +14.5 ps with
46,079 cells.

The ``kgl_admit`` row is from commit f098847, with the buffer charge
that lasts until the release, the hold margin and the row cut, run with
``NUM_CORES=3`` beside other builds. Its peak memory was 6.8 GB. The worst
setup path at the slow corner is the horizon into the buffer's second-head
register (``ctrl_admit_horizon[25]`` to ``u_buffer/second_q[70]``, 17
cells), and the tightest hold path at the fast corner is a register into the
write data of the singles macro (20.4 ps). Its layout of commit 7c889a0, on
the earlier RTL and without the margin, had WC +166.5 / +34.7 ps and BC
+752.9 / +9.6 ps.

In ``kgl_merge`` the worst setup path at both corners is the horizon
compare (``ctrl_merge_horizon[2]`` to ``horizon_before_q[47]``, 12 cells).
It was laid out again with the hold margin and ran with ``NUM_CORES=2``
beside the lane layout and other builds. Its detailed router took 88
minutes and peaked at 4.5 GB. The earlier layout of
commit 7c889a0, without the margin, had WC +411.9 / +19.5 ps and BC +894.9 /
+19.2 ps.

``make pnr-reset`` passes on every layout of the table: ``kgl_merge`` of
commit e753b7b, ``kgl_lane`` of efdde35, ``kgl_egress`` of commit 7ecc618,
``kgl_blockbuild`` of commit 2669f1d, ``kgl_admit`` of commit f098847,
``kgl_ctrl`` of commit f6de989 and ``kgl_coinc`` of commit 05737af. Every control output of the routed
netlist is known at each of the 4 cycles in reset and the 32 cycles after
it.

Netlist checks
^^^^^^^^^^^^^^

On commit f6de989, with an APB access taken only in its setup cycle or in
the first cycle after reset, ``make gate-test`` and ``make gate-reset``
both pass. The netlist holds 446,043 cells and 42 RAM macros. The chain
test ran in full on it with the same stream as the RTL run (59 singles, 22
prompt coincidences, 7 frame marks and 254 beats) in 921 s of wall time,
beside a CI run and a unit synthesis. Every output of the netlist but
``m_casc_tdata`` is known in every cycle of reset and the 32 after it.
Flattening the netlist into gates took 3.4 minutes and 4.3 GB.

On commit d074b3d, with the access states one flop each, ``make
gate-test`` and ``make gate-reset`` both pass. The netlist holds 446,483
cells and 42 RAM macros. The chain test ran in full on it with the same
stream as the RTL run (59 singles, 22 prompt coincidences, 7 frame marks and
254 beats) in 1,189 s of wall time, beside a CI run and a layout. Every
output of the netlist but ``m_casc_tdata`` is known in every cycle of reset
and the 32 after it.

On commit 2669f1d, ``make gate-test`` and ``make gate-reset`` both pass.
The netlist at the layout size holds 445,522 cells and 42 RAM macros. The
chain test ran in full on it with the same stream as the RTL run of the same
commit (59 singles, 22 prompt coincidences, 7 frame marks and 254 beats) in
650 s of wall time, beside the layout of ``kgl_blockbuild``, with a peak of
6.3 GB in the Verilator build of the gate-level bench. On commit 930e29c,
with the block builder's last change, ``make gate-reset`` passes (every
output of the netlist but ``m_casc_tdata`` known in every cycle of reset and
the 32 after it), and the bench build of ``make gate-test`` was stopped to
leave memory to a layout, so the chain test did not run on that netlist.

On commit e97c4b1, whose RTL is the release's, both targets passed as well,
on a netlist of 347,310 cells, with the same stream in 851 s of wall time.
Flattening the netlist into gates took 2.5 minutes and 3.5 GB on commit
4778814. ``make pnr-reset
PNR_DIR=$PWD/build/syn PNR_RESET_STEM=1_2_yosys`` on commit 6ec8af6 passed
on the synthesized netlists of all seven units at the layout size, with the
outputs listed above left out, in 62 s.

Full chip
^^^^^^^^^

``make synth`` on commit 7ecc618 (16 blocks), whose RTL is the release's,
gives the following. The kept instances are summed by kind.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Flops
     - Macros
   * - 16 lanes (``g_lane[*].u_lane``)
     - 705,690
     - 127,357.2
     - 122,016
     - 96
   * - ``u_ctrl``
     - 157,336
     - 23,371.7
     - 31,326
     - 0
   * - ``u_coinc``
     - 146,556
     - 19,801.2
     - 18,729
     - 4
   * - ``u_blockbuild``
     - 56,826
     - 35,170.8
     - 8,461
     - 32
   * - ``u_admit``
     - 50,598
     - 7,137.2
     - 7,335
     - 2
   * - ``u_merge``
     - 46,406
     - 6,388.4
     - 6,728
     - 0
   * - ``u_egress``
     - 15,935
     - 3,968.2
     - 1,905
     - 8
   * - ``u_reset_sync``
     - 5
     - 0.9
     - 2
     - 0
   * - ``u_port_reset_sync``
     - 5
     - 0.9
     - 2
     - 0
   * - ``kgl_top``
     - 3
     - 0.4
     - 0
     - 0
   * - total
     - 1,179,360
     - 223,197.1
     - 196,504
     - 142

The worst setup slack is 396.8 ps and no endpoint fails. The worst path is
the prompt window's progress delay in ``kgl_coinc``
(``u_prompt.u_in_skid.out_data[103]`` to ``progress_delay_q[0][53]``, 27
cells), followed by the CFT crossing time of a lane (425.2 ps). The worst
input path has 1,003.5 ps and the worst output path 1,059.2 ps. The run took
141 minutes with ``NUM_CORES=2`` beside three layouts, and its peak memory
was 4.3 GB. The 16 lanes come out between 43,772 and 44,368 cells, because
the hierarchy is kept as described above and each lane is synthesized on its
own. On commit 8f3d9ce, before the later lane, controller, admission, coincidence and
egress changes, the full chip had 1,173,531 cells and 390.1 ps of slack.

``kgl_top`` holds its handshake outputs low in reset with a gate on each
(``apb_pready``, ``apb_pslverr`` and ``m_axis_tvalid``, and with the cascade
port ``m_casc_tvalid`` and ``s_casc_tready``). The gates take their reset
from a second synchronizer, ``u_port_reset_sync``, which drives nothing else
and which synthesis keeps as a module of its own. They do not use the
synchronized reset of the rest of the chip, because that net drives about
55,000 pins at 16 blocks and synthesis does not buffer it, and even once
buffered it would hold the output paths for the whole reset tree. On
2ce43ae, before the lane changes and before the gates, the full chip had
1,134,962 cells and 445.6 ps of slack.

Units at the layout size
^^^^^^^^^^^^^^^^^^^^^^^^

Each row was measured by ``make synth-unit KGL_UNIT=<unit>
SYN_UNIT_BLOCKS=4 SYN_SAMPLE_WIDTH=12 SYN_MERGE_DEPTH=64``, and no endpoint
fails. Of the units, only the lane and ``kgl_ctrl`` change between d31a00a
and 8f3d9ce.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area (um2)
     - Flops
     - Macros
     - Worst setup slack (ps)
   * - ``kgl_merge``
     - d31a00a
     - 12,170
     - 1,643.0
     - 1,722
     - 0
     - 527.0
   * - ``kgl_admit``
     - d31a00a
     - 18,327
     - 2,954.2
     - 2,825
     - 2
     - 309.3
   * - ``kgl_egress``
     - d31a00a
     - 25,875
     - 5,036.2
     - 4,530
     - 6
     - 582.5
   * - ``kgl_blockbuild``
     - d31a00a
     - 31,653
     - 11,211.9
     - 4,509
     - 8
     - 254.8
   * - ``kgl_lane``
     - 8f3d9ce
     - 44,623
     - 7,701.6
     - 7,495
     - 5
     - 563.0
   * - ``kgl_ctrl``
     - 8f3d9ce
     - 47,463
     - 6,781.8
     - 8,814
     - 0
     - 921.0
   * - ``kgl_coinc``
     - d31a00a
     - 50,675
     - 7,987.0
     - 7,890
     - 4
     - 463.6

The worst path of ``kgl_blockbuild`` runs straight through the unit
(``lane_build_hit_valid[2]`` to ``build_ctrl_idle``, 4 cells), so it has
only the 444 ps between the two port budgets. In ``kgl_admit`` it is the
horizon compare (``ctrl_admit_horizon[0]`` to ``at_horizon_s7``, 24 cells).

Units at 16 blocks
^^^^^^^^^^^^^^^^^^

Each row was measured by ``make synth-unit KGL_UNIT=<unit>
SYN_UNIT_BLOCKS=16``, and the lane by ``make synth-unit KGL_UNIT=kgl_lane``.
The runs on 2ce43ae of ``kgl_admit`` and ``kgl_merge`` predate the flops
column.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area (um2)
     - Flops
     - Macros
     - Worst setup slack (ps)
   * - ``kgl_lane``
     - 2ce43ae
     - 44,134
     - 7,936.9
     - 7,592
     - 6
     - 254.9
   * - ``kgl_lane``
     - 074fb0d
     - 46,816
     - 8,294.2
     - 7,806
     - 6
     - 531.4
   * - ``kgl_blockbuild``
     - 2ce43ae
     - 56,996
     - 35,386.8
     - 8,690
     - 32
     - 157.5
   * - ``kgl_blockbuild``
     - c65f04a
     - 56,369
     - 35,330.5
     - 8,691
     - 32
     - 157.5
   * - ``kgl_admit``
     - 2ce43ae
     - 49,743
     - 7,135.2
     -
     - 2
     - 304.0
   * - ``kgl_admit``
     - c65f04a
     - 48,590
     - 7,043.7
     - 7,197
     - 2
     - 304.0
   * - ``kgl_merge``
     - 2ce43ae
     - 49,443
     - 6,647.0
     -
     - 0
     - -235.9
   * - ``kgl_merge``
     - 074fb0d
     - 49,773
     - 6,668.4
     - 6,728
     - 0
     - 421.5
   * - ``kgl_coinc``
     - 2ce43ae
     - 149,859
     - 20,213.6
     - 19,095
     - 4
     - 387.3
   * - ``kgl_coinc``
     - c65f04a
     - 152,096
     - 20,467.7
     - 19,085
     - 4
     - 465.9
   * - ``kgl_coinc``
     - c56f52e
     - 151,745
     - 20,487.0
     - 19,185
     - 4
     - 415.3
   * - ``kgl_egress``
     - 2ce43ae
     - 18,372
     - 4,212.9
     - 1,938
     - 8
     - 369.5
   * - ``kgl_egress``
     - 1d36e1e
     - 19,399
     - 4,321.9
     - 1,927
     - 8
     - 330.7
   * - ``kgl_ctrl``
     - 2ce43ae
     - 167,167
     - 23,785.1
     - 31,358
     - 0
     - 613.0
   * - ``kgl_ctrl``
     - c65f04a
     - 167,239
     - 23,780.0
     - 31,359
     - 0
     - 613.0
   * - ``kgl_ctrl``
     - 75063d3
     - 167,809
     - 23,807.4
     - 31,326
     - 0
     - 612.0
   * - ``kgl_coinc``
     - fcf9fe0
     - 339,567
     - 43,447.7
     - 39,797
     - 4
     - 351.2
   * - ``kgl_cascade``
     - d3b365b
     - 36,643
     - 5,464.3
     - 5,690
     - 2
     - 134.5
   * - ``kgl_ctrl``
     - 0a58551
     - 184,915
     - 26,139.2
     - 33,864
     - 0
     - 742.5
   * - ``kgl_blockbuild``
     - 0a58551
     - 56,964
     - 35,390.4
     - 8,723
     - 32
     - 157.5
   * - ``kgl_ctrl``
     - 2669f1d
     - 185,093
     - 26,138.6
     - 33,888
     - 0
     - 766.6
   * - ``kgl_blockbuild``
     - 2669f1d
     - 56,437
     - 35,346.0
     - 8,724
     - 32
     - 157.5
   * - ``kgl_ctrl``
     - f6e4581
     - 184,994
     - 26,124.4
     - 33,887
     - 0
     - 831.2
   * - ``kgl_blockbuild``
     - f6e4581
     - 56,247
     - 35,328.0
     - 8,721
     - 32
     - 157.5
   * - ``kgl_ctrl``
     - f6de989
     - 184,803
     - 26,116.9
     - 33,887
     - 0
     - 877.4
   * - ``kgl_blockbuild``
     - f6de989
     - 56,220
     - 35,331.1
     - 8,721
     - 32
     - 157.5

The ``kgl_coinc`` row of fcf9fe0 runs on the ring of 32 blocks with the gap
rule, and its worst path is an input path (``casc_coinc_progress[0]`` into the
delayed window's input skid). The worst path of ``kgl_cascade`` is an input
path as well, from the time base port ``ctrl_casc_time_count`` to the
registered split horizon of the receive side (18 cells).
The ``kgl_coinc`` row of c56f52e has the delay line written as an original
leaves the two-way merge, and its worst path is an input path
(``merge_coinc_progress[52]`` through the copy-due compare to the input skid
of ``u_delayed``). The ``kgl_ctrl`` row of 75063d3 has the commit offer that
opens only at a slot. The lane with the dead-time line of a drain by the time
base (commit ed26f73), synthesized with ``SYN_SAMPLE_WIDTH=16``, has 49,900
cells, 8,239 flops and a worst setup slack of 504.7 ps, on an input path. The
one-gate change of the lane's lock logic in 5446d20 came after that run. The
lane of commit e6ef8eb, with the later changes of the lane's drain display,
tag error markers, overrange and stuck counts, abandoned instants and signed
channel threshold, has 49,895 cells, 8,259 flops and a worst setup slack of
500.6 ps at 16 bits, on an input path from ``ctrl_lane_cfg`` to the
pedestal difference in ingress. Its worst register-to-register path has
992.1 ps of slack. The lane of commit 0a58551, whose drain by instants keeps
the lost steps across an early relock, has 49,869 cells, 8,260 flops and a
worst setup slack of 481.1 ps at 16 bits, on the input path from
``ctrl_lane_time_step`` to the owed dead time in ``kgl_hitdet`` (17 cells).
The ``kgl_ctrl`` rows of 0a58551 have the cascade registers, the registered
walk write strobes and the admission clear at a relock. At both sizes the
worst path is the input ``sync`` into the APB read data register (16 cells
at 16 blocks, 14 at 32), and at 32 blocks the worst register-to-register
path has 772.2 ps. The ``kgl_blockbuild`` row of 0a58551 has the table
writes decided a cycle ahead, and its worst path still runs straight
through the unit.
The rows of 2669f1d have the table writes decided from flops without reset
and one-bit flags. The worst path of ``kgl_ctrl`` at 16 blocks is again the
input ``sync`` into the APB read data register (14 cells), and at 32 blocks
the input ``casc_ctrl_status[0]`` into the APB read stage (14 cells). The
worst path of ``kgl_blockbuild`` still runs straight through the unit
(``lane_build_hit_valid[14]`` to ``build_ctrl_idle``, 6 cells). The block
builder has two changes since 2669f1d (a position write without its own
word is dropped, and the access states of d074b3d). With both, in its row of
f6e4581, the worst path is the same. The ``kgl_ctrl`` row of f6e4581 has the APB access
states one flop each and the one-cycle table start of d074b3d, and its worst
path is again the input ``sync`` into the APB read data register (13
cells). At 32 blocks its worst path is the input ``casc_ctrl_status[1]``
into the APB read stage (14 cells). The rows of f6de989 add the access taken
only in its setup cycle or in the first cycle after reset, and the block
builder's start taken only when idle. The worst path of ``kgl_ctrl`` at 16
blocks is the input ``sync`` into the APB read data register (11 cells),
and at 32 blocks the same input into the same register (12 cells). The
worst path of ``kgl_blockbuild`` is the same as before.

The worst paths of the newest run of each unit at 16 blocks (the lane at
16 bits) are these.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Start point and endpoint
     - Cells
   * - ``kgl_lane``
     - 0a58551
     - ``ctrl_lane_time_step`` to ``u_hitdet/dead_owed_q[1]``
     - 17
   * - ``kgl_blockbuild``
     - f6de989
     - ``lane_build_hit_valid[14]`` to ``build_ctrl_idle``, straight through
     - 6
   * - ``kgl_admit``
     - c65f04a
     - ``ctrl_admit_horizon[0]`` to ``at_horizon_s7``
     - 25
   * - ``kgl_merge``
     - 074fb0d
     - ``ctrl_merge_horizon[0]`` to ``horizon_before_q[46]``
     - 13
   * - ``kgl_cascade``
     - d3b365b
     - ``ctrl_casc_time_count`` to the registered split horizon of the
       receive side
     - 18
   * - ``kgl_coinc``
     - fcf9fe0
     - ``casc_coinc_progress[0]`` to the input skid of ``u_delayed``
     - not recorded
   * - ``kgl_egress``
     - 1d36e1e
     - ``ctrl_egress_share_cfg[294]`` to ``u_snap_sched/deficit_q[58]``
     - 19
   * - ``kgl_ctrl``
     - f6de989
     - ``sync`` to ``u_apb/apb_prdata[16]``
     - 11

``kgl_merge`` drives its pop outputs to the admission unit from flops,
because a path straight through a unit has only the 444 ps between the two
port budgets. Its rows of 2ce43ae predate the flops and miss on the path from
``admit_merge_head_valid`` through the pop arbiter to
``merge_admit_pop_block``, by 235.9 ps at 16 blocks (14 cells, 5 failing
endpoints) and by 306.1 ps at 32. In the full chip of 2ce43ae the same path
ran from register to register and met with 495.1 ps. The lane row of
2ce43ae predates the registered hold-off candidates of ``kgl_hitdet``, and
its worst path is the hold-off (``ctrl_lane_cfg[429]`` to ``heff_q[5]``, 20
cells).

Units at 32 blocks
^^^^^^^^^^^^^^^^^^

The merge tree, the coincidence compare against every live window entry,
the egress block scheduling and the counter banks grow with the block
count, so we also time those units at 32 blocks. Each row was measured by
``make synth-unit KGL_UNIT=<unit> SYN_UNIT_BLOCKS=32``, and ``kgl_admit``
with ``SYN_MERGE_DEPTH=512`` as well. With the cascade port ``kgl_coinc`` of
the 32-block build holds a ring of 64 blocks, and the current ``kgl_coinc``
has not been synthesized at 32 blocks.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area (um2)
     - Flops
     - Macros
     - Worst setup slack (ps)
   * - ``kgl_merge``
     - 2ce43ae
     - 100,686
     - 13,398.2
     - 13,396
     - 0
     - -306.1
   * - ``kgl_merge``
     - 074fb0d
     - 100,629
     - 13,401.6
     - 13,402
     - 0
     - 463.7
   * - ``kgl_coinc``
     - c65f04a
     - 304,747
     - 39,086.4
     - 36,761
     - 4
     - 368.7
   * - ``kgl_egress``
     - 1d36e1e
     - 29,436
     - 6,022.1
     - 2,531
     - 10
     - 161.0
   * - ``kgl_egress``
     - 7ecc618
     - 26,208
     - 5,716.6
     - 2,529
     - 10
     - 413.9
   * - ``kgl_cascade``
     - d3b365b
     - 37,009
     - 5,493.9
     - 5,690
     - 2
     - 53.4
   * - ``kgl_ctrl``
     - 0a58551
     - 363,377
     - 51,128.3
     - 66,073
     - 0
     - 760.8
   * - ``kgl_ctrl``
     - 2669f1d
     - 362,528
     - 51,084.5
     - 66,097
     - 0
     - 884.5
   * - ``kgl_ctrl``
     - f6e4581
     - 363,043
     - 51,115.0
     - 66,096
     - 0
     - 854.4
   * - ``kgl_ctrl``
     - f6de989
     - 362,049
     - 51,025.2
     - 66,096
     - 0
     - 860.8
   * - ``kgl_ctrl``
     - 2ce43ae
     - 325,745
     - 46,386.9
     - 61,374
     - 0
     - 87.8
   * - ``kgl_ctrl``
     - c65f04a
     - 325,899
     - 46,394.5
     - 61,375
     - 0
     - 87.8
   * - ``kgl_admit`` (merge depth 512)
     - c65f04a
     - 116,530
     - 17,443.7
     - 16,419
     - 8
     - 276.9

The worst paths of the ``kgl_merge`` row of 074fb0d, the ``kgl_coinc`` row of
c65f04a, the ``kgl_egress`` row of 1d36e1e and the ``kgl_admit`` row of
c65f04a are the merge horizon compare (``ctrl_merge_horizon[1]`` to
``horizon_before_q[47]``, 14 cells), the delayed window's progress delay in
``kgl_coinc`` (``u_delayed/u_in_skid.out_data[1]`` to
``progress_delay_q[0][53]``, 28 cells), the snapshot deficit in ``kgl_egress``
(``ctrl_egress_share_cfg[524]`` to ``u_snap_sched/deficit_q[70]``, 23 cells)
and the pop block into the admission buffer's chain heads
(``merge_admit_pop_block[0]`` to ``u_buffer/chain_first_q[21]``, 21 cells).
``kgl_ctrl`` is discussed below.

The entry arrays of the coincidence windows are packed vectors, because Yosys
would infer memories from them, and at 32 blocks those of the delayed window
are larger than the 4,096 bits that the flow accepts. The 5-bit pointer of the
snapshot scheduler in ``kgl_egress`` carries ``fsm_encoding = "none"``. Yosys
would otherwise take it for a state machine whose control inputs include all
32 bits of the pick vector, and its FSM extraction would take far longer than
the rest of the synthesis. On commit 7ecc618, with the weighted rounds of the
singles list and the snapshot round hold, the worst path of ``kgl_egress`` at
32 blocks is a weight setting into the singles queues' unclaimed counts through
the round search and the take (``ctrl_egress_share_cfg[1169]`` to
``u_singles_queue/unclaimed[115]``, 20 cells, 413.9 ps), and the snapshot
deficit path no longer limits it.

Lane sample width
^^^^^^^^^^^^^^^^^

The lane has no block count, so these runs leave ``SYN_UNIT_BLOCKS`` at its
default. Each was measured by ``make synth-unit KGL_UNIT=kgl_lane
SYN_SAMPLE_WIDTH=<width>``.

.. list-table::
   :header-rows: 1

   * - Sample width
     - Commit
     - Cells
     - Area (um2)
     - Flops
     - Macros
     - Worst setup slack (ps)
   * - 12
     - 2ce43ae
     - 42,213
     - 7,382.4
     - 7,292
     - 5
     - 363.2
   * - 14
     - 2ce43ae
     - 44,134
     - 7,936.9
     - 7,592
     - 6
     - 254.9
   * - 12
     - c65f04a
     - 44,600
     - 7,696.3
     - 7,486
     - 5
     - 569.3
   * - 14
     - 074fb0d
     - 46,816
     - 8,294.2
     - 7,806
     - 6
     - 531.4
   * - 14
     - ecfdc77
     - 46,947
     - 8,309.7
     - 7,809
     - 6
     - 540.1
   * - 16
     - c65f04a
     - 49,768
     - 8,693.1
     - 8,126
     - 6
     - 508.8
   * - 16
     - 4fddb10
     - 49,551
     - 8,664.8
     - 8,135
     - 6
     - 503.7
   * - 16
     - 569efb3
     - 49,628
     - 8,670.6
     - 8,139
     - 6
     - 509.7
   * - 12
     - 48bc86e
     - 45,137
     - 7,782.6
     - 7,620
     - 5
     - 481.1
   * - 14
     - 48bc86e
     - 47,294
     - 8,375.2
     - 7,940
     - 6
     - 481.1

The run on ecfdc77 adds a later change to the dead-time count in
``kgl_hitdet``, and the one on 569efb3 the commit decision on the lock at the
start step (77 cells more than on 4fddb10, with the worst path unchanged).
On c65f04a, 074fb0d, ecfdc77, 4fddb10 and 569efb3 the worst path at every
width runs from the per-block settings into the address or read enable of
the ``u_mwd`` history macro (15 to 19 cells). The lane of 48bc86e is the
current one. At 12 and 14 bits its worst path is the input
``ctrl_lane_time_step`` into the owed dead time in ``kgl_hitdet``
(``u_hitdet/dead_owed_q[1]``, 17 cells), as at 16 bits on 0a58551, whose
lane RTL is the same. The later lane runs at 16 bits are described under
Units at 16 blocks.

What ``kgl_ctrl`` is made of
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``kgl_ctrl`` is the largest shared unit of the chip. On c65f04a it had
47,282 cells at 4 blocks and 167,239 at 16, about 10,000 per block, and on
0a58551 it has 184,915 at 16 blocks and 363,377 at 32, about 11,000 per
block. Nearly all of it is per-block state, as the split of the 16-block
run on 2ce43ae shows (``make synth-unit KGL_UNIT=kgl_ctrl
SYN_UNIT_BLOCKS=16``). On c65f04a no instance differs from it by more than
101 cells.

.. list-table::
   :header-rows: 1

   * - Instance
     - Contents
     - Cells
     - Area (um2)
     - Flops
   * - ``g_block[*].u_block`` (16)
     - shadow and active configuration copies
     - 78,530
     - 11,443
     - 16,480
   * - ``u_counters``
     - event counters and their word select
     - 53,796
     - 7,497
     - 8,737
   * - ``u_frame``
     - frame mark counter copies
     - 22,536
     - 3,209
     - 4,322
   * - ``u_regs``
     - global registers and pair map
     - 4,845
     - 672
     - 824
   * - ``u_apb``
     - APB protocol, decode and final read select
     - 3,645
     - 547
     - 697
   * - ``kgl_ctrl``
     - its own logic
     - 2,217
     - 189
     - 17
   * - ``u_time``
     - time base
     - 1,590
     - 228
     - 281
   * - total
     -
     - 167,167
     - 23,785
     - 31,358

Each ``u_block`` holds 1,030 flops, and 900 of them are the shadow and
active ``kgl_lane_cfg_t`` (450 bits each, 336 of which are the settings of
the four channels). ``u_counters`` holds 16 words of 32 bits per block, with
nine incrementers of its own per block and three shared event banks.
``u_frame`` keeps two copies of four 32-bit counters per block, one for the
mark the egress is sending and one for a boundary that arrives meanwhile.
The APB read multiplexer is spread out. Its first stage sits in every
``u_block`` and in ``u_counters``, and only the final select is in ``u_apb``,
which is why ``u_apb`` is small.

At 32 blocks the unit doubles to about 326,000 cells and 61,375 flops on
either commit. Its worst path (87.8 ps) is the write data register in ``u_apb`` driving 260
loads through one ``INVx1`` on its way to ``ctrl_lane_walk_data``. That net
crosses the module boundary unbuffered, which is the pessimism described
under Running, and at 16 blocks the same path has 613.0 ps. On commit
0a58551 the walk data leaves ``u_apb`` from a register of its own, and the
unit at 32 blocks has 363,377 cells, 66,073 flops and 760.8 ps of slack.

Not yet run
-----------

- ``make pnr`` lays out the units one by one at the smallest legal build.
  No routed netlist of ``kgl_top`` exists, and the detailed routing of the
  three largest units takes 16.2 to 20.0 GB, so only one of them can run at
  a time here, and ``kgl_ctrl`` only with no other build beside it.
- ``make gate-test`` covers one test on one seed at one build, and only the
  synthesized netlist.
- Synthesis is timed at the slow corner only. The fast corner and hold are
  checked only in the layout runs.
- ``kgl_blockbuild`` has not been synthesized at 32 blocks, and
  ``kgl_admit`` at 32 blocks only with a merge depth of 512. The current
  ``kgl_admit`` (changed in 1c21c29) and ``kgl_egress`` (changed in
  fcf9fe0) have not been synthesized at 16 or 32 blocks, nor the current
  ``kgl_coinc`` at 32 blocks.
- ``make synth`` has not been run on the chip with the cascade port, so the
  full-chip figures are those of release 1.0. ``kgl_cascade`` and the
  port's ``kgl_coinc`` and ``kgl_egress`` have no layout.
