Fixed-point definitions
=======================

Everything here is defined against the sample count, never against clock
cycles, so the reference model can match the RTL bit for bit without knowing
the pipeline. Sample ``n`` is the ``n``-th sample accepted at the input port
after reset (the first is sample 0). Block ``k`` holds samples ``16k`` to
``16k+15``, and sample ``n`` is at index ``n mod 16`` of its block.

All arithmetic below is exact integer arithmetic. ``>>>`` is an arithmetic
right shift (floor division by a power of two), ``mod`` gives a result in
``[0, m)``, and widths wrap modulo their size only where this page says so.

Input conditioning
------------------

The input values ``x`` are the 4-bit two's complement ``fe_i`` and ``fe_q``
(-8 to 7). I and Q are conditioned by identical, independent paths.

DC removal
~~~~~~~~~~

Each path keeps a signed 24-bit accumulator ``acc`` (units of 2^-16 input
LSB), reset to 0. For every accepted sample:

.. code-block:: none

   d     = acc >>> 8                          (DC estimate, 2^-8 LSB)
   r     = ((d + 64) >>> 7) * 128             (d on the half-LSB grid)
   y     = 256*x - r                          (conditioned value, 2^-8 LSB)
   acc  <= acc + ((65536*x - acc) >>> DC_SHIFT)

With ``DC_EN`` clear, ``acc`` is held at 0 and ``y = 256*x``. Clearing
``DC_EN`` clears ``acc`` from the next sample. ``y`` always fits 14 bits
(its magnitude never exceeds 3,840).

The subtraction uses ``d`` rounded to a multiple of 128, half an input LSB,
so ``y`` stays on the converter's levels. We do this because the threshold
servo settles ``T`` on a level (for example ``|y| = 384``), and with the raw
estimate its jitter of a few units would decide the magnitude bit of that
level, in opposite directions for the positive and the negative level. The
magnitude bits would then carry a slow bias that the code passes. For
example, a mid-rise converter gives ``d`` near -128, which rounds to exactly
-128, and the levels become plus and minus 128, 384 and so on up to 1,920.
``IC_DC_I`` and ``IC_DC_Q`` still read ``d`` itself.

The two notch filters and the pulse blanker sit between DC removal and
requantization, as described below.

Notch filters
~~~~~~~~~~~~~

Each notch is a first-order complex adaptive notch with its zero at the
estimate ``z`` and its pole at ``k z``, where ``k = 1 - 2^-POLE``. The two
notches run in series on the complex value ``x = y_i + j y_q``, and notch 2
takes notch 1's output of the same sample. Each has its own state and
settings (``IC_NOTCH1_CTRL``, ``IC_NOTCH2_CTRL``) and keeps:

* ``z = z_r + j z_i``, two signed 16-bit values in units of 2^-14, so 16,384
  is 1.0;
* ``a = a_i + j a_q``, the AR state, two signed 20-bit values in units of
  2^-8 LSB.

Both reset to 0. For every accepted sample, with the settings latched at its
accept like ``IC_CTRL``:

.. code-block:: none

   ENABLE clear:
     out = x,   z <= 0,   a <= 0

   ENABLE set:
     w_i = (z_r*a_i - z_i*a_q) >>> 14
     w_q = (z_r*a_q + z_i*a_i) >>> 14
     out = sat14(x - (w >>> POLE))                  (I and Q alike)
     a  <= sat20(x + w - (w >>> POLE))
     FREEZE clear:
       s_i = (a_i >= 0) ? 1 : -1,   s_q = (a_q >= 0) ? 1 : -1
       t_r = out_i*s_i + out_q*s_q
       t_i = out_q*s_i - out_i*s_q
       z  <= sat16(z + (t >>> STEP))                (r and i alike)

``sat_n`` clamps to ``[-2^(n-1), 2^(n-1) - 1]``. ``w``, ``s`` and the old
``z`` all come from the state that the previous sample left. Because
``x + k w`` is the AR output and ``w`` the zero's prediction, ``out`` is
``(x + k w) - w``, which is the notch output. The update is the sign-data
form of LMS on ``|out|^2``: it steps ``z`` along ``out`` times the conjugate
of the sign of ``a``, so each notch needs only the four real products of
``w`` per sample and one multiplier.

For a single tone of ``f`` cycles per sample, ``z`` settles near
``16384 e^(j 2 pi f)``. For example, a CW interferer 2 MHz above the band
centre (``f = 2/38.4``) drives ``z`` toward about ``(15515, 5266)``, and
firmware reads the frequency as ``atan2(z_i, z_r) / (2 pi)``. With ``FREEZE``
set the filter keeps running on the held ``z``.

Pulse blanker
~~~~~~~~~~~~~

The blanker sees notch 2's output ``v`` and keeps a hold-off count ``h``,
reset to 0. For every accepted sample, with ``IC_BLANK_CTRL`` and
``IC_BLANK_THRESH`` latched at its accept:

.. code-block:: none

   m = |v_i| + |v_q|
   ENABLE clear:              pass,    h <= 0
   ENABLE set, m >= THRESH:   blank,   h <= HOLDOFF
   ENABLE set, h > 0:         blank,   h <= h - 1
   otherwise:                 pass

A blanked sample goes on as ``(0, 0)`` with its blank bit set, and
``IC_BLANK_COUNT`` counts it (wrapping at 2^32). Every other sample goes on
as ``v`` with its blank bit clear. So ``HOLDOFF = 3`` blanks the samples
above the threshold and the three after the last of them. The blank bit goes
into the block's ``blank`` mask, which the correlator honours.

Requantization below takes the blanker's output in place of ``y``, and the
acquisition tap (``csl_cond_sample_t``) gets the same value, its blank bit
and its sample number for every accepted sample.

Requantization
~~~~~~~~~~~~~~

Each conditioned value becomes a sign bit and a magnitude bit:

.. code-block:: none

   s = 1 if y < 0, else 0
   m = 1 if |y| >= T and ONE_BIT is clear, else 0

``T`` is the 12-bit threshold (units of 2^-8 LSB). As a number the sample is
``v = (s ? -1 : +1) * (m ? 3 : 1)`` for a channel in 2-bit mode, and
``v = (s ? -1 : +1)`` for a channel in 1-bit mode.

Threshold servo
~~~~~~~~~~~~~~~

Servo windows are the 1,024-sample spans starting at multiples of 1,024.
Over each window the occupancy ``occ`` counts the magnitude bits that are set,
on I and Q together (0 to 2,048). After the last sample of the window, if
``SERVO_EN`` is set and ``ONE_BIT`` is clear:

.. code-block:: none

   occ > TARGET:  T <= min(T + STEP, 4095)
   occ < TARGET:  T <= max(T - STEP, 0)

The new threshold applies from the first sample of the next window. At the
same point ``IC_OCC`` takes ``occ``, and the two 16-bin histograms take the
counts of the window's raw 4-bit codes (bin ``b`` counts samples whose
``fe_i`` or ``fe_q`` bit pattern equals ``b``, so bins 8 to 15 hold -8 to -1).
A host write of ``IC_THRESH`` sets ``T`` from the sample accepted in the cycle
where the write takes effect, ``a + 2`` (:doc:`interface`, Input
conditioning). The servo step counts as made in the accept cycle of the
window's last sample. A write that takes effect in that cycle or later wins
over the step, and one that takes effect earlier is stepped. For example,
with ``SERVO_EN`` set, ``IC_STEP`` at 16 and the occupancy below target, a
write of 4,000 whose handshake comes one or two cycles before the accept of
the window's last sample leaves ``T`` at 4,000, and one whose handshake comes
three cycles before gives 3,984.

Carrier NCO
-----------

The carrier NCO keeps a 32-bit phase ``P`` (units of 2^-32 cycle), a 32-bit
two's complement frequency ``F`` (2^-32 cycle per sample, about 8.94 mHz) and
a 40-bit cycle count ``C``. Together ``C`` and ``P`` form one 72-bit phase
``PHI = C * 2^32 + P``. For the sample at index ``k`` of a block whose
first-sample values are ``P``, ``C`` and ``F``:

.. code-block:: none

   PHI_k = PHI + k * F          (F sign-extended; k = 0 to 15)
   p_k   = PHI_k mod 2^32       (the sample's phase)
   c_k   = PHI_k >> 32          (the sample's cycle count, mod 2^40)

The next block starts from ``PHI_16``. ``C`` therefore moves by the carries
and borrows out of bit 31 and wraps modulo 2^40. A change of ``F`` by the host
or the loops takes effect at the first sample of a block, so ``F`` is constant
within a block.

Carrier replica
~~~~~~~~~~~~~~~

The replica index is the top five bits of ``p_k``, ``i = p_k >> 27``. The
table holds ``round(7 cos(2 pi (i + 0.5) / 32))`` and
``round(7 sin(2 pi (i + 0.5) / 32))``:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cos
     - 7
     - 7
     - 6
     - 5
     - 4
     - 3
     - 2
     - 1
   * - sin
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 7

The other quadrants follow by symmetry: ``cos(i + 8) = -sin(i)`` and
``sin(i + 8) = cos(i)``. Neither value is ever 0, and ``|cos| + |sin|`` is
at most 9. In 1-bit mode the replica is the sign of each value (+1 or -1).

Wipe-off
~~~~~~~~

With the sample ``v_i + j v_q`` and the replica ``c + j s``, the wiped sample
is the product with the conjugate replica:

.. code-block:: none

   w_i = v_i * c + v_q * s
   w_q = v_q * c - v_i * s

A positive ``F`` therefore tracks a signal whose phase advances, and the
accumulated carrier phase of a locked channel rises with positive Doppler.

Code NCO
--------

The code NCO keeps a chip index ``chip`` in ``[0, L)``, a 32-bit chip
fraction ``frac`` and a 32-bit unsigned rate ``R`` (2^-32 chip per sample),
where ``L`` is the setup's code length (16 to 2^20 - 1 chips). ``R`` must not
exceed ``0x6000_0000`` (0.375 chip per sample, six chips per block). Within a
block whose first-sample values are ``chip``, ``frac`` and ``R``, the prompt
position of sample ``k`` is the integer

.. code-block:: none

   a_k = chip * 2^32 + frac + k * R         (k = 0 to 16)

``a_16`` starts the next block: if ``a_16 >= L * 2^32`` then ``L * 2^32`` is
subtracted, and the next ``chip`` and ``frac`` are the upper and lower parts.

Epochs
~~~~~~

A prompt code epoch falls on sample ``k`` when the prompt position crosses a
multiple of ``L`` between sample ``k - 1`` and sample ``k``. Inside a block
that is ``a_(k-1) < L * 2^32 <= a_k`` for ``k`` from 1 to 15. The crossing
between sample 15 of one block and sample 0 of the next
(``a_15 < L * 2^32 <= a_16``) is an epoch on sample 0 of the next block. The
context carries this as a flag, so a change of ``R`` at the block boundary
cannot lose it. At most one epoch falls in a block.

At an epoch sample the chip index is 0 and the epoch count is the new one. The
prompt chip index of sample ``k`` is ``(a_k >> 32)``, less ``L`` if it is
``L`` or more.

Correlator positions
~~~~~~~~~~~~~~~~~~~~

Correlator offsets are multiples of 1/32 chip. With ``d1`` the setup's
``offset_early`` and ``d2`` its ``offset_very_early`` (each 1 to 16), the
offsets are:

.. list-table::
   :header-rows: 1

   * - Correlator
     - Offset (1/32 chip)
     - Code
   * - very early (VE)
     - ``+d2``
     - pilot
   * - early (E)
     - ``+d1``
     - pilot
   * - prompt (P)
     - 0
     - pilot
   * - late (L)
     - ``-d1``
     - pilot
   * - very late (VL)
     - ``-d2``
     - pilot
   * - data prompt (DP)
     - 0
     - data

An early replica leads the prompt. Correlator ``o`` at sample ``k`` uses the
position ``a_k + o * 2^27``. Its chip is the code stream's chip at
``floor((a_k + o * 2^27) / 2^32)`` counted from the epoch of the block's
first sample, so a position past ``L - 1`` reads the next epoch's first chips,
and a negative one the previous epoch's last chips. The early-late spacing is
``2 d1 / 32`` chip and the very-early-very-late spacing ``2 d2 / 32`` chip,
from 1/16 to 1 chip each.

BOC subcarrier
~~~~~~~~~~~~~~

With ``boc_log2 = b`` from 1 to 4 the replica is multiplied by a square-wave
subcarrier with ``2^b`` half periods per chip. Its sign at position ``x`` is
-1 when bit ``32 - b`` of ``x mod 2^32`` is set and +1 otherwise, evaluated at
each correlator's own position. BOC(1,1) is ``b = 1``: +1 over the first half
of each chip and -1 over the second. With ``b = 0`` there is no subcarrier.

Code stream
-----------

Each channel has two code streams, pilot and data. A stream value is -1, 0 or
+1. Chips are numbered ``m = e * L + i`` from the arm epoch (``m = 0``, see
the channel lifecycle in the interface specification), where ``e`` counts
epochs since the arm epoch and ``i`` is the chip index within the epoch. Every
chip before the arm epoch (``m < 0``) is 0 in both streams.

Multiplexing
~~~~~~~~~~~~

With ``mux`` clear both streams have a chip at every ``m``. With ``mux`` set,
even chip indices ``i`` belong to the data stream and odd ones to the pilot
stream, and each stream is 0 on the other's chips (L2C: CM on even chips as
data, CL on odd chips as pilot). Each generator below counts only its own
chips: its chip number within the epoch is ``i`` without multiplexing and
``i >> 1`` with it.

LFSR generators
~~~~~~~~~~~~~~~

Two LFSRs, 0 and 1, each have ``stages`` (``n``, 1 to 27), ``taps``,
``init``, ``short_len``, ``galois``, ``epoch_reset``, ``mask_pilot`` and
``mask_data``. Only the low ``n`` bits of the state, taps and masks are used.
The state ``S`` at a generator chip gives that chip's outputs, and then steps:

.. code-block:: none

   out_pilot = parity(S & mask_pilot)
   out_data  = parity(S & mask_data)

   Fibonacci (galois = 0):  S' = (S >> 1) | (parity(S & taps) << (n - 1))
   Galois    (galois = 1):  S' = (S >> 1) ^ (S[0] ? taps : 0)

A count of steps since the last load runs beside the state. When the count
reaches ``short_len`` (if it is non-zero), the state is reloaded with ``init``
instead of stepping, and the count restarts at 0. Both LFSRs are loaded with
``init`` at the arm epoch, and an LFSR with ``epoch_reset`` set is also loaded
at the first of its own chips in every later epoch. Without multiplexing both
LFSRs step once per chip. With multiplexing LFSR 0 steps on odd chips (pilot)
and LFSR 1 on even chips (data).

The primary bits are ``out_pilot(LFSR 0) ^ out_pilot(LFSR 1)`` for the pilot
stream and ``out_data(LFSR 0) ^ out_data(LFSR 1)`` for the data stream. A mask
of zero drops an LFSR from a stream. GPS C/A uses LFSR 0 as G1 and LFSR 1 as
G2 with the PRN's two phase-select stages as its mask. L5 uses XA (short cycle
8,190) and XB, with the Q5 mask chosen to give XB's Q5 initial state as a
delay of its I5 sequence. L2C uses multiplexing, with CL in LFSR 0 and CM in
LFSR 1.

Memory codes
~~~~~~~~~~~~

A stream with ``pilot_mem`` or ``data_mem`` set takes its primary bit from the
code SRAM (4,096 words of 32 bits), and its LFSR bits are ignored. For
generator chip number ``g`` within the epoch:

.. list-table::
   :header-rows: 1

   * - Streams from memory
     - Word
     - Bit
   * - pilot only
     - ``mem_base_pilot + (g >> 5)``
     - ``g mod 32``
   * - data only
     - ``mem_base_data + (g >> 5)``
     - ``g mod 32``
   * - both
     - ``mem_base_pilot + (g >> 4)``
     - pilot ``g mod 16``, data ``16 + (g mod 16)``

Word addresses wrap modulo 4,096. The firmware must not change words that a
running channel reads.

Secondary codes
~~~~~~~~~~~~~~~

Each stream has a secondary code of ``len`` bits (0 to 128, 0 for none) and a
start index ``init`` below ``len``. In epoch ``e`` the secondary bit is bit
``(e + init) mod len`` of the code, or 0 without a secondary code. A secondary
alignment restarts both indices at a later epoch (``doc/sync.rst``), and they
step on from there.

Chip values
~~~~~~~~~~~

A chip of a stream is ``+1`` for bit 0 and ``-1`` for bit 1, where the bit is
the primary bit XOR the secondary bit, and 0 on the other stream's chips under
multiplexing. The replica of each correlator is this chip times the BOC sign
at the correlator's position.

Correlation
-----------

For each correlator and sample the contribution is ``w_i * r`` and
``w_q * r`` with ``r`` the replica value, or 0 when the sample's blank bit is
set. An interval is a run of samples between two interval boundaries. The
part of an interval that lies in one block is a segment, and a block holds at
most two segments of one channel, split at the epoch sample ``j``: samples 0
to ``j - 1`` close the old interval and ``j`` to 15 open the new one.

Each segment's sum ``q`` of contributions (for each of the twelve I and Q
sums) is shifted right by the setup's ``sum_shift`` (0, 1 or 2) with rounding
half to even:

.. code-block:: none

   t = q >>> s
   r = q - (t << s)
   h = 1 << (s - 1)                          (for s > 0)
   result = t + 1 if r > h, or if r == h and t is odd; else t

Plain rounding half up biases every segment sum upward. Most 16-sample
segment sums are even, so at ``s = 2`` the bias is close to +1/4 count per
segment, and over a 20 ms interval it moves the carrier phase by degrees.
The firmware sets ``sum_shift`` to 0 for intervals up to 7 ms, 1 up to 14 ms
and 2 up to 20 ms, so a clean full-scale signal fits the accumulators.

Each shifted segment sum is added to its 24-bit accumulator, which saturates
at -2^23 and 2^23 - 1. Any saturation sets the interval's saturation flag. A
new interval starts from its first segment's shifted sums.

The segment of a block after the boundary uses the setup and NCO words of that
block, even where a commit applied at the next block changes them.

Shape taps
~~~~~~~~~~

With ``ST_SHAPE.ENABLE`` set a channel runs eight more pilot correlators, the
shape taps. Tap ``k`` (0 to 7) has the offset ``o_k = FIRST + k x STEP`` in
1/32 chip, positive leading the prompt as for E and VE, and the command
checks keep every ``o_k`` within -48 to +48. Everything else is the pilot
correlators' arithmetic above with ``o_k`` in place of ``d1``: the chip at
``floor((a_k + o_k * 2^27) / 2^32)`` counted from the block's epoch, the BOC
sign at that position, the same wiped samples, zero for a blanked sample,
the split at the prompt's epoch sample, ``sum_shift`` with rounding half to
even, and a 24-bit saturating accumulator per I and Q sum. Each tap keeps its
own saturation flag for the interval, and the dump's ``SAT`` flag covers the
six correlators only. A tap at ``+d1`` therefore sums exactly as E does, and
one at 0 as P does.

The tap setup of a block is the one in effect at its first sample, like every
other setup field. A block that runs with the taps disabled adds nothing, and
its tap accumulators and flags are 0 at the end of the block whatever they
held before. A tap reaches at most 1.5 chips beyond the prompt positions of
the block, which span up to 6 chips at the highest code rate, so the code
generator keeps the chips from 2 before to 8 after the block's first prompt
chip.

Intervals
---------

An interval holds ``interval_epochs`` epochs (``N``, 1 to 20). The channel
counts epochs since the interval began, and the epoch that brings the count to
``N`` closes the interval and opens the next one at the same sample. The dump
of a closed interval is produced in the block of its closing epoch, even when
that epoch is on sample 0 and the closing segment is empty.

The start phase of an interval is ``p_j`` at its first sample ``j``. The
boundary of a dump is the sample count of its closing epoch, that is, the first
sample of the next interval.

With ``align`` set to code (0) intervals count code epochs from the arm
epoch. With bit (1) or secondary (2) alignment the channel closes every
interval after one epoch until it is aligned. The dump side aligns it once it
has found the bit or secondary-code edge, through an entry in the pending
update file that lands in the last epoch before that edge. The interval that opens
at the edge, and every later one, counts ``N`` epochs, and with secondary
alignment both secondary indices restart at that epoch. ``doc/sync.rst``
gives the rules.

Measurement
-----------

A strobe at sample ``n`` in block ``n >> 4`` takes, for each channel that is
waiting for its epoch, running or stopping, the values at ``k = n mod 16``:
``p_k`` and ``c_k`` of the carrier NCO, ``F``, the prompt chip index of
``a_k`` and the fraction ``a_k mod 2^32``, ``R``, and the epoch count. A
strobe on an epoch sample describes that sample, so its chip index is 0 and
its epoch count is the new one. The epoch count is 0 from the start block to
the arm epoch, stays 0 at the arm epoch, and increases by one at each later
epoch, modulo 2^32.

The loop fields come from the channel's loop status: the status of the last
loop update that carried one (``status_valid``) and merged at a target block
``B_u`` at or before the strobe's block. A channel that has not had such an
update since its start reports 0 in all three fields. ``CN0`` and ``STATUS``
are the update's ``cn0`` and ``flags``. The residual is evaluated at the
strobe sample as a signed value with whole cycles, and those cycles are added
to the NCO cycle count:

.. code-block:: none

   E           = (n - 16 B_u) mod 2^32                        (unsigned)
   X           = residual_phase + s32(residual_rate) x E      (signed 64-bit)
   RESIDUAL    = X mod 2^32
   CARR_CYCLES = (c_k + (X >>> 32)) mod 2^40

The measured carrier phase ``CARR_CYCLES x 2^32 + CARR_PHASE + RESIDUAL`` is
then continuous between updates, because the residual never wraps on its own.
At an update's target block the loop's ``cycle_step`` moves the NCO cycle
count by the whole cycles that the previous residual had built up, so the
path carries on across updates as well (``doc/loop.rst``). Only the low 32
bits of ``n - 16 B_u`` matter, so the hardware keeps the low 28 bits of
``B_u``. Outside PCPC both residual words are 0, so ``CARR_CYCLES`` is
``c_k``.

For example, an update with ``residual_phase`` 0x40000000 and
``residual_rate`` 0x00100000 merged at block 1,000 gives, for a strobe at
sample 16,005, ``0x40000000 + 5 x 0x00100000 = 0x40500000`` and no carry. A
rate of 0xFFF00000 (a negative rate) from ``residual_phase`` 0x00200000 gives
``X = 0x00200000 - 5 x 0x00100000 = -0x00300000``, so ``RESIDUAL`` is
0xFFD00000 and ``CARR_CYCLES`` is ``c_k - 1``.

Input chain losses
------------------

Every step from the antenna samples to the accumulators costs a little
correlation SNR. The figures below are closed forms for Gaussian noise of
sigma 2 LSB at a mid-rise converter (code ``c`` stands for ``c + 1/2`` LSB,
so no code sits at zero) with DC removal on, and they are losses from the
analog samples. The requantizer rows count the 4-bit input as well, because
the two quantizers act together.

.. list-table::
   :header-rows: 1

   * - Step
     - Setting
     - Loss (dB)
   * - 4-bit input
     - 16 levels, sigma 2 LSB
     - 0.09
   * - Requantizer with the 4-bit input
     - ``T`` between 1.5 and 2.5 LSB (for example 0x200)
     - 0.55
   * - Requantizer with the 4-bit input
     - Servo settled at ``TARGET`` 676
     - 0.80
   * - Carrier table
     - 32 phases, 4 bits
     - 0.03
   * - Pre-shift
     - ``sum_shift`` 2 at 1 ms
     - below 0.01
   * - Chain
     - Servo settled, ``sum_shift`` 0 to 2
     - 0.83

With DC removal on, ``y`` sits on the levels 128, 384, 640 and so on (and
their negatives). No threshold meets ``TARGET`` (33%) here, because the
occupancy is 62% with ``T`` at 384 and 32% just above it, so the servo
alternates between 384 and 388 from one window to the next. The settled row
is the mean of the two quantizers, 0.86 and 0.55 dB, taken over the signal
gain and the noise power. ``unit/model`` measures the chain on four C/A
satellites at 45 dB-Hz against the floating-point correlation of the same
samples (``make test UNITS=model``): 0.81 dB with the servo and 0.52 dB with
``T`` at 0x200, against closed forms of 0.83 and 0.58 dB.

Note that a mid-tread input (a level at zero) does not suit the requantizer.
A zero sample has ``y = 0`` with DC removal off and takes the sign ``+1``, so
about a fifth of the samples at sigma 2 LSB become a constant. After wipe-off
the constant lands on the code's spectral line next to the Doppler, and the
code passes such a slow error about 37 times more strongly than white noise
of the same power (the ratio of the sample rate to the chip rate). Such a
chain at ``T`` 0xC0 loses about 2.7 dB in the same test, against 1.4 dB for
white noise, and the gap depends on the PRN and the Doppler.
