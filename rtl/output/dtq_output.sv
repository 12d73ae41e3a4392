// =============================================================================
// dtq_output.sv : result rings, rate accounting and output streams
// =============================================================================

`include "dtq_assert.svh"

module dtq_output
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Result tiles and block summaries from the lanes
    input  logic             [NumLanes-1:0] res_valid_i,
    output logic             [NumLanes-1:0] res_ready_o,
    input  dtq_result_tile_t                res_i       [NumLanes],
    input  logic             [NumLanes-1:0] done_valid_i,
    output logic             [NumLanes-1:0] done_ready_o,
    input  dtq_blk_done_t                   done_i      [NumLanes],

    // Dispatched jobs, for the accountants' row choice
    input logic                      disp_valid_i,
    input logic         [JobIdW-1:0] disp_job_i,
    input dtq_job_hdr_t              disp_hdr_i,

    // Joint block totals with the coefficient buffer's block report
    input logic                        blk_joint_valid_i,
    input logic           [JobIdW-1:0] blk_joint_job_i,
    input dtq_blk_joint_t              blk_joint_i,

    // Rate rows for the accountants
    input logic         rate_wr_valid_i,
    input dtq_rate_wr_t rate_wr_i,

    // Ring reservation
    output logic [RingCountW-1:0] ring_free_o         [NumLanes],
    output logic [ RingAddrW-1:0] ring_base_o         [NumLanes],
    input  logic                  ring_reserve_valid_i,
    input  logic [     LaneW-1:0] ring_reserve_lane_i,
    input  logic [RingCountW-1:0] ring_reserve_tiles_i,

    // Job ring view and progress
    input  dtq_job_out_t               job_info_i     [      NumJobs],
    input  logic         [ JobIdW-1:0] head_i,
    input  logic         [ JobIdW-1:0] tail_i,
    output logic         [NumJobs-1:0] commit_o,
    output logic         [NumJobs-1:0] stream_done_o  [NumOutStreams],
    input  logic                       retire_valid_i,
    input  logic         [ JobIdW-1:0] retire_job_i,
    input  logic                       abandon_valid_i,
    input  logic         [ JobIdW-1:0] abandon_job_i,
    output logic         [NumJobs-1:0] jobs_held_o,

    // Level stream
    output logic             lvl_tvalid_o,
    input  logic             lvl_tready_i,
    output logic [AxisW-1:0] lvl_tdata_o,
    output logic [ TagW-1:0] lvl_tid_o,
    output logic             lvl_tlast_o,

    // Reconstruction stream
    output logic             rec_tvalid_o,
    input  logic             rec_tready_i,
    output logic [AxisW-1:0] rec_tdata_o,
    output logic [ TagW-1:0] rec_tid_o,
    output logic             rec_tlast_o,

    // Metric stream
    output logic             met_tvalid_o,
    input  logic             met_tready_i,
    output logic [AxisW-1:0] met_tdata_o,
    output logic [ TagW-1:0] met_tid_o,
    output logic             met_tlast_o
);

  // ===========================================================================
  // Abandoned jobs and retirement
  // ===========================================================================
  logic [     NumJobs-1:0] abandoned_q;
  logic [     NumJobs-1:0] abandon_set;
  logic [     NumJobs-1:0] retire_clr;
  logic                    release_valid_q;
  logic [       LaneW-1:0] release_lane_q;
  logic [   RingAddrW-1:0] release_base_q;
  logic [RegionTilesW-1:0] release_tiles_q;

  always_comb begin
    abandon_set = '0;
    retire_clr  = '0;
    if (abandon_valid_i) begin
      abandon_set[abandon_job_i] = 1'b1;
    end
    if (retire_valid_i) begin
      retire_clr[retire_job_i] = 1'b1;
    end
  end

  // Ring space returns one cycle after the retire pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandoned_q     <= '0;
      release_valid_q <= 1'b0;
      release_lane_q  <= '0;
      release_base_q  <= '0;
      release_tiles_q <= '0;
    end else begin
      abandoned_q     <= (abandoned_q & ~retire_clr) | abandon_set;
      release_valid_q <= retire_valid_i && job_info_i[retire_job_i].dispatched;
      if (retire_valid_i) begin
        release_lane_q <= job_info_i[retire_job_i].lane;
        release_base_q <= job_info_i[retire_job_i].ring_base;
        release_tiles_q <= RegionTilesW'(job_info_i[retire_job_i].cgs_w) *
            RegionTilesW'(job_info_i[retire_job_i].cgs_h);
      end
    end
  end

  // ===========================================================================
  // Job headers, written at dispatch
  // ===========================================================================
  dtq_job_hdr_t job_hdr_q[NumJobs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned j = 0; j < NumJobs; j++) begin
        job_hdr_q[j] <= '0;
      end
    end else if (disp_valid_i) begin
      job_hdr_q[disp_job_i] <= disp_hdr_i;
    end
  end

  // ===========================================================================
  // Lanes: rings and accountants
  // ===========================================================================
  logic             [RingTiles-1:0] written         [NumLanes];
  logic             [ NumLanes-1:0] lvl_req;
  logic             [RingAddrW-1:0] lvl_addr;
  logic             [    TileW-1:0] lvl_rdata       [NumLanes];
  logic             [ NumLanes-1:0] rec_req;
  logic             [RingAddrW-1:0] rec_addr;
  logic             [    TileW-1:0] rec_rdata       [NumLanes];
  logic             [ NumLanes-1:0] ring_ready;
  logic             [ NumLanes-1:0] acct_tile_ready;
  logic             [ NumLanes-1:0] acct_valid;
  logic             [ NumLanes-1:0] acct_ready;
  dtq_acct_result_t                 acct_result     [NumLanes];
  logic             [  NumJobs-1:0] acct_held       [NumLanes];

  // A tile goes to the ring and the accountant in the same transfer
  assign res_ready_o = ring_ready & acct_tile_ready;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    dtq_out_ring #(
        .LaneId(l)
    ) u_ring (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .res_valid_i    (res_valid_i[l] && acct_tile_ready[l]),
        .res_ready_o    (ring_ready[l]),
        .res_i          (res_i[l]),
        .job_info_i     (job_info_i),
        .reserve_valid_i(ring_reserve_valid_i && (32'(ring_reserve_lane_i) == l)),
        .reserve_tiles_i(RegionTilesW'(ring_reserve_tiles_i)),
        .release_valid_i(release_valid_q && (32'(release_lane_q) == l)),
        .release_base_i (release_base_q),
        .release_tiles_i(release_tiles_q),
        .free_o         (ring_free_o[l]),
        .base_o         (ring_base_o[l]),
        .written_o      (written[l]),
        .lvl_req_i      (lvl_req[l]),
        .lvl_addr_i     (lvl_addr),
        .lvl_rdata_o    (lvl_rdata[l]),
        .rec_req_i      (rec_req[l]),
        .rec_addr_i     (rec_addr),
        .rec_rdata_o    (rec_rdata[l])
    );

    // Each accountant takes the rate-row broadcast through its own register
    logic         rate_wr_valid_q;
    dtq_rate_wr_t rate_wr_q;

    dtq_pipe_reg #(
        .T(dtq_rate_wr_t)
    ) u_rate_wr_reg (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(rate_wr_valid_i),
        .data_i (rate_wr_i),
        .valid_o(rate_wr_valid_q),
        .data_o (rate_wr_q)
    );

    dtq_rate_acct u_acct (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .tile_valid_i   (res_valid_i[l] && ring_ready[l]),
        .tile_ready_o   (acct_tile_ready[l]),
        .tile_i         (res_i[l]),
        .done_valid_i   (done_valid_i[l]),
        .done_ready_o   (done_ready_o[l]),
        .done_i         (done_i[l]),
        .job_info_i     (job_info_i),
        .job_hdr_i      (job_hdr_q),
        .abandoned_i    (abandoned_q),
        .abandon_valid_i(abandon_valid_i),
        .abandon_job_i  (abandon_job_i),
        .rate_wr_valid_i(rate_wr_valid_q),
        .rate_wr_i      (rate_wr_q),
        .res_valid_o    (acct_valid[l]),
        .res_ready_i    (acct_ready[l]),
        .res_o          (acct_result[l]),
        .jobs_held_o    (acct_held[l])
    );
  end

  always_comb begin
    jobs_held_o = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      jobs_held_o = jobs_held_o | acct_held[l];
    end
  end

  // ===========================================================================
  // Streams
  // ===========================================================================
  logic [JobIdW-1:0] lvl_job;
  logic [JobIdW-1:0] rec_job;
  logic [JobIdW-1:0] met_job;

  dtq_out_tile_stream u_level_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_info_i     (job_info_i),
      .abandoned_i    (abandoned_q),
      .abandon_valid_i(abandon_valid_i),
      .abandon_job_i  (abandon_job_i),
      .retire_valid_i (retire_valid_i),
      .retire_job_i   (retire_job_i),
      .written_i      (written),
      .rd_req_o       (lvl_req),
      .rd_addr_o      (lvl_addr),
      .rd_data_i      (lvl_rdata),
      .tvalid_o       (lvl_tvalid_o),
      .tready_i       (lvl_tready_i),
      .tdata_o        (lvl_tdata_o),
      .tid_o          (lvl_tid_o),
      .tlast_o        (lvl_tlast_o),
      .present_job_o  (lvl_job),
      .done_o         (stream_done_o[StreamLevel])
  );

  dtq_out_tile_stream u_recon_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_info_i     (job_info_i),
      .abandoned_i    (abandoned_q),
      .abandon_valid_i(abandon_valid_i),
      .abandon_job_i  (abandon_job_i),
      .retire_valid_i (retire_valid_i),
      .retire_job_i   (retire_job_i),
      .written_i      (written),
      .rd_req_o       (rec_req),
      .rd_addr_o      (rec_addr),
      .rd_data_i      (rec_rdata),
      .tvalid_o       (rec_tvalid_o),
      .tready_i       (rec_tready_i),
      .tdata_o        (rec_tdata_o),
      .tid_o          (rec_tid_o),
      .tlast_o        (rec_tlast_o),
      .present_job_o  (rec_job),
      .done_o         (stream_done_o[StreamRecon])
  );

  dtq_out_metric u_metric (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_info_i       (job_info_i),
      .abandoned_i      (abandoned_q),
      .abandon_valid_i  (abandon_valid_i),
      .abandon_job_i    (abandon_job_i),
      .retire_valid_i   (retire_valid_i),
      .retire_job_i     (retire_job_i),
      .blk_joint_valid_i(blk_joint_valid_i),
      .blk_joint_job_i  (blk_joint_job_i),
      .blk_joint_i      (blk_joint_i),
      .acct_valid_i     (acct_valid),
      .acct_ready_o     (acct_ready),
      .acct_i           (acct_result),
      .tvalid_o         (met_tvalid_o),
      .tready_i         (met_tready_i),
      .tdata_o          (met_tdata_o),
      .tid_o            (met_tid_o),
      .tlast_o          (met_tlast_o),
      .present_job_o    (met_job),
      .done_o           (stream_done_o[StreamMetric])
  );

  // ===========================================================================
  // Commit
  // ===========================================================================
  // The first TVALID of a job commits it in the same cycle, so a cancel
  // evaluated against commit_o in that cycle loses.
  logic [NumJobs-1:0] commit_q;
  logic [NumJobs-1:0] commit_now;

  always_comb begin
    commit_now = '0;
    if (lvl_tvalid_o) begin
      commit_now[lvl_job] = 1'b1;
    end
    if (rec_tvalid_o) begin
      commit_now[rec_job] = 1'b1;
    end
    if (met_tvalid_o) begin
      commit_now[met_job] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
    end else begin
      commit_q <= (commit_q | commit_now) & ~retire_clr;
    end
  end

  assign commit_o = commit_q | commit_now;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [JobIdW-1:0] ring_span;

  assign ring_span = tail_i - head_i;

  // A cancelled job's own metric beat may commit it before the abandon arrives
  `DTQ_ASSERT(
      AbandonStatus,
      abandon_valid_i |-> ((job_info_i[abandon_job_i].status == StatusCancelled) || ((job_info_i[abandon_job_i].status == StatusLenError) && job_info_i[abandon_job_i].dispatched)))
  `DTQ_ASSERT(AbandonLiveJob, abandon_valid_i |-> job_info_i[abandon_job_i].valid)
  `DTQ_ASSERT(RetireAtHead, retire_valid_i |-> (retire_job_i == head_i))
  `DTQ_ASSERT(
      RetireAllDone,
      retire_valid_i |-> (stream_done_o[StreamLevel][retire_job_i] && stream_done_o[StreamRecon][retire_job_i] && stream_done_o[StreamMetric][retire_job_i]))
  `DTQ_ASSERT(RetireNotHeld, retire_valid_i |-> !jobs_held_o[retire_job_i])
  `DTQ_ASSERT(RetiredEntryCleared, retire_valid_i |=> !job_info_i[$past(retire_job_i)].valid)
  `DTQ_ASSERT(HeadEntryLive, (ring_span != '0) |-> job_info_i[head_i].valid)
  `DTQ_ASSERT(ReserveLaneInRange, ring_reserve_valid_i |-> (32'(ring_reserve_lane_i) < NumLanes))
  `DTQ_ASSERT(ReserveRegionSize,
              ring_reserve_valid_i |-> (32'(ring_reserve_tiles_i) <= MaxRegionCgs))
  `DTQ_ASSERT(
      OfferedJobLive,
      lvl_tvalid_o |-> (job_info_i[lvl_job].valid && (job_info_i[lvl_job].status == StatusOk)))
  `DTQ_ASSERT(
      OfferedReconLive,
      rec_tvalid_o |-> (job_info_i[rec_job].valid && (job_info_i[rec_job].status == StatusOk)))
  `DTQ_ASSERT(OfferedMetricLive, met_tvalid_o |-> job_info_i[met_job].valid)
  `DTQ_ASSERT_KNOWN(ValidsKnown, {lvl_tvalid_o, rec_tvalid_o, met_tvalid_o})
  `DTQ_COVER(CommitByMetricFirst, met_tvalid_o && !commit_q[met_job] && !lvl_tvalid_o)
  `DTQ_COVER(AbandonWithTilesQueued, abandon_valid_i && job_info_i[abandon_job_i].dispatched)
  `DTQ_COVER(AbandonLengthError,
             abandon_valid_i && (job_info_i[abandon_job_i].status == StatusLenError))
  `DTQ_ASSERT(DispatchOfLiveJob, disp_valid_i |-> job_info_i[disp_job_i].valid)

endmodule
