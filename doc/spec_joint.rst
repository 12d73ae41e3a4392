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

Once its joint tiles are stored, a joint job is an ordinary chroma job of the
component it names. The reader, the lanes, traceback, the group decision,
the dequantizer and the rate accountant treat it as a chroma job of its size
in every scan, context, rate row, scaling weight and reconstruction rule. The
job differs from an ordinary chroma job in three places only: its QPs
(section QP Derivation), the joint weight in its inverse lambda and
distortion scale (section Lambda and Cost Scales), and its reported D and J
(section Distortion).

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

The stored joint coefficient is c' = Clip3(-32768, 32767, c). The block's
saturation flag ``sat`` is set when c' differs from c at any position of the
coded region. In mode 2 this happens only at t = 65535, and in modes 1 and 3
whenever c is above 32767 or below -32768. The block's orthogonal total
``orth`` is the sum of u^2 over every position of the coded region. It is
exact and fits ``OrthW`` = 44 bits, because \|u\| is at most 98304 and
1024 x 98304^2 is below 2^44.

The writer pairs a Cb tile with the Cr tile of the same CG, which follows it
on the stream. The pairing and the per-block values never cross a block
boundary (interface, section Block Outcomes).

Joint Tiles
-----------

From its formation on, the joint tile of c' takes the place of the CG's tile
in every rule of the coefficient buffer. The writer stores it at the CG's
raster index, stores its sum of squares (of c') beside it, and forms
``max_mag``, ``any_sig`` and ``last_cg`` of the block from c' against the
job's zero threshold, which comes from the step QP. The held top and first
tiles of a joint block are joint tiles, and the reader presents joint tiles
and totals their sums of squares above the last possible CG as for any
block. ``sat`` and ``orth`` leave the writer with the block report and reach
the output unit through the job queue, which applies them to the job's D and
to its metric beat.
