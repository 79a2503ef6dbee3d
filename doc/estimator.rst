Power estimator
===============

The power estimator turns each core's activity over a 256-cycle window into
power, current, an activity term and leakage. The method is the linear power
model of *Power Emulation and DVFS for Smart-Card Multiprocessors*, section
2.1.1, with coefficients fitted by least squares, extended by a voltage scale
and a leakage table.

Arithmetic
----------

This section fixes every result to the bit. All shifts are floor shifts of
non-negative values unless marked signed, where ``>>>`` is an arithmetic
shift (floor). ``sat(x, n)`` is ``min(x, 2^n - 1)``.

Per window, per core ``c`` on rail ``r = c / 8`` and event ``e``:

- ``count[c][e]`` is the sum of the core's activity samples over the window
  (12 bits).
- ``powered[c]`` is the number of cycles of the window in which the core was
  powered (not power-gated), 0 to 256.
- ``vsum[r]`` is the sum of the rail's voltage in force over the window's
  256 cycles and ``v2sum[r]`` the sum of its squares. The voltage in force is
  the sequencer's modelled regulator output in rail codes, which ramps during
  a slew.
- ``T[c]`` is the core's filtered temperature in the closing cycle.

The tables are those of the bank active in the cycle after the closing edge.

.. code-block:: none

   Vavg[r]  = vsum[r] >> 8
   S[r]     = sat(v2sum[r] >> 24, 16)                 UQ2.14, (Vavg/Vref)^2 averaged
   A[c]     = (sum_e coef[e] * count[c][e]) >> 8      24 bits, 2^-16 W at Vref
   Pdyn[c]  = sat((A[c] * S[r]) >> 14, 24)

   vl       = min(max(Vavg[r], 0x4000), 0xBFFF) - 0x4000
   vi, vf   = vl[14:12], vl[11:0]
   ti, tf   = T[c][9:7], T[c][6:0]
   Lij      = grid[(vi + i) * 9 + (ti + j)]            i, j in {0, 1}
   La       = L00 + (((L10 - L00) * vf) >>> 12)        signed
   Lb       = L01 + (((L11 - L01) * vf) >>> 12)        signed
   Lvt      = La  + (((Lb  - La)  * tf) >>> 7)         signed, 2^-12 W
   w[c]     = powered[c] + (((256 - powered[c]) * ret_frac) >> 8)
   leak[c]  = (Lvt * w[c]) >> 4                        2^-16 W

   P[c]     = sat(Pdyn[c] + leak[c], 24)
   R[r]     = floor(41943040000 / max(Vavg[r], 10000))  UQ3.20 per volt
   I[c]     = sat((P[c] * R[r]) >> 20, 24)

   rail_power[r]   = sum over the rail's cores of P[c]
   rail_current[r] = sum over the rail's cores of I[c]
   pkg_power       = sum over all cores of P[c]

``Lvt`` always lies between the smallest and largest of the four corner
entries, so it is a non-negative 16-bit value. The grid's voltage axis has
points at 0x4000 + 4096 k rail codes (0.4096 V plus 0.1024 V steps, k = 0 to 8)
and its temperature axis points at codes 128 k (-40 C plus 32 C steps). The
entry for voltage point ``k`` and temperature point ``m`` is ``grid[9k + m]``.

The dynamic term of a power-gated core is never forced to zero. Its activity
samples are zero while it is gated, so its counts already carry the part of
the window in which it ran. Its leakage is scaled by the powered cycles, plus
the retention fraction of leakage for the gated cycles.

The float64 form of the estimate replaces every floor shift, saturation and
interpolation rounding by exact arithmetic, with S as the window mean of
(V/Vref)^2, the bilinear interpolation done in reals and I = P / Vavg. The
accuracy target is 0.25% of full scale (256 W for power, 256 A for current)
between the two.

Voltage averaging error
-----------------------

A level or voltage change in mid-window is charged for the part of the window
it covers, because S is the window average of the square of the voltage in
force. The product of averages remains. The dynamic power of a window is the
mean over its cycles of ``a(t) s(t)``, with ``a`` the activity term rate and
``s = (V/Vref)^2``, while the estimate is ``mean(a) mean(s)``. For one change
in the window, with rates a1 and a2 and scales s1 and s2 over fractions x and
1 - x of the window, the difference is exactly
``x (1 - x) (a1 - a2) (s1 - s2)``. Because x (1 - x) is at most 1/4, the
specification's bound on the dynamic term's error is
``0.25 max(a1, a2) |s1 - s2|``, in addition to the rounding of the
fixed-point form. During a slew, s varies linearly in V over part of the
window and the same bound holds with s1 and s2 the scales at the window's
first and last cycles.
