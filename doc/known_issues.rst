Known issues
============

Each line is a feature not yet built, a target not yet met or measured, a
failing test, or a weakness found by a test, a probe or by reasoning.

Features not built
------------------

* Discriminators, lock detection and loop filters, including PCPC and NB-DPD,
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
