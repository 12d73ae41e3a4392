// =============================================================================
// dtq_rate_acct.sv : exact rate of a block as its tiles are written
// =============================================================================

`include "dtq_assert.svh"

module dtq_rate_acct
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Result tiles, taken with the ring write
    input  logic             tile_valid_i,
    output logic             tile_ready_o,
    input  dtq_result_tile_t tile_i,

    // Block summaries from the lane
    input  logic          done_valid_i,
    output logic          done_ready_o,
    input  dtq_blk_done_t done_i,

    // Job view
    input dtq_job_out_t               job_info_i     [NumJobs],
    input dtq_job_hdr_t               job_hdr_i      [NumJobs],
    input logic         [NumJobs-1:0] abandoned_i,
    input logic                       abandon_valid_i,
    input logic         [ JobIdW-1:0] abandon_job_i,

    // Rate rows, own copy
    input logic         rate_wr_valid_i,
    input dtq_rate_wr_t rate_wr_i,

    // Result to the metric table
    output logic                           res_valid_o,
    input  logic                           res_ready_i,
    output dtq_acct_result_t               res_o,
    output logic             [NumJobs-1:0] jobs_held_o
);

  localparam int unsigned HeldRows = 16;
  localparam int unsigned RowIdxW = $clog2(HeldRows);
  localparam int unsigned CopyAddrW = RowIdxW + 1;
  localparam int unsigned LoadSteps = 5;
  localparam int unsigned LoadIdxW = 3;
  localparam int unsigned RowCoefLuma = 0;
  localparam int unsigned RowCoefChroma = 4;
  localparam int unsigned RowTsLuma = 8;
  localparam int unsigned RowTsChroma = 9;
  localparam int unsigned RowLastXLuma = 10;
  localparam int unsigned RowLastYLuma = 11;
  localparam int unsigned RowLastXChroma = 12;
  localparam int unsigned RowLastYChroma = 13;
  localparam int unsigned RowGroupFlags = 14;

  typedef enum logic [1:0] {
    ReadLoad,
    ReadLastX,
    ReadLastY
  } read_kind_e;

  // ===========================================================================
  // Live jobs
  // ===========================================================================
  logic [NumJobs-1:0] jobs_live;

  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      jobs_live[j] = job_info_i[j].valid && (job_info_i[j].status == StatusOk) &&
          !abandoned_i[j] && !(abandon_valid_i && (abandon_job_i == JobIdW'(j)));
    end
  end

  // ===========================================================================
  // Own rate-row copy
  // ===========================================================================
  logic                 copy_we;
  logic [CopyAddrW-1:0] copy_waddr;
  logic                 copy_re;
  logic [CopyAddrW-1:0] copy_raddr;
  logic [ RateRowW-1:0] copy_rdata;

  assign copy_we    = rate_wr_valid_i && (32'(rate_wr_i.row) < HeldRows);
  assign copy_waddr = {rate_wr_i.bank, rate_wr_i.row[RowIdxW-1:0]};

  // Both ports are registered in the wrapper, once per macro column, because
  // one gate cannot drive the pins of every column within the cycle. Read data
  // follows the request by two cycles.
  dtq_ram_1r1w #(
      .Depth     (NumBanks * HeldRows),
      .Width     (RateRowW),
      .WriteStage(1'b1),
      .ReadStage (1'b1)
  ) u_rate_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (copy_we),
      .waddr_i(copy_waddr),
      .wdata_i(rate_wr_i.data),
      .re_i   (copy_re),
      .raddr_i(copy_raddr),
      .rdata_o(copy_rdata)
  );

  // ===========================================================================
  // Block in progress
  // ===========================================================================
  logic                        act_valid_q;
  logic           [JobIdW-1:0] act_job_q;
  logic                        act_ts_q;
  logic                        act_bank_q;
  dtq_job_flags_t              act_flags_q;
  logic           [  CgPosW:0] act_w_q;
  logic           [  CgPosW:0] act_h_q;
  logic                        tiles_done_q;
  logic                        ts_any_q;
  logic                        act_live;
  logic                        act_abort;
  logic                        start;
  // Only the bank, component, method and transform-skip flag are read
  /* verilator lint_off UNUSEDSIGNAL */
  dtq_job_hdr_t                start_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                        head_valid;
  logic                        head_live;
  logic           [JobIdW-1:0] head_job;
  logic           [CgPosW-1:0] head_cg_x;
  logic           [CgPosW-1:0] head_cg_y;
  logic                        head_finish;
  logic                        head_nz;
  logic                        head_last;
  logic                        issue;
  logic                        settle_busy;
  logic                        settle_take;
  logic                        pipe_flush;

  assign act_live  = jobs_live[act_job_q];
  assign act_abort = act_valid_q && !act_live;
  assign start     = !act_valid_q && head_valid && head_live;
  assign start_hdr = job_hdr_i[head_job];

  // ---------------------------------------------------------------------------
  // Row loads
  // ---------------------------------------------------------------------------
  logic                load_active_q;
  logic [LoadIdxW-1:0] load_idx_q;
  logic                rows_ready_q;
  logic                load_read;
  logic [ RowIdxW-1:0] load_row;
  logic                last_read;
  logic                last_read_y;
  logic                last_bank;
  logic                last_chroma;
  logic [ RowIdxW-1:0] last_row;

  always_comb begin
    unique case (load_idx_q)
      3'd0: begin
        if (act_ts_q) begin
          load_row = act_flags_q.chroma ? RowIdxW'(RowTsChroma) : RowIdxW'(RowTsLuma);
        end else begin
          load_row = act_flags_q.chroma ? RowIdxW'(RowCoefChroma) : RowIdxW'(RowCoefLuma);
        end
      end
      3'd4: load_row = RowIdxW'(RowGroupFlags);
      default:
      load_row = (act_flags_q.chroma ? RowIdxW'(RowCoefChroma) : RowIdxW'(RowCoefLuma)) +
          RowIdxW'(load_idx_q);
    endcase
    if (last_read_y) begin
      last_row = last_chroma ? RowIdxW'(RowLastYChroma) : RowIdxW'(RowLastYLuma);
    end else begin
      last_row = last_chroma ? RowIdxW'(RowLastXChroma) : RowIdxW'(RowLastXLuma);
    end
  end

  // The summary's last-position rows go first
  assign load_read  = load_active_q && act_valid_q && !act_abort && !last_read;
  assign copy_re    = last_read || load_read;
  assign copy_raddr = last_read ? {last_bank, last_row} : {act_bank_q, load_row};

  read_kind_e                kind_d1_q;
  read_kind_e                kind_d2_q;
  logic       [LoadIdxW-1:0] idx_d1_q;
  logic       [LoadIdxW-1:0] idx_d2_q;
  logic       [         1:0] ret_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= '0;
      kind_d1_q   <= ReadLoad;
      kind_d2_q   <= ReadLoad;
      idx_d1_q    <= '0;
      idx_d2_q    <= '0;
    end else begin
      ret_valid_q <= {ret_valid_q[0], copy_re};
      kind_d1_q   <= last_read ? (last_read_y ? ReadLastY : ReadLastX) : ReadLoad;
      kind_d2_q   <= kind_d1_q;
      idx_d1_q    <= load_idx_q;
      idx_d2_q    <= idx_d1_q;
    end
  end

  logic [RateRowW-1:0]            coef_row_q    [4];
  logic [         3:0][RateW-1:0] csbf_q;
  logic                           return_load;
  logic                           return_last_x;
  logic                           return_last_y;

  assign return_load   = ret_valid_q[1] && (kind_d2_q == ReadLoad);
  assign return_last_x = ret_valid_q[1] && (kind_d2_q == ReadLastX);
  assign return_last_y = ret_valid_q[1] && (kind_d2_q == ReadLastY);

  always_ff @(posedge clk_i) begin
    if (ret_valid_q[1] && !return_last_x && !return_last_y) begin
      if (idx_d2_q == 3'd4) begin
        for (int unsigned i = 0; i < 4; i++) begin
          csbf_q[i] <= copy_rdata[RateW*(i+(act_flags_q.chroma?4 : 0))+:RateW];
        end
      end else begin
        coef_row_q[2'(idx_d2_q)] <= copy_rdata;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q <= 1'b0;
      load_idx_q    <= '0;
      rows_ready_q  <= 1'b0;
    end else if (start || act_abort) begin
      load_active_q <= start;
      load_idx_q    <= '0;
      rows_ready_q  <= 1'b0;
    end else begin
      if (load_read) begin
        load_idx_q <= load_idx_q + 1'b1;
        if (32'(load_idx_q) == LoadSteps - 1) begin
          load_active_q <= 1'b0;
        end
      end
      if (return_load && (32'(idx_d2_q) == LoadSteps - 1)) begin
        rows_ready_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q  <= 1'b0;
      act_job_q    <= '0;
      act_ts_q     <= 1'b0;
      act_bank_q   <= 1'b0;
      act_flags_q  <= '0;
      act_w_q      <= '0;
      act_h_q      <= '0;
      tiles_done_q <= 1'b0;
      ts_any_q     <= 1'b0;
    end else begin
      if (start) begin
        act_valid_q  <= 1'b1;
        act_job_q    <= head_job;
        act_ts_q     <= start_hdr.ts;
        act_bank_q   <= start_hdr.bank;
        act_flags_q  <= dtq_job_flags(start_hdr.method, start_hdr.comp, start_hdr.ts);
        act_w_q      <= job_info_i[head_job].cgs_w;
        act_h_q      <= job_info_i[head_job].cgs_h;
        tiles_done_q <= 1'b0;
        ts_any_q     <= 1'b0;
      end else if (act_abort || settle_take) begin
        act_valid_q <= 1'b0;
      end else if (head_finish) begin
        ts_any_q <= ts_any_q || head_nz;
        if (head_last) begin
          tiles_done_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Tile queue and cost requests
  // ===========================================================================
  logic                                 cost_valid;
  logic [TileCoefs-1:0][CoefW-1:0]      cost_level;
  logic [TileCoefs-1:0][      1:0]      cost_state;
  logic [   CgPosW-1:0]                 cost_x;
  logic [   CgPosW-1:0]                 cost_y;
  logic [          1:0][      3:0][5:0] cost_right;
  logic [          1:0][      3:0][5:0] cost_below;
  logic                                 cost_right_nz;
  logic                                 cost_below_nz;
  logic [          3:0][CoefW-1:0]      cost_ts_left;
  logic [          3:0][CoefW-1:0]      cost_ts_above;
  logic [          1:0]                 cost_ts_ctx;
  logic                                 cost_ts_inferred;
  logic [  NumJobs-1:0]                 jobs_queued;

  dtq_acct_cg u_cg (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_valid_i      (tile_valid_i),
      .tile_ready_o      (tile_ready_o),
      .tile_i            (tile_i),
      .jobs_live_i       (jobs_live),
      .act_valid_i       (act_valid_q),
      .act_abort_i       (act_abort),
      .act_job_i         (act_job_q),
      .act_ts_i          (act_ts_q),
      .act_w_i           (act_w_q),
      .act_h_i           (act_h_q),
      .tiles_done_i      (tiles_done_q),
      .ts_any_i          (ts_any_q),
      .rows_ready_i      (rows_ready_q),
      .settle_busy_i     (settle_busy),
      .head_valid_o      (head_valid),
      .head_live_o       (head_live),
      .head_job_o        (head_job),
      .head_cg_x_o       (head_cg_x),
      .head_cg_y_o       (head_cg_y),
      .head_finish_o     (head_finish),
      .head_nz_o         (head_nz),
      .head_last_o       (head_last),
      .issue_o           (issue),
      .cost_valid_o      (cost_valid),
      .cost_level_o      (cost_level),
      .cost_state_o      (cost_state),
      .cost_x_o          (cost_x),
      .cost_y_o          (cost_y),
      .cost_right_o      (cost_right),
      .cost_below_o      (cost_below),
      .cost_right_nz_o   (cost_right_nz),
      .cost_below_nz_o   (cost_below_nz),
      .cost_ts_left_o    (cost_ts_left),
      .cost_ts_above_o   (cost_ts_above),
      .cost_ts_ctx_o     (cost_ts_ctx),
      .cost_ts_inferred_o(cost_ts_inferred),
      .jobs_queued_o     (jobs_queued)
  );

  // ===========================================================================
  // Cost pipeline
  // ===========================================================================
  logic                  out_valid;
  logic                  out_hold;
  logic                  out_nonzero;
  logic [RateTotalW-1:0] out_full;
  logic [RateTotalW-1:0] out_last;
  logic [RateTotalW-1:0] out_tail;
  logic [           7:0] pipe_busy_q;
  logic                  pipe_empty;

  dtq_acct_tile u_tile (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (pipe_flush),
      .ts_i            (act_ts_q),
      .dq_i            (act_flags_q.dq),
      .sdh_i           (act_flags_q.sdh),
      .coef_row_i      (coef_row_q),
      .csbf_i          (csbf_q),
      .in_valid_i      (cost_valid && !pipe_flush),
      .in_level_i      (cost_level),
      .in_state_i      (cost_state),
      .in_cg_x_i       (cost_x),
      .in_cg_y_i       (cost_y),
      .in_right_i      (cost_right),
      .in_below_i      (cost_below),
      .in_right_nz_i   (cost_right_nz),
      .in_below_nz_i   (cost_below_nz),
      .in_ts_left_i    (cost_ts_left),
      .in_ts_above_i   (cost_ts_above),
      .in_ts_ctx_i     (cost_ts_ctx),
      .in_ts_inferred_i(cost_ts_inferred),
      .out_valid_o     (out_valid),
      .out_hold_o      (out_hold),
      .out_nonzero_o   (out_nonzero),
      .out_full_o      (out_full),
      .out_last_o      (out_last),
      .out_tail_o      (out_tail)
  );

  // Cost requests in flight, from the request register to the sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_busy_q <= '0;
    end else if (pipe_flush) begin
      pipe_busy_q <= '0;
    end else begin
      pipe_busy_q <= {pipe_busy_q[6:0], issue};
    end
  end

  assign pipe_empty = (pipe_busy_q == '0) && !cost_valid && !out_valid;

  // ===========================================================================
  // Sums, summary and result
  // ===========================================================================
  logic [NumJobs-1:0] jobs_settling;
  logic               pend_valid;
  logic [ JobIdW-1:0] pend_job;

  dtq_acct_settle u_settle (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .done_valid_i (done_valid_i),
      .done_ready_o (done_ready_o),
      .done_i       (done_i),
      .jobs_live_i  (jobs_live),
      .act_valid_i  (act_valid_q),
      .act_abort_i  (act_abort),
      .act_job_i    (act_job_q),
      .tiles_done_i (tiles_done_q),
      .pend_valid_o (pend_valid),
      .pend_job_o   (pend_job),
      .last_read_o  (last_read),
      .last_read_y_o(last_read_y),
      .last_bank_o  (last_bank),
      .last_chroma_o(last_chroma),
      .last_x_ret_i (return_last_x),
      .last_y_ret_i (return_last_y),
      .rdata_i      (copy_rdata),
      .out_valid_i  (out_valid),
      .out_hold_i   (out_hold),
      .out_nonzero_i(out_nonzero),
      .out_full_i   (out_full),
      .out_last_i   (out_last),
      .out_tail_i   (out_tail),
      .pipe_empty_i (pipe_empty),
      .settle_busy_o(settle_busy),
      .settle_take_o(settle_take),
      .pipe_flush_o (pipe_flush),
      .res_valid_o  (res_valid_o),
      .res_ready_i  (res_ready_i),
      .res_o        (res_o),
      .jobs_held_o  (jobs_settling)
  );

  always_comb begin
    jobs_held_o = jobs_queued | jobs_settling;
    if (act_valid_q) begin
      jobs_held_o[act_job_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `DTQ_ASSERT(FirstTileAtOrigin, start |-> ((head_cg_x == '0) && (head_cg_y == '0)))
  `DTQ_ASSERT(SummaryAfterTiles,
              (pend_valid && jobs_live[pend_job]) |-> (act_valid_q || head_valid))
  `DTQ_ASSERT(CopyRowExists, copy_re |-> (32'(copy_raddr[RowIdxW-1:0]) < RowGroupFlags + 1))
  `DTQ_COVER(AbandonWhileTrailing, act_abort && !tiles_done_q)
  `DTQ_COVER(NextBlockDuringSettle, start && settle_busy)

endmodule
