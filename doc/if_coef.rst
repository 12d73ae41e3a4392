Coefficient Port
================

The forward transform delivers each block's coefficients on a 256-bit
AXI4-Stream. The coefficient buffer pairs every block with the oldest job that
is still waiting for one, stores its tiles in pages of a banked 16,384-entry
SRAM, and summarizes the block for dispatch. The lane readers later fetch the
tiles in processing order. This section gives what a transform source and a
testbench see at the port and the rules that decide what happens to every
beat.

Signals
-------

The port signals are listed below. The port follows the AXI4-Stream transfer
rules stated in the overview.

.. list-table:: Coefficient port signals
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``coef_tvalid_i``
     - in
     - 1
     - Beat valid
   * - ``coef_tready_o``
     - out
     - 1
     - Beat accepted in this cycle if TVALID is also high
   * - ``coef_tdata_i``
     - in
     - 256
     - One 4x4 coefficient group (tile)
   * - ``coef_tid_i``
     - in
     - 8
     - Tag of the descriptor that the block belongs to
   * - ``coef_tlast_i``
     - in
     - 1
     - High on the last beat of a block
   * - ``coef_tuser_i``
     - in
     - 1
     - High on the first beat of a block

Tile Format
-----------

A beat carries one coefficient group (CG) of 4x4 coefficients. Element i of
the CG is the coefficient at column x and row y inside the CG, with
i = 4y + x, and it occupies the bits below.

.. list-table:: Tile layout
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Element
     - Content
   * - 16i+15 : 16i
     - i = 4y + x
     - Signed 16-bit coefficient, two's complement

A block covers the coded region of min(W,32) by min(H,32) coefficients, which
is cgs_w = min(W,32)/4 CGs wide and cgs_h = min(H,32)/4 CGs high. Its CGs are
sent in raster order, so beat k of the block (counting from 0) holds the CG at
cg_x = k mod cgs_w and cg_y = k div cgs_w. A block has exactly cgs_w x cgs_h
beats, from 1 (4x4) to 64 (32x32 and larger).

The block of a joint job carries both chroma components of its coded region
and has twice the beats, from 2 to 128. For each CG in raster order the Cb
tile is sent and then the Cr tile, so beat 2t holds the Cb coefficients and
beat 2t + 1 the Cr coefficients of the CG at raster index t. The writer holds
each Cb beat until the Cr beat of the same CG arrives, forms the joint tile
from the two (specification, section Joint Cb-Cr Blocks) and stores only the
joint tile, with the remainder of each of its positions beside it.

Blocks
------

A block starts with a beat that has TUSER high and ends with a beat that has
TLAST high. A one-beat block has both on the same beat. Every beat of a block
carries the job's tag in TID. A joint block has TUSER on its first Cb beat
and TLAST on its last Cr beat. The source sends one block per accepted
descriptor, in descriptor order, including blocks of descriptors that complete
with an error status or are cancelled.

The writer keeps the jobs announced by the job queue in a queue of 32 entries
and matches blocks in that order. When a beat with TUSER high arrives and no
job is waiting, the beat is held (TREADY low) until one is. The beat is then
compared with the oldest waiting job:

* If TID equals the job's tag, the block belongs to that job. The job leaves
  the queue when its block ends. TID is compared on the first beat only, for
  a joint block as for any other.
* If TID differs, the block is dropped and ``tid_mismatch_o`` pulses for one
  cycle. The job stays first in the queue and waits for the next block.

In the cycle after it takes the first beat of a matched block, the writer
pulses ``blk_start_valid_o`` with the job id, so the job queue can dispatch
the job while the block streams in. Beats of a matched block are stored by
their raster CG index. A beat with TUSER low that arrives outside a matched
block is discarded without an event. This covers the rest of a dropped block,
the tail of a block cut by a reset, and beats that follow the end of a long
block (section Block Outcomes).

Block Outcomes
--------------

The outcome of every matched block is reported once, in block order, with
``blk_done_len_err`` and the block summary. ``blk_done_valid_o`` is high 4
cycles after the cycle in which the block ends (the cycle of its last beat, or
of the TUSER beat that closes it), for joint blocks as for the others. The
report goes to the job queue, and to every lane and the output unit unless
it carries a length error, so no lane ever requests the tiles of a block
with a length error. The
outcomes are listed below. L is the block's length in beats, cgs_w x cgs_h
for an ordinary job and 2 x cgs_w x cgs_h for a joint job. Beats are counted
from 1, and a dropping job is one that the job queue announced with its drop
flag set or that received a cancel-free before its block ended.

.. list-table:: Block outcomes
   :header-rows: 1
   :widths: 34 22 16 28

   * - Case
     - Block ends at
     - Length error
     - Pages
   * - L beats, TLAST on beat L
     - beat L
     - no
     - kept for the lane
   * - TLAST on beat k < L (short block)
     - beat k
     - yes
     - returned
   * - No TLAST on beat L (long block)
     - beat L
     - yes
     - returned
   * - TUSER high on a later beat before TLAST
     - the beat before it
     - yes
     - returned
   * - Dropping job, any length
     - TLAST, or the beat before the next TUSER
     - no
     - returned

After a long block ends at beat N, its remaining beats are discarded up to and
including TLAST, because none of them has TUSER high. A beat with TUSER high
inside a matched block is not consumed in the cycle that ends the block. It
is taken in a later cycle as the first beat of the next block and matched
against the next waiting job. Each length error pulses ``len_error_o`` for
one cycle. Blocks of dropping jobs are consumed without a length check and
without taking pages.

In a joint block the odd beats are Cb beats. A block that ends on a Cb beat,
by TLAST on an odd beat k < L or by a TUSER beat that follows a Cb beat, is a
short block and a length error. The held Cb beat and any joint tile still
being formed belong to their block alone. They are discarded whenever the
block ends, whatever its outcome, and never pair with a beat of another
block. Every per-block value (``max_mag``, ``any_sig``, ``last_cg``, the
orthogonal total, the remainder total and the saturation flag) starts again
at the first beat of each block.

Reset and Resynchronization
---------------------------

After a reset the writer discards every beat until one with TUSER high, so
the rest of a block that was cut by the reset is never taken as a new block.
A held Cb beat and a joint tile in flight are lost with the reset.
The same rule holds between blocks, so the rest of a dropped block is
discarded as well. A reset empties the job queue, returns every page, clears
the block summary and returns every reader to idle. Tile records in flight
at the reset are lost.

``coef_tready_o`` is low while ``rst_ni`` is low and in the first cycle after
the reset is released.

Back-pressure
-------------

The writer accepts one beat per cycle whenever the beat can be placed.
``coef_tready_o`` is low only in the following cases:

* in reset and in the first cycle after it;
* a beat with TUSER high arrives and no job is waiting;
* a beat with TUSER high arrives inside a matched block, for the one cycle in
  which that block is ended.

Joint blocks add no case, and their beats are taken at one per cycle like
any other.

The job queue admits a job only when the buffer holds enough free pages for
its whole block, so a page is always free when the writer needs one. Should a
page be missing, the writer holds the beat that needs it, and an assertion
reports the fault.

Block Summary
-------------

While a block is stored, the writer tracks three values that it reports in
``dtq_blk_info_t`` with the block's outcome. They are listed below. The zero
threshold T is the job's ``zero_thr`` from the QP and scaling unit.

.. list-table:: Block summary fields
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Width
     - Value
   * - ``max_mag``
     - 15
     - Largest \|c\| in the block, saturated to 32767 (a coefficient of
       -32768 reports 32767)
   * - ``any_sig``
     - 1
     - High if some coefficient has \|c\| >= T
   * - ``last_cg``
     - 6
     - The highest CG scan index holding a coefficient with \|c\| >= T, or 0
       if ``any_sig`` is low

The CG scan index follows the up-right diagonal order over the cgs_w by cgs_h
grid: diagonals d = cg_x + cg_y in rising order, and cg_y from high to low
inside a diagonal. Beside each tile the writer stores the tile's sum of
squares, the sum of c^2 over its 16 coefficients (35 bits, exact), and its
16 remainders (48 bits, zero for an ordinary job). Outcomes other than the
first row of the table above report a zero summary.

For a joint block every value above, the sums of squares included, is formed
from the stored joint coefficients c' and not from the Cb or Cr input. The
writer also reports the block's joint summary (``dtq_blk_joint_t``) on
``blk_done_joint_o``, valid with ``blk_done_valid_o``, which the output unit
takes for every report without a length error. Its fields are listed below.
Every field is zero for an ordinary block, and for a joint block with any
outcome other than the first row of the table of section Block Outcomes.

.. list-table:: Joint summary fields
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Width
     - Value
   * - ``sat``
     - 1
     - High if the block is of mode 1 or 3 and its joint coefficient was
       saturated (clipped to 16 bits) at some position of the coded region.
       Never high in mode 2.
   * - ``orth``
     - 44 (``OrthW``)
     - The orthogonal total, the exact sum of the orthogonal numerator u^2
       of the specification over every position of the coded region
   * - ``psum``
     - 32 (``PSumW``), signed
     - The remainder total P, the exact sum of 2 k rho c' + rho^2 of the
       specification over every position of the coded region

Page Credits
------------

The buffer holds 64 pages of 16 tiles. A job that is announced without the
drop flag needs ceil(N/16) pages, from 1 to 4, with N = cgs_w x cgs_h the
tiles of its coded region (a joint job stores N tiles from its 2N beats),
and the job queue counts them
as taken when it admits the job. The buffer returns exactly that many credits
for every such job through ``pages_freed_valid_o`` and
``pages_freed_count_o``, which give the credits returned in each cycle:

* when the block ends with a length error, or while the job is dropping, all
  its credits return at the end of the block, whether or not the pages were
  taken;
* otherwise the job holds its pages, and they return once, either when its
  reader has read its last tile or when ``cancel_free_valid_i`` names the
  job, whichever comes first.

A cancel-free that names a job whose block has not ended makes the job
dropping, and its credits return at the end of its block. A cancel-free for a
job that holds no pages and has no block pending is ignored. Jobs announced
with the drop flag carry no credits. A job that the job queue cancels before
it announces the block must be announced with the drop flag, and its credits
are the job queue's to restore.

Tile Reads
----------

Each lane has one reader with a context per lane slot. A read request names
the slot and the job, and it must be sent only after the job's block has been
reported without a length error. The reader accepts it when that slot's
context is idle, which is once the last record of the slot's previous job has
been taken. The reader then presents the job's tiles on the slot's tile port,
one ``dtq_tile_t`` record per tile, in the order below.

* Reverse scan (every job without transform skip). The reader walks the CG
  scan from N-1 down to 0. The tiles above ``last_cg`` are read only for their
  sums of squares, and the tiles from ``last_cg`` down to 0 are presented.
* Forward scan (transform-skip jobs). Every tile of the coded region is
  presented, from 0 up to N-1, whatever ``last_cg`` is, and ``skipped_sumsq``
  is zero.
* Empty block (``any_sig`` low). Every tile is read for its sum of squares,
  and one record is presented with ``first`` and ``last`` high, ``cg_scan``,
  ``cg_x`` and ``cg_y`` zero, and every coefficient zero. The lane
  recognises it by ``any_sig`` low in its own request.

The record fields are set as listed below.

.. list-table:: Tile record fields
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``job``
     - Job id of the request
   * - ``cg_scan``, ``cg_x``, ``cg_y``
     - Scan index and raster position of the CG
   * - ``first``, ``last``
     - High on the first and on the last record of the job
   * - ``skipped_sumsq``
     - On the first record, the total of the sums of squares of every tile
       above ``last_cg`` (every tile of an empty block, none of a
       transform-skip block that is not empty). Zero on other records.
   * - ``coef``
     - The stored tile, in the input layout
   * - ``rho``
     - The stored remainders of the tile, position i = 4y + x in bits
       3i + 2 to 3i as a signed 3-bit value (``JointRhoW``). Zero for an
       ordinary job and in the record of an empty block.

Every tile above ``last_cg`` costs one SRAM read before the first record, so
the first record of a sparse block waits at least one cycle for each of them.
The reader returns the job's pages once its last tile has been read from the
SRAM. A reader keeps presenting the tiles of a job that has been cancelled.
The lane discards them, and after a cancel-free the stored data may already
belong to a later block.

The report leads the write of the block's last tile into the SRAM by two
cycles, so a reader issues no SRAM read for a job until the writer has
written the job's last tile. Two tiles of the latest block that ended
without a length error are also held in registers beside the SRAM, its top
tile (CG N-1, the last input beat) and its first tile (CG 0, the first input
beat). When a reader accepts a request for a dense block (``any_sig`` high,
``last_cg`` = N-1, no transform skip) whose top tile is still held, or for a
transform-skip block that is not empty whose first tile is still held, it
presents that tile in the next cycle without an SRAM read, and reads the
remaining tiles from the SRAM. For a joint block the held tiles are joint
tiles and keep their remainders, and its last input beat is its last Cr
beat, from which the cycle counts below are taken. A lane slot that takes
the report in cycle r sends its request in cycle r+1, so with the slot idle
the block's first tile is presented 6 cycles after its last input beat, and
its first loop position issues at most 8 cycles after that beat. Each
register holds the tile of one block, and a block that ends whole replaces
both. When another block ends within those cycles, the first tile therefore
comes from the SRAM instead, after the write, and the first loop position is
later. A block that ends with a length error or is dropped leaves both
registers as they were.

The tile record carries no scaling weights. The job's scaling list reaches
the lane with its dispatch record, and the lane's candidate generator derives
the weight of each position from it. A slot issues an SRAM read for a
presented tile only while fewer than two of its records are in flight, so
every response has room when it arrives.

SRAM Arbitration
----------------

The SRAM has four banks. A bank is a tile RAM, a sum-of-squares RAM and a
remainder RAM (256 rows of 48 bits) that share one address and are accessed
together. Tile t of a job (its raster CG
index) is stored in entry t div 16 of the job's page list. With P the
physical page of that entry, the tile sits in row 4P + (t mod 16) div 4 of
bank (t mod 4) XOR (P mod 4). The writer takes its bank in every cycle in
which it stores a tile, so it never waits. In the other banks, and in that
bank in the writer's idle cycles, the readers are served in round-robin
order, one read per bank and cycle, and the two slots of a reader take turns.
Consecutive tiles of a block fall in different banks, and the page term
spreads a run of one-tile blocks over the banks when their pages differ in
the two low bits. A run of one-tile blocks stored in pages that agree in those
bits keeps one bank busy for as long as it lasts.
