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
   * - ``unit/loopmodel``
     - Self-tests of the loop unit model: discriminator corners and random
       sums against double precision, marker packing, one filter step worked
       by hand, C/N0 of synthetic sums against the value they were made with
   * - ``unit/loop``
     - The loop unit in a closed loop with the channel model, below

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

Loop unit
---------

``unit/loop`` runs ``csl_loop`` inside a closed loop. The channel model
(``csl::Model``) correlates signal-generator samples for one or more
channels, and each block's dump-queue entries (start markers, apply markers
and dumps, in channel order) go both to the design and to
``csl::LoopModel``. The dump and sync fields passed on to the host, the loop
result and every posted update are compared bit for bit, and
``loop_host_event`` is counted against the model's flags. The design's own
updates are then merged into the channel model at their target block with
the rules of the pending update file, so the signal is tracked by the RTL.
The front block input is pulsed with the block of each batch of entries, or
every 160 cycles in the burst test. The front end runs with DC removal and
the servo off (threshold 0xC0), so its quantization loss has a closed form.

``bounds.py`` designs the PLL gains with the recipe of the loop
specification and gives the poles and the noise bandwidth of its
closed-loop transfer function, including the update delay of each run. The
thermal-noise bound is ``sigma^2 = B_n / (C/N0) (1 + 1 / (2 T C/N0))`` with
C/N0 lowered by the 2-bit quantization and 4-bit replica losses of the run.
The test calls the script at run time and reads its printed values.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Test
     - What it shows
     - Limit
   * - ``jitter``
     - Static C/A signal at 45 dB-Hz with data bits, third-order Costas PLL at
       10 Hz, 1 ms
     - RMS within 1.2 times the thermal sigma, mean under 1 degree
   * - ``dynamics``
     - 40 dB-Hz through a 100 Hz/s Doppler ramp, 15 Hz third-order PLL
     - No cycle slip (error below a quarter cycle)
   * - ``poles``
     - A 0.05-cycle phase step at 60 dB-Hz against the step response of the
       transfer function
     - RMS difference below 5% of the step (a test tolerance)
   * - ``pcpc_compare``
     - Normal PLL and PCPC on the same 1,250.5 Hz signal
     - None, printed only
   * - ``data_flip``
     - 5 ms intervals with a data bit flip inside them
     - No slip
   * - ``freq_commit``
     - A 1 Hz host frequency commit: the ``freq_committed`` dump reloads the
       filter and the update of the dump before it is held off (R2-1)
     - Bit for bit, the stale frequency held off, no slip
   * - ``partial_commit``
     - A commit of ``ST_LOOP1`` only through an apply marker (R2-2)
     - Bit for bit, no slip
   * - ``restart``
     - A dump for a channel never started, then stop and restart on another
       PRN and Doppler, from random RAM contents (DR-1), with the host ready
       in about half the cycles
     - Bit for bit, locked within 0.5 Hz
   * - ``pcpc_ramp``
     - PCPC at 20 ms through 100 Hz/s
     - No slip (error below half a cycle)
   * - ``pcpc_wrap``
     - PCPC with the NCO held 2.3 Hz off, so the residual wraps through
       several cycle steps (DR-2)
     - Measured phase (NCO plus residual) continuous within a quarter cycle
   * - ``pcpc_fraction``
     - PCPC at 1,250.5 Hz from an NCO at 1,250.0 Hz, FLL steps inside the
       intervals (DR-3)
     - NCO frequency within 1 Hz over 100 epochs (a test tolerance)
   * - ``mode_switch``
     - PCPC on, PCPC off, then 2-bit to 1-bit input on a locked channel at
       1 ms, through apply markers (DR-11)
     - Bit for bit, measured phase within a quarter cycle
   * - ``burst96``
     - 96 channels closing in one block, four times, blocks pulsed every
       160 cycles
     - Bit for bit, no ``loop_host_late``, each burst within 128 blocks
   * - ``window``
     - Reads and writes of the loop register range
     - Every access answered with an error

``make test UNITS=loop`` runs short variants: 500 epochs for ``jitter``, 300
for ``dynamics``, and shorter runs of the PCPC tests. ``make test-long`` runs
the same binary with ``+long``, which gives the requirements' 2,000 epochs.
A single test runs with ``+test=name``, another noise seed with ``+seed=n``.

The figures below were measured on the loop unit's RTL before it was wired
into the top level, with the default seeds. The jitter limit is 1.2 times
the thermal sigma of 1.227 degrees (B_n 10.23 Hz, 43.58 dB-Hz after the
quantization losses), that is 1.472 degrees.

.. list-table::
   :header-rows: 1
   :widths: 18 34 34 14

   * - Test
     - ``make test UNITS=loop``
     - ``make test-long``
     - Result
   * - ``jitter``
     - 500 epochs: RMS 1.203, mean -0.384 degrees
     - 2,000 epochs: RMS 1.152, mean -0.148 degrees
     - met
   * - ``dynamics``
     - 300 epochs: largest error 53.0 degrees
     - 2,000 epochs: largest error 53.0, RMS 12.4 degrees
     - met
   * - ``poles``
     - RMS difference 1.15% of the step
     -
     - met
   * - ``burst96``
     - Longest burst 10,528 cycles of 20,480, no late update
     -
     - met
   * - ``pcpc_compare``
     - 150 epochs: normal PLL RMS 1.23, PCPC 3.78 degrees
     - 2,000 epochs: normal PLL RMS 1.13, PCPC 4.19 degrees
     - bit for bit, no pass mark
   * - ``pcpc_fraction``
     - NCO frequency error +0.041 Hz
     -
     - met (-0.383 Hz with ``+seed=5``)
   * - ``pcpc_ramp``
     - 40 intervals: largest error 41.0 degrees (unwrapped)
     - 500 intervals: largest error 41.0 degrees
     - met, bit for bit
   * - ``pcpc_wrap``
     - Measured phase 315 degrees off in the interval closing at epoch 869
     - The same
     - fails (DR-2)
   * - ``mode_switch``
     - Measured phase 341 degrees off from the PCPC entry on
     -
     - fails (DR-11)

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
     - ``unit/loopmodel`` checks the model's corner outputs; the design's
       corner sweep is in the discriminator unit's own test
   * - Acquisition peak on a Doppler-bin edge
     - Not built; this comes with the acquisition unit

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
layout are not part of the checks yet. The acquisition target needs the
acquisition unit and is not measured. The jitter and dynamics targets are
measured on the loop unit alone (``unit/loop``), not yet over 50 ms at the
top level.
