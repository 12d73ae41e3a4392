// =============================================================================
// dtq_coef_pages_fv.sv : proof harness of the coefficient page list
// =============================================================================

module dtq_coef_pages_fv
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                               take_i,
    input logic [     JobIdW-1:0]             take_job_i,
    input logic [            1:0]             take_index_i,
    input logic                               end_valid_i,
    input logic [     JobIdW-1:0]             end_job_i,
    input logic                               end_hold_i,
    input logic [            2:0]             end_credits_i,
    input logic [MaxJobPages-1:0]             end_free_i,
    input logic [MaxJobPages-1:0][ PageW-1:0] end_pages_i,
    input logic                               cancel_free_valid_i,
    input logic [     JobIdW-1:0]             cancel_free_job_i,
    input logic [   NumLanes-1:0]             rd_free_valid_i,
    input logic [   NumLanes-1:0][JobIdW-1:0] rd_free_job_i
);

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic                                              spare_valid;
  logic [     PageW-1:0]                             spare_page;
  logic [  NumLanes-1:0]                             rd_free_ready;
  logic [   NumJobs-1:0][MaxJobPages-1:0][PageW-1:0] page_table;
  logic                                              pages_freed_valid;
  logic [PageCountW-1:0]                             pages_freed_count;

  dtq_coef_pages u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .spare_valid_o      (spare_valid),
      .spare_page_o       (spare_page),
      .take_i             (take_i),
      .take_job_i         (take_job_i),
      .take_index_i       (take_index_i),
      .end_valid_i        (end_valid_i),
      .end_job_i          (end_job_i),
      .end_hold_i         (end_hold_i),
      .end_credits_i      (end_credits_i),
      .end_free_i         (end_free_i),
      .end_pages_i        (end_pages_i),
      .cancel_free_valid_i(cancel_free_valid_i),
      .cancel_free_job_i  (cancel_free_job_i),
      .rd_free_valid_i    (rd_free_valid_i),
      .rd_free_job_i      (rd_free_job_i),
      .rd_free_ready_o    (rd_free_ready),
      .page_table_o       (page_table),
      .pages_freed_valid_o(pages_freed_valid),
      .pages_freed_count_o(pages_freed_count)
  );

  dtq_coef_pages_check u_check (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .spare_valid_o      (spare_valid),
      .spare_page_o       (spare_page),
      .take_i             (take_i),
      .take_job_i         (take_job_i),
      .take_index_i       (take_index_i),
      .end_valid_i        (end_valid_i),
      .end_job_i          (end_job_i),
      .end_hold_i         (end_hold_i),
      .end_credits_i      (end_credits_i),
      .cancel_free_valid_i(cancel_free_valid_i),
      .cancel_free_job_i  (cancel_free_job_i),
      .rd_free_valid_i    (rd_free_valid_i),
      .rd_free_job_i      (rd_free_job_i),
      .rd_free_ready_o    (rd_free_ready),
      .page_table_o       (page_table),
      .pages_freed_valid_o(pages_freed_valid),
      .pages_freed_count_o(pages_freed_count)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================
  // Writer: takes the spare for the next page of a block whose job holds none,
  // ends a block with its reservation (1 to 4 credits, at least the pages
  // taken), keeps the pages of a whole block, and returns the taken pages of
  // any other block. The beat that ends a block may take its last page, which
  // then counts as taken at the end. Readers: a free request is held until it
  // is granted.
  logic [ NumJobs-1:0][       2:0] taken_count;
  logic                            end_take;
  logic [         2:0]             end_count;
  logic                            end_pages_ok;
  logic [NumLanes-1:0]             rd_valid_q;
  logic [NumLanes-1:0]             rd_ready_q;
  logic [NumLanes-1:0][JobIdW-1:0] rd_job_q;

  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      taken_count[j] = '0;
      for (int unsigned k = 0; k < MaxJobPages; k++) begin
        taken_count[j] = taken_count[j] + 3'(u_check.taken_q[j][k]);
      end
    end
    end_take     = take_i && (take_job_i == end_job_i);
    end_count    = taken_count[end_job_i] + 3'(end_take);
    end_pages_ok = 1'b1;
    for (int unsigned k = 0; k < MaxJobPages; k++) begin
      if (end_take && (32'(take_index_i) == k)) begin
        if (!end_free_i[k] || (end_pages_i[k] != spare_page)) begin
          end_pages_ok = 1'b0;
        end
      end else begin
        if (end_free_i[k] != u_check.taken_q[end_job_i][k]) begin
          end_pages_ok = 1'b0;
        end
        if (end_free_i[k] && (end_pages_i[k] != u_check.table_q[end_job_i][k])) begin
          end_pages_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_ready_q <= '0;
      rd_job_q   <= '0;
    end else begin
      rd_valid_q <= rd_free_valid_i;
      rd_ready_q <= rd_free_ready;
      rd_job_q   <= rd_free_job_i;
    end
  end

  TakeSpare :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !take_i || (spare_valid && !u_check.holds_q[take_job_i]
                  && (32'(take_index_i) == 32'(taken_count[take_job_i]))));
  EndCredits :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !end_valid_i || ((end_credits_i != '0) && (32'(end_credits_i) <= MaxJobPages)
                       && (end_credits_i >= end_count)
                       && !u_check.holds_q[end_job_i]));
  EndHoldWhole :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(end_valid_i && end_hold_i) || (end_credits_i == end_count));
  EndFreeTaken :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(end_valid_i && !end_hold_i) || end_pages_ok);
  EndFreeNone :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(end_valid_i && end_hold_i) || (end_free_i == '0));
  ReaderHeld :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      ((rd_valid_q & ~rd_ready_q) & ~rd_free_valid_i) == '0);
  for (genvar l = 0; l < NumLanes; l++) begin : g_reader
    ReaderJobStable :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !(rd_valid_q[l] && !rd_ready_q[l]) || (rd_free_job_i[l] == rd_job_q[l]));
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  CoverCancelAndReader :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cancel_free_valid_i && u_check.rd_grant && (cancel_free_job_i == u_check.rd_job)
      && u_check.holds_q[cancel_free_job_i]);
  CoverPoolEmpty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_check.owned_q == '1) && !spare_valid);
  CoverEndTake :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      end_valid_i && end_take && !end_hold_i && (end_count == 3'd2));
  CoverShortBlock :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      end_valid_i && !end_hold_i && (end_free_i != '0) && (pages_freed_count != '0));

endmodule
