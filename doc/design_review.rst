=======================================
Dunbar-TQ Design Review
=======================================

.. sectnum::

Review Table
============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second review of the plan followed later. Rows
17 to 21 come from a review of block turnover in a slot, rows 22 to 29 from
a review of the interface between the lane units that implements it, and
rows 30 to 36 from a review of the changes that shorten a large job's
residence around its loop (traceback at eight stages per cycle, the rate
accountant trailing the tile writes, and dispatch ahead of the last input
beat), held on their written design. Rows 37 to 40 come from a review of the
abandon broadcast leaving the job queue from a register, with one copy per
lane, held on the changed job interface. Rows 41 to 45 come from a review of
the plan for joint Cb-Cr residual quantization, which found the joint
coefficient, weight and orthogonal term exact for all three modes and both
signs wherever the coefficient is neither rounded nor clipped. Rows 46 and
47 come from a review of the joint design as built (the weight applied to D
in the output unit, the joint totals then carried through the job queue,
the two QPs of a joint job and the longer QP pipeline), held on its written
design.
Rows 48 to 52 come from a review of the joint remainder, held on its plan
before design work. The plan keeps the rounding remainder beside every joint
coefficient, takes every decision on the exact joint value and reports the
two components' exact error, where the first joint design reported D = 40
for a 4x4 mode-2 block of a = 1 and b = 0 whose true error is 16 (row 46).
Each finding below was worked as a concrete case. The table gives the
failing case, its severity, the fix now in the design or the reason for
none, and the test or run that covers it. Test names refer to
``dv/tests.list`` and the unit test directories under ``dv/unit``.

.. list-table:: Findings
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two dense 32x32 blocks finish within a few cycles in both slots of one
       lane, or one slot runs 32x32, then 4x4, then 8x8. With one survivor
       region per slot, the next block overwrites stages that the previous
       block's queued traceback has not read yet, and the wrong levels stay
       self-consistent.
     - high
     - Survivor memory is a pool of 256-stage pages per lane. A slot takes
       pages when it starts a block and waits if too few are free. Pages
       return as the traceback reads them, tracebacks run in finish order,
       and an assertion forbids a write into a page still owed to a
       traceback.
     - Top-level tests ``dense_32x32`` and ``slot_sequence`` (and their
       scalar variants) against the model; the lane unit testbench's directed
       cases; the survivor-page assertions in ``dtq_survivor_mem`` in every
       test.
   * - 2
     - An error job retires before its coefficient block arrives, 32 more
       descriptors wrap onto its ring entry, and the late block is written
       into the new job. A reset in mid-block makes the remaining beats look
       like the next job's block.
     - high
     - The stream carries the tag in TID and the first beat is marked in
       TUSER. A job retires only after its block has been consumed. A block
       whose TID differs from the oldest waiting job's tag is dropped and
       counted, and beats are discarded until the next first beat.
     - Top-level tests ``error_then_32``, ``reset_mid_block`` and
       ``stale_tag_after_reset`` (and scalar variants); the coefficient-
       buffer unit testbench (TID mismatch, reset in mid-block).
   * - 3
     - A second LOAD overwrites a bank that is loaded but not yet swapped
       in, so a slice runs on the next slice's tables, and firmware has no
       safe moment to load.
     - high
     - Table sets carry a 4-bit id in the LOAD command and in every
       descriptor. A slice start naming another set waits for that set and
       then swaps. The swap is reported by a status bit and an interrupt.
       The refusal rule was later replaced (second review, case 2).
     - Top-level tests ``table_two_loads``, ``table_slice_before_load``,
       ``table_axi_error`` and ``table_swap_in_flight``; the table unit
       testbench.
   * - 4
     - A cancel arrives after a stream has raised TVALID for the job but
       before the transfer, and AXI4-Stream forbids withdrawing the beat.
     - medium
     - A committed bit is set in the cycle a stream first raises TVALID for
       the job. Only uncommitted jobs can be cancelled, and a cancel in the
       same cycle as the first TVALID loses.
     - Top-level test ``cancel_first_valid``; the job-queue unit testbench
       (cancel one cycle before, in and after the first TVALID).
   * - 5
     - A job's reader frees its pages at its last tile, a waiting job takes
       them, and a cancel during traceback frees them again, so two jobs
       share pages.
     - high
     - A holds-pages bit per job makes the reader's free and the cancel's
       free exclusive. Every record downstream carries the job id, so a
       cancelled job's results never reach another job.
     - Top-level tests ``cancel_traceback`` and ``cancel_traceback_scalar``;
       the coefficient-buffer unit testbench (cancel free in the reader's
       free cycle, cancel during another block); the assertion
       ``FreeSourcesDisjoint``.
   * - 6
     - D leaves out the coefficients above the last possible position. An
       8x8 block with small coefficients above position 5 reports D over
       positions 0 to 5 only.
     - high
     - Each tile's sum of squares is stored beside it at input. The reader
       totals the tiles above the last possible CG, and processing starts at
       the top of the last possible CG, so D covers the whole coded region.
     - Top-level test ``sparse_subthreshold``; the J invariant, which
       recomputes D over the whole coded region in every test.
   * - 7
     - Transform-skip blocks are processed in reverse with right and below
       templates, where transform-skip residual coding runs forward with
       left and above contexts, sign contexts, level remapping and its own
       group-flag inference.
     - medium
     - Transform-skip jobs run forward from DC over the whole coded region
       with a left and above template and the transform-skip rules, in the
       lane and in the accountant. The flag of the region's last CG is
       inferred on a path with no coded CG before it, by the same rule in
       the loop and the accountant.
     - Top-level tests ``ts_sizes``, ``ts_sizes_all``, ``ts_qp``,
       ``ts_last_cg``, ``ts_cancel`` and ``ts_table_swap`` against the
       model; the transform-skip blocks of the lane, trellis, coefficient
       buffer and output unit testbenches.
   * - 8
     - With 32 job entries and 2,048-coefficient result rings, the fixed mix
       reaches only 3.5 to 3.7 coefficients per cycle, because a dense 32x32
       job holds its entry for about 2,400 cycles.
     - high
     - Result rings of 4,096 coefficients per lane. Traceback starts as the
       loop ends, the output streams tiles as they are written, and the
       accountant reads one tile per cycle. The 32-job limit stays.
     - Top-level test ``throughput``. Measured 3.853 coefficients per cycle
       sustained against 4.0, listed as a known issue.
   * - 9
     - The 48-bit cost overflows at the ends of the QP range. At QP -12 and
       10 bits a 32x32 block of full-scale coefficients drives the uncoded
       path past 2^48, while QP 63 needs fine rate steps.
     - high
     - A per-job binary point chosen from max abs(c), the region size and
       lambda, applied as shifts outside the loop, with saturating
       distortions.
     - Top-level tests ``full_scale`` and ``qp_extremes``; the candidate-
       generator unit testbench with binary points below 8.
   * - 10
     - Loop stage 1 holds the template class, the class select, a
       five-operand sum and a 48-bit add, about 2.7 ns. Stage 2 is close to
       the limit at a CG boundary.
     - medium
     - Template-independent sums are formed before the loop, stage 1 holds
       the class select and one add, stage 2 compares all pairs, and the
       next CG's set-up is prepared ahead.
     - ``make synth DESIGN_NAME=dtq_trellis``: worst setup slack +157.4 ps at
       400 MHz, slow corner, after synthesis.
   * - 11
     - Cancelled jobs never return their survivor pages. After three
       cancelled 32x32 jobs in one lane with 12 pages the free list is
       empty, the next job waits forever, and every stream stops behind it.
     - high
     - An abandoned block returns all its unread survivor pages after its
       last pending write. An assertion checks that every page is free when
       the lane is idle.
     - The trellis unit testbench (random abandons, every page free at the
       end); top-level ``cancel_traceback``; the assertion that every page is
       free when the lane is idle.
   * - 12
     - A set is loaded for a slice that is then dropped. The next slice
       start names a third set and waits, and its LOAD is refused because
       the unused set is ready but not swapped in. Only a reset recovers.
     - high
     - A LOAD is refused only while another LOAD is in progress. An
       accepted LOAD replaces a ready set that was not swapped in.
     - Top-level test ``table_unused_set``; the table unit testbench
       (successive LOADs into the bank that is not active).
   * - 13
     - A cancelled job at the head of a full ring retires while its finished
       loop still waits for the lane's traceback. The next descriptor takes
       the same job id, and the stale records are credited to the new job.
     - high
     - A cancelled job retires only when no lane unit and no accountant
       holds a record of it, reported per job id by every lane and by the
       output unit.
     - The job-queue unit testbench (cancel while a lane holds the job,
       retirement held by ``jobs_held``); top-level ``cancel_traceback``.
   * - 14
     - Set 2 is active and bank 0 still holds set 1 with jobs in flight. A
       LOAD of set 3 waits for bank 0 to drain, then a slice start names set
       1. Either the slice runs on set 3's tables, or firmware that
       alternates two sets waits for a LOAD it did not expect to need.
     - medium
     - A swapped-out set stays ready until a LOAD is accepted. The accepted
       LOAD fixes its target bank and at once makes that bank's set
       unavailable to new slice starts, while jobs in flight keep using it.
     - Top-level test ``table_swap_back`` and its scalar variant.
   * - 15
     - The loop reads one rate row per cycle with both slots busy, which
       takes the rate RAM's only read port, so the accountant either stalls
       the loop or waits about 2,000 cycles behind two dense 32x32 blocks.
     - high
     - Each accountant keeps its own copy of the rate rows, written by the
       same broadcast as the lane's rate RAM.
     - The accountant's own copy of the rate rows in ``dtq_rate_acct``; its
       effect is part of the ``throughput`` measurement.
   * - 16
     - After 63 of 64 beats of a tag-0 block the block is reset. Mode
       decision reuses tag 0 for a 4x4 job, and the leftover beat, with TID
       0 and TLAST, is taken as the new block.
     - high
     - TUSER marks the first beat of every block. After a reset, and after
       any dropped block, the writer discards beats until one with TUSER
       high.
     - Top-level test ``stale_tag_after_reset`` and its scalar variant; the
       coefficient-buffer unit testbench (stray beat without TUSER).
   * - 17
     - A lane slot has one finish entry. Slot B's 32x32 holds the lane's
       traceback for 256 cycles, slot A's block N finishes behind it, and
       slot A's 4x4 N+1 finishes 35 cycles later and overwrites N's final
       node. N never reaches traceback and the in-order output stops at N.
     - high
     - Each slot has two block entries. An entry holds its block from
       dispatch until the traceback takes it, so the two entries are also
       the slot's two finish entries, and a per-lane queue hands the four
       entries to the traceback in the order their loops finished.
     - Top-level test ``finish_queue``; the slot assertion that a final node
       only reaches an entry waiting for it (``FinishIntoWaitingEntry``);
       ``dtq_lane_tb`` (back-to-back blocks in both slots).
   * - 18
     - A cancel during the traceback of a 32x32 on pages P0 to P3 returns
       all four pages after the traceback has already returned P3 and the
       other slot has taken it, so two blocks write P3.
     - high
     - Every page is freed once, by the traceback's read or by the abandon.
       Pages are owed to the traceback from the hand-off, and the survivor
       memory checks ownership per entry.
     - Top-level tests ``cancel_traceback_start`` and ``cancel_traceback``;
       the survivor-memory assertions (no page lost, free only owed pages, no
       write into an owed page, never released and abandoned together).
   * - 19
     - Dispatch by the most free ring space sends a 4x4 to a lane whose only
       free entry waits behind a 32x32 with 1,952 cycles left, while another
       lane is idle. The 31 jobs behind the 4x4 wait for it.
     - high
     - A job goes to the eligible slot that frees first: an idle slot, else
       the one with the fewest positions left (``slot_left_o``). Ring space
       decides eligibility and breaks ties.
     - Top-level tests ``dispatch_free_first``, ``throughput`` and
       ``throughput_scalar``; ``dtq_jobq_tb``.
   * - 20
     - With one set of per-block registers per slot, the last CG of a DQ
       block at QP 22 is reconstructed with the next block's transform-skip
       form and QP 37 scale, and the rest of a block is quantized with the
       next block's scaling list.
     - medium
     - Every per-block register of the candidate generator, rate estimator
       and loop is held per slot and parity and written by the block's
       set-up records, which travel in band ahead of its first position.
       Later units take per-block values from the record and the block
       header that travel with the block.
     - Top-level test ``chain_alternate``; the directed back-to-back case of
       ``tb_cand_gen``; the set-up checks of ``dtq_lane_tb``.
   * - 21
     - At 4.0 coefficients per cycle the 32-job window allows a mean
       residence of 2,304 cycles, while a dense 32x32 job stays about
       2,475, so the window and not the slots limits throughput.
     - high
     - Slot turnover without draining (rows 17 to 20). The residence of
       large jobs outside the loop is measured, and the throughput figure
       and its miss are reported.
     - Top-level tests ``residence_32x32`` and ``throughput`` (breakdown of
       slot turns and residence in their NOTE lines).
   * - 22
     - The slot's parity alternates at dispatch. The younger entry is
       abandoned while it waits for its reader request, and the slot then
       takes no dispatch until the older entry frees.
     - low
     - Blocks enter the loop in the order of their reader requests, not by
       a run pointer, so no block waits on an empty entry. The lost dispatch
       opportunity is accepted.
     - ``dtq_lane_tb`` (random abandons of the older and of the younger
       entry of a slot, before the first tile among other points).
   * - 23
     - A 32x32 is cancelled after its fifth tile. The reader still holds 59
       tiles for the slot, so the next block's reader request never issues
       and the lane's shared request port stops both slots.
     - high
     - An abandoned entry keeps taking and discarding its block's tiles
       through the last one, and frees only after that and the pipe drain.
     - ``dtq_lane_tb`` (abandons during positions); top-level
       ``cancel_early`` and ``ts_cancel``.
   * - 24
     - A cancel arrives after a block's first set-up record left the lane
       but before it reached the loop, so the loop, still configured with
       the previous job of that parity, sets no drop bit, and the block's
       first positions write survivor stages.
     - medium
     - The lane keeps a dead bit per job id, set by every abandon and
       cleared when the id is next dispatched to the lane. The loop drops
       every record of a job whose bit is set, whatever its path latency,
       and compares the job id at every later stage.
     - ``dtq_trellis_tb`` (abandons at every stage, including set-up records
       after their job's abandon), ``dtq_lane_tb`` (abandoned ids dispatched
       again as soon as the lane releases them).
   * - 25
     - A slot whose only block waits for survivor pages reports no
       positions left, so a 4x4 is sent behind it and waits about 2,100
       cycles.
     - medium
     - ``slot_left_o`` gives the positions of the running block, or of the
       waiting block when none runs.
     - The ``slot_left_o`` checks of ``dtq_lane_tb``; top-level
       ``dispatch_free_first``.
   * - 26
     - A block without a significant coefficient has no set-up, no loop and
       no final node, so an entry that waits for its final node never frees.
     - medium
     - Such a block takes no pages and no set-up, and is queued for the
       traceback when its single tile is taken.
     - ``dtq_lane_tb`` (one block in ten is empty).
   * - 27
     - An abandon in the cycle the queue head is handed to the traceback,
       or in the cycle of the block's final node, frees pages twice or
       queues an abandoned block.
     - medium
     - The abandon wins: the hand-off is withheld, the final node is not
       queued, and a queued entry leaves the queue at once.
     - Slot assertions ``ReleaseQueuedEntry`` and ``StartedBlockEnds``;
       ``dtq_trellis_tb`` (abandons at the cycle of the last position and
       of the pending final node).
   * - 28
     - The set-up takes three issue turns per block, because the rate
       estimator reads three block rows on its single RAM read port.
     - low
     - The rate estimator keeps the last-prefix and group-flag entries of
       both banks in registers, written with the rate rows, and reads them by
       bank, component and size. A block has one set-up record, and its first
       position can enter on the slot's second turn after the previous
       block's last position.
     - ``dtq_lane_tb`` (a chain of dense 4x4 blocks in one slot, bound of
       two turns); top-level test ``chain_small`` (same bound, a known issue);
       ``tb_cand_gen`` and ``dtq_trellis_tb`` with one set-up record per
       block.
   * - 29
     - A slot whose two entries both hold finished blocks behind another
       slot's 32x32 traceback takes no dispatch for up to 190 cycles.
     - low
     - Accepted and measured rather than adding entries.
     - The slot-turn breakdown of ``throughput``.
   * - 30
     - A job dispatched ahead of its last input beat has no block summary
       yet, but the lane took its cost point from ``max_mag``, chose Empty or
       Alloc by ``any_sig`` and sized its survivor pages by ``last_cg``, all
       from the dispatch record. A dense 32x32 with small coefficients in its
       first tile and full-scale ones in its last got a fine binary point and
       saturated its zero distortions, and a block whose only significant tile
       came last got one survivor page where it needed four. No port carried
       the later report to the lane, or kept a lane from reading a block that
       ended with a length error.
     - high
     - The coefficient writer sends a match pulse at the block's first beat
       and reports the block 4 cycles after its last beat. The job queue
       passes the report to the lane slot, in the dispatch record when it is
       already in and by a report broadcast otherwise. A slot waits for the
       report in a Wait state before its read request, survivor pages and
       set-up, which take the summary from the report. A block reported with
       a length error is never read. The job queue abandons it.
     - Top-level ``dispatch_early_block``, ``len_and_tid``,
       ``residence_32x32``; ``dtq_coef_buf_tb`` with the assertion that no
       reader accepts a request for a block with a length error;
       ``dtq_jobq_tb``.
   * - 31
     - ``slot_left`` had no value for a slot whose block was dispatched but
       not yet reported, so a 4x4 chosen right after a dense 32x32 tied with
       an idle slot and went behind the 32x32.
     - medium
     - Until the report arrives the slot gives the coded region's stage count
       as ``slot_left``.
     - Top-level ``dispatch_unreported_slot``.
   * - 32
     - The group decision's four CG entries and 12-cycle latency admit four
       CGs every 14 cycles, so a dense 32x32 traceback would take about 224
       cycles instead of 128.
     - medium
     - The group decision holds five tile entries, takes one beat every
       cycle, and states its latency and header-queue depth in the sign data
       hiding specification, section Flow Control.
     - ``tb_group_dec`` at one beat per cycle; the rate segment of
       ``dtq_lane_tb`` (a dense 32x32 ends at most 131 cycles after its
       hand-off); top-level ``residence_32x32`` with its budget.
   * - 33
     - The accountant's held-back terms charged the inferred group flag of CG
       0, as csbf[0][1] when CG 0 held a nonzero level and as csbf[ctx][0]
       when it did not, so R exceeded the defined rate by one entry.
     - medium
     - CG 0 adds no group-flag cost to either held term.
     - Top-level ``rate_cg0_flag``; ``dtq_output_tb``.
   * - 34
     - An all-zero block, or a block whose trellis ends in the uncoded state,
       reported R above 0 from the sig costs of its zero tile.
     - medium
     - A block without a nonzero level reports R = 0. Terms of CG 0 are held
       until a nonzero level is seen.
     - Top-level ``rate_all_zero``; ``dtq_output_tb``.
   * - 35
     - Tiles written in forward order commit a job at its first tile beat, so
       a cancel later in the traceback is dropped, and the cancel tests could
       pass without ever abandoning a running traceback.
     - medium
     - Accepted. A cancel is honoured until the job's first beat is offered,
       as the cancel rules state. The cancel tests hold an older job on both
       tile streams so that the job under test is still uncommitted when its
       traceback has freed a page.
     - Top-level ``cancel_traceback_held`` and ``ts_cancel`` (the stage of
       each cancel confirmed on the lane probes).
   * - 36
     - Passages elsewhere in the documents still described the old order:
       the accountant reading the level ring, dispatch after the block is
       consumed, the result following the summary by a few tens of cycles,
       and a page freed at its last row.
     - low
     - The passages in the job, output and trellis specifications were
       rewritten to the new design.
     - Reading of the sections named.
   * - 37
     - A job dispatched while its block streams in ends short (TLAST on its
       second beat). Its length error raises an abandon, which drove the
       cancel-honoured event of the counters, so CNT_CANCEL_DONE read 1
       with no cancel sent.
     - low
     - The job queue pulses ``cancel_done_o`` one cycle after an honoured
       cancel, from the cancel match, and the counter takes it. Each cancel
       gives exactly one of ``cancel_done_o`` and ``cancel_drop_o``.
     - ``dtq_jobq_tb`` (a length-error abandon without ``cancel_done_o``);
       the job-queue proofs (``JobqCancelOutcome``, ``JobqCancelDoneMatch``);
       top-level ``dispatch_early_block``, which reads both cancel counters
       after two such length errors (it read 2 on the earlier wiring).
   * - 38
     - The job interface said that every effect of a cancel shows in the next
       cycle, named the main abandon copy as the lanes' input, left out which
       job the abandon pick skips, and gave no bound on the abandon delay. A
       model written from it expects the abandon one cycle early.
     - low
     - The Cancels section gives status and ``cancel_free`` in the cycle
       after the cancel and the abandon from the second cycle, the pick rule
       (lowest pending job id, the job on the dispatch offer skipped) and a
       bound of 64 cycles plus the time on the offer. The lane copies are
       named where the lanes use them.
     - ``JobqAbandonBound`` and ``JobqAbandonAfterStatus`` in the job-queue
       proofs (unbounded at 2 jobs, 16 steps at 4 jobs) and in every
       simulation at 32 jobs; no test reaches the worst-case delay.
   * - 39
     - Nothing checked that each lane's abandon copy equals the main copy, or
       that the head job does not retire in the cycle its own abandon is on
       the port, so a stale or wrong lane copy would go unseen.
     - medium
     - Properties for every lane copy, for retirement against the abandon on
       the port and for the cancel outcome. Unit cases cancel a job in the
       dispatch choice cycle, in the first offer cycle with the slot not
       ready and in the transfer cycle.
     - ``dtq_jobq_tb``; ``make formal``; ``make gate-reset-jobq`` with the
       six lane abandon valids and ``cancel_done_o`` among its 24 control
       outputs.
   * - 40
     - A cancelled job's metric beat leaves before its lane has drained, so
       the job stays in the ring for about 20 more cycles. Mode decision that
       reuses the tag right after the beat gets ``StatusDupTag``, and no port
       shows when a tag is free again.
     - low
     - The descriptor port states that a tag may be used again once 31
       other descriptors have been accepted after it, because the ring holds
       32 jobs and admits in order.
     - Reading of the descriptor section; the duplicate-tag case of
       ``error_status``. No test reuses a tag right after its metric beat.
   * - 41
     - The joint QP was derived in the wrong order. The plan added the joint
       offset before the CbCr table, where the standard reads the table at
       Clip3(-QpBdOffset, 63, QpY), adds the offset to the entry and then
       clips. At 10 bits, with table pivots (30, 30) and (42, 36), QpY 40
       with offset -2 gave Qp' 46 instead of 45, and QpY 63 with offset +6
       gave 69 instead of 75, so every reconstruction differed from a
       decoder's.
     - high
     - The functional specification gives the standard's order, the same as
       for Cb and Cr (section QP Derivation).
     - Top-level tests ``joint_qp_order`` (both cases and the Cb and Cr
       paths of modes 1 and 3, expected Qp' worked from the standard by
       hand) and ``joint_qp_extremes``.
   * - 42
     - Cb and Cr beats were paired across block ends. An 8x8 joint block cut
       after a Cb beat, by TLAST on it or by a TUSER beat next, could leave
       the held Cb beat to pair with the next block's first beat, and the
       per-block totals could carry over into the next block.
     - high
     - Joint blocks use the TUSER framing of every block with twice the
       tiles as their length. A block that ends on a Cb beat is a length
       error, the held beat and any joint tile in flight are discarded at
       every block end, and every per-block total starts again at a block's
       first beat.
     - Top-level tests ``joint_framing`` (TLAST on a Cb beat, a TUSER beat
       after a Cb beat, a wrong TID on the first beat, each followed by a
       good joint block) and ``joint_reset_mid_block``, against the model.
       ``joint_short_cr`` (joint blocks that end on a Cr beat before 2N
       beats) is a known issue (Dunbar-TQ Verification Plan, section
       Limitations).
   * - 43
     - A clipped joint coefficient understated D. In mode 1 with s = +1 and
       a = b = 30,000, c = 36,000 is stored as 32,767, and the plan's D of
       180.0e6 was 6.8% below the true two-component error of 193.07e6.
       This biases mode decision towards the joint mode, and a
       double-precision trellis fed the same clipped c cannot see it. The
       energy of the tiles above the last possible CG also went into D
       without the weight.
     - high
     - The writer flags a block with a clipped joint coefficient, the
       metric beat carries the flag, and the functional specification names
       D of such a block a lower bound (section Distortion). The
       double-precision trellis of the quality run is given the unrounded,
       unclipped c when joint blocks enter that run. D applies the weight to every
       per-position error and to the energy above the last possible CG.
     - Top-level tests ``joint_saturation`` (full-scale Cb and Cr of equal
       sign in modes 1 and 3, flag set and D as specified) and
       ``joint_sparse`` (J invariant), with the check of D against the two
       components' error in both. The model's joint-share run
       (``make -f dv/model/model.mk joint-share``) gives the
       double-precision trellis the unrounded, unclipped values. The
       quality run through the design holds no joint blocks (Dunbar-TQ
       Verification Plan, section Limitations).
   * - 44
     - Mode 2 priced its bits at the lambda of Qp'CbCr. With a joint offset
       of -2 and equal tables that lambda was 0.63 of Cb's, so mode 2 at
       100 bits (D + 6,300) beat mode 1 at 80 bits (D + 8,000) for the same
       D.
     - medium
     - Lambda is taken at Qp'Cb for modes 1 and 2 and at Qp'Cr for mode 3,
       and the joint QP sets only the step size.
     - Top-level test ``joint_lambda`` (nonzero joint offset, against the
       model and the J invariant).
   * - 45
     - Inter jobs accepted modes 1 and 3, which no bitstream can carry,
       because the joint flag of an inter block is sent only when both
       chroma blocks are coded. The plan also spoke of trying both signs,
       where CSign is the picture's.
     - medium
     - Mode 1 or 3 on an inter job is a field error, inter jobs allow mode
       2 only, and every joint job carries the picture's CSign in its
       descriptor.
     - Top-level tests ``joint_validation`` (inter jobs with mode 1 and
       with mode 3 complete as field errors) and ``joint_inter`` (inter
       mode 2 of every method runs).
   * - 46
     - Rounding of the joint coefficient moves D away from the two
       components' error, most where the residual is small. In mode 2 with
       s = +1, a 4x4 block with a = 1 and b = 0 at every position quantizes
       to zero and reports D = 2 x 16 + 16 / 2 = 40, where the true error
       and the D of separate Cb and Cr jobs are 16. In mode 1 with a = b = 1
       the block reports D = 23 against 32. The weight applied once to E is
       exact, so D equals its definition bit for bit, but the definition
       holds the error of the rounded c.
     - medium
     - The coefficient writer keeps the remainder rho = t - k c' of every
       joint position beside its tile, and rho travels with its coefficient
       to the dequantizer. Every decision of a joint job is taken on the
       exact value x = c' + rho / k, and D is formed from E, P, Q and the
       orthogonal total, so it equals the two components' error floored for
       every block without ``sat`` (functional specification, sections
       Remainder, Exact Joint Value and Distortion). The case above now
       reports 16, and the mode-1 block 32.
     - Top-level test ``joint_d_worked``, the check of D against the two
       components' error in every joint test, and the model's joint-share
       run (``make -f dv/model/model.mk joint-share``).
   * - 47
     - The QP unit's response moved from 7 to 11 cycles after its request,
       which delays the announcement of every job to the coefficient writer
       by 4 cycles. With the job ring full, a block whose first beat is
       ready at its descriptor waits for that announcement, so the residence
       of every job grows by up to 4 cycles (about -0.007 coefficients per
       cycle at 4.0 by the review's estimate) and the 16x16 latency counted
       from a first beat offered with its descriptor by up to 4 cycles.
     - low
     - The QP unit answers the fields of the block announcement
       (``zero_thr``, ``joint`` and ``csign``) 7 cycles after the request
       in an early answer, and the job queue announces the block from it,
       as before the joint design, which takes the 4 cycles back. The rest
       of the answer still comes 11 cycles after the request, and the job
       queue chooses a job for dispatch and retires it only once that full
       answer is in.
     - Top-level test ``finish_queue`` (seed 38). ``throughput``,
       ``throughput_lists`` and ``latency`` measured by ``make test`` before
       and after the change (combined lines), which gave 4.148 and then
       4.158, 4.216 and then 4.217, and 605 cycles both times. The
       early-answer assertions of ``dtq_qp_scale`` and ``dtq_job_queue``,
       the job queue unit testbench with late and reordered full answers,
       and the proofs
       ``dtq_jobq``, ``dtq_jobq_order``, ``dtq_jobq_ring4`` and
       ``dtq_jobq_cover``.
   * - 48
     - The D formulas of the joint remainder plan were fed a weighted E and
       an orthogonal total already divided by k. In mode 2 with s = +1, a
       4x4 block of a = 1 and b = 0 with every level 0 has a true error of
       16. With orth taken as 8 the formula gave 12, with E weighted as well
       44, and with E taken on x it gave -8, which wraps in an unsigned
       field. In mode 1 with a = 1 and b = 0 it gave 13 against 16 with orth
       taken as 3.2.
     - high
     - E is the unweighted sum of (c' - r)^2 on the stored c', with the
       unweighted energy of the tiles above the last possible CG. orth is
       the integer sum of u^2. The weight enters D only through the mode's
       formula (functional specification, section Distortion).
     - Top-level test ``joint_d_worked`` (the four worked blocks of that
       section: mode 2 with both signs, mode 1, and mode 3 with s = -1,
       a = 1, b = 2 and r = 2, which gives 4 per position and 64 for the
       block), and the testbench's check of every joint D against the two
       components' error, computed from the Cb and Cr input and not taken
       from the model.
   * - 49
     - rho had no path to the dequantizer or the fix-up. The pages of a 4x4
       joint job are free about 8 cycles after its last Cr beat, and the
       next block can overwrite them, while the dequantizer needs rho about
       50 cycles later. A dense 16x16 frees its pages near cycle 488, and
       its dequantizer runs from cycle 530 to 600.
     - medium
     - rho travels with its coefficient through the candidate record, the
       position header, the survivor record (3 bits that the 96-bit record
       left spare, so the row width and macro count stay), traceback and
       the group decision to the dequantizer. The fix-up's errors come from
       v of x in steps with 12 fraction bits, so their fields keep their
       width.
     - Top-level test ``joint_chain_pages`` (back-to-back joint 4x4 and
       16x16 chains in one lane, with the next block overwriting the freed
       pages, against the model) and the survivor-memory assertions.
   * - 50
     - The cost binary point was bounded by max \|c\| while the decisions
       run on x. A 32x32 mode-1 block of a = b = 1 with s = +1 has c' = 1
       and x = 1.2 at every position, so the uncoded path's D is 1.44 times
       the bound and the 48-bit path cost can wrap.
     - medium
     - The binary point of a joint job is chosen from the bit length of
       ``max_mag`` + 1 (functional specification, section Cost Binary
       Point).
     - Top-level test ``joint_binary_point`` (32x32 mode-1 blocks of
       a = b = 1 and of small coefficients, at QP -12 and at QP -4, where
       ``fb`` first reaches 24, against the model).
   * - 51
     - A raised zero took the sign of c' where x is nonzero. In mode 1 with
       s = +1, a = 0 and b = -1, c' = 0 and x = -0.4. Raising the zero to -1
       adds 0.25 to the two components' error, and raising it to +1 adds
       2.25 (weight 5/4).
     - low
     - A raised zero takes the sign of x, which is the sign of t: negative
       when c' < 0, or when c' = 0 and rho < 0 (functional specification,
       section Moves).
     - Top-level test ``joint_sdh_raise`` (SDH blocks whose cheapest move
       raises such a zero to -1 in three variants, and a control with
       x = +0.4 that must give +1, against the model).
   * - 52
     - Mode 2 saturated without need. With s = -1, a = 32767 and
       b = -32768, t = 65535, and c = 32768 is clipped to 32767. The block
       was flagged, although rho = 1 makes x = 32767.5 exact.
     - low
     - In mode 2 the clipped position keeps rho = t - 2c' and sets no flag.
       Only modes 1 and 3 saturate (functional specification, section
       Remainder).
     - Top-level test ``joint_mode2_clip`` (that block at three QPs with
       every method, with no flag and D equal to the two components'
       error).
