Context store ordering models
=============================

The context store is a memory whose jobs read a context, merge into it and
write it back, with the next job's lookup and read overlapping the current
job's write-back. Its ordering rules are model-checked with two Murphi
models in ``formal/murphi``, run by ``make model`` (``formal/murphi/run.sh``).
The script generates each model with rumur, compiles it with
``cc -O2 -mcx16``, runs it with two threads and a limit of 300 seconds, and
fails on a violated property, an unhit cover, a compile error or a model that
does not finish. It is not part of CI.

Both models use the smallest store at which requests collide: one set of two
ways and three tags. A matrix is two groups, so a context can be seen half
written. Data is a ghost value per copy (the tag whose matrix it is and
whether it is that tag's latest merge), so every copy in the RAM, in the read
data and in the merge buffer can be checked.

Models
------

.. list-table::
   :header-rows: 1

   * - Model
     - Scope
     - States
     - Time (two threads, loaded 8-core host)
   * - ``ctx_jobs.m``
     - job-level rules: lookup, pin, read, merge, write-back, abort, epoch
       wrap and wrap sweep as atomic steps in any order the rules allow, with
       three job slots and the job table receiving every event
     - 2.3 million
     - 60 to 110 s
   * - ``ctx_pipe.m``
     - the unit cycle by cycle: input buffer, compare, commit, matrix read,
       wait for the merge buffer, merge and a three-beat write-back, with
       jac's ready, abort, and the victim's age and the solve decision as
       free inputs of every cycle
     - 5.5 million
     - 130 to 140 s

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
     - Models
   * - A merge reads a matrix of its own tag that holds the latest merge of
       that tag (never an unwritten, evicted or aborted tag's matrix)
     - assertion at the merge
     - both
   * - A pinned way is never chosen as a victim, and two jobs that own one
       way have the same tag
     - assertion, invariant
     - both
   * - A valid way that is not pinned holds its tag's latest matrix
     - invariant
     - both
   * - The job table receives a lookup event only for an open job and a
       written event only after its lookup
     - error on an unexpected event
     - ``ctx_jobs.m``
   * - Written events come in lookup order
     - assertion
     - ``ctx_pipe.m``
   * - A lookup never finds every way of its set pinned
     - invariant
     - ``ctx_pipe.m``
   * - Forwarding replaces a read taken before the last write-back of the
       context
     - cover (must be hit)
     - ``ctx_pipe.m``
   * - No deadlock
     - rumur stuttering check
     - both

Decisions
---------

These rules of the specification were settled with the models.

- A job is looked up only after the job two ahead of it has completed
  write-back. The first version of ``ctx_jobs.m`` let three jobs look up
  and read before any write-back. Tags A, B, A then failed: the second A
  read its context before the first A was written back, and forwarding from
  the one merge buffer, which held B by then, could not help. The unit keeps
  this rule by freeing its input buffer only after the merge has read it.
- With that rule at most one other job is pinned when a lookup commits, so a
  set of four ways is never fully pinned. The wait for a pinned set stays in
  the unit as a guard, and the pipeline model proves it is never taken.
- The merge buffer stays valid for forwarding when a job whose merge has
  completed is dropped by an abort before its write-back starts. Its context
  is invalidated, so no later job can hit it before another merge replaces
  the buffer.
- A write-back has started once beat 0 has advanced. A beat that advances in
  the abort cycle itself does not count.
- The matrix read waits for a cycle in which write-back writes no word, and a
  lookup commit is held in the cycle of the written event, a wrap sweep, a
  registered epoch wrap or an abort. The models take the wrap and the sweep
  as steps between clock edges, which is what holding the commit gives.

Counterexamples and tests
-------------------------

Each fault that a model found, or that was put in to check that the models
catch it, has a unit test case that fails on it.

.. list-table::
   :header-rows: 1

   * - Fault
     - Model result
     - Unit test case
   * - Third job looked up before the write-back of the job two ahead
     - ``ctx_jobs.m``: merge read an unwritten matrix (tags A, B, A)
     - ``two_tags_one_set``, ``random_stream``
   * - No forwarding from the merge buffer
     - both: merge read an unwritten or stale matrix
     - ``same_tag_back_to_back``, ``random_stream``
   * - Abort leaves a pinned way valid
     - both: a valid way at rest holds another tag's matrix
     - ``abort_lookup``, ``abort_merge``

What the models leave out
-------------------------

- Epoch values. The epoch compare and the age test are folded into a free
  "old" flag per way, so the late-job rule after an epoch wrap is not
  checked. The wrap itself is checked as a clear of every valid bit.
- The merge arithmetic, counts, exponents and the scale sum. Data is only
  the ghost tag and freshness.
- More than one set, and LRU with four ways. With two ways the LRU order is
  one bit.
- The 17 input beats (one step), the diagonal pass, the trace and the scale
  divider (the merge is one step in ``ctx_pipe.m``), and the 17 write-back
  beats (three, of which two write).
- The microsecond timer of the wrap sweep. A sweep may happen at any step.
- The RAM wrapper holding its read data across writes to other words is
  assumed, not modelled.
