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
 track estimator x4 ---- stub selection, regression fit, chi2 and quality
   |                      (track line x4 in the build without it)
 merger ---------------- duplicate remover across sectors, counting-sort ranking
   |
 vertex histogrammer --- pt-weighted z0 histogram, 3-bin window peak
   |
 egress ---------------- 4 output links, framing, CRC-32, vertex tags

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
- Linear regression fit in r-phi and r-z over the best stub of each layer,
  with a residual cut, chi2 grading and constant reciprocal tables, in four
  pipelines shared by two sectors each.
- Duplicate removal across sectors and within a sector by shared stub
  identities, with one fixed winner per set of duplicates.
- Primary vertex from a pt-weighted z0 histogram of the kept tracks, with an
  event tag and a primary flag on every track.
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

It runs `make lint`, `make elab`, `make test` and the mutants side by side and
prints the mutant table and then `N passed, N failed` last. `make test` builds
and runs the unit testbenches of `dv/unit` on seeds 1 to 3 and every test of
`dv/tb/tests.list` on its fixed seed, on every build. Tests named in
`dv/known_issues.list`, by test name or as `test@build`, run but do not fail
the target. Each mutant of `dv/mutants/mutants.tsv` runs against its unit
testbench once that testbench passes, or is checked by the equivalence proof
kept beside the table in `dv/mutants/eqy`. `make synth` runs outside
`make ci`. The tools used are Verilator 5.052, slang, Yosys with `read_slang`,
eqy, SymbiYosys and OpenSTA.

## Builds

`EstimatorEnable` and `VertexEnable` of `bht_top` leave out the track
estimator and the vertex histogrammer. Both default to 1. `make ci` lints,
elaborates and tests the four builds, named `1-1` (the default), `0-1`
(without the estimator), `1-0` (without the histogrammer) and `0-0`. Without
the estimator the bin centre gives q/pt and phi0 and the line through the
innermost and outermost kept stubs gives tan lambda and z0. Without the
histogrammer every event leaves untagged and every vertex flag is 0.

## Results

Figures are from the fixed seeds in `dv/tb/tests.list`, measured by
`make test`. Targets are those of the requirements.

| Requirement | Target | Default build 1-1 | Build 0-1 |
|---|---|---|---|
| Consecutive full-occupancy events with no lost word and no skipped event (`full_occupancy`) | 2,000 | 2,000 events of 288 stubs, 8,008 frames and 272,336 words compared with the model, none lost or skipped | the same |
| Latency from the first input header to the last output word (`latency`, `full_occupancy`) | constant, at most 320 cycles | 313 cycles for every event | 297 cycles for every event |
| Efficiency for tracks with 5 or more of 7 layers, 200 noise stubs, drawn over the whole phi and eta range (`efficiency`) | at least 95% | 98.4% (561 of 570, 9 lost, none duplicated) | 98.6% (562 of 570) |
| Primary-vertex bin within 2 bins of truth, 20-track vertex (`vertex`) | 95% of events | 97% (97 of 100) | 92% (92 of 100), missed |

Builds 1-0 and 0-0 give 313 and 297 cycles. Every output word of every
top-level test is also compared with the reference model in `dv/tb/model`.

`make lint` (Verilator `-Wall` and slang) is clean on the four builds, and
`make elab` (Yosys) finds no latch, combinational loop, undriven or multiply
driven net in them.

`make synth SYNTH_BUILD=1-1` maps the default build to the IHP SG13G2 cells
with Yosys and times it with OpenSTA at 80 MHz at the slow corner, before
placement (method and constraints in the Synthesis and timing section of
`doc/architecture.rst`). It gave a worst negative slack of -0.051 ns and a
total negative slack of -1.499 ns, in 4,066,528 cells with 574,229 flops and
41 SRAM macros. Every failing path ran from `PADDR` to `PRDATA` through the
read multiplexer of the register file. The register file now takes its read
select from the APB setup phase, but the full build has not been synthesized
again since that change, so these are the last measured figures. Build 0-0,
synthesized earlier from the same scripts, met timing with 0.207 ns to spare.

## Known issues

- Timing: the default build missed 80 MHz by 0.051 ns on the APB read path
  in its one full `make synth` run (105 minutes of Yosys). The fix is in the
  RTL and passes the back-end unit testbench, but it has not been timed at
  the top level. `make synth` times copy 0 of the eight sectors and of the
  eight intake FIFOs in full and the other copies as black boxes, and it
  stands in for the buffer trees of placement with a fanout model, so slacks
  under about 0.3 ns are not settled. Hold, the fast corner and placement are
  not checked.
- Without the estimator the vertex target is missed (`vertex@0-1`, 92%),
  because z0 then comes from the line through two stubs. It is listed in
  `dv/known_issues.list`.
- `dup_sweep` loses 2 of 312 boundary tracks with the estimator: both
  sectors that find the track reject the fit, because the peak lies a column
  away from the track and the residual cut around the first estimate leaves
  3 layers. This is the specified arithmetic, and a cut of 1536 or a first
  estimate fitted as a line would keep both. Without the estimator one event
  keeps the poorer of two same-sector duplicates (5 layers against 7),
  because the duplicate rule ranks by ownership and address, not by quality,
  and its q/pt lies one unit outside the test's match window. The test stays
  in the suite and is listed in `dv/known_issues.list`. `dup_sweep` has run
  on builds 1-1 and 0-0 only in this form.
- Two different tracks of one sector that share two stubs are now treated as
  duplicates, so one of them is dropped. The same holds across sectors.
- The duplicate tests only exercise the guard band where a track is kept. No
  test produces an ownership drop.
- `make ci` misses its aim of ten minutes by far. On an 8-core machine the
  run of the final commit took over an hour: each Yosys elaboration of a
  full build takes about 20 minutes and up to 13 GB, so the four run one
  after another, and the four top-level testbenches and the mutants run
  beside them.
- `make formal`, `make coverage` and `make pnr` do not exist yet. No
  functional coverage is collected.
- The unit testbench `dv/unit/vertex` and the top-level test `vertex` share a
  name, so `make test ONLY=vertex` runs both.
- The unit parameters do not yet shrink every shared record type, so formal
  runs at small sizes will need package-level size parameters.
