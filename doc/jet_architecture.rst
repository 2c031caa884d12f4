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
     - edge ending t + 4
     - ingest, sorter
   * - swap: the store loads the list, the sorter restarts empty
     - edge ending 90
     - sorter, cluster
   * - cone loop, jet k from cycle 91 + 4k, mask registered at the end of 94 + 4k
     - 91 to 154
     - cluster
   * - claim and slot write
     - 180
     - egress
   * - retire edge
     - edge ending 181
     - egress, control
   * - first output beat presented
     - 182
     - egress

Ingest
------

Ingest section.

Sorter
------

Sorter section.

Cluster
-------

Cluster section.

Sums
----

Sums section.

Axis
----

Axis section.

Rank
----

Rank section.

Egress
------

Egress section.

Control
-------

Control section.
