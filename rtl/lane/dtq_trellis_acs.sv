// =============================================================================
// dtq_trellis_acs.sv : loop stage 2, compare and select
// =============================================================================

`include "dtq_assert.svh"

module dtq_trellis_acs
  import dtq_pkg::*;
  import dtq_tpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stage 1 result and the templates of its slot. The stage also carries
    // fields for stage 1 and the frontier unit, which are not read here.
    input logic                                        valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input stage1_t                                     s1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input mag_t    [NumCodedStates-1:0][TileCoefs-1:0] mag_i,
    input logic    [NumCodedStates-1:0][          1:0] anc_i,
    input logic    [NumCodedStates-1:0]                anc_u_i,
    input logic    [NumCodedStates-1:0][          1:0] csbf_i,

    // Winner of each destination
    output logic       [NumCodedStates-1:0]            reach_o,
    output logic       [NumCodedStates-1:0][CostW-1:0] cost_o,
    output tpl_class_t [NumCodedStates-1:0]            class_o,

    // Chosen edge of state 0, the scalar state
    output dtq_edge_e             kind0_o,
    output logic      [      1:0] cand0_o,
    output logic      [ MagW-1:0] level0_o,
    output logic      [QErrW-1:0] qerr0_o,

    // Templates inherited from the winning source
    output mag_t [NumCodedStates-1:0][TileCoefs-1:0] mag_o,
    output logic [NumCodedStates-1:0][          1:0] anc_o,
    output logic [NumCodedStates-1:0]                anc_u_o,
    output logic [NumCodedStates-1:0][          1:0] csbf_o,

    // DQ survivor choices
    output dtq_dq_choice_t [NumCodedStates-1:0]           dq_choice_o,
    output logic           [               1:0][MagW-1:0] dq_base_o,

    // CG end: frontier sources and the classes of the next CG
    output logic       [NumCodedStates-1:0]      end_coded_o,
    output logic       [NumCodedStates-1:0]      end_clear_o,
    output logic       [NumCodedStates-1:0][1:0] end_anc_o,
    output tpl_class_t [NumCodedStates-1:0]      end_class_o,
    output logic       [NumCodedStates-1:0]      end_ctx_o
);

  logic       [NumCodedStates-1:0][NumSlotEdges-1:0] win;
  dtq_edge_e  [NumCodedStates-1:0]                   kind_o;
  logic       [NumCodedStates-1:0][             1:0] cand_o;
  logic       [NumCodedStates-1:0][        MagW-1:0] level_o;
  logic       [    NumEdgeSrc-1:0][        MagW-1:0] edge_level;
  tpl_class_t [    NumEdgeSrc-1:0]                   edge_class;
  logic       [NumCodedStates-1:0][             1:0] win_src;
  logic       [               3:0]                   cur_raster;
  logic                                              cur_is_tap;

  // ---------------------------------------------------------------------------
  // Source and candidate of the edge in each slot, by DQ flag
  // ---------------------------------------------------------------------------
  // Both are tables of constants indexed by the flag. Dividing the edge number
  // by three at run time builds divider cells that synthesis prunes, leaving
  // their outputs undriven.
  typedef logic [1:0][NumCodedStates-1:0][NumSlotEdges-1:0][1:0] slot_table_t;

  function automatic slot_table_t slot_table(input logic candidate);
    int unsigned e;
    for (int d = 0; d < 2; d++) begin
      for (int t = 0; t < NumCodedStates; t++) begin
        for (int i = 0; i < NumSlotEdges; i++) begin
          e = slot_edge(d[0], 2'(t), 3'(i));
          if (!candidate) begin
            slot_table[d][t][i] = 2'(e / 3);
          end else if (e >= EdgeFirst0) begin
            slot_table[d][t][i] = 2'(e - EdgeFirst0 + 1);
          end else begin
            slot_table[d][t][i] = 2'(e % 3);
          end
        end
      end
    end
  endfunction

  localparam slot_table_t SlotSource = slot_table(1'b0);
  localparam slot_table_t SlotCand = slot_table(1'b1);

  // ---------------------------------------------------------------------------
  // Lowest cost per destination, ties to the lower slot
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int t = 0; t < NumCodedStates; t++) begin
      for (int i = 0; i < NumSlotEdges; i++) begin
        win[t][i] = s1_i.slot_valid[t][i];
        for (int j = 0; j < NumSlotEdges; j++) begin
          if (j < i && s1_i.slot_valid[t][j]
              && !(s1_i.slot_cost[t][i] < s1_i.slot_cost[t][j])) begin
            win[t][i] = 1'b0;
          end
          if (j > i && s1_i.slot_valid[t][j] && (s1_i.slot_cost[t][j] < s1_i.slot_cost[t][i])) begin
            win[t][i] = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Level and next-position classes of every edge
  // ---------------------------------------------------------------------------
  always_comb begin
    cur_raster = CgScanRaster[s1_i.pos.hdr.cg_pos];
    cur_is_tap = 1'b0;
    for (int unsigned n = 0; n < 15; n++) begin
      if (s1_i.pos.hdr.cg_pos == 4'(n + 1)) begin
        cur_is_tap = prev_is_tap(n);
      end
    end
    edge_level = '0;
    edge_class = '0;
    for (int s = 0; s < NumCodedStates; s++) begin
      logic q;
      q = s1_i.dq && (s >= 2);
      for (int c = 0; c < 3; c++) begin
        tpl_sum_t sum;
        edge_level[3*s+c] = (c == 0) ? '0 : s1_i.pos.lvl[q][c-1];
        sum               = s1_i.base[s];
        if (cur_is_tap) begin
          sum = sum_add(sum, tap_value(clip_mag(edge_level[3*s+c])));
        end
        edge_class[3*s+c] = classes(sum);
      end
    end
    for (int c = 0; c < 2; c++) begin
      tpl_sum_t sum;
      edge_level[EdgeFirst0+c] = s1_i.pos.lvl[0][c];
      sum                      = '0;
      if (cur_is_tap) begin
        sum = tap_value(clip_mag(edge_level[EdgeFirst0+c]));
      end
      edge_class[EdgeFirst0+c] = classes(sum);
    end
  end

  // ---------------------------------------------------------------------------
  // Winner of each destination
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned t = 0; t < NumCodedStates; t++) begin
      reach_o[t] = (s1_i.slot_valid[t] != '0);
      cost_o[t]  = '0;
      kind_o[t]  = EdgeNone;
      win_src[t] = '0;
      cand_o[t]  = '0;
      level_o[t] = '0;
      class_o[t] = '0;
      for (int unsigned i = 0; i < NumSlotEdges; i++) begin
        int unsigned e;
        e = slot_edge(s1_i.dq, 2'(t), 3'(i));
        if (win[t][i]) begin
          cost_o[t]  = s1_i.slot_cost[t][i];
          level_o[t] = edge_level[e];
          class_o[t] = edge_class[e];
          if (e >= EdgeFirst0) begin
            kind_o[t] = EdgeFirst;
            cand_o[t] = SlotCand[s1_i.dq][t][i];
          end else if (e >= EdgeSkip0) begin
            kind_o[t]  = EdgeSkip;
            win_src[t] = 2'(t);
          end else begin
            kind_o[t]  = EdgeCoded;
            win_src[t] = SlotSource[s1_i.dq][t][i];
            cand_o[t]  = SlotCand[s1_i.dq][t][i];
          end
        end
      end

      // Template, ancestor and group-flag class inherited from the source
      mag_o[t]   = '0;
      anc_o[t]   = 2'(t);
      anc_u_o[t] = 1'b0;
      csbf_o[t]  = 2'd2;
      if (kind_o[t] == EdgeCoded) begin
        mag_o[t]   = mag_i[win_src[t]];
        anc_o[t]   = anc_i[win_src[t]];
        anc_u_o[t] = anc_u_i[win_src[t]];
        csbf_o[t]  = csbf_i[win_src[t]];
      end else if (kind_o[t] == EdgeFirst) begin
        anc_u_o[t] = 1'b1;
      end
      if (kind_o[t] == EdgeCoded || kind_o[t] == EdgeFirst) begin
        mag_o[t][cur_raster] = clip_mag(level_o[t]);
      end

      dq_choice_o[t].kind = kind_o[t];
      dq_choice_o[t].src  = win_src[t][0];
      dq_choice_o[t].nz   = (cand_o[t] != '0);
    end

    // Quantization error of the scalar state
    qerr0_o = s1_i.pos.qerr_zero;
    if (cand_o[0] == 2'd1) begin
      qerr0_o = s1_i.pos.qerr[0];
    end else if (cand_o[0] == 2'd2) begin
      qerr0_o = s1_i.pos.qerr[1];
    end

    // Smaller candidate level of each quantizer, one below a lone candidate
    for (int q = 0; q < 2; q++) begin
      if (s1_i.pos.lvl_valid[q] == 2'b11) begin
        dq_base_o[q] = (s1_i.pos.lvl[q][0] < s1_i.pos.lvl[q][1]) ? s1_i.pos.lvl[q][0]
                                                                 : s1_i.pos.lvl[q][1];
      end else if (s1_i.pos.lvl_valid[q][0]) begin
        dq_base_o[q] = s1_i.pos.lvl[q][0] - 1'b1;
      end else if (s1_i.pos.lvl_valid[q][1]) begin
        dq_base_o[q] = s1_i.pos.lvl[q][1] - 1'b1;
      end else begin
        dq_base_o[q] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CG end: frontier source of each state, its ancestor's or empty after U,
  // and the classes of scan index 15 and group-flag context of the next CG
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int t = 0; t < NumCodedStates; t++) begin
      end_coded_o[t] = (kind_o[t] == EdgeCoded) || (kind_o[t] == EdgeFirst);
      end_clear_o[t] = (kind_o[t] == EdgeFirst) || (kind_o[t] == EdgeNone)
          || (kind_o[t] == EdgeCoded && anc_u_i[win_src[t]]);
      end_anc_o[t] = (kind_o[t] == EdgeCoded) ? anc_i[win_src[t]] : 2'(t);
      end_class_o[t] = classes('0);
      end_ctx_o[t] = s1_i.adj_r || s1_i.adj_b;
      if (kind_o[t] == EdgeCoded) begin
        end_class_o[t] = s1_i.class15[win_src[t]];
        end_ctx_o[t]   = s1_i.ctx15[win_src[t]] || s1_i.adj_r || s1_i.adj_b;
      end else if (kind_o[t] == EdgeSkip) begin
        end_class_o[t] = s1_i.skip_class15[t];
        end_ctx_o[t]   = s1_i.front_ctx[t];
      end
    end
  end

  assign kind0_o  = kind_o[0];
  assign cand0_o  = cand_o[0];
  assign level0_o = level_o[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(OneWinnerPerState, valid_i |-> $onehot0(win[0]) && $onehot0(win[1]) && $onehot0
                                 (win[2]) && $onehot0(win[3]))
  `DTQ_ASSERT(
      DqCandidatesAdjacent,
      valid_i && s1_i.dq && s1_i.pos.lvl_valid[0] == 2'b11 |-> (s1_i.pos.lvl[0][0] + 1'b1 == s1_i.pos.lvl[0][1]) || (s1_i.pos.lvl[0][1] + 1'b1 == s1_i.pos.lvl[0][0]))
  `DTQ_ASSERT(
      DqCandidatesAdjacentQ1,
      valid_i && s1_i.dq && s1_i.pos.lvl_valid[1] == 2'b11 |-> (s1_i.pos.lvl[1][0] + 1'b1 == s1_i.pos.lvl[1][1]) || (s1_i.pos.lvl[1][1] + 1'b1 == s1_i.pos.lvl[1][0]))

endmodule
