Back end: duplicate remover, merger, egress and register file
=============================================================

The back end takes the fitted tracks of an event from the four track
pipelines. It removes the copies of a track that more than one sector found,
or that one sector found twice, drops unique tracks that lie outside their
sector's guard band, orders the rest by quality and sends them on the four
output links. The register file beside it holds the configuration, the
counters and the access path to the geometry tables. The units follow the
schedule pulses of ``bht_schedule`` and never wait on data. Their behaviour at
the ports is defined in the Bodmin-HT interface specification (sections
Ownership and duplicates, Ranking, Output links and Registers).

Merger
------

``bht_merger`` works on two events at once. During the intake period of event
N it fills the track buffer of parity N mod 2, and during the same cycles it
ranks event N - 1 from the other buffer into the output buffer of parity
(N - 1) mod 2. The egress reads event N - 2 from the remaining output buffer.
Which tracks leave is decided by the duplicate remover ``bht_dup_remover``, an
instance inside the merger, between the end of the intake and the rank start.

.. list-table:: Merger ports, besides ``clk_i``, ``rst_ni`` and ``flush_i``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``sched_merge_i``
     - in
     - ``sched_t``
     - intake start and event index
   * - ``sched_merge_cfg_i``
     - in
     - ``cfg_t``
     - configuration of the event, held through the intake
   * - ``sched_rank_i``
     - in
     - ``sched_t``
     - rank start, 36 cycles after the intake start
   * - ``line_merge_track_i``
     - in
     - 4 x ``track_lane_t``
     - one track per pipe and intake cycle, valid when fitted
   * - ``sector_merge_flags_i``
     - in
     - 8 x 2 x ``sector_flags_t``
     - truncation and overflow flags per sector and parity
   * - ``egress_merge_rd_parity_i``, ``egress_merge_rd_slot_i``
     - in
     - 1, 5
     - output buffer slot read by the egress
   * - ``merge_egress_track_o``
     - out
     - 4 x ``track_lane_t``
     - the slot read in the previous cycle, one track per link
   * - ``merge_egress_summary_o``
     - out
     - 2 x ``merge_summary_t``
     - track counts and sector flags per parity
   * - ``merge_vertex_track_o``
     - out
     - 4 x ``vertex_track_t``
     - kept tracks in address order during the ranking
   * - ``merge_reg_owner_drop_o``, ``merge_reg_dup_drop_o``
     - out
     - 3 each
     - ownership drops and duplicate removals in this cycle

The merger instantiates four parts, each a module of its own so that each can
be synthesized and laid out alone. Every register of the sections below lies
in one part, and the parts are joined by wires only, so the cycles are those
of a single module.

.. list-table:: Merger parts
   :header-rows: 1

   * - Module
     - Contents
   * - ``bht_merge_intake``
     - intake sequencer and stage, track buffers, outcome bits, rank bases,
       and the buffer read with the drop counts and the vertex lanes
   * - ``bht_dup_remover``
     - ownership rule and duplicate decision
   * - ``bht_merge_rank``
     - ranking sequencer, sector flags and summary, next-rank counters and the
       rank stage
   * - ``bht_merge_output``
     - output buffers and the egress read port

Intake
~~~~~~

The intake period starts with ``sched_merge_i.start`` and lasts 32 cycles. In
intake cycle 2i + j, pipe q delivers candidate i of sector 2q + j, so the
merger derives the sector and candidate from the cycle. Every fitted track is
written one cycle later to address 16 s + k of the track buffer. Each pipe
writes only its own 32 addresses, so an entry has one write source and needs
no arbitration. The sector flags are sampled at the start pulse from
``sector_merge_flags_i[s][index[0]]``.

The intake and the ranking each count their 32 steps with a ``bht_event_seq``.
The start pulse is step 0 and carries the event parity. The sequencer then
runs one step per cycle until the last step or a flush, and it keeps the
parity of the last event started after the steps end, because the duplicate
decision and the rank bases of the intake come after its last step.

Duplicate remover
~~~~~~~~~~~~~~~~~

The remover holds one intake bank of 128 entries at the track buffer
addresses. It is not double-buffered, because the stub identities are needed
only until the decision, which comes two cycles before the next intake starts.

.. list-table:: Duplicate remover ports, besides ``clk_i``, ``rst_ni`` and ``flush_i``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``sched_dup_cfg_i``
     - in
     - ``cfg_t``
     - phi and eta boundaries and margins
   * - ``merge_dup_clear_i``
     - in
     - 1
     - intake start, clears the bank
   * - ``merge_dup_last_i``
     - in
     - 1
     - last intake step
   * - ``merge_dup_phi_i``, ``merge_dup_cand_i``
     - in
     - 1, 4
     - phi sector and candidate of the arrivals of this step
   * - ``merge_dup_take_i``
     - in
     - 4
     - arrival per pipe
   * - ``line_dup_track_i``
     - in
     - 4 x ``track_lane_t``
     - arriving tracks, of which phi0, tan lambda, mask, quality and stub
       identities are used
   * - ``dup_merge_done_o``
     - out
     - 1
     - decision cycle, three cycles after the last step, from a flop
   * - ``dup_merge_kept_o``, ``dup_merge_owner_drop_o``,
       ``dup_merge_dup_drop_o``
     - out
     - 128 each
     - outcome per entry from flops, valid in the decision cycle and held
       until the next decision

.. list-table:: Intake bank, per entry
   :header-rows: 1

   * - Field
     - Bits
     - Written
   * - present
     - 1
     - set on arrival, cleared by the start pulse
   * - owned, guard
     - 2
     - on arrival
   * - quality
     - 3
     - on arrival
   * - layer mask
     - 7
     - on arrival
   * - layer count
     - 3
     - on arrival
   * - stub identity per layer
     - 7 x 9
     - on arrival
   * - has duplicate, beaten
     - 2
     - set by the comparisons, cleared by the start pulse
   * - beaten by, one bit per compared entry
     - 63 or 95
     - set by the comparisons, cleared by the start pulse

In the arrival cycle the owned and guard flags are evaluated on the input word
with the boundaries and margins of ``sched_merge_cfg_i``, the layers of the
mask are counted, and the entry is written. Phi is compared in 18 and tan lambda in 14 signed bits, so the
moved boundaries never wrap.

One cycle later each of the four arrivals is compared in parallel with every
present entry of its own eta sector and of the eta sectors next to it. Only
the arrival's own entry is left out. The other candidates of its own sector
are compared too, because one track can give two peaks in one sector that are
not adjacent in the Hough array. Because the bank is written in the arrival
cycle, it already holds every earlier step and the other arrivals of the same
step. Every pair is thus compared when its later member arrives. A pair that
arrives in one step always comes from two eta sectors, and it is compared from
both sides with the same result.

Pipes 0 and 3 compare with 64 entries and pipes 1 and 2 with 96, which gives
320 track comparators. Each consists of seven 9-bit identity compares, each
masked by both layer masks, a count of the matches, and a test that the count
is at least ``DupMinShared`` (2) and that twice the count is at least the
smaller of the two stored layer counts. The remover thus holds 2,240 identity
compares with 20,160 XOR bits in all. The comparison within
one sector needs no comparator of its own. Both phi sectors of an eta sector
share one set of comparators, because the phi sector of an arrival is known
only at run time. Leaving out the arrival's own entry takes a 5-bit address
match on each of the 32 entries of its eta sector.

The comparison results are registered and applied in the next cycle. For a
duplicate pair, both entries get their has-duplicate bit, the entry that
loses gets its beaten bit, and the loser's beaten-by bit of the winner is set.
The addresses of a pair always differ, so exactly one of the two beats the
other. The beats test compares the 3-bit qualities, the owned flags and the
7-bit addresses of the pair in parallel. The earlier member is updated from
its column of the result matrix and the arrival from its row, so the bank is
never searched. The compare stage thus holds the identity compares and the
shared-count test, and the update stage the beats test and an OR over at most
96 results.

The beaten-by bits form a matrix with one row per entry and one column per
entry that it is compared with. Bits outside the compared pairs are constant
zero and take no flop. The matrix lets the decision look one step along a
chain of duplicates without a second comparison pass, which would not fit in
the four cycles between the last intake step and the rank start.

The decision is made for all 128 entries at once, in the update cycle of the
last intake step (two cycles after it), and is registered at the end of that
cycle. It is formed from the next state of the bank, that is from the bits as
this last update leaves them, so the registered outcome equals the rule
applied to the bank in the decision cycle, three cycles after the last step.
Every output of the remover thus leaves a flop. An entry that is not beaten is
dominant. An entry is dominated when the AND of its beaten-by row with the
inverted beaten bits is not zero, that is when a dominant duplicate beats it.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Condition
   * - kept
     - present, and not dominated if it has a duplicate, or inside its guard
       band if not
   * - ownership drop
     - present, no duplicate, outside its guard band
   * - duplicate removal
     - present, has a duplicate and is dominated

The outcome bits are written into a double-buffered copy of parity N mod 2,
which the ranking reads. The kept bits are the track buffer's valid bits.

Rank bases
~~~~~~~~~~

``base_q[l]`` counts the kept tracks of quality above l, so it is the first
rank of quality l. In the decision cycle one popcount per sector and quality
level counts the kept tracks of that quality or above among the 16 entries of
the sector. The next cycle sums the eight sectors into the rank bases and the
total, so both are ready at the rank start and ``LatDedup`` is 0.

.. list-table:: Merger pipeline, cycles after the start pulse
   :header-rows: 1

   * - Stage
     - Intake
     - Ranking
   * - track arrives and bank entry written, or buffer read
     - 0 to 31
     - 0 to 31
   * - track buffer written and pairs compared, or rank computed
     - 1 to 32
     - 1 to 32
   * - duplicate bits updated, or output buffer written
     - 2 to 33
     - 2 to 33
   * - decision registered in the remover
     - 33
     -
   * - decision on the remover outputs, outcome bits written, sector
       popcounts
     - 34
     -
   * - rank bases and total
     - 35
     -

Ranking
~~~~~~~

``sched_rank_i.start`` comes 36 cycles after the intake start of the same
event. It loads the rank bases into the next-rank counters, one per quality
level, and writes the event's summary (track count, tracks per link, flags).
The buffer is read four entries per cycle in address order over 32 cycles.
In the next stage each entry takes the next rank of its quality, plus the
number of earlier entries of the same quality in the same cycle, and the
counters advance. The third stage writes the track into the output buffer at
link r mod 4, slot r div 4. The last write ends 34 cycles after the rank start.
The egress starts 38 cycles after the rank start (one period and
``LatVertex``) and reads slot 0 one cycle later, so the output buffer is
complete four cycles before the egress start.

The second stage also drives the drop counts and the vertex lanes. In cycle
1 + a after the rank start, ``merge_reg_owner_drop_o`` and
``merge_reg_dup_drop_o`` carry the ownership drops and duplicate removals
among entries 4a to 4a + 3, and lane l of ``merge_vertex_track_o`` carries
entry 4a + l, valid when it is kept. The drops of an event are therefore
counted in cycles 1 to 32 after its rank start, and both ports are zero
outside that window.

Output buffer and read port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output buffer holds no valid bits. A slot is filled when its rank,
4 slot + link, is below the event's track count in the summary, so the buffer
needs no clearing between events. The read port is registered, and the slot
addressed at cycle t appears on ``merge_egress_track_o`` at t + 1, with the
valid bit, the sector and the candidate set, or as an all-zero lane when the
slot is empty. The summary of parity p is written at the rank start of its
event and holds until the rank start two events later, 72 cycles on. The
egress starts 38 cycles after the rank start and reads the summary for the
trailer 34 cycles after its start, which is the cycle of that next write.
The trailer still reads the old entry, because the write takes effect at the
end of the cycle, but the two are in the same cycle and leave no margin. The
egress checker asserts that the trailer reads the same summary as the header.

Flush
~~~~~

``flush_i`` stops the intake and the ranking in progress and cancels a
pending decision, so the outcome bits and rank bases of a flushed event are
never written. The buffers keep their contents, and the two ranking stages may
still write the output buffer in the two cycles after the flush. Both are
harmless, because no rank start follows for a flushed event, every later
event writes all its outcome bits before its own rank start, and each event
carries its own track count.

Egress
------

``bht_egress`` sends one frame per event on each of the four links. A step
counter runs from the start pulse and selects the word that is loaded into the
output flops. The merger read slot has a counter of its own beside the step,
so that it leaves the unit from a flop. It is 0 after reset, and its value
between frames is not used. The output flops are reset asynchronously and
cleared by ``flush_i`` at the edge that ends the flush cycle, so a frame in
progress is cut and the links are idle from the next cycle.

.. list-table:: Egress ports, besides ``clk_i``, ``rst_ni`` and ``flush_i``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``sched_egress_i``
     - in
     - ``sched_t``
     - frame start and event index, whose bit 0 selects the output buffer and
       the vertex result
   * - ``sched_egress_desc_i``
     - in
     - ``event_desc_t``
     - event ID, resynchronization flag and link statuses of the event
   * - ``sched_egress_table_error_i``
     - in
     - 1
     - a stub of the event was dropped for an uncorrectable table entry,
       valid with ``sched_egress_desc_i``
   * - ``egress_merge_rd_parity_o``, ``egress_merge_rd_slot_o``
     - out
     - 1, 5
     - output buffer slot read, from flops
   * - ``merge_egress_track_i``, ``merge_egress_summary_i``
     - in
     - 4 x ``track_lane_t``, 2 x ``merge_summary_t``
     - slot read in the previous cycle and the summaries of both parities
   * - ``vertex_egress_result_i``
     - in
     - 2 x ``vertex_result_t``
     - vertex results of both parities
   * - ``tx_valid_o``, ``tx_ctrl_o``, ``tx_data_o``
     - out
     - 4, 4, 4 x 64
     - output links

.. list-table:: Frame timing, cycles after ``sched_egress_i.start``
   :header-rows: 1

   * - Cycle
     - Merger read
     - Output links
   * - 1 + i
     - slot i
     -
   * - 2
     -
     - header
   * - 3 + i
     -
     - track slot i
   * - 35
     -
     - trailer
   * - 36, 37
     -
     - idle

The header takes the event ID, the resynchronization flag and the link errors
from ``sched_egress_desc_i`` and the sector flags from the merger summary. The
vertex tag and bin come from ``vertex_egress_result_i`` of the frame's parity,
and every track word carries the vertex flag derived from its z0 (see Vertex
histogrammer, Vertex flag). With ``VertexEnable`` = 0 the result is ignored and
the vertex fields and flags are zero. Each link keeps its own CRC state,
which starts from ``0xFFFFFFFF`` with the header and takes each track word
through ``bht_pkg::crc32_update`` as the word is loaded. The trailer carries the
state after slot 31, and bit 48 of all four trailers carries
``sched_egress_table_error_i``.

Register file
-------------

``bht_regfile`` is an APB4 slave. A register access completes in its first
access cycle. ``PREADY`` and ``PSLVERR`` are decoded from ``PADDR`` in that
cycle. The read multiplexer is selected by a register that is loaded in the
setup phase, in which ``PADDR`` already holds the address of the access, and
this keeps the address decode off the path to ``PRDATA``. The response is
gated by the synchronized reset, so ``PREADY`` is low in reset and an access
in the first cycle out of reset completes normally.

.. list-table:: Register file ports, besides the APB4 slave and the counters
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``align_reg_period_start_i``, ``align_reg_locked_i``
     - in
     - 1 each
     - period start pulse and timer state of the event timer
   * - ``align_reg_desc_valid_i``, ``align_reg_desc_i``
     - in
     - 1, ``event_desc_t``
     - event record, of which only the event ID is kept for ``STATUS``
   * - ``reg_cfg_o``
     - out
     - ``cfg_t``
     - set for an event that starts in this cycle, from flops
   * - ``reg_align_relock_o``
     - out
     - 1
     - re-lock pulse, from a flop
   * - ``reg_geom_lut_o``
     - out
     - ``lut_req_t``
     - table request, from flops, with the write data as a 72-bit code word
   * - ``geom_reg_lut_ack_i``, ``geom_reg_lut_rdata_i``
     - in
     - 9, 9 x 64
     - acknowledge and corrected read data of each pair
   * - ``geom_reg_lut_error_i``
     - in
     - 9
     - uncorrectable held write word (in the acknowledge cycle) or entry
       (with the read data)
   * - ``geom_reg_ecc_i``
     - in
     - 9 x ``geom_ecc_t``
     - write-back, uncorrectable find, table drop and sweep pulses of each
       pair
   * - ``reg_geom_scrub_o``
     - out
     - 1
     - ``SCRUB.ENABLE``, the majority of its copies
   * - ``reset_reg_upset_i``, ``align_reg_upset_i``, ``sched_reg_upset_i``,
       ``geom_reg_upset_i``, ``dist_reg_upset_i``
     - in
     - 1, 1, 1, 9, 1
     - registered disagreement of the copies in each unit

Configuration commit
~~~~~~~~~~~~~~~~~~~~

The staging and active sets are held as ``cfg_t``, each in a ``bht_tmr_reg``.
``reg_cfg_o`` is the set that an event starting in this cycle uses. It is one
more register, loaded in every cycle one cycle ahead from the next values of
the staging set, the active set and the pending flag, so that no path runs
from an input of the register file to ``reg_cfg_o``. Because it is loaded in
every cycle, it is a single copy.

.. list-table::
   :header-rows: 1

   * - Timer
     - ``reg_cfg_o``
     - Commit written at cycle c
   * - locked, commit pending
     - staging set
     - stays pending
   * - locked, no commit pending
     - active set
     - pending from c + 1
   * - unlocked
     - active set
     - active set loaded at the end of c

The copy needs the timer state of the next cycle. A re-lock pulse unlocks the
timer two cycles later, so the copy gives the active set from that cycle on.
A lock cannot be seen ahead, so the first locked cycle still gets the active
set, even with a commit pending. No event starts in that cycle, because the
first period start comes 19 cycles after the lock.

While locked, a period start with a commit pending loads the active set from
the staging set at the end of that cycle and clears the pending flag. A staging
write completing in that cycle is not part of the load. A commit that is still
pending when a re-lock unlocks the timer stays pending and is applied at the
first period start after the next lock. A commit written while unlocked copies
the staging set at once and leaves the pending flag as it is.

The three ``CTRL`` actions are taken in the same cycle. This gives the order
that the interface specification requires when several bits are set, because
the commit sets the pending flag before the re-lock unlocks the timer and the
clear affects only the counters.

``CTRL.RELOCK`` raises ``reg_align_relock_o`` for one cycle after the access.
``CTRL.CLEAR_COUNTERS`` clears every counter at the end of the access cycle,
and increments of that cycle are lost.

Geometry table access
~~~~~~~~~~~~~~~~~~~~~

A low-word write stores the word in the holding register and completes at
once. A high-word write or a read of either half registers a request on
``reg_geom_lut_o`` in the first access cycle. The request's valid bit is held
in one ``bht_tmr_reg`` and its direction, pair and index in another. The write
data, the high word from ``PWDATA`` with the held low word, is encoded by
``bht_ecc_encode`` in that cycle and held as a 72-bit code word in plain flops,
because the table unit corrects it before the write. The request is held
unchanged until ``geom_reg_lut_ack_i`` of its pair. The fields and the code
word are loaded only when a request starts, so while idle they keep the last
request, which has no meaning without the valid bit.

A write completes in the acknowledge cycle, with ``PSLVERR`` when
``geom_reg_lut_error_i`` of the pair reports an uncorrectable held word. A
read completes two cycles after the acknowledge, when the pair's decoder has
corrected the entry, with the addressed half of ``geom_reg_lut_rdata_i`` on
``PRDATA``, or with ``PSLVERR`` and zero data for an uncorrectable entry. A
write therefore waits at least two cycles and a read at least four. The table
unit serves the request in a free cycle and acknowledges it one cycle later,
which gives the table timing of the interface specification.

The holding register, ``SCRUB`` and ``COMMIT_PENDING`` are also held in
``bht_tmr_reg`` copies. The register file ORs the disagreement outputs of its
own copies into one flop, as every other unit does, and counts one corrected
upset in each cycle in which that flop or any unit's upset input is set.

The synchronized reset asserts between clock edges, and a table macro may
write at the next edge. No flop that reaches ``reg_geom_lut_o`` or
``reg_geom_scrub_o``, or that decides when a request starts, when it ends or
what it carries, is therefore cleared asynchronously, and the request seen by
the macro changes only at edges. A write in the free cycle in which a reset
asserts is done whole. The valid bit is then either cleared or kept for one
more edge, and in that case the pair can write the same entry with the same
data again. Every reset lasts at least two edges, so the flops reset at an
edge reach their reset values before the first cycle out of reset.

.. list-table:: Reset of the register file flops
   :header-rows: 1

   * - Flops
     - Reset
   * - request valid bit, the two read decode flops, holding register,
       ``SCRUB``
     - at a clock edge, to zero
   * - request direction, pair and index, write code word, read pair, read
       select, ``reg_cfg_o``
     - none
   * - staging and active sets, ``COMMIT_PENDING``, re-lock pulse and its
       registered copy, upset flop, ``STATUS`` event ID, counters and
       ``TABLE_ERROR``
     - asynchronous

Counters
~~~~~~~~

The counters and ``TABLE_ERROR`` are kept in ``bht_regfile_counters``. Every
counter is 16 bits wide and saturates. It adds its increment in the cycle it
arrives, so a read sees every increment up to the previous cycle.

.. list-table::
   :header-rows: 1

   * - Counter
     - Source
     - Largest increment per cycle
   * - link errors, 18 x 5
     - ``align_reg_count_i.link_error``
     - 1
   * - events, resynchronizations, locks
     - ``align_reg_count_i``
     - 1
   * - truncated copies, per sector
     - ``dist_reg_trunc_i``
     - 9
   * - overflow events, per sector
     - ``sector_reg_overflow_i``
     - 1
   * - bend-filter drops
     - ``geom_reg_bend_drop_i``
     - 9
   * - fit rejects
     - ``line_reg_reject_i``
     - 4
   * - ownership drops
     - ``merge_reg_owner_drop_i``
     - 4
   * - duplicate removals
     - ``merge_reg_dup_drop_i``
     - 4
   * - table corrections, uncorrectable finds, table drops, scrub sweeps
     - ``geom_reg_ecc_i`` (``corrected``, ``uncorrectable``, ``drop``,
       ``sweep``)
     - 9
   * - corrected upsets
     - the upset inputs and the register file's own upset flop
     - 1

``TABLE_ERROR`` is loaded with the pair and index of an uncorrectable find,
the lowest pair when several pairs find one in the same cycle. A clear in the
cycle of a find leaves it zero.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
   * - duplicate remover intake bank
     - 128 x 81 flops
   * - duplicate remover beaten-by matrix
     - 64 x 63 + 64 x 95 = 10,112 flops
   * - duplicate remover comparison stages
     - about 660 flops
   * - duplicate remover outcome
     - 3 x 128 + 1 flops
   * - merger track buffers
     - 2 x 128 x 61 flops
   * - merger outcome bits
     - 2 x 128 x 3 flops
   * - merger output buffers
     - 2 x 128 x 68 flops
   * - register file sets and counters
     - 7 x 454 + 118 x 16 flops
   * - register file table access, holding register and control bits
     - 3 x (14 + 32 + 1 + 1) + 72 flops

Checks and tests
----------------

The bound checkers assert that no two kept tracks share a rank, that ranks
stay below the track count, that tracks arrive only in the intake window with
the sector and candidate of their cycle, the frame timing, null slots and
vertex fields of the output links, the APB response rules, a table response
within the bound of the access rules, and that the active set changes only at
a period start or while unlocked, that the egress reads the same summary for
the trailer as for the header, and that it reads slot i of the merger i + 1
cycles after its start. For the table access they assert that the request
matches the waiting access, is raised once in its first access cycle, stays
unchanged while ``PREADY`` is low until its acknowledge (apart from the code
word, which the pair corrects) and changes its fields only when a request
starts, that a write completes in its acknowledge cycle and a read two cycles
later with the pair's data,
that ``SCRUB`` and the holding register change only on their writes, that the
upset flop follows the copies' disagreement one cycle later, and that an access in the first cycle out of
reset completes (register) or raises its request (table). For ``reg_cfg_o``
they assert that it equals the committed choice at every period start and the
active set while unlocked. For the duplicate remover they assert that every
written entry gets exactly one outcome, that a track with duplicates that none of them
beats is kept, that a dominant track and its duplicate are never both kept,
that the kept set equals the rule of the interface specification evaluated
over the duplicate pairs seen at the compare stage, that only tracks at most
one eta sector apart are compared, that no track is compared with its own
entry, that drops are reported only by the ranking read, and that a flush
cycle writes no outcome bits and no rank bases.

The unit testbench ``tb_backend`` drives the merger and the egress with random
events and the register file with random APB traffic, and compares them with
a model written from the interface specification.

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - ownership at the phi and eta boundaries, signed phi0
     - random events, drops checked per cycle
   * - duplicates in two, three and four sectors, eta sectors two apart, one
       shared stub, stub identity zero
     - directed events, the planned outcome of every track confirmed by the
       model before the run
   * - chains of three (head and tail kept) and of four (the second dropped,
       the other three kept), each in address order and by quality against
       the address order
     - directed events as above
   * - quality before ownership: an owned four-layer track sharing two stubs
       with an unowned seven-layer track and its copy in the next eta sector,
       an owned track of lower quality, and owned against unowned at equal
       quality
     - directed events as above
   * - two tracks of one sector sharing stubs, the higher candidate owned or
       not, two of one sector with an owned track of the next eta sector
     - directed events as above
   * - many duplicates at random
     - random events with stub identities drawn from pools of 2 to 512 values
   * - ranking with many equal qualities, empty and full events
     - every output word and the bit-serial CRC of each frame
   * - flush in the middle of a frame, restart after it
     - idle links checked from the cycle after the flush
   * - flush at the intake start, in the intake, at its last step, in the
       decision cycle, in the rank base cycle, at the rank start, in the
       ranking, at the egress start and in the frame, each followed by new
       events
     - every word of the later events, and the outcome bits and rank bases
       unchanged by a flush in the decision or rank base cycle
   * - commit and staging write at a period start, commits in consecutive
       periods, commit pending across a re-lock, re-locks under traffic
     - configuration compared at every period start while locked, and in
       every cycle while unlocked, with a timer stand-in that unlocks two
       cycles after the re-lock pulse and starts its first period 19 cycles
       after a lock
   * - table access with a busy table, held low word, uncorrectable write
       words and entries
     - ``PREADY``, ``PSLVERR``, request and read data compared every cycle,
       with a table stand-in that gives the read data two cycles after the
       acknowledge and fails reads at random
   * - one bit of the held code word and one bit of one copy of every
       protected register upset
     - the request, the sets and the corrected-upset counter compared with
       the model
   * - ``SCRUB``, uncorrectable finds in every cycle, a clear in the cycle of
       a find
     - ``reg_geom_scrub_o``, ``TABLE_ERROR`` and the table counters
       compared with the model
   * - counter saturation and clear
     - counter reads after a saturating run
   * - reset in the middle of a frame, with a register access waiting
     - links idle from the reset cycle, registers and counters at their reset
       values, the access completes in the first cycle out of reset, events
       after the reset checked word by word
