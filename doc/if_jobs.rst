Job Port
========

Job Flow
--------

The job queue turns descriptors from mode decision into jobs. Every
descriptor that is admitted takes one entry of a 32-entry job ring, whether it
is valid or not. The job id is the ring index. Ids are allocated and retired
in issue order, so the ring always holds a contiguous run of jobs from the
head (oldest) to the tail (next free entry).

A valid job reserves coefficient-buffer pages at admission and sends one
request to the QP and scaling unit, which answers it twice. The queue
announces the job to the coefficient writer from the early answer and keeps
the full answer in a job-parameter store. The writer pairs the job with its
block on the coefficient stream. Once the writer has
matched the block, the job is dispatched, strictly in issue order, to a lane
slot whose result ring has room for it, while the rest of the block streams
in. The output unit walks the ring in issue order on
each of its three streams, and the queue retires the head job once all three
streams are done with it.

Error and cancelled jobs follow the same ring and the same order. They hold no
pages and complete with a single metric beat. An error job is never
dispatched. A job that is cancelled, or whose block ends with a length error,
after it was chosen for dispatch is abandoned (sections Dispatch and
Cancels). Every
job completes exactly once on each output stream, in issue order.

The clock is ``clk_i`` and the reset is ``rst_ni`` (asynchronous, active low),
as for the rest of the block. All sizes below come from ``dtq_pkg``
(``NumJobs`` = 32, ``NumLanes`` = 6, ``NumLaneSlots`` = 12, ``NumPages`` = 64,
``NumBanks`` = 2).

Ports
-----

The ports of ``dtq_job_queue`` are listed below. Every valid/ready pair
follows the AXI rules: a valid is never withdrawn before its transfer, and the
payload is stable while valid is high and ready is low. Signals without a
ready are single-cycle pulses unless stated otherwise.

.. list-table::
   :header-rows: 1
   :widths: 26 6 22 46

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``desc_valid_i``, ``desc_ready_o``, ``desc_i``
     - in, out, in
     - ``dtq_desc_t``
     - Descriptor port from mode decision (section Descriptor)
   * - ``cancel_valid_i``, ``cancel_ready_o``, ``cancel_tag_i``
     - in, out, in
     - ``TagW``
     - Cancel port (section Cancels)
   * - ``qp_req_valid_o``, ``qp_req_job_o``, ``qp_req_desc_o``, ``qp_req_bank_o``
     - out
     - 1, ``JobIdW``, ``dtq_desc_t``, 1
     - Parameter request to the QP and scaling unit, one per valid job
   * - ``qp_early_valid_i``, ``qp_early_job_i``, ``qp_early_i``
     - in
     - 1, ``JobIdW``, ``dtq_qp_early_t``
     - Early answer to a parameter request, one per request, ahead of its
       full answer
   * - ``qp_resp_valid_i``, ``qp_resp_job_i``, ``qp_resp_i``
     - in
     - 1, ``JobIdW``, ``dtq_job_t``
     - Full parameter answer, one per request, in a later cycle than the
       request's early answer, in any order
   * - ``blk_job_valid_o``, ``blk_job_o``
     - out
     - 1, ``dtq_blk_job_t``
     - Job announcement to the coefficient writer, one pulse per job
   * - ``blk_start_valid_i``, ``blk_start_job_i``
     - in
     - 1, ``JobIdW``
     - First beat of the job's block taken by the coefficient writer
   * - ``blk_done_valid_i``, ``blk_done_job_i``, ``blk_done_len_err_i``, ``blk_done_info_i``
     - in
     - 1, ``JobIdW``, 1, ``dtq_blk_info_t``
     - Block consumed through TLAST, with its summary
   * - ``pages_freed_valid_i``, ``pages_freed_count_i``
     - in
     - 1, ``PageCountW``
     - Page credits returned by the coefficient buffer
   * - ``cancel_free_valid_o``, ``cancel_free_job_o``
     - out
     - 1, ``JobIdW``
     - Return of a cancelled job's reservation by the coefficient buffer
   * - ``disp_valid_o[NumLaneSlots]``, ``disp_ready_i[NumLaneSlots]``, ``disp_o``
     - out, in, out
     - 1 each, ``dtq_dispatch_t``
     - Dispatch to lane slots, one shared payload
   * - ``disp_reported_o``
     - out
     - 1
     - The offered job's block was reported without a length error by the
       cycle of the choice, and ``disp_o.info`` holds its summary. Beside
       ``disp_o`` and under the same handshake.
   * - ``disp_list_o``
     - out
     - ``dtq_scaling_list_t``
     - Scaling list of the offered job, beside ``disp_o`` and under the same
       handshake
   * - ``sl_rd_en_o``, ``sl_rd_bank_o``, ``sl_rd_id_o``, ``sl_rd_list_i``
     - out, out, out, in
     - 1, 1, 5, ``dtq_scaling_list_t``
     - Scaling list read from the table store, one-cycle latency
   * - ``slot_left_i[NumLaneSlots]``
     - in
     - ``StageW``
     - Positions the block running in each lane slot still has to issue into
       the loop, 0 when the slot is idle (level)
   * - ``ring_free_i[NumLanes]``, ``ring_base_i[NumLanes]``
     - in
     - ``RingCountW``, ``RingAddrW``
     - Free tiles and allocation address of each lane's result ring
   * - ``ring_reserve_valid_o``, ``ring_reserve_lane_o``, ``ring_reserve_tiles_o``
     - out
     - 1, ``LaneW``, ``RingCountW``
     - Result-ring reservation, one per dispatch
   * - ``abandon_valid_o``, ``abandon_job_o``
     - out
     - 1, ``JobIdW``
     - Abandon broadcast to the output unit
   * - ``lane_abandon_valid_o[NumLanes]``, ``lane_abandon_job_o[NumLanes]``
     - out
     - 1, ``JobIdW`` each
     - The same broadcast, one register copy per lane, taken by the lanes.
       The valid equals ``abandon_valid_o`` in every cycle, and the job id
       equals ``abandon_job_o`` while it is valid.
   * - ``jobs_held_i``
     - in
     - ``NumJobs``
     - Jobs of which a lane or the output unit still holds a record (level)
   * - ``job_info_o[NumJobs]``, ``head_o``, ``tail_o``
     - out
     - ``dtq_job_out_t``, ``JobIdW``, ``JobIdW``
     - Ring state exported to the output unit (levels)
   * - ``commit_i``
     - in
     - ``NumJobs``
     - Job whose first TVALID is raised on any output stream in this cycle
   * - ``stream_done_i[3]``
     - in
     - ``NumJobs`` each
     - Level, reconstruction and metric stream finished with a job
   * - ``retire_valid_o``, ``retire_job_o``
     - out
     - 1, ``JobIdW``
     - Head job retired in this cycle
   * - ``bank_state_i[NumBanks]``, ``slice_params_i[NumBanks]``
     - in
     - ``dtq_bank_state_t``, ``dtq_slice_params_t``
     - Table-bank state and slice parameters from the table store (levels)
   * - ``active_bank_o``, ``swap_o``, ``bank_busy_o[NumBanks]``
     - out
     - 1, 1, 1 each
     - Active bank (level), swap pulse, bank holds a job in flight (level)
   * - ``cancel_done_o``, ``cancel_drop_o``, ``job_error_o``
     - out
     - 1, 1, ``JobErrorCountW``
     - Events to the counters: a cancel honoured, a cancel dropped, and the
       number of jobs that took an error status (0 to 2)

Descriptor
----------

A descriptor is one transfer of ``dtq_desc_t`` on the descriptor port. Its
fields, their bits in ``desc_i`` and their legal values are given below. A
field outside its legal values does not stall the port. The descriptor is
admitted as an error job (section Validation and Status Codes).

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Legal values
   * - ``tag``
     - 7:0
     - Any value. It must differ from the tag of every job in flight
       (see below).
   * - ``log2w``, ``log2h``
     - 10:8, 13:11
     - 2 to 6 (width and height 4 to 64)
   * - ``comp``
     - 15:14
     - 0 luma, 1 Cb, 2 Cr. The value 3 is reserved.
   * - ``qp``
     - 22:16, signed
     - -6(B-8) to 63, with B the bit depth of the slice parameters of the bank the job binds to
   * - ``intra``
     - 23
     - 0 inter, 1 intra
   * - ``ts``
     - 24
     - 1 for transform skip. Width and height must then be at most 32.
   * - ``scaling_id``
     - 29:25
     - 0 to 27 a scaling list, 31 flat. The values 28 to 30 are reserved.
   * - ``method``
     - 32:30
     - 0 DZ, 1 RDOQ, 2 SDH, 3 DQ. The values 4 to 7 are reserved.
   * - ``slice_start``
     - 33
     - 1 on the first descriptor of a slice
   * - ``table_set``
     - 37:34
     - Id of the table set the job uses
   * - ``joint``
     - 39:38
     - 0 for an ordinary job, or the joint Cb-Cr mode 1, 2 or 3
       (``dtq_joint_e``). Mode 1 or 2 needs ``comp`` 1, mode 3 needs
       ``comp`` 2, and an inter job allows mode 2 only.
   * - ``csign``
     - 40
     - CSign of a joint job: 0 for +1, 1 for -1. Ignored when ``joint`` is 0.

A tag may be used again once at least 31 other descriptors have been accepted
after the one that used it. Every admitted descriptor takes a ring entry, and
the 32-entry ring admits in order, so the earlier job has retired before the
later descriptor can be admitted. A tag that is used again sooner, for example
right after its job's metric beat, gives ``StatusDupTag`` if the earlier job
has not yet retired.

Chroma blocks (``comp`` 1 or 2) must be at most 32 in each dimension. The
coded region is min(W,32) by min(H,32). It is ``cgs_w`` = min(W,32)/4 by
``cgs_h`` = min(H,32)/4 coefficient groups, and a valid job reserves
ceil(``cgs_w`` x ``cgs_h`` / 16) pages of the coefficient buffer (1 page up to
16 groups, 2 for 32, 4 for 64).

A joint job quantizes the one residual that codes both chroma components of
a block (specification, section Joint Cb-Cr Blocks). It names the component
that codes the residual, Cb for modes 1 and 2 and Cr for mode 3, and its
block carries the Cb and the Cr coefficients (section Coefficient Port).
``csign`` is the picture's CSign, which mode decision supplies with every
joint job. A joint job takes the pages, the result-ring space and the output
beats of its size, because the writer stores the joint block as
``cgs_w`` x ``cgs_h`` tiles.

Validation and Status Codes
---------------------------

A descriptor is checked in the cycle it is admitted, against the ring and the
bank state of that cycle. The checks are made in the order below, and the first
that fails gives the job its status. A job that passes every check has status
``StatusOk``.

.. list-table::
   :header-rows: 1
   :widths: 6 22 8 64

   * - Order
     - Status
     - Code
     - Condition
   * - 1
     - ``StatusTableError``
     - 6
     - ``slice_start`` is 0 and the active bank is not ready with set id ``table_set``
   * - 2
     - ``StatusSizeError``
     - 2
     - ``log2w`` or ``log2h`` outside 2 to 6, or a chroma or transform-skip job with ``log2w`` or ``log2h`` above 5
   * - 3
     - ``StatusFieldError``
     - 4
     - ``comp`` = 3, ``method`` above 3, ``scaling_id`` 28 to 30, or a joint
       job that breaks a joint rule (below)
   * - 4
     - ``StatusQpError``
     - 3
     - ``qp`` < -6(B-8), with B the ``bit_depth`` of the bound bank's slice parameters
   * - 5
     - ``StatusDupTag``
     - 5
     - ``tag`` equals the tag of a job in the ring, whatever that job's status

A joint job (``joint`` not 0) breaks a joint rule, and is a field error,
when any of the following holds:

* ``joint`` is 1 or 2 and ``comp`` is not 1, or ``joint`` is 3 and ``comp``
  is not 2, which includes every joint luma job;
* ``joint`` is 1 or 3 and ``intra`` is 0;
* the bound bank has no CbCr table (``joint`` of its ``dtq_bank_state_t``
  is 0).

The bound bank is the bank that the descriptor binds to in its admission
cycle, after the swap of a slice start, as for the QP check. A job with
``joint`` 0 is never checked against these rules, whatever ``csign`` holds.
A joint job that passes every check is a ``StatusOk`` job like any other.

Two more codes arise later in a job's life. ``StatusCancelled`` (1) is set by
an honoured cancel (section Cancels). ``StatusLenError`` (7) is set when the
coefficient writer reports a length error for the job's block and the job
still has ``StatusOk``. A job that is already cancelled keeps
``StatusCancelled``.

Error jobs take a ring entry and no pages, make no parameter request, consume
their block and complete with one metric beat.

``job_error_o`` gives, in each cycle, the number of jobs that took an error
status in the cycle before. A descriptor admitted with an error status counts
one, and a ``StatusOk`` job that takes ``StatusLenError`` at its block report
counts one. The two can fall in one cycle, and ``job_error_o`` is then 2. A
job whose cancel wins over its length error is not counted.

Admission and Back-pressure
---------------------------

The descriptor port has a one-entry input register and takes one descriptor
per cycle. ``desc_ready_o`` is high when the register is empty and when the
descriptor it holds is admitted in the same cycle. A descriptor taken in
cycle c is admitted in cycle c+1 if all of the following hold in that cycle,
and otherwise in the first later cycle in which they hold:

* the ring has a free entry;
* for a slice start, its table set is ready in one of the banks (section
  Table Sets and Banks);
* for a job that passes every check, the free page credits are at least the
  job's page count.

Error jobs never wait for credits. A descriptor that cannot be admitted waits
in the register, so ``desc_ready_o`` stays low until it is admitted. A run
of descriptors that can all be admitted is therefore taken one per cycle with
``desc_ready_o`` high throughout.

Back-to-back descriptors get exactly the outcome of one-at-a-time acceptance.
Each is checked against the ring, the credits and the active bank as the
descriptor admitted in the cycle before left them: that descriptor's tag
counts for the duplicate-tag check, its pages are gone from the credits, and
a slice start's swap has changed the bank that the next descriptor binds to
and whose bit depth bounds its QP.

Page credits start at ``NumPages`` after reset. Admission of a valid job
subtracts its page count. The credits come back through
``pages_freed_valid_i`` and ``pages_freed_count_i`` from the coefficient
buffer, and from the queue itself for a job cancelled before it was announced
to the writer (section Cancels). From the cycle a valid job is announced on
``blk_job_o`` with ``drop`` clear, the coefficient buffer owns the job's whole
reservation. It must return exactly that number of pages, once, through
``pages_freed``, whether it wrote the whole block, part of it or none of it
(after the reader's last tile, after a length error or on ``cancel_free``).

In the cycle after admission the queue issues ``qp_req_valid_o`` with the job
id, the descriptor and the bound bank. Error jobs make no request. The
descriptor carries ``joint`` and ``csign``, and the QP unit copies both into
the header of its full answer and into its early answer.

Block Announcement and Parameters
---------------------------------

Every job is announced once to the coefficient writer, in issue order, by a
one-cycle pulse of ``blk_job_valid_o`` with ``blk_job_o``. The writer queues
the announcements (up to 32) and pairs them with the blocks on the
coefficient stream in the same order. A valid job is announced only once its
early answer has been received, and its ``zero_thr``, ``joint`` and
``csign`` come from that answer. ``joint`` and ``csign`` tell the writer to
expect a joint block. An error job is announced with ``drop`` set from the
cycle after its admission, with all three fields zero. A job that is
cancelled before its announcement is announced with ``drop`` set once its
early answer is in. A job announced with ``drop`` clear stays so, and a later
cancel reaches the writer through ``cancel_free`` instead. A dropping job's
block is consumed to TLAST whatever ``joint`` and ``csign`` hold.

``blk_start_valid_i`` pulses with ``blk_start_job_i`` once for every block
that the writer matches to a job, after it takes the block's first beat and
before the block is reported. The queue marks the job's block started, which
makes a ``StatusOk`` job ready for dispatch (section Dispatch).

``blk_done_valid_i`` reports the blocks in announcement order, and
``blk_done_job_i`` must name the oldest announced job whose block has not
been reported. The queue marks the job's block consumed and stores
``blk_done_info_i`` for dispatch. The joint summary of the block goes from
the coefficient buffer to the output unit directly, and the queue does not
take it. With ``blk_done_len_err_i`` set, a job with ``StatusOk`` becomes
``StatusLenError``. It is not dispatched if it has not been chosen, and is
abandoned if it has (section Dispatch).

The full answer (``qp_resp_i``, a ``dtq_job_t``) is written into the
job-parameter store and read back at dispatch into ``disp_o.params``. No
job is chosen for dispatch or retires before its full answer has been
received, so that no answer can arrive for an entry that has been reused. The
QP unit must send exactly one early answer per request and then exactly one
full answer, in a later cycle. The early answer is listed below.

.. list-table:: Early answer (``dtq_qp_early_t``)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Content
   * - ``zero_thr``
     - 16
     - Zero threshold of the job, as in its full answer
   * - ``joint``
     - 2
     - Joint mode from the job's descriptor
   * - ``csign``
     - 1
     - CSign from the job's descriptor

The job's scaling list is read from the table store in the same cycle as its
parameters, so it is on ``disp_list_o`` when the offer rises and stays there
until the transfer. While an offer waits, the offered job's list is read
again each cycle. A job is flat when it is transform skip or its scaling id
is above 27. A flat job reads nothing, and ``disp_list_o`` then holds 16 in
every weight and in the DC value. The bank of a job stays busy from its
admission to its retirement, so the loader cannot change a list while the job
is in flight. The list record is listed below.

.. list-table:: Scaling list record (``dtq_scaling_list_t``)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Content
   * - ``weight[64]``
     - 8 each
     - Weight (x, y) of the 8x8 grid at entry 8y + x. A 2x2 or 4x4 list fills
       the top left.
   * - ``dc``
     - 8
     - DC value of the list (used for ids 14 to 27)

Dispatch
--------

The dispatcher takes jobs in issue order and makes at most one choice per
cycle. It looks at the oldest job not yet dispatched or passed over. An
error, length-error or cancelled job is passed over, which takes one cycle.
A job with ``StatusOk`` is chosen once the coefficient writer has matched
its block (the block's first beat is taken), its full parameter answer is in
and a lane slot is eligible for it, so dispatch and the ring reservation go ahead while the block streams
in. The lane's survivor pages, set-up record and read request for the block
wait for the block report, because they depend on its summary. A job whose
block then ends with a length error becomes ``StatusLenError`` and, being
dispatched already, is abandoned like a cancelled job. ``abandon_valid_o``
and every ``lane_abandon_valid_o[l]`` pulse once with its id, at the times
given in section Cancels. The lane drops it, on its own copy, before any of
its positions enters the loop, and it completes with one metric beat of
status length error. A length error does not pulse ``cancel_done_o``. A job
counts as dispatched for this rule from the cycle in which it is chosen, so
a length error reported in that cycle also abandons it.

The lane slot learns the block summary in one of two ways. If the block was
reported without a length error by the cycle of the choice,
``disp_reported_o`` is high and ``disp_o.info`` holds the summary. Otherwise
both are zero, and the slot takes the summary from the coefficient buffer's
block report, which every lane receives (section Tile Reads of the
coefficient port). Because blocks arrive in descriptor order, no later job can
be matched while a dispatched job's block streams in, so a slot entry held by
a slow block delays no other dispatch. Until the report, the slot gives the
whole coded region (16 x ``cgs_w`` x ``cgs_h``) as its ``slot_left_i``.

Lane slot index s = 2 x lane + slot, and slot s is
eligible when all of the following hold:

* ``disp_ready_i[s]`` is high;
* slot s is not the slot offered in the same cycle;
* the free space F of its lane is at least the job's region tiles
  (``cgs_w`` x ``cgs_h``).

F is ``ring_free_i`` of the lane less the region tiles of every job already
chosen for that lane whose reservation does not show in ``ring_free_i`` yet,
that is, whose ``ring_reserve_valid_o`` pulse comes in this cycle or later.
Several jobs chosen for one lane in consecutive cycles therefore never
reserve more than the ring holds.

Among the eligible slots the job goes to the one that will free first:

1. the smallest ``slot_left_i[s]``;
2. among those, the largest F;
3. among those, the lowest s.

``slot_left_i[s]`` counts the positions that the block running in slot s
still has to issue into the loop, and is 0 for an idle slot. A slot that
raises ``disp_ready_i`` while it still holds a block reports that block's
positions, from the cycle after its transfer.

``disp_valid_o[s]`` rises in the cycle after the choice and stays high until
``disp_ready_i[s]``. A lane slot that raises ``disp_ready_i`` must keep it high
until it receives a job. The next choice can be made in the cycle in which
the offer is taken, so matched jobs and eligible slots give one transfer per
cycle. While an offer waits, no other job is chosen. ``disp_o`` carries the
job id, the stored parameters, the block summary (zero when
``disp_reported_o`` is low) and the ring base: the lane's ``ring_base_i`` plus
the tiles counted out of F for that lane, modulo 256, at the choice. In the cycle after the transfer the queue raises
``ring_reserve_valid_o`` with the lane and the job's region tiles, and the
output unit must update ``ring_free_i`` and ``ring_base_i`` for that lane in
the following cycle.

The table below follows two matched jobs A and B of 16 tiles when only the
two slots of lane 0 are ready and its ring shows 256 free tiles at base 0 in
cycle c.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Cycle
     - F of lane 0
     - Events
   * - c
     - 256
     - A is chosen for slot 0 with ring base 0
   * - c+1
     - 240
     - A is offered and taken. B is chosen for slot 1 with ring base 16.
   * - c+2
     - 224
     - ``ring_reserve_valid_o`` for A. B is offered and taken.
   * - c+3
     - 224
     - ``ring_free_i`` shows 240 (A). ``ring_reserve_valid_o`` for B.
   * - c+4
     - 224
     - ``ring_free_i`` shows 224 (A and B)

``job_info_o[job]`` shows ``dispatched``, ``lane`` and ``ring_base`` from the
cycle after the transfer.

Cancels
-------

``cancel_ready_o`` is high whenever the queue is out of reset. A cancel
transfer searches all 32 ring entries in parallel. It is honoured against the
job whose tag equals ``cancel_tag_i``, whose status is ``StatusOk`` and which
is not committed. A job is committed from the cycle its bit of ``commit_i`` is
first seen high. A cancel in the same cycle as that bit loses. At most one job
can match, because a second job with the same tag is admitted as a
``StatusDupTag`` error. A cancel that matches nothing pulses ``cancel_drop_o``
one cycle later and has no other effect. Because a lane writes a block's tiles from CG 0
onwards while its traceback runs, a job's first tile beat is normally
offered early in its traceback, and a cancel after that beat is dropped.

Every cancel transfer in cycle c gives exactly one of two pulses in cycle
c+1: ``cancel_done_o`` when it is honoured, ``cancel_drop_o`` when it matches
nothing. An honoured cancel in cycle c has these effects:

* in cycle c+1 the job's status is ``StatusCancelled``, so the job is
  announced with ``drop`` set if it has not been announced yet, and the
  dispatcher passes it over;
* in cycle c+1, if the job has been announced with ``drop`` clear in cycle c
  or before, ``cancel_free_valid_o`` pulses with the job id and the
  coefficient buffer returns the reservation. Otherwise the queue returns the
  job's page count to its credits itself, in cycle c+2;
* from cycle c+1 an abandon is pending for the job, and ``abandon_valid_o``
  and every ``lane_abandon_valid_o[l]`` pulse once with its id, in cycle c+2
  at the earliest.

In every cycle the queue picks the lowest job id with an abandon pending,
skipping the job that is on the dispatch offer in that cycle, and registers
it. The pulse on ``abandon_valid_o`` and on each lane copy is that register,
one cycle after the pick. A job on the offer in cycle n was either on the
offer in n-1, where the pick skipped it, or was chosen in n-1, when its
status was still ``StatusOk`` and no abandon could be pending for it. The
abandon therefore never names the job on the dispatch offer, the transfer
cycle included, and the pick needs no term for the first offer cycle. A job
that is on the offer when its abandon becomes pending is abandoned two
cycles after its transfer at the earliest.

Each abandon is sent at most 64 cycles after the cancel, plus the cycles in
which the job waits on the dispatch offer. Every pick sends one abandon, and
an entry has at most one abandon per job it holds. Ahead of the job only the
31 lower ids can be picked, each at most twice, because a lower entry whose
job retires first can take one new job that cannot retire before this one.
The same bound holds from the block report of a length error.

The lanes and the output unit drop every record of an abandoned job that they
have accepted. A cancelled job completes with one metric beat of status
cancelled and no level or reconstruction beats. The output unit must check
``job_info_o[job].status`` in the cycle it raises the first TVALID of a job,
because a cancel one cycle earlier has already changed it.

Completion and Retirement
-------------------------

The queue latches every bit of ``commit_i`` and of the three
``stream_done_i`` vectors for the jobs in the ring. These inputs may be pulses
or levels, but a bit must be low from the cycle after ``retire_valid_o`` for
its job until that entry is allocated again. The output unit sets all three
done bits for every job, including error and cancelled jobs, which send a
metric beat only.

The head job retires when all of the following hold:

* all three stream-done bits are latched;
* its block has been consumed;
* its bit of ``jobs_held_i`` was low in the previous cycle (a lane must raise
  the bit no later than the cycle after it accepts the job, and the output
  unit no later than the cycle after it takes a record of it);
* it has no abandon broadcast pending, and its abandon is not on
  ``abandon_valid_o`` in this cycle, so an abandoned job retires no earlier
  than the cycle after its abandon.

Every job sends a metric beat, so the metric stream's done bit of a job must
not rise before the job's bit of ``commit_i``. A job with ``StatusOk``
therefore cannot retire uncommitted, and a cancel can never match a job in
its retirement cycle.

``retire_valid_o`` pulses with ``retire_job_o`` equal to the head. From the
next cycle the entry is free, ``head_o`` has moved on, and the bank's in-flight
count has dropped. A job is in flight, for the duplicate-tag check, up to and
including the cycle of its retirement. One job retires per cycle at most.

``job_info_o[job]`` holds ``valid``, ``tag``, ``status``, ``dispatched``,
``lane``, ``ring_base``, ``cgs_w``, ``cgs_h`` and ``joint``. ``joint`` is
the job's mode from its descriptor. Entries that are not valid show zeros.
For a job whose status is not ``StatusOk`` ``joint`` may hold any value,
because the output unit reports it as zero. ``head_o`` is the oldest job and ``tail_o`` is the next id to
allocate. The ring is empty when ``job_info_o[head_o].valid`` is low and full
when ``job_info_o[tail_o].valid`` is high.

Table Sets and Banks
--------------------

One bank is active. Descriptors without slice start bind to it. A slice-start
descriptor binds as follows:

* if the active bank is ready (and not loading) with set id ``table_set``, it
  binds to the active bank;
* otherwise, if the other bank is ready with that set id, it swaps the active
  bank and binds to it, and ``swap_o`` pulses;
* otherwise it waits in the input register until the other bank holds that
  set ready.

The swap happens in the admission cycle, so ``swap_o`` pulses in that cycle
and ``active_bank_o`` changes in the next one. A slice start binds, and swaps
if needed, even if it then fails a later check. After reset ``active_bank_o``
is 0 and both banks are invalid, so slice starts wait and other descriptors
are table errors.

Each bank has an in-flight count of the ``StatusOk`` jobs bound to it at
admission. The count is raised at admission and lowered at retirement, and
cancelled or length-error jobs keep their count until they retire.
``bank_busy_o[b]`` is high while bank b's count is not zero.

A LOAD must target the bank that is not active. In the cycle ``swap_o`` is
high that is the bank being left, ``active_bank_o``. In any other cycle it is
the bank other than ``active_bank_o``.

The ``joint`` bit of a bank's state is set when its ready set holds a CbCr
QP table. The joint check reads the bit of the bound bank in the admission
cycle. A swap changes nothing for the jobs already in flight, joint jobs
included: each keeps the bank it bound to, and its parameters were derived
from that bank's tables at its request.

Reset
-----

Reset clears every ring entry, pointer, credit, bank count and latched bit.
Credits return to ``NumPages`` and ``active_bank_o`` to 0. While ``rst_ni`` is
low and in the first cycle after it rises, ``desc_ready_o`` and
``cancel_ready_o`` are low and every valid output is low.

Requests That Meet on One Resource
----------------------------------

The outcome of every pair of requests that can meet on one job or resource is
given below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Cancel in the same cycle as the job's first ``commit_i``
     - The cancel loses. It is dropped and ``cancel_drop_o`` pulses.
   * - Cancel one cycle or more before the first ``commit_i``
     - The cancel is honoured. The output unit sees the cancelled status before
       it raises TVALID.
   * - Cancel and the reader's page free of the same job
     - The coefficient buffer's holds-pages bit makes the two frees exclusive,
       so the reservation is returned once.
   * - Cancel of a job whose block has not arrived
     - The job is cancelled. Its block must still be sent and is consumed and
       dropped. The job retires only after that block is consumed.
   * - Cancel in the cycle the job is announced with ``drop`` clear
     - The announcement stands. ``cancel_free`` follows in the next cycle, the
       writer drops the block, and the coefficient buffer returns the
       reservation.
   * - Cancel of a job not yet announced
     - The job is announced with ``drop`` set, and the queue returns the page
       credits itself.
   * - Cancel of a job being offered on the dispatch port, or in the cycle
       of its choice
     - The transfer still completes. The abandon follows it, two cycles after
       the transfer at the earliest, and the lane drops the job on its own
       copy (``lane_abandon_valid_o``).
   * - Cancel of a job dispatched before its block ended
     - The job is abandoned and the lane drops it. The coefficient buffer
       drops the rest of the block and returns the job's pages at its end.
       The job retires only after that block is consumed.
   * - Length error of a job chosen in the cycle of the report or before
     - The job becomes ``StatusLenError``, and ``abandon_valid_o`` and every
       lane copy pulse once, after the transfer. The lane has had no report of
       the block, so no position of it enters the loop. Neither
       ``cancel_done_o`` nor ``cancel_drop_o`` pulses.
   * - Block whose TID differs from the waiting job's tag
     - The writer drops it without a match, so the job is neither started nor
       dispatched and waits for the next block.
   * - Block cut short by a TUSER beat after the job was chosen
     - A length error. The job is abandoned as above.
   * - Length error of a matched job not yet chosen
     - The job becomes ``StatusLenError`` and is passed over. No abandon is
       sent.
   * - Block report in the cycle of the choice
     - The report goes into the offer, so ``disp_reported_o`` is high, unless
       it carries a length error.
   * - Block report while the offer waits or in the cycle of its transfer
     - The offer is not changed. The lane slot takes the summary from the
       coefficient buffer's report.
   * - Cancel and a length error for the same job in one cycle
     - The cancel wins. The status is ``StatusCancelled``, and
       ``job_error_o`` does not count the job.
   * - Error admission and a length error of another job in one cycle
     - ``job_error_o`` is 2 in the next cycle.
   * - Cancel and a descriptor with the same tag in one cycle
     - The new descriptor is not yet in the ring, so the cancel does not
       match it.
   * - Cancel in the cycle the job is admitted
     - The job is not yet in the ring, so the cancel does not match it and,
       unless an older job in the ring holds the tag, is dropped and
       ``cancel_drop_o`` pulses.
   * - Two cancels of the same tag
     - The first is honoured and the second is dropped.
   * - Cancels or length errors of several jobs close together
     - Their abandons are sent one per cycle, lowest job id first, each once.
   * - Abandon and retirement of the head job
     - The head never retires in the cycle its own abandon is on
       ``abandon_valid_o``.
   * - Two descriptors with the same tag
     - The second is a ``StatusDupTag`` error while the first is in the ring,
       up to and including the first's retirement cycle.
   * - Slice start while a LOAD of its set is in progress
     - The descriptor waits in the input register until the bank is ready
       with that set, then swaps.
   * - LOAD accepted in the cycle of ``swap_o``
     - It targets the bank being left (``active_bank_o`` in that cycle).
   * - Reset while a dispatched job's block streams in
     - The queue, the lanes and the coefficient buffer are all reset. The
       writer discards the rest of the block (section Reset and
       Resynchronization of the coefficient port).
   * - Error job followed by 32 descriptors before its block arrives
     - The error job stays in the ring until its block is consumed, so the
       ring fills and the 32nd descriptor waits. No block is paired with a
       later job.
   * - Page return and admission in one cycle
     - Both apply. The admission uses the credits of the cycle before.
   * - Descriptor admitted in the cycle after a slice start that swapped
     - It binds to the bank the slice start made active, and its table, QP
       and joint checks use that bank.
   * - Slice start that swaps to a bank without the CbCr table while joint
       jobs of the old bank are in flight
     - The joint jobs in flight keep the old bank and complete normally.
       Every later joint descriptor that binds to the new bank is a
       ``StatusFieldError``, the slice start included.
   * - Joint job whose block ends on a Cb beat (TLAST on it, or a TUSER beat
       after it)
     - A length error, as for any short block. The writer discards the held
       Cb beat, and the next block starts with no state of it.
   * - Two jobs chosen for one lane in consecutive cycles
     - The second sees the first's tiles taken off F and gets the ring base
       after them, although ``ring_free_i`` does not show the first yet.
   * - Offer whose slot lowers ``disp_ready_i`` before the transfer
     - The offer is held, and no other job is chosen until it is taken.
