Verification
============

The block is verified against one transaction-level reference model, written
in C++ from the interface specification and the fixed-point definitions
without reading the RTL. Where the model and the RTL disagree, the
specification decides which one is fixed. Expected values come from the model,
from the signal generator's known parameters, or from an independent
computation inside a unit test, never from the design.

Testbench
---------

The top-level testbench is a C++ harness (``dv/tb``) around the Verilated
``csl_baseband``, built with the simulator for ``make test`` and by Verilator
with coverage counters for ``make coverage``, which CI runs. It holds:

* a front-end driver that feeds 4-bit samples from the signal generator with
  a chosen valid spacing (ten cycles or more, or closer to provoke protocol
  errors);
* an AXI4-Lite master driver that records, for every access, the cycle in
  which it takes effect and converts it to a model position (samples
  accepted, the latest sweep started and the slots of it already read);
* an AXI4 slave memory with random and long backpressure on AW, W and B, or
  a fixed wait on every AW and W beat, a chosen response latency, and SLVERR
  or DECERR on chosen bursts;
* ring readers that follow the pointer rules, move ``RD_PTR`` and compare
  every record byte for byte with the model's record of the same sequence
  number, allowing gaps only as counted by ``DROP_COUNT``. The dump ring
  reader also checks that a dump with ``SYNC_FLAGS.SHAPE`` is followed by a
  shape record (TYPE 0x03) of its channel and generation with the next
  ``SEQ``, that no shape record appears otherwise, and that ``WR_PTR`` never
  stops between the two;
* a cycle watchdog per test.

The reference model (``dv/model``) takes the accepted samples and the host
accesses in order and produces the dump and measurement records, register
read values and bus responses. It marks which bits of each read it predicts,
because ring pointers and bus-related status depend on bus timing. The signal
generator (``dv/siggen``) makes samples with known code delay, code and
carrier Doppler, Doppler rate, phase, data bits, secondary codes, C/N0 and
4-bit quantization, rounding or mid-rise. It can add up to two reflected
paths to a satellite, each a late copy of the direct signal (same code, data
bits, secondary code and BOC) with its own delay in chips, amplitude relative
to the direct path, carrier phase offset and Doppler offset. A satellite
without reflections gives exactly the samples it gave before they were
added. Tests that quote a C/N0 use the
mid-rise converter with DC removal on, the chain that :doc:`numerics` gives
the losses for. Its code library gives the staging register values and
the chip sequences of GPS C/A, L5 I5 and Q5, L2C CM and CL, and BOC(1,1)
memory codes, built from the LFSR definitions of :doc:`numerics`.

The model and the harness know which units the design contains
(``kBuiltUnits`` in ``dv/tb/csl_tb.h``, or ``+csl_units=plumbing,sync,...``
on the command line, where ``shape`` stands for the shape taps). A unit that is absent answers SLVERR in its register
window and leaves its record fields 0, and the model predicts exactly that.
Behind the dump queue the model runs its own dump-side model and the loop
unit's model on every dump and marker in queue order, and applies their posts
at the target block as the pending update file does.

Assertions sit in bound checker modules (``rtl/chk``) on the top-level ports
(both AXI interfaces, reset behaviour), the schedule and banks, the lifecycle,
the NCO and code generator, the correlator and dump queue, the dump side, the
measurement buffer, the FIFOs and the front end. They are on in every test.
The correlator's checker holds the sample invariant: every sample of a
running channel enters exactly one integration.

Unit tests
----------

The harder units have their own testbench, each with its own reference
written in the test from the specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Scope
   * - ``unit/common``
     - RAM wrappers at sizes that map to flops and to each macro tiling,
       masked writes, FIFO
   * - ``unit/front``
     - Conditioning bit for bit, servo, statistics, block timing, protocol
       errors, PPS and strobe compares at the sweep boundary. Notches and
       blanker on two tones, noise and pulses against a model in the test,
       the blank mask, the acquisition tap and the register window
   * - ``unit/nco``
     - Carrier and code NCOs, epochs on every sample and on the block boundary
       after a rate change, strobe values
   * - ``unit/codegen``
     - NCO, code generator and code SRAM: C/A, L5, L2C with short cycles,
       memory codes, secondary codes and their restart by an alignment, BOC,
       every offset, the SRAM priority of tracking, acquisition reads and host
       accesses, and the shape taps' replicas at every offset from -48 to +48
       against the bench's own model, with taps disabled giving 0
   * - ``unit/corr``
     - Wipe-off, correlation, segment split, rounding ties, saturation,
       intervals, arm and stop, dump queue and measurement buffer, and the
       shape taps against the bench's own model: rounding ties, clipping of
       one tap, blanking, the split, taps enabled, changed and disabled by an
       apply with ``PARTIAL``, and every shape entry through the shape FIFO
   * - ``unit/track``
     - Schedule and bank parity, lifecycle, commands at the cycle boundaries,
       commit against apply, update merge rules, context read-back, loop and
       sync words through starts and commits, start and apply markers with
       their contents, the loop status store with its measurement residual
       and host port timing, acquisition commands against host commands and
       busy banks, alignment merge rules and 1-epoch intervals until aligned.
       The dump queue with dumps and markers counted apart: dumps dropped
       with their channel and the gap flag on the next dump, a dropped
       ``LAST`` dump whose gap reaches the next generation's ``FIRST`` dump,
       markers admitted while 96 dumps wait, and the marker reservations
       (compared every cycle) at 95 and 96 with applies held, a host start
       busy, an acquisition start waiting and aborts of armed channels, one
       of them at the slot of its block ``B``. The field rules of starts and
       commits at their edges: lengths that divide and that do not, a
       followed length of 0, and the epoch bound at 2,064 samples and one
       rate step past it, at the clamp and at the cap. The tap setup's field
       rules at its corners (``FIRST`` -48, +48 and 8-bit values past the
       7-bit range, ``STEP`` 0, 1, 13, 14 and 32, spans ending at +48 and
       +49), its commit and apply, and the shape FIFO with 188 flagged dumps
       dropped at the full queue pushing no entry
   * - ``unit/sync``
     - Dump side: bit sync, secondary sync on NH10, NH20 and a 25-chip code,
       failures on noise, restarts and commits, stale generations, alignment
       posts on the true edge, bursts under loop backpressure, registers
   * - ``unit/host``
     - Registers, SLVERR cases, command pulses, record bytes with the loop
       results, markers dropped, ring writer under backpressure and bus
       errors, interrupts including the unit events and handover refusals,
       register windows, ``CH_LOOP`` timing, a queue drop in each cycle
       around a ``QUEUE_DROP`` clear. Shape pairs on a fast and a slow bus,
       their admission, room, pointer, bus errors and quiesce, and a pair
       whose dump burst is answered before its shape burst is loaded (a
       measurement burst waits in the AW register) after a ring enable, the
       end of a quiesce and an error clear. ``irq`` against the bench's own
       copy of ``IRQ_STATUS`` and ``IRQ_ENABLE`` in every cycle, one cycle
       behind them, with an enable write and a W1C landing on the edge that
       sets another bit. The dump ring's time-out with ``TIMEOUT`` lowered
       below the idle sweeps counted or set from 0
   * - ``unit/loopdisc``
     - Discriminator datapath: every field bit for bit against the integer
       definition and within 1 LSB of double precision over sign and ratio
       corners and random vectors, the defined corner outputs, fixed latency
       and order, reset with requests in flight. Prints the NB-DPD experiment
   * - ``unit/model``
     - Self-tests of the model and the code library against published code
       chips and direct evaluation, the dump rate check, and the losses of
       the input chain against the closed forms of :doc:`numerics`
   * - ``unit/loopmodel``
     - Self-tests of the loop unit model: discriminator corners and random
       sums against double precision, marker packing, one filter step worked
       by hand, C/N0 of synthetic sums against the value they were made with,
       and a window ended without an estimate when ``CN0_LOG2`` is lowered
       below its count
   * - ``unit/loop``
     - The loop unit in a closed loop with the channel model, below
   * - ``unit/acq``
     - Acquisition unit against ``csl::AcqModel``: register window, job
       queue, abort and reset, every result field and the handover command
       bit for bit, the 35 dB-Hz detection target and the search budget
   * - ``unit/acqmodel``
     - Self-tests of ``csl::AcqModel`` against the specification's handover
       and peak-list examples, hand-placed peak cells, requantizer steps,
       the result queue and snapshot reuse rules, the code library and the
       generator's known delay and Doppler. With ``+loss_study`` it runs the
       loss study below
   * - ``unit/multipath``
     - Reflections of the signal generator against delayed copies of the
       direct path, a reflection of zero amplitude, the refusal of a
       negative delay and of a third reflection, and the multipath estimator
       on synthetic shape points and on one record pair. With ``+target`` it
       runs the multipath target below

Acquisition unit test
~~~~~~~~~~~~~~~~~~~~~

``unit/acq`` drives ``csl_acq`` alone, the way the host and the front end
would. A small wrapper (``csl_acq_unit_tb.sv``) puts the structs on flat
ports. The harness feeds conditioned samples from the signal generator, one
every ten cycles, as 256 times the 4-bit value (DC removal off), and sends
the block index after the sixteenth sample of each block. Sample counts start
200,000 below 2^32, so snapshot starts cross into the upper word. The harness
answers the code SRAM port from its own copy of the memory after 1 to 3
cycles (1 to 120 for the BOC job, as behind tracking and host, and 30 and
200 in the reset and abort cases), and the start command port after five
cycles with the result the case chooses.
Window requests are one cycle long with an idle cycle after each done, and
every read is compared with the model under its read mask.

When a job posts its result, the harness reads ``S0`` from
``RES_SNAP_START``, checks that it lies between the push and the job's cycle
limit, runs the model's search on the same samples and code memory, and then
compares every result register. A handover command is compared field by
field, the whole setup image included. The current block ``cur`` is not
pinned to a cycle by the specification, so the harness tries the block
indices it sent in the 2,000 cycles before the command rose and takes the
one whose start block matches. Expected peak positions come from the
generator's delay and Doppler, never from the design.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - Registers
     - Reset values, read-back with undefined bits 0, errors for writes to
       read-only registers and for offset 0x0CC, a read and a write in the
       first cycle after reset
   * - Bin edge and handover
     - A 45 dB-Hz C/A signal at 1,250 Hz, on the edge of the 1,000 and
       1,500 Hz bins, with 5% of the samples blanked and a requantizer
       threshold that some snapshot sums meet exactly. The peak must be in
       one of the two bins and within half a chip of the delay. Jobs on the
       same snapshot hand over to a responder that accepts, answers busy,
       late or bad field, with a period that puts the position out of range,
       and without a detection
   * - Queue and abort
     - One running job and 16 queued, the 17th refused as full, an abort in
       mid-search that posts no result, a multiplexed code refused, an
       abort during a capture that empties the snapshot, and a search of the
       empty snapshot that neither detects nor hands over
   * - Abort during a fill
     - An abort while a code SRAM read is held for 200 cycles, and a push
       meanwhile refused as aborting
   * - BOC(1,1)
     - A 1,023-chip BOC(1,1) memory code, data and pilot packed, searched in
       quarter chips. The peak must lie within a quarter chip of the true
       delay, that is on the main peak
   * - L5 Q5
     - A 10,230-chip code from the LFSRs with the XA short cycle, 40 passes
       a bin, found within half a chip
   * - Reset in mid-job
     - The block reset with a code SRAM read open, and again while a start
       command is held. No request, command or result follows, and the
       window answers in the first cycle after reset
   * - Detection trials
     - C/A at 35 dB-Hz, 1 ms coherent and 10 noncoherent, five 500 Hz bins
       over plus or minus 1 kHz, ``THR`` of 768 (3.0). A trial is located when the
       strongest cell is within half a chip and one bin of the truth. The
       target is 18 of 20. ``pd.py`` prints the expected detections beside
       the measured ones
   * - Search budget
     - All 21 bins of plus or minus 5 kHz on a stored 10 ms C/A snapshot.
       ``RES_SEARCH_CYCLES`` and the bench's own count from the job push to
       its result, which also holds the code buffer fill, must both stay
       under 1.9 million, and the register must be at least the search's
       1,718,640 sample cycles (21 bins, 4 passes, 20,460 samples)

``pd.py`` treats the true cell's noncoherent power, in units of the noise
variance per component, as noncentral chi-square with 20 degrees of freedom
and noncentrality ``2 x 10 x (C/N0) x 1 ms``. The signal is reduced by the
loss of the nearest cell (code offset from the half-chip grid and the Doppler
sinc) and by the quantization, which it computes as the efficiency of each
quantizer on Gaussian noise. The 4-bit input at a noise sigma of 2 LSB costs
0.09 dB, and the 4-bit snapshot at the trials' step (40, about a third of a
standard deviation of a snapshot sum) costs 0.05 dB. The boxcar resampler
needs no term of its own. The replica is constant over each snapshot
sample, so the search's sum is the correlation of the input with a replica
whose chip edges sit on the half-chip grid, and the grid term already holds
that loss. The detection probability is the chance that the true cell passes
``THR / 256`` times the noise mean of 20. Note that this is not the located
count, which asks that the strongest of all cells lies near the truth.

A capture takes real time (10 ms of signal is 3.84 million cycles), so
``make test`` runs the unit test with no trial and no budget run. ``make
test-long`` runs the 20 trials and the budget run from
``dv/tests/units_long.txt``, and 200 trials of the model alone in
``unit/acqmodel``.

Acquisition loss study
~~~~~~~~~~~~~~~~~~~~~~

``unit/acqmodel +loss_study +trials=200``, run by ``make test-long``, measures
what each step of the search costs against a lossless search on the same
grid. Every trial puts
one C/A signal at 35 dB-Hz through the generator's 4-bit front end and
searches it with 1 ms coherent, 10 noncoherent and five 500 Hz bins over
plus or minus 1 kHz. The same input then runs through chains that stop after
each step: the ideal search wipes every input sample with a floating-point
carrier before the box sums, which equals a full-rate correlation because
the replica is constant over a snapshot sample. Then come the box sums,
the requantizer, the carrier table and the rounding of the sums. The loss of
a chain is ``-10 log10(rho^2)``, where ``rho`` is the correlation of its
coherent sums with the ideal chain's over every noise cell of every trial.
For the first five trials the study also checks that the 4-bit chain gives
exactly the snapshot and the powers of ``csl::AcqModel``.

.. list-table::
   :header-rows: 1

   * - Step
     - 2-bit (first revision)
     - 4-bit (``T`` = 40)
   * - Box sums
     - 0.000 dB
     - 0.000 dB
   * - Requantizer
     - 0.553 dB
     - 0.051 dB
   * - Carrier table
     - 0.037 dB
     - 0.037 dB
   * - Rounding to 16 bits
     - 0.000 dB
     - 0.000 dB
   * - Located in 200 trials
     - 66.5%
     - 79.0%

The ideal search locates 81.5% of the 200 trials. Adding the powers of two
neighbouring cells, or the larger neighbour to each cell, located no more
often than the single cell.

Acquisition at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level acquisition tests run on the fast code clock (rate
0x60000000), where one 1,023-chip period is 2,728 samples, so a
one-period capture and a three-bin search take about 55,000 cycles. The
model hands every conditioned sample to the test through
``Model::on_conditioned``. When a job posts, the test reads ``S0`` from
``RES_SNAP_START`` without comparing it, runs ``csl::AcqModel`` on those
samples and posts the model's result, and then every result register is
compared. For a handover the test looks for the block index ``cur`` that
gives the design's start block, and puts the model's start into the channel
model through ``Model::acq_start``, which takes the host start's checks.
From then on the channel's records are compared like any other.

Multipath estimation
~~~~~~~~~~~~~~~~~~~~

``unit/multipath +target``, run by ``make test-long``, checks that the shape
taps hold enough of the correlation shape to tell a reflection from the
direct path. Each case puts one GPS C/A signal (PRN 11, 1,250.3 Hz Doppler,
50 bit/s data) at 45 dB-Hz and one reflection at half its amplitude through
the generator's mid-rise converter, and feeds 1 s of samples to the channel
model with its loops closed. The channel runs in 2-bit mode with the
threshold held at 512 and the servo off, with 1 ms intervals, E and L at
``d1`` = 8, VE and VL at ``d2`` = 16 and the taps at ``FIRST`` = -42 and
``STEP`` = 12. The thirteen pilot points therefore lie between -42 and +42 in
1/32 chip. The loops are a 15 Hz third-order Costas PLL and a 2 Hz
carrier-aided DLL on E and L, and the channel starts on the direct path's
code and carrier. After every block the test compares the prompt's code
position in the channel context with the generator's direct path, and it
writes the mean of each interval beside the dump and shape records.

The estimator (``dv/unit/multipath/estimate.py``, with NumPy and SciPy)
leaves out the first 0.4 s while the DLL settles. It rotates each interval's
thirteen points by the conjugate of its prompt's phase, which removes the data
bit and the carrier phase, averages them and fits

.. code-block:: none

   y(o) = c0 R(o - e) + c1 R(o - e + delay)

to the mean. Here ``o`` is the point's offset in chips, ``R`` the correlation
of rectangular chips with the PRN's code (straight lines between its values at
whole-chip lags, which within a chip of the peak is the two-chip triangle),
``e`` the direct path's offset from the prompt, ``delay`` the reflection's
delay (at least 0) and ``c0`` and ``c1`` complex gains. The gains are solved
by least squares for every pair of ``e`` and ``delay`` on a grid, and the best
pair is refined with SciPy's ``least_squares``. At this signal level the 2-bit
quantizer and the carrier table only scale the points, and each interval
holds whole epochs over which the 37.5-sample chips slide across the sample
grid, so the 16-sample blocks leave the shape as it is and ``c0`` takes up
the scale. The fit's residual stays below the noise of the averaged points
in every case, which shows that this model of the shape is close enough.

A case passes when the fitted delay is within 0.05 chip of the reflection's
and ``e`` within 0.02 chip of the true offset of the direct path from the
prompt. That true offset is also the DLL's own multipath bias, positive when
the early-minus-late DLL settles with the prompt behind the direct path (an
in-phase reflection pulls it late). With ``d1`` = 8 and an in-phase
reflection at 0.5 chip, for example, E and L balance with the prompt 0.125
chip behind the direct path.

The figures below come from one run of ``unit/multipath +target`` with
its default seed. Delays, offsets and errors are in chips, and the phases in
degrees. Every case passed. Each fit used 600 intervals, all of them phase
locked except 214 in the case at 0.25 chip and 180 degrees and 4 in the case
at 0.5 chip and 180 degrees, where the reflection in antiphase cancels part
of the prompt. The rms residual of the fits was 0.0024 to 0.0055 of the
direct path's gain, against an rms noise of 0.0068 to 0.0071 in the averaged
points.

.. list-table::
   :header-rows: 1

   * - Delay
     - Phase
     - Fitted delay
     - Error
     - Fitted ``e``
     - DLL bias (true ``e``)
     - Error
     - Fitted amplitude
     - Fitted phase
   * - 0.25
     - 0
     - 0.2482
     - -0.0018
     - 0.0797
     - 0.0834
     - -0.0037
     - 0.477
     - -2.6
   * - 0.25
     - 90
     - 0.2436
     - -0.0064
     - 0.0453
     - 0.0511
     - -0.0058
     - 0.506
     - 91.7
   * - 0.25
     - 180
     - 0.2318
     - -0.0182
     - -0.1239
     - -0.1229
     - -0.0009
     - 0.512
     - 179.2
   * - 0.50
     - 0
     - 0.5003
     - +0.0003
     - 0.1253
     - 0.1240
     - +0.0013
     - 0.499
     - 1.6
   * - 0.50
     - 90
     - 0.4867
     - -0.0133
     - 0.0435
     - 0.0466
     - -0.0031
     - 0.496
     - 90.9
   * - 0.50
     - 180
     - 0.5040
     - +0.0040
     - -0.1190
     - -0.1272
     - +0.0082
     - 0.489
     - 179.1
   * - 0.75
     - 0
     - 0.7417
     - -0.0083
     - 0.1228
     - 0.1274
     - -0.0046
     - 0.492
     - -1.1
   * - 0.75
     - 90
     - 0.7390
     - -0.0110
     - 0.0209
     - 0.0217
     - -0.0008
     - 0.486
     - 89.6
   * - 0.75
     - 180
     - 0.7461
     - -0.0039
     - -0.0972
     - -0.0951
     - -0.0021
     - 0.493
     - 178.4

Two runs gave the same figures and took 383 s and 392 s with their builds,
on one job of a machine shared with other builds and runs (a load of about
12 on eight cores). The nine cases took 25 to 56 s each of model and
generator time, about 32 s of CPU each, and the fits a few seconds together. The closest case to a limit is the
reflection at 0.25 chip and 180 degrees, whose delay came out 0.018 chip
short. The margins are those of one noise draw per case, and no spread over
seeds was measured.

Top-level tests
---------------

Tests marked (long) are listed in ``dv/tests/tests_long.txt`` and run only
in ``make test-long`` (see `Not run in CI`_).

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``reg_reset_values``, ``reg_access``, ``reg_handshakes``
     - Reset values, every access type, every SLVERR case and the
       handshakes, each from 4 cycles after the reset is released
   * - ``time_latch``, ``ic_stats``
     - Sample-count latch, conditioning statistics
   * - ``ca_dump``
     - One C/A channel from samples to ring records, bit for bit
   * - ``start_timing``, ``stop_start``, ``abort_cases``
     - Start naming a past, the current and the next block, stop then start,
       abort of an armed and a waiting channel
   * - ``commit_race``
     - A carrier frequency commit taking effect in every cycle from 4 before
       to 4 after the channel's apply read, with the pending bit of
       ``CH_STATUS`` checked after each apply (set only for a commit at or
       after the read). Then commits a cycle before, in and after the
       channel's dump slot (its slot read in the block that holds the
       boundary), and the test fails unless one takes effect exactly in the
       dump slot. The apply of every commit is worked out from the rule of
       ``doc/interface.rst``, and ``FREQ_COMMIT`` must be set on exactly the
       first dump after each apply. With the loops open, every dump's
       ``START_PHASE`` and one strobe's ``CARR_PHASE``, ``CARR_FREQ`` and
       40-bit ``CARR_CYCLES`` must equal the closed form over the committed
       frequencies. Then two commits before one apply, which merge field by
       field, and commits refused for a bad interval and a stopped channel
   * - ``epoch_edges``
     - Two channels with epochs on samples 0 and 15 of a block, whose dump
       boundaries are checked against the test's own code NCO arithmetic.
       Channels with an epoch on sample 8 and on the start block's sample 0,
       a start just past an epoch and the 16-chip code at 20 epochs an
       interval are compared with the model only. Strobes on epoch samples
       at block indices 0 and 15 must give chip 0, the fraction and the epoch
       count that the test works out itself, and both records must arrive
   * - ``data_flip``
     - A data bit flip 5/8 of the way through a 2-epoch interval, and the
       prompt power of that interval below half the one before
   * - ``strobe_modes``, ``compare_sweep``, ``meas_ring``
     - One-shot, periodic (period 3,001, and 15 refused) and PPS strobes,
       compares written at every cycle offset of a block, measurement ring.
       No strobe here is placed on an epoch sample
   * - ``mixed_96`` (long)
     - 96 channels: C/A, L5 with NH10 and NH20, L2C multiplexed, BOC(1,1)
       memory code, 1-bit and 2-bit channels
   * - ``ring_full_wrap``, ``axi_lossless`` (long), ``axi_long_stall``
     - Ring full and wrap, backpressure below the lossless bound (no ring
       drop on either ring) and above it (counted drops, no corruption)
   * - ``compare_rewrite``
     - ``PPS_CMP`` and ``STB_CMP`` written below the sample count while a
       one-shot compare is armed, and ``PPS_PERIOD`` or ``STB_PERIOD`` set to
       0 with ``CMP`` below the count after the first periodic pulse or
       strobe. Pulses and strobes keep the compare and period of the arm.
       ``pps_out`` edges and widths, ``STB_COUNT``, ``STB_LAST`` and the
       measurement records are checked, and the compare registers must read
       back as written
   * - ``dump_timeout``
     - Records left unread in the dump ring with every channel stopped, and
       block sweeps counted by the test from a ``RD_PTR`` move. ``TIMEOUT``
       30 is reached once (on the 30th or 31st sweep, which the interface
       leaves open) and again after another move. ``TIMEOUT`` lowered from
       1,000 to 100 after 600 sweeps, or set from 0 to 20 after 50, sets
       ``DUMP_TIMEOUT`` at the next sweep, and only once. The bit is read
       30 cycles before that sweep and 150 cycles after it starts, because
       the interface gives it no cycle within the sweep. An emptied ring
       never times out
   * - ``dump_rate``
     - Starts refused with ``TOO_FAST`` (a 16-chip code at 20 epochs, one chip
       short of the bound), bit alignment on 600 chips refused with
       ``BAD_FIELD`` by the epoch bound, a commit of one epoch refused with
       ``TOO_FAST`` and one of bit alignment with ``BAD_FIELD`` while a loop
       word commit passes, then a frozen bus behind 95 channels at the
       shortest legal interval: records lost at the ring only, as
       ``DROP_COUNT`` counts them, with ``QUEUE_DROP``, ``QUEUE_DROP_COUNT``,
       ``LOOP_LATE`` and ``UPDATE_MISSED`` clear
   * - ``queue_drop`` (long)
     - A loop word commit on 94 of 96 channels at every interval of the
       shortest legal length, every channel closing in the same block, so
       that each interval brings 96 dumps and 94 apply markers. The first
       commits wait 100 blocks after the start block, and two channels never
       commit, so no apply meets the reservation limit. Drops are allowed, not
       required. The stimulus runs twice from reset. The first run finds the
       dropped dumps by channel and boundary, and the second gives them to
       the model, so every dump is either in the ring bit for bit or counted
       as dropped at the queue, with no ring drop, ``QUEUE_DROP_COUNT``,
       ``QUEUE_DROP_CHAN``, ``QUEUE_DROP``, the error interrupt and ``GAP``
       on the channel's next record
   * - ``queue_drop_markers``
     - Two groups of 48 channels at the rate bound, one block apart, and loop
       word commits on 0 to 48 channels of the first group, so that their
       apply markers land just ahead of the second group's burst of dumps.
       Markers have their own places, so no dump is dropped:
       ``QUEUE_DROP_COUNT`` 0, ``QUEUE_DROP`` clear after every round, no
       error interrupt, no ``GAP``, ``LOOP_LATE`` and ``UPDATE_MISSED``
       clear, every record bit for bit and the ``CH_LOOP`` words at the end.
       The test relies on the loop unit's measured pace. At its worst-case
       208 cycles an entry, rounds of 96 dumps and 48 markers would let it
       fall behind
   * - ``queue_drop_sync`` (long)
     - The first group commits in the round after a bit sync declaration on
       a 96th channel. Drops are allowed, not required. A dropped sync dump
       must show ``bit_sync`` clear from the gap dump until the restarted
       search declares, then aligned intervals, and without a drop the
       channel declares and aligns, every record compared with the model as
       in ``queue_drop``
   * - ``shape_ring_full``
     - 48 channels with taps on at the rate bound against a 64-record ring
       whose reader stops twice for 120,000 cycles. The ring must then hold
       exactly 64 records, and the first missing sequence number must come
       64 + 192 records after the first unread one. Every drop takes a whole
       pair: each run of missing sequence numbers and the rise of
       ``DROP_COUNT`` are even, every dump record carries ``SHAPE`` at an
       even ``SEQ``, the record after it is its shape record (``TYPE`` 0x03,
       ``SEQ`` one more, the same channel, generation and setup version), and
       ``WR_PTR`` is even at every read. Here and in the other shape ring
       tests except ``shape_queue_drop``, every record read is also compared
       byte for byte with the model's record of the same sequence number
   * - ``shape_bus_error``
     - SLVERR on the twelfth dump burst, then DECERR on the twelfth shape
       burst, with responses 3,000 cycles after the last W beat. Each time
       ``ERROR``, ``DUMP_AXI``, ``ERR_ADDR`` of the failing burst and
       ``WR_PTR`` at the pair's dump record while in error, ``ERROR`` cleared
       by ``ENABLE``, the next record written on the dump record's place with
       a later ``SEQ``, neither record of the failed pair read, and
       ``DROP_COUNT`` equal to the sequence numbers taken less the records
       read
   * - ``shape_watermark``
     - Four channels with taps on, the shape burst of every pair answered
       3,000 cycles after its dump burst, and ``WATERMARK`` 3, 1, 5 and 4 set
       on an empty ring. While a pair's dump record has its OKAY and its
       shape record has not, ``WR_PTR`` must not have moved and
       ``DUMP_WATERMARK`` must be clear. The interrupt must rise no earlier
       than the OKAY of the shape record that completes the count
   * - ``shape_queue_drop``
     - 96 channels with taps on closing in one block at the rate bound, with
       a loop word commit on every channel at every interval, which gives
       the loop unit as many markers as the commands allow. Dumps missing
       from the ring are found by channel and boundary. ``QUEUE_DROP_COUNT``
       must equal their number, the ring must show no drop and no gap in
       ``SEQ``, the channel's next dump must carry ``GAP``,
       ``QUEUE_DROP_CHAN`` must name the first, and ``SHAPE_PAIR`` must stay
       clear. The test fails when no dump was dropped, because the rule was
       then not exercised
   * - ``shape_bound``, ``shape_bound_burst`` (long),
       ``shape_bound_sustained`` (long), ``shape_bound_past`` (long)
     - The no-loss bound: 96 channels with taps on at 1 ms intervals (1,200
       chips at 1/32 chip a sample) and a periodic strobe every millisecond.
       The slave takes every AW and every W beat 16 cycles after its valid
       rises and answers exactly 10,400 cycles after the last W beat. In
       ``shape_bound`` (2 ms) and ``shape_bound_burst`` (6 ms) all intervals
       close in one block together with the strobe, and in
       ``shape_bound_sustained`` (6 ms) they close 400 samples apart. No
       record of either ring may be dropped, no strobe refused and no pair
       split, and in the burst runs the records waiting for the bus must
       pass 96 in every millisecond but one. ``shape_bound_past`` runs the burst with
       responses after 21,000 cycles and must show drops of whole pairs,
       counted in ``DROP_COUNT``
   * - ``use_data_refused``
     - The secondary code rule: starts refused with ``BAD_FIELD`` for a data
       search on a 20-bit pilot and a 10-bit data code, a data search without
       a data code, a pilot search with a longer data code and a pilot search
       without a pilot code, each with ``CMD``, ``CH_STATUS``,
       ``REFUSE_COUNT`` and ``CMD_REFUSED`` checked and the channel stopped.
       Accepted at the edges: equal lengths, no pilot code, a pilot length
       that divides the data length, L5's lengths on the pilot, and bit
       alignment on the data with unequal lengths. A commit of ``USE_DATA``
       on the pilot search and one of secondary alignment on the bit channel
       (with its own ``USE_DATA``) are refused, and the refused channel
       applies nothing and keeps its setup version. Alignment and ``ST_SYNC``
       named together, and a code rate checked with the channel's own values,
       pass
   * - ``sync_sec_data``
     - A data search on an 832-chip code with five-bit pilot and data
       secondary codes: secondary sync on the data code, then five-epoch
       intervals closing on code edges with coherent sums on both the pilot
       and the data prompt, every record bit for bit
   * - ``epoch_bound_refused``
     - The epoch bound of aligned channels: 773 chips refused at 0x5A5A5A5A
       (bit and secondary) and at 0x60000000 (``BAD_FIELD`` ahead of
       ``TOO_FAST``), 774 chips accepted at 0x5A5A5A5A and refused only as
       ``TOO_FAST`` at 0x60000000, where the clamp's cap holds the bound, and
       816 chips accepted there. 700 chips refused at 0x51B6EC82 and accepted
       at 0x51B6EC81. Commits refused for a code rate one step past the bound
       and for bit alignment at a code-aligned channel's own rate, and
       accepted for ``ST_SYNC`` alone, for alignment named with a legal rate,
       and for a rate of 0
   * - ``sync_clamp_bit``
     - A 774-chip code at 0x5A5A5A5A with bit alignment, whose code loop
       sits at the clamp 0x5FFFFFFF, where one epoch lasts 2,064.0000013
       samples. The signal stays half a chip ahead of the replica, following
       the replica's rate from the model's first dump, so every code error is
       positive and the DLL's gain puts every posted rate on the clamp. Bit
       sync, then three aligned 2-epoch intervals, every dump from the first
       update's target block at the clamp, and every record bit for bit
   * - ``sync_epoch_bound`` (long)
     - Bit alignment on codes of 816, 817, 820 and 832 chips at the fastest
       code clock (epochs of 2,176 to 2,219 samples, at and just above the
       shortest admitted interval), with periodic strobes, dump and
       measurement records against the model
   * - ``axi_errors``, ``ring_disable``
     - SLVERR and DECERR among eight outstanding bursts, disable and
       re-enable under traffic
   * - ``reset_traffic``
     - Reset twice under record traffic, once between two W beats and once
       with only responses owed. An ID read and a write presented in the
       first cycle after the release must not be taken in that cycle, the
       read must return the ID, every channel must be stopped, and nothing
       from before the reset may reach the rings
   * - ``status_timing``
     - ``CH_STATUS`` read at every offset around the slot read and the
       writeback of a channel that starts running and one that stops
   * - ``error_after_enable``
     - A bus error right after a ring is enabled
   * - ``mux_foreign_mask``, ``commit_empty_mask``, ``ctx_unstarted``
     - A multiplexed start with a mask on the other stream (refused), a
       commit naming no field, a snapshot of a channel never started
   * - ``random_soak`` (seeds 2 and 3 long)
     - Random starts, commits, stops, aborts and strobes on all channels
       with random legal and illegal fields
   * - ``restart_other_prn``, ``abort_running_rate0`` (long),
       ``random_ram_start``
     - Restart on another signal within 128 blocks of the last dump, abort
       of a stuck running channel, records independent of the RAM contents
       at start
   * - ``sync_bit_ca``, ``sync_bit_flip`` (long)
     - C/A with 4-epoch data bits at a random bit phase on the fast code
       clock: bit sync at the true edge, then 4-epoch intervals that open on
       bit edges; the same with a stray sign flip inside one search epoch
   * - ``sync_sec_short`` (long)
     - A C/A primary with NH10 on the pilot: secondary sync, then coherent
       10-epoch intervals that open on the code's first bit
   * - ``sync_restart_prn`` (long), ``sync_fail_noise``
     - A restart on another PRN starts from an empty histogram; noise only
       times out on a bit and a secondary search, which keep 1-epoch
       intervals
   * - ``sync_soak`` (long)
     - Eight channels with random commits of ``ST_INTERVAL`` and
       ``ST_SYNC``, stops and restarts, and the model's check that every
       interval covers exactly the samples from the previous boundary. Each
       stop must show within the stop bound of the longest interval the run
       may have open, plus one status poll
   * - ``sync_commit_restart``
     - One channel committed ``ST_SYNC`` alone once aligned, and one
       committed ``ST_INTERVAL`` after the dump that posts its alignment but
       before the post's target block. Both must return to 1-epoch intervals,
       run no aligned interval until their restarted search declares (the
       stale post is dropped), and align again on true bit edges
   * - ``plumb_staging``, ``plumb_windows``
     - ``ST_LOOP``, ``ST_SYNC`` and ``ST_MASK`` read-back, start and commit
       markers carrying the words, unit windows answering SLVERR while the
       unit is absent, ``CH_LOOP`` reads
   * - ``cond_cw_notch``, ``cond_notch_moving``
     - A CW interferer notched while a channel tracks under it, with the
       power removed by the notches printed, and a notch that follows an
       interferer stepping in frequency
   * - ``cond_pulse_blank``, ``cond_change_midrun``
     - Pulses blanked with a hold-off, counted against the test's own
       reading of the input, and notch and blank settings changed while
       channels run
   * - ``plumb_irq``
     - ``IRQ_STATUS`` bits 16 to 18 and their enables, ``SYNC_EVENT`` from a
       sync failure
   * - ``irq_registered``
     - ``irq`` in every cycle against the ``IRQ_STATUS`` and ``IRQ_ENABLE``
       contents one cycle earlier, through enable, disable and W1C writes and
       PPS pulses. A write of ``IRQ_ENABLE`` that clears ``PPS``, and a W1C of
       ``STROBE`` with both enabled, are placed on the edge that sets
       ``IRQ_STATUS.PPS`` and a cycle either side of it. That edge is found
       by reads placed on each cycle of a pulse
   * - ``plumb_reset`` (long)
     - Reset during a search and record traffic. Reads of ``ST_SYNC`` and
       ``CH_LOOP`` and a write of ``ST_MASK`` are presented in the first
       cycle after the release and must not be taken in that cycle, and
       ``ST_SYNC`` and ``ST_LOOP`` must read 0
   * - ``loop_track``
     - A C/A signal with 20-epoch data bits on the fast code clock (71 us
       epochs), tracked by a 500 Hz third-order Costas PLL with FLL assist
       and a 200 Hz DLL from 40 Hz, 0.1 cycle and a quarter chip off.
       Records, measurement records and ``CH_LOOP`` are compared bit for
       bit, and the model's dumps, set against the signal, must show the
       carrier phase, carrier frequency and code errors shrinking
   * - ``loop_data_flip`` (long)
     - A sign flip inside a 2-epoch interval with the loops closed, and the
       carrier phase error still small after it
   * - ``loop_commit_race`` (long)
     - Three carrier frequency commits on a closed loop, aimed one cycle
       before, at and one cycle after the dump slot of the block holding the
       next boundary, each of which must take effect exactly on its aim. In
       the design's records a dump closes in the aimed block without
       ``FREQ_COMMIT`` and the next dump carries it. The dump after each
       ``FREQ_COMMIT`` dump must run on the committed word
   * - ``loop_burst_96``
     - 96 channels closing an interval in the same block, three times, with
       no ``LOOP_LATE`` and every record bit for bit
   * - ``loop_partial_commit``
     - Commits of loop words 1 to 3, then of word 0 alone. The apply markers
       carry the merged words. Once the carrier loop is opened, the carrier
       word stops moving after the first dump of the new setup version
   * - ``loop_cn0_lowered``
     - A commit of ``ST_LOOP0`` alone lowers ``CN0_LOG2`` from 4 to 1 after
       the fifth dump of a channel's first C/N0 window, with the loops open.
       Records, measurement records and ``CH_LOOP`` are compared bit for bit.
       The dump that takes the count past 2 carries no estimate, and the
       second dump after it must carry ``CN0_VALID`` and a ``CN0`` other than
       0 and 0xFFFF
   * - ``loop_restart``
     - Stop and restart on another PRN and Doppler within 128 blocks of the
       last dump. The new run starts on its own carrier word and tracks its
       own signal in phase, with no trace of the old run's updates (4.7 kHz
       away)
   * - ``loop_pcpc_short``
     - PCPC entered and left by commits of word 0 while the loops are
       closed, with measurement records carrying the residual
   * - ``loop_pcpc_continuity`` (long)
     - A strobe in every interval across a PCPC entry and exit on a locked
       channel. The measured phase (``CARR_CYCLES``, ``CARR_PHASE`` and
       ``RESIDUAL``) less the signal's accumulated phase stays within
       0.05 cycle of its locked whole or half cycle, so no cycle jumps
   * - ``acq_search``, ``acq_two_peaks``
     - Capture and search of a strong C/A signal, and of two copies of one
       code 400 chips apart, with every result register against the model.
       The model's peaks must sit on the generator's delay and bin
   * - ``acq_handover``
     - A detected job starts a free channel, which then runs from the start
       block with every dump record against the model. The start position
       must lie within 0.3 chip of the generator's code position at that
       block
   * - ``acq_handover_outcomes``
     - Handover to a channel the host already runs (``BUSY``, with the
       refusal in ``ERR_STATUS``, ``REFUSE_COUNT`` and ``CH_STATUS``), a
       period that puts the position out of range (``RANGE``), and a start
       accepted on the same snapshot
   * - ``acq_queue_full``
     - One running job and 16 queued, the 17th push refused as full, a bad
       field reported ahead of a full queue, and an abort of all of them
   * - ``acq_abort_search``
     - An abort in mid-search posts nothing and raises no ``ACQ_DONE``,
       keeps the snapshot, and the next job runs normally
   * - ``acq_reset_midjob``
     - The block reset during a capture. Five window reads and a write are
       presented from the first cycle after the release. The test checks
       only that the first read is taken, and the harness compares the read
       data with the model as for every read. Then no trace of the old job,
       and a new job after it
   * - ``acq_irq``
     - ``ACQ_DONE`` with its enable masked and unmasked, the ``irq`` line,
       and the bit cleared by a write of 1
   * - ``acq_result_queue``
     - Six jobs, read by the host only after four results wait and the
       fifth holds its job. An abort then drops the sixth job but not the
       held result, and five pops give the results in order
   * - ``acq_reuse_refused``
     - Reuse with no capture since reset, one step outside the rate window
       on either side, and with another BOC flag, each refused as
       ``MISMATCH``, and reuses on the window's edge and at the capture's
       rate searched
   * - ``acq_code_contention``
     - A memory-code job filling from the code SRAM while eight channels
       read the same code and the host writes and reads other words

The tests that integrate 20 ms at the top level take about ten minutes each
in the simulator, and the longer closed-loop runs take more, so they run in
``make test-long`` (``dv/tests/tests_long.txt``) rather than in CI:

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``sum_rounding_bias``
     - 96 channels at 45 dB-Hz over one 20 ms interval: every dump bit for
       bit, and the mean carrier phase error of the prompt sums within
       1 degree. The test also prints what rounding half up would have
       given, without a pass mark
   * - ``accum_no_saturation``, ``accum_saturation_flag``
     - A noiseless full-scale signal over 20 ms: no saturation with the
       2-bit pre-shift, and clipped sums with the flag set without it
   * - ``sync_sec_l5``
     - L5 with I5 on NH10 and Q5 on NH20 on the fast code clock,
       synchronised on the pilot, then 20-epoch pilot intervals that open on
       the NH20 edge
   * - ``loop_interval_change``
     - Interval length changed from two to four epochs with the normal PLL,
       then PCPC entered, then four to two epochs in PCPC, each with gains for
       the new length. The measured phase stays within 0.05 cycle of the
       signal as in ``loop_pcpc_continuity``
   * - ``loop_lock_loss``
     - Narrow loops (15 Hz PLL, 2 Hz DLL) at 1 ms on the real C/A code rate.
       Once the lock flag is up the signal is removed, and ``LOOP_EVENT`` must
       rise with ``LOCK_LOSS`` and a slip flag or count in the records. It
       takes about 10.5 million cycles
   * - ``loop_pcpc_ramp``
     - PCPC from the start on a 100 Hz/s Doppler ramp at the C/A code rate,
       20 ms intervals over 104 ms of signal (40 million cycles), with the
       FLL rate term ``KFA`` at a sixteenth of the error per interval. Only
       the last dump is judged: its carrier word must be within 15 Hz of the
       ramp and its phase error after rotation within 0.1 cycle. The dumps
       before it are printed. Both values are read from the model's dump
       chain, which the record comparison ties to the design
   * - ``loop_jitter``
     - A 45 dB-Hz C/A signal with 20-epoch data bits through the real input
       path (mid-rise 4-bit input, DC removal and the requantizer servo on),
       tracked at 1 ms by a 10 Hz third-order Costas PLL started on the true
       code phase, Doppler and carrier phase. The first 100 dumps are
       skipped, and over the next 50 the carrier phase error, averaged over
       each interval, must have an RMS within 1.2 times the thermal sigma
       from ``bounds.py`` (at C/N0 less the input chain's closed-form loss)
       and a mean under 1 degree. The error is worked out from the model's
       dump chain against the signal's phase, which the record comparison
       ties to the design
   * - ``loop_realign``
     - Two bit-aligned channels with closed loops on one fast C/A signal
       whose 2-epoch bits change sign at every edge. Once aligned, both take
       gains for 2-epoch intervals. Then one commits ``ST_SYNC`` and the
       other ``ST_INTERVAL``, each with gains for one epoch in the same
       commit, as the interface document asks of firmware. The interval open
       at the commit must close aligned, the next ones must hold one epoch
       with ``ALIGNED`` clear until the restarted search aligns the channel
       again on a bit edge, and both then take their 2-epoch gains back. No
       record after the first alignment may flag a lock loss, a phase jump,
       a half cycle or a slip, the ``ST_SYNC`` channel keeps its lock flag
       throughout (its lock windows do not restart), and the measured phase
       stays within 0.05 cycle of the signal
   * - ``loop_commit_at_apply``
     - Carrier frequency commits on six channels with closed loops, aimed at
       the cycle of the channel's dump slot, of its apply read, and of its
       apply read with another frequency commit pending. Each aim gets up to
       three tries to land exactly, and all three aims must land exactly on
       every channel.
       The pending bit of ``CH_STATUS`` after the apply must be set exactly
       for an apply-aimed commit that landed at or after the read. Such a
       commit is applied one boundary later, behind the pending one, and the
       others at the next apply. ``FREQ_COMMIT`` is checked on the design's
       dump records, and the committed word on the model's dump chain
   * - ``loop_pcpc_lengthen``, ``loop_pcpc_shorten``
     - An interval change in PCPC mode on a locked channel, from one epoch
       to five and from two to one, with the PCPC gains for the new length in
       the same commit. The measured phase stays within 0.05 cycle of the
       signal as in ``loop_pcpc_continuity``, although ``OMEGA`` and ``G``
       are kept across the change
   * - ``acq_full_ca``
     - A C/A signal at 45 dB-Hz and 730 Hz on the nominal code clock, a
       10 ms capture searched in five 500 Hz bins with every result register
       against the model, and a handover with a 2,400-block period tracked
       for two code periods
   * - ``shape_corners``, ``shape_tap_match``, ``shape_codes``,
       ``shape_epoch_split``, ``shape_preshift``, ``shape_commit``,
       ``shape_lifecycle``, ``shape_96``, ``shape_handover``, ``shape_20ms``
       (long)
     - Every record is compared with the model by the ring reader. Each test's
       own checks below then run twice, on the design's records and on the
       model's, so a scenario that the model does not produce shows as a
       fault of the test
   * - ``shape_corners``
     - ``ST_SHAPE`` refused with ``BAD_FIELD`` at a start for ``FIRST`` +48,
       -49 and -100 (which reads +28 in seven bits), ``STEP`` 0, 14, 32 and
       33, and ``FIRST`` -42 with ``STEP`` 13. Taps at -48 to -41, -43 to +48,
       +41 to +48 and -48 to +43 accepted and run, ``STEP`` 0 and ``FIRST``
       +127 accepted with the taps off. Commits refused for an illegal
       ``ST_SHAPE`` they name and accepted when they do not name it, and a
       commit of ``STEP`` 0 with the taps off. ``VERSION``, ``CONFIG``, the
       ``ST_SHAPE`` and ``ST_MASK`` read-back
   * - ``shape_tap_match``
     - Taps on the offsets of VL, L, P, E and VE (spacings 1/32 to 1/2 chip,
       2-bit and 1-bit, ``sum_shift`` 0 to 2) equal to those correlators'
       sums in every record, with no ``TAP_SAT`` and no ``PARTIAL``
   * - ``shape_codes``
     - Taps on a BOC(1,1) memory code with a pilot and a data code, on the
       L2C multiplexed pilot (CL chips only, with the epoch cut to 2,046
       chips so that it closes within the test) and on the L5 Q5 pilot with
       NH20, at the fast code clock
   * - ``shape_epoch_split``
     - Epochs on samples 0, 5, 15 and 1 of a block, alternating with 8, 13, 7
       and 9, so every interval with taps is split inside a block or closes
       with an empty segment
   * - ``shape_preshift``
     - 1- and 7-epoch intervals at ``sum_shift`` 0, 1 and 2 on a strong
       signal, so the taps' rounding half to even is compared with the model
   * - ``shape_commit``
     - The taps enabled, changed, kept through a frequency commit, disabled
       and enabled again together with a frequency, by commits on a 1-epoch
       channel, and changed and disabled on a 3-epoch channel. ``PARTIAL``
       must be set on exactly the intervals that a commit naming
       ``ST_SHAPE`` split, and no shape record follows a dump closed with
       the taps off
   * - ``shape_lifecycle``
     - A stop with the taps on gives one ``LAST`` dump and its shape record,
       an abort mid-interval and an abort while armed give none, and
       restarts with other taps and with the taps off carry only the new
       setup
   * - ``shape_96``
     - All 96 channels with taps on (every legal ``STEP`` from 1 to 13 and
       ``FIRST`` across its range), 1- and 2-epoch intervals, 1-bit and
       2-bit, every context compared through its pairs, no ring record
       dropped
   * - ``shape_handover``
     - A handover refused for a tap at +49 in ``HO_SHAPE``, then one that
       starts with the template's taps while the host's ``ST_SHAPE`` holds
       other taps, and a commit that changes them on the handed-over channel,
       with one ``PARTIAL`` record after it
   * - ``shape_20ms`` (long)
     - 20 ms of records with the taps on, bit for bit: C/A on a hard-limited
       input at 1, 7, 14 and 20 ms intervals with ``sum_shift`` 0, 0, 1 and
       2, a 20 ms interval at ``sum_shift`` 0 whose taps near the prompt
       saturate while those over a chip away do not, and L5 and L2C
       channels at their nominal code clocks

The dump rate check refuses intervals below 2,176 samples. The fast code
clock (2,728 samples an epoch) passes with 1-epoch intervals, but shorter
codes do not, so the ring tests load the queue with 48 channels of 816-chip
codes at the bound instead of 16 codes of 256 chips, which gives the same
dump rate. The 16-chip code of ``epoch_edges`` runs 20 epochs to an interval
at a rate that puts the interval on the bound, and the 300-chip codes of
``ctx_unstarted`` and ``commit_empty_mask`` run two epochs.

Loop unit
---------

``unit/loop`` runs ``csl_loop`` inside a closed loop. The channel model
(``csl::Model``) correlates signal-generator samples for one or more
channels, and each block's dump-queue entries (start markers, apply markers
and dumps, in channel order) go both to the design and to
``csl::LoopModel``. The dump fields passed on to the host, the loop result
and every posted update are compared bit for bit, and
``loop_host_event`` is counted against the model's flags. The design's own
updates are then merged into the channel model at their target block with
the rules of the pending update file, so the signal is tracked by the RTL.
The front block input is pulsed with the block of each batch of entries, or
every 160 cycles in the burst test. The front end runs with DC removal and
the servo off (threshold 0xC0), so its quantization loss has a closed form.

``bounds.py`` designs the PLL gains with the recipe of the loop
specification and gives the poles and the noise bandwidth of its
closed-loop transfer function, including the update delay of each run. The
thermal-noise bound is ``sigma^2 = B_n / (C/N0) (1 + 1 / (2 T C/N0))`` with
C/N0 lowered by the 2-bit quantization and 4-bit replica losses of the run.
The test calls the script at run time and reads its printed values.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Test
     - What it shows
     - Limit
   * - ``jitter``
     - Static C/A signal at 45 dB-Hz with data bits, third-order Costas PLL at
       10 Hz, 1 ms. The first 200 epochs are not judged
     - RMS within 1.2 times the thermal sigma, mean under 1 degree
   * - ``dynamics``
     - 40 dB-Hz through a 100 Hz/s Doppler ramp, 15 Hz third-order PLL. The
       first 100 epochs settle and are not judged, so a slip there would
       pass
     - No cycle slip (error below a quarter cycle)
   * - ``poles``
     - A 0.05-cycle phase step at 60 dB-Hz against the step response of the
       transfer function
     - RMS difference below 5% of the step (a test tolerance)
   * - ``pcpc_compare``
     - Normal PLL and PCPC on the same 1,250.5 Hz signal
     - None, printed only
   * - ``data_flip``
     - 5 ms intervals with a data bit flip inside them
     - No slip
   * - ``freq_commit``
     - A 1 Hz host frequency commit: the ``freq_committed`` dump reloads the
       filter and the update of the dump before it is held off (R2-1)
     - Bit for bit, the stale frequency held off, no slip
   * - ``partial_commit``
     - A commit of ``ST_LOOP1`` only through an apply marker (R2-2)
     - Bit for bit, no slip
   * - ``restart``
     - A dump for a channel never started, then stop and restart on another
       PRN and Doppler, from random RAM contents (DR-1), with the host ready
       in about half the cycles
     - Bit for bit, locked within 0.5 Hz
   * - ``pcpc_ramp``
     - PCPC at 20 ms through 100 Hz/s. The first 20 intervals are not
       judged
     - No slip (error below half a cycle)
   * - ``pcpc_wrap``
     - PCPC with the NCO held 2.3 Hz off, so the residual wraps through
       several cycle steps (DR-2)
     - Measured phase (NCO plus residual) continuous within a quarter cycle
   * - ``pcpc_fraction``
     - PCPC at 1,250.5 Hz from an NCO at 1,250.0 Hz, FLL steps inside the
       intervals (DR-3)
     - NCO frequency within 1 Hz over 100 epochs (a test tolerance)
   * - ``mode_switch``
     - PCPC on, PCPC off, then 2-bit to 1-bit input on a locked channel at
       1 ms, through apply markers (DR-11)
     - Bit for bit, measured phase within a quarter cycle
   * - ``interval_change``, ``interval_change_pcpc``
     - 1 ms to 2 ms intervals on a locked channel, with the normal PLL and in
       PCPC, and gains for the new length in the same commit
     - Measured phase within 45 degrees and no step of 30 degrees, no phase
       jump or half cycle flagged after the change, lock flag set as often
       after it (within 10%)
   * - ``gap``, ``gap_pcpc``
     - Two dumps of a locked channel dropped two dumps apart, with the
       normal PLL and FLL assist and in PCPC
     - As ``interval_change``, counted from the first drop
   * - ``rate_clamp``
     - A code loop with a large gain on noise alone, before and after a
       commit of a code rate 10% lower
     - No posted rate above ``R + (R >> 4)``, with ``R`` worked out in the
       test from the start and commit markers, and the clamp reached both
       before and after the commit
   * - ``burst96``
     - 96 channels closing in one block, four times, blocks pulsed every
       160 cycles
     - Bit for bit, no ``loop_host_late``, each burst within 128 blocks
   * - ``window``
     - Reads and writes of the loop register range
     - Every access answered with an error
   * - ``cn0_window_lowered``
     - Channel 9 with loops open and ``CN0_LOG2`` 4, given ``CN0_LOG2`` 1 by a
       commit of ``ST_LOOP0`` alone at ``WIN_COUNT`` 5, in the first window
       and again after a window has completed
     - Bit for bit, ``WIN_COUNT`` 0, 1, 0 after each commit, ``CN0`` and
       ``CN0_VALID`` kept through the dropped window, an estimate at the
       second dump after it

Every test also compares every record and update bit for bit with the model,
and the design's ``WIN_COUNT`` with the model's after every dump, and fails
on a late update, an assertion or the cycle watchdog.

``make test UNITS=loop`` runs short variants: 500 epochs for ``jitter``, 300
for ``dynamics``, 150 for ``pcpc_compare``, 900 for ``pcpc_wrap`` and 40
intervals for ``pcpc_ramp``. ``make test-long`` runs the same binary with
``+long``, which gives the requirements' 2,000 epochs (500 intervals for
``pcpc_ramp``). A single test runs with ``+test=name``, another noise seed
with ``+seed=n``.

The jitter, poles, dynamics and ``pcpc_compare`` figures of the RTL as it
stands are in the README's Results table. The figures below come from the
``unit/loop`` run of ``make test`` on 2026-12-21, on the RTL of commit
``b5fce97`` and the default seeds, where every test passed, and ``make
coverage`` printed the same figures that day. Those of the ``make
test-long`` column come from that target's ``unit/loop +long`` run of the
same day and RTL.

.. list-table::
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - ``make test UNITS=loop``
     - ``make test-long``
     - Result
   * - ``dynamics``
     - 300 epochs: largest error 55.9, RMS 29.9 degrees
     - 2,000 epochs: RMS 12.7 degrees
     - met
   * - ``burst96``
     - Longest burst 11,968 cycles of 20,480, no late update
     -
     - met
   * - ``pcpc_compare``
     - 150 epochs: normal PLL RMS 0.632, PCPC 3.618 degrees
     -
     - bit for bit, no pass mark
   * - ``pcpc_fraction``
     - NCO frequency error +0.030 Hz
     -
     - met
   * - ``pcpc_ramp``
     - 40 intervals: largest error 42.1, RMS 24.1 degrees, NCO lag 7.8 Hz
     - 500 intervals: largest error 42.1, RMS 5.1 degrees, NCO lag 8.0 Hz
     - met
   * - ``pcpc_wrap``
     - 900 epochs over 2 cycle steps: largest error 8.0 degrees, largest
       epoch-to-epoch step 0.74 degrees
     - 2,000 epochs over 4 cycle steps: the same largest error and step
     - met
   * - ``mode_switch``
     - Largest error 4.9 degrees, largest step 0.54 degrees
     -
     - met
   * - ``interval_change``
     - Largest error 3.1 degrees, largest step 0.69 degrees, locked in
       every one of the last 50 dumps
     -
     - met
   * - ``interval_change_pcpc``
     - Largest error 7.4 degrees, largest step 2.2 degrees, locked in 49 of
       the last 50 dumps
     -
     - met
   * - ``gap``, ``gap_pcpc``
     - Largest error 6.1 and 16.6 degrees, largest step 0.77 and
       3.0 degrees
     -
     - met
   * - ``rate_clamp``
     - 17 posts at the clamp before the commit and 21 after, none above it
     -
     - met

Invariants and corner cases
---------------------------

.. list-table::
   :header-rows: 1

   * - Rule
     - How it is checked
   * - Each sample enters exactly one integration per channel
     - Every dump's twelve sums are compared bit for bit with the model,
       including dumps split on samples 0, 1 and 15 and the arm epoch. Under
       alignment switches ``sync_soak`` checks in the model that each
       interval integrated exactly the samples since the previous boundary
   * - NCO phase after ``n`` samples is exact across updates
     - Start phases in dump records and measurement records compared with
       the model's 72-bit evaluation across frequency commits. ``commit_race``
       also checks every dump's start phase and one strobe's phase and
       40-bit cycle count against ``P0 + F_old n1 + F_new (n - n1)`` across
       its host frequency commits. Updates posted by the loops rest on the
       comparison with the model only
   * - Each dump reaches the loops and the ring exactly once, in channel
       order
     - The loops: ``unit/loop`` checks that every block's dump-queue entries
       give one loop record each, in order, with every result and update
       against ``csl::LoopModel``. The ring: the readers need strictly
       rising sequence numbers and compare each record with the model's
       record of the same number, and the dump queue order assertion holds
       in every test. Because the readers accept a gap that ``DROP_COUNT``
       counts, only the tests that assert no ring drop show "exactly once":
       ``queue_drop_markers`` in CI, and ``axi_lossless``, ``mixed_96``,
       ``queue_drop`` and ``queue_drop_sync`` in ``make test-long``. In the
       last two, dumps dropped at the queue are given to the model
   * - Epoch on the first or last sample of a block
     - ``epoch_edges``, ``unit/nco``, ``unit/corr``
   * - Strobe on an epoch sample
     - ``epoch_edges``, ``unit/nco``
   * - Host frequency write in the cycle of the channel's dump or apply
     - ``commit_race``, and in ``make test-long`` ``loop_commit_at_apply`` and
       ``loop_commit_race``
   * - Data bit flip in mid-interval
     - ``data_flip``
   * - NB-DPD at ``I = Q = 0``
     - ``unit/loopmodel`` checks the model's corner outputs; the design's
       corner sweep is in the discriminator unit's own test
   * - Acquisition peak on a Doppler-bin edge
     - ``unit/acq``, bin edge case
   * - A dump is dropped only when 96 dumps wait, and markers never take a
       dump's place
     - ``queue_drop_markers`` (no drop behind 48 markers), ``queue_drop``
       (every dump in the ring or counted)
   * - An aligned epoch lasts at least 2,064 samples at the loop's clamp
     - ``epoch_bound_refused`` at the refusal's edges, ``sync_clamp_bit``
       with the loop held on the clamp through bit alignment
   * - A secondary search follows a code that the other code's length divides
     - ``use_data_refused``, ``sync_sec_data``, ``unit/model``
   * - A window or time-out still ends when a write lowers its setting below
       the running count
     - ``loop_cn0_lowered`` and ``unit/loop`` (``CN0_LOG2``), ``dump_timeout``
       and ``unit/host`` (``TIMEOUT``), ``compare_rewrite`` (compare and
       period written while armed), and the assertions ``window_below_k`` of
       ``csl_loop_chk`` and ``timeout_when_overdue`` of
       ``csl_ring_order_chk``
   * - ``irq`` comes from a flop, one cycle behind ``IRQ_STATUS`` and
       ``IRQ_ENABLE``
     - ``irq_registered`` and ``unit/host`` cycle by cycle,
       ``csl_host_irq_chk`` in every simulation, and the netlist check of
       ``make gate`` (outside CI), which finds a flop behind the port
   * - Reset in mid-traffic
     - At the top level ``reset_traffic`` and ``acq_reset_midjob`` in CI,
       and ``plumb_reset`` in ``make test-long``. At unit level
       ``unit/track``, ``unit/acq``, ``unit/host``, ``unit/front`` and
       ``unit/loopdisc``. ``unit/loop``, ``unit/sync``, ``unit/corr``,
       ``unit/nco`` and ``unit/codegen`` reset only at their start
   * - Access in the first cycle after reset, at the top level
     - ``reset_traffic`` and ``plumb_reset`` (not taken in that cycle), and
       ``acq_reset_midjob`` (the first read must be taken, in any cycle). The
       register tests start 4 cycles after the release

Every test starts from random RAM contents (``+csl_ram_seed``).

Mutants
-------

``scripts/mutants.py`` draws one-line RTL faults with ``shuf`` from the
units' source lines, half of them in control logic, and picks each fault from
a fixed list of operators. The table ``dv/mutants/table.tsv`` holds the old
text, the new text and the test meant to catch it, with the line the fault is
applied to. Where the old text stands on several lines, the runner takes the
one nearest that line, so the line numbers are kept up to date as the files
change. These faults are
deliberate test bugs: each is applied to a copy of the tree and run against
its test, never switched into the product. ``make mutants`` runs the rows of
the units listed in ``dv/mutants/ci_units.txt``, which now name every unit,
so every drawn row runs in CI. A mutant listed in
``dv/mutants/equivalent.txt`` has a SymbiYosys proof (``dv/mutants/equiv``):
a miter of the original and the mutated module from one shared reset, proved
by k-induction. Such a row is decided by its proof, and its test runs only
when the proof fails. It counts as equivalent only when the proof passes.
A mutant counts as killed only when its test fails on its own checks or its
cycle watchdog. A build error, or a run stopped by the runner's wall-clock
limit, leaves it a survivor. At most two survivors may be waived, each with
its reason in ``dv/mutants/waived.txt``. One is waived today (``m60``, the
tap replica of a slot with the taps off, which reaches no output but whose
miter proof does not finish within the proof time-out). A row
whose line left its file in a later change is reported as gone and fails the
target, so such a row leaves the table (``m23``, ``m34``, whose adder moved
into ``csl_loop_add``, ``m01``, whose field check moved a cycle earlier in
``csl_lifecycle``, and ``m38``, whose bin frequency add in ``csl_acq_post``
became two adds and a select).

Formal proofs
-------------

``make formal`` runs every proof listed in ``dv/formal/proofs.txt`` with
SymbiYosys and prints one line per proof: its name, mode, depth, result and
time. Anything but a pass fails the target, a time-out or an undecided
induction included. The proofs read the RTL with Yosys's SystemVerilog
reader, which takes immediate assertions and one-expression clocked
assertions only, so each property is written that way in a harness under
``dv/formal``. The same property runs in every simulation as a concurrent
assertion in the checker named in the table below.

We prove the dump path one unit at a time. Each unit's proof shows that it
passes every entry it takes exactly once, in the order taken, and the proofs
chain from the dump queue to the AXI bursts. Entries are numbered where the
data can carry a number (the FIFO, the job queue, the ring writer's record
FIFO and the AXI writer), and counted in and out where they cannot. A proof
that cuts a datapath says so in its ``.sby`` file. The stand-ins are in
``dv/formal/common`` and ``dv/formal/loop``:

* RAMs and register files whose read data are free, so that no proved
  property can rest on what they hold;
* a register file that keeps only the low eight bits of each word, where the
  proof numbers its entries there, with the other bits read free;
* a register file that keeps only the top 32 bits of each word, which hold
  the sequence number in the ring writer's record FIFO;
* a register file that keeps one word whole, at an address picked freely at
  the start, with other addresses read free (the commit and update files'
  proofs tie it to the tracked channel);
* the loop unit's discriminators, step terms, lock detector and loop filters,
  with free results and an answer within three cycles of their start.

A proof with a free channel (the commit and update files) picks it in the
first cycle and holds it. Note that the reader ignores ``anyconst``, so a
flop with no reset does this job. The ring writer's sequence proof and the
AXI writer's progress proof follow one record picked freely at its arrival or
issue in the same way, which covers every record.

.. list-table::
   :header-rows: 1
   :widths: 16 34 16 18 16

   * - Proof
     - Property
     - Method
     - Harness
     - Checker
   * - ``fifo_2``, ``fifo_4``, ``fifo_5``
     - ``csl_fifo`` (depth 2, 4 and 5, 8-bit words): numbered entries leave
       in push order, each once, ``count`` and ``full`` follow the
       handshakes, and the head is valid within 2 cycles while the consumer
       is ready
     - k-induction, depth 12
     - ``fifo/``
     - ``csl_fifo_chk`` (no order check), ``csl_dump_queue_chk`` and
       ``csl_sync_order_chk`` (order)
   * - ``sync_order``
     - ``csl_sync``: every dump taken finds room in the dump buffer, its
       sync info follows six stages later into a buffer that also has room,
       the buffers stay paired (dumps held = infos held + entries in the
       pipeline) and a dump leaves only with its info
     - k-induction, depth 8
     - ``sync/``
     - ``csl_sync_order_chk``, ``csl_sync_chk``
   * - ``sync_progress``
     - ``csl_sync`` with the loop unit always ready: the queue head waits at
       most 6 cycles to be taken, and while the unit holds a dump one leaves
       at least every 8 cycles
     - k-induction, depth 8
     - ``sync/``
     - ``csl_sync_order_chk``
   * - ``loop_order``
     - ``csl_loop``: one entry at a time, every dump and marker taken goes
       to the host once with its dump unchanged, and a nonzero result
       carries at least the taken sync flags
     - k-induction, depth 6
     - ``loop/``
     - ``csl_loop_order_chk``
   * - ``loop_progress``
     - ``csl_loop`` with the host ready and the stand-ins answering within
       3 cycles: an entry leaves within 16 cycles of its intake
     - k-induction, depth 20
     - ``loop/``
     - none
   * - ``ring_writer``
     - ``csl_ring_writer``: every dump from the loop unit is queued or
       dropped, every queued dump leaves once (issued or flushed), every
       measurement is issued or dropped once
     - k-induction, depth 4
     - ``ring_writer/``
     - ``csl_ring_order_chk``
   * - ``ring_seq``
     - ``csl_ring_writer``: every dump takes the next sequence number of its
       ring on arrival, queued or dropped, and ``SEQ`` reads the next one.
       A queued dump leaves the record FIFO with its own number after
       exactly the dumps queued before it, and its record carries that
       number. A measurement record carries the next number of its ring.
       Numbers restart at 0 only when an enable starts the ring afresh
     - k-induction, depth 2
     - ``ring_writer/``
     - ``csl_ring_order_chk``
   * - ``axi_writer_order``
     - ``csl_axi_writer``: every beat carries the record issued for its
       burst, bursts go out in issue order, and each response returns to
       the ring that issued the burst
     - k-induction, depth 20
     - ``axi_writer/``
     - ``csl_writer_order_chk``
   * - ``axi_writer_progress``
     - ``csl_axi_writer`` with a slave that takes AW and W within 2 cycles
       and answers an owed burst within 4: every issued record's burst has
       its AW handshake, its last beat (with ``WLAST``) and its response to
       the ring within 108 cycles of the issue, and W beats of addressed
       bursts leave at least every 3 cycles
     - k-induction, depth 10
     - ``axi_writer/``
     - ``csl_writer_order_chk``
   * - ``axi_writer_bus``
     - ``csl_axi_writer``: at most eight bursts outstanding, AW and W held
       with a stable payload until ready, W beats after their AW, the burst
       shape
     - k-induction, depth 24
     - ``dv/unit/host/formal``
     - ``csl_axi_wr_chk``
   * - ``commit_file``
     - ``csl_commit_file``, one free channel and field: a field is pending
       from the commit naming it until an apply, abort or start, a commit in
       the clearing cycle stays pending, and the read returns, for every
       field at full width, the value of the latest commit before it that
       named the field
     - k-induction, depth 3
     - ``commit_file/``
     - ``csl_commit_order_chk``
   * - ``dump_queue``
     - ``csl_dump_queue`` with two places for dumps and two for markers,
       behind slots that start channels (refused at the limit), apply
       commits (held by the queue), arm channels and abort armed ones:
       every marker finds a place and the reservations never pass the
       marker places
     - k-induction, depth 6
     - ``dump_queue/``
     - ``csl_dump_queue_chk``
   * - ``shape_pair``
     - ``csl_dump_queue`` with its shape FIFO, two places of each kind,
       behind a chain that holds up to two entries in order and a builder
       that pops the shape FIFO for each flagged dump it takes: every
       flagged dump meets the entry pushed with it (channel, generation and
       a serial number), no entry is pushed for a dropped dump or a marker,
       and none is left behind or popped twice
     - k-induction, depth 6
     - ``dump_queue/``
     - ``csl_shape_fifo_chk``
   * - ``update_file``
     - ``csl_update_file``, one free channel: one update and one alignment
       entry per channel, a later post replaces the earlier one, a post in
       the read cycle or the consume cycle outlives the consume, the read
       returns the whole word of the latest update and alignment post before
       it, and an alignment entry posted under another alignment version is
       dropped at its read
     - k-induction, depth 3
     - ``update_file/``
     - ``csl_update_order_chk``
   * - ``slot_prep``
     - ``csl_slot_prep``: an update or alignment entry of another generation
       is never used and is cleared when read
     - k-induction, depth 2
     - ``slot_prep/``
     - ``csl_generation_chk``
   * - ``acq_queue``
     - ``csl_acq_queue``: numbered jobs leave in push order, each once, the
       cycle after their pop, the count matches, and a flush empties the
       queue
     - k-induction, depth 4
     - ``acq_queue/``
     - ``csl_acq_queue_order_chk``
   * - ``acq_push``
     - ``csl_acq_regs`` with ``csl_acq_queue``, window requests in any
       cycle: no push into a full queue, the count never passes 16, and no
       push in the cycle of a flush
     - k-induction, depth 6
     - ``acq_queue/``
     - ``csl_acq_queue_order_chk``, ``csl_acq_chk``
   * - ``front_timebase``, ``front_strobe_gen``
     - The front end's sample count and strobe timing
     - k-induction, depth 12 and 8
     - ``dv/unit/front/formal``
     - ``csl_front_chk``

Each proof reads its unit whole except for the cuts below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Proof
     - Cut
   * - ``fifo_2``, ``fifo_4``, ``fifo_5``
     - 8-bit words, depths 2, 4 and 5 only
   * - ``acq_queue``, ``acq_push``
     - Job words keep their low eight bits, and the engine's side of the
       register window is free except that a flush follows a shown abort
   * - ``sync_order``, ``sync_progress``
     - The state SRAM and both FIFOs' storage read free
   * - ``loop_order``, ``loop_progress``
     - The SRAMs read free, and the four datapath sub-units are stand-ins
   * - ``commit_file``, ``update_file``
     - The register files keep only the tracked channel's word
   * - ``shape_pair``
     - Two places of each kind instead of 96, a shape FIFO of four entries,
       a two-entry chain in place of the dump side and the loop unit, and a
       builder that takes at most every other cycle
   * - ``dump_queue``
     - Two places of each kind instead of 96, and the slot pipeline is a
       three-stage delay that carries markers only
   * - ``ring_writer``
     - The record FIFO's storage reads free
   * - ``ring_seq``
     - The record FIFO keeps only the sequence number of each entry
   * - ``axi_writer_progress``
     - The slave's bounds are 2, 2 and 4 cycles instead of the interface's
       16, 16 and 12,000
   * - ``slot_prep``, ``axi_writer_order``, ``axi_writer_bus``,
       ``front_timebase``, ``front_strobe_gen``
     - None

The dump queue is a ``csl_fifo`` of 192 entries. It is proved at depths 2, 4
and 5, which covers both the power-of-two and the other address wrap, and
``csl_fifo_chk`` and ``csl_dump_queue_chk`` check it at full depth in
simulation. Its marker places are proved at two of each kind in
``dump_queue``, whose induction rests on the reservation count being the
markers queued, in flight and armed. ``csl_lifecycle_chk`` asserts that
equality at full size in every simulation of the tracking path. Together the
proofs give these progress bounds, each with its consumer ready:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Bound
   * - Dump queue and every ``csl_fifo``
     - The head is valid within 2 cycles of an entry being stored
   * - Dump side
     - The head waits at most 6 cycles to be taken, and dumps leave at least
       every 8 cycles while any are held, so with ``k`` dumps ahead an entry
       leaves within ``8(k + 1)`` cycles of its intake
   * - Loop unit
     - 16 cycles plus the latencies of the discriminators, step terms, lock
       detector and loop filters
   * - Ring writer
     - A dump is taken in the cycle it is offered, because
       ``host_loop_ready`` is high from the second cycle after reset (read
       from the RTL, not proved)
   * - AXI writer
     - With the slave taking AW and W within ``a`` and ``w`` cycles and
       answering an owed burst within ``b``, an issued record's response
       reaches its ring within ``a + 24(w + 1) + 8b + 2`` cycles. The proof
       holds for ``a = w = 2`` and ``b = 4`` (108 cycles). With the
       interface's bounds (16, 16 and 12,000) the formula gives 96,426
       cycles, which ``csl_writer_order_chk`` asserts in simulation but no
       proof covers
   * - Acquisition job queue
     - The job is valid in the cycle after its pop

Each proof also assumes what its neighbours guarantee: a producer holds
valid and data until taken, the acquisition registers push nothing into a
full queue or in the cycle of a flush, an abort read comes with a slot read,
and stage 1 consumes only the channel read one cycle before. The checkers
``csl_acq_queue_order_chk`` and ``csl_update_order_chk`` assert the last
three in every simulation, and ``csl_fifo_chk``, ``csl_sync_chk`` and
``csl_host_chk`` the first. The ring writer depends on it for measurements,
because it issues one from the cycle after its valid is first seen.

The AXI writer sends its W beats through a one-entry skid buffer, so a last
beat can still wait in the W register while the next two bursts have had
their AW handshake. The writer's proofs carry that state in their induction
helpers. Beats are counted from the record buffer through the skid entry to
the port, up to three bursts can owe their beats, and the response queue
head moves on the B handshake, a cycle before the registered response
reaches the rings.

The progress proof follows one issued record through its AW handshake, its
beats, its bus response and its response to the ring. Its induction helper
says that the cycles left before the bound cover the work left: one W gap for
every beat still owed up to the record's last, and one response wait for
every response still owed up to its own. The slave's bounds are assumptions.
An AW or W wait is counted from the cycle valid is raised, and a response
wait from the cycle a burst with all its beats sent is first owed an answer
or the previous answer came. The interface's rule, each response within
12,000 cycles of its own last beat, implies the latter. The progress proof
also reads the order harness, whose helpers it needs.

The sequence proof clears its count of numbered records at the ring
controller's fresh start (an enable of a disabled ring, or the end of a
quiesce with the ring enabled again), which it takes from the controller.
When that event happens is not proved. ``csl_update_order_chk`` keeps its
own alignment version for every channel and entry, by the rule in
``doc/sync.rst``, and checks the design's ``align_stale`` against it.

Results
~~~~~~~

The times below are wall-clock seconds of the ``make formal`` run inside
``.ci/run`` of commit ``0165184`` on 2026-12-21, held to two cores
(``JOBS=2``) of an otherwise idle machine.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Proof
     - Result
     - Seconds
   * - ``fifo_2``
     - pass
     - 2.2
   * - ``fifo_4``
     - pass
     - 2.6
   * - ``fifo_5``
     - pass
     - 3.2
   * - ``acq_queue``
     - pass
     - 22.7
   * - ``acq_push``
     - pass
     - 1.9
   * - ``sync_order``
     - pass
     - 6.0
   * - ``sync_progress``
     - pass
     - 10.5
   * - ``loop_order``
     - pass
     - 10.2
   * - ``loop_progress``
     - pass
     - 9.0
   * - ``commit_file``
     - pass
     - 7.8
   * - ``dump_queue``
     - pass
     - 10.8
   * - ``update_file``
     - pass
     - 6.1
   * - ``slot_prep``
     - pass
     - 3.3
   * - ``ring_writer``
     - pass
     - 2.9
   * - ``ring_seq``
     - pass
     - 10.4
   * - ``axi_writer_order``
     - pass
     - 8.1
   * - ``axi_writer_progress``
     - pass
     - 7.5
   * - ``axi_writer_bus``
     - pass
     - 11.6
   * - ``front_timebase``
     - pass
     - 2.3
   * - ``front_strobe_gen``
     - pass
     - 2.1

The front end copies the strobe compare and period a cycle before it uses
them, so the strobe proof steps from those copies. ``csl_front_chk`` asserts
in simulation that ``STB_CMP`` is stable in the cycle before an arm, which
makes the copies equal to the port values then.

Coverage
--------

``make coverage`` is where the tests of ``make ci`` run. It builds every unit
test and the top-level harness with Verilator's line and branch counters
(``--coverage-line``) and the cover points of the bound checkers
(``--coverage-user``), runs the tests of ``make test`` once with their seeds,
checks and assertions, and takes pass and fail from those runs, with the same
known-failure list and closing line. It then merges the counters of all runs
by source position, so a line counts as hit when any instance in any test
hits it. The simulator that runs ``make test`` counts no coverage, and
running every test in both builds took too much of CI's time on two cores,
so ``make test`` is left to development. The target fails when a test fails,
when line or branch coverage of the RTL falls below 90%, or when a cover
point below is never hit, unless ``dv/coverage/known_misses.txt`` names the
miss and the known-issues list describes it. The report, with every missed
point by file and line, is written to ``build/coverage/REPORT.txt`` even when
a test failed.

The RTL is every file under ``rtl/``. The exclusions, each with its reason,
are in ``dv/coverage/exclusions.txt``: the bound checkers, whose assertions
and cover points are not taped out. The RAM macro models and the testbench
sit outside ``rtl/`` and are not counted.

The cover points of the test plan are ``cover property`` statements in the
bound checkers. Hit counts are the sum over all coverage runs of ``make
coverage`` inside ``.ci/run`` on 2026-12-21, on the RTL as it stands, which
gave 98.2% of the RTL's lines (1,809 of 1,843 points) and 97.1% of its
branches (2,558 of 2,634). The frequency
commit at an apply is hit once, by ``commit_race``'s sweep of commit
offsets, so its margin is thin.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Case
     - Hits
   * - ``cov_epoch_first_sample``
     - A code epoch on the first sample of a block (``csl_nco_chk``)
     - 18,313
   * - ``cov_epoch_last_sample``
     - A code epoch on the last sample of a block (``csl_nco_chk``)
     - 19,501
   * - ``cov_strobe_on_epoch``
     - The measurement strobe on an epoch sample (``csl_nco_chk``)
     - 106
   * - ``cov_freq_commit_at_apply``
     - A carrier frequency commit decided in the cycle in which its channel's
       slot applies a commit (``csl_lifecycle_chk``)
     - 1
   * - ``cov_nbdpd_zero``
     - NB-DPD asked for with the prompt at I = Q = 0 (``csl_loop_disc_chk``)
     - 2
   * - ``cov_queue_drop``
     - A dump dropped at the full dump queue (``csl_dump_queue_chk``)
     - 618
   * - ``cov_gap_dump``
     - A dump carrying the gap flag leaves the queue (``csl_dump_queue_chk``)
     - 40
   * - ``cov_eight_outstanding``
     - Eight AXI write bursts outstanding (``csl_axi_wr_chk``)
     - 388,978

Not run in CI
-------------

The 20 ms integrations, the long loop runs and the full-size acquisition runs
are in ``make test-long`` (``dv/tests/tests_long.txt`` and
``dv/tests/units_long.txt``), because each takes from ten minutes to over an
hour in the simulator. To keep ``make ci`` within its time on two cores, 20
of the longest top-level runs moved there too: ``sync_soak``,
``sync_sec_short``, ``sync_restart_prn``, ``sync_bit_flip``,
``plumb_reset``, ``queue_drop``, ``mixed_96``, ``loop_data_flip``,
``random_soak`` with seeds 2 and 3, ``axi_lossless``,
``loop_commit_race``, ``abort_running_rate0``, ``loop_pcpc_continuity``,
``queue_drop_sync``, ``sync_epoch_bound``, ``loop_realign``,
``loop_commit_at_apply``, ``loop_pcpc_lengthen`` and
``loop_pcpc_shorten``. Some of what they reach is reached by no CI test,
for example the secondary sync of ``sync_sec_short`` and the 96 mixed
signals of ``mixed_96``.

The long unit runs of ``dv/tests/units_long.txt`` are these:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Run
     - What it does
   * - ``unit/acq +targets +trials=20``
     - The 20 detection trials of ``unit/acq``. It fails on its missed
       target and is listed in ``dv/tests/known_failures.txt``
   * - ``unit/acq +targets +trials=0 +budget_bins=21``
     - The search budget run of ``unit/acq``
   * - ``unit/acqmodel +trials=200``, ``unit/acqmodel +loss_study +trials=200``
     - 200 detection trials of the model alone, and the loss study
   * - ``unit/loop +long``
     - The loop unit tests with 2,000 epochs for ``jitter``, ``dynamics``,
       ``pcpc_compare`` and ``pcpc_wrap`` and 500 intervals for
       ``pcpc_ramp``
   * - ``unit/multipath +target``
     - The nine multipath cases through the model with the shape taps on,
       fitted by the reference estimator (see `Multipath estimation`_)
   * - ``unit/sync +noise +seed=n``, ``unit/sync +noise +secondary +seed=n``,
       20 seeds each
     - 32 channels of noise searched to the longest time-out (65,535
       epochs), bit sync or NH10 secondary sync. No search may declare and
       every one must fail at the time-out
   * - ``unit/sync +study=20000``, ``unit/sync +secondary_study=20000``
     - Studies of the bit-sync and secondary-sync rules on the test's own
       reference, with no design: noise at the longest time-out on a tenth
       of the searches, and weak signals with a 2,000-epoch time-out. They
       print how often and how fast a search declares, with no pass mark

``make test`` runs the tests of ``make coverage`` in the simulator and is
not part of CI (see Coverage). Gate-level simulation (``make gate``) and
layout (``make pnr``) need synthesis first and run outside CI as well.
