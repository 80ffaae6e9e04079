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
* The NB-DPD experiment and the comparison of pre- and post-correlator
  compensation are not printed, for the same reason.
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
* The margin of ``sum_rounding_bias`` is thin: the limit of 1 degree lies
  about two standard errors of the mean from zero, so an unbiased design
  still fails a small share of seeds by chance.
* ``TIME_HI`` is never non-zero in simulation, and the L5 and L2C channels of
  ``mixed_96`` correlate against noise only, so their sums are checked bit for
  bit but not for a correlation peak.
* The mutant equivalence proofs of ``csl_host_regs`` rest on how the slave and
  the code memory read two flags today (only with their request or done), and
  the FIFO proof covers depths 16, 96 and 192 at reduced widths.
