Covariance accumulator (sdw_cov)
================================

The covariance unit sums the outer products of a packet's snapshots into the
upper triangle of a 16x16 Hermitian matrix and hands the matrix to rvt in a
block-floating format with one shared exponent. Sixteen complex
multiply-accumulators (CMACs) work one per column. A complete snapshot is
accumulated row by row, so in the cycle that processes row i, CMAC j (for
every j >= i) adds x(i) conj(x(j)) to R(i, j). A snapshot takes sixteen
cycles, which matches an input of one sample a cycle. Each polarization has
two snapshot buffers, four in all, so one snapshot of a polarization can be
collected while the previous one waits or is accumulated. A dual bank's sweep
of 32 samples completes one snapshot of each polarization, and both are
accumulated into the one covariance. The order in which a map interleaves the
ports does not matter, because each sample is written to the buffer of its
own polarization at its element's place.

At the end of a good packet the accumulators are normalized in one pass of
34 cycles, four complex entries a cycle, into an output buffer that streams
the matrix to rvt. The accumulators are then free for the next packet.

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
   * - ``drift_cov_valid``, ``cov_drift_ready``, ``drift_cov_smp``
     - in, out, in
     - ``sdw_cal_smp_t``
     - Samples and end-of-packet markers.
   * - ``cov_rvt_valid``, ``rvt_cov_ready``, ``cov_rvt_beat``
     - out, in, out
     - ``sdw_cov_beat_t``
     - Seventeen matrix beats per good packet.
   * - ``cov_sched_end_valid``, ``cov_sched_end``
     - out, out
     - ``sdw_end_evt_t``
     - One end event per packet.

Input stream
------------

A packet arrives as the samples of its whole sweeps followed by one
end-of-packet marker (``eop`` = 1). A single bank's sweep is one snapshot of
sixteen samples of polarization 0. A dual bank's sweep is 32 samples in which
every (``pol``, ``elem``) port occurs exactly once, in any order that may
change from sweep to sweep. On a sample only ``pol``, ``elem``, ``i`` and
``q`` are used. On a marker only ``tag``, ``err`` and ``n_snap`` are used. The
samples of each polarization are counted separately, and the sixteenth of a
polarization completes a snapshot of that polarization. Samples of incomplete
snapshots when the marker arrives are discarded, which can only happen in a
packet with an error. A packet brings at most two snapshots of each
polarization, because ``n_snap`` is at most 4.

Arithmetic
----------

Let x(e) = I(e) + j Q(e) be the sample of element e in a snapshot, with
16-bit signed I and Q (the ``i`` and ``q`` fields). All arithmetic is on exact integers in units of the
raw product LSB (the product of two input LSBs).

Products
   CMAC j forms the four 16x16 signed products of x(i) and x(j), 32 bits each,
   and from them x(i) conj(x(j)):

   - re = I(i) I(j) + Q(i) Q(j)
   - im = Q(i) I(j) - I(i) Q(j)

Accumulators
   Every upper-triangle entry R(i, j) has a 40-bit signed real and a 40-bit
   signed imaginary accumulator (``COV_ACC_W``). The diagonal has no
   imaginary accumulator, because its imaginary part is exactly zero. The
   packet's matrix is R(i, j) = sum over its snapshots of both polarizations
   of re and im, in 40-bit two's complement. The sum is exact, so the order in
   which snapshots complete does not change it. A snapshot adds at most 2^31 to any component, so no sum
   of up to 255 snapshots wraps (a packet has at most four).

Clearing
   The first snapshot of a packet loads its products into the accumulators
   instead of adding them. This clears the array without a clear cycle.
   After reset, after an abort and after every end-of-packet marker the next
   snapshot is a first snapshot.

Exponent
   Let D be the largest diagonal entry, and p the bit position of its
   leading one (equal to the leading one of the bitwise OR of the sixteen
   diagonal entries, because they are never negative). The shared exponent
   is e = p - 21 (``MANT_LEAD_BIT`` = 21), a signed 8-bit value
   (``EXP_W``) between -21 and 18. When D is 0, or the packet brought no
   complete snapshot, p is taken as 0, so e = -21, and every mantissa is 0.

Mantissas
   Each real and imaginary component v becomes a 24-bit signed mantissa
   (``MANT_W``) m = round(v 2^-e), so that v is approximately m 2^e:

   - for e <= 0, m = v 2^-e exactly (a left shift);
   - for e > 0, m = floor((v + 2^(e-1)) / 2^e), which rounds halves toward
     plus infinity.

Range
   Because D < 2^(p+1), D 2^-e < 2^22, and every component of a positive
   semidefinite matrix is at most D in magnitude. A rounded mantissa therefore
   lies in [-2^22, 2^22], and the diagonal in [2^21, 2^22] for the largest
   entry and [0, 2^22] for the others. The value 2^22 occurs when a component
   within half an LSB of 2^(p+1) rounds up. Bit 22 holds that carry, so it
   never reaches the sign bit 23. For example, a largest diagonal of
   2^31 - 1 gives p = 30, e = 9 and a mantissa of exactly 2^22.

Output
------

The 136 entries leave in the upper-triangle row-major order of the unit
connections document: entry (i, j) has index k = 16i - i(i-1)/2 + (j - i),
and beat b carries entries 8b to 8b+7 in lanes 0 to 7.

.. list-table:: ``sdw_cov_beat_t`` fields
   :header-rows: 1

   * - Field
     - Value
   * - ``tag``
     - ``tag`` of the packet's marker
   * - ``beat``
     - b, 0 to 16
   * - ``last``
     - 1 when b = 16
   * - ``exponent``
     - e
   * - ``n_snap``
     - ``n_snap`` of the packet's marker
   * - ``re[l]``, ``im[l]``
     - mantissas of entry 8b + l (``im`` is 0 on the diagonal)

Every packet gives one ``cov_sched_end`` with ``slot`` = ``tag.slot``,
``status`` = ``err`` and ``n_snap`` of its marker. A packet whose marker
carries ``ST_OK`` also gives 17 beats. A packet with any other status gives
no beats, and its sums are dropped.

Cycle behaviour
---------------

Input
   ``cov_drift_ready`` is low during reset and in the first cycle after it.
   Otherwise it is high when a beat is offered, the six-entry queue of
   pending snapshots and markers has room and the offered beat is a marker, or a sample whose
   polarization's next buffer is free. Ready is thus a function of flops,
   of ``drift_cov_valid`` and of the ``eop`` and ``pol`` fields of the offered
   beat, and never of the payload of an empty drift FIFO, so a sample of one
   polarization is taken while both buffers of the other wait for their
   passes. A completed snapshot, tagged with its buffer, and every marker
   enter the queue, which is served in order.

Refusal
   A sample is refused only when both buffers of its polarization hold
   complete snapshots whose passes have not yet issued row 15, or when the
   six-entry queue is full. A packet that finds its four buffers free and at
   most one entry in the queue at its first sample is never refused, whatever
   its port order, because it fills at most two buffers of each polarization
   and adds at most five entries to the queue. The buffers of the packet before are
   free once its passes are done, and the next packet's passes wait for the
   normalization lead, as below.

Accumulation pipeline
   A snapshot at the head of the queue is issued one row a cycle, rows 0 to
   15 in order, from the buffer named by its queue entry, with no gap between
   snapshots. A row issued in cycle c has its products registered at the end
   of cycle c+1 and is added into the accumulators at the end of cycle c+2.
   The snapshot buffer is free again from the cycle after its row 15 is
   issued. A dual sweep of 32 samples needs two passes of 16 cycles, so the
   passes keep up with one sample a cycle for any port order.

Error marker
   A marker with an error status at the head of the queue is removed in one
   cycle, its end event is valid in the next cycle, and the next snapshot is
   marked first.

Good marker
   A marker with ``ST_OK`` at the head waits until no row is in the product
   or accumulate stage and the output buffer has sent the previous matrix.
   In that cycle the exponent is computed and the marker is removed. The end
   event is valid in the next cycle, in which the normalization pass also
   starts. The pass reads entries 4s to 4s+3 (half a beat) in its cycle s
   and writes them rounded into the output buffer one cycle later. A beat
   can leave from the cycle after its second half is written. Issue of the
   next snapshot may start 18 cycles after the pass starts. This is the
   shortest lead for which every row issued is accumulated only after the
   pass has read every entry of that row.

Output
   ``cov_rvt_valid`` is high while the output buffer holds a written beat
   that has not been sent, so the matrix leaves one beat every second cycle
   while the pass runs when ``rvt_cov_ready`` stays high. ``cov_rvt_valid`` and the payload
   depend on flops only (the payload through a 17-way select on a flop
   pointer).

With an idle unit and no backpressure, if you send a good packet whose last
sample is accepted in cycle a and whose marker follows in cycle a+1, you see
its end event in cycle a+20, beat 0 in cycle a+23 and beat b in cycle
a+23+2b (beat 16 in cycle a+55).

.. list-table:: Gaps between packets
   :header-rows: 1

   * - Case
     - Cycles without a row issue
     - Input stall in a continuous stream
   * - good packet, output buffer empty
     - 21
     - 20 cycles per packet on average, at most 21 in a row
   * - error packet
     - 1
     - none
   * - good packet, previous matrix not yet sent
     - 21 plus the wait for the output buffer
     - as long as rvt holds the previous matrix

The output buffer is empty 36 cycles after its pass starts when rvt takes
every beat at once. Packets with at least one snapshot reach their good
markers at least 37 cycles apart, so they never wait for it. A good marker
that follows another one with no snapshot between them waits for the output
buffer.

The gaps between packets are the same in both modes. The script
``dv/unit/cov/measure_refusals.py`` runs ``tb_cov`` on 60 packets of one or
two dual sweeps (or the same samples as single snapshots), with rvt always
ready and no gap inside a packet, and counts the refused cycles:

.. list-table::
   :header-rows: 1

   * - Port order
     - No idle cycle between packets
     - 16 idle cycles
     - 20 or 40 idle cycles
   * - Single bank, 16-sample snapshots
     - 1,161 (longest run 21)
     - 232
     - 0
   * - Dual, element blocks
     - 1,144 (longest run 37)
     - 199
     - 0
   * - Dual, alternating feeds
     - 1,137 (longest run 22)
     - 206
     - 0
   * - Dual, new random order every sweep
     - 1,138 (longest run 27)
     - 209
     - 0

Every refusal in these runs comes from the normalization gap between packets,
about 19 cycles a packet when packets follow each other without a gap, as in
a single bank. Drift cannot send a packet that closely behind the one before,
because it receives the whole next packet (8 reference beats and at least 17
switched beats) and estimates its offset before it sends a sample of it.

Abort and reset
---------------

``sched_all_abort`` clears the snapshot buffers, the queue, the rows in
flight, the normalization pass, the output buffer and the end event, at the
edge that ends the abort cycle. A transfer accepted in the abort cycle is
dropped with the rest. In the cycle after the pulse ``cov_rvt_valid`` and
``cov_sched_end_valid`` are low, and the next snapshot is a first snapshot.
No end event is produced for a packet cut by an abort. Reset does the same,
and keeps ``cov_drift_ready`` low as stated above. The accumulators, snapshot
buffers and output buffer are not reset.

Checks
------

The checker ``sdw_cov_chk`` is bound to the unit and asserts:

- the stream rules of both streams (valid held with a stable payload until
  accepted, no X on valid after reset);
- on the input, that a marker with ``ST_OK`` follows whole snapshots of both
  polarizations whose number equals its ``n_snap``, that no element repeats
  in a snapshot of one polarization, and that every sample and the marker of
  a packet carry the same tag;
- that no sample is written into a buffer that waits for its pass, that a
  pass starts only on a buffer holding 16 distinct elements, all of the
  buffer's polarization, and keeps its buffer for its 16 rows, and that a
  good marker leaves the queue after exactly ``n_snap`` passes of its packet,
  so no sample is lost;
- that every diagonal mantissa is at least 0 with a zero imaginary part, that
  every mantissa lies in [-2^22, 2^22], and that the largest diagonal
  mantissa of a matrix is in [2^21, 2^22] or the matrix is zero with
  exponent -21;
- that every beat of a matrix carries the same tag, exponent and n_snap, with
  beat numbers 0 to 16 and ``last`` on beat 16;
- that the first snapshot after reset, an abort or a marker is loaded, not
  added, and that no row of the next packet is issued before the
  normalization pass has read the last entry of that row (a row issued in
  cycle c is written back at the end of cycle c+2).

The checker's cover points are a 32-sample dual sweep in element blocks, in
alternating feeds and in any other order, both buffers of one polarization
full, buffers of both polarizations pending at once, and a refused sample. It
prints the hits of the dual cover points at the end of a run.

Implementation
--------------

The figures below are from ``make -C syn synth-block SDW_BLOCK=cov`` at the
slow corner, before placement, on the release 1.0 unit with two snapshot
buffers. They have not been taken again for the four buffers, which add 1,024
flops and widen the row and column selects from two to four buffers.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
   * - ``sdw_cov_array`` (CMACs, accumulators, row and pass selects)
     - 206,379
   * - ``sdw_cov`` (queue, exponent, normalization, output buffer)
     - 36,856
   * - Whole unit
     - 243,235

Most of the array is the 64 multipliers of the sixteen CMACs, at about 2,000
cells each, and their 32 three-input 40-bit adders, at about 800 cells each.
The requirements fix both. The normalization pass works on four entries a
cycle, which needs eight shifters instead of sixteen, because the solve rate
of one matrix every 8,000 cycles leaves ample room for a 34-cycle pass.

Unit test vectors
-----------------

The testbench ``tb_cov`` reads these files from ``+vec_dir``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``in_smp.hex``
     - Input stream, one ``sdw_cal_smp_t`` a line.
   * - ``abort.hex``
     - Input line numbers (0-based, hex, one a line, ascending) before which
       an abort pulse is given. The file exists and may be empty. A listed
       line starts a packet, and the line before it is a sample, not a
       marker.
   * - ``pace.hex``
     - Optional. Idle cycles before each input line (hex, one a line, one line
       per input line).
   * - ``out_beat.hex``
     - Expected ``sdw_cov_beat_t`` beats.
   * - ``out_end.hex``
     - Expected ``sdw_end_evt_t`` events.

Without ``pace.hex`` the testbench offers the input with random gaps and
holds ``rvt_cov_ready`` low at random. With ``pace.hex`` it keeps exactly the
given gaps, holds ``rvt_cov_ready`` high and fails the case if any beat is
refused. It samples ``cov_drift_ready`` at the clock edge, because ready
depends on the offered beat, and it reports the refused cycles of every run.
The one refused cycle of most unpaced cases is the first cycle after reset.

Before an abort the testbench stops the input, waits until every expected
beat and event of the packets completed so far has been seen, waits a random
number of cycles (0 to 40) and then gives the pulse. Depending on the seed,
every second cut is made by a three-cycle reset instead, which has the same
effect. The samples between the
last marker and the listed line form the head of a packet cut by the abort,
which has no marker and no expected output. Every other packet appears in the
expected files. The cases must cover a single
snapshot and four snapshots per packet, the largest diagonal just below a
power of two so that its mantissa rounds up to 2^22, an error packet
followed by a good one, back-to-back packets, an all-zero packet, an abort
in mid-packet, dual packets in element blocks, in alternating feeds and in a
new random order every sweep, and single and dual packets interleaved. The
case ``dual_random_orders`` is paced with 40 idle cycles between its 60
packets, fewer than drift can leave, and must show no refused beat.
