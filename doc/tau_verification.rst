Tau and isolation engine verification plan
==========================================

The tau and isolation engine is verified at the top level by replaying
recorded cases. The transaction model (``dv/model/lpw_tau_model.py``) answers
every record of a case, and the case writer (``dv/model/lpw_tau_cases.py``, run
by ``make tau-cases``) writes the stimulus and the response that the model
expects into ``dv/tests/cases/tau_*``. The testbench ``tb_tau_top`` drives the
stimulus into ``lpw_tau_top`` and scores every output beat, register read and
counter against the records with no tolerance. The model, the event
generator, the case writer and the testbench are written from the interface
and arithmetic specifications of the tau and isolation engine, and none of
them reads the RTL. Rules that the stimulus does not carry, such as which
events are dropped, the testbench derives from the interface specification
and the handshakes it observes.

Transaction model
-----------------

The model is one Python class, ``Block``, built for a pair of parameter
values (``PARTICLES`` of 32, 64 or 128 and ``LIST`` of 4, 8 or 16). It takes
the records of a case one at a time: an APB write or read, an input event
given as its beats with their idle cycles, a counter snapshot or clear whose
edge the stimulus does not fix, a drain, and a core or APB reset. It holds the
staged and active configuration, the pending apply, ``APPLY_EVENT``, the
sequence number, the 22 counters, the counter registers and ``SNAPSHOT_SEQ``.

For an event the model closes the input at ``tlast`` or at the end of cycle
85, lists the discarded beats with their particle counts, and takes the
pending apply at the event's first beat. It then follows the arithmetic
specification step by step: the cut and the store in arrival order, the seed
and target candidates, both lists in stable pt order with their truncation,
the integer ``dr2`` with the wrapped phi difference, the inner cone and the
annulus of every centre, seed cleaning in seed order, the sums, prongs and
isolation compares at full width, saturation, the tau and target words and
the rank. It returns the ``LIST`` output beats with ``m_axis_tuser`` and every
count that the event adds at its retire edge. A helper lists the balances of
the interface specification (Counters) that a set of counter values breaks.

The model refuses an access whose answer depends on timing that the stimulus
leaves open: a counter read after a snapshot in traffic, and a snapshot or
clear while events may still be in flight. The case writer likewise refuses a
read of ``APPLY_EVENT`` after a timed apply and of a counter that depends on
drops. It writes a ``K`` record or a ``Y`` group there instead, and the
testbench checks those from its own timeline.

Float64 answer
~~~~~~~~~~~~~~

Beside the bit-exact answer the model computes every event a second time in
float64, on its own code path: pt and sums in GeV, cone membership on ``dr2``
formed in float64 from eta and phi in pi/720 units with the phi difference
taken modulo 1440, and isolation as the ratio of the isolation to the pt
against the fraction over 256. Deciding the cones on ``dr2`` in (pi/720)^2
units rather than on a distance in radians follows design review finding
TI-4: at an outer radius of 8281, a particle at deta 0 and dphi 91 lies inside
in integers and outside in radians, and about a quarter of all lattice points
on cone edges up to a radius of 20,000 move in the same way. The model
compares every field of every tau and target word with the float64 answer
(pt, eta, phi, prongs, the isolated flag, both saturation flags, the
isolation, the zero bits and the passed-on bits 42:0) and the stored count and
truncation flags, and the case writer refuses to write an event with any
difference.

Output buffer and drops
~~~~~~~~~~~~~~~~~~~~~~~

The model counts an event as sent unless the caller marks it dropped, and a
dropped event moves its event, tau and target counts to the dropped counters.
A separate function gives the handshake cycle of every output beat, or a drop,
for given cycles 0 of the events and a consumer ready function: each event
claims a slot at cycle 172, a slot is freed by the handshake of its event's
last beat in the claim cycle or earlier, and the first beat is presented at
cycle 174 or in the cycle after the preceding sent event's last beat. A second
function gives the cycles 0 of events sent back to back with their idle cycles
and the input pacing of 86 cycles. The case writer does not use them, because
the drops of a replay depend on the testbench's consumer, and writes every
event's counts as if it were sent.

Event generator
---------------

``dv/model/lpw_tau_events.py`` places hard-scatter objects over pile-up
particles in a region of 600 by 600 units (about 2.6 in eta and phi) around
a random centre. In one event in ten the centre lies at eta -1900 or 1900, so
that particles reach both eta edges, and the centre's phi is uniform, so that
many regions straddle phi = +-pi. Eta is clamped to [-2048, 2047] and phi is
wrapped into [-720, 719]. Every word carries random ignored bits 63:43.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - object
     - content
   * - pile-up
     - Poisson with a mean of 0.5 particles a pile-up vertex (30, 70 and 100
       at pile-up 60, 140 and 200), pt 0.3 GeV plus an exponential of mean
       0.9 GeV, of type charged hadron, photon, neutral hadron, electron and
       muon in shares of 60, 26, 12, 1.5 and 0.5 %, ``pv`` clear.
   * - hadronic tau
     - Poisson, mean 0.8 an event. Visible pt uniform from 20 to 150 GeV,
       one prong (75 %) or three. The prongs are charged hadrons with ``pv``
       set, and neutral pions add one or two photons each (Poisson, mean 1.2
       pions for one prong and 0.4 for three). The products share the
       visible pt by a Dirichlet draw and spread around the axis with a
       Gaussian of 275/pt units (pt in GeV), at least one unit.
   * - isolated lepton or photon
     - Poisson, mean 0.6 an event, an electron, muon or photon of pt 5 to
       100 GeV (power law of index 2). Three electrons in ten bring a
       bremsstrahlung photon of 5 to 30 % of the pt beside them.
   * - lepton inside a jet
     - Poisson, mean 0.3 an event, an electron or muon of 5 to 30 GeV, 20
       units (Gaussian) from the axis of a jet.
   * - jet
     - Poisson, mean 0.8 an event, plus the jets of leptons inside jets.
       Pt from 20 to 300 GeV (power law of index 2), shared by 2 plus a
       Poisson of pt/6 GeV particles (mean at most 24) of type charged
       hadron, photon and neutral hadron in shares of 60, 28 and 12 %, with
       a spread of 6 + 300/pt units.

An event keeps at most 172 words, the most that one input window takes,
by leaving out pile-up particles. The generator returns the generated taus
and leptons with their pt, position, prong count and whether they were placed
alone, and ``matched`` tells whether an output position lies within a given
radius of one of them.

Case records
------------

A case is a folder with ``stim.txt`` and ``expect.txt``. Both begin with a
line that names the generator and a header line
``# case NAME, seed N, particles P, list L``. The testbench fails a case
whose ``P`` and ``L`` differ from its build. Numbers are decimal except
addresses, register data and words, which are hexadecimal.

``stim.txt`` holds the records of the primary-vertex finder verification plan
(Case records) with the same meaning: ``W`` (timed or not), ``R``, ``E``,
``B``, ``D``, ``K``, ``X`` and repeated blocks (``L``). As in the jet finder,
a ``D`` record only waits until the block is empty.

.. list-table:: Records of ``expect.txt``, one group an event
   :header-rows: 1
   :widths: 48 52

   * - record
     - meaning
   * - ``O INDEX SEQ OVERLONG PARTICLES_TRUNCATED SEEDS_TRUNCATED TARGETS_TRUNCATED STORED``
     - Event ``INDEX``, its sequence number, the four flags of
       ``m_axis_tuser`` in bit order and the number of stored particles.
   * - ``T WORD PT ISOLATION``
     - One tau word in rank order, with the full-width pt that ranks it and
       the full-width isolation, both zero for a null tau. Every group has
       ``LIST`` of them.
   * - ``G WORD ISOLATION``
     - One target word in target list order, with its full-width isolation,
       zero for a null target. Every group has ``LIST`` of them, after the
       ``T`` records.
   * - ``C IN BELOW_CUT TRUNCATED STORED SEEDS_IN SEEDS_TRUNCATED TAUS SEEDS_CLEANED TAUS_ISOLATED TARGETS_IN TARGETS_TRUNCATED TARGETS_KEPT TARGETS_ISOLATED``
     - The counts that land at its retire edge, as if it were sent.
       ``TARGETS_KEPT`` goes to ``TARGETS_SENT``, or to ``TARGETS_DROPPED``
       for a dropped event.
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

The output beats of a group follow from its records: beat b of the first
``LIST``/2 holds ``T`` records 2b (bits 63:0) and 2b + 1, beat ``LIST``/2 + b
holds ``G`` records 2b and 2b + 1, and every beat carries the ``m_axis_tuser``
of the ``O`` record. An event that a core reset cuts off before its retire
edge has no group. The case writer decides this from bounds on the replay
delays and refuses to write a case in which a reset could meet an event at its
retire edge.

Cases
-----

Every case is written from a fixed seed, and ``make tau-cases`` writes the
same files again. The timing sweeps, the snapshot scenarios and the repeated
block are the ones that the three case writers share
(``dv/model/lpw_case_io.py``), with the retire edge at cycle 173. Every case
but ``tau_reduced`` is written for 128 particles and a list of 16.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - case
     - events
     - content
   * - ``tau_smoke``
     - 5
     - A one-prong and a three-prong tau with an isolated muon and
       electron, an empty event and three generated events at pile-up 60.
   * - ``tau_empty``
     - 10
     - No word, null words only, every particle below the cut, every one
       below the seed and target thresholds, types that are never seeds or
       targets, every threshold at 65535, and every seed type and target
       group disabled with thresholds of 0.
   * - ``tau_one_particle``
     - 40
     - One particle of each target type, a charged hadron and one of types
       0, 4, 6 or 7, at pt 1, 3, 4, 19, 20, 39, 40 and 65535, in the lower
       word, the upper word and among null words.
   * - ``tau_no_seeds_after_taus``
     - 14
     - Events without seeds or targets, empty and null-only events right
       after events with taus and targets (finding TI-2), targets without
       seeds, seeds without targets, and the same particles before and after
       every threshold is raised to 65535.
   * - ``tau_cleaning``
     - 15
     - Every seed but the first cleaned, with ``LIST`` seeds and with 26,
       a chain in which a seed inside the cone of a cleaned seed only is a
       tau, seeds at the last lattice ``dr2`` inside ``tau_inner`` and at the
       first outside it for ``tau_inner`` of 0, 1, 25, 525 and 8281, every
       seed in one cone at the largest ``tau_inner``, seeds at one position,
       and generated taus side by side.
   * - ``tau_list_truncation``
     - 9
     - Exactly ``LIST`` seeds and targets, one more of either and of both,
       far more, equal pt at the end of each list, and one target group past
       the list while the others are disabled.
   * - ``tau_particle_truncation``
     - 6
     - Exactly ``PARTICLES`` particles, one more, full windows of 172 words
       with high-pt seeds and targets past the last slot, particles below the
       cut that do not count, and a tau whose cone loses particles to the
       truncation.
   * - ``tau_equal_pt``
     - 5
     - Seeds and targets at one pt in arrival order and shuffled, both words
       of every beat at one pt, and taus of equal full pt from seeds of
       different pt.
   * - ``tau_phi_wrap``
     - 18
     - Seeds at phi 719, 718, 700, -720, -719 and -700 with particles and a
       muon target across phi = +-pi, differences that wrap by one unit,
       differences of 719 and 720, generated taus and leptons at +-pi, and
       phi outside [-720, 719], among them an illegal phi 1440 units from a
       legal one.
   * - ``tau_cone_edge``
     - 8
     - Particles at the last lattice ``dr2`` within and the first past every
       inner and outer radius, of taus and of the three target groups, for
       six sets of radii from 0 to 131071, and finding TI-4 (outer radius
       8281, a particle at dphi 91) for a tau and a muon.
   * - ``tau_inner_above_outer``
     - 12
     - An inner radius above the outer one, equal radii, zero radii and the
       largest inner radius with a zero outer one, for taus and targets, at
       fractions of 0, 64 and 255, each with a generated event.
   * - ``tau_illegal_types``
     - 15
     - Types 0, 6 and 7 in and around a tau's cone (in the sums, never a
       seed, a target or a prong), ``SEED_TYPES`` written with 0xFF and
       0xC1, seed masks of neutral hadrons, of electrons and photons, of
       muons and of every legal type, and illegal types among generated
       particles.
   * - ``tau_muon_pv``
     - 9
     - Muon targets with ``pv`` set and clear (finding TI-5), targets whose
       ignored bits are all set, a muon at its threshold and one below it, a
       disabled group, a threshold of 0, and muons that are seeds and targets
       at once.
   * - ``tau_saturation``
     - 11
     - Tau pt at 65535 and above it, isolation above 65535, the isolated flag
       of saturated taus from the full sums at a fraction of 200, taus ranked
       by full pt above 65535, saturated target isolation, and all 128
       particles at pt 65535 in one cone.
   * - ``tau_overlong``
     - 9
     - ``tlast`` at cycle 85 and at 86, seeds and targets in discarded beats,
       a full window without ``tlast``, and long discards.
   * - ``tau_radius_apply``
     - 47
     - Finding TI-1: nine pairs of events, the first with its last beat at
       cycle 59 to 83, the second back to back at cycle 86 and taking radius
       changes of the tau and target cones from a timed apply placed 10 to 39
       cycles into the first, then three changes applied between short
       events. The first-beat applies of ``tau_apply_timing`` come first,
       so that the replay knows the write's perform delay.
   * - ``tau_apply_timing``
     - 45
     - Timed applies whose setup phase starts 11 cycles to 1 cycle before an
       event's first beat and before an event's last beat, each changing the
       cut, the seed threshold, the signal cone and the muon isolation cone.
   * - ``tau_cfg_last_beat``
     - 16
     - A configuration change and apply after the last beat of every other
       event.
   * - ``tau_full_rate``
     - 30
     - Events of 128 particles, 16 seeds and 16 targets, back to back.
   * - ``tau_pu60``, ``tau_pu140``, ``tau_pu200``
     - 24 each
     - Generated events at each pile-up with null words, edge particles,
       overlong events, full windows of particles that pass the cut, input
       gaps and retunes.
   * - ``tau_drops``
     - 48
     - Full, generated and empty events back to back for a consumer that
       stalls, counter reads that do not depend on the drops, a clear, and a
       second burst.
   * - ``tau_snapshots``
     - 155
     - Snapshots, clears with and without a snapshot and counter reads in
       traffic, at retire edges and among discarded beats, exact values once
       drained, and a refused write with ``apply``, ``snapshot`` and
       ``clear``.
   * - ``tau_retire_edge``
     - 56
     - The first-beat applies of ``tau_apply_timing``, then timed snapshots
       whose setup phase starts 11 cycles to 1 cycle before the retire edge
       of the event before them.
   * - ``tau_resets``
     - 85
     - A core reset in mid-event, an APB reset while events stream, each
       reset again after the traffic, the configuration read after each,
       then a core reset that returns ``SNAPSHOT_SEQ`` and the counter
       registers to zero and an APB reset at 11 phases of a snapshot and
       clear write in traffic.
   * - ``tau_resets_both``
     - 15
     - Both resets together in mid-event, the configuration, ``STATUS``,
       ``APPLY_EVENT``, ``SNAPSHOT_SEQ`` and a counter read after them, a
       retune and traffic, then both resets again after the traffic.
   * - ``tau_seq_wrap``
     - 65,540
     - 65,536 copies of one one-beat event with a tau and a muon target, so
       that the sequence number wraps from 65535 to 0, then an apply, a drain
       and counter reads.
   * - ``tau_reduced``
     - 39
     - The build of 32 particles and a list of 4: truncation at 32 and at 4,
       full events, overlong events, generated events and a wide retune.
   * - ``tau_regs``
     - 5
     - Reset values, every refusal cause that the stimulus can give, staged
       read back with bits outside the fields set and with zero values, the
       pending apply, counters, a clear and ``SNAPSHOT_SEQ``.

Testbench
---------

The testbench shares the stimulus reader, the upstream link, the consumer and
the APB host's record flow with the other blocks. Included files hold the
counter timeline, the reader of repeated ``expect.txt`` blocks, the event flow
of the scoreboard (input rules, claims, drops, retires and the output
compare) and the replay top (clocks, the claim-edge consumer, the end-of-test
checks and the port assertions), written so that any block with a fixed
number of output beats an event can use them. The tau and isolation engine
adds its own package, APB host and scoreboard.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - component
     - function
   * - clocks and resets
     - ``clk`` at 575 MHz (1.739 ns). ``pclk`` asynchronous, 2.3 ns unless
       ``+pclk_ps`` sets it, with a random phase. A power-on reset of both
       domains, a read of ``ID`` from the first ``pclk`` cycle after it, and a
       write to ``TAU_OUTER`` with ``pstrb`` of 0111 that must be refused and
       leave the register at 8404.
   * - upstream link (``tb_upstream``)
     - Replays the ``E`` and ``B`` records with their idle cycles and holds
       each beat until ``s_axis_tready``. It resets with the core.
   * - APB host (``tb_tau_apb_host``)
     - Performs the ``W``, ``R`` and ``K`` records in order, with 0 to 3 idle
       ``pclk`` cycles between accesses and random ``pprot``, and checks
       ``pslverr`` and ``prdata``. A refused read must return zero. Every
       access must complete within 2,000 ``pclk`` cycles. The read in flight
       at a reset is a read of ``TAU_OUTER``, and a ``K`` record reads the 22
       counter registers and ``SNAPSHOT_SEQ``.
   * - consumer (``tb_consumer``)
     - Drives ``m_axis_tready`` from ``+ready``: ``always``, ``random:P``
       (ready in P percent of cycles) or ``stall:T:L`` (low for L cycles in
       every T). With ``+claim_edge`` the top holds the ready low while both
       buffer slots are claimed, and lets the older event's last beat be taken
       exactly at the next claim edge or one cycle after it, in turn.
   * - scoreboard (``tb_tau_scoreboard``)
     - Input rules, the testbench's own taus and targets of every event, drop
       prediction, output comparison, latency and rate.
   * - end of test
     - Takes a counter snapshot, reads every counter register, prints the
       latency, rate and cover counts, and exits through ``$fatal`` if any
       check failed. A watchdog (``+timeout``, 2,000,000 cycles) fails a test
       that hangs, and so does a drain that has not emptied the block after
       200,000 cycles.

The records are replayed by the replay rules of the jet finder verification
plan, with tau words in place of jet words: an event waits for every earlier
APB record and an APB record for every earlier beat, resets meet an access in
flight, ``K`` records start a given number of ``clk`` cycles after the first
beat of the event before them, and ``APPLY_EVENT`` chooses the ``Y`` group of
an event that a timed apply can reach. The testbench keeps every counter
increment at its ``clk`` edge: the ``C`` counts of an event at its retire
edge (173 cycles after its cycle 0), with its taus and kept targets moved to
the dropped counters when it predicted the drop, and the ``A`` counts 3
cycles after the edge at which the beat is accepted.

Own taus and targets
~~~~~~~~~~~~~~~~~~~~

At each event's claim the scoreboard computes the event itself from the
particles that it saw accepted in the event's window and the configuration
that the event meets, which follows from the writes and applies that the model
accepted. The computation follows the arithmetic specification step by step:
the cut, the store in arrival order and truncation at ``PARTICLES``, the seed
and target candidates and the stable order of each list by pt, truncation at
``LIST``, cleaning in seed order, the cone sums on the integer ``dr2`` with the
wrapped phi difference, prongs, isolation compares and saturation, the tau
rank by full-width pt, and the target words. It gives every count of the
``O`` and ``C`` records and every ``T`` and ``G`` record, with their
full-width pt and isolation, and each must equal the case's record. An event
that a timed apply reached too late is computed with the configuration from
before the apply. Most cover points of the arithmetic are counted here.

The scoreboard also checks two rules on the beats as the block sends them,
without the case: the tau pt does not rise from one tau to the next, and every
nonzero target word carries bits 42:0 of a particle of its own event.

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
       particle count must match the case's ``A`` record.
   * - records
     - The ``O``, ``T``, ``G`` and ``C`` records of each event equal the
       testbench's own taus and targets of the particles it saw accepted, and
       the particle count equals the non-null words accepted in the window.
   * - drop prediction
     - At cycle 172 of every event the testbench counts the claimed slots. A
       slot is freed by the handshake of its event's last beat in the same or
       an earlier cycle. With two claimed, the event must be missing from the
       output, and its counts move to ``EVENTS_DROPPED``, ``TAUS_DROPPED`` and
       ``TARGETS_DROPPED``. With the consumer always ready, no event may be
       dropped.
   * - output compare
     - Every beat of every kept event, in sequence order: ``tdata``,
       ``tlast`` and the 20 bits of ``m_axis_tuser``, and ``LIST`` beats an
       event.
   * - output rules
     - Tau pt never rises within an event, a target word is a particle of its
       event, a beat whose lower word is null is all zero, and bits 47:45 of
       every word are zero.
   * - output stream
     - A beat is held with its data until taken, a taken beat that is not
       the last is followed by the next in the next cycle with the same
       ``m_axis_tuser``, and nothing is unknown while valid.
       ``m_axis_tvalid`` and ``s_axis_tready`` are low in core reset.
   * - latency
     - The first beat is presented at exactly cycle 174 of its event, or in
       the cycle after the last beat of the preceding sent event when that
       beat is taken at cycle 173 or later. The largest cycle measured is
       printed as ``latency N``.
   * - rate
     - The mean spacing of held first beats is printed as ``rate N``.
   * - counters
     - Every snapshot satisfies the five balances exactly (events, particles,
       seeds, taus and targets against their causes), equals the count at one
       edge of its access, and no counter falls from the previous snapshot
       unless a clear came between. The counter registers keep their values
       until the next snapshot. ``SNAPSHOT_SEQ`` counts the snapshots
       performed since the core reset. At the end the snapshots taken with a
       clear and the last one add up to the totals of the ``C`` and ``A``
       records, corrected for the observed drops, and every record of the
       case has been met.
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
   * - watchdog
     - A test fails after ``+timeout`` cycles (2,000,000 unless set).

The stream and APB rules are also written as concurrent assertions at the end
of ``tb_tau_top`` and of the included replay top.

Tests
-----

Every test starts from a random initial state of the block, with assertions
on, and runs in both simulators. ``make test`` runs the list in
``dv/tau/tests.txt`` (``TEST_BLOCKS=tau`` runs this block alone). A test
passes when the simulator exits with zero and the summary line
``tb_tau_top: N passed, 0 failed`` has N above zero. Tests with timed applies
run with a ``pclk`` equal to ``clk``, because only then do the timed applies
fix the edge at which the core performs a write.

.. list-table::
   :header-rows: 1
   :widths: 26 20 22 32

   * - test
     - case
     - consumer, ``pclk``
     - purpose
   * - smoke, empty, one_particle, no_seeds_after_taus, cleaning,
       list_truncation, particle_truncation, equal_pt, phi_wrap, cone_edge,
       inner_above_outer, illegal_types, muon_pv, saturation
     - the case of the same name
     - always, and random 50 % for empty
     - The directed cases of the arithmetic, one test each.
   * - overlong
     - overlong
     - random 80 %
     - Forced closes and discarded beats under backpressure.
   * - radius_apply
     - radius_apply
     - random 80 %, 1.739 ns
     - Radius changes taken by the second of two back-to-back events.
   * - apply_timing, apply_timing_random
     - apply_timing
     - always, random 80 %, 1.739 ns
     - Timed applies around first and last beats.
   * - cfg_last_beat
     - cfg_last_beat
     - always, 1.9 ns
     - A change and apply after the last beat of every other event.
   * - full_rate
     - full_rate
     - always
     - Thirty events of 128 particles, 16 seeds and 16 targets back to
       back: rate 86, no drops, latency 174.
   * - pu60, pu140, pu200
     - pu60, pu140, pu200
     - random 80 %, random 60 % at 1.739 ns, always
     - Generated physics events.
   * - pu200_stall, pu200_claim
     - pu200
     - 500 of 1,500 cycles stalled, ``+claim_edge``
     - Drops of full physics events, and the older event's last beat taken
       at the claim edge and one cycle after it.
   * - drops, drops_random, drops_claim
     - drops
     - 700 of 1,500 cycles stalled, random 60 % at 1.739 ns,
       ``+claim_edge``
     - Full events dropped whole, with their taus and targets counted as
       dropped.
   * - snapshots, snapshots_random, snapshots_slow
     - snapshots
     - 700 of 1,500 cycles stalled, random 60 % at 1.739 ns, random 90 %
       at 7.1 ns
     - Snapshots, clears and counter reads in traffic.
   * - retire_edge
     - retire_edge
     - always, 1.739 ns
     - Snapshots one edge before, at and after a retire edge.
   * - resets, resets_random, resets_slow
     - resets
     - always, random 50 % at 1.739 ns, random 10 %
     - Core and APB resets in traffic, and APB resets met by a snapshot and
       clear write. The slow test keeps the output buffer full, so that a
       core reset also cuts off an output event.
   * - resets_both, resets_both_random
     - resets_both
     - always, random 60 % at 1.739 ns
     - Both resets together in mid-event and after the traffic, which act
       as one core reset.
   * - seq_wrap
     - seq_wrap
     - always
     - The sequence number's wrap. It is left out of coverage runs.
   * - regs
     - regs
     - always, 7.1 ns
     - Reset values, refusals, staged read back and the pending apply.
   * - reduced, reduced_stall
     - reduced
     - random 80 %, 400 of 600 cycles stalled
     - The build of 32 particles and a list of 4.

The test names in ``dv/tau/tests.txt`` carry the prefix ``tau_``. Every line
names a test, its case and its seed, followed by plusargs. The words
``particles=N`` and ``list=N`` run the test on a build with ``TB_PARTICLES``
and ``TB_LIST`` set, and ``coverage=no`` leaves it out of coverage runs. The
plusargs are ``+case=DIR``, ``+seed=N``, ``+ready=MODE``, ``+pclk_ps=N``,
``+timeout=CYCLES`` and ``+claim_edge``.

Cover points
~~~~~~~~~~~~

The testbench prints every cover point with its count as
``cover: NAME COUNT``. Those of the particles, lists, cones, words and rank
are counted from the testbench's own taus and targets of every claimed event,
over the stored particles.

.. list-table::
   :header-rows: 1
   :widths: 34 44 22

   * - cover point
     - meaning
     - tests that hit it
   * - ``drop``, ``drop_under_stall``, ``drop_with_taus``,
       ``drop_with_targets``, ``first_beat_back_to_back``
     - an event dropped at its claim, one with taus and one with targets, a
       first beat later than cycle 174 right after the previous event's last
       beat
     - the stall and claim tests, snapshots, reduced_stall and resets_slow
   * - ``slot_freed_at_claim``, ``last_beat_at_claim_edge``
     - an older event's last beat taken in the claim cycle frees its slot
     - the claim tests, and ``slot_freed_at_claim`` also in resets_slow
   * - ``event_empty``, ``event_full``, ``event_no_tau``,
       ``event_no_target``, ``null_word``, ``beat_half_null``
     - an event with no particle, one with ``PARTICLES`` stored, one without
       a tau or without a target, a null input word, an output beat whose
       upper word is null
     - most tests
   * - ``event_overlong``, ``overlong_input``, ``beat_discarded``,
       ``event_particles_truncated``, ``event_seeds_truncated``,
       ``event_targets_truncated``
     - the flags of ``m_axis_tuser`` and beats discarded after a forced
       close
     - overlong, the truncation, physics, drops, snapshots, resets and
       reduced tests
   * - ``back_to_back_event``, ``first_beat_held``, ``input_gap``,
       ``output_backpressure``
     - a first beat held until cycle 86, a gap inside an event, a valid
       output beat not taken
     - every test, ``input_gap`` and ``output_backpressure`` in the physics,
       random, stall and claim tests
   * - ``particle_below_cut``, ``particle_at_cut``, ``list_pt_tie``,
       ``seed_truncated_at_equal_pt``
     - a particle below ``particle_pt`` and one at it, candidates of equal pt
       in a list, the first truncated seed at the pt of the last kept one
     - most tests, the last in list_truncation, saturation, reduced and
       others
   * - ``seed_at_threshold``, ``target_at_threshold``, ``target_disabled``,
       ``seed_also_target``
     - a seed or target at its threshold, a particle of a disabled group, a
       particle that is seed and target at once
     - most tests, the last two in empty, list_truncation, muon_pv,
       illegal_types and regs
   * - ``target_electron``, ``target_muon``, ``target_photon``,
       ``target_pv``, ``target_sent``, ``tau_sent``
     - targets of each group, one with ``pv`` set, taus and targets sent
     - most tests
   * - ``phi_illegal``, ``eta_edge``, ``type_illegal``, ``wrap_up``,
       ``wrap_down``
     - a stored particle with phi outside [-720, 719], at eta -2048 or 2047,
       of type 0, 6 or 7, and a particle within an outer radius whose phi
       difference wraps up or down
     - phi_wrap, the physics tests, illegal_types, empty and one_particle
   * - ``seed_cleaned``, ``prongs_saturated``, ``rank_tie``,
       ``rank_reordered``, ``taus_all_found``, ``targets_all_kept``
     - a cleaned seed, more than 7 charged particles in a signal cone, taus
       of equal full pt, a rank that differs from seed order, ``LIST`` taus
       or targets
     - most tests
   * - ``particle_at_inner_edge``, ``particle_at_outer_edge``,
       ``annulus_empty``
     - a particle other than the centre at ``dr2`` equal to the inner or
       outer radius, an inner radius at or above the outer one
     - cone_edge, cleaning, inner_above_outer, saturation, regs and
       retire_edge
   * - ``tau_isolated``, ``tau_not_isolated``, ``target_isolated``,
       ``target_not_isolated``, ``tau_isolation_at_limit``,
       ``target_isolation_at_limit``
     - both outcomes of each isolation compare, and its two sides equal
     - most tests, the limits in cfg_last_beat, cone_edge,
       inner_above_outer and pu200
   * - ``tau_pt_saturated``, ``tau_isolation_saturated``,
       ``target_isolation_saturated``
     - a sum above 65535
     - saturation, particle_truncation, empty and reduced
   * - ``core_reset``, ``apb_reset``, ``core_reset_forgets_events``,
       ``core_reset_cuts_output``, ``core_reset_in_input``,
       ``core_reset_in_processing``, ``core_reset_in_output``,
       ``core_reset_idle``, ``core_reset_in_flight``,
       ``apb_reset_in_flight``
     - resets in traffic, and where the events in flight stand when a core
       reset meets them
     - the resets tests, ``core_reset_cuts_output`` and
       ``core_reset_in_output`` in resets_random and resets_slow
   * - ``both_resets``
     - both resets together
     - the resets_both tests
   * - ``pslverr_after_core_reset``, ``pslverr_after_apb_reset``,
       ``pslverr_address``, ``pslverr_read_only``, ``pslverr_read_control``,
       ``pslverr_apply``, ``pslverr_pending``, ``pslverr_strobe``
     - accesses refused while the core side recovers, and each refusal cause
     - every test at power-on, the resets tests, regs, ``pslverr_apply`` also
       in the snapshots tests, and ``pslverr_strobe`` in every test
   * - ``apply``, ``staged_write``, ``apply_after_last_beat``,
       ``apply_before_first_beat``
     - configuration traffic, an apply within 86 cycles after a last beat,
       a first beat at most 16 cycles after an apply completes
     - every test with a retune
   * - ``apply_timed``, ``apply_at_first_beat_minus_1``,
       ``apply_at_first_beat``, ``apply_at_first_beat_plus_1``,
       ``apply_at_last_beat_minus_1``, ``apply_at_last_beat``,
       ``apply_at_last_beat_plus_1``
     - an event scored against the group that ``APPLY_EVENT`` chose, and a
       timed apply performed one edge before, at and one edge after an
       event's first or last beat
     - the apply_timing tests, and radius_apply and retire_edge for the
       first beat
   * - ``snapshot_before_retire_edge``, ``snapshot_at_retire_edge``,
       ``snapshot_after_retire_edge``
     - a snapshot performed one edge before an event's retire edge, at it
       and one edge after it
     - retire_edge
   * - ``drain``, ``counter_balance``, ``snapshot``, ``snapshot_seq``,
       ``counter_harvest``
     - the drain and the counter checks ran
     - every test, ``counter_harvest`` in every test without a clear alone
   * - ``counter_clear``, ``counter_hold``, ``snapshot_in_traffic``,
       ``snapshot_increment_in_window``, ``snapshot_clear``,
       ``clear_in_traffic``
     - counter traffic in mid-stream
     - the snapshots, resets, drops, regs and retire_edge tests
   * - ``snapshot_reset_completed``, ``snapshot_reset_performed``,
       ``snapshot_reset_lost``
     - a write of ``snapshot`` and ``clear`` completed before the APB reset,
       abandoned by it and performed, abandoned and not performed
     - the resets tests

Proofs
------

``make formal`` proves four units at small sizes with SymbiYosys:

- both lists at 4, 8 and 16 entries, by k-induction: valid entries first and
  ordered by pt, each list equal to a stable insertion of the entries taken
  since the swap, and the kept and truncated counts adding up to the entries
  taken;
- the seed cleaning of the resolve at a list of 4, by PDR, with the seed hits
  free: no kept tau's seed in an earlier kept tau's inner cone, every cleaned
  seed in one, and every found seed kept or cleaned;
- the ingest at 32 particles, by k-induction, with the stream and
  ``cfg_next`` free: the context presented at each swap holds the
  configuration snapshot and sequence number of that event's first beat, for
  events back to back (design review finding TI-1), and the swap comes 90
  cycles after the first beat;
- the egress at lists of 2 and 4, by PDR: the claim 82 cycles after the swap,
  AXI hold, events in claim order with their own words and tuser, whole-event
  drops when both slots are held, the first beat's cycle, every kept event
  gone within 1 + 2 ``LIST`` ready cycles of its claim, and the retire record
  of every claim.

Every proof is unbounded, and the seven runs took under three minutes of wall
time together. The resolve also passes at a list of 8, outside the default
list because it takes about 16 minutes. ``formal/README.rst`` gives the
harnesses, sizes, engines and run times. The same property modules are
bound into the ingest, lists, resolve, egress and shared APB bridge of
every top-level test through ``formal/tau_checks.f``, so the properties also run as concurrent
assertions at the size of each case. The 41 top-level tests pass in the
simulator with every bound property.

Model tests
-----------

``dv/model/test_tau_model.py`` checks the transaction model against values
worked by hand: the sums, prongs, isolation and words of a two-tau event with
a photon target, cleaning in seed order and at the signal cone's edge, cone
edges, finding TI-4, the phi wrap rule for legal and illegal phi, the
isolation compare at its boundary and at full width past saturation, the
saturation edges, rank ties and the rank by full-width pt, stable and
truncated lists and thresholds, the store in arrival order, illegal types and
the seed mask, the target word's passed-on bits, an inner radius above the
outer one, an event without seeds after one with taus, and a forced close. It
also checks the five balances after every event of a mixed run with drops and
across the wrap at 2^32, the drop counts, the output buffer's claims, a full
rate of 30 events without drops at a first beat of 174, the registers' reset
values and refusals, the counter slots, the sequence number's wrap, the
agreement with the float64 answer over 300 events of random configuration,
the generator's content, the record formats, the timed apply groups, the
radius changes of ``tau_radius_apply``, repeated events, events cut off by a
reset, and that the committed cases equal what ``make tau-cases`` writes. It
runs as a script and prints one line a test. ``make test`` runs it as
``model.test_tau_model``, which passes when the script exits with zero,
prints at least one ``pass`` line and no ``FAIL`` line. Coverage runs leave
it out.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - figure
     - target
     - result (``make test-top TEST_BLOCKS=tau``)
   * - top-level tests
     - every test passes
     - 41 of 41 in the simulator and 41 of 41 in Verilator, with 2,988,865
       checks passed in each, the bound proof properties included
   * - latency of the first beat
     - exactly 174 cycles
     - 174 in every one of the 66,803 samples of the 41 tests
   * - rate
     - one event every 86 cycles
     - 86.00 in every test, full_rate (30 events of 128 particles, 16 seeds
       and 16 targets) included
   * - drops with the consumer ready
     - none
     - none in any test with ``+ready=always`` alone. The 142 drops of the
       stall and claim tests were each predicted at the claim.
   * - records against the testbench's own events
     - every record equal
     - equal for every claimed event of every case
   * - cover points
     - every one
     - all 107 of the table hit, and the ``sequence_wrap`` count of
       ``seq_wrap``

``make test-unit TEST_BLOCKS=tau`` passed 16 of 16 in each simulator: the
model self-test and three seeds of each of the five unit testbenches. With
``JOBS=2`` the top-level run took 1 minute 24 seconds in the simulator and
8 minutes 48 seconds in Verilator, its two builds included, on a machine that
other work shared.

The cases other than ``tau_reduced`` are written for 128 particles and a list
of 16 and run only on that build, and no test reaches the wrap of a counter at
2^32 or of ``SNAPSHOT_SEQ`` at 2^16.

Accuracy
~~~~~~~~

``make tau-accuracy`` (``dv/model/lpw_tau_accuracy.py``) measures the target
of the arithmetic specification (Float64 answer) on the model and on the RTL.
It generates 8,000 events at each of pile-up 60, 140 and 200 from fixed
seeds, back to back and with the reset configuration. For every event it
compares every field of every tau and target word of the bit-exact model, and
the ``seeds_truncated`` and ``targets_truncated`` flags, with the float64
answer, and a word that the float64 answer does not hold must be null. It then
writes the same events as one replay case a pile-up in
``build/tau-accuracy``, runs each through ``tb_tau_top`` with the consumer
always ready and ``+beats=FILE``, and compares the words that the consumer
took with the float64 answer in the same way. A replay that fails its own
scoring, an event missing from the beats file, or one word that differs from
float64 or from the model fails the target.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 21 21

   * - pile-up
     - events
     - taus
     - targets
     - model against float64
     - RTL against float64
   * - 60
     - 8,000
     - 17,913
     - 16,181
     - every field exact
     - every field exact
   * - 140
     - 8,000
     - 19,220
     - 15,891
     - every field exact
     - every field exact
   * - 200
     - 8,000
     - 19,582
     - 15,776
     - every field exact
     - every field exact

The same run reports figures that have no target. The efficiency is the
share of generated taus above 20 GeV that an output tau matches within
dR 0.2. A generated electron, muon or photon is counted when its own word is
a target of its event, and the table gives the share of those flagged
isolated at the reset fractions. About half of the generated electrons and
photons lie below their groups' threshold of 10 GeV and are not targets. The
pile-up particles of the generator carry their full pt, with no weighting
upstream, so the isolated share falls as the pile-up rises. The RTL's output
words gave the same figures as the model.

.. list-table::
   :header-rows: 1
   :widths: 10 15 15 15 15 15 15

   * - pile-up
     - generated taus
     - tau efficiency
     - targets placed alone
     - isolated share
     - targets inside jets
     - isolated share
   * - 60
     - 6,440
     - 95.5%
     - 3,138
     - 55.4%
     - 2,071
     - 0.0%
   * - 140
     - 6,430
     - 95.4%
     - 3,175
     - 28.6%
     - 2,148
     - 0.0%
   * - 200
     - 6,305
     - 95.5%
     - 3,042
     - 17.6%
     - 2,087
     - 0.0%

By type, the isolated shares of electrons, muons and photons placed alone
were 53.4%, 57.6% and 52.5% at pile-up 60, 27.2%, 29.8% and 27.7% at 140,
and 15.9%, 19.3% and 15.7% at 200. The run took 5 minutes with ``JOBS=8`` on
a machine that other work shared, 90 seconds of it in the three replays, which
also check the testbench's bound properties.

Coverage
--------

``make coverage`` runs the engine's unit and top-level tests under Verilator
with line and user coverage, and checks the block on the files of
``rtl/lpw_tau.f``: its own units and the shared bridge, counters, framer,
ingest front end, sorted and rank lists, slot claim, staged configuration
and synchronizers. Its cover points are the names of the cover point table,
counted from the top-level tests that passed. The block needs 90% of lines
and of branches and every cover point hit.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - figure
     - target
     - result
   * - lines
     - 90%
     - 100% of 591 lines
   * - branches
     - 90%
     - 100% of 363 branches
   * - cover points
     - every one
     - all 107 hit

Eleven exclusions apply to the block, each with its reason in
``dv/coverage/exclusions.txt``. Four are on the shared files and come from
the other blocks: the APB core's resync branch and default arm, the APB
port's default arm and the framer's clocked default. Six are the early
returns of the functions that serve the lanes' assertions on the lists and
the lane outputs, which only a faulty list or lane would take. The last
covers the three arms of the lanes' ``group_of``. They are taken in every
centre pass, but Verilator does not count a case item or an ``if`` whose only
statement is a ``return``, so they read zero. Without any exclusion the
block has 99.2% of 597 lines and 96.8% of 376 branches.

The figures were measured by ``make coverage`` with ``JOBS=8`` in a build
folder of the working tree, on a machine that other work shared. The run of
all four blocks took 22 minutes 7 seconds and passed 187 of 187 tests, the 55
of this block included (the 40 top-level tests other than seq_wrap and three
seeds of each of its five unit testbenches). The same tests and check of this
block alone (``tools/run_tests.sh`` with ``COVERAGE=1 TEST_BLOCKS=tau``, then
``dv/coverage/summarize.py`` as ``make coverage`` calls it) took 2 minutes 56
seconds with ``JOBS=8``, its seven builds included, and gave the same figures.

seq_wrap is left out of coverage runs (``coverage=no``). Its 65,540 events
take about 9.8 ms of simulated time, and the coverage build of the top level
runs at 0.4 to 0.9 us of simulated time a second, so the test alone would
take hours. It still runs in ``make test``, where it prints its
``sequence_wrap`` count, and that count is not a cover point of the table.
