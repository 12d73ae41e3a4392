// =============================================================================
// dtq_trellis_edge.sv : loop stage 1, edge costs
// =============================================================================

`include "dtq_assert.svh"

module dtq_trellis_edge
  import dtq_pkg::*;
  import dtq_tpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Position record and slot mode; the rate entries for the survivor record
    // pass this stage unread
    input logic         pos_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input dtq_pos_rec_t pos_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         first_i,
    input logic         dq_i,
    input logic         ts_i,

    // Source nodes of the slot
    input logic       [NumCodedStates-1:0]            reach_i,
    input logic       [NumCodedStates-1:0][CostW-1:0] cost_i,
    input tpl_class_t [NumCodedStates-1:0]            class_i,
    input logic       [NumCodedStates-1:0][      1:0] csbf_i,
    input logic                                       reach_u_i,
    input logic       [         CostW-1:0]            cost_u_i,

    // Coded states at the CG start
    input logic [NumCodedStates-1:0]            reach_start_i,
    input logic [NumCodedStates-1:0][CostW-1:0] cost_start_i,
    input logic [NumCodedStates-1:0]            ctx_start_i,

    // Transform-skip template of the position
    input ts_class_t       ts_class_i,
    input logic      [1:0] ts_nc_i,
    input logic            ts_any_coded_i,

    // Edges into each destination in rank order
    output logic [NumCodedStates-1:0][NumSlotEdges-1:0]            slot_valid_o,
    output logic [NumCodedStates-1:0][NumSlotEdges-1:0][CostW-1:0] slot_cost_o,
    output logic                                                   uu_valid_o,
    output logic [         CostW-1:0]                              uu_cost_o
);

  localparam int unsigned CostSumW = CostW + 2;

  typedef logic [CostW-1:0] cost_t;

  function automatic cost_t add3(input cost_t a, input cost_t b, input cost_t c);
    logic [CostSumW-1:0] sum;
    sum = CostSumW'(a) + CostSumW'(b) + CostSumW'(c);
    return (sum[CostSumW-1:CostW] != '0) ? '1 : sum[CostW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Transform-skip selects
  // ---------------------------------------------------------------------------
  // The flag of the region's last CG is inferred on a path with no coded CG
  // before it, so that position charges no flag and has no skip edge.
  logic            ts_inferred;
  logic      [1:0] ts_flag;
  ts_remap_e [1:0] ts_remap;

  always_comb begin
    ts_inferred = pos_i.hdr.blk_last && !ts_any_coded_i;
    ts_flag     = ts_inferred ? TsFlagNone : ts_nc_i;
    for (int c = 0; c < 2; c++) begin
      if (pos_i.lvl[0][c] == ts_class_i.pred) begin
        ts_remap[c] = RemapEqual;
      end else if (pos_i.lvl[0][c] < ts_class_i.pred) begin
        ts_remap[c] = RemapBelow;
      end else begin
        ts_remap[c] = RemapAbove;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Edge costs
  // ---------------------------------------------------------------------------
  logic  [NumEdgeSrc-1:0] edge_valid;
  cost_t [NumEdgeSrc-1:0] edge_cost;
  logic                   reach_u;
  cost_t                  cost_u;

  always_comb begin
    reach_u    = (reach_u_i || first_i) && !ts_i;
    cost_u     = first_i ? '0 : cost_u_i;
    edge_valid = '0;
    edge_cost  = '0;

    // Coded edges, zero and the two candidates of the source's quantizer. A
    // transform-skip job starts with state 0 reachable at cost zero. The
    // block's mode arrives late, so it picks between finished operands, and
    // the quantizer and state set of each state are fixed because a scalar
    // job uses state 0 only.
    for (int s = 0; s < NumCodedStates; s++) begin
      logic                      reach;
      cost_t                     cost;
      logic                      q;
      logic       [         1:0] ss;
      tpl_class_t                cls;
      logic       [RateSumW-1:0] sig_zero;
      logic       [RateSumW-1:0] sig_level;
      logic       [   CostW-1:0] level;
      reach     = first_i ? (ts_i && s == 0) : reach_i[s];
      cost      = first_i ? '0 : cost_i[s];
      q         = (s >= 2);
      ss        = (s == 0) ? 2'd0 : 2'(s - 1);
      cls       = class_i[s];
      sig_zero  = pos_i.cost_sig[ss][csbf_i[s]][cls.sig_class][0];
      sig_level = pos_i.cost_sig[ss][csbf_i[s]][cls.sig_class][1];
      if (ts_i && s == 0) begin
        sig_zero  = pos_i.cost_sig[0][ts_class_i.nl][ts_flag][0];
        sig_level = pos_i.cost_sig[0][ts_class_i.sc][ts_flag][1];
      end
      edge_valid[3*s] = reach && pos_i.hdr.zero_ok;
      edge_cost[3*s]  = add3(cost, pos_i.dist_zero, CostW'(sig_zero));
      for (int c = 0; c < 2; c++) begin
        level = pos_i.cost_lvl[q][c][cls.rice][cls.gtx_class];
        if (ts_i && s == 0) begin
          level = pos_i.cost_lvl[0][c][ts_remap[c]][ts_class_i.nl];
        end
        edge_valid[3*s+1+c] = reach && pos_i.lvl_valid[q][c];
        edge_cost[3*s+1+c]  = add3(cost, level, CostW'(sig_level));
      end
    end

    // Skip edges from the coded states at the CG start
    for (int t = 0; t < NumCodedStates; t++) begin
      edge_valid[EdgeSkip0+t] = pos_i.hdr.cg_last && pos_i.skip_ok && reach_start_i[t]
          && !first_i && (ts_i ? !ts_inferred : !pos_i.hdr.dc_cg);
      edge_cost[EdgeSkip0+t] = add3(
        cost_start_i[t],
        (ts_i && t == 0) ? pos_i.cost_skip[ts_nc_i] : pos_i.cost_skip[{1'b0, ctx_start_i[t]}],
        '0
      );
    end

    // Edges that leave U at the last position
    for (int c = 0; c < 2; c++) begin
      edge_valid[EdgeFirst0+c] = reach_u && pos_i.lvl_valid[0][c];
      edge_cost[EdgeFirst0+c]  = add3(cost_u, pos_i.cost_first[c], '0);
    end

    uu_valid_o = reach_u && pos_i.hdr.zero_ok;
    uu_cost_o  = add3(cost_u, pos_i.dist_zero, '0);

    for (int unsigned t = 0; t < NumCodedStates; t++) begin
      for (int unsigned i = 0; i < NumSlotEdges; i++) begin
        slot_valid_o[t][i] = edge_valid[slot_edge(dq_i, 2'(t), 3'(i))];
        slot_cost_o[t][i]  = edge_cost[slot_edge(dq_i, 2'(t), 3'(i))];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(TsScalarOnly, pos_valid_i && ts_i |-> !dq_i)
  `DTQ_ASSERT(
      TsClassesInRange,
      pos_valid_i && ts_i |-> (ts_class_i.nl <= 2'd2) && (ts_class_i.sc <= 2'd2) && (ts_nc_i <= 2'd2))

endmodule
