// =============================================================================
// dtq_acct_settle.sv : held terms, block summary and result
// =============================================================================

`include "dtq_assert.svh"

module dtq_acct_settle
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Block summaries from the lane
    input  logic          done_valid_i,
    output logic          done_ready_o,
    input  dtq_blk_done_t done_i,

    // Live jobs and the block in progress
    input logic [NumJobs-1:0] jobs_live_i,
    input logic               act_valid_i,
    input logic               act_abort_i,
    input logic [ JobIdW-1:0] act_job_i,
    input logic               tiles_done_i,

    // Summary waiting for its block, read by the accountant's assertions
    output logic              pend_valid_o,
    output logic [JobIdW-1:0] pend_job_o,

    // Last-position reads of the rate-row copy
    output logic                last_read_o,
    output logic                last_read_y_o,
    output logic                last_bank_o,
    output logic                last_chroma_o,
    input  logic                last_x_ret_i,
    input  logic                last_y_ret_i,
    input  logic [RateRowW-1:0] rdata_i,

    // Terms of each CG from the tile pipeline
    input logic                  out_valid_i,
    input logic                  out_hold_i,
    input logic                  out_nonzero_i,
    input logic [RateTotalW-1:0] out_full_i,
    input logic [RateTotalW-1:0] out_last_i,
    input logic [RateTotalW-1:0] out_tail_i,
    input logic                  pipe_empty_i,

    // Settling state
    output logic settle_busy_o,
    output logic settle_take_o,
    output logic pipe_flush_o,

    // Result to the metric table
    output logic                           res_valid_o,
    input  logic                           res_ready_i,
    output dtq_acct_result_t               res_o,
    output logic             [NumJobs-1:0] jobs_held_o
);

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

  // ===========================================================================
  // Held terms and running sums
  // ===========================================================================
  // held_q keeps the terms that belong to the block only if a later CG holds a
  // nonzero level, which are the group-flag costs of the zero CGs since the
  // last nonzero CG and that CG's tail. The next nonzero CG adds them to the
  // rate, and the summary drops them.
  logic [RateTotalW-1:0] committed_q;
  logic [RateTotalW-1:0] held_q;
  logic                  sums_clear;
  logic                  snapshot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      held_q      <= '0;
    end else if (sums_clear) begin
      committed_q <= '0;
      held_q      <= '0;
    end else if (out_valid_i) begin
      if (out_nonzero_i) begin
        committed_q <= committed_q + held_q + out_last_i;
        held_q      <= out_tail_i;
      end else if (out_hold_i) begin
        held_q <= held_q + out_full_i;
      end else begin
        committed_q <= committed_q + out_full_i;
      end
    end
  end

  // ===========================================================================
  // Last-position cost
  // ===========================================================================
  dtq_blk_done_t                  settle_q;
  logic          [     RateW-1:0] last_x_entry_q;
  logic          [     RateW-1:0] last_y_entry_q;
  logic          [           3:0] group_x;
  logic          [           3:0] group_y;
  logic          [           2:0] suffix_x;
  logic          [           2:0] suffix_y;
  logic          [RateTotalW-1:0] last_cost;

  assign group_x  = GroupIdx[settle_q.last_x];
  assign group_y  = GroupIdx[settle_q.last_y];
  assign suffix_x = (group_x > 4'd3) ? 3'((group_x >> 1) - 4'd1) : '0;
  assign suffix_y = (group_y > 4'd3) ? 3'((group_y >> 1) - 4'd1) : '0;

  always_ff @(posedge clk_i) begin
    if (last_x_ret_i) begin
      last_x_entry_q <=
          rdata_i[RateW*(LastEntries*(32'(settle_q.hdr.log2w)-2)+32'(group_x))+:RateW];
    end
    if (last_y_ret_i) begin
      last_y_entry_q <=
          rdata_i[RateW*(LastEntries*(32'(settle_q.hdr.log2h)-2)+32'(group_y))+:RateW];
    end
  end

  assign last_cost = RateTotalW'(last_x_entry_q) + RateTotalW'(last_y_entry_q) +
      RateTotalW'({(4'(suffix_x) + 4'(suffix_y)), {RateFracW{1'b0}}});

  // ===========================================================================
  // Block summary and result
  // ===========================================================================
  logic                              ready_q;
  logic                              pend_valid_q;
  dtq_blk_done_t                     pend_q;
  logic                              pend_live;
  logic                              pend_drop;
  logic                              settle_busy_q;
  logic                              settle_take;
  logic                              settle_drop;
  logic                              settle_live;
  logic                              last_read_q;
  logic                              last_read_y_q;
  logic                              last_ready_q;
  logic                              pipe_flush;
  logic                              result_valid_q;
  dtq_acct_result_t                  result_q;
  logic                              result_live;
  logic             [RateTotalW-1:0] settle_rate;

  assign done_ready_o = ready_q && !pend_valid_q;
  assign pend_live = jobs_live_i[pend_q.job];
  assign pend_drop = pend_valid_q && !pend_live;
  assign settle_take = pend_valid_q && pend_live && act_valid_i && !act_abort_i &&
      (pend_q.job == act_job_i) && tiles_done_i && !settle_busy_q;

  assign settle_live = jobs_live_i[settle_q.job];
  assign settle_drop = settle_busy_q && !settle_live;
  assign pipe_flush = settle_drop || (act_abort_i && !settle_busy_q);
  assign snapshot = settle_busy_q && settle_live && last_ready_q && pipe_empty_i &&
      (!result_valid_q || res_ready_i);
  assign sums_clear = snapshot || pipe_flush;

  assign settle_rate = !settle_q.any_nonzero ? '0 :
      (settle_q.hdr.ts ? committed_q : committed_q + last_cost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= 1'b0;
      pend_valid_q   <= 1'b0;
      settle_busy_q  <= 1'b0;
      last_read_q    <= 1'b0;
      last_read_y_q  <= 1'b0;
      last_ready_q   <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (done_valid_i && done_ready_o) begin
        pend_valid_q <= 1'b1;
      end else if (pend_drop || settle_take) begin
        pend_valid_q <= 1'b0;
      end

      // Two reads of the last-position rows, then the drain of the sums
      if (settle_take) begin
        settle_busy_q <= 1'b1;
        last_read_q   <= 1'b1;
        last_read_y_q <= 1'b0;
        last_ready_q  <= 1'b0;
      end else if (settle_drop || snapshot) begin
        settle_busy_q <= 1'b0;
        last_read_q   <= 1'b0;
      end else begin
        if (last_read_q) begin
          last_read_y_q <= 1'b1;
          last_read_q   <= !last_read_y_q;
        end
        if (last_y_ret_i) begin
          last_ready_q <= 1'b1;
        end
      end

      if (snapshot) begin
        result_valid_q <= 1'b1;
      end else if (res_ready_i || !result_live) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_i && done_ready_o) begin
      pend_q <= done_i;
    end
    if (settle_take) begin
      settle_q <= pend_q;
    end
    if (snapshot) begin
      result_q.job         <= settle_q.job;
      result_q.lambda      <= settle_q.lambda;
      result_q.distortion  <= settle_q.distortion;
      result_q.qsum        <= settle_q.qsum;
      result_q.rate        <= settle_rate;
      result_q.nonzero     <= settle_q.nonzero;
      result_q.any_nonzero <= settle_q.any_nonzero;
      result_q.last_x      <= settle_q.any_nonzero ? settle_q.last_x : '0;
      result_q.last_y      <= settle_q.any_nonzero ? settle_q.last_y : '0;
    end
  end

  assign last_read_o   = last_read_q;
  assign last_read_y_o = last_read_y_q;
  assign last_bank_o   = settle_q.hdr.bank;
  assign last_chroma_o = (settle_q.hdr.comp != CompY);
  assign settle_busy_o = settle_busy_q;
  assign settle_take_o = settle_take;
  assign pipe_flush_o  = pipe_flush;
  assign pend_valid_o  = pend_valid_q;
  assign pend_job_o    = pend_q.job;

  // A result of a job cancelled meanwhile never reaches the metric table
  assign result_live   = jobs_live_i[result_q.job];
  assign res_valid_o   = result_valid_q && result_live;
  assign res_o         = result_q;

  always_comb begin
    jobs_held_o = '0;
    if (pend_valid_q) begin
      jobs_held_o[pend_q.job] = 1'b1;
    end
    if (settle_busy_q) begin
      jobs_held_o[settle_q.job] = 1'b1;
    end
    if (result_valid_q) begin
      jobs_held_o[result_q.job] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `DTQ_ASSERT(ResultHeld,
              (res_valid_o && !res_ready_i && result_live) |=> (res_valid_o || !result_live))
  `DTQ_ASSERT_KNOWN(DoneReadyKnown, done_ready_o)
  `DTQ_ASSERT(
      SummaryOfActiveBlock,
      (pend_valid_q && pend_live && act_valid_i && !act_abort_i) |-> (pend_q.job == act_job_i))
  `DTQ_ASSERT(
      LastInsideRegion,
      (settle_take && pend_q.any_nonzero) |-> ((32'(pend_q.last_x >> 2) < 32'(pend_q.hdr.cgs_w)) && (32'(pend_q.last_y >> 2) < 32'(pend_q.hdr.cgs_h))))
  `DTQ_ASSERT(SumsOnlyWhileBusy, out_valid_i |-> (act_valid_i || settle_busy_q))

endmodule
