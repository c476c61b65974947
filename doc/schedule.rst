Decoder layer schedule
======================

The decoder processes the rows of the base graph as layers in a fixed order,
and reads and writes the columns of each row in a fixed order. These orders
are constant tables in the package ``ym_bg_pkg`` (rtl/ym_bg_pkg.sv), next to
the base graphs themselves. The generator (rtl/gen/gen_tables.py) takes the
base graphs of 3GPP TS 38.212, Tables 5.3.2-2 and 5.3.2-3, from py3gpp,
searches the layer order against a cycle-accurate model of the layer pipeline
(rtl/gen/sched_model.py), and writes the package together with a Python copy
of the same tables (rtl/gen/ym_tables.py) for the reference model.

The cycle figures below hold only for a pipeline that behaves as the model
does. If you build the layer pipeline differently, change the model first and
run the generator again.

Pipeline model
--------------

=====================  ========================================================
Item                   Behaviour
=====================  ========================================================
Issue                  One circulant per cycle, in the row's read order. The
                       column is read in its issue cycle.
Pending bit            One per kernel column. It is set when a layer issues the
                       read of the column and cleared when that layer writes
                       the column back.
Stall                  A read of a pending column waits. Bypass lets it issue
                       in the cycle of the write that clears the bit.
Extension column       Never pending and never written.
Write latency P        The first write of a layer comes P cycles after its last
                       read issue. The figures use P = 8, the largest value the
                       pipeline may have.
Write lanes            Two. A layer writes its kernel columns one per cycle, in
                       its write order, on the lane that becomes free first. If
                       both lanes are busy, the write phase starts later.
Layer slots            Three, for the old record and signs of a layer. A layer
                       holds a slot from its first read to its last write, and
                       its first read waits for a free slot.
=====================  ========================================================

For example, with P = 8 a layer whose last read issues in cycle t writes its
first column in cycle t + 8, and the next layer can read that column in cycle
t + 8 at the earliest. A write phase never waited for a lane in any case
below, so two lanes are enough.

Layer order
-----------

The four core rows come first. No core row that holds both punctured columns
(0 and 1) runs before a row that has updated one of them, so the order starts
with BG1 row 1, or with BG2 row 1 or 3. The extension rows follow in the order
that the search found. The first extension row is always row 4, so the
high-rate case (core rows and row 4) uses the same orders.

======  ======================================================================
Graph   Rows in layer order
======  ======================================================================
BG1     1 2 0 3, 4 8 19 6 5 9 10 14 16 22 23 42 35 40 39 38 37 26 31 17 45 12
        13 29 44 27 36 33 30 25 28 41 32 43 24 18 20 7 21 34 11 15
BG2     3 1 0 2, 4 26 15 28 27 7 29 16 25 24 23 20 11 17 13 33 14 30 19 6 22 5
        40 10 21 35 36 31 32 12 18 38 34 9 39 41 8 37
======  ======================================================================

Inactive extension rows are dropped from the order, and the remaining rows
keep their relative order.

Each row has one read order and one write order, used whatever rows are
active. The extension column is read first. A column that the nearest
preceding layer still holds pending is read last, in that layer's write
order. A row writes first the columns that the nearest following layer reads.
"Nearest" is taken over three sequences: every row active, the core rows with
row 4, and the core rows alone.

Cycles per iteration
--------------------

A cycle count per iteration is the distance between the first issues of two
back-to-back iterations. "Single" is the length of one iteration from its first
read to its last write on an empty pipeline, so it includes the drain.

==============================  ===========  ======  ======  ======  ======  ========
Case                            Circulants   P = 5   P = 6   P = 7   P = 8   Single,
                                                                             P = 8
==============================  ===========  ======  ======  ======  ======  ========
BG1, every row active           316          326     327     336     350     363
BG1, every row, 4 layer slots   316          322     324     330     339     352
BG1, core rows and row 4        79           82      83      84      86      103
BG1, core rows alone            76           76      76      76      78      103
BG2, every row active           197          204     215     230     247     256
BG2, core rows alone            36           37      41      45      49      61
==============================  ===========  ======  ======  ======  ======  ========

The requirement for BG1 with every extension row active is 1.1 times 316 plus
8, that is 355.6 cycles, and the generator fails when the order misses it at
P = 8. The high-rate case is checked against 79 plus 12 cycles. BG2 has no
stated target, and it misses the same formula (224.7 cycles) for P of 7 and
above, because its rows are short and share many columns.

Dual issue
----------

The package function ``dual_pairs(bg2)`` returns a bit per layer position
that is set when the extension layer at that position and the next one share
no column, with pairs taken greedily along the layer order for the case of
every row active. ``rows_disjoint`` and ``disjoint_rows`` give the same test
for any two rows. All three are constant functions evaluated at elaboration.

With ``DUAL_ISSUE`` = 1, ym_sched_layer_rom, the layer table module of
ym_sched, builds the test of ``disjoint_rows`` from
one column map per row of ``ROW_COL`` at elaboration, because evaluating the
function for every pair of rows made lint run for many minutes. At each layer
boundary it pairs the next two active extension rows when they share no
column, so inactive rows are dropped before pairing, and core rows and
pre-iterations never pair. An assertion checks every issued pair with
``rows_disjoint``.

The second row of a pair issues one cycle behind the first, on a second issue
slot with its own hazard check, read stage, shift network, v2c stage and
accumulators. The lag keeps the two rows from starting, ending or reading
their extension columns in the same cycle, so the channel buffer's single
extension port, the record store and the layer queue stay single. When the
first row has exactly one circulant more than the second, the two are
swapped so that they do not end in the same cycle, and a pair takes
max(deg A, deg B + 1) cycles. The sign store is banked by write lane and by
issue slot (four 1R1W banks), and four layer slots are in flight instead of
three. Because paired rows share no column, results equal those of the
sequential layer order.

With every BG1 row active the decoder takes 309 cycles per iteration with
dual issue and 334 with single issue (``unit-ym_dec_dual`` and
``unit-ym_dec``). The layer order was searched for single issue, and stalls
rise from about 18 to about 52 cycles per iteration under dual issue, so a
search that models the second slot should gain more.

Iteration bound
---------------

The iteration budget charges each block T_iter, a bound on the cycles of one
full iteration that is formed from three stall tables of the package, as the
interface specification describes under Iteration budget. The generator fits
the tables to a second model in rtl/gen/sched_model.py, which follows the
decoder core cycle for cycle rather than the pipeline model above.

=====================  ========================================================
Item                   Behaviour of the core model
=====================  ========================================================
Write lane             Taken in the cycle after the layer's last read at the
                       earliest, by the layers in the order their reads ended.
                       The first write comes 6 cycles after that, which is a
                       write latency of 7.
Layer slots            Three with single issue and four with dual issue. Any
                       free slot can be taken.
Layer queue            A new layer also waits while the termination unit's
                       layer queue holds 7 entries.
Dual issue             Pairs are formed as ym_sched forms them, and the second
                       row of a pair issues one cycle behind the first.
=====================  ========================================================

The model matches the core issue for issue. It gives the 334 and 309 cycles
per iteration of the unit tests and 84 cycles in the high-rate case with
either schedule.

Because the pipeline state between two issue groups depends only on the
layers still in flight, the generator can list every state that any sequence
of groups reaches, over every pruning of the extension rows and every block
that may come before, with both graphs in one state graph. The single-issue
graph has 5978 states and the dual-issue graph 71260. An iteration is a path
from the issue of position 0 to the first issue of the next iteration. The
tables are chosen per schedule and graph by an integer program that keeps
every such path within T_iter and minimizes the largest ratio of T_iter to the
measured cycles in two cases, every row active and the core rows with row 4.
Paths that exceed the current tables are added as constraints until none is
left.

A budget decision only ever starts an iteration that follows a full iteration
of the same block, so the paths start from every state in which an iteration
ended at the same layer position. The tables are not fitted to the first full
iteration of a block, which follows another block or a pre-iteration. That
iteration can take up to 8 cycles more than T_iter in BG1 and 15 cycles more
in BG2 with single issue, and 10 and 15 cycles more with dual issue. Waits
outside the core, such as a side that is still loading, are not part of the
model.

===================  ======  ======  ========  =====
Case                 Issue   T_iter  Measured  Ratio
===================  ======  ======  ========  =====
BG1, every row       single  335     334       1.003
BG1, core rows, 4    single  84      84        1.000
BG1, every row       dual    325     309       1.052
BG1, core rows, 4    dual    88      84        1.048
BG2, every row       single  234     230       1.017
BG2, core rows, 4    single  53      52        1.019
BG2, every row       dual    225     219       1.027
BG2, core rows, 4    dual    53      52        1.019
===================  ======  ======  ========  =====

The generator fails when an iteration exceeds T_iter in either schedule or
graph, or when T_iter lies outside 1.0 to 1.1 times the measured cycles in
one of the two BG1 cases. BG2 has no stated target.

Soft-output blocks
------------------

A block with soft_en exports the decoder state after its last iteration, so it
never runs a speculative iteration. With early termination, ym_sched holds the
generator at the first circulant of every later iteration (or pre-iteration)
until ym_term has given the verdict of the previous one. A passing verdict
ends the block at that point, as a pass during a side-load hold does. Blocks
without soft_en keep speculating and run exactly as before.

The wait runs from the last write of the iteration's last layer through the
CRC of the snapshot to the refill of the three table stages. It is longest when
the iteration ends on a core row, because that row writes 19 columns. T_iter
of a soft_en block with early termination therefore includes T_SOFT_WAIT
(51 cycles), and its deadline comparison uses T_TAIL_SOFT, which adds the
longest drain to T_TAIL. Both constants are in the package. The generator
bounds the wait over every reachable state of its cycle model, as it bounds
T_iter, and its check fails when the bound exceeds T_SOFT_WAIT: 51 cycles
for BG1 with single issue, 47 with dual issue and 27 for BG2.

=====================================  ======  =========  ==============
Case (soft_en, early termination)      Issue   T_iter     Measured
=====================================  ======  =========  ==============
BG1, every row                         single  386        377
BG1, every row                         dual    376        352
BG1, core rows alone                   single  132        132
BG1, core rows alone                   dual    136        132
=====================================  ======  =========  ==============

The measured wait from an iteration's last circulant to the next one's first
is at most 57 cycles, against at most 10 for plain blocks.

When a soft_en block ends, ym_sched hands it to the drain (ym_drain) instead of
releasing its side, and starts no other block until the drain is done. The
drain raises o_soft_req once every APP, record and sign write of the block has
landed and the side holds all of its columns. After the grant it passes one
column per cycle through an eight-stage pipeline:

=====  ==================================================================
Stage  Step
=====  ==================================================================
0      The next column: kernel columns from 2 on, then the extension
       column of each active extension row in ascending row order
1      Extension shift of the row from the base-graph table
2      Record read of the extension row, and the first half of the
       reduction modulo Zc
3      Second half of the reduction
4      Read of the kernel column from the APP array towards shift 0, or
       the extension c2v rebuilt from the record and its stored sign,
       with the inverse rotation
5, 6   Read shift network, and the channel-buffer read of the column
7      Exported value into the output register
=====  ==================================================================

The record store keeps, beside min1, min2 and the index, the sign of each
extension column's c2v, so the drain needs no sign-store read. An extension
row that has no record of the block (the block passed in a pre-iteration)
exports a c2v of 0.

The last column leaves the core at most the number of drained columns plus
T_DRAIN_FIXED (9) cycles after the grant. The scheduler may start the next
block when the drain's last column is in stage 2, so the next block's first
circulant issues after the drain's last channel read, 8 cycles after the
grant plus the drained columns in the unit tests. The side is released after
that read.

==============  ===============  ========================  =====
Zc              Drained columns  Grant to last column      Bound
==============  ===============  ========================  =====
384             66               75                        75
208             44               53                        53
2               50               59                        59
==============  ===============  ========================  =====

Package tables
--------------

Graph index 0 is BG1 and 1 is BG2. Unused slots and rows hold 0.

=====================  =========================  ================================================
Table                  Index                      Content
=====================  =========================  ================================================
LIFT_ZC, LIFT_ILS,     [lifting size]             The 51 lifting sizes in ascending order, with the
LIFT_EXP                                          set index and the exponent of Zc = a 2^j
ROW_DEG                [graph][row]               Circulants in the row
ROW_KERNEL_DEG         [graph][row]               Kernel circulants, which is also the number of
                                                  writes
ROW_COL                [graph][row][slot]         Column, kernel columns ascending and the
                                                  extension column last
ROW_SHIFT              [graph][set][row][slot]    V of the circulant, before reduction modulo Zc
LAYER_ROW              [graph][position]          Row at a layer position
READ_SLOT              [graph][row][k]            Slot of the k-th read
WRITE_SLOT             [graph][row][k]            Slot of the k-th write
READ_COL               [graph][row][k]            Column of the k-th read, which is ROW_COL at
                                                  its slot
READ_SHIFT             [graph][set][row][k]       V of the k-th read, which is ROW_SHIFT at its
                                                  slot
ITER_STALL_WRAP,       [schedule][graph][row]     Stall counts of T_iter. Schedule 0 is single
ITER_STALL_NEAR,                                  issue and 1 is dual issue.
ITER_STALL_FAR
=====================  =========================  ================================================

Regenerating
------------

Run ``python3 rtl/gen/gen_tables.py`` to search again and rewrite both table
files, which takes about 4 minutes. The search and the fit are deterministic,
so they give the same result every time. ``--emit`` fits the stall tables again
and rewrites the files from the committed layer order without a search, in
about 2 minutes, and ``--check`` only checks the committed files, in about 70
seconds. Each run parses the package back, compares every entry of both graphs
for all eight sets with py3gpp, runs the schedule model, and checks the
iteration bound against every state of the core model. Building the two state
graphs takes most of the time of a check. ``python3 -m pytest rtl/gen`` runs
the same checks.
