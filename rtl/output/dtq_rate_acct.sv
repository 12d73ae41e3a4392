// =============================================================================
// dtq_rate_acct.sv : exact rate of a finished block, one lane
// =============================================================================

`include "dtq_assert.svh"

module dtq_rate_acct
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Block summaries from the lane
    input  logic          done_valid_i,
    output logic          done_ready_o,
    input  dtq_blk_done_t done_i,
    input  dtq_job_out_t  job_info_i  [NumJobs],

    // Rate rows, own copy
    input logic         rate_wr_valid_i,
    input dtq_rate_wr_t rate_wr_i,

    // Abandon
    input logic              abandon_valid_i,
    input logic [JobIdW-1:0] abandon_job_i,

    // Level ring read port
    output logic                 rd_req_o,
    output logic [RingAddrW-1:0] rd_addr_o,
    input  logic                 rd_gnt_i,
    input  logic [    TileW-1:0] rd_data_i,

    // Result to the metric table
    output logic                           res_valid_o,
    input  logic                           res_ready_i,
    output dtq_acct_result_t               res_o,
    output logic             [NumJobs-1:0] jobs_held_o
);

  localparam int unsigned HeldRows = 16;
  localparam int unsigned RowIdxW = $clog2(HeldRows);
  localparam int unsigned CopyAddrW = RowIdxW + 1;
  localparam int unsigned LoadSteps = 7;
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
  localparam int unsigned LastEntries = 10;

  // Group index of a last-position coordinate
  localparam logic [31:0][3:0] GroupIdx = {
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd7,
    4'd7,
    4'd7,
    4'd7,
    4'd6,
    4'd6,
    4'd6,
    4'd6,
    4'd5,
    4'd5,
    4'd4,
    4'd4,
    4'd3,
    4'd2,
    4'd1,
    4'd0
  };


  typedef enum logic [2:0] {
    AcctIdle,
    AcctLoad,
    AcctRun,
    AcctDrain,
    AcctResult
  } acct_state_e;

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
  // one gate cannot drive the pins of every column within the cycle. Reads
  // are therefore presented a cycle ahead.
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
  // Pending record
  // ===========================================================================
  logic          ready_q;
  logic          pend_valid_q;
  dtq_blk_done_t pend_q;
  logic          pend_drop;
  logic          pend_take;
  acct_state_e   state_q;

  assign done_ready_o = ready_q && !pend_valid_q;
  assign pend_drop = pend_valid_q && ((abandon_valid_i && (abandon_job_i == pend_q.job)) ||
                                      (job_info_i[pend_q.job].status == StatusCancelled));
  assign pend_take = pend_valid_q && !pend_drop && (state_q == AcctIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      pend_valid_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (done_valid_i && done_ready_o) begin
        pend_valid_q <= 1'b1;
      end else if (pend_drop || pend_take) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_i && done_ready_o) begin
      pend_q <= done_i;
    end
  end

  // ===========================================================================
  // Block control
  // ===========================================================================
  dtq_blk_done_t                   act_q;
  logic           [ RingAddrW-1:0] base_q;
  logic           [  LoadIdxW-1:0] load_idx_q;
  logic                            load_ret_q;
  logic           [  LoadIdxW-1:0] load_ret_idx_q;
  logic           [    CgPosW-1:0] cg_x_q;
  logic           [    CgPosW-1:0] cg_y_q;
  logic                            first_q;
  logic                            last_cost_due_q;
  logic           [RateTotalW-1:0] rate_q;
  logic                            act_abandon;
  logic                            issue;
  logic                            issue_last;
  logic                            ts;
  logic           [    CgPosW-1:0] next_x;
  logic           [    CgPosW-1:0] next_y;
  logic                            out_valid;
  logic                            out_last;
  logic           [RateTotalW-1:0] out_rate;
  logic           [RateTotalW-1:0] last_cost;
  dtq_job_flags_t                  flags;
  logic                            run_start;

  assign flags = dtq_job_flags(act_q.hdr.method, act_q.hdr.comp, act_q.hdr.ts);
  assign act_abandon = (state_q != AcctIdle) && abandon_valid_i && (abandon_job_i == act_q.job);
  assign rd_req_o = (state_q == AcctRun) && !act_abandon;
  assign rd_addr_o = base_q + RingAddrW'(cg_y_q) * RingAddrW'(act_q.hdr.cgs_w) + RingAddrW'(cg_x_q);
  assign issue = rd_req_o && rd_gnt_i;
  assign ts = act_q.hdr.ts;
  assign issue_last = issue && (ts ?
      ((32'(cg_x_q) + 1 == 32'(act_q.hdr.cgs_w)) && (32'(cg_y_q) + 1 == 32'(act_q.hdr.cgs_h))) :
      ((cg_x_q == '0) && (cg_y_q == '0)));
  assign run_start = (state_q == AcctLoad) && (32'(load_idx_q) == LoadSteps - 1);

  // Next CG to read. Reverse diagonal scan goes down-left along the
  // anti-diagonal, else to the top CG of the diagonal before. Transform skip
  // runs forward over the whole region, CG 0 to N-1: up-right, else to the
  // bottom CG of the next diagonal.
  always_comb begin
    logic [CgPosW:0] diag;
    logic [CgPosW:0] width_m1;
    logic [CgPosW:0] height_m1;
    width_m1  = act_q.hdr.cgs_w - 1'b1;
    height_m1 = act_q.hdr.cgs_h - 1'b1;
    if (ts) begin
      diag = (CgPosW + 1)'(cg_x_q) + (CgPosW + 1)'(cg_y_q) + 1'b1;
      if ((cg_y_q != '0) && ((CgPosW + 1)'(cg_x_q) < width_m1)) begin
        next_x = cg_x_q + 1'b1;
        next_y = cg_y_q - 1'b1;
      end else begin
        next_y = (diag > height_m1) ? CgPosW'(height_m1) : CgPosW'(diag);
        next_x = CgPosW'(diag) - next_y;
      end
    end else begin
      diag = (CgPosW + 1)'(cg_x_q) + (CgPosW + 1)'(cg_y_q) - 1'b1;
      if ((cg_x_q != '0) && ((CgPosW + 1)'(cg_y_q) < height_m1)) begin
        next_x = cg_x_q - 1'b1;
        next_y = cg_y_q + 1'b1;
      end else begin
        next_y = (diag > width_m1) ? CgPosW'(diag - width_m1) : '0;
        next_x = CgPosW'(diag) - next_y;
      end
    end
  end

  // Row reads: group flags, last x, last y, then the four coefficient rows
  function automatic logic [RowIdxW-1:0] load_row(logic [LoadIdxW-1:0] idx, logic chroma,
                                                  logic ts_block);
    unique case (idx)
      3'd0: return RowIdxW'(RowGroupFlags);
      3'd1: return chroma ? RowIdxW'(RowLastXChroma) : RowIdxW'(RowLastXLuma);
      3'd2: return chroma ? RowIdxW'(RowLastYChroma) : RowIdxW'(RowLastYLuma);
      3'd3: begin
        if (ts_block) begin
          return chroma ? RowIdxW'(RowTsChroma) : RowIdxW'(RowTsLuma);
        end
        return chroma ? RowIdxW'(RowCoefChroma) : RowIdxW'(RowCoefLuma);
      end
      default:
      return (chroma ? RowIdxW'(RowCoefChroma) : RowIdxW'(RowCoefLuma)) + RowIdxW'(idx - 3'd3);
    endcase
  endfunction

  // Read of the next cycle's load step, group flags first
  logic load_first;
  logic load_next;

  assign load_first = (state_q == AcctIdle) && pend_take && pend_q.any_nonzero;
  assign load_next  = (state_q == AcctLoad) && !run_start && !act_abandon;

  always_comb begin
    copy_re = load_first || load_next;
    copy_raddr = load_first ? {pend_q.hdr.bank, RowIdxW'(RowGroupFlags)} :
        {act_q.hdr.bank, load_row(load_idx_q + 1'b1, flags.chroma, ts)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= AcctIdle;
      act_q           <= '0;
      base_q          <= '0;
      load_idx_q      <= '0;
      load_ret_q      <= 1'b0;
      load_ret_idx_q  <= '0;
      cg_x_q          <= '0;
      cg_y_q          <= '0;
      first_q         <= 1'b0;
      last_cost_due_q <= 1'b0;
      rate_q          <= '0;
    end else begin
      load_ret_q     <= (state_q == AcctLoad) && !act_abandon;
      load_ret_idx_q <= load_idx_q;
      if (act_abandon) begin
        state_q         <= AcctIdle;
        last_cost_due_q <= 1'b0;
      end else begin
        unique case (state_q)
          AcctIdle: begin
            if (pend_take) begin
              act_q      <= pend_q;
              base_q     <= job_info_i[pend_q.job].ring_base;
              load_idx_q <= '0;
              rate_q     <= '0;
              cg_x_q     <= pend_q.hdr.ts ? '0 : CgPosW'(pend_q.last_x >> 2);
              cg_y_q     <= pend_q.hdr.ts ? '0 : CgPosW'(pend_q.last_y >> 2);
              first_q    <= !pend_q.hdr.ts;
              state_q    <= pend_q.any_nonzero ? AcctLoad : AcctResult;
            end
          end
          AcctLoad: begin
            load_idx_q <= load_idx_q + 1'b1;
            if (run_start) begin
              state_q         <= AcctRun;
              last_cost_due_q <= 1'b1;
            end
          end
          AcctRun: begin
            if (issue) begin
              first_q <= 1'b0;
              cg_x_q  <= next_x;
              cg_y_q  <= next_y;
            end
            if (issue_last) begin
              state_q <= AcctDrain;
            end
          end
          AcctDrain: begin
            if (out_valid && out_last) begin
              state_q <= AcctResult;
            end
          end
          AcctResult: begin
            if (res_ready_i) begin
              state_q <= AcctIdle;
            end
          end
          default: state_q <= AcctIdle;
        endcase

        // The last-position cost is added once its rows have arrived
        if (last_cost_due_q && (state_q == AcctRun)) begin
          last_cost_due_q <= 1'b0;
        end
        if (out_valid || (last_cost_due_q && (state_q == AcctRun))) begin
          rate_q <= rate_q + (out_valid ? out_rate : '0) +
              ((last_cost_due_q && (state_q == AcctRun) && !ts) ? last_cost : '0);
        end
      end
    end
  end

  // ===========================================================================
  // Rows held for the block
  // ===========================================================================
  logic [RateRowW-1:0]            coef_row_q     [4];
  logic [         3:0][RateW-1:0] csbf_q;
  logic [   RateW-1:0]            last_x_entry_q;
  logic [   RateW-1:0]            last_y_entry_q;
  logic [         3:0]            group_x;
  logic [         3:0]            group_y;
  logic [         2:0]            suffix_x;
  logic [         2:0]            suffix_y;

  assign group_x  = GroupIdx[act_q.last_x];
  assign group_y  = GroupIdx[act_q.last_y];
  assign suffix_x = (group_x > 4'd3) ? 3'((group_x >> 1) - 4'd1) : '0;
  assign suffix_y = (group_y > 4'd3) ? 3'((group_y >> 1) - 4'd1) : '0;

  always_ff @(posedge clk_i) begin
    if (load_ret_q) begin
      unique case (load_ret_idx_q)
        3'd0: begin
          for (int unsigned i = 0; i < 4; i++) begin
            csbf_q[i] <= copy_rdata[RateW*(i+(flags.chroma?4 : 0))+:RateW];
          end
        end
        3'd1: begin
          last_x_entry_q <= copy_rdata[RateW*(LastEntries*(32'(act_q.hdr.log2w)-2)+32'(group_x))+:RateW];
        end
        3'd2: begin
          last_y_entry_q <= copy_rdata[RateW*(LastEntries*(32'(act_q.hdr.log2h)-2)+32'(group_y))+:RateW];
        end
        default: begin
          coef_row_q[2'(load_ret_idx_q-3'd3)] <= copy_rdata;
        end
      endcase
    end
  end

  assign last_cost = RateTotalW'(last_x_entry_q) + RateTotalW'(last_y_entry_q) +
      RateTotalW'({(4'(suffix_x) + 4'(suffix_y)), {RateFracW{1'b0}}});

  // ===========================================================================
  // Tile datapath
  // ===========================================================================
  logic              ret_valid_q;
  logic [CgPosW-1:0] ret_x_q;
  logic [CgPosW-1:0] ret_y_q;
  logic              ret_first_q;
  logic              ret_last_q;
  logic [       3:0] last_scan;

  assign last_scan = CgRasterScan[{act_q.last_y[1:0], act_q.last_x[1:0]}];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
      ret_x_q     <= '0;
      ret_y_q     <= '0;
      ret_first_q <= 1'b0;
      ret_last_q  <= 1'b0;
    end else begin
      ret_valid_q <= issue;
      if (issue) begin
        ret_x_q     <= cg_x_q;
        ret_y_q     <= cg_y_q;
        ret_first_q <= first_q;
        ret_last_q  <= issue_last;
      end
    end
  end

  dtq_acct_tile u_tile (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (pend_take),
      .flush_i       (act_abandon),
      .ts_i          (ts),
      .dq_i          (flags.dq),
      .sdh_i         (flags.sdh),
      .coef_row_i    (coef_row_q),
      .csbf_i        (csbf_q),
      .in_valid_i    (ret_valid_q),
      .in_level_i    (rd_data_i),
      .in_cg_x_i     (ret_x_q),
      .in_cg_y_i     (ret_y_q),
      .in_first_i    (ret_first_q),
      .in_last_i     (ret_last_q),
      .in_last_scan_i(last_scan),
      .out_valid_o   (out_valid),
      .out_last_o    (out_last),
      .out_rate_o    (out_rate)
  );

  // ===========================================================================
  // Result
  // ===========================================================================
  assign res_valid_o       = (state_q == AcctResult);
  assign res_o.job         = act_q.job;
  assign res_o.lambda      = act_q.lambda;
  assign res_o.distortion  = act_q.distortion;
  assign res_o.rate        = rate_q;
  assign res_o.nonzero     = act_q.nonzero;
  assign res_o.any_nonzero = act_q.any_nonzero;
  assign res_o.last_x      = act_q.any_nonzero ? act_q.last_x : '0;
  assign res_o.last_y      = act_q.any_nonzero ? act_q.last_y : '0;

  always_comb begin
    jobs_held_o = '0;
    if (pend_valid_q) begin
      jobs_held_o[pend_q.job] = 1'b1;
    end
    if (state_q != AcctIdle) begin
      jobs_held_o[act_q.job] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `DTQ_ASSERT_HANDSHAKE(ResultHandshake, res_valid_o, res_ready_i, res_o)
  `DTQ_ASSERT(ReadRequestHeld, (rd_req_o && !rd_gnt_i) |=> (!rd_req_o || $stable(rd_addr_o)))
  `DTQ_ASSERT_KNOWN(DoneReadyKnown, done_ready_o)
  `DTQ_ASSERT(OutputOnlyWhileBusy, out_valid |-> ((state_q == AcctRun) || (state_q == AcctDrain)))
  `DTQ_ASSERT(
      LastInsideRegion,
      (pend_take && pend_q.any_nonzero) |-> ((32'(pend_q.last_x >> 2) < 32'(pend_q.hdr.cgs_w)) && (32'(pend_q.last_y >> 2) < 32'(pend_q.hdr.cgs_h))))
  `DTQ_ASSERT(
      ReadInsideRegion,
      (state_q == AcctRun) |-> ((32'(cg_x_q) < 32'(act_q.hdr.cgs_w)) && (32'(cg_y_q) < 32'(act_q.hdr.cgs_h))))
  `DTQ_ASSERT(CopyRowExists, copy_re |-> (32'(copy_raddr[RowIdxW-1:0]) < RowGroupFlags + 1))
  `DTQ_COVER(AbandonWhileRunning, act_abandon && (state_q == AcctRun))
  `DTQ_COVER(ZeroBlock, pend_take && !pend_q.any_nonzero)

endmodule
