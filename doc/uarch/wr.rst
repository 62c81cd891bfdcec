Ring writer (sdw_wr)
====================

The ring writer turns the oldest job of the table into one 64-byte record and
writes it to the result ring. Record layout, ring arithmetic, stall and drop
modes and the write error are given in the port and register specification.
This document adds the cycle behaviour at the unit ports.

Result FIFO
-----------

Results come from track on ``track_wr_valid``, ``wr_track_ready`` and
``track_wr_result`` (``sdw_track_result_t``, the search result with the track
fields of beat 7). ``track_wr_result`` enters a two-entry ``sdw_fifo``,
cleared by ``sched_all_abort``. ``wr_track_ready`` is the FIFO's input
ready.

Record sequence
---------------

The writer handles one record at a time in the steps below.

.. list-table::
   :header-rows: 1

   * - Step
     - Leaves when
     - Action
   * - idle
     - the head is valid and ready, and no abort pulse
     - the record is built into eight registered beats
   * - build
     - always, one cycle
     - the beats are stable from here on
   * - wait
     - the ring has room, or drop mode finds it full
     - with room: ``m_axi_awvalid`` rises and ``wr_sched_issue`` is high for
       that one cycle; in drop mode on a full ring the record is dropped
   * - address and data
     - AW and all eight W beats are accepted
     - ``m_axi_wvalid`` is high from the cycle ``awvalid`` rises; ``wlast`` on
       beat 7
   * - response
     - ``m_axi_bvalid``
     - ``m_axi_bready`` is high. OKAY advances HEAD at this edge, anything
       else sets the sticky write error
   * - halted
     - ``cfg_wr_clear_err``
     - the sticky error is cleared and the writer returns to wait with the
       same record
   * - retire
     - always, one cycle
     - ``wr_sched_retire`` is high

The head is ready when its state is ``JOB_FINAL``, or when it is ``JOB_SOLVE``
with ``ctx_written`` set and the result FIFO not empty. For a solve job the
FIFO head must carry the head's table index and the low four bits of its
sequence number (asserted), and it is popped in the cycle ``awvalid`` rises.
Its status is ``ST_OK``, or ``ST_NO_SOURCE`` when ``n_src`` is 0. A dropped
solve job pops its result in the cycle after the drop. Peaks at index
``n_src`` or above are written as zero. For any other job the record is built
from the table alone, with ``N_SRC``, the peaks, the quality metrics and
beat 7 zero.

Beat 7 of a solve record takes the track fields of the FIFO head at the bit
positions ``REC7_*`` of the package: ``az`` in 11:0, ``el`` in 25:16,
``state`` in 27:26, ``peak`` in 29:28, ``updates`` in 39:32 and
``residual`` in 63:48, with every other bit zero. The fields are copied as
they come, also those of a no-source record, which track sends as zero.

Beat 0 bit 61 (DUAL) and bit 62 (REF_OUTSIDE) are copied from ``dual`` and
``ref_outside`` of the head status in every record, the aborted and error
records included. The job table has already zeroed ``ref_outside`` of an
aborted job, and a job whose drift event never came keeps the 0 it was
granted with.

An abort pulse in the build or wait step returns the writer to idle without a
write, and the head job later gets its ABORTED record. From the cycle
``awvalid`` rises, the record is no longer affected by an abort.

Ring accounting
---------------

The ring is full when HEAD - TAIL equals 2^``size_log2``. In the wait step on
a full ring in stall mode, ``full_events`` is incremented once on entry and
``stall_cycles`` in every cycle spent waiting. In drop mode a full ring
increments ``drops``, pulses ``wr_cfg_drop`` and goes to retire. The record
address is ``base + 64 * (HEAD mod 2^size_log2)``, formed from HEAD at the
cycle ``awvalid`` rises. HEAD, the counters and the sticky error reset to 0.
