Link ingress
============

The link ingress turns the 18 input links into nine aligned stub lanes, one
per link pair, and defines the event period for the whole block. It contains
18 link receivers (``bht_link_rx``), the event timer (``bht_event_timer``) and
the link aligner (``bht_link_align``), wrapped in ``bht_ingress``. The
receivers parse frames as words arrive and keep them in small elastic buffers.
The aligner reads all buffers in lockstep at fixed read times after each period
start, decides the event ID and the link status, and sends the stubs to the
geometry units.

Times below are cycles. T0 is the period start, the cycle in which a header at
the input pins opens an event, and D is the skew budget (``SkewBudget``, 8).
All sizes are module parameters (``Links``, ``Stubs``, ``Skew``, ``Depth``)
that default to the ``bht_pkg`` values.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``rx_valid_i``, ``rx_ctrl_i``, ``rx_data_i``
     - in
     - input link words, one per link
   * - ``reg_align_cfg_i``
     - in
     - configuration. Only ``link_enable`` is used. It is sampled at T0 for
       the event, and used live by the lock rule while the timer is unlocked.
   * - ``reg_align_relock_i``
     - in
     - re-lock request, one cycle after the access completes
   * - ``align_geom_lane_o``
     - out
     - one stub slot per pair and cycle
   * - ``align_sched_period_start_o``
     - out
     - high at every T0 while locked
   * - ``align_sched_flush_o``
     - out
     - high for one cycle, one cycle after the re-lock request
   * - ``align_sched_desc_valid_o``, ``align_sched_desc_o``
     - out
     - event ID, resynchronization flag and the 18 link statuses
   * - ``align_reg_locked_o``
     - out
     - high while the timer is locked
   * - ``align_reg_count_o``
     - out
     - counter increments, zero except in the cycles below
   * - ``align_reg_upset_o``
     - out
     - registered disagreement of the timer's and the aligner's copies

Timing
------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - T0 to T0 + D
     - header window, a header arriving at the pins is accepted
   * - T0 + D + 2k
     - read time of frame word k (header k = 0, stubs 1 to 16, trailer 17)
   * - T0 + D + 2k + 2
     - the aligner evaluates read k against its buffer
   * - T0 + D + 5
     - event ID decided
   * - T0 + D + 6
     - misaligned links dropped
   * - T0 + OfsLaneFirst + 2(k - 1)
     - stub slot k of link 2p on lane p, link 2p + 1 one cycle later
   * - T0 + OfsDesc
     - descriptor and counter increments

``OfsLaneFirst`` is D + 8 and ``OfsDesc`` is D + 40 (D + 20 at the reduced
size, whose frames hold 6 stub words). Each receiver registers
its pins, and a word written into its buffer can be read two cycles after it
was at the pins. The aligner therefore evaluates the read of pin time
T0 + D + 2k in cycle T0 + D + 2k + 2, when the buffer holds exactly the words
that arrived by the read time. The stub read there is held for two cycles twice
and leaves on the lane four cycles later for the even link and five for the odd
one. The header read gives the majority pipeline three stages (pairwise ID
match, vote count, selection), and the misaligned check follows one cycle
later, in time to suppress slot 1, which leaves at T0 + D + 8.

Reads of slots 14 to 16 and the trailer fall into the next period, at the same
time as its header window. The buffer keeps the words in order, so the next
header simply waits behind the trailer.

Lane slots
~~~~~~~~~~

In each of the 32 stub cycles of an event, ``slot`` is high on every lane and
``link`` names the link. ``valid`` is high when the stub word's valid bit is
set and the slot is used: every slot of a good link or a link with a CRC error,
the slots before k of a link with a timeout or framing fault at k, and no slot
of a missing, misaligned or disabled link. The ``word`` field carries the stub
word and is only meaningful when ``valid`` is high. In every other cycle, and
from the cycle after a flush, the lane is all zero.

The lanes address the geometry tables, whose inputs must change only at clock
edges, so the lane flops are reset at an edge and not asynchronously. A lane
is all zero from the first edge in reset, while the aligner's other control
flops are cleared as soon as the reset asserts.

Receive rules
-------------

A link receiver takes a word when ``rx_valid_i`` is high and was low in the
cycle before. A word right after a valid cycle is ignored even when that
earlier word was ignored too, so a link that holds ``rx_valid_i`` high delivers
only its first word. Cycles in reset do not count.

A header (control word of kind ``0xA``) opens a frame only while the link is
idle, inside a header window, on a link enabled for that window's event, and
only once per window. The following taken words are the frame's words 1 to 17.
A control word in slots 1 to 16, or anything but a trailer in slot 17, is a
framing fault, is stored in the buffer as the fault and returns the link to
idle. The CRC-32 of the header and the 16 stubs is computed as they arrive and
stored with the trailer as a match bit.

At each read time the aligner checks the link's buffer. An empty buffer is a
timeout, and the aligner clears the buffer and returns the link to idle in the
same cycle, so every later word of the frame is dropped. A misaligned header
does the same when it is found at T0 + D + 6, which drops the words received
since the header read together with the rest of the frame. At the header read
the aligner also clears the buffer of an enabled link whose head is not a
header, and the link is missing for the event. Without an upset that buffer
is empty. After an upset of the buffer pointers or the frame state it holds
words out of step, and the clear puts the link back in step from its next
header.

The buffer holds ``ElasticDepth`` words (6). Word k of a frame arrives no
earlier than T0 + 2k and is read at T0 + D + 2k, so at most D/2 + 1 words wait
at a time, and this holds across frame boundaries because no header is
accepted before its window. The receiver's checker asserts that the buffer
never overflows or underflows, and that a drop leaves the link idle with an
empty buffer unless a header is accepted in the same cycle.

Lock rule
---------

While unlocked, the timer records the headers of the enabled links in every
cycle, masked with the ``link_enable`` of that cycle. W(c) is the number of
distinct links with a header in cycles c to c + D. In cycle t the timer decides
for the candidate c = t - 2D and locks when all of these hold:

* a header arrives at c, and c is at least t_ready, the first cycle out of
  reset or re-lock plus D,
* 2 W(c) is greater than the number of links enabled in cycle t,
* W(c) is greater than W(c') for every header cycle c' in c - D to c - 1 that
  is at or after t_ready - D,
* W(c) is at least W(c') for every header cycle c' in c + 1 to c + D.

The earlier windows count from the first cycle out of reset or re-lock
(t_ready - D). A header cluster that started before t_ready therefore blocks a
lock on its own tail, and the timer locks to the next complete cluster instead
of locking up to D cycles late. Headers before t_ready are never lock
candidates.

The decision is registered, so ``align_reg_locked_o`` rises and the lock
counter increment is seen in cycle c + 2D + 1. The first period start is
c + 36, and the headers at c are not processed.

Re-lock
~~~~~~~

A re-lock request seen at cycle c + 1 raises ``align_sched_flush_o`` in cycle
c + 2. The timer, the read pipeline, the link states and all buffers are
cleared at the end of that cycle. From c + 3 the timer is unlocked, the lanes,
descriptors and period starts stop, and the lock rule starts again with
t_ready = c + 3 + D. Outputs up to cycle c + 2 are those of normal operation.

The flush also closes the header window that the receivers see in its own
cycle. A header that reached the pins at c + 1 inside its window is therefore
dropped with its event instead of opening a frame, and every word that reaches
the pins up to c + 2 is dropped. Every link is idle and every buffer empty
from c + 3.

Event ID and link status
------------------------

The votes are the event IDs of the headers read at T0 + D whose link ID equals
their link index. An ID held by more than half of the votes is the event ID.
Otherwise the ID is the previous one plus one, or, in the first period after a
lock, the ID of the lowest-numbered voting link (0 without votes). The event is
resynchronized when a majority ID differs from the previous ID plus one, never
in the first period after a lock.

Each link ends the event with one status, decided in read order and written
into the descriptor. A misaligned header overrides a timeout or framing fault
found at slots 1 and 2, which are read before the ID is known.

.. list-table::
   :header-rows: 1

   * - Status
     - Set when
   * - disabled
     - the link is masked in the event's ``link_enable`` at T0
   * - missing
     - no header at the header read
   * - misaligned
     - the header's link ID differs from the link, or its event ID from the
       event's
   * - timeout
     - a buffer is empty at a stub or trailer read
   * - framing
     - the word read is a stored framing fault
   * - CRC error
     - the trailer's match bit is clear
   * - good
     - none of the above

Counter increments
------------------

In cycle T0 + OfsDesc, ``event_done`` is high, ``resync`` copies the
descriptor's flag and ``link_error[L][s - 1]`` is high for every link L whose
status s is an error (missing 1, misaligned 2, timeout 3, framing 4, CRC
error 5). ``lock`` is high for one cycle at each lock. All other bits are zero
in all other cycles.

Upset protection
----------------

The timer's lock state, period phase, live read flag and cycles since release
are held in ``bht_tmr_reg`` copies, and so are its flush, lock and period start
flops, which are loaded in every cycle. The aligner holds the expected event
ID and the first-event flag in copies loaded at the ID selection and at each
lock. The OR of their disagreement leaves on ``align_reg_upset_o`` from one
flop. The receivers, the lock-rule history and the aligner's per-event state
are single copies, and the interface specification gives the events within
which an upset of each is gone.

Verification
------------

The unit testbench (``dv/unit/ingress``) drives the 18 links from frame
descriptions with per-link skew and faults, and compares every output in every
cycle with a reference model written from the interface specification: lock,
period starts, flush, locked state, lane slots, descriptors and counter
increments. Its directed cases cover reset released at every phase of a header
cluster spanning the skew budget, a link 12 cycles early, an out-of-phase link,
ten silent links masked while unlocked, a slipped link and a common ID jump, a
single misaligned link, CRC errors, a missing link, links at D and D + 1 cycles
of skew, timeouts, framing faults, a second header in one window, a link ID
mismatch, a disabled link, a re-lock and a reset in mid-traffic, a re-lock at
five phases around the descriptor cycle (one of them in the header read cycle
of the next event, with a link whose header arrives in the last cycle of its
window), a flush in every cycle of a header window and the two after it with
links at every skew, words on consecutive cycles, equal lock windows across
t_ready, a majority window overridden by a larger one D cycles later, and a
random fault run. The test runs with seeds 1 to 3. The event timer and the schedule have a formal proof
of the latency bound (Formal proofs section of the verification document).
Checkers bound to the receivers, the timer and the aligner assert the buffer
bounds, the read and descriptor times relative to the period start, the lane
slot pattern and the flush timing.
