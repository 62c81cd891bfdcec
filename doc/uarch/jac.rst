Jacobi array
============

Jac computes the eigenvalues and eigenvectors of the real symmetric matrix of
a solve job with a Brent-Luk array of CORDIC processing elements. The array
works on N x N matrices (N = 16 in the product, 8 for layout and 4 for the
proofs) split into 2 x 2 blocks. It has N/2 diagonal elements (DPE), one per
diagonal block, (N/2)(N/2 - 1)/2 off-diagonal elements (OPE), one per block
above the diagonal, and (N/2)^2 vector elements (VPE), one per block of the
eigenvector matrix. The array runs a fixed number of cycles per job and has no
convergence test. Every value in this document is exact, so the bit-true model
and the RTL can be written from it independently.

``>>>`` is an arithmetic right shift (floor division by a power of two) and
all arithmetic is on integers of unlimited width unless a width is given.
``wrap(v, W)`` reduces v to a W-bit two's-complement value. ``m = N/2`` and
``lgN = log2(N)``.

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
   * - ``ctx_jac_valid``, ``jac_ctx_ready``, ``ctx_jac_beat``
     - in, out, in
     - ``sdw_jac_in_t``
     - Matrix of a solve job, ``B_in`` beats.
   * - ``sched_all_desc``
     - in
     - ``sdw_job_desc_t [N_JOBS]``
     - The bank of the job is ``sched_all_desc[tag.slot].bank``.
   * - ``cfg_all_tab``
     - in
     - ``sdw_bank_tab_t [N_BANKS]``
     - The sweep count is ``cfg_all_tab[bank].sweeps``.
   * - ``jac_order_valid``, ``order_jac_ready``, ``jac_order_beat``
     - out, in, out
     - ``sdw_eig_beat_t``
     - N eigenpairs, one a beat.

The module ``sdw_jac`` has one parameter, ``N`` (default ``JAC_N`` = 16). At
N < 16 the same payload types are used with the smaller matrix, as described
below, so one testbench serves every size.

Positions and blocks
--------------------

The array holds the matrix A and the eigenvector matrix V by position. A
position p (0 to N-1) belongs to pair ``p >>> 1``. DPE k holds the entries
(2k, 2k), (2k, 2k+1) and (2k+1, 2k+1) of A. The OPE of row r and column c
(r < c) holds the block of A with rows 2r, 2r+1 and columns 2c, 2c+1, named

.. list-table::
   :header-rows: 1

   * - Name
     - Entry
   * - a
     - (2r, 2c)
   * - b
     - (2r, 2c+1)
   * - c
     - (2r+1, 2c)
   * - d
     - (2r+1, 2c+1)

The VPE of row r and column c holds the block of V with rows 2r, 2r+1 (element
index, never moved) and columns 2c, 2c+1 (positions), named a, b, c, d in the
same way. A(p, q) for p > q is A(q, p). At the start of a job position p holds
matrix index p, and V is the identity.

Word formats
------------

.. list-table::
   :header-rows: 1

   * - Value
     - Width
     - Format
   * - Input entry
     - ``MANT_W`` = 24
     - signed integer v
   * - Matrix register (A entries, DPE registers S, X, Y)
     - ``W_M = 28 + lgN`` (32 at N = 16, 31 at N = 8, 30 at N = 4)
     - signed, ``v * 2^G_F`` with ``G_F`` = 3 fraction guard bits
   * - Vector register (V entries)
     - ``W_V`` = 25
     - signed, ``F_V`` = 22 fraction bits
   * - Output eigenvalue
     - ``EIGVAL_W`` = 32
     - signed, matrix register format, sign-extended
   * - Output eigenvector entry
     - ``EIGVEC_W`` = 24
     - signed, ``F_V`` = 22 fraction bits

The input is a positive semidefinite matrix whose largest diagonal entry is
at most 2^22, so its trace is at most N * 2^22 and every entry and every
intermediate value is bounded by the trace. Within a step the values grow by
at most the accumulated residual (below 2) times the step gain K^2 (below
1.36), so two integer guard bits above the trace bound keep every register
of ``W_M`` bits from overflowing. The three fraction guard bits were chosen
with the bit-true model so that the trace and the Frobenius norm hold within
2^-14 relative and the eigenvectors are orthonormal within 2^-12 per entry
after 4 to 8 sweeps. Eigenvector entries are at most 1 times a gain below
2.33 within a step, so ``W_V`` holds two integer bits. Every register update
below is computed exactly and then reduced with ``wrap`` to its width. A
matrix within the stated bound never wraps.

Rounding
--------

Two rounding shifts are used. For an integer z and a shift k >= 0:

- ``rnd(z, k) = (z + 2^(k-1)) >>> k`` for k >= 1 and ``rnd(z, 0) = z``
  (half up). Note that ``rnd(z, k)`` is 0 for every W-bit z once k >= W.
- ``rne(z, k)`` is z / 2^k rounded to the nearest integer with ties to even,
  and ``rne(z, 0) = z``.

A negated term ``-rnd(z, k)`` is exactly the negative of ``rnd(z, k)``. The
RTL forms it as the inverted shifted operand plus an inverted round bit in the
carry-save sum, which gives the same integer.

Load
----

The upper triangle arrives in row-major order: entry (i, j), i <= j, has index
``k = N*i - i*(i-1)/2 + (j - i)`` and travels in beat ``k >>> 3``, lane
``k mod 8``. A job has ``B_in = ceil(N(N+1)/16)`` beats (17 at N = 16, 5 at
N = 8, 2 at N = 4). Lanes past the last entry are ignored. Entry (i, j)
loads ``A(i, j) = v * 2^G_F`` with v the signed 24-bit lane value. The
``beat`` and ``last`` fields of the payload are checked by the bound checker
but not used, and the ``exponent`` is dropped, because the output beat has no
field for it. ``tag``, ``count``, ``scale`` and ``spread`` are taken from the
last beat.

The sweep count is ``s = cfg_all_tab[sched_all_desc[tag.slot].bank].sweeps``
sampled with the last beat, limited to 4 when smaller and to 8 when larger.
The job runs ``K = s * (N - 1)`` steps, numbered k = 1 to K across all sweeps.

Step
----

A step has four parts, in this order: the DPEs choose 22 signs from their own
blocks, every element applies the 22 micro-rotations, the values are
converted and shifted, and the positions are exchanged.

DPE iteration
~~~~~~~~~~~~~

At the start of a step DPE k forms, from its block (a, b, d):

``S = a + d``, ``X = a - d``, ``Y = 2b`` (exact, ``W_M`` bits)

and ``Z = (X == 0 and Y == 0)``. For i = 1 to 22 it chooses the sign
``g_i`` (+1 or -1) and updates all three values at once:

- ``X' = X - rnd(X, 2i) - g_i * rnd(Y, i - 1)``
- ``Y' = Y - rnd(Y, 2i) + g_i * rnd(X, i - 1)``
- ``S' = S + rnd(S, 2i)``

The sign is ``g_i = +1`` when exactly one of X and Y is negative and
``g_i = -1`` otherwise, with X and Y the values before iteration i. This is
``-sign(X*Y)``, which turns (X, Y) onto the nearer X axis, so the block is
rotated by at most 45 degrees. When X or Y is zero the value counts as
non-negative, so ``g_i = -1`` for X = 0 with Y >= 0 and for Y = 0 with
X >= 0.

When Z is set the block is a multiple of the identity and any rotation is
valid, but X and Y stay zero, so the rule above would give a rotation of
-54.9 degrees. The DPE then uses instead the fixed signs that the rule gives
for the vector (1, 0) in exact arithmetic, which rotate by about 3e-8
radians:

.. list-table::
   :header-rows: 1

   * - i
     - 1
     - 2 to 6
     - 7 to 11
     - 12
     - 13
     - 14
     - 15
     - 16, 17
     - 18 to 22
   * - ``g_i``
     - -1
     - +1
     - -1
     - +1
     - -1
     - +1
     - -1
     - +1
     - -1

As a 22-bit mask with bit i-1 set where ``g_i = -1`` this is ``0x3E57C1``.

The rotation angle of the step is ``theta = sum of g_i * atan(2^-i)``. The
signs are the only thing the DPE passes to its row and column.

OPE and VPE iterations
~~~~~~~~~~~~~~~~~~~~~~

For i = 1 to 22, with ``gr = g_i`` of DPE r (the row) and ``gc = g_i`` of
DPE c (the column), the OPE of row r and column c updates its block at once:

- ``a' = a - gr*rnd(c, i) - gc*rnd(b, i) + gr*gc*rnd(d, 2i)``
- ``b' = b + gc*rnd(a, i) - gr*rnd(d, i) - gr*gc*rnd(c, 2i)``
- ``c' = c + gr*rnd(a, i) - gc*rnd(d, i) - gr*gc*rnd(b, 2i)``
- ``d' = d + gc*rnd(c, i) + gr*rnd(b, i) + gr*gc*rnd(a, 2i)``

This is ``M_r^T B M_c`` for the block B with the micro-rotation
``M = [[1, g t], [-g t, 1]]``, t = 2^-i, applied on both sides. The DPE
recurrence is the same transform of its own block written in S, X and Y.
The VPE of column c applies ``V M_c`` to each of its two rows:

- ``a' = a - gc*rnd(b, i)``, ``b' = b + gc*rnd(a, i)``
- ``c' = c - gc*rnd(d, i)``, ``d' = d + gc*rnd(c, i)``

Conversion and shift
~~~~~~~~~~~~~~~~~~~~

Every micro-rotation scales the matrix by exactly ``1 + 2^-2i`` and the
eigenvectors by its square root, so a step scales every matrix value by
``P = product of (1 + 2^-2i) for i = 1 to 22`` (K^2 = 1.3559096738634537)
and every eigenvector value by ``sqrt(P)`` (K = 1.1644353455059038). The
array removes the gain with a fixed shift schedule instead of a multiplier.
In step k the matrix shift is ``sh = M(k) - M(k-1)`` and the vector shift is
``shv = Mv(k) - Mv(k-1)``, with ``M(k)`` the largest integer such that
``2^M(k) <= P^k`` and ``Mv(k)`` the largest integer such that
``4^Mv(k) <= P^k``. ``M(0) = Mv(0) = 0``, and both shifts are 0 or 1.

The RTL accumulates ``k * L32`` with ``L32 = 0x707369EC``
(log2 P = 0.43926107418983902 with 32 fraction bits) and takes
``M(k) = (k * L32) >>> 32`` and ``Mv(k) = (k * L32) >>> 33``. This equals
the exact definition for every k below 400, so the table below is exact.

.. list-table::
   :header-rows: 1

   * - Shift
     - Steps k (1 to 120) in which it is 1
   * - sh
     - 3, 5, 7, 10, 12, 14, 16, 19, 21, 23, 26, 28, 30, 32, 35, 37, 39, 41,
       44, 46, 48, 51, 53, 55, 57, 60, 62, 64, 67, 69, 71, 73, 76, 78, 80, 82,
       85, 87, 89, 92, 94, 96, 98, 101, 103, 105, 107, 110, 112, 114, 117, 119
   * - shv
     - 5, 10, 14, 19, 23, 28, 32, 37, 41, 46, 51, 55, 60, 64, 69, 73, 78, 82,
       87, 92, 96, 101, 105, 110, 114, 119

After the 22 iterations, DPE k converts its block with the matrix shift of
the step:

- ``a = (S + X + 2^sh) >>> (1 + sh)``
- ``d = (S - X + 2^sh - 1) >>> (1 + sh)``
- ``b = rne(Y, 1 + sh)``

With sh = 0 this keeps ``a + d = S`` exactly. Every OPE value becomes
``rne(value, sh)`` and every VPE value ``rne(value, shv)``.

Exchange
~~~~~~~~

The step closes with the Brent-Luk exchange. Position u takes the content of
position ``src(u)`` of the step just done:

.. list-table::
   :header-rows: 1

   * - Position u
     - ``src(u)``
   * - 0
     - 0
   * - 2
     - 1
   * - 2k, 2 <= k <= m-1
     - 2k - 2
   * - 2k + 1, 0 <= k <= m-2
     - 2k + 3
   * - 2m - 1
     - 2m - 2

Tops move one pair to the right, bottoms one pair to the left, the last top
becomes the last bottom and the first bottom the second top, while position
0 stays. After the exchange ``A(u, v) = A_old(src(u), src(v))`` (with the
symmetric entry where ``src(u) > src(v)``) and ``V(e, u) = V_old(e, src(u))``
for every row e. Every value moves at most one block. ``src`` is a cycle of
length N-1 on positions 1 to N-1, so every index pair meets in a DPE exactly
once per sweep, and the positions hold the matrix indices in their original
order again after every sweep. The next step forms S, X and Y from the
exchanged values.

Outputs
-------

After step K the array sends one beat per position p = 0 to N-1, in that
order:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``col``
     - p
   * - ``last``
     - p == N-1
   * - ``eigval``
     - ``A(p, p)`` sign-extended to 32 bits
   * - ``vec[e]``, e < N
     - ``V(e, p)`` limited to -2^23 .. 2^23 - 1
   * - ``vec[e]``, e >= N
     - 0
   * - ``sweeps``
     - s, after the limits of the Load section
   * - ``tag``, ``count``, ``scale``, ``spread``
     - as loaded

The eigenvalues are in position order, not sorted. They carry the input's
scale times ``2^G_F`` times the matrix residual gain ``Gm(s) = P^K / 2^M(K)``,
and the eigenvectors (``F_V`` = 22) carry the vector residual gain
``G(s) = sqrt(P^K) / 2^Mv(K)``. Both lie between 1 and 2. Order removes
``G(s)`` from the eigenvectors. The table gives the values at N = 16 and
their inverses in Q1.23 (``round(2^23 / G)``), computed from the exact
product P.

.. list-table::
   :header-rows: 1

   * - s
     - K
     - M(K)
     - Mv(K)
     - Gm(s)
     - G(s)
     - 2^23 / Gm
     - 2^23 / G
   * - 4
     - 60
     - 26
     - 13
     - 1.279574770
     - 1.131182907
     - 0x640882
     - 0x7127E8
   * - 5
     - 75
     - 32
     - 16
     - 1.924629256
     - 1.387310079
     - 0x42819E
     - 0x5C43CF
   * - 6
     - 90
     - 39
     - 19
     - 1.447433108
     - 1.701430638
     - 0x586EB3
     - 0x4B3B16
   * - 7
     - 105
     - 46
     - 23
     - 1.088553859
     - 1.043337845
     - 0x759653
     - 0x7AAEE5
   * - 8
     - 120
     - 52
     - 26
     - 1.637311592
     - 1.279574770
     - 0x4E2D4C
     - 0x640882

At N = 8 (K = 7s) G(s) is 1.109304196, 1.610009050, 1.168358126,
1.695718059 and 1.230555799 for s = 4 to 8, and at N = 4 (K = 3s) it is
1.553547599, 1.226424189, 1.936363316, 1.528632151 and 1.206755072.

Cycle behaviour
---------------

``jac_ctx_ready`` is a flop. It is high while the array waits for a job or
for the rest of its beats, and low from the cycle after the last input beat
is taken until the last output beat is taken. The controller then runs a
fixed schedule:

.. list-table::
   :header-rows: 1

   * - Cycle after the last input handshake
     - Action
   * - 1
     - the last beat is written into the array
   * - 2
     - DPEs form S, X, Y and the VPEs load the identity
   * - 3 to R + 2
     - K steps of 24 cycles, ``R = 24 K``
   * - R + 3
     - final conversion of the diagonal
   * - R + 4
     - the first output beat is registered
   * - R + 5
     - ``jac_order_valid`` is high with beat 0

Within a step of 24 cycles the DPEs iterate in cycles 0 to 21 and register
each sign at the end of the cycle, the OPEs and VPEs apply sign i in cycle i
(1 to 22), the DPEs convert in cycle 22, and every element exchanges in
cycle 23. The output holds one registered beat. A new beat is registered in
the cycle its predecessor is taken, so with ``order_jac_ready`` high the N
beats go out in N consecutive cycles. ``jac_ctx_ready`` rises in the cycle
after the last output handshake. A job therefore occupies the array for
``B_in + R + N + 4`` cycles plus any wait for input beats and any output
backpressure: 2,917 cycles at N = 16 and 8 sweeps, against a limit of 2,920.
The bound checker asserts that the cycles from the last input handshake to
the last output handshake, not counting cycles with ``jac_order_valid`` high
and ``order_jac_ready`` low, never exceed ``R + N + 4`` at the job's sweep
count.

Reset and abort
---------------

Reset clears the controller and the output valid. ``jac_ctx_ready`` is low
during reset and in the first cycle after it, and high from the second. The array registers are not reset, because every job
loads all of them before use. ``sched_all_abort`` drops the job in any state,
including a beat taken in the abort cycle: in the next cycle
``jac_order_valid`` is low and ``jac_ctx_ready`` is high, and the next beat
taken is beat 0 of a new job.

Checks and proof
----------------

The bound checker ``sdw_jac_chk`` checks both handshakes, the beat and
column numbering, that no input is taken while a job runs, that both
handshakes are low in reset, and the completion bound of the Cycle behaviour
section as concurrent SVA. ``formal/jac`` proves the same bound for the
controller at N = 4 with SymbiYosys by k-induction (smtbmc with yices,
induction depth 8). The proof is unbounded. It covers every sweep count the
bank can hold, aborts and resets at any cycle and any output backpressure,
and it uses helper assertions that tie the busy count to the controller's
state, step and phase.

Run it from ``formal/jac`` with ``sby -f jac_ctrl.sby -d <work folder> prove``.

Padded matrices
~~~~~~~~~~~~~~~

In smoothing mode the array receives the 9x9 smoothed matrix in rows and
columns 0 to 8, with rows and columns 9 to 15 zero. The array treats it as
any other matrix and needs no change. The unit case ``padded_smooth`` runs
five such matrices built by the cov and rvt models from packets with one to
three coherent paths, and one random 9x9 positive semidefinite matrix. Its
bank 1 has ``smooth`` set and bank 0 has not, and one job runs in bank 0, so
the case also checks the ``smooth`` bit of the output beats both ways. The testbench compares every beat with the bit-true model and
checks the trace, the Frobenius norm and the orthonormality of each job
against the limits above.

Implementation
--------------

Each element was synthesized alone with the stock ASAP7 flow (slang front
end, default ABC mapping, slow corner, 2.5 ns clock, inputs 0.1 ns after the
clock edge) and timed before placement with ideal clocks and no wire load.
The results below are therefore estimates. The broadcast of the signs and
of the shift index, which fans out across the array, is not part of them.

.. list-table::
   :header-rows: 1

   * - Element
     - Cells
     - Area (um^2)
     - Longest path (ns)
   * - DPE (W = 32)
     - 5,896
     - 667
     - 1.19
   * - OPE (W = 32)
     - 6,529
     - 760
     - 1.28
   * - VPE (W = 25)
     - 3,509
     - 394
     - 0.88

From these counts the array is about 120,000 cells at N = 8 and about
450,000 cells at N = 16, most of them in the barrel shifters.

Layout top
----------

``sdw_jac8_top`` runs the array at N = 8 for place and route (file list
``rtl/sdw_jac8.f``). Every port is registered at the boundary by a skid
buffer, and the abort input of the controller is tied off.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``in_valid``, ``in_ready``
     - in, out
     - Handshake of one input beat
   * - ``in_lanes``
     - in
     - eight signed 24-bit entries, order as in the Load section
   * - ``in_sweeps``
     - in
     - sweep count, sampled with the last beat
   * - ``out_valid``, ``out_ready``
     - out, in
     - Handshake of one eigenpair
   * - ``out_col``, ``out_sweeps``, ``out_eigval``, ``out_vec``
     - out
     - position, limited sweep count, eigenvalue and eight eigenvector
       entries

The layout top has no reset synchronizer and leaves reset at the first
rising edge of ``clk`` after ``rst_n`` rises. ``in_ready`` and ``out_valid``
are low while ``rst_n`` is low and up to that edge, and the first input beat
can be taken at the edge after it.
