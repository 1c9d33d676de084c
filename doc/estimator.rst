Track estimator
===============

In the default build, four track estimators (``bht_estimator``) turn the
associated candidates into fitted tracks. Pipe q serves sectors 2q and 2q + 1,
reads one candidate per cycle from the two candidate-stub buffers and hands
one track slot per cycle to the merger, with no stall. Each pipe computes the
arithmetic of the Track estimator section of the interface specification bit
for bit. It takes a first estimate along lines through single-stub layers,
keeps the best stub of every layer within the residual cut, fits a line in
r-phi and in r-z with pattern-indexed reciprocal tables, and grades the track
from its layer count and chi2.

The first estimate follows the candidate's slope because the residuals of a
track are not flat when its peak lies a column off the track. They then follow
a line in r, and a flat estimate (the mean of the single-stub layers) can put
the outer layers beyond the residual cut. A noise stub alone in the innermost
or the outermost single-stub layer would become an end of that line and tilt
it away from the track. With three or more single-stub layers the pipe
therefore tries three lines, line A through the innermost and the outermost
single-stub layer and lines B and C that each leave out one of them. One noise
stub at an end moves A and one of B and C, and the third line still runs
through the track. The pipe keeps the selection of the line with the smallest
sum of clipped distances ``min(|y - m_l|, residual_cut + 1)``. A dropped layer
costs the same on every line, so a line through a noise stub that keeps the
noise stub but drops a true layer still pays for the distances of the true
stubs it passes at an angle. Counting the layers left would let such a line tie
with the track and win the tie.

The estimator has the ports of the track line (``bht_track_line``, see Stub
association and track line) and replaces it when ``EstimatorEnable`` is 1. Like
the track line, it reads each candidate one cycle after its step, because its
read address leaves from a register. T is the track start ``T0 + OfsTrack``.

.. list-table::
   :header-rows: 1

   * - Module
     - Stages
     - Contents
   * - ``bht_estimator``
     -
     - instances and wiring, and the output slot
   * - ``bht_estimator_control``
     - 0 to 23
     - read sequencer, configuration per parity, control pipeline, and the
       bin, pattern, residuals and stub identities carried to their users
   * - ``bht_estimator_select``
     - 1 to 6
     - instances of the line ends, the three lines and the choice of line
   * - ``bht_estimator_ends``
     - 1 to 4
     - side select, single-stub layers and line ends, ``y - y_i`` of every
       stub, and the stubs carried to stage 4
   * - ``bht_estimator_line``
     - 2 to 5
     - one line: ``y_o - y_i``, gains and offsets, distances, best stub per
       layer, residual cut and clipped distances
   * - ``bht_estimator_choice``
     - 5 and 6
     - differences of the cost sums, choice of line and the stubs it keeps
   * - ``bht_estimator_regress``
     - 7 to 16
     - instances of the numerator part and the solve part
   * - ``bht_estimator_numerator``
     - 7 to 13
     - pattern tables, sums, numerator products and numerators
   * - ``bht_estimator_solve``
     - 14 to 16
     - products of the numerators with DR[F] and their shifts
   * - ``bht_estimator_mul``
     -
     - multiplier split into 16-bit slices over three stages
   * - ``bht_estimator_grade``
     - 17 to 23
     - saturation, slope terms, q/pt, phi0, fit residuals, chi2 and quality

Every module except the three wrappers and the multiplier is laid out as a
part of its own (see the Layout section of the architecture document). Every
signal between two parts leaves a flop, apart from the configuration fields,
which the control part selects by parity. The valid bits of the control
pipeline enable the data registers of every other part. The ends part
registers the line ends and their residuals in stage 1, and each line
registers its own span and end layers in stage 2, so that its gain lookup and
product start from its own flops. Lines A and C share the inner end and lines
A and B the outer end, so the layer numbers of these two ends are held twice.
Synthesis merges the copies again where the pipe is mapped as a whole. The
regression is cut at the numerators of stage 13, so the solve part reads the
four numerators and ``DR[F]`` (159 bits) from flops of the numerator part.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``sched_track_i``
     - in
     - start pulse at T and the event's index
   * - ``sched_track_cfg_i``
     - in
     - configuration. ``min_layers``, ``residual_cut``, ``chi2_cut``,
       ``qpt_gain`` and ``phi_origin`` are sampled at T.
   * - ``line_sector_rd_parity_o``, ``line_sector_rd_cand_o``
     - out
     - buffer read addresses of sectors 2q and 2q + 1
   * - ``sector_line_rd_data_i``
     - in
     - candidates, the cycle after the address
   * - ``line_merge_track_o``
     - out
     - one track slot per cycle
   * - ``line_reg_reject_o``
     - out
     - one pulse per fit reject

The module parameters are ``PipeIndex`` and ``Cands`` (candidates per sector,
16).

Schedule
--------

Candidate i of sector 2q + j is read at T + 2i + j + 1 and its slot leaves at
T + ``LatEstimator`` + 2i + j, with ``LatEstimator`` = 25, for i = 0 to 15
and j = 0, 1. Both sectors are given the same candidate number in every cycle,
and only the sector whose turn it is uses the data. Every slot carries the
sector and the candidate number. ``track.valid`` is set for a valid candidate
that passes both fit-reject tests, and ``line_reg_reject_o`` is asserted in
the slot of a valid candidate that fails one of them. A candidate whose bin
is not valid gives neither. Both are 0 outside the 32 slots.

The last candidate of an event is graded at T + 55, after the next
event has started at T + 36. The fields sampled at T are therefore held in two
copies, selected by the event parity, and every candidate carries its parity
down the pipeline. The next event of the same parity starts at T + 72.

Pipeline
--------

The read address comes from a register that is written in the cycle of the
read sequencer's step. Stage k is the register written k + 1 cycles after the
read address, and its row names the logic in front of it. The read data is
present while stage 0 holds the slot, and stage 23 drives the outputs.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - side select, single-stub layers U, the layers i1, i2, o1 and o2, their
       residuals and the flag n_U >= 3
   * - 2
     - ``y_o - y_i`` of each line
   * - 3
     - gains ``G[i][o][l]`` of the seven layers looked up for each line,
       offsets ``e_l = ((y_o - y_i) * G[i][o][l]) >>> 20``, and ``y - y_i1``
       and ``y - y_i2`` of every stub
   * - 4
     - distance ``|y - m_l| = |(y - y_i) - e_l|`` of every stub to each line,
       saturated at 4096
   * - 5
     - per line, the best stub per layer (slot 0 on a tie), the residual cut
       and the clipped distance ``min(|y - m_l|, residual_cut + 1)`` of every
       layer
   * - 6
     - the differences B - A, C - A and C - B of the sums of the clipped
       distances, then the line used and its pattern F. The residual, z and
       stub identity of a layer outside F are set to 0.
   * - 7
     - n and the first fit-reject test, ``S1[F]``, ``S2[F]`` and ``DR[F]``
       looked up, products ``R y`` and ``R z`` per layer
   * - 8
     - sums over layers 0 to 3 and 4 to 6
   * - 9
     - Sy, Sry, Sz and Srz
   * - 10 to 12
     - products ``S2 Sy``, ``S1 Sry``, ``n Sry``, ``S1 Sy`` and the same four
       in z
   * - 13
     - numerators ``S2 Sy - S1 Sry``, ``n Sry - S1 Sy``, ``S2 Sz - S1 Srz``
       and ``n Srz - S1 Sz``
   * - 14 to 16
     - products with ``DR[F]`` and their shifts, giving a, b and the
       unsaturated z0 and tanl
   * - 17
     - z0 and tanl saturated, ``(b R) >>> 10`` per layer, ``b * qpt_gain``,
       bin centre of q/pt and phi0
   * - 18
     - fit residual ``y - a - ((b R) >>> 10)`` per layer, q/pt sum, phi0
   * - 19
     - residual magnitude, clamped and masked by F, q/pt saturated
   * - 20
     - squares
   * - 21
     - sums of the squares over layers 0 to 3 and 4 to 6
   * - 22
     - chi2
   * - 23
     - chi2 cut, quality, output

Every multiply is at most 17 by 17 bits, apart from the products with the
constant radii and the offsets of stage 3, and no stage holds more than one
multiply or one wide add. The 21 offsets are 13 by 22 bits, which takes fewer
partial products than a 17 by 17 multiply.
The last stage of a product with three slices of a adds three rows, which is
the deepest adder of the pipeline. The multiplier module takes a signed
operand a and an unsigned operand b, cuts both into 16-bit slices (only the
top slice of a is signed, up to 17 bits), registers the partial products, adds
each row of slices, and adds the rows with the final shift. Its stage 3
register holds only the shifted result, truncated to a width that the bounds
below guarantee.

The side select of stage 1 steers every bit of the read data, about 520
multiplexer inputs. It is therefore held in one flop per layer in the ends
part, each steering the 72 bits of its layer's two stubs. The side bit of the
control pipeline selects only the bin. The copies carry the ``keep``
attribute, because synthesis would otherwise merge them back into one flop.
Before placement abc buffers a net of that fanout as a long chain of small
buffers, which would take most of the period.

The first estimate and the selection take six stages. ``s (R_l - R_i)`` equals
``(y_o - y_i) G[i][o][l]`` with the constant ``G[i][o][l] = RECIP[i][o] (R_l -
R_i)``, so each layer's offset is one product, and ``|y - m_l|`` is taken as
``|(y - y_i) - e_l|``, one subtraction. Lines A and C share i1, so the
differences ``y - y_i`` are formed for i1 and i2 only, in stage 3 beside the
offsets. With one single-stub layer, i1 equals o1 and ``G`` is 0. With none,
i1 and o1 are layer 0, whose masked residual is 0. Both cases therefore need
no special logic. Lines B and C are always formed, and the flag n_U >= 3 keeps
them from being used, so that with two single-stub layers, where they would be
flat lines through one stub, line A is used.

Every radius difference is a multiple of 40, so every ``G`` is a multiple of
8. The table holds ``G / 8`` and the product is shifted right by 17 instead of
20, which gives the same offsets from a 22-bit gain. The gains are looked up
in front of the multipliers from the registered layer numbers of the ends,
which adds a few gate delays to stage 3 and saves the register of the 21
gains. Radii whose gains are not multiples of 8 within 22 bits stop the
elaboration with an error.

A layer is kept when either of its stubs lies within the cut, which is the
same as the nearer one doing so, and that test runs beside the comparison of
the two distances. The distances are saturated at 4096. The cut is at most
4095, so a saturated distance is never kept, and it still loses to a distance
within the cut, which is the only comparison whose outcome is used.

The line is chosen by the signs of the three differences between the cost
sums, with B used when B - A is negative and C - B is not, and C used when both
C - A and C - B are negative. Each difference is one sum of the 14 clipped
distances of two lines, seven added and seven subtracted, which is one
carry-save tree and one carry-propagate adder, as in a multiply. Forming the
three sums first and comparing them afterwards would put two carry-propagate
adders in one stage. A layer without stubs is given the cost
``residual_cut + 1`` on every line instead of 0, because that leaves every
difference unchanged and needs no gating.

The pipeline fills ``LatEstimator`` with no delay stage. A ``LatEstimator``
other than 25 stops the elaboration with an error.

Tables
------

The tables are constants computed by SystemVerilog constant functions from
``bht_pkg::LayerRadius`` and, for ``G``, from ``bht_pkg::LayerPairRecip``
(``RECIP`` of the interface specification). Rounding is half up.

.. list-table::
   :header-rows: 1

   * - Table
     - Index
     - Contents
     - Range
     - Width
   * - ``G / 8``
     - i, o and l
     - ``RECIP[i][o] (R_l - R_i) / 8`` for i < o, 0 otherwise
     - -509,775 to 1,153,460
     - 22, signed
   * - ``S1``
     - F
     - sum of R over F
     - 0 to 8360
     - 14, unsigned
   * - ``S2``
     - F
     - sum of R^2 over F
     - 0 to 12,459,200
     - 24, unsigned
   * - ``DR``
     - F
     - ``round(2^40 / (n S2 - S1^2))``, 0 for n < 2
     - 63,465 (all seven layers) to 27,487,791 (layers 0 and 1)
     - 25, unsigned

Widths
------

Every intermediate is exact. Its range below is the largest over all 128
patterns with residuals from -2048 to 2047 and z from -8192 to 8191. Where a
value is a linear form in y or z, the range is the exact extreme of that form
over the input box, found per pattern. A range given as "within" is a bound
from the ranges of the operands, not an extreme. The ranges of the first
estimate are taken over every pair i < o, so they hold for all three lines.
Products are formed at their full width and only the final results are
truncated, to widths that hold their ranges.

.. list-table::
   :header-rows: 1

   * - Value
     - Range
     - Width (signed)
   * - ``y_o - y_i``, ``y - y_i``
     - -4095 to 4095
     - 13
   * - ``(y_o - y_i) G[i][o][l] / 8``
     - within -4,723,418,700 to 4,723,418,700
     - 35
   * - ``e_l``
     - -36,037 to 36,036
     - 17
   * - m_l
     - -33,990 to 33,988
     - not formed
   * - ``y - m_l``
     - -36,036 to 36,037
     - 17
   * - ``|y - m_l|`` before saturation
     - 0 to 36,037
     - 16, unsigned
   * - ``min(|y - m_l|, 4096)``
     - 0 to 4096
     - 13, unsigned
   * - ``min(|y - m_l|, residual_cut + 1)``
     - 0 to 4096
     - 13, unsigned
   * - difference of two cost sums
     - -28,672 to 28,672
     - 16
   * - Sy, Sz
     - -14,336 to 14,329, -57,344 to 57,337
     - 15, 17
   * - Sry, Srz
     - -17,121,280 to 17,112,920, -68,485,120 to 68,476,760
     - 26, 28
   * - ``S2 Sy``, ``S1 Sry``
     - within -1.79e11 to 1.79e11
     - 39
   * - ``S2 Sy - S1 Sry``
     - -69,007,774,400 to 68,990,449,600
     - 38
   * - ``n Sry``, ``S1 Sy``
     - within -1.2e8 to 1.2e8
     - 28
   * - ``n Sry - S1 Sy``
     - -52,088,400 to 52,088,400
     - 27
   * - ``S2 Sz``, ``S1 Srz``
     - within -7.15e11 to 7.15e11
     - 41
   * - ``S2 Sz - S1 Srz``
     - -276,055,659,200 to 276,038,334,400
     - 40
   * - ``n Srz``, ``S1 Sz``
     - within -4.8e8 to 4.8e8
     - 30
   * - ``n Srz - S1 Sz``
     - -208,391,760 to 208,391,760
     - 29
   * - a
     - -22,523 to 22,521
     - 16
   * - b
     - -20,967 to 20,966
     - 16
   * - z0 before saturation
     - -90,107 to 90,105
     - 18
   * - tanl before saturation
     - -41,941 to 41,940
     - 17
   * - ``(b R) >>> 10``
     - -44,228 to 44,225
     - 17
   * - ``(b * qpt_gain) >>> 19``
     - -2621 to 2620
     - 13
   * - fit residual
     - within -68,799 to 68,799
     - 18
   * - phi0
     - -5376 to 21,758
     - 16

The widest product with ``DR[F]`` is ``(S2 Sz - S1 Srz) DR[F]``, which needs
58 bits. The multiplier forms it from three slices of the numerator and two of
``DR[F]``.

A fit residual of magnitude 1024 or more gives a square of at least 2^20 and
saturates chi2 at 4095 on its own. The magnitude is therefore clamped to 1024
before squaring, so the squares are 11 by 11 bits and their sum fits 23 bits.
The result equals ``min(4095, sum >> 8)`` for every input. phi0 uses
``(2048 + a) >>> 4 = 128 + (a >>> 4)``, and the constant 128 is folded into the
bin centre.

Reset and flush
---------------

The read sequencer (``bht_event_seq``), the read address register, the copies
of the side select and the control pipeline (slot valid, parity, side,
candidate number, fit and reject flags) are reset by ``rst_ni`` and cleared by
``flush_i``, so no track or reject leaves for a candidate read before either.
Data registers have no reset. Each is written only when its stage holds a
slot, and it holds its value otherwise. ``track.valid``, ``sector``, ``cand``
and ``line_reg_reject_o`` come from the control pipeline, so they are known
from reset on.

Timing
------

The estimator is synthesized and timed on its own by ``make synth`` (see the
Synthesis and timing section of the architecture document). Stage 17, the
product ``b * qpt_gain`` behind the ``qpt_gain`` select, the offsets of stage
3 and the partial products of stages 10 and 14 are the deepest stages by
design. Hold timing and the fast corner are not checked.

.. list-table:: One pipe at the slow corner, ``make synth-unit UNIT=bht_estimator``
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Area (um2)
   * - ``bht_estimator``
     - 106,706
     - 10,917
     - 1,568,192
   * - ``bht_estimator_control``
     - 5,453
     - 2,635
     - 177,394
   * - ``bht_estimator_select``
     - 54,048
     - 4,593
     - 745,837
   * - ``bht_estimator_regress``
     - 36,465
     - 2,724
     - 493,848
   * - ``bht_estimator_grade``
     - 10,740
     - 965
     - 151,113

The three lines of the first estimate triple the offset products of stage 3
and the distances of stage 4, which makes the selection the largest module of
the pipe. The worst setup slack is 2.401 ns, from the read address register
to the read address outputs, and 3.695 ns between registers. Every output
that is not a constant leaves from a register.

Each part is also mapped and timed alone, as the layout flow reads it, with
its ports at the 3.0 ns boundary between units. A part alone keeps every
output that its neighbours might leave unused, so its figures differ from
those inside the pipe. In a line alone, synthesis moves the register of the
two end layers behind the gain table and keeps the 53 gain bits that are not
constant in flops. Inside the pipe the selection has the 4,586 flops of the
single module before the split and the seven side flops.

The regression alone had 39,573 cells and 2,822 flops before its split, and
its two parts have 39,660 cells and the same flops. The solve part forms its
partial products straight from its inputs, so its worst path runs from an
input, which arrives 3.0 ns after the clock edge, through the first stage of a
multiplier.

.. list-table:: Parts alone at the slow corner, ``make synth-unit UNIT=<module>``
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Port bits
     - Worst setup slack (ns)
   * - ``bht_estimator_control``
     - 5,455
     - 2,635
     - 932
     - 1.764, configuration fields to the back end
   * - ``bht_estimator_ends``
     - 8,829
     - 2,475
     - 1,959
     - 2.399, register to output
   * - ``bht_estimator_line``
     - 13,431
     - 478
     - 348
     - 2.447, register to output
   * - ``bht_estimator_choice``
     - 4,680
     - 743
     - 1,075
     - 2.018, input to register
   * - ``bht_estimator_numerator``
     - 21,709
     - 2,026
     - 356
     - 2.447, register to output
   * - ``bht_estimator_solve``
     - 17,951
     - 796
     - 230
     - 1.099, input to register
   * - ``bht_estimator_grade``
     - 10,773
     - 965
     - 295
     - 2.425, register to output

Before the split, the layout flow's synthesis step, run for ``bht_estimator``
at the reduced size, took the pair gain table as 14 ROMs of 8 x 154 bits and
the pattern tables of the regression as ROMs of at most 128 x 25 bits. All of
them are under the flow's limit of 4,096 bits per memory, and all are
constant tables that are mapped to gates. The step gave 279,058 cells,
131,557 of them ``sg13g2_buf_1``, and 10,406 flops. The parts have not been
through the flow. Before the cost stage and the trims below, the pipe had
104,955 cells and 11,060 flops, and the selection 51,572 cells and 4,628
flops.

The cost stage adds 842 flops, counted from the RTL: the stubs, the nearer-stub
and keep flags and the 21 clipped distances of stage 5, and one more stage of
the control pipeline and the bin. Three trims of the selection, none of which
changes a result, take out 979 flops.

.. list-table::
   :header-rows: 1

   * - Trim
     - Flops
   * - ``y - y_i1`` and ``y - y_i2`` formed in stage 3 from the two residuals
       instead of in stage 2 and then carried
     - -340
   * - gains looked up in front of the multipliers from the layer numbers,
       and stored as ``G / 8``
     - -513
   * - distances saturated at 4096, 13 bits instead of 16
     - -126

Verification
------------

The bound checker ``bht_estimator_chk`` asserts that the reads follow the
schedule, that a track or a reject appears only in the slot of its candidate
at ``LatEstimator`` with the right sector and candidate number, that a track
and a reject never come together, that the control outputs are never unknown
after reset, and that a track has at least two layers and ``min_layers``
layers, a quality from its layer count less two up to its layer count, and no
stub identity outside its mask.

The unit testbench (``dv/unit/estimator``) makes the first estimate and the
selection with its own implementation of steps 1 and 2, and takes the fit of
the chosen stubs from the reference model, which is given only those stubs and
a zero first estimate, so that it keeps all of them. It compares every slot,
including the stub identities, with the result. Its directed cases include
stubs on a sloped line (a peak a column off the track) where a flat estimate
would drop a layer, zero to seven single-stub layers, estimates below the
innermost and above the outermost single-stub layer, ties in layers on both
sides of them, a noise stub alone in layer 0 and alone in layer 6 where line A
would leave too few layers, the same where line A keeps as many layers as the
line through the track (the worked case of the design review, its mirror in
layer 6, and random tracks and cuts), two single-stub layers where a flat line
through either stub would keep more layers than line A, three and four
single-stub layers, and equal cost sums of the lines (A, B and C; A and B; A
and C; B and C) that keep different stubs.

The split of the estimator into its parts was checked against the estimator
before the split by a sequential equivalence proof of the whole pipe at full
size (pipe 0), with the registers of both versions paired by name and ABC's
``dprove`` proving every output and paired register equal from an all-zero
start, in 144 s. The proof is not part of any make target and was not repeated
after the split landed, whose RTL it covers unchanged.

The later split of the regression into the numerator and solve parts was
checked against the regression module before it, alone and at full size, in
two ways. Yosys flattened both versions, took the instance names of the parts
off the register and wire names, paired the two by name (``equiv_make``) and
proved all 8,019 paired bits with ``equiv_simple``, among them every output
bit and every register bit, each from the paired bits one cycle earlier, so
``equiv_induct`` had none left (10 s). ABC's ``dprove`` proved the miter of
the two versions (6,106 latches) from an all-zero start, with no pairing
given, in 18 s. Both proofs were run by hand outside make.
