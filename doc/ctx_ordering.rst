Context store ordering models
=============================

The context store is a memory whose jobs read a context, merge into it and
write it back, with the next job's lookup and read overlapping the current
job's write-back. Its ordering rules are model-checked with three Murphi
models in ``formal/murphi``, run by ``make model`` (``formal/murphi/run.sh``).
``ctx_wrap`` is ``ctx_pipe.m`` with ``ORDERED_WRAP`` defined, and the script
selects each variant with the C preprocessor. It generates each model with
rumur, compiles it with
``cc -O2 -mcx16``, runs it with two threads and a limit of 300 seconds, and
fails on a violated property, an unhit cover, a compile error or a model that
does not finish. It is not part of CI. Its build goes to ``build/murphi``,
and a whole run, generation and compilation included, took 279 and 282 s on
the shared host.

Every model uses the smallest store at which requests collide: one set of two
ways and three tags. Each run allows at most two aborts (``NABORTS``), one in
``ctx_wrap``, so the liveness property has to hold once no abort is left.
Without the limit an abort could always clear a waiting lookup, and the
property would prove nothing. A matrix is two groups, so a context can be
seen half written. Data is a ghost value per copy (the tag whose matrix it is
and whether it is that tag's latest merge), so every copy in the RAM, in the
read data and in the merge buffer can be checked. ``ctx_wrap`` also counts,
per way, the flips since its context was stored, because the free "old" flags
that stand for the epoch compare cannot show a merge across the wrap of the
epoch.

The job ids of ``ctx_pipe.m`` and ``ctx_wrap`` are renumbered at every clock
edge so that the next id is 0. Ids are only copied and compared, so runs that
differ by a rotation of the ids are one run. The renumbering cut
``ctx_pipe.m`` from 8.0 to 2.7 million states.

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
     - 2.7 million
     - 110 to 139 s
   * - ``ctx_pipe.m``
     - the unit cycle by cycle: input buffer, compare, commit, matrix read,
       wait for the merge buffer, merge and a three-beat write-back, with
       jac's ready, abort, and the victim's age and the solve decision as
       free inputs of every cycle
     - 2.7 million
     - 52 to 64 s
   * - ``ctx_wrap`` (``ctx_pipe.m`` with ``ORDERED_WRAP``)
     - the pipeline model with the epoch wrap ordered against the lookups as the
       unit orders it, and one abort
     - 3.6 million
     - 84 to 90 s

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
     - all
   * - Two jobs that own one way have the same tag
     - invariant
     - all
   * - A lookup waits only on the pin of the job just ahead of it, which is
       in merge or write-back
     - invariant
     - all
   * - Every lookup is made, or every waiting lookup commits, from any state
       reached with no abort left
     - rumur liveness
     - all
   * - A lookup waits on a pinned victim
     - cover (must be hit)
     - all
   * - A valid way that is not pinned holds its tag's latest matrix
     - invariant
     - all
   * - The job table receives a lookup event only for an open job and a
       written event only after its lookup
     - error on an unexpected event
     - ``ctx_jobs.m``
   * - Written events come in lookup order
     - assertion
     - ``ctx_pipe.m``, ``ctx_wrap``
   * - Forwarding replaces a read taken before the last write-back of the
       context
     - cover (must be hit)
     - ``ctx_pipe.m``, ``ctx_wrap``
   * - A lookup hits only a context stored by a job granted between the same
       two flips as its own
     - assertion at the commit
     - ``ctx_wrap``
   * - The clear stays pending while jobs granted before the flip can still
       come
     - invariant
     - ``ctx_wrap``
   * - A job granted before the flip hits after the wrap
     - cover (must be hit)
     - ``ctx_wrap``
   * - The first job granted after the flip waits on way 0
     - cover (must be hit)
     - ``ctx_wrap``
   * - No deadlock
     - rumur stuttering check
     - all

Decisions
---------

These rules of the specification were settled with the models.

- A job is looked up only after the job two ahead of it has completed
  write-back. The first version of ``ctx_jobs.m`` let three jobs look up
  and read before any write-back. Tags A, B, A then failed: the second A
  read its context before the first A was written back, and forwarding from
  the one merge buffer, which held B by then, could not help. The unit keeps
  this rule by freeing its input buffer only after the merge has read it.
- The victim is chosen over every way of the set with the pins left out, so
  that the choice depends only on the order of lookups. A lookup whose
  victim is pinned waits for that write-back. With the rule above at most
  one other job is pinned when a lookup is evaluated, and every model shows
  that the wait is only ever on that job and always ends.
- An abort clears the valid bit of every context pinned by a job whose
  write-back has not started and drops that job, which releases its pin. A
  pin that outlived the abort would make the next miss in the set wait for a
  write-back that never comes.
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
catch it, has a unit test case that fails on it. The four faults of the
epoch wrap were each put into a copy of ``ctx_wrap`` and, as the matching
change of ``sdw_ctx_lookup``, into a copy of the RTL, on which every ctx case
of ``dv/tests.list`` was run. The other ctx cases passed on each copy.

.. list-table::
   :header-rows: 1

   * - Fault
     - Model result
     - Unit test case
   * - Third job looked up before the write-back of the job two ahead
     - ``ctx_jobs.m``: merge read an unwritten matrix (tags A, B, A)
     - ``two_tags_one_set``, ``random_stream``
   * - No forwarding from the merge buffer
     - ``ctx_jobs.m`` and ``ctx_pipe.m``: merge read an unwritten or stale
       matrix
     - ``same_tag_back_to_back``, ``random_stream``
   * - Abort leaves a pinned way valid
     - ``ctx_jobs.m`` and ``ctx_pipe.m``: a valid way at rest holds another
       tag's matrix
     - ``abort_lookup``, ``abort_merge``
   * - Abort keeps the pin of a job cut between lookup and write-back
     - ``ctx_jobs.m``: invariant "a lookup waits only on the job just ahead"
       fails after 51 states, and with that invariant taken out the deadlock
       check fails after 6,709 states
     - ``abort_then_miss``, ``abort_waiting_lookup``
   * - The first job granted after the flip does not clear the other ways at
       its commit
     - ``ctx_wrap``: invariant "a valid way at rest holds its tag's latest
       matrix" fails (a job granted after the flip restarts its tag in way 0
       while the tag's old context stays valid in way 1)
     - ``epoch_wrap``, ``wrap_late_jobs``, ``wrap_pinned_victim``,
       ``wrap_then_commits``, ``wrap_abort_before_lookup``
   * - A second wrap with the first pending does not clear
     - ``ctx_wrap``: assertion "a lookup hit a context stored across a
       flip" fails
     - ``wrap_then_commits``
   * - Jobs granted before the flip take the clear as well
     - ``ctx_wrap``: invariant "the clear stays pending while jobs granted
       before the flip can come" fails after 50 states, and with that
       invariant taken out a job granted after the flip hits the context
       stored by a job granted before it
     - ``epoch_wrap``, ``wrap_late_jobs``, ``wrap_pinned_victim``,
       ``wrap_then_commits``, ``wrap_abort_before_lookup``
   * - The first commit after the wrap ends the pending clear, whichever job
       makes it
     - ``ctx_wrap``: the same invariant fails after 50 states, and with it
       taken out the same hit follows
     - ``epoch_wrap``, ``wrap_late_jobs``, ``wrap_pinned_victim``,
       ``wrap_then_commits``, ``wrap_abort_before_lookup``

What the models leave out
-------------------------

- Epoch values. The epoch compare and the age test are folded into a free
  "old" flag per way.
- The ordered epoch wrap in ``ctx_jobs.m`` and ``ctx_pipe.m``. These two
  take a wrap as a clear of every valid bit at once, at any step.
  ``ctx_wrap`` makes the clear as the RTL does. The wrap sets a pending
  clear, and every job at the input at the wrap, and any later one up to the
  first that is not, is taken as granted before the flip. A job granted after
  the flip takes every way as invalid and clears the others at its commit,
  and a second wrap with the first pending clears at once. Note that the
  model lets a wrap follow another at once, although 65,536 commits lie
  between two wraps in the unit.
- The second abort in ``ctx_wrap``. One abort is enough to drop a job
  granted after the flip before its lookup, which leaves the clear pending,
  and the liveness property is still checked once no abort is left. Two
  aborts in one run with a pending clear are not checked. A copy of
  ``ctx_pipe.m`` with the ordered wrap and two aborts explored 21.6 million
  states in 701 s with two threads before the ids were renumbered, and 7.3
  million in 235 s after. That is close to the 300 s limit of ``make model``,
  so a run on a busier host could fail by time-out.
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

SymbiYosys proof
----------------

The RTL itself is checked by a SymbiYosys proof in ``formal/ctx``
(``ctx.sby``), which CI runs through ``formal/run.sh`` with the other proofs.
The proof top ``sdw_ctx_formal`` instantiates the whole ``sdw_ctx`` as written,
with 64 sets of four ways, ``TICK_CYCLES`` = 2 and ``SWEEP_LOG2`` = 5, so a wrap
sweep comes every 64 cycles. The matrix is set by the parameter ``MATRIX_N``.
The main tasks use a 4 by 4 matrix, whose ten entries take two input beats,
one diagonal issue step, two trace levels and two RAM groups, both written in
the last of two write-back beats. A job then spends two cycles on input, five
on lookup and about 40 on merge and write-back, 19 of them in the scale
divider, so the third job of one tag can reach its merge at step 94. The
``_full`` tasks repeat the proofs at the product's 16 by 16 matrix. The merge
arithmetic, the matrix RAM data and the scale divider do not reach any
property, so Yosys drops them, and only the control logic, the tag RAMs and
the flop tables are left.

Data is abstracted to freshness flags of one watched tag. The tag is a free
input that is held for the whole run, so the proof holds for every tag. The
property module ``sdw_ctx_prop`` marks a copy fresh when it holds the watched
tag's latest merged matrix. The merge buffer becomes fresh when a merge of the
watched tag completes, a matrix word when write-back writes it from a fresh
buffer, and the read data when the matrix read takes fresh words. A completed
merge of the watched tag makes every older copy stale, in the RAM and in the
read data, and an abort during a merge leaves the buffer stale. A merging job
of the watched tag must then take a fresh copy, from the merge buffer when it
forwards and from every word read otherwise. An earlier form of the proof
numbered the lookups with 4-bit stamps and compared the stamps a merge takes
with the tag's previous lookup.

Reductions
~~~~~~~~~~

- Every device address folds to set 0, and it carries a 3-bit tag number, so
  eight tags compete for the four ways of one set. The other sets are never
  addressed. Yosys folds the set index to the constant 0, which reduces
  ``a_write_in_set`` to true.
- Timestamps are 0, so a way is stale only by its epoch. The epoch has two
  free bits per job table slot, bit 15 (the jobs of epoch 0xFFFF at a wrap)
  and bit 0.
- The minimum count is 0, so ``force_acc`` alone decides whether a job
  solves. The channel scales are 0.
- Reset is applied in the first cycle only.
- The two tag RAMs start at 0. Their contents before the first write of a way
  cannot be seen, because every valid bit is reset.
- Input beats, the abort, the epoch wrap, jac's ready and the job table
  fields are free in every cycle.

Tasks and run time
~~~~~~~~~~~~~~~~~~

The proof is split in two. PDR proves the twelve assertions of the table
below marked PDR in seconds, but it did not close the merge ordering at
``MATRIX_N`` = 4, neither with stamps in 15 minutes nor with freshness flags in
6 minutes. The
ordering is proved by k-induction with helper invariants, and the induction
takes the twelve as assumptions (``chformal -assert2assume``). That is sound,
because the PDR task shows that each of them holds in every reachable state.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Checks
     - Run time
   * - ``prove`` (CI)
     - abc pdr, unbounded
     - the twelve assertions marked PDR, at ``MATRIX_N`` = 4
     - 16 s
   * - ``induct`` (CI)
     - smtbmc yices, k-induction at depth 4
     - ``a_merge_reads_latest`` and its 29 helper invariants, at
       ``MATRIX_N`` = 4
     - 4 s
   * - ``prove_full`` (CI)
     - abc pdr, unbounded
     - as ``prove``, at ``MATRIX_N`` = 16
     - 33 s
   * - ``induct_full`` (CI)
     - smtbmc yices, k-induction at depth 4
     - as ``induct``, at ``MATRIX_N`` = 16
     - 7 s
   * - ``cover`` (CI)
     - smtbmc yices, to step 56
     - the four early covers below
     - 37 s
   * - ``cover_deep`` (CI)
     - smtbmc yices, steps 94 to 96 only
     - the two late covers below
     - 23 s
   * - ``bmc`` (by hand)
     - abc bmc3, to step 100
     - every assertion, for the counterexamples of planted faults
     - see Planted faults

The times were taken on the shared 8-core host at a load of about 15, one
task at a time as CI runs them.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Assertion
     - Statement
     - Result
   * - ``a_merge_reads_latest``
     - A merging job of the watched tag takes, in every cycle in which it uses
       the old context, the tag's latest merged matrix, from the merge buffer
       when it forwards and from every word read otherwise.
     - proved (k-induction)
   * - ``a_pinned_same_tag``
     - A lookup that commits to the way pinned by the job in merge or
       write-back has that job's tag.
     - proved (PDR)
   * - ``a_pinned_not_victim``
     - A lookup that commits to the pinned way is a hit.
     - proved (PDR)
   * - ``a_wait_on_pin``
     - A lookup waits only while its victim is the way pinned by the job in
       merge or write-back.
     - proved (PDR)
   * - ``a_wait_ends``
     - In the cycle after a written event no lookup waits.
     - proved (PDR)
   * - ``a_abort_unpins_front``, ``a_abort_unpins_back``
     - After an abort, the front job holds no pin, and neither does a back
       job whose write-back had not started.
     - proved (PDR)
   * - ``a_abort_finish_bound``
     - A write-back that had started at an abort ends, and releases its pin,
       within as many cycles as it has beats.
     - proved (PDR)
   * - ``a_abort_drops_front``, ``a_abort_drops_back``
     - After an abort, the context of a job between lookup and merge, and of a
       job whose write-back had not started, is invalid.
     - proved (PDR)
   * - ``a_read_port_free``
     - The matrix read never meets a write-back write.
     - proved (PDR)
   * - ``a_front_not_evicted``
     - No lookup evicts a valid context pinned by a job whose merge has not
       started.
     - proved (PDR)
   * - ``a_read_in_set``, ``a_write_in_set``
     - The matrix read and the write-back stay in set 0, so the flags cover
       every word.
     - proved (PDR), and reduced to true by Yosys

Every result holds under the reductions above, at both matrix sizes. The
checker ``sdw_ctx_chk`` carries the concurrent form that runs in every unit
test: ``a_pinned_not_victim`` for both pinning assertions,
``a_abort_drops_front``, ``a_abort_drops_back``, ``a_read_port_free``,
``a_wait_on_pin``, ``a_wait_ends`` and ``a_abort_finish_bound`` under the same
names, ``a_abort_unpins_front`` and ``a_abort_unpins_back`` as one-cycle
implications, and ``a_same_tag_forward`` (a merging job whose read was taken
while the write-back of its context was pending forwards) for the forwarding
decision of ``a_merge_reads_latest``. The freshness comparison itself is not
in the checker, and the two set assertions only guard the reduction.
``a_front_not_evicted`` has no concurrent form of its own, because the
checker's ``a_front_not_victim`` forbids a wider event (any commit on a way
pinned by the front job that is not a hit). A separate PDR run, not kept in
``ctx.sby``, proved that the front pin the lookup sees equals
``front_pinned`` and ``front_index_q``, which the checker reads.

Helper invariants
~~~~~~~~~~~~~~~~~

The induction needs the invariants below, each proved in the same run as
``a_merge_reads_latest``. Those that read the tag RAM words or the sequencer
states directly are in ``sdw_ctx_formal``. The others are in
``sdw_ctx_prop``, which keeps a ghost tag per way, written at every commit. The helpers reach into three
submodules, so they have no concurrent form in the checker and do not run in
simulation.

.. list-table::
   :header-rows: 1

   * - Group
     - Invariants
   * - Tag RAM
     - A valid way's stored address has the folded form and the way's ghost
       tag (``a_stored_addr_form``, ``a_stored_tag``). From compare to commit
       the read words equal the stored words (``a_read_word_held``), and the
       match flags equal the address compare of the read words
       (``a_match_read``). A lookup's address has the folded form
       (``a_lookup_addr_form``).
   * - Sequencers
     - The front, lookup and merge sequencers stay in their legal states and
       step ranges (``a_front_state_legal``, ``a_lookup_state_legal``,
       ``a_merge_steps``). The lookup runs exactly while the front job is in
       its lookup state (``a_lookup_with_front``). The front job holds its
       packet exactly while the merge still issues it
       (``a_held_in_merge``, ``a_held_while_issuing``), so no matrix read
       comes while a merge uses the read data (``a_read_after_issue``). The
       property module's merge flag follows the merge sequencer
       (``a_merging_state``), and the merge buffer is invalid during a merge
       and valid after it (``a_buffer_valid_after_merge``).
   * - Ghost tags
     - A hit commits to a way of its own tag (``a_hit_own_way``), and a miss
       outside a wrap finds no valid way of its tag (``a_miss_no_way``). Valid
       ways have distinct tags (``a_ways_unique``). The ways of the front and
       back jobs carry their tags (``a_front_way_tag``, ``a_back_way_tag``) and
       are the only valid ways of those tags, apart from a restarting front job
       (``a_front_unique``, ``a_back_unique``). A merging front job of the back
       job's tag uses the back job's way (``a_front_back_same_way``), and a
       merging front job on the back job's way has its tag
       (``a_forward_same_tag``).
   * - Freshness
     - A valid way of the watched tag with no job in flight on it is fresh
       (``a_ways_fresh``). The merge buffer is fresh exactly when its last
       merge was of the watched tag (``a_buffer_fresh``), and the groups
       written back so far carry its flag (``a_writeback_fresh``). A merging
       front job of the watched tag reads fresh words or waits on the back
       job's write-back of its way (``a_front_read_fresh``), and after the
       read it holds fresh data or the merge buffer will serve it
       (``a_front_wait_fresh``). The back job takes a fresh source for its
       whole issue (``a_back_source_fresh``).

``a_writeback_fresh`` is needed only at the product size, where the groups are
written in different beats. Without it the induction at ``MATRIX_N`` = 16
failed on ``a_front_read_fresh``.

Covers
~~~~~~

Each cover fails its task when it is not reached. The cover tasks assume that
no abort comes and that jac is always ready, which keeps the search short. A
cover reached under these assumptions is reachable without them. The epoch
wrap stays free, and the waiting lookup of ``c_wait`` comes from a wrap, which
makes every way a miss while the first job still holds way 0. ``cover_deep``
checks only steps 94 to 96, a step taken from a simulation of the proof top
with the same inputs.

.. list-table::
   :header-rows: 1

   * - Cover
     - Event
     - Task
     - Step
   * - ``c_wait``
     - a lookup waits on a victim pinned by the job in merge or write-back
     - ``cover``
     - 28
   * - ``c_evict_in_flight``
     - that lookup then evicts the context it waited on, whose merge was in
       flight when the wait began
     - ``cover``
     - 52
   * - ``c_second_merge``
     - the second job in a row of one tag merges
     - ``cover``
     - 53
   * - ``c_forward``
     - a merge takes its context from the merge buffer
     - ``cover``
     - 53
   * - ``c_third_merge``
     - the third job in a row of one tag merges
     - ``cover_deep``
     - 94
   * - ``c_read``
     - a merge takes its context from the RAM (tags A, B, A)
     - ``cover_deep``
     - 94

A sweep every 32 cycles, as the proof used before, invalidates the context of
tag A while tag B's job runs, so the merge from the RAM could then be reached
only with an abort. With a sweep every 64 cycles it is reached without one.

Planted faults
~~~~~~~~~~~~~~

Each fault is a deliberate test bug, put into a copy of the RTL under the
build folder and run against the proof.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - No forwarding (``forward_q`` set to 0)
     - ``induct`` fails on ``a_merge_reads_latest`` and
       ``a_back_source_fresh``, and ``bmc`` finds them failing at step 53,
       the second job of a tag, which read its context before the first
       job's write-back
   * - Abort does not drop the back job's context (``drop_back_valid`` 0)
     - ``prove`` fails on ``a_abort_drops_back`` at step 13
   * - Lookup commits on a pinned victim instead of waiting (``waiting``
       left out of the commit)
     - ``prove`` fails on ``a_pinned_not_victim`` and ``a_pinned_same_tag``
       at step 31

A fourth change, forwarding without the merge buffer's valid flag, was also
tried. ``induct`` then fails, but ``bmc`` found no counterexample in 75
steps. The flag is clear only before the first merge and after an abort
during a merge, and in both cases no later job can merge from the buffer's
way before another merge fills it, because the abort invalidates that way.
The change is therefore probably equivalent, and it is not counted as a
caught fault.

What the proof leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- More than one set, ages and timestamps, counts and the solve threshold.
- The merge data. The flags show which copy a merge takes, not that the
  merge reads every entry of the merge buffer before it overwrites it.
- The RAM wrapper holding its read data across writes, which the RTL relies
  on. The read flags change only at a matrix read, as the simulation model
  of the wrapper does.
- A reset after the first cycle.
- Matrix sizes other than 4 and 16.
- Covers with aborts or with jac not ready. The assertions are proved with
  both free.
