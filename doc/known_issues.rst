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

* Phase jitter, dynamics and discriminator targets need the loop units.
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
* The acquisition target runs are long, because a 10 ms capture takes 3.84
  million cycles in real time. The 20 seeded trials at 35 dB-Hz and the full
  plus or minus 5 kHz search budget run only in ``make test-long``
  (``dv/tests/units_long.txt``). ``make test`` runs ``unit/acq`` with one
  trial and no budget run.
* The acquisition detection target is missed. In 20 seeded trials at
  35 dB-Hz, 1 ms coherent and 10 noncoherent over plus or minus 1 kHz, the
  design located the signal within half a chip and one bin in 13 (target
  18), and detected it there with ``THR`` 3.0 in 10, against 11.9 expected
  from the search's statistics. Every result matched the model bit for bit,
  so the shortfall lies in the specified search (2-bit snapshot, half-chip
  grid, 500 Hz bins), not in its implementation. This run
  (``acq +targets +trials=20`` in ``make test-long``) fails and stays in.
* The acquisition handover has no top-level test yet: capture, search and
  handover into a channel that then tracks, a handover to a busy channel,
  and code SRAM contention of tracking, acquisition and host together are
  checked only at the unit level against a responder.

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
* On the acquisition model alone, 20 seeded C/A trials at 35 dB-Hz with
  1 ms coherent, 10 noncoherent and five 500 Hz bins locate the signal in 16
  and detect it there in 13 with ``THR`` 3.0 (``unit/acqmodel +trials=20``
  in ``make test-long``), below the target of 18. The 2-bit snapshot, the
  half-chip grid and the Doppler bin loss leave little margin at this C/N0,
  so the design as specified may miss the target.
* ``pd.py`` leaves the quantization and resampler losses out of its
  detection probability, so the expected detections it prints are an upper
  estimate.
* The acquisition specification does not pin the cycle in which a handover
  reads ``cur``, so ``unit/acq`` accepts any block index sent in the 2,000
  cycles before the start command. A start block that is one period off for
  that reason would not be caught.
* The margin of ``sum_rounding_bias`` is thin: the limit of 1 degree lies
  about two standard errors of the mean from zero, so an unbiased design
  still fails a small share of seeds by chance.
* ``TIME_HI`` is never non-zero in simulation, and the L5 and L2C channels of
  ``mixed_96`` correlate against noise only, so their sums are checked bit for
  bit but not for a correlation peak.
* The mutant equivalence proofs of ``csl_host_regs`` rest on how the slave and
  the code memory read two flags today (only with their request or done), and
  the FIFO proof covers depths 16, 96 and 192 at reduced widths.
