Lithophone-PUPPI arithmetic specification
=========================================

This document defines every value that the block computes, bit for bit, and
the float64 algorithm against which its accuracy is measured. A bit-exact model
follows the integer rules below. In them ``>>`` is an arithmetic shift to the
right that rounds toward minus infinity, ``<<`` a shift to the left, ``&`` a
bitwise and, ``floor(log2 x)`` the position of the leading one of a positive
integer, and ``round(v)`` is ``floor(v + 0.5)``. Every intermediate value is
exact unless a rule truncates it.

Alpha
-----

Alpha of a target candidate is the base-2 logarithm of the sum, in GeV^2, of
``(pt_j / dR_ij)^2`` over every charged reference ``j`` of the same event that
is kept by the window. Every target, charged or neutral, takes the charged
slots of its event as references.

Pair window
~~~~~~~~~~~

For target ``i`` and reference ``j``, with integer fields from the candidate
words:

- ``deta = eta_i - eta_j``;
- ``dphi = phi_i - phi_j``, then ``dphi - 1440`` if ``dphi >= 720`` and
  ``dphi + 1440`` if ``dphi < -720``, so that ``dphi`` lies in [-720, 719];
- ``dr2 = deta^2 + dphi^2``.

The pair is kept when all of these hold: the reference slot holds a candidate,
its ``pv`` flag is set, ``|deta| < 256``, ``|dphi| < 256`` and
``rmin_sq < dr2 < r0_sq``. Both comparisons are strict, so a target never
pairs with itself and a reference exactly at R0 is not kept.

Term
~~~~

Terms and sums use floats with an 8-bit exponent ``e`` and a mantissa ``m``
below a hidden leading one. A term has a 16-bit mantissa and the value
``2^(e - 128) * (1 + m / 2^16)``. An accumulator has a 24-bit mantissa and the
value ``2^(e - 128) * (1 + m / 2^24)``. An exponent of zero is the value zero,
and its mantissa is then zero too.

pt squared of a charged reference, with ``P = pt^2`` and ``k = floor(log2 P)``:
``e = 128 + k``, and ``m`` is the 16 bits below the leading one of ``P``,
``(P << (16 - k)) & 0xFFFF`` for ``k < 16`` and ``(P >> (k - 16)) & 0xFFFF``
otherwise.

Reciprocal of ``dr2`` of a kept pair, with ``k = floor(log2 dr2)``: the index
``i = ((dr2 << 7) >> k) & 0x7F`` selects the 7 bits below the leading one. The
table holds ``RECIP7[i] = round(2^17 * 256 / (256 + 2 i + 1)) - 2^16``, which
is the value with the smallest worst relative error over the interval that
``i`` covers.

The term of a kept pair, with ``(ep, mp)`` the reference's pt squared:

- ``M = (2^16 + mp) * (2^16 + RECIP7[i])``;
- if ``M >= 2^33``: ``m = (M >> 17) & 0xFFFF`` and ``e = ep - k``;
- otherwise: ``m = (M >> 16) & 0xFFFF`` and ``e = ep - k - 1``.

A pair that is not kept gives the term zero.

Sum
~~~

A term enters an accumulator with its exponent and its mantissa shifted left
by 8. The addition of two accumulators ``A`` and ``B``:

1. If one is zero, the result is the other.
2. Otherwise the one with the larger exponent is ``X`` and the other ``Y``
   (``X = A`` when the exponents are equal), and ``d = eX - eY``.
3. ``S = (2^24 + mX) + ((2^24 + mY) >> d)``, where the shift gives zero for
   ``d >= 25``.
4. If ``S >= 2^25``, the result is ``e = eX + 1`` and
   ``m = (S >> 1) & (2^24 - 1)``. Otherwise it is ``e = eX`` and
   ``m = S & (2^24 - 1)``.

The addition is commutative, but not associative, so the order is fixed. The
references of a phase are numbered ``r = 0`` to ``LANES - 1`` in slot order,
and reference ``r`` goes to partial sum ``2 (r mod 2) + ((r div 2) mod 2)``.
Each of the four partial sums starts at zero and adds its terms in increasing
``r``. The sum is ``(P0 + P1) + (P2 + P3)``.

Logarithm
~~~~~~~~~

A sum of zero gives the sentinel alpha -32768 (0x8000). Otherwise, with the
sum's ``e`` and ``m``:

- the index ``i = m >> 15`` selects the top 9 mantissa bits, and
  ``LOG9[i] = round(2^16 * log2(1 + (2 i + 1) / 1024))``;
- ``A = (e - 128) * 2^16 + LOG9[i] + 765507``, where 765507 is
  ``round(2^16 * log2(0.0625 / (pi/720)^2))`` and converts the sum from
  (0.25 GeV)^2 / (pi/720)^2 units to GeV^2;
- ``alpha = (A + 64) >> 7``, limited to [-32767, 32767].

Alpha is signed Q7.9, so 512 is 1.0.

Pile-up statistics
------------------

Histogram fill
~~~~~~~~~~~~~~

Each region ``r`` has 128 bins. A charged candidate stored without the ``pv``
flag and with an alpha other than the sentinel is a pile-up entry of its own
region. With the region's ``offset`` and ``width_shift`` ``s``, its bin is
``(alpha - offset) >> s``, clamped to 0 and 127.

Window and restarts
~~~~~~~~~~~~~~~~~~~

Each region holds the entries of a window of recent events and a count ``n``
of the events it holds. Event ``e`` updates every region in these steps,
before its statistics are formed:

1. Event ``e`` restarts every region when its ``window``, ``region_last``,
   ``eta_bound``, ``r0_sq`` or ``rmin_sq`` differs from that of the previous
   event accepted since the core reset. It restarts region ``r`` alone when
   the region's ``offset`` or ``width_shift`` differs. A restarted region
   has every bin and ``n`` set to zero. The first event after a core reset
   finds every region empty.
2. If ``n`` equals the event's ``window`` ``W``, the entries of region ``r``
   from event ``e - W`` are removed. Otherwise ``n`` grows by one.
3. The entries of event ``e`` in region ``r`` are added.

A region therefore holds exactly the entries of the events from the later of
``e - W + 1`` and its last restart, to ``e``.

Median
~~~~~~

With ``h[i]`` the bins after the update, ``T`` their sum and
``c[i] = h[0] + ... + h[i]``:

- ``b`` is the smallest bin with ``2 c[b] >= T``, and ``L = c[b] - h[b]``;
- ``num = T - 2 L``, which lies in 1 to ``2 h[b]``;
- with ``(k, x)`` the reciprocal index of ``h[b]`` (below),
  ``q = min(1024, (num * (2^16 + RECIP10[x])) >> (8 + k))``;
- ``median = offset + (((((b << 10) + q) << s) + 512) >> 10)``.

The median is an 18-bit signed value in units of 1/512.

The reciprocal index of a positive integer ``v`` is ``k = floor(log2 v)`` and
``x = ((v << 10) >> k) & 0x3FF``, the 10 bits below its leading one. The
table holds ``RECIP10[x] = round(2^17 * 2048 / (2048 + 2 x + 1)) - 2^16``, so
``1 / v`` is about ``(2^16 + RECIP10[x]) * 2^(-17 - k)``.

Left-side RMS
~~~~~~~~~~~~~

The moments of the bins below the median bin (``i < b``) are
``A0 = sum h[i]``, ``A1 = sum h[i] (2 i + 1)`` and
``A2 = sum h[i] (2 i + 1)^2``. With ``Mq = (b << 11) + 2 q``, the median in
half bins with 10 fraction bits,
``N = A2 * 2^20 - A1 * Mq * 2^11 + A0 * Mq^2``. ``N / A0`` is the mean squared
distance of the left entries' bin centres from the median, in half bins with
20 fraction bits, so ``RMS^2 = N * 2^(2 s) / (A0 * 2^22)`` in units of
(1/512)^2.

Fallback and floor
~~~~~~~~~~~~~~~~~~

With ``floor = max(rms_floor, 1)``:

- If ``T = 0`` or ``T < min_entries``, the region uses its fallback:
  ``median = fallback_median`` and ``rms = max(fallback_rms, floor)``. The
  fallback flag is set.
- Otherwise, if ``A0 = 0`` or ``N * 2^(2 s) < floor^2 * A0 * 2^22``, the RMS
  is raised to the floor: ``rms = floor``. The floor flag is set.
- Otherwise the measured RMS is used.

Chi-square gain
~~~~~~~~~~~~~~~

The gain ``G`` turns a squared distance from the median into a table position
with 8 fraction bits: ``G = chi_scale / RMS^2``, with ``chi_scale`` as its
16-bit register value. It is formed from ``G = P * 2^E / D`` with:

- measured RMS: ``P = chi_scale * A0``, ``D = N``, ``E = 22 - 2 s``;
- fallback or floor: ``P = chi_scale``, ``D = rms^2``, ``E = 0``.

If ``P = 0`` the gain is zero. Otherwise, with ``(k, x)`` the reciprocal index
of ``D``, ``Q = P * (2^16 + RECIP10[x])`` and ``kq = floor(log2 Q)``:
``gain_sig = Q >> (kq - 16)``, 17 bits with its leading one in bit 16, and
``gain_exp = kq - 16 - 17 - k + E``. ``G`` is ``gain_sig * 2^gain_exp``.

Weight
------

For a neutral in region ``r``, with the region's median and gain:

1. If its alpha is the sentinel, the weight is 0.
2. ``d = alpha - median``. If ``d <= 0``, the weight is 0.
3. ``ds = min(d, 65535)`` and ``X = ds^2 * gain_sig``. The position is
   ``x = X << gain_exp`` for ``gain_exp >= 0`` and ``x = X >> -gain_exp``
   otherwise, limited to 65535. A zero gain gives ``x = 0``.
4. With ``j = x >> 8`` and ``f = x & 0xFF``: the weight is ``T[255]`` if
   ``j = 255``, else ``T[j] + (((T[j + 1] - T[j]) * f) >> 8)``, where ``T``
   is the CDF bank of the event's configuration.

The weighted pt is ``(pt * w + 2^14) >> 15``. Because the table is
non-decreasing and at most 0x8000, weights lie in [0, 0x8000] and never fall
as alpha rises above the median.

Float64 algorithm
-----------------

The accuracy targets compare the block with the same algorithm computed in
float64. It takes the same integer pair window, histogram bins and table, and
differs only in arithmetic:

- ``alpha_f = log2(sum pt_j^2 / dr2) + log2(0.0625 / (pi/720)^2)``, in
  log2 GeV^2, with the sentinel where no pair is kept;
- the bin of a pile-up entry is ``floor((alpha_f - offset / 512) /
  (2^s / 512))`` clamped to 0 and 127;
- ``median_f = offset / 512 + (b + (T - 2 L) / (2 h[b])) * 2^s / 512``, with
  ``b``, ``L`` and ``T`` from the float histogram;
- ``rms_f^2 = sum_{i<b} h[i] ((i + 0.5) * 2^s / 512 + offset / 512 -
  median_f)^2 / A0``, with the same fallback and floor rules in units of
  1/512;
- ``chi2 = (alpha_f - median_f)^2 / rms_f^2`` for ``alpha_f > median_f``;
- the weight is ``T[j] + (T[j + 1] - T[j]) * f`` over 32768, with
  ``j + f = chi2 * chi_scale / 256`` and ``T[255]`` from ``j >= 255``;
- the weighted pt is ``0.25 * pt * w`` in GeV, before any cut.

Accuracy
--------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - source
     - bound on alpha, log2 units
   * - ``RECIP7`` over its interval
     - 0.0057
   * - pt squared, product and accumulation truncation
     - 0.0002
   * - ``LOG9`` at its interval's midpoint
     - 0.0014
   * - unit constant and rounding to Q7.9
     - 0.0010
   * - total against the 0.01 target
     - 0.0083

Because deltas of 256 or more are rejected, ``dr2`` is at most 130050, so the
smallest sum the block can form is about 2^-5.3 GeV^2. The lower end of the
2^-8 to 2^40 GeV^2 range is therefore reached only by the logarithm step, and
the accuracy measurement checks that step alone down to 2^-8.
