Bodmin-HT architecture
======================

The block is one pipeline paced by the event period of 36 cycles. Every unit
starts its work on an event at a fixed offset from the event's period start
T0 and takes a fixed number of cycles over it, so nothing waits on data and
nothing can stall. The latency, the FIFO depths and the buffer hand-offs
follow from the offsets below and do not depend on occupancy, truncation or
link errors.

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
     - link receivers (``bht_link_rx``, 18), event timer
       (``bht_event_timer``) and link aligner (``bht_link_align``), with the
       CRC check, lockstep read and link status
     - flops, six words per link, timer state and expected event ID in
       three copies
   * - ``bht_schedule``
     - 1
     - start pulses of every unit, per-event configuration, descriptor and
       table error flag
     - flops, eight events, phase, live slots and numbering in three copies
   * - ``bht_geom``
     - 9
     - geometry lookup and bend filter, table decoder, scrubber and
       write-back
     - one 256 x 72 single-port table each, a 256 x 64 and a 256 x 8 macro
   * - ``bht_distributor``
     - 1
     - sector membership, duplication, intake FIFOs (``bht_sector_fifo``),
       truncation
     - flops, 108 entries per sector, FIFO positions and counts in three
       copies
   * - ``bht_sector``
     - 8
     - stub store, accumulator, peak finder, associator
     - see below
   * - ``bht_stub_store``
     - 8
     - four event slots of 72 stubs
     - two 144 x 64 memories per sector, each built from two 256 x 32
       macros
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
       in r-phi and r-z, chi2 and quality (``bht_estimator_control``,
       ``bht_estimator_select`` with ``bht_estimator_ends``,
       ``bht_estimator_line`` and ``bht_estimator_choice``,
       ``bht_estimator_regress`` with ``bht_estimator_numerator``,
       ``bht_estimator_solve`` and ``bht_estimator_mul``,
       ``bht_estimator_grade``)
     - flops, constant tables indexed by the layer pattern
   * - ``bht_merger``
     - 1
     - track intake (``bht_merge_intake``), duplicate removal across sectors
       (``bht_dup_remover``), ranking by counting sort (``bht_merge_rank``)
       and output buffers (``bht_merge_output``)
     - flops, track buffers double-buffered, one duplicate bank
   * - ``bht_vertex``
     - 1
     - pt-weighted z0 histogram of the kept tracks and the vertex search
     - flops, one histogram bank
   * - ``bht_egress``
     - 1
     - output framing and CRC
     - flops
   * - ``bht_regfile``
     - 1
     - APB4 slave, staging and active sets, table access, counters and
       ``TABLE_ERROR`` (``bht_regfile_counters``)
     - flops, sets, control bits and table request in three copies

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
     - table read, decode, three multiplies, range
   * - distributor intake
     - 24 to 55
     - 32
     - stub cycles 0 to 31 at the distributor
   * - FIFO write and pop register
     -
     - 5
     - write at 3, head register at 4, pop ports at 5 cycles after intake
   * - fill window
     - 53 to 88
     - 36
     - opens when stub cycle 24 reaches the pop ports
   * - vote
     - 59 to 94
     - 6 per stub
     - bin function (4) and read-modify-write
   * - scan and clear
     - 95 to 126
     - 32
     - the cycle after the last vote of the event
   * - peak list complete
     - 135
     - 8
     - window tail and compaction
   * - association
     - 137 to 180
     - 36 + 8
     - candidates copied at 137
   * - track line or estimator
     - 181 to 220 (237)
     - 32 + 8 (25)
     - one candidate per pipeline per cycle
   * - merger intake
     - 189 to 220 (206 to 237)
     - 32
     - address 16 s + k, duplicate comparisons on arrival
   * - duplicate decision
     - 223 (240)
     - 2
     - kept bits, then rank bases at 224 (241)
   * - ranking
     - 225 to 260 (242 to 277)
     - 36
     - four entries per cycle
   * - vertex search
     - 259 to 263 (276 to 280)
     - 5
     - after the last fill of the ranking pass
   * - egress
     - 263 to 298 (280 to 315)
     - 2 + 34
     - header at 265 (282), trailer at L
   * - latency L
     - 298 (315)
     -
     - limit 320

Figures in parentheses are for the build with the estimator. Every offset
after the header window moves with D. The offsets are the ``Ofs`` and ``Lat``
constants of ``bht_pkg``, from which ``bht_schedule`` derives its pulses.

Hand-offs
---------

Each buffer between two units is checked against its last writer and its
last reader. A write is given in the cycle at whose end it takes effect, and
a read in the cycle in which its address is presented. The figures are for
the build without the estimator.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Written for event N
     - Read for event N
     - Next write of the same copy
   * - intake FIFO
     - 27 to 58
     - 52 to 87
     - holds N's tail and N + 1's head, at most 106 entries
   * - accumulator bank N mod 2
     - 59 to 94
     - 95 to 126
     - 131 (event N + 2)
   * - stub store slot N mod 4
     - 53 to 88
     - 137 to 172
     - 197 (event N + 4)
   * - peak list N mod 2
     - 100 to 131
     - 137 (copied)
     - 172 (event N + 2)
   * - candidate-stub buffer N mod 2
     - 144 to 179
     - 182 to 213
     - 216 (event N + 2)
   * - merger track buffer N mod 2
     - 190 to 221
     - 225 to 256
     - 262 (event N + 2)
   * - duplicate remover bank
     - 189 to 222
     - 223 (decision)
     - 225 (event N + 1)
   * - vertex histogram
     - 227 to 258
     - 259 to 260 (search)
     - 261 (event N + 1, cleared at 261)
   * - output buffer N mod 2
     - 225 summary, 227 to 258 slots
     - 264 to 297
     - 297 summary, 299 slots (event N + 2)

With the estimator, every row from the merger track buffer on is 17 cycles
later. The merger copies the flags of the candidate-stub buffer at its intake
start, ``LatEstimator`` cycles after the track start at 181, and event N + 2
replaces them from 251.

A three-slot stub store ring is not enough, because association reads an
event until 172 and event N + 3 would write the same slot from 161. The store
therefore has four slots. The output buffer is complete at 259, four cycles
before the egress start. Its summary is rewritten for event N + 2 at 297, in
the cycle in which the egress reads it for the trailer of event N. The read
still sees event N because the write takes effect at the end of the cycle,
but that hand-off has no margin.

Configuration and events in flight
----------------------------------

The register file hands ``bht_schedule`` the configuration for an event at its
period start. While events are in flight their period starts come exactly one
period apart, so the schedule knows each of them by its slot (the number of
whole periods since its start) and by one phase counter, the age of the newest
event. A unit's start pulse is due when its slot is live and the phase equals
the rest of its offset. At each period start the configuration moves on by one
slot, and each field is carried only as far as the slot of its last user. The
aligner's event descriptor enters its slot when it arrives and is carried to
egress the same way. Each unit gets a copy of the fields that it reads at its
start pulse, held for one period, and its other fields read as zero. A unit
whose work on one event runs past the next start pulse carries the fields it
needs down its pipeline. A re-lock or a reset drops every event in flight. The
schedule stops issuing their pulses and every unit clears its control state.

Upset protection
----------------

State that lives for one event is not protected, because the next event
rewrites it. State that outlives an event is held under a code or in three
copies, or recovers by itself within a stated number of events. The interface
specification lists every such group with its protection or its bound (State
that outlives an event). Two upsets in the copies of one bit, or in two bits
of one table word, before the first is repaired are not covered, because the
layout does not place the copies or the bits of a word apart.

Code
~~~~

The geometry table words use the (72,64) Hsiao code of the interface
specification. ``ecc_check`` in ``bht_pkg`` gives the eight check bits of a
64-bit word as the XOR of the columns of its set bits, from a column table
that a constant function builds. ``bht_ecc_encode`` appends them to the word.
``bht_ecc_decode`` forms the syndrome, compares it with every column in
parallel, inverts the bit whose column matches and flags a corrected word or
an uncorrectable one (a syndrome that is neither zero nor a column). Both are
combinational.

Geometry tables
~~~~~~~~~~~~~~~

Each table holds 256 code words of 72 bits. ``bht_ram_1p`` maps a width of 64
bits plus up to eight to the 64-bit macro with a narrow macro beside it, so the
check bits take a 256 x 8 macro and not a second 256 x 64 one. Every read of a
table goes through one decoder in the cycle after its table cycle. On the
lookup path the decoder took one of the four stages that were pure delay, so
the distributor sees every stub in the same cycle as in release 1.0. A stub
whose entry is uncorrectable leaves the pipeline at the next stage and is
reported as a table drop in the cycle its output would have appeared. On the
APB path the corrected entry is registered after the decoder, and the
register file takes it one cycle later, so a table read completes at f + 3,
one cycle later than in release 1.0.

A lookup corrects a single-bit error on the fly. Any read that finds one
queues a write-back unless one is pending. The write-back holds its valid bit
and index in three copies and the corrected code word in plain flops, and
takes the pair's next free cycle that no APB access takes. Its held word is
checked before the write and dropped on any error. The scrubber reads one entry in every free cycle left over while
``SCRUB.ENABLE`` is set. The geometry and distributor document gives the
cycle rules.

Reset of the table port
~~~~~~~~~~~~~~~~~~~~~~~

The tables keep their content through a reset, and the internal reset asserts
between clock edges. Two groups of flops therefore take the reset at a clock
edge or not at all, so that the macro inputs move only at edges and a write in
the cycle the reset arrives is done whole:

* every flop whose output reaches an input of a table macro through logic.
  These are the geometry unit's acknowledge, write-back and scrub pointer,
  the register file's held request and ``SCRUB``, and the aligner's lanes.
* every flop that feeds the data or the load enable of a held write (the
  register file's request and the geometry unit's write-back). These are the
  geometry unit's read bookkeeping and the register file's holding register,
  its full flag and read wait.

The valid bits of the held writes are reset at an edge. Their direction,
pair, index and code word are never reset and load only from the APB ports,
the table's read data and flops of the two groups, so an edge at which the
reset races can repeat a pending write but not alter it. The timer's flush
leaves the table request, and a flushed lookup reads the table without being
counted.
``make elab`` checks both groups on the flat netlist of the reduced size, the
second one register deep, and checks that every synchronous reset taken from
the block reset acts ahead of its load enable.

Three copies
~~~~~~~~~~~~

``bht_tmr_reg`` holds a register of ``Width`` bits in three copies with a
common reset value (``ResetValue``), taken asynchronously, at a clock edge or
not at all (``ResetMode``). In every cycle each copy loads ``d_i``
when ``we_i`` is high and the majority of the copies otherwise, so an upset of
one copy is outvoted at once and repaired at the next edge. ``q_o`` is the
majority and ``upset_o`` is high while the copies disagree. A unit that holds
such registers ORs their ``upset_o`` into one flop and sends it to the
register file, which adds one to the corrected-upset counter in each cycle in
which any of these flops is set. An upset of one copy therefore shows for one cycle and is
counted once, with the same delay from every unit.

The three copies have identical inputs, and synthesis would merge them into
one flop. Each copy's process therefore carries a keep attribute. ``make
synth`` counts, on a flattened copy of each unit before mapping, the protected
bits (the bits of every first copy) and the flops with the keep attribute, and
counts the kept flops again in the unit's netlist. It fails unless there are
at least three kept flops for every protected bit and the netlist still holds
all of them.

The registers held in three copies are these.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers in ``bht_tmr_reg``
   * - ``bht_event_timer``
     - lock state, period phase, live read state, cycles since release, and
       the re-lock, lock and period start pulses
   * - ``bht_link_align``
     - expected event ID and first-event flag
   * - ``bht_schedule``
     - phase of the newest event, live slots and event numbering
   * - ``bht_sector_fifo``
     - read and tail positions, end-of-window mark, fill and stored counts,
       head valid bits
   * - ``bht_geom``
     - pending write-back valid bit and index
   * - ``bht_regfile``
     - staging set, active set, ``COMMIT_PENDING``, ``SCRUB``, low-word
       holding register and its full flag, valid bit, direction, pair and
       index of the held table request

The write data of a held table request is a 72-bit code word, encoded when
the access starts and corrected by the geometry unit before the write. The set
that the register file hands to the schedule is reloaded in every cycle and is
a single copy.

The timer's pulses are loaded in every cycle, and they sit in copies because
a single upset of the re-lock pulse would drop every event in flight and one
of the period start pulse would throw the schedule out of step. The
distributor ORs the disagreement of its eight FIFOs into its one upset flop,
and the ingress that of the timer and the aligner.

``bht_reset_sync`` has three chains of two flops, each process with the keep
attribute, and the internal reset is the majority of the last flops. The
chains can leave reset one cycle apart when ``rst_ni`` rises near a clock
edge, so a disagreement is reported as an upset only when every chain was out
of reset in the cycle before. The three-flop check of ``make synth`` counts
these flops with the copies of ``bht_tmr_reg``.

Single copies that recover
~~~~~~~~~~~~~~~~~~~~~~~~~~

The link receivers' buffers are single copies. At every header read the
aligner flushes the buffer of an enabled link whose head is not a header.
Without an upset such a buffer is empty, and after an upset of its pointers
or frame state it is back in step from the link's next header.

The intake FIFO entries are single copies too, but each carries its event's
two-bit schedule index instead of a parity bit. A window forwards the entries
of its own event, drops those of the two events before it and stops at one of
the next event, and in its last cycle the FIFO drops whatever the window has
left apart from the next event's copies. An upset of a tag therefore changes
only the copy's own event, where a parity bit would have stopped every later
window behind the stale copy.

Trailer flag
~~~~~~~~~~~~

A stub dropped for an uncorrectable entry is reported by its geometry unit in
the cycle the stub would have reached the distributor. ``bht_top`` ORs the
nine pairs' drop pulses, and ``bht_schedule`` sets the table error flag of the
event whose intake window holds that cycle. The flag travels with the event's
descriptor to egress, which puts it in bit 48 of all four trailers. The output
header is unchanged.

Size parameters
---------------

Every size of the block is a parameter of ``bht_pkg``, and the record types,
index widths and schedule offsets are derived from it. Seven of them can be set
at compile time. A package parameter cannot be overridden per instance, so
each of the seven takes its value from a macro that ``bht_pkg.sv`` defines with
the full-size default unless the compile has already defined it. The file list
``rtl/bht_reduced.f`` defines the reduced set with ``+define+`` lines and then
reads ``rtl/bht.f``. Verilator, slang and Yosys ``read_slang`` read it the same
way, from the repository root. The full size is the default, and the synthesis
covers it alone. The reduced size serves the formal proofs, the layout of
units, the elaboration checks and ``make reduced``, which runs four top-level
tests at that size against the model.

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
     - the FIFO fill width. The depth must cover ``SectorFifoBound`` (106, 42).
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
   * - ``BHT_NUM_VERTEX_BINS``
     - ``NumVertexBins``
     - 256
     - 32
     - the bins of the vertex histogram and its search tree

``SectorFifoBound`` is a constant function of the package. It steps through
the fill window and adds the copies of event N still waiting, 2 fewer per
cycle from ``SectorCap``, to those of event N + 1 that have arrived, up to
``NumPairs`` per cycle from window cycle ``Period - FillAnchor`` and at most
``SectorCap``. The schedule has one slot for every period that starts within
the egress offset, eight at full size and ten at the reduced size.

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
* the output frame is longer than a period;
* in builds with the vertex histogrammer, its fill and search
  (``OutSlots + 4``) are longer than a period, because the next rank start
  clears its single histogram bank.

The reduced period is 16 cycles rather than the 12 of four stubs per frame,
because the estimator's candidate reads and pipeline
(``2 NumCands + LatEstimator - 2``, 31 cycles) must end within two periods. The
reduced build has a latency of 167 cycles, or 150 without the estimator, as
the specification's latency table gives and the ``BUILD`` register reports.
``make reduced`` measures the first figure in build 1-1.

Some sizes are fixed because a word or register format of the specification
carries them. The 18 input links appear in the output header (one error bit
per link) and in the register map, the eight sectors in the track word and the
counters, and the seven layers in the layer mask. The port widths of ``bht_top``
do not change at the reduced size.

The vertex bin field of the header keeps its 8 bits (``VertexBinWidth``) at
every bin count. The reduced histogram has 32 bins of 64 z0 units, bin
``(z0 + 1024) >> 6``, and reports the full-size bin at the centre of its peak
bin, ``8 b + 4`` for peak bin b. The egress therefore computes each track's bin
as at the full size and applies ``vertex_window`` in full-size bins.

The reduced bin function keeps the fixed-point formats, so its columns span a
quarter of the full q/pt range around zero and its rows a quarter of the phi0
range. Efficiency and vertex figures at the reduced size are therefore not
comparable with those at full size.

Synthesis and timing
--------------------

``make synth`` maps every unit of ``bht_top`` on its own to the IHP SG13G2
standard cells at the slow corner (1.08 V, 125 C) and times it at 80 MHz. It
runs outside ``make ci``. ``SYNTH_BUILD`` selects the build as an
``EstimatorEnable-VertexEnable`` word and defaults to ``1-1``. Each unit is
written to ``$(BUILD)/synth/<build>/<unit>``, and the target prints one area
table and one timing table. It fails when a unit's figures are missing or a
unit misses setup. ``make synth-unit UNIT=<module>`` maps and times one module
with its default parameters, and ``make -j2 synth`` runs two units at a time.

Units
~~~~~

A unit is read with the parameters that ``bht_top`` gives it. The nine
geometry units and the four track units differ only in the index that they
compare or forward, so copy 0 is mapped and counted for all. The modules that
a unit instantiates keep their hierarchy and have their own rows in the area
table. Everything below them is flattened into them, so an output of a helper
that its parent leaves unused loses its logic (the residuals of the
accumulator's bin function, for example). Outputs of the unit itself are kept,
because the unit is mapped out of context.

Adders and comparators take the default mapping of Yosys and ABC, multipliers
are Booth-encoded, and ABC maps each module against the clock period. Area is
taken from the slow-corner Liberty file and excludes the SRAM macros, whose
Liberty files give none.

Timing
~~~~~~

OpenROAD reads the netlist of a unit with the cell and macro LEF and the
slow-corner Liberty files, applies ``syn/bht.sdc`` and runs the stock resizer
(``repair_design -pre_placement``), which buffers every net past the
library's fanout, slew and load limits. Nets take the wire load of the cell
library. Placement, the clock tree and routed wires are left to the layout
flow, and so is every further repair of fanout. The resizer's buffers are not
in the area table.

.. list-table:: Constraints
   :header-rows: 1

   * - Item
     - Value
   * - clock period
     - 12.5 ns
   * - clock uncertainty
     - 0.25 ns setup, 0.10 ns hold
   * - inputs at the block's pins
     - 4.0 ns maximum, 1.0 ns minimum, driven by ``sg13g2_buf_4``
   * - outputs at the block's pins
     - 4.0 ns maximum, 0.5 ns minimum, 10 fF load
   * - unit inputs
     - boundary maximum, 0.2 ns minimum, driven by ``sg13g2_buf_4``
   * - unit outputs
     - period less boundary maximum, 0.0 ns minimum, 20 fF load
   * - boundary
     - 3.0 ns
   * - synchronized reset at a unit's ``rst_ni``
     - 5.0 ns maximum, 0.2 ns minimum, driven by ``sg13g2_buf_4``
   * - false paths
     - from ``rst_ni`` of ``bht_top`` and ``bht_reset_sync``

The block's pins are the link, egress and APB ports, and a unit run gives
the unit ports wired to them the same delays. A path between two units is
split at the boundary. The sending unit must deliver its output by the
boundary, and the receiving unit has the rest of the period. Every unit port
has the same boundary. A path that runs from an input of a unit straight to
one of its unit outputs would continue in the next unit and could not meet
both boundaries, so it is not timed in a unit's run. The timing report counts
these outputs with their worst delay through the unit, and build 1-1 has
none (Results).

The block's ``rst_ni`` pin reaches only the flops of the synchronizer, whose
clear is asynchronous, so it is a false path in ``bht_top`` and
``bht_reset_sync``. In every other unit ``rst_ni`` is the synchronized reset.
It leaves the synchronizer by the boundary like any unit output, and the
block-level reset tree, which no unit run contains, is given 2.0 ns more. The
unit's run therefore times the reset against an arrival between 0.2 and 5.0 ns
after the clock edge. Both edges are timed at every flop with a synchronous
reset and on the paths to ``PREADY``, ``PRDATA`` and ``PSLVERR``. At an
asynchronous clear pin only the release is checked, by the recovery and
removal checks. The tree's 2.0 ns is a budget that no run checks.

Results
~~~~~~~

The area table gives the figures of one copy of each unit from one run of
``make -j1 synth`` of ``730e7a6``, whose RTL is the present one, and the
modules inside a unit are indented beneath it. The copies of ``bht_tmr_reg``
inside a unit differ in width, so their rows give the mean of one copy. The
storage column is the number of flops that the unit documents and the storage
plan call for, where they give one. The totals of all copies are the sums of
the per-copy rows of the units times their copies, because the units are
mapped one by one and the whole block is never mapped at once.

.. list-table:: Area per copy at the slow corner, build 1-1, ``make synth`` of ``730e7a6``
   :header-rows: 1

   * - Module
     - Copies
     - Cells
     - Flops
     - Storage
     - Area (um2)
   * - ``bht_reset_sync``
     - 1
     - 16
     - 8
     - 2
     - 459
   * - ``bht_ingress``
     - 1
     - 70,740
     - 13,597
     - 7,344
     - 1,386,198
   * - \ \ ``bht_link_rx``
     - 18
     - 2,960
     - 523
     - 408
     - 57,151
   * - \ \ ``bht_link_align``
     - 1
     - 16,326
     - 3,881
     -
     - 334,984
   * - \ \ ``bht_event_timer``
     - 1
     - 1,126
     - 301
     -
     - 22,430
   * - ``bht_schedule``
     - 1
     - 8,129
     - 3,994
     - 3,225
     - 268,970
   * - \ \ ``bht_tmr_reg``
     - 3
     - 52
     - 16
     -
     - 1,181
   * - ``bht_geom``
     - 9
     - 3,969
     - 783
     - SRAM
     - 77,755
   * - \ \ ``bht_ecc_decode``
     - 18
     - 423
     - 0
     -
     - 5,263
   * - \ \ ``bht_ram_1p``
     - 9
     - 5
     - 0
     - SRAM
     - 20
   * - \ \ ``bht_tmr_reg``
     - 18
     - 46
     - 14
     -
     - 1,011
   * - ``bht_distributor``
     - 1
     - 306,225
     - 63,330
     - 55,296
     - 6,070,685
   * - \ \ ``bht_dist_intake``
     - 1
     - 804
     - 134
     -
     - 13,122
   * - \ \ ``bht_dist_lane``
     - 9
     - 6,123
     - 422
     -
     - 80,388
   * - \ \ ``bht_dist_accept``
     - 1
     - 1,648
     - 104
     -
     - 19,584
   * - \ \ ``bht_dist_pop``
     - 1
     - 3,950
     - 1,133
     -
     - 83,908
   * - \ \ ``bht_sector_fifo``
     - 8
     - 30,589
     - 7,270
     - 6,912
     - 653,813
   * - ``bht_sector``
     - 8
     - 229,463
     - 46,123
     - 37,956
     - 4,408,151
   * - \ \ ``bht_accumulator``
     - 8
     - 116,603
     - 22,854
     - 20,480
     - 2,059,953
   * - \ \ ``bht_associator``
     - 8
     - 98,636
     - 20,763
     - 16,804
     - 2,093,392
   * - \ \ ``bht_peak_finder``
     - 8
     - 14,201
     - 2,506
     - 672
     - 254,618
   * - \ \ ``bht_stub_store``
     - 8
     - 23
     - 0
     - SRAM
     - 189
   * - ``bht_estimator``
     - 4
     - 106,226
     - 10,917
     -
     - 1,564,341
   * - \ \ ``bht_estimator_control``
     - 4
     - 5,453
     - 2,635
     -
     - 177,394
   * - \ \ ``bht_estimator_select``
     - 4
     - 53,557
     - 4,593
     -
     - 742,124
   * - \ \ ``bht_estimator_regress``
     - 4
     - 36,487
     - 2,724
     -
     - 493,891
   * - \ \ ``bht_estimator_grade``
     - 4
     - 10,729
     - 965
     -
     - 150,932
   * - ``bht_merger``
     - 1
     - 267,580
     - 56,949
     - 54,272
     - 5,386,666
   * - \ \ ``bht_merge_intake``
     - 1
     - 52,146
     - 17,284
     -
     - 1,449,950
   * - \ \ ``bht_dup_remover``
     - 1
     - 126,637
     - 21,529
     - 20,480
     - 2,113,798
   * - \ \ ``bht_merge_rank``
     - 1
     - 1,985
     - 452
     -
     - 38,639
   * - \ \ ``bht_merge_output``
     - 1
     - 86,812
     - 17,684
     -
     - 1,784,279
   * - ``bht_vertex``
     - 1
     - 70,272
     - 5,123
     - 5,350
     - 921,939
   * - \ \ ``bht_event_seq``
     - 1
     - 42
     - 8
     -
     - 753
   * - ``bht_egress``
     - 1
     - 6,482
     - 418
     -
     - 98,449
   * - ``bht_regfile``
     - 1
     - 24,939
     - 5,342
     - 3,170
     - 480,891
   * - \ \ ``bht_ecc_encode``
     - 1
     - 181
     - 0
     -
     - 2,627
   * - \ \ ``bht_regfile_counters``
     - 1
     - 10,778
     - 1,901
     -
     - 179,661
   * - \ \ ``bht_tmr_reg``
     - 8
     - 1,204
     - 359
     -
     - 27,002
   * - all copies
     -
     - 3,050,712
     - 568,460
     -
     - 56,836,624

Storage counts the elastic buffers of the link receivers (six words of 68
bits), the configuration slots (2,728 bits) and descriptor slots (497 bits)
of the schedule, 108 entries of 64 bits per intake FIFO, the two accumulator
banks, the candidate-stub buffer with its stub identities and the candidate
bins of both parities, the two peak lists, the merger and register file
storage of the back-end document, with the duplicate remover's beaten-by
matrix of 10,112 flops, and the vertex storage of the vertex document. The
flops above storage are pipeline registers. The largest of them are in the
sectors and the estimators. A sector holds 8,167 flops above storage, in its
four bin functions, the associator pipeline and the three row copies of the
peak finder. A bin function registers four column bases and P, 3P, 5P and 7P
after its third stage, and every column forms its own offset from them by
wiring, so no bin function holds a register of 32 column offsets. An
estimator pipeline holds 10,917 flops, 4,593 of them in the select stage,
which carries the three lines of the first estimate. The schedule keeps one
configuration and one descriptor per slot and a single phase counter, and
most of its other flops are the copies of the fields that each unit reads at its
start pulse.

The intake FIFO is nine interleaved banks of twelve rows with head and tail
pointers, so that each entry has a single write source and the read ports
select a row and a bank. The two oldest entries of each FIFO are held in head
registers, so that the pop decision and the registered pop ports start from
flops.

.. list-table:: Worst slack at the slow corner, build 1-1, ``make synth`` of ``730e7a6``
   :header-rows: 1

   * - Unit
     - Setup (ns)
     - Recovery (ns)
     - Removal (ns)
     - ``rst_ni`` to APB (ns)
   * - ``bht_reset_sync``
     - 2.166
     - none
     - none
     -
   * - ``bht_ingress``
     - 1.537
     - 6.551
     - 0.580
     -
   * - ``bht_schedule``
     - 2.274
     - 6.706
     - 0.438
     -
   * - ``bht_geom``
     - 2.425
     - 6.825
     - 0.468
     -
   * - ``bht_distributor``
     - 2.448
     - 6.509
     - 0.618
     -
   * - ``bht_sector``
     - 2.448
     - 6.335
     - 0.782
     -
   * - ``bht_estimator``
     - 2.401
     - 6.556
     - 0.586
     -
   * - ``bht_merger``
     - 2.392
     - 6.301
     - 0.812
     -
   * - ``bht_vertex``
     - 2.447
     - 6.732
     - 0.423
     -
   * - ``bht_egress``
     - 2.424
     - 6.666
     - 0.473
     -
   * - ``bht_regfile``
     - 1.735
     - 6.402
     - 0.723
     - 1.735

The timing table comes from the same run of ``make -j1 synth`` of the present
RTL. Every unit meets setup at 80 MHz, and every unit but the synchronizer has
positive recovery and removal slack at the clears that its ``rst_ni`` reaches.
The synchronizer's ``rst_ni`` is the block's own pin, a false path, and only
the register file has APB outputs. The register file's worst setup path runs
from ``rst_ni`` to the APB outputs, with 1.735 ns to spare.

A unit output counts as registered when its worst path starts at a flop or
macro and passes at most one buffer or inverter. An output without a timing
path is a constant and is counted apart. In the ingress these are bits of the
lanes' link numbers that are 0 for both links of their pair, in the estimator
the upper bits of its sector number, which ``PipeIndex`` fixes, in the
schedule the configuration fields that a unit does not read, which read as
zero, and in the merger bits of its track outputs that tie cells drive. The
outputs of three-copy registers, such as the register file's held table
access and ``SCRUB`` and the ingress's period start, flush and lock state,
leave through the majority gate of their copies. Every other output of every
unit of build 1-1 leaves a flop, and no output of a unit comes from one of its
inputs, so every path between two units is timed in the runs of the units on
either side of the boundary.

The parts of the ingress, the distributor and the merger, which the layout
takes on their own, do have outputs that come from their inputs. The link
aligner closes the receivers' header window with the timer's flush in the
flush cycle itself (18 bits, one gate). The acceptance stage forms
the FIFO write ports from the lanes' flops (4,848 bits, 4.738 ns through the
part), and a few bits pass through the pop stage (17), the distributor's
intake (1), the merger's intake (11) and its ranking (7). These paths are timed
across the parts in the run of the parent unit above, not in a layout run of
one part.

In the builds without the estimator the track line's read address also
leaves flops. ``make synth-unit UNIT=bht_track_line SYNTH_BUILD=0-1`` gives
3,638 cells and 926 flops per copy, 2.401 ns of setup slack, and 138 of its
143 output bits from flops, the other five being constants.

The duplicate remover, which the layout takes on its own, registers its
outcome, so all 385 of its output bits leave flops. ``make synth-unit
UNIT=bht_dup_remover`` gives 126,337 cells, 21,529 flops, 2.447 ns of setup
slack and 7.739 ns from register to register.

Not covered
~~~~~~~~~~~

Placement, the clock tree, routed wires and the fast corner are not covered
by ``make synth``. Hold is reported but does not fail the target, because the
clocks are ideal and the SRAM macros need 1.0 ns of hold at the slow corner.
The layout flow checks all of these. The recovery and removal checks of the
synchronized reset are timed here against the library's wire load, and the
report fails when a unit with a ``rst_ni`` input other than the synchronizer
has none of them, when the register file has no path from ``rst_ni`` to its
APB outputs, or when any of these slacks is negative.

Layout
------

``make pnr`` takes single units through the stock OpenROAD flow on the IHP
SG13G2 platform. Every run reads the same flow configuration
(``syn/pnr/config.mk``) and the same constraints (``syn/pnr/unit.sdc``, which
applies ``syn/bht.sdc``), and is timed at the slow and fast corners with a
hold repair margin of 0.2 ns. ``PNR_UNITS`` names the units and
``PNR_REDUCED`` those that are read at the reduced size of
``rtl/bht_reduced.f``. Each unit runs in ``$(BUILD)/pnr/<unit>``, with its
log in ``flow.log`` there, on ``PNR_CORES`` threads, and ``make pnr-<unit>``
runs one unit alone. The flow takes from a few minutes to about four hours
per unit, so it runs outside ``make ci``.

Units
~~~~~

The block is far past 40,000 cells, so it is laid out unit by unit. A unit of
up to about 40,000 cells runs at full size. A unit past that is split into the
modules that it instantiates, and each part runs at full size where it stays
below about 40,000 cells, or else at the reduced size, where its size
parameters make it smaller. The link receiver, the link aligner and the event
timer are the parts of the ingress. The stub store, the accumulator, the peak
finder and the associator are the parts of the sector, the intake FIFO is a
part of the distributor with its intake, lanes, acceptance and pop stage, the
merger's parts are its intake, duplicate remover, ranking and output buffer,
and the track estimator's parts are its control, the line ends, the line (one
per line), the choice of line, the regression's two parts and the back end. A
part is read with the parameters that its parent gives it, where they differ
from its defaults (``PNR_PARAMS_<unit>`` in ``syn/pnr/config.mk``). The
schedule takes an ``EstimatorEnable`` of 1 and the intake FIFO an entry width
of 64 bits.

The table gives every unit and part of the default build with the size at
which ``make pnr`` reads it and its floorplan (see Flow configuration).

.. list-table:: Units and parts of the default build, ``make pnr``
   :header-rows: 1

   * - Unit or part
     - Size
     - Floorplan
   * - ``bht_link_rx``
     - full
     - 40 percent utilization
   * - ``bht_event_timer``
     - full
     - 40 percent utilization
   * - ``bht_link_align``
     - full
     - 30 percent utilization
   * - ``bht_egress``
     - full
     - 40 percent utilization
   * - ``bht_regfile``
     - full
     - 40 percent utilization
   * - ``bht_geom``
     - full
     - die of 920 x 420 um set by its two macros
   * - ``bht_schedule``
     - full
     - die of 1,060 um square, sized for its pins
   * - ``bht_dist_intake``
     - full
     - 40 percent utilization
   * - ``bht_dist_lane``, one of nine
     - full
     - 40 percent utilization
   * - ``bht_dist_accept``
     - full
     - die of 1,400 um square, sized for its pins
   * - ``bht_dist_pop``
     - full
     - die of 560 um square, sized for its pins
   * - ``bht_sector_fifo``
     - reduced
     - 30 percent utilization
   * - ``bht_stub_store``
     - full
     - die of 800 x 800 um with four macros placed by
       ``syn/pnr/stub_store_macros.tcl``
   * - ``bht_accumulator``
     - reduced
     - 40 percent utilization
   * - ``bht_peak_finder``
     - full
     - 30 percent utilization
   * - ``bht_associator``
     - reduced
     - 30 percent utilization
   * - ``bht_estimator_control``
     - full
     - 40 percent utilization
   * - ``bht_estimator_ends``
     - full
     - 40 percent utilization
   * - ``bht_estimator_line``, one of three
     - full
     - 40 percent utilization
   * - ``bht_estimator_choice``
     - full
     - 40 percent utilization
   * - ``bht_estimator_numerator``
     - full
     - 40 percent utilization
   * - ``bht_estimator_solve``
     - full
     - 40 percent utilization
   * - ``bht_estimator_grade``
     - full
     - 40 percent utilization
   * - ``bht_estimator_select``
     -
     - not in ``PNR_UNITS``, instances and wires only, covered by its parts
   * - ``bht_estimator_regress``
     -
     - not in ``PNR_UNITS``, instances and wires only, covered by its parts
   * - ``bht_estimator``
     -
     - not in ``PNR_UNITS``, instances and wires only, covered by its parts
   * - ``bht_merge_intake``
     - reduced
     - 40 percent utilization
   * - ``bht_dup_remover``
     - reduced
     - 30 percent utilization
   * - ``bht_merge_rank``
     - full
     - 40 percent utilization
   * - ``bht_merge_output``
     - reduced
     - 30 percent utilization
   * - ``bht_vertex``
     - reduced
     - 30 percent utilization
   * - ``bht_reset_sync``
     -
     - not in ``PNR_UNITS``, three chains of two flops

The track estimator is laid out by its parts. Its own logic (read sequencer,
control pipeline, carried fields and the back end from the saturation to the
grade) is in ``bht_estimator_control`` and ``bht_estimator_grade``. The
selection stage is past 40,000 cells, so it is split along its pipeline
registers into the line ends, one module per line with its gain products,
distances and costs, and the choice of line. The regression is split at its
numerator registers into the numerator part (stages 7 to 13) and the solve
part (stages 14 to 16), because detailed routing of the whole regression does
not finish within two hours. ``bht_estimator``, ``bht_estimator_select`` and
``bht_estimator_regress`` hold only instances and wires. Every part has fewer
than 40,000 cells at full size, so none is read at the reduced size.

Flow configuration
~~~~~~~~~~~~~~~~~~

The core is sized for 40 percent utilization and placed at a density of 0.6.
The intake FIFO, the merger's output buffer and the vertex histogrammer are
mostly flops with wide multiplexers behind them and do not route at 40
percent, so they take a core sized for 30 percent utilization, and so do the
associator and the duplicate remover, which are of the same kind. The peak
finder takes 30 percent too, because at 40 percent its global routing
overflows in a band across the core, and so does the link aligner, whose
detailed routing kept about 50 violations through its last passes at 40
percent. The utilization is taken against the
area of the flow's synthesized netlist, which includes the buffers of the
flow's ABC script. Global placement removes them, so a unit with many of them
sits well below its target utilization.

The distributor's acceptance and pop stages and the schedule have more port
bits (5,796, 2,127 and 4,331) than a core at 40 percent utilization has pin
positions two tracks apart on its edge, and pins one track apart crowd the
edge beyond what the global router can take. Their dies are therefore sized
for their pins instead, at about 1.1 pins per um of die edge (1,400, 560 and
1,060 um square), hence the acceptance stage's low utilization.

The fill cells are ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only, because the
decap cells break rule M1.b of the kit's DRC deck. The flow finds no numeric
clock period in the constraints, so the configuration gives the mapping period
(12.5 ns) from ``syn/bht.sdc``.

Every unit without SRAM macros skips the platform's global routing script
(``FASTROUTE_TCL`` is empty) and takes the flow's usual derating of 0.5 on
every routing layer (``ROUTING_LAYER_ADJUSTMENT``). The platform script
derates Metal2 to Metal5 by 5 percent only. Over a dense array of flops the
pins then take much of Metal2, and the global router finds room there that
the detailed router does not, which leaves Metal2 spacing violations and
shorts that detailed routing does not clear. The geometry unit and the stub
store keep the platform script.

After clock tree synthesis ``syn/pnr/cts_repair.tcl`` sets the port timing
(see Constraints) and then repairs setup and hold itself
(``SKIP_CTS_REPAIR_TIMING``). It reads the constraints from ``PNR_SDC``,
because the flow erases ``SDC_FILE`` from the environment of every stage but
synthesis. The stock repair stops once it has added buffers for a fifth of the
instances, and a small unit with wide inputs needs more hold buffers than
that, so this repair runs without the limit.

A unit with SRAM macros reads the macros' LEF, GDS and Liberty views at the
slow, typical and fast corners, which ``syn/sram.mk`` names in the PDK. The
geometry unit has one 256 x 64 single-port macro of 784 x 119 um and, for the
check bits, one 256 x 8 macro 237 um wide, which set a fixed floorplan of
920 x 420 um with the core 20 um inside the die. The stock macro placer
places each macro with a 10 um halo. The power grid
(``syn/pnr/pdn.tcl``) adds to the platform grid a grid over each macro.
Metal5 stripes, 2.0 um wide at an 8.0 um pitch, cross the Metal4 supply pins
of the macro and meet the TopMetal1 stripes of the core grid. ``VDD!`` and
``VDDARRAY!`` are joined to ``VDD`` and ``VSS!`` to ``VSS``.

The stub store has four 256 x 32 two-port macros of 703 x 137 um, two per
lane memory. The stock macro placer finds no solution for them in a core of
760 x 680 um, so ``syn/pnr/stub_store_macros.tcl`` places them in a die of
800 x 800 um. They are stacked in two pairs, and the two macros of a pair
face each other with their pin edges across a 60 um channel, where the
standard cells are placed. At the reduced size a stub store lane holds
64 x 59 bits, under the 4,096-bit limit, so the sector has no macro there,
and the stub store is laid out at full size.

Constraints
~~~~~~~~~~~

A layout run applies the constraints of ``syn/bht.sdc`` with these changes
for a unit on its own, all in ``syn/pnr/unit.sdc`` and
``syn/pnr/cts_repair.tcl``:

* The port delays are given against the clock arrival at one register clock
  pin of the unit. The flops beyond a port sit on the same balanced clock
  tree at the top, so a port timed against the ideal clock would lose the
  insertion delay on outputs and gain it as hold margin on inputs. Until
  clock tree synthesis the ports are timed against the ideal clock. After it,
  ``syn/pnr/cts_repair.tcl`` takes the register clock pin that the clock
  reaches first at the slow corner, names it in ``port_reference`` and reads
  the constraints again, so that every port delay carries ``-reference_pin``
  with that pin. Each corner then uses its own clock arrival at the pin, for
  setup and for hold. The pin's name and the clock latencies are printed in
  the clock tree log (``4_1_cts.log``), and the constraints written with the
  final layout (``6_final.sdc``) hold the port delays in this form only.
* A path from a unit input straight to a unit output is not timed, as in the
  synthesis timing, because it continues in the units on either side and is
  added up across them there.
* The aligner's drop outputs to the link receivers lie inside the ingress,
  which the synthesis times as one unit. They pass the event-ID compare, and
  a receiver only gates its write pointer and pop with them, so their
  boundary lies at 5.0 ns instead of 3.0 ns.
* The stub store's read data leave its macros unregistered, and the
  associator registers them after one lookup of the link status. Their
  boundary lies at 7.0 ns, after the macros' access time of about 5.4 ns at
  the slow corner.

The pop inputs of the stub store, the accumulator and the peak finder come
from flops of the distributor and take the 3.0 ns boundary of any unit input.

Report
~~~~~~

``make pnr-report``, which ``make pnr`` calls at its end, runs
``syn/pnr/report.tcl`` in OpenROAD on each unit of ``PNR_UNITS``. It reads
the flow's metrics, the final database, its constraints and parasitics, and
prints one row per unit: cells, area, utilization, the worst setup and hold
slack at each corner, the worst recovery and removal slack at each corner,
the router's DRC count, the unrouted nets, the number of macros and the
size. The delays of the synchronized reset carry the same reference pin as
those of the other ports, so the flow buffers, repairs and times the reset
tree inside the unit like the fan-out of any input. A signal net with two or
more pins and no wire counts as unrouted. Every supply pin of a macro must be connected, and the
power grid of ``VDD`` and ``VSS`` must reach every instance. The target fails
when a file, metric or figure is missing or not a number, a slack is
negative, or a DRC violation or an unrouted net is left. It also fails when
a corner has no recovery or removal check, so a unit whose reset is left
untimed cannot pass. A unit whose flops all have their clear tied off reports
none and passes. A unit without a finished run has no metrics, so it fails
the target.

Cells and area count the standard cells of the final layout without fill, so
they include the clock tree and the buffers of the timing repair. The stub
store's utilization counts its macros.

Results
~~~~~~~

The figures of the layouts, as ``make pnr-report`` prints them, are in the
README's table Layouts with the timed reset.

Memories
--------

Arrays of more than 4,096 bits are SRAM macros of the IHP SG13G2 kit, reached
through ``bht_ram_1p`` and ``bht_ram_1r1w``. The geometry tables use the
256 x 64 single-port macro for the entries and the 256 x 8 one beside it for
the check bits, and each stub store lane two 256 x 32 two-port
macros side by side. Everything else is in flops. The accumulators hold
163,840 bits and the candidate-stub buffers 134,432.
