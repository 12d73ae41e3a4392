// =============================================================================
// dtq_lane.sv : one quantization lane with two slots
// =============================================================================

`include "dtq_assert.svh"

module dtq_lane
  import dtq_pkg::*;
#(
    parameter int unsigned LaneId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch to the two slots
    input  logic              [NumSlots-1:0] disp_valid_i,
    output logic              [NumSlots-1:0] disp_ready_o,
    input  dtq_dispatch_t                    disp_i,
    input  logic                             disp_reported_i,
    input  dtq_scaling_list_t                disp_list_i,
    input  logic                             rep_valid_i,
    input  logic              [  JobIdW-1:0] rep_job_i,
    input  dtq_blk_info_t                    rep_info_i,
    output logic              [  StageW-1:0] slot_left_o    [NumSlots],

    // CG reader
    output logic                       rd_req_valid_o,
    input  logic                       rd_req_ready_i,
    output dtq_rd_req_t                rd_req_o,
    input  logic        [NumSlots-1:0] tile_valid_i,
    output logic        [NumSlots-1:0] tile_ready_o,
    input  dtq_tile_t   [NumSlots-1:0] tile_i,

    // Rate-row broadcast
    input logic         rate_wr_valid_i,
    input dtq_rate_wr_t rate_wr_i,

    // Abandon broadcast and jobs still held
    input  logic               abandon_valid_i,
    input  logic [ JobIdW-1:0] abandon_job_i,
    output logic [NumJobs-1:0] jobs_held_o,

    // Result tiles and block summaries
    output logic             res_valid_o,
    input  logic             res_ready_i,
    output dtq_result_tile_t res_o,
    output logic             done_valid_o,
    input  logic             done_ready_i,
    output dtq_blk_done_t    done_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Cycles from a record into the candidate generator to the loop
  localparam int unsigned CandLatency = 10;
  localparam int unsigned RateLatency = 3;
  localparam int unsigned PipeLatency = CandLatency + RateLatency;
  localparam logic PipeParity = 1'(PipeLatency % 2);
  localparam int unsigned DrainCycles = PipeLatency + 8;
  localparam int unsigned NumEntries = NumSlots * 2;
  localparam int unsigned BackDepth = 8;
  localparam int unsigned BackPtrW = 3;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                                                                     out_of_reset_q;

  // Slot entries
  logic              [   NumSlots-1:0]                                      req_valid;
  dtq_rd_req_t       [   NumSlots-1:0]                                      req;
  logic              [   NumSlots-1:0]                                      req_take;
  logic              [   NumSlots-1:0]                                      turn;
  logic              [   NumSlots-1:0]                                      slot_issue;
  dtq_cand_in_t      [   NumSlots-1:0]                                      slot_rec;
  dtq_dispatch_t     [   NumSlots-1:0]                                      slot_setup;
  dtq_scaling_list_t [   NumSlots-1:0]                                      slot_list;
  logic              [   NumSlots-1:0]                                      slot_fin;
  logic              [   NumSlots-1:0][1:0]                                 entry_hit;
  logic              [   NumSlots-1:0][1:0]                                 entry_finish;
  logic              [   NumSlots-1:0][1:0]                                 entry_queued;
  logic              [   NumSlots-1:0][1:0]                                 entry_release;
  logic              [   NumSlots-1:0][1:0]                                 entry_abandon;
  dtq_tb_job_t       [   NumSlots-1:0][1:0]                                 entry_tb_job;
  dtq_blk_hdr_t      [   NumSlots-1:0][1:0]                                 entry_tb_hdr;
  logic              [   NumSlots-1:0][1:0]                                 entry_busy;
  logic              [   NumSlots-1:0][1:0][     JobIdW-1:0]                entry_job;
  logic              [   NumSlots-1:0][1:0]                                 alloc_req;
  logic              [   NumSlots-1:0][1:0][  BlkPagesW-1:0]                alloc_count;
  logic              [   NumSlots-1:0][1:0]                                 alloc_gnt;
  logic              [   NumSlots-1:0][1:0][MaxJobPages-1:0][SurvPageW-1:0] entry_pages;

  // A presented request keeps its slot until it is taken
  logic                                                                     req_hold_q;
  logic                                                                     req_hold_slot_q;
  logic                                                                     req_slot;
  logic                                                                     issue_slot;
  logic                                                                     issue;

  // Sub-unit handshakes
  logic                                                                     cg_in_ready;
  dtq_cand_in_t                                                             cg_in;
  dtq_dispatch_t                                                            cg_setup;
  dtq_scaling_list_t                                                        cg_list;
  logic                                                                     cg_out_valid;
  dtq_cand_rec_t                                                            cg_out;
  logic                                                                     pos_valid;
  dtq_pos_rec_t                                                             pos;
  logic                                                                     phase;
  logic              [   NumSlots-1:0]                                      tr_busy;
  logic                                                                     surv_valid;
  logic                                                                     surv_slot;
  logic                                                                     surv_parity;
  logic                                                                     surv_last;
  dtq_surv_rec_t                                                            surv_rec;
  logic                                                                     fin_valid;
  logic                                                                     fin_slot;
  logic                                                                     fin_parity;
  logic              [     JobIdW-1:0]                                      fin_job;
  logic                                                                     fin_coded;
  logic              [            1:0]                                      fin_state;
  logic                                                                     sv_rd_valid;
  logic              [  SurvPageW-1:0]                                      sv_rd_page;
  logic              [   SurvRowW-2:0]                                      sv_rd_pair;
  dtq_surv_rec_t     [TbBeatItems-1:0]                                      sv_rd_data;
  logic                                                                     sv_free_valid;
  logic              [  SurvPages-1:0]                                      sv_free_mask;
  logic              [  SurvPages-1:0]                                      sv_free_pages;
  logic                                                                     lane_idle;
  logic                                                                     tb_job_valid;
  logic                                                                     tb_job_ready;
  dtq_tb_job_t                                                              tb_job;
  dtq_blk_hdr_t                                                             tb_hdr;
  logic                                                                     beat_valid;
  logic                                                                     beat_ready;
  dtq_decided_beat_t                                                        beat;
  dtq_blk_hdr_t                                                             beat_hdr;
  logic              [    NumJobs-1:0]                                      tb_jobs_held;
  logic                                                                     gd_hdr_valid;
  logic                                                                     gd_hdr_ready;
  logic                                                                     gd_tile_valid;
  logic                                                                     gd_tile_ready;
  dtq_cg_tile_t                                                             gd_tile;
  logic              [    NumJobs-1:0]                                      dead_q;
  logic              [    NumJobs-1:0]                                      dead_set;
  logic              [    NumJobs-1:0]                                      dead_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q  <= 1'b0;
      req_hold_q      <= 1'b0;
      req_hold_slot_q <= 1'b0;
    end else begin
      out_of_reset_q  <= 1'b1;
      req_hold_q      <= rd_req_valid_o && !rd_req_ready_i;
      req_hold_slot_q <= req_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  // One record per cycle, on the turn of the slot that will meet the loop
  assign issue_slot = phase ^ PipeParity;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      turn[s]     = out_of_reset_q && cg_in_ready && (issue_slot == 1'(s));
      req_take[s] = rd_req_valid_o && rd_req_ready_i && (req_slot == 1'(s));
      slot_fin[s] = fin_valid && (fin_slot == 1'(s));
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    dtq_lane_slot #(
        .SlotId     (1'(s)),
        .DrainCycles(DrainCycles)
    ) u_slot (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .disp_valid_i   (disp_valid_i[s]),
        .disp_ready_o   (disp_ready_o[s]),
        .disp_i         (disp_i),
        .disp_reported_i(disp_reported_i),
        .disp_list_i    (disp_list_i),
        .rep_valid_i    (rep_valid_i),
        .rep_job_i      (rep_job_i),
        .rep_info_i     (rep_info_i),
        .req_valid_o    (req_valid[s]),
        .req_o          (req[s]),
        .req_take_i     (req_take[s]),
        .tile_valid_i   (tile_valid_i[s]),
        .tile_ready_o   (tile_ready_o[s]),
        .tile_i         (tile_i[s]),
        .alloc_req_o    (alloc_req[s]),
        .alloc_count_o  (alloc_count[s]),
        .alloc_gnt_i    (alloc_gnt[s]),
        .entry_abandon_o(entry_abandon[s]),
        .turn_i         (turn[s]),
        .issue_o        (slot_issue[s]),
        .rec_o          (slot_rec[s]),
        .setup_o        (slot_setup[s]),
        .rec_list_o     (slot_list[s]),
        .fin_valid_i    (slot_fin[s]),
        .fin_parity_i   (fin_parity),
        .fin_job_i      (fin_job),
        .fin_coded_i    (fin_coded),
        .fin_state_i    (fin_state),
        .abandon_valid_i(abandon_valid_i),
        .abandon_job_i  (abandon_job_i),
        .abandon_hit_o  (entry_hit[s]),
        .finish_o       (entry_finish[s]),
        .queued_o       (entry_queued[s]),
        .release_i      (entry_release[s]),
        .tb_job_o       (entry_tb_job[s]),
        .tb_hdr_o       (entry_tb_hdr[s]),
        .busy_o         (entry_busy[s]),
        .job_o          (entry_job[s]),
        .left_o         (slot_left_o[s])
    );
  end

  // Reader requests share one port, slot 0 first
  assign req_slot       = req_hold_q ? req_hold_slot_q : !req_valid[0];
  assign rd_req_valid_o = req_valid[req_slot];
  assign rd_req_o       = req[req_slot];

  assign issue          = slot_issue[issue_slot];
  assign cg_in          = slot_rec[issue_slot];
  assign cg_setup       = slot_setup[issue_slot];
  assign cg_list        = slot_list[issue_slot];

  // ---------------------------------------------------------------------------
  // Abandoned jobs
  // ---------------------------------------------------------------------------
  // A job's bit is set by its abandon and cleared when its id is next
  // dispatched here. Every abandon sets it, because a record of a job can only
  // meet the bit after the job's dispatch to this lane. An id is dispatched
  // again only after its job retired, which waits for jobs_held_o, so no
  // record of the earlier job is left when the bit clears.
  always_comb begin
    dead_set   = '0;
    dead_clear = '0;
    if (abandon_valid_i) begin
      dead_set[abandon_job_i] = 1'b1;
    end
    if ((disp_valid_i & disp_ready_o) != '0) begin
      dead_clear[disp_i.job] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      dead_q <= (dead_q & ~dead_clear) | dead_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Traceback queue in finish order
  // ---------------------------------------------------------------------------
  // older_q[a][b] is set when entry a finished before entry b; entries that
  // finish in the same cycle are ordered by index.
  logic [NumEntries-1:0]                 finish;
  logic [NumEntries-1:0]                 queued;
  logic [NumEntries-1:0]                 head;
  logic [NumEntries-1:0]                 head_hit;
  logic                                  head_abandon;
  logic [NumEntries-1:0][NumEntries-1:0] older_q;
  logic                                  push;

  assign finish = entry_finish;
  assign queued = entry_queued;

  always_comb begin
    for (int a = 0; a < NumEntries; a++) begin
      head[a] = queued[a];
      for (int b = 0; b < NumEntries; b++) begin
        if ((b != a) && queued[b] && !older_q[a][b]) begin
          head[a] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int a = 0; a < NumEntries; a++) begin
        for (int b = 0; b < NumEntries; b++) begin
          if ((a != b) && (finish[a] || finish[b])) begin
            older_q[a][b] <= finish[b] && (!finish[a] || (a < b));
          end
        end
      end
    end
  end

  // The head is withheld in the cycle its job is abandoned. The abandon is
  // compared with the head's job here rather than taken from the slots' entry
  // matches, because this valid decides the traceback's survivor read in the
  // same cycle. A queued head is the entry its slot's match would find.
  assign head_hit      = head & entry_hit;
  assign head_abandon  = abandon_valid_i && (abandon_job_i == tb_job.job);
  assign tb_job_valid  = (head != '0) && !head_abandon;
  assign push          = tb_job_valid && tb_job_ready;
  assign entry_release = push ? head : '0;

  always_comb begin
    tb_job = '0;
    tb_hdr = '0;
    for (int e = 0; e < NumEntries; e++) begin
      if (head[e]) begin
        tb_job       = tb_job | entry_tb_job[e/2][e%2];
        tb_job.pages = tb_job.pages | entry_pages[e/2][e%2];
        tb_hdr       = tb_hdr | entry_tb_hdr[e/2][e%2];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate generator, rate estimator and loop
  // ---------------------------------------------------------------------------
  dtq_cand_gen u_cand_gen (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .setup_i    (cg_setup),
      .in_valid_i (issue),
      .in_ready_o (cg_in_ready),
      .in_i       (cg_in),
      .in_list_i  (cg_list),
      .out_valid_o(cg_out_valid),
      .out_o      (cg_out)
  );

  // Rate rows are broadcast to every lane and accountant, so each takes them
  // through its own register. A row lands a cycle later, long before a job of
  // its bank can read it.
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

  dtq_rate_est u_rate_est (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rate_wr_valid_i(rate_wr_valid_q),
      .rate_wr_i      (rate_wr_q),
      .cand_valid_i   (cg_out_valid),
      .cand_i         (cg_out),
      .pos_valid_o    (pos_valid),
      .pos_o          (pos)
  );

  dtq_trellis u_trellis (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abandon_valid_i(abandon_valid_i),
      .abandon_job_i  (abandon_job_i),
      .dead_jobs_i    (dead_q),
      .phase_o        (phase),
      .busy_o         (tr_busy),
      .pos_valid_i    (pos_valid),
      .pos_i          (pos),
      .surv_valid_o   (surv_valid),
      .surv_slot_o    (surv_slot),
      .surv_parity_o  (surv_parity),
      .surv_last_o    (surv_last),
      .surv_rec_o     (surv_rec),
      .fin_valid_o    (fin_valid),
      .fin_slot_o     (fin_slot),
      .fin_parity_o   (fin_parity),
      .fin_job_o      (fin_job),
      .fin_coded_o    (fin_coded),
      .fin_state_o    (fin_state)
  );

  // ---------------------------------------------------------------------------
  // Survivor memory and traceback
  // ---------------------------------------------------------------------------
  assign lane_idle = (entry_busy == '0) && (tb_jobs_held == '0) && !surv_valid && (tr_busy == '0);

  dtq_survivor_mem u_survivor (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_req_i    (alloc_req),
      .alloc_count_i  (alloc_count),
      .alloc_gnt_o    (alloc_gnt),
      .entry_pages_o  (entry_pages),
      .wr_valid_i     (surv_valid),
      .wr_slot_i      (surv_slot),
      .wr_parity_i    (surv_parity),
      .wr_last_i      (surv_last),
      .wr_rec_i       (surv_rec),
      .entry_release_i(entry_release),
      .entry_abandon_i(entry_abandon),
      .rd_valid_i     (sv_rd_valid),
      .rd_page_i      (sv_rd_page),
      .rd_pair_i      (sv_rd_pair),
      .rd_data_o      (sv_rd_data),
      .free_valid_i   (sv_free_valid),
      .free_mask_i    (sv_free_mask),
      .idle_i         (lane_idle),
      .free_pages_o   (sv_free_pages)
  );

  dtq_traceback u_traceback (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (tb_job_valid),
      .job_ready_o    (tb_job_ready),
      .job_i          (tb_job),
      .hdr_i          (tb_hdr),
      .rd_valid_o     (sv_rd_valid),
      .rd_page_o      (sv_rd_page),
      .rd_pair_o      (sv_rd_pair),
      .rd_data_i      (sv_rd_data),
      .free_valid_o   (sv_free_valid),
      .free_mask_o    (sv_free_mask),
      .abandon_valid_i(abandon_valid_i),
      .abandon_job_i  (abandon_job_i),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_o         (beat),
      .hdr_o          (beat_hdr),
      .jobs_held_o    (tb_jobs_held)
  );

  // ---------------------------------------------------------------------------
  // Jobs held by the back end, in block order
  // ---------------------------------------------------------------------------
  // The dequantizer's result tiles and block summary leave on separate ports,
  // so an entry is kept until its summary and all of its tiles have left.
  logic [BackDepth-1:0][      JobIdW-1:0] back_job_q;
  logic [BackDepth-1:0]                   back_valid_q;
  logic [BackDepth-1:0][RegionTilesW-1:0] back_left_q;
  logic [BackDepth-1:0]                   back_done_q;
  logic [ BackPtrW-1:0]                   back_wr_q;
  logic [ BackPtrW-1:0]                   back_head_q;
  logic [ BackPtrW-1:0]                   back_tile_q;
  logic [ BackPtrW-1:0]                   back_sum_q;
  logic                                   back_push;
  logic                                   back_tile_pop;
  logic                                   back_sum_pop;
  logic                                   back_retire;

  assign back_push = gd_hdr_valid && gd_hdr_ready;
  assign back_tile_pop = res_valid_o && res_ready_i;
  assign back_sum_pop = done_valid_o && done_ready_i;
  assign back_retire   = back_valid_q[back_head_q] && back_done_q[back_head_q]
      && (back_left_q[back_head_q] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_valid_q <= '0;
      back_done_q  <= '0;
      back_left_q  <= '0;
      back_wr_q    <= '0;
      back_head_q  <= '0;
      back_tile_q  <= '0;
      back_sum_q   <= '0;
    end else begin
      if (back_retire) begin
        back_valid_q[back_head_q] <= 1'b0;
        back_head_q               <= back_head_q + 1'b1;
      end
      if (back_tile_pop) begin
        back_left_q[back_tile_q] <= back_left_q[back_tile_q] - 1'b1;
        if (back_left_q[back_tile_q] == RegionTilesW'(1)) begin
          back_tile_q <= back_tile_q + 1'b1;
        end
      end
      if (back_sum_pop) begin
        back_done_q[back_sum_q] <= 1'b1;
        back_sum_q              <= back_sum_q + 1'b1;
      end
      if (back_push) begin
        back_valid_q[back_wr_q] <= 1'b1;
        back_done_q[back_wr_q] <= 1'b0;
        back_left_q[back_wr_q]  <= RegionTilesW'(beat_hdr.disp.params.hdr.cgs_w
                                                 * beat_hdr.disp.params.hdr.cgs_h);
        back_wr_q <= back_wr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (back_push) begin
      back_job_q[back_wr_q] <= beat.job;
    end
  end

  // ---------------------------------------------------------------------------
  // Back end: group decision and dequantizer
  // ---------------------------------------------------------------------------
  // A block enters the back end only when its job can be tracked there
  logic beat_first;
  logic back_full;
  logic gd_beat_valid;
  logic gd_beat_ready;

  assign beat_first    = (beat.cg_scan == '0) && !beat.half;
  assign back_full     = back_valid_q[back_wr_q];
  assign gd_beat_valid = beat_valid && !(beat_first && back_full);
  assign beat_ready    = gd_beat_ready && !(beat_first && back_full);
  assign gd_hdr_valid  = gd_beat_valid && beat_first;

  dtq_group_dec u_group_dec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hdr_valid_i (gd_hdr_valid),
      .hdr_ready_o (gd_hdr_ready),
      .hdr_i       (beat_hdr),
      .beat_valid_i(gd_beat_valid),
      .beat_ready_o(gd_beat_ready),
      .beat_i      (beat),
      .tile_valid_o(gd_tile_valid),
      .tile_ready_i(gd_tile_ready),
      .tile_o      (gd_tile)
  );

  dtq_dequant #(
      .LaneId(LaneId)
  ) u_dequant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (gd_tile_valid),
      .in_ready_o  (gd_tile_ready),
      .in_i        (gd_tile),
      .res_valid_o (res_valid_o),
      .res_ready_i (res_ready_i),
      .res_o       (res_o),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_o      (done_o)
  );

  // ---------------------------------------------------------------------------
  // Jobs held by the lane
  // ---------------------------------------------------------------------------
  always_comb begin
    jobs_held_o = tb_jobs_held;
    for (int e = 0; e < NumEntries; e++) begin
      if (entry_busy[e/2][e%2]) begin
        jobs_held_o[entry_job[e/2][e%2]] = 1'b1;
      end
    end
    for (int e = 0; e < BackDepth; e++) begin
      if (back_valid_q[e]) begin
        jobs_held_o[back_job_q[e]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic jobs_covered;

  always_comb begin
    jobs_covered = 1'b1;
    for (int e = 0; e < NumEntries; e++) begin
      if (entry_busy[e/2][e%2] && !jobs_held_o[entry_job[e/2][e%2]]) begin
        jobs_covered = 1'b0;
      end
    end
  end

  `DTQ_ASSERT_HANDSHAKE(RdReqHandshake, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DTQ_ASSERT(NoReadyInReset, !out_of_reset_q |-> (disp_ready_o == '0) && (tile_ready_o == '0))
  `DTQ_ASSERT(ListKnownAtDispatch, |(disp_valid_i & disp_ready_o) |-> !$isunknown(disp_list_i))
  `DTQ_ASSERT(BackNoOverflow, back_push |-> !back_valid_q[back_wr_q])
  `DTQ_ASSERT(BackTileOrder,
              back_tile_pop |-> back_valid_q[back_tile_q] && (res_o.job == back_job_q[back_tile_q]))
  `DTQ_ASSERT(BackSumOrder,
              back_sum_pop |-> back_valid_q[back_sum_q] && (done_o.job == back_job_q[back_sum_q]))
  `DTQ_ASSERT(CandInPhase, cg_out_valid |-> (cg_out.slot == (phase ^ RateLatency[0])))
  `DTQ_ASSERT(IssueOnTurn, issue |-> cg_in.slot == issue_slot)
  `DTQ_ASSERT(OneIssuePerCycle, slot_issue[!issue_slot] == 1'b0)
  `DTQ_ASSERT(OneQueueHead, $onehot0(head))
  `DTQ_ASSERT(PushFromHead, push |-> tb_job.job == tb_hdr.disp.job)
  `DTQ_ASSERT(HeadAbandonMatchesEntry, (head != '0) |-> head_abandon == (head_hit != '0))
  `DTQ_ASSERT(JobsHeldCoverEntries, jobs_covered)
  `DTQ_ASSERT(FinishOfKnownSlot, fin_valid |-> !$isunknown({fin_slot, fin_parity, fin_job}))
  `DTQ_ASSERT(PagesFreeWhenIdle, lane_idle |-> sv_free_pages == '1)
  `DTQ_ASSERT(
      NoAbandonAtDispatch,
      |(disp_valid_i & disp_ready_o) |-> !(abandon_valid_i && (abandon_job_i == disp_i.job)))
  `DTQ_ASSERT(DispatchOfFreeJob, |(disp_valid_i & disp_ready_o) |-> !jobs_held_o[disp_i.job])
  `DTQ_COVER(TwoFinishedInQueue, $countones(queued) >= 2)
  `DTQ_COVER(SetupWhileOtherRuns, issue && cg_in.setup && (slot_left_o[!issue_slot] != '0))

endmodule
