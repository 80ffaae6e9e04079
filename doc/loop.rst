Loop unit
=========

The loop unit (``csl_loop``) closes the carrier and code loops of every
channel in hardware. It sits in the dump chain after the dump side and takes
every dump and marker exactly once, in queue order. For each dump it asks the
discriminators for the phase, frequency and code errors, runs the channel's
loop filters and lock detectors, posts one update into the pending update
file and fills the loop fields of the dump record. Everything below is
defined against dumps and sample counts, never against clock cycles, so the
reference model can match the unit bit for bit.

We process one dump at a time. The PCPC step terms are worked out while the
discriminators run, and the lock detector runs beside the loop filters, so a
dump fits the budget of 96 dumps in 128 blocks. A burst in which every
channel closes in the same block needs at most 208 cycles an entry, markers
included, so the checker asserts that every record is ready within 207
cycles of its intake (the next intake can follow one cycle after the record
is taken).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``sync_loop_valid``, ``loop_sync_ready``
     - in, out
     - 1, 1
     - Dump or marker from the dump side, taken when both are high. Ready
       is low during reset and in the first cycle after it
   * - ``sync_loop_dump``, ``sync_loop_info``
     - in
     - ``csl_dump_t``, ``csl_sync_info_t``
     - The dump and the dump side's sync state, of which only the three
       sync flags are used here
   * - ``loop_host_valid``, ``host_loop_ready``
     - out, in
     - 1, 1
     - The dump or marker passed on, held until taken
   * - ``loop_host_dump``, ``loop_host_res``
     - out
     - ``csl_dump_t``, ``csl_loop_res_t``
     - The dump as taken in and the loop result, whose flags carry the sync
       flags
   * - ``loop_track_update_valid``
     - out
     - 1
     - One-cycle post into the pending update file
   * - ``loop_track_update_channel``, ``loop_track_update``
     - out
     - 7, ``csl_update_t``
     - Channel and update
   * - ``front_loop_block_valid``, ``front_loop_block_index``
     - in
     - 1, 60
     - Block handed to tracking
   * - ``host_loop_win_valid``, ``host_loop_win_req``
     - in
     - 1, ``csl_win_req_t``
     - Register window request (0x0340 to 0x037F)
   * - ``loop_host_win_done``, ``loop_host_win_rsp``
     - out
     - 1, ``csl_win_rsp_t``
     - Answer in the cycle after the request, always an error
   * - ``loop_host_event``
     - out
     - 1
     - Pulse with a post that reports lock loss, a phase jump or a half cycle
   * - ``loop_host_late``
     - out
     - 1
     - Pulse for an update not posted because its target block was reached

Notation
--------

The rules of :doc:`numerics` hold here too. ``>>>`` is an arithmetic shift
right (floor), ``s32(x)`` is ``x mod 2^32`` read as two's complement, and
``sat(x, lo, hi)`` clamps ``x`` to ``[lo, hi]``. Intermediate values are exact
integers unless a width is named, in which case the value wraps modulo that
width. A coefficient word ``c`` of 16 bits has a mantissa ``m = c[9:0]``
(unsigned) and a shift ``s = c[15:10]``. Applied to a 16-bit signed error
``e`` it gives the 64-bit term

.. code-block:: none

   T(e, c) = (e * m) << s          (64-bit two's complement, wraps)

The product ``e * m`` fits 26 bits, so with ``s`` at 38 or below the term
never wraps. Firmware keeps to that.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Unit
   * - Phase error ``e_p`` (``phase_err``)
     - 16, signed
     - 2^-16 cycle
   * - Frequency error ``e_f`` (``freq_err``)
     - 16, signed
     - 2^-16 cycle per interval
   * - Code error ``e_c`` (``code_err``)
     - 16, signed
     - 2^-15 of the normalized early-minus-late power
   * - Carrier NCO word ``F``
     - 32, signed
     - 2^-32 cycle per sample
   * - Code NCO word ``R``
     - 32, unsigned
     - 2^-32 chip per sample
   * - Filter integrators ``V``, ``A``, ``VC``
     - 64, signed
     - 2^-64 cycle (or chip) per sample
   * - C/N0
     - 16, unsigned
     - 2^-8 dB-Hz (8.8)

Channel state
-------------

Each channel has a valid bit and a 2-bit generation in reset flops, and the
rest of its state in one word of a single-port SRAM. Nothing in the SRAM is
trusted after reset. A start marker sets the valid bit, takes the marker's
generation and writes the whole word. A dump is processed only when the
channel is valid and the dump's generation equals the stored one. Any other
dump posts nothing, leaves the state alone and reports zeros in its record.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``V``
     - 64
     - Carrier frequency integrator
   * - ``A``
     - 64
     - Carrier rate integrator (third order only)
   * - ``VC``
     - 64
     - Code rate integrator
   * - ``F_REF``
     - 32
     - Carrier word at the last code reload, for aiding
   * - ``R_REF``
     - 32
     - Code rate of the start marker or of the latest apply marker that
       names the code rate, for the rate clamp
   * - ``PREV_I``, ``PREV_Q``, ``PREV_VALID``
     - 32, 32, 1
     - Previous selected prompt after rotation, for the FLL
   * - ``E_PREV``
     - 16
     - Previous phase error
   * - ``PLI``, ``LOCKED``
     - 16, 1
     - Phase lock indicator and lock state
   * - ``SLIPS``
     - 4
     - Slip count, wraps
   * - ``CN0``, ``CN0_VALID``
     - 16, 1
     - Last C/N0 estimate and whether a window has completed
   * - ``WIN_COUNT``
     - 9
     - Dumps in the open C/N0 window
   * - ``SUM_I``, ``SUM_Q``
     - 32, 32
     - Narrowband amplitude sums
   * - ``SUM_P``
     - 40
     - Wideband power sum
   * - ``EPOCHS``, ``ONE_BIT``
     - 5, 1
     - ``interval_epochs`` and ``one_bit`` of the last dump
   * - ``PCPC_ON``
     - 1
     - The last dump ran in PCPC mode
   * - ``THETA``, ``OMEGA``, ``G``
     - 32 each
     - PCPC residual phase, residual phase per interval, H2 output
   * - ``RAW_PREV``, ``RAW_VALID``
     - 32, 1
     - PCPC raw phase of the previous dump
   * - ``STEP``, ``STEP_VALID``
     - 32, 1
     - Carrier step posted by the previous dump
   * - ``BOUND_PREV``, ``BOUND_VALID``
     - 64, 1
     - Boundary of the previous dump
   * - ``RES_PHASE``, ``RES_RATE``, ``RES_TARGET``, ``RES_VALID``
     - 32, 32, 60, 1
     - Residual published by the previous update and its target block

Loop setup
----------

The eight loop setup words (``ST_LOOP[0]`` to ``ST_LOOP[7]``, fields in
:doc:`interface`) are kept per channel in two buffers, one for each setup
version. A dump is processed with the buffer named by its own setup version,
so the dump that closed the old interval still uses the old setup and the
first dump of the new interval the new one.

A start marker writes the marker's loop setup into buffer 0. An apply marker
writes its loop setup into the buffer of its own setup version, which is the
new version. The marker carries the full setup after the commit, so that
buffer becomes a complete copy of the active setup with the written words
replaced. Markers are processed in queue order, so every later dump finds its
buffer filled.

A channel whose eight words are all 0 runs with its loops open, because
``CARR_EN`` and ``CODE_EN`` are then clear. Its updates carry status only, so
the frequencies that the host commits stay in effect.

Markers
-------

A start marker resets the channel's state as follows and passes on to the
host with a zero loop result. It posts nothing.

.. code-block:: none

   V = F << 32,  A = 0,  VC = R << 32,  F_REF = F,  R_REF = R   (F, R: the marker's carr_freq, code_rate)
   PREV_VALID = 0,  E_PREV = 0,  PLI = 0x7FFF,  LOCKED = 0,  SLIPS = 0
   CN0 = 0,  CN0_VALID = 0,  WIN_COUNT = 0,  SUM_I = SUM_Q = SUM_P = 0
   EPOCHS = interval_epochs,  ONE_BIT = one_bit        (the marker's)
   PCPC_ON = PCPC of buffer 0,  THETA = OMEGA = G = 0
   RAW_VALID = STEP_VALID = BOUND_VALID = RES_VALID = 0

An apply marker fills its buffer. When its mask has bit 3 (interval) or bit 4
(input mode) set, it also restarts the lock windows (below). When its mask
has bit 1 (code rate) set, it sets ``R_REF`` to the marker's ``code_rate``,
which is exactly the committed rate. An apply marker
whose generation does not match the channel changes nothing. Markers go to
the host with a zero loop result.

Window restart
~~~~~~~~~~~~~~

A restart sets ``CN0 = 0``, ``CN0_VALID = 0``, ``WIN_COUNT = 0``, the three
sums to 0, ``PLI = 0x7FFF``, ``LOCKED = 0`` and ``PREV_VALID = 0`` (the FLL
history belongs to the old interval length). It happens at an apply marker
with mask bit 3 or 4, and at a dump whose ``interval_epochs`` or ``one_bit``
differs from ``EPOCHS`` or ``ONE_BIT``. The dump case restarts before the dump
is used and then stores the dump's values.

Per-dump steps
--------------

For a dump whose generation matches, with ``e = setup buffer[setup_version]``:

1. Restart the windows if the interval length or input mode changed, and
   drop the history of a dump with its gap flag set (below).
2. Decide the carrier mode. ``pcpc = e.PCPC``. The dump is a PCPC entry when
   ``pcpc`` is set and ``PCPC_ON`` is clear, and a PCPC exit when ``pcpc`` is
   clear and ``PCPC_ON`` is set.
3. Ask the discriminators. The request carries the six sums, ``PREV_I``,
   ``PREV_Q``, ``PREV_VALID``, ``rotate``, and ``CARR_DISC``, ``CARR_DATA``,
   ``FLL_DATA`` and ``DLL_WIDE`` from the setup. ``rotate`` is ``THETA`` for a
   PCPC dump that is not an entry and for a PCPC exit, and 0 otherwise.
4. Run the carrier loop (normal or PCPC) and the code loop.
5. Update C/N0, the lock indicator and the slip flags.
6. Post the update (not for a dump marked last) and hand the dump with its
   loop result to the host.
7. Store ``PREV_I = prompt_i``, ``PREV_Q = prompt_q``, ``PREV_VALID = 1``,
   ``E_PREV = e_p``, ``BOUND_PREV = boundary``, ``BOUND_VALID = 1``,
   ``PCPC_ON = pcpc``, ``STEP = s32(F_new - F)`` with ``STEP_VALID`` set when
   a carrier frequency was posted, and the values that the steps changed.

A last dump runs every step and stores its state, but posts nothing.

Dumps after a drop
~~~~~~~~~~~~~~~~~~

When the dump queue is full, a dump is dropped whole and the next dump of
that channel arrives with ``gap`` set. The loop unit never sees the dropped
interval, so every difference it would take against the previous dump spans
two intervals. Before a gap dump is used we clear the flags of that history:

.. code-block:: none

   PREV_VALID = 0,  RAW_VALID = 0,  STEP_VALID = 0,  BOUND_VALID = 0

The dump then runs the usual steps, and they give:

* no FLL term in normal mode (``e_f = 0``), while the PLL runs on the gap
  dump's own ``e_p``,
* no H1 difference in PCPC mode, so ``G`` keeps its value, the step
  correction is 0 and the residual is published with ``rate = 0`` because
  ``N`` is unknown,
* no phase jump flag, because ``E_PREV`` belongs to the interval before the
  drop.

The code loop, C/N0 and the lock indicator run as usual. At the end of the
gap dump the history is stored from it as after any other dump, so the next
dump uses it normally. ``THETA`` misses the advance of the dropped interval
(one ``OMEGA``), which the residual loop takes as an ordinary error. Note that
the cycle count of the residual still continues, because ``x`` is extrapolated
over the whole distance to the previous publication.

For example, with 1 ms intervals a dump dropped at boundary ``b`` means the
dump at ``b + 38,400`` is the gap dump. Its update posts the PLL frequency
from its own phase error alone, and the FLL resumes with the following dump.

Carrier loop
------------

The carrier loop is an FLL-assisted PLL. ``e_p`` is the discriminator's
``phase_err``. ``e_f`` is its ``freq_err`` when ``FLL_EN`` is set, and 0
otherwise (the discriminator gives 0 without a previous prompt). The gains
``KP``, ``KF``, ``KA``, ``KFF`` and ``KFA`` are coefficient words.

.. code-block:: none

   third order (THIRD = 1):
     A = A + T(e_p, KA) + T(e_f, KFA)
     V = V + A + T(e_p, KF) + T(e_f, KFF)
   second order (THIRD = 0):
     A = 0
     V = V + T(e_p, KF) + T(e_f, KFF)
   F_new = (V + T(e_p, KP) + 2^31) >> 32          (bits 63:32 of the 64-bit sum)

All sums wrap at 64 bits. ``F_new`` is posted when ``CARR_EN`` is set.

With ``CARR_EN`` clear, or for a dump with ``freq_committed`` set, the filter
is not run: ``V = F << 32`` and ``A = 0`` with ``F`` the dump's ``carr_freq``,
no carrier frequency is posted, and ``F_new = F`` for aiding. A
``freq_committed`` dump also sets ``F_REF = F`` and ``VC = R << 32``, so a
host write of either word restarts both loops from the committed words.

Code loop
~~~~~~~~~

The code loop is a carrier-aided DLL. With ``KDP`` and ``KDI`` coefficient
words and ``RATIO`` the 24-bit aiding ratio (2^-28 chip per cycle):

.. code-block:: none

   VC    = VC + T(e_c, KDI)
   aid   = AID_EN ? (RATIO * s32(F_new - F_REF)) >>> 28 : 0
   R_max = min(R_REF + (R_REF >> 4), 0x60000000)
   R_new = sat(((VC + T(e_c, KDP) + 2^31) >>> 32) + aid, 0, R_max)

``VC`` wraps at 64 bits, and the shift of ``VC + T`` keeps its sign, so
``R_new`` is clamped as a signed value. ``R_max`` keeps the posted rate
within 6.25% above the rate that the start or the last code-rate commit was
checked with, which the dump rate check of :doc:`interface` relies on. Real
code Doppler is a few parts per million, so the clamp only binds on a loop
that has lost its signal. ``VC`` itself is not clamped.

``R_new`` is posted when ``CODE_EN`` is set. With ``CODE_EN`` clear, or for a
``freq_committed`` dump, the filter is not run: ``VC = R << 32`` and
``F_REF = F_new`` with ``R`` the dump's ``code_rate``, and no code rate is
posted.

``F_REF`` holds the carrier word at the last reload of the code loop, so the
aiding adds the code Doppler that matches the carrier's change since then.
For GPS L1 C/A, ``RATIO = round(2^28 / 1540) = 174,308``.

Transfer function
~~~~~~~~~~~~~~~~~

For loop analysis the carrier phase error is ``e = theta - phi`` in cycles,
with ``phi`` the replica phase averaged over the interval. Each gain ``c``
becomes ``K_c = m * 2^(s - 48)`` cycles per sample per cycle. The
discriminators are taken as linear (``e_p = e``, ``e_f = e(1 - z^-1)``) and
the rounding of ``F_new`` is ignored. Then

.. code-block:: none

   C(z) = (K_KP + K_KFF) + (K_KF + K_KFA) / (1 - z^-1) + K_KA / (1 - z^-1)^2

with the ``K_KA`` and ``K_KFA`` terms only in third order.

The update from a dump lands ``D = 2048 - (boundary mod 16)`` samples into
the next interval of ``N`` samples. Averaging the replica phase over each
interval gives the NCO model

.. code-block:: none

   P(z) = N z^-1 (alpha + beta z^-1 + gamma z^-2) / (1 - z^-1)
   alpha = (N - D)^2 / (2 N^2),  gamma = D^2 / (2 N^2),  beta = 1 - alpha - gamma

and the closed loop is ``H(z) = C(z) P(z) / (1 + C(z) P(z))``. The loop poles
are the roots of ``1 + C(z) P(z) = 0``. The noise bandwidth is

.. code-block:: none

   B_n = (1 / T) * integral over f in [0, 1/2] of |H(exp(j 2 pi f))|^2 df

with ``T`` the interval in seconds.

To set up a third-order loop of noise bandwidth ``B`` at interval ``T`` and
sample rate ``fs = 38.4e6``, we use the usual continuous design
``w0 = B / 0.7845``, ``a3 = 1.1``, ``b3 = 2.4``:

.. code-block:: none

   K_KP = b3 w0 / fs,   K_KF = a3 w0^2 T / fs,   K_KA = w0^3 T^2 / fs

Each gain becomes the word with the smallest ``s`` that keeps
``m = round(K * 2^(48 - s))`` below 1,024. For ``B = 10`` Hz and
``T = 1`` ms:

.. list-table::
   :header-rows: 1

   * - Gain
     - Value
     - ``m``
     - ``s``
     - Word
   * - ``KP``
     - 7.967e-7
     - 855
     - 18
     - 0x4B57
   * - ``KF``
     - 4.655e-9
     - 640
     - 11
     - 0x2E80
   * - ``KA``
     - 5.394e-11
     - 949
     - 4
     - 0x13B5

The delay ``D`` moves the poles noticeably only for short intervals (``D / N``
is 5% at 1 ms), so the verifier should use the exact ``P(z)``. A
second-order loop uses ``w0 = B / 0.53``, ``K_KP = 1.414 w0 / fs`` and
``K_KF = w0^2 T / fs``.

PCPC mode
---------

In PCPC mode the carrier NCO runs on frequency only, from the H1/H2 estimate,
and the residual phase from H3/H4 is handed to the discriminator as
``rotate``, so the prompt is rotated before the carrier and FLL
discriminators (post-correlator phase compensation, as in *Digital Carrier
and Code Tracking for Global Navigation Satellite System*, section 3.2.2).
The thesis's beginning-phase term is zero for our NCO, because its phase runs
on across intervals. The one correction left is for the loop's own frequency
step, which lands inside the next interval.

Per PCPC dump (``e_p`` is the error after rotation, ``corr`` below):

.. code-block:: none

   raw   = (THETA + (e_p << 16)) mod 2^32                  (H1 input, 2^-32 cycle)
   d     = s32(raw - RAW_PREV + corr)                      (H1)
   G     = G + ((d - G) >>> H2_SHIFT)                      (H2, 33-bit difference, only with RAW_VALID)
   OMEGA = s32(OMEGA + (T(e_p, K2) >>> 32))                (H3 integral)
   THETA = (THETA + OMEGA + (T(e_p, K1) >>> 32)) mod 2^32  (H3 and H4)
   A     = A + T(G >>> 16, KFA)                            (FLL rate term)
   V     = V + A + T(G >>> 16, KFF)                        (FLL on the H2 estimate)
   F_new = (V + 2^31) >> 32
   RAW_PREV = raw,  RAW_VALID = 1

``OMEGA`` uses its new value in the ``THETA`` line, and ``V`` the new ``A``.
Without ``RAW_VALID`` there is no H1 difference and ``G`` keeps its value.
``KP``, ``KF`` and ``KA`` are not used in PCPC mode. With ``KFA`` at 0 the
FLL is of first order and lags a Doppler ramp, so the residual loop has to
carry the lag. ``CARR_EN`` clear runs H1 to H4 but posts no frequency and
sets ``V = F << 32`` and ``A = 0``. A ``freq_committed`` dump reloads ``V``
and ``A`` as in normal mode and still runs H1 to H4.

The gains are coefficient words as in normal mode (``K = m * 2^(s - 48)``).
``K1`` and ``K2`` are per cycle of error, and ``KFF`` and ``KFA`` are in
cycles per sample per cycle of ``G``, so they carry a factor ``1 / N``
against a design made per interval.

Step correction
~~~~~~~~~~~~~~~

The update of the previous dump changed the carrier word by ``STEP`` from the
first sample of its target block, which lies inside this interval. The
replica's mean phase over the interval rose by ``STEP * M^2 / (2N)``, where
``N = boundary - BOUND_PREV`` is the interval's length in samples and
``M = N - D`` the number of its samples from the step on, with
``D = 2048 - (BOUND_PREV mod 16)``. H1 adds that phase back, so the H2
estimate stays unbiased.

We avoid a divide by ``N`` with a 16-bit reciprocal, from a restoring
division:

.. code-block:: none

   RECIP = floor(2^31 / N)                              (valid when 2^15 < N < 2^20)
   q     = (N << 11) - (D << 12) + ((D^2 * RECIP) >> 20)  (about M^2 * 2^11 / N, 2^-12 sample)
   corr  = (STEP * q) >>> 12, low 32 bits               (2^-32 cycle)

``q`` expands ``(N - D)^2 / (2N)`` as ``N/2 - D + D^2 / (2N)``, so only the
last, small term carries the reciprocal's rounding. ``corr = 0`` unless
``STEP_VALID`` and ``BOUND_VALID`` are set and ``N`` is in range. The same
step also leaves ``STEP * D^2 / (2N)`` in the following interval's
difference, which is not corrected. For 1 ms intervals this is 0.3% of the
corrected term.

Published residual
~~~~~~~~~~~~~~~~~~

The update of a PCPC dump publishes the residual at its target block
``t = (boundary >> 4) + 128``. ``THETA`` now predicts the mean of the next
interval, taken as ``N`` samples long. With
``L = (N >> 1) - (16 t - boundary)`` (signed):

.. code-block:: none

   rate  = (OMEGA * RECIP) >>> 31                       (2^-32 cycle per sample, 0 without BOUND_VALID or with N out of range)
   phase = (THETA - rate * L) mod 2^32                  (at sample 16 t)

``|rate|`` is below 2^16. Whole cycles of the residual are folded into the
NCO cycle count by the update's ``cycle_step``. With the previous
publication (``RES_*``) and ``n = 16 (t - RES_TARGET)``:

.. code-block:: none

   x          = RES_PHASE + RES_RATE * n                (signed 64-bit, RES_PHASE unsigned)
   delta      = s32(phase - x)
   cycle_step = (x + delta) >>> 32                      (low 16 bits)

so ``cycle_step * 2^32 + phase`` continues the residual path of the previous
publication. ``x`` is valid when ``RES_VALID`` is set and
``t - RES_TARGET < 2^16``, and ``cycle_step = 0`` otherwise.
``cycle_step_valid`` is set when ``cycle_step`` is not 0, with
``phase_step = 0``. The update's status carries ``residual_phase = phase``
and ``residual_rate = rate``, and ``RES_PHASE``, ``RES_RATE`` and
``RES_TARGET`` take ``phase``, ``rate`` and ``t`` with ``RES_VALID = 1``.
Measurement evaluates the residual at strobe sample ``n`` as
``residual_phase + residual_rate * (n - 16 t)`` and adds its whole cycles to
the reported cycle count, so the measured phase does not jump when the
residual crosses a cycle between two updates.

Entering and leaving
~~~~~~~~~~~~~~~~~~~~

A PCPC entry dump first sets ``THETA = OMEGA = G = 0``, ``RAW_VALID = 0``,
``STEP_VALID = 0``, ``A = 0`` and ``V = F << 32`` (``F`` the dump's
``carr_freq``), then runs as a PCPC dump with ``rotate = 0``.

Outside PCPC every published residual is 0, and the entry takes that as its
previous publication:

.. code-block:: none

   RES_PHASE = 0,  RES_RATE = 0,  RES_TARGET = t,  RES_VALID = 1

so ``x = 0`` and the entry's ``cycle_step`` is -1 when its first residual
lies just below zero (``phase`` at 2^31 or above), and 0 otherwise. Without
this the first residual of -0.01 cycle would read as 0.99 cycle and the
measured phase would jump by almost a whole cycle. With it the NCO loses one
cycle at block ``t`` and the residual adds 0.99, so the accumulated phase
(cycles, fraction and residual, as measurement reports them) is continuous
across the entry.

A PCPC exit dump is rotated by ``THETA`` one last time. It does not run the
carrier filter: ``V = F << 32``, ``A = 0``, and ``F`` is posted when
``CARR_EN`` is set. Its update carries the residual at its target block as a
carrier step, with ``x`` as above: ``phase_step = x mod 2^32``,
``cycle_step = x >>> 32`` (low 16 bits) and ``cycle_step_valid = 1``, so the
PLL starts aligned with the measured phase. The status residual is 0. When
``x`` is not valid the exit posts no step. The code loop runs as usual.
The residual rate is not handed to the NCO, so after an exit the PLL pulls in
whatever rate the residual still carried.

Outside PCPC every update has ``residual_phase = residual_rate = 0``.

Interval changes
~~~~~~~~~~~~~~~~

A change of interval length keeps ``THETA``, ``OMEGA``, ``G`` and the
published residual. ``OMEGA`` and ``G`` are per interval, so for the first
few dumps after the change they are off by the ratio of the lengths, and the
residual loop and H2 take that as an ordinary error. The commit that changes
the interval should bring ``K1``, ``K2``, ``KFF`` and ``KFA`` for the new
length, because they carry the factor ``1 / N``. In normal mode the filter
integrators carry on as they are, and the window restart above clears only
the lock windows and the FLL history.

Lock detection
--------------

C/N0
~~~~

C/N0 comes from the ratio of narrowband to wideband power over a window of
``K = 2^CN0_LOG2`` dumps (``CN0_LOG2`` limited to 1 to 8). The prompt is
data-wiped by the sign of its own I. The discriminator gives ``prompt_i`` and
``prompt_q`` in units of 2^-7 of a sum LSB and ``prompt_power`` in units of
2^16 squared sum LSBs, so the amplitudes are brought back to sum LSBs first:

.. code-block:: none

   w = prompt_i < 0 ? -prompt_q : prompt_q
   u = min(|prompt_i| >> 7, 2^23 - 1)
   v = sat(w >>> 7, -(2^23 - 1), 2^23 - 1)
   SUM_I = SUM_I + u,  SUM_Q = SUM_Q + v,  SUM_P = SUM_P + prompt_power
   WIN_COUNT = WIN_COUNT + 1

When ``WIN_COUNT`` reaches ``K``:

.. code-block:: none

   NB = (SUM_I^2 + SUM_Q^2) >> 16
   WB = SUM_P
   x  = NB - WB,   y = (WB << CN0_LOG2) - NB          (signed 64-bit)
   CN0 = 0                                           if x <= 0
       = 0xFFFF                                      if x > 0 and y <= 0
       = sat(((LG(x) - LG(y)) * 12330 >>> 12) + CN0_OFFSET, 0, 0xFFFF)   otherwise
   CN0_VALID = 1,  WIN_COUNT = 0,  sums = 0

If ``WIN_COUNT`` passes ``K``, because a commit lowered ``CN0_LOG2``, the
window ends without an estimate. ``WIN_COUNT`` and the three sums return to 0,
and ``CN0`` and ``CN0_VALID`` keep their values. Such a window holds more than
``K`` dumps, so its ``y`` would be negative for any real signal. For example,
with ``K`` lowered from 16 to 2 at ``WIN_COUNT`` 5, the next dump that uses the
new setup ends the old window and is dropped with its sums, and the second dump
after it gives the estimate.

``CN0_OFFSET`` is a signed 8.8 dB value from the setup, ``-10 log10(T)`` plus
any calibration (0x1E00 for 1 ms). ``LG(z)`` is ``log2(z)`` in 2^-8 units for
``z >= 1``: with ``k`` the index of the leading one and ``j`` the six bits
below it (zero-filled when ``k < 6``), ``LG(z) = 256 k + LOG[j]`` and
``LOG[j] = round(256 * log2(1 + j / 64))``. ``12330 / 4096`` is
``10 log10(2)`` to 2^-12. Between window ends the stored ``CN0`` is reported.

Phase lock indicator
~~~~~~~~~~~~~~~~~~~~

The indicator is the filtered magnitude of the phase error, with
``a = min(|e_p|, 0x7FFF)``:

.. code-block:: none

   PLI    = PLI + ((a - PLI) >>> PLI_SHIFT)      (17-bit signed difference)
   LOCKED = PLI < (LOCK_THR << 7)

Slip flags
~~~~~~~~~~

The flags compare against the lock state before this dump (``was``), and
``PREV_VALID`` is the value the dump starts with:

.. code-block:: none

   jump      = was and PREV_VALID and JUMP_THR != 0 and |s16(e_p - E_PREV)| > (JUMP_THR << 9)
   half      = was and CARR_DISC = atan2 and |e_p| >= 0x4000
   lock_loss = was and not LOCKED
   SLIPS     = SLIPS + (jump or half)                (4 bits, wraps)

In PCPC mode the same rules use ``e_p`` after rotation.

Status flags
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``LOCK``
     - ``LOCKED`` after this dump
   * - 1
     - ``CN0_VALID``
     - A C/N0 window has completed since the last restart
   * - 2
     - ``LOCK_LOSS``
     - Lock lost at this dump
   * - 3
     - ``PHASE_JUMP``
     - Phase jump at this dump
   * - 4
     - ``HALF_CYCLE``
     - Half-cycle error at this dump
   * - 5
     - ``BOC_FALSE_LOCK``
     - The discriminator's BOC false-lock check
   * - 6
     - ``PCPC``
     - The dump ran in PCPC mode
   * - 7
     - ``CLOSED``
     - ``CARR_EN`` or ``CODE_EN`` set
   * - 8 to 10
     - ``BIT_SYNC``, ``SEC_SYNC``, ``SYNC_FAIL``
     - Copied from the dump side's ``sync_loop_info``
   * - 11
     - 
     - 0
   * - 12 to 15
     - ``SLIPS``
     - Slip count after this dump

Updates
-------

Every dump that is not a marker, not last and whose generation matches
posts one update to the channel in its pending update file:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``target_block``
     - ``(boundary >> 4) + 128``
   * - ``generation``, ``setup_version``
     - The dump's
   * - ``carr_freq``, ``carr_freq_valid``
     - ``F_new``, valid when the carrier loop ran with ``CARR_EN`` set (also
       for a PCPC exit)
   * - ``code_rate``, ``code_rate_valid``
     - ``R_new``, valid when the code loop ran with ``CODE_EN`` set
   * - ``cycle_step``, ``phase_step``, ``cycle_step_valid``
     - From PCPC (above), otherwise 0
   * - ``status_valid``
     - 1
   * - ``status.cn0``, ``status.flags``
     - ``CN0`` and the flags above
   * - ``status.residual_phase``, ``status.residual_rate``
     - From PCPC, otherwise 0

An invalid field carries 0.

The update is posted only if its target block is above the last block handed
to tracking (``front_loop_block_index`` at the latest ``front_loop_block_valid``,
0 after reset). Otherwise it is dropped and ``loop_host_late`` pulses, which
sets ``ERR_STATUS.LOOP_LATE``. ``loop_host_event`` pulses for a posted update
whose flags have ``LOCK_LOSS``, ``PHASE_JUMP`` or ``HALF_CYCLE`` set.

Record fields
-------------

A processed dump goes to the host with ``phase_err = e_p``,
``code_err = e_c``, ``cn0 = CN0`` and ``flags`` as in its update. A dump that
is not processed (generation mismatch or channel never started) and every
marker go with a zero loop result. The loop unit holds a dump until the host
takes it, but the host's ready is high in practice because the host drops
records when its FIFO is full.

Global registers
----------------

The loop unit has no global registers. Every access to 0x0340 to 0x037F is
answered with an error (SLVERR).
