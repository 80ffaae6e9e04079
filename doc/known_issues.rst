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
* The acquisition unit (``csl_acq``) is built but not yet connected in
  ``csl_baseband``, so its register range still answers SLVERR at the top
  level and no top-level test runs it.
* The adaptive notch filters and the pulse blanker are not built. Samples
  pass from DC removal to requantization unchanged, and every blank bit is 0.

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
