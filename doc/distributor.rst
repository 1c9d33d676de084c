Geometry transform and sector distributor
=========================================

Each of the nine link pairs has a geometry unit (``bht_geom``) that looks up
the module of every stub in its own table, protected by a code, and converts the stub to global r,
phi and z with a q/pt column range. The nine lanes then meet in the sector
distributor (``bht_distributor``), which sends a copy of every stub to each
sector that contains it, caps the copies at 72 per sector and event, and hands
them to the sector units two per cycle during the sector's fill window. Each
sector keeps its copies in an intake FIFO (``bht_sector_fifo``) built from
flops.

The distributor is split along its stages into four modules, which
``bht_distributor`` instantiates together with the eight FIFOs.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``bht_dist_intake``
     - intake sequencer, boundary sums and the event markers of stages 1 to 3
   * - ``bht_dist_lane``
     - one per lane, local phi, eta boundary products and sector membership
       (stages 1 to 3)
   * - ``bht_dist_accept``
     - per-sector cap counting, truncation flags and counts, write offsets and
       the FIFO entry in the sector's local frame
   * - ``bht_dist_pop``
     - fill window, pop decision and the registered pop ports

Times are cycles after the period start T0 of an event. Stub cycle u (0 to 31)
of an event is on lane input at T0 + ``OfsLaneFirst`` + u and on the
distributor input at T0 + ``OfsDistIn`` + u. The arithmetic is the one of the
Geometry lookup and Sectors sections of the interface specification and is not
repeated here.

Geometry transform
------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``sched_geom_i``, ``sched_geom_cfg_i``
     - in
     - event start and configuration. Only ``bend_tol`` is used, sampled with
       each stub as it enters.
   * - ``align_geom_lane_i``
     - in
     - one stub slot per cycle. A stub is looked up when ``slot``, ``valid``
       and the word's valid bit are all set.
   * - ``geom_dist_stub_o``
     - out
     - the stub looked up ``LatGeom`` (8) cycles earlier, valid low when there
       was none or it was dropped
   * - ``geom_reg_bend_drop_o``
     - out
     - high for one cycle for every stub dropped by the bend filter, in the
       cycle its output would have appeared
   * - ``reg_geom_lut_i``
     - in
     - table request, held by the register file until acknowledged, with the
       write data as a 72-bit code word
   * - ``reg_geom_scrub_i``
     - in
     - ``SCRUB.ENABLE``, scrub reads allowed while high
   * - ``geom_reg_lut_ack_o``
     - out
     - acknowledge, in the cycle after the table access
   * - ``geom_reg_lut_error_o``
     - out
     - for a write, set in the acknowledge cycle when the held word was
       uncorrectable. For a read, set with the read data when the entry was
       uncorrectable. Held until the next table access of the pair.
   * - ``geom_reg_lut_rdata_o``
     - out
     - corrected entry of the last table read (zero when uncorrectable),
       registered, from the cycle after its acknowledge until the next table
       read
   * - ``geom_reg_ecc_o``
     - out
     - one-cycle pulses, each from a flop: ``corrected`` when a write-back is
       written, ``uncorrectable`` with ``index`` when any read finds an
       uncorrectable entry (two cycles after its table cycle), ``drop`` for a
       stub dropped on such an entry (in the cycle its output would have
       appeared), ``sweep`` when entry 255 is scrubbed
   * - ``geom_reg_upset_o``
     - out
     - registered disagreement of the write-back's copies

The parameters are ``PairIndex``, ``LutDepth`` (256) and ``Latency``
(``LatGeom``).

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - table read, address ``128 m + module`` taken straight from the lane
       flops
   * - t + 1
     - decode and correction of the macro's word
   * - t + 2
     - strip, column and bend products, or the stub dropped when its entry
       was uncorrectable
   * - t + 3
     - global phi and z, lower and upper column sums
   * - t + 4
     - column clipping and bend filter
   * - t + 5 to t + 7
     - delay line
   * - t + 8
     - stub, bend-filter drop or table drop on the outputs

The decoder took one of the four delay stages of release 1.0, so the latency
to the distributor is unchanged. The rounding constant 31 of the lower column
is folded into its sum in cycle t + 3, so that cycle t + 4 holds only shifts,
clips and one six-bit compare.

Table access
~~~~~~~~~~~~

The table is a ``bht_ram_1p`` of 256 code words of 72 bits, the entry with
its eight check bits. The RAM wrapper maps it to the 256 x 64 macro and the
256 x 8 macro beside it. A lookup uses the table in the cycle its stub is on
the lane. The other cycles of the pair, the four between the stub cycles of
two events and every cycle while the timer is unlocked, are free, and each
goes to the first of these that wants it:

#. a request from the register file whose ``pair`` field equals
   ``PairIndex``,
#. the pending write-back,
#. a scrub read, while ``reg_geom_scrub_i`` is high.

A request is therefore served at most 32 cycles after it is raised. The
acknowledge follows one cycle after the access. The request is still held in
the acknowledge cycle, so the unit ignores it there to avoid serving it twice,
and a write-back or a scrub read can take that cycle. A write decodes the held code word, writes the corrected entry with new check
bits, and writes nothing when the word is uncorrectable. A read takes the
whole code word. Its corrected entry is registered in the acknowledge cycle
and reaches ``geom_reg_lut_rdata_o`` one cycle later, because the macro's
access time and the decoder leave too little of the period for the register
file's read multiplexer. The register file completes a write in the
acknowledge cycle and a read two cycles after it.

Every read, whether lookup, APB read or scrub read, goes through one decoder
in the cycle after its table cycle, and its outcome is registered there. A
single-bit error queues a write-back of the corrected code word unless one is
pending, or unless the entry is written in either of the two cycles after its
table cycle. A write of the pending entry by the register file cancels the
write-back. The write-back's valid bit and index are held in ``bht_tmr_reg``
copies and its code word in plain flops. When it takes its free cycle the held
word is checked, and it is written only when its syndrome is zero, so an
upset of the held word is dropped instead of written. The free cycle is used
in either case.

The scrub pointer steps through the 256 entries, wrapping from 255 to 0, with
every scrub read, and stays where it is while scrubbing is off. It is reset
to 0 and is a single copy, because an upset there only changes which entries
the current sweep reads.

A stub in a flush cycle still reads the table, because the request is formed
without the flush. That read leaves no trace: the stub is not looked up, and
the read neither queues a write-back nor raises a pulse.

A write served in a free cycle a completes at c = a + 1. The events whose stub
cycles follow a are those with ``T0 + OfsLaneFirst > a``, which is
``T0 >= c - D - 8`` because the free cycles lie between the stub cycles. This
is the table write rule of the interface specification.

Reset
~~~~~

The table is not reset, and its content must survive a reset that falls at
any moment. The macro's request, write enable, address and data are therefore
formed only from the unit's inputs and from flops that take the reset
synchronously or not at all, so they change only at rising edges. A write or
write-back whose free cycle a reset falls into completes at the edge that ends
that cycle. If its valid bit, in the register file or in the write-back,
escapes that edge, the write is repeated at the next edge with the same index
and data. No other entry is written.

.. list-table::
   :header-rows: 1

   * - State
     - Reset
   * - acknowledge, scrub pointer, read flags and index of the decode stages
       (``read_s0``, ``found_corrected_s1``, ``read_index_s1``), last write
       flag
     - synchronous, to 0
   * - write-back valid bit (``u_tmr_writeback_valid``)
     - synchronous, three copies
   * - write-back index (``u_tmr_writeback_index``)
     - none, three copies, loaded in every cycle without a pending write-back
   * - write-back code word, indices of the table cycle, decoded word, APB
       read data, data fields of the stub pipeline
     - none
   * - valid and drop bits of the stub pipeline, ``found_uncorrectable_s1``,
       APB read flag and error, ``corrected``, ``sweep`` and upset pulses
     - asynchronous, to 0

Outputs from flops with an asynchronous reset go low as soon as the reset
falls. ``geom_reg_lut_ack_o`` and the ``index`` field of ``geom_reg_ecc_o`` are
cleared at the first edge of the reset, and ``geom_reg_lut_rdata_o`` is not
reset.

Sector distributor
------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``sched_dist_in_i``, ``sched_dist_in_cfg_i``
     - in
     - intake start at stub cycle 0, event index and configuration. The phi
       boundary, margins, phi origins and eta boundaries are used.
   * - ``sched_fill_i``
     - in
     - fill window start at T0 + ``OfsFill``. It is not used by the logic,
       because the pops are decided one cycle ahead of it (Sequencing).
       ``bht_distributor_chk`` checks that the pop ports show window cycle 0
       with the same index in the cycle of this pulse.
   * - ``geom_dist_stub_i``
     - in
     - the nine lanes
   * - ``dist_sector_pop_valid_o``, ``dist_sector_pop_index_o``,
       ``dist_sector_pop_addr_o``
     - out
     - high in every window cycle, with the window's event index and the
       window cycle w (0 to 35), from flops
   * - ``dist_sector_pop_stub_o``
     - out
     - up to two copies per sector in local coordinates, entry 0 the older,
       from flops
   * - ``dist_sector_truncated_o``
     - out
     - truncation flag of the window's event, final from window cycle 7, from
       flops
   * - ``dist_reg_trunc_o``
     - out
     - copies truncated per sector, at T0 + ``OfsDistIn`` + u + 4 for the
       copies of stub cycle u
   * - ``dist_reg_upset_o``
     - out
     - registered disagreement of the copies of the eight intake FIFOs

The parameters are ``NumLanes`` (9), ``Cap`` (``SectorCap``, 72),
``FifoDepth`` (``SectorFifoDepth``, 108), ``IntakeCycles`` (32),
``WindowCycles`` (36) and ``FillDelay`` (``OfsFill - OfsDistIn``, 29), the
distance from the intake start to the fill window at the pop ports.

Intake pipeline
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - T0 + OfsDistIn + u
     - boundary sums ``B + Mp``, ``B - Mp``, ``t_e - Me`` and ``t_e + Me``
       from the configuration, and the local phi of both phi sectors
   * - + 1
     - phi sector compares and the six eta boundary products, ``(t_e - Me) r``
       and ``(t_e + Me) r`` per lane
   * - + 2
     - compares against ``512 z`` and the eight membership bits per lane
   * - + 3
     - acceptance, truncation count and FIFO write
   * - + 4
     - copy in a head register of the FIFO, pop decision
   * - + 5
     - copy at the pop ports (``LatDistPop``)

The configuration is read only in the first stage and travels with the stubs
as the boundary sums, so a new configuration can arrive with the next event's
first stub. The event's schedule index and an event-start marker travel down
the same stages.

Sequencing
~~~~~~~~~~

The intake and the fill window each count their cycles with a
``bht_event_seq``. The start pulse is step 0 and carries the event parity,
and the sequencer then runs one step per cycle up to its last step, 31 for
the intake and 35 for the window. A start pulse during a run restarts it. The
intake sequencer starts with ``sched_dist_in_i`` and admits stubs into the
first stage while it is live. A register beside it keeps the event's schedule
index, which tags each entry.

The pops are decided from the FIFO head registers and leave through
registers, so the sectors see each decision one cycle later. The window
sequencer must therefore start one cycle before ``sched_fill_i``. It is
started by the intake start delayed by ``FillDelay - 1`` cycles in a shift
register, which also carries the event index. A flush clears the shift
register, as the schedule drops the pulses of the events in flight. The
window sequencer gives the window cycle and the parity that selects the
truncation flag, and ``bht_dist_pop`` keeps the window's event index, which
the pops compare with the tags, in a register of its own.

Between windows ``dist_sector_pop_valid_o`` is low, the pop address holds the
count reached after the last window cycle and the pop index holds the index of
the last window. The count is 36 at full size. At the reduced size it is 16,
which the 4-bit address shows as 0. The window sequencer is built with
``ClearOnFlush`` set, so that a flush returns the address, the parity and the
index to 0, as a reset does. The intake sequencer keeps the default, which
leaves its step and parity as they are on a flush, because neither is used
outside a live intake.

Acceptance
~~~~~~~~~~

Each sector counts the copies it has accepted for the current event. The
counter restarts at the event-start marker. In each cycle the member lanes of
a sector are taken in lane order, and a copy is accepted while the count of
earlier accepted copies is below 72. The accepted copies are therefore a prefix
of the member lanes, and the others are truncated and reported on
``dist_reg_trunc_o``. Any truncation sets the sector's flag for the event's
parity. The flag is cleared when the next event of the same parity starts its
intake, which is after the window that reads it.

Intake FIFO
~~~~~~~~~~~

Every entry holds a copy in the sector's local frame and a tag, the two-bit
schedule index of its event (65 bits). The FIFO has nine write ports and two read ports. Its
positions are interleaved over nine banks of 12 rows, and a head and a tail
pointer step through them. The accepted copies of a cycle take consecutive
positions behind the tail in lane order, so each falls into a bank of its own
and every entry is written through its bank's one port.

The two oldest entries are held in head registers, with a valid bit each, so
that the pop decision and its tag compare start from flops. After a pop
the remaining head entry moves down, and the free head registers are refilled
in the same cycle, first from the banks at the read pointer, through a row
and then a bank multiplexer, and then from the cycle's writes when the banks
hold fewer entries than are free. Every write also goes into the banks, and
the read pointer skips the writes that went straight into a head register. A
copy written in one cycle can therefore be popped in the next, as without the
head registers, and the head registers always hold the oldest
``min(fill, 2)`` entries.

The pop decision compares each head entry's tag with the window's index, in
head order. An entry of the window's event is popped and forwarded, and an
entry of one of the two events before it is popped and dropped without
reaching the sector. An entry of the next event stops the pops, so the head
of the next event waits behind until its own window. In the last window
cycle the FIFO drops whatever the window has left and keeps only the copies
of the next event. For that it marks the tail position when the next event's
first copies are written, and keeps the entries from the mark on when the
next event's intake has begun, or none when it has not. The heads then refill
from the banks at the kept position.

Without an upset every copy of an event leaves in its own window and nothing
is dropped. After an upset of a tag, a copy can carry the index of the next
event, which stops its own window, and the end-of-window drop then removes it
and the copies behind it. A copy tagged as an earlier event is dropped by its
own window. Either way only the copy's own event changes, and no later window
waits on what an upset left behind.

The read and tail positions, the mark, the fill and stored counts and the
head valid bits outlive the event, because the FIFO holds the tail of one
event and the head of the next. Each is held in a ``bht_tmr_reg`` loaded in
every cycle, and the FIFO ORs their disagreement onto ``upset_o``. The entries
and head registers are single copies.

FIFO depth
~~~~~~~~~~

Take event N with period start T0 and event N + 1 with period start T0 + 36.
The FIFO is read by the pop decision, one cycle ahead of the pop ports. A
copy offered at stub cycle u can be popped from T0 + ``OfsDistIn`` + u + 4,
which is window cycle u - 24 of its own event. N's window is decided from
T0 + 52 to T0 + 87, and copies of N + 1 reach the FIFO from T0 + 64, window
cycle 12 of N.

The window pops two copies of N in every cycle in which two are present.
Because at most nine copies arrive per stub cycle, at least 2(k + 1) of a full
event's 72 copies have arrived by window cycle k, so a full event never runs
dry and holds 72 - 2w copies at window cycle w. An event with fewer copies
holds fewer. N + 1 adds up to nine copies per cycle from window cycle 12, and
reaches its own cap of 72 after eight stub cycles, at window cycle 19. The
FIFO therefore holds at most

.. list-table::
   :header-rows: 1

   * - Window cycle w
     - Copies of N
     - Copies of N + 1
     - Total
   * - 0 to 11
     - 72 - 2w
     - 0
     - at most 72
   * - 12 to 19
     - 72 - 2w
     - 9 (w - 11)
     - 7w - 27, at most 106
   * - 20 to 35
     - 72 - 2w
     - 72
     - 144 - 2w, at most 104

The worst case is 106 entries, at window cycle 19, when N's 72 copies arrive
in any order and N + 1 sends 72 copies in its first eight stub cycles. The
package value ``SectorFifoDepth`` of 108 covers it. In general terms the bound
is ``2 Cap - 2 w_full`` with ``w_full = Period + ceil(Cap / NumLanes) - 1 +
LatDistPop - (OfsFill - OfsDistIn)``.

Flush
~~~~~

``flush_i`` empties every FIFO, clears the accepted counts, the truncation
flags, the pipeline valid bits and the window start register, and stops both
sequencers. No pop is decided in the flush cycle. The pop ports still show
in the flush cycle what was decided in the cycle before, and they are low
from the next cycle. The sector units drop such a pop, because they are
flushed in the same cycle. The geometry units drop every stub in their
pipelines in the same way, so a stub on the lane in the flush cycle or in the
seven cycles before it never reaches the distributor, and its table drop pulse
is dropped with it. A flush leaves the table reads, their finds, the pending
write-back and the scrub pointer alone.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Checker
     - Property
   * - ``bht_geom_chk``
     - every looked-up stub leaves as a stub, a bend-filter drop or a table
       drop exactly ``Latency`` cycles later, as exactly one of them, and
       nothing else leaves
   * - ``bht_geom_chk``
     - at most one table access per cycle, requests, write-backs and scrub
       reads only in free cycles and in that order of precedence, and every
       request acknowledged exactly once, one cycle later
   * - ``bht_geom_chk``
     - every word written has a zero syndrome. A request's held word is
       written corrected, or not at all when uncorrectable, with the error in
       the acknowledge cycle. A write-back is written only when its held word
       is clean.
   * - ``bht_geom_chk``
     - the read data and error of a request are those of the corrected macro
       word, and are held until the next read
   * - ``bht_sector_fifo_chk``
     - no overflow and no underflow, at most two pops per cycle
   * - ``bht_sector_fifo_chk``
     - the fill and the head registers match a reference queue of every
       write, so that the head registers hold exactly the oldest entries and
       nothing is lost or popped twice
   * - ``bht_distributor_chk``
     - per event and sector, accepted plus truncated equals the copies offered,
       and truncation happens only with 72 accepted
   * - ``bht_distributor_chk``
     - pops only in the window, only of the window's event, in order, and never
       more than were accepted
   * - ``bht_distributor_chk``
     - without an upset, no entry of an earlier event is ever dropped, and the
       end-of-window drop finds only the next event's copies written so far
   * - ``bht_distributor_chk``
     - the pop ports show the window and the pops decided in the cycle before,
       and window cycle 0 meets ``sched_fill_i`` with its index
   * - ``bht_distributor_chk``
     - at the last window cycle every accepted copy of the event has been
       popped and the truncation flag matches the count

Area and timing
---------------

Each module of the distributor was mapped on its own to the IHP SG13G2 cells
and timed at 80 MHz at the slow corner, before placement, with
``make synth-unit UNIT=<module>`` (build 1-1, full size). The FIFO was run
with ``Width`` = 64, the entry width that the distributor gives it. Slack is
the worst setup slack, with the inputs arriving and the outputs required at
the 3.0 ns boundary of the constraints. The cells and flops of every module,
as mapped in the run of the whole distributor, are given in the area table of
the Synthesis and timing section of the Bodmin-HT architecture.

.. list-table::
   :header-rows: 1

   * - Module
     - Copies
     - Setup slack (ns)
   * - ``bht_distributor``
     - 1
     - 2.448
   * - ``bht_sector_fifo``
     - 8
     - 2.425
   * - ``bht_dist_intake``
     - 1
     - 2.273
   * - ``bht_dist_lane``
     - 9
     - 2.447
   * - ``bht_dist_accept``
     - 1
     - 0.465
   * - ``bht_dist_pop``
     - 1
     - 1.017

The ``bht_distributor`` row is the whole unit with its modules. Of its cells,
59,766 lie outside the FIFOs, and every one of its 1,073 output bits leaves a
flop. Its worst path between two flops runs from a lane's payload flops
through the acceptance into a FIFO bank. Every output of ``bht_dist_pop`` that
reaches a sector leaves a flop. Its other outputs (the pop counts to the FIFOs
and the window state for the checker) stay inside the distributor. The outputs
of ``bht_dist_accept`` are the FIFO write ports, which the FIFO registers in
its banks and head registers, and its worst slack lies on the path from the
membership flops through the write offsets to that boundary.

Verification
------------

The distributor testbench (``dv/unit/distributor``) drives the nine lanes and
both schedule pulses and predicts every popped copy from a model of
membership, local frame, truncation and intake order. It checks the sector,
order, contents and window cycle of each pop, that every copy is popped no
later than ``LatDistPop`` cycles after its stub cycle allows, that the window's
event is fully drained, the truncation flag at the last window cycle and the
truncation counts of every event. The configuration input carries random
values outside the cycles that promise it. The geometry testbench
(``dv/unit/geom``) checks the lookup arithmetic against a model and against
hand-computed cases, the cycle of every table access and acknowledge, the read
data and error of each read, and every ``geom_reg_ecc_o`` pulse. Its model
keeps the table as code words with the code of the interface specification,
and the testbench upsets table words in the RAM model and one copy of the
write-back's valid bit or index from outside the unit. The inputs change at
rising edges, and ``rst_ni`` falls between two edges at a random time and
rises at an edge, as the reset synchronizer releases it. ``bht_ram_1p_chk``
flags any change of the table macro's inputs away from a rising edge
(``inputs_at_edges``).

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - tail and head
     - 72 copies to one sector in stub cycles 24 to 31, then 72 in stub cycles
       0 to 7 of the next event, then 73. No truncation, then exactly one.
       The same with every stub going to four sectors. The FIFO reaches 106
       entries.
   * - corner
     - stubs at the phi boundary and an eta boundary, each copied to four
       sectors
   * - mid-event truncation
     - 108 copies to one sector in the first 12 stub cycles, then 180 to
       another
   * - full events
     - twelve back-to-back events with all 288 stub slots used, some with every
       stub in one sector
   * - flush
     - a flush at a random cycle of back-to-back traffic, then new events
   * - flush steps
     - a flush of full traffic at the intake start of an event, in its last
       stub cycle, in the decision and the port cycle of its window cycle 0,
       when the next event's first copies are written, and in the last two
       window cycles, then new events
   * - tag upsets
     - one bit of the tag of one stored copy of sector 3 inverted early in the
       window of its event under traffic that fills every window, turning it
       into a copy of the next event or of the event two back. Only that
       event's copies change, and every later event is compared as without the
       upset.
   * - FIFO corners
     - copies to one sector that arrive as they are popped, heads of the next
       event waiting through a window, and a last copy popped alone beside
       the next event's head, with and without a write. Every combination of
       a fill up to two, the pops and a write must occur.
   * - reset
     - a reset at a random cycle of back-to-back traffic, then an event whose
       first stub cycle is the first cycle out of reset
   * - random
     - 300 events with random density, configuration, bursts and gaps,
       including stubs exactly on the phi and eta margins
   * - geometry arithmetic
     - phi wrap, negative and wrapped z, clipped column range, the three drop
       causes
   * - table timing
     - requests raised inside the stub cycles, reads and writes under traffic,
       requests for other pairs, a flush
   * - table edges
     - a write served in the first free cycle after a lookup of its entry, and
       a write or a read served in the last free cycle, whose acknowledge cycle
       carries a lookup of the same entry, half of them in a flush cycle
   * - geometry reset
     - a reset in the stub cycles, a stub and a table read in the first cycle
       out of reset
   * - reset edges
     - a reset in the cycle of an APB write or of a write-back, in the cycle
       before and in the one after, with and without events, falling one time
       unit before the closing edge or at a random time. The written entry must
       hold its old or its new code word and no other entry may change.
   * - single-bit upsets
     - every bit of a few entries, found by two lookups of one event, by the
       scrubber while unlocked and by APB reads, and scattered upsets all
       corrected within one sweep
   * - uncorrectable words
     - two wrong bits found by a lookup, a scrub read and an APB read, and
       APB write data with one and two wrong bits
   * - requests that meet
     - an APB write to the entry of a pending write-back, a refused write
       beside one, an APB write one and two cycles after a read of its entry,
       an APB access, a write-back and a scrub read in the same free cycles,
       finds of one entry in stub cycles 29 and 31, 30 and 31, and 28 to 31,
       a find while another write-back is pending
   * - flush and reset with upsets
     - a flush among finds, a pending write-back, an APB write and scrub reads,
       and a reset while a write-back is pending and in the middle of a sweep
   * - write-back copies
     - one copy of the write-back's valid bit or index upset, idle and pending
   * - random upsets
     - random traffic with upsets of entries and copies, flushes, unlocked
       stretches and a reset
