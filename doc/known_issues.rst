Known issues
============

Each line below is a failing test, a missed or unmeasured target, a feature
not yet built, or a weakness found by a probe or by reasoning, with its reason.
A release needs every feature and no known data corruption or hang.

Accuracy
--------

- Use case 4 misses its target in the bit-true model: on 500 packets of two
  equal-power coherent paths 25 degrees apart at 20 dB in smoothing mode,
  389 (77.8%) have both paths within 1 degree of MUSIC against the 90%
  required (``make use-case-4``). 17 misses are coherence errors (next
  line). The other 94 are solved with a path more than 1 degree off, mostly
  in elevation above 60 degrees. For 80 of those 94, a double-precision
  search of the engine's own eigenvectors finds MUSIC's peaks, so the
  subspace is right and the engine's search ends elsewhere in the broad,
  shallow minima of the 3x3 subarray steering vector. Its 3 degree coarse
  grid, its two 7x7 zooms (which reach at most 1.8 degrees from a coarse
  point) and its fixed-point cost were not tried apart, so which of them
  decides is open.
- Two coherent paths can cancel at the reference antenna. The reference
  samples then fail the drift coherence check and the packet gets an error
  record: 17 of the 500 use case 4 packets, and in the sample-size study 6
  of 200 two-path and three-path packets at 20 dB, 6 of 120 at 10 dB and
  none of 80 at 30 dB.
- In smoothing mode even double-precision MUSIC has both paths within 1 degree
  of the true directions in only 67.8% of the use case 4 packets, because the
  3x3 subarray spans two element spacings where the array spans three. The
  acceptance figure, which is judged against MUSIC in the same mode, does not
  show this.
- The MUSIC truth takes the best minima at least 1 degree apart, so in the
  broad minima of the smoothing mode it can return two peaks close together
  for one path and none for the other. In 14 of the 111 use case 4 misses the
  two MUSIC peaks lie within 5 degrees of each other although the paths are 25
  degrees apart, so part of the miss count is against a truth that itself
  misses a path.
- The 500 packets of use case 4 have not been run through the RTL. The
  source counts and ranked peaks of the design in smoothing mode are compared
  with the bit-true model only on the packets of the top cases
  ``smooth_paths``, ``smooth_commits`` and ``epoch_commits_smooth``.
- Use case 1 meets its target only for full-length CTEs (98.05% of 2,000
  packets of 160 us). With CTE lengths drawn across 1 to 4 snapshots, 59.0% of
  300 packets are within 0.25 degree, because of the one-snapshot limit in the
  next line. Every miss of the full-length run is an elevation error between
  75 and 90 degrees, where a residual offset step of about 1e-4 turn/us moves
  the direction cosine most.

- A packet of one snapshot (CTE length 6 to 9 with 1 us slots, 10 to 17 with
  2 us slots) keeps the carrier offset of the eight reference samples, because
  no same-element pair one snapshot apart exists. In a floating-point study of
  the offset estimate at 20 dB, 37% (1 us slots) and 19% (2 us slots) of such
  packets stay within 1 degree. Averaging in the context store helps only
  after several packets of the tag.
- The offset refinement assumes that every source of a packet is a path of one
  transmitter's tone, so the sources keep fixed relative phases. Two sources
  whose relative phase changes between snapshots (two transmitters at once)
  bias the refined step. On 100 such packets in smoothing mode (25 degrees
  apart, 20 dB), 32 have both angles within 1 degree of MUSIC, 10 records
  are no-source records and 2 are coherence errors. With the engine's own
  step in MUSIC, 55 of the 88 solved packets would be within 1 degree.
  ``dv/accuracy/use_case_4.py`` keeps this measurement.
- Three coherent paths from one packet are resolved only in smoothing mode,
  and there only in part: on 100 packets (25 degrees apart, 20 dB) 96
  records report three sources and 62 have every path within 1 degree of
  MUSIC.
- The MDL sample size of the smoothing mode (T = 8 count) was chosen from a
  study at 10, 20 and 30 dB with one packet per context (count 4). At 20 dB,
  the SNR of use case 4, it counts three fewer of 194 packets right than
  T = 2 count. Merged contexts (count above 4) were not studied.
- When the reference antenna is switched late in each snapshot (positions 12
  to 14 with 1 us slots, 13 to 15 with 2 us slots), the whole-turn choice of
  the offset refinement can slip at 10 dB: 93% (1 us) and 70% (2 us) of such
  packets stay within 1 degree. At 15 dB and above at least 95.8% do. The
  reference antenna should be switched early in the snapshot.
- Sources above about 89.6 degrees elevation can be 0.3 to 0.4 degree off,
  because the cost changes very little there.

Verification
------------

- ``make coverage`` (90% of lines and branches with the test plan's cover
  points) is not built yet.
- The control-plane proofs (``formal/ctrl``) are bounded: the check passes at
  depth 50 and the covers are reached, but the bounded run takes over 15
  minutes, so CI does not run it. The unbounded attempt (abc pdr) did not
  finish in 25 minutes and is undecided.
- The context store's read-modify-write ordering property is proved only to
  depth 112 by hand (``formal/ctx``, task ``deep``). CI runs it to depth 48,
  which does not reach the first merge of a second job of one tag.
- The ``CTX_LOOKUP`` flag of an ABORTED record at the abort edge (a lookup
  event in the abort cycle, a lookup commit held by the abort) is tested in
  the ctx unit testbench only (case ``abort_lookup_edge``). The path through
  sched and wr is checked by reading the RTL, and no top-level or
  control-plane case places an abort on those cycles yet.
- The context store's ``deep`` proof task (depth 112) has not been run since
  the victim rule changed. The ``prove`` and ``bmc`` tasks have.
- The pipeline ordering model (``formal/murphi/ctx_pipe.m``) takes 238 to
  265 s on the shared host, close to the run script's limit of 300 s, so a
  run on a busier host can fail by time-out.
- The control-plane testbench (``dv/unit/ctrl``) computes its expected
  records from the interface specification itself, not from the bit-true
  model.
- Mutant M06 is waived without an equivalence proof. The drift case
  power_floor_first runs the first job after reset with its reference power
  one step below ``POWER_MIN`` and still does not catch it. Mutants M13 (a
  stage-valid reset value in cov) and M20 (ranking of two minima of equal
  cost in search) survive and are listed in ``dv/mutants/known_survivors.list``
  until a test or an equivalence proof covers them.
- Five control-plane mutants survive the control-plane testbench and are
  listed there too: M23 (which entry an issued record marks before an abort),
  M26 (calibration beat gathering), M27 (PRDATA on a refused read), M29
  (RING_FULL_EVENTS counting) and M30 (RING_STALL_CYCLES after reset). Each
  is a check the control-plane cases do not make yet.
- The use case 1 run of CI (``make use-case-1-ci``, 40 packets) has no miss,
  but 40 packets say little about a 98% target. The first 100 packets of the
  same seed give 97 within 0.25 degree, and only the 2,000-packet run
  (98.05%) decides the target.
- The 14,000-cycle latency holds only while software frees ring space about
  as fast as the engine solves. With the input saturated, a record waits
  behind up to three others, so its latency is about four record intervals.
  In use case 3 at 40 packets with a one-record ring, a consumer every 3,000
  cycles gave 12,422 cycles at most and a consumer every 4,000 cycles gave
  15,967.
- The testbench times solves at their records, not at the jac input, so a
  slow consumer sets the measured solve interval. Use case 3 shows the
  consumer's 3,000 cycles rather than the Jacobi array's 2,917.
- The context monitor compares the matrix words only. The tag words
  (address, epoch, count and timestamp) are checked only through the
  ``COUNT`` and ``CTX_RESTART`` fields of the records. The monitor is not
  armed in cases with an abort or a reset.
- Use case 3 draws rising timestamps, so the way of the job just before a
  lookup is never stale or least recently used for it, and the lookup never
  has to wait on a pending write-back. ``top evict_in_flight`` and
  ``top use_case_3_late`` reach that wait, the second only a few times in 96
  packets (three with seed ``late_walk``), because a set must be full for it.
  At 2,000 packets (``make use-case-3 LATE=0.5``) 56 lookups do.
- Use case 3 places its 256 tags on 51 of the 64 sets, five or six to a set,
  so 13 sets see no traffic. At the CI size of 96 packets only one lookup
  evicts a stale way, and the stale path is exercised mainly by the
  2,000-packet run.
- The replayed cases place commits and aborts by delays from the last TLAST,
  chosen from the measured single-packet latency. Which stage a job was in
  (lookup, EVD, search or record burst) is not observed inside the design.
  Only the context flags of the ABORTED records and the records that
  retired after an abort show where an abort landed.
- An ABORTED record is checked for its sequence number, status, bank, epoch,
  context flags and an all-zero result, and the restart rule is not applied
  to it. Its header fields, ``N_SNAP``,
  ``COUNT`` and ``OFFSET_STEP`` are not compared, because the interface
  specification does not say which of them an aborted job keeps.
- The interface specification does not say whether a commit of a LOADING
  bank holds new packets back while the load runs. The cases release the
  next packets only after the flip in that case, so they do not depend on
  it, and they do not test it either.
- The replay counts a flip from the cycle ``irq`` is seen, less eight
  cycles. That is exact only when no packet shorter than 27 beats is granted
  just before a flip, so the replayed cases carry no malformed packets.
- The replayed cases keep their tags in distinct sets, apart from the set of
  ``abort_drain``, so a victim choice that meets a pending write-back is left
  to ``top evict_in_flight``.
- Not tested at the top level: the epoch wrap from 0xFFFF to 0 (65,536
  commits), a parameter write at a grant, and the ``DRAINED`` interrupt (only
  ``STATUS.DRAINED`` is polled). The replay does not check that no packet is
  granted between an abort and the next ``ENABLE``.

Implementation
--------------

- Whether a job in flight at an epoch wrap is looked up before or after the
  clear of the valid bits depends on timing, as it did before the victim
  rule changed. A lookup that waits on a pinned victim can now commit after
  a wrap that it would otherwise have preceded, and it then restarts in the
  lowest-numbered way as a late or new-epoch job. This was found by
  reasoning and is not tested.
- sdw_steer synthesizes alone with 1,184 ps of setup slack at the slow corner
  before placement, but at 390,625 cells (44,235 um^2) it is well over the
  size at which units are laid out whole. The 20 lookups take about half of
  it. Each elevation lookup also keeps its unused cosine half, because
  synthesis keeps the lookup as its own module.
- The steer lookup evaluates every phase half a phase step late (0.75 urad),
  because the octant mirror is a bit inversion. The error is included in the
  0.73 LSB worst case of the steering vector specification.
- sdw_search maps and meets 2,500 ps before placement (963 ps of slack), but
  it is 930,867 cells (104,496 um^2). Each of its 160 multipliers is mapped
  at about 5,100 cells by the area script of ABC. That is far over the size at
  which a unit is laid out whole, so search has no layout and no routed
  timing.
- In smoothing mode search clears the unused lanes of the eigenvectors but
  not of the steering vectors. The norm A is summed over every steering lane
  as it arrives, so a nonzero value from steer in an unused lane would change
  every cost. Only the bound checker (``a_smooth_steer_lanes``) guards this,
  in simulation.
- The synthesis front end makes one module for every instance, so the 128
  product multipliers, 32 squares, 12 dot products and 12 squarers of search
  are mapped one by one. The search synthesis therefore takes about 40
  minutes with two cores.
- ``make synth`` is hierarchical: the units are synthesized alone and joined
  under the top for timing, and no flat run of the whole design was made.
  The figures are taken before placement, with ideal clocks and no wire
  load.
- The port constraints budget 150 ps of clock insertion delay for the flops
  of every block. The routed trees of ingest, sched and the
  Jacobi controller, vector PE and diagonal PE stay inside it at the slow
  corner (115.7, 135.1, 94.7, 89.8 and 130.9 ps), but sched leaves only
  15 ps and the diagonal PE 19 ps. The top-level tree must balance every block
  to the budget, and a larger block may need a larger budget, after which
  every block must be timed again.
- Routed hold slack at the fast corner is 8.5 ps (ingest), 6.3 ps (sched),
  13.2 ps (Jacobi controller), 11.3 ps (vector PE) and 6.9 ps (diagonal PE), inside the 20 ps hold uncertainty but
  below the 20 ps margin (``HOLD_SLACK_MARGIN``) that hold repair was asked
  for. Why repair stops short of it at BC was not looked into.
- OpenSTA finds a combinational path from ``s_axis_tvalid`` to
  ``s_axis_tready`` and from ``penable`` to ``pready``. AXI4-Stream and APB
  allow it, but the integrating SoC must time these paths through the
  block, and a registered ready would remove them.
- The area script of ABC maps every unit. Timing after placement may need
  the speed script on the paths with the least slack (drift at 754 ps,
  order at 829 ps).
- The control-plane testbench takes about 12 minutes to compile in Verilator,
  which sets most of the test stage's time.
- The unit testbenches repeat their vector-file readers and their
  instantiations of shared units (steer appears in both the steer and search
  testbenches). They should move into one shared testbench package.

- ``make pnr`` has not completed over its list of blocks. ingest, sched and
  the Jacobi controller (``jac_ctrl``), vector PE (``jac_vpe``) and diagonal
  PE (``jac_dpe``) are routed and pass every check of
  ``syn/pnr_report.py``. The other blocks are listed below with the reason.
- wr has no routed figures from the current flow. Its run was stopped at
  synthesis for lack of time, so only the earlier layout (both corners met,
  no routing violation, insertion delay not measured) stands for it.
- cfg (20,074 cells) was not laid out for lack of time.
- The Jacobi array at N = 8 (``sdw_jac8_top``, 184,650 cells with the
  earlier adder map) is too large to lay out whole, so it is laid out as its
  PE types and its controller. The controller, the vector PE and the diagonal
  PE were laid out. The off-diagonal PE (8,794 cells) is synthesized as a
  block but has no layout. Only one of the four
  off-diagonal PE variants and only the off-diagonal vector PE are defined
  as blocks.
- order (57,701 cells) is over the size at which a unit is laid out whole.
  Its count submodule (``order_count``, 17,363 cells with ``order_log2``) and
  ``order_log2`` (2,404 cells) are defined as blocks and synthesize, but were
  not laid out. The other 40,000 or so cells of order are in
  ``sdw_order`` itself and its output FIFO, so no submodule covers them.
- drift (108,412 cells), cov (243,235), rvt (88,001) and ctx (127,046) are over
  the size at which a unit is laid out whole, and no reduced size or
  submodule block is defined for them, so they have no layout.
- steer and search were not laid out, because their sizes are changing.
- ingest needs a utilization of 4% for its 3,395 port bits, so its die is
  about ten times the area of its logic. Inside the full design its ports
  are internal nets and the figure does not apply.
- ``make elab`` takes about four and a half minutes, most of it in flattening
  the full-size Jacobi array.
- The smoothing mode raised sdw_rvt from 55,452 to 94,943 cells after
  synthesis. The part and centre buffers add about 2,400 flops (10,119 in
  all) and the two sqrt 2 lanes take 697 um^2 of the 11,577 um^2. The rest
  is combinational. The operand select, which now picks each of the 32
  operands from 64 schedule points (mode and step), is the largest new
  piece of it by reasoning, but its share was not measured, and sharing the
  selects of the normal mode and pass 1 has not been tried.
- In smoothing mode the whole rvt schedule, pass 1 included, holds while
  the skid buffer is full, although pass 1 writes only the part buffer. This
  costs throughput only under backpressure from ctx. A normal matrix that
  arrives while a smoothed one is still in pass 2 starts one cycle later
  than it would after a normal matrix.
- The rvt checker reads the mode of a matrix when its last input beat is
  accepted, while the unit reads it when the matrix enters the add network.
  Both rely on the bank of a job staying the same for the job's life.
- The normalization pass of cov now takes 34 cycles, so a good packet leaves
  21 cycles without a row issue and a continuous stream of one-snapshot
  packets stalls the input for about 20 cycles a packet. This is well inside
  the solve rate, but the stall figures in the cov document were derived by
  reasoning and not measured by a testbench.
