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
| `rtl/` | RTL, one module per file; `sdw.f` (full design), `sdw_jac8.f` (Jacobi array at N = 8), `sdw_check.f` (bound checkers) |
| `dv/` | bit-true model (`dv/model`), unit testbenches (`dv/unit`), top-level testbench (`dv/tb`), mutants, accuracy scripts |
| `doc/` | specification: `interface.rst` (ports and registers), `units.rst`, `microarchitecture.rst`, verification, design review, known issues |
| `formal/` | SymbiYosys proofs and the context store's Murphi models |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/sdw_regs.h` | register header for software |

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on each shipped build),
`make elab` (Yosys elaboration: no latch, loop, undriven or multiply driven
net), `make formal` (SymbiYosys), `make mutants` (the mutant table of
`dv/mutants`), `make test` (the model's self-tests and every case of
`dv/tests.list`) and `make use-case-1-ci` (40 use case 1 packets through the
RTL, scored against MUSIC). It took 34 minutes on an 8-core machine. Other
targets: `make use-case-1`,
`make use-case-1-rtl` and `make use-case-4` (accuracy), `make use-case-3`
(2,000 packets of 256 tags through the RTL), `make model` (Murphi models,
outside CI), `make synth` and `make pnr` (OpenROAD flow, outside CI).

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
| Use case 4, two equal coherent paths 25 degrees apart at 20 dB, smoothing mode, 500 packets, bit-true model | 77.8% with both paths within 1 degree, missed | 90% | `make use-case-4` |
| Mutant table, 30 one-line faults across the units (deliberate test bugs, each planted in a copy) | 21 killed, 2 waived, 7 listed survivors | every fault killed, at most two waived | `make mutants` |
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
