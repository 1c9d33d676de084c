Bodmin-HT architecture
======================

The block is one pipeline paced by the event period of 36 cycles. Every unit
starts its work on an event at a fixed offset from the event's period start
T0 and finishes it within one period, so nothing waits on data and nothing can
stall. The latency, the FIFO depths and the buffer hand-offs follow from the
offsets below and do not depend on occupancy, truncation or link errors.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Role
     - Storage
   * - ``bht_ingress``
     - 1
     - link receivers (``bht_link_rx``, 18) and the link aligner
       (``bht_link_align``): CRC check, event timer, lockstep read, link status
     - flops, six words per link
   * - ``bht_schedule``
     - 1
     - start pulses of every unit, per-event configuration and descriptor
     - flops, eight events
   * - ``bht_geom``
     - 9
     - geometry lookup and bend filter
     - one 256 x 64 single-port SRAM each
   * - ``bht_distributor``
     - 1
     - sector membership, duplication, intake FIFOs (``bht_sector_fifo``),
       truncation
     - flops, 108 entries per sector
   * - ``bht_sector``
     - 8
     - stub store, accumulator, peak finder, associator
     - see below
   * - ``bht_stub_store``
     - 8
     - four event slots of 72 stubs
     - two 144 x 60 SRAMs per sector
   * - ``bht_accumulator``
     - 8
     - two banks of 32 x 32 bins, two stubs voted per cycle
     - flops
   * - ``bht_peak_finder``
     - 8
     - 3 x 3 local maximum, 16 candidates, overflow
     - flops, double-buffered
   * - ``bht_associator``
     - 8
     - rescan of the stubs against the candidates
     - flops, double-buffered
   * - ``bht_track_line``
     - 4
     - track parameters without the estimator
     - flops
   * - ``bht_estimator``
     - 4
     - first estimate, best stub per layer, residual cut, linear regression
       in r-phi and r-z, chi2 and quality (``bht_estimator_select``,
       ``bht_estimator_regress``, ``bht_estimator_mul``)
     - flops, constant tables indexed by the layer pattern
   * - ``bht_merger``
     - 1
     - ownership, ranking by counting sort
     - flops, double-buffered
   * - ``bht_egress``
     - 1
     - output framing and CRC
     - flops
   * - ``bht_regfile``
     - 1
     - APB4 slave, staging and active sets, table access, counters
     - flops

The column-bin function is one module, ``bht_bin_rows``, used by both the
accumulator and the associator, so the two cannot disagree on a stub's bins.

Schedule
--------

Offsets are in cycles after T0, the cycle in which the event's first header is
on the input pins, for the default skew budget D = 8. Each row names the cycle
at which a unit touches the state it hands on, not only where it starts.

.. list-table:: Latency budget
   :header-rows: 1

   * - Stage
     - Offset
     - Cycles
     - Note
   * - header window
     - 0 to 8
     - D + 1
     - headers of all enabled links
   * - header read
     - 8
     -
     - pin-referred read time, buffer pop two cycles later
   * - first stub slot on the lanes
     - 16
     - D + 8
     - event ID majority decided before it
   * - geometry lookup
     - 16 to 55
     - 8 per stub
     - table read, three multiplies, range
   * - distributor intake
     - 24 to 55
     - 32
     - stub cycles 0 to 31 at the distributor
   * - FIFO write
     -
     - 4
     - stub poppable 4 cycles after intake
   * - fill window
     - 52 to 87
     - 36
     - opens when stub cycle 24 can be popped
   * - vote
     - 58 to 93
     - 6 per stub
     - bin function (4) and read-modify-write
   * - scan and clear
     - 94 to 125
     - 32
     - the cycle after the last vote of the event
   * - peak list complete
     - 134
     - 8
     - window tail and compaction
   * - association
     - 136 to 179
     - 36 + 8
     - candidates copied at 136
   * - track line or estimator
     - 180 to 219 (235)
     - 32 + 8 (24)
     - one candidate per pipeline per cycle
   * - merger intake
     - 188 to 219 (204 to 235)
     - 32
     - ownership rule, address 16 s + k
   * - ranking
     - 224 to 259 (240 to 275)
     - 36
     - four entries per cycle
   * - vertex search
     - 257 to 262 (273 to 278)
     - 6
     - after the last fill of the ranking pass
   * - egress
     - 262 to 297 (278 to 313)
     - 2 + 34
     - header at 264 (280), trailer at L
   * - latency L
     - 297 (313)
     -
     - limit 320

Figures in parentheses are for the build with the estimator. Every offset
after the header window moves with D. The offsets are the ``Ofs`` and ``Lat``
constants of ``bht_pkg``, from which ``bht_schedule`` derives its pulses.

Hand-offs
---------

Each buffer between two units is checked against its last writer and its
last reader.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Written for event N
     - Read for event N
     - Next write of the same copy
   * - intake FIFO
     - 28 to 59
     - 52 to 87
     - holds N's tail and N + 1's head, at most 106 entries
   * - accumulator bank N mod 2
     - 58 to 93
     - 94 to 125
     - 130 (event N + 2)
   * - stub store slot N mod 4
     - 53 to 88
     - 136 to 171
     - 197 (event N + 4)
   * - peak list N mod 2
     - 94 to 134
     - 136 (copied)
     - 166 (event N + 2)
   * - candidate-stub buffer N mod 2
     - 144 to 179
     - 180 to 211
     - 216 (event N + 2)
   * - merger track buffer N mod 2
     - 188 to 219
     - 224 to 259
     - 260 (event N + 2)
   * - output buffer N mod 2
     - 224 to 263
     - 262 to 296
     - 298 (event N + 2)

A three-slot stub store ring is not enough, because association reads an event
from 136, after event N + 3 has started writing the same slot at 161. The
store therefore has four slots.

Configuration and events in flight
----------------------------------

The register file hands ``bht_schedule`` the configuration for an event at its
period start. The schedule keeps it, with the aligner's event descriptor, in a
ring of eight events and gives each unit a copy at its start pulse, held for
one period. A unit whose work on one event runs past the next start pulse
carries the fields it needs down its pipeline. A re-lock or a reset drops
every event in flight: the schedule stops issuing their pulses and every unit
clears its control state.

Memories
--------

Arrays of more than 4,096 bits are SRAM macros of the IHP SG13G2 kit, reached
through ``bht_ram_1p`` and ``bht_ram_1r1w``. The geometry tables use the
256 x 64 single-port macro and each stub store lane two 256 x 32 two-port
macros side by side. Everything else is in flops. The accumulators hold
163,840 bits and the candidate-stub buffers about 90,000.
