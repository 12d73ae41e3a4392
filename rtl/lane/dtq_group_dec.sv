// =============================================================================
// dtq_group_dec.sv : CG assembly, sign-hiding fix-up and block counts
// =============================================================================

`include "dtq_assert.svh"

module dtq_group_dec
  import dtq_pkg::*;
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
  localparam int unsigned BeatItems = 4;
  localparam int unsigned NumMoves = 2 * TileCoefs;
  localparam int unsigned MoveIdxW = $clog2(NumMoves);
  localparam int unsigned XW = QErrW + 2;
  localparam int unsigned SpW = 16;
  localparam int unsigned ProdW = XW + SpW;
  localparam int unsigned MoveW = CostW + 2;
  localparam int unsigned HdrDepth = 4;
  localparam int unsigned TreeLevels = MoveIdxW;
  localparam logic [MagW-1:0] LevelMaxL = MagW'(LevelMax);

  typedef logic signed [MoveW-1:0] move_cost_t;

  // Diagonal scan inside a CG: raster index 4 * y + x of each scan position
  localparam logic [TileCoefs*4-1:0] ScanToRaster = {
    4'd15,
    4'd11,
    4'd14,
    4'd7,
    4'd10,
    4'd13,
    4'd3,
    4'd6,
    4'd9,
    4'd12,
    4'd2,
    4'd5,
    4'd8,
    4'd1,
    4'd4,
    4'd0
  };

  function automatic logic [3:0] raster_of(logic [3:0] scan);
    return ScanToRaster[scan*4+:4];
  endfunction

  function automatic logic [1:0] next_dq_state(logic [1:0] state, logic parity);
    unique case ({
      state, parity
    })
      3'b000:  return 2'd0;
      3'b001:  return 2'd2;
      3'b010:  return 2'd2;
      3'b011:  return 2'd0;
      3'b100:  return 2'd1;
      3'b101:  return 2'd3;
      3'b110:  return 2'd3;
      default: return 2'd1;
    endcase
  endfunction

  function automatic logic [2:0] log2_floor8(logic [WeightW-1:0] value);
    log2_floor8 = '0;
    for (int unsigned i = 0; i < WeightW; i++) begin
      if (value[i]) begin
        log2_floor8 = 3'(i);
      end
    end
  endfunction

  function automatic logic [4:0] bit_length(logic [MagW-1:0] value);
    bit_length = '0;
    for (int unsigned i = 0; i < MagW; i++) begin
      if (value[i]) begin
        bit_length = 5'(i + 1);
      end
    end
  endfunction

  // Cost binary point, as in the candidate generator
  function automatic logic [CostPointW-1:0] cost_point(logic [2:0] log2w, logic [2:0] log2h,
                                                       logic [MagW-1:0] max_mag,
                                                       logic signed [7:0] inv_lambda_exp);
    logic        [2:0] region_w;
    logic        [2:0] region_h;
    logic signed [9:0] raw;
    region_w = (log2w > 3'd5) ? 3'd5 : log2w;
    region_h = (log2h > 3'd5) ? 3'd5 : log2h;
    raw = 10'sd29 - 10'(signed'({7'b0, region_w})) - 10'(signed'({7'b0, region_h})) -
          10'(signed'({5'b0, bit_length(max_mag)})) * 10'sd2 - 10'(inv_lambda_exp);
    if (raw < 10'sd8) begin
      return CostPointW'(8);
    end else if (raw > 10'sd24) begin
      return CostPointW'(24);
    end
    return CostPointW'(raw);
  endfunction

  // Signed saturating shift into the cost domain
  function automatic move_cost_t shl49s(logic signed [ProdW-1:0] value, logic signed [9:0] shift);
    logic signed [127:0] wide;
    logic signed [127:0] limit;
    limit = (128'sd1 <<< CostW) - 128'sd1;
    if (shift >= 10'sd0) begin
      if (shift >= 10'sd64) begin
        return (value > 0) ? MoveW'(limit) : ((value < 0) ? -MoveW'(limit) : '0);
      end
      wide = 128'(value) <<< shift;
    end else if (shift <= -10'sd64) begin
      wide = (value < 0) ? -128'sd1 : 128'sd0;
    end else begin
      wide = 128'(value) >>> (-shift);
    end
    if (wide > limit) begin
      return MoveW'(limit);
    end else if (wide < -limit) begin
      return -MoveW'(limit);
    end
    return MoveW'(wide);
  endfunction

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdW-1:0]     job;
    logic [CgPosW-1:0]     cg_x;
    logic [CgPosW-1:0]     cg_y;
    logic [1:0]            quarter;
    logic                  cg_coded;
    logic                  blk_first;
    logic                  blk_last;
    logic                  sdh;
    logic                  dq;
    logic [15:0]           ds_mant;
    logic signed [9:0]     dist_shift;
    logic [CostPointW-1:0] rate_shift;
  } beat_meta_t;

  logic                          out_of_reset_q;
  logic                          advance;
  logic                          first_beat;
  logic                          beat_accept;
  logic                          hdr_push_ready;
  logic                          hdr_head_valid;
  dtq_blk_hdr_t                  hdr_head;
  logic                          hdr_pop;
  logic         [           2:0] hdr_count;
  beat_meta_t                    cur_meta_q;
  beat_meta_t                    in_meta;
  logic         [CostPointW-1:0] in_fb;
  logic                          out_valid_q;

  assign advance = !out_valid_q || tile_ready_i;
  assign first_beat = (beat_i.cg_scan == '0) && (beat_i.quarter == '0);
  assign beat_ready_o = out_of_reset_q && advance && (!first_beat || (hdr_valid_i && hdr_push_ready));
  assign hdr_ready_o = out_of_reset_q && advance && beat_valid_i && first_beat && hdr_push_ready;
  assign beat_accept = beat_valid_i && beat_ready_o;
  assign in_fb = cost_point(
      hdr_i.disp.params.hdr.log2w,
      hdr_i.disp.params.hdr.log2h,
      hdr_i.disp.info.max_mag,
      hdr_i.disp.params.q.inv_lambda_exp
  );

  always_comb begin
    in_meta = cur_meta_q;
    if (first_beat) begin
      in_meta.sdh = (hdr_i.disp.params.hdr.method == MethodSdh);
      in_meta.dq = hdr_i.disp.params.q.dq;
      in_meta.ds_mant = hdr_i.disp.params.q.dist_scale_mant;
      in_meta.dist_shift = 10'(hdr_i.disp.params.q.dist_scale_exp) +
                           10'(signed'({5'b0, in_fb})) - 10'sd10;
      in_meta.rate_shift = in_fb - CostPointW'(8);
    end
    in_meta.job       = beat_i.job;
    in_meta.cg_x      = beat_i.cg_x;
    in_meta.cg_y      = beat_i.cg_y;
    in_meta.quarter   = beat_i.quarter;
    in_meta.cg_coded  = beat_i.cg_coded;
    in_meta.blk_first = first_beat;
    in_meta.blk_last  = beat_i.blk_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_accept) begin
      cur_meta_q <= in_meta;
    end
  end

  dtq_fifo #(
      .Depth(HdrDepth),
      .Width($bits(dtq_blk_hdr_t))
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_accept && first_beat),
      .in_ready_o (hdr_push_ready),
      .in_data_i  (hdr_i),
      .out_valid_o(hdr_head_valid),
      .out_ready_i(hdr_pop),
      .out_data_o (hdr_head),
      .count_o    (hdr_count)
  );

  // ---------------------------------------------------------------------------
  // Beat pipeline: move costs of four positions
  // ---------------------------------------------------------------------------
  localparam int unsigned BeatStages = 5;

  logic         [BeatStages-1:0]            bvalid_q;
  beat_meta_t                               bmeta_q        [BeatStages];
  dtq_decided_t [ BeatItems-1:0]            bitem_q        [BeatStages];
  logic         [ BeatItems-1:0][      2:0] b1_log2w;
  logic         [ BeatItems-1:0][     15:0] b2_wsq_q;
  logic         [ BeatItems-1:0][      2:0] b2_log2w_q;
  logic         [ BeatItems-1:0][  SpW-1:0] b3_sp_q;
  logic         [ BeatItems-1:0][      2:0] b3_log2w_q;
  logic         [ BeatItems-1:0][ProdW-1:0] b4_up_q;
  logic         [ BeatItems-1:0][ProdW-1:0] b4_down_q;
  logic         [ BeatItems-1:0][      2:0] b4_log2w_q;
  logic         [ BeatItems-1:0][MoveW-1:0] b5_dist_up_q;
  logic         [ BeatItems-1:0][MoveW-1:0] b5_dist_down_q;
  logic         [ BeatItems-1:0][MoveW-1:0] b5_rate_up_q;
  logic         [ BeatItems-1:0][MoveW-1:0] b5_rate_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= '0;
    end else if (advance) begin
      bvalid_q <= {bvalid_q[BeatStages-2:0], beat_accept};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (beat_accept) begin
        bmeta_q[0] <= in_meta;
        bitem_q[0] <= beat_i.item;
      end
      for (int unsigned k = 1; k < BeatStages; k++) begin
        if (bvalid_q[k-1]) begin
          bmeta_q[k] <= bmeta_q[k-1];
          bitem_q[k] <= bitem_q[k-1];
        end
      end
    end
  end

  for (genvar i = 0; i < BeatItems; i++) begin : gen_beat_item
    logic [WeightW-1:0] weight;
    logic [WeightW-1:0] wnorm;
    logic signed [XW-1:0] x_up;
    logic signed [XW-1:0] x_down;
    logic signed [9:0] shift;

    assign weight      = (bitem_q[0][i].weight == '0) ? WeightW'(1) : bitem_q[0][i].weight;
    assign b1_log2w[i] = log2_floor8(weight);
    assign wnorm       = weight << (3'd7 - b1_log2w[i]);
    assign x_up        = XW'(1 << 12) - (XW'(bitem_q[2][i].qerr) <<< 1);
    assign x_down      = XW'(1 << 12) + (XW'(bitem_q[2][i].qerr) <<< 1);
    assign shift       = bmeta_q[3].dist_shift + 10'(signed'({6'b0, b4_log2w_q[i], 1'b0}));

    always_ff @(posedge clk_i) begin
      if (advance) begin
        if (bvalid_q[0]) begin
          b2_wsq_q[i]   <= wnorm * wnorm;
          b2_log2w_q[i] <= b1_log2w[i];
        end
        if (bvalid_q[1]) begin
          b3_sp_q[i]    <= SpW'((32'(b2_wsq_q[i]) * 32'(bmeta_q[1].ds_mant)) >> 16);
          b3_log2w_q[i] <= b2_log2w_q[i];
        end
        if (bvalid_q[2]) begin
          b4_up_q[i]    <= ProdW'(x_up * $signed({1'b0, b3_sp_q[i]}));
          b4_down_q[i]  <= ProdW'(x_down * $signed({1'b0, b3_sp_q[i]}));
          b4_log2w_q[i] <= b3_log2w_q[i];
        end
        if (bvalid_q[3]) begin
          b5_dist_up_q[i]   <= shl49s(b4_up_q[i], shift);
          b5_dist_down_q[i] <= shl49s(b4_down_q[i], shift);
          b5_rate_up_q[i]   <= MoveW'(bitem_q[3][i].rate_up) <<< bmeta_q[3].rate_shift;
          b5_rate_down_q[i] <= MoveW'(bitem_q[3][i].rate_down) <<< bmeta_q[3].rate_shift;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CG assembly
  // ---------------------------------------------------------------------------
  logic                                      cg_valid_q;
  beat_meta_t                                cg_meta_q;
  dtq_decided_t [  TileCoefs-1:0]            cg_item_q;
  logic         [  TileCoefs-1:0][MoveW-1:0] cg_cost_up_q;
  logic         [  TileCoefs-1:0][MoveW-1:0] cg_cost_down_q;
  dtq_decided_t [3*BeatItems-1:0]            asm_item_q;
  logic         [3*BeatItems-1:0][MoveW-1:0] asm_up_q;
  logic         [3*BeatItems-1:0][MoveW-1:0] asm_down_q;
  logic                                      asm_first_q;
  logic                                      beat_done;
  logic         [  BeatItems-1:0][MoveW-1:0] beat_cost_up;
  logic         [  BeatItems-1:0][MoveW-1:0] beat_cost_down;

  assign beat_done = bvalid_q[BeatStages-1];

  always_comb begin
    for (int unsigned i = 0; i < BeatItems; i++) begin
      beat_cost_up[i]   = b5_dist_up_q[i] + b5_rate_up_q[i];
      beat_cost_down[i] = b5_dist_down_q[i] + b5_rate_down_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_valid_q <= 1'b0;
    end else if (advance) begin
      cg_valid_q <= beat_done && (bmeta_q[BeatStages-1].quarter == 2'd3);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && beat_done) begin
      if (bmeta_q[BeatStages-1].quarter == 2'd3) begin
        cg_meta_q           <= bmeta_q[BeatStages-1];
        cg_meta_q.blk_first <= asm_first_q;
        cg_item_q           <= {bitem_q[BeatStages-1], asm_item_q};
        cg_cost_up_q        <= {beat_cost_up, asm_up_q};
        cg_cost_down_q      <= {beat_cost_down, asm_down_q};
      end else begin
        asm_item_q[bmeta_q[BeatStages-1].quarter*BeatItems+:BeatItems] <= bitem_q[BeatStages-1];
        asm_up_q[bmeta_q[BeatStages-1].quarter*BeatItems+:BeatItems]   <= beat_cost_up;
        asm_down_q[bmeta_q[BeatStages-1].quarter*BeatItems+:BeatItems] <= beat_cost_down;
      end
      if (bmeta_q[BeatStages-1].quarter == '0) begin
        asm_first_q <= bmeta_q[BeatStages-1].blk_first;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Parity check and allowed moves
  // ---------------------------------------------------------------------------
  logic [TileCoefs-1:0]           nz;
  logic [          3:0]           first_pos;
  logic [          3:0]           second_pos;
  logic [          3:0]           last_pos;
  logic                           any_nz;
  logic                           has_second;
  logic                           parity;
  logic                           need_fix;
  logic                           case_b;
  logic [ NumMoves-1:0]           allowed;
  logic [TileCoefs-1:0][MagW-1:0] mag;

  always_comb begin
    first_pos  = '0;
    second_pos = '0;
    last_pos   = '0;
    any_nz     = 1'b0;
    has_second = 1'b0;
    parity     = 1'b0;
    for (int i = TileCoefs - 1; i >= 0; i--) begin
      logic signed [CoefW-1:0] level;
      level  = cg_item_q[i].level;
      mag[i] = (level < 0) ? MagW'(-level) : MagW'(level);
      nz[i]  = (level != '0);
      parity = parity ^ level[0];
    end
    for (int i = TileCoefs - 1; i >= 0; i--) begin
      if (nz[i]) begin
        second_pos = first_pos;
        has_second = any_nz;
        first_pos  = 4'(i);
        any_nz     = 1'b1;
      end
    end
    for (int unsigned i = 0; i < TileCoefs; i++) begin
      if (nz[i]) begin
        last_pos = 4'(i);
      end
    end
  end

  // The hidden sign is negative for an odd sum, so a mismatch is a sign that differs from parity
  assign need_fix = cg_meta_q.sdh && any_nz && ((5'(last_pos) - 5'(first_pos)) > 5'd3) &&
                    (parity != cg_item_q[first_pos].level[CoefW-1]);
  assign case_b   = has_second && ((5'(last_pos) - 5'(second_pos)) > 5'd3) &&
                    (cg_item_q[second_pos].level[CoefW-1] == !parity);

  always_comb begin
    for (int unsigned i = 0; i < TileCoefs; i++) begin
      logic between;
      between = (4'(i) > first_pos) && (4'(i) < last_pos);
      allowed[2*i] = need_fix && (nz[i] ? (mag[i] < LevelMaxL) : between);
      allowed[2*i+1] = need_fix && nz[i] &&
                       ((mag[i] >= MagW'(2)) ||
                        ((4'(i) != last_pos) && ((4'(i) != first_pos) || case_b)));
    end
  end

  // DQ states follow the levels in decoding order, across CGs too
  logic       state_chain_ok;
  logic [1:0] entry_state;
  logic [1:0] prev_top_state_q;

  always_ff @(posedge clk_i) begin
    if (advance && cg_valid_q) begin
      prev_top_state_q <= cg_item_q[TileCoefs-1].state;
    end
  end

  always_comb begin
    state_chain_ok = 1'b1;
    entry_state    = next_dq_state(cg_item_q[0].state, cg_item_q[0].level[0]);
    for (int unsigned i = 0; i + 1 < TileCoefs; i++) begin
      if (cg_item_q[i].state != next_dq_state(cg_item_q[i+1].state, cg_item_q[i+1].level[0])) begin
        state_chain_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cheapest move: compare tree, lower index wins ties
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic [MoveIdxW-1:0] index;
    logic [MoveW-1:0]    cost;
  } move_t;

  localparam int unsigned TreeStages = TreeLevels + 1;

  logic         [TreeStages-1:0] tvalid_q;
  beat_meta_t                    tmeta_q  [TreeStages];
  dtq_decided_t [ TileCoefs-1:0] titem_q  [TreeStages];
  move_t        [  NumMoves-1:0] tmove_q  [TreeStages];

  function automatic move_t better(move_t left, move_t right);
    if (right.valid && (!left.valid || (move_cost_t'(right.cost) < move_cost_t'(left.cost)))) begin
      return right;
    end
    return left;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= '0;
    end else if (advance) begin
      tvalid_q <= {tvalid_q[TreeStages-2:0], cg_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (cg_valid_q) begin
        tmeta_q[0] <= cg_meta_q;
        titem_q[0] <= cg_item_q;
        for (int unsigned i = 0; i < TileCoefs; i++) begin
          tmove_q[0][2*i] <= '{
              valid: allowed[2*i],
              index: MoveIdxW'(2 * i),
              cost: cg_cost_up_q[i]
          };
          tmove_q[0][2*i+1] <= '{
              valid: allowed[2*i+1],
              index: MoveIdxW'(2 * i + 1),
              cost: cg_cost_down_q[i]
          };
        end
      end
      for (int unsigned k = 1; k < TreeStages; k++) begin
        if (tvalid_q[k-1]) begin
          tmeta_q[k] <= tmeta_q[k-1];
          titem_q[k] <= titem_q[k-1];
          tmove_q[k] <= '0;
          for (int unsigned j = 0; j < (NumMoves >> k); j++) begin
            tmove_q[k][j] <= better(tmove_q[k-1][2*j], tmove_q[k-1][2*j+1]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Apply the move, count, reorder to raster
  // ---------------------------------------------------------------------------
  // The winner's cost and the beat-only fields are not needed past the tree
  /* verilator lint_off UNUSEDSIGNAL */
  move_t                        winner;
  beat_meta_t                   apply_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  dtq_decided_t [TileCoefs-1:0] final_item;
  logic         [          4:0] cg_nonzero;
  logic         [          3:0] cg_last_pos;
  logic                         cg_any;
  dtq_cg_tile_t                 tile_q;
  dtq_cg_tile_t                 tile_next;
  logic         [   CountW-1:0] blk_nonzero_q;
  logic         [     PosW-1:0] blk_last_x_q;
  logic         [     PosW-1:0] blk_last_y_q;
  logic                         apply_valid;

  assign winner      = tmove_q[TreeStages-1][0];
  assign apply_valid = tvalid_q[TreeStages-1];
  assign apply_meta  = tmeta_q[TreeStages-1];

  always_comb begin
    logic        [      3:0] pos;
    logic signed [CoefW-1:0] level;
    logic                    negative;
    final_item = titem_q[TreeStages-1];
    pos        = winner.index[MoveIdxW-1:1];
    level      = '0;
    negative   = 1'b0;
    if (winner.valid) begin
      level    = final_item[pos].level;
      negative = (level < 0) || ((level == '0) && final_item[pos].coef[CoefW-1]);
      if (winner.index[0] == 1'b0) begin
        final_item[pos].level = negative ? level - CoefW'(1) : level + CoefW'(1);
      end else begin
        final_item[pos].level = negative ? level + CoefW'(1) : level - CoefW'(1);
      end
    end
    cg_nonzero  = '0;
    cg_last_pos = '0;
    cg_any      = 1'b0;
    for (int unsigned i = 0; i < TileCoefs; i++) begin
      if (final_item[i].level != '0) begin
        cg_nonzero  = cg_nonzero + 5'd1;
        cg_last_pos = 4'(i);
        cg_any      = 1'b1;
      end
    end
  end

  always_comb begin
    logic [3:0] raster;
    tile_next               = '0;
    tile_next.job           = apply_meta.job;
    tile_next.cg_x          = apply_meta.cg_x;
    tile_next.cg_y          = apply_meta.cg_y;
    tile_next.blk_first     = apply_meta.blk_first;
    tile_next.blk_last      = apply_meta.blk_last;
    tile_next.params        = hdr_head.disp.params;
    tile_next.skipped_sumsq = hdr_head.skipped_sumsq;
    for (int unsigned i = 0; i < TileCoefs; i++) begin
      raster                   = raster_of(4'(i));
      tile_next.coef[raster]   = final_item[i].coef;
      tile_next.weight[raster] = final_item[i].weight;
      tile_next.level[raster]  = final_item[i].level;
      tile_next.state[raster]  = final_item[i].state;
    end
    tile_next.nonzero = (apply_meta.blk_first ? '0 : blk_nonzero_q) + CountW'(cg_nonzero);
    tile_next.last_x  = apply_meta.blk_first ? '0 : blk_last_x_q;
    tile_next.last_y  = apply_meta.blk_first ? '0 : blk_last_y_q;
    if (cg_any) begin
      raster           = raster_of(cg_last_pos);
      tile_next.last_x = {apply_meta.cg_x, raster[1:0]};
      tile_next.last_y = {apply_meta.cg_y, raster[3:2]};
    end
  end

  assign hdr_pop = advance && apply_valid && apply_meta.blk_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      blk_nonzero_q <= '0;
      blk_last_x_q  <= '0;
      blk_last_y_q  <= '0;
    end else if (advance) begin
      out_valid_q <= apply_valid;
      if (apply_valid) begin
        blk_nonzero_q <= tile_next.nonzero;
        blk_last_x_q  <= tile_next.last_x;
        blk_last_y_q  <= tile_next.last_y;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && apply_valid) begin
      tile_q <= tile_next;
    end
  end

  assign tile_valid_o = out_valid_q;
  assign tile_o       = tile_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_HANDSHAKE(TileHandshake, tile_valid_o, tile_ready_i, tile_o)
  `DTQ_ASSERT_KNOWN(BeatReadyKnown, beat_ready_o)
  `DTQ_ASSERT(HeaderForEveryTile, apply_valid |-> hdr_head_valid)
  `DTQ_ASSERT(HeaderCountInRange, 32'(hdr_count) <= HdrDepth)
  `DTQ_ASSERT(HeaderMatchesJob, apply_valid |-> (hdr_head.disp.job == apply_meta.job))
  `DTQ_ASSERT(DqStateChain, cg_valid_q && cg_meta_q.dq |-> state_chain_ok)
  `DTQ_ASSERT(
      DqStateAcrossCgs,
      cg_valid_q && cg_meta_q.dq && !cg_meta_q.blk_first |-> (prev_top_state_q == entry_state))
  `DTQ_ASSERT(UncodedCgIsZero, cg_valid_q && !cg_meta_q.cg_coded |-> !any_nz)
  `DTQ_ASSERT(FixupMovesExist, cg_valid_q && need_fix |-> (allowed != '0))
  `DTQ_ASSERT(QuartersInOrder,
              beat_accept && !first_beat |-> (beat_i.quarter == cur_meta_q.quarter + 2'd1))
  `DTQ_COVER(FixupApplied, apply_valid && winner.valid)
  `DTQ_COVER(
      FirstToZero,
      apply_valid && winner.valid && winner.index[0] && (titem_q[TreeStages-1][winner.index[MoveIdxW-1:1]].level == 16'sd1))
  `DTQ_COVER(TileBackpressure, tile_valid_o && !tile_ready_i)

endmodule
