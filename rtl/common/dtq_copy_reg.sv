// =============================================================================
// dtq_copy_reg.sv : register stage kept as its own copy
// =============================================================================

`include "dtq_assert.svh"

// Synthesis merges registers that share their inputs, which would undo copies
// made to split a fan-out. This shell keeps its own hierarchy for that reason.
(* keep_hierarchy *)
module dtq_copy_reg #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  T     data_i,
    output logic valid_o,
    output T     data_o
);

  dtq_pipe_reg #(
      .T(T)
  ) u_reg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (data_i),
      .valid_o(valid_o),
      .data_o (data_o)
  );

  `DTQ_ASSERT_KNOWN(ValidKnown, valid_o)

endmodule
