Verification
============

The block is checked against one bit-true transaction model, written in
Python from the specification in this folder (``dv/model``). The model writes
the stimulus and the expected outputs of every test. Floating-point truth for
the angle targets comes from NumPy and SciPy (double-precision MUSIC in
``dv/model/music.py``). Testbenches are SystemVerilog, run in Verilator with
assertions on, and start from random initial state.

Running the tests
-----------------

``make test`` runs the model's self-tests (pytest) and every case in
``dv/tests.list``. A row of that list names a testbench (a unit, or ``top``), a
case of the vector generator and a seed name. The runner turns the seed name
into a number, writes the case's vectors with
``dv/model/gen_vectors.py``, builds each testbench once and runs the cases in
parallel. A case passes when the simulation prints its ``TEST PASSED`` line and
exits cleanly. The list holds 369 cases: 100 top-level cases and 269 unit
cases (ingest 30, drift 32, cov 15, rvt 18, ctx 46, jac 13, the jac layout
top 2, order 13, steer 5, search 43, track 33 and the control plane 19).
Cases listed in
``dv/known_failures.list`` still run. They are
reported as known failures and do not fail the run, and each has a line in
:doc:`known_issues`. CI runs the same cases through ``make coverage``
(Coverage, below).

The runner shares ``--jobs`` between the builds and the cases, so that no
more than that many processes run at once. Builds start first, slowest first,
and the cases of the slowest testbenches run before the others. The top-level
build compiles on half of the jobs. Code that runs once at start-up is
compiled without optimization, and the rest with ``-O1``.

Unit testbenches
----------------

Each unit testbench in ``dv/unit/<unit>`` reads stream files with one payload
a line (the packed struct of ``sdw_pkg`` in hex, most significant bit first),
drives the inputs with random valid gaps and the outputs with random ready
backpressure, and compares every output beat bit for bit. A cycle watchdog
fails a test that stops making progress. The files are read through the
shared package ``dv/common/sdw_tb_pkg.sv``, which fails the test on a missing
file, an unparsed line or a value wider than its struct.

Output backpressure
~~~~~~~~~~~~~~~~~~~

The ready of each unit's output is drawn anew in every cycle, as listed below.
At the end of a passing case each of these testbenches prints the number of
cycles in which an output beat was valid and its ready low, outside reset and
abort cycles, so you can see in every log that backpressure was applied. The
counts are those of one run of every listed case with its CI seed.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Ready of the output
     - Stalled cycles per case
     - All cases
   * - jac
     - ``order_jac_ready`` high with probability 11/16. The N = 8 layout top
       has its own draw, with ``out_ready`` high with probability 3/4
     - 14 to 49 (layout top 14 and 17)
     - 13 cases, 340 cycles
   * - cov
     - ``rvt_cov_ready`` high with probability 11/16, high throughout one
       300-cycle window in three, high throughout a paced case and held low
       as ``ready_hold.hex`` asks
     - 0 (``dual_random_orders``, paced) to 3,012 (``marker_queue_full``,
       3,000-cycle hold)
     - 15 cases, 3,348 cycles
   * - rvt
     - ``ctx_rvt_ready`` high with probability 11/16 and high throughout one
       300-cycle window in three
     - 13 to 88
     - 18 cases, 790 cycles
   * - ctx
     - ``jac_ctx_ready`` high with probability 10/16, high throughout one
       500-cycle window in three and low while the script holds jac (these
       cycles are not counted)
     - 13 to 254
     - 39 cases, 3,382 cycles
   * - drift
     - ``cov_drift_ready`` high with probability 5/8 from ``$urandom``, and
       high from the marker to the input release in every other job
     - 8 to 532
     - 32 cases, 3,340 cycles
   * - ingest
     - ``drift_ingest_ready`` high with probability 6/8 from ``$urandom``, and
       high throughout every other packet
     - 0 (``header_short`` and ``too_short``, 64 and 30 output beats) to 180
     - 30 cases, 1,696 cycles

The jac, cov, ctx, rvt and track testbenches step their xorshift state by
value in the ready block (``ready_state = step_rand(ready_state)``). With
``next_rand(ready_state)``, whose argument is ``inout``, Verilator 5.052
read ``ready_state`` as 0 in that block whenever no other block of the
testbench read it. The draw was then always 0 and ready never went low from
the random draw, so every case of these five testbenches had run without
random output backpressure before the change. With only the stall count
added to the earlier draw, the rvt and ctx testbenches showed 0 stalled
cycles in every case (18 and 39 cases) and the cov testbench showed only the
2,999 cycles of the hold in ``cov marker_queue_full``. A copy of each
earlier testbench with a separate block that counts stalls showed 0 in
``jac random_psd``, ``rvt back_to_back`` (both seeds) and ``track
random_traffic``. Note that a ``$display`` of ``ready_state`` in another
block hides the fault. The same copies with such a print stalled (86 and 69
cycles in ``rvt back_to_back``, 482 in ``track random_traffic``), so you
must count stalled cycles to check a draw rather than print its state.

The input gaps, drawn with ``next_rand(drive_state)`` in ``initial`` blocks,
were drawn correctly before the change (210 and 196 idle input cycles in
``rvt back_to_back``, 161 and 227 in ``cov back_to_back``), and so was the
ready of the jac layout top, whose state is also stepped by the block that
drives its input (14 stalled cycles in ``jac single_source_n8`` before and
after). Drift and ingest draw ready with ``$urandom`` and were not affected.
The order and search testbenches step a state shared with their input
drivers and stalled their outputs in the same kind of copy (3 of 11 valid
cycles in ``order mdl_snapshots``, 6 of 14 in ``search one_source``).
Every case of the six testbenches passes with backpressure applied.

The ctx testbench also carries the context write-back monitor of the top
level (below), with its taps on the unit's matrix RAMs. Every ctx case
without a reset starts its script with ``ctx_writes N``, and the monitor then
compares each of the N write-backs, in order, with the model's sequential
merge (``ctx_writes.hex``, in the format of the top level), so an
accumulate-only job is checked as closely as a solve job. The test fails on
a missing, extra or different write-back. A case with a reset is left out
because a reset can cut a write-back between its groups.

Five ctx cases build a context from packets of several channels and both
banks, so its scale range is wide, and then make it restart. The spread of
every jac beat and the ``smin`` and ``smax`` of every write-back are compared
with the model, so a restart that keeps the old range or a merge that loses
it fails. Most restarts follow a job of the same context back to back, with
the merge buffer still marked valid for it.

- ``ctx spread_abort`` aborts the context twice before its write-back starts,
  once with a merged job held before its first jac beat and once just after
  a lookup, and the tag's next packets restart it on other channels.
- ``ctx spread_wrap`` wraps the epoch while a job of the last epoch is in
  input, again while one is held before its first jac beat, and once with
  nothing in flight, where the context restarts although its epoch matches.
- ``ctx spread_age_out`` restarts the context one microsecond past its age
  limit, right behind a merge at the limit and after idle gaps, and with an
  age limit of 0.
- ``ctx spread_evict`` evicts the context as the stale way of the next miss,
  which waits on the pin of the job just ahead, and as the least recently
  used way, and the tag then returns in another way.
- ``ctx spread_forwarding`` runs same-tag jobs back to back whose channels
  widen the range on alternate sides at every job, some of them
  accumulate-only, and then two tags of one set in turn.

``ctx spread_evict`` and ``ctx spread_forwarding`` also run with the seed
``arrival_two``, which changes the beat gaps and the jac backpressure.

The control-plane testbench also checks what the job table gives track and
what wr writes in beat 7. Its stand-in for ctx gives every lookup event a
random context index, and its stand-in for track gives every solve result
random track fields, zero when the result has no peak. Both are drawn from a
random stream of their own, so the traffic of every case is the same as
before tracking. In every cycle the testbench compares ``sched_track_job`` of
each job in the table with the tracking parameters at its grant and the
index of its lookup, and the ``param`` field of ``sched_all_desc`` with the
job parameters at its grant, and it expects a track clear in the cycle after each
abort for exactly the jobs the abort turns into ABORTED records after their
lookup. ``ctrl record_flags`` (3 clears with its CI seed) and ``ctrl
abort_clears`` (6 clears and 15 ABORTED records) are the cases with such
clears. ``abort_clears`` aborts eight bursts of four to eight packets at
random points, with random tracking values, and fails if it sees no ABORTED
record or no clear. The expected record carries the track fields in beat 7
of a solve record and zero elsewhere. ``ctrl reset_traffic`` checks the
reset values of the six tracking registers, the bits a write keeps and a
refused partial write, and ``ctrl random_mix`` writes random tracking values
in every round. ``ctrl track_reset`` sets every tracking bit and every bit of
``SPREAD_GAIN``, resets the block with jobs in flight and then makes the same
checks as ``reset_traffic``, and the same for ``SPREAD_GAIN`` (its reset
value, 16 bits kept, a partial write refused), so a field that a reset does
not clear shows. ``ctrl random_mix`` also writes a random ``SPREAD_GAIN`` in
every round.

``ctrl commit_refused`` polls ``BANK_STATUS`` back to back through loads of
bank A, alternately good and with a bad control word, and fails on a read
that shows ``LOAD_BUSY`` 0 with the bank LOADING or on a wrong state or cause
after the load. It repeats the loads, up to 64, until one read has been
sampled in the cycle of the loader's done pulse and one in that of its fail
pulse, and fails if either is never reached (4 loads with its CI seed). The
cfg checker asserts the same rule in every cycle of every simulation
(``a_load_busy_reported``).

These unit cases set up orderings that random traffic reaches rarely:

.. list-table::
   :header-rows: 1

   * - Case
     - What it sets up
   * - ``ctx evict_job_ahead``
     - 44 jobs in one set with no gaps between jobs. 28 lookups evict the
       stale, most recently used way of the job just ahead, first with every
       way past an age limit of 0 (way 0), then with only the job ahead of a
       newer epoch (ways 1 to 3), solve and accumulate-only, and three times
       with the job ahead held before its first jac beat. The model checks
       that at least 24 such lookups occur. It runs with the seeds
       ``nominal``, ``arrival_two`` and ``arrival_three``, which change the
       beat gaps and the jac backpressure
   * - ``search tied_minima``
     - Two uncorrelated sources of equal power at one elevation and opposite
       azimuths, whose real covariance is block diagonal, so every azimuth
       pair has two equal coarse costs. Four jobs with D = 2 and four with
       D = 1 are kept whose two best refined points also have exactly equal
       cost and whose result would change if that tie went the other way
   * - ``search tied_coarse_minima``
     - Sources symmetric about azimuth 0, so mirrored coarse minima in
       columns far apart have exactly equal cost. Four jobs tie at the first
       and second or the second and third rank, and four at the third and
       fourth, which decides the third candidate. Each is kept only if the
       model's result changes when the coarse ranking breaks the tie the
       other way
   * - ``search walk_worst``, ``search walk_worst_smooth``
     - Six plain jobs with D = 3, 3, 3, 2, 1 and 3, and two smoothing jobs
       with D = 3, all with the full field of view, in which all three
       candidates walk zoom 1 twice and zoom 2 once. The payloads are
       orthonormal vectors in the 16 lanes (9 in smoothing mode), not
       subspaces of real directions, found by a hill climb on the zoom counts
       of the model's trace and stored in
       ``dv/model/sdw_model/search_worst_table.py`` (Search at the zoom
       bound, below)

Random track cases
~~~~~~~~~~~~~~~~~~

Three cases of the track testbench draw a whole session from the seed name,
and the model gives every expected record. Tags own slots of a small pool
(one of them slot 0 or 255) and take over each other's slots with a new
address, an address one bit away or the same address in another epoch. The
registers of a job are drawn inside their ranges, with 0, 1 and the largest
value each weighted. The timestamp of a record is drawn against the last
write of its slot, so that dt falls on the edges below. The direct peak lies
near the track's prediction with up to 3 degrees of noise, among random
reflections and ties, and up to one record in seven has ``TRACK_GATE`` set
to the nearest distance or one below it. One record in ten has ``ENABLE``
clear or ``N_SRC`` 0 and must pass through. Input gaps and wr's backpressure come
from the seed, as in every track case.

.. list-table::
   :header-rows: 1

   * - Case
     - Session
   * - ``random_registers``
     - 240 records on 24 slots. Each register of a job is drawn afresh with
       probability 1/2 and is otherwise the tag's own draw. A few aborts,
       epoch wraps and drains
   * - ``random_clears``
     - 220 records on 12 slots, with an event after one record in four:
       aborts of one to four slots, aborts of a record in work, epoch wraps,
       resets, drains and idle sweeps of 0, 2 or 3 periods
   * - ``sweep_in_traffic``
     - Ten sweeps of the store among 15 to 45 records each, described below

.. list-table:: Edges of dt
   :header-rows: 1

   * - Draw
     - dt
   * - Rate update edge
     - ``TRACK_DT_MIN`` - 1, ``TRACK_DT_MIN`` and ``TRACK_DT_MIN`` + 1
   * - Timeout edge
     - ``TRACK_TIMEOUT`` and ``TRACK_TIMEOUT`` + 1
   * - Horizon edge
     - ``TRACK_HORIZON`` - 1 to ``TRACK_HORIZON`` + 1
   * - Zero and short
     - 0, 1 to 50,000
   * - Long
     - 2^31 - 2 to 2^31 + 2, 2^32 - 3 to 2^32 - 1, any 32-bit value
   * - Stamp wrap
     - a stamp in the last 30,000 microseconds below 2^32, and from there a
       step of up to 60,000 across the wrap

``sweep_in_traffic`` places its sweeps with the testbench event ``sweep
<cycles> <records>`` (track unit specification, section Unit testbench
vectors). The event stops the given number of cycles before the next sweep,
offers the first record of the window at once and holds the record after
the window until the sweep has passed. The periods write the two halves of
the 20 slots in turn, so every sweep finds tracks that it keeps by their
used bit and tracks that it invalidates. The lead of each sweep is one of:

- 1 to 48 cycles, so the sweep falls early in the first record's work
- 72 to 88 cycles, around the store write of the first record, which starts
  a new track and left 80 cycles after its offer in this testbench
- 300 to 3,000 cycles, with a window of lead / 100 + 2 records, so the sweep
  falls among later arrivals
- 1 to 19 cycles with an empty window, followed by an abort or an epoch
  wrap, whose clear then falls within ten cycles of the sweep

The first record of a window puts a new tag on a slot that the sweep would
invalidate. After each window, the slot's own tag sends a record on its
track's direction, and so do up to three slots that the sweep kept and up to
six that it invalidated, so a wrong valid bit shows as the wrong state.
Half way through, the case runs idle sweeps and a reset, because the
testbench cannot place a sweep after a long idle. The model self-test
``test_sweep_in_traffic_sees_the_sweep`` replays the case with three faulty
sweep rules (removing nothing, removing every track, keeping the used bits)
and checks that each changes records. With the seed ``nominal`` they change
27, 78 and 27 of 371 records.

A write close to a sweep leaves a used bit that depends on which side of the
sweep it fell, so the cases never depend on that bit. The generator gives
such a slot a new owner after the next sweep, and no case checks that a
write in the same cycle as a sweep keeps its used bit.

Run

.. code-block:: sh

   make track-fuzz SEEDS=50

to run the three cases with the seeds ``fuzz_walk_001`` to ``fuzz_walk_050``
(``FUZZ_BASE`` changes the base name), two at a time (``FUZZ_JOBS``), in
``BUILD/track_fuzz``. The target then replays the records and events of
every run through the independent track reference with
``dv/model/track_reference_check.py`` and compares beat 7 of every record
with the model's, and it fails if a run or the comparison fails. The target
is outside CI, and ``dv/tests.list`` runs each case with two seeds
(``nominal`` and ``edge_draw``, ``clear_storm`` or ``sweep_walk``). Every CI
run takes under 15 seconds. The model self-test
``test_random_cases_against_reference`` makes the same comparison for the
seed ``nominal`` of each case.

With 50 seeds all 150 runs passed in about 7 minutes on two cores, with
every record equal to the model, and the model's records of all 150 runs
were equal to the independent reference. Of the 43,730 records that left
the unit, 3,872 passed through, 21,868 started new tracks, 11,938 updated
and 6,052 coasted. The testbench placed 500 sweeps in traffic. Of the 343 windows with
records, the first record left within ten cycles of the sweep in 163, at
every offset from 8 cycles before to 8 after at least six times. Of the
clears and epoch wraps, 84 and 73 were sampled within ten cycles of a sweep.
Among the records that found their own track, dt was 0 in 1,758,
``TRACK_DT_MIN`` - 1 in 457, ``TRACK_DT_MIN`` in 405, ``TRACK_TIMEOUT`` in
882, within two of 2^31 in 213 and 2^32 - 3 or more in 91, and 995 crossed
the stamp wrap. 831 restarted at dt = ``TRACK_TIMEOUT`` + 1.

Search at the zoom bound
~~~~~~~~~~~~~~~~~~~~~~~~

The search specification (section Cycle behaviour) limits a search job to
2,600 cycles after the payload is accepted. Its worst case has three
candidates whose zooms are all re-centred to their bounds, with 33 new points
in every re-centred window, which makes 591 zoom points. Subspaces of real
directions seldom walk that far (the largest of the 24 draws of
``walk_cycle_bound`` takes 2,385 cycles, about 455 zoom points), so the
payloads of ``walk_worst`` and ``walk_worst_smooth`` are built for it. You regenerate them from ``dv/model`` with:

.. code-block:: none

   python3 -m sdw_model.vectors_search_worst --search

The climb starts from the best of 40 random orthonormal sets of D vectors,
rounded to 16 fraction bits. It keeps a random change of the entries when
the score does not drop, which compares the candidates at both bounds, then
the re-centrings, then the zoom points. A climb that has not brought every
candidate to both bounds after 2,500 steps starts again, up to five times,
and one that has goes on for 3,000 steps to raise the zoom points. For the
smoothing jobs all six attempts run and the best is kept. The score
is read only from the trace of the model's search, so the climb follows
whatever candidates the search rule keeps. The plain jobs take about 10
minutes on two cores and the smoothing jobs about 11. When the case writes its vectors, it runs every stored
payload through the model, prints the elevation step and the windows of each
candidate against the bound of 197 points a candidate, and fails if a
candidate stops short of either bound.

The cycles below are from acceptance to a valid result, as the unit
testbench prints them, measured with ``dv/run_tests.py`` on the case
``search walk_worst nominal`` and ``search walk_worst_smooth nominal``.
Job 3 was aborted once and sent again. Every candidate starts below 60
degrees, so zoom 1 has the elevation step 5 throughout, also in the
smoothing jobs.

.. list-table::
   :header-rows: 1

   * - Job
     - D
     - Zoom points of the three candidates
     - Zoom points
     - Cycles
   * - 0
     - 3
     - 177, 181, 185
     - 543
     - 2,473
   * - 1
     - 3
     - 177, 181, 185
     - 543
     - 2,473
   * - 2
     - 3
     - 181, 181, 181
     - 543
     - 2,473
   * - 3
     - 2
     - 177, 181, 181
     - 539
     - 2,469
   * - 4
     - 1
     - 181, 181, 181
     - 543
     - 2,473
   * - 5
     - 3
     - 173, 181, 181
     - 535
     - 2,465
   * - smoothing 0
     - 3
     - 181, 181, 185
     - 547
     - 2,477
   * - smoothing 1
     - 3
     - 177, 173, 173
     - 523
     - 2,453

Every job took exactly 1,930 cycles more than its zoom points. At that rate
a job of 591 points would take 2,521 cycles, 57 fewer than the 2,578 cycles
that the specification counts with 120 cycles for the suppression (search
specification, section Cycle behaviour). No job of 591 points was run.

No candidate of the two cases has more than 185 zoom points, and none has
both later windows of zoom 1 on a corner. For a candidate whose
zoom 1 has the elevation step 5 and whose first window is centred on its
coarse point, the zoom rule excludes this. When the first window's best point
is a corner, the new corners of the second window are coarse neighbours of
the candidate. Those cost more than the candidate and so more than the best
point, so the second window's best point cannot be a corner. The two later
windows then hold at most 33 and 29 new points, the candidate at most 193
zoom points, and three such candidates 579. The argument does not cover the
zenith candidate, whose first window is centred at 1.5 degrees, a candidate
whose first window is clamped at the elevation limit, or a zoom 1 with the
elevation step 10 or 20, whose second window has its new corners two rows
from the candidate. It also assumes that a coarse cost equals the zoom cost
of the same point, which holds for the zenith and columns 0 to 59. In
columns 60 to 119 the coarse cost is ``cost_minus`` and differs from the
zoom's ``cost_plus`` by rounding (up to 6,164 LSB in one payload), so a near
tie there could still give such a corner. The argument was made by reasoning
and was not checked by a tool.

Before the elevation factor was limited to smoothing jobs, climbs of plain
payloads started from the steering vectors of directions between 61 and 85
degrees were tried, with zoom 1 at the elevation step 10 or 20. Two jobs of
five attempts and one of twelve, each attempt of up to 2,500 steps, brought
single candidates of those steps to the bound of zoom 1, but none walked all
three candidates to both bounds, and they were not kept. In a trial climb of
smoothing payloads from random starts, one candidate at 75 degrees with the
elevation step 20 reached 197 zoom points (windows of 49, 33 and 33, then 49
and 33), beside a candidate of step 10 with 193 and one short of its bounds.
So the windows of a scaled step can reach the bound of the specification,
but no climb kept for the case put all three candidates of a job there, and
neither case has a window of scaled elevation step.

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` drives the block through its ports with bus-functional
models: an AXI4-Stream radio and antenna-switch source, an APB4 master, a
software consumer of the ring, and an AXI4 memory with random latency,
backpressure and injected error responses. The memory model fails the test on
a burst that crosses 4 KB, a burst type other than INCR, or a misplaced WLAST.
Every record written is compared with the model's, at the ring address the
model expects. In a case that allows drops, the expected records before the
one whose sequence number a written record carries are counted as dropped,
and such a case must end with a written record. A burst that the memory
model answers with SLVERR is not handed to the record check. The next burst
with an OKAY response must go to the same address with the same eight beats,
or the test fails. The latency of every record,
from the accepted TLAST of its packet to the write response of its record, is
measured and checked against the limit that the case sets.

A monitor (``dv/tb/sdw_tb_ctx_monitor.sv``) watches the write ports of the
fourteen matrix RAMs of the context store. It gathers the words of each
context write-back and compares the context index and every word, entries,
scale sum, exponent and unused bits included, with the model's sequential
merge, in order. A case arms it by giving ``ctx_writes`` in ``expect.txt``,
and the test fails if a write-back is missing, extra, split over two
contexts or different. The monitor reaches the RAMs by hierarchical name
(``u_dut.u_ctx.u_merge.g_matrix_ram[g].u_matrix_ram``), so a renamed instance
stops the testbench from building. In cases with a commit at a random moment,
an abort or a reset the model cannot list the write-backs in advance, so the
monitor writes every write-back it gathers to ``ctx_writes_out.hex`` instead,
with a line at each reset, and the replay (below) compares them.

A probe (``dv/tb/sdw_tb_chain_probe.sv``, bound into ``sdw_top``) prints the
cycle of every job handshake at the unit boundaries when the simulation is
started with ``+chain``: TLAST, grant, the end markers of ingest and drift,
the drift event, the first and last matrix beats of cov, rvt and ctx, the
first and last eigenpairs, the subspace, the result and the record's issue
and retirement, each with its job slot. It checks nothing and is silent
without the plusarg. Its cycle count is that of the testbench.

When a case gives ``max_solve_interval``, the testbench also times the solve
jobs (records with status ``ST_OK`` or ``ST_NO_SOURCE``). The interval is the
time from the first to the last solve record, divided by the solves in
between, so the start from idle is left out. The test fails above the limit.

Port monitors sample every port at the falling edge. They check in every
case that ``s_axis_tready`` changes only at a rising edge (a case must drive
the port between edges, with ``mid_cycle 1``, for this to show a path from
``s_axis_tvalid``), that ``pready`` is high exactly in the second access
cycle of every transfer (an access phase that runs into the first cycle
after reset counts from there as a setup phase), that ``prdata`` is zero in
the response of every write, and that no packet is
granted between an abort or a reset and the next write of ``ENABLE`` as 1. A grant is not seen at the port, so
the second check reads it from the port stage: a packet whose first beat the
port took after the abort write's first access cycle, or whose beat 2 still
waits 16 cycles after that cycle, has not been granted, and the port must not
take its beat 2 before the second cycle after the ``ENABLE`` write. The
first check and the placed writes of ``param_at_grant`` (below) were also run
against the design as it was before ``s_axis_tready`` was registered: ``iq_tready_edges`` failed there with four changes of
``s_axis_tready`` 0.625 ns after an edge, and ``param_at_grant`` failed at its
first placed write, which took the old value.

The testbench reads these files from the case's vector folder:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``iq.hex``
     - One IQ beat a line: TDATA (8 hex digits), TUSER (2 hex digits), TLAST
       (0 or 1), and the idle cycles before the beat (decimal).
   * - ``mem.hex``
     - Memory preload, one 64-bit word a line: byte address and data, both hex.
   * - ``ctx_writes.hex``
     - Expected context write-backs in order, one a line: the context index
       and the fourteen 256-bit matrix words of the context store's storage
       table, group 0 first, all hex.
   * - ``records.hex``
     - Expected records in order, eight 64-bit beats each, one beat a line.
   * - ``expect.txt``
     - Settings, one ``key value`` pair a line (decimal): ``max_latency``,
       ``ring_base``, ``ring_log2``, ``allow_drops``, ``watchdog``,
       ``stream_ready_percent`` and ``mem_ready_percent``. Optional keys are
       ``ctx_writes`` (write-backs the monitor expects), ``max_solve_interval``,
       ``contiguous_sequence`` (record n must carry sequence number n),
       ``dropped_records`` (with ``allow_drops``, the number of expected
       records that must be missing from the ring) and ``check_counters`` (after the last record, ``PKT_COUNT``,
       ``REC_COUNT`` and ``RING_HEAD`` must equal the records written since
       the last reset, ``ERR_COUNT`` the error records among them,
       ``RING_DROPS`` must be zero in stall mode, and ``STATUS`` must show no
       job, open packet, abort or write error). In a replayed case with
       ``allow_drops``, ``PKT_COUNT`` and ``REC_COUNT`` must equal the
       records written and dropped, ``RING_DROPS`` the drops and ``ERR_COUNT``
       lie between the error records written and that number plus the
       drops. ``irq_handler 1`` starts the interrupt handler of the stress
       cases, and ``write_errors 1`` allows ``WRITE_ERR`` in the probe.
       ``reset_watch 1`` extends the port check of reset to the power-up
       reset and, after every release, requires the AXI4 manager to keep
       every valid and ready low until a ``LOAD_CTRL`` start is performed,
       ``s_axis_tready`` low in the first cycle after reset and high in the
       second.
   * - ``cmd.txt``
     - The software sequence, one command a line, run in order.

.. list-table:: Commands of ``cmd.txt``
   :header-rows: 1

   * - Command
     - Action
   * - ``write ADDR DATA``
     - APB write that must complete without PSLVERR.
   * - ``write_err ADDR DATA``
     - APB write that must end with PSLVERR.
   * - ``write_strobe ADDR DATA STROBES``
     - APB write with the byte strobes STROBES (hex) that must end with
       PSLVERR.
   * - ``read_err ADDR VALUE``
     - APB read that must end with PSLVERR and return VALUE.
   * - ``read ADDR VALUE MASK``
     - APB read whose masked data must equal the masked value.
   * - ``read_min ADDR MIN``
     - APB read whose value must be at least MIN (decimal).
   * - ``poll ADDR VALUE MASK CYCLES``
     - Repeat the read until it matches, failing after the given cycles.
   * - ``poll_min ADDR MIN CYCLES``
     - Repeat the read until its value is at least MIN (decimal), failing
       after the given cycles.
   * - ``wait CYCLES``
     - Idle.
   * - ``send N``
     - Allow the IQ source to send packets up to the Nth.
   * - ``wait_sent N``, ``wait_records N``
     - Wait until N packets are sent or N records are checked.
   * - ``wait_done``
     - Wait until every packet sent has its record or was lost to a reset.
       With ``allow_drops`` in a replayed case, first wait until two reads of
       ``STATUS`` in a row show no job, no open packet and ``ACCEPTING``, and
       count the granted packets after the last record written as dropped.
   * - ``wait_irq``
     - Wait for the interrupt.
   * - ``consumer PERIOD``
     - Every PERIOD cycles, read HEAD and write it to TAIL (0 stops).
   * - ``consumer_partial 0|1``
     - With 1, the consumer waits 1 to 2 x PERIOD cycles, drawn each time,
       and moves TAIL forward by a random number of the records written, at
       least one.
   * - ``write_error_next``, ``read_error_next``
     - Answer the next write or read burst with SLVERR.
   * - ``irq LEVEL``
     - The ``irq`` pin must be at LEVEL at the next falling edge.
   * - ``records_now N``
     - Exactly N records must have been checked.
   * - ``write_at_grant ADDR DATA OFFSET N``
     - Release packets up to the Nth, park the source at the Nth's first
       beat until ``STATUS.ACCEPTING`` reads 1, then write DATA to ADDR so
       that the write's first access cycle comes OFFSET cycles (-1 to 2)
       after the cycle in which the port takes the beat. The test fails if
       the port shows another distance.
   * - ``stream_ready PERCENT``, ``mid_cycle 0|1``
     - Change the share of cycles in which the source offers a beat, and
       drive the IQ port a quarter cycle after the rising edge instead of at
       it.
   * - ``mem_ready PERCENT``
     - Change the share of cycles in which the memory model is ready on each
       channel.
   * - ``probe PERIOD``
     - Read a random register of the probe list at random moments, on
       average every PERIOD cycles, and check it (0 stops). The checks are
       listed under Randomized stress.
   * - ``stalls_clear``, ``stalls_check BEATS``
     - Clear the port counters, then require at least BEATS beats taken and
       no cycle with ``s_axis_tvalid`` high and ``s_axis_tready`` low, inside
       a packet or at a first beat.
   * - ``hold_check BEATS WINDOW LIMIT FREE``
     - As ``stalls_check``, but a packet whose first beat came at most WINDOW
       cycles after the last beat before it may be refused from beat 3 on
       for at most LIMIT cycles in all (the drift hold of the interface
       specification). The first FREE packets of the group must be granted
       without a wait, and the packets after them may be refused before their
       beat 2 (the wait for the grant) for any number of cycles. Every
       refused packet is printed with its cycles, its first refused beat and
       its distance from the packet before it, and every wait for a grant
       with its cycles
   * - ``read_beats_clear``, ``read_beats_check N``
     - Clear the count of read beats that the memory model returns, then
       require exactly N beats since the clear (544 for a single image and
       1,056 for a dual one)
   * - ``read_error_beat N``
     - Answer read beat N, counted from this command, with SLVERR. Beat 0 is
       the control word of the next load.
   * - ``load_poll BANK STATE CAUSE DELAY REFUSE RBANK STOP``
     - Wait DELAY cycles, start a load of BANK and read ``BANK_STATUS`` back
       to back from the next cycle on, each setup phase right after the last
       access cycle, until three reads after the end of the load. From the
       first read, BANK must be LOADING exactly while ``LOAD_BUSY`` is 1,
       no bank may be LOADING with ``LOAD_BUSY`` 0, ``LOAD_BANK`` must be
       BANK, and the other bank and bits 11:8 must keep their values.
       ``LOAD_CAUSE`` must be 0 while loading, or 1 after a refused start.
       The load must end with BANK in STATE and ``LOAD_CAUSE`` CAUSE, and
       stay there. ``m_axi_rready`` in the first access cycle of each read
       must equal ``LOAD_BUSY``, except that ``LOAD_BUSY`` may stay 1 with
       ``m_axi_rready`` low once every requested beat has returned and no
       burst follows. With REFUSE 0 or more, a start of RBANK is written
       after REFUSE reads and must end with PSLVERR. With STOP 0 or more,
       the poll ends after STOP reads with the load still running
   * - ``reset_watch LOW AGAIN WRITE ADDR VALUE``
     - Start a read of ADDR, or with WRITE 1 a write of VALUE, and assert
       ``rst_n`` at the edge that begins its access phase for LOW cycles.
       With AGAIN 1, release ``rst_n`` for one edge and assert it again for
       LOW cycles, so the block never leaves reset in between. The transfer
       is held through reset and must complete four cycles after the last
       release without PSLVERR, a read with VALUE and a write read back as
       VALUE
   * - ``wait_bready``
     - Wait for a cycle with ``m_axi_bready`` high and ``m_axi_bvalid`` low,
       in which the writer waits for the response of its burst
   * - ``end``
     - End of the script. The testbench then waits for every expected record.

Reconfiguration, abort and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a commit, an abort or a reset falls at a random moment, which packets
it affects depends on timing, so these cases are not given expected records.
Instead, you write the case with ``replay 1`` and ``log_flips 1`` in
``expect.txt``. The testbench then expects one record per packet, checks only
ring addresses, and logs the cycle of every event in ``events.txt``. After the
simulation has passed, ``dv/run_tests.py`` runs
``dv/accuracy/replay_records.py`` on the folder, and the case passes only if
that prints ``REPLAY PASSED``. You can run it by hand on any such folder.

.. list-table:: Lines of ``events.txt``
   :header-rows: 1

   * - Line
     - Logged when
   * - ``grant P CYCLE``
     - The first header beat of packet P of ``iq.hex`` is accepted
   * - ``beat2 P CYCLE``
     - The second beat after the first beat of packet P is accepted: beat 2
       of P, or a beat of a later packet when P is shorter than three beats.
       The port takes at most one more beat while a first beat waits, so P
       is granted by then. A packet with no such beat before the next reset
       or the end has no upper bound on its grant
   * - ``cut P CYCLE``
     - A reset cuts packet P, and the source skips its remaining beats
   * - ``tlast P CYCLE``
     - The TLAST of packet P is accepted
   * - ``record N CYCLE``
     - The write response of the Nth record is accepted
   * - ``flip CYCLE``
     - ``irq`` is seen high with only ``COMMIT_DONE`` enabled, after which
       the testbench clears the bit. With the interrupt handler, ``irq`` rose
       at CYCLE and ``COMMIT_DONE`` was the only enabled source set
   * - ``flip_between LOW HIGH``
     - The interrupt handler read ``COMMIT_DONE`` together with another
       source, or while ``irq`` was already high, so the flip would have been
       seen between LOW and HIGH
   * - ``irq VALUE CYCLE``
     - The interrupt handler read VALUE from ``IRQ_STATUS`` and cleared those
       bits
   * - ``tail VALUE CYCLE``, ``ctrl VALUE CYCLE``
     - The consumer wrote TAIL, or a write of ``CTRL`` was performed
   * - ``werr CYCLE``
     - The memory model's SLVERR write response was accepted
   * - ``errcount VALUE CYCLE``
     - ``ERR_COUNT`` read at the end of a case with ``check_counters``
   * - ``abort CYCLE``
     - The first access cycle of the write to ``ABORT``
   * - ``reset CYCLE``
     - The ``reset`` command asserts ``rst_n``

The replay cuts the log at each reset and treats every part as a fresh
engine. A beat or a write response taken at the edge that asserts reset
belongs to the part before it, so the testbench logs it with that edge's
cycle, and the replay files every event of the reset's cycle before the
reset. Within a part, a record is matched with the granted packet that its
sequence number names, and the sequence numbers must rise. A grant without
a record is allowed for a packet of a drop range of the case
(``drop_ranges`` in ``replay.json``), where the replay runs the packet
through the model as a normal job at the one epoch its grant allows, and
otherwise only at the end of a part cut by a reset. Every packet of a drop
range has retired before the ``CTRL`` write that clears ``DROP_MODE``, so
that write also bounds the grant of a dropped packet. For every record, the
checker confirms the following:

- The epoch equals, modulo 2^16, a number of flips between those logged by
  the cycle after the packet's first beat was accepted and those logged
  before the seventh cycle after its beat 2 was accepted. The packet is
  granted between these two beats, and the flip is seen one to three cycles
  late. The first count that matches is taken, so the replay follows the
  epoch across a wrap.
- Every packet whose beat 2 was accepted more than eight cycles before a
  flip was seen had its TLAST accepted before that cycle.
- The sequence number counts from zero after every reset.
- The bank is the one committed for that epoch.
- A tag last seen under another epoch restarts its context. This rule is
  checked from the records alone, apart from the model.
- The record equals the bit-true model's, with the model's banks loaded and
  committed up to the record's epoch from the images in memory. An ABORTED
  record must equal the interface specification's: sequence number, status,
  bank, epoch, the two context flags and the header fields of the packet,
  with every computed field zero. If its ``CTX_LOOKUP`` is set, the model
  makes the lookup, and if ``CTX_WRITTEN`` is also set, the merge is kept
  and counts as a write-back. Otherwise the context is invalidated.
- The context write-backs of the part equal the model's, context index and
  every word, in order. A part cut by a reset may end with at most as many
  more write-backs as it lost jobs, because a job lost to the reset may have
  written back before it.
- An ABORTED record needs an abort logged after the cycle in which its
  packet's first beat was taken.
- Of the jobs granted before an abort, at most one record retires normally
  after the abort, and it comes before every ABORTED one. A packet counts as
  granted before the abort when its beat 2 was accepted by the cycle after
  the write's first access cycle. A packet whose first beat was accepted in
  that cycle or later was not, and one in between may be either. No ABORTED
  record completes earlier than 64 cycles after the abort cycle, which is
  the second cycle after the write's first access cycle, less two cycles.
  An ABORTED record is judged by the first abort written after its packet's
  first beat was taken, because a later abort, written while it still
  waited to retire, did not take it.

If a solve or accumulate record of a case was made under a smoothing bank,
the replay first confirms that the model's record of some packet changes
with ``SMOOTH``. If it does not, the model has no smoothing mode and the case
fails.

.. list-table:: Commands for these cases
   :header-rows: 1

   * - Command
     - Action
   * - ``abort``
     - Write 1 to ``ABORT``, then log the cycle
   * - ``wait_aw``
     - Wait for the next accepted write address of a record
   * - ``read_error_after N``
     - Answer the read burst after the next N with SLVERR
   * - ``reset LOW SETUP ADDR VALUE``
     - Assert ``rst_n`` for LOW cycles, then start a read of ADDR with its
       setup phase SETUP rising edges after the release. The read must return
       VALUE and complete four cycles after the release
   * - ``reset_ports LOW WRITE ADDR VALUE``
     - Assert ``rst_n`` for LOW cycles and start a transfer with its setup
       phase in the first cycle after reset: a read of ADDR that must return
       VALUE, or with WRITE 1 a write of VALUE that a read then checks. In
       that cycle the source must offer a first beat that ``s_axis_tready``
       does not take, and the memory offers a stray B and R, which it holds
       for three cycles and then drops. The test fails if the block takes
       either, if ``s_axis_tready`` is low in the second cycle after reset or
       if the transfer does not complete four cycles after the release
   * - ``load_grants_clear``, ``load_grants_check N``
     - Count the first beats accepted while ``m_axi_rready`` is high, and
       require at least N
   * - ``guard_check N``
     - Require at least N cycles since the last check with a beat offered
       and refused while no grant is allowed after an abort
   * - ``log_flips 0|1``
     - Stop or resume the flip log of ``irq``
   * - ``commit_loop N``
     - N times: start a load of the other bank from the last load address,
       commit it and poll ``BANK_STATUS`` until it is active and the old bank
       FREE, then log the flip
   * - ``note TEXT``
     - Print the cycle and the text

While reset is in force and for the two edges after its release,
``s_axis_tready``, ``pready`` and every AXI4 valid and ready of the block must
be low. Setup offset 2 puts the read's setup phase in the first cycle after
reset, and offset 1 puts its access phase there. Both complete four cycles
after the release, as the port specification's reset section describes.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Sequence
   * - ``epoch_commits``
     - 50 commits with 2 to 4 packets per epoch from eight tags. Each bank has
       its own switching map, element errors and calibration, a sweep count
       of 4 to 8, an elevation field of view of 1 to 30 steps and an element
       pitch of 0.96, 1 or 1.04. Each commit is one of four kinds: of a READY
       bank 0 to 6,000 cycles after the last TLAST, of a READY bank inside the
       last packet, during the load 0 to 6,000 cycles after the last TLAST, or
       during the load inside the last packet
   * - ``epoch_commits_smooth``
     - As ``epoch_commits``, with every third bank in smoothing mode at pitch
       1
   * - ``abort_drain``
     - One set is filled with four tags. The case then aborts 1,500 cycles
       after a TLAST (mid-EVD) and at eight delays from 20 to 400 cycles after
       a TLAST, each time followed by a new tag in the same set and by the
       aborted tag again. It also aborts at the write address of a record,
       sets ``DRAIN`` with a commit pending, and commits 3,300 cycles after a
       TLAST, between the EVD and the search of an 8-sweep job
   * - ``abort_storm``
     - Twelve rounds of four or six packets back to back, each tag twice in a
       row, with an abort 0 to 9,000 cycles after a random TLAST. On odd
       rounds ``ENABLE`` is written at once, while the ABORTED records are
       still retiring. On every fourth round a READY bank is committed just
       before the abort, and the flip must follow
   * - ``failed_load_commit``
     - A commit of a LOADING bank whose load fails on its 21st read burst,
       under traffic. The case checks that the bank is FREE with cause 2,
       that ``LOAD_ERR`` and ``COMMIT_ERR`` are set and that ``EPOCH`` stays.
       The image is then loaded again and committed inside a packet
   * - ``reset_traffic``
     - A reset inside a packet with jobs in flight, a reset during a bank
       load and a reset at the write address of a record. Each is followed by
       set-up and solved packets, and each has a read in the first cycle
       after reset
   * - ``smooth_paths``
     - Twelve packets with two or three coherent paths of one tag's tone in
       a smoothing bank
   * - ``smooth_commits``
     - A smoothing bank committed inside a packet while plain jobs run, then
       a plain bank committed under traffic
   * - ``abort_no_grant``
     - Four aborts in streams of seven packets, 0 to 3,000 cycles after the
       first or second TLAST, with ``ENABLE`` written 500 to 2,000 cycles
       later while the source keeps offering packets. On two rounds
       ``ENABLE`` is written while ABORTED records still retire. At least 400
       refused cycles are required in each window
   * - ``abort_at_grant``
     - Six aborts written with ``write_at_grant`` against the first beat of a
       packet on an idle engine, at offsets 0, 1, -1, 2, 1 and 0, each
       followed by ``ENABLE`` and one more packet. The packet must be aborted
       at offsets 1 and 2 (the write's first access cycle is its grant or
       later) and must wait in the port stage and solve at 0 and -1
   * - ``abort_lookup_edge``
     - One tag and accumulate-only jobs (``MIN_COUNT`` 0xFFFF). Each round
       aborts a packet of the tag a fixed delay after its TLAST and then
       sends the tag again, whose ``CTX_RESTART`` and ``COUNT`` show whether
       the context was kept, invalidated or merged. The delays step one cycle
       at a time over 40 cycles around the lookup, then by 8 cycles up to
       392. The replay requires two aborts a cycle apart with ``CTX_LOOKUP``
       0 and then 1
   * - ``commit_loading``
     - Three commits written right after their load starts, with the memory
       ready 25% of the time and six packets offered at once (in the second
       round the commit comes inside a packet). ``BANK_STATUS`` must show the
       bank LOADING with its commit pending, and at least one first beat must
       be taken while ``m_axi_rready`` is high
   * - ``reset_ports``
     - Three resets in traffic (jobs in flight and a packet open, a bank load
       running, a record burst), each with an APB write or read, an IQ first
       beat and a stray B and R in the first cycle after reset, then set-up
       and packets under a new bank
   * - ``ports_in_reset``
     - Run with ``reset_watch 1``. The power-up reset, then three resets in
       traffic, each with an APB transfer held through it (see
       ``reset_watch``): inside a packet with jobs in flight and a write of
       ``FORGET_SHIFT``, in a bank load with a read of ``FORGET_SHIFT``, and
       while the writer waits for a write response with a write of
       ``RING_WATERMARK``. The last two are asserted again one edge after
       their release. Each is followed by set-up and packets under a new
       bank
   * - ``epoch_wrap``
     - Outside CI (``make epoch-wrap``). Epoch 1, then 65,533 commits with no
       traffic, then epoch 0xFFFF with contexts of tags T and U. The flip to
       epoch 0 is committed inside the packet of U that follows one of T, so
       both look up after the flip and must merge. T, U and a third tag
       follow in epoch 0 and must restart

.. list-table:: Results of the CI seeds
   :header-rows: 1

   * - Case and seed
     - Records
     - Outcome
   * - ``epoch_commits`` nominal, second_walk
     - 153, 149
     - 50 flips each. Every record equals the model under its epoch, and 126
       and 118 records restart a tag last seen under an older epoch
   * - ``abort_storm`` nominal, second_walk
     - 68, 64
     - 29 and 36 ABORTED. With a lookup and a write-back 16 and 15, with a
       lookup only 11 and 16, without a lookup 2 and 5. The three commits
       pending at an abort flipped. Every other record equals the model
   * - ``abort_drain`` nominal
     - 42
     - 12 ABORTED (3 with a write-back, 4 with a lookup only, 5 without a
       lookup). One record burst finished after its abort. Every other
       record equals the model
   * - ``failed_load_commit`` nominal
     - 11
     - No flip for the failed load, and every record equals the model
   * - ``reset_traffic`` nominal, second_walk
     - 6 each
     - 9 packets lost to the three resets and one packet cut. The reads after
       reset returned the reset values of ``FORGET_SHIFT`` and ``ID`` four
       cycles after the release
   * - ``smooth_paths``, ``smooth_commits``, ``epoch_commits_smooth``
     - 12, 10, 148
     - Every record equals the model, in the smoothing epochs as in the
       plain ones, with the source counts and ranked peaks of the two-path
       and three-path packets
   * - ``abort_no_grant`` nominal, second_walk
     - 31 each
     - 15 and 13 ABORTED, every field as the interface specification gives
       it. No packet was granted before ``ENABLE``, with 1,144 to 1,678
       refused cycles in each of the eight windows
   * - ``abort_lookup_edge`` nominal
     - 147
     - 67 ABORTED. ``CTX_LOOKUP`` is 0 for the first 40 one-cycle delays and
       1 from the 41st on (25 with a lookup only, 2 with a write-back), and
       each following packet of the tag restarts or merges as the model does
       under those flags
   * - ``commit_loading`` nominal
     - 21
     - 4, 3 and 4 first beats taken while the committed bank loaded, each
       packet under the old epoch, then the flips
   * - ``epoch_wrap`` nominal (``make epoch-wrap``)
     - 10
     - 65,536 flips in 62 million cycles. The packets of T and U granted
       before the flip to epoch 0 looked up after it and merged under epoch
       0xFFFF. T, U and the third tag then restarted under epoch 0, and T
       merged again. Every record equals the model. Run again on release
       1.1 with ``JOBS=1``, it passed with every record (all ``OK``) and
       every context write-back equal to the model, 3 restarts of a tag
       first seen under an older epoch and the wrap at cycle 62,221,346, in
       36 minutes. Both banks are single banks, so the run checks the
       release 1.0 image path of the loader over 65,536 loads
   * - ``abort_at_grant`` nominal
     - 12
     - Each abort's first access cycle came at the planned distance from the
       first beat. The packets at offsets 1, 2 and 1 were ABORTED, those at
       0, -1 and 0 waited in the port stage and solved after ``ENABLE``
   * - ``reset_ports`` nominal, second_walk
     - 14 each
     - 13 packets lost to the three resets. The write, the read and the
       write in the first cycle after reset completed four cycles after the
       release, the first beat waited in that cycle, and the stray B and R
       were not taken
   * - ``ports_in_reset`` nominal
     - 9
     - 3 packets cut by the resets, which came with ``m_axi_rready`` high in
       the load and ``m_axi_bready`` high for the awaited response. Every
       ready and valid was low through the four resets, and the manager
       channels stayed idle for 57 to 66 cycles after each release, up to
       the next load start. The three held transfers completed four cycles
       after the last release. Every record equals the model

The delays of ``abort_drain`` are placed from the measured single-packet
latency, not from the design's internal timing, so the replay reports how many
aborts landed in each state. The case fails if none landed between a lookup
and its write-back. The replay takes about 20 seconds for the 50 commits of
``epoch_commits``, so CI runs the full count and no separate target is needed.

Top-level cases
---------------

Every case of ``vectors_top.py`` arms the context monitor, except the
replayed cases above. The cases below cover use case 3 and the corner cases
of the requirements.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks beyond records and write-backs
   * - ``use_case_3``
     - 96 packets back to back (2,000 with ``make use-case-3``) from 256
       tags. ``AGE_LIMIT`` is 3,000 us and timestamps advance 150 to 400 us a
       packet. The ring holds one record, software frees it every 3,000
       cycles, and the memory is ready 40% of the time.
     - Solve interval at most 8,000 cycles, latency at most 14,000 cycles,
       contiguous sequence numbers, ``RING_FULL_EVENTS`` and
       ``RING_STALL_CYCLES`` not zero, ``RING_DROPS`` zero
   * - ``use_case_3_late``
     - As ``use_case_3``, but a packet followed by another tag of its set is
       stamped more than ``AGE_LIMIT`` in the past with probability 0.5. The
       next miss in that set can then find the previous job's way stale and
       must wait for its write-back. The vector writer fails if no lookup of
       the run evicts the way of the job before it.
     - As ``use_case_3``
   * - ``zenith``
     - Sources at 0, 0.3, 0.8 and 1.5 degrees from zenith, each on a fresh
       tag, then one tag merged over all four.
     - Latency
   * - ``azimuth_wrap``
     - Sources at azimuths 358.8 to 359.9 and 0.1 to 1.2 degrees, fresh
       tags, then one tag merged across the wrap.
     - Latency
   * - ``evict_in_flight``
     - In two sets, three solve jobs keep jac busy, then tag A misses and
       the next job misses in A's set while A's write-back waits on jac. A's
       timestamp is older than the next job's by more than ``AGE_LIMIT``, so
       A's way is the only stale one and the specification evicts it. In the
       second set A comes as a same-tag pair first. A then returns and
       restarts.
     - Latency

The cases of ``vectors_top_spread.py`` below send still tags whose contexts
merge packets of channels with different wavelength scales, which the source
count's spread limit (order unit specification, section Source count) must
not count as a second source. Each bank has its own scale table, and the
packets are drawn with those scales. ``AGE_LIMIT`` is 0x3FFF_FFFF, the
other parameters are at reset unless given, and each case runs three tags
one after another. Each case first reads ``SPREAD_GAIN`` for its reset
value. The vector writer fails unless every checked model record is a
solved merge with ``N_SRC`` 1 and peak 0 within 0.25 degree of the source,
so a design that counts the spread as a source differs from the expected
records.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Records checked for one source
   * - ``spread_settled_hop``
     - Scales (2402 + 2c) / 2480. A source at 60 degrees elevation and a
       random azimuth at 40 dB, CTE length 20 with 1 us slots, packets 5 ms
       apart, eight on channel 0 and the ninth on channel 39
     - Packets 2 to 9
   * - ``spread_alternating``
     - Scales (2402 + 2c) / 2440. A source at 45 to 65 degrees elevation at
       30 dB, eight packets 1 ms apart alternating between channels 0 and
       39, the three tags at ``FORGET_SHIFT`` 1, 2 and 3
     - Packets 2 to 8
   * - ``spread_random_hops``
     - Scales (2404 + 2c) / 2440. A source at 20 to 60 degrees elevation at
       25 to 35 dB, 12 packets 20 ms apart, each on a random one of channels
       0 to 36
     - Packets 4 to 12

The model self-test ``dv/model/tests/test_spread.py`` runs the same three
inputs with its own seed and also checks the context's scale range over
restarts and merges and the floor of the spread limit against its
definition.

The cases of ``vectors_top_spread_edges.py`` below take the spread limit to
its edges. Each case sends six still tags (four in
``spread_reset_after_restart``) in distinct sets, one packet of each in turn,
1 ms apart at 40 dB with CTE length 20 and 1 us slots. Every other tag has a
second path 21, 25 or 30 dB below the first and 25 to 30 degrees away. Its
phase is drawn again for every snapshot group in a single bank and once a
packet in a dual bank. The scales are (2402 + 2c) / 2480 unless given, so a
context of channels 0 and 39 has a spread of 515 (0.0315). ``AGE_LIMIT`` is
0x3FFF_FFFF unless given. The testbench compares every record and context
write-back with the model. The vector writer counts every solve job again
with the model's source count, without the limit (spread 0) and with other
gains and ranges, and fails unless the case reaches the edges in the table.
A count is lowered when D with the limit is smaller than D without it.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Edges the vector writer requires
   * - ``spread_gain_edges``
     - Four packets of each tag alternating between channels 0 and 39 at the
       reset gain, then two after each write of ``SPREAD_GAIN`` 0, 1,
       0xFFFF, 0x01A0 and 0, each read back. Then a bank with the scales
       (11.47 + 2c) / 22.94 (0.5 to 3.9, a spread of 3.4) is committed, and
       each tag sends three packets at 0xFFFF and three at 0.
     - A count of two lowered at every gain. At gain 0 records counted
       higher than at the reset gain, because 0 is a gain of one and does
       not turn the limit off. At 0xFFFF a two-path record counted two at
       gain 0 and one here, and every record with a spread counted
       min(D, 1), also in the wide bank at both gains, which needs the full
       width of R.
   * - ``spread_smooth_dual``
     - Six packets of each tag alternating between channels 0 and 39 in a
       smoothing bank, then in a dual bank and then in a dual smoothing
       bank. In the dual banks the second path is turned 90 degrees in
       polarization.
     - A count of two lowered in each bank, and every solve job in the
       mode of its bank.
   * - ``spread_threshold_mode``
     - ``THRESH_MODE`` set, six packets of each tag alternating between
       channels 0 and 39.
     - A threshold count of two lowered.
   * - ``spread_reset_after_restart``
     - ``AGE_LIMIT`` 1,000,000. Six packets of each tag on channels 0, 13,
       26 and 39 in turn, a commit of the same image to the other bank and
       four packets on channel 20. Then six more packets across the band
       and, after a gap of ``AGE_LIMIT`` + 1 us, four on channel 20.
     - Counts lowered while the tags span the band. After each restart
       ``CTX_RESTART`` in the first record of each tag, no job with a
       spread, and a record whose count the range of 515 kept from before
       the restart would change.

``SPREAD_GAIN`` 1 sets the least significant bit only, and no eigenvalue
of these cases lies within 1/256 of a log2 unit of the floor, so gains 0
and 1 give the same records here. The order unit cases cover the floor
itself. ``order spread_limit`` draws spreads and spectra at random, and
``order spread_edges`` places eigenvalues exactly at the floor and one log2
LSB to either side, separates gains 0 and 1 and a gain with and without bit
15, and takes R to its largest value (order unit specification, section Test
vectors).

The cases of ``vectors_top_ports.py`` below check the interface rules at
the ports, with expected records from the model.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks beyond records and write-backs
   * - ``drained_irq``
     - ``IRQ_ENABLE`` holds ``DRAINED`` only. ``DRAIN`` is set with three
       jobs in flight, then from idle, then with the source masked.
     - ``irq`` low until the last record, then high with
       ``IRQ_STATUS.DRAINED`` and ``STATUS.DRAINED``. After the W1C clear
       ``irq`` is low and stays low for 500 cycles while ``STATUS.DRAINED``
       stays 1. With the source masked the bit is set and ``irq`` is low
       until ``IRQ_ENABLE`` is written
   * - ``param_at_grant``
     - Six writes placed with ``write_at_grant``: ``MIN_COUNT`` at offsets
       0, 1, -1 and 2, ``CTRL.FORCE_ACC`` at 1 and ``POWER_MIN`` at 0. Each
       placed packet is followed by one more packet.
     - The placed packet has the new value at offsets 0 and -1 (its grant is
       the cycle after the port takes its first beat, and the write's first
       access cycle is earlier) and the old value at 1 and 2. The next
       packet has the new value
   * - ``iq_throughput``
     - Four packets of CTE length 20 back to back from idle with
       ``s_axis_tvalid`` always high, then four of lengths 12, 16, 20 and 14.
     - In each group no refused first beat, no wait for the grant in the
       first two packets (packets 3 and 4 may wait while two jobs ahead of
       them have not reached the Jacobi array), and refusals from beat 3 on
       only in the drift hold of the interface specification (a packet whose
       first beat came within 180 cycles of the last beat before it, at most
       200 refused cycles in that packet), with ``hold_check``. No change of
       ``s_axis_tready`` between edges

The cases of ``vectors_top_status.py`` below write no-source and coherence
error records and run the ring in drop mode, again with expected records from
the model. Their vector writer also checks every model record against the
record rules of the interface specification (status, ``N_SRC``, ``N_SNAP``,
the context flags, ``COUNT``, zero peaks and reserved beat) and fails when a
packet does not get the status that the case needs. Each runs on the seeds
``nominal`` and ``second_walk``.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks beyond records and write-backs
   * - ``no_source``
     - A solved packet, then six noise-only packets with ``COHERENCE_MIN`` 0
       and ``OFFSET_MAX`` 0xFFFF so that they pass drift (one to four
       snapshots, one with 2 us slots, and one tag twice so that noise merges
       into noise), and a solved packet. Then two packets at 30 dB in
       threshold mode with ``THRESHOLD`` 0xFFFF, and one with the reset
       threshold.
     - At least four of the six noise-only records are ``NO_SOURCE`` (MDL
       may count a source in noise, and the record is then ``OK`` as in the
       model). Both packets at ``THRESHOLD`` 0xFFFF are ``NO_SOURCE``.
       ``REC_COUNT`` and ``ERR_COUNT``
   * - ``no_source_smooth``
     - As ``no_source``, in a smoothing bank at pitch 1
     - As ``no_source``
   * - ``no_source_reset``
     - Only the ring, the bank and ``ENABLE`` are written, so every parameter
       register and the other bits of ``CTRL`` keep their reset values. Five
       packets keep the header and the reference samples of a drawn packet
       and carry white noise in every switched sample (four, three, one, two
       and four snapshots, the two-snapshot one with 2 us slots, and the
       second and fifth on one tag, so that noise merges into noise). The
       carrier offset is drawn within 0.02 turn per microsecond, so that a
       step refined from noise stays inside the reset ``OFFSET_MAX``. A
       solved packet follows.
     - ``CTRL`` and the parameter registers read their reset values before
       the packets. At least three of the five noise records are MDL
       ``NO_SOURCE``. ``REC_COUNT`` and ``ERR_COUNT``
   * - ``coherence_error``
     - A packet whose reference samples are each turned by an independent
       random phase, two equal coherent paths 25 degrees apart whose fields
       cancel at the reference element (on a tag that holds a context), a
       scrambled reference with a saturated sample and one below
       ``POWER_MIN``, and one packet sent twice, with ``COHERENCE_MIN`` one
       step above and then equal to its own ratio as the drift specification
       computes it
     - ``ERR_COHERE`` records, ``ERR_SAT`` and ``ERR_POWER`` ahead of the
       coherence check, the boundary packet rejected and then solved, and the
       next packet of each tag restarting or merging as if the rejected
       packet had not come. ``PKT_COUNT``, ``REC_COUNT`` and ``ERR_COUNT``
   * - ``drop_mode``
     - A four-record ring with no consumer, ``IRQ_ENABLE`` holding ``DROP``
       only and ``RING_WATERMARK`` 3. In drop mode four records fill the
       ring, six packets follow back to back (three of them malformed), then
       six accumulate-only packets 400 cycles apart. Two packets are then
       aborted 20 cycles after the first one's TLAST, before either lookup.
       Software then frees the ring and sets stall mode, and of six more
       packets four are written and the fifth waits. Drop mode is set while
       it waits. Last, the ring is freed and two packets are written.
     - Exactly the 16 records that met the full ring are dropped, the two
       ABORTED ones included, and every written record equals the model's at
       its slot. ``CTRL`` keeps ``DROP_MODE`` through the abort, and
       ``ABORT_BUSY`` falls with no context write-back of the aborted jobs. ``RING_HEAD``,
       ``RING_DROPS``, ``PKT_COUNT``, ``REC_COUNT`` and ``ERR_COUNT`` (dropped
       errors included) after each phase, ``STATUS.RING_FULL``, the ``DROP``
       and ``WATERMARK`` bits and their clears, ``irq`` low before the first
       drop and high after it, no refused beat while the spaced packets are
       dropped, at least 2,000 cycles of ``RING_STALL_CYCLES`` in stall mode
       with no record retired, and ``RING_FULL_EVENTS`` 1 after the switch,
       as the ring writer specification counts full events in stall mode
       only

With the seeds ``nominal`` and ``second_walk``, 6 and 6 of the noise-only
packets of ``no_source`` have no source, and 5 and 6 of those of
``no_source_smooth``. In ``no_source_reset`` all five noise records of both
seeds are ``NO_SOURCE``, and the solved packet is ``OK``. The boundary
packets of ``coherence_error`` fail at ``COHERENCE_MIN`` 53,103 and 52,449
and pass one step lower. Both seeds of ``drop_mode`` drop exactly 16 records,
with no refused beat in the spaced group.

The tags of use case 3 are placed five or six to a set on 51 of the 64
sets, because 256 tags cannot overfill every set. A new tag is dealt from a
deck ordered set by set, so the tags of a set arrive close together and
evict each other. One packet in five repeats the tag before it, and one in
four repeats one of the last twelve tags. The vector writer prints how the
model's lookups chose their ways (matched, invalid way, stale victim or LRU
victim).

.. code-block:: sh

   make use-case-3 COUNT=2000 BUILD=DIR

writes the vector folder with ``dv/accuracy/use_case_3.py``, builds the
top-level testbench and runs it. ``LATE=0.5`` gives the late-stamped variant.

``make use-case-1-ci``, which ``make ci`` runs, is ``make use-case-1-rtl`` at
40 packets. Every record must equal the model's, and the angles must meet the
98% target, with every miss printed.

Angle tracking cases
~~~~~~~~~~~~~~~~~~~~

The cases of ``vectors_top_track.py`` and ``vectors_top_track_edges.py`` run
with ``TRACK_CTRL.ENABLE`` set, apart from the rounds that clear it, so every
``OK`` record carries the track fields of beat 7. The whole-block model
keeps the track store of the track unit specification and updates the track
of the job's context slot in packet order, also when it solves its jobs in
batches. It clears the slot of every ABORTED record with ``CTX_LOOKUP`` set,
the tracks of epoch 0 at a flip to epoch 0 and every track at a reset, which
is where the interface specification (section Angle tracking) places these
events whatever the timing. The vector writer prints the track fields of
every record, and it fails when a record does not get the track state or
update count that its packet is placed for. Every other case of the list runs
with tracking off, and its records have beat 7 zero.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks beyond records and write-backs
   * - ``track_basic``
     - Five tags in their own sets, one packet each in ten rounds 100 ms
       apart, ``AGE_LIMIT`` 50,000 us and ``TRACK_TIMEOUT`` 350,000 us. A
       walks slowly, sends a malformed packet in round 2 and a second packet
       300 us after its first in round 6. B moves 30 degrees or more after
       round 2. C comes from a far direction once. D pauses for 500 ms. E
       sends one packet with a second, stronger source far away. Round 4 runs
       with ``TRACK_CTRL.ENABLE`` clear. Then ``TRACK_CTRL`` is cleared by a
       write placed in the grant cycle of a packet of A and set by one placed
       in the cycle that takes the first beat of another
     - A is updated in every round. B coasts three times, restarts on the
       fourth miss and is updated from the new direction. C coasts once and
       is updated again. D restarts after the pause. E is updated from peak
       1. The malformed packet, the packets of round 4 and the packet after
       the placed clear have beat 7 zero, and the packets of the placed writes
       see tracking on
   * - ``track_use_case_3``
     - The packets, ring and consumer of ``use_case_3`` on the same seed,
       with tracking on
     - As ``use_case_3``
   * - ``track_eviction``
     - Seven tags of one set. A is tracked in its way, B, C and D fill the
       set, and E evicts A as an accumulate-only job (``MIN_COUNT`` 0xFFFF).
       B, C and D come again, so A returns to its old way. Then F, B and C
       evict in turn, and A comes once more
     - A restarts its context in its old slot and finds its own track there
       (updated). Every tag that takes a slot another tag has tracked starts
       a new track
   * - ``track_epoch``
     - Four tags in their own sets, two packets each, then three commits made
       with packets of every tag in flight (inside a packet, after a TLAST,
       and a commit of a bank whose load starts inside a packet), each
       followed by a packet of every tag. Replayed
     - Every record equals the model under its epoch
   * - ``track_abort``
     - One tag, aborted 20 to 11,000 cycles after the TLAST of its solve
       job (39 delays, 25 cycles apart from 5,100 to 5,650, where a lone job
       at 8 sweeps leaves search, passes track and writes its record), each
       abort followed by the tag's next packet. Replayed
     - Every record equals the model under the ``CTX_LOOKUP`` of its ABORTED
       predecessor. The replay fails unless aborts land both before and
       after the lookup
   * - ``track_drop_mode``
     - A four-record ring with no consumer in drop mode. A tag and three
       others fill it, three packets of the tag and one of another are
       dropped, the ring is freed and the tag's next packet is written
     - Exactly four records dropped, ``RING_DROPS`` and ``RING_HEAD``. The
       written record of the tag shows four updates, one for each dropped
       record
   * - ``track_write_error``
     - One tag, three packets, then a record answered with SLVERR, cleared by
       software and written again, then one more packet
     - ``STATUS.WRITE_ERR`` and HEAD while the writer halts. The retried record
       shows three updates and the next one four
   * - ``track_latency``
     - One packet of each of four tags, then four packets of the same tags
       back to back from idle at 8 sweeps, each updating its track
     - Latency at most 14,000 cycles
   * - ``track_walk_rtl``
     - A tag walking 1.5 degrees in azimuth and 1 degree in elevation every
       100 ms for 20 packets, ``AGE_LIMIT`` 50,000 us so every packet
       restarts its context, ``ALPHA`` 0x80 and ``BETA`` 0x2B
     - Every record after the first updates the track
   * - ``track_stress``
     - The session of ``top stress`` on the same seed (same packets, events
       and backpressure), with the tracking registers written, ``ENABLE``
       set, at every set-up. Replayed
     - As ``top stress``
   * - ``track_registers``
     - Reads of ``ID``, ``VERSION`` and the six tracking registers after
       reset. Writes of all ones to every read-only register, each of which
       must be refused, with every one but ``ID``, ``VERSION`` and
       ``STATUS`` read back as 0 afterwards. Writes and reads of the
       unmapped words 0x08C, 0x0A8 and 0x0AC and of the unaligned addresses
       0x091 and 0x096, and tracking register writes with strobes other than
       1111. Every tracking register written with four patterns, two random
       words and a walking one. Then seven tags in their own sets walk 0.3
       degree in elevation and 1 degree in azimuth every 100 ms, with
       ``AGE_LIMIT`` 50,000 us and the tracking registers written with their
       reserved bits set. After two rounds each tag serves one register
       (``TRACK_CTRL`` twice, for the gains and for ``ENABLE``): a write
       placed in the grant cycle, one placed in the cycle that takes the
       first beat, one made after the TLAST while the job is in flight, then
       a packet under the new value and one after the old value is written
       back. The ``TRACK_MISSES`` block runs at 7 on packets far from the
       track. An eighth tag then takes each field at its top bit alone
       (``ALPHA`` and ``BETA`` 0x80, ``TRACK_GATE`` 0x8000, ``TRACK_TIMEOUT``
       0x8000_0000, ``TRACK_DT_MIN`` and ``TRACK_HORIZON`` 0x80_0000,
       ``TRACK_MISSES`` 8 on a far packet), ``TRACK_GATE`` at the distance
       that its next record meets and one below it, ``TRACK_TIMEOUT`` and
       ``TRACK_DT_MIN`` at its gap of 100,000 us and one off it, and
       ``TRACK_MISSES`` 2 on three far packets. A reset ends the case.
       Written by ``vectors_top_registers.py``
     - Every read equals the model's register file, with reserved bits
       zero, and the reset values after both resets. Every refused access
       ends with PSLVERR, a refused read returns zero, and none changes a
       register. The writer replays the tracks and fails unless the record
       of each placed or in-flight write, each top bit and each threshold,
       or a later one of its tag, would change under the value its job must
       not see (the value without the bit, or the threshold one off). The
       gate at the distance updates and one below coasts, the timeout at
       the gap updates and one below restarts, and with two misses allowed
       the third far packet restarts
   * - ``spread_gain_register``
     - ``SPREAD_GAIN`` read after reset, written with each partial strobe,
       with four patterns, two random words and a walking one, then written
       and reset with a read placed two cycles after the release
     - The reset value, partial strobes refused without a change, every
       read-back equal to bits 15:0 of the write with bits 31:16 zero, and
       the reset value after the reset
   * - ``spread_gain_at_grant``
     - One tag with two sources 6 dB apart, its packets alternating between
       channels 0 and 39 so that its context has a spread. ``SPREAD_GAIN``
       0xFFFF and 0x01A0 written with ``write_at_grant`` at offsets 0, 1,
       -1 and 2, each placed packet followed by one more
     - Records equal the model's. The writer fails unless every packet
       granted under 0xFFFF counts one source and every packet under
       0x01A0 two or more, so each record shows which value its job took
   * - ``load_busy_edges``
     - Loads of a single-bank image into bank A and bank B with the memory
       always ready, completed and failed by an error on the last burst,
       and one failed on burst 5. ``BANK_STATUS`` is read back to back from
       eight beats before the end, starting 0 to 5 cycles late, so that a
       read has its first access cycle on every cycle from 3 before to 8
       after the last read beat
     - No read shows ``LOAD_BUSY`` 0 with a bank LOADING. The reads end on
       READY (``LOAD_DONE`` set) or FREE with ``LOAD_CAUSE`` 2 (``LOAD_ERR``
       set), and stay there
   * - ``load_status_poll``
     - Three rounds with the memory ready 100%, 70% and 40% of the time and
       the reads starting 0, 1 and 2 cycles after the start, each with
       ``load_poll`` on these loads: bank A from FREE and again from READY
       with ``LOAD_DONE`` still set, bank B failed by an error on the control
       word and then on beat 300 with ``LOAD_ERR`` still set, bank A failed
       on its last beat 543, bank B with a start of bank A written 8 reads
       in, bank A with a start of bank A written 5 reads in and an error on
       beat 400, and an image with sweep count 9 alone and with an error on
       its control word. Then bank B is committed, a start of bank B is
       written, bank A is loaded with bank B active, and a reset is asserted
       20 reads into a load of the READY bank A, followed by loads of both
       banks from FREE
     - The checks of ``load_poll``. The final states and causes are READY
       with 0, FREE with 2 for every bus error (also on a control word that
       is itself invalid), READY with 1 after the refused start, and FREE
       with 3 for the invalid sweep count. ``LOAD_DONE`` and ``LOAD_ERR``
       read as the loads set them. The start of the active bank ends with
       PSLVERR and leaves ``LOAD_BUSY`` 0, ``LOAD_BANK`` A and
       ``LOAD_CAUSE`` 1 (``COMMIT_BANK`` is not checked, because it has no
       meaning without a pending commit). After the reset ``BANK_STATUS``,
       ``IRQ_STATUS`` and ``EPOCH`` read 0
   * - ``track_gain_edges``
     - Sections of a few walking tags, each packet restarting its context,
       with ``ALPHA`` and ``BETA`` both 0, both 0xFF (with ``TRACK_DT_MIN`` 0,
       the largest ``TRACK_HORIZON`` and same-tag pairs 1 us and 0 us apart),
       0xFF and 0, and 0 and 0xFF. Then rates saturated over 1 us followed by
       gaps past the largest horizon, gaps one below, at and above the
       largest ``TRACK_DT_MIN``, and ``TRACK_HORIZON`` 0. The largest
       ``TRACK_HORIZON`` and ``TRACK_DT_MIN`` are written as all ones, and
       ``TRACK_CTRL`` once with its reserved bits set
     - Each section reads the six registers back with the bits they keep.
       With both gains 0 every updated or coasted record keeps the angles
       of its tag's NEW record. The records after the long gaps are updated
   * - ``track_gate_edges``
     - ``TRACK_GATE`` 0 against packets of one noise draw (so their peaks
       coincide) and of new draws, ``TRACK_GATE`` 0xFFFF against peaks more
       and less than 0xFFFF away, ``TRACK_MISSES`` 0 and 15 (the largest
       values written as all ones),
       ``TRACK_TIMEOUT`` 0 and 1 against gaps of 0, 1 and 2 us, timestamps
       across the wrap of 2^32 and one going back, also under the largest
       ``TRACK_TIMEOUT``
     - Each section reads the six registers back with the bits they keep.
       Each record gets its placed state. Repeated draws update with
       residual 0 under gate 0, the far peaks coast with residual 65535 under
       gate 0xFFFF, 15 coasts come before the restart
   * - ``track_capture_in_flight``
     - Four tags in turn, 36 packets. From packet 4 each packet sees one
       tracking field flipped between two extremes (``ENABLE``, ``ALPHA``,
       ``BETA``, gate, misses, timeout, ``TRACK_DT_MIN`` and horizon),
       written after the earlier packet's TLAST while its job runs. Six of
       the writes are placed 1 cycle before, at and 1 or 2 cycles after a
       first beat
     - The vector writer runs the model again with every job taking the
       next packet's values, as a capture that comes late would, and
       requires at least 8 records to differ in beat 7
   * - ``track_capture_held``
     - Four tags, then four rounds of one packet of each back to back from
       idle. The grant rule holds the fourth packet of a round while two
       jobs wait for jac, and ``STATUS`` shows the hold (``ACCEPTING`` and
       ``PKT_OPEN`` 0) before and after a write of ``TRACK_CTRL`` (tracking
       off), ``TRACK_GATE`` and ``TRACK_MISSES`` (both 0) or
       ``TRACK_TIMEOUT`` (0). In the last round the held packet waits
       through an abort, and tracking is switched off before ``ENABLE`` is
       written. Replayed
     - The held packet of each round sees the write (beat 7 zero, a new
       track, a new track), the other three do not. Tags whose ABORTED
       record has ``CTX_LOOKUP`` clear keep their tracks
   * - ``track_enable_toggle``
     - Tags A, E, F, G and H in one set and B, C, D and K in others, 100 ms
       rounds, ``AGE_LIMIT`` 50,000 us and ``TRACK_TIMEOUT`` 250,000 us.
       ``ENABLE`` is cleared by a write placed at the first beat of round 1
       and set by one in the grant cycle of the first packet of round 2,
       both with jobs in flight. With tracking off, E takes A's stale way
       and C comes from far away. G then sends an accumulate-only packet,
       K a no-source one (threshold mode, ``THRESHOLD`` 0xFFFF) and later an
       offset error, each with tracking on
     - A returns to its way and finds its own track (updated once). C is
       updated with its count unchanged by the far packet. B, G and K start
       new tracks, as the records with tracking off, without a source,
       accumulate-only or in error did not refresh them. E and A take the
       way from each other and start new tracks
   * - ``track_modes``
     - Two-path and three-path tags in a smoothing bank, batches of
       accumulate-only packets (``FORCE_ACC``) closed by a solve with one
       batch left unsolved (``TRACK_TIMEOUT`` 150,000 us), then a dual bank
       and a dual smoothing bank with two coherent paths, each after a
       commit
     - A track follows peak 1 or 2 where it is nearer. The tag whose solve
       was skipped starts a new track, the other is updated. Every tag
       starts a new track after each commit
   * - ``track_angle_corners``
     - A tag at the zenith, whose first two packets are chosen among noise
       draws (solved in the model) so that the update leaves u = v = 0 with
       ``ALPHA`` 0x80, then two packets of it from 45 degrees and one from
       the zenith again. A tag crossing azimuth 0 both ways. A tag walking
       down to 88 degrees from the zenith, then coasting on its rate with
       peaks far away
     - The second zenith record reports azimuth 999. The far packets
       coast, although their empty peak slots (all zero) would lie at the
       zenith, and the next zenith packet updates from peak 0. Every record
       across azimuth 0 is updated. The coasting track reports elevation 900
   * - ``track_updates_saturate``
     - One tag, 260 packets 100 ms apart
     - ``TRK_UPDATES`` counts to 255 and stays there
   * - ``track_reset``
     - Three tags, two packets each, a reset at idle, the same bank
       committed again (epoch 1 again) and two more packets each, five
       tracking registers away from their reset values, a reset with a
       tracked job of every tag in flight, then a set-up that writes only
       ``TRACK_CTRL``. Replayed
     - The read of ``TRACK_CTRL`` and of ``TRACK_GATE`` in the first cycles
       after the resets give their reset values. The first record of every
       tag after a reset starts a new track
   * - ``track_abort_table``
     - Four tags, then seven rounds of one packet of each tag back to back
       and an abort 300 to 11,000 cycles after the fourth TLAST, each round
       followed by a packet of every tag. Replayed
     - Every record equals the model under the ``CTX_LOOKUP`` bits of the
       ABORTED records
   * - ``track_stress_moving``
     - The tracked stress session of the seed (see Tracked stress): random
       tracking registers, rewritten like the parameters, a slowly moving
       direction for each tag with outliers and jumps, and six runs of good
       packets of a few tags. Replayed
     - As ``top stress``
   * - ``track_stress_hop``
     - The session of ``track_stress_moving`` on the same seed with hopping
       channel scales (see Stress with hopping channel scales). Replayed
     - As ``top stress``

.. list-table:: Results of the tracking cases
   :header-rows: 1

   * - Case and seed
     - Records
     - Outcome
   * - ``track_basic`` nominal
     - 43
     - 7 new, 28 updated, 4 coasted and 4 with beat 7 zero, each as placed
   * - ``track_use_case_3`` sustained_walk
     - 96
     - 53 new and 43 updated. Solve interval 2,991 cycles mean against 2,992
       for ``use_case_3`` on the same design and seed
   * - ``track_eviction`` nominal
     - 15
     - A returned to its slot after the accumulate-only eviction and was
       updated there. 7 new, 7 updated, 1 accumulate-only
   * - ``track_epoch`` nominal
     - 36
     - At each of the three flips, three jobs of the old epoch were still
       in flight, and their records updated the tracks of that epoch. The
       first packet of every tag after a flip restarted its context and
       started a new track (12 in all). 16 new and 20 updated records
   * - ``track_abort`` nominal
     - 81
     - 23 ABORTED (3 without a lookup, 20 with a lookup and a write-back)
       and 16 aborts after the record. The tag's next packet starts a new
       track after each of the 20 and is updated after the others. Run again with the chain probe (``+chain``), 18 aborts came
       before the job's result reached track, 5 while it was in track and
       16 after it had left
   * - ``track_drop_mode`` nominal
     - 10
     - 4 dropped. The written record of the tag shows 4 updates
   * - ``track_write_error`` nominal
     - 5
     - The retried record shows 3 updates and the next one 4
   * - ``track_latency`` nominal
     - 8
     - 4 new, then 4 updated back to back, 11,105 cycles at most
   * - ``track_walk_rtl`` nominal
     - 20
     - 1 new, then 19 updated
   * - ``track_stress`` mixed_walk, stress_walk_010, stress_walk_047
     - 85, 92, 93
     - Every record equals the model, with 29, 21 and 19 new, 6, 4 and 3
       updated and 11, 4 and 5 coasted tracks, and 10, 15 and 10 ABORTED
       records, 6, 8 and 4 of them with a lookup. The stress packets come
       from random directions, so few records update a track
   * - ``track_registers`` nominal
     - 71
     - Every read and record as the model gives them. 12 new, 49 updated, 9
       coasted and 1 with beat 7 zero (the packet after ``ENABLE`` was
       cleared with a job in flight). Each of the 42 probed records would
       differ under the other value. 370,000 cycles, 27 s with its vectors
   * - ``track_gain_edges`` nominal
     - 75
     - 13 new, 51 updated and 11 coasted. 12 records with both gains 0
       kept the angles of their NEW record. The saturated rates predict
       azimuth 315 and 135 degrees at elevations 90 and 54.7 degrees
   * - ``track_gate_edges`` nominal
     - 54
     - 15 new, 18 updated and 21 coasted, each as placed
   * - ``track_capture_in_flight`` nominal
     - 36
     - 16 new, 14 updated, 2 coasted and 4 with beat 7 zero. 16 records
       change when each job takes the next packet's values. Every placed
       write landed at its offset
   * - ``track_capture_held`` nominal
     - 24
     - 7 new, 12 updated and 5 with beat 7 zero, 3 of them ABORTED (1 with
       a lookup). The held packets show the written values
   * - ``track_enable_toggle`` nominal
     - 27
     - 13 new, 6 updated and 8 with beat 7 zero, each as placed
   * - ``track_modes`` nominal
     - 59
     - 11 new, 28 updated and 20 with beat 7 zero (16 accumulate-only and a
       coherence error among them)
   * - ``track_angle_corners`` nominal
     - 29
     - 3 new, 19 updated and 7 coasted. Azimuth 999 at the zenith, and
       elevations 89.6 then 90 degrees while the track coasts
   * - ``track_updates_saturate`` nominal
     - 260
     - 1 new and 259 updated, the last 5 with 255 updates
   * - ``track_reset`` nominal
     - 21
     - 9 new, 10 updated and 2 coasted, 3 jobs lost to the second reset
   * - ``track_abort_table`` nominal
     - 64
     - 17 ABORTED (11 with the write-back and 6 without), 21 new and 26
       updated records
   * - ``track_stress_moving`` coasting_walk, turning_walk
     - 160, 148
     - Every record equals the model. Of 94 and 89 ``OK`` records, 12 and 13
       started a track, 44 and 39 updated one, 9 and 19 coasted, and 29 and
       18 restarted one (5 and 2 after misses, 11 and 8 after a reset, 9 and
       2 after a commit, 2 and 0 after an abort, 1 and 6 after a timeout, and
       1 and 0 after an eviction). The two seed names were picked from six
       tried names, all of which passed, as the two whose records show every
       track outcome

The model's self-test ``test_track_registers.py`` reads the register map,
the tracking register table and the record table of the interface
specification and the software header ``sw/sdw_regs.h``, which is written by
hand, not generated. It requires the document, the header and the model to
agree on the offsets, fields, reset values and access of the six tracking
registers, on ``ID`` and ``VERSION`` and on the fields of beat 7 and the codes
of ``TRK_STATE``. For the eight parameter registers ``FORGET_SHIFT`` to
``SPREAD_GAIN`` it requires the document, the header and the model's reset
values to agree on offset and reset value, every one to be RW, and each
register's bits to match the width of its field of ``sdw_job_param_t``. The header gives no access types, so access is checked
between the document and the model only. A table row or header line that the
test cannot parse fails it. The test also compiles the header with the C
compiler of the machine and compares the values that C computes with the
parsed ones.

With the reset gains (``ALPHA`` 0x40, ``BETA`` 0x10) the model's track of the
walk in ``track_walk_rtl`` is updated once, coasts three times and restarts,
every five packets, because the rate learnt from one update leaves the next
peak outside the gate. The case therefore sets higher gains.

``make epoch-wrap TRACK=1`` runs ``epoch_wrap`` with tracking on (case
``epoch_wrap_track``), outside CI like the plain run. Run with ``JOBS=1``, it
passed in 29 minutes with the wrap at cycle 62,223,642. The packets of T and
U granted before the flip to epoch 0 updated their tracks of epoch 0xFFFF
(two and one updates), T, U and the third tag then started new tracks under
epoch 0, and T was updated again. All 10 records and write-backs equal the
model.

Every track test takes its expected values from the model, so the model's
track arithmetic is also compared with an independent reference
(``dv/model/tests/track_independent_reference.py``), written from the track
unit specification and the interface specification alone.
``dv/model/tests/test_track_independent.py`` compares the two through the
model's public functions, step by step and record by record. The comparison
covers the CORDIC and table constants, every reciprocal seed, the reciprocal
of every dt below 2^20 and of every mantissa at the exponents above, unit
vectors of every azimuth at five elevations (the zenith and the horizon
among them) and of every elevation at the quadrant edges, angles of random, largest and degenerate vectors, the filter step on
random words with the gate, DT_MIN, horizon and timeout edges and saturating
rates, and record sequences with clears, epoch wraps, sweeps and resets. It
runs in about 15 seconds. With ``SDW_TRACK_EXHAUSTIVE=1`` it also compares
the unit vectors of all 3,243,600 peaks (about 4 minutes), which passed once
and is skipped in CI. The model and the reference agree in every comparison.

Randomized stress
~~~~~~~~~~~~~~~~~

The directed cases each place one kind of event. The case ``top stress``
mixes them at random in one run, to find hangs and corrupted records that no
directed case reaches. Its vector writer
(``dv/model/sdw_model/vectors_top_stress.py``) draws the whole session from
the seed name, and the record checks are those of the replay above. Run

.. code-block:: sh

   make stress SEEDS=200

to run the seeds ``stress_walk_001`` to ``stress_walk_200``, two at a time
(``STRESS_JOBS``), in ``BUILD/stress``. The target is outside CI, and
``dv/tests.list`` runs three fixed seeds of it. With ``TRACK=1`` the target
runs the tracked session of each seed instead (see Tracked stress below).
With ``HOP=1`` it runs the session with hopping channel scales,
``top stress_hop``, or ``top track_stress_hop`` with ``TRACK=1`` as well
(see Stress with hopping channel scales below).
After the seeds, ``dv/accuracy/stress_summary.py`` prints the totals of the
passing seeds from their logs: records by status and by track state, records
dropped, packets cut by a reset, the track updates, the counts of the spread
limit and the longest latency with its seed, segment and packet. A seed whose log lacks one of these
replay lines fails the target, as a failing seed does.

Each seed draws its own setting:

.. list-table::
   :header-rows: 1

   * - Setting
     - Range
   * - Ring
     - 1, 2, 4, 8, 16, 64, 256 or 1,024 records, in stall mode except in
       the ``drop_phase`` event
   * - ``RING_WATERMARK``
     - 0 (off) in three segments of ten, otherwise 1 to the ring size or 6,
       whichever is smaller, drawn at every reset
   * - Consumer (``consumer``)
     - HEAD copied to TAIL every 150, 1,500, 3,000 or 6,000 cycles, paused
       for 3,000 to 30,000 cycles once. In half of the seeds
       (``consumer_partial``) each pass comes after a random 1 to 2 periods
       and frees a random part of the records written
   * - Memory ready share
     - 25% to 100% on each channel, redrawn from 20% to 100% before about
       three events in ten
   * - IQ source valid share
     - 50% to 100%, redrawn from 40% to 100% in the same way, and gaps of up
       to 4,000 cycles before one packet in five. In three seeds of ten the
       source drives the port a quarter cycle after the edge (``mid_cycle``)
   * - Interrupts
     - Every source enabled in ``IRQ_ENABLE`` and served by the interrupt
       handler described below
   * - Register probe (``probe``)
     - A random register about every 40, 200 or 800 cycles
   * - Parameters
     - Each parameter register at its reset value or, half of the time, at
       one of two or three other values, drawn at every reset and at the
       ``parameters`` event, which also draws ``FORCE_ACC`` and
       ``THRESH_MODE``
   * - Banks
     - A new image for every commit and reset: sweeps 4 to 8, field of view 1
       to 30 steps, pitch 0.96, 1 or 1.04, and smoothing mode in three banks
       of ten (pitch 1) in both modes. The first bank of a seed is dual with
       probability 0.4, and each later bank takes the other mode with
       probability 0.5, so commits flip between single and dual banks. The
       32 ports of a dual bank follow element blocks, alternating feeds or
       one random permutation repeated every sweep, drawn per bank. Half of
       the banks of the same mode as the one before keep its switching map
       and calibration, so that packets in flight across a flip stay valid.
       Images are placed 16 KB apart

The tags are ten addresses in two sets, five to a set so that lookups evict,
and four addresses alone in their sets. A packet repeats the tag before it
with probability 0.25 and one of the last eight tags with probability 0.35.
Timestamps start at a random point of the 32-bit range and advance 50 to
3,000 us a packet. A packet that another tag of its set follows is stamped
further back than ``AGE_LIMIT`` with probability 0.5, and any other packet
with probability 0.05, so that a miss can evict the way of the job just
before it while that job's write-back is pending. On a single bank a good
packet has 1 to 4 snapshots with 1 us slots or 1 to 2 with 2 us slots. On a
dual bank it has one or two whole sweeps with 1 us slots (CTE length 10 to
20) or one with 2 us slots (18 to 20), and about one in eight has 16 to 31
switched beats (length 6 to 9 at 1 us, 10 to 17 at 2 us) and gets
``ST_ERR_LENGTH``. The source polarization is uniform on the Poincare
sphere, with at least a quarter of the power on the reference port's feed in
four packets of five and no floor in the fifth. In a smoothing bank half of
the packets carry two coherent paths, of one polarization in a dual bank.
One packet in four is malformed with one fault drawn from this
table:

.. list-table::
   :header-rows: 1

   * - Fault
     - Packet
   * - ``flags``
     - Wrong TUSER flags on a random beat
   * - ``tlast_beat0``, ``tlast_beat1``
     - TLAST on beat 0 or 1
   * - ``length_range``, ``too_short``
     - Length field 0, 1 or 21 to 31, or a length that gives N_sw below 16,
       or below 32 on a dual bank
   * - ``too_long``
     - One to five switched beats after the expected last beat
   * - ``ref_antenna``
     - A reference beat with another antenna index
   * - ``unmapped``
     - A switched beat with an unmapped antenna index. A dual bank maps every
       index, so there it is drawn as ``repeated``
   * - ``repeated``, ``repeated_partial``
     - A port repeated within a whole sweep (16 or 32 beats), or within the
       trailing partial sweep
   * - ``truncated``
     - TLAST on a beat from 2 to 9 + N_sw
   * - ``truncated_early``
     - TLAST on beat 2, 3 or 4, drawn only by the ``short_packets`` event
   * - ``saturated``
     - One sample that drift uses at 32767, -32768 or -32767, the trailing
       beats of a one-sweep packet included
   * - ``low_power``, ``incoherent``, ``offset``
     - Samples of magnitude 3 or less, reference samples of random phase, or
       a phase step 0.16 to 0.24 turn/us off the tone
   * - ``header_index``
     - Random antenna indices on the header beats, which are not checked

The run is a shuffled list of events, each of the first table at least
once, and 14 more drawn from a list that repeats the common ones. Before
each event a batch of one to five packets is released, and the event then
waits until a random packet of the batch has been sent, plus a delay of 0 to
50, 50 to 800 or 800 to 9,000 cycles. A final batch of three to five packets
ends the run.

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - ``commit_after_tlast``, ``commit_mid_packet``, ``commit_during_load``, ``commit_load_mid_packet``
     - The four commit kinds of ``epoch_commits``
   * - ``abort``, ``abort_with_commit``
     - An abort, with ``ENABLE`` written at once or after ``ABORT_BUSY``
       clears, and in the second kind a commit of a READY bank just before it
   * - ``burst_abort``
     - Five to eight packets with the source always valid, which fill the job
       table, and an abort 0 to 400 cycles after one of the last TLASTs
   * - ``abort_in_drain``
     - ``DRAIN`` set, an abort 0 to 3,000 cycles later, ``STATUS.DRAINED``
       awaited, then ``ENABLE`` alone
   * - ``reset``
     - A reset in traffic, or while a bank loads, with a read of ``ID`` or
       ``FORGET_SHIFT`` placed against its end, then set-up as at the start
   * - ``abort_then_reset``
     - A reset 0 to 120 cycles after an abort, while its ABORTED records may
       still retire
   * - ``drain``, ``enable_toggle``
     - ``DRAIN`` set until ``STATUS.DRAINED``, or ``ENABLE`` cleared for up
       to 3,000 cycles, then ``ENABLE`` alone
   * - ``short_packets``
     - Four to eight packets with the source always valid, six in ten of them
       one to five beats long (``tlast_beat0``, ``tlast_beat1`` or
       ``truncated_early``), then within 30 cycles of a random TLAST a commit
       of a READY bank or an abort. A first beat waits in the port stage with
       one more beat, so this puts several packet boundaries into the stage
       at once
   * - ``consumer_pause``
     - The consumer stops for 3,000 to 30,000 cycles, so the ring fills and
       the engine stalls back to the IQ port
   * - ``parameters``
     - Once every record is in, new parameter values and ``CTRL`` bits,
       which the replay applies from the next packet
   * - ``parameters_in_flight``
     - One to three packets whose jobs stay in flight, then one to three
       writes of a parameter register or of ``FORCE_ACC`` and
       ``THRESH_MODE``, each placed by ``write_at_grant`` 1 cycle before to
       2 cycles after the port takes the first beat of the next packet. The
       replay applies a write placed at -1 or 0 from that packet and one
       placed at 1 or 2 from the packet after it (interface specification,
       Parameters)
   * - ``drop_phase``
     - Once every record is in, ``DROP_MODE`` set, the consumer stopped in
       seven phases of ten, three to eight packets, the consumer restarted
       after a random packet and delay, and ``DROP_MODE`` cleared once every
       packet has retired. The packets of the phase form a drop range of the
       replay
   * - ``write_error``
     - One or two record bursts answered with SLVERR, under one to three
       packets. The interrupt handler clears ``WRITE_ERR``, and the writer
       must send the same record to the same slot again
   * - ``failed_load``
     - A load of the free bank whose read burst 4 to 34 of a single image,
       or 4 to 64 of a dual one, is answered with SLVERR, under one or two packets, and in half of them a ``COMMIT`` of
       that bank while it loads. ``BANK_STATUS`` must then show the bank FREE,
       no load or commit pending and cause 2
   * - ``wait_done``
     - Wait for every record

A seed passes when the testbench and the replay pass. The replay checks
every record against the model under its epoch and every context write-back
against the model's merge, as described above. The testbench adds these
checks:

- The register probe reads a random register of ``ID``, ``VERSION``,
  ``CTRL``, ``STATUS``, ``EPOCH``, ``IRQ_STATUS``, ``BANK_STATUS``, the ring
  registers and the three counters. Fixed values and reserved bits must be
  as the register map gives them. ``STATUS`` must show at most four jobs
  and ``DRAINED`` only with no job and no open packet. ``BANK_STATUS`` must
  show states 0 to 4, and while ``ACTIVE_VALID`` is set exactly one ACTIVE
  bank, the one ``ACTIVE_BANK`` names, and none otherwise. Every seed holds
  the ``drop_phase`` and ``write_error`` events, so the probe leaves
  ``RING_DROPS``, ``DROP`` and ``WRITE_ERR`` to the final counters and the
  interrupt counts below.
- Between resets, ``EPOCH``, HEAD, TAIL and every counter must never fall
  from one read to the next. ``REC_COUNT`` must be at least the
  ``ERR_COUNT``, and ``PKT_COUNT`` at least the ``REC_COUNT``, read before
  it. ``RING_STALL_CYCLES`` must be at least the ``RING_FULL_EVENTS`` read
  before it, HEAD at least the TAIL read before it, and TAIL no more than
  the ring size behind the HEAD read before it.
- After the last record, ``check_counters`` compares the counters of the
  last reset segment with the records (see the ``expect.txt`` keys).
- The cycle watchdog ends the run at 1,500,000 cycles plus 8,000 and the
  consumer period for every packet, at least five times the length of any
  passing seed of the last run, and every poll fails after 400,000 cycles.
  A hang therefore fails the seed.

The interrupt handler of the testbench waits for ``irq``, reads
``IRQ_STATUS`` and writes the bits it read back to clear them. ``irq`` high
with no enabled source set fails the seed. ``WATERMARK`` is set again in
every cycle the ring stays at the mark, so the handler masks it in
``IRQ_ENABLE`` once seen, and the consumer clears and enables it again after
a pass that leaves the ring below the mark. The handler logs every read
and the flips (see the event lines above), and the replay then checks these
counts in every part between resets:

.. list-table::
   :header-rows: 1

   * - Source
     - Times seen
   * - ``LOAD_DONE``, ``LOAD_ERR``, ``COMMIT_DONE``, ``COMMIT_ERR``,
       ``DRAINED``
     - Exactly the loads completed, the loads failed, the commits, the
       commits dropped with a failed load, and the ``drain`` and
       ``abort_in_drain`` events of the part
   * - ``WRITE_ERR``
     - Exactly the error responses injected, which must also equal the error
       responses logged
   * - ``DROP``
     - At most the records dropped, and at least once if any was dropped
   * - ``WATERMARK``
     - Never if the occupancy, worked out from the record and TAIL logs with
       8 cycles of slack, cannot have reached the mark, and at least once if
       it surely did

In a part that a reset ends, every count is an upper bound only, because
the reset can come before the handler has read an event.

The replay also checks, in the last part, that ``ERR_COUNT`` equals the
error records written plus the dropped jobs that the model gives an error
status, and it times every record against the 14,000-cycle limit of the
interface specification (section Drift hold and latency), from the TLAST
logged for its packet to the record's line of the log, which comes at most
one cycle after the write response. These records are not timed, and the
replay prints how many of each kind it left out:

- Records whose interval from TLAST to write response overlaps a time when
  the ring was full or within 8 cycles of it outside drop mode. The writer
  then waits on software, and the engine stalls behind it (interface
  specification, The ring).
- Records whose interval holds a write error response. The writer is halted
  until software clears ``WRITE_ERR`` (same section).
- Records of packets shorter than three beats. Their TLAST can enter the
  port stage while the first beat still waits for its grant, which
  ``ENABLE``, ``DRAIN``, an abort or a commit hold can hold back (sections
  Flow control and the grant and Job control).

The stress cases leave out, by design, the epoch wrap, which needs 65,536
commits and has ``make epoch-wrap`` of its own, and a bank whose reference
antenna is not mapped. Drop mode is set only from one idle engine to the
next, with no abort, reset or commit inside, because the replay could not
tell a dropped ABORTED job, whose context the abort invalidates, from a
normal one. A record that waits on a full ring when ``DROP_MODE`` is set is
therefore never seen. Write errors come with no abort or reset before the
retry, so an abort of a halted writer is not drawn. Parameter writes in
flight are only the placed ones, each seen from a packet that the placement
fixes, so a write while a first beat waits in the port stage is not drawn.
Packets are drawn on the active bank's map, so a packet that a flip moves to
a bank with another map gets an antenna error record, which the model then
expects.

.. list-table:: Stress runs
   :header-rows: 1

   * - Run
     - Seeds
     - Outcome
   * - ``make stress SEEDS=200 JOBS=2`` with dual banks drawn, on the final
       release 1.1 design
     - ``stress_walk_001`` to ``stress_walk_200``
     - Every seed passed. 18,163 records equal the model, 9,441 of them with
       ``DUAL`` (2,097 ``OK``, 500 ``ACCUMULATED``, 46 ``NO_SOURCE``, 1,462
       ``ABORTED`` and 5,336 error records) and 4,035 with ``REF_OUTSIDE``,
       and 335 were dropped. 7,224 context write-backs equal the model's
       merge, and 272,937 probe reads passed. Of the records, 11,177 were
       timed (5,747 dual, 5,430 single), at most 11,151 cycles
       (``stress_walk_097``, a single bank) and at most 10,958 for a dual
       record (``stress_walk_073``). 4,959 were not timed because of a full
       ring, 587 because of a write error and 1,440 as packets under three
       beats. 232 packets were cut by a reset. The run took 33 minutes
   * - ``make stress SEEDS=200 JOBS=2`` with dual banks drawn, on the design
       before the grant rule of the interface specification
     - ``stress_walk_001`` to ``stress_walk_200``
     - Every seed passed. 18,152 records equal the model, 9,451 of them with
       ``DUAL`` (2,087 ``OK``, 491 ``ACCUMULATED``, 47 ``NO_SOURCE``, 1,548
       ``ABORTED`` and 5,278 error records) and 4,021 with ``REF_OUTSIDE``,
       and 336 were dropped. 7,133 context write-backs equal the model's
       merge, and 271,857 probe reads passed. Of the records, 11,153 were
       timed (5,747 dual, 5,406 single), at most 13,808 cycles
       (``stress_walk_097``, a single bank) and at most 13,446 for a dual
       record (``stress_walk_164``). 4,968 were not timed because of a full
       ring, 591 because of a write error and 1,440 as packets under three
       beats. 223 packets were cut by a reset. A seed took about 13 seconds
   * - ``make stress SEEDS=200``, release 1.0
     - ``stress_walk_001`` to ``stress_walk_200``
     - Every seed passed. 18,116 records of 19,575 packets equal the model
       (5,505 ``OK``, 181 ``NO_SOURCE``, 1,769 ``ACCUMULATED``, 3,247
       ``ABORTED`` and 7,414 error records of all eight error statuses) and
       345 dropped, with 546 resets, 2,442 flips, 8,553 context write-backs
       equal to the model's merge, 760 placed parameter writes and 264,329
       probe reads. The handler saw ``WATERMARK`` 5,052 times, ``LOAD_DONE``
       2,442, ``LOAD_ERR`` 359, ``COMMIT_DONE`` 2,442, ``COMMIT_ERR`` 191,
       ``DRAINED`` 569, ``WRITE_ERR`` 576 and ``DROP`` 281 times. Of the
       records, 10,946 were timed, at most 13,752 cycles
       (``stress_walk_085``), and 5,099 were not because of a full ring,
       615 because of a write error and 1,456 as packets under three beats.
       A seed ran for at most about 561,000 cycles and took at most 16
       seconds with its vectors and replay
   * - ``dv/run_tests.py --jobs 2`` on a list of ``stress_walk_201`` to
       ``stress_walk_400``
     - ``stress_walk_201`` to ``stress_walk_400``
     - 197 passed. Three failed on faults of the replay, listed below, and
       passed when the fixed replay was run again on their folders, as did
       the folders of the 200-seed run and of every other replayed
       top-level case. Over the 197, 17,760 records equal the model and 405
       were dropped, 10,310 records were timed at 13,854 cycles at most
       (``stress_walk_273``), and a seed took at most 20 seconds
   * - ``make stress SEEDS=150``, then ``stress_walk_151`` to
       ``stress_walk_200`` by ``dv/run_tests.py`` on the same build, before
       the ``drop_phase``, ``write_error``, ``failed_load`` and
       ``parameters_in_flight`` events, the interrupt handler and the
       latency check were added
     - ``stress_walk_001`` to ``stress_walk_200``
     - Every seed passed. 15,147 records of 16,530 packets equal the model
       (3,880 ``OK``, 149 ``NO_SOURCE``, 1,412 ``ACCUMULATED``, 3,602
       ``ABORTED`` and 6,104 error records of all eight error statuses), with
       635 resets, 2,711 flips, 6,498 context write-backs equal to the
       model's merge and 323,718 probe reads. A seed ran for 160,000 cycles
       on average and 569,000 at most, at most a fifth of its watchdog, and
       took at most 50 seconds with its vectors and replay
   * - ``make stress SEEDS=200``, before the ``short_packets`` event was
       added
     - ``stress_walk_001`` to ``stress_walk_200``
     - 197 passed. 12,424 records of 13,704 packets equal the model, with 619
       resets, 2,470 flips, 6,003 context write-backs and 261,139 probe
       reads, counted over 193 of the passing seeds. Three seeds failed on
       faults of the checking, listed below, and passed on their own
       vectors after the fixes
   * - ``python3 dv/run_tests.py --unit top --jobs 2``
     - ``mixed_walk``, ``stress_walk_010``, ``stress_walk_047`` of
       ``dv/tests.list``
     - Passed, in 7 to 8 seconds each on the shared host, vectors and
       replay included, together with the other 44 top-level cases on the
       same testbench

In the run with dual banks before the grant rule, the longest latency,
13,808 cycles, belongs to packet 42 of ``stress_walk_097``, the fourth of
four packets of one tag sent back to back right after an abort in a single
bank, with two or three sources each and the memory ready about 30% of the
time. It is the shape of the release 1.0 worst case with other draws. With
the grant rule the same packet is the worst again, at 11,151 cycles, 2,849
inside the limit. Both runs draw the same stimulus seed by seed, and their
counts differ a little because the timing moves which packets are aborted,
dropped or cut by a reset. Dual records fail the power and coherence checks more often
than single ones (1,224 ``ERR_POWER`` records of dual jobs against 279 of
single ones), because the reference port receives only its feed's share of
the source and the seeds draw ``POWER_MIN`` and ``COHERENCE_MIN`` up to
0x3000000 and 0xE000, so the run has fewer write-backs than release 1.0.
Every such record equals the model. The three stress rows of
``dv/tests.list`` (``mixed_walk``, ``stress_walk_010`` and
``stress_walk_047``) now draw dual banks too, with 15, 46 and 63 dual records
of 85, 92 and 93, and pass.

No run found a record or a write-back that differs from the model, a
broken register rule, a wrong interrupt count, a latency above the limit or
a hang, so no stress case is listed in ``dv/known_failures.list``. The
replay's new checks were tried on the vectors and logs of passing seeds:
with one ``LOAD_DONE`` more expected, with the limit lowered to 12,000
cycles (on ``stress_walk_085``) and with the drop ranges removed (on
``stress_walk_005``), each replay failed with the matching message. The
earlier failures were all in the checking, and each was fixed:

- The replay bounded the grant of a dropped packet shorter than three beats
  only by the next beat taken, which came after a later flip, so the epoch
  of the dropped job looked ambiguous (``stress_walk_257``,
  ``stress_walk_305``). The ``CTRL`` write that ends the drop range now
  bounds it too.
- The replay refused a case with a smoothing bank when no packet of the
  case gave a different model record with ``SMOOTH`` set and clear, which
  happened when the only packet granted under the one smoothing bank of
  the seed was malformed (``stress_walk_392``). The test now runs only when
  some solve or accumulate record was made under a smoothing bank.

- The replay judged an ABORTED record against every abort after its grant,
  so a record of one abort that retired just after a second abort looked
  released too early (``stress_walk_123``).
- A first beat or a write response taken at the edge that asserts reset was
  logged after the reset, so the replay put it in the part after it and
  matched every later record of that part with the wrong packet
  (``stress_walk_152`` and ``stress_walk_157``).
- Before the 200-seed run, the replay bounded the grant of a packet shorter
  than three beats at two cycles after its first beat, although that beat
  can wait in the port stage, and it required the first smoothing bank of a
  case to change some record, which fails when no packet drawn on that
  bank's map was sent. A generator fault, a wait for records that a reset
  had dropped, was also found and replaced by ``wait_done``.

The watchdog was tried once on a copy of ``mixed_walk`` whose memory
is held not ready from the last release of packets on (``mem_ready 0``
before its last ``send``). The run ended at the watchdog after 2,135,701
cycles with 64 of 72 records, as a hang should.

Tracked stress
~~~~~~~~~~~~~~

The case ``top track_stress`` writes the tracking registers with ``ENABLE``
set into the plain stress session, but its packets come from random
directions, so few of its records update a track. The case
``top track_stress_moving`` gives each tag a direction of its own that moves
slowly, so that tracks start, update, coast and restart across the aborts,
resets, commits and epochs of the session. Run it over named seeds with

.. code-block:: sh

   make stress SEEDS=40 TRACK=1

which runs ``top track_stress_moving`` on the seeds ``stress_walk_001`` to
``stress_walk_040`` in ``BUILD/stress``, two at a time, and prints the same
totals as the plain run. Without ``TRACK=1`` the target runs the plain
session, whose draws are those it made before the tracked session was
added. The vector folders of ``stress_walk_001``, ``stress_walk_002``,
``stress_walk_007`` and ``mixed_walk`` of ``top stress``, and of
``stress_walk_003``, ``stress_walk_010`` and ``mixed_walk`` of ``top
track_stress``, were compared file by file with those of the earlier
generator and are identical. The additions of the tracked
session draw from a generator of their own, but the runs of good packets
below draw their packets from the seed's generator, so a tracked session
sends more packets than the plain session of its seed and is not the same
traffic.

.. list-table::
   :header-rows: 1

   * - Setting
     - Range
   * - Tracking registers
     - Drawn at every set-up, after the parameters. ``ENABLE`` is set in
       nine set-ups of ten, ``ALPHA`` is 0x20, 0x40, 0x80, 0xC0 or 0xFF and
       ``BETA`` 0, 0x10, 0x2B or 0x40. ``TRACK_GATE`` is 0x800, 0x1000,
       0x2000 or 0x4000, ``TRACK_MISSES`` 0, 1, 2, 3 or 7,
       ``TRACK_TIMEOUT`` 20,000, 100,000 or 2,000,000 us or 0xFFFFFFFF,
       ``TRACK_DT_MIN`` 0, 1,000, 10,000 or 100,000 us and
       ``TRACK_HORIZON`` 5,000, 50,000 or 1,000,000 us or 0xFFFFFF
   * - ``parameters`` event
     - Each tracking register is written again with probability 0.5 from
       the same ranges, with ``ENABLE`` clear with probability 0.15, and
       the replay applies the values from the next packet
   * - ``parameters_in_flight`` event
     - Four writes in ten are one tracking register in place of the drawn
       register, placed by ``write_at_grant`` and replayed like the others
   * - Tag directions
     - Each tag starts at a direction uniform on the cap of elevation 15 to
       60 degrees and moves at 0, 2, 20 or 60 degrees per second of
       timestamp in a random heading, its elevation folded back at the
       limits. A stale stamp gives the direction of its own time. In a
       smoothing bank the first of the two paths takes the tag's direction
   * - Outliers and jumps
     - A packet comes from a random direction of the same cap with
       probability 0.06, and with probability 0.03 the tag starts a new
       path from a random direction and speed
   * - Track runs
     - Six runs placed at random in the event list, each three to seven
       rounds of one to three tags with the rounds 2, 5, 10 or 30 ms of
       timestamp apart. A run packet is drawn as a good packet (neither
       malformed nor a short dual packet), and it can still get an error
       status from the parameters or a flip

A timeout of 0xFFFFFFFF keeps a track across a stale stamp, whose
difference modulo 2^32 is then predicted over ``TRACK_HORIZON``. Every record
is checked against the model by the replay, as in the plain session. The
replay also prints, for the records it checked, how the model's track ended:
started (the tag's first track), updated, coasted or restarted, and the solve
records of jobs granted with tracking disabled. A restart is a new track of a
tag that held one before, in this reset segment or an earlier one. Its cause
is taken from the slot's state just before the update, first that matches:

.. list-table::
   :header-rows: 1

   * - Cause
     - Slot state
   * - misses
     - The tag's own track missed once more after ``TRACK_MISSES`` misses
   * - reset
     - The tag last held a track before a reset
   * - eviction
     - The tag's context moved to another slot, or another tag took the slot
   * - abort
     - The track was invalidated by an abort since its last update
   * - epoch wrap
     - The track was invalidated otherwise (the wrap of the epoch counter)
   * - commit
     - The track holds another epoch
   * - timeout
     - The timestamp difference modulo 2^32 exceeds ``TRACK_TIMEOUT``,
       stale stamps included

.. list-table:: Tracked stress runs
   :header-rows: 1

   * - Run
     - Seeds
     - Outcome
   * - ``make stress SEEDS=40 TRACK=1`` (``STRESS_JOBS`` 2) on the release
       1.2 design
     - ``stress_walk_001`` to ``stress_walk_040``
     - Every seed passed. 6,413 packets in 149 reset segments, 240 track
       runs, 192 jumps and 395 outliers. 6,098 records equal the model
       (2,688 ``OK``, 26 ``NO_SOURCE``, 437 ``ACCUMULATED``, 615 ``ABORTED``
       and 2,332 error records), and 63 were dropped. Of the ``OK`` records,
       432 started a track, 1,199 updated one, 157 coasted and 681
       restarted one (56 after misses, 205 after a reset, 10 after an
       eviction, 46 after an abort, 189 after a commit and 175 after a
       timeout), and 219 came from jobs with tracking disabled. 218
       tracking registers were written at the ``parameters`` event and 54
       placed in flight. 4,014 records were timed, at most 10,941 cycles
       (``stress_walk_037``, segment 2, packet 160). The run took about 9
       minutes on the shared host

The replay's sensitivity to the track arithmetic was tried on the folders of
this run with the model changed in the replay only. With ``TRACK_GATE``
halved or ``ALPHA`` one higher, ``stress_walk_001`` failed on beat 7. With
the reciprocal of the rate update one higher, only ``stress_walk_006`` of
the 40 seeds failed, so a fault in the lowest bit of the rate path can pass
a tracked stress run. With the reciprocal doubled, ``stress_walk_001``
failed.

Stress with hopping channel scales
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plain and tracked sessions load every bank with the default scale table
and leave ``SPREAD_GAIN`` at its reset value, so the spread limit seldom
acts in them. In the plain session of ``stress_walk_001`` to
``stress_walk_020``, 175 ``OK`` records came from a context with a channel
spread and the limit lowered none of their counts. In the tracked session of
``stress_walk_001`` to ``stress_walk_010`` it lowered 3 of 361. The case
``top stress_hop``
adds hopping channel scales to the plain session of the seed, and
``top track_stress_hop`` adds them to the tracked one, so that the spread
limit of the source count (order unit specification, section Source count)
meets aborts, commits, evictions, resets and backpressure. Run them with

.. code-block:: sh

   make stress SEEDS=20 HOP=1
   make stress SEEDS=10 HOP=1 TRACK=1

on the seeds ``stress_walk_001`` onwards, in ``BUILD/stress`` as before.
The additions draw from a generator of their own, so a session keeps the
events, banks, tags and packet kinds of the seed's session without
``HOP=1``, and only the samples of its packets and the register writes
below change. The sessions without ``HOP=1`` draw what they drew before. The
vector folders of ``mixed_walk``, ``stress_walk_010`` and
``stress_walk_047`` of ``top stress``, ``stress_walk_010`` of
``top track_stress``, both seeds of ``top track_stress_moving`` and the
nominal seed of the three ``spread_`` cases were compared file by file with
those of the earlier generator and are identical.

.. list-table::
   :header-rows: 1

   * - Setting
     - Range
   * - Scale table
     - (f0 + 2c) / fref for channel c, as in the ``spread_`` cases, with f0
       uniform from 2398 to 2410 MHz and fref from 2402 to 2480 MHz, drawn
       for every bank, single or dual
   * - Channels
     - Each packet on a random channel of 0 to 39, its samples drawn with
       the bank's scale of that channel
   * - Tag sources
     - A direction for each tag, uniform on the cap of elevation 15 to 60
       degrees, which the tracked session replaces by the tag's moving
       direction. Each tag has a second source with probability 0.35, at
       least 20 degrees from the first and 0, 3, 10, 20 or 30 dB weaker,
       which stays where it was drawn. In the plain session a packet first
       draws new sources for its tag with probability 0.04. A packet of two
       paths in a smoothing bank keeps its two coherent paths and takes no
       second source
   * - ``SPREAD_GAIN``
     - 0, 0x01A0 (the reset value), a random 16-bit value or 0xFFFF, each
       with probability 0.25. It is written at a set-up with probability
       0.6, at a random place among the writes of the ``parameters`` event
       with probability 0.5, and in place of three in ten of the placed
       writes of ``parameters_in_flight`` that are not tracking registers.
       The replay applies every write like those of the other parameters
   * - Reset read
     - Three reads in ten placed against the end of a reset read
       ``SPREAD_GAIN`` for 0x01A0 in place of ``ID`` or ``FORGET_SHIFT``

The replay prints for every replayed case how the spread limit acted on the
``OK`` records that equal the model: how many came from a context with a
channel spread, how many had the count of MDL or the threshold test lowered
by the limit, with the counts before and after and the ``SPREAD_GAIN`` of
the job, and how many would get another count at ``SPREAD_GAIN`` 0, which
the replay takes from the order model a second time. Note that a gain of 0
does not turn the limit off, because the term ``2 * L(spread) - 28 * 2^12``
remains. A ``SPREAD_GAIN`` of 0xFFFF limits every context with a spread to
one source.

.. list-table:: Stress runs with hopping channel scales
   :header-rows: 1

   * - Run
     - Seeds
     - Outcome
   * - ``make stress SEEDS=20 HOP=1 STRESS_JOBS=2`` on the release 1.2
       design
     - ``stress_walk_001`` to ``stress_walk_020``
     - Every seed passed. 1,946 packets in 76 reset segments, 767 of them
       with two sources. ``SPREAD_GAIN`` was written at 44 set-ups, 17
       ``parameters`` events and 18 times in flight, and read at 12 resets.
       1,821 records equal the model (505 ``OK``, 6 ``NO_SOURCE``, 156
       ``ACCUMULATED``, 284 ``ABORTED`` and 870 error records), and 25 were
       dropped. Of the ``OK`` records, 180 came from a context with a
       spread, and 35 had their count lowered by the limit (18 from 2 to 1,
       16 from 3 to 1 and 1 from 3 to 2), 3 of them at the reset value of
       ``SPREAD_GAIN``, 17 at 0xFFFF and 15 at a random value. The same 35
       get another count at ``SPREAD_GAIN`` 0. 1,140 records were timed, at
       most 10,833 cycles (``stress_walk_004``, segment 2, packet 103). The
       run took 104 seconds on the shared host
   * - ``make stress SEEDS=10 HOP=1 TRACK=1 STRESS_JOBS=2`` on the release
       1.2 design
     - ``stress_walk_001`` to ``stress_walk_010``
     - Every seed passed. 1,582 packets in 41 reset segments, 453 of them
       with two sources, and 60 track runs. ``SPREAD_GAIN`` was written at
       26 set-ups, 7 ``parameters`` events and 5 times in flight, and read
       at 10 resets. 1,497 records equal the model (684 ``OK``, 9
       ``NO_SOURCE``, 66 ``ACCUMULATED``, 153 ``ABORTED`` and 585 error
       records), and 17 were dropped. Of the ``OK`` records, 356 came from a
       context with a spread, and 107 had their count lowered by the limit
       (55 from 2 to 1, 50 from 3 to 1 and 2 from 3 to 2), 5 of them at the
       reset value, 70 at 0xFFFF and 32 at a random value. The same 107 get
       another count at ``SPREAD_GAIN`` 0. The records started 110 tracks,
       updated 270, coasted 44 and restarted 203. 933 records were timed,
       at most 10,936 cycles (``stress_walk_007``, segment 2, packet 74).
       The run took 88 seconds
   * - ``top stress_hop`` and ``top track_stress_hop`` on
       ``stress_walk_004`` in ``dv/tests.list``
     - ``stress_walk_004``
     - Passed, in 10 and 18 seconds. 100 and 172 records equal the model, and
       the limit lowered the count of 2 and 6 ``OK`` records. The seed was
       picked from the two runs above as one that lowers a count in both
       sessions and times most of its records

The replay's sensitivity was tried once on the folder of ``top stress_hop``
``stress_walk_001``, with every ``SPREAD_GAIN`` write taken out of its
replay plan. The replay then failed with 2 records that differ from the
model, so a design that ignored the register would fail that seed.

Coverage
--------

``make coverage`` is the test run of CI. It builds every testbench once with
Verilator line and branch coverage (``--coverage-line``) and cover-property
coverage (``--coverage-user``), runs every case of ``dv/tests.list`` and
judges each case exactly as ``make test`` does. The instrumented build keeps
every assertion, and coverage counters do not change what the design or the
testbench does, so CI does not run the cases a second time without coverage.
On an earlier design, all 177 cases then in the list passed both with and
without coverage.
Every passing case writes its own data file, and the data of a failing case
is discarded.

``dv/coverage_report.py`` then removes the instance path from every point, so
that a line counts once whichever testbench ran it, merges the files with
``verilator_coverage --write`` and keeps the points of ``rtl/``. Each module
keeps its own points for every parameter set, so the Jacobi array at N = 8
and at N = 16 is counted twice. ``verilator_coverage`` counts the points. A
line point is one block of statements, and a branch point is one arm of an
``if``. Both figures must reach 90%. The merged data, the annotated sources
(``annotate/``, uncovered lines marked) and the cover points hit by each case
(``points_by_case.txt``) are left in ``BUILD/coverage/report``.

.. list-table:: Exclusions
   :header-rows: 1

   * - Source
     - Reason
   * - ``rtl/check/*``
     - The bound checkers and cover checkers observe the design and are not
       part of it.

The list is kept in ``dv/coverage_exclusions.list``. No line of the design
is excluded.

A figure below 90% or a cover point that is not hit fails ``make coverage``
unless it is listed in ``dv/coverage_shortfalls.list``. A listed shortfall is
printed as ``KNOWN SHORTFALL`` with its reason and has a line in
:doc:`known_issues`. A listed shortfall that is met is printed as a note, so
the line can be removed.

Cover points
~~~~~~~~~~~~

The cover points are SVA cover properties in ``rtl/check``, bound like the
assertion checkers and listed in ``rtl/sdw_check.f``. The report counts the
cover properties of every checker file there, 105 in eleven files: the six
cover checkers, the checkers of cfg, ingest, drift and cov, whose points are
those of the dual mode (Cover points of the dual mode, below), and
``c_track_out_backpressure`` of ``sdw_track_chk``. A point is
named by its checker and its label (``sdw_wr_cover.c_ring_drop``), because
two checkers can use one label, and ``dv/coverage_shortfalls.list`` names
points the same way. ``sdw_top_cover`` is bound to ``sdw_top`` and sees only
top-level cases. ``sdw_ctx_cover`` (bound to ``sdw_ctx_lookup``),
``sdw_search_cover`` (``sdw_search``), ``sdw_order_cover`` (``sdw_order``) and
``sdw_wr_cover`` (``sdw_wr``) are also compiled into the unit testbenches of
ctx, search, order and the control plane. Verilator's ``get_coverage()`` returns 0, so each
point is read from the merged data file, and a point is hit when its count is
not zero.

``sdw_top_cover`` follows each job through the pipeline by its slot. A stage
holds a job from the first beat it accepts to the last beat it passes on.
For ingest this is from the grant to the end-of-packet marker, for search from
the subspace to the result, and for the record burst from the accepted write
address to the write response. A commit is the cycle in which the epoch of
the control word changes, and an abort is the first cycle of
``sched_all_abort``. For 64 cycles after an abort, while the units flush, no
stage takes on a job.

.. list-table::
   :header-rows: 1

   * - Points
     - Hit when
   * - ``c_commit_during_load``
     - A commit of a ``LOADING`` bank is written, and the bank flips when its
       load ends
   * - ``c_commit_jac_busy``
     - A commit lands while the Jacobi array holds a job
   * - ``c_commit_before_search``
     - A commit lands between the last eigenpair of a job and the start of
       its search
   * - ``c_commit_record_burst``
     - A commit lands during a record burst
   * - ``c_abort_ingest``, ``c_abort_drift``, ``c_abort_cov``,
       ``c_abort_rvt``, ``c_abort_jac``, ``c_abort_order``,
       ``c_abort_search``, ``c_abort_record_burst``
     - An abort starts while that stage holds a job
   * - ``c_abort_ctx_lookup``, ``c_abort_ctx_merge``,
       ``c_abort_ctx_write_back``
     - An abort starts while the context store's front end waits for its
       lookup, or while its merge engine merges or writes back
   * - ``c_abort_dual_drift_cov``
     - An abort starts while drift or cov holds a job granted on a dual bank
   * - ``c_ring_full_stall``, ``c_ring_drop``
     - ``RING_STALL_CYCLES`` counts with drop mode off, or a record is dropped
       (``sdw_wr_cover``)
   * - ``c_record_<status>``
     - A record of that status is issued, for every status of the interface
       specification (``ok``, ``no_source``, ``accumulated``, ``aborted`` and
       the eight ``err_`` kinds) (``sdw_wr_cover``)
   * - ``c_sources_<n>_plain``, ``c_sources_<n>_smooth``
     - A subspace of n sources (0 to 3) leaves order, without or with
       smoothing (``sdw_order_cover``)
   * - ``c_spread_lowered``
     - The spread limit makes the count of a job smaller than D
       (``sdw_order_cover``)
   * - ``c_lookup_waits_pinned``
     - A lookup waits on a victim pinned by a write-back
   * - ``c_evict_merge_in_flight``
     - That lookup then evicts the context whose merge was in flight
   * - ``c_zoom_zenith_row``, ``c_zoom_over_zenith``
     - A first zoom is centred on the zenith row, or a zoom point lies past
       the zenith and is reflected
   * - ``c_zoom_az_below_zero``, ``c_zoom_az_past_turn``
     - A zoom point lies below 0 degrees of azimuth, or is reflected past the
       zenith to 360 degrees or more. A window that is not reflected ends
       below 359 degrees, because the coarse grid ends at 357 degrees
   * - ``c_zoom_scale_2``, ``c_zoom_scale_4``
     - A zoom 1 point of a smoothing job is issued with the elevation step
       10 or 20
   * - ``c_zoom_part_step``
     - A zoom 1 window of step 10 or 20 is re-centred by fewer steps than its
       best point asks and stops short of ``L - 3v``

Coverage results
~~~~~~~~~~~~~~~~

The figures below are from the coverage run of ``.ci/run`` (``make
coverage`` on 4 of 8 cores) on the current design, over the 359 cases of
``dv/tests.list``, all of which passed. It took 9.6 minutes with a layout
running on the same host.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - Line points of ``rtl/``
     - 1,885 of 1,952 (96.6%)
     - 90%
   * - Branch points of ``rtl/``
     - 1,977 of 2,060 (96.0%)
     - 90%
   * - Cover points
     - 105 of 105 hit
     - every point

Every line point and every branch point of the lines added for the
dual-polarized feature is hit (40 of 40 and 79 of 79).

In that run every track point is hit. Before it, the track points were
checked in coverage runs of their own. The 26 track unit cases (``python3 dv/run_tests.py
--unit track --build build/cov_track --coverage build/cov_track/data --jobs
2``, then ``dv/coverage_report.py`` on that data) hit every point of
``sdw_track_cover`` and ``sdw_track_chk`` but ``c_track_out_backpressure``
and ``c_track_peak_2``. The track testbench never stalled wr, because
Verilator 5.052 read the state of its backpressure generator as 0 in every
cycle, so wr was always ready. With the state stepped by value, and with
``track direct_last``, whose records put the direct path third behind two
far reflections, the 27 cases hit both points (3,383 and 28 times) and pass.
The nine top-level tracking cases, run the same way with ``--unit top`` and
their case names, hit ``c_track_out_backpressure`` 2,579 times but not
``c_track_peak_2``, ``c_track_dt_zero``, ``c_track_horizon_clamp``,
``c_track_w_clamp``, ``c_track_rate_saturation``, ``c_track_wrap_clear``
or ``c_track_sweep_clear``, which the unit cases hit. Nine cases of
``vectors_top_track_edges.py`` (all but ``track_capture_held``), run the same
way into their own folder (``--build build/cov_top --coverage
build/cov_top/data``, then
``dv/coverage_report.py --data build/cov_top/data``), hit
``c_track_peak_2`` (once), ``c_track_dt_zero`` (7 times),
``c_track_horizon_clamp`` (22), ``c_track_w_clamp`` (12) and
``c_track_rate_saturation`` (12), and miss ``c_track_out_backpressure``,
``c_track_abort_in_work``, ``c_track_wrap_clear`` and
``c_track_sweep_clear``. The sweep period of the top level (2^30
microseconds of 400 cycles) is out of reach of any simulation, so only the
unit cases reach ``c_track_sweep_clear``.

The last ``make coverage`` of release 1.0, run by ``.ci/run`` on 8 cores in a
fresh clone over 230 cases, gave 1,599 of 1,661 line points, 1,672 of 1,752
branch points and 46 of 46 cover points.

Most of the line points that are not hit are the constant functions of
``sdw_rvt``, which build its tables during elaboration and never run in
simulation. Verilator also counts 0 for a line of a function that ends in a
``return`` inside a branch, whether or not it runs. The clamp branches of
``clamp_step`` in drift therefore show as not hit, although ``drift
step_clamp`` drives both and its events equal the model's, and so does the
branch of ``shift_round`` in cov for a zero or negative exponent, which ``cov
random_mix`` and ``cov dual_random_orders`` run. The other points not hit
are case defaults of the state registers of ``sdw_cfg``, ``sdw_cfg_load`` and
``sdw_wr``, the wait of the APB front end for ``PSEL`` without ``PENABLE``
(``FE_RESP``) and ``norm_lead`` of ``sdw_cov``, which runs only at
elaboration, none of which any input can reach, and an abort in the
writer's ``WR_BUILD`` cycle, which can happen but which no case places. An earlier point, ``c_evict_read_pending``, which no case hit, counted a
lookup that evicts a context read for a job whose merge has not started. A
lookup commits only after the merge of the job ahead has read the input
buffer, so that event breaks the context store specification. The checker
assertion ``a_front_not_victim`` already forbids it and the context store
proof ``a_front_not_evicted`` shows that it never happens, so the point was
removed from ``sdw_ctx_cover``. The ctx case ``evict_job_ahead`` still evicts
the stale way of the job just ahead 28 times, and 26 of those lookups wait
for its write-back first (``c_evict_merge_in_flight``).
``c_sources_0_smooth`` is hit only by the two seeds of the top-level case
``no_source_smooth`` and by the stress seed ``stress_walk_047``. The records of status ``no_source`` and
``err_cohere`` and the drop mode are reached at the top level by
``no_source``, ``no_source_smooth``, ``no_source_reset``, ``coherence_error``
and ``drop_mode``. ``accumulated`` records are written at the top level by
``abort_lookup_edge``, ``iq_spaced_stream`` and ``param_at_grant``. The
aborts in ingest, in the context lookup and in order are hit by the placed
aborts of ``abort_at_grant``, ``abort_no_grant`` and ``abort_lookup_edge``
and, for order, by ``abort_storm``.

The replayed cases of the reconfiguration section place their commits and
aborts by delays after a TLAST. The cover points show where they landed with
the CI seeds:

.. list-table::
   :header-rows: 1

   * - Case and seed
     - Commit and abort points hit
   * - ``epoch_commits`` nominal
     - ``commit_during_load``, ``commit_jac_busy``, ``commit_before_search``,
       ``commit_record_burst``
   * - ``epoch_commits`` second_walk
     - ``commit_during_load``, ``commit_jac_busy``, ``commit_before_search``,
       ``commit_record_burst``
   * - ``epoch_commits_smooth`` nominal
     - ``commit_during_load``, ``commit_jac_busy``, ``commit_before_search``
   * - ``smooth_commits`` nominal
     - ``commit_jac_busy``
   * - ``abort_storm`` nominal
     - ``commit_jac_busy``, ``commit_before_search``, ``abort_rvt``,
       ``abort_ctx_write_back``, ``abort_jac``, ``abort_order``, ``abort_search``
   * - ``abort_storm`` second_walk
     - ``commit_jac_busy``, ``commit_before_search``, ``abort_drift``,
       ``abort_rvt``, ``abort_ctx_merge``, ``abort_ctx_write_back``, ``abort_jac``,
       ``abort_order``, ``abort_search``, ``abort_record_burst``
   * - ``abort_drain`` nominal
     - ``abort_drift``, ``abort_cov``, ``abort_rvt``, ``abort_ctx_merge``,
       ``abort_ctx_write_back``, ``abort_jac``, ``abort_record_burst``

No replayed case hits an abort in ingest or in the context lookup, which
only the placed aborts above reach. The commit that ``abort_drain`` places 3,300 cycles after a TLAST, meant to fall
between the EVD and the search of an 8-sweep job, does not hit
``commit_before_search``. Of the 100 commits of the two ``epoch_commits``
seeds, two land between an EVD and its search and one during a record
burst.

Scenario generator
------------------

The scenario generator (``dv/model/scenario.py``) builds the IQ stream of one
constant-tone extension as the radio would deliver it, with the true angles,
carrier offset, element errors and bank tables that the checks need. Its
signal model is that of "FPGA Implementation of a Real-Time Direction Finding
System" (Appendix A, AoA Signal Simulation). A direction (el, az), with the
elevation measured from zenith, gives u = sin(el) cos(az) and
v = sin(el) sin(az), and element k sees the phase
psi(k) = pi s_ch (X(k) u + Y(k) v), where X and Y are the element position in
half wavelengths at the reference frequency and s_ch = f_ch / f_ref is the
wavelength scale of the packet's channel. The sample of element k is
exp(+j psi(k)).

.. list-table::
   :header-rows: 1

   * - Part
     - Model
   * - Array
     - 4x4 elements at half-wavelength spacing at 2480 MHz (the top channel,
       so s_ch is at most 1), numbered row-major (k = 4 row + column), with
       X = column - 1.5 and Y = row - 1.5. Element 15 - k sits at minus the
       position of element k. On the upper channels near the horizon
       (``|u|`` or ``|v|`` above 2 / s_ch - 1) a second direction gives the same
       steering vector up to sign, and no search can resolve it
   * - Timing
     - Reference sample m (0 to 7) at m us on the reference antenna, switched
       sample n at 8 + (2n + 1) slot us. The tone phase advances at the
       250 kHz tone plus a random carrier offset
   * - Sources
     - One to three plane waves with powers. Source 0 is the tag's tone. By
       default sources 1 and 2 take an independent random phase in every
       snapshot (two transmitters at once). Coherent paths share the carrier
       offset and hold one relative phase per packet, drawn over the whole
       circle. The reference period uses the phases of snapshot 0. White
       noise is added at the SNR of the strongest source, per sample
   * - Element errors
     - A gain, a phase and a small delay per element, so the phase error
       depends on the channel. The calibration table holds the complex
       inverse of each error rounded to Q2.14
   * - Quantization
     - I and Q rounded to 16-bit signed integers. A value at full scale marks
       the packet as saturated
   * - Stream
     - Three header beats, eight reference beats and the switched beats, with
       the fields of the interface specification
   * - Switching map
     - 16 of the 32 antenna indices map one to one onto the elements, and
       the reference antenna is one of them. The switch pattern visits the
       elements in a random order per packet, repeated, so every full
       snapshot covers each element once
   * - Dual-polarized arrays
     - Each element has two feeds at its position, so the 32 antenna indices
       map onto 32 ports. A source has a unit Jones vector, by default
       uniform on the Poincare sphere, so the share of feed 0 is uniform on 0
       to 1, and port (element, polarization) receives the element's sample
       times that feed's component. Gain, phase and delay errors are drawn
       per port and calibrated per port. A sweep visits the ports in element
       blocks, with alternating feeds or in a random order, and a packet
       repeats its order in every sweep. The SNR counts
       the whole source power against the noise of one port

Use-case measurements
---------------------

The scripts in ``dv/accuracy`` measure the angle targets of use cases 1 and 4.
They draw packets with the scenario generator, run them through the bit-true
model and compare the angles with double-precision MUSIC
(``dv/model/music.py``). MUSIC de-rotates the samples with the true carrier
offset and calibrates them with the exact inverse of the element errors, so it
shares neither the engine's offset estimate nor its rounding. It takes the
eigenvectors from ``scipy.linalg.eigh`` with the known source count D.

MUSIC's estimates are the D lowest local minima of its null spectrum. The
scripts cost the whole 0.05 degree grid (the zenith and 1,800 rows of 7,200
azimuths) and find its local minima with the neighbour rules of search: the
zenith is one point whose neighbours are the whole first row, azimuth wraps
at 360 degrees, and the horizon row has no neighbour beyond it. Points are
ordered by cost and then by raster index, as in search. A narrow valley that
runs obliquely to the grid can hold two or three grid minima of one minimum
of the spectrum, a few grid steps apart and equal in cost to about one part
in a million. Every grid minimum is therefore refined off the grid with a
Nelder-Mead search, and a grid minimum whose refinement lies within 0.05
degree of that of a lower one is passed over. The truth is the D lowest grid
minima that remain, at their grid points. A packet whose spectrum has fewer
than D minima counts as a miss, and the scripts print it as such. Beside
each figure they print how many packets have MUSIC itself within 1 degree of
the true directions, for information only.

The elevation error is measured
directly and the azimuth error along the sphere (times the sine of the
elevation). Because that figure shrinks toward zenith, every script also
prints the raw azimuth error of the paths at 10 degrees of elevation and
more beside it. Under a bank with ``SMOOTH`` set, MUSIC uses the same
smoothing as the engine: the four 3x3 subarray covariances are averaged,
forward-backward averaged and made real with the 9x9 transform, and the
steering vector is the nine-element one of the subarray.

A run uses one bank, as one locator would: a switching map, element errors
and the calibration table that removes them, all drawn from the seed name.
Every packet carries a new device address, so its context restarts and one
packet gives one fix. Packets are 160 us CTEs with 1 us slots unless stated.

.. list-table::
   :header-rows: 1

   * - Command
     - Measures
   * - ``python3 dv/accuracy/use_case_1.py``
     - 2,000 single-source packets, 10 to 30 dB, against the 98% target
       within 0.25 degree
   * - ``python3 dv/accuracy/use_case_1.py --cte mixed``
     - The same with every legal CTE length and slot duration (1 to 4
       snapshots)
   * - ``python3 dv/accuracy/use_case_4.py``
     - 500 packets of two equal-power coherent paths 25 degrees apart at 20
       dB in smoothing mode, against the 90% target within 1 degree, then
       100 packets each of three other populations with no target (below)
   * - ``python3 dv/accuracy/smooth_sample_size.py``
     - The source count of one, two and three coherent paths in smoothing
       mode for three MDL sample sizes, in floating point and bit-true (the
       study of the order unit specification)
   * - ``python3 dv/accuracy/track_targets.py MODE``
     - The angle tracking targets on beat 7 of the bit-true model, in the
       modes ``stationary``, ``walk`` and ``walk-pairs`` (Angle tracking,
       below)

Every script prints each miss and ends with a PASS or FAIL line, and exits
non-zero on a miss of its target. ``--count``, ``--seed-name`` and ``--jobs``
change the size, the draw and the number of processes. ``make use-case-4``
runs the use case 4 script with ``COUNT`` packets (500 by default).

In use case 4 the two sources of a packet are paths of one tag's tone. They
share the carrier offset, and their relative phase is drawn uniformly over
the whole circle for every packet and held for all its samples, so 0 and 180
degrees occur. Every packet goes into a fresh context, and the source count
and the ranked peaks are those of the bit-true model's record.

``make use-case-hop`` runs ``dv/accuracy/hop_merge.py``, which measures the
merged records of still tags that hop channels. Each tag keeps one device
address, so its packets merge into one context, and the banks carry the
channel scales of the spread cases. The records are judged against the true
directions, and N_SRC must be 1 with peak 0 within 0.25 degree along the
sphere in three populations. In A a tag settles on channel 0 and sends its
ninth packet on channel 39, in B the packets alternate between channels 0
and 39 at ``FORGET_SHIFT`` 1, 2 and 3, and in C they go on random data
channels 20 ms apart with the power varied over 3 dB, judged from the fourth
packet on. Population D, the two paths of use case 4 hopping as in C, has no
target. For D the script prints how many records count two sources and how
many have both within 1 degree, beside the same packets sent on one channel.
``COUNT`` sets the tags of every population (by default 24, 16 at each
``FORGET_SHIFT``, 16 and 40), and ``--music`` also searches every solved
merged matrix with double-precision MUSIC, for information.

To check the design itself, write a top-level vector folder of the same
packets, run the top-level testbench on it and judge the records it wrote:

.. code-block:: sh

   python3 dv/accuracy/use_case_1.py --write-top DIR --count 200
   BUILD/obj/top/Vtb_top +vec_dir=DIR +seed=N
   python3 dv/accuracy/use_case_1.py --records DIR/records_out.hex

The packets go back to back from idle, so the same run measures latency and
throughput. ``--records`` also compares every record with the model's and
reports those that differ. ``use_case_4.py`` has the same two modes, with
``--paths 3`` for three sources.

Angle tracking
~~~~~~~~~~~~~~

``dv/accuracy/track_targets.py`` measures the tracking targets on the track
fields of record beat 7. It runs the packets of one tag in order through the
unit models up to search, and the track model then takes each solve record
with the context slot that its lookup chose, as the track unit does. The
same records also pass the double-precision filter of the model, whose figure
is printed beside the bit-true one for information only. The tag keeps one
device address, and its timestamps follow the packet times. Each packet has
its own channel, carrier offset, switch pattern and noise, under one bank as
in the use cases. The track is judged against the true direction of the
source, not against MUSIC, because the filter should follow the tag.

.. list-table::
   :header-rows: 1

   * - Mode
     - Packets
     - Figure and target
   * - ``stationary`` (``make track-stationary``)
     - One source at a fixed direction drawn from the seed name, 10 dB, 200
       packets 100 ms apart
     - The RMS angle along the sphere between the track and the true
       direction, over packets 20 to 200, is at most half that of peak 0
       over the same records
   * - ``walk`` (``make track-walk``)
     - A tag 2.5 m below the array walks at 1.5 m/s along x = 0.05 m from
       y = -4.5 m to 4.5 m and sends a packet every 100 ms at 20 dB (61
       packets). Packet 31 passes 1.15 degrees from the zenith at azimuth 0.
       There the azimuth swings from 288 to 72 degrees within two packets and
       the direction moves 3.4 degrees a packet
     - From packet 10 on, the track is within 2 degrees of the true direction
       in at least 95% of the packets, and in every packet within two of the
       one nearest the zenith
   * - ``walk-pairs`` (``make track-walk-pairs``)
     - The same walk with two packets 600 us apart every 100 ms (122
       packets)
     - As ``walk``

Each packet's source is a plane wave from the tag's direction at the
packet's own time. The array is 26 cm across its diagonal, so its far field
begins at about 1.1 m, well short of the 2.5 m of the walk. The check near
the zenith makes a jump at the azimuth crossing a miss even when the share
is met, and the script also prints the largest step of the track between
consecutive packets beside that of the true direction. A record without a
peak has no track fields. In a walk it counts as a miss, and in the
stationary run it is left out of both RMS figures and printed.

The settings follow the advice of the interface specification (section
Angle tracking, Moving tags):

.. list-table::
   :header-rows: 1

   * - Register
     - ``stationary``
     - ``walk``, ``walk-pairs``
     - Reason
   * - ``AGE_LIMIT``
     - 0
     - 500 us
     - Below the packet spacing, so every packet restarts its context and
       the filter does the averaging
   * - ``ALPHA``, ``BETA``
     - 32, 0 (0.125, 0)
     - 128, 48 (0.5, 0.1875)
     - A fixed tag has no rate to learn, and a position gain of 1/8 leaves
       sqrt(alpha / (2 - alpha)) = 0.26 of white peak noise. The walk gains
       keep the lag under the zenith, where the direction turns at 34
       degrees a second, inside the gate
   * - ``TRACK_GATE``
     - 0x1000
     - 0x2000
     - The reset value (2.1 to 3.6 degrees) for the fixed tag. A new track
       has zero rate, so the walk's gate (4.1 to 7.2 degrees) admits the 3.4
       degrees a packet of a track that starts under the zenith (below)
   * - ``TRACK_MISSES``
     - 3
     - 3
     - Rides out a few outlying peaks (300 ms)
   * - ``TRACK_TIMEOUT``
     - 1 s
     - 1 s
     - Ten packet intervals
   * - ``TRACK_DT_MIN``
     - 10 ms
     - 10 ms
     - Above the 600 us spacing inside a pair and below the 100 ms interval
   * - ``TRACK_HORIZON``
     - 200 ms
     - 200 ms
     - Two packet intervals

``COUNT`` sets the packets of the stationary run or keeps the first packets
of a walk, and ``SEED_NAME`` changes the draw. A walk cut before its closest
pass to the zenith fails, because the crossing cannot be judged. The script's
``--set NAME=VALUE`` changes one setting (for example ``--set alpha=64``).
Every setting is printed with the result, and the script ends with a PASS
or MISS line and exits non-zero on a miss. Its function ``short_walk`` gives
20 packets of the walk centred under the zenith (``short_walk_ctes`` of the
scenario generator) and the register values of the walk, so that a
top-level case can replay them, and ``--short`` scores that short walk on
the model.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Target
   * - Use case 1, model, 2,000 packets (seed ``single_source_walk``)
     - 1,961 within 0.25 degree (98.05%), against the truth of the lowest
       local minimum of the MUSIC spectrum. The 39 misses are all in
       elevation, at MUSIC elevations 60 to 90 degrees from the zenith (26 at
       85 degrees or more). The azimuth error along the sphere is at most
       0.133 degree. At 10 degrees from the zenith and more, 1,969 of 1,970
       raw azimuth errors are within 0.25 degree (95th percentile 0.05
       degree). MUSIC itself is within 1 degree of the true direction in
       1,728 of the 2,000 (for information).
     - 98%
   * - Use case 1, model, 300 packets of mixed CTE length (``make
       use-case-1 CTE=mixed COUNT=300 SEED_NAME=mixed_length_walk``)
     - 275 within 0.25 degree (91.67%). Misses by snapshot count: 20 of 150
       with one snapshot, 4 of 75 with two, 1 of 47 with three and none of
       28 with four. Of the 20 one-snapshot misses, 2 are ``NO_SOURCE`` (11
       dB) and 18 angle errors of 0.29 to 2.1 degrees, 10 of them 75 degrees
       or more from the zenith. Release 1.0 gave 177 (59.0%), with 118 of
       the 150 one-snapshot packets missed, against the older MUSIC truth,
       and how much of the change the truth accounts for was not
       measured.
     - 98%
   * - Use case 1, top level, 2,000 packets (``make use-case-1-rtl
       COUNT=2000``)
     - 1,961 within 0.25 degree (98.05%) in release 1.0. All 2,000 records
       equal the model's, in release 1.0 and again in release 1.1 before and
       after the grant rule, whose angles were not scored again. The 39 misses are in elevation at MUSIC elevations above 60
       degrees (26 above 85 degrees), and the azimuth error along the sphere
       is at most 0.133 degree. At 10 degrees of elevation and more, 1,969
       of 1,970 raw azimuth errors are within 0.25 degree.
     - 98%, bit-exact
   * - Use case 1, top level, 40 packets (``make use-case-1-ci``)
     - 40 within 0.25 degree. All 40 records equal the model's. The run took
       9 minutes with ``JOBS=1``, most of it in building the testbench.
     - 98%, bit-exact
   * - Use case 4, model, 500 packets of two coherent paths in smoothing
       mode (seed ``two_path_walk``)
     - 455 with both paths within 1 degree of MUSIC (91.0%). Of the 45
       misses, 17 records are drift coherence errors and 28 are solved with
       a path more than 1 degree off, 30 of the 45 with a highest MUSIC
       elevation above 75 degrees. 456 records report two sources and 27
       three. MUSIC itself has both paths within 1 degree of the true
       directions in 338 of the 500.
     - 90%
   * - Use case 4, top level (``make use-case-4-rtl``)
     - 455 with both paths within 1 degree of MUSIC (91.0%). Every source
       count and ranked peak of the 500 records equals the model's, in
       release 1.0 and again in release 1.1 before the grant rule, which
       also scores 455. Latency
       13,574 cycles at most.
     - bit-exact, 90%
   * - Tracking, stationary tag, model (``make track-stationary``, seed
       ``still_tag``)
     - True direction 23.25 degrees from the zenith at azimuth 43.00. Over
       packets 20 to 200 the RMS error along the sphere is 0.698 degree for
       peak 0 and 0.172 degree for the track, a ratio of 0.247 (also 0.247
       with the double-precision filter). Every record restarted its context,
       and the track took all 199 records after the first as updates. The
       seeds ``still_tag_b`` (77.49 degrees from the zenith) and
       ``still_tag_c`` (50.01 degrees) give 0.096 and 0.031
     - at most 0.5
   * - Tracking, walk, model (``make track-walk``, seed ``hallway_walk``)
     - 52 of the 52 packets from packet 10 on within 2 degrees (100%), with
       a mean error of 0.298, a 95th percentile of 0.471 and a largest of
       0.582 degree, and 100% with the double-precision filter. The largest
       step of the track is 3.528 degrees, into packet 31 nearest the zenith,
       against 3.433 degrees of the true direction. The track never coasted
       or restarted. The seeds ``hallway_walk_b`` and ``hallway_walk_c`` also
       give 100%
     - 95% within 2 degrees, none outside near the zenith
   * - Tracking, walk in pairs, model (``make track-walk-pairs``, seed
       ``hallway_walk_pairs``)
     - 113 of 113 within 2 degrees (100%), with a mean error of 0.218, a 95th
       percentile of 0.401 and a largest of 0.649 degree, and 100% with the
       double-precision filter. The largest step of the track is 3.262
       degrees (into packet 65) against 3.412 degrees of the true direction
       (into packet 61). The track never coasted or restarted. The seeds
       ``hallway_walk_pairs_b`` and ``hallway_walk_pairs_c`` also give 100%
     - 95% within 2 degrees, none outside near the zenith

The elevation misses of use case 1 come from the carrier-offset estimate. A
step error of 10^-4 turn per us moves the direction cosines by about 10^-3,
which is 0.25 degree of elevation near 75 degrees and more toward the
horizon, where the elevation is least defined. A packet of one snapshot is
refined only with the pairs that reach into its trailing partial sweep, and
the shortest of them have one or two such pairs, so their step stays
coarser (drift unit specification, section Packets of one sweep). In the
mixed-length run the packets of two or more snapshots miss as many as in
release 1.0, whose records they keep. Only the counts were compared there,
not the records.

The use case 4 misses fall into two groups. Two coherent paths can cancel each
other at the reference antenna, and the reference samples then fail the drift
coherence check (17 packets). The other 28 are solved with a path more than 1
degree from MUSIC. The offset estimate is not the cause: scored against MUSIC
fed with the engine's own offset step, 453 of the 483 solved packets are
within 1 degree, and only 1 of the misses passes. In smoothing mode the
steering vector spans a 3x3 subarray only, so the minima are broad, and
toward the horizon they are long and flat in elevation. The search variants
of ``dv/accuracy/search_causes.py`` tried the coarse pick, the number of
zoomed minima and the reach of the zooms apart, and the table, the cause of
every miss and the rule chosen from them are in the search specification
(section Choice of the zoom rule).

The truth was changed with the rule. The truth before took the best grid
points at least 1 degree apart, which in a broad minimum could place both
peaks in one valley. Against it the rule before passed 434 of 500 (86.8%).
Against the truth above the same rule passes 437 (87.4%), and the rule with
the elevation factor 455 (91.0%). The two truths differ by more than 0.1
degree in 25 of the 500 packets. Without the merging of grid minima that
refine to one minimum of the spectrum, 58 packets would have two grid minima
of one valley as their two peaks, and the rule before would pass only 410.

At 10 dB some packets give a peak 0 far from the source. In ``still_tag_b``,
77.49 degrees from the zenith, 26 of the 181 scored peaks are more than 3
degrees off and one is 90 degrees off, so the RMS error of peak 0 is 7.0
degrees against a median of 1.5. The gate keeps those peaks out, the track
coasts through them (46 records), and the ratio drops to 0.096. In
``still_tag`` every scored peak is within 1.72 degrees, so its ratio is the
one that measures the smoothing itself.

A track that starts where the tag already moves fast needs a gate wider
than the motion of one packet interval, because a new track has zero rate.
The short walk (``--short``, 20 packets) starts 31 degrees from the zenith,
where the direction moves 2.6 degrees a packet. With the gate at its reset
value (``python3 dv/accuracy/track_targets.py walk --short --set
gate=0x1000``) the track never locks: every record after the first coasts or
restarts (15 coasts and 4 restarts), and 2 of the 11 packets from packet 10
on are within 2 degrees. In pairs 3 of 11 are. With 0x2000 the track locks
at the first update, and all 11 are within 2 degrees in both modes. The full
walk starts at 0.8 degree a packet and gives the same figures with either
gate, so its targets alone do not show the difference.

Lower walk gains lag under the zenith. With ALPHA 64 and BETA 12
(``python3 dv/accuracy/track_targets.py walk --set alpha=64 --set beta=12``)
the track takes every record as an update, but packets 23 to 33 are more than
2 degrees behind (largest 2.41 degrees), so 41 of 52 are within 2 degrees
(78.85%). In pairs the same gains give 112 of 113 (99.12%), because the
filter gets twice the updates. With ALPHA 128 and BETA 0 the walk gives 25
of 52 (48.08%): without a rate the track falls outside the gate near the
zenith, coasts and restarts twice, and its largest step is 15.97 degrees.
The gains must keep the lag within 2 degrees where the tag moves fastest,
which in this walk is under the zenith.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

Latency is counted from the accepted TLAST of a packet to the write response
of its record, at 8 sweeps and with the memory ready 80% of the time. The
figures are those of the current design with one azimuth pair a cycle in the
search. Every row was measured after the memory model's write and read
channels got random states of their own.

.. list-table::
   :header-rows: 1

   * - Case
     - Latency (cycles)
     - Limit
   * - One packet, idle engine (``top single_packet``)
     - 5,581
     - 14,000
   * - One dual packet, idle engine (``top dual_single_packet``)
     - 5,597
     - 14,000
   * - Four packets back to back from idle (``top four_back_to_back``)
     - 11,006 at most, 8,953 mean
     - 14,000
   * - Twelve packets back to back with repeated tags (``top steady_stream``)
     - 11,047 at most, 10,300 mean
     - 14,000
   * - Three bursts of four of the shortest dual packets from idle (``top
       dual_short_burst``)
     - 11,153 at most, 8,790 mean
     - 14,000
   * - 2,000 single-source packets back to back (``make use-case-1-rtl
       COUNT=2000``)
     - 11,116 at most, 10,976 mean
     - 14,000
   * - 500 packets of two coherent paths back to back (``make
       use-case-4-rtl``)
     - 11,157 at most, 10,654 mean
     - 14,000

With the track unit between search and wr and tracking off, the same seeds
gave 5,573 cycles in ``single_packet``, 5,592 in ``dual_single_packet``,
11,019 at most in ``four_back_to_back``, 11,050 in ``steady_stream`` and
11,152 in ``dual_short_burst``. With tracking on, the cases of the table
below gave:

.. list-table::
   :header-rows: 1

   * - Case
     - Latency (cycles)
     - Limit
   * - One packet of each of four tracked tags, then four back to back from
       idle, each updating its track (``top track_latency``)
     - 11,105 at most, 9,048 mean
     - 14,000
   * - Five tracked tags (``top track_basic``)
     - 11,203 at most, 9,930 mean
     - 14,000
   * - A walking tag, 20 packets (``top track_walk_rtl``)
     - 11,186 at most, 10,710 mean
     - 14,000

The rows of ``make use-case-1-rtl`` and ``make use-case-4-rtl`` come from
the steps of these targets up to their scores, run one by one on the final
design, with every record equal to the model's. Before the grant rule of the
interface specification (section Flow control and the grant) they gave
13,564 and 13,574 cycles at most (11,579 and 11,162 mean), in release 1.0
and in release 1.1 alike.

Before the grant rule, the same seeds gave 13,602 cycles in
``four_back_to_back``, 13,587 in ``steady_stream``, 13,662 in
``iq_throughput``, 13,577 in ``use_case_3`` and 14,054 in
``dual_short_burst``, which failed. ``single_packet`` is unchanged. The
rule moves the wait from after TLAST to before the grant: the records of
``dual_short_burst`` are written in the same cycles as before, and the last
record of ``use_case_3`` in the same cycle, with the same mean solve interval
of 2,992 cycles.

The Jacobi array takes 2,917 cycles for a job at 8 sweeps, which bounds the
solve interval when software keeps up with the ring. The testbench times the
solves at their records, so in use case 3, where software frees the ring
every 3,000 cycles, the interval follows the consumer.

.. list-table::
   :header-rows: 1

   * - Run
     - Solve interval (cycles)
     - Latency (cycles)
     - Limits
   * - ``top use_case_3``, 96 packets
     - 2,992 mean
     - 11,969 at most, 11,641 mean
     - 8,000 and 14,000
   * - ``top use_case_3``, 96 packets, with the track unit and tracking off
     - 2,992 mean
     - 11,969 at most, 11,642 mean
     - 8,000 and 14,000
   * - ``top track_use_case_3``, the same 96 packets with tracking on
     - 2,991 mean
     - 11,973 at most, 11,665 mean
     - 8,000 and 14,000
   * - ``make use-case-3 COUNT=2000``, release 1.0
     - 3,007 mean
     - 13,530 at most
     - 8,000 and 14,000
   * - ``make use-case-3``, release 1.1 before the grant rule
     - 3,007 mean
     - 13,543 at most, 11,939 mean
     - 8,000 and 14,000
   * - ``make use-case-3``, final release 1.1 design
     - 3,007 mean
     - 11,986 at most, 11,932 mean
     - 8,000 and 14,000
   * - ``make use-case-3 COUNT=2000 LATE=0.5``, on a copy of the design with
       the specified victim rule, before steer and search were resized
     - 3,007 mean
     - 12,459 at most, 11,938 mean
     - 8,000 and 14,000

In the 2,000-packet run of use case 3 every record and all 2,000 context
write-backs equal the model's, in release 1.0 and again in both runs of
release 1.1, where 507 of the single-bank records carry ``REF_OUTSIDE``. The 13 more cycles of
the worst record of release 1.1 could not be traced from the records, which
equal the model's, because the run logs no cycles of the units. The 256 tags give 686 merges and 1,314
restarts, with 440 adjacent same-tag pairs. Of the lookups, 1,301 found their
tag (merged or restarted in place), 204 took an invalid way, 258 evicted a
stale way and 237 the least recently used way. 1,997 records found the ring
full (``RING_FULL_EVENTS``), the writer waited 5,879,020 cycles
(``RING_STALL_CYCLES``) and no record was dropped. In the late-stamped run,
56 lookups evicted the way of the job just before them and waited for its
write-back, and every record and write-back again equals the model's.

Smoothing mode populations
~~~~~~~~~~~~~~~~~~~~~~~~~~

``use_case_4.py`` measures three more populations of 100 packets after the
acceptance run, with no target. Every packet has paths 25 degrees apart at
20 dB, goes into a fresh context and is judged against MUSIC in the mode of
its bank (seed ``two_path_walk``). The figures below are from
``python3 dv/accuracy/use_case_4.py --jobs 2`` on the current design.

.. list-table::
   :header-rows: 1

   * - Population
     - Records by source count
     - All paths within 1 degree of MUSIC
     - All paths within 1 degree of the true directions
   * - Two coherent paths, smoothing (acceptance run, 500 packets)
     - D = 0 in 17, D = 2 in 456, D = 3 in 27
     - 91.0%
     - 63.4%
   * - Three coherent paths, smoothing
     - D = 2 in 19, D = 3 in 81
     - 76 of 100
     - 27 of 100
   * - Two coherent paths, no smoothing
     - D = 0 in 4, D = 1 in 9, D = 2 in 87
     - 85 of 100
     - 56 of 100
   * - Two sources of independent phase (a collision), smoothing
     - D = 0 in 12, D = 1 in 5, D = 2 in 60, D = 3 in 23
     - 33 of 100
     - 26 of 100

Without smoothing, MUSIC shares the engine's blind spot at relative phases
near 0 and 180 degrees, so agreement with MUSIC overstates that population.
The collision population loses most packets to the offset refinement, which
assumes one transmitter per packet. 10 of its records are no-source records
and 2 are coherence errors. Scored against MUSIC fed with the engine's own
offset step, 62 of its 88 solved packets are within 1 degree, against 33
with the true step. For the other populations the engine's step changes the
figure by at most one packet. MUSIC itself has every path within 1 degree of
the true directions in 29 of the 100 three-path packets, 60 of the two-path
packets without smoothing and 71 of the collision packets. Before the truth
and the zoom rule changed, the three populations had 71, 80 and 34 of 100
within 1 degree of MUSIC, and their figures under the new truth with the
rule before were not measured. The population without smoothing was
measured with the zoom 1 elevation factor in every mode, before the factor
was limited to smoothing jobs, and was not run again since.

Azimuth at 10 degrees of elevation and more, per path, in the acceptance run:

.. list-table::
   :header-rows: 1

   * - Azimuth error
     - Paths within 1 degree of MUSIC
     - 95th percentile
   * - Along the sphere
     - 930 of 979 (95.0%)
     - 0.99 degrees
   * - Raw
     - 928 of 979 (94.8%)
     - 1.20 degrees

The 95th percentiles are set by the misses, whose paired peak can be a
different path.

Dual-polarized arrays
---------------------

The cases below check the dual-polarized banks of the interface
specification (sections IQ stream, Packet checks, Dual-polarized banks, Bank
image and Records and the ring) and the single banks beside them. Their
expected values come from the bit-true model, which runs a job of either mode
from the DUAL bit of its bank. Every case is a row of ``dv/tests.list`` and
passes.

Unit cases
~~~~~~~~~~

Each unit case compares every output beat with the model, as in Unit
testbenches. The bound checkers of ingest, drift and cov add the rules of the
dual mode (polarization 0 on every beat of a single bank, the forwarded beat
count, a pass that starts only on 16 distinct elements, and others).

.. list-table::
   :header-rows: 1

   * - Case
     - What it sets up
   * - ``ingest dual_sweeps``
     - Dual packets of every CTE length with 1 us slots (10 to 20, so W is 1
       and 2) and with 2 us slots (18 to 20, W = 1)
   * - ``ingest dual_map_orders``
     - Packets of lengths 20 and 12 in element blocks and with alternating
       feeds, each starting with either feed, in one fixed random
       permutation, and in a new permutation every sweep
   * - ``ingest dual_too_short``
     - Dual packets of 17 to 31 switched beats (lengths 9 and 6 with 1 us
       slots, 17, 10 and 13 with 2 us slots) and one of 14 (length 5), each
       followed by a good packet. Each must end with ``ST_ERR_LENGTH``
   * - ``ingest dual_repeated_port``
     - A port repeated in the first sweep and in the second sweep of
       two-sweep packets and at the start of the trailing beats of a
       one-sweep packet, beside a good packet with alternating feeds, whose
       two feeds of one element are two ports
   * - ``ingest dual_repeated_port_trailing``
     - A port repeated in the trailing beats of a one-sweep packet (the
       trailing beats before the repeat are forwarded) and of a two-sweep
       packet, and a repeat on the TLAST beat
   * - ``ingest dual_unmapped_port``
     - An unmapped index at the first and at the last position of a dual
       sweep, each followed by a good packet
   * - ``ingest dual_wrong_ref_port``
     - A reference beat on the other feed of the reference element, a
       reference beat with another index, and a bank whose reference port
       is unmapped
   * - ``ingest single_ignores_pol``
     - A single bank whose map sets polarization bits at random, with packets
       of both slot durations, then element 7 reached twice in one snapshot
       through two indices whose polarization bits differ, for
       ``ST_ERR_ANTENNA``
   * - ``ingest trailing_forward``
     - One-sweep packets of both modes at every length, some followed at once
       by a packet of one or two beats, which must wait behind the held
       marker
   * - ``ingest mode_change``
     - Twelve packets alternating between a single bank (lengths 6 to 20) and
       a dual bank (10 to 20), back to back
   * - ``ingest dual_fuzz``
     - Forty packets on a dual bank and on a single bank with random
       polarization bits, each with up to three random faults (a flag, an
       early TLAST, an antenna index, the length field, or another beat's
       index, which often repeats a port). Seeds ``nominal`` and
       ``second_walk``
   * - ``ingest very_long``
     - Packets of 300 and 600 beats, past the 255 that the beat position
       counts to, the second with a header error at beat 0 and mixed flags,
       each followed by a good packet
   * - ``cov dual_blocks``
     - Eight dual packets of one and two sweeps, each sweep one feed after
       the other, starting with either
   * - ``cov dual_alternate``
     - As ``dual_blocks`` with the two feeds of each element in turn
   * - ``cov dual_random_orders``
     - Sixty dual packets, each sweep a new random permutation of the 32
       ports, with the input paced as drift sends it. No refused sample is
       allowed
   * - ``cov mode_change``
     - Single and dual packets interleaved, with a dual error packet cut after
       one and a half sweeps between them
   * - ``cov marker_queue_full``
     - The output held for 3,000 cycles behind two good packets while seven
       error markers and a dual packet arrive, so the markers fill the queue
       behind a good marker that waits on the output
   * - ``drift dual_one_us``
     - Dual packets with 1 us slots of lengths 10 to 20 (W = 1 and 2), random
       port orders, 10 to 30 dB
   * - ``drift dual_two_us``
     - Dual packets with 2 us slots of lengths 18 to 20 (one whole sweep and
       1 to 5 trailing beats), 10 to 30 dB
   * - ``drift trailing_pairs_single``
     - Single-bank packets of one snapshot (lengths 6 to 9 with 1 us slots,
       10, 13 and 17 with 2 us slots), refined with pairs into the trailing
       beats
   * - ``drift trailing_pairs_dual``
     - Dual packets of one whole sweep with 2 to 30 trailing beats (lengths
       10 to 17 with 1 us slots), 15 to 30 dB
   * - ``drift trailing_sat``
     - A saturated sample in a trailing beat of a one-sweep packet, single with
       1 us slots and dual with 1 and 2 us slots, each followed by a good
       packet, for ``ST_ERR_SAT``
   * - ``drift band_edges``
     - The reference port at and next to both edges of every working band of
       the drift unit specification, dual with 1 us slots (lengths 20 and
       14) and 2 us slots, and single with both slot durations. The event's
       ``ref_outside`` must equal the model's
   * - ``drift mode_change``
     - Single and dual jobs on two banks back to back, then one bank that
       changes mode between jobs, with single packets of one snapshot among
       them. Every calibration request must carry the polarization of its
       sample
   * - ``drift dual_orders``
     - Element blocks, alternating feeds and random orders at lengths 20 and
       14, orders that change between sweeps, the reference port first and
       last in the sweep, and a packet whose reference port moves between
       sweeps
   * - ``drift dual_power``
     - Dual packets below ``POWER_MIN`` in every beat, in the reference beats
       and in the switched beats, one with only its trailing beats weak, which
       passes because the power is summed over whole sweeps, then a good one
   * - ``drift dual_cohere``
     - A source orthogonal to the reference port and reference samples of
       random value, for ``ST_ERR_COHERE``, then a good packet
   * - ``drift dual_offset_limit``
     - Dual steps beyond ``OFFSET_MAX`` in both directions and within it,
       with both slot durations
   * - ``drift dual_ingest_error``
     - Dual markers with the ingest errors ``ST_ERR_LENGTH``,
       ``ST_ERR_ANTENNA`` and ``ST_ERR_TRUNC`` after a random number of
       forwarded beats, then a good packet
   * - ``drift dual_abort``
     - Aborts and resets inside dual jobs, then good dual jobs and a single
       job of one snapshot
   * - ``drift dual_stress``
     - Twelve packets, two in three of them dual in any port order and with
       any share of the power on the reference port, at 0 to 15 dB, either
       slot duration and steps of 0.05 to 0.45 turn/us. Seeds ``nominal``
       and ``second_draw``
   * - ``drift step_clamp``
     - Steps of 0.499 to 0.5005 turn/us with ``OFFSET_MAX`` 0x3FFF, single and
       dual with both slot durations, whose estimates pass the 16-bit step
       limit in both directions
   * - ``ctrl dual_image_load``
     - 8,448-byte images with ``DUAL`` set loaded into both banks and
       committed under traffic. All 2,048 calibration entries of each bank
       are read back through the calibration read port, and the model's dual
       image is loaded last
   * - ``ctrl single_image_load``
     - A 4,352-byte release 1.0 image with the polarization bit set in every
       map byte and the second half of a dual image stored right behind it.
       The bank must have no polarization bit, the loader must read 544 beats
       and nothing past the image, and ``VERSION`` and ``ID`` must read
       ``SDW_VERSION`` and ``SDW_ID`` of the package. The model's release 1.0 image is loaded last
   * - ``ctrl dual_load_error``
     - An error response on a read burst of the polarization 1 table with a
       commit pending (``LOAD_ERR``, ``COMMIT_ERR``, cause 2), then a dual
       image whose control word is invalid, whose load must stop within the
       first 544 beats (cause 3), then a good load of the same bank
   * - ``ctrl commit_mode_change``
     - Eight commits alternating single and dual banks, each behind a burst of
       four to seven packets, so that jobs of the old bank are in the table.
       At least four flips with jobs in flight and records of both modes are
       required
   * - ``ctrl record_flags``
     - Four rounds of eight packets with an abort inside them and eight clean
       packets, on a dual bank and then a single one. Dual ABORTED, dual error
       and ``REF_OUTSIDE`` records are required
   * - ``ctrl slow_read_data``
     - Six loads, dual and single in turn, whose read data is held for 300 to
       500 cycles so that the loader has requested the first 544 beats before
       the control word returns, then a held dual image with an invalid
       control word. No beat past the first half may be requested before the
       control word is in
   * - ``jac8 layout_reset``
     - The N = 8 layout top in its own testbench (``dv/unit/jac8``), eight
       8 x 8 jobs at 6 sweeps. Resets at power-up, with a job in the array,
       with eigenpairs held on the output and ``out_ready`` high through the
       reset, inside a job's input, and for a single cycle. The next job's
       first beat is offered through each reset, except once where it is
       first offered in the cycle after the edge that leaves reset.
       ``in_ready`` and ``out_valid`` must follow the reset rule of the
       layout top (Jacobi array specification, section Layout top),
       ``out_valid`` must stay low until the next job's last input beat is
       taken, the offered beat must be taken within eight edges of the
       release, and every job sent after a reset must give the model's
       eigenpairs
   * - ``jac8 reset_mid_matrix``
     - Eight 8 x 8 jobs at 6 sweeps. A power-up reset, then resets after two
       of the five input beats of job 1, at the edge that takes the fourth
       eigenpair of job 3, after four of the five input beats of job 5, and
       between clock edges while the first eigenpair of job 6 waits on a
       held output. The first beat of the next job is offered through each
       reset. ``in_ready`` and ``out_valid`` must be low in reset, and
       ``out_valid`` must stay low from each reset until the last input beat
       of the next job is taken, so nothing of a cut job comes out. Jobs 0,
       2, 4 and 7 must give the model's eigenpairs, and so must the four
       eigenpairs of job 3 taken before its reset

The unit runs below are those of the final design (``python3
dv/run_tests.py --build build/test --jobs 2 --unit <unit>``). Every case of
each unit passed: ingest 30, drift 32, cov 15, ctrl 17.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - ``cov dual_random_orders``
     - 60 packets, 88 sweeps of mixed order, no refused sample
   * - ``cov dual_blocks``, ``dual_alternate``, ``mode_change``
     - 1, 16 and 1 refused sample cycles, with the input not paced and the
       output under the random backpressure of the testbench
   * - ``cov marker_queue_full``
     - 3,017 refused marker cycles and 15 refused sample cycles while the
       output was held
   * - ``python3 dv/unit/cov/measure_refusals.py``
     - 60 dual packets in each port order with no gap between packets are
       refused for 1,137 to 1,161 cycles in all, which is the gap of the
       normalization pass, as in a single bank. With gaps of 20 or 40 cycles
       no sample is refused
   * - drift cases of both modes
     - The hold from the input marker to the input release was at most 172
       cycles with cov taking every sample, and at most 194 cycles with cov
       stalls (``dual_orders``)
   * - ``drift step_clamp``
     - 17 events equal to the model's
   * - ``ctrl commit_mode_change``
     - 8 flips with jobs of the old bank in the table, 30 dual records of 71
   * - ``ctrl record_flags``
     - 64 records, 32 dual, of which 6 ABORTED and 13 errors, and 20 with
       ``REF_OUTSIDE``
   * - ``ctrl dual_load_error``
     - The failed dual load had requested all 1,056 beats by the time it
       failed
   * - ``ctrl slow_read_data``
     - 544 beats requested ahead of the control word in every held load

Top-level cases
~~~~~~~~~~~~~~~

The top-level cases of the dual mode come from
``dv/model/sdw_model/vectors_top_dual.py``. Its vector writer checks that
every model record carries the status and the ``DUAL`` and ``REF_OUTSIDE``
flags that the case intends, and fails otherwise. Every load is checked with
``read_beats_check``, for 1,056 read beats of a dual image and 544 of a single
one.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks beyond records and write-backs
   * - ``dual_single_packet``
     - One 160 us dual packet with 1 us slots in a random port order at 25
       dB, into an idle engine
     - Latency
   * - ``dual_map_blocks``, ``dual_map_alternate``, ``dual_map_random``
     - Four packets of CTE length 20 back to back from idle, then 12 packets
       3,000 cycles apart of lengths 10 to 20, from five tags with the
       memory ready 90% of the time. The blocks and alternating orders are
       fixed per bank with the reference port inside a working band, and
       ``dual_map_random`` draws a new permutation every sweep. The random
       case also runs with the seed ``second_walk``
     - ``hold_check`` on the burst (window 180 cycles, limit 200, the first
       two packets granted at once), ``stalls_check`` on the spaced packets
       (no refused beat), latency
   * - ``dual_pure_pol1``
     - Sources of pure polarization 1. First the reference port is on
       polarization 0, and four packets from one tag give ``ST_ERR_COHERE``
       (a draw whose reference noise passes the coherence limit is drawn
       again), followed by a solved packet with at least a quarter of its
       power on polarization 0. Then a
       commit moves the reference to a polarization 1 port, and six packets
       at 10 to 30 dB solve while the polarization 0 snapshots carry noise
       only
     - The four error records, the restart after them, latency
   * - ``dual_coherent_smooth``
     - Eight packets of two coherent paths 12 degrees of elevation and 40 of
       azimuth apart at 20 dB in a dual smoothing bank, their polarizations
       90 degrees apart on the Poincare sphere in half of the packets and
       equal in the other half
     - Source counts and ranked peaks as the model. The vector writer fails
       if the model's records do not change with ``SMOOTH`` clear
   * - ``epoch_commits_dual``
     - As ``epoch_commits``, with 50 commits alternating single and dual
       banks (a dual smoothing bank every sixth epoch), dual port orders
       drawn per bank, packets of lengths 12 to 20, 12 to 30 dB, and images
       16 KB apart. Replayed, with the seeds ``nominal`` and ``second_walk``
     - Every job in the mode of its bank, the restart of a tag after a flip,
       the read beats of every load, and the latency of every record in the
       replay
   * - ``dual_orthogonal_ref``
     - Four tags on a bank with alternating feeds and the reference port on
       polarization 0. Two of them first solve a packet of polarization 0.
       Each tag then sends a packet of pure polarization 1 at 30 dB and a
       packet of a polarization between the feeds
     - ``ST_ERR_COHERE`` for the orthogonal packets, and the next packet of
       each tag restarting or merging as if they had not come
   * - ``dual_band_edges``
     - A dual bank and then a single bank, each with both slot durations.
       The reference port sits at the first and the last position of every
       working band and next to each edge outside it (both ends of the sweep
       for dual packets with 2 us slots), in one permutation repeated every
       sweep, at 28 dB
     - ``REF_OUTSIDE`` as the band table gives it. The writer holds its own
       copy of the table, so the model's flag is checked against the drift
       unit specification
   * - ``dual_errors``
     - A port repeated in the first sweep, in the second sweep, and in the
       trailing sweep at W = 2 and at W = 1, dual packets of length 9 (1 us),
       17 (2 us) and 6 (1 us), a reference beat on the other feed of the
       reference element, a saturated trailing beat at W = 1 and at W = 2,
       and a bank with one index unmapped, each followed by a good packet of
       its tag
     - The error statuses of the interface specification, ``ST_ERR_SAT`` only
       at W = 1, ``DUAL`` in the error records, ``PKT_COUNT``,
       ``REC_COUNT``, ``ERR_COUNT`` and ``RING_HEAD``
   * - ``dual_short_burst``
     - Three bursts of four dual packets back to back from idle (CTE length
       10 with 1 us slots, 18 with 2 us and 10 with 1 us) in a dual smoothing
       bank with 8 sweeps and the full field of view, each burst after the
       records of the one before
     - ``hold_check`` with the first two packets of each burst granted at
       once. Latency of every record, which the fourth packet of a burst of
       the shortest packets tests hardest
   * - ``single_image_release10``
     - A release 1.0 image loaded into a single bank, then 12 packets of one
       to four snapshots with both slot durations. The packets of one
       snapshot use a tag of their own, because their records change and a
       merge would carry the change into the other tags
     - 544 read beats. ``DUAL`` clear in every record. The vector writer
       compares the model's records of the eight packets of two or more
       snapshots with the release 1.0 model's records of the same packets,
       stored in ``dv/tests/cases/single_image_release10.hex``, with
       ``REF_OUTSIDE`` masked. A record whose source count the spread limit
       lowers is left out, because release 1.0 had no such limit (one of the
       eight with the seed ``nominal``)

Results of the top-level cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from ``python3 dv/run_tests.py --unit top --build
build/test --jobs 2`` on the final design, in which all 61 top-level cases
passed. Latency is counted as in Latency and throughput. Every record and
every context write-back equals the model's.

.. list-table::
   :header-rows: 1

   * - Case and seed
     - Records
     - Latency (cycles)
     - Outcome
   * - ``dual_single_packet`` nominal
     - 1
     - 5,597
     - ``DUAL`` set
   * - ``dual_map_blocks`` nominal
     - 16
     - 11,001 at most, 6,390 mean
     - Burst: packets 2 and 3 refused for 165 and 67 cycles from beat 7,
       packets 3 and 4 waited 98 and 2,765 cycles for their grants. No
       refused beat in the spaced packets
   * - ``dual_map_alternate`` nominal
     - 16
     - 10,960 at most, 6,412 mean
     - Burst: 165 and 52 refused cycles, grant waits of 113 and 2,780 cycles.
       No refused beat in the spaced packets
   * - ``dual_map_random`` nominal, second_walk
     - 16, 16
     - 11,010 and 10,973 at most
     - Burst: 97 and 53, then 165 and 53 refused cycles, grant waits of 112
       and 2,779 cycles in both. No refused beat in the spaced packets. 7 and
       12 records with ``REF_OUTSIDE``, because a new order every sweep moves
       the reference port
   * - ``dual_pure_pol1`` nominal
     - 11
     - 11,007 at most
     - 4 ``ST_ERR_COHERE`` and 7 solved records
   * - ``dual_coherent_smooth`` nominal
     - 8
     - 11,107 at most
     - 8 ``ST_OK``, source counts and peaks as the model
   * - ``dual_orthogonal_ref`` nominal
     - 10
     - 10,727 at most
     - 4 ``ST_ERR_COHERE`` and 6 ``ST_OK``, all with ``REF_OUTSIDE``, because
       the drawn reference position of the bank lies outside the bands
   * - ``dual_band_edges`` nominal
     - 21
     - 11,115 at most
     - 10 dual records, 11 with ``REF_OUTSIDE``, each as the band table gives
       it
   * - ``dual_errors`` nominal
     - 23
     - 8,615 at most
     - 6 ``ST_ERR_ANTENNA``, 3 ``ST_ERR_LENGTH``, 1 ``ST_ERR_SAT`` and 13
       ``ST_OK``, every record with ``DUAL``, the counters as the records
       give them
   * - ``dual_short_burst`` nominal
     - 12
     - 11,153 at most, 8,790 mean
     - Packet 2 of each burst refused for 67 cycles, packets 3 and 4 waited
       about 165 and 2,872 cycles for their grants. 8 records with
       ``REF_OUTSIDE``
   * - ``single_image_release10`` nominal
     - 12
     - 11,126 at most
     - The 8 records of two or more snapshots equal release 1.0's apart from
       ``REF_OUTSIDE``, which 4 of the 12 records carry. All 4 one-snapshot
       records differ from release 1.0's
   * - ``epoch_commits_dual`` nominal, second_walk
     - 148, 147
     - 10,513 and 10,897 at most
     - 50 flips each, 75 and 74 dual records, 125 and 128 restarts of a tag
       last seen under an older epoch. Every record equals the model under
       its epoch

Before the grant rule, the bursts of the dual map cases were refused for 359
to 495 cycles over three packets, all inside the drift hold.

Before the grant rule of the interface specification (section Flow control
and the grant), ``dual_short_burst`` failed its latency limit with 14,054
cycles for the fourth record of its first burst, and was listed as a known
failure. A burst of the shortest packets, which end soon after their
grants, left the fourth job behind three whole solves. :doc:`design_review`
(section Review of the dual-polarized array amendment) records the finding,
and :doc:`known_issues` gives the chain of that job.

Cover points of the dual mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkers of cfg, ingest, drift and cov and the record cover checker carry
these points. They are counted with the others (Coverage, above) and were
all hit in the coverage run.

.. list-table::
   :header-rows: 1

   * - Checker
     - Points
     - Hit when
   * - ``sdw_cfg_chk``
     - ``c_dual_load``, ``c_single_load``
     - A load of 1,056 beats ends, or a load of a single image ends after 544
   * - ``sdw_cfg_chk``
     - ``c_cal_pol1``
     - Drift requests a polarization 1 calibration entry
   * - ``sdw_cfg_chk``
     - ``c_commit_single_to_dual``, ``c_commit_dual_to_single``
     - A flip changes the mode while jobs are in the table
   * - ``sdw_ingest_chk``
     - ``c_dual_sweep_blocks``, ``c_dual_sweep_alternate``,
       ``c_dual_sweep_mixed``
     - A dual sweep ends that was one feed after the other, alternated the
       feeds, or neither
   * - ``sdw_ingest_chk``
     - ``c_dual_one_sweep``, ``c_dual_two_sweeps``,
       ``c_single_one_snapshot``
     - A good packet of that shape ends
   * - ``sdw_ingest_chk``
     - ``c_dual_too_short``
     - A dual packet of 16 to 31 switched beats ends with ``ST_ERR_LENGTH``
   * - ``sdw_ingest_chk``
     - ``c_repeat_trailing``, ``c_dual_repeat_trailing``
     - A port repeated in the trailing sweep gives ``ST_ERR_ANTENNA``, in
       either mode or in a dual bank
   * - ``sdw_ingest_chk``
     - ``c_marker_held``, ``c_marker_held_one_beat_next``
     - The end marker is held, and a one-beat packet arrives behind it
   * - ``sdw_drift_chk``
     - ``c_dual_blocks``, ``c_dual_alternating``, ``c_dual_mixed``,
       ``c_dual_order_change``, ``c_dual_two_sweeps``
     - A dual marker arrives after sweeps in blocks, alternating, or mixed
       order, after two sweeps of different order, or after two good sweeps
   * - ``sdw_drift_chk``
     - ``c_trailing_pairs_single``, ``c_trailing_pairs_dual``,
       ``c_trailing_saturated``
     - An estimate of a one-sweep job starts with trailing pairs, or a
       one-sweep job has a saturated trailing beat
   * - ``sdw_drift_chk``
     - ``c_ref_outside``, ``c_dual_after_single``, ``c_single_after_dual``
     - An event carries ``ref_outside``, or a good job follows one of the
       other mode
   * - ``sdw_cov_chk``
     - ``c_dual_blocks``, ``c_dual_alternate``, ``c_dual_mixed``
     - A dual sweep of that order ends
   * - ``sdw_cov_chk``
     - ``c_pol_buffers_full``, ``c_both_pols_pending``, ``c_refused_sample``
     - Both buffers of one polarization are full, both polarizations have a
       buffer in use, or a sample is refused
   * - ``sdw_wr_cover``
     - ``c_record_dual``, ``c_record_dual_aborted``,
       ``c_record_dual_error``, ``c_record_ref_outside``
     - A record is issued with ``DUAL``, a dual ABORTED or error record, or
       a record with ``REF_OUTSIDE``

``sdw_top_cover.c_abort_dual_drift_cov`` counts an abort while drift or cov
holds a job of a dual bank. It was hit 10 times, by the three stress cases
of the list (``mixed_walk``, ``stress_walk_010`` and ``stress_walk_047``), in
a coverage run of the 61 top-level cases with the track unit in the design
and tracking disabled in every case. Aborts inside dual jobs are also placed
by ``drift dual_abort`` and ``ctrl record_flags``. No point counts the dual jobs that
leave cov by ``n_snap`` at the top level.

Accuracy and latency
~~~~~~~~~~~~~~~~~~~~

``make use-case-dual`` draws 2,000 CTEs of one source at random angles and
at a polarization drawn uniformly on the Poincare sphere, 10 to 30 dB, with a
random carrier offset and per-port gain and phase errors that the
calibration removes. The CTEs are 160 us with 1 us slots, and the reference
port lies inside a working band. The ports are switched in the balanced
order that the interface specification advises (section Dual-polarized
banks). The first run below used element blocks, each feed in raster order,
with the reference port at position 5 (``ORDER`` and ``REF_POSITION``
choose them). The reference MUSIC
de-rotates with the true carrier offset and calibrates exactly, as in use
case 1, and sums the two polarizations' snapshots into one covariance as the
engine does. ``make use-case-dual-rtl`` writes the same packets as a
top-level vector folder, runs the top-level testbench on them and judges the
records.

.. list-table::
   :header-rows: 1

   * - Run
     - Target
     - Result
   * - ``make use-case-dual ORDER=blocks``, packets whose reference
       port receives at least a quarter of the source power
     - At least 98% within 0.25 degree of MUSIC, error records counted as
       misses
     - 1,291 of 1,493 (86.47%), missed. 101 of the 202 misses lie 80 to 90
       degrees from the zenith (of 253 packets there), 77 at 60 to 80
       degrees (of 486) and 24 below 60 degrees (of 754)
   * - ``make use-case-dual`` in the balanced order, counted packets
     - 98%
     - 1,476 of 1,493 (98.86%), with one ``ERR_COHERE`` record among the 17
       misses, and 409 of the other 507 (80.67%). MUSIC itself is within 1
       degree of the true direction in 1,604 of the 2,000 packets. A first
       run of 500 packets gave 384 of 389 (98.71%)
   * - ``make use-case-dual ORDER=blocks``, the other packets
     - None. Counted, and their figure printed beside the target
     - 391 of 507 (77.12%), with 44 ``ERR_COHERE`` and 1 ``ERR_OFFSET``
       records among the misses. MUSIC itself is within 1 degree of the
       true direction in 1,573 of the 2,000 packets
   * - ``make use-case-dual SLOT=2 COUNT=200``
     - None
     - 158 of 161 counted packets (98.14%), 32 of the other 39 (82.05%),
       ``REF_OUTSIDE`` in every record
   * - Reference positions outside the working bands
       (``make use-case-dual REF_POSITION=N COUNT=200``)
     - None
     - position 13: 145 of 161 counted packets (90.06%), 22 of the other 39
       (56.41%). Position 29: 131 of 146 (89.73%), 24 of the other 54
       (44.44%). ``REF_OUTSIDE`` in every record
   * - ``make use-case-1 CTE=mixed COUNT=300 SEED_NAME=mixed_length_walk``,
       single bank with the trailing pairs
     - 98% (use case 1)
     - 275 of 300 (91.67%), against 177 (59.0%) in release 1.0 (Results,
       above)
   * - ``make use-case-dual-rtl``
     - Every record equal to the model's, every job within 14,000 cycles
     - All 2,000 records equal the model's, with ``DUAL`` set and
       ``REF_OUTSIDE`` clear. Latency 11,131 cycles at most, 10,753 mean.
       The angle score was not measured

The misses follow the offset step and the sweep order of the run. MUSIC
de-rotated in floating point with the engine's own step, with exact
calibration and no fixed point, misses 210 of the 1,493 counted packets, 195
of them among the 202 misses of the bit-true run. At 10 to 15 dB the step
slips by whole turns in some packets, and above 15 dB its rms error is
2.8e-5 to 8.8e-5 turn/us, below the 2.0e-4 of the drift study. The run
switches the ports in element blocks, each feed in raster order, so the
residual step error becomes a linear phase across the array, the same in
every snapshot, and MUSIC reads it as a tilt of the direction. The tilt
moves the elevation by a factor of 1 / cos(el), which grows toward the
horizon. The drift study's tilt measure leaves that factor out and so
understates the loss of this order about five times. In floating point with
the engine's step, the share of counted packets missed from the step alone
depends on the order:

.. list-table::
   :header-rows: 1

   * - Sweep order
     - Counted packets
     - Missed from the step alone
   * - Element blocks (the run above)
     - 1,493
     - 210 (14.07%)
   * - Alternating feeds
     - 749
     - 213 (28.44%)
   * - One random permutation per bank
     - 765
     - 23 (3.01%)
   * - Blocks of an element order whose time moments against the element
       positions are zero in each feed
     - 765
     - 5 (0.65%)

In a bit-true rerun of the 31 misses among the first 300 packets, the true
step in drift recovers all 31, so the fixed-point path costs nothing once
the step is right. The run applies the SNR to the whole source power, which
the two feeds share, so at one SNR a dual covariance holds half the signal
energy of a single-bank packet of 160 us. The drift output equals a floating-point
de-rotation and calibration with the engine's step to about 1 LSB, and no
fault was found in the dual path of the model or the scenario.
:doc:`known_issues` lists the miss of the element-block order.

The latency of dual jobs through the RTL is measured by the top-level cases
above, whose longest record took 11,153 cycles (``dual_short_burst``), and by
the stress run on the final design, whose 5,747 timed dual records took at
most 10,958 cycles (Randomized stress).

Proofs
------

``make formal`` runs the SymbiYosys tasks listed in ``formal/proofs.list``
through ``formal/run.sh``, up to ``JOBS`` of them at a time. A task passes
only when SymbiYosys reports PASS for it. A failed or undecided result, an
unreached cover, an error, or a task that runs longer than 600 seconds fails
the target. The script prints the step at which each cover was reached and
names every cover left unreached. A cover task (one whose name begins with
``cover``) that reaches no cover fails as well, because SymbiYosys passes a
cover task whose covers were all removed. Every property of the units is also written
as concurrent SVA in the bound checker of its unit (``rtl/check``) and runs in
every simulation. Verilator and the SymbiYosys front end accept different
assertion forms, so each checker carries the one-expression form for the
proofs in its ``FORMAL`` branch.

.. list-table:: Proofs run by CI
   :header-rows: 1

   * - Property
     - Task
     - Engine
     - Depth
   * - Jacobi controller completion within its cycle bound, at N = 4
     - ``formal/jac/jac_ctrl.sby prove``
     - smtbmc with yices, k-induction
     - unbounded (induction depth 8)
   * - Context store pinning, waiting, abort and port assertions, with a 4 by
       4 matrix and with the product's 16 by 16 matrix
     - ``formal/ctx/ctx.sby prove`` and ``prove_full``
     - abc pdr
     - unbounded
   * - Same-tag read-modify-write ordering (``a_merge_reads_latest``), with
       its helper invariants and the PDR assertions assumed, at both matrix
       sizes
     - ``formal/ctx/ctx.sby induct`` and ``induct_full``
     - smtbmc with yices, k-induction
     - unbounded (induction depth 4)
   * - Exactly one record per accepted packet, no job reading two epochs,
       ring pointers never overrunning, no grant while two jobs wait for the
       Jacobi array (``a_grant_array_wait``)
     - ``formal/ctrl/ctrl.sby prove``
     - smtbmc with yices, k-induction
     - unbounded (induction depth 2)
   * - One output of the track unit per result taken, in order and
       unchanged, nothing given for a result taken in or before an abort
       cycle, one store read-modify-write in flight at the context slot of
       the record in work, an update record given to wr within 400 cycles of
       its entry to work while wr is ready and any other within 4
     - ``formal/track/track.sby prove``
     - smtbmc with yices, k-induction
     - unbounded (induction depth 4)

The reductions of each proof are described beside it: the context store in
:doc:`ctx_ordering`, the Jacobi controller in the jac unit document, the
control plane in Control-plane proofs (``formal/ctrl``) and the track unit in
Track unit proofs (``formal/track``). The control-plane
proof takes sched, cfg and wr together with every other input free. Its properties are
not inductive on their own, so the proof adds ten helper invariants
(``formal/ctrl/sdw_ctrl_prop.sv``) that tie the job table to the writer, the
loader to the bank states, and the sampled ring occupancies to HEAD and TAIL.
Each helper is an assertion proved in the same run, and the induction fails
at its depth without any one of them. The helpers are not written as
concurrent SVA, because they reach into three units. The context store's
ordering is proved the same way, with 29 helper invariants
(:doc:`ctx_ordering`).

The track proof takes the track unit alone with every input free. None of
its properties reads a value the filter computes, so the proof frees the
filter's owner compares, decisions and record fields in every cycle
(``cutpoint``), which leaves every path of the sequencer open and the
datapath out of the cone. Its 24 helper invariants tie a queue of the
results taken to the unit's three registers, and bound the age of an update
record by the filter state it has reached, 231 cycles at most. The
control-plane proof leaves wr's result port free, so its record count holds
for the stream that track gives. The track proof shows that this stream is
search's, in order, unchanged and without the results an abort drops. With
no assumption on the inputs either unit drives for the other, the two proofs
together give one record per accepted packet, in order, with track between
search and wr. The pairing of a record with its own result depends on
search's order and is checked in simulation by the wr checker.

Every proof in CI also runs cover properties for the events its properties
are about, and an unreached cover fails the run. Some cover tasks add
assumptions that leave one schedule or few choices, so that a deep event is
found in seconds. An event reached under such assumptions is reachable
without them, and the assertions are proved with every input free.

.. list-table:: Covers run by CI
   :header-rows: 1

   * - Task
     - Covers and the step each was reached at
     - Assumptions of the search
   * - ``formal/ctrl/ctrl.sby cover``
     - commit flip with a job of the old bank in flight (17), flip between a
       single and a dual bank with a job of the old bank in flight (18),
       record retired (25), record held by a full ring (28)
     - bank image of two beats, four for a dual image, as in the ``bmc``
       task
   * - ``formal/ctx/ctx.sby cover``
     - lookup waiting on a pinned victim (28), eviction of the context it
       waited on, whose merge was in flight (52), second job of one tag at
       merge (53), forwarded merge (53)
     - no abort, jac ready
   * - ``formal/ctx/ctx.sby cover_deep``
     - third job of one tag at merge (94), merge from the RAM (94)
     - no abort, jac ready, steps 94 to 96 only
   * - ``formal/jac/jac_ctrl.sby cover_done``
     - job finished (300)
     - every job offered at once with four sweeps, no abort, output ready,
       step 300 only
   * - ``formal/jac/jac_ctrl.sby cover_stall``
     - output beat stalled, which the bound does not count (297)
     - as ``cover_done`` with the output never ready, step 297 only
   * - ``formal/jac/jac_ctrl.sby cover_abort``
     - abort of a running job (7)
     - none
   * - ``formal/track/track.sby cover``
     - pass-through result given to wr (6), output held by wr (6), abort
       between a record's store read and its write (6)
     - filter decisions and fields free, as in the ``prove`` task
   * - ``formal/track/track.sby cover_update``
     - update record given to wr (82)
     - as ``cover``, steps 81 and 82 only

The first job of the Jacobi controller finishes at step 300 and its first
output beat can stall at step 297. An earlier search that checked every step
from 296 with the abort left free reached the stall at 297 and the finished
job at 300, and that search took over six minutes, so CI searches only those
steps. The step of the third merge and of the merge from the RAM was taken from a
simulation of the proof top with the same inputs. An update record of the
track unit first reaches wr at step 82, on the path of one peak and a
restart. A search of every step from reset found it there in about four
minutes, so CI searches only steps 81 and 82.

.. list-table:: Tasks outside CI
   :header-rows: 1

   * - Task
     - Purpose
     - Last result
   * - ``formal/ctx/ctx.sby bmc``
     - every context store assertion to 100 cycles (abc bmc3), for the
       counterexamples of planted faults
     - found the missing forwarding at step 53, as :doc:`ctx_ordering`
       records
   * - ``formal/ctrl/ctrl.sby bmc``
     - Control-plane properties and helpers to 40 cycles (abc bmc3)
     - passed in 38 s on the shared host, with the helpers
   * - ``formal/track/track.sby bmc``
     - track properties and helpers to 12 cycles (smtbmc with yices), for
       the traces of planted faults (``formal/track/plant_faults.sh``)
     - found the three planted faults that fail within 12 cycles, at steps
       4, 5 and 8; on the design it was not run to its full depth
   * - ``formal/track/track.sby cover_update_full``
     - the update record given to wr, without the cut points
     - undecided: step 81 proved unreachable, step 82 not decided in 30
       minutes
   * - ``formal/track/track.sby cover_longest``
     - an update record leaving work after 231 counted cycles, the bound of
       the helper invariants
     - reached at step 235 in 438 s

Run such a task from its folder, for example
``sby -f ctx.sby --prefix /tmp/ctx bmc``.

The stage was last run with ``JOBS=1``, one task after another as CI runs it,
on the shared 8-core host at a load of about 15. All twelve lines passed in
208 s of task time: the control-plane proof in 6 s and its covers in 50 s,
the context store's ``prove`` in 16 s, ``induct`` in 4 s, ``prove_full`` in
33 s, ``induct_full`` in 7 s, ``cover`` in 37 s and ``cover_deep`` in 23 s,
and the Jacobi proof in 1 s with its covers in 8, 22 and 1 s. On the final
release 1.1 design, ``make formal JOBS=2`` passed all twelve lines on the
shared host, with the tasks taking 15 s (control-plane proof), 103 s (its
covers), 36, 16, 101, 15, 82 and 48 s (the context store's ``prove``,
``induct``, ``prove_full``, ``induct_full``, ``cover`` and
``cover_deep``), and 2, 14, 35 and 2 s (the Jacobi proof and its covers).
With the track proof added, ``make formal JOBS=2`` passed all fifteen lines
in 3 minutes 51 s at a load of about 12, with 451 s of task time: the
control-plane proof in 8 s and its covers in 89 s, the context store's tasks
in 35, 12, 68, 13, 74 and 49 s, the Jacobi proof in 1 s with its covers in
15, 44 and 1 s, and the track proof in 13 s with its covers in 3 and 26 s.
The stage has not been timed on an idle host.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 67 one-line faults of the
RTL: the 30 rows of release 1.0, 13 rows drawn on the lines that the
dual-polarized feature added (M34 to M46, with ``--new-since`` and the source
names ``dual`` and, for the grant rule of sched, ``dual-grant``), 13 rows
drawn on the lines that tracking added (M47 to M59, with ``--new-since``),
ten of them in track, two in sched and one in cfg, and 11 rows drawn on the
lines changed since release 1.2 (M60 to M70, with ``--new-since`` and the
source name ``repairs``). Of these, two are in cfg, two in ctx, four in
order, one in jac, and one each in the skid buffer and the FIFO of
``rtl/common``, which are drawn and enabled as the units ``skid`` and
``fifo``. They are deliberate test
bugs, never part of the design: each is planted
only in a copy of the RTL under the build folder. A row gives the unit, the
kind (control or data), the file and line, the operator, the old and new text
and the test that must catch the fault. ``dv/mutants/draw_mutants.py`` drew
the lines with ``shuf`` from a named random source and picked each
operator from the fixed list in ``operators.py``. Rows are only added. A row
leaves the table only if its mutant does not build or its line is gone. A
row's test may be changed before the row is first run. After a run it is
changed only to a test added for the purpose, and the commit says why.

``make mutants`` runs ``dv/mutants/run_mutants.py`` on the rows of the units
listed in ``enabled.list``. A mutant is killed when its test fails by its own
check, an assertion or the testbench's cycle watchdog. A copy that does not
build and a wall-clock time-out are errors, not kills. The run fails on any
survivor that is neither waived nor listed in ``known_survivors.list``, on an
error, and on more than two waivers without an equivalence proof.

Rows whose tests run on the same testbench share one copy, built once. In
that copy each drawn line is rewritten into one line that acts as the mutant
line when the simulation is started with ``+mutant=<number>`` and as the
original otherwise. For example, M29 becomes ``if (sdw_mutant_pkg::active ==
29) begin full_events_q <= full_events_q - 1'b1; end else begin
full_events_q <= full_events_q + 1'b1; end``. The copy first runs every test
of its group with no mutant selected, and all must pass, or every row of the
group is an error. Each row then runs its own test with its mutant selected.
A testbench with one row, and a row whose line cannot be rewritten that way
(M57), gets a plain copy with the mutant line in place. The control-plane
testbench took about 12 minutes to build on an idle host when this was
set up, so one copy per mutant would not fit the stage's time. In the runs
of the tracking rows it built in 129 to 148 s on the shared host.

A survivor that no test can catch is proved equivalent in
``formal/mutants`` (``prove_equivalent.py``) and waived in ``waivers.list``
with its proof named. ``make mutants`` runs the proof of every waived row
and keeps the waiver only while the proof passes. A SymbiYosys property
proof from reset is accepted where eqy cannot decide. At most two mutants
may be waived without such a proof. A survivor that is neither killed nor
waived is listed with its reason in ``known_survivors.list`` and in
:doc:`known_issues`.

M20 and M65 are proved with eqy on the mutated instance (the ranking
instance of search and the count instance of order). M09, M13 and M26 are proved
with SymbiYosys property proofs from reset, which carry their waivers. eqy
was tried for them from the reset state, with the mutated register and the
state that decides when it is read left unmatched. For M26 the partition of
the gather register and the calibration writes passed, and a planted capture
on odd beats made it fail, but the partition of the loaded tables was not
decided, so that check (``prove_equivalent.py --from-reset M26``) does not
pass and is not part of the waiver. For M13 the eqy run of ``sdw_cov`` did
not finish partitioning in 12 minutes, and M09 was not run.
``formal/mutants`` gives the details. M39 and M58 are proved
with SymbiYosys miter proofs of the module and its mutant copy, which carry
their waivers.

.. list-table:: Mutant results of ``make mutants``
   :header-rows: 1

   * - Mutants
     - Testbench and case
     - Outcome
   * - M01, M33 (ingest)
     - ``ingest back_to_back``
     - killed
   * - M02 (ingest)
     - ``ingest header_short``
     - killed
   * - M04, M05 (drift)
     - ``drift back_to_back``
     - killed
   * - M06 (drift, stage valid held through reset)
     - ``drift reset_after_ref``
     - killed
   * - M07, M08 (ctx)
     - ``ctx random_stream``
     - killed
   * - M09 (ctx, quotient not cleared)
     - ``ctx random_stream``
     - survives, proved equivalent, waived
   * - M10, M11, M12 (jac)
     - ``jac random_psd``
     - killed
   * - M13 (cov, product valid reset value)
     - ``cov back_to_back``
     - survives, proved equivalent, waived
   * - M15 (cov)
     - ``cov back_to_back``
     - killed
   * - M31 (cov)
     - ``cov random_mix``
     - killed
   * - M16 (rvt)
     - ``rvt back_to_back``
     - killed
   * - M18, M32 (order)
     - ``order random_spectra``
     - killed
   * - M19 (steer)
     - ``search one_source``
     - killed
   * - M20 (search, ranking of equal costs)
     - ``search tied_coarse_minima``
     - survives, proved equivalent, waived
   * - M21, M22 (search)
     - ``search three_sources``
     - killed
   * - M23, M24 (sched)
     - ``ctrl abort_burst``
     - killed
   * - M25 (sched)
     - ``top error_packets``
     - killed
   * - M26 (cfg, calibration gather)
     - ``ctrl load_commit_epoch``
     - survives, proved equivalent, waived
   * - M27 (cfg, ``prdata`` of a write)
     - ``top reconfig``
     - killed
   * - M28 (cfg)
     - ``top reconfig``
     - killed
   * - M29, M30 (wr)
     - ``ctrl ring_full_stall``
     - killed
   * - M34, M35 (ingest)
     - ``ingest trailing_forward``
     - killed
   * - M36 (ingest)
     - ``ingest single_ignores_pol``
     - killed
   * - M37 (cov)
     - ``cov dual_random_orders``
     - killed
   * - M38 (cov)
     - ``cov error_then_good``
     - killed
   * - M39 (cfg, control word seen one beat late)
     - ``ctrl single_image_load``
     - survives, proved equivalent, waived
   * - M40 (cfg)
     - ``ctrl dual_image_load``
     - killed
   * - M41 (sched)
     - ``ctrl record_flags``
     - killed
   * - M42 (drift)
     - ``drift dual_one_us``
     - killed
   * - M43 (drift)
     - ``drift dual_power``
     - killed
   * - M44 (drift)
     - ``drift dual_abort``
     - killed
   * - M45 (drift)
     - ``drift dual_two_us``
     - killed
   * - M46 (sched, grant rule)
     - ``ctrl random_mix``
     - killed
   * - M47 to M56 (track)
     - ``track random_traffic``
     - killed
   * - M57 (sched, abort marks)
     - ``ctrl abort_clears``
     - killed
   * - M58 (sched, track view not cleared by reset)
     - ``ctrl random_mix``
     - survives, proved equivalent for sched, waived
   * - M59 (cfg, ``TRACK_CTRL.ENABLE`` not cleared by reset)
     - ``ctrl track_reset``
     - killed
   * - M60 (cfg, ``LOAD_BUSY`` of the loader)
     - ``top load_busy_edges``
     - killed
   * - M61 (cfg, ``BANK_STATUS`` read-only)
     - ``top track_registers``
     - killed
   * - M62 (ctx)
     - ``ctx spread_forwarding``
     - killed
   * - M63 (ctx)
     - ``ctx random_stream``
     - killed
   * - M64, M66, M67 (order)
     - ``order spread_limit``
     - killed
   * - M65 (order, larger floor on a tie)
     - ``order spread_limit``
     - survives, proved equivalent, waived
   * - M68 (jac)
     - ``jac last_beat_fields``
     - killed
   * - M69 (skid)
     - ``ingest back_to_back``
     - killed
   * - M70 (fifo)
     - ``cov back_to_back``
     - killed

Of the 30 rows of release 1.0, 26 are killed and 4 are waived, each with its
proof, and none is listed as a survivor. That is the result of the full
``make mutants`` of release 1.0 in the 8-core CI run in a fresh clone, where the stage took
2.5 minutes (5.8 minutes on one core of the two-core run). An earlier full run took 36 minutes on the shared host at a load
of about 25, because the control-plane copy compiles to one very large C++
file, so the stage fits its 10 minutes only on a host with cores to spare.

M33 took the place of M03, whose line is gone, and is killed.

On the final release 1.1 design the whole table was run with the command
that ``make mutants`` runs, at one job (``python3 dv/mutants/run_mutants.py
--build build/mutants --jobs 1 --builds 1 --proof-jobs 1``): 38 rows are
killed and 5 are waived (M09, M13, M20, M26 and M39), each with its proof
passing in the same run, and none is left as a survivor. The run took 9
minutes on the shared host. Of the 13 rows of
release 1.1, 12 are killed by their unit case and M39 survives. M39 sets the loader's
``control_seen_q`` one beat late, which cannot change an output, because the
two copies differ only while a single image has every burst issued and its
second beat is not yet in, and the load cannot finish then. The miter of
``formal/mutants/prove_equivalent.py M39`` proves the loader and its mutant
copy equivalent by k-induction of depth 3 from reset, fails with the M40
line planted instead, and carries the waiver. M40 and M44 are release 1.0
statements whose alignment changed, so the difference shows them as added.
The grant rule moved the lines of M23, M24, M25 and M41, and the table points
at their lines again. A drawn line that has moved is found by its text, and a
text that stands in several places is taken at the place nearest the drawn
line number, as for M18. ``make mutants`` ran in ``.ci/run`` on release 1.1
with 38 rows killed and 5 waived with their proofs.

M20 was run again alone (``dv/mutants/run_mutants.py --only M20``) against
``search tied_minima`` and then ``search tied_coarse_minima``, and survived
both. Its equivalence check is described in ``formal/mutants``. With the
waivers in place, M20 and M26 were run together
(``run_mutants.py --only M20 --only M26``). Both survived their tests, the
eqy check of M20 and both property proofs of M26 passed, and both were
reported waived.

One case was added and two were extended to kill the survivors. ``drift
reset_after_ref`` resets the unit in the cycle after a reference sample
handshake and then sends a job whose reference power is one step below
``POWER_MIN``. A stale product stage (M06) raises that job's power above the
floor. ``ctrl abort_burst`` ends with an abort after one record has retired
while the next job is still open at the head of the table, and that job must
retire ABORTED (M23). ``ctrl ring_full_stall`` checks that
``RING_FULL_EVENTS`` is at most the number of records and at most
``RING_STALL_CYCLES`` (M29), then resets the block while the writer waits on
a full ring and reads both counters and ``RING_HEAD`` as 0 (M30).

M26 cannot be caught by a test. It loads the gather register on odd beats
too, but the register is read only as the low half of a calibration write, in
the cycle of an odd beat, and then holds the beat before it in both copies
(proved in ``formal/mutants``).

M27 differs only in ``prdata`` in the response of a write. The interface
specification sets ``prdata`` to zero there, and the port monitor of the
top-level testbench checks every write response, so a test can catch M27.
Its test is now ``top reconfig``. Run alone
(``dv/mutants/run_mutants.py --only M27``), it was killed at the setup write
of ``OFFSET_MAX``, whose response carried the register's value 0x2666.

The 13 tracking rows were run on their own with ``python3
dv/mutants/run_mutants.py --build build/mutants --jobs 4 --builds 3
--proof-jobs 1`` and ``--only`` for each of M47 to M59. The ten track rows
share one copy of the track testbench, which built in 26 s, and the run took
4.7 minutes. Every track row is killed by ``track random_traffic``. The
three rows of sched and cfg survived the tests they were drawn with (``ctrl
random_mix`` and ``ctrl reset_traffic``). A case was added for each of M57
and M59, and their rows now name these cases. M58 is proved equivalent for
sched and waived. A second run of M57 to M59 killed M57 and M59 and passed the M58
proof, and a run of M47 to M56 after the fix of the track testbench's
backpressure (Coverage results, above) killed all ten again.

.. list-table:: Tracking rows
   :header-rows: 1

   * - Mutant
     - Fault
     - Caught by
   * - M47 (track)
     - A store write leaves the track's valid bit clear
     - Record 2 is NEW where the model has UPDATED
   * - M48 (track)
     - A result is taken whenever the input buffer is free
     - ``a_output_taken`` of ``sdw_track_chk``
   * - M49 (track)
     - The owner comparison is loaded in every state but the one after the
       store read
     - ``a_new_rule`` (a track restarted although its owner matched)
   * - M50 (track)
     - The filter stays waiting after a peak that is not the last
     - ``a_update_limit`` (more than 400 cycles in work)
   * - M51 (track)
     - The stored valid bit is never taken
     - ``a_new_rule``
   * - M52 (track)
     - The peak counter is not cleared after the last peak
     - Record 40 reports peak 2 where the model has 0
   * - M53 (track)
     - The store's valid bits are cleared in every cycle out of reset
     - Record 2 is NEW where the model has UPDATED
   * - M54 (track)
     - The update flag of the record in work keeps its first value
     - The testbench's progress watchdog at cycle 4,041
   * - M55 (track)
     - The rate shift subtracts the exponent of dt
     - Record 49 has residual 562 where the model has 14,243
   * - M56 (track)
     - The input buffer's valid is cleared in every cycle out of reset
     - ``a_held_bound``
   * - M57 (sched)
     - An abort marks no job, so no job retires ABORTED and no slot is
       cleared
     - ``ctrl abort_clears``: the aborted jobs never retire and the
       testbench's drain limit fails the case
   * - M58 (sched)
     - A reset leaves the track view of every entry as it was
     - Not caught, proved equivalent for sched (below)
   * - M59 (cfg)
     - A reset leaves ``TRACK_CTRL.ENABLE`` as it was
     - ``ctrl track_reset``: ``TRACK_CTRL`` reads 0x00104001 after the
       reset where 0x00104000 is expected

``ctrl random_mix`` never aborts, so it cannot catch M57, and ``ctrl
abort_burst`` and ``ctrl record_flags`` also fail with it. ``ctrl
reset_traffic`` writes no tracking register before its resets, and M59
survived it because Verilator's random start value of ``ENABLE`` was 0 with
its seed. ``ctrl track_reset`` sets every tracking bit before a reset in
mid-traffic, so the fault shows at any start value.

M58 cannot be caught at the block's ports. An entry's track view is loaded
at its grant, so after a reset the two copies differ only in entries not yet
granted, and no reader looks at those. The miter proof of
``prove_equivalent.py M58`` shows this for ``sdw_sched``: every output is
the same, the clear requests name the same slots, and ``sched_track_job``
is the same for every entry granted since the reset. That track reads the
view only at the slot of a result it holds, whose job was granted after the
reset because every unit resets together, is from reading ``sdw_track`` and
is not part of the proof (:doc:`known_issues`). The proof fails with the
track clear register held in reset planted instead, and is not decided with
the M57 line planted (``formal/mutants`` gives the details).

The 11 rows drawn since release 1.2 were run on their own with
``python3 dv/mutants/run_mutants.py --build build/mutants --jobs 2`` and
``--only`` for each of M60 to M70. The run took 2.5 minutes on the shared
host, with the top, ctx and order copies shared and M63, M65, M68, M69 and
M70 in copies of their own, and the M65 proof beside them. Ten rows are killed and M65 is waived. The table
below gives the check that caught each one.

.. list-table:: Rows drawn since release 1.2
   :header-rows: 1

   * - Mutant
     - Fault
     - Caught by
   * - M60 (cfg)
     - ``LOAD_BUSY`` and the start refusal see a running load only in the
       loader's fail cycle
     - ``a_load_busy_reported`` of ``sdw_cfg_chk`` (``LOAD_BUSY`` 0 with a
       bank LOADING)
   * - M61 (cfg)
     - ``BANK_STATUS`` is writable
     - The write of all ones to ``BANK_STATUS`` completes without
       ``pslverr``
   * - M62 (ctx)
     - The scale range is loaded at step 0 of every state but ``M_PREP``,
       and not in ``M_PREP``
     - jac beat 17 differs from the model
   * - M63 (ctx)
     - The zero field above the scale range is widened, so the write-back
       word loses the exponent
     - The context monitor's check of write-back 0 against the sequential
       merge
   * - M64 (order)
     - The spread term is loaded from every log2 result but that of the
       spread
     - Job 13 differs from the model
   * - M65 (order)
     - The larger floor is chosen with ``>=`` instead of ``>``
     - Not caught, proved equivalent (below)
   * - M66 (order)
     - The spread limit is on only for a spread of 0
     - Job 0 differs from the model
   * - M67 (order)
     - The count limit keeps its start value
     - Job 0 differs from the model
   * - M68 (jac)
     - The spread of the eigen beats keeps its start value
     - Job 0 beat 0 differs from the model
   * - M69 (skid)
     - A give sets the spare flag, so data is repeated and the input stalls
     - Output beat 2 differs from the model
   * - M70 (fifo)
     - The FIFO pops on ``out_ready`` also when it is empty
     - ``a_head_stable`` of ``sdw_fifo_chk``

M61 survived ``top track_registers`` in the first run, because the case
wrote no read-only register but ``ID`` and ``VERSION``. The case now writes
all ones to every read-only register of the map, expects ``pslverr`` on
each and reads each one but ``STATUS`` back as 0. It passes on the RTL and
kills M61. M65 cannot be caught, because the comparison chooses between the
two values it compares, so on a tie either choice gives the same floor. The
eqy check of ``prove_equivalent.py M65`` proves the count instance of
``sdw_order`` and its mutant copy equivalent in about 30 s, fails with the
M66 line planted instead, and carries the waiver.

With these runs the table has 60 rows killed and 7 waived, each waiver with
its proof, and no survivor. The whole table has not been run in one
``make mutants`` on this tree.

Gate level
----------

``make gls`` checks the netlists of ``make synth`` in simulation with
zero-delay cell models (see Gate-level simulation in :doc:`implementation`).
It runs ``make synth`` first when the joined netlist is missing, refuses a
joined netlist that holds an empty unit, and is outside CI.

.. list-table::
   :header-rows: 1

   * - Check
     - Simulator
     - Passes when
   * - Reset of each of the thirteen unit netlists (``dv/gls/run_reset.py``)
     - Icarus, every flop and macro word starting at X
     - In both runs of the harness, every output of the unit is 0 or 1 in
       each of the 40 cycles after reset, apart from the exclusions below,
       and the value rules below hold
   * - Reset of the glue: the netlist of ``sdw_top`` with every unit as a stub
       whose outputs are 0
     - Icarus
     - The ``rst_n`` of every unit is 0 from the assertion of ``rst_n`` until
       the block leaves reset, and 1 in each of the 40 cycles after, and every
       output of the block is known
   * - Top-level case ``single_packet`` (seed ``nominal``) on the joined
       netlist, with the testbench of ``dv/tb``
     - Verilator, with the random initial values of the RTL run
     - The testbench prints its pass line: the record and the context
       write-back equal the model's, and the latency is inside 14,000 cycles

The target fails on any unknown or wrong output, on a unit whose netlist is
missing or whose check ends without its result line, and on a failed build,
a crash, the memory limit (``GLS_MEMORY``) or the time limit
(``GLS_TIMEOUT``) of any step. For each unit it prints the outputs checked,
the unknown ones, and the time and peak memory of the compile and of each
run.

Reset check of the units
~~~~~~~~~~~~~~~~~~~~~~~~

The reset check runs on each unit's own netlist, because the Icarus compile
of the whole joined netlist was stopped unfinished at 11.2 GB after 31
minutes. ``dv/gls/run_reset.py`` writes a harness for every unit
from the ports of its netlist into ``build/gls/reset/<unit>``. Every ready
input is held at 1, as its source drives it once out of reset, and every
other input but ``clk`` and ``rst_n`` at 0, so every valid, the abort pulse
and ``psel`` are low. ``rst_n`` starts unknown, is asserted 0.5 ns into the run,
is held low for four cycles and is released at a rising edge of ``clk``, as
the reset synchronizer of ``sdw_top`` releases it. The cycle that follows
that edge is the first cycle after reset. The outputs are sampled at every
falling edge.

Each harness is compiled once and run twice. In the second run the inputs
that their source leaves undefined after reset are X instead of 0: every
payload that another unit's check excludes (below), and the inputs from
outside that the protocol leaves undefined while their valid or select is
low (``s_axis_tdata``, ``s_axis_tuser`` and ``s_axis_tlast``, the APB
address, write, data, strobe and protection inputs, the AXI4 R channel
payload and the B channel ID and response). The result of search reaches
track as ``search_track_result``, not under the name of the output of
search, so a rule of its own makes it unknown while
``search_track_valid`` is low. That run comes closer to the
whole netlist started from X, in which the neighbours leave these inputs
unknown after reset. :doc:`known_issues` says what it still leaves out.

``dv/gls/reset_outputs.list`` holds the rules of every unit. The value rules
come from the reset sections of the interface specification and of the
units.

.. list-table::
   :header-rows: 1

   * - Rule
     - Outputs
   * - 0 while ``rst_n`` is low
     - ``s_axis_tready``, ``pready``, ``m_axi_awvalid``, ``m_axi_wvalid``,
       ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``,
       ``drift_ingest_ready``, ``cov_drift_ready``, ``rvt_cov_ready``,
       ``ctx_rvt_ready``, ``jac_ctx_ready``
   * - 0 in the first cycle after reset
     - ``s_axis_tready``, ``m_axi_awvalid``, ``m_axi_wvalid``,
       ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``,
       ``drift_ingest_ready``, ``cov_drift_ready``, ``rvt_cov_ready``,
       ``ctx_rvt_ready``, ``jac_ctx_ready``, ``order_jac_ready``,
       ``search_order_ready``
   * - 1 in every later cycle of the idle run
     - ``s_axis_tready``, ``jac_ctx_ready``
   * - 0 in every cycle of the idle run, since no packet, access or load is
       offered
     - every stream and event valid of the units, ``ingest_sched_alloc_req``,
       ``sched_ingest_alloc_gnt``, ``sched_all_abort``, ``search_steer_load``,
       ``wr_sched_issue``, ``wr_sched_retire``, ``wr_cfg_drop``,
       ``cfg_ctx_epoch_wrap``, ``cfg_wr_clear_err``, ``pready``, ``irq`` and
       the AXI4 address and write data valids

An output is left out of the knownness check only where the specification
leaves it undefined, as listed below. A payload is still checked in any
cycle in which its valid is high. Where a row names several outputs, their
valids are given in the same order.

.. list-table::
   :header-rows: 1

   * - Unit
     - Outputs
     - Checked
     - Reason
   * - ingest
     - ``ingest_sched_hdr``, ``ingest_sched_close_slot``,
       ``ingest_drift_smp``
     - while ``ingest_sched_hdr_valid``, ``ingest_sched_close_valid`` and
       ``ingest_drift_valid`` are high
     - An event payload is defined only in the cycle its valid is high, and
       a stream payload only while its valid is high (:doc:`units`)
   * - drift
     - ``drift_cfg_cal_req``, ``drift_sched_evt``, ``drift_cov_smp``
     - while ``drift_cfg_cal_valid``, ``drift_sched_evt_valid`` and
       ``drift_cov_valid`` are high
     - As for ingest
   * - cov
     - ``cov_rvt_beat``, ``cov_sched_end``
     - while ``cov_rvt_valid`` and ``cov_sched_end_valid`` are high
     - As for ingest. The output buffer is not reset (:doc:`uarch/cov`,
       Abort and reset)
   * - rvt
     - ``rvt_ctx_beat``
     - while ``rvt_ctx_valid`` is high
     - As for ingest. The stage data are not reset (:doc:`uarch/rvt`, Abort
       and reset)
   * - ctx
     - ``ctx_jac_beat``
     - while ``ctx_jac_valid`` is high
     - As for ingest
   * - jac
     - ``jac_order_beat``
     - while ``jac_order_valid`` is high
     - As for ingest. The array registers are not reset (:doc:`uarch/jac`,
       Reset and abort)
   * - order
     - ``order_search_sub``
     - while ``order_search_valid`` is high
     - As for ingest
   * - steer
     - ``steer_search_vec``
     - while ``steer_search_valid`` is high
     - The link has no ready, and a vector is defined in the cycle its
       valid is high (:doc:`uarch/steer`, Ports)
   * - search
     - ``search_steer_job``
     - while ``search_steer_load`` is high
     - Steer takes the job only with the load pulse (:doc:`uarch/steer`,
       Ports)
   * - search
     - ``search_steer_req``, ``search_wr_result``
     - while ``search_steer_valid`` and ``search_wr_valid`` are high
     - As for ingest
   * - track
     - ``track_wr_result``
     - while ``track_wr_valid`` is high
     - As for ingest
   * - wr
     - ``m_axi_awaddr``, ``m_axi_wdata``
     - while ``m_axi_awvalid`` and ``m_axi_wvalid`` are high
     - AXI4 defines a channel's payload only while its valid is high
   * - cfg
     - ``cfg_all_tab``
     - never in the idle run
     - Reset does not clear the tables, and they cannot be used until a
       bank is loaded (:doc:`interface`, Reset)
   * - cfg
     - ``cfg_drift_cal_coef``
     - never in the idle run
     - The coefficient is defined ``CAL_RD_LAT`` cycles after a calibration
       request (:doc:`units`, Configuration), and the idle run makes none

Reset check of the glue
~~~~~~~~~~~~~~~~~~~~~~~

The glue of ``sdw_top`` is its reset synchronizer (two flops, two
inverters and a tie cell) and the wiring between the units. Its harness is built in the same way on the top's
own netlist, with every unit replaced by a stub that has the ports of the
unit's netlist and drives 0 on every output. ``rst_n`` is released between
two clock edges, and the block leaves reset on the second rising edge after
the release. The check reads the ``rst_n`` pin of each unit instance. The
outputs of the block come from the stubs here, so their knownness only
shows that every output is connected.

Gate-level results
~~~~~~~~~~~~~~~~~~

The gate-level results below are those of the release 1.0 netlists, and no
gate-level run of release 1.1 is recorded here. The runs on the netlists of
release 1.2 are in :doc:`implementation` (Gate-level simulation, Results of
release 1.2, Final run of release 1.2, and Angle tracking on the unit
netlists, where the 26 top-level tracking cases run on the netlists of ctx,
track, sched, cfg and wr). The reset checks are from
one ``make gls-reset GLS_JOBS=2`` on the netlists of the last ``make
synth``, on the shared machine at a load of 13
to 17. It took 15.3 minutes, and its largest step, the compile of jac,
peaked at 3.1 GB. Every unit and the glue passed both runs, with no output
unknown in any of the 40 cycles after reset. The compile times grow with the
load of the machine.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Outputs checked (bits)
     - Outputs excluded (bits)
     - Icarus compile
   * - ingest
     - 2,947
     - 5 (5)
     - 3 (158)
     - 0.3 s, 0.03 GB
   * - drift
     - 108,412
     - 4 (4)
     - 3 (83)
     - 26 s, 0.73 GB
   * - cov
     - 243,235
     - 3 (3)
     - 2 (420)
     - 439 s, 1.73 GB
   * - rvt
     - 88,001
     - 2 (2)
     - 1 (215)
     - 102 s, 0.51 GB
   * - ctx
     - 127,663
     - 4 (25)
     - 1 (244)
     - 39 s, 0.78 GB
   * - jac
     - 461,426
     - 2 (2)
     - 1 (464)
     - 795 s, 3.09 GB
   * - order
     - 58,564
     - 2 (2)
     - 1 (953)
     - 12 s, 0.37 GB
   * - steer
     - 190,505
     - 1 (1)
     - 1 (338)
     - 137 s, 1.42 GB
   * - search
     - 340,351
     - 5 (5)
     - 3 (286)
     - 85 s, 2.38 GB
   * - sched
     - 7,151
     - 11 (1,370)
     - 0
     - 2 s, 0.06 GB
   * - cfg
     - 19,641
     - 18 (368)
     - 2 (3,198)
     - 5.5 s, 0.15 GB
   * - wr
     - 5,849
     - 16 (169)
     - 2 (104)
     - 1.3 s, 0.04 GB
   * - glue of ``sdw_top``
     - 5
     - 27 (242)
     - 0
     - 0.2 s, 0.03 GB

Each run took at most 18 s (jac) and 0.93 GB.

The ``single_packet`` runs on netlists are below. The third row and the
rows of ``ingest drift cov rvt ctx`` and ``steer search`` were made before
the testbench gave each memory channel its own random state, and they were
not repeated.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist cells
     - Build (Verilator)
     - Result
   * - ``make gls-top GLS_JOBS=2 GLS_MEMORY=12`` on the release 1.1
       netlist
     - 1,661,274
     - 37.9 minutes and 11.4 GB in Verilator. One of the two compilers was
       killed by the kernel's out-of-memory handler after 1 hour 46 minutes
       of the C++ compile, while a layout held 12 GB of the shared machine
     - The target failed on its build, and ``single_packet`` did not run
   * - ``make gls-top GLS_JOBS=2``, build in two steps
     - 1,653,750
     - 16.1 minutes and 11.4 GB in Verilator, 26.2 minutes and 7.3 GB in the
       C++ compile
     - passes in 235 s: the record and the context write-back equal the
       model's, latency 5,581 cycles as in the RTL run; 46 minutes in all
   * - ``make gls-top GLS_JOBS=2``, earlier tries with Verilator's own build
     - 1,653,750
     - The Verilator process was killed twice by the kernel's out-of-memory
       handler on the shared machine, at 12.3 GB after 18.6 minutes, and
       with ``-fno-dfg`` at 11.4 GB after 19.5 minutes, when it had written
       the C++ files. The C++ compile of the second try ran on and linked
       the testbench 42 minutes after the start
     - The target failed on its build. ``single_packet`` on the binary of
       the second try (``dv/gls/run_gls.py`` by hand) passes in 189 s: the
       record and the context write-back equal the model's, latency 5,581
       cycles as in the RTL run
   * - the commands of ``make gls-top`` by hand with ``GLS_JOBS=6``, before
       the testbench's random states were split
     - 1,653,750
     - 36 minutes, 11.7 GB
     - passes in 116 s, latency 5,577 cycles as in the RTL run
   * - ``make gls-units GLS_UNITS="ingest drift cov rvt ctx"``
     - 570,258
     - 32 minutes, 4.3 GB
     - passes in 68 s, latency 5,577 cycles as in the RTL run
   * - ``make gls-units GLS_UNITS="order sched cfg wr"``, after the change
       and with the build in two steps
     - 91,205
     - 45 s and 0.77 GB in Verilator, 34 s and 0.75 GB in the C++ compile
     - passes in 5 s, latency 5,581 cycles as in the RTL run
   * - ``make gls-units GLS_UNITS="steer search"``
     - 530,856
     - 16 minutes, 4.1 GB
     - passes in 49 s, latency 5,560 cycles, from the order in which the
       memory model drew its random readies (see :doc:`known_issues`)
