// =============================================================================
// dtq_acct_tile.sv : rate of one CG tile from its final levels
// =============================================================================

`include "dtq_assert.svh"

module dtq_acct_tile
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Block controls
    input logic                           start_i,
    input logic                           flush_i,
    input logic                           ts_i,
    input logic                           dq_i,
    input logic                           sdh_i,
    input logic [RateRowW-1:0]            coef_row_i[4],
    input logic [         3:0][RateW-1:0] csbf_i,

    // Tile in, decoding order
    input logic                            in_valid_i,
    input logic [TileCoefs-1:0][CoefW-1:0] in_level_i,
    input logic [   CgPosW-1:0]            in_cg_x_i,
    input logic [   CgPosW-1:0]            in_cg_y_i,
    input logic                            in_first_i,
    input logic                            in_last_i,
    input logic [          3:0]            in_last_scan_i,

    // Rate of the tile
    output logic                  out_valid_o,
    output logic                  out_last_o,
    output logic [RateTotalW-1:0] out_rate_o
);

  localparam int unsigned NumCgs = 1 << CgPosW;
  localparam int unsigned A6W = 6;
  localparam int unsigned SumAbs1W = 5;
  localparam int unsigned NumSigW = 3;
  localparam int unsigned SumAbsW = 9;
  localparam int unsigned MagnitudeW = 16;
  localparam int unsigned BypassW = 6;
  localparam int unsigned PosRateW = 19;
  localparam int unsigned TileRateW = 24;
  localparam int unsigned RemW = 15;
  localparam int unsigned EntryIdxW = 6;
  localparam int unsigned NumTerms = 5;
  localparam int unsigned TsGt1Base = 6;
  localparam int unsigned TsParBase = 12;
  localparam int unsigned TsGt3Base = 14;
  localparam int unsigned TsSignBase = 16;
  localparam int unsigned TsGroupBase = 22;

  typedef logic [1:0][3:0][A6W-1:0] front_t;
  typedef logic [3:0][CoefW-1:0] edge_t;

  function automatic logic [1:0] next_state(input logic [1:0] state, input logic parity);
    logic [1:0] result;
    unique case (state)
      2'd0:    result = parity ? 2'd2 : 2'd0;
      2'd1:    result = parity ? 2'd0 : 2'd2;
      2'd2:    result = parity ? 2'd3 : 2'd1;
      default: result = parity ? 2'd1 : 2'd3;
    endcase
    return result;
  endfunction

  function automatic logic [RateW-1:0] row_entry(input logic [RateRowW-1:0] row,
                                                 input logic [EntryIdxW-1:0] index);
    return row[RateW*index+:RateW];
  endfunction

  // ===========================================================================
  // Stage A: magnitudes, template sums, DQ states
  // ===========================================================================
  front_t                  row_front_q    [   NumCgs];
  front_t                  col_front_q    [   NumCgs];
  logic   [    NumCgs-1:0] row_coded_q;
  logic   [    NumCgs-1:0] col_coded_q;
  logic   [           1:0] state_q;
  edge_t                   ts_left_q      [   NumCgs];
  edge_t                   ts_above_q     [   NumCgs];
  logic                    ts_any_coded_q;
  logic                    ts_inferred;
  logic   [           1:0] ts_count       [TileCoefs];
  logic   [MagnitudeW-1:0] ts_pred        [TileCoefs];
  logic   [           1:0] ts_sign        [TileCoefs];

  logic   [MagnitudeW-1:0] mag            [TileCoefs];
  logic   [       A6W-1:0] a6             [TileCoefs];
  front_t                  right_front;
  front_t                  below_front;
  logic                    cg_nonzero;
  logic                    cg_coded;
  logic   [ TileCoefs-1:0] pos_coded;
  logic   [ TileCoefs-1:0] pos_last;
  logic   [           1:0] pos_state      [TileCoefs];
  logic   [           1:0] state_d;
  logic   [           3:0] first_nz;
  logic   [           3:0] last_nz;
  logic                    hide;
  logic   [     RateW-1:0] csbf_cost;
  logic   [  SumAbs1W-1:0] sum_abs1       [TileCoefs];
  logic   [   NumSigW-1:0] num_sig        [TileCoefs];
  logic   [   SumAbsW-1:0] sum_abs        [TileCoefs];
  logic   [           1:0] diag_class     [TileCoefs];

  assign right_front = row_front_q[in_cg_y_i];
  assign below_front = col_front_q[in_cg_x_i];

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
      logic [A6W-1:0] near[5];
      int unsigned x;
      int unsigned y;
      x           = r % 4;
      y           = r / 4;
      near[0]     = neighbour(a6, right_front, below_front, x + 1, y);
      near[1]     = neighbour(a6, right_front, below_front, x + 2, y);
      near[2]     = neighbour(a6, right_front, below_front, x, y + 1);
      near[3]     = neighbour(a6, right_front, below_front, x, y + 2);
      near[4]     = neighbour(a6, right_front, below_front, x + 1, y + 1);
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

  // Coded positions, states and the hidden sign
  always_comb begin
    logic [1:0] state;
    cg_nonzero = 1'b0;
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      cg_nonzero = cg_nonzero || (mag[r] != '0);
    end
    // Transform skip infers the flag of CG N-1 only, and only when no earlier CG
    // holds a level. The flag of CG 0 is coded.
    ts_inferred = in_last_i && !ts_any_coded_q;
    cg_coded    = ts_i ? (cg_nonzero || ts_inferred) : (cg_nonzero || in_first_i || in_last_i);

    for (int unsigned r = 0; r < TileCoefs; r++) begin
      pos_coded[r] = cg_coded && (ts_i || !in_first_i || (CgRasterScan[r] <= in_last_scan_i));
      pos_last[r]  = !ts_i && in_first_i && (CgRasterScan[r] == in_last_scan_i);
    end

    // Decoding order runs from scan index 15 down to 0
    state = in_first_i ? 2'd0 : state_q;
    for (int n = TileCoefs - 1; n >= 0; n--) begin
      logic [3:0] r;
      r            = CgScanRaster[n];
      pos_state[r] = state;
      if (pos_coded[r] && dq_i) begin
        state = next_state(state, mag[r][0]);
      end
    end
    state_d  = state;

    first_nz = '0;
    last_nz  = '0;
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
    hide = sdh_i && cg_nonzero && ((last_nz - first_nz) > 4'd3);

    csbf_cost = '0;
    if (ts_i) begin
      if (!ts_inferred) begin
        csbf_cost = row_entry(
          coef_row_i[0],
          EntryIdxW'(TsGroupBase) +
                              EntryIdxW'(2 * (32'(row_coded_q[in_cg_y_i]) +
                                              32'(col_coded_q[in_cg_x_i]))) +
                              EntryIdxW'(cg_nonzero)
        );
      end
    end else if (!in_first_i && !in_last_i) begin
      csbf_cost = csbf_i[{row_coded_q[in_cg_y_i]||col_coded_q[in_cg_x_i], cg_nonzero}];
    end
  end

  // Transform-skip template: left and above levels, signed
  always_comb begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      logic signed [CoefW-1:0] left;
      logic signed [CoefW-1:0] above;
      logic [MagnitudeW-1:0] left_mag;
      logic [MagnitudeW-1:0] above_mag;
      logic signed [2:0] sign_sum;
      left        = (r % 4 != 0) ? in_level_i[r-1] : ts_left_q[in_cg_y_i][r/4];
      above       = (r >= 4) ? in_level_i[r-4] : ts_above_q[in_cg_x_i][r%4];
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

  // Frontiers: the two left columns and two top rows of the last CG per row and column
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_coded_q    <= '0;
      col_coded_q    <= '0;
      state_q        <= '0;
      ts_any_coded_q <= 1'b0;
      for (int unsigned i = 0; i < NumCgs; i++) begin
        row_front_q[i] <= '0;
        col_front_q[i] <= '0;
        ts_left_q[i]   <= '0;
        ts_above_q[i]  <= '0;
      end
    end else if (start_i) begin
      row_coded_q    <= '0;
      col_coded_q    <= '0;
      state_q        <= '0;
      ts_any_coded_q <= 1'b0;
      for (int unsigned i = 0; i < NumCgs; i++) begin
        row_front_q[i] <= '0;
        col_front_q[i] <= '0;
        ts_left_q[i]   <= '0;
        ts_above_q[i]  <= '0;
      end
    end else if (in_valid_i && !flush_i) begin
      row_coded_q[in_cg_y_i] <= cg_nonzero;
      col_coded_q[in_cg_x_i] <= cg_nonzero;
      state_q                <= state_d;
      ts_any_coded_q         <= ts_any_coded_q || cg_nonzero;
      for (int unsigned j = 0; j < 4; j++) begin
        ts_left_q[in_cg_y_i][j]  <= in_level_i[4*j+3];
        ts_above_q[in_cg_x_i][j] <= in_level_i[12+j];
      end
      for (int unsigned i = 0; i < 2; i++) begin
        for (int unsigned j = 0; j < 4; j++) begin
          row_front_q[in_cg_y_i][i][j] <= a6[4*j+i];
          col_front_q[in_cg_x_i][i][j] <= a6[4*i+j];
        end
      end
    end
  end

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================
  logic [5:0] valid_q;
  logic [5:0] last_q;
  logic [RateW-1:0] csbf_q[5];
  logic [4:0] hide_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      last_q  <= '0;
      hide_q  <= '0;
    end else if (flush_i || start_i) begin
      valid_q <= '0;
      last_q  <= '0;
      hide_q  <= '0;
    end else begin
      valid_q <= {valid_q[4:0], in_valid_i};
      last_q  <= {last_q[4:0], in_last_i};
      hide_q  <= {hide_q[3:0], hide};
    end
  end

  always_ff @(posedge clk_i) begin
    csbf_q[0] <= csbf_cost;
    for (int unsigned i = 1; i < 5; i++) begin
      csbf_q[i] <= csbf_q[i-1];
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
  logic [           1:0] a_ts_count_q[TileCoefs];
  logic [MagnitudeW-1:0] a_ts_pred_q [TileCoefs];
  logic [           1:0] a_ts_sign_q [TileCoefs];

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      a_mag_q[r]      <= pos_coded[r] ? mag[r] : '0;
      a_sum_abs1_q[r] <= sum_abs1[r];
      a_num_sig_q[r]  <= num_sig[r];
      a_sum_abs_q[r]  <= sum_abs[r];
      a_state_q[r]    <= dq_i ? pos_state[r] : 2'd0;
      a_diag_q[r]     <= ts_i ? 2'd0 : diag_class[r];
      a_sig_on_q[r]   <= pos_coded[r] && !pos_last[r];
      a_neg_q[r]      <= in_level_i[r][CoefW-1];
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
      if (ts_i) begin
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
      if (ts_i && nonzero) begin
        if (a_mag_q[r] == a_ts_pred_q[r]) begin
          coded = MagnitudeW'(1);
        end else if (a_mag_q[r] < a_ts_pred_q[r]) begin
          coded = a_mag_q[r] + 1'b1;
        end
      end
      remainder = (coded > MagnitudeW'(3)) ? RemW'((coded - MagnitudeW'(4)) >> 1) : '0;

      b_sig_idx_q[r] <= ts_i ? SigIdxW'(2 * a_ts_count_q[r]) + SigIdxW'(nonzero) :
          SigIdxW'(8 * state_set + 2 * sig_class) + SigIdxW'(nonzero);
      b_gtx_class_q[r] <= gtx_class;
      b_ts_count_q[r] <= a_ts_count_q[r];
      b_sign_idx_q[r] <= 3'(2 * a_ts_sign_q[r]) + 3'(a_neg_q[r]);
      b_term_on_q[r] <= {
        ts_i && nonzero, coded > MagnitudeW'(1), coded > MagnitudeW'(1), nonzero, a_sig_on_q[r]
      };
      b_ts_q[r] <= ts_i;
      b_gt1_q[r] <= (coded > MagnitudeW'(1));
      b_odd_q[r] <= coded[0];
      b_gt3_q[r] <= (coded > MagnitudeW'(3));
      b_bypass_sign_q[r] <= !ts_i && nonzero;
      b_rice_q[r] <= rice;
      b_quot_q[r] <= remainder >> rice;
      b_diag_q[r] <= a_diag_q[r];
    end
  end

  // ===========================================================================
  // Stage C: table entries and bypass bits
  // ===========================================================================
  logic [  RateW-1:0] c_entry_q [TileCoefs] [NumTerms];
  logic [BypassW-1:0] c_bypass_q[TileCoefs];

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
    end
  end

  // ===========================================================================
  // Stages D to F: sums
  // ===========================================================================
  logic [PosRateW-1:0] d_rate_q[TileCoefs];
  logic [TileRateW-1:0] e_rate_q[4];
  logic [TileRateW-1:0] f_rate_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      d_rate_q[r] <= PosRateW'(c_entry_q[r][0]) + PosRateW'(c_entry_q[r][1]) +
          PosRateW'(c_entry_q[r][2]) + PosRateW'(c_entry_q[r][3]) + PosRateW'(c_entry_q[r][4]) +
          PosRateW'({c_bypass_q[r], {RateFracW{1'b0}}});
    end
    for (int unsigned i = 0; i < 4; i++) begin
      e_rate_q[i] <= TileRateW'(d_rate_q[4*i]) + TileRateW'(d_rate_q[4*i+1]) +
          TileRateW'(d_rate_q[4*i+2]) + TileRateW'(d_rate_q[4*i+3]);
    end
    f_rate_q <= e_rate_q[0] + e_rate_q[1] + e_rate_q[2] + e_rate_q[3] + TileRateW'(csbf_q[4]) -
        (hide_q[4] ? TileRateW'(1 << RateFracW) : '0);
  end

  assign out_valid_o = valid_q[5];
  assign out_last_o  = last_q[5];
  assign out_rate_o  = RateTotalW'(f_rate_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `DTQ_ASSERT(NoTileAtStart, start_i |-> !in_valid_i)
  `DTQ_ASSERT(RegionCoords,
              (in_valid_i && !ts_i) |-> (in_last_i == ((in_cg_x_i == '0) && (in_cg_y_i == '0))))
  `DTQ_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
