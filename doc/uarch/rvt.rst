Real transform (sdw_rvt)
========================

The real transform turns the Hermitian covariance R from cov into the real
symmetric matrix T = Re(Q^H R Q), with Q = (1/sqrt 2) [[I, iI], [J, -iJ]] on
8x8 blocks and J the 8x8 exchange matrix. For the element numbering of the
array this equals Q^H R_fb Q, where R_fb is the forward-backward average, so
the transform also performs that averaging. Every entry of T is a signed sum
of four real or imaginary parts of R, so the unit is an add network with no
multiplier.

The unit collects the 136 complex entries of one matrix in a buffer, then
computes the 136 real upper-triangle entries of T, eight a cycle, and sends
them to ctx in 17 beats.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - bit
     - Clock and synchronized active-low reset.
   * - ``sched_all_abort``
     - in
     - bit
     - Abort pulse.
   * - ``sched_all_desc``
     - in
     - ``sdw_job_desc_t [N_JOBS]``
     - ``bank`` of the job, by ``tag.slot``.
   * - ``cfg_all_tab``
     - in
     - ``sdw_bank_tab_t [N_BANKS]``
     - ``smooth`` of the job's bank.
   * - ``cov_rvt_valid``, ``rvt_cov_ready``, ``cov_rvt_beat``
     - in, out, in
     - ``sdw_cov_beat_t``
     - Seventeen complex beats per matrix.
   * - ``rvt_ctx_valid``, ``ctx_rvt_ready``, ``rvt_ctx_beat``
     - out, in, out
     - ``sdw_mat_beat_t``
     - Seventeen real beats per matrix.

Arithmetic
----------

The input entries are the 24-bit signed mantissas m(i, j) of R for i <= j,
with the shared exponent e, as cov sends them (entry index and beat layout of
the unit connections document). P(a, b) denotes entry (a, b) of R read from
the upper triangle:

- P(a, b) = m(a, b) for a <= b;
- P(a, b) = conj(m(b, a)) for a > b, that is, the same real part and the
  negated imaginary part.

The imaginary lanes of the 16 diagonal entries are not read, and Im P(a, a)
is taken as 0 (cov always sends 0 there).

With R = [[A, B], [B^H, D]] on 8x8 blocks, the blocks of T are

- T11 = 1/2 Re(A + J B^H + B J + J D J)
- T12 = -1/2 Im(A + J B^H - B J - J D J)
- T22 = 1/2 Re(A - J B^H - B J + J D J)

For an output entry T(r, c) with r <= c, the unhalved sum S (equal to
2 T(r, c) before rounding) is formed from four terms, with p and q in 0 to 7:

.. list-table::
   :header-rows: 1

   * - Entry
     - p, q
     - S
   * - r <= c < 8 (T11)
     - p = r, q = c
     - Re P(p, q) + Re P(q, 15-p) + Re P(p, 15-q) + Re P(15-p, 15-q)
   * - r < 8 <= c (T12)
     - p = r, q = c - 8
     - -Im P(p, q) + Im P(q, 15-p) + Im P(p, 15-q) + Im P(15-p, 15-q)
   * - 8 <= r <= c (T22)
     - p = r - 8, q = c - 8
     - Re P(p, q) - Re P(q, 15-p) - Re P(p, 15-q) + Re P(15-p, 15-q)

S is formed exactly in 27 bits. The output mantissa and exponent are

- t(r, c) = floor((S + 2) / 4), a 24-bit signed value;
- exponent = e + 1.

So t 2^(e+1) is T rounded to the nearest multiple of 2^(e+1), with halves
rounded toward plus infinity. The extra halving, paid for by one step of the
exponent, is what keeps the result inside 24 bits at the rounding carry of
cov, as shown below.

Range
   Cov's mantissas lie in [-2^22, 2^22], so abs(S) <= 2^24 and t lies in
   [-2^22, 2^22], which fits 24 bits signed with bit 22 as the top magnitude
   bit. The bound is reached: when every element carries the same sample and
   the largest diagonal rounds up to 2^22, every entry of R is 2^22, S of
   T11(p, p) is 2^24, and t is 2^22. Halving only once (exponent e) would
   give 2^23 there, one more than the largest 24-bit value. For any 24-bit
   input at all, S lies in [-2^25, 2^25 - 4] and t still fits 24 bits.

Diagonal
   A diagonal entry of T is never negative. S of T11(p, p) is
   m(p, p) + m(15-p, 15-p) + 2 Re m(p, 15-p) and that of T22(p, p) has the
   minus sign on the last term. The exact values satisfy
   R(p, p) + R(q, q) >= 2 abs(Re R(p, q)), and every mantissa m of cov
   satisfies x - 1/2 < m <= x + 1/2 for its exact scaled value x. So S is
   more than the exact sum minus 2, that is S > -2 and S >= -1, and
   t >= floor(1/4) = 0.

Trace
   The sums S of T11(p, p) and T22(p, p) add to
   2 (m(p, p) + m(15-p, 15-p)), so the S values of the 16 diagonal entries
   add to exactly twice the trace of m. The rounding error t - S/4 is one of
   -1/4, 0, 1/4 and 1/2, so 2 trace(t) - trace(m) lies in [-8, 16]. In
   values, trace(T) minus the trace of cov's matrix lies between -8 2^e and
   16 2^e. T is exactly symmetric because only its upper triangle exists.

The all-zero matrix from cov (exponent -21) gives an all-zero T with
exponent -20.

Smoothing mode
--------------

When the bank of the job has ``smooth`` set, the unit averages the
covariances of the four 3x3 subarrays before the transform. Subarray k
(0 to 3) has row offset dr = k / 2 and column offset dc = k mod 2, and its
element m (0 to 8, row-major, r = m / 3, c = m mod 3) is element
E(k, m) = 4 (r + dr) + (c + dc) of the array. Subarray 3 - k is the mirror of
subarray k, because E(3 - k, 8 - m) = 15 - E(k, m). The subarray sum of
entry (a, b), with a and b in 0 to 8, is the exact complex sum

   U(a, b) = P(E(0, a), E(0, b)) + P(E(1, a), E(1, b)) + P(E(2, a), E(2, b)) + P(E(3, a), E(3, b))

which is four times the smoothed covariance. With Q9 = (1/sqrt 2)
[[I4, 0, iI4], [0, sqrt 2, 0], [J4, 0, -iJ4]], the smoothed real matrix is
T9 = Re(Q9^H (U / 4) Q9). For an output entry (r, c) with r <= c <= 8, the
exact sum V (equal to 8 T9(r, c)) is, with p and q in 0 to 3:

.. list-table::
   :header-rows: 1

   * - Entry
     - p, q
     - V
   * - r <= c < 4
     - p = r, q = c
     - Re U(p, q) + Re U(p, 8-q) + Re U(8-p, q) + Re U(8-p, 8-q)
   * - r < 4, 5 <= c
     - p = r, q = c - 5
     - -Im U(p, q) + Im U(p, 8-q) - Im U(8-p, q) + Im U(8-p, 8-q)
   * - 5 <= r <= c
     - p = r - 5, q = c - 5
     - Re U(p, q) - Re U(p, 8-q) - Re U(8-p, q) + Re U(8-p, 8-q)
   * - r = c = 4
     - 
     - 2 Re U(4, 4)
   * - r < 4, c = 4
     - p = r
     - sqrt 2 W with W = Re U(p, 4) + Re U(8-p, 4)
   * - r = 4, 5 <= c
     - q = c - 5
     - sqrt 2 W with W = Im U(4, 8-q) - Im U(4, q)

The output mantissa and exponent are

- t(r, c) = floor((V + 8) / 16) for the entries without sqrt 2;
- t(r, c) = floor((W K + 2^27) / 2^28) for the eight entries of the centre
  row and column off the diagonal, with K = 23726566 = round(sqrt 2 2^24), a
  constant shift-add;
- t = 0 for every entry with r > 8 or c > 8;
- exponent = e + 1, as in the normal mode.

So t 2^(e+1) is T9 rounded to the nearest multiple of 2^(e+1), and the
constant K, which is 0.406 below sqrt 2 2^24, moves a centre value by at
most 2^25 x 0.406 / 2^28 = 0.051 of an LSB. Every U and V is formed exactly:
abs(U) <= 2^24, abs(V) <= 2^26 and abs(W) <= 2^25, so t lies in
[-2^22, 2^22] as in the normal mode. The mode is read from the bank of the
job when the matrix's first beat enters the add network.

Smoothing datapath
~~~~~~~~~~~~~~~~~~

The smoothing mode runs the matrix through the add network twice, with
a small sqrt 2 datapath beside it.

Pass 1
   The network forms the 81 parts of U that can be non-zero (45 real
   parts, and 36 imaginary parts off the diagonal, since Im U(a, a) is 0),
   eight a step over steps 0 to 10. Each part is a plain four-term sum of entries of the
   buffer, one term per subarray, with the conjugate folding of the normal
   mode. The sums are written, unrounded, into a part buffer of 81 flopped
   27-bit registers at the end of the add stage. The 16 parts that the centre
   row and column need (Re U(p, 4), Im U(p, 4), Re U(4, c) and Im U(4, c)
   for p = 0 to 3 and c = 5 to 8) are formed first, in steps 0 and 1. The
   entry buffer is free again after step 10.

Centre entries
   Two ``sdw_rvt_root2`` lanes scale the eight W values by K, two a step. In
   steps 3 to 6 each lane adds its two parts into a 28-bit W. In the next
   step the ten signed digits of K (2^25 - 2^23 - 2^21 + 2^19 + 2^17 + 2^11
   + 2^9 - 2^5 + 2^3 - 2^1), the rounding half and the +1 of every negated
   digit are reduced to two 54-bit vectors by five levels of full adders.
   In the step after that, one carry-propagate add and the shift by 28 give
   t, which is written into an eight-entry centre buffer in steps 5 to 8.

Pass 2
   Steps 12 to 28 send the 17 output beats. Each lane selects four signed
   parts from the part buffer and the add stage gives floor((V + 8) / 16).
   A lane that carries a centre entry passes the centre buffer's t through
   unchanged, and the lanes of entries past row or column 8 select four
   zero operands. Step 11 is empty so that the last parts of step 10 are in
   the buffer before pass 2 reads them.

The step counter advances only in cycles in which the skid buffer can take
a beat, as the two stages of the normal mode do, so backpressure stalls the
whole schedule and the centre datapath with it. Every output value is
therefore independent of the timing of ``ctx_rvt_ready``.

Widths and rounding
~~~~~~~~~~~~~~~~~~~

The figures below assume cov's range, [-2^22, 2^22], for every input
mantissa m. The datapath widths hold the exact values for any 24-bit input
(abs(U) <= 2^25 in 27 bits, abs(V) <= 2^27 in the 29-bit add stage and
abs(W) <= 2^26 in 28 bits), so nothing wraps before the final 24-bit
mantissa.

Range
   abs(U) <= 4 x 2^22 = 2^24, abs(V) <= 2^26 and abs(W) <= 2^25, so
   t = floor((V + 8) / 16) lies in [-2^22, 2^22] and the centre values lie
   within 2^25 x sqrt 2 / 2^4 < 1.42 x 2^21. The bound is reached: with
   every entry of R at 2^22 (the carry case of the normal mode), every U is
   2^24, V of entry (0, 0) is 2^26 and t is 2^22.

Diagonal
   A diagonal entry of the smoothed matrix is never negative. For p = 0 to
   3, V of (p, p) is U(p, p) + U(8-p, 8-p) + 2 Re U(p, 8-p), and V of
   (p+5, p+5) has the minus sign on the last term. The exact U is a sum of
   principal submatrices of a positive semidefinite matrix, so
   U(a, a) + U(b, b) >= 2 abs(Re U(a, b)). Each mantissa is within
   (-1/2, 1/2] of its exact value, so each part of U is within (-2, 2] and V
   is more than its exact value minus 8. Then V >= -7 and
   t >= floor(1/16) = 0. V of the centre (4, 4) is twice a sum of diagonal
   mantissas, each of which is at least 0.

Trace
   The nine diagonal sums V add to 2 (U(0, 0) + ... + U(8, 8)) =
   2 sum w(i) m(i, i), where w(i) is the number of subarrays that contain
   element i (1 for the four corners, 4 for elements 5, 6, 9 and 10 and 2
   for the others). The rounding error t - V/16 lies in [-7/16, 1/2], so
   16 trace(t) - 2 sum w(i) m(i, i) lies in [-63, 72].

Output
------

T leaves in the same upper-triangle row-major order as R: entry (r, c) has
index k = 16r - r(r-1)/2 + (c - r), and beat b carries entries 8b to 8b+7 in
lanes 0 to 7.

.. list-table:: ``sdw_mat_beat_t`` fields
   :header-rows: 1

   * - Field
     - Value
   * - ``tag``
     - ``tag`` of the matrix's input beat 16
   * - ``beat``
     - b, 0 to 16
   * - ``last``
     - 1 when b = 16
   * - ``exponent``
     - e + 1, with e from input beat 16
   * - ``n_snap``
     - ``n_snap`` of input beat 16
   * - ``val[l]``
     - t of entry 8b + l

Cycle behaviour
---------------

Input
   ``rvt_cov_ready`` depends on flops only. It is low during reset and in
   the first cycle after it, and while the buffer holds a complete matrix
   that has not yet been read into the add network. The input beats of a
   matrix are counted 0 to 16 by the unit, and beat b fills entries 8b to
   8b+7. The ``beat`` and ``last`` fields are checked by assertion only.

Add network
   Once the 17th beat is in, the network reads one output beat a cycle. In
   its first stage the four operands of each lane, with their signs, are
   selected from the buffer and registered. In the second stage the signed
   sum, the rounding constant and the shift by two give the lane values,
   which enter a two-entry ``sdw_skid`` that drives ``rvt_ctx_valid`` and
   ``rvt_ctx_beat``. Both stages hold while the skid buffer cannot take a
   beat. The input buffer is free again from the cycle after output beat 16
   enters the first stage.

With no backpressure, when input beat 16 is accepted in cycle a, you see
output beat 0 in cycle a+4 and beat 16 in cycle a+20, and ``rvt_cov_ready``
is low in cycles a+1 to a+17. A matrix therefore occupies the input for 34
cycles.

Smoothing mode
   The network takes 29 steps a matrix. With no backpressure, when input
   beat 16 is accepted in cycle a, output beat 0 leaves in cycle a+16 and
   beat 16 in cycle a+32, and ``rvt_cov_ready`` is low in cycles a+1 to
   a+11. The next matrix loads during pass 2, and its header is kept apart
   from the running one. Back-to-back smoothed matrices therefore take 29
   cycles each, against 34 in the normal mode. A matrix whose beat 16
   arrives while the network is still in pass 2 waits for step 28 to end.
   After a smoothed matrix this can delay a normal one by one cycle (output
   beat 0 in a+5).

Abort and reset
---------------

``sched_all_abort`` clears the input count, the buffer's full flag, the
step counter, both stages and the skid buffer at the edge that ends the
abort cycle, so
``rvt_ctx_valid`` is low in the next cycle and a partly received matrix is
dropped. A transfer accepted in the abort cycle, on either port, is dropped
with the rest. Reset does the same, and keeps ``rvt_cov_ready`` low as stated
above. The entry, part and centre buffers and the stage data are not reset,
because every value is written before a matrix reads it.

Checks
------

The checker ``sdw_rvt_chk`` is bound to the unit and asserts:

- the stream rules of both streams;
- that input beats arrive numbered 0 to 16 with ``last`` on beat 16, and
  carry the same tag, exponent and n_snap within a matrix;
- the same numbering on the output, with the exponent of the matrix plus
  one;
- that every output mantissa lies in [-2^22, 2^22] and every diagonal one is
  at least 0;
- that 2 trace(t) - trace(m) lies in [-8, 16] for every matrix in the
  normal mode;
- in smoothing mode, that every entry past row or column 8 is 0 and that
  16 trace(t) - 2 sum w(i) m(i, i) lies in [-63, 72];
- in smoothing mode, that every part of U written into the part buffer lies
  in [-2^24, 2^24] and every pass 2 sum V lies in [-2^26, 2^26], from the
  internal sums of the add stage.

The checker reads the mode from the bank of the job when the matrix's last
input beat is accepted. The bank of a job does not change during its life,
so this is the same mode as the unit reads one cycle or more later.

Unit test vectors
-----------------

The testbench ``tb_rvt`` reads these files from ``+vec_dir``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``in_beat.hex``
     - Input stream, one ``sdw_cov_beat_t`` a line.
   * - ``abort.hex``
     - Input line numbers (0-based, hex, one a line, ascending) before which
       an abort pulse is given. The file exists and may be empty. A listed
       line starts a matrix (its ``beat`` is 0). With bit 31 set, the line
       instead starts a matrix that is sent whole and then cut inside the
       add network.
   * - ``out_beat.hex``
     - Expected ``sdw_mat_beat_t`` beats.
   * - ``slot_smooth.hex``
     - Four lines, the ``smooth`` bit for job slots 0 to 3. The testbench
       points a slot with the bit set at bank 1 (``smooth`` set) and the
       others at bank 0.

Before an abort the testbench stops the input, waits until every expected
beat of the matrices completed so far has been seen, waits a random number of
cycles (0 to 40) and gives the pulse. Depending on the seed, every second
cut is made by a three-cycle reset instead, which has the same effect. Input
lines after the last complete matrix and before the listed line form a matrix
cut by the abort, with no expected output.

For a matrix cut inside the network, the testbench waits until every earlier
expected beat has been seen, sends the matrix, and gives the abort (or the
reset) 0 to 40 cycles after its last beat is accepted. All 17 beats of that
matrix are in ``out_beat.hex``. The beats that leave before the cut are
compared as usual, and the rest are skipped. The cases ``abort_in_network``
and ``smooth_abort_in_network`` cut six of twelve matrices this way, which
reaches every pass of the smoothing schedule across the listed seeds.

The cases must cover random matrices, the carry case above
(every entry 2^22), the all-zero matrix, matrices with negative and extreme
imaginary parts, back-to-back matrices and an abort in mid-matrix. The
smoothing mode has the same set (cases ``smooth_random``, ``smooth_carry``,
``smooth_all_zero``, ``smooth_extreme_imag`` and ``smooth_abort``), and
``smooth_mode_switch`` alternates normal and smoothed matrices back to
back.
