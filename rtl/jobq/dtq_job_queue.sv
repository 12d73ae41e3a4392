// =============================================================================
// dtq_job_queue.sv : job ring, admission, dispatch and retirement
// =============================================================================

`include "dtq_assert.svh"

module dtq_job_queue
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Descriptors
    input  logic      desc_valid_i,
    output logic      desc_ready_o,
    input  dtq_desc_t desc_i,

    // Cancels
    input  logic            cancel_valid_i,
    output logic            cancel_ready_o,
    input  logic [TagW-1:0] cancel_tag_i,

    // QP and scaling unit
    output logic                       qp_req_valid_o,
    output logic          [JobIdW-1:0] qp_req_job_o,
    output dtq_desc_t                  qp_req_desc_o,
    output logic                       qp_req_bank_o,
    input  logic                       qp_early_valid_i,
    input  logic          [JobIdW-1:0] qp_early_job_i,
    input  dtq_qp_early_t              qp_early_i,
    input  logic                       qp_resp_valid_i,
    input  logic          [JobIdW-1:0] qp_resp_job_i,
    input  dtq_job_t                   qp_resp_i,

    // Coefficient writer
    output logic                       blk_job_valid_o,
    output dtq_blk_job_t               blk_job_o,
    input  logic                       blk_start_valid_i,
    input  logic          [JobIdW-1:0] blk_start_job_i,
    input  logic                       blk_done_valid_i,
    input  logic          [JobIdW-1:0] blk_done_job_i,
    input  logic                       blk_done_len_err_i,
    input  dtq_blk_info_t              blk_done_info_i,

    // Page credits
    input  logic                  pages_freed_valid_i,
    input  logic [PageCountW-1:0] pages_freed_count_i,
    output logic                  cancel_free_valid_o,
    output logic [    JobIdW-1:0] cancel_free_job_o,

    // Dispatch to lane slots
    output logic              [NumLaneSlots-1:0] disp_valid_o,
    input  logic              [NumLaneSlots-1:0] disp_ready_i,
    output dtq_dispatch_t                        disp_o,
    output logic                                 disp_reported_o,
    output dtq_scaling_list_t                    disp_list_o,
    input  logic              [      StageW-1:0] slot_left_i    [NumLaneSlots],

    // Scaling list read
    output logic                    sl_rd_en_o,
    output logic                    sl_rd_bank_o,
    output logic              [4:0] sl_rd_id_o,
    input  dtq_scaling_list_t       sl_rd_list_i,

    // Result-ring reservation
    input  logic [RingCountW-1:0] ring_free_i         [NumLanes],
    input  logic [ RingAddrW-1:0] ring_base_i         [NumLanes],
    output logic                  ring_reserve_valid_o,
    output logic [     LaneW-1:0] ring_reserve_lane_o,
    output logic [RingCountW-1:0] ring_reserve_tiles_o,

    // Abandon broadcast, to the output unit and one copy per lane
    output logic               abandon_valid_o,
    output logic [ JobIdW-1:0] abandon_job_o,
    output logic               lane_abandon_valid_o[NumLanes],
    output logic [ JobIdW-1:0] lane_abandon_job_o  [NumLanes],
    input  logic [NumJobs-1:0] jobs_held_i,

    // Output unit
    output dtq_job_out_t               job_info_o    [NumJobs],
    output logic         [ JobIdW-1:0] head_o,
    output logic         [ JobIdW-1:0] tail_o,
    input  logic         [NumJobs-1:0] commit_i,
    input  logic         [NumJobs-1:0] stream_done_i [      3],
    output logic                       retire_valid_o,
    output logic         [ JobIdW-1:0] retire_job_o,

    // Table banks
    input  dtq_bank_state_t                  bank_state_i  [NumBanks],
    input  dtq_slice_params_t                slice_params_i[NumBanks],
    output logic                             active_bank_o,
    output logic                             swap_o,
    output logic              [NumBanks-1:0] bank_busy_o,

    // Events
    output logic                      cancel_done_o,
    output logic                      cancel_drop_o,
    output logic [JobErrorCountW-1:0] job_error_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int unsigned NumStreams = 3;
  localparam int unsigned RingCntW = JobIdW + 1;
  localparam int unsigned TilesW = CgIdxW + 1;
  localparam int unsigned CreditSumW = PageCountW + 1;

  // ===========================================================================
  // State
  // ===========================================================================
  logic                           init_q;

  // Ring pointers and shared counters
  logic          [    JobIdW-1:0] head_q;
  logic          [    JobIdW-1:0] tail_q;
  logic          [    JobIdW-1:0] ann_ptr_q;
  logic          [    JobIdW-1:0] blk_ptr_q;
  logic          [    JobIdW-1:0] disp_ptr_q;
  logic          [  RingCntW-1:0] count_q;
  logic          [PageCountW-1:0] credits_q;
  logic                           active_bank_q;
  logic          [  RingCntW-1:0] bank_count_q        [  NumBanks];

  // Ring entries
  logic          [   NumJobs-1:0] valid_q;
  logic          [   NumJobs-1:0] bound_q;
  logic          [   NumJobs-1:0] bank_q;
  logic          [   NumJobs-1:0] early_q;
  logic          [   NumJobs-1:0] params_q;
  logic          [   NumJobs-1:0] started_q;
  logic          [   NumJobs-1:0] blk_done_q;
  logic          [   NumJobs-1:0] announced_q;
  logic          [   NumJobs-1:0] issued_q;
  logic          [   NumJobs-1:0] dispatched_q;
  logic          [   NumJobs-1:0] committed_q;
  logic          [   NumJobs-1:0] abandon_q;
  logic          [   NumJobs-1:0] done_q              [NumStreams];
  dtq_status_e                    status_q            [   NumJobs];
  logic          [      TagW-1:0] tag_q               [   NumJobs];
  logic          [      CgPosW:0] cgs_w_q             [   NumJobs];
  logic          [      CgPosW:0] cgs_h_q             [   NumJobs];
  logic          [    TilesW-1:0] tiles_q             [   NumJobs];
  logic          [PageCountW-1:0] pages_q             [   NumJobs];
  logic          [     CoefW-1:0] zero_thr_q          [   NumJobs];
  dtq_blk_info_t                  info_q              [   NumJobs];
  dtq_joint_e                     joint_q             [   NumJobs];
  logic          [   NumJobs-1:0] csign_q;
  logic          [     LaneW-1:0] lane_q              [   NumJobs];
  logic          [ RingAddrW-1:0] ring_base_q         [   NumJobs];
  logic          [   NumJobs-1:0] jobs_held_q;

  // Requests and events
  logic                           qp_req_valid_q;
  logic          [    JobIdW-1:0] qp_req_job_q;
  dtq_desc_t                      qp_req_desc_q;
  logic                           qp_req_bank_q;
  logic                           cancel_free_valid_q;
  logic          [    JobIdW-1:0] cancel_free_job_q;
  logic                           self_return_valid_q;
  logic          [PageCountW-1:0] self_return_pages_q;
  logic                           cancel_done_q;
  logic                           cancel_drop_q;

  // ===========================================================================
  // Descriptor check and admission
  // ===========================================================================
  logic                           desc_full;
  dtq_desc_t                      desc_q;
  logic                           chk_wait;
  logic                           chk_bank;
  logic                           chk_swap;
  dtq_status_e                    chk_status;
  logic          [      CgPosW:0] chk_cgs_w;
  logic          [      CgPosW:0] chk_cgs_h;
  logic          [    TilesW-1:0] chk_tiles;
  logic          [PageCountW-1:0] chk_pages;
  logic                           ring_full;
  logic                           admit;
  logic                           admit_ok;
  logic                           desc_fire;

  // The tag search runs in the cycle a descriptor is taken, the other checks in
  // the cycle it is admitted
  dtq_desc_check u_desc_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (desc_fire),
      .desc_i        (desc_i),
      .admit_i       (admit),
      .valid_o       (desc_full),
      .desc_o        (desc_q),
      .ring_valid_i  (valid_q),
      .ring_tag_i    (tag_q),
      .ring_tail_i   (tail_q),
      .bank_state_i  (bank_state_i),
      .slice_params_i(slice_params_i),
      .active_bank_i (active_bank_q),
      .wait_o        (chk_wait),
      .bank_o        (chk_bank),
      .swap_o        (chk_swap),
      .status_o      (chk_status),
      .cgs_w_o       (chk_cgs_w),
      .cgs_h_o       (chk_cgs_h),
      .tiles_o       (chk_tiles),
      .pages_o       (chk_pages)
  );

  assign ring_full = (count_q == RingCntW'(NumJobs));

  // Error jobs take no pages, so they never wait for credits
  assign admit = desc_full && !ring_full && !chk_wait
              && ((chk_status != StatusOk) || (credits_q >= chk_pages));
  assign admit_ok = admit && (chk_status == StatusOk);

  // The register takes a new descriptor in the cycle it empties
  assign desc_ready_o = init_q && (!desc_full || admit);
  assign desc_fire = desc_valid_i && desc_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b0;
    end else begin
      init_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Cancel search
  // ===========================================================================
  logic               cancel_fire;
  logic [NumJobs-1:0] cancel_match;
  logic               cancel_hit;
  logic [ JobIdW-1:0] cancel_job;
  logic               cancel_handed;

  assign cancel_ready_o = init_q;
  assign cancel_fire    = cancel_valid_i && cancel_ready_o;

  dtq_cancel_match u_cancel_match (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cancel_valid_i(cancel_fire),
      .cancel_tag_i  (cancel_tag_i),
      .ring_valid_i  (valid_q),
      .ring_tag_i    (tag_q),
      .ring_status_i (status_q),
      .committed_i   (committed_q),
      .commit_i      (commit_i),
      .match_o       (cancel_match),
      .hit_o         (cancel_hit),
      .hit_job_o     (cancel_job)
  );

  // ===========================================================================
  // Block announcement
  // ===========================================================================
  logic blk_drop;
  logic blk_fire;

  // One announcement per job in issue order, once its early answer is back
  assign blk_drop        = (status_q[ann_ptr_q] != StatusOk);
  assign blk_job_valid_o = valid_q[ann_ptr_q] && !announced_q[ann_ptr_q] && early_q[ann_ptr_q];
  assign blk_fire        = blk_done_valid_i;

  always_comb begin
    blk_job_o          = '0;
    blk_job_o.job      = ann_ptr_q;
    blk_job_o.tag      = tag_q[ann_ptr_q];
    blk_job_o.cgs_w    = cgs_w_q[ann_ptr_q];
    blk_job_o.cgs_h    = cgs_h_q[ann_ptr_q];
    blk_job_o.zero_thr = zero_thr_q[ann_ptr_q];
    blk_job_o.joint    = blk_drop ? JointNone : joint_q[ann_ptr_q];
    blk_job_o.csign    = !blk_drop && csign_q[ann_ptr_q];
    blk_job_o.drop     = blk_drop;
  end

  // Only a job still valid can match a cancel, and such a job is announced with
  // drop clear, so from its announcement the writer owns its reservation
  assign cancel_handed = announced_q[cancel_job] || (blk_job_valid_o && (ann_ptr_q == cancel_job));

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  logic                          disp_busy;
  logic                          disp_fire;
  logic                          disp_pass;
  logic                          disp_cand;
  logic                          disp_choose;
  logic          [   TilesW-1:0] cand_tiles;
  logic                          cand_reported;
  dtq_blk_info_t                 cand_info;
  logic                          rep_fresh;
  logic          [   JobIdW-1:0] disp_job;
  logic          [    LaneW-1:0] disp_lane;
  logic          [RingAddrW-1:0] disp_base;

  // Error, length-error and cancelled jobs are passed over in order
  assign disp_pass = valid_q[disp_ptr_q] && !issued_q[disp_ptr_q]
                  && (status_q[disp_ptr_q] != StatusOk);

  // Oldest unissued job, once the writer has matched its block and the full
  // answer is in the parameter store. A block reported in the cycle of the
  // choice goes into the offer directly.
  assign disp_cand = valid_q[disp_ptr_q] && !issued_q[disp_ptr_q] && (status_q[disp_ptr_q] == StatusOk)
                  && started_q[disp_ptr_q] && params_q[disp_ptr_q];
  assign cand_tiles = tiles_q[disp_ptr_q];
  assign rep_fresh = blk_fire && (blk_ptr_q == disp_ptr_q);
  assign cand_reported = rep_fresh ? !blk_done_len_err_i : blk_done_q[disp_ptr_q];
  assign cand_info = rep_fresh ? blk_done_info_i : info_q[disp_ptr_q];

  dtq_job_dispatch u_dispatch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cand_valid_i        (disp_cand),
      .cand_job_i          (disp_ptr_q),
      .cand_tiles_i        (cand_tiles),
      .cand_reported_i     (cand_reported),
      .cand_info_i         (cand_info),
      .choose_o            (disp_choose),
      .busy_o              (disp_busy),
      .fire_o              (disp_fire),
      .offer_job_o         (disp_job),
      .offer_lane_o        (disp_lane),
      .offer_base_o        (disp_base),
      .qp_resp_valid_i     (qp_resp_valid_i),
      .qp_resp_job_i       (qp_resp_job_i),
      .qp_resp_i           (qp_resp_i),
      .admit_i             (admit),
      .admit_job_i         (tail_q),
      .admit_ts_i          (desc_q.ts),
      .admit_list_id_i     (desc_q.scaling_id),
      .job_bank_i          (bank_q),
      .disp_valid_o        (disp_valid_o),
      .disp_ready_i        (disp_ready_i),
      .disp_o              (disp_o),
      .disp_reported_o     (disp_reported_o),
      .disp_list_o         (disp_list_o),
      .slot_left_i         (slot_left_i),
      .sl_rd_en_o          (sl_rd_en_o),
      .sl_rd_bank_o        (sl_rd_bank_o),
      .sl_rd_id_o          (sl_rd_id_o),
      .sl_rd_list_i        (sl_rd_list_i),
      .ring_free_i         (ring_free_i),
      .ring_base_i         (ring_base_i),
      .ring_reserve_valid_o(ring_reserve_valid_o),
      .ring_reserve_lane_o (ring_reserve_lane_o),
      .ring_reserve_tiles_o(ring_reserve_tiles_o)
  );

  // ===========================================================================
  // Abandon broadcast
  // ===========================================================================
  // A job still offered on the dispatch port is abandoned after its transfer.
  // A length error abandons a job chosen before its block ended.
  logic [NumJobs-1:0] abandon_ready;
  logic [NumJobs-1:0] len_abandon;
  logic               len_error_set;

  // The job takes StatusLenError unless a cancel of the same cycle wins
  assign len_error_set = blk_fire && blk_done_len_err_i && (status_q[blk_ptr_q] == StatusOk)
                      && !cancel_match[blk_ptr_q];

  always_comb begin
    len_abandon = '0;
    if (blk_fire && blk_done_len_err_i && (status_q[blk_ptr_q] == StatusOk)
        && (issued_q[blk_ptr_q] || (disp_choose && (disp_ptr_q == blk_ptr_q)))) begin
      len_abandon[blk_ptr_q] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      abandon_ready[j] = abandon_q[j] && !(disp_busy && (disp_job == JobIdW'(j)));
    end
  end

  // Lowest pending job first
  logic              abandon_pick;
  logic [JobIdW-1:0] abandon_pick_job;

  always_comb begin
    abandon_pick_job = '0;
    for (int j = NumJobs - 1; j >= 0; j--) begin
      if (abandon_ready[j]) begin
        abandon_pick_job = JobIdW'(j);
      end
    end
  end

  assign abandon_pick = |abandon_ready;

  // The broadcast is registered, because it fans out to every lane and
  // accountant, whose abandon paths are long. A picked job cannot be offered
  // in the next cycle, since a pending abandon is never chosen for dispatch.
  // The job is loaded only with a valid, as in the lane copies, so it is
  // unknown until the first abandon.
  logic              abandon_valid_q;
  logic [JobIdW-1:0] abandon_job_q;

  dtq_copy_reg #(
      .T(logic [JobIdW-1:0])
  ) u_abandon (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(abandon_pick),
      .data_i (abandon_pick_job),
      .valid_o(abandon_valid_q),
      .data_o (abandon_job_q)
  );

  assign abandon_valid_o = abandon_valid_q;
  assign abandon_job_o   = abandon_job_q;

  // Each lane takes its own copy, because the abandon path through a lane's
  // traceback to its survivor read address leaves no time for the fan-out
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_abandon
    dtq_copy_reg #(
        .T(logic [JobIdW-1:0])
    ) u_copy (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(abandon_pick),
        .data_i (abandon_pick_job),
        .valid_o(lane_abandon_valid_o[lane]),
        .data_o (lane_abandon_job_o[lane])
    );
  end

  // ===========================================================================
  // Retirement
  // ===========================================================================
  logic retire;

  // A job announced from its early answer can be dropped and consumed before
  // its full answer, which must still find the entry
  assign retire = valid_q[head_q] && done_q[0][head_q] && done_q[1][head_q] && done_q[2][head_q]
               && blk_done_q[head_q] && params_q[head_q] && !jobs_held_q[head_q] && !abandon_q[head_q]
               && !(disp_busy && (disp_job == head_q))
               && !(abandon_valid_q && (abandon_job_q == head_q));

  assign retire_valid_o = retire;
  assign retire_job_o = head_q;

  // ===========================================================================
  // Ring pointers, credits and bank counts
  // ===========================================================================
  logic [CreditSumW-1:0] credits_sum;

  assign credits_sum = CreditSumW'(credits_q)
                     + (pages_freed_valid_i ? CreditSumW'(pages_freed_count_i) : '0)
                     + (self_return_valid_q ? CreditSumW'(self_return_pages_q) : '0)
                     - (admit_ok ? CreditSumW'(chk_pages) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      ann_ptr_q     <= '0;
      blk_ptr_q     <= '0;
      disp_ptr_q    <= '0;
      count_q       <= '0;
      credits_q     <= PageCountW'(NumPages);
      active_bank_q <= 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        bank_count_q[b] <= '0;
      end
    end else begin
      tail_q     <= tail_q + JobIdW'(admit);
      head_q     <= head_q + JobIdW'(retire);
      ann_ptr_q  <= ann_ptr_q + JobIdW'(blk_job_valid_o);
      blk_ptr_q  <= blk_ptr_q + JobIdW'(blk_fire);
      disp_ptr_q <= disp_ptr_q + JobIdW'(disp_choose || disp_pass);
      count_q    <= count_q + RingCntW'(admit) - RingCntW'(retire);
      credits_q  <= PageCountW'(credits_sum);
      if (admit && chk_swap) begin
        active_bank_q <= chk_bank;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        bank_count_q[b] <= bank_count_q[b]
                         + RingCntW'(admit_ok && (chk_bank == b[0]))
                         - RingCntW'(retire && bound_q[head_q] && (bank_q[head_q] == b[0]));
      end
    end
  end

  assign head_o        = head_q;
  assign tail_o        = tail_q;
  assign active_bank_o = active_bank_q;
  assign swap_o        = admit && chk_swap;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_busy_o[b] = (bank_count_q[b] != '0);
    end
  end

  // ===========================================================================
  // Ring entries
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      bound_q      <= '0;
      bank_q       <= '0;
      early_q      <= '0;
      params_q     <= '0;
      started_q    <= '0;
      blk_done_q   <= '0;
      announced_q  <= '0;
      issued_q     <= '0;
      dispatched_q <= '0;
      committed_q  <= '0;
      abandon_q    <= '0;
      jobs_held_q  <= '0;
      csign_q      <= '0;
      for (int unsigned k = 0; k < NumStreams; k++) begin
        done_q[k] <= '0;
      end
      for (int unsigned j = 0; j < NumJobs; j++) begin
        status_q[j]    <= StatusOk;
        tag_q[j]       <= '0;
        cgs_w_q[j]     <= '0;
        cgs_h_q[j]     <= '0;
        tiles_q[j]     <= '0;
        pages_q[j]     <= '0;
        zero_thr_q[j]  <= '0;
        info_q[j]      <= '0;
        joint_q[j]     <= JointNone;
        lane_q[j]      <= '0;
        ring_base_q[j] <= '0;
      end
    end else begin
      jobs_held_q <= jobs_held_i;
      for (int unsigned j = 0; j < NumJobs; j++) begin
        if (admit && (tail_q == JobIdW'(j))) begin
          // Allocation
          valid_q[j]      <= 1'b1;
          bound_q[j]      <= (chk_status == StatusOk);
          bank_q[j]       <= chk_bank;
          early_q[j]      <= (chk_status != StatusOk);
          params_q[j]     <= (chk_status != StatusOk);
          started_q[j]    <= 1'b0;
          blk_done_q[j]   <= 1'b0;
          announced_q[j]  <= 1'b0;
          issued_q[j]     <= 1'b0;
          dispatched_q[j] <= 1'b0;
          committed_q[j]  <= 1'b0;
          abandon_q[j]    <= 1'b0;
          for (int unsigned k = 0; k < NumStreams; k++) begin
            done_q[k][j] <= 1'b0;
          end
          status_q[j]    <= chk_status;
          tag_q[j]       <= desc_q.tag;
          cgs_w_q[j]     <= chk_cgs_w;
          cgs_h_q[j]     <= chk_cgs_h;
          tiles_q[j]     <= chk_tiles;
          pages_q[j]     <= chk_pages;
          zero_thr_q[j]  <= '0;
          info_q[j]      <= '0;
          joint_q[j]     <= JointNone;
          csign_q[j]     <= 1'b0;
          lane_q[j]      <= '0;
          ring_base_q[j] <= '0;
        end else if (retire && (head_q == JobIdW'(j))) begin
          // Retirement
          valid_q[j]      <= 1'b0;
          bound_q[j]      <= 1'b0;
          early_q[j]      <= 1'b0;
          params_q[j]     <= 1'b0;
          started_q[j]    <= 1'b0;
          blk_done_q[j]   <= 1'b0;
          announced_q[j]  <= 1'b0;
          issued_q[j]     <= 1'b0;
          dispatched_q[j] <= 1'b0;
          committed_q[j]  <= 1'b0;
          for (int unsigned k = 0; k < NumStreams; k++) begin
            done_q[k][j] <= 1'b0;
          end
          status_q[j] <= StatusOk;
        end else if (valid_q[j]) begin
          // Announcement fields early, the full answer in the parameter store
          if (qp_early_valid_i && (qp_early_job_i == JobIdW'(j))) begin
            early_q[j]    <= 1'b1;
            zero_thr_q[j] <= qp_early_i.zero_thr;
            joint_q[j]    <= qp_early_i.joint;
            csign_q[j]    <= qp_early_i.csign;
          end
          if (qp_resp_valid_i && (qp_resp_job_i == JobIdW'(j))) begin
            params_q[j] <= 1'b1;
          end

          // Block announced, matched and consumed
          if (blk_job_valid_o && (ann_ptr_q == JobIdW'(j))) begin
            announced_q[j] <= 1'b1;
          end
          if (blk_start_valid_i && (blk_start_job_i == JobIdW'(j))) begin
            started_q[j] <= 1'b1;
          end
          if (blk_fire && (blk_ptr_q == JobIdW'(j))) begin
            blk_done_q[j] <= 1'b1;
            info_q[j]     <= blk_done_info_i;
          end

          // Status changes, a cancel taking precedence over a length error
          if (cancel_match[j]) begin
            status_q[j] <= StatusCancelled;
          end else if (blk_fire && blk_done_len_err_i && (blk_ptr_q == JobIdW'(j))
                       && (status_q[j] == StatusOk)) begin
            status_q[j] <= StatusLenError;
          end

          // Dispatch transfer or pass
          if ((disp_choose || disp_pass) && (disp_ptr_q == JobIdW'(j))) begin
            issued_q[j] <= 1'b1;
          end
          if (disp_fire && (disp_job == JobIdW'(j))) begin
            dispatched_q[j] <= 1'b1;
            lane_q[j]       <= disp_lane;
            ring_base_q[j]  <= disp_base;
          end

          // Abandon pending until broadcast
          if (cancel_match[j] || len_abandon[j]) begin
            abandon_q[j] <= 1'b1;
          end else if (abandon_pick && (abandon_pick_job == JobIdW'(j))) begin
            abandon_q[j] <= 1'b0;
          end

          // Output-unit progress
          committed_q[j] <= committed_q[j] || commit_i[j];
          for (int unsigned k = 0; k < NumStreams; k++) begin
            done_q[k][j] <= done_q[k][j] || stream_done_i[k][j];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Export to the output unit
  // ===========================================================================
  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      job_info_o[j] = '0;
      if (valid_q[j]) begin
        job_info_o[j].valid      = 1'b1;
        job_info_o[j].tag        = tag_q[j];
        job_info_o[j].status     = status_q[j];
        job_info_o[j].dispatched = dispatched_q[j];
        job_info_o[j].lane       = lane_q[j];
        job_info_o[j].ring_base  = ring_base_q[j];
        job_info_o[j].cgs_w      = cgs_w_q[j];
        job_info_o[j].cgs_h      = cgs_h_q[j];
        job_info_o[j].joint      = joint_q[j];
      end
    end
  end

  // ===========================================================================
  // Requests and events
  // ===========================================================================
  // Jobs that took an error status in the cycle before
  logic [JobErrorCountW-1:0] job_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qp_req_valid_q      <= 1'b0;
      qp_req_job_q        <= '0;
      qp_req_desc_q       <= '0;
      qp_req_bank_q       <= 1'b0;
      cancel_free_valid_q <= 1'b0;
      cancel_free_job_q   <= '0;
      self_return_valid_q <= 1'b0;
      self_return_pages_q <= '0;
      cancel_done_q       <= 1'b0;
      cancel_drop_q       <= 1'b0;
      job_error_q         <= '0;
    end else begin
      qp_req_valid_q <= admit_ok;
      if (admit_ok) begin
        qp_req_job_q  <= tail_q;
        qp_req_desc_q <= desc_q;
        qp_req_bank_q <= chk_bank;
      end
      cancel_free_valid_q <= cancel_hit && cancel_handed;
      self_return_valid_q <= cancel_hit && !cancel_handed;
      if (cancel_hit) begin
        cancel_free_job_q   <= cancel_job;
        self_return_pages_q <= pages_q[cancel_job];
      end
      cancel_done_q <= cancel_hit;
      cancel_drop_q <= cancel_fire && !cancel_hit;
      job_error_q   <= JobErrorCountW'(admit && (chk_status != StatusOk))
                     + JobErrorCountW'(len_error_set);
    end
  end

  assign qp_req_valid_o      = qp_req_valid_q;
  assign qp_req_job_o        = qp_req_job_q;
  assign qp_req_desc_o       = qp_req_desc_q;
  assign qp_req_bank_o       = qp_req_bank_q;
  assign cancel_free_valid_o = cancel_free_valid_q;
  assign cancel_free_job_o   = cancel_free_job_q;
  assign cancel_done_o       = cancel_done_q;
  assign cancel_drop_o       = cancel_drop_q;
  assign job_error_o         = job_error_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [  JobIdW-1:0] ann_offset;
  logic [  JobIdW-1:0] blk_offset;
  logic [  JobIdW-1:0] disp_offset;
  logic [  JobIdW-1:0] disp_prev;
  logic [RingCntW-1:0] bank_total;
  logic [ NumJobs-1:0] len_error_job;
  logic [ NumJobs-1:0] len_error_status;

  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      len_error_job[j]    = len_error_set && (blk_ptr_q == JobIdW'(j));
      len_error_status[j] = (status_q[j] == StatusLenError);
    end
  end

  assign ann_offset  = ann_ptr_q - head_q;
  assign blk_offset  = blk_ptr_q - head_q;
  assign disp_offset = disp_ptr_q - head_q;
  assign disp_prev   = disp_ptr_q - JobIdW'(1);
  assign bank_total  = bank_count_q[0] + bank_count_q[1];
`endif

  // Handshakes
  `DTQ_ASSERT_HANDSHAKE(DescInHandshake, desc_valid_i, desc_ready_o, desc_i)
  `DTQ_ASSERT_HANDSHAKE(CancelInHandshake, cancel_valid_i, cancel_ready_o, cancel_tag_i)
  `DTQ_ASSERT(ListBankHeld, disp_busy |-> bank_busy_o[bank_q[disp_job]])
  `DTQ_ASSERT(DispBlockStarted, disp_busy |-> started_q[disp_job])
  `DTQ_ASSERT(StartBeforeDone,
              blk_done_valid_i && (status_q[blk_ptr_q] == StatusOk) |-> started_q[blk_ptr_q])
  `DTQ_ASSERT(
      StartOfAnnounced,
      blk_start_valid_i |-> valid_q[blk_start_job_i] && announced_q[blk_start_job_i] && !blk_done_q[blk_start_job_i])
  `DTQ_ASSERT(ReadyLowAfterReset, !init_q |-> !desc_ready_o && !cancel_ready_o)

  // Ring pointers
  `DTQ_ASSERT(RingCountInRange, count_q <= RingCntW'(NumJobs))
  `DTQ_ASSERT(RingCountMatchesValid, $countones(valid_q) == 32'(count_q))
  `DTQ_ASSERT(RingHeadValid, (count_q != '0) |-> valid_q[head_q])
  `DTQ_ASSERT(RingTailFree, !ring_full |-> !valid_q[tail_q])
  `DTQ_ASSERT(RingTailFromHead, tail_q == JobIdW'(head_q + count_q))
  `DTQ_ASSERT(BlkPointerInRing, RingCntW'(blk_offset) <= count_q)
  `DTQ_ASSERT(DispPointerInRing, RingCntW'(disp_offset) <= count_q)
  `DTQ_ASSERT(AnnPointerInRing, RingCntW'(ann_offset) <= count_q)
  `DTQ_ASSERT(DispFromPointer,
              disp_busy |-> valid_q[disp_job] && issued_q[disp_job] && !dispatched_q[disp_job])
  `DTQ_ASSERT(RetireOnlyConsumed, retire |-> blk_done_q[head_q] && !jobs_held_q[head_q])

  // Descriptor register
  `DTQ_ASSERT(DescHeldWhileWaiting, desc_full && !admit |-> !desc_ready_o)

  // Dispatch order and rate: the issued jobs are a prefix of the ring that ends
  // at the dispatch pointer, and one job is chosen or passed over per cycle
  `DTQ_ASSERT(DispChooseOrPass, !(disp_choose && disp_pass))
  // With the ring full and every job issued the pointer has wrapped onto the head
  `DTQ_ASSERT(DispPointerUnissued,
              (disp_ptr_q != tail_q) |-> valid_q[disp_ptr_q] && !issued_q[disp_ptr_q])
  `DTQ_ASSERT(DispBehindPointerIssued,
              (disp_ptr_q != head_q) && valid_q[disp_prev] |-> issued_q[disp_prev])
  for (genvar j = 0; j < NumJobs; j++) begin : g_issue_assert
    `DTQ_ASSERT(IssuedPrefix,
                valid_q[j] && issued_q[j] && (JobIdW'(j) != head_q) |-> issued_q[JobIdW'(j-1)])
  end

  // Result-ring reservations: one per job
  `DTQ_ASSERT(ReserveOnce, disp_fire |-> !dispatched_q[disp_job])

  // Block pairing
  `DTQ_ASSERT(
      BlkDoneInOrder,
      blk_done_valid_i |-> valid_q[blk_ptr_q] && announced_q[blk_ptr_q] && !blk_done_q[blk_ptr_q] && (blk_done_job_i == blk_ptr_q))
  `DTQ_ASSERT(AnnounceOnce, blk_job_valid_o |-> !announced_q[ann_ptr_q])
  `DTQ_ASSERT(EarlyBeforeBlock, blk_done_valid_i |-> early_q[blk_ptr_q])

  // QP answers: one early answer per request, then one full answer in a later
  // cycle, and no dispatch choice or retirement before the full answer
  `DTQ_ASSERT(
      QpEarlyExpected,
      qp_early_valid_i |-> valid_q[qp_early_job_i] && bound_q[qp_early_job_i] && !early_q[qp_early_job_i])
  `DTQ_ASSERT(
      QpRespExpected,
      qp_resp_valid_i |-> valid_q[qp_resp_job_i] && bound_q[qp_resp_job_i] && early_q[qp_resp_job_i] && !params_q[qp_resp_job_i])
  `DTQ_ASSERT(ChoiceWithParams, disp_choose |-> params_q[disp_ptr_q])
  `DTQ_ASSERT(RetireWithParams, retire |-> params_q[head_q])
  for (genvar j = 0; j < NumJobs; j++) begin : g_answer_assert
    `DTQ_ASSERT(ParamsAfterEarly, params_q[j] |-> early_q[j])
  end

  // Joint fields: none on a dropped block or an error job
  `DTQ_ASSERT(
      AnnounceDropNotJoint,
      blk_job_valid_o && blk_job_o.drop |-> (blk_job_o.joint == JointNone) && !blk_job_o.csign)
  for (genvar j = 0; j < NumJobs; j++) begin : g_joint_assert
    `DTQ_ASSERT(ErrorJobNotJoint,
                valid_q[j] && !bound_q[j] |-> (joint_q[j] == JointNone) && !csign_q[j])
    `DTQ_ASSERT(JointModeWithEarly, valid_q[j] && !early_q[j] |-> (joint_q[j] == JointNone))
  end

  // Credits
  `DTQ_ASSERT(CreditsInRange, credits_q <= PageCountW'(NumPages))
  `DTQ_ASSERT(CreditsNoOverflow, credits_sum <= CreditSumW'(NumPages))
  `DTQ_ASSERT(CreditsCoverAdmission, admit_ok |-> credits_q >= chk_pages)

  // Bank counts
  `DTQ_ASSERT(BankCountsInRing, bank_total <= count_q)
  `DTQ_ASSERT(BankCountNoUnderflow,
              retire && bound_q[head_q] |-> bank_count_q[bank_q[head_q]] != '0)
  `DTQ_ASSERT(SwapOnlyOnAdmission, swap_o |-> admit && desc_q.slice_start)

  // Registered abandon
  `DTQ_ASSERT(AbandonNotOffered, abandon_valid_q |-> !(disp_busy && (disp_job == abandon_job_q)))
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_abandon_assert
    `DTQ_ASSERT(LaneAbandonCopies,
                lane_abandon_valid_o[lane] == abandon_valid_q
                && (!abandon_valid_q || (lane_abandon_job_o[lane] == abandon_job_q)))
  end
  `DTQ_ASSERT(AbandonPickLive, abandon_pick |-> valid_q[abandon_pick_job])

  // Length-error events, one per job whose status changes to StatusLenError
  for (genvar j = 0; j < NumJobs; j++) begin : g_len_error_assert
    `DTQ_ASSERT(LenErrorEventSetsStatus, len_error_job[j] |=> len_error_status[j])
    `DTQ_ASSERT(LenErrorStatusHasEvent, $rose(len_error_status[j]) |-> $past(len_error_job[j]))
  end

  // Cancel outcome, one event per cancel one cycle later
  `DTQ_ASSERT(CancelOutcomeOne, cancel_fire |=> cancel_done_o != cancel_drop_o)
  `DTQ_ASSERT(CancelOutcomeExclusive, !(cancel_done_o && cancel_drop_o))
  `DTQ_ASSERT(CancelOutcomeOfCancel, cancel_done_o || cancel_drop_o |-> $past(cancel_fire))

  // Known outputs
  `DTQ_ASSERT_KNOWN(ControlKnown, {desc_ready_o, cancel_ready_o, qp_req_valid_o, blk_job_valid_o,
                                   disp_valid_o, ring_reserve_valid_o, abandon_valid_o,
                                   retire_valid_o, swap_o, cancel_free_valid_o, bank_busy_o,
                                   cancel_done_o, cancel_drop_o, job_error_o})

  // Cover points
  `DTQ_COVER(CoverRingFull, ring_full && desc_full)
  `DTQ_COVER(CoverSwap, swap_o)
  `DTQ_COVER(CoverSliceWait, desc_full && chk_wait)
  `DTQ_COVER(CoverCancelHit, cancel_hit)
  `DTQ_COVER(CoverCancelLost, cancel_fire && |(commit_i & valid_q & ~committed_q))
  `DTQ_COVER(CoverAbandonDeferred, |abandon_q && disp_busy && abandon_q[disp_job])
  `DTQ_COVER(CoverLenErrorAbandon, |len_abandon)
  `DTQ_COVER(CoverTwoJobErrors, job_error_o == JobErrorCountW'(2))
  `DTQ_COVER(CoverReportAtChoice, disp_choose && rep_fresh)
  `DTQ_COVER(CoverCreditStall, desc_full && !ring_full && !chk_wait && !admit)
  `DTQ_COVER(CoverDescBackToBack, desc_fire && admit)
  `DTQ_COVER(CoverJointAnnounced, blk_job_valid_o && (blk_job_o.joint != JointNone))
  `DTQ_COVER(CoverJointDropped, blk_job_valid_o && blk_drop && (joint_q[ann_ptr_q] != JointNone))
  `DTQ_COVER(
      CoverStartBeforeParams,
      blk_start_valid_i && !params_q[blk_start_job_i] && (status_q[blk_start_job_i] == StatusOk))

endmodule
