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
exits cleanly. Cases listed in ``dv/known_failures.list`` still run. They are
reported as known failures and do not fail the run, and each has a line in
:doc:`known_issues`.

Unit testbenches
----------------

Each unit testbench in ``dv/unit/<unit>`` reads stream files with one payload
a line (the packed struct of ``sdw_pkg`` in hex, most significant bit first),
drives the inputs with random valid gaps and the outputs with random ready
backpressure, and compares every output beat bit for bit. A cycle watchdog
fails a test that stops making progress.

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` drives the block through its ports with bus-functional
models: an AXI4-Stream radio and antenna-switch source, an APB4 master, a
software consumer of the ring, and an AXI4 memory with random latency,
backpressure and injected error responses. The memory model fails the test on
a burst that crosses 4 KB, a burst type other than INCR, or a misplaced WLAST.
Every record written is compared with the model's, at the ring address the
model expects. The latency of every record, from the accepted TLAST of its
packet to the write response of its record, is measured and checked against
the limit that the case sets.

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
   * - ``records.hex``
     - Expected records in order, eight 64-bit beats each, one beat a line.
   * - ``expect.txt``
     - Settings, one ``key value`` pair a line (decimal): ``max_latency``,
       ``ring_base``, ``ring_log2``, ``allow_drops``, ``watchdog``,
       ``stream_ready_percent`` and ``mem_ready_percent``.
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
   * - ``read ADDR VALUE MASK``
     - APB read whose masked data must equal the masked value.
   * - ``poll ADDR VALUE MASK CYCLES``
     - Repeat the read until it matches, failing after the given cycles.
   * - ``wait CYCLES``
     - Idle.
   * - ``send N``
     - Allow the IQ source to send packets up to the Nth.
   * - ``wait_sent N``, ``wait_records N``
     - Wait until N packets are sent or N records are checked.
   * - ``wait_irq``
     - Wait for the interrupt.
   * - ``consumer PERIOD``
     - Every PERIOD cycles, read HEAD and write it to TAIL (0 stops).
   * - ``write_error_next``, ``read_error_next``
     - Answer the next write or read burst with SLVERR.
   * - ``end``
     - End of the script. The testbench then waits for every expected record.

Use-case measurements
---------------------

The scripts in ``dv/accuracy`` measure the angle targets of use cases 1 and 4.
They draw packets with the scenario generator, run them through the bit-true
model and compare the angles with double-precision MUSIC
(``dv/model/music.py``). MUSIC de-rotates the samples with the true carrier
offset and calibrates them with the exact inverse of the element errors, so it
shares neither the engine's offset estimate nor its rounding. It takes the
eigenvectors from ``scipy.linalg.eigh`` with the known source count, and its
peaks are the minima of the 0.05 degree grid. The elevation error is measured
directly and the azimuth error along the sphere (times the sine of the
elevation).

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
     - 500 packets of two equal-power sources 25 degrees apart at 20 dB,
       against the 90% target within 1 degree
   * - ``python3 dv/accuracy/use_case_4.py --multipath``
     - Two and three coherent paths, from one packet and from four packets
       of one tag (no target)

Every script prints each miss and ends with a PASS or FAIL line, and exits
non-zero on a miss of its target. ``--count``, ``--seed-name`` and ``--jobs``
change the size, the draw and the number of processes.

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

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Target
   * - Use case 1, model, 2,000 packets (seed ``single_source_walk``)
     - 1,961 within 0.25 degree (98.05%). The 39 misses are all in elevation,
       at MUSIC elevations from 75 to 90 degrees (26 above 85 degrees). The
       azimuth error along the sphere is at most 0.13 degree.
     - 98%
   * - Use case 1, model, 300 packets of mixed CTE length (seed
       ``mixed_length_walk``)
     - 178 within 0.25 degree (59.3%). Misses by snapshot count: 117 of 150
       with one snapshot (15 of them with no source found), 4 of 75 with two,
       1 of 47 with three and none of 28 with four.
     - 98%
   * - Use case 1, top level, 200 packets
     - 197 within 0.25 degree (98.5%). All 200 records equal the model's.
     - 98%, bit-exact
   * - Use case 4, model, 500 packets (seed ``two_source_walk``)
     - 175 with both sources within 1 degree (35.0%). 277 records report
       three sources and 30 report none (23 incoherent reference, 2 offset
       limit, 5 no source).
     - 90%
   * - Use case 4, top level, 20 packets
     - Every source count and ranked peak equals the model's. 4 of 20 within
       1 degree.
     - bit-exact, 90%

The elevation misses of use case 1 come from the carrier-offset estimate. A
step error of 10^-4 turn per us moves the direction cosines by about 10^-3,
which is 0.25 degree of elevation near 75 degrees and more toward the
horizon, where the elevation is least defined. A packet of one snapshot has
no snapshot-to-snapshot phase to refine the step, and the eight reference
samples alone leave it too coarse, which the drift unit specification states
for the step alone. Two sources fail use case 4
for a different reason: the second source changes phase between snapshots,
which moves the snapshot-to-snapshot phase that refines the offset step. The
step is then wrong by up to 0.04 turn per us, the smeared covariance shows a
third eigenvalue, and MDL reports three sources. In a sample of 40 packets,
the model resolves both sources in 13 with its own step and in 35 (87.5%)
with the true step put in its place.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

Latency is counted from the accepted TLAST of a packet to the write response
of its record, at 8 sweeps and with the memory ready 80% of the time.

.. list-table::
   :header-rows: 1

   * - Case
     - Latency (cycles)
     - Limit
   * - One packet, idle engine (``top single_packet``)
     - 4,443
     - 14,000
   * - Four packets back to back from idle (``top four_back_to_back``)
     - 12,423 for the fourth
     - 14,000
   * - Twelve packets back to back with repeated tags (``top steady_stream``)
     - 12,514 at most, 10,583 mean
     - 14,000
   * - 200 single-source packets back to back (use case 1 folder)
     - 12,432 at most, 11,518 mean
     - 14,000
   * - 20 two-source packets back to back, 12 with three peaks (use case 4
       folder)
     - 12,879 at most
     - 14,000

A probe on the ctx-to-jac stream, in a local copy of the testbench, shows a
solve starting every 2,917 cycles in every back-to-back run. That is the
Jacobi array's time for 8 sweeps, against a target of one solve per 8,000
cycles. The committed testbench does not report it.

Coherent multipath
~~~~~~~~~~~~~~~~~~

Two or three paths of one transmitter, 25 degrees apart at 20 dB, with
relative phases fixed within a packet and drawn again for every packet. One
packet of four snapshots gives a forward-backward-averaged real matrix of rank
2 at most, so three coherent paths cannot be resolved from one packet. Runs of
four packets of one tag are merged by the context store. The table gives 30
trials a row (seed ``two_source_walk``), judged on the last record of each
run against the true directions.

.. list-table::
   :header-rows: 1

   * - Paths
     - Packets
     - D = 2
     - D = 3
     - All paths within 1 degree
     - MUSIC of one packet, all paths
   * - 2
     - 1
     - 26
     - 0
     - 15
     - 16
   * - 2
     - 4
     - 28
     - 2
     - 25
     - 16
   * - 3
     - 1
     - 29
     - 0
     - 0
     - 0
   * - 3
     - 4
     - 0
     - 30
     - 20
     - 0

Single-packet results for two coherent paths match double-precision MUSIC
with a known source count, and three paths need several packets of one tag.
