Job table (sdw_sched)
=====================

The job table tracks up to four packets from the grant of their first beat to
the retirement of their record. Entries are used as a circular buffer: a
packet takes the entry at the allocation pointer, and the entry at the head
pointer is the oldest job, the only one that wr may retire. The port names
and payload types are those of the unit connections document.

Entries
-------

Each entry holds a descriptor (``sdw_job_desc_t``), a status
(``sdw_job_stat_t``) and four private flags: ``closed`` (TLAST seen),
``solve`` (the context lookup chose a solve), ``aborted`` and ``issued``
(wr has issued the record address). An entry is valid from its grant to its
retirement.

Grant
-----

``sched_ingest_alloc_gnt`` is ``ingest_sched_alloc_req`` and'ed with the
flop term ``accepting``. ``accepting`` is true when every one of the
following holds in the current cycle:

- ``cfg_sched_ctrl.enable`` is 1 and ``drain``, ``abort_pulse`` and ``hold`` are 0;
- ``cfg_sched_ctrl.bank_valid`` is 1;
- the entry at the allocation pointer is free;
- fewer than two entries are ``queued``.

An entry is ``queued`` while it is valid, not ``aborted``, its state is not
``JOB_FINAL`` and its ``ctx_written`` is 0. For a solve job the written event
follows the array's take of the last matrix beat, so a queued entry is one
whose matrix has not yet reached the Jacobi array. The term is formed from
flops only. Its purpose and the latency bound it gives are described in the
interface specification (sections Flow control and the grant, and Drift hold
and latency).

The open packet is not part of the term. Ingest asks for a grant only at a
first beat, which can come in the cycle after the TLAST of the packet before
it, while ``pkt_open`` still waits for the close event. Leaving it out lets
packets follow each other without a gap. A grant in the cycle of a close event
keeps ``pkt_open`` set for the new packet.

At the grant edge the entry is written with ``seq`` equal to the sequence
counter, ``bank`` and ``epoch`` from ``cfg_sched_ctrl``, ``param`` from
``cfg_sched_ctrl.param``, a zero header and a zero status with state
``JOB_OPEN`` and ``dual`` from ``cfg_sched_ctrl.dual``. ``dual`` is the DUAL
bit of the bank the job was granted with and does not change until the entry
retires, also across a commit to a bank of the other mode. The entry's track
view takes ``param`` from ``cfg_sched_ctrl.track`` and ``index`` 0 at the same
edge. The sequence counter (16 bits, reset 0) and the allocation
pointer advance by one, and ``pkt_open`` is set. The grant outputs
``sched_ingest_alloc_slot``, ``sched_ingest_alloc_seq`` and
``sched_ingest_alloc_bank`` are the allocation pointer, the sequence counter
and the active bank in the same cycle.

Events
------

Every event is taken at the edge of the cycle in which it is valid and
updates the entry named by its slot. An event for an entry that is not valid
is a design fault and is asserted against.

.. list-table::
   :header-rows: 1

   * - Event
     - Update
   * - ingest header
     - ``desc.hdr`` is replaced by the event's header
   * - ingest close
     - ``closed`` is set and ``pkt_open`` cleared; state becomes ``JOB_RUN`` if
       it was ``JOB_OPEN``
   * - drift
     - ``stat.offset_step``, ``stat.ref_outside``
   * - cov end
     - ``stat.n_snap``; a status other than ``ST_OK`` sets ``stat.status`` and
       state ``JOB_FINAL``
   * - ctx lookup
     - ``stat.ctx_restart``, ``stat.count``, ``stat.ctx_lookup`` and the
       track view's ``index``; with ``solve_job`` the state becomes
       ``JOB_SOLVE``
   * - ctx written
     - ``stat.ctx_written``; an entry that is not a solve job becomes
       ``JOB_FINAL`` with ``ST_ACCUMULATED``

An aborted entry takes only the header, close and ctx written events; the
others are ignored.

Track view
----------

Track reads two outputs of the table. Both are flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Contents
   * - ``sched_track_job``
     - ``sdw_track_job_t [N_JOBS]``
     - per entry, the tracking parameters captured at the grant and the
       context index of its lookup event (0 until the lookup)
   * - ``sched_track_clear``
     - ``sdw_track_clear_t``
     - per entry, a clear request and the entry's context index, valid in
       the cycle after ``sched_all_abort`` (see Abort)

Track looks up ``sched_track_job`` at the ``tag.slot`` of the result it
works on, as the other units read ``sched_all_desc``. The view is kept until
the entry is granted again, so it is still valid while the record of an
aborted entry waits.

Head and retirement
-------------------

``sched_wr_head_valid`` is the valid bit of the head entry, and
``sched_wr_head_slot``, ``sched_wr_head_desc`` and ``sched_wr_head_stat`` are
its index and contents. ``wr_sched_issue`` sets ``issued`` on the head entry.
``wr_sched_retire`` frees the head entry and advances the head pointer. In
the retire cycle ``sched_cfg_stat.retired`` is 1, and
``sched_cfg_stat.retired_err`` is 1 when the head status is 0x10 or above and
its state is ``JOB_FINAL``.

Abort
-----

A one-cycle ``cfg_sched_ctrl.abort_pulse`` registers into ``sched_all_abort``, so
the pulse is seen by every unit in the next cycle. At the edge that ends the
pulse cycle every valid entry is marked ``aborted``, except the head entry
when it is ``issued`` or ``wr_sched_issue`` is high in the pulse cycle. wr
never starts an issue in the pulse cycle. At the same edge a settle counter
is loaded with 64, and it counts down to zero. An aborted entry is reported with
state ``JOB_FINAL`` and status ``ST_ABORTED`` once the counter is zero and
the entry is ``closed``. Before that it is reported with state ``JOB_RUN``.
The head status of an aborted entry keeps ``ctx_written``, ``ctx_lookup`` and
``dual`` and reports ``n_snap``, ``ctx_restart``, ``count``, ``offset_step``
and ``ref_outside`` as zero,
so the ABORTED record has no computed field whatever stage the job had
reached. A lookup event that arrives in the pulse cycle is still taken,
because ``aborted`` is set at the end of that cycle. It sets ``ctx_lookup``
for a lookup that ctx made in the cycle before ``sched_all_abort``.
The 64 cycles cover a context write-back that had started at the abort, so
``ctx_written`` is final before the record is built.

The same edge registers the track clears. ``sched_track_clear.valid[j]`` is 1
in the cycle after the pulse cycle, and in no other cycle, for every entry j
that the edge marks ``aborted`` and whose ``ctx_lookup`` is set, counting a
lookup event taken in the pulse cycle. ``index[j]`` is the entry's lookup
index. A head that the abort leaves unmarked gets no clear: an ``issued``
head, a head with ``wr_sched_issue`` high in the pulse cycle, and a head that
retires in the pulse cycle after a drop. An entry that is still waiting for its
ABORTED record from an earlier abort is marked again and gets a second clear
of the same slot. That clear is harmless, because every job granted after the
first abort sits behind that entry and is aborted by the second abort as
well.

Status to cfg
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``accepting``
     - The grant term above, with no packet open
   * - ``drained``
     - ``drain`` is 1, no packet is open and no entry is valid
   * - ``stopped``
     - An aborted entry is valid or the settle counter is not zero
   * - ``pkt_open``
     - A packet is granted and not closed
   * - ``jobs``
     - Valid entries, 0 to 4
   * - ``bank_busy``
     - Bit b is set while a valid entry carries bank b
   * - ``granted``, ``retired``, ``retired_err``
     - One-cycle pulses as above

All fields except the three pulses are functions of flops only.
