Known issues
============

Each line below is a failing test, a missed or unmeasured target, a feature
not yet built, or a weakness found by a probe or by reasoning, with its reason.
A release needs every feature and no known data corruption or hang.

Features
--------

- An ESPRIT closed-form path beside the search, an angle-of-departure mode
  and an IQ capture buffer for field calibration, the later work of the
  requirements after the per-tag angle tracking, are not in this release.

Angle tracking
--------------

- With the reset gate (0x1000) a new track cannot lock onto a tag that moves
  more than about 2 degrees between packets, because a new track starts with
  zero rate. On the short walk of ``track_targets.py walk --short --set
  gate=0x1000`` it coasted 15 times and restarted 4 times, and 2 of 11
  packets were within 2 degrees. The walking targets run with 0x2000, and the
  interface specification (section Angle tracking, Moving tags) says how to
  size the gate. With the reset gains (ALPHA 0x40, BETA 0x10) the model loses
  a tag moving about 1.25 degrees a packet, so ``top track_walk_rtl`` uses
  ALPHA 0x80 and BETA 0x2B.
- Lower gains miss the walking target: ALPHA 64 and BETA 12 reach 78.85% on
  the walk (99.12% in pairs), and ALPHA 128 with BETA 0 loses the tag near
  the zenith and reaches 48.08%. The figures of ``make track-walk`` hold for
  the settings it prints.
- The stationary ratio of ``make track-stationary`` is partly set by the
  gate. At 10 dB some peaks are far off (in seed ``still_tag_b`` 26 of 181
  peaks are more than 3 degrees off, one by 90 degrees), and the gate rejects
  them. Only the default seed ``still_tag``, with every peak within 1.72
  degrees, measures the smoothing alone (ratio 0.247).
- The accuracy targets are measured in the bit-true model, three seeds each,
  with the tag as a plane wave that does not move during a packet. Through
  the RTL only the 20-packet walk of ``top track_walk_rtl`` runs, with every
  record equal to the model.
- The bound between the fixed-point and the double-precision filter in the
  model's self-test (32 LSB and 0.1 degree) was set after measuring 19.4 LSB,
  not derived beforehand. The rate update has a dead band: it rounds to zero
  when abs(r) is below about dt / (512 beta) LSB (24 LSB, 0.02 degree, at
  BETA 4 and 50 ms).
- A direction exactly at the zenith (u = v = 0) reports azimuth 999, the
  value that the vectoring gives with no azimuth to find (track unit
  specification, section Angles of the estimate).
- ``track sweep_in_traffic`` places sweeps of the track store among records
  and checks tracks kept by their used bit and tracks invalidated across one
  sweep. The used bit of a write made near a sweep is never checked, because
  the vectors cannot know on which side of the sweep the write fell, so a
  write in the same cycle as a sweep that loses its used bit would not be
  found. The sweep's cycle is the testbench's count from reset, and the
  leads that aim at the store write rest on the 80 cycles that a new track
  took from offer to output in this testbench. The store write itself is not
  visible at the ports, so a write in exactly the sweep's cycle is likely
  (the first record of a window left at every offset from 8 cycles before
  the sweep to 8 after in 50 seeds) but not shown. The 2^30 microsecond
  sweep of the product is never reached at the top level.
- The unit testbench drives ``sched_track_clear`` exactly one cycle after the
  abort. Clears at other times, and a clear in the same cycle as a store
  write, are not tested at unit level.
- The track checker checks a restart at the miss limit only against the
  stored miss count, not the association, and reads the job's slot from the
  unit's own work register.
- The "inside track" aborts of ``top track_abort`` (5 of its 39 aborts) are
  placed by delays from the measured timing of a lone job. A timing change
  could move them out of the window without failing the case.
- ``top track_stress`` draws random directions, so few of its records update
  a track. ``make stress`` does not enable tracking.
- ``c_track_peak_2`` is hit by the track unit cases and not by any top-level
  case.
- The track store's tick prescaler and sweep counter repeat those of
  ``sdw_ctx_lookup`` line for line. A shared timer module would change the
  context store's netlist and its laid-out block, so it was left for a later
  change.
- The track proof's property that a store write goes to the slot that was
  read (``a_write_read_slot``) has no simulation copy in the track checker,
  and the proof cuts the filter's values, so the values of the store word
  and the record fields rest on simulation against the model alone.
- At gate level the tracking cases ran with the netlists of ctx, track,
  sched, cfg and wr inside the RTL of the other units, not on the whole
  joined netlist, where ``make gls-top`` runs ``single_packet`` with
  tracking off. Verilator draws random values for unknown ones, so these
  runs check no X propagation, and no bound checker is built at gate level.
- search's output ports keep their names ``search_wr_valid``,
  ``wr_search_ready`` and ``search_wr_result``, and the top connects them to
  the nets ``search_track_*``. Renaming them means synthesizing search again.

Accuracy
--------

- The spread limit of the source count takes the range of the channel
  scales a context holds, which does not decay with the forgetting factor.
  A context that took one packet on a far channel long ago keeps the full
  range, and with it the floor below which an eigenvalue is not counted as
  a source (order unit specification, section Source count). A weak second
  path is therefore lost sooner on a hopping tag than on one channel. The
  trace-weighted variance of the scales would follow the merge exactly, and
  it is not built.
- ``SPREAD_GAIN`` is a register and not part of the bank image, and its
  reset value fits only the 4x4 grid at half-wavelength spacing. Software
  that loads another geometry must set it, and the block does not check it
  against the bank.
- Two equal sources 25 degrees apart on tags that hop over random data
  channels keep their count, but both fall within 1 degree of the truth in
  fewer merged records than the same packets on one channel (``make
  use-case-hop``, figures in the README), because the merged scale steers
  each source only to first order. No target is set for hopping tags of two
  sources.
- A record whose count the spread limit lowered has an ``MDL_MARGIN`` of 0
  or below, as a record of threshold mode can, because the quality metrics
  describe the reported count (order unit specification, section Quality
  metrics).

- Use case 4 meets its 90% target by 5 packets. With the zoom 1 elevation
  factor of smoothing jobs of two or more sources (search specification,
  section Zooms) 455 of 500 packets (91.0%) have both paths within 1 degree of
  MUSIC, in the bit-true model (``make use-case-4``) and through the RTL
  (``make use-case-4-rtl``, every source count and ranked peak equal to the
  model). Of the 45 misses, 17 are coherence errors (next line) and 28 are
  solved with a path more than 1 degree off. The search specification (section
  Choice of the zoom rule) gives the cause of every miss. Most have a MUSIC
  peak more than 75 degrees from the zenith, where the cost is flat in
  elevation, or a second path whose valley merges with the first on the 3
  degree grid, so that no coarse minimum lies near it.
- The zoom 1 elevation factor loses paths that zoom 1 with k = 1 finds. Near
  the horizon the floor of two merged valleys slants across the azimuth
  columns of the first window, so zoom 1 can end inside its first window on
  the trough and zoom 2, which reaches 0.6 degree, reports a point several
  degrees from the path. On the 500 use case 4 packets the factor passes 21
  packets that k = 1 misses and misses 3 that k = 1 passes (packets 72, 258
  and 303 of the seed ``two_path_walk``, each with a path 86 to 89 degrees
  from the zenith reported 1.3 to 2.3 degrees off). The search case
  ``merged_valleys_lost`` holds the lost packets with the model's results. The
  one variant measured that loses none, the factor of 2 alone, passes 454
  (search specification, section Choice of the zoom rule).
- Two coherent paths can cancel at the reference antenna. The reference
  samples then fail the drift coherence check and the packet gets an error
  record: 17 of the 500 use case 4 packets, and in the sample-size study 6
  of 200 two-path and three-path packets at 20 dB, 6 of 120 at 10 dB and
  none of 80 at 30 dB. The refinement cannot solve these packets (drift
  specification, section Coherence errors of coherent paths,
  ``dv/unit/drift/coherence_study.py``). With the check ignored it picks the
  right whole turn in 4 of the 17 and solves 7 others with a wrong turn, and
  no figure of its cost tells the two groups apart. With the true turn only
  4 of the 17 have both paths within 1 degree of MUSIC.
- Three of the 483 use case 4 packets that pass the coherence check, with a
  coherence of 0.54 to 0.68, get a wrong whole turn from the refinement and
  miss. They miss with the true turn as well
  (``dv/unit/drift/coherence_study.py``).
- In smoothing mode even double-precision MUSIC has both paths within 1 degree
  of the true directions in only 338 of the 500 use case 4 packets, because the
  3x3 subarray spans two element spacings where the array spans three. The
  acceptance figure, which is judged against MUSIC in the same mode, does not
  show this.
- The MUSIC truth now takes the D lowest minima of the MUSIC spectrum on the
  0.05 degree grid (Verification, section Use-case measurements).
  Against the truth before, which took the best grid points at least 1 degree
  apart, the rule before passed 434 of 500 use case 4 packets (86.8%), and
  against the new truth the same rule passes 437 (87.4%). Taken literally on
  the grid, the lowest minima include two or three grid minima of one
  oblique valley in 58 of the 500 packets, a few grid steps apart and equal
  in cost to about one part in a million. The truth merges grid minima whose
  off-grid refinements meet within 0.05 degree, and without that merging the
  rule before would pass 410.
- The dual accuracy target is met only with the balanced switching order.
  Bit-true, 1,476 of the 1,493 counted packets of 2,000 (98.86%, ``make
  use-case-dual``) are within 0.25 degree of MUSIC, with one
  ``ST_ERR_COHERE`` record among the misses, and 409 of the other 507
  (80.67%). Of the 17 misses, eight have one source counted 83 to 89
  degrees from the zenith and 0.3 to 0.75 degree off in elevation, eight
  have two sources counted for the one drawn (seven of them with the first
  peak tens of degrees away), and one is the error record. In element
  blocks,
  each feed in raster order, ``make use-case-dual ORDER=blocks`` puts 1,291 of 1,493 counted packets (86.47%) and 391 of the
  other 507 (77.12%) within 0.25 degree, because that order turns the
  residual error of the offset step into a tilt of the direction that grows
  toward the horizon (101 of the 202 misses lie 80 to 90 degrees from the
  zenith). The true step in drift recovers every miss that was rerun, and in
  floating point the step alone costs 3.01% of the packets with one random
  permutation per bank and 28.44% with alternating feeds (Verification,
  section Accuracy and latency).
- Use case 1 meets its target only for full-length CTEs (98.05% of 2,000
  packets of 160 us, ``make use-case-1``). With CTE lengths drawn across 1 to
  4 snapshots, 275 of 300 packets (91.67%) are within 0.25 degree (``make
  use-case-1 CTE=mixed COUNT=300 SEED_NAME=mixed_length_walk``), against
  59.0% in release 1.0, which was taken with the older MUSIC truth. How
  much of the change the truth accounts for was not measured. 20 of the 25
  misses are packets of one snapshot (2 ``NO_SOURCE`` records and 18 angle
  errors of 0.29 to 2.1 degrees), because their refined step is coarser
  (next lines). Every miss of the full-length
  run is an elevation error at 60 to 90 degrees from the zenith, where a
  residual offset step of about 1e-4 turn/us moves the direction cosine
  most.
- A port order that changes from one sweep to the next is legal but misses
  the use case 1 target. The refinement pairs only the samples of a port at
  the same position of consecutive sweeps, and the bridge takes only the
  reference port's samples at its position in the first sweep, so only the
  ports that keep their position refine the step, and none when no port
  does. On use case 1 packets (160 us CTEs, 1 us slots, one source at 10 to
  30 dB, random carrier offset, calibrated element errors, reference port
  inside its band) with a new random order in every sweep, 179 of 192
  (93.2%) are within 0.25 degree of MUSIC, and one run of 48 of them gives
  83.3%. The misses are 0.27 to 1.18 degrees off, mostly in elevation, and
  one is a no-source record. The same packets with one order repeated in
  every sweep give 191 of 192 (99.5%). At 40 dB the rms error of
  ``OFFSET_STEP`` is 2.0 to 5.3 LSB in single banks and 7.3 to 14.5 LSB in
  dual banks with a new order every sweep, against 0.3 to 0.5 and 0.5 to 0.7
  LSB with one order a packet. These figures come from the bit-true model on
  samples of 192 packets, and no make target reproduces them.
- One source in a smoothing bank was measured only on 120 use case 1 packets
  of full-length CTEs (``dv/accuracy/one_source_smoothing.py``). With the zoom
  1 factor limited to D of 2 or more, 118 are within 0.25 degree of
  smoothing-mode MUSIC, against 113 with the factor for every D, and the
  largest error is 0.40 degree. The two misses were not analysed. A one-source
  packet that the source count makes D = 2 (4 of the 120) still takes the
  factor, so it can end about 0.4 degree off, as a lone source did with the
  factor for every D.
- A single packet of one snapshot (CTE length 6 to 9 with 1 us slots, 10 to
  17 with 2 us slots) refines its step only with the pairs that reach into
  its trailing partial sweep, so it stays less accurate than a packet of two
  snapshots. In the floating-point study of the drift unit specification
  (section Packets of one sweep), 97.1 to 100% of such packets keep the row
  tilt within 1 degree at 20 dB and 47.2 to 95.4% at 10 dB, against 18.5 to
  36.6% at 20 dB with the reference samples alone, as release 1.0 left them.
- The shortest single packets refine only coarsely, because the 18-beat
  packet (1 us slots) has two trailing pairs and the 17-beat packet (2 us
  slots) one: at 10 dB 65.5% and 47.2% of them keep the row tilt within 1
  degree (drift unit specification, section Packets of one sweep).
- The offset refinement assumes that every source of a packet is a path of one
  transmitter's tone, so the sources keep fixed relative phases. Two sources
  whose relative phase changes between snapshots (two transmitters at once)
  bias the refined step. On 100 such packets in smoothing mode (25 degrees
  apart, 20 dB), 33 have both angles within 1 degree of MUSIC, 10 records
  are no-source records and 2 are coherence errors. With the engine's own
  step in MUSIC, 62 of the 88 solved packets would be within 1 degree.
  ``dv/accuracy/use_case_4.py`` keeps this measurement.
- Three coherent paths from one packet are resolved only in smoothing mode,
  and there only in part: on 100 packets (25 degrees apart, 20 dB) 81
  records report three sources and 76 have every path within 1 degree of
  MUSIC. Before the search dropped refined points close to a better one, 96
  records reported three sources, so a dropped point now leaves fewer than
  three kept points in about 15 packets.
- The MDL sample size of the smoothing mode (T = 8 count) was chosen from a
  study at 10, 20 and 30 dB with one packet per context (count 4). At 20 dB,
  the SNR of use case 4, it counts three fewer of 194 packets right than
  T = 2 count. Merged contexts (count above 4) were not studied.
- The whole-turn choice of the offset refinement depends on the position of
  the reference port in the sweep, because the bridge cannot tell
  neighbouring turns apart where ``Lb / Ls`` is near a whole number or one
  half. You should place the reference port inside the working bands of the
  drift unit specification (section Working bands): 0 to 11 for single
  banks with 1 us slots, 1 to 5 and 8 to 11 with 2 us slots, and 2 to 11 and
  16 to 24 for dual banks with 1 us slots. Outside them a single packet takes
  a wrong turn in up to 6.8% (1 us slots) and 36.4% (2 us slots) of packets
  at 10 dB, and the record carries ``REF_OUTSIDE``.
- Sources more than about 89.6 degrees from the zenith can be 0.3 to 0.4
  degree off, because the cost changes very little there.
- Dual packets with 2 us slots have no working band, so every one of them
  carries ``REF_OUTSIDE``. Their pairs lie 128 us apart, and at 10 dB the
  reference estimate cannot pick the whole turn over that span reliably: the
  best positions take a wrong turn in about 3% of packets (3 to 5%), and they
  stay within 1% only from 15 dB on (drift unit specification, section
  Limits).
- Dual packets keep a larger residual step error after the right turn,
  because each port receives only its feed's share of the source: 2.0e-4
  turn/us rms at 10 dB against 1.4e-4 with the whole power at every port. On
  the row-tilt measure of the drift study, 2.0 to 2.9% of the counted
  packets inside the band exceed 0.25 degree when the rows of each
  polarization are switched 8 us apart, and 11.9 to 13.3% when the map
  alternates the two feeds of each element (rows 16 us apart), against 0.37%
  and 5.3% for release 1.0 single packets of four snapshots (drift unit
  specification, section Dual use case). That measure reads the tilt near
  the zenith and leaves out the growth of the elevation error toward the
  horizon, so it understates the loss of an order with a fixed time ramp
  across the array, such as element blocks, about five times (see the dual
  accuracy line above). Switching orders that alternate the feeds are the weaker choice.
- The band edges are weaker for packets of one sweep than for the longer
  packets that define the bands, because they have fewer pairs: 4.1% wrong
  turns at ``p0 = 2`` in a 34-beat dual packet and 1.8% at ``p0 = 11`` in an
  18-beat single packet, at 10 dB. ``p0 = 8`` of dual packets with 1 us slots
  sits on the 1% limit (1.0% at 74 beats), because turns three apart predict
  nearly the same bridge phase there.
- The reference period of a dual bank samples one port, so the offset
  estimate works at the SNR of that feed's share of the source, which is
  uniform on 0 to 1 for a polarization uniform on the Poincare sphere. A
  source orthogonal to the reference port fails the coherence check
  (``top dual_pure_pol1`` and ``dual_orthogonal_ref``). In the drift study,
  coherence errors and wrong turns take 0.19 to 0.73% of the packets whose
  reference port receives at least a quarter of the power and 15.7 to 19.6%
  of the others, inside the bands at 10 to 30 dB. The figure of the packets
  below a quarter of the power in the dual accuracy run is not given here.
- The power check of drift sums only the beats of whole sweeps, while the
  trailing pairs of a packet of one sweep feed the estimate, so a packet whose
  trailing beats alone are weak passes the check and is refined with them
  (``drift dual_power``, as the drift unit specification gives the rule).
- A feed response that varies with direction is not modelled. The design
  and the scenario generator assume that both feeds of an element share a
  phase centre and that the per-port calibration removes every difference
  between them, so a real array whose feeds differ with direction can lose
  accuracy that no test here shows.
- Two polarizations decorrelate coherent paths only in part, because two
  paths of Jones vectors h1 and h2 keep a correlation of abs(h1^H h2) in the
  summed covariance (0.71 for paths 90 degrees apart on the Poincare sphere,
  1 for paths of one polarization). ``SMOOTH`` stays the multipath mode of a
  dual bank, and ``top dual_coherent_smooth`` checks its records against the
  model without measuring the angles.

Verification
------------

- The mutant table draws only from ``rtl/units`` and ``rtl/common``, so no
  row measures the tests of the bound checkers, such as the lines that the
  spread limit, the loader status and the input ready in reset added to
  ``rtl/check``.
- The ctx cases that forward a context from the merge buffer do not show
  that the forwarded merge happened, since ``sdw_ctx_cover`` has no cover
  point for it, and reset cases of ctx do not compare the write-back words,
  because a reset can cut a write-back.
- A ``LOAD_CTRL`` start refused in the cycle in which a load fails sets
  ``LOAD_CAUSE`` to 1 and loses the cause of the failure. ``LOAD_ERR`` is
  set either way.

- The balanced sweep order of the dual accuracy run was chosen after the
  element-block run had missed, from its cause analysis. With one random
  port order per bank the same 2,000 packets give 97.32% (1,453 of 1,493),
  also a miss (``make use-case-dual ORDER=random``).
- The epoch plan of the top-level generator (``vectors_top_epochs.Plan``)
  places bank images 0x2000 apart, less than the 8,448 bytes of a dual image.
  Its own cases load single images of 4,352 bytes only, and the dual and
  stress plans built on it place images 16 KB apart, as
  ``vectors_top.Script`` does.

- The two-core CI time was taken with 359 cases and 56 mutant rows
  (``taskset -c 6,7 bash .ci/run``, fresh clone, empty HOME), before the
  10 cases and 11 rows added since. It took 31.1 minutes while a layout,
  a synthesis run and other work loaded the other cores (load average 6 to
  10), with ``make coverage`` on one core for all of it. An earlier run with
  325 cases on the same host took 75.0 minutes, with coverage at 74.9,
  mutants at 22.5 and formal at 19.3 minutes against 31.1, 10.6 and 4.8 now.
  The cause of the difference was not found, and the load of the other
  cores is the likely one, so the two-core time depends on the host by that
  much. Release 1.0 took 4.3 and 13.7 minutes on the idle host with 230
  cases and 30 rows.

- No search case reaches the 591 zoom points of the worst case in the
  search specification. In ``walk_worst`` and ``walk_worst_smooth`` every
  candidate of eight jobs walks both zooms to their re-centring bounds, but
  the jobs have 523 to 547 zoom points, so the 2,600-cycle limit is checked
  on jobs at least 44 points short of that worst case. No candidate had both
  later windows of zoom 1 on a corner, and for a candidate with the elevation step 5 that is neither the
  zenith nor clamped at the elevation limit the zoom rule excludes this
  (:doc:`verification`, section Search at the zoom bound), which caps three
  such candidates at 579 points. That argument was not checked by a tool.
  Every candidate of both cases starts within 60 degrees of the zenith, so no window of
  the scaled elevation step of zoom 1 is walked to the bound, although a
  trial climb brought one such candidate to the full 197 points.
  The worst case itself comes to 2,578 cycles, 22 inside the limit, by a
  count over the issue order that was not measured (search specification,
  section Cycle behaviour).
- ``walk_az_wrap`` and ``walk_el_limit`` find no lower point with the seed
  ``nominal``, so their re-centred windows across azimuth 0 and at the
  elevation limit give the result of a single window. A wrong walk there
  shows only when it reaches a lower point (search specification, section
  Test vectors).
- The covers of the formal stage are searched under assumptions that leave
  out aborts (context store and Jacobi controller) and keep jac or the output
  ready, so no cover trace shows an abort next to a merge. The assertions are
  proved with every input free.
- ``ctx.sby cover_deep`` and the Jacobi controller's ``cover_done`` and
  ``cover_stall`` search only the steps at which their events first come (94,
  300 and 297). A change that moves those events by a cycle fails these tasks
  until the steps in the ``.sby`` files are moved with it.
- The context store's 29 helper invariants reach into three submodules, and
  the ten helper invariants of the control-plane proof into sched, cfg and
  wr, so they have no concurrent SVA form and do not run in simulation.
- The formal stage has been timed only on the shared host, at a load of about
  15, and not on two cores.
- ``top drop_mode`` does not check at the ports that a dropped job's entry is
  free from the cycle after ``RING_DROPS`` counts it. It shows only that
  every packet of a back-to-back group retires while the ring stays full,
  and that accumulate-only packets 400 cycles apart are taken without a
  refused beat while their records are dropped.
- The MDL no-source records of ``top no_source_reset``, the only case that
  never writes a parameter register, come from packets with white noise in
  the switched samples behind a clean reference period and a carrier offset
  within 0.02 turn per microsecond. By reasoning, a step refined from noise
  can lie up to about 2.5 turns per snapshot period (0.08 turn per
  microsecond with 1 us slots) from the reference estimate, so such a packet
  with a larger offset can be rejected with ``ERR_OFFSET`` instead. The
  noise-only packets of ``no_source`` and ``no_source_smooth`` pass drift
  only because those cases set ``COHERENCE_MIN`` to 0 and ``OFFSET_MAX`` to
  0xFFFF.
- Noise in the reference samples mostly fails the coherence check at its
  reset value. Of 100 noise-only packets of the use case 4 shape, 4 pass the
  coherence check and 2 of them also the offset check
  (``dv/unit/drift/coherence_study.py``). Those 2 reach the source count,
  which was not run on them.
- The stress cases (``top stress``) leave out the epoch wrap, a bank whose
  reference antenna is not mapped, aborts, resets and commits while drop
  mode is set, a change of ``DROP_MODE`` while a record waits on the full
  ring, an abort or reset while a write error halts the writer, and
  parameter writes in flight other than those placed against a first beat.
  A fault that shows only there is left to the directed cases.
- The stress cases do not time a record whose interval from TLAST to write
  response overlaps a full ring in stall mode or a write error, nor the
  record of a packet shorter than three beats. With one- and two-record
  rings most records of a seed fall under the first rule, so the
  14,000-cycle limit is checked mainly in the seeds with larger rings. The
  interrupt counts of a part that a reset ends are upper bounds only.
- In the stress cases every interrupt source is enabled, so a flip that the
  handler reads together with another source, or while ``irq`` is already
  high, is known only between two bounds (570 of 2,442 flips in
  ``make stress SEEDS=200``). The epoch of a record still decides its flip
  count, but the check that a flip waited for the TLAST of every open packet
  then uses the later bound and can miss a flip a few cycles early.
- The two-core CI time (13.7 minutes, ``taskset -c 6,7 bash .ci/run`` in a
  fresh clone with an empty HOME, 284 passed and 0 failed) was measured on
  two cores of the 8-core host while its other cores were idle. On a loaded
  host it took 49.9 minutes earlier (with 269 cases). On two cores ``make
  coverage`` runs on one core for the whole run, because the core shares are
  fixed when each target starts, and the other core is idle after ``make
  mutants`` and the short targets end.
- The mutant stage took 2.5 minutes in the 8-core CI run and 5.8 minutes on
  one core of the two-core run (full table of release 1.0, 26 killed and 4
  waived with their proofs), but 36 minutes once on the shared host at a
  load of about 25, so it does not always fit the 10 minutes that
  Verification (section Mutants) gives it. The full table of release 1.1
  was run with the command of ``make mutants`` at one job
  (``run_mutants.py --jobs 1 --builds 1 --proof-jobs 1``), to build one
  testbench at a time on the shared host, in 9 minutes. ``make mutants``
  itself was not run on release 1.1. Of the 56 rows with tracking, only the
  13 tracking rows (M47 to M59) were run, with ``run_mutants.py --only``,
  and the whole table has not been run since tracking was added.
- The ordering model of the epoch wrap (``ctx_wrap``) allows
  one abort a run, so two aborts with the wrap's clear pending are not
  model-checked. With two it explored 7.3 million states in 235 s, close to
  the run script's limit of 300 s, so a run on a busier host could fail by
  time-out. The other two models take a wrap as a clear of every valid bit
  at once.
- The control-plane testbench (``dv/unit/ctrl``) computes its expected
  records from the interface specification itself, not from the bit-true
  model.
- Until the ready draw of the jac, cov, ctx and rvt testbenches was stepped
  by value, their cases ran without random output backpressure, because
  Verilator 5.052 read ``ready_state`` as 0 inside ``next_rand`` in the
  ready block whenever no other block read it. The cause in Verilator was
  not traced further. Other draws of the testbenches that pass their state
  to ``next_rand`` in ``initial`` blocks, or step a shared state from a
  function, were checked only where the stalled cycles or idle input cycles
  were counted (the input gaps of cov and rvt, the jac layout top, and
  ``order mdl_snapshots`` and ``search one_source``). The draws of the AXI4
  memory model were not probed.
- ``ingest header_short`` and ``ingest too_short`` never stall the output
  with their CI seed (64 and 30 output beats), so these two cases check no
  output backpressure.
- Seven surviving mutants are waived (M09, M13, M20, M26, M39, M58 and
  M65), each with an equivalence proof in ``formal/mutants`` that ``make
  mutants`` runs. The limit of two waivers is applied only to mutants
  without such a proof, and no mutant is waived without one. Counted as the
  requirements word the limit, at most two waived, the table has five
  waivers too many.
- The proof of M58 (the track view of the job table not cleared by a reset)
  covers ``sdw_sched`` only. It shows that the mutant differs only in
  ``sched_track_job`` of entries not granted since the reset. That track
  never reads such an entry is by reading ``sdw_track``, not by proof, and no
  test can show the difference at the block's ports.
- 42 of the 67 rows of the mutant table are on control lines and 25 on
  datapath lines, where half must be on control lines.
  ``dv/mutants/draw_mutants.py`` rounds the control share of each unit's
  draw up, so every unit drawn with an odd count took one control line more,
  and the three rows drawn in place of removed ones (M31, M32 and M33) were
  draws of one and took control lines. Of the 13 tracking rows, 6 are on
  control lines and 7 on datapath lines. Of the 11 rows on the lines changed
  since release 1.2, 7 are on control lines, because the changed lines of
  sdw_skid and sdw_fifo are all control lines, and a draw from a unit with
  no line of one kind gives fewer rows than asked without a warning.
- Mutant M20 (ranking of two coarse minima of equal cost in search)
  survives and is waived with its eqy proof. The search cases
  ``tied_minima`` and ``tied_coarse_minima`` give coarse minima of exactly equal cost at the
  first and second rank, at the second and third, in one suppression group
  and in columns far apart, and ties at the third and fourth rank that decide
  which minimum becomes a candidate. The model shows for every job that the
  result changes if the tie goes the other way. Both cases pass with M20
  planted. eqy proves the ranking instance of ``sdw_search`` with the mutant
  line equivalent to the design (``formal/mutants/prove_equivalent.py M20``),
  so no test can kill M20.
- The equivalence proofs of M09, M13 and M26 use SymbiYosys property proofs
  from reset, and that of M39 a SymbiYosys k-induction proof of a miter of
  the loader and its mutant copy, not eqy or mcy as the requirements name. M20 is proved with
  eqy. eqy proves matched partitions from any matched state, and these
  mutants differ from the design only in state that the unit never
  observes, so the check has to start from the reset state with that state
  left unmatched (``formal/mutants/prove_equivalent.py M26``). For M26 the
  partition of the gather register and the calibration writes passes under
  ``abc pdr`` and 585 others pass under ``sat``, but the merged partition of
  the loaded tables (``u_tab.tab_q``) was not decided. ``sat`` ran over 6
  minutes at induction step 2 and was stopped, k-induction fails on it, and
  ``abc pdr`` gave no result in 23 minutes. The M26 eqy check therefore
  reports TIMEOUT and fails, and it runs only with
  ``prove_equivalent.py --from-reset``, outside the waiver. For M13 the eqy
  run of ``sdw_cov`` (memories mapped to registers) did not get past
  partitioning in 12 minutes, because every bit of the covariance arrays
  becomes a partition. M09 and M39 were not run with eqy. The requirement
  that survivors be proved by eqy or mcy is not met for these four.
- The use case 1 run of CI (``make use-case-1-ci``, 40 packets) has no miss,
  but 40 packets say little about a 98% target. The first 100 packets of the
  same seed give 97 within 0.25 degree, and only the 2,000-packet run
  (98.05%) decides the target.
- The 14,000-cycle latency holds only while software frees ring space about
  as fast as the engine solves. With the input saturated, a record waits
  behind up to three others, so its latency is about four record intervals.
  In use case 3 at 40 packets with a one-record ring, a consumer every 3,000
  cycles gave 12,422 cycles at most and a consumer every 4,000 cycles gave
  15,967, both measured before the grant rule.
- The testbench times solves at their records, not at the jac input, so a
  slow consumer sets the measured solve interval. Use case 3 shows the
  consumer's 3,000 cycles rather than the Jacobi array's 2,917.
- The context monitor compares the matrix words only. The tag words
  (address, epoch, count and timestamp) are checked only through the
  ``COUNT`` and ``CTX_RESTART`` fields of the records. In the replayed cases
  the monitor logs the write-backs and the replay compares them after the
  run, so a wrong write-back there fails the case only at its end.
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
  chosen from the measured single-packet latency. The cover points show
  where they landed (Coverage in :doc:`verification`). With the CI seeds no
  replayed abort lands while ingest or the context lookup holds a job, which
  only the placed aborts of ``abort_at_grant``, ``abort_no_grant`` and
  ``abort_lookup_edge`` reach, and the
  commit that ``abort_drain`` places between the EVD and the search of an
  8-sweep job flips while no job is between its EVD and its search.
- The replay cannot see a grant, only the cycles in which the port took a
  packet's first beat and its beat 2. When a flip is seen between the first
  of these and seven cycles after the second, either epoch is allowed, and
  the record's own epoch is then checked only through its bank and the
  model's record under that epoch. Which packets an abort took is bounded in
  the same way.
- The replayed cases keep their tags in distinct sets, apart from the set of
  ``abort_drain``, so a victim choice that meets a pending write-back is left
  to ``top evict_in_flight``.
- The epoch wrap is tested at the top level only by ``make epoch-wrap``,
  outside CI. ``EPOCH`` is read-only, is zero after reset and advances only
  by a commit, and every commit needs a load of 544 words, so CI has no
  honest way to reach the wrap. The run takes 62 million cycles and 28 to 41
  minutes of simulation on the shared host (36 minutes for the target on
  release 1.1). Its banks are single banks, so no dual image is loaded in
  it.
- The IQ port does not take a burst of packets at one beat a cycle. A packet
  that follows another within the drift hold window of the interface
  specification (section Drift hold and latency) is refused while drift
  finishes the estimate of the packet before it, and the third and fourth
  packets of a burst wait for their grants while two jobs ahead of them have
  not reached the Jacobi array (interface specification, section Flow
  control and the grant). In ``top iq_throughput`` four packets of CTE
  length 20 sent back to back from idle, with ``s_axis_tvalid`` always high
  and every job entry free, are refused for 167 cycles inside packet 2 and
  69 inside packet 3 (each from beat 7, a reference beat), and packets 3 and
  4 wait 98 and 2,763 cycles for their grants. This is within the 200 cycles
  a packet that the drift hold allows, so the case passes. The specified
  solve rate does not need a faster input. Packets 400 cycles apart
  (``iq_spaced_stream``) are taken at one beat a cycle.
- The top-level testbench checks only which packets of a burst may wait for
  their grant (from the third on), not how long. A grant held longer than
  the rule allows is caught only through the latency limit and the solve
  interval of the cases. No cover point of the control-plane testbench or of
  the formal covers shows the rule holding a grant, and only the top-level
  cases ``iq_throughput``, ``dual_short_burst`` and the dual map cases reach
  it. The bound of about 11,560 cycles is added up from unit figures.
- Past four packets back to back, the wait for a free job entry shows as
  refusals from beat 2, which the top-level testbench cannot tell from
  refusals of the drift hold, so ``hold_check`` is used only on groups of
  four.
- ``make use-case-dual`` with 2 us slots or with the reference port
  outside the bands was run on 200 packets only, not on the 2,000 of the
  target run. With 2 us slots 158 of the 161 counted packets (98.14%) are
  within 0.25 degree of MUSIC (``make use-case-dual SLOT=2 COUNT=200``),
  although every record carries ``REF_OUTSIDE``. With the reference port at
  position 13 (between the two dual bands) 145 of 161 (90.06%, ``make
  use-case-dual REF_POSITION=13 COUNT=200``) and at position 29 (past the
  second band) 131 of 146 (89.73%, ``REF_POSITION=29``) are, and every
  record carries ``REF_OUTSIDE``. ``make use-case-dual-rtl`` wrote all 2,000
  records equal to the model's within 11,131 cycles, but its angle score was
  not measured. The angle scores of ``make use-case-1`` and ``make
  use-case-1-rtl`` were not measured again on release 1.1. The
  latency of dual jobs through the RTL rests on the top-level cases (at most
  11,153 cycles) and on the stress run (at most 10,958 cycles over 5,747
  timed dual records).
- The coverage run that gives the figures of :doc:`verification` held 281
  of the 284 cases of ``dv/tests.list``: the second walks of
  ``dual_map_random`` and ``epoch_commits_dual`` and ``dual_short_burst``
  were not in it.
- Verilator 5.052 counts 0 for a line of a function that ends in a
  ``return`` inside a branch, even when the line runs. The clamp branches of
  ``clamp_step`` in drift (run by ``drift step_clamp``) and the branch of
  ``shift_round`` in cov for an exponent of 0 or less (run by ``cov
  random_mix`` and ``cov dual_random_orders``) therefore show as not hit,
  and a line of that form that no case runs would look the same.
- An abort in the cycle in which the ring writer is in ``WR_BUILD`` can
  happen, but no case places one there, so that cycle of the release 1.0
  writer is not covered.
- That a single bank ignores the polarization bit of its map is checked at
  the top level only through the stray bits of the single banks of
  ``epoch_commits_dual``. The unit cases ``ingest single_ignores_pol`` and
  ``ctrl single_image_load`` check it directly.
- The release 1.0 records that ``single_image_release10`` compares with were
  made by the release 1.0 model for the seed ``nominal`` only, and cover 8
  packets of two or more snapshots. The other release 1.0 cases pass against
  expected values of the release 1.1 model.
- The top-level generator of the dual cases holds its own copy of the
  working-band table, so that the model's ``REF_OUTSIDE`` is checked against
  the drift unit specification. A change of the bands must be made in both.
- The window and the bound of the drift hold are derived from the drift
  timing with cov taking every sample as drift emits it. While rvt holds a
  matrix, cov can stop taking samples and the hold lasts longer. By reasoning
  that needs every job entry in use, so the next packet waits for its grant
  in any case, but no case measures the hold under that backpressure. No
  case starts a packet near the 180-cycle edge of the window either:
  ``iq_throughput`` starts every packet one cycle after the last beat before
  it, and ``iq_spaced_stream`` 400 cycles after it.
- The refusals of ``iq_throughput`` come from drift, which takes one job at a
  time. It refuses samples from the cycle after a marker until its own marker
  enters the de-rotation pipeline. In the top-level testbench this hold is 171
  cycles for a job of four snapshots, of which 106 go from the marker to the
  drift event and 65 to the emit. The estimate spends 24 cycles in each of the
  two vectorings, 31 in the rotator pass (8 reference samples, 4 bridge
  samples and the wait for the pipeline), 15 in the turn choice and 12 in the
  status steps. Ingest takes four reference beats of the next packet into its
  port stage and output buffer and then refuses, so packets 2, 3 and 4 each
  lose 167 cycles. With jobs of two and three snapshots the hold is 137 and
  154 cycles, and the second group of the case (lengths 12, 16, 20 and 14)
  loses 133, 150 and 167 cycles (450 in all). Cov and rvt never refused a beat
  in either group. In the first group ctx held the fourth matrix in rvt for
  2,285 cycles while the Jacobi array was busy, which does not reach the input
  within four packets.
- Drift can only take a packet that follows another at full rate if it
  receives the next job while it estimates and emits the current one. A second
  packet buffer alone is not enough, because the estimate (106 cycles) is
  longer than a packet of CTE length 20 (85 beats) and a sample can be freed
  only when it is emitted. A drift built that way was run and is not in the
  design. It kept the samples of every job in one ring of 256 entries in two
  register-file macros, with a queue of three received jobs, the rotator given
  to the estimate ahead of the emit, and at most three jobs held. It refused
  no beat in either group of ``iq_throughput`` and passed the 16 drift cases.
  Of the 34 top cases then in ``dv/tests.list`` it passed 26, and the other 8
  failed on the latency limit alone (next line), before the grant rule of the
  interface specification was added. Run with that limit removed,
  ``iq_throughput``, ``four_back_to_back``, ``steady_stream`` and
  ``use_case_3`` gave every record equal to the model and used at most 183
  entries of the ring. Synthesized alone at the slow corner (``make -C syn
  synth-block SDW_BLOCK=drift`` with the macro added to the macro list) it had
  95,292 cells and 12,358 um^2, 550 um^2 of it in the two macros, and 759 ps
  of slack, against 108,412 cells, 13,087 um^2 and 754 ps for drift as it is.
  The enables of the macro were taken as active high from its liberty file,
  which the platform's Verilog model, a single-port one, does not show.
- That drift fails the latency cases, so the input rate and the latency limit
  of 14,000 cycles are not met together. With no refused beat the fourth
  packet of ``four_back_to_back`` ends 501 cycles earlier, but its record is
  written 8 cycles later than before, because the Jacobi array solves the four
  jobs one after another at 2,917 cycles each. The latency of the fourth
  record then was 14,114 cycles in ``four_back_to_back``, 14,077 in
  ``steady_stream``, 14,145 in ``zenith``, 14,033 in ``azimuth_wrap``, 14,085
  in ``evict_in_flight``, 14,103 in ``use_case_3``, 14,108 in
  ``use_case_3_late`` and 14,139 in ``iq_throughput``. In
  ``four_back_to_back`` the first matrix reaches the array 348 cycles after
  the last beat of its packet (drift 210, cov 54, rvt 20 and ctx 64), the
  fourth packet ends 255 cycles after the first, and the fourth record is
  written 14,021 cycles after the first matrix reaches the array. Without
  input stalls, that path must therefore be about 150 cycles shorter, or the
  array, order and search as much faster, before every latency case passes
  again. Starting the drift estimate on the last counted sample, vectoring the
  reference sums during the receive and a cov pass of eight entries a cycle
  would save about 45 cycles, which was reckoned from the phase times above
  and not built. The grant rule now holds the fourth packet of such a burst
  for about one solve, which by the bound of the interface specification
  (section Drift hold and latency) brings these latencies under 11,600
  cycles also with no refused beat. That drift was not run again with the
  rule.
- ``param_at_grant`` places each write against a first beat taken with an
  empty port stage and an engine that accepts a packet. A grant of a first
  beat that waited in the stage is not placed against a write.
- ``commit_loading`` checks that first beats are taken while the committed
  bank loads and that every packet carries an epoch its grant allows. The
  cycle in which the hold rises after the load, and the cycle in which
  ``IRQ_STATUS.DRAINED`` is set relative to ``STATUS.DRAINED`` in
  ``drained_irq``, are not checked against their edges.
- The testbench infers that a packet taken before an abort was not granted
  when its beat 2 still waits 16 cycles after the abort write's first
  access cycle. A packet that is backpressured that long by the datapath
  would be misjudged, and a packet that is granted before ``ENABLE`` after
  waiting less than that is not caught.

Implementation
--------------

- The release of reset is timed after routing only inside the laid-out
  blocks. With ``rst_n`` timed as an input, every block of the layout list
  that has a reset port passes recovery and removal at both corners
  (Implementation, section Recovery and removal). The joined timing of
  ``make synth`` leaves recovery and removal out, because the synchronizer
  output reaches every unit on one net with no buffers before a layout of
  the top, and no layout of the top is made. The reset tree of the top is
  therefore not timed, and the units rely on the budget of their ``rst_n``
  port (50 to 500 ps after the edge of ``io_clock``). Units and parts of
  units with no layout (cov and most of order, drift, rvt, ctx, steer and
  search) have their release timed only before placement.
- The tree figures of cfg (430 ps) and track (310 ps) exceed their routed
  trees by 108 and 55 ps at WC, because each was set from an estimate before
  its tree was routed. Their output setup is timed with the far flop that
  much later than the top-level tree would place it, inside their setup
  slack of 977.1 and 737.1 ps, and the top-level tree must give their flops
  the insertion delay of the figure.
- The gate-level checks of the current RTL ran as ``make gls-reset`` and
  ``make gls-top`` on the netlists of one ``make synth`` run, not as one
  ``make gls`` command. Seven top cases besides ``single_packet`` ran on the
  joined netlist, each started by hand with ``dv/gls/run_gls.py``, because
  the whole netlist simulates at about 160 ns a second and a case of 20 to
  40 records takes 15 to 32 minutes. The other top cases, the dual banks,
  the epoch cases and the stress among them, did not run on the current
  netlist.
- sdw_steer synthesizes alone with 1,166 ps of setup slack at the slow
  corner before placement, but at 190,505 cells (21,699 um^2) it is
  still over the size at which units are laid out whole.
- The steer lookup evaluates every phase half a phase step late (0.75 urad),
  because the octant mirror is a bit inversion. The error is included in the
  0.73 LSB worst case of the steering vector specification.
- sdw_search maps and meets 2,500 ps before placement (797.9 ps of
  slack in the synthesis of the unchanged units for release 1.1), but with
  the zoom 1 elevation factor it is 331,954 cells (40,631.9 um^2). Its 48 product multipliers of 18 by 19 bits take about
  156,000 of them. That is far over the size at which a unit is laid out
  whole, so search is laid out only as ``search_zoom`` and the rest of it
  has no routed timing.
- The synthesis front end makes one module for every instance, so the 48
  product multipliers, 6 dot products and 6 squares of search are mapped one
  by one. The search synthesis takes about 55
  minutes with two cores on a shared machine.
- The worst case of a search job with three candidates that all walk to
  their bound, 2,578 cycles against the limit of 2,600, is a count over the
  issue order and was not measured. The longest job of the unit cases took
  2,477 cycles (``walk_worst_smooth``, 547 zoom points). Every job of
  ``walk_worst`` and ``walk_worst_smooth`` took exactly 1,930 cycles more
  than its zoom points, which would give 2,521 cycles for 591 points,
  because the hardware finishes the suppression in about 60 of the 120
  cycles that the count allows.
- Without the grant rule, a burst of four of the shortest dual packets
  (``top dual_short_burst``, CTE length 10 with 1 us slots, 8 sweeps, a
  smoothing bank) gave 14,054 cycles for its fourth record, and with a
  search at its 2,578-cycle worst case it would have reached 14,231. Its
  chain was the first job's front end (259 cycles from TLAST to the array),
  four solves of 2,917 cycles, order 42, search 2,401 and the record 21,
  less the 336 cycles from the first TLAST to the fourth. The idle cycles in
  that chain that the design does not need (the array's load waits for the
  unload of the job before, 33 cycles a job, and about 2 cycles a job of
  fill and output registers) add up to less than the 231 cycles needed, so
  the rule was chosen in place of a faster array. With the rule the case
  gives 11,153 cycles at most, ``top four_back_to_back`` 11,006, ``top
  steady_stream`` 11,047 and ``top use_case_3`` 11,969 (its one-record ring
  and consumer every 3,000 cycles add to the bound, see above). The bound
  of about 11,560 cycles is added up from the unit figures and was not run
  with a search at its worst case.
- ``make synth`` is hierarchical: the units are synthesized alone and joined
  under the top for timing, and no flat run of the whole design was made.
  The figures are taken before placement, with ideal clocks and no wire
  load.
- The gate-level checks of release 1.2 ran on the netlists of its unit
  runs and on the joined netlist of 1,689,945 cells: ``make gls-top``
  passed (``single_packet``, latency 5,573 cycles as in the RTL run), and
  ``make gls-reset`` passed for twelve units and the glue but failed for cov
  (next item). ``make gls`` was not run as one command, and no case other
  than ``single_packet`` ran on the joined netlist. The gate-level checks of
  release 1.1 did not complete: ``make gls-top`` on its netlist was killed
  for memory in the C++ compile of the one-step build, and ``make
  gls-reset`` was not run on it.
- The reset check of ``make gls`` runs on each unit netlist and on the glue,
  not on the whole joined netlist started from X, because the Icarus compile
  of the whole netlist (1,653,750 cells) was stopped unfinished after 31
  minutes at 11.2 GB on the shared machine. The second run of each harness
  makes the payload inputs unknown, as the neighbours leave them after
  reset, and every valid and event is shown to stay 0, which is what the
  neighbours see. The other inputs are held at fixed idle values, though. The job
  table, the controls of cfg and sched and the ring settings are 0 in the
  harness where the top gives them their own reset values, and the readies
  are 1 from the start where the top holds them low until the first cycle
  after reset has passed. An unknown that crosses two units after reset
  under the top's values is therefore not ruled out.
- The Verilator build of the whole netlist for ``make gls-top`` was killed
  by the kernel's out-of-memory handler three times on the shared machine
  in releases 1.0 and 1.1, at up to 12.3 GB in Verilator or in the C++
  compile beside a layout. The target now builds each unit as a library of
  its own (Implementation, section Build of the joined netlist). On the
  release 1.2 netlist no step held more than 2.9 GB. A library draws its own
  random initial values, so the start state differs from that of a flat
  build of the same netlist, and the insides of a library cannot be read by
  the testbench, which keeps ctx in the testbench step.
- With the netlists of steer and search inside the RTL, ``single_packet``
  wrote the model's record and context write-back with a latency of 5,560
  cycles, where the RTL run took 5,577. A trace of both runs shows that they
  part in the memory model's ready pattern 26 ns after reset, before any
  packet, and that the inputs of steer and search carry the same values at
  other times. The memory model drew its write and read readies from one
  random state in two processes of the same edge, whose order differs
  between builds. Each channel, and the IQ source and the register probe of
  the top-level testbench, now has a state of its own. On the whole netlist
  ``single_packet`` now takes 5,581 cycles, as the RTL run does. The ``make
  gls-units`` runs were not repeated with the change.
- The reset check of the first release 1.2 cov netlist failed its second
  run: with the payload of ``drift_cov_smp`` unknown while
  ``drift_cov_valid`` was low, ``cov_drift_ready`` was unknown after reset,
  because the ready was formed from the offered sample's end-of-packet bit
  and polarization even when no sample was offered. cov's ready now also
  requires ``drift_cov_valid``, which moves no transfer, and the
  resynthesized cov netlist (255,871 cells, 1,151.4 ps of slack) passes both
  runs of the reset check (``python3 dv/gls/run_reset.py --units cov``).
  ``make gls-top`` passed on the joined netlist with the earlier cov
  netlist (1,689,945 cells) and was not run again on the joined netlist
  with the new one (1,689,177 cells). The full ``make gls-reset`` ran on the
  earlier netlists, where the other twelve units and the glue passed both
  runs.
- The gate-level checks run the netlist before placement with zero-delay
  cells, so they check function, not timing, and they see no clock tree and
  no hold buffers.
- The bound checkers and cover checkers of ``rtl/sdw_check.f`` bind to RTL
  names, so no assertion of them runs on a netlist.
- The reset check requires every output to be known from the first cycle
  after reset. While reset is asserted it checks only the outputs that the
  specification holds low and counts the other unknown outputs without
  failing, because the specification sets no value for them there.
- The cell generator models a flop whose clear and preset are both active
  as keeping the value of both when one of them is released, where Liberty
  gives the value of the one still active. Every flop with both inputs in
  the unit netlists has one of them tied inactive.
- The port constraints budget 150 ps of clock insertion delay for the flops
  of every block, but the routed trees of ``order_count`` (184.8 ps),
  ``ctx_lookup`` (238.0 ps) and cfg (267.3 ps) were over it at the slow
  corner, so these blocks failed that check of ``syn/pnr_report.py``. Timed
  again with ``tree_latency`` at their own figure after layout, they failed
  hold at BC by 7.1 ps, 10.7 ps and 43.1 ps, each on a path from a flop to an
  output port (Implementation, section Clock trees over the budget).
  ``syn/config.mk`` now gives these three blocks budgets of their own (190,
  245 and 300 ps), so that the hold repair after clock tree synthesis times
  their outputs against their own tree. Laid out again with its budget,
  ``order_count`` passes every check (tree 180.6 ps at WC, 421.0 ps of setup
  slack at WC, 13.3 ps of hold slack at BC), and so does ``ctx_lookup``
  (tree 228.4 ps at WC, 204.0 ps of setup slack at WC, 8.2 ps of hold slack
  at BC, no routing violation). The release 1.1 cfg, with four calibration
  macros, was estimated at 340.1 to 417.7 ps at WC after clock tree
  synthesis in a first layout at 300 ps, which did not finish routing. Laid
  out again at 430 ps, it passes every check with a routed tree of 279.3 to
  325.8 ps at WC (829.6 ps of setup slack at WC, 12.0 ps of hold slack at
  BC). An earlier second layout of ``ctx_lookup`` with clock-tree clusters of at most
  40 sinks within 60 um and BUFx12f and BUFx8 clock buffers
  (``CTS_CLUSTER_SIZE``, ``CTS_CLUSTER_DIAMETER`` and ``CTS_BUF_LIST``)
  brought its tree to 219.1 ps, still over 150 ps. Of the blocks inside the
  common budget, ``search_zoom`` leaves only 2.4 ps (147.6 ps), sched and wr
  15 ps and the diagonal PE 19 ps. The top-level tree must then give each
  block the insertion delay of its own budget.
- Routed hold slack at the fast corner is 23.3 ps (ingest), 12.1 ps (sched),
  27.8 ps (Jacobi controller), 11.3 ps (vector PE), 6.9 ps (diagonal PE) and
  13.5 ps (wr), and 20.4 ps in ``order_log2``, 20.6 ps in the off-diagonal
  PE, 20.9 ps in ``search_zoom``, 22.8 ps in ``drift_pick``, 22.8 ps in
  ``steer_sine``, 8.2 ps in ``ctx_lookup`` (laid out again at its own 245 ps), 27.4 ps in ``rvt_root2``, 13.3
  ps in ``order_count`` (laid out again at its own 190 ps), and 12.0 ps in
  cfg (at its own 430 ps). ingest, sched, wr, ``drift_pick`` and cfg were
  laid out again on the release 1.1 RTL with the 35 ps margin.
  Every one of these paths runs from a flop to an output port, except in
  ``ctx_lookup`` and cfg, where it ends at the chip enable of a tag macro and
  the address of a calibration macro.
  Hold repair stops at ``HOLD_SLACK_MARGIN`` on estimated parasitics, and
  the extracted clock tree at BC is faster than the estimate, by 11 ps in
  the diagonal PE and 15 ps in wr. The margin was raised from 20 to 35 ps
  for the blocks laid out after this was found, which brought wr from 4 ps
  to 13.1 ps but not to 20 ps. The Jacobi controller and the vector and
  diagonal PEs were not laid out again with it.
- The ports are timed against ``io_clock`` with one latency at both corners,
  the slow-corner figure, while the trees at BC are 40 to 45% shorter.
  Output hold at BC is therefore pessimistic and input hold at BC optimistic
  by about the difference, by reasoning. cfg is the exception: its minimum
  port delays refer to the clock pin of its flop ``abort_q``
  (``SDW_HOLD_REFERENCE``), so its port hold follows its own tree at each
  corner, because at its tree figure each of its 3,600 output bits would
  need over 100 ps of hold buffers at BC. Its port hold checks then assume a
  far flop at the depth of ``abort_q`` (about 371 ps at WC after clock tree
  synthesis in the first layout of the dual banks, inside a routed tree of
  279 to 326 ps in the second), plus the 20 ps hold uncertainty, and not at
  the latest depth of its tree.
- The area script of ABC maps every unit. Timing after placement may need
  the speed script on the paths with the least slack (drift at 747.8 ps
  and search at 797.9 ps alone, rvt at 949.2 ps in the joined netlist of
  release 1.1).
- The steer and search testbenches both instantiate steer, so the steer
  unit is built twice in every test run.

- ``make pnr`` has not been run over the whole list in one pass. Each block
  of the list was laid out alone with ``make -C syn pnr PNR_BLOCKS=<block>``,
  and each passed the checks of ``syn/pnr_report.py`` of that time in its
  last layout: every net routed, no routing violation, no negative setup or
  hold slack at WC and BC, and its tree inside its budget. Recovery and
  removal are checked only in the layouts made since (see the first item of
  this section). ingest, sched, wr, cfg and
  ``drift_pick`` were laid out on the RTL of release 1.1, and the other
  blocks, whose RTL did not change, on that of release 1.0. No layout was
  made of cov, and most of the cells of order, drift, rvt, ctx, steer and
  search lie outside their laid-out submodules (see below).
- cfg on the release 1.2 RTL has 20,874 cells after synthesis, four
  calibration macros and 29,494 cells after layout, with 3,804 hold buffers
  after clock tree synthesis and 110 after global routing, at the common
  utilization of 45% (``make -C syn pnr PNR_BLOCKS=cfg NUM_CORES=4``, 2 h 2
  min, 12.2 GB). Its hold slack at BC is 7.4 ps, 4.6 ps less than in
  release 1.1. The worst hold path (``u_tab/gather_q[13]`` to the write data
  of the calibration macro ``g_cal[3]``) met the 35 ps margin on the
  parasitics of global routing and lost 27.6 ps or more after extraction,
  about twice what other blocks lose. A layout at 20%, tried before the dual
  banks for its port bits, stopped in the hold repair after clock tree
  synthesis at the buffer limit of the resizer, with 3.1 ps of hold still
  failing.
- The Jacobi array at N = 8 (``sdw_jac8_top``, 184,650 cells with the
  earlier adder map) is too large to lay out whole, so it is laid out as its
  PE types and its controller, which are all routed. Only one of the four
  off-diagonal PE variants and only the off-diagonal vector PE are defined
  as blocks.
- order (57,701 cells) is over the size at which a unit is laid out whole.
  Its count submodule (``order_count``, 20,343 cells after layout, with
  ``order_log2``) is routed with no violation and no negative slack, but
  its clock tree is over the budget (see above). ``order_log2`` (2,404
  cells) is routed and passes every check. The other 38,000 or so cells of order are in ``sdw_order``
  itself and its output FIFO, so no submodule covers them.
- drift, rvt, ctx, steer and search are laid out only as one submodule each
  (``drift_pick``, ``rvt_root2``, ``ctx_lookup``, ``steer_sine`` and
  ``search_zoom``), and most of the cells of each unit are outside that
  submodule. All five are routed. ``search_zoom``, ``rvt_root2``,
  ``drift_pick`` and ``steer_sine`` pass every check, and ``ctx_lookup``
  passes at its own budget of 245 ps (see above). ``drift_pick`` was laid
  out again on the release 1.1 RTL. ``sdw_drift_cal`` (17,275 cells) is larger than
  ``drift_pick`` but takes a type parameter from drift, which the flow's
  parameter override cannot pass.
- cov (243,235 cells) has no layout block, because ``sdw_cov_array`` holds
  nearly all of it with no submodule of its own.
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
- In a packet of exactly one whole sweep the TLAST beat is a sample that
  ingest forwards, so ingest holds the end marker one cycle in a register,
  and a one-beat packet right behind it has its allocation request held back
  one cycle. This costs one cycle before a malformed packet only.
- ``cov_drift_ready`` depends on the ``pol`` and ``eop`` fields of the beat
  that drift offers, so a combinational path runs from drift's output FIFO
  through cov's ready to the pop of that FIFO and to cov's input stage. A
  ready from flops alone refused 5 cycles in the paced random-order case,
  where no refusal is allowed. ``make lint`` is clean. The path is timed
  only in the joined netlist of release 1.1, whose worst path has 949.2 ps
  of slack before placement (in rvt), and has no routed timing.
- Single-bank records now carry ``REF_OUTSIDE`` (beat 0 bit 62), which
  release 1.0 wrote as 0, for a reference position outside the single bands
  (12 to 15 with 1 us slots, 0, 6, 7 and 12 to 15 with 2 us slots). Bits 0 to
  61 of the records of packets of two or more snapshots are those of release
  1.0. Software that checked bit 62 for 0 sees the change.
- Records of single-bank packets of one snapshot differ from those of release
  1.0, because their step is now refined with the trailing pairs (all 4 such
  records of ``top single_image_release10``).
- The normalization pass of cov now takes 34 cycles, so a good packet leaves
  21 cycles without a row issue and a continuous stream of one-snapshot
  packets stalls the input for about 20 cycles a packet. This is well inside
  the solve rate. ``dv/unit/cov/measure_refusals.py`` measured it on the
  unit testbench for packets of one and two sweeps: 60 packets with no gap
  between them are refused for 1,137 to 1,161 cycles in all, single or dual
  and in every port order, and none with gaps of 20 or 40 cycles.
