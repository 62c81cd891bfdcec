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

Every script prints each miss and ends with a PASS or FAIL line, and exits
non-zero on a miss of its target. ``--count``, ``--seed-name`` and ``--jobs``
change the size, the draw and the number of processes. ``make use-case-4``
runs the use case 4 script with ``COUNT`` packets (500 by default).

In use case 4 the two sources of a packet are paths of one tag's tone. They
share the carrier offset, and their relative phase is drawn uniformly over
the whole circle for every packet and held for all its samples, so 0 and 180
degrees occur. Every packet goes into a fresh context, and the source count
and the ranked peaks are those of the bit-true model's record.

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
     - 1,962 within 0.25 degree (98.1%). The 38 misses are all in elevation,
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
   * - Use case 4, model, 500 packets of two coherent paths in smoothing
       mode (seed ``two_path_walk``)
     - 391 with both paths within 1 degree of MUSIC (78.2%). Of the 109
       misses, 17 records are drift coherence errors, 2 find no source and
       90 are solved with a path more than 1 degree off, 64 of the 109 with
       a MUSIC elevation above 75 degrees. 480 records report two sources.
     - 90%
   * - Use case 4, top level
     - Not run in smoothing mode. An earlier 20-packet run, on two sources
       of independent phase without smoothing, had every source count and
       ranked peak equal to the model's.
     - bit-exact, 90%

The elevation misses of use case 1 come from the carrier-offset estimate. A
step error of 10^-4 turn per us moves the direction cosines by about 10^-3,
which is 0.25 degree of elevation near 75 degrees and more toward the
horizon, where the elevation is least defined. A packet of one snapshot has
no snapshot-to-snapshot phase to refine the step, and the eight reference
samples alone leave it too coarse, which the drift unit specification states
for the step alone.

The use case 4 misses fall into three groups. Two coherent paths can cancel
each other at the reference antenna, and the reference samples then fail the
drift coherence check (17 packets). Two packets find no source. The other 90
are solved with a path more than 1 degree from MUSIC, and 64 of all the
misses have a MUSIC elevation above 75 degrees. The offset estimate is not
the cause: scored against MUSIC fed with the engine's own offset step, 388 of
the 481 solved packets are within 1 degree and none of the misses passes.
The signal subspace is not the cause either. A double-precision search of
the MUSIC cost built from the engine's own selected eigenvectors
(``use_case_4.py --subspace-check``) finds MUSIC's peaks within 1 degree in
81 of the 90 solved misses. In
smoothing mode the steering vector spans a 3x3 subarray only, so the minima
are broad, and toward the horizon they are long and flat in elevation. The
engine's search then ends on another point of the valley, or ranks a second
minimum near the stronger path ahead of the weaker one. Its coarse grid, its
zoom reach and its fixed-point cost were not tried apart. MUSIC itself has both paths within 1 degree of the true
directions in 67.8% of the 500 packets.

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

Smoothing mode populations
~~~~~~~~~~~~~~~~~~~~~~~~~~

``use_case_4.py`` measures three more populations of 100 packets after the
acceptance run, with no target. Every packet has paths 25 degrees apart at
20 dB, goes into a fresh context and is judged against MUSIC in the mode of
its bank (seed ``two_path_walk``).

.. list-table::
   :header-rows: 1

   * - Population
     - Records by source count
     - All paths within 1 degree of MUSIC
     - All paths within 1 degree of the true directions
   * - Two coherent paths, smoothing (acceptance run, 500 packets)
     - D = 0 in 19, D = 1 in 1, D = 2 in 480
     - 78.2%
     - 59.6%
   * - Three coherent paths, smoothing
     - D = 2 in 7, D = 3 in 93
     - 60 of 100
     - 27 of 100
   * - Two coherent paths, no smoothing
     - D = 0 in 4, D = 1 in 9, D = 2 in 87
     - 74 of 100
     - 54 of 100
   * - Two sources of independent phase (a collision), smoothing
     - D = 0 in 34, D = 1 in 4, D = 2 in 61, D = 3 in 1
     - 31 of 100
     - 24 of 100

Without smoothing, MUSIC shares the engine's blind spot at relative phases
near 0 and 180 degrees, so agreement with MUSIC overstates that population.
The collision population loses most packets to the offset refinement, which
assumes one transmitter per packet. 32 of its records are no-source records
and 2 are coherence errors. Scored against MUSIC fed with the engine's own
offset step, 49 of its 66 solved packets are within 1 degree, against 31
with the true step. For the other populations the engine's step changes the
figure by at most one packet. MUSIC itself has every path within 1 degree of
the true directions in 29 of the 100 three-path packets, 59 of the two-path
packets without smoothing and 69 of the collision packets.

Azimuth at 10 degrees of elevation and more, per path, in the acceptance run:

.. list-table::
   :header-rows: 1

   * - Azimuth error
     - Paths within 1 degree of MUSIC
     - 95th percentile
   * - Along the sphere
     - 905 of 979 (92.4%)
     - 9.16 degrees
   * - Raw
     - 898 of 979 (91.7%)
     - 9.25 degrees

The 95th percentiles are set by the misses, whose paired peak can be a
different path.
