.. ============================================================================
.. spec_joint.rst : joint Cb-Cr jobs and their coefficients
.. ============================================================================

Joint Cb-Cr Blocks
==================

A joint job quantizes the single residual that VVC codes for both chroma
components of a block when ``tu_joint_cbcr_residual_flag`` is set. The
descriptor's ``joint`` field gives the standard's TuCResMode (1, 2 or 3).
``csign`` gives the picture's CSign, written s below, which is +1 for
``csign`` 0 and -1 for ``csign`` 1. The block on the coefficient stream carries the
Cb and the Cr transform coefficients, and the coefficient writer forms the
joint coefficients from them. The transform is linear, so mode decision can
try every joint mode that the bitstream allows from one pair of transformed
blocks, with no further forward transform.

Once its joint tiles are stored, a joint job runs as a chroma job of the
component it names. The reader, the lanes, traceback, the group decision,
the dequantizer and the rate accountant treat it as a chroma job of its size
in every scan, context, rate row, scaling weight and reconstruction rule. The
job differs from an ordinary chroma job in four places: its QPs (section QP
Derivation), the joint weight in its inverse lambda and distortion scale
(section Lambda and Cost Scales), the remainder kept beside every joint
coefficient so that every decision takes the exact joint value (sections
Remainder and Exact Joint Value), and its reported D and J (section
Distortion).

Modes
-----

The modes are listed below. The reconstruction columns give the decoder's
rule for the two components, with resJoint the joint residual.

.. list-table:: Joint modes
   :header-rows: 1
   :widths: 8 16 20 20 36

   * - Mode
     - ``comp``
     - Cb
     - Cr
     - Prediction
   * - 1
     - 1 (Cb)
     - resJoint
     - s x resJoint / 2
     - intra only
   * - 2
     - 1 (Cb)
     - resJoint
     - s x resJoint
     - intra or inter
   * - 3
     - 2 (Cr)
     - s x resJoint / 2
     - resJoint
     - intra only

An inter block allows mode 2 only, because its joint flag is sent only when
both chroma blocks are coded. Every other combination of mode, component and
prediction is a field error, and so is a joint job on a bank without the
CbCr table (interface, section Validation and Status Codes). Transform skip is
allowed in every mode, with the size limits of any chroma job.

Joint Coefficients
------------------

The writer forms one joint coefficient per position of the coded region. With
a the Cb coefficient and b the Cr coefficient at the position (both signed 16
bits) and s the CSign, the values of the table below are formed. t and u are
exact integers, k is the mode's divisor and wj its joint weight.

.. list-table:: Joint coefficient of each mode
   :header-rows: 1
   :widths: 8 22 22 8 10 30

   * - Mode
     - t
     - u
     - k
     - wj
     - Joint coefficient c
   * - 2
     - a + s b
     - a - s b
     - 2
     - 2
     - sign(t) x floor((\|t\| + 1) / 2)
   * - 1
     - 4a + 2s b
     - a - 2s b
     - 5
     - 5/4
     - sign(t) x floor((\|t\| + 2) / 5)
   * - 3
     - 4b + 2s a
     - b - 2s a
     - 5
     - 5/4
     - sign(t) x floor((\|t\| + 2) / 5)

sign(0) is 0. Mode 2 rounds t / 2 to the nearest integer with halves away
from zero. t / 5 never lies half-way between two integers, so modes 1 and 3
round to the nearest integer. \|t\| reaches 65536 in mode 2 and 196608 in
modes 1 and 3, so \|c\| reaches 32768 and 39322. The division by 5 is a
multiplication by a constant in its own register stage, and it is exact for
every value of \|t\| + 2 up to 196610.

t/k is the least-squares fit of the two components by the mode's
reconstruction rule, and c is t/k rounded to an integer. For any joint reconstruction r of the position, the
squared error of Cb and Cr together, in the transform domain, is
wj (t/k - r)^2 + u^2 / k, and the second term does not depend on any
decision.

The stored joint coefficient is c' = Clip3(-32768, 32767, c). It differs
from c only near the ends of the range. In mode 2 this happens at t = 65535
alone, where c = 32768 is stored as 32767, because t = -65536 gives
c = -32768. In modes 1 and 3 it happens wherever c is above 32767 or below
-32768. The block's orthogonal total ``orth`` is the sum of u^2 over every
position of the coded region. It is exact and fits ``OrthW`` = 44 bits,
because \|u\| is at most 98304 and 1024 x 98304^2 is below 2^44.

The writer pairs a Cb tile with the Cr tile of the same CG, which follows it
on the stream. The pairing and the per-block values never cross a block
boundary (interface, section Block Outcomes).

Remainder
---------

The writer keeps the part of t that the stored coefficient leaves out. At
every position of a joint block's coded region it forms the remainder

   rho = t - k c'

as a signed value of ``JointRhoW`` = 3 bits. rho is 0 at every position of an
ordinary job. Its range and its rule at a clipped position depend on the
mode, as the next table shows.

.. list-table:: Remainder of each mode
   :header-rows: 1
   :widths: 14 16 70

   * - Mode
     - Range of rho
     - Clipped position (c' differs from c)
   * - 2
     - -1 to 1
     - Keeps rho = t - 2c', so t = 65535 gives rho = 1. The block is not
       flagged.
   * - 1, 3
     - -2 to 2
     - Saturated. rho = 0 is stored and the block's ``sat`` flag is set.

In mode 2 rho is 0 where t is even. Where t is odd it is -1 for a positive
t and 1 for a negative t, apart from the clipped position. In modes 1 and 3 every position that is not
saturated stores rho = t - 5c', which lies in -2 to 2 because c is t / 5
rounded to the nearest integer. ``sat`` is set only for a block of mode 1 or
3 with at least one saturated position, and never in mode 2 or for an
ordinary job.

Beside ``orth`` the writer sums the block total P (``psum``) over the coded
region:

   P = sum of (2 k rho c' + rho^2)

P is signed and below 2^30 in magnitude, and it is held in ``PSumW`` = 32
bits. A saturated position adds 0, because its rho is 0, and P is 0 for an
ordinary block. ``sat``, ``orth`` and P start again at the first beat of every
block, like every per-block value.

Exact Joint Value
-----------------

The exact joint value of a position is

   x = c' + rho / k

It equals t / k at every position that is not saturated, and c' at a
saturated one. The sign of x is the sign of t, and x can be nonzero where c'
is 0. For example, in mode 1 with s = +1, a = 0 and b = -1, t is -2, so
c' = 0, rho = -2 and x = -0.4.

Every decision of a joint job is taken on x in the fixed-point form

   xq = 64 c' + jr

with ``XFracW`` = 6 fraction bits. jr is 64 rho / k rounded to the nearest
integer, as the next table gives.

.. list-table:: Fraction term jr
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Job
     - rho = -2
     - rho = -1
     - rho = 0
     - rho = 1
     - rho = 2
   * - Ordinary
     -
     -
     - 0
     -
     -
   * - Mode 2
     -
     - -32
     - 0
     - 32
     -
   * - Modes 1 and 3
     - -26
     - -13
     - 0
     - 13
     - 26

xq / 64 equals x exactly in mode 2 and for an ordinary job, where xq = 64 c.
In modes 1 and 3 it differs from x by at most 0.4 / 64 = 1/160 of a
coefficient unit, which is below 1/64. xq has the sign of t. Where c' is 0,
t equals rho and xq = jr, and elsewhere \|jr\| is below 64. \|xq\| is at
most 64 x 32768 + 26 = 2,097,178, so its magnitude needs ``XMagW`` = 22
bits.

Joint Tiles and Remainders
--------------------------

From its formation on, the joint tile of c' takes the place of the CG's tile
in every rule of the coefficient buffer. The writer stores it at the CG's
raster index, stores its sum of squares (of c') beside it, and forms
``max_mag``, ``any_sig`` and ``last_cg`` of the block from c' against the
job's zero threshold, which comes from the step QP. The held top and first
tiles of a joint block are joint tiles, and the reader presents joint tiles
and totals their sums of squares above the last possible CG as for any
block.

The 16 remainders of a tile are stored beside it, in the same bank and row
of a remainder RAM, and are written and read with the tile. Position i of
the tile (i = 4y + x, as in the coefficient layout) takes bits 3i + 2 to 3i,
48 bits per tile (``JointRhoTileW``). The held top and first tiles keep
their remainders. The reader presents every tile with its remainders
(``rho`` of ``dtq_tile_t``), all zero for an ordinary job.

A job's pages are freed once the reader has read its last tile, long before
the back end runs, so the lane carries each remainder on with its
coefficient. The lane slot issues every coefficient with its rho, and rho
travels through the candidate record, the position header, the survivor
record, traceback's decided items and the group decision's tile to the
dequantizer (sections Lane Operation, Traceback Output and Decided
Positions). A position that traceback emits without a survivor record, in a
CG above the last possible CG, carries rho = 0. Its reconstruction is 0, so
its remainder reaches D through P alone.

``sat``, ``orth`` and P (``dtq_blk_joint_t``) leave the writer with the block
report and go straight to the output unit, which keeps them by job id until
the job's metric is formed (section Distortion).
