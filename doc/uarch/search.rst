Spectral search (sdw_search)
============================

Search finds the directions whose steering vectors lie closest to the signal
subspace. It scans a 3 degree grid over the job's elevation field of view and
the full azimuth circle, keeps the three lowest local minima, and refines each
of the first D of them with a 7x7 zoom at 0.5 degree and a 7x7 zoom at 0.1
degree. It gets its steering vectors from ``sdw_steer`` and returns one
``sdw_result_t`` for every subspace payload, including those with D = 0.

The cost of a direction is ``|a|^2 - sum over d of (e(d) . a)^2`` with the real
steering vector a of steer. Because the point (el, az + 180) has every
``psi`` negated, one steering vector gives the costs of both points of an
azimuth pair, and no divider is needed.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Type
     - Use
   * - ``order_search_valid``, ``search_order_ready``, ``order_search_sub``
     - in, out, in
     - ``sdw_subspace_t``
     - one payload a job
   * - ``sched_all_desc``
     - in
     - ``sdw_job_desc_t [N_JOBS]``
     - ``bank`` of the job
   * - ``cfg_all_tab``
     - in
     - ``sdw_bank_tab_t [N_BANKS]``
     - ``el_steps`` of the job's bank
   * - steer link
     - out and in
     - see the steering vector specification
     - load, clear, two request lanes, two vector lanes
   * - ``search_wr_valid``, ``wr_search_ready``, ``search_wr_result``
     - out, in, out
     - ``sdw_result_t``
     - one result a job
   * - ``sched_all_abort``
     - in
     - bit
     - drops the job and clears the steer pipeline

Cost arithmetic
---------------

The subspace entries ``e(d, k)`` are signed with 16 fraction bits
(``SUBVEC_W`` = 18), and ``e(d)`` is zero for d >= D. The steering values
``c(k) = cos_psi[k]`` and ``s(k) = sin_psi[k]`` are signed with 17 fraction
bits. For d = 0 to 2:

- ``p(d) = (sum over k = 0..7 of e(d, k) * c(k) + 2^8) >>> 9``
- ``q(d) = (sum over k = 0..7 of e(d, k+8) * s(k) + 2^8) >>> 9``

p and q have 24 fraction bits. Every e(d) has unit norm within the Jacobi
tolerance, so p and q stay below 2.9 in magnitude and are kept as 27-bit
signed values. The squared norm of the steering vector is computed from the
same rounded values, ``A = sum over k = 0..7 of c(k)^2 + s(k)^2`` (34 fraction
bits, close to 8), and the two costs are

- ``cost_plus = (2^14 * A - sum over d of (p(d) + q(d))^2) >>> 22``, the cost
  of (el, az)
- ``cost_minus = (2^14 * A - sum over d of (p(d) - q(d))^2) >>> 22``, the cost
  of (el, az + 180)

Both terms have 48 fraction bits before the shift. Costs are signed
two's-complement ``COST_W`` = 32 bit values with 26 fraction bits and are
compared as signed numbers. A cost can be slightly negative when the subspace
holds the steering vector almost exactly.

The computed A, rather than the ideal 8, makes the cost the energy of the
steering vector outside the subspace, which the rounding of the steering
values changes only to second order. Together with the 17-bit steering values
and the 24-bit p and q this keeps the cost resolution fine enough near the
horizon, where the cost changes little per 0.1 degree of elevation.

Cost pipeline
-------------

Each steer lane has its own cost lane (``sdw_search_cost``), a pipeline of
nine stages that takes one steering vector a cycle. Stage s is enabled by the
valid bit of stage s - 1, and an abort clears only the valid bits.

.. list-table::
   :header-rows: 1

   * - Stage
     - Operation
     - Held in
   * - 0
     - 48 products e(d, k) c(k) and e(d, k+8) s(k), 16 squares of the
       steering values
     - ``sdw_search_mul``
   * - 1, 2
     - pair sums of the products and of the squares
     - ``sdw_search_dot``, ``sdw_search_norm``
   * - 3
     - p(d) and q(d) rounded to 27 bits
     - ``sdw_search_dot``
   * - 4
     - p + q and p - q (28 bits), A (40 bits)
     - ``sdw_search_cost``, ``sdw_search_norm``
   * - 5
     - partial products of the 14-bit halves of p + q and p - q
     - ``sdw_search_square``
   * - 6
     - the six squares (56 bits)
     - ``sdw_search_square``
   * - 7
     - the sums over sources of (p + q)^2 and of (p - q)^2
     - ``sdw_search_cost``
   * - 8
     - ``cost_plus`` and ``cost_minus``
     - ``sdw_search_cost``

No stage has more than one multiply of 19 by 19 bits or one addition of three
operands in series. The leaf modules must stay separate modules, because
hierarchical synthesis then maps every leaf instance as a netlist of a few
thousand gates. Each cost lane holds about 200,000 generic gates, and a cost
lane mapped as a single module was still in technology mapping after 19
minutes with 3.7 GB in use.

Coarse grid
-----------

``E = min(max(el_steps, 1), 30)``, with ``el_steps`` from
``cfg_all_tab[sched_all_desc[tag.slot].bank]``. The grid has the zenith point
(el 0) and the rows r = 1 to E at elevation 3r degrees. Each row holds 120
points at azimuth 3a degrees, a = 0 to 119. In 0.1 degree units the point (r,
a) is (30r, 30a). The raster index is 0 for the zenith and
``1 + 120 (r - 1) + a`` for (r, a).

The scan issues one steer request a cycle and lane:

1. cycle 0: the zenith (0, 0) on lane 0 only, whose ``cost_plus`` is the
   zenith cost;
2. then for r = 1 to E and j = 0 to 29, one cycle each: lane 0 requests (r,
   2j) and lane 1 requests (r, 2j + 1). Lane l gives the cost of (r, 2j + l)
   as ``cost_plus`` and of (r, 2j + l + 60) as ``cost_minus``.

The scan takes 1 + 30E cycles, at most 901.

Minima
------

Points are ordered by cost and then by raster index: x precedes y when
``cost(x) < cost(y)``, or the costs are equal and x has the smaller raster
index. No two points are equal in this order.

A point is a local minimum when it precedes each of its neighbours:

- the neighbours of (r, a) are (r, a - 1) and (r, a + 1), azimuth taken modulo
  120, the three points (r - 1, a - 1), (r - 1, a), (r - 1, a + 1) for r >= 2,
  the zenith for r = 1, and (r + 1, a - 1), (r + 1, a), (r + 1, a + 1) for r <
  E;
- the neighbours of the zenith are the 120 points of row 1.

A neighbour at negative elevation, (-3, az), is the point (3, az + 180), which
is already a neighbour of the zenith, so it adds nothing on this grid. Row E has
no neighbour beyond the field of view.

The three first local minima in the order above are ranked 0, 1 and 2. There
is always at least one, because the first point of the whole grid is a local
minimum. With M the number of minima (at most 3 kept), the result has
``n_src = min(D, M)`` peaks.

During the scan search also keeps the first point of row 1 in the same order,
``b`` (its azimuth ``az_b = 30 a``), for the zenith rule below.

Zooms
-----

A zoom of step h around a centre (el_c, az_c) in 0.1 degree units visits 49
points in this order: for i = 0 to 6, and within that for j = 0 to 6, the point
``norm(el_c + h (i - 3), az_c + h (j - 3))``. The centre elevation is first
limited to ``900 - 3h``, so the window ends at the horizon instead of folding
back over it, where every point beyond 90 degrees would repeat one inside.
``norm(el, az)`` reflects and wraps the point onto the grid of directions:

1. if el < 0, then el = -el and az = az + 1800, which continues the window
   across the zenith;
2. az = az + 3600 if az < 0, and az = az - 3600 if az >= 3600.

Every zoom point is requested on lane 0 and costed with ``cost_plus``. The
best point of a zoom is the first one with the lowest cost in visiting order
(a later point replaces the best only with a strictly lower cost), and it is
kept as the normalized (el, az) and its cost.

For each rank d < n_src:

- zoom 1 uses step 5 around minimum d, or around (15, az_b) when minimum d is
  the zenith, with the centre elevation limited to 885;
- zoom 2 uses step 1 around the best point of zoom 1 of rank d, with the
  centre elevation limited to 897.

The zooms are issued in this order: zoom 1 of ranks 0, 1, ..., n_src - 1, then
zoom 2 of the same ranks. Zoom 2 of rank d starts once the last cost of zoom 1
of rank d has arrived, so the issue can pause for a few cycles when n_src is
small.

Result
------

The best point of zoom 2 of rank d gives peak d: ``az`` (0 to 3599), ``el`` (0
to 900) and ``cost``. The peaks are then ranked by cost, the lower cost first
and the lower rank d first on equal costs. Peaks at n_src and above are all
zero. ``search_wr_result`` holds the job's ``tag``, ``n_src`` and the quality
metrics of the subspace payload unchanged.

When D is 0 nothing is scanned, and the result carries ``n_src = 0``, the
quality metrics and zero peaks.

Cycle behaviour
---------------

Search handles one job at a time. ``search_order_ready`` is high only while
search is idle. When it accepts a payload it loads steer in the same cycle and
starts the scan in the next cycle. The result is held on ``search_wr_valid``
until it is accepted, and search is idle again in the next cycle.

For D = 3 and E = 30, the result is valid at most 1,400 cycles after the
payload is accepted (the coarse scan of 901 cycles, two steer and cost
pipeline latencies, 60 cycles to finish the non-maximum suppression of the
last two rows and 294 zoom cycles). The unit testbench measures 1,312 cycles
for such a job, 1,212 at D = 2 and 1,135 at D = 1. For D = 0 the result is
valid in the cycle after acceptance.

``sched_all_abort`` drops the job, pulses ``search_steer_clear`` and
withdraws a result that has not been accepted. Search is idle and ready in the
cycle after the abort. A reset has the same effect, and
``search_order_ready`` stays low in the first cycle after the reset ends.

Smoothing mode
--------------

A payload with ``smooth`` set carries each eigenvector in the nine steering
lanes 0 to 4 and 8 to 11. Search clears the other seven lanes of every
vector when it takes the payload, so the cost depends only on the nine
entries. Steer sends the nine-element subarray vector in the same lanes, with
the centre entry (92682, which is 1/sqrt 2 with 17 fraction bits) in
``cos_psi`` lane 4.

Nothing else changes. p and q are formed from the same lanes, and the centre
entry sits in a cos lane, which the point (el, az + 180) leaves unchanged, so
that point still negates only q and one vector gives both costs of the pair.
A is computed from the values that arrive, so it is close to 4.5 in place of
8 with the same 34 fraction bits. The grid, minima, zooms and result are the
same in both modes.

Test vectors
------------

The unit testbench runs search with steer and reads these files from its
vector folder, one packed value a line in hex:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``desc.hex``
     - ``N_JOBS`` lines of ``sdw_job_desc_t``, entry 0 first
   * - ``tab.hex``
     - ``N_BANKS`` lines of ``sdw_bank_tab_t``, bank 0 first
   * - ``search_in.hex``
     - ``sdw_subspace_t``, one line a job
   * - ``search_out.hex``
     - ``sdw_result_t``, one line a job
   * - ``cost_map.hex``
     - for every job with D >= 1, the 1 + 120E coarse costs in raster order,
       8 hex digits a line
   * - ``steer_tab.hex``
     - ``N_BANKS`` lines of ``sdw_bank_tab_t``, the tables steer is given

The testbench compares the coarse costs where they enter the non-maximum
suppression, and every result. It cuts every fourth job with an abort or a
reset at a random cycle and sends it again, and it checks the 1,400-cycle
limit on every job.

The smoothing-mode cases (``smooth_``) give steer the bank tables unchanged.
Their ``_stand_in`` copies give steer each smoothing bank with ``smooth``
cleared and ``sub_x``, ``sub_y`` in lanes 0 to 3 of ``pos_x``, ``pos_y``. The
testbench then sets the centre lane and clears the unused lanes of those
jobs' vectors, which gives search the nine-element vector that the model
expects while steer builds only the 16-element one.

Synthesis
---------

You synthesize and time search alone with ``make -C syn synth-block
SDW_BLOCK=search``. The figures below are at the slow corner (ASAP7 WC)
before placement, with ideal clocks and the 500 ps input delay of the
constraints.

.. list-table::
   :header-rows: 1

   * - Cells
     - Area (um^2)
     - Worst setup slack (ps)
     - Worst path
   * - 930,867
     - 104,496
     - 963
     - ``steer_search_vec[10]`` to a product flop of a norm square

The run took 40 minutes with two cores, of which technology mapping took 16
minutes, and Yosys peaked at 2.0 GB. The 160 multipliers of the two cost
lanes are mapped at about 5,100 cells each and make up most of the cells.
