.. ============================================================================
.. verification.rst : top-level test plan and testbench
.. ============================================================================

==============================
Dunbar-TQ Verification Plan
==============================

.. sectnum::

Testbench
=========

The top-level testbench drives ``dtq_top`` through its ports alone. It is
written in SystemVerilog with plain classes, mailboxes and tasks, and it runs
under Verilator with timing and assertions enabled. Expected values come from
the transaction-level reference model in C, called over DPI, and from checkers
in the testbench that are written from the specification independently of the
model.

The components of the testbench are listed below. Every component drives its
outputs at the falling clock edge and samples the design one time step later,
so the design sees stable inputs at every rising edge.

.. list-table:: Testbench components
   :header-rows: 1
   :widths: 26 74

   * - Component
     - Function
   * - Mode-decision issuer
     - Sends descriptors in order, with optional random idle cycles, and
       cancels. A cancel is sent at once or timed against the first TVALID of
       its job (in that cycle or a set number of cycles later).
   * - Transform source
     - Sends one block per accepted descriptor as CG tiles with TID, TUSER on
       the first beat and TLAST on the last, and for a joint job the Cb and
       then the Cr tile of every CG. It can hold blocks back, insert
       random gaps before any beat of a block (the first included), send a
       wrong TID or a short block, end a joint block on a Cb beat, and
       finish a block across a reset.
   * - Level, reconstruction and metric sinks
     - Take beats with TREADY always high, high on 90% of cycles, high on a
       set percentage of cycles, or low. Each beat goes to the scoreboard.
   * - APB4 master
     - Reads and writes registers. An access that does not complete in 1,000
       cycles is an error.
   * - AXI4 memory slave
     - Serves table images from a sparse memory with a random latency per
       burst, random ARREADY and RVALID gaps, and SLVERR or DECERR on a chosen
       address. It checks ARSIZE, ARBURST, ARID, alignment and 4 KB crossings.
   * - Scoreboard
     - Keeps the accepted jobs in issue order, binds each to a table bank,
       asks the model for the levels, reconstruction and metric beat of each,
       and compares every beat. At the end of a test with no job
       outstanding and no clearing write of the counter since the last reset,
       CNT_JOBS_ERROR must equal the number of metric beats since that reset
       whose status is neither OK nor CANCELLED. It writes the quality dump
       when asked (section Quality Run).
   * - Bank model
     - Keeps the two table banks and the loader of the register interface
       (section Table Banks in the Scoreboard).
   * - Invariant checkers
     - Run on the emitted results of every job with status OK (section
       Invariants).
   * - Port assertions
     - Concurrent assertions on the handshakes of ``dtq_top`` (section
       Assertions).
   * - Watchdog
     - Ends every test with FAIL once the cycle count passes its limit
       (``+max_cycles``, one million cycles unless given).

Every run starts from a random initial state. The testbench is built with
``--x-assign unique`` and ``--x-initial unique``, and every run is given
``+verilator+rand+reset+2`` and ``+verilator+seed+N`` with N the seed of the
test (the quality run takes ``QUALITY_SEED``), so every register and memory
that the reset does not clear starts from a value drawn from that seed.

The jobs and coefficients of a test are drawn from the test's seed in the
order the test builds them. Ready patterns, input gaps and AXI latencies are
drawn from a separate random stream of each component, seeded at the start
of the test, so a seed gives the same jobs whatever the timing of the design.

The table images come from ``dv/gen_table_image.py``, which writes
``dv/tests/cases/table_image_b10.hex`` and ``table_image_b8.hex`` in the image
layout of the register interface. Each holds flat scaling lists (weight,
DC value and smallest weight 16), chroma QP tables that follow qPi below 30
and bend over 30 to 43 as in common encoders (Cr one step above Cb), a lambda
scale near 0.09 with a slope of one octave over 120 entries so that a wrong
index changes the result, and the 16 rate rows of a bank in the layout of
the rate model (section Rate RAM Layout of the trellis specification). Each
flag cost is the information content of a plausible bin probability in U8.8
bits, clipped to 0.03 to 12 bits. A zero costs less at high frequency, a
significant flag and larger levels cost less beside large neighbours and in
the upper DQ states, the last-position prefix grows with its group index, and
a CG beside a coded CG is cheaper to code. The 8-bit image scales every
generated cost by 1.04 so that a rate read from the wrong bank changes the
result. Row 15 is zero. The testbench patches the set id of an image before
each LOAD, and for some tests also the chroma QP offsets and the
transform-skip minimum QP of the slice parameters. A third image,
``table_image_b10_lists.hex``, holds non-flat scaling lists at 10 bits and
is used by the quality run when it is present.

The joint tests use three further images of the same generator, listed
below with its options. Each holds the CbCr table (CHROMA_BEATS 15) and a
joint QP offset in bits 12:8 of slice parameter word 3. Apart from these, each has the
tables of the image of its bit depth, so an ordinary job gives the same
result on both. The CbCr table follows the standard's piecewise-linear
mapping with pivots (30, 30) and (42, 36). Entry qPi + QpBdOffset holds qPi
for qPi up to 30, 30 + floor((6 + 6 (qPi - 30)) / 12) for qPi from 31 to 42,
and 36 + (qPi - 42) above 42, so qPi 40 maps to 35 and qPi 63 to 57.

.. list-table:: Table images with the CbCr table
   :header-rows: 1
   :widths: 36 64

   * - File
     - Options of ``dv/gen_table_image.py``
   * - ``table_image_b10_joint.hex``
     - ``--bit-depth 10 --set-id 3 --joint --cbcr-offset -2``
   * - ``table_image_b10_joint_p6.hex``
     - ``--bit-depth 10 --set-id 4 --joint --cbcr-offset 6``
   * - ``table_image_b8_joint.hex``
     - ``--bit-depth 8 --set-id 5 --joint --cbcr-offset 3 --rate-variant 1``

Table Banks in the Scoreboard
-----------------------------

The scoreboard follows the rules of the register interface for the two
table banks, so that every job is compared with the model on the image of
the bank it binds to. The rules it applies are listed below.

.. list-table:: Bank rules of the scoreboard
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Effect in the scoreboard
   * - Reset
     - Both banks invalid, bank 0 active, no LOAD in progress
   * - LOAD_CMD with START
     - Refused while a LOAD is in progress. Otherwise the inactive bank is
       loading with the new set id and no longer holds its previous set.
   * - LOAD finished
     - The bank is ready with the image on result OK and invalid on any
       other result. It holds the joint bit when the image has the CbCr
       table. A waiting slice start is retried only now.
   * - Slice-start descriptor
     - Binds to the active bank if it holds the set ready, else swaps to the
       other bank if that holds it ready, else waits. Later descriptors wait
       behind it.
   * - Other descriptor
     - Binds to the active bank if it holds the set ready, else its expected
       status is TABLE_ERROR.
   * - Joint descriptor
     - Binds as above. Its expected status is FIELD_ERROR when it breaks a
       joint rule, the bound bank's joint bit included, unless an earlier
       check of the order fails.

The scoreboard learns that a LOAD has finished by reading IRQ_RAW every few
cycles, and it binds descriptors at their transfer while the design binds
them at admission, one or two cycles later. Tests therefore issue a LOAD
only while the input register is empty or holds a slice start that waits
for its set. A job whose metric beat arrives while the scoreboard still
holds it waiting is an error. The model holds one image per set id, so the
scoreboard registers the bound image again before a check whenever the
model holds another image under that id.

Joint Jobs
----------

The scoreboard keeps the Cb and the Cr region of every joint job and asks
the model for its results through the joint functions of the model's DPI
interface, which are listed below. Each takes the arguments of its ordinary
twin followed by ``joint`` and ``csign`` (``csign`` 0 or 1 as the bit).
With ``joint`` 0 each returns what its twin returns, so the unit
testbenches that call the ordinary functions need no change.

.. list-table:: Joint functions of the model
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Result
   * - ``dtq_model_joint_job``
     - Levels, reconstruction and metric words of a job, as
       ``dtq_model_job``. ``joint`` and ``csign`` follow ``method``, and a
       second input array ``coef_cr`` follows ``coef``. For a joint job
       ``coef`` holds the Cb region and ``coef_cr`` the Cr region, in raster
       order. With ``joint`` 0 ``coef_cr`` is ignored.
   * - ``dtq_model_joint_validate``
     - Status of a descriptor, with the joint rules
   * - ``dtq_model_joint_lambda``
     - The job's lambda, at its lambda QP
   * - ``dtq_model_joint_qparams``
     - The job's quantizer parameters, at its step and lambda QPs and with
       its joint weight
   * - ``dtq_model_joint_rate``, ``dtq_model_joint_dequant``
     - Rate and reconstruction of the joint levels, as the chroma job of
       its component at the step QP
   * - ``dtq_model_joint_block``
     - The joint block of ``count`` positions from the Cb and Cr arrays in
       raster order: the stored joint coefficients, ``sat`` and ``orth``
       (specification, section Joint Coefficients)

The model knows whether a set has the CbCr table from the image registered
for it (CHROMA_BEATS 15), and its metric words carry ``joint`` and ``sat``
in bits 178 to 180.

Build and Run
=============

The testbench is built and run by ``dv/tb.mk`` from the repository root. The
targets are listed below.

.. list-table:: Make targets
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Action
   * - ``make -f dv/tb.mk tb-images``
     - Writes the table images into ``dv/tests/cases``
   * - ``make -f dv/tb.mk tb-build``
     - Compiles the model with gcc and the testbench with Verilator into
       ``build/tb``
   * - ``make -f dv/tb.mk tb-run TEST=smoke SEED=1``
     - Runs one test
   * - ``make -f dv/tb.mk tb-test``
     - Runs every test of ``dv/tests.list``, adds the combined throughput
       figures and ends with the line ``N passed, N failed``
   * - ``make -f dv/tb.mk tb-quality QUALITY_BLOCKS=N``
     - Runs the test ``quality`` with N blocks (10,000 unless given) into
       ``quality/quality_N.dump`` under the build folder, then the quality
       script on the dump with ``--min-pass 0.99`` (section Quality Run)

Each test prints ``PASS name`` or ``FAIL name``. A test counts as passed only
when its log holds the PASS line and the simulator exits with status 0, so a
crash, a time-out (``TB_TIMEOUT``, 300 s) or an assertion stop is a failure.
``tb-test`` runs ``TB_JOBS`` tests at a time (the number of processors unless
given), then reports them in list order with the ``MEASURE`` lines of their
logs and the wall time of each run in seconds. It prints the wall time of
the whole list before its closing line. Logs go to ``logs`` under the build
folder (``TB_BUILD``, ``build/tb`` unless given).

A line of ``dv/tests.list`` may carry a third field ``known`` for a test that
fails for a known reason. Such a test still runs and its result is printed,
but its failure does not fail the run, and a known test that passes is
reported so that the mark can be removed.

A line ``combined <test> <target>`` adds the figures of every seed of a
throughput test (section Measurements) and counts as one result, ``PASS``
when the combined rate reaches the target and ``FAIL`` otherwise. A fourth
field ``known`` makes a combined rate below the target a known issue. A seed
whose log holds no figure fails the combined result in every case.

Invariants
==========

The checkers below run on every job with status OK. Only the rate function
and the job lambda are taken from the model. Everything else is recomputed
in the testbench from the job's input and its emitted beats.

.. list-table:: Invariant checkers
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Check
   * - Reconstruction
     - A decoder-side state machine in the testbench reconstructs the emitted
       levels with the normative dequantizer (qP derivation with the chroma
       tables of the image, a[gamma][m], bdShift, the DQ form with the
       four-state machine from the last significant coefficient down to DC,
       and the transform-skip form) and must match the reconstruction stream
       exactly. It reads weights only from flat lists, so a job with a
       non-flat list is counted as skipped.
   * - Cost
     - D is recomputed as the sum of (c - recon)^2 over the coded region from
       the input and the emitted reconstruction. R is the model's rate of the
       emitted levels, and lambda is the model's job lambda, so this check
       depends on the model's rate function. J must equal
       (D << 8) + ((lambda x R) >> 16). The nonzero count, the any-nonzero
       bit and the last position are recounted from the emitted levels.
   * - Order and completion
     - Every accepted job completes exactly once, with exactly one metric
       beat, in issue order on every stream. Tile beats carry the job's tag,
       TLAST is high on the last tile only, and error and cancelled jobs send
       no tiles. A job that never completes is an error at the end of the
       test.
   * - Sign hiding
     - In every CG of an SDH job that is not transform skip, where the first
       and last nonzero levels lie more than 3 scan positions apart, the
       parity of the sum of magnitudes must give the sign of the first
       nonzero level in scan order (even for positive).
   * - Cancel outcome
     - A cancel transferred before the first TVALID of its job must be
       honoured (status CANCELLED, zero metric, no tiles). A cancel in the
       same cycle as that TVALID or later must lose.

For a joint job the checkers work on the joint block, which the testbench
forms from the Cb and Cr input on its own by the rules of sections Joint
Coefficients and Remainder of the specification. The reconstruction checker
decodes the emitted joint levels at the job's step QP, which it derives for
mode 2 from the CbCr table and offset of the image. The cost check sums E
and Q from its own c' and rho and the emitted reconstruction, forms D from
E, P, Q and the orthogonal total by the rule of section Distortion of the
specification, and checks J with the model's rate of the joint levels and
the model's lambda of the job. It also recomputes ``sat`` from the input and
checks the ``joint`` and ``sat`` bits of the metric beat.

The D check compares the D of every joint job with the two components' own
error. From the Cb and Cr input and the emitted reconstruction r, the
testbench sums (a - rCb)^2 + (b - rCr)^2 over the coded region with the
mode's rCb and rCr (section Distortion of the specification), exactly in
integers, and takes its floor. D must equal it for a block without ``sat``
and must not exceed it for a block with ``sat``, and ``sat`` must never be
set in mode 2. Nothing of this check comes from the model. It runs in every joint test and on the joint jobs of the
random tests.

The test ``model_crosscheck`` runs the checkers on the model's own results for
400 random jobs over both bit depths, and checks that the levels
{3, 2, 4, 0, -1} reconstruct to {6, 3, 8, 0, -2} steps in the testbench
decoder and in the model. It needs no design, so it separates a checker or
model fault from a design fault.

Cancel Stages
-------------

The tests ``ts_cancel`` and ``cancel_traceback_held`` place each cancel on
the lane probes and then judge where it met the job, from the cycle C of
the cancel transfer and the probe cycles of the job. The abandon reaches
the lane a few cycles after the transfer, so a stage counts only when it
lasts at least 8 cycles past C. Traceback takes at least one cycle per
eight positions of the block, which gives its shortest length without a
probe of its end. The stages are given below, in the order they are
tested.

.. list-table:: Stage of a cancel
   :header-rows: 1
   :widths: 30 70

   * - Stage
     - Condition
   * - before the loop
     - No position of the job seen, or C before its first position
   * - loop
     - C at or after the first position, and the last position not seen or
       at least 8 cycles after C
   * - end of loop or traceback queue
     - The last position seen, and C less than 8 cycles before it or before
       the traceback hand-off
   * - traceback
     - C at or after the hand-off, and C + 8 before the hand-off plus the
       positions divided by 8
   * - end of traceback or later
     - Any later C

Assertions
==========

The testbench holds the concurrent assertions below on the ports of
``dtq_top``. A failing assertion is logged as an error, so the test fails.

.. list-table:: Port assertions
   :header-rows: 1
   :widths: 26 74

   * - Assertion
     - Property
   * - ``a_reset_quiet``
     - Every ready output, every TVALID, ARVALID and ``irq_o`` are low while
       ``rst_ni`` is low and on the first three rising edges after it rises
       (two synchronizer stages and the first cycle after release)
   * - ``a_outputs_known``
     - No ready or valid output is unknown out of reset
   * - ``a_lvl_hold``, ``a_rec_hold``, ``a_met_hold``
     - TVALID is held and TDATA, TID and TLAST are stable until TREADY
   * - ``a_ar_hold``, ``a_ar_fixed``
     - ARVALID is held with a stable address until ARREADY, with ARCACHE,
       ARPROT and ARLEN as specified
   * - ``a_apb_ready_known``
     - PREADY and PSLVERR are known in every access phase
   * - ``a_no_output_before_job``
     - After a reset, no TVALID on the level, reconstruction or metric
       stream until a descriptor has been accepted after the reset, because
       a reset discards every beat and the streams restart with the first
       job issued after it
   * - ``a_no_read_before_load``
     - After a reset, no ARVALID until a LOAD_CMD write with START has been
       made after the reset, because the reset clears the loader

Test List
=========

The tests run from ``dv/tests.list``, one test and seed per line. Each test
starts from reset, loads the tables it needs through the APB and AXI ports,
and ends when every job has completed or its wait limit has passed.

The tests are listed below.

.. list-table:: Tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Content
   * - ``model_crosscheck``
     - Checkers against the model alone (section Invariants)
   * - ``smoke``
     - Reset, ID read, one LOAD, one 8x8 DZ job
   * - ``reg_access``
     - Reset values, DZ_OFFSET clamp to 256, IRQ_ENABLE, PSLVERR on an
       unmapped address, write to a read-only register
   * - ``access_after_reset``
     - APB read and a waiting descriptor from the first cycle after reset
   * - ``dz_offsets``
     - DZ jobs with the reset offsets, then with offsets 256 and 40
   * - ``methods_random``
     - 60 random jobs of every method, size, component and transform skip,
       outputs ready on 90% of cycles
   * - ``random_backpressure``
     - 40 random jobs with outputs ready on 30% of cycles and gaps on the
       descriptor and coefficient ports
   * - ``sizes_all``
     - Every size from 4x4 to 64x64 in luma and to 32x32 in chroma
   * - ``ts_sizes``
     - Transform-skip jobs of every size up to 32x32 and every method
   * - ``ts_sizes_all``
     - Transform-skip jobs of every size from 4x4 to 32x32, in luma and
       chroma, at 10 and 8 bits, in every method (256 jobs), in four slices
       that alternate the two sets, with outputs ready on 55% of cycles and
       gaps on both inputs
   * - ``ts_qp``
     - Transform-skip jobs at the lowest QP, at the QP whose qP before the
       clamp is one below, at and one above the transform-skip minimum, and
       at 62 and 63, for every component and method, on the 10-bit set, a
       10-bit set with chroma QP offsets +5 and -7 and a minimum qP of 16,
       and the 8-bit set
   * - ``ts_last_cg``
     - Transform-skip jobs of every size at both bit depths whose only
       nonzero coefficient lies in the last CG (at a random position and at
       the last position), whose leading CGs are zero (half of them, or all
       but the last), with sub-threshold values before a coded last CG, with
       only CG 0 coded, and all zero
   * - ``ts_cancel``
     - Four rounds of twelve 32x32 and 32x16 jobs, six transform skip and
       six DQ, issued in two orders so that some lane holds one of each in
       its two slots whichever slot order dispatch takes. A stalled job
       ahead keeps them uncommitted. One transform-skip job is cancelled
       once it has issued a fifth to four fifths of its positions, and one
       0 to 76 cycles after its traceback hand-off, both timed on the lane
       probes. The outputs then run with 60% ready. The stage of each
       cancel is taken from the probes (section Cancel Stages), and the
       test fails unless at least one cancel met a loop and one a
       traceback.
   * - ``ts_table_swap``
     - A swap to the 8-bit set while the sinks hold back transform-skip jobs
       of the 10-bit set, then the swap back
   * - ``qp_extremes``
     - QP -12 and 63 at 10 bits in every method, QP -13 rejected at 10 bits
       and QP -1 at 8 bits
   * - ``gamma_sizes``
     - 4x16, 16x4, 32x8 and 8x32 (gamma 0) against 4x8, 16x8 and 32x64
       (gamma 1)
   * - ``sdh_span``
     - SDH CGs with first and last nonzero 3 apart and 4 apart, and 5 apart
       with zeros near half a step between them
   * - ``dense_32x32``
     - 14 dense 32x32 DQ jobs, so both slots of a lane finish together
   * - ``slot_sequence``
     - 32x32, 4x4 and 8x8 in sequence, twelve times
   * - ``sparse_subthreshold``
     - Sub-threshold coefficients above the last possible CG
   * - ``full_scale``
     - 32x32 and 64x64 at QP -12 with every coefficient at +-32767, 4x4 at
       QP 63
   * - ``error_status``
     - Every error status in priority order, and a duplicate tag
   * - ``error_then_32``
     - An error descriptor, then 32 descriptors before its block arrives
   * - ``len_and_tid``
     - A short block (length error) and a block with a wrong TID, with their
       counters
   * - ``len_error_counts``
     - An 8x8 SDH slice-start job with tag 52, with only JOB_ERROR enabled,
       whose block ends with TLAST on its second beat of four. Its metric
       beat must carry LEN_ERROR, CNT_LEN_ERROR must read 1 and
       CNT_JOBS_ERROR must rise by one. JOB_ERROR must be pending in IRQ_RAW
       and IRQ_STATUS, and ``irq_o`` must rise after the last beat and at
       most 8 cycles after the metric beat. A QP error, sent once JOB_ERROR
       is cleared, must do the same and leave CNT_LEN_ERROR at 1.
   * - ``len_error_with_desc``
     - 23 short 8x8 blocks, each held after its first beat and then ended
       by TLAST on its second. A QP-error descriptor is transferred from 8
       cycles before to 14 cycles after each last beat, so that its
       admission meets the block report of the length error. After each
       trial CNT_JOBS_ERROR must have risen by two and equal the number of
       metric beats with an error status, and JOB_ERROR must be pending.
       Every offset from -4 to 10 must have had a trial.
   * - ``len_error_with_cancel``
     - The same short blocks, each cancelled from 8 cycles before to 14
       cycles after its last beat. The status must be CANCELLED up to the
       cycle of the block report, 4 cycles after the last beat, and
       LEN_ERROR from the cycle after it. CNT_JOBS_ERROR and JOB_ERROR must
       follow LEN_ERROR alone, CNT_CANCEL_DONE or CNT_CANCEL_DROP must count
       the cancel by its outcome, and CNT_LEN_ERROR must rise by at most
       one, and by one on LEN_ERROR. Every offset from -4 to 10 must have
       had a trial.
   * - ``reset_mid_block``
     - Reset in mid-block with the source finishing the block, then reload
       and traffic
   * - ``stale_tag_after_reset``
     - As above, with the first job after reset using the stale block's tag
   * - ``reset_outputs_quiet``
     - Resets of four cycles while beats are offered on all three stalled
       streams, while the loader holds ARVALID against a low ARREADY and
       while bursts are outstanding, and a one-cycle reset in running
       traffic with the source finishing its block. No TVALID or ARVALID
       may appear in the 400 cycles after each reset. A reload and traffic
       are then compared with the model.
   * - ``cancel_early``
     - Cancels before the block arrives, a cancel of an unknown tag, reuse of
       a cancelled tag
   * - ``cancel_first_valid``
     - Cancels in the cycle of the first TVALID and one cycle later, with
       TREADY high and low
   * - ``cancel_traceback``
     - A 32x32 DQ job cancelled near the end of its loop while 16 more
       32x32 jobs wait for pages, then a new job
   * - ``table_two_loads``
     - Two LOADs before a slice start (the second refused), then jobs on the
       loaded set and a table error on the refused one
   * - ``table_slice_before_load``
     - A slice start naming a set that is not loaded is taken into the input
       register and waits there until its LOAD, with a follower held at the
       port
   * - ``table_axi_error``
     - A LOAD with SLVERR (BUS_ERROR, slice start keeps waiting), a good
       LOAD, then a LOAD with a bad magic word (MALFORMED)
   * - ``table_swap_in_flight``
     - A swap to an 8-bit set while the sinks hold back jobs of the 10-bit
       set
   * - ``table_swap_back``
     - A slice start returning to the swapped-out set during a LOAD that
       removes it (sent after the LOAD's first AXI burst, so the LOAD has
       been accepted), then a LOAD of that set
   * - ``table_unused_set``
     - A set loaded and never used, then loaded over
   * - ``table_load_fail_waiting``
     - A slice start and five followers wait for set 5. Its LOAD of the
       8-bit image meets SLVERR on a rate row, the bank is invalid and the
       slice start keeps waiting. A LOAD of the 10-bit image under set 5
       then succeeds, and the jobs must match the model on that image.
   * - ``table_load_other_waiting``
     - Set 1 is swapped out and then removed by a LOAD of set 3. A slice
       start for set 1 waits while a LOAD of set 4 is accepted and succeeds,
       and then binds to an 8-bit image reloaded under set 1.
   * - ``finish_queue``
     - The other lanes are loaded with large jobs, then a dense 32x32 goes to
       one slot of a lane and a chain of 4x4 jobs to its other slot, so that
       two finished blocks of one slot wait behind the 32x32's traceback.
       The probes confirm that this happened.
   * - ``cancel_traceback_start``
     - A cancel during the traceback of a dense 32x32 while the other slot
       of the lane starts a block. The cancelled job ends with one cancelled
       metric beat.
   * - ``dispatch_free_first``
     - Five lanes run a 32x32 each and one lane is idle with less free ring
       space. The small jobs that follow must go to the idle lane.
   * - ``chain_alternate``
     - Back-to-back chains in one slot that alternate method, transform
       skip, QP and scaling list.
   * - ``residence_32x32``
     - A dense 32x32 DQ job into an idle design with every output ready,
       run twice with the descriptor accepted once on an even and once on
       an odd cycle, as a slot's issue turn comes every other cycle. A
       ``NOTE`` line gives the cycles from the descriptor to each step of
       each job. The test fails when either job's first loop position comes
       more than 8 cycles after its last input beat, or its metric beat more
       than 200 cycles after its last loop position (section Measurements),
       or when the two descriptors were not accepted on different phases.
   * - ``residence_ts_32x32``
     - A dense transform-skip 32x32 job of each method, one at a time, into
       an idle design with every output ready, each method on both phases
       as in ``residence_32x32``. It holds the same two budgets and the same
       phase check, and prints each job's intervals and the worst entry and
       exit figures of the eight jobs.
   * - ``chain_small``
     - In each of four waves a 32x32 takes one slot, eleven more take the
       other slots 800 cycles later and 16x16 jobs fill their second
       entries, so a chain of nine 4x4 and 4x8 jobs has the first slot to
       itself. Every back-to-back pair whose next block was dispatched with
       its data in at least 12 cycles before the previous block's last
       position, while every other slot holds two blocks, must enter the
       loop within two of the slot's issue turns. The test fails with fewer
       than 20 pairs checked.
   * - ``desc_back_to_back``
     - Runs of 20 and 16 descriptors on consecutive cycles, which must be
       taken one per cycle.
   * - ``dispatch_early_block``
     - Blocks whose last tile sets the block summary, with the input paused
       for 120 cycles before that tile: dense 32x32 jobs with values near
       100 and a full-scale last tile at QP -12 to 48 in DQ and RDOQ, and
       32x32 jobs whose only nonzero tile is the last. Two 8x8 blocks end
       with TLAST on their second beat, after the same pause, and end with
       a length error. A ``NOTE`` line counts the 32x32 blocks dispatched
       before their last beat, which shows whether the case was reached.
       The test does not require it, because a design that dispatches after
       the last beat is also correct. CNT_CANCEL_DONE and CNT_CANCEL_DROP
       must read 0 at the end, because a length error is no cancel.
   * - ``dispatch_unreported_slot``
     - Every slot but the two of one lane runs a 32x32. A dense 32x32 then
       goes to the idle lane with a 4x4 block right behind it, and the 4x4
       must take the lane's other slot.
   * - ``rate_cg0_flag``
     - 8x8 blocks in every method with nonzero levels in CG 0 and CG 3
       alone, and with CG 0 zero and the last position in CG 1, so that the
       inferred flag of CG 0 is checked in the metric beat. The test fails
       when no job of a case and method takes the intended levels.
   * - ``rate_all_zero``
     - Blocks whose levels are all zero must report R = 0 and J = D << 8:
       sub-threshold 4x4 and 32x32 blocks, 16x16 and 32x32 DQ and RDOQ
       blocks at QP 37 to 46 with one coefficient of 0.6 to 1.2 steps at
       their last position, and zero 8x8 transform-skip blocks. The test
       fails when a case gives no all-zero job.
   * - ``cancel_traceback_held``
     - Four 32x32 jobs, each cancelled 72 to 96 cycles after its traceback
       hand-off, once its first survivor page has been read, while an older
       4x4 is held on every stream and 16 more 32x32 jobs wait for pages.
       Every cancel must be confirmed in the traceback on the probes and
       honoured.
   * - ``cancel_metric_waiting``
     - Cancels sent while a metric beat waits with TREADY low. The cancel of
       the job whose beat is offered, and of a job whose tiles have left,
       must be dropped and the beat must leave unchanged. The cancel of a
       job whose metric record waits behind the held beat of an older job
       must be honoured, with one cancelled metric beat and no tiles. The
       cancel counters are checked after each round.
   * - ``dispatch_report_offer``
     - Twelve 32x32 and 32x16 DQ jobs fill every slot with a 16x16 behind
       each. Small jobs then wait with their last beat held, released at a
       swept distance before their predicted dispatch, so that the block
       report meets the dispatch choice, the transfer and the cycle after
       it. Results are checked against the model in issue order.
   * - ``soak_random``
     - About 400 jobs of every method, block size and transform form, with
       random backpressure on the three output streams, random gaps on the
       coefficient stream and cancels at random times, some of jobs in
       flight. The cancel counters must match the scoreboard.
   * - ``cancel_traceback_sweep``
     - 106 dense 32x32 jobs over the four methods, 98 of them in two passes
       of a sweep and eight closing jobs, with one in six of the sweep's jobs
       transform skip. Pilots issued ahead of each job steer it by the
       dispatch rule to one of the twelve lane slots, so that every lane slot
       takes eight or nine jobs. Each job is handed to the traceback while a
       dense 32x32 or 32x16 starts in the other slot of its lane within 64
       cycles of the hand-off, and the next job of its own slot starts within
       64 cycles after it. The sweep cancels each job at one offset from 8
       cycles before to 40 cycles after its traceback hand-off, timed on the
       lane probes, with the outputs ready on every cycle or on 90% of
       cycles. Two regular and two transform-skip closing jobs are cancelled
       in the cycle of their first TVALID, and as many one cycle before it.
       An honoured cancel hides the cycle that the first TVALID would have
       had, so the earlier cancel is timed with the distance from the
       hand-off to the first TVALID that the dropped cancels of its form
       measured, and counts only if that distance was the same in each of
       them.
       The outcome must follow the commit rule and the cancel counters must
       count it. Every lane slot must see both outcomes, the offsets must
       cover the whole range, and each form must have at least two cancels
       in the cycle of the first TVALID and two one cycle before it. The test
       prints the rounds and outcomes of each lane slot.
       A closing wave of three dense 32x32 jobs per lane must start the second
       block of each shared slot within 16 cycles of the block before it, so
       that no survivor page is missing, and every lane slot must end idle.
   * - ``throughput``
     - The fixed mix, eight seeds (section Measurements)
   * - ``throughput_lists``
     - The fixed mix with a scaling list on every job, eight seeds (section
       Measurements)
   * - ``latency``
     - A dense 16x16 job of each method into an idle lane
   * - ``quality``
     - Seeded random blocks for the quality target (section Quality Run). It
       is run by ``tb-quality`` with a block count, not from the test list.

Joint Cb-Cr Tests
-----------------

The tests of joint Cb-Cr jobs are listed below. They run on the images with
the CbCr table, and on the images without it where a test needs a bank that
has none. Every joint job is compared with the model and passes the
invariant checkers.

.. list-table:: Joint Cb-Cr tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Content
   * - ``joint_modes``
     - Intra joint jobs of every mode with both signs and every method (DZ,
       RDOQ, SDH, DQ), random sizes from 4x4 to 32x32
   * - ``joint_sizes``
     - Every chroma size from 4x4 to 32x32 in each mode, among them the
       gamma-1 sizes 4x8, 8x4, 16x8, 8x16, 32x16 and 16x32 and the sizes
       8x32, 32x8, 4x16 and 16x4
   * - ``joint_ts``
     - Transform-skip joint jobs of every mode, sign and allowed size
   * - ``joint_inter``
     - Inter mode 2 jobs of every method with both signs, all legal
   * - ``joint_validation``
     - Illegal joint descriptors: modes 1 and 3 on inter jobs, joint on
       luma (a 64x64 among them), mode 1 or 2 on Cr, mode 3 on Cb, and a
       joint job on a bank without the CbCr table. Each must complete as a
       field error, in the check order against table, size and QP errors.
   * - ``joint_qp_extremes``
     - QP -12 and 63 at 10 bits and QP 0 and 63 at 8 bits, with joint
       offsets of both signs
   * - ``joint_qp_order``
     - The two cases of row 41 of the design review, at 10 bits (QpY 40
       with offset -2, Qp'CbCr 45, and QpY 63 with offset +6, Qp'CbCr 75),
       and the Cb and Cr paths of modes 1 and 3. The expected Qp' is worked from the standard
       by hand, not taken from the model, and checked through the
       reconstruction.
   * - ``joint_lambda``
     - A nonzero joint offset. J must use the Cb lambda in modes 1 and 2 and
       the Cr lambda in mode 3, against the model and the J invariant.
   * - ``joint_saturation``
     - Full-scale Cb and Cr of equal sign in modes 1 and 3, which set the
       saturation flag with D as specified
   * - ``joint_sparse``
     - Sparse joint blocks with sub-threshold coefficients above the last
       possible CG, so that their energy total enters D, checked by the J
       invariant
   * - ``joint_d_worked``
     - The four worked blocks of section Distortion of the specification,
       with the levels and reconstructions that table assumes. The blocks
       of mode 2 with s = +1 and with s = -1 and of mode 1, all with a = 1
       and b = 0, run at QP 30 with every method. The mode-3 block is a 4x4 transform-skip DZ job with s = -1, a = 1, b = 2,
       Qp'Cr 10 (QP -3) and the intra offset 256, whose levels are 1 and
       r = 2. D is checked against 16, 16, 16 and 64, worked by hand, and
       the levels against the model.
   * - ``joint_chain_pages``
     - Chains of joint 4x4 and 16x16 blocks in one slot, in four waves with
       every method, whose blocks overwrite the pages just freed by a job
       that has not yet handed its block to the traceback. The pages are not
       seen at the ports, so the count of reused pages is inferred from the
       port timing.
   * - ``joint_binary_point``
     - 32x32 mode-1 blocks of a = b = 1 and of small coefficients (largest
       c' 7), at QP -12 and at QP -4, where ``fb`` first reaches 24
   * - ``joint_sdh_raise``
     - 32x32 SDH joint blocks at Qp'Cb 4 (QP -8) whose cheapest move raises
       a zero with x = -0.4 to -1, in three variants (mode 1 with s = +1,
       mode 1 with s = -1, and mode 3), and a control with x = +0.4 that
       must give +1, against the model
   * - ``joint_mode2_clip``
     - Mode-2 blocks with t = 65535 (s = -1, a = 32767 and b = -32768) at
       three QPs with every method, which must report no ``sat`` flag and D
       equal to the two components' error
   * - ``joint_short_cr``
     - Joint blocks that end on a Cr beat before their 2N beats, each a
       length error followed by a good block, with CNT_LEN_ERROR checked.
       A known issue (section Limitations).
   * - ``joint_framing``
     - A joint block with TLAST on a Cb beat, one cut by a TUSER beat after
       a Cb beat and one with a wrong TID on its first beat, each followed
       by a good joint block
   * - ``joint_reset_mid_block``
     - A reset while a joint block streams, with a Cb beat held and the
       source going on, then good joint blocks
   * - ``joint_cancel``
     - A cancel of a joint job while its Cr beats are still arriving, and
       of a joint job waiting behind it. A cancelled job is expected with
       the status it had at admission in the model.
   * - ``joint_table_swap``
     - A slice-start swap with joint jobs of the old bank in flight, where
       one bank has the CbCr table and the other has not. Joint jobs on the
       second are field errors.
   * - ``joint_residence_32x32``
     - A dense joint 32x32 in an idle design, whose first loop position
       must come at most 8 cycles after its last Cr beat, on both arrival
       phases (section Measurements)

The descriptor generator also mixes joint jobs into ``random_backpressure``,
``soak_random`` and the other random tests, where every joint job passes the
same checks, the D check against the two components' error included.

Scalar Variants
---------------

A test whose purpose does not depend on DQ or transform skip also runs as a
scalar variant, named by the suffix ``_scalar`` (for example
``dense_32x32_scalar``). The variant runs the same sequence with every DQ job
turned into a DZ, RDOQ or SDH job (chosen by tag modulo 3, in that order) and
every transform-skip job turned into a regular one, so that the scalar path,
the job flow, the tables, cancels and resets are checked apart from the
four-state trellis and the transform-skip path. The variant never replaces
its test, which stays in the list. A scalar variant has the same checks and
targets as its test. The ``latency_scalar`` variant measures the SDH, RDOQ
and DZ jobs alone.

The tests with a scalar variant are listed below.

.. list-table:: Tests with a scalar variant
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Tests
   * - Traffic and sizes
     - ``methods_random``, ``random_backpressure``, ``sizes_all``,
       ``qp_extremes``, ``gamma_sizes``, ``dense_32x32``, ``slot_sequence``,
       ``sparse_subthreshold``, ``full_scale``
   * - Errors and resets
     - ``error_then_32``, ``len_and_tid``, ``reset_mid_block``,
       ``stale_tag_after_reset``, ``reset_outputs_quiet``
   * - Cancels
     - ``cancel_early``, ``cancel_traceback``
   * - Tables
     - ``table_two_loads``, ``table_slice_before_load``, ``table_axi_error``,
       ``table_swap_in_flight``, ``table_swap_back``, ``table_unused_set``,
       ``table_load_fail_waiting``, ``table_load_other_waiting``
   * - Measurements
     - ``latency``, ``throughput`` (eight seeds and a combined line, section
       Measurements)

The tests that already use only scalar methods without transform skip
(``smoke``, ``dz_offsets``, ``sdh_span``, ``error_status``,
``cancel_first_valid``) and the tests that need no job (``reg_access``,
``model_crosscheck``) have no variant. ``access_after_reset`` sends one RDOQ
job. The tests ``ts_sizes``, ``ts_sizes_all``, ``ts_qp``, ``ts_last_cg``,
``ts_cancel`` and ``ts_table_swap`` test the transform-skip path and have
none, and neither has ``quality``. The joint tests have no scalar variant.

Cover Points
============

Each cover point below names the requirement or review case and the test
that reaches it. Each cover point is also a cover property or covergroup of
``make coverage`` (section Coverage), and it is met when that run counts a hit.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 8 52 40

   * - No.
     - Feature, error or corner case
     - Test
   * - C1
     - DZ, RDOQ, SDH and DQ on luma and chroma, intra and inter
     - ``methods_random``, ``sizes_all``
   * - C2
     - Every block size 4x4 to 64x64, chroma to 32x32
     - ``sizes_all``
   * - C3
     - Transform skip of every allowed size, DQ and SDH quantized as RDOQ
     - ``ts_sizes``, ``ts_sizes_all``
   * - C4
     - QP -12 and 63 at 10 bits
     - ``qp_extremes``
   * - C5
     - 4x16 and 32x8 (gamma 0 by the derivation) and odd-sum sizes (gamma 1)
     - ``gamma_sizes``
   * - C6
     - First and last nonzero exactly 3 apart (no hiding) versus 4 apart
     - ``sdh_span``
   * - C7
     - A fix-up whose cheapest move raises a zero between first and last
     - ``sdh_span`` (zeros near half a step between them); the move itself
       is compared with the model, not counted
   * - C8
     - Table swap while lanes still hold jobs of the old slice
     - ``table_swap_in_flight``
   * - C9
     - Cancel during traceback
     - ``cancel_traceback``
   * - C10
     - Levels {3, 2, 4, 0, -1} reconstruct to {6, 3, 8, 0, -2} steps
     - ``model_crosscheck``
   * - C11
     - Two dense 32x32 jobs finishing together in one lane
     - ``dense_32x32``
   * - C12
     - 32x32, 4x4, 8x8 in one slot
     - ``slot_sequence``
   * - C13
     - Error descriptor, then 32 descriptors before its block
     - ``error_then_32``
   * - C14
     - Reset in mid-block with the source continuing
     - ``reset_mid_block``
   * - C15
     - Two LOADs before a slice start
     - ``table_two_loads``
   * - C16
     - Slice start before its LOAD
     - ``table_slice_before_load``
   * - C17
     - LOAD with an AXI error response, and a malformed image
     - ``table_axi_error``
   * - C18
     - Cancel in the cycle of the first TVALID and one cycle later
     - ``cancel_first_valid``
   * - C19
     - Cancel during traceback with a job waiting for pages
     - ``cancel_traceback``
   * - C20
     - Sparse blocks with sub-threshold coefficients above the last possible
       CG
     - ``sparse_subthreshold``
   * - C21
     - 32x32 at QP -12 with every coefficient at +-32767, 4x4 at QP 63
     - ``full_scale``
   * - C22
     - Cancelled jobs returning survivor pages (later jobs must still run)
     - ``cancel_traceback``
   * - C23
     - A loaded but unused set
     - ``table_unused_set``
   * - C24
     - Id and tag reuse after a cancel
     - ``cancel_early``
   * - C25
     - Slice start returning to the previous set during a pending LOAD
     - ``table_swap_back``
   * - C26
     - Accountant bandwidth (dense large jobs back to back with 90% ready)
     - ``dense_32x32``, ``throughput``
   * - C27
     - Stale beat with the same tag after reset
     - ``stale_tag_after_reset``
   * - C28
     - Every error status and its priority, duplicate tag
     - ``error_status``
   * - C29
     - Length error and TID mismatch, with counters
     - ``len_and_tid``
   * - C30
     - Reset of the single clock domain in mid-traffic
     - ``reset_mid_block``, ``stale_tag_after_reset``
   * - C31
     - An access in the first cycle after reset
     - ``access_after_reset``
   * - C32
     - Random back-pressure on every output and gaps on every input
     - ``random_backpressure``
   * - C33
     - Dead-zone offset registers, clamp at 256
     - ``dz_offsets``, ``reg_access``
   * - C34
     - Transform-skip QP at the minimum, at -12 and 63 at 10 bits, with and
       without chroma QP offsets
     - ``ts_qp``
   * - C35
     - Inferred group flag of the last transform-skip CG and zero-out of the
       CGs before it
     - ``ts_last_cg``
   * - C36
     - Transform-skip jobs cancelled in their loop and in traceback, each
       stage confirmed on the lane probes
     - ``ts_cancel``
   * - C37
     - Table swap while lanes hold transform-skip jobs of the old slice
     - ``ts_table_swap``
   * - C38
     - A LOAD that fails while a slice start waits for its set
     - ``table_load_fail_waiting``
   * - C39
     - A LOAD of another set accepted while a slice start waits
     - ``table_load_other_waiting``
   * - C40
     - No TVALID or ARVALID after a reset before a job or a LOAD, with beats
       offered, the loader mid-fetch and traffic running at the reset
     - ``reset_outputs_quiet``, and the assertions in every test
   * - C41
     - J within 0.1% of the double-precision trellis on 99% of seeded
       random blocks
     - ``quality`` through ``make quality`` (10,000 blocks) and ``make test``
       (500 blocks)
   * - C42
     - A block summary decided by the last tile, and a length error after
       a paused input
     - ``dispatch_early_block``
   * - C43
     - A small block right behind a 32x32 that takes the last idle lane
     - ``dispatch_unreported_slot``
   * - C44
     - The inferred group flag of CG 0, coded and uncoded, in every method
     - ``rate_cg0_flag``
   * - C45
     - R = 0 for blocks whose levels are all zero
     - ``rate_all_zero``
   * - C46
     - An abandon reaching a running traceback after its first page free,
       with an older job held on every stream
     - ``cancel_traceback_held``
   * - C47
     - Every joint mode with each CSign
     - ``joint_modes``
   * - C48
     - The saturation flag set in the metric beat of a joint job in mode 1
       and in mode 3 (mode 2 never sets it)
     - ``joint_saturation``
   * - C49
     - Each framing outcome of a joint block that the joint tests aim at: a
       whole block of 2N beats, a short block that ends on a Cr beat, TLAST
       on a Cb beat, a TUSER beat after a Cb beat, a wrong TID on the first
       beat, and the block of a dropping joint job
     - ``joint_framing``, ``joint_short_cr``, ``joint_cancel``,
       ``joint_validation``

Measurements
============

The targets of the requirements are measured by the tests below. The
figures are printed on lines that start with ``MEASURE``. A latency or
quality figure that misses its target fails its test. The throughput figure
is held to its target over eight seeds by ``tb-test``, and a single seed's
run fails only on a scoreboard, checker or assertion error.

.. list-table:: Measurements
   :header-rows: 1
   :widths: 22 20 58

   * - Figure
     - Target
     - Method
   * - Throughput
     - at least 4.0 coefficients per cycle
     - ``make -f dv/tb.mk tb-test``: eight seeds of ``throughput``, each six
       batches of the architecture's fixed mix of 100 dense jobs (28,800
       coefficients per batch, methods DQ 50, SDH 25, RDOQ 15, DZ 10, QP
       uniform on 22 to 42, half intra, bit depth 10) issued back to back
       with every output ready on 90% of cycles. The coefficients of
       batches two to five are added over the eight seeds and divided by
       the sum of their cycles, each seed's from the last output beat of
       batch one to the last output beat of batch five.
   * - Latency
     - at most 720 cycles
     - ``latency``: a dense 16x16 job into an idle block, from its first
       input beat to its last level beat, for each method
   * - Residence of a dense 32x32
     - at most 8 cycles from the last input beat to the first loop
       position, and at most 200 from the last loop position to the
       metric beat
     - ``make -f dv/tb.mk tb-run TEST=residence_32x32``: one dense 32x32 DQ
       job in an idle design with every output ready, accepted once on each
       clock phase, and the worse of the two is held. These are the
       architecture's budgets for the turnover of a large job (section
       Budgets), not targets of the requirements.
   * - Residence of a dense transform-skip 32x32
     - the same two budgets
     - ``make -f dv/tb.mk tb-run TEST=residence_ts_32x32``: one dense
       transform-skip 32x32 job of each method in an idle design with every
       output ready, on each clock phase. The architecture gives these budgets for every dense
       1,024-coefficient job.
   * - Residence of a dense joint 32x32
     - at most 8 cycles from the last Cr beat to the first loop position
     - ``make -f dv/tb.mk tb-run TEST=joint_residence_32x32``: one dense
       joint 32x32 in an idle design with every output ready, on each clock
       phase. The budget is that of every dense 1,024-coefficient job,
       counted from the last Cr beat.
   * - Quality
     - at least 99% of 10,000 blocks within 0.1%
     - ``make quality``: the test ``quality`` with 10,000 blocks, then the
       quality script (section Quality Run). ``make test`` runs 500 blocks
       with the same threshold.

Joint jobs are not part of the fixed mix, so the throughput, latency and
quality figures are measured without them and must not move with the joint
feature.

The fixed mix of the throughput figure is the architecture's mix for 100
jobs. Every job is dense, so its last possible position is the last position
of its coded region. The methods are DQ 50, SDH 25, RDOQ 15 and DZ 10, taken
in turn from a repeating list of 20 as the jobs are built size by size, and
the job order is then shuffled. The QP is uniform on 22 to 42, every other
job is intra, and the bit depth is 10. A pair of sizes such as 4x8 and 8x4
shares its count, alternating between the two, and chroma jobs alternate
between Cb and Cr. The sizes and counts are given in the table below.

.. list-table:: Sizes of the fixed mix
   :header-rows: 1
   :widths: 16 64 20

   * - Component
     - Size and job count
     - Coefficients
   * - Luma (60)
     - 4x4: 6, 8x8: 10, 4x8 and 8x4: 4, 16x16: 12, 8x16 and 16x8: 6, 4x16
       and 16x4: 2, 32x32: 8, 16x32 and 32x16: 5, 8x32 and 32x8: 2, 64x64:
       3, 32x64 and 64x32: 2
     - 21,216
   * - Chroma (40)
     - 4x4: 10, 8x8: 10, 4x8 and 8x4: 4, 16x16: 8, 8x16 and 16x8: 4,
       32x32: 4
     - 7,584

A 64x64, 32x64 or 64x32 job counts its 32x32 coded region, so the mix holds
28,800 coefficients. Every stream delivers jobs in issue order, so the output
between the last beats of batches one and five is exactly batches two to
five, with the sixth queued behind them. The figure is therefore the
sustained rate of the requirements, without the fill of the first batch and
the drain of the last.

One seed of six batches varies by about 0.2 coefficients per cycle, so the
figure is a long-run rate over eight seeds (28, 1028, 2028 and so on to
7028). Each seed prints one line with its coefficients, its cycles, its own
rate and its slowest single batch, each batch taken over the cycles from
the last beat of the batch before it to its own last beat:

.. code-block:: text

   MEASURE: throughput seed 28, batches two to five: coefficients 115200, cycles 27779, rate 4.147; slowest batch 4, rate 4.001

The line ``combined throughput 4.0`` of ``dv/tests.list`` makes
``tb-test`` add the coefficients and cycles of every seed, print the
combined rate with the slowest seed and the slowest batch of any seed on a
``MEASURE`` line, and report the result as ``PASS throughput combined`` when
the rate is at least 4.0, and as a failure otherwise. A fourth field
``known`` would keep a rate below 4.0 a known issue.

In one run of ``make -f dv/tb.mk tb-test TB_JOBS=2`` on a shared machine a
seed of ``throughput`` took 29 to 37 s and a seed of ``throughput_lists``
26 to 34 s, which made the 16 throughput seeds 496 s of the 799 s that the
whole list ran, and the list took 405 s of wall time.

``NOTE`` lines of each seed give the rate of each of batches
two to five, the rate of all six from the first descriptor to the last beat
with the cycle of the last coefficient beat accepted (the fill and drain),
and the residence of the dense 32x32 jobs of batches two to five, from the
transfer of the descriptor to the transfer of the metric beat (mean, least
and most). Further ``NOTE`` lines break the cycles of batches two to five
down. Every slot's issue turns are counted by what the slot did with them (a
position, a set-up record, a block waiting, only blocks past their last
position, or no block). A turn with no block is charged to the nearest
upstream cause: both entries holding finished blocks, a block in but not yet
dispatched, a block still coming in while the window is full, a block still
coming in while it is not, a descriptor not taken, or nothing to send. The
window occupancy (accepted less completed jobs), the share of cycles at 32,
the mean residence of every job size and the parts of a dense 32x32 job's
residence complete the breakdown.

The scalar variant ``throughput_scalar`` runs the same sizes, QPs and order
with the DQ jobs spread over DZ, RDOQ and SDH, on eight seeds (128, 1128 and
so on to 7128), and the line ``combined throughput_scalar 4.0`` holds its
combined rate to the target in the same way.

The throughput, turnover, dispatch and cancel tests probe names inside
each lane, which the design keeps for that purpose: ``issue`` and ``cg_in`` (a record entering the candidate generator,
with its slot, parity, job and set-up or first and last position flags),
``tb_job_valid``, ``tb_job_ready`` and ``tb_job`` (a finished block handed to
the traceback), ``entry_busy`` (the busy block entries of each slot) and
``slot_left_o`` (positions left in each slot). Every other check uses the
ports.

The list variant ``throughput_lists`` runs the same mix on the 10-bit image
with non-flat scaling lists (``table_image_b10_lists.hex``, set 2). Every job
takes the list of its size, component and intra or inter kind: ids 2 to 7
for 4x4, 8 to 13 for 8x8, 14 to 19 for 16x16, 20 to 25 for 32x32 (each group
intra Y, Cb, Cr, then inter Y, Cb, Cr), and 26 (intra) or 27 (inter) for a
block whose larger side is 64, where the size is that larger side. It runs
on eight seeds (45, 1045 and so on to 7045), combined and held to 4.0 in the
same way by the line ``combined throughput_lists 4.0``, and a seed
fails when the list image is missing.

Quality Run
===========

The test ``quality`` runs seeded random blocks through ``dtq_top`` (``+blocks``,
10,000 unless given) with the full scoreboard, so every beat is still
compared with the model. Each block draws its parameters and coefficients
from its own seed, which is itself drawn from the test seed. The
distribution is given below.

.. list-table:: Blocks of the quality run
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Distribution
   * - Table set
     - Slices of 30 to 200 blocks that rotate over set 1 (10 bits, flat),
       set 2 (8 bits, flat) and, when ``table_image_b10_lists.hex`` exists,
       set 3 (10 bits, scaling lists), each LOADed when no bank holds it
   * - Component
     - Luma 60%, Cb 20%, Cr 20%
   * - Transform skip
     - 12%
   * - Size
     - log2 width and height each uniform on 2 to 6 for luma and 2 to 5 for
       chroma and transform skip
   * - QP
     - The lowest QP of the bit depth 6%, 63 6%, else uniform on the range
   * - Intra
     - Half
   * - Method
     - DQ 40%, RDOQ 25%, SDH 28%, DZ 7%
   * - Scaling list
     - On the set with lists, a random list 0 to 27 on 70% of blocks, else
       flat. On the flat sets, a random list id on 10%.
   * - Coefficients
     - Profiles dense 35%, random 30%, sparse 15%, large (4 to 60 steps)
       10%, sub-threshold 6%, full scale 4%
   * - Outputs
     - Ready on 30%, 55%, 80% or 95% of cycles, drawn per slice. Gaps on 10%
       of coefficient cycles and 5% of descriptor cycles.

With ``+quality_out=FILE`` the test writes the file below, one decimal field
per space. An ``image`` line per table set comes first, with the path of the
image file that the set was loaded from (the set id in its header is patched
at LOAD). Then every completed job gives four lines, in completion order:

.. code-block:: text

   image <set_id> <path>
   job <tag> <set_id> <log2w> <log2h> <comp> <qp> <intra> <ts> <scaling_id> <method> <seed>
   coef <c0> ... <cN-1>
   level <l0> ... <lN-1>
   metric <status> <D> <R> <J>

The coefficients and levels cover the coded region in raster order, the
levels are those emitted on the level stream, and the metric fields are those
of the emitted metric beat. Component 0 is Y, 1 Cb and 2 Cr, method 0 DZ, 1
RDOQ, 2 SDH and 3 DQ, and scaling id 31 is flat. ``dv/model/dtq_quality.py``
reads the file, computes J for the emitted levels and for the levels of the
double-precision trellis, and counts a block as within target when the first
is at most 0.1% above the second. It skips DZ blocks and jobs with a status
other than OK, and prints every miss.

For either set of levels of an ordinary block, J = D + lambda R in double
precision. D is the squared error of the normative reconstruction of the
levels against the input coefficients, R is the rate model's bits for the
levels, and lambda = kappa Delta0^2, with kappa from the image's lambda
entry and Delta0 the flat step, both at qPl (section Lambda and Cost Scales
of the specification). The trellis searches the design's nodes (the four DQ
states or the one scalar state, and the uncoded state) and its candidates
(zero and the two nonzero levels of each quantizer), with a template for
each survivor and the same rate model. Its costs are real-valued, and the
distortion of a candidate is its squared error against the unrounded
reconstruction, which is the candidate's reconstruction in steps times the
real-valued step with its scaling weight. SDH levels then take the parity
fix-up in double precision, and a transform-skip block takes a forward
trellis with one coded state.

``make -f dv/tb.mk tb-quality`` runs both steps, whatever the outcome of the
first, and fails if the testbench run fails (an error, no PASS line or a
time-out of ``QUALITY_TIMEOUT``, 4 hours) or the script reports fewer than
99% of blocks within target. ``make quality`` runs it with 10,000 blocks
outside CI, and ``make test`` runs it with 500 blocks.

Joint Share
-----------

``make -f dv/model/model.mk joint-share`` runs the model alone on at least
1,000 seeded joint blocks of all three modes, both signs and every method.
The quality script compares the J of the model's levels with the J of the
double-precision trellis, which is given the exact joint values t / k and
the joint weight. The orthogonal total is equal on both sides and is left
out of both J. The share of joint blocks within 0.1% is reported apart from
the ordinary blocks, and every miss is printed. With the remainder, the
model decides on the same values as the trellis, so saturation in modes 1
and 3 and the fixed-point fraction of x are what can show as misses. The
run needs no design, and the design's joint levels are held to the model's
by the top-level tests.

Limitations
===========

The points below are not covered or are covered in part.

* The decoder-side checker reads flat weights only. Jobs of the quality run
  that use a non-flat list are skipped by it and counted on the
  ``SCOREBOARD`` line. The model comparison still covers them.
* The cost check takes R and lambda from the model, so a fault shared by the
  model's rate function and the design is not caught by it.
* The model sizes a table image by its array, so every image passed to it has
  the 16 rate rows of a bank. Images with other row counts are not tested.
* The generated rate rows hold plausible costs, not costs trained on coded
  video, so the measured rates say nothing about compression.
* The test list runs one seed per test, except the two throughput tests
  with eight each. A scalar variant uses its own seed, so it does not
  repeat the stimulus of its test with DQ removed.
* The fix-up cover point C7 is reached by construction of the input and
  compared with the model. The testbench does not count which move was
  taken.
* ``cancel_traceback`` (C9, C19) times its cancels from the input timing of
  the job, so a cancel meant for the traceback can land earlier, and every
  outcome is accepted. ``ts_cancel`` and ``cancel_traceback_held`` time
  theirs on the lane probes and confirm the stage (section Cancel Stages).
* The stage of a cancel is judged from the probe cycles with a margin of 8
  cycles for the abandon to reach the lane, and the end of a traceback is
  taken as one cycle per eight positions after the hand-off, because no
  probe shows it. A survivor page is taken as read 64 cycles after the
  hand-off, four stages per cycle.
* ``ts_cancel`` prints the job that runs in the other slot of each
  cancelled job's lane and counts those that are DQ jobs, but does not
  require one.
* The power-on reset falls 1 ns after time zero, and assertions skip the
  first clock edge. The simulator models an asynchronous reset as an edge,
  and a reset synchronizer flop that starts at 0 from the random initial
  state gives the logic behind it no edge, so that logic clears only on the
  first clock edge, where silicon would clear it at once. With the edge
  checked, about half of the seeds showed random ready, valid and ``irq_o``
  values on it, and none on any later edge. The outputs between power-on
  and the first clock edge are therefore not checked.
* The scoreboard learns the end of a LOAD by polling IRQ_RAW, so it cannot
  check the exact cycle in which a waiting slice start is admitted.
* No mutant row lies on the loop's drop of an abandoned job's records (the
  per-job dead vector in ``dtq_trellis``). A copy with the drop reduced to
  the abandon of the same cycle (line 123, ``dead_jobs_i[job] ||`` removed)
  failed the trellis unit testbench and the lane testbench, and the
  top-level tests ``cancel_traceback`` and ``ts_cancel``, every one on an
  assertion of the loop (``PresentJobsLive`` or ``PosOfPresentEntry``).
  ``cancel_early`` and ``cancel_traceback_start`` passed with it. No
  scoreboard comparison was shown to catch the fault on its own.
* Both residence tests meet the budget from the last input beat to the
  first loop position with no cycle to spare. A slot's issue turn comes
  every other cycle, so a dense 32x32 job enters the loop 7 cycles after
  its last input beat when its descriptor is accepted on one clock phase
  and 8 on the other (budget 8). ``residence_ts_32x32`` with seed 51
  (``make -f dv/tb.mk tb-run TEST=residence_ts_32x32 SEED=51``) gave 8 and
  7 for every method and 181 cycles from the last loop position to the
  metric beat on both phases (budget 200). ``residence_32x32`` with seed
  42 (``make -f dv/tb.mk tb-run TEST=residence_32x32 SEED=42``) gave 8 and
  7, and 180 on both phases, on the same build. The first tile comes from
  the coefficient buffer's copy of the block's first tile. When a block
  ends whole in between, the first tile is read from the SRAM instead,
  which gave 10 or 11 cycles before the copy was added, as a
  transform-coded block misses the budget in that case. For the
  transform-skip jobs the NOTE lines give 17 cycles to the traceback
  hand-off, 24 to the first level beat and 141 of level beats, with the
  metric beat in the cycle of the last level beat. Traceback reads two row
  pairs per transform-skip CG, as for a transform-coded CG.
* The quality run through the design draws no joint jobs. The joint
  share is measured on the model's levels alone (section Joint Share), and
  the design's joint levels are compared with the model bit for bit by the
  top-level tests.
* The joint tests aim at four framing faults of a joint block (a short
  block that ends on a Cr beat, TLAST on a Cb beat, a TUSER beat after a Cb
  beat and a wrong TID on the first beat). A long joint block and a TUSER
  beat after a Cr beat follow the same block rules with 2N beats, and no
  joint test aims at them.
* ``joint_short_cr`` is a known issue. A short block that stores a single
  tile before its TLAST trips the coefficient buffer's ``CoefSpareUnowned``
  assertion, which stops the simulation. Ordinary blocks are affected too,
  for example an 8x8 block with TLAST on its first beat followed by a good
  8x8 block.
* ``finish_queue`` reaches its case, two finished blocks of one slot waiting
  behind the traceback, with an overlap of only 8 cycles between the two
  blocks. A small change of timing ahead of the lanes can make it miss the
  case, and the test then fails on its probes.
* Coverage of the RTL's lines and branches, the formal proofs and the
  mutants have their own sections and targets.

Formal Proofs
=============

``make formal`` runs one SymbiYosys proof per file in ``dv/formal`` at reduced
sizes and closes with a line ``formal: N passed, N failed``. A proof passes
only when SymbiYosys reports ``DONE (PASS)``. A counterexample, an error, an
undecided engine or the time-out set in the ``.sby`` file fails it, and so
does a cover run that leaves a cover point unreached.

The properties sit in checker modules under ``rtl/check``, one per unit.
Each property is a clocked concurrent assertion of one expression, disabled
in reset, over small monitor logic that follows the unit's ports. The same
modules are bound to their units in every Verilator build by
``rtl/check/dtq_check_bind.sv`` and are left out of synthesis. The proofs
instantiate them beside the unit in a harness that holds the input
assumptions. A proof reads the unit's own assertions as empty macros, because
the Yosys reader rejects implications, so those assertions run in simulation
only. Reset is asserted in the first cycle of every proof and is free after
it, so each proof covers resets under traffic.

Proofs
------

The proofs and their sizes are listed below. The reduced sizes are set with
the ``DTQ_NUM_JOBS``, ``DTQ_NUM_LANES``, ``DTQ_NUM_PAGES`` and
``DTQ_SURV_PAGES`` defines of ``dtq_pkg``.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 22 20 30 28

   * - Proof
     - Unit
     - Sizes
     - Method
   * - ``dtq_jobq``
     - ``dtq_job_queue``
     - 2 jobs, 2 lanes (4 slots), 8 pages
     - Unbounded, ``abc pdr``
   * - ``dtq_jobq_order``
     - ``dtq_job_queue``
     - 2 jobs, 1 lane (2 slots), 8 pages
     - Bounded, 20 steps
   * - ``dtq_jobq_ring4``
     - ``dtq_job_queue``
     - 4 jobs, 1 lane (2 slots), 8 pages
     - Bounded, 16 steps
   * - ``dtq_jobq_cover``
     - ``dtq_job_queue``
     - 4 jobs, 1 lane (2 slots), 8 pages
     - Cover, 18 steps
   * - ``dtq_coef_pages``
     - ``dtq_coef_pages``
     - 4 pages, 2 jobs, 2 lane readers
     - Unbounded, ``abc pdr``
   * - ``dtq_coef_pages_cover``
     - ``dtq_coef_pages``
     - 4 pages, 2 jobs, 2 lane readers
     - Cover, 14 steps
   * - ``dtq_surv``
     - ``dtq_survivor_mem``
     - 4 survivor pages, 4 block entries
     - Unbounded, ``abc pdr``
   * - ``dtq_surv_cover``
     - ``dtq_survivor_mem``
     - 4 survivor pages, 4 block entries
     - Cover, 14 steps

``dtq_jobq`` proves every job-queue property except ``JobqDispOrder`` and
``JobqDispProgress``. For those two the PDR engine did not converge in the
runs made: 15 minutes at 4 jobs and at 2 jobs with every descriptor field
free, and 400 seconds for ``JobqDispOrder`` alone at 2 jobs with the fields
fixed as below. k-induction failed at 20 steps (4 jobs) and 16 steps (2
jobs), because the properties are not inductive without invariants on the
unit's internal state. They are proved to 20
steps at 2 jobs by ``dtq_jobq_order``, and every job-queue property is
proved to 16 steps on a 4-entry ring by ``dtq_jobq_ring4``. The cover run
``dtq_jobq_cover`` shows what the steps hold under the proof's assumptions.
A cancelled job retires and the ring is full by step 9, a length-error job
retires by step 10, an abandon of a dispatched job and back-to-back
transfers occur by step 11, a dispatched job retires by step 12, and a
transfer follows a complete turn of the 4-entry ring at step 14 in the
earlier order, in which a job was dispatched after its block report. With
dispatch once the block is matched, a job's life takes one more step, the
turn of the ring is reached at step 15, and a dispatch before the block
report (``CoverDispBeforeDone``) at step 10, so the ring proof runs to 16
steps and the cover run to 18. ``JobqDispProgress`` counts its bound from
the block match. The 20
steps of ``dtq_jobq_order`` are the deepest that end well inside its
time-out. The survivor memory holds no job ids, so its proof keeps the four
block entries of one lane and takes 4 pages in place of 12.

Job Queue Properties
--------------------

The job-queue checker ``dtq_jobq_check`` keeps a shadow ring built from
``tail_o``, ``retire_valid_o`` and the announcement, block, dispatch and
abandon ports. Its properties are listed below.

.. list-table:: Job-queue properties
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Holds that
   * - ``JobqTailStep``, ``JobqAllocFree``
     - ``tail_o`` moves by one entry at a time, onto an entry that is free
   * - ``JobqAllocAccepted``, ``JobqAcceptedBound``
     - every new entry carries the tag of the oldest accepted descriptor not
       yet in the ring, and at most two accepted descriptors wait outside it
   * - ``JobqRingShown``, ``JobqHeadShown``
     - ``job_info_o[j].valid`` and ``head_o`` match the shadow ring
   * - ``JobqAnnounceOnce``, ``JobqAnnounceOrder``
     - every job is announced to the coefficient writer once, in issue order
   * - ``JobqDispOneSlot``, ``JobqDispOnce``
     - an offer goes to one slot, and a job is transferred at most once
   * - ``JobqDispOrder``
     - a transfer finds every older job with status OK already transferred
   * - ``JobqDispAnnounced``, ``JobqOfferOk``
     - a transferred job was announced with ``drop`` clear, and had status
       OK in the cycle before its offer rose
   * - ``JobqDispProgress``
     - the oldest job with status OK that is not transferred, once its block
       is consumed, is transferred within ``NumJobs`` + 3 cycles while some
       slot holds ``disp_ready_i`` and every result ring is empty
   * - ``JobqAbandonOnce``, ``JobqAbandonStatus``, ``JobqAbandonNotOffered``
     - a job is abandoned at most once, only when cancelled or when its
       block failed after its transfer, and never while it is offered
   * - ``JobqAbandonAfterStatus``, ``JobqAbandonBound``
     - the abandon comes at least one cycle after the job's status left OK,
       and an owed abandon waits at most 2 ``NumJobs`` - 1 cycles while its
       job is not on the dispatch offer
   * - ``JobqLaneAbandonCopy``
     - every lane's abandon copy equals the main copy in every cycle
   * - ``JobqCancelOutcome``, ``JobqCancelDoneMatch``
     - each cancel handshake gives exactly one of ``cancel_done_o`` and
       ``cancel_drop_o`` in the next cycle, and ``cancel_done_o`` pulses
       exactly when a job newly shows status cancelled
   * - ``JobqRetireOrder``, ``JobqRetireDone``
     - the head of the shadow ring retires, and only once its three stream
       done bits and its block report have been seen and ``jobs_held_i`` was
       low in the cycle before
   * - ``JobqRetireDispatched``, ``JobqRetireAbandoned``
     - a job that retires with status OK was transferred, and a job retires
       abandoned exactly when it was cancelled or failed after its transfer
   * - ``JobqRetireNotAbandoning``
     - the head never retires in the cycle its own abandon is on the port
   * - ``JobqRetireProgress``
     - a head job that meets every retirement condition retires within 3
       cycles

Together these give that every accepted descriptor takes one entry, every
job with status OK is transferred exactly once in issue order, and every job
retires exactly once in issue order. The three output streams are inputs of
the queue here, so their order is not proved by this unit.

The input assumptions of ``dtq_jobq_fv`` follow the rules of the Job Port
specification. They are listed below.

.. list-table:: Job-queue assumptions
   :header-rows: 1
   :widths: 28 72

   * - Assumption
     - Rule
   * - ``QpEarlyRequested``, ``QpFullAfterEarly``
     - one early answer per request and one full answer per early answer,
       each in a later cycle, in any order and after any delay
   * - ``BlkDoneOldest``, ``BlkLenErrKept``
     - blocks are reported in announcement order, and a length error only
       for a job announced with ``drop`` clear and not cancel-freed
   * - ``PagesOwed``
     - the coefficient buffer never returns more credits than it holds for
       announced jobs
   * - ``ReadyHeld``
     - a lane slot keeps ``disp_ready_i`` high until it receives a job
   * - ``CommitInRing``, ``DoneAfterDispatch``
     - ``commit_i`` and ``stream_done_i`` bits are set only for jobs in the
       ring, and a stream finishes a job with status OK only after it shows
       dispatched
   * - ``MetricDoneCommitted``
     - the metric stream finishes a job only from the cycle of its commit
       on, because every job sends a metric beat and a job commits at its
       first TVALID on any stream

To keep the state small the harness fixes the fields that steer neither
order nor ownership: the QP is 30 at bit depth 8, every list is flat, both
banks are ready with table sets 0 and 1, parameters, summaries and
``slot_left_i`` are zero, every result ring shows 256 free tiles, and tags
take four values. Status errors still come from sizes, component, method,
table set and duplicate tags. Slot choice by positions and ring space are
therefore not covered by the proofs, only by simulation.

Page Properties
---------------

The coefficient-page checker ``dtq_coef_pages_check`` tracks which job owns
each page from the take of the spare page to its return. The survivor
checker ``dtq_surv_check`` tracks each survivor page as free, written by one
block entry or owed to the traceback. Their properties are listed below.

.. list-table:: Page properties
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Holds that
   * - ``CoefSpareUnowned``
     - the spare page offered to the writer belongs to no block
   * - ``CoefSpareShown``
     - a spare page is offered whenever a page has been free for two cycles
   * - ``CoefTableShown``
     - ``page_table_o`` shows the pages of every job that holds pages
   * - ``CoefCreditsOnce``
     - ``pages_freed_count_o`` returns a block's credits at its end when
       it keeps no pages, and otherwise once, on the first of its cancel free
       and reader free
   * - ``CoefReaderGrant``, ``CoefReaderProgress``
     - one reader free is granted per cycle, to a requesting lane, and a
       request waits fewer than ``NumLanes`` cycles
   * - ``SurvGrantOne``, ``SurvGrantRequested``
     - one grant per cycle, to a requesting entry
   * - ``SurvGrantPagesFree``, ``SurvGrantPagesDistinct``
     - a grant hands out distinct pages that are all free
   * - ``SurvOneOwner``
     - no page is written by two entries, or written and owed at once
   * - ``SurvFreeShown``
     - ``free_pages_o`` equals the shadow free set, so every page is freed
       exactly once, by the traceback or by an abandon, and none is lost
   * - ``SurvGrantWhenFree``
     - a request is granted in its cycle when at least 4 pages are free
   * - ``SurvReadOwed``
     - a survivor read is decided only of a page owed to the traceback or
       handed over in that cycle
   * - ``SurvReadTakenOwed``
     - a read taken into the memory's address registers, one cycle after its
       decision, is still of a page owed to the traceback, so no page is
       freed or written while a read of it is outstanding

The coefficient-page harness assumes the writer's rules: the spare is taken
only while offered, for the next page of a block whose job holds none, a
block ends with 1 to 4 credits and at least the pages it took, a whole block
keeps exactly its taken pages and frees none, and any other block frees
exactly its taken pages. A reader holds its free request and job until it
is granted. The survivor harness assumes the lane slot's and the traceback's
rules: an entry asks for 1 to 4 pages only while it holds none, it is never
released and abandoned at once nor in the cycle of its grant, and the
traceback frees only owed pages. The traceback decides a read only of a page
owed to it or handed over in that cycle, and never frees that page in the
cycle of the decision. ``SurvReadOwed`` therefore restates an assumption in
the proof and is checked against the traceback in simulation, while
``SurvReadTakenOwed`` is proved. The survivor RAM is replaced by a model
that returns zero, since its data play no part in ownership.

Results
-------

The table below gives the outcome and the wall-clock time of each proof as
measured by ``make formal`` with four proofs in parallel.

.. list-table:: Proof results (``make formal``)
   :header-rows: 1
   :widths: 30 20 50

   * - Proof
     - Result
     - Time
   * - ``dtq_jobq``
     - Pass, unbounded
     - 12 s
   * - ``dtq_jobq_order``
     - Pass, 20 steps
     - 4 s
   * - ``dtq_jobq_ring4``
     - Pass, 16 steps
     - 12 s
   * - ``dtq_jobq_cover``
     - Pass, every cover reached
     - 23 s
   * - ``dtq_coef_pages``
     - Pass, unbounded
     - 24 s
   * - ``dtq_coef_pages_cover``
     - Pass, every cover reached
     - 1 s
   * - ``dtq_surv``
     - Pass, unbounded
     - 6 s
   * - ``dtq_surv_cover``
     - Pass, every cover reached
     - 1 s

The run on commit 4c3bbd6 closed with ``formal: 8 passed, 0 failed``, four
proofs at a time, and the ``.ci/run`` of commit 6c98be5 gave the same
result. Each proof's time-out in its ``.sby`` file is between 300 and 600
seconds.

Four one-line faults, each applied once to a copy of its unit outside
``make formal``, were caught as listed below.

.. list-table:: Faults caught by the proofs
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Caught by
   * - Job queue retires without the metric stream's done bit
     - ``JobqRetireDone``, at step 7
   * - Job queue never passes over an error job whose block is consumed
     - ``JobqDispProgress``, at step 15
   * - Page list frees a job's pages twice when a cancel free and a reader
       free meet
     - ``CoefCreditsOnce``, at step 6
   * - Survivor pool keeps the pages of an abandoned entry
     - ``SurvFreeShown``, at step 4

Limits of the Proofs
--------------------

The points below are not proved, or are proved in part.

* ``JobqDispOrder`` and ``JobqDispProgress`` are bounded proofs only.
* The dispatch progress bound is not proved for slots held back by their
  positions or by ring space, because the harness fixes both.
* No proof covers the output unit, so the bound from a finished head job to
  its first beat and the order of the three output streams are checked by
  simulation only.
* The job queue is proved with the dispatcher inside it. The lanes are
  represented only by the rules of their ports, so the lane side of the
  dispatch handshake is checked by simulation only.
* The unit testbenches do not list the checker files, so in CI the checkers
  run in the top-level tests only. Built once with the files added, the job
  queue, coefficient buffer and lane unit testbenches passed with the
  checkers bound.
* ``JobqRetireProgress`` and the page checkers' timing (``CoefSpareShown``,
  ``SurvGrantWhenFree``) follow the present implementation, where a page
  returned in one cycle can be offered two cycles later and a request is
  granted in its cycle. They would need new bounds if that changes.
* ``SurvFreeShown`` and ``CoefTableShown`` rely on the ``free_pages_o`` and
  ``page_table_o`` ports.
* ``dtq_coef_pages`` is proved alone, on the page-list ports inside the
  coefficient buffer. The writer and the readers are represented by their
  rules, so the writer's own page use is checked by simulation only.
* The job-queue properties hold whether a job is dispatched after its block
  report or once the block's first beat is matched, because they ask only
  for an announcement before the transfer and use the block report as the
  start of the progress bound.

Coverage
========

Code coverage is collected by Verilator on the RTL of ``rtl/`` and merged
with ``verilator_coverage``. ``make coverage`` builds the top-level testbench
once with ``--coverage-line --coverage-user`` and the cover module
``dv/tb/dtq_tb_cover.sv`` bound into ``dtq_top``, and builds every unit
testbench of ``dv/unit`` once with the same flags. It runs every line of
``dv/tests.list``, known issues included, and every unit testbench, each
writing its own coverage file under ``build/coverage/dat``. The files are
merged into ``build/coverage/merged.dat``, annotated sources are written to
``build/coverage/annotate``, and ``dv/coverage/cov_report.py`` prints the
report to ``build/coverage/report.txt``.

Method
------

Verilator counts a block of statements as a line point and each arm of an
``if``, ``case`` or conditional operator as a branch point. An ``if`` with
no ``else`` gets a point for the arm not taken. Instances of one module are
folded, so a point counts as hit when any instance of its module hit it in
any run. A source line counts as hit when every point that covers it was hit.
Code of a generate branch that no instance elaborates has no points and does
not enter the figures. Testbench code (``dv/``) is left out. Functions in
packages count under the package.

The targets and the rules of the report are listed below.

.. list-table:: Coverage targets
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Rule
   * - Lines
     - At least 90% of the lines of ``rtl/`` after exclusions
   * - Branches
     - At least 90% of the branch points of ``rtl/`` after exclusions
   * - Cover points
     - Every cover property and every covergroup bin below hit at least
       once, except a property listed as a known issue
   * - Inputs
     - Every test of the list and every unit testbench wrote its coverage
       file, every line of the data parses, and no exclusion has gone stale
   * - Tests
     - Every top-level test passes, except a line marked ``known``, and
       every unit testbench passes

``make coverage`` fails when any rule is broken. The last line of the report
gives the line and branch figures and the cover points met.

Exclusions
----------

``dv/coverage/exclusions`` holds one exclusion per line, as a file, a start
pattern, an end pattern and the reason. The range runs from the one line of
the file that matches the start pattern to the first line after it that
matches the end pattern, so an edit elsewhere in the file moves the range
with its code. The start pattern names the code itself (a declaration or a
function header), not a line number. Two kinds of code are excluded: logic
that exists only for assertions (an ``ifndef SYNTHESIS`` block or a check
function called only by an assertion), and constant functions that fill a
``localparam`` table at elaboration and never run in simulation. Code that no
test reaches is a hole and is reported as such, not excluded.

The run fails when a start pattern matches no line or more than one, when an
end pattern has no match after its start, when the file is missing (for
example after code moved to a new module), and when a range holds no
coverage point. The report prints the resolved range of every exclusion with
the lines and branch points it removes, and their totals.

The same file holds two further kinds of line. A ``cover`` line waives a cover
point that cannot be written on the ports, and a ``known`` line marks a cover
property that is not hit for a known reason. A known property is printed as
a known issue and does not fail the run, in the same way as a ``known`` test
of the list.

Cover Properties
----------------

Each cover point of section Cover Points is written as a concurrent
``cover property`` or a covergroup in ``dv/tb/dtq_tb_cover.sv``, which is
bound into ``dtq_top``. It reads the ports of ``dtq_top`` and the lane probes
that the testbench uses (``issue``, ``cg_in``, ``tb_job_valid``,
``tb_job_ready`` and ``tb_job``). Monitor logic in the module keeps the
accepted descriptors in issue order, so that every metric beat, tile, cancel,
coefficient block and lane record is tied to its job. The job id of a lane
record is the accept count since reset modulo 32, because ids are allocated
and retired in order. Sequences that Verilator does not check (``or``,
``within``, ``[->N]``) are built as monitor state, and every cover property
is a single expression, either on the ports or on a flag that the monitor
holds for one cycle.
Unless stated, "done" means the metric beat of the job with status OK.

The cover points, their properties and the events they count are listed
below.

.. list-table:: Cover properties and covergroups
   :header-rows: 1
   :widths: 7 33 60

   * - No.
     - Property or covergroup
     - Event
   * - C1
     - ``cg_c01_methods``
     - Done, not transform skip, crossed over method (4), luma or chroma and
       intra or inter (16 bins)
   * - C2
     - ``cg_c02_luma_sizes``, ``cg_c02_chroma_sizes``
     - Done, not transform skip, crossed over log2 width and height, 25 luma
       and 16 chroma sizes
   * - C3
     - ``cg_c03_ts_sizes``
     - Done, transform skip, 16 sizes up to 32x32, and each of the four
       methods
   * - C4
     - ``c04_qp_min_done``, ``c04_qp_max_done``
     - Done at QP -12 and at QP 63
   * - C5
     - ``c05_gamma0_4x16``, ``c05_gamma0_32x8``, ``c05_gamma1_odd_sum``
     - Done at 4x16, at 32x8, and at a size whose log2 sum is odd
   * - C6
     - ``c06_sdh_span3``, ``c06_sdh_span4``
     - A level tile of an SDH job, not transform skip, whose first and last
       nonzero levels lie 3 and 4 scan positions apart
   * - C8
     - ``c08_swap_in_flight``
     - Done of a job whose block ended while an older job of another table
       set had entered a lane and not completed
   * - C9
     - ``c09_cancel_in_traceback``
     - A job cancelled after its traceback hand-off and before its first
       TVALID, ending CANCELLED
   * - C11
     - ``c11_dense_pair_waits``
     - A 32x32 block handed to the traceback of a lane within 128 cycles
       (one 32x32 traceback) of a 32x32 from the other slot
   * - C12
     - ``c12_slot_chain``
     - 32x32, 4x4 and 8x8 entering the loop of one slot in a row
   * - C13
     - ``c13_error_then_32``
     - The first beat of a block whose job ended with an error status, with
       more than 32 descriptors accepted after that job
   * - C14
     - ``c14_reset_mid_block``
     - Done of the first job after a reset that fell inside a block
   * - C15
     - ``c15_two_loads``
     - A second LOAD_CMD write with START and no slice start since the first
   * - C16
     - ``c16_slice_before_load``
     - Done of a slice start that was accepted before the LOAD of its set
   * - C17
     - ``c17_load_bus_error``, ``c17_load_malformed``
     - An R beat with a response other than OKAY, and a STATUS read with
       LOAD_RESULT MALFORMED
   * - C18
     - ``c18_cancel_same_cycle``, ``c18_cancel_one_late``
     - A cancel in the cycle of its job's first TVALID, and one cycle later
   * - C19
     - ``c19_cancel_with_waiting``
     - As C9, while a job with its block in has not entered a lane
   * - C20
     - ``c20_input_beyond_last``
     - Done of a job with nonzero input in a CG on a later diagonal than its
       emitted last position
   * - C21
     - ``c21_full_scale_32x32``, ``c21_qp63_4x4``
     - Done of a 32x32 at QP -12 with every input at +-32767, and of a 4x4
       at QP 63
   * - C22
     - ``c22_run_after_free``
     - Done of a job that entered a lane after a started DQ job was
       cancelled
   * - C23
     - ``c23_unused_set``
     - A LOAD_CMD START after a LOAD that finished OK and whose set no
       descriptor named
   * - C24
     - ``c24_tag_reuse``
     - Done of a job whose tag was last used by a cancelled job
   * - C25
     - ``c25_swap_back_in_load``
     - A slice start returning to the previous set while R beats of a LOAD
       are still due
   * - C26
     - ``c26_dense_run``
     - Eight 32x32 jobs done in a row, each within 400 cycles of the last
   * - C27
     - ``c27_stale_tag``
     - Done of the first job after a reset inside a block, with the tag of
       that block
   * - C28
     - ``cg_c28_status``
     - A metric beat of each of the eight status codes
   * - C29
     - ``c29_tid_counter``, ``c29_len_counter``
     - A nonzero read of CNT_TID_MISMATCH and of CNT_LEN_ERROR
   * - C30
     - ``c30_reset_in_traffic``
     - Done after a reset with jobs in flight
   * - C31
     - ``c31_apb_first_cycle``, ``c31_desc_first_cycle``
     - PSEL and a descriptor offered on one of the three rising edges after
       reset in which every ready output is still low
   * - C32
     - ``c32_lvl_stall``, ``c32_rec_stall``, ``c32_met_stall``,
       ``c32_coef_gap_before``, ``c32_coef_gap_in_block``
     - TVALID without TREADY on each output, and TVALID low on the
       coefficient input while a block is due and inside a block
   * - C33
     - ``c33_dz_clamp``, ``c33_dz_offset_job``
     - A DZ_OFFSET read of 256 after a write above 256, and a DZ job done
       after a DZ_OFFSET write
   * - C34
     - ``cg_c34_ts_qp``
     - Done, transform skip, at QP -12 and 63 for each component
   * - C35
     - ``c35_ts_last_cg_only``
     - Done, transform skip, with only the last tile nonzero
   * - C36
     - ``c36_ts_cancel_loop``, ``c36_ts_cancel_traceback``
     - A transform-skip job cancelled in its loop and after its traceback
       hand-off, with a DQ job in the other slot of its lane, ending
       CANCELLED
   * - C37
     - ``c37_ts_swap_in_flight``
     - As C8, with a transform-skip job on either side
   * - C38
     - ``c38_load_fail_waiting``
     - An error response to a LOAD while a slice start of its set waits
   * - C39
     - ``c39_other_load_waiting``
     - Done of a slice start that waited while a LOAD of another set was
       issued
   * - C40
     - ``c40_reset_beat_offered``, ``c40_reset_ar_pending``,
       ``c40_reset_burst_open``
     - A reset while a beat is held by a low TREADY, while ARVALID waits for
       ARREADY, and while R beats are due, each judged on the rising edge
       before the reset because the outputs clear at once
   * - C42
     - ``c42_last_tile_decides``, ``c42_len_error_after_gap``
     - Done of a block whose last beat follows a TVALID gap and holds a
       larger magnitude than every earlier beat, and a LEN_ERROR metric of a
       block with a TVALID gap inside it
   * - C43
     - ``c43_follows_last_idle``
     - A block of at most 8x8, accepted right after a 32x32, entering the
       other slot of the lane that the 32x32 entered while it was the only
       lane with no block in its loop
   * - C44
     - ``cg_c44_cg0_flag``
     - Done, not transform skip, with the last significant CG other than
       CG 0, crossed by method and by whether the first level tile (CG 0)
       holds a nonzero level
   * - C45
     - ``c45_zero_levels_rate``
     - Done with no nonzero level and a rate of 0
   * - C46
     - ``c46_cancel_held_streams``
     - CANCELLED metric of a 32x32 whose cancel was taken at least 64 cycles
       after its traceback hand-off and before any of its beats, while an
       older job held the level and reconstruction streams with TREADY low
   * - C47
     - ``cg_c47_joint_modes``
     - Done of a joint job, crossed over mode (3) and CSign (2), 6 bins
   * - C48
     - ``c48_sat_mode1``, ``c48_sat_mode3``
     - Done of a joint job of mode 1 and of mode 3 with ``sat`` set in its
       metric beat
   * - C49
     - ``c49_joint_whole``, ``c49_joint_short``, ``c49_joint_tlast_cb``,
       ``c49_joint_tuser_after_cb``, ``c49_joint_tid_mismatch``,
       ``c49_joint_dropped``
     - Done of a joint job after a block of 2N beats with TLAST on the last;
       a LEN_ERROR metric of a joint job whose block had TLAST on an even
       (Cr) beat before beat 2N; a LEN_ERROR metric of a joint job whose
       block had TLAST on an odd (Cb) beat; a LEN_ERROR metric of a joint
       job whose block was cut by a TUSER beat that followed a Cb beat; a
       joint block's first beat whose TID differs from the waiting job's
       tag; a joint job's block consumed to TLAST while the job is
       cancelled or an error job

Three cover points have no property and are waived in the exclusions file.
C7 (a fix-up raising a zero) depends on the move the design chose, which is
seen neither at the ports nor on the probes. C10 is a check of the model and
the testbench decoder without the design. C41 is the quality run, which
``tb-quality`` makes with its own block count.

Results
-------

The figures below were measured by the ``make coverage`` step of one
``.ci/run`` on a clean clone of commit 6c98be5 (``JOBS=8``), with every
top-level test and unit testbench built from the sources of that commit. The
coverage step took 525 s, and the whole run 12 min 21 s at a peak of 8.2
GB.

.. list-table:: Coverage measured by make coverage
   :header-rows: 1
   :widths: 34 22 44

   * - Figure
     - Target
     - Measured
   * - Lines of ``rtl/``
     - at least 90%
     - 98.3% (5,001 of 5,087)
   * - Branch points of ``rtl/``
     - at least 90%
     - 97.7% (1,876 of 1,921)
   * - Cover points
     - all hit
     - 43 of 43 cover points met, 3 waived, no known issue
   * - Excluded
     - every exclusion with a reason
     - 90 lines and 25 branch points in 15 ranges
   * - Top-level tests
     - all pass but ``known``
     - 100 passed, 0 failed, no known issue
   * - Unit testbenches
     - all pass
     - 10 of 10 passed

The per-module table, the resolved range of every exclusion and the full list
of holes are printed by the run. The holes are listed below by cause.

.. list-table:: Code not covered
   :header-rows: 1
   :widths: 32 68

   * - Module and lines
     - Cause
   * - ``dtq_pkg``, ``dtq_tpl_pkg``, ``dtq_rate_est``, ``dtq_trellis_rec``,
       ``dtq_cand_gen``, ``dtq_cand_setup``, ``dtq_coef_walker`` and
       ``dtq_coef_writer`` (``cg_log``)
     - Function arms that end in ``return``. Verilator 5.052 never counts
       such an arm, so they are counted as holes, not excluded.
   * - ``dtq_coef_walker``, ``dtq_out_tile_stream``, ``dtq_table_loader``
     - ``default`` arms of state machines. Not shown unreachable.
   * - ``dtq_qp_step`` (clip of the QP above 63)
     - No test drives a clipped QP above 63.
   * - ``dtq_lane_slot``, ``dtq_traceback``
     - Set-up parity with both set-up flags, and a traceback killed on its
       first beat. No test reaches these states.
   * - ``dtq_coef_pages_check``, ``dtq_jobq_check``
     - One arm each of the bound checkers in ``rtl/check``, which are counted
       with the design.

The directed tests ``irq_clear_event``, ``lambda_saturation`` and
``cancel_tb_queued`` stimulate three of the cover properties that the RTL
declares itself. These properties are printed with their hit counts and do
not gate the run. ``CoverDispOfferHeld`` is hit only by the job queue unit
testbench, which turns the ready of a slot off in some phases while an offer
can be waiting. At the top level a lane slot keeps ``disp_ready_i`` high
until it receives a job (section Dispatch of the job port), so an offer is
expected to be taken in its first cycle there. ``EventOnClear``,
``LambdaSaturated`` and ``AbandonQueued`` are hit by their directed tests.
``LateCancel`` (``dtq_out_metric``) is hit by ``cancel_metric_waiting``,
whose cancels of a job whose metric record waits behind an older job's held
beat are honoured and rewrite the record. ``ReportWhileOffered``
(``dtq_lane_slot``) is aimed at by ``dispatch_report_offer`` and has no hit,
for the same reason as ``CoverDispOfferHeld``: an offer is taken in its
first cycle at the top level, so a block report never meets an offer that
waits. ``AbandonWithLastReadTaken`` (``dtq_traceback``), an abandon in the
cycle the survivor memory takes the last read of a page, has no hit at the
top level. The lane unit testbench aims abandons at each cycle from the
traceback start, but its hits are not counted in this figure. In all, 87 of
the 89 cover properties of the RTL were hit.

Cover point C4 does not see the bit depth of QP 63, which is set by the table
image rather than at the ports, and C34 cannot see the chroma QP offsets or
the transform-skip minimum QP of the image for the same reason.

Run Time
--------

The steps of an earlier ``make coverage BUILD=<dir> JOBS=6`` run on commit
ecb61fb and of the builds before it are listed below. Every figure is a wall
time on a machine shared with synthesis and layout jobs (load average
between 28 and 38 on 8 cores).

.. list-table:: Run time of the coverage steps
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Time
   * - Unit coverage builds of eight units, three or four at a time, two
       compile jobs each
     - 19 min and 13 min in two attempts, the first cut short by the
       compiler crash described below
   * - Unit coverage builds of the lane and trellis testbenches, two at a
       time, one compile job each
     - 13 min
   * - Top-level coverage build, ``JOBS=6``
     - 15 min, and 9 min after a change to the testbench
   * - Unit runs and the top-level list at ``JOBS=6``, side by side, with
       merge and report
     - 650 s (the lane unit testbench 165 s, the longest top-level test
       148 s, the list 3,420 s of test time in all)

The unit builds and the top-level build run side by side, so a run from an
empty build folder takes the longer of the two halves. On this machine under
that load the unit half is the longer, and the whole run is estimated at 30
to 45 minutes. This total was not measured in one piece. Beside the other targets of ``make -j4 ci`` it will take longer,
because ``test`` builds the same testbenches without coverage and
``mutants`` and ``formal`` run at the same time. The whole of ``make ci``
was not run with coverage in it.

The C++ compiler crashes at ``-Os`` (GCC 12, internal compiler error) on the
coverage build of the lane unit testbench, whose largest function holds about
37,000 lines. The unit coverage builds therefore compile their fast files at
``-O1``, as the top-level testbench does. The coverage set-up of the top
level is split by ``--output-split-cfuncs 2000``, without which the compiler
did not finish in an hour.

The coverage run builds and runs every top-level test and every unit
testbench with the pass rules of ``make test``, so it can take the place of
the builds of ``test-unit`` and ``test-top`` in CI. The model tests and the
500-block quality run would remain in ``make test``.
