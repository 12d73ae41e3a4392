// =============================================================================
// dtq_jobq_check.sv : job order and exactly-once checks
// =============================================================================

`ifndef SYNTHESIS

module dtq_jobq_check
  import dtq_pkg::*;
#(
    // Cycles a dispatchable job may wait with a slot ready and every ring empty
    parameter int unsigned DispBound    = NumJobs + 3,
    // Cycles a finished head job may wait for its retirement
    parameter int unsigned RetireBound  = 3,
    // Cycles an abandon may stay pending while its job is not offered
    parameter int unsigned AbandonBound = 2 * NumJobs - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the tag, job, drop, joint and csign fields of these records are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      desc_valid_i,
    input logic      desc_ready_o,
    input dtq_desc_t desc_i,

    input logic cancel_valid_i,
    input logic cancel_ready_o,
    input logic cancel_done_o,
    input logic cancel_drop_o,

    input logic              qp_req_valid_o,
    input logic [JobIdW-1:0] qp_req_job_o,
    input logic              qp_early_valid_i,
    input logic [JobIdW-1:0] qp_early_job_i,
    input logic              qp_resp_valid_i,
    input logic [JobIdW-1:0] qp_resp_job_i,

    input logic                      blk_job_valid_o,
    input dtq_blk_job_t              blk_job_o,
    input logic                      blk_start_valid_i,
    input logic         [JobIdW-1:0] blk_start_job_i,
    input logic                      blk_done_valid_i,
    input logic         [JobIdW-1:0] blk_done_job_i,

    input logic          [NumLaneSlots-1:0] disp_valid_o,
    input logic          [NumLaneSlots-1:0] disp_ready_i,
    input dtq_dispatch_t                    disp_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [  RingCountW-1:0] ring_free_i [NumLanes],

    input logic               abandon_valid_o,
    input logic [ JobIdW-1:0] abandon_job_o,
    input logic               lane_abandon_valid_o[NumLanes],
    input logic [ JobIdW-1:0] lane_abandon_job_o  [NumLanes],
    input logic [NumJobs-1:0] jobs_held_i,

    input dtq_job_out_t               job_info_o    [NumJobs],
    input logic         [ JobIdW-1:0] head_o,
    input logic         [ JobIdW-1:0] tail_o,
    input logic         [NumJobs-1:0] stream_done_i [      3],
    input logic                       retire_valid_o,
    input logic         [ JobIdW-1:0] retire_job_o
);

  localparam int unsigned WaitW = $clog2(DispBound + RetireBound + 2);
  localparam int unsigned AbandonWaitW = $clog2(AbandonBound + 2);

  // ===========================================================================
  // Job views
  // ===========================================================================
  logic [NumJobs-1:0] shown;
  logic [NumJobs-1:0] status_ok;
  logic [NumJobs-1:0] cancelled;
  logic [NumJobs-1:0] len_error;

  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      shown[j]     = job_info_o[j].valid;
      status_ok[j] = (job_info_o[j].status == 4'(StatusOk));
      cancelled[j] = (job_info_o[j].status == 4'(StatusCancelled));
      len_error[j] = (job_info_o[j].status == 4'(StatusLenError));
    end
  end

  // ===========================================================================
  // Shadow ring
  // ===========================================================================
  // An admission shows as a step of tail_o in the cycle its entry appears in
  // job_info_o, and the shadow ring takes the entry from that cycle.
  logic [ JobIdW-1:0] tail_seen_q;
  logic [ JobIdW-1:0] head_q;
  logic [NumJobs-1:0] live_q;
  logic               alloc;
  logic [ JobIdW-1:0] alloc_job;
  logic [NumJobs-1:0] alloc_mask;
  logic [NumJobs-1:0] retire_mask;
  logic [NumJobs-1:0] live;

  assign alloc     = (tail_o != tail_seen_q);
  assign alloc_job = tail_seen_q;

  always_comb begin
    alloc_mask                = '0;
    retire_mask               = '0;
    alloc_mask[alloc_job]     = alloc;
    retire_mask[retire_job_o] = retire_valid_o;
  end

  assign live = live_q | alloc_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_seen_q <= '0;
      head_q      <= '0;
      live_q      <= '0;
    end else begin
      tail_seen_q <= tail_o;
      head_q      <= head_q + JobIdW'(retire_valid_o);
      live_q      <= live & ~retire_mask;
    end
  end

  // Age of each job, counted from the model head
  logic [JobIdW-1:0] age[NumJobs];

  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      age[j] = JobIdW'(j) - head_q;
    end
  end

  // ===========================================================================
  // Accepted descriptors
  // ===========================================================================
  // At most two descriptors are taken and not yet shown in the ring: one in the
  // input register and one admitted in the cycle before.
  logic            desc_fire;
  logic [TagW-1:0] tag_fifo_q   [2];
  logic [     1:0] tag_count_q;
  logic            tag_overflow;

  assign desc_fire    = desc_valid_i && desc_ready_o;
  assign tag_overflow = desc_fire && !alloc && (tag_count_q == 2'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_fifo_q[0] <= '0;
      tag_fifo_q[1] <= '0;
      tag_count_q   <= '0;
    end else begin
      if (alloc) begin
        tag_fifo_q[0] <= tag_fifo_q[1];
      end
      if (desc_fire) begin
        if (tag_count_q - 2'(alloc) == 2'd0) begin
          tag_fifo_q[0] <= desc_i.tag;
        end else begin
          tag_fifo_q[1] <= desc_i.tag;
        end
      end
      tag_count_q <= tag_count_q + 2'(desc_fire) - 2'(alloc && (tag_count_q != '0));
    end
  end

  // ===========================================================================
  // Per-job progress
  // ===========================================================================
  logic               disp_fire;
  logic [ JobIdW-1:0] disp_job;
  logic [NumJobs-1:0] announced_q;
  logic [NumJobs-1:0] ann_drop_q;
  logic [NumJobs-1:0] started_q;
  logic [NumJobs-1:0] consumed_q;
  logic [NumJobs-1:0] dispatched_q;
  logic [NumJobs-1:0] abandoned_q;
  logic [NumJobs-1:0] done_q       [3];
  logic [NumJobs-1:0] held_q;
  logic [NumJobs-1:0] requested_q;
  logic [NumJobs-1:0] early_q;
  logic [NumJobs-1:0] full_q;
  logic [NumJobs-1:0] ok_prev_q;
  logic               busy_q;
  logic               fire_q;

  assign disp_fire = |(disp_valid_o & disp_ready_i);
  assign disp_job  = disp_o.job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      announced_q  <= '0;
      ann_drop_q   <= '0;
      started_q    <= '0;
      consumed_q   <= '0;
      dispatched_q <= '0;
      abandoned_q  <= '0;
      held_q       <= '0;
      requested_q  <= '0;
      early_q      <= '0;
      full_q       <= '0;
      ok_prev_q    <= '0;
      busy_q       <= 1'b0;
      fire_q       <= 1'b0;
      for (int unsigned k = 0; k < 3; k++) begin
        done_q[k] <= '0;
      end
    end else begin
      held_q    <= jobs_held_i;
      ok_prev_q <= shown & status_ok;
      busy_q    <= |disp_valid_o;
      fire_q    <= disp_fire;
      for (int unsigned j = 0; j < NumJobs; j++) begin
        // An entry starts clean when it is shown, and events of its first
        // cycle count
        if (retire_mask[j]) begin
          announced_q[j]  <= 1'b0;
          ann_drop_q[j]   <= 1'b0;
          started_q[j]    <= 1'b0;
          consumed_q[j]   <= 1'b0;
          dispatched_q[j] <= 1'b0;
          abandoned_q[j]  <= 1'b0;
          requested_q[j]  <= 1'b0;
          early_q[j]      <= 1'b0;
          full_q[j]       <= 1'b0;
          for (int unsigned k = 0; k < 3; k++) begin
            done_q[k][j] <= 1'b0;
          end
        end else begin
          requested_q[j] <= (requested_q[j] && !alloc_mask[j])
                         || (qp_req_valid_o && (qp_req_job_o == JobIdW'(j)));
          early_q[j] <= (early_q[j] && !alloc_mask[j])
                     || (qp_early_valid_i && (qp_early_job_i == JobIdW'(j)));
          full_q[j] <= (full_q[j] && !alloc_mask[j])
                    || (qp_resp_valid_i && (qp_resp_job_i == JobIdW'(j)));
          if (blk_job_valid_o && (blk_job_o.job == JobIdW'(j))) begin
            announced_q[j] <= 1'b1;
            ann_drop_q[j]  <= blk_job_o.drop;
          end else if (alloc_mask[j]) begin
            announced_q[j] <= 1'b0;
            ann_drop_q[j]  <= 1'b0;
          end
          started_q[j] <= (started_q[j] && !alloc_mask[j])
                       || (blk_start_valid_i && (blk_start_job_i == JobIdW'(j)));
          consumed_q[j] <= (consumed_q[j] && !alloc_mask[j])
                        || (blk_done_valid_i && (blk_done_job_i == JobIdW'(j)));
          dispatched_q[j] <= (dispatched_q[j] && !alloc_mask[j])
                          || (disp_fire && (disp_job == JobIdW'(j)));
          abandoned_q[j] <= (abandoned_q[j] && !alloc_mask[j])
                         || (abandon_valid_o && (abandon_job_o == JobIdW'(j)));
          for (int unsigned k = 0; k < 3; k++) begin
            done_q[k][j] <= (done_q[k][j] && !alloc_mask[j]) || (stream_done_i[k][j] && live[j]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // QP answers
  // ===========================================================================
  // A job requests its parameters in the cycle it is shown, unless it is an
  // error job. Its announcement waits for the early answer, its dispatch and
  // retirement for the full one.
  logic [NumJobs-1:0] requested;
  logic [NumJobs-1:0] req_mask;
  logic [NumJobs-1:0] announceable;
  logic [NumJobs-1:0] answered;

  always_comb begin
    req_mask               = '0;
    req_mask[qp_req_job_o] = qp_req_valid_o;
  end

  assign requested    = requested_q | req_mask;
  assign announceable = ~requested | early_q;
  assign answered     = ~requested | full_q;

  // ===========================================================================
  // Cancel outcome
  // ===========================================================================
  // A job that shows StatusCancelled for the first time was matched by the
  // cancel of the cycle before
  logic               cancel_fire_q;
  logic [NumJobs-1:0] newly_cancelled;

  assign newly_cancelled = shown & cancelled & ok_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_fire_q <= 1'b0;
    end else begin
      cancel_fire_q <= cancel_valid_i && cancel_ready_o;
    end
  end

  // ===========================================================================
  // Abandon delay
  // ===========================================================================
  // Cycles in which a job owes an abandon that is not on the port, counted
  // while the job is not on the dispatch offer
  logic [     NumJobs-1:0] abandon_owed;
  logic [AbandonWaitW-1:0] abandon_wait_q[NumJobs];
  logic                    abandon_late;

  always_comb begin
    abandon_late = 1'b0;
    for (int unsigned j = 0; j < NumJobs; j++) begin
      abandon_owed[j] = live[j] && !abandoned_q[j]
                     && (cancelled[j] || (len_error[j] && dispatched_q[j]))
                     && !(abandon_valid_o && (abandon_job_o == JobIdW'(j)))
                     && !((|disp_valid_o) && (disp_job == JobIdW'(j)));
      if (abandon_wait_q[j] > AbandonWaitW'(AbandonBound)) begin
        abandon_late = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned j = 0; j < NumJobs; j++) begin
        abandon_wait_q[j] <= '0;
      end
    end else begin
      for (int unsigned j = 0; j < NumJobs; j++) begin
        if (alloc_mask[j] || retire_mask[j]) begin
          abandon_wait_q[j] <= '0;
        end else if (abandon_owed[j] && (abandon_wait_q[j] <= AbandonWaitW'(AbandonBound))) begin
          abandon_wait_q[j] <= abandon_wait_q[j] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Order terms
  // ===========================================================================
  logic [NumJobs-1:0] older_than_disp;
  logic [NumJobs-1:0] older_than_ann;
  logic               disp_order_ok;
  logic               ann_order_ok;
  logic               offer_new;
  logic               offered_abandon;
  logic               abandon_due;
  logic               retire_ok;

  always_comb begin
    disp_order_ok = 1'b1;
    ann_order_ok  = 1'b1;
    for (int unsigned j = 0; j < NumJobs; j++) begin
      older_than_disp[j] = live[j] && (age[j] < age[disp_job]);
      older_than_ann[j]  = live[j] && (age[j] < age[blk_job_o.job]);
      if (older_than_disp[j] && status_ok[j] && !dispatched_q[j]) begin
        disp_order_ok = 1'b0;
      end
      if (older_than_ann[j] && !announced_q[j]) begin
        ann_order_ok = 1'b0;
      end
    end
  end

  // An offer rises in the cycle after its choice, when the job was still OK
  assign offer_new = (|disp_valid_o) && (!busy_q || fire_q);
  assign offered_abandon = (|disp_valid_o) && (disp_job == abandon_job_o);

  assign abandon_due = cancelled[head_q] || (len_error[head_q] && dispatched_q[head_q]);
  assign retire_ok = live[head_q] && done_q[0][head_q] && done_q[1][head_q] && done_q[2][head_q]
                  && consumed_q[head_q] && !held_q[head_q] && answered[head_q];

  // ===========================================================================
  // Progress
  // ===========================================================================
  // Oldest job with status OK that has not been transferred
  logic              cand_found;
  logic [JobIdW-1:0] cand_job;
  logic              rings_empty;
  logic              disp_wait;
  logic              retire_wait;
  logic [ WaitW-1:0] disp_wait_q;
  logic [ WaitW-1:0] retire_wait_q;

  always_comb begin
    cand_found = 1'b0;
    cand_job   = '0;
    for (int unsigned k = 0; k < NumJobs; k++) begin
      logic [JobIdW-1:0] j;
      j = head_q + JobIdW'(k);
      if (!cand_found && live[j] && status_ok[j] && !dispatched_q[j]) begin
        cand_found = 1'b1;
        cand_job   = j;
      end
    end
  end

  always_comb begin
    rings_empty = 1'b1;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      rings_empty = rings_empty && (ring_free_i[l] == RingCountW'(RingTiles));
    end
  end

  // A job is dispatchable once its block has been matched and its full
  // answer is in
  assign disp_wait   = cand_found && started_q[cand_job] && answered[cand_job] && (|disp_ready_i)
                    && rings_empty && !disp_fire;
  assign retire_wait = retire_ok && (abandoned_q[head_q] || !abandon_due)
                    && !((|disp_valid_o) && (disp_job == head_q)) && !retire_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_wait_q   <= '0;
      retire_wait_q <= '0;
    end else begin
      disp_wait_q <= disp_wait ? disp_wait_q + WaitW'(disp_wait_q < WaitW'(DispBound)) : '0;
      retire_wait_q <= retire_wait ? retire_wait_q + WaitW'(retire_wait_q < WaitW'(RetireBound)) : '0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Admission
  JobqTailStep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc || (tail_o == tail_seen_q + JobIdW'(1)));
  JobqAllocFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc || !live_q[alloc_job]);
  JobqAllocAccepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc || ((tag_count_q != '0) && (job_info_o[alloc_job].tag == tag_fifo_q[0])));
  JobqAcceptedBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tag_overflow);
  JobqRingShown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shown == live);
  JobqHeadShown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_o == head_q);

  // Announcement
  JobqAnnounceOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !blk_job_valid_o || (live[blk_job_o.job] && !announced_q[blk_job_o.job]));
  JobqAnnounceOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !blk_job_valid_o || ann_order_ok);
  JobqAnnounceAnswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !blk_job_valid_o || announceable[blk_job_o.job]);
  JobqAnnounceDropPlain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !blk_job_valid_o || !blk_job_o.drop || ((blk_job_o.joint == JointNone) && !blk_job_o.csign));

  // QP requests and answers: one request per job admitted as OK, in the cycle
  // it is shown, one early answer per request, then one full answer in a
  // later cycle
  JobqRequestOfOk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (qp_req_valid_o == (alloc && status_ok[alloc_job]))
      && (!qp_req_valid_o || (qp_req_job_o == alloc_job)));

  // Job view: free entries show zeros
  for (genvar j = 0; j < NumJobs; j++) begin : g_view
    JobqFreeEntryZero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) shown[j] || (job_info_o[j] == '0));
  end

  // Dispatch
  JobqDispOneSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (disp_valid_o & (disp_valid_o - 1'b1)) == '0);
  JobqDispOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !disp_fire || (live[disp_job] && !dispatched_q[disp_job]));
  JobqDispOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !disp_fire || disp_order_ok);
  JobqDispAnswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !offer_new || full_q[disp_job]);
  JobqDispAnnounced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !disp_fire || (announced_q[disp_job] && !ann_drop_q[disp_job]));
  JobqOfferOk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !offer_new || ok_prev_q[disp_job]);
  JobqDispProgress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_wait_q < WaitW'(DispBound));

  // Abandon
  JobqAbandonOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !abandon_valid_o || (live[abandon_job_o] && !abandoned_q[abandon_job_o]));
  JobqAbandonStatus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !abandon_valid_o || cancelled[abandon_job_o]
      || (len_error[abandon_job_o] && dispatched_q[abandon_job_o]));
  JobqAbandonNotOffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !abandon_valid_o || !offered_abandon);
  // The status changes at least one cycle ahead of the abandon
  JobqAbandonAfterStatus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !abandon_valid_o || !ok_prev_q[abandon_job_o]);
  JobqAbandonBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !abandon_late);
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_copy
    JobqLaneAbandonCopy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (lane_abandon_valid_o[l] == abandon_valid_o)
        && (!abandon_valid_o || (lane_abandon_job_o[l] == abandon_job_o)));
  end

  // Cancel outcome
  JobqCancelOutcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((cancel_done_o || cancel_drop_o) == cancel_fire_q) && !(cancel_done_o && cancel_drop_o));
  JobqCancelDoneMatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_done_o == (newly_cancelled != '0));

  // Retirement
  JobqRetireOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !retire_valid_o || (retire_job_o == head_q));
  JobqRetireDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !retire_valid_o || retire_ok);
  JobqRetireDispatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !retire_valid_o || !status_ok[head_q] || dispatched_q[head_q]);
  JobqRetireAbandoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !retire_valid_o || (abandoned_q[head_q] == abandon_due));
  JobqRetireNotAbandoning :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !retire_valid_o || !abandon_valid_o || (abandon_job_o != retire_job_o));
  JobqRetireProgress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_wait_q < WaitW'(RetireBound));

endmodule

`endif
