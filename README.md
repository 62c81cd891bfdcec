# Sundowner-AOA

Sundowner-AOA is an angle-of-arrival engine for Bluetooth LE locators. It takes
the IQ samples of a 16-element 4x4 rectangular array, builds each packet's
covariance, averages it per tag over 256 tags, makes it real with the unitary
transform, solves it with a Brent-Luk Jacobi array, counts the sources by MDL
and searches azimuth and elevation. Every packet gives one 64-byte record in a
ring in system memory. The design is SystemVerilog on one 400 MHz clock, with
ASAP7 as the reference flow.

```
 IQ (AXI4-Stream)
   |
 ingest -> drift -> cov -> rvt -> ctx -> jac -> order -> search -> wr -> AXI4 writes (ring)
   |         |                     |               steer --'     |
   |      calibration            SRAM                            |
   v                                                             v
 sched (four-entry job table, in-order retirement) <-------------'
 APB4 -> cfg (registers, banks A and B, table loader) -> AXI4 reads, irq
```

## Features

- AXI4-Stream IQ input with header parse, antenna-switching map, snapshot
  checks and malformed-packet records.
- Carrier-offset removal: CORDIC estimate from the reference period, refined
  from same-element samples one snapshot apart, then per-channel, per-element
  calibration.
- Covariance by sixteen complex MACs with block-floating normalization, and
  the multiplier-free unitary transform with forward-backward averaging.
- Spatial smoothing over the four 3x3 subarrays, selected per bank, for
  coherent paths of one tag's tone: the nine-element real transform, source
  count and steering vectors.
- Per-tag context store: 256 contexts in 64 sets of 4 ways, forgetting-factor
  merge, same-tag forwarding, LRU eviction whose choice depends only on the
  order of lookups, ageing, epoch restart and a merged wavelength scale
  across channel hops.
- Brent-Luk Jacobi array of sign-broadcasting CORDIC PEs (8 diagonal, 28
  off-diagonal, 64 vector PEs), 4 to 8 sweeps, fixed shift schedule.
- MDL or threshold source count, up to three sources, and a coarse 3-degree
  search with two 7x7 zooms to 0.1 degree.
- Two configuration banks loaded over AXI4 and committed as epochs between
  packets, drain and abort, and a ring writer with stall or drop modes.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file; `sdw.f` (full design), `sdw_jac8.f` (Jacobi array at N = 8), `sdw_check.f` (bound checkers and cover checkers) |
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
| `make mutants` | the mutant table of `dv/mutants` | three eighths |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net | one |
| `make formal` | SymbiYosys | one |
| `make use-case-1-ci` | 40 use case 1 packets through the RTL, scored against MUSIC, on the coverage run's top-level testbench | one |
| `make test-model` | the model's self-tests | one |
| `make lint` | Verilator `-Wall` and slang on each shipped build | one |

A target waits until its cores are free, so no more than `JOBS` processes
run at once. `make test` runs the model's self-tests and every case without
coverage, as CI did before. Other targets: `make use-case-1`,
`make use-case-1-rtl` and `make use-case-4` (accuracy), `make use-case-3`
(2,000 packets of 256 tags through the RTL), `make model` (Murphi models,
outside CI), `make synth` and `make pnr` (OpenROAD flow, outside CI).

CI must finish within 120 minutes, and `make ci` is meant to take under 30
minutes on 8 cores and under 90 minutes on 2. Neither of those two figures
has been measured yet. The one measured run, `make ci JOBS=3` on the shared
8-core host while other jobs held its load average near 25, was made before
the last changes to the cover checkers and to the mutant share, and took 64 minutes
of wall time and 56 minutes of CPU time (user and system, from
`/usr/bin/time`). From the CPU time alone, a run on 2 cores needs at least
28 minutes. For comparison, every case without coverage
(`python3 dv/run_tests.py --jobs 3`) took 6 minutes later, with the host's
load average near 8. The targets of the `make ci` run took:

| Target | Cores | Minutes |
| --- | --- | --- |
| `make coverage` (11 builds 32 minutes, 177 cases 26 minutes, summed over its 2 cores) | 2 | 28.9 |
| `make mutants` (30 rows, one build and one case each) | 1 | 64.3 |
| `make formal` | 1 | 3.7 |
| `make test-model` | 1 | 2.6 |
| `make elab` | 1 | 1.3 |
| `make use-case-1-ci` (on the coverage run's testbench) | 1 | 1.2 |
| `make lint` | 1 | 0.5 |

Before these changes CI ran every target one after the other and took 34
minutes on an 8-core machine. The control-plane testbench then took 14
minutes of CPU time to compile, because Verilator inlines every task at each
call, which put the whole case sequence in one C++ function of 139,000 lines.
It was built nine times in each run (once for the tests and once for each of
the eight control-plane mutants). With the bus, table and ring helpers moved
into their own processes it compiles in 1.5 minutes. CI also built the
top-level testbench twice and ran nine rows of `dv/tests.list` twice.

The tools are those of the machine: Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, rumur and the OpenROAD flow scripts in `$FLOW_HOME`.
Python needs NumPy, SciPy and pytest.

## Measured results

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| Latency, last IQ beat to record write response, one packet | 4,461 cycles | 14,000 | `make test` (top single_packet) |
| Latency, four packets back to back from idle | 12,443 cycles max | 14,000 | `make test` (top four_back_to_back) |
| Latency, steady stream of 12 packets with repeated tags | 12,526 cycles max | 14,000 | `make test` (top steady_stream) |
| Use case 3, 2,000 packets of 256 tags back to back, one-record ring freed every 3,000 cycles, memory ready 40% of the time | every record and all 2,000 context write-backs equal to the model, solve interval 3,007 cycles mean, latency 12,447 cycles max, no record lost | one solve per 8,000 cycles, 14,000 | `make use-case-3` |
| Jacobi job at 16 elements and 8 sweeps, which sets the solve rate | 2,917 cycles | 2,920 budget, one solve per 8,000 | `make test` (jac cases) |
| Search at three sources with the full field of view | 1,312 cycles | 1,400 budget | `make test` (search cases) |
| Use case 1, bit-true model, 2,000 single-source 160 us CTEs at 10 to 30 dB | 98.05% within 0.25 degree of MUSIC | 98% | `make use-case-1` |
| Use case 1 through the RTL, 2,000 packets | every record equal to the model, 98.05% within 0.25 degree (raw azimuth at 10 degrees and more: 99.95%), latency 12,448 cycles max | 98%, 14,000 | `make use-case-1-rtl COUNT=2000` |
| Use case 1 with mixed CTE lengths (1 to 4 snapshots), 300 packets, bit-true model | 59.0%, missed | 98% | `python3 dv/accuracy/use_case_1.py --cte mixed --count 300 --seed-name mixed_length_walk` (see known issues) |
| Use case 2 through the RTL, 50 commits at random moments under traffic, plain and smoothing banks | every record equal to the model under its epoch, on two seeds and a smoothing variant | every record equal | `make test` (top epoch_commits, epoch_commits_smooth) |
| Coverage of `rtl/` over the 177 cases of `dv/tests.list` | lines 95.8%, branches 95.4%, 41 of 46 cover points hit (5 listed as known shortfalls) | 90%, 90%, every point | `make coverage` |
| Unit synthesis at the slow corner (ASAP7 WC, before placement) | every unit meets 2,500 ps, least slack 754 ps (drift) | 2,500 ps | `make -C syn synth-units` (see doc/implementation.rst) |
| Full design, hierarchical synthesis with jac at N = 16 | 2,150,018 cells, 297,337 um^2, worst slack 949 ps, no failing path | 2,500 ps | `make synth` |
| Layout of ingest, sched and the Jacobi controller, vector PE and diagonal PE alone (`syn/pnr_report.py`) | routed, no routing violation; least setup slack 687 ps (diagonal PE, WC), least hold slack 6.3 ps (sched, BC); clock insertion delay at most 135 ps (sched, WC) | no negative slack, 150 ps insertion budget | `make -C syn pnr PNR_BLOCKS="ingest sched jac_ctrl jac_vpe jac_dpe"` |

The misses and their causes are listed in `doc/known_issues.rst`. The
figures of the synthesis runs are in `doc/implementation.rst`.

`make pnr` lays out each unit of up to about 40,000 cells whole (ingest,
sched, wr, cfg). The Jacobi array at N = 8 (about 185,000 cells) and order
(57,701) are laid out as their largest submodules instead, because a layout of
60,000 cells already needs 18 GB of a 24 GB machine. These are
the diagonal, off-diagonal and vector PEs and the controller of the array,
with the widths they have at N = 8, and the source count of order. So far
only ingest, sched and the Jacobi controller, vector PE and diagonal PE have
been laid out with the current flow, and `make pnr` over its whole list has not completed. drift,
cov, rvt and ctx have no layout block yet, and steer and search were not
laid out because their sizes are changing.
