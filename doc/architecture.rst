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
     - duplicate removal across sectors (``bht_dup_remover``), ranking by
       counting sort
     - flops, track buffers double-buffered, one duplicate bank
   * - ``bht_vertex``
     - 1
     - pt-weighted z0 histogram of the kept tracks and the vertex search
     - flops, one histogram bank per merger lane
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
     - address 16 s + k, duplicate comparisons on arrival
   * - duplicate decision
     - 222 (238)
     - 2
     - kept bits, then rank bases at 223 (239)
   * - ranking
     - 224 to 259 (240 to 275)
     - 36
     - four entries per cycle
   * - vertex search
     - 258 to 262 (274 to 278)
     - 5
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
   * - duplicate remover bank
     - 188 to 221
     - 222 (decision)
     - 224 (event N + 1)
   * - vertex histogram
     - 226 to 257
     - 258 (snapshot)
     - 260 (event N + 1, cleared at 260)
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

Size parameters
---------------

Every size of the block is a parameter of ``bht_pkg``, and the record types,
index widths and schedule offsets are derived from it. Six of them can be set
at compile time. A package parameter cannot be overridden per instance, so
each of the six takes its value from a macro that ``bht_pkg.sv`` defines with
the full-size default unless the compile has already defined it. The file list
``rtl/bht_reduced.f`` defines the reduced set with ``+define+`` lines and then
reads ``rtl/bht.f``. Verilator, slang and Yosys ``read_slang`` read it the same
way, from the repository root. The full size is the default, and it is the
only size that the specification, the testbenches and the synthesis cover. The
reduced size serves the formal proofs, the layout of units and the
elaboration checks.

.. list-table::
   :header-rows: 1

   * - Macro
     - Parameter
     - Full
     - Reduced
     - Derived from it
   * - ``BHT_STUBS_PER_FRAME``
     - ``StubsPerFrame``
     - 16
     - 6
     - ``FrameWords``, ``Period`` (36, 16), ``StubCycles`` (32, 12),
       ``SectorCap`` (72, 32), the slot index, window cycle and stub store
       address widths, the fill window anchor and every offset from it
   * - ``BHT_SKEW_BUDGET``
     - ``SkewBudget``
     - 8
     - 4
     - ``ElasticDepth`` (6, 4), the event timer windows, ``OfsLaneFirst``
       (16, 12) and every later offset
   * - ``BHT_SECTOR_FIFO_DEPTH``
     - ``SectorFifoDepth``
     - 108
     - 44
     - the FIFO fill width; the depth must cover ``SectorFifoBound`` (106, 42)
   * - ``BHT_NUM_COLS``
     - ``NumCols``
     - 32
     - 8
     - ``ColWidth``, the column range of the bend filter and its offset, the
       q/pt of a bin centre
   * - ``BHT_NUM_ROWS``
     - ``NumRows``
     - 32
     - 8
     - ``RowWidth``, ``BinWidth``, the scan length and ``OfsPeakDone``
   * - ``BHT_NUM_CANDS``
     - ``NumCands``
     - 16
     - 4
     - ``CandIndexWidth``, ``MaxTracks`` (128, 32), ``OutSlots`` (32, 8),
       ``OutFrameWords`` (34, 10) and the merger and output buffers

``SectorFifoBound`` is a constant function of the package. It steps through
the fill window and adds the copies of event N still waiting, 2 fewer per
cycle from ``SectorCap``, to those of event N + 1 that have arrived, up to
``NumPairs`` per cycle from window cycle ``Period - FillAnchor`` and at most
``SectorCap``. The schedule ring holds every event started within the
egress offset, eight at full size and sixteen at the reduced size.

``bht_top`` stops the elaboration with an error when a size breaks the
schedule:

* the skew budget is below 2;
* ``SectorCap`` copies cannot arrive on ``NumPairs`` lanes within the stub
  cycles;
* ``SectorFifoDepth`` is below ``SectorFifoBound``;
* the scan (``NumRows``) or the candidate read with the duplicate decision
  (``2 NumCands + 4``) is longer than a period;
* association would still read a stub store slot when the fill window of
  event N + 4 writes it (``LatVote + NumRows + LatPeak`` not below two
  periods);
* in builds with the estimator, its candidate reads and pipeline
  (``2 NumCands + LatEstimator - 2``) or its pipeline with the flag hand-over
  (``LatEstimator + 2``) reach two periods, because the estimator works from
  the parity copy of its event's configuration and flags, which the event two
  periods later reloads;
* the output frame is longer than a period.

The reduced period is 16 cycles rather than the 12 of four stubs per frame,
because the estimator's 24-cycle pipeline must end within two periods. The
reduced build has a latency of 165 cycles, or 149 without the estimator, as computed by ``latency()`` in ``bht_pkg`` and
reported in the ``BUILD`` register. These are not measured in simulation,
because no testbench runs at the reduced size.

Some sizes are fixed because a word or register format of the specification
carries them. The 18 input links appear in the output header (one error bit
per link) and in the register map, the eight sectors in the track word and the
counters, and the seven layers in the layer mask. The vertex histogram keeps
its 256 bins, because the header's vertex bin field is 8 bits wide and the
histogrammer's result must fill it exactly. The port widths of ``bht_top`` do
not change at the reduced size.

The reduced bin function keeps the fixed-point formats, so its columns span a
quarter of the full q/pt range around zero and its rows a quarter of the phi0
range. Results at the reduced size are therefore not comparable with the
reference model.

Synthesis and timing
--------------------

``make synth`` maps the full-size design to the IHP SG13G2 standard cells at
the slow corner (1.08 V, 125 C) and times the netlist with OpenSTA at 80 MHz.
It runs outside ``make ci``. ``SYNTH_BUILD`` selects the build as an
``EstimatorEnable-VertexEnable`` word and defaults to ``1-1``. Results are
written to ``$(BUILD)/synth/<build>``, and the target fails when a figure is
missing from the report or the worst slack is negative.

Yosys reads the RTL with ``read_slang`` and keeps the hierarchy. The SRAM
macros are black boxes, and OpenSTA takes their timing from the macros' own
slow-corner Liberty files. The eight sectors are one module, read on their own
because ``bht_sector`` takes no parameters, and the 18 link receivers and the
eight intake FIFOs are each merged into one module once their black-boxed
instances show identical parameters. The geometry units and the track
pipelines take their index as a parameter, so each instance is mapped
separately. Adders are parallel-prefix, multipliers Booth-encoded, and ABC
maps, buffers and sizes each module against the clock period. The run writes
a checkpoint after the generic mapping and resumes from it.

Constraints
~~~~~~~~~~~

.. list-table:: Constraints
   :header-rows: 1

   * - Item
     - Value
   * - clock period
     - 12.5 ns
   * - clock uncertainty
     - 0.25 ns setup, 0.10 ns hold
   * - input delay
     - 4.0 ns maximum, 1.0 ns minimum, driven by ``sg13g2_buf_4``
   * - output delay
     - 4.0 ns maximum, 0.5 ns minimum, 10 fF load
   * - false paths
     - from ``rst_ni`` into the reset synchronizer
   * - wire load
     - library model ``1k``, set by the timing script

The same constraints serve the layout flow, so they contain no pre-placement
model. Register-to-register, input and output paths are all timed, and so is
the synchronized reset where it gates ``pready_o``.

High-fanout nets
~~~~~~~~~~~~~~~~

Hierarchy is kept, so ABC cannot buffer a net that leaves its module, and a
flop output reaches ABC only as a module input. Before placement such nets are
single unbuffered wires. The flush flop of the event timer, for example,
drives 241 pins across the block. Unbuffered, its 7.4 ns slew puts -3.9 ns on
the intake FIFO paths of the distributor, which keep more than 1.5 ns of
slack once the net has a tree.

Placement builds a buffer tree on every net of more than 16 loads. The timing
script stands in for that tree: it puts a chain of ``sg13g2_buf_4`` behind the
driver of each such net, one buffer per factor of 16 in fanout, and gives
every net of the chain the load of 16 pins (83 fF). Each load then sees the
delay and slew of its path through a balanced tree. The model adds only
buffers, so every logic cell of a path and its depth stay visible in the
reports, where the buffers are named ``fanout_tree_<n>_<level>``. Input ports
keep their nets, because the outside drives them. The synchronized reset is
one of these nets, so the recovery checks of the flops and the path through
which the reset gates ``pready_o`` are timed as well.

Replicated units
~~~~~~~~~~~~~~~~

OpenSTA needs more than 11 GB for the whole netlist, more than the build
machine can give it. The eight sectors are one module, and so are the eight
intake FIFOs, and every copy has the same neighbours. The timing script
therefore links copy 0 of each in full and turns copies 1 to 7 into black
boxes, so every distinct path is still timed once. A net that enters a black
box counts the loads of copy 0 behind the same port when its buffer tree is
sized. Paths that start or end in copies 1 to 7 are not reported, and the
cell and flop counts of the synthesis report cover all eight copies.

Not covered
~~~~~~~~~~~

Hold, the fast corner, clock skew, placement and routed wires are not covered
by ``make synth``. The layout flow checks all of these.

Results
~~~~~~~

The figures below come from ``make synth`` with ``SYNTH_BUILD=1-1`` and, for
build 0-0, from the same scripts run step by step on an earlier tree. Areas
exclude the SRAM macros, whose Liberty files give none.

.. list-table:: Synthesis and setup timing at the slow corner
   :header-rows: 1

   * - Build
     - WNS (ns)
     - TNS (ns)
     - Cells
     - Flops
     - SRAM macros
     - Area (mm2)
     - Yosys
     - OpenSTA
   * - 1-1
     - -0.051
     - -1.499
     - 4,066,528
     - 574,229
     - 41
     - 65.1
     - 105 min, 3.7 GB
     - 8.3 min, 5.7 GB
   * - 0-0
     - 0.207
     - 0
     - 3,562,269
     - 521,453
     - 41
     - 57.9
     - 45 min, 2.2 GB
     - 9.3 min, 3.9 GB

In build 1-1 the tree model treated 305 nets with 613 buffers, the largest
being the synchronized reset. Every endpoint within 1.5 ns of failing is
listed below by the units its worst path starts and ends in.

.. list-table:: Endpoints within 1.5 ns of failing, build 1-1
   :header-rows: 1

   * - From
     - To
     - Endpoints
     - Worst slack (ns)
   * - ``PADDR``
     - ``PRDATA``
     - 34
     - -0.051
   * - ``bht_estimator``
     - ``bht_estimator_select``
     - 16
     - 0.566
   * - ``bht_ram_1p`` (geometry LUT)
     - ``bht_geom``
     - 37
     - 0.769
   * - input port
     - ``bht_event_timer``
     - 2
     - 1.370

The only failing paths in this run are the 30 APB reads from ``PADDR`` to
``PRDATA`` through the read multiplexer of ``bht_regfile``. They are
combinational between two ports, so they have 4.25 ns of the period. The
worst of them selects among the per-link error counters (18 links by 7 kinds)
and is 13 cells deep. Build 0-0 meets the same path with 0.207 ns to spare.

The register file now takes its read select from the setup phase of the APB
transfer, in which ``PADDR`` already holds the address of the access phase,
and gates ``PRDATA`` without the address decode. The response is unchanged
for every transfer that follows the APB protocol. The full build has not been
synthesized again with this change, so the figures above are the last ones
measured by ``make synth``.

Memories
--------

Arrays of more than 4,096 bits are SRAM macros of the IHP SG13G2 kit, reached
through ``bht_ram_1p`` and ``bht_ram_1r1w``. The geometry tables use the
256 x 64 single-port macro and each stub store lane two 256 x 32 two-port
macros side by side. Everything else is in flops. The accumulators hold
163,840 bits and the candidate-stub buffers about 90,000.
