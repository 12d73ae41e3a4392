.. ============================================================================
.. spec_sdh.rst : group decision and sign data hiding
.. ============================================================================

Group Decision and Sign Data Hiding
===================================

The group decision unit of each lane receives the decided levels from
traceback, eight positions per beat in forward scan order and two beats per
CG, starting at CG 0 and ending at the last CG of the coded region in scan
order. It takes the block's header together with the block's first beat,
collects each CG, applies the sign-hiding fix-up to SDH jobs, records the
block's last position and nonzero count, and hands the CG to the
dequantizer as one tile in raster order.

Flow Control
------------

The beat and header inputs are ready on internal state alone, so no
combinational path runs from ``tile_ready_i`` (or any other input) to
``beat_ready_o`` or ``hdr_ready_o``. With the output always ready the unit
takes one beat every cycle and finishes one CG every two cycles. The move
costs, the compare of the moves and the fix-up run in a pipeline that never
stalls. A CG takes a tile entry with its first beat and frees it when the
dequantizer takes its tile. The first beat of a CG is refused while every
entry is in use, and the first beat of a block also needs a place in the
header queue. The second beat of a CG is never refused. The header and the
first beat of a block are transferred in the same cycle, so ``hdr_ready_o``
equals ``beat_ready_o`` while a first beat is expected, and ``hdr_valid_i``
must be raised only with that beat. Every block in the header queue holds a
tile entry, except a block whose earlier tiles have all left while its next
CG is still to come, and that block is then alone in the queue. The queue
therefore never needs more places than there are entries.

The dequantizer takes one tile every two cycles and reconstructs eight
positions per cycle. It accepts a tile only while it holds a credit for the
result tile and, for the last tile of a block, a place for the block
summary, so its own pipeline never stalls either. A result tile goes
straight to the output when no earlier one is waiting.

The figures of both units are listed in the table below. Latencies are
counted from the cycle in which the named transfer takes place to the first
cycle in which the output is offered, with every output ready. They are
checked by the unit testbenches ``tb_group_dec`` and ``tb_dequant``
(``make test-unit``).

.. list-table:: Flow-control figures
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Group decision tile entries
     - 5
   * - Group decision header queue
     - 5 blocks
   * - Second beat of a CG to its tile
     - 8 cycles
   * - Dequantizer result credits
     - 3 tiles
   * - Dequantizer block summaries
     - 5 blocks
   * - Tile taken to its result tile
     - 5 cycles
   * - Last tile of a block taken to its summary
     - 8 cycles

Five entries are the fewest with which a beat every cycle is never refused,
because a CG holds its entry for ten cycles at one CG every two cycles.
Three result credits and five summary places let the dequantizer take a
tile every two cycles with blocks of a single CG.

Decided Positions
-----------------

Each decided position carries the fields listed in the table below. The
lane fills them from the path that traceback follows.

.. list-table:: Decided position (``dtq_decided_t``)
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Content
   * - ``coef``
     - 16
     - Stored coefficient (c' of a joint job), 0 for CGs above the last
       possible CG
   * - ``rho``
     - 3
     - Signed remainder of the position (section Remainder), 0 for an
       ordinary job and for CGs above the last possible CG
   * - ``weight``
     - 8
     - Scaling weight of the position
   * - ``level``
     - 16
     - Signed level of the path, with the sign of x
   * - ``state``
     - 2
     - DQ state of the position, 0 above the last significant coefficient
       and for scalar jobs
   * - ``rate_up``, ``rate_down``
     - 16 each
     - Signed S7.8 rate change, in bits, of raising or lowering the
       magnitude by one in the path's contexts, for SDH jobs
   * - ``qerr``
     - 16
     - Quantization error of the chosen level, ``qerr`` of the chosen
       candidate or ``qerr_zero`` (section Cost-Domain Distortion)

A beat (``dtq_decided_beat_t``) carries eight positions, its CG's scan index
and coordinates, the half (0 or 1, scan positions ``8 * half`` to
``8 * half + 7`` of the CG), the CG's coded flag from the path and the
block-last flag. The first beat of a block is the one with CG scan index 0
and half 0. The header (``dtq_blk_hdr_t``) holds the job's dispatch
record and the reader's total of the sums of squares above the last
possible CG, and is taken in the same cycle as that beat.

The tile handed to the dequantizer (``dtq_cg_tile_t``) holds, for each of
its 16 positions in raster order, the coefficient, its remainder, the
weight, the level after the fix-up and the DQ state. The remainder of
position i takes bits 3i + 2 to 3i of the tile's ``rho`` field, as in the
coefficient buffer. The dequantizer sums
the block's E and, for a joint job, its Q (section Distortion) and sends
both in the lane's block summary (``distortion`` and ``qsum`` of
``dtq_blk_done_t``).

Last Position and Counts
------------------------

Every CG is checked after the fix-up. A CG whose coded flag is 0 must hold
only zeros. The block's last position is the nonzero position with the
highest global scan position, and its coordinates are reported as
``last_x`` and ``last_y`` in the block summary. ``nonzero`` is the number of
nonzero levels in the block and ``any_nonzero`` is set when it is not 0.
Both are taken after sign hiding. A block without nonzero levels reports
``last_x = last_y = 0``.

Parity Condition
----------------

Sign hiding applies to SDH jobs only. Within a CG, let ``f`` and ``l`` be
the lowest and the highest scan position holding a nonzero level, and let
``S`` be the sum of the magnitudes of the CG. The sign of the level at ``f``
is hidden when ``l - f > 3``. The hidden sign is positive when ``S`` is even
and negative when ``S`` is odd. When ``l - f > 3`` and the parity of ``S``
does not match the sign of the level at ``f``, the unit changes exactly one
magnitude by one. A CG with ``l - f`` exactly 3 is left alone.

Moves
-----

A move raises (up) or lowers (down) the magnitude of one position by one and
keeps its sign. A raised zero takes the sign of the position's exact value.
It is negative when ``c < 0``, or when ``c = 0`` and ``rho < 0``, and
positive otherwise. For an ordinary job ``rho`` is 0, so this is the sign of
the coefficient. For a joint job it is the sign of x, which can be nonzero
where ``c'`` is 0. In mode 1 with s = +1, a = 0 and b = -1, ``c' = 0`` and
``rho = -2``, so x = -0.4 and the raised zero becomes -1. The moves allowed
at a position ``k`` with magnitude ``n`` are listed in the table below. The
rows follow the special cases of the VVC quantization article, section on
the encoder optimization of sign data hiding.

.. list-table:: Allowed moves
   :header-rows: 1
   :widths: 28 14 58

   * - Position
     - Move
     - Condition
   * - any ``k`` with ``n >= 1``
     - up
     - ``n < 32767`` (case E)
   * - any ``k`` with ``n >= 2``
     - down
     - always
   * - ``k = l``, ``n = 1``
     - down
     - never (case A)
   * - ``k = f``, ``n = 1``
     - down
     - only if ``l - f2 > 3`` and the sign of the level at ``f2`` matches
       the parity of ``S - 1``, where ``f2`` is the next nonzero position
       above ``f`` (case B)
   * - ``f < k < l``, ``n = 1``
     - down
     - always (case D)
   * - ``f < k < l``, ``n = 0``
     - up
     - always (case C)
   * - ``k < f`` or ``k > l``, ``n = 0``
     - none
     -

Every allowed move fixes the parity, because it changes ``S`` by one and
either keeps the level at ``f`` or satisfies case B. The last nonzero level
can always move up or down, so a move always exists.

Move Cost
---------

The cost of a move is its change in distortion plus its change in rate, in
the job's cost domain with ``fb`` fraction bits (section Cost Binary Point).
The unit forms ``fb`` from the job's header as the candidate generator does,
from ``max_mag + 1`` for a joint job.
The distortion change is formed in steps from the chosen level's error,
because moving a level by one changes ``(v - r)^2`` by ``1 - 2 * (v - r)``
upwards and ``1 + 2 * (v - r)`` downwards. ``qerr`` comes from ``v``, which
is taken on x for a joint job, so the move costs are too, in fields of the
same width. For DQ jobs the step would differ, but sign hiding is never
applied to them. With ``sp`` and ``shd``
of the position (section Cost-Domain Distortion):

* ``xu = 2^12 - 2 * qerr`` and ``xd = 2^12 + 2 * qerr`` (signed).
* ``du = shl49s(xu * sp, shd)`` and ``dd = shl49s(xd * sp, shd)``.
* ``cost_up = du + conv(rate_up)`` and ``cost_down = dd + conv(rate_down)``,
  signed, where ``conv(r) = floor(r * 2^fb / 2^8)`` is the table-entry
  conversion of section Cost Binary Point applied to a signed value. It is a
  left shift by ``fb - 8`` when ``fb >= 8`` and an arithmetic right shift by
  ``8 - fb``, rounding towards minus infinity, when ``fb < 8``.

The move with the smallest cost is applied. Ties go to the lowest scan
position, and at one position to the up move. The zero-level distortion of
the trellis (``dist_zero``) is not used here, so a move to or from zero is
costed in steps like every other move.
