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
  localparam int unsigned BeatMoves = 2 * BeatItems;
  localparam int unsigned NumMoves = 2 * TileCoefs;
  localparam int unsigned MoveIdxW = $clog2(NumMoves);
  localparam int unsigned XW = QErrW + 2;
  localparam int unsigned SpW = 16;
  localparam int unsigned ProdW = XW + SpW;
  localparam int unsigned MoveW = CostW + 2;
  localparam int unsigned Entries = 4;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned EntryCountW = $clog2(Entries + 1);
  localparam int unsigned HdrDepth = Entries + 1;
  localparam int unsigned HdrCountW = $clog2(HdrDepth + 1);
  localparam int unsigned FbMax = 24;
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
    if (raw < 10'sd0) begin
      return '0;
    end else if (raw > 10'(FbMax)) begin
      return CostPointW'(FbMax);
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

  // Rate change into the cost domain: left shift, or a flooring right shift below 8 bits
  function automatic move_cost_t rate_conv(logic signed [RateW-1:0] rate,
                                           logic signed [CostPointW:0] shift);
    if (shift < 0) begin
      return MoveW'(rate) >>> (-shift);
    end
    return MoveW'(rate) <<< shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       quarter_last;
    logic                       sdh;
    logic [15:0]                ds_mant;
    logic signed [9:0]          dist_shift;
    logic signed [CostPointW:0] rate_shift;
  } job_meta_t;

  typedef struct packed {
    logic                       quarter_last;
    logic signed [9:0]          dist_shift;
    logic signed [CostPointW:0] rate_shift;
  } shift_meta_t;

  typedef struct packed {
    logic signed [QErrW-1:0] qerr;
    logic signed [RateW-1:0] rate_up;
    logic signed [RateW-1:0] rate_down;
  } beat_item_t;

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
    in_meta = job_meta_q;
    if (expect_first_q) begin
      in_meta.sdh = (hdr_i.disp.params.hdr.method == MethodSdh);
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
  logic                 apply_valid;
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
              store_q[e].coef[raster_of(4'(4*q+i))]   <= beat_i.item[i].coef;
              store_q[e].weight[raster_of(4'(4*q+i))] <= beat_i.item[i].weight;
              store_q[e].level[raster_of(4'(4*q+i))]  <= beat_i.item[i].level;
              store_q[e].state[raster_of(4'(4*q+i))]  <= beat_i.item[i].state;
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
  // CG summary: flags of the levels, gathered at intake
  // ---------------------------------------------------------------------------
  logic [TileCoefs-1:0] sum_nz_q;
  logic [TileCoefs-1:0] sum_neg_q;
  logic [TileCoefs-1:0] sum_big_q;
  logic [TileCoefs-1:0] sum_top_q;
  logic [TileCoefs-1:0] sum_odd_q;

  always_ff @(posedge clk_i) begin
    logic signed [CoefW-1:0] level;
    logic        [ MagW-1:0] mag;
    if (beat_accept) begin
      for (int unsigned q = 0; q < 4; q++) begin
        if (quarter_q == 2'(q)) begin
          for (int unsigned i = 0; i < BeatItems; i++) begin
            level = beat_i.item[i].level;
            mag   = (level < 0) ? MagW'(-level) : MagW'(level);
            sum_nz_q[4*q+i]  <= (level != '0);
            sum_neg_q[4*q+i] <= level[CoefW-1];
            sum_big_q[4*q+i] <= (mag >= MagW'(2));
            sum_top_q[4*q+i] <= (mag >= LevelMaxL);
            sum_odd_q[4*q+i] <= level[0];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat pipeline: move costs of four positions, and the CG's allowed moves
  // ---------------------------------------------------------------------------
  // Stage 1: intake register
  logic                                    b1_valid_q;
  job_meta_t                               b1_meta_q;
  beat_item_t [BeatItems-1:0]              b1_item_q;
  logic       [BeatItems-1:0][WeightW-1:0] b1_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= beat_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_accept) begin
      b1_meta_q <= in_meta;
      for (int unsigned i = 0; i < BeatItems; i++) begin
        b1_item_q[i].qerr      <= beat_i.item[i].qerr;
        b1_item_q[i].rate_up   <= beat_i.item[i].rate_up;
        b1_item_q[i].rate_down <= beat_i.item[i].rate_down;
        b1_weight_q[i]         <= beat_i.item[i].weight;
      end
    end
  end

  // Stage 2: normalized weight squared, first, second and last nonzero
  typedef struct packed {
    logic [3:0] first_pos;
    logic [3:0] second_pos;
    logic [3:0] last_pos;
    logic       any_nz;
    logic       has_second;
    logic       parity;
    logic       neg_first;
    logic       neg_second;
    logic [4:0] nonzero;
  } cg_scan_t;

  logic                             b2_valid_q;
  job_meta_t                        b2_meta_q;
  beat_item_t [BeatItems-1:0]       b2_item_q;
  logic       [BeatItems-1:0][15:0] b2_wsq_q;
  logic       [BeatItems-1:0][ 2:0] b2_log2w_q;
  cg_scan_t                         b2_scan_q;
  logic       [TileCoefs-1:0]       b2_nz_q;
  logic       [TileCoefs-1:0]       b2_big_q;
  logic       [TileCoefs-1:0]       b2_top_q;
  cg_scan_t                         b1_scan;

  // The summary is complete in the cycle after the CG's last beat
  always_comb begin
    b1_scan = '0;
    b1_scan.parity = ^sum_odd_q;
    for (int i = TileCoefs - 1; i >= 0; i--) begin
      if (sum_nz_q[i]) begin
        b1_scan.second_pos = b1_scan.first_pos;
        b1_scan.has_second = b1_scan.any_nz;
        b1_scan.first_pos  = 4'(i);
        b1_scan.any_nz     = 1'b1;
      end
    end
    for (int unsigned i = 0; i < TileCoefs; i++) begin
      if (sum_nz_q[i]) begin
        b1_scan.last_pos = 4'(i);
        b1_scan.nonzero  = b1_scan.nonzero + 5'd1;
      end
    end
    b1_scan.neg_first  = sum_neg_q[b1_scan.first_pos];
    b1_scan.neg_second = sum_neg_q[b1_scan.second_pos];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
    end else begin
      b2_valid_q <= b1_valid_q;
    end
  end

  for (genvar i = 0; i < BeatItems; i++) begin : gen_b2
    logic [WeightW-1:0] weight;
    logic [WeightW-1:0] wnorm;
    logic [        2:0] log2w;

    assign weight = (b1_weight_q[i] == '0) ? WeightW'(1) : b1_weight_q[i];
    assign log2w  = log2_floor8(weight);
    assign wnorm  = weight << (3'd7 - log2w);

    always_ff @(posedge clk_i) begin
      if (b1_valid_q) begin
        b2_wsq_q[i]   <= wnorm * wnorm;
        b2_log2w_q[i] <= log2w;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b1_valid_q) begin
      b2_meta_q <= b1_meta_q;
      b2_item_q <= b1_item_q;
      if (b1_meta_q.quarter_last) begin
        b2_scan_q <= b1_scan;
        b2_nz_q   <= sum_nz_q;
        b2_big_q  <= sum_big_q;
        b2_top_q  <= sum_top_q;
      end
    end
  end

  // Stage 3: position scale and the CG's allowed moves
  typedef struct packed {
    logic [3:0]          last_pos;
    logic                any_nz;
    logic [4:0]          nonzero;
    logic [NumMoves-1:0] allowed;
  } cg_moves_t;

  logic                                 b3_valid_q;
  shift_meta_t                          b3_meta_q;
  beat_item_t  [BeatItems-1:0]          b3_item_q;
  logic        [BeatItems-1:0][SpW-1:0] b3_sp_q;
  logic        [BeatItems-1:0][    2:0] b3_log2w_q;
  cg_moves_t                            b3_moves_q;
  cg_moves_t                            b2_moves;
  logic                                 b2_need_fix;
  logic                                 b2_case_b;

  // The hidden sign is negative for an odd sum, so a mismatch is a sign that differs from parity
  assign b2_need_fix = b2_meta_q.sdh && b2_scan_q.any_nz &&
                       ((5'(b2_scan_q.last_pos) - 5'(b2_scan_q.first_pos)) > 5'd3) &&
                       (b2_scan_q.parity != b2_scan_q.neg_first);
  assign b2_case_b   = b2_scan_q.has_second &&
                       ((5'(b2_scan_q.last_pos) - 5'(b2_scan_q.second_pos)) > 5'd3) &&
                       (b2_scan_q.neg_second == !b2_scan_q.parity);

  always_comb begin
    logic between;
    b2_moves          = '0;
    b2_moves.last_pos = b2_scan_q.last_pos;
    b2_moves.any_nz   = b2_scan_q.any_nz;
    b2_moves.nonzero  = b2_scan_q.nonzero;
    for (int unsigned i = 0; i < TileCoefs; i++) begin
      between = (4'(i) > b2_scan_q.first_pos) && (4'(i) < b2_scan_q.last_pos);
      b2_moves.allowed[2*i] = b2_need_fix && (b2_nz_q[i] ? !b2_top_q[i] : between);
      b2_moves.allowed[2*i+1] = b2_need_fix && b2_nz_q[i] &&
                                (b2_big_q[i] || ((4'(i) != b2_scan_q.last_pos) &&
                                 ((4'(i) != b2_scan_q.first_pos) || b2_case_b)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b3_valid_q <= 1'b0;
    end else begin
      b3_valid_q <= b2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b2_valid_q) begin
      b3_meta_q <= '{
          quarter_last: b2_meta_q.quarter_last,
          dist_shift: b2_meta_q.dist_shift,
          rate_shift: b2_meta_q.rate_shift
      };
      b3_item_q <= b2_item_q;
      b3_log2w_q <= b2_log2w_q;
      if (b2_meta_q.quarter_last) begin
        b3_moves_q <= b2_moves;
      end
      for (int unsigned i = 0; i < BeatItems; i++) begin
        b3_sp_q[i] <= SpW'((32'(b2_wsq_q[i]) * 32'(b2_meta_q.ds_mant)) >> 16);
      end
    end
  end

  // Stage 4: distortion products
  logic                                   b4_valid_q;
  shift_meta_t                            b4_meta_q;
  logic        [BeatItems-1:0][RateW-1:0] b4_rate_up_q;
  logic        [BeatItems-1:0][RateW-1:0] b4_rate_down_q;
  logic        [BeatItems-1:0][ProdW-1:0] b4_up_q;
  logic        [BeatItems-1:0][ProdW-1:0] b4_down_q;
  logic        [BeatItems-1:0][      2:0] b4_log2w_q;
  cg_moves_t                              b4_moves_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b4_valid_q <= 1'b0;
    end else begin
      b4_valid_q <= b3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    logic signed [XW-1:0] x_up;
    logic signed [XW-1:0] x_down;
    if (b3_valid_q) begin
      b4_meta_q  <= b3_meta_q;
      b4_log2w_q <= b3_log2w_q;
      if (b3_meta_q.quarter_last) begin
        b4_moves_q <= b3_moves_q;
      end
      for (int unsigned i = 0; i < BeatItems; i++) begin
        x_up   = XW'(1 << 12) - (XW'(b3_item_q[i].qerr) <<< 1);
        x_down = XW'(1 << 12) + (XW'(b3_item_q[i].qerr) <<< 1);
        b4_up_q[i]        <= ProdW'(x_up * $signed({1'b0, b3_sp_q[i]}));
        b4_down_q[i]      <= ProdW'(x_down * $signed({1'b0, b3_sp_q[i]}));
        b4_rate_up_q[i]   <= b3_item_q[i].rate_up;
        b4_rate_down_q[i] <= b3_item_q[i].rate_down;
      end
    end
  end

  // Stage 5: shifts into the cost domain
  logic                                 b5_valid_q;
  logic                                 b5_last_q;
  logic      [          1:0]            b5_quarter_q;
  logic      [BeatItems-1:0][MoveW-1:0] b5_dist_up_q;
  logic      [BeatItems-1:0][MoveW-1:0] b5_dist_down_q;
  logic      [BeatItems-1:0][MoveW-1:0] b5_rate_up_q;
  logic      [BeatItems-1:0][MoveW-1:0] b5_rate_down_q;
  cg_moves_t                            b5_moves_q;
  logic      [          1:0]            b4_quarter_q;
  logic      [          1:0]            b3_quarter_q;
  logic      [          1:0]            b2_quarter_q;
  logic      [          1:0]            b1_quarter_q;

  // Quarter of each beat in flight, for the cost assembly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b5_valid_q   <= 1'b0;
      b1_quarter_q <= '0;
      b2_quarter_q <= '0;
      b3_quarter_q <= '0;
      b4_quarter_q <= '0;
      b5_quarter_q <= '0;
    end else begin
      b5_valid_q <= b4_valid_q;
      if (beat_accept) begin
        b1_quarter_q <= quarter_q;
      end
      b2_quarter_q <= b1_quarter_q;
      b3_quarter_q <= b2_quarter_q;
      b4_quarter_q <= b3_quarter_q;
      b5_quarter_q <= b4_quarter_q;
    end
  end

  for (genvar i = 0; i < BeatItems; i++) begin : gen_b5
    logic signed [9:0] shift;

    assign shift = b4_meta_q.dist_shift + 10'(signed'({6'b0, b4_log2w_q[i], 1'b0}));

    always_ff @(posedge clk_i) begin
      if (b4_valid_q) begin
        b5_dist_up_q[i]   <= shl49s(b4_up_q[i], shift);
        b5_dist_down_q[i] <= shl49s(b4_down_q[i], shift);
        b5_rate_up_q[i]   <= rate_conv(b4_rate_up_q[i], b4_meta_q.rate_shift);
        b5_rate_down_q[i] <= rate_conv(b4_rate_down_q[i], b4_meta_q.rate_shift);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b4_valid_q) begin
      b5_last_q <= b4_meta_q.quarter_last;
      if (b4_meta_q.quarter_last) begin
        b5_moves_q <= b4_moves_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CG assembly of the move costs
  // ---------------------------------------------------------------------------
  logic                                   cg_valid_q;
  cg_moves_t                              cg_moves_q;
  logic      [  BeatMoves-1:0][MoveW-1:0] beat_cost;
  logic      [3*BeatMoves-1:0][MoveW-1:0] asm_cost_q;
  logic      [  BeatMoves-1:0][MoveW-1:0] cg_last_cost_q;

  always_comb begin
    for (int unsigned i = 0; i < BeatItems; i++) begin
      beat_cost[2*i]   = b5_dist_up_q[i] + b5_rate_up_q[i];
      beat_cost[2*i+1] = b5_dist_down_q[i] + b5_rate_down_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_valid_q <= 1'b0;
    end else begin
      cg_valid_q <= b5_valid_q && b5_last_q;
    end
  end

  // The first three quarters are read by the tree one cycle after the last one, before the
  // next CG's first quarter can overwrite them, because the pipeline never stalls.
  always_ff @(posedge clk_i) begin
    if (b5_valid_q) begin
      for (int unsigned q = 0; q < 3; q++) begin
        if (b5_quarter_q == 2'(q)) begin
          asm_cost_q[q*BeatMoves+:BeatMoves] <= beat_cost;
        end
      end
      if (b5_last_q) begin
        cg_last_cost_q <= beat_cost;
        cg_moves_q     <= b5_moves_q;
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

  // Per-CG fields needed when the move is applied
  typedef struct packed {
    logic [3:0] last_pos;
    logic       any_nz;
    logic [4:0] nonzero;
  } tree_meta_t;

  function automatic move_t better(move_t left, move_t right);
    if (right.valid && (!left.valid || (move_cost_t'(right.cost) < move_cost_t'(left.cost)))) begin
      return right;
    end
    return left;
  endfunction

  move_t      [NumMoves-1:0] leaf;
  logic       [         4:0] tvalid_q;
  tree_meta_t [         4:0] tmeta_q;
  move_t      [        15:0] t1_q;
  move_t      [         7:0] t2_q;
  move_t      [         3:0] t3_q;
  move_t      [         1:0] t4_q;
  move_t                     t5_q;

  always_comb begin
    for (int unsigned m = 0; m < NumMoves; m++) begin
      leaf[m].valid = cg_moves_q.allowed[m];
      leaf[m].index = MoveIdxW'(m);
      leaf[m].cost  = (m < 3 * BeatMoves) ? asm_cost_q[m] : cg_last_cost_q[m-3*BeatMoves];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= '0;
    end else begin
      tvalid_q <= {tvalid_q[3:0], cg_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (cg_valid_q) begin
      tmeta_q[0] <= '{
          last_pos: cg_moves_q.last_pos,
          any_nz: cg_moves_q.any_nz,
          nonzero: cg_moves_q.nonzero
      };
      for (int unsigned j = 0; j < 16; j++) begin
        t1_q[j] <= better(leaf[2*j], leaf[2*j+1]);
      end
    end
    if (tvalid_q[0]) begin
      tmeta_q[1] <= tmeta_q[0];
      for (int unsigned j = 0; j < 8; j++) begin
        t2_q[j] <= better(t1_q[2*j], t1_q[2*j+1]);
      end
    end
    if (tvalid_q[1]) begin
      tmeta_q[2] <= tmeta_q[1];
      for (int unsigned j = 0; j < 4; j++) begin
        t3_q[j] <= better(t2_q[2*j], t2_q[2*j+1]);
      end
    end
    if (tvalid_q[2]) begin
      tmeta_q[3] <= tmeta_q[2];
      for (int unsigned j = 0; j < 2; j++) begin
        t4_q[j] <= better(t3_q[2*j], t3_q[2*j+1]);
      end
    end
    if (tvalid_q[3]) begin
      tmeta_q[4] <= tmeta_q[3];
      t5_q       <= better(t4_q[0], t4_q[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Apply the move and count, in the tile store
  // ---------------------------------------------------------------------------
  // The winner's cost is not needed past the tree
  /* verilator lint_off UNUSEDSIGNAL */
  move_t                    winner;
  /* verilator lint_on UNUSEDSIGNAL */
  tree_meta_t               apply_meta;
  logic signed [ CoefW-1:0] old_level;
  logic                     negative;
  logic        [       4:0] cg_nonzero;
  logic        [       3:0] last_raster;
  logic        [CountW-1:0] blk_nonzero_q;
  logic        [  PosW-1:0] blk_last_x_q;
  logic        [  PosW-1:0] blk_last_y_q;

  assign winner = t5_q;
  assign apply_valid = tvalid_q[4];
  assign apply_meta = tmeta_q[4];
  assign apply_fix = winner.valid;
  assign apply_raster = raster_of(winner.index[MoveIdxW-1:1]);
  assign old_level = store_q[apply_entry_q].level[apply_raster];
  assign negative     = (old_level < 0) ||
                        ((old_level == '0) && store_q[apply_entry_q].coef[apply_raster][CoefW-1]);
  assign last_raster = raster_of(apply_meta.last_pos);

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
  `DTQ_ASSERT(CgCadence, cg_valid_q |=> !cg_valid_q)
  `DTQ_ASSERT(DqStateChain, beat_accept && in_dq |-> beat_chain_ok(beat_i.item))
  `DTQ_ASSERT(DqStateAcrossBeats,
              beat_accept && in_dq && !expect_first_q |-> (prev_state_q == next_dq_state(
              beat_i.item[0].state, beat_i.item[0].level[0])))
  `DTQ_ASSERT(UncodedCgIsZero, beat_accept && !beat_i.cg_coded |-> beat_all_zero(beat_i.item))
  `DTQ_ASSERT(FixupMovesExist,
              b2_valid_q && b2_meta_q.quarter_last && b2_need_fix |-> (b2_moves.allowed != '0))
  `DTQ_ASSERT(FixKeepsLast,
              apply_valid && apply_fix |-> ((apply_raster != last_raster) || (apply_level != '0)))
  `DTQ_COVER(FixupApplied, apply_valid && apply_fix)
  `DTQ_COVER(FirstToZero, apply_valid && apply_fix && winner.index[0] && (old_level == 16'sd1))
  `DTQ_COVER(TileBackpressure, tile_valid_o && !tile_ready_i)
  `DTQ_COVER(StoreFull, used_q == EntryCountW'(Entries))

endmodule
