Back end: merger, egress and register file
==========================================

The back end takes the fitted tracks of an event from the four track pipelines,
keeps those that their own sector owns, orders them by quality and sends them
on the four output links. The register file beside it holds the configuration,
the counters and the access path to the geometry tables. The three units
follow the schedule pulses of ``bht_schedule`` and never wait on data. Their
behaviour at the ports is defined in the Bodmin-HT interface specification
(sections Ownership, Ranking, Output links and Registers).

Merger
------

``bht_merger`` works on two events at once. During the intake period of event
N it fills the track buffer of parity N mod 2, and during the same cycles it
ranks event N - 1 from the other buffer into the output buffer of parity
(N - 1) mod 2. The egress reads event N - 2 from the remaining output buffer.

Intake
~~~~~~

The intake period starts with ``sched_merge_i.start`` and lasts 32 cycles. In
intake cycle 2i + j, pipe q delivers candidate i of sector 2q + j, so the
merger derives the sector and candidate from the cycle. The ownership rule is
evaluated on the input word with the boundaries of the event's configuration.
A dropped track is counted on ``merge_reg_owner_drop_o`` one cycle later. A
kept track is written one cycle later to address 16 s + k of the track buffer,
whose valid bits are cleared by the start pulse. Each pipe writes only its own
32 addresses, so an entry has one write source and needs no arbitration.

The quality histogram is kept as rank bases. ``base_q[l]`` counts the kept
tracks of quality above l, so it is the first rank of quality l. Each kept
track increments every base below its quality and the total. The sector flags
are sampled at the start pulse from ``sector_merge_flags_i[s][index[0]]``.

Ranking
~~~~~~~

``sched_rank_i.start`` comes 36 cycles after the intake start of the same
event. It loads the rank bases into the next-rank counters, one per quality
level, and writes the event's summary (track count, tracks per link, flags).
The buffer is read four entries per cycle in address order over 32 cycles.
In the next stage each entry takes the next rank of its quality, plus the
number of earlier entries of the same quality in the same cycle, and the
counters advance. The third stage writes the track into the output buffer at
link r mod 4, slot r div 4. The last write ends 34 cycles after the rank start,
two cycles before the egress start.

.. list-table:: Merger pipeline, cycles after the start pulse
   :header-rows: 1

   * - Stage
     - Intake
     - Ranking
   * - input checked, buffer read
     - 0 to 31
     - 0 to 31
   * - track buffer written, rank computed
     - 1 to 32
     - 1 to 32
   * - output buffer written
     -
     - 2 to 33

Output buffer and read port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output buffer holds no valid bits. A slot is filled when its rank,
4 slot + link, is below the event's track count in the summary, so the buffer
needs no clearing between events. The read port is registered: the slot
addressed at cycle t appears on ``merge_egress_track_o`` at t + 1, with the
valid bit, the sector and the candidate set, or as an all-zero lane when the
slot is empty. The summary of parity p is written at the rank start of its
event and holds until the rank start two events later, which is one period
after the egress start.

Flush
~~~~~

``flush_i`` stops the intake and the ranking in progress. The buffers keep
their contents, and the two ranking stages may still write the output buffer
in the two cycles after the flush. Both are harmless, because every later
event clears its own valid bits and carries its own track count.

Egress
------

``bht_egress`` sends one frame per event on each of the four links. A step
counter runs from the start pulse and selects the word that is loaded into the
output flops. The output flops are reset asynchronously and cleared by
``flush_i`` at the edge that ends the flush cycle, so a frame in progress is
cut and the links are idle from the next cycle.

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
vertex fields and the vertex flag are zero, because the histogrammer is not
built yet, whatever ``VertexEnable`` says. Each link keeps its own CRC state,
which starts from ``0xFFFFFFFF`` with the header and takes each track word
through ``bht_pkg::crc32_update`` as the word is loaded. The trailer carries the
state after slot 31.

Register file
-------------

``bht_regfile`` is an APB4 slave. A register access completes in its first
access cycle, with ``PREADY`` and ``PRDATA`` driven combinationally from the
address. The response is gated by the synchronized reset, so ``PREADY`` is low
in reset and an access in the first cycle out of reset completes normally.

Configuration commit
~~~~~~~~~~~~~~~~~~~~

The staging and active sets are held as ``cfg_t``. ``reg_cfg_o`` is the set
that an event starting in this cycle uses.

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
``reg_geom_lut_o`` in the first access cycle. The request is held until
``geom_reg_lut_ack_i`` of its pair, and the access completes in the ack cycle,
with the addressed half of ``geom_reg_lut_rdata_i`` on ``PRDATA`` for a read.
An access therefore waits at least two cycles. The table unit serves the
request in a free cycle and acknowledges it one cycle later, which gives the
table timing of the interface specification.

Counters
~~~~~~~~

Every counter is 16 bits wide and saturates. It adds its increment in the
cycle it arrives, so a read sees every increment up to the previous cycle.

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

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
   * - merger track buffers
     - 2 x 128 x 62 flops
   * - merger output buffers
     - 2 x 128 x 68 flops
   * - register file sets and counters
     - 2 x 454 + 112 x 16 flops

Checks and tests
----------------

The bound checkers assert that no two kept tracks share a rank, that ranks
stay below the track count, that tracks arrive only in the intake window with
the sector and candidate of their cycle, the frame timing and null slots of
the output links, the APB response rules, a table response within one period,
and that the active set changes only at a period start or while unlocked.

The unit testbench ``tb_backend`` drives the merger and the egress with random
events and the register file with random APB traffic, and compares them with
a model written from the interface specification.

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - ownership at the phi and eta boundaries, signed phi0
     - random events, drops checked per cycle
   * - ranking with many equal qualities, empty and full events
     - every output word and the bit-serial CRC of each frame
   * - flush in the middle of a frame, restart after it
     - idle links checked from the cycle after the flush
   * - commit and staging write at a period start, commits in consecutive
       periods, commit pending across an unlock
     - configuration compared at every period start
   * - table access with a busy table, held low word
     - ``PREADY`` and request compared every cycle
   * - counter saturation and clear
     - counter reads after a saturating run
   * - reset in the middle of a frame, with a register access waiting
     - links idle from the reset cycle, registers and counters at their reset
       values, the access completes in the first cycle out of reset, events
       after the reset checked word by word
