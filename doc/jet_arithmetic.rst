Seeded-cone jet finder arithmetic specification
===============================================

This document gives every value that the seeded-cone jet finder computes, bit
for bit, for one event and its configuration. All arithmetic is on integers.
``>>`` is an arithmetic shift to the right (floor division by a power of two),
and ``<<`` a shift to the left. The names of configuration fields are those of
the seeded-cone jet finder interface specification, and ``C`` and ``J`` stand
for the parameters ``CANDIDATES`` and ``JETS``.

Kept particles
--------------

Each particle of the event that is not discarded gets its arrival index ``a``,
counting from 0 in beat order and, inside a beat, lower word first. Null words
take no index. A particle passes the cut when ``pt >= constituent_pt``. For
each passing particle the block forms two products:

.. code-block:: text

   pt_eta = pt * eta                                (28 bits, two's complement)
   pt_phi = pt * phi                                (27 bits, two's complement)

The passing particles are ordered by ``pt``, highest first, and among equal
``pt`` by ``a``, lowest first. The first ``C`` of this order are kept, in this
order, as the list ``P[0]`` to ``P[n - 1]`` with ``n = min(passing, C)``. The
rest are truncated, and ``truncated = passing - n``.

Cone loop
---------

Every kept particle starts unused. For jet ``k`` from 0 to ``J - 1``:

.. code-block:: text

   s      = the lowest index i with P[i] unused, if there is one
   found  = such an s exists and P[s].pt >= seed_pt

If ``found`` is false, jet ``k`` is null and no particle changes. Because the
list is ordered by ``pt``, every later jet is then null too. Otherwise, for
every unused ``P[i]``, the seed included:

.. code-block:: text

   deta = P[i].eta - P[s].eta                       (13 bits)
   raw  = P[i].phi - P[s].phi                       (12 bits)
   dphi = raw - 1440, wrap = down    if raw >= 720
          raw + 1440, wrap = up      if raw < -720
          raw,        wrap = none    otherwise      (11 bits, -720 to 719)
   dr2  = deta * deta + dphi * dphi                 (25 bits)
   in   = dr2 <= cone_r2

Every unused particle with ``in`` set joins jet ``k`` and becomes used. The seed
has ``dr2 = 0`` and always joins. Membership is an exact integer decision. The
``dphi`` rule is the one of the pair array of Lithophone-PUPPI, and it keeps
``dphi`` in [-720, 719] for any phi, legal or not.

After jet ``J - 1``, ``seeds_left`` is set when some ``P[i]`` is still unused
and has ``pt >= seed_pt``. The counts of the event are ``clustered``, the kept
particles in some jet, ``unclustered = n - clustered`` and ``jets_found``, the
number of jets with ``found`` set.

Jet sums
--------

For a found jet with seed ``P[s]``, over its particles ``i``:

.. code-block:: text

   S      = sum of P[i].pt                          (23 bits)
   E      = sum of P[i].pt_eta                      (35 bits, two's complement)
   F      = sum of P[i].pt_phi                      (34 bits, two's complement)
   U      = sum of P[i].pt over particles with wrap = up      (23 bits)
   D      = sum of P[i].pt over particles with wrap = down    (23 bits)
   count  = number of particles                     (1 to C)

No sum can overflow: 128 particles of pt 65535 sum to 8,388,480, below 2^23.

Jet axis
--------

The moments of the jet about its seed are exact integers:

.. code-block:: text

   M_eta = E - P[s].eta * S                         (sum of pt * deta)
   M_phi = F - P[s].phi * S + 1440 * (U - D)        (sum of pt * dphi)

Since every particle lies inside the cone, ``|deta|`` and ``|dphi|`` are at
most ``sqrt(cone_r2)``, below 363, so ``|M_eta|`` and ``|M_phi|`` are below
363 * 2^23 and fit in 33 bits. The mean offsets are found without a divide,
through a reciprocal of ``S``:

.. code-block:: text

   e      = floor(log2(S))                          (0 to 22)
   f      = ((S << (22 - e)) >> 13) - 512           (9 bits after the leading one)
   R      = RECIP[f]                                (16 bits)
   d_eta  = (M_eta * R + (1 << (e + 15))) >> (e + 16)
   d_phi  = (M_phi * R + (1 << (e + 15))) >> (e + 16)

The reciprocal table has 512 entries of 16 bits:

.. code-block:: text

   RECIP[f] = floor(2^26 / (1025 + 2 f) + 1/2)

``RECIP[f] * 2^-(e + 16)`` is the reciprocal of the centre of the interval of
``S`` that shares ``e`` and ``f``. The entries run from 65472 (``f = 0``) down
to 32784 (``f = 511``). The products ``M * R`` need 49 bits. The shift rounds
to the nearest unit, halves up.

The jet word:

.. code-block:: text

   eta       = P[s].eta + d_eta                     (12 bits)
   v         = P[s].phi + d_phi
   phi       = v - 1440  if v >= 720
               v + 1440  if v < -720
               v         otherwise                  (11 bits)
   pt        = min(S, 65535)
   saturated = S > 65535
   count     = count

``d_eta`` lies between the smallest and the largest ``deta`` of the jet's
particles (the argument is under Accuracy), so ``eta`` lies between the
smallest and the largest ``eta`` of the jet and never leaves 12 bits, and
``v`` lies in [-1386, 1385], so one step of the wrap brings ``phi`` into
[-720, 719] for any seed phi, legal or not.

Rank
----

The found jets are ordered by ``S`` (not the saturated ``pt``), highest first,
and among equal ``S`` by ``k``, lowest first. Rank ``r`` is the ``r``-th jet of
that order, and ranks from ``jets_found`` to ``J - 1`` hold null jets. Output
beat ``b`` holds rank ``2b`` in bits 63:0 and rank ``2b + 1`` in bits 127:64.

Accuracy
--------

The float64 model keeps the same particles, the same order and the same
membership, since these are exact integer decisions, and so the same ``S``
and ``count``. It computes the weighted means in float64:

.. code-block:: text

   eta_float = (sum of P[i].pt * P[i].eta) / S
   phi_float = P[s].phi + (sum of P[i].pt * dphi_i) / S

The targets are ``|eta - eta_float| <= 1`` and ``|w(phi - phi_float)| <= 1``,
where ``w`` wraps a difference into [-720, 720), for every found jet and every
``cone_r2`` from R = 0.1 to R = 1.0 (525 to 52525). Jet pt and count are
exact.

The table's relative error is at most 2^-10 from the interval and 2^-16 from
the rounding of its entries, so ``M * R * 2^-(e + 16)`` is within 0.001 of the
mean offset times its size. The mean offset is at most ``sqrt(cone_r2)``, 229.2
units at R = 1.0, so the approximation stays within 0.23 units and the
rounding adds at most 0.5. The worst case, 0.73 units, meets the target at
every radius up to the largest ``cone_r2`` that the register takes (362
units give 0.86).

The approximation never leaves the range of the offsets that it averages. An
integer mean equal to the largest offset is approximated within 0.37 and
rounds back to itself, and any smaller mean lies at least 1/S below the
largest offset and at most 0.37 above its own value, so it rounds to at most
the largest offset. The same holds at the smallest offset.
