// =============================================================================
// tb_cand_gen.sv : candidate generator self-checking testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_cand_gen;
  import dtq_pkg::*;

  localparam int CandLatency = 10;

  logic              clk;
  logic              rst_n;
  dtq_dispatch_t     setup;
  logic              in_valid;
  logic              in_ready;
  dtq_cand_in_t      in_coef;
  dtq_scaling_list_t in_list;
  logic              out_valid;
  dtq_cand_rec_t     out_rec;

  dtq_cand_gen dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .setup_i    (setup),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_coef),
      .in_list_i  (in_list),
      .out_valid_o(out_valid),
      .out_o      (out_rec)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model, written from the specification
  // ---------------------------------------------------------------------------
  int level_scale[2][6] = '{'{40, 45, 51, 57, 64, 72}, '{57, 64, 72, 80, 90, 102}};

  function automatic int floor_log2(longint unsigned x);
    int n;
    n = 0;
    while ((x >> (n + 1)) != 0) n++;
    return n;
  endfunction

  function automatic longint unsigned shl48(longint unsigned x, int s);
    longint unsigned limit;
    limit = (64'd1 << 48) - 1;
    if (s >= 0) begin
      if (x == 0) return 0;
      if (s >= 48 || floor_log2(x) + s >= 48) return limit;
      return x << s;
    end
    if (-s >= 64) return 0;
    if ((x >> (-s)) > limit) return limit;
    return x >> (-s);
  endfunction

  // Joint value in 64ths, xq = 64 c' + jr (jr = 32 rho in mode 2, round(64 rho / 5) in
  // modes 1 and 3, 0 for an ordinary job)
  function automatic longint xq_ref(dtq_dispatch_t d, dtq_cand_in_t c);
    int rho, rho_mag, jr;
    rho     = int'(c.rho);
    rho_mag = (rho < 0) ? -rho : rho;
    case (d.params.hdr.joint)
      JointMode2:             jr = 32 * rho_mag;
      JointMode1, JointMode3: jr = (128 * rho_mag + 5) / 10;
      default:                jr = 0;
    endcase
    if (rho < 0) jr = -jr;
    return 64 * longint'(c.coef) + longint'(jr);
  endfunction

  function automatic int cost_point_ref(dtq_dispatch_t d);
    int lm, lr, fb;
    longint unsigned bound;
    bound = longint'(d.info.max_mag) + ((d.params.hdr.joint != JointNone) ? 1 : 0);
    lm = (bound == 0) ? 0 : floor_log2(bound) + 1;
    lr = ((d.params.hdr.log2w > 5) ? 5 : int'(d.params.hdr.log2w)) +
         ((d.params.hdr.log2h > 5) ? 5 : int'(d.params.hdr.log2h));
    fb = 29 - lr - 2 * lm - int'(d.params.q.inv_lambda_exp);
    if (fb < 0) fb = 0;
    if (fb > 24) fb = 24;
    return fb;
  endfunction

  // List weight of a position: 16 for transform skip and id 31, else the matrix entry at
  // (x * 2^ls / 2^lw, y * 2^ls / 2^lh), with the DC value at (0, 0) for ids 14 to 27
  function automatic int list_weight_ref(dtq_dispatch_t d, dtq_scaling_list_t l, dtq_cand_in_t c);
    int id, ls, column, row;
    id = int'(d.params.hdr.scaling_id);
    if (d.params.hdr.ts || id >= 28) return 16;
    ls = (id < 2) ? 1 : ((id < 8) ? 2 : 3);
    if (id >= 14 && c.pos_x == 0 && c.pos_y == 0) return int'(l.dc);
    column = (int'(c.pos_x) << ls) >> d.params.hdr.log2w;
    row    = (int'(c.pos_y) << ls) >> d.params.hdr.log2h;
    return int'(l.weight[8*row+column]);
  endfunction

  // A weight of 0 counts as 1
  function automatic longint unsigned weight_ref(dtq_dispatch_t d, dtq_scaling_list_t l,
                                                 dtq_cand_in_t c);
    int w;
    w = list_weight_ref(d, l, c);
    return (w == 0) ? 1 : longint'(w);
  endfunction

  // Effective method: transform skip is never DQ, and its DQ and SDH jobs run as RDOQ
  function automatic int mode_ref(dtq_dispatch_t d);
    if (d.params.hdr.method == MethodDz) return 0;
    if (d.params.hdr.ts) return 1;
    return d.params.q.dq ? 2 : 1;
  endfunction

  // Candidates of x = |xq| / 64 (on_x), or of |c| by the rule that ordinary jobs had
  // before joint values, which must give the same record for them
  function automatic dtq_cand_rec_t reference(dtq_dispatch_t d, dtq_scaling_list_t l,
                                              dtq_cand_in_t c, bit on_x = 1'b1);
    dtq_cand_rec_t r;
    longint unsigned mag, w, sw, m_recip, v, wn, sp, d2, dc, levels[2][2], recon[2][2];
    longint unsigned num, den;
    longint diff, xq;
    int sv, fb, mode, g, mq, shd, ka, frac;
    bit valid[2][2];
    r            = '0;
    r.slot       = c.slot;
    r.parity     = c.parity;
    r.job        = c.job;
    r.setup_step = c.setup_step;
    r.blk_first  = c.blk_first;
    r.scan_pos   = c.scan_pos;
    r.pos_x      = c.pos_x;
    r.pos_y      = c.pos_y;
    r.cg_first   = c.cg_first;
    r.cg_last    = c.cg_last;
    r.blk_last   = c.blk_last;
    r.coef       = c.coef;
    r.rho        = c.rho;
    r.weight     = 8'(list_weight_ref(d, l, c));
    fb           = cost_point_ref(d);
    g            = d.params.q.gamma;
    mq           = d.params.q.rem_m;
    xq           = on_x ? xq_ref(d, c) : longint'(c.coef);
    frac         = on_x ? 6 : 0;
    mag          = (xq < 0) ? longint'(-xq) : longint'(xq);
    w            = weight_ref(d, l, c);
    sw           = floor_log2(w);
    m_recip      = (((64'd1 << (19 + sw)) / w) * ((64'd1 << 24) / level_scale[g][mq])) >> 14;
    sv           = 17 + int'(sw) + int'(d.params.q.shift_p) - int'(d.params.q.bd_shift);
    v            = (mag * m_recip) >> (sv + frac);
    if (v > (64'd1 << 29) - 1) v = (64'd1 << 29) - 1;
    mode = mode_ref(d);
    // Exact x = num / den in steps, scaled by 2^10
    num  = mag << (10 + int'(d.params.q.bd_shift) - int'(d.params.q.shift_p));
    den  = (longint'(1) << frac) * w * longint'(level_scale[g][mq]);
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        valid[q][p]  = 1'b0;
        levels[q][p] = 0;
        recon[q][p]  = 0;
      end
    end
    r.zero_ok = 1'b1;
    if (mode == 0) begin
      ka = int'((num + 2 * longint'(d.params.q.dz_offset) * den) / (1024 * den));
      if (on_x && ka != int'((v + 8 * longint'(d.params.q.dz_offset)) >> 12) && ka <= 32767)
        exact_ups++;
      if (ka > 32767) ka = 32767;
      if (ka >= 1) begin
        valid[0][ka%2]  = 1'b1;
        levels[0][ka%2] = ka;
        recon[0][ka%2]  = ka;
        r.zero_ok       = 1'b0;
      end
    end else if (mode == 1) begin
      ka = int'((num + 512 * den) / (1024 * den));
      if (on_x && ka != int'((v + 2048) >> 12) && ka <= 32767) exact_ups++;
      if (ka < 32767 && (ka - int'((v + 2048) >> 12)) inside {[-32768 : -1], [2 : 32768]}) begin
        $display("FAIL index from v more than one below the exact index");
        failed++;
      end
      if (ka > 32767) ka = 32767;
      for (int l = ka - 1; l <= ka; l++) begin
        if (l >= 1) begin
          valid[0][l%2]  = 1'b1;
          levels[0][l%2] = l;
          recon[0][l%2]  = l;
        end
      end
    end else begin
      for (int q = 0; q < 2; q++) begin
        ka = int'((q == 0) ? (num / (2048 * den)) : ((num + 1024 * den) / (2048 * den)));
        if (on_x && ka != int'((q == 0) ? (v >> 13) : ((v + 4096) >> 13)) && ka <= 32766)
          exact_ups++;
        if (ka > 32766) ka = 32766;
        for (int k = ka; k <= ka + 1; k++) begin
          if (k >= 1) begin
            valid[q][k%2]  = 1'b1;
            levels[q][k%2] = k;
            recon[q][k%2]  = (q == 0) ? 2 * k : 2 * k - 1;
          end
        end
      end
    end
    wn  = w << (7 - sw);
    sp  = (wn * wn * longint'(d.params.q.dist_scale_mant)) >> 16;
    shd = 2 * int'(sw) + int'(d.params.q.dist_scale_exp) + fb - 10;
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        if (valid[q][p]) begin
          diff = longint'(v) - longint'(recon[q][p] << 12);
          dc   = (diff < 0) ? longint'(-diff) : longint'(diff);
          if (dc > 16383) dc = 16383;
          d2                 = (dc * dc) >> 12;
          r.cand[q][p].valid = 1'b1;
          r.cand[q][p].level = 15'(levels[q][p]);
          r.cand[q][p].cost  = 48'(shl48(d2 * sp, shd));
          r.cand[q][p].qerr  = 16'((diff > 32767) ? 32767 : ((diff < -32768) ? -32768 : diff));
        end
      end
    end
    r.dist_zero = 48'(shl48(
        mag * mag * longint'(d.params.q.inv_lambda_mant),
        int'(d.params.q.inv_lambda_exp) + fb - 2 * frac
    ));
    r.qerr_zero = 16'((v > 32767) ? 32767 : v);
    return r;
  endfunction

  // A set-up record carries the block configuration and no candidate
  function automatic dtq_cand_rec_t setup_reference(dtq_dispatch_t d, dtq_cand_in_t c);
    dtq_cand_rec_t r;
    r                = '0;
    r.slot           = c.slot;
    r.parity         = c.parity;
    r.job            = c.job;
    r.setup          = 1'b1;
    r.setup_step     = c.setup_step;
    r.scan_pos       = c.scan_pos;
    r.pos_x          = c.pos_x;
    r.pos_y          = c.pos_y;
    r.blk_first      = c.blk_first;
    r.cg_first       = c.cg_first;
    r.cg_last        = c.cg_last;
    r.blk_last       = c.blk_last;
    r.coef           = c.coef;
    r.rho            = c.rho;
    r.cfg.job        = d.job;
    r.cfg.bank       = d.params.hdr.bank;
    r.cfg.chroma     = (d.params.hdr.comp != CompY);
    r.cfg.ts         = d.params.hdr.ts;
    r.cfg.sdh        = (d.params.hdr.method == MethodSdh) && !d.params.hdr.ts;
    r.cfg.dq         = (d.params.hdr.method == MethodDq) && !d.params.hdr.ts;
    r.cfg.log2w      = d.params.hdr.log2w;
    r.cfg.log2h      = d.params.hdr.log2h;
    r.cfg.cgs_w      = d.params.hdr.cgs_w;
    r.cfg.cgs_h      = d.params.hdr.cgs_h;
    r.cfg.rate_shift = 6'(cost_point_ref(d) - 8);
    return r;
  endfunction

  // Coarse check of v against |xq| / (64 Delta) in real numbers
  function automatic bit v_close(dtq_dispatch_t d, dtq_scaling_list_t l, dtq_cand_in_t c);
    real step, ideal;
    longint unsigned v, mag, w, sw, m_recip;
    longint xq;
    int     sv;
    xq = xq_ref(d, c);
    mag = (xq < 0) ? longint'(-xq) : longint'(xq);
    w = weight_ref(d, l, c);
    step = real'(w) * real'(level_scale[d.params.q.gamma][d.params.q.rem_m]) *
        $pow(2.0, real'(int'(d.params.q.shift_p) - int'(d.params.q.bd_shift)));
    ideal = real'(mag) / 64.0 / step;
    sw = floor_log2(w);
    m_recip = (((64'd1 << (19 + sw)) / w) *
               ((64'd1 << 24) / level_scale[d.params.q.gamma][d.params.q.rem_m])) >> 14;
    sv = 17 + int'(sw) + int'(d.params.q.shift_p) - int'(d.params.q.bd_shift);
    v = (mag * m_recip) >> (sv + 6);
    if (ideal >= 131000.0) return 1'b1;
    return ((real'(v) / 4096.0 - ideal) < ideal * 1e-4 + 1.0 / 2048.0) &&
           ((ideal - real'(v) / 4096.0) < ideal * 1e-4 + 1.0 / 2048.0);
  endfunction

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  // Levels worked out by hand from the specification for the directed records
  typedef struct {
    bit active;
    bit zero_ok;
    int level[2][2];
  } hand_t;

  dtq_cand_rec_t expected         [$];
  int            issue_cycle      [$];
  hand_t         hand             [$];
  bit            turnover_q       [$];
  int            turnover_passed;
  int            setup_passed;
  int            ts_records;
  int            cycle = 0;
  int            passed;
  int            failed;
  int            exact_ups;
  int            blocks_added;
  int            blocks_checked;
  int            blocks_lost;
  int            ordinary_records;
  int            joint_records    [4];
  int            joint_zero_coef;
  int            joint_rho_neg;
  int            joint_rho_pos;
  int            joint_top;
  int            joint_hand;

  always @(posedge clk) cycle <= cycle + 1;

  // A hand level of 0 stands for an invalid entry
  function automatic void check_hand(hand_t h);
    bit ok;
    if (!h.active) return;
    ok = (out_rec.zero_ok == h.zero_ok);
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        ok = ok && (out_rec.cand[q][p].valid == (h.level[q][p] != 0)) &&
            (int'(out_rec.cand[q][p].level) == h.level[q][p]);
      end
    end
    if (ok) begin
      passed++;
    end else begin
      $display("FAIL hand-worked levels, coef %0d: got %0d %0d / %0d %0d zero_ok %0d",
               $signed(out_rec.coef), out_rec.cand[0][0].level, out_rec.cand[0][1].level,
               out_rec.cand[1][0].level, out_rec.cand[1][1].level, out_rec.zero_ok);
      failed++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      dtq_cand_rec_t e;
      int            ic;
      bit            tc;
      if (expected.size() == 0) begin
        $display("FAIL unexpected record");
        failed++;
      end else begin
        e  = expected.pop_front();
        ic = issue_cycle.pop_front();
        tc = turnover_q.pop_front();
        check_hand(hand.pop_front());
        if (out_rec !== e || (cycle - ic) != CandLatency) begin
          $display(
              "FAIL %s slot %0d parity %0d job %0d step %0d coef %0d weight %0d/%0d latency %0d",
              e.setup ? "set-up" : "position", e.slot, e.parity, e.job, e.setup_step,
              $signed(e.coef), out_rec.weight, e.weight, cycle - ic);
          $display("  header got %h exp %h", {out_rec.slot, out_rec.parity, out_rec.job,
                                              out_rec.setup, out_rec.setup_step, out_rec.blk_first,
                                              out_rec.blk_last}, {
                   e.slot, e.parity, e.job, e.setup, e.setup_step, e.blk_first, e.blk_last});
          $display("  cfg got %h exp %h", out_rec.cfg, e.cfg);
          for (int q = 0; q < 2; q++) begin
            for (int p = 0; p < 2; p++) begin
              $display("  [%0d][%0d] got %0d/%0d/%h/%0d exp %0d/%0d/%h/%0d", q, p,
                       out_rec.cand[q][p].valid, out_rec.cand[q][p].level, out_rec.cand[q][p].cost,
                       $signed(out_rec.cand[q][p].qerr), e.cand[q][p].valid, e.cand[q][p].level,
                       e.cand[q][p].cost, $signed(e.cand[q][p].qerr));
            end
          end
          $display("  zero got %h %0d %0d exp %h %0d %0d", out_rec.dist_zero, out_rec.qerr_zero,
                   out_rec.zero_ok, e.dist_zero, e.qerr_zero, e.zero_ok);
          failed++;
        end else begin
          passed++;
          if (tc) turnover_passed++;
          if (e.setup) setup_passed++;
          if (!e.setup && e.blk_last) blocks_checked++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Records wait in one queue per slot and issue on the slot's turn, every
  // other cycle, as the lane issues them. Each record keeps the dispatch
  // record of its own block.
  typedef struct {
    dtq_cand_in_t      c;
    dtq_dispatch_t     d;
    dtq_scaling_list_t l;
    hand_t             h;
    bit                turnover;
  } item_t;

  item_t queue       [NumSlots] [$];
  bit    next_parity [NumSlots];
  int    pos_start   [NumSlots];
  int    pos_count   [NumSlots];
  int    job_counter;
  bit    turn;
  int    reset_at;
  int    resets;

  // Method, QP, bit depth and size of a job; the QP unit's fields follow the specification
  function automatic dtq_dispatch_t make_job(dtq_method_e method, bit ts, int qp, int bit_depth,
                                             int log2w, int log2h);
    dtq_dispatch_t d;
    int qpq, size_sum;
    d = '0;
    d.job = 5'(job_counter);
    d.params.hdr.ts = ts;
    d.params.hdr.log2w = 3'(log2w);
    d.params.hdr.log2h = 3'(log2h);
    d.params.hdr.cgs_w = 4'(1 << (((log2w > 5) ? 5 : log2w) - 2));
    d.params.hdr.cgs_h = 4'(1 << (((log2h > 5) ? 5 : log2h) - 2));
    d.params.hdr.comp = dtq_comp_e'($urandom % 3);
    d.params.hdr.bank = 1'($urandom);
    d.params.hdr.method = method;
    d.params.hdr.scaling_id = (($urandom % 4) == 0) ? ScalingFlat : 5'($urandom % 28);
    d.params.q.dq = (method == MethodDq) && !ts;
    qpq = qp + int'(d.params.q.dq);
    size_sum = log2w + log2h;
    d.params.q.gamma = !ts && (size_sum % 2 == 1);
    d.params.q.shift_p = 4'(qpq / 6);
    d.params.q.rem_m = 3'(qpq % 6);
    d.params.q.bd_shift        = ts ? 4'd10 :
                                 4'(bit_depth + int'(d.params.q.gamma) + size_sum / 2 - 5 +
                                    int'(d.params.q.dq));
    d.params.q.dz_offset = 9'($urandom);
    d.params.q.inv_lambda_mant = 16'(32768 + $urandom % 32768);
    d.params.q.inv_lambda_exp = 8'(-int'($urandom % 60) - 20);
    d.params.q.dist_scale_mant = 16'(32768 + $urandom % 32768);
    d.params.q.dist_scale_exp = 8'(-int'($urandom % 40) - 15);
    case ($urandom % 8)
      0:       d.info.max_mag = 15'(32767);
      1:       d.info.max_mag = 15'((1 << ($urandom % 15)) - 1);
      default: d.info.max_mag = 15'($urandom % 32768);
    endcase
    job_counter = (job_counter + 1) % NumJobs;
    return d;
  endfunction

  function automatic dtq_dispatch_t random_job(int extreme);
    dtq_dispatch_t d;
    dtq_method_e   method;
    bit            ts;
    int bit_depth, qp, log2w, log2h;
    ts        = ($urandom % 6) == 0;
    log2w     = 2 + $urandom % (ts ? 4 : 5);
    log2h     = 2 + $urandom % (ts ? 4 : 5);
    method    = dtq_method_e'($urandom % 4);
    bit_depth = ($urandom % 2) ? 10 : 8;
    qp        = int'($urandom % (64 + 6 * (bit_depth - 8)));
    if (extreme == 1) qp = 0;
    if (extreme == 2) qp = 63 + 6 * (bit_depth - 8);
    d = make_job(method, ts, qp, bit_depth, log2w, log2h);
    // The QP unit writes RDOQ for a transform-skip DQ or SDH job; half of them keep the
    // descriptor's method here, which must give the same candidates
    if (ts && method != MethodDz && ($urandom % 2)) begin
      d.params.hdr.method = MethodRdoq;
    end
    // One job in three is joint, its mode's component coded
    if (($urandom % 3) == 0) begin
      d.params.hdr.joint = dtq_joint_e'(1 + $urandom % 3);
      d.params.hdr.comp  = (d.params.hdr.joint == JointMode3) ? CompCr : CompCb;
      d.params.hdr.csign = 1'($urandom);
    end
    if (extreme != 0) begin
      d.params.q.inv_lambda_exp = 8'(($urandom % 2) ? -90 : 10);
      d.params.q.dist_scale_exp = 8'(($urandom % 2) ? -63 : 0);
    end
    return d;
  endfunction

  // Scaling list with about one weight in 32 set to 0
  function automatic dtq_scaling_list_t random_list();
    dtq_scaling_list_t l;
    for (int e = 0; e < ListEntries; e++) begin
      l.weight[e] = (($urandom % 32) == 0) ? 8'd0 : 8'(1 + $urandom % 255);
    end
    l.dc = (($urandom % 16) == 0) ? 8'd0 : 8'(1 + $urandom % 255);
    return l;
  endfunction

  // Stored coefficient and remainder of a joint numerator t: c = sign(t) floor((|t| + 1) / 2)
  // in mode 2, sign(t) floor((|t| + 2) / 5) in modes 1 and 3, c' = Clip3(-32768, 32767, c) and
  // rho = t - k c', except that a clipped position of mode 1 or 3 keeps rho 0
  function automatic void joint_pair(dtq_joint_e mode, longint t, output int coef, output int rho);
    longint k, c, mag, top;
    k   = (mode == JointMode2) ? 2 : 5;
    top = (mode == JointMode2) ? 65535 : 196605;
    if (t > top) t = top;
    if (t < -(top + 1)) t = -(top + 1);
    mag  = (t < 0) ? -t : t;
    c    = (mode == JointMode2) ? (mag + 1) / 2 : (mag + 2) / 5;
    c    = (t < 0) ? -c : c;
    coef = (c > 32767) ? 32767 : ((c < -32768) ? -32768 : int'(c));
    rho  = (mode != JointMode2 && longint'(coef) != c) ? 0 : int'(t - k * longint'(coef));
  endfunction

  // Numerators at the ends of a mode's range: the largest |xq| (c' = -32768 with rho = -2),
  // c' = 32767 with rho of +2 or +1, and clipped positions
  function automatic longint joint_extreme(dtq_joint_e mode);
    longint half [5] = '{65535, 65534, 65533, -65536, -65535};
    longint fifth[6] = '{163837, 163838, -163842, -163838, 196605, -196608};
    return (mode == JointMode2) ? half[$urandom%5] : fifth[$urandom%6];
  endfunction

  // Positions inside the coded region of the block, (0, 0) one time in eight
  function automatic dtq_cand_in_t random_coef(dtq_dispatch_t d, dtq_scaling_list_t l, int kind);
    dtq_cand_in_t c;
    int           value;
    longint       half_t;
    int           width;
    int           height;
    width      = 1 << ((d.params.hdr.log2w > 5) ? 5 : d.params.hdr.log2w);
    height     = 1 << ((d.params.hdr.log2h > 5) ? 5 : d.params.hdr.log2h);
    c          = '0;
    half_t     = 0;
    c.job      = d.job;
    c.scan_pos = 10'($urandom);
    c.pos_x    = 5'($urandom % width);
    c.pos_y    = 5'($urandom % height);
    if (($urandom % 8) == 0) begin
      c.pos_x = '0;
      c.pos_y = '0;
    end
    c.cg_first = 1'($urandom);
    c.cg_last  = 1'($urandom);
    case (kind)
      0: value = int'($urandom % 129) - 64;
      1: value = int'($urandom % 4097) - 2048;
      2: value = int'($urandom % 65536) - 32768;
      3: value = ($urandom % 2) ? 32767 : -32768;
      default: begin
        // Near or on a half step: |c| = n * w * a / 2^(E + 1), and for a joint
        // position the numerator nearest to k times that
        longint unsigned step2;
        int              e1;
        e1 = int'(d.params.q.bd_shift) - int'(d.params.q.shift_p) + 1;
        step2 = longint'(weight_ref(d, l, c)) *
            longint'(level_scale[d.params.q.gamma][d.params.q.rem_m]);
        step2 = longint'($urandom % 64 + 1) * step2;
        half_t = longint'(step2) * ((d.params.hdr.joint == JointMode2) ? 2 : 5);
        half_t = (e1 >= 0) ? ((half_t + (longint'(1) << e1) / 2) >> e1) : (half_t << (-e1));
        step2 = (e1 >= 0) ? (step2 >> e1) : (step2 << (-e1));
        value = (step2 > 32767) ? int'($urandom % 32768) : int'(step2);
        if ($urandom % 2) begin
          value  = -value;
          half_t = -half_t;
        end
      end
    endcase
    c.coef = 16'(value);
    // A joint position takes the numerator k x value plus a remainder, small values
    // often, so that c' = 0 with rho != 0 is frequent in modes 1 and 3
    if (d.params.hdr.joint != JointNone) begin
      longint t;
      int     coef;
      int     rho;
      if (kind == 0 && ($urandom % 3) == 0) value = int'($urandom % 3) - 1;
      t = longint'(value) * ((d.params.hdr.joint == JointMode2) ? 2 : 5) +
          longint'($urandom % 5) - 2;
      if (kind == 3) t = joint_extreme(d.params.hdr.joint);
      if (kind >= 4 && half_t <= 196605 && half_t >= -196608) t = half_t;
      joint_pair(d.params.hdr.joint, t, coef, rho);
      c.coef = 16'(coef);
      c.rho  = 3'(rho);
    end
    return c;
  endfunction

  // Unused fields of a set-up record hold noise, which must pass through unchanged
  function automatic item_t setup_item(int slot, bit parity, dtq_dispatch_t d, int step);
    item_t it;
    it              = '{default: '0};
    it.c            = random_coef(d, random_list(), int'($urandom % 4));
    it.c.slot       = 1'(slot);
    it.c.parity     = parity;
    it.c.setup      = 1'b1;
    it.c.setup_step = 2'(step);
    it.c.blk_last   = 1'($urandom);
    it.d            = d;
    return it;
  endfunction

  // A block: its set-up steps, then its positions. With insert_at >= 0 the set-up
  // steps go between two positions of the slot's previous block instead, as when
  // that block waits for a tile.
  task automatic add_block(int slot, dtq_dispatch_t d, int positions, int insert_at = -1,
                           bit turnover = 1'b0);
    bit                parity;
    item_t             it;
    item_t             steps  [SetupSteps];
    dtq_scaling_list_t list;
    blocks_added++;
    list              = random_list();
    parity            = next_parity[slot];
    next_parity[slot] = !parity;
    for (int step = 0; step < SetupSteps; step++) begin
      steps[step]          = setup_item(slot, parity, d, step);
      steps[step].turnover = turnover;
    end
    if (insert_at >= 0) begin
      for (int step = SetupSteps - 1; step >= 0; step--) begin
        queue[slot].insert(pos_start[slot] + insert_at, steps[step]);
      end
    end else begin
      for (int step = 0; step < SetupSteps; step++) queue[slot].push_back(steps[step]);
    end
    pos_start[slot] = queue[slot].size();
    pos_count[slot] = positions;
    for (int n = 0; n < positions; n++) begin
      it             = '{default: '0};
      it.c           = random_coef(d, list, int'($urandom % 5));
      it.c.slot      = 1'(slot);
      it.c.parity    = parity;
      it.c.blk_first = (n == 0);
      it.c.blk_last  = (n == positions - 1);
      it.d           = d;
      it.l           = list;
      it.turnover    = turnover;
      queue[slot].push_back(it);
    end
  endtask

  function automatic dtq_dispatch_t noise();
    dtq_dispatch_t d;
    for (int b = 0; b < $bits(dtq_dispatch_t); b++) d[b] = 1'($urandom);
    return d;
  endfunction

  // The list of the record's entry comes beside each position only, so set-up
  // records and idle cycles see another list
  task automatic issue(item_t it);
    in_valid = 1'b1;
    in_coef  = it.c;
    // Only step 0 samples the dispatch record; other records see noise
    setup    = (it.c.setup && it.c.setup_step == 2'd0) ? it.d : noise();
    in_list  = it.c.setup ? random_list() : it.l;
    expected.push_back(it.c.setup ? setup_reference(it.d, it.c) : reference(it.d, it.l, it.c));
    if (!it.c.setup && it.d.params.hdr.joint == JointNone) begin
      if (reference(it.d, it.l, it.c, 1'b0) != expected[$]) begin
        $display("FAIL ordinary record off the rule on c, coef %0d", $signed(it.c.coef));
        failed++;
      end
      ordinary_records++;
    end
    if (!it.c.setup && it.d.params.hdr.joint != JointNone) begin
      joint_records[it.d.params.hdr.joint]++;
      if (it.c.coef == 0 && it.c.rho != 0) joint_zero_coef++;
      if (it.c.rho < 0) joint_rho_neg++;
      if (it.c.rho > 0) joint_rho_pos++;
      if (xq_ref(it.d, it.c) <= -2097178 || xq_ref(it.d, it.c) >= 2097114) joint_top++;
    end
    issue_cycle.push_back(cycle);
    hand.push_back(it.h);
    turnover_q.push_back(it.turnover);
    if (!it.c.setup && it.d.params.hdr.ts) ts_records++;
    if (!it.c.setup && !v_close(it.d, it.l, it.c)) begin
      $display("FAIL v off its definition, coef %0d weight %0d", $signed(it.c.coef), weight_ref(
               it.d, it.l, it.c));
      failed++;
    end
  endtask

  // Reset in mid-stream: records in flight are lost, entries need a new set-up
  task automatic mid_reset();
    in_valid = 1'b0;
    rst_n    = 1'b0;
    foreach (expected[i]) if (!expected[i].setup && expected[i].blk_last) blocks_lost++;
    for (int s = 0; s < NumSlots; s++) begin
      foreach (queue[s][i]) if (!queue[s][i].c.setup && queue[s][i].c.blk_last) blocks_lost++;
    end
    expected.delete();
    issue_cycle.delete();
    hand.delete();
    turnover_q.delete();
    for (int s = 0; s < NumSlots; s++) begin
      queue[s].delete();
      next_parity[s] = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
      $display("FAIL ready or valid in the first cycle after reset");
      failed++;
    end
  endtask

  // Issue both queues on alternate turns, with idle turns if asked, then let the pipe empty
  task automatic run(int idle_pct = 0);
    while (queue[0].size() != 0 || queue[1].size() != 0) begin
      @(negedge clk);
      turn = !turn;
      if (reset_at >= 0 && cycle >= reset_at) begin
        reset_at = -1;
        resets++;
        mid_reset();
        return;
      end
      if (queue[turn].size() != 0 && int'($urandom % 100) >= idle_pct) begin
        issue(queue[turn].pop_front());
      end else begin
        in_valid = 1'b0;
        setup    = noise();
        in_list  = random_list();
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (CandLatency + 1) @(negedge clk);
  endtask

  // Transform skip at qP 16: p = 2, m = 4, bd = 10, so the step is
  // 16 * 64 * 2^(2 - 10) = 4 and x = |c| / 4 whatever weight the list holds
  task automatic directed_ts();
    dtq_dispatch_t d;
    dtq_method_e methods[5] = '{MethodDz, MethodDz, MethodSdh, MethodDq, MethodRdoq};
    int offsets[5] = '{171, 85, 171, 171, 85};
    int coefs[5] = '{6, -7, 10, 1, 5};
    // Levels by method row and coefficient column, {[0][0], [0][1], zero_ok}
    int want[5][5][3] = '{
        '{'{0, 1, 0}, '{2, 0, 0}, '{2, 0, 0}, '{0, 0, 1}, '{0, 1, 0}},
        '{'{0, 1, 0}, '{0, 1, 0}, '{2, 0, 0}, '{0, 0, 1}, '{0, 1, 0}},
        '{'{2, 1, 1}, '{2, 1, 1}, '{2, 3, 1}, '{0, 0, 1}, '{0, 1, 1}},
        '{'{2, 1, 1}, '{2, 1, 1}, '{2, 3, 1}, '{0, 0, 1}, '{0, 1, 1}},
        '{'{2, 1, 1}, '{2, 1, 1}, '{2, 3, 1}, '{0, 0, 1}, '{0, 1, 1}}
    };
    for (int m = 0; m < 5; m++) begin
      d                       = random_job(0);
      d.params.hdr.ts         = 1'b1;
      d.params.hdr.log2w      = 3'd2;
      d.params.hdr.log2h      = 3'd3;
      d.params.hdr.method     = methods[m];
      d.params.q.dq           = 1'b0;
      d.params.q.gamma        = 1'b0;
      d.params.q.shift_p      = 4'd2;
      d.params.q.rem_m        = 3'd4;
      d.params.q.bd_shift     = 4'd10;
      d.params.q.dz_offset    = 9'(offsets[m]);
      d.params.hdr.scaling_id = 5'd20;
      add_block(0, d, 3);
      add_block(1, d, 2);
      for (int k = 0; k < 5; k++) begin
        item_t it;
        it                         = queue[k%2][SetupSteps+k/2];
        it.c.coef                  = 16'(coefs[k]);
        it.l.weight                = {ListEntries{8'((k % 2) ? 200 : 16)}};
        it.l.dc                    = 8'd200;
        it.h.active                = 1'b1;
        it.h.level                 = '{'{want[m][k][0], want[m][k][1]}, '{0, 0}};
        it.h.zero_ok               = 1'(want[m][k][2]);
        queue[k%2][SetupSteps+k/2] = it;
      end
      run();
    end
  endtask

  // Joint values at a step of one coefficient unit, levels worked by hand on x = c' + rho / k:
  // transform skip at qP 4 (p = 0, m = 4, bd = 10, so the step is 16 * 64 * 2^-10 = 1), SDH
  // at qP 4 and DQ at qP 9 on a flat 32x32 block at 10 bits (bd = 10, and for DQ pq = 1, mq = 4,
  // bdq = 11, half step 1). Columns:
  // method, transform skip, dz_offset, mode, c', rho, levels [0][0] [0][1] [1][0] [1][1], zero_ok.
  task automatic directed_joint();
    int cases[13][11] = '{
        // DZ at x + 171/512: x = 1.5 gives 1, where c' = 2 alone would give 2
        '{
            0,
            1,
            171,
            2,
            2,
            -1,
            0,
            1,
            0,
            0,
            0
        },
        '{0, 1, 171, 1, 0, 2, 0, 0, 0, 0, 1},
        // DZ at x + 511/512: |x| = 0.4, 0.2 and 0.5 give 1 where c' = 0 gives 0
        '{
            0,
            1,
            511,
            1,
            0,
            2,
            0,
            1,
            0,
            0,
            0
        },
        '{0, 1, 511, 3, 0, -1, 0, 1, 0, 0, 0},
        '{0, 1, 511, 2, -1, 1, 0, 1, 0, 0, 0},
        // RDOQ: x = 2.5 rounds up to 3, |x| = 0.4 has no level, |x| = 1.6 gives 2 and 1
        '{
            1,
            1,
            85,
            2,
            3,
            -1,
            2,
            3,
            0,
            0,
            1
        },
        '{1, 1, 85, 1, 0, -2, 0, 0, 0, 0, 1},
        '{1, 1, 85, 3, -2, 2, 2, 1, 0, 0, 1},
        // DQ: x = 3.5 gives K0 = 1 and K1 = 2, |x| = 1.6 gives K0 = 0 and K1 = 1, |x| = 0.4 gives
        // K0 = K1 = 0, and |x| = 2.5 gives K0 = K1 = 1
        '{
            3,
            0,
            0,
            2,
            4,
            -1,
            2,
            1,
            2,
            3,
            1
        },
        '{3, 0, 0, 3, 2, -2, 0, 1, 2, 1, 1},
        '{3, 0, 0, 1, 0, -2, 0, 1, 0, 1, 1},
        '{3, 0, 0, 2, -3, 1, 2, 1, 2, 1, 1},
        // SDH runs as RDOQ: |x| = 1.4 rounds to 1
        '{
            2,
            0,
            0,
            3,
            -1,
            -2,
            0,
            1,
            0,
            0,
            1
        }
    };
    dtq_method_e methods[4] = '{MethodDz, MethodRdoq, MethodSdh, MethodDq};
    for (int n = 0; n < 13; n++) begin
      dtq_dispatch_t d;
      item_t         it;
      int            slot;
      slot = n % 2;
      if (cases[n][1] != 0) begin
        d = make_job(methods[cases[n][0]], 1'b1, 4, 10, 2, 2);
      end else begin
        d = make_job(methods[cases[n][0]], 1'b0, (cases[n][0] == 3) ? 9 : 4, 10, 5, 5);
      end
      d.params.hdr.scaling_id = ScalingFlat;
      d.params.q.dz_offset    = 9'(cases[n][2]);
      d.params.hdr.joint      = dtq_joint_e'(cases[n][3]);
      // Random positions before the hand-worked one keep the entry's last block out of the pipe
      add_block(slot, d, 6);
      it             = queue[slot][$];
      it.c.coef      = 16'(cases[n][4]);
      it.c.rho       = 3'(cases[n][5]);
      it.h.active    = 1'b1;
      it.h.level     = '{'{cases[n][6], cases[n][7]}, '{cases[n][8], cases[n][9]}};
      it.h.zero_ok   = 1'(cases[n][10]);
      queue[slot][$] = it;
      joint_hand++;
    end
    run();
  endtask

  // Back-to-back blocks of different jobs in the two parities of slot 0: a DQ
  // block at QP 22, then a transform-skip RDOQ block at QP 37, then a DZ block
  // at QP 45 in the first parity again. Slot 1 runs its own blocks meanwhile.
  // The second and third blocks are set up once right after the last position
  // of the block before and once between its positions.
  task automatic directed_turnover();
    dtq_dispatch_t first, second, third;
    for (int variant = 0; variant < 2; variant++) begin
      for (int rep = 0; rep < 4; rep++) begin
        first                          = make_job(MethodDq, 1'b0, 22, 10, 4, 4);
        second                         = make_job(MethodRdoq, 1'b1, 37, 10, 3, 3);
        third                          = make_job(MethodDz, 1'b0, 45, 8, 5, 2);
        second.params.q.inv_lambda_exp = 8'(-30);
        third.params.q.dist_scale_exp  = 8'(-50);
        add_block(0, first, 16, -1, 1'b1);
        add_block(0, second, 16, (variant == 1) ? 8 : -1, 1'b1);
        add_block(0, third, 16, (variant == 1) ? 10 : -1, 1'b1);
        add_block(1, random_job(0), 16);
        add_block(1, random_job(0), 24, 6);
        run((rep % 2) * 20);
      end
    end
  endtask

  initial begin
    passed           = 0;
    failed           = 0;
    exact_ups        = 0;
    ts_records       = 0;
    turnover_passed  = 0;
    setup_passed     = 0;
    blocks_added     = 0;
    blocks_checked   = 0;
    blocks_lost      = 0;
    ordinary_records = 0;
    joint_records    = '{default: 0};
    joint_zero_coef  = 0;
    joint_rho_neg    = 0;
    joint_rho_pos    = 0;
    joint_top        = 0;
    joint_hand       = 0;
    job_counter      = 0;
    turn             = 1'b0;
    reset_at         = -1;
    resets           = 0;
    next_parity      = '{default: 1'b0};
    setup            = '0;
    in_valid         = 1'b0;
    in_coef          = '0;
    in_list          = '0;
    rst_n            = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    if (in_ready !== 1'b0) begin
      $display("FAIL ready in the first cycle after reset");
      failed++;
    end

    directed_ts();
    directed_joint();
    directed_turnover();
    if (turnover_passed != 2 * 4 * (3 * (SetupSteps + 16))) begin
      $display("FAIL back-to-back blocks: %0d records passed", turnover_passed);
      failed++;
    end

    // Random blocks, four per slot per run, some set up between the positions
    // of the block before
    for (int blk = 0; blk < 150; blk++) begin
      int extreme;
      extreme = (blk % 10 == 9) ? 1 + blk % 2 : 0;
      if (blk == 75) reset_at = cycle + 41;
      for (int s = 0; s < NumSlots; s++) begin
        for (int b = 0; b < 4; b++) begin
          dtq_dispatch_t d;
          int            positions;
          d         = random_job((b == 0) ? extreme : 0);
          positions = 6 + int'($urandom % 43);
          // Six positions of the block before keep the entry's last block out of the pipe
          if (b > 0 && pos_count[s] >= 8 && ($urandom % 3) == 0) begin
            add_block(s, d, positions, 6 + int'($urandom % (pos_count[s] - 6)));
          end else begin
            add_block(s, d, positions);
          end
        end
      end
      run((blk % 3 == 0) ? 15 : 0);
    end
    repeat (CandLatency + 3) @(posedge clk);
    if (expected.size() != 0) begin
      $display("FAIL %0d records missing", expected.size());
      failed++;
    end
    if (resets != 1) begin
      $display("FAIL %0d resets in mid-stream, expected 1", resets);
      failed++;
    end
    if (exact_ups < 20) begin
      $display("FAIL too few levels set by the exact compare: %0d", exact_ups);
      failed++;
    end
    if (joint_hand != 13 || ordinary_records < 20000 || joint_zero_coef < 100 ||
        joint_rho_neg < 1000 || joint_rho_pos < 1000 || joint_top < 50) begin
      $display(
          "FAIL joint stimulus short: %0d hand, %0d ordinary, %0d zero c', %0d/%0d rho < 0/> 0",
          joint_hand, ordinary_records, joint_zero_coef, joint_rho_neg, joint_rho_pos);
      failed++;
    end
    for (int m = 1; m < 4; m++) begin
      if (joint_records[m] < 2000) begin
        $display("FAIL %0d records of joint mode %0d", joint_records[m], m);
        failed++;
      end
    end
    if (ts_records < 1000) begin
      $display("FAIL too few transform-skip records: %0d", ts_records);
      failed++;
    end
    if (blocks_checked + blocks_lost != blocks_added) begin
      $display("FAIL blocks: %0d added, %0d checked to their last record, %0d cut by the reset",
               blocks_added, blocks_checked, blocks_lost);
      failed++;
    end
    $display("blocks: %0d added, %0d checked, %0d cut by the reset", blocks_added, blocks_checked,
             blocks_lost);
    $display("levels set by the exact compare %0d", exact_ups);
    $display("transform-skip records %0d", ts_records);
    $display("ordinary records %0d, joint records %0d %0d %0d by mode", ordinary_records,
             joint_records[1], joint_records[2], joint_records[3]);
    $display("joint records with c' = 0 and rho != 0 %0d, rho < 0 %0d, rho > 0 %0d, top |xq| %0d",
             joint_zero_coef, joint_rho_neg, joint_rho_pos, joint_top);
    $display("set-up records %0d, back-to-back block records %0d", setup_passed, turnover_passed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  localparam int Watchdog = 2000000;

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("FAIL watchdog: %0d cycles", Watchdog);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
