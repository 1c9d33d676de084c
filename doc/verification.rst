Bodmin-HT verification
======================

The top-level testbench drives ``bht_top`` through its pins only. Every input
word, APB access and reset edge is also given to a transaction-level reference
model written from the interface specification, and every output word and
register read is compared with the model's prediction in the cycle it appears.
The testbench does not look inside the design. Unit testbenches under
``dv/unit`` and the bound checkers under ``dv/sva`` cover the units on their own.

Environment
-----------

The testbench is class-based SystemVerilog and runs under Verilator. It lives in
``dv/tb``. The top module ``tb_top`` takes the build parameters
``EstimatorEnable`` and ``VertexEnable``, generates an 80 MHz clock, instantiates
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
       or spaced transfers, wait states and ``PSLVERR`` checks.
   * - Output monitor (``bht_out_monitor``)
     - Decodes the four output links with its own serial CRC-32, checks framing,
       empty slots, trailer counts, the spread of ranks over the links and the
       ranking order (quality, then sector).
   * - Scoreboard (``bht_scoreboard``)
     - Compares every output word of every link with the model's frames cycle
       by cycle. A word on a link where the model expects none, or a missing
       word, is an error.
   * - Latency checker
     - Checks that every trailer leaves at T0 + L, with T0 taken from the
       testbench's own schedule and L from the build (313 with the estimator,
       297 without). It also checks the model's frames against the same L.
   * - Detector and event generator (``bht_detector``, ``bht_event_gen``)
     - A seven-layer barrel at the nominal radii, tiled in phi and z, with
       modules spread over the 18 links. From it the testbench computes the
       geometry table and the configuration. Tracks are drawn in pt, phi, eta
       and z0 with layer inefficiency, noise stubs, a primary vertex and
       pile-up vertices, and the truth is kept per event.

With ``+LOOPBACK`` the monitor and the tests read the model's frames and
register values instead of the design's, which checks a new test and the
generator against the specification before the design is run.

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
as local module n div 18. The beam spot has a z spread of 50 radius units. The
configuration uses a bend tolerance of 40, a phi margin of 2200, an eta margin
of 128 and the reset values elsewhere. Tracks are drawn with ``|eta|`` up to 1.4 and
a layer efficiency of 97%.

Directed Hough stimulus inverts the bin function: for a wanted sector, row,
column and layer the generator picks a module and a strip whose only copy votes
in that bin.

Tests
-----

Each test is a class selected by ``+TEST`` and listed in ``dv/tb/tests.list``
with a fixed seed. Every test checks all output words against the model. The
outcomes that the specification states are also checked by the test itself.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Own checks
     - Findings
   * - ``geometry``
     - 2,000 single tracks through the generator and the testbench's own bin
       function, without the design
     - At least 98% of tracks with 5 or more layers reach the peak threshold
       in one bin of a sector
     -
   * - ``smoke``
     - Reset, table and configuration over APB, lock, ten events with three
       tracks each
     - ID and BUILD registers, one output event per input event, lock status
     -
   * - ``random``
     - 200 events with a primary vertex, pile-up vertices and noise
     - Every event leaves once, in order, without link errors
     - R3, R10
   * - ``full_occupancy``
     - 2,000 consecutive events with 16 valid stubs on every link
     - No lost word, one frame per link per period, constant latency
     - R1, R3
   * - ``latency``
     - Empty, sparse and full events interleaved
     - Equal latency for every event, at most 320 cycles
     -
   * - ``efficiency``
     - 100 events with six tracks and 200 noise stubs
     - Efficiency for tracks with 5 or more of 7 layers, at least 95%
     - R5
   * - ``vertex``
     - Events with a 20-track primary vertex and pile-up
     - Vertex bin within 2 bins of truth in 95% of events. Prints
       ``TEST SKIPPED`` in builds without the vertex histogrammer.
     - R9
   * - ``link_errors``
     - One fault per event with clean events around it: CRC error, missing
       frame, late inside and just outside the skew budget, timeout, both
       framing faults, misaligned event ID, wrong link ID, disabled link
     - Link error bits per event and the per-link error counters
     -
   * - ``lock``
     - Reset released at every phase of a skewed header cluster, one link 12
       cycles early, one link at phase 30 against 36 and 40, one slipped link,
       all links jumping ID, ten silent links masked while unlocked, re-lock in
       mid-traffic
     - Latency and link status of every event after each lock, resync flag
       and counter, lock counter, output idle after a re-lock
     - R6, R7
   * - ``reset``
     - Reset while frames leave, then an APB access and a header cluster in
       the first cycle out of reset
     - The pending access completes in the first cycle out of reset, the
       cluster at that cycle is not processed
     -
   * - ``config``
     - Commits in eight consecutive periods that change K, the thresholds and
       the bend tolerance, and a table entry rewritten twice under full
       traffic
     - Table read-back, every event processed with its own set (model)
     - R8
   * - ``counters``
     - 240 full events whose stubs all fail the bend filter, then a counter
       clear under traffic
     - Bend-filter drops saturate at 65535, the event counter restarts
     -
   * - ``apb``
     - Reads of every readable register, unmapped addresses, writes to
       read-only registers, partial ``PSTRB``, table access through the
       holding register, reads under traffic
     - Reset values, ``PSLVERR`` and no effect on failed writes, field masks
     -
   * - ``hough_fill``
     - 72 copies into one sector in the last 8 stub cycles, 72 in the first 8
       of the next event, 73 copies, 144 copies in mid-event, a row-0 track
       voted by the last copies of a full window
     - No truncation up to 72, exactly one truncated copy of 73, truncation
       flags and counter
     - R1, R2
   * - ``hough_peaks``
     - Plateaus of one bin, two bins in a row, a column and a diagonal, a
       2 x 2 square, the falling staircase, the crossing plateau, peaks in
       consecutive events, tracks straddling the eta and the phi boundary,
       24 tracks in one event
     - One peak per plateau, the two documented peaks of the crossing plateau,
       one output track per straddling track
     - R3, R4, R9, R10

Cover points
~~~~~~~~~~~~

Every link status on a link with clean events around it, each of the seven
plateau shapes above, truncation at exactly 72 and 73 copies, a commit in each
of eight consecutive periods, a reset released at each of the 36 phases of a
period, an APB access completing in the first cycle out of reset, and counter
saturation.

Measured targets
----------------

``make test`` runs every test of ``dv/tb/tests.list`` in each build and prints
the figures below in the test logs under ``build/test``. The figures are those
of the listed seeds in the build without the estimator and the vertex
histogrammer, the only build that exists at present.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Required
     - Measured
   * - Full-occupancy events without a lost word or a skipped event
     - ``full_occupancy``
     - 2,000
     - 2,000 events, 8,008 frames and 272,336 output words compared, none
       lost or skipped, 1,054 events with truncation
   * - Latency over sparse and full events
     - ``latency``, ``full_occupancy``
     - equal, at most 320
     - 297 cycles for every event
   * - Track efficiency with 200 noise stubs
     - ``efficiency``
     - 95%
     - 99.5% (559 of 562 tracks)
   * - Vertex bin within 2 bins of truth
     - ``vertex``
     - 95% of events
     - not measured, the build has no vertex histogrammer

The efficiency counts a track as found when an output track lies within 24
q/pt units (1.5 columns) and 384 phi units (1.5 rows) of it. The misses are
printed as a list in the test log.
