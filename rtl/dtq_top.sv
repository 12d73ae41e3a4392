// =============================================================================
// dtq_top.sv : Dunbar-TQ quantization engine top level
// =============================================================================

`include "dtq_assert.svh"

module dtq_top
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Descriptors from mode decision
    input  logic      desc_valid_i,
    output logic      desc_ready_o,
    input  dtq_desc_t desc_i,

    // Cancels
    input  logic            cancel_valid_i,
    output logic            cancel_ready_o,
    input  logic [TagW-1:0] cancel_tag_i,

    // Coefficients from the forward transform
    input  logic             coef_tvalid_i,
    output logic             coef_tready_o,
    input  logic [AxisW-1:0] coef_tdata_i,
    input  logic [ TagW-1:0] coef_tid_i,
    input  logic             coef_tlast_i,
    input  logic             coef_tuser_i,

    // Levels to the residual coder
    output logic             lvl_tvalid_o,
    input  logic             lvl_tready_i,
    output logic [AxisW-1:0] lvl_tdata_o,
    output logic [ TagW-1:0] lvl_tid_o,
    output logic             lvl_tlast_o,

    // Reconstruction to the inverse transform
    output logic             rec_tvalid_o,
    input  logic             rec_tready_i,
    output logic [AxisW-1:0] rec_tdata_o,
    output logic [ TagW-1:0] rec_tid_o,
    output logic             rec_tlast_o,

    // Metrics to mode decision
    output logic             met_tvalid_o,
    input  logic             met_tready_i,
    output logic [AxisW-1:0] met_tdata_o,
    output logic [ TagW-1:0] met_tid_o,
    output logic             met_tlast_o,

    // APB4 register port
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // AXI4 read master for table images
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,

    // Interrupt
    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Reset and port opening
  // ---------------------------------------------------------------------------
  logic rst_n;
  logic ports_open_q;

  dtq_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Ports stay closed in the first cycle after the internal reset lifts
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic                                 jq_desc_ready;
  logic                                 jq_cancel_ready;
  logic                                 cb_coef_tready;
  logic                                 regs_pready;
  logic                                 ld_rready;

  logic                                 qp_req_valid;
  logic              [      JobIdW-1:0] qp_req_job;
  dtq_desc_t                            qp_req_desc;
  logic                                 qp_req_bank;
  logic                                 qp_early_valid;
  logic              [      JobIdW-1:0] qp_early_job;
  dtq_qp_early_t                        qp_early;
  logic                                 qp_resp_valid;
  logic              [      JobIdW-1:0] qp_resp_job;
  dtq_job_t                             qp_resp;

  logic                                 blk_job_valid;
  dtq_blk_job_t                         blk_job;
  logic                                 blk_start_valid;
  logic              [      JobIdW-1:0] blk_start_job;
  logic                                 blk_rep_valid;
  logic                                 disp_reported;
  logic                                 blk_done_valid;
  logic              [      JobIdW-1:0] blk_done_job;
  logic                                 blk_done_len_err;
  dtq_blk_info_t                        blk_done_info;
  dtq_blk_joint_t                       blk_done_joint;
  logic                                 pages_freed_valid;
  logic              [  PageCountW-1:0] pages_freed_count;
  logic                                 cancel_free_valid;
  logic              [      JobIdW-1:0] cancel_free_job;

  logic              [NumLaneSlots-1:0] disp_valid;
  logic              [NumLaneSlots-1:0] disp_ready;
  dtq_dispatch_t                        disp;

  logic              [  RingCountW-1:0] ring_free          [     NumLanes];
  logic              [   RingAddrW-1:0] ring_base          [     NumLanes];
  logic                                 ring_reserve_valid;
  logic              [       LaneW-1:0] ring_reserve_lane;
  logic              [  RingCountW-1:0] ring_reserve_tiles;

  logic                                 abandon_valid;
  logic              [      JobIdW-1:0] abandon_job;
  logic                                 lane_abandon_valid [     NumLanes];
  logic              [      JobIdW-1:0] lane_abandon_job   [     NumLanes];
  logic              [     NumJobs-1:0] lane_jobs_held     [     NumLanes];
  logic              [     NumJobs-1:0] out_jobs_held;
  logic              [     NumJobs-1:0] jobs_held;

  dtq_job_out_t                         job_info           [      NumJobs];
  logic              [      JobIdW-1:0] ring_head;
  logic              [      JobIdW-1:0] ring_tail;
  logic              [     NumJobs-1:0] commit;
  logic              [     NumJobs-1:0] stream_done        [NumOutStreams];
  logic                                 retire_valid;
  logic              [      JobIdW-1:0] retire_job;

  dtq_bank_state_t                      bank_state         [     NumBanks];
  dtq_slice_params_t                    slice_params       [     NumBanks];
  logic                                 active_bank;
  logic                                 bank_swap;
  logic              [    NumBanks-1:0] bank_busy;

  logic                                 load_cmd_valid;
  dtq_load_cmd_t                        load_cmd;
  logic                                 load_busy;
  logic                                 load_waiting;
  logic                                 load_refused;
  logic                                 load_finish;
  dtq_load_result_e                     load_result;
  logic                                 tbl_wr_valid;
  dtq_tbl_wr_t                          tbl_wr;
  logic                                 rate_wr_valid;
  dtq_rate_wr_t                         rate_wr;
  logic              [             8:0] dz_intra;
  logic              [             8:0] dz_inter;

  logic                                 cqp_rd_en;
  logic                                 cqp_rd_bank;
  logic                                 cqp_rd_comp;
  logic              [             6:0] cqp_rd_idx;
  logic signed       [             6:0] cqp_rd_data;
  logic signed       [             6:0] cqp_rd_joint_data;
  logic                                 lam_rd_en;
  logic                                 lam_rd_bank;
  logic              [             6:0] lam_rd_idx;
  logic              [            63:0] lam_rd_data;
  logic                                 sl_rd_en;
  logic                                 sl_rd_bank;
  logic              [             4:0] sl_rd_id;
  dtq_scaling_list_t                    sl_rd_list;
  dtq_scaling_list_t                    disp_list;
  logic              [     WeightW-1:0] sl_min             [     NumBanks] [NumScalingLists];

  logic              [    NumLanes-1:0] rd_req_valid;
  logic              [    NumLanes-1:0] rd_req_ready;
  dtq_rd_req_t       [    NumLanes-1:0] rd_req;
  logic              [NumLaneSlots-1:0] tile_valid;
  logic              [NumLaneSlots-1:0] tile_ready;
  dtq_tile_t         [NumLaneSlots-1:0] tile;

  logic              [    NumLanes-1:0] res_valid;
  logic              [    NumLanes-1:0] res_ready;
  dtq_result_tile_t                     res                [     NumLanes];
  logic              [    NumLanes-1:0] done_valid;
  logic              [    NumLanes-1:0] done_ready;
  dtq_blk_done_t                        done               [     NumLanes];

  logic                                 cancel_done;
  logic                                 cancel_drop;
  logic              [      StageW-1:0] slot_left          [ NumLaneSlots];
  logic                                 tid_mismatch;
  logic                                 len_error;

  // ---------------------------------------------------------------------------
  // Job queue and dispatcher
  // ---------------------------------------------------------------------------
  // Positions each lane slot has still to issue
  logic              [      StageW-1:0] lane_slot_left     [     NumLanes] [       NumSlots];

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int s = 0; s < NumSlots; s++) begin
        slot_left[lane*NumSlots+s] = lane_slot_left[lane][s];
      end
    end
  end

  // Jobs that took an error status in the cycle before
  logic [JobErrorCountW-1:0] job_error;

  dtq_job_queue u_job_queue (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .desc_valid_i        (desc_valid_i && ports_open_q),
      .desc_ready_o        (jq_desc_ready),
      .desc_i              (desc_i),
      .cancel_valid_i      (cancel_valid_i && ports_open_q),
      .cancel_ready_o      (jq_cancel_ready),
      .cancel_tag_i        (cancel_tag_i),
      .qp_req_valid_o      (qp_req_valid),
      .qp_req_job_o        (qp_req_job),
      .qp_req_desc_o       (qp_req_desc),
      .qp_req_bank_o       (qp_req_bank),
      .qp_early_valid_i    (qp_early_valid),
      .qp_early_job_i      (qp_early_job),
      .qp_early_i          (qp_early),
      .qp_resp_valid_i     (qp_resp_valid),
      .qp_resp_job_i       (qp_resp_job),
      .qp_resp_i           (qp_resp),
      .blk_job_valid_o     (blk_job_valid),
      .blk_job_o           (blk_job),
      .blk_start_valid_i   (blk_start_valid),
      .blk_start_job_i     (blk_start_job),
      .blk_done_valid_i    (blk_done_valid),
      .blk_done_job_i      (blk_done_job),
      .blk_done_len_err_i  (blk_done_len_err),
      .blk_done_info_i     (blk_done_info),
      .pages_freed_valid_i (pages_freed_valid),
      .pages_freed_count_i (pages_freed_count),
      .cancel_free_valid_o (cancel_free_valid),
      .cancel_free_job_o   (cancel_free_job),
      .disp_valid_o        (disp_valid),
      .disp_ready_i        (disp_ready),
      .slot_left_i         (slot_left),
      .disp_o              (disp),
      .disp_reported_o     (disp_reported),
      .disp_list_o         (disp_list),
      .sl_rd_en_o          (sl_rd_en),
      .sl_rd_bank_o        (sl_rd_bank),
      .sl_rd_id_o          (sl_rd_id),
      .sl_rd_list_i        (sl_rd_list),
      .ring_free_i         (ring_free),
      .ring_base_i         (ring_base),
      .ring_reserve_valid_o(ring_reserve_valid),
      .ring_reserve_lane_o (ring_reserve_lane),
      .ring_reserve_tiles_o(ring_reserve_tiles),
      .abandon_valid_o     (abandon_valid),
      .abandon_job_o       (abandon_job),
      .lane_abandon_valid_o(lane_abandon_valid),
      .lane_abandon_job_o  (lane_abandon_job),
      .jobs_held_i         (jobs_held),
      .job_info_o          (job_info),
      .head_o              (ring_head),
      .tail_o              (ring_tail),
      .commit_i            (commit),
      .stream_done_i       (stream_done),
      .retire_valid_o      (retire_valid),
      .retire_job_o        (retire_job),
      .bank_state_i        (bank_state),
      .slice_params_i      (slice_params),
      .active_bank_o       (active_bank),
      .swap_o              (bank_swap),
      .bank_busy_o         (bank_busy),
      .cancel_done_o       (cancel_done),
      .cancel_drop_o       (cancel_drop),
      .job_error_o         (job_error)
  );

  assign desc_ready_o   = jq_desc_ready && ports_open_q;
  assign cancel_ready_o = jq_cancel_ready && ports_open_q;

  // ---------------------------------------------------------------------------
  // QP and scaling unit
  // ---------------------------------------------------------------------------
  dtq_qp_scale u_qp_scale (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .req_valid_i        (qp_req_valid),
      .req_job_i          (qp_req_job),
      .req_desc_i         (qp_req_desc),
      .req_bank_i         (qp_req_bank),
      .early_valid_o      (qp_early_valid),
      .early_job_o        (qp_early_job),
      .early_o            (qp_early),
      .resp_valid_o       (qp_resp_valid),
      .resp_job_o         (qp_resp_job),
      .resp_o             (qp_resp),
      .dz_intra_i         (dz_intra),
      .dz_inter_i         (dz_inter),
      .slice_params_i     (slice_params),
      .cqp_rd_en_o        (cqp_rd_en),
      .cqp_rd_bank_o      (cqp_rd_bank),
      .cqp_rd_comp_o      (cqp_rd_comp),
      .cqp_rd_idx_o       (cqp_rd_idx),
      .cqp_rd_data_i      (cqp_rd_data),
      .cqp_rd_joint_data_i(cqp_rd_joint_data),
      .lam_rd_en_o        (lam_rd_en),
      .lam_rd_bank_o      (lam_rd_bank),
      .lam_rd_idx_o       (lam_rd_idx),
      .lam_rd_data_i      (lam_rd_data),
      .sl_min_i           (sl_min)
  );

  // ---------------------------------------------------------------------------
  // Coefficient buffer and scan
  // ---------------------------------------------------------------------------
  // Lanes see every block report except a length error, whose job is
  // abandoned by the job queue instead
  assign blk_rep_valid = blk_done_valid && !blk_done_len_err;

  dtq_coef_buf u_coef_buf (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .coef_tvalid_i      (coef_tvalid_i && ports_open_q),
      .coef_tready_o      (cb_coef_tready),
      .coef_tdata_i       (coef_tdata_i),
      .coef_tid_i         (coef_tid_i),
      .coef_tlast_i       (coef_tlast_i),
      .coef_tuser_i       (coef_tuser_i),
      .blk_job_valid_i    (blk_job_valid),
      .blk_job_i          (blk_job),
      .blk_start_valid_o  (blk_start_valid),
      .blk_start_job_o    (blk_start_job),
      .blk_done_valid_o   (blk_done_valid),
      .blk_done_job_o     (blk_done_job),
      .blk_done_len_err_o (blk_done_len_err),
      .blk_done_info_o    (blk_done_info),
      .blk_done_joint_o   (blk_done_joint),
      .pages_freed_valid_o(pages_freed_valid),
      .pages_freed_count_o(pages_freed_count),
      .cancel_free_valid_i(cancel_free_valid),
      .cancel_free_job_i  (cancel_free_job),
      .rd_req_valid_i     (rd_req_valid),
      .rd_req_ready_o     (rd_req_ready),
      .rd_req_i           (rd_req),
      .tile_valid_o       (tile_valid),
      .tile_ready_i       (tile_ready),
      .tile_o             (tile),
      .tid_mismatch_o     (tid_mismatch),
      .len_error_o        (len_error)
  );

  assign coef_tready_o = cb_coef_tready && ports_open_q;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    dtq_lane #(
        .LaneId(lane)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .disp_valid_i   (disp_valid[lane*NumSlots+:NumSlots]),
        .disp_ready_o   (disp_ready[lane*NumSlots+:NumSlots]),
        .disp_i         (disp),
        .disp_reported_i(disp_reported),
        .disp_list_i    (disp_list),
        .rep_valid_i    (blk_rep_valid),
        .rep_job_i      (blk_done_job),
        .rep_info_i     (blk_done_info),
        .slot_left_o    (lane_slot_left[lane]),
        .rd_req_valid_o (rd_req_valid[lane]),
        .rd_req_ready_i (rd_req_ready[lane]),
        .rd_req_o       (rd_req[lane]),
        .tile_valid_i   (tile_valid[lane*NumSlots+:NumSlots]),
        .tile_ready_o   (tile_ready[lane*NumSlots+:NumSlots]),
        .tile_i         (tile[lane*NumSlots+:NumSlots]),
        .rate_wr_valid_i(rate_wr_valid),
        .rate_wr_i      (rate_wr),
        .abandon_valid_i(lane_abandon_valid[lane]),
        .abandon_job_i  (lane_abandon_job[lane]),
        .jobs_held_o    (lane_jobs_held[lane]),
        .res_valid_o    (res_valid[lane]),
        .res_ready_i    (res_ready[lane]),
        .res_o          (res[lane]),
        .done_valid_o   (done_valid[lane]),
        .done_ready_i   (done_ready[lane]),
        .done_o         (done[lane])
    );
  end

  always_comb begin
    jobs_held = out_jobs_held;
    for (int lane = 0; lane < NumLanes; lane++) begin
      jobs_held |= lane_jobs_held[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder and output
  // ---------------------------------------------------------------------------
  dtq_output u_output (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .res_valid_i         (res_valid),
      .res_ready_o         (res_ready),
      .res_i               (res),
      .done_valid_i        (done_valid),
      .done_ready_o        (done_ready),
      .done_i              (done),
      .disp_valid_i        (|(disp_valid & disp_ready)),
      .disp_job_i          (disp.job),
      .disp_hdr_i          (disp.params.hdr),
      .blk_joint_valid_i   (blk_done_valid && !blk_done_len_err),
      .blk_joint_job_i     (blk_done_job),
      .blk_joint_i         (blk_done_joint),
      .rate_wr_valid_i     (rate_wr_valid),
      .rate_wr_i           (rate_wr),
      .ring_free_o         (ring_free),
      .ring_base_o         (ring_base),
      .ring_reserve_valid_i(ring_reserve_valid),
      .ring_reserve_lane_i (ring_reserve_lane),
      .ring_reserve_tiles_i(ring_reserve_tiles),
      .job_info_i          (job_info),
      .head_i              (ring_head),
      .tail_i              (ring_tail),
      .commit_o            (commit),
      .stream_done_o       (stream_done),
      .retire_valid_i      (retire_valid),
      .retire_job_i        (retire_job),
      .abandon_valid_i     (abandon_valid),
      .abandon_job_i       (abandon_job),
      .jobs_held_o         (out_jobs_held),
      .lvl_tvalid_o        (lvl_tvalid_o),
      .lvl_tready_i        (lvl_tready_i),
      .lvl_tdata_o         (lvl_tdata_o),
      .lvl_tid_o           (lvl_tid_o),
      .lvl_tlast_o         (lvl_tlast_o),
      .rec_tvalid_o        (rec_tvalid_o),
      .rec_tready_i        (rec_tready_i),
      .rec_tdata_o         (rec_tdata_o),
      .rec_tid_o           (rec_tid_o),
      .rec_tlast_o         (rec_tlast_o),
      .met_tvalid_o        (met_tvalid_o),
      .met_tready_i        (met_tready_i),
      .met_tdata_o         (met_tdata_o),
      .met_tid_o           (met_tid_o),
      .met_tlast_o         (met_tlast_o)
  );

  // ---------------------------------------------------------------------------
  // Table loader, banks and registers
  // ---------------------------------------------------------------------------
  dtq_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (regs_pready),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .load_cmd_valid_o(load_cmd_valid),
      .load_cmd_o      (load_cmd),
      .load_busy_i     (load_busy),
      .load_waiting_i  (load_waiting),
      .load_refused_i  (load_refused),
      .load_finish_i   (load_finish),
      .load_result_i   (load_result),
      .bank_state_i    (bank_state),
      .active_bank_i   (active_bank),
      .swap_i          (bank_swap),
      .dz_intra_o      (dz_intra),
      .dz_inter_o      (dz_inter),
      .job_done_i      (met_tvalid_o && met_tready_i),
      .job_error_i     (job_error),
      .cancel_done_i   (cancel_done),
      .cancel_drop_i   (cancel_drop),
      .tid_mismatch_i  (tid_mismatch),
      .len_error_i     (len_error),
      .irq_o           (irq_o)
  );

  assign pready_o = regs_pready && ports_open_q;

  dtq_table_loader u_table_loader (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .load_cmd_valid_i(load_cmd_valid),
      .load_cmd_i      (load_cmd),
      .load_busy_o     (load_busy),
      .load_waiting_o  (load_waiting),
      .load_refused_o  (load_refused),
      .load_finish_o   (load_finish),
      .load_result_o   (load_result),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_rvalid_i  (m_axi_rvalid_i && ports_open_q),
      .m_axi_rready_o  (ld_rready),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .bank_state_o    (bank_state),
      .active_bank_i   (active_bank),
      .swap_i          (bank_swap),
      .bank_busy_i     (bank_busy),
      .tbl_wr_valid_o  (tbl_wr_valid),
      .tbl_wr_o        (tbl_wr),
      .rate_wr_valid_o (rate_wr_valid),
      .rate_wr_o       (rate_wr)
  );

  assign m_axi_rready_o = ld_rready && ports_open_q;

  dtq_table_store u_table_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tbl_wr_valid_i     (tbl_wr_valid),
      .tbl_wr_i           (tbl_wr),
      .cqp_rd_en_i        (cqp_rd_en),
      .cqp_rd_bank_i      (cqp_rd_bank),
      .cqp_rd_comp_i      (cqp_rd_comp),
      .cqp_rd_idx_i       (cqp_rd_idx),
      .cqp_rd_data_o      (cqp_rd_data),
      .cqp_rd_joint_data_o(cqp_rd_joint_data),
      .lam_rd_en_i        (lam_rd_en),
      .lam_rd_bank_i      (lam_rd_bank),
      .lam_rd_idx_i       (lam_rd_idx),
      .lam_rd_data_o      (lam_rd_data),
      .sl_rd_en_i         (sl_rd_en),
      .sl_rd_bank_i       (sl_rd_bank),
      .sl_rd_id_i         (sl_rd_id),
      .sl_rd_list_o       (sl_rd_list),
      .sl_min_o           (sl_min),
      .slice_params_o     (slice_params)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_CLK(
      ClosedInReset, clk_i, 1'b1,
      !ports_open_q |-> !(desc_ready_o || cancel_ready_o || coef_tready_o || pready_o || m_axi_rready_o))
  `DTQ_ASSERT_CLK(NoOutputInReset, clk_i, 1'b1,
                  !rst_n |-> !(lvl_tvalid_o || rec_tvalid_o || met_tvalid_o || m_axi_arvalid_o))
  `DTQ_ASSERT_KNOWN(ReadyKnown, {desc_ready_o, cancel_ready_o, coef_tready_o, pready_o})
  `DTQ_ASSERT_KNOWN(ValidKnown, {lvl_tvalid_o, rec_tvalid_o, met_tvalid_o, m_axi_arvalid_o, irq_o})

endmodule
