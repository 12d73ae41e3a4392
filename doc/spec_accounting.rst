.. spec_accounting.rst : reported distortion, rate and cost

Accounting
==========

Every job with status OK reports its distortion D, its rate R and its cost J
on the metric stream. The decisions of the trellis use estimates in the cost
domain, and the reported figures do not. D is summed by the dequantizer from
the final reconstruction, and R is recomputed from the final levels by
the rate accountant of the lane that quantized the job. J is formed from D, R
and the job's lambda on the way to the metric stream. The output unit forms
D of a joint job from the lane's sums and the block's joint totals before J.

Distortion
----------

D is the sum of (c - r)^2 over every coefficient of the coded region, where c
is the input coefficient and r the reconstructed coefficient on the
reconstruction stream. Coefficients of CGs above the last possible CG are
reconstructed as zero and contribute c^2, which the CG reader takes from the
sums of squares stored at input. D is an exact unsigned integer. Its largest
value, 1024 x 65535^2, is below 2^42, so the 48-bit field never saturates.

Joint Distortion
~~~~~~~~~~~~~~~~

D of a joint job is the squared error of Cb and Cr together. It is formed
from the four exact sums of the table below, where c' is the stored joint
coefficient, rho its remainder (section Remainder), r the joint
reconstruction on the reconstruction stream (clipped to 16 bits) and u the
orthogonal term of section Joint Coefficients.

.. list-table:: Sums of a joint D
   :header-rows: 1
   :widths: 12 20 22 46

   * - Sum
     - Width
     - Formed by
     - Definition
   * - E
     - 48 bits, unsigned, below 2^42
     - Dequantizer (``distortion``)
     - Sum of (c' - r)^2 over the coded region, the tiles above the last
       possible CG taken from the reader's sums of squares, as D of an
       ordinary job. No weight is applied.
   * - Q
     - ``QSumW`` = 28 bits, signed, below 2^27 in magnitude
     - Dequantizer (``qsum``)
     - Sum of rho x r over the processed positions. 0 for an ordinary job.
   * - P
     - ``PSumW`` = 32 bits, signed, below 2^30 in magnitude
     - Coefficient writer (``psum``)
     - Sum of (2 k rho c' + rho^2) over the coded region (section
       Remainder)
   * - orth
     - ``OrthW`` = 44 bits, unsigned
     - Coefficient writer (``orth``)
     - Sum of u^2 over the coded region

The output unit reports D as follows, with a single floor at the end:

* mode 2: D = floor((4E + P - 4Q + orth) / 2);
* modes 1 and 3: D = floor((25E + P - 10Q + 4 orth) / 20);
* ordinary job: D = E.

The numerators are signed sums, but never negative. Per position they equal
(k c' + rho - k r)^2 + u^2 in mode 2 and (k c' + rho - k r)^2 + 4u^2 in
modes 1 and 3, with r = 0 above the last possible CG. D of a joint job is
therefore at least 0 and below 2^44, and the 48-bit field never saturates.
The numerator of modes 1 and 3 is below 2^47.

The output unit forms D of a joint job when it takes the job's accountant
result. It registers E, Q, P and orth and forms the numerator N in 49-bit
two's complement. Mode 2 takes floor(N / 2) by a shift. Modes 1 and 3 take
floor(N / 20) as floor(floor(N / 4) x M / 2^48), with the constant
M = (2^48 + 4) / 5 = 0x3333_3333_3334, which is exact for every numerator
below 2^48. D is written into the job's entry of the joint totals table in
place of orth, four cycles after the result.

For every block without ``sat``, D is the two components' squared error in
the transform domain, floored:

   D = floor(sum over the coded region of (a - rCb)^2 + (b - rCr)^2)

where a and b are the Cb and Cr input coefficients and rCb and rCr the
mode's reconstructions of the two components from r, unrounded, as listed
below.

.. list-table:: Reconstruction of the two components
   :header-rows: 1
   :widths: 20 40 40

   * - Mode
     - rCb
     - rCr
   * - 1
     - r
     - s r / 2
   * - 2
     - r
     - s r
   * - 3
     - s r / 2
     - r

At a saturated position of a block with ``sat`` the sums take t as k c'.
The reconstruction never lies beyond c', because reconstructions are
clipped to the same 16-bit range and a level never has the sign opposite to
x, so the position's term is at most its share of the two components'
error. D of a block with ``sat`` is therefore a lower bound on that error,
and the metric beat carries the flag so that mode decision can drop or
discount the candidate.

The table below works four blocks through the formula. Each is a 4x4 block
(one CG) with the same a and b at all 16 positions and the same
reconstruction r everywhere. Each D equals the two components' error.

.. list-table:: Worked joint blocks
   :header-rows: 1
   :widths: 8 6 10 6 24 7 7 7 8 16

   * - Mode
     - s
     - a, b
     - r
     - t, c', rho, u
     - E
     - P
     - Q
     - orth
     - D
   * - 2
     - +1
     - 1, 0
     - 0
     - 1, 1, -1, 1
     - 16
     - -48
     - 0
     - 16
     - (64 - 48 + 16) / 2 = 16
   * - 2
     - -1
     - 1, 0
     - 0
     - 1, 1, -1, 1
     - 16
     - -48
     - 0
     - 16
     - (64 - 48 + 16) / 2 = 16
   * - 1
     - +1
     - 1, 0
     - 0
     - 4, 1, -1, 1
     - 16
     - -144
     - 0
     - 16
     - (400 - 144 + 64) / 20 = 16
   * - 3
     - -1
     - 1, 2
     - 2
     - 6, 1, 1, 4
     - 16
     - 176
     - 32
     - 256
     - (400 + 176 - 320 + 1024) / 20 = 64

In the last row rCb = s r / 2 = -1 and rCr = 2, so each position's error is
(1 + 1)^2 + (2 - 2)^2 = 4, and the block's error is 64.

The lane sends E and Q in its block summary (``distortion`` and ``qsum`` of
``dtq_blk_done_t``), and the accountant passes both on in its result
(``dtq_acct_result_t``). ``qsum`` is a signed 28-bit field, valid with
``distortion``, and 0 for an ordinary job. The dequantizer forms it over
every tile it processes in three stages of its pipeline, listed below, so
the summary keeps the latency of section Flow Control of the group decision.

.. list-table:: Stages of Q in the dequantizer
   :header-rows: 1
   :widths: 12 58 30

   * - Stage
     - Operation
     - Width
   * - 4
     - Term of each position, r or 2r, negated by the sign of rho
     - 18 bits
   * - 5
     - Sum of the eight terms of a cycle in an adder tree
     - 21 bits
   * - 6
     - Running total of the block
     - 28 bits

``sat``, ``orth`` and P reach the output unit with the coefficient buffer's
block report for every block reported without a length error, on the three
inputs listed below. The job queue does not carry the joint totals.

.. list-table:: Joint totals inputs of the output unit (``dtq_output``)
   :header-rows: 1
   :widths: 30 20 50

   * - Port
     - Type or width
     - Meaning
   * - ``blk_joint_valid_i``
     - 1
     - A block report without a length error
   * - ``blk_joint_job_i``
     - ``JobIdW``
     - Job id of the reported block
   * - ``blk_joint_i``
     - ``dtq_blk_joint_t``
     - ``sat``, ``orth`` and P of the block

The output unit writes the totals into a table of ``NumJobs`` entries
indexed by job id. The table holds 77 bits per entry, 2,464 bits in
flip-flops. P and orth are read when the job's accountant result arrives,
and ``sat`` and D when its metric beat is issued. A block is reported before
its job's tiles are requested, so the entry is written before the result
that reads it.

Rate
----

R is the rate model of section `Trellis and Rate Model`_ evaluated on the
final levels, in bits with 8 fraction bits. Table entries are added as they
are stored (U8.8), and a bypass bit adds 256. The sum is exact. A coefficient
costs at most five entries and 36 bypass bits, so R stays below 2^29.

A job whose levels are all zero reports R = 0. For any other transform-coded
job, R is the sum of the terms below, in the job's bank and component set.

.. list-table:: Terms of the reported rate
   :header-rows: 1
   :widths: 24 76

   * - Term
     - Rule
   * - Last position
     - The cost of the last significant position (section `Last Position`_),
       once per job.
   * - Group flag
     - For each CG from the CG before the one holding the last position down
       to CG 1 in scan order: csbf[ctx][v], where v is 1 when the CG holds a
       nonzero level and ctx is 1 when the CG right of it or the CG below it
       holds a nonzero level. CG 0 and the CG holding the last position have
       inferred flags and cost nothing.
   * - Coefficients
     - For each position of every CG with a nonzero level, and of CG 0 and
       the CG holding the last position, from the last position down to
       global position 0: R_c(a) of section `Coefficient Rate`_ for its
       magnitude a, without the sig flag at the last position. Positions of
       a CG without a nonzero level (other than CG 0) are not coded.
   * - Hidden signs
     - For an SDH job that is not transform skip, minus 256 for every CG
       whose first and last nonzero levels lie more than 3 scan positions
       apart.

The contexts of R_c(a) come from the final levels. The template of a
position holds the final magnitudes of its neighbours, which are zero above
the last position and outside the coded region, and the diagonal neighbour of
CG position (3, 3) counts as zero. For DQ jobs the state set of a position
comes from the state sequence that starts at 0 at the last position and
advances by the transition table with the parity of every coded position's
level, in decoding order. Positions that are not coded leave the state
unchanged. The scalar methods use state set 0.

The model differs from the trellis estimate in one point. A CG is coded for
the accountant exactly when it holds a nonzero level, so a survivor path that
coded a group flag of 1 for a CG of zeros is charged as if the flag were 0.

Transform-skip jobs follow section `Transform Skip`_ on the final levels, in
forward order from global position 0, with the group-flag rule given there.

Cost
----

J is formed from D, R and the job's lambda (U32.16, from the job's parameters)
as

   J = (D << 8) + ((lambda x R) >> 16)

computed on unsigned integers, with the product kept to its full 80 bits
before the shift and the sum truncated to 64 bits. J has 8 fraction bits, like
R. For a joint job D is the joint D above, and lambda is the lambda of its
lambda QP (section QP Derivation), the lambda of Qp'Cb in modes 1 and 2 and
of Qp'Cr in mode 3.

Report by Status
----------------

What each stream carries for a job depends on its status, as the next table
shows. Status codes are those of section Metric Record.

.. list-table:: Stream contents by job status
   :header-rows: 1
   :widths: 18 20 20 42

   * - Status
     - Level stream
     - Reconstruction stream
     - Metric beat
   * - OK
     - cgs_w x cgs_h tiles
     - cgs_w x cgs_h tiles
     - tag, status 0, D, R, J, nonzero count, last position, joint mode and
       ``sat``
   * - CANCELLED
     - nothing
     - nothing
     - tag, status 1, every other field zero
   * - error (2 to 7)
     - nothing
     - nothing
     - tag, status, every other field zero

Result Rings
------------

Each lane owns a level ring and a reconstruction ring of 256 tiles. The job
queue reserves a job's coded region (cgs_w x cgs_h tiles) in the ring of the
lane it dispatches the job to, at the ring's current base. A reservation
shows in ring_free and ring_base from the cycle after it, and the space of a
retired job shows as free from the second cycle after its retire pulse. Reservation and
release both run in issue order, so each ring is a circular buffer. A lane
writes tile (cg_x, cg_y) of a job at ring_base + cg_y x cgs_w + cg_x, modulo
256, and a written bit per tile lets the streams send each tile
once it and every tile before it in raster order are present. Release clears
the written bits of the job's range.

A lane writes the tiles of a block in forward CG scan order, from CG 0 to
the last CG of the coded region, for transform-coded and transform-skip
blocks alike. The level ring has one read port, which serves the level
stream alone, and the reconstruction ring has one for the reconstruction
stream. Both ports register their address once per macro column, so read
data follows the request by two cycles.

Accountant
----------

The accountant of a lane costs a block while its tiles are written, so its
result follows the block summary by the few CGs still waiting for their
neighbours and the last-position row reads (23 cycles at most in the output
unit testbench) instead of a pass over the ring. It takes every result tile from the lane's write into the
ring, through a queue of four tiles. A result tile carries, beside its
levels and reconstruction, the DQ state of each of its positions. The
output unit keeps the header of every job from the job queue's dispatch
broadcast, because a result tile does not carry it. When the block's first
tile reaches the head of the queue, the accountant reads the four
coefficient rows (the transform-skip row for a transform-skip job) and the
group-flag row of the job's bank and component set from its own copy of the
rate tables, one row per cycle, and keeps them for the block.

A transform-coded CG is costed once it and the CGs right of it and below it
have been written, or lie outside the coded region, because its contexts
need only its own levels, those of the two columns of the CG to its right,
those of the two rows of the CG below it and the group flags of both. In
forward scan order this happens when the tile right of the CG arrives, or,
for a CG in the right column of the region, the tile below it, and the last
CG of the region is costed when it arrives itself. The accountant therefore
keeps the latest tile of each CG row and the two top rows of the latest tile
of each CG column. A tile stays at the head of the queue until the CGs it
completes have been sent to the cost pipeline, at most three and one per
cycle, and then replaces the entries of its row and column. CGs are costed
in scan order, at up to one CG per cycle. A tile that completes a CG waits
until the block's rows have arrived, so the queue fills and the lane's tile
write stalls for a few cycles at the start of a block.

The state set of a position comes from the DQ state in its tile. The tile's
state sequence also steps through CGs that are not coded, but 16 zero levels
return every state to its value, so it agrees with the sequence of section
`Rate`_ at every coded position.

Whether a CG lies below the CG holding the last position is known only when
a later CG with a nonzero level arrives, so two terms are held back:

* the group-flag cost csbf[ctx][0] of every CG without a nonzero level since
  the last CG with one;
* for the latest CG with a nonzero level, its group-flag cost csbf[ctx][1],
  the sig cost of its highest nonzero position and the sig costs of the zeros
  above that position in the CG.

Both are added to R when the next CG with a nonzero level is costed, and
dropped when the block's summary arrives, which adds the last-position cost
instead. The summary's bank, component and block size select the two
last-position rows, which are read from the copy after the summary. Every
other term is added as its CG is costed. A transform-skip CG is costed when
it arrives, because its templates look only left and above. The last CG of
the region is recognized by its coordinates, so the rule of section
`Transform Skip`_ for its flag is applied when it arrives. The reported R is
the sum of section `Rate`_ in every case, because R is a sum of independent
terms.

A block summary is taken once the block's last tile has been costed. A tile
or summary of a job that is abandoned, or whose status is no longer OK, is
discarded by job id, and so is a result that has not yet reached the metric
table. The next block's first tile may follow the summary of the block before
it in the next cycle. Its rows are read after the summary's two rows, and
its CGs enter the cost pipeline once the previous block's rate is final.

Output Unit Interface Rules
---------------------------

The output unit relies on the rules below from the job queue, the
coefficient buffer and the lanes.
Assertions in the output unit check the ones marked as checked.

.. list-table:: Rules at the output unit's internal ports
   :header-rows: 1
   :widths: 70 30

   * - Rule
     - Checked
   * - A job's ring entry shows valid = 0 from the cycle after its retire pulse
       until the entry is allocated again.
     - yes
   * - A retire pulse names the head entry, and only after all three
       stream-done bits are set and no accountant holds the job.
     - yes
   * - A job is dispatched, and its dispatched bit, lane and ring base are
       set, in or before the cycle of its reservation. Reservations fit the
       free space of the lane's ring.
     - at tile writes, and the fit
   * - A cancelled job shows status CANCELLED from the cycle after the cancel
       is decided against commit_o, and a dispatched job whose block ends with
       a length error shows LENGTH_ERROR from the cycle after the block report.
       Its abandon pulse comes in that cycle or later, never for a job of
       status OK.
     - abandon status only
   * - A lane writes every tile of a job's coded region exactly once, in
       forward CG scan order, inside the job's reserved range, and sends the
       job's block summary only after its last tile.
     - tile range and write once
   * - Rate rows are not rewritten while a job of their bank is in flight.
     - no
   * - A job's dispatch, with its header, is broadcast before its first tile.
     - no
   * - A block report on ``blk_joint_valid_i`` names a live job, once in the
       job's life, never in its retirement cycle, and before the job's
       accountant result.
     - yes
   * - E of a joint job is below 2^42, its numerator is never negative, and
       D of a mode-2 job is below 2^44.
     - yes

The commit bit of a job is set combinationally in the first cycle in which
any stream offers a beat of it, and stays set until the job retires. Stream
beats of a job whose status turns to CANCELLED before they are offered are
dropped (tiles) or rewritten as a CANCELLED record (metric), so the job queue
may broadcast the abandon some cycles after the cancel.
