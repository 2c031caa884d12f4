Seeded-cone jet finder interface specification
==============================================

The seeded-cone jet finder (``lpw_jet_top``) clusters the particles of one
region event into jets. An event of particles in the candidate word layout of
Lithophone-PUPPI arrives on a 128-bit AXI4-Stream slave. The block keeps the
particles that pass a pt cut, orders them by pt, and takes the highest-pt
particle not yet used as the seed of a jet. Every unused particle inside a cone
of run-time radius around the seed joins the jet. This is repeated up to
``JETS`` times. The jets leave on a 128-bit AXI4-Stream master, sorted by pt,
as a list of fixed length at a fixed latency. Configuration, status and
counters are reached through a 32-bit APB4 slave. The arithmetic is given bit
for bit in the seeded-cone jet finder arithmetic specification.

The block is usable alone. It takes the weighted output of Lithophone-PUPPI as
it is, or any source of words in the candidate word layout.

The parameters ``CANDIDATES`` (particles kept per event, 32, 64 or 128) and
``JETS`` (jets per event, an even number from 2 to 16) size the block. The
product uses 128 and 16, and every figure below is for those values unless it
names a parameter. The timing of the ports is the same for every parameter
value.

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
     - Two jet words, the higher-ranked one in bits 63:0.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of the output event.
   * - ``m_axis_tuser``
     - out
     - 19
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

The input word is the candidate word of Lithophone-PUPPI. The block reads three
of its fields and ignores the others (type, ``pv``, reserved and weight bits).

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
   * - 63:39
     - ignored
     -

A beat carries two words, taken the lower one first. A word whose ``pt`` is
zero is a null word. It is ignored completely and counted nowhere. Every other
word is a particle. A phi outside [-720, 719] is not refused, and the
arithmetic specification defines the result for it too.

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

A particle of an open event whose ``pt`` is below ``constituent_pt`` is
counted as below the cut and takes no further part. The others are the
event's candidates for clustering. Of these the block keeps the ``CANDIDATES``
that come first in pt order (highest pt first, and among equal pt in arrival
order). Every other one is counted as truncated and sets the event's
truncated flag. An event can bring up to 172 particles in its 86 cycles, so
truncation happens only past ``CANDIDATES`` particles that pass the cut.

Every accepted event receives a 16-bit sequence number. The first event after
a core reset has number 0, and each later event the next number, wrapping from
65535 to 0.

Output events
-------------

Every accepted event that is not dropped produces exactly one output event of
``JETS``/2 beats (8 in the product), with ``tlast`` on the last. The jets of
the event are sent in rank order, two a beat, the higher-ranked jet in bits
63:0. Rank order is by jet pt (the full-width sum, before saturation),
highest first, and among equal pt in the order the jets were found. The null
jets follow the found ones, so an event with fewer jets than ``JETS`` ends in
all-zero words, and an event without a jet sends ``JETS``/2 all-zero beats.
Output events leave in the order of their sequence numbers.

.. list-table:: Jet word
   :header-rows: 1
   :widths: 15 15 70

   * - bits
     - field
     - meaning
   * - 15:0
     - ``pt``
     - Jet pt, the sum of its particles' pt, 0.25 GeV a unit, saturated at
       65535.
   * - 27:16
     - ``eta``
     - Jet eta, two's complement, pi/720 a unit.
   * - 38:28
     - ``phi``
     - Jet phi, two's complement, pi/720 a unit, in [-720, 719].
   * - 46:39
     - ``count``
     - Particles in the jet, 1 to ``CANDIDATES``.
   * - 47
     - ``saturated``
     - The jet pt was above 65535 and ``pt`` holds 65535.
   * - 63:48
     - zero
     -

A found jet always has a nonzero ``pt`` and ``count``, and a null jet is all
zero, so a consumer tells them apart by ``pt``.

.. list-table:: ``m_axis_tuser``
   :header-rows: 1
   :widths: 15 20 65

   * - bits
     - field
     - meaning
   * - 15:0
     - ``seq``
     - Sequence number of the event.
   * - 16
     - ``truncated``
     - At least one particle of the event was dropped as truncated.
   * - 17
     - ``overlong``
     - The event was closed at cycle 85 without ``tlast``.
   * - 18
     - ``seeds_left``
     - After the last jet, an unused kept particle still had a pt of at least
       ``seed_pt``.

The output obeys the AXI4-Stream rules: once ``m_axis_tvalid`` is high, it and
the beat's data, ``tlast`` and ``tuser`` are held until ``m_axis_tready`` is
high.

Latency and rate
----------------

The first beat of an event is presented with ``m_axis_tvalid`` exactly 182
cycles after the event's cycle 0, when the previous events have left and the
consumer is ready. If the last beat of the preceding sent event is accepted in
cycle 181 of this event's timeline or later, the first beat is presented in
the cycle after it, so events leave back to back. The figure is the same for every
occupancy, configuration and parameter value. Each later beat of the event
follows on the next cycle while the consumer is ready. The block accepts a new
event every 86 cycles without drops while the consumer is ready.

An event's counts are added to the counters at its retire edge, the clock
edge that ends its cycle 181, whether it is sent or dropped.

Output buffer and drops
-----------------------

The output buffer holds two events. Every event, empty ones included, claims a
buffer slot 180 cycles after its cycle 0, and its jets are written into the
slot at the edge that ends that cycle. A slot stays claimed until the event's
last beat has been accepted by the consumer. If both slots are claimed at the
claim, the whole event is dropped: none of its beats appears, the
events-dropped counter counts it, and its found jets are counted as dropped.
A slot whose event's last beat is accepted in the cycle of a claim is free for
that claim. Whether an event is dropped therefore depends on the consumer's
past ``m_axis_tready`` only, never on the event's contents.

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

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 58

   * - address
     - name
     - access
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4C4A_0100.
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
     - ``CONE_R2``
     - staged
     - Bits 16:0 ``cone_r2``, the cone radius squared in (pi/720)^2 units,
       the units of ``R0_SQ`` of Lithophone-PUPPI. Reset 8404 (R = 0.4).
   * - 0x014
     - ``SEED_PT``
     - staged
     - Bits 15:0 ``seed_pt``, the smallest pt of a seed, in 0.25 GeV. Reset
       20.
   * - 0x018
     - ``CONSTITUENT_PT``
     - staged
     - Bits 15:0 ``constituent_pt``, the smallest pt of a particle that is
       kept, in 0.25 GeV. Reset 4.
   * - 0x100 to 0x13C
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
- a write to ``CONE_R2`` whose bits 16:0 are zero;
- a write to ``SEED_PT`` whose bits 15:0 are zero;
- a write to ``CONTROL`` with ``apply`` set while an apply is pending (the
  whole write is refused, ``clear`` and ``snapshot`` included);
- any access while the core is in reset, or one in flight when the core reset
  asserts (see Resets).

A ``seed_pt`` below ``constituent_pt`` is accepted and acts as
``constituent_pt``, since no kept particle is below the cut.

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

- ``PARTICLES_IN = PARTICLES_BELOW_CUT + PARTICLES_TRUNCATED +
  PARTICLES_DISCARDED + PARTICLES_CLUSTERED + PARTICLES_UNCLUSTERED``;
- ``EVENTS_IN = EVENTS_OUT + EVENTS_DROPPED``;
- ``JETS_FOUND = JETS_SENT + JETS_DROPPED``.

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
     - events with the truncated flag
   * - 0x114
     - ``EVENTS_SEEDS_LEFT``
     - events with the ``seeds_left`` flag
   * - 0x118
     - ``SNAPSHOT_SEQ``
     - snapshots performed since the core reset, bits 15:0, wrapping;
       bits 31:16 read as zero
   * - 0x11C
     - ``JETS_FOUND``
     - found jets, in sent and dropped events alike
   * - 0x120
     - ``PARTICLES_IN``
     - particles in accepted beats
   * - 0x124
     - ``PARTICLES_BELOW_CUT``
     - particles below ``constituent_pt``
   * - 0x128
     - ``PARTICLES_TRUNCATED``
     - particles that pass the cut but are not kept
   * - 0x12C
     - ``PARTICLES_DISCARDED``
     - particles in beats discarded after a forced close
   * - 0x130
     - ``PARTICLES_CLUSTERED``
     - kept particles that joined a jet
   * - 0x134
     - ``PARTICLES_UNCLUSTERED``
     - kept particles left in no jet
   * - 0x138
     - ``JETS_SENT``
     - found jets written to the output buffer
   * - 0x13C
     - ``JETS_DROPPED``
     - found jets of dropped events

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
