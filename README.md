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
 geometry x9 ----------- SRAM lookup table, bend filter
   |
 sector distributor ---- 2 x 4 sectors, overlap copies, intake FIFOs
   |  2 stubs per cycle per sector
 sector x8: stub store -> Hough accumulator -> peak finder -> associator
   |
 track line x4 --------- bin-centre parameters, r-z line
   |
 merger ---------------- ownership rule, counting-sort ranking
   |
 egress ---------------- 4 output links, framing, CRC-32

 APB4 register file: staging and active configuration, tables, counters
```

## Features

- Zero dead time: every unit works on a fixed 36-cycle schedule and nothing
  stalls the input links.
- Fixed latency from the first header to the last output word (see Results).
- Link ingress with CRC-32 check (64-bit-parallel update derived by a constant
  function), event-ID majority, skew budget and per-link status.
- Geometry lookup per link pair in SRAM, loaded over APB4, with atomic 64-bit
  entry updates between events.
- 32 x 32 Hough array per sector, two stubs voted per cycle, 3 x 3 peak finder
  with a fixed tie-break, up to 16 candidates per sector.
- Configuration committed at event boundaries and carried with each event.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file list `rtl/bht.f` |
| `dv/` | testbench (`dv/tb`), unit testbenches (`dv/unit`), bound checkers (`dv/sva`), mutants (`dv/mutants`) |
| `doc/` | specification (`doc/interface.rst`), architecture, unit documents, design review, verification plan |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | C register header |

## Running

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint`, `make elab` and `make test` side by side and prints
`N passed, N failed` last. `make test` builds and runs the unit testbenches of
`dv/unit` on seeds 1 to 3 and every test of `dv/tb/tests.list` on its fixed
seed. Tests named in `dv/known_issues.list` run but do not fail the target.
`make mutants` runs the mutant table on copies of the tree.

## Builds

`EstimatorEnable` and `VertexEnable` leave out the track estimator and the
vertex histogrammer. The estimator (`rtl/bht_estimator.sv`) is built and
passes its own unit testbench (`dv/unit/estimator`), but the vertex
histogrammer is not built yet. The default of `bht_top` is therefore still the
build without both, and `make lint`, `make elab` and the top-level tests run
on that build only. In it the bin centre gives q/pt and phi0, the line through
the innermost and outermost kept stubs gives tan lambda and z0, and tracks
leave untagged.

## Results

All figures are for the build without the estimator and the vertex
histogrammer, from the fixed seeds in `dv/tb/tests.list`, measured by
`make test`.

| Requirement | Target | Measured |
|---|---|---|
| Consecutive full-occupancy events with no lost word and no skipped event (`full_occupancy`) | 2,000 | 2,000 events of 288 stubs, 8,008 frames and 272,336 words compared with the model, none lost or skipped |
| Latency from the first input header to the last output word (`latency`, `full_occupancy`) | constant, at most 320 cycles | 297 cycles for every event, sparse and full (the tests require the specification's figure exactly) |
| Efficiency for tracks with 5 or more of 7 layers, 200 noise stubs (`efficiency`) | at least 95% | 99.5% (559 of 562), read before the stub identities were added and not re-read since |
| Primary-vertex bin within 2 bins of truth (`vertex`) | 95% of events | not measured, no vertex histogrammer |

`make lint` (Verilator `-Wall` and slang) is clean on the build, and
`make elab` (Yosys) finds no latch, combinational loop, undriven or multiply
driven net in 41 SRAM macros and about 290,000 elaborated cells. Timing,
synthesis and layout have not been run.

## Known issues

- The vertex histogrammer is not built, and the estimator is not yet part of
  the builds that `make ci` runs, so lint, elab and the top-level tests run on
  one of the three required builds. The vertex target is not measured
  (`vertex` reports itself skipped), and the efficiency target is measured
  without the estimator.
- A track on a sector boundary can be dropped by both sectors or kept by both,
  because each sector checks ownership against its own bins only (design
  review case S4). The specification now defines the duplicate remover
  (section Ownership and duplicates, with the duplicate removal counter at
  0x0858), and every kept stub and track carries its stub identities, but the
  merger still applies the old rule and the counter reads zero.
- One track can give two peaks in one sector that are not adjacent (a broken
  staircase), and both leave. The duplicate rule of the specification only
  compares tracks of different sectors, so it will not remove them either.
- Timing at 80 MHz has not been checked. The longest paths expected are the
  lock decision in the event timer, the intake stage of the distributor, the
  last stage of the bin function and the list append of the peak finder.
- `make formal`, `make coverage`, `make synth` and `make pnr` do not exist yet.
- The estimator has not been synthesized or timed. Its widest stage sums three
  rows of a 58-bit partial product.
- Mutants are not part of `make ci`. The 30 rows of `dv/mutants/mutants.tsv`
  were drawn and run with `make mutants` (27 minutes): 20 killed, 2 waived with
  their reasons, and 8 survivors. The 8 look equivalent on reading (reset
  values of flags that never reach an output, loop bounds one past an array,
  a default value that is never stored), but none is proved with eqy yet and
  only two waivers are allowed, so `make mutants` fails. Adding the stub
  identities moved lines in the aligner, geometry, distributor, associator,
  track line, merger and register file, so several rows no longer sit on their
  line numbers, and the runner, which applies rows by line number, reports
  them as gone until the table is relocated.
- `make ci` takes longer than the ten minutes aimed at. On an 8-core machine
  its lint and 45 test runs took about 12 minutes, and the Yosys check of
  `make elab`, which runs alongside, takes longer still.
- The testbench's detector takes a stub's z at the lower edge of its column,
  which will bias the vertex bin by 3 to 4 bins once the histogrammer exists.
  `hough_peaks` reads bin centres back from track words and will need to skip
  that check in builds with the estimator.
- The unit parameters do not yet shrink every shared record type, so formal
  runs at small sizes will need package-level size parameters.
