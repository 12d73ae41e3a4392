// =============================================================================
// dtq_trellis_front.sv : per-state frontiers, halos and next-CG classes
// =============================================================================

`include "dtq_assert.svh"

module dtq_trellis_front
  import dtq_pkg::*;
  import dtq_tpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Reads for the slot in stage 1
    input  logic [NumCodedStates-1:0]            rd_slot_i,
    input  logic [        CgPosW-1:0]            next_x_i,
    input  logic [        CgPosW-1:0]            next_y_i,
    input  logic                                 adj_r_i,
    input  logic                                 adj_b_i,
    output mag_t [NumCodedStates-1:0][HaloW-1:0] halo_o,
    output mag_t [NumCodedStates-1:0][HaloW-1:0] front_halo_o,
    output logic [NumCodedStates-1:0]            front_ctx_o,

    // Classes of scan index 15 of the next CG, per source node and skip edge
    input  mag_t       [NumCodedStates-1:0][TileCoefs-1:0] rd_mag_i,
    input  logic       [NumCodedStates-1:0][          1:0] rd_anc_i,
    input  logic       [NumCodedStates-1:0]                rd_anc_u_i,
    output tpl_class_t [NumCodedStates-1:0]                class15_o,
    output tpl_class_t [NumCodedStates-1:0]                skip_class15_o,
    output logic       [NumCodedStates-1:0]                ctx15_o,

    // Writes from stage 2
    input logic                                     clear_all_i,
    input logic                                     cg_end_i,
    input logic [NumCodedStates-1:0]                wr_slot_i,
    input logic [        CgPosW-1:0]                cg_x_i,
    input logic [        CgPosW-1:0]                cg_y_i,
    input logic                                     wr_adj_r_i,
    input logic                                     wr_adj_b_i,
    input mag_t [NumCodedStates-1:0][    HaloW-1:0] wr_front_halo_i,
    input logic [NumCodedStates-1:0]                clear_i,
    input logic [NumCodedStates-1:0][          1:0] anc_i,
    input logic [NumCodedStates-1:0]                coded_i,
    input mag_t [NumCodedStates-1:0][TileCoefs-1:0] mag_i
);

  // ---------------------------------------------------------------------------
  // Frontier and halo of each coded state at the CG start
  // ---------------------------------------------------------------------------
  mag_t [NumSlots-1:0][NumCodedStates-1:0][CgRegions-1:0][FrontW-1:0] col_left_q;
  mag_t [NumSlots-1:0][NumCodedStates-1:0][CgRegions-1:0][FrontW-1:0] row_top_q;
  logic [NumSlots-1:0][NumCodedStates-1:0][CgRegions-1:0]             row_coded_q;
  logic [NumSlots-1:0][NumCodedStates-1:0][CgRegions-1:0]             col_coded_q;
  mag_t [NumSlots-1:0][NumCodedStates-1:0][    HaloW-1:0]             halo_q;

  // Halo and neighbour flags of the next CG in each frontier. Every state
  // reads and writes through its own copy of the slot select to bound the
  // select's fan-out.
  always_comb begin
    for (int a = 0; a < NumCodedStates; a++) begin
      halo_o[a] = halo_q[rd_slot_i[a]][a];
      for (int i = 0; i < FrontW; i++) begin
        front_halo_o[a][i]        = col_left_q[rd_slot_i[a]][a][next_y_i][i];
        front_halo_o[a][FrontW+i] = row_top_q[rd_slot_i[a]][a][next_x_i][i];
      end
      front_ctx_o[a] = (row_coded_q[rd_slot_i[a]][a][next_y_i] && !adj_r_i)
          || (col_coded_q[rd_slot_i[a]][a][next_x_i] && !adj_b_i);
    end
  end

  // The template of scan index 15 never reaches scan index 0 of the finished
  // CG, so these classes are known before that level is decided
  always_comb begin
    for (int s = 0; s < NumCodedStates; s++) begin
      tpl_sum_t             sum;
      tpl_sum_t             skip_sum;
      mag_t     [HaloW-1:0] src_halo;
      mag_t     [HaloW-1:0] skip_halo;
      src_halo  = rd_anc_u_i[s] ? '0 : front_halo_o[rd_anc_i[s]];
      skip_halo = front_halo_o[s];
      if (adj_r_i) begin
        for (int r = 0; r < 2; r++) begin
          for (int c = 0; c < 4; c++) begin
            src_halo[r*4+c]  = rd_mag_i[s][4*c+r];
            skip_halo[r*4+c] = '0;
          end
        end
      end
      if (adj_b_i) begin
        for (int r = 0; r < 2; r++) begin
          for (int c = 0; c < 4; c++) begin
            src_halo[FrontW+r*4+c]  = rd_mag_i[s][4*r+c];
            skip_halo[FrontW+r*4+c] = '0;
          end
        end
      end
      sum      = '0;
      skip_sum = '0;
      for (int unsigned k = 0; k < TplTaps; k++) begin
        logic [5:0] src;
        src = tap_src(4'd15, k);
        if (!src[5] && src[4]) begin
          sum      = sum_add(sum, tap_value(src_halo[src[3:0]]));
          skip_sum = sum_add(skip_sum, tap_value(skip_halo[src[3:0]]));
        end
      end
      class15_o[s]      = classes(sum);
      skip_class15_o[s] = classes(skip_sum);
      ctx15_o[s]        = !rd_anc_u_i[s] && front_ctx_o[rd_anc_i[s]];
    end
  end

  // ---------------------------------------------------------------------------
  // CG end: each state takes its ancestor's frontier, or an empty one after
  // U, and writes the finished CG in
  // ---------------------------------------------------------------------------
  mag_t [NumCodedStates-1:0][CgRegions-1:0][FrontW-1:0] end_col_left;
  mag_t [NumCodedStates-1:0][CgRegions-1:0][FrontW-1:0] end_row_top;
  logic [NumCodedStates-1:0][CgRegions-1:0]             end_row_coded;
  logic [NumCodedStates-1:0][CgRegions-1:0]             end_col_coded;
  mag_t [NumCodedStates-1:0][    HaloW-1:0]             end_halo;

  always_comb begin
    for (int t = 0; t < NumCodedStates; t++) begin
      end_col_left[t]  = clear_i[t] ? '0 : col_left_q[wr_slot_i[t]][anc_i[t]];
      end_row_top[t]   = clear_i[t] ? '0 : row_top_q[wr_slot_i[t]][anc_i[t]];
      end_row_coded[t] = clear_i[t] ? '0 : row_coded_q[wr_slot_i[t]][anc_i[t]];
      end_col_coded[t] = clear_i[t] ? '0 : col_coded_q[wr_slot_i[t]][anc_i[t]];
      end_halo[t]      = clear_i[t] ? '0 : wr_front_halo_i[anc_i[t]];
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < 4; c++) begin
          end_col_left[t][cg_y_i][r*4+c] = mag_i[t][4*c+r];
          end_row_top[t][cg_x_i][r*4+c]  = mag_i[t][4*r+c];
          if (wr_adj_r_i) begin
            end_halo[t][r*4+c] = mag_i[t][4*c+r];
          end
          if (wr_adj_b_i) begin
            end_halo[t][FrontW+r*4+c] = mag_i[t][4*r+c];
          end
        end
      end
      end_row_coded[t][cg_y_i] = coded_i[t];
      end_col_coded[t][cg_x_i] = coded_i[t];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumCodedStates; t++) begin
      if (clear_all_i) begin
        col_left_q[wr_slot_i[t]][t]  <= '0;
        row_top_q[wr_slot_i[t]][t]   <= '0;
        row_coded_q[wr_slot_i[t]][t] <= '0;
        col_coded_q[wr_slot_i[t]][t] <= '0;
        halo_q[wr_slot_i[t]][t]      <= '0;
      end
      if (cg_end_i) begin
        col_left_q[wr_slot_i[t]][t]  <= end_col_left[t];
        row_top_q[wr_slot_i[t]][t]   <= end_row_top[t];
        row_coded_q[wr_slot_i[t]][t] <= end_row_coded[t];
        col_coded_q[wr_slot_i[t]][t] <= end_col_coded[t];
        halo_q[wr_slot_i[t]][t]      <= end_halo[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(RdSlotCopiesAgree, rd_slot_i == '0 || rd_slot_i == '1)
  `DTQ_ASSERT(WrSlotCopiesAgree, !(clear_all_i || cg_end_i) || wr_slot_i == '0 || wr_slot_i == '1)
  `DTQ_ASSERT(ClearNotAtCgEnd, !(clear_all_i && cg_end_i))

endmodule
