// =============================================================================
// dtq_coef_walker.sv : CG scan walker for one lane slot
// =============================================================================

`include "dtq_assert.svh"

module dtq_coef_walker
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Request
    input  logic                                     start_i,
    // The slot field is decoded by the reader
    /* verilator lint_off UNUSEDSIGNAL */
    input  dtq_rd_req_t                              req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [MaxJobPages-1:0][PageW-1:0] pages_i,
    output logic                                     idle_o,

    // Written blocks and the held tiles of the latest block
    input logic [      NumJobs-1:0] written_i,
    input logic                     top_valid_i,
    input logic [       JobIdW-1:0] top_job_i,
    input logic [        TileW-1:0] top_tile_i,
    input logic [JointRhoTileW-1:0] top_rho_i,
    input logic                     first_valid_i,
    input logic [       JobIdW-1:0] first_job_i,
    input logic [        TileW-1:0] first_tile_i,
    input logic [JointRhoTileW-1:0] first_rho_i,

    // SRAM read
    output logic                     rd_valid_o,
    output logic [    CoefBankW-1:0] rd_bank_o,
    output logic [     CoefRowW-1:0] rd_row_o,
    input  logic                     rd_grant_i,
    input  logic                     resp_valid_i,
    input  logic [        TileW-1:0] resp_tile_i,
    input  logic [       SumSqW-1:0] resp_sumsq_i,
    input  logic [JointRhoTileW-1:0] resp_rho_i,

    // Tiles
    output logic      tile_valid_o,
    input  logic      tile_ready_i,
    output dtq_tile_t tile_o,

    // Page return
    output logic              free_valid_o,
    output logic [JobIdW-1:0] free_job_o,
    input  logic              free_ready_i
);

  localparam int unsigned SkipW = SumSqW + CgIdxW;
  localparam int unsigned InflightW = $clog2(ReaderDepth + 1);

  dtq_coef_walk_e                              state_q;
  logic           [     JobIdW-1:0]            job_q;
  // Request records are kept whole, and the walk uses a few of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  dtq_job_hdr_t                                hdr_q;
  dtq_blk_info_t                               info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [MaxJobPages-1:0][PageW-1:0] pages_q;
  logic           [            1:0]            lw_q;
  logic           [            1:0]            lh_q;
  logic           [     CgPosW-1:0]            x_q;
  logic           [     CgPosW-1:0]            y_q;
  logic           [     CgIdxW-1:0]            scan_q;
  logic           [     CgIdxW-1:0]            top_q;
  logic                                        forward_q;
  logic                                        first_q;
  logic           [      SkipW-1:0]            skipped_q;
  logic                                        pend_q;
  logic                                        pend_sum_q;
  logic           [     CgIdxW-1:0]            pend_scan_q;
  logic           [     CgPosW-1:0]            pend_x_q;
  logic           [     CgPosW-1:0]            pend_y_q;
  logic                                        pend_first_q;
  logic                                        pend_last_q;
  logic           [  InflightW-1:0]            inflight_q;

  function automatic logic [1:0] cg_log(input logic [CgPosW:0] cgs);
    case (cgs)
      4'd2:    return 2'd1;
      4'd4:    return 2'd2;
      4'd8:    return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Scan stepping
  // ---------------------------------------------------------------------------
  logic [CgPosW-1:0] x_max;
  logic [CgPosW-1:0] y_max;
  logic [  CgPosW:0] diag;
  logic [CgPosW-1:0] prev_x;
  logic [CgPosW-1:0] prev_y;
  logic [CgPosW-1:0] next_x;
  logic [CgPosW-1:0] next_y;
  logic [  CgPosW:0] prev_diag;
  logic [  CgPosW:0] next_diag;

  assign x_max     = CgPosW'((1 << lw_q) - 1);
  assign y_max     = CgPosW'((1 << lh_q) - 1);
  assign diag      = {1'b0, x_q} + {1'b0, y_q};
  assign prev_diag = diag - 1'b1;
  assign next_diag = diag + 1'b1;

  // Reverse step
  always_comb begin
    if (x_q != '0 && y_q != y_max) begin
      prev_x = x_q - 1'b1;
      prev_y = y_q + 1'b1;
    end else begin
      prev_y = (prev_diag > {1'b0, x_max}) ? CgPosW'(prev_diag - {1'b0, x_max}) : '0;
      prev_x = CgPosW'(prev_diag - {1'b0, prev_y});
    end
  end

  // Forward step
  always_comb begin
    if (x_q != x_max && y_q != '0) begin
      next_x = x_q + 1'b1;
      next_y = y_q - 1'b1;
    end else begin
      next_y = (next_diag > {1'b0, y_max}) ? y_max : CgPosW'(next_diag);
      next_x = CgPosW'(next_diag - {1'b0, next_y});
    end
  end

  // ---------------------------------------------------------------------------
  // Walk control
  // ---------------------------------------------------------------------------
  logic               [  CgIdxW:0] start_count;
  logic               [CgIdxW-1:0] start_top;
  logic               [       1:0] start_lw;
  logic               [       1:0] start_lh;
  logic                            start_forward;
  logic                            start_sum;
  logic               [CgIdxW-1:0] raster;
  logic                            credit;
  logic                            sum_done;
  logic                            tile_done;
  logic                            push_empty;
  logic                            start_top_tile;
  logic                            start_first_tile;
  logic                            pop;
  logic                            entry_valid;
  logic                            entry_ready;
  dtq_coef_rd_entry_t              entry_head;

  assign start_lw = cg_log(req_i.hdr.cgs_w);
  assign start_lh = cg_log(req_i.hdr.cgs_h);
  assign start_count = (CgIdxW + 1)'(1) << ({1'b0, start_lw} + {1'b0, start_lh});
  assign start_top = CgIdxW'(start_count - 1'b1);

  assign raster = CgIdxW'({3'b000, y_q} << lw_q) | CgIdxW'(x_q);
  assign credit = inflight_q < InflightW'(ReaderDepth);
  assign sum_done = info_q.any_sig ? (scan_q == info_q.last_cg + 1'b1) : (scan_q == '0);
  assign tile_done = forward_q ? (scan_q == top_q) : (scan_q == '0);

  assign rd_valid_o = written_i[job_q] && ((state_q == WalkSum) || ((state_q == WalkRead) && credit));
  // The bank is offset by the page so that runs of one-tile blocks spread
  assign rd_bank_o = raster[1:0] ^ pages_q[raster[5:4]][1:0];
  assign rd_row_o = {pages_q[raster[5:4]], raster[3:2]};
  assign push_empty = (state_q == WalkEmpty);

  // Transform skip walks the whole region forward and reads no tile for its sum alone
  always_comb begin
    start_forward = req_i.hdr.ts && req_i.info.any_sig;
    start_sum     = !req_i.info.any_sig || (!req_i.hdr.ts && (req_i.info.last_cg < start_top));
  end

  // A dense block starts at its top tile, which is taken from the buffer's
  // copy when that still holds it
  assign start_top_tile = start_i && !start_forward && !start_sum
      && top_valid_i && (top_job_i == req_i.job);

  // A transform-skip block starts at its first tile, likewise from the
  // buffer's copy
  assign start_first_tile = start_i && start_forward && first_valid_i && (first_job_i == req_i.job);

  // Scan positions below the top and above the first tile, the walk's next
  // read in those cases
  logic [CgPosW-1:0] start_x_max;
  logic [CgPosW-1:0] start_y_max;
  logic [CgPosW-1:0] start_prev_x;
  logic [CgPosW-1:0] start_prev_y;
  logic [CgPosW-1:0] start_next_x;
  logic [CgPosW-1:0] start_next_y;

  assign start_x_max  = CgPosW'((1 << start_lw) - 1);
  assign start_y_max  = CgPosW'((1 << start_lh) - 1);
  assign start_prev_x = (start_y_max != '0) ? start_x_max : start_x_max - 1'b1;
  assign start_prev_y = (start_y_max != '0) ? start_y_max - 1'b1 : '0;
  assign start_next_x = (start_y_max != '0) ? '0 : CgPosW'(1);
  assign start_next_y = (start_y_max != '0) ? CgPosW'(1) : '0;

  assign idle_o       = (state_q == WalkIdle);
  assign free_valid_o = (state_q == WalkFree);
  assign free_job_o   = job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= WalkIdle;
      job_q     <= '0;
      hdr_q     <= '0;
      info_q    <= '0;
      pages_q   <= '0;
      lw_q      <= '0;
      lh_q      <= '0;
      x_q       <= '0;
      y_q       <= '0;
      scan_q    <= '0;
      forward_q <= 1'b0;
      first_q   <= 1'b0;
      top_q     <= '0;
    end else begin
      unique case (state_q)
        WalkIdle: begin
          if (start_i) begin
            job_q     <= req_i.job;
            hdr_q     <= req_i.hdr;
            info_q    <= req_i.info;
            pages_q   <= pages_i;
            lw_q      <= start_lw;
            lh_q      <= start_lh;
            first_q   <= 1'b1;
            top_q     <= start_top;
            forward_q <= start_forward;
            x_q       <= start_forward ? '0 : CgPosW'((1 << start_lw) - 1);
            y_q       <= start_forward ? '0 : CgPosW'((1 << start_lh) - 1);
            scan_q    <= start_forward ? '0 : start_top;
            state_q   <= start_sum ? WalkSum : WalkRead;
            if (start_top_tile) begin
              first_q <= 1'b0;
              x_q     <= start_prev_x;
              y_q     <= start_prev_y;
              scan_q  <= start_top - 1'b1;
              state_q <= (start_top == '0) ? WalkFree : WalkRead;
            end
            if (start_first_tile) begin
              first_q <= 1'b0;
              x_q     <= start_next_x;
              y_q     <= start_next_y;
              scan_q  <= CgIdxW'(1);
              state_q <= (start_top == '0) ? WalkFree : WalkRead;
            end
          end
        end

        WalkSum: begin
          if (rd_grant_i) begin
            x_q    <= prev_x;
            y_q    <= prev_y;
            scan_q <= scan_q - 1'b1;
            if (sum_done) begin
              state_q <= info_q.any_sig ? WalkRead : WalkEmpty;
            end
          end
        end

        WalkRead: begin
          if (rd_grant_i) begin
            first_q <= 1'b0;
            if (tile_done) begin
              state_q <= WalkFree;
            end else begin
              x_q    <= forward_q ? next_x : prev_x;
              y_q    <= forward_q ? next_y : prev_y;
              scan_q <= forward_q ? scan_q + 1'b1 : scan_q - 1'b1;
            end
          end
        end

        WalkEmpty: begin
          state_q <= WalkFree;
        end

        WalkFree: begin
          if (free_ready_i) begin
            state_q <= WalkDrain;
          end
        end

        WalkDrain: begin
          if (inflight_q == '0) begin
            state_q <= WalkIdle;
          end
        end

        default: begin
          state_q <= WalkIdle;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read responses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q     <= 1'b0;
      pend_sum_q <= 1'b0;
      skipped_q  <= '0;
      inflight_q <= '0;
    end else begin
      pend_q     <= rd_valid_o && rd_grant_i;
      pend_sum_q <= (state_q == WalkSum);
      if (start_i && idle_o) begin
        skipped_q <= '0;
      end else if (resp_valid_i && pend_sum_q) begin
        skipped_q <= skipped_q + SkipW'(resp_sumsq_i);
      end
      inflight_q <= inflight_q + InflightW'((state_q == WalkRead) && rd_grant_i)
          + InflightW'(push_empty) + InflightW'(start_top_tile) + InflightW'(start_first_tile)
          - InflightW'(pop);
    end
  end

  // Position of the tile whose read is in flight
  always_ff @(posedge clk_i) begin
    pend_scan_q  <= scan_q;
    pend_x_q     <= x_q;
    pend_y_q     <= y_q;
    pend_first_q <= first_q;
    pend_last_q  <= tile_done;
  end

  // ---------------------------------------------------------------------------
  // Tile queue
  // ---------------------------------------------------------------------------
  dtq_coef_rd_entry_t entry_in;
  logic               entry_push;

  always_comb begin
    entry_in.cg_scan = pend_scan_q;
    entry_in.cg_x    = pend_x_q;
    entry_in.cg_y    = pend_y_q;
    entry_in.first   = pend_first_q;
    entry_in.last    = pend_last_q;
    entry_in.coef    = resp_tile_i;
    entry_in.rho     = resp_rho_i;
    if (push_empty) begin
      entry_in       = '0;
      entry_in.first = 1'b1;
      entry_in.last  = 1'b1;
    end
    if (start_top_tile) begin
      entry_in.cg_scan = start_top;
      entry_in.cg_x    = start_x_max;
      entry_in.cg_y    = start_y_max;
      entry_in.first   = 1'b1;
      entry_in.last    = (start_top == '0);
      entry_in.coef    = top_tile_i;
      entry_in.rho     = top_rho_i;
    end
    if (start_first_tile) begin
      entry_in.cg_scan = '0;
      entry_in.cg_x    = '0;
      entry_in.cg_y    = '0;
      entry_in.first   = 1'b1;
      entry_in.last    = (start_top == '0);
      entry_in.coef    = first_tile_i;
      entry_in.rho     = first_rho_i;
    end
  end

  assign entry_push = push_empty || start_top_tile || start_first_tile || (pend_q && !pend_sum_q);

  dtq_fifo #(
      .Depth(ReaderDepth),
      .Width($bits(dtq_coef_rd_entry_t))
  ) u_entries (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (entry_push),
      .in_ready_o (entry_ready),
      .in_data_i  (entry_in),
      .out_valid_o(entry_valid),
      .out_ready_i(pop),
      .out_data_o (entry_head),
      // Occupancy is bounded by credits, so the count is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Tile port
  // ---------------------------------------------------------------------------
  assign tile_valid_o = entry_valid;
  assign pop          = tile_valid_o && tile_ready_i;

  always_comb begin
    tile_o               = '0;
    tile_o.job           = job_q;
    tile_o.cg_scan       = entry_head.cg_scan;
    tile_o.cg_x          = entry_head.cg_x;
    tile_o.cg_y          = entry_head.cg_y;
    tile_o.first         = entry_head.first;
    tile_o.last          = entry_head.last;
    tile_o.skipped_sumsq = entry_head.first ? skipped_q : '0;
    tile_o.coef          = entry_head.coef;
    tile_o.rho           = entry_head.rho;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(StartWhenIdle, start_i |-> idle_o)
  `DTQ_ASSERT(EntryNoOverflow, entry_push |-> entry_ready)
  `DTQ_ASSERT(TopTileAlone, start_top_tile |-> !pend_q && !push_empty)
  `DTQ_ASSERT(FirstTileAlone, start_first_tile |-> !pend_q && !push_empty && !start_top_tile)
  `DTQ_ASSERT(InflightInRange, 32'(inflight_q) <= ReaderDepth)
  `DTQ_ASSERT(ResponseExpected, resp_valid_i |-> pend_q)
  `DTQ_ASSERT(GrantOnRequest, rd_grant_i |-> rd_valid_o)
  `DTQ_ASSERT(LastCgInRegion, start_i |-> (req_i.info.last_cg <= start_top))
  `DTQ_ASSERT_HANDSHAKE(TileHandshake, tile_valid_o, tile_ready_i, tile_o)
  `DTQ_ASSERT_KNOWN(TileValidKnown, tile_valid_o)
  `DTQ_COVER(EmptyBlock, push_empty)
  `DTQ_COVER(TopTileCopy, start_top_tile)
  `DTQ_COVER(FirstTileCopy, start_first_tile)
  `DTQ_ASSERT(ForwardReadsNoSum, (state_q == WalkSum) |-> !forward_q)
  `DTQ_ASSERT(ForwardFromFirstTile,
              start_i && start_forward && !start_first_tile |=> (scan_q == '0))
  `DTQ_ASSERT(ForwardAfterFirstCopy, start_first_tile |=> (scan_q == CgIdxW'(1)))
  `DTQ_COVER(ForwardWalk, (state_q == WalkRead) && forward_q && rd_grant_i)
  `DTQ_COVER(ForwardSparse, start_i && start_forward && (req_i.info.last_cg < start_top))

endmodule
