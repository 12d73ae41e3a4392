// =============================================================================
// dtq_cancel_match.sv : parallel tag search for cancels
// =============================================================================

`include "dtq_assert.svh"

module dtq_cancel_match
  import dtq_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      cancel_valid_i,
    input  logic        [   TagW-1:0] cancel_tag_i,
    input  logic        [NumJobs-1:0] ring_valid_i,
    input  logic        [   TagW-1:0] ring_tag_i    [NumJobs],
    input  dtq_status_e               ring_status_i [NumJobs],
    input  logic        [NumJobs-1:0] committed_i,
    input  logic        [NumJobs-1:0] commit_i,
    output logic        [NumJobs-1:0] match_o,
    output logic                      hit_o,
    output logic        [ JobIdW-1:0] hit_job_o
);

  // ---------------------------------------------------------------------------
  // Match vector
  // ---------------------------------------------------------------------------
  // A first TVALID in the same cycle wins over the cancel
  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      match_o[j] = cancel_valid_i && ring_valid_i[j] && (ring_status_i[j] == StatusOk)
                && (ring_tag_i[j] == cancel_tag_i) && !committed_i[j] && !commit_i[j];
    end
  end

  assign hit_o = |match_o;

  // ---------------------------------------------------------------------------
  // Index of the single match
  // ---------------------------------------------------------------------------
  always_comb begin
    hit_job_o = '0;
    for (int unsigned j = 0; j < NumJobs; j++) begin
      hit_job_o = hit_job_o | (match_o[j] ? JobIdW'(j) : '0);
    end
  end

  `DTQ_ASSERT(SingleMatch, $onehot0(match_o))

endmodule
