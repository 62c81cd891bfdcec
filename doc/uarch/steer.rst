Steering vectors (sdw_steer)
============================

Steer turns a direction (elevation from zenith, azimuth) into the real
steering vector ``[cos psi(0..7), sin psi(0..7)]`` of the unitary-transformed
array, without the factor sqrt 2, which scales every cost equally. It serves
search on one lane (``STEER_LANES`` = 1), which takes one point a cycle and
returns its vector a fixed number of cycles later, so on the coarse grid one
azimuth pair is handled a cycle. All phases are in turns and wrap. A bank in smoothing mode
gets the nine-element subarray vector in the same lanes.

For element k (0 to 7) at position (X(k), Y(k)) in half-wavelengths,

``psi(k) = pi * s * (X(k) * u + Y(k) * v)`` with ``u = sin(el) * cos(az)`` and
``v = sin(el) * sin(az)``.

The wavelength scale s is the one carried in the subspace payload
(``sdw_subspace_t.scale``), which the context store merged for the tag, and
not the channel entry of the job. A context can merge packets received on
several RF channels, and only the merged scale matches its matrix.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Type
     - Use
   * - ``sched_all_desc``
     - in
     - ``sdw_job_desc_t [N_JOBS]``
     - ``bank`` of the job being loaded
   * - ``cfg_all_tab``
     - in
     - ``sdw_bank_tab_t [N_BANKS]``
     - ``pos_x``, ``pos_y`` of elements 0 to 7, ``sub_x``, ``sub_y`` of
       subarray elements 0 to 3 (signed Q4.12) and ``smooth``
   * - ``search_steer_load``, ``search_steer_job``
     - in
     - bit, ``sdw_steer_job_t``
     - loads the job's slot and merged scale (unsigned Q2.14)
   * - ``search_steer_clear``
     - in
     - bit
     - drops every point in flight
   * - ``search_steer_valid``, ``search_steer_req``
     - in
     - ``[STEER_LANES]`` bits, ``sdw_steer_req_t [STEER_LANES]``
     - one point a cycle; el 0 to 900, az 0 to 3599, in 0.1 degree
   * - ``steer_search_valid``, ``steer_search_vec``
     - out
     - ``[STEER_LANES]`` bits, ``sdw_steer_vec_t [STEER_LANES]``
     - the vector, with the request echoed in ``point``

The link has no ready. A point requested in cycle t has its vector valid in
cycle t + ``STEER_LAT``, with ``STEER_LAT`` = 13. Points may
be requested from the cycle after the load, and the load must not change
while points are in flight. ``search_steer_clear`` clears every valid in the
pipeline in the next cycle.

Job constants
-------------

At the load, with ``bank = sched_all_desc[slot].bank``, s the loaded scale
and X, Y the positions of that bank, steer computes for k = 0 to 7

``GX(k) = (s * X(k) + 2^8) >>> 9`` and ``GY(k) = (s * Y(k) + 2^8) >>> 9``.

s * X(k) has 26 fraction bits, so GX and GY are ``s * X / 2`` in turns per
unit of u with 18 fraction bits, 23 bits signed.

Smoothing mode
--------------

When the bank of the loaded job has ``smooth`` set, steer builds the
nine-element subarray vector in the same lanes. GX(k) and GY(k) for k = 0 to
3 are then computed from the bank's ``sub_x`` and ``sub_y`` (subarray
elements 0 to 3 from the subarray centre, signed Q4.12) in place of
``pos_x`` and ``pos_y``, and the lanes carry the values below.

.. list-table::
   :header-rows: 1

   * - Lane k
     - ``cos_psi[k]``
     - ``sin_psi[k]``
   * - 0 to 3
     - ``COS(phi(k))``
     - ``SIN(phi(k))``
   * - 4
     - 92682 (1/sqrt 2 with 17 fraction bits)
     - 0
   * - 5 to 7
     - 0
     - 0

The mode is taken from the bank at the load together with the positions, so
it holds for the whole job. ``STEER_LAT`` and the rate of one point a cycle
are the same in both modes.

Sine lookup
-----------

One lookup gives both ``SIN(phi)`` and ``COS(phi)`` of a 22-bit phase phi
(unsigned, a full turn is 2^22). The results are signed with 17 fraction bits
(``STEER_W`` = 19 bits, -131072 to 131072). The table holds sine and cosine
at the centres of 64 cells of the first octant, and a second-order step
from the cell centre gives the value in between.

1. ``o = phi >> 19`` is the octant and ``r = phi mod 2^19``. When o is odd,
   r is replaced by ``r xor (2^19 - 1)``, which mirrors it onto the first
   octant.
2. ``i = r >> 13`` (0 to 63) and ``e = 2 * (r mod 2^13) + 1 - 2^13``, an odd
   offset from the cell centre in half phase steps (-8191 to 8191).
3. ``w = (e * 25736) >>> 12``, where 25736 is 2 pi rounded to 12 fraction
   bits. w is the offset in radians with 23 fraction bits (17 bits signed).
4. ``b = BEND_TAB[|e| >> 7]`` is 1 - cos of the offset with 23 fraction bits.
5. With ``S = SIN_TAB[i]`` and ``C = COS_TAB[i]``, the two sums are
   ``F = S * 2^23 + C * w - S * b`` and ``B = C * 2^23 - S * w - C * b``.
6. When ``o[0] xor o[1]`` is set, the sine sum is B and the cosine sum F.
   Otherwise the sine sum is F and the cosine sum B. The sine sum is negated
   when ``o[2]`` is set, and the cosine sum when ``o[1] xor o[2]`` is set.
7. ``SIN(phi) = (sine sum + 2^24) >>> 25`` and ``COS(phi)`` likewise.

The tables are, with halves rounded away from zero:

- ``SIN_TAB[i] = round(2^19 * sin(x(i)))`` and ``COS_TAB[i] = round(2^19 *
  cos(x(i)))`` at the cell centres ``x(i) = pi * (2i + 1) / 512``, 19 bits
  unsigned (3217 to 524278);
- ``BEND_TAB[j] = round(2^23 * d(j)^2 / 2)`` with ``d(j) = 2 pi * (128j +
  64) / 2^23``, the middle of offset bin j, 8 bits unsigned (0 to 155).

The three columns are the generated module ``sdw_sine_rom``, written by
``scripts/gen_sine_rom.py``. Each column is its own case statement, so
synthesis sees tables of 1,216, 1,216 and 512 bits, all under the flow's
4,096-bit memory limit, and maps them to logic.

Note that the mirror in step 1 is a bit inversion, so the lookup evaluates
the phase half a step late, at ``phi + 1/2``. This offset is 0.75 urad and is
included in the error figures below.

Direction to phase
------------------

An angle a in 0.1 degree (0 to 3599 for azimuth, 0 to 900 for elevation)
becomes the phase ``P(a) = ((a * 4772186 + 2^11) >> 12) mod 2^22``, where
4772186 = round(2^34 / 3600).

1. ``se = SIN(P(el))``, and ``ca = COS(P(az))`` and ``sa = SIN(P(az))`` from
   one lookup of P(az).
2. ``u = (se * ca + 2^15) >>> 16`` and ``v = (se * sa + 2^15) >>> 16``, signed
   with 18 fraction bits (20 bits).
3. ``phi(k) = ((GX(k) * u + GY(k) * v + 2^13) >>> 14) mod 2^22``, the phase
   ``psi(k) / 2 pi`` in turns.
4. ``cos_psi[k] = COS(phi(k))`` and ``sin_psi[k] = SIN(phi(k))``, from one
   lookup of phi(k).

Pipeline
--------

The lane is a 13-stage pipeline with no stall: request register, angle
multiply, phase rounding, three lookup stages (table, step and bend
multiplies, sum), the u and v products, their rounding, the 16 position
products, the phase sums, and three lookup stages again. No stage chains a
multiply with an add. Four multipliers form the job constants, two elements
of x and y a cycle, so the constants take six cycles after the load (bank
registers, four product rounds, rounding). A point requested in the cycle
after the load first reads them nine cycles after the load.

The lane makes ten lookups a point: one of P(el), built without its cosine
half (parameter ``COSINE`` of ``sdw_steer_sine``), one of P(az) and one for
each of the eight phi(k). Each lookup has its own copy of the three tables.
The smoothing-mode lane select sits after the output registers and is driven
by a flop that changes only at a load.

Lookup error budget
-------------------

The lookup is budgeted at a worst error of 1 LSB of ``STEER_FRAC`` against
the true sine and cosine. The earlier quarter-wave table with linear
interpolation (513 entries of 27 bits) reached 1.11 LSB. The effect of a
lookup on angles is judged against exact rounding, the best any table can
give at ``STEER_W`` bits.

You can repeat the figures with ``dv/accuracy/steer_budget.py``. The worst
error is taken over all 2^22 phases against double-precision sine and
cosine. For the angle figures the bit-true search runs on 1,500 single
sources (random directions on the upper hemisphere, 10 to 30 dB, seed name
``steer_budget``), once with each lookup and once with floating-point
steering vectors and costs. A source counts as moved when the first peak
differs from the floating-point one, in elevation or in azimuth along the
sphere.

.. list-table::
   :header-rows: 1

   * - Lookup
     - Table bits
     - Worst error (LSB)
     - Moved from floating point
     - Apart from exact rounding
   * - exact rounding
     - none
     - 0.50 (by its definition)
     - 82 (5.5%), worst 0.3 degree
     - none
   * - quarter wave, 513 entries, linear
     - 13,851
     - 1.11
     - 52 (3.5%), worst 0.2 degree
     - 107, worst 0.3 degree
   * - octant, 64 cells, second order (built)
     - 2,944
     - 0.73
     - 85 (5.7%), worst 0.2 degree
     - 46, worst 0.3 degree
   * - octant, 32 cells, second order
     - 1,856
     - 0.78
     - 79 (5.3%), worst 0.3 degree
     - 43, worst 0.3 degree

Every lookup moves a few percent of the sources by 0.1 to 0.3 degree, and
exact rounding moves them as often as the tables do. These moves come from
costs that tie within the rounding of the cost arithmetic, so they are not a
property of the table. The octant tables with the bend term stay closer to
exact rounding than the quarter-wave table does (46 and 43 sources apart
against 107).

The 64-cell table was chosen from the measured options without a synthesis
comparison. The 32-cell table has half the sine and cosine bits but needs a
10-bit bend and an 18-bit step, and 128 cells double the table for no gain
in error (0.74 LSB). First-order tables without the bend term were measured
on 400 sources only. They need 128 cells to meet the budget (0.94 LSB, with
the columns scaled by (1 + cos(h/2)) / 2), and 64 cells give 1.85 LSB.

Testing
-------

The steer testbench (``dv/unit/steer``) loads each job, sends its points with
random gaps and compares every vector with the bit-true model
(``steer.vector`` or ``steer.smooth_vector``) bit for bit. It also checks that
every vector arrives exactly ``STEER_LAT`` cycles after its request. The bound checker ``sdw_steer_chk`` asserts that a load never meets
a point in flight, that every value lies within one, and the fixed lanes of
smoothing mode. It runs in the steer and top-level testbenches.

.. list-table::
   :header-rows: 1

   * - Case
     - Content
   * - ``random_points``
     - random points, scales from 0 to 65535 and positions over the whole
       Q4.12 range, so the phases wrap
   * - ``octant_edges``
     - azimuths on multiples of 45 degrees and one step either side, at seven
       elevations from 0 to 90 degrees
   * - ``smooth_points``
     - smoothing set in both banks, one with random subarray positions
   * - ``smooth_bank_switch``
     - jobs alternating between a smoothing bank and a full-array bank
   * - ``clear_in_flight``
     - ``search_steer_clear`` at random times, with the dropped points sent
       again

The search cases (``dv/unit/search``) run steer inside the search
testbench in full-array mode.

Synthesis
---------

``make -C syn synth-block SDW_BLOCK=steer`` maps the unit with the flow's
area script. The timing is taken at the slow corner (WC) before placement,
with ideal clocks and the 500 ps input and output delays of the
constraints.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 190,505
   * - Area
     - 21,699 um^2
   * - Worst setup slack at 2,500 ps
     - 1,166 ps
   * - Worst path
     - ``gain_round_q[1]`` through the operand select and a shared
       multiplier to a product register of the job constants
   * - Memories
     - none over 4,096 bits (three tables of 1,216, 1,216 and 512 bits in
       each of the ten lookups, mapped to logic)

With two lanes the unit took 390,625 cells (44,235 um^2, 1,184 ps). The
figures of 513,363 cells and 56,697 um^2 given before came from an older
run and were out of date.
