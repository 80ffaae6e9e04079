Discriminators
==============

The loop unit hands every dump to ``csl_loop_disc``, which returns the
carrier, frequency and code discriminators, the prompt after the PCPC
rotation, the prompt power and the BOC false-lock flag. One datapath serves
all channels. It holds three shared pipelines: a CORDIC that runs in vectoring
or rotation mode, a shift-subtract divider, and a power unit that squares one
complex sum. A request is captured, and a fixed step list then issues its
operations into these pipelines over the following 32 cycles. The next request
can be accepted after those 32 cycles, while the results of the previous one
are still on their way, so two requests are in flight at most.

Every number below is exact integer arithmetic, and the RTL matches it bit
for bit. ``>>`` of a signed value is an arithmetic shift (floor division by a
power of two), ``bitlen(m)`` is the number of bits of an unsigned ``m``
(``floor(log2 m) + 1``, and 0 for ``m = 0``), and angles are in cycles
(1 cycle = 360 degrees).

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``core_disc_valid``, ``disc_core_ready``
     - in, out
     - Request handshake. A request is taken when both are 1 and must be held
       until then
   * - ``core_disc_in`` (``csl_disc_in_t``)
     - in
     - Sums, previous prompt, rotation and the discriminator choices
   * - ``core_disc_tag``
     - in
     - Returned unchanged with the result
   * - ``disc_core_valid``
     - out
     - One-cycle pulse per accepted request, in request order
   * - ``disc_core_out`` (``csl_disc_out_t``), ``disc_core_tag``
     - out
     - Result and tag, valid with the pulse

.. list-table::
   :header-rows: 1

   * - Timing
     - Value
   * - Accepted requests
     - At most one per 32 cycles. ``disc_core_ready`` is 1 from reset and
       again 32 cycles after each accepted request
   * - Latency
     - ``disc_core_valid`` pulses exactly 49 cycles after the cycle in which a
       request is accepted
   * - Reset
     - Drops every request in flight. No result comes out for it

The output has no backpressure, so the loop core must take every result in
the cycle it is shown. Only the control flops (issue counter, pipeline valid
bits, tag queue and output valid) are reset.

Selected prompt and rotation
----------------------------

The selected prompt ``(I, Q)`` is sum 5 (DP) when ``carr_data`` is 1 and sum 2
(P) otherwise, each component a signed 24-bit value. Every carrier and FLL
result refers to this prompt rotated by ``-rotate``, where ``rotate`` is in
units of 2^-32 cycle. Outside PCPC the loop core sends ``rotate = 0``, which
still runs the same rotation.

Normalisation
~~~~~~~~~~~~~

Both the selected prompt and the previous prompt are normalised before the
CORDIC so that their larger component fills 28 bits. For a pair ``(u, v)`` of
signed 32-bit values (the 24-bit sums are sign-extended):

.. code-block:: none

   b = bitlen(|u| | |v|)          (|u| taken as a 32-bit unsigned value)
   zero = (b == 0)
   b <= 28:  s = 28 - b,  u' = u << s,          v' = v << s
   b >  28:  s = 28 - b,  u' = u >> (b - 28),   v' = v >> (b - 28)

Since ``bitlen(|u| | |v|) = bitlen(max(|u|, |v|))``, the larger magnitude of
the result lies in ``[2^27, 2^28]``. The shift ``s`` (from -4 to 27) is kept
for the gain compensation. A 24-bit prompt always has ``s >= 4``.

CORDIC
~~~~~~

The CORDIC works on signed 32-bit ``x`` and ``y`` and a 32-bit angle ``z`` in
units of 2^-32 cycle (modulo 2^32). It runs 20 iterations ``i = 0`` to 19,
one per pipeline stage:

.. code-block:: none

   vectoring: d = (y >= 0)           rotation: d = (z < 0, z as signed)
   d = 1:  x' = x + (y >> i),  y' = y - (x >> i),  z' = z + A[i]
   d = 0:  x' = x - (y >> i),  y' = y + (x >> i),  z' = z - A[i]

``A[i] = round(atan(2^-i) / (2 pi) * 2^32)``. None of the values is near a
tie, so any double-precision evaluation gives the same table:

.. list-table::
   :header-rows: 1

   * - i
     - A[i]
     - i
     - A[i]
   * - 0
     - 536870912
     - 10
     - 667544
   * - 1
     - 316933406
     - 11
     - 333772
   * - 2
     - 167458907
     - 12
     - 166886
   * - 3
     - 85004756
     - 13
     - 83443
   * - 4
     - 42667331
     - 14
     - 41722
   * - 5
     - 21354465
     - 15
     - 20861
   * - 6
     - 10679838
     - 16
     - 10430
   * - 7
     - 5340245
     - 17
     - 5215
   * - 8
     - 2670163
     - 18
     - 2608
   * - 9
     - 1335087
     - 19
     - 1304

The gain after 20 iterations is ``K = 1.6467602581``. With normalised inputs
no value exceeds ``K * sqrt(2) * 2^28 < 2^29.3``, so 32 bits never overflow.

Each CORDIC operation starts from normalised ``(x, y) = (u', v')`` and an
initial angle. The three operations of a request are:

.. list-table::
   :header-rows: 1

   * - Operation
     - Input
     - Start
   * - Rotation (``ROT``)
     - Selected prompt, angle ``a = (-rotate) mod 2^32``
     - ``q = (a[31:30] + a[29]) mod 4``, ``z0 = a[29:0]`` sign-extended from
       30 bits, and ``(x, y)`` turned by ``q`` quarter cycles
   * - Vectoring (``VEC_CUR``)
     - Selected prompt, ``z0 = (-rotate) mod 2^32``
     - If ``x < 0``: ``(x, y) = (-x, -y)`` and ``z0 = z0 + 2^31``
   * - Vectoring (``VEC_PREV``)
     - ``(prev_i, prev_q)``, ``z0 = 0``
     - If ``x < 0``: ``(x, y) = (-x, -y)`` and ``z0 = 2^31``

The quarter turns are exact: ``q = 1`` gives ``(-y, x)``, ``q = 2`` gives
``(-x, -y)`` and ``q = 3`` gives ``(y, -x)``. The remaining angle ``z0`` lies in
``[-2^29, 2^29)``, well inside the CORDIC range. For example
``rotate = 0xE000_0000`` gives ``a = 0x2000_0000``, ``q = 1`` and
``z0 = -2^29``, which is a quarter turn followed by minus one eighth.

``VEC_CUR`` leaves ``zc``, the angle of the rotated prompt, and ``VEC_PREV``
leaves ``zp``, the angle of the previous prompt. ``ROT`` leaves ``(xr, yr)``,
which is the rotated prompt scaled by ``K * 2^s``.

Rounding of angles
~~~~~~~~~~~~~~~~~~

An angle ``z`` in 2^-32 cycle becomes a 16-bit result in 2^-16 cycle by
rounding half up, modulo one cycle, and the two-quadrant forms fold it by half
a cycle into ``[-0.25, 0.25)``:

.. code-block:: none

   round16(z) = (z[31:16] + z[15]) mod 2^16          (signed 16-bit result)
   fold(p)    = ((p + 2^14) mod 2^15) - 2^14         (= p[14:0] sign-extended)

Carrier discriminators
----------------------

``phase_err`` (2^-16 cycle) depends on ``carr_disc``. When the selected prompt
is zero (``I = Q = 0``) it is 0 in every mode.

.. list-table::
   :header-rows: 1

   * - ``carr_disc``
     - ``phase_err``
   * - ``CSL_DISC_ATAN2``
     - ``round16(zc)``, four-quadrant, in ``[-0.5, 0.5)``
   * - ``CSL_DISC_COSTAS``
     - ``fold(round16(zc))``, two-quadrant, in ``[-0.25, 0.25)``
   * - ``CSL_DISC_NBDPD``
     - Noise-balanced DPD of ``(xr, yr)``, below

The unused code 3 of ``carr_disc`` gives the ATAN2 result.

Costas at ``I = 0`` (after rotation) gives ``-0.25`` (``0xC000``) for either
sign of ``Q``, because the true angle is a quarter cycle and the range is
half-open. A point exactly on a quarter can come out of the CORDIC a few
2^-32 cycle off, which does not change the rounded result.

NB-DPD
~~~~~~

The noise-balanced DPD (Digital Carrier and Code Tracking for Global
Navigation Satellite System, section on the noise-balanced DPD) is
``theta = sgn(Q) (pi/2) (1 - I/(|I|+|Q|))``. In cycles that is
``0.25 sgn(Q) (1 - I/(|I|+|Q|))``. We evaluate it on the rotated prompt
``(xr, yr)``, where the CORDIC gain cancels in the ratio:

.. code-block:: none

   a = |xr|,  b = |yr|
   n = b                 if xr >= 0
       2a + b            if xr <  0
   d = 2 (a + b)
   q = DIV(n, d)                       (17 bits, 0 to 2^16)
   t = (q + 1) >> 1                    (0 to 2^15)
   phase_err = (yr >= 0 ? t : -t) mod 2^16

The divider ``DIV`` is defined below. Because ``n/d`` is
``(1 - xr/(a+b)) / 2``, ``t`` is ``2^14 (1 - I/(|I|+|Q|))`` rounded half up.
``Q = 0`` counts as positive. At ``Q = 0`` and ``I < 0`` the result is
``+0.5``, which wraps to ``-0.5`` (``0x8000``), so it agrees with the atan2
convention. The thesis's ``sgn(0) = 0`` would give 0 there, which is the
wrong half of the circle.

Rotated prompt
--------------

``prompt_i`` and ``prompt_q`` are the rotated prompt in units of 2^-7 of a sum
LSB, gain-compensated and rounded half up:

.. code-block:: none

   C  = round(2^16 / K) = 39797
   sh = 9 + s                                  (13 to 36)
   w = (xr * C) >> (sh - 1)
   prompt_i = (w + 1) >> 1             (= floor(xr * C / 2^sh + 1/2))
   prompt_q = the same with yr

In the RTL the rotation is first copied into a register of its own, which
also feeds the NB-DPD terms. Each product is then formed from four 16x8
partial products of the two halves of ``xr`` and the two bytes of ``C``,
summed in two steps, shifted by ``sh - 1`` and rounded by adding 1 and
shifting once more. The prompt is ready six cycles after the rotation leaves
the CORDIC, long before the output needs it. The largest
rotated prompt, from full-scale sums, has a magnitude of about
``2^23.5 * 2^7 < 2^31``, so no saturation is needed. For a zero prompt both
are 0. The next dump's ``prev_i`` and ``prev_q`` are expected to be these
values.

FLL discriminator
-----------------

``freq_err`` is the angle from the previous rotated prompt to the current
one, in 2^-16 cycle per interval. With ``cross = Ip Q - Qp I`` and
``dot = Ip I + Qp Q``, this is ``atan2(cross, dot)``, which equals the
difference of the two prompts' own angles. We compute it as that difference,
so the datapath needs no 64-bit products:

.. code-block:: none

   f = round16((zc - zp) mod 2^32)
   fll_data = 0:  freq_err = f                  (four-quadrant, [-0.5, 0.5))
   fll_data = 1:  freq_err = fold(f)            (two-quadrant atan(cross/dot))

``freq_err`` is 0 when ``prev_valid`` is 0, when the previous prompt is zero,
or when the selected prompt is zero (``atan2(0, 0)`` is taken as 0). In the
data form, ``dot = 0`` gives ``-0.25``, as for Costas.

Power, DLL and BOC
------------------

Powers are exact. For a 24-bit complex sum the power unit computes the 48-bit
value ``P = I^2 + Q^2`` from 16x16 partial products: with ``|I| = hI 2^16 + lI``
(``hI`` up to 128) and the same for ``Q``,

.. code-block:: none

   a = hI^2 + hQ^2,   b = hI lI + hQ lQ,   c = lI^2 + lQ^2
   u = a 2^15 + b
   P = u 2^17 + c  = ((u + (c >> 17)) << 17) | (c mod 2^17)

``prompt_power = P(selected prompt) >> 16``. Rotation does not change the
magnitude, so this is the power of the rotated prompt too. It is at most 2^31,
so the 32-bit field never saturates.

DLL
~~~

The DLL uses E and L, or VE and VL when ``dll_wide`` is 1. With ``e`` and
``l`` their exact powers:

.. code-block:: none

   k  = max(0, bitlen(e | l) - 23)
   e' = e >> k,   l' = l >> k                  (both below 2^23)
   n  = |e' - l'|,  d = e' + l'
   q  = DIV(n, d)
   t  = min((q + 1) >> 1, 32767)
   code_err = 0 if d = 0,  else (e' >= l' ? t : -t)

So ``code_err`` is ``2^15 (e - l)/(e + l)`` rounded half away from zero,
within 1 LSB, and saturated to plus or minus 32767 (for example ``l = 0`` and
``e > 0`` gives 32767).

BOC false lock
~~~~~~~~~~~~~~

``boc_false_lock`` is 1 when ``P(VE) > P(P)`` or ``P(VL) > P(P)``, strictly,
on the exact powers of the pilot sums 0, 2 and 4, whatever ``carr_data`` and
``dll_wide`` say. On a BOC signal a side peak shows up as a very early or very
late power above the prompt.

Divider
-------

``DIV(n, d)`` takes unsigned ``n <= d < 2^32`` and returns
``floor(n' 2^16 / d')`` with

.. code-block:: none

   k  = max(0, bitlen(d) - 24)
   n' = n >> k,   d' = d >> k

and returns 0 when ``d = 0``. The quotient has 17 bits (it reaches 2^16 when
``n = d``). The pipeline is a restoring divider with one quotient bit per
stage and remainders below 2^25.

Corner outputs
--------------

With ``rotate = 0`` these outputs are exact, and the unit test checks them:

.. list-table::
   :header-rows: 1

   * - Prompt ``(I, Q)``
     - ATAN2
     - COSTAS
     - NB-DPD
   * - ``(0, 0)``
     - 0
     - 0
     - 0
   * - ``(+a, 0)``
     - 0
     - 0
     - 0
   * - ``(-a, 0)``
     - -32768
     - 0
     - -32768
   * - ``(0, +a)``
     - 16384
     - -16384
     - 16384
   * - ``(0, -a)``
     - -16384
     - -16384
     - -16384
   * - ``(+a, +a)``
     - 8192
     - 8192
     - 8192
   * - ``(-a, +a)``
     - 24576
     - -8192
     - 24576
   * - ``(-a, -a)``
     - -24576
     - 8192
     - -24576
   * - ``(+a, -a)``
     - -8192
     - -8192
     - -8192

Accuracy
--------

Against double precision on the same inputs, ``phase_err`` (all three modes)
and ``freq_err`` are within 1 LSB (2^-16 cycle). The rounding gives up to half
an LSB, the CORDIC's last angle step ``A[19]`` is 0.02 LSB, and the
truncations in the iterations move the angle by less than 2^-22 rad. The
NB-DPD ratio is exact to about 2^-22 after the divider's normalisation.
``code_err`` is within 1 LSB of ``2^15 (e - l)/(e + l)``. The largest
distances that ``make test UNITS=loopdisc`` measured over its corner sweep and
random vectors are 0.52 LSB for ATAN2, Costas and NB-DPD, 0.53 LSB for the FLL
and 0.51 LSB for the DLL. The rotated prompt
is within about 2^-18 of its magnitude plus 1 LSB, because the rotation's
residual angle is at most ``A[19]`` and ``C`` differs from ``2^16/K`` by
2 parts per million.

Schedule
--------

The step list is fixed. Step 0 is the cycle after a request is accepted.

.. list-table::
   :header-rows: 1

   * - Step
     - Operation
   * - 0, 1, 2
     - CORDIC ``ROT``, ``VEC_CUR``, ``VEC_PREV``
   * - 18, 19
     - Power of the DLL's early and late sums
   * - 20, 21, 22, 23
     - Power of the selected prompt, VE, P and VL

The rotation reaches the divider 27 cycles after it was issued (24 in the
CORDIC and 3 to form ``n`` and ``d``), and the DLL division follows one cycle
later, so the divider takes two operations per request in consecutive cycles.
Every result of a request is written into its hold register between step 25
(the prompt power) and step 47 (the DLL quotient, which also triggers the
output). That window is shorter than the 32-cycle request spacing, so the
results of two requests never mix.

Tests
-----

``dv/unit/loopdisc`` drives the unit with a sweep of sign and ratio corners
(``I = Q = 0``, ``|I| = |Q|``, one component zero, full-scale sums of
``+-(2^23 - 1)`` and ``-2^23``) and random vectors, in every mode and with
random rotations, and compares every field with a double-precision
computation in the test. It also prints the NB-DPD experiment of the thesis
(1-bit input, SNR -20 dB, 4332 x 16 samples a sum, phases of 17, 73 and 90
degrees) without a pass mark. Run it with ``make test UNITS=loopdisc``.

In the experiment each 1-bit sample is ``sgn(sin(w n + theta) + u)`` with
Gaussian ``u`` at -20 dB SNR, correlated with square-wave local carriers, and
both discriminators run through the RTL on the same sums. With 400 trials for
each phase the test printed:

.. list-table::
   :header-rows: 1

   * - theta (degrees)
     - NB-DPD mean
     - NB-DPD RMS error
     - atan2 mean
     - atan2 RMS error
   * - 17
     - 21.02
     - 5.04
     - 17.03
     - 3.00
   * - 73
     - 68.96
     - 5.09
     - 72.95
     - 3.03
   * - 90
     - 89.97
     - 4.23
     - 89.98
     - 2.90

Note that at this SNR the noise smooths the sign function, so the sums
follow ``cos(theta)`` and ``sin(theta)`` rather than the triangle shapes of
the noiseless case. NB-DPD then reads about
``90 (1 - cos(theta) / (cos(theta) + sin(theta)))`` degrees on average, which
is 21.1 at 17 degrees. The bias vanishes at 0, 45 and 90 degrees, so it
bends the discriminator curve but leaves the lock point where it is.
