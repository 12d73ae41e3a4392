// =============================================================================
// dtq_trellis_tb.sv : unit testbench of the loop and traceback
// =============================================================================

`timescale 1ns / 1ps

module dtq_trellis_tb;
  import dtq_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int NumBlocks = 400;
  localparam int Timeout = 400000;
  localparam int MaxPos = 1024;
  localparam int StallLimit = 20000;

  // ===========================================================================
  // Design under test: rate estimator, loop, survivor memory, traceback
  // ===========================================================================
  logic                                                                     clk;
  logic                                                                     rst_n;

  logic                                                                     rate_wr_valid;
  dtq_rate_wr_t                                                             rate_wr;
  logic                                                                     cand_valid;
  dtq_cand_rec_t                                                            cand;
  logic                                                                     pos_valid;
  dtq_pos_rec_t                                                             pos;
  logic                                                                     phase;
  logic              [   NumSlots-1:0]                                      busy;
  logic                                                                     surv_valid;
  logic                                                                     surv_slot;
  logic                                                                     surv_parity;
  logic                                                                     surv_last;
  dtq_surv_rec_t                                                            surv_rec;
  logic                                                                     fin_valid;
  logic                                                                     fin_slot;
  logic                                                                     fin_parity;
  logic              [     JobIdW-1:0]                                      fin_job;
  logic                                                                     fin_coded;
  logic              [            1:0]                                      fin_state;
  logic              [   NumSlots-1:0][1:0]                                 alloc_req;
  logic              [   NumSlots-1:0][1:0][  BlkPagesW-1:0]                alloc_count;
  logic              [   NumSlots-1:0][1:0]                                 alloc_gnt;
  logic              [   NumSlots-1:0][1:0][MaxJobPages-1:0][SurvPageW-1:0] entry_pages;
  logic              [   NumSlots-1:0][1:0]                                 entry_release;
  logic              [   NumSlots-1:0][1:0]                                 entry_abandon;
  logic                                                                     rd_valid;
  logic              [  SurvPageW-1:0]                                      rd_page;
  logic              [   SurvRowW-2:0]                                      rd_pair;
  dtq_surv_rec_t     [TbBeatItems-1:0]                                      rd_data;
  logic                                                                     free_valid;
  logic              [  SurvPages-1:0]                                      free_mask;
  logic                                                                     idle;
  logic              [  SurvPages-1:0]                                      free_pages;
  logic                                                                     job_valid;
  logic                                                                     job_ready;
  dtq_tb_job_t                                                              tb_job;
  dtq_blk_hdr_t                                                             tb_hdr;
  logic                                                                     abandon_valid;
  logic              [     JobIdW-1:0]                                      abandon_job;
  logic              [    NumJobs-1:0]                                      dead_jobs;
  logic              [    NumJobs-1:0]                                      dispatched;
  logic                                                                     beat_valid;
  logic                                                                     beat_ready;
  dtq_decided_beat_t                                                        beat;
  dtq_blk_hdr_t                                                             beat_hdr;
  logic              [    NumJobs-1:0]                                      jobs_held;

  dtq_rate_est u_rate (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rate_wr_valid_i(rate_wr_valid),
      .rate_wr_i      (rate_wr),
      .cand_valid_i   (cand_valid),
      .cand_i         (cand),
      .pos_valid_o    (pos_valid),
      .pos_o          (pos)
  );

  dtq_trellis u_trellis (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .abandon_valid_i(abandon_valid),
      .abandon_job_i  (abandon_job),
      .dead_jobs_i    (dead_jobs),
      .phase_o        (phase),
      .busy_o         (busy),
      .pos_valid_i    (pos_valid),
      .pos_i          (pos),
      .surv_valid_o   (surv_valid),
      .surv_slot_o    (surv_slot),
      .surv_parity_o  (surv_parity),
      .surv_last_o    (surv_last),
      .surv_rec_o     (surv_rec),
      .fin_valid_o    (fin_valid),
      .fin_slot_o     (fin_slot),
      .fin_parity_o   (fin_parity),
      .fin_job_o      (fin_job),
      .fin_coded_o    (fin_coded),
      .fin_state_o    (fin_state)
  );

  dtq_survivor_mem u_surv (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .alloc_req_i    (alloc_req),
      .alloc_count_i  (alloc_count),
      .alloc_gnt_o    (alloc_gnt),
      .entry_pages_o  (entry_pages),
      .wr_valid_i     (surv_valid),
      .wr_slot_i      (surv_slot),
      .wr_parity_i    (surv_parity),
      .wr_last_i      (surv_last),
      .wr_rec_i       (surv_rec),
      .entry_release_i(entry_release),
      .entry_abandon_i(entry_abandon),
      .rd_valid_i     (rd_valid),
      .rd_page_i      (rd_page),
      .rd_pair_i      (rd_pair),
      .rd_data_o      (rd_data),
      .free_valid_i   (free_valid),
      .free_mask_i    (free_mask),
      .idle_i         (idle),
      .free_pages_o   (free_pages)
  );

  dtq_traceback u_tb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (tb_job),
      .hdr_i          (tb_hdr),
      .rd_valid_o     (rd_valid),
      .rd_page_o      (rd_page),
      .rd_pair_o      (rd_pair),
      .rd_data_i      (rd_data),
      .free_valid_o   (free_valid),
      .free_mask_o    (free_mask),
      .abandon_valid_i(abandon_valid),
      .abandon_job_i  (abandon_job),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_o         (beat),
      .hdr_o          (beat_hdr),
      .jobs_held_o    (jobs_held)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  // Jobs abandoned since their dispatch, kept as the lane keeps them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_jobs <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        if (abandon_valid && abandon_job == JobIdW'(j)) dead_jobs[j] <= 1'b1;
        else if (dispatched[j]) dead_jobs[j] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int passed = 0;
  int dbg_count = 0;
  int serial_next = 0;
  int dbg_job = -1;
  int dbg_serial = -1;
  int hw_serial = -1;

  // Edge statistics by destination state and rank slot, printed at the end
  int win_count       [2] [4][6];
  int tie_count       [2];

  always @(posedge clk) begin
    if (rst_n && u_trellis.s1_valid_q) begin
      int m;
      m = int'(u_trellis.s1_q.dq);
      for (int t = 0; t < 4; t++) begin
        for (int i = 0; i < 6; i++) begin
          if (u_trellis.u_acs.win[t][i]) win_count[m][t][i]++;
          // Another edge at the winner's cost: a tie that the rank decides
          for (int j = 0; j < 6; j++) begin
            if (u_trellis.u_acs.win[t][i] && j != i && u_trellis.s1_q.slot_valid[t][j]
                && u_trellis.s1_q.slot_cost[t][i] == u_trellis.s1_q.slot_cost[t][j])
              tie_count[m]++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (u_trellis.s1_valid_q && u_trellis.s1_q.pos.hdr.job == JobIdW'(dbg_job) && dbg_job >= 0) begin
      $display("HW  pos %0d valid %b win %b", {
               u_trellis.s1_q.pos.hdr.cg_x, u_trellis.s1_q.pos.hdr.cg_y,
               u_trellis.s1_q.pos.hdr.cg_pos}, u_trellis.s1_q.slot_valid, u_trellis.u_acs.win);
    end
  end
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) begin
        $display("FAIL %s", what);
      end
    end
  endtask

  `include "dtq_trellis_ref.svh"

  // Random block
  task automatic make_block(input int job, input int mode, output blk_c b);
    int sizes [4] = '{1, 2, 4, 8};
    int d;
    int idx;
    bit joint;
    b        = new();
    b.job    = job;
    b.serial = serial_next++;
    b.cgs_w  = sizes[$urandom_range(0, 3)];
    b.cgs_h  = sizes[$urandom_range(0, 3)];
    b.ts     = ($urandom_range(0, 3) == 0);
    // Joint-like blocks carry remainders, and a quarter of their positions hold c' = 0 with
    // rho != 0, so that a nonzero level there takes the sign of rho
    joint    = ($urandom_range(0, 2) == 0);
    // A row of CGs is the only region where the finished CG is left of the next
    if (b.ts && $urandom_range(0, 2) == 0) b.cgs_h = 1;
    b.log2w      = (b.cgs_w == 8 && !b.ts) ? $urandom_range(5, 6) : $clog2(b.cgs_w) + 2;
    b.log2h      = (b.cgs_h == 8 && !b.ts) ? $urandom_range(5, 6) : $clog2(b.cgs_h) + 2;
    b.num_cg     = b.cgs_w * b.cgs_h;
    // Transform skip runs over the whole region
    b.last_cg    = b.ts ? b.num_cg - 1 : $urandom_range(0, b.num_cg - 1);
    b.rshift     = (mode == 1) ? 0 : $urandom_range(0, 24) - 8;
    b.chroma     = $urandom_range(0, 1);
    // Tie-prone blocks: bank 1 entries and distortions are multiples of one bit
    b.bank       = (mode == 1) ? 1'b1 : 1'($urandom_range(0, 1));
    b.dq         = !b.ts && ($urandom_range(0, 2) == 0);
    b.dz         = !b.dq && ($urandom_range(0, 5) == 0);
    b.sdh        = !b.ts && !b.dq && !b.dz && $urandom_range(0, 1);
    b.empty      = ($urandom_range(0, 15) == 0);
    // A few blocks are abandoned on purpose, in their slot or after the push
    b.plan       = ($urandom_range(0, 5) == 0) ? $urandom_range(1, 2) : 0;
    b.plan_delay = $urandom_range(0, 400);
    // Abandons in the entry may wait for a state: set-up, final node or push
    b.plan_state = (b.plan == 1) ? $urandom_range(0, 3) : 0;
    if (b.plan_state != 0) b.plan_delay = (b.plan_state == 3) ? 0 : $urandom_range(0, 6);
    // CG scan order
    idx = 0;
    for (d = 0; d <= b.cgs_w + b.cgs_h - 2; d++) begin
      for (int cy = b.cgs_h - 1; cy >= 0; cy--) begin
        int cx;
        cx = d - cy;
        if (cx >= 0 && cx < b.cgs_w) begin
          b.cg_x[idx] = cx;
          b.cg_y[idx] = cy;
          idx++;
        end
      end
    end
    for (int i = 0; i < 16 * b.num_cg; i++) begin
      int     l;
      int     r;
      longint sc;
      r = $urandom_range(0, 99);
      l = (r < 45) ? 0 : (r < 75) ?
          $urandom_range(1, 2) : (r < 95) ? $urandom_range(3, 9) : $urandom_range(10, 300);
      if (mode == 1) l = $urandom_range(0, 2);
      sc = (mode == 1) ? 256 : longint'($urandom_range(16, 4096));
      b.coef[i] = (l == 0 && $urandom_range(0, 1)) ?
          0 : ($urandom_range(0, 1) ? -1 : 1) * (10 * l + $urandom_range(1, 9));
      b.rho[i] = 0;
      if (joint) begin
        b.rho[i] = int'($urandom_range(0, 4)) - 2;
        if ($urandom_range(0, 3) == 0) begin
          b.coef[i] = 0;
          b.rho[i]  = int'($urandom_range(1, 2)) * ($urandom_range(0, 1) ? -1 : 1);
        end
      end
      b.weight[i] = $urandom_range(1, 255);
      b.cv[i]     = '{0, 0};
      b.cl[i]     = '{0, 0};
      b.cd[i]     = '{0, 0};
      b.cq[i]     = '{0, 0};
      b.cv1[i]    = '{0, 0};
      b.cl1[i]    = '{0, 0};
      b.cd1[i]    = '{0, 0};
      b.qzero[i]  = $urandom_range(0, 65535) - 32768;
      if (b.dq) begin
        // Two adjacent indices per quantizer, the lower one absent when 0
        b.zero_ok[i] = 1'b1;
        for (int q = 0; q < 2; q++) begin
          int ka;
          ka = (l == 0) ?
              $urandom_range(0, 1) : (q == 0) ? l / 2 + $urandom_range(0, 1) : (l + 1) / 2;
          for (int k = ka; k <= ka + 1; k++) begin
            longint d;
            d = (mode == 1) ? sc * $urandom_range(0, 3) : sc * $urandom_range(0, 48);
            if (k >= 1) begin
              if (q == 0) begin
                b.cv[i][k&1] = 1'b1;
                b.cl[i][k&1] = k;
                b.cd[i][k&1] = d;
                b.cq[i][k&1] = $urandom_range(0, 65535) - 32768;
              end else begin
                b.cv1[i][k&1] = 1'b1;
                b.cl1[i][k&1] = k;
                b.cd1[i][k&1] = d;
              end
            end
          end
        end
        b.dzero[i] = (mode == 1) ? sc * $urandom_range(0, 4) * l :
            sc * (16 * l * l + $urandom_range(0, 16));
      end else if (b.dz) begin
        b.zero_ok[i] = (l == 0);
        if (l != 0) begin
          b.cv[i][l&1] = 1'b1;
          b.cl[i][l&1] = l;
          b.cd[i][l&1] = sc * $urandom_range(0, 64);
          b.cq[i][l&1] = $urandom_range(0, 65535) - 32768;
        end
        b.dzero[i] = sc * (64 * l * l + $urandom_range(0, 64));
      end else begin
        b.zero_ok[i] = 1'b1;
        if (l >= 1) begin
          b.cv[i][l&1] = 1'b1;
          b.cl[i][l&1] = l;
          b.cd[i][l&1] = (mode == 1) ? sc * $urandom_range(0, 2) : sc * $urandom_range(0, 16);
          b.cq[i][l&1] = $urandom_range(0, 65535) - 32768;
        end
        if (l >= 2) begin
          b.cv[i][(l-1)&1] = 1'b1;
          b.cl[i][(l-1)&1] = l - 1;
          b.cd[i][(l-1)&1] = (mode == 1) ? sc * $urandom_range(1, 3) : sc * $urandom_range(16, 48);
          b.cq[i][(l-1)&1] = $urandom_range(0, 65535) - 32768;
        end
        b.dzero[i] = (mode == 1) ? sc * $urandom_range(0, 4) * l :
            sc * (16 * l * l + $urandom_range(0, 16));
      end
    end
    if (b.empty) begin
      for (int c = 0; c < b.num_cg; c++) b.exp_coded[c] = 1'b0;
      for (int i = 0; i < 16 * b.num_cg; i++) begin
        b.exp_level[i] = 0;
        b.exp_qerr[i]  = 0;
        b.exp_up[i]    = 0;
        b.exp_down[i]  = 0;
        b.exp_state[i] = 0;
      end
    end else if (b.ts) begin
      run_model_ts(b);
    end else if (b.dq) begin
      run_model_dq(b);
    end else begin
      run_model(b);
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  blk_c   blocks      [$];
  blk_c   done_q      [$];
  int     next_blk;
  int     beat_idx;
  int     blocks_done;
  longint cycle;

  // Block entries of each slot, by parity
  localparam int EntFree = 0;
  localparam int EntAlloc = 1;
  localparam int EntReady = 2;
  localparam int EntFin = 3;
  localparam int EntPush = 4;
  localparam int EntDrain = 5;
  localparam int DrainCycles = 12;

  blk_c   ent_blk                   [2] [2];
  int     ent_state                 [2] [2];
  int     ent_step                  [2] [2];
  int     ent_pos                   [2] [2];
  bit     ent_pages                 [2] [2];
  bit     ent_coded                 [2] [2];
  int     ent_final                 [2] [2];
  int     ent_drain                 [2] [2];
  int     ent_stall                 [2] [2];
  int     ent_since                 [2] [2];
  int     ent_prev                  [2] [2];
  int     fill_ptr                  [2];
  bit     ent_freed                 [2] [2];
  bit     ent_finished              [2] [2];
  longint ent_fin_cycle             [2] [2];

  // Entries (2 * slot + parity) of each slot in dispatch order until their
  // last position is issued, and finished entries in finish order
  int     order_q                   [2] [$];
  int     fin_order                 [$];

  // Block accounting: every started block is either checked or abandoned on
  // purpose, never both and never neither
  int     abandon_count;
  int     started_count;
  int     checked_count;
  int     ts_count;
  int     ts_rec_count;
  int     rho_rec_count;
  int     x_neg_levels;
  int     x_neg_ts_levels;

  // Turnover cover: set-up steps in a turn the running block left free, first
  // positions in the slot's next turn after the previous block's last, and
  // set-up steps right after a block's last position
  int     cover_setup_beside;
  int     cover_back_to_back;
  int     cover_setup_after_last;
  int     cover_abandon_state       [6];
  int     cover_abandon_setup;
  int     cover_setup_after_abandon;
  int     cover_stage_dropped;
  int     cover_final_dropped;
  int     cover_parity_blocks       [2] [2];
  int     cover_push_after_final;
  bit     last_turn_was_last        [2];

  function automatic void drive_cand(blk_c b, int slot, int parity, int k);
    int c;
    int n;
    int gp;
    c              = b.ts ? k / 16 : b.last_cg - k / 16;
    n              = b.ts ? k % 16 : 15 - (k % 16);
    gp             = 16 * c + n;
    cand           = '0;
    cand.slot      = 1'(slot);
    cand.parity    = 1'(parity);
    cand.job       = JobIdW'(b.job);
    cand.scan_pos  = ScanPosW'(gp);
    cand.pos_x     = PosW'(4 * b.cg_x[c] + ScanX[n]);
    cand.pos_y     = PosW'(4 * b.cg_y[c] + ScanY[n]);
    cand.blk_first = (k == 0);
    cand.cg_first  = b.ts ? (n == 0) : (n == 15);
    cand.cg_last   = b.ts ? (n == 15) : (n == 0);
    cand.blk_last  = b.ts ? (gp == 16 * b.num_cg - 1) : (gp == 0);
    cand.coef      = CoefW'(b.coef[gp]);
    cand.rho       = JointRhoW'(b.rho[gp]);
    cand.weight    = WeightW'(b.weight[gp]);
    cand.dist_zero = CostW'(b.dzero[gp]);
    cand.qerr_zero = QErrW'(b.qzero[gp]);
    cand.zero_ok   = b.zero_ok[gp];
    for (int p = 0; p < 2; p++) begin
      cand.cand[0][p].valid = b.cv[gp][p];
      cand.cand[0][p].level = MagW'(b.cl[gp][p]);
      cand.cand[0][p].cost  = CostW'(b.cd[gp][p]);
      cand.cand[0][p].qerr  = QErrW'(b.cq[gp][p]);
      cand.cand[1][p].valid = b.cv1[gp][p];
      cand.cand[1][p].level = MagW'(b.cl1[gp][p]);
      cand.cand[1][p].cost  = CostW'(b.cd1[gp][p]);
      cand.cand[1][p].qerr  = QErrW'(b.cq[gp][p]);
    end
  endfunction

  function automatic dtq_lane_cfg_t make_cfg(blk_c b);
    dtq_lane_cfg_t c;
    c            = '0;
    c.job        = JobIdW'(b.job);
    c.bank       = b.bank;
    c.chroma     = b.chroma;
    c.ts         = b.ts;
    c.sdh        = b.sdh;
    c.dq         = b.dq;
    c.log2w      = 3'(b.log2w);
    c.log2h      = 3'(b.log2h);
    c.cgs_w      = 4'(b.cgs_w);
    c.cgs_h      = 4'(b.cgs_h);
    c.rate_shift = RateShiftW'(b.rshift);
    return c;
  endfunction

  function automatic void drive_setup(blk_c b, int slot, int parity, int step);
    cand            = '0;
    cand.slot       = 1'(slot);
    cand.parity     = 1'(parity);
    cand.job        = JobIdW'(b.job);
    cand.setup      = 1'b1;
    cand.setup_step = 2'(step);
    cand.cfg        = make_cfg(b);
  endfunction

  // A job id is reused only once its previous block has left the testbench
  function automatic bit job_in_use(int job);
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        if (ent_state[s][p] != EntFree && ent_blk[s][p].job == job) return 1'b1;
      end
    end
    foreach (done_q[e]) begin
      if (done_q[e].job == job) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit plan_due(int s, int p);
    blk_c b;
    b = ent_blk[s][p];
    case (b.plan_state)
      1:
      return ent_state[s][p] == EntReady && ent_pos[s][p] == 0 && ent_step[s][p] > 0
             && ent_since[s][p] >= b.plan_delay;
      // Before the final node: in the cycle stage 2 holds the last position,
      // in the cycle the final node is pending, or some cycles after the last
      // position was issued
      2: begin
        if (ent_state[s][p] != EntFin) return 1'b0;
        if (b.plan_delay == 0) begin
          return u_trellis.s1_valid_q && u_trellis.s1_q.pos.hdr.blk_last
              && u_trellis.s1_q.slot == 1'(s) && u_trellis.s1_q.pos.hdr.parity == 1'(p);
        end
        if (b.plan_delay == 1) begin
          return u_trellis.fin_pending_q && u_trellis.fin_job_q == JobIdW'(b.job);
        end
        return ent_since[s][p] >= b.plan_delay - 2;
      end
      3: return ent_state[s][p] == EntPush && ent_since[s][p] >= b.plan_delay;
      default: return b.age >= b.plan_delay;
    endcase
  endfunction

  function automatic void drop_entry(int s, int p);
    int e;
    e = 2 * s + p;
    for (int i = order_q[s].size() - 1; i >= 0; i--) begin
      if (order_q[s][i] == e) order_q[s].delete(i);
    end
    for (int i = fin_order.size() - 1; i >= 0; i--) begin
      if (fin_order[i] == e) fin_order.delete(i);
    end
  endfunction

  // Node cost of transform-skip blocks after every stage, and coverage of the
  // template cases that only the transform-skip path has
  int cost_idx           [2] [2];
  int ts_cover_skip;
  int ts_cover_inferred;
  int ts_cover_adj_left;
  int ts_cover_adj_above;
  int ts_cover_remap     [3];

  always @(posedge clk) begin
    if (rst_n && u_trellis.s2_take) begin
      blk_c b;
      int   s;
      int   p;
      s = int'(u_trellis.s1_q.slot);
      p = int'(u_trellis.s1_q.pos.hdr.parity);
      b = ent_blk[s][p];
      if (b == null || int'(u_trellis.s1_q.pos.hdr.job) != b.job) begin
        check(
            1'b0, $sformatf(
            "stage 2 of slot %0d parity %0d job %0d with no block", s, p, u_trellis.s1_q.pos.hdr.job
            ));
      end else if (b.abandoned) begin
        check(cycle == b.abandon_cycle, $sformatf("job %0d stage 2 after its abandon", b.job));
      end else if (u_trellis.s1_q.ts) begin
        int k;
        k = cost_idx[s][p];
        check(
            longint'(u_trellis.new_cost[0]) == b.exp_cost[k], $sformatf(
            "job %0d ts stage %0d cost %0d exp %0d", b.job, k, u_trellis.new_cost[0], b.exp_cost[k]
            ));
        cost_idx[s][p]++;
      end
    end
    if (rst_n && u_trellis.s2_take && u_trellis.s1_q.ts) begin
      if (u_trellis.win_kind == EdgeSkip) ts_cover_skip++;
      if (u_trellis.s1_q.pos.hdr.cg_last && !u_trellis.s1_q.pos.hdr.blk_last
          && u_trellis.win_kind == EdgeCoded) begin
        if (u_trellis.u_ts.adj_left_q && u_trellis.u_ts.end_column[0].mag != 0) ts_cover_adj_left++;
        if (u_trellis.u_ts.adj_above_q && u_trellis.u_ts.end_row[0].mag != 0) ts_cover_adj_above++;
      end
    end
    if (rst_n && u_trellis.s1_take && u_trellis.s1_ts) begin
      if (u_trellis.u_edge.ts_inferred && u_trellis.pos_i.hdr.cg_last) ts_cover_inferred++;
      for (int c = 0; c < 2; c++) begin
        if (u_trellis.pos_i.lvl_valid[0][c]) ts_cover_remap[int'(u_trellis.u_edge.ts_remap[c])]++;
      end
    end
  end

  // Abandons that meet records inside the loop: a step 0 issued before its
  // job's abandon, a stage 2 and a final node of the abandoned job
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_trellis.setup_start != '0 && u_trellis.s1_dead) cover_setup_after_abandon++;
      if (u_trellis.s1_valid_q && !u_trellis.s2_keep) cover_stage_dropped++;
      if (u_trellis.fin_pending_q && abandon_valid && abandon_job == u_trellis.fin_job_q)
        cover_final_dropped++;
    end
  end

  // Survivor records of each entry in stage order, fields of transform-skip
  // blocks in forward order. A record on the output in the abandon's own
  // cycle is the only one an abandoned block may still write.
  int rec_idx[2][2];

  always @(posedge clk) begin
    if (rst_n && surv_valid) begin
      blk_c b;
      int   s;
      int   p;
      int   k;
      s = int'(surv_slot);
      p = int'(surv_parity);
      b = ent_blk[s][p];
      k = rec_idx[s][p];
      if (b == null || b.empty || b.recs_done) begin
        check(1'b0, $sformatf("survivor record of slot %0d parity %0d with no block", s, p));
      end else if (b.abandoned) begin
        check(cycle == b.abandon_cycle, $sformatf("job %0d survivor record after its abandon", b.job
              ));
      end else begin
        if (b.ts) begin
          check(
              int'(surv_rec.edge_kind) == b.exp_kind[k] && int'(surv_rec.level
                ) == b.exp_rec_level[k],
              $sformatf(
              "job %0d ts record %0d kind %0d level %0d exp %0d %0d",
              b.job,
              k,
              surv_rec.edge_kind,
              surv_rec.level,
              b.exp_kind[k],
              b.exp_rec_level[k]
              ));
          if (b.exp_kind[k] == KindCoded) begin
            check($signed(surv_rec.qerr) == b.exp_rec_qerr[k], $sformatf(
                  "job %0d ts record %0d qerr %0d exp %0d",
                  b.job,
                  k,
                  $signed(
                      surv_rec.qerr
                  ),
                  b.exp_rec_qerr[k]
                  ));
          end
          check(surv_rec.rate_up == '0 && surv_rec.rate_down == '0 && $signed(surv_rec.coef
                ) == b.coef[k] && surv_rec.weight == WeightW'(b.weight[k]), $sformatf(
                "job %0d ts record %0d coefficient or rates", b.job, k));
        end
        // Remainder beside the coefficient, in processing order
        begin
          int           gp;
          dtq_surv_dq_t dq_rec;
          gp     = b.ts ? k : 16 * (b.last_cg - k / 16) + 15 - k % 16;
          dq_rec = dtq_surv_dq_t'(surv_rec);
          check(
              b.dq ? (int'(dq_rec.rho) == b.rho[gp] && int'(dq_rec.coef) == b.coef[gp]) :
                (int'(surv_rec.rho) == b.rho[gp] && int'(surv_rec.coef) == b.coef[gp]),
              $sformatf("job %0d record %0d remainder or coefficient", b.job, k));
          if (b.rho[gp] != 0) rho_rec_count++;
        end
        check(surv_last == (k == 16 * (b.last_cg + 1) - 1), $sformatf(
              "job %0d record %0d last flag", b.job, k));
        rec_idx[s][p]++;
        if (surv_last) begin
          b.recs_done    = 1'b1;
          b.recs_checked = 1'b1;
          if (b.ts) ts_rec_count++;
        end
      end
    end
  end

  // Beat checker; beats of an abandoned block may still leave the output FIFO
  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready) begin
      blk_c b;
      while (done_q.size() > 0 && done_q[0].abandoned && beat.job != JobIdW'(done_q[0].job)) begin
        void'(done_q.pop_front());
        beat_idx = 0;
      end
      if (done_q.size() == 0) begin
        check(1'b0, "beat without a finished block");
      end else if (done_q[0].abandoned) begin
        beat_idx++;
        if (beat.blk_last) begin
          void'(done_q.pop_front());
          beat_idx = 0;
        end
      end else begin
        int gq;
        b  = done_q[0];
        gq = beat_idx;
        check(beat.job == JobIdW'(b.job), $sformatf("job %0d beat %0d id", b.job, gq));
        check(beat.blk_last == (gq == TbCgBeats * b.num_cg - 1), $sformatf(
              "job %0d beat %0d last", b.job, gq));
        check(beat.cg_scan == CgIdxW'(gq / TbCgBeats) && beat.half == 1'(gq % TbCgBeats), $sformatf(
              "job %0d beat %0d order", b.job, gq));
        check(beat.cg_x == 3'(b.cg_x[gq/TbCgBeats]) && beat.cg_y == 3'(b.cg_y[gq/TbCgBeats]),
              $sformatf("job %0d beat %0d cg position", b.job, gq));
        check(beat.cg_coded == b.exp_coded[gq/TbCgBeats], $sformatf(
              "job %0d cg %0d coded %0d exp %0d",
              b.job,
              gq / TbCgBeats,
              beat.cg_coded,
              b.exp_coded[gq/TbCgBeats]
              ));
        if (gq == 0) begin
          check(beat_hdr.disp.job == JobIdW'(b.job), $sformatf("job %0d header", b.job));
        end
        for (int i = 0; i < TbBeatItems; i++) begin
          int p;
          p = TbBeatItems * gq + i;
          if (int'($signed(beat.item[i].level)) != b.exp_level[p] && dbg_count++ < 3) begin
            $display(
                "DBG serial %0d job %0d empty %0d ts %0d last_cg %0d cgs %0dx%0d dz %0d sdh %0d bank %0d rs %0d item %h",
                b.serial, b.job, b.empty, b.ts, b.last_cg, b.cgs_w, b.cgs_h, b.dz, b.sdh, b.bank,
                b.rshift, beat.item[i]);
          end
          check(int'($signed(beat.item[i].level)) == b.exp_level[p], $sformatf(
                "job %0d pos %0d level %0d exp %0d",
                b.job,
                p,
                $signed(
                    beat.item[i].level
                ),
                b.exp_level[p]
                ));
          check($signed(beat.item[i].qerr) == b.exp_qerr[p] && $signed(beat.item[i].rate_up
                ) == b.exp_up[p] && $signed(beat.item[i].rate_down) == b.exp_down[p], $sformatf(
                "job %0d pos %0d sdh fields %0d %0d %0d exp %0d %0d %0d",
                b.job,
                p,
                $signed(
                    beat.item[i].qerr
                ),
                $signed(
                    beat.item[i].rate_up
                ),
                $signed(
                    beat.item[i].rate_down
                ),
                b.exp_qerr[p],
                b.exp_up[p],
                b.exp_down[p]
                ));
          check(int'(beat.item[i].state) == b.exp_state[p], $sformatf(
                "job %0d pos %0d state %0d exp %0d", b.job, p, beat.item[i].state, b.exp_state[p]));
          if (!b.empty && p < 16 * (b.last_cg + 1)) begin
            check($signed(beat.item[i].coef
                  ) == b.coef[p] && beat.item[i].weight == WeightW'(b.weight[p]), $sformatf(
                  "job %0d pos %0d coefficient", b.job, p));
            check(int'(beat.item[i].rho) == b.rho[p], $sformatf(
                  "job %0d pos %0d remainder", b.job, p));
            if (b.coef[p] == 0 && b.rho[p] < 0 && b.exp_level[p] != 0) begin
              x_neg_levels++;
              if (b.ts) x_neg_ts_levels++;
            end
          end
        end
        beat_idx++;
        if (beat.blk_last) begin
          void'(done_q.pop_front());
          beat_idx  = 0;
          // A transform-skip block counts once its records were checked too
          b.checked = !b.ts || b.empty || b.recs_checked;
          check(b.checked, $sformatf("job %0d ts block traced back before its records", b.job));
          checked_count++;
          blocks_done++;
        end
      end
    end
  end


  task automatic abandon_entry(int s, int p);
    blk_c b;
    b               = ent_blk[s][p];
    b.abandoned     = 1'b1;
    b.abandon_cycle = cycle;
    abandon_valid   = 1'b1;
    abandon_job     = JobIdW'(b.job);
    cover_abandon_state[ent_state[s][p]]++;
    if (ent_state[s][p] == EntReady && ent_pos[s][p] == 0 && ent_step[s][p] > 0)
      cover_abandon_setup++;
    drop_entry(s, p);
    // A finished block has nothing in flight and frees its pages at once
    if (ent_state[s][p] == EntPush || ent_state[s][p] == EntAlloc) begin
      entry_abandon[s][p] = ent_pages[s][p];
      ent_pages[s][p]     = 1'b0;
      ent_state[s][p]     = EntFree;
      ent_freed[s][p]     = 1'b1;
    end else begin
      ent_state[s][p] = EntDrain;
      ent_drain[s][p] = DrainCycles;
    end
    blocks_done++;
    abandon_count++;
  endtask

  function automatic bit entries_draining();
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        if (ent_state[s][p] == EntDrain) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One issue turn of a slot: the running block's set-up or position, or in
  // a turn it leaves free the next block's set-up
  task automatic issue_turn(int s);
    bit issued;
    bit was_last;
    issued   = 1'b0;
    was_last = 1'b0;
    if (order_q[s].size() > 0) begin
      int   p;
      blk_c b;
      p = order_q[s][0] % 2;
      b = ent_blk[s][p];
      if (ent_state[s][p] == EntReady && $urandom_range(0, 7) != 0) begin
        if (ent_step[s][p] < SetupSteps) begin
          if (ent_step[s][p] == 0 && last_turn_was_last[s]) cover_setup_after_last++;
          drive_setup(b, s, p, ent_step[s][p]);
          ent_step[s][p]++;
        end else begin
          if (ent_pos[s][p] == 0 && last_turn_was_last[s]) cover_back_to_back++;
          drive_cand(b, s, p, ent_pos[s][p]);
          ent_pos[s][p]++;
          if (ent_pos[s][p] == 16 * (b.last_cg + 1)) begin
            ent_state[s][p] = EntFin;
            void'(order_q[s].pop_front());
            was_last = 1'b1;
          end
        end
        issued = 1'b1;
      end
      if (!issued && ent_state[s][p] == EntReady && ent_step[s][p] == SetupSteps
          && order_q[s].size() > 1) begin
        int q;
        q = order_q[s][1] % 2;
        if (ent_state[s][q] == EntReady && ent_step[s][q] < SetupSteps) begin
          drive_setup(ent_blk[s][q], s, q, ent_step[s][q]);
          ent_step[s][q]++;
          cover_setup_beside++;
          issued = 1'b1;
        end
      end
    end
    cand_valid            = issued;
    last_turn_was_last[s] = was_last;
  endtask

  initial begin
    void'($value$plusargs("dbg_job=%d", dbg_job));
    void'($value$plusargs("dbg_serial=%d", dbg_serial));
    rst_n         = 1'b0;
    rate_wr_valid = 1'b0;
    rate_wr       = '0;
    cand_valid    = 1'b0;
    cand          = '0;
    alloc_req     = '0;
    alloc_count   = '0;
    entry_release = '0;
    entry_abandon = '0;
    job_valid     = 1'b0;
    tb_job        = '0;
    tb_hdr        = '0;
    abandon_valid = 1'b0;
    abandon_job   = '0;
    dispatched    = '0;
    beat_ready    = 1'b0;
    idle          = 1'b0;
    next_blk      = 0;
    beat_idx      = 0;
    blocks_done   = 0;
    cycle         = 0;
    fill_ptr      = '{0, 0};
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        ent_state[s][p] = EntFree;
        ent_pages[s][p] = 1'b0;
        ent_stall[s][p] = 0;
      end
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Rate tables, half of them tie-prone
    for (int bk = 0; bk < 2; bk++) begin
      for (int r = 0; r < 16; r++) begin
        @(negedge clk);
        rate_wr_valid = 1'b1;
        rate_wr       = '0;
        rate_wr.bank  = 1'(bk);
        rate_wr.row   = RateRowAddrW'(r);
        for (int e = 0; e < RateEntries; e++) begin
          rate_tab[bk][r][e]     = (bk == 0) ? $urandom_range(0, 1500) : 256 * $urandom_range(0, 3);
          rate_wr.data[16*e+:16] = 16'(rate_tab[bk][r][e]);
        end
      end
    end
    @(negedge clk);
    rate_wr_valid = 1'b0;

    for (int i = 0; i < NumBlocks; i++) begin
      blk_c b;
      make_block(i % NumJobs, (i % 3 == 2) ? 1 : 0, b);
      blocks.push_back(b);
    end

    // An abandon counts its block as done at once, so the loop runs on until
    // every abandoned entry has drained and returned its pages
    for (int cyc = 0; cyc < Timeout && (blocks_done < NumBlocks || entries_draining()); cyc++) begin
      @(negedge clk);
      cycle++;
      cand_valid    = 1'b0;
      entry_release = '0;
      entry_abandon = '0;
      job_valid     = 1'b0;
      alloc_req     = '0;
      abandon_valid = 1'b0;
      dispatched    = '0;
      ent_freed     = '{default: '0};
      ent_finished  = '{default: '0};
      beat_ready    = ($urandom_range(0, 3) != 0);

      // Final node of the entry's block, which must be waiting for it
      if (fin_valid) begin
        int   s;
        int   p;
        blk_c b;
        s = int'(fin_slot);
        p = int'(fin_parity);
        b = ent_blk[s][p];
        if (ent_state[s][p] == EntFin && !b.abandoned && fin_job == JobIdW'(b.job)) begin
          ent_coded[s][p]     = fin_coded;
          ent_final[s][p]     = int'(fin_state);
          ent_state[s][p]     = EntPush;
          ent_finished[s][p]  = 1'b1;
          ent_fin_cycle[s][p] = cycle;
          fin_order.push_back(2 * s + p);
          if (b.ts) begin
            check(fin_coded && fin_state == 0, $sformatf(
                  "job %0d ts final node coded %0d state %0d", b.job, fin_coded, fin_state));
          end
        end else begin
          check(1'b0, $sformatf(
                "final node of slot %0d parity %0d job %0d, no block waits for it", s, p, fin_job));
        end
      end

      // Planned abandons, one a cycle: in the entry, from dispatch until the
      // push, or after the push while it waits for or runs in traceback
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < 2; p++) begin
          if (ent_state[s][p] != ent_prev[s][p]) ent_since[s][p] = 0;
          ent_prev[s][p] = ent_state[s][p];
          if (!abandon_valid && ent_state[s][p] inside {EntAlloc, EntReady, EntFin, EntPush}
              && ent_blk[s][p].plan == 1 && plan_due(
                  s, p
              )) begin
            abandon_entry(s, p);
          end
          ent_since[s][p]++;
        end
      end
      foreach (done_q[e]) begin
        if (!abandon_valid && !done_q[e].abandoned && done_q[e].plan == 2
            && done_q[e].age >= done_q[e].plan_delay) begin
          done_q[e].abandoned     = 1'b1;
          done_q[e].abandon_cycle = cycle;
          abandon_valid           = 1'b1;
          abandon_job             = JobIdW'(done_q[e].job);
          blocks_done++;
          abandon_count++;
        end
      end

      // Drained entries free their pages
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < 2; p++) begin
          if (ent_state[s][p] == EntDrain) begin
            ent_drain[s][p]--;
            if (ent_drain[s][p] == 0) begin
              entry_abandon[s][p] = ent_pages[s][p];
              ent_pages[s][p]     = 1'b0;
              ent_state[s][p]     = EntFree;
              ent_freed[s][p]     = 1'b1;
            end
          end else if (ent_state[s][p] != EntFree) begin
            ent_blk[s][p].age++;
          end
          ent_stall[s][p] = (ent_state[s][p] inside {EntReady, EntFin}) ? ent_stall[s][p] + 1 : 0;
          if (ent_stall[s][p] == StallLimit) begin
            check(1'b0, $sformatf(
                  "slot %0d parity %0d stalled with job %0d in state %0d",
                  s,
                  p,
                  ent_blk[s][p].job,
                  ent_state[s][p]
                  ));
          end
        end
      end
      foreach (done_q[e]) done_q[e].age++;

      // Dispatch into the entry at the slot's fill pointer, from the cycle
      // after an abandon freed it: a finished block abandoned in the cycle of
      // its final node still writes its last survivor record in that cycle
      for (int s = 0; s < 2; s++) begin
        int p;
        p = fill_ptr[s];
        if (next_blk < NumBlocks && ent_state[s][p] == EntFree && !ent_freed[s][p] && !job_in_use(
                blocks[next_blk].job
            )) begin
          blk_c b;
          b = blocks[next_blk];
          next_blk++;
          b.started         = 1'b1;
          b.age             = 0;
          dispatched[b.job] = 1'b1;
          started_count++;
          if (b.ts) ts_count++;
          cover_parity_blocks[s][p]++;
          ent_blk[s][p]  = b;
          ent_step[s][p] = 0;
          ent_pos[s][p]  = 0;
          rec_idx[s][p]  = 0;
          cost_idx[s][p] = 0;
          fill_ptr[s]    = 1 - p;
          if (b.empty) begin
            ent_state[s][p] = EntPush;
            fin_order.push_back(2 * s + p);
          end else begin
            ent_state[s][p] = EntAlloc;
            order_q[s].push_back(2 * s + p);
          end
        end
      end

      // Issue turn of the slot whose records reach the loop on its phase
      for (int s = 0; s < 2; s++) begin
        if (phase == 1'(s ^ 1)) issue_turn(s);
      end

      // Page requests
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < 2; p++) begin
          if (ent_state[s][p] == EntAlloc) begin
            alloc_req[s][p]   = 1'b1;
            alloc_count[s][p] = BlkPagesW'((16 * (ent_blk[s][p].last_cg + 1) + 255) / 256);
          end
        end
      end

      // Push to traceback in finish order, from the cycle after the final
      // node as the lane does. The loop writes the block's last survivor row in
      // the final node's cycle, and the traceback reads that row pair first.
      if (fin_order.size() > 0 && !ent_finished[fin_order[0]/2][fin_order[0]%2]) begin
        int   s;
        int   p;
        blk_c b;
        s                         = fin_order[0] / 2;
        p                         = fin_order[0] % 2;
        b                         = ent_blk[s][p];
        job_valid                 = 1'b1;
        tb_job                    = '0;
        tb_job.job                = JobIdW'(b.job);
        tb_job.empty              = b.empty;
        tb_job.final_coded        = ent_coded[s][p];
        tb_job.final_state        = 2'(ent_final[s][p]);
        tb_job.dq                 = b.dq;
        tb_job.stages             = StageW'(16 * (b.last_cg + 1));
        tb_job.num_pages          = b.empty ? '0 : BlkPagesW'((16 * (b.last_cg + 1) + 255) / 256);
        tb_job.pages              = entry_pages[s][p];
        tb_job.cgs_w              = 4'(b.cgs_w);
        tb_job.cgs_h              = 4'(b.cgs_h);
        tb_hdr                    = '0;
        tb_hdr.disp.job           = JobIdW'(b.job);
        tb_hdr.disp.params.hdr.ts = b.ts;
        #1;
        if (job_ready) begin
          if (!b.empty && cycle == ent_fin_cycle[s][p] + 1) cover_push_after_final++;
          entry_release[s][p] = ent_pages[s][p];
          ent_pages[s][p]     = 1'b0;
          ent_state[s][p]     = EntFree;
          b.age               = 0;
          done_q.push_back(b);
          void'(fin_order.pop_front());
        end else begin
          job_valid = 1'b0;
        end
      end

      // Page grants
      #1;
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < 2; p++) begin
          if (ent_state[s][p] == EntAlloc && alloc_gnt[s][p]) begin
            ent_state[s][p] = EntReady;
            ent_pages[s][p] = 1'b1;
          end
        end
      end
    end

    // The zero beats of a block abandoned in traceback still leave
    @(negedge clk);
    alloc_req     = '0;
    entry_abandon = '0;
    entry_release = '0;
    abandon_valid = 1'b0;
    beat_ready    = 1'b1;
    repeat (200) @(negedge clk);
    idle = 1'b1;
    check(cycle < Timeout, $sformatf("cycle watchdog: %0d cycles", cycle));
    check(blocks_done == NumBlocks, $sformatf(
          "%0d of %0d blocks traced back", blocks_done, NumBlocks));
    check(started_count == NumBlocks, $sformatf(
          "%0d of %0d blocks started", started_count, NumBlocks));
    check(checked_count + abandon_count == started_count, $sformatf(
          "%0d started blocks, %0d checked, %0d abandoned",
          started_count,
          checked_count,
          abandon_count
          ));
    foreach (blocks[i]) begin
      check(blocks[i].started && (blocks[i].checked != blocks[i].abandoned), $sformatf(
            "block %0d of job %0d started %0d checked %0d abandoned %0d",
            i,
            blocks[i].job,
            blocks[i].started,
            blocks[i].checked,
            blocks[i].abandoned
            ));
      check(!blocks[i].abandoned || blocks[i].plan != 0, $sformatf(
            "block %0d of job %0d abandoned without a plan", i, blocks[i].job));
    end
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        check(ent_state[s][p] == EntFree, $sformatf(
              "slot %0d parity %0d left in state %0d", s, p, ent_state[s][p]));
      end
    end
    check(busy == '0, "loop busy at the end");
    check(free_pages == '1, "all survivor pages free at the end");
    foreach (done_q[e])
    check(done_q[e].abandoned, $sformatf("block of job %0d never traced back", done_q[e].job));
    check(jobs_held == '0, "no job held at the end");
    check(cover_back_to_back > 0 && cover_setup_beside > 0 && cover_setup_after_last > 0,
          "every turnover case covered");
    check(cover_push_after_final > 0, "hand-off in the cycle after a final node covered");
    check(rho_rec_count > 1000 && x_neg_levels > 50 && x_neg_ts_levels > 10, $sformatf(
          "remainders in %0d records, %0d levels at c' = 0 and rho < 0 (%0d transform skip)",
          rho_rec_count,
          x_neg_levels,
          x_neg_ts_levels
          ));
    repeat (4) @(negedge clk);
    $display(
        "scalar edge wins: skip %0d zero %0d low %0d high %0d first-low %0d first-high %0d, ties at the minimum %0d",
        win_count[0][0][0], win_count[0][0][1], win_count[0][0][2], win_count[0][0][3],
        win_count[0][0][4], win_count[0][0][5], tie_count[0]);
    for (int t = 0; t < 4; t++) begin
      $display("DQ edge wins into state %0d by rank slot: %0d %0d %0d %0d %0d", t,
               win_count[1][t][0], win_count[1][t][1], win_count[1][t][2], win_count[1][t][3],
               win_count[1][t][4]);
    end
    $display("DQ ties at the minimum %0d", tie_count[1]);
    $display("blocks: %0d started, %0d checked, %0d abandoned on purpose", started_count,
             checked_count, abandon_count);
    $display("blocks by slot and parity: %0d %0d %0d %0d", cover_parity_blocks[0][0],
             cover_parity_blocks[0][1], cover_parity_blocks[1][0], cover_parity_blocks[1][1]);
    $display(
        "turnover: first positions right after the previous block's last %0d, set-ups right after it %0d, set-up steps in a free turn of the running block %0d",
        cover_back_to_back, cover_setup_after_last, cover_setup_beside);
    $display("hand-offs in the cycle after the final node: %0d", cover_push_after_final);
    $display(
        "abandons by entry state: waiting for pages %0d, set up or running %0d (in its set-up %0d), before its final node %0d, finished %0d",
        cover_abandon_state[EntAlloc], cover_abandon_state[EntReady], cover_abandon_setup,
        cover_abandon_state[EntFin], cover_abandon_state[EntPush]);
    $display(
        "abandons inside the loop: step 0 after its job's abandon %0d, stage 2 dropped %0d, final node dropped %0d",
        cover_setup_after_abandon, cover_stage_dropped, cover_final_dropped);
    $display("transform-skip blocks: %0d started, %0d with their survivor records checked",
             ts_count, ts_rec_count);
    $display(
        "transform-skip cover: skips %0d, inferred flags %0d, coded left CG %0d, coded above CG %0d, remap above %0d equal %0d below %0d",
        ts_cover_skip, ts_cover_inferred, ts_cover_adj_left, ts_cover_adj_above, ts_cover_remap[0],
        ts_cover_remap[1], ts_cover_remap[2]);
    $display(
        "remainders: %0d survivor records, %0d levels at c' = 0 and rho < 0 (%0d transform skip)",
        rho_rec_count, x_neg_levels, x_neg_ts_levels);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
