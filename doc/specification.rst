=========================================
Dunbar-TQ Functional Specification
=========================================

.. sectnum::

Design
======

Dunbar-TQ quantizes one VVC transform block per job. A job's descriptor names
the block size, the colour component, the luma QP of its quantization group,
intra or inter prediction, transform skip, the scaling list, the method and
the table set. Its coefficients arrive as 4x4 coefficient groups (CGs) in
raster order over the coded region, which is min(W, 32) by min(H, 32). The
job is quantized by one of six lanes and returns its levels, its
reconstruction and a metric record, in issue order with every other job.

The methods are listed in the table below. A slice chooses dependent
quantization or sign hiding, and each job carries its slice's choice in its
method field, so the two never meet in one job.

.. list-table:: Methods
   :header-rows: 1
   :widths: 12 10 78

   * - Method
     - Code
     - Behaviour
   * - DZ
     - 0
     - Dead-zone scalar quantization with the offset register of the job's
       prediction type. The rate of the result is still reported.
   * - RDOQ
     - 1
     - Scalar quantization with rate-distortion optimized level tuning, CG
       zero-out and last-position choice.
   * - SDH
     - 2
     - RDOQ followed by the sign-hiding parity fix-up of every CG.
   * - DQ
     - 3
     - Dependent (trellis-coded) quantization with the four-state machine
       and the encoder's uncoded state.

Transform-skip jobs use scalar quantization in every method, because
transform-skip residual coding has neither dependent quantization nor sign
hiding. A transform-skip DQ or SDH job is quantized as RDOQ.

A joint Cb-Cr job quantizes the one residual that codes both chroma
components of a block. Its coefficient block carries the Cb and the Cr
coefficients, the coefficient writer combines them into one joint block,
and the job then runs as a chroma job of the component that codes the
residual, with its own QPs and a weight on its distortion. The rounding
remainder of every joint coefficient travels beside it, so the decisions and
the reported D take the exact joint value (section Joint Cb-Cr Blocks).

Each lane holds two jobs at once and alternates between them every cycle.
Its add-compare-select loop is two register stages deep, so each job
advances one coefficient every other cycle and the lane retires one
coefficient per cycle. The CG reader of the coefficient buffer feeds a lane
from the last possible CG down to CG 0. The candidate generator forms the
candidate levels of each coefficient with their distortions, the rate
estimator supplies the rate of every edge from the survivor's template, and
the loop keeps the best path into every state. Traceback recovers the chosen
levels, the group decision applies sign hiding, and the dequantizer
reconstructs the coefficients and accumulates the distortion. The output unit
recomputes the rate from the final levels and sends the three streams.

Decisions use estimates in a 48-bit rate-domain cost. The reported D, R and
J are recomputed exactly from the final levels, so they never depend on the
approximations that steered the decisions.

The sections that follow give every rule that the reference model needs to
reproduce the outputs bit for bit. The normative parts (dequantization, the
state machine and the QP derivation) follow the VVC standard as described in
the VVC quantization article. Every encoder decision, including each
tie-break, is defined here.

.. include:: spec_joint.rst

.. include:: spec_quant.rst

.. include:: spec_trellis.rst

.. include:: spec_sdh.rst

.. include:: spec_accounting.rst
