.. ============================================================================
.. spec_quant.rst : QP, scaling, dequantization and candidates
.. ============================================================================

Quantizer Parameters and Candidates
===================================

The QP and scaling unit turns each descriptor into the job's quantizer
parameters (``dtq_qparam_t``) once, at admission. The job queue sends the
job's scaling list with its dispatch record. The candidate generator of each
lane derives the scaling weight of every coefficient from that list, turns
the coefficient into a short list of candidate levels with their distortions
in the cost domain, and the dequantizer reconstructs the final levels. The normative parts follow the VVC standard as
described in the VVC quantization article, sections "The reverse quantization
of URQ" and "TCQ decoding process". The encoder parts are defined here.

All arithmetic below is on integers of unlimited width unless a width is
given. ``floor(x / 2^k)`` is an arithmetic right shift, so it rounds towards
minus infinity for negative ``x``. ``round(x)`` of a non-negative rational is
``floor(x + 1/2)``. ``Clip3(lo, hi, x)`` is the usual clamp.

Two shift operators are used on cost-domain values. For an unsigned ``x``
and a signed shift ``s``, ``shl48(x, s)`` is ``min(floor(x * 2^s), 2^48 - 1)``
for either sign of ``s``. It saturates on a right shift as well, where ``x``
can exceed ``2^48`` (section Cost-Domain Distortion). For a signed ``x``,
``shl49s(x, s)`` is ``Clip3(-(2^48 - 1), 2^48 - 1, x * 2^s)`` when ``s >= 0``
and ``floor(x / 2^-s)`` when ``s < 0``.

Constant Tables
---------------

The tables below are constants of the design. The level scale ``a`` is the
normative table. Every other table is derived from it by the formula given,
evaluated exactly at elaboration. In the formulas ``g`` is gamma (0 or 1) and
``m`` is 0..5.

.. list-table:: Constant tables
   :header-rows: 1
   :widths: 14 40 46

   * - Name
     - Definition
     - Use
   * - ``a[g][m]``
     - {40, 45, 51, 57, 64, 72}, {57, 64, 72, 80, 90, 102}
     - Normative level scale
   * - ``A2[g][m]``
     - ``a[g][m]^2``
     - Lambda
   * - ``IA2[g][m]``
     - ``round(2^30 / a[g][m]^2)``
     - Inverse lambda
   * - ``Rho[g][m]``
     - ``round(2^14 * an^2 / a[g][m]^2)``, where ``an = a[g][m+1]`` for
       ``m < 5`` and ``an = 2 * a[g][0]`` for ``m = 5``
     - Distortion scale of DQ jobs
   * - ``RA[g][m]``
     - ``floor(2^24 / a[g][m])``
     - Reciprocal of the step
   * - ``RW[w]``
     - ``floor(2^(19 + sw) / w)`` for ``w`` = 1..255, where
       ``sw = floor(log2(w))``
     - Reciprocal of the weight

A weight of 0 is never loaded by valid firmware. Wherever a weight enters a
reciprocal or a scale (sections Candidate Levels and Cost-Domain
Distortion), a weight of 0 is used as 1.

QP Derivation
-------------

The bit depth ``B``, the chroma QP offsets (Cb, Cr and CbCr) and the
transform-skip minimum QP come from the slice parameters of the job's bank.
``QpBdOffset = 6 * (B - 8)``. The descriptor's ``qp`` is the luma QP of the
quantization group, and the job queue has already checked it against
``-QpBdOffset..63``.

The quantization parameter ``qP`` of an ordinary job is derived as follows.

* Luma: ``qP = qp + QpBdOffset``.
* Chroma: ``qPi = Clip3(-QpBdOffset, 63, qp)``, then ``qPc`` is entry
  ``qPi + QpBdOffset`` of the bank's expanded chroma QP table of the
  component (76 signed entries each for Cb and Cr), and
  ``qP = Clip3(-QpBdOffset, 63, qPc + offset) + QpBdOffset`` with the slice's
  Cb or Cr offset.
* Transform skip, after either of the above: ``qP = Max(qP, ts_min_qp)``.

A joint job has two QPs. The step QP ``qPs`` takes the place of ``qP`` in
every quantizer value below, so it sets ``qp_prime``, the step of the
candidates, the zero threshold and the dequantization. The lambda QP ``qPl``
selects the lambda table entry and sets ``lambda``, the inverse lambda and
the lambda part of the distortion scale (section Lambda and Cost Scales).
For an ordinary job both are ``qP``. The two QPs of each kind of job are
given below, where Qp'Cb and Qp'Cr are the ``qP`` of an ordinary Cb and Cr
job with the same descriptor fields.

.. list-table:: Step and lambda QP
   :header-rows: 1
   :widths: 28 36 36

   * - Job
     - ``qPs``
     - ``qPl``
   * - Ordinary
     - ``qP``
     - ``qP``
   * - Joint mode 1 (``comp`` Cb)
     - Qp'Cb
     - Qp'Cb
   * - Joint mode 2 (``comp`` Cb)
     - Qp'CbCr
     - Qp'Cb
   * - Joint mode 3 (``comp`` Cr)
     - Qp'Cr
     - Qp'Cr

``Qp'CbCr = Clip3(-QpBdOffset, 63, qPcc + cbcr_qp_offset) + QpBdOffset``,
where ``qPcc`` is entry ``qPi + QpBdOffset`` of the bank's CbCr table, with
``qPi`` as for Cb and Cr and ``cbcr_qp_offset`` from the slice parameters.
This is the standard's order: the table is read at the clipped luma QP, the
offset is added to the entry, and the sum is clipped. For example, at 10 bits
with a CbCr entry of 35 at ``qPi`` = 40 and an offset of -2,
Qp'CbCr = Clip3(-12, 63, 33) + 12 = 45. For a transform-skip joint job both
QPs take the minimum, ``qPs = Max(qPs, ts_min_qp)`` and
``qPl = Max(qPl, ts_min_qp)``. The QP unit gets the CbCr entry from the same
chroma-table read as the entry of the job's component
(``cqp_rd_joint_data_o`` of the table store).

Mode 2 takes the lambda of Qp'Cb, not of its step QP, because mode decision
compares the J of a joint job with the J of the same block coded as
separate Cb and Cr jobs, and a bit must cost the same in both.

``qP``, ``qPs`` and ``qPl`` lie in 0..75, and ``qPl`` indexes the lambda
table.

The QP and scaling unit (the QP unit) answers each request twice, and it
can take one request every cycle. Its early answer (``dtq_qp_early_t``) carries ``zero_thr`` and the
header's ``joint`` and ``csign`` exactly 7 cycles after the request. Its full
answer, the whole ``dtq_job_t`` with the same three values, follows exactly
11 cycles after the request. The unit is built from the parts listed below.

.. list-table:: Parts of the QP unit
   :header-rows: 1
   :widths: 20 14 66

   * - Module
     - Stages
     - Content
   * - ``dtq_qp_step``
     - 1 to 7
     - The QPs and Qp'CbCr, ``p``, ``m``, ``pq``, ``mq``, gamma and ``bd``,
       the smallest weight times the level scale, ``R1``, the zero
       threshold and the job header
   * - ``dtq_qp_lambda``
     - 3 to 11
     - The lambda read, its products, lambda, the joint weight,
       ``norm16`` and the distortion scale of mode 2
   * - ``dtq_qp_scale``
     - 1 to 11
     - The two parts above, a hold of 4 stages, and the early and full
       answers
   * - ``dtq_qp_pkg``
     -
     - The constant tables and the two records passed between the parts

The job is a DQ job (``dq = 1``) when its method is DQ and it is not
transform skip. The effective method of a transform-skip job with method DQ or SDH is RDOQ, and
the QP unit writes the effective method into the job header.

The quantizer values are derived from ``qP`` (``qPs`` for a joint job) as
shown in the table below.
``lw`` and ``lh`` are the descriptor's log2 width and height (the transform
size, not the coded region).

.. list-table:: Quantizer values
   :header-rows: 1
   :widths: 18 52 30

   * - Value
     - Derivation
     - Field of ``dtq_qparam_t``
   * - ``p``, ``m``
     - ``floor(qP / 6)``, ``qP mod 6``
     - none
   * - ``gamma``
     - 1 when ``lw + lh`` is odd and the job is not transform skip, else 0
     - ``gamma``
   * - ``bd``
     - ``B + gamma + floor((lw + lh) / 2) - 5``, or 10 for transform skip
     - none
   * - ``qPq``
     - ``qP + dq``
     - ``qp_prime`` holds ``qP``
   * - ``pq``, ``mq``
     - ``floor(qPq / 6)``, ``qPq mod 6``
     - ``shift_p``, ``rem_m``
   * - ``bdq``
     - ``bd + dq``
     - ``bd_shift``
   * - ``e``
     - ``p + 4 - bd``
     - none

Note that gamma is 0 for 4x16 and 32x8 blocks, because 2 + 4 and 5 + 3 are
even. The requirements list these two sizes among the gamma-1 corner cases,
and the derivation above is followed regardless.

The flat scalar step of the job in coefficient units is
``Delta0 = a[gamma][m] * 2^e``, which equals
``16 * a[gamma][m] * 2^p / 2^bd``. The step of a position with weight
``w`` is ``Delta = w * a[gamma][mq] * 2^(pq - bdq)``. For a DQ job this is
the half step of the two quantizers, so the Q0 reconstructions are its even
multiples and the Q1 reconstructions its odd multiples.

Scaling Weights
---------------

A position's weight ``w`` is 16 when the job is transform skip or its
scaling id is 31. Otherwise the weight comes from scaling list ``id`` of the
job's bank, whose matrix is 2x2 for ids 0 and 1, 4x4 for ids 2 to 7 and 8x8
for ids 8 to 27 (``ls = 1, 2, 3``). The weight of the position at column
``x`` and row ``y`` of the block is the matrix entry at column
``floor(x * 2^ls / 2^lw)`` and row ``floor(y * 2^ls / 2^lh)``. For ids 14 to
27 the position (0, 0) takes the list's DC value instead. This is the
nearest-neighbour resampling of the standard, and it applies to every block
size, including those where the matrix is larger than the block in one
dimension. Ids 28 to 30 are reserved and are refused by the job queue.

The weights are supplied per job. The job queue reads the job's whole list
(64 grid weights and the DC value) from the table store in the cycle it
chooses the job, one list per cycle, and sends it beside the dispatch record.
A flat job reads nothing and is sent 16 in every entry. The lane holds the
list once, in the block entry of the slot, from the dispatch until the entry
is free again, and drives the list of the record's entry beside every record
it issues. On a block's set-up record the candidate generator keeps, per slot
and parity, the flat flag, the DC flag (ids 14 to 27) and the shifts
``3 + lw - ls`` and ``3 + lh - ls``. For each
coefficient it takes the matrix column ``floor(8 * x / 2^(3 + lw - ls))`` and
row likewise, selects the grid entry ``8 * row + column`` (or the DC value at
(0, 0)) in the cycle the coefficient is accepted, and carries that weight in
the candidate record, the decided items and the group decision's tile, so
the dequantizer uses the same value. No unit shares a weight port per CG, so
scaling lists do not slow the readers.

Normative Dequantization
------------------------

A level ``q`` at a position with weight ``w`` reconstructs as follows. The
weight is 16 for transform-skip jobs.

* ``dz = q`` for scalar jobs. For DQ jobs ``dz = 2 * q - sgn(q) * (state > 1)``,
  where ``state`` is the position's state.
* ``ls = w * (a[gamma][mq] * 2^pq)``.
* ``recon = Clip3(-32768, 32767, floor((dz * ls + 2^(bdq - 1)) / 2^bdq))``.

The DQ state starts at 0 at the last significant coefficient of the block
and advances through every position in decoding order down to DC, skipped
CGs included as zeros, with ``state = next[state][|q| & 1]`` and
``next = {{0, 2}, {2, 0}, {1, 3}, {3, 1}}``. Positions above the last
significant coefficient carry state 0, which the same rule reproduces
because a zero level keeps state 0. The levels 3, 2, 4, 0, -1 in decoding
order from state 0 reconstruct to 6, 3, 8, 0 and -2 times the DQ step.

Zero Threshold
--------------

The zero threshold ``T`` (``zero_thr``) lets the coefficient writer find the
last possible CG without a multiplier. ``R1`` is the reconstruction magnitude
of the smallest nonzero level with the smallest weight of the job, and
``T = floor((R1 + 1) / 2)``:

* ``wmin`` is 16 for transform-skip and flat jobs, else the list's smallest
  weight, DC included, from the bank.
* ``R1 = Min(32767, floor((wmin * a[gamma][mq] * 2^pq + 2^(bdq - 1)) / 2^bdq))``.

Level 1 of a scalar job and level 1 of the Q1 quantizer of a DQ job both
have ``dz = 1``, so the same formula covers both. A coefficient with
``|c| < T`` quantizes to zero under every method, because its nearest
nonzero reconstruction is at least ``R1``. For a joint job the test is made
on the stored ``c'``. A position with ``|c'| < T`` has ``|x| < T - 1/2``,
below ``R1 / 2``, because mode 2 rounds away from zero and modes 1 and 3
leave at most 0.4 out, so zero is its nearest level as well.

Lambda and Cost Scales
----------------------

Entry ``qPl`` of the bank's lambda table holds ``kappa`` and ``ikappa``, two
U8.24 numbers (32 bits each). The job's Lagrange multiplier is
``lambda = kappa * Delta0^2``, with ``Delta0`` the flat step at ``qPl``, and
``ikappa`` is used for its inverse. The QP unit forms three values from them
with the indices ``g = gamma``, ``ml = qPl mod 6`` and
``el = floor(qPl / 6) + 4 - bd`` (``m`` and ``e`` of ``qP`` for an ordinary
job, not of ``qPq``), and with ``W4``, four times the joint weight: 4 for an
ordinary job, 8 for mode 2 and 5 for modes 1 and 3.

* ``lambda`` (U32.16, 48 bits): ``shl48(kappa * A2[g][ml], 2 * el - 8)``.
* The inverse lambda as mantissa and exponent: ``(ilm, sh) =
  norm16(ikappa * IA2[g][ml] * W4)``, ``inv_lambda_mant = ilm`` and
  ``inv_lambda_exp = sh - 56 - 2 * el``.
* The distortion scale of every job except mode 2: ``(dsm, sh) =
  norm16(ikappa * R * W4)``, where ``R`` is ``2^14`` for scalar jobs and
  ``Rho[g][ml]`` for DQ jobs, ``dist_scale_mant = dsm`` and
  ``dist_scale_exp = sh - 48 - 2 * dq``.
* The distortion scale of mode 2: ``(dsm, sh) =
  norm16(inv_lambda_mant * A2[g][mq])``, with ``mq``, ``pq`` and ``bdq`` of
  the step QP (``rem_m``, ``shift_p`` and ``bd_shift``, after the DQ
  increment), ``dist_scale_mant = dsm`` and
  ``dist_scale_exp = inv_lambda_exp + sh + 2 * (pq - bdq)``.

``norm16(x)`` returns a 16-bit mantissa and a shift with ``x`` close to
``mant * 2^sh``. For ``x = 0`` it returns (0, 0). Otherwise, with
``n = floor(log2(x))``, it returns ``floor(x / 2^(n - 15))`` when
``n >= 15`` and ``x * 2^(15 - n)`` when ``n < 15``, and ``sh = n - 15``.
A zero product of an ordinary job (``W4 = 4``) takes ``sh = 2``, so that
its exponents are those of the rule without the weight. Both exponents are signed 8-bit fields. The inverse lambda is
``ilm * 2^inv_lambda_exp`` and approximates ``wj / lambda``, with the joint
weight ``wj = W4 / 4`` (1 for an ordinary job). The distortion scale
``dsm * 2^dist_scale_exp`` approximates ``wj * Delta^2 / (w^2 * lambda)``,
the cost of a squared error of one step at weight 1, in bits. For ordinary
scalar jobs it is ``ikappa / 256`` exactly, before truncation to the
mantissa. In mode 2 the step comes from ``qPs`` and lambda from ``qPl``, so
the scale is formed from the inverse lambda and the step instead of from
``ikappa``. The multiplication by ``W4`` sits in its own pipeline stage.

Every cost-domain distortion of a job is formed from these fields: the
candidates' costs, the zero distortion and with it the skip edge, the move
costs of sign hiding and the cost binary point. A joint job's decisions
therefore weigh its residual by ``wj``, and they are taken on its exact
joint value (sections Candidate Levels and Cost-Domain Distortion).

The dead-zone offset ``dz_offset`` is the intra or the inter register value
(9 bits, in units of 1/512 of a step), chosen by the descriptor's intra bit
and sampled when the QP unit takes the request.

Cost Binary Point
-----------------

Decisions compare ``J' = R + D / lambda`` in bits as 48-bit unsigned fixed
point with ``fb`` fraction bits. ``fb`` is chosen per job at dispatch from
the block's largest magnitude, the coded-region size and the inverse lambda,
so that the sum of the zero distortions over the coded region stays below
``2^45``:

* ``lm`` is the bit length of ``max_mag`` for an ordinary job and of
  ``max_mag + 1`` for a joint job (0 for 0, else ``floor(log2(n)) + 1`` for
  the value ``n``), so ``lm`` is at most 16.
* ``lr = Min(lw, 5) + Min(lh, 5)``.
* ``fb = Clip3(0, 24, 29 - lr - 2 * lm - inv_lambda_exp)``, where the
  inverse lambda of a joint job holds its weight.

A joint job takes ``max_mag + 1`` because ``|x|`` exceeds ``|c'|`` by up
to 1/2, and the zero distortions grow with it. The lower bound is 0 because
blocks of full-scale coefficients at the lowest QPs need fewer than 8
fraction bits. An example is a 32x32 block at
QP -12 and 10 bits with every coefficient at +-32767 (``lm = 15``).

Rate-table entries are U8.8 bits. A table entry ``e`` is brought into the
cost domain as ``conv(e) = floor(e * 2^fb / 2^8)``, which is ``e`` shifted
left by ``fb - 8`` when ``fb >= 8`` and ``floor(e / 2^(8 - fb))`` (a right
shift) when ``fb < 8``. One bypass bit costs ``2^fb``. The same rule applies
to the signed rate changes of sign hiding, with the right shift rounding
towards minus infinity. The candidate generator exports ``fb``
(``cost_point_o``, 0..24) and the signed ``rate_shift = fb - 8``
(``rate_shift_o``, -8..16, ``CostPointW + 1`` bits) per slot.

Candidate Levels
----------------

The candidate generator takes a coefficient ``c`` (signed 16 bits), its
remainder ``rho`` and its weight ``w``. It works on the fixed-point value
``xq = 64 * c + jr`` of section Exact Joint Value, which is ``64 * c`` for an
ordinary job, where ``rho`` is 0. For a joint job ``c`` is the stored ``c'``,
and ``|xq| / 64`` takes the place of ``|c|``. The magnitude in units of the
position's step is the rational number
``xs = |xq| / (64 * Delta) = |xq| * 2^E / (64 * W)`` with
``W = w * a[gamma][mq]`` and ``E = bdq - pq`` (-7..13). The candidate levels
are derived from ``xs`` exactly, so a value exactly half-way between two
levels is rounded as in real arithmetic. With the integers
``X = |xq| * 2^(E + 7)`` and ``W``, the indices are:

* ``Ls = Min(32767, floor((X + 2^12 * W) / (2^13 * W)))``, which is
  ``round(xs)``;
* ``Lz = Min(32767, floor((X + 16 * dz_offset * W) / (2^13 * W)))``, which
  is ``floor(xs + dz_offset / 512)``;
* ``K0 = Min(32766, floor(X / (2^14 * W)))``, which is ``floor(xs / 2)``;
* ``K1 = Min(32766, floor((X + 2^13 * W) / (2^14 * W)))``, which is
  ``floor((xs + 1) / 2)``.

Distortions and errors use the U17.12 approximation ``v`` of ``xs * 2^12``,
with ``sw = floor(log2(w))``:

* ``M = floor(RW[w] * RA[gamma][mq] / 2^14)``.
* ``sv = 17 + sw + pq - bdq`` (always 4..31).
* ``v = Min(2^29 - 1, floor(|xq| * M / 2^(sv + 6)))``.

Because both tables round down, ``v`` never exceeds ``xs * 2^12``. The design
relies on ``v`` being less than ``2^12 - 1`` below it over the whole input
range, so that an index formed from ``v`` (for example
``floor((v + 2^11) / 2^12)``) is the exact index or one less. The hardware
adds one when the exact integer compare of ``X`` against the next index's
threshold passes. Only the exact indices above are normative.

The candidates depend on the effective method as follows. A candidate
index above 32767 never occurs because of the clamps. A candidate is valid
when its level is at least 1, and it is placed at ``cand[qz][level & 1]``,
where ``qz`` is the quantizer (0 for every scalar job, 0 for Q0 and 1 for Q1
in DQ jobs). The unused entries are invalid. ``r`` is the candidate's
reconstruction in steps.

.. list-table:: Candidates
   :header-rows: 1
   :widths: 16 54 30

   * - Method
     - Levels
     - ``r``
   * - DZ
     - ``Lz``, the only candidate. Zero is allowed only when ``Lz = 0``.
     - the level
   * - RDOQ, SDH
     - ``Ls`` and ``Ls - 1``, and zero
     - the level
   * - DQ, Q0
     - ``K0`` and ``K0 + 1``, and zero
     - ``2 * k`` for index ``k``
   * - DQ, Q1
     - ``K1`` and ``K1 + 1``, and zero
     - ``2 * k - 1`` for index ``k``

Transform-skip jobs follow the row of their effective method. The two DQ
candidates of each quantizer are the reconstruction points on either side of
``xs``, so one is even and one is odd. A value exactly on a boundary takes
the upper pair, as in the examples below for ``xs``:

* RDOQ at ``xs = 2.5``: ``Ls = 3``, candidates 3 and 2.
* Q0 at ``xs = 4``: ``K0 = 2``, reconstructions 4 and 6.
* Q1 at ``xs = 3``: ``K1 = 2``, reconstructions 3 and 5.

The output flag ``zero_ok`` is 0 only
for a DZ coefficient with a nonzero level, and the loop must then take that
level.

Cost-Domain Distortion
----------------------

The distortion of a nonzero candidate is formed in steps and scaled into the
cost domain. For a candidate with reconstruction ``r``:

* ``d = v - r * 2^12`` (S.12) and ``dc = Min(|d|, 2^14 - 1)``.
* ``d2 = floor(dc^2 / 2^12)`` (16 bits).
* ``wn = w * 2^(7 - sw)`` (128..255) and
  ``sp = floor(wn^2 * dist_scale_mant / 2^16)`` (16 bits).
* ``shd = 2 * sw + dist_scale_exp + fb - 10``.
* ``cost = shl48(d2 * sp, shd)``.

The distortion of the zero level is computed from ``xq`` itself:
``dist_zero = shl48(xq^2 * inv_lambda_mant, inv_lambda_exp + fb - 12)``,
where ``xq^2`` is below ``2^43``. Both saturate at ``2^48 - 1``. The product
``xq^2 * inv_lambda_mant`` reaches ``2^59``, so the zero distortion can
saturate where its shift is negative too. An error of four steps or more is counted as
``4 - 2^-12`` steps. This happens only when ``v`` or an index is clamped,
and the candidate is then still the closest one available.

Each candidate also carries its quantization error for sign hiding,
``qerr = Clip3(-2^15, 2^15 - 1, v - r * 2^12)`` (S3.12, 16 bits), and the
zero level carries ``qerr_zero = Min(2^15 - 1, v)``. The lane keeps the error
of the chosen level with the decision and passes it to the group decision
(section Sign Data Hiding).

Every value of this section and of section Candidate Levels is therefore
taken on ``x`` for a joint job: the candidates, their costs and errors, the
zero distortion and with it the skip edge and the group zero-out. For an
ordinary job ``xq = 64 * c``, so ``xs = |c| * 2^E / W``,
``v = Min(2^29 - 1, floor(|c| * M / 2^sv))`` and
``dist_zero = shl48(c^2 * inv_lambda_mant, inv_lambda_exp + fb)``, bit for
bit, and the ordinary job's results do not depend on the remainder path.

Candidate Record
----------------

The candidate generator answers every record with one ``dtq_cand_rec_t``
exactly 10 cycles after it takes it, and it never stalls. It forms ``|xq|``
in its first stage and squares it in the second. The third stage multiplies
``|xq|`` by the step reciprocal and the square by the mantissa of the
inverse lambda. The fourth sums the partial products of the zero
distortion, and the fifth shifts the sum into the cost domain. Its per-block
registers are held per slot and block parity. A block's set-up record writes
them from the job's dispatch record, whose block summary the lane slot has
taken from the block report by then, and the block's first coefficient may
follow it two cycles later, on the slot's next issue turn. A set-up never
affects records of the other parity (section Block Turnover of the trellis
specification). Invalid candidate entries have every field 0.
The record's fields are listed in the table below.

.. list-table:: Candidate record
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Content
   * - ``slot``, ``job``
     - 1, 5
     - Lane slot and job id of the coefficient
   * - ``scan_pos``, ``pos_x``, ``pos_y``
     - 10, 5, 5
     - Global scan position and coordinates, as taken
   * - ``cg_first``, ``cg_last``, ``blk_last``
     - 1 each
     - Position flags, as taken
   * - ``coef``, ``rho``, ``weight``
     - 16, 3, 8
     - Coefficient, remainder and weight, as taken
   * - ``cand[qz][par]``
     - 4 x 80
     - ``valid``, ``level`` (15 bits), ``cost`` (48 bits), ``qerr``
       (signed 16 bits)
   * - ``dist_zero``
     - 48
     - Cost-domain distortion of the zero level
   * - ``qerr_zero``
     - 16
     - Quantization error of the zero level
   * - ``zero_ok``
     - 1
     - Zero level allowed
