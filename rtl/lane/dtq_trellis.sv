// =============================================================================
// dtq_trellis.sv : two-slot add-compare-select loop
// =============================================================================

`include "dtq_assert.svh"

module dtq_trellis
  import dtq_pkg::*;
  import dtq_tpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot control
    input  logic          [NumSlots-1:0] start_i,
    input  dtq_lane_cfg_t [NumSlots-1:0] cfg_i,
    input  logic          [NumSlots-1:0] kill_i,
    output logic                         phase_o,
    output logic          [NumSlots-1:0] busy_o,

    // Position records
    input logic         pos_valid_i,
    input dtq_pos_rec_t pos_i,

    // Survivor stages
    output logic          surv_valid_o,
    output logic          surv_slot_o,
    output logic          surv_last_o,
    output dtq_surv_rec_t surv_rec_o,

    // Finished loops
    output logic       fin_valid_o,
    output logic       fin_slot_o,
    output logic       fin_coded_o,
    output logic [1:0] fin_state_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned CostSumW = CostW + 2;

  typedef logic [CostW-1:0] cost_t;

  function automatic cost_t add3(input cost_t a, input cost_t b, input cost_t c);
    logic [CostSumW-1:0] sum;
    sum = CostSumW'(a) + CostSumW'(b) + CostSumW'(c);
    return (sum[CostSumW-1:CostW] != '0) ? '1 : sum[CostW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Edge sources and their slots per destination state
  // ---------------------------------------------------------------------------
  // Coded edge of source s and candidate c (zero, first, second) is 3s + c,
  // the skip edge into t is 12 + t and the edge from U with candidate c is
  // 16 + c. Slots list the edges into one destination in tie-break rank.
  localparam int unsigned NumEdgeSrc = 19;
  localparam int unsigned EdgeSkip0 = 12;
  localparam int unsigned EdgeFirst0 = 16;
  localparam int unsigned EdgeAbsent = 18;
  localparam int unsigned NumSlotEdges = 6;

  localparam int unsigned MapScalar[NumSlotEdges] = '{12, 0, 1, 2, 16, 17};
  localparam int unsigned MapDq[NumCodedStates][NumSlotEdges] = '{
      '{12, 0, 1, 5, 16, 18},
      '{13, 6, 7, 11, 18, 18},
      '{2, 3, 4, 14, 17, 18},
      '{8, 15, 9, 10, 18, 18}
  };

  function automatic int unsigned slot_edge(input logic dq, input logic [1:0] t,
                                            input logic [2:0] i);
    if (dq) begin
      return MapDq[t][i];
    end
    return (t == 0) ? MapScalar[i] : EdgeAbsent;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------
  // Slot phase copies, one per group of per-slot arrays
  localparam int unsigned PhaseCtrl = 0;
  localparam int unsigned PhaseCost = 1;
  localparam int unsigned PhaseClass = 2;
  localparam int unsigned PhaseStart = 3;
  localparam int unsigned PhaseMag = 4;
  localparam int unsigned PhaseFront = 5;
  localparam int unsigned NumPhaseCopies = PhaseFront + NumCodedStates;

  // Stage 2 slot copies
  localparam int unsigned WrCtrl = 0;
  localparam int unsigned WrMag = 1;
  localparam int unsigned WrFront = 2;
  localparam int unsigned NumWrCopies = WrFront + NumCodedStates;

  // One phase register would drive thousands of selects and miss the clock,
  // so every group of arrays gets its own copy. Each phase copy toggles on its
  // own output and each stage 2 copy loads from its own phase copy, so
  // synthesis cannot merge them.
  (* keep *)logic          [NumPhaseCopies-1:0]                                    phase_q;
  (* keep *)logic          [   NumWrCopies-1:0]                                    wr_slot_q;

  dtq_lane_cfg_t [      NumSlots-1:0]                                    cfg_q;
  logic          [      NumSlots-1:0]                                    active_q;
  logic          [      NumSlots-1:0]                                    drop_q;

  // Node costs, four coded states and the uncoded state
  logic          [      NumSlots-1:0][NumCodedStates-1:0]                reach_q;
  cost_t         [      NumSlots-1:0][NumCodedStates-1:0]                cost_q;
  logic          [      NumSlots-1:0]                                    reach_u_q;
  cost_t         [      NumSlots-1:0]                                    cost_u_q;

  // Templates of the coded states and their ancestors at the CG start
  mag_t          [      NumSlots-1:0][NumCodedStates-1:0][TileCoefs-1:0] cg_mag_q;
  tpl_class_t    [      NumSlots-1:0][NumCodedStates-1:0]                class_q;
  logic          [      NumSlots-1:0][NumCodedStates-1:0][          1:0] csbf_class_q;
  logic          [      NumSlots-1:0][NumCodedStates-1:0]                anc_u_q;
  logic          [      NumSlots-1:0][NumCodedStates-1:0][          1:0] anc_q;

  // Coded states at the start of the CG, for the skip edges
  logic          [      NumSlots-1:0][NumCodedStates-1:0]                reach_start_q;
  cost_t         [      NumSlots-1:0][NumCodedStates-1:0]                cost_start_q;
  logic          [      NumSlots-1:0][NumCodedStates-1:0]                ctx_start_q;

  // Halos of the coded states at the CG start, from the frontier unit
  mag_t          [NumCodedStates-1:0][         HaloW-1:0]                halo;

  logic                                                                  s1_slot;

  assign s1_slot = phase_q[PhaseCtrl];
  assign phase_o = phase_q[PhaseCtrl];
  assign busy_o  = active_q;

  // ---------------------------------------------------------------------------
  // Stage 1: edge costs and template base
  // ---------------------------------------------------------------------------
  logic                                            s1_first;
  logic                                            s1_dq;
  logic                                            s1_reach_u;
  cost_t                                           s1_cost_u;
  logic     [    NumEdgeSrc-1:0]                   s1_edge_valid;
  cost_t    [    NumEdgeSrc-1:0]                   s1_edge_cost;
  logic                                            s1_uu_valid;
  cost_t                                           s1_uu_cost;
  tpl_sum_t [NumCodedStates-1:0]                   s1_base;
  logic     [               3:0]                   s1_next_pos;
  logic     [NumCodedStates-1:0][NumSlotEdges-1:0] s1_slot_valid;
  cost_t    [NumCodedStates-1:0][NumSlotEdges-1:0] s1_slot_cost;

  always_comb begin
    s1_first      = !active_q[s1_slot];
    s1_dq         = cfg_q[s1_slot].dq;
    s1_reach_u    = reach_u_q[s1_slot] || s1_first;
    s1_cost_u     = s1_first ? '0 : cost_u_q[s1_slot];
    s1_edge_valid = '0;
    s1_edge_cost  = '0;

    // Coded edges, zero and the two candidates of the source's quantizer
    for (int s = 0; s < NumCodedStates; s++) begin
      logic             reach;
      logic             q;
      logic       [1:0] ss;
      tpl_class_t       cls;
      logic       [1:0] csbf;
      reach = reach_q[phase_q[PhaseClass]][s] && !s1_first;
      q = s1_dq && (s >= 2);
      ss = s1_dq ? ((s == 0) ? 2'd0 : 2'(s - 1)) : 2'd0;
      cls = class_q[phase_q[PhaseClass]][s];
      csbf = csbf_class_q[phase_q[PhaseClass]][s];
      s1_edge_valid[3*s] = reach && pos_i.zero_ok;
      s1_edge_cost[3*s] = add3(
        cost_q[phase_q[PhaseCost]][s],
        pos_i.dist_zero,
        CostW'(pos_i.cost_sig[ss][csbf][cls.sig_class][0])
      );
      for (int c = 0; c < 2; c++) begin
        s1_edge_valid[3*s+1+c] = reach && pos_i.lvl_valid[q][c];
        s1_edge_cost[3*s+1+c] = add3(
          cost_q[phase_q[PhaseCost]][s],
          pos_i.cost_lvl[q][c][cls.rice][cls.gtx_class],
          CostW'(pos_i.cost_sig[ss][csbf][cls.sig_class][1])
        );
      end
    end

    // Skip edges from the coded states at the CG start
    for (int t = 0; t < NumCodedStates; t++) begin
      s1_edge_valid[EdgeSkip0+t] = pos_i.cg_last && !pos_i.dc_cg && pos_i.skip_ok
          && reach_start_q[phase_q[PhaseStart]][t] && !s1_first;
      s1_edge_cost[EdgeSkip0+t] = add3(
        cost_start_q[phase_q[PhaseStart]][t],
        pos_i.cost_skip[ctx_start_q[phase_q[PhaseStart]][t]],
        '0
      );
    end

    // Edges that leave U at the last position
    for (int c = 0; c < 2; c++) begin
      s1_edge_valid[EdgeFirst0+c] = s1_reach_u && pos_i.lvl_valid[0][c];
      s1_edge_cost[EdgeFirst0+c]  = add3(s1_cost_u, pos_i.cost_first[c], '0);
    end

    s1_uu_valid = s1_reach_u && pos_i.zero_ok;
    s1_uu_cost  = add3(s1_cost_u, pos_i.dist_zero, '0);

    // Edges into each destination in rank order
    for (int unsigned t = 0; t < NumCodedStates; t++) begin
      for (int unsigned i = 0; i < NumSlotEdges; i++) begin
        s1_slot_valid[t][i] = s1_edge_valid[slot_edge(s1_dq, 2'(t), 3'(i))];
        s1_slot_cost[t][i]  = s1_edge_cost[slot_edge(s1_dq, 2'(t), 3'(i))];
      end
    end

    // Template of the next position from this CG and the halo, per source
    s1_next_pos = pos_i.cg_pos - 4'd1;
    for (int s = 0; s < NumCodedStates; s++) begin
      s1_base[s] = '0;
      for (int unsigned t = 0; t < TplTaps; t++) begin
        logic [5:0] src;
        mag_t       val;
        src = tap_src(s1_next_pos, t);
        val = '0;
        if (src[4] && !src[5]) begin
          val = anc_u_q[phase_q[PhaseMag]][s] ? '0 : halo[anc_q[phase_q[PhaseMag]][s]][src[3:0]];
        end else if (!src[5]) begin
          val = cg_mag_q[phase_q[PhaseMag]][s][src[3:0]];
        end
        s1_base[s] = sum_add(s1_base[s], tap_value(val));
      end
    end
  end

  // Next CG set-up, used at the CG's last position. The classes of scan
  // index 15 of the next CG do not depend on the level decided at scan index
  // 0 of this CG, so they are formed here for every source.
  logic       [        CgPosW-1:0]            nxt_x;
  logic       [        CgPosW-1:0]            nxt_y;
  logic                                       s1_adj_r;
  logic                                       s1_adj_b;
  mag_t       [NumCodedStates-1:0][HaloW-1:0] s1_front_halo;
  logic       [NumCodedStates-1:0]            s1_front_ctx;
  tpl_class_t [NumCodedStates-1:0]            s1_class15;
  logic       [NumCodedStates-1:0]            s1_ctx15;
  tpl_class_t [NumCodedStates-1:0]            s1_skip_class15;

  always_comb begin
    logic [  CgPosW:0] cx;
    logic [  CgPosW:0] cy;
    logic [CgPosW+1:0] diag;
    logic [CgPosW+1:0] low;
    cx   = {1'b0, pos_i.cg_x};
    cy   = {1'b0, pos_i.cg_y};
    diag = {1'b0, cx} + {1'b0, cy} - 1'b1;
    low  = '0;
    if (cx != '0 && (cy + 1'b1) < cfg_q[s1_slot].cgs_h) begin
      nxt_x = CgPosW'(cx - 1'b1);
      nxt_y = CgPosW'(cy + 1'b1);
    end else begin
      low  = (diag > {1'b0, cfg_q[s1_slot].cgs_w} - 1'b1)
           ? diag - ({1'b0, cfg_q[s1_slot].cgs_w} - 1'b1) : '0;
      nxt_y = CgPosW'(low);
      nxt_x = CgPosW'(diag - low);
    end

    // The finished CG is the right or the lower neighbour of the next one
    s1_adj_r = (pos_i.cg_y == nxt_y);
    s1_adj_b = (pos_i.cg_x == nxt_x);
  end

  typedef struct packed {
    logic                                         slot;
    logic                                         first;
    logic                                         dq;
    dtq_pos_rec_t                                 pos;
    logic [CgPosW-1:0]                            next_x;
    logic [CgPosW-1:0]                            next_y;
    logic                                         adj_r;
    logic                                         adj_b;
    mag_t [NumCodedStates-1:0][HaloW-1:0]         front_halo;
    logic [NumCodedStates-1:0]                    front_ctx;
    tpl_class_t [NumCodedStates-1:0]              class15;
    logic [NumCodedStates-1:0]                    ctx15;
    tpl_class_t [NumCodedStates-1:0]              skip_class15;
    logic [NumCodedStates-1:0][NumSlotEdges-1:0]  slot_valid;
    cost_t [NumCodedStates-1:0][NumSlotEdges-1:0] slot_cost;
    logic                                         uu_valid;
    cost_t                                        uu_cost;
    tpl_sum_t [NumCodedStates-1:0]                base;
  } stage1_t;

  stage1_t s1_d;
  stage1_t s1_q;
  logic    s1_valid_q;
  logic    s1_take;

  assign s1_take = pos_valid_i && !drop_q[s1_slot];

  always_comb begin
    s1_d.slot         = s1_slot;
    s1_d.first        = s1_first;
    s1_d.dq           = s1_dq;
    s1_d.pos          = pos_i;
    s1_d.slot_valid   = s1_slot_valid;
    s1_d.slot_cost    = s1_slot_cost;
    s1_d.uu_valid     = s1_uu_valid;
    s1_d.uu_cost      = s1_uu_cost;
    s1_d.base         = s1_base;
    s1_d.next_x       = nxt_x;
    s1_d.next_y       = nxt_y;
    s1_d.adj_r        = s1_adj_r;
    s1_d.adj_b        = s1_adj_b;
    s1_d.front_halo   = s1_front_halo;
    s1_d.front_ctx    = s1_front_ctx;
    s1_d.class15      = s1_class15;
    s1_d.ctx15        = s1_ctx15;
    s1_d.skip_class15 = s1_skip_class15;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s1_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_take) begin
      s1_q      <= s1_d;
      wr_slot_q <= phase_q[NumWrCopies-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: compare, select and template update
  // ---------------------------------------------------------------------------
  // Source state registers of the slot are read here directly, because the
  // slot's next stage 1 comes only after this stage has written them.
  logic           [NumCodedStates-1:0][NumSlotEdges-1:0] win;
  logic           [    NumEdgeSrc-1:0][        MagW-1:0] edge_level;
  tpl_class_t     [    NumEdgeSrc-1:0]                   edge_class;
  logic           [NumCodedStates-1:0]                   new_reach;
  cost_t          [NumCodedStates-1:0]                   new_cost;
  dtq_edge_e      [NumCodedStates-1:0]                   win_kind;
  logic           [NumCodedStates-1:0][             1:0] win_src;
  logic           [NumCodedStates-1:0][             1:0] win_cand;
  logic           [NumCodedStates-1:0][        MagW-1:0] win_level;
  tpl_class_t     [NumCodedStates-1:0]                   win_class;
  mag_t           [NumCodedStates-1:0][   TileCoefs-1:0] win_mag;
  logic           [NumCodedStates-1:0][             1:0] win_anc;
  logic           [NumCodedStates-1:0]                   win_anc_u;
  logic           [NumCodedStates-1:0][             1:0] win_csbf;
  logic           [         QErrW-1:0]                   win_qerr;
  logic           [               3:0]                   cur_raster;
  logic                                                  cur_is_tap;
  dtq_dq_choice_t [NumCodedStates-1:0]                   dq_choice;
  logic           [               1:0][        MagW-1:0] dq_base;

  // Lowest cost per destination, ties to the lower slot
  always_comb begin
    for (int t = 0; t < NumCodedStates; t++) begin
      for (int i = 0; i < NumSlotEdges; i++) begin
        win[t][i] = s1_q.slot_valid[t][i];
        for (int j = 0; j < NumSlotEdges; j++) begin
          if (j < i && s1_q.slot_valid[t][j]
              && !(s1_q.slot_cost[t][i] < s1_q.slot_cost[t][j])) begin
            win[t][i] = 1'b0;
          end
          if (j > i && s1_q.slot_valid[t][j] && (s1_q.slot_cost[t][j] < s1_q.slot_cost[t][i])) begin
            win[t][i] = 1'b0;
          end
        end
      end
    end
  end

  // Level and next-position classes of every edge
  always_comb begin
    cur_raster = raster_of(s1_q.pos.cg_pos);
    cur_is_tap = 1'b0;
    for (int unsigned n = 0; n < 15; n++) begin
      if (s1_q.pos.cg_pos == 4'(n + 1)) begin
        cur_is_tap = prev_is_tap(n);
      end
    end
    edge_level = '0;
    edge_class = '0;
    for (int s = 0; s < NumCodedStates; s++) begin
      logic q;
      q = s1_q.dq && (s >= 2);
      for (int c = 0; c < 3; c++) begin
        tpl_sum_t sum;
        edge_level[3*s+c] = (c == 0) ? '0 : s1_q.pos.lvl[q][c-1];
        sum = s1_q.base[s];
        if (cur_is_tap) begin
          sum = sum_add(sum, tap_value(clip_mag(edge_level[3*s+c])));
        end
        edge_class[3*s+c] = classes(sum);
      end
    end
    for (int c = 0; c < 2; c++) begin
      tpl_sum_t sum;
      edge_level[EdgeFirst0+c] = s1_q.pos.lvl[0][c];
      sum = '0;
      if (cur_is_tap) begin
        sum = tap_value(clip_mag(edge_level[EdgeFirst0+c]));
      end
      edge_class[EdgeFirst0+c] = classes(sum);
    end
  end

  // Winner of each destination
  always_comb begin
    for (int unsigned t = 0; t < NumCodedStates; t++) begin
      new_reach[t] = (s1_q.slot_valid[t] != '0);
      new_cost[t]  = '0;
      win_kind[t]  = EdgeNone;
      win_src[t]   = '0;
      win_cand[t]  = '0;
      win_level[t] = '0;
      win_class[t] = '0;
      for (int unsigned i = 0; i < NumSlotEdges; i++) begin
        int unsigned e;
        e = slot_edge(s1_q.dq, 2'(t), 3'(i));
        if (win[t][i]) begin
          new_cost[t]  = s1_q.slot_cost[t][i];
          win_level[t] = edge_level[e];
          win_class[t] = edge_class[e];
          if (e >= EdgeFirst0) begin
            win_kind[t] = EdgeFirst;
            win_cand[t] = 2'(e - EdgeFirst0 + 1);
          end else if (e >= EdgeSkip0) begin
            win_kind[t] = EdgeSkip;
            win_src[t]  = 2'(t);
          end else begin
            win_kind[t] = EdgeCoded;
            win_src[t]  = 2'(e / 3);
            win_cand[t] = 2'(e % 3);
          end
        end
      end

      // Template, ancestor and group-flag class inherited from the source
      win_mag[t]   = '0;
      win_anc[t]   = 2'(t);
      win_anc_u[t] = 1'b0;
      win_csbf[t]  = 2'd2;
      if (win_kind[t] == EdgeCoded) begin
        win_mag[t]   = cg_mag_q[wr_slot_q[WrMag]][win_src[t]];
        win_anc[t]   = anc_q[wr_slot_q[WrMag]][win_src[t]];
        win_anc_u[t] = anc_u_q[wr_slot_q[WrMag]][win_src[t]];
        win_csbf[t]  = csbf_class_q[wr_slot_q[WrMag]][win_src[t]];
      end else if (win_kind[t] == EdgeFirst) begin
        win_anc_u[t] = 1'b1;
      end
      if (win_kind[t] == EdgeCoded || win_kind[t] == EdgeFirst) begin
        win_mag[t][cur_raster] = clip_mag(win_level[t]);
      end

      dq_choice[t].kind = win_kind[t];
      dq_choice[t].src  = win_src[t][0];
      dq_choice[t].nz   = (win_cand[t] != '0);
    end

    // Quantization error of the scalar state
    win_qerr = s1_q.pos.qerr_zero;
    if (win_cand[0] == 2'd1) begin
      win_qerr = s1_q.pos.qerr[0];
    end else if (win_cand[0] == 2'd2) begin
      win_qerr = s1_q.pos.qerr[1];
    end

    // Smaller candidate level of each quantizer, one below a lone candidate
    for (int q = 0; q < 2; q++) begin
      if (s1_q.pos.lvl_valid[q] == 2'b11) begin
        dq_base[q] = (s1_q.pos.lvl[q][0] < s1_q.pos.lvl[q][1]) ? s1_q.pos.lvl[q][0]
                                                               : s1_q.pos.lvl[q][1];
      end else if (s1_q.pos.lvl_valid[q][0]) begin
        dq_base[q] = s1_q.pos.lvl[q][0] - 1'b1;
      end else if (s1_q.pos.lvl_valid[q][1]) begin
        dq_base[q] = s1_q.pos.lvl[q][1] - 1'b1;
      end else begin
        dq_base[q] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CG end: frontiers of the finished CG, halos and classes of the next
  // ---------------------------------------------------------------------------
  logic       [NumCodedStates-1:0]      end_coded;
  logic       [NumCodedStates-1:0]      end_clear;
  logic       [NumCodedStates-1:0][1:0] end_anc;
  tpl_class_t [NumCodedStates-1:0]      end_class;
  logic       [NumCodedStates-1:0]      end_ctx;

  // Frontier source of each state: its ancestor's, or empty after U
  always_comb begin
    for (int t = 0; t < NumCodedStates; t++) begin
      end_coded[t] = (win_kind[t] == EdgeCoded) || (win_kind[t] == EdgeFirst);
      end_clear[t] = (win_kind[t] == EdgeFirst) || (win_kind[t] == EdgeNone)
          || (win_kind[t] == EdgeCoded && anc_u_q[wr_slot_q[WrMag]][win_src[t]]);
      end_anc[t] = (win_kind[t] == EdgeCoded) ? anc_q[wr_slot_q[WrMag]][win_src[t]] : 2'(t);

      // Classes of scan index 15 and group-flag context of the next CG
      end_class[t] = classes('0);
      end_ctx[t] = s1_q.adj_r || s1_q.adj_b;
      if (win_kind[t] == EdgeCoded) begin
        end_class[t] = s1_q.class15[win_src[t]];
        end_ctx[t]   = s1_q.ctx15[win_src[t]] || s1_q.adj_r || s1_q.adj_b;
      end else if (win_kind[t] == EdgeSkip) begin
        end_class[t] = s1_q.skip_class15[t];
        end_ctx[t]   = s1_q.front_ctx[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  logic fin_pending_q;
  logic fin_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= '0;
      cfg_q         <= '0;
      active_q      <= '0;
      drop_q        <= '0;
      reach_q       <= '0;
      cost_q        <= '0;
      reach_u_q     <= '0;
      cost_u_q      <= '0;
      class_q       <= '0;
      csbf_class_q  <= '0;
      anc_u_q       <= '0;
      anc_q         <= '0;
      reach_start_q <= '0;
      cost_start_q  <= '0;
      ctx_start_q   <= '0;
      fin_pending_q <= 1'b0;
      fin_slot_q    <= 1'b0;
    end else begin
      phase_q       <= ~phase_q;
      fin_pending_q <= 1'b0;

      // Stage 2 of the slot in flight
      if (s1_valid_q && !drop_q[s1_q.slot]) begin
        active_q[s1_q.slot]     <= !s1_q.pos.blk_last;
        reach_q[s1_q.slot]      <= new_reach;
        cost_q[s1_q.slot]       <= new_cost;
        reach_u_q[s1_q.slot]    <= s1_q.uu_valid;
        cost_u_q[s1_q.slot]     <= s1_q.uu_cost;
        class_q[s1_q.slot]      <= win_class;
        csbf_class_q[s1_q.slot] <= win_csbf;
        anc_q[s1_q.slot]        <= win_anc;
        anc_u_q[s1_q.slot]      <= win_anc_u;
        if (s1_q.first) begin
          reach_start_q[s1_q.slot] <= '0;
        end

        // Last position of a CG: node costs at the start of the next CG
        if (s1_q.pos.cg_last) begin
          reach_start_q[s1_q.slot] <= new_reach;
          cost_start_q[s1_q.slot]  <= new_cost;
          class_q[s1_q.slot]       <= end_class;
          ctx_start_q[s1_q.slot]   <= end_ctx;
          anc_u_q[s1_q.slot]       <= '0;
          for (int t = 0; t < NumCodedStates; t++) begin
            anc_q[s1_q.slot][t] <= 2'(t);
            csbf_class_q[s1_q.slot][t] <= (s1_q.next_x == '0 && s1_q.next_y == '0)
                ? 2'd2 : {1'b0, end_ctx[t]};
          end
        end
        if (s1_q.pos.blk_last) begin
          fin_pending_q <= 1'b1;
          fin_slot_q    <= s1_q.slot;
        end
      end

      for (int s = 0; s < NumSlots; s++) begin
        if (start_i[s]) begin
          cfg_q[s]     <= cfg_i[s];
          drop_q[s]    <= 1'b0;
          active_q[s]  <= 1'b0;
          reach_u_q[s] <= 1'b0;
        end
        if (kill_i[s]) begin
          drop_q[s]   <= 1'b1;
          active_q[s] <= 1'b0;
        end
      end
    end
  end

  // Datapath state: templates of the current CG
  always_ff @(posedge clk_i) begin
    if (s1_valid_q && !drop_q[wr_slot_q[WrCtrl]]) begin
      cg_mag_q[wr_slot_q[WrMag]] <= win_mag;
      if (s1_q.pos.cg_last) begin
        cg_mag_q[wr_slot_q[WrMag]] <= '0;
      end
    end
  end

  dtq_trellis_front u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_slot_i      (phase_q[PhaseFront+:NumCodedStates]),
      .next_x_i       (nxt_x),
      .next_y_i       (nxt_y),
      .adj_r_i        (s1_adj_r),
      .adj_b_i        (s1_adj_b),
      .halo_o         (halo),
      .front_halo_o   (s1_front_halo),
      .front_ctx_o    (s1_front_ctx),
      .rd_mag_i       (cg_mag_q[phase_q[PhaseMag]]),
      .rd_anc_i       (anc_q[phase_q[PhaseMag]]),
      .rd_anc_u_i     (anc_u_q[phase_q[PhaseMag]]),
      .class15_o      (s1_class15),
      .skip_class15_o (s1_skip_class15),
      .ctx15_o        (s1_ctx15),
      .clear_all_i    (s1_valid_q && !drop_q[s1_q.slot] && s1_q.first),
      .cg_end_i       (s1_valid_q && !drop_q[s1_q.slot] && s1_q.pos.cg_last),
      .wr_slot_i      (wr_slot_q[WrFront+:NumCodedStates]),
      .cg_x_i         (s1_q.pos.cg_x),
      .cg_y_i         (s1_q.pos.cg_y),
      .wr_adj_r_i     (s1_q.adj_r),
      .wr_adj_b_i     (s1_q.adj_b),
      .wr_front_halo_i(s1_q.front_halo),
      .clear_i        (end_clear),
      .anc_i          (end_anc),
      .coded_i        (end_coded),
      .mag_i          (win_mag)
  );

  // ---------------------------------------------------------------------------
  // Final node: lowest cost, ties to the lower state, U last
  // ---------------------------------------------------------------------------
  logic                       fin_valid_q;
  logic                       fin_slot_out_q;
  logic                       fin_coded_q;
  logic  [               1:0] fin_state_q;
  logic  [NumCodedStates-1:0] fin_win;
  logic                       fin_any;
  cost_t                      fin_cost;
  logic  [               1:0] fin_state;

  always_comb begin
    for (int i = 0; i < NumCodedStates; i++) begin
      fin_win[i] = reach_q[fin_slot_q][i];
      for (int j = 0; j < NumCodedStates; j++) begin
        if (j < i && reach_q[fin_slot_q][j]
            && !(cost_q[fin_slot_q][i] < cost_q[fin_slot_q][j])) begin
          fin_win[i] = 1'b0;
        end
        if (j > i && reach_q[fin_slot_q][j]
            && (cost_q[fin_slot_q][j] < cost_q[fin_slot_q][i])) begin
          fin_win[i] = 1'b0;
        end
      end
    end
    fin_any   = (reach_q[fin_slot_q] != '0);
    fin_cost  = '0;
    fin_state = '0;
    for (int i = 0; i < NumCodedStates; i++) begin
      if (fin_win[i]) begin
        fin_cost  = cost_q[fin_slot_q][i];
        fin_state = 2'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q    <= 1'b0;
      fin_slot_out_q <= 1'b0;
      fin_coded_q    <= 1'b0;
      fin_state_q    <= '0;
    end else begin
      fin_valid_q    <= fin_pending_q && !drop_q[fin_slot_q] && !kill_i[fin_slot_q];
      fin_slot_out_q <= fin_slot_q;
      fin_coded_q    <= fin_any && (!reach_u_q[fin_slot_q] || !(cost_u_q[fin_slot_q] < fin_cost));
      fin_state_q    <= fin_state;
    end
  end

  assign fin_valid_o = fin_valid_q;
  assign fin_slot_o  = fin_slot_out_q;
  assign fin_coded_o = fin_coded_q;
  assign fin_state_o = fin_state_q;

  // ---------------------------------------------------------------------------
  // Survivor record and move rates
  // ---------------------------------------------------------------------------
  surv_stage_t post_d;

  always_comb begin
    dtq_surv_dq_t dq_rec;
    post_d               = '0;
    post_d.slot          = s1_q.slot;
    post_d.last          = s1_q.pos.blk_last;
    post_d.sdh           = cfg_q[s1_q.slot].sdh;
    post_d.dq            = s1_q.dq;
    post_d.rec.coef      = s1_q.pos.coef;
    post_d.rec.weight    = s1_q.pos.weight;
    post_d.rec.edge_kind = win_kind[0];
    post_d.rec.level     = win_level[0];
    post_d.rec.qerr      = win_qerr;
    post_d.src_class     = (win_kind[0] == EdgeFirst) ? '0 : class_q[s1_q.slot][0];
    post_d.sig_entry     = s1_q.pos.sig_entry;
    post_d.gtx_entry     = s1_q.pos.gtx_entry;

    // DQ stage: choices of all four states over the candidate bases
    dq_rec               = '0;
    dq_rec.coef          = s1_q.pos.coef;
    dq_rec.weight        = s1_q.pos.weight;
    dq_rec.base          = dq_base;
    dq_rec.choice        = dq_choice;
    if (s1_q.dq) begin
      post_d.rec = dtq_surv_rec_t'(dq_rec);
    end
  end

  dtq_trellis_rec u_rec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stage_valid_i(s1_valid_q && !drop_q[s1_q.slot] && !kill_i[s1_q.slot]),
      .stage_i      (post_d),
      .kill_i       (kill_i),
      .surv_valid_o (surv_valid_o),
      .surv_slot_o  (surv_slot_o),
      .surv_last_o  (surv_last_o),
      .surv_rec_o   (surv_rec_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(PhaseCopiesAgree, phase_q == {NumPhaseCopies{phase_q[PhaseCtrl]}})
  `DTQ_ASSERT(WrSlotCopiesAgree, !s1_valid_q || wr_slot_q == {NumWrCopies{s1_q.slot}})
  `DTQ_ASSERT(PosOnSlotPhase, pos_valid_i |-> (pos_i.slot == s1_slot))
  `DTQ_ASSERT(FirstPosIsCgFirst,
              pos_valid_i && !active_q[s1_slot] && !drop_q[s1_slot] |-> pos_i.cg_first)
  `DTQ_ASSERT(StartWhileIdle, start_i[s1_slot] |-> !active_q[s1_slot] || drop_q[s1_slot])
  `DTQ_ASSERT(SomePathAlive,
              s1_valid_q && !drop_q[s1_q.slot] |-> (new_reach != '0) || s1_q.uu_valid)
  `DTQ_ASSERT(ScalarOneState, s1_valid_q && !s1_q.dq |-> new_reach[NumCodedStates-1:1] == '0)
  `DTQ_ASSERT(
      DqCandidatesAdjacent,
      s1_valid_q && s1_q.dq && s1_q.pos.lvl_valid[0] == 2'b11 |-> (s1_q.pos.lvl[0][0] + 1'b1 == s1_q.pos.lvl[0][1]) || (s1_q.pos.lvl[0][1] + 1'b1 == s1_q.pos.lvl[0][0]))
  `DTQ_ASSERT(
      DqCandidatesAdjacentQ1,
      s1_valid_q && s1_q.dq && s1_q.pos.lvl_valid[1] == 2'b11 |-> (s1_q.pos.lvl[1][0] + 1'b1 == s1_q.pos.lvl[1][1]) || (s1_q.pos.lvl[1][1] + 1'b1 == s1_q.pos.lvl[1][0]))
  `DTQ_ASSERT_KNOWN(FinValidKnown, fin_valid_o)
  `DTQ_COVER(SkipTaken, s1_valid_q && (win_kind[0] == EdgeSkip))
  `DTQ_COVER(FirstTaken, s1_valid_q && (win_kind[0] == EdgeFirst))
  `DTQ_COVER(DqSkipTaken, s1_valid_q && s1_q.dq && (win_kind[3] == EdgeSkip))

endmodule
