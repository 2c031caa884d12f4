Tau and isolation engine microarchitecture
==========================================

The tau and isolation engine is a fixed schedule of units that an event passes
in order. An event owns an 86-cycle slot at the ingest, and every later step
happens at a fixed cycle after the event's cycle 0, so two events are in
flight at once and no unit ever waits on data. A context (``tau_ctx_t``)
carries each event's configuration, sequence number, overlong flag and ingest
counts from the swap on.

.. code-block:: text

   s_axis --> ingest --+--> lists ------+--> lanes --> sums --> resolve --+--> rank ------+--> egress --> m_axis
              (cut,    |    (seeds and  |    (P/2 x 2,  (halves  (clean,   |   (L by pt)   |    (2 slots,
              tests,   |    targets)    |    2 cycles   joined)  isolate)  +--> targets ---+    L beats)
              slots)   +--> fill store -+    a centre)
   APB -----> control (shared bridge, register file, staged configuration, counter bank)

The top (``lpw_tau_top``) synchronizes ``rst_n`` into the core reset with
``lpw_reset_sync`` and connects the units by name. ``P`` and ``L`` stand for
the parameters ``PARTICLES`` and ``LIST``. The product build has 128 and 16,
and the figures below are for it unless they name a parameter.

Schedule
--------

Cycles count from the event's first accepted beat. The schedule is the same
for every build: the package (``lpw_tau_pkg``) fixes the swap, the centre pass,
the claim and the first output beat, and the units count from the swap.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - step
     - cycles
     - unit
   * - input window, forced close at the end of 85
     - 0 to 85
     - ingest
   * - store writes and list inserts of the beat of cycle t
     - edge ending t + 4, last 89
     - ingest, lists, lanes
   * - context taken
     - edge ending 89
     - ingest
   * - swap: the lane store loads the fill store, the lanes copy both lists
       and the radii, the lists restart holding only the pair inserted at the
       same edge, and the egress takes the event record
     - edge ending 90
     - lists, lanes, egress
   * - centre k presented to the lanes, first half then second half
     - 91 + 2k and 92 + 2k, last 153 and 154
     - lanes
   * - both halves of centre k leave the lanes
     - 94 + 2k and 95 + 2k, last 157
     - lanes
   * - sums of centre k presented
     - 100 + 2k, last 162
     - sums
   * - seed k cleaned or kept
     - edge ending 100 + 2k, last 130
     - resolve
   * - tau k presented to the rank
     - 103 + 2k, last 133
     - resolve
   * - tau k in the ranked list
     - 105 + 2k, complete from 135
     - rank
   * - word of target m written
     - edge ending 134 + 2m, last 164
     - resolve
   * - tau and target counts of the event
     - 166
     - resolve
   * - claim and slot write
     - 172
     - egress
   * - retire edge
     - edge ending 173
     - egress, control
   * - output beats presented, consumer ready
     - 174 to 173 + ``LIST`` (189)
     - egress

Centres 0 to 15 are the entries of the seed list and centres 16 to 31 those of
the target list. Every event walks all 32 centres for every build, and an
entry at or above ``LIST`` is a null centre, so the timing never depends on the
data or the build. The last figures of the tau rows are those of seed 15.

Ingest
------

The ingest (``lpw_tau_ingest``) is built on the shared ingest front end
(``lpw_ingest_front``), which it shares with the jet finder and the
primary-vertex finder. The front end holds the event framer
(``lpw_event_framer``), which paces first beats 86 cycles apart, closes an
event at the end of cycle 85 and discards beats up to ``tlast`` after a forced
close. It also holds the input register. At the first beat it copies
``cfg_next`` and the sequence number into one of two context buffers, so that
the next event can start while the closed one still waits for its swap, and it
times the swap from the close. Every test of the ingest reads the
configuration of the buffer that the beat belongs to. A beat accepted in cycle
t passes four registers.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - stage
     - edge ending
     - holds
   * - input
     - t
     - The beat, whether it opened an event, belongs to an open one or was
       discarded, and its context buffer.
   * - cut
     - t + 1
     - For each word: present (nonzero pt in an open event), passed (pt at or
       above ``particle_pt``), seed (the type's bit of ``seed_types`` set, a
       legal type and pt at or above ``seed_pt``) and target (electron, muon
       or photon, its group enabled and pt at or above the group's
       threshold), with bits 42:0 of the word. The nonzero words of a
       discarded beat are counted.
   * - slot
     - t + 2
     - For each word whether it is stored and its slot. The slots count from
       0 at the event's first beat, lower word first, and a word is stored
       while the count is below ``PARTICLES``. The seed and target bits are
       kept for stored words only.
   * - order
     - t + 3
     - The store writes, the seed pair and the target pair, and the event
       counts.

The order stage swaps a list's pair only when word 1 is in it and either word
0 is not or word 1 has the higher pt. A tie therefore keeps the arrival order,
and a lone word is always in ``insert[0]``, so each list's one-cycle loop holds
a single compare. The store writes and the pairs leave the stage without a
further register.

The counts of particles in, below the cut, truncated and stored, and of the
seed and target candidates, are kept in the order stage and restarted there by
the event's first beat. The last count of an event lands at the edge ending
88 (beat accepted in 85), and the first count of the next event at the edge
ending 89 at the earliest (first beat in 86). The context is taken at the edge
ending 89, between the two, so ``swap`` and ``ctx`` are valid together in
cycle 90. The overlong flag is set at the forced close and cleared when the
next first beat reaches the order stage, at the same edge.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - output
     - valid in cycle
   * - ``event_start``, ``event_seq``
     - 0, combinational with the first beat
   * - ``store_write``, ``seed_insert``, ``target_insert``
     - t + 4 for a beat accepted in t, so 4 to 89 for the event's own beats
   * - ``discard_count``
     - t + 3 for a discarded beat accepted in t
   * - ``swap``, ``ctx``
     - 90

Lists
-----

The lists (``lpw_tau_lists``) are two instances of the shared sorted list
(``lpw_sort_list``), one for the seeds and one for the targets, each of
``LIST`` entries in flops keyed by pt. An entry's payload holds the slot, eta,
phi, type and ``pv``, so a list entry carries bits 42:0 of its particle's word.
Each cycle a list takes the pair from the ingest. Every entry compares its pt
with both new entries, and because the ingest orders the pair both compare
results are a run of ones followed by zeros. Each entry then takes one of five
sources (its own value, either new entry, or the entry one or two places
above) through an AND-OR select. A new entry goes after every entry of equal
pt, and ``insert[0]`` before ``insert[1]``, so a list holds the first ``LIST``
candidates in pt order, and among equal pt in arrival order. An entry moved
past the end falls off, and a new entry whose place lies past the end is not
taken.

The kept count is the number of valid entries. Each cycle a list adds the new
entries to it, limits the sum to ``LIST`` and adds the excess to the truncated
count. A swap treats the list as empty for the compare and for the load, so
the inserts of the swap cycle, which are the next event's first words, land in
entries 0 and 1, and both counts restart from that cycle's inserts. The last
insert of an event is taken at the edge ending 89, so both lists and their
counts hold the complete event in cycle 90, and the lanes and the egress take
them at the edge ending 90. Only the valid bits and the counts are reset.

Lanes
-----

The lanes (``lpw_tau_lanes``) hold the stored particles of one event and test
every one against each centre. ``P``/2 lanes work side by side, lane l on slots
l and l + ``P``/2.

The fill store has ``P`` entries of pt, eta, phi and a charged bit (type 1 to
3), written by slot with up to two writes a cycle, and a valid bit for each
slot. At the swap the lane store loads the fill store and its valid bits, and
the fill side keeps only the writes of the swap cycle, which belong to the next
event. Stale entries of the fill store are never read, because their valid
bits are clear. At the same edge the lanes copy both lists and the event's
radii from the context: the tau signal and isolation radii and the inner and
outer radius of each target group. The lane store and the copies hold until
the next swap, 176 at the earliest.

A centre sequence started by the swap presents centre k in cycles 91 + 2k and
92 + 2k. The first cycle tests slots 0 to ``P``/2 - 1 and the second slots
``P``/2 to ``P`` - 1. A seed centre takes the tau radii, and a target centre
the radii of its type's group. A null entry gives a null centre, which has
every field zero. Centre 0 is loaded at the swap straight from the seed list,
because the list copies load at the same edge. The centre's eta, phi and radii
are held for both cycles.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - stage
     - edge ending
     - holds
   * - delta
     - c
     - For each lane the magnitude of the eta distance to the centre,
       saturated at 511, and the wrapped dphi.
   * - square
     - c + 1
     - For each lane the squares of both (9 by 9 and 11 by 11 bits).
   * - member
     - c + 2
     - For each lane the pt when the slot is in the inner cone, the pt when
       it is in the annulus (in the outer compare but not the inner), and
       the charged bit when it is in the inner cone, each zero unless the
       centre is found and the slot valid. For a seed centre, the seed hits:
       the seeds of the list whose slots lie in this half and in the inner
       cone. The stage forms ``dr2`` (20 bits) and compares it with the
       inner and the outer radius side by side before the register.

Here c is the cycle in which the half is presented (91 + 2k or 92 + 2k), so
the halves of centre k leave in cycles 94 + 2k and 95 + 2k with the centre's
index, found bit, list entry and a first-half marker.

A lane with an eta distance of 363 or more is outside every cone that a 17-bit
radius can describe, and 511 squared is too, so the saturation never changes a
decision and the eta square needs only a 9 by 9 multiply. dphi stays in [-720,
719] for any phi, legal or not. A centre is a stored particle, so its own lane
finds it at ``dr2`` = 0 in its inner cone, and a seed is found in the inner
cone of another seed exactly when the arithmetic specification's cleaning test
holds. The seed hits therefore need no second distance.

Sums
----

The sums (``lpw_tau_sums``) reduce the members of one centre to its inner pt,
inner charged count and annulus pt, one centre every two cycles. Builds with
fewer particles pad the tree to 64 lanes with zeros, so that the sums leave at
the same cycle for every ``PARTICLES``.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - stage
     - edge ending
     - holds
   * - quads
     - h
     - Sixteen sums of four lanes each, for each of the three quantities.
   * - groups
     - h + 1
     - Four sums of four quads each.
   * - pairs
     - h + 2
     - Two sums of two groups each.
   * - half
     - h + 3
     - The sums of the half.
   * - join
     - h + 4 and h + 5
     - The first half is held at h + 4. At h + 5 the second half is added to
       it and the centre's sums are registered with its index, found bit,
       list entry and the seed hits of both halves.

Here h is the cycle in which the first half leaves the lanes (94 + 2k). A tag
with the first-half marker travels beside each half, and the join acts on the
marker, so the halves of two centres never mix. ``sums_valid`` is high in
cycle 100 + 2k, and ``sums`` holds until the next ``sums_valid``. No sum can
overflow (23 bits for the pt sums, 8 for the count). A null centre leaves with
its index and every other field zero. The tags and ``sums_valid`` are reset,
and the data registers are not.

Resolve
-------

The resolve (``lpw_tau_resolve``) turns the sums of each centre into a tau or
a target word. It cleans the seeds in seed order in the cycle the sums arrive.
A set of kept seeds, emptied by centre 0, holds one bit for each seed that
became a tau. Seed k is cleaned when its seed hits include a kept seed, and
kept otherwise, and the set takes its bit at the edge ending 100 + 2k. The
loop is one cycle long and holds an AND-OR over 16 bits. Only earlier seeds
are in the set when seed k is tested, which an assertion checks.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - stage
     - edge ending
     - holds
   * - centre
     - s
     - The centre: index, found (a kept seed or a found target), cleaned, its
       list entry, the inner pt, the prong count saturated at 7, the annulus
       pt, and the multiplicand and fraction of the isolation compare (the
       inner pt and ``tau_fraction`` for a seed, the target's own pt and its
       group's fraction for a target).
   * - rows
     - s + 1
     - The eight partial products of fraction times multiplicand and the
       complement of 256 times the annulus pt, reduced by the shared
       carry-save tree (``lpw_carry_save_pkg``) to two 32-bit rows.
   * - word
     - s + 2
     - ``isolated`` as the sign of the two rows plus one, from a carry tree of
       generate and propagate pairs, and the tau or target word with the pt
       and isolation saturated at 65535 and their flags. A seed centre below
       ``LIST`` passes its tau (null when cleaned or not found) to the rank,
       and target centre 16 + m writes its word, null for a null entry, into
       target entry m.

Here s is the cycle of ``sums_valid`` (100 + 2k). The product and the compare
share no carry chain: the rows stay in carry-save form, only the carry into
their sign is formed, and an assertion checks the result against the
full-width compare. The taus, the cleaned seeds, the isolated taus and the
isolated targets are counted as the centres pass, restarted by seed 0, and
registered after the last centre, so the counts hold from cycle 166 until the
next event's cycle 165. Centres come two cycles apart, so the centre register
still holds its centre in the word stage. The target entries hold until the
next event writes them, at the edge ending 220 at the earliest. The fractions
are read from the context, which the ingest holds until the next swap.

Rank
----

The rank (``lpw_tau_rank``) is the shared rank list (``lpw_rank_list``) keyed by
the full-width tau pt, with the tau word as its item. It keeps ``LIST``
entries in flops (``ranked``), highest pt first. Every entry compares its pt
with the new tau's in the cycle the tau arrives, and the compares are
registered. In the next cycle the entries at or above it keep their place, the
first entry below it takes the new tau, and the entries after that move down
one place. A new tau therefore goes after every entry of equal pt, so taus of
equal pt stay in seed order. A null tau is not inserted.

Tau 0 of every event empties the list before its own insertion, whether it is
a tau, cleaned or null, so the list holds only the taus of one event and every
entry past them is all zero, which is the null tau word. Tau k is in the list
from cycle 105 + 2k, and the list is complete from cycle 135. It is held until
the next event's tau 0 restarts it, at the edge ending 190 at the earliest,
well after the claim has written it into the output buffer at 172. No more
than ``LIST`` taus arrive between two restarts, so no entry falls off the
end.

Egress
------

The egress (``lpw_tau_egress``) takes the event record at the swap: the
sequence number, the overlong flag and the ingest counts from the context, and
the kept and truncated counts of both lists. It needs its own copy because
the lists restart at the swap and the ingest replaces its context at the next
event's swap (176 at the earliest). A counter started by the swap raises
``claim`` in cycle 172.

The output buffer holds two slots of ``LIST`` beats in flops (2 x ``LIST`` x
128 bits, through ``lpw_egress_bank``), each with its ``m_axis_tuser``. The
egress claims a slot in cycle 172 through the shared two-slot claim
(``lpw_slot_claim``). A slot whose last beat is accepted in cycle 172 is free
for that claim, and with both slots claimed the event is dropped. At the edge
that ends 172 the ranked taus and the target entries of a kept event are
written into its slot in one cycle, taus in beats 0 to ``LIST``/2 - 1 and
targets in beats ``LIST``/2 to ``LIST`` - 1, entry 2b in bits 63:0 and entry
2b + 1 in bits 127:64 of each half's beat b. The sequence number and the four
flags are written with them, and the slot becomes readable.

The read side takes the oldest readable slot one beat at a time whenever the
output register is empty or its beat is taken. A slot claimed at 172 is read
in 173, so its first beat is presented in 174 when the previous events have
left and the consumer is ready. The read pointer moves to the other slot when
the last beat is loaded into the output register, so a first beat follows the
previous event's last beat without a gap. A slot is released when its last
beat is accepted.

The retire record (``tau_retire_t``) is formed at the claim for sent and
dropped events alike and registered at the edge that ends 172.
``retire_valid`` is high in cycle 173, and the control adds the record at the
edge that ends 173. The taus, the cleaned seeds and the isolated taus and
targets come from the resolve's counts, and the sent and dropped taus and
targets follow from the claim's outcome.

Control
-------

The control (``lpw_tau_control``) holds the shared APB bridge
(``lpw_apb_bridge``), the register file (``lpw_tau_regfile``) and the
counters (``lpw_tau_counters``). The bridge carries one request struct
(``tau_reg_req_t``: write, address, data, strobes) and one response struct
(``tau_reg_rsp_t``: read data, error) between the APB half and the core
half.

The register file decodes every address of the register map, refuses the
accesses that the interface specification lists, and keeps the configuration
in the shared ``lpw_staged_config`` with ``tau_cfg_t`` as the type parameter
and ``TauCfgDefault`` as the reset value. The three target groups are decoded
as one range from 0x030. With 0x030 taken off the low six address bits, bits
5:4 give the group and bits 3:0 the register, so every group has the same
decode. A write to ``SEED_TYPES`` keeps bits 5:1 only. The ingest takes
``cfg_next`` at a first beat, which is the staged copy while an apply is
pending and the active one otherwise. The counter registers are read through
a window of 32 slots, the nine past the bank reading zero, and those
addresses are refused.

The counters are an ``lpw_counter_bank`` of 23 slots with ``SNAPSHOT_SEQ`` in
slot 5. ``lpw_tau_counters`` forms each slot's step from the retire record
and the discarded particles, the latter added to ``PARTICLES_IN`` and
``PARTICLES_DISCARDED`` in the same step. The bank registers the steps and is
built with ``LATE_CONTROL`` set, so the clear and the snapshot are registered
with the steps, every counter holds what it would hold without the stage, and
the counter registers are loaded one edge after the write that requests a
snapshot. The bridge performs no access in that cycle, which the register file
asserts, so no read sees the registers before they load. The counters assert
that every record balances by itself and that the live counters satisfy the
five balances at every edge.

Memories
--------

Every memory is in flops: the fill and lane stores (2 x ``P`` x 40 bits with
their valid bits), the two lists and their copies in the lanes (4 x ``L``
entries), the target entries (``L`` x 64 bits), the ranked list (``L`` x 88
bits) and the output buffer (2 x ``L`` x 128 bits, with the slot's
``m_axis_tuser``). Each holds an event from a fixed step to a later one, and
the next event writes it only after that. The one exception is the swap
edge, at which the lane store and the list copies load the closed event while
the next event's first pair may be written into the fill store and the
lists. Both sides are flops, so the copies take the values from before the
edge and the writes land after it.
