Interface specification
=======================

``csl_baseband`` is one synchronous block with one clock and one active-low
asynchronous reset. This document defines everything that can be seen at its
ports: the port timing, the register map, the channel commands, the ring
records and the outcome wherever two requests meet on one resource. The
arithmetic behind every value is in :doc:`numerics`.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 384 MHz clock, every flop on the rising edge
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously inside
   * - ``fe_valid``
     - in
     - 1
     - One front-end sample in this cycle
   * - ``fe_i``, ``fe_q``
     - in
     - 4 each
     - Sample, two's complement
   * - ``s_axil_aw*``
     - in/out
     - 
     - AXI4-Lite write address: ``awvalid``, ``awready``, ``awaddr[15:0]``,
       ``awprot[2:0]`` (ignored)
   * - ``s_axil_w*``
     - in/out
     - 
     - ``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``
   * - ``s_axil_b*``
     - in/out
     - 
     - ``bvalid``, ``bready``, ``bresp[1:0]``
   * - ``s_axil_ar*``
     - in/out
     - 
     - ``arvalid``, ``arready``, ``araddr[15:0]``, ``arprot[2:0]`` (ignored)
   * - ``s_axil_r*``
     - in/out
     - 
     - ``rvalid``, ``rready``, ``rdata[31:0]``, ``rresp[1:0]``
   * - ``m_axi_aw*``
     - out/in
     - 
     - AXI4 write address: ``awvalid``, ``awready``, ``awaddr[39:0]``,
       ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``, ``awcache[3:0]``,
       ``awprot[2:0]``
   * - ``m_axi_w*``
     - out/in
     - 
     - ``wvalid``, ``wready``, ``wdata[63:0]``, ``wstrb[7:0]``, ``wlast``
   * - ``m_axi_b*``
     - in/out
     - 
     - ``bvalid``, ``bready``, ``bresp[1:0]``
   * - ``irq``
     - out
     - 1
     - Level interrupt
   * - ``pps_out``
     - out
     - 1
     - Pulse per second from the sample counter

The AXI4 master has a single ID, so it has no ID ports and its responses
return in order. It has no read channels.

Sample input
~~~~~~~~~~~~

A sample is accepted in a cycle where ``fe_valid`` is high, ``CONTROL.INPUT_EN``
is set and at least ten cycles have passed since the previous accepted sample
(the previous one was accepted in cycle ``t - 10`` or earlier). A valid that
comes sooner is a protocol error: the sample is dropped, ``IC_PROTO_ERR``
counts it and ``ERR_STATUS.INPUT_PROTOCOL`` is set. With ``INPUT_EN`` clear,
``fe_valid`` is ignored altogether. Samples are counted from 0 after reset.

Reset
~~~~~

``rst_n`` resets the whole block, its AXI4-Lite slave and its AXI4 master.
AXI requires both ends of a link to reset together, so the system must reset
the interconnect ports on both links with ``rst_n``. During reset and in the
first cycle after it, ``awready``, ``wready``, ``arready``, ``bvalid`` and
``rvalid`` of the slave and every ``valid`` of the master are low, and samples
are ignored. An AXI4-Lite transaction presented in the second cycle after
``rst_n`` rises is accepted normally.

After reset every channel is stopped, both rings are disabled, the sample
count is 0, every register holds its reset value, and nothing is assumed about
RAM contents. A start writes the whole channel context, so no RAM content from
before the reset can reach a ring.

Block schedule
--------------

The cycle-exact rules below matter only to tests that place a command within
a few cycles of a channel's slot. Everything else is defined by sample count.

When the last sample of block ``k`` is accepted in cycle ``t``, the sweep of
block ``k`` starts in cycle ``t + 40``. Channel ``c`` is read for that block
in cycle ``t + 40 + c`` (its slot), and the pipeline writes its state back 31
cycles later. These figures are ``CSL_SWEEP_DELAY`` and ``CSL_SLOT_LATENCY``
in ``csl_pkg``. A stopped channel's slot reads and writes nothing.

A write is accepted in the cycle where both its address and data handshakes
are complete, and a read in the cycle of its address handshake (cycle ``a``
for either). A write to the ``CMD`` register, or to a compare control
register, takes effect in cycle ``a + 2``: its checks use the state of that
cycle, and a slot read in cycle ``a + 2`` or earlier does not see it. A read
of a register outside the register windows and the code memory returns the
state held in cycle ``a + 1``, except ``CH_STATUS`` and ``CH_LOOP``, which
return that of cycle ``a + 2``. For example, a ``TIME_LO`` read misses a
sample accepted in cycle ``a + 1``.

A slot's own effects on the channel's state reach the host at fixed points
after the slot read in cycle ``r``. An abort, a commit apply and its setup
version flip show from cycle ``r + 1``. The change from armed to waiting shows
from ``r + 2``. The changes from waiting to running (at the arm epoch) and from
stopping to stopped (at the last dump) are written back in cycle ``r + 31`` and
show from ``r + 32``, so a command decided before then still sees the old
state.

A loop status carried by an update that merges in the channel's slot read in
cycle ``r`` is held for ``CH_LOOP[c]`` from cycle ``r + 3``, and an accepted
start decided in cycle ``d`` holds 0 there from cycle ``d + 1`` until the
next such update.

Register map
------------

Registers are 32 bits wide at byte addresses. Every access must use all four
byte strobes. The slave answers SLVERR, with no effect and read data 0, for:

* an address that is not listed below, including reserved ranges;
* a write with ``wstrb`` other than ``4'hF``;
* a write to a read-only register;
* a write to ``BASE_LO``, ``BASE_HI`` or ``SIZE_LOG2`` of a ring that is
  enabled or still quiescing;
* a write to ``CTX_SEL`` naming a channel above 95;
* an access to a register window that the unit behind it refuses.

The slave handles one transaction at a time. When a read and a write arrive in
the same cycle the write is handled first. ``awprot`` and ``arprot`` are
ignored.

Access types: RW read-write, RO read-only, W1C write one to clear, WO
write-only (reads return 0).

Global
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x43534C42
     - Block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010100
     - Interface version 1.1
   * - 0x0008
     - ``CONFIG``
     - RO
     - 0x00008660
     - [7:0] channels (96), [11:8] correlators (6), [15:12] shape taps (8)
   * - 0x000C
     - ``CONTROL``
     - RW
     - 0
     - [0] ``INPUT_EN``
   * - 0x0010
     - ``TIME_LO``
     - RO
     - 0
     - Samples accepted, bits 31:0. Reading it latches bits 63:32 into
       ``TIME_HI``
   * - 0x0014
     - ``TIME_HI``
     - RO
     - 0
     - Bits 63:32 latched by the last ``TIME_LO`` read
   * - 0x0020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``DUMP_WATERMARK``, [1] ``DUMP_TIMEOUT``, [2] ``MEAS_DONE``,
       [3] ``PPS``, [4] ``STROBE``, [8] ``ERROR`` (RO, the OR of
       ``ERR_STATUS``), [16] ``ACQ_DONE``, [17] ``LOOP_EVENT``,
       [18] ``SYNC_EVENT``
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bit positions. ``irq`` is a register output that follows
       ``IRQ_STATUS`` and ``IRQ_ENABLE`` one cycle later, so it is high in
       every cycle after one in which an enabled status bit is set. A write of
       ``IRQ_ENABLE``, or a W1C write of ``IRQ_STATUS``, accepted in cycle
       ``a`` (see Block schedule) shows in the register from cycle ``a + 3``
       and in ``irq`` from cycle ``a + 4``
   * - 0x0028
     - ``ERR_STATUS``
     - W1C
     - 0
     - [0] ``DUMP_AXI``, [1] ``MEAS_AXI``, [2] ``DUMP_DROP``,
       [3] ``MEAS_DROP``, [4] ``INPUT_PROTOCOL``, [5] ``UPDATE_MISSED``,
       [6] ``START_LATE``, [7] ``START_BUSY``, [8] ``COMPARE_REFUSED``,
       [9] ``STROBE_REFUSED``, [10] ``CMD_REFUSED``, [11] ``LOOP_LATE``,
       [12] ``QUEUE_DROP``, [13] ``SHAPE_PAIR``
   * - 0x002C
     - ``REFUSE_COUNT``
     - RO
     - 0
     - Refused commands and compares, wrapping
   * - 0x0030
     - ``QUEUE_DROP_COUNT``
     - RO
     - 0
     - Dumps dropped whole at the dump queue, wrapping
   * - 0x0034
     - ``QUEUE_DROP_CHAN``
     - RO
     - 0
     - [6:0] ``CHANNEL`` of the first dump dropped at the queue since
       ``ERR_STATUS.QUEUE_DROP`` was last clear

``ACQ_DONE`` is set when an acquisition job posts its result,
``LOOP_EVENT`` when a loop update reports a lock loss or a cycle slip, and
``SYNC_EVENT`` when the dump side declares bit or secondary-code sync or a
sync failure. ``LOOP_LATE`` is an internal error: a loop update that could
not be posted before its target block, which is then not posted at all.
``SHAPE_PAIR`` is an internal error too: a flagged dump reached the record
builder with no shape entry, or with one of another channel or generation
(see Shape record).

``QUEUE_DROP`` is set when a dump finds the tracking path's dump queue full
and is dropped whole (the queue and the gap flag of the channel's next dump
are defined with the commands and records below). Each such drop adds one to
``QUEUE_DROP_COUNT``. ``QUEUE_DROP_CHAN`` takes the channel of a drop only
while ``QUEUE_DROP`` reads 0, so it names the first drop after firmware
cleared the bit and keeps it until the next clear. A drop in the cycle of the
clear counts as the first one. For example, drops on channels 5 and then 9
with the bit clear read back as ``QUEUE_DROP_CHAN`` 5 and a count raised by
2.

Time base
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0040
     - ``PPS_CMP_LO``
     - RW
     - 0
     - PPS sample count, bits 31:0
   * - 0x0044
     - ``PPS_CMP_HI``
     - RW
     - 0
     - Bits 63:32
   * - 0x0048
     - ``PPS_PERIOD``
     - RW
     - 38400000
     - Samples between pulses in periodic mode
   * - 0x004C
     - ``PPS_CTRL``
     - RW
     - 0
     - [0] ``ARM`` (write 1 to arm, reads 1 while armed), [1] ``PERIODIC``
   * - 0x0050
     - ``PPS_WIDTH``
     - RW
     - 38400
     - [23:0] pulse width in cycles, at least 1
   * - 0x0060
     - ``STB_CMP_LO``
     - RW
     - 0
     - Strobe sample count, bits 31:0
   * - 0x0064
     - ``STB_CMP_HI``
     - RW
     - 0
     - Bits 63:32
   * - 0x0068
     - ``STB_PERIOD``
     - RW
     - 38400
     - Samples between strobes in periodic mode, at least 16
   * - 0x006C
     - ``STB_CTRL``
     - RW
     - 0
     - [0] ``ARM`` (write 1 to arm, reads 1 while armed), [1] ``PERIODIC``,
       [2] ``ON_PPS``
   * - 0x0070
     - ``STB_COUNT``
     - RO
     - 0
     - Strobes taken, wrapping. A strobe's index is the count before it
   * - 0x0074
     - ``STB_LAST_LO``
     - RO
     - 0
     - Sample count of the last strobe taken, bits 31:0
   * - 0x0078
     - ``STB_LAST_HI``
     - RO
     - 0
     - Bits 63:32

``pps_out`` rises in the cycle after the PPS sample is accepted and stays high
for ``PPS_WIDTH`` cycles. Writing ``PPS_CTRL`` with ``ARM`` set arms the
compare, refused if the sample named by ``PPS_CMP`` has already been accepted
in cycle ``a + 2``. A periodic PPS adds ``PPS_PERIOD`` to the compare at each
pulse and stays armed. ``IRQ_STATUS.PPS`` is set at each pulse and holds
from the cycle after ``pps_out`` rises.

Writing ``STB_CTRL`` with ``ARM`` set arms the strobe at sample ``STB_CMP``.
It is refused if the sweep of the block holding that sample has started in
cycle ``a + 2``, or if ``PERIODIC`` is set with ``STB_PERIOD`` below 16.
Compares are latched at the start of each sweep, so a strobe reaches every
channel or none. A periodic strobe adds ``STB_PERIOD`` after each strobe. With
``ON_PPS`` set (and ``ARM`` set), a strobe is taken at every PPS sample, as
long as ``PPS_PERIOD`` is 16 samples or more. Compares are latched once a
block, so with a shorter period only the first PPS of a block gives a strobe,
and firmware must not set ``ON_PPS`` with such a period. A
refused arm leaves the compare disarmed, sets ``ERR_STATUS.COMPARE_REFUSED``
and counts in ``REFUSE_COUNT``. Writing ``ARM`` as 0 disarms. An arm takes
the compare and the period as they stand at its write, so a later write of
``PPS_CMP``, ``PPS_PERIOD``, ``STB_CMP`` or ``STB_PERIOD`` changes only what
reads back until the next arm. The compare registers read back as written,
and the advance of a periodic compare is kept inside. With ``ON_PPS`` set,
``STB_CMP`` and ``PERIODIC`` are ignored.

A strobe whose block starts its sweep while the measurement buffer still holds
the previous strobe is refused. The buffer counts as free for a sweep that
starts three or more cycles after the write response that resolves the previous
strobe's last record. A refused strobe takes no index, sets
``ERR_STATUS.STROBE_REFUSED`` and counts in ``REFUSE_COUNT``. A periodic
strobe still moves on by its period. ``IRQ_STATUS.STROBE`` is set at every
strobe taken.

Input conditioning
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0100
     - ``IC_CTRL``
     - RW
     - 0x00000A02
     - [0] ``ONE_BIT``, [1] ``DC_EN``, [2] ``SERVO_EN``, [11:8] ``DC_SHIFT``
   * - 0x0104
     - ``IC_THRESH``
     - RW
     - 0x000000C0
     - [11:0] threshold ``T``, the servo's current value when read
   * - 0x0108
     - ``IC_TARGET``
     - RW
     - 0x000002A4
     - [11:0] target occupancy per window (676 of 2,048)
   * - 0x010C
     - ``IC_STEP``
     - RW
     - 0x00000004
     - [7:0] servo step
   * - 0x0110
     - ``IC_OCC``
     - RO
     - 0
     - [11:0] occupancy of the last window
   * - 0x0114
     - ``IC_DC_I``
     - RO
     - 0
     - DC estimate of I, ``acc >>> 8`` sign-extended. A read may miss a
       sample accepted in the three cycles before its cycle ``a + 1``
   * - 0x0118
     - ``IC_DC_Q``
     - RO
     - 0
     - DC estimate of Q
   * - 0x011C
     - ``IC_PROTO_ERR``
     - RO
     - 0
     - Samples dropped for protocol errors, wrapping
   * - 0x0140 + 4b
     - ``IC_HIST_I[b]``
     - RO
     - 0
     - [10:0] bin ``b`` (0 to 15) of I over the last window
   * - 0x0180 + 4b
     - ``IC_HIST_Q[b]``
     - RO
     - 0
     - Bin ``b`` of Q

A write of ``IC_CTRL``, ``IC_THRESH``, ``IC_TARGET`` or ``IC_STEP`` is in
force for a sample accepted in cycle ``a + 2`` or later, and a write to the
notch and blanker registers for one accepted in cycle ``a + 3`` or later.

Notch filters and blanker
~~~~~~~~~~~~~~~~~~~~~~~~~

These registers sit behind the front end's register window, which answers
every request in the next cycle. The window answers with an error, and no
effect, for offset 0x013C, an offset that is not a multiple of four and a
write to a read-only register. Read data is 0 for a write and for an error.
The arithmetic is in the input conditioning section of :doc:`numerics`.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0120
     - ``IC_NOTCH1_CTRL``
     - RW
     - 0x00000840
     - [0] ``ENABLE``, [1] ``FREEZE``, [6:4] ``POLE`` (``k = 1 - 2^-POLE``),
       [11:8] ``STEP`` (adaptation shift)
   * - 0x0124
     - ``IC_NOTCH1_EST``
     - RO
     - 0
     - [15:0] ``Z_R``, [31:16] ``Z_I``. Estimate ``z`` of notch 1, signed
       in 2^-14 units. It may lag a sample accepted in the eight cycles
       before the read
   * - 0x0128
     - ``IC_NOTCH2_CTRL``
     - RW
     - 0x00000840
     - [0] ``ENABLE``, [1] ``FREEZE``, [6:4] ``POLE``, [11:8] ``STEP`` of
       notch 2
   * - 0x012C
     - ``IC_NOTCH2_EST``
     - RO
     - 0
     - [15:0] ``Z_R``, [31:16] ``Z_I``. Estimate of notch 2
   * - 0x0130
     - ``IC_BLANK_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [15:8] ``HOLDOFF`` (samples blanked after the last one
       above the threshold)
   * - 0x0134
     - ``IC_BLANK_THRESH``
     - RW
     - 0x00007FFF
     - [14:0] ``THRESH``. Threshold on ``|I| + |Q|`` in 2^-8 LSB
   * - 0x0138
     - ``IC_BLANK_COUNT``
     - RO
     - 0
     - Blanked samples, wrapping. It may lag a sample accepted in the eight
       cycles before the read

Offset 0x013C is reserved.

Channel staging and commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The staging registers hold one channel image. A command copies it, or the
part of it that a field mask names, to a channel. Staging registers keep their
values after a command, so the firmware changes only what differs between
channels.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0200
     - ``ST_CARR_PHASE``
     - RW
     - 0
     - Carrier phase ``P`` at the start block
   * - 0x0204
     - ``ST_CARR_FREQ``
     - RW
     - 0
     - Carrier frequency ``F``
   * - 0x0208
     - ``ST_CODE_RATE``
     - RW
     - 0
     - Code rate ``R``, at most 0x60000000
   * - 0x020C
     - ``ST_CODE_FRAC``
     - RW
     - 0
     - Chip fraction at the start block
   * - 0x0210
     - ``ST_CODE_CHIP``
     - RW
     - 0
     - [19:0] chip index at the start block, below ``code_len``
   * - 0x0214
     - ``ST_CODE_LEN``
     - RW
     - 0
     - [19:0] ``code_len``, at least 16
   * - 0x0218
     - ``ST_START_LO``
     - RW
     - 0
     - Start block ``B``, bits 31:0
   * - 0x021C
     - ``ST_START_HI``
     - RW
     - 0
     - [27:0] bits 59:32
   * - 0x0220
     - ``ST_GEN_CTRL``
     - RW
     - 0
     - [0] ``pilot_mem``, [1] ``data_mem``, [2] ``mux``, [6:4] ``boc_log2``
   * - 0x0224
     - ``ST_MEM_BASE``
     - RW
     - 0
     - [11:0] ``mem_base_pilot``, [27:16] ``mem_base_data``
   * - 0x0230 + 0x20g
     - ``ST_LFSR_TAPS[g]``
     - RW
     - 0
     - [26:0] ``taps`` of LFSR ``g`` (0 or 1)
   * - 0x0234 + 0x20g
     - ``ST_LFSR_INIT[g]``
     - RW
     - 0
     - [26:0] ``init``
   * - 0x0238 + 0x20g
     - ``ST_LFSR_MASK_P[g]``
     - RW
     - 0
     - [26:0] ``mask_pilot``
   * - 0x023C + 0x20g
     - ``ST_LFSR_MASK_D[g]``
     - RW
     - 0
     - [26:0] ``mask_data``
   * - 0x0240 + 0x20g
     - ``ST_LFSR_SHORT[g]``
     - RW
     - 0
     - [19:0] ``short_len``, 0 for none
   * - 0x0244 + 0x20g
     - ``ST_LFSR_MODE[g]``
     - RW
     - 0
     - [4:0] ``stages``, [8] ``galois``, [9] ``epoch_reset``
   * - 0x0270
     - ``ST_SEC_CTRL``
     - RW
     - 0
     - [7:0] pilot ``len``, [14:8] pilot ``init``, [23:16] data ``len``,
       [30:24] data ``init``
   * - 0x0280 + 4w
     - ``ST_SEC_PILOT[w]``
     - RW
     - 0
     - Pilot secondary code bits ``32w`` to ``32w + 31`` (w = 0 to 3)
   * - 0x0290 + 4w
     - ``ST_SEC_DATA[w]``
     - RW
     - 0
     - Data secondary code bits
   * - 0x02A0
     - ``ST_CORR``
     - RW
     - 0x00000808
     - [4:0] ``offset_early`` (d1), [12:8] ``offset_very_early`` (d2)
   * - 0x02A4
     - ``ST_INTERVAL``
     - RW
     - 0x00000001
     - [4:0] ``interval_epochs``, [9:8] ``align``, [13:12] ``sum_shift``,
       [16] ``one_bit``
   * - 0x02A8
     - ``ST_MASK``
     - RW
     - 0
     - Fields of a commit: [0] carrier frequency, [1] code rate,
       [2] ``ST_CORR``, [3] ``ST_INTERVAL`` bits 13:0, [4] ``one_bit``,
       [12:5] ``ST_LOOP[0]`` to ``ST_LOOP[7]``, [13] ``ST_SYNC``,
       [14] ``ST_SHAPE``
   * - 0x02B0
     - ``CMD``
     - RW
     - 0
     - Write: [6:0] channel, [10:8] operation (0 commit, 1 start, 2 stop,
       3 abort, and 4 to 7 are refused with ``BAD_FIELD`` after the channel
       check). Read: [2:0] result of the last command, [14:8] its channel

The loop and dump-side setup words are staged like every other channel
field and reach the channel through a start or a commit. Their fields are
defined with the loop unit and the dump side below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x02C0 + 4w
     - ``ST_LOOP[w]``
     - RW
     - 0
     - Loop setup word ``w`` (0 to 7)
   * - 0x02E0
     - ``ST_SYNC``
     - RW
     - 0
     - [4:0] ``BIT_LEN`` (bit length in epochs, 1 to 20, 0 for 20),
       [5] ``USE_DATA`` (sync on the data prompt DP instead of the pilot
       prompt P), [15:6] unused (read back as written, no effect)
   * - 0x02E4
     - ``ST_SHAPE``
     - RW
     - 0
     - Shape taps: [0] ``ENABLE``, [15:8] ``FIRST`` (offset of tap 0 in
       1/32 chip, two's complement), [21:16] ``STEP`` (1/32 chip)

Offsets 0x02E8 to 0x02FF are reserved.

With ``ENABLE`` set the channel runs eight shape taps beside its six
correlators. Tap ``k`` (0 to 7) correlates the pilot code at offset ``FIRST +
k x STEP`` (:doc:`numerics`, Shape taps). Their sums leave in a shape record
after each dump (see Shape record). The three fields are one commit field
group (``ST_MASK`` bit 14) and part of the start image.

Loop setup words
^^^^^^^^^^^^^^^^

The loop unit reads the eight ``ST_LOOP`` words of a channel as below. Every
word at 0 leaves the loops open, so the channel keeps the frequencies that the
host commits. A gain is a 16-bit word with a mantissa in bits 9:0 and a left
shift in bits 15:10. Gains, units, roundings and examples are defined in
:doc:`loop`.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x02C0
     - ``ST_LOOP0``
     - RW
     - 0
     - [0] ``carr_en``, carrier loop closed, [1] ``code_en``, code loop
       closed, [2] ``third``, third-order PLL, [3] ``fll_en``, FLL assist,
       [5:4] ``carr_disc`` (0 atan2, 1 Costas, 2 NB-DPD), [6] ``carr_data``,
       carrier loop on the data prompt, [7] ``fll_data``, data-tolerant FLL,
       [8] ``dll_wide``, DLL on very early and very late, [9] ``pcpc``,
       PCPC mode, [10] ``aid_en``, carrier aiding of the DLL,
       [15:12] ``cn0_log2`` (C/N0 window of 2^n dumps, 1 to 8),
       [19:16] ``pli_shift`` (lock indicator filter shift),
       [25:20] ``lock_thr`` (2^-9 cycle), [31:26] ``jump_thr`` (2^-7 cycle,
       0 disables the phase-jump flag)
   * - 0x02C4
     - ``ST_LOOP1``
     - RW
     - 0
     - [15:0] ``kp`` (PLL proportional gain), [31:16] ``kf`` (PLL frequency
       gain)
   * - 0x02C8
     - ``ST_LOOP2``
     - RW
     - 0
     - [15:0] ``ka`` (PLL rate gain), [31:16] ``kff`` (FLL frequency gain)
   * - 0x02CC
     - ``ST_LOOP3``
     - RW
     - 0
     - [15:0] ``kfa`` (FLL rate gain), [31:16] ``kdp`` (DLL proportional
       gain)
   * - 0x02D0
     - ``ST_LOOP4``
     - RW
     - 0
     - [15:0] ``kdi`` (DLL integral gain), [31:16] ``cn0_offset`` (signed,
       2^-8 dB)
   * - 0x02D4
     - ``ST_LOOP5``
     - RW
     - 0
     - [23:0] ``aid_ratio`` (code to carrier ratio, 2^-28 chip per cycle),
       [27:24] ``h2_shift`` (PCPC H2 filter shift)
   * - 0x02D8
     - ``ST_LOOP6``
     - RW
     - 0
     - [15:0] ``k1`` (PCPC H3 proportional gain), [31:16] ``k2`` (PCPC H3
       integral gain)
   * - 0x02DC
     - ``ST_LOOP7``
     - RW
     - 0
     - Reserved, write 0

The loop unit has no global registers. Every access to offsets 0x0340 to
0x037F is answered with SLVERR.

Channel status and context read-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0400 + 4c
     - ``CH_STATUS[c]``
     - RO
     - 0
     - [2:0] state, [5:4] generation, [8] commit pending, [9] abort pending,
       [10] setup version, [14:12] result of the last command to the channel
   * - 0x0600
     - ``CTX_SEL``
     - WO
     - 
     - [6:0] channel to snapshot. The write response waits for the snapshot
   * - 0x0604
     - ``CTX_CARR_PHASE``
     - RO
     - 0
     - Snapshot: carrier phase ``P``
   * - 0x0608
     - ``CTX_CARR_FREQ``
     - RO
     - 0
     - ``F``
   * - 0x060C
     - ``CTX_CYCLES_LO``
     - RO
     - 0
     - ``C`` bits 31:0
   * - 0x0610
     - ``CTX_CYCLES_HI``
     - RO
     - 0
     - [7:0] ``C`` bits 39:32
   * - 0x0614
     - ``CTX_CODE_FRAC``
     - RO
     - 0
     - Chip fraction
   * - 0x0618
     - ``CTX_CODE_CHIP``
     - RO
     - 0
     - [19:0] chip index
   * - 0x061C
     - ``CTX_CODE_RATE``
     - RO
     - 0
     - ``R``
   * - 0x0620
     - ``CTX_EPOCH``
     - RO
     - 0
     - Epoch count

The snapshot is taken from the context RAM in a cycle that no slot uses. It
holds the channel's values at the first sample of the next block that the
channel has not yet swept. It is meant for firmware and debug; with the input
paused it is exact. A stopped channel reads as it was left. One stopped by an
abort reads as at the first sample of the block whose slot read stopped it,
or of its start block if it was still armed. A channel not started since
reset reads whatever the RAM holds.

Rings
~~~~~

The dump ring has its registers at 0x0700 and the measurement ring at 0x0740.
The measurement ring has no watermark or timeout: its ``WATERMARK`` and
``TIMEOUT`` read 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``BASE_LO``
     - RW
     - 0
     - Ring base address bits 31:12; bits 11:0 read 0 and are ignored
   * - +0x04
     - ``BASE_HI``
     - RW
     - 0
     - [7:0] address bits 39:32
   * - +0x08
     - ``SIZE_LOG2``
     - RW
     - 6
     - [4:0] ring size as log2 of records, 6 to 16 (values outside are
       taken as the nearest limit)
   * - +0x0C
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``; read only: [1] ``BUSY`` (quiescing), [2] ``ERROR``
   * - +0x10
     - ``RD_PTR``
     - RW
     - 0
     - [16:0] software read pointer
   * - +0x14
     - ``WR_PTR``
     - RO
     - 0
     - [16:0] hardware write pointer
   * - +0x18
     - ``DROP_COUNT``
     - RO
     - 0
     - Records dropped, wrapping
   * - +0x1C
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - Address of the burst that failed, bits 31:0
   * - +0x20
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - [7:0] bits 39:32
   * - +0x24
     - ``WATERMARK``
     - RW
     - 0
     - [16:0] records (dump ring only; 0 disables)
   * - +0x28
     - ``TIMEOUT``
     - RW
     - 0
     - [23:0] blocks (dump ring only; 0 disables)
   * - +0x2C
     - ``SEQ``
     - RO
     - 0
     - Sequence number that the next record will take

Code memory
~~~~~~~~~~~

Offsets 0x4000 to 0x7FFC map the 4,096 words of the code SRAM, word ``w`` at
``0x4000 + 4w``. Tracking reads have priority over acquisition fills, and
those over the host, so a host access can wait behind a fill for up to eight
blocks and its response waits with it. A word that a running channel reads
must not be written.

Offsets 0x0800 to 0x08FF hold the acquisition registers, 0x0300 to 0x033F
the dump side's global settings and 0x0340 to 0x037F the loop unit's global
settings, each defined with its unit below.

Register windows
~~~~~~~~~~~~~~~~

Four ranges are windows onto the registers of other units. The host passes
each accepted access on as one request (``csl_win_req_t``) carrying the byte
offset within the window, and the AXI4-Lite response waits until the unit
answers, so an access to a window takes as long as its unit needs. A unit
answers SLVERR by setting ``error`` in its response, and a read then returns
0. The usual checks come first: a partial write strobe or an unaligned
address is refused without a request.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Range
     - Unit
   * - 0x0120 to 0x013F
     - Notch filters and blanker in the front end
   * - 0x0300 to 0x033F
     - Dump side (``csl_sync``)
   * - 0x0340 to 0x037F
     - Loop unit (``csl_loop``)
   * - 0x0800 to 0x08FF
     - Acquisition (``csl_acq``)

Until a unit is built its window answers every access with SLVERR.

Channel loop status
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0A00 + 4c
     - ``CH_LOOP[c]``
     - RO
     - 0
     - [15:0] ``CN0`` (C/N0), [31:16] ``LOCK`` (lock and slip flags), as in
       the dump record, in effect from the target block of the loop update
       that carried them

Dump-side settings
~~~~~~~~~~~~~~~~~~

These set the bit-sync, secondary-sync and failure rules of every channel,
which ``doc/sync.rst`` defines. Other offsets from 0x0300 to 0x033F, and a
write to ``SYNC_COUNT``, answer SLVERR.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0300
     - ``SYNC_BIT``
     - RW
     - 0x00000A10
     - [7:0] ``BIT_COUNT`` (count the largest bin must reach),
       [15:8] ``BIT_MARGIN`` (lead of the best bin over the mean of the
       others, in eighths of that mean)
   * - 0x0304
     - ``SYNC_SEC``
     - RW
     - 0x00000301
     - [7:0] ``SEC_ERRORS`` (mismatches allowed in a hit),
       [11:8] ``SEC_HITS`` (hits in a row at one code phase that declare
       sync in the first code periods, one more for each doubling of the
       periods seen)
   * - 0x0308
     - ``SYNC_TIMEOUT``
     - RW
     - 0x000007D0
     - [15:0] ``EPOCHS`` (sync dumps without sync that declare a failure,
       0 for never)
   * - 0x030C
     - ``SYNC_COUNT``
     - RO
     - 0
     - [7:0] ``BIT`` (bit syncs declared), [15:8] ``SEC`` (secondary syncs),
       [23:16] ``FAIL`` (failures), each wrapping

Acquisition
~~~~~~~~~~~

The acquisition unit's registers sit at 0x0800 to 0x08FF. The job registers
stage one search job, which ``ACQ_CMD.PUSH`` copies into the 16-job queue.
The handover template holds the tracking setup that a handover adds to the
job's code fields. The result registers show the oldest result in the
four-entry result queue, and ``ACQ_CMD.POP`` removes it. The search, the result fields and the handover arithmetic are defined in
:doc:`acquisition`. Offsets in the range that no table lists answer with an
error.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0800
     - ``ACQ_CMD``
     - RW
     - 0
     - Write: [0] ``PUSH`` (queues the staged job), [1] ``ABORT`` (wins over
       a push in the same write), [2] ``POP`` (removes the oldest result,
       acts with either of the others). Read: [1:0] result of the last push
       (0 accepted, 1 full, 2 bad field, 3 aborting)
   * - 0x0804
     - ``ACQ_STATUS``
     - RO
     - 0
     - [4:0] ``QUEUED`` jobs, [8] ``BUSY`` (a job is running), [9]
       ``CAPTURE`` in progress, [10] ``ABORT`` in progress, [14:12]
       ``RESULTS`` (waiting in the result queue, 0 to 4), [31:16]
       ``SNAP_LEN`` (samples held by the snapshot)
   * - 0x0808
     - ``JOB_GEN_CTRL``
     - RW
     - 0
     - [0] ``pilot_mem``, [1] ``data_mem``, [2] ``mux`` (must be 0), [4]
       ``BOC`` (BOC(1,1) search and ``boc_log2`` 1 at handover)
   * - 0x080C
     - ``JOB_MEM_BASE``
     - RW
     - 0
     - [11:0] ``mem_base_pilot``, [27:16] ``mem_base_data``
   * - 0x0810 + 0x14g
     - ``JOB_LFSR_TAPS[g]``
     - RW
     - 0
     - [26:0] ``taps`` of LFSR ``g`` (0 or 1)
   * - 0x0814 + 0x14g
     - ``JOB_LFSR_INIT[g]``
     - RW
     - 0
     - [26:0] ``init``
   * - 0x0818 + 0x14g
     - ``JOB_LFSR_MASK_P[g]``
     - RW
     - 0
     - [26:0] ``mask_pilot``
   * - 0x081C + 0x14g
     - ``JOB_LFSR_MASK_D[g]``
     - RW
     - 0
     - [26:0] ``mask_data``
   * - 0x0820 + 0x14g
     - ``JOB_LFSR_MODE[g]``
     - RW
     - 0
     - [4:0] ``stages``, [8] ``galois``, [9] ``epoch_reset``, [31:12]
       ``short_len``
   * - 0x0838
     - ``JOB_CODE_LEN``
     - RW
     - 0
     - [19:0] ``code_len`` (``L``, chips)
   * - 0x083C
     - ``JOB_RATE``
     - RW
     - 0
     - Code rate ``R``, 2^-32 chip per input sample
   * - 0x0840
     - ``JOB_FREQ``
     - RW
     - 0
     - Centre bin frequency, 2^-32 cycle per snapshot sample
   * - 0x0844
     - ``JOB_FREQ_STEP``
     - RW
     - 0
     - Bin step, same units
   * - 0x0848
     - ``JOB_SEARCH``
     - RW
     - 0x010A0115
     - [6:0] ``BINS`` (``NB``, 1 to 64), [12:8] ``COHERENT`` (``Nc``, code
       periods, 1 to 31), [22:16] ``NONCOHERENT`` (``M``, 1 to 64), [26:24]
       ``SHIFT`` (``c``, of the coherent sums)
   * - 0x084C
     - ``JOB_SNAP``
     - RW
     - 0
     - [12:0] ``THRESH`` (``T``, requantizer step), [16] ``NEW`` (take a new
       snapshot)
   * - 0x0850
     - ``JOB_DETECT``
     - RW
     - 0x00140000
     - [15:0] ``THR`` (detection threshold, units of 1/256), [19:16]
       ``SEP_HYPS`` and [21:20] ``SEP_BINS`` (peak neighbourhood)
   * - 0x0854
     - ``JOB_HANDOVER``
     - RW
     - 0
     - [6:0] ``CHANNEL``, [8] ``ENABLE``, [31:16] ``PERIOD`` (``P``, blocks)
   * - 0x0858
     - ``JOB_HO_FREQ``
     - RW
     - 0
     - Carrier frequency of the centre bin, 2^-32 cycle per input sample
   * - 0x085C
     - ``JOB_HO_FREQ_STEP``
     - RW
     - 0
     - Carrier frequency step per bin, same units
   * - 0x0860
     - ``HO_SEC_CTRL``
     - RW
     - 0
     - [7:0] pilot ``len``, [14:8] pilot ``init``, [23:16] data ``len``,
       [30:24] data ``init``
   * - 0x0864
     - ``HO_CORR``
     - RW
     - 0x00000808
     - [4:0] ``offset_early``, [12:8] ``offset_very_early``
   * - 0x0868
     - ``HO_INTERVAL``
     - RW
     - 0x00000001
     - [4:0] ``interval_epochs``, [9:8] ``align``, [13:12] ``sum_shift``,
       [16] ``one_bit``
   * - 0x086C
     - ``HO_SYNC``
     - RW
     - 0
     - [15:0] dump-side setup
   * - 0x0870 + 4w
     - ``HO_SEC_PILOT[w]``
     - RW
     - 0
     - Pilot secondary code bits ``32w`` to ``32w + 31`` (w = 0 to 3)
   * - 0x0880 + 4w
     - ``HO_SEC_DATA[w]``
     - RW
     - 0
     - Data secondary code bits
   * - 0x0890 + 4w
     - ``HO_LOOP[w]``
     - RW
     - 0
     - Loop setup word ``w`` (0 to 7)
   * - 0x08B0
     - ``RES_STATUS``
     - RO
     - 0
     - [0] ``DETECTED``, [1] ``SAT``, [2] ``SHORT`` (snapshot too short),
       [6:4] ``HANDOVER`` (outcome), [9:8] ``JOB`` (0 searched, 1 refused
       for a snapshot of another rate or BOC flag), [31:16] ``SEQ`` (result
       count)
   * - 0x08B4
     - ``RES_SNAP_START_LO``
     - RO
     - 0
     - ``S0``, bits 31:0
   * - 0x08B8
     - ``RES_SNAP_START_HI``
     - RO
     - 0
     - ``S0``, bits 63:32
   * - 0x08BC
     - ``RES_FLOOR_LO``
     - RO
     - 0
     - Floor sum ``F``, bits 31:0
   * - 0x08C0
     - ``RES_FLOOR_HI``
     - RO
     - 0
     - [23:0] bits 55:32 of ``F``
   * - 0x08C4
     - ``RES_CAPTURE_CYCLES``
     - RO
     - 0
     - Capture cycles, saturating
   * - 0x08C8
     - ``RES_SEARCH_CYCLES``
     - RO
     - 0
     - Search cycles, saturating
   * - 0x08CC
     - ``HO_SHAPE``
     - RW
     - 0
     - Shape taps of a handover start: [0] ``ENABLE``, [15:8] ``FIRST``,
       [21:16] ``STEP``, as in ``ST_SHAPE``
   * - 0x08D0 + 8k
     - ``RES_PEAK_CELL[k]``
     - RO
     - 0
     - [14:0] ``HYP`` (``h``), [21:16] ``BIN`` (``b``) of peak ``k`` (0 to
       3)
   * - 0x08D4 + 8k
     - ``RES_PEAK_POWER[k]``
     - RO
     - 0
     - Noncoherent power ``N`` of peak ``k``
   * - 0x08F0
     - ``RES_HO_BLOCK_LO``
     - RO
     - 0
     - Start block ``B``, bits 31:0
   * - 0x08F4
     - ``RES_HO_BLOCK_HI``
     - RO
     - 0
     - [27:0] bits 59:32
   * - 0x08F8
     - ``RES_HO_CHIP``
     - RO
     - 0
     - [19:0] ``code_chip`` of the start
   * - 0x08FC
     - ``RES_HO_FRAC``
     - RO
     - 0
     - ``code_frac`` of the start

Every register answers in the cycle after its request is taken. A write to a
read-only register is answered with an error and has no effect. The job and
template registers read back as written, with undefined bits 0.

Channel lifecycle
-----------------

Each channel is in one of five states, kept in reset flops together with a
2-bit generation:

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - stopped
     - 0
     - No slot activity, no records
   * - armed
     - 1
     - Started for a future block ``B``
   * - waiting for epoch
     - 2
     - NCOs run from block ``B``, no correlation until the next epoch
   * - running
     - 3
     - Correlating and dumping
   * - stopping
     - 4
     - Running until its next interval boundary

Commands
~~~~~~~~

A write of ``CMD`` issues one command for one channel. Its outcome is decided
in cycle ``a + 2`` and written to ``CMD`` (read) and to the channel's
``CH_STATUS``. An operation of 4 to 7 never reaches the channel, so its
refusal shows in ``CMD`` only and leaves ``CH_STATUS`` as it was. The write
response follows the decision (for a start, after the image is stored), so
firmware can read the result right after the response.
Every refusal counts in ``REFUSE_COUNT`` and sets an ``ERR_STATUS`` bit: a
late start sets ``START_LATE``, a busy start ``START_BUSY``, and the others
``CMD_REFUSED``.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Operation
     - Accepted when
     - Refusal (result code)
   * - any
     - channel below 96
     - ``BAD_CHANNEL`` (1)
   * - start
     - stopped, no abort pending, a marker place free, every field legal,
       the shortest interval within the dump rate, and the sweep of ``B``
       has not started
     - ``BUSY`` (2) if not stopped, abort pending or all 96 marker places
       reserved, else ``BAD_FIELD`` (5), else ``TOO_FAST`` (7), else
       ``LATE`` (3)
   * - commit
     - armed, waiting or running, the named fields legal, and the shortest
       interval within the dump rate
     - ``NOT_RUNNING`` (4), else ``BAD_FIELD`` (5), else ``TOO_FAST`` (7)
   * - stop
     - running
     - ``NOT_RUNNING`` (4)
   * - abort
     - not stopped
     - ``STOPPED`` (6)

Field limits: ``code_rate`` at most 0x60000000, ``code_len`` at least 16,
``code_chip`` below ``code_len``, ``interval_epochs`` 1 to 20, ``sum_shift``
at most 2, ``align`` at most 2, both offsets 1 to 16, ``boc_log2`` at most 4,
each secondary ``len`` at most 128 with ``init`` below it (or both 0),
``stages`` 1 to 27 for an LFSR with a non-zero mask, and, with ``mux`` set, a
zero ``mask_data`` on LFSR 0 and a zero ``mask_pilot`` on LFSR 1 (each LFSR
then feeds only its own stream). With ``ST_SHAPE.ENABLE`` set, ``STEP`` must
be 1 to 32 and every tap must lie within 1.5 chips of the prompt, that is
``FIRST >= -48`` and ``FIRST + 7 x STEP <= 48`` with ``FIRST`` taken as the
whole 8-bit field. With ``ENABLE`` clear, ``FIRST`` and ``STEP`` are not
checked, and they are stored as written. A start checks every field; a commit
checks the fields it names.

Note that eight taps within 3 chips leave room for a ``STEP`` of at most 13,
so a ``FIRST`` of +48 and every ``STEP`` from 14 to 32 are refused with the
taps enabled. For example, ``FIRST = -21`` with ``STEP = 6`` puts the taps at
-21 to +21, ``FIRST = -48`` with ``STEP = 1`` at -48 to -41, and ``FIRST =
-43`` with ``STEP = 13`` at -43 to +48. ``FIRST = -42`` with ``STEP = 13``
is refused, because tap 7 would sit at +49.

Two more rules cover fields together, and a failure of either is refused with
``BAD_FIELD``:

* With ``align`` secondary (2), the followed code (the data code with
  ``ST_SYNC.USE_DATA`` set, else the pilot code) must have a non-zero
  secondary length, and the other code's length, when not 0, must divide it.
  The alignment post restarts both codes at index 0 where the followed code
  starts its period, and the other code starts its own period there only when
  its length divides the followed one. For example, L5 (pilot NH20, data
  NH10) is accepted with ``USE_DATA`` clear and refused with it set, because
  an NH20 pilot restarted on an NH10 edge lands in mid-period in half the
  searches and its sums are wiped with wrong signs. E5a (100 and 20) and B2a
  (100 and 5) are likewise searched on the pilot.
* With ``align`` bit (1) or secondary (2), one code period at the highest
  rate that the loop unit's clamp allows must last at least 2,064 samples.
  With ``L`` the code length, ``R`` the code rate and ``R_max = min(R + (R >>
  4), 0x60000000)``, the command is refused when::

     L x 2^32 < 2064 x R_max

  An alignment posted for block ``T`` acts at the channel's first epoch after
  block ``T``, and the bound puts that epoch at the one after the dump that
  posted it (``doc/sync.rst``). A code rate of 0 always passes.

A start checks both rules with its staged values. A commit checks them when it
names ``ST_SYNC``, ``ST_INTERVAL`` or the code rate, with the values it names
and, for the others, the channel's values as its start and the commits
accepted since left them (a pending commit counts, a loop update does not).
The secondary lengths and ``code_len`` always come from the start. Both rules
therefore see the same values as the dump rate check below. Here and
everywhere else, a commit names ``ST_INTERVAL`` when ``ST_MASK`` bit 3 is
set. Bit 4 (``one_bit``) alone does not name it, so a commit of the input
mode neither clears the alignment nor restarts a search.

Dump rate check
~~~~~~~~~~~~~~~

The dump path behind the tracking path (dump queue, dump side, loop unit and
record writer) takes one entry at a time, and the loop unit is the slowest
stage at up to 208 cycles an entry, dump or marker. 96 dumps of 208 cycles
take 19,968 cycles, which fits into 128 blocks (20,480 cycles), so every
channel may dump once per 128 blocks (2,048 samples). A start or a commit that would let a
channel close intervals faster is refused with ``TOO_FAST`` (7), which sets
``ERR_STATUS.CMD_REFUSED`` like the other refusals.

The check takes the shortest interval the channel can run. That is
``interval_epochs`` code periods with ``align`` 0 (code), and a single code
period with ``align`` 1 or 2, because an unaligned channel runs 1-epoch
intervals and a commit can clear its alignment. With ``E`` that number of
epochs, ``L`` the code length and ``R`` the code rate, the command is refused
when::

   E x L x 2^32 < 2176 x R

that is, when the shortest interval is below 2,176 samples (136 blocks). A
code rate of 0 always passes, and the check multiplies and never divides.

The extra 8 blocks over 128 leave the loop room to raise the code rate by
6.25% after the check. The loop unit therefore clamps the code rate it posts
to ``R + (R >> 4)``, where ``R`` is the code rate carried by the channel's
start marker or by its latest apply marker whose mask names the code rate.
An apply marker that names the code rate carries exactly the committed rate,
because a loop update merged in the same slot was computed before the commit
and loses its rate. Real code Doppler is a few parts per million, so the
clamp only binds on a loop that has lost its signal.

A start checks its staged ``code_len``, ``code_rate``, ``interval_epochs`` and
``align``. A commit is checked only when it names the code rate or
``ST_INTERVAL``. It uses the values it names, and for the others the
channel's values as its start and the commits accepted since left them (a
pending commit counts, a loop update does not). A commit of loop words or
``ST_SYNC`` alone is never refused for the rate.

For example, a GPS C/A channel (1,023 chips at 1.023 Mchip/s, ``code_rate``
0x06D1EB85) has a code period of 38,400 samples and passes with any interval.
A 64-chip code at 0x02000000 has a period of 8,192 samples and also passes
with 1-epoch intervals. A 16-chip code at the maximum rate 0x60000000 has a
period of about 43 samples and would need 51 epochs, so it is refused even
with 20-epoch intervals. The fast C/A code of the top-level tests (1,023
chips at the maximum rate, 2,728 samples) passes with 1-epoch intervals.

The budget counts dumps, not markers. Markers have places of their own in
the dump queue (see Dump queue admission), so a marker never takes a dump's
place. A marker does take the loop unit's time, up to 208 cycles like a dump,
and a channel can apply a commit at every boundary. The budget leaves 512
cycles in 128 blocks, about two markers, so a commit round on many channels
that close their intervals in the same block can make the loop unit fall
behind at the shortest intervals. For example, 96 channels with 2,176-sample
intervals that all close in one block and all commit once would leave 36
dumps of the third burst without a place at the worst-case entry time, and
updates of the second burst would miss their block. No dump is lost when the
intervals are at least 96 x 2 x 208 / 10 = 3,994 samples (one dump and one
marker for each channel), or when firmware spreads a commit round so that
fewer than three channels apply in each block. The loop unit measured about
110 cycles an entry in the top-level tests, at which 96 channels committing at
every 2,176-sample interval were seen to keep up. Commits at the pace of
normal operation, a few per second per channel, leave the budget intact.

A burst in which all 96 channels close in the same block needs every loop
update on time for block ``b + 128``. The first dump reaches the loop unit
about 77 cycles after the sweep of ``b`` starts, so at 208 cycles an entry the
last update is posted 77 + 96 x 208 = 20,045 cycles after that, 435 cycles
before block ``b + 128`` is handed over.

Start
~~~~~

An accepted start writes the whole staged image (NCO words, code position,
start block and every setup field) into the channel, increments its
generation, clears its setup version, carrier cycle count and pending commit,
and arms it. The field mask is ignored. In the channel's slot of block ``B``
the channel enters waiting for epoch with the staged values as its values at
sample ``16B``, and a start marker enters the dump queue in channel order. The
start marker carries the generation and the NCO words, so every later stage
can reset its state for the channel before the first dump. Its fields are
listed with the apply marker under Commit, with a mask of all ones.

The channel then runs its NCOs without correlating. Its arm epoch is the first
epoch at or after sample ``16B``, where an epoch on sample ``16B`` itself
needs ``code_chip = 0`` and ``code_frac < code_rate`` (the position crossed
chip 0 since the previous sample at the staged rate). At the arm epoch both
LFSRs load, the secondary code indices start at their ``init`` values, the
epoch count is 0, the first interval opens at the epoch sample, and the
channel is running. A start with ``code_rate = 0`` never reaches an epoch and
stays waiting until it is aborted.

A start is refused as late if the sweep of block ``B`` started in cycle
``a + 2`` or earlier.

Commit
~~~~~~

A commit merges the fields named by ``ST_MASK`` into the channel's pending
entry, replacing earlier pending values of the same fields. A commit that
names no field is accepted and changes nothing: it leaves nothing pending and
flips no setup version. The pending entry
is applied in the channel's slot of the block after the block that held an
interval boundary (a closing epoch, or the arm epoch), and takes effect from
the first sample of that block. The apply reads and clears the entry in one
cycle. A commit that takes effect in the cycle of that read or later stays
pending for the next boundary, so a commit is never lost and never applied
twice. The samples of the boundary block after the boundary belong to the new
interval but use the old values.

An applied commit that names ``ST_INTERVAL`` or ``ST_SYNC`` clears the
channel's alignment and any alignment waiting for a boundary. The channel
runs 1-epoch intervals again from its next epoch until the dump side posts a
new alignment, so a restarted bit or secondary search sees sync dumps and
runs to a result.

The loop filters those 1-epoch dumps with the channel's own coefficients.
Gains designed for a 20-epoch interval are too strong at one epoch (a
third-order PLL designed for 20 ms becomes unstable), so firmware that
commits ``ST_INTERVAL`` or ``ST_SYNC`` on an aligned channel must commit loop
words with gains for one epoch in the same commit, and restore the long-interval
gains once dumps carry ``ALIGNED`` again.

Every applied commit flips the channel's setup version. A dump carries the
setup version under which its interval closed, and the first dump after an
applied commit that wrote the carrier frequency or the code rate carries the
``FREQ_COMMIT`` flag.

A commit naming ``ST_SHAPE`` applies like any other, so the interval that
opened at the boundary before the apply has run its first samples under the
old tap setup. An interval in which such a commit is applied carries
``PARTIAL`` in its shape record, whatever values the commit wrote. A dump
whose closing block runs with the taps enabled carries ``SHAPE`` and is
followed by its shape record. While the taps are off the tap accumulators
hold 0, so a commit that disables the taps discards the open interval's tap
sums, and its dump has no shape record. An interval that opened with the
taps off and closes with them on has had such a commit applied, so its tap
sums cover only the blocks from the apply on and carry ``PARTIAL``.

Every applied commit also pushes an apply marker into the dump queue in the
slot of the apply, so it lies between the last dump under the old setup and
the first dump under the new one. Both kinds of marker carry these fields:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``generation``
     - The channel's generation
   * - ``setup_version``
     - The version from this block on (the new one for an apply marker)
   * - ``boundary``
     - ``16B`` for the block ``B`` of the slot
   * - ``carr_freq``, ``code_rate``
     - The words in effect from sample ``16B``, after the commit and any loop
       update merged in the same slot
   * - ``start_phase``
     - The carrier phase at sample ``16B``
   * - ``sums`` as ``csl_marker_t``
     - ``loop_cfg`` and ``sync_cfg`` after the start or the commit, and
       ``mask``: the commit's 15-bit field mask, all ones for a start

The other fields of a marker are 0.

Stop and abort
~~~~~~~~~~~~~~

An accepted stop sets the channel to stopping. Its next closing epoch produces
a dump marked ``LAST``, and the channel is stopped from that slot on. A commit
still pending at the stop stays pending, and the next start clears it. Firmware
stops a channel, waits for the stopped state, then starts it again.

A stop therefore takes effect at the end of the interval that is open when it
is decided, and no interval is longer than ``interval_epochs`` code periods.
Counted in samples, the closing epoch comes at most ``T`` samples after the
stop is decided, where ``T`` is ``interval_epochs x code_len x 2^32 /
code_rate`` at the channel's code rate (one code period while it is
unaligned with ``align`` 1 or 2). The block that holds that epoch is complete
at most 16 samples later, and the channel shows stopped 40 + 95 + 32 cycles
after that block is handed to the tracking path. With the input running at
one sample every ten cycles, a GPS C/A channel with 20-epoch intervals is
stopped within about 7.7 million cycles (20 ms), and with 1-epoch intervals
within about 384,000 cycles.

The bound counts samples, so a paused input (``CONTROL.INPUT_EN`` cleared)
stretches it in cycles. A loop update that lowers the code rate after the stop
stretches it too, and a channel whose code rate is or becomes 0 never reaches
an epoch and never stops. Abort is the way out in both cases.

An accepted abort sets the channel's abort pending flag. In the channel's next
slot read after cycle ``a + 2`` the channel is stopped: its open interval is
discarded without a dump, and its pending commit and pending update are
cleared. A slot already in the pipeline when the abort is accepted finishes as
it would have, including its dump. An abort accepted after the slot read of
the channel's ``LAST`` dump meets no further slot read. Its flag clears when
the stopped state shows, and a pending commit stays pending until the next
start. For example, ``CH_STATUS`` of such a channel in generation 1 then reads
0x110. Abort is the way out of a start naming a far-off block, a start with
rate 0, or a running channel given rate 0.

Pending loop updates
~~~~~~~~~~~~~~~~~~~~

A loop update computed from a dump in block ``b`` takes effect at the first
sample of block ``b + 128``. It carries the generation and setup version of
its dump and is discarded when the generation differs from the channel's. If
its setup version differs from the channel's, a commit was applied after its
dump: its carrier frequency and cycle step are dropped if that commit wrote
the carrier frequency, and its code rate is dropped if that commit wrote the
code rate, so a host frequency write holds from its own block. An update still
pending after its target block has passed is discarded and sets
``ERR_STATUS.UPDATE_MISSED``. An update whose ``status_valid`` is set also
replaces the channel's loop status, which ``CH_LOOP`` and the measurement
record report from the update's target block on.

The dump side's alignment entries follow the same generation and target-block
rules and set the same error bit. They also carry an alignment version, which
a start clears and only a commit naming ``ST_INTERVAL`` or ``ST_SYNC`` flips.
An entry whose alignment version differs from the channel's is discarded
without effect and without the error bit, because such a commit, applied after
the entry's dump, restarted the channel's search. The versions and the effect
of an entry on intervals are given in ``doc/sync.rst``.

Dump queue admission
~~~~~~~~~~~~~~~~~~~~

The dump queue holds 192 entries: 96 places for dumps and 96 for start and
apply markers, counted apart. A dump is admitted while fewer than 96 dumps
wait in the queue, however many markers it holds. A marker is never dropped.

Markers are kept within their 96 places by reservation. The tracking path
counts marker reservations:

* one more for every accepted start, host or acquisition, in the cycle of its
  decision;
* one more for every apply decided at a slot read;
* one fewer for every marker that the dump side takes from the queue;
* one fewer for every armed channel whose slot read finds an abort pending,
  which stops the channel without sending its start marker. This includes a
  slot read in the channel's block ``B`` itself.

The count therefore covers every marker in the queue, every marker on its way
through the slot pipeline and the start marker of every armed channel. Three
rules keep it at 96 or below:

* A commit waiting for its apply stays pending while the count is 96 in the
  cycle of the channel's slot read, or 95 in a cycle in which a start is
  accepted, exactly as if the block held no boundary, and is applied after a
  later boundary.
* A host start is refused as ``BUSY`` while the count is 96 in the cycle of
  its decision.
* An acquisition handover start waits while the count is 96 and is decided by
  the usual rules once a reservation is free. It cannot wait for ever, because
  its channel is stopped, so at most 95 channels are armed and at least one
  reservation belongs to a marker that the dump side will take.

The counts as they stand at the start of a cycle decide that cycle's
admissions, holds and refusals, and a place freed by the dump side in a cycle
can be taken from the next cycle on. At most one apply and one start decision
fall in one cycle, and the rules above stop the pair at 95, so the count never
passes 96. Once the hold asserts, no marker is on its way without a
reservation, so the markers in flight and in the queue are at most 96 together
and every marker finds a place.

For example, 96 channels started for one block take all 96 reservations. The
start markers enter the queue from about 77 cycles into the sweep of ``B``
and the dump side takes them as the loop unit frees it, about 110 cycles
each. A channel whose arm epoch falls in block ``B`` and whose commit waits
then has its apply held in block ``B + 1`` while the count is still 96, and
applied at its next boundary. A start that meets a count of 96 is answered
``BUSY``, which then means that all marker places are reserved rather than
that the channel is not stopped, and firmware can start it again a few blocks
later.

A dump that finds 96 dumps waiting is dropped whole, with its tap sums. The
tracking path still closes the interval and restarts its accumulators as
usual, so only the records are lost. Every drop sends one drop event with the channel number to the host
(``track_host_queue_drop``), which sets ``ERR_STATUS.QUEUE_DROP``, counts the
drop and keeps the channel of the first drop since the error bit was cleared.
The channel's next dump that enters the queue carries the ``GAP`` flag, so
the loop unit knows that its history does not reach back to the previous dump.
A drop of a ``LAST`` dump leaves the flag set for the next generation's first
dump, which also carries ``FIRST``.

The drop is a guard for a loop unit that falls behind its budget. Under the
dump rate check, the loop unit's rate clamp and commits at a normal pace, no
dump is dropped, and markers cannot cause a drop because they never take a
dump's place. The record writer never holds up the queue, because it drops a
record that finds the ring's FIFO full, so the queue drains at the pace of the
dump side and the loop unit.

Meeting points
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Commit and apply of one channel in one cycle
     - The apply sees the entry as it was before the commit, and the commit
       waits for the next boundary
   * - Dump push and a dump taken by the dump side in one cycle
     - The push sees the count of waiting dumps as it was at the start of the
       cycle, so at 96 it is dropped
   * - Start or apply decision and a marker taken in one cycle
     - The decision sees the reservation count as it was at the start of the
       cycle, and the freed place counts from the next cycle
   * - Abort and the slot of block ``B`` of an armed channel
     - An abort pending at that slot read stops the channel there. No start
       marker is sent, and the reservation is returned in that cycle
   * - Two commits to one channel before its apply
     - Merged field by field, the later value wins
   * - Start and the sweep of ``B``
     - Refused as late if the sweep of ``B`` started in cycle ``a + 2`` or
       earlier
   * - Stop and the channel's own boundary slot
     - A stop decided before the slot read marks that boundary's dump last;
       otherwise the next one
   * - Abort and a slot in the pipeline
     - The slot finishes; the abort acts at the next slot read
   * - Compare arm and the sweep of its block
     - Refused if the sweep started in cycle ``a + 2`` or earlier
   * - Host write and servo step on ``IC_THRESH``
     - The write wins if it takes effect in the accept cycle of the window's
       last sample or later, and is stepped if earlier (:doc:`numerics`,
       Threshold servo)
   * - Code SRAM: tracking, acquisition fill, host
     - Fixed priority in that order; the host response waits
   * - Host command and acquisition handover command
     - Decided one at a time by the same rules. In a cycle with both, the
       host's is decided and the acquisition's waits. An acquisition command
       is also held back while a host start waits for its bank and until the
       bank of its channel is free, so a handover start answers in the cycle
       of its decision. It is decided no earlier than the third cycle in
       which it is presented, because its field and rate checks take two
       cycles. It waits a cycle in which an apply writes loop or
       dump-side words, and the two cycles after an accepted start or an
       accepted commit naming ``ST_INTERVAL``, ``ST_CODE_RATE`` or ``ST_SYNC``
       on its channel. A refusal counts in ``REFUSE_COUNT``, sets the same
       ``ERR_STATUS`` bit as a host refusal, and shows in the channel's
       ``CH_STATUS`` result
   * - Context snapshot and slots
     - The snapshot uses a free cycle of the channel's bank
   * - ``RD_PTR`` write and a record completing
     - Both take effect; fill and watermark use the new values together
   * - Read and write on AXI4-Lite in one cycle
     - The write is handled first
   * - Dump and measurement records on the master
     - The order between the two rings is free; each ring is written in
       sequence order

Records
-------

Both rings hold 64-byte records written as one burst each: ``awlen`` 7,
``awsize`` 3, ``awburst`` INCR, ``awcache`` 0b0011, ``awprot`` 0, ``wstrb``
0xFF. A record is eight little-endian 64-bit words (word ``w`` at byte
``8w``). Reserved bits are 0.

Dump record
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 0
     - ``TYPE``
     - 0x01
   * - 1
     - ``CHANNEL``
     - [6:0] channel
   * - 2
     - ``FLAGS``
     - [1:0] generation, [2] setup version, [3] ``LAST``, [4] ``SAT``
       (accumulator saturated), [5] ``FREQ_COMMIT``, [6] ``FIRST`` (first
       interval after a start), [7] ``GAP`` (an earlier dump of the channel
       was dropped)
   * - 3
     - ``SYNC_FLAGS``
     - [0] ``ALIGNED`` (``align`` is 1 or 2 and the interval ran aligned),
       [1] ``SHAPE`` (a shape record follows)
   * - 4 to 7
     - ``SEQ``
     - Dump ring sequence number
   * - 8 to 15
     - ``BOUNDARY``
     - Sample count of the closing epoch
   * - 16 to 51
     - ``SUMS``
     - Twelve 24-bit two's complement sums, three bytes each, little-endian,
       in the order VE I, VE Q, E I, E Q, P I, P Q, L I, L Q, VL I, VL Q,
       DP I, DP Q
   * - 52 to 55
     - ``START_PHASE``
     - Carrier phase at the interval's first sample
   * - 56 to 57
     - ``PHASE_ERR``
     - Carrier phase error after any PCPC rotation, signed, 2^-16 cycle
   * - 58 to 59
     - ``CODE_ERR``
     - Normalized early-minus-late power, signed, 2^-15
   * - 60 to 61
     - ``CN0``
     - C/N0 of the last completed window, unsigned, 2^-8 dB-Hz
   * - 62 to 63
     - ``LOCK``
     - Lock and slip flags: [0] phase lock, [1] C/N0 valid, [2] lock loss,
       [3] phase jump, [4] half cycle, [5] BOC false lock, [6] PCPC,
       [7] loop closed, [8] bit sync, [9] secondary sync, [10] sync failure,
       [15:12] slip count

Start and apply markers travel with the dumps but make no record.

Shape record
~~~~~~~~~~~~

A dump that carries ``SHAPE`` is followed in the dump ring by one shape
record with the channel's eight tap sums. Its ``SEQ`` is the dump record's
plus one, and the dump record just before it holds the interval's
``BOUNDARY`` and the rest of its fields.

The tap sums wait in a shape FIFO beside the dump queue, pushed together with
the dump and only when the dump is admitted, so a dump dropped at the queue
takes its tap sums with it. The record builder pops the FIFO's head for each
dump with ``SHAPE`` and checks that the entry's channel, generation and the
low 16 bits of its boundary are the dump's. If the FIFO is empty or any of
them differs, ``ERR_STATUS.SHAPE_PAIR`` is set and the pair is dropped as if
the record FIFO were full: both records take their sequence numbers and
count 2 in ``DROP_COUNT``. No sequence of commands can cause this, because no
unit between the queue and the builder removes a dump.

The pair is decided once, when its dump reaches the ring: both records are
numbered in the same enable of the ring and are admitted or dropped
together.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 0
     - ``TYPE``
     - 0x03
   * - 1
     - ``CHANNEL``
     - [6:0] channel
   * - 2
     - ``FLAGS``
     - [1:0] generation, [2] setup version, [3] ``PARTIAL`` (a commit
       naming ``ST_SHAPE`` was applied during the interval)
   * - 3
     - ``TAP_SAT``
     - Bit ``k`` set when tap ``k``'s accumulator saturated in the interval
   * - 4 to 7
     - ``SEQ``
     - Dump ring sequence number, one more than the dump record's
   * - 8
     - ``FIRST``
     - ``ST_SHAPE.FIRST`` of the closing block, as written (two's
       complement)
   * - 9
     - ``STEP``
     - [5:0] ``ST_SHAPE.STEP`` of the closing block
   * - 10 to 15
     - 
     - reserved
   * - 16 to 63
     - ``TAP_SUMS``
     - Sixteen 24-bit two's complement sums, three bytes each,
       little-endian, in the order T0 I, T0 Q, T1 I, T1 Q, and so on to
       T7 Q

Measurement record
~~~~~~~~~~~~~~~~~~

A strobe produces one record for each of the 96 channels, in channel order.
A stopped or armed channel's record has only its header and strobe fields.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 0
     - ``TYPE``
     - 0x02
   * - 1
     - ``CHANNEL``
     - [6:0] channel
   * - 2
     - ``FLAGS``
     - [1:0] generation, [4:2] state as the channel's slot read of the
       strobe's block leaves it. A strobe in block ``B`` or in the block of
       the arm epoch reads waiting, and one in the block of the ``LAST`` dump
       reads stopping, each with full values
   * - 3
     - 
     - reserved
   * - 4 to 7
     - ``SEQ``
     - Measurement ring sequence number
   * - 8 to 15
     - ``STROBE``
     - Sample count of the strobe
   * - 16 to 19
     - ``CODE_FRAC``
     - Chip fraction at the strobe sample
   * - 20 to 23
     - ``CODE_CHIP``
     - [19:0] chip index
   * - 24 to 27
     - ``EPOCH``
     - Epoch count
   * - 28 to 31
     - ``CODE_RATE``
     - ``R``
   * - 32 to 35
     - ``CARR_PHASE``
     - ``p_k``
   * - 36 to 39
     - ``CARR_FREQ``
     - ``F``
   * - 40 to 44
     - ``CARR_CYCLES``
     - ``c_k`` plus the whole cycles of the PCPC residual at ``n``, 40 bits
       (``doc/numerics.rst``, Measurement)
   * - 45 to 47
     - 
     - reserved
   * - 48 to 49
     - ``CN0``
     - C/N0 as in the dump record, from the latest loop update in effect
   * - 50 to 51
     - ``STATUS``
     - Lock and slip flags as in the dump record's ``LOCK``
   * - 52 to 55
     - ``RESIDUAL``
     - Fraction of the PCPC residual phase at the strobe sample ``n``,
       2^-32 cycle: ``residual_phase + residual_rate * (n - 16 t) mod 2^32``
       for the update in effect with target block ``t``, 0 outside PCPC
   * - 56 to 59
     - ``STROBE_INDEX``
     - The strobe's index
   * - 60 to 63
     - 
     - reserved

Ring operation
~~~~~~~~~~~~~~

A ring of ``2^SIZE_LOG2`` records starts at ``BASE``, which must be aligned
to the ring's size (and so to 4 KB). Pointers count records modulo
``2^(SIZE_LOG2 + 1)``, and record ``p`` goes to ``BASE + 64 (p mod
2^SIZE_LOG2)``, so no burst crosses 4 KB. The ring holds
``WR_PTR - RD_PTR`` unread records and is full at ``2^SIZE_LOG2``. The write
pointer moves only when a burst's response returns OKAY, in order.

Enabling a disabled ring clears both pointers and ``SEQ`` but not
``DROP_COUNT``. A dump is numbered in the enable in force when it reaches the
ring, which can be up to about 42,000 cycles after its slot read while the
dump queue is full (200 entries of up to 208 cycles ahead of it in the queue,
the dump side's buffer and the loop unit), so firmware that needs an exact
first record selects it by ``BOUNDARY``. Every record takes the next sequence
number when it enters the ring's queue, or when it is dropped, so gaps in
``SEQ`` show drops. Every record that a ring drops counts in ``DROP_COUNT``
and sets ``ERR_STATUS.DUMP_DROP`` or ``MEAS_DROP``, whatever the cause: a
full FIFO, a disabled or quiescing ring, a queue cleared by a quiesce, a bus
error or a ``SHAPE_PAIR`` error. The master has at most eight bursts
outstanding across both rings. W beats follow AW order, and a burst's first W
beat is never presented before its AW.

Dump records wait in a 192-record FIFO while the ring is full or the bus is
slow. A dump that finds the FIFO full is dropped.

A dump with ``SHAPE`` and its shape record form a pair, which the ring takes
or drops whole:

* The pair enters the FIFO only when two places are free. Otherwise both
  records are dropped, take their two sequence numbers and count 2 in
  ``DROP_COUNT``. The same holds while the ring is disabled, quiescing or in
  error.
* The dump burst of a pair is issued only when the ring has room for both
  records.
* ``WR_PTR`` moves past a pair, by 2, when both of its bursts have returned
  OKAY. It never points between the two records of a pair.
* ``DUMP_WATERMARK`` is checked when ``WR_PTR`` moves, so it counts whole
  pairs.

No dump record or shape record is lost while the ring has space, AW and W
handshakes complete within 16 cycles, every write response returns within
10,400 cycles of its burst's last W beat, and at most 192 dump ring records
(96 dumps with ``SHAPE``, for example) and one strobe arrive in any 384,000
cycles. Each burst then holds one of the eight outstanding places for at most
16 + 8 x 16 + 10,400 plus a few register cycles, about 10,550 cycles. W
beats follow AW order, so a burst can also wait for the beats of up to seven
bursts ahead of it, a skew of at most 7 x 128 = 896 cycles that is paid once
in a busy period. The 288 bursts of 384,000 cycles therefore need at most
36 x 10,550 + 896 = 380,696 cycles.

The bound covers a burst as well. When all 96 channels close intervals with
``SHAPE`` in one block, the 192 records reach the ring at the loop unit's pace
and the FIFO holds all of them, whatever the bus latency, when it was empty
before. Repeated every 384,000 cycles with the strobe in the same block, this
is the case above, so the same 10,400 cycles hold.

Dumps reach the ring writer at the loop unit's pace, and the dump rate check
of the commands keeps the channels' combined rate within it. A dump that
still finds the tracking path's dump queue full is dropped whole before it
reaches the ring. It takes no sequence number and is reported by
``ERR_STATUS.QUEUE_DROP``, ``QUEUE_DROP_COUNT`` and ``QUEUE_DROP_CHAN``, not by
the ring's ``DROP_COUNT``.

A strobe's 96 measurement records wait in the measurement buffer until they
are written. The buffer is free again when each of them has had its OKAY
response or has been dropped, and that sets ``IRQ_STATUS.MEAS_DONE``. With the
measurement ring disabled the records are dropped and the buffer frees at
once. Records dropped after a bus error free the buffer in the same way.

``IRQ_STATUS.DUMP_WATERMARK`` is set when the write pointer moves and the
ring then holds ``WATERMARK`` records or more. ``DUMP_TIMEOUT`` is set when
the ring has held unread records for ``TIMEOUT`` consecutive block sweeps with
neither pointer moving. A write that leaves ``TIMEOUT`` at or below the sweeps
already counted (lowered from 1,000 to 100 after 600 sweeps, or set from 0)
sets ``DUMP_TIMEOUT`` at the next such sweep, unless the ring has already timed
out since a pointer last moved or the ring last emptied.

Bus errors
~~~~~~~~~~

On the first SLVERR or DECERR response of a ring, the ring's write pointer
stays at the failed record, ``ERROR`` is set, the failing burst's address is
latched in ``ERR_ADDR``, and ``ERR_STATUS.DUMP_AXI`` or ``MEAS_AXI`` is set.
When the failed burst belongs to a pair, the pointer stays at the pair's dump
record and both records count as dropped, whichever of the two failed. A dump
record written before its shape burst failed is therefore overwritten by the
next record after the ring is enabled again, and firmware never sees a dump
with ``SHAPE`` without its shape record.
Write responses are registered before the rings see them, so the ring issues
no AW presented later than the cycle after the failing response, and a burst
loaded in the response's own cycle still goes out as an outstanding burst.
Its outstanding bursts complete their W beats and their responses are
absorbed, including any further error among them. The failed record, the
records in flight after it, those waiting in its queue and those arriving
while ``ERROR`` is set are all dropped. Writing ``CTRL`` with ``ENABLE`` set
clears ``ERROR`` once the outstanding responses have returned, and the ring
issues again from ``WR_PTR``.

Writing ``ENABLE`` as 0 starts a quiesce: the ring drops every new record and
every record in its queue, sends the W beats of every accepted AW, waits for
every response, then clears its pointers. ``BUSY`` reads 1 until then.
