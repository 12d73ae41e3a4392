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

    // Slot control, and the jobs abandoned since their dispatch to the lane
    input  logic                abandon_valid_i,
    input  logic [  JobIdW-1:0] abandon_job_i,
    input  logic [ NumJobs-1:0] dead_jobs_i,
    output logic                phase_o,
    output logic [NumSlots-1:0] busy_o,

    // Position records
    input logic         pos_valid_i,
    input dtq_pos_rec_t pos_i,

    // Survivor stages
    output logic          surv_valid_o,
    output logic          surv_slot_o,
    output logic          surv_parity_o,
    output logic          surv_last_o,
    output dtq_surv_rec_t surv_rec_o,

    // Finished loops
    output logic              fin_valid_o,
    output logic              fin_slot_o,
    output logic              fin_parity_o,
    output logic [JobIdW-1:0] fin_job_o,
    output logic              fin_coded_o,
    output logic [       1:0] fin_state_o
);

  typedef logic [CostW-1:0] cost_t;

  // Block entries, indexed by {slot, parity}
  localparam int unsigned NumEntries = 2 * NumSlots;
  localparam int unsigned EntryW = $clog2(NumEntries);

  typedef logic [EntryW-1:0] entry_t;

  function automatic entry_t entry_of(input logic slot, input logic parity);
    return {slot, parity};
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
  localparam int unsigned PhaseTs = 5;
  localparam int unsigned PhaseFront = 6;
  localparam int unsigned NumPhaseCopies = PhaseFront + NumCodedStates;

  // Stage 2 slot copies
  localparam int unsigned WrCtrl = 0;
  localparam int unsigned WrMag = 1;
  localparam int unsigned WrTs = 2;
  localparam int unsigned WrFront = 3;
  localparam int unsigned NumWrCopies = WrFront + NumCodedStates;

  // One phase register would drive thousands of selects and miss the clock,
  // so every group of arrays gets its own copy. Each phase copy toggles on its
  // own output and each stage 2 copy loads from its own phase copy, so
  // synthesis cannot merge them.
  (* keep *)logic          [NumPhaseCopies-1:0]                                    phase_q;
  (* keep *)logic          [   NumWrCopies-1:0]                                    wr_slot_q;

  // Configuration and presence of each entry, and both parities of the
  // configuration of the slot that takes stage 1 in the next cycle. The
  // region size is only read at a CG's last position, whose block is the one
  // of the slot's previous position, so it is taken a cycle early from there.
  dtq_lane_cfg_t [    NumEntries-1:0]                                    cfg_q;
  logic          [    NumEntries-1:0]                                    present_q;
  dtq_lane_cfg_t [               1:0]                                    cfg_next_q;
  logic          [      NumSlots-1:0]                                    run_parity_q;
  logic          [          CgPosW:0]                                    cgs_w_next_q;
  logic          [          CgPosW:0]                                    cgs_h_next_q;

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

  function automatic logic abandon_hit(input logic [JobIdW-1:0] job);
    return abandon_valid_i && (abandon_job_i == job);
  endfunction

  // A job abandoned in an earlier cycle or in this one
  function automatic logic job_dead(input logic [JobIdW-1:0] job);
    return dead_jobs_i[job] || abandon_hit(job);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: edge costs and template base
  // ---------------------------------------------------------------------------
  entry_t                                               s1_entry;
  dtq_lane_cfg_t                                        s1_cfg;
  logic                                                 s1_setup;
  logic                                                 s1_pos;
  logic                                                 s1_dead;
  logic                                                 s1_first;
  logic                                                 s1_dq;
  logic                                                 s1_ts;
  logic                                                 s1_take;
  logic          [NumCodedStates-1:0][NumSlotEdges-1:0] s1_slot_valid;
  cost_t         [NumCodedStates-1:0][NumSlotEdges-1:0] s1_slot_cost;
  logic                                                 s1_uu_valid;
  cost_t                                                s1_uu_cost;
  tpl_sum_t      [NumCodedStates-1:0]                   s1_base;
  logic          [               3:0]                   s1_next_pos;
  ts_class_t                                            s1_ts_class;
  logic          [               1:0]                   s1_ts_nc;
  logic                                                 s1_ts_any_coded;

  // A set-up record only writes its entry's configuration. A position of a
  // dead job goes no further, however long it took to reach the loop.
  assign s1_entry = entry_of(s1_slot, pos_i.hdr.parity);
  assign s1_cfg   = cfg_next_q[pos_i.hdr.parity];
  assign s1_setup = pos_valid_i && pos_i.hdr.setup;
  assign s1_pos   = pos_valid_i && !pos_i.hdr.setup;
  assign s1_dead  = job_dead(pos_i.hdr.job);
  assign s1_first = pos_i.hdr.blk_first;
  assign s1_dq    = s1_cfg.dq;
  assign s1_ts    = s1_cfg.ts;
  assign s1_take  = s1_pos && !s1_dead;

  dtq_trellis_edge u_edge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pos_valid_i   (s1_take),
      .pos_i         (pos_i),
      .first_i       (s1_first),
      .dq_i          (s1_dq),
      .ts_i          (s1_ts),
      .reach_i       (reach_q[phase_q[PhaseClass]]),
      .cost_i        (cost_q[phase_q[PhaseCost]]),
      .class_i       (class_q[phase_q[PhaseClass]]),
      .csbf_i        (csbf_class_q[phase_q[PhaseClass]]),
      .reach_u_i     (reach_u_q[s1_slot]),
      .cost_u_i      (cost_u_q[s1_slot]),
      .reach_start_i (reach_start_q[phase_q[PhaseStart]]),
      .cost_start_i  (cost_start_q[phase_q[PhaseStart]]),
      .ctx_start_i   (ctx_start_q[phase_q[PhaseStart]]),
      .ts_class_i    (s1_ts_class),
      .ts_nc_i       (s1_ts_nc),
      .ts_any_coded_i(s1_ts_any_coded),
      .slot_valid_o  (s1_slot_valid),
      .slot_cost_o   (s1_slot_cost),
      .uu_valid_o    (s1_uu_valid),
      .uu_cost_o     (s1_uu_cost)
  );

  // Template of the next position from this CG and the halo, per source
  always_comb begin
    s1_next_pos = pos_i.hdr.cg_pos - 4'd1;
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

  // Next CG in reverse order, set up at the CG's last position. The classes
  // of scan index 15 of the next CG do not depend on the level decided at
  // scan index 0 of this CG, so they are formed here for every source.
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
    cx   = {1'b0, pos_i.hdr.cg_x};
    cy   = {1'b0, pos_i.hdr.cg_y};
    diag = {1'b0, cx} + {1'b0, cy} - 1'b1;
    low  = '0;
    if (cx != '0 && (cy + 1'b1) < cgs_h_next_q) begin
      nxt_x = CgPosW'(cx - 1'b1);
      nxt_y = CgPosW'(cy + 1'b1);
    end else begin
      low   = (diag > {1'b0, cgs_w_next_q} - 1'b1) ? diag - ({1'b0, cgs_w_next_q} - 1'b1) : '0;
      nxt_y = CgPosW'(low);
      nxt_x = CgPosW'(diag - low);
    end

    // The finished CG is the right or the lower neighbour of the next one
    s1_adj_r = (pos_i.hdr.cg_y == nxt_y);
    s1_adj_b = (pos_i.hdr.cg_x == nxt_x);
  end

  stage1_t s1_d;
  stage1_t s1_q;
  logic    s1_valid_q;

  always_comb begin
    s1_d.slot          = s1_slot;
    s1_d.first         = s1_first;
    s1_d.dq            = s1_dq;
    s1_d.ts            = s1_ts;
    s1_d.x_neg         = dtq_x_negative(pos_i.hdr.coef, pos_i.hdr.rho);
    s1_d.pos.hdr       = pos_i.hdr;
    s1_d.pos.cfg       = s1_cfg;
    s1_d.pos.lvl_valid = pos_i.lvl_valid;
    s1_d.pos.lvl       = pos_i.lvl;
    s1_d.pos.qerr      = pos_i.qerr;
    s1_d.pos.qerr_zero = pos_i.qerr_zero;
    s1_d.pos.sig_entry = pos_i.sig_entry;
    s1_d.pos.gtx_entry = pos_i.gtx_entry;
    s1_d.slot_valid    = s1_slot_valid;
    s1_d.slot_cost     = s1_slot_cost;
    s1_d.uu_valid      = s1_uu_valid;
    s1_d.uu_cost       = s1_uu_cost;
    s1_d.base          = s1_base;
    s1_d.next_x        = nxt_x;
    s1_d.next_y        = nxt_y;
    s1_d.adj_r         = s1_adj_r;
    s1_d.adj_b         = s1_adj_b;
    s1_d.front_halo    = s1_front_halo;
    s1_d.front_ctx     = s1_front_ctx;
    s1_d.class15       = s1_class15;
    s1_d.ctx15         = s1_ctx15;
    s1_d.skip_class15  = s1_skip_class15;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s1_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_pos) begin
      s1_q      <= s1_d;
      wr_slot_q <= phase_q[NumWrCopies-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: compare, select and template update
  // ---------------------------------------------------------------------------
  // Source state registers of the slot are read here directly, because the
  // slot's next stage 1 comes only after this stage has written them.
  // A position of the job abandoned in this cycle still updates its slot's
  // state, which the next block's first position overrides, but gives no
  // survivor stage and no final node.
  logic                                               s2_take;
  logic                                               s2_keep;
  logic           [NumCodedStates-1:0]                new_reach;
  cost_t          [NumCodedStates-1:0]                new_cost;
  dtq_edge_e                                          win_kind;
  logic           [               1:0]                win_cand;
  logic           [          MagW-1:0]                win_level;
  tpl_class_t     [NumCodedStates-1:0]                win_class;
  mag_t           [NumCodedStates-1:0][TileCoefs-1:0] win_mag;
  logic           [NumCodedStates-1:0][          1:0] win_anc;
  logic           [NumCodedStates-1:0]                win_anc_u;
  logic           [NumCodedStates-1:0][          1:0] win_csbf;
  logic           [         QErrW-1:0]                win_qerr;
  dtq_dq_choice_t [NumCodedStates-1:0]                dq_choice;
  logic           [               1:0][     MagW-1:0] dq_base;
  logic           [NumCodedStates-1:0]                end_coded;
  logic           [NumCodedStates-1:0]                end_clear;
  logic           [NumCodedStates-1:0][          1:0] end_anc;
  tpl_class_t     [NumCodedStates-1:0]                end_class;
  logic           [NumCodedStates-1:0]                end_ctx;

  assign s2_take = s1_valid_q;
  assign s2_keep = s1_valid_q && !abandon_hit(s1_q.pos.hdr.job);

  dtq_trellis_acs u_acs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (s1_valid_q),
      .s1_i       (s1_q),
      .mag_i      (cg_mag_q[wr_slot_q[WrMag]]),
      .anc_i      (anc_q[wr_slot_q[WrMag]]),
      .anc_u_i    (anc_u_q[wr_slot_q[WrMag]]),
      .csbf_i     (csbf_class_q[wr_slot_q[WrMag]]),
      .reach_o    (new_reach),
      .cost_o     (new_cost),
      .class_o    (win_class),
      .kind0_o    (win_kind),
      .cand0_o    (win_cand),
      .level0_o   (win_level),
      .qerr0_o    (win_qerr),
      .mag_o      (win_mag),
      .anc_o      (win_anc),
      .anc_u_o    (win_anc_u),
      .csbf_o     (win_csbf),
      .dq_choice_o(dq_choice),
      .dq_base_o  (dq_base),
      .end_coded_o(end_coded),
      .end_clear_o(end_clear),
      .end_anc_o  (end_anc),
      .end_class_o(end_class),
      .end_ctx_o  (end_ctx)
  );

  // Entries started by a set-up and present entries hit by an abandon
  logic [NumEntries-1:0] setup_start;
  logic [NumEntries-1:0] drop_set;

  // Transform-skip template of the single coded state
  dtq_trellis_ts u_ts (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_set_i   (drop_set),
      .rd_slot_i    (phase_q[PhaseTs]),
      .rd_take_i    (s1_take),
      .rd_first_i   (s1_first),
      .rd_cg_x_i    (pos_i.hdr.cg_x),
      .rd_cg_y_i    (pos_i.hdr.cg_y),
      .rd_cgs_w_i   (cgs_w_next_q),
      .rd_cgs_h_i   (cgs_h_next_q),
      .class_o      (s1_ts_class),
      .nc_o         (s1_ts_nc),
      .any_coded_o  (s1_ts_any_coded),
      .wr_valid_i   (s2_take && s1_q.ts),
      .wr_slot_i    (wr_slot_q[WrTs]),
      .wr_parity_i  (s1_q.pos.hdr.parity),
      .wr_blk_last_i(s1_q.pos.hdr.blk_last),
      .wr_cg_pos_i  (s1_q.pos.hdr.cg_pos),
      .wr_cg_x_i    (s1_q.pos.hdr.cg_x),
      .wr_cg_y_i    (s1_q.pos.hdr.cg_y),
      .wr_cg_last_i (s1_q.pos.hdr.cg_last),
      .wr_neg_i     (s1_q.x_neg),
      .wr_lvl_i     (s1_q.pos.lvl[0]),
      .wr_kind_i    (win_kind),
      .wr_cand_i    (win_cand),
      .wr_level_i   (win_level)
  );

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // Step 0 of a live set-up starts the entry's block. A set-up of a dead job
  // leaves the entry absent, so the records behind it are dropped by job.
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      setup_start[e] = s1_setup && (s1_entry == entry_t'(e));
      drop_set[e]    = present_q[e] && abandon_hit(cfg_q[e].job);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      present_q    <= '0;
      cfg_next_q   <= '0;
      run_parity_q <= '0;
      cgs_w_next_q <= '0;
      cgs_h_next_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        cfg_next_q[p] <= cfg_q[entry_of(!s1_slot, 1'(p))];
      end
      cgs_w_next_q <= cfg_q[entry_of(!s1_slot, run_parity_q[!s1_slot])].cgs_w;
      cgs_h_next_q <= cfg_q[entry_of(!s1_slot, run_parity_q[!s1_slot])].cgs_h;
      if (s1_pos) begin
        run_parity_q[s1_slot] <= pos_i.hdr.parity;
      end
      if (s1_setup) begin
        cfg_q[s1_entry] <= pos_i.cfg;
      end
      if (s2_take && s1_q.pos.hdr.blk_last) begin
        present_q[entry_of(wr_slot_q[WrCtrl], s1_q.pos.hdr.parity)] <= 1'b0;
      end
      for (int e = 0; e < NumEntries; e++) begin
        if (setup_start[e]) begin
          present_q[e] <= !s1_dead;
        end
        if (drop_set[e]) begin
          present_q[e] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  logic              fin_pending_q;
  logic              fin_slot_q;
  logic              fin_parity_q;
  logic [JobIdW-1:0] fin_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= '0;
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
      fin_parity_q  <= 1'b0;
      fin_job_q     <= '0;
    end else begin
      phase_q       <= ~phase_q;
      fin_pending_q <= 1'b0;

      // Stage 2 of the slot in flight
      if (s2_take) begin
        reach_q[s1_q.slot]      <= new_reach;
        cost_q[s1_q.slot]       <= new_cost;
        reach_u_q[s1_q.slot]    <= s1_q.uu_valid;
        cost_u_q[s1_q.slot]     <= s1_q.uu_cost;
        class_q[s1_q.slot]      <= win_class;
        csbf_class_q[s1_q.slot] <= win_csbf;
        anc_q[s1_q.slot]        <= win_anc;
        anc_u_q[s1_q.slot]      <= win_anc_u;

        // A transform-skip job starts its first CG from state 0 at cost zero
        if (s1_q.first) begin
          reach_start_q[s1_q.slot] <= {{(NumCodedStates - 1) {1'b0}}, s1_q.ts};
          cost_start_q[s1_q.slot]  <= '0;
        end

        // Last position of a CG: node costs at the start of the next CG
        if (s1_q.pos.hdr.cg_last) begin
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
      end

      // The final node is taken from the node registers in the next cycle,
      // before the slot's next stage 2 writes them
      if (s2_keep && s1_q.pos.hdr.blk_last) begin
        fin_pending_q <= 1'b1;
        fin_slot_q    <= wr_slot_q[WrCtrl];
        fin_parity_q  <= s1_q.pos.hdr.parity;
        fin_job_q     <= s1_q.pos.hdr.job;
      end
    end
  end

  // Datapath state: templates of the current CG
  always_ff @(posedge clk_i) begin
    if (s2_take) begin
      cg_mag_q[wr_slot_q[WrMag]] <= win_mag;
      if (s1_q.pos.hdr.cg_last) begin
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
      .clear_all_i    (s2_take && s1_q.first),
      .cg_end_i       (s2_take && s1_q.pos.hdr.cg_last),
      .wr_slot_i      (wr_slot_q[WrFront+:NumCodedStates]),
      .cg_x_i         (s1_q.pos.hdr.cg_x),
      .cg_y_i         (s1_q.pos.hdr.cg_y),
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
  logic                       fin_parity_out_q;
  logic  [        JobIdW-1:0] fin_job_out_q;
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
      fin_valid_q      <= 1'b0;
      fin_slot_out_q   <= 1'b0;
      fin_parity_out_q <= 1'b0;
      fin_job_out_q    <= '0;
      fin_coded_q      <= 1'b0;
      fin_state_q      <= '0;
    end else begin
      fin_valid_q      <= fin_pending_q && !abandon_hit(fin_job_q);
      fin_slot_out_q   <= fin_slot_q;
      fin_parity_out_q <= fin_parity_q;
      fin_job_out_q    <= fin_job_q;
      fin_coded_q      <= fin_any && (!reach_u_q[fin_slot_q] || !(cost_u_q[fin_slot_q] < fin_cost));
      fin_state_q      <= fin_state;
    end
  end

  assign fin_valid_o  = fin_valid_q;
  assign fin_slot_o   = fin_slot_out_q;
  assign fin_parity_o = fin_parity_out_q;
  assign fin_job_o    = fin_job_out_q;
  assign fin_coded_o  = fin_coded_q;
  assign fin_state_o  = fin_state_q;

  // ---------------------------------------------------------------------------
  // Survivor record and move rates
  // ---------------------------------------------------------------------------
  surv_stage_t post_d;

  always_comb begin
    dtq_surv_dq_t dq_rec;
    post_d               = '0;
    post_d.slot          = s1_q.slot;
    post_d.last          = s1_q.pos.hdr.blk_last;
    post_d.sdh           = s1_q.pos.cfg.sdh;
    post_d.dq            = s1_q.dq;
    post_d.rec.coef      = s1_q.pos.hdr.coef;
    post_d.rec.rho       = s1_q.pos.hdr.rho;
    post_d.rec.weight    = s1_q.pos.hdr.weight;
    post_d.rec.edge_kind = win_kind;
    post_d.rec.level     = win_level;
    post_d.rec.qerr      = win_qerr;
    post_d.src_class     = (win_kind == EdgeFirst) ? '0 : class_q[s1_q.slot][0];
    post_d.sig_entry     = s1_q.pos.sig_entry;
    post_d.gtx_entry     = s1_q.pos.gtx_entry;

    // DQ stage: choices of all four states over the candidate bases
    dq_rec               = '0;
    dq_rec.coef          = s1_q.pos.hdr.coef;
    dq_rec.rho           = s1_q.pos.hdr.rho;
    dq_rec.weight        = s1_q.pos.hdr.weight;
    dq_rec.base          = dq_base;
    dq_rec.choice        = dq_choice;
    if (s1_q.dq) begin
      post_d.rec = dtq_surv_rec_t'(dq_rec);
    end
  end

  logic [NumSlots-1:0] rec_busy;

  dtq_trellis_rec u_rec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abandon_valid_i(abandon_valid_i),
      .abandon_job_i  (abandon_job_i),
      .stage_valid_i  (s2_keep),
      .stage_parity_i (s1_q.pos.hdr.parity),
      .stage_job_i    (s1_q.pos.hdr.job),
      .stage_i        (post_d),
      .busy_o         (rec_busy),
      .surv_valid_o   (surv_valid_o),
      .surv_slot_o    (surv_slot_o),
      .surv_parity_o  (surv_parity_o),
      .surv_last_o    (surv_last_o),
      .surv_rec_o     (surv_rec_o)
  );

  // Records of the slot in the loop's stages
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      busy_o[s] = rec_busy[s] || (s1_valid_q && (s1_q.slot == 1'(s)))
          || (fin_pending_q && (fin_slot_q == 1'(s))) || (fin_valid_q && (fin_slot_out_q == 1'(s)));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic present_dead;

  always_comb begin
    present_dead = 1'b0;
    for (int e = 0; e < NumEntries; e++) begin
      if (present_q[e] && dead_jobs_i[cfg_q[e].job]) begin
        present_dead = 1'b1;
      end
    end
  end

  `DTQ_ASSERT(PhaseCopiesAgree, phase_q == {NumPhaseCopies{phase_q[PhaseCtrl]}})
  `DTQ_ASSERT(WrSlotCopiesAgree, !s1_valid_q || wr_slot_q == {NumWrCopies{s1_q.slot}})
  `DTQ_ASSERT(PosOnSlotPhase, pos_valid_i |-> (pos_i.hdr.slot == s1_slot))
  `DTQ_ASSERT(FirstPosIsCgFirst, s1_pos && pos_i.hdr.blk_first |-> pos_i.hdr.cg_first)
  `DTQ_ASSERT(CgLastOfRunningBlock,
              s1_pos && pos_i.hdr.cg_last |-> pos_i.hdr.parity == run_parity_q[s1_slot])
  `DTQ_ASSERT(SetupJobMatches, s1_setup |-> pos_i.cfg.job == pos_i.hdr.job)
  `DTQ_ASSERT(PosOfPresentEntry, s1_take |-> present_q[s1_entry])
  `DTQ_ASSERT(PosJobOfEntry, s1_take |-> pos_i.hdr.job == cfg_q[s1_entry].job)
  `DTQ_ASSERT(SetupAfterFinalNode, setup_start[s1_entry] |-> !present_q[s1_entry])
  `DTQ_ASSERT(PresentJobsLive, !present_dead)
  `DTQ_ASSERT(SomePathAlive, s2_take |-> (new_reach != '0) || s1_q.uu_valid)
  `DTQ_ASSERT(ScalarOneState, s1_valid_q && !s1_q.dq |-> new_reach[NumCodedStates-1:1] == '0)
  `DTQ_ASSERT(TsNoUncodedState, s1_valid_q && s1_q.ts |-> !s1_q.uu_valid && (win_kind != EdgeFirst))
  `DTQ_ASSERT(TsStateReachable, s2_take && s1_q.ts |-> new_reach[0])
  `DTQ_ASSERT_KNOWN(FinValidKnown, fin_valid_o)
  `DTQ_COVER(SkipTaken, s1_valid_q && (win_kind == EdgeSkip))
  `DTQ_COVER(FirstTaken, s1_valid_q && (win_kind == EdgeFirst))
  `DTQ_COVER(DqSkipTaken, s1_valid_q && s1_q.dq && (dq_choice[3].kind == EdgeSkip))
  `DTQ_COVER(TsSkipTaken, s1_valid_q && s1_q.ts && (win_kind == EdgeSkip))

endmodule
