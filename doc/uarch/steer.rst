Steering vectors (sdw_steer)
============================

Steer turns a direction (elevation from zenith, azimuth) into the real
steering vector ``[cos psi(0..7), sin psi(0..7)]`` of the unitary-transformed
array, without the factor sqrt 2, which scales every cost equally. It serves
search on two lanes. Each lane takes one point a cycle and returns its vector
a fixed number of cycles later, so on the coarse grid two azimuth pairs are
handled a cycle. All phases are in turns and wrap.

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
     - ``pos_x``, ``pos_y`` of elements 0 to 7, signed Q4.12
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
     - one point a lane; el 0 to 900, az 0 to 3599, in 0.1 degree
   * - ``steer_search_valid``, ``steer_search_vec``
     - out
     - ``[STEER_LANES]`` bits, ``sdw_steer_vec_t [STEER_LANES]``
     - the vector, with the request echoed in ``point``

The link has no ready. A point requested in cycle t has its vector valid in
cycle t + ``STEER_LAT``, with ``STEER_LAT`` = 13, on the same lane. Points may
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

Sine lookup
-----------

``SIN(phi)`` takes a 22-bit phase phi (unsigned, a full turn is 2^22) and
returns a signed value with 17 fraction bits (``STEER_W`` = 19 bits, -131072 to
131072).

1. ``q = phi >> 20`` (quadrant) and ``r = phi mod 2^20``.
2. ``r2 = 2^20 - r`` when q is 1 or 3, and ``r2 = r`` otherwise (21 bits, 0
   to 2^20).
3. ``i = r2 >> 11`` (0 to 512) and ``f = r2 mod 2^11``.
4. ``m = TAB[i] + ((DEL[i] * f + 2^10) >> 11)``.
5. ``SIN(phi) = -m`` when q is 2 or 3, and m otherwise.

``TAB[i] = round(2^17 * sin(pi * i / 1024))`` for i = 0 to 512 (halves away
from zero), ``DEL[i] = TAB[i+1] - TAB[i]`` for i < 512 and ``DEL[512] = 0``.
TAB is 18 bits unsigned and DEL at most 403. ``COS(phi) = SIN((phi + 2^20)
mod 2^22)``. The table is the generated module ``sdw_sine_rom``, written by
``scripts/gen_sine_rom.py``.

Direction to phase
------------------

An angle a in 0.1 degree (0 to 3599 for azimuth, 0 to 900 for elevation)
becomes the phase ``P(a) = ((a * 4772186 + 2^11) >> 12) mod 2^22``, where
4772186 = round(2^34 / 3600).

1. ``se = SIN(P(el))``, ``ca = COS(P(az))``, ``sa = SIN(P(az))``.
2. ``u = (se * ca + 2^15) >>> 16`` and ``v = (se * sa + 2^15) >>> 16``, signed
   with 18 fraction bits (20 bits).
3. ``phi(k) = ((GX(k) * u + GY(k) * v + 2^13) >>> 14) mod 2^22``, the phase
   ``psi(k) / 2 pi`` in turns.
4. ``cos_psi[k] = COS(phi(k))`` and ``sin_psi[k] = SIN(phi(k))``.

Pipeline
--------

Each lane is a 13-stage pipeline with no stall: request register, angle
multiply, phase rounding, three sine stages (table, interpolation multiply,
sum and sign), the u and v products, their rounding, the 16 position
products, the phase sums, and three sine stages again. No stage chains a
multiply with an add. The job constants take three cycles after the load
(bank registers, products, rounding) and are first used nine cycles after a
point is requested.
