Primary-vertex finder verification plan
=======================================

The primary-vertex finder is verified at the top level by replaying recorded
cases. The transaction model (``dv/model/lpw_pvf_model.py``) answers every
record of a case, and the case writer (``dv/model/lpw_pvf_cases.py``, run by
``make pvf-cases``) writes the stimulus and the response that the model
expects into ``dv/tests/cases/pvf_*``. The testbench ``tb_pvf_top`` drives the
stimulus into ``lpw_pvf_top`` and scores every output beat, register read and
counter against the records with no tolerance. The model, the case writer and
the testbench are written from the interface and arithmetic specifications of
the primary-vertex finder. Rules that the stimulus does not carry, such as
which events are dropped, the testbench derives from the interface
specification and the handshakes it observes. The peak and the vertex units
also have a unit testbench of their own.

Every test starts from a random initial state of the block, with assertions
on, and runs in both simulators. ``make test`` runs the list in
``dv/pvf/tests.txt`` (``TEST_BLOCKS=pvf`` runs this block alone). A test
passes when the simulator exits with zero and the summary line
``tb_pvf_top: N passed, 0 failed`` has N above zero.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - component
     - function
   * - clocks and resets
     - ``clk`` at 575 MHz (1.739 ns). ``pclk`` asynchronous, 2.3 ns unless
       ``+pclk_ps`` sets it, with a random phase. A power-on reset of both
       domains, a read of ``ID`` in the first ``pclk`` cycle after it, and a
       write with ``pstrb`` of 0111 that must be refused.
   * - upstream link (``tb_upstream``, shared with Lithophone-PUPPI)
     - Replays the ``E`` and ``B`` records with their idle cycles and holds
       each beat until ``s_axis_tready``. It resets with the core.
   * - APB host (``tb_pvf_apb_host``)
     - Performs the ``W``, ``R`` and ``K`` records in order, with 0 to 3 idle
       ``pclk`` cycles between accesses and random ``pprot``, and checks
       ``pslverr`` and ``prdata``. A refused read must return zero. Every
       access must complete within 2,000 ``pclk`` cycles.
   * - consumer (``tb_consumer``, shared with Lithophone-PUPPI)
     - Drives ``m_axis_tready`` from ``+ready``: ``always``, ``random:P``
       (ready in P percent of cycles) or ``stall:T:L`` (low for L cycles in
       every T). With ``+claim_edge`` the top holds the ready low while both
       buffer slots are claimed, and lets the older event's last beat be taken
       exactly at the next claim edge or one cycle after it, in turn.
   * - scoreboard (``tb_pvf_scoreboard``)
     - Input rules, an independent vertex of every event, drop prediction,
       output comparison, the ``pv`` flags, latency and rate.
   * - end of test
     - Takes a counter snapshot, reads every counter register, prints the
       latency, rate and cover counts, and exits through ``$fatal`` if any
       check failed. A watchdog (``+timeout``, 2,000,000 cycles) fails a test
       that hangs.

Case records
~~~~~~~~~~~~

A case is a folder with ``stim.txt`` and ``expect.txt``. Both begin with a
line that names the generator and a header line
``# case NAME, seed N, tracks T, bins B``. The testbench fails a case whose
``T`` and ``B`` differ from its build. Numbers are decimal except addresses,
register data and words, which are hexadecimal.

.. list-table:: Records of ``stim.txt``
   :header-rows: 1
   :widths: 30 70

   * - record
     - meaning
   * - ``W ADDR DATA ERR``
     - APB write, with the ``pslverr`` that the model gives.
   * - ``W ADDR DATA ERR at IDLE``
     - APB write placed ``IDLE`` cycles after the first beat of the event
       before it (see Timed writes).
   * - ``R ADDR DATA ERR``
     - APB read, with the data and ``pslverr`` that the model gives.
   * - ``E INDEX IDLE``
     - Opens event ``INDEX`` of the case, after ``IDLE`` idle cycles.
   * - ``B IDLE LAST DATA``
     - One 128-bit beat after ``IDLE`` idle cycles, with ``tlast``.
   * - ``D``
     - Drain: wait until the block is empty, then read the vertex registers.
   * - ``K MODE IDLE``
     - Counter record in traffic, of mode ``snap``, ``clear``, ``zero`` or
       ``hold``.
   * - ``K MODE IDLE apb PHASE CYCLES``
     - The same with an APB reset that meets the write.
   * - ``X core CYCLES``, ``X apb CYCLES``
     - Core or APB reset, held for ``CYCLES`` cycles of its clock.
   * - ``X both CYCLES``
     - Both resets from the same ``clk`` edge, held for ``CYCLES`` ``clk``
       cycles. ``presetn`` is released first, on a falling ``pclk`` edge,
       and ``rst_n`` on the next falling ``clk`` edge. The testbench expects
       a core reset.
   * - ``L COUNT`` ... ``L end``
     - The records between them, replayed ``COUNT`` times. The ``INDEX`` of
       each ``E`` record grows by the number of events in the block at every
       copy. Resets are not allowed inside.

.. list-table:: Records of ``expect.txt``, one group an event
   :header-rows: 1
   :widths: 42 58

   * - record
     - meaning
   * - ``O INDEX SEQ TRUNCATED OVERLONG STORED``
     - Event ``INDEX``, its sequence number, flags and stored track count.
   * - ``V VALID Z0 PEAK_BIN SUM FILLED FLAGGED``
     - The fields of its vertex beat.
   * - ``T WORD``
     - One stored track as it leaves, ``pv`` included, in slot order.
   * - ``C IN TRUNCATED FILLED OUTSIDE FLAGGED NO_VERTEX``
     - The counts that land at its retire edge, as if it were sent.
   * - ``A LINE TRACKS``
     - A beat of ``stim.txt`` line ``LINE`` that is discarded after a forced
       close, and its track count.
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

The records of ``stim.txt`` are performed in file order by their own
process. An event waits until every earlier APB record has completed, and an
APB record waits until every earlier beat has been accepted, so an apply
written between two events takes effect at the second. Timed writes are the
exception, as described below. A ``D`` record waits
until every event has left or been dropped and the output has been idle for
300 cycles. The host then reads ``VERTEX_EVENT``, ``VERTEX`` and
``VERTEX_SUM`` and compares them with the ``O`` and ``V`` records of the last
event that retired.

An ``X`` record asserts its reset once every earlier beat has been accepted
and every earlier APB access has started. Just before it, the host starts a
read of ``HIST``, so that one access is in flight when the reset asserts.
After a core reset that access must end with PSLVERR. After an APB reset it
is abandoned. The reset is released on a falling edge of its clock, and the
host reads ``ID`` from the first ``pclk`` cycle after it until a read is
performed. Each refused read must have started less than 16 ``pclk`` plus 16
``clk`` cycles after the release, and the performed one must return the ID.
Expected output events of the epoch that had not fully left are forgotten at
a core reset, and expected values after it come from the model's next epoch.

A ``K`` record starts its ``CONTROL`` write a given number of cycles after the
first beat of the event before it, and the event after it waits until the
write has started. Its mode is ``snap`` (``snapshot``), ``clear``
(``snapshot`` and ``clear``), ``zero`` (``clear`` alone) or ``hold`` (no
write). Every mode but ``zero`` then reads all 14 counter registers, and every
mode reads ``SNAPSHOT_SEQ``. With an APB reset, ``presetn`` asserts on the
falling ``pclk`` edge after ``PHASE`` rising edges from the start of the
write's setup phase and is held for ``CYCLES`` ``pclk`` cycles while the
traffic goes on. ``SNAPSHOT_SEQ`` then tells whether the write was performed,
and a write that was not performed is written again.

The core performs a ``CONTROL`` write at one ``clk`` edge between the start of
the access's setup phase and the rise of the ``pready`` that completes it. The
testbench keeps every increment at its edge: the ``C`` counts of an event at
its retire edge (166 cycles after its cycle 0), moved to the dropped counters
when it predicted the drop, and the ``A`` counts 3 cycles after the edge at
which the beat is accepted. A snapshot must equal the count before one edge of
its window, less the count at the last clear, whose edge is as uncertain and
is narrowed by the next snapshot.

Timed writes
~~~~~~~~~~~~

A timed write (``W ... at IDLE``) starts its setup phase on the first ``pclk``
edge ``IDLE`` cycles after the first beat of the event before it, and the
events after it do not wait for it. The test fails if the host is still busy
at that time. A snapshot or clear is followed by the counter reads of a ``K``
record. An apply is followed by a read of ``APPLY_EVENT`` four cycles after
the second event after it has opened, or the first if an APB record comes
before a second.

An apply performed at an edge is taken by the first event whose first beat
comes after that edge. ``APPLY_EVENT`` must name an event that one edge of
the write's window leads to. For every event whose outcome depends on the
apply, the case must hold a ``Y`` group that names that event, and the event
is scored against it. The testbench takes the event's configuration for the
``pv`` flags from the stimulus, and for an event that the apply reached too
late, the configuration from before the apply. The case writer gives an apply
placed near a first beat two groups of that event, one for each outcome, and
one placed near a last beat a single group of the next event.

With ``pclk`` at the period of ``clk``, the bridge performs every write the
same number of ``clk`` edges after its setup phase. Each timed apply bounds
that delay, because the first beat of the event that took it comes after the
perform edge and the first beat of the event before that one does not. The
delay is known once the bounds meet, and from then on every snapshot and
clear is checked at its one edge. Two bounds that do not overlap fail the
test, and so does a case with timed applies that leaves the delay open. The
delay is found from the rule for an apply that meets a first beat, so an
error of one edge in that rule would read as a delay one edge longer. The
retire-edge snapshots, which use the same delay, then fail unless the retire
edge is off by one edge in the same direction.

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
       after cycle 85 of an event without ``tlast`` is discarded.
   * - records
     - The ``O``, ``T`` and ``C`` records of each event agree with the tracks
       that the testbench saw accepted (slots, truncation, flags), and the
       ``V`` record agrees with a vertex that the testbench computes itself by
       the arithmetic specification from those tracks and the event's
       configuration.
   * - drop prediction
     - At cycle 141 of every event the testbench counts the claimed slots. A
       slot is freed by the handshake of its event's last beat in the same or
       an earlier cycle. With two claimed, the event must be missing from the
       output, and its counts move to the dropped counters. With the consumer
       always ready, no event may be dropped.
   * - output compare
     - Every beat of every kept event, in sequence order: ``tdata``,
       ``tlast`` and ``m_axis_tuser``, and the number of beats.
   * - association
     - The ``pv`` flag of every output track again from the output vertex
       beat and the event's configuration, and the number of flagged tracks
       against the vertex beat's ``flagged``.
   * - output stream
     - A beat is held with its data until taken, a taken beat that is not
       the last is followed by the next in the next cycle, an event starts
       with its vertex beat, and nothing is unknown while valid.
       ``m_axis_tvalid`` and ``s_axis_tready`` are low in core reset.
   * - latency
     - The vertex beat is presented at exactly cycle 168 of its event, or in
       the cycle after the previous event's last beat when that beat is taken
       at cycle 167 or later. The largest cycle measured is printed as
       ``latency N``.
   * - rate
     - The mean spacing of held first beats is printed as ``rate N``.
   * - vertex registers
     - After every drain, ``VERTEX_EVENT``, ``VERTEX`` and ``VERTEX_SUM``
       hold the last retired event, or zero before the first.
   * - counters
     - Every snapshot balances exactly (``TRACKS_IN`` and ``EVENTS_IN``
       against their causes), equals the count at one edge of its access, and
       no counter falls from the previous snapshot unless a clear came
       between. The counter registers keep their values until the next
       snapshot. ``SNAPSHOT_SEQ`` counts the snapshots performed since the
       core reset. At the end the snapshots taken with a clear and the last
       one add up to the totals of the ``C`` and ``A`` records, corrected for
       the observed drops, and every record of the case has been met.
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

The stream and APB rules are also written as concurrent assertions in
``tb_pvf_top``.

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
     - Four small events end to end.
   * - full_rate
     - full_rate
     - always
     - Thirty events of 128 tracks back to back: rate 86, no drops, latency
       168.
   * - pu60, pu140, pu200
     - pu60, pu140, pu200
     - random 80, 60 %, always
     - Generated physics events with null words, edge tracks, truncated and
       overlong events, input gaps and retunes. pu140 uses a ``pclk`` equal
       to ``clk``.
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
       events, edge tracks, clusters, and retunes over the whole register
       range with refused writes.
   * - one_bin
     - one_bin
     - always
     - Every track at one z0 or in one bin, at bins 0, 1, 2, 7, 127 and the
       last two, with windows of 1, 3 and 8, and one bin under full load.
   * - windows
     - windows
     - always
     - Every window size with the peak at bin 0, at the last start and in the
       middle, equal sums in two windows, and every ``width_shift`` at three
       offsets.
   * - empty
     - empty
     - random 50 %
     - Events of null words only, no track that passes the cuts, and a zero
       ``pt_saturation``.
   * - full_scale
     - full_scale
     - always
     - 128 tracks of pt 65535 in one bin, at both ends of z0 and spread over
       the window, and ``min_sum`` of 2^23 - 1.
   * - outside
     - outside
     - always
     - Tracks on both sides of the histogram and at its edges, and an offset
       at which only bin 0 can be reached.
   * - min_sum
     - min_sum
     - always
     - Window sums at ``min_sum``, one below and one above, up to full scale,
       and a zero ``min_sum`` with an empty histogram.
   * - dz_edge
     - dz_edge
     - always
     - Tracks at the dz cut and one past it on both sides of the vertex in
       every region, eta at the region bounds, and every ``region_last``.
   * - cfg_last_beat
     - cfg_last_beat
     - always
     - A configuration change and apply after the last beat of every other
       event. ``pclk`` is 1.9 ns.
   * - regs
     - regs
     - always
     - Reset values, every refusal cause, staged readback, the pending apply,
       the vertex registers, counters, a clear and ``SNAPSHOT_SEQ``. ``pclk``
       is 7.1 ns.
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
       access in flight. The configuration, the vertex registers and the
       counters read their reset values after it. resets_both_random uses a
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
       ``clear`` in traffic. The fast test has a ``pclk`` equal to ``clk``
       and drops, the slow one a ``pclk`` of 7.1 ns.
   * - reduced, reduced_stall
     - reduced
     - random 80 %, 400 of 600 cycles stalled
     - The build of 32 tracks and 64 bins: truncation at 32, overlong
       events, every ``width_shift`` up to 6, and a wide retune.
   * - apply_timing, apply_timing_random
     - apply_timing
     - always, random 80 %
     - Timed applies whose setup phase starts 11 cycles to 1 cycle before an
       event's first beat, and 11 cycles to 1 cycle before an event's last
       beat, each changing the track cuts. ``pclk`` equals ``clk``.
   * - retire_edge
     - retire_edge
     - always
     - The first-beat applies of apply_timing, then timed snapshots whose
       setup phase starts 11 cycles to 1 cycle before the retire edge of the
       event before them, each checked at its one edge. ``pclk`` equals
       ``clk``.
   * - seq_wrap
     - seq_wrap
     - always
     - 65,540 events, 65,536 of them one repeated event, so that the
       sequence number wraps from 65535 to 0, then an apply, a drain and
       counter reads. It runs for about 5.6 million cycles and is left out of
       coverage runs.

Cover points
------------

The testbench prints every cover point with its count as
``cover: NAME COUNT``. Those of the peak, the window, the bin width and the
vertex are counted from the testbench's own vertex of every claimed event,
the regions and the dz cut from every output track.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - meaning
     - tests that hit it
   * - ``drop``, ``drop_under_stall``
     - an event dropped at its claim
     - mixed_stall, pu200_stall, reduced_stall, snapshot,
       snapshot_reset_fast and the claim tests
   * - ``slot_freed_at_claim``, ``last_beat_at_claim_edge``
     - an older event's last beat taken in the claim cycle frees its slot
     - the claim tests
   * - ``vertex_beat_back_to_back``
     - a vertex beat right after the previous event's last beat, later than
       cycle 168
     - the stall, claim and snapshot tests, and most random tests
   * - ``event_empty``, ``event_odd_words``, ``event_full``, ``null_word``
     - an event with no stored track, an odd count, ``TRACKS`` tracks, a null
       word
     - ``event_empty`` in empty, min_sum, the mixed and snapshot tests, the
       others in most tests
   * - ``event_truncated``, ``event_overlong``, ``overlong_input``,
       ``beat_discarded``
     - flags in ``m_axis_tuser``, beats discarded after a forced close
     - the physics, mixed, reduced and snapshot tests
   * - ``event_no_vertex``
     - an event whose vertex is not valid
     - every test but dz_edge, full_rate, smoke, windows and the pu200 tests
   * - ``back_to_back_event``, ``first_beat_held``, ``input_gap``
     - a first beat held until cycle 86, a gap inside an event
     - every test, and ``input_gap`` in the physics, mixed, resets, reduced
       and snapshot tests
   * - ``output_backpressure``
     - a valid output beat not taken
     - random, stall and claim tests
   * - ``track_outside``, ``track_saturated``, ``fill_pair_one_bin``
     - a track that passes outside the histogram, a weight limited by
       ``pt_saturation``, both tracks of a beat filled into one bin
     - outside, windows, mixed, reduced, pu60 and others
   * - ``peak_tie``, ``peak_at_bin_0``, ``peak_at_last_start``
     - equal sums in two windows that share no bin, a winning window at bin
       0 and at start ``BINS`` - W
     - windows, full_scale and pu60, ``peak_tie`` also in the snapshot
       tests, the other two also in one_bin and the physics and mixed tests
   * - ``window_1`` to ``window_8``
     - the window size of an event
     - windows and reduced, and others
   * - ``width_shift_0`` to ``width_shift_6``
     - the bin width of an event, 5 and 6 in the reduced build only
     - windows and reduced, and others
   * - ``vertex_at_min_sum``, ``vertex_below_min_sum``,
       ``vertex_mean_limited``
     - a window sum equal to ``min_sum`` and a nonzero one below it, a mean
       cut to its limit
     - min_sum, cfg_last_beat, pu140 and the resets tests, and
       ``vertex_mean_limited`` in one_bin only
   * - ``region_0`` to ``region_3``
     - the eta region of an output track
     - dz_edge, ``region_1`` and ``region_2`` also in cfg_last_beat, pu60,
       the pu200 and mixed tests
   * - ``track_flagged``, ``track_at_dz_cut``, ``track_past_dz_cut``
     - a track with ``pv``, one at exactly its region's dz cut and one past
       it by one
     - dz_edge, the pu200 and snapshot tests, and others
   * - ``core_reset``, ``apb_reset``, ``core_reset_forgets_events``,
       ``core_reset_cuts_output``
     - resets in traffic, a core reset that cuts off events and an output
       event in progress
     - the resets, resets_both and snapshot_reset tests, ``apb_reset`` not in
       resets_both, and the last two not in snapshot_reset
   * - ``both_resets``
     - both resets together
     - the resets_both tests
   * - ``core_reset_in_flight``, ``apb_reset_in_flight``
     - an access met by the reset
     - the resets and snapshot_reset tests, and ``apb_reset_in_flight`` also
       in the resets_both tests
   * - ``pslverr_after_core_reset``, ``pslverr_after_apb_reset``
     - accesses refused while the core side recovers
     - every test at power-on, and the resets and snapshot_reset tests
   * - ``pslverr_address``, ``pslverr_read_only``, ``pslverr_read_control``,
       ``pslverr_window``, ``pslverr_hist``, ``pslverr_apply``,
       ``pslverr_pending``, ``pslverr_strobe``
     - each refusal cause
     - regs, ``pslverr_hist`` also in reduced, ``pslverr_apply`` also in the
       mixed and snapshot tests, ``pslverr_pending`` also in mixed, and
       ``pslverr_strobe`` in every test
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
   * - ``vertex_readback``, ``drain``, ``counter_balance``, ``snapshot``,
       ``snapshot_seq``
     - the vertex registers after a drain and the counter checks ran
     - every test
   * - ``snapshot_in_traffic``, ``snapshot_increment_in_window``
     - a snapshot taken before the last event's retire edge, and one whose
       access spans an increment
     - the snapshot and snapshot_reset tests
   * - ``snapshot_clear``, ``clear_in_traffic``, ``counter_hold``
     - a clear with a snapshot, a clear alone before the last event's retire
       edge, counter registers read again without a snapshot
     - the snapshot tests, and ``snapshot_clear`` also in the
       snapshot_reset tests
   * - ``counter_harvest``
     - the totals checked as the sum of the snapshots taken with a clear
     - every test but regs and the snapshot tests
   * - ``snapshot_reset_completed``, ``snapshot_reset_performed``,
       ``snapshot_reset_lost``
     - a write of ``snapshot`` and ``clear`` completed before the APB reset,
       abandoned by it and performed, abandoned and not performed
     - the snapshot_reset tests

Peak and vertex unit testbench
------------------------------

``tb_pvf_peak_vertex`` (``dv/unit/pvf_peak_vertex``) drives ``lpw_pvf_peak``
and ``lpw_pvf_vertex`` on their own schedule. It serves the scanned bank
eight bins a cycle from histograms that ``dv/model/lpw_pvf_vectors.py``
writes with the arithmetic model into
``dv/tests/cases/pvf_peak_vertex/vectors.txt``, and compares the peak (start,
sum and captured bins) at its valid pulse and the vertex at its own. It
checks that each holds its result until the next pulse, and that the bank
clear names the scanned bank and comes after every group was read. The vectors hold an empty histogram,
single bins at both ends, peaks at bin 0 and at the last start, weight at
both ends that a wrapped window would join, two and three equal windows,
windows of 1 and 8, every bin width and both offset ends, sums at
``min_sum``, full-scale sums, a mean at its limit, random sparse and dense
histograms, gaps between events and a reset in a scan. ``make test`` runs it
with seeds 1, 2 and 3. ``+vectors=FILE`` names other vectors and
``TB_BINS`` a smaller build.

Model tests
-----------

``dv/model/test_pvf_arith.py`` checks the arithmetic model against values
worked by hand (the reciprocal table, bins and cuts, the peak rules, the
vertex, the mean limit, the region and ``pv`` rule) and its accuracy target.
``dv/model/test_pvf_model.py`` checks the transaction model's event, register
and counter behavior on small cases, several with answers worked by hand, the
sequence number's wrap, the records of timed applies and repeated events, and
that the committed cases equal what ``make pvf-cases`` writes. Each runs as a
script, prints one line a test and exits with an error if one fails.
``make test`` runs both as the tests ``model.test_pvf_arith`` and
``model.test_pvf_model``, which pass when the script exits with zero, prints
at least one ``pass`` line and no ``FAIL`` line. Coverage runs leave them
out.

Coverage
--------

``make coverage`` runs the unit and top-level tests of both blocks under
Verilator with line and user coverage and checks each block on its own. The
primary-vertex finder's figures merge the tests of ``tb_pvf_top`` and
``tb_pvf_peak_vertex`` that passed, over the files of ``rtl/lpw_pvf.f`` (its
own units and the shared bridge, counter, egress bank and synchronizers), and
its cover points are the names of the table above, counted from the
top-level tests that passed. Each block needs 90% of lines and of branches,
every cover point of its plan hit, and every exclusion used and given a
reason in ``dv/coverage/exclusions.txt``. The report is written to
``build/coverage/pvf/report.txt``, with annotated sources beside it.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - figure
     - target
     - result (``make coverage``)
   * - lines
     - 90%
     - 100% of 544 lines
   * - branches
     - 90%
     - 100% of 363 branches
   * - cover points
     - every one
     - all 95 hit

The figures were measured by ``make coverage`` under ``.ci/run`` on a clean
clone. The shared modules, such as the event framer and the bridge, count in
every block that uses them. The three
exclusions of the block's own files are the event framer's default state arm,
the staged write's default arm, and the reciprocal table's constant
function, which runs only at elaboration. Those of the shared bridge are the
released block's.

Running
-------

A single test can be run by hand from the repository root, for example:

.. code-block:: text

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     --top-module tb_pvf_top -f rtl/lpw_pvf.f -f dv/pvf/tb.f
   obj_dir/Vtb_pvf_top +case=dv/tests/cases/pvf_mixed +seed=7 +ready=random:70

The plusargs are ``+case=DIR``, ``+seed=N``, ``+ready=MODE``,
``+pclk_ps=N``, ``+timeout=CYCLES`` and ``+claim_edge``. The defines
``TB_TRACKS`` and ``TB_BINS`` set ``TRACKS`` and ``BINS``. Every line of
``dv/pvf/tests.txt`` names a test, its case and its seed, followed by
plusargs. Words ``tracks=N`` and ``bins=N`` among them run the test on that
build, which is built once for all the tests that name it, and
``coverage=no`` leaves the test out of coverage runs. The simulator commands
of the project are listed in ``tools/``.

Limits
------

The cases other than ``reduced`` are written for 128 tracks and 256 bins and
run only on that build. Only timed writes meet a first or last beat at a
chosen cycle, and the exact-cycle cover points rest on the perform delay
found by the timed applies, which holds only while ``pclk`` runs at the
period of ``clk``. seq_wrap runs in the simulator of ``make test`` only,
because a Verilator build without coverage took 11 minutes for it, so its
``sequence_wrap`` count is printed but is not a cover point of the table. No
test reaches the wrap of a counter at 2^32 or of ``SNAPSHOT_SEQ`` at 2^16.
