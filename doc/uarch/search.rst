Spectral search (sdw_search)
============================

Search finds the directions whose steering vectors lie closest to the signal
subspace. It scans a 3 degree grid over the job's elevation field of view and
the full azimuth circle and keeps the three lowest local minima. It refines
every one of them with a zoom at 0.5 degree and a zoom at 0.1 degree, each a
7x7 window that is re-centred a bounded number of times when its best point
lies on its border. In smoothing jobs of two or more sources the first zoom
takes a coarser elevation step toward the horizon, so that its window reaches
as far along a valley there as it does nearer the zenith. It then ranks the
refined points by cost, drops any point close to a better one and reports the
first D. It gets its steering vectors
from ``sdw_steer`` and returns one ``sdw_result_t`` for every subspace
payload, including those with D = 0.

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
     - one payload a job, whose ``n_src`` (D) and ``smooth`` bit select the
       zoom 1 factor
   * - ``sched_all_desc``
     - in
     - ``sdw_job_desc_t [N_JOBS]``
     - ``bank`` of the job
   * - ``cfg_all_tab``
     - in
     - ``sdw_bank_tab_t [N_BANKS]``
     - ``el_steps`` of the job's bank (its ``smooth`` bit is not used)
   * - steer link
     - out and in
     - see the steering vector specification
     - load, clear, one request lane, one vector lane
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
horizon, where the cost changes little per 0.1 degree of el.

Cost pipeline
-------------

One cost lane (``sdw_search_cost``) serves the steer lane. It is a pipeline
of nine stages that takes one steering vector a cycle and gives both costs of
its azimuth pair. Stage s is enabled by the valid bit of stage s - 1, and an
abort clears only the valid bits.

.. list-table::
   :header-rows: 1

   * - Stage
     - Operation
     - Held in
   * - 0
     - 48 products e(d, k) c(k) and e(d, k+8) s(k), 16 squares of the
       steering values
     - ``sdw_search_mul``, ``sdw_search_fold``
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
     - squares and cross product of the 14-bit halves of p + q and p - q
     - ``sdw_search_square``, ``sdw_search_fold``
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
operands in series. Every square (the 16 steering values and the two halves
of each p + q and p - q) is built by ``sdw_search_fold``, which adds each
cross product of two bits once at twice its weight. Synthesis does not find
this symmetry in a multiply of a value by itself, and the folded square of a
19-bit value maps to about half the cells of the Booth multiply (1,745
against 3,522 cells alone). The leaf modules must stay separate modules, because
hierarchical synthesis then maps every leaf instance as a netlist of a few
thousand gates. The cost lane holds about 200,000 generic gates, and a cost
lane mapped as a single module was still in technology mapping after 19
minutes with 3.7 GB in use.

Coarse grid
-----------

Elevation el is the angle from the zenith, in 0.1 degree units: el is 0 at
the zenith and 900 at the horizon. Every elevation in this specification,
whether in 0.1 degree units or in degrees, is measured this way, so a higher
elevation lies nearer the horizon.

``E = min(max(el_steps, 1), 30)``, with ``el_steps`` from
``cfg_all_tab[sched_all_desc[tag.slot].bank]``. The grid has the zenith point
(el 0) and the rows r = 1 to E at elevation 3r degrees. Each row holds 120
points at azimuth 3a degrees, a = 0 to 119. In 0.1 degree units the point (r,
a) is (30r, 30a). The raster index is 0 for the zenith and
``1 + 120 (r - 1) + a`` for (r, a).

The scan issues one steer request a cycle:

1. cycle 0: the zenith (0, 0), whose ``cost_plus`` is the zenith cost;
2. then for r = 1 to E and a = 0 to 59, one cycle each: the point (r, a),
   which gives the cost of (r, a) as ``cost_plus`` and of (r, a + 60) as
   ``cost_minus``.

The scan takes 1 + 60E cycles, at most 1,801. The costs of an even column
are held for one cycle, and the suppression takes the four costs of columns
2j, 2j + 1, 2j + 60 and 2j + 61 together when the odd column arrives.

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

A neighbour at negative elevation, (-30, az), is the point (30, az + 1800), which
is already a neighbour of the zenith, so it adds nothing on this grid. Row E has
no neighbour beyond the field of view.

The three first local minima in the order above are ranked 0, 1 and 2. There
is always at least one, because the first point of the whole grid is a local
minimum. Every kept minimum is a candidate, whatever D is, so a job has K =
min(M, 3) candidates, M being the number of local minima.

During the scan search also keeps the first point of row 1 in the same order,
``b`` (its azimuth ``az_b = 30 a``), for the zenith rule below.

Zooms
-----

Every candidate is refined by two zooms. A zoom has an azimuth step h and an
elevation step v, in 0.1 degree units. Zoom 1 has h = 5 (0.5 degree) and v =
5k. The factor k is taken from the elevation el_s of the start point of zoom
1 when the payload on ``order_search_sub`` has its ``smooth`` bit set and
its ``n_src`` (D) is 2 or more. In every other job k = 1, which includes a
smoothing job of one source.

.. list-table::
   :header-rows: 1

   * - Start elevation el_s
     - k
     - v of zoom 1
   * - below 600 (coarse rows 1 to 19, and the zenith candidate)
     - 1
     - 5
   * - 600 to 749 (rows 20 to 24)
     - 2
     - 10
   * - 750 and more (rows 25 to 30)
     - 4
     - 20

Zoom 2 has h = v = 1 (0.1 degree) everywhere. k is fixed for the whole of
zoom 1 and is held with the candidate, and v = 5k is formed by shifting, so
no multiplier is needed. The steering phase changes with el in proportion to
cos(el), so near the horizon a valley of the cost is several times longer in
elevation than in azimuth, and a window of 0.5 degree steps often ends on its
border long before the minimum.

Zoom 2 keeps its 0.1 degree step and reaches only 0.6 degree from the result
of zoom 1, which lies on a 2 degree lattice when k = 4. A result within 1
degree of the minimum therefore needs zoom 1 to end on the lattice point
nearest it, and the factor does not ensure this. Where the valleys of two
paths merge near the horizon, the floor of the trough slants across the 0.5
degree azimuth columns and each column meets it at a different elevation. The
lowest point of the first window can then lie inside the window on the
trough, several degrees from either path, so zoom 1 ends without re-centring
and zoom 2 reports that point. On the 500 packets of use case 4 the factor
passes 21 packets that k = 1 misses and misses 3 that k = 1 passes (section
Choice of the zoom rule). The loss is a known issue, and the search case
``merged_valleys_lost`` holds the three lost packets.

For one source the lattice costs accuracy as well. A source midway between
two rows of the 2 degree lattice ends about 0.4 degree off, more than the
0.25 degree that a one-source fix needs. With the factor in every mode, 284
of 300 use case 1 packets were within 0.25 degree, and all 16 misses were
elevation errors of 0.3 to 1.05 degrees at el above 60 degrees. The factor
is therefore limited to smoothing jobs, and within them to D of 2 or more,
because nothing keeps one-source packets out of a smoothing bank.
On 120 use case 1 packets of full-length CTEs sent through a smoothing bank,
113 had the source within 0.25 degree of smoothing-mode MUSIC with the
factor for every D and 118 with the rule above, and the largest error fell
from 0.45 to 0.40 degree (``dv/accuracy/one_source_smoothing.py``). Four of
the 120 packets were counted as two sources, so the factor still applies to
them.

A zoom is a series of 7x7 windows. The first window is placed around the zoom's start point, and when the best
point of a window lies on its border, the next window is placed around that
point, up to a bound. The zooms of one candidate depend on no other
candidate.

Windows
~~~~~~~

A window of steps h and v around a centre (el_c, az_c), in 0.1 degree units,
holds the 49 points ``norm(el_c + v (i - 3), az_c + h (j - 3))`` at the
positions (i, j), i and j from 0 to 6. It visits them in this order: for i =
0 to 6, and within that for j = 0 to 6. The centre azimuth is always in 0 to
3599. The centre elevation is a signed value, and it is negative when a window has
walked across the zenith. ``norm(el, az)`` reflects and wraps the point onto
the grid of directions:

1. if el < 0, then el = -el and az = az + 1800, which continues the window
   across the zenith;
2. az = az + 3600 if az < 0, and az = az - 3600 if az >= 3600.

With the bounds below no window point has an elevation below -45 or an
azimuth outside -15 to 3614 before ``norm``, so one reflection and one wrap
are enough. A window with v above 5 starts at el_s of 600 or more and walks
at most 2 x 3 steps of v down, so it never reaches the zenith.

Every centre elevation is limited to ``L - 3v``, where ``L = min(900, 30 E +
15)`` is the elevation limit of the job's grid: the horizon, or half a coarse
step past the last row of a smaller field of view. A window therefore ends at
or below L instead of folding back over the horizon or reaching far past the
field of view. At E = 30 the limits are 885 for v = 5, 870 for v = 10, 840
for v = 20 and 897 for v = 1. E, and
so L, is captured when the payload is accepted and held until the result is
accepted or the job is aborted. A job's bank cannot be loaded while the job
is in the table, so the capture only guards against a later change of the
descriptor.

Every zoom point is requested on lane 0 and costed with ``cost_plus``. A zoom
keeps one best point: its normalized (el, az), its cost and its position (i,
j) in the current window. The first point of the first window becomes the
best, and after that a visited point replaces the best only when its cost is
strictly lower.

Start points
~~~~~~~~~~~~

- Zoom 1 of a candidate starts around its coarse point (30r, 30a), or around
  (15, az_b) when the candidate is the zenith. This start point is (el_s,
  az_s).
- Zoom 2 of a candidate starts around the final best point of its zoom 1, as
  the normalized (el, az).

The first centre is ``(min(el_s, L - 3v), az_s)``, so the limit applies to the
start point as well. Every later centre elevation of the zoom is that first
one plus a whole number of steps v.

Re-centring
~~~~~~~~~~~

When a window has been visited, its best point is on the border if its
position has i or j equal to 0 or 6. A zoom ends with that window when the
best point is not on the border, or when the zoom has already been re-centred
``WALK_1`` = 2 times (zoom 1) or ``WALK_2`` = 1 time (zoom 2). Otherwise it
computes the next centre from the best position (i_b, j_b):

- ``s_i = i_b - 3`` when that is 0 or less; otherwise s_i is the largest s
  of 0 to i_b - 3 with ``el_c + v s <= L - 3v``;
- ``s_j = j_b - 3``;
- ``el_n = el_c + v s_i``;
- ``az_n = az_c + h s_j``, plus 3600 if negative, less 3600 if 3600 or more.

s_i and s_j are whole numbers from -3 to 3. s_i is found by comparing ``el_c
+ v``, ``el_c + 2v`` and ``el_c + 3v`` with ``L - 3v``, with no divider. With
v = 5 or 1 every centre elevation and ``L - 3v`` are multiples of v, so a
clamped centre lands exactly on ``L - 3v``. With v = 10 or 20 the lattice of
the first centre need not meet ``L - 3v``, and a clamped centre then stays
up to v - 5 below it (a start at 750 with v = 20 stops at 830, and its top
row at 890). When s_i and s_j are both zero, which happens only at the
elevation limit, the zoom ends. Otherwise the next window is placed at (el_n,
az_n), the best point stays and its position becomes (i_b - s_i, j_b - s_j), and
the re-centring count of the zoom goes up by one.

The next window visits only its positions (i, j) for which (i + s_i, j +
s_j) lies outside 0 to 6 in either coordinate, in the usual order. The other
positions are points of the window just visited, with the same costs, and
they cannot be lower than the best. Only the window just visited is skipped
in this way, never one before it. A shift of 3 in one coordinate and 0 to 3
in the other leaves 21 to 33 new points, and a window clamped at L can have as
few as 7.

The result of a zoom is its best point when it ends. The window walks in the
(el, az) plane without normalizing its centre, so a walk across the zenith
continues with a negative centre elevation and reflected points, and a walk
across azimuth 0 continues from 3599 on.

Result
------

The result of zoom 2 of every candidate is a refined point with its ``el`` (0
to 900), ``az`` (0 to 3599) and ``cost``. Search orders the K refined points
by cost, the lower cost first and the lower candidate rank first on equal
costs, and goes through them in that order. A point is kept unless it is
close to a point kept before it. A dropped point is discarded and plays no
further part, and the next point in the order takes its place.

Two points x and y are close when ``|el_x - el_y| <= SEP`` and either the
azimuth difference ``min(|az_x - az_y|, 3600 - |az_x - az_y|) <= SEP`` or
``max(el_x, el_y) <= SEP``, with ``SEP`` = 50 (5 degrees). The last term
takes in points on opposite sides of the zenith, whose azimuths can differ by
up to 180 degrees. On the 500 packets of use case 4 the rule drops 59
points, at a median distance of 0.7 degree from the nearest reported peak,
and the paths there are 25 degrees apart.

With P kept points (P is at least 1), ``n_src = min(D, P)``, and the first
n_src kept points are peaks 0 to n_src - 1 in the order above. Peaks at
n_src and above are all zero. ``search_wr_result`` holds the job's ``tag``,
``n_src`` and the quality metrics of the subspace payload unchanged.

When D is 0 nothing is scanned, and the result carries ``n_src = 0``, the
quality metrics and zero peaks.

Zoom and ranking hardware
-------------------------

``sdw_search_zoom`` holds the zoom state of the three candidates: the zoom
(1 or 2), the factor k of zoom 1 (2 bits, set when zoom 1 starts from el_s,
the payload's ``smooth`` bit and D),
the re-centring count, the centre, the shift of the window from the
one before and the best point with its position. Every request carries the
candidate, the zoom, the window position (i, j) and a last-point flag in its
steer info field, so the costs need no other record of what was asked.

.. list-table::
   :header-rows: 1

   * - Candidate state
     - Meaning
   * - ready
     - its next window can be issued
   * - issue
     - its window is being issued
   * - wait
     - the last point is issued and its cost has not arrived
   * - decide
     - the last cost has arrived, and the best point of the window is final
   * - done
     - zoom 2 has ended, or the candidate does not exist

One issue engine serves all candidates. When it is free it takes the first
ready candidate in turn order, starting after the one it issued last, and
then issues one new point of that window a cycle. It steps from one new
position to the next in a single cycle, because the new positions of a row
are the whole row or one block at its left or right edge, and a row with
none is passed over, so no cycle is spent on a skipped position. There is
one idle cycle between two windows.

In the decide state the candidate tests the border, its bound and the
elevation limit, and moves the window or ends the zoom in one cycle. A
clamped window moves by the largest whole number of steps v that keeps its
centre at or below ``L - 3v``, which is 0, 1 or 2 steps, so the shift is
found by three comparisons and no divider is needed. The products v (i - 3),
v s and 3v take v = 5k in zoom 1, which is 5 shifted left by 0, 1 or 2
bits, and v = 1 in zoom 2. The last cost of a window reaches the candidate
22 cycles after the point is issued, and its next window can start issuing
26 cycles after that point.

When every candidate is done, the refined points are ordered by cost in one
cycle and registered, and ``sdw_search_pick`` applies the separation rule to
the ordered points and forms the result in the next cycle.

Cycle behaviour
---------------

Search handles one job at a time. ``search_order_ready`` is high only while
search is idle. When it accepts a payload it loads steer in the same cycle and
starts the scan in the next cycle. The result is held on ``search_wr_valid``
until it is accepted, and search is idle again in the next cycle.

The zooms of the candidates are issued in turn, in rank order. At each turn
search issues the next window of a candidate once the last cost of that
candidate's previous window has arrived. It passes over a candidate that is
done and one whose costs are still arriving, and issues the first candidate in
turn order that can issue. When no candidate can issue, the issue waits. The order of issue
does not change the result, because the zooms of one candidate depend on no
other candidate, and the ranking waits for every zoom to end.

The worst case is a job with D = 3, E = 30 and three candidates, in which
every zoom is re-centred to its bound and every re-centred window holds 33
new points. The elevation factor of zoom 1 changes neither the number of
windows nor the points of a window, so it leaves the worst case as it is.
With steer handling one azimuth pair a cycle on the coarse grid, it takes:

.. list-table::
   :header-rows: 1

   * - Part
     - Cycles
   * - coarse scan, 1 + 60E points of issue
     - 1,801
   * - two steer and cost pipeline latencies
     - 44
   * - non-maximum suppression of the last two rows after the scan
     - 120
   * - first windows, 6 of 49 points
     - 294
   * - re-centred windows, 3 x (2 + 1) of at most 33 points
     - 297
   * - one idle cycle between two of the 15 windows
     - 14
   * - ranking and drop
     - 8
   * - total
     - 2,578

The result must be valid at most 2,600 cycles after the payload is accepted,
so the worst case has 22 cycles of margin. The unit testbench checks this
limit on every job. When every window holds 21 points or more, a candidate's
next window in turn order starts two windows after its previous one, which is
longer than the 22 cycles of the steer and cost latency, so three walking
candidates leave no gap. A window clamped at the elevation limit can be as
short as 7 points, and a job with fewer candidates waits up to that latency
between windows, but in both cases the waits are shorter than the points they
replace. With two azimuth pairs a cycle the scan takes 1 + 30E cycles, and the
bound is 900 cycles lower. For D = 0 the result is valid in the cycle after
acceptance.

In the hardware a candidate's next window starts issuing 26 cycles after
the last point of its previous window, and one cycle passes between two
windows. Counted through the issue order for every mix of walk counts and
window sizes (7, 13, 21 and 33 points) of one to three candidates, the zoom
part takes at most 605 cycles, the 591 points and 14 idle cycles of the
table, and only with three candidates at both bounds and 33-point windows.
The suppression is taken as 120 cycles, two rows of 60 after the scan, and
the design must finish it within that. These counts
were made by reasoning over the issue order and were not measured, and no
test job reaches the worst case. Over the search cases of the unit testbench
the longest job took 2,477 cycles (case ``walk_worst_smooth``, 547 zoom
points).

Against the rule before, which the unit testbench measured at 1,312 cycles
with two pairs a cycle, the one-pair scan adds 900 cycles and the
re-centred windows at most 297. Zooming every kept minimum adds nothing in
the worst case, because a job with D = 3 and three minima zoomed all three
before.

``sched_all_abort`` drops the job, pulses ``search_steer_clear`` and
withdraws a result that has not been accepted. Search is idle and ready in the
cycle after the abort. A reset has the same effect, and
``search_order_ready`` stays low in the first cycle after the reset ends.

Choice of the zoom rule
-----------------------

The zoom rule was chosen on the 500 packets of use case 4 (two coherent paths
25 degrees apart at 20 dB, smoothing mode), judged against the MUSIC truth, the D
lowest minima of the MUSIC spectrum (Verification, section Use-case
measurements). Every packet is run through the bit-true model once, and search is
run again on the subspace payload it received, with one change at a time. You
reproduce the tables with:

.. code-block:: none

   python3 dv/accuracy/search_causes.py --count 500 --jobs 2

Of the 500 packets, 483 are solved and 17 are coherence errors, which no
search rule changes. The rule before is the rule above without the elevation
factor (three minima, windows re-centred 2 and 1 times), and 437 packets pass
under it. "Recovered" counts the packets that pass under a variant and missed
under the rule before, "lost" those that passed before and miss under it, and
"points" the most zoom points of one job of the 483.

.. list-table::
   :header-rows: 1

   * - Variant
     - Pass of 500
     - Recovered
     - Lost
     - Points
   * - the rule before: three minima, windows re-centred 2 and 1 times
     - 437
     - 0
     - 0
     - 506
   * - the coarse point nearest each MUSIC peak in place of the minima
       (needs the answer)
     - 466
     - 32
     - 3
     - 394
   * - four minima zoomed at 0.5 degree, the best three apart zoomed at
       0.1 degree
     - 437
     - 0
     - 0
     - 609
   * - six minima zoomed at 0.5 degree, the best three apart zoomed at
       0.1 degree
     - 437
     - 0
     - 0
     - 736
   * - six minima, every one zoomed twice
     - 437
     - 0
     - 0
     - 936
   * - six minima along one axis, the best three apart zoomed at 0.1
       degree
     - 437
     - 9
     - 9
     - 804
   * - the same with the six kept 5 degrees apart
     - 450
     - 17
     - 4
     - 794
   * - third candidate the lowest coarse point over 5 degrees from zoom 1
       of the first
     - 435
     - 2
     - 4
     - 605
   * - the same over 8 degrees
     - 434
     - 2
     - 5
     - 597
   * - the same over 12 degrees
     - 434
     - 1
     - 4
     - 584
   * - zoom 1 elevation step x2 from el 60 and x4 from el 75 degrees, the
       rule above
     - 455
     - 21
     - 3
     - 518
   * - zoom 1 elevation step x2 from el 60 degrees
     - 454
     - 17
     - 0
     - 518
   * - zoom 1 elevation step x4 from el 75 degrees
     - 447
     - 13
     - 3
     - 506
   * - x2 from el 45 and x4 from el 75 degrees
     - 454
     - 21
     - 4
     - 501
   * - x2 from el 60, x4 from el 75 and x8 from el 84 degrees
     - 448
     - 22
     - 11
     - 518
   * - the rule above with zoom 2 scaled the same way
     - 464
     - 28
     - 1
     - 509
   * - the rule above with the zoom 1 azimuth step x2 within 15 and x4
       within 6 degrees of the zenith
     - 454
     - 21
     - 4
     - 518
   * - the rule above with six minima, the best three apart zoomed at 0.1
       degree
     - 455
     - 21
     - 3
     - 709
   * - the rule above with zoom 2 re-centred up to 2 times
     - 456
     - 23
     - 4
     - 580
   * - the rule above with zoom 1 re-centred once
     - 452
     - 19
     - 4
     - 460

The causes of the misses are counted in this order: a coherence error (no
solve), a spectrum with fewer minima than paths (none here), a source count
below the paths, a refined point within 1 degree of every MUSIC peak that the
ranking or the separation dropped, no zoom start within 3 degrees of a MUSIC
peak, and a start near the peak whose zooms did not reach it (zoom reach). A
miss whose unfound peak lies more than 75 degrees from the zenith, where the
cost is flat in elevation, is counted apart.

.. list-table::
   :header-rows: 1

   * - Cause
     - Rule before
     - Rule chosen
   * - no solve (drift coherence error)
     - 17
     - 17
   * - source count below the paths
     - 0
     - 0
   * - ranking and separation
     - 1
     - 1
   * - no start within 3 degrees of a MUSIC peak, the peak more than 75
       degrees from the zenith
     - 25
     - 16
   * - no start within 3 degrees of a MUSIC peak, the peak within 75
       degrees of the zenith
     - 11
     - 4
   * - zoom reach, the peak more than 75 degrees from the zenith
     - 7
     - 6
   * - zoom reach, the peak within 75 degrees of the zenith
     - 2
     - 1
   * - all misses
     - 63
     - 45

More coarse minima recover none of the misses. Where a path is missed, its
valley merges with the other path's on the 3 degree grid and has no coarse
minimum of its own, so further minima lie elsewhere. Zooming the coarse point
nearest each MUSIC peak, which needs the answer, passes 466. Minima along one
axis find some of the merged valleys, but only when they are kept 5 degrees
apart, and then at 794 zoom points against 506. The lowest coarse point
outside a radius of the first path loses more packets than it recovers.

Most misses of the rule before have the unfound peak more than 75 degrees
from the zenith, or no start near it. The elevation factor of zoom 1 recovers 21 of them at no cost
in windows, because near the horizon a 0.5 degree window covers only a short
part of a valley that is long in elevation. The factors of 2 from el 60
degrees and 4 from el 75 degrees follow 1 / cos(el) rounded to a power of
two, so a window covers about the same part of the sphere as nearer the
zenith. The
variants of the table around them (other bounds, a factor of 8, one factor
alone) pass at most as many. Scaling zoom 2 as well passes 464 in this
analysis, but it leaves the reported elevation on a grid of up to 0.4
degree, and it was neither modelled nor run on the other populations, so it
is not part of the rule. A larger azimuth step of zoom 1 near the zenith passes 454.

The factor was first measured in every mode. Use case 1 then lost packets
(section Zooms), so the factor is limited to smoothing jobs. A single source
in a smoothing bank loses accuracy in the same way, so the factor is further
limited to jobs with D of 2 or more. Every use case 4 job is a smoothing job,
and every solved use case 4 packet has D of 2 or more, so neither limit
changes a figure of this section.

The factor loses three packets that k = 1 passes (packets 72, 258 and 303 of
the seed ``two_path_walk``). In each, a path 86 to 89 degrees from the zenith
is reported 1.3 to 2.3 degrees off in elevation, where k = 1 comes within 1
degree of it. These packets are the search case ``merged_valleys_lost``. Of
the variants in the table, only the factor of 2 alone recovers packets
without losing any, and it passes 454, one fewer than the rule, so the rule
is kept.

The bounds of 2 and 1 re-centrings are kept. They are the largest that keep
the worst case within the latency budget of the top level. A second
re-centring of zoom 2 passes one packet more (456) and would add 99 points to
the worst case.

With this rule use case 4 passes 455 of 500 (91.0%) in the model against its
90% target (``make use-case-4``).

Smoothing mode
--------------

A payload with ``smooth`` set carries each eigenvector in the nine steering
lanes 0 to 4 and 8 to 11. Search clears the other seven lanes of every
vector when it takes the payload, so the cost depends only on the nine
entries. Steer sends the nine-element subarray vector in the same lanes, with
the centre entry (92682, which is 1/sqrt 2 with 17 fraction bits) in
``cos_psi`` lane 4. Search also clears ``cos_psi`` lanes 5 to 7 and
``sin_psi`` lanes 4 to 7 of every steering vector of a smoothing job before
the cost lane. Steer sends zeros there already, but A sums every lane, so
one stray value would move every cost of the job.

Nothing else changes. p and q are formed from the same lanes, and the centre
entry sits in a cos lane, which the point (el, az + 180) leaves unchanged, so
that point still negates only q and one vector gives both costs of the pair.
A is computed from the values that arrive, so it is close to 4.5 in place of
8 with the same 34 fraction bits. The grid, minima and result are the same
in both modes, and the zooms differ only in the elevation factor of zoom 1
(section Zooms).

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
reset at a random cycle within the cycle limit (``SEARCH_CYCLES_MAX``) of its
start and sends it again, and it checks that limit on every job. At the end
it prints how many zoom windows were issued and how many of them were
re-centred.

The ``walk_`` cases draw jobs from the scenario generator until the model's
trace shows what the case is for, and fail when a bounded number of draws
gives too few. The window cases look only at the zooms of reported peaks: a
re-centred window that found a lower point (``walk_border``), such a window
across the zenith (``walk_zenith``), and a re-centred window across azimuth 0
(``walk_az_wrap``) and at the elevation limit of the horizon
(``walk_el_limit``). In the last two the walk finds no lower point with the
nominal seed, so their results equal those of a zoom of one window, and a
wrong walk there shows only when it reaches a lower point. The other cases
look for a dropped point (``walk_dropped``), two refined points within 1.5
degrees of the separation (``walk_separation``), a zoom that started more than
the separation away from the point that dropped it (``walk_into_other``), and
two sources inside one coarse cell (``walk_one_cell``). Four cases look at the
elevation factor of zoom 1: a re-centred window of scaled step that found a
lower point for a reported peak (``walk_el_scaled``), a scaled window whose
centre stopped part of a step below ``L - 3v`` (``walk_part_step``), two paths
25 degrees apart, one more than 75 degrees from the zenith, where a reported
peak lies within 1 degree of a path that has no kept coarse minimum within 3
degrees (``merged_valleys``), and the use case 4 packets that the factor loses
against k = 1 (``merged_valleys_lost``). The last case takes the payloads that
search receives from the bit-true engine, puts the engine's steering positions
in both banks, and fails when a payload gives the same result with k = 1.
``walk_cycle_bound`` keeps the four jobs with the most zoom points of 24
draws. With the seed ``nominal`` its longest job takes 2,385 cycles on the
RTL, about 455 zoom points at the measured 1,930 cycles plus one a point
(481 points before the elevation factor), against 591 in the worst case above, so no case
reaches the cycle bound itself. Random draws seldom walk all three
candidates to their bounds. In 40 draws each of three sources at el 60
degrees or more at 10 dB (smoothing and plain) and 60 each of random orthonormal
subspaces, no job had all three candidates re-centred to both bounds, and at
most one did. ``walk_worst`` and ``walk_worst_smooth`` take eight payloads
from a hill climb on the model's zoom counts, in which every candidate walks
both zooms to their bounds, with up to 547 zoom points (Verification,
section Search at the zoom bound).

The cases ``tied_minima`` and ``tied_coarse_minima`` build exact subspaces of
sources placed symmetrically, at opposite azimuths or mirrored about azimuth
0, so that minima have exactly equal costs. They keep only jobs whose result
the model shows to change if a tie were broken the other way, the first for
the ranking of refined points, the second for the ranking of coarse minima.

Slots 0 and 1 of every case use bank 0, with a field of view of 30
elevation steps, and slots 2 and 3 bank 1, whose field of view the case sets.
The subspace of a job is the double-precision signal subspace of a scenario
covariance rounded to 16 fraction bits, so the cases see realistic vectors
without the run time of the Jacobi model.

The smoothing-mode cases (``smooth_``) set the smoothing bit of both banks,
or of bank 0 only in ``smooth_mixed``, and their paths are coherent. Their
subspaces come from the smoothed 9x9 real matrix, in the lane order that
order gives them. These cases give steer the bank tables unchanged.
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
   * - 339,688
     - 41,049
     - 781
     - ``steer_search_vec[113]`` to ``square_q[30]`` of the folded square of
       lane 5 in the norm

The figures include the zoom 1 elevation factor (340,351 cells and
41,019 um^2 before it). The synthesis before the factor took about 55
minutes with two cores on a shared machine. The 48 product multipliers of 18 by 19 bits take 3,255 cells each, about half of
the unit, and the non-maximum suppression with its four row buffers of 120
costs takes 84,974 cells.
