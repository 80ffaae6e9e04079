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

The model and the harness know which units the design contains
(``kBuiltUnits`` in ``dv/tb/csl_tb.h``, or ``+csl_units=plumbing,sync,...``
on the command line). A unit that is absent answers SLVERR in its register
window and leaves its record fields 0, and the model predicts exactly that.
Behind the dump queue the model runs its own dump-side model and the loop
unit's model on every dump and marker in queue order, and applies their posts
at the target block as the pending update file does.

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
   * - ``sync_bit_ca``, ``sync_bit_flip``
     - C/A with 4-epoch data bits at a random bit phase on the fast code
       clock: bit sync at the true edge, then 4-epoch intervals that open on
       bit edges; the same with a stray sign flip inside one search epoch
   * - ``sync_sec_short``
     - A C/A primary with NH10 on the pilot: secondary sync, then coherent
       10-epoch intervals that open on the code's first bit
   * - ``sync_restart_prn``, ``sync_fail_noise``
     - A restart on another PRN starts from an empty histogram; noise only
       times out on a bit and a secondary search, which keep 1-epoch
       intervals
   * - ``sync_soak``
     - Eight channels with random commits of ``ST_INTERVAL`` and
       ``ST_SYNC``, stops and restarts, and the model's check that every
       interval covers exactly the samples from the previous boundary
   * - ``plumb_staging``, ``plumb_windows``
     - ``ST_LOOP``, ``ST_SYNC`` and ``ST_MASK`` read-back, start and commit
       markers carrying the words, unit windows answering SLVERR while the
       unit is absent, ``CH_LOOP`` reads
   * - ``cond_cw_notch``, ``cond_notch_moving``
     - A CW interferer notched while a channel tracks under it, with the
       power removed by the notches printed, and a notch that follows an
       interferer stepping in frequency
   * - ``cond_pulse_blank``, ``cond_change_midrun``
     - Pulses blanked with a hold-off, counted against the test's own
       reading of the input, and notch and blank settings changed while
       channels run
   * - ``plumb_irq``, ``plumb_reset``
     - ``IRQ_STATUS`` bits 16 to 18 and their enables, ``SYNC_EVENT`` from a
       sync failure, reset during a search and record traffic with accesses
       to the new registers in the first cycle after reset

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
   * - ``sync_sec_l5``
     - L5 with I5 on NH10 and Q5 on NH20 on the fast code clock,
       synchronised on the pilot, then 20-epoch pilot intervals that open on
       the NH20 edge

Invariants and corner cases
---------------------------

.. list-table::
   :header-rows: 1

   * - Rule
     - How it is checked
   * - Each sample enters exactly one integration per channel
     - Every dump's twelve sums are compared bit for bit with the model,
       including dumps split on samples 0, 1 and 15 and the arm epoch. Under
       alignment switches ``sync_soak`` checks in the model that each
       interval integrated exactly the samples since the previous boundary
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
   * - NB-DPD at ``I = Q = 0``, acquisition peak on a Doppler-bin edge
     - Not built; these come with the loop and acquisition units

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
layout are not part of the checks yet. The requirements' jitter, dynamics,
acquisition and discriminator targets need the loop and acquisition units and
are not measured.
