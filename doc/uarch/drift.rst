sdw_drift
=========

Drift removes the carrier offset of a packet and applies the calibration of
each port. It stores the whole packet (8 reference samples and up to 64
switched samples), estimates the phase step per microsecond from the reference
samples, refines it from samples of a port at the same position of consecutive
sweeps, de-rotates every switched sample of the whole sweeps by its slot time,
multiplies it by the calibration coefficient of its port and channel, and
rounds it to 16-bit I and Q. A packet that is saturated, too weak, incoherent
or offset beyond the limit is reduced to its end-of-packet marker with the
error.

The job's mode comes from the DUAL bit of its bank. In a single bank a sweep
is the 16-beat snapshot of release 1.0, and a packet of two or more
snapshots is handled exactly as in release 1.0, so its samples and step are
unchanged bit for bit and only the band flag is new in its event. In a dual bank a sweep is 32 beats that reach every
port (element and polarization) once. A packet of exactly one whole sweep, in
either mode, also uses the trailing partial sweep that ingest forwards for
it.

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
   * - ``cfg_all_dual``
     - in
     - ``sdw_bank_dual_t [N_BANKS]``
     - Mode of each bank. Drift reads only ``dual`` of the job's bank, which cannot change while the job holds the bank.
   * - ``drift_cfg_cal_valid``, ``drift_cfg_cal_req``
     - out
     - ``sdw_cal_req_t``
     - Calibration read of entry ``1024 * pol + 16 * channel + elem`` in the job's bank.
   * - ``cfg_drift_cal_coef``
     - in
     - ``sdw_cal_coef_t``
     - Coefficient, valid ``CAL_RD_LAT`` cycles after the request.
   * - ``drift_sched_evt_valid``, ``drift_sched_evt``
     - out
     - ``sdw_drift_evt_t``
     - Offset step and reference flag of the job, once per job.
   * - ``drift_cov_valid``, ``cov_drift_ready``, ``drift_cov_smp``
     - out, in, out
     - ``sdw_cal_smp_t``
     - Calibrated samples and marker to cov.

Operation
---------

Drift handles one job at a time in three phases.

1. Receive. ``drift_ingest_ready`` is high. Reference sample ``k`` is stored as
   ``r(k)`` and switched sample ``n`` as ``x(n)`` with its port
   ``port(n) = (pol(n), e(n))``, in arrival order, while the sums below are
   accumulated. The phase ends when the marker is accepted.
2. Estimate. Ready is low. The status and the offset step are computed, and
   the drift event is posted.
3. Emit. If the status is ``ST_OK``, the ``16 * S`` samples of the whole
   sweeps leave in order ``n = 0, 1, ...``, followed by the marker. Otherwise
   only the marker leaves. Ready rises again once the marker has entered the
   de-rotation pipeline, because every read of the sample buffer is then
   done.

The symbols of a job are:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Meaning
   * - ``dual``
     - ``cfg_all_dual[bank].dual`` of the job's bank
   * - ``P``
     - sweep length, ``SWEEP_SINGLE`` (16) or ``SWEEP_DUAL`` (32)
   * - ``S``
     - ``n_snap`` of the incoming marker, 1 to 4
   * - ``W``
     - whole sweeps, ``S`` in a single bank and ``S / 2`` in a dual bank
   * - ``N_rx``
     - switched samples received, ``P * W`` when ``W >= 2`` and ``P`` to ``2P - 1`` when ``W = 1``
   * - ``E``
     - end of the paired samples, ``P * W`` when ``W >= 2`` and ``N_rx`` when ``W = 1``
   * - ``ref``
     - the reference port, ``(pol, elem)`` of the reference samples
   * - ``slot_us``
     - 2 when the job's ``hdr.slot_2us`` is set, otherwise 1
   * - ``λ``
     - ``4 + slot_us + dual``
   * - ``Ls``
     - ``2^λ = 2 * P * slot_us`` us, the time between two samples of one port

Ingest forwards the trailing beats only when ``W = 1``, so ``E = N_rx`` in
every packet that drift receives, and every sample from ``n = P`` on takes
part in the pair sum as it arrives. The four cases are:

.. list-table::
   :header-rows: 1

   * - Mode
     - Slots
     - ``P``
     - ``λ``
     - ``Ls``
     - ``W``
   * - single
     - 1 us
     - 16
     - 5
     - 32 us
     - 1 to 4
   * - single
     - 2 us
     - 16
     - 6
     - 64 us
     - 1 or 2
   * - dual
     - 1 us
     - 32
     - 6
     - 64 us
     - 1 or 2
   * - dual
     - 2 us
     - 32
     - 7
     - 128 us
     - 1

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
     - sum of ``I^2 + Q^2`` over the switched samples ``n = 0`` to ``16 * S - 1``
     - 38 bits unsigned
   * - ``z``
     - sum over ``k = 1..7`` of ``r(k) * conj(r(k-1))``
     - 36 bits signed each part
   * - ``w``
     - sum over ``n = P..E-1`` with ``port(n) = port(n-P)`` of ``x(n) * conj(x(n-P))``
     - 39 bits signed each part
   * - ``C_w``
     - number of terms in ``w``
     - 6 bits
   * - ``sat``
     - set if any I or Q of any received sample has ``abs(v) >= 32767``
     - bit

``P_sw`` covers the whole sweeps only, so a packet of one sweep is judged on
the same ``16 * S`` samples as in release 1.0 and its trailing samples cannot
lift it over the power limit. You can accumulate the first sweep and the
later samples apart and add the second sum only when ``W >= 2``. ``sat``
covers the trailing samples, which drift reads for the pairs and the bridge.

``C_w`` is at most 48 (single packets of four snapshots). A dual packet has at
most 32 terms, and a packet of one sweep at most ``P - 1``, so the widths of
release 1.0 hold. Because ``sat`` stops any packet with a sample of magnitude
32767, every term of ``w`` is below ``2^31`` in magnitude and ``abs(w) <
2^37``, within the range of the vectoring.

Status and step
---------------

The first row that applies sets the status. The estimate of the last three
rows is described in the next sections. ``PM``, ``OM`` and ``CM`` are the job's
``power_min``, ``offset_max`` and ``coherence_min``.

.. list-table::
   :header-rows: 1

   * - Condition
     - Status
     - ``step16``
     - ``ref_outside``
   * - marker error is not ``ST_OK``
     - marker error
     - 0
     - 0
   * - ``sat``
     - ``ST_ERR_SAT``
     - 0
     - 0
   * - ``P_ref < 8 * PM`` or ``P_sw < 16 * S * PM``
     - ``ST_ERR_POWER``
     - 0
     - 0
   * - ``((M_z * KINV) >> sh_z) < CM * P_ref``
     - ``ST_ERR_COHERE``
     - estimate
     - band flag
   * - ``abs(step16 - 16384) > OM``
     - ``ST_ERR_OFFSET``
     - estimate
     - band flag
   * - otherwise
     - ``ST_OK``
     - estimate
     - band flag

The power row catches an all-zero packet, so the vectoring below never sees a
zero vector from a packet that passes. ``M_z`` and ``sh_z`` come from the
vectoring of ``z``, so ``(M_z * KINV) >> sh_z`` is about ``2^16 * abs(z)``,
and ``CM`` is the coherence limit in units of 2^-16. The step is reported as

``step16 = clamp((d30 + 2^13) >>> 14, -32767, 32767)``

in units of 2^-16 turn per us, where ``d30`` is the final step in units of
2^-30 turn per us. The constant tone of a CTE lies 250 kHz above the carrier,
a step of 0.25 turn per us (16384), so ``OM`` limits the carrier offset as the
distance of ``step16`` from that value. The band flag is set when the
reference position ``p0`` lies outside the working band of the job's mode and
slot length (section Working bands). The event carries ``slot = tag.slot``,
``offset_step = step16`` and ``ref_outside``.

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
units of 2^-24 turn per us. If ``C_w = 0``, the final step is the reference
estimate, ``d30 = a_z * 2^6``. This is the case of a single packet of one
snapshot without trailing samples, and of a map whose order leaves no port at
the same place in two sweeps. Otherwise the step is refined:

1. ``a_w`` is the angle of ``V(w)``, the phase advance over ``Ls`` modulo one
   turn.
2. ``p0`` is the position ``n`` in 0 to ``P - 1`` with ``port(n) = ref``. The
   bridge set holds every ``s >= 0`` with ``P * s + p0 < E`` and ``port(P * s
   + p0) = ref``, and ``S'`` is its size. With ``W >= 2`` that is a choice
   among the whole sweeps ``s < W``. With ``W = 1`` the trailing sample ``P +
   p0`` joins as ``s = 1`` when it was received and belongs to the reference
   port. ``S'`` is 1 to 4 in single packets of two or more snapshots and 1 or
   2 in every other packet.
3. ``R`` is the sum over ``k = 0..7`` of ``ROT(r(k), ((2k - 7) * a_z *
   2^5) mod 2^30)``, and ``B`` is the sum over the bridge set of ``ROT(x(P *
   s + p0), (s * a_w * 2^6) mod 2^30)``. ``a_R`` and ``a_B`` are the angles of
   ``V(R)`` and ``V(B)``, and ``β = wrap_24(a_B - a_R)``.
4. ``D1 = a_z * 2^λ - a_w`` and ``m0 = (D1 + 2^23) >>> 24``.
5. ``N = 9 + (4 * p0 + 2) * slot_us`` and ``ν = λ + 1``, so ``N / 2^ν`` is
   ``Lb / Ls`` (table below). ``G`` is taken from the bridge weight tables.
6. For the candidates ``m = m0 + c`` in the order c = 0, -1, +1, -2, +2:
   ``e1 = D1 - m * 2^24``, ``pred = ((a_w + m * 2^24) * N) >>> ν``,
   ``e2 = wrap_24(β - pred)``, ``c1 = e1 >>> 12``, ``c2 = e2 >>> 9`` and
   ``cost = c1^2 + ((G * c2^2) >> 6)``. A candidate replaces the best so far
   only when its cost is strictly lower.
7. ``d30 = (a_w * 2^6 + m * 2^30) >>> λ`` for the chosen ``m``.

``Lb = 4.5 + (2 * p0 + 1) * slot_us`` us is the time from the centre of the
reference period to the reference port's sample in the first sweep.

.. list-table::
   :header-rows: 1

   * - Mode
     - Slots
     - ``N``
     - ``ν``
     - ``p0``
   * - single
     - 1 us
     - ``11 + 4 * p0``
     - 6
     - 0 to 15
   * - single
     - 2 us
     - ``13 + 8 * p0``
     - 7
     - 0 to 15
   * - dual
     - 1 us
     - ``11 + 4 * p0``
     - 7
     - 0 to 31
   * - dual
     - 2 us
     - ``13 + 8 * p0``
     - 8
     - 0 to 31

``N`` is at most 261 (9 bits). ``c1^2`` stays below 2^27 and ``G * c2^2``
below 2^38, so the cost fits in 33 bits unsigned.

Bridge weights
~~~~~~~~~~~~~~

A single packet of two or more snapshots takes ``G`` from the release 1.0
table, indexed by ``S'``:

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

Every other packet (a single packet of one snapshot, and every dual packet)
takes ``G`` from this table, indexed by mode, slot length and ``S'``:

.. list-table::
   :header-rows: 1

   * - Mode
     - Slots
     - ``G``, ``S' = 1``
     - ``G``, ``S' = 2``
   * - single
     - 1 us
     - 34
     - 56
   * - single
     - 2 us
     - 134
     - 223
   * - dual
     - 1 us
     - 141
     - 243
   * - dual
     - 2 us
     - 563
     - 973

``G`` is 10 bits unsigned. The derivation of both tables is given in section
Why the step is refined.

Working bands
~~~~~~~~~~~~~

How well the bridge picks the whole turn depends on where the reference port
is switched in the sweep. When ``Lb / Ls`` lies near a whole number or near
one half, neighbouring turns (or turns two apart) predict nearly the same
bridge phase and the choice rests on the coarse reference estimate. Each mode
and slot length therefore has a working band of ``p0``, given as a constant
mask whose bit ``p0`` is set inside the band. Drift sets ``ref_outside`` in
the event when bit ``p0`` of the mask of the job's mode and slot length is
clear, and the record carries it as REF_OUTSIDE.

.. list-table::
   :header-rows: 1

   * - Mode
     - Slots
     - Band of ``p0``
     - Mask
   * - single
     - 1 us
     - 0 to 11
     - ``16'h0FFF``
   * - single
     - 2 us
     - 1 to 5 and 8 to 11
     - ``16'h0F3E``
   * - dual
     - 1 us
     - 2 to 11 and 16 to 24
     - ``32'h01FF_0FFC``
   * - dual
     - 2 us
     - none
     - ``32'h0000_0000``

A band holds the positions whose wrong-turn rate at 10 dB is at most 1 % in
every packet length of two or more whole sweeps of its mode and slot length,
in the floating-point study described under Why the step is refined. Dual
packets with 2 us slots have only one whole sweep, and no position meets the
limit (the best positions still take a wrong turn in about 3 % of packets at
10 dB), so every such packet is flagged. Packets
of one sweep use the band of their mode and slot length, and the study's
table shows how they fare at its edges.

You should switch the reference port at a position inside the band of the
mode and slot length that your tags use. With 1 us slots in a dual bank, for
example, ``p0`` from 2 to 11 or 16 to 24 works, and the first and last
positions of the sweep do not. The reference samples see only the reference
port's feed, so you should also wire the reference index to the feed that
matches the tags' usual polarization.

De-rotation and calibration
---------------------------

Switched sample ``n`` was taken ``t(n) = 8 + (2n + 1) * slot_us`` us after the
first reference sample, so its phase is ``θ(n) = (d30 * t(n)) mod 2^30``. In
hardware ``θ(0) = d30 * (8 + slot_us)`` and each later phase adds
``2 * slot_us * d30``, both modulo 2^30, which gives the same values for any
offset however many turns it accumulates. Only the samples ``n = 0`` to ``16 *
S - 1`` are de-rotated. With ``(X, Y) = ROT(x(n), θ(n))`` and the coefficient
``(ci, cq)`` of entry ``1024 * pol(n) + 16 * channel + e(n)`` in the job's
bank (14 fraction bits):

* ``pr = X * ci - Y * cq`` and ``pj = X * cq + Y * ci``
* ``sr = pr >>> 8`` and ``sj = pj >>> 8``
* ``i = clamp((sr * KINV + 2^25) >>> 26, -32768, 32767)``, and ``q`` likewise from ``sj``

The address is ``CAL_ADDR_W`` (11) bits. In a single bank ``pol(n)`` is 0, so
the entries are those of release 1.0.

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
   * - ``pol``
     - ``pol(n)``
     - 0
   * - ``elem``
     - ``e(n)``
     - 0
   * - ``i``, ``q``
     - calibrated sample
     - 0, 0

The trailing samples of a packet of one sweep are never emitted. One
calibration request is made for each emitted sample, in sample order, and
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

The pairs one sweep apart measure the phase over ``Ls`` with ``C_w`` terms, an
error in the step of about ``σ * sqrt(2 / C_w) / Ls``, but only modulo one
turn over ``Ls``. The whole number of turns is chosen from the five
candidates nearest the reference estimate by a weighted cost of two misfits:
the reference estimate (term ``c1``) and the bridge (term ``c2``). The bridge
compares the reference port's own switched samples with the centre of the
reference period, ``Lb`` earlier. Each wrong turn adds ``1 / P`` turn from
one switched sample to the next, so a wrong choice ruins the packet.

Weights
~~~~~~~

``G`` is the ratio of the variances of the two misfits under the right turn.
In units of ``σ^2`` (turns), the reference misfit has the variance ``Ls^2 *
2/49 + 2/C_w`` and the bridge misfit ``1/S' + 1/8 + L^2 * 2/C_w``. The pair
terms carry the error of ``a_w``, which enters the bridge misfit with the
lever ``L = Lb/Ls + s̄``, where ``s̄`` is the mean of the bridge set, because
the bridge samples are de-rotated by ``s * a_w``. The release 1.0 table is
``Ls^2 * (2/49) / (1/S' + 1/8)``, without the pair terms. The new table takes
the pair terms at ``C_w = P`` and ``L = 1``:

``G = round((Ls^2 * 2/49 + 2/P) / (1/S' + 1/8 + 2/P))``

The pair terms change ``G`` with ``C_w`` and ``p0`` by up to a factor of two in
packets with few pairs, yet the choice hardly depends on ``G``, because most
wrong turns lie either far from the right one in both misfits or close to it
in both.
The table gives the wrong-turn rate at 10 dB, averaged over every ``p0``, with
the weights of the release 1.0 formula, the weights with the pair terms of
each packet, the table above, and half and twice the table. The first three
columns differ by at most 0.4 (at rates of 9 to 20 %) in no consistent order,
against a standard error of 0.1 to 0.2 for each figure, and half or twice the
table does worse in most rows. So the table is indexed by mode, slot length
and ``S'`` only, and single packets of two or more snapshots keep the release
1.0 table.

======  =====  ====  ===============  ==========  =====  =====  =====
Mode    Slots  N_sw  Release formula  Per packet  Table  Half   Twice
======  =====  ====  ===============  ==========  =====  =====  =====
single  1 us   74    0.82             0.92        0.83   0.88   0.93
single  1 us   50    0.86             0.91        0.91   1.11   0.99
single  1 us   34    1.15             1.16        1.13   1.26   1.33
single  2 us   37    5.52             5.49        5.43   6.10   6.25
single  1 us   18    1.66             1.78        1.68   1.76   2.25
single  1 us   26    1.33             1.33        1.25   1.55   1.38
single  2 us   17    9.17             8.75        8.86   8.82   10.56
single  2 us   21    6.68             6.86        6.68   7.68   7.06
single  2 us   25    6.22             6.36        6.43   7.12   6.59
single  2 us   31    5.67             5.66        5.74   6.34   5.81
dual    1 us   34    7.68             7.71        7.70   8.19   8.62
dual    1 us   42    6.44             6.47        6.48   7.45   6.80
dual    1 us   50    6.15             6.11        6.17   7.07   6.37
dual    1 us   62    5.34             5.48        5.33   6.25   5.59
dual    1 us   74    5.18             5.28        5.24   6.04   5.39
dual    2 us   33    19.93            19.63       19.86  20.06  20.87
dual    2 us   37    16.20            16.41       16.37  17.54  16.65
======  =====  ====  ===============  ==========  =====  =====  =====

Bridge and candidates
~~~~~~~~~~~~~~~~~~~~~

The trailing sample of the reference port, when a packet of one sweep has it,
joins the bridge. It lowers the mean wrong-turn rate at 10 dB in the longer
packets and leaves the shortest unchanged within the spread:

======  =====  ====  =======  =====
Mode    Slots  N_sw  Without  With
======  =====  ====  =======  =====
single  1 us   18    1.70     1.68
single  1 us   26    1.35     1.40
single  2 us   17    9.01     9.18
single  2 us   21    7.15     6.72
single  2 us   25    7.08     6.39
single  2 us   31    6.88     5.57
dual    1 us   34    7.89     7.58
dual    1 us   42    6.84     6.48
dual    1 us   50    6.94     6.18
dual    1 us   62    6.79     5.41
dual    2 us   33    19.97    19.67
dual    2 us   37    17.15    16.09
======  =====  ====  =======  =====

Seven or nine candidates instead of five change nothing beyond the spread,
even with the 128 us sweep of dual 2 us packets, so the candidate count and
the duration of the turn choice stay as in release 1.0 (mean wrong-turn rate
at 10 dB over every ``p0``):

======  =====  ====  =====  =====  =====
Mode    Slots  N_sw  5      7      9
======  =====  ====  =====  =====  =====
single  1 us   74    0.82   0.83   0.83
single  1 us   50    0.84   0.91   0.84
single  1 us   34    1.10   1.02   1.13
single  2 us   37    5.43   5.53   5.39
single  1 us   18    1.66   1.64   1.62
single  1 us   26    1.38   1.30   1.32
single  2 us   17    8.96   8.87   8.97
single  2 us   21    6.59   6.77   6.78
single  2 us   25    6.23   6.46   6.41
single  2 us   31    5.72   5.69   5.57
dual    1 us   34    7.77   7.67   7.68
dual    1 us   42    6.41   6.48   6.32
dual    1 us   50    6.13   6.22   6.13
dual    1 us   62    5.41   5.42   5.41
dual    1 us   74    5.30   5.29   5.35
dual    2 us   33    19.76  19.38  19.47
dual    2 us   37    16.19  15.65  15.68
======  =====  ====  =====  =====  =====

The study
~~~~~~~~~

The rule was checked with a floating-point Monte Carlo of the estimator
(``dv/unit/drift/offset_study.py``). Each packet has one source, the 0.25
turn/us tone plus a carrier offset uniform in plus or minus 0.15 turn/us, a
random phase at every port and the same SNR at every port, and the switching
order repeats in every sweep, the trailing partial sweep included. A wrong
turn is a refined step that is off by half a turn over ``Ls`` or more. The
figures below come from these commands (the seed is fixed in the script):

.. list-table::
   :header-rows: 1

   * - Command
     - Gives
   * - ``offset_study.py --part release --trials 10000``
     - single packets of two or more snapshots, share within 1 degree by ``p0``
   * - ``offset_study.py --part bands --trials 10000``
     - wrong-turn rates by ``p0`` at 10, 15, 20 and 30 dB, and the masks
   * - ``offset_study.py --part gains --trials 4000``
     - the weights table above
   * - ``offset_study.py --part trailing --trials 4000``
     - the bridge table above, and the packets of one sweep below
   * - ``offset_study.py --part candidates --trials 4000``
     - the candidates table above
   * - ``offset_study.py --part model --trials 10000``
     - the bit-true model against the floating-point rule
   * - ``offset_study.py --part population --trials 20000``
     - the dual use case population below

The bit-true model (``drift.process``) chooses the same turn as the
floating-point rule: on 1,000 packets a point at 10 dB, for three or five
values of ``p0`` in each of six packet shapes that cover every mode and slot
length, the two wrong-turn rates differ in one point only, by 0.1 (37.5
against 37.4 %).

The wrong-turn rates in percent at 10 dB, by ``p0``, of single packets
(columns give the slot length and ``N_sw``, and ``in`` marks the band):

====  =======  =======  =======  =======  =======  =======  =======  ======  ======
p0    1 us 34  1 us 74  1 us 18  1 us 26  2 us 37  2 us 17  2 us 31  1 us    2 us
====  =======  =======  =======  =======  =======  =======  =======  ======  ======
0     0.1      0.0      0.7      0.1      5.3      14.7     5.9      in
1     0.0      0.0      0.1      0.0      0.3      3.1      0.5      in      in
2     0.0      0.0      0.0      0.0      0.0      0.6      0.1      in      in
3     0.0      0.0      0.0      0.0      0.1      0.4      0.1      in      in
4     0.0      0.0      0.0      0.0      0.6      0.8      0.4      in      in
5     0.1      0.1      0.1      0.1      0.1      1.0      0.1      in      in
6     0.0      0.0      0.1      0.1      4.7      5.6      4.9      in
7     0.0      0.0      0.0      0.0      3.0      5.4      3.1      in
8     0.0      0.0      0.0      0.0      0.1      1.0      0.1      in      in
9     0.0      0.0      0.1      0.0      0.9      0.9      0.9      in      in
10    0.0      0.0      0.5      0.2      0.1      0.9      0.1      in      in
11    0.5      0.1      1.8      1.4      0.1      3.7      0.1      in      in
12    2.9      1.7      3.8      4.1      1.4      11.3     1.8
13    6.6      6.2      6.6      6.7      11.3     24.3     11.9
14    5.7      4.3      6.8      5.4      31.3     33.6     31.1
15    2.0      0.4      5.3      3.1      26.9     36.4     29.2
====  =======  =======  =======  =======  =======  =======  =======  ======  ======

At 15 dB no single packet with 1 us slots exceeds 0.1 %, and with 2 us slots
only ``p0`` from 13 to 15 exceed 1 % (up to 8.3 %). The figures of the 74-beat
column match the release 1.0 rule, whose study found the same weak positions.

The wrong-turn rates in percent of dual packets, at 10 dB unless stated:

====  =======  =======  =======  =======  =======  =======  =============  ======  ======
p0    1 us 74  1 us 34  1 us 50  1 us 62  2 us 33  2 us 37  2 us 37 15 dB  1 us    2 us
====  =======  =======  =======  =======  =======  =======  =============  ======  ======
0     8.7      14.0     8.8      8.8      44.1     35.8     8.8
1     2.9      7.4      3.1      3.1      26.8     19.3     1.1
2     0.8      4.1      0.8      0.8      14.9     8.0      0.1            in
3     0.2      1.6      0.2      0.2      8.4      4.8      0.0            in
4     0.0      0.7      0.0      0.1      5.1      3.1      0.0            in
5     0.1      0.3      0.1      0.2      3.5      3.3      0.0            in
6     0.0      0.2      0.1      0.1      5.8      6.0      0.0            in
7     0.3      0.7      0.3      0.4      5.4      5.0      0.0            in
8     1.0      0.7      0.9      0.8      7.3      7.0      0.0            in
9     0.4      0.4      0.2      0.2      16.0     16.2     0.7            in
10    0.0      0.3      0.1      0.0      9.4      8.0      0.1            in
11    0.3      1.5      0.4      0.4      4.4      3.6      0.0            in
12    2.5      3.9      2.6      2.4      7.0      6.0      0.0
13    6.8      6.1      6.9      6.3      18.7     16.3     0.8
14    5.0      6.3      5.2      4.6      33.3     31.7     5.7
15    1.4      3.0      1.3      1.2      31.2     29.7     4.4
16    0.1      1.0      0.1      0.1      17.9     13.0     0.4            in
17    0.1      0.4      0.1      0.0      7.8      5.0      0.0            in
18    0.7      0.7      0.6      0.6      6.8      4.2      0.0            in
19    0.8      0.9      0.7      0.8      12.2     11.3     0.2            in
20    0.1      0.5      0.3      0.1      16.3     15.2     0.6            in
21    0.1      0.6      0.3      0.1      9.0      6.6      0.0            in
22    0.1      1.2      0.5      0.1      8.2      5.8      0.0            in
23    0.2      2.6      1.2      0.1      8.8      5.4      0.0            in
24    0.6      5.1      2.6      0.8      10.0     4.5      0.0            in
25    2.4      9.8      5.9      2.2      14.2     6.7      0.1
26    6.2      17.0     12.2     6.0      22.4     11.5     0.4
27    14.8     23.7     19.9     14.8     32.9     21.6     1.8
28    25.8     31.6     28.1     25.9     45.3     33.3     7.8
29    33.4     34.2     34.8     33.7     57.6     49.5     20.3
30    30.9     34.2     32.2     31.5     63.6     62.0     33.8
31    20.8     31.2     25.3     24.8     64.2     60.5     31.8
====  =======  =======  =======  =======  =======  =======  =============  ======  ======

At 15 dB dual packets with 1 us slots stay within 1 % from ``p0 = 0`` to 26 in
every length. At 20 dB every position of every mode stays within 0.2 %,
except ``p0 = 0`` (1.1 %) and 28 to 31 (up to 11.2 %) of dual packets with
2 us slots. The weak positions are those where
``Lb / Ls`` is near 0 or 1 (``p0`` 0, 1 and 26 to 31 with 1 us slots) or near
one half (``p0`` 12 to 15).

Packets of one sweep
~~~~~~~~~~~~~~~~~~~~

Release 1.0 left a single packet of one snapshot with the reference estimate.
With the trailing pairs it is refined. The table gives the share of packets,
in percent and averaged over every ``p0``, whose residual tilt between rows
``8 * slot_us`` us apart, read near zenith, stays within 1 degree:

======  =====  ====  ==========  =============  ==========  =============
Mode    Slots  N_sw  10 dB ref.  10 dB refined  20 dB ref.  20 dB refined
======  =====  ====  ==========  =============  ==========  =============
single  1 us   18    10.6        65.5           36.4        99.8
single  1 us   26    10.5        95.4           36.6        100.0
single  2 us   17    5.4         47.2           18.7        97.1
single  2 us   21    5.4         81.3           18.5        100.0
single  2 us   25    5.4         89.7           18.6        100.0
single  2 us   31    5.3         93.5           18.8        100.0
dual    1 us   34    10.4        87.5           36.3        100.0
dual    1 us   42    10.6        93.5           36.5        100.0
dual    1 us   50    10.6        93.8           36.1        100.0
dual    1 us   62    10.7        94.6           36.4        100.0
dual    2 us   33    5.4         67.5           18.7        99.1
dual    2 us   37    5.4         83.5           18.7        99.5
======  =====  ====  ==========  =============  ==========  =============

The gain grows with the number of trailing pairs. The 18-beat single packet
(a CTE of 24 us with 1 us slots) has only 2 pairs, and the 17-beat one (2 us
slots) only 1, so at 10 dB their refined step is still coarse.

Single packets of two or more snapshots keep the release 1.0 rule. Their share
within 1 degree by the same measure, with row-major switching, is:

.. list-table::
   :header-rows: 1

   * - Slots
     - SNR
     - S = 2, p0 = 0
     - S = 2, worst p0
     - S = 4, p0 = 0
     - S = 4, worst p0
   * - 1 us
     - 10 dB
     - 99.2 %
     - 92.9 % (p0 = 13)
     - 100 %
     - 94.2 % (p0 = 13)
   * - 1 us
     - 20 dB
     - 100 %
     - 100 %
     - 100 %
     - 100 %
   * - 2 us
     - 10 dB
     - 94.2 %
     - 68.8 % (p0 = 14)
     - no such packet
     - no such packet
   * - 2 us
     - 15 dB
     - 100 %
     - 94.8 % (p0 = 14)
     - no such packet
     - no such packet
   * - 2 us
     - 20 dB
     - 100 %
     - 100 %
     - no such packet
     - no such packet

Dual use case
~~~~~~~~~~~~~

The dual accuracy target counts packets whose reference port receives at least
a quarter of the source power, with 1 us slots, 160 us CTEs (74 beats, two
sweeps), 10 to 30 dB and a polarization uniform on the Poincare sphere, so the
reference port's share of the power is uniform on 0 to 1. The study draws
20,000 such packets for every ``p0``, with the SNR applied to the whole
source power, so each port receives its polarization's share of it. A miss is
a coherence error (``CM`` of 0.5) or a wrong turn.

.. list-table::
   :header-rows: 1

   * - ``p0``
     - Share at least 1/4, miss
     - Share below 1/4, miss
   * - inside the band (19 positions)
     - 0.19 to 0.73 %, mean 0.40 %
     - 15.7 to 19.6 %
   * - outside the band (13 positions)
     - 0.74 to 10.4 %, mean 4.1 %
     - 20.0 to 38.5 %

Coherence errors stay at or below 0.14 % of the counted packets at every
``p0``. Inside the band, coherence errors and wrong turns together take at
most 0.73 % of the 2 % that the target allows, and the rest is left to the
residual error of the right turn, which is the larger limit. A port of a dual array receives only its polarization's
share of the power, so with the source split evenly between the feeds the
rms step error after the right turn is 2.0e-4 turn/us at 10 dB, against
1.4e-4 with the whole power at every port. With the tilt read near zenith,
2.0 to 2.9 % of the counted packets inside the band exceed 0.25 degree (wrong
turns included) when the rows of each polarization are switched 8 us apart,
and 11.9 to 13.3 % when they are 16 us apart (a map that alternates the two
feeds of each element). Release 1.0 single packets of four snapshots, with
the whole power at every element, give 0.37 % and 5.3 % on the same
measure. This measure reads the tilt near zenith and leaves out the factor
1 / cos(el) by which a tilt moves the elevation of a source near the horizon,
so it understates the loss. The accuracy run decides. With the elements of
each feed in raster order the residual step error is a linear phase across
the array and a direction error, and an order whose slot times have zero
first moment along both array axes cancels it to first order (interface
specification, section Dual-polarized banks).

Limits
~~~~~~

* Dual packets with 2 us slots have no working band. Their best positions
  take a wrong turn in 3 to 5 % of packets at 10 dB and stay within 1 % at
  15 dB.
* Packets of one sweep fare worse at the edges of the bands than the longer
  packets that define them, for example 4.1 % at ``p0 = 2`` in a 34-beat dual
  packet and 1.8 % at ``p0 = 11`` in an 18-beat single packet, at 10 dB.
* ``p0 = 8`` of dual 1 us packets sits on the 1 % limit (1.0 % at 74 beats),
  because turns three apart predict nearly the same bridge phase there.
* A packet with no pair (``C_w = 0``) keeps the reference estimate and misses
  the angle targets, as release 1.0 single packets of one snapshot did.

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

The switched samples are held in a 64-entry buffer, which replaces a FIFO in
front of the rotator, and the reference samples in an 8-entry buffer. The
64 entries hold every packet: single packets of four snapshots and dual
packets of two sweeps store 64 samples, a single packet of one sweep stores at
most 31 (16 and 15 trailing) and a dual packet of one sweep at most 63 (32 and
31 trailing). Emitted samples pass through a non-stalling pipeline (rotator,
calibration multiply, gain removal and rounding) into a 32-entry output
FIFO. A sample enters the pipeline only while the FIFO's free entries exceed
the samples in flight, so the FIFO never overflows and the calibration read,
which cannot be held, always has a place to land.

The estimate takes two vectorings in parallel, a pass of up to 12 samples
through the rotator, two more vectorings in parallel and the candidate
search. The pass carries the 8 reference samples and the ``S'`` bridge
samples, so its longest case (``S' = 4``) belongs to single packets of four
snapshots, which are unchanged, and every new case has at most 10 samples.
The candidate search keeps its five candidates. The drift event therefore
follows the input marker by at most 107 cycles, which ``tb_drift`` measures
over its cases of both modes. The samples then enter the pipeline at one a
cycle, so a four-snapshot or two-sweep job's marker leaves about 200 cycles
after the input marker when cov does not stall.

Drift holds ingest from the marker until its own marker has entered the
de-rotation pipeline. When cov does not stall, that is at most 172 cycles
after the input marker (107 to the event, then up to 64 samples and the
marker at one a cycle), which ``tb_drift`` also measures, so a packet that
follows another without a gap is refused for most of that time. A packet of
one sweep emits at most 32 samples, so its hold is shorter even though it
stores more. The interface specification states the rule this gives at the
IQ port (section Drift hold and latency), and :doc:`../known_issues` says
what it would take to remove the hold.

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
     - Input stream, one ``sdw_ing_smp_t`` a line. A packet of one whole
       sweep carries its trailing samples before the marker.
   * - ``desc.hex``
     - One ``sdw_job_desc_t`` per job of the input, in order. A job is the
       run of input lines up to and including a marker, or up to an abort.
   * - ``dual.hex``
     - One ``sdw_bank_dual_t`` per job, in the order of ``desc.hex``.
   * - ``cal.hex``
     - 4,096 ``sdw_cal_coef_t`` lines, entries 0 to 2,047 of bank 0 and
       then of bank 1 (entry ``1024 * pol + 16 * channel + elem``).
   * - ``abort.hex``
     - Input line numbers (0-based, hex, one a line, ascending) before which
       an abort is given. The file exists and may be empty. A listed line
       starts a job, and the line before it is a sample, not a marker. A
       line number with bit 30 set asks for a reset of drift alone in the
       cycle after the handshake of the line before it, without waiting for
       the earlier outputs.
   * - ``out_smp.hex``
     - Expected ``sdw_cal_smp_t`` beats.
   * - ``out_evt.hex``
     - Expected ``sdw_drift_evt_t`` events, one per job that reaches its
       marker.
   * - ``out_cal.hex``
     - Expected ``sdw_cal_req_t`` calibration requests, in order.

Every expected value comes from the bit-true model (``drift.process`` with
the DUAL bit of the job's bank). The testbench writes ``sched_all_desc[slot]``
with the job's line of ``desc.hex`` and ``cfg_all_dual[bank]`` with its line
of ``dual.hex`` when it offers the job's first input line, where ``slot`` is
the tag slot of that line and ``bank`` the job's bank. It answers every
calibration request ``CAL_RD_LAT`` cycles later from ``cal.hex``. Before an
abort without bit 30 it stops the input, waits until every expected beat and
event of the completed jobs has been seen and then waits a random number of
cycles (0 to 40). At every other such line, chosen by the seed, it cuts the
job by a reset of drift alone (1 to 3 cycles) instead of the pulse and offers
the next line while the reset is still low. The cut job has no expected
output.

The cases should reach, beside the release 1.0 cases, a dual packet of two
sweeps and of one sweep with each slot length, a single packet of one sweep
with trailing pairs, ``p0`` at both edges of every band, a map whose order
changes between sweeps, a saturated trailing sample, and a calibration table
whose polarization 1 entries differ from those of polarization 0.
