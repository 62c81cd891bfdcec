Ports and registers
===================

Sundowner-AOA is seen from outside through four ports on one clock: an
AXI4-Stream slave that takes the IQ samples of each packet, an APB4 slave for
the registers, a 64-bit AXI4 manager that reads bank images and writes result
records, and one level interrupt. Every packet whose first beat the IQ port
accepts produces one 64-byte record, in packet order. The record is written
to the result ring unless drop mode drops it on a full ring or a reset
abandons the packet.

Signals
-------

All inputs are sampled and all outputs change on the rising edge of ``clk``.
No output depends combinationally on an input. ``s_axis_tready`` and
``pready`` are flop outputs, and every other output is a flop or a decode of
flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s_axis_tvalid``
     - in
     - 1
     - IQ beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - IQ beat accepted
   * - ``s_axis_tdata``
     - in
     - 32
     - I in 15:0, Q in 31:16, or a header word
   * - ``s_axis_tuser``
     - in
     - 8
     - Antenna index 4:0, reference flag 5, switch flag 6, header flag 7
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of the packet
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - Byte address
   * - ``pwdata``
     - in
     - 32
     - Write data
   * - ``pstrb``
     - in
     - 4
     - Write byte strobes
   * - ``pprot``
     - in
     - 3
     - Protection type, ignored
   * - ``pready``
     - out
     - 1
     - Transfer complete
   * - ``prdata``
     - out
     - 32
     - Read data
   * - ``pslverr``
     - out
     - 1
     - Transfer refused
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1 each
     - Write address handshake
   * - ``m_axi_awid``
     - out
     - ``AXI_ID_W`` (4)
     - Always 1
   * - ``m_axi_awaddr``
     - out
     - ``AXI_ADDR_W`` (40)
     - Record address, 64-byte aligned
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 8, 3, 2
     - Always 7, 3 (8 bytes) and INCR
   * - ``m_axi_awcache``, ``m_axi_awprot``
     - out
     - 4, 3
     - Always 0010 (normal, non-cacheable, non-bufferable) and 000
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1 each
     - Write data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 64, 8, 1
     - Record beat, strobes always all ones, last of eight beats
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1 each
     - Write response handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 4, 2
     - Response ID (ignored) and response
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1 each
     - Read address handshake
   * - ``m_axi_arid``
     - out
     - 4
     - Always 0
   * - ``m_axi_araddr``
     - out
     - 40
     - Bank image address, 8-byte aligned
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 3, 2
     - 0 to 15, always 3 and INCR
   * - ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 4, 3
     - Always 0010 and 000
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1 each
     - Read data handshake
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 4, 64, 2, 1
     - Read data (ID ignored)
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high

Reads are issued only by the table loader and writes only by the ring writer.
Reads are issued in order with ID 0, and the read data is expected in order.
``m_axi_rready`` is high while the loader is busy. It rises at the edge that
accepts a load start and falls two edges after the edge that takes the last
read beat the load requested, one edge before ``LOAD_BUSY`` falls.
At most one record write is outstanding at a time.

IQ stream
---------

A packet is the sequence of beats up to and including the beat with TLAST. It
starts with three header beats with the header flag set, then eight reference
beats, then the switched beats.

.. list-table::
   :header-rows: 1

   * - Beat
     - TDATA
     - TUSER
   * - 0
     - device address bits 31:0
     - header flag 1, reference and switch flags 0, antenna index 0
   * - 1
     - device address bits 47:32 in 15:0, RF channel 0 to 63 in 21:16, CTE
       length in 8 us units (2 to 20) in 26:22, slot duration in 27 (0 for
       1 us, 1 for 2 us), bits 31:28 zero
     - as beat 0
   * - 2
     - timestamp in microseconds
     - as beat 0
   * - 3 to 10
     - reference samples, I in 15:0 and Q in 31:16, signed
     - reference flag 1, antenna index equal to the reference antenna of the
       bank
   * - 11 onward
     - switched samples
     - switch flag 1, antenna index of the sampled antenna

The packet carries N_sw = floor((8 * length - 12) / (2 * slot_us)) switched
beats, which is 4 * length - 6 with 1 us slots and 2 * length - 3 with 2 us
slots, at most 74. A packet is therefore 11 + N_sw beats long, and TLAST comes
with its last switched beat.

The bank's switching map turns each antenna index into a port. In a single
bank (``DUAL`` clear in the control word) a port is an element, and in a dual
bank (``DUAL`` set) it is an element and a polarization, 0 or 1, which gives 32
ports. The switched beats are taken in sweeps of P consecutive beats:

.. list-table::
   :header-rows: 1

   * - Bank
     - Sweep length P
     - Rule of a sweep
     - Snapshots a sweep
   * - Single
     - 16
     - Every element exactly once
     - 1
   * - Dual
     - 32
     - Every (element, polarization) port exactly once, in any order
     - 2, one of each polarization

A packet holds W = floor(N_sw / P) whole sweeps and gives N_SNAP snapshots,
W in a single bank and 2W in a dual bank. Each snapshot is a 16-element
vector of one polarization. The order of the ports within a sweep is free in
both modes, and it can change from one sweep to the next. The offset
refinement pairs a port's samples at the same position of consecutive sweeps,
so the accuracy of the use cases needs one port order repeated in every
sweep. An order that changes loses part of it (see :doc:`known_issues`). The
N_sw - P * W beats after the last whole sweep form the trailing partial
sweep. It is checked like a whole sweep (every beat mapped, no port
repeated), and its samples are never accumulated. A packet with N_sw below P
is rejected with ``ST_ERR_LENGTH``.

.. list-table::
   :header-rows: 1

   * - Bank
     - Slots
     - Length
     - N_sw
     - W
     - N_SNAP
   * - Single
     - 1 us
     - 2 to 5
     - 2 to 14
     - rejected
     - 0
   * - Single
     - 1 us
     - 6 to 9, 10 to 13, 14 to 17, 18 to 20
     - 18 to 30, 34 to 46, 50 to 62, 66 to 74
     - 1, 2, 3, 4
     - 1, 2, 3, 4
   * - Single
     - 2 us
     - 2 to 9
     - 1 to 15
     - rejected
     - 0
   * - Single
     - 2 us
     - 10 to 17, 18 to 20
     - 17 to 31, 33 to 37
     - 1, 2
     - 1, 2
   * - Dual
     - 1 us
     - 2 to 9
     - 2 to 30
     - rejected
     - 0
   * - Dual
     - 1 us
     - 10 to 17, 18 to 20
     - 34 to 62, 66 to 74
     - 1, 2
     - 2, 4
   * - Dual
     - 2 us
     - 2 to 17
     - 1 to 31
     - rejected
     - 0
   * - Dual
     - 2 us
     - 18 to 20
     - 33 to 37
     - 1
     - 2

The shortest dual packet is thus a CTE of length 10 with 1 us slots (N_sw =
34) or 18 with 2 us slots (N_sw = 33).

Drift refines the offset step from beats of one port at the same position of
consecutive sweeps. In a packet of two or more whole sweeps these pairs lie
inside the whole sweeps, and drift does not read the trailing beats. A
single-bank packet of two or more snapshots therefore gets the record that
release 1.0 gave it (bit 62 of beat 0 aside, see Records and the ring). In a
packet of exactly one whole sweep, drift pairs the whole sweep with the
trailing beats, so the trailing beats also take part in drift's saturation
check. This holds for single banks too. A single-bank packet of one snapshot
therefore has a refined ``OFFSET_STEP``, where release 1.0 kept the estimate
of the reference beats, and its record differs from the release 1.0 record.

Flow control and the grant
~~~~~~~~~~~~~~~~~~~~~~~~~~

The IQ port has a registered stage that holds up to two beats, and
``s_axis_tready`` is a flop output. It is high in every cycle in which the
stage will have room for the beat at the next edge, whatever the beat is. A
sender therefore sees ``s_axis_tready`` high before a packet's first beat,
also while the engine accepts no packet, and a beat offered while
``s_axis_tready`` is low waits until it is high. Beats leave the stage in
order. Packets can follow each other without a gap, and inside a granted
packet the port takes one beat a cycle, in either mode and for any port
order, except during the drift hold described below.

A packet is granted a job-table entry when its first beat leaves the stage.
That happens in the first cycle, after the cycle in which the port accepted
the beat, in which the beat is at the head of the stage, the datapath does
not hold the stage back and the engine accepts a packet. The engine accepts a
packet while ``ENABLE`` is 1, ``DRAIN`` is 0, the commit hold is down, a bank
is active, one of the four job entries is free and at most one job in the
table waits for the Jacobi array. A job waits for the array from its grant
until ctx has handed its whole matrix to the array, or until the job is
known to end without a solve (an error status from the front end or an
accumulate-only job after its context write-back). An aborted job does not
wait. A job's entry is free from
the second cycle after the write response of its record, which is the cycle
after HEAD advances, or, for a dropped record, from the cycle after
``RING_DROPS`` counts it. With an empty stage and an engine that accepts, a
packet is granted in the cycle after the port accepted its first beat. This
cycle is called the grant of the packet in the rest of this document. A
packet's first beat can leave the stage in the cycle after the TLAST of the
packet before it, so packets need no gap between them.

The limit on waiting jobs keeps a third job from queuing behind two whole
solves, which would bring a short packet over the latency limit. It does not
slow the solves, because the packet granted when the array takes a matrix
has a whole solve time to reach the array. In a burst from idle the first
two packets are granted at once. The third waits until the array has taken
the first job's matrix, and the fourth until it has taken the second's, that
is for about one solve (2,917 cycles at 8 sweeps).

While a first beat waits in the stage, the port takes at most one more beat.
``s_axis_tready`` is then low from the cycle after that beat up to the grant,
and high again in the cycle after the grant. After the grant,
``s_axis_tready`` falls inside a packet only in the drift hold.

Drift hold and latency
~~~~~~~~~~~~~~~~~~~~~~

After each packet, drift holds its input until it has finished that packet's
offset estimate and passed the packet's samples on. The drift unit
specification bounds the hold from the packet's end marker (section Buffers
and cycle behaviour), and the marker and the release each cross the port
stage and ingest's output buffer in a few cycles. So the hold can only reach
a packet whose first beat the port transfers within 180 cycles after the
last beat of the packet before it. Such a packet can be refused inside the
packet while the hold lasts, for at most 200 cycles in all. Ingest takes its
header and first reference beats before the refusal starts. A packet whose
first beat comes later than that window is taken at one beat a cycle.

The hold is kept because it costs nothing at the specified rate of one solve
per 8,000 cycles, at which a full-length packet is taken in under 400 cycles.
Removing it brought the four-packet burst over the latency limit before the
grant rule of the previous section was added (see :doc:`known_issues`).

The latency of a job is counted from the cycle in which the port transfers
the last beat (TLAST) of its packet to the cycle in which the write response
of its record is accepted. It must not exceed 14,000 cycles. Refused cycles
before the last beat therefore do not count, the wait for the grant
included. At its grant a job has at most one job ahead of it waiting for
the array and one in it, so its last eigenpair leaves the array at most
2,900 + 2 x 2,917 cycles after the grant, and order, search and the record
add at most 100, 2,578 and 150. The latency is therefore at most about
11,560 cycles for any arrival pattern, while software keeps ring space free
(see :doc:`known_issues`).

Packet checks
~~~~~~~~~~~~~

Every packet receives a 16-bit sequence number at its grant. The counter
is zero after reset and counts every granted packet, rejected ones included.
A malformed packet is consumed up to its TLAST, produces an error record and
leaves the context store untouched. Beats are checked in order, and the first
fault sets the status. Within one beat the checks apply in the order of the
table.

.. list-table::
   :header-rows: 1

   * - Order
     - Fault
     - Status
   * - 1
     - TUSER flags other than those of the beat's position (header flag only
       on beats 0 to 2, reference flag only on beats 3 to 10, switch flag only
       from beat 11), or TLAST on beat 0 or 1
     - ``ST_ERR_HEADER``
   * - 2
     - On beat 1, a length outside 2 to 20, or N_sw below 16
     - ``ST_ERR_LENGTH``
   * - 3
     - On beat 1 of a packet granted with a dual bank, N_sw below 32
     - ``ST_ERR_LENGTH``
   * - 4
     - No TLAST on the expected last beat 10 + N_sw (the packet is consumed to
       its TLAST)
     - ``ST_ERR_LENGTH``
   * - 5
     - A reference beat whose antenna index differs from the reference
       antenna, or a reference antenna that is not mapped
     - ``ST_ERR_ANTENNA``
   * - 6
     - A switched beat with an unmapped antenna index
     - ``ST_ERR_ANTENNA``
   * - 7
     - In a single bank, a switched beat whose element was already seen in the
       same sweep (the trailing partial sweep included). The map's
       polarization bit is ignored, so two indices that map to one element
       with different polarization bits repeat it
     - ``ST_ERR_ANTENNA``
   * - 8
     - In a dual bank, a switched beat whose port (element and polarization)
       was already seen in the same sweep (the trailing partial sweep
       included)
     - ``ST_ERR_ANTENNA``
   * - 9
     - TLAST on beats 2 to 9 + N_sw (truncated)
     - ``ST_ERR_TRUNC``

Bits 31:28 of beat 1 must be zero, but they are not checked, and neither is
the antenna index of a header beat. Checks 2 and 3 apply only when beat 1
passed check 1, and checks 4 and 9 only when it passed checks 1 to 3. The
header fields of beats that never arrived are zero in the record.

Packets that pass ingest are checked by drift, again with the first failing
row setting the status:

.. list-table::
   :header-rows: 1

   * - Fault
     - Status
   * - A sample with abs(I) or abs(Q) of 32767 or more, among the reference
       beats, the beats of the whole sweeps and, in a packet of exactly one
       whole sweep, the trailing beats
     - ``ST_ERR_SAT``
   * - Reference or switched power below the ``POWER_MIN`` floor (an all-zero
       packet included)
     - ``ST_ERR_POWER``
   * - Reference coherence below ``COHERENCE_MIN`` (also the outcome for a
       source orthogonal to the reference port of a dual bank, see
       Dual-polarized banks)
     - ``ST_ERR_COHERE``
   * - Phase step further than ``OFFSET_MAX`` from the 0.25 turn per
       microsecond tone
     - ``ST_ERR_OFFSET``

The exact arithmetic of these checks is that of the drift unit
specification.

Register map
------------

Registers are 32 bits wide at word-aligned offsets in a 4 KB window. Reset
values apply after every reset. Reserved bits read as zero and are ignored on
write.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x5344_5741
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0002
     - Major version 31:16, minor version 15:0
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``ENABLE`` 0, ``DRAIN`` 1, ``FORCE_ACC`` 2, ``THRESH_MODE`` 3,
       ``DROP_MODE`` 4
   * - 0x00C
     - ``ABORT``
     - WO
     - 0
     - Write 1 to bit 0 to abort. Reads as 0.
   * - 0x010
     - ``STATUS``
     - RO
     - 0
     - See below
   * - 0x014
     - ``EPOCH``
     - RO
     - 0
     - Epoch of the active bank in 15:0
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt sources, see below
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per ``IRQ_STATUS`` bit
   * - 0x020
     - ``LOAD_ADDR_LO``
     - RW
     - 0
     - Image address bits 31:3 in 31:3, bits 2:0 read as 0
   * - 0x024
     - ``LOAD_ADDR_HI``
     - RW
     - 0
     - Image address bits 39:32 in 7:0
   * - 0x028
     - ``LOAD_CTRL``
     - RW
     - 0
     - ``BANK`` 0 (0 for A, 1 for B), ``START`` 1 (write 1 to start, reads
       as 0)
   * - 0x02C
     - ``COMMIT``
     - WO
     - 0
     - Any write requests a commit of the bank in bit 0. Reads as 0.
   * - 0x030
     - ``RING_BASE_LO``
     - RW
     - 0
     - Ring address bits 31:6 in 31:6, bits 5:0 read as 0
   * - 0x034
     - ``RING_BASE_HI``
     - RW
     - 0
     - Ring address bits 39:32 in 7:0
   * - 0x038
     - ``RING_SIZE``
     - RW
     - 0
     - log2 of the ring size in records in 4:0, 0 to 20
   * - 0x03C
     - ``RING_HEAD``
     - RO
     - 0
     - Records written, free running
   * - 0x040
     - ``RING_TAIL``
     - RW
     - 0
     - Records consumed by software, free running
   * - 0x044
     - ``RING_WATERMARK``
     - RW
     - 0
     - Occupancy in 31:0 that raises ``WATERMARK``, 0 to disable it
   * - 0x048
     - ``RING_FULL_EVENTS``
     - RO
     - 0
     - Records that waited on a full ring (stall mode only)
   * - 0x04C
     - ``RING_STALL_CYCLES``
     - RO
     - 0
     - Cycles the writer waited on a full ring
   * - 0x050
     - ``RING_DROPS``
     - RO
     - 0
     - Records dropped in drop mode
   * - 0x054
     - ``BANK_STATUS``
     - RO
     - 0
     - See below
   * - 0x060
     - ``FORGET_SHIFT``
     - RW
     - 3
     - k of the forgetting factor 1 - 2^-k in 3:0
   * - 0x064
     - ``MIN_COUNT``
     - RW
     - 0x0100
     - Effective count for a solve, unsigned with 8 fraction bits, in 15:0
   * - 0x068
     - ``AGE_LIMIT``
     - RW
     - 0x000F_4240
     - Context age limit in microseconds in 29:0
   * - 0x06C
     - ``THRESHOLD``
     - RW
     - 0x0352
     - Eigenvalue threshold, log2 with 8 fraction bits, in 15:0
   * - 0x070
     - ``POWER_MIN``
     - RW
     - 0x0000_0100
     - Power floor per sample, in the squared units of the IQ samples
   * - 0x074
     - ``OFFSET_MAX``
     - RW
     - 0x2666
     - Largest distance of the phase step from the 0.25 turn per microsecond
       CTE tone, in turns per microsecond (16 fraction bits), in 15:0
   * - 0x078
     - ``COHERENCE_MIN``
     - RW
     - 0x8000
     - Smallest coherence ratio (16 fraction bits) in 15:0
   * - 0x07C
     - ``SPREAD_GAIN``
     - RW
     - 0x01A0
     - Gain of the spread limit of the source count, log2 with 8 fraction
       bits, in 15:0
   * - 0x080
     - ``PKT_COUNT``
     - RO
     - 0
     - Packets accepted, free running
   * - 0x084
     - ``REC_COUNT``
     - RO
     - 0
     - Records retired (written or dropped), free running
   * - 0x088
     - ``ERR_COUNT``
     - RO
     - 0
     - Records retired with a status of 0x10 or above, free running
   * - 0x090
     - ``TRACK_CTRL``
     - RW
     - 0x0010_4000
     - ``ENABLE`` 0, ``ALPHA`` 15:8, ``BETA`` 23:16
   * - 0x094
     - ``TRACK_GATE``
     - RW
     - 0x1000
     - Association gate in 15:0
   * - 0x098
     - ``TRACK_MISSES``
     - RW
     - 3
     - Misses a track coasts through, in 3:0
   * - 0x09C
     - ``TRACK_TIMEOUT``
     - RW
     - 0x001E_8480
     - Track age limit in microseconds
   * - 0x0A0
     - ``TRACK_DT_MIN``
     - RW
     - 0x2710
     - Shortest gap for a rate update in microseconds, in 23:0
   * - 0x0A4
     - ``TRACK_HORIZON``
     - RW
     - 0x0F_4240
     - Longest prediction in microseconds, in 23:0

``POWER_MIN``, ``OFFSET_MAX`` and ``COHERENCE_MIN`` are compared as the drift
unit specification describes, and ``THRESHOLD`` and ``SPREAD_GAIN`` as the
order unit specification describes. The reset value of ``SPREAD_GAIN`` is
log2(pi^2 / 4 * 1.25), which fits the 4x4 grid at half-wavelength spacing.
For another geometry, set it to log2(pi^2 / 4 * g), where g is the largest
eigenvalue of the mean of ``p p^T`` over the element positions p in
half-wavelengths. ``FORCE_ACC`` makes every job accumulate-only, and
``THRESH_MODE`` selects the threshold source count instead of MDL.

.. list-table:: STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ACCEPTING``
     - No packet is open and the engine accepts a packet, so a first beat at
       the head of the port stage would be granted in this cycle
   * - 1
     - ``DRAINED``
     - ``DRAIN`` is set, no packet is open and the job table is empty
   * - 2
     - ``PKT_OPEN``
     - A packet is open: from the cycle after its grant to the cycle after
       its TLAST left the port stage
   * - 5:3
     - ``JOBS``
     - Entries in use, 0 to 4
   * - 6
     - ``HOLD``
     - A commit waits for the packet boundary
   * - 7
     - ``WRITE_ERR``
     - The writer is halted by a write error
   * - 8
     - ``RING_FULL``
     - HEAD - TAIL equals the ring size
   * - 9
     - ``ABORT_BUSY``
     - Jobs of an abort have not all retired

.. list-table:: BANK_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``STATE_A``
     - State of bank A: 0 FREE, 1 LOADING, 2 READY, 3 ACTIVE, 4 DRAINING
   * - 6:4
     - ``STATE_B``
     - State of bank B, coded as ``STATE_A``
   * - 8
     - ``ACTIVE_VALID``
     - A bank is active (set by the first commit after reset)
   * - 9
     - ``ACTIVE_BANK``
     - The active bank
   * - 10
     - ``COMMIT_PENDING``
     - A commit is accepted and not yet done
   * - 11
     - ``COMMIT_BANK``
     - The bank of the pending or last accepted commit (0 after reset)
   * - 12
     - ``LOAD_BUSY``
     - The table loader is running, from the accepted start to the edge at
       which the loaded bank leaves LOADING
   * - 13
     - ``LOAD_BANK``
     - The bank being or last loaded
   * - 15:14
     - ``LOAD_CAUSE``
     - Cause of the last ``LOAD_ERR`` since the last accepted start: 0 none,
       1 refused, 2 bus error, 3 bad control word

Accesses
~~~~~~~~

A transfer completes with one wait state: ``pready`` is low in the first
access cycle and high in the second. ``pready`` comes from a flop and is high
only in the second access cycle. The block performs a write, and samples
the read data, at the rising edge that ends the first access cycle. A write
therefore takes effect before any later transfer's setup phase and is seen by
every later read. A transfer refused with ``pslverr`` changes nothing except
the error bits named below. ``prdata`` is zero in the response of every
write, whether it is performed or refused.

``pslverr`` is raised for:

- an address that is not word aligned or not in the map (a read returns 0);
- a write with ``pstrb`` other than 1111;
- a write to a read-only register;
- a ``RING_TAIL`` write that would pass HEAD;
- a ``RING_SIZE`` value above 20;
- a write to ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE`` unless
  ``ENABLE`` is 0, the job table is empty and HEAD equals TAIL;
- a refused ``LOAD_CTRL`` start, which also sets ``LOAD_ERR``;
- a refused ``COMMIT``, which also sets ``COMMIT_ERR``.

Parameters
~~~~~~~~~~

``FORGET_SHIFT`` to ``SPREAD_GAIN``, ``FORCE_ACC``, ``THRESH_MODE`` and the
six tracking registers ``TRACK_CTRL`` to ``TRACK_HORIZON`` are captured into the job table at the edge that ends a packet's grant, so every
job uses one value of each for its whole life. A write performed at that
same edge gives the granted job the old value and every later job the new
one. In terms of the APB transfer, a packet sees a write whose first access
cycle is earlier than its grant, and does not see a write whose first access
cycle is its grant or later. With an empty stage and an engine that accepts,
a write whose first access cycle is the cycle in which the port accepts the
first beat is seen, and a write one cycle later is not.

Bank image
----------

A bank is loaded from an image in memory, read as 64-bit little-endian words
from ``LOAD_ADDR`` upward. The image of a single bank is 4,352 bytes (544
words), and that of a dual bank 8,448 bytes (1,056 words), the same image
followed by the calibration table of polarization 1. The offsets are the
``IMG_*`` constants of the package.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Contents
   * - 0x000
     - 8
     - Control word: sweep count 4 to 8 in 3:0, elevation field of view in 3
       degree steps 1 to 30 in 12:8, reference antenna index in 20:16,
       ``SMOOTH`` in 24, ``DUAL`` in 25, other bits ignored
   * - 0x008
     - 32
     - Geometry: element k (0 to 7) at 0x008 + 4k, X in 15:0 and Y in 31:16,
       signed Q4.12 in half-wavelengths at the reference frequency
   * - 0x028
     - 16
     - Subarray geometry: subarray element m (0 to 3) at 0x028 + 4m, X in 15:0
       and Y in 31:16, signed Q4.12 in half-wavelengths from the subarray
       centre
   * - 0x038
     - 8
     - Ignored
   * - 0x040
     - 128
     - Wavelength scale of channel c (0 to 63) at 0x040 + 2c, unsigned Q2.14
   * - 0x0C0
     - 32
     - Switching map: antenna index a (0 to 31) at byte 0x0C0 + a, valid in
       bit 7, polarization in bit 4 and element 0 to 15 in 3:0. Bits 6:5 are
       ignored, and so is bit 4 in a single bank
   * - 0x0E0
     - 32
     - Ignored
   * - 0x100
     - 4,096
     - Calibration of polarization 0 (every port of a single bank): entry e =
       16 * channel + element at 0x100 + 4e, I in 15:0 and Q in 31:16, signed
       Q2.14
   * - 0x1100
     - 4,096
     - Dual bank only. Calibration of polarization 1: entry e = 16 * channel +
       element at 0x1100 + 4e, coded as the polarization 0 table

Elements are numbered row-major on the 4x4 grid from the array centre, and
element 15 - k sits at minus the position of element k, so only elements 0 to
7 are stored.

With ``SMOOTH`` set, the bank solves in spatial smoothing mode. The
covariance is averaged over the four 3x3 subarrays at row and column offsets
0 and 1 before the real transform, which restores the rank that coherent
paths of one tag's tone take away. Subarray elements are numbered row-major 0
to 8, element 8 - m sits at minus the position of element m, and element 4 is
the subarray centre, so only elements 0 to 3 are stored. Smoothing is defined
for a uniform rectangular array, and the subarray geometry must be the 3x3
corner of the array geometry. In smoothing mode a job counts at most three
sources from at most min(9, 8 x count) eigenvalues, and the record has the
same fields as in the normal mode.

With ``DUAL`` set, the bank drives a dual-polarized array (Dual-polarized
banks, below). ``DUAL`` and ``SMOOTH`` are independent, so a dual bank can
also smooth. Both bits change only with the epoch, so a context never holds
matrices of two modes.

The loader reads the image in INCR bursts of at most 16 beats that never cross
a 4 KB boundary: a burst ends at the earlier of the 16th beat, the image end
and the next 4 KB boundary. It may issue several bursts before their data
return. The control word is the first word to return, and it sets the image
length. With ``DUAL`` clear the loader reads 544 words and no address past
them, so a release 1.0 image still loads, into a single bank. With ``DUAL``
set it reads 1,056 words. A sweep count outside 4 to 8 or a field of view
outside 1 to 30 in the control word fails the load with cause 3. Any read
response other than OKAY fails the load with cause 2, after every burst
already issued has returned its data. A read error on the control word gives
cause 2, whatever the word holds.

Dual-polarized banks
~~~~~~~~~~~~~~~~~~~~

In a dual bank each of the 16 elements has two orthogonal feeds, polarization
0 and 1, and the antenna switch reaches them as 32 ports. Each map byte names
the port of its antenna index, and the reference antenna is one port. Drift
calibrates every sample with the entry of its own port, 16 * channel +
element in the table of its polarization. Cov forms two snapshots from each
sweep, one per polarization, and adds both to one covariance. From there on a
dual job is handled exactly as a single one, with ``N_SNAP`` snapshots.
After calibration the signal part of the summed covariance has rank one for
any polarization of the source, so a source orthogonal to one feed still
counts with its whole power.

The design assumes that both feeds of an element share a phase centre, at the
element's position in the geometry, and that the per-port calibration removes
the fixed differences between the feeds. A feed response that varies with
direction is not modelled.

Polarization decorrelates coherent paths only in part. Two coherent paths of
Jones vectors h1 and h2 keep a correlation of abs(h1^H h2) in the summed
covariance (0.71 for paths 90 degrees apart on the Poincare sphere, 1 for
paths of one polarization). You should therefore set ``SMOOTH`` for multipath
in a dual bank as in a single one.

The offset estimate is the weak point of a dual array, because the reference
period samples one port. A source reaches the reference beats, and the
reference port's switched beats that resolve the whole turn of the refined
step, with only the share of its power that falls on that port's feed. The
offset estimate then works at the SNR of that share, which is uniform on 0 to
1 for a polarization drawn uniformly on the Poincare sphere. A source orthogonal to
the reference port leaves only noise in the reference beats, and its packets
fail the coherence check with ``ST_ERR_COHERE``. You should wire the
reference antenna index to the feed that matches the usual polarization of
your tags.

The refinement pairs beats of one port at the same position of consecutive
sweeps, 2 * P * slot_us microseconds apart (64 us with 1 us slots and 128 us
with 2 us slots in a dual bank), and the whole turn rests on the bridge from
the reference period to the reference port's switched beats. How well the
bridge tells neighbouring turns apart depends on the position p0 (0 to P - 1)
of the reference port in the first sweep. The drift unit specification
(section Working bands) gives the bands of p0 that work for each mode and slot
length, and these replace the release 1.0 advice to switch the reference
antenna early. You should place the reference port inside a working band.
``REF_OUTSIDE`` in the record marks a packet whose p0 lies outside them.

The order of the other ports matters as well. The refined step keeps a small
error, and it adds to every sample a phase in proportion to the sample's time.
When the elements of a feed are switched in raster order (element 4r + c at
9 + 8r + 2c us with 1 us slots), that phase is a linear ramp across the
array, which moves the direction. The elevation error then grows toward the
horizon as 1 / cos(el). You should switch the 16 elements of each feed in an
order whose slot times have zero first moment along both rows and columns of
the array, so that the ramp cancels to first order. One such order, element
by element, is 11, 14, 1, 8, 6, 7, 0, 12, 4, 5, 15, 3, 13, 2, 10, 9, with
the second feed in the same order. The measured accuracy of each order is
listed in :doc:`known_issues`.

Banks, loads and commits
------------------------

There are two banks, A and B. Every job reads only the bank that was active
when its first beat was granted. A bank is in one of five states:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - Holds no usable image (after reset, after a failed load, or after its
       last job retired)
   * - LOADING
     - The loader is writing it
   * - READY
     - Loaded, not active
   * - ACTIVE
     - New packets are granted with this bank
   * - DRAINING
     - No longer active, jobs granted with it are still in the table

To load a bank, write ``LOAD_ADDR_LO`` and ``LOAD_ADDR_HI`` and then
``LOAD_CTRL`` with ``START`` and ``BANK``. The bank becomes LOADING at once.
When the last beat has returned, it becomes READY and ``LOAD_DONE`` is set,
or on a failure it becomes FREE and ``LOAD_ERR`` is set. A start is refused
with ``pslverr``, ``LOAD_ERR`` and cause 1 when:

- ``LOAD_BUSY`` is set (a load of either bank is running);
- the bank is ACTIVE or DRAINING;
- a commit of that bank is pending, whether the bank is LOADING or READY.

The last rule keeps an accepted commit from carrying an image other than the
one software loaded. A READY bank with a pending commit stays locked until the
flip, and software that wants a different image must wait for ``COMMIT_DONE``
and load the other bank.

To make a bank active, write ``COMMIT`` with its index. A commit is refused
with ``pslverr`` and ``COMMIT_ERR`` when another commit is pending, or when
the bank is FREE, ACTIVE or DRAINING. A commit of a READY bank raises the
commit hold in the second cycle after the edge that performs the write, so a
packet granted in the write's first access cycle or in the cycle after it
keeps the old bank. A commit of a LOADING bank is accepted and waits for the
load without holding packets back: they are granted with the old bank while
the load runs. The hold rises in the second cycle after the edge at which
the bank becomes READY (the edge that sets ``LOAD_DONE``). If that load
fails, the commit is dropped and ``COMMIT_ERR`` is set together with
``LOAD_ERR``, without ``pslverr``, and no hold rises.

While the hold is up, no new packet is granted. The flip happens in the first
cycle in which the hold is up and no packet is open (``PKT_OPEN`` is 0). With
an empty port stage and a datapath that takes every beat, that is the third
cycle after the port accepted the TLAST beat at the earliest. At the flip the
committed bank becomes ACTIVE, the old active bank becomes DRAINING (or FREE
if no job in the table uses it), EPOCH is incremented by one and
``COMMIT_DONE`` is set. A DRAINING bank becomes FREE within two cycles after
its last job retires. The first packet granted after the flip carries the new
bank and epoch.

EPOCH is 0 after reset, when no bank is active, so the first commit makes
epoch 1 active. A context stored under another epoch is never merged: the
packet restarts it.

EPOCH wraps from 0xFFFF to 0, and the wrap invalidates every stored context.
The invalidation has its place in the stream of context lookups, after the
lookups of every job granted before the flip and before the lookup of the
first job granted after it. Lookups are made in packet order, so a job in
flight at the wrap gets one outcome whatever the timing, and a lookup that
waits on a pinned victim is no exception. Note that at the flip to epoch 0
only jobs of epoch 0xFFFF can be in flight, because a DRAINING bank must be
FREE before it can be loaded and committed again. A job of epoch 0xFFFF that
looks up after the flip therefore sees the store as it was before the wrap,
merges or restarts by the normal rules and leaves a valid context. The first
lookup of a job granted after the flip finds every way invalid, so it
restarts in way 0 of its set, after that way's write-back if one is still
running. A wrap that no lookup follows stays pending until the next lookup,
however many commits come in between. A job whose lookup is never made (an
error record, or a job aborted before its lookup) leaves the invalidation
pending.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``COMMIT`` of the bank being loaded
     - Accepted and held until the load ends, then flips (or is dropped with
       ``COMMIT_ERR`` if the load fails)
   * - ``COMMIT`` of the bank being loaded while packets arrive
     - Packets are granted with the old bank while the load runs. The hold
       rises when the load completes, and the flip follows at the next packet
       boundary
   * - ``COMMIT`` of the other bank during a load
     - Handled as if no load were running
   * - Load start of a bank with a pending commit
     - Refused with ``LOAD_ERR``, cause 1
   * - ``COMMIT`` while a packet arrives
     - The flip waits for its TLAST, and the packet keeps the old bank. A
       packet whose first beat waits in the port stage when the hold rises is
       granted after the flip, with the new bank
   * - ``COMMIT`` of a dual bank while a single bank is active, or the
       reverse
     - No rule of its own. Every job, in flight or new, runs in the mode of
       the bank it was granted with, and the first packet of a tag granted
       after the flip restarts the tag's context, which belongs to the older
       epoch
   * - Epoch wrap with jobs in flight
     - Jobs granted before the flip look up in the store as it was, and the
       first job granted after the flip finds it invalidated
   * - ``DRAIN`` or ``ABORT`` with a commit pending
     - The commit proceeds at the next packet boundary
   * - Parameter write at the grant of a packet
     - The packet gets the old value (see Parameters)
   * - ``ABORT`` and a first beat at the port
     - A packet granted in the write's first access cycle or earlier is
       aborted. A later first beat waits in the port stage and is granted
       after the next ``ENABLE``
   * - ``RING_TAIL`` write within two cycles of a HEAD advance
     - The order is free: the write may be checked against HEAD before the
       advance. Because HEAD only grows, a write that is accepted stays
       valid
   * - Two packets of one tag back to back
     - The second merges the first's updated context, and the records follow
       in packet order
   * - ``ABORT`` during a record burst
     - That record completes, HEAD advances and the job retires normally
   * - ``ENABLE`` written while aborted jobs are still retiring
     - Accepted. New packets are granted after the aborted packet's TLAST, and
       their records follow the ABORTED ones
   * - An event and a W1C clear of the same ``IRQ_STATUS`` bit at one edge
     - The bit stays set

Context store
-------------

Every packet that passes drift is merged into the context of its device
address, and the record's ``CTX_RESTART`` and ``COUNT`` show the outcome. The
store holds 256 contexts in 64 sets of four ways. The set of an address is
the XOR of its eight 6-bit slices, a[5:0] ^ a[11:6] ^ ... ^ a[47:42]. Lookups
are made in packet order, and each decision depends only on the lookups
before it, never on how far an earlier job has got:

- A valid way that holds the job's address is chosen. The job merges when
  the way's epoch equals the job's and its age (job timestamp minus stored
  timestamp, modulo 2^32) is at most ``AGE_LIMIT``. Otherwise it restarts.
- Otherwise the job restarts in a victim way: the lowest-numbered invalid
  way, else the lowest-numbered way whose epoch differs or whose age exceeds
  ``AGE_LIMIT``, else the least recently used way. The choice is made over
  all four ways. When it falls on a way whose earlier write-back has not
  completed, the lookup waits for that write-back.
- The chosen way becomes the most recently used way of its set.

A merge forms a * C + P with a = 1 - 2^-``FORGET_SHIFT``, and the count
becomes min(a * count + 256 * N_SNAP, 65535) in units of 1/256. A restart
takes P and 256 * N_SNAP. The exact arithmetic is given in the context
store's microarchitecture document.

A tag's packets arrive on hopping channels, and a context merges them all.
The search steers with the context's trace-weighted wavelength scale. The
source count discounts the eigenvalue that the range of the context's channel
scales can add beside one source, with the gain in ``SPREAD_GAIN``, as the
order unit specification (section Source count) gives.

An abort finishes a context write-back that has started. Every context whose
lookup was made and whose write-back had not started is invalidated, so the
tag's next packet restarts. Then no way waits on a write-back any more. Reset
invalidates every context at once, and an epoch wrap invalidates every context
at its place in the lookup stream (see Banks, loads and commits). A context
that is not looked up for two periods of 2^30 microseconds is invalidated by
the wrap sweep, so its age can never alias.

Angle tracking
--------------

The engine keeps an angle track for each of the 256 context slots and
reports it in beat 7 of every solve record. The track follows the tag that
owns the slot. It smooths the peaks of successive packets with an
alpha-beta filter on unit direction vectors and keeps following the tag
through packets whose peaks do not match. Enable it with
``TRACK_CTRL.ENABLE``. With tracking disabled, every beat 7 is zero and the
tracks are left as they are.

A record takes part when its job is a solve job with at least one peak
(``ST_OK``) and had ``ENABLE`` set at its grant. The track of the job's
context slot (the slot its lookup chose) is then read and written back, and
beat 7 gives the result. Every other record has beat 7 zero and leaves the
tracks unchanged: error, no-source, accumulate-only and ABORTED records,
and solve records of jobs granted with tracking disabled.

.. list-table:: Tracking registers (job parameters, captured at the grant)
   :header-rows: 1

   * - Register
     - Field
     - Meaning
   * - ``TRACK_CTRL``
     - bit 0 ``ENABLE``, 15:8 ``ALPHA``, 23:16 ``BETA``
     - ALPHA / 256 is the position gain and BETA / 256 the rate gain
   * - ``TRACK_GATE``
     - 15:0
     - association gate, the largest distance from the prediction to a
       peak, in units of 2^-16 of the sum of the absolute differences of the
       unit vectors, so the reset value 0x1000 admits a peak 2.1 to 3.6
       degrees from the prediction, depending on the direction of the error
   * - ``TRACK_MISSES``
     - 3:0
     - misses in a row that a track coasts through before it restarts
   * - ``TRACK_TIMEOUT``
     - 31:0
     - a track whose last record is older than this, in microseconds, is
       restarted
   * - ``TRACK_DT_MIN``
     - 23:0
     - the rate is updated only across a gap of at least this many
       microseconds
   * - ``TRACK_HORIZON``
     - 23:0
     - the prediction extends over at most this many microseconds

Ownership
~~~~~~~~~

A track belongs to the device address and epoch it holds. A record starts a
new track (``TRK_STATE`` 1) from its peak 0 when the slot's track is not
valid, or holds another device address or epoch, or when the difference of
the record's timestamp and the track's last timestamp, modulo 2^32, is
greater than ``TRACK_TIMEOUT``. A commit therefore starts every tag's track
again, as it restarts the contexts, and a tag that takes over a slot from an
evicted one starts its own.

Otherwise the track predicts the direction at the record's timestamp and
takes the peak nearest the prediction. When that peak lies within
``TRACK_GATE``, the track is updated from it (``TRK_STATE`` 2, ``TRK_PEAK``
its index). When no peak lies within the gate, the track coasts on its
prediction (``TRK_STATE`` 3) and counts a miss. A record that misses once
more after ``TRACK_MISSES`` misses in a row restarts the track from peak 0.
The arithmetic, every width and every rounding are given in the track unit
specification, and the bit-true model follows it.

``TRK_AZ`` and ``TRK_EL`` give the track's direction after the record. The
elevation stops at the horizon (900) when a coasting track would pass it.

Order and aborts
~~~~~~~~~~~~~~~~

Tracks are updated in packet order, and a slot's track sees the slot's
owners in the order in which the context store assigned the slot, so every
record's beat 7 is a function of the records before it and of the aborts,
resets and epoch wraps between them, and not of timing.

An abort invalidates the track of every job that gets an ABORTED record and
whose ``CTX_LOOKUP`` bit is set, whether or not the job's track update had
been made. That tag's next solve record starts a new track. A record that
completes normally across an abort keeps its update. A reset invalidates
every track. When the epoch counter wraps from 0xFFFF to 0, every track of
epoch 0 is invalidated, and a track that no record has written for 2^31
microseconds is invalidated by a periodic sweep, as contexts are. Tracks
therefore never revive across the wrap of the timestamp or of the epoch.

Moving tags
~~~~~~~~~~~

The context store averages a tag's covariance over about 2^``FORGET_SHIFT``
packets, which lags behind a moving tag. To track a moving tag, set
``AGE_LIMIT`` below the tag's packet interval, so each packet restarts its
context and the track filter does the averaging. Keep ``TRACK_DT_MIN``
above the spacing of packets inside a burst (BLE sends CTEs in bursts a few
hundred microseconds apart): the rate is then learnt from the gaps between
bursts, and angle noise over a short gap does not turn into a false rate.
``TRACK_HORIZON`` limits how far a track coasts on its rate. A new track
starts with zero rate, so its first prediction lags a moving tag by a whole
packet interval of motion: make ``TRACK_GATE`` admit that motion (the reset
value admits about 2 degrees, and a tag that moves 3.4 degrees a packet needs
0x2000), or the track coasts and restarts without locking on.

Job control
-----------

``ENABLE`` lets packets be granted. Clearing it stops granting at the next
packet boundary, and the jobs already in the table finish normally.

``DRAIN`` also stops granting at the next packet boundary. ``STATUS.DRAINED``
is 1 in every cycle in which ``DRAIN`` is 1, no packet is open and the job
table is empty. ``IRQ_STATUS.DRAINED`` is set at the edge that ends the first
cycle of such a run, so a read whose first access cycle is that cycle returns
``STATUS.DRAINED`` as 1 and ``IRQ_STATUS.DRAINED`` still as 0, and ``irq``
rises one edge later if the source is enabled. A run that starts again after
``DRAIN`` was cleared and set sets the interrupt again. Clear ``DRAIN`` to
resume.

Writing 1 to ``ABORT`` stops the engine. The edge that performs the write
clears ``CTRL.ENABLE``, so no packet is granted after the write's first access
cycle until the cycle after the edge that performs the next write of
``ENABLE`` as 1. The datapath takes the abort in the second cycle after the
write edge, called the abort cycle below. In the abort cycle:

- the datapath drops every job and clears its buffers;
- a record whose ``m_axi_awvalid`` has risen in the abort cycle or earlier
  completes and retires with its normal status;
- every other job in the table retires with an ``ST_ABORTED`` record, in
  order, with ``CTX_WRITTEN`` telling whether its context write-back had
  completed and ``CTX_LOOKUP`` whether its context lookup had been made;
- the packet being received (granted, its TLAST not yet out of the port
  stage) is consumed to its TLAST and gets an ``ST_ABORTED`` record like the
  others.

A first beat that waits in the port stage at the abort does not belong to a
job yet. It stays in the stage and is granted, with the bank and epoch then
active, after the next ``ENABLE``.

``CTX_LOOKUP`` is 1 when the job's context lookup was made in a cycle before
the abort cycle. No lookup is made in the abort cycle: a lookup that would be
made in it or later, including one that waits on a pinned victim, is
dropped and its flag stays 0. The lookup reports to the job table one cycle
after it is made, so a lookup made in the cycle before the abort cycle is
reported in the abort cycle and still counts. The flag is kept in the job's
entry, and the writer copies it into the record. A lookup that was made leaves
a context that the abort then invalidates unless its write-back had started,
as the context store section describes.

ABORTED records are released 64 cycles after the abort cycle, so that a
context write-back that had started has completed and is reported.
``ABORT_BUSY`` stays set until the last of them has retired.

An ABORTED record carries ``SEQ``, ``STATUS``, ``BANK``, ``EPOCH``,
``DUAL``, ``CTX_WRITTEN`` and ``CTX_LOOKUP`` as described above, and the header fields
``DEV_ADDR``, ``CHANNEL``, ``CTE_LEN``, ``SLOT_2US`` and ``TIMESTAMP`` as
received in the packet's header beats, also when those beats arrived after
the abort. A header field whose beat never arrived is zero, as in an error
record. Every computed field is zero: ``N_SRC``, ``N_SNAP``,
``CTX_RESTART``, ``OFFSET_STEP``, ``REF_OUTSIDE``, ``COUNT``, the three peaks, the four
quality fields of beat 6 and the track fields of beat 7.

Records and the ring
--------------------

A record is 64 bytes, written as one burst of eight 64-bit beats. Beat b is at
byte 8b of the record, and fields are little-endian. Reserved fields are zero.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 15:0
     - ``SEQ``, sequence number of the packet
   * - 0
     - 23:16
     - ``STATUS``, see below
   * - 0
     - 25:24
     - ``N_SRC``, peaks reported, 0 to 3, at most the source count D of the
       eigenvalues (fewer when search drops a peak close to a better one)
   * - 0
     - 28:26
     - ``N_SNAP``, snapshots used, 0 to 4, each of one polarization: W in a
       single bank and 2W in a dual bank (see IQ stream)
   * - 0
     - 29
     - ``CTX_RESTART``, the context restarted instead of merging
   * - 0
     - 30
     - ``CTX_WRITTEN``, the context write-back completed
   * - 0
     - 31
     - ``BANK``, bank of the job
   * - 0
     - 47:32
     - ``EPOCH``, epoch of the job
   * - 0
     - 53:48
     - ``CHANNEL``
   * - 0
     - 58:54
     - ``CTE_LEN``
   * - 0
     - 59
     - ``SLOT_2US``
   * - 0
     - 60
     - ``CTX_LOOKUP``, the context lookup was made
   * - 0
     - 61
     - ``DUAL``, the job's bank is a dual bank, in every record of the job
   * - 0
     - 62
     - ``REF_OUTSIDE``, the reference port's position p0 in the first sweep
       lies outside the working bands of the drift unit specification for
       the job's mode and slot length. 0 when drift made no estimate (a
       packet rejected by ingest, ``ST_ERR_SAT`` or ``ST_ERR_POWER``)
   * - 1
     - 47:0
     - ``DEV_ADDR``
   * - 1
     - 63:48
     - ``OFFSET_STEP``, signed phase step in turns per microsecond (16
       fraction bits)
   * - 2
     - 31:0
     - ``TIMESTAMP``
   * - 2
     - 47:32
     - ``COUNT``, effective snapshot count after the merge, 8 fraction bits
   * - 3, 4, 5
     - 11:0
     - ``AZ`` of peak 0, 1, 2 in 0.1 degree, 0 to 3599
   * - 3, 4, 5
     - 25:16
     - ``EL`` of the peak in 0.1 degree from zenith, 0 to 900
   * - 3, 4, 5
     - 63:32
     - ``COST`` of the peak
   * - 6
     - 15:0
     - ``LOG2_LMAX``, log2 of the largest eigenvalue (8 fraction bits)
   * - 6
     - 31:16
     - ``LOG2_LNEXT``, log2 of eigenvalue D + 1
   * - 6
     - 47:32
     - ``LOG2_NOISE``, log2 of the mean noise eigenvalue
   * - 6
     - 63:48
     - ``MDL_MARGIN``
   * - 7
     - 11:0
     - ``TRK_AZ``, azimuth of the tag's track in 0.1 degree, 0 to 3599
   * - 7
     - 25:16
     - ``TRK_EL``, elevation of the track in 0.1 degree from zenith, 0 to 900
   * - 7
     - 27:26
     - ``TRK_STATE``, 0 none, 1 new, 2 updated, 3 coasted
   * - 7
     - 29:28
     - ``TRK_PEAK``, the peak that updated the track
   * - 7
     - 39:32
     - ``TRK_UPDATES``, updates since the track started, saturating at 255
   * - 7
     - 63:48
     - ``TRK_RESIDUAL``, distance from the prediction to the nearest peak,
       saturating at 65535 (see Angle tracking)

Beat 7 was reserved before release 1.2, and its other bits are zero. Bits 61
and 62 of beat 0 were reserved in release 1.0. A single bank's
records have ``DUAL`` clear, and ``REF_OUTSIDE`` set when p0 lies outside the
band for single banks.

Peaks are ranked by cost, and a peak at or past ``N_SRC`` is all zero. Fields
that the job never reached (the offset step of a header error, the count of a
packet rejected before the context store) are zero.

.. list-table:: Record status (``sdw_status_e``)
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ``ST_OK``
     - Solved, 1 to 3 peaks
   * - 0x01
     - ``ST_NO_SOURCE``
     - Solved, no source found (``N_SRC`` 0)
   * - 0x02
     - ``ST_ACCUMULATED``
     - Merged into the context without a solve
   * - 0x03
     - ``ST_ABORTED``
     - Dropped by an abort (fields as in Job control)
   * - 0x10 to 0x13
     - ``ST_ERR_HEADER``, ``ST_ERR_LENGTH``, ``ST_ERR_TRUNC``, ``ST_ERR_ANTENNA``
     - Rejected by ingest
   * - 0x20 to 0x23
     - ``ST_ERR_SAT``, ``ST_ERR_POWER``, ``ST_ERR_OFFSET``, ``ST_ERR_COHERE``
     - Rejected by drift

A solve job is one whose merged count reaches ``MIN_COUNT`` with
``FORCE_ACC`` clear. Its record carries the search result, the quality
metrics, the count and the context flags. An accumulate-only record carries
the count and the context flags, with ``CTX_WRITTEN`` set.

The ring
~~~~~~~~

The ring holds 2^``RING_SIZE`` records from ``RING_BASE``. HEAD counts the
records written and TAIL the records software has consumed, both as
free-running 32-bit counters. A record goes to RING_BASE + 64 * (HEAD mod
size). The occupancy is HEAD - TAIL modulo 2^32, and the ring is full when it
equals the size. HEAD advances by one when the record's write response is
OKAY, in the cycle after the response.

A ``RING_TAIL`` write is accepted when (new TAIL - TAIL) modulo 2^32 is at most
the occupancy, so TAIL never passes HEAD and never moves back.

When the ring is full and ``DROP_MODE`` is 0, the writer waits, and so the
whole engine stalls back to ``s_axis_tready`` once the job table is full.
``RING_FULL_EVENTS`` counts each record that waited on the full ring, and
``RING_STALL_CYCLES`` each cycle it waited. With ``DROP_MODE`` set, a record
that finds the ring full is dropped, its job retires, ``RING_DROPS`` counts
it and ``DROP`` is set, and it counts in neither of the two. A record that
waits on the full ring when ``DROP_MODE`` is set is dropped at once and keeps
the counts it has. A dropped record still counts in ``REC_COUNT`` and, with
an error status, in ``ERR_COUNT``.

A write response other than OKAY sets ``WRITE_ERR`` in ``STATUS`` and
``IRQ_STATUS``, and HEAD stays. The writer is halted, with the job still at
the head of the table, until software writes 1 to ``IRQ_STATUS.WRITE_ERR``.
The writer then writes the same record to the same slot again.

Interrupt
---------

``irq`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both
set. Every source is sticky until written with 1.

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Set when
   * - 0
     - ``WATERMARK``
     - Every cycle the occupancy is at or above a nonzero ``RING_WATERMARK``
   * - 1
     - ``LOAD_DONE``
     - A load completed and its bank is READY
   * - 2
     - ``LOAD_ERR``
     - A load failed or a start was refused
   * - 3
     - ``COMMIT_DONE``
     - A flip happened
   * - 4
     - ``COMMIT_ERR``
     - A commit was refused or dropped
   * - 5
     - ``DRAINED``
     - ``STATUS.DRAINED`` rose
   * - 6
     - ``WRITE_ERR``
     - A record write got an error response; clearing it releases the writer
   * - 7
     - ``DROP``
     - A record was dropped

Reset
-----

The block has one clock and one reset. ``rst_n`` is synchronized inside, and
the block leaves reset on the second rising edge of ``clk`` after ``rst_n``
rises. Reset clears every register to its reset value, empties the job table
and every buffer, sets both banks FREE with no active bank, and zeroes HEAD,
TAIL, EPOCH, the sequence number and every counter. The calibration and table
contents are not cleared, and they cannot be used until a bank is loaded.

While reset is asserted, and until it has been released through the
synchronizer, no port accepts a transfer: ``s_axis_tready`` and ``pready`` are
low, and the AXI4 manager drives every valid and ready low. A reset in the
middle of traffic abandons the packet being received, the beats in the port
stage, every job and any burst on the AXI4 manager. The first cycle after
reset is the cycle that follows the edge at which the block leaves reset. In
that cycle each port behaves as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - First cycle after reset
   * - IQ stream
     - ``s_axis_tready`` is low, and a beat offered in this cycle waits.
       ``s_axis_tready`` is high from the next cycle, and the stage takes up to
       two beats, which then wait for a bank to be committed and ``ENABLE``
       to be set
   * - APB read or write
     - A transfer whose setup phase is this cycle completes normally, with
       ``pready`` high in its second access cycle. A read returns the reset
       value, and a write is performed. A transfer that is in its access
       phase when reset ends is treated as if its setup phase were this
       cycle, so it completes two cycles later
   * - AXI4 write channels
     - ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready`` are low.
       ``m_axi_bready`` is high only while the writer waits for the response
       of its own burst, after its address and last data beat were accepted
   * - AXI4 read channels
     - ``m_axi_arvalid`` and ``m_axi_rready`` are low, and ``m_axi_rready``
       stays low until a load is started

A response to a burst abandoned by the reset is therefore never accepted
while nothing is outstanding. It waits on the bus, and the block would take
it as the response to its next burst of the same kind. The subordinate must
be reset with the block, or drop every outstanding transfer when it sees
``rst_n`` asserted, and a memory model in a testbench must do the same.
