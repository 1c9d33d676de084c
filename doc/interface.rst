Bodmin-HT interface specification
=================================

Bodmin-HT finds tracks in tracker stubs with a Hough transform. Every 36 cycles
it takes one event of up to 288 stubs from 18 input links, finds track
candidates in eight sectors, fits them, and sends up to 128 tracks on four
output links. Nothing inside the block waits on data, so every event leaves a
fixed number of cycles after it arrives.

This document defines everything that can be seen at the ports and registers.
All numbers are for the default build parameters in ``bht_pkg``, and Reduced
size gives the sizes of the reduced compile. The unit documents describe how
the RTL reaches this behaviour.

Conventions
-----------

A cycle is one period of ``clk``. A signal "at cycle t" is sampled at the rising
edge that ends cycle t. Fixed-point values are two's complement where marked
signed. ``a >>> n`` is an arithmetic shift right, which rounds towards minus
infinity, and ``a >> n`` is a logical shift of an unsigned value. ``sat_n(x)``
clamps x to the range of an n-bit signed number. Multiplications and sums are
exact, with no intermediate truncation, unless a width is given.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 80 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``rx_valid_i``
     - in
     - 18
     - Input link word valid, one bit per link
   * - ``rx_ctrl_i``
     - in
     - 18
     - Input link word is a control word (header or trailer)
   * - ``rx_data_i``
     - in
     - 18 x 64
     - Input link word
   * - ``tx_valid_o``
     - out
     - 4
     - Output link word valid
   * - ``tx_ctrl_o``
     - out
     - 4
     - Output link word is a control word
   * - ``tx_data_o``
     - out
     - 4 x 64
     - Output link word
   * - ``PSEL``, ``PENABLE``, ``PWRITE``
     - in
     - 1 each
     - APB4 control
   * - ``PADDR``
     - in
     - 16
     - APB4 byte address, bits 1:0 ignored
   * - ``PWDATA``, ``PSTRB``, ``PPROT``
     - in
     - 32, 4, 3
     - APB4 write data, strobes, protection (ignored)
   * - ``PREADY``, ``PRDATA``, ``PSLVERR``
     - out
     - 1, 32, 1
     - APB4 response

The input and output links have no backpressure. An input link delivers at most
one word every other cycle. A valid word on the cycle right after a cycle with
``rx_valid_i`` high on the same link is ignored, whether or not that earlier
word was itself ignored. Cycles in reset do not count as such a cycle.

Reset
~~~~~

``rst_ni`` is synchronized inside the block and must stay low for at least
one cycle. A shorter low pulse is outside these rules, and the internal reset
may then end unresolved. The block is in reset while ``rst_ni`` is low and for
the first two rising edges after it rises, so the first cycle out of reset is
the third cycle with ``rst_ni`` high. In reset:

* ``tx_valid_o`` is low and ``tx_ctrl_o`` and ``tx_data_o`` are zero. Low
  ``rst_ni`` clears them asynchronously, so an output frame stops in the cycle
  the reset arrives.
* ``PREADY`` is low, so no APB transfer completes. A register access that is
  pending when reset ends completes in the first cycle out of reset, and a
  pending table access takes that cycle as its first access cycle.
* Input link words are ignored.
* Every event in flight is dropped. The timer is unlocked, all registers
  return to their reset values and every counter is zero.
* The geometry tables keep their content. A table write or write-back that
  is pending, or in its table cycle, when ``rst_ni`` falls either writes the
  whole entry with its check bits or leaves the entry as it was, and no other
  entry changes.

A header word in the first cycle out of reset, or in the next D - 1 cycles
(D, the skew budget, is 8), is never taken as the lock point, although it is
counted in the windows that the lock rule compares (see the event timer).

Input links
-----------

Each link carries one frame per event: a header, 16 stub words and a trailer,
18 words in 36 cycles. Words are sent on every other cycle.

.. list-table:: Header word (ctrl = 1)
   :header-rows: 1

   * - Bits
     - Field
   * - 63:60
     - Kind, ``0xA``
   * - 59:53
     - Reserved
   * - 52:48
     - Link ID, must equal the link's index 0 to 17
   * - 47:16
     - Reserved
   * - 15:0
     - Event ID

.. list-table:: Stub word (ctrl = 0)
   :header-rows: 1

   * - Bits
     - Field
   * - 63
     - Valid. A word with valid low is a null stub that fills an unused slot.
   * - 62:56
     - Module ID, local to the link
   * - 55:46
     - Strip, unsigned
   * - 45:41
     - Column, unsigned
   * - 40:36
     - Bend, signed, in half strips
   * - 35:0
     - Reserved

.. list-table:: Trailer word (ctrl = 1)
   :header-rows: 1

   * - Bits
     - Field
   * - 63:60
     - Kind, ``0xC``
   * - 59:32
     - Reserved
   * - 31:0
     - CRC-32 of the header and the 16 stub words

Reserved bits are ignored but covered by the CRC. A control word of any other
kind is neither a header nor a trailer.

CRC
~~~

Both directions use the same CRC-32: generator polynomial ``0x04C11DB7``,
initial value ``0xFFFFFFFF``, no reflection and no final inversion. Each 64-bit
word enters most significant bit first. The ctrl bit is not covered. For the
nine bytes ``"123456789"`` this CRC gives ``0x0376E6E7``.

Event timer
-----------

An event timer defines the period starts. Before it locks, no event is
processed and the output links are idle.

Lock
~~~~

Let t_ready be the first cycle out of reset (or of the unlocked timer after a
re-lock request) plus D. Headers from t_ready - D on are counted in the
windows W. For every cycle c at or after t_ready in which a header arrives on an
enabled link, let W(c) be the number of distinct enabled links whose headers
arrive in cycles c to c + D. A header counts for its link whatever its link ID
field holds, and a link counts as enabled when it is enabled in the active set
in the cycle its header arrives. The number of enabled links is taken in the
decision cycle. The timer locks to the first cycle c that meets all of these:

1. a header of an enabled link arrives at c, and c >= t_ready,
2. 2 W(c) is greater than the number of enabled links,
3. W(c) > W(c') for every cycle c' in c - D to c - 1 that also arrives with a
   header and is at or after t_ready - D,
4. W(c) >= W(c') for every cycle c' in c + 1 to c + D that arrives with a
   header.

The decision is made at cycle c + 2D. The period starts are then c + 36k for
k >= 1, so the first event processed is the one whose headers arrive from
c + 36. The headers at c itself are not processed. The lock counter counts
each lock.

While the timer is unlocked, a configuration commit applies at once (see
Configuration), so software can mask links that keep the timer from locking.
A re-lock request is a write of ``CTRL.RELOCK``. When its access completes at
cycle c, the timer is unlocked from cycle c + 3, t_ready is c + 3 + D, and
every event in flight is dropped as in a reset. A lock decision at cycle c + 1
is still taken and counted, and ``STATUS.LOCKED`` then reads 1 at c + 2 and 0
from c + 3. No decision is taken at c + 2. Output words up to cycle c + 2 are
sent as they would have been, and the output links are idle from cycle c + 3,
so a frame in progress is cut there. Input link words that arrive up to
cycle c + 2 belong to the dropped events and are never used, even a header
inside its window, and every link is idle from cycle c + 3. Registers, tables
and counters keep their values.

Period, header window and read times
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each period start T0 opens one event. Its header window is T0 to T0 + D.
Frame word k of a link (header k = 0, stub slots k = 1 to 16, trailer k = 17)
is read at T0 + D + 2k. A word is present at its read time if it arrived at or
before that cycle.

Receive rules
~~~~~~~~~~~~~

Each enabled link is handled by these rules.

1. A link is idle until a header arrives inside a header window. Words that
   arrive while the link is idle are dropped. A header outside every window is
   dropped too, and so is a header while the timer is unlocked. A link starts
   at most one frame per window, so a further header in the same window is
   dropped even when the first frame has already ended in a fault.
2. After its header, a frame's word k is the k-th valid word of the link.
3. For k from 1 to 16, a control word is a framing fault. For k = 17, any word
   other than a trailer is a framing fault. After a framing fault, or after
   word 17, the link is idle again. The faulty word is never taken as a new
   header.
4. If word k is not present at its read time, that is a timeout at k. The link
   becomes idle at that read time, so later words of that frame are dropped.
5. If the header is misaligned (below), the link becomes idle at the header
   read time and the frame is dropped.

A disabled link is ignored. Its headers count neither for the lock nor for the
event ID.

Event ID
~~~~~~~~

The headers of a period are those accepted in its window. Let V be the list of
their event IDs, counting only headers whose link ID matches their link. If one
ID occurs in more than half of V, it is the period's event ID. Otherwise the
event ID is the expected one, which is the previous period's ID plus one,
modulo 2^16. For the first period after a lock with no such majority, the ID of
the lowest-numbered link in V is used, or 0 if V is empty. When the event ID
differs from the expected one (never for the first period after a lock), the
event is marked resynchronized and the resynchronization counter counts it.

Link status
~~~~~~~~~~~

Every link gets one status per event, which is the first that applies:

.. list-table::
   :header-rows: 1

   * - Status
     - Condition
     - Stubs of that link in the event
   * - disabled
     - link masked off in this event's configuration
     - none, not an error
   * - missing
     - no header accepted in the window
     - none
   * - misaligned
     - header link ID differs from the link index, or event ID differs from
       the period's
     - none
   * - timeout
     - timeout at word k
     - slots 1 to k - 1
   * - framing
     - framing fault at word k
     - slots 1 to k - 1
   * - CRC error
     - trailer CRC differs from the CRC of the header and the 16 stub words
     - slots 1 to 16
   * - good
     - none of the above
     - slots 1 to 16

Stubs of a link with a CRC error, a timeout or a framing fault are used for
voting, because the fault is found after they are voted. The associator ignores
every stub whose link status is not good, so such a frame can add votes but no
stubs to a track. Each error status (missing, misaligned, timeout, framing, CRC
error) is counted per link, once per event.

Stub processing
---------------

This section gives the arithmetic from stub word to track, bit for bit.

Stub order
~~~~~~~~~~

The 18 links form nine pairs. Link L is member m = L mod 2 of pair p = L div 2.
Stub slot k of link L is in stub cycle u = 2 (k - 1) + m. Within an event the
stubs are ordered by stub cycle and then by pair. This intake order decides
truncation and which stubs the associator keeps. Null stubs, stubs of links
whose slot is not used (see Link status) and stubs dropped by the bend filter
take no place in it.

Geometry lookup
~~~~~~~~~~~~~~~

Each pair has a table of 256 entries of 64 bits, indexed by ``128 m + module``.

.. list-table:: Table entry
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 63
     - Enable
     - 1 = module in use
   * - 62:60
     - Layer
     - 0 to 6, 7 = not in use
   * - 59:48
     - Radius r
     - unsigned, radius units
   * - 47:34
     - Phi origin
     - unsigned, phi units
   * - 33:26
     - Phi pitch
     - unsigned, phi units per strip with 4 fraction bits
   * - 25:12
     - Z origin
     - signed, radius units
   * - 11:6
     - Z pitch
     - unsigned, radius units per column
   * - 5:0
     - Bend scale
     - signed

A radius unit is 0.5 mm and a phi unit is 2^-14 of the phi range that the block
covers. These units matter only for the testbench's detector description.

For a stub with strip s, column w and bend b:

* ``phi = (phi_origin + ((s * phi_pitch) >> 4)) mod 2^14``
* ``z = (z_origin + w * z_pitch)``, kept to 14 bits, two's complement
* ``e = b * bend_scale``, the q/pt estimate in column-value units with 4 fraction
  bits
* ``lo = e - bend_tol + 496`` and ``hi = e + bend_tol + 496``
* ``col_lo = max((lo + 31) >>> 5, 0)`` and ``col_hi = min(hi >>> 5, 31)``

Column c has the column value 2c - 31, so columns run from -31 to +31 in steps
of 2. The stub is dropped by the bend filter, and counted, when the entry's
enable is 0, its layer is 7, or ``col_lo > col_hi``.

Sectors
~~~~~~~

There are two phi sectors p and four eta sectors e. Sector index is 2e + p. A
stub with phi, z and r is sent to every sector of the product of these sets:

* phi sector 0 when ``phi < B + Mp``, and phi sector 1 when ``phi >= B - Mp``,
  where B is ``phi_boundary`` and Mp is ``phi_margin``
* eta sector e when ``512 z >= (t_e - Me) r`` (always true for e = 0) and
  ``512 z < (t_{e+1} + Me) r`` (always true for e = 3), where t_1 to t_3 are the
  signed ``eta_boundary`` fields and Me is ``eta_margin``

With margins below half the narrowest sector, a stub goes to at most four
sectors. The copy sent to a sector carries the local phi
``phi_local = phi - phi_origin[p]`` as a 15-bit signed value, together with z,
r, layer, ``col_lo``, ``col_hi``, its link number and its slot index.

Each sector accepts the first 72 copies of an event in intake order. Later
copies are truncated. They are counted per sector and set the sector's
truncation flag in the output header. Nothing else can drop a copy.

Hough bins
~~~~~~~~~~

Each sector has 32 columns c and 32 rows. For a stub with local phi f, radius r
and the event's field constant K:

* ``P = (K * r) >> 12``
* ``phi0(c) = 16 f - P (2c - 31)``, a value in 1/16 phi units
* ``row(c) = (phi0(c) >>> 12) + 16``, valid when it lies in 0 to 31
* ``residual(c) = (phi0(c) mod 4096) - 2048``

The stub votes in every column c with ``col_lo <= c <= col_hi`` and a valid
row. A vote ORs the stub's layer bit into the bin's 7-bit mask and adds one to
its 3-bit count, which saturates at 7. The layer count of a bin is the
population count of its mask. The same function defines membership in the
associator.

Peaks
~~~~~

Bins are compared in this order: rows upwards, and within a row columns from 31
down to 0. Bin (row r, column c) is a peak when its layer count is at least the
larger of 1 and ``peak_threshold``, is strictly greater than the layer counts
of (r - 1, c - 1), (r - 1, c), (r - 1, c + 1) and (r, c + 1), and is at least
those of (r, c - 1), (r + 1, c - 1), (r + 1, c) and (r + 1, c + 1). Bins outside
the array count as zero.

No two adjacent bins are both peaks, and every plateau (a connected set of
equal-count bins above threshold with no higher neighbour) gives at least one
peak. A plateau gives exactly one peak when each of its bins, except the first
in comparator order, touches an earlier bin of the plateau. This holds for
every plateau of one or two bins, for a 2 x 2 square and for the falling
staircase that one track draws, such as (10,4), (10,5), (9,6), (9,7), whose
only peak is (9,7). Other shapes can give two peaks. The crossing of two
tracks, {(10,10), (10,12), (11,11)}, gives the peaks (10,12) and (10,10).

The first 16 peaks in comparator order are the sector's candidates, numbered 0
to 15. When more peaks are found, the sector's overflow flag is set for the
event and counted.

Association
~~~~~~~~~~~

A stub belongs to candidate k when its link status is good, the candidate's
column c lies in ``col_lo`` to ``col_hi``, ``row(c)`` is valid and equals the
candidate's row. For each candidate and layer, the first two member stubs in
intake order are kept, each with ``residual(c)`` and z. The association mask
holds the layers with at least one kept stub.

Track parameters without the estimator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the arithmetic of the build without the estimator. A candidate whose
association mask has fewer than ``min_layers`` layers is rejected and counted
as a fit reject. A candidate with an empty association mask is always rejected
in this way. Otherwise, with candidate row r_b and column c_b in phi sector
p:

* ``qpt = 8 (2 c_b - 31)``
* ``phi0 = phi_origin[p] + 256 (r_b - 16) + 128``, a signed 16-bit value
* i and j are the lowest and highest layers of the association mask, and
  z_i and z_j the z of the first kept stub of each
* if i = j, ``tanl = 0`` and ``z0 = sat_11(z_i)``
* otherwise ``tanl = sat_12(((z_j - z_i) * RECIP[i][j]) >>> 11)`` and
  ``z0 = sat_11(z_i - ((R_i * tanl) >>> 9))``
* mask is the association mask, quality is its population count, and count is
  the bin's count

R_i is the nominal radius of layer i and ``RECIP[i][j] = round(2^20 / (R_j -
R_i))``, rounding halves up. Both are build constants:

.. list-table:: Nominal layer radii
   :header-rows: 1

   * - Layer
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
   * - Radius (radius units)
     - 400
     - 600
     - 840
     - 1120
     - 1440
     - 1800
     - 2160

Track estimator
~~~~~~~~~~~~~~~

In the default build, each candidate is fitted instead. The inputs are its
kept stubs, each with residual y and z.

1. First estimate. U is the set of layers with exactly one kept stub, n_U its
   size, and y_l the residual of the one stub of layer l in U. The line (i, o)
   through two layers i < o of U has the slope
   ``s = (y_o - y_i) * RECIP[i][o]``, with the layer-pair table RECIP of the
   build without the estimator (``round(2^20 / (R_o - R_i))``), and gives every
   layer l the estimate ``m_l = y_i + ((s * (R_l - R_i)) >>> 20)``. This
   arithmetic is signed and exact, with no saturation. Let i1 and i2 be the
   lowest and the second lowest layer of U, and o1 and o2 the highest and the
   second highest (with n_U = 3, i2 and o2 are both the middle layer). When
   n_U = 2, the estimates come from line A = (i1, o1). When n_U >= 3, there are
   three sets of estimates, from line A, from line B = (i2, o1) and from line
   C = (i1, o2). When n_U = 1, every m_l is the residual of that one stub. When
   n_U = 0, every m_l is 0.
2. Selection. For one set of estimates, the stub with the smaller
   ``|y - m_l|`` is kept in each layer l, the first on a tie, and the layer is
   dropped when that value exceeds ``residual_cut``. With n_U >= 3 the
   selection is made for each of the three lines. The cost of a line is the
   sum, over the layers that hold at least one kept stub, of
   ``min(|y - m_l|, residual_cut + 1)``, taken with the nearer stub of the
   layer (the first on a tie). The line with the smallest cost is used, A
   before B before C on a tie. With n_U <= 2 the one set of estimates of step
   1 is used. F is the set of layers left by the selection used, and n its
   size.
3. A candidate with n < 2 or n < ``min_layers`` is rejected and counted as a
   fit reject.
4. Over F, with the nominal radii R: ``S1 = sum R``, ``S2 = sum R^2``,
   ``Sy = sum y``, ``Sry = sum R y``, ``Sz = sum z``, ``Srz = sum R z``,
   and ``DR[F] = round(2^40 / (n S2 - S1^2))``, a constant table indexed by F.
5. ``a = ((S2 Sy - S1 Sry) * DR[F]) >>> 40`` and
   ``b = ((n Sry - S1 Sy) * DR[F]) >>> 30``.
6. ``z0 = sat_11(((S2 Sz - S1 Srz) * DR[F]) >>> 40)`` and
   ``tanl = sat_12(((n Srz - S1 Sz) * DR[F]) >>> 31)``.
7. ``chi2 = min(4095, (sum over F of (y - a - ((b R) >>> 10))^2) >> 8)``.
   A candidate with ``chi2 > chi2_cut`` is rejected and counted as a fit
   reject.
8. ``qpt = sat_9(8 (2 c_b - 31) + ((b * qpt_gain) >>> 19))`` and
   ``phi0 = phi_origin[p] + 256 (r_b - 16) + ((2048 + a) >>> 4)``.
9. quality is n less one when ``chi2 > chi2_cut >> 2`` and less one more when
   ``chi2 > chi2_cut >> 1``, but never below 0. mask is F and count is the
   bin's count.

``qpt_gain`` should be set to ``round(2^24 / K)``.

Ownership and duplicates
~~~~~~~~~~~~~~~~~~~~~~~~

Overlap copies let two, three or four sectors find the same track. The
duplicate remover normally keeps one of them and drops the others.

Every stub has an identity within its event, made of its link L and its slot
index k - 1 (0 to 15), and every sector copy of the stub carries it. A fitted
track carries the identity of one stub in each layer of its mask. In the
estimator build it is the stub kept by the selection (step 2 of the
estimator). Without the estimator it is the first kept stub of the layer.

A fitted track is a candidate that is not a fit reject. Two fitted tracks are
duplicates when their eta sectors differ by at most one and the number of
layers that hold the same stub identity in both tracks, s, is at least 2 and
at least half the layer count of the track with fewer layers: ``s >= 2`` and
``2 s >= min(n_X, n_Y)``, where n is the population count of a track's mask.
With masks of 4 to 7 layers this asks for 2 shared layers at 4 layers, 3 at 5
and 6, and 4 at 7. Tracks of one sector are compared too, because one track
can give two peaks in one sector that are not adjacent in the Hough array.

Copies of one track share most of their stubs, while distinct tracks rarely
share more than two, so the threshold follows the length of the shorter track
instead of being a fixed count.

A track from sector 2e + p is owned when its phi0 (signed, before wrapping)
lies in its own phi sector, ``phi0 < phi_boundary`` for p = 0 and
``phi0 >= phi_boundary`` for p = 1, and its tanl lies in its own eta sector,
``tanl < t_1`` for e = 0, ``t_e <= tanl < t_{e+1}`` for e = 1 and 2, and
``tanl >= t_3`` for e = 3. It lies inside its guard band when the same test
passes with every boundary moved outwards by the overlap margin:
``phi0 < phi_boundary + phi_margin`` for p = 0,
``phi0 >= phi_boundary - phi_margin`` for p = 1,
``tanl >= t_e - eta_margin`` for e >= 1 and ``tanl < t_{e+1} + eta_margin``
for e <= 2. All these comparisons are exact and signed. The outer phi edges
of the block are not checked.

Track X beats track Y when X has the higher quality, or when their quality is
equal and X is owned and Y is not, or when their quality and ownership are
equal and the address of X (16 s + k, see Ranking) is lower. This order is
total, so of two duplicates exactly one beats the other. A fitted track is
dominant when none of its duplicates beats it. A fitted track is kept, and
leaves the block, when

* it has no duplicate and lies inside its guard band, or
* it has at least one duplicate and no dominant duplicate beats it.

Every other fitted track is dropped. A track without a duplicate that lies
outside its guard band is counted as an ownership drop, and every other
dropped track is counted as a duplicate removal. In a set of tracks that are
all duplicates of each other exactly one is kept. In a chain where X beats
its duplicate Y and Y beats its duplicate Z, but X and Z are not duplicates,
X and Z are kept and Y is dropped, because the only track that beats Z is not
dominant.

The rule looks only one step along a chain, so in a chain of four tracks
W, X, Y and Z, where W beats X, X beats Y and Y beats Z and only neighbours in
the chain are duplicates, W, Y and Z are kept and X is dropped. The
duplicates Y and Z then both leave the block.

Ranking
~~~~~~~

Each kept track has the address 16 s + k, from its sector s and candidate k.
Its rank is the number of kept tracks of higher quality plus the number of kept
tracks of equal quality at a lower address. Rank r is sent on output link
``r mod 4`` in track slot ``r div 4``.

Vertex
~~~~~~

In builds with the vertex histogrammer, every kept track adds the weight
``vertex_weight[min(31, |qpt| >> 3)]`` to bin ``(z0 + 1024) >> 3`` of a
256-bin histogram. Each bin saturates at 65535. The window sum of bin b is the
sum of bins b - 1, b and b + 1, with bins outside the range counting as zero.
The vertex bin is the b with the largest window sum, the lowest b on a tie.
The event is tagged when at least one track is kept. A track is primary when
its own bin lies within ``vertex_window`` bins of the vertex bin. Without the
histogrammer the event is untagged and every vertex flag is 0.

At the reduced size of ``rtl/bht_reduced.f`` the histogram has 32 bins and a
track adds its weight to bin ``(z0 + 1024) >> 6``. Saturation, window sums and
the tie rule are as above over bins 0 to 31. The header carries ``8 b + 4`` for
the peak bin b, which is the full-size bin at the centre of b, and a track is
primary when ``|((z0 + 1024) >> 3) - (8 b + 4)| <= vertex_window``. An untagged
event carries bin 0.

Output links
------------

Each output link sends one frame per event: a header, 32 track slots and a
trailer on 34 consecutive cycles, then two idle cycles. All four links send in
the same cycles. An event with no tracks still sends its frames. The frames of
event T0 end with the trailer at cycle T0 + L.

.. list-table:: Output header word (ctrl = 1)
   :header-rows: 1

   * - Bits
     - Field
   * - 63:60
     - Kind, ``0xA``
   * - 59:44
     - Event ID
   * - 43
     - Vertex tagged
   * - 42:35
     - Vertex bin, 0 when untagged
   * - 34:27
     - Overflow flag of sector s in bit 27 + s
   * - 26:19
     - Truncation flag of sector s in bit 19 + s
   * - 18
     - Resynchronized
   * - 17:0
     - Link error of link L in bit L, set when its status is neither good nor
       disabled

.. list-table:: Track word (ctrl = 0)
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 63
     - Valid
     - 0 in an empty slot, whose word is all zero
   * - 62:54
     - q/pt
     - signed, 1/8 column-value units
   * - 53:40
     - phi0
     - phi units, ``phi0 mod 2^14``
   * - 39:28
     - tan lambda
     - signed, 9 fraction bits
   * - 27:17
     - z0
     - signed, radius units
   * - 16:10
     - Layer mask
     -
   * - 9:7
     - Quality
     -
   * - 6
     - Vertex flag
     - 1 = primary
   * - 5:3
     - Sector
     -
   * - 2:0
     - Bin count
     - the peak bin's stub count

.. list-table:: Output trailer word (ctrl = 1)
   :header-rows: 1

   * - Bits
     - Field
   * - 63:60
     - Kind, ``0xC``
   * - 59:49
     - Reserved, 0
   * - 48
     - Table error, set when a stub of the event was dropped for an
       uncorrectable geometry table entry (see Upset protection)
   * - 47:40
     - Tracks in the event, all links
   * - 39:38
     - Reserved, 0
   * - 37:32
     - Tracks on this link
   * - 31:0
     - CRC-32 of the header and the 32 track slots

Latency
~~~~~~~

The latency L runs from the period start T0 to the cycle of the trailer. It is
the same for every event of a build, whatever its occupancy, truncation or link
errors.

.. list-table::
   :header-rows: 1

   * - Build
     - L (cycles)
   * - with the estimator
     - 315
   * - without the estimator
     - 298
   * - reduced size (``rtl/bht_reduced.f``), with the estimator
     - 167
   * - reduced size (``rtl/bht_reduced.f``), without the estimator
     - 150

All are within the required 320 cycles. The reduced figures apply to that
compile only (see Reduced size). The budget, stage by stage, is given in the
Schedule section of the Bodmin-HT architecture.

Registers
---------

All registers are 32 bits wide. Reserved bits read as zero and ignore writes.

Access rules
~~~~~~~~~~~~

* An access to a register or to an unmapped address, a table write refused
  for its ``PSTRB`` and a high-word table write refused for an empty holding
  register complete in their first access cycle.
* A table access waits, with ``PREADY`` low, for a free table cycle (below).
  Let a be its first access cycle and f the first free cycle of its pair
  after a. A table write completes at f + 1 and a table read at f + 3. The
  table is busy for at most 32 cycles in a row, so f is at most a + 33. A
  table write therefore takes from three to 35 access cycles and a table read
  from five to 37.
* ``PSLVERR`` is set, and the access has no effect, for an unmapped address,
  a write to a read-only register, and a write whose ``PSTRB`` is not
  ``0b1111``. It is also set for a high-word table write while the holding
  register is empty (see Geometry table access), for a table read of an
  uncorrectable entry and for a table write whose held data word has an
  uncorrectable error (see Upset protection). A failed read returns zero.
* ``PPROT`` is ignored.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
     - Reset
   * - 0x0000
     - ID
     - RO
     - ``0x42485401``
     - constant
   * - 0x0004
     - BUILD
     - RO
     - 0: estimator present, 1: vertex histogrammer present, 15:8: D,
       31:16: L
     - constant, ``0x013B0803`` in the default build
   * - 0x0008
     - CTRL
     - WO, reads 0
     - 0: COMMIT, 1: RELOCK, 2: CLEAR_COUNTERS. Writing 1 starts the action.
       With several bits set, the commit is taken first, then the re-lock,
       then the clear.
     - 0
   * - 0x000C
     - STATUS
     - RO
     - 0: LOCKED, 1: COMMIT_PENDING, 31:16: EVENT_ID
     - 0
   * - 0x0010
     - SCRUB
     - RW
     - 0: ENABLE, the table scrubber runs while it is 1
     - 0
   * - 0x0014
     - TABLE_ERROR
     - RO
     - 7:0: INDEX, 11:8: PAIR, 31: VALID. The latest uncorrectable find.
     - 0
   * - 0x0100 to 0x013C
     - staging set
     - RW
     - see Configuration
     - see Configuration
   * - 0x0200 to 0x023C
     - active set
     - RO
     - the committed values, same layout
     - as the staging set
   * - 0x0400 + 32 L + 4 k
     - link error counters
     - RO
     - link L = 0 to 17, k = 0 missing, 1 misaligned, 2 timeout, 3 framing,
       4 CRC error
     - 0
   * - 0x0800 + 4 s
     - truncation counters
     - RO
     - truncated copies of sector s = 0 to 7
     - 0
   * - 0x0820 + 4 s
     - overflow counters
     - RO
     - events with a peak overflow in sector s
     - 0
   * - 0x0840
     - bend-filter drops
     - RO
     - stubs
     - 0
   * - 0x0844
     - fit rejects
     - RO
     - candidates
     - 0
   * - 0x0848
     - ownership drops
     - RO
     - tracks
     - 0
   * - 0x084C
     - events
     - RO
     - events processed
     - 0
   * - 0x0850
     - resynchronizations
     - RO
     - events
     - 0
   * - 0x0854
     - locks
     - RO
     - locks of the event timer
     - 0
   * - 0x0858
     - duplicate removals
     - RO
     - tracks
     - 0
   * - 0x085C
     - table corrections
     - RO
     - completed write-backs
     - 0
   * - 0x0860
     - uncorrectable finds
     - RO
     - table reads of an uncorrectable entry
     - 0
   * - 0x0864
     - table drops
     - RO
     - stubs dropped for an uncorrectable entry
     - 0
   * - 0x0868
     - scrub sweeps
     - RO
     - completed sweeps, summed over the nine pairs
     - 0
   * - 0x086C
     - corrected upsets
     - RO
     - cycles in which a copy of a protected register differed
     - 0
   * - 0x4000 + 0x800 p + 8 i
     - geometry table, low word
     - RW
     - bits 31:0 of entry i = 0 to 255 of pair p = 0 to 8
     - not reset
   * - 0x4004 + 0x800 p + 8 i
     - geometry table, high word
     - RW
     - bits 63:32 of entry i of pair p
     - not reset

Every address outside the ranges above is unmapped, and so is a link counter
address with L above 17 or k above 4. Counters are 16 bits wide, saturate at
65535 and read in bits 15:0.

``STATUS.LOCKED`` is 1 from the cycle after the lock decision until the timer
unlocks. ``STATUS.COMMIT_PENDING`` is 1 while a commit waits for a period
start. A read of ``STATUS`` that completes at cycle c returns in
``EVENT_ID`` the event ID of the latest event with T0 + D + 41 <= c
(T0 + D + 21 at the reduced size). An event dropped by a reset or a re-lock
before that cycle leaves the field unchanged, and a re-lock keeps its value.

Configuration
~~~~~~~~~~~~~

.. list-table:: Staging set
   :header-rows: 1

   * - Offset
     - Fields
     - Reset
   * - 0x00
     - 17:0 ``link_enable``
     - all ones
   * - 0x04
     - 15:0 ``K``, 23:16 ``bend_tol``, 26:24 ``peak_threshold``,
       30:28 ``min_layers``
     - 7000, 32, 5, 4
   * - 0x08
     - 13:0 ``phi_boundary``, 27:16 ``phi_margin``
     - 8192, 512
   * - 0x0C
     - 13:0 ``phi_origin[0]``, 29:16 ``phi_origin[1]``
     - 4096, 12288
   * - 0x10
     - 11:0 ``eta_boundary`` t_1, 27:16 t_2 (signed, 9 fraction bits)
     - -512, 0
   * - 0x14
     - 11:0 t_3, 27:16 ``eta_margin`` (unsigned, 9 fraction bits)
     - 512, 64
   * - 0x18
     - 11:0 ``residual_cut``, 27:16 ``chi2_cut``
     - 1024, 4095
   * - 0x1C
     - 15:0 ``qpt_gain``, 23:16 ``vertex_window``
     - 2397, 4
   * - 0x20 to 0x3C
     - ``vertex_weight[4j + n]`` in bits 8n + 7:8n of word j
     - 32 - index

Software writes the staging set and then writes ``CTRL.COMMIT``. While the
timer is locked, the commit is pending until the next period start and the
event of that period, and every later one, is processed with the staging values
as they are at that period start. A commit whose access completes at cycle c
therefore applies to the events with T0 > c, and a staging write completing at
cycle c is included when c < T0. Every event is processed with one set from
start to end, however often commits arrive, even in consecutive periods.
While the timer is unlocked, a commit copies the staging set to the active set
at once. A commit still pending when a re-lock unlocks the timer stays pending
and applies at the first period start after the next lock. A commit written
while unlocked does not cancel it, so ``COMMIT_PENDING`` stays set and the
staging set is copied again at that period start.

The reset values are no operating point for track finding. A stub votes at the
column centres only, so for a track between two centres the votes of layers 0
and 6 lie up to (P_6 - P_0) / 16 phi units apart, where P_l is P at the
nominal radius of layer l. That is 84 phi units at K = 3140 and 188 at the
reset K of 7000, against a row of 256, so the efficiency falls as K grows. A
track at the edge of the array (column value 31 or -31) bends by
31 x 2160 K / 2^16 phi units at layer 6, which a ``phi_margin`` can cover only
for K up to 4007.

Geometry table access
~~~~~~~~~~~~~~~~~~~~~

A pair's table is busy in the 32 stub cycles of each event and free in the
four cycles between events and whenever the timer is unlocked. A low-word
write only stores the word in a holding register, one for the whole block,
and completes at once. A high-word write writes the whole entry, the held low
word and the new high word, in one free cycle, so a lookup sees the old entry
or the new one and never a mix. A reset empties the holding register and a
low-word write fills it. A high-word write while it is empty writes nothing
and completes with ``PSLVERR``. That includes a high-word write that the
master holds over a reset, and software then writes both halves again. A
read takes the whole entry in one free cycle and returns the addressed half
one cycle later than a write would complete (see Access rules).

A table write whose access completes at cycle c is used by every event with
``T0 >= c - D - 8`` and by no earlier event.

Upset protection
~~~~~~~~~~~~~~~~

Every table entry is stored with 8 check bits of a (72,64) Hsiao code, which
corrects one wrong bit in the 72 and detects two. Bits 71:64 hold the check
bits and bits 63:0 the entry. Data bit i has the i-th odd-weight 8-bit column
in ascending numeric order, the 56 columns of weight 3 first and then the first
8 of weight 5 (``0x1F``, ``0x2F``, ``0x37``, ``0x3B``, ``0x3D``, ``0x3E``,
``0x4F``, ``0x57``), and check bit j has the column with only bit j set. Check
bit j is the XOR of the data bits whose column has bit j set. The syndrome is
the stored check bits XOR those computed from the stored entry.

Every table read has one of three outcomes. No error is a zero syndrome. A
single-bit error is a syndrome equal to one column, and the entry with that bit
inverted is used. Any other syndrome is uncorrectable.

.. list-table::
   :header-rows: 1

   * - Read
     - No error
     - Single-bit error
     - Uncorrectable
   * - lookup
     - entry used
     - corrected entry used, write-back queued
     - stub dropped and counted, event flagged, find counted and recorded
   * - scrub read
     - nothing
     - write-back queued
     - find counted and recorded
   * - APB table read
     - entry returned
     - corrected entry returned, write-back queued
     - ``PSLVERR``, zero returned, find counted and recorded

A read takes one table cycle f, and its outcome is known at f + 2. A lookup
dropped for an uncorrectable entry takes no place in the stub order, is counted
in the table drops (not in the bend-filter drops) and sets the table error bit in every output trailer of its
event. Frames of an event without such a drop are the same as without upset
protection. An uncorrectable find sets ``TABLE_ERROR`` to its pair and index
with ``VALID`` set. Of finds in the same cycle, the lowest pair is recorded.
``CTRL.CLEAR_COUNTERS`` clears ``TABLE_ERROR`` with the counters, and a clear
in the cycle of a find wins. An
uncorrectable entry is never written back, so software must rewrite it, and
until then every lookup of it is dropped.

Each pair holds at most one write-back, the corrected entry and its index. A
single-bit error found at f + 2 queues a write-back unless one is already
pending in cycle f + 2 (including one that writes in that cycle), or an APB table write or a write-back wrote the same
entry in cycle f + 1 or f + 2. A pending write-back takes the first free cycle
from f + 3 on that no APB table access takes, writes the corrected entry with
new check bits and is counted in the table corrections. The held entry is
checked before it is written, and a held entry with any error is dropped
without a write or a count, still taking its free cycle. An APB table write to
the entry of a pending write-back cancels it, unless the write itself is
dropped for an uncorrectable held word.

A pair's free cycles are taken in this order: an APB table access, then the
pending write-back, then a scrub read. An APB table access takes only its table
cycle f, so the cycle after it is free for a write-back or a scrub read. While ``SCRUB.ENABLE`` is 1, the
scrubber of each pair reads one entry in every free cycle that neither of the
others takes. Its pointer starts at entry 0 after reset and steps to the next
entry, wrapping from 255 to 0, with every scrub read. A scrub read of entry 255
completes a sweep, which the sweep counter counts. With no APB table traffic a
pair's table is swept every 64 event periods while the timer is locked and
every 256 cycles while it is unlocked. A write of ``SCRUB`` that completes at
cycle c takes effect for scrub reads from cycle c + 1. Clearing ``ENABLE``
stops the scrubber and keeps its pointer.

A table write whose held data word has a single-bit error writes the corrected
entry. One with an uncorrectable error writes nothing and completes with
``PSLVERR``. It is not counted as a find.

A re-lock whose access completes at cycle c makes no lookup from cycle c + 2
on. Lookups up to c + 1 are made, and the re-lock drops those in flight with
their table drops and trailer flags, but not their finds, which are counted,
recorded and queue a write-back as for any read. The scrubber, a pending
write-back and a pending table access are not affected by a re-lock.

The staging and active sets, ``COMMIT_PENDING``, ``SCRUB``, the low-word
holding register and its full flag, the pending APB table access (its valid
bit, direction, pair and index) and each pair's pending write-back (valid bit
and index), the event
timer's lock and phase state, its cycles since release and its re-lock, lock
and period start pulses, the aligner's expected event ID and first-event flag,
the schedule's phase, live slots and event numbering, the positions,
end-of-window mark, counts and head valid bits of the sector intake FIFOs and
the reset synchronizer are held in three copies. The value used is their majority, so an upset of one copy has no
effect, and it is repaired in the next cycle. The data of a pending table
access or write-back is held as a 72-bit code word. The corrected-upset
counter counts every cycle in which a copy of at least one protected register
differs from the other two, so one upset is counted once. The chains of the
reset synchronizer can leave reset one cycle apart when ``rst_ni`` rises near
a clock edge, and that is not counted.

A count of the table corrections, uncorrectable finds, table drops and scrub
sweeps, and ``TABLE_ERROR``, includes every table read and write-back at cycle
f when the register read completes at f + 12 or later. The corrected-upset
counter includes an upset that first shows at cycle u when the read completes
at u + 4 or later. These counters saturate and clear as the others.

The protection assumes one upset at a time. Two upsets in the copies of one
bit, or in two bits of one table word, before the first is repaired are not
covered, because the layout does not place the copies or the bits of a word
apart.

State that outlives an event
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The table lists every group of state that keeps a value from one event into a
later one. An upset of one bit at cycle u in a group with a bound of n events
is gone within n events: every event with T0 > u + 36 n leaves the block
exactly as it would without the upset, whatever its traffic and link faults.
From then on every register other than the
counters and ``TABLE_ERROR`` reads as without the upset. Events with an earlier
T0 can differ only in the way the last column says. An upset of one copy of a
group held in three copies changes no output and no register, and the
corrected-upset counter counts it once. Counters and ``TABLE_ERROR`` are
statistics, so an upset there changes the value read until software clears it
(or, for ``TABLE_ERROR``, until the next find). State that is rewritten in
every cycle, such as pipeline registers and one-cycle pulses, is not listed.
An upset there affects the events in flight, and a pulse that starts an action
(a re-lock, a period start, a unit start) has the effect of that action.

.. list-table::
   :header-rows: 1

   * - State
     - Protection
     - Bound
     - Events that can differ, and how
   * - geometry table entries
     - code, scrubber and write-back
     - no effect
     - One wrong bit changes no output and is counted once in the table
       corrections when written back. Two wrong bits in one entry are not
       covered (see above).
   * - pending write-back of each pair: valid bit and index
     - three copies, entry held as a code word and checked before the write
     - no effect
     -
   * - scrub pointer of each pair
     - none
     - 0
     - No event. Entries are skipped or checked twice in one sweep, so the
       sweep counter can count one sweep early or late.
   * - staging and active sets, ``COMMIT_PENDING``, ``SCRUB``, low-word
       holding register and its full flag, pending APB table access (valid
       bit, direction, pair, index)
     - three copies, table access data held as a code word
     - no effect
     -
   * - reset synchronizer
     - three chains, the internal reset is their majority
     - no effect
     -
   * - event timer: lock state, period phase, live read state, cycles since
       release, and its re-lock, lock and period start pulses
     - three copies
     - no effect
     -
   * - aligner: expected event ID and first-event flag
     - three copies
     - no effect
     -
   * - event timer: lock-rule history (header rows and windows)
     - none
     - 0
     - No event while the timer is locked, because the history is used only
       while it is unlocked
   * - schedule: phase, live slots and event index
     - three copies
     - no effect
     -
   * - sector intake FIFOs: pointers, end-of-window mark, fill counts and
       head valid bits
     - three copies
     - no effect
     -
   * - link receiver: elastic buffer pointers and fill count, frame state
       (in frame, word index, header taken). Aligner: per-link read state
       (active, status, misaligned)
     - none
     - 2
     - That link's status and stubs. The link is back in step from its next
       header, including when it later times out or misses a frame.
   * - link receiver: elastic buffer words and CRC register
     - none
     - 0
     - The status or stubs of that link in the event whose frame the word
       belongs to
   * - sector intake FIFO entries (stub copies with their event tag) and head
       registers
     - none
     - 1
     - The stubs, votes and truncation of the event that the copy belongs to
       and of the next event
   * - configuration, descriptor and table error flag carried with each
       event (schedule slots and unit copies), link enable of the aligner
     - rewritten every period
     - 0
     - The event that carries the copy
   * - stub stores, accumulator banks, peak lists, candidate-stub buffers,
       merger and vertex buffers, output frame CRC
     - rewritten or cleared for every event
     - 0
     - The event whose data the state holds
   * - per-event control: unit sequencers, distributor accepted counts and
       truncation flags, scan row, associator and estimator context copies,
       egress frame step and parity
     - reloaded at every event start
     - 1
     - The events in flight and the next event
   * - ``STATUS.EVENT_ID``
     - none
     - 1
     - No output. The field reads wrong until the next event's descriptor.
   * - counters and ``TABLE_ERROR``
     - none, statistics
     - until cleared
     - No output. The value read changes until it is cleared.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Table write and a lookup of the same entry
     - cannot meet, writes use free cycles only
   * - Commit and a period start in the same cycle
     - the commit applies from the following period
   * - Two commits in consecutive periods
     - each event uses the staging values at its own period start
   * - Counter clear and an increment in the same cycle
     - the clear wins and the increment is lost
   * - Re-lock request during an event
     - the event and all others in flight are dropped. The counter increments
       that they made before the drop are kept, and which of them were made
       by then is free
   * - Staging write and a commit taking effect in the same cycle
     - the write is not included, it applies with the next commit
   * - Register read in the cycle a commit takes effect
     - the order is free, old or new value of the active set and of
       COMMIT_PENDING
   * - APB table write to the entry of a pending write-back
     - the write-back is cancelled and the APB data is kept
   * - APB table write to an entry whose read is in the decoder
     - the read's find queues no write-back
   * - APB table access, write-back and scrub read in one free cycle
     - the APB access takes the cycle, then the write-back, then the scrub
       read, each in a later free cycle
   * - Two finds of one entry
     - the first queues the write-back and the second queues nothing. A find
       whose read precedes the write-back by one or two cycles is cancelled
   * - A find while a write-back of another entry is pending
     - nothing is queued, and the scrubber finds the entry on a later sweep
   * - Commit while one copy of the staging set is upset
     - the majority is committed
   * - Reset during a scrub sweep or a pending write-back
     - the write-back writes the whole entry or is dropped (see Reset), the
       scrub pointer returns to entry 0 and ``SCRUB`` to 0
   * - Re-lock during a scrub sweep or a pending write-back
     - neither is affected
   * - Counter read while events are in flight
     - the value is exact only for events whose increments are complete.
       An event's increments are complete L cycles after its period start.

Build options
-------------

``EstimatorEnable`` and ``VertexEnable`` leave out the track estimator and the
vertex histogrammer. The BUILD register reports both. The builds differ only as
described in Track parameters without the estimator, Vertex and Latency.

Reduced size
------------

The file list ``rtl/bht_reduced.f`` compiles a reduced size of the block for
the formal proofs, the layout of units and a few top-level tests. It keeps the
ports, the register map, every word format and fixed-point format, the 18
links, the eight sectors and the seven layers. The sizes below change, and
every rule of this document applies with the reduced figure in place of the
full one.

.. list-table::
   :header-rows: 1

   * - Size
     - Full
     - Reduced
   * - stub words per input frame
     - 16
     - 6
   * - event period (cycles)
     - 36
     - 16
   * - skew budget D
     - 8
     - 4
   * - copies accepted per sector and event
     - 72
     - 32
   * - Hough columns and rows
     - 32 and 32
     - 8 and 8
   * - candidates per sector
     - 16
     - 4
   * - track slots per output frame
     - 32
     - 8
   * - vertex histogram bins
     - 256
     - 32

The constants of the bin arithmetic follow the array. With C columns and N
rows:

* the bend filter adds ``16 (C - 1)`` to ``lo`` and ``hi`` in place of 496 and
  clips ``col_hi`` at C - 1,
* column c has the column value 2c - (C - 1), and peaks are compared with
  columns from C - 1 down to 0,
* ``row(c) = (phi0(c) >>> 12) + N / 2``,
* a bin centre gives ``qpt = 8 (2 c_b - (C - 1))`` and the phi0 term
  ``256 (r_b - N / 2)``, in both builds.

At the reduced size C and N are 8, so the bend filter adds 112 and the row
offset is 4. An output frame is a header, 8 track slots and a trailer on 10
cycles, followed by six idle cycles.
