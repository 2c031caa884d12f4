Primary-vertex finder interface specification
=============================================

The primary-vertex finder (``lpw_pvf_top``) finds the primary vertex of one
event from the z0 of its tracks and flags the tracks that come from it. An
event of up to 128 tracks arrives on a 128-bit AXI4-Stream slave. The block
fills the pt of the good tracks into a histogram in z0, finds the window of
adjacent bins with the largest pt sum, takes the pt-weighted mean of the bin
centres in that window as the vertex z0, and sets the ``pv`` flag of every
track close enough to it. It sends a vertex beat and then every stored track
on a 128-bit AXI4-Stream master, at a fixed latency. Configuration, status
and counters are reached through a 32-bit APB4 slave. The arithmetic is given
bit for bit in the primary-vertex finder arithmetic specification.

The block is usable alone. Its track word keeps the candidate word layout of
Lithophone-PUPPI, so a merge stage outside the block can pass its tracks on
to Lithophone-PUPPI's charged input.

The parameters ``TRACKS`` (tracks stored per event, a multiple of 8 from 16
to 128) and ``BINS`` (histogram bins, a power of two from 64 to 256) size the
block. The product uses 128 and 256, and every figure below is for those
values unless it names a parameter. The timing of the ports is the same for
every parameter value.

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
     - Two track words, the lower one in bits 63:0.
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
     - Two output words, the lower one in bits 63:0.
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

Track word
----------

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
     - Pseudorapidity, two's complement, pi/720 a unit.
   * - 38:28
     - ``phi``
     - Azimuth, two's complement. Carried through unchanged.
   * - 41:39
     - ``type``
     - Particle type. Carried through unchanged.
   * - 42
     - ``pv``
     - Primary-vertex flag. Ignored on input and rewritten on output.
   * - 45:43
     - ``quality``
     - Track quality, unsigned, 0 to 7.
   * - 47:46
     - reserved
     - Carried through unchanged.
   * - 59:48
     - ``z0``
     - Longitudinal impact parameter, two's complement, 0.1 mm a unit,
       -2048 to 2047 (-204.8 mm to 204.7 mm).
   * - 63:60
     - reserved
     - Carried through unchanged.

A beat carries two words, handled the lower one first. A word whose ``pt`` is
zero is a null word. It is ignored completely: it takes no slot and is counted
nowhere, whatever its other fields hold. Every other word is a track, whatever
its type and phi.

Input events
------------

An event starts with the first beat accepted after reset or after the previous
event's ``tlast``, and this beat defines the event's cycle 0. Its beats may come
with any gaps. The event closes at the beat that carries ``tlast``, or at the
end of cycle 85 if no ``tlast`` was accepted in cycles 0 to 85. In the second
case the event carries the overlong flag, and every later beat up to and
including the one with ``tlast`` is accepted, discarded and counted.

``s_axis_tready`` is high at all times except these:

- while the core is in reset (see Resets);
- while the block waits for a first beat and fewer than 86 cycles have passed
  since the previous event's cycle 0. A first beat is therefore accepted at
  the earliest on the previous event's cycle 86.

Each track of an open event takes the next free slot, from slot 0, so the
slots hold the tracks in input order. Once ``TRACKS`` slots are taken, every
later track of the event is dropped, counted as truncated, and sets the
event's truncated flag. The tracks of a discarded beat are counted as
discarded.

Every stored track is checked against the cuts of the event's configuration.
A track passes when its ``quality`` is at least ``quality_cut`` and its ``pt``
at least ``pt_cut``. A track that passes is filled into the histogram bin of
its z0 with the weight min(``pt``, ``pt_saturation``), unless its bin lies
outside the ``BINS`` bins, in which case it is counted as outside the
histogram. Every stored track is sent, whether or not it was filled.

Every accepted event receives a 16-bit sequence number. The first event after
a core reset has number 0, and each later event the next number, wrapping from
65535 to 0.

Output events
-------------

Every accepted event that is not dropped produces exactly one output event: a
vertex beat, then every stored track in slot order, two a beat. A track leaves
with its ``pv`` flag set as defined in the arithmetic specification and every
other bit as it arrived. The first track of a beat is in bits 63:0. An odd
count leaves the upper word of the last beat zero. An event without a stored
track sends its vertex beat alone. ``tlast`` marks the event's last beat, so
an event sends 1 to 1 + ``TRACKS``/2 beats. Output events leave in the order
of their sequence numbers.

.. list-table:: Vertex beat, lower word (bits 63:0)
   :header-rows: 1
   :widths: 15 20 65

   * - bits
     - field
     - meaning
   * - 15:0
     - zero
     - Keeps the word null for a consumer that parses candidates.
   * - 31:16
     - ``z0``
     - Vertex z0, two's complement with 3 fraction bits, 0.0125 mm a unit.
   * - 39:32
     - ``peak_bin``
     - First bin of the winning window.
   * - 40
     - ``valid``
     - The event has a vertex.
   * - 63:41
     - zero
     -

.. list-table:: Vertex beat, upper word (bits 127:64)
   :header-rows: 1
   :widths: 15 20 65

   * - bits
     - field
     - meaning
   * - 15:0
     - zero
     - Keeps the word null.
   * - 38:16
     - ``sum``
     - Window pt sum S, 0.25 GeV a unit.
   * - 39
     - zero
     -
   * - 47:40
     - ``filled``
     - Tracks filled into the histogram.
   * - 55:48
     - ``flagged``
     - Tracks with ``pv`` set.
   * - 63:56
     - zero
     -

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
     - At least one track of the event was dropped as truncated.
   * - 17
     - ``overlong``
     - The event was closed at cycle 85 without ``tlast``.
   * - 18
     - ``vertex``
     - The beat is the vertex beat.

The output obeys the AXI4-Stream rules: once ``m_axis_tvalid`` is high, it and
the beat's data, ``tlast`` and ``tuser`` are held until ``m_axis_tready`` is
high.

Latency and rate
----------------

The vertex beat of an event is presented with ``m_axis_tvalid`` exactly 168
cycles after the event's cycle 0, when the previous events have left and the
consumer is ready. If the last beat of the preceding sent event is accepted in
cycle 167 of this event's timeline or later, the vertex beat is presented in
the cycle after it, so events leave back to back. The figure is the same for
every occupancy, configuration and parameter value. Each later beat of the
event follows on the next cycle while the consumer is ready. The block accepts
a new event every 86 cycles without drops while the consumer is ready.

An event's counts are added to the counters at its retire edge, the clock
edge that ends its cycle 166, whether it is sent or dropped. The vertex registers take
the event's vertex at the same edge.

Output buffer and drops
-----------------------

The output buffer holds two events. Every event, empty ones included, claims a
buffer slot 141 cycles after its cycle 0. A slot stays claimed until the
event's last beat has been accepted by the consumer. If both slots are claimed
at the claim, the whole event is dropped: none of its beats appears, the
events-dropped counter counts it, and its stored tracks are counted as
dropped. A slot whose event's last beat is accepted in the cycle of a claim is
free for that claim. Whether an event is dropped therefore depends on the
consumer's past ``m_axis_tready`` and on the lengths of the earlier events,
never on the event's own contents.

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
     - 0x4C56_0100.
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
     - ``HIST``
     - staged
     - Bits 11:0 ``offset``, the low edge of bin 0 in 0.1 mm, two's
       complement. Bits 18:16 ``width_shift``, the bin width is
       2^width_shift units of 0.1 mm. Reset -2048 and 4.
   * - 0x014
     - ``WINDOW``
     - staged
     - Bits 3:0 ``window`` W, the bins in a window, 1 to 8. Reset 3.
   * - 0x018
     - ``TRACK_CUT``
     - staged
     - Bits 2:0 ``quality_cut``. Bits 31:16 ``pt_cut`` in 0.25 GeV. Reset 1
       and 8.
   * - 0x01C
     - ``PT_SATURATION``
     - staged
     - Bits 15:0 ``pt_saturation``, the largest weight of one track, in 0.25
       GeV. Reset 400.
   * - 0x020
     - ``MIN_SUM``
     - staged
     - Bits 22:0 ``min_sum``, the smallest window sum of a vertex, in 0.25
       GeV. Reset 40.
   * - 0x024
     - ``REGIONS``
     - staged
     - Bits 1:0 ``region_last``, the number of eta regions less one. Reset 0.
   * - 0x028
     - ``ETA_BOUND01``
     - staged
     - Bits 11:0 ``eta_bound[0]``, bits 27:16 ``eta_bound[1]``, in pi/720.
       Reset 344 and 573.
   * - 0x02C
     - ``ETA_BOUND2``
     - staged
     - Bits 11:0 ``eta_bound[2]``. Reset 688.
   * - 0x030
     - ``DZ_CUT01``
     - staged
     - Bits 15:0 ``dz_cut[0]``, bits 31:16 ``dz_cut[1]``, in 0.0125 mm.
       Reset 80 and 120.
   * - 0x034
     - ``DZ_CUT23``
     - staged
     - Bits 15:0 ``dz_cut[2]``, bits 31:16 ``dz_cut[3]``. Reset 160 and 200.
   * - 0x040
     - ``VERTEX_EVENT``
     - RO
     - Bits 15:0 the sequence number of the event whose vertex the
       ``VERTEX`` registers hold. Bit 16 set once a vertex has been stored
       since the core reset.
   * - 0x044
     - ``VERTEX``
     - RO
     - Bits 15:0 ``z0``, bits 23:16 ``peak_bin``, bit 24 ``valid``, as in the
       vertex beat.
   * - 0x048
     - ``VERTEX_SUM``
     - RO
     - Bits 22:0 ``sum``. Bits 31:24 ``flagged``.
   * - 0x100 to 0x13C
     - counter registers
     - RO
     - The last snapshot of the counters, at the addresses listed under
       Counters. 0x11C is not a register.

The ``VERTEX`` registers and ``VERTEX_EVENT`` are updated together at the
retire edge of every event, sent or dropped, and read as zero until the first
event retires. Because an event retires every 86 cycles at full rate, software
that needs the three as one set reads ``VERTEX_EVENT`` before and after the
other two and repeats the reads when it changed.

An access is refused with PSLVERR in these cases, and then a write changes
nothing and a read returns zero:

- the address is not listed above or is not a multiple of 4;
- a write has ``pstrb`` other than 0xF;
- a write to a read-only register;
- a read of ``CONTROL``;
- a write to a staged register while an apply is pending (``CONTROL`` is not
  staged, so a ``clear`` alone is accepted);
- a write to ``WINDOW`` whose bits 3:0 are 0 or more than 8;
- a write to ``HIST`` whose ``width_shift`` is more than 12 - log2(``BINS``)
  (4 in the product), since wider bins would leave bins that no z0 can reach;
- a write to ``CONTROL`` with ``apply`` set while an apply is pending (the
  whole write is refused, ``clear`` and ``snapshot`` included);
- any access while the core is in reset, or one in flight when the core reset
  asserts (see Resets).

Counters
--------

Every counter is 32 bits, counts from zero after a core reset and wraps
modulo 2^32. Software reads the counters through a snapshot. Writing 1 to
``CONTROL.snapshot`` copies every counter into its counter register at one
``clk`` edge, the edge at which the core performs the write, and the counter
registers hold those values until the next snapshot. The copy holds every
increment made before that edge and none made at it or later. Every snapshot
also increments ``SNAPSHOT_SEQ``. The counter registers and ``SNAPSHOT_SEQ``
read as zero after a core reset until the first snapshot.

``SNAPSHOT_SEQ`` is not one of the 32-bit counters. It is a 16-bit number that
counts the snapshots since the core reset, the one that loaded the counter
registers included, wraps from 65535 to 0, and is not changed by a clear.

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
retire edge (see Latency and rate). The tracks of a beat discarded after a
forced close are added to ``TRACKS_IN`` and ``TRACKS_DISCARDED`` together, at
one edge three cycles after the edge at which the beat is accepted. So every
snapshot balances exactly, modulo 2^32, whenever it is taken:
``TRACKS_IN = TRACKS_TRUNCATED + TRACKS_DISCARDED + TRACKS_SENT +
TRACKS_DROPPED`` and ``EVENTS_IN = EVENTS_OUT + EVENTS_DROPPED``. A clear keeps
the balance, because the increments of any one edge balance by themselves.
Events cut off by a core reset are never counted, and the reset sets every
counter, every counter register and ``SNAPSHOT_SEQ`` to zero.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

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
     - ``EVENTS_NO_VERTEX``
     - events, sent or dropped, whose vertex is not valid
   * - 0x118
     - ``SNAPSHOT_SEQ``
     - snapshots performed since the core reset, bits 15:0, wrapping;
       bits 31:16 read as zero
   * - 0x120
     - ``TRACKS_IN``
     - tracks in accepted beats
   * - 0x124
     - ``TRACKS_TRUNCATED``
     - tracks dropped past ``TRACKS``
   * - 0x128
     - ``TRACKS_DISCARDED``
     - tracks in beats discarded after a forced close
   * - 0x12C
     - ``TRACKS_FILLED``
     - tracks filled into the histogram
   * - 0x130
     - ``TRACKS_OUTSIDE``
     - tracks that pass the cuts but lie outside the histogram
   * - 0x134
     - ``TRACKS_FLAGGED``
     - tracks given ``pv``, in sent and dropped events alike
   * - 0x138
     - ``TRACKS_SENT``
     - tracks written to the output buffer
   * - 0x13C
     - ``TRACKS_DROPPED``
     - stored tracks of dropped events

Resets
------

Both resets assert asynchronously and are released through a synchronizer in
their own clock domain.

A core reset alone empties the pipeline and drops every event in flight. An
output event in progress is cut off without ``tlast``. The histograms, the
counters, the sequence number, the vertex registers and the configuration
(staged and active) return to their reset values, and no apply is pending.
``s_axis_tready`` and ``m_axis_tvalid`` are low from the assertion of ``rst_n``
until the core has left reset, ``s_axis_tready`` rises at most 16 ``clk``
cycles after ``rst_n`` rises, and the first beat accepted after it starts a new
event. Because ``rst_n`` is ARESETn of both streams, the upstream link and the
consumer reset with the core. While the core is in reset, the APB side answers
every access itself with PSLVERR, and an access in flight when the core reset
asserts also completes with PSLVERR. An access is in flight from the start of
its setup phase until the ``pclk`` edge at which its ``pready`` is sampled. The
core may already have performed such an access, but the reset returns every
register that it could have changed to its reset value, and only events that
left before the reset can have used a configuration that it applied. The core's
answer is cleared as soon as the reset reaches the APB side, so only a reset
that asserts within the output delay of the APB ports before that edge can be
missed. After the core reset ends, the APB side answers with PSLVERR until the
core is ready to take accesses again, which is at most 16 ``pclk`` cycles plus
16 ``clk`` cycles after ``rst_n`` rises. The first access after that is
performed normally.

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
