sdw_track
=========

The track unit sits between search and wr and keeps one angle track per
context slot. Every solve job's result passes it in packet order. A result
with at least one peak, of a job whose captured ``TRACK_CTRL.ENABLE`` is set,
updates the track of the job's context slot and leaves with the track fields
of record beat 7. Every other result passes unchanged within four cycles with
the fields zero, and the store is untouched. Error, accumulate-only and
aborted records never reach the unit, and wr writes their beat 7 as zero.

A track holds a direction estimate x = (u, v, w), a rate x' per microsecond,
the device address and epoch of its owner, the timestamp of its last record,
an update count and a count of consecutive misses. The filter works on unit
direction vectors, so the azimuth wrap and the zenith need no special case.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``sched_all_abort``
     - in
     - logic
     - abort pulse of the job table
   * - ``search_track_valid``, ``track_search_ready``
     - in, out
     - logic
     - result handshake from search
   * - ``search_track_result``
     - in
     - ``sdw_result_t``
     - result of a solve job
   * - ``sched_all_desc``
     - in
     - ``sdw_job_desc_t [N_JOBS]``
     - job table, read at ``result.tag.slot``: device address, timestamp and
       epoch
   * - ``sched_track_job``
     - in
     - ``sdw_track_job_t [N_JOBS]``
     - tracking parameters captured at the grant and the context slot of the
       job's lookup
   * - ``sched_track_clear``
     - in
     - ``sdw_track_clear_t``
     - valid bits to clear, in the cycle after ``sched_all_abort``
   * - ``cfg_track_epoch_wrap``
     - in
     - logic
     - one-cycle pulse when the epoch counter wraps to 0
   * - ``track_wr_valid``, ``wr_track_ready``
     - out, in
     - logic
     - handshake to wr
   * - ``track_wr_result``
     - out
     - ``sdw_track_result_t``
     - the result unchanged, with the track fields

The module parameters ``TICK_CYCLES`` (default 400) and ``SWEEP_LOG2``
(default 30) set the idle sweep, as in the context store.

Flow
----

The unit takes a result when its one-entry input buffer is free, so search
can hand over a result while the previous one is in work. Results leave in
the order they came. A result on the update path leaves at most 400 cycles
after it enters work, and any other result at most 4 cycles after it is
taken, when wr is ready. Records reach the unit at most once per Jacobi solve
(2,917 cycles or more at 16 elements and 8 sweeps), so one iterative CORDIC
serves every rotation and vectoring of a record and one multiplier every
product of the filter.

The store is one ``fakeram7_256x256`` macro behind ``sdw_ram_sp``, word
address equal to the context slot, holding ``sdw_track_word_t``. A record's
write is made before the next record's read, so no forwarding is needed.
The valid, used and zero-epoch bits of the 256 tracks are flops that reset
clears.

Numbers
-------

Directions have 16 fraction bits in 18-bit signed components
(``TRACK_VEC_W``, ``TRACK_VEC_FRAC``). Rates have 18-bit signed components in
units of 2^-32 per microsecond (``TRACK_RATE_W``, ``TRACK_RATE_FRAC``). Angles
of the peaks and of the record are in 0.1 degree, azimuth 0 to 3599 and
elevation from zenith 0 to 900.

Every value below is an integer. Two helpers are used throughout:

- rnd(a, s) = floor((a + 2^(s-1)) / 2^s), for s >= 1, an arithmetic right
  shift with rounding half up;
- sat(a) clamps a to the 18-bit signed range -2^17 to 2^17 - 1.

A right shift ``>>`` of a signed value is arithmetic (floor).

CORDIC
~~~~~~

The CORDIC runs 16 iterations (``TRACK_CORDIC_ITERS``) on 26-bit signed x and
y with 20 fraction bits (``TRACK_CORDIC_W``, ``TRACK_CORDIC_FRAC``) and a
24-bit signed angle z in 0.1 degree with 10 fraction bits
(``TRACK_ANGLE_W``, ``TRACK_ANGLE_FRAC``). The constants are:

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
   * - ``ATAN[i]``, i = 0 to 15
     - round(atan(2^-i) x 1800 / pi x 2^10), half up; ``ATAN[0]`` = 460,800
   * - K
     - product over i = 0 to 15 of sqrt(1 + 2^-2i), about 1.6467602
   * - ``C_INV_K2``
     - round(2^20 / K^2)
   * - ``C_K``
     - round(K x 2^16)

A rotation rot(x, y, z) runs, for i = 0 to 15 in turn: if z >= 0, x, y, z
become x - (y >> i), y + (x >> i), z - ``ATAN[i]``; otherwise x + (y >> i),
y - (x >> i), z + ``ATAN[i]``. Both new values use the old x and y. It
returns the final x and y.

A vectoring vec(x, y) starts with z = 0 and runs, for i = 0 to 15: if
y >= 0, x, y, z become x + (y >> i), y - (x >> i), z + ``ATAN[i]``;
otherwise x - (y >> i), y + (x >> i), z - ``ATAN[i]``. It returns the final x
and z.

No value leaves the 26-bit and 24-bit ranges with the inputs below.

Unit vector of a peak
~~~~~~~~~~~~~~~~~~~~~

For a peak of azimuth a and elevation e:

1. (xe, ye) = rot(``C_INV_K2``, 0, 1024 e), about (cos e, sin e) / K.
2. a' = a - 3600 when a >= 3150, else a. The quadrant q is 0 for a' < 450, 1
   for a' < 1350, 2 for a' < 2250 and 3 otherwise, and the rest is
   b = a' - 900 q, from -450 to 449.
3. The start vector is (ye, 0), (0, ye), (-ye, 0) or (0, -ye) for q = 0, 1,
   2 or 3, and (u20, v20) = rot(start, 1024 b).
4. w20 = rnd(xe x ``C_K``, 16).
5. m = (rnd(u20, 4), rnd(v20, 4), rnd(w20, 4)).

Angles of the estimate
~~~~~~~~~~~~~~~~~~~~~~

For the record, x = (u, v, w) is turned back into angles with two
vectorings:

1. x0 = 16 u and y0 = 16 v. When x0 < 0, both are negated and the base
   angle is 1,843,200 (180 degrees), otherwise 0.
2. (rho, za) = vec(x0, y0). The azimuth is rnd(base + za, 10), plus 3600
   when below 0 and minus 3600 when 3600 or more.
3. w is clamped at 0 from below, so the elevation never passes the horizon,
   and x1 = rnd(max(w, 0) x ``C_K``, 12). Multiplying w by K matches the gain
   in rho, so no square root or division is needed.
4. (_, ze) = vec(x1, rho). The elevation is rnd(ze, 10) clamped to 0 to 900.

A direction with u = v = 0 exactly has no azimuth. The vectoring then adds
every ``ATAN[i]``, and the record reports the azimuth 999 that the steps above
give.

Ownership and the update
~~~~~~~~~~~~~~~~~~~~~~~~

For a result on the update path, with job fields from ``sched_all_desc`` and
``sched_track_job`` at ``result.tag.slot``, the unit reads the word of the
job's context slot and computes dt = (timestamp - stamp) mod 2^32. The track
restarts (state NEW, from peak 0) when its valid bit is clear, or its
device address or epoch differs from the job's, or dt is greater than
``TRACK_TIMEOUT``. Otherwise:

1. Horizon. h = min(dt, ``TRACK_HORIZON``).
2. Prediction. p_c = sat(x_c + rnd(x'_c x h, 16)) for each component c.
3. Association. For each peak k below ``N_SRC``, r_kc = m_kc - p_c and
   d_k = |r_k0| + |r_k1| + |r_k2| (21 bits). The nearest peak k* has the
   least d_k, the lower k on a tie.
4. When d_k* <= ``TRACK_GATE``, the track is UPDATED with r = r_k*:
   x_c = sat(p_c + rnd(alpha x r_c, 8)), and when dt >= 1 and
   dt >= ``TRACK_DT_MIN`` also x'_c = sat(x'_c + rnd(beta x r_c x y1, 8 + e)),
   with y1 and e from the reciprocal below. The update count rises by one,
   saturating at 255, and the miss count is 0.
5. Otherwise, when the stored miss count is below ``TRACK_MISSES``, the track
   is COASTED: x = p, the rate and the update count are kept, and the miss
   count rises by one. When it is not below, the track restarts (NEW).

A NEW track has x = m_0, rate zero, update count 0 and miss count 0. Every
track written takes the job's device address, epoch and timestamp, sets its
valid bit and its used bit, and sets its zero-epoch bit when the job's epoch
is 0 and clears it otherwise.

The rate is updated only from gaps of at least ``TRACK_DT_MIN``, because BLE
sends CTEs in bursts a few hundred microseconds apart, and beta / dt over
such a gap turns angle noise into a large false rate. dt = 0 never updates
it.

Reciprocal of dt
~~~~~~~~~~~~~~~~

For dt >= 1, e is the position of the leading one of dt (0 to 31),
n = dt x 2^(31 - e) (32 bits, top bit set), d = floor(n / 2^16) and the
table index i = floor(n / 2^25) mod 64. The seed is
``RECIP[i]`` = round(2^23 / (129 + 2i)), half up, so ``RECIP[0]`` = 65,028
and ``RECIP[63]`` = 32,897, and one Newton step gives
y1 = rnd(``RECIP[i]`` x (2^32 - d x ``RECIP[i]``), 31), which is 2^31 / d
(the reciprocal of the mantissa d / 2^15 with 16 fraction bits) to about 14
bits. Then 1/dt is y1 x 2^-(16 + e), which
the shift 8 + e of the rate update folds in.

Record fields
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - ``PEAK``
     - ``UPDATES``
     - ``RESIDUAL``
     - ``AZ``, ``EL``
   * - NONE (pass-through)
     - 0
     - 0
     - 0
     - 0
   * - NEW
     - 0
     - 0
     - 0
     - angles of the new x
   * - UPDATED
     - k*
     - count after the update
     - min(d_k*, 65535)
     - angles of the new x
   * - COASTED
     - 0
     - count kept
     - min(d_k*, 65535)
     - angles of p

Store maintenance
-----------------

An abort drops the result in the input buffer, the one in work and the one
waiting for wr in the cycle that ``sched_all_abort`` is high, and makes no
store write or valid-bit change for them after that cycle. In the next cycle
``sched_track_clear`` lists the context slot of every aborted job whose
lookup was made, and their valid bits are cleared, whether or not the job
had reached track. The store is then the same for any abort timing, and the
model replays the clears from the ``CTX_LOOKUP`` bits of the ABORTED records.

When ``cfg_track_epoch_wrap`` pulses, every track whose zero-epoch bit is set
is invalidated in the next cycle. At the flip to epoch 0 no job of epoch 0
has been granted, so these tracks are 65,536 commits old, and an in-flight
job of epoch 0xFFFF finds them stale at any timing because their epoch
differs from its own.

A prescaler counts ``TICK_CYCLES`` cycles to a microsecond tick and a
``SWEEP_LOG2``-bit counter counts ticks. In the cycle the counter wraps,
every valid track whose used bit is clear is invalidated, and then every
used bit is cleared. A track not written for two sweep periods (2^31
microseconds at the default) is therefore invalid, so a tag that returns
2^32 + 40,000 microseconds later cannot find its old state through the
timestamp wrap. A store write in the same cycle as a sweep or a clear takes
effect after it and sets its own bits.

Reset clears every valid, used and zero-epoch bit, the buffers and the
counters. The macro is not cleared.

Unit testbench vectors
----------------------

The testbench instantiates the unit with ``TICK_CYCLES = 4`` and
``SWEEP_LOG2 = 16``, so a sweep period is 262,144 cycles, longer than any
case's traffic between two idle events. Record n uses table
slot n mod 4 and sequence bits n mod 16, and the testbench sets
``sched_all_desc`` and ``sched_track_job`` of that slot when it offers the
record. The seed sets the input gaps and wr's backpressure. A case
directory holds:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``track_in.hex``
     - one ``sdw_result_t`` a line, one per record, in order
   * - ``track_desc.hex``
     - the ``sdw_job_desc_t`` of each record
   * - ``track_job.hex``
     - the ``sdw_track_job_t`` of each record
   * - ``track_out.hex``
     - one ``sdw_track_result_t`` a line for every record that leaves
   * - ``track_events.txt``
     - events, one a line, ``<n> <kind> [arguments]``, made just before
       record n is offered (n equal to the record count for events after the
       last)

.. list-table:: Events
   :header-rows: 1

   * - Kind
     - Action
   * - ``drain``
     - wait until every earlier record has left, then 8 cycles
   * - ``abort <slot> ...``
     - drain, pulse ``sched_all_abort``, and in the next cycle clear the
       listed context slots (up to four) through ``sched_track_clear``
   * - ``abort_inside <cycles> <slot> ...``
     - drain, offer record n, pulse ``sched_all_abort`` the given number of cycles
       after it is taken, and clear the listed slots in the next cycle;
       record n does not leave
   * - ``wrap``
     - drain, pulse ``cfg_track_epoch_wrap``
   * - ``idle_sweeps <k>``
     - drain, then idle k x 262,144 + 16 cycles
   * - ``reset``
     - drain, then hold reset for 4 cycles
   * - ``sweep <cycles> <records>``
     - drain, wait until the given number of cycles before the next sweep,
       offer record n at once and the next ``records`` - 1 records as usual,
       and hold the record after them until 16 cycles after the sweep

The generator places ``abort_inside`` only on a record of the update path
and with fewer cycles than its work takes, and ``idle_sweeps`` with k of 0 or
at least 2, so the expected files do not depend on timing.

The testbench counts the sweeps from the last reset. A ``sweep`` event must
come before the second sweep after the last reset or ``sweep`` event, and no
``sweep`` event may follow idle sweeps without a reset in between, because
the counter keeps running through an idle. The model applies the sweep
before record n. Inside the window a record of the update path may use a
slot that the sweep invalidates only when it restarts the track anyway, and
a slot written in the window has a used bit that depends on which side of
the sweep the write fell. The generator treats that bit as unknown until the
slot is written outside a window, and after the next sweep it gives the
slot's next record a new owner. The testbench
checks every output against ``track_out.hex``, the 400 and 4 cycle limits
from the cycle a record enters work while wr is ready, and that nothing
leaves after an abort until the next record is offered.
