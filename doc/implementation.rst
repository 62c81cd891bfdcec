Implementation
==============

The block is synthesized and laid out with the OpenROAD flow on the ASAP7
platform at one 400 MHz clock. The files in ``syn`` hold one flow
configuration for every block, the timing constraints and two timing scripts.
The figures below are taken after synthesis, before placement, so they are
estimates with ideal clocks and no wire load.

Running the flow
----------------

The flow must be on the path with ``FLOW_HOME`` set. Pass ``BUILD`` to put the
work folders outside the repository.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make synth``
     - Synthesizes ``sdw_top`` from ``rtl/sdw.f`` with ``SDW_ASAP7`` defined, so
       every RAM maps to a fakeram macro, and times it at the slow corner
   * - ``make -C syn synth-block SDW_BLOCK=<block>``
     - Synthesizes and times one block (``top``, ``jac8`` or a unit name)
   * - ``make -C syn synth-units``
     - Synthesizes and times every unit alone and names the ones that fail
   * - ``make pnr``
     - Runs the flow to a routed layout on ``sdw_jac8_top`` and on every unit,
       and times each at both corners

A unit is built from the common blocks and its own files
(``rtl/units/sdw_<unit>*.sv``). ``SDW_BLOCK=jac8`` takes ``rtl/sdw_jac8.f``.
Every timing step prints one line that starts with ``summary:`` and gives the
cells, the area, the worst setup slack and the two ends of the worst path. The
full reports are written to ``reports/asap7/sdw_<block>/base`` in the work
folder (``synth_timing.rpt`` for the worst paths, ``synth_endpoints.rpt`` for
the slack of every endpoint).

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
   * - ``ABC_AREA``
     - 1
     - The speed script of ABC took 8 minutes on the 100,000 cells of drift
       and would not finish the full design in an hour
   * - ``SYNTH_HIERARCHICAL``
     - 1
     - Keeps one module a unit in the reports
   * - Corners
     - ``WC`` for synthesis, ``WC BC`` for layout
     - Setup at the slow corner, hold at both
   * - Macros
     - ``fakeram7_64x256``, ``fakeram7_256x256``, ``fakeram_256x128``
     - The context store and the calibration banks
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4,096 (flow default)
     - No array larger than this may be built from flops

Recovery and removal checks are left out of the synthesis timing, because the
reset tree is only buffered at placement.

Constraints
-----------

``syn/constraint.sdc`` holds the constraints of every block (times in ps).

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``core_clock`` on ``clk``
     - 2,500
   * - Clock uncertainty
     - 50
   * - Input delay, max and min
     - 500 and 50
   * - Output delay, max and min
     - 500 and 50
   * - ``rst_n``
     - false path, because it asserts asynchronously and is released through
       ``sdw_rst_sync``

Synthesis of the units
----------------------

Each unit was synthesized alone with ``make -C syn synth-block
SDW_BLOCK=<unit>`` and timed at the slow corner. Area includes the macros.
Slack is the worst setup slack of any path, in ps.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um^2)
     - Slack (ps)
     - Worst path
   * - ingest
     - 2,403
     - 299
     - 1,221
     - ``sched_ingest_alloc_bank`` to ``u_skid.spare_data_q[10]``
   * - drift (ABC speed script)
     - 100,229
     - 12,599
     - 476
     - ``ingest_drift_smp[43]`` to ``u_rx/prod_d_s0[31]``
   * - cov
     - 357,078
     - 41,572
     - 1,188
     - a flop of ``u_array`` to ``u_array/prod_ii_s2[4]``
   * - rvt
     - 94,943
     - 11,577
     - 1,006
     - ``e1_op_s1[81]`` to ``g_part[63].g_used.value_q[25]``
   * - ctx
     - 132,279
     - 59,174
     - 1,144
     - ``u_lookup/set_q[1]`` to ``ctx_sched_evt[16]``
   * - order
     - 183,150
     - 20,247
     - 993
     - ``jac_order_beat[392]`` to ``lam_q[309]``
   * - steer
     - 513,363
     - 56,697
     - 1,248
     - ``g_lane[0].psi_q[0]`` to ``table_sin_base_q`` of its lookup
   * - search
     - not built
     -
     -
     - ABC stopped with status F on the second cost lane after 19 minutes
   * - sched
     - 7,010
     - 979
     - 1,231
     - ``cfg_sched_ctrl[149]`` to ``sched_cfg_stat[2]``
   * - cfg
     - 19,111
     - 5,863
     - 1,423
     - ``penable`` to ``pready``
   * - wr
     - 6,310
     - 876
     - 1,336
     - ``cfg_wr_ring[68]`` to ``stall_cycles_q[22]``
   * - jac8 (``sdw_jac8_top``)
     - 184,650
     - 19,598
     - 973
     - ``u_ctrl/ctrl_ope_shift_q[0]`` to ``u_ope/ope_all_val_q[18]`` of element (0, 1)

The rvt row includes the smoothing mode. Before it, rvt had 55,452 cells
and 1,337 ps of slack. Its worst path is now the add stage writing a part of
U, and the sqrt 2 lanes have more than 1,400 ps of slack.

ingest was mapped with the area script as well, and gave 2,579 cells and
1,227 ps with the speed script. drift was mapped with the speed script only.

Every unit that was timed meets the 2.5 ns clock at the slow corner before
placement. The worst path of jac8 is the broadcast of the shift index from the
controller into the elements. It leaves the controller through one buffer that
drives 62 loads, so it is the first net the resizer has to split at placement.
At N = 16 the same net has about twice the loads.

The slack of drift, ingest and sched is set by input ports, so it includes the
500 ps input delay of the constraints. Inside the block every such input comes
from a flop of the sending unit.

Hold is not judged here. With ideal clocks and the 50 ps minimum input delay,
a few input ports fail hold by less than 20 ps (drift, for example). Hold is
repaired after the clock tree is built.

steer
~~~~~

steer builds its sine and cosine lookups from three small tables of 1,216,
1,216 and 512 bits each, which pass the memory check and are mapped to
logic. The 20 lookups take about half of the unit's area. The lookup and its
error budget are described in the steering vector specification.

Full design
-----------

From the units above, ``sdw_top`` is about 1.6 million cells before steer and
search are counted: the Jacobi array at N = 16 (about 700,000 cells, from
3.8 times the elements of jac8), cov (357,000), order (183,000), ctx (132,000),
drift (100,000) and rvt (95,000). The area script of ABC mapped cov at about
36,000 cells a minute here, so a full synthesis is expected to take 45 minutes
or more, and it was not run to the end. steer adds about 513,000 cells.

Place and route
---------------

``make pnr`` runs the flow to a finished layout on every block in turn and then
times the routed block at both corners with ``syn/sta_route.tcl`` (setup and
hold a corner, and the count of routing violations). Keep a layout under about
60,000 cells on a machine with 24 GB. Of the blocks above only ingest, rvt,
sched, cfg and wr are that small.

wr was taken through the flow with ``make -C syn pnr PNR_BLOCKS=wr``. It
placed and met setup, then stopped in clock tree synthesis (``RSZ-0060``, the
buffer limit of the resizer). Hold repair had found 1,065 endpoints that fail
hold, the worst by 122 ps, and had inserted 1,494 buffers when the limit was
reached. The failing endpoints are fed from input ports. Their minimum input
delay of 50 ps counts from the ideal clock edge, while the capturing flops see
the delay of the clock tree. A block run alone therefore needs the input
delays to include the clock tree delay of the sending flop, which the
constraints do not yet do. No block has a routed layout yet, so routed timing,
hold and the routing violation count are not available.

Open points
-----------

.. list-table::
   :header-rows: 1

   * - Point
     - State
   * - steer
     - Synthesized alone with 1,248 ps of slack. At 513,363 cells it is too
       large to be laid out whole.
   * - search
     - Not synthesized. ABC stopped with status F on the second cost lane.
   * - ``sdw_top``
     - Not synthesized. It is about 2.1 million cells before search is
       counted.
   * - Input delays of a block run alone
     - Hold fails at the clock tree on every input path, so no layout was
       finished.
   * - drift
     - Mapped with the speed script of ABC, unlike the other rows.
