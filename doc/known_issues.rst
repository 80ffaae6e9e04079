Known issues
============

Each line is a feature not yet built, a target not yet met or measured, a
failing test, or a weakness found by a test, a probe or by reasoning.

Features not built
------------------

* Discriminators, lock detection and loop filters, including PCPC and NB-DPD,
  are not built. Channels run open loop on the frequencies the host commits.
  The top level passes the tracking path's dumps straight to the host with
  the loop results at 0, and nothing posts loop updates, so ``CH_LOOP`` and
  the loop fields of measurement records stay 0 outside the unit tests.
  are not built. Channels run open loop on the frequencies the host commits,
  and the loop fields of dump and measurement records are 0.
* The loop unit (``csl_loop``) is built but not yet wired into
  ``csl_baseband``, and it needs the discriminator unit's package
  (``csl_loop_disc_pkg``) to compile.
* Bit synchronization, secondary-code synchronization and interval alignment
  to bit or secondary epochs are not built. The ``align`` field is stored, and
  intervals count code epochs from the arm epoch.
* Acquisition, its job queue and handover are not built. The tracking path's
  handover command and code-memory ports are tied off at the top level, and
  its register window answers SLVERR.
  are not built. Channels run open loop on the frequencies the host commits,
  and the loop fields of dump and measurement records are 0.
* The host has no window for the dump-side settings (0x0300 to 0x033F) and
  no input for the sync event yet, so the dump side runs with the reset
  values of ``SYNC_BIT``, ``SYNC_SEC`` and ``SYNC_TIMEOUT`` and
  ``IRQ_STATUS.SYNC_EVENT`` never sets. ``ST_SYNC`` is not staged and
  markers carry no setup yet, so every channel syncs on the pilot prompt with
  20-epoch bits. The dump side's sync info reaches neither the loop unit nor
  the records until the loop unit is built.
* Acquisition, its job queue and handover are not built. Its register range
  answers SLVERR.
* The acquisition unit (``csl_acq``) is built but not yet connected in
  ``csl_baseband``, so its register range still answers SLVERR at the top
  level and no top-level test runs it.
* The adaptive notch filters and the pulse blanker are not built. Samples
  pass from DC removal to requantization unchanged, and every blank bit is 0.
  Their register window answers SLVERR, as do the windows of the dump side and
  the loop unit.
* The host does not route 0x0120 to 0x013F to the front end's register
  window yet, so the notch and blanker registers answer SLVERR at the bus and
  both notches and the blanker stay in bypass. The acquisition tap is not
  read until acquisition is built. Their top-level tests are not written.

* The discriminator datapath (``csl_loop_disc``) is built and passes its
  unit test, but nothing instantiates it until the loop unit lands, so it is
  not part of the top-level build, the top-level tests or synthesis yet.

Tests waiting for their units
-----------------------------

These top-level tests are written but left out of ``dv/tests/tests.txt``
until their units reach the main line, because they fail without them.

* ``plumb_staging``, ``plumb_windows``, ``plumb_irq`` and ``plumb_reset``
  need the loop and sync staging registers, ``CH_LOOP``, the unit windows and
  the new status bits.
* ``sync_bit_ca``, ``sync_bit_flip``, ``sync_sec_short``,
  ``sync_restart_prn``, ``sync_fail_noise`` and ``sync_soak`` need the dump
  side, and ``sync_sec_l5`` (for ``make test-long``) too.
* ``cond_cw_notch``, ``cond_notch_moving``, ``cond_pulse_blank`` and
  ``cond_change_midrun`` need the notch filters and the blanker.
* No test yet covers ``LOOP_EVENT``, ``ACQ_DONE`` or a loop status in
  ``CH_LOOP`` and the measurement record. ``cond_cw_notch`` prints no C/N0,
  because that needs the loop unit.

Targets not measured
--------------------

* Phase jitter, dynamics, acquisition and discriminator targets need the
  loop and acquisition units.
* The comparison of pre- and post-correlator compensation is not printed,
  for the same reason. The NB-DPD experiment is printed by ``unit/loopdisc``
  only.
* The discriminator target is measured in ``unit/loopdisc`` only. The
  datapath has not been synthesized, so its 384 MHz timing is not known.
* ``unit/loop`` needs the loop unit's RTL (``rtl/loop``). Until that is
  merged the test does not build, so it is listed in
  ``dv/tests/known_failures.txt``. Against the loop RTL three tests fail.
  In ``pcpc_compare`` (and in the long run of ``pcpc_ramp``) the design's
  PCPC carrier word differs from the model by one or two LSB after a few
  hundred dumps (the H1/H2 and FLL path; the published residual and all other
  fields agree). ``pcpc_wrap`` and ``mode_switch`` fail on the
  residual wraps below, with the design and the model in agreement.
* The CI run of ``unit/loop`` measures ``jitter`` over 500 epochs and
  ``dynamics`` over 300. The requirements' 2,000 epochs run in ``make test-long``
  (``+long``), about 80 s each.

* The acquisition target needs the acquisition unit. The phase jitter and
  dynamics targets are measured on the loop unit alone (``unit/loop``), not
  yet over 50 ms at the top level.
* The comparison of pre- and post-correlator compensation is printed by
  ``unit/loop`` (``pcpc_compare``), not at the top level.
* Phase jitter, dynamics and discriminator targets need the loop units.
* The NB-DPD experiment and the comparison of pre- and post-correlator
  compensation are not printed, for the same reason.
* Line and branch coverage, formal proofs of the protocols and layout are not
  part of the checks yet.
* Timing is known only from synthesis (``make synth``). Its estimate of the
  layout met 2,604 ps with 40 ps to spare, but static timing of the
  unbuffered netlist missed by 148 ps, from ``m_axi_bvalid`` into the dump
  ring's room flag, and by 78 ps in the 40-bit cycle-count add of the NCO
  stage. The write response is now registered and the cycle-count add split
  over two stages. Since then only ``csl_host`` and ``csl_track`` have been
  synthesized alone (``make synth SYNTH_TOPS="csl_host csl_track"
  SYNTH_REACH=0``): the estimate meets the clock by 28 ps and 12 ps. The
  static slack of ``csl_host`` is -74 ps, from the input port
  ``track_host_meas_valid`` (given 30 % of the period as input delay) into
  the measurement ring's room flag, and that of ``csl_track`` is far negative
  on the unbuffered fan-out of the command valid into the 1,344 commit mask
  flops. Neither path had been named before, ``m_axi_bvalid`` now only feeds
  two flops, and the full design has not been synthesized again. Hold is not
  timed, and the RAM macros have typical-corner timing only.
* ``csl_track`` alone now has 87,213 registers, against 87,582 for the whole
  design before the loop and dump-side words were added. Those words,
  carried down the slot pipeline (next entry), are the likely main cause,
  but the growth has not been broken down.
* The three top-level tests that integrate 20 ms take about ten minutes each
  in the simulator and run only in ``make test-long``, not in CI. The
  saturation and rounding rules they exercise are also covered in CI by
  ``unit/corr``.
* The acquisition target runs are long, because a 10 ms capture takes 3.84
  million cycles in real time. The 20 seeded trials at 35 dB-Hz and the full
  plus or minus 5 kHz search budget run only in ``make test-long``
  (``dv/tests/units_long.txt``). ``make test`` runs ``unit/acq`` with one
  trial and no budget run.
* The acquisition detection target is missed. In 20 seeded trials at
  35 dB-Hz, 1 ms coherent and 10 noncoherent over plus or minus 1 kHz, the
  design located the signal within half a chip and one bin in 13 (target
  18), and detected it there with ``THR`` 3.0 in 10, against 8.8 expected
  from the search's statistics with the quantization losses included.
  Every result matched the model bit for bit, so the shortfall lies in the
  specified search, not in its implementation. This run
  (``acq +targets +trials=20`` in ``make test-long``) fails and stays in.
* The specified search cannot reach 18 of 20 at this C/N0 by test settings
  alone. Computed from the chi-square statistics of 20 degrees of freedom,
  the true cell of a lossless search beats all 10,230 noise cells of the
  five bins only about 96 % of the time. The 2-bit snapshot costs 0.55 dB,
  the half-chip grid 0.6 dB on average (2.5 dB at a quarter chip) and the
  500 Hz bins 0.3 dB on average, and the same computation then expects about
  15 of 20. The magnitude threshold already sits at the 2-bit optimum, and
  the boxcar resampler adds no loss beyond the grid. Nine 250 Hz bins were
  tried and did not help, because with 1 ms coherent the peak often lands in
  a bin more than 250 Hz from the truth. With its bin step changed to 250 Hz
  and nine bins, ``unit/acqmodel +trials=20`` located 14 of its 20 trials
  instead of 16. Recovering the grid loss needs a design change, such as
  quarter-chip hypotheses (twice the search time, past the 1.9 million cycle
  budget) or ranking the sum of two neighbouring hypotheses, which would
  recover only part of it.
* The acquisition handover has no top-level test yet: capture, search and
  handover into a channel that then tracks, a handover to a busy channel,
  and code SRAM contention of tracking, acquisition and host together are
  checked only at the unit level against a responder.

Failing tests
-------------

* ``reg_access`` fails at the top level because the reference model does not
  yet know the new bits: it reads ``IRQ_ENABLE`` bits 18:16 and ``ST_MASK``
  bits 13:5 as 0, where the design keeps what was written. It is listed in
  ``dv/tests/known_failures.txt`` until the model follows the register
  tables.

Weaknesses
----------

* A commit that names only ``ST_SYNC`` restarts the dump side but leaves the
  channel aligned, so the restarted search never gets a sync dump.
* The dump side and the tracking path assume a code period of at least 1 ms.
  With a shorter code, a later post replaces one still pending, and the
  alignment lands later than two epochs before the edge.

* Under multiplexing, an LFSR with ``epoch_reset`` is reloaded at the epoch
  wrap rather than at its first own chip of the epoch. The two differ only
  when that LFSR has a mask on the other stream, which no supported signal
  uses and no test exercises.
* L5 and L2C codes are checked by structure (period, balance, multiplexing,
  short cycles) and against textbook shift registers, not against published
  first chips. C/A is checked against the published first chips of all 32
  PRNs.
* ``csl_rf_1r1w`` returns the old word on a read and write of one address in
  one cycle. The flop form does so by construction; for the register-file
  macros this rests on the simulation models, because the macro views do not
  state it. The commit file relies on it.
* Sample counts beyond 2^32 are covered by small proofs of the counter and
  compare arithmetic in the front end's unit folder, not by simulation, and
  those proofs are not run in CI.
* With ``ON_PPS`` set and a PPS period below 16 samples, only the first PPS in
  a block gives a strobe. This is not tested.
* A dump ring that is left disabled while channels run drops every dump and
  keeps ``ERR_STATUS.DUMP_DROP``, and so ``IRQ_STATUS.ERROR``, set.
* The context word is 869 bits, so each context bank takes four 64x256
  macros rather than three.
* The loop and dump-side setup words (272 bits) travel with every slot down
  the whole slot pipeline, because the writeback of an applied commit stores
  the whole setup word and the marker is pushed at the pipeline's end. That
  costs several thousand flops. A small delay register file beside the
  pipeline would carry them for less.
* The pending commit file keeps its loop and sync words in one register file
  with a write mask, so a commit that names only some words relies on the
  macro's bit mask. The simulation models implement the mask; the macro views
  have not been checked for it.
* An acquisition start waits until the bank of its channel is free, which
  during the overlap of reads and writebacks in a sweep (cycles 31 to 95) is
  not before the sweep ends. A handover decided there can turn late when its
  block ``B`` is the next block.
* The status store's host copy (96 x 32 flops) duplicates C/N0 and flags so
  that host reads never wait for measurement. A single register file with
  arbitration would save the flops at the cost of a variable read latency.
* The split of the host register block was checked by the host unit test and
  the top-level tests, not by an equivalence check.
* On the acquisition model alone, 20 seeded C/A trials at 35 dB-Hz with
  1 ms coherent, 10 noncoherent and five 500 Hz bins locate the signal in 16
  and detect it there in 13 with ``THR`` 3.0 (``unit/acqmodel +trials=20``
  in ``make test-long``), below the target of 18. The 2-bit snapshot, the
  half-chip grid and the Doppler bin loss leave little margin at this C/N0,
  so the design as specified may miss the target.
* ``pd.py`` estimates detection on the true cell, not the located count,
  which depends on the strongest of all noise cells.
* The acquisition specification does not pin the cycle in which a handover
  reads ``cur``, so ``unit/acq`` accepts any block index sent in the 2,000
  cycles before the start command. A start block that is one period off for
  that reason would not be caught.
* The margin of ``sum_rounding_bias`` is thin: the limit of 1 degree lies
  about two standard errors of the mean from zero, so an unbiased design
  still fails a small share of seeds by chance.
* With ``KFA`` at 0 the PCPC FLL is of first order, and PCPC at 20 ms
  intervals slips through a 100 Hz/s Doppler ramp (``pcpc_ramp`` of the loop
  unit test). The ``KFA`` rate
  term is meant for ramps but has no tuned gains and no test yet.
* In PCPC mode the loop's own carrier step is corrected only in the interval
  in which it lands. It leaves ``STEP * D^2 / (2N)`` in the next interval's H1
  difference (0.3% of the corrected term at 1 ms), and the H3/H4 residual loop
  sees each step as a disturbance, because nothing feeds the step forward.
* The PCPC residual rate uses a 16-bit reciprocal of the interval length. At
  20 ms intervals the reciprocal has 12 significant bits, so the rate is off
  by up to 2.4e-4 of itself.
* The measured PCPC residual is evaluated modulo one cycle between updates,
  while its whole cycles are folded into the cycle count only at update
  blocks. When the extrapolated residual crosses a cycle boundary inside an
  interval, the measured carrier phase jumps by one cycle until the next
  update's ``cycle_step``, unless measurement carries the wrap into the cycle
  count itself.
* The C/N0 window wipes data with the sign of each prompt's own I, which
  biases the estimate upward for noise-only prompts (weak signals).
* The channel model's 1 ms prompt sums show about 1.7 dB less C/N0 than the
  nominal C/N0 less the closed-form 2-bit and replica losses (41.7 to
  42.6 dB-Hz against 43.6 at 45 dB-Hz). With only noise the sums' variance is
  about 1.5 times that of independent samples, while the generator's own
  samples are white. The jitter bound uses the nominal figure, so
  ``jitter`` has little margin, and the test prints the sigma at the C/N0
  measured from the sums beside it.
* The ``poles`` tolerance (5% of the step) and the ``pcpc_fraction``
  tolerance (0.1 Hz) are the tests' own, because the requirements give no
  figure. The third-order design of the loop specification has a slow
  complex pole pair (radius 0.998 at 10 Hz and 1 ms), so a step needs several
  hundred epochs to settle.
* The testbench fills the dumps' ``carr_freq``, ``code_rate``,
  ``interval_epochs`` and ``one_bit`` and every marker field from the channel
  model's context, because the channel model makes no markers. At the top
  level the dump queue fills them, and they are not compared there yet.
* A PCPC entry publishes its first residual with no cycle reference, so a
  residual just below zero reads as 0.99 cycle. ``mode_switch`` fails on it:
  the measured phase jumps by 341 degrees at the entry and stays one cycle
  off (DR-11 is not met), with the design and the model in agreement.
* ``mode_switch`` covers DR-11 at 1 ms only. A change of the interval length
  (1 ms to 20 ms) on a locked channel is not tested, because the testbench
  commits only the carrier word, the loop words and the input mode.
* ``unit/loop`` drops ``host_loop_ready`` only in ``restart``. A stale update
  of an earlier generation can never be pending at a restart with 1 ms
  intervals, so the generation check of the update file is not reached from
  that test.
* The PCPC residual that measurement evaluates wraps modulo one cycle between
  updates, so the measured carrier phase jumps by one cycle until the next
  update folds the wrap into the cycle count. ``pcpc_wrap`` fails on it: the
  interval closing at epoch 869 has its mean measured phase 315 degrees off
  (DR-2 is not met). ``pcpc_ramp`` at 20 ms shows jumps of up to 102 degrees
  in an interval's mean, so its slips are judged on the residual extrapolated
  without wrap.
* ``TIME_HI`` is never non-zero in simulation, and the L5 and L2C channels of
  ``mixed_96`` correlate against noise only, so their sums are checked bit for
  bit but not for a correlation peak.
* The rotated prompt (``prompt_i``, ``prompt_q``) is exact only to about
  5 parts per million of its magnitude, because the rotation can leave up to
  0.02 LSB of angle and the gain constant has 16 bits. The angle outputs do
  not depend on it.
* At -20 dB SNR on 1-bit input, NB-DPD reads about 21 degrees for a true
  17 degrees (the printed experiment), because noise turns the 1-bit
  correlation shapes into sines. It is unbiased only at multiples of 45
  degrees.
* The discriminator datapath has no output backpressure. The loop unit must
  take every result in the cycle that ``disc_core_valid`` is asserted.
* The notches and the blanker are checked in ``unit/front`` only, against
  a model in that test. With two tones in 4-bit input, notch 2 settled about
  0.005 cycle per sample from its tone there, so the unit test only bounds the
  estimate at 0.01 cycle per sample as a sanity check.
* The blanker forms ``|I| + |Q|``, compares and selects in one cycle, and
  the notch filter stage adds and saturates 24-bit values in one cycle.
  Neither has been through synthesis.
* The front end now needs seven cycles per sample, so the threshold servo's
  step lands nine cycles after the accept of a window's last sample. With
  the ten-cycle sample spacing this leaves no spare cycle, and a longer
  pipeline would need the servo step moved.
* No mutant rows are drawn from ``rtl/loop`` yet, because
  ``scripts/mutants.py`` maps no unit test to that folder.
* The acquisition's four peaks are the four strongest cells, with no
  separation between them, so a strong signal fills them with its own
  neighbouring cells and a second signal in the same job is not reported.
* Acquisition searches only unmultiplexed codes and applies no secondary code,
  so an L2C search is refused and a coherent length longer than one secondary
  chip (1 ms on L5) loses the correlation at each secondary sign change.
* An acquisition job that reuses a snapshot must have the capturing job's rate
  and BOC flag. Nothing checks this, and a mismatch gives wrong powers without
  a flag.
* Acquisition results are not queued. A result that firmware has not read
  before the next job posts is overwritten, and only the result count in
  ``RES_STATUS`` shows it.
* The handover starts its channel 64 blocks (10,240 cycles) ahead of the
  block being swept. That assumes the start path decides the command within
  that time, which no test of the connected design has shown yet.
* The acquisition job queue keeps 16 jobs of about 560 bits in a register
  file that maps to nine 64-word macros, most of whose words are unused.
* The mutant equivalence proofs of ``csl_host_regs`` rest on how the slave and
  the code memory read two flags today (only with their request or done), and
  the FIFO proof covers depths 16, 96 and 192 at reduced widths.
* ``unit/host`` fails its command-image and ``ST_MASK`` checks, and
  ``top/reg_access`` fails its ``ST_MASK`` read-back, because the testbench
  and the model do not yet follow the command struct and the 14-bit mask that
  the loop and sync setup words brought. Both fail the same way on the tree
  before the dump side was added. The host unit's dump-record checks pass.
* ``make lint`` stops on four Verilator warnings: the loop and sync setup
  words of a commit (272 bits) are neither driven by the lifecycle nor read by
  stage 1 yet, as on the tree before the dump side. Both slang runs, the
  header check and the elaboration check pass.
* No top-level test exercises bit sync, secondary sync or alignment yet, and
  the model has no alignment, so those rules are checked only by
  ``unit/sync`` (dump side alone) and ``unit/track`` and ``unit/corr``
  (interval rule and alignment entries) and ``unit/codegen`` (restart of the
  replica's secondary codes).
* The dump's ``sec_index`` is the generator's index at the closing slot. It
  names the epoch that opens at the boundary because the generator runs eight
  chips ahead of the block's first prompt chip. The code generator's checker
  asserts this for codes of 32 chips or more only.
* The bit-sync rule (largest bin against a count and a margin) can declare on
  noise when ``SYNC_TIMEOUT`` is long, because all bins keep growing. With a
  timeout of 700 and a count and margin of 8 and 5, then 4 and 6,
  ``unit/sync`` declared on noise twice in its runs of seeds 1 to 6 (seed 1 at
  1,500 epochs, the others at 3,000), out of about 16 noise channels a run.
* Secondary sync assumes that data symbols start on code edges and last at
  least one code period, and secondary alignment assumes that the pilot and
  data codes start at the same epoch.
* An alignment entry posted before a commit of ``ST_INTERVAL`` can land after
  it and align the channel on the old edge while the dump side searches
  again.
* Posts keep to their target block only while the loop unit takes entries
  within its own budget, because the dump side holds at most eight entries
  ahead of it.
