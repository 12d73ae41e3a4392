// =============================================================================
// dtq_coef_pages_check.sv : coefficient page ownership and credit checks
// =============================================================================

`ifndef SYNTHESIS

module dtq_coef_pages_check
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              spare_valid_o,
    input logic [ PageW-1:0] spare_page_o,
    input logic              take_i,
    input logic [JobIdW-1:0] take_job_i,
    input logic [       1:0] take_index_i,

    input logic              end_valid_i,
    input logic [JobIdW-1:0] end_job_i,
    input logic              end_hold_i,
    input logic [       2:0] end_credits_i,

    input logic              cancel_free_valid_i,
    input logic [JobIdW-1:0] cancel_free_job_i,

    input logic [NumLanes-1:0]             rd_free_valid_i,
    input logic [NumLanes-1:0][JobIdW-1:0] rd_free_job_i,
    input logic [NumLanes-1:0]             rd_free_ready_o,

    input logic [NumJobs-1:0][MaxJobPages-1:0][PageW-1:0] page_table_o,

    input logic                  pages_freed_valid_o,
    input logic [PageCountW-1:0] pages_freed_count_o
);

  localparam int unsigned WaitW = $clog2(NumLanes + 2);

  // ===========================================================================
  // Page owners
  // ===========================================================================
  // A page is in the pool or owned by one job, from the take of the spare
  // until the end of a block that returns it, a cancel free or a reader free.
  // The beat that ends a block can take a page too (a one-tile block, or a
  // block cut short on the beat that opens a page), and a block that is not
  // kept returns that page in the same cycle.
  logic [  NumPages-1:0]                             owned_q;
  logic [  NumPages-1:0]                             pool_q;
  logic [   NumJobs-1:0][MaxJobPages-1:0]            taken_q;
  logic [   NumJobs-1:0][MaxJobPages-1:0][PageW-1:0] table_q;
  logic [   NumJobs-1:0]                             holds_q;
  logic [   NumJobs-1:0][            2:0]            hold_count_q;
  logic [PageCountW-1:0]                             credits_q;
  logic [     WaitW-1:0]                             rd_wait_q;

  // Reader free granted in this cycle
  logic                                              rd_grant;
  logic [    JobIdW-1:0]                             rd_job;
  logic                                              rd_multi;
  logic                                              rd_unasked;

  always_comb begin
    rd_grant = 1'b0;
    rd_job   = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (rd_free_ready_o[l]) begin
        rd_grant = 1'b1;
        rd_job   = rd_free_job_i[l];
      end
    end
    rd_multi   = (rd_free_ready_o & (rd_free_ready_o - 1'b1)) != '0;
    rd_unasked = (rd_free_ready_o & ~rd_free_valid_i) != '0;
  end

  // Releases of this cycle
  logic                  cancel_release;
  logic                  rd_release;
  logic                  end_take;
  logic [  NumPages-1:0] release_mask;
  logic [  NumPages-1:0] take_mask;
  logic [PageCountW-1:0] credits;

  assign cancel_release = cancel_free_valid_i && holds_q[cancel_free_job_i];
  assign end_take = take_i && end_valid_i && (take_job_i == end_job_i);
  assign rd_release = rd_grant && holds_q[rd_job]
                   && !(cancel_free_valid_i && (cancel_free_job_i == rd_job));

  always_comb begin
    release_mask = '0;
    take_mask    = '0;
    credits      = '0;
    for (int unsigned k = 0; k < MaxJobPages; k++) begin
      if (end_valid_i && !end_hold_i && taken_q[end_job_i][k]) begin
        release_mask[table_q[end_job_i][k]] = 1'b1;
      end
      if (cancel_release && taken_q[cancel_free_job_i][k]) begin
        release_mask[table_q[cancel_free_job_i][k]] = 1'b1;
      end
      if (rd_release && taken_q[rd_job][k]) begin
        release_mask[table_q[rd_job][k]] = 1'b1;
      end
    end
    take_mask[spare_page_o] = take_i;
    if (end_take && !end_hold_i) begin
      release_mask[spare_page_o] = 1'b1;
    end
    if (end_valid_i && !end_hold_i) begin
      credits = credits + PageCountW'(end_credits_i);
    end
    if (cancel_release) begin
      credits = credits + PageCountW'(hold_count_q[cancel_free_job_i]);
    end
    if (rd_release) begin
      credits = credits + PageCountW'(hold_count_q[rd_job]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q      <= '0;
      pool_q       <= '0;
      taken_q      <= '0;
      table_q      <= '0;
      holds_q      <= '0;
      hold_count_q <= '0;
      credits_q    <= '0;
      rd_wait_q    <= '0;
    end else begin
      owned_q   <= (owned_q | take_mask) & ~release_mask;
      // A page taken and returned in one cycle reaches the spare a cycle
      // later, so it joins the pool then
      pool_q    <= ~(owned_q | take_mask);
      credits_q <= credits;
      if (take_i) begin
        taken_q[take_job_i][take_index_i] <= 1'b1;
        table_q[take_job_i][take_index_i] <= spare_page_o;
      end
      if (end_valid_i) begin
        holds_q[end_job_i]      <= end_hold_i;
        hold_count_q[end_job_i] <= end_credits_i;
        if (!end_hold_i) begin
          taken_q[end_job_i] <= '0;
        end
      end
      if (cancel_release) begin
        holds_q[cancel_free_job_i] <= 1'b0;
        taken_q[cancel_free_job_i] <= '0;
      end
      if (rd_release) begin
        holds_q[rd_job] <= 1'b0;
        taken_q[rd_job] <= '0;
      end
      rd_wait_q <= ((|rd_free_valid_i) && !rd_grant) ? rd_wait_q + WaitW'(1) : '0;
    end
  end

  // Table entries of the jobs holding pages
  logic table_ok;

  always_comb begin
    table_ok = 1'b1;
    for (int unsigned j = 0; j < NumJobs; j++) begin
      for (int unsigned k = 0; k < MaxJobPages; k++) begin
        if (holds_q[j] && taken_q[j][k] && (page_table_o[j][k] != table_q[j][k])) begin
          table_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  CoefSpareUnowned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !spare_valid_o || !owned_q[spare_page_o]);
  CoefSpareShown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((pool_q & ~owned_q) == '0) || spare_valid_o);
  CoefTableShown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_ok);
  CoefCreditsOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pages_freed_valid_o == (credits_q != '0))
      && (!pages_freed_valid_o || (pages_freed_count_o == credits_q)));
  CoefReaderGrant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_multi && !rd_unasked);
  CoefReaderProgress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_wait_q) < NumLanes);

endmodule

`endif
