// =============================================================================
// dtq_trellis.sv : two-slot add-compare-select loop
// =============================================================================

`include "dtq_assert.svh"

module dtq_trellis
  import dtq_pkg::*;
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
    output logic fin_valid_o,
    output logic fin_slot_o,
    output logic fin_coded_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned NumEdges = 6;
  localparam int unsigned IdxSkip = 0;
  localparam int unsigned IdxZero = 1;
  localparam int unsigned IdxLo = 2;
  localparam int unsigned IdxHi = 3;
  localparam int unsigned IdxFirstLo = 4;
  localparam int unsigned IdxFirstHi = 5;
  localparam int unsigned CgRegions = 8;
  localparam int unsigned FrontW = 8;
  localparam int unsigned SumAbs1W = 5;
  localparam int unsigned NumSigW = 3;
  localparam int unsigned SumAbsW = 9;
  localparam int unsigned CostSumW = CostW + 2;

  localparam int unsigned ScanX[16] = '{0, 0, 1, 0, 1, 2, 0, 1, 2, 3, 1, 2, 3, 2, 3, 3};
  localparam int unsigned ScanY[16] = '{0, 1, 0, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 3, 2, 3};

  typedef logic [TplMagW-1:0] mag_t;
  typedef logic [CostW-1:0] cost_t;

  typedef struct packed {
    logic [SumAbs1W-1:0] sum_abs1;
    logic [NumSigW-1:0]  num_sig;
    logic [SumAbsW-1:0]  sum_abs;
  } tpl_sum_t;

  typedef struct packed {
    logic [1:0] sig_class;
    logic [2:0] gtx_class;
    logic [1:0] rice;
  } tpl_class_t;

  // ---------------------------------------------------------------------------
  // Template geometry
  // ---------------------------------------------------------------------------
  // Tap source of neighbour t of scan index n: {zero, halo, index}
  function automatic logic [5:0] tap_src(input logic [3:0] n, input int unsigned t);
    int unsigned tx;
    int unsigned ty;
    tx = ScanX[n] + ((t == 0 || t == 4) ? 1 : (t == 1) ? 2 : 0);
    ty = ScanY[n] + ((t == 2 || t == 4) ? 1 : (t == 3) ? 2 : 0);
    if (tx < 4 && ty < 4) begin
      return {2'b00, 4'(4 * ty + tx)};
    end
    if (tx >= 4 && ty >= 4) begin
      return 6'b100000;
    end
    if (tx >= 4) begin
      return {2'b01, 4'((tx - 4) * 4 + ty)};
    end
    return {2'b01, 4'(8 + (ty - 4) * 4 + tx)};
  endfunction

  // Scan index n + 1 is a neighbour of scan index n
  function automatic logic prev_is_tap(input int unsigned n);
    logic hit;
    hit = 1'b0;
    if (n < 15) begin
      for (int unsigned t = 0; t < TplTaps; t++) begin
        if (tap_src(4'(n), t) == {2'b00, 4'(4 * ScanY[n+1] + ScanX[n+1])}) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  function automatic logic [3:0] raster_of(input logic [3:0] n);
    return 4'(4 * ScanY[n] + ScanX[n]);
  endfunction

  function automatic tpl_sum_t tap_value(input mag_t a);
    tpl_sum_t v;
    v.sum_abs1 = SumAbs1W'((a < (mag_t'(4) + mag_t'(a[0]))) ? a : (mag_t'(4) + mag_t'(a[0])));
    v.num_sig  = NumSigW'(a != '0);
    v.sum_abs  = SumAbsW'(a);
    return v;
  endfunction

  function automatic tpl_sum_t sum_add(input tpl_sum_t x, input tpl_sum_t y);
    tpl_sum_t r;
    r.sum_abs1 = x.sum_abs1 + y.sum_abs1;
    r.num_sig  = x.num_sig + y.num_sig;
    r.sum_abs  = x.sum_abs + y.sum_abs;
    return r;
  endfunction

  function automatic tpl_class_t classes(input tpl_sum_t s);
    tpl_class_t                c;
    logic       [  SumAbs1W:0] half;
    logic       [SumAbs1W-1:0] excess;
    logic       [ SumAbsW-1:0] local_sum;
    half        = ({1'b0, s.sum_abs1} + 1'b1) >> 1;
    c.sig_class = (half > 3) ? 2'd3 : 2'(half);
    excess      = s.sum_abs1 - SumAbs1W'(s.num_sig);
    c.gtx_class = (excess > 4) ? 3'd4 : 3'(excess);
    local_sum   = (s.sum_abs < 20) ? '0 : s.sum_abs - SumAbsW'(20);
    if (local_sum < 7) begin
      c.rice = 2'd0;
    end else if (local_sum < 14) begin
      c.rice = 2'd1;
    end else if (local_sum < 24) begin
      c.rice = 2'd2;
    end else begin
      c.rice = 2'd3;
    end
    return c;
  endfunction

  function automatic mag_t clip_mag(input logic [MagW-1:0] level);
    return (level > MagW'(63)) ? mag_t'(63) : mag_t'(level);
  endfunction

  function automatic cost_t add3(input cost_t a, input cost_t b, input cost_t c);
    logic [CostSumW-1:0] sum;
    sum = CostSumW'(a) + CostSumW'(b) + CostSumW'(c);
    return (sum[CostSumW-1:CostW] != '0) ? '1 : sum[CostW-1:0];
  endfunction

  // Rate of magnitude m under fixed classes, U8.8 bits
  function automatic logic [RateRawW-1:0] coef_rate(
      input logic [MagW:0] m, input logic sig_on, input logic [1:0][RateW-1:0] sig,
      input logic [NumGtxFlags-1:0][RateW-1:0] gtx, input logic [1:0] k);
    logic [RateRawW-1:0] r;
    r = '0;
    if (sig_on) begin
      r = RateRawW'(sig[m!='0]);
    end
    if (m != '0) begin
      r = r + RateRawW'(gtx[(m>1)?1 : 0]) + RateRawW'(256);
    end
    if (m > 1) begin
      r = r + RateRawW'(gtx[2+int'(m[0])]) + RateRawW'(gtx[(m>3)?5 : 4]);
    end
    if (m > 3) begin
      r = r + RateRawW'({dtq_rem_len(MagW'((m - (MagW + 1)'(4)) >> 1), k), 8'd0});
    end
    return r;
  endfunction

  function automatic logic signed [RateW-1:0] rate_diff(input logic [RateRawW-1:0] a,
                                                        input logic [RateRawW-1:0] b);
    logic signed [RateRawW:0] d;
    d = $signed({1'b0, a}) - $signed({1'b0, b});
    if (d > 32767) begin
      return 16'sd32767;
    end
    if (d < -32768) begin
      return -16'sd32768;
    end
    return RateW'(d);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------
  logic                                                            phase_q;
  dtq_lane_cfg_t [NumSlots-1:0]                                    cfg_q;
  logic          [NumSlots-1:0]                                    active_q;
  logic          [NumSlots-1:0]                                    drop_q;
  logic          [NumSlots-1:0]                                    bnd_q;
  logic          [NumSlots-1:0]                                    bnd_tpl_q;
  logic          [NumSlots-1:0][        CgPosW-1:0]                next_x_q;
  logic          [NumSlots-1:0][        CgPosW-1:0]                next_y_q;

  // Node costs, four coded states and the uncoded state
  logic          [NumSlots-1:0][NumCodedStates-1:0]                reach_q;
  cost_t         [NumSlots-1:0][NumCodedStates-1:0]                cost_q;
  logic          [NumSlots-1:0]                                    reach_u_q;
  cost_t         [NumSlots-1:0]                                    cost_u_q;

  // Templates of the coded states
  mag_t          [NumSlots-1:0][NumCodedStates-1:0][TileCoefs-1:0] cg_mag_q;
  tpl_class_t    [NumSlots-1:0][NumCodedStates-1:0]                class_q;
  logic          [NumSlots-1:0][NumCodedStates-1:0][          1:0] csbf_class_q;
  logic          [NumSlots-1:0][NumCodedStates-1:0]                anc_u_q;

  // State 0 at the start of the CG, for the skip edge
  logic          [NumSlots-1:0]                                    reach_start_q;
  cost_t         [NumSlots-1:0]                                    cost_start_q;
  logic          [NumSlots-1:0]                                    ctx_start_q;

  // Neighbour frontier of state 0 and the current CG's halo
  mag_t          [NumSlots-1:0][     CgRegions-1:0][   FrontW-1:0] col_left_q;
  mag_t          [NumSlots-1:0][     CgRegions-1:0][   FrontW-1:0] row_top_q;
  logic          [NumSlots-1:0][     CgRegions-1:0]                row_coded_q;
  logic          [NumSlots-1:0][     CgRegions-1:0]                col_coded_q;
  mag_t          [NumSlots-1:0][         HaloW-1:0]                halo_q;

  logic                                                            s1_slot;
  logic                                                            s2_slot;

  assign s1_slot = phase_q;
  assign s2_slot = !phase_q;
  assign phase_o = phase_q;
  assign busy_o  = active_q;

  // ---------------------------------------------------------------------------
  // Stage 1: edge costs and template base
  // ---------------------------------------------------------------------------
  logic                           s1_first;
  logic                           s1_reach_s;
  logic                           s1_reach_u;
  cost_t                          s1_cost_s;
  cost_t                          s1_cost_u;
  tpl_class_t                     s1_class;
  logic       [         1:0]      s1_csbf;
  logic                           s1_anc_u;
  logic       [NumEdges-1:0]      s1_edge_valid;
  cost_t      [NumEdges-1:0]      s1_edge_cost;
  logic                           s1_uu_valid;
  cost_t                          s1_uu_cost;
  tpl_sum_t                       s1_base;
  logic       [         3:0]      s1_next_pos;
  logic       [ TplTaps-1:0][5:0] s1_src;
  mag_t       [ TplTaps-1:0]      s1_val;

  always_comb begin
    s1_first = !active_q[s1_slot];
    s1_reach_s = reach_q[s1_slot][0] && !s1_first;
    s1_reach_u = reach_u_q[s1_slot] || s1_first;
    s1_cost_s = cost_q[s1_slot][0];
    s1_cost_u = s1_first ? '0 : cost_u_q[s1_slot];
    s1_class = class_q[s1_slot][0];
    s1_csbf = csbf_class_q[s1_slot][0];
    s1_anc_u = anc_u_q[s1_slot][0];

    s1_edge_valid[IdxSkip] = pos_i.cg_last && !pos_i.dc_cg && pos_i.skip_ok
        && reach_start_q[s1_slot] && !s1_first;
    s1_edge_cost[IdxSkip] = add3(cost_start_q[s1_slot], pos_i.cost_skip[ctx_start_q[s1_slot]], '0);

    s1_edge_valid[IdxZero] = s1_reach_s && pos_i.zero_ok;
    s1_edge_cost[IdxZero] =
        add3(s1_cost_s, pos_i.dist_zero, CostW'(pos_i.cost_sig[s1_csbf][s1_class.sig_class][0]));

    for (int c = 0; c < 2; c++) begin
      s1_edge_valid[IdxLo+c] = s1_reach_s && pos_i.lvl_valid[c];
      s1_edge_cost[IdxLo+c] = add3(
        s1_cost_s,
        pos_i.cost_lvl[c][s1_class.rice][s1_class.gtx_class],
        CostW'(pos_i.cost_sig[s1_csbf][s1_class.sig_class][1])
      );
      s1_edge_valid[IdxFirstLo+c] = s1_reach_u && pos_i.lvl_valid[c];
      s1_edge_cost[IdxFirstLo+c] = add3(s1_cost_u, pos_i.cost_first[c], '0);
    end

    s1_uu_valid = s1_reach_u && pos_i.zero_ok;
    s1_uu_cost  = add3(s1_cost_u, pos_i.dist_zero, '0);

    // Template of the next position from this CG and the halo
    s1_next_pos = pos_i.cg_pos - 4'd1;
    s1_base     = '0;
    for (int unsigned t = 0; t < TplTaps; t++) begin
      s1_src[t] = tap_src(s1_next_pos, t);
      s1_val[t] = '0;
      if (s1_src[t][4] && !s1_src[t][5]) begin
        s1_val[t] = s1_anc_u ? '0 : halo_q[s1_slot][s1_src[t][3:0]];
      end else if (!s1_src[t][5]) begin
        s1_val[t] = cg_mag_q[s1_slot][0][s1_src[t][3:0]];
      end
      s1_base = sum_add(s1_base, tap_value(s1_val[t]));
    end
  end

  typedef struct packed {
    logic                 slot;
    logic                 first;
    dtq_pos_rec_t         pos;
    logic [NumEdges-1:0]  edge_valid;
    cost_t [NumEdges-1:0] edge_cost;
    logic                 uu_valid;
    cost_t                uu_cost;
    tpl_sum_t             base;
    tpl_class_t           src_class;
    logic [1:0]           src_csbf;
    logic                 src_anc_u;
    mag_t [TileCoefs-1:0] src_mag;
  } stage1_t;

  stage1_t s1_d;
  stage1_t s1_q;
  logic    s1_valid_q;
  logic    s1_take;

  assign s1_take = pos_valid_i && !drop_q[s1_slot];

  always_comb begin
    s1_d            = '0;
    s1_d.slot       = s1_slot;
    s1_d.first      = s1_first;
    s1_d.pos        = pos_i;
    s1_d.edge_valid = s1_edge_valid;
    s1_d.edge_cost  = s1_edge_cost;
    s1_d.uu_valid   = s1_uu_valid;
    s1_d.uu_cost    = s1_uu_cost;
    s1_d.base       = s1_base;
    s1_d.src_class  = s1_class;
    s1_d.src_csbf   = s1_first ? 2'd2 : s1_csbf;
    s1_d.src_anc_u  = s1_anc_u;
    s1_d.src_mag    = cg_mag_q[s1_slot][0];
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
      s1_q <= s1_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: compare, select and template update
  // ---------------------------------------------------------------------------
  logic       [ NumEdges-1:0] win;
  logic                       new_reach_s;
  cost_t                      new_cost_s;
  logic       [     MagW-1:0] edge_level  [NumEdges];
  logic       [ NumEdges-1:0] edge_from_u;
  tpl_class_t [ NumEdges-1:0] edge_class;
  logic       [     MagW-1:0] win_level;
  logic       [    QErrW-1:0] win_qerr;
  dtq_edge_e                  win_kind;
  tpl_class_t                 win_class;
  mag_t       [TileCoefs-1:0] win_mag;
  logic       [          3:0] cur_raster;
  logic                       cur_is_tap;

  // Lowest cost, ties to the lower edge index
  always_comb begin
    for (int i = 0; i < NumEdges; i++) begin
      win[i] = s1_q.edge_valid[i];
      for (int j = 0; j < NumEdges; j++) begin
        if (j < i && s1_q.edge_valid[j] && !(s1_q.edge_cost[i] < s1_q.edge_cost[j])) begin
          win[i] = 1'b0;
        end
        if (j > i && s1_q.edge_valid[j] && (s1_q.edge_cost[j] < s1_q.edge_cost[i])) begin
          win[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    cur_raster = raster_of(s1_q.pos.cg_pos);
    cur_is_tap = 1'b0;
    for (int unsigned n = 0; n < 15; n++) begin
      if (s1_q.pos.cg_pos == 4'(n + 1)) begin
        cur_is_tap = prev_is_tap(n);
      end
    end

    edge_level[IdxSkip]    = '0;
    edge_level[IdxZero]    = '0;
    edge_level[IdxLo]      = s1_q.pos.lvl[0];
    edge_level[IdxHi]      = s1_q.pos.lvl[1];
    edge_level[IdxFirstLo] = s1_q.pos.lvl[0];
    edge_level[IdxFirstHi] = s1_q.pos.lvl[1];
    edge_from_u            = NumEdges'(6'b110000);

    // Classes of the next position, one per edge
    for (int i = 0; i < NumEdges; i++) begin
      tpl_sum_t sum;
      sum = edge_from_u[i] ? '0 : s1_q.base;
      if (cur_is_tap) begin
        sum = sum_add(sum, tap_value(clip_mag(edge_level[i])));
      end
      edge_class[i] = classes(sum);
    end

    new_reach_s = (s1_q.edge_valid != '0);
    new_cost_s  = '0;
    win_level   = '0;
    win_class   = '0;
    win_kind    = EdgeNone;
    win_qerr    = s1_q.pos.qerr_zero;
    for (int i = 0; i < NumEdges; i++) begin
      if (win[i]) begin
        new_cost_s = s1_q.edge_cost[i];
        win_level  = edge_level[i];
        win_class  = edge_class[i];
      end
    end
    if (win[IdxSkip]) begin
      win_kind = EdgeSkip;
    end else if (win[IdxFirstLo] || win[IdxFirstHi]) begin
      win_kind = EdgeFirst;
    end else if (new_reach_s) begin
      win_kind = EdgeCoded;
    end
    if (win[IdxLo] || win[IdxFirstLo]) begin
      win_qerr = s1_q.pos.qerr[0];
    end else if (win[IdxHi] || win[IdxFirstHi]) begin
      win_qerr = s1_q.pos.qerr[1];
    end

    // Levels of the current CG on the chosen path
    win_mag = (win_kind == EdgeCoded) ? s1_q.src_mag : '0;
    if (win_kind == EdgeCoded || win_kind == EdgeFirst) begin
      win_mag[cur_raster] = clip_mag(win_level);
    end
  end

  // Next CG in reverse diagonal order
  logic [CgPosW-1:0] nxt_x;
  logic [CgPosW-1:0] nxt_y;

  always_comb begin
    logic [  CgPosW:0] cx;
    logic [  CgPosW:0] cy;
    logic [CgPosW+1:0] diag;
    logic [CgPosW+1:0] low;
    cx   = {1'b0, s1_q.pos.cg_x};
    cy   = {1'b0, s1_q.pos.cg_y};
    diag = {1'b0, cx} + {1'b0, cy} - 1'b1;
    low  = '0;
    if (cx != '0 && (cy + 1'b1) < cfg_q[s1_q.slot].cgs_h) begin
      nxt_x = CgPosW'(cx - 1'b1);
      nxt_y = CgPosW'(cy + 1'b1);
    end else begin
      low  = (diag > {1'b0, cfg_q[s1_q.slot].cgs_w} - 1'b1)
           ? diag - ({1'b0, cfg_q[s1_q.slot].cgs_w} - 1'b1) : '0;
      nxt_y = CgPosW'(low);
      nxt_x = CgPosW'(diag - low);
    end
  end

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  logic fin_pending_q;
  logic fin_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= 1'b0;
      cfg_q         <= '0;
      active_q      <= '0;
      drop_q        <= '0;
      bnd_q         <= '0;
      bnd_tpl_q     <= '0;
      next_x_q      <= '0;
      next_y_q      <= '0;
      reach_q       <= '0;
      cost_q        <= '0;
      reach_u_q     <= '0;
      cost_u_q      <= '0;
      class_q       <= '0;
      csbf_class_q  <= '0;
      anc_u_q       <= '0;
      reach_start_q <= '0;
      cost_start_q  <= '0;
      ctx_start_q   <= '0;
      fin_pending_q <= 1'b0;
      fin_slot_q    <= 1'b0;
    end else begin
      phase_q       <= !phase_q;
      fin_pending_q <= 1'b0;

      // Stage 2 of the slot in flight
      if (s1_valid_q && !drop_q[s1_q.slot]) begin
        active_q[s1_q.slot]        <= !s1_q.pos.blk_last;
        reach_q[s1_q.slot][0]      <= new_reach_s;
        cost_q[s1_q.slot][0]       <= new_cost_s;
        reach_u_q[s1_q.slot]       <= s1_q.uu_valid;
        cost_u_q[s1_q.slot]        <= s1_q.uu_cost;
        class_q[s1_q.slot][0]      <= win_class;
        csbf_class_q[s1_q.slot][0] <= s1_q.src_csbf;
        if (win_kind == EdgeFirst) begin
          csbf_class_q[s1_q.slot][0] <= 2'd2;
          anc_u_q[s1_q.slot][0]      <= 1'b1;
        end else if (s1_q.first) begin
          csbf_class_q[s1_q.slot][0] <= 2'd2;
          anc_u_q[s1_q.slot][0]      <= 1'b0;
        end
        if (s1_q.first) begin
          reach_start_q[s1_q.slot] <= 1'b0;
        end
        if (s1_q.pos.cg_last && !s1_q.pos.blk_last) begin
          bnd_q[s1_q.slot]      <= 1'b1;
          next_x_q[s1_q.slot]   <= nxt_x;
          next_y_q[s1_q.slot]   <= nxt_y;
          anc_u_q[s1_q.slot][0] <= 1'b0;
        end
        if (s1_q.pos.blk_last) begin
          fin_pending_q <= 1'b1;
          fin_slot_q    <= s1_q.slot;
        end
      end

      // Boundary turn, first cycle: halo and group-flag class
      if (bnd_q[s1_slot]) begin
        bnd_q[s1_slot] <= 1'b0;
        bnd_tpl_q[s1_slot] <= 1'b1;
        reach_start_q[s1_slot] <= reach_q[s1_slot][0];
        cost_start_q[s1_slot] <= cost_q[s1_slot][0];
        ctx_start_q[s1_slot]   <= row_coded_q[s1_slot][next_y_q[s1_slot]]
                                  || col_coded_q[s1_slot][next_x_q[s1_slot]];
        csbf_class_q[s1_slot][0] <= (next_x_q[s1_slot] == '0 && next_y_q[s1_slot] == '0)
            ? 2'd2 : {1'b0, row_coded_q[s1_slot][next_y_q[s1_slot]]
                           || col_coded_q[s1_slot][next_x_q[s1_slot]]};
      end

      // Boundary turn, second cycle: template of scan index 15
      if (bnd_tpl_q[s2_slot]) begin
        tpl_sum_t sum;
        bnd_tpl_q[s2_slot] <= 1'b0;
        sum = '0;
        for (int unsigned t = 0; t < TplTaps; t++) begin
          logic [5:0] src;
          src = tap_src(4'd15, t);
          if (!src[5] && src[4]) begin
            sum = sum_add(sum, tap_value(halo_q[s2_slot][src[3:0]]));
          end
        end
        class_q[s2_slot][0] <= classes(sum);
      end

      for (int s = 0; s < NumSlots; s++) begin
        if (start_i[s]) begin
          cfg_q[s]     <= cfg_i[s];
          drop_q[s]    <= 1'b0;
          active_q[s]  <= 1'b0;
          bnd_q[s]     <= 1'b0;
          bnd_tpl_q[s] <= 1'b0;
        end
        if (kill_i[s]) begin
          drop_q[s]    <= 1'b1;
          active_q[s]  <= 1'b0;
          bnd_q[s]     <= 1'b0;
          bnd_tpl_q[s] <= 1'b0;
        end
      end
    end
  end

  // Datapath state: templates, frontier and halo
  always_ff @(posedge clk_i) begin
    if (s1_valid_q && !drop_q[s1_q.slot]) begin
      cg_mag_q[s1_q.slot][0] <= win_mag;
      if (s1_q.first) begin
        col_left_q[s1_q.slot]  <= '0;
        row_top_q[s1_q.slot]   <= '0;
        row_coded_q[s1_q.slot] <= '0;
        col_coded_q[s1_q.slot] <= '0;
        halo_q[s1_q.slot]      <= '0;
      end
      if (s1_q.pos.cg_last) begin
        logic coded;
        coded = (win_kind == EdgeCoded) || (win_kind == EdgeFirst);
        cg_mag_q[s1_q.slot][0] <= '0;
        // A path that left U in this CG has an all-zero past
        if ((win_kind == EdgeFirst) || (win_kind == EdgeCoded && s1_q.src_anc_u)
            || s1_q.first) begin
          col_left_q[s1_q.slot]  <= '0;
          row_top_q[s1_q.slot]   <= '0;
          row_coded_q[s1_q.slot] <= '0;
          col_coded_q[s1_q.slot] <= '0;
        end
        for (int r = 0; r < 2; r++) begin
          for (int c = 0; c < 4; c++) begin
            col_left_q[s1_q.slot][s1_q.pos.cg_y][r*4+c] <= win_mag[4*c+r];
            row_top_q[s1_q.slot][s1_q.pos.cg_x][r*4+c]  <= win_mag[4*r+c];
          end
        end
        row_coded_q[s1_q.slot][s1_q.pos.cg_y] <= coded;
        col_coded_q[s1_q.slot][s1_q.pos.cg_x] <= coded;
      end
    end
    if (bnd_q[s1_slot]) begin
      for (int i = 0; i < FrontW; i++) begin
        halo_q[s1_slot][i]        <= col_left_q[s1_slot][next_y_q[s1_slot]][i];
        halo_q[s1_slot][FrontW+i] <= row_top_q[s1_slot][next_x_q[s1_slot]][i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Final node
  // ---------------------------------------------------------------------------
  logic fin_valid_q;
  logic fin_slot_out_q;
  logic fin_coded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q    <= 1'b0;
      fin_slot_out_q <= 1'b0;
      fin_coded_q    <= 1'b0;
    end else begin
      fin_valid_q <= fin_pending_q && !drop_q[fin_slot_q] && !kill_i[fin_slot_q];
      fin_slot_out_q <= fin_slot_q;
      fin_coded_q    <= reach_q[fin_slot_q][0]
          && (!reach_u_q[fin_slot_q] || !(cost_u_q[fin_slot_q] < cost_q[fin_slot_q][0]));
    end
  end

  assign fin_valid_o = fin_valid_q;
  assign fin_slot_o  = fin_slot_out_q;
  assign fin_coded_o = fin_coded_q;

  // ---------------------------------------------------------------------------
  // Survivor record and move rates
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                                 slot;
    logic                                                 last;
    logic                                                 sdh;
    dtq_surv_rec_t                                        rec;
    tpl_class_t                                           src_class;
    logic [NumSigClasses-1:0][1:0][RateW-1:0]             sig_entry;
    logic [NumGtxClasses-1:0][NumGtxFlags-1:0][RateW-1:0] gtx_entry;
  } post_t;

  post_t post_d;
  post_t post_q;
  logic  post_valid_q;

  always_comb begin
    post_d               = '0;
    post_d.slot          = s1_q.slot;
    post_d.last          = s1_q.pos.blk_last;
    post_d.sdh           = cfg_q[s1_q.slot].sdh;
    post_d.rec.coef      = s1_q.pos.coef;
    post_d.rec.weight    = s1_q.pos.weight;
    post_d.rec.edge_kind = win_kind;
    post_d.rec.level     = win_level;
    post_d.rec.qerr      = win_qerr;
    post_d.src_class     = (win_kind == EdgeFirst) ? '0 : s1_q.src_class;
    post_d.sig_entry     = s1_q.pos.sig_entry;
    post_d.gtx_entry     = s1_q.pos.gtx_entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid_q <= 1'b0;
    end else begin
      post_valid_q <= s1_valid_q && !drop_q[s1_q.slot] && !kill_i[s1_q.slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      post_q <= post_d;
    end
  end

  logic [RateRawW-1:0] rate_mid;
  logic [RateRawW-1:0] rate_up;
  logic [RateRawW-1:0] rate_down;
  logic                sig_on;

  always_comb begin
    logic [MagW:0] m;
    m = {1'b0, post_q.rec.level};
    sig_on = (post_q.rec.edge_kind == EdgeCoded);
    rate_mid = coef_rate(
      m,
      sig_on,
      post_q.sig_entry[post_q.src_class.sig_class],
      post_q.gtx_entry[post_q.src_class.gtx_class],
      post_q.src_class.rice
    );
    rate_up = coef_rate(
      m + 1'b1,
      sig_on,
      post_q.sig_entry[post_q.src_class.sig_class],
      post_q.gtx_entry[post_q.src_class.gtx_class],
      post_q.src_class.rice
    );
    rate_down = coef_rate(
      (m == '0) ? '0 : m - 1'b1,
      sig_on,
      post_q.sig_entry[post_q.src_class.sig_class],
      post_q.gtx_entry[post_q.src_class.gtx_class],
      post_q.src_class.rice
    );
  end

  dtq_surv_rec_t out_rec_q;
  logic          out_valid_q;
  logic          out_slot_q;
  logic          out_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_slot_q  <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= post_valid_q && !kill_i[post_q.slot];
      out_slot_q  <= post_q.slot;
      out_last_q  <= post_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_valid_q) begin
      out_rec_q <= post_q.rec;
      if (post_q.sdh && (post_q.rec.edge_kind == EdgeCoded || post_q.rec.edge_kind == EdgeFirst))
      begin
        out_rec_q.rate_up   <= rate_diff(rate_up, rate_mid);
        out_rec_q.rate_down <= (post_q.rec.level == '0) ? '0 : rate_diff(rate_down, rate_mid);
      end else begin
        out_rec_q.rate_up   <= '0;
        out_rec_q.rate_down <= '0;
      end
    end
  end

  assign surv_valid_o = out_valid_q;
  assign surv_slot_o  = out_slot_q;
  assign surv_last_o  = out_last_q;
  assign surv_rec_o   = out_rec_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(PosOnSlotPhase, pos_valid_i |-> (pos_i.slot == s1_slot))
  `DTQ_ASSERT(NoPosInBoundary, pos_valid_i |-> !bnd_q[s1_slot] && !bnd_tpl_q[s1_slot])
  `DTQ_ASSERT(FirstPosIsCgFirst,
              pos_valid_i && !active_q[s1_slot] && !drop_q[s1_slot] |-> pos_i.cg_first)
  `DTQ_ASSERT(StartWhileIdle, start_i[s1_slot] |-> !active_q[s1_slot] || drop_q[s1_slot])
  `DTQ_ASSERT(SomePathAlive, s1_valid_q && !drop_q[s1_q.slot] |-> new_reach_s || s1_q.uu_valid)
  `DTQ_ASSERT_KNOWN(SurvValidKnown, surv_valid_o)
  `DTQ_ASSERT_KNOWN(FinValidKnown, fin_valid_o)
  `DTQ_COVER(SkipTaken, s1_valid_q && win[IdxSkip])
  `DTQ_COVER(FirstTaken, s1_valid_q && (win[IdxFirstLo] || win[IdxFirstHi]))

endmodule
