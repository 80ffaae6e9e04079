Acquisition
===========

The acquisition unit (``csl_acq``) finds a signal's code phase and Doppler
bin and can hand it to a tracking channel. Firmware describes a search as a
job and pushes it into a 16-entry queue. The engine takes one job at a time:
it writes one period of the job's code into a local code buffer, captures a
snapshot of the input resampled to two samples per code unit if the job asks
for one, runs the search bin by bin with 512 correlators, picks four distinct
peaks and a noise floor, decides detection, starts the tracking channel if
asked, and posts the result into a four-entry result queue that the host
reads and pops.

.. code-block:: none

   conditioned samples
          |
   [resampler] -> [snapshot SRAM 32,768 x 8 bit]
                          |
                  [bin NCO wipe] -> [512 correlators] -> [holding bank]
                          ^               ^                    |
   code SRAM or LFSRs -> [code buffer] -> [tap register]   [square, add]
                                                               |
                                              [noncoherent RF 512 x 32]
                                                               |
                                  [four peaks, floor] -> [detection]
                                                               |
                                         [result queue], [handover] -> start command

All search arithmetic is exact integer arithmetic, defined below against the
snapshot sample index, so a model reproduces every power, peak and floor bit
for bit without cycle timing. The notation follows :doc:`numerics`.

Code units
----------

A job names its code as the tracking setup does: two LFSRs or a memory code,
the code length ``L`` in chips, the code rate ``R`` in 2^-32 chip per input
sample, and a BOC(1,1) flag. Without BOC the code buffer holds one entry per
chip. With BOC it holds two entries per chip, the chip followed by its
negation, which are the two subcarrier half-chips of BOC(1,1). We write
``u = 1`` for a BOC job and ``u = 0`` otherwise, and call an entry of the
buffer a code unit:

.. code-block:: none

   Le = L << u          (entries in one period, 512 to 16,384)
   Re = R << u          (2^-32 entry per input sample)
   D  = Re << 1         (resampler step, 2^-32 snapshot sample per input sample)

The search works in half entries (two snapshot samples per entry), so a code
period has ``2 Le`` hypotheses. E1 BOC(1,1) with ``L = 4,092`` gives
``Le = 8,184`` and 16,368 hypotheses, one per quarter chip, which puts the
search on the main peak rather than on a side peak. At handover the position
and rate are converted back to chips.

Resampler and snapshot
----------------------

A capture takes the conditioned samples (after the notch filters and the
blanker, 14-bit values in units of 2^-8 input LSB) and boxcar-averages them
into snapshot samples at two per code unit. Let input sample ``t = 0, 1, 2
...`` be the ``t``-th sample accepted after the capture starts, and ``S0`` the
sample count of ``t = 0``. Input sample ``t`` belongs to snapshot sample

.. code-block:: none

   k(t) = (t * D) >> 32

so the 32-bit phase of a rate NCO that starts at 0 and adds ``D`` after each
input sample carries out exactly when a snapshot sample is complete. The
input sample whose add carries is the last one of its snapshot sample.

Snapshot sample ``k`` holds the sums ``Si`` and ``Sq`` of the values of its
input samples, where a blanked sample adds 0, and the count ``n`` of its
input samples, blanked ones included. Each of ``Si`` and ``Sq`` is
requantized to four bits, a sign and a 3-bit magnitude, with the job's step
``T`` (13 bits, 2^-8 input LSB per input sample):

.. code-block:: none

   s = 1 if S < 0, else 0
   m = number of j in 1 to 7 with |S| >= j * n * T
   v = (s ? -1 : +1) * (2 m + 1)

so ``v`` is one of the odd values -15 to 15. The step scales with ``n``
because ``n`` moves by one between snapshot samples (18 or 19 for C/A), and a
fixed step would then favour the longer ones. For a Gaussian input of
standard deviation ``sigma`` per sample, ``T = 0.335 sigma / sqrt(n)`` gives
the best step of a 16-level quantizer, about a third of the standard
deviation of the sum, and costs about 0.05 dB. The 2-bit snapshot of the
first revision lost 0.55 dB here.

The code position of the signal at input sample ``S0`` is the start of
snapshot sample 0, so snapshot sample ``k`` covers code units ``k / 2`` to
``(k + 1) / 2`` after that position. ``S0`` is taken from the sample's own
count, so the resampler's pipeline latency never enters the arithmetic, and
the handover below needs only ``S0``. We report ``S0`` in ``RES_SNAP_START``
and the model reads it from there, because the cycle in which the capture
starts depends on the job's code fill.

A capture takes ``K = min(2 Le Nc M, 32,768)`` snapshot samples, where ``Nc``
is the coherent length in code periods and ``M`` the noncoherent count. The
snapshot SRAM holds 32,768 samples of 8 bits (16 ms of C/A, 1.6 ms of L5),
four to a 32-bit word with I in the low nibble of each byte. The snapshot and
its length stay until the next capture, so later jobs on the same band can
search it again without capturing. A job that needs more samples than the
snapshot holds reads the missing samples as 0 (no contribution) and sets
``SHORT`` in its result.

A reused snapshot only makes sense at the rate it was taken at, so the
engine keeps the ``R`` (as ``Rk``) and the BOC flag of the job whose capture
started last. A job without ``NEW`` is refused when it starts if no capture
has started since reset, if its BOC flag differs from the kept one, or if
its ``R`` lies outside ``Rk - (Rk >> 16)`` to ``Rk + (Rk >> 16)``, which is
about 15 parts per million. Satellites seen from the ground differ in code
Doppler by well under 10 parts per million, so every satellite of a band can
search one snapshot with its own ``R``, and the handover uses that ``R``. The search
itself does not use ``R``, because the snapshot's samples are already
spaced by ``Rk``. At the limit, the code drifts by a quarter chip over a
16 ms C/A snapshot. A refused job fills no code, searches nothing and starts
no channel. It posts
a result with ``JOB`` set to 1 (``MISMATCH``), ``SEQ`` counted, and every
other field 0. The check is made when the job leaves the queue rather than
at the push, because the capture it depends on may still be queued ahead of
it. A capture that was aborted still counts as started, so a job of the same
rate then searches an empty snapshot and reports ``SHORT``.

Resampler limits: ``D`` must lie from 2^25 to 2^32 - 1, so ``n`` is at most
128 and never 0. A push checks this as a limit on ``R`` (see the job fields
below).

Code buffer
-----------

Each job first writes one period of its pilot code, ``Le`` entries of one
bit each (bit 1 is the chip value -1), into the 16,384-entry code buffer.

* From the LFSRs, generator chip ``g`` (0 to ``L - 1``) is the pilot LFSR bit
  of :doc:`numerics` with both LFSRs loaded with ``init`` at ``g = 0``, short
  cycles applied, and no secondary code. One chip is made per cycle.
* From memory (``pilot_mem`` set), chip ``g`` is read from the code SRAM as
  in the memory-code table of :doc:`numerics`: word ``mem_base_pilot + (g >>
  5)``, bit ``g mod 32``, or with ``data_mem`` also set word ``mem_base_pilot
  + (g >> 4)``, bit ``g mod 16``. Each word is read once through the code
  SRAM port, below tracking and above the host.

For a BOC job chip ``g`` fills entries ``2g`` (the chip) and ``2g + 1`` (its
negation). Multiplexed codes are not searched, so a job with ``mux`` set is
refused. The data-stream fields of the job are carried only to the handover.

Search
------

Bins and passes
~~~~~~~~~~~~~~~

A job searches ``NB`` Doppler bins (1 to 64). Bin ``b`` (0 to ``NB - 1``)
has the frequency, in 2^-32 cycle per snapshot sample,

.. code-block:: none

   f_b = (FREQ + (b - (NB >> 1)) * FREQ_STEP) mod 2^32

so the centre bin is ``b = NB >> 1``. Firmware converts Hz to these units
with the snapshot rate ``38.4 MHz * D / 2^32``. The bins are searched in
order, and each bin in passes ``p = 0, 1 ...`` of 512 hypotheses, ``h = 512 p
+ j`` for ``j = 0`` to 511, until ``512 p`` reaches ``2 Le``. A C/A job has
four passes per bin. Hypotheses at or past ``2 Le`` in the last pass are
computed but are not valid cells: they take no part in the peaks or the
floor.

Every pass reads the snapshot from sample 0 to ``2 Le Nc M - 1``, one sample
per cycle.

Wipe-off
~~~~~~~~

The bin NCO restarts at every pass. Sample ``k`` has the phase ``phi_k = (k *
f_b) mod 2^32``. The wipe-off uses the 32-phase carrier table and the product
with the conjugate replica, exactly as tracking does in :doc:`numerics`:

.. code-block:: none

   i   = phi_k >> 27
   w_i = v_i * cos(i) + v_q * sin(i)
   w_q = v_q * cos(i) - v_i * sin(i)

Each wiped value lies in -135 to 135. A positive ``f_b`` matches a signal
whose phase advances.

Coherent sums
~~~~~~~~~~~~~

The replica of hypothesis ``h`` at sample ``k`` is entry ``((k + h) mod 2 Le)
>> 1`` of the code buffer, +1 for bit 0 and -1 for bit 1. Coherent interval
``m`` (0 to ``M - 1``) covers samples ``2 Le Nc m`` to ``2 Le Nc (m + 1) -
1``, and its sums are

.. code-block:: none

   CI_m(h) = sum of w_i(k) * r(k + h)
   CQ_m(h) = sum of w_q(k) * r(k + h)

A sum never exceeds 32,768 x 135 = 4,423,680 in magnitude, and the
correlators are 24 bits, so there is no overflow. At the end of each
interval the 512 sums are moved to a holding bank and squared while the
next interval runs.

Power
~~~~~

Each coherent sum is rounded by the job's coherent shift ``c`` (0 to 7) and
saturated to 16 bits:

.. code-block:: none

   q = (C + (c > 0 ? 1 << (c - 1) : 0)) >>> c
   r = min(max(q, -32768), 32767)
   p_m(h) = rI * rI + rQ * rQ            (at most 2^31)

Rounding is half up here. Unlike the tracking sums, these feed only a power
compare, so the small bias does no harm. The noncoherent sum saturates at
2^32 - 1:

.. code-block:: none

   N(h) = min(p_0(h) + p_1(h) + ... + p_(M-1)(h), 2^32 - 1)

computed as a running sum that saturates at each add (the same value, because
every term is positive). A clipped ``r`` or a saturated ``N`` sets ``SAT`` in
the result. Firmware chooses ``c`` so that the strongest expected sum fits:
a noiseless full-scale C/A signal over 1 ms reaches 2,046 x 135 = 276,210
and needs ``c = 4``. Noise alone stays far lower: with the step at 0.335
standard deviations, ``v^2`` averages about 35 and a wiped value has a
standard deviation of about 41, so a 1 ms sum has one of about 1,850 and a
20 ms sum about 8,300. The rounding adds a variance of 1/12 LSB^2, so ``c``
should also leave the noise of a rounded sum at 4 LSB or more, which keeps
its loss under 0.03 dB. At 35 dB-Hz every ``c`` from 0 to 7 does.

Sensitivity
~~~~~~~~~~~

Each step from the resampler to the noncoherent sum is kept close to a
lossless search on the same grid. The losses below were measured on the
model at 35 dB-Hz over 200 trials, as the loss of correlation against a
floating-point search of the same input (``unit/acqmodel +loss_study
+trials=200``, ``make test-long``).

.. list-table::
   :header-rows: 1

   * - Step
     - Width
     - Loss
   * - Box sums
     - 21 bits, exact
     - 0.000 dB
   * - Snapshot requantizer
     - 4-bit I and Q, step ``T`` as above
     - 0.051 dB
   * - Wipe-off
     - 32-phase table, 9-bit products
     - 0.037 dB
   * - Coherent sums
     - 24 bits, exact
     - 0
   * - Rounding to 16 bits
     - shift ``c`` from 1 to 3
     - 0.000 dB
   * - Squares and noncoherent sums
     - 32 bits, exact below saturation
     - 0

The snapshot's own loss stays under 0.1 dB, and every later step under
0.05 dB.

The half-chip hypothesis grid and the bin spacing cost more than all of
these, but they belong to the search plan, not to the arithmetic.

Detection
---------

The cells ``(b, h)`` of each pass's last interval, which hold the final
noncoherent sums, are taken in search order:
bins ascending, then ``h`` ascending, valid cells only. Over all of them the
engine keeps four distinct peaks and the floor sum ``F``, the sum of ``N``
over every valid cell (at most 2^53). The floor includes the peaks, and with
at least 1,024 cells a single peak moves it very little.

Peaks
~~~~~

A strong signal lights up a patch of cells around its true code phase and
Doppler, so a plain list of the four strongest cells would hold one signal
four times. Instead, a cell next to a stronger kept cell is not kept. Two
cells ``(h1, b1)`` and ``(h2, b2)`` are neighbours when both

.. code-block:: none

   min((h1 - h2) mod 2 Le, (h2 - h1) mod 2 Le) <= SEP_HYPS
   |b1 - b2|                                   <= SEP_BINS

hold, where ``SEP_HYPS`` (0 to 15) and ``SEP_BINS`` (0 to 3) are fields of
the job. The hypotheses wrap at the code period, so ``h = 0`` and ``h = 2 Le
- 1`` are next to each other. The bins do not wrap: bin 0 and bin ``NB - 1``
are neighbours only when ``SEP_BINS`` reaches across the whole search. A
cell is its own neighbour.

The engine keeps a ranked list of at most eight cells, strongest first,
and takes every valid cell ``c`` in search order:

#. If a kept cell that is a neighbour of ``c`` has ``N`` at least ``N(c)``,
   ``c`` is dropped.
#. Otherwise every kept neighbour of ``c`` is removed (each is weaker than
   ``c``), and ``c`` is inserted behind every kept cell with ``N`` at least
   ``N(c)``. If nine cells are then kept, the last one is removed.

The first four places of the list after the last cell give the peaks, and
unused places read 0. The four spare places refill the peaks when a strong
cell removes several weaker neighbours. Even so, a peak can in rare cases
read a weaker cell, or 0, although a further cell that is no neighbour of
the others was seen: this needs more removals after it fell off the list
than the spare places cover. Two kept cells are never neighbours, and peak 0 is the strongest cell of the
search, the earliest in search order among equal powers. Note that the rule
follows the search order. If ``A`` is stronger than ``B`` and ``B`` stronger
than ``C``, with ``A`` next to ``B`` and ``B`` next to ``C`` but not ``A``
next to ``C``, then ``C`` is lost when ``A`` comes last of the three,
because ``B`` is kept while ``C`` arrives or arrives after ``C`` and removes
it. In every other order ``C`` is kept. A model must take the cells in the
same order.

Each cell is compared with the eight kept cells as it leaves the power
stage, so no pass over the noncoherent sums is needed. With
``SEP_HYPS`` and ``SEP_BINS`` both 0 the peaks are the four strongest
cells.
The reset values (4 hypotheses, 1 bin) suit C/A with 500 Hz bins, because
the main lobe of a half-chip grid is two hypotheses wide each side and, with
1 ms coherent, the next bin but one is near a null.

Example: a C/A job (``2 Le = 2,046``) with ``SEP_HYPS = 4`` and ``SEP_BINS =
1`` has its six strongest cells at ``(h, b) = (600, 2)``, ``(601, 2)``, ``(2,
3)``, ``(2,044, 3)``, ``(600, 4)`` and ``(1,200, 2)``, in falling power.
The peaks are ``(600, 2)``, ``(2, 3)``, ``(600, 4)`` and ``(1,200, 2)``.
``(601, 2)`` is dropped as a neighbour of ``(600, 2)``, and ``(2,044, 3)``
as a neighbour of ``(2, 3)`` across the period (distance 4). ``(600, 4)`` is
two bins from ``(600, 2)``, so it is kept.

Decision
~~~~~~~~

With ``count = 2 Le x NB`` valid cells and the job's threshold ``THR`` (16
bits, units of 1/256), the job detects when

.. code-block:: none

   N_peak0 * count * 256 >= THR * F

that is, when the strongest cell reaches ``THR / 256`` times the mean cell
power, and ``F`` is not 0. Both sides are exact products below 2^72. The
second condition keeps a search of an empty snapshot (all powers 0) from
detecting, and so from starting a channel.

Handover
--------

A job with handover enabled that detects starts its channel through the
tracking path's start command, with the same checks and refusals as a host
start (:doc:`interface`, "Start"). The hypothesis of the strongest cell,
``h``, and its bin ``b`` are used. We start the channel at a block ``B`` in
the future, at the code position that the signal will have there. The code
period is a whole number ``P`` of blocks at the nominal rate (job field, 2,400
for a 1 ms code), so the position only moves by the code Doppler per period,
and no division is needed.

.. code-block:: none

   B0    = (S0 + 15) >> 4                 (first block at or after S0)
   d     = 16 B0 - S0                     (0 to 15)
   Delta = 16 P Re - Le * 2^32            (signed, code Doppler per period)
   gap   = cur + 64 - B0                  (cur: the block handed to tracking)
   N     = 0 if gap <= 0, else the least N with N P >= gap
   B     = B0 + N P
   X     = h * 2^31 + d * Re + N * Delta  (2^-32 entry)

``cur`` is the last ``front_acq_block_index`` received when the handover
starts, so ``B`` is at least 64 blocks (10,240 cycles) ahead. Then one
correction brings ``X`` into the period:

.. code-block:: none

   X < 0:                X = X + Le * 2^32
   X >= Le * 2^32:       X = X - Le * 2^32

If ``X`` is still outside ``[0, Le * 2^32)``, nothing is posted and the
result says ``RANGE``. This happens only when ``P`` or ``R`` does not match
the code. A ``gap`` of 2^31 blocks or more also gives ``RANGE``. Otherwise,
with ``Y = X >> u``, the start image is:

.. list-table::
   :header-rows: 1

   * - Start field
     - Value
   * - ``start_block``
     - ``B``
   * - ``carr_phase``
     - 0
   * - ``carr_freq``
     - ``(HO_FREQ + (b - (NB >> 1)) * HO_FREQ_STEP) mod 2^32``
   * - ``code_rate``
     - ``R``
   * - ``code_chip``
     - ``Y >> 32``
   * - ``code_frac``
     - ``Y mod 2^32``
   * - LFSRs, ``pilot_mem``, ``data_mem``, memory bases, ``code_len``
     - the job's code fields, ``mux`` 0
   * - ``boc_log2``
     - 1 for a BOC job, else 0
   * - secondary codes, offsets, interval, alignment, shift, input mode,
       loop words, dump-side setup, shape taps
     - the handover template (``HO_*`` registers)

The carrier frequency comes from its own pair of job fields in tracking units
(2^-32 cycle per input sample), because the bin frequencies are in snapshot
units. The template holds what every channel of a band shares, so firmware
writes it once and each job only names its code and channel.

Example: a C/A job with ``L = 1,023``, ``R = 0x06D1EC3B`` (the nominal rate
plus 1.62 chip/s of code Doppler), ``P = 2,400`` and a snapshot starting at
``S0 = 1,000,005`` finds its peak at ``h = 600``. Then ``B0 = 62,501``, ``d =
11`` and ``Delta = 16 x 2,400 x 114,420,795 - 1,023 x 2^32 = 6,984,192``. If
the handover starts with ``cur = 122,501``, then ``gap = 60,064``, ``N = 26``
and ``B = 124,901``. ``X = 600 x 2^31 + 11 x 114,420,795 + 26 x 6,984,192 =
1,289,930,406,537`` lies in the period, so the channel starts at chip 300 with
fraction ``0x55D7FA89``: the half chip of the hypothesis plus 0.335 chip of
code Doppler and start offset.

A refused start is reported in the result (``BUSY``, ``LATE`` or
``REFUSED``), and the engine does not retry it.

Jobs
----

Firmware writes a job into the ``JOB_*`` staging registers and writes
``ACQ_CMD.PUSH``. The push copies the staged job into the queue, which
holds 16. The staging registers keep their values, so the next job only
changes what differs (usually the PRN's LFSR setup or memory base and the
handover channel). A push is refused, with its code in ``ACQ_CMD`` and nothing
queued, in the cases below, checked in the order aborting, bad field, full:

.. list-table::
   :header-rows: 1

   * - Code
     - Refusal
     - When
   * - 1
     - ``FULL``
     - 16 jobs are queued
   * - 2
     - ``BAD_FIELD``
     - ``Le`` outside 512 to 16,384, ``R`` outside ``2^(24 - u)`` to
       0x60000000 (and below ``2^(31 - u)``), ``mux`` set, ``NB`` outside 1 to
       64, ``Nc`` 0, ``M`` outside 1 to 64, or with handover enabled a
       channel above 95 or ``P`` 0
   * - 3
     - ``ABORTING``
     - an abort is in progress

A job waiting in the queue is not changed by later staging writes. The job
of an accepted push enters the queue in the cycle after the request, and a
request in that cycle already counts it, both for ``FULL`` and in
``ACQ_STATUS.QUEUED``. So with 15 jobs queued, two push requests in
consecutive cycles give one accepted job and one ``FULL``, and no request
pattern can overflow the queue. The host leaves an idle cycle between window
requests today, so the case arises only if that changes.

Where a push meets other requests, the outcomes are these:

* A push request in the cycle in which the engine takes a job from a full
  queue still counts that job, so it is refused ``FULL``, and
  ``ACQ_STATUS.QUEUED`` reads 16 in that cycle.
* A ``JOB_*`` write in the cycle after an accepted push does not reach the
  pushed job, which keeps the values staged at its request.
* An abort empties the queue. A push accepted before ``ACQ_STATUS.ABORTING``
  reads 1, even in the cycle before or after the abort request, is removed
  with the rest, and a push request while it reads 1 is refused
  ``ABORTING``. A write of ``ACQ_CMD`` with both ``PUSH`` and ``ABORT`` set
  is an abort and pushes nothing.
* ``ACQ_CMD`` reads the code of the latest push request, so it reads 0 after
  an accepted push, whatever was refused before.

The running job goes through these steps:

#. Code fill. ``Le`` entries are written into the code buffer, one chip per
   cycle from the LFSRs, or one code SRAM word per port transaction.
#. Capture, if the job's ``NEW`` bit is set. The capture starts with the
   first sample accepted after the fill, takes ``K`` snapshot samples and
   records ``S0`` and ``K``.
#. Search, bins and passes as above.
#. Detection, when the last cell has been taken.
#. Handover, if enabled and detected, until the start command is answered.
#. Result. The result enters the result queue in one cycle, and
   ``acq_host_done`` pulses for one cycle in the next, which sets
   ``IRQ_STATUS.ACQ_DONE``. If the result queue is full, the engine holds
   the result, and the job, until the host pops one.

The next job then leaves the queue. A job without ``NEW`` whose snapshot
was captured at another rate or BOC flag skips steps 1 to 5 (see
"Resampler and snapshot").

Result queue
------------

Results wait in a queue of four. The ``RES_*`` registers show the oldest
result in it, and ``ACQ_STATUS.RESULTS`` gives how many are waiting.
Firmware reads what it needs and then writes ``ACQ_CMD.POP``, which removes
that result, so the next one shows. A window request taken after the pop
write sees the next result, and a request taken in the cycle of the
``acq_host_done`` pulse or later sees the result that the pulse announced
(at the head of the queue if it was empty) and counts it in ``RESULTS``.
With the queue empty every ``RES_*`` register reads 0, and a pop has no
effect.

A result is never overwritten or dropped. When four results are waiting, a
finished job waits in its last step until a pop makes room, and the next
job does not start meanwhile. A handover is made before the result is
posted, so a slow host delays the following jobs but never a start.

A typical interrupt handler reads ``ACQ_STATUS``, then for each waiting
result reads ``RES_STATUS`` and the fields it needs and writes ``ACQ_CMD``
with ``POP``. ``RES_STATUS.SEQ`` runs on by one from result to result, so
it also shows that none was skipped.

Abort and reset
---------------

Writing ``ACQ_CMD.ABORT`` empties the job queue and stops the running job
without a result. A job that has reached its result step and waits for room
in the result queue is not stopped, because its handover may already have
started a channel that firmware must learn about. Its result enters the
queue when a pop makes room, ``ACQ_STATUS.ABORT`` does not wait for it, and
``BUSY`` reads 1 until then. Results already in the result queue stay
there. The engine first lets an open code SRAM read and an open start
command finish, because both are held until answered. ``ACQ_STATUS.ABORT``
reads 1 until then, and pushes are refused meanwhile. A start already
accepted by tracking stays accepted, and firmware must stop or abort that
channel itself. An abort during a capture leaves an empty snapshot (length
0). An abort with no job running empties the queue and finishes in the
next cycle.

The block reset (``rst_n``) clears both queues, the engine, the snapshot
length and its kept rate and BOC flag, and every register to its reset
value. The request and command valids are
reset flops, so a reset in mid-job leaves no request on the code SRAM and no
half-posted start, and since the code SRAM port and the start path reset
together with us, nothing is left waiting on the other side. SRAM contents are
never trusted: the code buffer is filled by every job, the noncoherent sums
restart with every pass, and a snapshot is read only below its recorded
length.

The register window answers each request in the cycle after it is taken,
also in the first cycle after reset ends.

Results
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``RES_STATUS.DETECTED``
     - The detection rule held
   * - ``RES_STATUS.JOB``
     - 0 searched, 1 ``MISMATCH`` (refused, the snapshot was captured at
       another rate or BOC flag, or none was captured)
   * - ``RES_STATUS.SAT``
     - A coherent sum was clipped to 16 bits or a noncoherent sum saturated,
       anywhere in the job, the hypotheses past ``2 Le`` of a last pass
       included
   * - ``RES_STATUS.SHORT``
     - The job needed more samples than the snapshot held
   * - ``RES_STATUS.HANDOVER``
     - 0 not attempted (disabled or no detection), 1 accepted, 2 ``BUSY``, 3
       ``LATE``, 4 ``REFUSED`` (any other refusal), 5 ``RANGE`` (nothing
       posted)
   * - ``RES_STATUS.SEQ``
     - Results posted since reset, wrapping at 2^16, this one included
   * - ``RES_PEAK_CELL[k]``, ``RES_PEAK_POWER[k]``
     - Peak ``k`` (0 strongest, see "Peaks"): hypothesis ``h`` in half code
       units, bin ``b``, power ``N``
   * - ``RES_FLOOR``
     - The floor sum ``F``
   * - ``RES_SNAP_START``
     - ``S0`` of the snapshot that was searched
   * - ``RES_CAPTURE_CYCLES``
     - Cycles from the one after the capture starts to the write of its last
       snapshot word, 0 without a capture
   * - ``RES_SEARCH_CYCLES``
     - Cycles from the first snapshot read of the search up to the cycle
       before the result is ready, so detection and handover count but a
       wait for room in the result queue does not
   * - ``RES_HO_BLOCK``, ``RES_HO_CHIP``, ``RES_HO_FRAC``
     - ``B``, ``code_chip`` and ``code_frac`` of the start that was posted,
       also when tracking refused it, and 0 when none was posted

The code phase of peak ``k`` in chips is ``h / 2^(u + 1)`` at ``S0``.

Cycle budget
------------

The correlators take one snapshot sample per cycle. Between passes the tap
register is loaded in one cycle from a copy taken during the previous pass,
and the snapshot and code-buffer readers restart, which costs a few cycles.
The squares of a pass's last interval are taken and ranked while the next
pass runs, so only the last pass of a job waits for its drain (512 cycles and
the pipeline). A full C/A search of 21 bins, 4 passes and 20,460 samples is
1,718,640 sample cycles and must take under 1.9 million cycles in
``RES_SEARCH_CYCLES``.

Implementation
--------------

.. list-table::
   :header-rows: 1

   * - Store
     - Form
   * - Snapshot
     - 8,192 words of 32 bits, single port (``csl_sram_1p``), four 2,048 x
       39 macros
   * - Code buffer
     - 512 words of 32 bits, single port
   * - Noncoherent sums
     - 512 words of 32 bits, one read and one write port (``csl_rf_1r1w``)
   * - Job queue
     - 16 jobs, one read and one write port
   * - Result queue
     - Four results in flops
   * - Correlators, holding bank, tap register and its copies
     - Flops

The correlator add is one 24-bit add per stage. The power path takes the
rounding and the two 16 x 16 squares in stages of their own, then adds both
squares to the old sum in one stage through a carry-save row, and clips the
result in the next stage. The detection and handover products are formed one 16-bit
digit per cycle with two 16 x 8 multiplies and one add of at most 34 bits
per stage, and the ``N`` search adds ``P`` once per cycle, so the handover takes
about ``N`` cycles plus the command.

The requantizer compares ``|S|`` with the seven multiples of ``n T``, formed
by shifts and adds from ``n T``, in a few pipelined steps. Input samples come
at most one in ten cycles, so this never limits the capture. The peak list
compares an arriving cell with the kept cells, and with the cell being
placed, a cycle before it is placed itself, and moves those results along
with the list, so the placing cycle only selects. The distance test uses ``|h1 - h2| <= SEP_HYPS`` or ``|h1 - h2| >= 2 Le -
SEP_HYPS``, with ``2 Le - SEP_HYPS`` formed once per job.

A statistic that adds the powers of the two neighbouring hypotheses of a
bin was tried in the same study. It located the signal no more often than
the single cell, within the two points of its statistical error, so the
search ranks single cells.
