// =============================================================================
// dtq_group_tree.sv : cheapest allowed move of a CG
// =============================================================================

`include "dtq_assert.svh"

module dtq_group_tree
  import dtq_pkg::*;
  import dtq_group_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Whole CG from the cost pipeline
    input logic                                cg_valid_i,
    input cg_moves_t                           cg_moves_i,
    input logic      [NumMoves-1:0][MoveW-1:0] cost_i,

    // Winner, five cycles later
    output logic       win_valid_o,
    output move_t      winner_o,
    output tree_meta_t meta_o
);

  // ---------------------------------------------------------------------------
  // Leaves
  // ---------------------------------------------------------------------------
  move_t      [  NumMoves-1:0] leaf;
  logic       [TreeLevels-1:0] tvalid_q;
  tree_meta_t [TreeLevels-1:0] tmeta_q;
  move_t      [          15:0] t1_q;
  move_t      [           7:0] t2_q;
  move_t      [           3:0] t3_q;
  move_t      [           1:0] t4_q;
  move_t                       t5_q;

  always_comb begin
    for (int unsigned m = 0; m < NumMoves; m++) begin
      leaf[m].valid = cg_moves_i.allowed[m];
      leaf[m].index = MoveIdxW'(m);
      leaf[m].cost  = cost_i[m];
    end
  end

  // ---------------------------------------------------------------------------
  // Compare tree, lower index wins ties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= '0;
    end else begin
      tvalid_q <= {tvalid_q[TreeLevels-2:0], cg_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (cg_valid_i) begin
      tmeta_q[0] <= '{
          last_pos: cg_moves_i.last_pos,
          any_nz: cg_moves_i.any_nz,
          nonzero: cg_moves_i.nonzero
      };
      for (int unsigned j = 0; j < 16; j++) begin
        t1_q[j] <= better(leaf[2*j], leaf[2*j+1]);
      end
    end
    if (tvalid_q[0]) begin
      tmeta_q[1] <= tmeta_q[0];
      for (int unsigned j = 0; j < 8; j++) begin
        t2_q[j] <= better(t1_q[2*j], t1_q[2*j+1]);
      end
    end
    if (tvalid_q[1]) begin
      tmeta_q[2] <= tmeta_q[1];
      for (int unsigned j = 0; j < 4; j++) begin
        t3_q[j] <= better(t2_q[2*j], t2_q[2*j+1]);
      end
    end
    if (tvalid_q[2]) begin
      tmeta_q[3] <= tmeta_q[2];
      for (int unsigned j = 0; j < 2; j++) begin
        t4_q[j] <= better(t3_q[2*j], t3_q[2*j+1]);
      end
    end
    if (tvalid_q[3]) begin
      tmeta_q[4] <= tmeta_q[3];
      t5_q       <= better(t4_q[0], t4_q[1]);
    end
  end

  assign win_valid_o = tvalid_q[TreeLevels-1];
  assign winner_o    = t5_q;
  assign meta_o      = tmeta_q[TreeLevels-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(WinValidKnown, win_valid_o)
  `DTQ_ASSERT(OneCgInTree, cg_valid_i |-> (tvalid_q[0] == 1'b0))
  `DTQ_ASSERT(WinnerNeedsMoves, win_valid_o && winner_o.valid |-> tmeta_q[TreeLevels-1].any_nz)

endmodule
