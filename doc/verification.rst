Lithophone-PUPPI verification plan
==================================

The block is verified at the top level by replaying recorded cases. The
transaction model (``dv/model``) writes each case as a stimulus file and the
response it expects, and the testbench ``tb_top`` drives the stimulus into
``lpw_top`` and scores every output beat, register read and counter against
it with no tolerance. The model and the testbench are written from the
interface and arithmetic specifications. Where the testbench needs a rule that
the stimulus does not carry, such as which events are dropped, it derives it
from the interface specification and the handshakes it observes.

Every test starts from a random initial state of the block, with assertions
on, and runs in both simulators. ``make test`` runs the list in
``dv/tb/tests.txt``. A test passes when the simulator exits with zero and the
summary line ``tb_top: N passed, 0 failed`` has N above zero.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - component
     - function
   * - clocks and resets
     - ``clk`` at 575 MHz (1.739 ns). ``pclk`` asynchronous, 2.3 ns unless
       ``+pclk_ps`` sets it, with a random phase. A power-on reset of both
       domains, then one access in the first ``pclk`` cycle after it.
   * - upstream link (``tb_upstream``)
     - Replays the ``E`` and ``B`` records with their idle cycles and holds
       each beat until ``s_axis_tready``. It resets with the core.
   * - APB host (``tb_apb_host``)
     - Performs the ``W``, ``R`` and ``K`` records in order, with 0 to 3 idle
       ``pclk`` cycles between accesses and random ``pprot``, and checks
       ``pslverr`` and ``prdata``. A refused read must return zero. Every
       access must complete within 2,000 ``pclk`` cycles.
   * - consumer (``tb_consumer``)
     - Drives ``m_axis_tready`` from ``+ready``: ``always``,
       ``random:P`` (ready in P percent of cycles) or ``stall:T:L`` (low
       for L cycles in every T). With ``+beats=FILE`` it writes every beat it
       takes to FILE.
   * - scoreboard (``tb_scoreboard``)
     - Input rules, drop prediction, output comparison, latency and rate,
       and the weight invariants.
   * - end of test
     - Takes a counter snapshot, reads every counter register, prints the
       measurements and cover counts, and exits through ``$fatal`` if any
       check failed. A watchdog (``+timeout``, 2,000,000 cycles) fails a test
       that hangs.

Replay rules
~~~~~~~~~~~~

The records of ``stim.txt`` are performed in file order by their own
process. An event waits until every earlier APB record has completed, and an
APB record waits until every earlier beat has been accepted, so an apply
written between two events takes effect at the second. Timed writes are the
exception, as described below. A ``D`` record waits
until every event has left or been dropped and the output has been idle for
300 cycles. The testbench then reads ``STAT_EVENT`` and the ``STAT`` registers
of every region in use and compares them with the ``S`` records of the last
event before the drain.

An ``X`` record asserts its reset once every earlier beat has been accepted
and every earlier APB access has started. Just before it, the APB host starts
a read of ``R0_SQ``, so that one access is in flight when the reset asserts.
After an APB reset that access is abandoned. Every access that a core reset
meets, from the start of its setup phase to the ``pclk`` edge that samples its
completing ``pready``, must end with PSLVERR wherever in the access the reset
asserts, and the host checks this at its ports for every access it makes. The
reset is released on a falling edge of its clock, and the APB host starts a
read of ``ID`` in the first ``pclk`` cycle after it. It
repeats the read until one is performed. Each refused read must have started
less than 16 ``pclk`` plus 16 ``clk`` cycles after the release, and the
performed one must return the ID and not the answer of the abandoned read.
The same bound is applied after an APB reset. Expected output events of the
epoch that had not fully left are forgotten at a core reset, and expected
values after it come from the model's next epoch.

A record ``X core CYCLES at K N`` places the core reset in the ``W`` or ``R``
record just before it, and no read of ``R0_SQ`` is added. The reset asserts
K/N of an access length after the start of that access's setup phase, taking
the length of the last access performed, from its setup phase to the edge
that sampled its ``pready``. A reset that would fall within 50 ps of a rising
edge of ``clk`` or ``pclk`` is moved 50 ps past the edge, because it would
otherwise race the sampling of ``pready`` or of the streams. The record's
response applies only if the access completed before the reset. The records
after it wait until the bound has passed since the release, so that a
read-back finds the core ready.

A ``K`` record takes a snapshot or clears the counters while traffic runs,
where the model cannot give the values. Its mode is ``snap`` (a write of
``CONTROL.snapshot``), ``clear`` (``snapshot`` and ``clear`` together),
``zero`` (``clear`` alone) or ``hold`` (no write). Every mode but ``zero``
then reads all 20 counter registers, and every mode reads ``SNAPSHOT_SEQ``,
which must equal the number of snapshots performed since the core reset,
modulo 2^16. The record starts its write a given number of cycles after the
first beat of the event before it, and the event after it waits until the
write has started, so the write meets that event's beats, the retire edges of
earlier events and the discarded beats of long events.

The testbench checks these records against its own count of the counters.
For every event the model writes a ``C`` record with the counts that land at
its retire edge (214 cycles after cycle 0, ``RetireCycles`` in ``tb_pkg``),
as if the event were sent. For every beat with a bad type or discarded
candidates it writes an ``A`` record with the counts of that beat. The
testbench adds each event's counts at its retire edge, moved to the dropped
counters when it predicted the drop, and each ``A`` record's counts 3 cycles
after the edge at which the beat is accepted (``BeatCountCycles``).

The core performs a ``CONTROL`` write at one ``clk`` edge between the start of
the access's setup phase and the rise of the ``pready`` that completes it. The
testbench takes exactly the edges of that interval, one that falls at either
end included, and the snapshot must equal the count before one of them, less
the count before the edge of the last clear. A clear leaves the same
uncertainty, so the testbench keeps every count that the clear may have
started from, and the next snapshot keeps only those that fit. Because a
write with both ``snapshot`` and ``clear`` loses and repeats no increment, the
snapshots taken with a clear and the last snapshot of the test must add up
exactly to the case's totals when every clear since the core reset came with
a snapshot.

A ``K`` record of mode ``snap`` or ``clear`` can name an APB reset, as in
``K clear 120 apb 3 5``. ``presetn`` then asserts on the falling ``pclk`` edge
after the given number of rising edges (3) from the start of the write's
setup phase, and is held for the given number of ``pclk`` cycles (5), while
the traffic goes on. After the reset the host reads ``ID`` until a read is
performed, under the same bound as after any reset, and then reads
``SNAPSHOT_SEQ``. One more snapshot than before means that the write was
performed. Its snapshot is then checked as above, and when the reset
abandoned the write, the interval ends at the rise of ``pready`` that
completes the ``SNAPSHOT_SEQ`` read. An unchanged ``SNAPSHOT_SEQ`` means that
the write was not performed. The counter registers must then still hold the
last snapshot, and the host writes ``CONTROL`` again as software would. Any
other value, or a write that completed and is not counted, fails the test.

Timed writes
~~~~~~~~~~~~

A stimulus record ``W ADDR DATA ERR at IDLE`` is a timed write. Its setup
phase starts on the first ``pclk`` edge ``IDLE`` cycles after the first beat
of the event before it, and the events after it do not wait for it. The test
fails if the host is still busy at that time. A snapshot or clear is followed
by the counter reads of a ``K`` record. An apply is followed by a read of
``APPLY_EVENT`` four cycles after the second event after it has opened, or
the first if an APB record comes before a second.

An apply performed at an edge is taken by the first event whose first beat
comes after that edge. ``APPLY_EVENT`` must name an event that one edge of
the write's window leads to. In ``expect.txt`` a record ``Y LINE SEQ`` before
an event's group says that the group holds if the timed apply of ``stim.txt``
line ``LINE`` is taken by event ``SEQ``, and the event is scored against the
group that names the event read back. The case writer gives an apply placed
near a first beat two groups of that event, one for each outcome, and one
placed near a last beat a single group of the next event. The ``N`` records
follow the first group of every event, and the testbench moves them by the
difference of the ``C`` records when it chooses another.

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
   :widths: 25 75

   * - checker
     - rule
   * - input pacing
     - ``s_axis_tready`` is high outside reset except while a first beat
       waits fewer than 86 cycles after the previous event's cycle 0. A first
       beat is never accepted earlier, and a held first beat is taken at
       exactly cycle 86. ``s_axis_tready`` must rise within 16 cycles of the
       core reset's release.
   * - input order
     - Every accepted beat equals the next beat of the stimulus, and a beat
       that opens an event in the block opens one in the stimulus.
   * - drop prediction
     - At cycle 191 of every event the testbench counts the claimed slots.
       A slot is freed by the handshake of its event's last beat in the
       same or an earlier cycle. With two claimed, the event must be missing from the
       output, and its counts move from the sent to the dropped counters.
       With the consumer always ready, no event may be dropped.
   * - output compare
     - Every beat of every kept event, in sequence order: ``tdata``,
       ``tlast`` and ``m_axis_tuser``, and the number of beats.
   * - output stream
     - A beat is held with its data until taken, a taken beat that is not
       the last is followed by the next in the next cycle, and nothing is
       unknown while valid. ``m_axis_tvalid`` and ``s_axis_tready`` are low
       in reset.
   * - latency
     - The first output beat is never presented earlier than cycle 216. For
       an event that claims its slot with the buffer empty, it is presented
       at exactly cycle 216. The range measured is printed as
       ``latency: MIN MAX``.
   * - rate
     - The mean spacing of held first beats is printed as ``rate: N``.
   * - statistics
     - At every event the statistics at the statistics unit's output (total,
       fallback and floor flags, median) are compared with the ``S``
       records, and after every drain the ``STAT`` registers.
   * - weights
     - Every output neutral has a weight of at most 0x8000 and the weighted
       pt ``(pt * w + 2^14) >> 15`` of its input word, which is not zero.
       Each is matched to its input slot and compared with the ``P`` record.
       For neutrals of one event and region above the median, the weight
       never falls as alpha rises.
   * - counters
     - Every snapshot balances exactly (``CH_IN``, ``NE_IN`` and
       ``EVENTS_IN`` against their causes), equals the count at one edge of
       its access, and no counter falls from the previous snapshot unless a
       clear came between. The counter registers keep their values until the
       next snapshot and read zero after a core reset. ``SNAPSHOT_SEQ``
       counts the snapshots performed. At the end every counter equals its
       ``N`` record corrected for the observed drops and for the clears, the
       snapshots taken with a clear add up with the last one to those totals,
       and the ``C`` and ``A`` records add up to the ``N`` records.
   * - apply timing
     - After every timed apply, ``APPLY_EVENT`` names an event that an edge
       of the write's window leads to, and the case gives a group for it.
       With ``pclk`` at the period of ``clk``, one perform delay fits every
       timed apply.
   * - APB
     - ``pready`` and ``pslverr`` are known in the access phase, and read
       data is known on a performed read. A write with ``pstrb`` of 0111 is
       refused and changes nothing.

The stream and APB rules are also written as concurrent assertions in
``tb_top``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 16 22 46

   * - test
     - case
     - consumer
     - purpose
   * - smoke
     - smoke
     - always
     - Three small events end to end.
   * - full_rate
     - full_rate
     - always
     - Thirty full events back to back: rate 86, no drops, latency 216.
   * - mixed_random
     - mixed
     - random 70 %
     - Empty, null, illegal, truncated and overlong events, input gaps, edge
       candidates.
   * - mixed_stall
     - mixed
     - 600 of 2,000 cycles stalled
     - Whole-event drops under long stalls and their counters.
   * - mixed_short_stall
     - mixed
     - 120 of 300 cycles stalled
     - Short stalls that delay events without dropping them.
   * - full_rate_random
     - full_rate
     - random 95 %
     - Full events back to back with a consumer that is sometimes not ready.
   * - pu60, pu140, pu200
     - pu60, pu140, pu200
     - random 80, 60, 90 %
     - Generated physics events. pu140 uses four regions and a ``pclk``
       equal to ``clk``.
   * - pu200_stall
     - pu200
     - 500 of 1,500 cycles stalled
     - Drops of full physics events.
   * - regions3
     - regions3
     - random 85 %
     - Three regions, one of which always takes its fallback with a zero
       fallback RMS and a zero floor.
   * - corners
     - corners
     - always
     - No primary-vertex reference, one or no pile-up entry, all alphas in one
       bin, pairs at R0 and Rmin, deltas of 255 and 256, phi across pi, the
       largest pt.
   * - window
     - window
     - always
     - Window sizes 1, 64 and 3, histogram restarts on every restarting
       field, and a change that does not restart.
   * - dr3
     - dr3
     - always
     - A one-event window with entry counts around the minimum.
   * - retune
     - retune
     - always
     - Cone, cut and histogram changes, refused writes while an apply is
       pending, and a CDF bank switch while traffic runs.
   * - regs
     - regs
     - always
     - Reset values, every refusal cause, staged readback, counter clear and
       ``SNAPSHOT_SEQ``. ``pclk`` is 7.1 ns.
   * - cfg_last_beat
     - cfg_last_beat
     - always
     - A configuration write and apply right after an event's last beat.
   * - resets, resets_random
     - resets
     - always, random 50 %
     - Core reset in mid-event and after the traffic, APB reset while events
       stream, and an access in flight at each.
   * - snapshot
     - snapshot
     - 700 of 1,500 cycles stalled
     - Counter snapshots, clears with and without a snapshot, and register
       reads while events are dropped and discarded, at retire edges and
       among the discarded beats of long events. Registers before the first
       snapshot, exact values once drained, and a refused write with
       ``snapshot`` and ``clear`` set.
   * - snapshot_random
     - snapshot
     - random 60 %
     - The same with backpressure and no drops, with ``pclk`` equal to
       ``clk``.
   * - snapshot_reset
     - snapshot_reset
     - random 70 %
     - An APB reset at 11 phases of a write of ``snapshot`` and ``clear``
       in traffic, from the setup phase to after the write completes.
       ``SNAPSHOT_SEQ`` tells the host whether to write again, and the
       snapshots must add up to the totals. Before that, a core reset
       returns ``SNAPSHOT_SEQ`` and the counter registers to zero.
   * - snapshot_reset_fast, snapshot_reset_slow
     - snapshot_reset
     - 700 of 1,500 cycles stalled, random 90 %
     - The same with ``pclk`` equal to ``clk`` and with drops, and with a
       ``pclk`` of 7.1 ns.
   * - lanes16, lanes16_stall
     - lanes16
     - random 80 %, 400 of 600 cycles stalled
     - The 16-lane build: truncation at 16 a class, overlong events and
       drops.
   * - apply_timing, apply_timing_random
     - apply_timing
     - always, random 80 %
     - Timed applies whose setup phase starts 11 cycles to 1 cycle before an
       event's first beat, and 11 cycles to 1 cycle before an event's last
       beat, each changing the cuts of region 0. ``pclk`` equals ``clk``.
   * - retire_edge
     - retire_edge
     - always
     - The first-beat applies of apply_timing, then timed snapshots whose
       setup phase starts 11 cycles to 1 cycle before the retire edge of the
       event before them, each checked at its one edge. ``pclk`` equals
       ``clk``.
   * - reset_sweep_slow, reset_sweep_fast
     - reset_sweep
     - always
     - A core reset of 6 cycles placed at each twentieth of a write and of a
       read of ``R0_SQ``, from the start of the setup phase to the edge that
       samples the completing ``pready``, after a write of a known value.
       Every access that the reset meets must be refused, and ``R0_SQ`` must
       read its reset value after the bound. ``pclk`` is 5.217 ns (three
       ``clk`` periods) in reset_sweep_slow and equal to ``clk`` in
       reset_sweep_fast.

Cover points
------------

The testbench prints every cover point with its count as
``cover: NAME COUNT``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - meaning
     - tests that hit it
   * - ``drop``, ``drop_under_stall``
     - an event dropped at its claim
     - mixed_stall, pu200_stall, lanes16_stall, snapshot,
       snapshot_reset_fast
   * - ``event_empty``, ``event_odd_words``
     - an event with no word, an odd word count
     - the mixed and lanes16 tests, corners, and ``event_odd_words`` in
       every test but smoke
   * - ``event_truncated``, ``event_overlong``, ``overlong_input``
     - flags in ``m_axis_tuser``, beats discarded after a forced close
     - the mixed, lanes16, snapshot and snapshot_reset tests, and
       ``event_truncated`` also in pu140, pu200, pu200_stall, regions3,
       retune and window
   * - ``back_to_back_event``, ``first_beat_held``
     - a first beat held until cycle 86
     - every test
   * - ``output_backpressure``
     - a valid output beat not taken
     - random and stall tests
   * - ``regions_1`` to ``regions_4``
     - region count of an event
     - pu140 (4), regions3 (3), regs (2), others (1)
   * - ``core_reset``, ``apb_reset``, ``core_reset_forgets_events``
     - resets with events in flight
     - the resets and snapshot_reset tests, and
       ``core_reset_forgets_events`` only in the resets tests
   * - ``core_reset_in_flight``, ``apb_reset_in_flight``
     - an access met by the reset
     - the resets and snapshot_reset tests, and ``core_reset_in_flight``
       also in the reset_sweep tests
   * - ``core_reset_in_setup_phase``, ``core_reset_in_access_phase``,
       ``core_reset_after_access``
     - an access met by a core reset in its setup phase, one met in its
       access phase, and a placed reset that came after its access completed
     - the reset_sweep tests, and ``core_reset_in_access_phase`` also in the
       resets and snapshot_reset tests
   * - ``pslverr_after_core_reset``, ``pslverr_after_apb_reset``
     - accesses refused while the core side recovers
     - ``pslverr_after_core_reset`` in every test at power-on, and
       ``pslverr_after_apb_reset`` in the resets and snapshot_reset tests
   * - ``pslverr_address``, ``pslverr_read_only``, ``pslverr_read_control``,
       ``pslverr_window``, ``pslverr_apply``, ``pslverr_table``,
       ``pslverr_pending``, ``pslverr_strobe``
     - each refusal cause
     - regs and retune, ``pslverr_apply`` also in the snapshot tests, and
       ``pslverr_strobe`` in every test
   * - ``apply``, ``cdf_select_write``, ``table_write``, ``counter_clear``
     - configuration traffic
     - regs, retune, window and others, and ``counter_clear`` in regs and
       the snapshot tests
   * - ``stat_readback``, ``weight_monotonic_pair``, ``counter_balance``,
       ``snapshot``
     - the invariant checks ran
     - every test
   * - ``drain``
     - a ``D`` record found the block idle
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
   * - ``snapshot_seq``, ``counter_harvest``
     - ``SNAPSHOT_SEQ`` read in a ``K`` record, the totals checked as the sum
       of the snapshots taken with a clear
     - the snapshot and snapshot_reset tests, and ``counter_harvest`` in
       every test but regs, snapshot and snapshot_random
   * - ``snapshot_reset_completed``, ``snapshot_reset_performed``,
       ``snapshot_reset_lost``
     - a write of ``snapshot`` and ``clear`` completed before the APB reset,
       abandoned by it and performed, abandoned and not performed
     - the snapshot_reset tests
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

Model tests
-----------

``dv/model/test_model.py`` checks the transaction model against values worked
by hand, the tables, the window and statistics rules, the counters and the
records that the case writer gives timed applies. ``make test`` runs it as the
test ``model.test_model``, which passes when the script exits with zero,
prints at least one ``pass`` line and no ``FAIL`` line. Coverage runs leave it
out.

Running
-------

A single test can be run by hand from the repository root, for example:

.. code-block:: text

   verilator --binary --timing --assert --timescale 1ns/1ps --top-module tb_top \
     -f rtl/lpw_sim.f -f dv/tb/tb.f
   obj_dir/Vtb_top +case=dv/tests/cases/mixed +seed=4 +ready=stall:2000:600

The plusargs are ``+case=DIR``, ``+seed=N``, ``+ready=MODE``,
``+pclk_ps=N``, ``+timeout=CYCLES`` and ``+beats=FILE``. The define
``TB_LANES`` sets ``LANES``. ``TB_NO_PROBES`` leaves out the statistics check
at the unit output, the only reference into the design. ``TB_NETLIST`` also
leaves out the ``LANES`` override of ``lpw_top``, so that the testbench runs
on a synthesized netlist. ``dv/tb/tb.f`` lists the testbench and the checkers
that are bound into the RTL, and ``dv/tb/bench.f`` the testbench alone, for a
netlist. The simulator commands of the project are listed in ``tools/``.

Every line of ``dv/tb/tests.txt`` names a test, its case and its seed,
followed by plusargs. A word ``lanes=N`` among them runs the test on a build
of ``N`` lanes (``TB_LANES``), which is built once for all the tests that
name it, and ``coverage=no`` leaves the test out of coverage runs.

Accuracy
--------

``make accuracy`` measures the accuracy targets on the bit-exact model first
and then on the RTL. It writes the events of its weighted pt sweep as replay
cases in ``build/accuracy``, six cases of at least 6,000 neutrals each from
fixed seeds: pile-up 60, 140 and 200 with the reset cone, and pile-up 140 with
three other cones. Each case runs through ``tb_top`` with the consumer always
ready, and ``+beats=FILE`` makes the consumer write every beat it takes.
Every replay must pass with full scoring. The weighted pt of each input
neutral is then read from the RTL's output words and compared with the
float64 model. A neutral that is missing from the output was cut. Both cuts
are zero in these cases, where only a weighted pt of zero is cut, and such a
neutral counts as zero. A failed replay, or a beats file that is missing or
short, fails the target.

Limits
------

The cases other than ``lanes16`` are written for 64 lanes and run only on
that build. Only timed writes meet a first or last beat at a chosen cycle,
and the exact-cycle cover points rest on the perform delay found by the timed
applies, which holds only while ``pclk`` runs at the period of ``clk``. No
test reaches the wrap of a counter at 2^32, of ``SNAPSHOT_SEQ`` at 2^16 or of
the sequence number at 2^16. The primary-vertex finder's seq_wrap test
reaches the last at its top level. Which phases of an APB reset leave the write
performed depends on the latency of the bridge, which the interface
specification does not fix, so ``snapshot_reset`` sweeps the phases rather
than aiming at the edge of the core.
