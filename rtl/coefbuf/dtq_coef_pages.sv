// =============================================================================
// dtq_coef_pages.sv : coefficient page free list and page table
// =============================================================================

`include "dtq_assert.svh"

module dtq_coef_pages
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Spare page for the writer
    output logic              spare_valid_o,
    output logic [ PageW-1:0] spare_page_o,
    input  logic              take_i,
    input  logic [JobIdW-1:0] take_job_i,
    input  logic [       1:0] take_index_i,

    // Block end from the writer
    input logic                              end_valid_i,
    input logic [     JobIdW-1:0]            end_job_i,
    input logic                              end_hold_i,
    input logic [            2:0]            end_credits_i,
    input logic [MaxJobPages-1:0]            end_free_i,
    input logic [MaxJobPages-1:0][PageW-1:0] end_pages_i,

    // Cancel free from the job queue
    input logic              cancel_free_valid_i,
    input logic [JobIdW-1:0] cancel_free_job_i,

    // Reader frees, one per lane
    input  logic [NumLanes-1:0]             rd_free_valid_i,
    input  logic [NumLanes-1:0][JobIdW-1:0] rd_free_job_i,
    output logic [NumLanes-1:0]             rd_free_ready_o,

    // Page table for the readers
    output logic [NumJobs-1:0][MaxJobPages-1:0][PageW-1:0] page_table_o,

    // Credits returned to the job queue
    output logic                  pages_freed_valid_o,
    output logic [PageCountW-1:0] pages_freed_count_o
);

  localparam int unsigned FreeCountW = PageW + 1;

  logic [  NumPages-1:0]                             free_q;
  logic [  NumPages-1:0]                             free_d;
  logic                                              spare_valid_q;
  logic [     PageW-1:0]                             spare_page_q;
  logic [   NumJobs-1:0][MaxJobPages-1:0][PageW-1:0] table_q;
  logic [   NumJobs-1:0]                             holds_q;
  logic [   NumJobs-1:0][            2:0]            count_q;
  logic [FreeCountW-1:0]                             free_count_q;
  logic                                              freed_valid_q;
  logic [PageCountW-1:0]                             freed_count_q;
  logic [     LaneW-1:0]                             rr_q;

  // ---------------------------------------------------------------------------
  // Free masks
  // ---------------------------------------------------------------------------
  logic                                              cancel_hit;
  logic [  NumPages-1:0]                             cancel_mask;
  logic [  NumPages-1:0]                             writer_mask;
  logic [  NumPages-1:0]                             reader_mask;
  logic                                              reader_grant;
  logic [     LaneW-1:0]                             reader_sel;
  logic [    JobIdW-1:0]                             reader_job;
  logic                                              reader_hit;
  logic [PageCountW-1:0]                             credits;
  logic [  NumPages-1:0]                             freed_mask;

  assign cancel_hit = cancel_free_valid_i && holds_q[cancel_free_job_i];

  always_comb begin
    cancel_mask = '0;
    if (cancel_hit) begin
      for (int k = 0; k < MaxJobPages; k++) begin
        if (k < 32'(count_q[cancel_free_job_i])) begin
          cancel_mask[table_q[cancel_free_job_i][k]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    writer_mask = '0;
    if (end_valid_i) begin
      for (int k = 0; k < MaxJobPages; k++) begin
        if (end_free_i[k]) begin
          writer_mask[end_pages_i[k]] = 1'b1;
        end
      end
    end
  end

  // Reader round robin
  always_comb begin
    reader_grant = 1'b0;
    reader_sel   = '0;
    for (int k = NumLanes - 1; k >= 0; k--) begin
      if (rd_free_valid_i[k] && (32'(k) > 32'(rr_q))) begin
        reader_grant = 1'b1;
        reader_sel   = LaneW'(k);
      end
    end
    if (!reader_grant) begin
      for (int k = NumLanes - 1; k >= 0; k--) begin
        if (rd_free_valid_i[k]) begin
          reader_grant = 1'b1;
          reader_sel   = LaneW'(k);
        end
      end
    end
  end

  always_comb begin
    rd_free_ready_o = '0;
    if (reader_grant) begin
      rd_free_ready_o[reader_sel] = 1'b1;
    end
  end

  // A cancel and a reader naming one job in one cycle free it once
  assign reader_job = rd_free_job_i[reader_sel];
  assign reader_hit = reader_grant && holds_q[reader_job] &&
      !(cancel_free_valid_i && (cancel_free_job_i == reader_job));

  always_comb begin
    reader_mask = '0;
    if (reader_hit) begin
      for (int k = 0; k < MaxJobPages; k++) begin
        if (k < 32'(count_q[reader_job])) begin
          reader_mask[table_q[reader_job][k]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    credits = PageCountW'((end_valid_i && !end_hold_i) ? end_credits_i : 3'd0);
    if (cancel_hit) begin
      credits = credits + PageCountW'(count_q[cancel_free_job_i]);
    end
    if (reader_hit) begin
      credits = credits + PageCountW'(count_q[reader_job]);
    end
  end

  // ---------------------------------------------------------------------------
  // Spare page refill
  // ---------------------------------------------------------------------------
  logic             first_valid;
  logic [PageW-1:0] first_page;
  logic             refill;

  always_comb begin
    first_valid = 1'b0;
    first_page  = '0;
    for (int p = NumPages - 1; p >= 0; p--) begin
      if (free_q[p]) begin
        first_valid = 1'b1;
        first_page  = PageW'(p);
      end
    end
  end

  assign freed_mask = cancel_mask | writer_mask | reader_mask;
  assign refill     = first_valid && (!spare_valid_q || take_i);
  assign free_d     = (free_q & ~(refill ? (NumPages'(1) << first_page) : '0)) | freed_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q        <= '1;
      spare_valid_q <= 1'b0;
      spare_page_q  <= '0;
    end else begin
      free_q <= free_d;
      if (refill) begin
        spare_valid_q <= 1'b1;
        spare_page_q  <= first_page;
      end else if (take_i) begin
        spare_valid_q <= 1'b0;
      end
    end
  end

  assign spare_valid_o = spare_valid_q;
  assign spare_page_o  = spare_page_q;

  // ---------------------------------------------------------------------------
  // Page table and holds bits
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      holds_q <= '0;
      count_q <= '0;
    end else begin
      if (take_i) begin
        table_q[take_job_i][take_index_i] <= spare_page_q;
      end
      if (cancel_hit) begin
        holds_q[cancel_free_job_i] <= 1'b0;
      end
      if (reader_hit) begin
        holds_q[reader_job] <= 1'b0;
      end
      if (end_valid_i && end_hold_i) begin
        holds_q[end_job_i] <= 1'b1;
        count_q[end_job_i] <= end_credits_i;
      end
    end
  end

  assign page_table_o = table_q;

  // ---------------------------------------------------------------------------
  // Credits and free count
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_valid_q <= 1'b0;
      freed_count_q <= '0;
      rr_q          <= '0;
      free_count_q  <= FreeCountW'(NumPages);
    end else begin
      freed_valid_q <= (credits != '0);
      freed_count_q <= credits;
      if (reader_grant) begin
        rr_q <= reader_sel;
      end
      free_count_q <= free_count_q + FreeCountW'($countones(freed_mask)) - FreeCountW'(take_i);
    end
  end

  assign pages_freed_valid_o = freed_valid_q;
  assign pages_freed_count_o = freed_count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(TakeNeedsSpare, take_i |-> spare_valid_q)
  `DTQ_ASSERT(FreeCountMatches, 32'(free_count_q) == 32'($countones(free_q)) + 32'(spare_valid_q))
  `DTQ_ASSERT(FreeCountInRange, 32'(free_count_q) <= NumPages)
  `DTQ_ASSERT(NoDoubleFree, (freed_mask & free_q) == '0)
  `DTQ_ASSERT(NoFreeOfSpare, !spare_valid_q || take_i || !freed_mask[spare_page_q])
  `DTQ_ASSERT(
      FreeSourcesDisjoint,
      ((cancel_mask & writer_mask) == '0) && ((cancel_mask & reader_mask) == '0) && ((writer_mask & reader_mask) == '0))
  `DTQ_ASSERT(
      HoldCountInRange,
      end_valid_i && end_hold_i |-> (end_credits_i != '0) && (32'(end_credits_i) <= MaxJobPages))
  `DTQ_ASSERT(HoldNotHeld, end_valid_i && end_hold_i |-> !holds_q[end_job_i])
  `DTQ_ASSERT_KNOWN(FreedKnown, pages_freed_valid_o)
  `DTQ_COVER(
      CancelAndReaderSameJob,
      rd_free_valid_i != '0 && cancel_free_valid_i && reader_grant && (cancel_free_job_i == reader_job) && holds_q[reader_job])

endmodule
