Stub association and track line
===============================

Each sector has one stub associator (``bht_associator``), placed inside
``bht_sector``. It reads the event's stub store slot two stubs per cycle,
computes each stub's bins with ``bht_bin_rows``, the same function that the
accumulator votes with, and compares every stub with all 16 candidates of the
sector in parallel. For each candidate and layer it keeps the first two member
stubs in intake order in a double-buffered candidate-stub buffer, together with
the candidate's bin and the sector's truncation and overflow flags. In the build
without the estimator, four track lines (``bht_track_line``) read the buffers
and turn each candidate into a track. Pipe q serves sectors 2q and 2q + 1.

Times below are cycles after the period start T0 of the event. S is the
associator start ``T0 + OfsAssoc`` and T the track start ``T0 + OfsTrack``,
which is ``S + Period + LatAssoc``, so T = S + 44 in the default build.

Associator
----------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``sched_assoc_i``
     - in
     - start pulse at S and the event's store slot index
   * - ``sched_assoc_cfg_i``
     - in
     - configuration. Only ``k_field`` is used, sampled at S.
   * - ``sched_assoc_desc_i``
     - in
     - event record. Only the link statuses are used, sampled at S.
   * - ``peak_assoc_list_i``, ``peak_assoc_flags_i``
     - in
     - peak lists and flags of both parities. The list of parity
       ``index[0]`` is copied at S.
   * - ``assoc_store_rd_en_o``, ``assoc_store_rd_addr_o``
     - out
     - store read, address ``index * 36 + i`` at S + i for i = 0 to 35
   * - ``store_assoc_rd_data_i``
     - in
     - both lane memories, the cycle after the address
   * - ``line_sector_rd_parity_i``, ``line_sector_rd_cand_i``
     - in
     - buffer read address
   * - ``sector_line_rd_data_o``
     - out
     - candidate read at cycle t, registered, valid at t + 1
   * - ``sector_merge_flags_o``
     - out
     - flags of the event held in each buffer parity

The module parameters are ``Cols`` (columns passed to ``bht_bin_rows``) and
``SlotDepth`` (store reads per event, 36).

Pipeline
~~~~~~~~

The store read for stub pair i is issued at S + i. The start cycle itself
drives the first address, so the sequencer needs no lead time.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - S + i
     - store address
   * - S + i + 1
     - store data. The stub's valid bit is cleared when its link status is
       not good or the link number is out of range, and the stub is
       registered.
   * - S + i + 2 to S + i + 5
     - ``bht_bin_rows`` (``LatBin`` = 4), with the event's ``k_field``
   * - S + i + 6
     - each candidate's column selects one bin per lane. The stub is a member
       when the bin is valid and its row equals the candidate's row.
       Matches and residuals are registered.
   * - S + i + 7
     - slot assignment and buffer write

Slot assignment keeps a two-bit count of kept stubs for every candidate and
layer. The count is taken as zero for the first pair of an event. A lane 0
member takes the next free slot, then a lane 1 member takes the slot after
it, so lane 0 comes first within a cycle as in intake order. A member that
finds both slots full is dropped. The link status, the field constant, the
candidates and the flags are held per parity from S, because the tail of one
event overlaps the start of the next.

Candidate-stub buffer
~~~~~~~~~~~~~~~~~~~~~

The buffer is held in flops, one copy per event parity:

.. list-table::
   :header-rows: 1

   * - Content
     - Size per parity
     - Written
   * - stub slots (valid, residual, z, stub identity)
     - 16 x 7 x 2 x 36 bits
     - from S + 7 to S + 42
   * - candidate bins
     - 16 x 21 bits
     - at S + 42
   * - truncation and overflow flags
     - 2 bits
     - at S + 42

The first write of an event, at S + 7, also clears every stub valid bit of the
parity. A stub slot whose valid bit is 0 reads as all zero. The bins and the
flags are copied from the per-parity working copy only at the end of the
association, so they change in one cycle and the previous event of the parity
stays readable for as long as possible.

Timing margins
~~~~~~~~~~~~~~

Events of one parity start two periods apart. The table gives the margins for
event N, which uses parity p, against event N + 2, the next user of p. A read
is given in the cycle in which its address or sample is presented, and the
figures in parentheses are those of the full size.

.. list-table::
   :header-rows: 1

   * - Item
     - Event N readable
     - Event N + 2 overwrites from
     - Last read of event N
   * - stub slots
     - T - 1 (S + 43)
     - T + Period (T + 36)
     - candidate read at T + 2 ``NumCands`` (T + 32)
   * - candidate bins
     - T - 1
     - T + 2 Period - 1 (T + 71)
     - candidate read at T + 2 ``NumCands`` (T + 32)
   * - flags
     - T - 1
     - T + 2 Period - 1 (T + 71)
     - merger sample at T + ``LatEstimator`` (T + 25), or T + ``LatLine``
       (T + 8) without the estimator

The track line and the estimator take each candidate with one read at
T + 2i + j + 1 and carry its bin down their own pipelines, so a reader must
not read the stub slots or the bins again after T + 2 ``NumCands``. The merger
copies the flags of the event's parity at its intake start and ranks from that
copy. The bins and flags written at T - 2 must therefore stay for at least the
larger of 2 ``NumCands`` + 2 and ``LatEstimator`` + 2 cycles, and they stay
for 2 Period. That is 34 of 72 cycles at the full size and
``LatEstimator`` + 2 of 32 at the reduced size of ``rtl/bht_reduced.f``, where
the flag sample is the last read. ``bht_top`` stops the elaboration when
``LatEstimator`` + 2 reaches 2 Period, and its scan check keeps
2 ``NumCands`` + 4 within one period.

Track line
----------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``sched_track_i``
     - in
     - start pulse at T and the event's index
   * - ``sched_track_cfg_i``
     - in
     - configuration. ``min_layers`` and ``phi_origin`` are sampled at T.
   * - ``line_sector_rd_parity_o``, ``line_sector_rd_cand_o``
     - out
     - buffer read addresses of sectors 2q and 2q + 1
   * - ``sector_line_rd_data_i``
     - in
     - candidates, the cycle after the address
   * - ``line_merge_track_o``
     - out
     - one track slot per cycle
   * - ``line_reg_reject_o``
     - out
     - one pulse per rejected valid candidate

The module parameters are ``PipeIndex`` and ``Cands`` (candidates per sector,
16).

Schedule
~~~~~~~~

Candidate i of sector 2q + j is read at T + 2i + j + 1 and its slot leaves at
T + ``LatLine`` + 2i + j, with ``LatLine`` = 8, for i = 0 to 15 and j = 0, 1.
The read sequencer steps at T + 2i + j, and the read address and parity leave
from registers one cycle later. Every output of the track line that is not a
constant comes from a flop. Both sectors are given the same candidate number
in every cycle, and only the sector whose turn it is uses the data. Every slot
carries the sector and the candidate number. ``track.valid`` is set only for a
valid candidate whose association mask is not empty and has at least
``min_layers`` layers, and it is 0 in every cycle outside the 32 slots.
``line_reg_reject_o`` is asserted in the slot of every other valid candidate.

Arithmetic
~~~~~~~~~~

The pipeline computes the track parameters without the estimator, as the
interface specification defines them. Each stage holds at most one multiply or
one wide add.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - data
     - association mask, innermost layer i and outermost layer j, z of the
       first kept stub of each
   * - 1
     - layer count and reject decision, q/pt, phi0, ``z_j - z_i`` and
       ``RECIP[i][j]`` (``bht_pkg::LayerPairRecip``)
   * - 2
     - slope product ``(z_j - z_i) * RECIP[i][j]``
   * - 3
     - ``tanl = sat_12(product >>> 11)``, or 0 when i = j
   * - 4
     - lever product ``R_i * tanl`` (``bht_pkg::LayerRadius``)
   * - 5
     - ``z0 = sat_11(z_i - (lever >>> 9))``, output register

phi0 is the signed 16-bit value before wrapping. It runs from -3968 (row 0,
origin 0) to 20351 (row 31, origin 16383). A candidate with an empty
association mask is rejected even with ``min_layers`` = 0, because it has no
stub to give z.

Verification
------------

Both units have testbenches of their own (``dv/unit/associator`` and
``dv/unit/track_line``). Expected values come from small models written from
the interface specification. The associator testbench reads every candidate
of every event through the read port and checks the flags in every cycle from
T - 1 until the next event of the parity replaces them. Directed cases cover
a noise stub on the layer and bin of a true stub, a third member of one layer,
both lanes on one layer in one cycle, every link status, one stub on all 16
candidates, back-to-back events of both parities, the overflow flag and a
flush during association.
The track line testbench covers the single-layer case, the ``min_layers``
reject, saturation of ``tanl`` and ``z0`` at both ends, phi0 at the array edges
and an empty mask.

The bound checkers assert that the store reads follow the schedule, that a
parity's stub slots are not written while its candidates are read, that the
next event of a parity writes no earlier than S + ``LatAssoc`` - 1, that bins
and flags are held through the last candidate read and the merger's flag
sample, that the read port is registered, and that the track line reads and
emits at its fixed offsets with its control outputs known from reset.
