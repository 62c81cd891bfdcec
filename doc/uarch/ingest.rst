sdw_ingest
==========

Ingest takes one Bluetooth LE CTE packet at a time from the IQ port, opens a
job for it in the job table, parses the three header beats, checks every beat
against the switching map and mode of the job's bank and forwards the
reference samples and the switched samples of whole sweeps to drift, with the
port (element and polarization) of each. It always ends a packet with one
end-of-packet marker that carries the packet's status. A
two-beat registered stage sits at the IQ port, so ``s_axis_tready`` is a flop.
Ingest takes one beat per cycle from the stage with no bubble, including the
first beat of a packet when the table grants at once.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - bit
     - Clock and synchronized active-low reset.
   * - ``sched_all_abort``
     - in
     - bit
     - Abort pulse.
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - bit
     - IQ port handshake.
   * - ``s_axis_tdata``
     - in
     - ``[31:0]``
     - I in bits 15:0, Q in bits 31:16, or a header word.
   * - ``s_axis_tuser``
     - in
     - ``[7:0]``
     - Antenna index (4:0), reference flag (5), switch flag (6), header flag (7).
   * - ``s_axis_tlast``
     - in
     - bit
     - Last beat of the packet.
   * - ``ingest_sched_alloc_req``
     - out
     - bit
     - The first beat of a packet waits for a job.
   * - ``sched_ingest_alloc_gnt``
     - in
     - bit
     - A job is allocated this cycle.
   * - ``sched_ingest_alloc_slot``, ``sched_ingest_alloc_seq``, ``sched_ingest_alloc_bank``
     - in
     - ``JOB_W``, ``SEQ_W``, bit
     - Table index, sequence number and bank of the granted job.
   * - ``ingest_sched_hdr_valid``, ``ingest_sched_hdr``
     - out
     - ``sdw_hdr_evt_t``
     - Header event, once per packet.
   * - ``ingest_sched_close_valid``, ``ingest_sched_close_slot``
     - out
     - ``JOB_W``
     - Close event, once per packet.
   * - ``cfg_all_tab``
     - in
     - ``sdw_bank_tab_t [N_BANKS]``
     - Switching map and reference antenna of both banks.
   * - ``cfg_all_dual``
     - in
     - ``sdw_bank_dual_t [N_BANKS]``
     - ``DUAL`` bit and the polarization bit of every antenna index, for both banks.
   * - ``ingest_drift_valid``, ``drift_ingest_ready``, ``ingest_drift_smp``
     - out, in, out
     - ``sdw_ing_smp_t``
     - Sample stream to drift.

Packet format
-------------

A packet is the sequence of beats up to and including the beat with TLAST.
Beats are numbered from 0 by their position ``p`` in the packet.

.. list-table::
   :header-rows: 1

   * - Position
     - Expected TUSER flags (header, switch, reference)
     - Content
   * - 0
     - 1, 0, 0
     - Device address bits 31:0.
   * - 1
     - 1, 0, 0
     - Device address bits 47:32 in 15:0, channel in 21:16, CTE length ``L`` in 26:22, slot flag in 27 (1 means 2 us slots).
   * - 2
     - 1, 0, 0
     - Timestamp in microseconds.
   * - 3 to 10
     - 0, 0, 1
     - Reference sample ``k = p - 3``.
   * - 11 onwards
     - 0, 1, 0
     - Switched sample ``n = p - 11``.

Bits 31:28 of beat 1 and the antenna index of header beats are ignored. With
``slot_us`` equal to 1 or 2, the switched-sample count is
``N_sw = (8 * L - 12) / (2 * slot_us)``, which is always an integer. It is
computed as ``4 * L - 6`` for 1 us slots and ``2 * L - 3`` for 2 us slots. The
expected TLAST position is ``P_last = 10 + N_sw``.

The switched beats are taken in sweeps of ``P`` beats, and the mode of the
job's bank sets ``P`` and the port of each antenna index ``a``:

.. list-table::
   :header-rows: 1

   * - Mode (``cfg_all_dual[bank].dual``)
     - Sweep length ``P``
     - Port of ``a``
     - Snapshots ``S``
   * - Single (0)
     - 16
     - ``(0, map[a].elem)``, the polarization bit ignored
     - ``W``
   * - Dual (1)
     - 32
     - ``(pol[a], map[a].elem)``
     - ``2 * W``

``W = N_sw / P`` rounded down is the number of whole sweeps, at most 4 in a
single bank and 2 in a dual one, and ``S`` is at most 4. Note that ``N_sw`` is
never a multiple of 16, so the last beat of a good packet always lies in the
trailing partial sweep. Because ``16 * S = P * W`` in both modes, the beats of
the whole sweeps are the switched beats with ``n < 16 * S``. The mode is taken
from ``cfg_all_dual`` with the bank at the grant, and it holds for the whole
packet.

Job allocation
--------------

When the first beat of a packet is at the head of the port stage, ingest
raises ``ingest_sched_alloc_req`` and leaves the beat in the stage until
``sched_ingest_alloc_gnt``. The beat leaves the stage in the grant cycle. Ingest
raises the request only while its output can take a beat, so a grant never
finds it unable to accept. Every
packet gets exactly one job, malformed ones included. The job's slot, the low
``SEQ_TAG_W`` bits of its sequence number and its bank are latched at the
grant. The tag ``{slot, seq[3:0]}`` is carried on every beat of the job, and
the bank selects ``cfg_all_tab[bank]`` for the whole packet.

Events
------

The header event is posted once per packet, in the cycle after beat 2 is
accepted, or in the cycle after TLAST if the packet ends before beat 2. It
carries the job's slot and the fields of beats 0 to 2 as received, with the
fields of any beat that never arrived set to zero. Header fields are taken by
position whatever the flags say, also from beats that arrive after an abort.
In this section, accepted means taken from the port stage.

The close event is posted in the cycle after the TLAST beat is accepted, for
every packet, including an aborted or malformed one.

Checks
------

Every beat is checked in position order. The first error of a packet is
latched, and later errors are not recorded. Within one beat the checks apply
in the order of the table, and the first that fails sets the status.

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Status
   * - 1
     - The TUSER flags differ from the expected flags of the position, or TLAST is set at position 0 or 1 (short header).
     - ``ST_ERR_HEADER``
   * - 2
     - At position 1, ``L`` is below 2 or above 20, or ``N_sw`` is below ``P`` (too short for one sweep).
     - ``ST_ERR_LENGTH``
   * - 3
     - At position ``P_last``, TLAST is clear (more beats than expected).
     - ``ST_ERR_LENGTH``
   * - 4
     - At a reference position, the antenna index differs from ``ref_ant``, or ``map[ref_ant].valid`` is clear.
     - ``ST_ERR_ANTENNA``
   * - 5
     - At a switched position, ``map[ant].valid`` is clear, or the port of ``ant`` was already seen in the current sweep.
     - ``ST_ERR_ANTENNA``
   * - 6
     - TLAST is set at a position from 2 to ``P_last - 1`` (truncated).
     - ``ST_ERR_TRUNC``

The current sweep of switched sample ``n`` is ``n / P`` rounded down. The seen
set holds 32 ports and is cleared at every ``n`` with ``n mod P = 0``, so the
trailing partial sweep is checked like a whole one. In a single bank only
ports of polarization 0 occur, so two antenna indices of one element repeat
it even when their polarization bits differ. Checks 2, 3 and 6 use ``L`` and
``N_sw`` from beat 1 and apply only when beat 1 passed checks 1 and 2.

Forwarding
----------

Until the packet's first error, ingest forwards one ``sdw_ing_smp_t`` beat for
each reference beat and for each switched beat of a whole sweep
(``n < 16 * S``). In a packet of exactly one whole sweep (``W = 1``) it also
forwards the switched beats of the trailing partial sweep, because drift
pairs them with the whole sweep. With ``W`` of 2 or more the trailing beats
are checked but not forwarded, as in a release 1.0 packet of two or more
snapshots. Header beats are never forwarded. The beat at which an error is
found and every later beat of the packet are consumed up to TLAST and not
forwarded. Samples already forwarded are not withdrawn. The marker's error
tells drift to drop the job, and drift forwards nothing of a job whose marker
carries an error.

The end-of-packet marker follows the packet's last forwarded sample. When
the TLAST beat is not forwarded (``W`` of 2 or more, or any bad packet), the
marker takes its place in the same cycle. When the TLAST beat of a
one-sweep packet is forwarded, the marker is held in a register and pushed in
the next cycle in which the output buffer has room. That cycle normally
carries the next packet's first beat, a header beat that forwards nothing, so
the hold costs no input cycle. The only exception is a next packet of a
single beat, whose TLAST would push its own marker in the same cycle. Ingest
then withholds its allocation request for one cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Reference sample
     - Switched sample
     - Marker
   * - ``tag``
     - job tag
     - job tag
     - job tag
   * - ``eop``
     - 0
     - 0
     - 1
   * - ``err``
     - ``ST_OK``
     - ``ST_OK``
     - packet status
   * - ``n_snap``
     - ``S``
     - ``S``
     - ``S`` if the status is ``ST_OK``, else 0
   * - ``ref_smp``
     - 1
     - 0
     - 0
   * - ``index``
     - ``k``
     - ``n``
     - 0
   * - ``pol``
     - ``pol[ref_ant]`` in a dual bank, else 0
     - ``pol[ant]`` in a dual bank, else 0
     - 0
   * - ``elem``
     - ``map[ref_ant].elem``
     - ``map[ant].elem``
     - 0
   * - ``i``, ``q``
     - TDATA 15:0, 31:16
     - TDATA 15:0, 31:16
     - 0, 0

A good packet therefore gives exactly 8 reference beats, ``16 * S`` switched
beats (all ``N_sw`` switched beats when ``W = 1``) and one marker, in that
order.

Flow control
------------

The port stage is a main and a spare register. ``s_axis_tready`` is the flop
``port_ready_q``, loaded at every edge with the inverse of the spare register's
next valid bit, so it is high exactly when the spare register is empty and no
input reaches it through logic. A beat is taken into the main register when
that is empty or is being emptied, and into the spare register otherwise. The
head of the stage leaves when the packet logic accepts it. The stage therefore
takes and gives one beat a cycle, and TREADY falls only when the head is held
(a first beat waiting for its grant, or backpressure from drift) and a second
beat has arrived behind it.

The output is a two-entry skid buffer. Outside the first beat, the head of
the stage is accepted whenever the skid buffer has room, and one beat is
accepted every cycle while drift keeps up. The open packet ends when its TLAST
leaves the stage, so the next packet's first beat can be granted in the
following cycle. TREADY is low while ``rst_n`` is low and in the first cycle
after it rises, because ``port_ready_q`` resets to 0.

Abort
-----

The abort pulse clears the output buffer but not the port stage. If a packet
is open (its first beat accepted and TLAST not yet), ingest consumes the rest
of it up to TLAST at one beat a cycle, forwards nothing more and sends no
marker, and still posts the close event, and the header event if beat 2 had
not yet arrived. Header fields are captured from every header beat, before or
after the pulse, so the ABORTED record carries the header as received. A
first beat that has not been granted is unaffected and stays in the stage. A
held marker is dropped with the output buffer, and so is a marker held in the
cycle of the pulse.

Reset
-----

A reset of ingest alone forgets the open packet and the held marker and
empties the port stage and the output buffer. The beats that remain of a packet cut by the reset are parsed as a new
packet, which gets a job of its own and is normally rejected as malformed
(``ST_ERR_HEADER`` when its first beat lacks the header flag).

Checker
-------

The checker ``sdw_ingest_chk`` is bound to the unit. Besides the port stage,
handshake and event rules, it follows every packet with the map and mode of
its bank, independently of the unit's decode, and asserts:

- at a good marker, that the packet forwarded ``8 + 16 * S`` samples plus its
  ``N_sw - P`` trailing beats when ``W = 1``, that ``S`` is ``W`` or ``2 * W``
  by the mode, that no port repeated in any sweep (the trailing one included)
  and no index was unmapped, and that a dual packet has at least 32 switched
  beats;
- that a beat whose port repeats in its sweep is never forwarded;
- that every sample of a single bank carries polarization 0;
- that a held marker is the next beat pushed, and that no cycle pushes two.

Its cover points are a whole dual sweep in element blocks, in alternating
feeds and in any other order, good dual packets with ``W = 1`` and ``W = 2``, a
good single packet with ``W = 1``, the dual ``N_sw < 32`` error, a port
repeated in the trailing sweep (in either mode and in a dual bank), a held
marker, and a one-beat packet waiting behind a held marker. The checker
prints the number of hits of the dual cover points at the end of a run.

Unit test vectors
-----------------

The testbench ``tb_ingest`` reads these files from ``+vec_dir``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``in_axis.hex``
     - IQ port beats, one a line, as the 41-bit value ``{tlast, tuser[7:0],
       tdata[31:0]}`` in 11 hex digits.
   * - ``alloc.hex``
     - One grant per packet, in order, as the 19-bit value ``{slot[1:0],
       seq[15:0], bank}`` in 5 hex digits.
   * - ``tab.hex``
     - Two ``sdw_bank_tab_t`` lines, bank 0 then bank 1.
   * - ``dual.hex``
     - Two ``sdw_bank_dual_t`` lines, bank 0 then bank 1.
   * - ``abort.hex``
     - Line numbers of ``in_axis.hex`` (0-based, hex, one a line, ascending)
       before which an abort pulse is given. The file exists and may be
       empty. A listed line lies inside a packet, at position 1 or later.
   * - ``out_smp.hex``
     - Expected ``sdw_ing_smp_t`` beats.
   * - ``out_hdr.hex``
     - Expected ``sdw_hdr_evt_t`` header events, one per packet.
   * - ``out_close.hex``
     - Expected close slots, one per packet, in 1 hex digit.

The testbench plays the job table and grants the next line of ``alloc.hex``
after a random delay of 0 to 5 cycles while ``ingest_sched_alloc_req`` is
high. Every other packet runs at full rate: it is granted in the cycle of its
request, drift never holds it back, and every beat after its first must be
taken by the port without a stall. Before an abort it stops the input at the listed line, waits until every
expected output of the earlier lines has been seen, waits a random number of
cycles (0 to 40), gives the pulse and then sends the rest of the packet. At
every other listed line, chosen by the seed, it resets ingest alone for 1 to 3
cycles instead, drops the rest of the packet and offers the next packet's
first beat while the reset is still low. The cut packet then has no close
event, and no header event unless beat 2 had been accepted.
