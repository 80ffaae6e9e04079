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
* Bit synchronization, secondary-code synchronization and interval alignment
  to bit or secondary epochs are not built. The ``align`` field is stored, and
  intervals count code epochs from the arm epoch.
* Acquisition, its job queue and handover are not built. The tracking path's
  handover command and code-memory ports are tied off at the top level, and
  its register window answers SLVERR.
* The adaptive notch filters and the pulse blanker are not built. Samples
  pass from DC removal to requantization unchanged, and every blank bit is 0.
  Their register window answers SLVERR, as do the windows of the dump side and
  the loop unit.

Targets not measured
--------------------

* Phase jitter, dynamics, acquisition and discriminator targets need the
  loop and acquisition units.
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

Failing tests
-------------

* ``reg_access`` fails at the top level because the reference model does not
  yet know the new bits: it reads ``IRQ_ENABLE`` bits 18:16 and ``ST_MASK``
  bits 13:5 as 0, where the design keeps what was written. It is listed in
  ``dv/tests/known_failures.txt`` until the model follows the register
  tables.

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
* The margin of ``sum_rounding_bias`` is thin: the limit of 1 degree lies
  about two standard errors of the mean from zero, so an unbiased design
  still fails a small share of seeds by chance.
* ``TIME_HI`` is never non-zero in simulation, and the L5 and L2C channels of
  ``mixed_96`` correlate against noise only, so their sums are checked bit for
  bit but not for a correlation peak.
* The mutant equivalence proofs of ``csl_host_regs`` rest on how the slave and
  the code memory read two flags today (only with their request or done), and
  the FIFO proof covers depths 16, 96 and 192 at reduced widths.
