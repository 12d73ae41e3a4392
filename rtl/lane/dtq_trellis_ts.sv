// =============================================================================
// dtq_trellis_ts.sv : transform-skip template of the single coded state
// =============================================================================

`include "dtq_assert.svh"

module dtq_trellis_ts
  import dtq_pkg::*;
  import dtq_tpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entries dropped in this cycle
    input logic [NumSlots-1:0][1:0] drop_set_i,

    // Stage 1: classes of the position and the next CG in forward order
    input  logic                   rd_slot_i,
    input  logic                   rd_take_i,
    input  logic                   rd_first_i,
    input  logic      [CgPosW-1:0] rd_cg_x_i,
    input  logic      [CgPosW-1:0] rd_cg_y_i,
    input  logic      [  CgPosW:0] rd_cgs_w_i,
    input  logic      [  CgPosW:0] rd_cgs_h_i,
    output ts_class_t              class_o,
    output logic      [       1:0] nc_o,
    output logic                   any_coded_o,

    // Stage 2: the decided edge of the position
    input logic                             wr_valid_i,
    input logic                             wr_slot_i,
    input logic                             wr_parity_i,
    input logic                             wr_blk_last_i,
    input logic      [       3:0]           wr_cg_pos_i,
    input logic      [CgPosW-1:0]           wr_cg_x_i,
    input logic      [CgPosW-1:0]           wr_cg_y_i,
    input logic                             wr_cg_last_i,
    input logic                             wr_neg_i,
    input logic      [       1:0][MagW-1:0] wr_lvl_i,
    input dtq_edge_e                        wr_kind_i,
    input logic      [       1:0]           wr_cand_i,
    input logic      [  MagW-1:0]           wr_level_i
);

  localparam int unsigned HaloLevels = 8;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // Chain of the current CG by raster index, and its halo: the left CG's
  // column 3 by row, then the above CG's row 3 by column
  ts_level_t [NumSlots-1:0][ TileCoefs-1:0]      chain_q;
  ts_level_t [NumSlots-1:0][HaloLevels-1:0]      halo_q;

  // Frontier: column 3 of the last decided CG of each CG row and row 3 of the
  // last decided CG of each CG column, with its group flag
  ts_level_t [NumSlots-1:0][ CgRegions-1:0][3:0] left_q;
  ts_level_t [NumSlots-1:0][ CgRegions-1:0][3:0] top_q;
  logic      [NumSlots-1:0][ CgRegions-1:0]      left_valid_q;
  logic      [NumSlots-1:0][ CgRegions-1:0]      left_coded_q;
  logic      [NumSlots-1:0][ CgRegions-1:0]      top_valid_q;
  logic      [NumSlots-1:0][ CgRegions-1:0]      top_coded_q;

  // Classes of the slot's next position, group-flag class of its CG, and
  // whether any CG before the current one is coded
  ts_class_t [NumSlots-1:0]                      class_q;
  logic      [NumSlots-1:0][           1:0]      nc_q;
  logic      [NumSlots-1:0]                      any_coded_q;

  // Parity of the block whose template the slot holds, while it runs
  logic      [NumSlots-1:0]                      run_q;
  logic      [NumSlots-1:0]                      run_parity_q;

  assign class_o     = class_q[rd_slot_i];
  assign nc_o        = nc_q[rd_slot_i];
  assign any_coded_o = any_coded_q[rd_slot_i];

  // ---------------------------------------------------------------------------
  // Stage 1: next CG in forward diagonal order
  // ---------------------------------------------------------------------------
  logic [CgPosW-1:0] next_x;
  logic [CgPosW-1:0] next_y;
  logic [CgPosW-1:0] next_x_q;
  logic [CgPosW-1:0] next_y_q;
  logic              adj_left_q;
  logic              adj_above_q;

  always_comb begin
    logic [CgPosW+1:0] diag;
    logic [CgPosW+1:0] low;
    diag = {2'b00, rd_cg_x_i} + {2'b00, rd_cg_y_i} + 1'b1;
    low  = (diag > {1'b0, rd_cgs_h_i} - 1'b1) ? {1'b0, rd_cgs_h_i} - 1'b1 : diag;
    if (rd_cg_y_i != '0 && ({1'b0, rd_cg_x_i} + 1'b1) < rd_cgs_w_i) begin
      next_x = rd_cg_x_i + 1'b1;
      next_y = rd_cg_y_i - 1'b1;
    end else begin
      next_y = CgPosW'(low);
      next_x = CgPosW'(diag - low);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take_i) begin
      next_x_q    <= next_x;
      next_y_q    <= next_y;
      adj_left_q  <= (next_y == rd_cg_y_i);
      adj_above_q <= (next_x == rd_cg_x_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: classes of the next position for every edge
  // ---------------------------------------------------------------------------
  ts_level_t [ TileCoefs-1:0] chain;
  ts_level_t [HaloLevels-1:0] halo;
  ts_level_t [           2:0] edge_level;
  ts_level_t                  level;
  logic                       skip;
  ts_class_t [           2:0] inner_class;
  ts_class_t                  end_coded_class;
  ts_class_t                  end_skip_class;
  ts_class_t                  next_class;
  ts_level_t [           3:0] end_column;
  ts_level_t [           3:0] end_row;
  ts_level_t [           3:0] next_left;
  ts_level_t [           3:0] next_top;
  logic      [           1:0] nc;

  assign chain = chain_q[wr_slot_i];
  assign halo  = halo_q[wr_slot_i];
  assign skip  = (wr_kind_i == EdgeSkip);
  assign level = '{neg: wr_neg_i && (wr_level_i != '0), mag: wr_level_i};

  always_comb begin
    logic      [3:0] next_pos;
    logic      [4:0] left_src;
    logic      [4:0] above_src;
    ts_level_t       left;
    ts_level_t       above;
    logic            above_is_current;

    edge_level[0] = '0;
    for (int c = 0; c < 2; c++) begin
      edge_level[c+1] = '{neg: wr_neg_i, mag: wr_lvl_i[c]};
    end

    // Inside the CG the position just decided is a neighbour only of scan
    // index 1 and 15, as the one above
    next_pos         = wr_cg_pos_i + 1'b1;
    left_src         = ts_left_src(next_pos);
    above_src        = ts_above_src(next_pos);
    left             = left_src[4] ? halo[left_src[2:0]] : chain[left_src[3:0]];
    above            = above_src[4] ? halo[above_src[2:0]] : chain[above_src[3:0]];
    above_is_current = (next_pos == 4'd1) || (next_pos == 4'd15);
    for (int e = 0; e < 3; e++) begin
      inner_class[e] = ts_classes(left, above_is_current ? edge_level[e] : above);
    end

    // Column 3 and row 3 of the finished CG on each path
    for (int i = 0; i < 3; i++) begin
      end_column[i] = chain[4*i+3];
      end_row[i]    = chain[12+i];
    end
    end_column[3] = level;
    end_row[3]    = level;

    // Halo of the next CG: the finished CG where it is the left or above
    // neighbour, else the frontier
    for (int i = 0; i < 4; i++) begin
      next_left[i] = left_valid_q[wr_slot_i][next_y_q] ? left_q[wr_slot_i][next_y_q][i] : '0;
      next_top[i]  = top_valid_q[wr_slot_i][next_x_q] ? top_q[wr_slot_i][next_x_q][i] : '0;
    end
    end_coded_class = ts_classes(adj_left_q ? end_column[0] : next_left[0],
                                 adj_above_q ? end_row[0] : next_top[0]);
    end_skip_class = ts_classes(adj_left_q ? '0 : next_left[0], adj_above_q ? '0 : next_top[0]);
    if (skip) begin
      end_column = '0;
      end_row    = '0;
    end
    if (adj_left_q) begin
      next_left = end_column;
    end
    if (adj_above_q) begin
      next_top = end_row;
    end

    next_class = inner_class[wr_cand_i];
    if (wr_cg_last_i) begin
      next_class = skip ? end_skip_class : end_coded_class;
    end

    // Group-flag class of the current CG from its left and above neighbours
    nc = 2'(left_valid_q[wr_slot_i][wr_cg_y_i] && left_coded_q[wr_slot_i][wr_cg_y_i])
        + 2'(top_valid_q[wr_slot_i][wr_cg_x_i] && top_coded_q[wr_slot_i][wr_cg_x_i]);
  end

  // ---------------------------------------------------------------------------
  // Block turnover
  // ---------------------------------------------------------------------------
  // The class of a block's first position is read before the loop knows that
  // it is first, so the class is left at zero whenever no block of the slot
  // runs: after a block's last position, and when the running block (or the
  // one writing in this cycle) is dropped. The halo and the frontier flags are
  // first read in stage 2, so they are cleared by the first position itself.
  logic [NumSlots-1:0] run_drop;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      run_drop[s] = (run_q[s] && drop_set_i[s][run_parity_q[s]])
          || (wr_valid_i && (wr_slot_i == 1'(s)) && drop_set_i[s][wr_parity_i]);
    end
  end

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halo_q       <= '0;
      left_valid_q <= '0;
      left_coded_q <= '0;
      top_valid_q  <= '0;
      top_coded_q  <= '0;
      class_q      <= '0;
      nc_q         <= '0;
      any_coded_q  <= '0;
      run_q        <= '0;
      run_parity_q <= '0;
    end else begin
      if (wr_valid_i) begin
        class_q[wr_slot_i]      <= wr_blk_last_i ? '0 : next_class;
        run_q[wr_slot_i]        <= !wr_blk_last_i;
        run_parity_q[wr_slot_i] <= wr_parity_i;
        if (!wr_cg_last_i) begin
          nc_q[wr_slot_i] <= nc;
        end else begin
          halo_q[wr_slot_i]                  <= {next_top, next_left};
          left_valid_q[wr_slot_i][wr_cg_y_i] <= 1'b1;
          left_coded_q[wr_slot_i][wr_cg_y_i] <= !skip;
          top_valid_q[wr_slot_i][wr_cg_x_i]  <= 1'b1;
          top_coded_q[wr_slot_i][wr_cg_x_i]  <= !skip;
          if (!skip) begin
            any_coded_q[wr_slot_i] <= 1'b1;
          end
        end
      end
      if (rd_take_i && rd_first_i) begin
        halo_q[rd_slot_i]       <= '0;
        left_valid_q[rd_slot_i] <= '0;
        top_valid_q[rd_slot_i]  <= '0;
        any_coded_q[rd_slot_i]  <= 1'b0;
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (run_drop[s]) begin
          class_q[s] <= '0;
          run_q[s]   <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      chain_q[wr_slot_i][CgScanRaster[wr_cg_pos_i]] <= level;
      if (wr_cg_last_i) begin
        left_q[wr_slot_i][wr_cg_y_i] <= end_column;
        top_q[wr_slot_i][wr_cg_x_i]  <= end_row;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(FirstNotWhileWriting,
              rd_take_i && rd_first_i |-> !(wr_valid_i && wr_slot_i == rd_slot_i))
  `DTQ_ASSERT(FirstClassClear,
              rd_take_i && rd_first_i |-> !run_q[rd_slot_i] && (class_q[rd_slot_i] == '0))
  `DTQ_ASSERT(SkipOnlyAtCgEnd, wr_valid_i && skip |-> wr_cg_last_i)
  `DTQ_ASSERT(SingleCodedNode, wr_valid_i |-> (wr_kind_i == EdgeCoded) || skip)
  `DTQ_ASSERT(NextClassInRange, wr_valid_i |-> (next_class.nl <= 2'd2) && (next_class.sc <= 2'd2))

endmodule
