Design review
=============

The plan was reviewed before any design work by readers who had only the
requirements and the plan. Each row below is a fault they showed with a
concrete case, the change made, and the test or run that covers it. A row whose
covering test has not been written or does not pass yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The diagonal PE always turned (x, y) onto the +x axis. Where a < d this
       is a rotation near 90 degrees that swaps the pair, and with the fixed
       Brent-Luk movement some index pairs stop meeting. At N = 16, 58% of the
       off-diagonal norm remained after 8 sweeps.
     - wrong result on every solve
     - Sign g = -sign(x*y) turns onto the nearer x axis, so abs(2 theta) is at
       most 90 degrees. Iterations 1 to 22 cover 109.8 degrees.
     - jac unit test against the bit-true model; the model's self-test checks
       that the off-diagonal norm falls every sweep.
   * - The four ways of a set share one tag word with no write mask. Writing the
       exponent at lookup and again at write-back made job n's write-back
       restore the set word it had read, erasing job n+1's allocation in the
       same set.
     - data corruption
     - The exponent is kept in spare bits of the context's matrix words. The
       tag word is written only at lookup.
     - ctx unit test with two tags of one set back to back; the merge
       comparison against the model's sequential merge.
   * - A matrix from c snapshots has rank at most 2c. MDL over all 16
       eigenvalues with T = count chose D = 2 for every one-snapshot packet of
       one source.
     - wrong result
     - N_eff = min(16, 2 floor(count)) eigenvalues, sample size 2 count,
       D at most N_eff - 1.
     - order unit test at 1 to 4 snapshots.
   * - Four packets back to back from idle gave the last one about 17,300
       cycles of latency against the 14,000-cycle limit.
     - missed target
     - Jacobi steps of at most 24 cycles with no per-step multiplier, search at
       two azimuth pairs a cycle, budget recomputed with a full job table.
     - top cases single_packet, four_back_to_back and steady_stream.
   * - K squared was given as 2.7165 where the product is 2.7118, which shrinks
       the matrix by 0.17% a step.
     - missed invariant
     - A fixed shift schedule and one residual constant per sweep count, all
       derived from the exact product.
     - jac invariant test at 4 and 8 sweeps; the model's self-test compares the
       constants with the exact product.
   * - Tag X misses and takes tag Y's way at lookup, then ABORT arrives before
       write-back. The way says X but holds Y's matrix.
     - data corruption
     - On abort a started write-back finishes and every pinned way not yet
       written is invalidated.
     - ctx unit test with abort at each stage followed by the same tag's next
       packet.
   * - ABORT during a record burst either hangs the AXI4 channel or gives the
       job a second record. A result left in the search-to-wr FIFO was paired
       with a later job after ENABLE.
     - hang, duplicate record, wrong result
     - A record whose address was issued completes normally. Abort clears every
       buffer between units. Wr checks the result's table index and sequence
       bits against the table head.
     - control unit test with abort during a record burst.
   * - A diagonal of 2^24 - 1 normalized to bit 22 rounds to 2^23, which wraps
       to a negative value.
     - wrong result, persisted
     - The largest diagonal is normalized to bit 21, so the rounding carry
       lands in a spare bit.
     - cov unit test with the largest diagonal just below a power of two.
   * - A source 1.2 degrees from zenith: the elevation-0 row was 120 copies of
       one point and the zoom stayed on the 0/180 line.
     - wrong result on a named corner case
     - Elevation 0 is one point. When it wins, the first zoom centres on
       elevation 1.5 at the best azimuth of the 3-degree row. Azimuth error is
       measured along the sphere.
     - search unit test sweeping elevations 0 to 3 degrees at many azimuths.
   * - Head as a slot number never makes head - tail equal the size, so a full
       ring looks empty and overwrites unread records.
     - data loss
     - Free-running 32-bit HEAD and TAIL, full when head - tail equals the
       size, TAIL writes past HEAD refused.
     - control unit test with a full ring and slow software.
   * - A grid limit of 3,720 points allowed a grid with no azimuth pairs and
       doubled the search time.
     - missed target
     - Steps fixed at 3, 0.5 and 0.1 degrees, azimuth always the full circle,
       the bank holds only the elevation field of view.
     - search cycle count with the full field of view.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Take two sources at 20 dB with 1 us slots. The phase step from the
       eight reference samples has an rms error of about 0.0143 rad/us, and
       adjacent rows of the array are sampled 8 us apart, which shifts the
       source by about 2 degrees near zenith. Only about 37% of packets stay
       within 1 degree.
     - missed target
     - Drift buffers the packet and refines the step from same-element pairs
       one snapshot apart (32 or 64 us). The whole number of turns is chosen
       with the reference estimate and the reference antenna's own switched
       samples. A packet of one snapshot keeps the reference estimate. The
       refinement assumes that every source of a packet is a path of one
       transmitter's tone.
     - drift unit tests (offset_wrap, ref_last, one_us_slots, two_us_slots);
       use-case accuracy scripts in ``dv/accuracy``. One-snapshot packets and
       sources of independent phase are listed in :doc:`known_issues`.
   * - A settled context built at 2402 MHz takes a packet at 2480 MHz. Seven
       eighths of the merged matrix has 2402 MHz phases, but the search used
       the 2480 MHz wavelength and found 57.4 degrees instead of 60.
     - wrong result
     - Each context keeps a trace-weighted sum of the wavelength scale, merged
       with the same weights as the matrix. A solve job's scale is that sum
       divided by the trace, by a hand-written restoring divider, and the
       search uses it instead of the channel's scale.
     - ctx unit test channel_hop; ``dv/unit/ctx/channel_hop_angle.py`` finds
       60.0 degrees with the merged scale and 57.37 with the channel's.
   * - A packet is one tone, so three coherent paths keep fixed relative
       phases and the real matrix has rank two at most. Order finds at most
       two sources, and their subspace holds none of the three steering
       vectors.
     - wrong result (three coherent paths)
     - Spatial smoothing over the four 3x3 subarrays, selected by the bank's
       ``SMOOTH`` bit, restores the rank before the real transform.
     - rvt, order, steer and search smoothing cases against the bit-true
       model; top cases smooth_paths, smooth_commits and
       epoch_commits_smooth. ``make use-case-4`` measures three paths, and
       the remaining miss is listed in :doc:`known_issues`.
   * - A tag returns after 71.6 minutes. The microsecond timestamp has
       wrapped, so its age modulo 2^32 looks like 5 s, and the packet merges
       with a stale matrix.
     - wrong result, persisted
     - Every way has a used flag. A free-running microsecond timer sweeps the
       store every 2^30 us, invalidating unpinned ways not used since the
       last sweep, so any context that can merge is younger than 2^31 us.
     - ctx unit tests timestamp_wrap and sweep.
   * - Bank B is ready with image 1 and a commit of it waits for the packet
       boundary. Software then starts loading image 2 into B. The flip would
       either use a half-loaded bank, carry image 2 under the new epoch, or
       lose an accepted commit.
     - wrong result
     - A bank with a pending commit is locked. A load of it is refused with
       PSLVERR and ``LOAD_ERR`` until the flip has happened.
     - control-plane test pending_commit_lock.

Review of the spatial smoothing amendment
-----------------------------------------

The amended plan (spatial smoothing, the context victim rule, the accuracy
reference and the population of use case 4) was read by one reviewer who
had only the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An abort comes after job A's lookup in set 17 and before its
       write-back. Way 2 is invalidated but stays pinned. After ``ENABLE``
       the next miss in set 17 prefers the invalid way 2 and waits for a
       write-back that never comes, the job table fills and
       ``s_axis_tready`` stays low. A's lookup may also have evicted
       another tag, which the ABORTED record did not show.
     - hang
     - An abort releases every pin once a started write-back has finished.
       The record's ``CTX_LOOKUP`` bit says whether the lookup was made, so
       the model replays it.
     - ctx cases abort_then_miss, abort_waiting_lookup and
       abort_lookup_edge; the store's ordering models (liveness with aborts);
       top cases abort_drain and abort_storm, whose records are replayed by
       ``dv/accuracy/replay_records.py``.
   * - The reference MUSIC de-rotates with the true carrier offset, so the
       accuracy runs measure the offset estimate and not only the fixed-point
       loss.
     - none (the plan had not described the offset refinement)
     - No change. Drift refines the step from same-element pairs one
       snapshot apart, and the reference stays independent of the engine's
       estimate.
     - ``make use-case-1``, ``make use-case-1-rtl`` and ``make use-case-4``.
   * - At 20 degrees elevation a 0.7 degree azimuth error scores 0.24 degree
       along the sphere, so the accuracy figure hides azimuth errors at
       middle elevations.
     - misleading figure
     - The error along the sphere stays the figure judged, and every
       accuracy run also prints the raw azimuth figure at elevations of 10
       degrees and more.
     - ``make use-case-1`` and ``make use-case-4`` print both.
   * - Contexts merge packets of several channels with one wavelength.
     - wrong result
     - Fixed by the merged wavelength scale (second review) for the
       steering, and by the spread limit of the source count (review of
       release 1.2) for the count.
     - ctx case channel_hop; top ``spread_settled_hop``.
   * - Use case 4 was narrowed to coherent paths of one tag.
     - test gap
     - Kept as the acceptance population, because one CTE is one
       transmitter's tone. The relative phase is drawn over the whole
       circle, 0 and 180 degrees included, with a fresh context per packet.
       Two sources of independent phase are measured and listed.
     - ``make use-case-4`` (acceptance and measured populations).
   * - The victim was chosen among unpinned ways only, so whether an invalid
       or aged-out way of the previous job was evicted depended on whether
       its write-back had finished, and a later packet of the evicted tag
       merged or restarted by timing.
     - wrong result (timing-dependent)
     - The victim is chosen over all four ways and the lookup waits when it
       falls on a pinned way.
     - ctx case victim_timing (one sequence at four arrival patterns); top
       cases evict_in_flight and use_case_3_late; ``make use-case-3
       LATE=0.5``.

Review of the search zoom rule
------------------------------

The search's zoom rule was changed (re-centred windows, every kept minimum
zoomed, ranking with a minimum separation). Before its RTL was written, one
reviewer read the requirements and the changed search description only and
worked concrete cases through it: a peak at zenith and at 1.2 degrees, peaks
at azimuth 359.8 and 0.1 degree, peaks at and past the elevation limit of a
20-row and a 30-row grid, two peaks in one coarse cell and 5 to 6 degrees
apart, a re-centred zoom that walks towards the other path, equal costs at
every comparison, and D = 0 to 3 with fewer minima than candidates. These
held. The faults below were shown.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The cycle table charged a one-pair coarse scan (1,801 cycles) while
       the coarse grid section and the steering vector specification still
       issued two lanes a cycle (901 cycles), so the worst case was 2,564 or
       1,664 cycles depending on the section read.
     - ambiguity
     - Steer and search were reduced to one lane, and both documents now
       describe the one-pair scan. The RTL finishes the suppression 60
       cycles after the scan, inside the 120 the table allows.
     - search ``walk_cycle_bound`` and the checker's 2,600-cycle limit on
       every job; top latency cases.
   * - The reason given for the walk bounds (2 and 1) held only for the
       one-pair scan, and no rule in the table reaches the 90% of use case
       4 (best buildable variant 445 of 500).
     - missed target
     - Kept with the one-pair scan, which the area budget needs. The miss
       was listed with its figure (434 of 500) and causes. The zoom 1
       elevation factor (review below) later brought use case 4 to 455 of
       500, which meets the target.
     - ``make use-case-4`` and ``make use-case-4-rtl``.
   * - N_SRC can fall below order's count D (one local minimum with D = 2,
       or three refined points within the separation), while LOG2_LNEXT was
       defined as eigenvalue N_SRC + 1.
     - wrong result (field meaning)
     - LOG2_LNEXT is defined as eigenvalue D + 1 of order's count, and the
       record table says N_SRC counts the peaks search reports.
     - search ``walk_dropped`` and ``walk_separation`` against the model.
   * - The description did not say when E, and so the elevation limit L, is
       sampled. A change of the job's table mid-job would make a window
       shift of -60 steps.
     - ambiguity
     - E and L are captured when the payload is accepted. A bank with jobs
       in the table cannot be loaded in any case.
     - By reading the RTL (the limit is registered at acceptance). No case
       changes the table mid-job.
   * - "At each turn" could mean waiting for the next candidate or passing
       over one whose costs are still arriving.
     - ambiguity (cycles only)
     - The first candidate in turn order that can issue is issued.
     - search ``walk_cycle_bound`` (cycle count printed).
   * - A neighbour example gave (-3, az) in degrees among 0.1 degree units.
     - ambiguity
     - Written as (-30, az) and (30, az + 1800).
     - none needed

Review of the zoom 1 elevation factor
-------------------------------------

The search's candidate rule was changed again. In smoothing jobs zoom 1 now
takes an elevation step of 0.5, 1 or 2 degrees, chosen from the elevation of
its start point. One reviewer read the requirements and the changed search
description only, without the RTL, the model or the tests, and worked the
named cases through the rule. Angles below are in degrees, and elevation is
measured from the zenith as in the search description. Where a case needed
costs, they came from a floating-point version of the rule as described,
written for this review and not kept in the repository. It assumes a 4x4
array at half-wavelength spacing, 3x3 subarray smoothing with
forward-backward averaging and the exact covariance of coherent paths at 20
dB, so its minima lie exactly on the paths. Its figures show how the rule
behaves and are not the model's.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Two coherent paths at (64.43, 125.71) and (89.35, 123.63), relative
       phase 0.484 rad, whose valleys merge into one shallow trough along
       the arc between them. The coarse minimum of the second path is (90,
       123), so k = 4 and the first window is centred at (84, 123) with
       rows from 78 to 90. Its lowest point is (80.0, 124.0) in the trough,
       at position (1, 5), so zoom 1 ends without re-centring, and zoom 2
       reports (80.6, 123.9), 8.75 degrees from the path. With k = 1 the
       same candidate ends 0.66 degree from it. A second pair, (81.47,
       35.80) and (57.28, 42.62), ends zoom 1 at (85.0, 35.5) inside its
       first window and reports a point 2.93 degrees off. The description
       argues that a 2 degree lattice and the 0.6 degree reach of zoom 2
       are enough for 1 degree, which holds only when zoom 1 ends on the
       lattice point nearest the minimum. Near the horizon the floor of a
       merged valley slants across the 0.5 degree azimuth columns, and each
       column meets it at a different elevation. Of 1,000 pairs 25 degrees
       apart the factor lost 8 that k = 1 found and recovered 30.
     - wrong result (a path found without the factor is lost)
     - The search description (section Zooms) now gives the mechanism and
       the loss on the 500 use case 4 packets, 21 recovered and 3 lost
       against k = 1, and :doc:`known_issues` lists it. The rule is kept.
       The first pair was built through the model's chain as a smoothing
       job at 20 dB with the relative phase of 0.484 rad. In four draws
       of that packet the factor passed two and k = 1 none, because
       smoothing-mode MUSIC of these packets puts the second minimum on
       the horizon at azimuth 234 to 241 degrees, not at the second path,
       so the loss did not appear in the model.
       The directed case therefore holds the lost use case 4 packets
       instead.
     - search ``merged_valleys_lost`` (the lost use case 4 packets, each
       checked to differ from its k = 1 result, the model's answer as
       expected value)
   * - One source at (85.0, 123.4) in a smoothing job. Its coarse minimum
       is (84, 123), so k = 4 and zoom 1 has rows at 84 and 86. Zoom 1
       ends at (86.0, 123.5), and zoom 2, which reaches 0.6 degree, reports
       (85.4, 123.4), 0.40 degree off. With k = 1 the error is below 0.01
       degree. Every source midway between two rows of the 2 degree lattice
       ends 0.4 degree off, and of 363 single sources from 60 to 90
       degrees, 30 missed 0.25 degree, all with k = 4 and from 74 degrees
       on. The requirements ask for 0.25 degree on one-source fixes (use
       case 1) and give 1 degree only to the two-path population of use
       case 4, while the description calls 1 degree the tolerance of the
       smoothing mode. Nothing in the description keeps one-source packets
       out of a smoothing bank.
     - missed target (one-source fixes of a smoothing bank from 74 degrees)
     - k is above 1 only when D is 2 or more as well as ``smooth`` is set
       (search description, section Zooms, and the bit-true model). Use
       case 4 gives 455 of 500 with the change, as before (``make use-case-4``).
       On 120 use case 1 packets through a smoothing bank, 113 were within
       0.25 degree of smoothing-mode MUSIC before and 118 after, and the
       largest error went from 0.45 to 0.40 degree. A one-source packet
       counted as two sources (4 of the 120) still takes the factor, which
       :doc:`known_issues` lists.
     - model unit test ``test_zoom_one_scale_needs_smoothing_and_two_sources``
       and the D = 1 jobs of the search smoothing cases (``smooth_``), which
       pass with the search RTL
   * - The worst-case table adds 1,801 + 44 + 120 + 294 + 297 + 8 = 2,564
       cycles but leaves out the idle cycle between two windows, 14 cycles
       for the 15 windows of three candidates at their bounds. The hardware
       count includes them (606 zoom cycles), but its total of about 2,521
       leaves about 60 cycles for the suppression, not 120. Taken together
       the bound is 2,578 cycles, 22 inside the 2,600-cycle limit. A count
       through the issue order over every mix of walk counts and window
       sizes (7, 13, 21 and 33 points) for one to three candidates gave at
       most 605 zoom cycles, only with three candidates at both bounds and
       33-point windows, so the factor does not change the bound. No test
       reaches that case.
     - ambiguity (cycle budget, 22 cycles of margin)
     - The table now holds the 14 idle cycles and 120 cycles for the
       suppression, and its total of 2,578 cycles is 22 inside the
       2,600-cycle limit. The hardware count of the zoom part is given as
       the 605 cycles of the table. A directed job that drives three
       candidates to both bounds would measure the limit itself.
     - not reached by a test (``walk_worst_smooth`` reaches 547 of the 591
       zoom points), listed in :doc:`known_issues`
   * - The description measures el from the zenith (el 0 is the zenith and
       900 the horizon) but calls it elevation, and the section on the
       choice of the rule speaks of peaks above 75 degrees of elevation for
       peaks near the horizon. A reader who takes elevation up from the
       horizon, as is usual, reads the factor table upside down and scales
       the windows near the zenith.
     - ambiguity
     - The coarse grid section defines el as the angle from the zenith, and
       every use of above or below a number of degrees in the search
       description and the elevation lines of :doc:`known_issues` is written
       as a distance from the zenith or as el.
     - document change, no test
   * - k depends on "the job's smooth bit". One designer takes it from the
       payload, which the smoothing section describes as having ``smooth``
       set, and another from the bank table, whose port row lists only
       ``el_steps``. Both give the same bit while the bank cannot be
       loaded, so no result differs, but the two builds have different
       inputs.
     - ambiguity (no result change)
     - The ports table, the Zooms section and the hardware section name the
       ``smooth`` bit of the payload on ``order_search_sub``, which the model
       reads, and the ports table marks the bank's bit as unused.
     - document change. No test can tell the two bits apart, because they
       are equal in every job

The other named cases were checked and found sound. At the zenith k is 1 for
the zenith candidate and for rows 1 to 19, and the lowest row of a scaled
window is at 49.5 degrees (E = 20, v = 1 degree, two walks down), so the
reflection across the zenith never meets a scaled step. Sources at 0.3, 2.0
and 4.5 degrees gave the same results with and without the factor. Near the
horizon at E = 30 every scaled window reaches 90 degrees except those started
on rows 25 and 27, whose clamped centre stays at 83 and tops out at 89, as the
description states, and with a smaller field of view the top row stays at most
1.5 degrees below L. Every shift is a whole number of steps v, so the skipped
positions of a re-centred window are exactly points of the window before it.
The factor touches no azimuth, so across azimuth 0/360 the window azimuths
still stay within -1.5 to 361.4 degrees before ``norm``, and sources at
359.83, 0.17 and 359.99 degrees near the horizon wrapped correctly (with the
0.4 degree error of the second row). D = 0 is unchanged, D = 1 changes only
through the second row, and of 400 draws of three coherent paths at least 20
degrees apart the rule found all three in 349 against 340 with k = 1, and it
lost one that k = 1 found, a path at 86.1 degrees reported 1.3 degrees off.
Three candidates walking to both bounds take at most 2,578 cycles (third row).
Search's share of the 14,000-cycle latency is its 2,600-cycle limit, which the
factor leaves as it is. The top-level budget was not recomputed, because the
search description does not carry it. The counts of the zoom rule tables
(passes, recovered and lost, and the causes of the misses) are consistent with
each other.

Review of the dual-polarized array amendment
--------------------------------------------

The amended plan (dual-polarized arrays) was read by one reviewer who had only
the requirements and the plan. The reviewer also checked the offset estimator
with a floating-point Monte Carlo set beside the study of the drift unit
specification. The covering runs below are those of :doc:`verification`
(section Dual-polarized arrays). Each row names the runs that were made and
their results, and a run that was not made is named as such.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The reference antenna is element 0 at polarization 0, and the source
       is purely polarization 1 at 30 dB. The reference samples are noise,
       and 94% of the packets fail the coherence check. For a polarization
       uniform on the Poincare sphere the reference port's share of the
       power is uniform on 0 to 1, and over 10 to 30 dB about 3.3% of the
       packets fail the check and 1.3% take a wrong whole turn, more than
       the 2% that a 98% target leaves.
     - missed target
     - The interface specification (section Dual-polarized banks) states the
       limit and advises wiring the reference index to the feed that matches
       the tags' usual polarization. The dual accuracy target counts error
       records as misses and applies to packets whose reference port
       receives at least a quarter of the source power. The other packets
       are counted and their figure is printed beside it.
     - top case ``dual_pure_pol1`` passes: with the reference port on
       polarization 0, the four packets of pure polarization 1 give
       ``ST_ERR_COHERE``, and with the reference moved to polarization 1 six
       packets of pure polarization 1 solve. ``dual_orthogonal_ref`` passes
       with four ``ST_ERR_COHERE`` records, after which each tag restarts or
       merges as the model does. Drift case ``dual_cohere`` passes. ``make
       use-case-dual ORDER=blocks`` puts 86.47% of the counted packets
       within 0.25 degree and misses the target. Bit-true in the balanced
       order of the interface specification, 98.86% of the 1,493 counted
       packets of 2,000 are within 0.25 degree (``make use-case-dual``),
       which meets the target (:doc:`known_issues`).
       The drift study gives 0.19 to
       0.73% coherence errors and wrong turns inside the bands for the
       counted packets and 15.7 to 19.6% for the others (drift unit
       specification, section Dual use case)
   * - 1 us slots in a dual bank with the reference port at p0 = 29, where
       Lb/Ls is near 1 and neighbouring turns look alike. For p0 from 27 to
       31, 15 to 35% of the packets take a wrong turn at 10 dB. With 2 us
       slots no p0 does better than about 3.5% wrong at 10 dB, and p0 = 0
       gives 43%. The release 1.0 advice to switch the reference antenna
       early no longer holds.
     - missed target (depends on the switching order)
     - The drift unit specification derives the whole-turn weights again,
       with the noise of the pair sum, and publishes from its floating-point
       study the working bands of p0 for each mode and slot length. The
       record's ``REF_OUTSIDE`` marks a packet outside them, and the
       switching order of the dual accuracy run lies inside a band.
     - the working-band table of the drift unit specification (section
       Working bands), from ``offset_study.py --part bands``. Drift case
       ``band_edges`` passes with every ``ref_outside`` equal to the model's,
       and top case ``dual_band_edges`` passes with ``REF_OUTSIDE`` in 11 of
       21 records, each as the table gives it. ``make use-case-dual`` with 2
       us slots was not run
   * - A single bank with N_sw = 74. Release 1.0 sums 48 pairs, and a rule
       over every n + 16 < N_sw sums 58, so the step and the angles of nearly
       every packet change and the release 1.0 vectors fail. Also, an
       8,448-byte load of a release 1.0 image reads 4 KB past its end.
     - compatibility (release 1.0 records and images)
     - Pairs reach into the trailing sweep only in packets of exactly one
       whole sweep, so single-bank packets of two or more snapshots keep
       their release 1.0 records. Single-bank packets of one snapshot gain
       the refinement, and their records change. The loader reads the
       polarization 1 table only when the control word, which returns first,
       has ``DUAL`` set. ``VERSION`` is 0x0001_0001.
     - every release 1.0 drift and top case passes with its stimulus
       unchanged, against expected values of the release 1.1 model. Top case
       ``single_image_release10`` passes: the loader reads 544 beats, and
       the 8 records of two or more snapshots equal the stored records of the
       release 1.0 model apart from ``REF_OUTSIDE``, while all 4
       one-snapshot records change. The model's self-test finds the release
       1.0 and 1.1 drift models equal on every single-bank job of two or more
       snapshots (60 vector jobs and 216 random packets). Drift case
       ``trailing_pairs_single`` and control-plane case ``single_image_load``
       pass. :doc:`known_issues` lists the ``REF_OUTSIDE`` bit that single
       banks now set
   * - The plan asked for MUSIC on the same dual covariance, which could mean
       the engine's own covariance. That reference would share drift's
       offset errors and hide them.
     - ambiguity (accuracy figure)
     - The reference MUSIC of the dual run de-rotates with the true carrier
       offset and calibrates exactly, as in use case 1.
     - the reference of ``make use-case-dual``, as built in
       ``dv/accuracy/use_case_dual.py``, against which the runs above are
       scored
   * - The plan said that two polarizations decorrelate coherent paths. Two
       coherent paths of Jones vectors h1 and h2 keep a correlation of
       abs(h1^H h2) after the sum, 0.71 for paths 90 degrees apart on the
       Poincare sphere and 1 for paths of one polarization.
     - misleading claim
     - The plan and the interface specification call the decorrelation
       partial, and ``SMOOTH`` stays the multipath mode in a dual bank.
     - top case ``dual_coherent_smooth`` passes, with every source count
       and ranked peak equal to the model's in 8 packets of two coherent
       paths, of polarizations 90 degrees apart or equal. It checks the
       records against the model and does not measure the decorrelation

The reviewer checked these and found them to hold: the rank one of the summed
covariance for any Jones vector, cov at one beat a cycle over 30,000 random
port orders with four snapshot buffers, the calibration index, the image
size, N_SNAP, N_eff and T with ``SMOOTH`` and ``DUAL``, the widths of the pair
sums, the shortest dual CTEs and the latency.

The top case ``dual_short_burst`` found the latency claim of the plan, that
the limit holds for any arrival pattern with a full table, false for bursts
of the shortest packets (14,054 cycles), and the grant rule of the interface
specification (section Flow control and the grant) fixes it (11,153 cycles).

Review of the per-tag tracking amendment
----------------------------------------

One reviewer read the requirements and the amended plan, and simulated the
filter and a 4x4 MUSIC model in floating point.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The ring is full in stall mode, and job 7 has updated slot 13's track
       and waits in wr's FIFO. An abort turns it into an ABORTED record. A
       model that leaves the store untouched for aborted jobs disagrees with
       the RTL about the tag's next record, and 50 cycles earlier the two
       would agree.
     - wrong result, timing-dependent
     - An abort clears the track valid bit of the slot of every aborted job
       whose context lookup was made, whether or not it had reached track.
       The model replays the clears from the ``CTX_LOOKUP`` bits of the
       ABORTED records.
     - track unit cases ``abort_before``, ``abort_inside`` and
       ``abort_after``, each followed by the tag's next record; top case
       ``track_abort``
   * - CTE bursts 600 us apart every 100 ms at 20 dB. A 0.3 degree residual
       over 600 us predicts 2.65 degrees of motion 100 ms later, the peak
       falls outside the gate and the track coasts away, 7.5 degrees RMS
       against 0.2 degree peaks. dt = 0 has no reciprocal.
     - wrong result
     - The rate is updated only across a gap of at least ``TRACK_DT_MIN``
       and never at dt = 0, the rate saturates, and the prediction horizon
       is capped at ``TRACK_HORIZON``.
     - ``make track-walk-pairs``; track unit cases ``dt_zero``,
       ``dt_min_edge``, ``dt_huge``, ``horizon_cap`` and
       ``rate_saturation``
   * - Tag A leaves slot 49 and returns 2^32 + 40,000 us later with no
       commit. The context store restarts it in slot 49, and track sees the
       same address and epoch with dt = 40,000 us and predicts from a
       71-minute-old state.
     - wrong result
     - A track not written for 2^31 us is invalidated by a sweep like the
       context store's, and the epoch wrap invalidates every track of epoch
       0.
     - track unit cases ``stamp_wrap_return``, ``idle_sweep`` and
       ``epoch_wrap``
   * - AGE_LIMIT 1 s and FORGET_SHIFT 3 average about seven 100 ms packets
       while the tag moves 3.4 degrees a packet under the zenith. Peak 0
       errs by 8 degrees median, so no filter meets 2 degrees.
     - missed target
     - The walking target runs with ``AGE_LIMIT`` below the packet interval,
       and the interface specification (section Angle tracking, Moving tags)
       tells the user to track a moving tag that way.
     - ``make track-walk``, which prints its settings
   * - A coasting track at el 80 degrees moving outward predicts el 96.7
       degrees, outside the 0 to 900 field. Vectoring returns K * rho, which
       puts el up to 14 degrees off unless compensated.
     - wrong result
     - w is clamped at zero before the vectoring, and w is multiplied by K
       so that both inputs of the elevation vectoring carry the gain.
     - track unit cases ``horizon_coast`` and ``mid_elevations``, against
       the model

The reviewer checked these and found them to hold: the order of slot
assignment and track updates across evictions and a returning tag, drop mode
and write retries updating a track once, the parameters captured at the
grant, the latency of 13,602 plus 100 cycles, and the store word and its one
port.

Review of release 1.2
---------------------

One reviewer read the requirements, the specification and the release, and
ran cases through the bit-true model, the RTL and the flow scripts.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A still tag at 60 degrees elevation and 40 dB is settled by eight
       packets on channel 0 and then takes one on channel 39. The merged
       matrix carries a second eigenvalue about 29 dB below the first, MDL
       counts two sources at the merged count, and peak 0 of the record is
       up to 3.9 degrees off. Double-precision MDL of the same merge counts
       two as well.
     - wrong result
     - Each context keeps the lowest and highest channel scale it holds
       (``smin`` and ``smax``), and order limits the count by the eigenvalue
       that their range can add, with the gain in the register
       ``SPREAD_GAIN`` (order unit specification, section Source count). The
       merged scale still steers the search.
     - top ``spread_settled_hop``, ``spread_alternating`` and
       ``spread_random_hops`` against the model, which also checks
       ``N_SRC`` 1 and peak 0 within 0.25 degree; top
       ``spread_gain_register`` and ``spread_gain_at_grant``; ctx cases
       ``spread_abort``, ``spread_wrap``, ``spread_age_out``,
       ``spread_evict`` and ``spread_forwarding``; order unit cases
       ``spread_limit`` and ``spread_edges``; model self-test
       ``test_spread.py``
   * - ``BANK_STATUS`` read in the cycle after the loader's last edge
       returns ``LOAD_BUSY`` 0 with the bank still LOADING, because the
       loader clears its busy flag one edge before cfg moves the bank state.
     - wrong status
     - ``LOAD_BUSY`` reads busy, done or fail of the loader, so it falls at
       the edge at which the bank leaves LOADING, and a load start is
       refused on the same term.
     - top ``load_busy_edges``; ctrl ``commit_refused``; checker
       ``a_load_busy_reported``, also proved in ``formal/ctrl``
   * - ``sdw_jac8_top`` held in reset takes all five beats of a matrix,
       because the skid buffer's input ready is the inverse of a flop that
       reset clears.
     - lost transfer
     - The input ready of ``sdw_skid`` and ``sdw_fifo`` is a flop of its
       own, low in reset and until the first edge after the release.
     - jac8 ``layout_reset``; checkers ``sdw_skid_chk`` and
       ``sdw_fifo_chk``
   * - The false path from ``rst_n`` covers every block laid out alone,
       where ``rst_n`` drives the clears directly, and the synthesis and
       joined timing turn recovery and removal off. The release into about
       5,680 reset flops is timed in no run.
     - untimed path
     - The false path ends at the synchronizer of ``sdw_top``. A block's
       ``rst_n`` is timed with its input delays, and the routed timing and
       the synthesis runs check recovery and removal. The joined timing of
       ``sdw_top`` leaves them off, with its reason in the script.
     - ``make pnr`` (``syn/pnr_report.py`` fails a negative or missing
       recovery or removal check); ``make synth``
   * - ``make synth`` ends with "every unit passed" and exit status 0 with a
       negative slack, because no step tests the sign of the slack.
     - unchecked target
     - A unit run or the joined timing with a negative or unreadable worst
       slack fails ``make synth``.
     - ``make synth``
