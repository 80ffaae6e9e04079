Known issues
============

Each line is a feature not yet built, a target not yet met or measured, a
failing test, or a weakness found by a test, a probe or by reasoning.

Features not built
------------------

* Discriminators, lock detection and loop filters, including PCPC and NB-DPD,
  are not built. Channels run open loop on the frequencies the host commits,
  and the loop fields of dump and measurement records are 0.
* Bit synchronization, secondary-code synchronization and interval alignment
  to bit or secondary epochs are not built. The ``align`` field is stored, and
  intervals count code epochs from the arm epoch.
* Acquisition, its job queue and handover are not built. Its register range
  answers SLVERR.
* The adaptive notch filters and the pulse blanker are not built. Samples
  pass from DC removal to requantization unchanged, and every blank bit is 0.

Targets not measured
--------------------

* ``unit/loop`` needs the loop unit's RTL (``rtl/loop``). Until that is
  merged the test does not build, so it is listed in
  ``dv/tests/known_failures.txt``. Against the loop RTL two tests fail,
  ``pcpc_wrap`` and ``mode_switch``, on the residual wraps below, with the
  design and the model in agreement.
* The CI run of ``unit/loop`` measures ``jitter`` over 500 epochs and
  ``dynamics`` over 300. The requirements' 2,000 epochs run in ``make test-long``
  (``+long``), about 80 s each.

* The acquisition target needs the acquisition unit. The phase jitter and
  dynamics targets are measured on the loop unit alone (``unit/loop``), not
  yet over 50 ms at the top level.
* The comparison of pre- and post-correlator compensation is printed by
  ``unit/loop`` (``pcpc_compare``), not at the top level.
* Line and branch coverage, formal proofs of the protocols and layout are not
  part of the checks yet.
* Timing is known only from synthesis (``make synth``). Its estimate of the
  layout meets 2,604 ps with 40 ps to spare, but static timing of the
  unbuffered netlist misses by 148 ps, from ``m_axi_bvalid`` into the dump
  ring's room flag, and by 78 ps in the 40-bit cycle-count add of the NCO
  stage. Hold is not timed, and the RAM macros have typical-corner timing
  only.
* The three top-level tests that integrate 20 ms take about ten minutes each
  in the simulator and run only in ``make test-long``, not in CI. The
  saturation and rounding rules they exercise are also covered in CI by
  ``unit/corr``.

Weaknesses
----------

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
* The margin of ``sum_rounding_bias`` is thin: the limit of 1 degree lies
  about two standard errors of the mean from zero, so an unbiased design
  still fails a small share of seeds by chance.
* The channel model's 1 ms prompt sums show about 1.7 dB less C/N0 than the
  nominal C/N0 less the closed-form 2-bit and replica losses (41.7 to
  42.6 dB-Hz against 43.6 at 45 dB-Hz). With only noise the sums' variance is
  about 1.5 times that of independent samples, while the generator's own
  samples are white. The jitter bound uses the nominal figure, so
  ``jitter`` has little margin, and the test prints the sigma at the C/N0
  measured from the sums beside it.
* The ``poles`` tolerance (5% of the step) and the ``pcpc_fraction``
  tolerance (1 Hz) are the tests' own, because the requirements give no
  figure. ``pcpc_fraction`` first had 0.1 Hz, which a second seed missed
  (-0.383 Hz), because the PCPC FLL leaves about 3 Hz RMS on the NCO word. The third-order design of the loop specification has a slow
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
* The mutant equivalence proofs of ``csl_host_regs`` rest on how the slave and
  the code memory read two flags today (only with their request or done), and
  the FIFO proof covers depths 16, 96 and 192 at reduced widths.
