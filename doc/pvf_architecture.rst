Primary-vertex finder microarchitecture
=======================================

The primary-vertex finder is a fixed-schedule pipeline of six datapath units
and a control unit. Nothing in the datapath stalls. Every event owns an
86-cycle slot at the ingest, and each later step starts a fixed number of
cycles after the event's first accepted beat, its cycle 0. The ingest takes
the event's configuration at that beat, and every track of the event is cut and
binned with this copy, even when the next event has already started with a new
one. At the event's own cycle 89 the ingest forms its context
(``pvf_ctx_t``: configuration, sequence number, flags, stored count and
counts) and holds it until the next event's cycle 89, and every later unit
takes the context when it starts.

.. code-block:: text

    s_axis -> ingest ----> histogram -> peak -> vertex -> associate -> egress -> m_axis
               |  (fills,  (2 banks)   (8 starts  (mean,     (8 tracks     (2-event buffer,
               |   2/cycle)             a cycle)   recip)     a cycle)      vertex beat first)
               +-- track store (2 buffers) --------------------^
    APB -> control (shared bridge, register file, configuration, counters)

Every module carries the prefix ``lpw_pvf_`` except those shared with
Lithophone-PUPPI: the APB bridge (``lpw_apb_bridge`` and its two halves, with
the register request and response as type parameters), the counter
(``lpw_counter``) and the counter bank (``lpw_counter_bank``), the staged
configuration (``lpw_staged_config``), the reset synchronizer, the egress
buffer bank (``lpw_egress_bank``, with the beat as a type parameter), the
egress's slot claim (``lpw_slot_claim``) and the ingest's event framing
(``lpw_event_framer``: pacing, forced close, discard, sequence number and fill
buffer). The ingest front end (``lpw_ingest_front``) is shared with the jet
finder. It holds the framer, the input register, the two context buffers
that take the configuration and sequence number at each first beat, and the
timing of the context's swap.

Clocks and resets
-----------------

``clk`` runs every datapath unit, the register file, the configuration and the
counters. ``pclk`` runs only the APB half of the bridge. The core reset is
synchronized once in the top and drives every unit. The control unit also
takes the raw resets for its ``pclk`` side. The bridge is the one of
Lithophone-PUPPI and behaves as its microarchitecture describes.

Schedule
--------

Every offset below is the same for every parameter value. A build with fewer
bins or tracks finishes a step early and holds its result until the next
step's fixed start.

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - step
     - stages
     - cycles
   * - ingest window, first beat to forced close
     -
     - 0 to 85
   * - input register, classify, store write and histogram fill
     - 3
     - last write 88
   * - buffer and bank swap, counts and flags final, context out, peak start
     - 1
     - 89
   * - peak scan, eight window starts a cycle (``BINS`` / 8 reads)
     - 32
     - reads 89 to 120
   * - pair, four-bin and group prefix sums, running prefix, window
       operands, window sums, comparison tree, running maximum, held result
     - 12
     - peak known at 132
   * - histogram bank cleared
     - 1
     - 121, the cycle after the last read
   * - vertex start, N in two halves and joined, reciprocal, multiply (byte
       products, halves, sum), shift with rounding and limit, scale
     - 8
     - vertex known at 140
   * - buffer slot claim, association start
     -
     - 141
   * - association, eight tracks a cycle (``TRACKS`` / 8 reads)
     - 16 + 3
     - results written by 160
   * - vertex beat completed with the flagged count
     - 1
     - by 162
   * - retire edge: counters and vertex registers (the counters register
       the record's increments and add them, with any clear or snapshot of
       that edge, one edge later)
     -
     - end of 166
   * - read start, output register
     - 2
     - first beat 168

The store buffer of event n is last read at 156 and is rewritten by event n+2
from cycle 175. Its histogram bank is cleared after the scan and refilled by
event n+2 from cycle 175. The peak holds its result from its last comparison
until the next scan ends, the vertex from its last stage until the next vertex
start, and the ingest holds the context until the next event's cycle 89,
which is 175 at the earliest, so each is still valid when the next step takes it. An event
sends at most 65 beats, so the output keeps up with one event every 86 cycles.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - unit
     - function
   * - ingest (``lpw_pvf_ingest``)
     - Pacing, forced close and discard as in Lithophone-PUPPI. Drops null
       words, stores up to ``TRACKS`` tracks an event in slot order in one of
       two buffers of flops, and for each stored track computes the cuts, the
       bin and the weight with the configuration taken at the event's first
       beat. Two words a beat pass through three stages: the input register,
       the classify stage (cuts, bin and weight registered), and the store
       write. The slot assignment and the two fills leave the classify stage
       without a register, so that the histogram can register them itself.
   * - histogram (``lpw_pvf_hist``)
     - Two banks of ``BINS`` 23-bit sums in flops. The histogram registers the
       bin decode of both fills, with a copy of the weights and bank for each
       row of 16 bins, and adds in the next cycle, so a fill of a beat
       accepted at 85 is in its bin at the edge that ends 88. Each bin adds
       both fills that name it in one three-input add, so two fills of one bin
       in one cycle add both weights. The add is 16 bits wide, and its carry
       reaches the upper 7 bits a cycle later, so a read adds any carry still
       pending. The scanned bank is read eight bins a cycle and cleared in one
       cycle on request. Both banks are cleared while the core is in reset.
   * - peak (``lpw_pvf_peak``)
     - Reads eight bins a cycle and keeps the running prefix sums of the eight
       bins before them, so each step forms the sums of the eight windows that
       end in the newest group as differences of two prefix sums. The prefix
       sums within a group are formed first, so the running prefix adds one
       value to the carry of the groups before, in an add split at bit 12 with
       both upper sums formed beside the lower one. The two prefix sums of each
       window are registered before they are subtracted. Windows that would
       start below bin 0 are masked, which leaves exactly the windows that lie
       wholly inside the histogram, and the scan ends with its last read. A
       comparison tree prefers the lower start on a tie. The running maximum is
       cleared to start 0 and sum 0 when a scan starts, replaces its entry only
       on a larger sum, and keeps the start, the sum and the W bins of the
       window (zero past W), so nothing of the previous scan is compared. The
       bank is cleared in the cycle after the last read.
   * - vertex (``lpw_pvf_vertex``)
     - Takes S as the peak's window sum and adds N over the captured bins, the
       low 12 and high 11 bits of the bins apart and then joined. It finds the
       leading one of S, reads the reciprocal table (a constant table of 256
       entries, built at elaboration), and multiplies N by the reciprocal over
       three stages, a byte of N at a time: eight byte products, the two 16-bit
       halves of N by the reciprocal, and their sum. One stage then shifts,
       rounds and limits the mean, and the last scales it by the bin width. No
       divide. The vertex is known at 140.
   * - associate (``lpw_pvf_assoc``)
     - Reads eight tracks a cycle from the stored buffer, finds each one's eta
       region, compares its distance from the vertex with the region's dz cut
       and rewrites ``pv``. Slots past the stored count are marked absent. It
       counts the flagged tracks.
   * - egress (``lpw_pvf_egress``)
     - Claims a slot of its two-event buffer at 141, writes the associated
       tracks as beats (four a cycle) into the slot, then the vertex beat with
       the flagged count, and reads from 167 so that the vertex beat is
       presented at 168. Each slot is its own bank of flops, so the writes of
       one event and the reads of the other never meet. The sequence number,
       the flags and the beat count of the slot's event are kept with the
       slot from the claim, because the context moves on at the next event's
       cycle 89 while the slot is still being read. It forms the retire
       record and the vertex status of every event.
   * - control (``lpw_pvf_control``)
     - The shared bridge, the register file with staged and active
       configuration, the vertex registers and the counters with their
       snapshot.

Shared modules
--------------

The Lithophone-PUPPI microarchitecture describes the three modules under
Shared modules. The finder uses them as follows.

The egress claims its slot through ``lpw_slot_claim`` at 141. The claim is
kept when fewer than two events are held, or when the older event's last beat
is taken in the claim's cycle. The associate's groups, the done and the read
opening at 167 take the claim's slot and outcome (``event_slot``,
``event_drop``), so a dropped event writes nothing to the buffer.

The register file keeps the configuration in ``lpw_staged_config``, with
``pvf_cfg_t`` as the type parameter and ``PvfCfgDefault`` as the reset value.
It decodes the staged registers and passes the staged copy with the written
fields, and the module holds both copies, the pending flag and the value of
``APPLY_EVENT``. The ingest takes ``cfg_next`` at a first beat. The range
checks of the window and the bin width on both copies stay in the register
file.

The counters are an ``lpw_counter_bank`` of 16 slots with ``SNAPSHOT_SEQ`` in
slot 6 and slot 7 empty. ``lpw_pvf_counters`` forms each slot's step from the
retire record and the discarded tracks. The bank is built with
``LATE_CONTROL`` set, so the clear and the snapshot are registered with the
steps, and the counter registers are loaded one edge after the write that
requests a snapshot. The bridge performs no access in that cycle, which the
register file asserts, so no read sees the registers before they load.

Memories
--------

Every memory is in flops: the track store (2 x ``TRACKS`` x 64 bits), the
histogram (2 x ``BINS`` x 23 bits) and the output buffer (2 x (1 +
``TRACKS`` / 2) x 128 bits, with ``m_axis_tuser`` and ``tlast`` formed at the
read from the slot's own sequence number, flags and beat count). None is read and written on the same row in one cycle by two events.
