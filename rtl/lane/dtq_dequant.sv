// =============================================================================
// dtq_dequant.sv : normative reconstruction and block distortion
// =============================================================================

`include "dtq_assert.svh"

module dtq_dequant
  import dtq_pkg::*;
#(
    parameter int unsigned LaneId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Decided CGs from group decision
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  dtq_cg_tile_t in_i,

    // Result tiles to the rings
    output logic             res_valid_o,
    input  logic             res_ready_i,
    output dtq_result_tile_t res_o,

    // Block summary
    output logic          done_valid_o,
    input  logic          done_ready_i,
    output dtq_blk_done_t done_o
);

  localparam int unsigned RowCoefs = 4;
  localparam int unsigned NumRows = 4;
  localparam int unsigned ResDepth = 4;
  localparam int unsigned DoneDepth = 2;
  localparam int unsigned DzW = CoefW + 1;
  localparam int unsigned WaW = WeightW + 7;
  localparam int unsigned ProdW = DzW + WaW;
  localparam int unsigned ErrW = CoefW + 2;
  localparam int unsigned SqW = 2 * ErrW;
  localparam int unsigned SkipW = SumSqW + CgIdxW;
  localparam int unsigned RowSumW = DistW;
  localparam int unsigned ResCountW = $clog2(ResDepth + 1);
  localparam int unsigned DoneCountW = $clog2(DoneDepth + 1);

  localparam int unsigned NumScales = 12;

  // Level scale a[gamma][m], entry 6 * gamma + m
  localparam logic [NumScales*7-1:0] ScaleTable = {
    7'd102, 7'd90, 7'd80, 7'd72, 7'd64, 7'd57, 7'd72, 7'd64, 7'd57, 7'd51, 7'd45, 7'd40
  };

  typedef logic signed [CoefW-1:0] coef_t;

  // Block fields kept until the block's distortion is complete
  typedef struct packed {
    logic [JobIdW-1:0]  job;
    dtq_job_hdr_t       hdr;
    logic [LambdaW-1:0] lambda;
    logic [CountW-1:0]  nonzero;
    logic [PosW-1:0]    last_x;
    logic [PosW-1:0]    last_y;
  } blk_info_t;

  // Row in flight
  typedef struct packed {
    logic [JobIdW-1:0]              job;
    logic [CgPosW-1:0]              cg_x;
    logic [CgPosW-1:0]              cg_y;
    logic [1:0]                     row;
    logic                           blk_first;
    logic                           blk_last;
    logic [SkipW-1:0]               start_sum;
    logic [RowCoefs-1:0][CoefW-1:0] level;
    logic [RowCoefs-1:0][CoefW-1:0] coef;
  } row_meta_t;

  // ---------------------------------------------------------------------------
  // Tile intake and row sequencing
  // ---------------------------------------------------------------------------
  logic                          out_of_reset_q;
  logic                          busy_q;
  logic         [           1:0] row_q;
  // The block summary fields are taken from the input with the last tile
  /* verilator lint_off UNUSEDSIGNAL */
  dtq_cg_tile_t                  tile_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          row_last;
  logic                          accept;
  logic         [ ResCountW-1:0] res_credit_q;
  logic         [DoneCountW-1:0] done_credit_q;
  logic                          res_pop;
  logic                          done_pop;
  logic                          credit_ok;

  assign row_last = busy_q && (row_q == 2'(NumRows - 1));
  assign credit_ok  = (res_credit_q < ResCountW'(ResDepth)) &&
                      (!in_i.blk_last || (done_credit_q < DoneCountW'(DoneDepth)));
  assign in_ready_o = out_of_reset_q && (!busy_q || row_last) && credit_ok;
  assign accept = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      busy_q         <= 1'b0;
      row_q          <= '0;
      res_credit_q   <= '0;
      done_credit_q  <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      if (accept) begin
        busy_q <= 1'b1;
        row_q  <= '0;
      end else if (row_last) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        row_q <= row_q + 2'd1;
      end
      res_credit_q <= res_credit_q + ResCountW'(accept) - ResCountW'(res_pop);
      done_credit_q <= done_credit_q + DoneCountW'(accept && in_i.blk_last) - DoneCountW'(done_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      tile_q <= in_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: dz and weight times scale
  // ---------------------------------------------------------------------------
  logic                                s1_valid_q;
  row_meta_t                           s1_meta_q;
  logic        [RowCoefs-1:0][DzW-1:0] s1_dz_q;
  logic        [RowCoefs-1:0][WaW-1:0] s1_wa_q;
  logic signed [         5:0]          s1_shift_q;
  logic        [         6:0]          s1_scale;
  row_meta_t                           s0_meta;
  logic        [RowCoefs-1:0][DzW-1:0] s0_dz;
  logic        [RowCoefs-1:0][WaW-1:0] s0_wa;

  assign s1_scale = ScaleTable[(4'(tile_q.params.q.gamma ? 4'd6 : 4'd0) +
                                4'(tile_q.params.q.rem_m))*7+:7];

  always_comb begin
    coef_t               level;
    logic  [WeightW-1:0] weight;
    logic                q1;
    s0_meta           = '0;
    s0_meta.job       = tile_q.job;
    s0_meta.cg_x      = tile_q.cg_x;
    s0_meta.cg_y      = tile_q.cg_y;
    s0_meta.row       = row_q;
    s0_meta.blk_first = tile_q.blk_first;
    s0_meta.blk_last  = tile_q.blk_last;
    s0_meta.start_sum = (tile_q.blk_first && (row_q == '0)) ? tile_q.skipped_sumsq : '0;
    for (int unsigned i = 0; i < RowCoefs; i++) begin
      level            = coef_t'(tile_q.level[row_q*RowCoefs+i]);
      weight           = tile_q.params.hdr.ts ? WeightW'(16) : tile_q.weight[row_q*RowCoefs+i];
      q1               = tile_q.state[row_q*RowCoefs+i][1];
      s0_meta.level[i] = tile_q.level[row_q*RowCoefs+i];
      s0_meta.coef[i]  = tile_q.coef[row_q*RowCoefs+i];
      s0_wa[i]         = WaW'(weight) * WaW'(s1_scale);
      if (tile_q.params.q.dq) begin
        s0_dz[i] = (DzW'(level) <<< 1);
        if (q1 && (level > 0)) begin
          s0_dz[i] = s0_dz[i] - DzW'(1);
        end else if (q1 && (level < 0)) begin
          s0_dz[i] = s0_dz[i] + DzW'(1);
        end
      end else begin
        s0_dz[i] = DzW'(level);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      s1_meta_q <= s0_meta;
      s1_dz_q <= s0_dz;
      s1_wa_q <= s0_wa;
      s1_shift_q <= 6'(signed'({2'b0, tile_q.params.q.bd_shift})) -
                    6'(signed'({2'b0, tile_q.params.q.shift_p}));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: product
  // ---------------------------------------------------------------------------
  logic                                  s2_valid_q;
  row_meta_t                             s2_meta_q;
  logic signed [         5:0]            s2_shift_q;
  logic        [RowCoefs-1:0][ProdW-1:0] s2_prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_meta_q  <= s1_meta_q;
      s2_shift_q <= s1_shift_q;
      for (int unsigned i = 0; i < RowCoefs; i++) begin
        s2_prod_q[i] <= ProdW'($signed(ProdW'($signed(s1_dz_q[i])) * $signed({1'b0, s1_wa_q[i]})));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rounding offset
  // ---------------------------------------------------------------------------
  logic                                s3_valid_q;
  row_meta_t                           s3_meta_q;
  logic signed [         5:0]          s3_shift_q;
  logic        [RowCoefs-1:0][ProdW:0] s3_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_meta_q  <= s2_meta_q;
      s3_shift_q <= s2_shift_q;
      for (int unsigned i = 0; i < RowCoefs; i++) begin
        if (s2_shift_q > 6'sd0) begin
          s3_sum_q[i] <= (ProdW + 1)'($signed(s2_prod_q[i])) +
              ((ProdW + 1)'(1) << (s2_shift_q - 6'sd1));
        end else begin
          s3_sum_q[i] <= (ProdW + 1)'($signed(s2_prod_q[i]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: shift and clip
  // ---------------------------------------------------------------------------
  localparam int unsigned WideW = ProdW + 9;

  logic                                s4_valid_q;
  row_meta_t                           s4_meta_q;
  logic      [RowCoefs-1:0][CoefW-1:0] s4_recon_q;
  logic      [RowCoefs-1:0][CoefW-1:0] s3_recon;

  always_comb begin
    logic signed [WideW-1:0] wide;
    for (int unsigned i = 0; i < RowCoefs; i++) begin
      wide = WideW'($signed(s3_sum_q[i]));
      if (s3_shift_q > 6'sd0) begin
        wide = wide >>> s3_shift_q;
      end else begin
        wide = wide <<< (-s3_shift_q);
      end
      if (wide > WideW'(32767)) begin
        s3_recon[i] = 16'sd32767;
      end else if (wide < -WideW'(32768)) begin
        s3_recon[i] = -16'sd32768;
      end else begin
        s3_recon[i] = wide[CoefW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_meta_q  <= s3_meta_q;
      s4_recon_q <= s3_recon;
    end
  end

  // ---------------------------------------------------------------------------
  // Result tile assembly
  // ---------------------------------------------------------------------------
  logic             [TileCoefs-1:0][CoefW-1:0] asm_level_q;
  logic             [TileCoefs-1:0][CoefW-1:0] asm_recon_q;
  dtq_result_tile_t                            res_push_data;
  logic                                        res_push;
  logic                                        res_push_ready;
  logic             [ResCountW-1:0]            res_count;

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      asm_level_q[s4_meta_q.row*RowCoefs+:RowCoefs] <= s4_meta_q.level;
      asm_recon_q[s4_meta_q.row*RowCoefs+:RowCoefs] <= s4_recon_q;
    end
  end

  always_comb begin
    res_push_data                                         = '0;
    res_push_data.job                                     = s4_meta_q.job;
    res_push_data.lane                                    = LaneW'(LaneId);
    res_push_data.cg_x                                    = s4_meta_q.cg_x;
    res_push_data.cg_y                                    = s4_meta_q.cg_y;
    res_push_data.level                                   = asm_level_q;
    res_push_data.recon                                   = asm_recon_q;
    res_push_data.level[s4_meta_q.row*RowCoefs+:RowCoefs] = s4_meta_q.level;
    res_push_data.recon[s4_meta_q.row*RowCoefs+:RowCoefs] = s4_recon_q;
  end

  assign res_push = s4_valid_q && (s4_meta_q.row == 2'(NumRows - 1));
  assign res_pop  = res_valid_o && res_ready_i;

  dtq_fifo #(
      .Depth(ResDepth),
      .Width($bits(dtq_result_tile_t))
  ) u_res_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (res_push),
      .in_ready_o (res_push_ready),
      .in_data_i  (res_push_data),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_o),
      .count_o    (res_count)
  );

  // ---------------------------------------------------------------------------
  // Stages 5 to 7: error, square, row sum
  // ---------------------------------------------------------------------------
  logic                          s5_valid_q;
  logic [         1:0]           s5_row_q;
  logic                          s5_first_q;
  logic                          s5_last_q;
  logic [   SkipW-1:0]           s5_start_q;
  logic [RowCoefs-1:0][ErrW-1:0] s5_err_q;
  logic                          s6_valid_q;
  logic [         1:0]           s6_row_q;
  logic                          s6_first_q;
  logic                          s6_last_q;
  logic [   SkipW-1:0]           s6_start_q;
  logic [RowCoefs-1:0][ SqW-1:0] s6_sq_q;
  logic                          s7_valid_q;
  logic                          s7_first_q;
  logic                          s7_done_q;
  logic [ RowSumW-1:0]           s7_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
      s7_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_row_q   <= s4_meta_q.row;
      s5_first_q <= s4_meta_q.blk_first;
      s5_last_q  <= s4_meta_q.blk_last;
      s5_start_q <= s4_meta_q.start_sum;
      for (int unsigned i = 0; i < RowCoefs; i++) begin
        s5_err_q[i] <= ErrW'($signed(s4_meta_q.coef[i])) - ErrW'($signed(s4_recon_q[i]));
      end
    end
    if (s5_valid_q) begin
      s6_row_q   <= s5_row_q;
      s6_first_q <= s5_first_q;
      s6_last_q  <= s5_last_q;
      s6_start_q <= s5_start_q;
      for (int unsigned i = 0; i < RowCoefs; i++) begin
        s6_sq_q[i] <= SqW'($signed(s5_err_q[i]) * $signed(s5_err_q[i]));
      end
    end
    if (s6_valid_q) begin
      s7_first_q <= s6_first_q && (s6_row_q == '0);
      s7_done_q <= s6_last_q && (s6_row_q == 2'(NumRows - 1));
      s7_sum_q   <= RowSumW'(s6_start_q) + RowSumW'(s6_sq_q[0]) + RowSumW'(s6_sq_q[1]) +
                    RowSumW'(s6_sq_q[2]) + RowSumW'(s6_sq_q[3]);
    end
  end

  // ---------------------------------------------------------------------------
  // Block distortion and summary
  // ---------------------------------------------------------------------------
  logic          [DistW-1:0] dist_q;
  logic          [DistW-1:0] dist_next;
  blk_info_t                 info_push_data;
  blk_info_t                 info_head;
  logic                      info_push;
  logic                      info_push_ready;
  logic                      info_valid;
  logic          [      1:0] info_count;
  dtq_blk_done_t             done_push_data;
  logic                      done_push;
  logic                      done_push_ready;
  logic          [      1:0] done_count;

  assign dist_next = (s7_first_q ? '0 : dist_q) + s7_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_q <= '0;
    end else if (s7_valid_q) begin
      dist_q <= dist_next;
    end
  end

  assign info_push              = accept && in_i.blk_last;
  assign info_push_data.job     = in_i.job;
  assign info_push_data.hdr     = in_i.params.hdr;
  assign info_push_data.lambda  = in_i.params.q.lambda;
  assign info_push_data.nonzero = in_i.nonzero;
  assign info_push_data.last_x  = in_i.last_x;
  assign info_push_data.last_y  = in_i.last_y;

  dtq_fifo #(
      .Depth(DoneDepth),
      .Width($bits(blk_info_t))
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (info_push),
      .in_ready_o (info_push_ready),
      .in_data_i  (info_push_data),
      .out_valid_o(info_valid),
      .out_ready_i(done_push),
      .out_data_o (info_head),
      .count_o    (info_count)
  );

  assign done_push = s7_valid_q && s7_done_q;
  assign done_pop  = done_valid_o && done_ready_i;

  always_comb begin
    done_push_data             = '0;
    done_push_data.job         = info_head.job;
    done_push_data.hdr         = info_head.hdr;
    done_push_data.lambda      = info_head.lambda;
    done_push_data.distortion  = dist_next;
    done_push_data.nonzero     = info_head.nonzero;
    done_push_data.any_nonzero = (info_head.nonzero != '0);
    done_push_data.last_x      = info_head.last_x;
    done_push_data.last_y      = info_head.last_y;
  end

  dtq_fifo #(
      .Depth(DoneDepth),
      .Width($bits(dtq_blk_done_t))
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_push),
      .in_ready_o (done_push_ready),
      .in_data_i  (done_push_data),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o),
      .count_o    (done_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_HANDSHAKE(ResHandshake, res_valid_o, res_ready_i, res_o)
  `DTQ_ASSERT_HANDSHAKE(DoneHandshake, done_valid_o, done_ready_i, done_o)
  `DTQ_ASSERT_KNOWN(InReadyKnown, in_ready_o)
  `DTQ_ASSERT(ResNoOverflow, res_push |-> res_push_ready)
  `DTQ_ASSERT(DoneNoOverflow, done_push |-> (done_push_ready && info_valid))
  `DTQ_ASSERT(InfoNoOverflow, info_push |-> info_push_ready)
  `DTQ_ASSERT(ResCreditCovers, 32'(res_count) <= 32'(res_credit_q))
  `DTQ_ASSERT(DoneCreditExact, 32'(done_count) + 32'(info_count) == 32'(done_credit_q))
  `DTQ_COVER(ResBackpressure, res_valid_o && !res_ready_i)
  `DTQ_COVER(BackToBackTiles, accept && busy_q)

endmodule
