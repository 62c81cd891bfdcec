Eigenvalue order and source count (sdw_order)
=============================================

Order takes the sixteen eigenpairs of a solve job from jac, sorts the
eigenvalues in descending order, decides the source count D by MDL or by
threshold, and hands the D signal eigenvectors and the quality metrics to
search as one ``sdw_subspace_t``. Every solve job gives exactly one payload,
also when D is 0. All arithmetic is integer and is given here bit for bit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Type
     - Use
   * - ``jac_order_valid``, ``order_jac_ready``, ``jac_order_beat``
     - in, out, in
     - ``sdw_eig_beat_t``
     - 16 beats a job, ``last`` on the sixteenth
   * - ``sched_all_desc``
     - in
     - ``sdw_job_desc_t [N_JOBS]``
     - ``param.src_threshold``, ``param.threshold`` and
       ``param.spread_gain`` of the job
   * - ``order_search_valid``, ``search_order_ready``, ``order_search_sub``
     - out, in, out
     - ``sdw_subspace_t``
     - one payload a job
   * - ``sched_all_abort``
     - in
     - bit
     - drops the job and empties the output buffer

Notation
--------

``>>>`` is an arithmetic right shift of a two's-complement value (floor
division by a power of two). ``>>`` is the same on a value known to be
non-negative. Values named here are exact integers of unlimited width unless a
width is given.

Input capture
-------------

``tag``, ``count``, ``sweeps``, ``scale``, ``spread`` and ``smooth`` are
taken from the first beat of the job. The mode bit, ``THRESHOLD`` and
``SPREAD_GAIN`` are read from ``sched_all_desc[tag.slot].param`` in the same
cycle. Beats are numbered 0 to
15 in arrival order, and ``col`` is not used for ordering.

Every eigenvalue is clamped before it is sorted: ``lam = eigval`` when
``eigval`` (signed, ``EIGVAL_W`` bits) is at least 1, and ``lam = 1``
otherwise. ``lam`` is therefore an unsigned value from 1 to 2^31 - 1.

Sort
----

The sixteen clamped eigenvalues are ordered so that ``lam(0) >= lam(1) >= ...
>= lam(15)``. Equal values keep their arrival order, so a beat that arrives
later is placed after every earlier beat with the same ``lam``. Index i in
the rest of this document is the sorted position. The eigenvector of sorted
position d is the vector of the beat placed there.

Effective size
--------------

``count`` is unsigned with ``COUNT_FRAC`` = 8 fraction bits. With
``n = max(1, count >> 8)``:

- ``N = min(16, 2n)``, or ``N = min(9, 8n)`` when ``smooth`` is set;
- ``Kmax = min(3, N - 1)``;
- ``c = max(count, 1)``, the count code used for the sample size;
- ``s = 1``, or ``s = 3`` when ``smooth`` is set. The sample size is
  T = 2^s c / 256, that is 2 count in the normal mode and 8 count in the
  smoothing mode.

A count below one is taken as one snapshot, so N is 2 in the normal mode and
8 in the smoothing mode. In the smoothing mode every snapshot gives eight
subarray snapshots (four subarrays, each also taken backward), and the 9x9
matrix in the 16x16 frame carries seven zero eigenvalues, which sort last and
never take part. Only ``lam(0)`` to ``lam(N-1)`` take part in the source
count.

Fixed-point log2
----------------

``L(x)`` is defined for an unsigned integer x from 1 to 2^36 - 1 and returns an
unsigned value with 12 fraction bits (18 bits wide).

1. ``e`` is the position of the leading one of x (0 to 35).
2. ``f = (x << (16 - e)) mod 2^16`` when e <= 16, and
   ``f = (x >> (e - 16)) mod 2^16`` when e > 16 (bits below are dropped).
3. ``i = f >> 10`` (0 to 63) and ``r = f mod 2^10``.
4. ``y = LT[i] + (((LT[i+1] - LT[i]) * r) >> 10)``.
5. ``L(x) = (e * 2^16 + y + 8) >> 4``.

The table holds ``LT[i] = round(2^16 * log2(1 + i/64))`` for i = 0 to 64,
with halves rounded up. Its 65 entries are:

.. code-block:: text

   0 1466 2909 4331 5732 7112 8473 9814 11136 12440 13727 14996 16248
   17484 18704 19909 21098 22272 23433 24579 25711 26830 27936 29029
   30109 31178 32234 33279 34312 35334 36346 37346 38336 39316 40286
   41246 42196 43137 44068 44990 45904 46809 47705 48593 49472 50344
   51207 52063 52911 53751 54584 55410 56229 57040 57845 58643 59434
   60219 60997 61769 62534 63294 64047 64794 65536

Two exact constant tables, indexed by n = 1 to 16, complete the arithmetic.
``LN[n] = round(2^12 * log2 n)`` and ``NLN[n] = round(2^12 * n * log2 n)``:

.. code-block:: text

   LN : 0 4096 6492 8192 9511 10588 11499 12288 12984 13607 14170 14684
        15157 15595 16003 16384
   NLN: 0 8192 19476 32768 47553 63528 80492 98304 116856 136066 155868
        176208 197041 218329 240039 262144

Source count
------------

The quantities below use 12 fraction bits for log2 values.

- ``Lam(i) = L(lam(i))`` for i < N.
- ``S(k) = lam(k) + ... + lam(N-1)`` for k < N, at most 36 bits.
- ``SL(k) = Lam(k) + ... + Lam(N-1)``.
- ``M(k) = L(S(k)) - LN[N - k]``, the log2 of the mean of ``lam(k)`` to
  ``lam(N-1)`` (signed).
- ``LT = L(c) + (s - 8) * 2^12``, the log2 of T (signed), which is
  ``L(c) - 7 * 2^12`` in the normal mode and ``L(c) - 5 * 2^12`` in the
  smoothing mode.
- ``A(k) = (N - k) * L(S(k)) - SL(k) - NLN[N - k]`` (signed).
- ``MDL(k) = (c << s) * A(k) + 2^7 * k * (2N - k) * LT`` for k = 0 to Kmax,
  a signed value with 20 fraction bits that fits 42 bits in both modes.

``MDL(k)`` is the architecture's MDL formula scaled by 2^20, so no division
is needed.

MDL mode (``src_threshold`` clear): D is the k in 0 to Kmax with the smallest
``MDL(k)``, and the smallest such k on a tie.

Threshold mode (``src_threshold`` set): the test for k = 1 to Kmax is
``Lam(k-1) - M(k) > 16 * THRESHOLD``, which asks whether eigenvalue k-1 stands
above the mean of the eigenvalues after it. ``THRESHOLD`` is an unsigned log2
value with 8 fraction bits. D is the largest k that passes, or 0 when none
does. The count does not stop at the first test that fails, because with two
or more equal signals the mean after the first one is raised by the others,
and that test can fail although every signal is strong. ``M(k)``
always exists because k <= Kmax <= N - 1.

Spread limit. A context that holds packets of several channels sees one
direction through steering vectors of several wavelengths. To first order
this adds an eigenvalue of at most ``rho * lam(0)`` beside the source, with
``rho = K * spread^2``, where ``spread`` is the range of the context's channel
scales and K is the gain of the array geometry. ``SPREAD_GAIN`` holds the
unsigned log2 of K with 8 fraction bits, and the interface specification
(section Register map) gives K for a geometry. Such an eigenvalue stands
above the noise of a large merged count, and MDL or the threshold test would
count it as a second source. When ``spread`` is 0 the count is D as above.
Otherwise:

- ``R = 2 * L(spread) - 28 * 2^12 + 16 * SPREAD_GAIN`` (signed);
- ``F = max(Lam(0) + R, Lam(N-1)) + 2^12``, twice the larger of the spread
  term and the smallest eigenvalue taken into the count, as a log2;
- ``m`` is the number of i in 1 to Kmax with ``Lam(i) > F``;
- D becomes ``min(D, 1 + m)``.

The payload, the quality metrics and the signal eigenvectors below use this
limited D. Since the eigenvalues are sorted, the i that pass are 1 to m. A
second source whose eigenvalue lies below ``F`` is not counted in such a
context.
With the reset value of ``SPREAD_GAIN`` and contexts that span channels 0
to 39 (a ``spread`` of 0.0315 at the 2480 MHz reference), F lies about
22 dB below ``lam(0)``.

In both modes D <= Kmax, so D is at most 3 and at most N - 1, and the spread
limit keeps it so.

Sample size in the smoothing mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each snapshot gives eight subarray snapshots in the smoothing mode, but they
overlap and are far from independent, so the sample size of MDL was chosen
from a model study rather than from the snapshot count. Packets of one, two
and three coherent paths of one tone were drawn (paths 25 degrees apart,
relative phases uniform over the circle, random channel, carrier offset and
calibrated element errors, 160 us CTEs, a fresh context, so count is 4). Each
packet was counted twice: by MDL on the eigenvalues of the double-precision
smoothed matrix (true offset, exact calibration), and by this unit's integer
MDL on the eigenvalues of the bit-true model after jac. Both used N = 9 and
Kmax = 3 and differed only in T. Packets that ended in a drift error never
reach order and are left out, so the columns give the packets counted.

.. list-table:: Right source counts of the bit-true model
   :header-rows: 1

   * - SNR
     - Packets (1, 2, 3 paths)
     - T
     - 1 path
     - 2 paths
     - 3 paths
     - 2 and 3 paths
   * - 20 dB
     - 100, 95, 99
     - 8 count
     - 100.0%
     - 95.8%
     - 99.0%
     - 97.4%
   * - 20 dB
     - 100, 95, 99
     - 2 count
     - 100.0%
     - 98.9%
     - 99.0%
     - 99.0%
   * - 20 dB
     - 100, 95, 99
     - count
     - 100.0%
     - 98.9%
     - 98.0%
     - 98.5%
   * - 10 dB
     - 60, 56, 58
     - 8 count
     - 98.3%
     - 98.2%
     - 82.8%
     - 90.4%
   * - 10 dB
     - 60, 56, 58
     - 2 count
     - 98.3%
     - 89.3%
     - 63.8%
     - 76.3%
   * - 10 dB
     - 60, 56, 58
     - count
     - 98.3%
     - 80.4%
     - 50.0%
     - 64.9%
   * - 30 dB
     - 40, 40, 40
     - 8 count
     - 100.0%
     - 97.5%
     - 100.0%
     - 98.8%
   * - 30 dB
     - 40, 40, 40
     - 2 count
     - 100.0%
     - 100.0%
     - 100.0%
     - 100.0%
   * - 30 dB
     - 40, 40, 40
     - count
     - 100.0%
     - 100.0%
     - 100.0%
     - 100.0%

The double-precision counts differ from these by at most one packet in a
column. Over the three SNRs, T = 8 count counts two and three paths right
most often (371 of 388 packets, against 359 for 2 count and 345 for count),
so it is the sample size of the smoothing mode. It gains 16 packets at
10 dB and loses three at 20 dB and one at 30 dB to 2 count. You can repeat
the study with:

.. code-block:: sh

   python3 dv/accuracy/smooth_sample_size.py --count 100 --snr 20 --jobs 3
   python3 dv/accuracy/smooth_sample_size.py --count 60 --snr 10 --jobs 3
   python3 dv/accuracy/smooth_sample_size.py --count 40 --snr 30 --jobs 3

Quality metrics
---------------

The metrics are signed log2 values with 8 fraction bits (``LOG2_W`` = 16).
``R(x) = (x + 8) >>> 4`` turns 12 fraction bits into 8.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``log2_lmax``
     - ``R(Lam(0))``
   * - ``log2_lnext``
     - ``R(Lam(D))``
   * - ``log2_noise``
     - ``R(M(D))``
   * - ``mdl_margin``
     - ``(min over k != D, k <= Kmax, of MDL(k) - MDL(D) + 2^11) >>> 12``,
       saturated to -32768 .. 32767

D in these formulas is the reported count, after the spread limit. The
margin is computed the same way in every case, so it is zero or negative
when the reported count is not the one MDL picks, which can happen in
threshold mode and when the spread limit lowers the count. Kmax is at least
1, so the minimum always has a term. The values are log2 of the eigenvalue
codes as jac delivers them, which carry the jac's residual gain and not the
matrix exponent.

Signal eigenvectors
-------------------

Jac delivers eigenvector entries as signed ``EIGVEC_W`` = 24 bit values with
``F_V`` = 22 fraction bits, multiplied by the vector residual gain ``G(s)`` of
the job's sweep count s, which lies between 1 and 2. Order removes the gain
with one constant multiply per entry. The constant is ``INV_GAIN[s] =
round(2^23 / G(s))``, with ``G(s)`` as the Jacobi array specification derives
it from the exact step product at N = 16:

.. list-table::
   :header-rows: 1

   * - ``sweeps``
     - ``INV_GAIN``
   * - 4 or less
     - 0x7127E8
   * - 5
     - 0x5C43CF
   * - 6
     - 0x4B3B16
   * - 7
     - 0x7AAEE5
   * - 8 or more
     - 0x640882

For d below the count after the spread limit and k = 0 to 15:

``vec[d][k] = sat((v(d, k) * INV_GAIN[sweeps] + 2^28) >>> 29)``,

where ``v(d, k)`` is entry k of the eigenvector of sorted position d and
``sat`` clamps to the signed ``SUBVEC_W`` = 18 bit range. The entries
therefore have 16 fraction bits. Every other ``vec[d]`` is all zero, which
search relies on.

In the smoothing mode the entries are placed in steering lane order after the
same multiply: entries 0 to 4 go to lanes 0 to 4 and entries 5 to 8 to lanes
8 to 11 (``vec[d][8 + j] = entry 5 + j``), and lanes 5 to 7 and 12 to 15 are
zero. Entries 9 to 15 are dropped.

Payload
-------

``order_search_sub`` holds ``tag``, ``scale`` and ``smooth`` of the job,
``n_src``, the count after the spread limit (D when ``spread`` is 0), the
quality metrics and ``vec``. When D is 0 the payload still goes to search,
which returns the no-source result.

Cycle behaviour
---------------

``order_jac_ready`` is high while order collects the sixteen beats of a job,
and low from the cycle after the beat with ``last`` until the payload has
entered the output buffer. The output buffer holds two payloads (a two-entry
``sdw_fifo``), so order can finish a job while search still holds the
previous one. The payload is valid at most 100 cycles after the last beat is
accepted, when the output buffer has room. The unit testbench measures 42
cycles in both modes, with and without spread.

The four MDL terms (k = 0 to 3) share one multiply lane and pass it one a
cycle, so the count takes three cycles more than with a lane per term. The
signal eigenvectors are scaled by two shared multipliers, two entries a cycle
over 24 cycles from the last beat, which ends before the source count does.
Both serve the 100-cycle budget with a quarter of the multipliers or less.

The log2 pipeline takes 22 feeds a job: the sixteen eigenvalues, the tail
sums ``S(0)`` to ``S(3)``, ``spread`` and c. The floor F is formed and
compared with ``Lam(1)`` to ``Lam(3)`` in the first four cycles after the
last log2 result, beside the MDL lane. ``min(D, 1 + m)`` is registered in
the cycle after D is decided, and the metrics are picked with it in the next
cycle, because they belong to the reported count. The bound checker asserts
that the count after the limit is never above D, and that it equals D when
``spread`` is 0.

``sched_all_abort`` empties the output buffer and drops the job being
collected or computed. Order accepts the first beat of a new job in the
cycle after the abort. A reset has the same effect, and ``order_jac_ready``
stays low in the first cycle after the reset ends.

Smoothing mode implementation
-----------------------------

The mode changes three things in the unit, and the cycle count of a job
stays the same.

- ``n_eff`` is 8 when ``count >> 8`` is 0 or 1, and 9 from two snapshots
  on. Kmax follows from it as in the normal mode.
- The sample size is 8 count. ``sdw_order_count`` takes the job's
  ``smooth`` bit and selects the log offset of ``LT`` (5 * 2^12 instead of
  7 * 2^12) in the preparation phase and the shift of ``c * A(k)`` (3
  instead of 1) in the stage that adds the penalty. The multiplier forms
  ``c * A(k)`` in both modes, so its operands stay 17 by 25 bits, and the
  shift costs a two-way multiplexer in front of the 44-bit adder. The
  shifted product and the sum stay within the 42 bits given for ``MDL(k)``
  above, so ``MDL_W`` = 44 is unchanged.
- The payload register takes entries 0 to 4 of each eigenvector into lanes
  0 to 4 and entries 5 to 8 into lanes 8 to 11, and zero into the other
  lanes, through a multiplexer in front of it.

``smooth`` comes from the flop that captures the first beat of the job, and
it holds until the next job's first beat, which cannot arrive before the
payload has left for the output buffer.

The bound checker asserts that lanes 5 to 7 and 12 to 15 are 0 in every
smoothing-mode payload, and that ``smooth_q`` does not change while order
holds ``order_jac_ready`` low.

Implementation
--------------

The figures below are from ``make -C syn synth-block SDW_BLOCK=order`` at the
slow corner, before placement. Each row counts the cells of that module
without the ones below it.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
   * - ``sdw_order`` (capture, sort, gain removal, payload)
     - 29,670
   * - ``sdw_order_count`` (source count and spread limit)
     - 18,652
   * - ``sdw_order_log2``
     - 2,538
   * - ``sdw_fifo`` (two payloads for search)
     - 8,512
   * - Whole unit
     - 59,372

The worst setup slack is 895 ps, on the path from ``jac_order_beat`` into
the sorted list. The multiply stage of the MDL lane (``prod_t_q``) has
1,084 ps of slack. The 2,000 worst endpoints of the clock all have 1,407 ps
or less. Of the spread limit only ``spread_bias_q`` is among them, with
1,380 ps. The metrics pick (``diff_q``) has 1,405 ps, and ``mdl_q`` with the
mode shift in front of its adder is not among them.

Test vectors
------------

The unit testbench reads these files from its vector folder, one packed value
a line in hex:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``desc.hex``
     - ``N_JOBS`` lines of ``sdw_job_desc_t``, entry 0 first
   * - ``order_in.hex``
     - ``sdw_eig_beat_t``, 16 lines a job, jobs in order
   * - ``order_out.hex``
     - ``sdw_subspace_t``, one line a job

The smoothing cases (``smooth_coherent``, ``smooth_size`` and
``smooth_lanes``) set ``smooth`` on every beat. ``smooth_coherent`` takes
its eigenpairs from the bit-true Jacobi model on padded smoothed matrices
of packets with one, two and three coherent paths at one to four snapshots.
``smooth_size`` runs two spectra at counts from 0 to 255.99, across the
change from N = 8 to N = 9 at count 2, and ``smooth_lanes`` gives three
sources with every eigenvector entry non-zero.

``spread_limit`` gives every job a ``spread`` on its first beat and random
values on the later beats. Slots 1 and 3 set ``SPREAD_GAIN`` to 0xFFFF and 0,
and slots 0 and 2 keep its reset value. The spectra are random around the
floor F, and some jobs have a zero ``spread``. The vector writer fails
unless the jobs include one with a zero ``spread``, one whose count the limit
lowers and one whose count of two or more it keeps, and unless each slot with
an extreme gain has a job of the last two kinds. The first job is
the MDL case with count 0x4000, ``spread`` 516 and eigenvalues 2^28, 2^20
and fourteen of 2^12, whose count of 1 gives a ``mdl_margin`` of -32768.

``spread_edges`` builds every job from the floor F instead of drawing it.
Slot 0 selects MDL, slot 1 the threshold mode with ``THRESHOLD`` 0x080 and
slots 2 and 3 the threshold mode with 0x352 and 0x100. The slots set
``SPREAD_GAIN`` to 0, 1, 0x8000 and 0xFFFF. The jobs cover these edges:

- ``Lam(1)`` or ``Lam(2)`` exactly at F, one log2 LSB above it and one
  below it, with F taken from the spread term (``spread`` 516) and from
  ``Lam(N-1)`` at N = 16, at N = 8 and in the smoothing mode at N = 9.
- ``Lam(1)`` 16 LSBs above the floor of gain 0, which gain 0 counts as two
  sources and gain 1 as one.
- Three sources at gain 0x8000, counted once at a ``spread`` of 1 and of 516,
  and three times at gain 0.
- Gain 0xFFFF with the largest ``spread`` (R = 1,064,944) and with the
  smallest ``spread`` that gives R = 2^20, and gain 0x8000 with the smallest
  that gives R = 2^19. Each keeps a count of 1, so R and F must hold 22
  signed bits.
- The largest ``spread`` at gain 0, whose log2 is 2^16 and needs 17 bits.
- A ``spread`` of 0, which keeps a count of 3 at gain 0xFFFF.
- ``min(D, 1 + m)`` with D = 3 and m = 3, with D = 1 and m = 1 at N = 4,
  and with 1 + m the smaller in the jobs at F.

The vector writer counts each job again with the model after a change that
crosses its edge (the eigenvalue moved to the other side of F, the other
gain, another ``spread``, or R, F or the log2 of the spread cut to fewer
bits) and fails unless that count differs.

The testbench cuts every fourth job with an abort or a reset at a random
cycle and sends it again in full, so the expected files need no entries for
aborted jobs. It also checks the 100-cycle limit, counted from the last beat
to the output buffer without the cycles in which the buffer is full.
