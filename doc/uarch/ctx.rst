Context store (sdw_ctx)
=======================

The context store keeps a forgetting-factor average of the real matrix of
each tag. It holds 256 contexts in 64 sets of four ways. A job that reaches
ctx is looked up, its context is read, the packet matrix is merged into it,
and the result is written back to the store and, for a solve job, streamed to
jac. Every number in this document is exact: the bit-true model and the RTL
are both written from it.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Shape
     - Contents
   * - tag RAM
     - two ``sdw_ram_sp`` of 64 x 256, word address = set
     - one tag word per way, ways 0 and 1 in the first RAM, ways 2 and 3 in
       the second
   * - matrix RAM
     - fourteen ``sdw_ram_sp`` of 256 x 256, word address = context index
     - group g holds entries 10g to 10g+9, group 13 also the exponent and the
       scale sum
   * - valid, used
     - flops, 256 each, reset 0
     - context is valid; context was looked up since the last wrap sweep
   * - LRU rank
     - flops, 64 x 4 x 2 bits, reset rank(w) = w
     - rank 0 is the most recently used way of the set

The context index is 4 * set + way. Way w of a set sits in tag RAM w / 2 at
bits 128 * (w mod 2) and up.

.. list-table:: Tag word (112 bits, unused bits of the RAM word are 0)
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - timestamp of the last packet, microseconds
   * - 47:32
     - ``count``, effective snapshot count, unsigned with 8 fraction bits
   * - 63:48
     - epoch
   * - 111:64
     - 48-bit device address

.. list-table:: Matrix word of group g (g = 0 to 13)
   :header-rows: 1

   * - Bits
     - Field
   * - 24i+23:24i, i = 0 to 9
     - entry 10g + i, 24-bit signed (entries past 135 are 0)
   * - 187:144 (group 13 only)
     - ``zsum``, scale sum, 44-bit unsigned
   * - 207:192 (group 13 only)
     - ``smin``, lowest channel scale of the context, Q2.14
   * - 223:208 (group 13 only)
     - ``smax``, highest channel scale of the context, Q2.14
   * - 247:240 (group 13 only)
     - exponent, 8-bit signed

Entries are numbered as on the matrix beats: entry k of the upper triangle is
(i, j) with k = 16i - i(i-1)/2 + (j - i). The diagonal entries are
d(i) = 16i - i(i-1)/2, that is 0, 16, 31, 45, 58, 70, 81, 91, 100, 108, 115,
121, 126, 130, 133 and 135. Every unused bit of a matrix word is written 0.

The store relies on the RAM wrapper holding its read data until the next read
of the same RAM. Writes in between do not change it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``rvt_ctx_valid``, ``ctx_rvt_ready``, ``rvt_ctx_beat``
     - in, out, in
     - ``sdw_mat_beat_t``
     - packet matrix P, 17 beats, exponent ``e_P`` and ``n_snap`` (taken from
       beat 0)
   * - ``sched_all_desc``
     - in
     - ``sdw_job_desc_t [N_JOBS]``
     - address, timestamp, channel, bank, epoch and ``param`` of the job,
       indexed by ``tag.slot``
   * - ``cfg_all_tab``
     - in
     - ``sdw_bank_tab_t [N_BANKS]``
     - ``scale[channel]`` of the job's bank
   * - ``cfg_ctx_epoch_wrap``
     - in
     - bit
     - the epoch counter wrapped
   * - ``cfg_ctx_epoch_zero``
     - in
     - bit
     - epoch 0 is active after a wrap
   * - ``ctx_jac_valid``, ``jac_ctx_ready``, ``ctx_jac_beat``
     - out, in, out
     - ``sdw_jac_in_t``
     - merged matrix of a solve job, 17 beats
   * - ``ctx_sched_evt_valid``, ``ctx_sched_evt``
     - out
     - ``sdw_ctx_evt_t``
     - lookup and written events
   * - ``sched_all_abort``
     - in
     - bit
     - abort pulse

The module parameters ``TICK_CYCLES`` (default 400) and ``SWEEP_LOG2``
(default 30) set the wrap sweep described below. ``MATRIX_N`` (default
``N_ELEM``, 16) sets the side of the stored matrix, which must be a power of
two from 2 to 16. The entry count, the input and write-back beats, the RAM
groups, the diagonal issue steps and the trace tree follow from it, and the
ports keep their widths. The product uses the default. The SymbiYosys proof
also runs at ``MATRIX_N`` = 4, with ten entries in two beats and two RAM
groups (:doc:`../ctx_ordering`).

Job flow
--------

A job passes through input, lookup, read, merge and write-back. Two jobs can
be in the unit at once. The front job owns the input buffer, and the back job
owns the merge buffer.

1. Input. ``ctx_rvt_ready`` is high while the input buffer is free or
   filling, and low in reset. The 17 beats of a job are stored, and the
   diagonal sum ``trace_p`` of the buffer is formed by a registered adder
   tree.
2. Lookup starts the cycle after the last beat is accepted. It reads the tag
   word of the set, compares the four ways and, at its commit edge, writes
   the tag word of the chosen way, updates valid, used and LRU, pins the
   context and emits the lookup event.
3. Read. After the commit the fourteen matrix words of the context are read
   in one cycle, in a cycle in which write-back writes no matrix word.
4. Merge starts when the read is done and the merge buffer is free, that is
   when the previous job's write-back has completed. The merge reads the
   input buffer and the old context, writes the merged matrix into the merge
   buffer and frees the input buffer, so the next job's input and lookup
   overlap this job's merge and write-back. The scale quotient follows the
   merge.
5. Write-back streams the merge buffer once, beat b = 0 to 16. A beat
   advances when jac takes it (solve job) or in every cycle (accumulate-only
   job). In the cycle beat b advances, every matrix word whose last entry is
   in beat b is written: group g at beat floor((10g + 9) / 8), group 13 at
   beat 16, so beats 0, 5, 10 and 15 write nothing. After beat 16 the
   context is unpinned and the written event is emitted.

The lookup event is emitted in the cycle after the commit edge, and the
written event in the cycle after the edge at which beat 16 advances. A lookup
commit is held in a cycle in which write-back is at beat 16, so the two
events never meet. It is also held while its victim is pinned (see Lookup),
in the cycle of a wrap sweep, in the cycle after ``cfg_ctx_epoch_wrap`` and
in an abort cycle.

The input buffer is freed only after the merge has read it, so a job is
looked up only after the job two ahead of it has completed write-back. At
most two jobs are then between lookup and the end of write-back, and the one
merge buffer is enough to forward for both. The job-level ordering model
shows that a third job looked up earlier could read a context before the
write-back of the job two ahead and merge stale data.

Lookup
------

The set is the XOR of the eight 6-bit slices of the address,
set = a[5:0] ^ a[11:6] ^ ... ^ a[47:42].

A way matches when it is valid at the commit edge and its address equals the
job's. A matching way is always chosen. Otherwise the victim is the first of
these that exists, over all four ways:

1. the lowest-numbered invalid way;
2. the lowest-numbered stale way;
3. the least recently used way (LRU rank 3).

A way is stale when its epoch differs from the job's or its age exceeds
``param.age_limit``. The age is the job timestamp minus the stored timestamp,
modulo 2^32, compared unsigned.

Pins play no part in the choice, so the victim depends only on the lookups
made before it and never on how far an earlier job has got. When the victim
is pinned by the job in merge or write-back, the lookup holds its commit and
re-evaluates every cycle. It commits in the cycle after the written event of
that job. A hit never waits, even on a pinned way, because the merge then
forwards from the merge buffer.

The wait cannot deadlock. The input buffer is freed only after the back
job's merge has read it, so while a lookup is evaluated the only other job
between lookup and the end of write-back is the back job, and only its pin
can hold the commit. The back job's merge, scale divider and write-back use
nothing of the front job. Its beats advance in every cycle for an
accumulate-only job and when jac takes them for a solve job, and jac drains
its input without waiting for any younger job in ctx. The write-back
therefore completes and the wait ends. The front job's merge could not have
started before that write-back anyway, so a wait delays the job by about two
cycles (the matrix read and the merge start) and does not reduce the
throughput of the store.

The job merges (h = 1) when a way matches, its epoch equals the job's and its
age is at most ``param.age_limit``. Otherwise it restarts (h = 0).

With k = ``param.forget_shift`` and n = ``n_snap``::

   count' = h ? min(count - (count >> k) + 256 n, 65535) : 256 n
   solve  = (count' >= param.min_count) and not param.force_acc

At the commit edge:

- the chosen way's tag word becomes {address, job epoch, count', job
  timestamp}, written into its tag RAM together with the other way read at
  lookup;
- its valid bit is set, and with a wrap due at this lookup (below) every
  other valid bit is cleared;
- its used bit is set;
- its LRU rank becomes 0, and every way of the set with a lower rank than it
  had moves up by one;
- the context is pinned;
- the lookup event is emitted: ``kind = CTX_EVT_LOOKUP``, ``restart = !h``,
  ``solve_job = solve``, ``count = count'`` and ``index`` the context index
  of the chosen way (4 * set + way).

Merge arithmetic
----------------

Let p(k) be the packet entries, c(k) the context entries, e_C the context
exponent, zsum_C its scale sum, s the job's channel scale
(``cfg_all_tab[bank].scale[channel]``, Q2.14) and G = 4 guard bits. Shifts
``>>`` are arithmetic, so they round toward minus infinity. Values before the
final saturation are exact integers.

Packet scale term::

   trace_p = sum over i of p(d(i))            (signed)
   z_p     = max(trace_p, 0) * s              (unsigned, below 2^43)

Alignment::

   E   = h ? max(e_C, e_P) : e_P
   dC  = min(E - e_C, 31)
   dP  = min(E - e_P, 31)

Every entry k, and the scale sum with x = zsum_C and y = z_p::

   x'   = x * 2^G
   a    = h ? x' - (x' >> k) : 0
   sum  = (a >> dC) + ((y * 2^G) >> dP)

with x = c(k) and y = p(k) for the entries. The largest diagonal sum sets the
shift::

   D  = max over i of sum(d(i))
   t  = D > 0 ? L - 21 : G          (L: bit index of the leading one of D)
   norm(v) = t > 0 ? (v + 2^(t-1)) >> t : v * 2^(-t)

The merged entries are ``m(k) = norm(sum(k))`` saturated to the 24-bit signed
range, the new scale sum is ``norm(sum)`` of the scale sum saturated to
[0, 2^44 - 1], and the new exponent is E' = E - G + t saturated to the 8-bit
signed range. t lies between -21 and 7. The diagonal is merged first, so t is
known before the first entry is written.

Scale
-----

The scale sum is the trace-weighted sum of the channel scales of the packets
in the context, in the context's exponent with 14 fraction bits. With
``trace_m = sum over i of m(d(i))`` the scale sent with a job is::

   scale = trace_m > 0 ? min((floor(2 * zsum' / trace_m) + 1) >> 1, 65535) : s

that is zsum' / trace_m rounded half up. One restoring divider produces the
17 bits of floor(2 * zsum' / trace_m) one a cycle, after the merge, and a
quotient of 2^17 or more saturates. Every job runs the divider, which takes
19 cycles.

The context also keeps the range of the channel scales it holds. A restart
sets ``smin' = smax' = s``, and a merge sets ``smin' = min(smin_C, s)`` and
``smax' = max(smax_C, s)``. A job carries ``spread = smax' - smin'``
(unsigned, Q2.14) to order, which limits the source count with it (order
unit specification, section Source count).

Steer uses the merged scale in place of the job's channel scale, because a
context mixes packets from several channels. For a source at 60 degrees
elevation, a context settled at 2402 MHz and one packet at 2480 MHz merged with
``FORGET_SHIFT`` = 3, a noise-free MUSIC search over the merged matrix finds
60.0 degrees with the merged scale and 57.4 degrees with the scale of
2480 MHz.

Output beats and events
-----------------------

Beat b of a solve job carries entries m(8b) to m(8b+7) in lanes 0 to 7 and
the job's tag, ``beat = b``, ``last = (b == 16)``, ``exponent = E'``,
``count = count'``, ``scale`` and ``spread``. ``ctx_jac_valid`` stays high with a stable
beat until jac takes it.

The written event follows the last write-back beat. It carries
``kind = CTX_EVT_WRITTEN`` and the same ``restart``, ``solve_job`` and
``count`` as the job's lookup event, with ``index`` 0. The job table keeps
the index of the lookup event for track, which updates the track of that
context slot. Every job that completes write-back gets
both events, lookup first. Between jobs the events are ordered per kind
only: the lookup event of job n+1 can come before the written event of
job n.

Same-tag forwarding and pinning
-------------------------------

The next job's lookup and read can happen while the back job is still in
merge or write-back. The merge buffer always holds the latest matrix of the
context it was last merged for, marked by ``wbuf_ctx`` and ``wbuf_valid``,
and the store may lag it until write-back ends. Two rules keep the data
right:

- Forwarding. A merging job whose context equals ``wbuf_ctx`` while
  ``wbuf_valid`` is set reads the old context (entries, exponent, scale
  sum, ``smin`` and ``smax``) from the merge buffer instead of the RAM read
  data. The merge
  updates the buffer in place, reading every entry before it is written.
- Pinning. A context is pinned from its lookup commit until its write-back
  completes, and a lookup never commits on a pinned way that it does not
  match. A matching way may be pinned.

``wbuf_valid`` is set when a merge completes and cleared when a merge starts
or is dropped.

Abort
-----

On ``sched_all_abort``:

- a write-back that has started (beat 0 advanced before the abort cycle)
  finishes at one beat a cycle with ``ctx_jac_valid`` low, writes its words,
  unpins its context and emits its written event, at most 17 cycles after
  the abort;
- every context pinned by a job whose write-back has not started has its
  valid bit cleared, so the tag's next packet restarts, and the job is
  dropped, which releases its pin at the abort edge;
- a lookup that has not reached its commit edge, including one that waits on
  a pinned victim, a merge, the scale divider and the input buffer are
  dropped, and ``wbuf_valid`` is cleared if a merge was in progress;
- a lookup commit in the abort cycle does not take place.

No pin therefore survives an abort by more than 17 cycles, and a later
lookup never waits on a write-back that will not come. The store is
otherwise unchanged.

A job's lookup has been made when its commit edge came before the abort
cycle. Its lookup event is then emitted at the latest in the abort cycle, and
sched takes it, because sched marks its jobs aborted only at the end of that
cycle. The ``CTX_LOOKUP`` bit of an ABORTED record is therefore set exactly
for the jobs whose lookup committed, and the model replays those lookups
together with the victims they evicted.

Epoch wrap
----------

``cfg_ctx_epoch_wrap`` is registered into ``wrap_q``, which sets
``wrap_pending``. The clear of the valid bits is not made then but at the
lookup of the first job granted after the flip, so its place in the lookup
order does not depend on timing. At the flip to epoch 0 only jobs of epoch
0xFFFF are in flight, and while ``cfg_ctx_epoch_zero`` is high a job of epoch
0xFFFF was granted before the flip. Such a job looks up in the store as it was
and leaves ``wrap_pending`` set. Every other job is granted after the flip. When
its lookup reaches the commit stage with ``wrap_pending`` set, the set's
valid bits are taken as all clear for the hit and victim choice, so the job
restarts in way 0, or waits while way 0 is pinned by a write-back. At its
commit edge every valid bit is cleared except that of the chosen way, and
``wrap_pending`` is cleared.

A second wrap that finds ``wrap_pending`` still set clears every valid bit at
once. By then every job of the first wrap's old epoch has retired, because a
bank must be FREE to be loaded and committed again, and no job granted after
the first wrap has looked up. A lookup does not commit in the ``wrap_q``
cycle.

The order of the clear against the lookups, pins and forwarding is
model-checked with one abort per run (see Context store ordering models).

Wrap sweep
----------

A prescaler counts ``TICK_CYCLES`` clock cycles to a microsecond tick, and a
``SWEEP_LOG2``-bit counter counts ticks. In the cycle the counter wraps,
every way that is valid, not pinned and has its used bit clear is
invalidated, and then every used bit is cleared. Both counters reset to 0.

A context that is not looked up for two sweep periods (2^31 microseconds at
the default) is therefore invalid, so any context that merges is younger than
2^31 microseconds and its age modulo 2^32 is its true age. ``AGE_LIMIT`` has
30 bits, so a context whose true age is within it is never removed by a
sweep.

Unit testbench vectors
----------------------

The testbench instantiates the unit with ``TICK_CYCLES = 4`` and
``SWEEP_LOG2 = 16``. Job j uses table slot j mod 4 and sequence bits
j mod 16. The seed sets the input gaps and the jac backpressure. Case
``victim_timing`` draws its jobs from the case name alone, so each of its
seeds runs the same jobs, with other timing, against the same expected files.
A case directory holds:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``desc.hex``
     - one ``sdw_job_desc_t`` per job
   * - ``tab.hex``
     - ``sdw_bank_tab_t`` of bank 0, then bank 1
   * - ``rvt_ctx.hex``
     - 17 ``sdw_mat_beat_t`` per job
   * - ``ctx_jac.hex``
     - 17 ``sdw_jac_in_t`` per solve job whose write-back starts
   * - ``evt_lookup.hex``, ``evt_written.hex``
     - ``sdw_ctx_evt_t`` of every lookup and written event, in order
   * - ``ctx_writes.hex``
     - every context write-back of the model in order, as the top-level
       testbench reads it, in a case with no reset
   * - ``script.txt``
     - the commands below, one a line

.. list-table::
   :header-rows: 1

   * - Command
     - Action
   * - ``ctx_writes N``
     - arm the write-back monitor with the N write-backs of ``ctx_writes.hex``
   * - ``job J``
     - queue job J for driving (jobs are driven in order, with random gaps)
   * - ``wait_beats J K``
     - wait until K beats of job J have been accepted
   * - ``wait_lookup J``, ``wait_jac J``, ``wait_written J``
     - wait for job J's lookup event, first accepted jac beat, written event
   * - ``abort``
     - pulse ``sched_all_abort`` for one cycle and drop the queued jobs
   * - ``abort_commit J``, ``abort_event J``
     - ``abort`` in the cycle of job J's lookup commit (the lookup is not
       made) or of its lookup event (the lookup is made)
   * - ``gaps N``
     - from here on leave 0 to N idle cycles, drawn from the seed, before
       half of the jobs
   * - ``cycles N``
     - wait N cycles
   * - ``jac_hold``, ``jac_free``
     - hold ``jac_ctx_ready`` low; return it to random backpressure
   * - ``wrap``
     - pulse ``cfg_ctx_epoch_wrap`` for one cycle
   * - ``reset``
     - hold ``rst_n`` low for three cycles and drop the queued jobs
   * - ``idle``
     - wait until every queued job is finished
   * - ``sweep_idle``
     - ``idle``, then 2^(SWEEP_LOG2+1) x TICK_CYCLES + 16 cycles

``abort``, ``reset``, ``wrap`` and ``sweep_idle`` are only placed where the state of
every job is known to the model: after ``idle``, after ``wait_beats`` (the job
is in input, the previous one written), after ``wait_lookup`` of a job whose
predecessor is written or is held before its first jac beat by ``jac_hold``,
or after ``wait_jac``. ``abort_commit J`` and ``abort_event J`` follow
``idle`` and ``job J``. An abort may also follow ``wait_beats J 17`` and
``cycles`` when job J's lookup waits on a job held by ``jac_hold``. Such a
lookup waits until ``jac_free``, and the vector writer refuses a script that
waits for it before then. A case outside ``sweep_idle`` lasts less than one
sweep period. After ``sweep_idle`` the store is empty. After an abort or a reset
the last partly driven job is not driven further, and the expected jac beats
of a stream cut by it are skipped.

Reset
-----

``rst_n`` clears every valid and used bit, the LRU ranks, ``wrap_pending``,
the sweep timer, the merge buffer's valid flag and every job in the unit,
including a write-back in progress, which emits no written event. The RAMs
keep their contents, but with no valid bit set the next job of every tag
restarts. ``ctx_rvt_ready`` is low in reset and in the first cycle after it.
