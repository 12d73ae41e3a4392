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

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned NumHalves = 2;
  localparam int unsigned HalfCoefs = TileCoefs / NumHalves;
  localparam int unsigned DzW = CoefW + 1;
  localparam int unsigned WaW = WeightW + 7;
  localparam int unsigned ProdW = DzW + WaW;
  localparam int unsigned WideW = ProdW + 9;
  localparam int unsigned ErrW = CoefW + 2;
  localparam int unsigned SqW = 2 * ErrW;
  localparam int unsigned SkipW = SumSqW + CgIdxW;
  localparam int unsigned TermW = CoefW + 2;
  localparam int unsigned HalfQW = TermW + $clog2(TileCoefs / 2);
  localparam int unsigned NumScales = 12;

  // A tile holds a result credit for the five cycles from its intake to its
  // output, so three credits keep up with one tile every two cycles. A
  // block's summary place is held for the nine cycles from its last tile's
  // intake until the summary is taken, so five places let one-tile blocks
  // through at the same rate.
  localparam int unsigned ResDepth = 3;
  localparam int unsigned DoneDepth = 5;
  localparam int unsigned ResCountW = $clog2(ResDepth + 1);
  localparam int unsigned DoneIdxW = $clog2(DoneDepth);
  localparam int unsigned DoneCountW = $clog2(DoneDepth + 1);

  // Level scale a[gamma][m], entry 6 * gamma + m
  localparam logic [NumScales*7-1:0] ScaleTable = {
    7'd102, 7'd90, 7'd80, 7'd72, 7'd64, 7'd57, 7'd72, 7'd64, 7'd57, 7'd51, 7'd45, 7'd40
  };

  typedef logic signed [CoefW-1:0] coef_t;
  typedef logic signed [DzW-1:0] dz_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [ErrW-1:0] err_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [HalfQW-1:0] half_q_t;
  typedef logic signed [QSumW-1:0] qsum_t;
  typedef logic [DoneIdxW-1:0] done_idx_t;

  // Half tile in flight
  typedef struct packed {
    logic [JobIdW-1:0]                   job;
    logic [CgPosW-1:0]                   cg_x;
    logic [CgPosW-1:0]                   cg_y;
    logic                                half;
    logic                                blk_first;
    logic                                blk_last;
    logic [SkipW-1:0]                    start_sum;
    logic [HalfCoefs-1:0][CoefW-1:0]     level;
    logic [HalfCoefs-1:0][1:0]           state;
    logic [HalfCoefs-1:0][JointRhoW-1:0] rho;
  } half_meta_t;

  function automatic done_idx_t next_done(done_idx_t index);
    return (32'(index) == DoneDepth - 1) ? '0 : index + DoneIdxW'(1);
  endfunction

  // rho r for rho in -2..2: r or 2r by the low bits, negated by the sign bit
  function automatic term_t rho_term(logic signed [JointRhoW-1:0] rho, coef_t recon);
    term_t magnitude;
    if (rho[0]) begin
      magnitude = TermW'(recon);
    end else if (rho[1]) begin
      magnitude = TermW'(recon) <<< 1;
    end else begin
      magnitude = '0;
    end
    return rho[JointRhoW-1] ? -magnitude : magnitude;
  endfunction

  function automatic logic rho_in_range(logic [TileCoefs-1:0][JointRhoW-1:0] rho);
    rho_in_range = 1'b1;
    for (int unsigned i = 0; i < TileCoefs; i++) begin
      if ((signed'(rho[i]) > 3'sd2) || (signed'(rho[i]) < -3'sd2)) begin
        rho_in_range = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tile intake and half sequencing
  // ---------------------------------------------------------------------------
  logic                          out_of_reset_q;
  logic                          busy_q;
  logic                          half_q;
  // The block summary fields are taken from the input with the last tile
  /* verilator lint_off UNUSEDSIGNAL */
  dtq_cg_tile_t                  tile_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          half_last;
  logic                          accept;
  logic         [ ResCountW-1:0] res_credit_q;
  logic         [DoneCountW-1:0] done_used_q;
  logic                          res_pop;
  logic                          done_pop;
  logic                          credit_ok;

  assign half_last = busy_q && half_q;
  assign credit_ok  = (res_credit_q < ResCountW'(ResDepth)) &&
                      (!in_i.blk_last || (done_used_q < DoneCountW'(DoneDepth)));
  assign in_ready_o = out_of_reset_q && (!busy_q || half_last) && credit_ok;
  assign accept = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      busy_q         <= 1'b0;
      half_q         <= 1'b0;
      res_credit_q   <= '0;
      done_used_q    <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      if (accept) begin
        busy_q <= 1'b1;
        half_q <= 1'b0;
      end else if (half_last) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        half_q <= 1'b1;
      end
      res_credit_q <= res_credit_q + ResCountW'(accept) - ResCountW'(res_pop);
      done_used_q  <= done_used_q + DoneCountW'(accept && in_i.blk_last) - DoneCountW'(done_pop);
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
  logic                                   s1_valid_q;
  half_meta_t                             s1_meta_q;
  logic        [HalfCoefs-1:0][CoefW-1:0] s1_coef_q;
  dz_t         [HalfCoefs-1:0]            s1_dz_q;
  logic        [HalfCoefs-1:0][  WaW-1:0] s1_wa_q;
  logic signed [          5:0]            s1_shift_q;
  logic        [          6:0]            s0_scale;
  half_meta_t                             s0_meta;
  logic        [HalfCoefs-1:0][CoefW-1:0] s0_coef;
  dz_t         [HalfCoefs-1:0]            s0_dz;
  logic        [HalfCoefs-1:0][  WaW-1:0] s0_wa;

  assign s0_scale = ScaleTable[(4'(tile_q.params.q.gamma ? 4'd6 : 4'd0) +
                                4'(tile_q.params.q.rem_m))*7+:7];

  always_comb begin
    coef_t               level;
    logic  [WeightW-1:0] weight;
    logic                q1;
    s0_meta           = '0;
    s0_meta.job       = tile_q.job;
    s0_meta.cg_x      = tile_q.cg_x;
    s0_meta.cg_y      = tile_q.cg_y;
    s0_meta.half      = half_q;
    s0_meta.blk_first = tile_q.blk_first;
    s0_meta.blk_last  = tile_q.blk_last;
    s0_meta.start_sum = (tile_q.blk_first && !half_q) ? tile_q.skipped_sumsq : '0;
    for (int unsigned i = 0; i < HalfCoefs; i++) begin
      level            = coef_t'(tile_q.level[half_q*HalfCoefs+i]);
      weight           = tile_q.params.hdr.ts ? WeightW'(16) : tile_q.weight[half_q*HalfCoefs+i];
      q1               = tile_q.state[half_q*HalfCoefs+i][1];
      s0_meta.level[i] = tile_q.level[half_q*HalfCoefs+i];
      s0_coef[i]       = tile_q.coef[half_q*HalfCoefs+i];
      s0_meta.state[i] = tile_q.state[half_q*HalfCoefs+i];
      s0_meta.rho[i]   = tile_q.rho[half_q*HalfCoefs+i];
      s0_wa[i]         = WaW'(weight) * WaW'(s0_scale);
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
      s1_coef_q <= s0_coef;
      s1_dz_q <= s0_dz;
      s1_wa_q <= s0_wa;
      s1_shift_q <= 6'(signed'({2'b0, tile_q.params.q.bd_shift})) -
                    6'(signed'({2'b0, tile_q.params.q.shift_p}));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: product
  // ---------------------------------------------------------------------------
  logic                                   s2_valid_q;
  half_meta_t                             s2_meta_q;
  logic        [HalfCoefs-1:0][CoefW-1:0] s2_coef_q;
  logic signed [          5:0]            s2_shift_q;
  prod_t       [HalfCoefs-1:0]            s2_prod_q;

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
      s2_coef_q  <= s1_coef_q;
      s2_shift_q <= s1_shift_q;
      for (int unsigned i = 0; i < HalfCoefs; i++) begin
        s2_prod_q[i] <= prod_t'(ProdW'(s1_dz_q[i]) * $signed({1'b0, s1_wa_q[i]}));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rounding shift, clip and error
  // ---------------------------------------------------------------------------
  // floor((p + 2^(s - 1)) / 2^s) equals floor((floor(p / 2^(s - 1)) + 1) / 2),
  // so one shift by s - 1 and a short increment replace the wide rounding add.
  // A shift of s <= 0 becomes a left shift by 1 - s, and the increment then
  // falls into the bit that the last shift drops.
  logic                                  s3_valid_q;
  half_meta_t                            s3_meta_q;
  logic       [HalfCoefs-1:0][CoefW-1:0] s3_recon_q;
  err_t       [HalfCoefs-1:0]            s3_err_q;
  logic       [HalfCoefs-1:0][CoefW-1:0] s2_recon;
  err_t       [HalfCoefs-1:0]            s2_err;

  always_comb begin
    logic signed [WideW-1:0] wide;
    for (int unsigned i = 0; i < HalfCoefs; i++) begin
      wide = WideW'(s2_prod_q[i]);
      if (s2_shift_q > 6'sd0) begin
        wide = wide >>> (s2_shift_q - 6'sd1);
      end else begin
        wide = wide <<< (6'sd1 - s2_shift_q);
      end
      wide = (wide + WideW'(1)) >>> 1;
      if (wide > WideW'(32767)) begin
        s2_recon[i] = 16'sd32767;
      end else if (wide < -WideW'(32768)) begin
        s2_recon[i] = -16'sd32768;
      end else begin
        s2_recon[i] = wide[CoefW-1:0];
      end
      s2_err[i] = ErrW'(coef_t'(s2_coef_q[i])) - ErrW'(coef_t'(s2_recon[i]));
    end
  end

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
      s3_recon_q <= s2_recon;
      s3_err_q   <= s2_err;
    end
  end

  // ---------------------------------------------------------------------------
  // Result tile assembly
  // ---------------------------------------------------------------------------
  logic             [HalfCoefs-1:0][CoefW-1:0] asm_level_q;
  logic             [HalfCoefs-1:0][CoefW-1:0] asm_recon_q;
  logic             [HalfCoefs-1:0][      1:0] asm_state_q;
  dtq_result_tile_t                            res_push_data;
  logic                                        res_push;
  logic                                        res_push_ready;
  logic             [ResCountW-1:0]            res_count;

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && !s3_meta_q.half) begin
      asm_level_q <= s3_meta_q.level;
      asm_recon_q <= s3_recon_q;
      asm_state_q <= s3_meta_q.state;
    end
  end

  always_comb begin
    res_push_data       = '0;
    res_push_data.job   = s3_meta_q.job;
    res_push_data.lane  = LaneW'(LaneId);
    res_push_data.cg_x  = s3_meta_q.cg_x;
    res_push_data.cg_y  = s3_meta_q.cg_y;
    res_push_data.level = {s3_meta_q.level, asm_level_q};
    res_push_data.recon = {s3_recon_q, asm_recon_q};
    res_push_data.state = {s3_meta_q.state, asm_state_q};
  end

  // A tile goes straight to the output when the queue is empty, and joins the
  // queue only if the output does not take it in that cycle.
  logic             res_held_valid;
  dtq_result_tile_t res_held;

  assign res_push    = s3_valid_q && s3_meta_q.half && (res_held_valid || !res_ready_i);
  assign res_valid_o = res_held_valid || (s3_valid_q && s3_meta_q.half);
  assign res_o       = res_held_valid ? res_held : res_push_data;
  assign res_pop     = res_valid_o && res_ready_i;

  dtq_fifo #(
      .Depth(ResDepth),
      .Width($bits(dtq_result_tile_t))
  ) u_res_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (res_push),
      .in_ready_o (res_push_ready),
      .in_data_i  (res_push_data),
      .out_valid_o(res_held_valid),
      .out_ready_i(res_ready_i),
      .out_data_o (res_held),
      .count_o    (res_count)
  );

  // ---------------------------------------------------------------------------
  // Stages 4 to 6: square and rho r, half sums, block totals E and Q
  // ---------------------------------------------------------------------------
  logic                             s4_valid_q;
  logic                             s4_first_q;
  logic                             s4_done_q;
  logic    [    SkipW-1:0]          s4_start_q;
  logic    [HalfCoefs-1:0][SqW-1:0] s4_sq_q;
  term_t   [HalfCoefs-1:0]          s4_term_q;
  logic                             s5_valid_q;
  logic                             s5_first_q;
  logic                             s5_done_q;
  logic    [    DistW-1:0]          s5_sum_q;
  half_q_t                          s5_qsum_q;
  logic    [    DistW-1:0]          s4_sum;
  half_q_t                          s4_qsum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  always_comb begin
    s4_sum = DistW'(s4_start_q);
    for (int unsigned i = 0; i < HalfCoefs; i++) begin
      s4_sum = s4_sum + DistW'(s4_sq_q[i]);
    end
  end

  // Balanced tree of the eight terms
  always_comb begin
    half_q_t pair[HalfCoefs/2];
    half_q_t quad[HalfCoefs/4];
    for (int unsigned i = 0; i < HalfCoefs / 2; i++) begin
      pair[i] = HalfQW'(s4_term_q[2*i]) + HalfQW'(s4_term_q[2*i+1]);
    end
    for (int unsigned i = 0; i < HalfCoefs / 4; i++) begin
      quad[i] = pair[2*i] + pair[2*i+1];
    end
    s4_qsum = quad[0] + quad[1];
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_first_q <= s3_meta_q.blk_first && !s3_meta_q.half;
      s4_done_q  <= s3_meta_q.blk_last && s3_meta_q.half;
      s4_start_q <= s3_meta_q.start_sum;
      for (int unsigned i = 0; i < HalfCoefs; i++) begin
        s4_sq_q[i]   <= SqW'(s3_err_q[i] * s3_err_q[i]);
        s4_term_q[i] <= rho_term(s3_meta_q.rho[i], coef_t'(s3_recon_q[i]));
      end
    end
    if (s4_valid_q) begin
      s5_first_q <= s4_first_q;
      s5_done_q  <= s4_done_q;
      s5_sum_q   <= s4_sum;
      s5_qsum_q  <= s4_qsum;
    end
  end

  logic  [DistW-1:0] dist_q;
  logic  [DistW-1:0] dist_next;
  logic              dist_done;
  qsum_t             qsum_q;
  qsum_t             qsum_next;

  assign dist_next = (s5_first_q ? '0 : dist_q) + s5_sum_q;
  assign qsum_next = (s5_first_q ? '0 : qsum_q) + QSumW'(s5_qsum_q);
  assign dist_done = s5_valid_q && s5_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_q <= '0;
      qsum_q <= '0;
    end else if (s5_valid_q) begin
      dist_q <= dist_next;
      qsum_q <= qsum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Block summaries, written at the last tile's intake and completed by D
  // ---------------------------------------------------------------------------
  dtq_blk_done_t [DoneDepth-1:0] blk_q;
  logic          [DoneDepth-1:0] blk_ready_q;
  done_idx_t                     blk_wr_q;
  done_idx_t                     blk_fill_q;
  done_idx_t                     blk_rd_q;
  logic                          blk_alloc;

  assign blk_alloc = accept && in_i.blk_last;
  assign done_pop  = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < DoneDepth; b++) begin
      if (blk_alloc && (blk_wr_q == DoneIdxW'(b))) begin
        blk_q[b]             <= '0;
        blk_q[b].job         <= in_i.job;
        blk_q[b].hdr         <= in_i.params.hdr;
        blk_q[b].lambda      <= in_i.params.q.lambda;
        blk_q[b].nonzero     <= in_i.nonzero;
        blk_q[b].any_nonzero <= (in_i.nonzero != '0);
        blk_q[b].last_x      <= in_i.last_x;
        blk_q[b].last_y      <= in_i.last_y;
      end
      if (dist_done && (blk_fill_q == DoneIdxW'(b))) begin
        blk_q[b].distortion <= dist_next;
        blk_q[b].qsum       <= qsum_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_ready_q <= '0;
      blk_wr_q    <= '0;
      blk_fill_q  <= '0;
      blk_rd_q    <= '0;
    end else begin
      if (blk_alloc) begin
        blk_wr_q <= next_done(blk_wr_q);
      end
      if (dist_done) begin
        blk_fill_q <= next_done(blk_fill_q);
      end
      if (done_pop) begin
        blk_rd_q <= next_done(blk_rd_q);
      end
      for (int unsigned b = 0; b < DoneDepth; b++) begin
        if (dist_done && (blk_fill_q == DoneIdxW'(b))) begin
          blk_ready_q[b] <= 1'b1;
        end else if (done_pop && (blk_rd_q == DoneIdxW'(b))) begin
          blk_ready_q[b] <= 1'b0;
        end
      end
    end
  end

  assign done_valid_o = blk_ready_q[blk_rd_q];
  assign done_o       = blk_q[blk_rd_q];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [DoneCountW-1:0] blk_pending_q;

  // Summaries allocated and still waiting for their distortion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_pending_q <= '0;
    end else begin
      blk_pending_q <= blk_pending_q + DoneCountW'(blk_alloc) - DoneCountW'(dist_done);
    end
  end

  `DTQ_ASSERT_HANDSHAKE(ResHandshake, res_valid_o, res_ready_i, res_o)
  `DTQ_ASSERT_HANDSHAKE(DoneHandshake, done_valid_o, done_ready_i, done_o)
  `DTQ_ASSERT_KNOWN(InReadyKnown, in_ready_o)
  `DTQ_ASSERT_KNOWN(DoneValidKnown, done_valid_o)
  `DTQ_ASSERT(ResNoOverflow, res_push |-> res_push_ready)
  `DTQ_ASSERT(ResCreditCovers, 32'(res_count) <= 32'(res_credit_q))
  `DTQ_ASSERT(DoneUsedInRange, 32'(done_used_q) <= DoneDepth)
  `DTQ_ASSERT(FillAllocated, dist_done |-> (blk_pending_q != '0) && !blk_ready_q[blk_fill_q])
  `DTQ_ASSERT(PendingWithinUsed, blk_pending_q <= done_used_q)
  `DTQ_ASSERT(ShiftInRange, s1_valid_q |-> (s1_shift_q >= -6'sd8))
  `DTQ_ASSERT(RhoInRange, in_valid_i |-> rho_in_range(in_i.rho))
  `DTQ_ASSERT(RhoOnlyJoint, in_valid_i && (in_i.params.hdr.joint == JointNone) |-> (in_i.rho == '0))
  `DTQ_COVER(ResBackpressure, res_valid_o && !res_ready_i)
  `DTQ_COVER(DoneBackpressure, done_valid_o && !done_ready_i)
  `DTQ_COVER(BackToBackTiles, accept && busy_q)
  `DTQ_COVER(SummariesFull, done_used_q == DoneCountW'(DoneDepth))

endmodule
