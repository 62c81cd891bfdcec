Unit connections
================

The thirteen units are joined in ``sdw_top`` by the signals below. Every payload
is a packed struct of ``sdw_pkg``. A stream moves one payload when its valid
and ready are both high on a rising clock edge. A valid, once high, stays high
with a stable payload until it is accepted, except in the cycle after
``sched_all_abort``, when every stream is cleared. An event port has no ready:
its receiver always takes it in the cycle it is valid.

Every unit has ``clk``, ``rst_n`` (the synchronized active-low reset) and
``sched_all_abort`` (a one-cycle pulse). On the abort pulse a unit drops the
job it holds and clears its buffers, except where the unit's own section says
otherwise (ctx finishes a write-back that has started). Every ready is low
while ``rst_n`` is low and in the first cycle after it rises, so a unit never
takes a payload while it is in reset.

Signal names read source, destination, meaning. ``all`` as a destination marks
a broadcast.

Streams
-------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Valid, ready, payload
     - Payload type
     - Beats a job
   * - IQ port
     - ingest
     - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tdata``, ``s_axis_tuser``, ``s_axis_tlast``
     - AXI4-Stream
     - one packet
   * - ingest
     - drift
     - ``ingest_drift_valid``, ``drift_ingest_ready``, ``ingest_drift_smp``
     - ``sdw_ing_smp_t``
     - reference samples, switched samples of whole sweeps (and of the
       trailing partial sweep when the packet has exactly one whole sweep),
       then one end-of-packet marker
   * - drift
     - cov
     - ``drift_cov_valid``, ``cov_drift_ready``, ``drift_cov_smp``
     - ``sdw_cal_smp_t``
     - the 16 x ``n_snap`` switched samples of whole sweeps in slot order,
       then one end-of-packet marker
   * - cov
     - rvt
     - ``cov_rvt_valid``, ``rvt_cov_ready``, ``cov_rvt_beat``
     - ``sdw_cov_beat_t``
     - 17, good packets only
   * - rvt
     - ctx
     - ``rvt_ctx_valid``, ``ctx_rvt_ready``, ``rvt_ctx_beat``
     - ``sdw_mat_beat_t``
     - 17
   * - ctx
     - jac
     - ``ctx_jac_valid``, ``jac_ctx_ready``, ``ctx_jac_beat``
     - ``sdw_jac_in_t``
     - 17, solve jobs only
   * - jac
     - order
     - ``jac_order_valid``, ``order_jac_ready``, ``jac_order_beat``
     - ``sdw_eig_beat_t``
     - 16, one eigenpair a beat
   * - order
     - search
     - ``order_search_valid``, ``search_order_ready``, ``order_search_sub``
     - ``sdw_subspace_t``
     - 1
   * - search
     - track
     - search's ports ``search_wr_valid``, ``wr_search_ready``,
       ``search_wr_result`` on the nets ``search_track_valid``,
       ``track_search_ready``, ``search_track_result``
     - ``sdw_result_t``
     - 1, into track's input buffer
   * - track
     - wr
     - ``track_wr_valid``, ``wr_track_ready``, ``track_wr_result``
     - ``sdw_track_result_t``
     - 1, into the result FIFO

Matrix beats carry the upper triangle of a 16x16 matrix in row-major order:
entry (i, j) with i <= j has index k = 16i - i(i-1)/2 + (j - i), and beat b
carries entries 8b to 8b+7 in lanes 0 to 7.

Smoothing mode
~~~~~~~~~~~~~~

The bank's ``smooth`` bit selects spatial smoothing for every job of its
epoch. The streams keep their widths and beat counts in that mode:

- rvt sends the 9x9 smoothed real matrix in rows and columns 0 to 8 of the
  16x16 frame, with rows and columns 9 to 15 zero. Index 4 is the subarray
  centre, indices 0 to 3 the cosine half and 5 to 8 the sine half. ctx and
  jac treat it as any other matrix.
- jac copies the bank's ``smooth`` bit into every ``sdw_eig_beat_t``.
- order copies it into ``sdw_subspace_t`` and places the entries of each
  selected eigenvector in steering lane order: entries 0 to 4 in lanes 0 to
  4, entries 5 to 8 in lanes 8 to 11, and zero in lanes 5 to 7 and 12 to 15.
  Entries 9 to 15 of the eigenvector are dropped.
- steer sends cos psi of subarray elements 0 to 3 in ``cos_psi`` lanes 0 to
  3, the constant 92682 (1/sqrt 2 rounded to ``STEER_FRAC`` fraction bits)
  in ``cos_psi`` lane 4, sin psi of subarray elements 0 to 3 in ``sin_psi``
  lanes 0 to 3, and zero in every other lane. psi uses the bank's subarray
  positions ``sub_x`` and ``sub_y`` in place of ``pos_x`` and ``pos_y``.
- search forms p and q from the same lanes in both modes, so the point
  az + 180 still negates only q. The norm of the steering vector is 4.5 in
  place of 8, in the same fixed point.

Dual-polarized banks
~~~~~~~~~~~~~~~~~~~~

The bank's ``dual`` bit and the polarization bit of each map entry reach
ingest and drift on ``cfg_all_dual``. ``sdw_bank_tab_t`` is unchanged, so
rvt, ctx, jac, order, steer and search see no difference between the modes.

- ingest checks the sweep rule of the job's bank (16 beats a sweep in a
  single bank, 32 ports in a dual one) and tags every sample it forwards
  with ``elem`` and ``pol``. ``pol`` is 0 in a single bank, whose map
  polarization bits are ignored. The marker's ``n_snap`` is W or 2W. The
  trailing beats are forwarded only when W is 1.
- drift pairs beats n and n + P of one port, P = 16 or 32, and bridges the
  whole turn with the reference port's switched beats. It reads calibration
  entry 1024 x ``pol`` + 16 x channel + ``elem`` and passes on only the
  beats of whole sweeps, tagged with ``elem`` and ``pol``. Its event adds
  ``ref_outside``.
- cov keeps a double-buffered snapshot register per polarization and starts
  a 16-cycle pass when one polarization's 16 elements are in, so it takes
  one beat a cycle for any port order. Both polarizations are added to one
  covariance.
- cfg holds 2,048 calibration words per bank (two tables of 64 channels x 16
  elements), loads the polarization 1 table only for a control word with
  ``DUAL`` set, and puts ``dual`` into ``cfg_sched_ctrl``. sched captures it
  at the grant into ``sdw_job_stat_t``, and wr writes it to bit 61 of the
  record, with ``ref_outside`` from the drift event in bit 62.

Job table and events
--------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Type
     - Meaning
   * - ``ingest_sched_alloc_req``
     - ingest to sched
     - bit
     - The first beat of a packet is waiting at the IQ port.
   * - ``sched_ingest_alloc_gnt``
     - sched to ingest
     - bit
     - An entry is allocated this cycle. Ingest accepts the first beat in the same cycle.
   * - ``sched_ingest_alloc_slot``, ``sched_ingest_alloc_seq``, ``sched_ingest_alloc_bank``
     - sched to ingest
     - ``JOB_W``, ``SEQ_W``, bit
     - Table index, sequence number and bank of the granted entry.
   * - ``ingest_sched_hdr_valid``, ``ingest_sched_hdr``
     - ingest to sched
     - ``sdw_hdr_evt_t``
     - Header fields, after the third header beat.
   * - ``ingest_sched_close_valid``, ``ingest_sched_close_slot``
     - ingest to sched
     - ``JOB_W``
     - TLAST of the packet was accepted.
   * - ``drift_sched_evt_valid``, ``drift_sched_evt``
     - drift to sched
     - ``sdw_drift_evt_t``
     - Offset estimate of the job and its ``ref_outside`` flag.
   * - ``cov_sched_end_valid``, ``cov_sched_end``
     - cov to sched
     - ``sdw_end_evt_t``
     - The job left the sample path, with its snapshot count and status. A status other than ``ST_OK`` makes the job final.
   * - ``ctx_sched_evt_valid``, ``ctx_sched_evt``
     - ctx to sched
     - ``sdw_ctx_evt_t``
     - Lookup outcome (restart, solve, new count) or write-back complete. An accumulate-only job is final at write-back.
   * - ``sched_all_desc``
     - sched to all
     - ``sdw_job_desc_t [N_JOBS]``
     - The table entries, indexed by a payload's ``tag.slot``.
   * - ``sched_wr_head_valid``, ``sched_wr_head_slot``, ``sched_wr_head_desc``, ``sched_wr_head_stat``
     - sched to wr
     - ``sdw_job_desc_t``, ``sdw_job_stat_t``
     - The oldest entry and its status.
   * - ``wr_sched_issue``
     - wr to sched
     - bit
     - The head's record address was issued.
   * - ``wr_sched_retire``
     - wr to sched
     - bit
     - The head's record was written (or dropped), and the entry is free.
   * - ``sched_all_abort``
     - sched to all
     - bit
     - Abort pulse.
   * - ``sched_track_job``
     - sched to track
     - ``sdw_track_job_t [N_JOBS]``
     - Tracking parameters captured at the grant and the context slot of the lookup, indexed by ``tag.slot``.
   * - ``sched_track_clear``
     - sched to track
     - ``sdw_track_clear_t``
     - In the cycle after the abort pulse, the context slots of the aborted jobs whose lookup was made.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Type
     - Meaning
   * - ``cfg_sched_ctrl``
     - cfg to sched
     - ``sdw_ctrl_t``
     - Enable, drain, abort, commit hold, active bank, its epoch and ``dual`` bit, and the parameter registers.
   * - ``sched_cfg_stat``
     - sched to cfg
     - ``sdw_sched_stat_t``
     - Drained, stopped, packet open, jobs in the table, banks with jobs in flight.
   * - ``cfg_all_tab``
     - cfg to all
     - ``sdw_bank_tab_t [N_BANKS]``
     - Flop-held tables of both banks.
   * - ``cfg_all_dual``
     - cfg to ingest and drift
     - ``sdw_bank_dual_t [N_BANKS]``
     - ``dual`` bit and the map's polarization bits of both banks.
   * - ``drift_cfg_cal_valid``, ``drift_cfg_cal_req``, ``cfg_drift_cal_coef``
     - drift and cfg
     - ``sdw_cal_req_t``, ``sdw_cal_coef_t``
     - Calibration read of entry 1024 x ``pol`` + 16 x channel + ``elem`` (``CAL_ADDR_W`` bits). The coefficient is valid ``CAL_RD_LAT`` cycles after the request, and every request is taken.
   * - ``cfg_ctx_epoch_wrap``
     - cfg to ctx
     - bit
     - The epoch counter wrapped at this commit.
   * - ``cfg_track_epoch_wrap``
     - cfg to track
     - bit
     - The same pulse as ``cfg_ctx_epoch_wrap``.
   * - ``cfg_ctx_epoch_zero``
     - cfg to ctx
     - bit
     - A bank is active with epoch 0, reached by a wrap.
   * - ``cfg_wr_ring``, ``wr_cfg_stat``, ``cfg_wr_clear_err``
     - cfg and wr
     - ``sdw_ring_cfg_t``, ``sdw_ring_stat_t``, bit
     - Ring settings, ring state and counters, and the write-error clear.
   * - ``wr_cfg_drop``
     - wr to cfg
     - bit
     - A record was dropped in drop mode.
