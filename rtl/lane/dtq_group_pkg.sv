// =============================================================================
// dtq_group_pkg.sv : group decision types and move arithmetic
// =============================================================================

package dtq_group_pkg;
  import dtq_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned BeatItems = TbBeatItems;
  localparam int unsigned NumMoves = 2 * TileCoefs;
  localparam int unsigned MoveIdxW = $clog2(NumMoves);
  localparam int unsigned XW = QErrW + 2;
  localparam int unsigned SpW = 16;
  localparam int unsigned ProdW = XW + SpW;
  localparam int unsigned MoveW = CostW + 2;
  localparam int unsigned FbMax = 24;
  localparam int unsigned GroupWays = 4;
  localparam int unsigned NumGroups = TileCoefs / GroupWays;

  // Cost-point shifts. Rate entries carry RateFracW fraction bits, and the
  // product of sp and a 2^12-scaled error carries 10 more than the scale.
  localparam int unsigned RateFbShift = RateFracW;
  localparam int DistShiftBias = 10;

  typedef logic signed [MoveW-1:0] move_cost_t;

  // ---------------------------------------------------------------------------
  // Records passed between the stages
  // ---------------------------------------------------------------------------
  // Job fields that travel with every beat
  typedef struct packed {
    logic                         half;
    logic                         sdh;
    logic [15:0]                  ds_mant;
    logic signed [9:0]            dist_shift;
    logic signed [RateShiftW-1:0] rate_shift;
  } job_meta_t;

  typedef struct packed {
    logic                         half;
    logic signed [9:0]            dist_shift;
    logic signed [RateShiftW-1:0] rate_shift;
  } shift_meta_t;

  typedef struct packed {
    logic signed [QErrW-1:0] qerr;
    logic signed [RateW-1:0] rate_up;
    logic signed [RateW-1:0] rate_down;
  } beat_item_t;

  // First, second and last nonzero of a CG, in scan order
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

  // Allowed moves of a CG, up at 2k and down at 2k + 1
  typedef struct packed {
    logic [3:0]          last_pos;
    logic                any_nz;
    logic [4:0]          nonzero;
    logic [NumMoves-1:0] allowed;
  } cg_moves_t;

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

  // Cheapest move of each position, and of each group of four positions
  typedef move_t [TileCoefs-1:0] pos_moves_t;
  typedef move_t [NumGroups-1:0] group_moves_t;

  // ---------------------------------------------------------------------------
  // State and bit-count helpers
  // ---------------------------------------------------------------------------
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

  // Bit length of the bound on |x|: max |c| for an ordinary job, max |c| + 1
  // for a joint job, whose exact value can exceed its coefficient by 0.4
  function automatic logic [4:0] x_bound_bits(logic [MagW-1:0] max_mag, logic joint);
    logic [MagW:0] bound;
    bound        = {1'b0, max_mag} + (MagW + 1)'(joint);
    x_bound_bits = '0;
    for (int unsigned i = 0; i <= MagW; i++) begin
      if (bound[i]) begin
        x_bound_bits = 5'(i + 1);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cost-domain arithmetic
  // ---------------------------------------------------------------------------
  // Size term of the cost binary point, each side's log2 clipped to 5
  function automatic logic [3:0] cost_region(logic [2:0] log2w, logic [2:0] log2h);
    logic [2:0] region_w;
    logic [2:0] region_h;
    region_w = (log2w > 3'd5) ? 3'd5 : log2w;
    region_h = (log2h > 3'd5) ? 3'd5 : log2h;
    return 4'(region_w) + 4'(region_h);
  endfunction

  // Cost binary point from its terms, fb = Clip3(0, 24, 29 - lr - 2 lm - inv_lambda_exp)
  function automatic logic [CostPointW-1:0] cost_point_terms(
      logic [3:0] region, logic [4:0] mag_bits, logic signed [9:0] inv_lambda_exp);
    logic signed [9:0] raw;
    raw = 10'sd29 - 10'(signed'({6'b0, region})) - 10'(signed'({5'b0, mag_bits})) * 10'sd2 -
          inv_lambda_exp;
    if (raw < 10'sd0) begin
      return '0;
    end else if (raw > 10'(FbMax)) begin
      return CostPointW'(FbMax);
    end
    return CostPointW'(raw);
  endfunction

  // Cost binary point of a block
  function automatic logic [CostPointW-1:0] cost_point(logic [2:0] log2w, logic [2:0] log2h,
                                                       logic [MagW-1:0] max_mag, logic joint,
                                                       logic signed [7:0] inv_lambda_exp);
    return cost_point_terms(cost_region(log2w, log2h), x_bound_bits(max_mag, joint),
                            10'(inv_lambda_exp));
  endfunction

  // Distortion shift of a block, before the 2 * log2(w) of each position
  function automatic logic signed [9:0] cost_dist_shift(logic signed [9:0] dist_scale_exp,
                                                        logic [CostPointW-1:0] fb);
    return dist_scale_exp + 10'(signed'({5'b0, fb})) - 10'(DistShiftBias);
  endfunction

  // Shift of a U8.8 rate into the cost domain, negative below 8 fraction bits
  function automatic logic signed [RateShiftW-1:0] cost_rate_shift(logic [CostPointW-1:0] fb);
    return signed'({1'b0, fb}) - RateShiftW'(RateFbShift);
  endfunction

  // Signed saturating shift into the cost domain
  // Any nonzero value saturates from a left shift of CostW + 1, and a right
  // shift of ProdW leaves only its sign, so both shifters take six bits.
  function automatic move_cost_t shl49s(logic signed [ProdW-1:0] value, logic signed [9:0] shift);
    logic signed [ProdW+CostW:0] wide;
    logic signed [ProdW+CostW:0] limit;
    limit = {{(ProdW + 1) {1'b0}}, {CostW{1'b1}}};
    if (shift >= 10'sd0) begin
      if (shift > $signed(10'(CostW))) begin
        return (value > 0) ? MoveW'(limit) : ((value < 0) ? -MoveW'(limit) : '0);
      end
      wide = (ProdW + CostW + 1)'(value) <<< shift[5:0];
    end else if (shift <= -$signed(10'(ProdW))) begin
      wide = (value < 0) ? '1 : '0;
    end else begin
      wide = (ProdW + CostW + 1)'(value) >>> 6'(-shift);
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
                                           logic signed [RateShiftW-1:0] shift);
    if (shift < 0) begin
      return MoveW'(rate) >>> (-shift);
    end
    return MoveW'(rate) <<< shift;
  endfunction

  // Cheaper of two moves, the left one on a tie
  function automatic move_t better(move_t left, move_t right);
    if (right.valid && (!left.valid || (move_cost_t'(right.cost) < move_cost_t'(left.cost)))) begin
      return right;
    end
    return left;
  endfunction

  // One-hot pick of the cheapest of four moves from all six pairwise
  // compares. A lower slot wins a tie and beats every invalid move, which
  // orders the moves exactly as a tree of better() does.
  function automatic logic [GroupWays-1:0] pick4(move_t [GroupWays-1:0] cand);
    logic [GroupWays-1:0][GroupWays-1:0] beats;
    beats = '0;
    for (int unsigned i = 0; i < GroupWays; i++) begin
      for (int unsigned j = i + 1; j < GroupWays; j++) begin
        beats[j][i] = cand[j].valid &&
                      (!cand[i].valid || (move_cost_t'(cand[j].cost) < move_cost_t'(cand[i].cost)));
        beats[i][j] = !beats[j][i];
      end
    end
    for (int unsigned i = 0; i < GroupWays; i++) begin
      pick4[i] = 1'b1;
      for (int unsigned j = 0; j < GroupWays; j++) begin
        if (j != i) begin
          pick4[i] = pick4[i] && beats[i][j];
        end
      end
    end
  endfunction

  function automatic move_t select4(move_t [GroupWays-1:0] cand, logic [GroupWays-1:0] pick);
    select4 = '0;
    for (int unsigned i = 0; i < GroupWays; i++) begin
      select4 = select4 | (pick[i] ? cand[i] : '0);
    end
  endfunction

endpackage
