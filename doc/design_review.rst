Design review
=============

The plan was reviewed before design work by reading it against the
requirements and working concrete cases through it. Each row below is a case
that broke the plan, the fix that went into the architecture and the
specification, and the test or run that covers it. Tests are top-level tests
from ``dv/tests/tests.txt`` unless they name a unit (``unit/...``). A part
marked "not built" has its rule in the specification and its case in the test
plan, and is covered when the unit lands.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A channel restarted on another PRN and Doppler inherits the previous
       run's loop, histogram and alignment state, and after reset the same
       stores hold random data
     - high
     - Lifecycle state and a 2-bit generation in reset flops; a start writes
       the whole context and sends a start marker through the dump queue;
       updates and status with another generation are discarded
     - ``restart_other_prn``, ``random_ram_start``, ``stop_start``; the
       dump side's histogram by ``sync_restart_prn``; the loop side by
       ``loop_restart`` and ``unit/loop`` (``restart``)
   * - DR-2
     - Status and PCPC phase seen by a measurement depend on how far the loop
       units have got through a burst of dumps
     - high
     - Status and residual travel in the pending update and take effect at
       block ``b + 128``; the residual is a phase and a rate evaluated at the
       strobe sample, and its whole cycles are added to ``CARR_CYCLES`` so
       the measured phase stays continuous over a residual wrap
     - ``unit/loop`` (``pcpc_wrap``); the update file's target-block rule and
       the residual's cycles in ``unit/track``
   * - DR-3
     - The thesis's beginning-phase correction gives a frequency estimate off
       by hundreds of hertz when ``f T`` is not whole, because our NCO is
       continuous
     - high
     - The beginning-phase term is zero; only the FLL's own step inside an
       interval is corrected
     - ``unit/loop`` (``pcpc_fraction``: 1,250.5 Hz against an NCO at
       1,250.0 Hz with FLL steps inside intervals)
   * - DR-4
     - A start merged after its block never applies or applies late, a start
       to a running channel lands mid-interval, and a stop merged with a
       start loses one of them
     - high
     - Lifecycle states with the acceptance table of the interface
       specification, refusals with status, counter and sticky error
     - ``start_timing``, ``stop_start``, ``abort_cases``; a handover to a
       busy channel and a late handover in ``unit/acq``
   * - DR-5
     - A commit that races the multi-cycle apply is lost or applied twice
     - medium
     - The apply reads and clears the entry in one cycle of the slot after
       the boundary; a later commit stays pending
     - ``commit_race`` (commit in every cycle from 4 before to 4 after the
       apply read), ``unit/track``
   * - DR-6
     - Acquisition handover positions need a reduction modulo the code length
     - high
     - Start block ``B = B0 + N P`` and a position needing one conditional
       add or subtract of ``L``
     - ``unit/acq`` handover cases, start commands compared with the model
       (no top-level handover test yet)
   * - DR-7
     - Two adaptive notches need 16 multiplies per sample against 10 cycles
     - high
     - One multiplier per notch
     - ``unit/front`` (notch outputs bit for bit, product sequence assertion)
   * - DR-8
     - 24-bit accumulators overflow after about 8 ms of a clean full-scale
       signal
     - medium
     - Segment sums shifted by 0 to 2 bits by interval length, with
       round half to even; accumulators saturate and flag
     - ``accum_no_saturation``, ``accum_saturation_flag`` (``make
       test-long``), ``unit/corr``
   * - DR-9
     - Snapshot capture takes longer than the whole search budget
     - medium
     - The budget counts from the first snapshot read; capture and search
       cycles are reported apart
     - ``unit/acq`` budget run on a stored snapshot (``make test-long``)
   * - DR-10
     - A burst of 96 dumps with a slow bus drops records
     - medium
     - 64-byte records, a 96-record FIFO, a stated lossless bound, counted
       drops and sequence gaps
     - ``mixed_96``, ``axi_lossless``, ``axi_long_stall``
   * - DR-11
     - A mode or coefficient change is applied to the old interval's dump
     - high
     - Setup version in every dump; coefficients double-buffered in the loop
       unit
     - setup version in dump records by ``commit_race``; the loop side by
       ``loop_partial_commit``, ``loop_pcpc_short`` and ``unit/loop``
       (``partial_commit``; ``mode_switch`` fails, see the known issues)
   * - DR-12
     - An AXI error or reset with bursts outstanding corrupts the ring or
       leaves a transaction unanswered
     - high
     - Freeze at the first error, absorb responses, count drops, latch the
       address; disable quiesces; the reset covers both ends of each link
     - ``axi_errors``, ``ring_disable``, ``reset_traffic``, ``unit/host``
   * - DR-13
     - A compare written during a sweep reaches only some channels
     - medium
     - Compares are latched before slot 0; a compare for a started sweep is
       refused
     - ``compare_sweep``, ``unit/front``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A host frequency commit is overwritten 127 blocks later by the loop
       update computed from the dump before it
     - high
     - An update whose setup version differs from the channel's drops the
       frequency that the applied commit wrote
     - rule in the update file, ``unit/track``; with the loops closed by
       ``loop_commit_race``
   * - R2-2
     - A partial commit switches the loops to a coefficient buffer with stale
       or unwritten fields
     - high
     - Each apply builds the new buffer as a full copy of the active one with
       the written fields replaced
     - ``loop_partial_commit``
   * - R2-3
     - Rounding every segment sum half up biases the carrier phase of 20 ms
       integrations by several degrees
     - medium
     - Round half to even in the specification, the RTL and the model
     - ``sum_rounding_bias`` (``make test-long``), ``unit/corr``
   * - R2-4
     - Acquisition without the BOC subcarrier finds E1 signals only on a side
       peak half a chip off
     - high
     - BOC(1,1) jobs search subcarrier half-chips at two samples per
       half-chip
     - ``unit/acq`` BOC(1,1) case, peak within a quarter chip of the delay
   * - R2-5
     - The PCPC step correction adds about twice the phase that the sum saw
     - medium
     - Add the mean extra phase ``step x M^2 / (2N)``
     - ``unit/loop`` (``pcpc_fraction``, ``pcpc_compare``, design and model
       bit for bit)
   * - R2-6
     - A channel armed for a far block, or waiting with rate 0, can be neither
       stopped nor restarted without a block reset
     - high
     - An abort command, accepted in every state but stopped
     - ``abort_cases``, ``abort_running_rate0``, ``random_soak``
