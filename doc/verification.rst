Bodmin-HT verification
======================

The top-level testbench drives ``bht_top`` through its pins only. Every input
word, APB access and reset edge is also given to a transaction-level reference
model written from the interface specification. Every output word is compared
with the model's prediction in the cycle it appears, and so is every register
read whose value the model can predict exactly (see Tests).
The testbench does not look inside the design. Unit testbenches under
``dv/unit`` and the bound checkers under ``dv/sva`` cover the units on their own.

Environment
-----------

The testbench is class-based SystemVerilog and runs under Verilator. It lives in
``dv/tb``. The top module ``tb_top`` takes the build parameters
``EstimatorEnable`` and ``VertexEnable``, generates the clock, instantiates
the block and starts the test named by ``+TEST``. Every run starts from random
initial state (``+verilator+rand+reset+2``) with assertions enabled, and the
checkers of ``dv/sva`` are bound through ``dv/tb/files.f``.

.. list-table::
   :header-rows: 1

   * - Component
     - Function
   * - Cycle loop (``bht_env``)
     - Counts cycles, drives all inputs half a cycle before the rising edge and
       samples all outputs just before it, feeds the model in cycle order,
       asserts reset for the scheduled intervals and ends a hung run with
       ``$fatal`` (cycle watchdog).
   * - Link PHYs (``bht_link_phy``)
     - One word every other cycle on each of the 18 links, a skew per link, and
       per-frame faults: CRC error, missing frame, frame shifted late or early,
       misaligned event ID, wrong link ID, gap in mid-frame (timeout), control
       word in a stub slot and stub word in the trailer slot. A frame that
       starts before the previous frame of its link has ended cuts that tail.
       Idle cycles carry random data.
   * - APB master (``bht_apb_master``)
     - Setup and access phases with random ``PPROT``, any ``PSTRB``, back-to-back
       or spaced transfers, wait states and ``PSLVERR`` checks. The cycle loop
       checks that every table access completes at the cycle the model gives
       from its table cycle f (f + 1 for a write, f + 3 for a read).
   * - Output monitor (``bht_out_monitor``)
     - Decodes the four output links with its own serial CRC-32, checks framing,
       empty slots, trailer counts, the reserved trailer bits, the table error
       bit (the same on all four links), the spread of ranks over the links
       and the ranking order (quality, then sector).
   * - Scoreboard (``bht_scoreboard``)
     - Compares every output word of every link with the model's frames cycle
       by cycle. A word on a link where the model expects none, or a missing
       word, is an error. A test of an upset of single-copy state can name a
       window of period starts whose events are not compared, and their frame
       slots are then neither checked nor counted as missing or extra words.
   * - Latency checker (``bht_env``)
     - Measures every event from its period start T0, taken from the
       testbench's own schedule, to the cycle of its trailer. The figure must
       equal the model's L, equal that of every other event of the run and be
       at most 320 cycles. A test that sends events with output expected fails
       when no event was measured.
   * - Detector and event generator (``bht_detector``, ``bht_event_gen``)
     - A seven-layer barrel at the nominal radii, tiled in phi and z, with
       modules spread over the 18 links. From it the testbench computes the
       geometry table and the configuration. Tracks are drawn in pt, phi, eta
       and z0 with layer inefficiency, noise stubs, a primary vertex and
       pile-up vertices, and the truth is kept per event.

With ``+LOOPBACK`` the monitor and the tests read the model's frames and
register values instead of the design's, which checks a new test and the
generator against the specification before the design is run. In a loopback
run ``+MODEL_ESTIMATOR`` and ``+MODEL_VERTEX`` select the build that the model
and the tests assume, so the targets of a build can be measured on the model
before its units exist.

Latency figures
~~~~~~~~~~~~~~~

The model holds L for each build and size as four constants of its own
(``SpecLatencyFullEstimator`` and its siblings at the top of
``dv/tb/model/bht_model.svh``), typed as literals and never computed from
``bht_pkg``. They are the figures of the Latency table of the interface
specification, which gives the reduced-size figures as well. The
model's frames, its ``BUILD`` value and the latency checker all use these
constants, so a design whose schedule moves away from the specification fails
in every test. A change of L in the specification must change the constants
with it.

Detector
~~~~~~~~

The block covers 60 degrees in phi in a 3.8 T field. The array spans
``|q/pt|`` up to 1/3 GeV\ :sup:`-1` (pt of 3 GeV and above), which gives
K = 3140 and ``qpt_gain`` = 5343. Tracks follow the linear bend
phi(r) = phi0 + K r v / 2\ :sup:`16` in phi units, where v is q/pt in
column-value units.

.. list-table::
   :header-rows: 1

   * - Layer
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
   * - Modules in phi
     - 4
     - 6
     - 8
     - 8
     - 12
     - 12
     - 16
   * - Modules in z
     - 2
     - 2
     - 3
     - 3
     - 4
     - 5
     - 6

Modules alternate 6 radius units inside and outside the nominal radius, and
their bend scale alternates between +31 and -31. Module n goes to link n mod 18
as local module n div 18. A module has 32 columns in z with an even pitch, and
its table entry holds the z of the centre of column 0, so the looked-up z of a
stub is the centre of its column. The beam spot has a z spread of 50 radius
units. The configuration uses a bend tolerance of 40, a phi margin of 2200, an
eta margin of 128 and the reset values elsewhere. Tracks are drawn with
``|eta|`` up to 1.4 and a layer efficiency of 97%.

Directed Hough stimulus inverts the bin function: for a wanted sector, row,
column and layer the generator picks a module and a strip whose only copy votes
in that bin.

Bench table
~~~~~~~~~~~

The directed fit and vertex tests replace the detector with a table of
made-up modules and run with K = 0, so every layer of a track has the same
local phi and a stub can be put on any row and residual. Each module type is
loaded on every link, which lets a case spread its stubs over the links as it
needs.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Layer and radius
     - every layer at its nominal radius
   * - Phi
     - origin 0 (phi sector 0) or 8192 (phi sector 1), pitch 4 phi units,
       which covers rows 0 to 15 of the sector at residuals that are
       multiples of 64
   * - Z
     - origin -1020 + 256 j for block j = 0 to 7, pitch 8, so column w gives
       vertex bin 32 j + w
   * - Bend scale
     - 16, so bend 2c - 31 reaches only column c (c = 8 to 23) at a bend
       tolerance of 8; 31 and -31 in z block 4 of phi sector 1 reach columns
       0 and 31

The bench configuration has K = 0, a bend tolerance of 8, a peak threshold
of 4, a minimum of 5 layers, no phi or eta margin and eta boundaries of -2048,
2047 and 2047, so every stub goes to sector 2 or 3. Residual and chi-square
cuts are open unless a case sets them. A case is one event with its own
configuration. Cases run every other period with empty events between them,
and the configuration of a case is committed in the period before it.

The ``merger_`` tests of the duplicate remover use the same table and start from
the same configuration, and then set their own eta boundaries, margins and
thresholds.

Builds
------

A build is named by its ``EstimatorEnable`` and ``VertexEnable`` values, so
1-1 is the default build. ``make test`` builds the testbench once for each
build in ``BUILDS`` (1-1, 0-1, 1-0 and 0-0 unless set otherwise). Build 1-1
runs every test of ``dv/tb/tests.list`` with the seed given there. The other
builds run the main path (``smoke``, ``random``, ``full_occupancy``,
``latency``, ``efficiency``) and the tests whose tracks, qualities, counters,
flags, vertex tags or ``BUILD`` value the omission changes (``counters``,
``apb``, ``config_traffic``,
``dup_sweep``, ``dup_quality_first``, ``dup_chain``, ``merger_fit_reject``,
``merger_full_event``,
``fit_residual_cut``, ``fit_chi2``, ``vertex``, ``vertex_cases``,
``vertex_config``), listed as ``OMISSION_TESTS`` in the ``Makefile``. A test that
needs a unit the build does not contain prints the reason and ``TEST
SKIPPED``, never ``TEST PASSED``, and is reported as SKIP.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds without the unit
     - Outcome there
   * - ``vertex``, ``vertex_cases``, ``vertex_config``
     - 1-0, 0-0
     - skipped, no vertex histogrammer
   * - ``fit_residual_cut``, ``fit_chi2``
     - 0-1, 0-0
     - skipped, no track estimator

Every other test of ``OMISSION_TESTS`` runs in full on every build.
``event_counter_saturation`` is skipped on build 1-1 too, because it runs at
the reduced size only (see Reduced size). Two tests check less with the
estimator, because a fitted q/pt and phi0 can stray into the next bin when the
stubs are spread over their bins. ``hough_peaks`` then checks one output track
per specified peak but not its bin, and ``hough_fill`` accepts the row-0 track
within one row. Both open the residual cut in that build. Neither is in
``OMISSION_TESTS``, so both run on build 1-1 only, and in ``make test`` the
bin of a peak is checked only through the model's words and by the unit
testbench ``accumulator``. The ``merger_`` tests work out the tan lambda of a
track by the rule of the build (the regression, or the line through the
outermost layers).

Reduced size
------------

The testbench and the reference model take their sizes from ``bht_pkg``, so
they also run at the reduced size of ``rtl/bht_reduced.f``. The
specification gives the bin function, the bend filter and the bin centres at
the full size only. The model uses them at the reduced size with the column
value 2c - 7 in place of 2c - 31, the centre row 4 in place of 16 and the
bend filter offset 112 in place of 496, which keeps the fixed-point formats.
The model expects a latency of 167 cycles there, or 150 without the
estimator (see Latency figures). The event generator then
draws tracks within the q/pt range of the 8 columns and within three rows of a
phi origin, so that they reach the array. Where ``bht_pkg`` sets 32 vertex
bins (``NumVertexBins``), the model fills and searches 32 bins and reports the
full-size bin at the centre of the peak bin, as the interface specification
gives for the reduced size.

``make reduced`` builds the testbench of build 1-1 from that file list into
``build/tb/reduced/sim``, with every bound checker, and runs ``smoke``,
``random``, ``full_occupancy``, ``latency`` and ``event_counter_saturation``
with their seeds of ``dv/tb/tests.list``. It runs outside ``make ci``, and
its runs have a time limit of an hour (``REDUCED_TIMEOUT``) instead of the
900 seconds of ``make test``. The runs below were made with it on the RTL of
this release, with 32 vertex bins, one run at a time, and all five passed.
``smoke`` reads ``STATUS.EVENT_ID`` at the reduced size's update time
T0 + D + 21 of the interface specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Model comparison
     - Latency
     - Tracks
   * - ``smoke``
     - 1
     - 52 frames, 520 words, no difference
     - 167 cycles for each of 10 events
     -
   * - ``full_occupancy``
     - 4
     - 8,012 frames, 80,120 words, no difference
     - 167 cycles for each of 2,000 events of 108 stubs
     - 142 events with truncation
   * - ``latency``
     - 4
     - 252 frames, 2,520 words, no difference
     - 167 cycles for each of 60 sparse and full events
     -
   * - ``random``
     - 2
     - 812 frames, 8,120 words, no difference
     - 167 cycles for each of 200 events
     - 1,638 of 1,675 tracks found (97.8%)
   * - ``event_counter_saturation``
     - 82
     - 262,780 frames, 2,627,800 words, no difference
     - 167 cycles for each of 65,540 events
     -

``event_counter_saturation`` is the only test that runs at the reduced size
alone. At the full size it prints ``TEST SKIPPED``, because its 65,537 locks
and 65,540 events would take about 25 minutes there. At the reduced size its
2,299,139 cycles (1,246,127 for the locks and 1,051,333 for the events) took
733 seconds in its first run and 703 seconds in its last (``make
top.reduced.69``, the run that ``make reduced`` starts), beside seven layout
runs on six cores. The 116 reads of the event counter across saturation
saw 65,534 eight times. The stub pattern comes from a search on the model at
the start of the run, and on seed 82 it has six stubs that overflow sector 0
alone. The locks run before the events and never reach a period start, because
a re-lock drops the events in flight and the interface specification leaves
open which of their increments were taken. A re-lock in every event would
therefore leave every counter unpredictable. At the full size the
once-per-event counters reach 65,535 only in the unit testbench ``backend``.

Earlier runs stopped on ``a_hold_lifetime`` of ``bht_associator_chk``, which
then asked that the bins and flags be held for ``Period + LatEstimator``
cycles. No reader needs that much: the estimator and the track line read each
candidate once, and the merger copies the flags at its intake start. The
assertion now asks for the real last reads, as the association document
gives them. An earlier generator also drew tracks over the whole q/pt and phi
range at this size, and the design then seemed to send wrapped q/pt values. A
copy of the testbench with that generator (not kept, and run outside make)
ran ``smoke`` on seeds 1 and 5, ``latency``, ``random`` on seeds 2 and 7 and ``full_occupancy``, with
every word matching the model and 98 tracks at a q/pt magnitude of 65 to
71, none of them wrapped.

Tests
-----

Every test compares all output words with the model, so the model is the
reference for every bit that leaves the links. A register read is compared
with the model unless the model cannot predict it exactly. That is the case
for a counter that an event in flight can still change and for a table entry
that was never written, and such reads are checked only by a test's own
checks. Every ``STATUS`` read is compared, with ``EVENT_ID`` taken from the
latest event with T0 + D + 41 at or before the read. In the cycle a commit
takes effect, a read of ``STATUS`` or of the active set may return the old or
the new value, and either is accepted. The column "Builds" gives the builds that run the test
in ``make test`` (see Builds for those that skip it). "Own checks" lists what
a test checks besides, either against the generator's truth or against an
outcome that the test works out from the specification without the model.
The last column names the design review cases that the test covers.

.. list-table::
   :header-rows: 1
   :widths: 14 6 8 30 30 12

   * - Test
     - Seed
     - Builds
     - Stimulus
     - Own checks
     - Review
   * - ``geometry``
     - 15
     - 1-1
     - 2,000 single tracks through the generator and the testbench's own bin
       function, without the design
     - At least 98% of tracks with 5 or more layers reach the peak threshold
       in one bin of a sector
     -
   * - ``smoke``
     - 1
     - all
     - Reset, table and configuration over APB, lock, ten events with three
       tracks each
     - ID and BUILD registers, one output event per input event, lock status.
       Found tracks are printed, not judged.
     - C4, V7
   * - ``random``
     - 2
     - all
     - 200 events with up to ten tracks, up to three pile-up vertices and up
       to 80 noise stubs
     - Every event leaves once, in order, one period apart, without link
       errors or resynchronization
     - R3, R10, S6, C4
   * - ``full_occupancy``
     - 4
     - all
     - 2,000 consecutive events with 16 valid stubs on every link
     - Every event leaves, no lost word, one frame per link per period,
       constant latency
     - R3, S6, C4, X2
   * - ``latency``
     - 4
     - all
     - 60 events that cycle through empty, full and sparse
     - The same latency for every event, equal to the build's L and at most
       320 cycles
     - X2
   * - ``efficiency``
     - 5
     - all
     - 100 events with six tracks and 200 noise stubs, half of the tracks
       within three rows of the phi boundary or 0.1 of an eta boundary
     - At least 95% of the truth tracks with 5 or more of 7 layers are found,
       list of misses
     - R5, S4, C2, C3
   * - ``vertex``
     - 6
     - all
     - 100 events with a 20-track primary vertex, two pile-up vertices of
       four tracks and 30 noise stubs
     - Vertex bin within 2 bins of the truth in 95% of events, list of
       misses
     - R9
   * - ``link_errors``
     - 7
     - 1-1
     - One fault per event with clean events around it: CRC error, missing
       frame, late just outside the skew budget and at the budget, timeout,
       both framing faults, misaligned event ID, wrong link ID, disabled link
     - Link error bits of every event and the per-link error counters
     - R7
   * - ``link_faults``
     - 16
     - 1-1
     - 60 events with none, one or two random faults of every kind, on random
       links and words
     - Error counters read back (model only)
     -
   * - ``lock``
     - 8
     - 1-1
     - Reset released at every one of the 36 phases of a skewed header
       cluster, one link 12 cycles early, one link at phase 30 against 36 and
       40, one slipped link, all links jumping ID, ten silent links masked
       while unlocked, re-lock in mid-traffic
     - Latency and link status of every event after each lock, resync flag
       and counter, lock counter, output idle after a re-lock
     - R6, R7, S2
   * - ``relock``
     - 17
     - 1-1
     - 50 events with re-lock requests at random phases, one of them together
       with a commit, then a re-lock together with a counter clear
     - Counters and active set read back (model only). Frames cut by a
       re-lock are allowed.
     - X4, X5, X6
   * - ``reset``
     - 9
     - 1-1
     - Reset while frames leave, then an APB access and a header cluster in
       the first cycle out of reset
     - The pending access completes in the first cycle out of reset, the
       cluster at that cycle is not processed
     -
   * - ``reset_traffic``
     - 18
     - 1-1
     - 40 events with two resets of one to six cycles at random phases, each
       ending with a STATUS read pending
     - Counters and active set read back after the resets (model only)
     -
   * - ``config``
     - 10
     - 1-1
     - Commits in eight consecutive periods that change K, the thresholds and
       the bend tolerance, and a table entry rewritten twice under full
       traffic
     - Table read-back. Every event is processed with its own set (model).
     - R8, S5, X3
   * - ``config_traffic``
     - 19
     - all
     - 25 commits at random phases, each changing one of K, the bend
       tolerance, the peak threshold, the minimum layer count, a link enable,
       a margin or the vertex window, with a table entry rewritten before a
       quarter of them
     - Counters read back (model only)
     - R8, S5, X4
   * - ``counters``
     - 11
     - all
     - 240 full events whose stubs all fail the bend filter, then a counter
       clear under traffic
     - Bend-filter drops saturate at 65535, the event counter restarts
     -
   * - ``saturation``
     - 20
     - 1-1
     - 260 full events at a bend tolerance of 0
     - Bend-filter drops saturate at 65535 and read 0 after a clear
     -
   * - ``apb``
     - 12
     - all
     - Reads of every readable register, unmapped addresses, writes to
       read-only registers, partial ``PSTRB``, table access through the
       holding register, reads under traffic, ``STATUS`` read on every phase
       of a period and on both sides of the ``EVENT_ID`` update, ``CTRL``
       writes of 5 and 7 while locked under traffic and while unlocked,
       re-locks one cycle before, at and after an ``EVENT_ID`` update
     - Reset values, ``BUILD`` of the build, ``PSLVERR`` and no effect on
       failed writes, field masks, ``EVENT_ID`` rising by one across its
       update cycle, ``LOCKED`` and ``COMMIT_PENDING`` around each control
       write, the active set before and after a pending commit, counters
       zero after each clear and one lock after the re-lock
     - S5, X3
   * - ``hough_fill``
     - 13
     - 1-1
     - 72 copies into one sector in the last 8 stub cycles, 72 in the first 8
       of the next event, 73 copies, 144 copies in mid-event, a row-0 track
       voted by the last copies of a full window
     - No truncation up to 72, exactly one truncated copy of 73, truncation
       flags and counter, the row-0 track within one row
     - R1, R2, S1, X1, X2
   * - ``hough_peaks``
     - 14
     - 1-1
     - Plateaus of one bin, two bins in a row, a column and a diagonal, a
       2 x 2 square, the falling staircase, the crossing plateau, peaks in
       consecutive events, tracks straddling the eta and the phi boundary,
       24 tracks in one event
     - One output track per specified peak (two for the crossing plateau),
       not its bin, and one output track per straddling track. The 24 tracks
       are judged by the model only.
     - R3, R4, R10, C4
   * - ``plateau``
     - 21
     - 1-1
     - The staircase, the crossing plateau and the 2 x 2 square in each of
       the eight sectors
     - One output event per input event, peaks and tracks by the model
     - R4, S3
   * - ``dup_sweep``
     - 31
     - all
     - One track per event with every layer hit, swept across the phi
       boundary in each eta sector, across each eta boundary in both phi
       sectors and over the corners where four sectors meet. The phi origins
       are drawn so that the row grids of the two phi sectors do not line up.
     - Each track leaves exactly once and no other track leaves
     - R9, S4, C1, C2, C3
   * - ``dup_truncated``
     - 32
     - 1-1
     - Tracks in the overlap of two or more sectors, one of which is
       truncated by noise copies ahead of the track after 0, 3 or 5 of its
       copies
     - The track leaves exactly once, truncation flags and the truncation
       counter of every sector
     - S4
   * - ``dup_overflow``
     - 33
     - 1-1
     - Tracks in the overlap, with one of the finding sectors overfilled by
       20 three-layer peaks before or after the track's row (threshold and
       minimum layer count 3)
     - The track leaves exactly once, overflow flags and the overflow counter
       of every sector
     - S4
   * - ``dup_counter``
     - 34
     - 1-1
     - Tracks in the phi overlap, and tracks at tan lambda 1.45 that eta
       sector 2 fits outside its guard band while sector 3 sees four layers
       only, then a counter clear and a second round
     - The tracks outside the guard band never leave, duplicate removals and
       ownership drops are counted and read 0 after the clear
     - S4
   * - ``dup_shared_stubs``
     - 35
     - 1-1
     - Two tracks from one vertex that cross between two adjacent layers,
       where the second has no stub of its own in those layers and picks up
       the first track's two stubs. Six such events, each drawn until the
       model fits both tracks, each from its own truth, with exactly those two
       stubs in common.
     - Both tracks leave, each matched to its own truth, and no duplicate
       removal is counted
     - C2
   * - ``dup_quality_first``
     - 36
     - all
     - A seven-layer track just above the upper eta boundary of eta sector 2,
       inside the guard band, on the phi boundary, so that both phi sectors
       fit it and neither owns it. A four-layer track that is owned crosses
       it and takes two of its stubs. The four-layer track has stubs of its
       own in two layers only, the bend tolerance is 72, the peak threshold
       and minimum layer count are 4, and the phi origins are moved by 600 so
       that both phi sectors bin the boundary. Four such events, each drawn
       until the model fits it as described.
     - The seven-layer track leaves exactly once and the four-layer track
       does not, each output track counted for its nearest truth track
     - V2
   * - ``dup_chain``
     - 37
     - all
     - Two tracks in one sector that cross between layers 3 and 4 with q/pt
       2.5 to 4 column-value units apart, the second missing one layer. Four events, each
       drawn until the model finds, in one sector, a fit of the first track
       that beats a fit holding stubs of both, which beats a fit of the
       second track, with no stub shared by the two track fits.
     - Both tracks leave, each once and matched to its own truth
     - V1
   * - ``merger_eta_chain``
     - 51
     - 1-1
     - A narrow middle eta sector with wide margins, so a track reaches three
       eta sectors whose outer two are not duplicates of each other
     - Every output track, rank by rank, and the drop and reject counters
       against the fate of each candidate worked out from the specification
     - S4
   * - ``merger_same_sector``
     - 52
     - 1-1
     - Two peaks of one track in one sector that share stubs through a wide
       bend tolerance
     - As ``merger_eta_chain``
     - S4, W2
   * - ``merger_fit_reject``
     - 53
     - all
     - A track in both phi sectors, one of which misses a layer and rejects
       its fit
     - As ``merger_eta_chain``. The other copy has no duplicate left and must
       leave.
     - S4
   * - ``merger_full_event``
     - 54
     - all
     - Events of 128 kept tracks back to back with small events that reuse
       their stub identities, equal qualities across all sectors
     - As ``merger_eta_chain``
     - R10, S4, V7
   * - ``merger_removal_saturation``
     - 55
     - 1-1
     - Every track reaches two phi and two eta sectors, 96 removals per
       event, until the counter passes 65535
     - As ``merger_eta_chain``, the duplicate removal counter saturates
     - S4
   * - ``owner_drop_saturation``
     - 83
     - 1-1
     - Phi and eta margins of 0 and eta boundaries at -200, 0 and 200, with 16 tracks
       of layers 0 and 6 in every sector. A z offset keeps both stubs of a
       track in one eta sector while its tan lambda lies outside that
       sector. Rounds of 511, 1 and 3 events, a counter clear and 2 more,
       with every link masked between rounds.
     - Every track is an ownership drop, 128 per event, and no track
       leaves. The ownership-drop counter reads 65,408 one event short of
       saturation, 65,535 after the event that passes it and after three
       more, 0 after the clear and 256 two events later. The link error,
       truncation, overflow, bend-filter, fit-reject and duplicate removal
       counters read 0 and the lock counter 1 before the clear and 0 after
       it.
     -
   * - ``merger_config_per_event``
     - 56
     - 1-1
     - Phi boundary, phi margin and eta margin committed in every period
     - As ``merger_eta_chain``, each event with its own set
     - R8, S4
   * - ``merger_wide_margins``
     - 57
     - 1-1
     - Margins wider than half a sector, so a stub reaches up to eight
       sectors
     - As ``merger_config_per_event``
     - S4
   * - ``merger_flush``
     - 58
     - 1-1
     - A re-lock and a reset while the duplicate remover and the ranking hold
       a full event, each followed by events that reuse its stub identities
     - As ``merger_eta_chain`` for the events after each flush
     - S4
   * - ``vertex_cases``
     - 41
     - all
     - Bench cases: equal window sums in two places, a vertex at bin 0 and at
       bin 255, tracks at exactly the vertex window and one bin past it with
       windows 4 and 0, four tracks of one merger read group in one bin
       against a competitor one weight below and one above, a candidate that
       fails the minimum layer count, an empty event, weight index 31 with
       weights 9 and 0, and 128 tracks of weight 255 in one bin
     - Vertex bin, tag and every vertex flag recomputed from the output
       tracks, the vertex bin that each case expects, fit-reject counter
     - R9
   * - ``vertex_config``
     - 42
     - all
     - 48 bench events in consecutive periods, with the vertex window and
       weights committed at random phases in about two periods of three
     - Every event tagged and flagged with the set committed before its
       period start
     - R8
   * - ``fit_residual_cut``
     - 43
     - all
     - Bench candidates with alternating single stubs whose odd layers lie
       outside the residual cut, with two stubs per layer all outside it, with
       two layers and one layer outside, with one layer exactly at the cut,
       and with a noise stub at the bin centre beside the true stub of a track
       640 residual units off centre, then the same candidates with the cut
       one lower
     - Rejects, mask, quality and phi0 of every candidate from the
       testbench's own estimator arithmetic, fit-reject counter
     - R5
   * - ``fit_chi2``
     - 44
     - all
     - Bench candidates with alternating residuals of 64 to 256 and a
       chi-square cut equal to that of the third, then residuals of 1024
       (chi-square 4095) at a cut of 4095
     - Rejects and quality steps at cut / 4 and cut / 2, fit-reject counter
     -
   * - ``cover_control``
     - 61
     - 1-1
     - 40 events with four tracks, one frame early by D/2 after an empty
       event and one late by exactly D, a commit in each of 36 consecutive
       periods one cycle later each time, then re-locks with silent links and
       a counter clear while unlocked
     - Every event leaves once, in order, without link errors, and
       ``STATUS.LOCKED`` is low after a re-lock without traffic
     -
   * - ``cover_reset``
     - 62
     - 1-1
     - Resets of 12 cycles and of one cycle while frames arrive and leave,
       each with a staging write pending
     - The pending write completes in the first cycle out of reset and reads
       back
     -
   * - ``cover_sectors``
     - 63
     - 1-1
     - Each sector flooded in turn with every slot of every link, grids of
       15, 16 and 17 single-bin peaks and a six-bin staircase
     - Truncation flags of every flooded sector. The grids are judged by the
       model only.
     -
   * - ``fit_noise_end``
     - 45
     - 1-1
     - A track without its stub in layer 0, and a noise stub alone in layer 0
       that lies on the track moved by 64 to 240 phi units and falls in the
       candidate's bin. Then the same in layer 6. Two events of each, drawn
       until the model keeps exactly the true stubs while the line through
       the innermost and outermost single-stub layers alone would not.
       The test prints how many of them the former rule, which chose the
       line keeping the most layers, would have lost.
     - The track leaves once, matched to its truth, with every true layer in
       its mask and the noise layer out of it
     - V3
   * - ``fit_noise_tie``
     - 46
     - 1-1
     - As ``fit_noise_end`` with ``residual_cut`` 1024 and ``chi2_cut`` 2047,
       the noise stub 64 to 86 phi units off the track in layer 0 and 64 to
       119 in layer 6, four events of each. The events are drawn with the
       former rule alone, until it takes a line through the noise stub while
       the noise stub lies beyond the cut from the line through the other six
       layers.
     - The track leaves once, matched to its truth, with the noise layer out
       of its mask and quality 6
     - W1
   * - ``apb_timing``
     - 71
     - 1-1
     - Register accesses and table accesses at all 36 phases of a period,
       unlocked and under traffic, a table write and a table read waiting
       over a reset in mid-traffic
     - Register accesses and low-word table writes complete in their first
       access cycle. A table write completes at f + 1 and a read at f + 3,
       where f is the first free table cycle after the first access cycle,
       and every table access is also held to the specified 3 to 35 access
       cycles for a write and 5 to 37 for a read. The high-word write
       waiting over the reset finds the holding register empty and completes
       with ``PSLVERR`` in the first cycle out of reset, and its entry holds
       its old word or the whole new one. The waiting read restarts there
       and returns the kept entry. Events around each reset leave whole or
       not at all
     - X3
   * - ``apb_errors``
     - 72
     - 1-1
     - 21 unmapped addresses at the edge of every range, writes to every
       kind of read-only register, partial and empty ``PSTRB`` on staging,
       ``CTRL`` and table words, reads with any ``PSTRB``, address bits 1:0
       set
     - ``PSLVERR`` and no effect where the specification asks for them,
       reads of unmapped addresses return 0, one holding register for all
       pairs that survives failed accesses. After a reset, a high-word write
       fails with ``PSLVERR`` and leaves its entry, also after a low word
       refused for its ``PSTRB``, until a whole low word is written
     - S5
   * - ``commit_edges``
     - 73
     - 1-1
     - Commits completing at T0 - 1, T0 and T0 + 1, staging writes beside a
       pending commit, commits in four consecutive periods, a commit pending
       over a re-lock. The second configuration disables every link.
     - The event from which each configuration applies, ``COMMIT_PENDING``
       on both sides of a period start, a pending commit applied at the
       first period start after the next lock
     - R8
   * - ``event_id``
     - 74
     - 1-1
     - Event-ID splits of 9 to 9, 9 to 8 and 5 to 4, header faults combined
       with CRC errors, a second header in one window, a header word in the
       trailer slot, valid words in consecutive cycles
     - The event ID used, the resynchronization flag, the link status of
       each combination, every link error counter and the resync counter
     - R7
   * - ``counter_clear_edges``
     - 75
     - 1-1
     - 14 events with link 5 missing and a CRC error on link 13 in each,
       counter clears completing one cycle before, in and one cycle after the
       increment cycle T0 + D + 40 of three events that also carry an ID jump
     - Exact values of the event, link error and resynchronization counters
       read on both sides of the increment cycle and of each clear. The
       increment is lost only when the clear completes in its cycle.
     -
   * - ``truncation_saturation``
     - 76
     - 1-1
     - Sector bounds that send every stub to sector 0 alone, 303 full events,
       a gap, one full event, a gap and two more
     - The sector 0 truncation counter reads 65,448 (216 copies per event)
       before the saturating event and 65,535 after it and after two more,
       the other sectors read 0, and every full event sets the sector 0
       truncation flag. The per-link error counters are run to saturation
       by ``event_counter_saturation``, at the reduced size only.
     -
   * - ``reset_words``
     - 77
     - 1-1
     - Two resets, one unlocked and one under traffic, with valid words in
       the last reset cycle (a header, a valid held through the reset, a
       stub, a trailer) on the links that send a header in the first cycle
       out of reset, and a majority cluster D cycles later whose lock window
       those headers tie
     - The tied cluster is not taken as the lock point (``STATUS.LOCKED``
       stays low), the timer locks to the next cluster, whose event does not
       leave, and the lock counter reads 1
     -
   * - ``status_precedence``
     - 78
     - 1-1
     - One event with misaligned headers (wrong event ID or link ID) whose
       word 1, 2 or 9 comes one cycle after its read time, and CRC errors
       whose word 5, 16 or 17 comes late. The links late at word 16 or 17
       send their next frames 6 and 8 cycles late, and one more link late
       at word 16 sends its next header on time.
     - Link error flags in the output header and all 90 link error counters.
       Misaligned wins over timeout and timeout over CRC error. The header
       that takes slot 16 is a framing fault, and that link misses the next
       event.
     -
   * - ``commit_relock``
     - 79
     - 1-1
     - A commit while locked followed by a re-lock in the same period, a
       commit while unlocked with that one still pending, a staged set and a
       lock, then a re-lock with nothing pending and one more commit while
       unlocked. Links 5, 9 and 14 send nothing and each set disables a
       different one of them.
     - ``STATUS`` and the active set on exact cycles. The unlocked commit
       applies at once and leaves ``COMMIT_PENDING`` set, the pending set
       applies at the first period start after the lock, and the link error
       bits of each output header show the set its event ran with.
     -
   * - ``reject_saturation``
     - 80
     - 1-1
     - Full noise events with a peak threshold of 1 and all seven layers
       required, so every candidate is a fit reject, in rounds of 300, 400
       and 20 events with link 3 missing and a CRC error on link 12 in each,
       then a counter clear and three more events
     - The fit reject counter reads 65,535 after 700 events and after 720,
       0 after the clear and 384 three events later. The link 3 and link 12
       error counters equal the event count and the other 88 read 0. The
       once-per-event counters (link errors, overflows, events,
       resynchronizations and locks) are run to saturation by
       ``event_counter_saturation``, at the reduced size only.
     -
   * - ``bin_count_saturation``
     - 81
     - 1-1
     - Eight events of five tracks each in sectors 0, 3, 5, 6 and 1, the
       first three with every stub sent twice, so that their peak bins take
       8 to 14 votes
     - Every output word matches the model, and every track with doubled
       stubs shows a count of 7, which a wrapped count (an even number)
       never does
     -
   * - ``fit_short_cut``
     - 82
     - 1-1
     - A table of its own with K = 4096, where each layer's module radius
       is chosen so that residuals of 2047 and -2048 can be reached. Three
       candidates in column 16 of sector 2 have single stubs at 2047 in
       layer 0 and -2048 in layer 6. The first has two stubs in each of
       layers 1 to 5, one on line A and one 1024 away. The second is the
       same without layer 3, and the third has one stub on line A in every
       layer. The event is sent four times, with residual cuts of 0, 1, 2
       and 3 and a minimum of 6 layers.
     - Mask, quality, phi0 and q/pt of each candidate, in the output and in
       the model's fits, against the outcome worked from the specification.
       Line A puts layer 6 at -2050, so the layer is dropped at cuts 0
       and 1 and the second candidate is a fit reject. The fit-reject
       counter reads 2.
     - V4
   * - ``event_counter_saturation``
     - 82
     - 1-1 (skipped), reduced size
     - 65,537 header clusters, each locked and re-locked before its first
       period start, then 65,540 events in rounds of 65,534, 1, 3 and, after
       a counter clear, 2. Every event has link 3 missing, a wrong event ID
       on link 7, a timeout at slot 1 on link 9, a stub word in the trailer
       slot of link 11, a CRC error on link 12, an event ID jump and six stubs
       that overflow the candidates of sector 0. Every link is masked between
       rounds.
     - After each round, with every counter at rest, all 113 counters are
       read and compared with the model. The five error counters of those
       links, the resynchronization counter and the sector 0 overflow counter
       read 65,534, then 65,535 after one and after three more events, 0
       after the clear and 2 two events later. The lock counter reads 65,534,
       65,535 and 65,535 after 65,534, 65,535 and 65,537 locks. The other link
       and overflow counters, the truncation and the bend-filter counters
       read 0. The event counter, which counts every period while the timer
       is locked, is read every other cycle as it passes 65,534 and must lie
       between the events that are complete and those that have started,
       never fall, read 65,534 and end at 65,535.
     -

A truth track is found when exactly one output track lies within 24 q/pt units
(1.5 columns) and 384 phi units (1.5 rows) of it. In ``efficiency`` each output
track counts for the nearest truth track in q/pt, phi0 and tan lambda, so a
second output track of the same track, from a neighbouring sector or a second
peak in one sector, makes it a miss. The duplicate tests use the same window
on their single track. ``dup_truncated`` and ``dup_overflow`` allow other
output tracks, which come from the noise and the extra peaks they add.

Directed cases
~~~~~~~~~~~~~~

The directed tests reach every link status with clean events around it, each
of the seven plateau shapes above, truncation at exactly 72 and 73 copies, a
commit in each of eight consecutive periods, a reset released at each of the
36 phases of a period, an APB access completing in the first cycle out of
reset, and counter saturation. For the vertex histogrammer they reach a tie of
window sums, vertex bins 0 and 254, a track at exactly the vertex window and
one past it, four tracks of one read group in one bin, an event with
candidates but no kept track, weight index 31, a zero weight, a window change
and a weight change committed under traffic, and 128 tracks in one bin. For
the estimator they reach a candidate rejected because too few layers meet the
cut, a layer exactly at the cut and one unit past it, the residual reference
of a noise stub at the bin centre, a chi-square equal to the cut, a saturated
chi-square and both quality steps. These are checked by the tests that build
them. Those that a cover point counts are listed in the Cover points section.

The directed tests that the requirements ask for are the following. The block
has one clock domain and one reset (``rst_ni``), so every reset case is a
reset of the whole block.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Tests
   * - Equal-count plateaus
     - ``hough_peaks``, ``plateau``, ``cover_sectors`` (six-bin staircase),
       unit ``accumulator``
   * - A track straddling a sector boundary
     - ``hough_peaks`` (the eta and the phi boundary), ``dup_sweep`` (every
       phi and eta boundary and the corners), ``efficiency``
   * - Counter saturation
     - ``bin_count_saturation`` (bin counts past 7), ``counters``,
       ``saturation``, ``truncation_saturation``, ``reject_saturation``,
       ``merger_removal_saturation``, ``owner_drop_saturation``,
       ``event_counter_saturation`` (reduced size only), unit ``backend``
   * - Sector truncation in mid-event
     - ``hough_fill`` (144 copies in mid-event), ``dup_truncated``, unit
       ``distributor``
   * - A CRC error or a missing link on one event
     - ``link_errors``, ``counter_clear_edges``, ``status_precedence``
   * - A configuration write under traffic
     - ``config``, ``config_traffic``, ``commit_edges``,
       ``merger_config_per_event``, ``vertex_config``
   * - A reset with no traffic
     - the first reset of every test, the unlocked reset of ``reset_words``
   * - A reset in mid-traffic
     - ``reset``, ``reset_traffic``, ``cover_reset``, ``apb_timing``,
       ``merger_flush``, ``lock`` (released at every phase of a cluster)
   * - A transfer in the first cycle after reset ends
     - ``reset`` (an APB read and a header cluster), ``cover_reset`` (an APB
       write), ``apb_timing`` (a table write and a table read waiting over a
       reset), ``reset_words`` (link words in the last reset cycle and
       headers in the first cycle out), ``reset_first_access`` and
       ``low_word_reset`` (high-word table writes held over a reset or issued
       in the first cycle out)

Some outcomes follow from the specification and are checked as such. A vertex
at bin 255 is reported as bin 254, because the window sum of bin 254 is never
smaller and ties go to the lower bin. An isolated bin b gives vertex bin
b - 1 for the same reason. A bin can never saturate at 65535, because at most
128 tracks of weight 255 reach it, which is 32,640.

Unit testbenches
~~~~~~~~~~~~~~~~

Each directory of ``dv/unit`` holds one testbench, which ``make test`` runs
with seeds 1, 2 and 3. A unit testbench drives its units at their ports and
predicts their outputs with a small model of its own, written from the
specification. The mutants of a unit run against its testbench.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Units
     - Cases
   * - ``ingress``
     - link receivers, event timer, link aligner
     - Reset released at every phase of a header cluster, equal and
       overriding lock windows, an early and an out-of-phase link, silent
       links masked, slipped links and a jump of every event ID, single
       faults on several links, a disabled link, a re-lock and a reset in
       mid-event, random faults, a re-lock placed from three cycles before an
       event's descriptor cycle to one after it (counts of that event), and a
       flush in every cycle from T0 to T0 + D + 2 with links at every skew
       from 0 to D (a header registered in the flush cycle)
   * - ``geom``
     - geometry unit with its table
     - Hand-computed entries (phi wrap, z below zero, clipped columns, bend
       filter), table requests inside the stub cycles, a reset and a flush in
       mid-event, a table read in the first cycle out of reset. Single-bit
       and double-bit upsets of table words found by lookups, scrub reads and
       APB reads, code errors in APB write data, the requests that meet of the
       interface specification, a flush and a reset among finds and
       write-backs, upsets of one copy of the write-back state, and random
       traffic with upsets. 96 resets a seed in the cycle before, of or after
       a table write or write-back, half of them one time step before the
       edge that ends the cycle and half at a random step, with every written
       entry compared with the model in every cycle
   * - ``distributor``
     - sector distributor and intake FIFOs
     - 72 copies in the last eight stub cycles, 72 in the first eight of
       the next event and 73, also with every copy going to four sectors,
       truncation in mid-event, random traffic, bursts to one sector,
       flushes and resets in mid-traffic, and upsets of the event tag of a
       stored copy
   * - ``accumulator``
     - accumulator and peak finder
     - Directed plateaus in consecutive events, the last pops of a window
       into row 0, saturation by both lanes on one bin, 16 and more peaks in
       one row, thresholds, the top row of one event before the bottom row
       of the next, a flush and resets in mid-event
   * - ``associator``
     - associator
     - A noise stub on the layer and bin of a true stub, both lanes on one
       layer, stubs of links that are not good, one stub on all 16
       candidates, a full list with its overflow flag, consecutive and
       back-to-back events, a flush in mid-association
   * - ``estimator``
     - track estimator
     - Every layer pattern with one or two stubs per layer, residual cut
       edges, ties, the residual reference, sloped first-estimate lines, the
       three lines with a noise stub alone in an end layer, the line choice
       by clipped distances, chi-square cut edges, q/pt, tan lambda and z0
       at the ends of their ranges, every minimum layer count, random events,
       a flush and a reset in mid-event
   * - ``track_line``
     - track line of the builds without the estimator
     - Corner cases of the arithmetic in both pipes, minimum layer counts,
       flush and reset in mid-event
   * - ``backend``
     - merger, duplicate remover, egress and register file
     - Directed duplicate constellations (chains of three and four, quality
       against ownership, guard band edges), the duplicate rule, ranking,
       vertex result and output frames of random events, a flush in
       mid-frame, register accesses against a register model, with an
       access pending when reset ends, table accesses that fail on an
       uncorrectable word or entry, high-word writes before any low word,
       after a reset that followed a low word and held over a reset, also
       with its table request raised and unanswered when the reset falls,
       the table as the design wrote it compared with the model, upsets of the held code word and of one
       copy of each protected register, and every register file counter run
       to saturation and cleared
   * - ``vertex_hist``
     - vertex histogrammer and egress
     - Every weight index, bins at the window bounds and the range ends,
       ties, untagged events, one bin written by four lanes, empty entries in
       the bin of kept tracks, configuration changes, fills up to lane
       saturation, a flush and a reset, and the egress words of every
       cycle
   * - ``model``
     - none, the reference model alone
     - Cases worked by hand: the CRC check value and word update, bins and
       bend ranges, the peak list, the regression, the first estimate and
       the vertex histogram, the lock, truncation of the 73rd copy, every
       link status, commit and table write timing, frames cut by a re-lock
       and a reset, a high-word write held over a reset that falls after its
       table cycle (its entry and the lookup copy take the new word) and one
       that falls before it, stub identities, and the duplicate and ownership
       rules

The register file counters are saturated in ``backend`` by two runs. A
top-level test needs 65,535 events (2,359,260 cycles at the full size) to
saturate a counter that takes one increment per event, so at the top level
those counters are saturated only at the reduced size (see Reduced size). The
first run raises the truncation and bend-filter inputs by 9 and the reject,
ownership and duplicate inputs by 4 in each of 7,300 cycles, which saturates
the truncation and bend-filter counters, and reads them before and after a
clear. The second run comes after every other case, so the random draws of the
earlier cases do not change. It raises all counter inputs by one in each of
65,534 cycles, which is the fastest the per-link error, overflow, event,
resynchronization, lock and corrected-upset counters take, since each adds at
most one per cycle. All 118 counters (the 90 per-link error counters, 8
truncation and 8 overflow counters and the twelve single counters) are then
read at 65,534. One cycle of the largest increments (1, or 9 and 4 for the
multi-increment counters) takes every counter to 65,535, and they still read 65,535 after 100
more such cycles. After a clear they read 0, and 2 after two more cycles of
single increments. Every read is compared with the register model, and the
model value with the expected count. The merger and egress clock is stopped
for this run, because the two units are idle and their evaluation would take
most of its simulation time. The run takes 67,771 cycles on seed 1 (``make
unit.backend.1``, whose log prints it).

At the top level, the counters that take several increments per event are
saturated in a few hundred events by ``truncation_saturation``,
``counters``, ``saturation``, ``reject_saturation``, ``merger_removal_saturation`` and
``owner_drop_saturation``. The last takes 34,615 cycles on build 1-1 (its run
in ``make test``).

Upset tests
~~~~~~~~~~~

Upsets are made by the testbench from outside the design, never through a
port, parameter or define of the block. A table word is flipped in the array
of the RAM model, and one bit of one copy of a three-copy register, or one bit
of a single-copy group, is inverted by hierarchical reference, two time units
after the rising edge that follows the request, by a process of the upset
interface without delays. The model keeps
each table as code words and predicts every correction, find, table drop,
trailer flag, sweep and corrected upset that the interface specification
defines. Each test below checks every output word against the model, and the
tests of single-copy state compare the events past the bound of the
specification's table of state that outlives an event, while the events
before it may differ only as that table says.

.. list-table::
   :header-rows: 1
   :widths: 18 42 28 12

   * - Test
     - Stimulus
     - Own checks
     - Review
   * - ``table_upset_single``
     - One to three single-bit upsets, a quarter of them in check bits, of
       entries that each of 30 full events looks up
     - No trailer flag, table counters, at least one write-back, the RAM
       model's word after each write-back
     -
   * - ``table_upset_double``
     - Two wrong bits in an entry that an event uses, in three events, each
       with a different number of them in the check bits. Software reads
       ``TABLE_ERROR``, reads the entry and rewrites it.
     - ``TABLE_ERROR``, the failed table read, at least one flagged event,
       the table counters before and after a clear
     - U3
   * - ``table_scrub_sweep``
     - Single-bit upsets of unused entries, unlocked and locked, an
       uncorrectable entry, ``SCRUB.ENABLE`` cleared and set again, a
       re-lock
     - Every upset corrected within 264 cycles unlocked and 65 periods
       locked, ``TABLE_ERROR`` for the uncorrectable entry, no sweep counted
       while scrubbing is off, the RAM model's words against the model's
     -
   * - ``table_collisions``
     - An APB write to the entry of a pending write-back, APB writes one and
       two cycles after a lookup of their entry, an APB read, a write-back and
       a scrub read in the same free cycles, a second find of a pending entry
       and a find of another entry
     - Table contents and counters as the requests that meet of the
       interface specification give them
     -
   * - ``table_double_find``
     - One upset entry looked up in stub cycles 29 and 31, and in 28 and 30
     - One table correction for each upset
     - U5
   * - ``table_read_timing``
     - Table writes and reads from every phase of a period, locked and
       unlocked, some of the reads of an entry with one wrong bit and some
       with two
     - Completion cycle and read data of every access, the cycle worked out
       from the access rules
     - U6
   * - ``upset_config``
     - One copy of the staging and active sets upset under full traffic, a
       staging copy upset around the period start that takes a pending
       commit and in the cycle a staging write completes
     - No register but the counters changed, the corrected-upset counter
     -
   * - ``upset_control``
     - ``SCRUB`` on and off, ``COMMIT_PENDING`` with and without a commit
       waiting, the holding register between the low and the high word with
       the table busy and free, and every bit of the event timer's and the
       schedule's copies in turn
     - As above, and the table entry written
     -
   * - ``upset_fifo_pointers``
     - Every bit of every position, count and head valid bit of the eight
       intake FIFOs, one copy at a time, at every phase of the period under
       full traffic
     - As above
     - U4
   * - ``upset_reset_chain``
     - Each flop of each reset synchronizer chain, under traffic
     - No effect on any output or register but the corrected-upset counter
     - U1
   * - ``table_hold_upset``
     - Each field of the pending write-back (valid bit, index, held word)
       after a lookup has found an entry with one wrong bit, and each field
       of an APB table access held until its free cycle
     - Every table word compared with the entries written, with the check
       bits of the specification
     - U2
   * - ``upset_counter``
     - One upset of each three-copy group, two upsets in one cycle, upsets in
       consecutive cycles, a read at each distance from 0 to 7 cycles after an
       upset, saturation and a clear
     - One count per cycle with a copy upset, the read distance of the
       specification, 65535 at saturation and zero after the clear
     -
   * - ``upset_recover_link``
     - Receiver buffer and frame state, buffer words and CRC register, and the
       aligner's per-link read state, 24 upsets with link faults around them
     - Events past the bound (2, 0 and 2 events) equal to the model
     - U4
   * - ``upset_recover_event_id``
     - Expected event ID and first-event flag, all three copies at once, and
       ``STATUS.EVENT_ID``
     - As above, bound 1
     - U4
   * - ``upset_recover_idle``
     - Lock-rule history, cycles since release (all three copies) and the
       scrub pointer, with the scrubber on
     - No output changed, registers and counters read back
     - U4
   * - ``upset_recover_fifo``
     - Intake FIFO entries and head registers
     - Events past the bound (1 event) equal to the model
     - U4
   * - ``upset_recover_copies``
     - Configuration, descriptor and table error flag carried with each event
     - As above, bound 0
     - U4
   * - ``upset_recover_data``
     - Stub stores, accumulator banks, peak lists, candidate-stub buffers,
       merger buffers and output frame CRC
     - As above, bound 0
     - U4
   * - ``upset_recover_control``
     - Per-event control of the sector units and of the other units
     - As above, bound 1
     - U4
   * - ``upset_recover_counters``
     - Every counter, then a clear under traffic
     - No output changed, every counter exact after the clear
     - U4

A recovery test upsets one bit of a single-copy group, or all three copies of
a group that the specification's table lists with a bound, so that the bound
is what is tested. It lets through the frames of the events that the bound
allows to differ, turns the design's own assertions off from the upset until
the last of those events has left, and compares every later event word by
word. The upsets are spaced so that four events with the assertions on come
between the last allowed event of one upset and the next upset.

Every test of this table passes in ``make test`` except
``upset_recover_link``, which is a listed known issue. The cover points of the
upset tests are in the Cover points section.

Reset tests
~~~~~~~~~~~

The reset tests let ``rst_ni`` fall at a chosen time step inside a cycle,
late in the cycle more often than not, around table writes, write-backs and
APB accesses. After each reset they compare every word of the nine tables
(2,304 words) with the model, where the entry that the reset met must hold its
old or its new word with its check bits, and the new one when its table cycle
ended before ``rst_ni`` fell. They end with twelve full events compared word by
word.

The first four tests were run by hand, outside ``make ci``, on copies of the
tree each holding one deliberate test bug, with build 1-1 and the seeds of
``dv/tb/tests.list``. The bugs are not kept in the tree. Each took one reset
away: from the valid bit of the register file's held table request, the scrub
pointer, the valid bit of the pending write-back, ``SCRUB.ENABLE`` or the
low-word holding register. These runs predate the rule that a high-word write
finding the holding register empty fails, and they were not repeated with the
tests changed for it or with ``low_word_reset``.

.. list-table:: Deliberate test bugs of the reset (fail or pass per test)
   :header-rows: 1

   * - Reset taken away
     - ``reset_random`` (3 seeds)
     - ``table_write_reset``
     - ``writeback_reset``
     - ``reset_first_access``
   * - held request valid bit
     - fail, fail, fail
     - fail
     - fail
     - fail
   * - scrub pointer
     - fail, fail, fail
     - pass
     - fail
     - pass
   * - write-back valid bit
     - fail, fail, fail
     - pass
     - pass
     - pass
   * - ``SCRUB.ENABLE``
     - fail, fail, fail
     - fail
     - fail
     - fail
   * - holding register
     - fail, fail, fail
     - fail
     - pass
     - fail

.. list-table::
   :header-rows: 1
   :widths: 18 42 28 12

   * - Test
     - Stimulus
     - Own checks
     - Review
   * - ``table_write_reset``
     - ``rst_ni`` falling at a chosen time step of a cycle before the first
       access cycle of an APB table write, while it waits, in its free cycle
       f and at f + 1 and f + 2, timer locked with the stub traffic stopped
       at the reset and unlocked, master holding or dropping the write
     - The written entry keeps its old word after a fall before the first
       access cycle, holds its old or new word with its check bits after a
       fall from the first access cycle to f, and holds the new word after a
       later fall, because the write took at the edge that ended f. Every
       other word of every pair is unchanged, and a held write completes with
       ``PSLVERR`` in the first cycle out of reset and writes nothing after it
     - A1, A2, A3
   * - ``writeback_reset``
     - ``rst_ni`` falling at a chosen time step of a cycle, from one cycle
       before the find of a single-bit upset by the scrubber or a lookup to
       two cycles after the free cycle wb of its write-back
     - The entry holds the upset or the corrected word with its check bits
       after a fall up to wb, and the corrected word after a later fall,
       because the write-back took at the edge that ended wb. No other word
       changes, and the scrub pointer restarts at 0
     - A1, A3
   * - ``reset_first_access``
     - Register and table accesses in the first cycle out of reset, held over
       its end or cut by a late fall of ``rst_ni``, high-word writes with the
       low word written before the reset or in the first cycle out of it
     - Completion cycles and data of the Reset section and the access rules.
       A high-word write without a low word since the reset fails with
       ``PSLVERR`` in its first access cycle and leaves its entry
     - A2
   * - ``reset_random``
     - 16 resets a seed, 1 to 8 cycles low at a random time step, either at a
       random cycle or aimed at a high-word table write (from its first access
       cycle to two cycles after its table cycle), the gap between the two
       words, a table read or a pending write-back, with random APB accesses,
       single-bit table upsets, the scrubber on in about half the rounds and
       stub traffic in about two thirds, the master holding or dropping its
       transfer
     - Each entry at risk holds its old or new whole word, then all 2,304
       words equal the model's, every register reads its reset value apart
       from what a held access wrote, the held access completes in the first
       cycle out of reset, the re-lock and lock count, and every output word
       against the model. No double-bit upset, upset of a held word or
       three-copy register, re-lock write or link fault is drawn
     - A1, A2, A3
   * - ``low_word_reset``
     - 2 seeds of 21 trials, each with a nonzero low word L and a high word
       H. In 15 the master holds the high-word write over a reset, 2 to 4
       cycles low, that falls in its setup cycle, its first access cycle,
       while it waits for a free cycle under stub traffic, its table cycle
       or its completion cycle, three of each. In 6 the reset falls 2 to 6
       cycles after the low word alone or after a whole entry, and the high
       word follows as a new transfer, after a low word refused for its
       ``PSTRB`` in two of them and in a busy table cycle of a new lock in
       three
     - The high-word write completes with ``PSLVERR`` in its first access
       cycle (the first cycle out of reset when held). Its entry keeps its
       old word after a fall in the setup cycle. A fall from the first access
       cycle to the table cycle f may leave H over L whole with its check
       bits, as the Reset section allows for a pending write. A fall in the
       completion cycle f + 1 must leave H over L with its check bits,
       because the write took at the edge that ended f. All 2,304 words and
       every APB outcome equal the model's, L and H written again both take,
       and twelve full events leave as the model predicts
     - A2

Elaboration check
-----------------

The flat elaboration of the reduced size (``make elab``, ``elab-reduced``)
runs three checks of the geometry tables and the block reset, and the build
fails unless each of them prints its result line. The first takes the
combinational fan-in of the inputs of the 18 geometry table macros, up to the
first flops, and fails when it holds a flop with an asynchronous reset or an
input port (the block's ``rst_ni`` among them). It also fails unless it finds
nine macros of each kind.

The other two run on a copy of the netlist in which Yosys (``opt_dff``) has
made every synchronous reset and load enable a pin of its flop. The reset
check takes the flops whose synchronous reset comes from the output of
``bht_reset_sync``, directly, inverted or ORed with other clears, and fails
when such a reset acts only with the load enable or sits in a branch of the
data path. A set or clear from other logic alone, such as a flush, is not a
block reset. The check also fails when it finds no flop on the block reset.
The write check takes every flop whose output reaches the write enable, byte
mask, data or address pins of a table macro, follows the data and enable
inputs of those flops back to the flops before them, and fails when one of
these has an asynchronous reset. Their reset pins are not followed, because
they carry the block reset. The aligner's lane register is left out by name.
Its slot bit reaches the write enable, but it loads a new lookup in every
cycle and holds no write. The write check looks one register deep, so the
timer's flush, which reaches the write-back's load enable through two
registers of the geometry unit, is not checked.

.. list-table:: Results of ``make elab-reduced``
   :header-rows: 1

   * - Check
     - Result
   * - Table macro inputs
     - 18 macros, none with an asynchronous reset at its inputs
   * - Synchronous block reset
     - 96 registers, none with the reset behind its load enable
   * - One register before the table writes
     - 88 registers, none loaded from a flop with an asynchronous reset

Bound checkers
--------------

Each file of ``dv/sva`` holds one checker module and the ``bind`` that places
it in every instance of its unit. The top-level testbench reads all 21
through ``dv/tb/files.f``. The unit testbenches read the checkers of the units
they drive, and the proofs read those of the units they cover, as the second
column lists. A failing assertion ends the run with an error. The assertions
are disabled while their unit is in reset. The RAM wrappers have no reset, so
their checkers start after the first three clock edges.

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - Checker
     - Also read by
     - Assertions
   * - ``bht_link_rx_chk``
     - unit ``ingress``
     - The elastic buffer neither overflows nor underflows and its fill
       stays within its depth (``assert_no_overflow``,
       ``assert_no_underflow``, ``assert_fill_range``). A header opens a
       frame only inside a header window (``assert_header_in_window``). A
       drop leaves the link idle with an empty buffer unless a header is
       accepted in the same cycle (``assert_drop_clears``).
   * - ``bht_event_timer_chk``
     - unit ``ingress``, ``latency_bound``, ``latency_bound_line``,
       ``bank_exclusive`` (without ``lock_on_header``)
     - A re-lock request flushes in the next cycle and leaves the timer
       unlocked (``flush_follows_relock``, ``unlocked_after_flush``). The
       lock pulse marks the first locked cycle, ``LockDelay`` cycles after
       the locking cluster's first header reached the timer (``lock_pulse``,
       ``lock_on_header``). Period starts come only while locked, the first
       one period after that header and then exactly one period apart
       (``start_locked``, ``first_start_phase``, ``start_spacing``), and the
       period phase follows them (``phase_before_first_start``,
       ``phase_after_start``). The period start flop, set a cycle ahead,
       agrees with the phase (``start_at_phase_zero``).
   * - ``bht_link_align_chk``
     - unit ``ingress``
     - Headers, trailers and event descriptors are read at fixed offsets
       from the period start (``assert_header_read_time``,
       ``assert_trailer_read_time``, ``assert_desc_time``). A header read
       finds either no word or a header, and a pop never meets an empty
       buffer (``assert_header_at_head``, ``assert_pop_present``). Each lane
       follows the slot pattern of the period, is valid only in a slot and
       carries the link of that slot (``assert_lane_slot``,
       ``assert_lane_valid_in_slot``, ``assert_lane_link``). The lanes are
       idle after a flush (``assert_lanes_idle_after_flush``). The counter
       increments come only with the descriptor and decode its link status
       and resynchronization flag (``assert_count_with_desc``,
       ``assert_count_status``, ``assert_count_resync``).
   * - ``bht_schedule_chk``
     - ``bank_exclusive``, and ``latency_bound`` and
       ``latency_bound_line`` without ``period_spacing``, ``due_spacing``,
       ``newest_number`` and ``due_numbers_consecutive``
     - Every unit starts exactly its offset after the period start, with
       that event's index (``unit_start_at_offset``,
       ``unit_index_of_event``). Period starts come at least a period apart,
       events carry consecutive numbers and the slots hold exactly the live
       period starts (``period_spacing``, ``due_spacing``,
       ``newest_number``, ``due_numbers_consecutive``, ``event_numbers``,
       ``slot_matches_starts``). The next period start comes one period
       after the newest live one (``start_at_period_end``,
       ``no_live_slot_past_period``). The table error flag at egress is set
       exactly when a table drop came in the event's intake window
       (``table_error_of_event``).
   * - ``bht_geom_chk``
     - unit ``geom``
     - Every looked-up stub leaves as a stub, a bend-filter drop or a table
       drop, as exactly one of them, exactly ``Latency`` cycles later
       (``fixed_latency``, ``one_outcome``). At most one table access takes a
       cycle, requests, write-backs and scrub reads take only free cycles,
       and a free cycle goes to a request, then the write-back, then a scrub
       read (``one_table_access``, ``config_in_free_cycle``,
       ``writeback_in_free_cycle``, ``scrub_in_free_cycle``,
       ``config_first``, ``writeback_second``, ``scrub_last``). Every word
       written has a zero syndrome, a write-back is written only from a clean
       held word and dropped otherwise, and a request's held word is written
       corrected or, when uncorrectable, not at all (``table_write_clean``,
       ``writeback_word_clean``, ``writeback_dropped``,
       ``config_write_corrected``, ``config_write_refused``). A request is
       acknowledged once, one cycle after its access, a write's error comes
       with the acknowledge, and a read's data and error are the corrected
       macro word, held until the next read (``ack_after_access``,
       ``single_ack``, ``write_error_with_ack``, ``read_data_after_ack``,
       ``read_data_held``).
   * - ``bht_distributor_chk``
     - unit ``distributor``, ``dist_conservation`` (without
       ``membership_rule``), ``bank_exclusive`` (``window_count_in_range``
       only)
     - Pops come only in the fill window, in port order, from the window's
       event and never beyond the accepted copies
       (``window_count_in_range``, ``pop_in_window``, ``pop_in_order``,
       ``pop_own_event_0``, ``pop_own_event_1``,
       ``pop_not_beyond_accepted``). Per event and sector, at most 72 copies
       are accepted, accepted plus truncated equals the copies offered,
       truncation happens only at the cap, the flag matches, and every
       accepted copy has left by the end of the window
       (``accepted_within_cap``, ``conservation``,
       ``truncation_only_beyond_cap``, ``truncation_flag``,
       ``window_drained``, ``nothing_left_behind``). Without an upset no
       entry of an earlier event is dropped, and the end-of-window drop finds
       only the next event's copies written so far (``no_discard``,
       ``nothing_dropped``). Copies go to the sectors
       of the membership rule (``membership_rule``), the truncation counter
       reports exactly the refused copies (``truncation_counted``), and a
       watched stub leaves each of its sectors once, unchanged and in order
       (``watched_copy_in_place``, ``watched_copy_left``). The pop ports are
       registered: their valid bits and window cycle follow the pop decision
       of the cycle before, and the schedule's fill start meets window cycle
       0 at the ports (``window_registered``, ``pop_port_registered``,
       ``fill_start_at_window``).
   * - ``bht_sector_fifo_chk``
     - unit ``distributor``
     - At most two pops per cycle and none beyond the fill, no overflow, the
       writes of a cycle in consecutive positions in port order, and the
       fill within the depth (``pop_within_ports``, ``no_underflow``,
       ``no_overflow``, ``writes_packed``, ``fill_in_range``). A shadow queue
       in the checker follows every write and pop, and the fill and the head
       registers must match it, so that the head registers hold exactly the
       oldest entries (``fill_matches_model``, ``head_valid_matches_fill``,
       ``head_is_oldest``).
   * - ``bht_stub_store_chk``
     - none
     - No slot is written while the associator reads it, and writes and
       reads stay inside the store (``no_write_to_slot_being_read``,
       ``write_slot_in_range``, ``read_in_range``).
   * - ``bht_accumulator_chk``
     - unit ``accumulator``, ``bank_exclusive`` (``no_vote_during_scan``
       only)
     - No bank takes a vote in a cycle in which the scan reads one of its
       rows, checked at the read-modify-write stage
       (``no_vote_during_scan``). Every bin's mask is the OR of the layers
       voted into it, and its count is the number of votes saturated at 7
       (``mask_is_or_of_votes``, ``count_saturates``).
   * - ``bht_peak_finder_chk``
     - unit ``accumulator``
     - No two peaks of a row are adjacent, and a row holds at most
       ``(Cols + 1) / 2`` (``no_adjacent_peaks``, ``row_peaks_fit``). Each
       candidate list is packed and holds at most 16 candidates, and the
       overflow flag comes only with a full list and pulses only after the
       last row (``fill_within_list``, ``at_most_cands``,
       ``list_is_packed``, ``overflow_means_full``,
       ``overflow_at_event_end``).
   * - ``bht_associator_chk``
     - unit ``associator``
     - The store is read only in the association window, at the addresses
       of the event's slot, starts come at least a slot apart, and a
       candidate read returns the held bin one cycle later
       (``a_read_window``, ``a_read_addr``, ``a_start_spacing``,
       ``a_read_latency``). The candidate-stub buffer of a parity is not
       rewritten while the estimator reads it or earlier than ``LatAssoc``
       after the start, and its bins and flags are complete one cycle before
       the track start and are held through the last candidate read and
       the merger's flag sample. That is 2 ``NumCands`` + 2 cycles or the
       larger of ``LatEstimator`` and ``LatLine`` plus 2, whichever is longer
       (``a_no_write_while_read``, ``a_write_not_early``, ``a_hold_timing``,
       ``a_hold_lifetime``).
   * - ``bht_estimator_chk``
     - unit ``estimator``
     - Candidates are read in schedule order, each one cycle after its step
       of the read sequencer, and a track or a reject, never both, leaves
       only in the slot of its candidate, ``LatEstimator`` cycles after the
       step, with its sector and candidate number
       (``a_read_order``, ``a_fixed_latency``, ``a_reject_timing``). The
       control outputs are never unknown out of reset
       (``a_known_control``). A track has at least two and at least
       ``min_layers`` layers, a quality between its layer count less two and
       its layer count, and no stub identity outside its mask
       (``a_fit_layers``, ``a_fit_quality``, ``a_stub_id_mask``).
   * - ``bht_track_line_chk``
     - unit ``track_line``
     - The read order, slot timing and reject timing of the estimator
       checker, for the track line of the builds without the estimator,
       which also reads each candidate one cycle after its step
       (``a_read_order``, ``a_fixed_latency``, ``a_reject_timing``), and
       control outputs never unknown out of reset (``a_known_control``).
   * - ``bht_merger_chk``
     - unit ``backend``
     - No two kept tracks share a rank, and every rank lies below the
       event's track count (``no_shared_rank``, ``rank_below_count``).
       Tracks arrive only in the intake window, at the address of their
       sector and candidate, and intake and ranking end before their next
       start (``track_in_window``, ``track_at_its_address``,
       ``intake_done_before_start``, ``rank_done_before_start``). Drops are
       counted only by the ranking read, at most four per cycle
       (``drops_per_cycle``, ``drops_only_in_rank_pass``). The duplicate
       remover decides three cycles after the last intake step and gives
       every written entry exactly one outcome
       (``decision_after_last_step``, ``one_outcome_per_written_entry``).
       A flush cycle writes no outcome bits and no rank bases
       (``flush_writes_no_outcome``, ``flush_writes_no_rank_base``).
       Its decisions equal the dominance rule applied again to the recorded
       pairs, a track with duplicates that none of them beats is kept, a
       track is beaten only by a duplicate, and a dominant track and its
       duplicate are never both kept (``kept_by_rule``, ``dominant_kept``,
       ``beaten_only_with_duplicate``, ``dominant_duplicate_alone``). Pairs
       join only tracks at most one eta sector apart, never an entry with
       itself (``pair_only_adjacent_eta``, ``pair_not_own_entry``).
   * - ``bht_vertex_chk``
     - unit ``vertex_hist``
     - The properties listed in the Checks section of the vertex document
       (``track_in_fill_window``, ``one_lane_per_bin``,
       ``no_fill_at_clear``, ``snapshot_after_last_fill``,
       ``histogram_is_sum_of_weights``, ``histogram_held_for_search``,
       ``tagged_when_track_kept``, ``quad_winner_exact``,
       ``vertex_is_lowest_maximum``, ``untagged_bin_zero``).
   * - ``bht_egress_chk``
     - units ``backend`` and ``vertex_hist``
     - Words are valid exactly in the 34 frame cycles, control words are
       the header and the trailer, idle links carry zeros and a frame starts
       only after the previous trailer (``frame_timing``,
       ``control_timing``, ``idle_is_zero``, ``start_after_frame``). The
       header and trailer carry their kinds and empty slots are null words
       (``header_kind``, ``trailer_kind``, ``empty_slot_is_zero``). The
       trailer's reserved bits are zero and bit 48 is the event's table error
       flag (``trailer_table_error``). The
       trailer reads the summary that the header read
       (``summary_held_to_trailer``), and slot i of the merger is read i + 1
       cycles after the start (``read_slot_in_step``). The header carries the event's vertex
       tag and bin, and every track's vertex flag follows the distance of
       its z0 bin to the vertex bin (``header_vertex``,
       ``track_vertex_flag``).
   * - ``bht_regfile_chk``
     - unit ``backend``
     - ``PSLVERR`` comes only with ``PREADY``, ``PREADY`` only in an access
       phase, read data only with a successful read, and every access
       completes within 35 waiting cycles (``error_with_ready``,
       ``ready_in_access``, ``read_data_only_on_read``,
       ``response_within_period``). The master keeps the APB rules
       (``setup_then_access``, ``access_held``). A table request is held
       unchanged until its acknowledge (``request_held``), matches the
       waiting access (``request_of_access``), is raised once, in the first
       access cycle (``request_once``), stays unchanged while ``PREADY`` is
       low (``request_stable_while_waiting``) and changes its fields only when a
       request starts (``request_fields_at_start``). Its code word is the code of ``PWDATA`` and
       the held low word (``request_code``). A table write completes in its
       acknowledge cycle and a table read two cycles later with the pair's
       data, and no request is raised while a read is in the decoder
       (``write_done_at_ack``, ``read_waits_for_data``,
       ``read_done_two_after_ack``, ``read_done_only_after_ack``,
       ``no_request_while_decoding``). ``SCRUB`` takes effect in the cycle
       after its write and changes only by a write, the holding register only
       by a low-word write, its full flag is set by a low-word write alone, a
       high-word write while the flag is clear completes at once with
       ``PSLVERR`` and no request, and the upset flop follows the copies'
       disagreement one cycle later (``scrub_from_next_cycle``,
       ``scrub_only_by_write``, ``hold_only_by_low_write``,
       ``full_by_low_write``, ``high_write_when_empty``,
       ``upset_registered_once``). The flag is clear in the cycle after every
       reset cycle (``full_cleared_by_reset``, not disabled in reset). An
       access in the first cycle out of reset
       completes or raises its table request
       (``register_access_after_reset``, ``table_access_after_reset``). The
       re-lock pulse lasts one cycle (``relock_single_cycle``), the active
       set changes only at a period start or while unlocked
       (``commit_at_boundary``), and ``reg_cfg_o`` is the committed choice at
       every period start and the active set while unlocked
       (``cfg_at_period_start``, ``cfg_while_unlocked``).
   * - ``bht_tmr_reg_chk``
     - units ``ingress``, ``distributor``, ``geom`` and ``backend``, the six
       ``tmr_reg`` proofs
     - From the first reset on, the majority equals a plain register with the
       same inputs, and the upset output is high exactly while the copies
       differ (``q_matches_plain``, ``upset_when_copies_differ``). In the
       no-reset mode the majority is compared from the first write after the
       first reset.
   * - ``bht_ecc_decode_chk``
     - unit ``geom``
     - A zero syndrome leaves the word unchanged and flags nothing, a nonzero
       one flags exactly one outcome, a corrected word is the code word one
       bit away, and an uncorrectable flag never meets a single-bit error
       (``no_error_unchanged``, ``one_outcome_per_error``,
       ``corrected_to_nearest``, ``uncorrectable_without_single``).
   * - ``bht_ram_1p_chk``
     - unit ``geom``
     - Every access lies inside the array (``address_in_range``). The
       request, write enable, address and data change only in the time step
       of a rising edge (``inputs_at_edges``), apart from the testbench's own
       upsets of the flops in front of the table, which it marks.
   * - ``bht_ram_1r1w_chk``
     - none
     - No read meets a write to the same address, where the macro returns
       undefined data, and both addresses lie inside the array
       (``no_read_during_write``, ``write_address_in_range``,
       ``read_address_in_range``).

Cover points
------------

The testbench collects functional coverage in ``bht_coverage``
(``dv/tb/env/bht_coverage.svh``). Every point is sampled from what the
testbench sees at the pins or knows itself: the faults that the generator
puts on the links, the APB transfers and their responses, the reset edges and
the link and output activity around them, and the model's view of every event
that leaves the block (link status, truncated copies, fitted tracks and their
fate, vertex bin). Peaks, plateaus and the reason for a rejected fit are not
kept by the model, so the collector votes each event's sectors again with the
model's own functions and reads them from that copy. Nothing is taken from
inside the design.

Every testbench of ``make test`` is built with ``--coverage-user``.
``make coverage`` runs the tests of ``make test`` (every build of ``BUILDS``
and the unit testbenches), and ``dv/coverage/report.sh`` merges their
coverage files and fails when a bin of a covergroup in ``bht_coverage.svh``
has a count of zero over all runs and is not listed in
``dv/coverage/points.waive``. Verilator does not return coverage from
``get_coverage()``, so the counts are read from the merged file
``build/coverage/merged.dat``, where a bin is named
``__vlAnonCG_<covergroup>.<coverpoint>.<bin>``. The waiver file names a bin as
``<covergroup>.<coverpoint>.<bin>`` followed by the reason.

The table lists every coverpoint with its bins and the tests of
``dv/tb/tests.list`` written to reach each bin on build 1-1. Bins that many
tests reach name the directed test first. The report gives counts over all
runs, not per test, so the last column is not measured by ``make
coverage``.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Point and bins
     - Meaning
     - Hit by
   * - ``cg_link.cp_fault``: ``crc``, ``missing``, ``misaligned``,
       ``link_id``, ``timeout``, ``framing_ctrl``, ``framing_trailer``
     - Fault that the generator puts on one frame of one link
     - ``link_errors``, ``link_faults``
   * - ``cg_link.cp_shift``: ``early``, ``late_inside``, ``late_outside``
     - Frame sent early, late by at most the skew budget D, or late by more
     - ``cover_control`` (early and at D), ``link_faults``, ``link_errors``
   * - ``cg_status.cp_status``: ``good``, ``missing``, ``misaligned``,
       ``timeout``, ``framing``, ``crc_error``, ``disabled``
     - Status of a link in an event that leaves the block, sampled for every
       link of every event
     - ``link_errors``, ``link_faults``; ``disabled`` also by the bench
       table tests, which mask links
   * - ``cg_event.cp_resync``: ``resync``
     - Event whose majority ID is not the previous ID plus one
     - ``lock``, ``merger_flush``
   * - ``cg_event.cp_tracks``: ``none``, ``some`` (1 to 31), ``many``
       (32 to 127), ``full`` (128)
     - Tracks that leave with one event
     - ``merger_full_event`` (128), ``merger_removal_saturation`` (many)
   * - ``cg_truncation.cp_sector``: ``sector[0]`` to ``sector[7]``
     - Sector that truncates copies in an event
     - ``cover_sectors`` (each sector flooded in turn), ``full_occupancy``,
       ``dup_truncated``
   * - ``cg_truncation.cp_copies``: ``one``, ``several`` (2 to 71),
       ``many`` (72 or more)
     - Copies truncated in one sector and event
     - ``hough_fill`` (exactly one, and 72), ``cover_sectors``
   * - ``cg_peaks.cp_peaks``: ``none``, ``some`` (1 to 15), ``full`` (16),
       ``overflow``
     - Peaks that a sector with copies finds, ``overflow`` when more than 16
     - ``dup_overflow``, ``merger_full_event``, ``vertex_cases``
   * - ``cg_plateau.cp_size``: ``two``, ``three_four``, ``five_up``
     - Bins of an equal-count plateau that holds a peak (layer count equal
       and bins touching, diagonals included)
     - ``hough_peaks``, ``plateau``, ``cover_sectors`` (a staircase of six
       bins)
   * - ``cg_plateau.cp_peaks``: ``one``, ``several``
     - Peaks on one plateau, two for the crossing plateau
     - ``hough_peaks``, ``plateau``
   * - ``cg_duplicate.cp_kind``: ``same_sector``, ``phi``, ``eta``,
       ``diagonal``, ``corner``
     - Pair of fitted tracks that the duplicate rule joins, by the sectors
       that found them, and a track whose duplicates span the four sectors
       of a corner
     - ``merger_same_sector``, ``dup_truncated``, ``merger_wide_margins``,
       ``efficiency``
   * - ``cg_fate.cp_fate``: ``kept``, ``ownership_drop``,
       ``duplicate_removal``
     - What becomes of a fitted track
     - ``dup_counter``, ``merger_removal_saturation``
   * - ``cg_reject.cp_reason``: ``layers``, ``residual``, ``chi2``
     - Reason for a rejected fit: too few layers even with both cuts open,
       the residual cut, or the chi-square cut alone
     - ``merger_fit_reject``, ``fit_residual_cut``, ``fit_chi2``
   * - ``cg_vertex.cp_distance``: ``in_window``, ``at_window``,
       ``one_past``, ``beyond``
     - Distance of a kept track's z0 bin from the vertex bin, against the
       vertex window
     - ``vertex_cases``, ``vertex``
   * - ``cg_vertex.cp_bin``: ``lowest`` (0), ``middle``, ``highest`` (254)
     - Vertex bin of a tagged event
     - ``vertex_cases``
   * - ``cg_control.cp_action``, ``cp_traffic`` and their cross: ``commit``,
       ``relock`` and ``clear``, each ``idle`` and ``busy``
     - Write of a ``CTRL`` bit, busy when the timer is locked and an event
       is in flight
     - ``config``, ``relock``, ``counters``, ``cover_control`` (clear and
       re-lock with the timer unlocked)
   * - ``cg_commit.cp_phase``: ``first`` (0), ``early``, ``middle``,
       ``late``, ``last`` (35)
     - Cycle of the period in which a commit completes while locked
     - ``cover_control`` (one commit at each of the 36 phases),
       ``config_traffic``
   * - ``cg_commit.cp_consecutive``: ``consecutive``
     - Commit in the period right after the previous commit's
     - ``config``, ``cover_control``, ``merger_config_per_event``
   * - ``cg_table.cp_traffic``: ``idle``, ``busy``
     - Geometry table entry written, with or without events in flight
     - ``config``, ``config_traffic``
   * - ``cg_saturation.cp_counter``: ``bend_drop``, ``duplicate``
     - Counter read as 65535
     - ``counters``, ``saturation``, ``merger_removal_saturation``
   * - ``cg_reset.cp_input``, ``cp_output``, ``cp_pipeline``: ``quiet`` or
       ``frames_in``, ``quiet`` or ``frames_out``, ``empty`` or ``events``
     - Reset asserted while input words arrived in the last two cycles,
       while an output link was valid in the cycle before, and while events
       were in flight
     - ``reset``, ``reset_traffic``, ``cover_reset``, ``lock``
   * - ``cg_reset.cp_phase``: ``early``, ``middle``, ``late``
     - Cycle of the period in which a reset arrives while locked
     - ``reset_traffic``, ``cover_reset``, ``lock``
   * - ``cg_reset.cp_length``: ``one``, ``short`` (2 to 6), ``long``
     - Cycles with ``rst_ni`` low
     - ``cover_reset`` (1 and 12 cycles), ``reset_traffic``
   * - ``cg_first_cycle.cp_access``: ``read``, ``write``
     - APB access completing in the first cycle out of reset
     - ``reset`` (read), ``cover_reset`` (write)
   * - ``cg_first_header.cp_header``: ``header``
     - Header word in the first cycle out of reset
     - ``reset``, ``cover_reset``, ``lock``
   * - ``cg_table_read.cp_reader``: ``lookup``, ``scrub``, ``apb``, and
       ``cp_outcome``: ``clean``, ``single``, ``uncorrectable``, crossed
     - Table read by its kind and outcome, as the model sees it
     - ``table_upset_single`` (lookups with one wrong bit),
       ``table_upset_double`` (lookups and an APB read of an uncorrectable
       entry), ``table_scrub_sweep`` (scrub reads of both), and
       ``table_read_timing`` (APB reads of both)
   * - ``cg_table_collision.cp_case``: ``apb_write_cancels_write_back``,
       ``apb_write_after_read``, ``apb_over_write_back``, ``apb_over_scrub``,
       ``write_back_over_scrub``, ``second_find``, ``find_before_write_back``,
       ``find_while_other_pending``, ``write_back_dropped``,
       ``apb_write_failed``, ``apb_write_without_low_word``
     - Requests that meet on a table, as the model resolves them, and
       high-word writes refused for an empty holding register
     - ``table_collisions``, ``table_double_find`` (``second_find``,
       ``find_before_write_back``), ``table_hold_upset``
       (``write_back_dropped``), ``low_word_reset``, ``table_write_reset``,
       ``reset_first_access``, ``reset_random``, ``apb_timing`` and
       ``apb_errors`` (``apb_write_without_low_word``). No test is written to
       reach ``apb_write_failed``.
   * - ``cg_table_flip.cp_bits``: ``single``, ``double``, and
       ``cp_check``: ``entry``, ``check_bits``, crossed
     - Bits inverted by one table upset, and whether they include check bits
     - ``table_upset_single``, ``table_upset_double``,
       ``table_scrub_sweep``
   * - ``cg_upset.cp_group``: ``staging``, ``active``, ``commit_pending``,
       ``scrub_enable``, ``hold``, ``table_request``, ``write_back``,
       ``timer``, ``schedule``, ``fifo_pointers``, ``reset_chains``
     - Three-copy group of which one copy was upset
     - ``upset_config``, ``upset_control``, ``upset_fifo_pointers``,
       ``upset_reset_chain``, ``table_hold_upset``, ``upset_counter``

The three ``cover_`` tests exist for the points that the other tests missed.
``cover_control`` commits in 36 consecutive periods, each one cycle later in
its period than the last, sends one frame early by D/2 after an empty event
and one late by exactly D, and then re-locks with silent links and clears the
counters with the timer unlocked. ``cover_reset`` resets the block for 12 cycles while frames arrive
and leave and for one cycle while frames leave, each time with a staging write
pending that must complete in the first cycle out of reset. ``cover_sectors``
floods each sector in turn with every slot of every link, and sends grids of
15, 16 and 17 single-bin peaks and a six-bin staircase. The grids are judged
by the model only, because a link carries at most 16 stubs and a grid can lose
layers.

The coverage report of the ``make ci`` run of the Runs section hit all 96
bins, with no waiver. It merges the runs of the four builds, so it does not
show on its own that build 1-1 reaches every bin. A run that fails writes no
coverage file and adds nothing to the figure. The builds without the
estimator cannot reach ``cg_reject.cp_reason.residual`` and ``chi2``, and the
builds without the vertex histogrammer sample no ``cg_vertex`` point.

Line and branch coverage
------------------------

Every testbench is built with Verilator's line and branch counters, so the
coverage report reads the runs of ``make test`` and adds no run of its own.
``dv/coverage/report.sh`` merges the coverage files of every unit and
top-level run. A line of ``rtl/`` counts when a line or branch point spans it,
and it is covered when any instance in any build reached it. A branch is one
direction of an ``if`` or a ``?:`` at one place in the source. The report
fails below 90% of the lines or of the branches, when a run has left no
coverage file (unless it is a listed known issue that failed) and when a line
of the merged file cannot be parsed. An excluded line is named in
``dv/coverage/lines.waive`` by file and line, with its text and the reason,
and the report fails when the text on that line has changed. Uncovered lines
and branches are listed in ``build/coverage/uncovered.txt``. A missed
coverage target, of the lines, the branches or the cover points, would be
reported as listed only if ``dv/known_issues.list`` had a line named
``coverage``, and it has none.

The coverage report of the ``make ci`` run of the Runs section covered
97.0% of the lines (2,415 of 2,490) and 96.7% of the branches (646 of 668),
with no exclusion.

Shared stubs between fitted tracks
----------------------------------

With ``+SHARED_STUBS`` the tests ``dup_sweep`` and ``efficiency`` print, for
every pair of fitted tracks whose eta sectors differ by at most one, the number
of layers that hold the same stub in both tracks against the layer count of the
shorter track. A pair counts as a true duplicate when both tracks take most of
their stubs from the same generated track, and as distinct otherwise. The
duplicate rule of the specification (at least two shared stubs and at least half
the layers of the shorter track) was chosen from these counts. No make target
runs this report. The table gives the counts of loopback runs of the model,
made outside make by running the top-level testbench with ``+SHARED_STUBS``,
``+LOOPBACK`` and ``+MODEL_ESTIMATOR`` on the seeds of ``dv/tb/tests.list``,
both tests together. Each row is a layer
count of the shorter track, each column a number of shared stubs.

.. list-table::
   :header-rows: 1

   * - Pairs
     - Layers
     - 0
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - true duplicates, estimator
     - 4
     - 0
     - 1
     - 2
     - 3
     - 0
     - 0
     - 0
   * -
     - 5
     - 0
     - 0
     - 0
     - 2
     - 139
     - 0
     - 0
   * -
     - 6
     - 0
     - 0
     - 0
     - 0
     - 3
     - 244
     - 0
   * -
     - 7
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 601
   * - distinct, estimator
     - 4
     - 22
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
   * -
     - 5 to 7
     - 2,249
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
   * - true duplicates, no estimator
     - 5
     - 0
     - 0
     - 0
     - 4
     - 139
     - 0
     - 0
   * -
     - 6
     - 0
     - 0
     - 1
     - 1
     - 6
     - 243
     - 0
   * -
     - 7
     - 0
     - 0
     - 0
     - 1
     - 1
     - 3
     - 601
   * - distinct, no estimator
     - 5 to 7
     - 2,283
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0

No pair shares exactly one stub. The rule calls every true duplicate pair a
duplicate in both builds. It also merges the two distinct pairs of the
estimator build whose shorter track has 4 layers: in event 79 of the
``efficiency`` seed a 4-layer fit of quality 2, made of one track's stubs and
two stubs of another, loses to that other track's 7-layer fit. The two distinct
pairs with 6 layers and 2 shared stubs stay apart. In further loopback runs
of both tests over 21 seeds (6,552 and 2,100 events) the true duplicates of
the estimator build share as few as one stub where an eta boundary splits a
track and one piece picks noise stubs, but in every such pair one of the two
tracks lies outside its guard band, so no track leaves twice. These runs are
not repeated by any make target.

Measured targets
----------------

``make test`` prints the figures below in the test logs under
``build/test``, for the seeds of ``dv/tb/tests.list``. The targets are those
of the requirements and apply to every build that contains the units
involved. A test that misses its target fails.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Required
     - Build 1-1
     - Build 0-1
   * - Full-occupancy events without a lost word or a skipped event
     - ``full_occupancy``
     - 2,000
     - 2,000 events of 288 stubs, 8,008 frames and 272,336 words compared,
       none lost or skipped, 1,065 events with truncation
     - the same
   * - Latency over sparse and full events
     - ``latency``, ``full_occupancy``
     - equal, at most 320
     - 315 cycles for every event
     - 298 cycles for every event
   * - Track efficiency with 200 noise stubs
     - ``efficiency``
     - 95%
     - 98.9% (564 of 570 tracks), 6 lost and none duplicated, 5 of the 365
       tracks near a boundary among them
     - 98.8% (563 of 570 tracks), 7 lost and none duplicated, 6 of the 365
       tracks near a boundary among them
   * - Vertex bin within 2 bins of truth
     - ``vertex``
     - 95% of events
     - 98% (98 of 100 events)
     - 92% (92 of 100 events), target missed

The misses of ``efficiency`` and ``vertex`` are printed as a list in the test
log, each with its event and its truth.

In build 1-1 the six lost tracks are those of events 5, 16, 22, 24, 39 and 63
of the ``efficiency`` seed, five of them near a boundary. The two vertex
misses are events 47 and 85, whose vertex bins lie 3 bins from the truth.

In build 0-1 the seven lost tracks are those of events 5, 16, 22, 24, 39, 63
and 79, six of them near a boundary. Eight events miss the vertex, each by
3 bins, because z0 then comes from the line through two stubs. The ``vertex``
test therefore fails in that build and is listed in ``dv/known_issues.list``.

These figures are from the ``.ci/run`` of the release tree on two cores
(Runs), and its run on eight cores gave the same figures.

Formal proofs
-------------

SymbiYosys runs eight proofs of six properties at small sizes. Each property
is a set of assertions of the bound checkers in ``dv/sva``, so the same
assertions also run in every simulation. The lemmas of the harnesses and
``latency_within_limit`` are the exceptions, and they run in the proofs only.
The ranking proof restates two assertions of ``bht_merger_chk`` in its
harness, because that checker binds to the whole merger. The code proof
states its assertions in its harness, because they relate an encoder and a
decoder, and ``bht_ecc_decode_chk`` checks each decoder in simulation against
the same code. The wrapper proof adds ``repaired_next_cycle`` in its harness,
because only the harness knows when an upset happens.
A proof reads the units, their checkers and a small harness in
``dv/formal``, which drives the inputs of the units freely within the
assumptions listed below, resets them in the first cycle and may reset them
again at any later cycle. The checkers that the proofs read state their
properties as single expressions over counters and shadow registers, because
Yosys does not read implications or sequences.
``make formal`` runs the proofs and the deliberate test bugs of
``dv/formal/bugs.tsv`` and prints a summary. Every run writes its result to
``build/test/formal.<name>``. A proof that fails, times out (after
``FORMAL_TIMEOUT``, 900 s of wall time per run) or ends undecided is a
failure.

.. list-table::
   :header-rows: 1

   * - Proof
     - Units and size
     - Engine
     - Depth
   * - ``dist_conservation``
     - ``bht_distributor`` with its FIFOs, 2 lanes, a cap of 4 copies, FIFO
       depth 8, 4 intake cycles, period and fill window of 6 cycles, sectors
       0 and 1 checked
     - abc bmc3
     - bounded, 16 cycles from reset (two periods and part of a third)
   * - ``bank_exclusive``
     - event timer (2 links), ``bht_schedule``, the distributor's fill window
       (1 lane, cap 2, FIFO depth 2) and one accumulator of 2 columns by 32
       rows, all at the full period of 36 cycles
     - smtbmc, yices
     - unbounded, k-induction of depth 4
   * - ``latency_bound``
     - event timer (3 links) and ``bht_schedule``, build with the estimator,
       at the full period
     - smtbmc, yices
     - unbounded, k-induction of depth 20
   * - ``latency_bound_line``
     - as ``latency_bound``, build without the estimator
     - smtbmc, yices
     - unbounded, k-induction of depth 20
   * - ``rank_exclusive``
     - ``bht_merge_rank`` at the reduced size (8 sectors of 4 candidates, so
       32 tracks, 4 read lanes, 8 quality levels, period of 16 cycles), with
       the intake replaced by free inputs
     - smtbmc, bitwuzla
     - unbounded, k-induction of depth 2
   * - ``ecc_code``
     - ``bht_ecc_encode`` and three ``bht_ecc_decode`` at full size (64-bit
       entry, 72-bit word)
     - smtbmc, bitwuzla
     - complete, the logic has no state (mode prove, depth 1)
   * - ``tmr_reg``
     - ``bht_tmr_reg`` of 3 bits
     - smtbmc, yices
     - unbounded, k-induction of depth 4
   * - ``tmr_reg_wide``
     - ``bht_tmr_reg`` of 64 bits
     - smtbmc, yices
     - unbounded, k-induction of depth 4
   * - ``tmr_reg_sync``, ``tmr_reg_sync_wide``
     - ``bht_tmr_reg`` of 3 and 64 bits with ``ResetMode`` ``ResetSync``
     - smtbmc, yices
     - unbounded, k-induction of depth 4
   * - ``tmr_reg_none``, ``tmr_reg_none_wide``
     - ``bht_tmr_reg`` of 3 and 64 bits with ``ResetMode`` ``ResetNone``,
       compared once written
     - smtbmc, yices
     - unbounded, k-induction of depth 4

Distributor conservation
~~~~~~~~~~~~~~~~~~~~~~~~

The checker follows one stub, chosen freely by the solver, from the cycle it
enters the intake. The stub must leave once in the fill window of its own
event to every sector of its membership set, unless the cap truncates that
copy, and never to any other sector. Each copy must leave unchanged, in the
local frame of its sector, and behind exactly as many copies of the same
event as entered that sector ahead of it (earlier cycles, then lower lanes).
Because any stub can be the chosen one, nothing is lost, duplicated or
reordered in sectors 0 and 1 within the depth of the proof. The truncation counter must report, one cycle after each
acceptance decision, exactly the copies that the cap refused. The harness
starts intake events at least a period apart, opens each fill window at the
fixed delay of the schedule (``FillAnchor`` plus ``LatDistPop``, derived for
the reduced sizes by the formula of ``bht_pkg``), and changes the
configuration only with an intake start. Flushes may come in any cycle.

The proof leaves out the following:

* The membership set is the unit's own decision at its third stage. The
  multipliers of the eta test are cut, so their products are free and the
  proof holds for every membership set. The membership rule itself (the home
  sector and every neighbour within the margins) is the assertion
  ``membership_rule``, which runs only in simulation.
* The stub is recognised by its link and slot index. An event in which that
  pair occurs twice is not followed, which real traffic never produces. In
  the formal run the watched id is a free constant and the choice of event a
  free input. In simulation the id changes between intake events and the
  first stub with it is followed.
* The depth is 16 cycles from reset, which covers two periods and part of a
  third with the tail of one event overlapping the head of the next, but no
  longer histories. With the banked intake FIFO a depth of 24 no longer
  finished within the 15-minute limit of a run (step 18 was reached after
  12 minutes), so the depth was lowered from 24.
* Only sectors 0 and 1 are checked, one of each phi half. The other six
  sectors have the same acceptance logic and FIFO and differ only in their
  membership bits, which are free. Their FIFO contents are cut, which keeps
  the run short.
* The FIFO depth is twice the cap, so the proof does not show that the full
  build's depth of 108 entries is enough. The full-size FIFO is checked in
  simulation (``no_overflow`` of ``bht_sector_fifo_chk`` and ``hough_fill``).

Bank exclusion
~~~~~~~~~~~~~~

The assertion ``no_vote_during_scan`` of ``bht_accumulator_chk`` sits at the
read-modify-write stage (``hit_s6``). No bank may take a vote in a cycle in
which the scan reads and clears one of its rows. The proof runs the real event
timer and schedule, so period starts, re-lock flushes and resets fall in any
cycle that these allow, and the accumulator's stubs are free whenever the fill
window is open, which is a superset of what the distributor pops.

Lemmas make the proof inductive. ``bht_schedule_chk`` asserts that period
starts come at least a period apart (``period_spacing``, ``due_spacing``),
which the event timer ensures, and that consecutive events carry consecutive
numbers (``newest_number``, ``due_numbers_consecutive``), so two events less
than two periods apart use different banks. The harness ``bank_top`` adds
lemmas that tie the fill window, every stage of the vote pipeline and the scan
row to the period starts held by the schedule checker. The lemma on the
timer's last period start (``timer_start_lemma``) is in the shared harness
``dv/formal/timer_schedule.sv``, which also holds ``schedule_phase_lemma``.
The event timer's ``lock_on_header`` is left to the latency
proof, because it needs a deeper induction.

A flush clears both banks at once. Votes still in flight in that cycle are
discarded with the rest of their event, as the specification states for a
re-lock, and the property does not cover that cycle.

Latency
~~~~~~~

A bounded proof of the whole block would have to unroll more than L (315
cycles in the build with the estimator), because the lock comes before the
first period start. The proof covers instead the two units that fix every
event's timing, the event timer and the schedule controller, by induction and
at full period.

``bht_event_timer_chk`` shows that the lock places the period phase so that
the first period start falls exactly one period after the cycle of the locking
cluster's first header (``lock_on_header``, ``first_start_phase``), that
period starts then follow exactly every 36 cycles (``start_spacing``) until a
flush, and that a re-lock request flushes in the next cycle and unlocks the
timer. While locked, the timer ignores headers, so occupancy, truncation,
late or missing links and CRC errors cannot move a period start.
``bht_schedule_chk`` shows that every unit (geometry, distributor intake,
fill window, scan, association, track line, merger, ranking and egress)
starts exactly its ``Ofs`` constant after the period start, with that event's
index, and never starts for an event that a flush has cut.

The pin-to-pin figure follows from these facts. The header flag that the timer
reads is combinational from the input pins, so every period start falls whole
periods after the cycle in which the locking cluster's first header was on the
pins. With the links running at the nominal period, that is the cycle T0 of
each later event's first header. The egress starts ``ofs_egress`` cycles
after T0 (263 without and 280 with the estimator). Its frame timing, header two
cycles and trailer 35 cycles after the start, is asserted by
``frame_timing`` and ``control_timing`` of ``bht_egress_chk``. The trailer
therefore leaves at L = ``ofs_egress`` + 35, which is 298 and 315 cycles. The
harness asserts that ``latency()`` of ``bht_pkg`` is at most 320
(``latency_within_limit``). That function is a constant of the build, so
this assertion checks the package's figure, not the design's timing. No unit
between the period start and the egress feeds back into the schedule, and no
unit can stall, so the figure is the same for every event.

The proof leaves out the link receivers, which add no cycle to the header
flag, and the egress frame timing, which is checked only in simulation. The
timer runs with 3 links instead of 18, which changes only the width of the
majority count. The ``latency`` and ``full_occupancy`` tests measure L at the
pins.

Output slot ownership
~~~~~~~~~~~~~~~~~~~~~

The merger writes each kept track of an event to the output slot of its rank.
Two kept tracks of one event must never get the same rank, and every rank
must lie below the event's track count in the summary (``no_shared_rank``
and ``rank_below_count`` of ``bht_merger_chk``). The proof
``rank_exclusive`` shows both for ``bht_merge_rank``. Its harness
``dv/formal/rank_top.sv`` starts intake events at least a period apart and
each ranking exactly one period after its intake start, as the latency proof
shows for ``bht_schedule``. Flushes and resets may come in any cycle.

The intake is replaced by free inputs that keep to the bounds of a counting
sort. At each rank start the rank bases and the total are free, except that
the base of a level is at most the base of every level above it, the base of
level 0 is at most the total, and the total is at most 32. The entries read
then arrive one cycle after a ranking step, four per cycle, with free valid
bits and qualities. Over the ranking, the entries of a level may not
outnumber the difference between its base and the base of the level above
(the total, for level 0). The real intake reads exactly the kept tracks that
its quality histogram counted and meets these bounds with equality. The
other fields of a track and the sector flags never reach a rank, and they
are held at zero.

``bht_merger_chk`` states its assertions with implications and binds to
``bht_merger``, so the harness restates them as immediate assertions.
``rank_below_count`` keeps the checker's expression. ``no_shared_rank``
follows one rank, chosen freely by the solver and held constant, from each
rank start, and fails on a second write of that rank or on two writes of it
in one cycle. Because any rank can be the chosen one, this is the checker's
assertion for all ranks at once.

Lemmas make the property one-step inductive. They tie the next-rank counter of
each level to its base plus the entries of that level read so far, give each
rank in the output stage as that counter less the entries of the stage plus
the earlier entries of the same level in the cycle, keep the range of each
level below the ranges of the levels above it, match the total with the
event summary, and place no rank start inside a ranking in progress. They read
signals inside ``bht_merge_rank`` (``next_rank_q``, ``next_rank_d``,
``lane_rank``, ``read_live_s1``, ``read_parity_s1`` and the busy, step and
parity flops of its sequencer), and a rename there must be made in the
harness too. The proof uses bitwuzla because yices had not finished the
induction step after 3 minutes, where bitwuzla needs less than one.

A cover run of the same harness (mode cover, depth 24, outside ``make
formal``) reached four entries of one quality in one read cycle with a first
rank above zero, and the last rank of an event of more than 8 tracks, each 19
cycles after reset. The assumptions therefore leave such rankings possible.

The proof leaves out the following:

* The intake's quality histogram and its track buffers. That the rank bases
  count exactly the kept tracks that the ranking then reads, from the buffer
  of the right parity and with the outcome bits of the same event, is assumed.
  It is checked only in simulation, where ``no_shared_rank`` and
  ``rank_below_count`` run on the whole merger in every test. A first
  harness with the real intake and no lemmas, run with yices to a depth of 30,
  had neither passed the first ranking cycles of its base case nor finished
  its induction step after 5 minutes. The solvers have to relate popcounts
  over all 32 entries there.
* The timing margin between the rank bases and the rank start, which the
  intake sets. The bases are ready 4 cycles before the rank start at the
  reduced size and in the cycle of the rank start at full size.
* The duplicate remover, the output buffer and the egress read port, which
  places rank r at link r mod 4, slot r div 4.
* The full size. The ranking logic is the same for 128 tracks, with wider
  counters and 32 read cycles.

Table code
~~~~~~~~~~

The harness ``ecc_top`` encodes a free 64-bit entry with ``bht_ecc_encode``
and reads the word through three decoders: as written, with one bit inverted
and with two bits inverted. The positions of the inverted bits are free
inputs, assumed below 72 and distinct. A word as written must come back
unchanged with neither flag (``clean_unchanged``). A word with one inverted
bit must come back equal to the written word with ``corrected_o`` set and
``uncorrectable_o`` clear (``single_corrected_in_place``). A word with two
inverted bits must have ``uncorrectable_o`` set and ``corrected_o`` clear
(``double_detected``). ``encode_matches_columns`` compares the encoder's
word with the entry and check bits computed from a column table that the
harness builds from the specification's rule, the 56 columns of weight 3 in
ascending order and then the eight of weight 5 that it lists. The encoder and
the decoder share the column function of ``bht_pkg``, so without this
assertion a wrong column could pass on both sides.

The logic has no state, so one step covers every entry and every pair of
positions. Yices had not finished this step after 10 minutes, because the
check bits are long parities, and bitwuzla proves it in about 10 s.

``bht_ecc_decode_chk`` binds to every decoder in simulation. It computes the
syndrome of the word that the decoder is given and requires the following:
a word without error passes unchanged with neither flag, a nonzero syndrome
sets exactly one flag, a corrected word is a code word one bit away from the
input, and ``uncorrectable_o`` is set only where no single inverted bit
explains the syndrome. The decoder has no clock, so these concurrent
assertions are sampled on every change of its input, on the values held
until then. The last word of a run is therefore not checked.

Triple-redundant register
~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``tmr_top`` drives ``bht_tmr_reg`` with free reset, write enable
and data, and with a free upset input for every bit of every copy. The RTL
has no port for an upset, so the Yosys script ``dv/formal/tmr_upset.tcl``
places an inverter on the D input of each bit of each copy's flop with the
``mutate`` command, switched by the harness input of that copy and bit. An
upset in cycle t therefore inverts the copy from cycle t + 1. The harness
assumes that no two copies of one bit are upset in the same cycle. This is
weaker than the specification's one upset within two cycles, so the proof
covers that case.

The assertions ``q_matches_plain`` and ``upset_when_copies_differ`` of
``bht_tmr_reg_chk`` compare ``q_o`` with a plain register of the same reset
value, write enable and data, and ``upset_o`` with a comparison of the
three copies. The harness adds ``repaired_next_cycle``, by which ``upset_o``
is set exactly in the cycle after an upset, so every upset is repaired at
the next edge and counted once. Both widths are proved by k-induction of
depth 4 with a reset value that mixes ones and zeros. Depth 2 is enough for
the induction step, and depth 4 lets the base case reach the counterexample
of F13 from reset. In simulation ``bht_tmr_reg_chk`` binds to every wrapper
and starts checking at the first reset, because the copies and its plain
register start from random values. In the no-reset mode the plain register is
known, and the majority compared with it, only from the first write after that
reset.

The proof leaves out the following:

* Two copies of one bit upset in the same cycle, which the specification
  does not cover.
* The keep attribute and the three flops of every bit in the netlist, which
  ``make synth`` checks.
* The registered OR of ``upset_o`` in each unit and the corrected-upset
  counter of the register file.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

Each row of ``dv/formal/bugs.tsv`` is one fault, applied by ``make formal`` to
a copy of the RTL, never to the source tree. Its proof must fail on the copy.

.. list-table::
   :header-rows: 1

   * - Bug
     - Fault
     - Proof
   * - F01
     - the cap accepts one copy too many
     - ``dist_conservation``
   * - F02
     - the FIFO pops entries of any event in a fill window
     - ``dist_conservation``
   * - F03
     - the scan starts one cycle before the last vote of its event
     - ``bank_exclusive``
   * - F04
     - votes go to the bank of the other parity
     - ``bank_exclusive``
   * - F05
     - a flush leaves the events in flight in the schedule
     - ``latency_bound``
   * - F06
     - the event timer counts a period of 35 cycles
     - ``latency_bound``
   * - F07
     - every unit starts one cycle early
     - ``latency_bound_line``
   * - F08
     - the two FIFO read ports are swapped
     - ``dist_conservation``
   * - F09
     - every copy takes the local phi of phi sector 0
     - ``dist_conservation``
   * - F10
     - the ranking stage does not count earlier entries of the same quality
       in its read cycle
     - ``rank_exclusive``
   * - F11
     - the event summary reports one track fewer than the total
     - ``rank_exclusive``
   * - F12
     - the decoder names data bit i by the column of bit i XOR 1, so one
       inverted data bit is corrected in its neighbour
     - ``ecc_code``
   * - F13
     - the third copy reloads its own value, not the write or the majority
     - ``tmr_reg``

The testbench has its own table of deliberate test bugs,
``dv/tb/bugs/bugs.tsv``, in the same form with a test and the error message
that the test must print in place of the proof. A row whose line is ``-`` adds
that file to the copy's file list. The test is either a top-level test, run in
build 1-1, or a unit testbench named by its folder (``dv/unit/vertex_hist``),
run with seed 1. ``dv/tb/bugs/run.sh`` copies the tree, applies the rows of
each bug, builds that testbench on the copy and runs the test. It runs outside
``make ci``, because every bug needs its own build of the testbench. A bug
counts as caught only when its test fails with the row's message, so a build
error, a time-out or another error is not a catch.

.. list-table::
   :header-rows: 1

   * - Bug
     - Fault
     - Test
   * - T01
     - one more register stage on the four output links, and one more cycle
       in ``latency()``, so the design and its ``BUILD`` value agree on a
       latency one cycle longer than the specification's
     - ``latency``
   * - T02
     - the vertex lane merge compares each lane's bin with every other lane,
       valid or not. A dropped entry in a higher lane than a kept track of its
       bin adds its weight to the track's, and one in a lower lane suppresses
       the track.
     - ``dv/unit/vertex_hist``
   * - T03
     - the fault of T02
     - ``merger_same_sector``

On the RTL of this release ``dv/tb/bugs/run.sh`` reported T01, T02 and T03
caught. The ``latency`` test measured 316 cycles for its first event against
the specified 315 and failed with a latency mismatch. In T02 and T03 the
checker ``bht_vertex_chk`` stopped the run at the first histogram that
differed from the weights of the kept tracks (``histogram_is_sum_of_weights``).
For T02 that was the first event of the vertex unit case "dropped duplicate
beside its kept track", with entry 4 kept and entry 5 dropped in one bin. Both
copies were also run once by hand with ``+verilator+error+limit+1000``, so that
the assertion does not stop them. The unit case then reported vertex bin 240
against the expected 126, and in ``merger_same_sector`` the scoreboard found
a wrong vertex bin in the header of event 5 and wrong vertex flags in its
track words.

Results
~~~~~~~

The runs below were made with the targets of ``make formal`` on a machine
that other jobs kept at a load of about 40 on 8 cores, so the wall times are
several times those of an idle machine. The processor times are those of the run and its
solvers, and they add up to about 12 minutes, which four cores share, with
``dist_conservation`` the longest single run. A whole ``make formal`` at that
load took 8 minutes and reported 13 runs passed and none failed.

The rows from ``dist_conservation`` to F09 come from runs that predate the
change of the schedule controller that tracks events by slot and phase, and
they name the assertions of that time. The change replaced the lemma
``age_matches_starts``, on which F05 failed, by ``slot_matches_starts`` of
``bht_schedule_chk``, and it rewrote the harnesses of ``bank_exclusive`` and
``latency_bound``. The rows of ``rank_exclusive``, F10 and F11 come from a
later run on the changed schedule. The earlier two-core ``make ci``
run and a ``make formal`` run after the Verible formatting of this release ran
all thirteen again on the changed RTL, and the ``make ci`` run of the Runs
section ran them with the ranking proof and its two bugs, sixteen runs in all.
Every proof held and every bug was caught in each of these runs. In the
``make formal`` run F03 failed on ``no_vote_during_scan``, F05 on
``schedule_phase_lemma`` and F07 on ``unit_start_at_offset``. The assertions
of the other bugs and the times of these runs are not recorded here.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Wall (s)
     - Processor (s)
   * - ``dist_conservation``
     - proved to depth 16 (with the banked intake FIFO, run on its own at a
       load of about 15)
     - 279
     - 142
   * - ``bank_exclusive``
     - proved
     - 302
     - 91
   * - ``latency_bound``
     - proved
     - 127
     - 37
   * - ``latency_bound_line``
     - proved
     - 114
     - 35
   * - F01
     - fails, ``accepted_within_cap``
     - 68
     - 25
   * - F02
     - fails, ``pop_not_beyond_accepted``
     - 107
     - 35
   * - F03
     - induction step fails, ``no_vote_during_scan``
     - 109
     - 45
   * - F04
     - induction step fails, ``hit_bank_lemma``
     - 114
     - 45
   * - F05
     - induction step fails, ``age_matches_starts``, a lemma of the
       schedule before the change. In the later ``make formal`` run F05
       failed on ``schedule_phase_lemma``.
     - 49
     - 23
   * - F06
     - induction step fails, ``phase_after_start``
     - 48
     - 23
   * - F07
     - induction step fails, ``unit_start_at_offset``
     - 38
     - 21
   * - F08
     - fails, ``watched_copy_in_place``
     - 64
     - 28
   * - F09
     - fails, ``watched_copy_in_place``
     - 110
     - 32
   * - ``rank_exclusive``
     - proved
     - 33
     - 28
   * - F10
     - induction step fails, ``lane_rank_lemma``
     - 4
     - 2
   * - F11
     - induction step fails, ``total_lemma``
     - 4
     - 2
   * - ``ecc_code``
     - proved
     - 13
     - 19
   * - ``tmr_reg``
     - proved
     - 1
     - < 1
   * - ``tmr_reg_wide``
     - proved
     - 1
     - < 1
   * - F12
     - fails, ``single_corrected_in_place``
     - 2
     - < 1
   * - F13
     - fails at step 3 from reset, ``repaired_next_cycle``
     - 1
     - < 1

In the runs of the table, F03 to F07 show up as a failed induction step,
with no counterexample from reset within the depth of the base case. ``make
formal`` counts a failed step as a failed proof, for the proofs and for the
bugs alike. A failed step shows that the property is no longer inductive on
the changed copy, not that a trace from reset reaches the fault, so these
five bugs are weaker evidence than F01, F02, F08 and F09.

The rows of ``rank_exclusive``, F10 and F11 come from a later run of ``make
-j2 formal.rank_exclusive formal.bug.F10 formal.bug.F11`` at a load of about
17 on 8 cores. Both bugs also fail only
a lemma of the induction step. A bounded run from reset on each copy, with the
lemmas removed (mode bmc, depth 22, outside ``make formal``), failed
``no_shared_rank`` for F10 and ``rank_below_count`` for F11, each 19 cycles
after reset.

The rows of ``ecc_code``, ``tmr_reg``, ``tmr_reg_wide``, F12 and F13 come
from one run of ``make NPROC=2`` with these five targets on the RTL with the
upset protection, at a load of about 10 on 8 cores. F12 is caught in the
single step of its proof, with one entry and one inverted data bit as the
counterexample. F13 is caught in the base case, after a write that the third copy does
not take, so the proof reaches it from reset. A later ``make NPROC=2
formal`` on the RTL with the triple-redundant timer, schedule and FIFO
pointers, at the same load, reported all 21 runs passed in 4 minutes of wall
time. The times of its single runs are not recorded here.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults of the RTL, one per row: the
file, the line, the old and the new text, the unit testbench that must catch
the fault, whether the line is control or data logic, and the reason where a
row is waived. ``dv/mutants/draw.sh`` draws the lines with ``shuf`` from a
fixed seed, half of them in control logic, and picks each fault from a fixed
list of operators that apply to the line. Later draws only add rows. The line
number is a hint that ``dv/mutants/run.sh`` carries through later edits of the
file, and the row is placed by its old text.

``make mutants`` and ``make ci`` apply each row to a copy of the RTL, build
the row's unit testbench on the copy and run seeds 1 to 3. A seed that fails
kills the mutant. A row with an equivalence proof in ``dv/mutants/eqy`` is
proved instead of simulated. A row whose unit testbench does not pass yet is
not run. The summary fails on a survivor, a run stopped by its wall-clock
limit (ten times the unchanged run plus 60 s), a failed proof, a row that
cannot be placed, and more than two waivers. A row that does not build or
whose line is gone fails nothing and is then taken out of the table.

The table has 53 rows, 28 in control and 25 in data logic. The ``make ci``
run of the Runs section ran the first 41 of them, killed 30, proved 9
equivalent and found none surviving. Two are waived: M013, which changes only
an elaboration check of ``bht_accumulator`` (its ``$error`` fails lint and
the simulation is unchanged), and M022 of ``bht_track_line``, whose two
branches return ``Z0Min`` when the value equals ``Z0Min``.

The ten rows M047 to M056 were drawn over the lines that the upset protection
added or changed: four in ``bht_geom.sv`` and two each in ``bht_regfile.sv``,
``bht_event_timer.sv`` and ``bht_sector_fifo.sv``, five in control and five
in data logic. Each runs against the unit testbench that compiles its file.
``bht_schedule.sv`` changed as well, but no unit testbench compiles it, so no
row was drawn on it. The rows were committed before any of them ran. Each was
then run with ``make NPROC=2 mutant.<id>``, and all ten were killed by
seed 1. M057 was drawn on the holding register's full flag, which it drops
from the write error, and ``dv/mutants/run.sh one M057`` killed it with
seed 1 of ``backend``, whose first high-word write before any low word saw
no ``PREADY`` in its first access cycle. The four older rows of
``bht_regfile.sv`` (M024, M028, M051 and M052) were run again on the changed
file and killed. M058 takes the reset away from the full flag, so a low
word written before a reset still counts as held after it, and seed 1 of
``backend`` killed it through ``full_cleared_by_reset`` at the first reset in
traffic.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Unit
     - First failure
   * - M047
     - the pending write-back's valid bit is written only on a cancel or
       when a find and a take meet, so a found upset is not written back
     - ``geom``
     - table compared with the model, an entry still holds its upset bit
   * - M048
     - write-backs and scrub reads no longer enable the table macro unless
       both come in one cycle
     - ``geom``
     - table compared with the model, as M047
   * - M049
     - a table write is taken for an APB table read, and a read for none
     - ``geom``
     - ``read_data_held`` of ``bht_geom_chk``
   * - M050
     - a re-lock flush sets the table drop of the output stage
     - ``geom``
     - an output without a lookup 8 cycles earlier
   * - M051
     - a table access starts only while another is held
     - ``backend``
     - ``response_within_period`` of ``bht_regfile_chk``
   * - M052
     - ``CTRL`` and ``SCRUB`` are not writable
     - ``backend``
     - ``PSLVERR`` where the testbench expects none, in cycle 17
   * - M053
     - a re-lock flush leaves the event timer locked
     - ``ingress``
     - timer lock compared with the model
   * - M054
     - a re-lock flush opens the timer's stub cycles
     - ``ingress``
     - a lane marked as a stub slot outside the stub cycles
   * - M055
     - the intake FIFO's tail pointer is never written
     - ``distributor``
     - ``head_is_oldest`` of ``bht_sector_fifo_chk``
   * - M056
     - the intake FIFO's read pointer subtracts the bypassed entries
       instead of adding them
     - ``distributor``
     - ``head_is_oldest`` of ``bht_sector_fifo_chk``

Only M017 is proved by eqy, and no row by mcy. Five rows are proved by plain
Yosys scripts and three by SymbiYosys on a miter of the distributor. Five of
the nine proofs run at reduced parameters, to keep them short, so they show
the equivalence at those sizes only. At the full size these five rest on the
argument given at the top of their script.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Tool
     - Parameters
   * - M006, M008, M009
     - ``bht_distributor``
     - SymbiYosys, mode prove (``abc scorr``, then ``pdr``), on the miter
       ``distributor_miter.sv`` of the unit and its changed copy
     - reduced: 1 lane, a cap of 2 copies, FIFO depth 2, 2 intake cycles and
       a window of 4
   * - M017
     - ``bht_accumulator``
     - eqy, SAT strategy of depth 2, on the input cone of ``vote_layer_q``
     - full size
   * - M026, M027
     - ``bht_merge_output``
     - Yosys ``equiv_make`` and ``equiv_simple`` on the next state of
       ``out_q``
     - reduced: ``-G Candidates=4``
   * - M030
     - ``bht_merge_intake``
     - Yosys ``equiv_make`` and ``equiv_simple`` on the next state of
       ``read_body_s1``
     - full size
   * - M032
     - ``bht_estimator``
     - Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` on the
       flattened unit
     - full size
   * - M046
     - ``bht_egress``
     - Yosys ``equiv_make`` and ``equiv_simple`` on the whole unit
     - full size, build with the histogrammer only

Five rows have left the table since the first draw, each because RTL changes
removed its line. M007 and M041 also had equivalence proofs, which left with
them.

.. list-table::
   :header-rows: 1

   * - Row
     - Old text and file
     - Change that removed the line
   * - M007
     - ``intake_parity_q <= 1'b0;`` in ``bht_distributor.sv``
     - the distributor's intake and fill window moved onto ``bht_event_seq``
   * - M021
     - ``read_active_q <= read_slot_q != SlotWidth'(Slots - 1);`` in
       ``bht_track_line.sv``
     - the track line's candidate reads moved onto the shared event
       sequencer
   * - M029
     - ``assign lane_keep[pipe] = take & owned(`` in ``bht_merger.sv``
     - the ownership rule moved into the duplicate remover. The row stayed in
       the table until the earlier two-core run found the line gone.
   * - M041
     - ``for (int bin = 0; bin < Bins; bin++) begin`` in ``bht_vertex.sv``
     - the single-bank histogram fill and the window search in two halves
   * - M042
     - ``fill_busy_q   <= 1'b0;`` in ``bht_vertex.sv``
     - as M041

Three rows were re-pointed instead of removed. When an RTL change rewrote
their line, their old and new text were rewritten to the new line with the
same operator, so they no longer apply the fault first drawn.

.. list-table::
   :header-rows: 1

   * - Row
     - Drawn on
     - Now on
   * - M031
     - ``valid: (sched_track_i.start || read_active_q) && !flush_i,`` in
       ``bht_estimator.sv``
     - ``valid: read_live && !flush_i,`` in ``bht_estimator_control.sv``,
       after the estimator's candidate reads moved onto the shared event
       sequencer
   * - M038
     - ``return (owned_x && !owned_y) || (owned_x == owned_y && entry_x <
       entry_y);`` in ``bht_dup_remover.sv``
     - ``return (quality_x > quality_y) || (quality_x == quality_y &&
       ahead);``, rewritten twice, when the address order became ``ahead``
       and when quality was put ahead of ownership
   * - M040
     - ``assign snap = fill_busy_q && fill_step_q == StepWidth'(StepSnap) &&
       !flush_i;`` in ``bht_vertex.sv``
     - the same expression on ``fill_busy`` and ``fill_step``, after the
       single-bank histogram fill

Gate level
----------

The gate-level checks run unit by unit. Even at the reduced size the whole
block maps to about 1.3 million cells, whose cell functions do not fit
Verilator in the memory of this machine, so the block is not run in gates as
a whole. Each unit of build 1-1 (the units of ``SYNTH_UNITS`` in
``syn/synth.mk``) is mapped at full size by the rule of ``make synth-unit``
(``syn/synth.tcl``), with its SRAM macros as instances, and ``make gate`` then
checks every netlist twice:

* ``smoke`` on the class testbench in Verilator, with the netlist in place of
  one copy of the unit and the rest of the block in RTL.
* Reset from X in Icarus on the netlist alone.

For Verilator, Yosys reads the netlist with the function of every cell from
the Liberty file of the slow corner, flattens it and writes it out
(``dv/gate/cells.tcl``). Flops become Yosys flops with their asynchronous
reset, and the logic between them is written as the gates of the cell
functions, with no remapping or optimization. The SRAM macros take the PDK's
behavioural models (``FUNCTIONAL``). A wrapper made from the header of the
unit's RTL (``dv/gate/wrapper.awk``) keeps the module name, parameters and
ports. It places the netlist where the instance's parameters are those of the
synthesis and the unit's RTL, renamed, elsewhere. Pair 0 of ``bht_geom`` and
pipe 0 of ``bht_estimator`` therefore run in gates while the other copies stay
RTL.

``bht_sector`` has no parameter that tells its eight copies apart, and
``rtl/`` is not changed for the gate level. Its build therefore reads a copy
of ``rtl/bht_top.sv``, made in the build folder, in which the instance inside
the sector generate loop passes the loop index to an added wrapper parameter
(``GateIndex``, -1 by default). Only sector 0 runs the netlist. The copy is
made by a pattern that allows any spacing and line breaks, and the build stops
unless exactly one instance was changed.

The netlist prints a line when the simulation starts, and the run fails
unless exactly one such line is printed. The bound checker of the unit itself
looks at its internal signals and is left out of that unit's build
(``bht_schedule_chk``, ``bht_geom_chk``, ``bht_distributor_chk``,
``bht_estimator_chk``, ``bht_merger_chk``, ``bht_vertex_chk``,
``bht_egress_chk`` and ``bht_regfile_chk``). The checkers of modules inside
a unit have nothing to bind to in its gate copy and still check the RTL
copies. Coverage counters are off. The C++ is written in output groups and
compiled without optimization with ``TOP_BUILD_JOBS`` jobs, because the build takes
minutes and the ``smoke`` run only seconds.

The upset interface of the testbench (``dv/tb/bht_upset_if.sv``) reaches the
state of the units by hierarchical reference. A netlist has none of those
signals, and the RTL copies beside it sit one level down in the wrapper, so
no path into the unit in gates is valid in any copy. The build of a unit
therefore defines ``BHT_GATE_<unit>`` (for example ``BHT_GATE_bht_geom``),
which leaves every reference into that unit out of the interface. A state
group that spans two units, such as ``tracks`` of the merger and the egress,
is left out when either of them is in gates. A test that upsets state of the
unit in gates stops with an error in that build, and ``smoke`` upsets
nothing. The RTL build defines no guard.

The reset check runs the netlist in Icarus on the PDK's own cell models
(``sg13g2_stdcell.v`` and ``sg13g2_udp.v``, ``-gno-specify``) and SRAM models,
in ``dv/gate/gate_reset_tb.sv``, with the port declarations and the output
checks written from the netlist by ``dv/gate/ports.awk``. Nothing is
initialized. ``rst_ni`` is unknown for 2 cycles and low for 8, and the other
inputs are unknown until the middle of reset and zero after it. From the cycle
in which ``rst_ni`` rises and for 400 cycles, every output of the unit must be
0 or 1 in every cycle, except the data outputs below, whose unknown bits are
only counted. An output given as a number of structs keeps the valid field at
the top of each struct checked. The inputs stay idle, so no event starts. The
check shows that reset alone brings every control output to a known value.
For the block, this covers the output links' valid and ctrl (``bht_egress``)
and ``PREADY`` and ``PSLVERR`` (``bht_regfile``).

The data outputs are those that the unit's own document defines only under a
valid bit or a start pulse, and every other output is checked.

.. list-table:: Data outputs that may stay unknown after reset (``GATE_DATA`` in ``dv/gate/gate.mk``)
   :header-rows: 1

   * - Unit
     - Outputs
     - Reason
   * - ``bht_schedule``
     - the configuration copies (``sched_*_cfg_o``) and descriptors
       (``sched_*_desc_o``)
     - each unit reads its copy at its start pulse, and the copies are first
       loaded for the first event (Bodmin-HT architecture, Configuration and
       events in flight)
   * - ``bht_ingress``
     - ``align_sched_desc_o``
     - event descriptor, read under ``align_sched_desc_valid_o`` (Link
       ingress, Ports)
   * - ``bht_geom``
     - ``geom_dist_stub_o`` except its valid field, ``geom_reg_lut_rdata_o``
     - stub fields under valid, and the entry of the last table read, which
       holds nothing before the first read (Geometry transform and sector
       distributor, Geometry transform)
   * - ``bht_distributor``
     - ``dist_sector_pop_stub_o`` except the valid field of each of its 16
       copies
     - a sector votes a copy only when its valid bit is set (Sector pipeline,
       Bin function)
   * - ``bht_estimator``
     - ``line_merge_track_o`` except its valid, sector and candidate fields
     - track fields come from data registers without reset and are used under
       ``track.valid``, while the valid bit, sector and candidate number come
       from the reset control pipeline (Track estimator, Reset and flush)
   * - ``bht_merger``
     - ``merge_vertex_track_o`` except the valid field of each lane
     - a lane carries a track only when valid (Back end, Merger)

``make gate`` runs every unit in turn, so that one large testbench build runs
at a time, and ``make gate-test.<unit>`` and ``make gate-reset.<unit>`` run one
check. A netlist that is missing or older than the RTL is made again by the
synthesis rule, and a unit whose synthesis fails fails ``make gate``.
``make gate-report`` prints one row per unit with the cells, the gates of the
cell functions, the time and peak memory of the Verilator and compiler steps
and both results, and fails unless every unit has passed both checks.
``make gate`` runs outside ``make ci``.

``make gate-upset.<unit>`` checks the protection in gates. It runs two
copies of the unit's netlist in Icarus from reset with the same inputs, and in
the second forces one net to its opposite value over one rising edge. A case
upsets one copy of a protected register and must leave every output of the
two copies equal, with the upset counted as often as the unit's file in
``dv/gate`` says. A control forces the voted output over the same edge and
must change an output, which shows that the comparison sees a wrong value of
that register. The copies reload from a vote of their own in the netlist, so
a control lasts one cycle and shows only where the register is read in that
cycle. The control of the full flag changes ``PREADY`` and ``PSLVERR``
because a high-word write is in its access phase at the forced edge with the
seed of ``GATE_UPSET_SEED``. ``GATE_UPSET_UNITS`` names the units
with a case file, and ``make gate`` runs them after the other two checks.

.. list-table:: Gate-level upset cases
   :header-rows: 1

   * - Unit
     - Cases
     - Controls
   * - ``bht_regfile``
     - one copy of a bit of the staging set, the active set, ``SCRUB``,
       ``COMMIT_PENDING``, the holding register, its full flag and the table
       request's valid bit, under random APB traffic and table answers
     - the vote of the staging set, the active set, ``SCRUB`` and the full
       flag
   * - ``bht_reset_sync``
     - each flop of each chain, counted once, and a last flop in a second
       reset and a flop over the edge that releases it, not counted
     - the vote, in normal operation and over the release

Results
~~~~~~~

Every netlist below was made by one ``make synth`` run on a clean checkout of
this release, and every check used it. ``make gate-test.<unit>``
and ``make gate-reset.<unit>``, the steps of ``make gate``, were then run for
every unit in three streams of units side by side, so that the largest
testbench builds ran apart, and ``make gate-report`` was run over all eleven
units. Layout runs shared the machine, so the times are not those of an idle
machine. Cells are those of the synthesized netlist and gates those of its
cell functions. Each time is the wall time and peak memory of one step, as
recorded by ``/usr/bin/time`` in ``make gate``: Yosys writing the cell
functions, the Verilator step and the C++ compile of ``tb_top``, and the
Icarus build and run of the reset check. The Icarus figure is the build and
the run together, with the larger of their two peaks.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Gates
     - ``smoke``
     - Reset from X
     - Yosys
     - Verilator
     - Compiler
     - Icarus
   * - ``bht_reset_sync``
     - 3
     - 4
     - passed
     - passed
     - under 1 s, under 0.1 GB
     - 67 s, 1.0 GB
     - 224 s, 0.6 GB
     - under 1 s, under 0.1 GB
   * - ``bht_ingress``
     - 70,773
     - 178,845
     - passed
     - passed
     - 27 s, 1.2 GB
     - 187 s, 2.4 GB
     - 242 s, 1.0 GB
     - 12 s, 0.7 GB
   * - ``bht_schedule``
     - 7,954
     - 23,788
     - passed
     - passed
     - 2 s, 0.1 GB
     - 74 s, 1.1 GB
     - 54 s, 0.6 GB
     - 3 s, 0.1 GB
   * - ``bht_geom``
     - 2,222
     - 5,826
     - passed
     - passed
     - under 1 s, 0.1 GB
     - 69 s, 1.1 GB
     - 82 s, 0.6 GB
     - under 1 s, under 0.1 GB
   * - ``bht_distributor``
     - 314,558
     - 980,177
     - passed
     - passed
     - 136 s, 5.7 GB
     - 603 s, 10.0 GB
     - 102 s, 1.1 GB
     - 63 s, 3.4 GB
   * - ``bht_sector``
     - 229,181
     - 722,477
     - passed
     - passed
     - 92 s, 4.5 GB
     - 473 s, 7.4 GB
     - 101 s, 1.2 GB
     - 47 s, 2.5 GB
   * - ``bht_estimator``
     - 106,706
     - 257,103
     - passed
     - passed
     - 36 s, 1.8 GB
     - 201 s, 3.1 GB
     - 129 s, 0.7 GB
     - 13 s, 1.0 GB
   * - ``bht_merger``
     - 267,849
     - 866,967
     - passed
     - passed
     - 179 s, 5.3 GB
     - 589 s, 8.8 GB
     - 277 s, 8.1 GB
     - 69 s, 3.0 GB
   * - ``bht_vertex``
     - 69,843
     - 172,884
     - passed
     - passed
     - 16 s, 0.8 GB
     - 137 s, 2.1 GB
     - 127 s, 0.6 GB
     - 8 s, 0.7 GB
   * - ``bht_egress``
     - 6,483
     - 13,831
     - passed
     - passed
     - 1 s, 0.1 GB
     - 79 s, 1.1 GB
     - 77 s, 0.7 GB
     - 1 s, 0.1 GB
   * - ``bht_regfile``
     - 14,375
     - 42,307
     - passed
     - passed
     - 3 s, 0.2 GB
     - 92 s, 1.3 GB
     - 96 s, 0.6 GB
     - 3 s, 0.2 GB

In every ``smoke`` run exactly one copy of the unit ran the netlist and
printed its line. Each run lasted 2,488 cycles, checked 48 output frames
(1,704 words) against the model with no mismatch and measured a latency of
315 cycles, which is L, on all 10 events. Every reset check ended with no
unknown control output in the 400 cycles after reset. ``make gate-report``
gave every unit PASS in both checks and passed.

The largest build was that of ``bht_distributor``, whose Verilator step took
603 s and peaked at 10.0 GB. The Verilator step of ``bht_merger`` peaked at
8.8 GB, and that of ``bht_sector``, with one sector in gates, at 7.4 GB.
Compiling the C++ without optimization took 54 to 277 s per unit. The
merger's compile was the longest and peaked at 8.1 GB, while every other
compile stayed at or under 1.2 GB.

The other eight pairs of ``bht_geom``, the other three pipes of
``bht_estimator`` and the other seven sectors ran in RTL. They differ from
copy 0 only in the index that they compare or forward, and the sectors not at
all. The builds without the estimator or the histogrammer and the timing of
the netlists are not part of ``make gate`` and were not run.

The results above are those of the release tree. On the tree of the upset
protection, ``make gate-upset.bht_reset_sync`` and ``make
gate-upset.bht_regfile`` were run once each on a netlist of ``make synth``,
and every case and control passed. In the reset synchronizer the six flop
upsets were each counted once, the three upsets in a second reset or over its
release were not counted, and both upsets of the vote changed an output, in
402 cycles each. In the register file the six copy upsets left every output
equal and were each counted once, and the three upsets of a vote changed 5,
1,614 and 1,615 cycles of output, in 3,116 cycles each.

With the guard of the upset interface in place, the netlists of
``bht_reset_sync``, ``bht_geom``, ``bht_egress`` and ``bht_regfile`` were made
again by ``make synth.<unit>`` on this tree. ``make gate-test.<unit>`` and
``make gate-reset.<unit>`` passed for ``bht_reset_sync``, ``bht_geom`` and
``bht_egress``. In each ``smoke`` run exactly one copy ran the netlist, and the
run checked 48 frames (1,704 words) against the model with no mismatch and
measured 315 cycles on all 10 events. Both upset checks were run again on the
new netlists and gave the results above. The smoke and reset checks of the
other eight units were not run on this tree.

Runs
----

Each ``make ci`` run made for this release ran every test of
``dv/tb/tests.list`` on build 1-1 and the tests of ``OMISSION_TESTS`` on the
other builds, with the seeds listed there, and the design matched the model in
every word of every run.

.. list-table::
   :header-rows: 1

   * - Build
     - Passed
     - Skipped
     - Failed
   * - 1-1
     - 58
     - ``event_counter_saturation``, which runs at the reduced size only
     - none
   * - 0-1
     - 15
     - ``fit_residual_cut``, ``fit_chi2``
     - ``vertex`` (listed, 92 of 100 events)
   * - 1-0
     - 15
     - ``vertex``, ``vertex_cases``, ``vertex_config``
     - none
   * - 0-0
     - 13
     - the three vertex tests and the two fit tests
     - none

With the unit testbenches on seeds 1 to 3 and the sixteen runs of ``make
formal``, ``.ci/run`` on the release tree, with an empty ``HOME`` and an empty
cache, gave 147 runs passed, none failed and 12 skipped or listed. It took
42 minutes on two cores (``taskset -c 0,1``) and 13 minutes on all
eight cores of a machine otherwise idle but for one layout report at the lowest
priority.

Known issues
~~~~~~~~~~~~

``dv/known_issues.list`` names each test that is expected to fail, as
``test`` or ``test@build``, with its reason. ``make test`` reports such a run
as KNOWN instead of FAIL, and as passing with a note once it passes. A run
of ``make reduced`` is named ``test@reduced``.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``vertex@0-1``
     - Without the estimator, z0 comes from the line through the innermost
       and outermost kept stubs, and 92 of 100 events have the vertex bin
       within 2 bins of the truth, against the required 95
   * - ``upset_recover_link``
     - An upset of a link receiver's fill count outlasts the aligner's flush
       at the header read and sets off the receiver's overflow assertion, so
       the bound of two events in the specification's table of state that
       outlives an event does not hold for it

Three more limits are known that no listed test shows:

* The four column bases of the bin function were compared with the former
  per-column offsets by random simulation only, because their equivalence
  proof did not finish.
* In a chain of four duplicates W, X, Y and Z, in which each beats the next
  and only neighbours are duplicates, W, Y and Z are kept, so Y and Z leave as
  two copies of one track. The interface specification states this limit.
  The model showed such a chain once in 2,000 events of build 0-1. Which test
  and seed that run used is not recorded.
* ``dup_sweep`` fails in the model on seed 11, because a boundary track whose
  votes split across two rows reaches the peak threshold in neither sector,
  which the test does not expect. ``make test`` runs it on its fixed seed 31
  only.
