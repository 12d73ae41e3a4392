// =============================================================================
// dtq_pipe_reg.sv : one register stage for a valid and its data
// =============================================================================

`include "dtq_assert.svh"

module dtq_pipe_reg #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  T     data_i,
    output logic valid_o,
    output T     data_o
);

  logic valid_q;
  T     data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // Data is taken only with its valid
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      data_q <= data_i;
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;

  `DTQ_ASSERT_KNOWN(ValidKnown, valid_q)

endmodule
