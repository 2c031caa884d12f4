Lithophone-PUPPI interface specification
========================================

Lithophone-PUPPI weights the neutral candidates of one correlator region event
by the PUPPI method. An event of up to 64 charged and 64 neutral candidates
arrives on a 128-bit AXI4-Stream slave. The block computes alpha for every
candidate, builds the median and left-side RMS of pile-up alpha in up to four
eta regions, weights every neutral and sends the passed charged candidates and
the kept neutrals on a 128-bit AXI4-Stream master. Configuration, tables,
status and counters are reached through a 32-bit APB4 slave. The arithmetic is
given bit for bit in the Lithophone-PUPPI arithmetic specification, and this
document refers to it as the arithmetic specification.

The slot count per class is the parameter ``LANES``. The product uses 64, and
every figure below is for 64 unless it names ``LANES``.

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
     - Two output words, the lower one in bits 63:0.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of the output event.
   * - ``m_axis_tuser``
     - out
     - 18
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

Candidate word
--------------

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - bits
     - field
     - meaning
   * - 15:0
     - ``pt``
     - Transverse momentum, unsigned, 0.25 GeV a unit. Zero marks a null
       candidate.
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
     - Primary-vertex flag. Meaningful for charged candidates only.
   * - 47:43
     - reserved
     - Carried through unchanged to the output.
   * - 63:48
     - reserved / ``weight``
     - Carried through unchanged for charged candidates. Replaced by the
       weight on output neutrals.

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - type
     - particle
     - class
   * - 1
     - charged hadron
     - charged
   * - 2
     - electron
     - charged
   * - 3
     - muon
     - charged
   * - 4
     - neutral hadron
     - neutral
   * - 5
     - photon
     - neutral
   * - 0, 6, 7
     - none
     - illegal

A beat carries two words. Each word is handled on its own, the lower one
first, so an event's candidates are taken in beat order and, inside a beat,
lower word first. A word whose ``pt`` is zero is a null candidate. It is
ignored completely: it takes no slot and is counted nowhere, whatever its other
fields hold.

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

Each candidate of an open event is taken in this order:

1. A null candidate is ignored.
2. An illegal type is dropped and counted as a bad type.
3. A ``phi`` outside [-720, 719] is dropped and counted as a bad phi of its
   class.
4. If its class already holds ``LANES`` candidates, it is dropped, counted as
   truncated in its class, and the event's truncated flag is set.
5. Otherwise it takes the next free slot of its class, from slot 0.

Each candidate of a discarded beat (after a forced close) is counted as a
discard of its class, or as a bad type if its type is illegal, and null
candidates are ignored.

Every accepted event receives a 16-bit sequence number. The first event after
a core reset has number 0, and each later event the next number, wrapping from
65535 to 0.

Eta regions
-----------

Every candidate has a region from 0 to ``region_last``. With ``|eta|`` the
magnitude of ``eta`` (2048 for -2048), the region is the number of indices
``i`` in 0 to ``region_last - 1`` for which ``|eta| >= eta_bound[i]``. The
rule gives a region for any bound values, including bounds that are not
increasing.

Output events
-------------

Every accepted event that is not dropped produces exactly one output event.
Its words are, in this order:

- every charged candidate whose ``pv`` flag is set, in slot order, with its
  word unchanged;
- every neutral candidate that is not cut, in slot order, with ``pt`` replaced
  by the weighted pt and bits 63:48 by the weight. Its other bits are
  unchanged.

The words are packed two a beat, the first in bits 63:0. An odd count leaves
the upper word of the last beat zero. An event with no word to send is one
beat of zero data with ``tlast`` set. ``tlast`` marks the event's last beat.
Output events leave in the order of their sequence numbers.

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
     - At least one candidate of the event was dropped as truncated.
   * - 17
     - ``overlong``
     - The event was closed at cycle 85 without ``tlast``.

The output obeys the AXI4-Stream rules: once ``m_axis_tvalid`` is high, it and
the beat's data, ``tlast`` and ``tuser`` are held until ``m_axis_tready`` is
high.

A neutral is cut when its weight is below its region's ``weight_cut``, when its
weighted pt is below its region's ``pt_cut``, or when its weighted pt is zero.
The weight and the weighted pt are defined in the arithmetic specification.
Every input neutral therefore either leaves exactly once or is counted under
exactly one cause (see Counters).

Latency and rate
----------------

The first output beat of an event is presented with ``m_axis_tvalid`` exactly
216 cycles after the event's cycle 0, when the previous events have left and
the consumer is ready. If the last beat of the preceding sent event is accepted
in cycle 215 of this event's timeline or later, the first beat is presented in
the cycle after it, so events leave back to back. The figure is the same for
every occupancy, cut and configuration. Each later beat of the event follows on
the next cycle while the consumer is ready. The block accepts a new event every
86 cycles without drops while the consumer is ready.

An event's counts are added to the counters at its retire edge, the clock
edge that ends its cycle 214, whether it is sent or dropped.

Output buffer and drops
-----------------------

The output buffer holds two events. Every event, empty ones included, claims a
buffer slot at the clock edge that ends its cycle 191. A slot stays claimed
until the event's last beat has been accepted by the consumer. If both slots
are claimed at the claim, the whole event is dropped: none of its beats
appears, the events-dropped counter counts it, and its candidates that would
have been sent are counted as dropped. A slot whose event's last beat is
accepted in the cycle of a claim is free for that claim. Whether an event is
dropped therefore depends on the consumer's past ``m_axis_tready`` and on the
lengths of the earlier events, never on the event's own contents.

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

The statistics of a region restart when the configuration changes at a
boundary, as the arithmetic specification defines.

CDF table
---------

The weight is read from a 256-entry table of 16-bit weights (0x8000 is 1.0).
There are two banks. ``CDF_SELECT`` in the staged configuration names the bank
that the configuration uses. An entry is written through its address in the
bank's window. A table write is refused with PSLVERR, and changes nothing,
when its bank is:

- the bank of the active configuration;
- the bank of a pending apply's staged configuration;
- the bank of an event in flight, which is any event in cycles 0 to 212 of its
  own timeline.

An apply is refused with PSLVERR when the bank that the staged configuration
selects is not valid. A bank is valid when every entry is at most 0x8000 and
no entry is smaller than the one before it. ``STATUS`` shows the validity of
both banks. Table entries can be read at any time.

A core reset loads both banks with the default table: entry ``j`` is
``round(32768 * erf(sqrt(j / 32)))``, the chi-square distribution function of
one degree of freedom at ``j / 16``. With the default ``CHI_SCALE`` of 16
entries per unit of chi-square, the table spans chi-square 0 to 15.9.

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
     - 0x4C50_0100.
   * - 0x004
     - ``CONTROL``
     - WO
     - Bit 0 ``apply``: 1 requests an apply. Bit 1 ``clear``: 1 clears every
       counter. Bit 2 ``snapshot``: 1 copies every counter into the counter
       registers. Reads return 0.
   * - 0x008
     - ``STATUS``
     - RO
     - Bit 0 ``apply_pending``. Bit 1 ``active_bank``. Bits 2 and 3: bank 0
       and bank 1 valid. Bits 4 and 5: bank 0 and bank 1 in use by an event
       in flight.
   * - 0x00C
     - ``APPLY_EVENT``
     - RO
     - Bits 15:0 the sequence number of the event at which the last apply took
       effect. Bit 16 set once an apply has taken effect since the core
       reset.
   * - 0x010
     - ``R0_SQ``
     - staged
     - Bits 16:0 R0 squared in (pi/720)^2 units. Reset 4727 (R0 = 0.3).
   * - 0x014
     - ``RMIN_SQ``
     - staged
     - Bits 16:0 Rmin squared in (pi/720)^2 units. Reset 5.
   * - 0x018
     - ``REGIONS``
     - staged
     - Bits 1:0 ``region_last``, the number of regions less one. Reset 0.
   * - 0x01C
     - ``ETA_BOUND01``
     - staged
     - Bits 11:0 ``eta_bound[0]``, bits 27:16 ``eta_bound[1]``. Reset 344
       and 573.
   * - 0x020
     - ``ETA_BOUND2``
     - staged
     - Bits 11:0 ``eta_bound[2]``. Reset 688.
   * - 0x024
     - ``WINDOW``
     - staged
     - Bits 6:0 the number of events in the histogram window, 1 to 64. Reset
       16.
   * - 0x028
     - ``CHI_SCALE``
     - staged
     - Bits 15:0 table entries per unit of chi-square, unsigned with 8
       fraction bits. Reset 4096.
   * - 0x02C
     - ``CDF_SELECT``
     - staged
     - Bit 0 the CDF bank. Reset 0.
   * - 0x030
     - ``STAT_EVENT``
     - RO
     - Bits 15:0 the sequence number of the event whose statistics the
       ``STAT`` registers hold. Bit 16 set once an event's statistics have
       been stored since the core reset.
   * - 0x040 + 0x20 r
     - ``HIST``\ r
     - staged
     - Bits 15:0 ``offset``, Q7.9 signed. Bits 18:16 ``width_shift``; the
       bin width is 2^width_shift units of 1/512. Reset offset -2048 (-4.0)
       and width_shift 6.
   * - 0x044 + 0x20 r
     - ``MIN_ENTRIES``\ r
     - staged
     - Bits 12:0 the fewest histogram entries for which the measured median
       and RMS are used. Reset 16.
   * - 0x048 + 0x20 r
     - ``FALLBACK``\ r
     - staged
     - Bits 15:0 fallback median, Q7.9 signed. Bits 31:16 fallback RMS, Q7.9
       unsigned. Reset 2048 (4.0) and 512 (1.0).
   * - 0x04C + 0x20 r
     - ``RMS_FLOOR``\ r
     - staged
     - Bits 15:0 the RMS floor, Q7.9 unsigned. Reset 64 (0.125).
   * - 0x050 + 0x20 r
     - ``CUTS``\ r
     - staged
     - Bits 15:0 ``weight_cut`` (0x8000 is 1.0). Bits 31:16 ``pt_cut`` in
       0.25 GeV units. Reset 0 and 0.
   * - 0x054 + 0x20 r
     - ``STAT_TOTAL``\ r
     - RO
     - Bits 12:0 the region's histogram total. Bit 16 the fallback was used.
       Bit 17 the measured RMS was raised to the floor (never set with the
       fallback).
   * - 0x058 + 0x20 r
     - ``STAT_MEDIAN``\ r
     - RO
     - The median used, an 18-bit signed value in units of 1/512, sign
       extended to 32 bits.
   * - 0x100 to 0x158
     - counter registers
     - RO
     - The last snapshot of the counters. See Counters. 0x11C and 0x13C are
       not registers.
   * - 0x400 + 4 j
     - ``CDF0``\ [j]
     - RW
     - Bits 15:0 entry j of bank 0.
   * - 0x800 + 4 j
     - ``CDF1``\ [j]
     - RW
     - Bits 15:0 entry j of bank 1.

The ``STAT`` registers of every region and ``STAT_EVENT`` are updated together,
at the clock edge that ends cycle 190 of each event, and hold the statistics
that weighted that event. They read as zero until the first event's statistics
are stored. Regions above ``region_last`` hold no entries, so they show a total
of zero, the fallback flag and the fallback median.

An access is refused with PSLVERR in these cases, and then a write changes
nothing and a read returns zero:

- the address is not listed above or is not a multiple of 4;
- a write has ``pstrb`` other than 0xF;
- a write to a read-only register;
- a read of ``CONTROL``;
- a write to a staged register while an apply is pending (``CONTROL`` is not
  staged, so a ``clear`` alone is accepted);
- a write to ``WINDOW`` whose bits 6:0 are 0 or more than 64;
- a write to ``CONTROL`` with ``apply`` set while an apply is pending, or
  while the staged ``CDF_SELECT`` names a bank that is not valid (the whole
  write is refused, ``clear`` and ``snapshot`` included);
- a table write to a bank that is refused under CDF table above;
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
also increments ``SNAPSHOT_SEQ``, so software can tell after an APB reset
whether its write was performed. The counter registers and ``SNAPSHOT_SEQ``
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

An event's counts, except those of discarded beats and ``BAD_TYPE``, are all
added at one edge, its retire edge (see Latency and rate). Every candidate of a
beat discarded after a forced close is added to its class's ``IN`` and
``DISCARD`` counters together, at one edge three cycles after the edge at which
the beat is accepted. ``BAD_TYPE`` counts at that edge of its beat, in open
events and discarded beats alike. So every snapshot balances exactly, modulo
2^32, whenever it is taken: ``CH_IN = CH_DISCARD + CH_TRUNCATED + CH_BAD_PHI +
CH_PILEUP + CH_DROPPED + CH_SENT``, ``NE_IN = NE_DISCARD + NE_TRUNCATED +
NE_BAD_PHI + NE_CUT + NE_DROPPED + NE_SENT`` and ``EVENTS_IN = EVENTS_OUT +
EVENTS_DROPPED``. A clear keeps the balance, because the increments of any one
edge balance by themselves. Events cut off by a core reset are never counted,
and the reset sets every counter, every counter register and ``SNAPSHOT_SEQ``
to zero.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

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
     - ``BAD_TYPE``
     - non-null candidates with an illegal type, in open events and in
       discarded beats
   * - 0x118
     - ``SNAPSHOT_SEQ``
     - snapshots performed since the core reset, bits 15:0, wrapping;
       bits 31:16 read as zero
   * - 0x120
     - ``CH_IN``
     - non-null charged candidates in accepted beats
   * - 0x124
     - ``CH_DISCARD``
     - charged candidates in beats discarded after a forced close
   * - 0x128
     - ``CH_TRUNCATED``
     - charged candidates dropped past ``LANES``
   * - 0x12C
     - ``CH_BAD_PHI``
     - charged candidates with an illegal phi
   * - 0x130
     - ``CH_PILEUP``
     - charged candidates stored without the ``pv`` flag
   * - 0x134
     - ``CH_DROPPED``
     - charged candidates with ``pv`` in dropped events
   * - 0x138
     - ``CH_SENT``
     - charged candidates written to the output buffer
   * - 0x140
     - ``NE_IN``
     - non-null neutral candidates in accepted beats
   * - 0x144
     - ``NE_DISCARD``
     - neutral candidates in beats discarded after a forced close
   * - 0x148
     - ``NE_TRUNCATED``
     - neutral candidates dropped past ``LANES``
   * - 0x14C
     - ``NE_BAD_PHI``
     - neutral candidates with an illegal phi
   * - 0x150
     - ``NE_CUT``
     - neutral candidates cut, in sent and dropped events alike
   * - 0x154
     - ``NE_DROPPED``
     - kept neutral candidates in dropped events
   * - 0x158
     - ``NE_SENT``
     - neutral candidates written to the output buffer

Resets
------

Both resets assert asynchronously and are released through a synchronizer in
their own clock domain.

A core reset alone empties the pipeline and drops every event in flight. An
output event in progress is cut off without ``tlast``. The histograms and their
history, the counters, the sequence number, the configuration (staged and
active) and both CDF banks return to their reset values, and no apply is
pending. ``s_axis_tready`` and ``m_axis_tvalid`` are low from the assertion of
``rst_n`` until the core has left reset, ``s_axis_tready`` rises at most 16
``clk`` cycles after ``rst_n`` rises, and the first beat accepted after it
starts a new event. Because ``rst_n`` is ARESETn of both streams, the upstream
link and the consumer reset with the core. While the core is in reset, the APB
side answers every access itself with PSLVERR, and an access in flight when the
core reset asserts also completes with PSLVERR. An access is in flight from the
start of its setup phase until the ``pclk`` edge at which its ``pready`` is
sampled. The core may already have performed such an access, but the reset
returns every register that it could have changed to its reset value, and only
events that left before the reset can have used a configuration that it
applied. The core's answer is cleared as soon as the reset reaches the APB
side, so only a reset that asserts within the output delay of the APB ports
before that edge can be missed. After the core reset ends, the APB side answers
with PSLVERR until the core is ready to take accesses again, which is at most
16 ``pclk`` cycles plus 16 ``clk`` cycles after ``rst_n`` rises. The first
access after that is performed normally.

An APB reset alone abandons the access in flight on the APB side and leaves the
datapath, the configuration and the tables untouched. While ``presetn`` is low, ``pready``, ``pslverr``
and ``prdata`` are low. Until the two halves of the bridge agree on their
state again, which takes at most 16 ``pclk`` plus 16 ``clk`` cycles after
``presetn`` rises, an access is answered with PSLVERR and not performed. Later
accesses are performed normally. An access that had
already reached the core is performed exactly once. No access is ever
performed twice or without a request, and an access started after the APB
reset ends is never answered with the result of an earlier one.

Both resets together behave as a core reset.
