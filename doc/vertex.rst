Vertex histogrammer
===================

``bht_vertex`` finds the primary vertex of an event from its kept tracks. While
the merger reads an event for ranking, every kept track adds a weight, taken
from its q/pt, to the bin of its z0 in a histogram of 256 bins. Right after the
last track the histogram is summed over windows of three bins and the window
with the largest weight gives the vertex bin. The egress tags the event with
that bin and marks each track primary when its own bin lies within
``vertex_window`` bins of it. The rule at the ports is the Vertex section of
the Bodmin-HT interface specification.

The unit is built only when ``VertexEnable`` is 1. Without it ``bht_top`` ties
the results to zero and the egress ignores them, so every event leaves
untagged, with vertex bin 0 and every vertex flag 0.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock and asynchronous reset, active low
   * - ``flush_i``
     - in
     - logic
     - drops the event in progress
   * - ``sched_rank_i``
     - in
     - ``sched_t``
     - start pulse of the ranking pass and the event index, whose bit 0 is the
       parity
   * - ``sched_rank_cfg_i``
     - in
     - ``cfg_t``
     - configuration of the event, held from the start pulse for one period.
       Only ``vertex_weight`` and ``vertex_window`` are used.
   * - ``merge_vertex_track_i``
     - in
     - ``vertex_track_t`` x 4
     - kept tracks in address order, valid bit, q/pt and z0
   * - ``vertex_egress_result_o``
     - out
     - ``vertex_result_t`` x 2
     - result by parity: found, vertex bin and window

The parameter ``FillCycles`` sets the number of cycles in which tracks are
taken. It defaults to the output slots per link (``MaxTracks / NumOutLinks``),
32 at the full size and 8 at the reduced size. Only the unit testbench builds
it with another value. ``bht_top`` stops the elaboration when ``OutSlots + 4``
exceeds the period, because the next start pulse would then clear the bank
during the search.

The parameter ``Bins`` sets the number of histogram bins. It defaults to
``NumVertexBins``, 256 at the full size and 32 at the reduced size, and must be
a power of two from 8 to 256. A track falls in bin ``(z0 + 1024) >> (11 - n)``
for ``Bins`` = 2^n. With fewer than 256 bins the result carries the full-size
bin at the centre of the peak bin b, ``b * 2^(8 - n) + 2^(7 - n)`` (``8 b + 4`` at
32 bins), so the header field and the egress work in full-size bins at every
size. The pipeline keeps its cycles at every bin count, because the search
tree keeps its stages and only has fewer compare levels in each. The tables
and figures below are those of the full size.

Operation
---------

All cycles below are counted from the start pulse of ``sched_rank_i`` (cycle
0). Lane l carries entry 4a + l of the merger's track buffer in cycle 1 + a,
for a from 0 to 31, with its valid bit set when the track is kept.

.. list-table:: Pipeline
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - histogram cleared at the end of the cycle, tag flag cleared
   * - 1 to 32
     - bin ``(z0 + 1024) >> 3`` and weight ``vertex_weight[min(31, |qpt| >> 3)]``
       of each lane registered, the weights of lanes with one bin merged into
       the lowest of them
   * - 2 to 33
     - each bin adds the weight of the lane that hits it, saturated at 65535
   * - 34
     - lower half: window sums ``h[b - 1] + h[b] + h[b + 1]`` of bins 0 to 127,
       zero outside the range, and argmax levels 1 and 2, 128 bins to 32
   * - 35
     - upper half: the same for bins 128 to 255; lower half: levels 3 and 4,
       32 to 8
   * - 36
     - upper half: levels 3 and 4; lower half: levels 5 and 6, 8 to 2
   * - 37
     - upper half: levels 5 and 6; lower half: level 7, its winner registered
   * - 38
     - upper half: level 7 and the compare with the lower winner, result
       written at the end of the cycle

The result is on ``vertex_egress_result_o[parity]`` from cycle 39 and holds
until the same parity is written again 72 cycles later, which covers the whole
output frame of the event (cycles 40 to 73). The egress start pulse comes at
cycle 36 + ``LatVertex`` = 38 and the egress takes the result in cycle 39, when
it forms the header, so the pipeline fits the two cycles of ``LatVertex`` with
no spare cycle.

Histogram
~~~~~~~~~

The histogram is a single bank of 256 bins of 16 bits. Up to four tracks
arrive per cycle and several of them can share a bin, so the fill stage
merges them first. Only lanes with their valid bit set take part. Each valid
lane compares its bin with the other valid lanes, and the lowest valid lane of
a bin carries the summed weight of every valid lane in that bin (at most 1,020)
while the others are dropped. A dropped or empty entry in a lower lane
therefore neither carries nor adds a weight. After the merge each bin is hit
by at most one lane, so the bin selects that lane's weight with an AND-OR and
adds it with one 16-bit adder, saturating at 65535. No bin is read through a
multiplexer, and two tracks of one bin in consecutive cycles need no
forwarding.

Saturating every addition gives the same bin as saturating the total, because
the weights are never negative. With 8-bit weights and at most 128 tracks an
event reaches at most 32,640 in one bin, so the saturation cannot occur in the
default build.

Every bin is cleared by the start pulse, two cycles before the first write of
the event. The search reads the histogram in cycles 34 and 35, and the next
start pulse comes in cycle 36 at the earliest, so it clears the bank only
after both halves have been read. One bank therefore serves back-to-back
events, and no copy by parity is needed. Because the clear is tied to the
start pulse, a bank left part-filled by a flush or holding a random state
after reset is cleared before it is used.

Vertex search
~~~~~~~~~~~~~

The search runs over the 256 window sums of 18 bits in two halves, one cycle
apart, through one tree with two compare levels per stage. The lower half
(bins 0 to 127) enters in cycle 34 and the upper half in cycle 35, both
straight from the histogram, so no snapshot register is needed. At each node
the entry of the upper bins wins only when its sum is strictly greater, so
the lowest bin wins a tie. The winner of the lower half is held for one cycle
and compared with that of the upper half by the same rule, which gives the
lowest b with the largest window sum over the whole range.

The first level compares the window sums of bins 2k and 2k + 1, which differ by
``h[2k + 2] - h[2k - 1]``. That level therefore compares two bins of the
histogram and runs beside the window adders, and the first stage holds one
adder and one compare level in series. The register after it keeps 32 entries.

The event is tagged when at least one kept track arrived in cycles 1 to 32,
whatever its weight. An event whose kept tracks all have weight 0 is tagged
with vertex bin 0, because every window sum is 0. An untagged event gets
vertex bin 0. The window is taken from ``sched_rank_cfg_i`` in cycle 34 and
travels with the result, so the egress applies the window of the event itself.

Note that the vertex bin is never 255. The window sum of bin 254 is never
smaller than that of bin 255 and a tie goes to the lower bin. For the same
reason a lone track in bin b gives vertex bin b - 1 when b > 0.

Vertex flag
~~~~~~~~~~~

The egress selects ``vertex_egress_result_i[parity]`` of its event. At the
header step it registers the bounds ``bin - window`` and ``bin + window`` as
10-bit signed values together with the found bit. Each track word then takes
its own bin from z0 and is primary when the event is tagged and the bin lies
within the bounds, which is ``|bin(z0) - vertex bin| <= vertex_window``. Empty
slots stay all zero.

Flush and reset
---------------

``flush_i`` stops the fill sequence and empties the search pipeline, so no
result is written for an event in flight. The results already written stay in
place. A track that the merger still presents in the cycle after a flush is
ignored, because tracks are taken only in cycles 1 to 32 of a running
sequence. Reset clears the control state and both results. The histogram and
the search registers are not reset, because the start pulse clears the
histogram and each search register is written before it is read.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Flops
   * - histogram, 256 x 16
     - 4,096
   * - first search stage, 32 x 26
     - 832
   * - argmax stages and lower-half winner, (8 + 2 + 1) x 26
     - 286
   * - fill stage, 4 x (1 + 8 + 10)
     - 76
   * - control and results
     - about 60

Timing
------

The unit is synthesized and timed on its own by ``make synth-unit
UNIT=bht_vertex``, and its cells, flops and slacks are given in the Synthesis
and timing section of the Bodmin-HT architecture. Synthesis keeps fewer flops
than the storage table lists, because most bin bits of the search registers
are constant. The worst path from an input runs from the q/pt of a track
through the weight table and the lane merge, which holds three narrow adders
in series. The histogram write is the deepest stage inside the unit: a bin
decode, the AND-OR of four merged weights and a 16-bit saturating add.

Checks
------

``bht_vertex_chk`` asserts that:

* a track arrives only in cycles 1 to 32 of a running sequence, or in the
  cycle after a flush
* no two lanes write the same bin in one cycle, and no track is written in
  the cycle of a clear or of the first half of the search
* the histogram equals a shadow histogram that adds the weights of the kept
  tracks by the specified rule, with saturation, in both cycles of the search
* the tag equals the presence of a kept track
* each of the 32 entries after the first search stage holds the lowest bin of
  the largest window sum in its group of four bins of the half, with that sum
* no window sum exceeds that of the written vertex bin, and no lower bin has an
  equal one
* an untagged result has bin 0

``bht_egress_chk`` asserts that the header carries the tag and the bin of the
event's result (both zero without the histogrammer) and that the vertex flag
of every track word follows the distance of the word's z0 bin to the vertex
bin.

Unit testbench
--------------

``dv/unit/vertex_hist`` drives ``bht_vertex`` and two ``bht_egress``, one built with
the histogrammer and one without, as the schedule and the merger do. Its own
model of the Vertex section predicts every result and every output word, and
the testbench compares them in every cycle. A result must change exactly in
cycle 39 of its event (``FillCycles`` + 7), and the output frames must match
word for word, apart from the trailer CRC, which is not checked here. A second
histogrammer, built with ``FillCycles`` = 144, takes up to 576 tracks, so a
bin can reach the saturation.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Outcome checked
   * - weight table
     - each of the 32 weight indices, with a q/pt of either sign in its range
       (-256 included), against a track of equal, one lower and one higher
       weight
     - the heavier bin wins, the lower bin on a tie
   * - bin edges
     - zero-weight tracks at the first and last z0 of the bins at the window
       bounds and one bin past them, windows 0, 1, 2 to 12 and 100 to 255,
       z0 of -1024 and 1023
     - every vertex flag
   * - range ends
     - tracks in bins 0 to 3 and 252 to 255, and bins 255 and 0 loaded so
       that a wrapped window would win
     - bins outside the range count as zero
   * - ties
     - equal clusters at separate bins, plateaus, all weights zero
     - lowest bin, tagged with bin 0
   * - untagged
     - events with no kept track after tagged events of the same parity
     - untagged, bin 0, old results replaced
   * - one bin
     - 128 tracks in two bins, four lanes in one bin in one cycle or one lane
       in one bin in consecutive cycles, sums equal or one apart, and 128
       tracks of weight 255 in one bin
     - exact sums up to 32,640
   * - empty entries
     - every other lane, or more, empty with its z0 in the bin of the kept
       tracks, below and above them in the lanes
     - empty entries add no weight
   * - configuration change
     - the same tracks under weights and windows that alternate between
       events, back to back and with gaps, random configuration between events
     - each event uses its own configuration
   * - saturation
     - a bin of 258 or 259 tracks of weight 255 against three bins of 65,534
       to 65,536, and 576 tracks in one bin (long fill)
     - the bin saturates at 65535 before the window sum
   * - random
     - about 300 events of 0 to 128 tracks around a vertex and spread over the
       range,
       default, small and random weights, back to back and with gaps
     - results and output words
   * - flush
     - a flush 1 to 73 cycles into an event, in the fill, in each cycle of
       the search, at the result write and in the frame
     - no result for the events in flight, older results kept, frames cut
   * - reset
     - reset of 1 to 6 cycles in mid-traffic, then a start pulse in the first
       cycle out of reset
     - results zero, links idle, the next event correct
