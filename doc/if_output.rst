Output Streams
==============

Overview
--------

Every job returns its results on three AXI4-Streams: the level stream to the
residual coder, the reconstruction stream to the inverse transform and the
metric stream to mode decision. Each stream walks the jobs in issue order on
its own, so back-pressure on one stream does not hold the others directly. A
job retires, and frees its job-ring entry and its result-ring space, only
when all three streams have finished with it. A stalled stream therefore
holds the others back once the job ring or the result ring of a lane is
full.

The streams share the signal set listed below. ``x`` stands for ``lvl``,
``rec`` or ``met``.

================ ===== ===== ===============================================
Signal           Dir   Width Content
================ ===== ===== ===============================================
``x_tvalid_o``   out   1     Beat valid
``x_tready_i``   in    1     Sink ready
``x_tdata_o``    out   256   Tile or metric record
``x_tid_o``      out   8     Tag of the job the beat belongs to
``x_tlast_o``    out   1     Last beat of the job
================ ===== ===== ===============================================

A transfer takes place in a cycle where TVALID and TREADY are both high. Once
TVALID is high, it stays high and TDATA, TID and TLAST stay stable until the
transfer. TVALID never depends on TREADY.

Tile Streams
------------

Tile Format
~~~~~~~~~~~

The level and reconstruction streams carry one 4x4 coefficient group (CG)
per beat, in the same format as the coefficient input. Element i = 4y + x of
the CG, with x the column and y the row inside the CG, sits in TDATA bits
[16i+15:16i] as a signed 16-bit two's complement value. A level beat holds
the quantization levels of the CG, and a reconstruction beat holds the
reconstructed coefficients, each clipped to -32768..32767.

Beat Order
~~~~~~~~~~

A job with status OK sends cgs_w x cgs_h beats on each tile stream, where
cgs_w = min(W, 32) / 4 and cgs_h = min(H, 32) / 4. The beats cover the coded
region in raster order of CGs, so beat k carries the CG at cg_x = k mod cgs_w
and cg_y = k div cgs_w. TID is the job's tag on every beat, and TLAST is high
on beat cgs_w x cgs_h - 1 only. Coefficients outside the coded region of a 64
by N or N by 64 block are zero by definition and are never sent.

A joint job sends one block on each tile stream, of cgs_w x cgs_h beats like
any job of its size: the joint levels, and the joint reconstruction at the
job's step QP. The inverse transform derives the Cb and Cr residuals from
the joint residual by the job's mode and CSign, as the standard's decoder
does.

The beats of one job follow the beats of the job issued before it, on each
stream. The two tile streams carry the same CGs in the same order but are not
aligned with each other. A sink may take the whole reconstruction of a job
before the first level beat of that job is taken, and the reverse.

A lane writes a job's CGs in forward diagonal scan order, CG 0 first. The
streams send each CG as soon as it and every CG before it in raster order
have been written, so the last beat of a job follows the last CG of its
traceback by a few cycles.

Jobs Without Tiles
~~~~~~~~~~~~~~~~~~

Jobs with an error status and cancelled jobs send no beat on either tile
stream.

Metric Stream
-------------

Metric Record
~~~~~~~~~~~~~

Every job sends exactly one metric beat, in issue order, whatever its status.
TID is the job's tag and TLAST is always high. TDATA holds a ``dtq_metric_t``
record, laid out in the table below.

============ ========= ======================================================
Bits         Field     Content
============ ========= ======================================================
7:0          tag       Job tag, equal to TID
11:8         status    Completion status (section Status Codes)
22:12        nonzero   Number of nonzero levels in the coded region
27:23        last_x    Column of the last significant coefficient
32:28        last_y    Row of the last significant coefficient
33           any_nz    At least one nonzero level
81:34        dist      D, unsigned integer
113:82       rate      R in bits, unsigned with 8 fraction bits
177:114      cost      J, unsigned with 8 fraction bits
179:178      joint     Joint Cb-Cr mode of the job, 0 for an ordinary job
180          sat       A mode 1 or 3 joint coefficient was saturated to 16 bits
255:181      reserved  Zero
============ ========= ======================================================

The last significant coefficient is the last nonzero level in forward scan
order (section Scan Orders of the specification). For a job
whose levels are all zero, last_x and last_y are zero. D, R and J are defined
in the specification, section Accounting. D of a joint job without sat is
the squared error of both chroma components together in the transform
domain, floored. With sat set, D is a lower bound on that error (section
Distortion of the specification), so mode decision should not compare it as
exact. Mode 2 never sets sat.

Status Codes
~~~~~~~~~~~~

The status codes are listed below. Only status OK carries a nonzero D, R, J,
count, position, joint or sat. Every other status reports all of them as
zero.

===== =============== ======================================================
Code  Name            Meaning
===== =============== ======================================================
0     OK              Quantized normally
1     CANCELLED       Abandoned by a cancel before any output was offered
2     SIZE_ERROR      Block size outside the supported range
3     QP_ERROR        QP outside -6(B-8) to 63
4     FIELD_ERROR     Reserved component, method or scaling-list id, or a joint mode not allowed
5     DUP_TAG         Tag equal to the tag of a job in flight
6     TABLE_ERROR     No table bank ready, or a set that is not active
7     LEN_ERROR       Coefficient block of the wrong length
===== =============== ======================================================

The conditions that give each error status, and their priority, are given in
section Job port.

Metric Latency
~~~~~~~~~~~~~~

The metric beat of a job with status OK waits for the rate to be recomputed
from the final levels. The accountant of a lane costs each CG while the
block's tiles are written, so its result follows the block summary by the
few CGs still waiting for their right and below neighbours and the
last-position row reads (23 cycles at most in the output unit testbench),
and it never reads the level ring. The metric beat of an ordinary job
follows its accountant result by at least 7 cycles. That of a joint job
follows it by at least 11 cycles, because its D is formed first (section
Distortion of the specification). Both figures are measured by the output
unit testbench (``dtq_output_tb``, run by ``make test-unit``). No order
between the metric stream and the tile streams is guaranteed.

Commit and Cancel
-----------------

A job becomes committed in the first cycle in which any of the three streams
raises TVALID with a beat of that job. The output unit drives its commit bits
combinationally from TVALID in that cycle, so a cancel that the job queue
evaluates in the same cycle finds the job committed and loses. A cancel is
honoured only against an uncommitted job, and TVALID, once raised, is never
withdrawn.

A cancelled job sends one metric beat with status CANCELLED and no tile
beats. Tiles of the job that were already read from the result ring but not
yet offered on a stream are dropped. A cancelled job's metric beat is sent in
issue order like every other beat.

Reset
-----

While ``rst_ni`` is low and in the first cycle after the internal reset is
released, ``lvl_tvalid_o``, ``rec_tvalid_o`` and ``met_tvalid_o`` are low.
A reset discards every beat not yet transferred. The streams restart with the
first job issued after the reset.
