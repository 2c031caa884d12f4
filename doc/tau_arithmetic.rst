Tau and isolation engine arithmetic specification
=================================================

This document gives every value that the tau and isolation engine computes,
bit for bit, for one event and its configuration. All arithmetic is on
integers. The names of configuration fields are those of the tau and isolation
engine interface specification, and ``P`` and ``L`` stand for the parameters
``PARTICLES`` and ``LIST``. For a target group g (electron, muon or photon),
``enable_g``, ``pt_g``, ``inner_g``, ``outer_g`` and ``fraction_g`` are the
fields of its four registers.

Stored particles
----------------

Each particle of the event that is not discarded gets its arrival index ``a``,
counting from 0 in beat order and, inside a beat, lower word first. Null words
take no index. A particle passes the cut when ``pt >= particle_pt``. The
passing particles are stored in arrival order: the first ``P`` of them take
slots 0 to ``P`` - 1, and the rest are truncated.

.. code-block:: text

   passing   = number of particles with pt >= particle_pt
   n         = min(passing, P)                        (stored particles)
   truncated = passing - n

Stored particle ``i`` (slot ``i``) keeps bits 42:0 of its word: ``pt``,
``eta``, ``phi``, ``type`` and ``pv``. Every sum below runs over the stored
particles and over no other particle.

Seed and target candidates
--------------------------

.. code-block:: text

   seed(i)   = seed_types[type_i] = 1  and  pt_i >= seed_pt
   group(i)  = electron for type 2, muon for type 3, photon for type 5, none otherwise
   target(i) = group(i) = g is not none  and  enable_g = 1  and  pt_i >= pt_g

``seed_types`` is the 8-bit register value, whose bits 0, 6 and 7 are always
zero, so a particle of type 0, 6 or 7 is never a seed. A particle can be both
a seed candidate and a target candidate.

The seed candidates are ordered by ``pt``, highest first, and among equal
``pt`` by ``a``, lowest first. The first ``L`` of this order form the seed
list, seed 0 to seed ``K`` - 1, and the rest are truncated seeds. The target
list, target 0 to target ``T`` - 1, is formed from the target candidates in
the same way.

.. code-block:: text

   seeds_in          = number of seed candidates
   K                 = min(seeds_in, L)
   seeds_truncated   = seeds_in - K
   targets_in        = number of target candidates
   T                 = min(targets_in, L)
   targets_truncated = targets_in - T

Geometry
--------

Every cone is decided on an exact integer distance. For a centre ``c`` (a
seed or a target) and a stored particle ``i``:

.. code-block:: text

   deta = eta_i - eta_c                               (13 bits)
   raw  = phi_i - phi_c                               (12 bits)
   dphi = raw - 1440    if raw >= 720
          raw + 1440    if raw < -720
          raw           otherwise                     (11 bits, -720 to 719)
   dr2  = deta * deta + dphi * dphi                   (25 bits)

   inner(c, i)   = dr2 <= A
   annulus(c, i) = A < dr2 <= B

``A`` and ``B`` are the centre's inner and outer radius, given below for taus
and for targets. ``dr2`` is in (pi/720)^2 units, the units of the radius
registers. The ``dphi`` rule is the one of the pair array of Lithophone-PUPPI
and of the jet finder, and it keeps ``dphi`` in [-720, 719] for any phi, legal
or not. ``dr2`` is symmetric in ``c`` and ``i``.

A centre is itself a stored particle at ``dr2`` = 0, so it is in its own inner
cone for every ``A`` and never in its own annulus. A particle exactly on an
edge (``dr2`` equal to ``A`` or to ``B``) is inside that cone. With ``A`` >= ``B``
the annulus is empty. An implementation may limit ``|deta|`` to 511 before
squaring, because 511^2 lies above every radius that a 17-bit register can
hold, so no decision changes.

Taus
----

The seeds are taken in seed list order, with ``A = tau_inner`` and
``B = tau_outer``. Seed ``k`` is cleaned when an earlier seed is a tau and
holds it in its inner cone. Otherwise seed ``k`` is a tau.

.. code-block:: text

   cleaned_k = some j < k with tau_j  and  dr2(seed j, seed k) <= tau_inner
   tau_k     = not cleaned_k                          (k = 0 .. K - 1)

Only seeds are cleaned. A cleaned seed is still a stored particle and counts
in the sums of every tau whose cones hold it, and a particle can count in
several taus. For a tau with seed ``k``, over the stored particles ``i``:

.. code-block:: text

   S = sum of pt_i over i with inner(k, i)                         (23 bits)
   Q = number of i with inner(k, i) and type_i in {1, 2, 3}        (8 bits)
   I = sum of pt_i over i with annulus(k, i)                       (23 bits)
   isolated = I * 256 <= tau_fraction * S                          (31 bits each side)

No sum can overflow: 128 particles of pt 65535 sum to 8,388,480, below 2^23,
and both sides of the compare stay below 2^31. The seed is in its own inner
cone, so ``S`` is at least the seed's ``pt`` and never zero.

The tau word:

.. code-block:: text

   pt                  = min(S, 65535)                bits 15:0
   eta                 = eta of seed k                bits 27:16
   phi                 = phi of seed k                bits 38:28
   prongs              = min(Q, 7)                    bits 41:39
   isolated                                           bit 42
   pt_saturated        = S > 65535                    bit 43
   isolation_saturated = I > 65535                    bit 44
   zero                                               bits 47:45
   isolation           = min(I, 65535)                bits 63:48

The seed's eta and phi are copied as they arrived, so an illegal phi of a seed
is also the phi of its tau. With ``tau_fraction`` = 0 a tau is isolated only
when ``I`` = 0, and with ``tau_inner`` >= ``tau_outer`` every tau is isolated
with ``I`` = 0.

Isolation targets
-----------------

For target ``m`` (``m`` = 0 .. ``T`` - 1), with g the group of its type,
``A = inner_g`` and ``B = outer_g``, over the stored particles ``i``:

.. code-block:: text

   I_m      = sum of pt_i over i with annulus(m, i)                (23 bits)
   isolated = I_m * 256 <= fraction_g * pt_m                       (31 bits each side)

``pt_m`` is the target's own 16-bit ``pt``, not a cone sum. Seeds, cleaned
seeds and other targets count in ``I_m`` like any stored particle.

The target word:

.. code-block:: text

   bits 42:0           = bits 42:0 of target m's input word
   isolated                                           bit 43
   isolation_saturated = I_m > 65535                  bit 44
   zero                                               bits 47:45
   isolation           = min(I_m, 65535)              bits 63:48

Rank and output beats
---------------------

The taus are ordered by ``S`` (not the saturated ``pt``), highest first, and
among equal ``S`` by ``k``, lowest first. Rank ``r`` is the ``r``-th tau of
that order, and the ranks from the number of taus to ``L`` - 1 hold null taus.
Target entries from ``T`` to ``L`` - 1 hold null targets. A null tau and a
null target are all zero.

.. code-block:: text

   beat b,           b = 0 .. L/2 - 1:   bits 63:0 rank 2b,      bits 127:64 rank 2b + 1
   beat L/2 + b,     b = 0 .. L/2 - 1:   bits 63:0 target 2b,    bits 127:64 target 2b + 1

Counts of an event
------------------

An event adds these counts at its retire edge. ``sent`` is 1 when the event is
written to the output buffer and 0 when it is dropped, and a flag counts as 1
when set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - counter
     - increment
   * - ``EVENTS_IN``
     - 1
   * - ``EVENTS_OUT``
     - ``sent``
   * - ``EVENTS_DROPPED``
     - 1 - ``sent``
   * - ``EVENTS_OVERLONG``
     - the overlong flag
   * - ``EVENTS_TRUNCATED``
     - ``truncated`` > 0
   * - ``PARTICLES_IN``
     - the event's particles, discarded ones excepted
   * - ``PARTICLES_BELOW_CUT``
     - the event's particles with ``pt < particle_pt``, discarded ones
       excepted
   * - ``PARTICLES_TRUNCATED``
     - ``truncated``
   * - ``PARTICLES_STORED``
     - ``n``
   * - ``SEEDS_IN``
     - ``seeds_in``
   * - ``SEEDS_TRUNCATED``
     - ``seeds_truncated``
   * - ``TAUS``
     - the number of taus
   * - ``SEEDS_CLEANED``
     - ``K`` minus the number of taus
   * - ``TAUS_SENT``
     - the number of taus times ``sent``
   * - ``TAUS_DROPPED``
     - the number of taus times (1 - ``sent``)
   * - ``TAUS_ISOLATED``
     - the number of taus with ``isolated`` set
   * - ``TARGETS_IN``
     - ``targets_in``
   * - ``TARGETS_TRUNCATED``
     - ``targets_truncated``
   * - ``TARGETS_SENT``
     - ``T`` times ``sent``
   * - ``TARGETS_DROPPED``
     - ``T`` times (1 - ``sent``)
   * - ``TARGETS_ISOLATED``
     - the number of targets with ``isolated`` set

A beat discarded after a forced close adds its particles to ``PARTICLES_IN``
and ``PARTICLES_DISCARDED`` on its own edge. The flags of ``m_axis_tuser`` are
``particles_truncated`` = ``truncated`` > 0, ``seeds_truncated`` =
``seeds_truncated`` > 0 and ``targets_truncated`` = ``targets_truncated`` > 0.

Float64 answer
--------------

The transaction model gives a float64 answer beside the bit-exact one. It
keeps the same stored particles, the same lists and the same cone
memberships, because it decides every cone on the integer ``dr2`` in
(pi/720)^2 units, which float64 holds exactly. A distance in radians would
round, and would place some of the particles that lie exactly on a cone edge
on the wrong side. The model forms the sums ``S`` and ``I`` in float64, and it
decides isolation by the ratio ``I / S`` against ``tau_fraction / 256`` for a
tau and ``I_m / pt_m`` against ``fraction_g / 256`` for a target.

The target is that every field of every tau word and every target word is
exact against the float64 answer. Every pt is a multiple of 0.25 GeV below
2^14 GeV, so the sums are exact in float64, whether they are formed in units
or in GeV. The fraction over 256 is exact in float64 and below 1. A ratio that
is not equal to it differs from it by at least 1 / (256 d), with ``d`` the
divisor (``S`` or ``pt_m``) in 0.25 GeV units, which is above 2^-31 and far
above the rounding of a float64 quotient near 1. The rounded ratio therefore
lies on the same side, and it decides every isolation as the integer compare
does.
