// =============================================================================
// dtq_jobq_fv.sv : proof harness of the job queue
// =============================================================================

module dtq_jobq_fv
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                 desc_valid_i,
    input logic [             1:0]              desc_tag_i,
    input logic [             2:0]              desc_log2w_i,
    input logic [             2:0]              desc_log2h_i,
    input logic [             1:0]              desc_comp_i,
    input logic [             2:0]              desc_method_i,
    input logic                                 desc_ts_i,
    input logic                                 desc_slice_start_i,
    input logic                                 desc_table_set_i,
    input logic                                 cancel_valid_i,
    input logic [             1:0]              cancel_tag_i,
    input logic                                 qp_early_valid_i,
    input logic [      JobIdW-1:0]              qp_early_job_i,
    input logic [             1:0]              qp_early_joint_i,
    input logic                                 qp_early_csign_i,
    input logic                                 qp_resp_valid_i,
    input logic [      JobIdW-1:0]              qp_resp_job_i,
    input logic                                 blk_start_valid_i,
    input logic [      JobIdW-1:0]              blk_start_job_i,
    input logic                                 blk_done_valid_i,
    input logic [      JobIdW-1:0]              blk_done_job_i,
    input logic                                 blk_done_len_err_i,
    input logic                                 pages_freed_valid_i,
    input logic [  PageCountW-1:0]              pages_freed_count_i,
    input logic [NumLaneSlots-1:0]              disp_ready_i,
    input logic [     NumJobs-1:0]              jobs_held_i,
    input logic [     NumJobs-1:0]              commit_i,
    input logic [             2:0][NumJobs-1:0] stream_done_i
);

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic                                 desc_ready;
  logic                                 cancel_ready;
  logic                                 qp_req_valid;
  logic              [      JobIdW-1:0] qp_req_job;
  dtq_desc_t                            qp_req_desc;
  logic                                 qp_req_bank;
  logic                                 blk_job_valid;
  dtq_blk_job_t                         blk_job;
  logic                                 cancel_free_valid;
  logic                                 disp_reported;
  logic              [      JobIdW-1:0] cancel_free_job;
  logic              [NumLaneSlots-1:0] disp_valid;
  dtq_dispatch_t                        disp;
  dtq_scaling_list_t                    disp_list;
  logic                                 sl_rd_en;
  logic                                 sl_rd_bank;
  logic              [             4:0] sl_rd_id;
  logic                                 ring_reserve_valid;
  logic              [       LaneW-1:0] ring_reserve_lane;
  logic              [  RingCountW-1:0] ring_reserve_tiles;
  logic                                 abandon_valid;
  logic              [      JobIdW-1:0] abandon_job;
  logic                                 lane_abandon_valid [    NumLanes];
  logic              [      JobIdW-1:0] lane_abandon_job   [    NumLanes];
  dtq_job_out_t                         job_info           [     NumJobs];
  logic              [      JobIdW-1:0] head;
  logic              [      JobIdW-1:0] tail;
  logic                                 retire_valid;
  logic              [      JobIdW-1:0] retire_job;
  logic                                 active_bank;
  logic                                 swap;
  logic              [    NumBanks-1:0] bank_busy;
  logic                                 cancel_done;
  logic                                 cancel_drop;

  logic              [      StageW-1:0] slot_left          [NumLaneSlots];
  logic              [  RingCountW-1:0] ring_free          [    NumLanes];
  logic              [   RingAddrW-1:0] ring_base          [    NumLanes];
  logic              [     NumJobs-1:0] stream_done        [           3];
  dtq_bank_state_t                      bank_state         [    NumBanks];
  dtq_slice_params_t                    slice_params       [    NumBanks];

  // Fields that steer neither order nor ownership are fixed, to keep the
  // state small: a QP of 30 at bit depth 8, flat lists, parameters of zero,
  // idle slots with empty result rings, and bank b ready with table set b.
  // Status errors still come from sizes, component, method and table set.
  dtq_desc_t                            desc;
  logic              [        TagW-1:0] cancel_tag;
  dtq_qp_early_t                        qp_early;
  dtq_job_t                             qp_resp;

  always_comb begin
    desc             = '0;
    desc.tag         = TagW'(desc_tag_i);
    desc.log2w       = desc_log2w_i;
    desc.log2h       = desc_log2h_i;
    desc.comp        = desc_comp_i;
    desc.method      = desc_method_i;
    desc.ts          = desc_ts_i;
    desc.slice_start = desc_slice_start_i;
    desc.table_set   = SetIdW'(desc_table_set_i);
    desc.scaling_id  = 5'd31;
    desc.qp          = 7'sd30;
    cancel_tag       = TagW'(cancel_tag_i);
    // Joint mode and sign are free and steer nothing else
    qp_early         = '0;
    qp_early.joint   = dtq_joint_e'(qp_early_joint_i);
    qp_early.csign   = qp_early_csign_i;
    qp_resp          = '0;
    for (int unsigned s = 0; s < NumLaneSlots; s++) begin
      slot_left[s] = '0;
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      ring_free[l] = RingCountW'(RingTiles);
      ring_base[l] = '0;
    end
    for (int unsigned k = 0; k < 3; k++) begin
      stream_done[k] = stream_done_i[k];
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_state[b]             = '0;
      bank_state[b].ready       = 1'b1;
      bank_state[b].set_id      = SetIdW'(b);
      slice_params[b]           = '0;
      slice_params[b].bit_depth = 4'd8;
    end
  end

  logic [JobErrorCountW-1:0] job_error;

  dtq_job_queue u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .desc_valid_i        (desc_valid_i),
      .desc_ready_o        (desc_ready),
      .desc_i              (desc),
      .cancel_valid_i      (cancel_valid_i),
      .cancel_ready_o      (cancel_ready),
      .cancel_tag_i        (cancel_tag),
      .qp_req_valid_o      (qp_req_valid),
      .qp_req_job_o        (qp_req_job),
      .qp_req_desc_o       (qp_req_desc),
      .qp_req_bank_o       (qp_req_bank),
      .qp_early_valid_i    (qp_early_valid_i),
      .qp_early_job_i      (qp_early_job_i),
      .qp_early_i          (qp_early),
      .qp_resp_valid_i     (qp_resp_valid_i),
      .qp_resp_job_i       (qp_resp_job_i),
      .qp_resp_i           (qp_resp),
      .blk_job_valid_o     (blk_job_valid),
      .blk_job_o           (blk_job),
      .blk_start_valid_i   (blk_start_valid_i),
      .blk_start_job_i     (blk_start_job_i),
      .blk_done_valid_i    (blk_done_valid_i),
      .blk_done_job_i      (blk_done_job_i),
      .blk_done_len_err_i  (blk_done_len_err_i),
      .blk_done_info_i     ('0),
      .pages_freed_valid_i (pages_freed_valid_i),
      .pages_freed_count_i (pages_freed_count_i),
      .cancel_free_valid_o (cancel_free_valid),
      .cancel_free_job_o   (cancel_free_job),
      .disp_valid_o        (disp_valid),
      .disp_ready_i        (disp_ready_i),
      .disp_o              (disp),
      .disp_reported_o     (disp_reported),
      .disp_list_o         (disp_list),
      .slot_left_i         (slot_left),
      .sl_rd_en_o          (sl_rd_en),
      .sl_rd_bank_o        (sl_rd_bank),
      .sl_rd_id_o          (sl_rd_id),
      .sl_rd_list_i        ('0),
      .ring_free_i         (ring_free),
      .ring_base_i         (ring_base),
      .ring_reserve_valid_o(ring_reserve_valid),
      .ring_reserve_lane_o (ring_reserve_lane),
      .ring_reserve_tiles_o(ring_reserve_tiles),
      .abandon_valid_o     (abandon_valid),
      .abandon_job_o       (abandon_job),
      .lane_abandon_valid_o(lane_abandon_valid),
      .lane_abandon_job_o  (lane_abandon_job),
      .jobs_held_i         (jobs_held_i),
      .job_info_o          (job_info),
      .head_o              (head),
      .tail_o              (tail),
      .commit_i            (commit_i),
      .stream_done_i       (stream_done),
      .retire_valid_o      (retire_valid),
      .retire_job_o        (retire_job),
      .bank_state_i        (bank_state),
      .slice_params_i      (slice_params),
      .active_bank_o       (active_bank),
      .swap_o              (swap),
      .bank_busy_o         (bank_busy),
      .cancel_done_o       (cancel_done),
      .cancel_drop_o       (cancel_drop),
      .job_error_o         (job_error)
  );

  dtq_jobq_check u_check (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .desc_valid_i        (desc_valid_i),
      .desc_ready_o        (desc_ready),
      .desc_i              (desc),
      .cancel_valid_i      (cancel_valid_i),
      .cancel_ready_o      (cancel_ready),
      .cancel_done_o       (cancel_done),
      .cancel_drop_o       (cancel_drop),
      .qp_req_valid_o      (qp_req_valid),
      .qp_req_job_o        (qp_req_job),
      .qp_early_valid_i    (qp_early_valid_i),
      .qp_early_job_i      (qp_early_job_i),
      .qp_resp_valid_i     (qp_resp_valid_i),
      .qp_resp_job_i       (qp_resp_job_i),
      .blk_job_valid_o     (blk_job_valid),
      .blk_job_o           (blk_job),
      .blk_start_valid_i   (blk_start_valid_i),
      .blk_start_job_i     (blk_start_job_i),
      .blk_done_valid_i    (blk_done_valid_i),
      .blk_done_job_i      (blk_done_job_i),
      .disp_valid_o        (disp_valid),
      .disp_ready_i        (disp_ready_i),
      .disp_o              (disp),
      .ring_free_i         (ring_free),
      .abandon_valid_o     (abandon_valid),
      .abandon_job_o       (abandon_job),
      .lane_abandon_valid_o(lane_abandon_valid),
      .lane_abandon_job_o  (lane_abandon_job),
      .jobs_held_i         (jobs_held_i),
      .job_info_o          (job_info),
      .head_o              (head),
      .tail_o              (tail),
      .stream_done_i       (stream_done),
      .retire_valid_o      (retire_valid),
      .retire_job_o        (retire_job)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Reset is asserted in the first cycle and is free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Neighbour model
  // ===========================================================================
  // Requests without an early answer, early answers without a full answer,
  // announced blocks not yet reported (the
  // first st_count_q of them matched), page credits owed by the coefficient
  // buffer, and lane slots holding ready
  logic [     NumJobs-1:0] req_open_q;
  logic [     NumJobs-1:0] full_open_q;
  logic [      JobIdW-1:0] ann_fifo_q    [NumJobs];
  logic [     NumJobs-1:0] ann_keep_q;
  logic [        JobIdW:0] ann_count_q;
  logic [        JobIdW:0] st_count_q;
  logic [  PageCountW-1:0] owed_q;
  logic [NumLaneSlots-1:0] ready_q;
  logic [NumLaneSlots-1:0] offer_q;
  logic [     NumJobs-1:0] commit_seen_q;
  logic [             2:0] blk_pages;
  logic [        CgIdxW:0] blk_tiles;

  assign blk_tiles = (CgIdxW + 1)'(blk_job.cgs_w) * (CgIdxW + 1)'(blk_job.cgs_h);
  assign blk_pages = 3'((blk_tiles + (CgIdxW + 1)'(15)) >> 4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_open_q    <= '0;
      full_open_q   <= '0;
      ann_keep_q    <= '0;
      ann_count_q   <= '0;
      st_count_q    <= '0;
      owed_q        <= '0;
      ready_q       <= '0;
      offer_q       <= '0;
      commit_seen_q <= '0;
      for (int unsigned k = 0; k < NumJobs; k++) begin
        ann_fifo_q[k] <= '0;
      end
    end else begin
      for (int unsigned j = 0; j < NumJobs; j++) begin
        if (qp_req_valid && (qp_req_job == JobIdW'(j))) begin
          req_open_q[j] <= 1'b1;
        end else if (qp_early_valid_i && (qp_early_job_i == JobIdW'(j))) begin
          req_open_q[j]  <= 1'b0;
          full_open_q[j] <= 1'b1;
        end
        if (qp_resp_valid_i && (qp_resp_job_i == JobIdW'(j))) begin
          full_open_q[j] <= 1'b0;
        end
      end

      // Announcement queue of the writer
      if (blk_done_valid_i) begin
        for (int unsigned k = 0; k + 1 < NumJobs; k++) begin
          ann_fifo_q[k] <= ann_fifo_q[k+1];
        end
      end
      if (blk_job_valid) begin
        ann_fifo_q[ann_count_q-(JobIdW+1)'(blk_done_valid_i)] <= blk_job.job;
      end
      ann_count_q <= ann_count_q + (JobIdW + 1)'(blk_job_valid) - (JobIdW + 1)'(blk_done_valid_i);
      st_count_q <= st_count_q + (JobIdW + 1)'(blk_start_valid_i) - (JobIdW + 1)'(blk_done_valid_i);
      if (blk_job_valid) begin
        ann_keep_q[blk_job.job] <= !blk_job.drop;
      end
      if (cancel_free_valid) begin
        ann_keep_q[cancel_free_job] <= 1'b0;
      end

      owed_q <= owed_q + ((blk_job_valid && !blk_job.drop) ? PageCountW'(blk_pages) : '0)
              - (pages_freed_valid_i ? pages_freed_count_i : '0);
      ready_q <= disp_ready_i;
      offer_q <= disp_valid;
      for (int unsigned j = 0; j < NumJobs; j++) begin
        if (retire_valid && (retire_job == JobIdW'(j))) begin
          commit_seen_q[j] <= 1'b0;
        end else if (commit_i[j]) begin
          commit_seen_q[j] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================
  // QP unit: one early answer per request and one full answer per early
  // answer, in a later cycle, each in any order and after any delay
  QpEarlyRequested :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !qp_early_valid_i || req_open_q[qp_early_job_i]);
  QpFullAfterEarly :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !qp_resp_valid_i || full_open_q[qp_resp_job_i]);

  // Coefficient writer (doc/if_jobs.rst, Block Announcement and Parameters;
  // doc/if_coef.rst, Block Matching and Block Outcomes): blocks matched in
  // announcement order, once each, in a cycle after the announcement; blocks
  // reported in the same order, each in a cycle after its match; a length
  // error only for a job whose block was kept
  BlkStartOldest :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !blk_start_valid_i || ((st_count_q < ann_count_q) && (blk_start_job_i == ann_fifo_q[st_count_q])));
  BlkDoneOldest :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !blk_done_valid_i || ((ann_count_q != '0) && (blk_done_job_i == ann_fifo_q[0])));
  BlkDoneStarted :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !blk_done_valid_i || (st_count_q != '0));
  BlkLenErrKept :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !blk_done_valid_i || !blk_done_len_err_i || ann_keep_q[blk_done_job_i]);

  // Coefficient buffer: never returns more credits than it owes
  PagesOwed :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !pages_freed_valid_i || ((pages_freed_count_i != '0) && (pages_freed_count_i <= owed_q)));

  // Lane slots: ready held until a job is received
  ReadyHeld :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      ((ready_q & ~(offer_q & ready_q)) & ~disp_ready_i) == '0);

  // Output unit: bits only for jobs in the ring, an OK job finishes a stream
  // only once it has been dispatched, and the metric stream finishes a job only
  // from the cycle of its commit, because every job sends a metric beat
  for (genvar j = 0; j < NumJobs; j++) begin : g_job_assume
    CommitInRing :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !commit_i[j] || job_info[j].valid);
    DoneAfterDispatch :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !(stream_done_i[0][j] || stream_done_i[1][j] || stream_done_i[2][j])
        || (job_info[j].valid && (job_info[j].dispatched || (job_info[j].status != 4'(StatusOk)))));
    MetricDoneCommitted :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !stream_done_i[2][j] || commit_seen_q[j] || commit_i[j]);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // The cover run shows that the proof's assumptions leave these cases open
  logic [3:0] retired_q;
  logic       fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
      fire_q    <= 1'b0;
    end else begin
      retired_q <= retired_q + 4'(retire_valid && (retired_q != 4'hf));
      fire_q    <= |(disp_valid & disp_ready_i);
    end
  end

  CoverRetireDispatched :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid && u_check.dispatched_q[retire_job] && (retired_q == '0));
  CoverRingWrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (|(disp_valid & disp_ready_i)) && (32'(retired_q) >= NumJobs));
  CoverDispBackToBack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (|(disp_valid & disp_ready_i)) && fire_q);
  CoverDispBeforeDone :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (|(disp_valid & disp_ready_i)) && !u_check.consumed_q[disp.job]);
  CoverAbandonDispatched :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      abandon_valid && u_check.dispatched_q[abandon_job]);
  CoverRetireCancelled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid && (job_info[retire_job].status == 4'(StatusCancelled)));
  CoverRetireLenError :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid && (job_info[retire_job].status == 4'(StatusLenError)));
  CoverJointRetired :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid && (job_info[retire_job].joint != JointNone));
  CoverStartBeforeFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      blk_start_valid_i && full_open_q[blk_start_job_i]);
  CoverRingFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_info[0].valid && job_info[NumJobs-1].valid && (head != '0) && (head != JobIdW'(NumJobs - 1)));

endmodule
