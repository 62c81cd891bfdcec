# Sundowner-AOA

Sundowner-AOA is an angle-of-arrival engine for Bluetooth LE locators. It takes
the IQ samples of a 16-element 4x4 rectangular array, builds each packet's
covariance, averages it per tag over 256 tags, makes it real with the unitary
transform, solves it with a Brent-Luk Jacobi array, counts the sources by MDL
and searches azimuth and elevation. Every packet gives one 64-byte record in a
ring in system memory. The design is SystemVerilog on one 400 MHz clock, with
ASAP7 as the reference flow. This is release 1.2. Release 1.1 added dual-polarized arrays and
the offset refinement over the trailing sweep to release 1.0, and release
1.2 adds per-tag angle tracking (the unit sdw_track between search and wr,
reported in record beat 7). Main also holds repairs made after release 1.2:
a source count that discounts the spread of the channel scales a context
holds (`SPREAD_GAIN`), `LOAD_BUSY` held until the bank leaves LOADING, input
readies low in reset, and the release of reset timed in synthesis and
layout. Every block they touched was laid out and synthesized again, and
the new netlists pass the gate-level checks below. No feature was added, so
main carries no new release name. Misses and unfinished runs are listed in
Known issues.

```
 IQ (AXI4-Stream)
   |
 ingest -> drift -> cov -> rvt -> ctx -> jac -> order -> search -> track -> wr -> AXI4 writes (ring)
   |         |                     |               steer --'      |        |
   |      calibration            SRAM                            SRAM      |
   v                                                                       v
 sched (four-entry job table, in-order retirement) <-----------------------'
 APB4 -> cfg (registers, banks A and B, table loader) -> AXI4 reads, irq
```

## Features

- AXI4-Stream IQ input behind a registered two-beat port stage (no
  combinational path to `s_axis_tready` or `pready`), with header parse,
  antenna-switching map, snapshot checks and malformed-packet records.
- Carrier-offset removal: CORDIC estimate from the reference period, refined
  from the samples of a port at the same position of consecutive sweeps (into
  the trailing partial sweep in packets of one whole sweep), then
  per-channel, per-port calibration. The record flags a reference port
  outside the working bands of its mode.
- Dual-polarized arrays, selected per bank: two feeds on each of the 16
  elements, reached as 32 ports, sweeps of 32 beats in any port order, two
  snapshots a sweep accumulated into one covariance, and a second calibration
  table read only for a dual image, so a release 1.0 image still loads.
- Covariance by sixteen complex MACs with block-floating normalization, and
  the multiplier-free unitary transform with forward-backward averaging.
- Spatial smoothing over the four 3x3 subarrays, selected per bank, for
  coherent paths of one tag's tone: the nine-element real transform, source
  count and steering vectors.
- Per-tag context store: 256 contexts in 64 sets of 4 ways, forgetting-factor
  merge, same-tag forwarding, LRU eviction whose choice depends only on the
  order of lookups, ageing, epoch restart, and a merged wavelength scale
  across channel hops with a source count that discounts the eigenvalue
  that the spread of the context's channels adds (`SPREAD_GAIN`).
- Brent-Luk Jacobi array of sign-broadcasting CORDIC PEs (8 diagonal, 28
  off-diagonal, 64 vector PEs), 4 to 8 sweeps, fixed shift schedule.
- MDL or threshold source count, up to three sources, and a coarse 3-degree
  search over the three lowest minima, each refined by 7x7 zoom windows at
  0.5 and 0.1 degree that re-centre on a border best point, ranked with a
  5-degree minimum separation. In smoothing jobs of two or more sources the
  first zoom takes a coarser elevation step toward the horizon.
- Two configuration banks loaded over AXI4 and committed as epochs between
  packets, drain and abort, and a ring writer with stall or drop modes.
- A grant rule that holds a new packet while two jobs wait for the Jacobi
  array, so the 14,000-cycle latency holds for any arrival pattern.
- Per-tag angle tracking: one track per context slot in one SRAM macro, an
  alpha-beta filter on unit direction vectors (azimuth wrap and zenith need
  no special case), association of the peak nearest the prediction within a
  gate, coasting and restart after a miss limit, the rate learnt only across
  gaps of at least `TRACK_DT_MIN`, a capped horizon, and tracks cleared by
  aborts, the epoch wrap and an idle sweep so that a record's track fields
  never depend on timing. One iterative CORDIC and one multiplier serve a
  record in at most 233 cycles.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `sdw.f` (full design), `sdw_jac8.f` (Jacobi array at N = 8), `sdw_check.f` (bound checkers and cover checkers) |
| `dv/` | bit-true model (`dv/model`), unit testbenches (`dv/unit`) and their shared vector-file readers (`dv/common`), top-level testbench (`dv/tb`), mutants, accuracy scripts, test runner and coverage report |
| `doc/` | specification: `interface.rst` (ports and registers), `units.rst`, `microarchitecture.rst`, verification, design review, known issues |
| `formal/` | SymbiYosys proofs and the context store's Murphi models |
| `scripts/` | CI driver (`ci.py`) and the generator of the sine table |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/sdw_regs.h` | register header for software |

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs these targets side by side (`scripts/ci.py`), each on its share of
the cores that `JOBS` gives (all of them by default), and then prints the
output of every target, a table of their times and a last line
`N passed, N failed`, which counts every test case and coverage check and
every other target as one:

| Target | Checks | Cores |
| --- | --- | --- |
| `make coverage` | every case of `dv/tests.list` with line, branch and cover-point coverage (this is CI's test run), then 90% of lines and branches and every cover point | half |
| `make mutants` | the mutant table of `dv/mutants` (deliberate test bugs, each planted in a copy) and the equivalence proofs of its waived rows | three eighths |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net | one |
| `make formal` | the SymbiYosys proofs of `formal/proofs.list` | one |
| `make use-case-1-ci` | 40 use case 1 packets through the RTL, scored against MUSIC, on the coverage run's top-level testbench | one |
| `make test-model` | the model's self-tests | one |
| `make lint` | Verilator `-Wall` and slang on each shipped build, and slang on the design with every bound checker and implicit nets off | one |

A target waits until its cores are free, so no more than `JOBS` processes
run at once. `make test` runs the model's self-tests and every case without
coverage. A case listed in `dv/known_failures.list`, or a cover point listed
in `dv/coverage_shortfalls.list`, runs and is reported but does not fail the
run. Each is also listed in Known issues.

Targets outside CI: `make use-case-1`, `make use-case-1-rtl`,
`make use-case-4`, `make use-case-4-rtl`, `make use-case-dual`,
`make use-case-dual-rtl` and `make use-case-hop` (accuracy; `use-case-dual`
takes `ORDER`, `SLOT` and `REF_POSITION`), `make track-stationary`, `make track-walk` and
`make track-walk-pairs` (tracking accuracy in the bit-true model),
`make use-case-3`
(2,000 packets of 256 tags through the RTL), `make epoch-wrap` (65,536
commits through the RTL and a wrap of the epoch with jobs in flight, about
60 million cycles; `TRACK=1` runs it with tracking on), `make stress SEEDS=N` (N randomized top-level runs
that mix traffic, malformed packets, commits, aborts, resets, drop mode,
error responses and backpressure, two at a time; `TRACK=1` runs the tracked session of each seed, with moving
tags and random tracking registers), `make model` (Murphi models), `make synth` and
`make pnr` (OpenROAD flow), and `make gls` (gate-level checks of the
netlists of `make synth`: `make gls-reset` and `make gls-top`, described
under Gate level in Verification) and `make gls-units` (unit netlists
inside the RTL).

The tools are those of the machine: Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, rumur and the OpenROAD flow scripts in `$FLOW_HOME`.
Python needs NumPy, SciPy and pytest, which `.ci/run` installs.

## Measured results

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| Latency, last IQ beat to record write response, one packet | 5,580 cycles | 14,000 | `make coverage` (top single_packet) |
| Latency, four packets back to back from idle | 11,010 cycles max (13,602 in release 1.0, before the grant rule) | 14,000 | `make coverage` (top four_back_to_back) |
| Latency, steady stream of 12 packets with repeated tags | 11,046 cycles max | 14,000 | `make coverage` (top steady_stream) |
| Latency, bursts of four of the shortest dual packets from idle in a smoothing bank at 8 sweeps and the full field of view | 11,153 cycles max (14,054 before the grant rule). The interface specification bounds any arrival pattern at about 11,560 | 14,000 | `make coverage` (top dual_short_burst) |
| Latency, one dual packet of 160 us | 5,583 cycles | 14,000 | `make coverage` (top dual_single_packet) |
| Latency with tracking on: four packets back to back from idle at 8 sweeps, a walk of 20 packets, and 43 records of a few tags that update, coast and restart | 11,125, 11,192 and 11,205 cycles max | 14,000 | `make coverage` (top track_latency, track_walk_rtl, track_basic) |
| Track unit, cycles from a record's entry into work to its exit while wr is ready | 233 at most for a record on the update path (three peaks, rate update), 3 for any other, over the 27 unit cases; the track proof bounds the update path at 231 counted cycles | 400 and 4 | `make coverage` (track cases), `make formal` (track.sby) |
| Use case 3, 2,000 packets of 256 tags back to back, one-record ring freed every 3,000 cycles, memory ready 40% of the time | every record and all 2,000 context write-backs equal to the model, solve interval 3,007 cycles mean, latency 11,986 cycles max, no record lost, as in release 1.1 (16.3 minutes) | one solve per 8,000 cycles, 14,000 | `make use-case-3` |
| Use case 3 traffic, 96 packets of 256 tags, with tracking on and off on the same RTL and seed | every record equal to the model, solve interval 2,991 cycles mean with tracking and 2,992 without, latency 11,978 and 11,969 cycles max | one solve per 8,000 cycles, 14,000 | `make coverage` (top track_use_case_3, use_case_3) |
| Still tags whose contexts merge packets of hopping channels, bit-true model: settled on channel 0 then one packet on channel 39 (24 tags, 40 dB), channels 0 and 39 alternating at `FORGET_SHIFT` 1, 2 and 3 (48 tags, 30 dB), 12 random data channels (16 tags, 25 to 35 dB) | `N_SRC` 1 and peak 0 within 0.25 degree of the truth in every merged record checked (24, 336 and 144 records), worst 0.037, 0.148 and 0.109 degree | `N_SRC` 1, 0.25 degree | `make use-case-hop` |
| Two equal sources 25 degrees apart at 20 dB on 40 tags that hop over 12 random data channels (smoothing bank), against the same packets on one channel, bit-true model | 330 of 346 merged records count two sources both ways, both sources within 1 degree in 299 hopping and 309 on one channel | none, measured | `make use-case-hop` |
| The same still-tag scenes through the RTL, three tags each | every record and context write-back equal to the model, `N_SRC` 1 and peak 0 within 0.25 degree in every merged record (worst 0.039, 0.084 and 0.128 degree) | every record equal | `make coverage` (top spread_settled_hop, spread_alternating, spread_random_hops) |
| The spread limit at its edges: `SPREAD_GAIN` 0, 1, 0x8000 and 0xFFFF, eigenvalues exactly at the floor and one LSB either side, the floor from the smallest eigenvalue, the widest spread, hopping tags in smoothing, dual and threshold-mode banks, and the scale range restarted by a commit and an age-out | every record, context write-back and order result equal to the model, and each case's own check that the limit changes the count where it aims | every record equal | `make coverage` (top spread_gain_edges, spread_smooth_dual, spread_threshold_mode, spread_reset_after_restart, order spread_edges) |
| Tracking, stationary tag at 10 dB, 200 packets, AGE_LIMIT 0, bit-true model | RMS error along the sphere from the 20th packet 0.172 degree for the track against 0.698 for peak 0, ratio 0.247 (seeds `still_tag_b` and `still_tag_c`: 0.096 and 0.031) | ratio 0.5 or less | `make track-stationary` |
| Tracking, tag 2.5 m below the array walking 1.5 m/s under the zenith and across azimuth 0, a packet every 100 ms at 20 dB, AGE_LIMIT 500 us, ALPHA 128, BETA 48, gate 0x2000, bit-true model | 52 of 52 packets from the 10th within 2 degrees (worst 0.582 degree), largest step of the track 3.528 degrees at the zenith against 3.433 for the truth | 95% within 2 degrees, no jump | `make track-walk` |
| The same walk with packets in pairs 600 us apart, TRACK_DT_MIN 10 ms | 113 of 113 within 2 degrees (worst 0.649 degree), largest step 3.262 degrees against 3.412 for the truth | 95% within 2 degrees, no jump | `make track-walk-pairs` |
| Tracking through the RTL: 20 packets of the walk, aborts before, inside and after track, eviction, commits with jobs in flight, drop mode, a write error, three stress sessions and two with moving tags, an epoch wrap with two jobs of epoch 0xFFFF in flight, every tracking register at its edges, tracking registers and `ENABLE` rewritten with jobs in flight, smoothing, batched and dual banks, the zenith, azimuth 0 and the horizon, 260 updates, resets and aborts of four tracked jobs | every record, track fields included, equal to the model | every record equal | `make coverage` (top track_* cases), `make epoch-wrap TRACK=1` |
| Jacobi job at 16 elements and 8 sweeps, which sets the solve rate | 2,917 cycles | 2,920 budget, one solve per 8,000 | `make ci` (jac cases) |
| Search, longest job of the unit cases (three candidates, full field of view, re-centred windows) | 2,477 cycles in `walk_worst_smooth` (547 zoom points), every candidate at both re-centring bounds. The specification counts 2,578 for the worst case of 591 zoom points | 2,600, the search specification's share of the 14,000-cycle latency | `make ci` (search cases) |
| Use case 1, bit-true model, 2,000 single-source 160 us CTEs at 10 to 30 dB, one port order a packet repeated in every sweep | 98.05% (1,961) within 0.25 degree of MUSIC, whose truth is the lowest local minimum of its spectrum, measured in release 1.0 and not run again: its packets of four snapshots take the path that the current design keeps bit for bit. MUSIC itself within 1 degree of the true direction in 1,728 (for information) | 98% | `make use-case-1` |
| Use case 1 through the RTL, 2,000 packets | every record equal to the model, latency 11,119 cycles max on the release 1.2 RTL (built before cov's ready took drift's valid, a change that moves no transfer). The score was not taken again (98.05% in release 1.0 on the same packets) | 98%, 14,000 | `make use-case-1-rtl COUNT=2000` |
| Use case 1 with mixed CTE lengths (1 to 4 snapshots), 300 packets, bit-true model | 91.67% (275), missed. Packets of one snapshot now refine the offset with the trailing pairs (59.0% in release 1.0, with the older MUSIC truth) | 98% | `make use-case-1 CTE=mixed COUNT=300 SEED_NAME=mixed_length_walk` (see known issues) |
| Use case 2 through the RTL, 50 commits at random moments under traffic, plain, smoothing and dual banks | every record equal to the model under its epoch, on two seeds, a smoothing variant and two seeds that alternate single and dual banks, where each first packet of a tag after a commit restarts its context | every record equal | `make ci` (top epoch_commits, epoch_commits_smooth, epoch_commits_dual) |
| Randomized stress, 200 seeds of about 100 packets mixing single and dual banks in three port orders, malformed packets, commits, failed loads, aborts, resets, drain, drop mode, write error responses, parameter writes placed against grants, rings of 1 to 1,024 records and ring, memory and IQ backpressure, with every interrupt source enabled | release 1.1: all 200 passed: 18,163 records (9,441 of dual banks) and 7,224 context write-backs equal to the model, 335 records dropped, every interrupt count as expected, 272,937 register probe reads, no hang. 11,177 records timed at 11,151 cycles at most (records waiting on a full ring in stall mode or a write error, and packets under three beats, are not timed) | every record equal, no hang, latency 14,000 | `make stress SEEDS=200` |
| Randomized stress with tracking on the release 1.2 RTL, 40 seeds with random tracking registers rewritten against grants, a slowly moving direction for each tag with outliers and jumps, and runs of good packets of a few tags | all 40 passed: 6,098 records equal to the model, track fields included, 63 dropped. Of 2,688 `OK` records, 432 started a track, 1,199 updated one, 157 coasted and 681 restarted one (after misses, resets, commits, aborts, timeouts and evictions), and 219 had tracking disabled. 4,014 timed at 10,941 cycles at most | every record equal, no hang, latency 14,000 | `make stress SEEDS=40 TRACK=1` |
| Randomized stress on the release 1.2 RTL (tracking off), the first 40 of those seeds | all 40 passed: 3,647 records equal to the model, 53 dropped, 2,331 timed at 10,893 cycles at most. The 200-seed run was not repeated | every record equal, no hang, latency 14,000 | `make stress SEEDS=40` |
| Randomized stress with hopping channel scales, 20 plain and 10 tracked seeds: a scale table (f0 + 2c) / fref drawn per bank, packets on random channels, tags of one or two sources, `SPREAD_GAIN` (0, reset, random, 0xFFFF) rewritten like the parameters and in flight | all 30 passed: 1,821 and 1,497 records equal to the model, 25 and 17 dropped. The spread limit lowered the count of 35 of 505 and 107 of 684 `OK` records (3 and 5 of them at the reset `SPREAD_GAIN`). 1,140 and 933 timed at 10,833 and 10,936 cycles at most | every record equal, no hang, latency 14,000 | `make stress SEEDS=20 HOP=1`, `make stress SEEDS=10 HOP=1 TRACK=1` |
| Epoch wrap from 0xFFFF to 0 (the 65,536th commit) with two jobs of epoch 0xFFFF in flight | both merged under 0xFFFF, the next jobs restarted under epoch 0, every record equal to the model; with tracking on, the two jobs of 0xFFFF updated their tracks and the epoch 0 packets started new ones (32.9 minutes with tracking, on the final release 1.2 RTL) | the interface specification's wrap order | `make epoch-wrap`, `make epoch-wrap TRACK=1` |
| Use case 4, two equal coherent paths 25 degrees apart at 20 dB, smoothing mode, 500 packets, bit-true model | 91.0% (455) with both paths within 1 degree of MUSIC (release 1.0 run; single-bank packets of four snapshots take the unchanged path) | 90% | `make use-case-4` |
| Use case 4 through the RTL, the same 500 packets | every source count and ranked peak equal to the model, 91.0% (455) within 1 degree on the RTL before the grant rule, latency 11,160 cycles max on the release 1.2 RTL (built before the same change in cov), where every source count and ranked peak again equals the model (score not taken again there) | 90%, bit-exact, 14,000 | `make use-case-4-rtl` |
| Dual-polarized arrays, bit-true model: 2,000 packets of one source of random polarization uniform on the Poincare sphere, 10 to 30 dB, 160 us CTEs with 1 us slots, per-port errors that the calibration removes, the balanced sweep order of the interface specification, reference port at position 5 | 98.86% (1,476 of 1,493) within 0.25 degree of MUSIC over the packets whose reference port receives a quarter of the power or more, error records counted as misses (one ST_ERR_COHERE); 80.67% of the other 507. The balanced order was chosen after the element-block run below missed (known issues) | 98% of 2,000 | `make use-case-dual` |
| The same, 2,000 packets with the elements of each feed in raster order (element blocks) | 86.47% (1,291 of 1,493), missed; 77.12% of the other 507. The residual offset step becomes a direction tilt in this order (known issues) | 98% | `make use-case-dual ORDER=blocks` |
| The same model run outside the working bands, 200 packets each: 2 us slots; the reference port at position 13 and at 29 with 1 us slots | 98.14% (158 of 161), 90.06% (145 of 161) and 89.73% (131 of 146) of the counted packets within 0.25 degree of MUSIC, `REF_OUTSIDE` in every record | none, measured and listed | `make use-case-dual SLOT=2 COUNT=200`, `make use-case-dual REF_POSITION=13 COUNT=200`, `make use-case-dual REF_POSITION=29 COUNT=200` |
| Dual-polarized arrays through the RTL, the 2,000 element-block packets | every record equal to the model, DUAL set in every record, latency 11,131 cycles max (release 1.1; not run again with the track unit) | every record equal, 14,000 | `make use-case-dual-rtl ORDER=blocks` |
| IQ port, four packets of CTE length 20 back to back from idle with `s_axis_tvalid` always high | 167 and 69 cycles refused inside packets 2 and 3 (drift hold), and packets 3 and 4 wait 98 and 2,763 cycles for their grants under the grant rule | refusals inside a packet only in the drift hold of the interface specification, at most 200 cycles in a packet that starts within 180 cycles of the last beat before it | `make ci` (top iq_throughput) |
| Dual port orders (element blocks, alternating feeds, a new random permutation every sweep), four-packet bursts then 12 packets 3,000 cycles apart | bursts refused 150 to 232 cycles inside the drift hold, no beat refused in the spaced streams. Angles not judged (an order that changes every sweep loses accuracy, known issues) | as the row above | `make ci` (top dual_map_blocks, dual_map_alternate, dual_map_random) |
| Coverage of `rtl/` over the 369 cases of `dv/tests.list` | lines 96.6% (1,885 of 1,952), branches 96.0% (1,977 of 2,060), all 105 cover points of the checkers hit, the lowering of a count by the spread limit included | 90%, 90%, every point | `make coverage` (in `.ci/run`) |
| Mutant table, 67 one-line faults across the units and the common buffers (deliberate test bugs, each planted in a copy), 13 of them drawn with shuf on the lines that the dual-polarized arrays and the grant rule added, 13 on the lines that tracking added and 11 on the lines changed since release 1.2 | 60 killed, 7 waived, each with a passing equivalence proof (M20 and M65 by eqy, M09, M13 and M26 by SymbiYosys property proofs from reset, M39 and M58 by SymbiYosys miters), none waived without a proof, five waivers over the limit as the requirements word it (see known issues) | every fault killed, at most two waived | `make mutants` (in `.ci/run`) |
| Proofs: read-modify-write order of the context store at matrix sizes 4 and 16 (unbounded, k-induction with helper invariants), its pinning and abort rules (unbounded, PDR), one record per packet, one epoch per job, ring pointers and the grant rule (unbounded, k-induction with helper invariants), Jacobi completion (unbounded), the track unit's record stream (one output per result, in order, none after an abort, one store read-modify-write at a time, the 400- and 4-cycle limits; unbounded, k-induction with 24 helper invariants, the filter's values cut), and covers of the events of each property | every property proved, every cover reached, the third same-tag merge of the context store at step 94 and a track update at step 82 | each property proved at a stated depth, every cover reached | `make formal` |
| Context store ordering models (Murphi, one set of two ways and three tags, two threads) | no violation and every cover hit, 2.7 million states in 110 to 121 s (job level), 2.7 million in 52 to 64 s (pipeline), 3.6 million in 84 to 90 s (pipeline with the ordered epoch wrap), run on release 1.0 and not again, since the context store did not change | each model within five minutes | `make model` |
| CI on 8 cores, fresh clone, empty HOME, 369 cases and 67 mutant rows, with a gate-level run beside it | 9.2 minutes, 482 passed, 0 failed (coverage 9.2, mutants 5.3, formal 4.7 minutes) | under 30 minutes | `make ci` (by `.ci/run`) |
| CI on 2 cores of the 8-core host (`taskset`), fresh clone, empty HOME, 359 cases and 56 mutant rows, with a layout, a synthesis run and other work on the other cores | 31.1 minutes, 472 passed, 0 failed (coverage on one core 31.1, mutants 10.6, formal 4.8 minutes). Not measured again with the 10 cases and 11 rows added since (known issues) | under 90 minutes | `make ci` (by `taskset -c 6,7 bash .ci/run`) |
| Unit synthesis at the slow corner (ASAP7 WC, before placement), with tracking | every unit meets 2,500 ps with recovery and removal from `rst_n` timed, least slack 797.9 ps (search), then drift 868.5 ps and order 894.8 ps; track 26,281 cells, 6,267 um^2, slack 1,204.5 ps | 2,500 ps | `make synth` (each unit's run) |
| Full design, hierarchical synthesis with jac at N = 16 (ASAP7 WC, before placement), with tracking | 1,693,403 cells, 252,195 um^2, worst slack 963.3 ps (order), no failing path, every unit passed; recovery and removal are timed in the unit runs and not in the joined timing (36.4 minutes from no netlist, at most 4.9 GB, with layouts beside it) | 2,500 ps | `make synth` |
| Gate-level netlists of the current RTL (`make synth`, 1,693,403 cells joined): every unit netlist and the glue started from an unknown state in Icarus, with known and with unknown payload inputs, then top cases on the joined netlist in Verilator, built unit by unit: single_packet, the three still-tag hopping scenes, `SPREAD_GAIN` written against a grant, the loader status edges and two tracking cases | reset 14 passed, 0 failed (14.2 minutes, at most 3.2 GB); every case passed with its records and context write-backs equal to the model and byte for byte those of the RTL run, at the RTL latencies (single_packet 5,580, spread_settled_hop 11,041, spread_alternating 11,057, spread_random_hops 11,022, spread_gain_at_grant 8,254, track_basic 11,205, track_walk_rtl 11,192 cycles max). The build took 25.8 minutes at most 3.0 GB, and each case 4 to 32 minutes | every record equal to the model, every control output known in each of the 40 cycles after reset | `make gls-reset GLS_JOBS=2`, `make gls-top GLS_JOBS=2`, then `python3 dv/gls/run_gls.py --build build/gls --case <case> --seed-name nominal` for each further case |
| Release 1.2 unit netlists before cov's ready took drift's valid | the cov netlist failed the reset run with unknown payloads (`cov_drift_ready` unknown while no beat was offered), which led to the change; the other units and the glue passed | every control output known after reset | `make gls-reset GLS_JOBS=2` |
| Angle tracking at gate level: the 26 top-level tracking cases of `dv/tests.list` and single_packet with the release 1.2 netlists of ctx, track, sched, cfg and wr (the units that tracking touches) in the RTL of the other units, in Verilator | all 27 passed, every output file byte for byte that of the RTL run of the same case, latencies as in RTL (track_basic 11,203, track_walk_rtl 11,186 cycles max); four of the cases passed again from three other random initial states | every record equal to the model | `make gls-units GLS_UNITS="ctx track sched cfg wr" GLS_CASE="<cases>"`, then `python3 dv/gls/run_gls.py --build <gls-units build> --case <case>` on the same binary |
| Top single_packet with the resynthesized cov netlist (255,871 cells) in the RTL of the other units | the record and the context write-back equal to the model, latency 5,573 cycles as in the RTL run | every record equal to the model | `make gls-units GLS_UNITS=cov GLS_JOBS=2` |
| Release 1.0 gate-level netlists of `make synth` (1,653,750 cells, before the zoom 1 elevation factor and the dual-polarized arrays): reset from an unknown state of every unit netlist and of the glue in Icarus, then top single_packet on the joined netlist in Verilator | reset: all twelve units and the glue pass, with known and with unknown payload inputs, every output known in each of the 40 cycles after reset apart from the listed payloads (15.3 minutes, at most 3.1 GB); single_packet: passes, the record and the context write-back equal to the model, latency 5,581 cycles as in the RTL run (46 minutes, at most 11.4 GB) | every record equal to the model, every control output known after reset | `make gls-reset` and `make gls-top` with `GLS_JOBS=2`, run separately (`make gls` runs both) |
| Top single_packet with the netlists of ingest, drift, cov, sched, cfg and wr (the units that changed with the dual-polarized arrays, 402,950 cells) in the RTL of the other units | the record and the context write-back equal to the model, latency 5,581 cycles as in the RTL run (33 minutes, at most 2.9 GB). On the 1,661,274-cell netlist `make gls-top` did not complete: its Verilator step passed (37.9 minutes, 11.4 GB) and its C++ compile was killed by the out-of-memory handler while a layout held 12 GB, and `make gls-reset` was not run | every record equal to the model | `make gls-units GLS_UNITS="ingest drift cov sched cfg wr" GLS_JOBS=2` |
| Top dual_single_packet on the same build (dual bank, 160 us packet) | the record equal to the model, latency 5,597 cycles as in the RTL run | every record equal to the model | `python3 dv/gls/run_gls.py --build <gls-units build> --case dual_single_packet --seed-name nominal` |
| Release 1.0: top single_packet with the netlists of ingest, drift, cov, rvt and ctx (570,258 cells) in the RTL of the other units | the record and the context write-back equal to the model, latency 5,577 cycles as in the RTL run | every record equal to the model | `make gls-units GLS_UNITS="ingest drift cov rvt ctx"` |
| Release 1.0: top single_packet with the netlists of order, sched, cfg and wr (91,205 cells) in the RTL of the other units | the record and the context write-back equal to the model, latency 5,581 cycles as in the RTL run | every record equal to the model | `make gls-units GLS_UNITS="order sched cfg wr"` |
| Release 1.0: top single_packet with the netlists of steer and search (530,856 cells) in the RTL of the other units | the record and the context write-back equal to the model, latency 5,560 cycles against 5,577 in the RTL run, from the memory model's draw order, since made independent of the build (see known issues) | every record equal to the model | `make gls-units GLS_UNITS="steer search"` |
| Layout of ingest, wr, cfg, the Jacobi controller and three PE types, and one submodule each of order (source count and log2), drift, rvt, ctx, steer and search, each alone (`syn/pnr_report.py`) | With `rst_n` timed as an input, on the current RTL: ingest, wr, cfg (at its own 430 ps, tree 321.9 ps, 4 um macro halo), sched and track (below), the source count and log2 of order, the Jacobi controller, the zoom of search, the whole-turn choice of drift and the tag lookup of ctx route with no violation and pass setup, hold, recovery and removal at WC and BC with their trees inside budget (least setup 204.0 ps, ctx lookup at WC; least hold 8.2 ps, ctx lookup at BC; least removal 51.3 ps, wr at WC). The PEs, the sqrt 2 lane of rvt and the sine lookup of steer have no reset port and unchanged RTL, and their layouts of release 1.2 or earlier stand. `make pnr` was not run over the whole list in one pass | no negative slack, each block's tree inside its budget (150 ps, or its own figure in `syn/config.mk`) | `make -C syn pnr PNR_BLOCKS=<block> NUM_CORES=2` for each block (Implementation, section Place and route) |
| Layout of sched and track | Each passes on the current RTL at its own tree figure with the hold side of its ports timed against one of its own flops. sched at 180 ps: 15,930 cells, no routing violation, setup 824.3 ps and removal 97.5 ps at WC, hold 31.7 ps at BC, tree 151.9 to 177.6 ps at WC (39.1 minutes, 4.4 GB). track at 310 ps: 30,051 cells, no routing violation, setup 737.1 ps and removal 113.4 ps at WC, hold 17.3 ps at BC, tree 219.6 to 255.1 ps at WC (49.8 minutes, 10.2 GB) | no negative slack, tree inside its budget | `make -C syn pnr PNR_BLOCKS=sched NUM_CORES=2`, `make -C syn pnr PNR_BLOCKS=track NUM_CORES=3` |

The 8-core CI figure was taken on the development host, and the 2-core one
on two of its cores while other runs loaded the others. The misses and their causes are
listed in Known issues, the figures of the synthesis runs in
Implementation and those of the gate-level checks in Verification.

`make pnr` lays out each unit of up to 40,000 cells whole (ingest, sched, track,
wr, cfg). The Jacobi array at N = 8 (about 185,000 cells) and the larger
units are laid out as their largest submodules instead, each under about
25,000 cells, because a layout of 60,000 cells already needs 18 GB of the
24 GB machine and two layouts run beside other work. These are the
diagonal, off-diagonal and vector PEs and the controller of the array, with
the widths they have at N = 8, the source count and log2 of order, the
whole-turn choice of drift, the sqrt 2 lane of rvt, the tag lookup of ctx, the sine
lookup of steer and the zoom of search, each with the parameters its unit
gives it. cov has no submodule that fits, because its CMAC array holds
nearly all of it. Every block of the list has been routed. The source
count of order, the tag lookup of ctx, cfg, track and sched have clock trees
longer than 150 ps, so `syn/config.mk` gives each its own figure, against
which its ports are timed and its tree is checked. Each block passed at its
figure in its last layout, cfg with its four calibration macros, and every
block with a reset port meets recovery and removal at both corners. The
reset tree of the top is not timed in any run, and `make pnr` has not been
run over the whole list in one pass. Known issues gives the details.
