Seeded-cone jet finder microarchitecture
========================================

The jet finder is a fixed schedule of units that an event passes in order. An
event owns an 86-cycle slot at the ingest, and every later step happens at a
fixed cycle after the event's cycle 0, so two events are in flight at once and
no unit ever waits on data. A context (``jet_ctx_t``) carries each event's
configuration, sequence number, flags and counts from unit to unit.

.. code-block:: text

   s_axis --> ingest --> sorter --> cluster --> sums --> axis --> rank --> egress --> m_axis
              (cuts,     (C by pt,  (store, C   (4 groups (means,  (J jets  (2 slots,
              products)  2 a cycle) lanes, loop) a jet)   wrap)    by pt)   J/2 beats)
   APB -----> control (shared bridge, staged configuration, counter bank)

Schedule
--------

Cycles count from the event's first accepted beat.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - step
     - cycles
     - unit
   * - input window, forced close at the end of 85
     - 0 to 85
     - ingest
   * - words of the beat of cycle t inserted into the sorter
     - edge ending t + 4, last 89
     - ingest, sorter
   * - swap: the store loads the list, and the sorter restarts holding only
       the pair inserted at the same edge (the next event's first beat, when
       it was accepted in cycle 86)
     - edge ending 90
     - sorter, cluster
   * - cone loop, jet k from cycle 91 + 4k, mask registered at the end of 94 + 4k
     - 91 to 154
     - cluster
   * - ``seeds_left`` and the clustered count, joined to the event record
     - 157
     - cluster, top
   * - sums of jet k presented
     - 102 + 4k, last 162
     - sums
   * - jet k presented by the axis
     - 111 + 4k, last 171
     - axis
   * - jet k in the ranked list
     - 113 + 4k, complete from 173
     - rank
   * - claim and slot write
     - 180
     - egress
   * - retire edge
     - edge ending 181
     - egress, control
   * - output beats presented, consumer ready
     - 182 to 181 + ``JETS``/2 (189)
     - egress

The last figures of a row are those of jet ``JETS`` - 1 in the product build.
A build with fewer jets finishes the loop, the sums and the rank earlier and
holds its results until the fixed claim.

Ingest
------

The ingest (``lpw_jet_ingest``) is built on the shared ingest front end
(``lpw_ingest_front``), which it shares with the primary-vertex finder. The
front end holds the event framer (``lpw_event_framer``), which paces first
beats 86 cycles apart, closes an event at the end of cycle 85 and discards
beats up to ``tlast`` after a forced close. It also holds the input register.
At the first beat it copies ``cfg_next`` and the sequence number into one of
two context buffers, so that the next event can start while the closed one
still waits for its swap, and it times the swap from the close. A beat
accepted in cycle t passes four registers.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - stage
     - edge ending
     - holds
   * - input
     - t
     - The beat, and whether it opened an event, belongs to an open one or
       was discarded.
   * - cut
     - t + 1
     - For each word: present (nonzero pt in an open event), passed (pt at
       or above ``constituent_pt`` of the event), and pt x eta and pt x phi
       each as the two rows of a carry-save tree.
   * - product
     - t + 2
     - For each word the lower 14 bits of both products added, with their
       carry out, and the upper bits of both rows.
   * - order
     - t + 3
     - The pair as ``insert[1:0]``, with the upper bits of the products added
       beside the pt compare, and the event counts.

The cut stage reduces the partial products of each 16 by 12 (eta) or 16 by 11
(phi) multiply to two rows, five levels of 3:2 compressors deep, and no carry
chain. The sign row holds the complement of pt and one more row completes the
negation. The rows and the tree come from the shared carry-save functions
(``lpw_carry_save_pkg``), which the axis also uses. The carry-propagate add is
split over the two later stages, 14 bits in the product stage and the rest in
the order stage. An assertion checks the finished products against pt x eta
and pt x phi.

The order stage swaps the pair only when word 1 passed and either word 0 did
not or word 1 has the higher pt. A tie therefore keeps the arrival order, and
a lone passing word is always in ``insert[0]``. The sorter takes the pair at
the edge ending t + 4.

The particles in, below the cut and passed are counted in the order stage and
restarted there by the event's first beat. The last count of an event lands
at the edge ending 88 (beat accepted in 85), and the first count of the next
event at the edge ending 89 at the earliest (first beat in 86). The context is
taken at the edge ending 89, between the two, so ``swap`` and ``ctx`` are
valid together in cycle 90. The overlong flag is set at the forced close and
cleared when the next first beat reaches the order stage, at the same edge.

The nonzero words of a beat discarded after a forced close are counted in the
cut stage and presented as ``discard_count`` in cycle t + 3, so that the
control adds them at the edge ending t + 3.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - output
     - valid in cycle
   * - ``event_start``, ``event_seq``
     - 0, combinational with the first beat
   * - ``insert``
     - t + 4 for a beat accepted in t, so 4 to 89 for the event's own beats
   * - ``discard_count``
     - t + 3 for a discarded beat accepted in t
   * - ``swap``, ``ctx``
     - 90

Sorter
------

The sorter (``lpw_jet_sorter``) holds ``CANDIDATES`` entries in flops, valid
entries first and ordered by pt, entry 0 the highest. It is built on the
shared sorted list (``lpw_sort_list``), whose entries hold a key beside an
opaque payload, with pt as the 16-bit key and the other particle fields as the
payload. Each cycle it takes the pair ``insert[1:0]`` from the ingest. Every
entry compares its pt with both new words. An entry is ahead of a new word
when it is valid and its pt is at least the word's pt, and every entry is
ahead of an absent word. Because the ingest orders the pair, both compare
results are a run of ones followed by zeros, and an entry ahead of
``insert[0]`` is also ahead of ``insert[1]``. With p entries ahead of
``insert[0]`` and q ahead of ``insert[1]``, entry j takes:

- its own value, for j < p;
- ``insert[0]``, for j = p;
- entry j - 1, for p < j <= q;
- ``insert[1]``, for j = q + 1;
- entry j - 2, for j > q + 1.

Exactly one source is selected for each entry, so the next value is an AND-OR
of five sources. The one-cycle loop holds a single 16-bit compare, a decode of
two gates and the five-way select. The pair compare lies in the ingest to keep
it out of this loop. An entry moved past ``CANDIDATES`` - 1 falls off the end,
and a new word whose place would be ``CANDIDATES`` is not taken. A new word
goes after every entry of equal pt, and ``insert[0]`` before ``insert[1]``, so
the list is the order of the kept particles in the arithmetic specification.

The kept count is the number of valid entries. Each cycle the sorter adds the
new words to it, limits the sum to ``CANDIDATES`` and adds the excess to the
truncated count, which covers both a word that pushes the lowest entry off and
a word that is not taken.

A swap treats the list as empty for the compare and for the load, so the
inserts of the swap cycle, which are the next event's first words, land in
entries 0 and 1, and both counts restart from that cycle's words. The last
insert of an event is taken at the edge ending 89, so ``list``, ``kept`` and
``truncated`` hold the complete event in cycle 90, while ``swap`` is high, and
the cluster loads them at the edge ending 90. A reset clears the valid bits
and the counts. The particle fields are not reset and are never read while
their entry is invalid.

Cluster
-------

The cluster (``lpw_jet_cluster``) holds the kept particles of one event and
runs the cone loop over them. At the swap (the edge ending 90) it loads the
sorter's ``list`` into its store, takes ``cone_r2`` from the event's context
and sets two bits for every slot: unused, which is the slot's valid bit, and
seed, which is set when the slot is valid and its pt is at least ``seed_pt``.
The store and the seed bits then hold until the next swap, 176 at the
earliest, and the sums read the store through ``store``.

A step counter started by the swap runs the loop. Jet k occupies cycles
91 + 4k to 94 + 4k, and all ``JETS`` iterations run for every event, found or
not. Every lane of the ``CANDIDATES`` lanes works on its own slot.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - stage
     - edge ending
     - holds
   * - select
     - 91 + 4k
     - The seed: its eta and phi and whether it is found. The first unused
       slot is found with a parallel prefix OR over the unused bits (one OR
       level for each power of two up to ``CANDIDATES``), and its eta, phi
       and seed bit are taken with a one-hot AND-OR select. ``found`` is the
       seed bit of that slot, and it is zero when no slot is unused.
   * - delta
     - 92 + 4k
     - For each lane the eta distance to the seed and the wrapped dphi with
       its direction (up when raw < -720, down when raw >= 720).
   * - square
     - 93 + 4k
     - For each lane the square of the eta distance and of dphi.
   * - compare
     - 94 + 4k
     - The masks of jet k. A lane is in the cone when its slot is unused,
       the seed is found and the sum of the squares is at most ``cone_r2``.
       The unused bits of the lanes in the cone are cleared at the same edge.
       ``in_cone``, ``wrap_up`` and ``wrap_down`` (both limited to the lanes
       in the cone) and ``seed`` (found, jet index, eta, phi) are
       registered.

The eta distance is formed from both differences at once, so that its
magnitude is a select, and it saturates at 511. A lane with a distance of
363 or more is outside every cone that the 17-bit ``cone_r2`` can describe,
and 511 squared is too, so the saturation never changes a decision and the
square needs only a 9 by 9 multiply. dphi stays in [-720, 719] for any phi,
legal or not, and is squared as an 11-bit signed value.

The seed registers are written only in the select stage and hold for the
whole iteration. The delta and square registers are written every cycle, so
they hold the values of the current seed from the edge ending 92 + 4k and
93 + 4k on, and the compare stage reads them in cycle 94 + 4k. For a seed
that is not found no lane is in the cone, no unused bit changes, and the
seed's eta and phi read zero.

After the loop the unused bits stay unchanged until the next swap. The
cluster forms the event counts at the same steps for every ``JETS``: at the
edge ending 155 it registers ``seeds_left`` (some unused slot has its seed
bit set) and the number of valid slots that are no longer unused in four
groups of ``CANDIDATES`` / 4, and at the edge ending 156 it adds the groups
into ``clustered``.

The step counter, the unused bits, ``mask_valid``, ``counts_valid`` and the
counts are reset. The store, the seed bits, the lane registers, the masks and
``seed`` are not, and are read only under a strobe.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - output
     - valid in cycle
   * - ``store``
     - 91 to the next swap
   * - ``mask_valid``
     - 95 + 4k, one cycle for each jet
   * - ``seed``, ``in_cone``, ``wrap_up``, ``wrap_down``
     - 95 + 4k to 98 + 4k, and those of the last jet until the next
       event's 94
   * - ``counts_valid``
     - 157, for one cycle
   * - ``seeds_left``, ``clustered``
     - 157 to the next event's 156

Sums
----

The sums (``lpw_jet_sums``) reduce the members of one jet to its sums, one jet
every four cycles. ``mask_valid`` in cycle 95 + 4k starts jet k, and group g
of its four groups (slots g x ``CANDIDATES`` / 4 onwards) is read in cycle
95 + 4k + g, while the cluster holds the jet's masks and seed. Builds with
fewer candidates pad their groups to 32 lanes with zeros, so that the sums
leave at the same cycle for every ``CANDIDATES``.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - stage
     - edge ending
     - holds
   * - lanes
     - 95 + 4k + g
     - For each lane of the group: pt, ``pt_eta`` and ``pt_phi`` when the
       slot is in the cone, pt when it wrapped up, pt when it wrapped down,
       and the member bit. Every other value is zero.
   * - quads
     - 96 + 4k + g
     - Eight sums of four lanes each.
   * - pairs
     - 97 + 4k + g
     - Two sums of four quads each.
   * - total
     - 98 + 4k + g
     - The running total of the jet plus both pairs. On the jet's last group
       the total and the seed are also registered as ``sums``.

Every group carries a valid bit, a first-group marker, a last-group marker
and a copy of the seed (found, jet index, eta and phi) through the stages
beside its data. The running total restarts on the first-group marker, not on
the next mask, so the first group of jet k + 1, which enters the lanes stage
in the cycle after the last group of jet k, never meets the sums of jet k.

The sums of jet k are registered at the edge ending 101 + 4k. ``sums_valid``
is high in cycle 102 + 4k (102 for jet 0 and 162 for jet 15), and ``sums``
holds until the next ``sums_valid``. No sum can overflow its field (23 bits
for S, U and D, 35 for E, 34 for F, 8 for the count). A jet that is not found
leaves with its index, ``found`` zero and every other field zero. The group
sequence, the markers and ``sums_valid`` are reset, and the data registers
are not.

Axis
----

The axis (``lpw_jet_axis``) turns the sums of one jet into its jet word. It is
a pipeline of nine registers that takes a new jet in any cycle, so it keeps up
with the sums, which send one jet every four cycles. The jet (``jet_t``), its
index and ``jet_valid`` are registered and presented nine cycles after
``sums_valid``, so jet k leaves the axis in cycle 111 + 4k.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - register
     - holds
   * - 1
     - The sums as they arrive.
   * - 2
     - The leading one e of S and the table index f, the seed's eta and phi
       times S as carry-save rows, and U and D.
   * - 3
     - ``RECIP[f]`` and both moments as carry-save rows modulo 2^33: E minus
       the seed term, and F minus the seed term plus 1440 (U - D), taken from
       U and the complement of D.
   * - 4
     - The low 17 bits of each moment added, with their carry.
   * - 5
     - ``M_eta`` and ``M_phi`` complete.
   * - 6
     - ``M_eta R`` and ``M_phi R`` as carry-save rows.
   * - 7
     - The three segments of each product summed both with and without a
       carry in.
   * - 8
     - The segments selected, then ``d_eta`` and ``d_phi``, as
       ((M R >> (e + 15)) + 1) >> 1, which equals the rounding of the
       arithmetic specification.
   * - 9
     - The jet: eta, phi after one wrap step, pt saturated at 65535 with its
       flag, the count and the full-width pt.

The carry-save rows of registers 2, 3 and 6 are formed with the shared
functions of ``lpw_carry_save_pkg`` (the 3:2 compressor, the tree of thirteen
rows and the rows of a product with a signed coordinate), on 64-bit rows of
which the axis keeps the low bits. The moments are formed modulo 2^33. The
arithmetic specification bounds them by 33 bits, so only the low 33 bits of E,
F and the seed terms enter. No carry chain of the axis is longer than 17 bits,
and the segment selects are registered apart from the segment sums so that
synthesis keeps them apart. The reciprocal table is a constant table of 512
entries of 16 bits, built at elaboration by a function of the table's formula,
and read in register 3. The offsets are held in 11 bits (the specification
keeps them within the cone, below 363 units), and an assertion checks that the
shift in register 8 drops no significant bit. A null jet (``found`` clear)
leaves as an all-zero ``jet_t``.

Rank
----

The rank (``lpw_jet_rank``) keeps the found jets of one event in a list of
``JETS`` entries in flops (``ranked``), ordered by the full-width pt
(``pt_full``), highest first. It is built on the shared rank list
(``lpw_rank_list``), with ``pt_full`` as the key, the jet word as the item and
``found`` as the item's valid flag. Every entry compares its pt with the new
jet's in the cycle the jet arrives, and the compares are registered. In the
next cycle the entries at or above it keep their place, the first entry below
it takes the new jet, and the entries after that move down one place. Jets
arrive four cycles apart, and an assertion checks that two never arrive in
consecutive cycles. A new jet therefore goes after every entry of equal pt, so
jets of equal pt stay in the order they were found. A null jet is not
inserted.

Jet 0 of every event empties the list before its own insertion, so the list
holds only the jets of one event and every entry past the found jets is all
zero, which is the null jet word. Jet k is in the list from cycle 113 + 4k,
and the list is complete from cycle 173 (jet 15). It is held until the next
event's jet 0 restarts it, at cycle 198 at the earliest, well after the claim has
written it into the output buffer at 180. No more than ``JETS`` jets arrive
between two restarts, so no entry falls off the end.

Egress
------

The top carries each event's record (``jet_event_t``) to the egress. It takes
the context, the kept count and the truncated count at the swap, because the
ingest replaces its context at the next event's swap (176 at the earliest).
The cluster's ``seeds_left`` and clustered count join the record in cycle 157,
and a counter started there raises ``claim`` in cycle 180.

The egress (``lpw_jet_egress``) holds two slots of ``JETS``/2 beats in flops
(2 x ``JETS`` x 64 bits), each with its ``m_axis_tuser``. It claims a slot in
cycle 180 through the shared two-slot claim (``lpw_slot_claim``). A slot whose
last beat is accepted in cycle 180 is free for that claim, and with both slots
claimed the event is dropped. At the edge that ends 180 the ranked list of a
kept event is written into its slot in one cycle, rank 2b in bits 63:0 and
rank 2b + 1 in bits 127:64 of beat b, together with the sequence number and
the truncated, overlong and ``seeds_left`` flags, and the slot becomes
readable.

The read side takes the oldest readable slot one beat at a time whenever the
output register is empty or its beat is taken. A slot claimed at 180 is read
in 181, so its first beat is presented in 182 when the previous events have
left and the consumer is ready. The read pointer moves to the other slot when
the last beat is loaded into the output register, so a first beat follows the
previous event's last beat without a gap. A slot is released when its last
beat is accepted.

The retire record (``jet_retire_t``) is formed at the claim for sent and
dropped events alike and registered at the edge that ends 180. ``retire_valid``
is high in cycle 181, and the control adds the record at the edge that ends
181. The number of found jets is counted in the ranked list, and the
unclustered count is the kept count minus the clustered count.

Control
-------

The control (``lpw_jet_control``) holds the shared APB bridge
(``lpw_apb_bridge``), the register file (``lpw_jet_regfile``) and the
counters (``lpw_jet_counters``). The bridge carries one request struct
(``jet_reg_req_t``: write, address, data, strobes) and one response struct
(``jet_reg_rsp_t``: read data, error) between the APB half and the core half.

The register file decodes every address of the register map, refuses the
accesses that the interface specification lists (a zero ``cone_r2`` or
``seed_pt`` among them), and keeps the configuration in the shared
``lpw_staged_config`` with ``jet_cfg_t`` as the type parameter and
``JetCfgDefault`` as the reset value. The ingest takes ``cfg_next`` at a first
beat. The counter registers are read by the slot in address bits 5:2.

The counters are an ``lpw_counter_bank`` of 16 slots with ``SNAPSHOT_SEQ`` in
slot 6. ``lpw_jet_counters`` forms each slot's step from the retire record and
the discarded particles, the latter added to ``PARTICLES_IN`` and
``PARTICLES_DISCARDED`` in the same step. The bank is built with
``LATE_CONTROL`` set, so the clear and the snapshot are registered with the
steps and every counter register holds what it would hold without the stage.
Assertions check that every retire record balances by itself and that the
live counters keep the three balances at every edge.
