Known issues
============

Each line is a feature not yet built, a target missed or not measured, a
failing test, or a weakness found by a test, a probe or by reasoning.

Features not built or not run
-----------------------------

* The test plan has no cover point of its own for the shape taps (a
  ``PARTIAL`` record, a pair dropped whole, a shape burst failing), so
  version 1.1 is not released. ``make test-long`` has been repeated on the
  RTL with the taps and the fixes only for ``shape_20ms`` and
  ``loop_lock_loss``. Its other figures are those of the 1.0 release, or of
  commit ``cc12dd6`` for the shape runs and the multipath target.
* ``csl_track`` is not laid out whole on its own. Its parts are laid out
  alone, and its wiring lies inside the layout of ``csl_baseband`` whole,
  which ``make pnr`` runs whole.
* The routed netlist of ``csl_baseband`` whole is proved equal to its RTL
  without eqcheck's control rule, so glitches on its clock and asynchronous
  clears are not looked for there. The rule cannot pair the reset
  synchronizer's output flop, which drives every asynchronous clear. Every
  unit and part laid out alone is proved with the rule on.
* ``csl_acq`` and ``csl_acq_corr`` are laid out with 64 of their 512
  correlators (``HYPS``). At that size the control and feed still count
  passes of 512 hypotheses, so the reduced unit is not a working search and
  is never simulated. Its layout is proved equal to its own RTL at that size.
  ``csl_acq_power`` is also laid out alone at full size.
* A unit laid out alone times its ports against delays counted from the
  clock arrival at one of its own flops: the 30% budget for max delays, and
  +18 ps at the inputs and -18 ps at the outputs for min delays. This holds
  between units only while a neighbour's flop has the same clock insertion
  delay within the 18 ps allowed for skew. The layout of ``csl_baseband``
  whole times the paths between its units on one clock tree, where the
  skew came to 84.8 ps at WC, but the block's own ports in the receiver
  chip rest on the same assumption.
* Layout has no DRC or LVS beyond the router's own check, because the
  platform has no sign-off deck for ASAP7, and the RAM and register-file
  cells are empty in the merged GDS. At the fast corner, hold does not cover
  paths through the A pin of the XOR2 and XNOR2 cells, whose fast library has
  no such timing arc, and the macros have typical-corner timing only.
* Gate-level simulation (``make gate``) covers the synthesized netlist, not
  the routed ones. Its two register tests run in two states. Only the reset
  check runs in four states, with idle inputs.
* The 50 ms window of ``loop_jitter`` (``make test-long``) is short against
  the loop's correlation time of about 25 ms, so the top-level jitter figure
  carries a large sampling error: the run gave an RMS of 0.499 degree, less
  than half the thermal sigma of 1.144 degree. Built with two threads it
  takes about an hour and a half.

Targets missed or not measured
------------------------------

* Acquisition detection misses its target after three attempts. In 20 seeded
  trials at 35 dB-Hz, 1 ms coherent and 10 noncoherent over plus or minus
  1 kHz (``unit/acq +targets +trials=20``, ``make test-long``), fed as a
  user's front end delivers the samples (mid-rise converter, DC removal on),
  the design located the signal within half a chip and one bin in 17 (target
  18) and detected it there in 15, every result bit for bit with the model.
  ``pd.py`` expects 11.7 detections for those trials, so the 15 detections
  are a lucky draw rather than a gain. The same trials with mid-tread input
  and DC removal off located 13. The model alone, with mid-tread input,
  locates 159 of 200 trials (79.5%, ``unit/acqmodel +trials=200``, ``make
  test-long``), which expects about 16 of 20 located, and an ideal
  floating-point search of the same grid on the same signal generator
  locates 81.5%, so the expected value for 20 trials is 16.3 located. A seeded run of 20 trials locates 18 or more with a
  binomial chance of 0.19 at 79.5% and 0.26 at 81.5%, so about one time in
  five or four. The grid itself (half-chip hypotheses, 500 Hz bins) is what
  limits it. The losses
  left from the resampler to the noncoherent sum are 0.051 dB for the 4-bit
  requantizer (0.001 dB over its 0.05 dB aim) and 0.037 dB for the carrier
  table. Combining the two code cells around a peak gave no gain in the model
  study, so it was not built.
* The phase jitter and dynamics targets are met on the loop unit
  (``unit/loop``, ``make test-long``). The 50 ms top-level measurement is
  above.

Failing tests
-------------

In ``make test``, ``shape_queue_drop`` fails because no dump is dropped at
the dump queue (see Verification below), and ``unit/track`` covers that
rule instead. In ``make test-long``, ``unit/acq +targets +trials=20`` fails
on its missed target (above). Both are listed in
``dv/tests/known_failures.txt``.

Weaknesses
----------

Tracking path and host
~~~~~~~~~~~~~~~~~~~~~~

* Static timing of the full design misses by 51.9 ps at the slow corner
  (``make synth`` on the RTL of commit ``a6f22de``: 714,867 cells, 190,994
  registers, estimate of the layout met by 3 ps), at 46 endpoints of
  acquisition's peak list that ``csl_acq`` alone meets by 258.1 ps. The
  estimate decides synthesis, and the full design's layout meets setup at
  both corners, but an edit anywhere moves untouched paths by up to about
  150 ps (see ``tools/README.rst``), so a path that passes by less than that
  can fail after an unrelated change. The RTL of the 1.0 release met by
  132.0 ps, and builds of the full design since then gave from -178.3 ps
  (the build for layout, which keeps two unread macros) to +100.8 ps.
  ``csl_track`` alone shows
  -59.0 ps static, on paths from its own command port under the full port
  budget, which the full design does not see, and at two registers inside
  the command checks (-36.2 ps) that meet inside the full design. Hold is
  timed only in the layouts.
* The dump rate check counts dumps only. Markers have places of their own
  in the queue but take the loop unit's time, so a commit round on many
  channels that close in one block at the shortest intervals can make the
  loop unit fall behind, and dumps are then dropped and reported (the limit
  the interface specification states for firmware). ``queue_drop`` (``make
  test-long``) commits at every interval on 94 channels and dropped no dump,
  but only at the loop unit's measured pace (see the ``queue_drop_markers``
  line below). In the specification's own example, 96 channels committing at
  2,176 samples leave 36 dumps without a place at the worst case.
* Armed channels hold their marker reservations until the slot of their
  block ``B``, which has no bound. With 95 channels armed for far-off
  blocks, every apply of the one running channel waits while a single
  marker of its own is queued, and host starts answer ``BUSY``. The count
  is not readable by firmware, and ``BUSY`` does not say which of its
  causes refused the start.
* The marker reservations at their limit (applies held, a host start busy,
  an acquisition start waiting), a dropped ``LAST`` dump and a drop in the
  cycle of a ``QUEUE_DROP`` clear are reached only by ``unit/track`` and
  ``unit/host``, by no top-level test.
* The acquisition's command is decided at the soonest in its third cycle
  presented, so that its image checks have two stages. The command checks
  write a command's new channel values two cycles after its decision, from
  a register of the decided command, so an acquisition command waits while
  a write to its channel is pending. That is the two cycles after an
  accepted start, or after an accepted commit naming ``ST_INTERVAL``,
  ``ST_CODE_RATE`` or ``ST_SYNC``, on its channel (interface specification,
  Meeting points). Two host commands are never decided in adjacent cycles.
  ``csl_lifecycle_chk`` asserts this (``host_commands_apart``) in simulation
  only, and it rests on the AXI-Lite slave's own timing.
* The apply hold at 95 reservations puts the same cycle's start decision in
  front of the slot read's apply.
* The scheduler keeps 13 equal copies of the sweep channel register, one for
  each group of readers, with an attribute that keeps synthesis from merging
  them. ``csl_track_chk`` asserts that the copies agree. The word file's
  write mask is held the same way, as 68 register copies in
  ``csl_slot_prep``, each driving eight macro pins and loaded in every cycle,
  and ``csl_track_chk`` asserts that they agree
  (``write_mask_copies_agree``).

* A commit of ``ST_SYNC`` or ``ST_INTERVAL`` returns an aligned channel to
  1-epoch intervals, and the loop keeps the gains of its setup. Firmware must
  commit gains fit for 1-epoch intervals in the same commit (review R3-5).
  No second gain set for unaligned dumps is built. ``loop_realign`` (``make
  test-long``) runs that sequence with 2-epoch intervals, not with the
  20-epoch intervals at which a third-order PLL goes unstable.
* A commit of ``ST_SYNC`` or ``ST_INTERVAL`` decided between an aligned
  boundary and its apply read is applied there and ends the interval that
  opened at that boundary after one epoch, with ``ALIGNED`` clear. A run of
  ``loop_realign`` met this on two channels, with the design and the model
  in agreement, but no test checks it on purpose.
* The command checks read the host's staged image from three cycles before
  the command is valid, over three stages. ``csl_lifecycle_chk`` asserts that
  the image is stable from then on, and it holds in every test, but it rests
  on the host register block's write timing.
* ``queue_drop_markers`` shows no dump lost behind a commit round of 48
  channels only at the loop unit's measured pace of about 110 cycles an
  entry. At the worst case of 208 cycles an entry, rounds of 96 dumps and 48
  markers would fall behind (review R5-1), and no test runs the loop unit at
  its worst case.
* The model leaves out the marker reservations, so a test in which an apply
  is held, a host start is refused at 96 reservations or an acquisition start
  waits would disagree with it. ``queue_drop`` commits on 94 channels from
  100 blocks after their start, when the start markers have been taken, to
  stay clear of them.
* The simulator's speed is set by the size of the simulated design, about
  500,000 instructions a cycle almost independent of activity, so a test
  with few channels running takes nearly as long a cycle as a busy one, and
  fewer registers in ``csl_track`` do not speed it up.
* L5 and L2C codes are checked by structure (period, balance, multiplexing,
  short cycles) and against textbook shift registers, not against published
  first chips. C/A is checked against the published first chips of all 32
  PRNs.
* ``csl_rf_1r1w`` returns the old word on a read and write of one address in
  one cycle, and the masked register file of the pending commits relies on
  the macro's bit mask. Both rest on our simulation models, because the macro
  views state neither.
* Sample counts beyond 2^32 are covered by small proofs of the counter and
  compare arithmetic in the front end (``make formal``), not by simulation.
  ``TIME_HI`` is never non-zero in simulation.
* The PPS compare's ``on_pps`` field is tied to 0 in the host and never
  read by the time base, because ``csl_compare_t`` is shared with the
  strobe compare. A struct of its own would change the port widths of six
  modules.
* A periodic PPS armed with ``PPS_PERIOD`` 0 is accepted. It pulses once,
  then its compare stays on the sample already passed, so no further pulse
  comes until the 64-bit sample count wraps while ``PPS_CTRL.ARM`` still reads
  1. The strobe refuses a period below 16, and the PPS has no such rule.
  ``compare_rewrite`` writes a period of 0 only while the PPS is armed, where
  the arm keeps the period it took.
* ``irq`` is a flop output one cycle behind ``IRQ_STATUS`` and ``IRQ_ENABLE``,
  which ``csl_host_irq_chk`` asserts in simulation. The glitch this rules out
  lies inside a cycle, so no simulation shows it: an enable write or a W1C
  landing on the edge that sets another bit passes on the old combinational
  output too. Only the netlist check of ``make gate``, which finds a flop
  behind the ``irq`` port through at most one buffer or inverter, sees the
  cause, and ``make gate`` is not part of CI.
* A PPS period below 16 samples with ``ON_PPS`` set is ruled out for firmware
  by the interface specification but not refused by the design, which then
  gives a strobe at the first PPS of a block only. This is not tested.
* A dump ring left disabled while channels run drops every dump and keeps
  ``ERR_STATUS.DUMP_DROP``, and so ``IRQ_STATUS.ERROR``, set.
* The context word is 869 bits, so each context bank takes four 64x256
  macros.
* An acquisition start waits until the bank of its channel is free, which
  during the overlap of reads and writebacks in a sweep is not before the
  sweep ends. A handover decided there can turn late when its block is the
  next one.
* The split of the host register block was checked by the host unit test and
  the top-level tests, not by an equivalence check.
* ``ring_disable`` checks that a ring geometry write is refused only while
  ``BUSY`` reads 1, so a change of bus timing could skip that check without
  failing.
* The margin of ``sum_rounding_bias`` is thin: its one seed gave a mean of
  -0.082 degree with a standard error of 0.253 degree, so the limit of
  1 degree lies 3.6 standard errors away and an unbiased design can still
  fail a rare seed by chance.
* The L5 and L2C channels of ``mixed_96`` correlate against noise only, so
  their sums are checked bit for bit but not for a correlation peak.
* The ``ALIGNED`` record flag is checked against the model at the top level
  only where a test aligns a channel. No top-level test drops a dump, so a
  set ``GAP`` flag is checked only in the unit tests (``unit/host`` with
  random bits).
* A measurement is issued in the cycle after its valid is seen, so the
  measurement ring takes at most one record every two cycles. A burst takes
  eight cycles, so this rate is never reached.

Dump side
~~~~~~~~~

* The alignment timing and the one-bit alignment version assume that every
  epoch of an aligned channel lasts at least 2,064 samples, which the field
  rule of starts and commits keeps at the loop clamp's highest rate. The
  rule is tested at its edges in ``unit/track`` and at the top level by
  ``epoch_bound_refused``, and ``sync_clamp_bit`` runs bit alignment on a
  774-chip code whose loop sits at the clamp, where an epoch lasts
  2,064.0000013 samples.
* At 30 dB-Hz and the reset settings, bit sync declares on a wrong edge in
  about 0.025% of searches (model study, ``unit/sync +study=20000``), so
  about one ``unit/sync`` seed in 100 sees one such channel.
* A secondary search on a followed code whose length the other code's does
  not divide (the data code of L5, E5a or B2a) is refused with
  ``BAD_FIELD``, so those data codes must be searched on the pilot. The
  refusal is tested in ``unit/track`` and at the top level by
  ``use_data_refused``.
* Secondary sync needs one more hit in a row for each doubling of the code
  periods seen, so a weak signal takes longer the later in the search it
  appears. At 30 dB-Hz NH20 declares within 2,000 epochs in only 32% of
  searches with ``SEC_ERRORS`` 1 and needs 3, but ``SEC_ERRORS`` is shared by
  every channel and 3 gives NH10 searches on noise an estimated 0.3 chance of
  a false declaration (``unit/sync +secondary_study``). A per-channel
  allowance would need a register change.
* The noise figure of the secondary rule takes windows as independent, and
  no run resolves rates near 10^-7. ``unit/sync`` saw no declaration in 640
  NH10 noise searches to a time-out of 65,535.
* The rule that ``2 SEC_ERRORS + 1`` stays below every secondary code length
  searched is left to firmware. With ``K <= 2 SEC_ERRORS + 1`` every window is
  a hit, and a short code (two or five chips) cannot reach the noise figure at
  any setting.
* No test runs ``SEC_HITS`` 0, or a secondary code whose length changes
  within a search.
* A sync dump after a gap restarts the search, so a channel that had
  declared sync but whose post was lost reads ``bit_sync`` and ``sec_sync``
  clear until the new search ends. Markers have places of their own in the
  dump queue, so no top-level test drops a dump and this is checked only in
  ``unit/sync``. ``queue_drop_sync`` (``make test-long``) allows drops but
  does not require them.
* Secondary sync assumes that data symbols start on code edges, and
  secondary alignment assumes that the pilot and data codes start at the
  same epoch.
* Posts reach the tracking path before their target block only while the loop
  unit takes entries within its budget, because the dump side holds at most
  eight entries ahead of it.
* The dump side's info FIFO carries ``sync_event`` and ``align``,
  which only ``csl_sync_chk`` and the ``unit/sync`` bench read. They are
  kept for those checks, at the cost of the FIFO's width.

Loop unit
~~~~~~~~~

* A gap dump publishes its PCPC residual with a rate of 0, because the
  interval length before it is unknown, so THETA misses one OMEGA.
  ``gap_pcpc`` shows no slip with two drops at 45 dB-Hz.
* An interval change in PCPC mode keeps ``OMEGA`` and ``G``, which are per
  interval. ``loop_interval_change``, ``loop_pcpc_shorten`` and
  ``loop_pcpc_lengthen`` change the length in PCPC from four epochs to two,
  two to one and one to five on the fast code clock (71 us epochs), with the
  PCPC gains for the new length in the same commit, and the measured phase
  stays within 0.05 cycle. No change is tested at 1 ms epochs or without new
  gains.
* In ``make coverage`` the cover point of a frequency commit decided at its
  channel's apply is hit once, by ``commit_race``. ``loop_commit_at_apply``
  (``make test-long``) lands twelve such commits on purpose, but it is not in
  the coverage run.
* At a PCPC exit the residual rate is not handed to the NCO; the PLL pulls it
  in.
* With ``KFA`` at 0 the PCPC FLL is of first order, and its NCO lags a
  100 Hz/s ramp at 20 ms intervals by about 8 Hz, which the residual loop
  carries. No ``KFA`` gain tried on the loop unit kept the phase error as
  low, so its tests run with ``KFA`` at 0. ``loop_pcpc_ramp`` (``make
  test-long``) runs PCPC through the ramp at 20 ms with a rate term of a
  sixteenth of the error and passed, but its PCPC phase error reached
  0.132 cycle in mid-ramp.
* In PCPC mode the loop's own carrier step is corrected only in the interval
  in which it lands. It leaves ``STEP x D^2 / (2N)`` in the next interval's H1
  difference (0.3% of the corrected term at 1 ms), and the H3/H4 residual loop
  sees each step as a disturbance.
* The PCPC residual rate uses a 16-bit reciprocal of the interval length, so
  the rate is low by the reciprocal's floor. At 20 ms (768,000 samples)
  ``RECIP`` is 2,796 for 2,796.2, so the rate is low by 7.2e-5 of itself,
  and over the valid range the floor costs less than ``1/RECIP``, at most
  4.9e-4 near 2^20 samples (figures from the formula in the loop unit's
  description, not from a run).
* The C/N0 window wipes data with the sign of each prompt's own I, which
  biases the estimate upward on weak signals.
* The tolerances of ``poles`` (5% of the step) and ``pcpc_fraction`` (1 Hz)
  are the tests' own, because the requirements give none.
* ``unit/loop`` fills the dumps' NCO words, interval length, input mode and
  marker fields from the channel model's context, because the channel model
  makes no markers of the loop bench's own setup.
* The closed-loop top-level tests in CI run on a fast code clock (71 us
  epochs), so their loops are wide (500 Hz PLL, 200 Hz DLL) and code aiding
  is off. Narrow loops at 1 ms and longer are run at the top level only in
  ``make test-long``.
* The rotated prompt is exact only to about 5 parts per million of its
  magnitude, because the rotation can leave up to 0.02 LSB of angle and the
  gain constant has 16 bits. The angle outputs do not depend on it.
* At -20 dB SNR on 1-bit input, NB-DPD reads about 21 degrees for a true
  17 degrees in the printed experiment, because noise turns the 1-bit
  correlation shapes into sines.
* The discriminator datapath has no output backpressure, and a stalled host
  ready stalls the loop unit after its update is posted.
* The state word holds the code rate reference ``R_REF``, whose bits take
  one 128x64 RAM macro more than the word would need without it.
* The discriminator request tag travels through the loop's discriminator
  pending FIFO to ``disc_core_tag`` and is read only by the ``unit/loopdisc``
  bench, the formal cut and the ``request_held`` assertion. It is kept for
  those checks, although the datapath does not need it.

Acquisition
~~~~~~~~~~~

* The peaks come from a ranked list of eight cells that drops the
  neighbours of stronger cells. A peak can still read a weaker cell, or 0,
  when a strong cell removes more kept neighbours than the four spare places
  cover after a distinct cell fell off the list. ``unit/acq`` feeds the
  review's six cells to the design's peak list, which reports all four
  distinct peaks, and no case of the remaining loss has been found.
* A job that reuses a snapshot is searched at the capture's rate when its own
  rate lies within about 15 ppm of it, so at that limit the code drifts by a
  quarter chip over a 16 ms C/A snapshot.
* ``unit/acq`` runs no detection trial in its default run. The 18-of-20
  target is checked over 20 trials by ``acq +targets +trials=20`` (``make
  test-long``).
* Mutant ``m39`` is found by its line hint, and the nearest copy of its text
  is the per-cycle default of ``ctrl_post_start`` by two lines. More lines
  above it in ``csl_acq_ctrl.sv`` would move it to the reset value.
* A handover refused as late is reached only in ``unit/acq``, because at the
  top level the start is decided long before its block.
* The top-level tests find the handover's block index by searching for the
  one that reproduces the design's start block, so a design that used a wrong
  but recent index would pass them.
* The acquisition checker does not assert that window requests are a cycle
  apart, because the unit takes a request in every cycle and ``unit/acq``
  sends two pushes in consecutive cycles. ``csl_host_win_chk`` still asserts
  that the host starts a window request only while none is outstanding, but
  no assertion checks the idle cycle that the host leaves between them.
* Acquisition searches only unmultiplexed codes and applies no secondary
  code, so an L2C search is refused and coherent lengths past one secondary
  chip lose correlation at its sign changes.
* The job queue keeps 16 jobs of about 560 bits in nine 64-word macros.

Shape taps
~~~~~~~~~~

* The shape FIFO is a ``csl_fifo``, whose ``pop_valid`` drops for one cycle
  after pops in two consecutive cycles while entries remain in its RAM. A
  builder that took two flagged dumps in adjacent cycles would then find the
  FIFO empty and drop a good pair with ``SHAPE_PAIR``. This cannot happen
  today, because the loop unit hands on at most one entry every three
  cycles. The ``shape_pair`` proof assumes that pace, and
  ``csl_shape_fifo_chk`` flags a pop that breaks it in simulation.
* The commit file's register file for the tap setup takes the input mode's
  copy of the sweep channel register, which also drives the input mode's
  file, so that copy drives one more macro's pins.
* A tap at +48 reads chips of the next code epoch 1.5 chips ahead of the
  prompt. If a secondary-code alignment restarted the secondary index at
  that epoch after those window chips were finished, the tap's replica
  could take the old secondary bit. No test places an alignment there, and
  the case has not been worked through against ``doc/sync.rst``.
* ``csl_writer_order_chk`` bounds each write response by the interface's
  10,400 cycles, so the tests whose slave answers later (``axi_long_stall``
  and the long ``shape_bound_past``) run without its progress check.
* No top-level test has a ``GAP`` dump with the taps on, because no command
  sequence makes the dump queue drop (see ``shape_queue_drop``). ``GAP``
  with taps is checked in the model's self-tests and in ``unit/track``.
* ``shape_codes`` shortens the L2C epoch to 2,046 chips so that it closes
  inside a CI test. The full-length L2C code with taps runs only in the long
  ``shape_20ms`` (``make test-long``).
* The multipath target was run once, with one noise draw per case. The
  closest case is a 0.25 chip reflection at 180 degrees, whose fitted delay
  is 0.018 chip off against the limit of 0.05. At 180 degrees the phase lock
  flag was set in only 386 (0.25 chip) and 596 (0.5 chip) of the 600 fitted
  intervals, because the reflection cancels part of the prompt.
* ``PARTIAL`` is cleared when an interval opens. Whether a block with the
  taps off also clears it cannot be seen in any record, so the model and the
  RTL may differ there without a test noticing.

Input conditioning
~~~~~~~~~~~~~~~~~~

* The DC estimate is subtracted on the half-LSB grid, so an offset is
  removed only to within a quarter of an input LSB, and the threshold servo
  dithers across a converter level from window to window (``unit/front``:
  occupancy 473 to 897 for a target of 676). The input chain's loss with the
  servo on is 0.81 dB against 0.83 dB computed (``unit/model``).
* The notches and the blanker are checked bit for bit in ``unit/front`` and
  at the top level. With two tones in 4-bit input, notch 2 settled about
  0.005 cycle per sample from its tone, so the unit test bounds its estimate
  at 0.01 cycle per sample only. ``unit/front`` drives notch 1's estimate
  into its upper limit, but no test reaches the lower limit, and notch 2
  never saturates.
* The notch prediction is ready nine cycles after a sample's accept, and
  the threshold servo's step lands nine cycles after the accept of a
  window's last sample, so the ten-cycle sample spacing has one cycle to
  spare and a longer pipeline would need both moved.
* ``REFUSE_COUNT`` and ``IC_BLANK_COUNT`` move one cycle after their event,
  and two cycles after a refused PPS or strobe arm.
* ``cond_cw_notch`` shows that the channel keeps its correlation peak (prompt
  over very early at least 2.0 dB, against 2.5 dB at most for its spacing)
  with one seed and 0.3 dB of margin. It does not show that the notch is
  needed, because the satellite would likely show without the notch too.

Verification
~~~~~~~~~~~~

* The formal proofs cut what they do not need. The loop unit's progress bound
  of 16 cycles is proved with its datapath replaced by stand-ins that answer
  within 3 cycles, so its true bound adds the datapath's latency. That
  latency is bounded only in simulation, by ``csl_loop_chk``, which asserts
  that every record is ready within 207 cycles of its intake
  (``within_budget``). The loop's order proof (``loop_order``) checks only
  that a non-zero result holds at least the taken sync flags, because the
  stand-ins give free flags, so a result with flags that were not taken, or
  a result wrongly left at zero, is not caught there. No proof covers the
  RAM and register-file wrappers or the macro models. ``csl_fifo`` is proved
  at depths 2, 4 and 5, and at depth 96 only for the sequence-number bits of
  the ring writer's record FIFO (``ring_seq``).
* The AXI writer's progress bound is proved only for a slave that takes AW
  and W within 2 cycles and answers within 4 (bound 108 cycles). At the
  interface's own bounds the same formula gives 96,426 cycles, which
  ``csl_writer_order_chk`` asserts in simulation only, and only until the
  testbench's slave first passes a bound. Which tests keep the bounds for
  their whole run was not measured.
* The sequence proof restarts numbering at the ring controller's fresh start,
  which it reads from the controller, so when a fresh start happens is not
  proved.
* ``ring_seq``, ``axi_writer_progress``, ``commit_file`` and
  ``update_file`` bind to internals of the ring writer's FIFO and ring
  controllers, the AXI writer and the register-file stand-ins, so a change
  there needs the harness changed with it.
* The mutant proofs of ``csl_host_regs`` rest on how the slave and the code
  memory read two flags today (only with their request or done), the FIFO
  proof covers depths 16, 96 and 192 at reduced widths, and the proof of
  ``m31`` cuts the multiplier's partial products, assuming that equal
  operands give equal products.
* Mutant ``m60`` is waived rather than proved. It changes only the tap
  replica of a slot with the taps off, which the writeback discards, but its
  miter proofs on ``csl_corr_integ`` and ``csl_corr_taps`` did not finish
  within the 300 s proof time-out, by k-induction or by PDR.
* Gate-level simulation and layout are outside CI.
* ``make ci`` runs the tests once, in the coverage build of Verilator, so
  the simulator of ``make test`` runs in CI only for the mutants. A test
  that passes in the coverage build and fails in the simulator shows only
  in a run of ``make test``, which CI does not make. The concurrent
  assertions of the formal properties likewise run in CI in the coverage
  build, and in the simulator only in ``make test`` and the mutants' tests.
  In ``make test`` and ``make coverage`` on 2026-12-21, on the RTL of commit
  ``b5fce97``, every unit and top-level test printed the same output in both
  builds, run times aside.
* Twenty of the longest top-level runs are in ``make test-long`` rather
  than in CI, to keep ``make ci`` within its time on two cores. The
  secondary sync of ``sync_sec_short`` and the 96 mixed signals of
  ``mixed_96`` are reached by no CI test.
* The model does not predict queue drops or the holding of applies at the
  marker reservation limit, so ``QUEUE_DROP_COUNT``, ``QUEUE_DROP_CHAN`` and
  ``ERR_STATUS.QUEUE_DROP`` are left out of its read predictions and the
  tests check them directly. The drop tests run their stimulus twice from
  reset and give the model the drops that the first run found, so that the
  second run is compared bit for bit. This relies on the design dropping the
  same dumps in both runs, which the tests check by the drop count. The
  model's own self-tests of the NCO and epoch rules on short codes switch its
  dump rate check off.
* ``shape_queue_drop`` cannot drop a dump, so the rule that a flagged dump
  dropped at the dump queue takes its shape record and no sequence number is
  not shown at the top level. A dump waits behind at most 95 dumps, one from
  each other channel, and at most 96 markers, which the reservations cap. At
  the loop unit's measured pace of about 110 cycles an entry those 191
  entries clear in 21,010 cycles, within the 21,760 cycles of the shortest
  interval, so no dump ever finds 96 waiting. A drop needs more than 113
  cycles an entry, which no command sets. The test's stimulus (96 channels
  closing in one block at the rate bound, 96 commits at every interval)
  gave 1,152 dumps and a ``QUEUE_DROP_COUNT`` of 0. ``unit/track`` drops 188
  flagged dumps at the full queue and checks that none of them pushes a
  shape entry.
* The signal generator quantizes mid-tread by default, with a level at
  zero, which keeps the stimulus of the tests written for it. ``unit/acqmodel``
  uses it, so the model's 159 of 200 located trials are for mid-tread input.
* The harness hands a register read to the model at cycle ``a + 2``, the
  point of a command, while a read outside the channel registers returns the
  state of cycle ``a + 1`` (interface specification, Block schedule). A read
  of a register that changes in cycle ``a + 2`` (``TIME_LO``, the front-end
  statistics, ``IRQ_STATUS``) can therefore be predicted a cycle late. No
  test has failed from it. ``irq_registered`` places its own reads by the
  ``a + 1`` rule and checks ``IRQ_STATUS`` without the model. The model
  shows ``IRQ_STATUS.PPS`` to a read accepted two cycles before the PPS
  sample's accept or later, three cycles sooner than the design.
* Some code is repeated rather than shared, so a fix in one copy must be
  made in the other: the saturation of ``csl_ic_notch`` at two widths, the
  carrier quadrant rotation in ``csl_acq_feed`` and ``csl_corr_wipe``, the
  two-entry head buffer in ``csl_fifo`` and ``csl_meas_buffer``, the macro
  tiling in ``csl_sram_1p`` and ``csl_rf_1r1w_mask``, and
  ``csl_corr_integ``'s own started-state test.
* Generic outputs that an instance does not need (a FIFO's count and full)
  are left open or unread where the FIFO is instantiated, because
  ``csl_fifo`` keeps one port list for all its uses.
