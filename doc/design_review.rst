Design review
=============

The plan was reviewed before any RTL by reviewers who had no part in it and
who read only the requirements and the plan. They worked concrete cases through
it and reported the faults they could show. A second reading of the plan found
further cases at the clock-domain crossing and in the statistics. Each row
gives the failing case, its severity, the fix now in the design, and the test
or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A legal ``tlast`` beat at cycle 85 reached the event store after the
       buffer swap, so lanes 62 and 63 loaded stale targets.
     - high
     - Three-stage ingest pipeline, swap and target load at 89.
     - ``tb_ingest`` (tlast at cycle 85 with charged slots 62 and 63)
   * - DR-2
     - Single-buffered copies outlived the slot and were rewritten by the
       next event before their last read.
     - high
     - Fixed copy order (charged 123 to 138, neutral 139 to 154), each copy
       held by the unit that reads it last, with write-after-last-read
       assertions.
     - ``tb_ingest``, ``full_rate``
   * - DR-3
     - The statistics read live histogram state while the next event's
       subtraction ran, so W = 1 at the minimum entry count took the
       fallback.
     - high
     - Scan results latched at the end of the scan. The arithmetic reads
       only the latch.
     - ``tb_stats`` (DR-3 case), ``dr3``
   * - DR-4
     - The output slot claim at the first write made drops depend on the
       event's contents.
     - medium
     - Every event claims at 191.
     - ``tb_egress`` (same stall, different contents)
   * - DR-5
     - One-port output buffer and copy memories collided between a write of
       one event and a read of another.
     - high
     - Output buffer banked eight ways by position in flops, one write and
       one read port a bank. Copies in flops.
     - ``tb_egress`` (write and read in one cycle), ``mixed`` with stalls
   * - DR-6
     - After an APB reset the core's stale acknowledge completed the next
       access, and a write during a held core reset completed with OKAY.
     - high
     - Core reset state synchronized into ``pclk`` with PSLVERR while set,
       phase bits adopted after each reset, stale requests ignored.
     - ``tb_control`` (reset of each domain at each handshake phase),
       ``resets``, ``make formal`` (bridge proof)
   * - DR-7
     - The CDF bank named by a pending apply could still be written after its
       check.
     - high
     - Table writes refused to the active bank, the pending bank and a bank
       in flight.
     - ``tb_control``, ``retune``
   * - DR-8
     - Neutral accounting could not balance, and output events carried no
       number.
     - high
     - Counters per class and cause in candidates, sequence number in
       ``m_axis_tuser``.
     - every top-level test (counter balance in the pass decision)
   * - DR-9
     - A cone retune left old-cone alphas in the histograms for up to W
       events.
     - high
     - A change of R0 or Rmin restarts every region.
     - ``tb_stats``, ``window``
   * - DR-10
     - A core reset in mid-event broke event boundaries on both streams.
     - high
     - ``rst_n`` is ARESETn of both streams. The first beat after reset
       starts a new event.
     - ``resets``
   * - DR-11
     - All alphas in one bin left the left side empty, so 1/RMS^2 came out
       zero and the floor never applied.
     - medium
     - An empty left side takes the RMS floor.
     - ``tb_stats``, ``corners``
   * - DR-12
     - The latency margin was about 4 cycles once each step's stages were
       counted.
     - medium
     - Stage counts in the schedule, chi-square scale folded into the gain,
       weights eight a cycle. First beat at 216.
     - latency measurement in every top-level test
   * - DR-13
     - A log2 mantissa table under 512 entries misses its share of the alpha
       budget.
     - medium
     - ``LOG9`` has 512 entries read at the interval midpoint.
     - ``tb_alpha`` sweep, ``make accuracy``
   * - DR-14
     - The 16-lane layout is about 180,000 cells, past the 40,000-cell rule.
     - medium
     - No change, because the requirements name 16 lanes for the layout run.
     - ``make pnr`` (16 lanes, 417,660 cells, routed with no violation
       and positive slack at both corners)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - An APB reset while a request crossed let the core capture a mixture of
       old and new address and data bits.
     - high
     - Payload held in ``pclk`` flops that ``presetn`` does not reset,
       loaded only when a request is issued.
     - ``tb_control``
   * - SR-2
     - The asynchronously set core-reset flag was used directly by several
       ``pclk`` flops, which could disagree.
     - high
     - The flag passes two further ``pclk`` flops before any use.
     - ``tb_control``
   * - SR-3
     - The first access after a core reset could be ignored as stale and hang
       the bus.
     - high
     - PSLVERR until a core-ready flag, set after phase adoption, reaches
       ``pclk``.
     - ``tb_control``, ``resets``
   * - SR-4
     - After an APB reset the answer to the old access completed a new one.
     - high
     - A resynchronization request after ``presetn``, answered only when no
       access is in progress.
     - ``tb_control``
   * - SR-5
     - A core reset could activate a CDF bank that never passed its check.
     - high
     - A core reset loads both banks with the valid default table.
     - ``tb_control``, ``resets``
   * - SR-6
     - An empty region with ``min_entries`` 0 had no defined median.
     - medium
     - A total of zero always takes the fallback.
     - ``tb_stats``

Review of the specification
---------------------------

The specification that replaced the plan (interface, arithmetic and
microarchitecture) was reviewed in the same way. The arithmetic, the window
and restart rules and the schedule were worked through at their extremes with
no fault found: the worst alpha error over every kept ``dr2`` up to R0 = 0.8
was 0.0078, and every intermediate fits its width.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CR-1
     - An APB reset a few ``pclk`` cycles after a request toggle made the APB
       half adopt a stale acknowledge phase, so the core performed the held
       access again (a second ``clear``) or a new access completed with the
       old answer.
     - medium
     - The APB half changes its request phase only to issue a request. While
       ``presetn`` is asserted, seen in ``clk`` through a reset synchronizer,
       the core performs nothing and follows the request phase, and the APB
       half takes accesses only after the core reports itself idle and
       adopted.
     - ``tb_control`` (APB reset 1 to 6 cycles after a request)
   * - CR-2
     - A core reset reset the acknowledge flop, so an access in flight looked
       complete with OKAY although it was not performed.
     - medium
     - Completion also needs the core to be out of reset as the reset
       synchronizer shows it, ahead of the two further flops.
     - ``tb_control`` (core reset during an access)
   * - CR-3
     - The counter balance failed after a clear in mid-event and after a
       counter saturated.
     - low
     - The balance is stated for runs with no clear during an event and no
       saturated counter.
     - every top-level test
   * - CR-4
     - The drop rule claimed independence from event contents, but drops
       depend on the lengths of earlier events.
     - low
     - Restated: drops depend on the consumer and on earlier events' lengths,
       never on the event's own contents.
     - ``tb_egress``, ``mixed`` with stalls
   * - CR-5
     - A slot freed in the claim cycle and a previous event ending at cycle
       213 to 215 had no stated outcome.
     - low
     - A slot freed in the claim cycle takes that claim. The first
       beat comes at the later of cycle 216 and the cycle after the previous
       event's last beat.
     - ``tb_egress``, ``mixed`` with stalls

Counters at full rate
---------------------

A finding on the counters at full rate changed their specification.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CF-1
     - At full rate ``NE_IN`` reaches 2^32 - 1 after about 10 s and sticks
       there while the counters of each cause go on, so the neutral balance
       fails. Twenty counters read one at a time over APB while traffic runs
       never give a consistent set, and a clear during an event splits its
       counts across the clear (CR-3).
     - high
     - Counters wrap modulo 2^32. ``CONTROL.snapshot`` copies every counter
       into the counter registers at one edge, and a clear with it copies the
       values from before the clear. Every count of an event is added at one
       retire edge, a fixed time after its cycle 0, from a record that the
       egress builds, and a discarded beat's candidates go to ``IN`` and
       ``DISCARD`` at one edge. A write whose apply is refused takes neither
       its clear nor its snapshot.
     - ``tb_control`` (a balanced set preloaded near 2^32 wraps and its
       snapshots balance, snapshot in traffic, clear and snapshot in one
       write, refused write), ``tb_egress`` (every retire record),
       ``tb_ingest`` (per-event counts up to 172 a class), ``make formal``
       (one retire record a claim, at its fixed cycle)

The changed plan for the snapshot and the retire edge was reviewed in the same
way before its RTL, and its four findings changed the Counters section of the
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CF-2
     - A write with ``clear`` and ``snapshot`` performed at an event's retire
       edge left that event out of the snapshot and out of the restarted
       counters, so software lost one event and up to 172 candidates a
       class.
     - medium
     - A clear restarts every counter from the increments of its own edge.
     - ``tb_control`` (assertion on every clear), ``snapshot``,
       ``snapshot_random``
   * - CF-3
     - Discarded beats and ``BAD_TYPE`` were to count at the edge at which the
       beat is accepted, which a registered ingest cannot meet, so exact
       scoring of a snapshot one edge later would fail.
     - medium
     - They count at one edge three cycles after the beat is accepted, for
       open and discarded beats alike.
     - ``tb_ingest``, ``snapshot``
   * - CF-4
     - An APB reset during a clear and snapshot write left software unable to
       tell whether the write was performed. A retry lost an interval, and no
       retry counted one twice.
     - low
     - ``SNAPSHOT_SEQ`` counts the snapshots performed since the core reset.
     - ``tb_control`` (snapshot number after snapshots, a clear and a
       refused write), ``snapshot_reset``, ``snapshot_reset_fast``, ``snapshot_reset_slow``
   * - CF-5
     - The edge at which the core performs a write is not visible at a port,
       so a model could not tell whether a retire edge fell before a
       snapshot, and the specification gave neither the outcome nor that the
       order is free.
     - low
     - The write is performed at one edge between the setup phase and the
       rising ``pready``, which edge is not specified, and the snapshot equals
       the counters at that edge.
     - ``snapshot``, ``snapshot_random``

The schedule of the retimed units was reviewed in the same way, on the
documents only. Both findings were faults of the description, and the RTL
already behaved as the fix states.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-7
     - As worded, a restart dropped the smaller operand, so a large charged
       partial would survive into an empty-cone neutral of the same lane and
       give a charged alpha instead of the sentinel.
     - high
     - A restart drops the partial whatever its size. The accumulator
       asserts that every restart takes the term first and clears the
       partial.
     - ``tb_alpha``, ``corners`` (cone with no primary-vertex charged
       particle)
   * - SR-8
     - With 16 lanes the partials restart in the idle cycles after a phase,
       so a hand-off at the fixed cycle 134 would copy zeros.
     - low
     - The hand-off is taken on the lane's last-term marker.
     - ``lanes16``, ``lanes16_stall``

Primary-vertex finder
---------------------

The plan of the primary-vertex finder was reviewed before its specification
by a reviewer who read the requirements, the plan and the parts of the
Lithophone-PUPPI plan that it refers to (PV-1 to PV-4). The specification
written from the fixed plan was reviewed again while its units were being
written, by a reviewer who read only the requirements, the plan and the
specification, and its findings (PV-5 to PV-10) were fixed in the
specification before the block's RTL was merged.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PV-1
     - The vertex beat was written at about 137, before the association
       results, so its flagged count was 0 or stale for every event with a
       flagged track.
     - high
     - The tracks are written first and the slot's vertex beat is completed
       with the flagged count after the last association result. Reading
       starts after that last write, at a fixed 168.
     - ``pvf_smoke``, ``pvf_dz_edge`` and every case (flagged count scored
       against the model)
   * - PV-2
     - A target on the mean of the tracks' own z0 cannot be met by a
       histogram: one 10 GeV track at 16.0 mm with 1.6 mm bins gives a vertex
       at 16.8 mm.
     - high
     - The vertex is the pt-weighted mean of the window's bin centres, and
       the float64 model takes the same window. The bin width is a register.
     - ``make pvf-accuracy`` (every W and width), ``tb_pvf_peak_vertex``
   * - PV-3
     - Saturating 32-bit track counters stop balancing after about 5 s at
       full rate, when ``TRACKS_IN`` sticks while the others go on.
     - medium
     - Counters wrap, and one control write takes a snapshot of every
       counter at one edge, so each snapshot balances modulo 2^32.
     - ``pvf_snapshot`` (snapshots in traffic with drops)
   * - PV-4
     - The plan said the output could feed Lithophone-PUPPI's charged input
       directly, but that input takes whole region events with the neutrals
       and would parse the vertex beat as two candidates.
     - low
     - A merge stage outside the block builds region events, and both words
       of the vertex beat keep a zero pt field.
     - every case (vertex beat scored whole)
   * - PV-5
     - The configuration was named only in the context formed at 89, after
       the next event's first beat, so an apply during event n with n+1 back
       to back would cut, bin and find the vertex of n with n+1's settings.
     - high
     - The ingest takes the configuration at the event's first beat and
       every step of the event uses that copy.
     - ``pvf_apply_timing`` and ``pvf_apply_timing_random`` (applies
       performed from five edges before to five after a first and a last
       beat), ``pvf_cfg_last_beat``, ``pvf_mixed_random``
   * - PV-6
     - The context was said to live until the next event closes, which can
       be at its cycle 0, and the output buffer formed ``tuser`` and ``tlast``
       at the read from a context that had moved on.
     - low
     - The context is formed at each event's own cycle 89, and each buffer
       slot keeps its event's sequence number, flags and beat count from the
       claim.
     - ``pvf_full_rate``, ``pvf_snapshot``
   * - PV-7
     - The first scan step would compare the bins left from the previous
       scan, so an empty event after one with a peak at bin 248 reported
       that peak.
     - low
     - The first read only fills the held group, and a step after the last
       read takes zeros as its upper group.
     - ``tb_pvf_peak_vertex`` (back-to-back events)
   * - PV-8
     - With 64 bins and 6.4 mm bins the vertex can miss the float64 mean by
       0.102 mm.
     - low
     - The 0.1 mm target is stated for the product build (256 bins, bin
       width up to 1.6 mm), where the bound is 0.026 mm.
     - ``make pvf-accuracy``
   * - PV-9
     - Address 0x11C lay inside the counter range without a register, so the
       outcome of an access to it was not given.
     - low
     - 0x11C is not a register and is refused.
     - ``pvf_regs``
   * - PV-10
     - The three vertex registers change at every retire, so software could
       pair one event's z0 with another's sequence number.
     - low
     - The specification gives the read rule: read ``VERTEX_EVENT`` before and
       after the other two and repeat when it changed.
     - none, a rule for software

Seeded-cone jet finder
----------------------

The plan of the jet finder was reviewed before its specification by a reviewer
who read the requirements, the plan and the parts of the other two plans that
it refers to (JF-1 to JF-3). The specification written from the fixed plan was
reviewed again while its units were being written, by a reviewer who read only
the requirements, the plan and the specification, and its findings (JF-4 to
JF-9) were fixed in the specification before the block's top was merged.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - JF-1
     - The counter balance did not hold in a snapshot taken in mid-traffic.
       With one 40-particle event and a snapshot at cycle 120, ``in`` held 40
       while ``clustered`` held jets 0 to 7 only, and with the consumer
       stalled six jets were found against none sent or dropped.
     - medium
     - Each event's counts travel in its context and are added at one retire
       edge from an egress record, and a discarded word goes to ``in`` and
       ``discarded`` at one edge.
     - ``jet_snapshot``, ``jet_snapshot_random``, ``jet_snapshot_claim``
   * - JF-2
     - A 32-lane reduction of 28-bit products takes two stages, so jet 0's
       sums of slots 64 to 127 arrived after jet 1's mask had restarted the
       accumulators, and both jets got a wrong pt, count and axis.
     - medium
     - The sums are pipelined with a first-group marker and the jet index,
       restart on the marker and leave with a valid strobe, one jet every
       four cycles.
     - ``tb_jet_cluster``, ``jet_full_rate``
   * - JF-3
     - Ordering the beat's two words inside the sorter's one-cycle loop put
       two 16-bit compares and the fan-out in series, about 2.4 ns against
       1.74 ns.
     - low
     - The ingest orders the pair in its last stage, so the sorter's cycle
       holds one compare.
     - ``tb_jet_sorter``, ``jet_equal_pt``
   * - JF-4
     - The accuracy target gave R = 0.1 as ``cone_r2`` 191, which is
       R = 0.06, so a sweep taken from the text missed the lower end of the
       range.
     - medium
     - R = 0.1 is ``cone_r2`` 525.
     - ``make jet-accuracy``
   * - JF-5
     - The schedule said the sorter restarts empty at the swap, so the next
       event's first pair, accepted in cycle 86 and inserted at the same
       edge, would be lost and ``PARTICLES_IN`` would no longer balance.
     - medium
     - The sorter restarts holding only the pair inserted at the swap edge.
     - ``tb_jet_sorter`` (swap with an insert), ``jet_full_rate``
   * - JF-6
     - Nothing in the schedule showed that the claim at 180 is reachable, and
       the plan's allowance of a five-stage loop would put the last jet's
       rank insert after it.
     - medium
     - The loop is four stages, and the schedule gives the exact cycle of the
       sums, axis and rank of every jet, the last one well before the claim.
     - ``tb_jet_cluster``, every top-level test (first beat at 182)
   * - JF-7
     - ``SNAPSHOT_SEQ`` was listed among the 32-bit counters, which a clear
       restarts and which hold no increment of the snapshot edge, yet it
       counts snapshots and wraps at 2^16. The other two blocks' texts had
       the same fault.
     - low
     - ``SNAPSHOT_SEQ`` is a 16-bit number outside the counters, counting the
       snapshot that loaded the registers, and a clear does not change it.
       The same sentence is in all three interface specifications.
     - ``jet_snapshot``
   * - JF-8
     - The back-to-back rule named the previous event's last beat, which a
       dropped event does not have.
     - low
     - The rule names the last beat of the preceding sent event.
     - ``jet_pu200_stall``, ``jet_mixed_stall``
   * - JF-9
     - The jet phi range was given only for a legal seed phi, although one
       wrap step keeps it in [-720, 719] for any seed.
     - low
     - The range is stated for every jet.
     - ``jet_phi_wrap``

Tau and isolation engine
------------------------

The plan of the tau and isolation engine was reviewed before its specification
by a reviewer who read the requirements, the plan and the parts of the other
plans that it refers to. It worked the full-rate event cycle by cycle and the
limit cases, and found five faults.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TI-1
     - The context was taken at the swap (about cycle 90), after the next
       event's first beat (cycle 86 at the earliest) had replaced the
       configuration snapshot and sequence number. With events back to back
       and a radius applied between them, event n's centres used n+1's
       radius, its ``tuser`` carried n+1's number, and its counts took in up
       to six of n+1's words.
     - high
     - Two context buffers, as in the jet finder's ingest. The configuration
       and the number go into the event's own buffer at its first beat, and
       every word is tested with the configuration of its own event. The
       counts restart with the next event's first beat in the ingest's last
       stage, and the context is taken between the last count of one event
       and the first count of the next.
     - ``tau_radius_apply``
   * - TI-2
     - The rank list restarted on seed 0 of an event, which an event with no
       seed never produced. After an event that sent three taus, an event
       without a seed sent the same three taus again under its own number,
       and ``TAUS_SENT`` exceeded ``TAUS``. The target words had the same
       fault.
     - high
     - Every centre, null or not, leaves the sums and the resolve with its
       index. Seed 0 restarts the rank list whatever it is, and every target
       entry writes its word, null for a null entry.
     - ``tau_no_seeds_after_taus``
   * - TI-3
     - The third lane stage (a 20-bit ``dr2`` add, then the compares) was
       estimated at about 1.9 ns against 1.739 ns.
     - low
     - No change to the stage count. The two compares run side by side, and
       the jet finder's cluster, which has the same stage (add and compare
       against the cone), has a worst slack of +373.6 ps in its synthesis. A
       fourth lane stage is allowed if synthesis needs it, and the latency
       has room for it.
     - ``make tau-synth`` (the lanes' slack, +81.6 ps)
   * - TI-4
     - A float64 model that decides cones on distances in radians cannot match
       the exact RTL on a cone edge. With an outer radius of 8281 a particle
       at deta 0 and dphi 91 is inside in integers and outside in float64.
     - medium
     - Both model answers decide every cone on the integer ``dr2`` in
       (pi/720)^2 units, which float64 holds exactly.
     - ``tau_cone_edge``, the model self-tests
   * - TI-5
     - The target word passes its input bits through, but the store and the
       list entries kept only pt, eta, phi and type, so a muon target's
       ``pv`` flag would leave as 0.
     - low
     - The store and the target list carry bits 42:0 (pt, eta, phi, type and
       ``pv``), and the target word keeps them.
     - ``tau_muon_pv``

APB bridge answer and crossings
-------------------------------

The bridge answered OKAY for an access that a core reset met after the core
had performed it, while its acknowledge crossed back to ``pclk``, and the
constraints left the paths between ``clk`` and ``pclk`` untimed. The changed
plan (the core's answer held in flops that the ``pclk`` side's core reset
synchronizer clears, and a maximum delay of one receiving period on every path
between the clocks in place of the clock group) was reviewed by a reviewer who
read only the requirements and that plan. The reviewer also worked the request
and response payloads at both clock ratios, back-to-back accesses, an APB
reset with an answer pending, both resets together and the recovery bounds
after each reset, and found no fault there.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 26 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - BR-1
     - The asynchronous clear lets ``pready``, ``pslverr`` and ``prdata``
       change at any time. With ``pclk`` equal to ``clk`` and ``rst_n``
       falling 550 ps before the edge that samples ``pready``, the master can
       see ``pready`` high while some ``prdata`` bits are already cleared.
     - high
     - None in the design. An answer decided at a ``pclk`` edge from the
       synchronized reset leaves up to two ``pclk`` cycles in which a met
       access completes OKAY. The interface specifications state that only a
       reset within the output delay of the APB ports before the sampling
       edge can be missed.
     - Not testable in a simulation without delays
   * - BR-2
     - An APB reset at 1 ns after a write's request phase changes clears the
       phase, and the core could perform the write twice.
     - high
     - None needed. The core half freezes on the APB reset through two flops
       before the phase change that the reset causes passes its three-flop
       synchronizer, and adopts the phase while frozen.
     - Bridge proof (exactly once), ``tb_control`` (APB reset sweep),
       snapshot_reset tests
   * - BR-3
     - A write issued just before a core reset is refused, and the core, out
       of reset, sees the held request phase late and performs it.
     - high
     - None needed. After a core reset the core half adopts the request phase
       until the resynchronization handshake has passed both directions, by
       which time its synchronizer holds the phase.
     - ``tb_control`` (perform after a met access fails), bridge proof
       (nothing performed without a request)
   * - BR-4
     - If the clear came from the core reset synchronizer on ``clk``, a pulse
       of ``rst_n`` shorter than a ``pclk`` period would release it before
       the core live bit falls, and the access would complete OKAY.
     - medium
     - The clear is the ``pclk`` side's core reset synchronizer, which also
       takes ``presetn``, so the clear and the core live bit follow one state
       and cannot release on different edges.
     - ``tb_control`` (core resets of one to six ``clk`` cycles at three
       clock ratios)
   * - BR-5
     - With ``pclk`` at 1 MHz, an apply performed by the core takes effect on
       events that leave before the acknowledge reaches ``pclk``. A core reset
       then refuses the access as not performed, although events have used
       it.
     - medium
     - The interface specifications say that the core may already have
       performed a refused access, that the reset returns every register it
       could have changed, and that only events that left before the reset
       can have used a configuration it applied.
     - Specification only, the behaviour is unchanged
   * - BR-6
     - The false path to asynchronous pins takes precedence over the maximum
       delay, so the reset inputs into the other domain's synchronizer stay
       untimed.
     - medium
     - None in the constraints. Synthesis leaves asynchronous pins untimed
       because the reset nets are not yet buffered. The layout report removes
       that false path, and the maximum delay then times each reset input
       into the other domain's synchronizer. The plan now says so.
     - ``make pnr``, ``pvf-pnr``, ``jet-pnr`` and ``tau-pnr`` (slack between
       the clocks at both corners)
