Tau and isolation engine interface specification
================================================

The tau and isolation engine (``lpw_tau_top``) finds hadronic tau candidates
in one region event and measures the isolation of its electrons, muons and
photons. An event of particles in the candidate word layout of
Lithophone-PUPPI arrives on a 128-bit AXI4-Stream slave. The block stores the
particles that pass a pt cut in arrival order. The highest-pt particles of the
seed types (charged hadrons after reset) seed taus. A tau's pt is the pt in a
small signal cone around its seed, its prong count is the number of charged
particles in that cone, and its isolation is the pt in the annulus out to an
isolation cone. A seed that lies in the signal cone of an earlier tau is
cleaned and gives no tau. The highest-pt electrons, muons and photons are
isolation targets, and each target's isolation is the pt in an annulus with
the radii of its type. The taus, sorted by pt, and the targets leave on a
128-bit AXI4-Stream master as one output event of fixed length at a fixed
latency. Configuration, status and counters are reached through a 32-bit
APB4 slave. The arithmetic is given bit for bit in the tau and isolation
engine arithmetic specification.

The block is usable alone. It takes the weighted output of Lithophone-PUPPI as
it is, or any source of words in the candidate word layout.

The parameters ``PARTICLES`` (particles stored per event, 32, 64 or 128) and
``LIST`` (entries of the seed list, of the target list and of the tau rank, 4,
8 or 16) size the block. The product uses 128 and 16, and every figure below
is for those values unless it names a parameter. The timing of the ports is
the same for every parameter value.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - function
   * - ``clk``
     - in
     - 1
     - Core clock, 575 MHz. Both streams and the whole datapath run on it.
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous assertion. It is also ARESETn of
       both streams.
   * - ``pclk``
     - in
     - 1
     - APB clock, asynchronous to ``clk``, up to 575 MHz.
   * - ``presetn``
     - in
     - 1
     - APB reset, active low, asynchronous assertion.
   * - ``s_axis_tvalid``
     - in
     - 1
     - Input beat valid.
   * - ``s_axis_tready``
     - out
     - 1
     - Input beat accepted when high together with ``s_axis_tvalid``.
   * - ``s_axis_tdata``
     - in
     - 128
     - Two candidate words, the lower one in bits 63:0.
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of the event.
   * - ``m_axis_tvalid``
     - out
     - 1
     - Output beat valid.
   * - ``m_axis_tready``
     - in
     - 1
     - Consumer ready.
   * - ``m_axis_tdata``
     - out
     - 128
     - Two tau words or two target words (see Output events).
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of the output event.
   * - ``m_axis_tuser``
     - out
     - 20
     - Event sequence number and flags, on every beat of the event.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``paddr``
     - in
     - 12
     - Byte address.
   * - ``pwdata``
     - in
     - 32
     - Write data.
   * - ``pstrb``
     - in
     - 4
     - Write strobes. Only a full-word write is accepted.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``prdata``
     - out
     - 32
     - Read data, valid with ``pready`` on a read without error.
   * - ``pready``
     - out
     - 1
     - Transfer complete.
   * - ``pslverr``
     - out
     - 1
     - Transfer refused, valid with ``pready``.

Input word
----------

The input word is the candidate word of Lithophone-PUPPI. The block reads five
of its fields and ignores the reserved and weight bits.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - bits
     - field
     - meaning
   * - 15:0
     - ``pt``
     - Transverse momentum, unsigned, 0.25 GeV a unit. Zero marks a null
       word.
   * - 27:16
     - ``eta``
     - Pseudorapidity, two's complement, pi/720 a unit, -2048 to 2047.
   * - 38:28
     - ``phi``
     - Azimuth, two's complement, pi/720 a unit. Legal values lie in
       [-720, 719].
   * - 41:39
     - ``type``
     - Particle type, see below.
   * - 42
     - ``pv``
     - Primary-vertex flag. Passed on unchanged in the target word and
       otherwise unused.
   * - 63:43
     - ignored
     -

.. list-table::
   :header-rows: 1
   :widths: 10 20 14 20 36

   * - type
     - particle
     - charged
     - target group
     - seed
   * - 1
     - charged hadron
     - yes
     - none
     - when ``seed_types`` bit 1 is set
   * - 2
     - electron
     - yes
     - electron
     - when ``seed_types`` bit 2 is set
   * - 3
     - muon
     - yes
     - muon
     - when ``seed_types`` bit 3 is set
   * - 4
     - neutral hadron
     - no
     - none
     - when ``seed_types`` bit 4 is set
   * - 5
     - photon
     - no
     - photon
     - when ``seed_types`` bit 5 is set
   * - 0, 6, 7
     - illegal
     - no
     - none
     - never

A beat carries two words, taken the lower one first. A word whose ``pt`` is
zero is a null word. It is ignored completely and counted nowhere. Every other
word is a particle. A phi outside [-720, 719] and an illegal type are not
refused, and the arithmetic specification defines the result for them too. A
particle of an illegal type is stored and counts in the sums like any other,
but it is never a seed, a target or a charged particle.

Input events
------------

An event starts with the first beat accepted after reset or after the previous
event's ``tlast``, and this beat defines the event's cycle 0. Its beats may come
with any gaps. The event closes at the beat that carries ``tlast``, or at the
end of cycle 85 if no ``tlast`` was accepted in cycles 0 to 85. In the second
case the event carries the overlong flag, and every later beat up to and
including the one with ``tlast`` is accepted and discarded, and its particles
are counted as discarded.

``s_axis_tready`` is high at all times except these:

- while the core is in reset (see Resets);
- while the block waits for a first beat and fewer than 86 cycles have passed
  since the previous event's cycle 0. A first beat is therefore accepted at
  the earliest on the previous event's cycle 86.

A particle of an open event whose ``pt`` is below ``particle_pt`` is counted
as below the cut and takes no further part. The others are stored in arrival
order: the first ``PARTICLES`` take slots 0 to ``PARTICLES`` - 1, and every
later one is counted as truncated and sets the event's ``particles_truncated``
flag. An event can bring up to 172 particles in its 86 cycles, so truncation
happens only past ``PARTICLES`` particles that pass the cut.

A stored particle is a seed candidate when the bit of its type is set in
``seed_types`` and its ``pt`` is at least ``seed_pt``. It is a target
candidate when its type has a target group, that group is enabled and its
``pt`` is at least the group's threshold. A particle can be both. The seed
list holds the first ``LIST`` seed candidates in pt order (highest pt first,
and among equal pt in arrival order), and the target list holds the first
``LIST`` target candidates in the same order. Every other candidate is
counted as truncated and sets the event's ``seeds_truncated`` or
``targets_truncated`` flag.

Every accepted event receives a 16-bit sequence number. The first event after
a core reset has number 0, and each later event the next number, wrapping from
65535 to 0.

Output events
-------------

Every accepted event that is not dropped produces exactly one output event of
``LIST`` beats (16 in the product), with ``tlast`` on the last. Beats 0 to
``LIST``/2 - 1 carry the taus in rank order, two a beat, the higher-ranked tau
in bits 63:0, and null taus follow the last tau. Beats ``LIST``/2 to
``LIST`` - 1 carry the targets in the order of the target list, two a beat,
the lower list entry in bits 63:0, and null targets follow the last target.
Rank order is by tau pt (the full-width sum, before saturation), highest
first, and among equal pt in the order of the seed list. An event without a
tau or without a target sends all-zero words in that half. Output events leave
in the order of their sequence numbers.

.. list-table:: Tau word
   :header-rows: 1
   :widths: 15 22 63

   * - bits
     - field
     - meaning
   * - 15:0
     - ``pt``
     - Tau pt, the sum of the pt in its signal cone, seed included, 0.25 GeV
       a unit, saturated at 65535.
   * - 27:16
     - ``eta``
     - The seed's eta.
   * - 38:28
     - ``phi``
     - The seed's phi, as it arrived.
   * - 41:39
     - ``prongs``
     - Charged particles in the signal cone, the seed among them when it is
       charged, saturated at 7.
   * - 42
     - ``isolated``
     - The isolation is at most ``tau_fraction``/256 of the tau pt, both
       taken at full width.
   * - 43
     - ``pt_saturated``
     - The tau pt was above 65535 and ``pt`` holds 65535.
   * - 44
     - ``isolation_saturated``
     - The isolation was above 65535 and ``isolation`` holds 65535.
   * - 47:45
     - zero
     -
   * - 63:48
     - ``isolation``
     - The sum of the pt in the annulus between the signal cone and the
       isolation cone, 0.25 GeV a unit, saturated at 65535.

.. list-table:: Target word
   :header-rows: 1
   :widths: 15 22 63

   * - bits
     - field
     - meaning
   * - 42:0
     - ``pt``, ``eta``, ``phi``, ``type``, ``pv``
     - Bits 42:0 of the target's input word, unchanged.
   * - 43
     - ``isolated``
     - The isolation is at most ``fraction``/256 of the target's ``pt``,
       with the fraction of its type's group.
   * - 44
     - ``isolation_saturated``
     - The isolation was above 65535 and ``isolation`` holds 65535.
   * - 47:45
     - zero
     -
   * - 63:48
     - ``isolation``
     - The sum of the pt in the target's annulus, 0.25 GeV a unit, saturated
       at 65535.

A tau and a target always have a nonzero ``pt``, and a null tau and a null
target are all zero, so a consumer tells them apart by ``pt``.

.. list-table:: ``m_axis_tuser``
   :header-rows: 1
   :widths: 15 25 60

   * - bits
     - field
     - meaning
   * - 15:0
     - ``seq``
     - Sequence number of the event.
   * - 16
     - ``overlong``
     - The event was closed at cycle 85 without ``tlast``.
   * - 17
     - ``particles_truncated``
     - At least one particle of the event was dropped as truncated.
   * - 18
     - ``seeds_truncated``
     - At least one seed candidate of the event was left out of the seed
       list.
   * - 19
     - ``targets_truncated``
     - At least one target candidate of the event was left out of the target
       list.

The output obeys the AXI4-Stream rules: once ``m_axis_tvalid`` is high, it and
the beat's data, ``tlast`` and ``tuser`` are held until ``m_axis_tready`` is
high.

Latency and rate
----------------

The first beat of an event is presented with ``m_axis_tvalid`` exactly 174
cycles after the event's cycle 0, when the previous events have left and the
consumer is ready. If the last beat of the preceding sent event is accepted in
cycle 173 of this event's timeline or later, the first beat is presented in
the cycle after it, so events leave back to back. The figure is the same for
every occupancy, configuration and parameter value, and the specification's
limit for it is 180 cycles. Each later beat of the event follows on the next
cycle while the consumer is ready. The block accepts a new event every 86
cycles without drops while the consumer is ready.

An event's counts are added to the counters at its retire edge, the clock
edge that ends its cycle 173, whether it is sent or dropped.

Output buffer and drops
-----------------------

The output buffer holds two events. Every event, empty ones included, claims a
buffer slot 172 cycles after its cycle 0, and its taus and targets are written
into the slot at the edge that ends that cycle. A slot stays claimed until the
event's last beat has been accepted by the consumer. If both slots are claimed
at the claim, the whole event is dropped: none of its beats appears, the
events-dropped counter counts it, and its taus and its kept targets are
counted as dropped. A slot whose event's last beat is accepted in the cycle of
a claim is free for that claim. Whether an event is dropped therefore depends
on the consumer's past ``m_axis_tready`` only, never on the event's contents.

Configuration
-------------

The registers of the configuration are staged. A write changes the staged
copy only. Writing 1 to ``CONTROL.apply`` makes the apply pending. At the next
event boundary, which is the next first beat accepted after the cycle in which
the core performed the apply, the staged copy becomes the active one, the
pending flag clears, and ``APPLY_EVENT`` takes the sequence number of that
event. That event and every later one use the new configuration. Every event
uses one configuration from its first to its last step.

Where requests meet:

- An apply performed in the same core cycle as a first beat takes effect at
  the following event.
- A staged write while an apply is pending is refused with PSLVERR and changes
  nothing. Software therefore reads ``STATUS.apply_pending`` or
  ``APPLY_EVENT`` before it stages the next change.
- A staged write or an apply on the cycle of an event's last beat has no
  effect on that event, because the boundary is the next first beat.
- A second apply while one is pending is refused with PSLVERR.

Register map
------------

Addresses are byte addresses. Every register is 32 bits. Fields not listed
read as zero and ignore writes. Staged registers read back the staged value.
Radii are squared distances in (pi/720)^2 units, the units of ``R0_SQ`` of
Lithophone-PUPPI, thresholds are in 0.25 GeV, and fractions are in units of
1/256. The three target groups, electron from 0x030, muon from 0x040 and
photon from 0x050, each have the same four registers at offsets 0x0, 0x4, 0x8
and 0xC.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - address
     - name
     - access
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4C54_0100.
   * - 0x004
     - ``CONTROL``
     - WO
     - Bit 0 ``apply``: 1 requests an apply. Bit 1 ``clear``: 1 clears every
       counter. Bit 2 ``snapshot``: 1 copies every counter into the counter
       registers. Reads are refused.
   * - 0x008
     - ``STATUS``
     - RO
     - Bit 0 ``apply_pending``.
   * - 0x00C
     - ``APPLY_EVENT``
     - RO
     - Bits 15:0 the sequence number of the event at which the last apply took
       effect. Bit 16 set once an apply has taken effect since the core
       reset.
   * - 0x010
     - ``PARTICLE_PT``
     - staged
     - Bits 15:0 ``particle_pt``, the smallest pt of a particle that can
       be stored. Reset 4.
   * - 0x014
     - ``SEED_TYPES``
     - staged
     - Bits 5:1 ``seed_types``, one bit a particle type, register bit t
       for type t. A stored particle can be a seed only when the bit of its
       type is set. Bits 0, 6 and 7 read as zero, so an illegal type is never
       a seed. The register resets to 0x02 (charged hadrons).
   * - 0x018
     - ``SEED_PT``
     - staged
     - Bits 15:0 ``seed_pt``, the smallest pt of a seed. Reset 20.
   * - 0x01C
     - ``TAU_INNER``
     - staged
     - Bits 16:0 ``tau_inner``, the radius of the tau signal cone. Reset 525
       (R = 0.1).
   * - 0x020
     - ``TAU_OUTER``
     - staged
     - Bits 16:0 ``tau_outer``, the radius of the tau isolation cone. Reset
       8404 (R = 0.4).
   * - 0x024
     - ``TAU_FRACTION``
     - staged
     - Bits 7:0 ``tau_fraction``, the largest isolation of an isolated tau
       as a fraction of its pt. Reset 64 (0.25).
   * - 0x030
     - ``ELECTRON_PT``
     - staged
     - Bits 15:0 ``pt``, the smallest pt of an electron target. Bit 16
       ``enable``: 1 makes electrons targets. Reset 40 with ``enable`` set.
   * - 0x034
     - ``ELECTRON_INNER``
     - staged
     - Bits 16:0 ``inner``, the radius of an electron's veto cone. Reset 47
       (R = 0.03).
   * - 0x038
     - ``ELECTRON_OUTER``
     - staged
     - Bits 16:0 ``outer``, the radius of an electron's isolation cone.
       Reset 8404 (R = 0.4).
   * - 0x03C
     - ``ELECTRON_FRACTION``
     - staged
     - Bits 7:0 ``fraction``, the largest isolation of an isolated electron
       as a fraction of its pt. Reset 26 (0.10).
   * - 0x040
     - ``MUON_PT``
     - staged
     - Bits 15:0 ``pt``, the smallest pt of a muon target. Bit 16
       ``enable``: 1 makes muons targets. Reset 20 with ``enable`` set.
   * - 0x044
     - ``MUON_INNER``
     - staged
     - Bits 16:0 ``inner``, the radius of a muon's veto cone. Reset 5
       (R = 0.01).
   * - 0x048
     - ``MUON_OUTER``
     - staged
     - Bits 16:0 ``outer``, the radius of a muon's isolation cone. Reset
       8404 (R = 0.4).
   * - 0x04C
     - ``MUON_FRACTION``
     - staged
     - Bits 7:0 ``fraction``, the largest isolation of an isolated muon as a
       fraction of its pt. Reset 51 (0.20).
   * - 0x050
     - ``PHOTON_PT``
     - staged
     - Bits 15:0 ``pt``, the smallest pt of a photon target. Bit 16
       ``enable``: 1 makes photons targets. Reset 40 with ``enable`` set.
   * - 0x054
     - ``PHOTON_INNER``
     - staged
     - Bits 16:0 ``inner``, the radius of a photon's veto cone. Reset 47
       (R = 0.03).
   * - 0x058
     - ``PHOTON_OUTER``
     - staged
     - Bits 16:0 ``outer``, the radius of a photon's isolation cone. Reset
       8404 (R = 0.4).
   * - 0x05C
     - ``PHOTON_FRACTION``
     - staged
     - Bits 7:0 ``fraction``, the largest isolation of an isolated photon as
       a fraction of its pt. Reset 26 (0.10).
   * - 0x100 to 0x158
     - counter registers
     - RO
     - The last snapshot of the counters, at the addresses listed under
       Counters.

An access is refused with PSLVERR in these cases, and then a write changes
nothing and a read returns zero:

- the address is not listed above or is not a multiple of 4;
- a write has ``pstrb`` other than 0xF;
- a write to a read-only register;
- a read of ``CONTROL``;
- a write to a staged register while an apply is pending (``CONTROL`` is not
  staged, so a ``clear`` alone is accepted);
- a write to ``CONTROL`` with ``apply`` set while an apply is pending (the
  whole write is refused, ``clear`` and ``snapshot`` included);
- any access while the core is in reset, or one in flight when the core reset
  asserts (see Resets).

No value of a staged field is refused. A radius of zero, an inner radius
above the outer one, a fraction of zero and any threshold are legal, and the
arithmetic specification gives the result of each. A ``seed_pt`` or a target
threshold below ``particle_pt`` is accepted and acts as ``particle_pt``, since
every seed and target is a stored particle.

Counters
--------

Every counter is 32 bits, counts from zero after a core reset and wraps
modulo 2^32. Software reads the counters through a snapshot. Writing 1 to
``CONTROL.snapshot`` copies every counter into its counter register at one
``clk`` edge, the edge at which the core performs the write, and the counter
registers hold those values until the next snapshot. The copy holds every
increment made before that edge and none made at it or later. The counter
registers read as zero after a core reset until the first snapshot.

``SNAPSHOT_SEQ`` is not a counter. It is a 16-bit number that increments at
every snapshot edge and wraps from 65535 to 0, so it reads the number of
snapshots since the core reset, the one that loaded the counter registers
included. A clear does not change it.

``CONTROL.clear`` restarts every counter at the edge at which the core
performs the write: from that edge each counter holds only the increments made
at that edge and later. The counter registers are not changed by a clear. A
write with both ``clear`` and ``snapshot`` set copies the values from before
the clear, so software can read and restart the counters without losing or
repeating an increment.

The edge at which the core performs a write lies between the access's setup
phase and the rising ``pready`` that completes it. Which edge in that window
it is, and therefore which retire or discard edges fall before it, is not
specified. A snapshot equals the counters at one edge of that window.

An event's counts, except those of discarded beats, are all added at its
retire edge (see Latency and rate). The particles of a beat discarded after a
forced close are added to ``PARTICLES_IN`` and ``PARTICLES_DISCARDED``
together, at one edge three cycles after the edge at which the beat is
accepted. So every snapshot balances exactly, modulo 2^32, whenever it is
taken:

- ``EVENTS_IN = EVENTS_OUT + EVENTS_DROPPED``;
- ``PARTICLES_IN = PARTICLES_BELOW_CUT + PARTICLES_TRUNCATED +
  PARTICLES_DISCARDED + PARTICLES_STORED``;
- ``SEEDS_IN = SEEDS_TRUNCATED + TAUS + SEEDS_CLEANED``;
- ``TAUS = TAUS_SENT + TAUS_DROPPED``;
- ``TARGETS_IN = TARGETS_TRUNCATED + TARGETS_SENT + TARGETS_DROPPED``.

A clear keeps the balance, because the increments of any one edge balance by
themselves. Events cut off by a core reset are never counted, and the reset
sets every counter, every counter register and ``SNAPSHOT_SEQ`` to zero.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - address
     - name
     - counts
   * - 0x100
     - ``EVENTS_IN``
     - accepted events
   * - 0x104
     - ``EVENTS_OUT``
     - events written to the output buffer
   * - 0x108
     - ``EVENTS_DROPPED``
     - events dropped at the claim
   * - 0x10C
     - ``EVENTS_OVERLONG``
     - events closed at cycle 85
   * - 0x110
     - ``EVENTS_TRUNCATED``
     - events with the ``particles_truncated`` flag
   * - 0x114
     - ``SNAPSHOT_SEQ``
     - snapshots performed since the core reset, bits 15:0, wrapping;
       bits 31:16 read as zero
   * - 0x118
     - ``PARTICLES_IN``
     - particles in accepted beats
   * - 0x11C
     - ``PARTICLES_BELOW_CUT``
     - particles below ``particle_pt``
   * - 0x120
     - ``PARTICLES_TRUNCATED``
     - particles that pass the cut but are not stored
   * - 0x124
     - ``PARTICLES_DISCARDED``
     - particles in beats discarded after a forced close
   * - 0x128
     - ``PARTICLES_STORED``
     - stored particles
   * - 0x12C
     - ``SEEDS_IN``
     - seed candidates
   * - 0x130
     - ``SEEDS_TRUNCATED``
     - seed candidates left out of the seed list
   * - 0x134
     - ``TAUS``
     - taus, in sent and dropped events alike
   * - 0x138
     - ``SEEDS_CLEANED``
     - seeds of the seed list that were cleaned
   * - 0x13C
     - ``TAUS_SENT``
     - taus of events written to the output buffer
   * - 0x140
     - ``TAUS_DROPPED``
     - taus of dropped events
   * - 0x144
     - ``TAUS_ISOLATED``
     - taus with the ``isolated`` flag, in sent and dropped events alike
   * - 0x148
     - ``TARGETS_IN``
     - target candidates
   * - 0x14C
     - ``TARGETS_TRUNCATED``
     - target candidates left out of the target list
   * - 0x150
     - ``TARGETS_SENT``
     - targets of the target list in events written to the output buffer
   * - 0x154
     - ``TARGETS_DROPPED``
     - targets of the target list in dropped events
   * - 0x158
     - ``TARGETS_ISOLATED``
     - targets of the target list with the ``isolated`` flag, in sent and
       dropped events alike

Resets
------

Both resets assert asynchronously and are released through a synchronizer in
their own clock domain.

A core reset alone empties the pipeline and drops every event in flight. An
output event in progress is cut off without ``tlast``. The counters, the
sequence number and the configuration (staged and active) return to their reset
values, and no apply is pending. ``s_axis_tready`` and ``m_axis_tvalid`` are
low from the assertion of ``rst_n`` until the core has left reset,
``s_axis_tready`` rises at most 16 ``clk`` cycles after ``rst_n`` rises, and
the first beat accepted after it starts a new event. Because ``rst_n`` is
ARESETn of both streams, the upstream link and the consumer reset with the
core. While the core is in reset, the APB side answers every access itself with
PSLVERR, and an access in flight when the core reset asserts also completes
with PSLVERR. An access is in flight from the start of its setup phase until
the ``pclk`` edge at which its ``pready`` is sampled. The core may already have
performed such an access, but the reset returns every register that it could
have changed to its reset value, and only events that left before the reset can
have used a configuration that it applied. The core's answer is cleared as soon
as the reset reaches the APB side, so only a reset that asserts within the
output delay of the APB ports before that edge can be missed. After the core
reset ends, the APB side answers with PSLVERR until the core is ready to take
accesses again, which is at most 16 ``pclk`` cycles plus 16 ``clk`` cycles
after ``rst_n`` rises. The first access after that is performed normally.

An APB reset alone abandons the access in flight on the APB side and leaves the
datapath and the configuration untouched. While ``presetn`` is low,
``pready``, ``pslverr`` and ``prdata`` are low. Until the two halves of the
bridge agree on their state again, which takes at most 16 ``pclk`` plus 16
``clk`` cycles after ``presetn`` rises, an access is answered with PSLVERR
and not performed. Later accesses are performed normally. An access that had
already reached the core is performed exactly once. No access is ever
performed twice or without a request, and an access started after the APB
reset ends is never answered with the result of an earlier one.

Both resets together behave as a core reset.
