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
    input job_meta_t                               meta_i,
    input logic       [BeatItems-1:0][  CoefW-1:0] level_i,
    input logic       [BeatItems-1:0][WeightW-1:0] weight_i,
    input beat_item_t [BeatItems-1:0]              item_i,

    // Whole CG: cheapest allowed move of every position
    output logic       cg_valid_o,
    output pos_moves_t pos_moves_o,
    output tree_meta_t meta_o
);

  localparam logic [MagW-1:0] LevelMaxL = MagW'(LevelMax);

  typedef logic signed [XW-1:0] err_term_t;
  typedef logic signed [ProdW-1:0] dist_prod_t;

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
      for (int unsigned h = 0; h < TbCgBeats; h++) begin
        if (meta_i.half == 1'(h)) begin
          for (int unsigned i = 0; i < BeatItems; i++) begin
            level = level_i[i];
            mag   = (level < 0) ? MagW'(-level) : MagW'(level);
            sum_nz_q[BeatItems*h+i]  <= (level != '0);
            sum_neg_q[BeatItems*h+i] <= level[CoefW-1];
            sum_big_q[BeatItems*h+i] <= (mag >= MagW'(2));
            sum_top_q[BeatItems*h+i] <= (mag >= LevelMaxL);
            sum_odd_q[BeatItems*h+i] <= level[0];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: intake, normalized weight and error terms
  // ---------------------------------------------------------------------------
  logic                                   c0_valid_q;
  job_meta_t                              c0_meta_q;
  logic      [BeatItems-1:0][WeightW-1:0] c0_wnorm_q;
  logic      [BeatItems-1:0][        2:0] c0_log2w_q;
  err_term_t [BeatItems-1:0]              c0_x_up_q;
  err_term_t [BeatItems-1:0]              c0_x_down_q;
  logic      [BeatItems-1:0][  RateW-1:0] c0_rate_up_q;
  logic      [BeatItems-1:0][  RateW-1:0] c0_rate_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c0_valid_q <= 1'b0;
    end else begin
      c0_valid_q <= beat_valid_i;
    end
  end

  for (genvar i = 0; i < BeatItems; i++) begin : gen_c0
    logic [WeightW-1:0] weight;
    logic [        2:0] log2w;

    assign weight = (weight_i[i] == '0) ? WeightW'(1) : weight_i[i];
    assign log2w  = log2_floor8(weight);

    always_ff @(posedge clk_i) begin
      if (beat_valid_i) begin
        c0_wnorm_q[i]     <= weight << (3'd7 - log2w);
        c0_log2w_q[i]     <= log2w;
        c0_x_up_q[i]      <= XW'(1 << 12) - (XW'(item_i[i].qerr) <<< 1);
        c0_x_down_q[i]    <= XW'(1 << 12) + (XW'(item_i[i].qerr) <<< 1);
        c0_rate_up_q[i]   <= item_i[i].rate_up;
        c0_rate_down_q[i] <= item_i[i].rate_down;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      c0_meta_q <= meta_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: weight squared, first, second and last nonzero
  // ---------------------------------------------------------------------------
  logic                                 c1_valid_q;
  job_meta_t                            c1_meta_q;
  logic      [BeatItems-1:0][     15:0] c1_wsq_q;
  logic      [BeatItems-1:0][      2:0] c1_log2w_q;
  err_term_t [BeatItems-1:0]            c1_x_up_q;
  err_term_t [BeatItems-1:0]            c1_x_down_q;
  logic      [BeatItems-1:0][RateW-1:0] c1_rate_up_q;
  logic      [BeatItems-1:0][RateW-1:0] c1_rate_down_q;
  cg_scan_t                             c1_scan_q;
  logic      [TileCoefs-1:0]            c1_nz_q;
  logic      [TileCoefs-1:0]            c1_big_q;
  logic      [TileCoefs-1:0]            c1_top_q;
  cg_scan_t                             c0_scan;

  // The summary is complete in the cycle after the CG's second beat
  always_comb begin
    c0_scan        = '0;
    c0_scan.parity = ^sum_odd_q;
    for (int i = TileCoefs - 1; i >= 0; i--) begin
      if (sum_nz_q[i]) begin
        c0_scan.second_pos = c0_scan.first_pos;
        c0_scan.has_second = c0_scan.any_nz;
        c0_scan.first_pos  = 4'(i);
        c0_scan.any_nz     = 1'b1;
      end
    end
    for (int unsigned i = 0; i < TileCoefs; i++) begin
      if (sum_nz_q[i]) begin
        c0_scan.last_pos = 4'(i);
        c0_scan.nonzero  = c0_scan.nonzero + 5'd1;
      end
    end
    c0_scan.neg_first  = sum_neg_q[c0_scan.first_pos];
    c0_scan.neg_second = sum_neg_q[c0_scan.second_pos];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= c0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c0_valid_q) begin
      c1_meta_q      <= c0_meta_q;
      c1_log2w_q     <= c0_log2w_q;
      c1_x_up_q      <= c0_x_up_q;
      c1_x_down_q    <= c0_x_down_q;
      c1_rate_up_q   <= c0_rate_up_q;
      c1_rate_down_q <= c0_rate_down_q;
      for (int unsigned i = 0; i < BeatItems; i++) begin
        c1_wsq_q[i] <= c0_wnorm_q[i] * c0_wnorm_q[i];
      end
      if (c0_meta_q.half) begin
        c1_scan_q <= c0_scan;
        c1_nz_q   <= sum_nz_q;
        c1_big_q  <= sum_big_q;
        c1_top_q  <= sum_top_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: position scale and the CG's allowed moves
  // ---------------------------------------------------------------------------
  logic                                   c2_valid_q;
  shift_meta_t                            c2_meta_q;
  logic        [BeatItems-1:0][  SpW-1:0] c2_sp_q;
  logic        [BeatItems-1:0][      2:0] c2_log2w_q;
  err_term_t   [BeatItems-1:0]            c2_x_up_q;
  err_term_t   [BeatItems-1:0]            c2_x_down_q;
  logic        [BeatItems-1:0][RateW-1:0] c2_rate_up_q;
  logic        [BeatItems-1:0][RateW-1:0] c2_rate_down_q;
  cg_moves_t                              c2_moves_q;
  cg_moves_t                              c1_moves;
  logic                                   c1_need_fix;
  logic                                   c1_case_b;

  // The hidden sign is negative for an odd sum, so a mismatch is a sign that differs from parity
  assign c1_need_fix = c1_meta_q.sdh && c1_scan_q.any_nz &&
                       ((5'(c1_scan_q.last_pos) - 5'(c1_scan_q.first_pos)) > 5'd3) &&
                       (c1_scan_q.parity != c1_scan_q.neg_first);
  assign c1_case_b   = c1_scan_q.has_second &&
                       ((5'(c1_scan_q.last_pos) - 5'(c1_scan_q.second_pos)) > 5'd3) &&
                       (c1_scan_q.neg_second == !c1_scan_q.parity);

  always_comb begin
    logic between;
    c1_moves          = '0;
    c1_moves.last_pos = c1_scan_q.last_pos;
    c1_moves.any_nz   = c1_scan_q.any_nz;
    c1_moves.nonzero  = c1_scan_q.nonzero;
    for (int unsigned i = 0; i < TileCoefs; i++) begin
      between = (4'(i) > c1_scan_q.first_pos) && (4'(i) < c1_scan_q.last_pos);
      c1_moves.allowed[2*i] = c1_need_fix && (c1_nz_q[i] ? !c1_top_q[i] : between);
      c1_moves.allowed[2*i+1] = c1_need_fix && c1_nz_q[i] &&
                                (c1_big_q[i] || ((4'(i) != c1_scan_q.last_pos) &&
                                 ((4'(i) != c1_scan_q.first_pos) || c1_case_b)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      c2_meta_q <= '{
          half: c1_meta_q.half,
          dist_shift: c1_meta_q.dist_shift,
          rate_shift: c1_meta_q.rate_shift
      };
      c2_log2w_q <= c1_log2w_q;
      c2_x_up_q <= c1_x_up_q;
      c2_x_down_q <= c1_x_down_q;
      c2_rate_up_q <= c1_rate_up_q;
      c2_rate_down_q <= c1_rate_down_q;
      for (int unsigned i = 0; i < BeatItems; i++) begin
        c2_sp_q[i] <= SpW'((32'(c1_wsq_q[i]) * 32'(c1_meta_q.ds_mant)) >> 16);
      end
      if (c1_meta_q.half) begin
        c2_moves_q <= c1_moves;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: distortion products
  // ---------------------------------------------------------------------------
  logic                                   c3_valid_q;
  shift_meta_t                            c3_meta_q;
  dist_prod_t  [BeatItems-1:0]            c3_up_q;
  dist_prod_t  [BeatItems-1:0]            c3_down_q;
  logic        [BeatItems-1:0][      2:0] c3_log2w_q;
  logic        [BeatItems-1:0][RateW-1:0] c3_rate_up_q;
  logic        [BeatItems-1:0][RateW-1:0] c3_rate_down_q;
  cg_moves_t                              c3_moves_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_valid_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      c3_meta_q      <= c2_meta_q;
      c3_log2w_q     <= c2_log2w_q;
      c3_rate_up_q   <= c2_rate_up_q;
      c3_rate_down_q <= c2_rate_down_q;
      for (int unsigned i = 0; i < BeatItems; i++) begin
        c3_up_q[i]   <= dist_prod_t'(c2_x_up_q[i] * $signed({1'b0, c2_sp_q[i]}));
        c3_down_q[i] <= dist_prod_t'(c2_x_down_q[i] * $signed({1'b0, c2_sp_q[i]}));
      end
      if (c2_meta_q.half) begin
        c3_moves_q <= c2_moves_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: shifts into the cost domain
  // ---------------------------------------------------------------------------
  logic                       c4_valid_q;
  logic                       c4_half_q;
  move_cost_t [BeatItems-1:0] c4_dist_up_q;
  move_cost_t [BeatItems-1:0] c4_dist_down_q;
  move_cost_t [BeatItems-1:0] c4_rate_up_q;
  move_cost_t [BeatItems-1:0] c4_rate_down_q;
  cg_moves_t                  c4_moves_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c4_valid_q <= 1'b0;
    end else begin
      c4_valid_q <= c3_valid_q;
    end
  end

  for (genvar i = 0; i < BeatItems; i++) begin : gen_c4
    logic signed [9:0] shift;

    assign shift = c3_meta_q.dist_shift + 10'(signed'({6'b0, c3_log2w_q[i], 1'b0}));

    always_ff @(posedge clk_i) begin
      if (c3_valid_q) begin
        c4_dist_up_q[i]   <= shl49s(c3_up_q[i], shift);
        c4_dist_down_q[i] <= shl49s(c3_down_q[i], shift);
        c4_rate_up_q[i]   <= rate_conv(c3_rate_up_q[i], c3_meta_q.rate_shift);
        c4_rate_down_q[i] <= rate_conv(c3_rate_down_q[i], c3_meta_q.rate_shift);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c3_valid_q) begin
      c4_half_q <= c3_meta_q.half;
      if (c3_meta_q.half) begin
        c4_moves_q <= c3_moves_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: cheaper move of each position
  // ---------------------------------------------------------------------------
  // The first half's costs are summed a cycle ahead and held for the second
  // half. The next CG's first half can overwrite them only a cycle after the
  // pair stage has read them, because the pipeline never stalls.
  move_cost_t [BeatItems-1:0] first_up_q;
  move_cost_t [BeatItems-1:0] first_down_q;
  logic                       cg_valid_q;
  pos_moves_t                 pos_q;
  tree_meta_t                 meta_q;
  pos_moves_t                 pos_next;

  always_ff @(posedge clk_i) begin
    if (c4_valid_q && !c4_half_q) begin
      for (int unsigned i = 0; i < BeatItems; i++) begin
        first_up_q[i]   <= c4_dist_up_q[i] + c4_rate_up_q[i];
        first_down_q[i] <= c4_dist_down_q[i] + c4_rate_down_q[i];
      end
    end
  end

  // Costs of the second half are compared as four-operand sums, so the adds
  // and the compare share one stage. Up wins a tie.
  always_comb begin
    move_cost_t            cost_up;
    move_cost_t            cost_down;
    logic                  up_first;
    logic                  up_ok;
    logic                  down_ok;
    logic                  take_down;
    logic signed [MoveW:0] diff;
    for (int unsigned k = 0; k < TileCoefs; k++) begin
      if (k < BeatItems) begin
        cost_up   = first_up_q[k];
        cost_down = first_down_q[k];
        up_first  = (cost_up <= cost_down);
      end else begin
        cost_up = c4_dist_up_q[k-BeatItems] + c4_rate_up_q[k-BeatItems];
        cost_down = c4_dist_down_q[k-BeatItems] + c4_rate_down_q[k-BeatItems];
        diff      = (MoveW + 1)'(c4_dist_down_q[k-BeatItems]) +
                    (MoveW + 1)'(c4_rate_down_q[k-BeatItems]) -
                    (MoveW + 1)'(c4_dist_up_q[k-BeatItems]) -
                    (MoveW + 1)'(c4_rate_up_q[k-BeatItems]);
        up_first = !diff[MoveW];
      end
      up_ok             = c4_moves_q.allowed[2*k];
      down_ok           = c4_moves_q.allowed[2*k+1];
      take_down         = down_ok && !(up_ok && up_first);
      pos_next[k].valid = up_ok || down_ok;
      pos_next[k].index = {4'(k), take_down};
      pos_next[k].cost  = take_down ? cost_down : cost_up;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_valid_q <= 1'b0;
    end else begin
      cg_valid_q <= c4_valid_q && c4_half_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c4_valid_q && c4_half_q) begin
      pos_q <= pos_next;
      meta_q <= '{
          last_pos: c4_moves_q.last_pos,
          any_nz: c4_moves_q.any_nz,
          nonzero: c4_moves_q.nonzero
      };
    end
  end

  assign cg_valid_o  = cg_valid_q;
  assign pos_moves_o = pos_q;
  assign meta_o      = meta_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(CgCadence, cg_valid_q |=> !cg_valid_q)
  `DTQ_ASSERT(FixupMovesExist,
              c1_valid_q && c1_meta_q.half && c1_need_fix |-> (c1_moves.allowed != '0))

endmodule
