// =============================================================================
// dtq_out_done.sv : per-job done bits of one output stream
// =============================================================================

`include "dtq_assert.svh"

module dtq_out_done
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jobs finished in this cycle
    input logic [NumJobs-1:0] set_i,

    // Retirement
    input logic              retire_valid_i,
    input logic [JobIdW-1:0] retire_job_i,

    // Done bits
    output logic [NumJobs-1:0] done_o
);

  logic [NumJobs-1:0] done_q;
  logic [NumJobs-1:0] clear;

  always_comb begin
    clear = '0;
    if (retire_valid_i) begin
      clear[retire_job_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= (done_q & ~clear) | set_i;
    end
  end

  assign done_o = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(DoneSetOnce, (set_i & done_q) == '0)
  `DTQ_ASSERT(DoneNotSetAtRetire, (set_i & clear) == '0)
  `DTQ_ASSERT(RetireAfterDone, retire_valid_i |-> done_q[retire_job_i])

endmodule
