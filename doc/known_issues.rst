Known issues
============

Each line is a feature not yet built, a target missed or not measured, a
failing test, or a weakness found by a test, a probe or by reasoning.

Features not built
------------------

* Acquisition has no top-level test. Capture, search and handover into a
  channel that then tracks, a handover to a busy channel, a job queue filled
  to 16 and one more, an abort in mid-search, the block reset in mid-job and
  code SRAM contention of tracking, acquisition and host together are checked
  only in ``unit/acq``, against a responder for the code SRAM and the start
  command. The top-level model answers the acquisition registers from
  ``csl::AcqModel`` but does not run its searches.
* Layout (``make pnr``), line and branch coverage and formal proofs of the
  protocols are not set up.

Targets missed or not measured
------------------------------

* Acquisition detection misses its target after two attempts. In 20 seeded
  trials at 35 dB-Hz, 1 ms coherent and 10 noncoherent over plus or minus
  1 kHz in five 500 Hz bins, the design located the signal within half a
  chip and one bin in 13 (target 18) and detected it there in 10, every
  result bit for bit with the model (``unit/acq +targets +trials=20``,
  ``make test-long``, which fails and stays in). The model alone locates 16
  (``unit/acqmodel``). The second attempt tried nine 250 Hz bins (no gain,
  because with 1 ms coherent neighbouring bins respond almost equally), other
  snapshot thresholds and refining from the four peaks, none of which helped.
  The losses are the 2-bit snapshot (0.55 dB), the half-chip hypothesis grid
  (about 0.6 dB on average, 2.5 dB at worst), the 500 Hz bins (0.3 dB on
  average) and the 4-bit input (0.09 dB). With them the search's statistics
  expect about 15 of 20, and even a lossless search would locate only about
  96% of the time, because the true cell must beat all 10,230 noise cells.
  Recovering the grid loss needs a design change: quarter-chip hypotheses
  would break the 1.9 million cycle budget, and summing neighbouring
  hypotheses recovered only part of it in a model study.
* Static timing at the slow corner misses 384 MHz. The synthesis estimate of
  the layout meets the clock for every unit and the full design, but static
  timing of the unbuffered full netlist missed by 416.6 ps at the first
  attempt (the notch product and the CORDIC) and, after those paths were
  pipelined, by 149.2 ps at the second (``make synth``): the port path from
  ``m_axi_wready`` into the dump ring's room flag (-149 ps), the code
  generator's ``gen_s3`` to ``gen_s4`` step (-148 ps, 31 endpoints), the
  rotated prompt in the discriminators (-47 ps) and the dump side's post
  entry (-45 ps). Results move by up to about 100 ps between runs of the
  same RTL. Hold is not timed, and the RAM macros have typical-corner timing
  only.
* The phase jitter and dynamics targets are measured on the loop unit alone
  (``unit/loop``), not over 50 ms at the top level, because the full design
  simulates at about 5,000 to 20,000 cycles a second.
* ``loop_pcpc_ramp`` and ``sync_sec_l5`` (``make test-long``) are written but
  have not been run. ``loop_pcpc_ramp`` takes about 40 million cycles, and its
  ``KFA`` gain is a plain choice, not a tuned design.

Failing tests
-------------

* ``mode_switch`` of ``unit/loop`` fails (DR-11): a PCPC entry publishes its
  first residual with no cycle reference, so a residual just below zero reads
  as 0.99 cycle and the measured phase jumps by about 340 degrees at the
  entry, with the design and the model in agreement. The loop unit test
  reports it as a known failure and fails on any other test.
* ``sync_soak`` fails on its first run against the design: a channel that it
  stops does not reach the stopped state within the test's wait of 100,000
  cycles. The records of the design and the model agree up to that point.
  Whether the wait is too short for the interval in force (a stop ends at
  the next interval boundary) or the design holds the channel has not been
  traced.
* The 20 acquisition trials of ``make test-long`` fail, as above.

Weaknesses
----------

Tracking path and host
~~~~~~~~~~~~~~~~~~~~~~

* Dump traffic above about one dump per 320 cycles overflows the dump queue,
  because the loop unit takes up to about 200 cycles a dump. Intervals of at
  least 1 ms keep far below that, but the field limits allow 16-chip codes,
  and an overflow loses dumps with only the queue checker's assertion to show
  it. The ring tests were retuned to stay within the rate.
* Under multiplexing, an LFSR with ``epoch_reset`` is reloaded at the epoch
  wrap rather than at its first own chip of the epoch. The two differ only
  when that LFSR has a mask on the other stream, which no supported signal
  uses and no test exercises.
* L5 and L2C codes are checked by structure (period, balance, multiplexing,
  short cycles) and against textbook shift registers, not against published
  first chips. C/A is checked against the published first chips of all 32
  PRNs.
* ``csl_rf_1r1w`` returns the old word on a read and write of one address in
  one cycle, and the masked register file of the pending commits relies on
  the macro's bit mask. Both rest on our simulation models, because the macro
  views state neither.
* Sample counts beyond 2^32 are covered by small proofs of the counter and
  compare arithmetic in the front end's unit folder, not by simulation, and
  those proofs are not run in CI. ``TIME_HI`` is never non-zero in
  simulation.
* With ``ON_PPS`` set and a PPS period below 16 samples, only the first PPS in
  a block gives a strobe. This is not tested.
* A dump ring left disabled while channels run drops every dump and keeps
  ``ERR_STATUS.DUMP_DROP``, and so ``IRQ_STATUS.ERROR``, set.
* The loop and dump-side setup words (272 bits) travel down the whole slot
  pipeline, because the writeback of an applied commit stores the whole setup
  word and the marker is pushed at the pipeline's end. ``csl_track`` now has
  about 87,000 registers, as many as the whole design had before. A small
  delay register file beside the pipeline would carry the words for less.
* The context word is 869 bits and the setup word has grown by 272, so each
  context bank takes four 64x256 macros and so does each setup bank.
* An acquisition start waits until the bank of its channel is free, which
  during the overlap of reads and writebacks in a sweep is not before the
  sweep ends. A handover decided there can turn late when its block is the
  next one.
* The host keeps a 96 x 32 flop copy of the loop status so that its reads
  never wait for measurement.
* The split of the host register block was checked by the host unit test and
  the top-level tests, not by an equivalence check.
* ``ring_disable`` checks that a ring geometry write is refused only while
  ``BUSY`` reads 1, so a change of bus timing could skip that check without
  failing.
* The margin of ``sum_rounding_bias`` is thin: the limit of 1 degree lies
  about two standard errors of the mean from zero, so an unbiased design
  still fails a small share of seeds by chance.
* The L5 and L2C channels of ``mixed_96`` correlate against noise only, so
  their sums are checked bit for bit but not for a correlation peak.

Dump side
~~~~~~~~~

* A commit that names only ``ST_SYNC`` restarts the dump side's search but
  leaves the channel aligned, so the restarted search never gets a sync dump.
* An alignment posted just before a commit of ``ST_INTERVAL`` can land after
  it and align the channel on the old edge.
* The dump side and the tracking path assume a code period of at least 1 ms.
  With a shorter code, a later post replaces one still pending.
* The count-and-margin rule of bit sync can declare sync on noise when the
  time-out is long, because every bin keeps growing: ``unit/sync`` saw two
  false declarations on noise channels over seeds 1 to 6.
* Secondary sync assumes that data symbols start on code edges, and
  secondary alignment assumes that the pilot and data codes start at the
  same epoch.
* Posts reach the tracking path before their target block only while the loop
  unit takes entries within its budget, because the dump side holds at most
  eight entries ahead of it.
* No test runs a channel with a bit length of 1, so the first of the two
  wrap subtractions of the edge position is untested (mutant ``m42``, waived).

Loop unit
~~~~~~~~~

* With ``KFA`` at 0 the PCPC FLL is of first order, and its NCO lags a
  100 Hz/s ramp at 20 ms intervals by about 8 Hz, which the residual loop
  carries. No ``KFA`` gain tried kept the phase error as low, so the tests run
  with ``KFA`` at 0 and no test runs PCPC with a non-zero ``KFA``.
* In PCPC mode the loop's own carrier step is corrected only in the interval
  in which it lands. It leaves ``STEP x D^2 / (2N)`` in the next interval's H1
  difference (0.3% of the corrected term at 1 ms), and the H3/H4 residual loop
  sees each step as a disturbance.
* The PCPC residual rate uses a 16-bit reciprocal of the interval length, so
  at 20 ms intervals it is off by up to 2.4e-4 of itself.
* Measurement adds the whole cycles of the evaluated PCPC residual to
  ``CARR_CYCLES`` with no flag in the record. This carry is compared bit for
  bit in ``unit/track`` and through the loop unit test's measured phase, not
  in a top-level PCPC run.
* The C/N0 window wipes data with the sign of each prompt's own I, which
  biases the estimate upward on weak signals.
* The channel model's 1 ms prompt sums show about 1.7 dB less C/N0 than the
  nominal figure less the closed-form quantization losses, and the cause has
  not been found. The jitter bound uses the nominal figure, so ``jitter`` has
  a thin margin, and the test prints the sigma at the measured C/N0 beside
  it.
* The tolerances of ``poles`` (5% of the step) and ``pcpc_fraction`` (1 Hz)
  are the tests' own, because the requirements give none. ``pcpc_fraction``
  first had 0.1 Hz, which a second seed missed (-0.383 Hz) because the PCPC
  FLL leaves about 3 Hz RMS on the NCO word. The fault it looks for (DR-3) is
  250 Hz off.
* ``unit/loop`` fills the dumps' NCO words, interval length, input mode and
  marker fields from the channel model's context, because the channel model
  makes no markers of the loop bench's own setup. ``mode_switch`` covers
  DR-11 at 1 ms only; no test changes the interval length on a locked
  channel, and no test reaches the update file's generation check from the
  loop side.
* The closed-loop top-level tests run on a fast code clock (71 us epochs)
  to keep CI short, so their loops are wide (500 Hz PLL, 200 Hz DLL) and code
  aiding is off. Their pull-in checks compare the first and last four dumps,
  and ``loop_commit_race`` tries three commit offsets in one seed. Narrow loops
  at 1 ms to 20 ms are checked only by ``unit/loop``. No test checks
  ``LOOP_EVENT`` with a real lock loss, or ``ACQ_DONE`` at the top level.
* The rotated prompt is exact only to about 5 parts per million of its
  magnitude, because the rotation can leave up to 0.02 LSB of angle and the
  gain constant has 16 bits. The angle outputs do not depend on it.
* At -20 dB SNR on 1-bit input, NB-DPD reads about 21 degrees for a true
  17 degrees in the printed experiment, because noise turns the 1-bit
  correlation shapes into sines.
* The discriminator datapath has no output backpressure, and a stalled host
  ready stalls the loop unit after its update is posted.

Acquisition
~~~~~~~~~~~

* The four peaks are the four strongest cells with no separation, so a strong
  signal fills them with its own neighbouring cells.
* Acquisition searches only unmultiplexed codes and applies no secondary
  code, so an L2C search is refused and coherent lengths past one secondary
  chip lose correlation at its sign changes.
* A job that reuses a snapshot must have the capturing job's rate and BOC
  flag, and nothing checks it. Results are not queued, so an unread result is
  overwritten.
* The handover starts its channel 64 blocks ahead of the block being swept,
  which assumes the start path decides within that time. The specification
  does not pin the cycle in which a handover reads the current block, so
  ``unit/acq`` accepts any block index sent in the 2,000 cycles before the
  start command.
* The job queue keeps 16 jobs of about 560 bits in nine 64-word macros.
* ``pd.py`` estimates the chance that the true cell passes the threshold,
  not the located count, which needs the strongest of all cells near the
  truth. The 20-trial runs do not see the same noise across settings, so two
  settings cannot be compared trial by trial.

Input conditioning
~~~~~~~~~~~~~~~~~~

* The notches and the blanker are checked bit for bit in ``unit/front`` and
  at the top level. With two tones in 4-bit input, notch 2 settled about
  0.005 cycle per sample from its tone, so the unit test bounds its estimate
  at 0.01 cycle per sample only. The notch estimate never reaches saturation
  in the tests (mutant ``m46``, waived).
* The notch prediction is ready nine cycles after a sample's accept, and
  the threshold servo's step lands nine cycles after the accept of a
  window's last sample, so the ten-cycle sample spacing has one cycle to
  spare and a longer pipeline would need both moved.
* ``REFUSE_COUNT`` and ``IC_BLANK_COUNT`` move one cycle after their event.
* ``cond_cw_notch`` shows that the channel keeps its correlation peak (prompt
  over very early at least 2.0 dB, against 2.5 dB at most for its spacing)
  with one seed and 0.3 dB of margin. It does not show that the notch is
  needed, because the satellite would likely show without the notch too.

Mutants
~~~~~~~

* The mutant rows of the loop unit (``m31`` to ``m34``) and of acquisition
  (``m38`` to ``m41``) are not in CI, although both units' own tests pass,
  because three of them survive and both waivers are taken. ``m33`` and
  ``m41`` change the reset value of a flop that no output can see before it
  is loaded (the reciprocal's step count and the multiplier's digit index),
  and ``m31`` swaps which half of a split product the loop unit's rate
  multiply issues first. All three look equivalent by reasoning but have no
  proof yet. ``m32``, ``m38``, ``m39`` and ``m40`` are killed by their tests.

* The mutant equivalence proofs of ``csl_host_regs`` rest on how the slave and
  the code memory read two flags today (only with their request or done), and
  the FIFO proof covers depths 16, 96 and 192 at reduced widths.
