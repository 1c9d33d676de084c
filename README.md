# Bodmin-HT

Bodmin-HT is an eight-sector Hough-transform track finder for the front end of
a trigger ASIC on IHP SG13G2 at 80 MHz. It takes one event of up to 288 stubs
from 18 input links every 36 cycles and sends up to 128 tracks per event on
four output links, with no dead time and a fixed latency.

```
 18 input links (64-bit words, one every other cycle)
   |
 link receivers x18 --- CRC-32, elastic buffers
   |
 link aligner ---------- event timer, lockstep read, link status
   |  9 lanes
 geometry x9 ----------- SRAM lookup table with check bits and scrubber, bend filter
   |
 sector distributor ---- 2 x 4 sectors, overlap copies, intake FIFOs
   |  2 stubs per cycle per sector
 sector x8: stub store -> Hough accumulator -> peak finder -> associator
   |
 track estimator x4 ---- stub selection, regression fit, chi2 and quality
   |                      (track line x4 in the build without it)
 merger ---------------- duplicate remover across sectors, counting-sort ranking
   |
 vertex histogrammer --- pt-weighted z0 histogram, 3-bin window peak
   |
 egress ---------------- 4 output links, framing, CRC-32, vertex tags

 APB4 register file: staging and active configuration, tables, counters
 configuration, timer, schedule, FIFO pointers and reset: three copies each
```

## Release 1.0

Release 1.0, the first release of the block, has the RTL of `aa52441`. It
contains every unit of the default build, the two builds that leave out the track estimator or the vertex
histogrammer, the ports and registers of `doc/interface.rst` and the C
register header `sw/bht_regs.h`.

### Features

- Zero dead time: every unit works on a fixed 36-cycle schedule and nothing
  stalls the input links.
- Fixed latency from the first header to the last output word, 315 cycles
  with the estimator and 298 without.
- 18 input links and 4 output links of 64-bit words without backpressure, an
  APB4 slave with a 16-bit address, one 80 MHz clock and an asynchronous
  active-low reset.
- Link ingress with CRC-32 check (64-bit-parallel update derived by a constant
  function), elastic buffers, event-ID majority, skew budget and per-link
  status.
- Geometry lookup per link pair in SRAM, loaded over APB4, with atomic 64-bit
  entry updates between events, and a bend filter.
- Sector distributor to 2 x 4 sectors with overlap copies, intake FIFOs of
  108 entries and truncation beyond 72 copies per sector and event, counted
  and flagged. A stub store of four event slots per sector.
- 32 x 32 Hough array per sector, two stubs voted per cycle, 3 x 3 peak finder
  with a fixed tie-break, up to 16 candidates per sector with an overflow
  flag, and an associator that keeps up to two stubs per layer from links
  with a good status.
- Linear regression fit in r-phi and r-z over the best stub of each layer,
  measured from a first estimate along the one of up to three lines through
  the single-stub layers with the least sum of clipped distances, with a
  residual cut, chi2 grading and constant reciprocal tables, in four
  pipelines shared by two sectors each.
- Duplicate removal across sectors and within a sector: tracks that share at
  least two stubs and at least half the layers of the shorter one are
  duplicates. A track beats its duplicate on higher quality, then on
  ownership, then on the lower address, and a track is dropped only when a
  duplicate that nothing beats beats it.
- Ranking by quality, then sector and candidate, over up to 128 tracks per
  event.
- Primary vertex from a pt-weighted z0 histogram of the kept tracks, with an
  event tag and a primary flag on every track.
- Output frames of a header (event ID, link errors, truncation and overflow
  flags, vertex bin), 32 track slots and a trailer with track counts and
  CRC-32 on each link.
- Configuration committed at event boundaries and carried with each event,
  and 16-bit saturating counters of link errors, truncated copies, overflows,
  drops, fit rejects, events, resynchronizations and locks.
- Size parameters in `bht_pkg` with a reduced build (`rtl/bht_reduced.f`)
  for proofs, elaboration checks, simulation and layout at reduced size.

### Targets

The targets are those of the requirements. Each figure was measured by the
make target beside it, as a part of `make ci` where it is one, in the runs of
the release tree described under Release checks and Results.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Consecutive full-occupancy events with no lost word and no skipped event | 2,000 | 2,000 events of 288 stubs in every build, 272,336 words compared with the model in builds 1-1 and 0-1 | `make test` (`full_occupancy`) |
| Latency over sparse and full events | constant, at most 320 cycles | 315 cycles (builds 1-1 and 1-0) and 298 cycles (0-1 and 0-0) for every event | `make test` (`latency`, `full_occupancy`) |
| Efficiency, 5 or more of 7 layers, 200 noise stubs | at least 95% | 98.9% in build 1-1, 98.8% in build 0-1, on the detector of `doc/verification.rst` with K 3140, `qpt_gain` 5343, bend tolerance 40, phi margin 2200, eta margin 128 and the reset values elsewhere | `make test` (`efficiency`) |
| Primary-vertex bin within 2 bins of truth, 20-track vertex | 95% of events | 98% in build 1-1, 92% in build 0-1 (missed, see Known issues) | `make test` (`vertex`) |
| Distributor conservation | proved at a small size | proved, bounded at 16 cycles from reset | `make formal` (`formal.dist_conservation`) |
| Bank never voted and scanned in one cycle | proved at a small size | proved by k-induction, unbounded | `make formal` (`formal.bank_exclusive`) |
| Latency bound | proved at a small size | proved by k-induction for the event timer and the schedule, both track builds | `make formal` (`formal.latency_bound`, `formal.latency_bound_line`) |
| Line and branch coverage of `rtl/` | 90% each | 97.0% of the lines and 96.7% of the branches, no exclusion | `make coverage` |
| Cover points of the test plan | every point | 96 of 96, no waiver | `make coverage` |
| One-line RTL faults | 30, none surviving, at most two waived | 41 rows, 30 killed, 9 proved equivalent, 2 waived, none surviving | `make mutants` |
| Run time of the extended CI | about half an hour | 42 minutes on two cores and 13 minutes on eight on the release tree (missed; for the present tree see Running and Known issues) | `make ci` |
| Full-size design synthesized and timed at 80 MHz, slow corner | failing paths fixed in the RTL | every unit met setup before placement, worst slack 1.537 ns, with hold left to the layout (see Synthesis) | `make synth` |
| Layout at 80 MHz | every net routed, no DRC violation, no negative setup or hold slack at the slow and fast corners | met by all 28 units and parts of `PNR_UNITS`, 22 of them laid out from the release tree (see Layout); `make pnr` not run as one command | `make pnr-<unit>`, `make pnr-report` |
| Synthesized netlist in one top-level test and out of reset from X | `smoke` passes, every control output known | passed by all eleven units of build 1-1, each on its own (see Gate level); not measured for the whole block, which does not fit Verilator in the memory of this machine | `make gate`, `make gate-report` |

### Release checks

These checks were run on the release tree. Some of them read an earlier
commit of it, and the commits between those and this one change documents
and one comment of `dv/gate/gate.mk` only.

| Check | Result | Make target |
|---|---|---|
| `.ci/run` with an empty `HOME` and an empty cache, eight cores, machine otherwise idle but for one report job at the lowest priority | 147 runs passed, none failed, 12 skipped or listed, 13 minutes | `make ci` |
| The same on two cores (`taskset -c 0,1`), other jobs on the other six | 147 runs passed, none failed, 12 skipped or listed, 42 minutes | `make ci` |
| Synthesis and timing of every unit of build 1-1 | passed, every unit met setup at the slow corner, 15 minutes | `make synth` |
| Gate level, every unit of build 1-1 | all eleven passed `smoke` and reset from X, one report over all eleven | `make gate`, `make gate-report` |
| Layout of every unit and part of `PNR_UNITS` | all 28 clean, 22 of them laid out from the release tree and printed by one `make pnr-report` | `make pnr-<unit>`, `make pnr-report` |
| Register header | `sw/bht_regs.h` compiles as C99 and C++11 with `-Wall -Wextra -pedantic` and agrees with the register map of `doc/interface.rst` | none |

`make pnr` was not run as one command over all 28 units, because at two or
three threads the larger units take about an hour apiece on this machine, and
the whole set takes longer than the machine was available for in one
stretch. Each layout row comes from `make pnr-<unit>`, the step that
`make pnr` runs for every unit, and Layout says which rows were laid out
again from the release tree and what the others read.

## Upset protection

The first feature after release 1.0 protects the state that outlives an event
against single-event upsets. It is built, tested at the top level and in the
geometry unit testbench, proved, synthesized, checked at gate level and
laid out. The two-core timing of `.ci/run`, its last open check, is in
Running. Release 1.1 has not been declared.

- Every geometry table entry is stored as 72 bits, the 64-bit entry and 8
  check bits of a (72,64) Hsiao code, in the 256x64 SRAM macro and a 256x8
  macro beside it. One wrong bit is corrected on every read and two are
  detected. The decoder sits in an existing stage of the lookup, so the
  latency (315 and 298 cycles) and every output word of an event without an
  upset are as in release 1.0. An APB table read completes one cycle later
  than before.
- A corrected entry is written back in a free table cycle, one pending
  write-back per pair. A scrubber per pair reads one entry in every free
  cycle that no APB access or write-back takes, so a table is swept every 64
  event periods. Scrubbing is switched on by `SCRUB.ENABLE`.
- A lookup of an uncorrectable entry drops the stub, counts it and sets bit 48
  of every output trailer of its event. `TABLE_ERROR` holds the pair and index
  of the latest uncorrectable find, and an APB read of such an entry ends with
  `PSLVERR`.
- The staging and active configuration sets, the persistent control bits, the
  low-word holding register, the held table access, each pair's pending
  write-back, the event timer's lock and phase state, the schedule's phase and
  live state and the intake FIFO pointers are held in three copies by
  `bht_tmr_reg`, which uses their majority and repairs a copy in the next
  cycle. The reset synchronizer has three chains and the internal reset is
  their majority.
- Each intake FIFO entry carries its event's schedule index, and a fill
  window drops entries of the two events before its own, so an upset that
  leaves copies behind costs at most the next event.
- Counters of table corrections, uncorrectable finds, table drops, scrub
  sweeps and corrected upsets, and the registers above, are in
  `doc/interface.rst` and `sw/bht_regs.h`.

The specification (section Upset protection of `doc/interface.rst`) gives the
rules, the requests that meet and the table of every group of state that
outlives an event with its protection or recovery bound. The architecture and
the design review cases U1 to U6 are in `doc/architecture.rst` and
`doc/design_review.rst`.

### Checks of the feature

| Check | Result | Make target |
|---|---|---|
| Top-level tests of the table code, scrubber, write-back, collisions, double find and table access timing, and of upsets of every protected group, the reset chains, the held table write and the recovery of every unprotected group | in `dv/tb/tests.list` (lines 73 to 78 and 82 to 95), run by `make test` in `make ci` | `make test` |
| Geometry unit testbench with its own model of the code, scrubber, write-back and every collision, about 930 table upsets and 130 copy upsets a seed | seeds 1 to 3 passed | `make test` (`unit.geom.*`) |
| Code proof: every single-bit error of a 72-bit word corrected, every double-bit error detected, an error-free word unchanged | proved, smtbmc bitwuzla, complete (no state) | `make formal` (`formal.ecc_code`) |
| Wrapper proof: with one copy of a bit upset at a time, the output equals a plain register's | proved by k-induction, depth 4, at 3 and 64 bits | `make formal` (`formal.tmr_reg`, `formal.tmr_reg_wide`) |
| Deliberate test bugs F12 and F13 | each fails its proof | `make formal` |
| Mutants M047 to M056, drawn over the new and changed lines of the geometry unit, register file, event timer and sector FIFO | all ten killed | `make ci` (mutants) |
| Three flops for every protected bit in each unit's netlist | a check of `make synth`, met by every unit of build 1-1 (`730e7a6`, the RTL of this tree) | `make synth` |
| Gate level: two copies of a netlist, one copy of a protected register (staging, active, scrub, pending, hold and table request bits) or one reset-chain flop upset in the second | outputs equal, every upset counted once, on the register file (6 cases, seeds 1 to 3) and the reset synchronizer (9 cases); forcing the voted output instead changes an output | `make gate-upset.<unit>` |
| Gate level: reset from X in Icarus | passed by every unit of build 1-1 (`69983ab`), and by the register file again with the RTL of this tree | `make gate-reset.<unit>` |

## Reset timing and the table port

The synchronized reset is timed in every unit run, and the geometry tables
are driven only by flops that a reset changes at a clock edge.

- In every unit but `bht_reset_sync`, `rst_ni` is the synchronized reset and
  takes input delays of 0.2 ns minimum and 5.0 ns maximum (the 3.0 ns unit
  boundary and 2.0 ns for the block-level reset tree). Recovery and removal
  at every asynchronous clear pin, the synchronous resets and the paths from
  the reset to `PREADY`, `PRDATA` and `PSLVERR` are timed, at the slow corner
  in synthesis and at both corners in the layout. Only the block's own
  `rst_ni` pin, which reaches the synchronizer alone, is a false path.
  `make synth-report` and `make pnr-report` fail when a unit other than the
  synchronizer has `rst_ni` but no recovery or removal check, or when a
  reset slack is negative.
- Every flop whose output reaches a table macro input through logic, and
  every flop that feeds the data or the load enable of a held table write,
  takes the reset at a clock edge or not at all. These are the geometry
  unit's table port, acknowledge, read bookkeeping, write-back and scrub
  pointer, the register file's held table request (valid bit reset at an
  edge, direction, pair, index and code word never reset), read wait,
  `SCRUB` and low-word holding register, and the aligner's lanes. A flushed
  lookup still reads the table, and the read is dropped from the lookup and
  its counts. A reset that falls while a table write or write-back is
  pending, or in its table cycle, writes the whole entry or leaves it, and no
  other entry changes.
- A reset empties the low-word holding register, and a flag in three copies
  records a low-word table write since then. A high-word table write while
  the register is empty writes nothing and completes with `PSLVERR` in its
  first access cycle, also when the master holds it over the reset.
- `rst_ni` must stay low for at least one cycle (interface specification,
  Reset).

### Checks of the change

| Check | Result | Make target |
|---|---|---|
| No asynchronously cleared flop and no input port in the combinational fan-in of the 18 table macros, in the flat elaboration | passed | `make elab` (`elab-reduced`) |
| No asynchronously cleared flop at the data or load enable of a flop that drives the write enable, byte mask, data or address pins of a table macro (the aligner's lanes left out by name) | passed, 88 registers | `make elab` (`elab-reduced`) |
| Every synchronous reset from the block reset acts ahead of its load enable | passed, 96 registers | `make elab` (`elab-reduced`) |
| Table macro inputs change only in the time step of a rising edge (`inputs_at_edges` in `dv/sva/bht_ram_1p_chk.sv`) | bound in every testbench that holds the wrapper, passed | `make test` |
| Geometry unit testbench, 96 resets a seed around table writes and write-backs, half one time step before the closing edge and half at a random step, every written entry compared every cycle | seeds 1 to 3 passed | `make test` (`unit.geom.*`) |
| `table_write_reset`, `writeback_reset`, `reset_first_access`: resets inside a cycle around table writes, write-backs and accesses, all 2,304 table words compared with the model after each | passed | `make test` |
| `reset_random`: 16 resets a seed of random length at random moments or aimed at table writes, reads and write-backs, with APB traffic, table upsets, the scrubber and stub traffic | seeds 131 to 133 passed | `make test` |
| `low_word_reset`: 21 high-word writes a seed held over a reset that falls in each of their cycles or issued after a reset that followed the low word, every outcome and all 2,304 table words compared with the model | seeds 124 and 125 passed; both failed on the tree before the full flag | `make test` |
| Backend unit testbench: high-word writes before any low word, after a reset that followed one and held over a reset | seeds 1 to 3 passed | `make test` (`unit.backend.*`) |
| Mutants M057 (the full flag dropped from the write error) and M058 (the flag without reset), and the four older rows of the register file run again | all six killed by `dv/mutants/run.sh one <id>` | `make ci` (mutants) |
| Three-copy register proved in the synchronous and no-reset modes | proved, k-induction depth 4, 3 and 64 bits | `make formal` (`formal.tmr_reg_sync*`, `formal.tmr_reg_none*`) |
| Synthesis and timing of every unit of build 1-1 (`730e7a6`, the RTL of this tree) | passed: every unit met setup (worst 1.537 ns, ingress), recovery 6.301 ns or more, removal 0.423 ns or more, `rst_ni` to the APB outputs 1.735 ns, three flops for every protected bit, 3,050,712 cells and 568,460 flops in all, 65 minutes with one job beside three layouts. Only the register file's figures differ from those of `69983ab` | `make synth` |
| Gate level, every unit of build 1-1 | on the netlists of `69983ab` all eleven passed `smoke` and reset from X, and `gate-upset` passed for the register file (9 cases) and the reset synchronizer (11 cases). The register file, whose RTL is the only one changed since, then passed `smoke`, reset from X and `gate-upset` (11 cases, among them a copy of the full flag and a control of its vote) on a netlist of its present RTL | `make gate-test.<unit>`, `make gate-reset.<unit>`, `make gate-report`, `make gate-upset.<unit>` |
| `.ci/run` on a fresh clone of `39b6732` (the RTL, tests and scripts of this tree), empty `HOME` and an empty cache, eight cores with the machine otherwise idle | 183 runs passed, none failed, 13 skipped or listed; mutants 41 killed, 9 proved, 2 waived, none surviving (M003 gone); coverage 97.2% of lines and 97.0% of branches, 140 of 141 cover points hit and 1 waived; 45 minutes (334 minutes of CPU time) | `make ci` |

The per-unit area and timing tables of the `make synth` run are in the
Synthesis and timing section of `doc/architecture.rst`. The gate-level checks
ran one unit at a time beside three layout runs and took 105 minutes in all.
The largest step was the distributor's Verilator build (992,247 gates,
10.0 GB).

### Layouts with the timed reset

Every row below is a run of `make pnr-<unit>` with the timed reset, printed by
`make pnr-report`: every net routed, no DRC violation and no negative setup,
hold, recovery or removal slack at either corner. The commit is the tree the
run read. The RTL of each unit in that tree is the RTL of this tree. A unit
whose clears are all tied off has no recovery or removal check.

| Unit | Size | Cells | Util % | Setup slow / fast (ns) | Hold slow / fast (ns) | Recovery slow / fast (ns) | Removal slow / fast (ns) | Commit |
|---|---|---|---|---|---|---|---|---|
| `bht_link_rx` | full | 3,868 | 50.9 | 0.363 / 1.768 | 0.469 / 0.172 | 6.351 / 6.921 | 0.469 / 0.228 | `95a4e01` |
| `bht_event_timer` | full | 1,821 | 49.5 | 0.319 / 1.723 | 0.401 / 0.188 | 4.795 / 6.295 | 0.563 / 0.275 | `95a4e01` |
| `bht_egress` | full | 6,526 | 43.3 | 1.519 / 2.237 | 0.371 / 0.181 | 4.386 / 6.133 | 1.154 / 0.498 | `95a4e01` |
| `bht_schedule` | full | 23,333 | 42.9 | 1.495 / 2.213 | 0.386 / 0.113 | 4.297 / 6.082 | 1.294 / 0.522 | `95a4e01` |
| `bht_dist_intake` | full | 1,607 | 55.8 | 0.772 / 1.953 | 0.431 / 0.200 | 6.302 / 6.890 | 0.573 / 0.277 | `95a4e01` |
| `bht_dist_lane` | full | 11,635 | 42.8 | 1.545 / 2.239 | 0.414 / 0.175 | 6.478 / 6.952 | 0.441 / 0.233 | `95a4e01` |
| `bht_dist_accept` | full | 3,855 | 2.4 | 0.266 / 1.725 | 0.383 / 0.117 | 4.606 / 6.263 | 0.961 / 0.470 | `95a4e01` |
| `bht_dist_pop` | full | 7,979 | 51.3 | 0.277 / 1.766 | 0.385 / 0.190 | 5.381 / 6.534 | 0.639 / 0.295 | `95a4e01` |
| `bht_stub_store` | full | 1,741 | 69.9 | 0.460 / 4.400 | 0.320 / 0.215 | none | none | `95a4e01` |
| `bht_accumulator` | reduced | 18,570 | 48.3 | 1.459 / 2.210 | 0.399 / 0.128 | 3.861 / 5.924 | 1.311 / 0.558 | `95a4e01` |
| `bht_estimator_control` | full | 12,997 | 60.5 | 0.692 / 1.909 | 0.400 / 0.162 | 4.590 / 6.221 | 0.604 / 0.282 | `95a4e01` |
| `bht_estimator_ends` | full | 17,994 | 55.8 | 1.311 / 2.145 | 0.426 / 0.132 | 6.337 / 6.913 | 0.958 / 0.414 | `95a4e01` |
| `bht_estimator_choice` | full | 9,719 | 51.9 | 0.917 / 2.223 | 0.397 / 0.152 | none | none | `95a4e01` |
| `bht_merge_rank` | full | 4,193 | 52.7 | 1.341 / 2.154 | 0.368 / 0.173 | 5.069 / 6.406 | 0.601 / 0.285 | `95a4e01` |
| `bht_vertex` | reduced | 17,078 | 31.0 | 0.866 / 2.254 | 0.514 / 0.173 | 5.444 / 6.543 | 0.607 / 0.280 | `95a4e01` |
| `bht_geom` (two SRAM macros) | full | 7,122 | 67.5 | 0.587 / 2.205 | 0.224 / 0.064 | 5.262 / 6.474 | 1.151 / 0.493 | `d5c30c6` |
| `bht_sector_fifo` | reduced | 27,538 | 38.2 | 0.142 / 1.688 | 0.445 / 0.152 | 5.132 / 6.442 | 0.629 / 0.279 | `69983ab` |
| `bht_associator` | reduced | 38,718 | 34.7 | 1.451 / 2.198 | 0.367 / 0.105 | 4.192 / 6.076 | 1.262 / 0.538 | `69983ab` |
| `bht_dup_remover` | reduced | 30,176 | 33.2 | 1.588 / 2.223 | 0.432 / 0.173 | 4.172 / 6.049 | 0.976 / 0.421 | `69983ab` |
| `bht_merge_output` | reduced | 34,579 | 31.9 | 1.624 / 2.255 | 0.368 / 0.115 | 4.280 / 6.079 | 0.875 / 0.374 | `69983ab` |
| `bht_merge_intake` | reduced | 27,037 | 54.3 | 1.198 / 2.100 | 0.367 / 0.111 | 4.569 / 6.229 | 0.945 / 0.401 | `69983ab` |
| `bht_link_align` | full | 30,149 | 42.0 | 0.174 / 1.758 | 0.376 / 0.129 | 3.036 / 5.626 | 1.065 / 0.414 | `8a8d0c0` |
| `bht_peak_finder` | full | 25,105 | 38.7 | 1.067 / 2.009 | 0.350 / 0.152 | 5.194 / 6.488 | 0.668 / 0.273 | `8a8d0c0` |
| `bht_estimator_solve` | full | 28,558 | 33.4 | 0.808 / 2.251 | 0.439 / 0.118 | none | none | `8a8d0c0` |
| `bht_regfile` | full | 32,817 | 41.6 | 0.428 / 1.987 | 0.376 / 0.123 | 0.714 / 4.729 | 1.075 / 0.481 | `730e7a6` |
| `bht_estimator_numerator` | full | 30,183 | 38.6 | 1.589 / 2.235 | 0.382 / 0.135 | none | none | `8a8d0c0` |
| `bht_estimator_line` | full | 22,652 | 32.6 | 1.527 / 2.222 | 0.457 / 0.164 | none | none | `8a8d0c0` |
| `bht_estimator_grade` | full | 16,644 | 44.9 | 1.264 / 2.238 | 0.404 / 0.140 | none | none | `8a8d0c0` |

Every unit and part of `PNR_UNITS` has a row. The rows were printed unit by
unit, not by one `make pnr-report` over all 28.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists `rtl/bht.f` (full size) and `rtl/bht_reduced.f` |
| `dv/` | testbench (`dv/tb`), unit testbenches (`dv/unit`), bound checkers (`dv/sva`), proofs (`dv/formal`), coverage waivers and report (`dv/coverage`), mutants (`dv/mutants`) |
| `doc/` | specification (`doc/interface.rst`), architecture, unit documents, design review, verification plan |
| `syn/` | elaboration, synthesis, timing and layout scripts |
| `sw/` | C register header |

## Running

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs the following side by side and prints the mutant table, the
coverage report and then `N passed, N failed` last.

| Part | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four builds, and on build 1-1 at the reduced size |
| `make elab` | Yosys on every module instance of build 1-1 without flattening, the units that an omission changes in the other three builds, and the whole reduced-size design flattened; no latch, combinational loop, undriven, multiply driven or never assigned net |
| `make test` | the unit testbenches of `dv/unit` on seeds 1 to 3, every test of `dv/tb/tests.list` on build 1-1 and the tests of `OMISSION_TESTS` in the `Makefile` on builds 0-1, 1-0 and 0-0, each on its fixed seed |
| `make coverage` | line and branch coverage of `rtl/` over those runs (90% each) and every cover point of `dv/tb/env/bht_coverage.svh` |
| `make formal` | the proofs of `dv/formal` and the deliberate test bugs of `dv/formal/bugs.tsv` |
| mutants | each row of `dv/mutants/mutants.tsv` against its unit testbench, or its equivalence proof in `dv/mutants/eqy` |

Tests named in `dv/known_issues.list`, by test name or as `test@build`, run
but do not fail the target. Every testbench is built with Verilator's line,
branch and user coverage counters, so the coverage report reads the runs of
`make test`. `make synth` and `make pnr` run outside `make ci`. The tools
used are Verilator 5.052, ccache, slang, Yosys with `read_slang`, eqy, SymbiYosys, Icarus Verilog (`make gate`),
OpenROAD with OpenSTA, and the OpenROAD flow scripts with the IHP SG13G2
kit.

Testbench builds go through ccache, with its cache in `build/ccache`, so
that a mutant recompiles only the module it changes. The C++ of each
top-level testbench is compiled as 32 concatenated files
(`TOP_OUTPUT_GROUPS`), because every one of its files loads a precompiled
header of about 120 MB. A clean run of `.ci/run` on `81360a6` with an empty
`HOME` and an empty cache, on two cores of this workplace's 8-core machine
(`taskset -c 0,1`, so `nproc` gives 2) with the other six idle, took 63
minutes (7,529 s of CPU time) and passed 183 runs, failed none and skipped
or listed 13, with the mutant table, coverage and cover points as in Checks
of the change. It is inside CI's two-hour limit and misses the aim of half
an hour (see Known issues).

## Builds

`EstimatorEnable` and `VertexEnable` of `bht_top` leave out the track
estimator and the vertex histogrammer. Both default to 1. The four builds
are named `1-1` (the default), `0-1` (without the estimator), `1-0` (without
the histogrammer) and `0-0`. Without the estimator the bin centre gives q/pt
and phi0 and the line through the innermost and outermost kept stubs gives
tan lambda and z0. Without the histogrammer every event leaves untagged and
every vertex flag is 0.

The seven size parameters of `bht_pkg` (stubs per frame, skew budget, intake
FIFO depth, columns, rows, candidates and vertex bins) default to the full
size. The reduced build of `rtl/bht_reduced.f` has a 16-cycle period, an
8 x 8 Hough array, 4 candidates per sector and 32 vertex bins, and the
specification gives it a latency of 167 cycles (150 without the estimator).
It is linted and elaborated in `make ci` and used by the proofs and the
layout. `make reduced` runs `smoke`, `random`, `full_occupancy`, `latency`
and `event_counter_saturation` at that size, outside `make ci`. On the RTL
of this release all five passed, with every output word matching the model
and 167 cycles for every event.

## Results

This section gives the runs of release 1.0. The runs of the later changes are
given in their own sections above. Targets are those of the requirements. The simulation figures come from the
fixed seeds of `dv/tb/tests.list`, measured by `make test` in `make ci`.

| Requirement | Target | Default build 1-1 | Build 0-1 |
|---|---|---|---|
| Consecutive full-occupancy events with no lost word and no skipped event (`full_occupancy`) | 2,000 | 2,000 events of 288 stubs, 8,008 frames and 272,336 words compared with the model, none lost or skipped | 2,000 events of 288 stubs, 8,008 frames and 272,336 words compared with the model, none lost or skipped |
| Latency from the first input header to the last output word (`latency`, `full_occupancy`) | constant, at most 320 cycles | 315 cycles for every event | 298 cycles for every event |
| Efficiency for tracks with 5 or more of 7 layers, 200 noise stubs, drawn over the whole phi and eta range, on the detector of `doc/verification.rst` with K 3140, `qpt_gain` 5343, bend tolerance 40, phi margin 2200, eta margin 128 and the reset values elsewhere (`efficiency`) | at least 95% | 98.9% (564 of 570, 6 lost, none duplicated) | 98.8% (563 of 570, 7 lost, none duplicated) |
| Primary-vertex bin within 2 bins of truth, 20-track vertex (`vertex`) | 95% of events | 98% (98 of 100) | 92% (92 of 100), missed |

Builds 1-0 and 0-0 give 315 and 298 cycles. The model holds the
specification's latency of each build as its own figure, and the checker
compares every event with it, with every other event of the run and with the
320-cycle limit. Every output word of every top-level test is also compared
with the reference model in `dv/tb/model`. The figures above are from the
`.ci/run` of the release tree on two cores, and its run on eight cores gave
the same.

`make coverage` over the runs of this release's `.ci/run` gave 97.0% of the
lines (2,415 of 2,490) and 96.7% of the branches (646 of 668) of `rtl/`, with no exclusion, and hit
all 96 cover points of the testbench, with no waiver. The mutant table has
30 mutants killed, 9 proved equivalent and 2 waived, with none surviving. The deliberate latency bug of `dv/tb/bugs/bugs.tsv`
(one more output register, with the package's latency raised to match) fails
`latency` at 316 cycles against the specified 315 (`dv/tb/bugs/run.sh`,
outside `make ci`).

### Formal proofs (`make formal`)

| Property | Engine | Depth | Size | Result |
|---|---|---|---|---|
| Distributor conservation (`formal.dist_conservation`) | abc bmc3 | bounded, 16 cycles from reset | 2 lanes, cap 4, FIFO 8, period 6, sectors 0 and 1 checked | proved |
| Bank never voted and scanned in one cycle (`formal.bank_exclusive`) | smtbmc yices | k-induction, depth 4, unbounded | event timer with 2 links, schedule, one fill lane, accumulator 2 x 32, full period | proved |
| Latency bound, schedule controller (`formal.latency_bound`, `formal.latency_bound_line`) | smtbmc yices | k-induction, depth 20, unbounded | event timer with 3 links and schedule, full period, both track builds | proved |
| No two kept tracks of an event share an output slot, every slot below the event's count (`formal.rank_exclusive`) | smtbmc bitwuzla | k-induction, depth 2, unbounded | the merger's ranking at the reduced size (32 tracks, 4 read lanes), its intake replaced by free inputs within the histogram's order | proved |

Each of the eleven deliberate test bugs of `dv/formal/bugs.tsv` makes its proof
fail. The ownership proof assumes the intake's counting, which simulation
checks. The Formal proofs section of `doc/verification.rst` says what each
proof leaves out: the latency proof covers the timer and the schedule, and
the pin-to-pin figure rests on the fixed offsets of the units, which the
simulation's latency checker measures.

### Synthesis (`make synth`)

Every unit of build 1-1 is mapped on its own to the IHP SG13G2 cells and
timed at 80 MHz at the slow corner after OpenROAD's `repair_design`, before
placement, with one 3.0 ns boundary for every port between units. One run of
`make -j3 synth` on the release tree took 15 minutes beside three layout runs
and passed. In total the units hold 3,032,108 cells, 563,026 flops and
56.2 mm2 of standard cells (SRAM macros and resizer buffers not counted).
Every unit met setup, and the worst slack is 1.537 ns in the ingress. Every
unit output leaves a flop or is a constant, so no path between units goes
untimed. Hold is negative before placement in the geometry unit (-0.908 ns)
and the sector (-0.889 ns), where SRAM macro inputs meet the macros' 1.0 ns
hold time at the slow corner, and is left to the layout flow. The Synthesis
and timing section of `doc/architecture.rst` gives the per-unit tables of the
present RTL.

### Layout (`make pnr`)

`make pnr` runs the stock OpenROAD flow unit by unit from
`syn/pnr/config.mk`, with `syn/pnr/unit.sdc` reading the block's constraints
of `syn/bht.sdc`, and `make pnr-report` prints, per unit, cells, area,
utilization, the worst setup and hold slack at the slow and fast corners, the
DRC count and the unrouted nets. A unit past about 40,000 cells is split into
the modules it instantiates, each run at full size or, past 40,000 cells, at
the reduced size. `PNR_UNITS` names every unit and part of build 1-1, and
`PNR_REDUCED` the ones read at the reduced size. After clock tree synthesis
the ports are timed against the clock's arrival at the unit's earliest
register clock pin, at each corner separately, and every unit without SRAM
macros takes the flow's usual layer derating of 0.5.

These units and parts have a layout with every net routed, no DRC violation
and no negative slack at either corner at 80 MHz (`make pnr-report`). The
RTL column gives the last commit that
changed the unit's RTL files (its own module, the modules and RAM wrappers it
instantiates and `rtl/bht_pkg.sv`) in the tree that its run read:

| Unit | Size | Cells | Area (um2) | Utilization | Setup slow / fast (ns) | Hold slow / fast (ns) | Run time | RTL |
|---|---|---|---|---|---|---|---|---|
| `bht_link_rx` | full | 3,862 | 69,922 | 50.7% | 0.696 / 1.920 | 0.459 / 0.181 | 9 min | `aa52441` |
| `bht_event_timer` | full | 1,632 | 28,419 | 51.0% | 1.329 / 2.166 | 0.371 / 0.190 | 5 min | `aa52441` |
| `bht_link_align` | full | 28,998 | 494,694 | 54.9% | 0.256 / 1.714 | 0.391 / 0.119 | 31 min | `aa52441` |
| `bht_regfile` | full | 23,565 | 411,901 | 49.6% | 0.978 / 2.179 | 0.448 / 0.161 | 35 min | `aa52441` |
| `bht_egress` | full | 6,622 | 91,787 | 42.9% | 1.521 / 2.226 | 0.410 / 0.179 | 14 min | `aa52441` |
| `bht_schedule` | full | 22,984 | 438,600 | 42.3% | 1.466 / 2.207 | 0.380 / 0.115 | 16 min | `aa52441` |
| `bht_geom` (one SRAM macro) | full | 4,628 | 77,201 | 67.4% | 1.018 / 2.011 | 0.321 / 0.138 | 10 min | `aa52441` |
| `bht_dist_intake` | full | 1,597 | 21,475 | 55.1% | 1.301 / 2.177 | 0.404 / 0.198 | 13 min | `aa52441` |
| `bht_dist_lane` (one of nine) | full | 11,635 | 135,191 | 42.8% | 1.545 / 2.239 | 0.414 / 0.175 | 28 min | `aa52441` |
| `bht_dist_accept` | full | 3,927 | 44,812 | 2.4% | 0.266 / 1.739 | 0.432 / 0.132 | 19 min | `aa52441` |
| `bht_dist_pop` | full | 8,542 | 147,014 | 55.0% | 0.496 / 1.852 | 0.398 / 0.180 | 11 min | `aa52441` |
| `bht_stub_store` (four SRAM macros) | full | 1,740 | 16,317 | 69.9% | 0.654 / 4.489 | 0.381 / 0.241 | 2 min | `aa52441` |
| `bht_merge_intake` | reduced | 26,950 | 562,611 | 54.2% | 1.170 / 2.063 | 0.392 / 0.132 | 51 min | `aa52441` |
| `bht_dup_remover` | reduced | 30,220 | 490,703 | 33.3% | 1.440 / 2.198 | 0.434 / 0.157 | 87 min | `01944dd` |
| `bht_merge_rank` | full | 4,391 | 66,010 | 55.6% | 1.365 / 2.158 | 0.402 / 0.176 | 12 min | `aa52441` |
| `bht_accumulator` | reduced | 18,544 | 290,095 | 48.2% | 1.407 / 2.186 | 0.369 / 0.176 | 27 min | `aa52441` |
| `bht_estimator_control` | full | 12,823 | 271,864 | 59.9% | 0.550 / 1.857 | 0.399 / 0.143 | 13 min | `aa52441` |
| `bht_estimator_ends` | full | 17,994 | 300,610 | 55.8% | 1.311 / 2.145 | 0.426 / 0.132 | 19 min | `aa52441` |
| `bht_estimator_choice` | full | 9,719 | 137,666 | 51.9% | 0.917 / 2.223 | 0.397 / 0.152 | 23 min | `aa52441` |
| `bht_estimator_grade` | full | 16,644 | 210,496 | 44.9% | 1.264 / 2.238 | 0.404 / 0.140 | 52 min | `aa52441` |
| `bht_estimator_line` (one of three) | full | 22,652 | 244,588 | 32.6% | 1.527 / 2.222 | 0.457 / 0.164 | 42 min | `aa52441` |
| `bht_vertex` | reduced | 17,072 | 208,685 | 31.0% | 0.774 / 2.254 | 0.487 / 0.175 | 30 min | `aa52441` |
| `bht_associator` | reduced | 38,822 | 742,160 | 34.8% | 1.369 / 2.151 | 0.377 / 0.114 | 3 h 32 min | `39e4fc5` |
| `bht_sector_fifo` | reduced | 30,173 | 453,595 | 37.7% | 1.556 / 2.229 | 0.391 / 0.110 | 3 h 39 min | `39e4fc5` |
| `bht_estimator_solve` | full | 28,558 | 321,815 | 33.4% | 0.808 / 2.251 | 0.439 / 0.118 | 53 min | `aa52441` |
| `bht_estimator_numerator` | full | 30,183 | 388,410 | 38.6% | 1.589 / 2.235 | 0.382 / 0.135 | 45 min | `aa52441` |
| `bht_peak_finder` | full | 24,838 | 369,740 | 38.2% | 1.536 / 2.205 | 0.396 / 0.136 | 54 min | `aa52441` |
| `bht_merge_output` | reduced | 34,648 | 602,533 | 31.9% | 1.586 / 2.238 | 0.381 / 0.114 | 65 min | `aa52441` |

The dies of the distributor's acceptance and pop stages and of the schedule
are sized for their port bits (5,796, 2,127 and 4,331), hence the acceptance
stage's low utilization.

The RTL of the release is that of `aa52441`. 22 of the 28 units and parts
were laid out again from the release tree, three at a time with two or three
threads each, for part of the time beside the two-core `.ci/run`,
`make synth` and `make gate`, and one `make pnr-report` printed all 22. Every
one gave the same figures as its earlier run, to the last digit. The other
six rows (`bht_sector_fifo`, `bht_peak_finder`, `bht_associator`,
`bht_estimator_numerator`, `bht_dup_remover` and `bht_merge_output`) come
from earlier runs of `make pnr-<unit>` with the same layout scripts. The
peak finder, the numerator part and the merger's output buffer read the release's RTL in
those runs, and the other rows' RTL differs from the release's only in
whitespace (`39e4fc5` reformatted the package, the link aligner, the schedule
and the top level, keeping every token) or in the nine regression widths that
`aa52441` added to the package, which only the estimator's regression and
back end use. Run times depend on the load of the machine and are not
comparable between rows. The Layout section of `doc/architecture.rst` lists
every unit and part with its size and configuration.

### Gate level (`make gate`)

`make gate` checks the synthesized netlist of each unit of build 1-1 from
`make synth`, one unit at a time, because the whole block does not fit
Verilator in the memory of this machine even at the reduced size. Each
netlist runs `smoke` of the class testbench in Verilator in place of one copy
of the unit, with the cell functions read by Yosys from the Liberty file and
no remapping, and is started from X in Icarus with the PDK's cell models,
where every control output (the output links' valid and ctrl, `PREADY` and
`PSLVERR` among them) must leave reset known and stay known for 400 cycles.
Pair 0 of the geometry units, pipe 0 of the estimators and sector 0 run in
gates, the other copies in RTL.

On the release tree, after the `make synth` run above, all eleven units of
build 1-1 passed both checks (`make gate-test.<unit>` and
`make gate-reset.<unit>` for every unit, three units side by side, then one
`make gate-report` over all eleven), with every output word of `smoke`
matching the model and 315 cycles for every event. The checks took 34 minutes
beside layout runs. The largest step was the distributor's Verilator build
(980,177 gates, 10.0 GB).
The Gate level section of `doc/verification.rst` has the table.

## Known issues

- The elaboration check of the table writes looks one register before the
  flops at the macro pins. The timer's flush, which has an asynchronous
  reset, reaches the write-back's load enable two registers back, through
  flops that the reset clears at the next edge, and is not checked. The
  aligner's lane register is left out of that check by name, because its
  slot bit shares a wire with the write enable's fan-in. The check of the
  synchronous resets follows the block reset through inverters and ORs only,
  so a reset formed by other logic would not be seen.
- Started from X at gate level, the register file's corrected-upset counter
  stays unknown after reset until the first table request or counter clear,
  because the copies of the held request's fields have no reset.
- The 2.0 ns that the synchronized reset is given to cross the block is a
  budget. No run times the tree from the synchronizer to the units, because
  synthesis and layout run unit by unit.
- The testbench clock has ten time steps a cycle, so a reset test drops
  `rst_ni` at most one step before an edge, not within a setup window. An
  RTL simulation cannot show a setup race, so the rule of the table macros'
  inputs is checked structurally (`make elab`) and by `inputs_at_edges`.
- The reference model runs the lock rule in every unlocked cycle, and from a
  reading of it (not a run) it may take a lock decision at c + 2 of a
  re-lock whose access completes at c, which the design does not take (see
  the specification's Lock section). No test has met that case.
- The upset protection assumes one upset at a time. Two upsets in the copies
  of one bit, or in two bits of one table word, before the first is repaired
  are not covered, because the layout does not place the copies or the bits
  of a word apart.
- Outputs of the register file (the held table access and `SCRUB.ENABLE`, 15
  bits) and of the ingress (period start, flush, locked and the lock count, 4
  bits) now leave through a three-input majority gate after their flops
  instead of from a flop.
- No mutant was drawn on `bht_schedule.sv`, `bht_reset_sync.sv`,
  `bht_link_align.sv`, `bht_regfile_counters.sv` or `bht_ram_1p.sv`, because
  only the top-level testbench compiles the schedule and the draw took the
  files that a unit testbench runs. Mutant M003 is gone, because its line
  moved into the timer's three-copy lock state.
- An upset that raises a link receiver's fill count is not repaired by the
  aligner's flush at the header read, which repairs its pointers and frame
  state. It lasts until that link's next late word, which is then read from a
  stale buffer slot, so the two-event bound of the specification's state
  table does not hold for it (found by reading the RTL, not reproduced). The
  fill count should be derived from the pointers or held in three copies.
- The re-lock request from the register file to the timer is a one-cycle
  pulse in a single flop, so an upset there re-locks the block and drops the
  events in flight, as a software re-lock does.
- The cover point of a table write refused for two wrong bits in its held
  word (`cg_table_collision.cp_case.apb_write_failed`) is waived in
  `dv/coverage/points.waive`, because no top-level test upsets two bits of a
  held table write yet. The geometry unit and backend unit testbenches check
  that refusal.
- The write-back's held code word is upset only at the top level
  (`table_hold_upset`), not in the geometry unit testbench.

- In a chain of four tracks W, X, Y and Z in which each beats the next and
  only neighbours are duplicates, W, Y and Z are kept, so Y and Z leave as
  two copies of one track. The specification states this limit. The model
  showed it once in 2,000 events of build 0-1.
- At 4 layers the shared-stub rule needs only 2 shared stubs, so a 4-layer fit
  that takes two stubs of another track is removed as its duplicate (seen in
  the model on `efficiency` seed 5, event 79; efficiency is unaffected).
- Without the estimator the vertex target is missed (`vertex@0-1`), because
  z0 then comes from the line through two stubs. It is listed in
  `dv/known_issues.list`.
- On seed 11 of `dup_sweep` a boundary track whose votes split across two
  rows reaches the peak threshold in neither sector (seen in the model), which
  the test does not expect. `make test` runs only its fixed seed 31.
- The distributor proof is bounded at 16 cycles from reset, because a depth
  of 24 did not finish within the 15-minute limit. To keep it short it runs
  with an intake FIFO of 8 entries (108 in the full build) and sectors 2 to 7
  cut, and it cuts the multipliers of the eta test, so the membership rule is
  checked in simulation only.
- The latency proof covers the event timer and the schedule only, and the
  proof of the merger's output slots covers its ranking with the intake's
  counting assumed, because a bounded proof of the whole block would need more
  than L cycles and a harness with the real intake did not finish.
- The bin function's four column bases were compared with the former offsets
  by random simulation only, because their equivalence proof did not finish.
- The elaboration checks that stop a size whose estimator or merger reads its
  parity copy after a later event has rewritten it (V5 and V6 of the design
  review) or whose vertex search outlasts the period have never been seen to
  fire, because no size that breaks them is elaborated.
- The deliberate formal bugs F03 to F07, F10 and F11 fail only an induction
  step or one of its lemmas in `make formal`, which shows that the property
  is no longer inductive but not that a trace from reset reaches the fault. A
  bounded run outside `make formal` reached the assertions of F10 and F11
  from reset.
- Five of the nine mutants proved equivalent are proved at reduced
  parameters, M006, M008 and M009 on a distributor of 1 lane with a cap of 2
  and a FIFO of 2, and M026 and M027 at 4 candidates per sector, to keep the
  proofs short. Only M017 is proved by eqy, the others by Yosys scripts or
  SymbiYosys.
- Builds 0-1, 1-0 and 0-0 have never run in gates, because `make gate` checks
  the netlists of build 1-1 only.
- The 96 cover points are counted over the runs of all four builds merged, so
  the report does not show that build 1-1 alone reaches every point.
- On build 1-1 `hough_peaks` does not check the bin of each peak, because a
  fitted track can stray into the next bin, and the shapes of `plateau` and
  the peak grids of `cover_sectors` are judged by the model's words alone. The peak bins are
  checked against the model and in the unit testbench `accumulator`.
- Area: each estimator pipe is 106,706 cells with the three-line first
  estimate and its cost stage (62,335 with one line). The duplicate remover holds a beaten-by matrix of 10,112 flops. A version
  with one bit per compared pair halved the flops, but its pair comparisons
  raised the elaborated cell count from 298,812 to 364,283 and it was not
  synthesized, so it was not taken.
- Inside the ingress, the distributor and the merger, the parts that are laid
  out on their own have paths from an input to an output (the aligner's
  header window, closed by the timer's flush, the acceptance, from the lanes'
  flops to the FIFO banks, and a few bits of the pop stage, the merger intake
  and the ranking). `make synth-unit` of the parent times them across the
  parts; a layout run of one part does not.
- `make pnr` has not run as one command over all 28 units, because the set
  takes longer than the machine was available for in one stretch. Six of
  the layout rows come from earlier runs of `make pnr-<unit>` whose RTL
  differs from the release's only in whitespace or in unused package
  parameters (see Release checks and Layout).
- The counters that take at most one increment per event (the 90 per-link
  error counters, the overflow counters and the event and resynchronization
  counters) and the lock counter are run to saturation at the top level only
  at the reduced size, by `event_counter_saturation` in `make reduced`
  (2,299,139 cycles, 733 seconds on a shared machine). At the full size each
  would need 65,535 events, which is 2,359,260 cycles or about 25 minutes of
  simulation (the 12,329 cycles of `saturation` take 7.7 seconds), so the
  test prints TEST SKIPPED there and `make ci` reports it as skipped. The
  locks run in a phase of their own, each re-locked before its first period
  start. A re-lock in every event would drop the events in flight, and the
  specification leaves open which of their increments were taken, so no
  counter could then be predicted. The test saturates one counter of each
  error status (link 3 missing, link 7 misaligned, link 9 timeout, link 11
  framing, link 12 CRC error) and the overflow counter of sector 0, and the
  other 85 link and 7 overflow counters stay at 0. The event counter counts
  every period while the timer is locked, so it never stands still. It is
  read every other cycle across its saturation and checked against the
  events that are complete and those that have started, not by one exact
  read at 65,534. The backend unit testbench takes every one of the 113
  counters, the ownership-drop counter included, through 65,534 and 65,535,
  holds it there and clears it (67,681 cycles in `make unit.backend.1`),
  driving the register file's counter inputs directly. At the top level
  `reject_saturation` saturates the fit-reject counter, and the truncation,
  bend-filter and duplicate-removal counters are saturated by
  `truncation_saturation`, `saturation` and `merger_removal_saturation`. The
  ownership-drop counter, which takes up to 128 per event, is saturated by
  `owner_drop_saturation` after 512 events of 128 drops each (34,615
  cycles in `make test` on build 1-1).
- `make ci` on two cores misses the half-hour aim, at 63 minutes for
  `81360a6` (see Running). Of its 7,529 s of CPU time the top-level runs
  took 1,748 s and the proofs 513 s. In a run of the tree before it, timed
  recipe by recipe, the four top-level testbench builds, the unit testbench
  builds and the mutants took most of the rest.
- With a `residual_cut` of 0 or 1, single stubs at y = 2047 in layer 0 and
  y = -2048 in layer 6 put the first estimate of layer 6 two units from its
  own stub, so the cut drops an end of the line (case V4 of the design
  review). No fix was made, because such a cut is outside normal use.
  `fit_short_cut` sends the case at cuts 0 to 3 and checks the specified
  outcome.
