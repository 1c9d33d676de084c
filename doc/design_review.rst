Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could show.
A second reading of the plan added cases S1 to S5, and writing the schedule
added S6. A code review of the back end and the synthesis scripts added C1
to C5, and a review of the changed plan (the duplicate rule, the first
estimate, the size parameters and the intake FIFO) added V1 to V7. A review
of the next changes added W1 to W4. It covered the dominant-duplicate rule
with quality compared first, the three-line first estimate, the single-bank
vertex histogram with its search in two halves, the schedule that tracks
events by slot and phase and carries each configuration field to its last
user, and the bin function with four column bases. It read the requirements,
the architecture and interface documents and the unit documents, but not the
RTL or the testbench, and it recomputed the estimator cases with the
arithmetic of the interface specification. A review of the registered unit boundaries
(the intake FIFO's head registers, the registered pop ports, the registered
table read data and configuration outputs, and the ingress counts taken from
flops) added X1 to X5. It worked each change cycle by cycle against the
schedule offsets and the access rules of the interface specification. A
re-lock case of the ingress unit testbench, written from the specification,
added X6. A review of the upset protection, which read the requirements, the
architecture with its section on the protection and the released interface
specification, added U1 to U6. A review of the change that keeps the inputs
of the geometry table macros off the asynchronous reset and times the
synchronized reset in every unit run added A1 to A6. It read the same
documents and the plan of that change, and worked a reset through every held
table write, read and lookup cycle by cycle from the edge at which it can race
(E0) to the next edge (E1). Each row
gives the failing case, its severity, the fix now in the
specification or the reason for none, and the test or run that covers it.
Test names are those of ``dv/tb/tests.list`` (top level) and ``dv/unit``
(unit testbenches). Where a check is weaker than its case, for example a test
that relies on the model's words alone, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Stubs reach the distributor over 32 cycles, but a fill window of the
       same 36 cycles at two writes per cycle kept only 40 of 64 copies that
       arrived late in the frame, although the sector holds 72.
     - missed requirement
     - The fill window opens a fixed time after the first stub, the intake
       FIFO holds one event's tail and the next event's head, and truncation
       happens only beyond 72 copies.
     - ``hough_fill`` (72 copies in the last 8 stub cycles, then 72 in the
       first 8 of the next event, and 73 copies), unit ``distributor`` (the
       same tail and head, also with every copy going to four sectors),
       assertion ``conservation`` in ``bht_distributor_chk``, and the proof
       ``formal.dist_conservation`` of ``make formal``.
   * - R2
     - A stub popped in the window's last cycle reached the bins after the
       scan had read its row, so its vote leaked into a later event and the
       bank was voted and scanned in one cycle.
     - data corruption
     - The scan starts the cycle after the event's last vote update. The
       bank-exclusion assertion sits at the read-modify-write stage.
     - ``hough_fill`` (a row-0 track completed by the window's last copy,
       found within one row on build 1-1 and compared word by word with the
       model), unit ``accumulator`` (last stub into row 0), assertion
       ``no_vote_during_scan`` in ``bht_accumulator_chk``, and the proof
       ``formal.bank_exclusive`` of ``make formal``.
   * - R3
     - A single peak list was rewritten by event N + 1 while the associator
       still read event N.
     - data corruption
     - Peak lists are double-buffered and the associator copies the
       candidates, with their flags, into its own double-buffered buffer.
     - ``hough_peaks`` (peaks in consecutive events), ``random``,
       ``full_occupancy``, units ``accumulator`` and ``associator``
       (consecutive events)
   * - R4
     - With the left neighbour preceding, the staircase one track draws across
       a row boundary gave two peaks.
     - missed requirement
     - Columns are compared from high to low within a row (see also S3).
     - Unit ``accumulator`` (single bin, two-bin shapes, 2 x 2, a falling
       staircase, crossing plateau with two peaks, each peak checked by
       position),
       ``hough_peaks`` (the same shapes, one output track per specified peak
       on build 1-1, positions through the model's words only) and
       ``plateau`` (the staircase, the crossing and the square in every
       sector, judged by the model's words only)
   * - R5
     - Residuals from the bin centre share the track's offset, so the cut and
       the best-stub choice act on the wrong quantity.
     - missed requirement
     - Residuals are taken from a first estimate of the track.
     - unit ``estimator`` (check "residual reference": a noise stub near the
       bin centre on the layer of a true stub, where the first estimate keeps
       the true stub), ``fit_residual_cut`` at the top level, and
       ``efficiency`` on the default build with the cut enabled.
   * - R6
     - Locking to the first header after reset locked up to D cycles late when
       reset was released inside a header cluster, and one early link made
       every other link missing.
     - missed requirement, data loss
     - The timer locks to the largest header window that holds a majority,
       never to a header in the first D cycles, and compares with the headers
       seen before that (see also S2). A header is accepted only inside a
       header window, so a link that runs early by more than the window is
       missing alone, and its words are dropped while it is idle.
     - ``lock`` (reset released at every phase of a skewed cluster, one link
       12 cycles early), unit ``ingress`` (reset released at every phase of a
       header cluster, an early link, equal and overriding lock windows)
   * - R7
     - The expected event ID came from one header, so one slipped link, or all
       links jumping together, misaligned every other link for good.
     - data loss
     - The event ID is the majority of the headers, adopted with a counted
       resynchronization.
     - ``lock`` (one link slipped at lock time, all links jumping ID),
       ``link_errors`` (one misaligned link), ``event_id`` (ID splits of 9
       to 9, 9 to 8 and 5 to 4), unit ``ingress``
   * - R8
     - Stages loading the committed set at their own boundaries mixed old and
       new settings within one event.
     - data corruption
     - The configuration travels with the event in the schedule's slots, and
       every unit gets the copy of the event it works on.
     - ``config`` (eight commits in consecutive periods under full
       traffic), ``config_traffic``, ``commit_edges`` (commits at T0 - 1, T0
       and T0 + 1 and in four consecutive periods),
       ``merger_config_per_event``, ``vertex_config``
   * - R9
     - Without the estimator, tan lambda and z0 came from the sector centre,
       so a track in the eta overlap was output twice and every track was
       tagged primary.
     - missed requirement
     - tan lambda and z0 come from the line through the innermost and
       outermost kept stubs.
     - ``dup_sweep`` on build 0-1 (tracks across every phi and eta boundary
       leave exactly once), ``vertex`` and ``vertex_cases`` on build 0-1
       (vertex bin and tags). ``vertex`` misses its target there and is
       listed as a known issue.
   * - R10
     - A stable counting sort over arrival order broke the stated tie order.
     - missed requirement
     - Tracks are stored at address 16 s + k and ranked in address order.
     - ``merger_full_event`` (equal qualities across all sectors),
       ``hough_peaks`` (24 tracks in one event), ``random``, unit ``backend``
       (ranking order)
   * - R11
     - A bounded proof of the latency bound would have to unroll more than
       L (315 cycles in the build with the estimator), because the lock
       comes before the first period start.
     - lesser
     - The stubs per frame and the skew budget are package parameters, so a
       proof can run at a short period. The proof that is run instead covers
       the event timer and the schedule controller by induction at the full
       period.
     - ``formal.latency_bound`` and ``formal.latency_bound_line`` of
       ``make formal``, k-induction of depth 20 (see the Formal proofs
       section of the verification document)
   * - S1
     - With the window opened 24 cycles after the first stub reached the
       distributor, 72 copies arriving in stub cycles 24 to 31 could not all be
       popped, and the two left over blocked the sector for good.
     - data corruption
     - The window opens when the copy of stub cycle 24 can first be popped.
     - ``hough_fill`` (72 copies in stub cycles 24 to 31 all popped, the
       next event unaffected), unit ``distributor``
   * - S2
     - One out-of-phase link, or ten silent links, kept the timer from ever
       locking, and masking them could not take effect before a period start.
     - missed requirement
     - Lock to the largest window holding a majority. While unlocked, commits
       apply at once.
     - ``lock`` (one link at phase 30 against 36 and 40, ten silent links
       masked while unlocked), unit ``ingress``
   * - S3
     - The plan named the row above as the preceding row although rows are
       compared upwards, which gave two peaks per track.
     - missed requirement
     - The neighbours are defined by index: row r - 1 and (r, c + 1) precede.
     - Unit ``accumulator`` (the staircase (10,4), (10,5), (9,6), (9,7)
       gives one peak at (9,7)), and ``plateau`` (the same staircase in every
       sector, judged by the model's words only)
   * - S4
     - Two sectors with misaligned row grids can both drop a boundary track,
       or both keep it.
     - data loss
     - Every kept stub and track carries its stub identities, and the
       duplicate remover in the merger treats two fitted tracks of one sector
       or of neighbouring sectors that share enough stubs as duplicates (see
       C2). One of them leaves, the owned one first, then the higher quality
       and then the lower address. A track without a duplicate leaves when it
       lies inside its sector widened by the overlap margins. V1 and V2 later
       changed the choice to the dominant duplicate with quality first.
     - ``dup_sweep`` (phi0 across the phi boundary, tan lambda across each
       eta boundary and through a four-sector corner, row grids not aligned,
       checked against the generator's truth), ``dup_truncated``,
       ``dup_overflow``, ``dup_counter``, the ``merger_*`` tests,
       ``efficiency`` (half of the tracks near a boundary, each truth track
       found by exactly one output track) and unit ``backend``.
   * - S5
     - A 64-bit table entry written as two 32-bit halves could be used half
       old and half new by a whole event.
     - data corruption
     - The low half is held in a register and the entry is written whole in
       one free table cycle.
     - ``config`` and ``config_traffic`` (both halves of an entry rewritten
       under traffic, checked against the table timing rule through the
       model's words), ``apb``, ``apb_errors`` (one holding register that
       survives failed accesses)
   * - S6
     - Association reads an event from offset 136, after event N + 3 has
       started to write the third slot of a three-slot stub store ring.
     - data corruption
     - The stub store has four slots.
     - ``random``, ``full_occupancy``, assertion
       ``no_write_to_slot_being_read`` in ``bht_stub_store_chk``
   * - C1
     - A set of duplicates kept the owned member and then the lower address,
       so a 5-layer copy of a track beat its 7-layer copy in the same sector.
     - missed requirement
     - Duplicates are ranked by ownership, then by quality, then by address.
       V2 later put quality ahead of ownership.
     - ``dup_sweep`` on the build without the estimator, unit ``backend``
       (quality order)
   * - C2
     - Two distinct tracks that shared two stubs were called duplicates, so a
       real 7-layer track was dropped.
     - data loss
     - Two tracks are duplicates when they share at least two stubs and at
       least half the layers of the shorter track. The shared-stub counts of
       true duplicates and of distinct pairs, measured on the reference model,
       are in the verification document.
     - ``dup_shared_stubs`` (two generated tracks that share two stubs both
       leave), ``dup_sweep``, ``efficiency``, unit ``backend``
   * - C3
     - A peak one column off its track leaves the residuals on a sloped line,
       so the flat first estimate with a cut of 1024 kept 3 layers and both
       sectors rejected the fit of a boundary track.
     - data loss
     - The first estimate uses line A, through the innermost and outermost
       single-stub layers, and V3 adds two more lines to it.
     - ``dup_sweep`` on the builds with the estimator, ``efficiency``, unit
       ``estimator`` (sloped lines, zero to seven single layers,
       extrapolation, ties)
   * - C4
     - ``make synth`` gave 4,066,528 cells for storage of about 410,000 bits.
       The intake FIFO was a shift register in which every entry chose among
       nine write ports and three shift positions, and every adder was mapped
       as a Kogge-Stone tree.
     - lesser
     - The intake FIFO is nine interleaved banks with head and tail pointers,
       adders take the default mapping, and ``make synth`` reports cells,
       flops and area per unit.
     - unit ``distributor``, ``smoke``, ``random``, ``full_occupancy``,
       ``hough_peaks``, ``formal.dist_conservation``, ``make synth``
   * - C5
     - The timing script rewrote the netlist with buffer trees of its own, a
       private model of placement.
     - lesser
     - Each unit is timed after OpenROAD's ``repair_design`` on the
       synthesized netlist.
     - ``make synth``
   * - V1
     - A ghost track Y where two tracks cross (7 layers, quality 6) shares 4
       stubs with track X (7 layers, quality 7) and 3 with track Z (6 layers,
       quality 6), while X and Z share none. X beats Y and Y beats Z on its
       lower address, so Y and Z are both dropped and track Z leaves nowhere.
     - data loss
     - A track is dropped only when a dominant duplicate (one that no
       duplicate beats) beats it, so X and Z are kept. The remover stores
       which duplicates beat each entry and decides in the same cycle as
       before, and the latency is unchanged. A chain of four still keeps two
       duplicates, which the specification states.
     - unit ``backend`` (chains of three and four, in address order and by
       quality), assertion ``kept_by_rule`` in ``bht_merger_chk``,
       ``dup_chain``
   * - V2
     - An owned 4-layer track that shares two stubs with an unowned 7-layer
       track inside its guard band, and with that track's copy in the
       neighbouring sector, beats both, because ownership is compared before
       quality.
     - data loss
     - Quality is compared first, then ownership, then the address, so the
       7-layer track inside its guard band is kept and its copy and the
       4-layer track are dropped.
     - unit ``backend`` (this case, and owned against unowned at lower and
       at equal quality), ``dup_quality_first``
   * - V3
     - A noise stub alone in layer 0 becomes the inner end of the first
       estimate's line. The true stubs of layers 2 to 4 then lie more than
       ``residual_cut`` from it, three layers are left and the fit is
       rejected.
     - data loss
     - With three or more single-stub layers the first estimate tries three
       lines, through the innermost and the outermost single-stub layer and
       through each of them with the second single-stub layer from the other
       end, and uses the line that leaves the most layers (the first of them
       on a tie). One noise stub at an end moves two of the lines, and the
       third runs through the track. W1 later chose the line by the sum of
       clipped distances instead.
     - unit ``estimator`` (a noise stub alone in layer 0 and alone in layer 6,
       two, three and four single-stub layers, ties between lines),
       ``fit_noise_end``
   * - V4
     - With single stubs at y = 2047 in layer 0 and y = -2048 in layer 6 the
       floor of the shift puts the estimate of layer 6 two units from its own
       stub, so a ``residual_cut`` of 0 or 1 drops an end of the line.
     - lesser
     - None. A ``residual_cut`` below 2 is outside normal use.
     - ``fit_short_cut`` sends the case at residual cuts 0, 1, 2 and 3 in
       turn. Three candidates of one sector hold these end stubs. In the
       first, layers 1 to 5 hold a stub on line A and a second one 1024
       away, so that only line A is formed. The second is the same without
       layer 3, and in the third every layer holds one stub on line A.
       Each output track and each of the model's fits is checked against
       the outcome worked from the specification, and so is the fit-reject
       counter. Layer 6 leaves the mask at cuts 0 and 1, and the second
       candidate is then a fit reject against a ``min_layers`` of 6.
   * - V5
     - At the reduced size the estimator reads candidates of event N up to 29
       cycles after their track start, after event N + 2 has reloaded the
       parity copy of the configuration, so chi2_cut changes within an event.
     - data corruption (reduced size only)
     - The elaboration stops on sizes where the estimator outlasts its parity
       copy, and the reduced period is 16 cycles.
     - ``make lint`` and ``make elab`` of the reduced size
   * - V6
     - At the reduced size the merger samples the sector flags of parity N
       after event N + 2 has written them.
     - data corruption (reduced size only)
     - As V5.
     - ``make lint`` and ``make elab`` of the reduced size
   * - V7
     - Stated margins disagree with the schedule: the last rank write is four
       cycles before the egress start, not two, the summary is rewritten in
       the cycle the trailer reads it, and the stub store's next write is
       given as 161 and 160 in two documents.
     - lesser
     - The back-end document gives the output buffer as complete four cycles
       before the egress start and the summary rewrite in the trailer cycle.
       The stub store's write enable for event N + 3 is asserted at 160, in
       the window's first pop cycle, and the sector document gives 160 and
       196. The summary read stays in the rewrite cycle, which is correct
       because the write takes effect at the end of the cycle, and is
       asserted.
     - assertion ``summary_held_to_trailer`` in ``bht_egress_chk``, unit
       ``backend``, ``smoke``, ``merger_full_event``
   * - W1
     - A track without its layer-0 stub has true stubs at residual 0 in
       layers 1 to 6, and a noise stub alone in layer 0 of the same bin has
       residual 1200 (``residual_cut`` 1024). Line A through layers 0 and 6
       gives the estimates 1200, 1063, 899, 708, 490, 245 and -1, so it
       keeps the noise stub, drops layer 1 and leaves six layers. Line B
       through layers 1 and 6 is the track and also leaves six, and so does
       line C. The tie goes to A, and the fit over the noise stub and layers
       2 to 6 gives chi2 2513 and quality 4, where line B gives chi2 0 and
       quality 6. With a ``chi2_cut`` of 2047 the candidate is rejected. A
       line through the noise stub counts it as a kept layer, so it wins or
       ties whenever it loses at most one true layer. For a track at the bin
       centre that holds for a noise stub 1,025 to 1,366 from it in layer 0
       and 1,025 to 1,902 in layer 6. ``fit_noise_end`` draws only events
       where the true line wins.
     - lesser, data loss with a ``chi2_cut`` below the fit's chi2
     - The line with the smallest sum over the layers of
       ``min(|y - m_l|, residual_cut + 1)``, taken with the nearer stub of
       each layer, is used, A before B before C on a tie. A dropped layer then
       costs the same on every line. In the case above the sums are 3368 for
       A, 1025 for B and 3047 for C, so line B is used and the fit gives chi2
       0 and quality 6. The sum takes one more stage, which makes
       ``LatEstimator`` 25 and the latency 314. The reduced-size check
       ``2 NumCands + LatEstimator - 2`` gives 31, still below two periods.
       X2 later added one cycle, for a latency of 315.
     - unit ``estimator`` (the case above, its mirror in layer 6, and random
       tracks and cuts where line A keeps as many layers as the track),
       ``fit_noise_tie``
   * - W2
     - Sector 0 gives two peaks of one track as candidates 4 and 5. Both
       fits keep the same stubs and have the same z0, so they are duplicates
       and one of them is dropped. In cycle 2 of the ranking, lanes 0 and 1
       carry entries 4 and 5 in one z0 bin, one of them with its valid bit
       low. The merge as the vertex document states it looks at no valid
       bit, so lane 0, the lowest lane of the bin, carries the sum of both
       weights and lane 1 is dropped. The bin then takes the dropped copy's
       weight as well, or takes neither weight when lane 0 is the invalid
       lane and its write is suppressed. The vertex bin and the vertex flags
       can then differ from the Vertex section of the interface
       specification.
     - data corruption
     - Only valid lanes take part in the merge. The carrier of a bin is its
       lowest valid lane, and an invalid lane has weight 0 and hits no bin.
       The unit testbench adds a dropped entry in a lower lane than a kept
       track of the same bin. The RTL already merged valid lanes only, and
       the vertex document now says so.
     - ``vertex_hist`` unit testbench, cases "dropped duplicate beside its
       kept track" and "empty entries in a kept bin". The first puts entries
       4 and 5 in one bin in lanes 0 and 1 of cycle 2, one of them with its
       valid bit low, and then the other lane pairs, against a lone track one
       weight above or below, so that the vertex bin and the flags depend on
       the merge. Deliberate test bugs T02 and T03 (``dv/tb/bugs``) apply a
       merge that ignores the valid bit to a copy. The unit testbench catches
       T02 in the first event of the new case, and ``merger_same_sector``
       catches T03 at the top level. Both fail on
       ``histogram_is_sum_of_weights`` of ``bht_vertex_chk``, and with that
       assertion's stop lifted the case's own comparison and the top-level
       scoreboard report a wrong vertex bin as well.
   * - W3
     - At the reduced size (period 16, 32 tracks) the merger presents tracks
       in cycles 1 to 8 of the ranking, but the vertex document keeps
       ``FillCycles`` at 32 outside the unit testbench. The histogrammer
       takes lanes until cycle 32 and searches in cycles 34 to 38, while the
       next start pulse in cycle 16 clears the single bank in the middle of
       the fill and the egress takes the result in cycle 19. The header of
       event N then carries the result of event N - 2, or none. ``bht_top``
       checks no vertex condition, so the elaboration does not stop.
     - data corruption (reduced size only)
     - The search must read the bank before the next start pulse clears it,
       and the result must be written before the egress takes it.
       ``FillCycles`` already defaulted to the output slots per link (8 at
       the reduced size), which the vertex document now states. ``bht_top``
       stops the elaboration when ``OutSlots + 4`` exceeds the period, the
       condition of the vertex document. Because ``LatVertex`` is 2, this
       also keeps ``FillCycles + 6`` within ``Period + LatVertex``.
     - The elaboration check in ``make lint`` and ``make elab`` of the
       reduced size, where it holds (8 + 4 against 16), and ``make
       reduced``, outside ``make ci``, whose five tests matched the model in
       every output word, vertex bins included (Reduced size section of the
       verification document).
   * - W4
     - The architecture document disagrees with the unit documents after
       these changes. Its hand-off table gives the stub store writes as 53
       to 88 and the next write as 197, and its text gives 161, where the
       sector document gives 160 and 196 (V7). It gives the output buffer as
       written from 224 to 263, after the egress start at 262, where the
       back-end document ends the last write 34 cycles after the rank start,
       at 258. It gives the candidate-stub buffer as written from 144 to 179
       and next at 216, where the association document gives S + 7 to
       S + 42 (143 to 178) and 215. Its area table lists ``bht_estimator``
       at 62,335 cells and 8,536 flops and ``bht_estimator_select`` at 8,844
       cells and 1,986 flops, where the estimator document measures 104,955
       and 11,060, and 51,572 and 4,628, with the three lines. It lists
       ``bht_dup_remover`` at 10,229 flops without the 10,112 flops of the
       beaten-by matrix, and it gives each bin function 704 flops of column
       offsets, which the four bases removed. The timing rows of the sector,
       the estimator and the merger and the totals predate the same
       changes.
     - lesser
     - The hand-off table gives the stub store as written from 52 to 87 and
       next at 196, the candidate-stub buffer from 143 to 178 and next at
       215, and the output buffer from 226 to 257, complete four cycles
       before the egress start. Its text gives 160. The rows of the intake
       FIFO, the peak list and the merger track buffer changed as well when
       every row was recomputed from the schedule offsets. The sector,
       estimator and merger rows of the area and timing tables, with the
       duplicate remover's beaten-by matrix and the select stage's three
       lines, and the totals of all copies were replaced, and the text on
       the pipeline registers describes the four column bases.
     - ``make synth-unit`` of each changed unit; the document read against
       the unit documents
   * - X1
     - With the oldest FIFO entries held in head registers that are refilled
       from the banks, an entry written into an empty FIFO reaches a head
       register one cycle later than it could be read from the banks. When
       72 copies reach one sector in the last 8 stub cycles, the fill window
       finds no entry in its first cycle, and the last copy is still in the
       FIFO when the window closes.
     - data loss
     - A write that finds a head register free goes into it directly, and
       the bank read pointer skips the writes copied that way. An entry can
       be popped in the cycle after its write, as from the banks alone.
     - ``hough_fill`` (72 copies in the last 8 stub cycles), unit
       ``distributor``, the head register assertions of
       ``bht_sector_fifo_chk``, and the proof ``formal.dist_conservation``
   * - X2
     - With registered pop ports the sectors see every pop one cycle after the
       pop decision. Kept on the old window, the last vote of a window would
       reach the bins in the cycle in which the scan reads them (R2).
     - data corruption
     - The pop decision runs one cycle ahead of the ports, from the intake
       start delayed by ``FillDelay - 1``. ``LatDistPop`` grows from 4 to 5,
       every later offset moves by one cycle, and L becomes 315 cycles with
       the estimator and 298 without.
     - ``latency`` and ``full_occupancy`` against the model's figures,
       ``hough_fill`` (a row-0 track completed by the window's last copy),
       and the proof ``formal.bank_exclusive``
   * - X3
     - With the table read data registered in the geometry unit, a read
       completed in the acknowledge cycle returns the data of the previous
       table read.
     - data corruption
     - A table read completes one cycle after its acknowledge, and the access
       rules give the bounds (a write in 3 to 35 access cycles, a read in 4
       to 36).
     - ``apb`` and ``config`` (table entries read back after writes),
       ``apb_timing`` (a table read completing at f + 2 at every phase of a
       period), unit ``geom``, and the read completion assertions of
       ``bht_regfile_chk`` and ``bht_geom_chk``
   * - X4
     - ``reg_cfg_o`` is chosen one cycle early so that it leaves from a flop,
       but the lock flag that selects the active set cannot be seen a cycle
       ahead. An event whose period started in the first locked cycle would
       take the set of the cycle before.
     - lesser
     - No period starts in that cycle, because the first period start comes
       19 cycles after the lock. The unlock is predicted from the register
       file's own re-lock pulse, two cycles ahead.
     - ``config_traffic``, ``relock`` and the ``reg_cfg_o`` assertions of
       ``bht_regfile_chk`` (the committed set at every period start, the
       active set while unlocked)
   * - X5
     - With the ingress counts registered one stage earlier, a re-lock in the
       cycle between the descriptor stage and the registered output would
       count an event that the re-lock drops.
     - lesser
     - The registered event-done and status bits are set only when no flush
       is asserted in that cycle, as the descriptor output was before.
     - The count assertions of ``bht_link_align_chk`` in every run,
       ``relock`` (three re-locks at random phases under traffic, counters
       compared with the model), and the ``ingress`` unit testbench, case
       ``case_relock_count``. That case places the flush in every cycle from
       three cycles before the descriptor cycle of an event with a resync, a
       missing link and a CRC error to one cycle after it. The flush one cycle
       before is the case of this row. The testbench expects the
       increments from the re-lock rule of the ingress document alone (the
       event is counted exactly when its descriptor cycle is not later than
       the flush) and also compares every cycle with the model. On seeds 1 to
       3 the counts are correct at all five offsets. At three cycles before,
       which runs last, the re-lock request meets the header read of the next
       event. That offset first failed on every seed before its counts were
       checked, because of the fault of row X6.
   * - X6
     - A re-lock request in the header read cycle T0 + D puts the flush at
       T0 + D + 1. A link with D cycles of skew sends its header at T0 + D,
       and its receiver registers it in the flush cycle, while the header
       window that the receivers see was masked by the flush only from the
       next cycle. The header opened a frame after the flush had cleared the
       link, the timer unlocked, and with no reads the elastic buffer
       overflowed 12 cycles later. The next header reads then found stale
       words at the head of the buffer. Any header that a receiver registers
       in a flush cycle inside its window does the same.
     - data corruption
     - The flush closes the receivers' header window in its own cycle as
       well, so every link is idle and every buffer empty when the timer
       unlocks. The ingress and interface documents now state that input
       words arriving up to cycle c + 2 of a re-lock (c the completing access)
       are never used, even a header inside its window.
     - Unit ``ingress``, case ``case_relock_count`` (the failing case, with
       link 7 at D cycles of skew) and case ``case_relock_window`` (the flush
       in every cycle from T0 to T0 + D + 2 with links at every skew from 0
       to D, the lock to the next cluster and every later event good), on
       seeds 1 to 3. The buffer assertions of ``bht_link_rx_chk`` include
       ``assert_drop_clears`` (a drop leaves the link idle with an empty
       buffer unless a header is accepted in the same cycle). At the top
       level, ``relock``.
   * - U1
     - One upset in a flop of the reset synchronizer asserts the internal
       reset for a cycle. All three copies of every protected register return
       to their reset values together, so the block silently goes back to the
       default configuration with scrubbing off, and locks again.
     - data corruption
     - The synchronizer has three chains and the internal reset is their
       majority. A disagreement of the chains is counted as a corrected upset.
     - ``upset_reset_chain`` (one chain upset under traffic, no effect on any
       output or register), which passes in ``make test``, and ``make
       gate-upset.bht_reset_sync`` (each flop of each chain in the netlist),
       which has run and passed.
   * - U2
     - The pending write-back's valid bit is set by an upset after its
       write-back has completed or been cancelled, or its index changes in the
       up to 33 cycles it waits. Old or misplaced data is written with correct
       check bits, and no later read can find it. A held APB table request
       has the same weakness.
     - data corruption
     - The write-back's valid bit and index, and the valid bit, direction,
       pair and index of the held APB request, are held in three copies. The
       data of both is a 72-bit code word, corrected before an APB write and
       checked before a write-back, which is dropped on any error.
     - ``table_hold_upset`` (upsets of the pending write-back's valid bit,
       index and data and of a held APB request, the table read back and
       compared with the model), which passes in ``make test``.
   * - U3
     - The output header has no spare bit, so a flag for a stub dropped on an
       uncorrectable entry would change a release 1.0 field, for example
       turning the header's kind into one that a receiver does not take.
     - missed requirement
     - The flag is bit 48 of the output trailer, which was reserved. Frames of
       an event without such a drop are the same as in release 1.0.
     - ``table_upset_double`` (two wrong bits in an entry that a stub uses,
       the trailer flag and the counters compared with the model) and every
       release 1.0 test unchanged, all of which pass in ``make test``.
   * - U4
     - In a sparse fill window, an upset of an intake FIFO head pointer
       exposes entries of the previous event with the other parity. Nothing
       pops until they leave in the next window, and from then on every
       window votes the stubs of the event two periods earlier, until two
       events in a row are empty.
     - data corruption
     - The intake FIFO pointers are held in three copies. Every other group of
       state that outlives an event is listed in the specification with its
       protection or the number of events within which an upset in it is
       gone.
     - ``upset_fifo_pointers`` (each pointer upset under full traffic, every
       output unchanged) and one recovery test for each unprotected group of
       that list (``upset_recover_link`` and the seven after it). All pass in
       ``make test`` except ``upset_recover_link``, a listed known issue,
       because an upset of a link receiver's fill count is not repaired within
       the bound of two events. The case stays open for that group.
   * - U5
     - A module has stubs in stub cycles 29 and 31 and one wrong bit in its
       entry. The first find is written back in the first free cycle, and the
       second find, still in the read pipeline, queues another write-back and
       counts the correction twice.
     - lesser
     - A write-back cancels the finds of its entry that are still in the read
       pipeline, as an APB table write does.
     - ``table_double_find`` (two lookups of one upset entry at the end of an
       event, a correction count of 1) and the cases of the ``geom`` unit
       testbench for finds that meet a write, which pass in ``make test``.
   * - U6
     - An APB table read has no spare pipeline stage for the decoder unless
       the register file gives up its registered outputs.
     - lesser
     - The decoder has a stage of its own on the APB read path, and a table
       read completes at f + 3, one cycle later than in release 1.0.
     - ``table_read_timing`` (table reads at every phase of a period, their
       completion checked by the APB master against the access rules), which
       passes in ``make test``.
   * - A1
     - A high-word write of entry i has its first access cycle end at E0, and
       the reset reaches the low-word holding register just before E0. The
       plan leaves that register with its asynchronous clear, so the held code
       word, loaded at E0 from the holding register and ``PWDATA``, captures a
       mix of the new entry and of the entry with a zero low word, while the
       request's valid bit escapes the reset. At E1 the mix can be written,
       and a mix within one bit of another code word is corrected into it and
       stored with valid check bits. With the clear a little earlier, the entry with
       a zero low word is written whole. A write-back loaded from read data or
       decoder registers that keep a reset fails in the same way. A check of
       the fan-in of the macro inputs finds neither, because the held code
       word lies between.
     - data corruption
     - The holding register becomes a three-copy register with a synchronous
       reset. No flop with an asynchronous clear reaches the data input or the
       load enable of a held table write (valid bit, direction, pair, index
       and code word of the APB request and of the write-back). ``make elab``
       checks this for every flop at the write enable, byte mask, data and
       address pins of the table macros. The aligner's lane register is left
       out, because it loads a new lookup in every cycle and holds no write.
     - ``table_write_reset``, the reset rounds of ``unit.geom``, and the check
       of ``make elab`` one register before the table writes, which passes
       with 88 registers. With the holding register back on the asynchronous
       reset, in a copy of the tree, it failed and named the three copies of
       ``u_tmr_hold``, while the check of the macro inputs passed. On a copy
       of the tree before the change, the check of the macro inputs fails
       first (172 flops). Run there with every check listing instead of
       failing, this check named 93 flops, among them the copies of the
       holding register, of the request and of the write-back's valid bit
       and index.
   * - A2
     - A reset of the block alone arrives while a high-word write waits for
       its free cycle. The master holds the transfer while ``PREADY`` is low,
       and the access takes the first cycle out of reset as its first access
       cycle. The holding register has been cleared, so the new high word is
       written over a zero low word and the access completes without
       ``PSLVERR``. The pending write is repeated with other data, against the
       plan's claim, and the entry holds a valid code word that software never
       wrote.
     - data corruption
     - A reset empties the holding register, and a full flag in three copies
       with a synchronous reset records a low-word write since then. A
       high-word write while the flag is clear writes nothing and completes
       with ``PSLVERR`` in its first access cycle, so software writes both
       halves again. The same holds for a low-word write, a reset and then a
       high-word write as a new transfer.
     - ``low_word_reset`` holds high-word writes over resets in each of their
       cycles and issues them after a reset that followed the low word. It
       failed on the tree before the change, where the write completed late
       without ``PSLVERR`` and stored the high word over a zero low word, and
       passes after it. ``table_write_reset``, ``reset_first_access``,
       ``reset_random``, ``apb_errors``, the directed cases of
       ``unit.backend`` and ``high_write_when_empty`` of the register file
       checker check the refusal, and mutant M057 is killed.
   * - A3
     - A synchronous reset written inside a load enable acts only when the
       flop loads (Yosys keeps it as ``$sdffce``). The scrub pointer steps
       only with a scrub read, so a reset while ``SCRUB.ENABLE`` is 0 leaves it
       where it was and the first sweep after reset is counted early. A lane
       register that loads only in stub cycles keeps a valid lookup through a
       reset that stops them, and every later cycle of its pair carries that
       lookup, so a table access after reset never gets a free cycle or meets
       the stale lookup. Find flops reset this way are not cleared at E1,
       which the plan relies on.
     - lesser, or a hang
     - Every synchronous reset acts in every cycle, ahead of the load enable,
       and no such flop sits behind a clock gate. ``make elab`` fails on any
       flop whose synchronous reset waits for its enable. A set or clear from
       other logic, such as a flush, is not a reset.
     - The check of ``make elab`` finds 96 registers on the synchronous block
       reset, none with the reset behind its load enable.
       ``writeback_reset`` shows the scrub pointer back at entry 0 after a
       reset, and ``table_write_reset`` completes table writes after resets
       with lookups in flight. In copies of the tree, the check failed and
       named the nine scrub pointers when their reset was moved inside the
       enable, and the first copy in all 12 synchronous three-copy registers
       when that copy was reset only while written. Run with listings on the
       tree before the change, as for A1, it found no flop on the
       synchronous block reset, which the check takes as a failure.
   * - A4
     - The direction, pair and index of a held table write have three copies
       without a reset, and a disagreement among them is counted as a
       corrected upset. Started from X, as in ``make gate-reset``, the copies
       stay unknown until the first table access, because the majority of
       three unknown copies is unknown, so the disagreement and the
       corrected-upset counter are unknown in every cycle after reset. In
       silicon the copies agree after the first edge in reset, so only the
       check fails.
     - lesser
     - The write-back index loads in every cycle without a pending
       write-back, so its copies are known soon after reset. The register
       file's request fields and code word are data under the request's valid
       bit in ``make gate-reset``. Started from X, its corrected-upset
       counter stays unknown until the first table request or counter clear,
       which silicon does not show.
     - ``make gate-reset.bht_regfile`` and ``make gate-reset.bht_geom``
       passed. No gate-level read of the corrected-upset counter after reset
       was made.
   * - A5
     - A low pulse of ``rst_ni`` narrower than the minimum pulse width of the
       synchronizer's clear pins can clear the last flop of two chains and
       not their first. The internal reset then ends at the next edge, which
       it may race, so no edge sees it stable. Those last flops leave reset
       with their input high close to that edge and can go metastable, which
       carries an unresolved reset to every unit. The specification promises
       two edges of reset for any low pulse.
     - lesser
     - The specification gives a minimum low time of ``rst_ni`` (one clock
       period) for which its reset rules hold, and states shorter pulses as a
       limit.
     - A limit, which no simulation shows. The testbench's resets keep to the
       minimum.
   * - A6
     - The plan gives the synchronized reset no figures. With 0.2 ns and
       5.0 ns after the clock edge at a unit input, a unit keeps 7.5 ns, less
       recovery time, for its own tree, and the register file keeps 3.5 ns
       from its reset input to ``PREADY`` (12.5 ns less the 4.0 ns that the
       outside keeps and the 5.0 ns). Both are plausible. The 5.0 ns must also
       cover the synchronizer's clock-to-output, its voter, the top-level tree
       to every unit across the die and the clock skew between the
       synchronizer and the unit. Layout runs unit by unit and ``make synth``
       times units one by one, so no run times that side of the figure.
     - missed requirement
     - The synchronizer's run gets minimum and maximum output delays on its
       reset output, and the README states the share of the top-level tree
       as a budget that the unit flow does not time. The input delays apply
       to both edges, because the stable E1 of the table rules rests on the
       assertion meeting setup at every synchronous-reset flop. Only the
       block's own ``rst_ni`` stays a false path. ``make synth`` fails while a
       unit's reset has no input delay.
     - ``make synth`` of every unit (recovery, removal and the path from
       ``rst_ni`` to ``PRDATA`` and ``PREADY`` in its report), and
       ``make pnr-report`` of the units laid out with the timed reset. The
       synchronizer's output keeps the boundary of any unit output.
