Sector pipeline
===============

Each of the eight sectors (``bht_sector``) contains a stub store, a Hough
accumulator, a peak finder and a stub associator. The distributor pops up to
two stubs per cycle into the sector during the 36-cycle fill window of an
event. The same pops are written into the stub store and voted into the
accumulator. One period later the accumulator bank of the event is scanned
and cleared while the peak finder builds the candidate list, and one period
after that the associator reads the list and the stored stubs.

All offsets below are counted from the event's period start T0 and use the
schedule constants of ``bht_pkg`` (``OfsFill`` = 53, ``OfsScan`` = 95,
``OfsPeakDone`` = 135, ``OfsAssoc`` = 137 in the default build). Event n has
the schedule index n mod 4, and its parity is bit 0 of that index.

.. list-table:: Units
   :header-rows: 1

   * - Module
     - Contents
   * - ``bht_bin_rows``
     - column-bin function, shared by the vote and the association
   * - ``bht_accumulator``
     - two lane bin functions, two banks of 32 x 32 bins in flops, scan and clear
   * - ``bht_peak_finder``
     - three-row window, local-maximum rule, candidate lists by parity, flags
   * - ``bht_stub_store``
     - two lane memories of four event slots
   * - ``bht_associator``
     - association of stored stubs to the candidates

Ports
-----

.. list-table:: Ports of ``bht_sector``, besides ``clk_i``, ``rst_ni`` and ``flush_i``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``dist_sector_pop_valid_i``, ``dist_sector_pop_index_i``,
       ``dist_sector_pop_addr_i``
     - in
     - fill window cycle w of the distributor's pop ports and the window's
       event index, whose bit 0 selects the bank
   * - ``dist_sector_pop_stub_i``
     - in
     - up to two copies in local coordinates, stored and voted in the same
       cycle
   * - ``dist_sector_truncated_i``
     - in
     - truncation flag of the window's event
   * - ``sched_fill_i``, ``sched_fill_cfg_i``
     - in
     - fill start and configuration. The pulse is not used, because the pops
       imply it, and only ``k_field`` is used, by the vote.
   * - ``sched_scan_i``, ``sched_scan_cfg_i``
     - in
     - scan start with the event index. Only ``peak_threshold`` is used.
   * - ``sched_assoc_i``, ``sched_assoc_cfg_i``, ``sched_assoc_desc_i``
     - in
     - association start, configuration and event record (see Stub
       association and track line)
   * - ``line_sector_rd_parity_i``, ``line_sector_rd_cand_i``
     - in
     - candidate-stub buffer read address
   * - ``sector_line_rd_data_o``
     - out
     - the candidate addressed in the previous cycle
   * - ``sector_merge_flags_o``
     - out
     - truncation and overflow flags of the event held in each buffer parity
   * - ``sector_reg_overflow_o``
     - out
     - overflow pulse of the peak finder (``peak_reg_overflow_o``)

Bin function
------------

``bht_bin_rows`` computes the row, row valid bit and residual of one stub in
every column, with a fixed latency of ``LatBin`` = 4 cycles. A stub presented
in cycle t gives its column bins in cycle t + 4. Every stage holds at most
one multiply or one wide add.

.. list-table:: Bin function stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - ``P = (K * r) >> 12``, the only multiply, and the column range mask
       ``col_lo <= c <= col_hi``
   * - 2
     - P, 3P, 5P and 7P, each one add of shifted copies of P, and
       ``16 f + 32 P``
   * - 3
     - four bases ``16 f + (31 - 2 m) P`` for ``m = c mod 4``, each
       ``16 f + 32 P`` minus P, 3P, 5P or 7P
   * - 4
     - ``phi0(c) = 16 f + (31 - 2c) P``, the base of ``c mod 4`` minus
       ``8 (c div 4) P``, then row, row valid bit and residual

Only the four bases and P, 3P, 5P and 7P are registered after stage 3, and
every column forms its own ``8 (c div 4) P`` by wiring. This keeps the copies
of the bin function small, because a per-column offset register would hold 32
values of 22 bits.

The row is ``(phi0 >>> 12) + 16``, valid when bits 22 to 16 of phi0 all equal
bit 16. The residual is bit 11 of phi0 inverted above bits 10 to 0. The bin of
a column is valid when the stub is valid, the column lies in its range and the
row is valid. The column count must be a power of two up to 32 and the row
count a power of two.

Vote
----

A stub popped in cycle t updates its bins at the rising edge that ends cycle
t + ``LatVote`` (6). Stages 1 to 4 are the bin function, stage 5 registers the
column hits and rows, and stage 6 splits the hits by bank and is the
read-modify-write stage. Each bank is held as bit planes, with one vector over
the 32 rows for every mask bit and every count bit of every column. A lane's
vote in a column is its row decoded into a one-hot row vector. A vote ORs the
stub's layer bit into the 7-bit mask and adds one to the 3-bit count, which
saturates at 7. The count planes take one bitwise saturating increment per
lane, so a bin hit by both stubs of a cycle takes both votes in the same
update.

The bank is bit 0 of the pop index. The last pop of event n (T0 + 88) lands at
the edge ending T0 + 94, one cycle before the scan of that bank starts, and the
first pop of event n + 2 into the same bank lands at T0 + 131, after the scan
ends at T0 + 126. A bank is therefore never voted and scanned in the same
cycle.

Scan and clear
--------------

``sched_scan_i.start`` arrives at T0 + ``OfsScan`` with the event's index. Row
r of bank ``index[0]`` is read in cycle T0 + ``OfsScan`` + r and cleared at the
end of that cycle. The row is registered and passed to the peak finder in the
next cycle, with its row number and parity.

Reset clears both banks asynchronously. ``flush_i`` clears both banks in one
cycle, stops a scan in progress and drops every vote in the pipeline, so no
vote of an event from before the flush reaches the banks afterwards.

Peak finder
-----------

The peak finder takes the scanned rows and keeps the layer counts (mask
population counts) of three rows. Row r is tested two cycles after it arrives,
when the counts of row r + 1 are registered too. Rows outside the array and
columns outside 0 to 31 count zero. A bin is a peak when its layer count is at
least ``max(1, peak_threshold)``, strictly greater than the counts of (r - 1,
c - 1), (r - 1, c), (r - 1, c + 1) and (r, c + 1), and at least equal to the
other four neighbours. The threshold is taken from ``sched_scan_cfg_i`` at the
scan start.

The peaks of a row are appended to the list in comparator order, columns from
31 down to 0, one row per cycle. A first stage ranks every peak within its row
by a prefix count over the higher columns, and a second stage adds the number
of candidates already in the list and writes each peak into its slot. A row
can hold 16 peaks, which fit in a single update. Peaks beyond the 16th set the
overflow flag of the event.

Row 0 of an event starts a new list in the buffer of its parity, so the list
of event n is written from T0 + 100 and is complete at T0 + 132. It is stable
from T0 + ``OfsPeakDone`` until event n + 2 starts its list at T0 + 172, well
after the associator copies it at T0 + ``OfsAssoc``.

.. list-table:: Peak finder outputs
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``peak_assoc_list_o[p]``
     - 16 candidates of the last event of parity p, valid ones first, each with
       row, column, mask and count of its bin
   * - ``peak_assoc_flags_o[p]``
     - truncation and overflow flags of the same event
   * - ``peak_reg_overflow_o``
     - one-cycle pulse at T0 + 132 for every event with an overflow

The truncation flag is sampled from ``dist_sector_truncated_i`` in the last
cycle of the fill window (pop address 35) and is moved next to the list at the
scan start. Both flags of a parity therefore change together and describe the
event whose list is held.

Tie-break examples
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Plateau (row, column)
     - Peaks in list order
   * - single bin, two bins in a row, a column or a diagonal
     - the first bin in comparator order
   * - square (25,25), (25,26), (26,25), (26,26)
     - (25,26)
   * - staircase (10,4), (10,5), (9,6), (9,7)
     - (9,7)
   * - crossing (10,10), (10,12), (11,11)
     - (10,12), then (10,10)

Stub store
----------

The store has two lane memories (``bht_ram_1r1w``, depth 144, one
``sector_stub_t`` wide). Slot s holds event index s at addresses 36 s to
36 s + 35. Every window cycle writes both popped entries, null entries
included, at address ``36 index + addr``. The associator reads both lanes at
the same address and gets the data in the next cycle.

Four slots are needed because the associator reads event n from T0 + 137 to
T0 + 172, while the fill of event n + 3 already writes from T0 + 161. The write
enable is the pop of the same cycle, so the first write of event n + 3 comes at
3 x 36 + ``OfsFill``. With four slots, the next write to the slot of event n is
event n + 4 at T0 + 197, 25 cycles after the last read.

Checks
------

The bound checkers assert these invariants:

* every bin's mask is the OR of the layers voted into it, and its count is the
  number of votes saturated at 7, against a shadow array
* a bank is never voted at the read-modify-write stage and scanned in the same
  cycle
* a list holds at most 16 candidates, valid ones first, and is full when its
  overflow flag is set
* no row holds two adjacent peaks
* a store slot is never written in a cycle in which it is read

Testbench
---------

``dv/unit/accumulator`` drives the accumulator and the peak finder with popped
stubs and schedule pulses and checks every scanned row and every candidate
list against a model of the bin and peak rules. The directed events cover the
plateau shapes of the table above, two votes of the last window cycle into row
0, saturation with both lanes on one bin, 16 peaks in one row followed by an
overflow, an overflow across rows, the thresholds 0, 5 and 7, and a peak in
row 0 right after an event with a high bin in row 31 (the window must not
carry rows from one event to the next). Random events of tracks and noise
follow back to back, and a flush during a scan and a reset during a fill
window are followed by fresh events.

Area and timing
---------------

One sector was mapped on its own to the IHP SG13G2 cells and timed at 80 MHz
at the slow corner, before placement, with ``make synth-unit UNIT=bht_sector``
(build 1-1). The figures are those of one copy, and the stub store's SRAM
macros are not counted.

.. list-table:: Area of one sector
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Area (um2)
   * - ``bht_sector``
     - 229,181
     - 46,123
     - 4,408,523
   * - ``bht_accumulator``
     - 116,727
     - 22,854
     - 2,060,855
   * - ``bht_associator``
     - 98,228
     - 20,763
     - 2,092,722
   * - ``bht_peak_finder``
     - 14,203
     - 2,506
     - 254,756
   * - ``bht_stub_store``
     - 23
     - 0
     - 189

The worst setup slack is 2.448 ns, from the associator's flag registers to
``sector_merge_flags_o``. The worst slack between two flops is 5.254 ns, and
the pop port reaches the accumulator's bin function with 2.667 ns to spare. Hold is -0.889 ns
before placement, where the stub store's macro inputs meet the macros' hold
time, and is left to the layout flow.
