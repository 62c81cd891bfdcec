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
