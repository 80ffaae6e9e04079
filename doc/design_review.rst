Design review
=============

The plan was reviewed before design work by reading it against the
requirements and working concrete cases through it. Each row below is a case
that broke the plan, the fix that went into the architecture and the
specification, and the test or run that covers it. Tests are top-level tests
from ``dv/tests/tests.txt`` unless they name a unit (``unit/...``). A part
marked "not built" has its rule in the specification and its case in the test
plan, and is covered when the unit lands.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A channel restarted on another PRN and Doppler inherits the previous
       run's loop, histogram and alignment state, and after reset the same
       stores hold random data
     - high
     - Lifecycle state and a 2-bit generation in reset flops; a start writes
       the whole context and sends a start marker through the dump queue;
       updates and status with another generation are discarded
     - ``restart_other_prn``, ``random_ram_start``, ``stop_start``; the
       dump side's histogram by ``sync_restart_prn``; the loop side by
       ``loop_restart`` and ``unit/loop`` (``restart``)
   * - DR-2
     - Status and PCPC phase seen by a measurement depend on how far the loop
       units have got through a burst of dumps
     - high
     - Status and residual travel in the pending update and take effect at
       block ``b + 128``; the residual is a phase and a rate evaluated at the
       strobe sample, and its whole cycles are added to ``CARR_CYCLES`` so
       the measured phase stays continuous over a residual wrap
     - ``unit/loop`` (``pcpc_wrap``); the update file's target-block rule and
       the residual's cycles in ``unit/track``
   * - DR-3
     - The thesis's beginning-phase correction gives a frequency estimate off
       by hundreds of hertz when ``f T`` is not whole, because our NCO is
       continuous
     - high
     - The beginning-phase term is zero; only the FLL's own step inside an
       interval is corrected
     - ``unit/loop`` (``pcpc_fraction``: 1,250.5 Hz against an NCO at
       1,250.0 Hz with FLL steps inside intervals)
   * - DR-4
     - A start merged after its block never applies or applies late, a start
       to a running channel lands mid-interval, and a stop merged with a
       start loses one of them
     - high
     - Lifecycle states with the acceptance table of the interface
       specification, refusals with status, counter and sticky error
     - ``start_timing``, ``stop_start``, ``abort_cases``; a handover to a
       busy channel and a late handover in ``unit/acq``
   * - DR-5
     - A commit that races the multi-cycle apply is lost or applied twice
     - medium
     - The apply reads and clears the entry in one cycle of the slot after
       the boundary; a later commit stays pending
     - ``commit_race`` (commit in every cycle from 4 before to 4 after the
       apply read), ``unit/track``
   * - DR-6
     - Acquisition handover positions need a reduction modulo the code length
     - high
     - Start block ``B = B0 + N P`` and a position needing one conditional
       add or subtract of ``L``
     - ``unit/acq`` handover cases, start commands compared with the model
       (no top-level handover test yet)
   * - DR-7
     - Two adaptive notches need 16 multiplies per sample against 10 cycles
     - high
     - One multiplier per notch
     - ``unit/front`` (notch outputs bit for bit, product sequence assertion)
   * - DR-8
     - 24-bit accumulators overflow after about 8 ms of a clean full-scale
       signal
     - medium
     - Segment sums shifted by 0 to 2 bits by interval length, with
       round half to even; accumulators saturate and flag
     - ``accum_no_saturation``, ``accum_saturation_flag`` (``make
       test-long``), ``unit/corr``
   * - DR-9
     - Snapshot capture takes longer than the whole search budget
     - medium
     - The budget counts from the first snapshot read; capture and search
       cycles are reported apart
     - ``unit/acq`` budget run on a stored snapshot (``make test-long``)
   * - DR-10
     - A burst of 96 dumps with a slow bus drops records
     - medium
     - 64-byte records, a 96-record FIFO, a stated lossless bound, counted
       drops and sequence gaps
     - ``mixed_96``, ``axi_lossless``, ``axi_long_stall``
   * - DR-11
     - A mode or coefficient change is applied to the old interval's dump
     - high
     - Setup version in every dump; coefficients double-buffered in the loop
       unit
     - setup version in dump records by ``commit_race``; the loop side by
       ``loop_partial_commit``, ``loop_pcpc_short`` and ``unit/loop``
       (``partial_commit``, ``mode_switch``)
   * - DR-12
     - An AXI error or reset with bursts outstanding corrupts the ring or
       leaves a transaction unanswered
     - high
     - Freeze at the first error, absorb responses, count drops, latch the
       address; disable quiesces; the reset covers both ends of each link
     - ``axi_errors``, ``ring_disable``, ``reset_traffic``, ``unit/host``
   * - DR-13
     - A compare written during a sweep reaches only some channels
     - medium
     - Compares are latched before slot 0; a compare for a started sweep is
       refused
     - ``compare_sweep``, ``unit/front``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A host frequency commit is overwritten 127 blocks later by the loop
       update computed from the dump before it
     - high
     - An update whose setup version differs from the channel's drops the
       frequency that the applied commit wrote
     - rule in the update file, ``unit/track``; with the loops closed by
       ``loop_commit_race``
   * - R2-2
     - A partial commit switches the loops to a coefficient buffer with stale
       or unwritten fields
     - high
     - Each apply builds the new buffer as a full copy of the active one with
       the written fields replaced
     - ``loop_partial_commit``
   * - R2-3
     - Rounding every segment sum half up biases the carrier phase of 20 ms
       integrations by several degrees
     - medium
     - Round half to even in the specification, the RTL and the model
     - ``sum_rounding_bias`` (``make test-long``), ``unit/corr``
   * - R2-4
     - Acquisition without the BOC subcarrier finds E1 signals only on a side
       peak half a chip off
     - high
     - BOC(1,1) jobs search subcarrier half-chips at two samples per
       half-chip
     - ``unit/acq`` BOC(1,1) case, peak within a quarter chip of the delay
   * - R2-5
     - The PCPC step correction adds about twice the phase that the sum saw
     - medium
     - Add the mean extra phase ``step x M^2 / (2N)``
     - ``unit/loop`` (``pcpc_fraction``, ``pcpc_compare``, design and model
       bit for bit)
   * - R2-6
     - A channel armed for a far block, or waiting with rate 0, can be neither
       stopped nor restarted without a block reset
     - high
     - An abort command, accepted in every state but stopped
     - ``abort_cases``, ``abort_running_rate0``, ``random_soak``

Third review
------------

The dump rate rule, the alignment version and the acquisition changes (result
queue, distinct peaks, snapshot reuse and the 4-bit snapshot) changed the
architecture, so their plan went to a reviewer who had only the requirements
and the changed plan. Rows R3-1 to R3-10 and R3-A1 to R3-A5 are that review's
findings. The rows after them are defects and misses that tests, runs and
reasoning found in the design before the review, with the fix that went in.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - A 128-chip code accepted near the rate bound is driven by the loop's
       code rate to epochs of 341 samples, far below the bound
     - medium
     - The loop unit clamps the code rate it posts to ``R_REF + (R_REF >> 4)``
       of the start or the last code-rate commit
     - ``unit/loop`` (``rate_clamp``)
   * - R3-2
     - Apply markers are outside the rate budget, so one commit per interval
       on 96 channels at the bound needs more loop cycles than the interval
       gives
     - medium
     - The budget stays at dumps only and the specification says so; a
       commit is held while the queue holds more than 160 entries, and what
       still overflows is dropped and reported
     - ``unit/track`` (queue overflow)
   * - R3-3
     - After 96 dumps in one block the last loop update is ready 45 cycles
       after block ``b + 128`` is handed on, so it is late
     - medium
     - The loop unit takes at most 208 cycles an entry, asserted at 207 by
       its checker
     - ``unit/loop`` (``burst96`` and every run)
   * - R3-4
     - A dropped dump had no register to report it
     - medium
     - ``ERR_STATUS.QUEUE_DROP``, ``QUEUE_DROP_COUNT`` and ``QUEUE_DROP_CHAN``
     - ``unit/host``
   * - R3-5
     - A commit of ``ST_SYNC`` or ``ST_INTERVAL`` returns an aligned channel
       to 1-epoch intervals while the loop keeps gains for long ones, and
       the third-order PLL goes unstable
     - high
     - No hardware change. The specification requires firmware to commit
       gains fit for 1-epoch intervals with such a commit, and the record's
       ``ALIGNED`` flag shows the interval in force
     - ``loop_realign`` (2-epoch intervals)
   * - R3-6
     - The ring section still gave the old traffic limit of one dump per 320
       cycles
     - low
     - Rewritten around the rate check and the queue drop registers
     - Text only
   * - R3-7
     - The stop bound assumed steady input and a steady code rate
     - low
     - The bound is stated in samples, with what stretches it
     - ``sync_soak``
   * - R3-8
     - Any applied commit flips the setup version, so with a carrier commit
       at every dump every alignment post is dropped and the channel never
       aligns
     - high
     - A separate one-bit alignment version, cleared by a start and flipped
       only by commits naming ``ST_INTERVAL`` or ``ST_SYNC``
     - ``unit/sync`` (posts through the real pending update file),
       ``unit/track``
   * - R3-9
     - A dropped dump shifts the dump side's epoch count, so an L5 pilot's
       secondary code lands one chip late
     - medium
     - A sync dump with the gap flag restarts the search
     - ``unit/sync`` (dropped dumps)
   * - R3-10
     - The alignment timing and the one-bit version assumed a 1 ms code
       period that the field limits do not give
     - low
     - Both rest on every epoch exceeding 2,048 samples, from the rate check
       and the loop's code rate clamp
     - ``unit/track`` (rate check), ``unit/loop`` (``rate_clamp``)
   * - R3-A1
     - 23-bit coherent sums overflow on a full-scale signal over 32,768
       samples
     - medium
     - 24-bit sums
     - ``unit/acq`` (full-scale case)
   * - R3-A2
     - An abort discards a finished result that waits for room after its
       handover started a channel
     - medium
     - An abort leaves a held result, which enters the queue at the next pop
     - ``unit/acq`` (result queue case), ``acq_result_queue``
   * - R3-A3
     - Reuse of a snapshot is refused at 2.4 ppm of code Doppler between
       satellites
     - low
     - Reuse accepted within ``Rk >> 16`` (about 15 ppm) of the capture rate
     - ``unit/acq`` (reuse cases), ``acq_reuse_refused``
   * - R3-A4
     - ``RES_SEARCH_CYCLES`` counts the wait for the host to pop
     - low
     - The count stops while a result waits for room
     - ``unit/acq`` (result queue case)
   * - R3-A5
     - The peak list can lose a distinct fourth peak
     - low
     - A ranked list of eight with the first four reported; the remaining
       case is stated in the specification
     - ``unit/acqmodel`` (the reviewer's six cells); no directed design case
   * - R3-11
     - The first residual after a PCPC entry has no cycle reference, so the
       measured carrier phase jumps by about 340 degrees
     - high
     - An entry continues from the zero residual published outside PCPC
     - ``unit/loop`` (``mode_switch``, ``interval_change_pcpc``),
       ``loop_pcpc_continuity``
   * - R3-12
     - A dump dropped at the full queue leaves the loop's history spanning
       two intervals
     - medium
     - The next dump carries ``GAP``, which clears the loop's history flags
     - ``unit/loop`` (``gap``, ``gap_pcpc``)
   * - R3-13
     - Dumps past about one per 320 cycles overflow the dump queue with only
       an assertion to show it, and a short code lets a later post replace a
       pending one
     - high
     - Starts and commits whose interval is under 2,176 samples are refused
       (``TOO_FAST``); a dump that finds 96 entries is dropped whole,
       counted and reported with its channel
     - ``unit/track``, ``dump_rate``; ``queue_drop`` allows drops but
       reaches none at the top level (known issue)
   * - R3-14
     - A commit naming only ``ST_SYNC`` restarts the search but leaves the
       channel aligned, so the search never sees a sync dump
     - high
     - The commit clears the alignment
     - ``unit/track`` (sync commit), ``unit/sync``, ``sync_commit_restart``
   * - R3-15
     - Bit sync declares on noise when the time-out is long, because every
       bin keeps growing under the count-and-margin rule
     - medium
     - Sync needs the best bin to hold a share of all counts,
       ``(8L + BIT_MARGIN) m1 >= (8 + BIT_MARGIN) S``, besides ``BIT_COUNT``,
       so the rate does not grow with the time-out
     - ``unit/sync`` noise runs over 20 seeds at 65,535 and the model study
       (``make test-long``), ``unit/sync``
   * - R3-16
     - Prompt sums read about 1.7 dB below the nominal C/N0, because the
       test input was mid-tread with DC removal off and the threshold far
       from the servo's, and with the servo on the DC estimate's jitter
       decided the magnitude bit at a converter level
     - medium
     - Mid-rise input in the tests that quote a C/N0; the DC estimate is
       subtracted on the converter's half-LSB grid
     - ``unit/model`` (input chain within 0.2 dB), ``unit/front``
   * - R3-17
     - An acquisition result is overwritten when the host reads late, four
       peaks can all be one signal, and a reused snapshot of another rate is
       searched on the wrong samples
     - high
     - Result queue of four, peaks kept apart by ``SEP_HYPS`` and
       ``SEP_BINS``, reuse refused as ``MISMATCH``
     - ``unit/acq``, ``acq_result_queue``, ``acq_two_peaks``,
       ``acq_reuse_refused``
   * - R3-18
     - The port path from ``m_axi_wready`` into the dump ring's room flag and
       the input ports of the front end and the host miss 384 MHz
     - medium
     - A skid buffer on W, a registered B path, and registered copies of the
       front end's compare words
     - ``make synth`` (``csl_host``, ``csl_front``)
   * - R3-19
     - The code generator's step, the rotated prompt and the dump side's
       post entry miss 384 MHz in the full netlist
     - medium
     - The eighth generator step moved a stage, the rotated prompt takes one
       local copy and split products, the post's target add is split over
       two stages
     - ``make synth`` (``csl_track``, ``csl_loop``, ``csl_sync``)

Fourth review
-------------

The secondary-code sync rule and the acquisition push rule changed, so their
text went to a reviewer who had only the requirements and the two changed
sections. Rows R4-1 to R4-11 are that review's findings. The rows after them
are defects that runs and tests found before or beside it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - On L5 with ``USE_DATA`` set, the search syncs on the NH10 data code
       and restarts both codes on its edge, so the NH20 pilot code lands in
       mid-period in half the searches (E5a and B2a likewise)
     - high
     - None in the design. The document asks firmware to search on the
       pilot for such signals, and the case is a known issue
     - none
   * - R4-2
     - ``SEC_HITS`` 20 would need 32 hits, past the 5-bit run count
     - low
     - None needed: ``SEC_HITS`` has 4 bits and the added term at most 15,
       so at most 30 hits are needed
     - ``csl_sync_chk``
   * - R4-3
     - The 30 dB-Hz figure does not say which component's C/N0 it means, and
       at 30 dB-Hz for the whole L5 signal only 33% of NH10 searches declare
     - medium
     - The figure is stated for the followed component
     - ``unit/sync`` (reset-settings run, model study)
   * - R4-4
     - With ``K <= 2 SEC_ERRORS + 1`` every window is a hit, and short codes
       reach the noise figure at no setting
     - low
     - None, listed as a known issue
     - none
   * - R4-5
     - With ``SEC_HITS`` 0 a dump without a hit could be read as declaring
     - low
     - A declaration needs a counted hit on that dump
     - ``unit/sync``
   * - R4-6
     - ``sec_len`` has 8 bits but the code register 128 signs
     - low
     - None needed: a start or commit with a length above 128 is refused as
       ``BAD_FIELD``
     - ``unit/track``
   * - R4-7
     - An epoch of 2,050 samples, which the code rate clamp allows, can end
       two samples into the block after a boundary, so a secondary restart
       would land one epoch late
     - low
     - None, listed as a known issue
     - ``sync_epoch_bound`` runs epochs from 2,176 samples only
   * - R4-8
     - A push request in the cycle in which a job leaves a full queue has no
       stated outcome
     - low
     - Stated: the request still counts the job and is refused ``FULL``
     - ``make formal`` (``acq_push``)
   * - R4-9
     - A push accepted next to an abort has no stated outcome
     - low
     - Stated: every push accepted before ``ABORTING`` reads 1 is removed
     - ``unit/acq`` pushes only while ``ABORTING`` reads 1, so none for a
       push next to the request
   * - R4-10
     - A staging write in the cycle after a push has no stated effect on the
       pushed job
     - low
     - Stated: the job keeps the values of its request
     - ``unit/acq`` (``push_burst_case``)
   * - R4-11
     - The code that ``ACQ_CMD`` reads after an accepted push is not stated
     - low
     - Stated: 0, the code of the latest push request
     - ``unit/acq``
   * - R4-12
     - Secondary sync declared on noise at long time-outs: 29 of 64 NH10
       noise searches declared within a time-out of 65,535 on the earlier
       rule, which misplaces the epoch count
     - high
     - The run follows one phase, and a declaration needs ``SEC_HITS`` plus
       one hit for each doubling of the code periods seen
     - ``unit/sync`` noise runs over 20 seeds and the model study (``make
       test-long``), ``sync_sec_short``, ``sync_fail_noise``
   * - R4-13
     - Two push requests in consecutive cycles at 15 queued jobs overflowed
       the job queue
     - high
     - The full check counts the push accepted in the cycle before
     - ``unit/acq`` (``push_burst_case``), ``make formal`` (``acq_push``)
   * - R4-14
     - Apply markers that land just ahead of a burst of dumps count against
       the dumps' 96 entries and drop dumps within the dump rate
     - medium
     - None, the drop is counted and reported, and the case is a known issue
     - ``queue_drop_markers``, ``queue_drop_sync``

Fifth review
------------

The dump queue's admission rule, the marker reservations and two new field
rules (the followed secondary code's length and the shortest aligned epoch)
went to a reviewer who had only the requirements and the changed sections of
the specification, before their RTL was written. Rows R5-1 to R5-13 are that
review's findings. The reviewer also worked through thirteen cases that held,
among them the reservation bound at 94, 95 and 96 with an apply and a start in
one cycle, the 2,064-sample bound against an epoch that starts on the first
sample of a block, and a mass start of 96 channels for one block.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - Markers take the loop unit's time, so 96 channels at 2,176-sample
       intervals that close in one block and all commit once leave dumps of a
       later burst without a place at the worst-case entry time
     - high
     - None in the design. The dump rate check states the limit and what
       firmware must keep to (intervals of 3,994 samples, or fewer than three
       applies a block in a commit round), and the case is a known issue
     - ``queue_drop`` (``make test-long``) at the measured pace only
   * - R5-2
     - The budget text gave 213 cycles an entry, at which the last update of
       a 96-dump burst misses block ``b + 128`` by 480 cycles
     - high
     - The bound is 208 cycles an entry, which the loop checker asserts, and
       every text now gives it
     - ``csl_loop_chk`` in every test, ``loop_burst_96``
   * - R5-3
     - On a pilot search of L5 the data code's index would be set to the
       pilot's, outside the NH10 code
     - none
     - Does not hold: the post's index is always 0, at the start of the
       followed code, which starts the other code too once its length
       divides the followed one (R5-8)
     - ``sync_sec_data``, ``sync_sec_l5`` (``make test-long``)
   * - R5-4
     - An abort that stops an armed channel at the slot read of its block
       ``B`` kept its reservation for good
     - medium
     - Every slot read that finds an armed channel with an abort pending
       returns the reservation, at block ``B`` too, and a meeting point says so
     - ``unit/track`` (reservation edges, aborts at block ``B``)
   * - R5-5
     - Channels armed for a far-off block held enough reservations to hold
       the applies of a running channel until that block
     - medium
     - Applies are held only at 96 reservations (95 with a start in the same
       cycle), so with one channel running at most 95 are armed starts and
       its apply goes through
     - ``unit/track`` (reservation edges)
   * - R5-6
     - A commit of ``one_bit`` (``ST_MASK`` bit 4) alone could be read as
       naming ``ST_INTERVAL`` on one side only, which would split the
       alignment versions
     - medium
     - Stated: only bit 3 names ``ST_INTERVAL``, as the tracking side, the
       dump side and the loop unit already read it
     - No test commits ``one_bit`` alone on an aligned channel
   * - R5-7
     - A dump pushed, or a start or apply decided, in the cycle in which the
       dump side takes an entry had no stated outcome
     - medium
     - Stated: the counts at the start of the cycle decide, and a freed place
       counts from the next cycle
     - ``unit/track``, ``make formal`` (``dump_queue``)
   * - R5-8
     - A pilot search with a 10-bit pilot and a 20-bit data code restarts the
       data code on a pilot edge, half of the time in mid-period
     - medium
     - With ``align`` secondary the other code's length, when not 0, must
       divide the followed code's, or the command is refused ``BAD_FIELD``
     - ``use_data_refused``, ``unit/track`` (field rules)
   * - R5-9
     - The hold at 95 deferred the last apply of a full commit round by a
       whole interval
     - low
     - The hold is at 96, or 95 only in a cycle in which a start is accepted
     - ``unit/track`` (reservation edges)
   * - R5-10
     - The mass-start example named a busy refusal that cannot arise and hid
       the applies held behind the start markers
     - low
     - The example now gives the held applies and when the reservations free
     - none
   * - R5-11
     - An acquisition handover met at 96 reservations was refused and lost
     - low
     - An acquisition start waits while the count is 96. A host start is
       still refused ``BUSY``, which the document explains
     - ``unit/track`` (acquisition waits)
   * - R5-12
     - The epoch bound took ``R + (R >> 4)`` past the clamp's cap of
       0x60000000 and refused codes of 774 to 822 chips at the highest rate
     - low
     - The bound takes ``min(R + (R >> 4), 0x60000000)``
     - ``epoch_bound_refused``, ``sync_clamp_bit``, ``unit/track``
   * - R5-13
     - A secondary search on a code of length 0 was accepted
     - low
     - Refused ``BAD_FIELD`` when the followed code has no secondary code
     - ``use_data_refused``, ``unit/track`` (field rules)

Shape taps
----------

The shape taps changed the correlator stage, the context word, the dump path
and the ring, so the plan went to review before its specification was
written (rows DR-14 to DR-18), and the specification went to a second
reviewer who had only the requirements, the plan and the changed sections
(rows R6-1 to R6-9). That reviewer also checked, and found to hold, the
window of chips -2 to +8 at the highest code rate, the 105 places of the
shape FIFO against the plan's holding points, the context word's 1,262 bits
on five macros, the pair rules under quiesce and re-enable, and the
no-loss bound with an event model of eight outstanding bursts.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - One more correlator stage makes the slot latency 32, so channel ``c``
       is written back in the cycle in which channel ``c + 32`` of the same
       bank is read
     - high
     - The latency stays odd. The taps were built inside the existing
       stages and it is still 31
     - ``shape_96`` (every context compared through its dumps), the
       assertion of one user of each bank a cycle in ``csl_ctx_store_chk``
   * - DR-15
     - 96 channels at 1 ms with taps on and a strobe every millisecond give
       288 records in 384,000 cycles, more than eight outstanding bursts
       write at the old 12,000-cycle bound, and a block of flagged dumps
       overflows a 96-record FIFO
     - high
     - 192 records of storage, and a no-loss bound of 10,400 cycles for the
       sustained and the burst case
     - ``shape_bound``, ``shape_bound_burst``, ``shape_bound_sustained``,
       ``shape_bound_past`` (``make test-long``), ``shape_ring_full``,
       ``unit/host``
   * - DR-16
     - The shape record does not fit 64 bytes with ``BOUNDARY``
     - medium
     - No ``BOUNDARY`` in the shape record. ``SEQ`` pairs it with the dump
       record before it
     - Every shape test compares each shape record field by field with the
       model (``shape_corners`` to ``shape_handover``)
   * - DR-17
     - A bus error on the shape burst after the dump burst returned OKAY
       leaves a flagged dump without its shape record, and the watermark
       can count half a pair
     - medium
     - The write pointer moves past a pair only when both bursts are OKAY.
       An error on either freezes the ring at the dump record and counts
       both as dropped
     - ``shape_bus_error``, ``shape_watermark``, ``unit/host``, the
       ``ring_writer`` proof
   * - DR-18
     - A unit that releases a shape entry for a dump it consumed pops an
       earlier flagged dump's entry, and the pairs cross
     - medium
     - No unit between the queue and the builder consumes a dump, and only
       the builder pops the shape FIFO
     - The ``shape_pair`` proof, ``csl_shape_fifo_chk``, ``unit/track``
   * - R6-1
     - A handover start had no tap setup of its own, so whether its dumps
       carry ``SHAPE`` was not defined
     - high
     - ``HO_SHAPE`` in the handover template, checked like ``ST_SHAPE``
     - ``shape_handover``, ``unit/acq``
   * - R6-2
     - ``FIRST`` is 8 bits in the register but was 7 bits when stored, so
       -96 cut to 7 bits became +32 and passed the check
     - medium
     - ``FIRST`` is stored as the whole 8-bit field and checked as such
     - ``shape_corners``, ``unit/track`` (-128, -112 and +80)
   * - R6-3
     - With eight taps within +/-48, ``FIRST`` = +48 and every ``STEP``
       from 14 to 32 can never run, so those corners can only be refusals
     - medium
     - None in the design. The specification says so, and the corners are
       tested as refusals beside the accepted ones at -48, -43 with step 13
       and step 1
     - ``shape_corners``, ``unit/track``
   * - R6-4
     - ``PARTIAL`` was defined both as a changed tap setup and as a commit
       naming ``ST_SHAPE``, which differ for a commit of the same values
     - medium
     - One rule: a commit naming ``ST_SHAPE`` applied during the interval,
       whatever it wrote
     - ``shape_commit``, ``unit/corr``
   * - R6-5
     - Stale figures: the context word's growth, the setup word's width,
       the AXI budget without the W-beat skew of up to 896 cycles
     - low
     - Corrected to 393 bits, 641 bits and 36 x 10,550 + 896 = 380,696
       cycles
     - none
   * - R6-6
     - The 105 places of the shape FIFO named no holding point for a dump
       between the queue and the loop unit
     - low
     - Checked against the RTL: the queue's 96 dump places, the dump side's
       eight-entry buffer and the loop unit's one entry, with the builder
       popping in the arrival cycle
     - ``csl_shape_fifo_chk`` (never above 105), ``unit/track``
   * - R6-7
     - An enable of the ring between the two records of a pair could number
       them in different enables
     - low
     - The pair is decided once, when its dump reaches the ring
     - ``unit/host`` (quiesce with a pair split on the bus)
   * - R6-8
     - A ``SHAPE_PAIR`` drop did not say what it counts, and with one channel
       running taps a lost entry would pass the channel and generation check
     - low
     - It counts 2 and sets ``DUMP_DROP``, and the entry carries the low 16
       bits of its boundary, which the builder checks too
     - ``unit/host`` (each kind of mismatch)
   * - R6-9
     - The even-latency example named channel ``c + 32`` for any latency
     - low
     - Written for a latency ``L``
     - none
