// =============================================================================
// dtq_lane_tb.sv : unit testbench of one lane, all methods
// =============================================================================

`timescale 1ns / 1ps

module dtq_lane_tb;
  import dtq_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int Period = 2 * HalfPeriod;
  localparam int NumDirected = 150;
  localparam int NumRandom = 3000;
  localparam int NumAfterReset = 40;
  localparam int MaxPos = 1024;

  // Cycles an abandoned block may still issue records and count in slot_left_o
  localparam int IssueDrain = 16;
  localparam int SlotDrain = 64;

  // Cycles a slot_left_o value may trail the issued positions
  localparam int SlotLeftSlack = 2;

  // An abandoned id is not offered again for this many cycles, as the job
  // ring never reuses an id that soon
  localparam int IdQuarantine = 8;

  // Issue turns of a slot from a block's last position to the next block's
  // first, when that block's tile and pages are ready, and the blocks of the
  // chain that measures it
  localparam int TurnBound = 2;
  localparam int NumChain = 12;

  // Traceback rate with every output ready: cycles from the hand-off of a
  // block that starts at once to its first beat, beats of a dense 32x32 past
  // its 128, and cycles between the last beat of a block and the first of a
  // block queued behind it
  localparam int FirstBeatBound = 4;
  localparam int SpanSlack = 4;
  localparam int QueuedGapBound = 2;

  // Every wait of the test ends by this count of cycles at the latest
  localparam longint WatchdogCycles = 2000000;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                             clk;
  logic                             rst_n;
  logic              [NumSlots-1:0] disp_valid;
  logic              [NumSlots-1:0] disp_ready;
  dtq_dispatch_t                    disp;
  dtq_scaling_list_t                disp_list;
  logic                             rd_req_valid;
  logic                             rd_req_ready;
  dtq_rd_req_t                      rd_req;
  logic              [NumSlots-1:0] tile_valid;
  logic              [NumSlots-1:0] tile_ready;
  dtq_tile_t         [NumSlots-1:0] tile;
  logic                             rate_wr_valid;
  dtq_rate_wr_t                     rate_wr;
  logic                             abandon_valid;
  logic              [  JobIdW-1:0] abandon_job;
  logic              [ NumJobs-1:0] jobs_held;
  logic                             res_valid;
  logic                             res_ready;
  dtq_result_tile_t                 res;
  logic                             done_valid;
  logic                             done_ready;
  dtq_blk_done_t                    done;
  logic              [  StageW-1:0] slot_left     [NumSlots];

  dtq_lane #(
      .LaneId(2)
  ) u_lane (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .disp_valid_i   (disp_valid),
      .disp_ready_o   (disp_ready),
      .disp_i         (disp),
      .disp_reported_i(1'b1),
      .disp_list_i    (disp_list),
      .rep_valid_i    (1'b0),
      .rep_job_i      ('0),
      .rep_info_i     ('0),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .tile_valid_i   (tile_valid),
      .tile_ready_o   (tile_ready),
      .tile_i         (tile),
      .rate_wr_valid_i(rate_wr_valid),
      .rate_wr_i      (rate_wr),
      .abandon_valid_i(abandon_valid),
      .abandon_job_i  (abandon_job),
      .jobs_held_o    (jobs_held),
      .slot_left_o    (slot_left),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready),
      .res_o          (res),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready),
      .done_o         (done)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  int passed = 0;
  int failed = 0;
  int serial_next = 0;
  // Serial of a block whose reference trellis prints its steps, none when -1
  int dbg_serial = -1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL %s", what);
    end
  endtask

  // Per-cycle invariants count only their failures
  int invariant_fails = 0;

  task automatic invariant(input bit ok, input string what);
    if (!ok) begin
      failed++;
      invariant_fails++;
      if (failed <= 40) $display("FAIL %s (at %0t)", what, $time);
    end
  endtask

  longint cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle == WatchdogCycles) begin
      failed++;
      $display("FAIL cycle watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  `include "dtq_trellis_ref.svh"
  // ===========================================================================
  // Reference transform-skip trellis, written from the trellis specification
  // ===========================================================================
  localparam longint CostMax = (64'd1 << 48) - 1;

  typedef struct {
    longint cost;
    int     level[32][32];
    bit     coded[8][8];
  } ts_path_t;

  function automatic longint sat_cost(longint value);
    return (value > CostMax) ? CostMax : value;
  endfunction

  function automatic int lane_ts_level(const ref ts_path_t p, input int x, input int y);
    if (x < 0 || y < 0) return 0;
    return p.level[x][y];
  endfunction

  function automatic int lane_ts_coded(const ref ts_path_t p, input int cx, input int cy);
    if (cx < 0 || cy < 0) return 0;
    return int'(p.coded[cx][cy]);
  endfunction

  function automatic int abs_of(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int sign_of(int value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  // Cost of the signed level of a transform-skip position on path p
  function automatic longint lane_ts_rate(const ref ts_path_t p, input blk_c b, input int x,
                                          input int y, input int level);
    int     row      [RateEntries];
    int     left;
    int     above;
    int     mag;
    int     nl;
    int     pred;
    int     remap;
    int     sign_sum;
    int     sc;
    longint cost;
    row      = rate_tab[b.bank][8+(b.chroma?1 : 0)];
    left     = lane_ts_level(p, x - 1, y);
    above    = lane_ts_level(p, x, y - 1);
    mag      = abs_of(level);
    nl       = ((left != 0) ? 1 : 0) + ((above != 0) ? 1 : 0);
    pred     = (abs_of(left) > abs_of(above)) ? abs_of(left) : abs_of(above);
    remap    = (mag == 0) ? 0 : (mag == pred) ? 1 : (mag < pred) ? mag + 1 : mag;
    sign_sum = sign_of(left) + sign_of(above);
    sc       = (sign_sum == 0) ? 0 : (sign_sum > 0) ? 1 : 2;
    cost     = conv(row[2*nl+((mag>0)?1 : 0)], b.rshift);
    if (remap > 0) cost += conv(row[6+2*nl+((remap>1)?1 : 0)], b.rshift);
    if (remap > 1)
      cost += conv(row[12+(remap&1)], b.rshift) + conv(row[14+((remap>3)?1 : 0)], b.rshift);
    if (remap > 3) cost += longint'(rem_len((remap - 4) >> 1, 1)) << (b.rshift + 8);
    if (mag > 0) cost += conv(row[16+2*sc+((level<0)?1 : 0)], b.rshift);
    return cost;
  endfunction

  task automatic lane_ts_model(blk_c b);
    ts_path_t s;
    ts_path_t start;
    ts_path_t next;
    longint   zero_sum;
    bit       zero_all;
    bit       any_coded;
    s = '{default: 0};
    for (int c = 0; c < b.num_cg; c++) begin
      int cx;
      int cy;
      int nc;
      bit inferred;
      cx        = b.cg_x[c];
      cy        = b.cg_y[c];
      start     = s;
      zero_sum  = 0;
      zero_all  = 1'b1;
      any_coded = 1'b0;
      for (int j = 0; j < c; j++) any_coded |= s.coded[b.cg_x[j]][b.cg_y[j]];
      inferred = (c == b.num_cg - 1) && !any_coded;
      // The flags of the CGs left and above stay fixed inside the CG
      nc       = lane_ts_coded(start, cx - 1, cy) + lane_ts_coded(start, cx, cy - 1);
      for (int n = 0; n < 16; n++) begin
        int     gp;
        int     x;
        int     y;
        int     sign;
        int     cand      [3];
        longint distortion[3];
        int     count;
        longint best_cost;
        int     best;
        longint g1;
        gp       = 16 * c + n;
        x        = 4 * cx + ScanX[n];
        y        = 4 * cy + ScanY[n];
        sign     = x_neg(b, gp) ? -1 : 1;
        zero_sum = sat_cost(zero_sum + b.dzero[gp]);
        zero_all &= b.zero_ok[gp];

        // Candidates by magnitude, smallest first
        count = 0;
        if (b.zero_ok[gp]) begin
          cand[count]       = 0;
          distortion[count] = b.dzero[gp];
          count++;
        end
        for (int p = 0; p < 2; p++) begin
          if (b.cv[gp][p] && b.cl[gp][p] != 0) begin
            cand[count]       = b.cl[gp][p];
            distortion[count] = b.cd[gp][p];
            if (count > 0 && cand[count-1] > cand[count]) begin
              cand[count]         = cand[count-1];
              distortion[count]   = distortion[count-1];
              cand[count-1]       = b.cl[gp][p];
              distortion[count-1] = b.cd[gp][p];
            end
            count++;
          end
        end

        // Skip edge first, then the coded edges, strictly cheaper wins
        best = -2;
        best_cost = 0;
        g1 = (n == 15 && !inferred) ?
            conv(rate_tab[b.bank][8+(b.chroma?1 : 0)][22+2*nc+1], b.rshift) : 0;
        if (n == 15 && !inferred && zero_all) begin
          best = -1;
          best_cost = sat_cost(start.cost + zero_sum +
                               conv(rate_tab[b.bank][8+(b.chroma?1 : 0)][22+2*nc], b.rshift));
        end
        for (int i = 0; i < count; i++) begin
          longint cost;
          cost = sat_cost(s.cost + distortion[i] + lane_ts_rate(s, b, x, y, sign * cand[i]) + g1);
          if (best == -2 || cost < best_cost) begin
            best      = i;
            best_cost = cost;
          end
        end
        check(best != -2, $sformatf(
              "job %0d pos %0d transform-skip reference has an edge", b.job, gp));
        if (best == -1) begin
          next = start;
          for (int j = 0; j < 16; j++) next.level[4*cx+ScanX[j]][4*cy+ScanY[j]] = 0;
          next.coded[cx][cy] = 1'b0;
        end else begin
          next             = s;
          next.level[x][y] = sign * cand[best];
          if (n == 15) next.coded[cx][cy] = 1'b1;
        end
        next.cost = best_cost;
        s         = next;
      end
    end
    for (int c = 0; c < b.num_cg; c++) begin
      for (int n = 0; n < 16; n++) begin
        b.exp_level[16*c+n] = s.level[4*b.cg_x[c]+ScanX[n]][4*b.cg_y[c]+ScanY[n]];
      end
    end
  endtask

  // ===========================================================================
  // Blocks
  // ===========================================================================
  typedef enum int {
    OutcomeLive,
    OutcomeChecked,
    OutcomeAbandoned,
    OutcomeReset
  } outcome_e;

  // Abandon plans, and the phase in which an abandon was sent
  typedef enum int {
    PlanNone,
    PlanBeforeTile,
    PlanPositions,
    PlanAfterLast,
    PlanBackEnd,
    PlanLate,
    PlanTraceback
  } plan_e;

  class lane_blk_c extends blk_c;
    dtq_dispatch_t     disp;
    dtq_scaling_list_t list;
    int                list_id;
    int                slot                      = -1;
    int                parity                    = -1;
    int                slot_index;
    int                positions;
    int                issued;
    bit                first_issued;
    bit                last_issued;
    int                setup_steps;
    int                setup_out;
    int                tiles_taken;
    bit                requested;
    bit                handed_off;
    int                res_tiles;
    bit                done_got;
    outcome_e          outcome                   = OutcomeLive;
    plan_e             plan_phase                = PlanNone;
    int                plan_count;
    int                plan_wait;
    time               disp_time;
    time               abandon_time;
    time               handoff_time;
    time               last_issue_time;
    time               done_time;
    bit                tile_shown;
    time               tile_time;
    // Outputs held not ready for this many cycles from the block's hand-off
    int                stall_cycles;
    // Traceback start, survivor reads taken and pages still owed
    bit                tb_started;
    time               tb_start_time;
    int                surv_reads;
    int                surv_expect;
    int                surv_owed;
    // Decided beats as they enter the group decision
    int                beats;
    bit                beats_done;
    time               first_beat_time;
    time               last_beat_time;
    time               prev_last_beat;
    int                bt_level        [MaxPos];
    int                bt_state        [MaxPos];
    int                bt_qerr         [MaxPos];
    int                bt_up           [MaxPos];
    int                bt_down         [MaxPos];
    int                bt_coef         [MaxPos];
    int                bt_weight       [MaxPos];
    int                bt_rho          [MaxPos];
    // Joint mode, and Q from the result tiles and from the summary
    int                joint;
    longint            res_qsum;
    longint            done_qsum;
    bit                bt_coded        [    64];
  endclass

  lane_blk_c pending            [       $];
  int        pending_slot       [       $];
  lane_blk_c by_job             [ NumJobs];
  bit        id_taken           [ NumJobs];
  time       id_free_at         [ NumJobs];
  time       id_abandoned_at    [ NumJobs];
  int        id_next;
  int        reuse_ids          [       $];
  lane_blk_c live               [       $];
  lane_blk_c slot_blocks        [NumSlots] [     $];
  lane_blk_c rd_order           [NumSlots] [     $];
  lane_blk_c finish_order       [       $];
  lane_blk_c res_order          [       $];
  lane_blk_c done_order         [       $];
  lane_blk_c late_pool          [       $];
  int        slot_dispatches    [NumSlots];
  int        parity_base        [NumSlots];
  int        idle_cycles        [NumSlots];
  int        res_level          [ NumJobs] [MaxPos];
  int        done_nz            [ NumJobs];
  // Next position each block must issue, by block serial
  int        next_gp            [int];

  // Counts
  int        joint_checked;
  int        joint_q_nonzero;
  int        joint_zero_rho;
  int        n_dispatched;
  int        n_checked;
  int        n_abandoned;
  int        n_lost_reset;
  int        n_late;
  int        n_blind;
  int        n_two_in_slot;
  int        n_reused;
  time       reuse_gap_min;
  int        aband_phase        [       6];
  int        aband_older;
  int        aband_younger;
  int        aband_alone;
  int        aband_traceback;
  int        aband_results;
  int        ts_done;
  int        list_checked;
  int        total_nz;
  bit        allow_abandon;
  bit        turn_check;
  lane_blk_c turn_prev          [NumSlots];
  int        turn_checked;
  int        turn_worst;
  bit        drained;
  time       last_end_time;
  int        n_started;
  int        aband_running;
  int        aband_zero_fill;
  int        aband_tb_offset    [       8];
  int        surv_pages_read;
  int        surv_pages_aband;
  int        surv_blocks_read;
  int        beats_checked;
  bit        rate_check;
  int        rate_first_worst;
  int        rate_span_worst;
  int        rate_gap_worst;
  int        rate_spans;
  int        rate_gaps;
  time       last_blk_beat_time;
  lane_blk_c all_blocks         [       $];
  longint    stall_until;
  int        both_queued_cycles;

  // Stored joint coefficient c' and remainder rho of the combination t in a
  // joint mode, k = 2 in mode 2 and 5 in modes 1 and 3. A clipped position of
  // mode 1 or 3 is saturated and keeps rho 0.
  function automatic void joint_ref(int mode, int t, output int coef, output int rho);
    int k;
    int mag;
    int c;
    k    = (mode == 2) ? 2 : 5;
    mag  = (t < 0) ? -t : t;
    c    = (mode == 2) ? (mag + 1) / 2 : (mag + 2) / 5;
    c    = (t < 0) ? -c : c;
    coef = (c > 32767) ? 32767 : (c < -32768) ? -32768 : c;
    rho  = (coef != c && mode != 2) ? 0 : t - k * coef;
  endfunction

  function automatic lane_blk_c make_block(int force_cgs, bit force_ts = 1'b0, int force_meth = -1);
    int            sizes[4] = '{1, 2, 4, 8};
    int            idx;
    int            meth;
    bit            ts;
    lane_blk_c     b;
    dtq_dispatch_t d;
    b         = new();
    b.job     = -1;
    b.serial  = serial_next++;
    b.cgs_w   = sizes[$urandom_range(0, 3)];
    b.cgs_h   = sizes[$urandom_range(0, 3)];
    b.log2w   = $clog2(b.cgs_w) + 2;
    b.log2h   = $clog2(b.cgs_h) + 2;
    b.num_cg  = b.cgs_w * b.cgs_h;
    b.last_cg = $urandom_range(0, b.num_cg - 1);
    b.chroma  = $urandom_range(0, 1);
    b.bank    = $urandom_range(0, 1);
    b.empty   = ($urandom_range(0, 9) == 0);
    // Directed size, dense: its last possible CG is the region's last
    if (force_cgs != 0) begin
      b.cgs_w   = force_cgs;
      b.cgs_h   = force_cgs;
      b.log2w   = $clog2(b.cgs_w) + 2;
      b.log2h   = $clog2(b.cgs_h) + 2;
      b.num_cg  = b.cgs_w * b.cgs_h;
      b.last_cg = b.num_cg - 1;
      b.chroma  = 1'b0;
      b.empty   = 1'b0;
    end
    meth = (force_meth >= 0) ? force_meth : $urandom_range(0, 3);
    ts   = force_ts || (force_cgs == 0 && force_meth < 0 && $urandom_range(0, 4) == 0);
    // A forced transform-skip block reports CG 0 as its last possible CG
    if (force_ts) b.last_cg = 0;
    b.dz  = (meth == 0);
    b.sdh = (meth == 2) && !ts;
    b.dq  = (meth == 3) && !ts;
    // The QP unit writes RDOQ for a transform-skip DQ or SDH job; half keep the descriptor's
    if (ts && meth >= 2 && $urandom_range(0, 1)) meth = 1;
    idx = 0;
    for (int dg = 0; dg <= b.cgs_w + b.cgs_h - 2; dg++) begin
      for (int cy = b.cgs_h - 1; cy >= 0; cy--) begin
        if (dg - cy >= 0 && dg - cy < b.cgs_w) begin
          b.cg_x[idx] = dg - cy;
          b.cg_y[idx] = cy;
          idx++;
        end
      end
    end
    // Half the other chroma blocks are joint, in mode 2 alone when inter
    b.joint = 0;
    if (force_cgs == 0 && b.chroma && $urandom_range(0, 1) == 0) b.joint = $urandom_range(1, 3);
    for (int i = 0; i < 16 * b.num_cg; i++) begin
      int r;
      r = $urandom_range(0, 99);
      b.coef[i] = (r < 50) ? 0 : (r < 80) ?
          $urandom_range(0, 300) : (r < 97) ? $urandom_range(0, 1500) : $urandom_range(0, 20000);
      if ($urandom_range(0, 1)) b.coef[i] = -b.coef[i];
      if (b.empty) b.coef[i] = 0;
      b.rho[i] = 0;
      // The combination t near k times the drawn value, stored as c' and rho
      if (b.joint != 0 && !b.empty) begin
        joint_ref(b.joint, ((b.joint == 2) ? 2 : 5) * b.coef[i] + $urandom_range(0, 4) - 2,
                  b.coef[i], b.rho[i]);
      end
    end
    d                   = '0;
    d.params.hdr.method = dtq_method_e'(meth);
    d.params.hdr.comp   = b.chroma ? CompCb : CompY;
    d.params.hdr.intra  = $urandom_range(0, 1);
    if (b.joint != 0) begin
      d.params.hdr.joint = dtq_joint_e'(b.joint);
      d.params.hdr.csign = $urandom_range(0, 1);
      d.params.hdr.comp  = (b.joint == 3) ? CompCr : CompCb;
      if (b.joint != 2) d.params.hdr.intra = 1'b1;
    end
    d.params.hdr.log2w         = 3'(b.log2w);
    d.params.hdr.log2h         = 3'(b.log2h);
    d.params.hdr.cgs_w         = 4'(b.cgs_w);
    d.params.hdr.cgs_h         = 4'(b.cgs_h);
    d.params.hdr.scaling_id    = 5'd31;
    d.params.hdr.bank          = b.bank;
    d.params.q.bit_depth       = 4'd10;
    d.params.q.qp_prime        = 7'd39;
    d.params.q.dq              = b.dq;
    d.params.q.shift_p         = 4'd6;
    d.params.q.rem_m           = 3'd3;
    d.params.q.gamma           = 1'b0;
    d.params.q.bd_shift        = 4'd8;
    d.params.q.dz_offset       = 9'd171;
    d.params.q.zero_thr        = 16'd57;
    d.params.q.lambda          = 48'd1663827968;
    d.params.q.inv_lambda_mant = 16'd41337;
    d.params.q.inv_lambda_exp  = -8'sd30;
    d.params.q.dist_scale_mant = 16'd32768;
    d.params.q.dist_scale_exp  = -8'sd22;
    d.info.max_mag             = b.empty ? '0 : MagW'(20000);
    d.info.any_sig             = !b.empty;
    d.info.last_cg             = CgIdxW'(b.empty ? 0 : b.last_cg);
    if (ts) begin
      d.params.hdr.ts     = 1'b1;
      d.params.q.dq       = 1'b0;
      d.params.q.bd_shift = 4'd10;
    end
    b.ts                    = ts;

    // Half the blocks take a random list; flat ones are sent weights of 16 as the job queue does
    b.list_id               = ($urandom_range(0, 1) == 0) ? 31 : $urandom_range(0, 27);
    d.params.hdr.scaling_id = 5'(b.list_id);
    if (ts || b.list_id == 31) begin
      b.list.weight = {ListEntries{8'd16}};
      b.list.dc     = 8'd16;
    end else begin
      for (int e = 0; e < ListEntries; e++) b.list.weight[e] = 8'($urandom_range(1, 255));
      b.list.dc = 8'($urandom_range(1, 255));
    end

    b.disp            = d;
    b.positions       = b.empty ? 0 : ts ? 16 * b.num_cg : 16 * (b.last_cg + 1);
    next_gp[b.serial] = ts ? 0 : 16 * b.last_cg + 15;
    return b;
  endfunction

  // Weight of a position by the specification's nearest-neighbour rule
  function automatic int list_weight_ref(lane_blk_c b, int x, int y);
    int ls;
    if (b.ts || b.list_id >= 28) return 16;
    ls = (b.list_id < 2) ? 1 : ((b.list_id < 8) ? 2 : 3);
    if (b.list_id >= 14 && x == 0 && y == 0) return int'(b.list.dc);
    return int'(b.list.weight[8*((y<<ls)>>b.log2h)+((x<<ls)>>b.log2w)]);
  endfunction

  // Abandon about one block in eight, at a phase drawn here and met later
  function automatic void plan_abandon(lane_blk_c b);
    int r;
    r = $urandom_range(0, 99);
    if (r < 88) return;
    b.plan_phase = plan_e'(PlanBeforeTile + (r - 88) % 5);
    if (b.plan_phase == PlanPositions && b.positions < 2) b.plan_phase = PlanBeforeTile;
    case (b.plan_phase)
      PlanBeforeTile: b.plan_wait = $urandom_range(0, 20);
      PlanPositions: begin
        b.plan_count = $urandom_range(1, b.positions - 1);
        b.plan_wait  = 0;
      end
      PlanAfterLast:  b.plan_wait = $urandom_range(0, 6);
      PlanBackEnd:    b.plan_wait = $urandom_range(0, 300);
      default:        b.plan_wait = $urandom_range(0, 50);
    endcase
  endfunction

  function automatic void bind_job(lane_blk_c b, int job);
    b.job                 = job;
    b.disp.job            = JobIdW'(job);
    b.disp.params.hdr.tag = TagW'(job + 100);
    by_job[job]           = b;
    id_taken[job]         = 1'b1;
  endfunction

  function automatic void drop_live(lane_blk_c b);
    for (int i = 0; i < live.size(); i++) begin
      if (live[i] == b) begin
        live.delete(i);
        break;
      end
    end
  endfunction

  // Pop the abandoned blocks ahead of b; true when b is then at the head
  function automatic bit at_head(ref lane_blk_c order[$], input lane_blk_c b);
    while (order.size() > 0 && order[0] != b && order[0].abandoned) void'(order.pop_front());
    return order.size() > 0 && order[0] == b;
  endfunction

  // ===========================================================================
  // Loop entry and traceback hand-off
  // ===========================================================================
  // A block whose tile was offered before the previous block of its slot
  // issued its last position enters within TurnBound turns of that position.
  // Only the chain of dense 4x4 blocks in an otherwise idle lane is checked,
  // because there the pages of the next block are always free.
  task automatic check_turns(lane_blk_c b);
    lane_blk_c prev;
    int        turns;
    prev = turn_prev[b.slot];
    if (!turn_check || prev == null || !b.tile_shown) return;
    if (prev.abandoned || b.tile_time + Period > prev.last_issue_time) return;
    turns = int'(($time - prev.last_issue_time) / (2 * Period));
    turn_checked++;
    if (turns > turn_worst) turn_worst = turns;
    check(turns <= TurnBound, $sformatf(
          "job %0d first position %0d turns after the last position of job %0d, bound %0d",
          b.job,
          turns,
          prev.job,
          TurnBound
          ));
  endtask

  always @(posedge clk) begin
    if (rst_n && u_lane.issue) on_issue(u_lane.cg_in);
  end

  task automatic on_issue(dtq_cand_in_t r);
    lane_blk_c b;
    b = by_job[r.job];
    if (b == null || b.outcome == OutcomeReset || b.outcome == OutcomeChecked) begin
      check(1'b0, $sformatf("record issued for job %0d, which has no block in the lane", r.job));
      return;
    end
    if (b.abandoned && $time > b.abandon_time) begin
      invariant($time <= b.abandon_time + IssueDrain * Period, $sformatf(
                "job %0d still issues records %0d cycles after its abandon",
                r.job,
                ($time - b.abandon_time) / Period
                ));
      return;
    end
    check(int'(r.slot) == b.slot, $sformatf(
          "job %0d record in slot %0d, dispatched to slot %0d", r.job, r.slot, b.slot));
    take_parity(b, int'(r.parity));
    if (r.setup) begin
      check(!b.first_issued && int'(r.setup_step) == b.setup_steps, $sformatf(
            "job %0d set-up step %0d after %0d steps, first position issued %0d",
            r.job,
            r.setup_step,
            b.setup_steps,
            b.first_issued
            ));
      b.setup_steps++;
      return;
    end
    if (!b.first_issued) begin
      check(r.blk_first && b.setup_steps == SetupSteps, $sformatf(
            "job %0d first position, blk_first %0d after %0d set-up steps",
            r.job,
            r.blk_first,
            b.setup_steps
            ));
      check_turns(b);
    end else begin
      invariant(!r.blk_first, $sformatf("job %0d blk_first past its first position", r.job));
    end
    if (!b.started) begin
      b.started = 1'b1;
      n_started++;
    end
    b.first_issued = 1'b1;
    b.issued++;
    invariant(b.issued <= b.positions, $sformatf(
              "job %0d issues position %0d of %0d", r.job, b.issued, b.positions));
    if (r.blk_last) begin
      check(b.issued == b.positions, $sformatf(
            "job %0d blk_last after %0d of %0d positions", r.job, b.issued, b.positions));
      b.last_issued     = 1'b1;
      b.last_issue_time = $time;
      turn_prev[b.slot] = b;
      finish_order.push_back(b);
    end
  endtask

  // Blocks of a slot take the two parities in turn, in dispatch order
  task automatic take_parity(lane_blk_c b, int parity);
    if (b.parity >= 0) begin
      invariant(parity == b.parity, $sformatf("job %0d parity changes inside the block", b.job));
      return;
    end
    b.parity = parity;
    if (parity_base[b.slot] < 0) begin
      parity_base[b.slot] = parity ^ (b.slot_index & 1);
    end else begin
      check(parity == (parity_base[b.slot] ^ (b.slot_index & 1)), $sformatf(
            "job %0d, block %0d of slot %0d since reset, has parity %0d",
            b.job,
            b.slot_index,
            b.slot,
            parity
            ));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && u_lane.tb_job_valid && u_lane.tb_job_ready) on_handoff(int'(u_lane.tb_job.job));
  end

  task automatic on_handoff(int job);
    lane_blk_c b;
    b = by_job[job];
    if (b == null || b.outcome == OutcomeReset || b.outcome == OutcomeChecked) begin
      check(1'b0, $sformatf("traceback hand-off of job %0d, which has no block in the lane", job));
      return;
    end
    if (b.abandoned && $time > b.abandon_time) begin
      check(1'b0, $sformatf(
            "job %0d handed to traceback %0d cycles after its abandon",
            job,
            ($time - b.abandon_time) / Period
            ));
      return;
    end
    check(!b.handed_off && (b.empty || b.last_issued), $sformatf(
          "job %0d handed to traceback once, after its last position (issued %0d of %0d)",
          job,
          b.issued,
          b.positions
          ));
    if (!b.empty) begin
      check(at_head(finish_order, b), $sformatf(
            "job %0d handed to traceback out of finish order (job %0d finished first)",
            job,
            (finish_order.size() > 0) ? finish_order[0].job : -1
            ));
      if (finish_order.size() > 0 && finish_order[0] == b) void'(finish_order.pop_front());
    end
    if (!b.started) begin
      b.started = 1'b1;
      n_started++;
    end
    b.handed_off   = 1'b1;
    b.handoff_time = $time;
    if (b.stall_cycles > 0) stall_until = cycle + b.stall_cycles;
    res_order.push_back(b);
    done_order.push_back(b);
  endtask

  // ===========================================================================
  // Survivor reads and page returns
  // ===========================================================================
  // A page is owed by a block from its hand-off until it is freed. The
  // traceback decides a read in one cycle and the memory takes it in the next.
  // Each page read to its end is freed once, in the cycle its last read is
  // taken. The pages of an abandoned block that were not read to their end are
  // freed once and together: in the cycle of the abandon once a read of the
  // block was taken, or when the dropped block leaves the traceback queue.
  lane_blk_c pg_blk        [SurvPages];
  int        pg_reads      [SurvPages];
  int        pg_expect     [SurvPages];
  bit        rd_dec_q;
  int        rd_dec_page_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (pg_blk[p]) pg_blk[p] = null;
      rd_dec_q = 1'b0;
    end else begin
      on_surv_cycle();
    end
  end

  task automatic on_surv_cycle();
    int        taken_page;
    lane_blk_c aband_blk;
    taken_page = -1;
    aband_blk  = null;

    // Traceback start, for abandons timed from it
    if (u_lane.u_traceback.start) begin
      lane_blk_c b;
      b = by_job[int'(u_lane.u_traceback.src.job.job)];
      if (b != null && !b.tb_started) begin
        b.tb_started    = 1'b1;
        b.tb_start_time = $time;
      end
    end

    // Read taken by the memory
    if (rd_dec_q) begin
      lane_blk_c b;
      b = pg_blk[rd_dec_page_q];
      check(b != null, $sformatf("survivor read of page %0d, which no block owes", rd_dec_page_q));
      if (b != null) begin
        pg_reads[rd_dec_page_q]++;
        b.surv_reads++;
        check(pg_reads[rd_dec_page_q] <= pg_expect[rd_dec_page_q], $sformatf(
              "job %0d: read %0d of page %0d, which has %0d pairs",
              b.job,
              pg_reads[rd_dec_page_q],
              rd_dec_page_q,
              pg_expect[rd_dec_page_q]
              ));
        taken_page = rd_dec_page_q;
      end
    end

    // Pages returned
    if (u_lane.sv_free_valid) begin
      for (int p = 0; p < SurvPages; p++) begin
        lane_blk_c b;
        if (!u_lane.sv_free_mask[p]) continue;
        b = pg_blk[p];
        check(b != null, $sformatf("survivor page %0d freed, but no block owes it", p));
        if (b == null) continue;
        if (pg_reads[p] == pg_expect[p]) begin
          check(taken_page == p, $sformatf(
                "job %0d: page %0d read to its end is freed in the cycle its last read is taken",
                b.job,
                p
                ));
          surv_pages_read++;
        end else begin
          check(b.abandoned && $time >= b.abandon_time, $sformatf(
                "job %0d: page %0d freed after %0d of %0d reads, the block not abandoned",
                b.job,
                p,
                pg_reads[p],
                pg_expect[p]
                ));
          check(b.surv_reads == 0 || $time == b.abandon_time, $sformatf(
                "job %0d: page %0d of a block in traceback freed %0d cycles after its abandon",
                b.job,
                p,
                ($time - b.abandon_time) / Period
                ));
          aband_blk = b;
          surv_pages_aband++;
        end
        pg_blk[p] = null;
        b.surv_owed--;
        if (b.surv_owed == 0 && !b.abandoned) begin
          check(b.surv_reads == b.surv_expect, $sformatf(
                "job %0d: %0d survivor reads of %0d", b.job, b.surv_reads, b.surv_expect));
          surv_blocks_read++;
        end
      end
    end
    if (aband_blk != null) begin
      check(aband_blk.surv_owed == 0, $sformatf(
            "job %0d: %0d pages still owed after the abandon returned its pages",
            aband_blk.job,
            aband_blk.surv_owed
            ));
    end

    // Pages handed over with a block
    if (u_lane.tb_job_valid && u_lane.tb_job_ready) begin
      lane_blk_c b;
      int        pairs;
      b = by_job[int'(u_lane.tb_job.job)];
      if (b != null && !u_lane.tb_job.empty) begin
        pairs         = int'(u_lane.tb_job.stages) / 8;
        b.surv_reads  = 0;
        b.surv_expect = pairs;
        b.surv_owed   = int'(u_lane.tb_job.num_pages);
        for (int i = 0; i < int'(u_lane.tb_job.num_pages); i++) begin
          int p;
          p = int'(u_lane.tb_job.pages[i]);
          check(pg_blk[p] == null, $sformatf(
                "job %0d handed over page %0d, which job %0d still owes",
                b.job,
                p,
                (pg_blk[p] == null) ? -1 : pg_blk[p].job
                ));
          pg_blk[p]    = b;
          pg_reads[p]  = 0;
          pg_expect[p] = (pairs - 32 * i > 32) ? 32 : pairs - 32 * i;
          check(pg_expect[p] > 0, $sformatf("job %0d: page %0d has no pairs to read", b.job, p));
        end
      end
    end

    // Read decided in this cycle
    rd_dec_q      = u_lane.sv_rd_valid;
    rd_dec_page_q = int'(u_lane.sv_rd_page);
    if (rd_dec_q) begin
      check(pg_blk[rd_dec_page_q] != null, $sformatf(
            "survivor read decided of page %0d, which no block owes", rd_dec_page_q));
    end
  endtask

  // ===========================================================================
  // Decided beats into the group decision
  // ===========================================================================
  // Beats of a block come in forward CG scan order, two per CG. An abandoned
  // block may still send beats only when its traceback had started before the
  // abandon, and then completes its block.
  always @(posedge clk) begin
    if (rst_n && u_lane.beat_valid && u_lane.beat_ready) on_beat(u_lane.beat);
  end

  // Both entries of a slot hold finished blocks waiting for the traceback
  always @(posedge clk) begin
    if (rst_n && (u_lane.entry_queued[0] == 2'b11 || u_lane.entry_queued[1] == 2'b11)) begin
      both_queued_cycles++;
    end
  end

  task automatic on_beat(dtq_decided_beat_t bt);
    lane_blk_c b;
    int        idx;
    int        c;
    b = by_job[bt.job];
    if (b == null || b.outcome == OutcomeReset || b.outcome == OutcomeChecked || b.beats_done) begin
      check(1'b0, $sformatf("beat of job %0d, which has no block in the traceback", bt.job));
      return;
    end
    if (after_abandon(b)) begin
      check(late_result_allowed(b), $sformatf(
            "beat of job %0d, abandoned %0d cycles earlier before its traceback started",
            bt.job,
            ($time - b.abandon_time) / Period
            ));
    end
    idx = b.beats;
    c   = idx / 2;
    check(
        b.handed_off && idx < 2 * b.num_cg && int'(bt.cg_scan) == c && int'(bt.half) == idx % 2 &&
              int'(bt.cg_x) == b.cg_x[c % 64] && int'(bt.cg_y) == b.cg_y[c % 64] &&
              bt.blk_last == (idx == 2 * b.num_cg - 1),
        $sformatf(
        "job %0d beat %0d: CG %0d half %0d at %0d,%0d, last %0d",
        bt.job,
        idx,
        bt.cg_scan,
        bt.half,
        bt.cg_x,
        bt.cg_y,
        bt.blk_last
        ));
    if (idx == 0) begin
      b.first_beat_time = $time;
      b.prev_last_beat  = last_blk_beat_time;
      check(u_lane.beat_hdr.disp.job == bt.job, $sformatf(
            "job %0d header with its first beat", bt.job));
    end
    for (int i = 0; i < TbBeatItems && idx < 2 * b.num_cg; i++) begin
      int p;
      p              = TbBeatItems * idx + i;
      b.bt_level[p]  = int'($signed(bt.item[i].level));
      b.bt_state[p]  = int'(bt.item[i].state);
      b.bt_qerr[p]   = int'($signed(bt.item[i].qerr));
      b.bt_up[p]     = int'($signed(bt.item[i].rate_up));
      b.bt_down[p]   = int'($signed(bt.item[i].rate_down));
      b.bt_coef[p]   = int'($signed(bt.item[i].coef));
      b.bt_weight[p] = int'(bt.item[i].weight);
      b.bt_rho[p]    = int'($signed(bt.item[i].rho));
    end
    if (!bt.half && c < 64) b.bt_coded[c] = bt.cg_coded;
    b.beats++;
    if (!bt.blk_last) return;
    b.beats_done       = 1'b1;
    b.last_beat_time   = $time;
    last_blk_beat_time = $time;
    if (b.abandoned && $time > b.abandon_time) aband_zero_fill++;
    if (rate_check && !b.abandoned) check_rate(b);
  endtask

  // With every output ready, a block sends its first beat within
  // FirstBeatBound cycles of its hand-off or QueuedGapBound cycles of the
  // previous block's last beat, whichever is later, and every CG takes two
  // cycles. A transform-skip block reads the upper pair of each CG twice, so
  // it takes one more cycle to its first beat and three cycles per CG.
  task automatic check_rate(lane_blk_c b);
    time idle_limit;
    time queue_limit;
    time start;
    int  first;
    int  span;
    int  bound;
    idle_limit  = b.handoff_time + (FirstBeatBound + int'(b.ts)) * Period;
    queue_limit = b.prev_last_beat + (QueuedGapBound + int'(b.ts)) * Period;
    if (queue_limit > idle_limit) begin
      first = int'((b.first_beat_time - b.prev_last_beat) / Period);
      start = b.prev_last_beat;
      rate_gaps++;
      if (first > rate_gap_worst) rate_gap_worst = first;
    end else begin
      first = int'((b.first_beat_time - b.handoff_time) / Period);
      start = b.handoff_time;
      if (first > rate_first_worst) rate_first_worst = first;
    end
    check(b.first_beat_time <= ((queue_limit > idle_limit) ? queue_limit : idle_limit), $sformatf(
          "job %0d, transform skip %0d: first beat %0d cycles after its hand-off, %0d after the previous block's last",
          b.job,
          b.ts,
          (b.first_beat_time - b.handoff_time) / Period,
          (b.first_beat_time - b.prev_last_beat) / Period
          ));
    span  = int'((b.last_beat_time - start) / Period);
    bound = (b.ts ? 3 : 2) * b.num_cg + SpanSlack;
    if (!b.ts && b.num_cg == 64 && b.last_cg == 63 && !b.empty) begin
      rate_spans++;
      if (span > rate_span_worst) rate_span_worst = span;
    end
    check(span <= bound, $sformatf(
          "job %0d, %0d CGs, transform skip %0d: last beat %0d cycles after its start, bound %0d",
          b.job,
          b.num_cg,
          b.ts,
          span,
          bound
          ));
  endtask

  // Beats against the reference: levels before the sign-hiding fix-up, DQ
  // states, group flags, coefficients, weights and the sign-hiding fields
  task automatic check_beats(lane_blk_c b);
    int coded_end;
    check(b.beats_done && b.beats == 2 * b.num_cg, $sformatf(
          "job %0d sent %0d beats of %0d", b.job, b.beats, 2 * b.num_cg));
    if (!b.beats_done) return;
    coded_end = b.empty ? 0 : b.ts ? 16 * b.num_cg : 16 * (b.last_cg + 1);
    for (int p = 0; p < 16 * b.num_cg; p++) begin
      bit ok;
      ok = (b.bt_level[p] == (b.empty ? 0 : b.exp_level[p]));
      if (!b.ts) begin
        ok = ok && b.bt_state[p] == (b.empty ? 0 : b.exp_state[p]) &&
            b.bt_qerr[p] == (b.empty ? 0 : b.exp_qerr[p]) &&
            b.bt_up[p] == (b.empty ? 0 : b.exp_up[p]) &&
            b.bt_down[p] == (b.empty ? 0 : b.exp_down[p]);
      end else begin
        ok = ok && b.bt_state[p] == 0;
      end
      if (p < coded_end) begin
        ok = ok && b.bt_coef[p] == b.coef[p] && b.bt_weight[p] == b.weight[p] &&
            b.bt_rho[p] == b.rho[p];
      end else begin
        ok = ok && b.bt_coef[p] == 0 && b.bt_weight[p] == 0 && b.bt_rho[p] == 0;
      end
      check(ok, $sformatf(
            "job %0d pos %0d beat level %0d state %0d qerr %0d rates %0d %0d coef %0d weight %0d rho %0d, expected %0d %0d %0d %0d %0d %0d %0d %0d",
            b.job,
            p,
            b.bt_level[p],
            b.bt_state[p],
            b.bt_qerr[p],
            b.bt_up[p],
            b.bt_down[p],
            b.bt_coef[p],
            b.bt_weight[p],
            b.bt_rho[p],
            b.exp_level[p],
            b.exp_state[p],
            b.exp_qerr[p],
            b.exp_up[p],
            b.exp_down[p],
            (p < coded_end) ? b.coef[p] : 0,
            (p < coded_end) ? b.weight[p] : 0,
            (p < coded_end) ? b.rho[p] : 0
            ));
    end
    if (!b.ts) begin
      for (int c = 0; c < b.num_cg; c++) begin
        check(b.bt_coded[c] == (b.empty ? 1'b0 : b.exp_coded[c]), $sformatf(
              "job %0d CG %0d group flag %0d", b.job, c, b.bt_coded[c]));
      end
    end
    beats_checked++;
  endtask

  // ===========================================================================
  // Candidate records, which the reference needs
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && u_lane.cg_out_valid) capture_cand(u_lane.cg_out);
  end

  task automatic capture_cand(dtq_cand_rec_t r);
    lane_blk_c b;
    int        gp;
    b = by_job[r.job];
    if (b == null) begin
      check(1'b0, $sformatf("candidate record of job %0d, never dispatched", r.job));
      return;
    end
    if (r.setup) begin
      check(
          r.cfg.job == r.job && r.cfg.bank == b.bank && r.cfg.chroma == b.chroma &&
                r.cfg.ts == b.ts && r.cfg.sdh == b.sdh && r.cfg.dq == b.dq &&
                int'(r.cfg.log2w) == b.log2w && int'(r.cfg.log2h) == b.log2h &&
                int'(r.cfg.cgs_w) == b.cgs_w && int'(r.cfg.cgs_h) == b.cgs_h,
          $sformatf(
          "job %0d set-up step %0d configuration matches its dispatch", r.job, r.setup_step));
      if (b.setup_out > 0) begin
        check(b.rshift == int'(r.cfg.rate_shift), $sformatf(
              "job %0d rate shift equal on every set-up step", r.job));
      end
      b.rshift = int'(r.cfg.rate_shift);
      b.setup_out++;
      return;
    end
    gp            = int'(r.scan_pos);
    b.zero_ok[gp] = r.zero_ok;
    b.dzero[gp]   = longint'(r.dist_zero);
    b.qzero[gp]   = int'($signed(r.qerr_zero));
    b.weight[gp]  = int'(r.weight);
    check(int'(r.weight) == list_weight_ref(b, int'(r.pos_x), int'(r.pos_y)), $sformatf(
          "job %0d pos %0d,%0d list %0d weight %0d, expected %0d",
          r.job,
          r.pos_x,
          r.pos_y,
          b.list_id,
          r.weight,
          list_weight_ref(
              b, int'(r.pos_x), int'(r.pos_y)
          )
          ));
    list_checked++;
    for (int p = 0; p < 2; p++) begin
      b.cv[gp][p]  = r.cand[0][p].valid;
      b.cl[gp][p]  = int'(r.cand[0][p].level);
      b.cd[gp][p]  = longint'(r.cand[0][p].cost);
      b.cq[gp][p]  = int'($signed(r.cand[0][p].qerr));
      b.cv1[gp][p] = r.cand[1][p].valid;
      b.cl1[gp][p] = int'(r.cand[1][p].level);
      b.cd1[gp][p] = longint'(r.cand[1][p].cost);
    end
    check(int'($signed(r.coef)) == b.coef[gp], $sformatf(
          "job %0d pos %0d coefficient order", r.job, gp));
    check_issue_order(b, r);
  endtask

  // Transform skip issues forward over the whole region, other blocks from
  // scan index 15 of their last possible CG down to position 0
  task automatic check_issue_order(lane_blk_c b, dtq_cand_rec_t r);
    int gp;
    int n;
    bit ts;
    bit ok;
    gp = int'(r.scan_pos);
    n = gp % 16;
    ts = b.ts;
    ok = (gp == next_gp[b.serial]) && (r.cg_first == (n == (ts ? 0 : 15))) &&
        (r.cg_last == (n == (ts ? 15 : 0))) &&
        (r.blk_last == (gp == (ts ? 16 * b.num_cg - 1 : 0)));
    ok = ok && (int'(r.pos_x) == 4 * b.cg_x[gp/16] + ScanX[n]) &&
        (int'(r.pos_y) == 4 * b.cg_y[gp/16] + ScanY[n]);
    check(ok, $sformatf(
          "job %0d pos %0d issue order (expected %0d, first %0d last %0d blk_last %0d, ts %0d)",
          r.job,
          gp,
          next_gp[b.serial],
          r.cg_first,
          r.cg_last,
          r.blk_last,
          ts
          ));
    next_gp[b.serial] = ts ? gp + 1 : gp - 1;
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================
  // Results follow the traceback hand-off order, tiles of a block in forward
  // CG scan order. An abandoned block may still deliver results only when its
  // traceback had started before the abandon.
  function automatic bit late_result_allowed(lane_blk_c b);
    return b.handed_off && b.handoff_time <= b.abandon_time;
  endfunction

  // An output in the cycle of its job's abandon already counts as late
  function automatic bit after_abandon(lane_blk_c b);
    return b.abandoned && $time >= b.abandon_time;
  endfunction

  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) on_result_tile();
  end

  task automatic on_result_tile();
    lane_blk_c b;
    int        c;
    b = by_job[res.job];
    if (b == null || b.outcome == OutcomeReset) begin
      check(1'b0, $sformatf("result tile of job %0d, which has no block in the lane", res.job));
      return;
    end
    if (after_abandon(b)) begin
      check(late_result_allowed(b), $sformatf(
            "result tile of job %0d, abandoned %0d cycles earlier before its traceback started",
            res.job,
            ($time - b.abandon_time) / Period
            ));
      check(at_head(res_order, b), $sformatf(
            "result tile of abandoned job %0d out of order", res.job));
      aband_results++;
      return;
    end
    if (b.outcome == OutcomeChecked) begin
      check(1'b0, $sformatf("job %0d extra tile after its block was checked", res.job));
      return;
    end
    c = -1;
    for (int i = 0; i < b.num_cg; i++) begin
      if (b.cg_x[i] == int'(res.cg_x) && b.cg_y[i] == int'(res.cg_y)) c = i;
    end
    check(c >= 0 && res.lane == 3'd2, $sformatf("job %0d tile position", res.job));
    check(at_head(res_order, b), $sformatf(
          "result tile of job %0d out of traceback order (job %0d expected)",
          res.job,
          (res_order.size() > 0) ? res_order[0].job : -1
          ));
    check(c == b.res_tiles, $sformatf(
          "job %0d tile %0d is CG %0d, forward scan order", res.job, b.res_tiles, c));
    for (int n = 0; n < 16 && c >= 0; n++) begin
      logic signed [CoefW-1:0] recon;
      res_level[res.job][16*c+n] = int'($signed(res.level[4*ScanY[n]+ScanX[n]]));
      recon                      = res.recon[4*ScanY[n]+ScanX[n]];
      if (16 * c + n < b.positions) b.res_qsum += longint'(b.rho[16*c+n]) * longint'(recon);
    end
    b.res_tiles++;
    check(b.res_tiles <= b.num_cg, $sformatf("job %0d extra tile", res.job));
    if (b.res_tiles == b.num_cg && res_order.size() > 0 && res_order[0] == b) begin
      void'(res_order.pop_front());
    end
    finish_block(b);
  endtask

  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) on_summary();
  end

  task automatic on_summary();
    lane_blk_c b;
    b = by_job[done.job];
    if (b == null || b.outcome == OutcomeReset) begin
      check(1'b0, $sformatf("summary of job %0d, which has no block in the lane", done.job));
      return;
    end
    if (after_abandon(b)) begin
      check(late_result_allowed(b), $sformatf(
            "summary of job %0d, abandoned %0d cycles earlier before its traceback started",
            done.job,
            ($time - b.abandon_time) / Period
            ));
      check(at_head(done_order, b), $sformatf("summary of abandoned job %0d out of order", done.job
            ));
      if (done_order.size() > 0 && done_order[0] == b) void'(done_order.pop_front());
      aband_results++;
      return;
    end
    check(b.outcome == OutcomeLive && !b.done_got, $sformatf("job %0d second summary", done.job));
    check(at_head(done_order, b), $sformatf(
          "summary of job %0d out of traceback order (job %0d expected)",
          done.job,
          (done_order.size() > 0) ? done_order[0].job : -1
          ));
    if (done_order.size() > 0 && done_order[0] == b) void'(done_order.pop_front());
    b.done_got        = 1'b1;
    b.done_time       = $time;
    done_nz[done.job] = int'(done.nonzero);
    begin
      logic signed [QSumW-1:0] qsum;
      qsum        = done.qsum;
      b.done_qsum = longint'(qsum);
    end
    finish_block(b);
  endtask

  // Block summary and tiles leave on separate ports; a block is checked once
  // both have arrived, against the reference run on the captured candidates
  task automatic finish_block(lane_blk_c b);
    int nz;
    int job;
    job = b.job;
    if (b.outcome != OutcomeLive || !b.done_got || b.res_tiles < b.num_cg) return;
    if (!b.empty) begin
      check(next_gp[b.serial] == (b.ts ? 16 * b.num_cg : -1), $sformatf(
            "job %0d every position issued, next %0d", job, next_gp[b.serial]));
    end
    if (b.ts) ts_done++;
    if (!b.empty && b.ts) lane_ts_model(b);
    else if (!b.empty && b.dq) run_model_dq(b);
    else if (!b.empty && !b.ts) run_model(b);
    check_beats(b);
    nz = 0;
    for (int p = 0; p < 16 * b.num_cg; p++) begin
      if (res_level[job][p] != 0) nz++;
      if (!b.sdh) begin
        check(res_level[job][p] == (b.empty ? 0 : b.exp_level[p]), $sformatf(
              "job %0d pos %0d level %0d exp %0d (dz %0d)",
              job,
              p,
              res_level[job][p],
              b.exp_level[p],
              b.dz
              ));
      end
    end
    check(done_nz[job] == nz, $sformatf("job %0d nonzero count", job));
    // Q is the sum of rho r over the processed positions, 0 for an ordinary job
    check(b.done_qsum == b.res_qsum, $sformatf(
          "job %0d joint mode %0d Q %0d, from its result tiles %0d",
          job,
          b.joint,
          b.done_qsum,
          b.res_qsum
          ));
    if (b.joint != 0) begin
      joint_checked++;
      if (b.res_qsum != 0) joint_q_nonzero++;
      for (int p = 0; p < b.positions; p++) begin
        if (b.coef[p] == 0 && b.rho[p] != 0) joint_zero_rho++;
      end
    end
    total_nz += nz;
    b.finished = 1'b1;
    b.checked  = 1'b1;
    b.outcome  = OutcomeChecked;
    n_checked++;
    last_end_time = $time;
    drop_live(b);
    id_taken[job] = 1'b0;
    if (b.plan_phase == PlanLate) late_pool.push_back(b);
  endtask

  // ===========================================================================
  // CG reader model
  // ===========================================================================
  int rd_job [NumSlots];
  int rd_next[NumSlots];
  bit rd_busy[NumSlots];

  task automatic present_tile(int s);
    lane_blk_c b;
    int        c;
    bit        forward;
    b                     = by_job[rd_job[s]];
    forward               = b.ts && !b.empty;
    c                     = b.empty ? 0 : forward ? rd_next[s] : b.last_cg - rd_next[s];
    tile[s]               = '0;
    tile[s].job           = JobIdW'(b.job);
    tile[s].cg_scan       = CgIdxW'(c);
    tile[s].cg_x          = 3'(b.cg_x[c]);
    tile[s].cg_y          = 3'(b.cg_y[c]);
    tile[s].first         = (rd_next[s] == 0);
    tile[s].last          = b.empty || (forward ? (c == b.num_cg - 1) : (c == 0));
    tile[s].skipped_sumsq = (rd_next[s] == 0 && !forward) ? 41'(12345 + b.job) : '0;
    if (b.empty) begin
      tile[s].cg_scan = '0;
      tile[s].cg_x    = '0;
      tile[s].cg_y    = '0;
    end else begin
      for (int n = 0; n < 16; n++) begin
        tile[s].coef[4*ScanY[n]+ScanX[n]] = CoefW'(b.coef[16*c+n]);
        tile[s].rho[4*ScanY[n]+ScanX[n]]  = JointRhoW'(b.rho[16*c+n]);
      end
    end
    tile_valid[s] = 1'b1;
    if (!b.tile_shown) begin
      b.tile_shown = 1'b1;
      b.tile_time  = $time;
    end
  endtask

  task automatic on_read_request();
    lane_blk_c b;
    int        s;
    s = int'(rd_req.slot);
    b = by_job[rd_req.job];
    if (b == null || b.outcome != OutcomeLive && !b.abandoned) begin
      check(1'b0, $sformatf("read request for job %0d, which has no block in the lane", rd_req.job
            ));
      return;
    end
    check(s == b.slot && !b.requested, $sformatf(
          "job %0d read request once, from slot %0d (dispatched to %0d)", b.job, s, b.slot));
    check(at_head(rd_order[s], b), $sformatf(
          "read request of job %0d out of its slot's dispatch order (job %0d first)",
          b.job,
          (rd_order[s].size() > 0) ? rd_order[s][0].job : -1
          ));
    if (rd_order[s].size() > 0 && rd_order[s][0] == b) void'(rd_order[s].pop_front());
    check(rd_req.info.last_cg == CgIdxW'(b.last_cg) || b.empty, "read request info");
    b.requested = 1'b1;
    rd_busy[s]  = 1'b1;
    rd_job[s]   = b.job;
    rd_next[s]  = 0;
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================
  bit bp_fixed;
  bit bp_full;
  int bp_left;
  int res_percent;
  int done_percent;
  bit rd_ready_draw;

  // Backpressure in phases: each phase draws a ready rate for both ports
  task automatic drive_backpressure();
    int rates[5] = '{100, 90, 60, 25, 5};
    if (cycle < stall_until) begin
      res_ready  = 1'b0;
      done_ready = 1'b0;
    end else if (bp_full) begin
      res_ready  = 1'b1;
      done_ready = 1'b1;
    end else if (bp_fixed) begin
      res_ready  = ($urandom_range(0, 9) != 0);
      done_ready = ($urandom_range(0, 3) != 0);
    end else begin
      if (bp_left == 0) begin
        res_percent  = rates[$urandom_range(0, 4)];
        done_percent = rates[$urandom_range(0, 4)];
        bp_left      = $urandom_range(100, 3000);
      end
      bp_left--;
      res_ready  = ($urandom_range(0, 99) < res_percent);
      done_ready = ($urandom_range(0, 99) < done_percent);
    end
    rd_ready_draw = ($urandom_range(0, 2) != 0);
  endtask

  function automatic plan_e phase_now(lane_blk_c b);
    if (b.handed_off) return PlanBackEnd;
    if (b.last_issued || (b.empty && b.tiles_taken > 0)) return PlanAfterLast;
    if (b.tiles_taken > 0 || b.first_issued) return PlanPositions;
    return PlanBeforeTile;
  endfunction

  task automatic fire_abandon(lane_blk_c b);
    bit older;
    bit younger;
    aband_phase[phase_now(b)]++;
    older   = 1'b0;
    younger = 1'b0;
    foreach (slot_blocks[b.slot][i]) begin
      lane_blk_c o;
      o = slot_blocks[b.slot][i];
      if (o != b && o.outcome == OutcomeLive && !o.handed_off) begin
        if (o.serial < b.serial) older = 1'b1;
        else younger = 1'b1;
      end
    end
    // Only a block that still holds its entry shares the slot with another
    if (b.handed_off) aband_traceback++;
    if (b.plan_phase == PlanTraceback) begin
      int offset;
      offset = b.tb_started ? int'(($time + HalfPeriod - b.tb_start_time) / Period) : 0;
      aband_tb_offset[(offset>7)?7 : offset]++;
    end
    if (u_lane.u_traceback.run_q && int'(u_lane.u_traceback.cur_q.job) == b.job) aband_running++;
    else if (older) aband_younger++;
    else if (younger) aband_older++;
    else aband_alone++;
    b.abandoned    = 1'b1;
    b.outcome      = OutcomeAbandoned;
    b.abandon_time = $time + HalfPeriod;
    n_abandoned++;
    last_end_time = $time;
    drop_live(b);
    id_taken[b.job]        = 1'b0;
    id_free_at[b.job]      = $time + IdQuarantine * Period;
    id_abandoned_at[b.job] = $time;
    reuse_ids.push_back(b.job);
    abandon_valid = 1'b1;
    abandon_job   = JobIdW'(b.job);
  endtask

  // At most one abandon per cycle; abandon_job carries noise while idle
  task automatic drive_abandon();
    abandon_valid = 1'b0;
    abandon_job   = JobIdW'($urandom_range(0, NumJobs - 1));
    if (!allow_abandon) return;
    for (int i = 0; i < live.size(); i++) begin
      lane_blk_c b;
      bit        due;
      b = live[i];
      if ($time <= b.disp_time) continue;
      case (b.plan_phase)
        PlanBeforeTile: due = 1'b1;
        PlanPositions: due = b.issued >= b.plan_count || b.last_issued || b.handed_off;
        PlanAfterLast: due = b.last_issued || b.handed_off;
        PlanBackEnd: due = b.handed_off;
        // Offset 0 is the cycle the traceback would start the block. Its
        // start is read here before this cycle's inputs are driven, and no
        // other abandon is due in these directed runs.
        PlanTraceback:
        due = b.tb_started || (b.plan_count == 0 && u_lane.u_traceback.start &&
                               int'(u_lane.u_traceback.src.job.job) == b.job);
        default: due = 1'b0;
      endcase
      if (!due) continue;
      if (b.plan_wait > 0) begin
        b.plan_wait--;
        continue;
      end
      fire_abandon(b);
      return;
    end
    // An abandon of a job that has left the lane, its id not yet reused
    for (int i = 0; i < late_pool.size(); i++) begin
      lane_blk_c b;
      b = late_pool[i];
      if (by_job[b.job] != b || id_taken[b.job]) begin
        late_pool.delete(i);
        return;
      end
      if (b.plan_wait > 0) begin
        b.plan_wait--;
        continue;
      end
      late_pool.delete(i);
      n_late++;
      id_free_at[b.job] = $time + IdQuarantine * Period;
      abandon_valid     = 1'b1;
      abandon_job       = JobIdW'(b.job);
      return;
    end
  endtask

  // Offer the next block as soon as a slot is ready; one offer in eight goes
  // to a random slot and is held until taken
  task automatic drive_dispatch();
    int s;
    int job;
    int ready_slots[$];
    if (disp_valid != '0 || pending.size() == 0) return;
    if (pending_slot[0] >= 0) begin
      s = pending_slot[0];
    end else if ($urandom_range(0, 7) == 0) begin
      s = $urandom_range(0, NumSlots - 1);
      if (!disp_ready[s]) n_blind++;
    end else begin
      for (int i = 0; i < NumSlots; i++) if (disp_ready[i]) ready_slots.push_back(i);
      if (ready_slots.size() == 0) return;
      s = ready_slots[$urandom_range(0, ready_slots.size()-1)];
    end
    job = -1;
    // Half the time an abandoned id goes out again as soon as it is free
    if (reuse_ids.size() > 0 && $urandom_range(0, 1) == 0) begin
      int j;
      j = reuse_ids[0];
      if (id_taken[j]) begin
        void'(reuse_ids.pop_front());
      end else if (!jobs_held[j] && $time >= id_free_at[j] &&
                   !(abandon_valid && int'(abandon_job) == j)) begin
        void'(reuse_ids.pop_front());
        job = j;
        n_reused++;
        if ($time - id_abandoned_at[j] < reuse_gap_min) reuse_gap_min = $time - id_abandoned_at[j];
      end
    end
    for (int k = 0; k < NumJobs && job < 0; k++) begin
      int j;
      j = (id_next + k) % NumJobs;
      if (!id_taken[j] && !jobs_held[j] && $time >= id_free_at[j] &&
          !(abandon_valid && int'(abandon_job) == j)) begin
        job = j;
      end
    end
    if (job < 0) return;
    id_next = (job + 1) % NumJobs;
    bind_job(pending[0], job);
    disp          = pending[0].disp;
    disp_list     = pending[0].list;
    disp_valid[s] = 1'b1;
  endtask

  task automatic on_dispatch(int s);
    lane_blk_c b;
    b = pending.pop_front();
    void'(pending_slot.pop_front());
    b.slot       = s;
    b.disp_time  = $time;
    b.slot_index = slot_dispatches[s]++;
    foreach (slot_blocks[s][i]) begin
      if (slot_blocks[s][i].outcome == OutcomeLive && !slot_blocks[s][i].handed_off) begin
        n_two_in_slot++;
        break;
      end
    end
    slot_blocks[s].push_back(b);
    rd_order[s].push_back(b);
    live.push_back(b);
    all_blocks.push_back(b);
    n_dispatched++;
  endtask

  // ===========================================================================
  // Invariants, sampled between clock edges
  // ===========================================================================
  task automatic invariants();
    foreach (live[i]) begin
      if ($time > live[i].disp_time + Period) begin
        invariant(jobs_held[live[i].job], $sformatf(
                  "job %0d held from the cycle after its dispatch to its last result", live[i].job
                  ));
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      for (int i = slot_blocks[s].size() - 1; i >= 0; i--) begin
        lane_blk_c b;
        bit        gone;
        b = slot_blocks[s][i];
        gone = b.abandoned ? ($time > b.abandon_time + SlotDrain * Period) :
            b.empty ? b.handed_off : (b.last_issued &&
                                      $time > b.last_issue_time + SlotDrain * Period);
        if (gone || b.outcome == OutcomeReset) slot_blocks[s].delete(i);
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      int most;
      int running;
      bit busy;
      most    = 0;
      running = -1;
      busy    = 1'b0;
      foreach (slot_blocks[s][i]) begin
        lane_blk_c b;
        bit        counts;
        b = slot_blocks[s][i];
        if (b.empty) continue;
        if (b.abandoned) counts = !b.last_issued;
        else if (!b.last_issued) counts = 1'b1;
        else counts = $time < b.last_issue_time + SlotLeftSlack * Period + HalfPeriod;
        if (counts) begin
          busy = 1'b1;
          if (b.positions > most) most = b.positions;
        end
        if (!b.abandoned && b.first_issued && !b.last_issued && running < 0) begin
          running = b.positions - b.issued;
        end
      end
      idle_cycles[s] = busy ? 0 : idle_cycles[s] + 1;
      if (idle_cycles[s] > SlotLeftSlack) begin
        invariant(slot_left[s] == '0, $sformatf("slot %0d idle, slot_left_o %0d", s, slot_left[s]));
      end
      invariant(
          int'(slot_left[s]) <= most, $sformatf(
          "slot %0d slot_left_o %0d above the %0d positions of its blocks", s, slot_left[s], most));
      if (running >= 0) begin
        invariant(
            int'(slot_left[s]) + SlotLeftSlack >= running &&
                      int'(slot_left[s]) <= running + SlotLeftSlack,
            $sformatf(
            "slot %0d slot_left_o %0d, running block has %0d positions to issue",
            s,
            slot_left[s],
            running
            ));
      end
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================
  // Run until every block has ended and the lane holds no job, feeding
  // random blocks; returns early for a reset at cycle reset_at
  task automatic run_traffic(int feed, int max_cycles, int reset_at = -1);
    bit  disp_take   [NumSlots];
    bit  tile_take   [NumSlots];
    bit  rd_take;
    int  quiet;
    int  cyc;
    time stall_limit;
    drained       = 1'b0;
    quiet         = 0;
    last_end_time = $time;
    stall_limit   = 200000 * Period;
    for (cyc = 0; cyc < max_cycles; cyc++) begin
      if (cyc == reset_at) begin
        reset_in_traffic();
        return;
      end
      while (feed > 0 && pending.size() < 4) begin
        lane_blk_c b;
        b = make_block(0);
        plan_abandon(b);
        pending.push_back(b);
        pending_slot.push_back(-1);
        feed--;
      end
      if (feed == 0 && pending.size() == 0 && live.size() == 0 && disp_valid == '0 &&
          jobs_held == '0 && rd_busy[0] == 1'b0 && rd_busy[1] == 1'b0) begin
        quiet++;
        if (quiet > 50) begin
          drained = 1'b1;
          break;
        end
      end else begin
        quiet = 0;
      end
      if ($time > last_end_time + stall_limit) break;

      @(negedge clk);
      drive_backpressure();
      invariants();
      drive_abandon();
      drive_dispatch();
      for (int s = 0; s < NumSlots; s++) begin
        if (!tile_valid[s] && rd_busy[s] && $urandom_range(0, 3) != 0) present_tile(s);
      end

      // The reader takes a request once the slot's context is idle
      #1;
      rd_req_ready = rd_ready_draw && !(rd_req_valid && rd_busy[rd_req.slot]);
      #1;
      for (int s = 0; s < NumSlots; s++) begin
        disp_take[s] = disp_valid[s] && disp_ready[s];
        tile_take[s] = tile_valid[s] && tile_ready[s];
      end
      rd_take = rd_req_valid && rd_req_ready;

      @(posedge clk);
      for (int s = 0; s < NumSlots; s++) begin
        if (disp_take[s]) on_dispatch(s);
        if (tile_take[s]) begin
          lane_blk_c b;
          b = by_job[rd_job[s]];
          b.tiles_taken++;
        end
      end
      if (rd_take) on_read_request();
      #1;
      for (int s = 0; s < NumSlots; s++) begin
        if (disp_take[s]) disp_valid[s] = 1'b0;
        if (tile_take[s]) begin
          tile_valid[s] = 1'b0;
          if (tile[s].last) rd_busy[s] = 1'b0;
          rd_next[s]++;
        end
      end
    end
    abandon_valid = 1'b0;
    check(drained, $sformatf(
          "lane drains (stopped after %0d cycles, %0d blocks live, %0d pending, jobs held %h)",
          cyc,
          live.size(),
          pending.size(),
          jobs_held
          ));
  endtask

  // Reset in mid-traffic: ready outputs low in reset and in the first cycle
  // after it, and every record of the interrupted blocks is dropped
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(disp_ready == '0 && tile_ready == '0 && !rd_req_valid && !res_valid && !done_valid,
            "ready and valid outputs low in reset");
    end
    disp_valid    = '0;
    tile_valid    = '0;
    abandon_valid = 1'b0;
    rst_n         = 1'b1;
    #1;
    check(disp_ready == '0 && tile_ready == '0 && !rd_req_valid,
          "ready outputs low in the first cycle after reset");
    foreach (live[i]) begin
      live[i].outcome = OutcomeReset;
      n_lost_reset++;
    end
    foreach (pending[i]) if (pending[i].job >= 0) pending[i].outcome = OutcomeReset;
    pending.delete();
    pending_slot.delete();
    live.delete();
    finish_order.delete();
    res_order.delete();
    done_order.delete();
    late_pool.delete();
    reuse_ids.delete();
    for (int s = 0; s < NumSlots; s++) begin
      slot_blocks[s].delete();
      rd_order[s].delete();
      slot_dispatches[s] = 0;
      parity_base[s]     = -1;
      idle_cycles[s]     = 0;
      rd_busy[s]         = 1'b0;
    end
    for (int j = 0; j < NumJobs; j++) begin
      id_taken[j]   = 1'b0;
      id_free_at[j] = 0;
    end
    check(jobs_held == '0, "no job held after reset");
    check(u_lane.sv_free_pages == '1, "all survivor pages free after reset");
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  initial begin
    int  main_dispatched;
    int  main_checked;
    int  main_abandoned;
    int  count_base;
    time latency;
    ts_done            = 0;
    rst_n              = 1'b0;
    disp_valid         = '0;
    disp               = '0;
    disp_list          = '0;
    list_checked       = 0;
    rd_req_ready       = 1'b0;
    tile_valid         = '0;
    tile               = '0;
    rate_wr_valid      = 1'b0;
    rate_wr            = '0;
    abandon_valid      = 1'b0;
    abandon_job        = '0;
    res_ready          = 1'b0;
    done_ready         = 1'b0;
    allow_abandon      = 1'b1;
    turn_check         = 1'b0;
    turn_checked       = 0;
    turn_worst         = 0;
    bp_fixed           = 1'b0;
    bp_full            = 1'b0;
    rate_check         = 1'b0;
    rate_first_worst   = 0;
    rate_span_worst    = 0;
    rate_gap_worst     = 0;
    rate_spans         = 0;
    rate_gaps          = 0;
    last_blk_beat_time = 0;
    n_started          = 0;
    stall_until        = 0;
    both_queued_cycles = 0;
    aband_running      = 0;
    aband_zero_fill    = 0;
    aband_tb_offset    = '{default: 0};
    surv_pages_read    = 0;
    surv_pages_aband   = 0;
    surv_blocks_read   = 0;
    beats_checked      = 0;
    joint_checked      = 0;
    joint_q_nonzero    = 0;
    joint_zero_rho     = 0;
    bp_left            = 0;
    id_next            = 0;
    n_dispatched       = 0;
    n_checked          = 0;
    n_abandoned        = 0;
    n_lost_reset       = 0;
    n_late             = 0;
    n_blind            = 0;
    n_two_in_slot      = 0;
    n_reused           = 0;
    reuse_gap_min      = '1;
    aband_older        = 0;
    aband_younger      = 0;
    aband_alone        = 0;
    aband_traceback    = 0;
    aband_results      = 0;
    total_nz           = 0;
    aband_phase        = '{default: 0};
    for (int s = 0; s < NumSlots; s++) begin
      rd_busy[s]         = 1'b0;
      rd_job[s]          = 0;
      rd_next[s]         = 0;
      parity_base[s]     = -1;
      slot_dispatches[s] = 0;
      idle_cycles[s]     = 0;
    end
    for (int j = 0; j < NumJobs; j++) begin
      by_job[j]          = null;
      id_taken[j]        = 1'b0;
      id_free_at[j]      = 0;
      id_abandoned_at[j] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Rate tables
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

    // Two dense 32x32 blocks in both slots, then 32x32, 4x4 and 8x8 in slot 0,
    // then two transform-skip 32x32 blocks in both slots
    for (int i = 0; i < NumDirected; i++) begin
      lane_blk_c b;
      b = make_block((i < 4 || i == 6 || i == 7) ? 8 : (i == 4) ? 1 : (i == 5) ? 2 : 0,
                     i == 6 || i == 7);
      if (i >= 8) plan_abandon(b);
      pending.push_back(b);
      pending_slot.push_back((i == 1 || i == 7) ? 1 : (i < 7) ? 0 : -1);
    end

    // A dense 32x32 in slot 1, then a chain of 4x4 blocks in slot 0 that
    // finish while it holds the traceback
    pending.push_back(make_block(8));
    pending_slot.push_back(1);
    for (int i = 0; i < 6; i++) begin
      pending.push_back(make_block(1));
      pending_slot.push_back(0);
    end

    // A chain in slot 0 alternating method and transform skip
    for (int i = 0; i < 16; i++) begin
      pending.push_back(make_block(0, i % 4 == 3, i % 4));
      pending_slot.push_back(0);
    end

    // Random blocks back to back in both slots
    run_traffic(NumRandom, 3000000);
    main_dispatched = n_dispatched;
    main_checked    = n_checked;
    main_abandoned  = n_abandoned;
    check(main_checked + main_abandoned == main_dispatched, $sformatf(
          "%0d blocks dispatched, %0d checked and %0d abandoned",
          main_dispatched,
          main_checked,
          main_abandoned
          ));
    check(jobs_held == '0, "no job held after the lane drains");
    check(u_lane.sv_free_pages == '1, "all survivor pages free after the lane drains");

    // Reset in the middle of a batch, then a batch from reset
    for (int i = 0; i < 20; i++) begin
      pending.push_back(make_block(0));
      pending_slot.push_back(-1);
    end
    run_traffic(0, 3000000, 1500);
    count_base = n_checked + n_abandoned + n_lost_reset;
    check(count_base == n_dispatched, $sformatf(
          "%0d dispatched up to the reset, %0d checked, %0d abandoned, %0d lost to the reset",
          n_dispatched,
          n_checked,
          n_abandoned,
          n_lost_reset
          ));
    run_traffic(NumAfterReset, 3000000);
    check(n_checked + n_abandoned + n_lost_reset == n_dispatched, $sformatf(
          "%0d blocks dispatched after the reset, %0d ended",
          n_dispatched - count_base,
          n_checked + n_abandoned + n_lost_reset - count_base
          ));

    // One dense 16x16 block into an idle lane, timed from dispatch to its summary
    repeat (100) @(negedge clk);
    begin
      lane_blk_c b;
      b = make_block(4);
      pending.push_back(b);
      pending_slot.push_back(0);
      allow_abandon = 1'b0;
      bp_fixed      = 1'b1;
      run_traffic(0, 100000);
      check(b.outcome == OutcomeChecked, "dense 16x16 block checked");
      if (b.outcome == OutcomeChecked) begin
        latency = (b.done_time - b.disp_time) / Period;
        $display("dense 16x16 block in an idle lane: %0d cycles from dispatch to its summary",
                 latency);
      end
    end

    // A chain of dense 4x4 blocks in slot 0 of an idle lane
    turn_check = 1'b1;
    for (int s = 0; s < NumSlots; s++) turn_prev[s] = null;
    for (int i = 0; i < NumChain; i++) begin
      pending.push_back(make_block(1, 1'b0, i % 4));
      pending_slot.push_back(0);
    end
    run_traffic(0, 100000);
    turn_check = 1'b0;
    $display("4x4 chain: %0d block changes with the next tile offered, largest gap %0d turns",
             turn_checked, turn_worst);
    check(turn_checked >= NumChain / 2, $sformatf(
          "%0d of %0d block changes of the 4x4 chain had the next tile offered",
          turn_checked,
          NumChain - 1
          ));

    // Traceback rate with every output ready: a dense 32x32 in slot 1 with
    // 4x4 blocks of slot 0 queued behind it, dense 32x32 blocks finishing
    // together in both slots, then random blocks in both slots
    allow_abandon = 1'b0;
    bp_full       = 1'b1;
    rate_check    = 1'b1;
    pending.push_back(make_block(8));
    pending_slot.push_back(1);
    for (int i = 0; i < 6; i++) begin
      pending.push_back(make_block(1, 1'b0, i % 4));
      pending_slot.push_back(0);
    end
    for (int i = 0; i < 4; i++) begin
      pending.push_back(make_block(8, 1'b0, i % 4));
      pending_slot.push_back(i % 2);
    end
    for (int i = 0; i < 2; i++) begin
      pending.push_back(make_block(8, 1'b1));
      pending_slot.push_back(i % 2);
    end
    for (int i = 0; i < 60; i++) begin
      pending.push_back(make_block(0));
      pending_slot.push_back(-1);
    end
    run_traffic(0, 400000);
    rate_check = 1'b0;
    bp_full    = 1'b0;
    $display(
        "traceback rate: first beat at most %0d cycles after the hand-off of a block not queued",
        rate_first_worst);
    $display(
        "traceback rate: %0d queued blocks, first beat at most %0d cycles after the previous last",
        rate_gaps, rate_gap_worst);
    $display("traceback rate: %0d dense 32x32 blocks, last beat at most %0d cycles after the start",
             rate_spans, rate_span_worst);
    check(rate_spans >= 5 && rate_gaps > 0, $sformatf(
          "rate measured on %0d dense 32x32 blocks and %0d queued blocks", rate_spans, rate_gaps));

    // A dense 32x32 in slot 1 whose traceback stalls on the outputs for 600
    // cycles, and 4x4 blocks of slot 0 finishing behind it until both entries
    // of slot 0 hold finished blocks
    begin
      lane_blk_c b;
      int        queued_base;
      queued_base    = both_queued_cycles;
      b              = make_block(8);
      b.stall_cycles = 600;
      pending.push_back(b);
      pending_slot.push_back(1);
      // The chain runs through the 32x32's loop, about 34 cycles a block
      for (int i = 0; i < 76; i++) begin
        pending.push_back(make_block(1, 1'b0, i % 4));
        pending_slot.push_back(0);
      end
      run_traffic(0, 400000);
      $display("traceback stalled: both entries of a slot queued for %0d cycles",
               both_queued_cycles - queued_base);
      check(both_queued_cycles > queued_base,
            "both entries of a slot wait for the stalled traceback");
    end

    // Abandons of dense 32x32 blocks at set cycles after their hand-off, each
    // with a dense 8x8 starting in the other slot
    allow_abandon = 1'b1;
    begin
      int waits[8] = '{0, 1, 2, 3, 5, 40, 100, 0};
      foreach (waits[i]) begin
        lane_blk_c b;
        b            = make_block(8, 1'b0, i % 4);
        b.plan_phase = PlanBackEnd;
        b.plan_wait  = waits[i];
        pending.push_back(b);
        pending_slot.push_back(i % 2);
        pending.push_back(make_block(2));
        pending_slot.push_back(1 - i % 2);
      end
    end
    run_traffic(0, 400000);

    // Abandons of dense 32x32 blocks, with and without transform skip, at
    // each cycle from the traceback's start across its first reads, each
    // with a dense 8x8 starting in the other slot on the pages returned
    for (int i = 0; i < 14; i++) begin
      lane_blk_c b;
      b            = make_block(8, i >= 7, i % 4);
      b.plan_phase = PlanTraceback;
      b.plan_count = i % 7;
      b.plan_wait  = (i % 7 == 0) ? 0 : i % 7 - 1;
      pending.push_back(b);
      pending_slot.push_back(i % 2);
      pending.push_back(make_block(2));
      pending_slot.push_back(1 - i % 2);
    end
    run_traffic(0, 400000);
    $display("abandons timed from the traceback start, by cycle: %0d %0d %0d %0d %0d %0d %0d",
             aband_tb_offset[0], aband_tb_offset[1], aband_tb_offset[2], aband_tb_offset[3],
             aband_tb_offset[4], aband_tb_offset[5], aband_tb_offset[6]);
    for (int k = 0; k < 7; k++) begin
      check(aband_tb_offset[k] > 0, $sformatf("abandon %0d cycles after the traceback start", k));
    end
    $display(
        "survivor pages: %0d freed by their last read, %0d by an abandon, %0d blocks read whole",
        surv_pages_read, surv_pages_aband, surv_blocks_read);
    check(surv_pages_read > 0 && surv_pages_aband > 0 && surv_blocks_read > 0, $sformatf(
          "survivor pages freed by reads (%0d) and by abandons (%0d)",
          surv_pages_read,
          surv_pages_aband
          ));
    $display("abandons: %0d of a block in traceback, %0d blocks completed with zero beats",
             aband_running, aband_zero_fill);
    check(aband_running >= 4 && aband_zero_fill >= 2, $sformatf(
          "%0d abandons in a running traceback, %0d blocks completed with zero beats",
          aband_running,
          aband_zero_fill
          ));

    // Every block started is checked, abandoned or lost to the reset; an
    // abandoned block that sent a beat sent its whole block
    begin
      int ended       [4] = '{0, 0, 0, 0};
      int started = 0;
      foreach (all_blocks[i]) begin
        lane_blk_c b;
        b = all_blocks[i];
        check(b.outcome != OutcomeLive, $sformatf("job %0d, serial %0d, ended", b.job, b.serial));
        if (b.started) begin
          started++;
          ended[int'(b.outcome)]++;
        end
        if (b.abandoned && b.beats > 0 && b.outcome != OutcomeReset) begin
          check(b.beats_done, $sformatf(
                "abandoned job %0d sent %0d beats of %0d", b.job, b.beats, 2 * b.num_cg));
        end
      end
      $display("%0d blocks started: %0d checked, %0d abandoned, %0d lost to the reset", n_started,
               ended[OutcomeChecked], ended[OutcomeAbandoned], ended[OutcomeReset]);
      check(
          started == n_started && ended[OutcomeLive] == 0 &&
                ended[OutcomeChecked] + ended[OutcomeAbandoned] + ended[OutcomeReset] == n_started,
          $sformatf("%0d blocks started, every one accounted for", n_started));
      check(all_blocks.size() == n_dispatched, $sformatf(
            "%0d blocks dispatched, %0d tracked", n_dispatched, all_blocks.size()));
    end

    repeat (300) @(negedge clk);
    check(jobs_held == '0, "no job held at the end");
    check(u_lane.sv_free_pages == '1, "all survivor pages free at the end");
    check(ts_done >= 10, $sformatf("%0d transform-skip blocks done", ts_done));
    check(
        aband_phase[PlanBeforeTile] > 0 && aband_phase[PlanPositions] > 0 &&
              aband_phase[PlanAfterLast] > 0 && aband_phase[PlanBackEnd] > 0,
        "abandons before the first tile, in the positions, after the last and after traceback");
    check(n_two_in_slot > 0, $sformatf(
          "%0d dispatches into a slot that still held a block", n_two_in_slot));
    check(aband_older > 0 && aband_younger > 0, $sformatf(
          "abandons of the older (%0d) and the younger (%0d) block of a slot",
          aband_older,
          aband_younger
          ));
    $display("%0d nonzero levels, %0d transform-skip blocks checked", total_nz, ts_done);
    $display("%0d blocks dispatched, %0d checked, %0d abandoned, %0d lost to the reset",
             n_dispatched, n_checked, n_abandoned, n_lost_reset);
    $display("main run: %0d dispatched, %0d checked, %0d abandoned", main_dispatched, main_checked,
             main_abandoned);
    $display("abandons: %0d before the first tile, %0d in the positions, %0d after the last",
             aband_phase[PlanBeforeTile], aband_phase[PlanPositions], aband_phase[PlanAfterLast]);
    $display("abandons: %0d after the traceback hand-off, %0d of a job that had left",
             aband_phase[PlanBackEnd], n_late);
    $display(
        "abandons: %0d of the older block of a slot, %0d of the younger, %0d alone, %0d in traceback",
        aband_older, aband_younger, aband_alone, aband_traceback);
    $display("%0d results of abandoned blocks after the abandon", aband_results);
    $display("%0d dispatches into a slot that still held a block, %0d offers to a busy slot",
             n_two_in_slot, n_blind);
    $display(
        "%0d abandoned ids dispatched again as soon as free, %0d cycles after the abandon at least",
        n_reused, reuse_gap_min / Period);
    check(n_reused > 0, $sformatf("%0d abandoned ids dispatched again", n_reused));
    $display("%0d blocks had their decided beats checked", beats_checked);
    $display("%0d per-cycle invariant failures", invariant_fails);
    $display("%0d candidate weights checked against the scaling list", list_checked);
    check(list_checked > 1000, $sformatf("%0d candidate weights checked", list_checked));
    $display(
        "%0d joint blocks checked, %0d with Q nonzero, %0d positions with c' = 0 and rho nonzero",
        joint_checked, joint_q_nonzero, joint_zero_rho);
    check(joint_checked > 100 && joint_q_nonzero > 50 && joint_zero_rho > 1000, $sformatf(
          "%0d joint blocks checked", joint_checked));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
