Seeded-cone jet finder verification plan
========================================

The seeded-cone jet finder is verified at the top level by replaying recorded
cases. The transaction model (``dv/model/lpw_jet_model.py``) answers every
record of a case, and the case writer (``dv/model/lpw_jet_cases.py``, run by
``make jet-cases``) writes the stimulus and the response that the model
expects into ``dv/tests/cases/jet_*``. The testbench ``tb_jet_top`` drives the
stimulus into ``lpw_jet_top`` and scores every output beat, register read and
counter against the records with no tolerance. The model, the case writer and
the testbench are written from the interface and arithmetic specifications of
the seeded-cone jet finder, and none of them reads the RTL. Rules that the
stimulus does not carry, such as which events are dropped, the testbench
derives from the interface specification and the handshakes it observes. The
testbench also clusters every event itself, from the particles that it saw
accepted, and checks the case's records against its own answer before they
are used. The sorter, the cluster loop with the sums, and the axis have unit
testbenches of their own.

Every test starts from a random initial state of the block, with assertions
on, and runs in both simulators. ``make test`` runs the list in
``dv/jet/tests.txt`` (``TEST_BLOCKS=jet`` runs this block alone). A test
passes when the simulator exits with zero and the summary line
``tb_jet_top: N passed, 0 failed`` has N above zero.

Testbench
---------

The clocks, the upstream link, the consumer and the record flow of the APB
host are shared with the other two blocks, and the jet finder adds its own
package, APB host and scoreboard.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - component
     - function
   * - clocks and resets
     - ``clk`` at 575 MHz (1.739 ns). ``pclk`` asynchronous, 2.3 ns unless
       ``+pclk_ps`` sets it, with a random phase. A power-on reset of both
       domains, a read of ``ID`` in the first ``pclk`` cycle after it, and a
       write to ``CONE_R2`` with ``pstrb`` of 0111 that must be refused and
       leave the register at 8404.
   * - upstream link (``tb_upstream``)
     - Replays the ``E`` and ``B`` records with their idle cycles and holds
       each beat until ``s_axis_tready``. It resets with the core.
   * - APB host (``tb_jet_apb_host``)
     - Performs the ``W``, ``R`` and ``K`` records in order, with 0 to 3 idle
       ``pclk`` cycles between accesses and random ``pprot``, and checks
       ``pslverr`` and ``prdata``. A refused read must return zero. Every
       access must complete within 2,000 ``pclk`` cycles.
   * - consumer (``tb_consumer``)
     - Drives ``m_axis_tready`` from ``+ready``: ``always``, ``random:P``
       (ready in P percent of cycles) or ``stall:T:L`` (low for L cycles in
       every T). With ``+claim_edge`` the top holds the ready low while both
       buffer slots are claimed, and lets the older event's last beat be taken
       exactly at the next claim edge or one cycle after it, in turn.
   * - scoreboard (``tb_jet_scoreboard``)
     - Input rules, the testbench's own jets of every event, drop prediction,
       output comparison, latency and rate.
   * - end of test
     - Takes a counter snapshot, reads every counter register, prints the
       latency, rate and cover counts, and exits through ``$fatal`` if any
       check failed. A watchdog (``+timeout``, 2,000,000 cycles) fails a test
       that hangs, and so does a drain that has not emptied the block after
       200,000 cycles.

Case records
~~~~~~~~~~~~

A case is a folder with ``stim.txt`` and ``expect.txt``. Both begin with a
line that names the generator and a header line
``# case NAME, seed N, candidates C, jets J``. The testbench fails a case
whose ``C`` and ``J`` differ from its build. Numbers are decimal except
addresses, register data and words, which are hexadecimal.

``stim.txt`` holds the records of the primary-vertex finder verification plan
(Case records) with the same meaning: ``W`` (timed or not), ``R``, ``E``,
``B``, ``D``, ``K``, ``X`` and repeated blocks (``L``). A ``D`` record here
only waits until the block is empty, because the jet finder has no register
that describes the last event.

.. list-table:: Records of ``expect.txt``, one group an event
   :header-rows: 1
   :widths: 48 52

   * - record
     - meaning
   * - ``O INDEX SEQ TRUNCATED OVERLONG SEEDS_LEFT KEPT``
     - Event ``INDEX``, its sequence number, the three flags of
       ``m_axis_tuser`` and the number of kept particles.
   * - ``J WORD PT``
     - One jet word in rank order and the full-width jet pt that ranks it
       (zero for a null jet). Every group has ``JETS`` of them.
   * - ``C IN BELOW_CUT TRUNCATED CLUSTERED UNCLUSTERED JETS``
     - The counts that land at its retire edge, as if it were sent.
   * - ``A LINE PARTICLES``
     - A beat of ``stim.txt`` line ``LINE`` that is discarded after a forced
       close, and its particle count.
   * - ``X``
     - A core reset. Later groups belong to the next epoch.
   * - ``Y LINE SEQ``
     - The group after it holds if the timed apply of ``stim.txt`` line
       ``LINE`` is taken by the event with sequence number ``SEQ``.
   * - ``L COUNT`` ... ``L end``
     - The groups between them, standing for ``COUNT`` copies whose ``O``
       records count ``INDEX`` and ``SEQ`` on (``SEQ`` modulo 2^16). They
       may hold no ``A`` record.

An event that a core reset cuts off before its retire edge has no group. The
case writer decides this from bounds on the replay delays and refuses to write
a case in which a reset could meet an event at its retire edge.

Replay rules
~~~~~~~~~~~~

The records are replayed by the rules of the primary-vertex finder
verification plan (Replay rules): an event waits for every earlier APB record
and an APB record for every earlier beat, ``X`` records meet an access in
flight and are followed by reads of ``ID`` from the first ``pclk`` cycle
after the release, and ``K`` records start their ``CONTROL`` write a given
number of ``clk`` cycles after the first beat of the event before them. The
read in flight at a reset is a read of ``CONE_R2``, and a ``K`` record reads
all 15 counter registers. Timed writes follow the rules of the same plan
(Timed writes): ``APPLY_EVENT`` chooses the ``Y`` group of every event whose
outcome depends on a timed apply, and with ``pclk`` at the period of ``clk``
the timed applies fix the edge at which the core performs a write.

The testbench keeps every counter increment at its ``clk`` edge: the ``C``
counts of an event at its retire edge (181 cycles after its cycle 0), moved
to the dropped counters when it predicted the drop, and the ``A`` counts 3
cycles after the edge at which the beat is accepted. A snapshot must equal
the count before one edge of the window of its write, less the count at the
last clear, whose edge is as uncertain and is narrowed by the next snapshot.

Own jets
~~~~~~~~

At each event's claim the scoreboard computes the event from the particles
that it saw accepted in the event's window and the configuration that the
event meets. The configuration follows from the writes and applies of
``stim.txt`` that the model accepted, and a core reset returns it to the
reset values. The computation follows the arithmetic specification step by
step: the cut, a stable order by pt, truncation at ``CANDIDATES``, the cone
loop with the wrapped phi difference, the sums, the axis through the
reciprocal table, the phi wrap and saturation, and the rank. It gives every
count of the ``O`` and ``C`` records and every ``J`` record, and each must
equal the case's record. An event that a timed apply reached too late is
computed with the configuration from before the apply. Most cover points of the arithmetic are counted
here.

Checkers
--------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - checker
     - rule
   * - input pacing
     - ``s_axis_tready`` is high outside reset except while a first beat
       waits fewer than 86 cycles after the previous event's cycle 0. A held
       first beat is taken at exactly cycle 86. ``s_axis_tready`` must rise
       within 16 cycles of the core reset's release.
   * - input order
     - Every accepted beat equals the next beat of the stimulus, and a beat
       that opens an event in the block opens one in the stimulus. A beat
       after cycle 85 of an event without ``tlast`` is discarded, and its
       particles must match the case's ``A`` record.
   * - records
     - The ``O``, ``J`` and ``C`` records of each event equal the
       testbench's own jets of the particles it saw accepted, and the
       particle count equals the non-null words accepted in the window.
   * - drop prediction
     - At cycle 180 of every event the testbench counts the claimed slots. A
       slot is freed by the handshake of its event's last beat in the same or
       an earlier cycle. With two claimed, the event must be missing from the
       output, and its counts move to ``EVENTS_DROPPED`` and
       ``JETS_DROPPED``. With the consumer always ready, no event may be
       dropped.
   * - output compare
     - Every beat of every kept event, in sequence order: ``tdata``,
       ``tlast`` and ``m_axis_tuser``, and ``JETS``/2 beats an event.
   * - output stream
     - A beat is held with its data until taken, a taken beat that is not
       the last is followed by the next in the next cycle with the same
       ``m_axis_tuser``, a beat whose lower word is a null jet is all zero,
       and nothing is unknown while valid. ``m_axis_tvalid`` and
       ``s_axis_tready`` are low in core reset.
   * - latency
     - The first beat is presented at exactly cycle 182 of its event, or in
       the cycle after the last beat of the preceding sent event when that
       beat is taken at cycle 181 or later. The largest cycle measured is
       printed as ``latency N``.
   * - rate
     - The mean spacing of held first beats is printed as ``rate N``.
   * - counters
     - Every snapshot balances exactly (``PARTICLES_IN``, ``EVENTS_IN`` and
       ``JETS_FOUND`` against their causes), equals the count at one edge of
       its access, and no counter falls from the previous snapshot unless a
       clear came between. The counter registers keep their values until the
       next snapshot. ``SNAPSHOT_SEQ`` counts the snapshots performed since
       the core reset. At the end the snapshots taken with a clear and the
       last one add up to the totals of the ``C`` and ``A`` records,
       corrected for the observed drops, and every record of the case has
       been met.
   * - apply timing
     - After every timed apply, ``APPLY_EVENT`` names an event that an edge
       of the write's window leads to, and the case gives a group for it.
       With ``pclk`` at the period of ``clk``, one perform delay fits every
       timed apply.
   * - APB
     - ``pready`` and ``pslverr`` are known in the access phase, read data is
       known on a performed read, and ``pready``, ``pslverr`` and ``prdata``
       are low while ``presetn`` is low. A write with ``pstrb`` of 0111 is
       refused and changes nothing.

The stream and APB rules are also written as concurrent assertions at the end
of ``tb_jet_top``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 16 20 44

   * - test
     - case
     - consumer
     - purpose
   * - smoke
     - smoke
     - always
     - Two jets over soft particles, an empty event and three physics
       events.
   * - empty
     - empty
     - random 50 %
     - No word, null words only, every particle below the cut, every one
       below the seed threshold, a ``constituent_pt`` of 0 and a
       ``seed_pt`` of 65535.
   * - one_particle
     - one_particle
     - always
     - One particle in either word and among null words, at pt on both sides
       of the reset thresholds and at 65535.
   * - thresholds
     - thresholds
     - always
     - Particles at ``seed_pt`` and ``constituent_pt`` and one unit on either
       side, for five pairs of thresholds, a ``seed_pt`` below
       ``constituent_pt`` among them.
   * - truncation
     - truncation
     - always
     - Exactly ``CANDIDATES`` particles, one more, a full window of 172,
       particles below the cut that do not count, and equal pt past the
       limit.
   * - equal_pt
     - equal_pt
     - always
     - Every particle at one pt in arrival order and shuffled, both words of
       a beat at one pt, and jets of equal pt.
   * - one_cone
     - one_cone
     - always
     - Every kept particle in one cone, at R 0.4, R 1.0 and the largest
       ``cone_r2``, and 128 particles of pt 65535 in one jet.
   * - phi_wrap
     - phi_wrap
     - always
     - Seeds at both sides of phi = +-pi with members across it, phi
       differences of exactly 720, axes that wrap, and phi outside
       [-720, 719].
   * - eta_edges
     - eta_edges
     - always
     - Particles and jets at eta -2048 and 2047.
   * - many_seeds
     - many_seeds
     - always
     - Exactly ``JETS`` seeds and more, and a leftover particle just below and
       at ``seed_pt``.
   * - cone_edge
     - cone_edge
     - always
     - Particles at dR^2 equal to ``cone_r2`` and one step past it, for
       ``cone_r2`` from 1 to the largest value.
   * - saturation
     - saturation
     - always
     - Jet pt at and above 65535, ranked by the full-width sum.
   * - radius
     - radius
     - random 80 %
     - Physics events at R 0.1 and R 1.0.
   * - full_rate
     - full_rate
     - always
     - Thirty events of 128 particles in 16 isolated jets back to back: rate
       86, no drops, latency 182.
   * - pu60, pu140, pu200
     - pu60, pu140, pu200
     - random 80, 60 %, always
     - Generated physics events with null words, edge particles, truncated
       and overlong events, input gaps and retunes. pu140 uses a ``pclk``
       equal to ``clk``.
   * - pu200_stall
     - pu200
     - 500 of 1,500 cycles stalled
     - Drops of full physics events.
   * - pu200_claim
     - pu200
     - ``+claim_edge``
     - The older event's last beat taken at the claim edge, so its slot is
       free for the claim, and one cycle after it, so the event is dropped.
   * - mixed_random, mixed_stall
     - mixed
     - random 70 %, 600 of 2,000 cycles stalled
     - Random sizes with gaps, truncated, overlong, empty and null-only
       events, edge and illegal-phi particles, many jets, and retunes over
       the whole register range with refused writes.
   * - cfg_last_beat
     - cfg_last_beat
     - always
     - A configuration change and apply after the last beat of every other
       event. ``pclk`` is 1.9 ns.
   * - regs
     - regs
     - always
     - Reset values, every refusal cause, staged readback, the pending apply,
       counters, a clear and ``SNAPSHOT_SEQ``. ``pclk`` is 7.1 ns.
   * - resets, resets_random
     - resets
     - always, random 50 %
     - Core reset in mid-event and after the traffic, APB reset while events
       stream, and an access in flight at each. resets_random uses a
       ``pclk`` equal to ``clk``.
   * - resets_both, resets_both_random
     - resets_both
     - always, random 60 %
     - Both resets together in mid-event and after the traffic, with an
       access in flight. The configuration and the counters read their reset
       values after it. resets_both_random uses a ``pclk`` equal to ``clk``.
   * - resets_slow, resets_both_slow
     - resets, resets_both
     - random 10 %
     - The same resets with the output buffer full, so that each core reset
       also meets an output event in progress. resets_both_slow uses a
       ``pclk`` equal to ``clk``.
   * - snapshot, snapshot_random, snapshot_claim
     - snapshot
     - 700 of 1,500 cycles stalled, random 60 %, ``+claim_edge``
     - Snapshots, clears with and without a snapshot, and counter reads
       while events are dropped and discarded, at retire edges and among the
       discarded beats of long events, exact values once drained, and a
       refused write with ``apply``, ``snapshot`` and ``clear``.
   * - snapshot_reset, snapshot_reset_fast, snapshot_reset_slow
     - snapshot_reset
     - random 70 %, 700 of 1,500 cycles stalled, random 90 %
     - A core reset returns ``SNAPSHOT_SEQ`` and the counter registers to
       zero, then an APB reset at 11 phases of a write of ``snapshot`` and
       ``clear`` in traffic. The fast test has a ``pclk`` equal to ``clk``,
       the slow one a ``pclk`` of 7.1 ns.
   * - reduced, reduced_stall
     - reduced
     - random 80 %, 400 of 600 cycles stalled
     - The build of 32 candidates and 4 jets: truncation at 32, seeds left
       after 4 jets, full events, overlong events and a wide retune.
   * - apply_timing, apply_timing_random
     - apply_timing
     - always, random 80 %
     - Timed applies whose setup phase starts just before an event's first
       beat and just before an event's last beat, each changing the
       configuration. ``pclk`` equals ``clk``.
   * - retire_edge
     - retire_edge
     - always
     - Timed applies that fix the perform delay, then timed snapshots whose
       setup phase starts just before the retire edge of the event before
       them, each checked at its one edge. ``pclk`` equals ``clk``.
   * - seq_wrap
     - seq_wrap
     - always
     - 65,540 events, most of them one repeated event, so that the sequence
       number wraps from 65535 to 0, then an apply, a drain and counter
       reads. It is left out of coverage runs.

Cover points
------------

The testbench prints every cover point with its count as
``cover: NAME COUNT``. Those of the particles, the cone loop, the axis and the
rank are counted from the testbench's own jets of every claimed event.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - meaning
     - tests that hit it
   * - ``drop``, ``drop_under_stall``, ``drop_with_jets``
     - an event dropped at its claim, one with found jets
     - mixed_stall, pu200_stall, reduced_stall, snapshot,
       snapshot_reset_fast and the claim tests
   * - ``slot_freed_at_claim``, ``last_beat_at_claim_edge``
     - an older event's last beat taken in the claim cycle frees its slot
     - the claim tests, and ``slot_freed_at_claim`` also in reduced_stall
   * - ``first_beat_back_to_back``
     - a first beat right after the previous event's last beat, later than
       cycle 182
     - the stall, claim and slow tests
   * - ``event_empty``, ``event_full``, ``null_word``
     - an event with no particle, one with ``CANDIDATES`` kept, a null word
     - ``event_empty`` in empty, smoke, thresholds and the mixed and snapshot
       tests, the others in most tests
   * - ``event_no_jet``, ``event_null_jets``, ``jets_all_found``,
       ``beat_half_null``
     - an event without a jet, one with some null jets, one with ``JETS``
       jets, an output beat whose upper jet is null
     - most tests, ``jets_all_found`` in full_rate, many_seeds, truncation,
       equal_pt, mixed, snapshot and reduced
   * - ``event_truncated``, ``event_overlong``, ``overlong_input``,
       ``beat_discarded``, ``truncated_at_equal_pt``
     - flags in ``m_axis_tuser``, beats discarded after a forced close, the
       first truncated particle at the pt of the last kept one
     - truncation, the physics, mixed, snapshot and reduced tests
   * - ``back_to_back_event``, ``first_beat_held``, ``input_gap``
     - a first beat held until cycle 86, a gap inside an event
     - every test, and ``input_gap`` in the physics, mixed, resets, radius,
       snapshot and reduced tests
   * - ``output_backpressure``
     - a valid output beat not taken
     - random, stall and claim tests
   * - ``particle_below_cut``, ``particle_at_cut``, ``pt_tie_kept``
     - a particle below ``constituent_pt``, one at it, two kept particles of
       equal pt
     - most tests
   * - ``seed_at_threshold``, ``seed_below_threshold``
     - a seed at exactly ``seed_pt``, a loop ended by an unused particle
       below it
     - thresholds, empty, one_particle, cone_edge and the physics tests
   * - ``particle_at_cone_edge``
     - a particle that joins a jet at dR^2 equal to ``cone_r2``
     - cone_edge
   * - ``wrap_up``, ``wrap_down``, ``jet_phi_wrapped``, ``phi_illegal``
     - a member whose phi difference wraps up and one that wraps down, a jet
       axis that wraps, a particle with phi outside [-720, 719]
     - phi_wrap, eta_edges, mixed and the physics tests, ``phi_illegal`` in
       phi_wrap and mixed only
   * - ``eta_edge``
     - a particle at eta -2048 or 2047
     - eta_edges, one_cone and the physics tests
   * - ``jet_one_particle``, ``jet_takes_all``
     - a jet of one particle, a jet of every kept particle
     - most tests, ``jet_takes_all`` in one_cone, phi_wrap, cone_edge,
       saturation and others
   * - ``seeds_left``
     - an unused particle at or above ``seed_pt`` after the last jet
     - many_seeds, equal_pt, truncation, mixed, snapshot and reduced
   * - ``rank_tie``
     - two found jets of equal full-width pt
     - equal_pt, cone_edge, full_rate and others
   * - ``jet_saturated``
     - a jet pt above 65535
     - saturation, one_cone, eta_edges, truncation and reduced
   * - ``cone_smallest``, ``cone_largest``
     - a ``cone_r2`` of 525 (R 0.1) or less, of 52525 (R 1.0) or more
     - cone_edge, radius, and others
   * - ``core_reset``, ``apb_reset``, ``both_resets``,
       ``core_reset_forgets_events``, ``core_reset_cuts_output``
     - resets in traffic, a core reset that cuts off events and an output
       event in progress
     - the resets, resets_both and snapshot_reset tests,
       ``core_reset_cuts_output`` in the two slow tests only
   * - ``core_reset_in_input``, ``core_reset_in_clustering``,
       ``core_reset_in_output``, ``core_reset_idle``
     - a core reset that meets an event in its input window, an event
       between its window and its claim, an event in the output buffer, or
       nothing in flight
     - the resets and resets_both tests, ``core_reset_in_output`` in the two
       slow tests only
   * - ``core_reset_in_flight``, ``apb_reset_in_flight``
     - an access met by the reset
     - the resets and snapshot_reset tests, and ``apb_reset_in_flight`` also
       in the resets_both tests
   * - ``pslverr_after_core_reset``, ``pslverr_after_apb_reset``
     - accesses refused while the core side recovers
     - every test at power-on, and the resets and snapshot_reset tests
   * - ``pslverr_address``, ``pslverr_read_only``, ``pslverr_read_control``,
       ``pslverr_cone_zero``, ``pslverr_seed_zero``, ``pslverr_apply``,
       ``pslverr_pending``, ``pslverr_strobe``
     - each refusal cause
     - regs, ``pslverr_apply`` also in the mixed and snapshot tests,
       ``pslverr_pending`` also in the mixed tests, and ``pslverr_strobe`` in
       every test
   * - ``apply``, ``staged_write``, ``counter_clear``
     - configuration and counter traffic
     - every test with a retune, and ``counter_clear`` in regs and the
       snapshot tests
   * - ``apply_after_last_beat``, ``apply_before_first_beat``
     - an apply that starts within 86 cycles after an event's last beat
       with no first beat between, and a first beat at most 16 cycles after
       an apply completes
     - cfg_last_beat and most tests with a retune
   * - ``apply_timed``
     - an event scored against the group that ``APPLY_EVENT`` chose
     - the apply_timing and retire_edge tests
   * - ``apply_at_first_beat_minus_1``, ``apply_at_first_beat``,
       ``apply_at_first_beat_plus_1``
     - a timed apply performed one edge before an event's first beat, at it
       and one edge after it, counted once the delay is known
     - the apply_timing and retire_edge tests
   * - ``apply_at_last_beat_minus_1``, ``apply_at_last_beat``,
       ``apply_at_last_beat_plus_1``
     - the same at an event's last beat
     - the apply_timing tests
   * - ``snapshot_before_retire_edge``, ``snapshot_at_retire_edge``,
       ``snapshot_after_retire_edge``
     - a snapshot performed one edge before an event's retire edge, at it
       (without the event's counts) and one edge after it (with them)
     - retire_edge
   * - ``drain``, ``counter_balance``, ``snapshot``, ``snapshot_seq``
     - the drain and the counter checks ran
     - every test
   * - ``snapshot_in_traffic``, ``snapshot_increment_in_window``
     - a snapshot taken before the last event's retire edge, and one whose
       access spans an increment
     - the snapshot, snapshot_reset and retire_edge tests
   * - ``snapshot_clear``, ``clear_in_traffic``, ``counter_hold``
     - a clear with a snapshot, a clear alone before the last event's retire
       edge, counter registers read again without a snapshot
     - the snapshot tests, and ``snapshot_clear`` also in the
       snapshot_reset tests
   * - ``counter_harvest``
     - the totals checked as the sum of the snapshots taken with a clear
     - every test but regs, snapshot, snapshot_random and snapshot_claim
   * - ``snapshot_reset_completed``, ``snapshot_reset_performed``,
       ``snapshot_reset_lost``
     - a write of ``snapshot`` and ``clear`` completed before the APB reset,
       abandoned by it and performed, abandoned and not performed
     - the snapshot_reset tests

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - test
     - module
     - scope
   * - ``jet_sorter`` (``dv/unit/jet_sorter``)
     - ``lpw_jet_sorter``
     - Directed and random insert streams at 128 and 32 entries, checked
       every cycle against a stable sort of every particle inserted since
       the swap, with the kept and truncated counts.
   * - ``jet_cluster`` (``dv/unit/jet_cluster``)
     - ``lpw_jet_cluster`` and ``lpw_jet_sums``
     - Sorted lists loaded at the swap, with every seed, mask, wrap
       direction, sum, ``seeds_left`` and count checked against a reference
       of the cone loop and the jet sums, at five corners of ``CANDIDATES``
       and ``JETS``.
   * - ``jet_axis`` (``dv/unit/jet_axis``)
     - ``lpw_jet_axis``
     - Random and edge sums and moments, halves of the rounding among them,
       against the axis rule of the arithmetic specification, back to back,
       with a core reset in mid-stream.

``make test`` runs each with seeds 1, 2 and 3.

Proofs
------

``make formal`` proves the sorter at 4, 8 and 32 candidates (the list ordered
and equal to a stable insertion of the words taken since the swap, balanced by
the truncated count), the cluster at 4 and 8 candidates (every seed at the
first unused slot and above the threshold, a particle in one jet at most, the
cone test by the arithmetic specification's formula) and the egress at 2, 4
and 8 jets (AXI hold, kept events in claim order with their own jets, whole
drops at the claim, the first beat's cycle and a ready bound, the retire
record). Every proof is unbounded. ``formal/README.rst`` gives the properties,
harnesses and run times. The same property modules are bound into the
sorter, cluster and egress of every top-level test through
``formal/jet_checks.f``, with the APB bridge's properties in the shared
bridge, so the properties also run as concurrent assertions at the product
size.

Model tests
-----------

``dv/model/test_jet_model.py`` checks the transaction model against values
worked by hand (the end entries of the reciprocal table, a two-particle jet,
the phi wrap of an axis, ties in rank and the rank by full-width pt,
truncation at 129, the cone edge and the thresholds, ``seeds_left``, a forced
close) and its register, counter, drop and claim behavior on small events,
the sequence number's wrap, the records of timed applies and repeated
events, and that the committed cases equal what ``make jet-cases`` writes. It
runs as a script and prints one line a test. ``make test`` runs it as
``model.test_jet_model``, which passes when the script exits with zero,
prints at least one ``pass`` line and no ``FAIL`` line. Coverage runs leave
it out.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - figure
     - target
     - result (``make test TEST_BLOCKS=jet``)
   * - tests
     - every test passes
     - 51 of 51: the 41 top-level tests, three seeds of each of the three
       unit testbenches and the model self-test
   * - latency of the first beat
     - exactly 182 cycles
     - 182 in every sample of every top-level test
   * - rate
     - one event every 86 cycles
     - 86.00 in every top-level test, full_rate (30 events of 128 particles
       and 16 jets) included
   * - drops with the consumer ready
     - none
     - none in any test with ``+ready=always``

With ``JOBS=3`` the run took 2 minutes 48 seconds, seq_wrap included, on a
machine that other work shared.

Coverage
--------

``make coverage`` runs the jet finder's unit and top-level tests under
Verilator with line and user coverage, and checks the block on the files of
``rtl/lpw_jet.f`` (its own units and the shared bridge, counters, framer,
slot claim, staged configuration and synchronizers). Its cover points are the
names of the table above, counted from the top-level tests that passed. The
block needs 90% of lines and of branches and every cover point hit.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - figure
     - target
     - result
   * - lines
     - 90%
     - 100% of 518 lines
   * - branches
     - 90%
     - 100% of 299 branches
   * - cover points
     - every one
     - all 89 hit

The figures were measured by ``make coverage`` under ``.ci/run`` on a clean
clone. Three exclusions apply to the block, each with its reason in
``dv/coverage/exclusions.txt``: the axis's constant reciprocal function, which
runs only at elaboration, and the two early returns of the cluster's check of
the loaded list, which only a list out of order takes.

Running
-------

A single test can be run by hand from the repository root, for example:

.. code-block:: text

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     --top-module tb_jet_top -f rtl/lpw_jet.f -f dv/jet/tb.f
   obj_dir/Vtb_jet_top +case=dv/tests/cases/jet_mixed +seed=20 +ready=random:70

The plusargs are ``+case=DIR``, ``+seed=N``, ``+ready=MODE``,
``+pclk_ps=N``, ``+timeout=CYCLES`` and ``+claim_edge``. The defines
``TB_CANDIDATES`` and ``TB_JETS`` set ``CANDIDATES`` and ``JETS``. Every line
of ``dv/jet/tests.txt`` names a test, its case and its seed, followed by
plusargs. Words ``candidates=N`` and ``jets=N`` among them run the test on
that build, which is built once for all the tests that name it, and
``coverage=no`` leaves the test out of coverage runs. The simulator commands
of the project are listed in ``tools/``.

Limits
------

The cases other than ``reduced`` are written for 128 candidates and 16 jets
and run only on that build. Only timed writes meet a first or last beat at a
chosen cycle, and the exact-cycle cover points rest on the perform delay
found by the timed applies, which holds only while ``pclk`` runs at the
period of ``clk``. seq_wrap is left out of coverage runs, so its
``sequence_wrap`` count is printed but is not a cover point of the table. No
test reaches the wrap of a counter at 2^32 or of ``SNAPSHOT_SEQ`` at 2^16.
