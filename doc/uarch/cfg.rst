Registers and banks (sdw_cfg)
=============================

Cfg holds the APB4 register file, the two table banks, the table loader and
the interrupt. The registers, bank states, image layout and the rules for
loads and commits are given in the port and register specification. This
document adds the cycle behaviour at the unit ports.

APB front end
-------------

The front end has three phases. In the first cycle with ``psel`` high while
it is idle, it captures ``paddr``, ``pwrite``, ``pwdata``, ``pstrb`` and the
difference ``pwdata - TAIL``. In the next cycle it decodes the captured
request and performs it at that cycle's closing edge, registering ``prdata``
and ``pslverr``, and it sets the ``pready`` flop. In the third cycle
``pready`` is high, and the front end returns to idle when ``penable`` is high
or ``psel`` has fallen. ``pready`` is a flop, so no path runs from ``psel`` or
``penable`` to it. A transfer with
``penable`` already high when the front end is idle (after reset) is captured
the same way.

The ``RING_TAIL`` check compares the captured difference with a registered
copy of HEAD - TAIL, which lags HEAD by one cycle.

Control to the job table
------------------------

Every field of ``cfg_sched_ctrl`` is a flop. ``abort`` is high for exactly the
one cycle after the edge at which an ``ABORT`` write is performed, and the same
edge clears ``ENABLE``. ``hold`` is registered from "a commit is pending and
its bank is READY" and is cleared at the flip edge. A commit of a LOADING bank
therefore holds nothing back until the load completes, and a failed load drops
the commit before any hold. The flip takes place at
the edge of a cycle in which ``hold`` is 1 and ``sched_cfg_stat.pkt_open`` is
0. At that edge ``bank``, ``bank_valid``, ``dual`` and ``epoch`` change
together and ``hold`` falls, so the first grant after a flip carries the new
bank, its DUAL bit and the new epoch. ``dual`` is a copy of the committed
bank's DUAL bit taken at the flip edge, which is safe because a READY bank's
tables do not change. ``cfg_ctx_epoch_wrap`` is high in the cycle after a flip whose new
epoch is 0, and ``cfg_ctx_epoch_zero`` is high while a bank is active with
epoch 0, which can only be reached by a wrap.

``track`` holds the six tracking registers in the layout of
``sdw_track_param_t``. Like ``param``, it changes at the edge that performs
the write, and the job table captures it at the grant as the port and
register specification describes (section Parameters). A write keeps only
the register's fields and drops the other bits. ``cfg_track_epoch_wrap`` is
driven by the same flop as ``cfg_ctx_epoch_wrap``, so track and the context
store see the wrap in the same cycle.

A DRAINING bank becomes FREE at the edge of a cycle in which its bit of
``sched_cfg_stat.bank_busy`` is 0.

Tables
------

Both banks of ``cfg_all_tab`` and ``cfg_all_dual`` are flops that change only
while their bank is LOADING. The loader fills the fields as the image's beats
arrive (beat i of the image is at byte 8i):

.. list-table::
   :header-rows: 1

   * - Beats
     - Field
   * - 0
     - ``sweeps`` from bits 3:0, ``el_steps`` from 12:8, ``ref_ant`` from
       20:16, ``smooth`` from 24, ``cfg_all_dual.dual`` from 25
   * - 1 to 4
     - ``pos_x[2j]``, ``pos_y[2j]``, ``pos_x[2j+1]``, ``pos_y[2j+1]`` from bits
       15:0, 31:16, 47:32, 63:48 of beat 1 + j
   * - 5 and 6
     - ``sub_x[2j]``, ``sub_y[2j]``, ``sub_x[2j+1]``, ``sub_y[2j+1]`` from bits
       15:0, 31:16, 47:32, 63:48 of beat 5 + j
   * - 8 to 23
     - ``scale[4j+m]`` from bits 16m+15:16m of beat 8 + j
   * - 24 to 27
     - ``map[8j+m]`` from byte m of beat 24 + j: ``valid`` from bit 7, ``elem``
       from bits 3:0, ``cfg_all_dual.pol[8j+m]`` from bit 4
   * - 32 to 543
     - polarization 0 calibration, see below
   * - 544 to 1055
     - polarization 1 calibration, read only for a dual image

Beats 7 and 28 to 31 are read and ignored. The control word check of the
loader does not look at ``smooth`` or DUAL, so either value loads. The ctrl
testbench compares ``smooth``, ``sub_x``, ``sub_y`` and the polarization
tables of every loaded bank with its random image, as it does the other
fields.

``cfg_all_dual`` drives each ``pol`` bit as the stored map bit AND the bank's
DUAL bit, so a single bank shows polarization 0 on every port whatever bit 4
of its map bytes holds. Release 1.0 images may have that bit set, and ingest
and drift need not mask it. DUAL has an asynchronous reset, so both banks read
as single banks until their first load. The other table flops have none.

Calibration
-----------

Each bank has two ``sdw_ram_sp`` of 256 words by 128 bits, one per
polarization, so cfg holds four ``fakeram_256x128`` macros. Macro 2b + p
holds the polarization p table of bank b. Word w of a macro holds entries
4w to 4w+3 of its table, entry 4w+m in bits 32m+31:32m. The calibration beats
are counted from beat 32 (c = i - 32): beat 32 + 2w' is held in a register
and written together with the next beat as word w' mod 256 of the macro of
polarization w' / 256, the even beat in bits 63:0. The polarization 1 table
at byte 0x1100 therefore fills the second macro with no change to the
gathering.

A request on ``drift_cfg_cal_valid`` in cycle t is registered, reads word
``addr[9:2]`` of the macro of bank ``bank`` and polarization ``addr[10]`` in
cycle t+1, and ``cfg_drift_cal_coef`` shows entry ``addr[1:0]`` of that word
in cycle t+2 (``CAL_RD_LAT``). Requests may come every cycle. A request for a
LOADING bank, or for polarization 1 of a single bank, is a design fault and
is asserted against. The coefficient output holds its value until the next
request's data arrive.

Loader
------

A load start copies ``LOAD_ADDR`` (bits 2:0 zero) into the burst address and
544 into the remaining beat count. The address engine then repeats, while
beats remain and no error has been seen: in one cycle it computes the burst
length as the least of 16, the remaining beats and 512 minus address bits
11:3, and in the next it drives ``m_axi_arvalid`` with ``arlen`` = length - 1
until ``m_axi_arready``. The address then grows by 8 times the length. Bursts
may be outstanding without limit, and ``m_axi_rready`` is high for the whole
load, so read data is never stalled.

The length of a dual image is known only from its control word. In the
cycle after beat 0 is registered, if it has DUAL set and the load has not
failed, 512 beats are added to the remaining count. The address engine does
not end the load while the count is zero and beat 0 has not been seen, so
a dual image is read as 1,056 beats in one run of bursts and a release 1.0
image as exactly 544, never a beat past its 4,352 bytes. The two counts are
the parameters ``IMAGE_BEATS`` and ``IMAGE_DUAL_BEATS`` of ``sdw_cfg``, which
only the formal proofs shorten (to 2 and 4).

Read beats are counted from 0. Each beat is registered with its index and
written into the bank in the next cycle. A beat with ``rresp`` other than
OKAY, or beat 0 with a bad control word, marks the load failed and stops the
address engine. The load ends when every issued beat has returned: the bank
becomes READY with ``LOAD_DONE``, or FREE with ``LOAD_ERR`` on a failure.
``m_axi_rlast`` must match the last beat of each burst (asserted).

Interrupt
---------

``IRQ_STATUS`` bits are set by one-cycle events and cleared by writing 1. A set
and a clear at one edge leave the bit set. ``WRITE_ERR`` is set on the rising
edge of ``wr_cfg_stat.write_err``, ``DRAINED`` on the rising edge of
``sched_cfg_stat.drained`` and ``WATERMARK`` in every cycle in which
``RING_WATERMARK`` is not zero and the registered occupancy is at or above
it. Writing 1 to bit 6
also pulses ``cfg_wr_clear_err`` in the next cycle. ``irq`` is registered from
the AND of ``IRQ_STATUS`` and ``IRQ_ENABLE``.

Counters
--------

``PKT_COUNT``, ``REC_COUNT`` and ``ERR_COUNT`` count the ``granted``,
``retired`` and ``retired_err`` pulses of ``sched_cfg_stat``. They are 32-bit
and wrap.
