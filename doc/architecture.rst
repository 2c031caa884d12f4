Lithophone-PUPPI microarchitecture
==================================

The block is a fixed-schedule pipeline of seven datapath units and a control
unit. Nothing in the datapath stalls. Every event owns an 86-cycle slot at the
ingest, and each later step starts a fixed number of cycles after the event's
first accepted beat, its cycle 0. A sequencer token carrying the event's
context (``ctx_t``: configuration snapshot, sequence number, flags and counts)
passes from unit to unit with the event and starts each one. Every unit keeps
the context of the event it is working on, so two events can be in one unit at
once only on separate resources. The ingest's event framing (pacing, forced
close, discard and sequence number) is the module ``lpw_event_framer``, which
the primary-vertex finder's ingest uses too.

.. code-block:: text

    s_axis -> ingest -> pair array -> accumulate and log -+-> pile-up stats -+
               |         (terms)          (alphas)         |                  v
               +-- copies: charged words, region, pv ------+------------> weight -> egress -> m_axis
               +-- copies: neutral words, region ---------------------------^
    APB -> control (bridge, register file, configuration, CDF banks, counters)

Clocks and resets
-----------------

``clk`` runs every datapath unit, the register file, the configuration, the
CDF banks and the counters. ``pclk`` runs only the APB half of the bridge. The
core reset is synchronized once in the top (``lpw_reset_sync``) and drives every
unit. The control unit also takes the raw resets for its ``pclk`` side.

The bridge carries one access at a time. The APB half holds the address, data
and direction in ``pclk`` flops that ``presetn`` does not reset, loaded only
when it issues a request, and toggles a request phase bit. The core half sees
the phase through a three-flop synchronizer, captures the held payload (stable
for at least two ``clk`` edges by then), performs the access and toggles its
acknowledge phase, which returns through three ``pclk`` flops with the read
data and error held stable. The core state of reset reaches ``pclk`` through a
reset synchronizer and then through two further flops before any APB logic uses
it, so that every ``pclk`` decision sees one clean value. After its own reset
each half adopts the other's phase, and the APB half accepts accesses only
after the core has signalled, through the synchronizers, that it is out of
reset, has adopted the phase and has no access in progress.

The APB half answers from two sets of flops. A refusal (PSLVERR, zero data) is
held in a flop that only ``presetn`` resets. The core's answer (ready, error,
read data) is held in flops that the ``pclk`` side's core reset synchronizer
clears, at once and without waiting for a ``pclk`` edge. That synchronizer also
takes ``presetn``, so one reset state clears the answer for both resets, and
the core live bit, which ``presetn`` clears as well, is not delayed by it. A
core reset that asserts before the ``pclk`` edge that would complete an access
therefore removes the core's answer even when the acknowledge has already been
seen, and the access is refused on a later edge. The core may already have performed
such an access, but the reset returns every register that it could have
changed.

The constraints bound every path between ``clk`` and ``pclk`` to one period of
the receiving clock with a maximum delay instead of an asynchronous clock
group, which would leave them untimed. These paths are the held request and
response payloads, the first synchronizer flops of the phase and
resynchronization bits, and each reset input into the other domain's reset
synchronizer. A payload therefore settles before the phase bit that follows it
has passed its synchronizer, and a reset is seen on the other side no later
than the phase change that it causes. Synthesis times the data paths. The
reset inputs end on asynchronous clear pins, which are timed only after
layout, when the reset trees exist.

Schedule
--------

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - step
     - stages
     - cycles
   * - ingest window, first beat to forced close
     -
     - 0 to 85
   * - input register, classify, store write
     - 3
     - last write 88
   * - buffer swap, counts and flags final, token out, charged targets load
     - 1
     - 89
   * - charged references, two a cycle
     - 32
     - 89 to 120
   * - neutral targets load, neutral references
     - 32
     - 121 to 152
   * - charged copy-out, four slots a cycle
     - 16
     - 123 to 138
   * - neutral copy-out, four slots a cycle
     - 16
     - 139 to 154
   * - pair pipeline (two fan-out stages), reciprocal and term
     - 12
     - last charged term 132
   * - accumulate, two-cycle add loop
     - 2
     - charged partials final 134
   * - hand-off, merger (eight lanes a cycle), log
     - 8 + 7
     - charged alphas 142 to 149
   * - histogram fill, eight a cycle
     - 3
     - done 152
   * - scan, eight bins a cycle, four regions in parallel, results latched
     - 16 + 5
     - median bin and left count 172, left sums 174 and 179
   * - median fraction, moments, floor, reciprocal, gain, output register
     - 18
     - results 190
   * - neutral alphas
     -
     - 174 to 181
   * - weights, eight neutrals a cycle
     - 8 + 14
     - 205 to 212
   * - output buffer claim, passed charged written eight slots a cycle
     - 8
     - 191 to 198
   * - kept neutrals written
     -
     - 205 to 212
   * - read start, buffer read, output register
     - 3
     - first beat 216

The offsets are the named constants of ``lpw_pkg`` and do not depend on
``LANES``. With fewer lanes the reference broadcast takes ``LANES / 2``
cycles from the same start, and the copy-out, alpha and weight groups that do
not exist are not sent.

Buffer lifetimes
~~~~~~~~~~~~~~~~

An event store buffer of event n is last read at 154 and is refilled by event
n+2 from 172 plus the ingest pipeline. The charged copy in the egress is
written at 123 to 138 and last read at 198, and event n+1 rewrites it from
209. The charged region and flag copy in the statistics is last read at 152
by the fill. The neutral copy in the weight unit is written at 139 to 154 and
last read at 198, and event n+1 rewrites it from 225. The neutral alpha buffer
is written at 174 to 181 and read at 191 to 198. The statistics results are
latched at the end of the scan, so the next event's subtraction, from 177,
never changes what the arithmetic reads.

Unit interfaces
---------------

Every interface is a strobe with data and carries no back pressure. Its timing
is fixed by the schedule, and the receiving unit checks it with assertions.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - signals
     - from, to
     - contents
   * - ``event_start``, ``event_seq``
     - ingest, control
     - The cycle in which a first beat is accepted, and its sequence number.
       The ingest samples ``cfg_next`` in that cycle.
   * - ``cfg_next``
     - control, ingest
     - The configuration that an event starting in this cycle uses: the
       staged copy if an apply is pending, else the active one.
   * - ``ctx_valid``, ``ctx``
     - ingest, pair array
     - Token at 89.
   * - ``target_load``, ``target_phase``, ``targets``
     - ingest, pair array
     - All ``LANES`` targets of a phase (valid, eta, phi) at 89 (charged,
       phase 0) and 121 (neutral, phase 1).
   * - ``ref_valid``, ``ref_phase``, ``refs``
     - ingest, pair array
     - Charged slots ``2c`` and ``2c + 1`` in cycle ``c`` of each phase
       (valid and pv, eta, phi, pt squared), from 89 and from 121.
   * - ``copy_valid``, ``copy_phase``, ``copy_group``, ``copies``
     - ingest, statistics, weight, egress
     - Slots ``4g`` to ``4g + 3`` of one class (valid, region, word): charged
       from 123, neutral from 139, one group a cycle.
   * - ``term_*``, ``terms``, ``next_exps``
     - pair array, accumulate and log
     - Two terms a lane a cycle for references ``2c`` and ``2c + 1``, with
       the first and last cycle of each phase marked. ``next_exps`` carries
       the exponents of the terms of the next cycle.
   * - ``alpha_ctx_valid``, ``alpha_ctx``
     - accumulate and log, statistics
     - Token at 142.
   * - ``alpha_valid``, ``alpha_phase``, ``alpha_group``, ``alphas``
     - accumulate and log, statistics, weight
     - Alphas of slots ``8g`` to ``8g + 7``: charged at 142 to 149, neutral
       at 174 to 181.
   * - ``stats_valid``, ``stats_ctx``, ``stats``
     - statistics, weight, control
     - Token and the four regions' median, gain and flags at 190.
   * - ``cdf_table``
     - control, weight
     - Both banks, read by eight interpolating ports.
   * - ``claim_valid``, ``claim_ctx``
     - weight, egress
     - Token at 191. The egress claims a slot or drops the event.
   * - ``neutral_valid``, ``neutral_group``, ``neutrals``
     - weight, egress
     - Slots ``8g`` to ``8g + 7``: keep flag and output word, 205 to 212.
   * - ``count``
     - ingest, control
     - Counter increments for discarded beats and illegal types, two cycles
       after the cycle in which the beat is accepted.
   * - ``retire_valid``, ``retire``
     - egress, control
     - Every other count of one event at 213, from the context and the
       egress.

Units
-----

Ingest
~~~~~~

Accepts beats, skips null candidates, classifies by type, checks phi, assigns
the region and places each candidate in the next free slot of its class. It
precomputes pt squared of the charged candidates. The event store is
double-buffered and held in flops, so the pair array loads all targets in one
cycle and reads two references a cycle. While the array runs, the ingest
copies out what later units need. It paces first beats to one every 86 cycles
and performs the forced close.

The ingest counts each event's candidates of both classes in the open beats,
with those truncated and those with an illegal phi, one cycle behind the
classification, and the context carries these counts. Candidates of discarded
beats and illegal types go to the control unit as ``count`` instead.

Pair array
~~~~~~~~~~

``LANES`` target lanes, each with two pair pipelines, and a broadcast of two
references a cycle through registered, replicated fan-out. Each lane keeps its
own copy of the pt squared of both references, so that no multiply reads a
register shared with other lanes. Each pipeline forms the deltas, wraps
delta-phi, rejects deltas of 256 or more before the squares, squares each
delta in its own stage and sums the squares. The window is applied in the same
stage, with each bound compared through a three-operand sum of the squares and
the bound, so the compares do not wait for the sum. The pipeline then
normalizes ``dr2`` by its leading zeros, reads ``RECIP7`` and multiplies by
the pt squared mantissa as four products of halves, each written as rows of
AND gates, which the next stage adds. The exponent of the term is final one
stage before the term and is sent a cycle ahead of it (``next_exps``). The
output is a term or zero.

Accumulate and log
~~~~~~~~~~~~~~~~~~

Each lane keeps four partial sums. Term stream 0 alternates between partials
0 and 1 and stream 1 between 2 and 3, so each partial takes a term every
second cycle, and the float add has a two-cycle loop. All terms are positive,
so the add needs alignment and at most a one-bit renormalization.

The exponent compare is kept out of the loop. While the second stage forms a
sum, the order of the next add is found from that sum's exponent and the
exponent of the next term, which the pair array sends a cycle early. The order
tells which operand is larger, how far apart the two are, and whether one is
dropped. A zero operand is dropped, and when the partial starts again the
partial is dropped whatever its size, so the sum equals the term.
It is found for both outcomes of the renormalization, and the carry picks one.
The first stage then only aligns the smaller operand and adds the low eleven
bits, and the second adds the high bits and renormalizes. A partial starts
again after the last term of a phase and after an idle cycle, whose term is
zero.

At a phase end the partials are copied to a hand-off register so the lane
starts the next phase at once. The copy is taken on the lane's own last-term
marker, not at a fixed cycle, because with fewer lanes the partials restart in
the idle cycles that follow the phase. A shared merger takes eight lanes a cycle and
adds the partials in two levels with the same adder. The order of the first
level is found from the chosen hand-off registers, and that of the second from
the first level's sums, for each outcome of their renormalizations. Alpha
takes two stages. The first reads ``LOG9`` and adds the low part of the unit
constant, and the second adds the exponent and applies the limits.

Pile-up statistics
~~~~~~~~~~~~~~~~~~

Four regions, each with 128 bins of 13-bit counts in flops, a running total and
a count of events held. The history RAM (64 events of 64 entries of 10 bits:
region, bin, valid) sits behind the RAM wrapper, is written eight entries a
cycle at the fill and read for the subtraction, never in the same cycle. The
subtraction reads one history word of eight entries a cycle from cycle 177 of
the previous event and goes through the fill's bin update, so it is done by
187. It follows the previous event's window and counts, and a restart found at
the token clears the region before the fill. A fill group and a history word
pass through the same entry register, and each region has its own copy of it
with the entries of other regions masked off, so each histogram takes its
update from flops. The scan reads eight bins a cycle from bin 0, finds the
median bin, and keeps the running count and two running sums of it, which give
``A0`` and the moments about the median bin without multipliers. The second
running sum is needed only at the last bin below half, so its carry and prefix
there are kept and added over two stages. Its results are latched, and a
pipeline forms the median, ``N``, the floor test and the gain. Every product in
that pipeline is 8 by 8 and summed in the stages after it, and the reciprocal
table reads its index from a register.

Weight
~~~~~~

Eight neutrals a cycle, each with its own interpolating read of the event's
CDF bank. It computes ``d``, the table position, the weight, the weighted pt
and the cuts, and builds the output word. Every product in a lane is 8 by 8
and summed in the stages after it. The product of ``d`` squared and the gain
takes a row for each byte of the square, then pairs of rows, then the two
halves, where the upper bits are formed with and without the carry of the lower
bits. Each byte of the square has its own registered copy of the region's gain.
The weighted pt is registered before the cuts compare it.

Egress
~~~~~~

Claims a slot of the two-event output buffer at 191 for every event
(``lpw_slot_claim``, see Shared modules), writes the passed charged candidates
eight slots a cycle from its charged copy and then the kept neutrals, at
positions from a running count. The buffer is banked eight ways by position
in flops, each bank with its own write and read port, so eight writes for one
event and a two-word read for another never collide.
Each bank is an ``lpw_egress_bank``, which stores words of a type given as a
parameter without reading them. Reading starts once the event's last write is
done.

The retire record of every event, dropped ones included, is built from the
claim on. The claim writes the outcome and the context's counts, and each
gathered group adds its passed charged or kept neutral words to the sent or
dropped count and takes them from the stored count, which leaves the pile-up
and cut counts. The record is presented at 213, one cycle after the last
possible neutral group, whatever ``LANES`` is.

Control
~~~~~~~

The APB bridge, the register file, the staged and active configuration, both
CDF banks with their validity checks and in-use tracking, the statistics
readback, and the wrapping counters with their snapshot registers.

The counters balance in every snapshot because each event's counts arrive
together. The ingest keeps the event's truncation, illegal-phi and flag counts
in the context, the weight passes each neutral's keep flag to the egress, and
the egress forms the event's retire record once its last neutral is written:
events in, out or dropped, overlong and truncated, and for each class the
candidates in, truncated, with an illegal phi, pile-up or cut, dropped and
sent. The control unit adds the whole record at one edge. Only a discarded
beat counts outside it, and its candidates go to ``IN`` and ``DISCARD`` at the
same edge.

Each counter is an ``lpw_counter``, a wrapping count with its snapshot
register, generic in its widths, and the counters form an
``lpw_counter_bank`` (see Shared modules). A register stage in front of the
counters adds the discarded candidates of the cycle to the record's ``IN``
counts, so no counter's add follows another adder. The counters therefore
change at the end of the cycle after ``count`` or a record is presented, which
for a record is 214, its retire edge.

The bridge (``lpw_apb_bridge``) joins the APB half and the core half and
carries one request struct (write, address, data, strobes) and one response
struct (read data, error). Both halves and the register file take the two
types as parameters, which ``lpw_control`` binds, so another block can use the
bridge with its own register file. The APB half gives read data only on a
read that was not refused.

Shared modules
--------------

Three pieces of control logic are modules that the primary-vertex finder and
the jet finder use as well. Each is generic through parameters and type
parameters, and the block-specific decode and counts stay outside it.

``lpw_slot_claim`` holds the state of a two-slot output buffer: the occupancy,
the write pointer, and the slot and outcome of the last claim
(``event_slot``, ``event_drop``). A claim is kept when fewer than two slots
are held, or when the older event's last beat is taken in the claim's cycle,
because that slot is released at the same edge. A kept claim takes the slot
of the write pointer and advances the pointer. A refused claim changes
neither and marks the event as dropped. The egress claims at 191 and reads
the slot and the outcome for every gathered group of the event, so a dropped
event writes nothing and counts its words as dropped.

``lpw_staged_config`` holds the staged and active copies of a configuration
struct, given as a type parameter with its reset value as a parameter, the
pending flag and the value of ``APPLY_EVENT``. The register file decodes the
write and passes the staged copy with the written fields and a strobe. An
apply request sets the pending flag, and the next first beat copies the
staged copy into the active one, clears the flag and records the event's
sequence number. Because the flag is still clear in the cycle of the apply, an
apply performed with a first beat waits for the following one. The module
gives ``cfg_next``, the staged copy while an apply is pending and the active
one otherwise, which the ingest takes at a first beat and the CDF banks read
for the bank in use. The register file refuses a staged write or a second
apply while an apply is pending, and the module asserts that it sees neither.
Lithophone-PUPPI passes ``cfg_t`` and ``CfgDefault``.

``lpw_counter_bank`` is a bank of ``lpw_counter`` slots with one free slot
for ``SNAPSHOT_SEQ``, the 16-bit number of snapshots. Its parameters
give the slot count, the counter and step widths, the mask of the slots that
hold a counter and the slot of ``SNAPSHOT_SEQ``. The block forms the step of
every slot from its retire record and discard counts, and the bank registers
the steps. With ``LATE_CONTROL`` set, the bank registers the clear and the
snapshot with the steps, so every counter holds what it would hold without
the stage and the snapshot registers load one edge after the write.
Lithophone-PUPPI (``lpw_counters``) has 23 slots with ``SNAPSHOT_SEQ`` in
slot 6 and slots 7 and 15 empty, and leaves ``LATE_CONTROL`` clear. A clear
or a snapshot therefore acts at the edge of its write, and a record presented
at 213 is counted at 214.

Memories and wrappers
---------------------

Arrays of more than 4,096 bits go through ``lpw_ram_1p`` to the ASAP7 RAM
macros, with a simulation model of each macro used. The histograms, the event
store, the copies, the CDF banks, the output buffer and the small ROMs stay in
flops, because they need several ports a cycle. Synchronizers and reset
synchronizers are ``lpw_sync`` and ``lpw_reset_sync``.
