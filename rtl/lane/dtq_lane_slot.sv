// =============================================================================
// dtq_lane_slot.sv : two block entries of one lane slot
// =============================================================================

`include "dtq_assert.svh"

module dtq_lane_slot
  import dtq_pkg::*;
#(
    parameter logic        SlotId      = 1'b0,
    parameter int unsigned DrainCycles = 21
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch into the entry at the fill pointer
    input  logic              disp_valid_i,
    output logic              disp_ready_o,
    input  dtq_dispatch_t     disp_i,
    input  logic              disp_reported_i,
    input  dtq_scaling_list_t disp_list_i,

    // Block reports of the coefficient writer, length errors excluded
    input logic                       rep_valid_i,
    input logic          [JobIdW-1:0] rep_job_i,
    input dtq_blk_info_t              rep_info_i,

    // Reader request, presented on the lane's shared port
    output logic        req_valid_o,
    output dtq_rd_req_t req_o,
    input  logic        req_take_i,

    // Tiles of the slot's reader
    input  logic      tile_valid_i,
    output logic      tile_ready_o,
    input  dtq_tile_t tile_i,

    // Survivor pages per entry
    output logic [1:0]                alloc_req_o,
    output logic [1:0][BlkPagesW-1:0] alloc_count_o,
    input  logic [1:0]                alloc_gnt_i,
    output logic [1:0]                entry_abandon_o,

    // Issue turn of the slot and the record it presents
    input  logic              turn_i,
    output logic              issue_o,
    output dtq_cand_in_t      rec_o,
    output dtq_dispatch_t     setup_o,
    output dtq_scaling_list_t rec_list_o,

    // Final nodes of this slot's blocks
    input logic              fin_valid_i,
    input logic              fin_parity_i,
    input logic [JobIdW-1:0] fin_job_i,
    input logic              fin_coded_i,
    input logic [       1:0] fin_state_i,

    // Abandon broadcast
    input  logic              abandon_valid_i,
    input  logic [JobIdW-1:0] abandon_job_i,
    output logic [       1:0] abandon_hit_o,

    // Finished blocks for the lane's traceback queue
    output logic         [1:0] finish_o,
    output logic         [1:0] queued_o,
    input  logic         [1:0] release_i,
    output dtq_tb_job_t  [1:0] tb_job_o,
    output dtq_blk_hdr_t [1:0] tb_hdr_o,

    // Occupancy and positions still to issue
    output logic [       1:0]             busy_o,
    output logic [       1:0][JobIdW-1:0] job_o,
    output logic [StageW-1:0]             left_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);

  typedef enum logic [3:0] {
    EntryFree    = 4'd0,
    EntryRequest = 4'd1,
    EntryAlloc   = 4'd2,
    EntrySetup   = 4'd3,
    EntryRun     = 4'd4,
    EntryLoop    = 4'd5,
    EntryQueued  = 4'd6,
    EntryEmpty   = 4'd7,
    EntryDrain   = 4'd8,
    EntryWait    = 4'd9
  } entry_state_e;

  // ---------------------------------------------------------------------------
  // Entry registers
  // ---------------------------------------------------------------------------
  logic                                                 out_of_reset_q;
  logic                                                 fill_q;
  entry_state_e      [          1:0]                    state_q;
  entry_state_e      [          1:0]                    state_d;
  logic              [          1:0]                    run_q;
  logic              [          1:0]                    setup_q;
  logic              [          1:0]                    setup_done_q;
  logic              [          1:0]                    setup_done_d;
  logic              [          1:0]                    req_pend_q;
  logic              [          1:0][       DrainW-1:0] drain_q;
  logic              [          1:0][       StageW-1:0] left_q;
  logic              [   StageW-1:0]                    left_out_q;
  logic              [          1:0]                    coded_q;
  logic              [          1:0][              1:0] final_q;
  dtq_dispatch_t     [          1:0]                    disp_q;
  dtq_scaling_list_t [          1:0]                    list_q;
  logic              [          1:0][       StageW-1:0] stages_q;
  logic              [          1:0][    BlkPagesW-1:0] pages_q;
  logic              [          1:0][SumSqW+CgIdxW-1:0] skipped_q;

  // Tile stream of the slot's reader and the tile being issued
  logic                                                 tiles_open_q;
  logic                                                 tile_own_q;
  logic                                                 tile_full_q;
  logic                                                 tile_par_q;
  logic                                                 tile_fwd_q;
  logic              [          3:0]                    pos_q;
  logic              [   CgIdxW-1:0]                    tile_cg_q;
  logic              [   CgPosW-1:0]                    tile_x_q;
  logic              [   CgPosW-1:0]                    tile_y_q;
  logic                                                 tile_first_q;
  logic                                                 tile_last_q;
  logic              [TileCoefs-1:0][        CoefW-1:0] tile_coef_q;
  logic              [TileCoefs-1:0][    JointRhoW-1:0] tile_rho_q;

  // Report of the block offered to the slot, taken while the offer waits
  logic                                                 offer_rep_q;
  dtq_blk_info_t                                        offer_info_q;

  logic                                                 dispatch;
  logic              [          1:0]                    hit;
  logic              [          1:0]                    own_open;
  logic                                                 req_par;
  logic                                                 set_par;
  logic                                                 pos_ready;
  logic                                                 setup_ready;
  logic                                                 issue_pos;
  logic                                                 issue_setup;
  logic                                                 tile_take;
  logic                                                 tile_load;
  logic                                                 tile_discard;
  entry_state_e                                         own_state;
  logic              [          3:0]                    tile_start;
  logic              [          3:0]                    tile_end;
  logic                                                 disp_known;
  dtq_blk_info_t                                        disp_info;
  logic              [     CgIdxW:0]                    disp_region;
  logic              [          1:0]                    rep_hit;
  logic              [          1:0]                    apply;
  dtq_blk_info_t     [          1:0]                    apply_info;
  logic              [          1:0][         CgIdxW:0] apply_cgs;

  assign dispatch = disp_valid_i && disp_ready_o;
  assign disp_ready_o = out_of_reset_q && (state_q[fill_q] == EntryFree);

  // ---------------------------------------------------------------------------
  // Block reports
  // ---------------------------------------------------------------------------
  // A job is dispatched once its block is matched, so its report can come
  // with the dispatch record, while the offer waits, in the cycle of the
  // transfer or later in EntryWait.
  assign disp_known = disp_reported_i || offer_rep_q || (rep_valid_i && (rep_job_i == disp_i.job));
  assign disp_info = disp_reported_i ? disp_i.info : (offer_rep_q ? offer_info_q : rep_info_i);
  assign disp_region = (CgIdxW + 1)'(disp_i.params.hdr.cgs_w * disp_i.params.hdr.cgs_h);

  // Transform skip runs over the whole region, other blocks from their last possible CG
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic            take_disp;
      logic            ts;
      logic [CgIdxW:0] region;
      take_disp = dispatch && (fill_q == 1'(p));
      rep_hit[p] = rep_valid_i && (rep_job_i == disp_q[p].job) && (state_q[p] == EntryWait);
      apply[p] = ((take_disp && disp_known) || rep_hit[p]) && !hit[p];
      apply_info[p] = take_disp ? disp_info : rep_info_i;
      ts = take_disp ? disp_i.params.hdr.ts : disp_q[p].params.hdr.ts;
      region = take_disp ? disp_region
          : (CgIdxW + 1)'(disp_q[p].params.hdr.cgs_w * disp_q[p].params.hdr.cgs_h);
      apply_cgs[p] = ts ? region : {1'b0, apply_info[p].last_cg} + 1'b1;
    end
  end

  // Abandon of an occupied entry
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      hit[p] = abandon_valid_i && (abandon_job_i == disp_q[p].job)
          && (state_q[p] != EntryFree) && (state_q[p] != EntryDrain);
      own_open[p] = tiles_open_q && (tile_own_q == 1'(p));
    end
  end

  // ---------------------------------------------------------------------------
  // Reader request, oldest entry first
  // ---------------------------------------------------------------------------
  // With both entries occupied the older one sits at the fill pointer. A
  // request waits until the previous block's last tile has been taken,
  // because the reader keeps one context per slot.
  always_comb begin
    if (req_pend_q == 2'b11) begin
      req_par = fill_q;
    end else begin
      req_par = req_pend_q[1];
    end
  end

  assign req_valid_o = out_of_reset_q && !tiles_open_q && (req_pend_q != '0);
  assign req_o.slot = SlotId;
  assign req_o.job = disp_q[req_par].job;
  assign req_o.hdr = disp_q[req_par].params.hdr;
  assign req_o.info = disp_q[req_par].info;

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  // A tile goes into the issue register once the previous block has issued
  // its last position; an empty block's single tile only finishes it, and the
  // tiles of an abandoned block are dropped.
  assign own_state = state_q[tile_own_q];
  assign tile_discard = (own_state == EntryDrain);
  assign tile_load    = !tile_full_q && ((own_state == EntryAlloc) || (own_state == EntrySetup)
                                         || (own_state == EntryRun));
  assign tile_ready_o = out_of_reset_q && tiles_open_q
      && (tile_discard || tile_load || (own_state == EntryEmpty));
  assign tile_take = tile_valid_i && tile_ready_o;

  assign tile_start = tile_fwd_q ? 4'd0 : 4'd15;
  assign tile_end = tile_fwd_q ? 4'd15 : 4'd0;

  // ---------------------------------------------------------------------------
  // Issue: a position of the running block, else a set-up step
  // ---------------------------------------------------------------------------
  assign set_par = (setup_q == 2'b11) ? fill_q : setup_q[1];
  assign pos_ready = tile_full_q && run_q[tile_par_q];
  assign setup_ready = (setup_q != '0);
  assign issue_pos = turn_i && pos_ready;
  assign issue_setup = turn_i && !pos_ready && setup_ready;
  assign issue_o = issue_pos || issue_setup;

  always_comb begin
    logic [3:0] n;
    logic [3:0] raster;
    n          = pos_q;
    raster     = CgScanRaster[n];
    rec_o      = '0;
    rec_o.slot = SlotId;
    if (pos_ready) begin
      rec_o.parity    = tile_par_q;
      rec_o.job       = disp_q[tile_par_q].job;
      rec_o.scan_pos  = {tile_cg_q, n};
      rec_o.pos_x     = {tile_x_q, CgScanX[n]};
      rec_o.pos_y     = {tile_y_q, CgScanY[n]};
      rec_o.blk_first = tile_first_q && (n == tile_start);
      rec_o.cg_first  = (n == tile_start);
      rec_o.cg_last   = (n == tile_end);
      rec_o.blk_last  = (n == tile_end) && tile_last_q;
      rec_o.coef      = tile_coef_q[raster];
      rec_o.rho       = tile_rho_q[raster];
    end else begin
      rec_o.parity = set_par;
      rec_o.job    = disp_q[set_par].job;
      rec_o.setup  = 1'b1;
    end
  end

  // The entry's list is the only copy, so it is presented with every record
  assign setup_o    = disp_q[rec_o.parity];
  assign rec_list_o = list_q[rec_o.parity];

  // ---------------------------------------------------------------------------
  // Entry life
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    for (int p = 0; p < 2; p++) begin
      logic setup_now;
      setup_now       = issue_setup && (set_par == 1'(p));
      setup_done_d[p] = setup_done_q[p] || setup_now;
      unique case (state_q[p])
        EntryFree: begin
          if (dispatch && (fill_q == 1'(p))) begin
            state_d[p] = EntryWait;
          end
        end
        EntryWait: begin
          // Entered and left through the report below
        end
        EntryRequest: begin
          if (req_take_i && (req_par == 1'(p))) begin
            state_d[p] = EntryEmpty;
          end
        end
        EntryAlloc: begin
          if (alloc_gnt_i[p]) begin
            state_d[p] = setup_done_d[p] ? EntryRun : EntrySetup;
          end
        end
        EntrySetup: begin
          if (setup_now) begin
            state_d[p] = EntryRun;
          end
        end
        EntryRun: begin
          if (issue_pos && (tile_par_q == 1'(p)) && rec_o.blk_last) begin
            state_d[p] = EntryLoop;
          end
        end
        EntryLoop: begin
          if (fin_valid_i && (fin_parity_i == 1'(p))) begin
            state_d[p] = EntryQueued;
          end
        end
        EntryQueued: begin
          if (release_i[p]) begin
            state_d[p] = EntryFree;
          end
        end
        EntryEmpty: begin
          if (tile_take && (tile_own_q == 1'(p))) begin
            state_d[p] = EntryQueued;
          end
        end
        EntryDrain: begin
          if ((drain_q[p] == '0) && !own_open[p] && !req_pend_q[p]) begin
            state_d[p] = EntryFree;
          end
        end
        default: begin
          state_d[p] = EntryFree;
        end
      endcase

      // Reported block: the request and the set-up go ahead together. The
      // pages follow the request, so that a block waiting behind the running
      // one does not hold survivor pages early.
      if (apply[p]) begin
        state_d[p]      = apply_info[p].any_sig ? EntryAlloc : EntryRequest;
        setup_done_d[p] = 1'b0;
      end

      // A finished block, or one not yet reported, leaves at once. Any other
      // drains first, and keeps its request until the reader takes it.
      if (hit[p] && ((state_q[p] == EntryQueued) || (state_q[p] == EntryWait))) begin
        state_d[p] = EntryFree;
      end else if (hit[p]) begin
        state_d[p] = EntryDrain;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      alloc_req_o[p] = (state_q[p] == EntryAlloc) && !req_pend_q[p];
      alloc_count_o[p] = pages_q[p];
      entry_abandon_o[p] = ((state_q[p] == EntryDrain) && (state_d[p] == EntryFree))
          || ((state_q[p] == EntryQueued) && hit[p]);
      finish_o[p] = (state_q[p] != EntryQueued) && (state_d[p] == EntryQueued);
      queued_o[p] = (state_q[p] == EntryQueued);
      busy_o[p] = (state_q[p] != EntryFree);
      job_o[p] = disp_q[p].job;
    end
  end

  assign abandon_hit_o = hit;
  assign left_o        = left_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      fill_q         <= 1'b0;
      state_q        <= {2{EntryFree}};
      run_q          <= '0;
      setup_q        <= '0;
      setup_done_q   <= '0;
      req_pend_q     <= '0;
      offer_rep_q    <= 1'b0;
      drain_q        <= '0;
      left_q         <= '0;
      left_out_q     <= '0;
      coded_q        <= '0;
      final_q        <= '0;
      tiles_open_q   <= 1'b0;
      tile_own_q     <= 1'b0;
      tile_full_q    <= 1'b0;
      tile_par_q     <= 1'b0;
      tile_fwd_q     <= 1'b0;
      pos_q          <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      // The running block is the older one, which sits at the fill pointer
      // when both entries hold positions
      if ((left_q[0] != '0) && (left_q[1] != '0)) begin
        left_out_q <= left_q[fill_q];
      end else begin
        left_out_q <= left_q[0] | left_q[1];
      end
      if (dispatch) begin
        fill_q <= !fill_q;
      end

      // Report of the waiting offer
      if (dispatch) begin
        offer_rep_q <= 1'b0;
      end else if (disp_valid_i && rep_valid_i && (rep_job_i == disp_i.job)) begin
        offer_rep_q <= 1'b1;
      end

      // Reader request and tile stream
      if (req_valid_o && req_take_i) begin
        tiles_open_q <= 1'b1;
        tile_own_q   <= req_par;
      end
      if (tile_take && tile_i.last) begin
        tiles_open_q <= 1'b0;
      end
      if (tile_take && tile_load) begin
        tile_full_q <= 1'b1;
        tile_par_q  <= tile_own_q;
        tile_fwd_q  <= disp_q[tile_own_q].params.hdr.ts;
        pos_q       <= disp_q[tile_own_q].params.hdr.ts ? 4'd0 : 4'd15;
      end
      if (issue_pos) begin
        pos_q <= tile_fwd_q ? pos_q + 1'b1 : pos_q - 1'b1;
        if (pos_q == tile_end) begin
          tile_full_q <= 1'b0;
        end
      end

      for (int p = 0; p < 2; p++) begin
        state_q[p] <= state_d[p];
        run_q[p] <= (state_d[p] == EntryRun);
        setup_q[p]      <= ((state_d[p] == EntryAlloc) || (state_d[p] == EntrySetup)) && !setup_done_d[p];
        setup_done_q[p] <= setup_done_d[p];

        // Positions left: the whole region until the block is reported
        if (dispatch && (fill_q == 1'(p))) begin
          left_q[p] <= StageW'({disp_region, 4'd0});
        end
        if (apply[p]) begin
          left_q[p] <= apply_info[p].any_sig ? StageW'({apply_cgs[p], 4'd0}) : '0;
        end
        if (apply[p]) begin
          req_pend_q[p] <= 1'b1;
        end else if (req_take_i && (req_par == 1'(p))) begin
          req_pend_q[p] <= 1'b0;
        end
        if (issue_pos && (tile_par_q == 1'(p))) begin
          left_q[p] <= left_q[p] - 1'b1;
        end
        if ((state_q[p] == EntryLoop) && fin_valid_i && (fin_parity_i == 1'(p))) begin
          coded_q[p] <= fin_coded_i;
          final_q[p] <= fin_state_i;
        end
        if (drain_q[p] != '0) begin
          drain_q[p] <= drain_q[p] - 1'b1;
        end

        // Abandon: drop the entry's tile and let its records leave the loop
        if (hit[p]) begin
          left_q[p] <= '0;
        end
        if (hit[p] && (state_q[p] != EntryWait) && (state_q[p] != EntryQueued)) begin
          drain_q[p] <= DrainW'(DrainCycles);
          if ((tile_full_q && (tile_par_q == 1'(p))) || (tile_take && tile_load && (tile_own_q == 1'(p)))) begin
            tile_full_q <= 1'b0;
          end
        end
      end
    end
  end

  // Block data
  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      disp_q[fill_q] <= disp_i;
      list_q[fill_q] <= disp_list_i;
    end
    if (disp_valid_i && !dispatch && rep_valid_i && (rep_job_i == disp_i.job)) begin
      offer_info_q <= rep_info_i;
    end
    for (int p = 0; p < 2; p++) begin
      if (apply[p]) begin
        disp_q[p].info <= apply_info[p];
        stages_q[p]    <= StageW'({apply_cgs[p], 4'd0});
        pages_q[p]     <= BlkPagesW'(((apply_cgs[p] - 1'b1) >> 4) + 1'b1);
      end
    end
    if (tile_take && tile_load) begin
      tile_cg_q    <= tile_i.cg_scan;
      tile_x_q     <= tile_i.cg_x;
      tile_y_q     <= tile_i.cg_y;
      tile_first_q <= tile_i.first;
      tile_last_q  <= tile_i.last;
      tile_coef_q  <= tile_i.coef;
      tile_rho_q   <= tile_i.rho;
    end
    if (tile_take && tile_i.first) begin
      skipped_q[tile_own_q] <= tile_i.skipped_sumsq;
    end
  end

  // ---------------------------------------------------------------------------
  // Finished block to the traceback
  // ---------------------------------------------------------------------------
  always_comb begin
    // Only the DQ flag goes to the traceback
    /* verilator lint_off UNUSEDSIGNAL */
    dtq_job_flags_t flags;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int p = 0; p < 2; p++) begin
      flags = dtq_job_flags(disp_q[p].params.hdr.method, disp_q[p].params.hdr.comp,
                            disp_q[p].params.hdr.ts);
      tb_job_o[p] = '0;
      tb_job_o[p].job = disp_q[p].job;
      tb_job_o[p].empty = !disp_q[p].info.any_sig;
      tb_job_o[p].final_coded = coded_q[p];
      tb_job_o[p].final_state = final_q[p];
      tb_job_o[p].dq = flags.dq;
      tb_job_o[p].stages = stages_q[p];
      tb_job_o[p].num_pages = disp_q[p].info.any_sig ? pages_q[p] : '0;
      tb_job_o[p].cgs_w = disp_q[p].params.hdr.cgs_w;
      tb_job_o[p].cgs_h = disp_q[p].params.hdr.cgs_h;
      tb_hdr_o[p].disp = disp_q[p];
      tb_hdr_o[p].skipped_sumsq = skipped_q[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [CgIdxW-1:0] next_cg;
  logic [  CgIdxW:0] region_cgs;

  assign next_cg = tile_cg_q + 1'b1;
  assign region_cgs = (CgIdxW + 1)'(disp_q[tile_par_q].params.hdr.cgs_w
                                    * disp_q[tile_par_q].params.hdr.cgs_h);

`ifndef SYNTHESIS
  // Cycles each entry has waited for its final node
  localparam int unsigned LoopWaitLimit = 63;
  logic [1:0][5:0] loop_wait_q;
  logic [1:0]      started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_wait_q <= '0;
      started_q   <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        loop_wait_q[p] <= (state_q[p] == EntryLoop) ? loop_wait_q[p] + 1'b1 : '0;
        if (issue_pos && (tile_par_q == 1'(p)) && rec_o.blk_first) begin
          started_q[p] <= 1'b1;
        end
        if (state_d[p] == EntryFree) begin
          started_q[p] <= 1'b0;
        end
      end
    end
  end
`endif

  `DTQ_ASSERT(NoReadyInReset, !out_of_reset_q |-> !disp_ready_o && !tile_ready_o)
  `DTQ_ASSERT(EntryStateKnown, !$isunknown(state_q))
  `DTQ_ASSERT(TileJobMatches, tile_take && !tile_discard |-> tile_i.job == disp_q[tile_own_q].job)
  `DTQ_ASSERT(
      ForwardTilesInOrder,
      tile_take && tile_load && disp_q[tile_own_q].params.hdr.ts && !tile_i.first |-> tile_i.cg_scan == next_cg)
  `DTQ_ASSERT(IssueInRegion, issue_pos |-> ({1'b0, rec_o.scan_pos} < {region_cgs, 4'd0}))
  `DTQ_ASSERT(PositionOfRunningEntry, issue_pos |-> state_q[tile_par_q] == EntryRun)
  `DTQ_ASSERT(SetupOfWaitingEntry, issue_setup |-> state_q[set_par] inside {EntryAlloc, EntrySetup})
  for (genvar p = 0; p < 2; p++) begin : g_report_assert
    `DTQ_ASSERT(ReportOnce,
                rep_valid_i && (rep_job_i == disp_q[p].job) |-> state_q[p] inside {EntryFree, EntryWait, EntryDrain})
  end
  `DTQ_ASSERT(
      RequestOfReportedEntry,
      req_valid_o |-> state_q[req_par] inside {EntryRequest, EntryAlloc, EntrySetup, EntryRun, EntryDrain})
  `DTQ_ASSERT(
      FinishIntoWaitingEntry,
      fin_valid_i |-> (state_q[fin_parity_i] == EntryLoop) && (disp_q[fin_parity_i].job == fin_job_i))
  `DTQ_ASSERT(ReleaseQueuedEntry, release_i[0] |-> (state_q[0] == EntryQueued) && !hit[0])
  `DTQ_ASSERT(ReleaseQueuedEntry1, release_i[1] |-> (state_q[1] == EntryQueued) && !hit[1])
  `DTQ_ASSERT(PositionsCounted, issue_pos |-> left_q[tile_par_q] != '0)
  `DTQ_ASSERT(
      TileOwnerWaiting,
      tiles_open_q |-> own_state inside {EntryAlloc, EntrySetup, EntryRun, EntryEmpty, EntryDrain})
  `DTQ_ASSERT(
      OneTileOwner,
      tile_full_q && tiles_open_q && (tile_own_q != tile_par_q) |-> state_q[tile_par_q] inside {EntryAlloc, EntrySetup, EntryRun})
`ifndef SYNTHESIS
  `DTQ_ASSERT(FinishWithinLimit,
              loop_wait_q[0] < 6'(LoopWaitLimit) && loop_wait_q[1] < 6'(LoopWaitLimit))
  `DTQ_ASSERT(StartedBlockEnds,
              started_q[0] && state_d[0] == EntryFree |-> release_i[0] || entry_abandon_o[0])
  `DTQ_ASSERT(StartedBlockEnds1,
              started_q[1] && state_d[1] == EntryFree |-> release_i[1] || entry_abandon_o[1])
`endif
  `DTQ_COVER(ForwardBlockEnd, issue_pos && tile_fwd_q && rec_o.blk_last)
  `DTQ_COVER(SetupBetweenPositions, issue_setup && tile_full_q)
  `DTQ_COVER(BothEntriesQueued, queued_o == 2'b11)
  `DTQ_COVER(AbandonQueued, hit[0] && state_q[0] == EntryQueued)
  `DTQ_COVER(AbandonWaiting, hit[0] && state_q[0] == EntryWait)
  `DTQ_COVER(ReportWhileOffered,
             disp_valid_i && !dispatch && rep_valid_i && (rep_job_i == disp_i.job))
  `DTQ_COVER(ReportAtDispatch,
             dispatch && !disp_reported_i && rep_valid_i && (rep_job_i == disp_i.job))

endmodule
