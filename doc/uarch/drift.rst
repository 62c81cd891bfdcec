sdw_drift
=========

Drift removes the carrier offset of a packet and applies the element
calibration. It stores the whole packet (8 reference samples and up to 64
switched samples), estimates the phase step per microsecond, refines it from
same-element phases one snapshot apart, de-rotates every switched sample by
its slot time, multiplies it by the calibration coefficient of its channel and
element, and rounds it to 16-bit I and Q. A packet that is saturated, too weak,
incoherent or offset beyond the limit is reduced to its end-of-packet marker
with the error.

All arithmetic below is on integers. ``>>>`` is an arithmetic shift right
(floor), ``>>`` a logical shift right of a non-negative value, and ``wrap_n(v)``
is ``v`` reduced to an n-bit two's-complement value. Phases are in turns: a
24-bit phase has 2^24 units per turn, and a 30-bit phase has 2^30.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``, ``sched_all_abort``
     - in
     - bit
     - Clock, reset and abort pulse.
   * - ``ingest_drift_valid``, ``drift_ingest_ready``, ``ingest_drift_smp``
     - in, out, in
     - ``sdw_ing_smp_t``
     - Samples and marker from ingest.
   * - ``sched_all_desc``
     - in
     - ``sdw_job_desc_t [N_JOBS]``
     - Channel, slot flag, bank, ``power_min``, ``offset_max`` and ``coherence_min`` of the job in ``tag.slot``.
   * - ``drift_cfg_cal_valid``, ``drift_cfg_cal_req``
     - out
     - ``sdw_cal_req_t``
     - Calibration read of entry ``channel * 16 + elem`` in the job's bank.
   * - ``cfg_drift_cal_coef``
     - in
     - ``sdw_cal_coef_t``
     - Coefficient, valid ``CAL_RD_LAT`` cycles after the request.
   * - ``drift_sched_evt_valid``, ``drift_sched_evt``
     - out
     - ``sdw_drift_evt_t``
     - Offset step of the job, once per job.
   * - ``drift_cov_valid``, ``cov_drift_ready``, ``drift_cov_smp``
     - out, in, out
     - ``sdw_cal_smp_t``
     - Calibrated samples and marker to cov.

Operation
---------

Drift handles one job at a time in three phases.

1. Receive. ``drift_ingest_ready`` is high. Reference sample ``k`` is stored as
   ``r(k)`` and switched sample ``n`` as ``x(n)`` with element ``e(n)``, in
   arrival order, while the sums below are accumulated. The phase ends when
   the marker is accepted.
2. Estimate. Ready is low. The status and the offset step are computed, and
   the drift event is posted.
3. Emit. If the status is ``ST_OK``, the ``16 * S`` switched samples leave in
   order ``n = 0, 1, ...``, followed by the marker. Otherwise only the marker
   leaves. Ready rises again once the marker has entered the de-rotation
   pipeline, because every read of the sample buffer is then done.

``S`` is the ``n_snap`` of the incoming marker, and ``e_ref`` is the ``elem``
field of the reference samples. ``slot_us`` is 2 when the job's
``hdr.slot_2us`` is set and 1 otherwise, ``λ = 4 + slot_us`` and
``Ls = 2^λ = 32 * slot_us`` us, the time between two samples of one element.

Receive sums
------------

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
     - Width
   * - ``P_ref``
     - sum of ``I^2 + Q^2`` over the 8 reference samples
     - 35 bits unsigned
   * - ``P_sw``
     - sum of ``I^2 + Q^2`` over the switched samples
     - 38 bits unsigned
   * - ``z``
     - sum over ``k = 1..7`` of ``r(k) * conj(r(k-1))``
     - 36 bits signed each part
   * - ``w``
     - sum over ``n = 16..16S-1`` with ``e(n) = e(n-16)`` of ``x(n) * conj(x(n-16))``
     - 39 bits signed each part
   * - ``C_w``
     - number of terms in ``w``
     - 6 bits
   * - ``sat``
     - set if any I or Q of any received sample has ``abs(v) >= 32767``
     - bit

Status and step
---------------

The first row that applies sets the status. The estimate of the last two rows
is described in the next sections. ``PM``, ``OM`` and ``CM`` are the job's
``power_min``, ``offset_max`` and ``coherence_min``.

.. list-table::
   :header-rows: 1

   * - Condition
     - Status
     - ``step16``
   * - marker error is not ``ST_OK``
     - marker error
     - 0
   * - ``sat``
     - ``ST_ERR_SAT``
     - 0
   * - ``P_ref < 8 * PM`` or ``P_sw < 16 * S * PM``
     - ``ST_ERR_POWER``
     - 0
   * - ``((M_z * KINV) >> sh_z) < CM * P_ref``
     - ``ST_ERR_COHERE``
     - estimate
   * - ``abs(step16 - 16384) > OM``
     - ``ST_ERR_OFFSET``
     - estimate
   * - otherwise
     - ``ST_OK``
     - estimate

The power row catches an all-zero packet, so the vectoring below never sees a
zero vector from a packet that passes. ``M_z`` and ``sh_z`` come from the
vectoring of ``z``, so ``(M_z * KINV) >> sh_z`` is about ``2^16 * abs(z)``,
and ``CM`` is the coherence limit in units of 2^-16. The step is reported as

``step16 = clamp((d30 + 2^13) >>> 14, -32767, 32767)``

in units of 2^-16 turn per us, where ``d30`` is the final step in units of
2^-30 turn per us. The constant tone of a CTE lies 250 kHz above the carrier,
a step of 0.25 turn per us (16384), so ``OM`` limits the carrier offset as the
distance of ``step16`` from that value. The event carries ``slot = tag.slot`` and
``offset_step = step16``.

CORDIC
------

Both CORDIC functions use the angle table ``T(i) = round(atan(2^-i) / (2 pi) *
2^24)`` for i = 0 to 19:

.. list-table::
   :header-rows: 1

   * - i
     - T(i)
     - i
     - T(i)
     - i
     - T(i)
     - i
     - T(i)
   * - 0
     - 2097152
     - 5
     - 83416
     - 10
     - 2608
     - 15
     - 81
   * - 1
     - 1238021
     - 6
     - 41718
     - 11
     - 1304
     - 16
     - 41
   * - 2
     - 654136
     - 7
     - 20860
     - 12
     - 652
     - 17
     - 20
   * - 3
     - 332050
     - 8
     - 10430
     - 13
     - 326
     - 18
     - 10
   * - 4
     - 166669
     - 9
     - 5215
     - 14
     - 163
     - 19
     - 5

Vectoring ``V(x, y)`` takes signed integers with ``abs(x), abs(y) < 2^37`` and
returns an angle ``a`` (24-bit signed), a magnitude ``M`` and a shift ``sh``.
The registers ``X``, ``Y`` are 40 bits signed and ``A`` is 24 bits.

1. Let ``u`` be the bitwise OR of ``abs(x)`` and ``abs(y)``. ``sh = 36 - msb(u)``,
   or 0 if ``u = 0``. ``X = x * 2^sh``, ``Y = y * 2^sh``.
2. If ``X < 0``, negate ``X`` and ``Y`` and set ``A = 2^23``, else ``A = 0``.
3. For i = 0 to 19, if ``Y >= 0``: ``X, Y, A = X + (Y >>> i), Y - (X >>> i),
   A + T(i)``, else ``X, Y, A = X - (Y >>> i), Y + (X >>> i), A - T(i)``, all
   from the values before the step, with ``A`` wrapping modulo 2^24.
4. ``a = wrap_24(A)``, ``M = X``.

Rotation ``ROT(I, Q, θ)`` de-rotates a 16-bit sample by a 30-bit phase ``θ``
(``0 <= θ < 2^30``) and returns ``X``, ``Y`` of 22 bits signed, with 4
fraction bits and the CORDIC gain ``K = 1.6467602578...`` (the product of
``sqrt(1 + 2^-2i)`` for i = 0 to 15).

1. ``φ = (-((θ + 2^5) >> 6)) mod 2^24``, the rotation angle.
2. ``q = ((φ + 2^21) >> 22) mod 4`` and ``Z = ((φ + 2^21) mod 2^22) - 2^21``.
3. With ``X0 = I * 16`` and ``Y0 = Q * 16``, ``(X, Y)`` is ``(X0, Y0)``,
   ``(-Y0, X0)``, ``(-X0, -Y0)`` or ``(Y0, -X0)`` for ``q`` = 0, 1, 2 or 3.
4. For i = 0 to 15, if ``Z >= 0``: ``X, Y, Z = X - (Y >>> i), Y + (X >>> i),
   Z - T(i)``, else ``X, Y, Z = X + (Y >>> i), Y - (X >>> i), Z + T(i)``.

``KINV = 39797``, which is ``round(2^16 / K)``. The same constant serves the
vectoring magnitude, whose gain (20 iterations) equals ``K`` to ten digits.

Offset estimate
---------------

``(a_z, M_z, sh_z) = V(z)``. ``a_z`` is the reference estimate of the step in
units of 2^-24 turn per us. If ``S < 2`` or ``C_w = 0``, the final step is the
reference estimate, ``d30 = a_z * 2^6``. Otherwise it is refined:

1. ``a_w`` is the angle of ``V(w)``, the phase advance over ``Ls`` modulo one
   turn.
2. ``p0`` is the position ``n`` in 0 to 15 with ``e(n) = e_ref``. The bridge
   set holds every ``s`` in 0 to ``S - 1`` with ``e(16 s + p0) = e_ref``, and
   ``S'`` is its size (at least 1).
3. ``R`` is the sum over ``k = 0..7`` of ``ROT(r(k), ((2k - 7) * a_z *
   2^5) mod 2^30)``, and ``B`` is the sum over the bridge set of ``ROT(x(16 s
   + p0), (s * a_w * 2^6) mod 2^30)``. ``a_R`` and ``a_B`` are the angles of
   ``V(R)`` and ``V(B)``, and ``β = wrap_24(a_B - a_R)``.
4. ``D1 = a_z * 2^λ - a_w`` and ``m0 = (D1 + 2^23) >>> 24``.
5. ``N = 11 + 4 * p0`` and ``ν = 6`` for 1 us slots, ``N = 13 + 8 * p0`` and
   ``ν = 7`` for 2 us slots. ``G`` is taken from the table below.
6. For the candidates ``m = m0 + c`` in the order c = 0, -1, +1, -2, +2:
   ``e1 = D1 - m * 2^24``, ``pred = ((a_w + m * 2^24) * N) >>> ν``,
   ``e2 = wrap_24(β - pred)``, ``c1 = e1 >>> 12``, ``c2 = e2 >>> 9`` and
   ``cost = c1^2 + ((G * c2^2) >> 6)``. A candidate replaces the best so far
   only when its cost is strictly lower.
7. ``d30 = (a_w * 2^6 + m * 2^30) >>> λ`` for the chosen ``m``.

.. list-table::
   :header-rows: 1

   * - ``S'``
     - ``G``, 1 us slots
     - ``G``, 2 us slots
   * - 1
     - 37
     - 149
   * - 2
     - 67
     - 267
   * - 3
     - 91
     - 365
   * - 4
     - 111
     - 446

De-rotation and calibration
---------------------------

Switched sample ``n`` was taken ``t(n) = 8 + (2n + 1) * slot_us`` us after the
first reference sample, so its phase is ``θ(n) = (d30 * t(n)) mod 2^30``. In
hardware ``θ(0) = d30 * (8 + slot_us)`` and each later phase adds
``2 * slot_us * d30``, both modulo 2^30, which gives the same values for any
offset however many turns it accumulates. With ``(X, Y) = ROT(x(n), θ(n))``
and the coefficient ``(ci, cq)`` of entry ``channel * 16 + e(n)`` in the job's
bank (14 fraction bits):

* ``pr = X * ci - Y * cq`` and ``pj = X * cq + Y * ci``
* ``sr = pr >>> 8`` and ``sj = pj >>> 8``
* ``i = clamp((sr * KINV + 2^25) >>> 26, -32768, 32767)``, and ``q`` likewise from ``sj``

Output beats
------------

.. list-table::
   :header-rows: 1

   * - Field
     - Sample ``n``
     - Marker
   * - ``tag``
     - job tag
     - job tag
   * - ``eop``
     - 0
     - 1
   * - ``err``
     - ``ST_OK``
     - status
   * - ``n_snap``
     - ``S``
     - ``S`` if the status is ``ST_OK``, else 0
   * - ``elem``
     - ``e(n)``
     - 0
   * - ``i``, ``q``
     - calibrated sample
     - 0, 0

One calibration request is made for each emitted sample, in sample order, and
none for a marker. The drift event is posted once per job, before the job's
first output beat reaches the FIFO.

Why the step is refined
-----------------------

With a phase noise of σ rad per sample, the step from the eight reference
samples has an rms error of about ``σ * sqrt(2) / 7`` rad/us (0.0143 rad/us at
20 dB, 0.045 rad/us at 10 dB). With row-major switching, rows of the array are
sampled ``8 * slot_us`` us apart, so this error appears as a phase tilt of
0.11 rad (1 us slots, 20 dB) to 0.72 rad (2 us slots, 10 dB) between rows,
which a half-wavelength array reads as a direction-cosine shift of up to 0.23.
A MUSIC reference that uses the same estimate hides this, so accuracy must be
judged against the true angle.

The pairs one snapshot apart measure the phase over ``Ls`` with ``16 * (S -
1)`` terms, an error in the step of about ``σ * sqrt(2) / (Ls * 4 *
sqrt(S - 1))``, but only modulo one turn over ``Ls``. The whole number of turns
is chosen from the five candidates nearest the reference estimate by a
weighted cost of two misfits: the reference estimate (term ``c1``) and the
bridge (term ``c2``). The bridge compares the reference antenna's own switched
samples with the centre of the reference period, which is ``Lb = 4.5 + (2 p0 +
1) * slot_us`` us earlier, so ``Lb / Ls = N / 2^ν``. ``G`` is the ratio of the
two misfits' variances, ``Ls^2 * (2 / 49) / (1 / S' + 1 / 8)``. Each wrong
turn tilts the array by a sixteenth of a turn per element, so a wrong choice
ruins the packet.

The rule was checked with a floating-point Monte Carlo of the estimator
(``dv/unit/drift/offset_study.py``, 10,000 packets a point, the 0.25 turn/us
tone plus a carrier offset uniform in plus or minus 0.15 turn/us, row-major
switching). The table gives the share of packets whose residual tilt between
rows, read near zenith, stays within 1 degree. It measures the step estimate
alone, not the angle, which also carries the noise of the covariance.

.. list-table::
   :header-rows: 1

   * - Slots
     - SNR
     - S = 1 (reference only)
     - S = 2, p0 = 0
     - S = 4, p0 = 0
     - S = 4, p0 = 5
     - S = 4, worst p0
   * - 1 us
     - 10 dB
     - 11 %
     - 99.2 %
     - 100 %
     - 99.9 %
     - 93.3 % (p0 = 13)
   * - 1 us
     - 20 dB
     - 37 %
     - 100 %
     - 100 %
     - 100 %
     - 100 %
   * - 2 us
     - 10 dB
     - 5 %
     - 94.2 %
     - 98.1 %
     - 100 %
     - 70.2 % (p0 = 14)
   * - 2 us
     - 20 dB
     - 19 %
     - 100 %
     - 100 %
     - 100 %
     - 100 %

With the reference term alone (``G = 0``), two-snapshot packets at 10 dB stay
within 1 degree in 93 % of cases with 1 us slots and 65 % with 2 us slots,
because the wrong turn is chosen so often. Two limits remain. A packet with
one snapshot has no pairs and keeps the reference estimate, so it misses the
angle targets (at 20 dB only 37 % with 1 us slots and 19 % with 2 us slots stay
within 1 degree). When ``Lb`` lies close to a whole
multiple of ``Ls``, the bridge cannot tell neighbouring turns apart and the
choice rests on the reference term. This happens when the reference antenna
is switched late in the snapshot (``p0`` from 12 to 14 with 1 us slots, 13 to
15 with 2 us slots). Such maps keep at least 93 % (1 us) and 70 % (2 us) of
packets within 1 degree at 10 dB, and at least 95.8 % at 15 dB and above. You
should place the reference antenna early in the switching order.

Coherence errors of coherent paths
----------------------------------

Two coherent paths of equal power can cancel at the reference antenna. The
reference samples then fail the coherence check while the pairs one snapshot
apart stay strong, and the packet leaves drift as a marker with
``ST_ERR_COHERE``. The refinement is not used to solve such a packet, because
it cannot choose the whole turn without a sound reference. Every measurement
of the whole turn comes from the reference antenna, through the reference
estimate (term ``c1``) and through the bridge, which uses that antenna's own
switched samples (term ``c2``). The cancellation weakens both, and the other
elements give the step only modulo one turn over ``Ls``.

This was measured with ``dv/unit/drift/coherence_study.py`` on the 500
use case 4 packets (two equal coherent paths 25 degrees apart at 20 dB, four
snapshots of 1 us slots, smoothing bank). 17 of them fail the check, with a
coherence of 0.20 to 0.48 against the limit of 0.5. Each of the 17 was solved
by the bit-true model with the step of each turn choice below, with the check
disabled, and judged against MUSIC as in the use case 4 acceptance.

.. list-table::
   :header-rows: 1

   * - Choice of the whole turn
     - Right turn
     - Both paths within 1 degree
   * - Step 6 as specified
     - 4 of 17
     - 4 of 17
   * - Cost of step 6 over every turn within ``OFFSET_MAX``
     - 4 of 17
     - 4 of 17
   * - Bridge term alone over every turn within ``OFFSET_MAX``
     - 2 of 17
     - 0 of 17
   * - True turn
     - 17 of 17
     - 4 of 17

The reference estimate of these packets is off by a median of 2.3 turns over
``Ls`` and by up to 19.5, so the true turn is among the five candidates in
only 9 of the 17. The 13 wrong turns of step 6 give 6 offset errors and 7
solved records with wrong angles. The ratio of the second-lowest to the
lowest cost does not tell the two groups apart (1.2 to 42 for the right
turns, 1.2 to 224 for the wrong ones), so a quality flag could not mark the
solves to trust. Solving these packets would turn 7 error records into wrong
fixes to gain 4 fixes. Even the true turn brings only 4 of the 17 within
1 degree, because the later stages miss the others (7 of the 13 report three
sources), so no turn choice can lift use case 4 above 438 of 500 packets.

The wider choices would not help the packets that pass the check either. On
the 483 use case 4 packets and on the 309 refined packets among 400 of use
case 1 (200 of 20 x 8 us and 200 of mixed shapes), the cost of step 6 over
every turn within ``OFFSET_MAX`` picks the same turn as step 6 in every
packet. The bridge term alone changes the choice in 23 and 25 packets, to a
wrong turn in all but one. Noise-only packets are not the obstacle. The pair coherence (the
magnitude of ``w`` against the switched power) of 100 such packets stays at
or below 0.27, against 0.988 or more for the 17.

Buffers and cycle behaviour
---------------------------

The switched samples are held in a 64-entry buffer (the specification's limit
of 4 snapshots), which replaces a FIFO in front of the rotator, and the
reference samples in an 8-entry buffer. Emitted samples pass through a
non-stalling pipeline (rotator, calibration multiply, gain removal and
rounding) into a 32-entry output FIFO. A sample enters the pipeline only while
the FIFO's free entries exceed the samples in flight, so the FIFO never
overflows and the calibration read, which cannot be held, always has a place
to land.

The estimate takes two vectorings in parallel, a pass of up to 12 samples
through the rotator, two more vectorings in parallel and the candidate
search. The drift event follows the input marker by at most 107 cycles
(measured in ``tb_drift``), and the samples then enter the pipeline at one a
cycle, so a four-snapshot job's marker leaves about 200 cycles after the input
marker when cov does not stall. Drift holds ingest from the marker until its
own marker has entered the de-rotation pipeline, at most 172 cycles after the
input marker (107 to the event, then up to 64 samples and the marker at one a
cycle), so a packet that follows another without a gap is refused for most of
that time. The interface specification states the rule this gives at the IQ
port (section Drift hold and latency), and :doc:`../known_issues` says what it
would take to remove the hold.

Abort and reset
---------------

The abort pulse empties the buffers, the sums, the pipeline and the output
FIFO and returns drift to the receive phase. A job whose event has not been
posted gets none. A reset of drift alone has the same effect on the data, and
``drift_ingest_ready`` stays low while ``rst_n`` is low and in the first cycle
after it rises.

Unit test vectors
-----------------

The testbench ``tb_drift`` reads these files from ``+vec_dir``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``in_smp.hex``
     - Input stream, one ``sdw_ing_smp_t`` a line.
   * - ``desc.hex``
     - One ``sdw_job_desc_t`` per job of the input, in order. A job is the
       run of input lines up to and including a marker, or up to an abort.
   * - ``cal.hex``
     - 2,048 ``sdw_cal_coef_t`` lines, entries 0 to 1,023 of bank 0 and
       then of bank 1.
   * - ``abort.hex``
     - Input line numbers (0-based, hex, one a line, ascending) before which
       an abort pulse is given. The file exists and may be empty. A listed
       line starts a job, and the line before it is a sample, not a marker.
   * - ``out_smp.hex``
     - Expected ``sdw_cal_smp_t`` beats.
   * - ``out_evt.hex``
     - Expected ``sdw_drift_evt_t`` events, one per job that reaches its
       marker.
   * - ``out_cal.hex``
     - Expected ``sdw_cal_req_t`` calibration requests, in order.

The testbench writes ``sched_all_desc[slot]`` with the job's line when it
offers the job's first input line, where ``slot`` is the tag slot of that
line. It answers every calibration request ``CAL_RD_LAT`` cycles later from
``cal.hex``. Before an abort it stops the input, waits until every expected
beat and event of the completed jobs has been seen and then waits a random
number of cycles (0 to 40). At every other listed line, chosen by the seed,
it cuts the job by a reset of drift alone (1 to 3 cycles) instead of the
pulse and offers the next line while the reset is still low. The cut job has
no expected output.
