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
  // Sizes
  // ---------------------------------------------------------------------------
  // Five entries cover a CG from its first beat to its tile at one CG every
  // two cycles. Every block in the header queue holds an entry, except the
  // one still arriving once its earlier tiles are gone, so the queue needs no
  // more places than entries.
  localparam int unsigned Entries = 5;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned EntryCountW = $clog2(Entries + 1);
  localparam int unsigned HdrDepth = Entries;
  localparam int unsigned HdrCountW = $clog2(HdrDepth + 1);

  typedef logic [EntryW-1:0] entry_idx_t;

  function automatic entry_idx_t next_entry(entry_idx_t entry);
    return (32'(entry) == Entries - 1) ? '0 : entry + EntryW'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  logic                           out_of_reset_q;
  logic                           half_q;
  logic                           expect_first_q;
  logic         [EntryCountW-1:0] used_q;
  entry_idx_t                     fill_entry_q;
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
  assign beat_ready_o = out_of_reset_q && (half_q || start_ok);
  assign hdr_ready_o = out_of_reset_q && expect_first_q && start_ok;
  assign beat_accept = beat_valid_i && beat_ready_o;
  assign cg_start = beat_accept && !half_q;
  assign cg_end = beat_accept && half_q;
  assign first_beat = (beat_i.cg_scan == '0) && !beat_i.half;
  assign in_fb = cost_point(
      hdr_i.disp.params.hdr.log2w,
      hdr_i.disp.params.hdr.log2h,
      hdr_i.disp.info.max_mag,
      hdr_i.disp.params.hdr.joint != JointNone,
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
      in_meta.sdh        = flags.sdh;
      in_meta.ds_mant    = hdr_i.disp.params.q.dist_scale_mant;
      in_meta.dist_shift = cost_dist_shift(10'(hdr_i.disp.params.q.dist_scale_exp), in_fb);
      in_meta.rate_shift = cost_rate_shift(in_fb);
    end
    in_meta.half = half_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      half_q         <= 1'b0;
      expect_first_q <= 1'b1;
      used_q         <= '0;
      fill_entry_q   <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      if (beat_accept) begin
        half_q         <= !half_q;
        expect_first_q <= beat_i.blk_last;
      end
      if (cg_end) begin
        fill_entry_q <= next_entry(fill_entry_q);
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
  logic                                      cg_valid;
  pos_moves_t                                pos_moves;
  tree_meta_t                                cg_meta;
  logic         [BeatItems-1:0][  CoefW-1:0] beat_level;
  logic         [BeatItems-1:0][WeightW-1:0] beat_weight;
  logic         [BeatItems-1:0]              beat_x_neg;
  beat_item_t   [BeatItems-1:0]              beat_item;
  logic                                      apply_valid;
  group_moves_t                              group_moves;
  logic         [NumGroups-1:0]              pick;
  // Only the winner's validity is needed, the pick selects the rest
  /* verilator lint_off UNUSEDSIGNAL */
  move_t                                     winner;
  /* verilator lint_on UNUSEDSIGNAL */
  tree_meta_t                                apply_meta;

  always_comb begin
    for (int unsigned i = 0; i < BeatItems; i++) begin
      beat_level[i]          = beat_i.item[i].level;
      beat_weight[i]         = beat_i.item[i].weight;
      beat_x_neg[i]          = dtq_x_negative(beat_i.item[i].coef, beat_i.item[i].rho);
      beat_item[i].qerr      = beat_i.item[i].qerr;
      beat_item[i].rate_up   = beat_i.item[i].rate_up;
      beat_item[i].rate_down = beat_i.item[i].rate_down;
    end
  end

  dtq_group_cost u_cost (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_accept),
      .meta_i      (in_meta),
      .level_i     (beat_level),
      .weight_i    (beat_weight),
      .item_i      (beat_item),
      .cg_valid_o  (cg_valid),
      .pos_moves_o (pos_moves),
      .meta_o      (cg_meta)
  );

  dtq_group_tree u_tree (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cg_valid_i (cg_valid),
      .pos_moves_i(pos_moves),
      .meta_i     (cg_meta),
      .win_valid_o(apply_valid),
      .group_o    (group_moves),
      .pick_o     (pick),
      .winner_o   (winner),
      .meta_o     (apply_meta)
  );

  // ---------------------------------------------------------------------------
  // Tile store: one entry per CG from its first beat until the dequantizer takes it
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdW-1:0]                   job;
    logic [CgPosW-1:0]                   cg_x;
    logic [CgPosW-1:0]                   cg_y;
    logic                                blk_first;
    logic                                blk_last;
    logic [CountW-1:0]                   nonzero;
    logic [PosW-1:0]                     last_x;
    logic [PosW-1:0]                     last_y;
    logic [TileCoefs-1:0][CoefW-1:0]     coef;
    logic [TileCoefs-1:0][JointRhoW-1:0] rho;
    logic [TileCoefs-1:0]                x_neg;
    logic [TileCoefs-1:0][WeightW-1:0]   weight;
    logic [TileCoefs-1:0][CoefW-1:0]     level;
    logic [TileCoefs-1:0][1:0]           state;
  } entry_t;

  entry_t     [  Entries-1:0] store_q;
  logic       [  Entries-1:0] done_q;
  entry_idx_t                 apply_entry_q;
  entry_idx_t                 read_entry_q;
  logic                       apply_fix;
  logic       [TileCoefs-1:0] apply_at;
  logic       [    CoefW-1:0] apply_level;
  logic       [   CountW-1:0] apply_nonzero;
  logic       [     PosW-1:0] apply_last_x;
  logic       [     PosW-1:0] apply_last_y;

  // Payload written at intake, fix-up and counts written when the CG is decided
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (beat_accept && (fill_entry_q == EntryW'(e))) begin
        if (!half_q) begin
          store_q[e].job       <= beat_i.job;
          store_q[e].cg_x      <= beat_i.cg_x;
          store_q[e].cg_y      <= beat_i.cg_y;
          store_q[e].blk_first <= expect_first_q;
        end
        store_q[e].blk_last <= beat_i.blk_last;
        for (int unsigned h = 0; h < TbCgBeats; h++) begin
          if (half_q == 1'(h)) begin
            for (int unsigned i = 0; i < BeatItems; i++) begin
              store_q[e].coef[CgScanRaster[4'(BeatItems*h+i)]]   <= beat_i.item[i].coef;
              store_q[e].rho[CgScanRaster[4'(BeatItems*h+i)]]    <= beat_i.item[i].rho;
              store_q[e].x_neg[CgScanRaster[4'(BeatItems*h+i)]]  <= beat_x_neg[i];
              store_q[e].weight[CgScanRaster[4'(BeatItems*h+i)]] <= beat_i.item[i].weight;
              store_q[e].level[CgScanRaster[4'(BeatItems*h+i)]]  <= beat_i.item[i].level;
              store_q[e].state[CgScanRaster[4'(BeatItems*h+i)]]  <= beat_i.item[i].state;
            end
          end
        end
      end
      if (apply_valid && (apply_entry_q == EntryW'(e))) begin
        store_q[e].nonzero <= apply_nonzero;
        store_q[e].last_x  <= apply_last_x;
        store_q[e].last_y  <= apply_last_y;
        for (int unsigned r = 0; r < TileCoefs; r++) begin
          if (apply_fix && apply_at[r]) begin
            store_q[e].level[r] <= apply_level;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Apply the move and count, in the cycle of the final pick
  // ---------------------------------------------------------------------------
  // Each group's candidate level is formed from the store while the final
  // compare runs, so only the one-hot pick lies between the compare and the
  // store write.
  logic [TileCoefs-1:0][CoefW-1:0] apply_levels;
  logic [TileCoefs-1:0]            apply_x_neg;
  logic                            apply_first;
  logic [NumGroups-1:0][      3:0] cand_raster;
  logic [NumGroups-1:0][CoefW-1:0] cand_level;
  logic [NumGroups-1:0]            cand_raise;
  logic [NumGroups-1:0]            cand_drop;
  logic                            apply_raise;
  logic                            apply_drop;
  logic [   CountW-1:0]            count_base;
  logic [          3:0]            last_raster;
  logic [   CountW-1:0]            blk_nonzero_q;
  logic [     PosW-1:0]            blk_last_x_q;
  logic [     PosW-1:0]            blk_last_y_q;

  // A raised zero takes the sign of x, kept at intake so that the zero test of
  // the coefficient stays off the pick path
  assign apply_levels = store_q[apply_entry_q].level;
  assign apply_first  = store_q[apply_entry_q].blk_first;
  assign apply_x_neg  = store_q[apply_entry_q].x_neg;

  assign apply_fix    = winner.valid;
  assign last_raster  = CgScanRaster[apply_meta.last_pos];

  always_comb begin
    logic signed [CoefW-1:0] old_level;
    logic                    negative;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      cand_raster[g] = CgScanRaster[group_moves[g].index[MoveIdxW-1:1]];
      old_level = apply_levels[cand_raster[g]];
      negative = (old_level < 0) || ((old_level == '0) && apply_x_neg[cand_raster[g]]);
      cand_level[g]  = (negative == group_moves[g].index[0]) ? old_level + CoefW'(1) :
                                                               old_level - CoefW'(1);
      cand_raise[g] = (old_level == '0);
      cand_drop[g] = (cand_level[g] == '0);
    end
  end

  // Every allowed move keeps the last nonzero position, so only the count changes
  always_comb begin
    apply_at    = '0;
    apply_level = '0;
    apply_raise = 1'b0;
    apply_drop  = 1'b0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (pick[g]) begin
        apply_at[cand_raster[g]] = 1'b1;
      end
      apply_level = apply_level | (pick[g] ? cand_level[g] : '0);
      apply_raise = apply_raise || (pick[g] && cand_raise[g]);
      apply_drop  = apply_drop || (pick[g] && cand_drop[g]);
    end
    count_base = (apply_first ? '0 : blk_nonzero_q) + CountW'(apply_meta.nonzero);
    if (apply_fix && apply_raise) begin
      apply_nonzero = count_base + CountW'(1);
    end else if (apply_fix && apply_drop) begin
      apply_nonzero = count_base - CountW'(1);
    end else begin
      apply_nonzero = count_base;
    end
    apply_last_x = apply_first ? '0 : blk_last_x_q;
    apply_last_y = apply_first ? '0 : blk_last_y_q;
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
        apply_entry_q <= next_entry(apply_entry_q);
        blk_nonzero_q <= apply_nonzero;
        blk_last_x_q  <= apply_last_x;
        blk_last_y_q  <= apply_last_y;
      end
      if (tile_pop) begin
        read_entry_q <= next_entry(read_entry_q);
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
  // The signs of x serve only the fix-up
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t read_entry;
  /* verilator lint_on UNUSEDSIGNAL */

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
    tile_o.rho           = read_entry.rho;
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

  // Zero coefficients of the CG being decided, for the cover of a raise by rho
  logic [TileCoefs-1:0] apply_coef_zero;

  always_comb begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      apply_coef_zero[r] = (store_q[apply_entry_q].coef[r] == '0);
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
  `DTQ_ASSERT(HalvesInOrder, beat_accept |-> (beat_i.half == half_q))
  `DTQ_ASSERT(BlockEndsWithCg, beat_accept && beat_i.blk_last |-> half_q)
  `DTQ_ASSERT(HeaderRoomWithEntry, used_q != EntryCountW'(Entries) |-> hdr_push_ready)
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
  `DTQ_ASSERT(FixKeepsLast, apply_valid && apply_fix |-> !(apply_at[last_raster] && apply_drop))
  `DTQ_ASSERT(FixAtOnePosition, apply_valid && apply_fix |-> $onehot(apply_at))
  `DTQ_ASSERT(
      RaisedZeroSignOfX,
      apply_valid && apply_fix && apply_raise |-> (apply_level[CoefW-1] == |(apply_at & apply_x_neg)))
  `DTQ_COVER(FixupApplied, apply_valid && apply_fix)
  `DTQ_COVER(FixupDrops, apply_valid && apply_fix && apply_drop)
  `DTQ_COVER(FixupRaisesZero, apply_valid && apply_fix && apply_raise)
  `DTQ_COVER(
      FixupRaisesZeroOfRho,
      apply_valid && apply_fix && apply_raise && (|(apply_at & apply_x_neg & apply_coef_zero)))
  `DTQ_COVER(TileBackpressure, tile_valid_o && !tile_ready_i)
  `DTQ_COVER(StoreFull, used_q == EntryCountW'(Entries))

endmodule
