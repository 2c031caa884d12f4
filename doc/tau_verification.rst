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

Checkers
--------

Tests
-----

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
