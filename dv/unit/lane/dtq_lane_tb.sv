// =============================================================================
// dtq_lane_tb.sv : unit testbench of one lane, all methods
// =============================================================================

`timescale 1ns / 1ps

module dtq_lane_tb;
  import dtq_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int NumBlocks = 150;
  localparam int Timeout = 300000;
  localparam int MaxPos = 1024;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                            clk;
  logic                            rst_n;
  logic             [NumSlots-1:0] disp_valid;
  logic             [NumSlots-1:0] disp_ready;
  dtq_dispatch_t                   disp;
  logic                            rd_req_valid;
  logic                            rd_req_ready;
  dtq_rd_req_t                     rd_req;
  logic             [NumSlots-1:0] tile_valid;
  logic             [NumSlots-1:0] tile_ready;
  dtq_tile_t        [NumSlots-1:0] tile;
  logic                            rate_wr_valid;
  dtq_rate_wr_t                    rate_wr;
  logic                            abandon_valid;
  logic             [  JobIdW-1:0] abandon_job;
  logic             [ NumJobs-1:0] jobs_held;
  logic                            res_valid;
  logic                            res_ready;
  dtq_result_tile_t                res;
  logic                            done_valid;
  logic                            done_ready;
  dtq_blk_done_t                   done;

  dtq_lane #(
      .LaneId(2)
  ) u_lane (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .disp_valid_i   (disp_valid),
      .disp_ready_o   (disp_ready),
      .disp_i         (disp),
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
  int dbg_serial = -1;
  int serial_next = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL %s", what);
    end
  endtask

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
      nc = lane_ts_coded(start, cx - 1, cy) + lane_ts_coded(start, cx, cy - 1);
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
        gp = 16 * c + n;
        x = 4 * cx + ScanX[n];
        y = 4 * cy + ScanY[n];
        sign = (b.coef[gp] < 0) ? -1 : 1;
        zero_sum = sat_cost(zero_sum + b.dzero[gp]);
        zero_all &= b.zero_ok[gp];

        // Candidates by magnitude, smallest first
        count = 0;
        if (b.zero_ok[gp]) begin
          cand[count] = 0;
          distortion[count] = b.dzero[gp];
          count++;
        end
        for (int p = 0; p < 2; p++) begin
          if (b.cv[gp][p] && b.cl[gp][p] != 0) begin
            cand[count] = b.cl[gp][p];
            distortion[count] = b.cd[gp][p];
            if (count > 0 && cand[count-1] > cand[count]) begin
              cand[count] = cand[count-1];
              distortion[count] = distortion[count-1];
              cand[count-1] = b.cl[gp][p];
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
          next = s;
          next.level[x][y] = sign * cand[best];
          if (n == 15) next.coded[cx][cy] = 1'b1;
        end
        next.cost = best_cost;
        s = next;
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
  blk_c          pending              [      $];
  dtq_dispatch_t pending_d            [      $];
  int            pending_slot         [      $];
  blk_c          by_job               [NumJobs];
  dtq_dispatch_t disp_rec             [NumJobs];
  int            method_of            [NumJobs];
  int            tiles_seen           [NumJobs];
  int            res_level            [NumJobs] [MaxPos];
  int            blocks_done;
  int            total_nz;
  int            pending_count;
  int            first_done;
  bit            allow_abandon = 1'b1;
  longint        lat_start;
  int            aband_count;
  int            aband_done;
  blk_c          live                 [      $];
  // Next position each block must issue, by block serial
  int            next_gp              [int];
  int            ts_done;

  function automatic void make_block(int job, int force_cgs, output blk_c b,
                                     output dtq_dispatch_t d, input bit force_ts = 1'b0);
    int sizes[4] = '{1, 2, 4, 8};
    int idx;
    int meth;
    bit ts;
    b         = new();
    b.job     = job;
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
    meth = $urandom_range(0, 3);
    ts   = force_ts || (force_cgs == 0 && $urandom_range(0, 4) == 0);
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
    for (int i = 0; i < 16 * b.num_cg; i++) begin
      int r;
      r = $urandom_range(0, 99);
      b.coef[i] = (r < 50) ? 0 : (r < 80) ?
          $urandom_range(0, 300) : (r < 97) ? $urandom_range(0, 1500) : $urandom_range(0, 20000);
      if ($urandom_range(0, 1)) b.coef[i] = -b.coef[i];
      if (b.empty) b.coef[i] = 0;
    end
    d                          = '0;
    d.job                      = JobIdW'(job);
    d.params.hdr.tag           = TagW'(job + 100);
    d.params.hdr.method        = dtq_method_e'(meth);
    d.params.hdr.comp          = b.chroma ? CompCb : CompY;
    d.params.hdr.intra         = $urandom_range(0, 1);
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
    b.ts              = ts;
    next_gp[b.serial] = ts ? 0 : 16 * b.last_cg + 15;
  endfunction

  // Capture the candidate records, which the reference needs
  always @(posedge clk) begin
    if (rst_n && u_lane.cg_out_valid) begin
      dtq_cand_rec_t r;
      blk_c          b;
      int            gp;
      r = u_lane.cg_out;
      b = by_job[r.job];
      gp = int'(r.scan_pos);
      b.zero_ok[gp] = r.zero_ok;
      b.dzero[gp] = longint'(r.dist_zero);
      b.qzero[gp] = int'($signed(r.qerr_zero));
      b.weight[gp] = int'(r.weight);
      for (int p = 0; p < 2; p++) begin
        b.cv[gp][p]  = r.cand[0][p].valid;
        b.cl[gp][p]  = int'(r.cand[0][p].level);
        b.cd[gp][p]  = longint'(r.cand[0][p].cost);
        b.cq[gp][p]  = int'($signed(r.cand[0][p].qerr));
        b.cv1[gp][p] = r.cand[1][p].valid;
        b.cl1[gp][p] = int'(r.cand[1][p].level);
        b.cd1[gp][p] = longint'(r.cand[1][p].cost);
      end
      b.rshift = int'($signed(u_lane.u_rate_est.cfg_q[r.slot].rate_shift));
      check(int'($signed(r.coef)) == b.coef[gp], $sformatf(
            "job %0d pos %0d coefficient order", r.job, gp));
      check_issue_order(b, r);
    end
  end

  // Transform skip issues forward over the whole region, other blocks from
  // scan index 15 of their last possible CG down to position 0
  task automatic check_issue_order(blk_c b, dtq_cand_rec_t r);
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

  // Result tiles
  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      blk_c b;
      int   c;
      b = by_job[res.job];
      c = -1;
      for (int i = 0; i < b.num_cg; i++) begin
        if (b.cg_x[i] == int'(res.cg_x) && b.cg_y[i] == int'(res.cg_y)) c = i;
      end
      check(c >= 0 && (res.lane == 3'd2 || b.abandoned), $sformatf("job %0d tile position", res.job
            ));
      for (int n = 0; n < 16 && c >= 0; n++) begin
        res_level[res.job][16*c+n] = int'($signed(res.level[4*ScanY[n]+ScanX[n]]));
      end
      tiles_seen[res.job]++;
      check(tiles_seen[res.job] <= b.num_cg, $sformatf("job %0d extra tile", res.job));
      finish_block(int'(res.job));
    end
  end

  // Block summary and tiles leave on separate ports; a block is checked once
  // both have arrived, against the reference run on the captured candidates
  int done_nz  [NumJobs];
  bit done_seen[NumJobs];

  task automatic finish_block(int job);
    blk_c b;
    int   nz;
    b = by_job[job];
    if (!done_seen[job] || (!b.abandoned && tiles_seen[job] < b.num_cg)) return;
    if (b.abandoned) begin
      aband_done++;
    end else begin
      if (!b.empty) begin
        check(next_gp[b.serial] == (b.ts ? 16 * b.num_cg : -1), $sformatf(
              "job %0d every position issued, next %0d", job, next_gp[b.serial]));
      end
      if (b.ts) ts_done++;
      if (!b.empty && b.ts) lane_ts_model(b);
      else if (!b.empty && b.dq) run_model_dq(b);
      else if (!b.empty && !b.ts) run_model(b);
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
      total_nz += nz;
      blocks_done++;
    end
    tiles_seen[job] = 0;
    done_seen[job]  = 1'b0;
    b.finished      = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      check(!done_seen[done.job], $sformatf("job %0d second summary", done.job));
      done_seen[done.job] = 1'b1;
      done_nz[done.job]   = int'(done.nonzero);
      finish_block(int'(done.job));
    end
  end

  function automatic bit dispatched_job(blk_c b);
    foreach (pending[i]) if (pending[i] == b) return 1'b0;
    return 1'b1;
  endfunction

  // ===========================================================================
  // CG reader model
  // ===========================================================================
  int rd_queue[NumSlots] [$];
  int rd_job  [NumSlots];
  int rd_next [NumSlots];
  bit rd_busy [NumSlots];

  task automatic present_tile(int s);
    blk_c b;
    int   c;
    bit   forward;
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
        tile[s].coef[4*ScanY[n]+ScanX[n]]   = CoefW'(b.coef[16*c+n]);
        tile[s].weight[4*ScanY[n]+ScanX[n]] = WeightW'(16);
      end
    end
    tile_valid[s] = 1'b1;
  endtask

  // Run until target blocks are done, or reset at cycle reset_at
  task automatic run_traffic(int target, int reset_at, int min_cycles = 0);
    bit disp_take[NumSlots];
    bit tile_take[NumSlots];
    for (int cyc = 0; cyc < Timeout && (blocks_done < target || cyc < min_cycles); cyc++) begin
      if (cyc == reset_at) begin
        reset_in_traffic();
        return;
      end
      @(negedge clk);
      pending_count = pending.size();
      res_ready    = ($urandom_range(0, 9) != 0);
      done_ready   = ($urandom_range(0, 3) != 0);
      rd_req_ready = ($urandom_range(0, 2) != 0);
      abandon_valid = 1'b0;

      // Random abandon of a dispatched block that has not finished
      while (live.size() > 0 && live[0].finished) void'(live.pop_front());
      if (allow_abandon && live.size() > 0 && $urandom_range(0, 399) == 0) begin
        int e;
        e = $urandom_range(0, live.size() - 1);
        if (!live[e].finished && !live[e].abandoned && dispatched_job(
                live[e]
            ) && live[e].serial >= 6) begin
          live[e].abandoned = 1'b1;
          abandon_valid = 1'b1;
          abandon_job = JobIdW'(live[e].job);
          blocks_done++;
          aband_count++;
        end
      end

      // Dispatch in order to either slot; a job id is reused only when free
      if (disp_valid == '0 && pending.size() > 0 && !jobs_held[pending[0].job]) begin
        int s;
        s = (pending_slot[0] >= 0) ? pending_slot[0] : $urandom_range(0, 1);
        by_job[pending[0].job] = pending[0];
        if (live.size() == 0 || live[$] != pending[0]) live.push_back(pending[0]);
        disp_valid[s] = 1'b1;
        disp = pending_d[0];
      end

      // Tiles of each slot, with random gaps
      for (int s = 0; s < NumSlots; s++) begin
        if (!tile_valid[s] && rd_busy[s] && $urandom_range(0, 3) != 0) begin
          present_tile(s);
        end
      end

      #1;
      // Handshakes of this cycle
      for (int s = 0; s < NumSlots; s++) begin
        disp_take[s] = disp_valid[s] && disp_ready[s];
        tile_take[s] = tile_valid[s] && tile_ready[s];
        if (disp_take[s]) begin
          void'(pending.pop_front());
          void'(pending_d.pop_front());
          void'(pending_slot.pop_front());
        end
      end
      if (rd_req_valid && rd_req_ready) begin
        rd_busy[rd_req.slot] = 1'b1;
        rd_job[rd_req.slot]  = int'(rd_req.job);
        rd_next[rd_req.slot] = 0;
        check(
            rd_req.info.last_cg == CgIdxW'(by_job[rd_req.job].last_cg) || by_job[rd_req.job].empty,
            "read request info");
      end
      @(posedge clk);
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
    pending.delete();
    pending_d.delete();
    pending_slot.delete();
    live.delete();
    rd_busy = '{0, 0};
    for (int j = 0; j < NumJobs; j++) begin
      tiles_seen[j] = 0;
      done_seen[j]  = 1'b0;
    end
    check(jobs_held == '0, "no job held after reset");
    check(u_lane.sv_free_pages == '1, "all survivor pages free after reset");
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  initial begin
    bit disp_take[NumSlots];
    bit tile_take[NumSlots];
    ts_done       = 0;
    rst_n         = 1'b0;
    disp_valid    = '0;
    disp          = '0;
    rd_req_ready  = 1'b0;
    tile_valid    = '0;
    tile          = '0;
    rate_wr_valid = 1'b0;
    rate_wr       = '0;
    abandon_valid = 1'b0;
    abandon_job   = '0;
    res_ready     = 1'b0;
    done_ready    = 1'b0;
    blocks_done   = 0;
    rd_busy       = '{0, 0};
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
          rate_tab[bk][r][e] = (bk == 0) ? $urandom_range(0, 1500) : 256 * $urandom_range(0, 3);
          rate_wr.data[16*e+:16] = 16'(rate_tab[bk][r][e]);
        end
      end
    end
    @(negedge clk);
    rate_wr_valid = 1'b0;

    for (int i = 0; i < NumBlocks; i++) begin
      blk_c          b;
      dtq_dispatch_t d;
      // Two dense 32x32 blocks in both slots, then 32x32, 4x4 and 8x8 in slot 0,
      // then two transform-skip 32x32 blocks in both slots
      make_block(i % NumJobs, (i < 4 || i == 6 || i == 7) ? 8 : (i == 4) ? 1 : (i == 5) ? 2 : 0, b,
                 d, i == 6 || i == 7);
      pending.push_back(b);
      pending_d.push_back(d);
      pending_slot.push_back((i == 1 || i == 7) ? 1 : (i < 7) ? 0 : -1);
    end

    run_traffic(NumBlocks, -1, 0);
    first_done = blocks_done;

    // Reset in the middle of a second batch, then a third batch from reset
    for (int i = 0; i < 20; i++) begin
      blk_c          b;
      dtq_dispatch_t d;
      make_block(i % NumJobs, 0, b, d);
      pending.push_back(b);
      pending_d.push_back(d);
      pending_slot.push_back(-1);
    end
    run_traffic(NumBlocks + 20, 1500);
    blocks_done = 0;
    for (int i = 0; i < 40; i++) begin
      blk_c          b;
      dtq_dispatch_t d;
      make_block(i % NumJobs, 0, b, d);
      pending.push_back(b);
      pending_d.push_back(d);
      pending_slot.push_back(-1);
    end
    run_traffic(40, -1, 400);
    check(blocks_done == 40, $sformatf("%0d of 40 blocks done after reset", blocks_done));

    // One dense 16x16 block into an idle lane, timed from dispatch to its summary
    repeat (100) @(negedge clk);
    begin
      blk_c          b;
      dtq_dispatch_t d;
      make_block(3, 4, b, d);
      pending.push_back(b);
      pending_d.push_back(d);
      pending_slot.push_back(0);
      allow_abandon = 1'b0;
      lat_start = $time;
      run_traffic(41, -1);
      $display("dense 16x16 block in an idle lane: %0d cycles from dispatch to its summary",
               ($time - lat_start) / (2 * HalfPeriod));
      // Keep the reader model running while abandoned blocks drain
      run_traffic(41, -1, 400);
    end

    abandon_valid = 1'b0;
    repeat (300) @(negedge clk);
    check(first_done == NumBlocks, $sformatf("%0d of %0d blocks done", first_done, NumBlocks));
    check(jobs_held == '0, "no job held at the end");
    check(u_lane.sv_free_pages == '1, "all survivor pages free at the end");
    $display("%0d nonzero levels in %0d blocks", total_nz, blocks_done);
    check(ts_done >= 10, $sformatf("%0d transform-skip blocks done", ts_done));
    $display("%0d transform-skip blocks done", ts_done);
    if (first_done != NumBlocks || blocks_done != 41) begin
      $display(
          "stuck: slots %0d %0d tb run %b rows %0d q %0d pend %0d beat_v %b beat_r %b gd_tile %b deq_in_r %b res_v %b done_v %b held %h",
          u_lane.state_q[0], u_lane.state_q[1], u_lane.u_traceback.run_q,
          u_lane.u_traceback.rows_left_q, u_lane.u_traceback.queue_valid_q, pending_count,
          u_lane.beat_valid, u_lane.beat_ready, u_lane.gd_tile_valid, u_lane.gd_tile_ready,
          res_valid, done_valid, jobs_held);
      $display("tb quarter %0d total %0d first_pending %b", u_lane.u_traceback.quarter_q,
               u_lane.u_traceback.total_q, u_lane.u_traceback.first_pending);
    end
    $display("%0d blocks abandoned, %0d of them still left the back end", aband_count, aband_done);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
