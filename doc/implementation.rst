Implementation
==============

The block is synthesized and laid out with the OpenROAD flow on the ASAP7
platform at one 400 MHz clock. The files in ``syn`` hold one flow
configuration for every block, the timing constraints, the timing scripts and
the scripts that join the unit netlists under the top. The figures below are
taken after synthesis, before placement, so they are estimates with ideal
clocks and no wire load.

Running the flow
----------------

The flow must be on the path with ``FLOW_HOME`` set. Pass ``BUILD`` to put the
work folders outside the repository, and ``NUM_CORES`` to limit the threads of
each tool run.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make synth``
     - Synthesizes every unit of ``sdw_top`` alone (jac at N = 16), joins the
       netlists under the top and times the whole at the slow corner
   * - ``make -C syn synth-block SDW_BLOCK=<block>``
     - Synthesizes and times one block (``jac8`` or a unit name)
   * - ``make -C syn synth-units``
     - Synthesizes and times every unit but jac alone and names the ones that
       fail
   * - ``make pnr``
     - Runs the flow to a routed layout on every block of ``PNR_BLOCKS``,
       times each at both corners and checks the routed figures (see Place
       and route)
   * - ``make gls``
     - Checks the netlists of ``make synth`` in simulation: ``make
       gls-reset`` (reset of every unit netlist and of the glue) and ``make
       gls-top`` (``single_packet`` on the joined netlist), see Gate-level
       simulation
   * - ``make gls-units GLS_UNITS="<units>"``
     - Runs top-level cases (``GLS_CASE``, ``single_packet`` by default) with
       the netlists of the named units inside the RTL of the rest, see Unit
       netlists in the RTL

A unit is built from the common blocks and its own files
(``rtl/units/sdw_<unit>*.sv``). ``SDW_BLOCK=jac8`` takes ``rtl/sdw_jac8.f``.
Every timing step prints one line that starts with ``summary:`` and gives the
cells, the area, the worst slack (setup, and recovery in the unit runs) and
the two ends of the worst path. The full reports are written to
``reports/asap7/sdw_<block>/base`` in the work folder (``synth_timing.rpt`` for the worst paths, ``synth_endpoints.rpt`` for
the slack of every endpoint).

Full design
~~~~~~~~~~~

``make synth`` is hierarchical. The units are synthesized one by one with the
same configuration, and ``make -j2 synth NUM_CORES=2`` runs two at a time
with two threads each. A unit whose netlist is up to date is not synthesized
again, and a unit whose timing report is newer than its netlist and the
constraints is not timed again. The glue of
``sdw_top`` (the reset synchronizer and the wiring) is then synthesized with
every unit as a black box. ``syn/join_netlist.py`` joins the twelve unit
netlists under it and gives the inner modules of each unit a prefix, because
two units can hold the same parameter variant of a common block. OpenSTA
(``syn/sta_top.tcl``) times the joined netlist at the slow corner with the
constraints below, so the paths between units are timed with the real logic
on both sides. ``syn/unit_slack.py`` then prints the worst endpoint of every
unit among the 20,000 worst endpoints of the top's report. The last lines
give the cells of the joined netlist, counted by ``syn/join_netlist.py``, and
the sum of the cells, the area and the least slack of the unit runs.

A flat run of the whole design was not attempted. At 1.6 million cells it
would take well over an hour in ABC, going by the 26 minutes that the
flattened jac (461,426 cells) took on a shared machine.
The joined netlist is read by OpenSTA directly, because linking it into the
flow's database flattens it, which took 15 minutes for one unit and its
empty neighbours.

``make synth`` fails when a unit fails to synthesize, when the worst slack
of a unit run is negative or its summary line can't be read, and when the
worst slack of the joined top is negative, can't be read or differs from the
worst endpoint of its report (``syn/unit_slack.py``). The joined timing does
not check recovery and removal. The synchronizer output of ``sdw_top``
reaches the clears of every unit, several thousand of them, on one net,
which has no buffers before a layout of the top. An inverter driving 5,680
clear pins takes about 13 ns in the slow-corner tables. The reset tree of
the top is therefore not timed, and only the budget that the units are laid
out against (see Constraints) stands for it.

When a unit fails to synthesize, ``make synth`` still joins the others, with
an empty module in its place (``syn/unit_stub.py``), and times the rest. It
then ends with an error that names the unit, so an incomplete run never
passes. Paths into and out of an empty unit are not timed. The first line of
the joined netlist names the empty units (``Empty units: none`` when there
are none), and ``make gls`` refuses a netlist with any.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Front end
     - slang, ``SYNTH_ARGS = -noabc``
     - Reads the SystemVerilog of the sources as written
   * - ``SYNTH_OPERATIONS_ARGS``
     - ``-booth``
     - Booth multipliers and the Brent-Kung adders of Yosys instead of the
       flow's Kogge-Stone map. Synthesized alone, a 16x16 multiply takes 1,978
       cells instead of 3,654 at about the same delay, and a 40-bit
       three-input add 785 instead of 1,126 for about 50 ps more delay at the
       slow corner.
   * - ``ABC_AREA``
     - 1
     - The speed script of ABC took 8 minutes on the 100,000 cells of drift
       and would not finish the full design in an hour
   * - ``SYNTH_HIERARCHICAL``
     - 1, and 0 for jac, steer and the top glue
     - Keeps one module a submodule in the reports. jac and steer are
       flattened because ABC run once per element took about a minute each
       for the 103 elements of jac. The glue is flattened because the hierarchy pass cannot size
       a black box.
   * - Corners
     - ``WC`` for synthesis, ``WC BC`` for layout
     - Setup at the slow corner, hold at both
   * - Macros
     - ``fakeram7_64x256``, ``fakeram7_256x256``, ``fakeram_256x128``
     - The context store and the calibration banks
   * - ``MACRO_PLACE_HALO``
     - 2 um, and 4 um for cfg (``SDW_MACRO_HALO_cfg``)
     - Leaves room for the power grid beside the calibration macros of cfg,
       which the macro placer sets against the core edge (see Layout of cfg
       on the release 1.2 RTL)
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4,096 (flow default)
     - No array larger than this may be built from flops

The synthesis runs of the units time recovery and removal on the clears of
the flops. Before placement ``rst_n`` of a unit has an ideal driver and no
wire, as every data input has, so these checks hold the port budget and any
logic ahead of the clears. The buffer tree of ``rst_n`` is built at
placement and timed after routing.

Constraints
-----------

``syn/constraint.sdc`` holds the constraints of every block (times in ps).

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``core_clock`` on ``clk``
     - period 2,500, ideal latency ``tree_latency`` until the clock tree is
       built
   * - Virtual clock ``io_clock`` for the ports
     - period 2,500, source latency ``tree_latency``
   * - ``tree_latency``
     - 150, or the block's own figure from ``SDW_TREE_LATENCY``
   * - Hold side of the ports of cfg, sched and track
     - input and output minimum delays against the clock pin of one of the
       block's own flops (``SDW_HOLD_REFERENCE``)
   * - Clock uncertainty
     - 50 for setup, 20 for hold
   * - Input delay against ``io_clock``, max and min
     - 500 and 50
   * - Output delay against ``io_clock``, max and min
     - 500 and 50
   * - Input delay of ``rst_n`` against ``io_clock``, max and min
     - 500 and 50
   * - False path in ``sdw_top``
     - from ``rst_n`` to the two flops of ``sdw_rst_sync`` only, because
       ``rst_n`` asserts asynchronously there

The interface specification has the block leave reset on the second rising
edge after ``rst_n`` rises, which holds only when every flop leaves reset on
that edge. In every unit ``rst_n`` is the synchronizer output of the top,
wired to the clears of its flops, and is timed as a synchronous input. Its
input delays are the budget of the reset tree of the top, and the recovery
and removal checks at the clears hold the release to the clock edge.

Blocks laid out alone
~~~~~~~~~~~~~~~~~~~~~

Every port of a unit faces a flop of a neighbouring unit, and the flops of all
units hang off one top-level clock tree that gives them the same insertion
delay. In a block laid out alone the capturing flops see the delay of the
block's own tree, but an input delay counted from the ideal clock edge places
the launching flop at the root. Hold at every input then fails by about the
insertion delay, while setup at every input is optimistic by the same amount.
This is why hold repair on wr found 1,065 failing input paths and ran into the
buffer limit of the resizer.

The ports are therefore timed against the virtual clock ``io_clock``, whose
latency of 150 ps is the insertion delay budgeted for the flops of every
block. ``core_clock`` carries the same figure as ideal latency, so every path
is timed exactly as before until the clock tree is built, and the synthesis
figures below do not depend on it. After clock tree synthesis ``core_clock``
is propagated and the ports are timed against the real arrival at each flop.
The top-level tree must balance the flops of every block to one insertion
delay, so it reaches the clock pin of a block with a shorter tree later. Seen
from the clock pin of a block, the flops beyond its ports therefore sit at
the latency of the block's own tree, whatever the trees of the other blocks
are. A budget of 150 ps covers most blocks. A block whose tree comes out
longer is given its own figure in ``config.mk``
(``SDW_TREE_LATENCY_<block>``, exported to the constraints as
``SDW_TREE_LATENCY``), because its input setup and output hold checks would
otherwise be optimistic by the difference. The figure is set a few ps over
the tree of the block's last layout, since it must be known before the tree
is built. For cfg, whose tree grew with the dual banks, and for track, whose
first layout was not routed, it is set over the estimate after clock tree
synthesis. It is read when the block is synthesized and is written into every
later constraints file of the flow, so a block whose figure changes must be
laid out again from synthesis.

.. list-table::
   :header-rows: 1

   * - Block
     - ``tree_latency`` (ps)
     - Tree of the layout before (ps, WC)
   * - ``order_count``
     - 190
     - 184.8
   * - ``ctx_lookup``
     - 245
     - 238.0
   * - cfg
     - 430
     - 267.3 before the dual banks added two calibration macros, 417.7
       estimated after clock tree synthesis with them
   * - sched
     - 180
     - 174.6 on the release 1.2 RTL, with the pins of the track unit
   * - track
     - 310
     - 303.2 estimated after clock tree synthesis in a first layout, which
       was not routed. The routed tree of the current RTL reaches 255.1
   * - every other block and ``make synth``
     - 150
     - 147.8 or less

The hold repair after clock tree synthesis then times each output against
the block's own figure, which is where the output hold of these blocks
failed before (see Clock trees over the budget). Synthesis timing does not
change with the figure, because both clocks move together until the tree is
built.

The latency of ``io_clock`` is one figure for both corners, the slow-corner
tree, while the tree at the fast corner is 40 to 45% shorter. Output hold at
BC is therefore pessimistic by about the difference, which costs a few hold
buffers on the handful of outputs of ``order_count`` and ``ctx_lookup``. cfg
has about 3,600 output bits, most of them straight from the bank table
flops. At 300 ps each of them would have needed about 100 ps of hold buffers at
BC, some 8 buffers of 12 ps, far past the buffer limit of the resizer that a
first layout of cfg already met at a 20% utilization. ``config.mk``
therefore sets ``SDW_HOLD_REFERENCE`` for cfg. Its minimum input and output
delays are then given against ``core_clock`` with the clock pin of one of
its own flops as reference pin (the first in name order, ``abort_q``), and
its maximum delays stay on ``io_clock``. The arrival at that pin follows the
block's own tree at each corner, so hold at the ports is timed with the far
flop at the depth of that flop, and setup with the far flop at the budget.
The reference flop lies inside the spread of the tree (about 371 ps at WC,
where the tree spans 340.1 to 417.7 ps after clock tree synthesis), so the
port hold checks of cfg cover a far flop up to 20 ps later than ``abort_q``,
the hold uncertainty, and not one at the latest depth of the tree.

``config.mk`` sets ``SDW_HOLD_REFERENCE`` for sched and track as well. At
their own figures, timed against ``io_clock`` at the slow-corner latency,
the hold repair of sched stopped at the buffer limit of the resizer and
eight output ports of track missed hold at BC (see Layout of sched on the
release 1.2 RTL and Layout of track). Their reference is likewise the first
of their flops in name order.

The 50 ps minimum delays stand for the clock-to-output delay of the far flop.
Hold uncertainty is 20 ps, because period jitter does not act on a hold check
and only the skew between the trees of two blocks is left. Setup keeps 50 ps.

The latency of ``io_clock`` is given as source latency. The flow marks every
clock propagated after clock tree synthesis, and a propagated virtual clock
loses its network latency. A first layout of wr with network latency on
``io_clock`` therefore failed hold in the same way (783 endpoints, worst
-91 ps, stopped at the buffer limit). With source latency, hold repair after
clock tree synthesis of wr found no hold violation at its 20 ps margin.

Synthesis of the units
----------------------

The figures below come from the unit runs of release 1.1 (``make -C syn
unit-<unit>``), which synthesized every unit alone with the dual-polarized
arrays and timed it at the slow corner. Area includes the
macros. Slack is the worst setup slack of any path in ps, against the
2,500 ps clock with the setup uncertainty. The last column gives the cells of
the run before the dual-polarized arrays.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um^2)
     - Slack (ps)
     - Worst path
     - Cells before
   * - ingest
     - 3,202
     - 400
     - 1,167
     - ``sched_ingest_alloc_bank`` to ``marker_pending_q``
     - 2,947
   * - drift
     - 110,111
     - 13,339
     - 748
     - ``sched_all_desc[32]`` to ``u_pick/d1_q[30]``
     - 108,412
   * - cov
     - 256,639
     - 32,092
     - 1,173
     - a flop of ``u_array`` to ``u_array/prod_qi_s2[1][152]``
     - 243,235
   * - rvt
     - 88,001
     - 10,906
     - 949
     - ``e1_op_s1[189]`` to ``g_part[14].g_used.value_q[23]``
     - 88,001
   * - ctx
     - 127,869
     - 58,758
     - 1,035
     - ``cfg_ctx_epoch_zero`` to ``ctx_sched_evt[10]``
     - 127,663
   * - jac (N = 16)
     - 461,426
     - 49,060
     - 1,355
     - ``order_jac_ready`` to ``u_ctrl.step_q[4]``
     - 461,426
   * - order
     - 58,564
     - 7,546
     - 811
     - ``jac_order_beat[389]`` to ``lam_q[365]``
     - 58,564
   * - steer
     - 190,505
     - 21,699
     - 1,166
     - ``gain_round_q[1]`` through the operand select and a shared
       multiplier to a product register of the job constants
     - 190,505
   * - search
     - 331,954
     - 40,632
     - 798
     - ``steer_search_vec[248]`` to ``square_q[27]`` of the folded square of
       lane 13 in the norm
     - 339,688
   * - sched
     - 7,139
     - 994
     - 1,572
     - ``cfg_sched_ctrl[152]`` to ``stat_q[126]``
     - 7,151
   * - cfg
     - 20,283
     - 8,914
     - 1,418
     - ``sched_cfg_stat[2]`` to ``pkt_count_q[14]``
     - 19,641
   * - wr
     - 5,835
     - 832
     - 1,281
     - ``cfg_wr_ring[67]`` to ``full_events_q[16]``
     - 5,849

Every unit meets the 2.5 ns clock at the slow corner before placement. In
every unit but cov, rvt and steer the worst path starts at an input port, so it
includes the 500 ps input delay of the constraints. Inside the full design
every such input comes from a flop of the sending unit.

The sources of jac, search, steer, order, rvt and ctx, the common blocks
and the sine table are the same as before the dual-polarized arrays, so
these six were synthesized on those sources. cfg grew by 642 cells and
2,954 um^2 with its two further calibration macros, cov by 13,404 cells with
its four snapshot buffers, and drift by 1,699 cells. The figures before for
search (339,688) and ctx (127,663) were taken before the zoom 1 elevation
factor was limited to jobs of two or more sources and before ctx gained its
matrix size parameter, and neither unit was synthesized in between.

``sdw_jac8_top`` was not synthesized again with the settings above. Its last
figures (184,650 cells and 973 ps) were taken with the Kogge-Stone adder map.

Unit runs of release 1.2
~~~~~~~~~~~~~~~~~~~~~~~~

Release 1.2 adds ``sdw_track`` between search and wr. The figures below
come from the unit runs of ``make synth`` on the current RTL, which ran as
one command from no netlist, with layouts beside it on the shared machine,
and passed. It took 36.4 minutes and at most 4.9 GB (``/usr/bin/time -v``).
Every unit run times recovery and removal from ``rst_n`` as well as setup,
and the slack below is that of its summary line, the worst of setup and
recovery. The last column gives the figures of release 1.1 from the table
above.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um^2)
     - Slack (ps)
     - Worst path
     - Release 1.1
   * - ingest
     - 3,404
     - 415.7
     - 1,093.4
     - ``sched_ingest_alloc_bank`` to ``u_skid.spare_data_q[0]``
     - 3,202 cells, 1,167 ps
   * - drift
     - 110,875
     - 13,364.4
     - 868.5
     - ``sched_all_desc[32]`` to ``u_pick/d1_q[30]``
     - 110,111 cells, 748 ps
   * - cov
     - 255,880
     - 31,991.4
     - 1,151.4
     - a flop of ``u_array`` to ``u_array/prod_ii_s2[1][122]``
     - 256,639 cells, 1,173 ps
   * - rvt
     - 87,543
     - 10,872.3
     - 1,005.4
     - ``e1_op_s1[621]`` to ``g_part[66].g_used.value_q[21]``
     - 88,001 cells, 949 ps
   * - ctx
     - 128,605
     - 58,837.9
     - 1,035.3
     - ``cfg_ctx_epoch_zero`` to ``ctx_sched_evt[14]``
     - 127,869 cells, 1,035 ps
   * - jac (N = 16)
     - 461,962
     - 49,127.7
     - 1,308.7
     - ``ctx_jac_valid`` to ``u_ctrl.step_q[3]``
     - 461,426 cells, 1,355 ps
   * - order
     - 59,372
     - 7,641.7
     - 894.8
     - ``jac_order_beat[397]`` to ``lam_q[455]``
     - 58,564 cells, 811 ps
   * - steer
     - 190,346
     - 21,710.6
     - 1,191.3
     - ``gain_round_q[1]`` to ``load_prod_y_s2[1][128]``
     - 190,505 cells, 1,166 ps
   * - search
     - 331,962
     - 40,633.5
     - 797.9
     - ``steer_search_vec[248]`` to ``square_q[27]`` of the folded square of
       lane 13 in the norm
     - 331,954 cells, 798 ps
   * - track
     - 26,281
     - 6,267.1
     - 1,204.5
     - ``u_filter/u_mul/state_q[3]`` to ``u_filter/u_mul/prod_q[28]``
     - new
   * - sched
     - 9,232
     - 1,351.8
     - 1,208.3
     - ``cfg_sched_ctrl[285]`` to the output ``sched_cfg_stat[2]``
     - 7,139 cells, 1,572 ps
   * - cfg
     - 21,448
     - 9,044.3
     - 1,419.1
     - ``sched_cfg_stat[2]`` to ``pkt_count_q[14]``
     - 20,283 cells, 1,418 ps
   * - wr
     - 6,488
     - 937.0
     - 1,288.5
     - ``cfg_wr_ring[66]`` to ``stall_cycles_q[1]``
     - 5,835 cells, 1,281 ps

Every unit meets the 2.5 ns clock at the slow corner before placement. The
units hold 1,693,398 cells and 252,195.4 um^2 in all, and search has the
least slack. The joined netlist is described in Release 1.2.

Every synthesis run also writes the cells and area of its block by
submodule (``syn/unit_cells.py`` on the Yosys statistics of the flow) to
``<block>.cells.txt`` in the work folder and prints it. Each level lists the
block's own logic first and then its submodules, largest first, with their
share of the block. ``make -C syn cells-<block>`` prints the report of the
last run again. jac and steer are flattened before mapping, so their reports
hold one line.

Track unit
~~~~~~~~~~

``sdw_track`` was synthesized alone as it reached the release 1.2 sources,
with ``make -C syn unit-track NUM_CORES=2`` into ``build/synth``. It took
1.5 minutes and 0.44 GB and meets the clock. Its worst path runs inside the
shared multiplier, from the state register ``u_filter/u_mul/state_q[3]`` to
``u_filter/u_mul/prod_q[28]``.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um^2)
     - Slack (ps)
   * - track
     - 26,280
     - 6,266.3
     - 1,204.5

Its cells by submodule, from the report of the same run, are below. The area
there is that of the Yosys statistics, 41.1 um^2 less in all than the area of
the timing run.

.. list-table::
   :header-rows: 1

   * - Submodule
     - Cells
     - Share
     - Area (um^2)
   * - own logic of ``sdw_track`` (input buffer, job fields, output register)
     - 4,885
     - 18.6%
     - 790.4
   * - ``u_filter`` (``sdw_track_filter``), own logic with the sequencer and
       the reciprocal
     - 7,701
     - 29.3%
     - 987.9
   * - ``u_filter.u_mul`` (``sdw_track_mul``), the one multiplier
     - 5,175
     - 19.7%
     - 578.4
   * - ``u_filter.u_cordic`` (``sdw_track_cordic``), the one iterative
       CORDIC with its arctangent table
     - 1,987
     - 7.6%
     - 226.1
   * - ``u_store`` (``sdw_track_store``), valid, used and zero-epoch bits
       and the sweep counters
     - 5,446
     - 20.7%
     - 720.6
   * - ``u_store.u_ram`` (``sdw_ram_sp``), the ``fakeram7_256x256`` macro and
       its read hold register
     - 1,086
     - 4.1%
     - 2,921.8
   * - total
     - 26,280
     - 100%
     - 6,225.2

Run again on the sources that connect track in ``sdw_top``, where only
signal names of ``sdw_track_filter`` changed for its checker, the unit gave
26,281 cells (one more, in the own logic of ``u_filter``), 6,266.4 um^2 and
the same slack and worst path. The first layout of track was made from the
first run's sources, and the second, whose figures are in the layout table,
from the final sources (26,281 cells after synthesis).

The unit is sized to one record per Jacobi solve (2,917 cycles), with one
iterative CORDIC and one multiplier shared by every step of the filter, as
the track specification asks. At 26,281 cells it is under the 40,000 cells
of a unit laid out whole, so ``PNR_BLOCKS`` holds ``track`` as the whole
unit with its store macro.

Area of cov and order
~~~~~~~~~~~~~~~~~~~~~

Before the area changes cov took 357,078 cells and order 183,150, with the flow's
Kogge-Stone adders and plain multiplier arrays.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before
     - After
     - Changes
   * - cov
     - 357,078 cells, 41,572 um^2
     - 243,235 cells, 30,648 um^2
     - Booth multipliers and Brent-Kung adders (flow), normalization pass
       four entries a cycle instead of eight
   * - order
     - 183,150 cells, 20,247 um^2
     - 57,701 cells, 7,456 um^2
     - Booth multipliers and Brent-Kung adders (flow), gain removal by two
       multipliers instead of sixteen, one MDL lane instead of four

In cov the 64 multipliers of the sixteen CMACs dominate (about 127,000 cells
at 1,978 each), followed by their 32 three-input 40-bit adders. Both are
fixed by the requirements, so the flow setting was the main lever there.
In order the 16 multipliers of 24x25 bits that removed the residual gain
from all sixteen entries of a vector at once dominated. The budget of 100
cycles a job leaves room to do them two at a time, and the same holds for the
four MDL terms. Every existing cov and order case still passes bit for bit,
and the order job stays well inside its budget (the order unit
specification, section Cycle behaviour, gives the cycles it takes).

Area of steer and search
~~~~~~~~~~~~~~~~~~~~~~~~

Steer and search served two azimuth pairs a cycle on the coarse grid, with
two steer lanes and two cost lanes. They now have one of each, which handles
one pair a cycle on the coarse grid and one point a cycle in the zooms. The
coarse scan of a job at E = 30 then takes 1,801 cycles in place of 901. No
arithmetic width changed. With one lane and the rule before, every steer
and search case and the four top-level latency cases passed bit for bit
against the model of that rule. The search figures after the change include
the re-centred zoom windows and the separation rule of the search
specification, which pass every steer, search and top-level case against
the model of the new rule.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before
     - After
     - Changes
   * - steer
     - 390,625 cells, 44,235 um^2, 1,184 ps
     - 190,505 cells, 21,699 um^2, 1,166 ps
     - one lane (217,317 cells, 24,595 um^2 and 1,214 ps with that change
       alone), job constants by four shared multipliers over four cycles in
       place of sixteen
   * - search
     - 638,125 cells, 75,121 um^2, 918 ps
     - 340,351 cells, 41,019 um^2, 781 ps
     - one cost lane, the 16 squares of the norm and the halves of the six
       squares of p + q and p - q by folded partial products, the unused
       steering lanes cleared in smoothing mode, re-centred zoom windows and
       the separation rule
   * - search cycles of the longest job
     - 1,312 measured (D = 3, E = 30), 1,400 limit
     - 2,477 measured over the unit cases, 2,578 counted for three
       candidates walking to their bound, 2,600 limit
     - one pair a cycle (900 cycles more), re-centred windows

Steer and search together now take 530,856 cells (62,718 um^2), against
1,028,750 cells (119,356 um^2) before.

The zoom 1 elevation factor of smoothing jobs (search specification, section
Zooms) adds a 2-bit factor to every candidate, two more centre limits and
the three comparisons of the re-centring rule. Both blocks were synthesized
again alone with ``make -C syn synth-block SDW_BLOCK=<block> NUM_CORES=1``.
The rows of search in the tables of this document are from before the
factor.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um^2)
     - Slack (ps)
     - Worst path
   * - search
     - 339,688 (340,351 before)
     - 41,049 (41,019 before)
     - 781 (781 before)
     - ``steer_search_vec[113]`` to ``square_q[30]`` of the folded square of
       lane 5 in the norm
   * - ``search_zoom``
     - 6,194 (4,818 before)
     - 697
     - 1,158
     - ``limit_el``, with the 500 ps input delay, through the choice of the
       first centre to ``centre_el_q``

The worst path of search stays in the norm, outside the zoom. The factor adds
no cycle. The longest job of the search cases now takes 2,477 cycles
(``walk_worst_smooth``), and the top-level latency cases gave 5,581, 13,602, 13,587
and 13,577 cycles, as before.

The figure of 930,867 cells for search given before was out of date. Its
multipliers were mapped at about 5,100 cells each, against 3,255 to 3,522
with the Booth map of the flow. The 638,125 cells above
were measured again on the unchanged unit, and so were the 390,625 cells of
steer.

The folded square adds every cross product of two bits once at twice its
weight. In a test module synthesized alone, a 19-bit square mapped to 1,745
cells folded and to 3,522 as a Booth multiply of the value by itself. In the
unit, the norm with its 16 squares now takes 36,575 cells, where each lane
took 61,936 before (16 multiplies of 3,522 and the adder tree), and each
28-bit square of p + q or p - q takes 3,907 cells in place of 5,415. Each of
the 48 product multipliers (18 by 19 bits) takes 3,255 cells, and together
they are about half of search. The non-maximum suppression takes 84,974
cells with its four row buffers of 120 costs, and the zoom and separation
logic 6,101.

Full design
-----------

The full design of release 1.1 was synthesized with the dual-polarized
arrays, with jac at N = 16. The units were synthesized one at a time by the unit rule of
``syn/Makefile`` (``make -C syn unit-<unit> NUM_CORES=2``) into one work
folder, and ``make -C syn synth-join`` then joined the netlists and timed the
whole at the slow corner. Area is the sum of the unit runs above.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,661,274 in the joined netlist (1,661,269 in the twelve units and
       five cells of glue), 20 of them memory macros
   * - Area
     - 245,152 um^2 for the units, macros included
   * - Worst setup slack
     - 949 ps, inside rvt (``e1_op_s1[189]`` to ``g_part[14].g_used.value_q[23]``)
   * - Total negative slack
     - 0
   * - Run time
     - 25 minutes for the glue, the join and the timing, 4.7 GB for
       OpenSTA. On the shared machine the units took from under a minute
       (sched, wr) to 13 minutes (jac) each, synthesis and timing together.

Against the run before the dual-polarized arrays (1,653,750 cells and
240,864 um^2), the design gained 7,524 cells and 4,288 um^2, most of them in
cov (13,404 cells) and cfg (2,954 um^2 with its two further macros), while
search came out 8,397 cells smaller than in that run (see Synthesis of the
units).

The twenty worst paths of the top all lie inside rvt, from the first stage of
the add network to the part buffer, as in the unit run. In the joined netlist
the worst endpoint of order has 951 ps and that of drift 988 ps, where the
unit runs give 811 ps and 748 ps, because their worst paths there start at an
input port with the 500 ps input delay.

The worst path into each unit in the joined netlist, printed by
``syn/sta_top.tcl`` as ``unit_input`` lines, is where the paths between units
end:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Worst path through its inputs
   * - drift
     - 1,003
     - read register of a calibration macro in cfg (``rd_macro_q[0]``) to
       ``u_drift/u_cal/xq_s1[30]``
   * - search
     - 1,049
     - ``u_sched/sched_all_abort`` to ``u_search/u_nms/col_base_q[5]``
   * - jac, order
     - 1,112
     - ``u_sched/sched_all_abort`` to ``u_jac/u_ctrl.step_q[4]``
   * - steer
     - 1,206
     - ``u_sched/sched_all_abort`` to ``u_steer/load_pos_x_s1[0][62]``
   * - ctx
     - 1,269
     - ``u_sched/sched_all_abort`` to ``u_ctx/u_merge/step_q[4]``
   * - wr
     - 1,289
     - ``m_axi_bresp[0]`` to ``u_wr/head_q[20]``
   * - cov
     - 1,301
     - ``u_sched/sched_all_abort`` to ``u_cov/u_array/snap_i_q[0][50]``
   * - rvt
     - 1,324
     - ``u_sched/sched_all_abort`` to ``u_rvt/g_entry[78].re_q[10]``
   * - cfg, sched
     - 1,371
     - ``u_ingest/u_skid.spare_valid_q`` through sched to ``u_cfg/pkt_count_q[14]``
   * - ingest
     - 1,435
     - ``u_cfg/active_bank_q`` to ``u_ingest/marker_pending_q``

The abort pulse of sched reaches every unit and is the longest path between
units after the calibration read into drift. It leaves sched from one flop, so it is one of the first nets the
resizer must buffer at placement.

No path fails 2,500 ps, so no unit has a path to pipeline.

Release 1.2
~~~~~~~~~~~

The joined netlist holds the thirteen unit netlists of Unit runs of
release 1.2 under the glue of the ``sdw_top`` that connects track. It was
made by the ``make synth`` described there.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,693,403 in the joined netlist (1,693,398 in the thirteen units and
       five cells of glue), 21 of them memory macros
   * - Area
     - 252,195.4 um^2, the sum of the unit runs, macros included
   * - Worst setup slack
     - 963.3 ps, inside order (``u_order/scale_src_q[0]`` to
       ``u_order/vec_prod_q[0][42]``)
   * - Failing endpoints
     - none among the 20,194 worst endpoints of the report
   * - Run time
     - 36.4 minutes for the whole ``make synth`` from no netlist, 4.9 GB at
       most

The design is 32,129 cells and about 7,043 um^2 larger than in release 1.1,
of which track brings 26,281 cells and 6,267 um^2. The worst endpoints of
order (963.3 ps), jac (967.5 ps), search (974.0 ps), drift (992.2 ps), rvt
(1,005.4 ps), track (1,093.9 ps), steer (1,138.3 ps), cov (1,151.4 ps) and
ctx (1,196.3 ps) are among those listed, and those of ingest, sched, cfg and
wr are not. The worst path of order in the joined netlist runs between two
of its flops, where its unit run gives 894.8 ps on a path from an input port
with the 500 ps input delay. The abort pulse of sched into jac (967.5 ps) is
the longest path between units, ahead of that into search (974.0 ps) and the
calibration read into drift (992.2 ps):

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Worst path through its inputs
   * - jac, order
     - 967.5
     - ``u_sched/sched_all_abort`` to ``u_jac/u_ctrl.step_q[3]``
   * - search
     - 974.0
     - ``u_sched/sched_all_abort`` to ``u_search/u_nms/col_base_q[5]``
   * - drift
     - 992.2
     - ``u_cfg/u_tab/rd_macro_q[0]`` to ``u_drift/u_cal/xi_s1[30]``
   * - track
     - 1,093.9
     - ``u_sched/sched_all_abort`` to ``u_track/u_filter/axis_q[0]``
   * - steer
     - 1,138.3
     - ``u_sched/sched_all_abort`` to ``u_steer/load_pos_x_s1[0][62]``
   * - cov
     - 1,186.6
     - ``u_sched/sched_all_abort`` to ``u_cov/u_queue.in_ready``
   * - ctx
     - 1,196.3
     - ``u_sched/sched_all_abort`` to ``u_ctx/u_merge/scale_in_q[10]``
   * - rvt
     - 1,212.5
     - ``u_sched/sched_all_abort`` to ``u_rvt/g_entry[121].re_q[0]``
   * - wr
     - 1,300.4
     - ``m_axi_bresp[0]`` to ``u_wr/head_q[20]``
   * - ingest, sched
     - 1,382.4
     - ``u_cfg/active_bank_q`` to ``u_ingest/u_skid.spare_data_q[0]``
   * - cfg
     - 1,408.8
     - ``u_ingest/open_q`` to ``u_cfg/pkt_count_q[14]``

Gate-level simulation
---------------------

``make gls`` checks the netlists of ``make synth`` in simulation, with
zero-delay cells: the reset of every unit netlist and of the glue in Icarus,
and the top-level case ``single_packet`` on the joined netlist
(``build/synth/top/joined/results/asap7/sdw_top/base/1_2_yosys.v``) in
Verilator. The checks and their results are in :doc:`verification` (Gate
level). The target is outside CI, because it needs the synthesized netlists.

The top-level case runs with the vectors of the bit-true model and the
checks of the RTL run, with two differences. The bound checkers and cover
checkers of ``rtl/sdw_check.f`` are not built, because they bind to RTL
names that the netlist no longer has. The context write-back monitor taps
the fourteen matrix RAM wrappers by their netlist names (``SDW_CTX_NETLIST``), since
synthesis keeps each generate scope and instance as one escaped name.

Cell models
~~~~~~~~~~~

The platform's Verilog models of the standard cells drive each cell function
through the delayed nets of a specify block, which Verilator ignores, so
``syn/liberty_cells.py`` writes models from the slow-corner Liberty files of
the flow at build time. It reads the ``function`` of every output pin and
the ``ff`` and ``latch`` groups with their clear and preset. It then writes
the netlist again with every cell instance replaced by the function of its
cell, as continuous assignments and one ``always`` block for each flop
(``build/gls/sdw_top_cells.v`` for the joined netlist and
``build/gls/units/sdw_<unit>_cells.v`` for each unit). The memory macros, the units and their
submodules stay instances with their names. On drift alone (108,412 cells)
the Icarus compile took 1.26 GB with a module for each cell and 0.77 GB with
the cells written inline. A Verilator build of the unit with cell modules was
stopped after 19 minutes (7 CPU minutes) at 1.7 GB, still in Verilator, where
the inline netlist built completely in 11 minutes (4 CPU minutes) at 0.8 GB.

A flop whose clear and preset were both active keeps the value of both when
one of them is released, where Liberty gives the value of the one still
active. In the unit netlists and the glue every flop with both inputs has
one of them tied inactive, so this case does not arise.

Before it writes the netlist, ``make -C syn gls-cells`` checks the
generator on eleven cells (AO21, OAI22, XOR2, MAJ, A2O1A1O1I, the flops
DFFASRHQN, DFFHQN, DFFLQ and SDFH, the latch DHL and TIEHI). Each model is
simulated in Icarus, once as a module and once written inline, over every
input combination of a logic cell or a walk of 400 single-pin changes of a
flop or latch, and every output is compared with the value that the Liberty
groups give in Python.

The memory macros are modelled in ``dv/gls/sdw_gls_macros.sv``: single port,
one-cycle read, and an unknown output after a write or an idle cycle, which
the RAM wrapper must hold over. The platform's behavioural model of
``fakeram_256x128`` ORs the write data into the stored word, so it is not
used.

Memory and run time
~~~~~~~~~~~~~~~~~~~

Every simulator build and run of ``make gls`` is stopped past ``GLS_MEMORY``
GB of address space (14 by default) or ``GLS_TIMEOUT`` seconds (7,200), so a
build that outgrows the machine fails rather than starving other jobs.
``/usr/bin/time -v`` reports the time and peak memory of every step in the
logs under ``build/gls``. ``GLS_JOBS`` (2) sets both the reset checks run at
once and the units built at once by ``make gls-top``.

Build of the joined netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gls-top`` builds the testbench on the joined netlist unit by unit, so
that no step holds the whole netlist. ``dv/gls/build_top.py`` splits
``build/gls/sdw_top_cells.v`` into one file per unit under
``build/gls/parts`` and builds every unit of ``GLS_LIB_UNITS`` alone, first
with Verilator (``--lib-create``) and then with its C++ compile, into a
library and a wrapper module under ``build/gls/obj/lib/<unit>``. The wrapper
has the name and ports of the unit. The last step verilates the testbench,
the glue of ``sdw_top``, the units that stay with it and the wrappers, and
links the libraries into ``build/gls/obj/top/Vtb_top``. ``GLS_JOBS`` units
are built at once, largest first, each compiled with one job, and the last
step compiles with ``GLS_JOBS`` jobs. A unit whose part and options are
unchanged is not built again. Every step runs under the limits above and
prints its time and peak memory, and its logs are in its own folder.

A unit stays in the last step when the testbench reads inside it, because a
library hides its insides. The script finds such a unit by its instance in a
hierarchical path of the testbench (``u_dut.u_ctx`` for the context
write-back monitor), so ctx is built with the testbench.

What is simulated does not change. Every module of the joined netlist is in
exactly one step, and every step takes the same Verilator options
(``GLS_VCOMMON``) and C++ options (``GLS_CFLAGS``, every level ``-O0``) as
the one-step build did. A wrapper calls its library on every change of its
inputs and on every edge of its clock and reset, and the library's flop
outputs reach the wrapper's outputs in the same scheduling region as a flop
of the testbench step. The initial value of every flop and macro word is
still drawn at random from the seed (``--x-initial unique``), but a library
draws its own values, so they differ from those of a flat build of the same
netlist.

The build was split because the one-step build no longer fits the shared
machine. On the release 1.1 netlist (1,661,274 cells) Verilator held 11.4 GB
for 38 minutes, and then each of the two compilers of the largest files held
5.1 to 6.6 GB. That compile was killed by the out-of-memory handler while a
layout ran beside it. Fewer compile jobs and smaller output files do not
help Verilator, whose memory grows with the whole netlist, and each C++ file
includes the header of the whole model. With one step per unit, Verilator
and the compilers only ever hold one unit. The drift netlist (110,111 cells)
took 1.3 minutes and 0.79 GB in Verilator and 2.2 minutes in its C++
compile, at most 0.30 GB for each compiler.

The wrapper was checked on its own before the joined netlist was built.
``single_packet`` with the drift netlist built as a library inside the RTL
of release 1.1 passed with the record equal to the model and a latency of
5,581 cycles, as in the RTL run, and so did the same case with the netlists
of ingest, order, sched, cfg and wr as five libraries, cfg with its
calibration macros. These builds were run by hand with the commands of the
script and ``dv/gls/run_gls.py``.

Unit netlists in the RTL
~~~~~~~~~~~~~~~~~~~~~~~~

``make gls-units`` builds the top-level testbench with the netlists of the
units in ``GLS_UNITS`` inside the RTL of the rest of ``sdw_top`` and runs
every case of ``GLS_CASE`` on that one build. Use it to check the netlists
of a few units with any top-level case. It is a smaller build than the whole
netlist, and it is not a substitute for ``make gls``. For example, the
tracking cases below ran with::

   make gls-units GLS_UNITS="ctx track sched cfg wr" GLS_JOBS=2 \
     GLS_CASE="single_packet track_basic track_abort track_epoch track_walk_rtl"

The target writes the cell models of each unit to
``build/gls_units/sdw_<unit>_cells.v`` and builds the testbench in one
Verilator step into ``build/gls_units/obj/top``. Each case then runs as in
``make gls-top``: ``dv/gls/run_gls.py`` writes the model's vectors, runs
the binary with the seed of the case and replays the records of a replayed
case, as ``dv/run_tests.py`` does for the RTL. It prints the latency line
of the testbench, when the case has one, and the time and peak memory of
the simulation. The target fails if the build or any case fails. The
bound checkers are not built, as in ``make gls-top``.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``GLS_UNITS``
     - ``ingest ctx``
     - Units whose netlists replace their RTL
   * - ``GLS_CASE``
     - ``single_packet``
     - Top-level cases of ``dv/tests.list`` to run, in order
   * - ``GLS_SEED``
     - ``nominal``
     - Seed name of every case in ``GLS_CASE``
   * - ``GLS_JOBS``
     - 2
     - Jobs of the Verilator step and of the C++ compile
   * - ``GLS_MEMORY``
     - 14
     - Address space limit in GB of each build step and of each simulation
   * - ``GLS_TIMEOUT``
     - 7,200
     - Wall-clock limit in seconds of each build step and of each
       simulation
   * - ``BUILD``
     - ``build``
     - Folder whose ``synth`` results are read and under which
       ``gls_units`` is written

A case listed with another seed name (``track_stress mixed_walk``) needs a
target run of its own. To avoid the rebuild, you can run it on the binary
that is already built::

   python3 dv/gls/run_gls.py --build build/gls_units --case track_stress --seed-name mixed_walk

The target reads only ``<unit>.status`` and
``<unit>/results/asap7/sdw_<unit>/base/1_2_yosys.v`` of each unit under
``BUILD/synth``. To use the netlists of another work folder without writing
into it, give a ``BUILD`` of your own whose ``synth`` folder holds copies of
these files. A symbolic link to the folder or hard links (``cp -al``) also
work, but then a ``make synth`` or an edit in that ``BUILD`` can reach the
original files.

Results of release 1.2
~~~~~~~~~~~~~~~~~~~~~~

The checks below ran on earlier netlists of release 1.2, whose cells are
given in the table, and on their joined netlist of 1,689,945 cells, on the
shared machine. The netlists of Unit runs of release 1.2 are not the ones
checked here.

``make gls-reset`` (``GLS_JOBS=2``) ran beside a layout of track and took
27.5 minutes, at most 3.2 GB. Twelve of the thirteen units and the glue
passed both runs. cov failed its second run, in which the payload of
``drift_cov_smp`` is unknown while ``drift_cov_valid`` is low:
``cov_drift_ready`` is unknown in each of the 40 cycles after reset. Its
RTL gives the ready as ``running_q && queue_in_ready &&
(drift_cov_smp.eop || pol_free[in_pol])``, so the ready depends on the
sample's end-of-packet bit and polarization, which are undefined while the
valid is low. The first run, with known inputs, passes. cov has not changed
since release 1.1, which had no reset check, so the failure dates from the
dual-polarized arrays.

cov's ready now also requires ``drift_cov_valid``. cov was synthesized again
(``make -C syn unit-cov``, 255,871 cells, 31,990.1 um^2, 1,151.4 ps of
slack), and its reset check passed both runs (``python3 dv/gls/run_reset.py
--synth build/synth --units cov --no-glue``, 905 s). The joined netlist with
it has 1,689,177 cells and the same worst slack, 949.2 ps in rvt (``make -C
syn synth-join``). With that cov netlist in the RTL of the other units,
``single_packet`` passes at 5,573 cycles (``make gls-units GLS_UNITS=cov``).
The other rows below are those of the run on the earlier netlists, and the
final run on the new joined netlist is described below (Final run of
release 1.2).

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Outputs checked (bits)
     - Excluded (bits)
     - Icarus compile
     - Result
   * - ingest
     - 3,202
     - 5 (5)
     - 3 (159)
     - 0.5 s, 0.03 GB
     - passed
   * - drift
     - 110,111
     - 4 (4)
     - 3 (86)
     - 39 s, 0.75 GB
     - passed
   * - cov
     - 256,639
     - 3 (3)
     - 2 (420)
     - 720 s, 1.80 GB
     - failed, ``cov_drift_ready`` unknown with unknown payloads
   * - rvt
     - 88,001
     - 2 (2)
     - 1 (215)
     - 132 s, 0.51 GB
     - passed
   * - ctx
     - 126,969
     - 4 (33)
     - 1 (244)
     - 72 s, 0.79 GB
     - passed
   * - jac
     - 461,426
     - 2 (2)
     - 1 (464)
     - 1,057 s, 3.09 GB
     - passed
   * - order
     - 58,564
     - 2 (2)
     - 1 (953)
     - 29 s, 0.37 GB
     - passed
   * - steer
     - 190,505
     - 1 (1)
     - 1 (338)
     - 259 s, 1.42 GB
     - passed
   * - search
     - 331,954
     - 5 (5)
     - 3 (286)
     - 137 s, 2.36 GB
     - passed
   * - track
     - 26,281
     - 2 (2)
     - 1 (284)
     - 5.4 s, 0.18 GB
     - passed
   * - sched
     - 9,012
     - 13 (1,908)
     - 0
     - 8.0 s, 0.07 GB
     - passed
   * - cfg
     - 20,874
     - 20 (553)
     - 2 (3,198)
     - 11.5 s, 0.16 GB
     - passed
   * - wr
     - 6,402
     - 16 (169)
     - 2 (104)
     - 1.6 s, 0.05 GB
     - passed
   * - glue of ``sdw_top``
     - 5
     - 27 (242)
     - 0
     - 0.6 s, 0.03 GB
     - passed

``make gls-top`` (``GLS_JOBS=2``) ran next, with no layout beside it, and
passed in 45.2 minutes: ``single_packet`` on the joined netlist wrote the
model's record and context write-back with a latency of 5,573 cycles, as in
the RTL run of release 1.2. The cell models took about 3 minutes (1,689,924
cells written as functions), the build 38 minutes and the case 216 s. No
step held more than 2.9 GB, and the two steps that ran at once never held
more than 5.5 GB together (the Verilator steps of jac and search). ctx stayed
in the testbench step for the context write-back monitor, and the other
twelve units were built as libraries.

.. list-table::
   :header-rows: 1

   * - Step
     - Verilator (min, GB)
     - C++ compile (min, GB)
   * - jac
     - 5.1, 2.89
     - 13.8, 0.47
   * - search
     - 4.3, 2.62
     - 14.5, 0.44
   * - cov
     - 2.7, 1.71
     - 7.7, 0.37
   * - steer
     - 1.7, 1.30
     - 6.2, 0.33
   * - drift
     - 1.1, 0.76
     - 3.7, 0.28
   * - rvt
     - 1.0, 0.56
     - 2.6, 0.28
   * - order
     - 0.6, 0.39
     - 1.7, 0.29
   * - track
     - 0.2, 0.20
     - 0.9, 0.28
   * - cfg
     - 0.2, 0.17
     - 0.8, 0.28
   * - sched
     - 0.1, 0.09
     - 0.6, 0.28
   * - wr
     - 0.1, 0.06
     - 0.6, 0.28
   * - ingest
     - under 0.1, 0.04
     - 0.5, 0.28
   * - testbench, with the glue and ctx
     - 1.7, 0.94
     - 1.9, 0.32 (two jobs)

Against the one-step build of release 1.1 (11.4 GB and 38 minutes in
Verilator alone, then a compile that was killed), the Verilator steps add up
to 18.9 minutes and the compiles to 55.5 minutes, and the largest step needs
a quarter of the memory. Each compile ran with one job at 0.3 to 0.5 GB, so
the build fits on the shared machine beside the simulation builds of other
work. It was not run beside a layout.

Final run of release 1.2
~~~~~~~~~~~~~~~~~~~~~~~~

``make gls GLS_JOBS=6 GLS_MEMORY=16`` then ran as one command on the joined
netlist with the resynthesized cov (1,689,177 cells), alone on the machine
apart from the model and simulation work of other changes. No layout ran
beside it. It passed in 43.7 minutes, and no process held more than
3.2 GB. ``make gls-reset`` took 16.8 minutes: all thirteen unit netlists and
the glue passed both runs (14 passed, 0 failed), and jac (1,005 s, 3.09 GB
in its compile) and cov (642 s, 1.80 GB) took longest. ``make gls-top``
took 27.0 minutes. It wrote the cell models in 2.4 minutes and built the
testbench with the twelve unit libraries in 21.6 minutes, since
six steps ran at once and the build is bounded by the compiles of search
(13.2 minutes) and jac (12.6 minutes). ``single_packet`` then wrote the
model's record and context write-back with a latency of 5,573 cycles, as in
the RTL run, in 167 s.

Gate level of the current RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on the current RTL gave 1,693,403 cells joined, with a worst
slack of 963.3 ps (order) in the joined timing and 797.9 ps (search) in the
unit runs, in 43.0 minutes at most 4.9 GB. ``make gls-reset GLS_JOBS=2``
then passed for all thirteen unit netlists and the glue (14 passed, 0
failed) in 14.2 minutes at most 3.2 GB, and ``make gls-top GLS_JOBS=2``
built the testbench and ran ``single_packet`` in 25.8 minutes at most 3.0
GB, with a latency of 5,580 cycles as in the RTL run. The cases below then
ran on the same binary with ``python3 dv/gls/run_gls.py --build build/gls
--case <case> --seed-name nominal``, two at a time. Each wrote the records
and context write-backs of the model, byte for byte those of its RTL run,
at the latencies of the RTL run.

.. list-table::
   :header-rows: 1

   * - Case
     - Records
     - Latency max and mean (cycles)
     - Run time (s)
   * - ``spread_settled_hop``
     - 27
     - 11,041 and 10,063
     - 1,391
   * - ``spread_alternating``
     - 24
     - 11,057 and 9,961
     - 1,084
   * - ``spread_random_hops``
     - 36
     - 11,022 and 10,297
     - 1,541
   * - ``load_busy_edges``
     - none
     - none
     - 263
   * - ``spread_gain_at_grant``
     - 10
     - 8,254 and 5,845
     - 851
   * - ``track_basic``
     - 43
     - 11,205 and 9,930
     - 1,907
   * - ``track_walk_rtl``
     - 20
     - 11,192 and 10,712
     - 856

Angle tracking on the unit netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``single_packet`` leaves tracking disabled at reset, so ``make gls-top`` does
not reach the tracking path. The 26 top-level tracking cases of
``dv/tests.list`` were therefore run with ``make gls-units`` on the release
1.2 netlists of the five units that tracking touches: ctx (the slot index in
its lookup event), track, sched, cfg and wr, 189,538 cells in all (126,969,
26,281, 9,012, 20,874 and 6,402). The other units stayed RTL.

The first thirteen cases of the table ran on one build. The first five ran
with the command of Unit netlists in the RTL, and the other eight ran on the
same binary with ``dv/gls/run_gls.py``, one at a time::

   python3 dv/gls/run_gls.py --build build/gls_units --case <case> --seed-name <seed> \
     --design "the netlists of ctx track sched cfg wr in the RTL of sdw_top"

The eleven cases from ``track_registers`` on were added to the list later,
some with testbench commands of their own, so the testbench was built again on
the same netlists by the same target with ``GLS_CASE`` set to
``single_packet`` and the eleven cases. ``single_packet`` passed again at
5,573 cycles as the control. The target was stopped after
``track_registers``, and the other ten cases ran on its binary with
``dv/gls/run_gls.py``, two at a time. The two ``track_stress_moving`` cases
came last. Neither the testbench nor the RTL had changed since the second
build, so they ran on its binary with ``dv/gls/run_gls.py``, both at once.

The cell models of the five units took 2.3 minutes, including the generator's
self-test, and were reused by the second build. Verilator took 2.3 and 2.2
minutes at 1.48 GB, and the C++ compile 2.0 and 2.1 minutes at 1.16 GB (two
jobs). The machine was running other simulations and a gate-level build at
the same time, so the times are those of a loaded machine.

Every case passed, with every record and context write-back equal to the
model's. The same cases were run in RTL on the commit of each build with
``python3 dv/run_tests.py --jobs 1 --unit top --case <case>``, with the
bound checkers. They passed as well. The records of every gate-level run,
and the context write-backs and event logs of the replayed cases, were equal
to those of the RTL run byte for byte (``cmp``), so in the replayed cases
every grant, TLAST, abort, reset and record fell in the same cycle. Every
simulation held 22 to 23 MB.

.. list-table::
   :header-rows: 1

   * - Case and seed
     - Records
     - Latency, max and mean (cycles)
     - Gate-level case (s)
     - Simulation (s)
     - RTL case (s)
     - Result
   * - ``single_packet`` nominal
     - 1
     - 5,573, 5,573
     - 10
     - 8
     - 2
     - passed
   * - ``track_basic`` nominal
     - 43
     - 11,203, 9,930
     - 166
     - 152
     - 12
     - passed
   * - ``track_abort`` nominal
     - 81
     - 10,793, 5,089
     - 494
     - 480
     - 24
     - passed, replay passed
   * - ``track_epoch`` nominal
     - 36
     - 10,572, 9,883
     - 151
     - 144
     - 11
     - passed, replay passed
   * - ``track_walk_rtl`` nominal
     - 20
     - 11,186, 10,710
     - 94
     - 89
     - 6
     - passed
   * - ``track_eviction`` nominal
     - 15
     - 11,139, 8,751
     - 57
     - 50
     - 5
     - passed
   * - ``track_drop_mode`` nominal
     - 10, of which 4 dropped
     - 11,038, 5,009
     - 52
     - 50
     - 4
     - passed
   * - ``track_write_error`` nominal
     - 5
     - 11,021, 7,330
     - 33
     - 31
     - 3
     - passed
   * - ``track_latency`` nominal
     - 8
     - 11,105, 9,048
     - 57
     - 54
     - 4
     - passed
   * - ``track_use_case_3`` sustained_walk
     - 96
     - 11,973, 11,665
     - 417
     - 396
     - 27
     - passed
   * - ``track_stress`` mixed_walk
     - 85
     - not printed
     - 267
     - 254
     - 13
     - passed, replay passed
   * - ``track_stress`` stress_walk_010
     - 92
     - not printed
     - 275
     - 262
     - 13
     - passed, replay passed
   * - ``track_stress`` stress_walk_047
     - 93
     - not printed
     - 193
     - 179
     - 13
     - passed, replay passed
   * - ``track_registers`` nominal
     - 71
     - 11,145, 6,810
     - 667
     - 641
     - 39
     - passed
   * - ``track_gain_edges`` nominal
     - 75
     - 11,246, 10,462
     - 586
     - 564
     - 25
     - passed
   * - ``track_gate_edges`` nominal
     - 54
     - 11,130, 9,864
     - 368
     - 350
     - 25
     - passed
   * - ``track_capture_in_flight`` nominal
     - 36
     - 11,194, 10,856
     - 199
     - 174
     - 19
     - passed
   * - ``track_capture_held`` nominal
     - 24
     - 10,983, 7,610
     - 140
     - 132
     - 8
     - passed, replay passed
   * - ``track_enable_toggle`` nominal
     - 27
     - 11,182, 9,564
     - 87
     - 81
     - 11
     - passed
   * - ``track_modes`` nominal
     - 59
     - 11,323, 7,460
     - 239
     - 229
     - 19
     - passed
   * - ``track_angle_corners`` nominal
     - 29
     - 11,204, 10,555
     - 150
     - 131
     - 26
     - passed
   * - ``track_updates_saturate`` nominal
     - 260
     - 11,347, 11,128
     - 1,480
     - 1,416
     - 97
     - passed
   * - ``track_reset`` nominal
     - 21
     - not printed
     - 87
     - 80
     - 11
     - passed, replay passed
   * - ``track_abort_table`` nominal
     - 64
     - 10,899, 7,722
     - 342
     - 330
     - 15
     - passed, replay passed
   * - ``track_stress_moving`` coasting_walk
     - 160
     - not printed
     - 425
     - 407
     - 34
     - passed, replay passed
   * - ``track_stress_moving`` turning_walk
     - 148
     - not printed
     - 485
     - 461
     - 36
     - passed, replay passed

The case times include the vectors and the replay, and the simulation time
is that of the binary alone. The testbench prints no latency for a replayed
case. The latencies of ``track_abort``, ``track_epoch``,
``track_capture_held`` and ``track_abort_table`` are taken from their event
logs, as the cycle of record N less the TLAST of packet N, and are equal in
the RTL run. The event logs of ``track_stress``, ``track_stress_moving`` and
``track_reset`` do not pair records with packets across the resets of the
session, so no latency is given for them.

To look for values that depend on the random initial state of the flops and
macro words, ``single_packet``, ``track_basic``, ``track_walk_rtl`` and
``track_epoch`` ran three more times on the same vectors with other
initial-state seeds (``+verilator+seed+11``, 22 and 33 in place of the
case's own seed, the rest of the command as in ``dv/run_tests.py``). All 12
runs passed with the latencies above, and the replays of ``track_epoch``
passed. Verilator has no unknown value, so an unknown value after reset
shows up only when one of these draws changes a record. ``make gls-reset``
checks the outputs of every unit netlist after a reset from unknown values,
in Icarus.

These runs do not replace a tracking case on the joined netlist. ``make
gls-top`` runs ``single_packet`` only, and no tracking case has run on the
netlists of all thirteen units together. The bound checkers, the track
checker among them, are not built at gate level.

Place and route
---------------

``make pnr`` takes every block of ``PNR_BLOCKS`` through the flow to a
finished layout with the configuration and constraints above, times the
routed block at both corners with ``syn/sta_route.tcl`` and ends with the
table of ``syn/pnr_report.py``. The routed timing gives setup and hold of
the two clocks and recovery and removal of the clears at WC and BC. It fails
when any block fails a check, and a block with ``rst_n`` whose recovery or
removal check is missing fails too. The datapath submodules (``jac_dpe``,
``jac_ope``, ``jac_vpe``, ``rvt_root2``, ``steer_sine``) have no reset
port, and their table shows a dash for these checks. Run
one block with ``make -C syn pnr PNR_BLOCKS=<block> NUM_CORES=2``. Keep a
block under about 25,000 cells, because 60,000 cells need 18 GB of the
24 GB machine and the blocks are laid out two at a time beside other work.
The detailed router took 6.9 GB for ``ctx_lookup`` (19,664 cells after
layout, two threads) and 12.2 GB for cfg (29,494 cells with its hold
buffers, four threads).

Blocks
~~~~~~

A unit of up to 40,000 cells is laid out whole. ingest, sched and wr are
under 10,000 cells, cfg has 21,448 and track, new in release 1.2, has 26,281
with its track store macro (``fakeram7_256x256``), which is in the macro lists of
every block. A larger unit is laid out as its largest submodule
under about 25,000 cells, built with the parameters it has inside the unit
and selected by a block name (``jac_dpe`` builds ``sdw_jac_dpe``). A
submodule block reads the files of its unit, and ``config.mk`` gives its
parameters in ``VERILOG_TOP_PARAMS``. The
Jacobi array at N = 8 is laid out as its three PE types and its controller.

.. list-table::
   :header-rows: 1

   * - Block
     - Module and parameters
     - Cells after synthesis
   * - ``ingest``, ``sched``, ``wr``, ``cfg``
     - the units whole
     - 3,404, 9,232, 6,488, 21,448
   * - ``track``
     - ``sdw_track`` whole with its defaults (``TICK_CYCLES`` 400,
       ``SWEEP_LOG2`` 30), with the track store macro
     - 26,281
   * - ``jac_dpe``
     - ``sdw_jac_dpe``, ``W`` 31 (diagonal PE of the array at N = 8)
     - 6,036
   * - ``jac_ope``
     - ``sdw_jac_ope``, ``W`` 31, ``XCHG_SHIFT`` 4'hF (off-diagonal PE)
     - 8,794
   * - ``jac_vpe``
     - ``sdw_jac_vpe``, ``W`` 25, ``FRAC`` 22, ``DIAG`` 0 (vector PE)
     - 3,570
   * - ``jac_ctrl``
     - ``sdw_jac_ctrl``, ``N`` 8, ``LOAD_BEAT_W`` 5, ``COL_W`` 4
     - 532
   * - ``order_count``
     - ``sdw_order_count`` with its ``sdw_order_log2``
     - 20,990
   * - ``order_log2``
     - ``sdw_order_log2`` with its defaults
     - 2,404
   * - ``drift_pick``
     - ``sdw_drift_pick`` (no parameters)
     - 9,385
   * - ``rvt_root2``
     - ``sdw_rvt_root2``, ``IN_W`` 27
     - 2,706
   * - ``ctx_lookup``
     - ``sdw_ctx_lookup``, ``TICK_CYCLES`` 400, ``SWEEP_LOG2`` 30, with its
       two tag macros (``fakeram7_64x256``)
     - 17,055
   * - ``steer_sine``
     - ``sdw_steer_sine``, ``TURN_W`` 22, ``COSINE`` 1
     - 11,968
   * - ``search_zoom``
     - ``sdw_search_zoom`` (no parameters)
     - 6,194 (4,818 before the zoom 1 elevation factor)

At N = 8 the Jacobi array holds 4 diagonal, 6 off-diagonal and 16 vector
PEs and one controller, about 134,600 cells with the figures above. The
184,650 cells of ``sdw_jac8_top`` were taken with the Kogge-Stone adder map,
so the two are not compared. Of the four ``XCHG_SHIFT`` variants of the
off-diagonal PE, the block takes 4'hF because it halves all four exchanged
entries. The vector PE block is an off-diagonal one, as 12 of the 16 are.
The cell counts of the submodule blocks come from their own synthesis
(``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk
SDW_BLOCK=<block> synth``), and those of the whole units and of
``order_count`` are from the current RTL (see Unit runs of release 1.2).

The submodule of each large unit was chosen from the synthesis of its
candidates alone, as listed below. Most of the cells of every one of these
units are outside the block that stands for it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Block
     - Other submodules and the reason they were not taken
   * - drift (108,412 cells)
     - ``drift_pick``
     - ``sdw_drift_rx`` is 34,941 cells, over the size. ``sdw_drift_cal``
       is 17,275 cells with its default side type, but drift gives it a
       struct type, and the flow passes top parameters to slang with
       ``-G``, which takes no type. The two ``sdw_drift_vec`` are 5,194
       cells each.
   * - cov (243,235)
     - none
     - ``sdw_cov_array`` holds the sixteen CMACs (about 127,000 cells of
       multipliers alone) as logic of its own, and ``sdw_cov`` holds only
       the array and its input FIFO, so no submodule fits.
   * - rvt (88,001)
     - ``rvt_root2``
     - The only submodule, two instances. The rest of rvt (about 82,600
       cells) is the part buffer and the add network in ``sdw_rvt``
       itself.
   * - ctx (127,046)
     - ``ctx_lookup``
     - ``sdw_ctx_merge`` holds nine ``sdw_ctx_lane`` (3,019 cells each for
       the matrix lanes) and the write buffer, so it was not synthesized
       alone. ``sdw_ctx_lane`` is smaller than the lookup.
   * - steer (190,505)
     - ``steer_sine``
     - The only submodule. steer holds ten of them (azimuth, elevation and
       the eight element phases), with ``COSINE`` 1 in all but the
       elevation one.
   * - search (340,351 before the zoom 1 elevation factor)
     - ``search_zoom``
     - ``sdw_search_nms`` (84,974 cells), the norm (36,575) and the dot
       products of the cost lane are over the size. The squares (3,907),
       the rank and the pick are smaller than the zoom, and the pick has no
       clock.

ingest has 3,395 port bits and about 300 um^2 of logic. At the common
utilization of 45% its die would have a perimeter of 111 um, where pin
placement needs 326 um, so ``config.mk`` gives ingest a utilization of 4%.
Most of its instances are therefore fillers.

sched has 2,348 port bits with tracking, against 1,687 before. The first
layout of sched on the release 1.2 RTL (``make -C syn pnr PNR_BLOCKS=sched
NUM_CORES=2``) stopped in pin placement, because its die at 45% has a
perimeter of 224.8 um and the pins need 225.4 um. ``config.mk`` therefore
gives sched a utilization of 40%, which gives its die a perimeter of about
238 um.

cfg has more port bits (4,036 with tracking, counted in the netlist with
the clock and reset), but its four calibration macros bring it to 8,993.5
um^2, so its die at 45% is 143.4 um square, with a perimeter of 573 um, and
it keeps the common utilization. A layout at 20% was tried first and stopped
in the hold repair after clock tree synthesis, at the buffer limit of the
resizer (5,375 hold buffers) with 3.1 ps of hold still failing. On the larger
die its worst hold slack before repair was -208.1 ps, against -135.5 ps at
45%, and the worst endpoints were flops loaded from the input ports
(``u_load/beat_data``, ``req_addr_q``). At 45% the same repair passes with
4,799 buffers.

Hold repair
~~~~~~~~~~~

The resizer repairs hold after clock tree synthesis and again after global
routing, on parasitics estimated from the placement and from the global
routes. Both repairs time every corner, and they stop when the worst hold
slack of any corner reaches ``HOLD_SLACK_MARGIN``. The routed block is timed
on the parasitics that the flow extracts from the finished layout, and no
repair follows the detailed router.

The worst hold paths at BC run from a flop to an output port. Their
capturing edge is the fixed 150 ps latency of ``io_clock``, while the
launching flop sees the block's own tree, which is faster at BC after
extraction than in the estimate. On the diagonal PE the clock reached
``dpe_all_sign_neg_q`` after 67.4 ps with the global-route estimate and after
56.1 ps with the extracted parasitics, so hold repaired to 20.8 ps ended at
6.9 ps. Paths of this kind set the 6 to 13 ps of hold slack at BC of every
block laid out with a margin of 20 ps.

``config.mk`` therefore sets ``HOLD_SLACK_MARGIN`` to 35 ps for the blocks
laid out after this was found. It costs hold buffers on every path that ends
between 20 and 35 ps at either corner (952 buffers and 7.5% of the cell area
in wr, 4,799 buffers and 5.5% in cfg). The gap between estimate and
extraction differs from block to block, so the margin does not bring every
block to 20 ps. In wr the clock reached ``full_events_q[22]`` after 80.0 ps
with the estimate and 65.4 ps extracted, and its path to ``wr_cfg_stat[87]``
was another 6 ps faster, so repair to 35 ps ended at 13.1 ps (the earlier
layout of wr with a margin of 20 ps ended at 4 ps). ``order_log2`` ended at
20.4 ps, ``jac_ope`` at 20.6 ps, ``search_zoom`` at 20.9 ps, ``jac_ctrl`` at 27.8 ps, ``drift_pick``
at 20.6 ps, ``steer_sine`` at 22.8 ps, ``rvt_root2`` at 27.4 ps and cfg
(before the dual banks) at 16.3 ps. ``order_count`` and ``ctx_lookup`` ended
at 27.9 and 25.4 ps against 150 ps, and at 13.5 and 8.2 ps against their own
figures, where each output needs more hold delay at BC. The blocks routed before
the change keep their figures with the margin of 20 ps and were not laid out
again.

Results
~~~~~~~

The blocks below were laid out one to three at a time on a shared machine,
each with the command in the last column. Slack and insertion delay are in
ps, and the insertion delay is given as minimum and maximum over the flops of
the rising clock edge. Cells are the instances without fillers and well
taps, and for the blocks of release 1.2 the cells after synthesis follow in
parentheses. The vector and diagonal PEs were laid out with a hold repair
margin of 20 ps, the others with 35 ps.
``order_count`` and ``ctx_lookup`` were laid out at their own figures of 190
and 245 ps, cfg at 430 ps with the four calibration macros of the dual banks,
track and sched at 310 and 180 ps, and every other block at 150 ps. ingest,
wr, sched, cfg, track and ``order_count`` were laid out on the current RTL
(see Layouts on the current RTL and the layout sections of sched, cfg and
track), and ``drift_pick`` on the RTL of release 1.2.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Routed nets
     - Routing violations
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Insertion WC
     - Insertion BC
     - Command
   * - ingest
     - 4,286 (3,404)
     - 4,718
     - 0
     - 351.9
     - 77.5
     - 1,152.2
     - 25.6
     - 111.7 to 126.6
     - 62.2 to 73.2
     - ``make -C syn pnr PNR_BLOCKS=ingest NUM_CORES=2``
   * - sched
     - 15,930 (9,232)
     - 16,292
     - 0
     - 824.3
     - 56.6
     - 1,323.6
     - 31.7
     - 151.9 to 177.6
     - 83.8 to 101.0
     - ``make -C syn pnr PNR_BLOCKS=sched NUM_CORES=2``
   * - jac_ctrl
     - 866
     - 868
     - 0
     - 1,270.6
     - 95.7
     - 1,379.6
     - 27.8
     - 84.9 to 94.4
     - 42.3 to 46.9
     - ``make -C syn pnr PNR_BLOCKS=jac_ctrl NUM_CORES=2``
   * - jac_vpe
     - 3,886
     - 4,042
     - 0
     - 853.2
     - 91.3
     - 1,369.9
     - 11.3
     - 79.7 to 89.8
     - 40.9 to 47.3
     - ``make -C syn pnr PNR_BLOCKS=jac_vpe NUM_CORES=3``
   * - jac_dpe
     - 6,156
     - 6,380
     - 0
     - 686.8
     - 83.0
     - 1,311.4
     - 6.9
     - 108.1 to 130.9
     - 52.9 to 66.8
     - ``make -C syn pnr PNR_BLOCKS=jac_dpe NUM_CORES=3``
   * - wr
     - 7,878 (6,488)
     - 8,359
     - 0
     - 920.3
     - 69.1
     - 1,416.7
     - 15.5
     - 116.6 to 137.3
     - 63.5 to 77.0
     - ``make -C syn pnr PNR_BLOCKS=wr NUM_CORES=2``
   * - order_log2
     - 2,557
     - 2,587
     - 0
     - 1,000.4
     - 81.5
     - 1,441.6
     - 20.4
     - 97.4 to 120.6
     - 47.1 to 55.4
     - ``make -C syn pnr PNR_BLOCKS=order_log2 NUM_CORES=2``
   * - jac_ope
     - 9,126
     - 9,376
     - 0
     - 414.1
     - 96.5
     - 1,170.4
     - 20.6
     - 92.0 to 107.1
     - 51.0 to 61.4
     - ``make -C syn pnr PNR_BLOCKS=jac_ope NUM_CORES=2``
   * - search_zoom
     - 6,810
     - 7,001
     - 0
     - 812.9
     - 62.1
     - 1,372.7
     - 20.9
     - 127.4 to 147.6
     - 63.7 to 76.5
     - ``make -C syn pnr PNR_BLOCKS=search_zoom NUM_CORES=2``
   * - rvt_root2
     - 2,803
     - 2,845
     - 0
     - 1,377.0
     - 88.9
     - 1,651.5
     - 27.4
     - 102.8 to 125.4
     - 50.9 to 66.0
     - ``make -C syn pnr PNR_BLOCKS=rvt_root2 NUM_CORES=1``
   * - drift_pick
     - 10,131
     - 10,194
     - 0
     - 901.9
     - 55.2
     - 1,415.6
     - 22.8
     - 108.7 to 132.7
     - 59.0 to 75.8
     - ``make -C syn pnr PNR_BLOCKS=drift_pick NUM_CORES=2``
   * - steer_sine
     - 11,870
     - 11,879
     - 0
     - 566.9
     - 88.6
     - 1,262.0
     - 22.8
     - 104.5 to 121.9
     - 56.7 to 69.8
     - ``make -C syn pnr PNR_BLOCKS=steer_sine NUM_CORES=2``
   * - order_count
     - 21,753 (20,990)
     - 22,245
     - 0
     - 456.4
     - 84.1
     - 1,182.4
     - 13.5
     - 149.3 to 182.6
     - 84.0 to 105.4
     - ``make -C syn pnr PNR_BLOCKS=order_count NUM_CORES=2``
   * - ctx_lookup
     - 19,195
     - 19,733
     - 0
     - 204.0
     - 87.9
     - 894.1
     - 8.2
     - 191.4 to 228.4
     - 117.0 to 135.3
     - ``make -C syn pnr PNR_BLOCKS=ctx_lookup NUM_CORES=2``
   * - cfg
     - 30,472 (21,448)
     - 31,020
     - 0
     - 977.1
     - 52.9
     - 1,306.7
     - 19.8
     - 242.2 to 321.9
     - 162.3 to 195.1
     - ``make -C syn pnr PNR_BLOCKS=cfg NUM_CORES=3``
   * - track
     - 30,051 (26,281)
     - 31,262
     - 0
     - 737.1
     - 60.5
     - 1,357.2
     - 17.3
     - 219.6 to 255.1
     - 131.2 to 157.7
     - ``make -C syn pnr PNR_BLOCKS=track NUM_CORES=3``

Every block in the table routes without a violation and meets setup and
hold at both corners against its budget. All but ``order_count``, ``ctx_lookup``, cfg, track and sched keep their
own clock tree inside 150 ps, and
``search_zoom`` comes closest with 147.6 ps at WC. The trees of
``order_count`` (182.6 ps), ``ctx_lookup`` (228.4 ps), sched (177.6 ps),
track (255.1 ps) and cfg (321.9 ps) are longer and have figures of their own (see Clock trees over the budget).

The rows of ingest, wr, sched, cfg, track and ``order_count`` are from
layouts of the current RTL (see Layouts on the current RTL and the layout
sections of sched, cfg and track), and that of ``drift_pick`` from a layout
of release 1.2, whose RTL of ``drift_pick`` is the current one. The detailed routing of sched was stopped after 15 minutes in its second
pass with two threads and resumed from the global route with
``NUM_CORES=6``, which finished it in 17 minutes.

``search_zoom`` was laid out again with the zoom 1 elevation factor. Before it the block had 5,419 cells, 725.7 ps of setup
slack at WC, 20.7 ps of hold slack at BC and up to 148.6 ps of insertion
delay at WC. Its worst setup path now runs from ``pos_j_q`` through the
point and its reflection at the zenith to the output ``issue_az[8]``, with
the 500 ps output delay, and its worst path from an input is 822.8 ps
(``limit_el`` through the re-centring rule to ``centre_az_q[1][11]``).

The worst setup path of most other blocks starts at an input port and
carries the 500 ps input delay (``sched_ingest_alloc_bank`` to the skid buffer of ingest,
``cfg_sched_ctrl[149]`` to ``sched_all_desc`` in sched, ``sched_all_abort``
to ``acc_q`` in the controller, ``ctrl_ope_shift[2]`` to ``vpe_all_val_q``
in the vector PE, ``ctrl_dpe_shift_m1[2]`` to ``y_q[30]`` in the diagonal
PE, ``ctrl_ope_shift[3]`` to ``ope_all_val_q[121]`` in the off-diagonal PE,
``cfg_wr_ring[68]`` to ``drops_q[15]`` in wr, ``in_value[4]`` to
``norm_mant_q[9]`` in ``order_log2``, ``phase[19]`` to
``table_sin_factor_q[18]`` in ``steer_sine`` and ``count_code[1]`` to
``prod_t_q[39]`` in ``order_count``, and ``sched_cfg_stat[5]`` to
``cfg_sched_ctrl[66]`` in cfg). In ``rvt_root2`` and ``ctx_lookup``
it ends at an output port with the 500 ps output delay
(``red_carry_q[31]`` to ``value[23]`` and ``set_q[1]`` to ``lookup_solve``), and
in ``drift_pick`` it runs between two flops (``weight_q[3]`` to ``g_term_s5[34]``). ingest has less
setup slack after routing than after synthesis (351.9 ps against 1,093.4 ps),
because its ports are spread over a die made large for its pins. The worst
paths named in this paragraph were read from the release 1.0 layouts and
were not read again from later layouts, apart from those of cfg, which are
from its layout on the release 1.2 RTL. Hold at
the fast corner is the tightest figure of every block. The worst hold path
at BC runs from a flop to an output port in every block but ``ctx_lookup``
and cfg, where it ends at an input of a memory macro (the chip enable of a
tag macro and the write data of a calibration macro, see Hold repair).

Recovery and removal
~~~~~~~~~~~~~~~~~~~~

The blocks below were laid out with ``rst_n`` timed as an input, one to
four at a time with ``NUM_CORES=2``, and their recovery and removal slack is
in ps. Run time and peak memory are from ``/usr/bin/time -v`` around the
command of Results, which also gives the other figures of each block.

.. list-table::
   :header-rows: 1

   * - Block
     - Recovery WC
     - Removal WC
     - Recovery BC
     - Removal BC
     - Run time
     - Peak memory
   * - ``order_log2``
     - 1,901.1
     - 52.9
     - 1,845.4
     - 118.6
     - 7.2 minutes
     - 3.0 GB
   * - ``jac_ctrl``
     - 1,697.0
     - 108.5
     - 1,762.3
     - 142.0
     - 3.5 minutes
     - 1.2 GB
   * - ``search_zoom``
     - 1,787.9
     - 58.3
     - 1,803.2
     - 113.7
     - 10.7 minutes
     - 2.4 GB
   * - ``drift_pick``
     - 1,836.6
     - 60.2
     - 1,828.0
     - 108.1
     - 12.5 minutes
     - 3.3 GB
   * - ``ctx_lookup``
     - 1,117.7
     - 105.7
     - 1,429.7
     - 169.6
     - 41 minutes
     - 6.8 GB
   * - ingest
     - 1,789.9
     - 66.5
     - 1,811.1
     - 113.8
     - 11.8 minutes
     - 3.5 GB
   * - ``order_count``
     - 1,654.1
     - 77.3
     - 1,725.5
     - 135.4
     - 30.1 minutes
     - 6.0 GB
   * - wr
     - 1,495.6
     - 51.3
     - 1,659.4
     - 105.4
     - 15.3 minutes
     - 3.5 GB
   * - track
     - 1,296.8
     - 113.4
     - 1,480.3
     - 208.5
     - 49.8 minutes (``NUM_CORES=3``)
     - 10.2 GB

Removal is tighter than recovery, and it is tightest at WC. There the clock
tree and the library removal time are longest (117.9 ps and 37.0 ps at the
worst flop of ``order_log2``), while ``rst_n`` arrives 50 ps after the edge
of ``io_clock`` at both corners.

sched and cfg give their figures in their own layout sections. The PEs,
``rvt_root2`` and ``steer_sine`` have no reset port, so they have no
recovery or removal check. ``syn/pnr_report.py`` fails a layout of a block
with a reset port whose summary has no line for these checks.

Clock trees over the budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The clock trees of ``order_count``, ``ctx_lookup``, cfg, track and sched
come out longer than 150 ps, because they drive more flops. ``order_count`` has 1,513
flops and ``ctx_lookup`` 1,948 and its two tag macros, and the flow builds
three levels below the root buffer for each. track has 3,157 flops and its
store macro, and sched 1,785 flops with tracking, both with four clock
buffers on the path to every flop. cfg had 4,243 flops and two
calibration macros and got five levels. The 432 flops of ``drift_pick`` and
the 313 of ``steer_sine`` take one level. In ``order_count`` most of the
delay is in the buffers, and the clock reaches its latest flop through four
buffers of 36 to 63 ps each at WC.

The three blocks were first laid out against the common 150 ps. Timed again
afterwards with ``io_clock`` at their own tree, each failed hold at BC on a
path from a flop to an output port, because hold repair had worked against
150 ps:

.. list-table::
   :header-rows: 1

   * - Block
     - Latency timed
     - Hold BC
     - Failing path
   * - order_count
     - 185
     - -7.1
     - ``quality[9]`` to its output port
   * - ctx_lookup
     - 238
     - -10.7
     - ``force_acc_q`` to the output ``lookup_solve``
   * - cfg
     - 268
     - -43.1
     - ``u_tab/cfg_all_tab[2517]`` to its output port

A layout of ``order_count`` at 60% utilization only brought its tree to
176.3 ps, and one of ``ctx_lookup`` with smaller clock-tree clusters and
larger clock buffers to 219.1 ps, so neither tree fits 150 ps. The blocks
are therefore laid out with their own figure from ``config.mk`` (see
Blocks laid out alone), each with ``make -C syn pnr PNR_BLOCKS=<block>
NUM_CORES=2``, and ``syn/pnr_report.py`` checks each against that figure.

.. list-table::
   :header-rows: 1

   * - Block
     - ``tree_latency``
     - Insertion WC
     - Insertion BC
     - Hold buffers (CTS, global route)
     - Run time
     - Peak memory
   * - order_count
     - 190
     - 149.3 to 182.6
     - 84.0 to 105.4
     - 597, 60
     - 30.1 min
     - 6.0 GB
   * - ctx_lookup
     - 245
     - 191.4 to 228.4
     - 117.0 to 135.3
     - 1,348, 54
     - 41 min
     - 6.8 GB
   * - cfg
     - 430
     - 269.9 to 309.8
     - 161.0 to 186.5
     - 3,804, 110
     - 2 h 2 min
     - 12.2 GB
   * - track
     - 310
     - 220.1 to 270.1
     - 128.8 to 160.5
     - 962, 698
     - 1 h 56 min
     - 10.3 GB
   * - sched
     - 180
     - not routed
     - not routed
     - 2,712 at the buffer limit, none
     - 4 min 53 s
     - 0.56 GB

``order_count`` passes every check at 190 ps, recovery and removal
included. Its tree came out at 182.6 ps, and its worst hold slack at BC is
13.5 ps.

``ctx_lookup`` passes every check at 245 ps, recovery and removal
included. Its tree came out at 228.4 ps. Its worst hold path at BC runs from
``merged_count_q[49]`` to the output ``lookup_count[1]`` with 8.2 ps, and
its worst setup path from the input ``cfg_ctx_epoch_zero`` to the output
``lookup_solve`` with 204.0 ps at WC. Its detailed routing took five passes
(4,305 violations after the first).

cfg was laid out again with the dual banks, which give it four
calibration macros (``fakeram_256x128``) and 4,576 flops. A first layout at
300 ps estimated the tree at 340.1 to 417.7 ps at WC after clock tree
synthesis and did not finish routing, so ``config.mk`` gives cfg 430 ps and
the block was laid out again with that figure. Its hold repair after clock
tree synthesis met the 35 ps margin with 4,094 buffers on 4,049 endpoints,
against the hold reference flop ``abort_q``, and global routing added 254
more on 438 endpoints. The routed tree is 279.3 to 325.8 ps at WC and 164.4
to 190.9 ps at BC, inside its figure, and the block passes every check of
``syn/pnr_report.py`` with 829.6 ps of setup slack at WC and 12.0 ps of hold
slack at BC, with every net routed and no routing violation. The routed
tree is 22% under the 417.7 ps that the placement estimate gave for the
first layout, in line with the 20% found in ``order_count`` and
``ctx_lookup``. The row of cfg in the table above is from its layout on the
release 1.2 RTL, where the figure of 430 ps exceeds the routed tree by
120.2 ps, which the top-level tree must give the flops of cfg.

The routed tree of track on the current RTL, 219.6 to 255.1 ps at WC, is
inside its figure of 310 ps, which exceeds it by 54.9 ps (see Layout of
track).

sched did not reach a tree at its figure of 180 ps with the hold side of its
ports on ``io_clock``, because hold repair after clock tree synthesis
stopped at the buffer limit of the resizer (see Layout of sched on the
release 1.2 RTL).

Layout of track
~~~~~~~~~~~~~~~

track is laid out whole at its own ``tree_latency`` of 310 ps, with the hold
side of its ports timed against one of its own flops (see Blocks laid out
alone). The figure was set over the tree that clock tree synthesis estimated
in a first layout at 150 ps (up to 303.2 ps at WC). Timed against
``io_clock`` at that figure, a layout of release 1.2 missed hold at BC by up
to 6.7 ps on eight output ports, because each output path then needs about
85 ps of delay at BC, which is why the hold reference is set for track.

The layout of the current RTL ran from synthesis with ``make -C syn pnr
PNR_BLOCKS=track NUM_CORES=3``, in its own work folder on the shared machine.
It took 49.8 minutes and at most 10.2 GB, the peak of its detailed routing.
The steps took the times below, from their logs (area at each step from its
log).

.. list-table::
   :header-rows: 1

   * - Step
     - Figure
     - Run time
     - Peak memory
   * - Synthesis
     - 26,281 cells, 6,226 um^2 in the Yosys statistics
     - 0.5 min
     - 0.20 GB
   * - Floorplan
     - 45% utilization, the ``fakeram7_256x256`` macro of the track store
       placed by the flow
     - 0.6 min
     - 0.45 GB
   * - Placement
     - 6,337 um^2, 46% of the core
     - 3.6 min
     - 0.85 GB
   * - Clock tree synthesis
     - 196 clock buffers. Hold repair found 2,162 endpoints under its 35 ps
       margin and inserted 1,884 buffers. 6,589 um^2
     - 1.5 min
     - 0.72 GB
   * - Global routing
     - hold repair inserted 383 more buffers on 219 endpoints. 6,618 um^2
     - 5.4 min
     - 1.06 GB
   * - Detailed routing
     - 5,548, 586, 378, 10 and 0 violations after its five passes, three
       threads
     - 34.7 min
     - 10.2 GB
   * - Fill and final report
     - 30,051 cells, 31,262 routed nets
     - 2.4 min
     - 1.24 GB

The block passes every check of ``syn/pnr_report.py``. Every net is routed
with no violation, and the tree of 219.6 to 255.1 ps at WC and 131.2 to
157.7 ps at BC is inside its figure. Slack in ps:

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup
     - Hold
     - Recovery
     - Removal
   * - WC
     - 737.1
     - 60.5
     - 1,296.8
     - 113.4
   * - BC
     - 1,357.2
     - 17.3
     - 1,480.3
     - 208.5

The worst setup path runs from ``u_filter/axis_q[0]`` to
``u_filter/rate_q[3][3]``, the worst hold path at BC from
``work_timestamp_q[31]`` to the track store macro, and the worst hold path at
WC from the input port ``search_track_result[10]`` to ``in_result_q[10]``.
No output port is among the worst hold paths. The figure of 310 ps lies 55
ps over the latest flop of the routed tree at WC, so the setup of the output
ports is timed with the far flop up to 55 ps later than the top-level tree
will place it, inside the 737.1 ps of setup slack.

Layout of sched on the release 1.2 RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

sched was laid out again after ``make gls-top``, at 40% utilization (see
Blocks), with ``make -C syn pnr PNR_BLOCKS=sched NUM_CORES=2``. The run took
1 hour 17 minutes and at most 4.4 GB, and its detailed routing went from
2,661 violations after the first pass to none after the fifth. It fails
``syn/pnr_report.py`` on one check: its clock tree reaches 174.6 ps at WC,
over the budget of 150 ps. Every other figure passes.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Routed nets
     - Routing violations
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Insertion WC
     - Insertion BC
     - Result
   * - sched
     - 15,426
     - 15,778
     - 0
     - 848.8
     - 60.7
     - 1,326.9
     - 23.3
     - 151.3 to 174.6
     - 82.2 to 99.6
     - fails the 150 ps tree budget

In release 1.1 the routed tree of sched was 117.3 to 135.7 ps with 12,052
cells. Clock tree synthesis estimated the new tree at up to 196.9 ps, and
hold repair then inserted 2,509 buffers on 1,278 endpoints. The ports of
sched are timed against 150 ps, so its output hold at BC (23.3 ps) is
optimistic by up to the 24.6 ps that its tree exceeds the budget.

``config.mk`` therefore gives sched its own figure of 180 ps, and the block
was laid out again from synthesis (9,012 cells) with ``make -C syn pnr
PNR_BLOCKS=sched NUM_CORES=2``, beside a layout of wr. This layout stopped
in clock tree synthesis after 4 minutes 53 seconds, at most 0.56 GB, because
hold repair reached the buffer limit of the resizer (RSZ-0060). The tree has
112 clock buffers for 1,785 flops, with four on every flop's clock path.
Before repair every hold path met with 13.2 ps or more, but 2,195 endpoints
were under the 35 ps margin, against 1,278 in the first layout, and the
endpoints named in the repair log are mostly output ports
(``sched_all_desc``, ``sched_track_job``). Each output has 30 ps more hold
to meet at 180 ps than at 150 ps. Repair had inserted 2,712 buffers,
which raised the cell area by 12.2%, and brought the worst path to 30.4 ps, 4.6 ps short
of the margin, when it stopped. The flow wrote no clock tree report and no
route, so the tree at 180 ps was not measured.

On the current RTL sched takes the job table with the ``spread_gain`` field
of the job parameters, 16 bits more per slot, and ``config.mk`` times the
hold side of its ports against one of its own flops (see Blocks laid out
alone). Laid out so at its own figure of 180 ps (``make -C syn pnr
PNR_BLOCKS=sched NUM_CORES=2``, 39.1 minutes, at most 4.4 GB), sched
passes every check of ``syn/pnr_report.py``: 15,930 cells, 16,292 routed
nets and no routing violation, setup 824.3 ps at WC and 1,323.6 ps at BC,
hold 56.6 ps at WC and 31.7 ps at BC, recovery 1,156.9 and 1,479.9 ps,
removal 97.5 and 144.3 ps, and a tree of 151.9 to 177.6 ps at WC and 83.8 to
101.0 ps at BC.

Layout of cfg on the release 1.2 RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

cfg gained the six tracking registers in release 1.2 and was laid out again
on that RTL after ``make gls``, with the configuration of release 1.1 (45%
utilization, its own figure of 430 ps and the hold reference flop
``abort_q``). The command was ``make -C syn pnr PNR_BLOCKS=cfg NUM_CORES=4``,
and a layout of track with three threads ran beside it. Synthesis gave the
same 20,874 cells as its unit run on that RTL, with the four calibration
macros and 4,036 port bits. The block passes every
check of ``syn/pnr_report.py``.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Routed nets
     - Routing violations
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Insertion WC
     - Insertion BC
     - Result
   * - cfg
     - 29,494
     - 30,044
     - 0
     - 843.0
     - 55.4
     - 1,256.6
     - 7.4
     - 269.9 to 309.8
     - 161.0 to 186.5
     - passes at its 430 ps figure

The run took 2 hours 2 minutes with four threads in every step, and no step
was stopped or resumed. Synthesis, placement, clock tree synthesis and
global routing took 32 minutes (global routing alone 18.5 minutes, with no
overflow left after 17 extra iterations), the detailed routing 1 hour 27
minutes and the fill, the final report and the timing of the routed block
about 4 minutes. The detailed router went from 5,568 violations after its
first pass to 440, 206, 7 and none after the fifth. It held at most 12.2 GB
(12,447 MB in its own report), which was the peak of the run, while the
layout of track held about 10 GB, so the machine had 1.3 to 2.5 GB
available in the second half of the routing.

Hold repair after clock tree synthesis met the 35 ps margin with 3,804
buffers on 3,738 endpoints, and global routing added 110 more on 108
endpoints, against 4,094 and 254 in release 1.1. Clock tree synthesis
estimated the tree at up to 401.0 ps at WC (``u_load/beat_data[19]``) and
global routing at 343.4 ps, and the routed tree came out at 309.8 ps, 23%
under the first estimate. The latest flop at WC is ``pkt_count_q[13]``, and
the earliest clock pin at WC is that of a calibration macro.

The worst setup path at WC now runs from the input ``sched_cfg_stat[5]``, with
the 500 ps input delay, to ``cfg_sched_ctrl[66]``. The worst hold path at BC
runs from ``u_tab/gather_q[13]`` to the write data of the calibration macro
``g_cal[3]`` with 7.4 ps, 4.6 ps less than the 12.0 ps of release 1.1. It
lies inside the block, so it does not depend on the hold reference. Its
capturing macro clock pin is the latest at BC (186.5 ps). The path met the
35 ps margin on the parasitics of the global route and lost at least 27.6 ps
after extraction, more than the 11 to 15 ps of the other blocks (see Hold
repair).

The release 1.1 layout of cfg, at the same configuration, took 2 hours 33
minutes and at most 12.5 GB. Its first detailed routing was killed by the
kernel's out-of-memory handler at 7.6 GB on the shared machine and was
resumed from the global route with five threads.

On the current RTL cfg has the ``SPREAD_GAIN`` register and the changed
``LOAD_BUSY`` (21,448 cells after synthesis), and it is laid out with a halo
of 4 um round its macros (see Flow settings). The macro placer sets the
calibration macros against the core edge. With the common 2 um halo the
power grid stopped at floorplan with PDN-0179, on a 1.1 um channel on M2
beside a calibration macro that it could not repair. With 3 um the block
routed, but the final report stopped on PSM-0069, because 652 end caps of
the rows beside a macro had no VSS connection. With 4 um the grid of the
floorplan connects every end cap (``check_power_grid`` on the floorplan
after the unplaced cells are removed), and cfg passes every check of
``syn/pnr_report.py`` on the current RTL (``make -C syn pnr PNR_BLOCKS=cfg
NUM_CORES=3``, 61.1 minutes from the floorplan, at most 12.1 GB): 30,472
cells, 31,020 routed nets and no routing violation, setup 977.1 ps at WC and
1,306.7 ps at BC, hold 52.9 ps at WC and 19.8 ps at BC, recovery 1,120.2 and
1,362.9 ps, removal 163.7 and 281.7 ps, and a tree of 242.2 to 321.9 ps at WC
and 162.3 to 195.1 ps at BC against its figure of 430 ps.

Layouts on the current RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~

ingest, ``order_count`` and wr were laid out from synthesis on the current
RTL, with ``rst_n`` timed as an input, each with ``make -C syn pnr
PNR_BLOCKS=<block> NUM_CORES=2`` and one to four layouts at a time on the
shared machine. Each passes every check of ``syn/pnr_report.py``: every net
routed, no routing violation, no negative setup, hold, recovery or removal
slack at WC and BC, and a tree within its budget (rows in Results and
Recovery and removal). The RTL they were run on differs from release 1.2 as
follows:

.. list-table::
   :header-rows: 1

   * - Block
     - RTL
     - Hold buffers (CTS, global route)
   * - ingest
     - The skid buffer has an input-ready flop of its own, which is low in
       reset and until the first clock edge after it.
     - 193, 4
   * - ``order_count``
     - The block holds the spread limit of the source count and has 32 more
       input bits.
     - 597, 60
   * - wr
     - The FIFO has the same ready flop, and wr takes the job table with the
       ``spread_gain`` field of the job parameters, 16 bits more per slot.
     - 642, 77

Open checks
~~~~~~~~~~~

Every block of ``PNR_BLOCKS`` has been routed at least once, and cov is the
only unit with no block, because no submodule of cov fits (see Blocks).
``make pnr`` has not been run over the whole list in one pass. The rows of
ingest, wr, sched, cfg, track and ``order_count`` in Results are from the
current RTL, those of ``drift_pick``, ``order_log2``, ``jac_ctrl``,
``search_zoom`` and ``ctx_lookup`` from the RTL of release 1.2, which is
theirs too, and those of the other blocks, whose RTL has not changed
since release 1.0, from that release.

Recovery and removal are timed in the layouts of ``order_log2``,
``jac_ctrl``, ``search_zoom``, ``drift_pick``, ``ctx_lookup``, ingest,
``order_count``, wr, sched, cfg and track (see Recovery and removal and the
layout sections of sched, cfg and track), and it is met in each of them. The
PEs, ``rvt_root2`` and ``steer_sine`` have no reset port. The reset tree of
``sdw_top`` is not timed in any run.

On the current RTL the blocks that changed since release 1.1 stand as
follows:

.. list-table::
   :header-rows: 1

   * - Block
     - Last layout
     - Result
   * - ingest
     - current RTL, at 150 ps
     - passes (see Layouts on the current RTL)
   * - wr
     - current RTL, at 150 ps
     - passes (see Layouts on the current RTL)
   * - ``order_count``
     - current RTL, at its own figure of 190 ps
     - passes (see Layouts on the current RTL)
   * - cfg
     - current RTL, at its own figure of 430 ps with the 4 um macro halo
     - passes (see Layout of cfg on the release 1.2 RTL)
   * - sched
     - current RTL, at its own figure of 180 ps, hold side of the ports
       against one of its own flops
     - passes (see Layout of sched on the release 1.2 RTL)
   * - track
     - current RTL, at its own figure of 310 ps, hold side of the ports
       against one of its own flops
     - passes (see Layout of track)
