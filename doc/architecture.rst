Architecture
============

``csl_baseband`` is one synchronous block clocked at 384 MHz. Samples arrive
at 38.4 Msps, one valid in every ten cycles, so sixteen samples make a block
of 160 cycles. We organise all tracking work around that block: one correlator
slice handles one channel's sixteen samples in one cycle, and the 96 channels
take turns in fixed slots. Everything a channel needs between its slots lives
in SRAM, so the logic per channel is a few words of memory and a few reset
flops.

.. code-block:: none

   fe_i/fe_q/fe_valid                                        AXI4-Lite slave
         |                                                          |
    [csl_front] --block + strobe--> [csl_track] <----commands---- [csl_host]
     conditioning,     |             stage 1: context, setup,   ^    |   ^
     notches, blanker, |                      commits, updates  |    |   |
     time base, PPS    |             NCO -> code generator ->   |    |   |
         |             |             correlator + integration   |    |   |
      pps_out          |                 |            |         |    |   |
                       |            dump queue   measurement ---+----+   |
                       |                 |          buffer      |        |
                       |            [csl_sync] dump side -------+ align  |
                       |                 |                      |        |
                       |            [csl_loop] loop unit -------+ update |
                       |                 +------------------> ring writer
                       +--> [csl_acq] acquisition                   |
                               handover starts ---> csl_track  AXI4 master, irq

Block schedule
--------------

The sample counter counts accepted samples from reset. Block ``k`` holds
samples ``16k`` to ``16k+15``, and every NCO value, epoch, dump and measurement
is defined against this count. The reference model therefore never needs the
cycle timing, and the only cycle-exact rules are those in the interface
specification's block schedule.

When a block is complete the front end hands it to the tracking path, and the
scheduler issues slots 0 to 95 on consecutive cycles. Channel ``c`` lives in
bank ``c mod 2`` at address ``c / 2``. Each bank is a single-port SRAM, so
bank 0 is read on even slot cycles and bank 1 on odd ones, and every slot is
written back 31 cycles after its read, on the other parity. The same channel
is read again at least 160 cycles later, after its writeback, so there is no
read-after-write hazard and no bypass. The latency must stay odd and under 64.
With an even latency ``L``, channel ``c`` would be written back in the cycle
in which channel ``c + L`` of the same bank is read, so a stage is only ever
added together with a second one, or in place of one removed. The shape taps were
added within the existing stages, and the latency is still 31. The free bank cycles carry start images
and the host's context snapshots.

Slot pipeline
-------------

One slot carries one channel through these stages, one channel entering per
cycle:

#. Stage 1 reads the context and setup words and the lifecycle flops. It arms
   a start at its named block, applies a pending commit in the block after an
   interval boundary, merges a loop update due in this block, and executes a
   pending abort.
#. The NCO stage computes the sixteen carrier phases ``P + k F`` and code
   positions exactly, finds the epoch sample, takes the measurement values at
   the strobe sample, and produces the next block's NCO words.
#. The code generator steps the two LFSRs (or reads the code SRAM), keeps a
   window of eleven finished pilot and data chips (from 2 before to 8 after
   the block's first prompt chip) with multiplexing and secondary codes
   applied, and produces the replica chip of each correlator and shape tap
   for each sample, with the BOC subcarrier.
#. The correlator wipes off the carrier with the 32-phase table, correlates
   very early, early, prompt, late and very late on the pilot, a prompt on
   the data code and, when enabled, the eight shape taps on the pilot, and
   splits the sums at the epoch sample. Each segment sum is
   shifted by 0 to 2 bits with round half to even and added to its 24-bit
   saturating accumulator. An interval that closes becomes a dump.
#. The measurement buffer taps the slot after the NCO stage when the block
   holds a strobe.
#. Writeback stores the context and records the lifecycle changes that the
   slot caused.

All NCO and setup changes take effect at the first sample of a block, so the
NCO stage never handles two increments in one block. A commit waiting for a
boundary in block ``b`` is applied in the channel's slot of ``b + 1``. The
samples of block ``b`` after the boundary belong to the new interval but still
use the old words, and the model does the same.

The pre-shift exists because the carrier table reaches ``|cos| + |sin| = 9``
and a 2-bit sample reaches 3, so an unshifted sum grows by up to 27 a sample
and would overflow 24 bits after about 8 ms. We shift by interval length
(0 bits up to 7 ms, 1 bit to 14 ms, 2 bits to 20 ms). The rounding is half to
even because plain rounding half up adds close to a quarter count to every
segment at the 2-bit shift, and at 45 dB-Hz over 20 ms that moves the carrier
phase by several degrees.

Channel lifecycle
-----------------

A channel is stopped, armed, waiting for its epoch, running or stopping. The
state and a 2-bit generation sit in reset flops, so nothing after a reset
trusts RAM. A start writes the whole context in a free bank cycle and names a
block ``B``. In block ``B`` the NCOs start from the staged words, and the
channel waits without correlating until the prompt code crosses an epoch. At
that sample the LFSRs load, and the first interval opens through the same
split that closes intervals later, so no LFSR ever has to jump. Firmware and
acquisition handover both start channels this way.

The start also sends a start marker down the dump queue in channel order,
carrying the generation and the NCO words. The dump side and the loop unit
initialise every piece of the channel's state from it before its first dump,
and any loop update or status carrying an older generation is discarded.

A stop ends the channel at its next interval boundary with a dump marked last.
An abort stops it at its next slot without a dump, whatever its state, which
is the way out of a start that can never fire.

Dump path
---------

Dumps leave the pipeline in block order and, within a block, in channel order.
They enter the dump queue, which holds 192 entries: a block's worth of dumps,
because every channel can close an interval in the same block, and as many
markers. The queue is read by a chain
of three units, each taking one entry at a time in order with a valid and
ready handshake:

#. The dump side (``csl_sync``) keeps each channel's bit-sync histogram and
   secondary-code correlation, posts alignment changes for block ``b + 128``
   (``csl_align_post_t``) and attaches its sync state (``csl_sync_info_t``)
   to the dump.
#. The loop unit (``csl_loop``) runs the discriminators, lock detection and
   loop filters, posts one update per dump for block ``b + 128`` through the
   pending update file, and attaches its outputs (``csl_loop_res_t``) to the
   dump.
#. The host unit builds one 64-byte record per dump and writes it to the dump
   ring.

The units behind the queue take one entry at a time, and the loop unit, the
slowest of them, takes up to 208 cycles an entry. 96 dumps of 208 cycles fit
into 128 blocks, so starts and commits are checked against one dump per
channel every 128 blocks. The check multiplies: the shortest interval the
channel can run must reach 2,176 samples (136 blocks), and a command that
fails is refused with ``TOO_FAST``. The extra 8 blocks cover a loop that
raises the code rate by up to 6.25%, which is as far as the loop unit's clamp
lets it go. Markers are outside this budget, so commits at every interval on
many channels can still outrun the loop unit. The check sits beside the
command decision in ``csl_cmd_check``, which keeps a few bits of code length,
checked rate and interval of every channel in flops, together with the bits
of the field rules (the alignment, ``USE_DATA``, whether the epoch bound holds
at the channel's rate and which secondary codes can be followed). The host
holds its staged image for four cycles before a command, so the image half of
every check is worked out in three register stages ahead of the decision. The
acquisition holds its command until it is answered and is decided from its
third cycle, so its image half takes two stages. The channel bits that a
decided command changes are worked out in the next cycle and stored a cycle
later, so a host command reads a pending write from its register (two host
commands are never decided in adjacent cycles), and an acquisition command
waits until the write to its channel is stored.

Dumps and markers have 96 places each in the queue, counted apart, so a
marker never takes a dump's place. A marker is never dropped. The tracking
path reserves a marker place at every accepted start and every apply, and
frees it when the dump side takes the marker (or an abort cancels an armed
start). An apply waits for a later boundary, a host start is refused as busy
and an acquisition start waits while the reservations reach the limit, so
every marker in flight already has its place. Markers still take the loop
unit's time, which the dump rate check does not budget, so a commit round on
many channels at the shortest intervals can make the loop unit fall behind. If the loop unit falls behind its budget anyway, the queue
drops dumps rather than stall the slots. Every drop goes to the host as an
event with the channel number, and the channel's next dump carries a ``GAP``
flag so the loop unit reseeds its history.

The pending update file keeps an alignment entry beside each channel's loop
update, so the two units post independently and both posts from one dump
take effect at the same block. A dump marked last, and every marker, posts
nothing.

When stage 1 merges an update that carries a status, the status store keeps
it with the low bits of the update's target block. Measurement reads it as
the slot passes on to the measurement buffer and evaluates the PCPC residual
at the strobe sample in five more stages (one 32-bit subtract, sixteen 8x8
multiplies side by side, then three rounds of adds). The residual's whole
cycles go into the measured carrier cycle count and its fraction into
``RESIDUAL``. The host reads C/N0 and
flags from a copy of its own, so the two readers never wait for each other.

Shape taps
----------

A channel with its shape taps enabled runs eight more pilot correlators at
offsets of its own choosing within 1.5 chips of the prompt, for firmware that
fits a direct path and reflections to the correlation shape. The tap sums
are accumulated exactly like the pilot sums and live in the context word,
which grows by 393 bits (eight complex 24-bit accumulators, eight saturation
flags and the ``PARTIAL`` flag) to 1,262 bits on five 64x256 macros in each
bank, so
they are read and written only in the channel's slot and the banks gain no
port. The tap setup (``csl_shape_setup_t``) rides in the slot setup.

A dump whose closing block runs with the taps enabled carries ``SHAPE``.
Its tap sums (``csl_shape_t``) go into a shape FIFO beside the dump queue,
pushed in the same cycle as the dump and under the same admission decision,
so both enter or neither does, and markers push nothing. The dump side and
the loop unit never see the tap sums. They pass every entry on, markers and
dumps alike, and only the host's record builder pops the shape FIFO, because
only the last reader of an in-order FIFO can pop it safely. If the dump side
released a shape entry for a dump it had finished with while the loop unit
still held an earlier flagged dump, the loop unit's dump would take the later
entry's sums.

The shape FIFO must hold every flagged dump between its push and the
builder: the 96 dump places of the queue, the dump side's eight-entry buffer
and the loop unit's one entry, 105 in all. The builder pops in the cycle that
the dump arrives, so it holds none. The FIFO has 128 entries, two rows of
64x64 register files, and an assertion checks that it never passes 105.

Two kinds of marker travel with the dumps and make no record. A start marker
is pushed in the slot of a start's block ``B``, and an apply marker in the
slot where a commit is applied. A marker slot never also closes an interval,
because a commit applies in the block after a boundary and every code period
is longer than two blocks, so one slot still pushes at most one entry. Each
carries, in place of the sums, the channel's loop and dump-side setup words
as they stand after the start or commit, and the field mask that the commit
named (``csl_marker_t``). Because the marker sits in channel order between
the last dump of the old setup and the first dump of the new one, the units
behind the queue switch setup at exactly the right dump. The dump itself
carries its setup version, interval length and input mode.

Those 272 bits of words never ride the slot pipeline. A start writes them
into a register file beside the banks, stage 1 writes the words that an
applied commit names in the cycle after the slot read, and the correlator
stage reads the channel's words a cycle before its entry reaches the queue.
Nothing else writes a live channel's words in between, because a start needs
a stopped channel. The start image yields the register file's write port to
an apply and waits a cycle, which only happens inside a sweep.

Host and rings
--------------

The AXI4-Lite slave holds global setup, the staging registers and commands,
input-conditioning setup and statistics, the time base, the code-memory
window and the ring setup. A command takes effect two cycles after its write
is accepted, which gives the tracking path and the front end one fixed cycle
in which to decide it. Four address ranges are windows onto the registers
of the notch filters, the dump side, the loop unit and acquisition. The host
turns an access there into one request to the unit and answers the bus when
the unit does, so the other units need no AXI logic of their own.

The AXI4 master writes 64-byte records as single bursts, with up to eight
bursts outstanding and one ID, so responses return in order. A 192-record FIFO
absorbs a whole block of dumps with their shape records, so the tracking path
never stalls. The write pointer moves only on OKAY responses, and a bus error
freezes the ring at the failed record until firmware re-enables it. A dump
record and its shape record are one pair for the ring: the FIFO takes or
drops both, the write pointer moves past them only when both are OKAY, and an
error on either freezes the ring at the dump record.

Time base and measurement
-------------------------

The PPS compare acts at the sample level in the front end. The strobe compare
is latched once per block, just before the sweep, so a strobe is seen by every
channel or by none, and a compare that names a block whose sweep has started
is refused. The measurement taken at the strobe sample is exact: the NCO stage
evaluates the phases at that sample from the block-start words, so a strobe on
an epoch sample reports chip 0 and the new epoch count.

Input conditioning
------------------

Each sample gets ten cycles. DC removal is a first-order tracker with a
programmable shift, and requantization gives a sign and a magnitude bit, with
the magnitude threshold servoed once per 1,024 samples toward a target
occupancy. A channel in 1-bit mode uses the signs alone, with a sign-only
carrier replica. Two adaptive complex notch filters and a pulse blanker sit
between DC removal and requantization. Each notch filters a sample in one
cycle with a prediction prepared during the previous sample, and its own
two-stage multiplier forms the next prediction over five of the ten cycles,
with the prediction ready nine cycles after the accept. Notch 2
works on notch 1's output of the same sample. The blanker zeroes a sample
whose ``|I| + |Q|`` reaches a threshold, and a programmed number of samples
after it, and marks them in the block's blank mask. Every conditioned sample
also goes to the acquisition tap with its sample number.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Form
   * - Context (``csl_ctx_t``)
     - Two banks of 48 words, five 64x256 single-port macros per bank
   * - Setup (``csl_slot_setup_t``)
     - Two banks of 48 words of 641 bits, three 64x256 single-port macros per
       bank
   * - Loop and dump-side words (``csl_cfg_words_t``)
     - 96 words of 272 bits on ten 64x64 register files (two rows of five)
       beside the banks, written word by word through ``csl_rf_1r1w_mask``.
       The field mask of a write is registered in the slot read cycle as 68
       equal flop copies, so each mask gate drives eight macro pins
   * - Pending commit and update files
     - Per channel, register files behind ``csl_rf_1r1w``. The loop and
       dump-side words of the commit file take ten 64x64 register files,
       written word by word through ``csl_rf_1r1w_mask``
   * - Channel loop status
     - 96 words of 124 bits on four 64x64 register files for measurement,
       a 96 x 32 flop copy for the host, and a reset flop per channel
   * - Lifecycle, generation, pending flags, dump rate and field rule values
     - Reset flops (``csl_cmd_check`` keeps 34 bits per channel)
   * - Code memory
     - 4,096 words of 32 bits, single port, tracking before acquisition
       before host
   * - Dump queue
     - 192 entries, 1R1W, 96 places for dumps and 96 for markers
   * - Shape FIFO
     - 128 entries of ``csl_shape_t`` beside the dump queue, on 64x64
       register files
   * - Record FIFO
     - 192 records
   * - Measurement buffer
     - 96 entries, one strobe
   * - Dump-side state
     - One word per channel in ``csl_sync``, single-port RAM
   * - Loop state and setup buffers
     - One state word and two setup buffers per channel in ``csl_loop``,
       single-port RAM
   * - Acquisition snapshot, code buffer, noncoherent sums and job queue
     - Single-port RAMs and a register file in ``csl_acq``

Every RAM sits behind the wrappers in ``rtl/common``. Arrays of 4,096 bits or
less are flops; larger ones map to the ASAP7 fakeram and fakeregfile macros.
Register files use the 64x64 macro only, one row of macros for every 64
words, because the router cannot reach the pins of the 128x64 one. A read
picks its row by a registered copy of the upper address bits, so it still
takes one cycle.

Rules across units
------------------

These rules tie the tracking path to the loop unit and acquisition. Their
details are in :doc:`loop` and :doc:`acquisition`.

* A commit that writes the carrier frequency or code rate marks the channel,
  and a loop update computed from a dump before that commit keeps its status
  and alignment but drops the frequency it carries, so the host's value holds
  from its own block.
* Loop coefficients are double-buffered. Each applied commit builds the new
  buffer as a full copy of the active one with the written fields replaced,
  before the first dump with the new setup version is filtered, so a partial
  commit never selects stale or unwritten coefficients.
* In PCPC mode the thesis's beginning-phase offset (Digital Carrier and Code
  Tracking for Global Navigation Satellite System, chapter on the PCPC
  structure) is zero, because our carrier NCO is continuous and does not
  restart at each interval. What remains is the FLL's own frequency step
  inside an interval. The correction added back is the mean extra phase over
  the interval, ``step x M^2 / (2N)`` for ``M`` samples after the step in an
  interval of ``N`` samples, not the extra phase at the interval's end, which
  would be about twice as large.
* Acquisition of BOC(1,1) signals stores subcarrier half-chips as the code and
  resamples to two samples per half-chip, so the main peak is searched at its
  true delay rather than on a side peak. Hypothesis and rate are converted to
  chips at handover.
