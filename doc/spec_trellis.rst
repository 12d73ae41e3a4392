.. spec_trellis.rst : trellis, scan orders and rate model

Trellis and Rate Model
======================

Every job that is not all zero is quantized by a trellis search over its
coefficients in processing order. Each stage of the trellis is one coefficient.
The nodes of a stage are the coded states (four for DQ, one for the scalar
methods) and the uncoded state, and each node keeps one survivor path, its cost
J' and the template of levels that the path has decided. The edges into a stage
carry the candidate levels of the coefficient, and their costs add the
candidate's distortion D' and the estimated rate of coding it. At the end of
the block the cheapest node is traced back, and its levels are the result of
the decision.

The rate model below steers the decisions and is also the model that the
accountant evaluates exactly on the final levels to report R. It follows the
regular residual coding of VVC, with the departures listed in section
`Departures from the Standard`_.

Scan Orders
-----------

Positions inside a 4x4 CG are scanned along up-right diagonals. Scan index
``n`` (0 to 15) maps to the CG position (x, y) given below.

.. list-table:: Diagonal scan inside a CG
   :header-rows: 1

   * - n
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - (x, y)
     - (0,0)
     - (0,1)
     - (1,0)
     - (0,2)
     - (1,1)
     - (2,0)
     - (0,3)
     - (1,2)
     - (2,1)
     - (3,0)
     - (1,3)
     - (2,2)
     - (3,1)
     - (2,3)
     - (3,2)
     - (3,3)

The CGs of the coded region (``cgs_w`` by ``cgs_h`` CGs) are scanned by the
same rule: diagonals d = cx + cy in ascending order, and inside a diagonal cy
from high to low, skipping CGs outside the region. The CG scan index of a CG is
its rank in this order. The global scan position of a coefficient is 16 times
its CG scan index plus its scan index inside the CG. The block position of CG
position (x, y) of CG (cx, cy) is (4cx + x, 4cy + y).

Processing order is decoding order: from scan index 15 of the last possible CG
down to global position 0. CGs above the last possible CG are not processed.
Transform-skip jobs are processed forward over the whole coded region, from
global position 0 to global position 16N - 1, where N is the number of CGs of
the region. The last possible CG plays no part in their processing.

Nodes and Edges
---------------

Nodes
~~~~~

The coded states are 0 to 3 for DQ and state 0 alone for the scalar methods
(DZ, RDOQ, SDH and every transform-skip job). A node labels the state that
quantizes the next coefficient. The uncoded state U stands for a path on which
no coefficient has been coded yet. A node is either reachable, with a cost J',
or unreachable. Before the first stage, U is reachable with J' = 0 and every
coded state is unreachable. A transform-skip job has no uncoded state, and
state 0 starts reachable with J' = 0.

Candidates
~~~~~~~~~~

The candidate generator gives every coefficient a record with the magnitudes
``cand[q][p].level`` and distortions ``cand[q][p].cost`` for quantizer q and
level parity p (entries with ``valid`` low are absent), and the distortion of
the zero level ``dist_zero``. The candidate magnitudes of a coded state are:

* DQ: state 0 or 1 uses quantizer 0 and state 2 or 3 uses quantizer 1. The
  candidates are the valid nonzero entries ``cand[q][0]`` and ``cand[q][1]``
  of its quantizer, and zero.
* RDOQ and SDH: the valid nonzero entries of ``cand[0][*]`` (the rounded
  level L and L-1), and zero.
* DZ: the single forced magnitude, which is the valid entry of ``cand[0][*]``,
  or zero when neither entry is valid.

Zero is a candidate only when the record's ``zero_ok`` is set, which the
candidate generator clears for a DZ coefficient with a nonzero level.

Two candidates with the same magnitude are one candidate. The sign of a
nonzero level is the sign of the coefficient's exact value. It is negative
when the coefficient c is below 0, or when c is 0 and its remainder rho is
below 0, and positive otherwise. For an ordinary job this is the sign of c,
and for a joint job the sign of x (section Exact Joint Value), which can be
nonzero where c' is 0. The sign enters the transform-skip templates and
sign contexts by the same rule. The distortion D'(a) of a
nonzero candidate a is the cost of its entry, and D'(0) is ``dist_zero``.

Edges
~~~~~

The edges into stage k (the coefficient at global position k in processing
order) are the following.

.. list-table:: Edges of one stage
   :header-rows: 1
   :widths: 22 78

   * - Edge
     - Condition and destination
   * - U to U
     - When ``zero_ok`` is set. Level 0.
   * - U to coded
     - For each nonzero candidate a of quantizer 0 (state 0 for the scalar
       methods). The coefficient becomes the last significant one. The
       destination is ``next(0, a)``.
   * - s to t
     - For each reachable coded state s and each candidate a of s, with
       destination t = ``next(s, a)``.
   * - skip
     - Only at the last coefficient of a CG in processing order (scan index
       0, or 15 for transform skip), for each coded state s that was
       reachable at the start of the CG and whose group flag in this CG is
       coded (section `Group Flags`_), with destination s. Level 0 for all 16
       positions. Only when ``zero_ok`` is set at all 16 positions.

``next(s, a)`` is the DQ transition table {{0,2},{2,0},{1,3},{3,1}} indexed
by [s][a & 1] for DQ and 0 for the scalar methods. Sixteen zeros leave every
state where it was, which is why a skip edge ends in its own state. A
destination with no edge is unreachable.

After the last stage, the final node is the reachable node with the lowest J'.
Ties go to the lower state number, and U is last. A final node of U means that
every level is zero.

Edge Costs
----------

Costs are unsigned 48-bit values in the job's cost domain, in which one bit of
rate is 2^fb. The binary point fb (0 to 24) is the job's, formed by the
candidate generator, and a rate entry e of the tables (U8.8 bits) enters the
cost domain as ``conv(e) = floor(e * 2^fb / 2^8)`` (section Cost Binary
Point). Every entry is converted on its own before any sum, so for fb below
8 a sum of entries is the sum of the truncated terms. One bypass bit costs
``2^fb`` exactly. Every edge cost saturates at 2^48 - 1.

With R_c(a) the coefficient rate of section `Coefficient Rate`_ under the
source node's template, the edge costs are:

.. list-table:: Edge costs
   :header-rows: 1
   :widths: 18 82

   * - Edge
     - J' of the edge
   * - U to U
     - J'(U) + D'(0)
   * - U to coded
     - J'(U) + D'(a) + conv(lastx) + conv(lasty) + 2^fb x nsuffix +
       R_c(a) without the sig flag, with the empty template
   * - s to t
     - J'(s) + D'(a) + R_c(a) + G1(s), with G1(s) = conv(csbf[ctx][1]) at the
       last coefficient of a CG when the group flag of the CG is coded on the
       path of s, and 0 otherwise
   * - skip
     - J'(s at the start of the CG) + sum of D'(0) over the 16 positions of
       the CG + conv(csbf[ctx][0])

R_c(a) is the sum of the converted table entries and 2^fb per bypass bit. The
last-position terms are defined in section `Last Position`_. The group flag
cost of a coded CG is charged at its last coefficient in processing order, on
the coded edges, so that it meets the skip edge of the same CG at the same
stage.

Tie-Breaks
----------

The edges into one destination are ranked in the order below, and the
destination takes the edge of lowest cost. Among edges of equal cost it takes
the one ranked first.

1. Edges from coded states, by source state number, lowest first.
2. Within one source state, the skip edge first, then its candidates by
   magnitude, smallest first.
3. The edges from U last, by magnitude, smallest first.

Templates and Context Classes
-----------------------------

Template
~~~~~~~~

The template of a position (x, y) of the block holds the five neighbours
(x+1, y), (x+2, y), (x, y+1), (x, y+2) and (x+1, y+1). A neighbour outside the
coded region counts as zero. The diagonal neighbour of CG position (3, 3),
which lies in the CG below and right, also counts as zero. Every other
neighbour holds the magnitude that the survivor path of the source node has
decided for it (zero on the uncoded part and in skipped CGs). For each
neighbour magnitude a, with a6 = min(a, 63):

* sumAbs1 adds min(a6, 4 + (a6 & 1));
* numSig adds 1 when a6 > 0;
* sumAbs adds a6.

The classes of a position are derived from these sums as follows.

.. list-table:: Context classes
   :header-rows: 1
   :widths: 20 80

   * - Class
     - Rule
   * - state set
     - max(0, s - 1) for DQ state s, 0 for the scalar methods
   * - sig class
     - min((sumAbs1 + 1) >> 1, 3)
   * - gtx class g
     - min(sumAbs1 - numSig, 4)
   * - Rice parameter k
     - RiceTable[min(max(sumAbs - 20, 0), 31)], with RiceTable holding 0 for
       0 to 6, 1 for 7 to 13, 2 for 14 to 23 and 3 for 24 to 31
   * - diagonal class
     - 0 for x + y below 2, 1 for 2 to 4, 2 for 5 to 9, 3 for 10 and above

The empty template (every neighbour zero) gives sig class 0, g = 0 and k = 0.

Group Flags
~~~~~~~~~~~

The group flag (coded-subblock flag) of a CG uses context ctx = 1 when the CG
right of it or the CG below it is coded on the survivor path, and ctx = 0
otherwise. A CG outside the coded region is not coded. The flag is inferred,
and costs nothing, for the CG with scan index 0 and for the CG in which the
path leaves U (the CG holding the last position). In every other CG the flag
is coded: the skip edge codes 0, and a path that reaches the CG's last
coefficient through coded edges codes 1.

Survivors and Frontier
~~~~~~~~~~~~~~~~~~~~~~

Each node keeps the levels of its own path, copied from the source of its
chosen edge at every stage. Inside a CG the hardware keeps per node the 16
magnitudes (as a6) of the current CG and the group-flag class of the CG. The
levels of earlier CGs that a template can reach form the neighbour frontier:
for each CG row, the two left columns of the last decided CG of that row, and
for each CG column, the two top rows of the last decided CG of that column,
with their coded flags. In reverse diagonal order these are exactly the CGs
right of and below the next CG. The frontier changes only at CG boundaries:
each node keeps the index of its ancestor at the start of the CG, and at the
end of the CG its frontier is the ancestor's frontier with the finished CG's
columns and rows written in. This is an implementation of the path semantics
above and does not change any result.

Coefficient Rate
----------------

The rate R_c(a) of magnitude a at position (x, y), in the row of the job's
component set and the position's diagonal class, with state set ss, sig class
c, gtx class g and Rice parameter k, is the sum of the terms below. The sig
term is left out at the last position (the U to coded edge).

.. list-table:: Terms of the coefficient rate
   :header-rows: 1
   :widths: 24 76

   * - Term
     - Included when, and entry
   * - sig flag
     - always: sig[ss][c][a > 0]
   * - gt1 flag
     - a > 0: gtx[g].gt1[a > 1]
   * - parity flag
     - a > 1: gtx[g].par[a & 1]
   * - gt3 flag
     - a > 1: gtx[g].gt3[a > 3]
   * - remainder
     - a > 3: RemLen((a - 4) >> 1, k) bypass bits
   * - sign
     - a > 0: one bypass bit

Golomb-Rice Remainder
~~~~~~~~~~~~~~~~~~~~~

The remainder r is coded with Rice parameter k and a prefix cutoff of 5. With
q = r >> k, RemLen(r, k) = q + 1 + k when q is below 5. Otherwise the escape
value e = r - (5 << k) is coded as a k-th order Exp-Golomb code after 5 prefix
ones, and RemLen(r, k) = 6 + 2n + k with n = floor(log2((e >> k) + 1)).

Sign Bits
~~~~~~~~~

Every nonzero level costs one sign bit in the trellis. The accountant leaves
out the sign of the first nonzero coefficient in scan order of every CG whose
sign is hidden (SDH jobs, first and last nonzero more than 3 apart).

Last Position
~~~~~~~~~~~~~

The position (x, y) of the last significant coefficient is coded as a prefix
group index and bypass suffix bits for each coordinate. The group index of a
coordinate u (0 to 31) is GroupIdx[u] with GroupIdx = {0, 1, 2, 3, 4, 4, 5, 5,
6, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9}. The
group index g costs the table entry lastx[log2w][g] for x and lasty[log2h][g]
for y, which hold the whole truncated-unary prefix. A group index above 3 adds
(g >> 1) - 1 suffix bits. The cost of a last position is conv(lastx entry) +
conv(lasty entry) + 2^fb times the suffix bits of both coordinates.

Departures from the Standard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model departs from VVC residual coding in these points, all of which the
accountant shares:

* there is no budget of context-coded bins, so every coefficient uses the
  flags of the first pass and the remainder of the second;
* the sig flag of the last position of a coded CG is always coded, also where
  the standard infers it;
* only the gt1 and gt3 flags are coded before the remainder (the standard's
  pass structure), and each flag cost comes from a single table entry instead
  of an adaptive context state;
* the diagonal template neighbour in the CG below and right is taken as zero;
* the coded block flag of the transform block is not part of R.

Rate RAM Layout
---------------

The rate tables of a bank are rows of RateRowW = 864 bits. Entry e of a row is
the unsigned U8.8 value in bits 16e + 15 to 16e. Lanes and accountants hold
rows 0 to 15 of each bank and ignore rows 16 to 63. Every row that a job can
use must be loaded, because rows that an image does not write keep their old
contents. The rows are listed below.

.. list-table:: Rate rows of one bank
   :header-rows: 1
   :widths: 14 86

   * - Row
     - Content
   * - 0 to 3
     - Luma coefficient row for diagonal class 0 to 3
   * - 4 to 7
     - Chroma coefficient row for diagonal class 0 to 3
   * - 8
     - Transform-skip row, luma
   * - 9
     - Transform-skip row, chroma
   * - 10
     - Last x prefix, luma
   * - 11
     - Last y prefix, luma
   * - 12
     - Last x prefix, chroma
   * - 13
     - Last y prefix, chroma
   * - 14
     - Group flags
   * - 15
     - Reserved, never read

A coefficient row holds 54 entries, as the next table gives. Entry
8ss + 2c + v is sig[ss][c][v], and entry 24 + 6g + f is flag f of gtx class g.

.. list-table:: Coefficient row
   :header-rows: 1
   :widths: 20 80

   * - Entries
     - Content
   * - 0 to 23
     - sig[ss][c][v] for state set ss 0 to 2, sig class c 0 to 3, value v
   * - 24 + 6g + 0, + 1
     - gt1 flag 0, 1 for gtx class g (0 to 4)
   * - 24 + 6g + 2, + 3
     - parity flag 0, 1
   * - 24 + 6g + 4, + 5
     - gt3 flag 0, 1

A last-prefix row holds entry 10(L - 2) + g for log2 size L (2 to 6) and group
index g (0 to 9), 50 entries in all. The group-flag row holds csbf[ctx][v] of
luma in entry 2ctx + v and of chroma in entry 4 + 2ctx + v.

The rate estimator of each lane writes rows 10 to 14 into its rate RAM and,
in the same cycle and from the same data, into registers of the row's bank.
These registers hold the group-flag entries 0 to 7 and, of each last-prefix
row, the 38 entries that a position can reach (g below 4, 6, 8, 10 and 10
for L = 2 to 6). Positions read these entries from the registers and never
from rows 10 to 14 of the RAM. The registers need no copy per block,
because rate rows are not rewritten while a job of their bank is in flight
(section Output Unit Interface Rules of the accounting specification).

A transform-skip row holds the entries below.

.. list-table:: Transform-skip row
   :header-rows: 1
   :widths: 20 80

   * - Entries
     - Content
   * - 0 to 5
     - sig[c][v], entry 2c + v, for sig class c 0 to 2
   * - 6 to 11
     - gt1[c][v], entry 6 + 2c + v, for class c 0 to 2
   * - 12, 13
     - parity flag 0, 1
   * - 14, 15
     - gt3 flag 0, 1
   * - 16 to 21
     - sign[c][v], entry 16 + 2c + v, v = 1 for a negative level
   * - 22 to 27
     - csbf[c][v], entry 22 + 2c + v, for class c 0 to 2

Transform Skip
--------------

Transform-skip jobs run forward from global position 0 with the single coded
state and no uncoded state. The template of (x, y) holds the left neighbour
(x-1, y) and the one above (x, y-1), each zero outside the region. With nl the
number of nonzero neighbours (0 to 2), the sig class and the gt1 class are
nl. The level is remapped before its flags are coded: with pred = max of the
two neighbour magnitudes, a nonzero magnitude a is coded as b = 1 when a equals
pred, b = a + 1 when a is below pred, and b = a otherwise. The rate of b uses
the transform-skip row: sig[nl][a > 0], and for b > 0 gt1[nl][b > 1], for b >
1 parity[b & 1] and gt3[b > 3], for b > 3 RemLen((b - 4) >> 1, 1) bypass bits.
The sign of a nonzero level costs sign[sc][a < 0], where sc is 0 when the sum
of the signs (-1, 0, +1) of the two neighbours is 0, 1 when it is positive and
2 when it is negative.

The group flag of a transform-skip CG uses class nc, the number of coded CGs
among the one left of it and the one above it. The skip edge is taken at the
CG's last position in processing order (scan index 15). The flag of CG N - 1,
the last CG of the coded region, is inferred, and costs nothing and takes no
skip edge, on a path where every CG before it is uncoded. Every other flag,
the first CG's included, is coded. The trellis applies this rule to each
path, and the accountant applies the same rule to the final levels, so the
estimate and the reported R agree on which flag is inferred. The edge order
of section `Tie-Breaks`_ applies with the single state.

Traceback Output
----------------

Traceback follows the decisions of eight stages per cycle and emits the
decided levels as ``dtq_decided_beat_t`` beats of eight positions, one beat
per cycle. Item i of a beat is CG scan index 8 x half + i of CG ``cg_scan``.
Beats run in forward scan order from CG 0, half 0, through the last
processed CG, followed by zero beats for the CGs above the last possible
CG up to the last CG of the coded region. ``blk_last`` marks the last beat of
the block, and ``cg_coded`` is the group flag of the CG on the chosen path
(1 in the CG holding the last position and in CG 0 when the path is coded
there). The order is the same for transform-skip jobs, whose processed CGs
cover the whole region, so no zero beats follow them. Their loop has a
single node, so the path inside a CG depends only on the edge taken at the
CG's last position in processing order (scan index 15). Traceback reads the
CG's upper row pair for that edge first and keeps it in a register, then
reads the lower pair. The lower pair gives the first beat of the CG. The kept
pair gives the second beat in the cycle the next CG's upper pair returns,
or one cycle after the lower pair of the last CG of the block.

The survivor memory of a lane is split into an even-row bank and an odd-row
bank, each with one read and one write port. A survivor row holds four
stages, so a read of one row pair (rows 2r and 2r + 1 of a page) gives the
eight stages of one beat. The memory holds a row write's enable, address and
data in one register copy per macro column, so that no gate drives the write
pins of every macro, and the row lands in the macros in the cycle after the
loop presents it. The traceback decides each read one cycle before the memory
takes it. The memory holds the read's enable and address in the same way, and
the pair returns in the cycle after the take. A read that continues the
running block takes its page and pair from the traceback's registers, and the
first read of a block takes them from the block that starts. Only the read's
valid waits for the abandon.

Writes and reads reach the macros one cycle late alike, so a row pair written
in any cycle before the one in which a read of it is decided is in the macros
when the read is taken. A read decided in the cycle of a write of its pair
would return the old row, and the lane never makes one. The loop presents a
block's last survivor row in the cycle of its final node, and the lane queues
the entry in the next cycle, so an entry is never handed to the traceback in
a cycle in which it writes. The first read of a block is therefore decided
one cycle after its last write at the earliest, and that write lands in the
cycle of the decision. The traceback timing below does not change with the
write stage.

The path through the eight stages is found in the cycle the pair returns,
from the node at the pair's upper end, by chaining the node maps of the
stages in three levels. The levels of the beat are formed in the next cycle,
and the beat then enters a five-beat output FIFO. A read is decided only
when the FIFO has room for its beat and for every beat decided before it,
pops not counted, which keeps one row pair per cycle. A processed CG takes
two beat cycles, and a zero beat one cycle.

A page is freed in the cycle the memory takes its last read, so no page is
freed while a read of it is decided and not yet taken. For a
transform-skip block the last read is the lower pair of the page's last CG.
An abandon frees at once every page of the running block whose last read
has not been taken. A page whose last read is taken in the cycle of the
abandon is in both returns and is freed once. The pair of a read taken in
that cycle returns after the abandon and is dropped, whether the block has
ended or still forms its zero beats. An abandon
drops a kept pair with the rest of the block, and the abandon rules of
section `Block Turnover`_ are unchanged.

The timing with a group decision that takes a beat every cycle is given
below. A block handed over to an idle traceback starts in the cycle of the
hand-off, with the decision of its first read. A queued block starts in the
cycle the previous block forms its last beat. The first two rows are bounds
that the lane unit testbench (``dtq_lane_tb``, run by ``make test-unit``)
holds for every block of its rate segment, and the last row is the largest
span it measured there.

.. list-table:: Traceback timing
   :header-rows: 1
   :widths: 60 40

   * - Interval
     - Cycles
   * - Hand-off to an idle traceback, to the first beat offered
     - 4 (5 for transform skip)
   * - Last beat of a block, to the first beat of a block queued behind it
     - 2 (3 for transform skip)
   * - Hand-off of a dense 32x32 block to an idle traceback, to its last
       beat offered
     - 131

Each item carries the coefficient, its remainder and its weight, the
signed level, the quantization
error of the chosen level and, for DQ, the state in which the coefficient
was quantized (0 for the scalar methods and on the uncoded part). In a
skipped CG of a DQ job the states follow the transition table through the 16
zeros from the state t of the skip edge: scan index n carries t, except that
it carries 3 - t when t is 1 or 2 and n is even. For the scalar methods the
quantization error is ``qerr`` of the chosen candidate, or ``qerr_zero``
where a coded edge chose zero, and 0 on the uncoded part, in skipped CGs and
above the last possible CG. DQ items carry a quantization error of 0,
because sign hiding never applies to DQ jobs. The coefficient, remainder
and weight of an item are those of its stage's survivor record on every
position that has a record, and 0 in the zero beats above the last possible
CG. Every nonzero level takes the sign of x, by the rule of section
`Candidates`_.

Sign-Hiding Rates
~~~~~~~~~~~~~~~~~

For SDH jobs (transform-skip SDH jobs run as RDOQ and are not included)
every item also carries ``rate_up`` and ``rate_down``, the rate
changes of moving the decided magnitude m by one. They are signed 16-bit
values in U8.8 bits and are not converted to the cost domain. With R8(a)
the coefficient rate of section `Coefficient Rate`_ taken as the sum of the
raw U8.8 entries plus 256 per bypass bit, at a position decided on an s to t
edge (level 0 included) or on the U to coded edge:

* ``rate_up = Sat16(R8(m + 1) - R8(m))``, also when m is 32767;
* ``rate_down = Sat16(R8(m - 1) - R8(m))`` when m is 1 or more, and 0 when
  m is 0.

Sat16 clips to -32768..32767. R8 uses the classes of the decided edge's
source node (the empty template on the U to coded edge) and leaves out the
sig term on the U to coded edge. The group-flag cost G1 is never part of
R8. Both fields are 0 for the other methods, on the uncoded part, in
skipped CGs and above the last possible CG. No allowed move lowers a zero
(section Moves of the sign data hiding specification), so ``rate_down`` at
m = 0 never affects a result, and it is still 0 so that decided records can
be compared bit for bit.

Lane Operation
--------------

The loop runs the two slots of a lane on alternate cycles. Stage 1 forms the
cost of every edge from the source node's cost, a pre-summed term selected by
the Rice parameter and the gtx class (distortion, bypass bits and flag costs)
and a pre-summed term selected by the sig class and the group-flag class, in
one carry-save level and one 48-bit carry-propagate add. Stage 2 compares
every pair of edges into a destination, selects, and forms the template
classes of the next position for each edge in parallel with the compare.

A slot moves from one CG to the next without a spare turn, so a CG takes 16
turns (32 cycles). The template of scan index 15 of the next CG never
reaches scan index 0 of the finished CG, so stage 1 of the finished CG's
last coefficient forms, for every source node and every skip edge, the
classes of scan index 15 of the next CG and its group-flag context. Stage 2
then selects them with the winning edge, writes each state's frontier from
its ancestor's frontier and the finished CG, and writes the next CG's halo
from the same selection.

Each stage leaves one survivor record of 96 bits. Both kinds of record hold
the stage's coefficient, its weight and its remainder (``rho``, 3 bits). The
lane slot issues each coefficient with the rho of its tile, and rho reaches
the loop through the candidate record and the position header. A scalar
record (``dtq_surv_rec_t``) also holds the chosen edge into state 0, its
level, its quantization error and the two sign-hiding rates. Its fields are
listed below, bit 0 first.

.. list-table:: Scalar survivor record
   :header-rows: 1
   :widths: 16 14 70

   * - Bits
     - Field
     - Content
   * - 15:0
     - ``rate_down``
     - Sign-hiding rate of lowering the level (section `Sign-Hiding Rates`_)
   * - 31:16
     - ``rate_up``
     - Sign-hiding rate of raising the level
   * - 47:32
     - ``qerr``
     - Quantization error of the chosen level
   * - 62:48
     - ``level``
     - Magnitude of the chosen level
   * - 64:63
     - ``edge_kind``
     - Edge chosen into state 0: 0 none, 1 s to t, 2 U to coded, 3 skip
   * - 72:65
     - ``weight``
     - Scaling weight
   * - 88:73
     - ``coef``
     - Coefficient
   * - 91:89
     - ``rho``
     - Remainder
   * - 95:92
     - spare
     - Zero

A DQ record (``dtq_surv_dq_t``) holds, for each destination state, the
kind of the chosen edge, which of the two source states that reach it was
taken and whether the level is nonzero, together with the base level of
each quantizer: the smaller of its two candidate levels, or one less than
its only valid candidate. The level of a DQ edge follows from its source
state, whose quantizer gives the candidate pair, and from the parity that
leads to the destination. The fields of the record are listed below.

.. list-table:: DQ survivor record
   :header-rows: 1
   :widths: 16 14 70

   * - Bits
     - Field
     - Content
   * - 15:0
     - ``choice[0..3]``
     - Choice of destination state s in bits 4s + 3 to 4s: the edge kind
       (2 bits, upper), the source taken (1 bit) and the nonzero flag
       (1 bit, lowest)
   * - 30:16
     - ``base[0]``
     - Base level of quantizer Q0
   * - 45:31
     - ``base[1]``
     - Base level of quantizer Q1
   * - 53:46
     - ``weight``
     - Scaling weight
   * - 69:54
     - ``coef``
     - Coefficient
   * - 72:70
     - ``rho``
     - Remainder
   * - 95:73
     - spare
     - Zero

rho fits the spare bits of both records, so a survivor row stays four
records (384 bits) wide and the survivor memory keeps its macro count.

Block Turnover
--------------

Each slot holds two block entries, selected by a block parity, so that the
next block is dispatched, requested from the reader, given its survivor pages
and set up while the current block is still in the loop. A block is
dispatched once the coefficient writer has matched it, usually before its
last beat, and its entry waits for the block report before it does anything
else. Blocks of a slot
take the two entries alternately in dispatch order and enter the loop in that
order. An entry is occupied from its dispatch until its block is handed to
the traceback, or until its abandon has drained. The job queue sees a slot as
eligible while the entry at its fill pointer is free, and ``slot_left_o``
gives the positions that the slot's running block (or else its waiting block)
has still to issue.

The life of an entry is given in the table below.

.. list-table:: Entry states of a lane slot
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning and exit
   * - Free
     - Takes a dispatch at the fill pointer. If the dispatch record is marked
       reported, or the block report arrives in the cycle of the transfer, the
       entry goes on as from Wait, otherwise to Wait.
   * - Wait
     - Waits for the block report, which names the job and carries its
       summary. A block without a significant coefficient goes to Request,
       every other block to Alloc. Until the report, the slot counts the
       whole region as positions left.
   * - Request
     - Taken only by a block without a significant coefficient. Waits for its
       read request to be taken and goes to Empty.
   * - Alloc
     - Sends the read request, then takes ceil(stages / 256) survivor pages
       of 256 stages and waits while too few are free. The set-up record can
       go out meanwhile, so the entry goes to Run if its set-up has been
       sent, otherwise to Setup.
   * - Setup
     - Sends the block's set-up record on the first of the slot's issue turns
       that the running block leaves free, which is normally the turn just
       after its last position.
   * - Run
     - Issues the block's positions. The first carries ``blk_first``.
   * - Loop
     - Waits for the block's final node from the loop.
   * - Queued
     - Waits in the lane's traceback queue, which hands the four entries of
       the lane to the traceback in the order their final nodes arrived.
   * - Empty
     - Takes the reader's single zero tile and is queued. Such a block takes
       no pages, no set-up and no loop, and traceback emits its zero beats.
   * - Drain
     - An abandoned entry discards the reader's remaining tiles of its block
       and waits 21 cycles for its last record to leave the loop, then
       returns its pages and becomes free. A read request not yet taken is
       still sent, and its tiles are discarded.

Every reported block makes one read request. The request waits until the
previous block's last tile has been taken, because the reader keeps one
context per slot, and the older entry's request goes first. An abandon
frees an entry in Wait or Queued at once and sends every other occupied
entry to Drain. A job whose block ends with a length error is never
reported to the lane, so it stays in Wait until its abandon.

A block has a single set-up record, which carries the slot, the parity and
the job (its step field is always zero). It makes the candidate generator sample the
dispatch record into its registers for that slot and parity, and it reaches
the rate estimator and the loop with the latency of a position, carrying the
block's configuration (``dtq_lane_cfg_t``). The rate estimator and the loop
write their configuration from it. The rate estimator does not read its RAM
for a set-up record, because every position reads the last-prefix and
group-flag entries of its block's bank, component and size from registers
(section `Rate RAM Layout`_). The loop otherwise treats a set-up record as an
empty turn, so the slot's running state is not disturbed. Every position
record carries its slot and parity, and every unit reads the configuration of
that pair. A set-up therefore costs one issue turn of its slot (two cycles),
and the first position of a block enters in the slot's second turn after the
previous block's last position when its tile and pages are ready. Every unit
must accept that first position on the slot's next turn after the set-up
record, two cycles later.

The loop starts a block on its first position by forcing the source costs:
the uncoded state at zero and every coded state unreachable, or, for
transform skip, the single coded state at zero with its left and above
template cleared. Nothing is cleared between blocks. The loop reports the
final node of every block with its slot, parity and job, and the lane stores
it in the block's entry.

Tracebacks run one at a time in the order the loops finish, and each page
returns to the pool in the cycle the memory takes its last read. An entry's
pages are owed to the traceback from the cycle its block is handed over, and
every page is freed exactly once, by the traceback's read or by the abandon.

A survivor row lands in the memory one cycle after the loop writes it, so a
page must not change hands before the row has landed. An entry is never
released in a cycle in which it writes, so its block is handed over in the
cycle its last row lands at the earliest, and no read of its pages is taken
before that row is in the macros. In the lane an abandon returns an entry's
pages from Queued or at the end of its drain, which is never before the
cycle its last row lands. The memory also allows an abandon in the cycle of
a write. The row then lands while its page is free, or in the cycle the page
is granted again, and the new owner writes its first row in a later cycle,
so the late row never overwrites a row of the new owner.

An abandon removes the job from the lane as follows. The lane keeps a dead
bit for each job id. An abandon sets the bit of its job, and a dispatch of
that id to the lane clears it. The loop drops every record of a job whose
bit is set or whose abandon arrives in that cycle. Set-up records and
positions are dropped as they enter the loop, however long they took to
reach it, and stage results, survivor writes and final nodes are dropped in
the stage that holds them at the abandon. A set-up record of a dead job
therefore never starts its entry. The job queue never abandons a job in the
cycle it is dispatched, and it reuses an id only after the earlier job
retired, which waits for ``jobs_held_o``. No record of the earlier job is
then left in the lane when the bit clears. An entry that holds the job stops
issuing, discards the reader's remaining tiles of its block, drains and
returns its pages. A queued entry leaves the queue at once and returns its
pages. The other entry of the slot carries another job and is not affected.
A running traceback returns its pages at once. If it has already formed the
block's first beat, it completes the block with zero beats so that the group
decision never holds a partial block, and otherwise the block ends with no
beat. These beats carry zero levels, coefficients, remainders and weights.
For a DQ job their states continue the transition table through the zeros
from the state s of the last item sent, so the state chain of the block
stays unbroken. Scan index n carries s, except that it carries 3 - s when s
is 1 or 2 and n is even. The back end may therefore still deliver result
tiles and a block summary of an abandoned job, which the output unit
discards by job id. ``jobs_held_o`` keeps the job's bit set until nothing of
it remains in the lane.
