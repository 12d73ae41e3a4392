// =============================================================================
// dtq_acct_tile.sv : rate of one CG from its final levels
// =============================================================================

`include "dtq_assert.svh"

module dtq_acct_tile
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Block controls
    input logic                           flush_i,
    input logic                           ts_i,
    input logic                           dq_i,
    input logic                           sdh_i,
    input logic [RateRowW-1:0]            coef_row_i[4],
    input logic [         3:0][RateW-1:0] csbf_i,

    // CG with its neighbours
    input logic                                 in_valid_i,
    input logic [TileCoefs-1:0][CoefW-1:0]      in_level_i,
    input logic [TileCoefs-1:0][      1:0]      in_state_i,
    input logic [   CgPosW-1:0]                 in_cg_x_i,
    input logic [   CgPosW-1:0]                 in_cg_y_i,
    input logic [          1:0][      3:0][5:0] in_right_i,
    input logic [          1:0][      3:0][5:0] in_below_i,
    input logic                                 in_right_nz_i,
    input logic                                 in_below_nz_i,
    input logic [          3:0][CoefW-1:0]      in_ts_left_i,
    input logic [          3:0][CoefW-1:0]      in_ts_above_i,
    input logic [          1:0]                 in_ts_ctx_i,
    input logic                                 in_ts_inferred_i,

    // Terms of the CG
    output logic                  out_valid_o,
    output logic                  out_hold_o,
    output logic                  out_nonzero_o,
    output logic [RateTotalW-1:0] out_full_o,
    output logic [RateTotalW-1:0] out_last_o,
    output logic [RateTotalW-1:0] out_tail_o
);

  localparam int unsigned A6W = 6;
  localparam int unsigned SumAbs1W = 5;
  localparam int unsigned NumSigW = 3;
  localparam int unsigned SumAbsW = 9;
  localparam int unsigned MagnitudeW = 16;
  localparam int unsigned BypassW = 6;
  localparam int unsigned PosRateW = 19;
  localparam int unsigned TileRateW = 24;
  localparam int unsigned RemW = 15;
  localparam int unsigned NumTerms = 5;
  localparam int unsigned TsGt1Base = 6;
  localparam int unsigned TsParBase = 12;
  localparam int unsigned TsGt3Base = 14;
  localparam int unsigned TsSignBase = 16;
  localparam int unsigned TsGroupBase = 22;
  localparam int unsigned Stages = 7;

  typedef logic [1:0][3:0][A6W-1:0] front_t;

  // CG terms that travel beside the position pipeline
  typedef struct packed {
    logic       hold;
    logic       nonzero;
    logic       hide;
    logic       csbf_on;
    logic       tail_csbf_on;
    logic [4:0] csbf_idx;
    logic       ts;
  } side_t;

  // ===========================================================================
  // Stage A: magnitudes, template sums, classes
  // ===========================================================================
  logic  [MagnitudeW-1:0] mag          [TileCoefs];
  logic  [       A6W-1:0] a6           [TileCoefs];
  logic  [  SumAbs1W-1:0] sum_abs1     [TileCoefs];
  logic  [   NumSigW-1:0] num_sig      [TileCoefs];
  logic  [   SumAbsW-1:0] sum_abs      [TileCoefs];
  logic  [           1:0] diag_class   [TileCoefs];
  logic                   cg_nonzero;
  logic                   cg_zero_scan;
  logic                   cg_coded;
  logic  [           3:0] first_nz;
  logic  [           3:0] last_nz;
  logic  [ TileCoefs-1:0] tail_pos;
  side_t                  side;
  logic  [           1:0] ts_count     [TileCoefs];
  logic  [MagnitudeW-1:0] ts_pred      [TileCoefs];
  logic  [           1:0] ts_sign      [TileCoefs];

  function automatic logic [A6W-1:0] neighbour(input logic [A6W-1:0] tile[TileCoefs],
                                               input front_t right, input front_t below,
                                               input int unsigned x, input int unsigned y);
    logic [A6W-1:0] value;
    if ((x < 4) && (y < 4)) begin
      value = tile[4*y+x];
    end else if (y < 4) begin
      value = right[x-4][y];
    end else if (x < 4) begin
      value = below[y-4][x];
    end else begin
      value = '0;
    end
    return value;
  endfunction

  // Magnitudes and template
  always_comb begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      logic signed [CoefW-1:0] level;
      level  = in_level_i[r];
      mag[r] = level[CoefW-1] ? MagnitudeW'(-level) : MagnitudeW'(level);
      a6[r]  = (mag[r] > MagnitudeW'(63)) ? A6W'(63) : A6W'(mag[r]);
    end
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      logic        [A6W-1:0] near[5];
      int unsigned           x;
      int unsigned           y;
      x           = r % 4;
      y           = r / 4;
      near[0]     = neighbour(a6, in_right_i, in_below_i, x + 1, y);
      near[1]     = neighbour(a6, in_right_i, in_below_i, x + 2, y);
      near[2]     = neighbour(a6, in_right_i, in_below_i, x, y + 1);
      near[3]     = neighbour(a6, in_right_i, in_below_i, x, y + 2);
      near[4]     = neighbour(a6, in_right_i, in_below_i, x + 1, y + 1);
      sum_abs1[r] = '0;
      num_sig[r]  = '0;
      sum_abs[r]  = '0;
      for (int unsigned n = 0; n < 5; n++) begin
        logic [2:0] capped;
        capped      = (near[n] > A6W'(4 + near[n][0])) ? 3'(4 + near[n][0]) : 3'(near[n]);
        sum_abs1[r] = sum_abs1[r] + SumAbs1W'(capped);
        num_sig[r]  = num_sig[r] + NumSigW'(near[n] != '0);
        sum_abs[r]  = sum_abs[r] + SumAbsW'(near[n]);
      end
      diag_class[r] = 2'd3;
      if ((4 * (32'(in_cg_x_i) + 32'(in_cg_y_i)) + x + y) < 2) begin
        diag_class[r] = 2'd0;
      end else if ((4 * (32'(in_cg_x_i) + 32'(in_cg_y_i)) + x + y) < 5) begin
        diag_class[r] = 2'd1;
      end else if ((4 * (32'(in_cg_x_i) + 32'(in_cg_y_i)) + x + y) < 10) begin
        diag_class[r] = 2'd2;
      end
    end
  end

  // Group terms and the hidden sign
  always_comb begin
    cg_nonzero = 1'b0;
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      cg_nonzero = cg_nonzero || (mag[r] != '0);
    end
    cg_zero_scan = (in_cg_x_i == '0) && (in_cg_y_i == '0);
    cg_coded     = ts_i ? (cg_nonzero || in_ts_inferred_i) : (cg_nonzero || cg_zero_scan);

    first_nz     = '0;
    last_nz      = '0;
    for (int n = TileCoefs - 1; n >= 0; n--) begin
      if (mag[CgScanRaster[n]] != '0) begin
        first_nz = 4'(n);
      end
    end
    for (int unsigned n = 0; n < TileCoefs; n++) begin
      if (mag[CgScanRaster[n]] != '0) begin
        last_nz = 4'(n);
      end
    end

    // Positions from the highest nonzero up are uncoded if this is the last CG
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      tail_pos[r] = !ts_i && cg_nonzero && (CgRasterScan[r] >= last_nz);
    end

    side.ts      = ts_i;
    side.hold    = !ts_i && !cg_nonzero && !cg_zero_scan;
    side.nonzero = !ts_i && cg_nonzero;
    side.hide    = sdh_i && cg_nonzero && ((last_nz - first_nz) > 4'd3);
    if (ts_i) begin
      side.csbf_on      = !in_ts_inferred_i;
      side.tail_csbf_on = 1'b0;
      side.csbf_idx     = 5'(TsGroupBase) + 5'(2 * 32'(in_ts_ctx_i)) + 5'(cg_nonzero);
    end else begin
      side.csbf_on      = !cg_zero_scan;
      side.tail_csbf_on = !cg_zero_scan;
      side.csbf_idx     = {3'd0, in_right_nz_i || in_below_nz_i, cg_nonzero};
    end
  end

  // Transform-skip template: left and above levels, signed
  always_comb begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      logic signed [     CoefW-1:0] left;
      logic signed [     CoefW-1:0] above;
      logic        [MagnitudeW-1:0] left_mag;
      logic        [MagnitudeW-1:0] above_mag;
      logic signed [           2:0] sign_sum;
      left        = (r % 4 != 0) ? in_level_i[r-1] : in_ts_left_i[r/4];
      above       = (r >= 4) ? in_level_i[r-4] : in_ts_above_i[r%4];
      left_mag    = left[CoefW-1] ? MagnitudeW'(-left) : MagnitudeW'(left);
      above_mag   = above[CoefW-1] ? MagnitudeW'(-above) : MagnitudeW'(above);
      ts_count[r] = 2'(left != '0) + 2'(above != '0);
      ts_pred[r]  = (left_mag > above_mag) ? left_mag : above_mag;
      sign_sum    = 3'(left > 0) - 3'(left < 0) + 3'(above > 0) - 3'(above < 0);
      if (sign_sum == 3'sd0) begin
        ts_sign[r] = 2'd0;
      end else if (sign_sum > 3'sd0) begin
        ts_sign[r] = 2'd1;
      end else begin
        ts_sign[r] = 2'd2;
      end
    end
  end

  // ===========================================================================
  // CG side pipeline
  // ===========================================================================
  logic  [Stages-1:0] valid_q;
  side_t              side_q  [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q[0] <= side;
    for (int unsigned i = 1; i < Stages; i++) begin
      side_q[i] <= side_q[i-1];
    end
  end

  // Stage A registers
  logic [MagnitudeW-1:0] a_mag_q     [TileCoefs];
  logic [  SumAbs1W-1:0] a_sum_abs1_q[TileCoefs];
  logic [   NumSigW-1:0] a_num_sig_q [TileCoefs];
  logic [   SumAbsW-1:0] a_sum_abs_q [TileCoefs];
  logic [           1:0] a_state_q   [TileCoefs];
  logic [           1:0] a_diag_q    [TileCoefs];
  logic [ TileCoefs-1:0] a_sig_on_q;
  logic [ TileCoefs-1:0] a_neg_q;
  logic [ TileCoefs-1:0] a_tail_q;
  logic [           1:0] a_ts_count_q[TileCoefs];
  logic [MagnitudeW-1:0] a_ts_pred_q [TileCoefs];
  logic [           1:0] a_ts_sign_q [TileCoefs];

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      a_mag_q[r]      <= cg_coded ? mag[r] : '0;
      a_sum_abs1_q[r] <= sum_abs1[r];
      a_num_sig_q[r]  <= num_sig[r];
      a_sum_abs_q[r]  <= sum_abs[r];
      a_state_q[r]    <= dq_i ? in_state_i[r] : 2'd0;
      a_diag_q[r]     <= ts_i ? 2'd0 : diag_class[r];
      a_sig_on_q[r]   <= cg_coded;
      a_neg_q[r]      <= in_level_i[r][CoefW-1];
      a_tail_q[r]     <= tail_pos[r];
      a_ts_count_q[r] <= ts_count[r];
      a_ts_pred_q[r]  <= ts_pred[r];
      a_ts_sign_q[r]  <= ts_sign[r];
    end
  end

  // ===========================================================================
  // Stage B: context classes, entry indices and Rice quotient
  // ===========================================================================
  // Each term selects inside the part of the row that can hold it, which keeps
  // the per-position multiplexers narrow: the sig flags and the transform-skip
  // entries lie in entries 0 to 23, the greater-than flags in one 6-entry group.
  localparam int unsigned SigEntries = 24;
  localparam int unsigned GtxEntries = 6;
  localparam int unsigned SigIdxW = 5;

  logic [TileCoefs-1:0] b_ts_q;
  logic [TileCoefs-1:0] b_gt1_q;
  logic [TileCoefs-1:0] b_odd_q;
  logic [TileCoefs-1:0] b_gt3_q;
  logic [TileCoefs-1:0] b_bypass_sign_q;
  logic [TileCoefs-1:0] b_tail_q;
  logic [ NumTerms-1:0] b_term_on_q     [TileCoefs];
  logic [  SigIdxW-1:0] b_sig_idx_q     [TileCoefs];
  logic [          2:0] b_gtx_class_q   [TileCoefs];
  logic [          1:0] b_ts_count_q    [TileCoefs];
  logic [          2:0] b_sign_idx_q    [TileCoefs];
  logic [          1:0] b_rice_q        [TileCoefs];
  logic [     RemW-1:0] b_quot_q        [TileCoefs];
  logic [          1:0] b_diag_q        [TileCoefs];

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      logic [           1:0] state_set;
      logic [           1:0] sig_class;
      logic [           2:0] gtx_class;
      logic [   SumAbsW-1:0] rice_index;
      logic [           1:0] rice;
      logic [      RemW-1:0] remainder;
      logic [MagnitudeW-1:0] coded;
      logic                  nonzero;
      state_set = (a_state_q[r] == 2'd0) ? 2'd0 : a_state_q[r] - 2'd1;
      sig_class  = ((a_sum_abs1_q[r] + 1'b1) >> 1) > SumAbs1W'(3) ?
          2'd3 : 2'(((a_sum_abs1_q[r] + 1'b1) >> 1));
      gtx_class  = ((a_sum_abs1_q[r] - SumAbs1W'(a_num_sig_q[r])) > SumAbs1W'(4)) ?
          3'd4 : 3'(a_sum_abs1_q[r] - SumAbs1W'(a_num_sig_q[r]));
      rice_index = (a_sum_abs_q[r] > SumAbsW'(20)) ? a_sum_abs_q[r] - SumAbsW'(20) : '0;
      if (side_q[0].ts) begin
        rice = 2'd1;
      end else if (rice_index < SumAbsW'(7)) begin
        rice = 2'd0;
      end else if (rice_index < SumAbsW'(14)) begin
        rice = 2'd1;
      end else if (rice_index < SumAbsW'(24)) begin
        rice = 2'd2;
      end else begin
        rice = 2'd3;
      end

      // Transform skip codes the level remapped against its predictor
      nonzero = (a_mag_q[r] != '0);
      coded   = a_mag_q[r];
      if (side_q[0].ts && nonzero) begin
        if (a_mag_q[r] == a_ts_pred_q[r]) begin
          coded = MagnitudeW'(1);
        end else if (a_mag_q[r] < a_ts_pred_q[r]) begin
          coded = a_mag_q[r] + 1'b1;
        end
      end
      remainder = (coded > MagnitudeW'(3)) ? RemW'((coded - MagnitudeW'(4)) >> 1) : '0;

      b_sig_idx_q[r] <= side_q[0].ts ? SigIdxW'(2 * a_ts_count_q[r]) + SigIdxW'(nonzero) :
          SigIdxW'(8 * state_set + 2 * sig_class) + SigIdxW'(nonzero);
      b_gtx_class_q[r] <= gtx_class;
      b_ts_count_q[r] <= a_ts_count_q[r];
      b_sign_idx_q[r] <= 3'(2 * a_ts_sign_q[r]) + 3'(a_neg_q[r]);
      b_term_on_q[r] <= {
        side_q[0].ts && nonzero,
        coded > MagnitudeW'(1),
        coded > MagnitudeW'(1),
        nonzero,
        a_sig_on_q[r]
      };
      b_ts_q[r] <= side_q[0].ts;
      b_gt1_q[r] <= (coded > MagnitudeW'(1));
      b_odd_q[r] <= coded[0];
      b_gt3_q[r] <= (coded > MagnitudeW'(3));
      b_bypass_sign_q[r] <= !side_q[0].ts && nonzero;
      b_tail_q[r] <= a_tail_q[r];
      b_rice_q[r] <= rice;
      b_quot_q[r] <= remainder >> rice;
      b_diag_q[r] <= a_diag_q[r];
    end
  end

  // ===========================================================================
  // Stage C: table entries and bypass bits
  // ===========================================================================
  logic [    RateW-1:0] c_entry_q     [TileCoefs] [NumTerms];
  logic [  BypassW-1:0] c_bypass_q    [TileCoefs];
  logic [TileCoefs-1:0] c_tail_q;
  logic [    RateW-1:0] c_csbf_q;
  logic [    RateW-1:0] c_tail_csbf_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      logic [  RateRowW-1:0]            row;
      logic [SigEntries-1:0][RateW-1:0] low;
      logic [GtxEntries-1:0][RateW-1:0] gtx;
      logic [     RateW-1:0]            entry      [NumTerms];
      logic [   BypassW-1:0]            rem_bits;
      logic [      RemW-1:0]            escape;
      logic [           3:0]            escape_log;
      row        = coef_row_i[b_diag_q[r]];
      low        = row[SigEntries*RateW-1:0];
      gtx        = row[RateW*(SigEntries+GtxEntries*32'(b_gtx_class_q[r]))+:GtxEntries*RateW];
      escape     = b_quot_q[r] - RemW'(4);
      escape_log = '0;
      for (int unsigned b = 0; b < RemW; b++) begin
        if (escape[b]) begin
          escape_log = 4'(b);
        end
      end
      if (b_quot_q[r] < RemW'(5)) begin
        rem_bits = BypassW'(b_quot_q[r]) + BypassW'(1) + BypassW'(b_rice_q[r]);
      end else begin
        rem_bits = BypassW'(6) + BypassW'(2 * escape_log) + BypassW'(b_rice_q[r]);
      end

      entry[0] = low[b_sig_idx_q[r]];
      if (b_ts_q[r]) begin
        entry[1] = low[TsGt1Base+2*32'(b_ts_count_q[r])+32'(b_gt1_q[r])];
        entry[2] = low[TsParBase+32'(b_odd_q[r])];
        entry[3] = low[TsGt3Base+32'(b_gt3_q[r])];
      end else begin
        entry[1] = gtx[b_gt1_q[r]];
        entry[2] = gtx[2+32'(b_odd_q[r])];
        entry[3] = gtx[4+32'(b_gt3_q[r])];
      end
      entry[4] = low[TsSignBase+32'(b_sign_idx_q[r])];

      for (int unsigned t = 0; t < NumTerms; t++) begin
        c_entry_q[r][t] <= b_term_on_q[r][t] ? entry[t] : '0;
      end
      c_bypass_q[r] <= (b_gt3_q[r] ? rem_bits : '0) + BypassW'(b_bypass_sign_q[r]);
      c_tail_q[r]   <= b_tail_q[r];
    end
  end

  // Group flag entries
  always_ff @(posedge clk_i) begin
    logic [SigEntries+8-1:0][RateW-1:0] ts_low;
    ts_low = coef_row_i[0][(SigEntries+8)*RateW-1:0];
    if (side_q[1].ts) begin
      c_csbf_q <= side_q[1].csbf_on ? ts_low[side_q[1].csbf_idx] : '0;
    end else begin
      c_csbf_q <= side_q[1].csbf_on ? csbf_i[side_q[1].csbf_idx[1:0]] : '0;
    end
    c_tail_csbf_q <= side_q[1].tail_csbf_on ? csbf_i[{side_q[1].csbf_idx[1], 1'b1}] : '0;
  end

  // ===========================================================================
  // Stages D to G: sums
  // ===========================================================================
  logic [ PosRateW-1:0] d_rate_q      [TileCoefs];
  logic [TileRateW-1:0] d_tail_q      [        4];
  logic [    RateW-1:0] d_csbf_q;
  logic [    RateW-1:0] d_tail_csbf_q;
  logic [TileRateW-1:0] e_rate_q      [        4];
  logic [TileRateW-1:0] e_tail_q;
  logic [    RateW-1:0] e_csbf_q;
  logic [TileRateW-1:0] f_full_q;
  logic [TileRateW-1:0] f_tail_q;
  logic [TileRateW-1:0] g_full_q;
  logic [TileRateW-1:0] g_last_q;
  logic [TileRateW-1:0] g_tail_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      d_rate_q[r] <= PosRateW'(c_entry_q[r][0]) + PosRateW'(c_entry_q[r][1]) +
          PosRateW'(c_entry_q[r][2]) + PosRateW'(c_entry_q[r][3]) + PosRateW'(c_entry_q[r][4]) +
          PosRateW'({c_bypass_q[r], {RateFracW{1'b0}}});
    end
    for (int unsigned i = 0; i < 4; i++) begin
      d_tail_q[i] <= (c_tail_q[4*i] ? TileRateW'(c_entry_q[4*i][0]) : '0) +
          (c_tail_q[4*i+1] ? TileRateW'(c_entry_q[4*i+1][0]) : '0) +
          (c_tail_q[4*i+2] ? TileRateW'(c_entry_q[4*i+2][0]) : '0) +
          (c_tail_q[4*i+3] ? TileRateW'(c_entry_q[4*i+3][0]) : '0);
    end
    d_csbf_q      <= c_csbf_q;
    d_tail_csbf_q <= c_tail_csbf_q;

    for (int unsigned i = 0; i < 4; i++) begin
      e_rate_q[i] <= TileRateW'(d_rate_q[4*i]) + TileRateW'(d_rate_q[4*i+1]) +
          TileRateW'(d_rate_q[4*i+2]) + TileRateW'(d_rate_q[4*i+3]);
    end
    e_tail_q <= d_tail_q[0] + d_tail_q[1] + d_tail_q[2] + d_tail_q[3] + TileRateW'(d_tail_csbf_q);
    e_csbf_q <= d_csbf_q;

    f_full_q <= e_rate_q[0] + e_rate_q[1] + e_rate_q[2] + e_rate_q[3] + TileRateW'(e_csbf_q) -
        (side_q[4].hide ? TileRateW'(1 << RateFracW) : '0);
    f_tail_q <= e_tail_q;

    g_full_q <= f_full_q;
    g_last_q <= f_full_q - f_tail_q;
    g_tail_q <= f_tail_q;
  end

  assign out_valid_o   = valid_q[Stages-1];
  assign out_hold_o    = side_q[Stages-1].hold;
  assign out_nonzero_o = side_q[Stages-1].nonzero;
  assign out_full_o    = RateTotalW'(g_full_q);
  assign out_last_o    = RateTotalW'(g_last_q);
  assign out_tail_o    = RateTotalW'(g_tail_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `DTQ_ASSERT(OneKind, out_valid_o |-> !(out_hold_o && out_nonzero_o))
  `DTQ_ASSERT(TailWithinFull, (out_valid_o && out_nonzero_o) |-> (g_tail_q <= g_full_q))
  `DTQ_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
