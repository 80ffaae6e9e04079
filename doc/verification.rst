Verification
============

The block is verified against one transaction-level reference model, written
in C++ from the interface specification and the fixed-point definitions
without reading the RTL. Where the model and the RTL disagree, the
specification decides which one is fixed. Expected values come from the model,
from the signal generator's known parameters, or from an independent
computation inside a unit test, never from the design.

Testbench
---------

The top-level testbench is a C++ harness (``dv/tb``) around the Verilated
``csl_baseband``, built with the simulator. It holds:

* a front-end driver that feeds 4-bit samples from the signal generator with
  a chosen valid spacing (ten cycles or more, or closer to provoke protocol
  errors);
* an AXI4-Lite master driver that records, for every access, the cycle in
  which it takes effect and converts it to a model position (samples
  accepted, the latest sweep started and the slots of it already read);
* an AXI4 slave memory with random and long backpressure on AW, W and B, a
  chosen response latency, and SLVERR or DECERR on chosen bursts;
* ring readers that follow the pointer rules, move ``RD_PTR`` and compare
  every record byte for byte with the model's record of the same sequence
  number, allowing gaps only as counted by ``DROP_COUNT``;
* a cycle watchdog per test.

The reference model (``dv/model``) takes the accepted samples and the host
accesses in order and produces the dump and measurement records, register
read values and bus responses. It marks which bits of each read it predicts,
because ring pointers and bus-related status depend on bus timing. The signal
generator (``dv/siggen``) makes samples with known code delay, code and
carrier Doppler, Doppler rate, phase, data bits, secondary codes, C/N0 and
4-bit quantization. Its code library gives the staging register values and
the chip sequences of GPS C/A, L5 I5 and Q5, L2C CM and CL, and BOC(1,1)
memory codes, built from the LFSR definitions of :doc:`numerics`.

Assertions sit in bound checker modules (``rtl/chk``) on the top-level ports
(both AXI interfaces, reset behaviour), the schedule and banks, the lifecycle,
the NCO and code generator, the correlator and dump queue, the measurement
buffer, the FIFOs and the front end. They are on in every test.

Unit tests
----------

The harder units have their own testbench, each with its own reference
written in the test from the specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Scope
   * - ``unit/common``
     - RAM wrappers at sizes that map to flops and to each macro tiling, FIFO
   * - ``unit/front``
     - Conditioning bit for bit, servo, statistics, block timing, protocol
       errors, PPS and strobe compares at the sweep boundary
   * - ``unit/nco``
     - Carrier and code NCOs, epochs on every sample and on the block boundary
       after a rate change, strobe values
   * - ``unit/codegen``
     - NCO, code generator and code SRAM: C/A, L5, L2C with short cycles,
       memory codes, secondary codes, BOC, every offset
   * - ``unit/corr``
     - Wipe-off, correlation, segment split, rounding ties, saturation,
       intervals, arm and stop, dump queue and measurement buffer
   * - ``unit/track``
     - Schedule and bank parity, lifecycle, commands at the cycle boundaries,
       commit against apply, update merge rules, context read-back
   * - ``unit/host``
     - Registers, SLVERR cases, command pulses, record bytes, ring writer
       under backpressure and bus errors, interrupts
   * - ``unit/model``
     - Self-tests of the model and the code library against published code
       chips and direct evaluation
   * - ``unit/acq``
     - Acquisition unit against ``csl::AcqModel``: register window, job
       queue, abort and reset, every result field and the handover command
       bit for bit, the 35 dB-Hz detection target and the search budget
   * - ``unit/acqmodel``
     - Self-tests of ``csl::AcqModel`` against the specification's handover
       example, the code library and the generator's known delay and Doppler

Acquisition unit test
~~~~~~~~~~~~~~~~~~~~~

``unit/acq`` drives ``csl_acq`` alone, the way the host and the front end
would. A small wrapper (``csl_acq_unit_tb.sv``) puts the structs on flat
ports. The harness feeds conditioned samples from the signal generator, one
every ten cycles, as 256 times the 4-bit value (DC removal off), and sends
the block index after the sixteenth sample of each block. Sample counts start
200,000 below 2^32, so snapshot starts cross into the upper word. The harness
answers the code SRAM port from its own copy of the memory after 1 to 3
cycles (1 to 120 for the BOC job, as behind tracking and host, and 30 and
200 in the reset and abort cases), and the start command port after five
cycles with the result the case chooses.
Window requests are one cycle long with an idle cycle after each done, and
every read is compared with the model under its read mask.

When a job posts its result, the harness reads ``S0`` from
``RES_SNAP_START``, checks that it lies between the push and the job's cycle
limit, runs the model's search on the same samples and code memory, and then
compares every result register. A handover command is compared field by
field, the whole setup image included. The current block ``cur`` is not
pinned to a cycle by the specification, so the harness tries the block
indices it sent in the 2,000 cycles before the command rose and takes the
one whose start block matches. Expected peak positions come from the
generator's delay and Doppler, never from the design.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - Registers
     - Reset values, read-back with undefined bits 0, errors for writes to
       read-only registers and for offset 0x0CC, a read and a write in the
       first cycle after reset
   * - Bin edge and handover
     - A 45 dB-Hz C/A signal at 1,250 Hz, on the edge of the 1,000 and
       1,500 Hz bins, with 5% of the samples blanked and a requantizer
       threshold that some snapshot sums meet exactly. The peak must be in
       one of the two bins and within half a chip of the delay. Jobs on the
       same snapshot hand over to a responder that accepts, answers busy,
       late or bad field, with a period that puts the position out of range,
       and without a detection
   * - Queue and abort
     - One running job and 16 queued, the 17th refused as full, an abort in
       mid-search that posts no result, a multiplexed code refused, an
       abort during a capture that empties the snapshot, and a search of the
       empty snapshot that neither detects nor hands over
   * - Abort during a fill
     - An abort while a code SRAM read is held for 200 cycles, and a push
       meanwhile refused as aborting
   * - BOC(1,1)
     - A 1,023-chip BOC(1,1) memory code, data and pilot packed, searched in
       quarter chips. The peak must lie within a quarter chip of the true
       delay, that is on the main peak
   * - L5 Q5
     - A 10,230-chip code from the LFSRs with the XA short cycle, 40 passes
       a bin, found within half a chip
   * - Reset in mid-job
     - The block reset with a code SRAM read open, and again while a start
       command is held. No request, command or result follows, and the
       window answers in the first cycle after reset
   * - Detection trials
     - C/A at 35 dB-Hz, 1 ms coherent and 10 noncoherent, five 500 Hz bins
       over plus or minus 1 kHz, ``THR`` of 768 (3.0). A trial is located when the
       strongest cell is within half a chip and one bin of the truth. The
       target is 18 of 20. ``pd.py`` prints the expected detections beside
       the measured ones
   * - Search budget
     - All 21 bins of plus or minus 5 kHz on a stored 10 ms C/A snapshot.
       ``RES_SEARCH_CYCLES`` must stay under 1.9 million

``pd.py`` treats the true cell's noncoherent power, in units of the noise
variance per component, as noncentral chi-square with 20 degrees of freedom
and noncentrality ``2 x 10 x (C/N0) x 1 ms``, reduced by the loss of the
nearest cell (code offset from the half-chip grid and the Doppler sinc). The
detection probability is the chance that it passes ``THR / 256`` times the
noise mean of 20. It leaves out the 4-bit and 2-bit quantization and the
boxcar resampler, so it is an upper estimate.

A capture takes real time (10 ms of signal is 3.84 million cycles), so
``make test`` runs the unit test with one trial and no budget run. ``make
test-long`` runs the 20 trials and the budget run from
``dv/tests/units_long.txt``, and 20 trials of the model alone in
``unit/acqmodel``.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``reg_reset_values``, ``reg_access``, ``reg_handshakes``
     - Reset values, every access type, every SLVERR case, handshakes,
       an access in the first cycle after reset
   * - ``time_latch``, ``ic_stats``
     - Sample-count latch, conditioning statistics
   * - ``ca_dump``
     - One C/A channel from samples to ring records, bit for bit
   * - ``start_timing``, ``stop_start``, ``abort_cases``
     - Start naming a past, the current and the next block, stop then start,
       abort of an armed and a waiting channel
   * - ``commit_race``
     - Carrier frequency commit in every cycle from 4 before to 4 after the
       channel's apply read
   * - ``epoch_edges``, ``data_flip``
     - Epochs on the first and last sample of a block, a data bit flip in
       mid-interval
   * - ``strobe_modes``, ``compare_sweep``, ``meas_ring``
     - One-shot, periodic and PPS strobes, a strobe on an epoch sample,
       compares written at every cycle offset of a block, measurement ring
   * - ``mixed_96``
     - 96 channels: C/A, L5 with NH10 and NH20, L2C multiplexed, BOC(1,1)
       memory code, 1-bit and 2-bit channels
   * - ``ring_full_wrap``, ``axi_lossless``, ``axi_long_stall``
     - Ring full and wrap, backpressure below the lossless bound (no loss)
       and above it (counted drops, no corruption)
   * - ``axi_errors``, ``ring_disable``, ``reset_traffic``
     - SLVERR and DECERR among eight outstanding bursts, disable and
       re-enable under traffic, reset in mid-burst
   * - ``status_timing``
     - ``CH_STATUS`` read at every offset around the slot read and the
       writeback of a channel that starts running and one that stops
   * - ``error_after_enable``
     - A bus error right after a ring is enabled
   * - ``mux_foreign_mask``, ``commit_empty_mask``, ``ctx_unstarted``
     - A multiplexed start with a mask on the other stream (refused), a
       commit naming no field, a snapshot of a channel never started
   * - ``random_soak``
     - Random starts, commits, stops, aborts and strobes on all channels
       with random legal and illegal fields
   * - ``restart_other_prn``, ``abort_running_rate0``, ``random_ram_start``
     - Restart on another signal within 128 blocks of the last dump, abort
       of a stuck running channel, records independent of the RAM contents
       at start

The tests that integrate 20 ms at the top level take about ten minutes each
in the simulator, so they run in ``make test-long`` (``dv/tests/tests_long.txt``)
rather than in CI:

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``sum_rounding_bias``
     - 96 channels at 45 dB-Hz over one 20 ms interval: every dump bit for
       bit, and the mean carrier phase error of the prompt sums within
       1 degree. The test also prints what rounding half up would have
       given, without a pass mark
   * - ``accum_no_saturation``, ``accum_saturation_flag``
     - A noiseless full-scale signal over 20 ms: no saturation with the
       2-bit pre-shift, and clipped sums with the flag set without it

Invariants and corner cases
---------------------------

.. list-table::
   :header-rows: 1

   * - Rule
     - How it is checked
   * - Each sample enters exactly one integration per channel
     - Every dump's twelve sums are compared bit for bit with the model,
       including dumps split on samples 0, 1 and 15 and the arm epoch
   * - NCO phase after ``n`` samples is exact across updates
     - Start phases in dump records and measurement records compared with
       the model's 72-bit evaluation across frequency commits
   * - Each dump reaches the ring exactly once, in channel order
     - Ring sequence numbers without gaps below the lossless bound, the
       record comparison by sequence number, and the dump queue order
       assertion
   * - Epoch on the first or last sample of a block
     - ``epoch_edges``, ``unit/nco``, ``unit/corr``
   * - Strobe on an epoch sample
     - ``strobe_modes``, ``unit/nco``
   * - Host frequency write in the cycle of the channel's apply
     - ``commit_race``
   * - Data bit flip in mid-interval
     - ``data_flip``
   * - NB-DPD at ``I = Q = 0``
     - Not built; this comes with the loop units
   * - Acquisition peak on a Doppler-bin edge
     - ``unit/acq``, bin edge case

Every test starts from random RAM contents (``+csl_ram_seed``).

Mutants
-------

``scripts/mutants.py`` draws one-line RTL faults with ``shuf`` from the
units' source lines, half of them in control logic, and picks each fault from
a fixed list of operators. The table ``dv/mutants/table.tsv`` holds the old
text, the new text and the test meant to catch it. These faults are
deliberate test bugs: each is applied to a copy of the tree and run against
its test, never switched into the product. ``make mutants`` runs the rows of
the units listed in ``dv/mutants/ci_units.txt``. A mutant that survives its
test and is listed in ``dv/mutants/equivalent.txt`` gets a SymbiYosys proof
(``dv/mutants/equiv``): a miter of the original and the mutated module from
one shared reset, proved by k-induction. It counts as equivalent only when the
proof passes.

Not yet run
-----------

Line and branch coverage, formal proofs, synthesis of the full design and
layout are not part of the checks yet. The requirements' jitter, dynamics
and discriminator targets need the loop units and are not measured. The
acquisition targets are measured at the unit level only, in ``make
test-long``.
