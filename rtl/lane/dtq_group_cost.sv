// =============================================================================
// dtq_group_cost.sv : sign-hiding move costs and allowed moves
// =============================================================================

`include "dtq_assert.svh"

module dtq_group_cost
  import dtq_pkg::*;
  import dtq_group_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beats taken by the group decision, with their job fields
    input logic                                    beat_valid_i,
    input logic       [          1:0]              quarter_i,
    input job_meta_t                               meta_i,
    input logic       [BeatItems-1:0][  CoefW-1:0] level_i,
    input logic       [BeatItems-1:0][WeightW-1:0] weight_i,
    input beat_item_t [BeatItems-1:0]              item_i,

    // Whole CG: allowed moves and the cost of every move
    output logic                                cg_valid_o,
    output cg_moves_t                           cg_moves_o,
    output logic      [NumMoves-1:0][MoveW-1:0] cost_o
);

  localparam logic [MagW-1:0] LevelMaxL = MagW'(LevelMax);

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
    if (beat_valid_i) begin
      for (int unsigned q = 0; q < 4; q++) begin
        if (quarter_i == 2'(q)) begin
          for (int unsigned i = 0; i < BeatItems; i++) begin
            level = level_i[i];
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
      b1_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      b1_meta_q <= meta_i;
      for (int unsigned i = 0; i < BeatItems; i++) begin
        b1_item_q[i]   <= item_i[i];
        b1_weight_q[i] <= weight_i[i];
      end
    end
  end

  // Stage 2: normalized weight squared, first, second and last nonzero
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
      if (beat_valid_i) begin
        b1_quarter_q <= quarter_i;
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

  assign cg_valid_o = cg_valid_q;
  assign cg_moves_o = cg_moves_q;
  assign cost_o     = {cg_last_cost_q, asm_cost_q};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(CgCadence, cg_valid_q |=> !cg_valid_q)
  `DTQ_ASSERT(FixupMovesExist,
              b2_valid_q && b2_meta_q.quarter_last && b2_need_fix |-> (b2_moves.allowed != '0))

endmodule
