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
    input  logic          [NumSlots-1:0] disp_valid_i,
    output logic          [NumSlots-1:0] disp_ready_o,
    input  dtq_dispatch_t                disp_i,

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
  // Cycles from a coefficient into the candidate generator to the loop
  localparam int unsigned CandLatency = 10;
  localparam int unsigned RateLatency = 3;
  localparam int unsigned PipeLatency = CandLatency + RateLatency;
  localparam logic PipeParity = 1'(PipeLatency % 2);
  localparam int unsigned DrainW = 5;
  localparam int unsigned BackDepth = 8;
  localparam int unsigned BackPtrW = 3;

  localparam int unsigned ScanX[16] = '{0, 0, 1, 0, 1, 2, 0, 1, 2, 3, 1, 2, 3, 2, 3, 3};
  localparam int unsigned ScanY[16] = '{0, 1, 0, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 3, 2, 3};

  typedef enum logic [3:0] {
    SlotIdle    = 4'd0,
    SlotRequest = 4'd1,
    SlotAlloc   = 4'd2,
    SlotSetup   = 4'd3,
    SlotSetWait = 4'd4,
    SlotCfgWait = 4'd5,
    SlotRun     = 4'd6,
    SlotFinWait = 4'd7,
    SlotPush    = 4'd8,
    SlotEmpty   = 4'd9,
    SlotDrain   = 4'd10
  } slot_state_e;

  // ---------------------------------------------------------------------------
  // Slot front end
  // ---------------------------------------------------------------------------
  logic out_of_reset_q;
  slot_state_e [NumSlots-1:0] state_q;
  dtq_dispatch_t [NumSlots-1:0] disp_q;
  logic [NumSlots-1:0] tile_full_q;
  dtq_tile_t [NumSlots-1:0] tile_q;
  logic [NumSlots-1:0][3:0] pos_q;
  logic [NumSlots-1:0] forward;
  logic [NumSlots-1:0][CgIdxW:0] region_cgs;
  logic [NumSlots-1:0][3:0] tile_start;
  logic [NumSlots-1:0][3:0] tile_end;
  logic [NumSlots-1:0][CgIdxW:0] run_cgs;
  logic [NumSlots-1:0][StageW-1:0] stages;
  logic [NumSlots-1:0][1:0] wait_q;
  logic [NumSlots-1:0][DrainW-1:0] drain_q;
  logic [NumSlots-1:0] drain_tiles_q;
  logic [NumSlots-1:0] coded_q;
  logic [NumSlots-1:0][1:0] final_state_q;
  logic [NumSlots-1:0][SumSqW+CgIdxW-1:0] skipped_q;
  dtq_lane_cfg_t [NumSlots-1:0] cfg;
  logic [NumSlots-1:0] abandon_hit;
  logic [NumSlots-1:0] dead_hit;
  logic [NumSlots-1:0] dead_q;
  logic [NumSlots-1:0] req_done_q;
  logic [NumSlots-1:0] last_taken_q;
  logic [NumSlots-1:0] req_take;

  // A presented request or push keeps its slot until it is taken
  logic req_hold_q;
  logic req_hold_slot_q;
  logic push_hold_q;
  logic push_hold_slot_q;

  // Shared ports, slot 0 first
  logic req_slot;
  logic setup_slot;
  logic push_slot;
  logic issue_slot;
  logic issue;
  logic [NumSlots-1:0] setup_go;
  logic [NumSlots-1:0] tile_take;

  // Sub-unit handshakes
  logic cg_setup_valid;
  logic cg_in_ready;
  dtq_cand_in_t cg_in;
  logic cg_out_valid;
  dtq_cand_rec_t cg_out;
  // The group decision derives the cost point from its own header copy
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CostPointW-1:0] cg_cost_point[NumSlots];
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [CostPointW:0] cg_rate_shift[NumSlots];
  logic [NumSlots-1:0] rate_cfg_valid;
  logic [NumSlots-1:0] rate_cfg_done;
  logic pos_valid;
  dtq_pos_rec_t pos;
  logic [NumSlots-1:0] tr_start;
  logic [NumSlots-1:0] tr_kill;
  logic phase;
  logic [NumSlots-1:0] tr_busy;
  logic surv_valid;
  logic surv_slot;
  logic surv_last;
  dtq_surv_rec_t surv_rec;
  logic fin_valid;
  logic fin_slot;
  logic fin_coded;
  logic [1:0] fin_state;
  logic [NumSlots-1:0] alloc_req;
  logic [NumSlots-1:0][BlkPagesW-1:0] alloc_count;
  logic [NumSlots-1:0] alloc_gnt;
  logic [NumSlots-1:0][MaxJobPages-1:0][SurvPageW-1:0] slot_pages;
  logic [NumSlots-1:0] slot_release;
  logic [NumSlots-1:0] slot_abandon;
  logic sv_rd_valid;
  logic [SurvPageW-1:0] sv_rd_page;
  logic [SurvRowW-1:0] sv_rd_row;
  dtq_surv_rec_t [SurvRowStages-1:0] sv_rd_data;
  logic sv_free_valid;
  logic [SurvPages-1:0] sv_free_mask;
  logic [SurvPages-1:0] sv_free_pages;
  logic lane_idle;
  logic tb_job_valid;
  logic tb_job_ready;
  dtq_tb_job_t tb_job;
  dtq_blk_hdr_t tb_hdr;
  logic beat_valid;
  logic beat_ready;
  dtq_decided_beat_t beat;
  dtq_blk_hdr_t beat_hdr;
  logic [NumJobs-1:0] tb_jobs_held;
  logic gd_hdr_valid;
  logic gd_hdr_ready;
  logic gd_tile_valid;
  logic gd_tile_ready;
  dtq_cg_tile_t gd_tile;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      abandon_hit[s] = abandon_valid_i && (disp_q[s].job == abandon_job_i)
          && (state_q[s] != SlotIdle) && (state_q[s] != SlotDrain)
          && (state_q[s] != SlotRequest);
      dead_hit[s] = (abandon_valid_i && (disp_q[s].job == abandon_job_i)
                     && (state_q[s] == SlotRequest)) || dead_q[s];
    end
  end

  // Slot configuration for the rate estimator and the loop
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      cfg[s]            = '0;
      cfg[s].job        = disp_q[s].job;
      cfg[s].bank       = disp_q[s].params.hdr.bank;
      cfg[s].chroma     = (disp_q[s].params.hdr.comp != CompY);
      cfg[s].ts         = disp_q[s].params.hdr.ts;
      cfg[s].sdh        = (disp_q[s].params.hdr.method == MethodSdh) && !disp_q[s].params.hdr.ts;
      cfg[s].dq         = (disp_q[s].params.hdr.method == MethodDq) && !disp_q[s].params.hdr.ts;
      cfg[s].log2w      = disp_q[s].params.hdr.log2w;
      cfg[s].log2h      = disp_q[s].params.hdr.log2h;
      cfg[s].cgs_w      = disp_q[s].params.hdr.cgs_w;
      cfg[s].cgs_h      = disp_q[s].params.hdr.cgs_h;
      cfg[s].rate_shift = cg_rate_shift[s];
    end
  end

  // Transform skip runs forward over the whole region, other jobs from their last possible CG
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      forward[s]     = disp_q[s].params.hdr.ts;
      region_cgs[s]  = (CgIdxW + 1)'(disp_q[s].params.hdr.cgs_w * disp_q[s].params.hdr.cgs_h);
      run_cgs[s]     = forward[s] ? region_cgs[s] : {1'b0, disp_q[s].info.last_cg} + 1'b1;
      tile_start[s]  = forward[s] ? 4'd0 : 4'd15;
      tile_end[s]    = forward[s] ? 4'd15 : 4'd0;
      stages[s]      = StageW'({run_cgs[s], 4'd0});
      alloc_count[s] = BlkPagesW'(((run_cgs[s] - 1'b1) >> 4) + 1'b1);
    end
  end

  assign req_slot = req_hold_q ? req_hold_slot_q : !(state_q[0] == SlotRequest);
  assign setup_slot = !(state_q[0] == SlotSetup);
  assign push_slot = push_hold_q ? push_hold_slot_q : !(state_q[0] == SlotPush);
  assign issue_slot = phase ^ PipeParity;

  // One coefficient per cycle, on the turn of the slot that will meet the loop
  assign issue = out_of_reset_q && cg_in_ready && (state_q[issue_slot] == SlotRun)
      && tile_full_q[issue_slot] && !abandon_hit[issue_slot];

  always_comb begin
    logic [3:0] n;
    logic [3:0] raster;
    n              = pos_q[issue_slot];
    raster         = 4'(4 * ScanY[n] + ScanX[n]);
    cg_in          = '0;
    cg_in.slot     = issue_slot;
    cg_in.job      = disp_q[issue_slot].job;
    cg_in.scan_pos = {tile_q[issue_slot].cg_scan, n};
    cg_in.pos_x    = {tile_q[issue_slot].cg_x, 2'(ScanX[n])};
    cg_in.pos_y    = {tile_q[issue_slot].cg_y, 2'(ScanY[n])};
    cg_in.cg_first = (n == tile_start[issue_slot]);
    cg_in.cg_last  = (n == tile_end[issue_slot]);
    cg_in.blk_last = (n == tile_end[issue_slot]) && tile_q[issue_slot].last;
    cg_in.coef     = tile_q[issue_slot].coef[raster];
    cg_in.weight   = tile_q[issue_slot].weight[raster];
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      tile_ready_o[s] = out_of_reset_q && !tile_full_q[s]
          && ((state_q[s] == SlotRun) || (state_q[s] == SlotEmpty)
              || (state_q[s] == SlotDrain && drain_tiles_q[s]));
      tile_take[s] = tile_valid_i[s] && tile_ready_o[s];
      disp_ready_o[s] = out_of_reset_q && (state_q[s] == SlotIdle);
      alloc_req[s] = (state_q[s] == SlotAlloc) && !abandon_hit[s];
      setup_go[s] = (state_q[s] == SlotSetup) && (setup_slot == 1'(s)) && !abandon_hit[s];
      req_take[s] = rd_req_valid_o && rd_req_ready_i && (req_slot == 1'(s));
    end
  end

  assign rd_req_valid_o = out_of_reset_q && (state_q[req_slot] == SlotRequest);
  assign rd_req_o.slot  = req_slot;
  assign rd_req_o.job   = disp_q[req_slot].job;
  assign rd_req_o.hdr   = disp_q[req_slot].params.hdr;
  assign rd_req_o.info  = disp_q[req_slot].info;
  assign cg_setup_valid = setup_go != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q   <= 1'b0;
      state_q          <= {NumSlots{SlotIdle}};
      tile_full_q      <= '0;
      pos_q            <= '0;
      wait_q           <= '0;
      drain_q          <= '0;
      drain_tiles_q    <= '0;
      coded_q          <= '0;
      final_state_q    <= '0;
      dead_q           <= '0;
      req_done_q       <= '0;
      last_taken_q     <= '0;
      req_hold_q       <= 1'b0;
      req_hold_slot_q  <= 1'b0;
      push_hold_q      <= 1'b0;
      push_hold_slot_q <= 1'b0;
    end else begin
      out_of_reset_q   <= 1'b1;
      req_hold_q       <= rd_req_valid_o && !rd_req_ready_i;
      req_hold_slot_q  <= req_slot;
      push_hold_q      <= tb_job_valid && !tb_job_ready;
      push_hold_slot_q <= push_slot;
      if (issue) begin
        pos_q[issue_slot] <= forward[issue_slot] ? pos_q[issue_slot] + 1'b1
                                                 : pos_q[issue_slot] - 1'b1;
        if (pos_q[issue_slot] == tile_end[issue_slot]) begin
          tile_full_q[issue_slot] <= 1'b0;
        end
      end
      if (fin_valid) begin
        coded_q[fin_slot]       <= fin_coded;
        final_state_q[fin_slot] <= fin_state;
      end

      for (int s = 0; s < NumSlots; s++) begin
        if (req_take[s]) begin
          req_done_q[s]   <= 1'b1;
          last_taken_q[s] <= 1'b0;
        end
        if (state_q[s] == SlotIdle) begin
          req_done_q[s] <= 1'b0;
          dead_q[s]     <= 1'b0;
        end
        if (state_q[s] == SlotRequest && dead_hit[s]) begin
          dead_q[s] <= 1'b1;
        end
        if (tile_take[s]) begin
          tile_full_q[s] <= (state_q[s] == SlotRun);
          if (tile_i[s].last) begin
            last_taken_q[s] <= 1'b1;
          end
          pos_q[s] <= tile_start[s];
          if (tile_i[s].first) begin
            skipped_q[s] <= tile_i[s].skipped_sumsq;
          end
          if (state_q[s] == SlotDrain && tile_i[s].last) begin
            drain_tiles_q[s] <= 1'b0;
          end
        end
        if (drain_q[s] != '0) begin
          drain_q[s] <= drain_q[s] - 1'b1;
        end

        case (state_q[s])
          SlotIdle: begin
            if (disp_valid_i[s] && disp_ready_o[s]) begin
              state_q[s] <= SlotRequest;
            end
          end
          SlotRequest: begin
            if (req_take[s]) begin
              state_q[s] <= dead_hit[s] ? SlotDrain : disp_q[s].info.any_sig ? SlotAlloc : SlotEmpty;
              drain_tiles_q[s] <= dead_hit[s];
            end
          end
          SlotAlloc: begin
            if (alloc_gnt[s]) begin
              state_q[s] <= SlotSetup;
            end
          end
          SlotSetup: begin
            if (setup_go[s]) begin
              state_q[s] <= SlotSetWait;
              wait_q[s]  <= 2'd2;
            end
          end
          SlotSetWait: begin
            wait_q[s] <= wait_q[s] - 1'b1;
            if (wait_q[s] == 2'd0) begin
              state_q[s] <= SlotCfgWait;
            end
          end
          SlotCfgWait: begin
            if (rate_cfg_done[s]) begin
              state_q[s] <= SlotRun;
            end
          end
          SlotRun: begin
            if (issue && issue_slot == 1'(s) && cg_in.blk_last) begin
              state_q[s] <= SlotFinWait;
            end
          end
          SlotFinWait: begin
            if (fin_valid && fin_slot == 1'(s)) begin
              state_q[s] <= SlotPush;
            end
          end
          SlotPush: begin
            if (tb_job_ready && push_slot == 1'(s)) begin
              state_q[s] <= SlotIdle;
            end
          end
          SlotEmpty: begin
            if (tile_take[s]) begin
              state_q[s] <= SlotPush;
            end
          end
          SlotDrain: begin
            if (drain_q[s] == '0 && !drain_tiles_q[s]) begin
              state_q[s] <= SlotIdle;
            end
          end
          default: begin
            state_q[s] <= SlotIdle;
          end
        endcase

        // Abandon: discard the reader's remaining tiles and let the pipe empty
        if (abandon_hit[s]) begin
          state_q[s] <= SlotDrain;
          tile_full_q[s] <= 1'b0;
          drain_q[s] <= DrainW'(PipeLatency + 8);
          drain_tiles_q[s] <= req_done_q[s] && !last_taken_q[s]
              && !(tile_take[s] && tile_i[s].last);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (disp_valid_i[s] && disp_ready_o[s]) begin
        disp_q[s] <= disp_i;
      end
      if (tile_take[s]) begin
        tile_q[s] <= tile_i[s];
      end
    end
  end

  // Loop and rate estimator set-up two cycles after the candidate generator's
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      rate_cfg_valid[s] = (state_q[s] == SlotSetWait) && (wait_q[s] == 2'd0);
      tr_start[s] = rate_cfg_valid[s];
      tr_kill[s] = abandon_hit[s];
      slot_abandon[s] = abandon_hit[s];
      slot_release[s]   = (state_q[s] == SlotPush) && tb_job_ready && (push_slot == 1'(s))
          && disp_q[s].info.any_sig;
    end
  end

  // Finished block to traceback
  always_comb begin
    tb_job_valid         = (state_q[push_slot] == SlotPush) && !abandon_hit[push_slot];
    tb_job               = '0;
    tb_job.job           = disp_q[push_slot].job;
    tb_job.empty         = !disp_q[push_slot].info.any_sig;
    tb_job.final_coded   = coded_q[push_slot];
    tb_job.final_state   = final_state_q[push_slot];
    tb_job.dq            = cfg[push_slot].dq;
    tb_job.stages        = stages[push_slot];
    tb_job.num_pages     = tb_job.empty ? '0 : alloc_count[push_slot];
    tb_job.pages         = slot_pages[push_slot];
    tb_job.cgs_w         = disp_q[push_slot].params.hdr.cgs_w;
    tb_job.cgs_h         = disp_q[push_slot].params.hdr.cgs_h;
    tb_hdr.disp          = disp_q[push_slot];
    tb_hdr.skipped_sumsq = skipped_q[push_slot];
  end

  // ---------------------------------------------------------------------------
  // Candidate generator, rate estimator and loop
  // ---------------------------------------------------------------------------
  dtq_cand_gen u_cand_gen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .setup_valid_i(cg_setup_valid),
      .setup_slot_i (setup_slot),
      .setup_i      (disp_q[setup_slot]),
      .in_valid_i   (issue),
      .in_ready_o   (cg_in_ready),
      .in_i         (cg_in),
      .out_valid_o  (cg_out_valid),
      .out_o        (cg_out),
      .cost_point_o (cg_cost_point),
      .rate_shift_o (cg_rate_shift)
  );

  dtq_rate_est u_rate_est (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rate_wr_valid_i(rate_wr_valid_i),
      .rate_wr_i      (rate_wr_i),
      .cfg_valid_i    (rate_cfg_valid),
      .cfg_i          (cfg),
      .cfg_done_o     (rate_cfg_done),
      .cand_valid_i   (cg_out_valid),
      .cand_i         (cg_out),
      .pos_valid_o    (pos_valid),
      .pos_o          (pos)
  );

  dtq_trellis u_trellis (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (tr_start),
      .cfg_i       (cfg),
      .kill_i      (tr_kill),
      .phase_o     (phase),
      .busy_o      (tr_busy),
      .pos_valid_i (pos_valid),
      .pos_i       (pos),
      .surv_valid_o(surv_valid),
      .surv_slot_o (surv_slot),
      .surv_last_o (surv_last),
      .surv_rec_o  (surv_rec),
      .fin_valid_o (fin_valid),
      .fin_slot_o  (fin_slot),
      .fin_coded_o (fin_coded),
      .fin_state_o (fin_state)
  );

  // ---------------------------------------------------------------------------
  // Survivor memory and traceback
  // ---------------------------------------------------------------------------
  assign lane_idle = (state_q[0] == SlotIdle) && (state_q[1] == SlotIdle) && !tb_job_valid
      && (tb_jobs_held == '0) && !surv_valid && (tr_busy == '0);

  dtq_survivor_mem u_survivor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_req_i   (alloc_req),
      .alloc_count_i (alloc_count),
      .alloc_gnt_o   (alloc_gnt),
      .slot_pages_o  (slot_pages),
      .wr_valid_i    (surv_valid),
      .wr_slot_i     (surv_slot),
      .wr_last_i     (surv_last),
      .wr_rec_i      (surv_rec),
      .slot_release_i(slot_release),
      .slot_abandon_i(slot_abandon),
      .rd_valid_i    (sv_rd_valid),
      .rd_page_i     (sv_rd_page),
      .rd_row_i      (sv_rd_row),
      .rd_data_o     (sv_rd_data),
      .free_valid_i  (sv_free_valid),
      .free_mask_i   (sv_free_mask),
      .idle_i        (lane_idle),
      .free_pages_o  (sv_free_pages)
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
      .rd_row_o       (sv_rd_row),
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

  assign beat_first    = (beat.cg_scan == '0) && (beat.quarter == '0);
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
    for (int s = 0; s < NumSlots; s++) begin
      if (state_q[s] != SlotIdle) begin
        jobs_held_o[disp_q[s].job] = 1'b1;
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
  logic [CgIdxW-1:0] next_cg;
  assign next_cg = tile_q[0].cg_scan + 1'b1;

  `DTQ_ASSERT_HANDSHAKE(RdReqHandshake, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `DTQ_ASSERT(NoReadyInReset, !out_of_reset_q |-> (disp_ready_o == '0) && (tile_ready_o == '0))
  `DTQ_ASSERT(BackNoOverflow, back_push |-> !back_valid_q[back_wr_q])
  `DTQ_ASSERT(BackTileOrder,
              back_tile_pop |-> back_valid_q[back_tile_q] && (res_o.job == back_job_q[back_tile_q]))
  `DTQ_ASSERT(BackSumOrder,
              back_sum_pop |-> back_valid_q[back_sum_q] && (done_o.job == back_job_q[back_sum_q]))
  `DTQ_ASSERT(CandInPhase, cg_out_valid |-> (cg_out.slot == (phase ^ RateLatency[0])))
  `DTQ_ASSERT(TileJobMatches,
              tile_take[0] && state_q[0] == SlotRun |-> tile_i[0].job == disp_q[0].job)
  `DTQ_ASSERT(SlotStateKnown, !$isunknown(state_q))
  `DTQ_ASSERT(IssueInRegion, issue |-> ({1'b0, cg_in.scan_pos} < {region_cgs[issue_slot], 4'd0}))
  `DTQ_ASSERT(ForwardTilesInOrder,
              tile_take[0] && forward[0] && !tile_i[0].first |-> tile_i[0].cg_scan == next_cg)
  `DTQ_COVER(ForwardBlockEnd, issue && forward[issue_slot] && cg_in.blk_last)
  `DTQ_ASSERT(PagesFreeWhenIdle, lane_idle |-> sv_free_pages == '1)

endmodule
