// =============================================================================
// dtq_group_dec.sv : CG assembly, sign-hiding fix-up and block counts
// =============================================================================

`include "dtq_assert.svh"

module dtq_group_dec
  import dtq_pkg::*;
  import dtq_group_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Block header, taken with the block's first beat
    input  logic         hdr_valid_i,
    output logic         hdr_ready_o,
    input  dtq_blk_hdr_t hdr_i,

    // Decided positions, forward scan order
    input  logic              beat_valid_i,
    output logic              beat_ready_o,
    input  dtq_decided_beat_t beat_i,

    // Decided CGs to the dequantizer
    output logic         tile_valid_o,
    input  logic         tile_ready_i,
    output dtq_cg_tile_t tile_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned Entries = 4;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned EntryCountW = $clog2(Entries + 1);
  localparam int unsigned HdrDepth = Entries + 1;
  localparam int unsigned HdrCountW = $clog2(HdrDepth + 1);

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  logic                           out_of_reset_q;
  logic         [            1:0] quarter_q;
  logic                           expect_first_q;
  logic         [EntryCountW-1:0] used_q;
  logic         [     EntryW-1:0] fill_entry_q;
  logic                           start_ok;
  logic                           beat_accept;
  logic                           cg_start;
  logic                           cg_end;
  logic                           hdr_push_ready;
  logic                           hdr_head_valid;
  dtq_blk_hdr_t                   hdr_head;
  logic                           hdr_pop;
  logic         [  HdrCountW-1:0] hdr_count;
  job_meta_t                      job_meta_q;
  job_meta_t                      in_meta;
  logic         [ CostPointW-1:0] in_fb;
  logic                           tile_pop;
  logic                           first_beat;
  logic                           in_dq;
  logic                           job_dq_q;

  assign in_dq = expect_first_q ? hdr_i.disp.params.q.dq : job_dq_q;

  // Ready depends on registered state only, so nothing from the output reaches the input
  assign start_ok = (used_q != EntryCountW'(Entries)) && (!expect_first_q || hdr_push_ready);
  assign beat_ready_o = out_of_reset_q && ((quarter_q != '0) || start_ok);
  assign hdr_ready_o = out_of_reset_q && expect_first_q && start_ok;
  assign beat_accept = beat_valid_i && beat_ready_o;
  assign cg_start = beat_accept && (quarter_q == '0);
  assign cg_end = beat_accept && (quarter_q == 2'd3);
  assign first_beat = (beat_i.cg_scan == '0) && (beat_i.quarter == '0);
  assign in_fb = cost_point(
      hdr_i.disp.params.hdr.log2w,
      hdr_i.disp.params.hdr.log2h,
      hdr_i.disp.info.max_mag,
      hdr_i.disp.params.q.inv_lambda_exp
  );

  always_comb begin
    // Only the SDH flag travels with the beats
    /* verilator lint_off UNUSEDSIGNAL */
    dtq_job_flags_t flags;
    /* verilator lint_on UNUSEDSIGNAL */
    flags = dtq_job_flags(hdr_i.disp.params.hdr.method, hdr_i.disp.params.hdr.comp,
                          hdr_i.disp.params.hdr.ts);
    in_meta = job_meta_q;
    if (expect_first_q) begin
      in_meta.sdh = flags.sdh;
      in_meta.ds_mant = hdr_i.disp.params.q.dist_scale_mant;
      in_meta.dist_shift = 10'(hdr_i.disp.params.q.dist_scale_exp) +
                           10'(signed'({5'b0, in_fb})) - 10'sd10;
      in_meta.rate_shift = signed'({1'b0, in_fb}) - (CostPointW + 1)'(8);
    end
    in_meta.quarter_last = (quarter_q == 2'd3);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      quarter_q      <= '0;
      expect_first_q <= 1'b1;
      used_q         <= '0;
      fill_entry_q   <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      if (beat_accept) begin
        quarter_q      <= quarter_q + 2'd1;
        expect_first_q <= beat_i.blk_last;
      end
      if (cg_end) begin
        fill_entry_q <= fill_entry_q + EntryW'(1);
      end
      used_q <= used_q + EntryCountW'(cg_start) - EntryCountW'(tile_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_accept) begin
      job_meta_q <= in_meta;
      job_dq_q   <= in_dq;
    end
  end

  dtq_fifo #(
      .Depth(HdrDepth),
      .Width($bits(dtq_blk_hdr_t))
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_accept && expect_first_q),
      .in_ready_o (hdr_push_ready),
      .in_data_i  (hdr_i),
      .out_valid_o(hdr_head_valid),
      .out_ready_i(hdr_pop),
      .out_data_o (hdr_head),
      .count_o    (hdr_count)
  );

  // ---------------------------------------------------------------------------
  // Move costs and the cheapest move of each CG
  // ---------------------------------------------------------------------------
  logic                                    cg_valid;
  cg_moves_t                               cg_moves;
  logic       [ NumMoves-1:0][  MoveW-1:0] cg_cost;
  logic       [BeatItems-1:0][  CoefW-1:0] beat_level;
  logic       [BeatItems-1:0][WeightW-1:0] beat_weight;
  beat_item_t [BeatItems-1:0]              beat_item;
  logic                                    apply_valid;
  // The winner's cost is not needed past the tree
  /* verilator lint_off UNUSEDSIGNAL */
  move_t                                   winner;
  /* verilator lint_on UNUSEDSIGNAL */
  tree_meta_t                              apply_meta;

  always_comb begin
    for (int unsigned i = 0; i < BeatItems; i++) begin
      beat_level[i]          = beat_i.item[i].level;
      beat_weight[i]         = beat_i.item[i].weight;
      beat_item[i].qerr      = beat_i.item[i].qerr;
      beat_item[i].rate_up   = beat_i.item[i].rate_up;
      beat_item[i].rate_down = beat_i.item[i].rate_down;
    end
  end

  dtq_group_cost u_cost (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_accept),
      .quarter_i   (quarter_q),
      .meta_i      (in_meta),
      .level_i     (beat_level),
      .weight_i    (beat_weight),
      .item_i      (beat_item),
      .cg_valid_o  (cg_valid),
      .cg_moves_o  (cg_moves),
      .cost_o      (cg_cost)
  );

  dtq_group_tree u_tree (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cg_valid_i (cg_valid),
      .cg_moves_i (cg_moves),
      .cost_i     (cg_cost),
      .win_valid_o(apply_valid),
      .winner_o   (winner),
      .meta_o     (apply_meta)
  );

  // ---------------------------------------------------------------------------
  // Tile store: one entry per CG from its first beat until the dequantizer takes it
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdW-1:0]                 job;
    logic [CgPosW-1:0]                 cg_x;
    logic [CgPosW-1:0]                 cg_y;
    logic                              blk_first;
    logic                              blk_last;
    logic [CountW-1:0]                 nonzero;
    logic [PosW-1:0]                   last_x;
    logic [PosW-1:0]                   last_y;
    logic [TileCoefs-1:0][CoefW-1:0]   coef;
    logic [TileCoefs-1:0][WeightW-1:0] weight;
    logic [TileCoefs-1:0][CoefW-1:0]   level;
    logic [TileCoefs-1:0][1:0]         state;
  } entry_t;

  entry_t [Entries-1:0] store_q;
  logic   [Entries-1:0] done_q;
  logic   [ EntryW-1:0] apply_entry_q;
  logic   [ EntryW-1:0] read_entry_q;
  logic                 apply_fix;
  logic   [        3:0] apply_raster;
  logic   [  CoefW-1:0] apply_level;
  logic   [ CountW-1:0] apply_nonzero;
  logic   [   PosW-1:0] apply_last_x;
  logic   [   PosW-1:0] apply_last_y;

  // Payload written at intake, fix-up and counts written when the CG is decided
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (beat_accept && (fill_entry_q == EntryW'(e))) begin
        if (quarter_q == '0) begin
          store_q[e].job       <= beat_i.job;
          store_q[e].cg_x      <= beat_i.cg_x;
          store_q[e].cg_y      <= beat_i.cg_y;
          store_q[e].blk_first <= expect_first_q;
        end
        store_q[e].blk_last <= beat_i.blk_last;
        for (int unsigned q = 0; q < 4; q++) begin
          if (quarter_q == 2'(q)) begin
            for (int unsigned i = 0; i < BeatItems; i++) begin
              store_q[e].coef[CgScanRaster[4'(4*q+i)]]   <= beat_i.item[i].coef;
              store_q[e].weight[CgScanRaster[4'(4*q+i)]] <= beat_i.item[i].weight;
              store_q[e].level[CgScanRaster[4'(4*q+i)]]  <= beat_i.item[i].level;
              store_q[e].state[CgScanRaster[4'(4*q+i)]]  <= beat_i.item[i].state;
            end
          end
        end
      end
      if (apply_valid && (apply_entry_q == EntryW'(e))) begin
        store_q[e].nonzero <= apply_nonzero;
        store_q[e].last_x  <= apply_last_x;
        store_q[e].last_y  <= apply_last_y;
        for (int unsigned r = 0; r < TileCoefs; r++) begin
          if (apply_fix && (apply_raster == 4'(r))) begin
            store_q[e].level[r] <= apply_level;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Apply the move and count, in the tile store
  // ---------------------------------------------------------------------------
  logic signed [ CoefW-1:0] old_level;
  logic                     negative;
  logic        [       4:0] cg_nonzero;
  logic        [       3:0] last_raster;
  logic        [CountW-1:0] blk_nonzero_q;
  logic        [  PosW-1:0] blk_last_x_q;
  logic        [  PosW-1:0] blk_last_y_q;

  assign apply_fix = winner.valid;
  assign apply_raster = CgScanRaster[winner.index[MoveIdxW-1:1]];
  assign old_level = store_q[apply_entry_q].level[apply_raster];
  assign negative     = (old_level < 0) ||
                        ((old_level == '0) && store_q[apply_entry_q].coef[apply_raster][CoefW-1]);
  assign last_raster = CgScanRaster[apply_meta.last_pos];

  // Every allowed move keeps the last nonzero position, so only the count changes
  always_comb begin
    apply_level = (negative == winner.index[0]) ? old_level + CoefW'(1) : old_level - CoefW'(1);
    cg_nonzero  = apply_meta.nonzero;
    if (apply_fix && (old_level == '0)) begin
      cg_nonzero = cg_nonzero + 5'd1;
    end else if (apply_fix && (apply_level == '0)) begin
      cg_nonzero = cg_nonzero - 5'd1;
    end
    apply_nonzero = (store_q[apply_entry_q].blk_first ? '0 : blk_nonzero_q) + CountW'(cg_nonzero);
    apply_last_x  = store_q[apply_entry_q].blk_first ? '0 : blk_last_x_q;
    apply_last_y  = store_q[apply_entry_q].blk_first ? '0 : blk_last_y_q;
    if (apply_meta.any_nz) begin
      apply_last_x = {store_q[apply_entry_q].cg_x, last_raster[1:0]};
      apply_last_y = {store_q[apply_entry_q].cg_y, last_raster[3:2]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_entry_q <= '0;
      read_entry_q  <= '0;
      done_q        <= '0;
      blk_nonzero_q <= '0;
      blk_last_x_q  <= '0;
      blk_last_y_q  <= '0;
    end else begin
      if (apply_valid) begin
        apply_entry_q <= apply_entry_q + EntryW'(1);
        blk_nonzero_q <= apply_nonzero;
        blk_last_x_q  <= apply_last_x;
        blk_last_y_q  <= apply_last_y;
      end
      if (tile_pop) begin
        read_entry_q <= read_entry_q + EntryW'(1);
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        if (apply_valid && (apply_entry_q == EntryW'(e))) begin
          done_q[e] <= 1'b1;
        end else if (tile_pop && (read_entry_q == EntryW'(e))) begin
          done_q[e] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  entry_t read_entry;

  assign read_entry   = store_q[read_entry_q];
  assign tile_valid_o = done_q[read_entry_q];
  assign tile_pop     = tile_valid_o && tile_ready_i;
  assign hdr_pop      = tile_pop && read_entry.blk_last;

  always_comb begin
    tile_o               = '0;
    tile_o.job           = read_entry.job;
    tile_o.cg_x          = read_entry.cg_x;
    tile_o.cg_y          = read_entry.cg_y;
    tile_o.blk_first     = read_entry.blk_first;
    tile_o.blk_last      = read_entry.blk_last;
    tile_o.params        = hdr_head.disp.params;
    tile_o.skipped_sumsq = hdr_head.skipped_sumsq;
    tile_o.nonzero       = read_entry.nonzero;
    tile_o.last_x        = read_entry.last_x;
    tile_o.last_y        = read_entry.last_y;
    tile_o.coef          = read_entry.coef;
    tile_o.weight        = read_entry.weight;
    tile_o.level         = read_entry.level;
    tile_o.state         = read_entry.state;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [1:0] prev_state_q;

  // DQ state of the last position of the previous beat, for the chain check
  always_ff @(posedge clk_i) begin
    if (beat_accept) begin
      prev_state_q <= beat_i.item[BeatItems-1].state;
    end
  end

  function automatic logic beat_chain_ok(dtq_decided_t [BeatItems-1:0] item);
    beat_chain_ok = 1'b1;
    for (int unsigned i = 0; i + 1 < BeatItems; i++) begin
      if (item[i].state != next_dq_state(item[i+1].state, item[i+1].level[0])) begin
        beat_chain_ok = 1'b0;
      end
    end
  endfunction

  function automatic logic beat_all_zero(dtq_decided_t [BeatItems-1:0] item);
    beat_all_zero = 1'b1;
    for (int unsigned i = 0; i < BeatItems; i++) begin
      if (item[i].level != '0) begin
        beat_all_zero = 1'b0;
      end
    end
  endfunction

  `DTQ_ASSERT_HANDSHAKE(TileHandshake, tile_valid_o, tile_ready_i, tile_o)
  `DTQ_ASSERT_KNOWN(BeatReadyKnown, beat_ready_o)
  `DTQ_ASSERT_KNOWN(TileValidKnown, tile_valid_o)
  `DTQ_ASSERT(HeaderWithFirstBeat, beat_accept && expect_first_q |-> hdr_valid_i)
  `DTQ_ASSERT(HeaderOnlyWithBeat, hdr_valid_i && hdr_ready_o |-> beat_valid_i)
  `DTQ_ASSERT(FirstBeatWhereExpected, beat_accept |-> (first_beat == expect_first_q))
  `DTQ_ASSERT(QuartersInOrder, beat_accept |-> (beat_i.quarter == quarter_q))
  `DTQ_ASSERT(BlockEndsWithCg, beat_accept && beat_i.blk_last |-> (quarter_q == 2'd3))
  `DTQ_ASSERT(HeaderForEveryTile, tile_valid_o |-> hdr_head_valid)
  `DTQ_ASSERT(HeaderCountInRange, 32'(hdr_count) <= HdrDepth)
  `DTQ_ASSERT(HeaderMatchesJob, tile_valid_o |-> (hdr_head.disp.job == read_entry.job))
  `DTQ_ASSERT(EntriesInRange, 32'(used_q) <= Entries)
  `DTQ_ASSERT(ApplyToFilledEntry, apply_valid |-> !done_q[apply_entry_q])
  `DTQ_ASSERT(FillAwayFromApply, beat_accept && apply_valid |-> (fill_entry_q != apply_entry_q))
  `DTQ_ASSERT(DqStateChain, beat_accept && in_dq |-> beat_chain_ok(beat_i.item))
  `DTQ_ASSERT(DqStateAcrossBeats,
              beat_accept && in_dq && !expect_first_q |-> (prev_state_q == next_dq_state(
              beat_i.item[0].state, beat_i.item[0].level[0])))
  `DTQ_ASSERT(UncodedCgIsZero, beat_accept && !beat_i.cg_coded |-> beat_all_zero(beat_i.item))
  `DTQ_ASSERT(FixKeepsLast,
              apply_valid && apply_fix |-> ((apply_raster != last_raster) || (apply_level != '0)))
  `DTQ_COVER(FixupApplied, apply_valid && apply_fix)
  `DTQ_COVER(FirstToZero, apply_valid && apply_fix && winner.index[0] && (old_level == 16'sd1))
  `DTQ_COVER(TileBackpressure, tile_valid_o && !tile_ready_i)
  `DTQ_COVER(StoreFull, used_q == EntryCountW'(Entries))

endmodule
