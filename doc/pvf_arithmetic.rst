Primary-vertex finder arithmetic specification
==============================================

This document gives every value that the primary-vertex finder computes, bit
for bit, for one event and its configuration. All arithmetic is on integers.
``>>`` is an arithmetic shift to the right (floor division by a power of two),
and ``<<`` a shift to the left. The names of configuration fields are those of
the primary-vertex finder interface specification.

Histogram fill
--------------

For a stored track with ``z0`` and the event's ``offset`` and
``width_shift`` (k):

.. code-block:: text

   bin    = (z0 - offset) >> k
   inside = 0 <= bin < BINS
   passes = quality >= quality_cut and pt >= pt_cut
   weight = min(pt, pt_saturation)

A track that passes and is inside adds ``weight`` to histogram bin ``bin``. A
track that passes and is not inside is counted as outside the histogram. The
difference ``z0 - offset`` lies in [-4095, 4095], so it needs 13 bits. Bin
``b`` covers z0 from ``offset + b * 2^k`` up to, but not including,
``offset + (b + 1) * 2^k``, in units of 0.1 mm.

Every bin is a 23-bit unsigned sum. 128 tracks of weight 65535 sum to
8,388,480, which is below 2^23, so no bin, window or histogram total can
overflow.

Peak search
-----------

With ``H[b]`` the bins of the event's histogram and W the ``window``, the sum
of the window that starts at bin ``s`` is

.. code-block:: text

   window_sum(s) = H[s] + H[s + 1] + ... + H[s + W - 1]

for every start ``s`` from 0 to ``BINS - W``. Windows that would reach past the
last bin are not considered. The peak is the start with the largest window sum,
and among equal sums the lowest start. An empty histogram therefore gives the
start 0 and the sum 0. The captured bins of the peak are ``c[i] = H[s + i]``
for ``i`` below W and ``c[i] = 0`` for ``i`` from W to 7.

Vertex
------

From the captured bins of the peak at start ``s``:

.. code-block:: text

   S = c[0] + c[1] + ... + c[7]                     (23 bits)
   N = 0 * c[0] + 1 * c[1] + ... + 7 * c[7]         (26 bits)
   valid = S > 0 and S >= min_sum

``S`` equals the window sum of the peak. The mean position ``m`` of the pt in
the window, in units of 1/256 bin, is found without a divide. For ``S = 0``,
``m = 0``. Otherwise:

.. code-block:: text

   e     = floor(log2(S))                           (0 to 22)
   f     = ((S << (22 - e)) >> 14) - 256            (8 bits after the leading one)
   R     = RECIP[f]
   m_raw = (N * R + (1 << (e + 2))) >> (e + 3)
   m     = min(m_raw, (W - 1) << 8)

The reciprocal table has 256 entries of 11 bits:

.. code-block:: text

   RECIP[f] = floor(2^20 / (513 + 2 f) + 1/2)

``RECIP[f] * 2^-(e + 11)`` is the reciprocal of the centre of the interval of
``S`` that shares ``e`` and ``f``, so ``N * R * 2^-(e + 3)`` approximates
``256 N / S``. The entries run from 2044 (``f = 0``) down to 1025
(``f = 255``). The limit on ``m`` keeps the vertex inside the window when the
approximation overshoots.

The vertex z0, in units of 0.0125 mm (0.1 mm with 3 fraction bits):

.. code-block:: text

   p  = (s << 8) + 128 + m                          (17 bits)
   z0 = (offset << 3) + (((p << k) + 16) >> 5)      (16 bits, two's complement)

This is the bin centre ``offset + (s + 1/2 + m / 256) * 2^k``, rounded to the
nearest 1/8 of 0.1 mm with halves rounded up. With S = 0 the vertex lies at the
centre of bin 0 and is not valid. A window with a nonzero sum holds a bin that
some z0 reached, so its vertex lies below 204.8 mm + 2^k units and the 16-bit
result never wraps.

The vertex beat carries ``z0``, ``s`` as ``peak_bin``, ``S`` as ``sum`` and
``valid``. It carries them for events without a valid vertex too.

Accuracy
--------

The float64 vertex of an event takes the same window (the same ``s`` and
captured bins) and computes the pt-weighted mean of the bin centres in float64:

.. code-block:: text

   z_float = offset + (s + 1/2 + N / S) * 2^k       (0.1 mm)

The target is ``|z0 / 8 - z_float| <= 1`` (0.1 mm) for every event with a
valid vertex, over every W and every ``width_shift`` that the product build
(256 bins) accepts, which is 0 to 4.
The table's relative error is at most 2^-9 from the interval and 2^-11 from
rounding, so ``m`` is within about 0.019 bin of ``256 N / S`` (m is at most 7
bins), and with the widest bins of the product (``width_shift`` 4, 1.6 mm)
``z0`` stays within about 0.04 mm of ``z_float``. Builds with fewer bins
accept wider bins, and the bound doubles with each step of ``width_shift``.
With 64 bins and ``width_shift`` 6 (6.4 mm bins) an error of 0.102 mm can be
reached (W = 8, 1 and 268 in the window's bins 5 and 7), so the target holds
for the product build only.

The vertex found by the histogram can differ from the track z0 mean by up to
half a bin, because every track counts at its bin's centre. The bin width is
therefore the resolution of the vertex, and it is a register.

Association
-----------

The eta region of a track is the number of indices ``i`` in 0 to
``region_last - 1`` for which ``|eta| >= eta_bound[i]``, where ``|eta|`` is the
magnitude of ``eta`` (2048 for -2048). The rule gives a region for any bound
values.

.. code-block:: text

   dz = abs((z0 << 3) - vertex_z0)                  (17 bits)
   pv = valid and quality >= quality_cut and dz <= dz_cut[region]

``pv`` replaces bit 42 of every stored track, of tracks outside the histogram
and tracks below the pt cut too. The ``flagged`` count of the vertex beat is
the number of the event's stored tracks with ``pv`` set.
