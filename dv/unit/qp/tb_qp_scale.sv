// =============================================================================
// tb_qp_scale.sv : QP and scaling unit self-checking testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_qp_scale;
  import dtq_pkg::*;

  localparam int EarlyLatency = 7;
  localparam int RespLatency = 11;
  localparam int NumQpIdx = 76;
  localparam int WatchdogCycles = 100_000;

  logic                            clk;
  logic                            rst_n;

  // ---------------------------------------------------------------------------
  // DUT ports
  // ---------------------------------------------------------------------------
  logic                            req_valid;
  logic              [ JobIdW-1:0] req_job;
  dtq_desc_t                       req_desc;
  logic                            req_bank;
  logic                            early_valid;
  logic              [ JobIdW-1:0] early_job;
  dtq_qp_early_t                   early;
  logic                            resp_valid;
  logic              [ JobIdW-1:0] resp_job;
  dtq_job_t                        resp;
  logic              [        8:0] dz_intra;
  logic              [        8:0] dz_inter;
  dtq_slice_params_t               slice_params      [NumBanks];
  logic                            cqp_rd_en;
  logic                            cqp_rd_bank;
  logic                            cqp_rd_comp;
  logic              [        6:0] cqp_rd_idx;
  logic signed       [        6:0] cqp_rd_data;
  logic signed       [        6:0] cqp_rd_joint_data;
  logic                            lam_rd_en;
  logic                            lam_rd_bank;
  logic              [        6:0] lam_rd_idx;
  logic              [       63:0] lam_rd_data;
  logic              [WeightW-1:0] sl_min            [NumBanks] [NumScalingLists];

  dtq_qp_scale dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .req_valid_i        (req_valid),
      .req_job_i          (req_job),
      .req_desc_i         (req_desc),
      .req_bank_i         (req_bank),
      .early_valid_o      (early_valid),
      .early_job_o        (early_job),
      .early_o            (early),
      .resp_valid_o       (resp_valid),
      .resp_job_o         (resp_job),
      .resp_o             (resp),
      .dz_intra_i         (dz_intra),
      .dz_inter_i         (dz_inter),
      .slice_params_i     (slice_params),
      .cqp_rd_en_o        (cqp_rd_en),
      .cqp_rd_bank_o      (cqp_rd_bank),
      .cqp_rd_comp_o      (cqp_rd_comp),
      .cqp_rd_idx_o       (cqp_rd_idx),
      .cqp_rd_data_i      (cqp_rd_data),
      .cqp_rd_joint_data_i(cqp_rd_joint_data),
      .lam_rd_en_o        (lam_rd_en),
      .lam_rd_bank_o      (lam_rd_bank),
      .lam_rd_idx_o       (lam_rd_idx),
      .lam_rd_data_i      (lam_rd_data),
      .sl_min_i           (sl_min)
  );

  // ---------------------------------------------------------------------------
  // Table store model, one-cycle read latency
  // ---------------------------------------------------------------------------
  int     chroma_tab[NumBanks][       2] [NumQpIdx];
  int     cbcr_tab  [NumBanks][NumQpIdx];
  longint kappa_tab [NumBanks][NumQpIdx];
  longint ikappa_tab[NumBanks][NumQpIdx];

  always_ff @(posedge clk) begin
    if (cqp_rd_en) begin
      cqp_rd_data       <= 7'(chroma_tab[cqp_rd_bank][cqp_rd_comp][cqp_rd_idx]);
      cqp_rd_joint_data <= 7'(cbcr_tab[cqp_rd_bank][cqp_rd_idx]);
    end else begin
      cqp_rd_data       <= 'x;
      cqp_rd_joint_data <= 'x;
    end
    if (lam_rd_en) begin
      lam_rd_data <= {
        32'(kappa_tab[lam_rd_bank][lam_rd_idx]), 32'(ikappa_tab[lam_rd_bank][lam_rd_idx])
      };
    end else begin
      lam_rd_data <= 'x;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference computation, written from the specification
  // ---------------------------------------------------------------------------
  int level_scale[2][6] = '{'{40, 45, 51, 57, 64, 72}, '{57, 64, 72, 80, 90, 102}};

  function automatic int clip3(int lo, int hi, int x);
    return (x < lo) ? lo : ((x > hi) ? hi : x);
  endfunction

  function automatic longint unsigned round_div(longint unsigned num, longint unsigned den);
    return (2 * num + den) / (2 * den);
  endfunction

  function automatic longint unsigned shl48(longint unsigned x, int s);
    longint unsigned limit = (64'd1 << 48) - 1;
    if (s >= 0) begin
      if (s > 0 && (x >> (64 - s)) != 0) return limit;
      return ((x << s) > limit) ? limit : (x << s);
    end
    return (-s >= 64) ? 0 : (x >> (-s));
  endfunction

  function automatic void norm16(longint unsigned x, output int mant, output int sh);
    int n;
    if (x == 0) begin
      mant = 0;
      sh   = 0;
      return;
    end
    n = 63;
    while (((x >> n) & 1) == 0) n--;
    mant = (n >= 15) ? int'(x >> (n - 15)) : int'(x << (15 - n));
    sh   = n - 15;
  endfunction

  // Values worked out by hand from the specification for directed jobs
  typedef struct {
    bit valid;
    int qp_prime;
    int shift_p;
    int rem_m;
    int bd_shift;
    int zero_thr;
    int method;
  } literal_t;

  typedef struct {
    int       job;
    dtq_job_t exp;
    literal_t literal;
  } expect_t;

  expect_t  pending             [      $];
  dtq_job_t got                 [NumJobs];
  int       passed;
  int       failed;
  int       ts_checked = 0;
  int       literal_issued = 0;
  int       literal_checked = 0;
  int       early_checked = 0;

  function automatic dtq_job_t reference(dtq_desc_t d, int bank);
    dtq_job_t r;
    int bd_offset, qp, qpi, qpc, off, dq, qpq, p, m, pq, mq, gamma, bd, bdq, e, g;
    int wmin, tw, r1, mant, sh, method, cw, ch;
    longint unsigned kappa, ikappa, ka, il, ds, rho_num, rho_den, rho;
    dtq_slice_params_t sp;
    sp        = slice_params[bank];
    bd_offset = 6 * (int'(sp.bit_depth) - 8);
    if (d.comp == 0) begin
      qp = int'(d.qp) + bd_offset;
    end else begin
      qpi = clip3(-bd_offset, 63, int'(d.qp));
      qpc = chroma_tab[bank][(d.comp==2)?1 : 0][qpi+bd_offset];
      off = (d.comp == 2) ? int'(sp.cr_qp_offset) : int'(sp.cb_qp_offset);
      qp  = clip3(-bd_offset, 63, qpc + off) + bd_offset;
    end
    if (d.ts && qp < int'(sp.ts_min_qp)) qp = int'(sp.ts_min_qp);
    dq     = (d.method == 3 && !d.ts) ? 1 : 0;
    qpq    = qp + dq;
    p      = qp / 6;
    m      = qp % 6;
    pq     = qpq / 6;
    mq     = qpq % 6;
    gamma  = (((d.log2w + d.log2h) % 2) == 1 && !d.ts) ? 1 : 0;
    bd     = d.ts ? 10 : int'(sp.bit_depth) + gamma + (int'(d.log2w) + int'(d.log2h)) / 2 - 5;
    bdq    = bd + dq;
    e      = p + 4 - bd;
    g      = gamma;
    method = d.method;
    if (d.ts && (method == 2 || method == 3)) method = 1;
    // lambda and scales
    kappa  = longint'(kappa_tab[bank][qp]);
    ikappa = longint'(ikappa_tab[bank][qp]);
    ka     = kappa * longint'(level_scale[g][m] * level_scale[g][m]);
    il     = ikappa * round_div(64'd1 << 30, longint'(level_scale[g][m] * level_scale[g][m]));
    if (dq) begin
      rho_num = (m == 5) ? longint'(2 * level_scale[g][0]) : longint'(level_scale[g][m+1]);
      rho_den = longint'(level_scale[g][m]);
      rho     = round_div((rho_num * rho_num) << 14, rho_den * rho_den);
    end else begin
      rho = 64'd1 << 14;
    end
    ds         = ikappa * rho;
    r          = '0;
    r.q.lambda = shl48(ka, 2 * e - 8);
    norm16(il, mant, sh);
    r.q.inv_lambda_mant = 16'(mant);
    r.q.inv_lambda_exp  = 8'(sh - 54 - 2 * e);
    norm16(ds, mant, sh);
    r.q.dist_scale_mant = 16'(mant);
    r.q.dist_scale_exp  = 8'(sh - 46 - 2 * dq);
    // zero threshold
    if (d.ts || d.scaling_id >= 28) wmin = 16;
    else wmin = sl_min[bank][d.scaling_id];
    tw = wmin * level_scale[g][mq] * (1 << pq);
    r1 = (tw + (1 << (bdq - 1))) >> bdq;
    if (r1 > 32767) r1 = 32767;
    r.q.zero_thr     = 16'((r1 + 1) >> 1);
    r.q.bit_depth    = sp.bit_depth;
    r.q.qp_prime     = 7'(qp);
    r.q.dq           = 1'(dq);
    r.q.shift_p      = 4'(pq);
    r.q.rem_m        = 3'(mq);
    r.q.gamma        = 1'(gamma);
    r.q.bd_shift     = 4'(bdq);
    r.q.dz_offset    = d.intra ? dz_intra : dz_inter;
    cw               = (d.log2w > 5) ? 5 : int'(d.log2w);
    ch               = (d.log2h > 5) ? 5 : int'(d.log2h);
    r.hdr.tag        = d.tag;
    r.hdr.method     = dtq_method_e'(method);
    r.hdr.comp       = dtq_comp_e'(d.comp);
    r.hdr.ts         = d.ts;
    r.hdr.intra      = d.intra;
    r.hdr.log2w      = d.log2w;
    r.hdr.log2h      = d.log2h;
    r.hdr.cgs_w      = 4'(1 << (cw - 2));
    r.hdr.cgs_h      = 4'(1 << (ch - 2));
    r.hdr.scaling_id = d.scaling_id;
    r.hdr.bank       = 1'(bank);
    r.hdr.joint      = dtq_joint_e'(d.joint);
    r.hdr.csign      = d.csign;
    return r;
  endfunction

  function automatic longint unsigned square_a(int g, int m);
    return longint'(level_scale[g][m] * level_scale[g][m]);
  endfunction

  // Joint job: step QP and lambda QP, the weight W4 = 4w in the inverse
  // lambda, and the mode 2 distortion scale from the inverse lambda mantissa
  function automatic dtq_job_t reference_joint(dtq_desc_t d, int bank);
    dtq_job_t r;
    int bd_offset, qpi, qp_lambda, qp_joint, qp_step, dq, qpq, p, m, pq, mq, gamma, bd, bdq, e, g;
    int w4, wmin, tw, r1, mant, sh, method, cw, ch, off, il_exp;
    longint unsigned kappa, ikappa, rho_num, rho_den, rho;
    dtq_slice_params_t sp;
    sp = slice_params[bank];
    bd_offset = 6 * (int'(sp.bit_depth) - 8);
    qpi = clip3(-bd_offset, 63, int'(d.qp));
    off = (d.comp == 2) ? int'(sp.cr_qp_offset) : int'(sp.cb_qp_offset);
    qp_lambda = clip3(-bd_offset, 63, chroma_tab[bank][(d.comp==2)?1 : 0][qpi+bd_offset] + off) +
        bd_offset;
    qp_joint = clip3(-bd_offset, 63, cbcr_tab[bank][qpi+bd_offset] + int'(sp.cbcr_qp_offset)) +
        bd_offset;
    qp_step = (d.joint == 2) ? qp_joint : qp_lambda;
    if (d.ts && qp_step < int'(sp.ts_min_qp)) qp_step = int'(sp.ts_min_qp);
    if (d.ts && qp_lambda < int'(sp.ts_min_qp)) qp_lambda = int'(sp.ts_min_qp);
    w4     = (d.joint == 2) ? 8 : 5;
    dq     = (d.method == 3 && !d.ts) ? 1 : 0;
    qpq    = qp_step + dq;
    p      = qp_lambda / 6;
    m      = qp_lambda % 6;
    pq     = qpq / 6;
    mq     = qpq % 6;
    gamma  = (((d.log2w + d.log2h) % 2) == 1 && !d.ts) ? 1 : 0;
    bd     = d.ts ? 10 : int'(sp.bit_depth) + gamma + (int'(d.log2w) + int'(d.log2h)) / 2 - 5;
    bdq    = bd + dq;
    e      = p + 4 - bd;
    g      = gamma;
    method = d.method;
    if (d.ts && (method == 2 || method == 3)) method = 1;
    kappa      = longint'(kappa_tab[bank][qp_lambda]);
    ikappa     = longint'(ikappa_tab[bank][qp_lambda]);
    r          = '0;
    r.q.lambda = shl48(kappa * square_a(g, m), 2 * e - 8);
    norm16(ikappa * round_div(64'd1 << 30, square_a(g, m)) * longint'(w4), mant, sh);
    il_exp              = sh - 56 - 2 * e;
    r.q.inv_lambda_mant = 16'(mant);
    r.q.inv_lambda_exp  = 8'(il_exp);
    if (d.joint == 2) begin
      norm16(longint'(r.q.inv_lambda_mant) * square_a(g, mq), mant, sh);
      r.q.dist_scale_mant = 16'(mant);
      r.q.dist_scale_exp  = 8'(il_exp + sh + 2 * (pq - bdq));
    end else begin
      if (dq) begin
        rho_num = (m == 5) ? longint'(2 * level_scale[g][0]) : longint'(level_scale[g][m+1]);
        rho_den = longint'(level_scale[g][m]);
        rho     = round_div((rho_num * rho_num) << 14, rho_den * rho_den);
      end else begin
        rho = 64'd1 << 14;
      end
      norm16(ikappa * rho * longint'(w4), mant, sh);
      r.q.dist_scale_mant = 16'(mant);
      r.q.dist_scale_exp  = 8'(sh - 48 - 2 * dq);
    end
    if (d.ts || d.scaling_id >= 28) wmin = 16;
    else wmin = sl_min[bank][d.scaling_id];
    tw = wmin * level_scale[g][mq] * (1 << pq);
    r1 = (tw + (1 << (bdq - 1))) >> bdq;
    if (r1 > 32767) r1 = 32767;
    r.q.zero_thr     = 16'((r1 + 1) >> 1);
    r.q.bit_depth    = sp.bit_depth;
    r.q.qp_prime     = 7'(qp_step);
    r.q.dq           = 1'(dq);
    r.q.shift_p      = 4'(pq);
    r.q.rem_m        = 3'(mq);
    r.q.gamma        = 1'(gamma);
    r.q.bd_shift     = 4'(bdq);
    r.q.dz_offset    = d.intra ? dz_intra : dz_inter;
    cw               = (d.log2w > 5) ? 5 : int'(d.log2w);
    ch               = (d.log2h > 5) ? 5 : int'(d.log2h);
    r.hdr.tag        = d.tag;
    r.hdr.method     = dtq_method_e'(method);
    r.hdr.comp       = dtq_comp_e'(d.comp);
    r.hdr.ts         = d.ts;
    r.hdr.intra      = d.intra;
    r.hdr.log2w      = d.log2w;
    r.hdr.log2h      = d.log2h;
    r.hdr.cgs_w      = 4'(1 << (cw - 2));
    r.hdr.cgs_h      = 4'(1 << (ch - 2));
    r.hdr.scaling_id = d.scaling_id;
    r.hdr.bank       = 1'(bank);
    r.hdr.joint      = dtq_joint_e'(d.joint);
    r.hdr.csign      = d.csign;
    return r;
  endfunction

  // CbCr table of the test images: the standard's mapping with pivots (30, 30)
  // and (42, 36), at entry qPi + QpBdOffset
  function automatic int cbcr_mapping(int qpi);
    if (qpi <= 30) return qpi;
    if (qpi <= 42) return 30 + (6 + (qpi - 30) * 6) / 12;
    return 36 + (qpi - 42);
  endfunction

  // Coarse real-number check of the lambda fixed point against its definition
  function automatic bit lambda_close(dtq_job_t r, int bank);
    real step, lam, inv, kappa;
    int p, m, bd;
    if (r.q.dq || r.hdr.joint != JointNone) return 1'b1;
    p     = r.q.shift_p;
    m     = r.q.rem_m;
    bd    = r.q.bd_shift;
    step  = real'(16 * level_scale[r.q.gamma][m]) * (2.0 ** (p - bd));
    kappa = real'(kappa_tab[bank][r.q.qp_prime]) / (2.0 ** 24);
    lam   = kappa * step * step;
    inv   = real'(r.q.inv_lambda_mant) * (2.0 ** r.q.inv_lambda_exp);
    if (lam * 65536.0 >= 2.0 ** 47 || lam < 2.0 ** -6) return 1'b1;
    if ((real'(r.q.lambda) / 65536.0 - lam) > lam * 1e-3 + 2.0 ** -15) begin
      $display("  lambda %f expected %f", real'(r.q.lambda) / 65536.0, lam);
      return 1'b0;
    end
    if ((lam - real'(r.q.lambda) / 65536.0) > lam * 1e-3 + 2.0 ** -15) return 1'b0;
    if (ikappa_tab[bank][r.q.qp_prime] == 0) return 1'b1;
    inv = inv * lam * real'(kappa_tab[bank][r.q.qp_prime]) *
          real'(ikappa_tab[bank][r.q.qp_prime]) / (2.0 ** 48);
    if (!(inv > 0.99 && inv < 1.01)) $display("  inverse product %f", inv);
    return (inv > 0.99 && inv < 1.01);
  endfunction

  // Transform-skip rules of the QP derivation, checked on every response
  function automatic bit ts_rules_hold(dtq_job_t r);
    if (!r.hdr.ts) return 1'b1;
    return (r.q.gamma == 1'b0) && (r.q.dq == 1'b0) && (r.q.bd_shift == 4'd10) &&
        (r.hdr.method inside {MethodDz, MethodRdoq}) &&
        (r.q.qp_prime >= slice_params[r.hdr.bank].ts_min_qp);
  endfunction

  function automatic bit literal_match(dtq_job_t r, literal_t l);
    return (int'(r.q.qp_prime) == l.qp_prime) && (int'(r.q.shift_p) == l.shift_p) &&
        (int'(r.q.rem_m) == l.rem_m) && (int'(r.q.bd_shift) == l.bd_shift) &&
        (int'(r.q.zero_thr) == l.zero_thr) && (int'(r.hdr.method) == l.method);
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and response checker
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;
  always #1 clk = ~clk;

  int      cycle = 0;
  int      issue_cycle  [$];
  int      early_cycle  [$];
  expect_t early_pending[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $display("FAIL watchdog, still running after %0d cycles", WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Early answer: the announcement fields of the full answer, at its own latency
  always @(posedge clk) begin
    if (rst_n && early_valid) begin
      expect_t e;
      int      ic;
      if (early_pending.size() == 0) begin
        $display("FAIL unexpected early answer job %0d", early_job);
        failed++;
      end else begin
        e  = early_pending.pop_front();
        ic = early_cycle.pop_front();
        if (early_job != 5'(e.job) || early.zero_thr !== e.exp.q.zero_thr ||
            early.joint !== e.exp.hdr.joint || early.csign !== e.exp.hdr.csign ||
            (cycle - ic) != EarlyLatency) begin
          $display(
              "FAIL early answer of job %0d: job %0d T %0d/%0d joint %0d/%0d csign %0d/%0d latency %0d",
              e.job, early_job, early.zero_thr, e.exp.q.zero_thr, early.joint, e.exp.hdr.joint,
              early.csign, e.exp.hdr.csign, cycle - ic);
          failed++;
        end else begin
          early_checked++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && resp_valid) begin
      expect_t e;
      int      ic;
      got[resp_job] = resp;
      if (pending.size() == 0) begin
        $display("FAIL unexpected response job %0d", resp_job);
        failed++;
      end else begin
        e  = pending.pop_front();
        ic = issue_cycle.pop_front();
        if (resp_job != 5'(e.job) || resp !== e.exp || (cycle - ic) != RespLatency) begin
          $display("FAIL job %0d qp %0d after %0d passed, latency %0d", e.job, e.exp.q.qp_prime,
                   passed, cycle - ic);
          $display("  got hdr %p", resp.hdr);
          $display("  exp hdr %p", e.exp.hdr);
          $display("  got q %p", resp.q);
          $display("  exp q %p", e.exp.q);
          failed++;
        end else if (!lambda_close(resp, resp.hdr.bank)) begin
          $display("FAIL lambda fixed point off its definition, qP %0d lambda %h", resp.q.qp_prime,
                   resp.q.lambda);
          failed++;
        end else if (!ts_rules_hold(resp)) begin
          $display("FAIL transform-skip rules, job %0d qP %0d", e.job, resp.q.qp_prime);
          failed++;
        end else if (e.literal.valid && !literal_match(resp, e.literal)) begin
          $display("FAIL job %0d against the worked values: qP %0d/%0d p %0d/%0d m %0d/%0d", e.job,
                   resp.q.qp_prime, e.literal.qp_prime, resp.q.shift_p, e.literal.shift_p,
                   resp.q.rem_m, e.literal.rem_m);
          $display("  bd %0d/%0d T %0d/%0d method %0d/%0d", resp.q.bd_shift, e.literal.bd_shift,
                   resp.q.zero_thr, e.literal.zero_thr, resp.hdr.method, e.literal.method);
          failed++;
        end else begin
          passed++;
          if (resp.hdr.ts) ts_checked++;
          if (e.literal.valid) literal_checked++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic issue(dtq_desc_t d, int bank, int job);
    literal_t none;
    none = '{default: 0};
    issue_checked(d, bank, job, none);
  endtask

  task automatic issue_checked(dtq_desc_t d, int bank, int job, literal_t literal);
    expect_t e;
    @(negedge clk);
    req_valid = 1'b1;
    req_desc  = d;
    req_bank  = 1'(bank);
    req_job   = 5'(job);
    e.job     = job;
    e.exp     = (d.joint != 2'd0) ? reference_joint(d, bank) : reference(d, bank);
    e.literal = literal;
    if (literal.valid) literal_issued++;
    pending.push_back(e);
    issue_cycle.push_back(cycle);
    early_pending.push_back(e);
    early_cycle.push_back(cycle);
  endtask

  task automatic drain();
    idle();
    repeat (RespLatency + 2) @(posedge clk);
  endtask

  task automatic idle();
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic random_desc(output dtq_desc_t d, input int comp, input int qp);
    d       = '0;
    d.tag   = 8'($urandom);
    d.comp  = 2'(comp);
    d.qp    = 7'(qp);
    d.ts    = ($urandom % 4) == 0;
    d.log2w = 3'(2 + $urandom % 5);
    d.log2h = 3'(2 + $urandom % 5);
    if (d.ts) begin
      d.log2w = 3'(2 + $urandom % 4);
      d.log2h = 3'(2 + $urandom % 4);
    end
    d.method     = 3'($urandom % 4);
    d.intra      = 1'($urandom);
    d.scaling_id = (($urandom % 4) == 0) ? 5'd31 : 5'($urandom % 28);
    d.csign      = 1'($urandom);
  endtask

  // Joint job of a random mode: Cb codes modes 1 and 2, Cr mode 3, and an
  // inter job takes mode 2 only
  task automatic random_joint_desc(output dtq_desc_t d, input int qp);
    random_desc(d, 1, qp);
    d.joint = 2'(1 + $urandom % 3);
    d.comp  = (d.joint == 2'd3) ? 2'd2 : 2'd1;
    d.intra = (d.joint != 2'd2) ? 1'b1 : 1'($urandom);
    if (d.log2w > 3'd5) d.log2w = 3'd5;
    if (d.log2h > 3'd5) d.log2h = 3'd5;
  endtask

  // ---------------------------------------------------------------------------
  // Transform skip at the QP limits of 10 bits
  // ---------------------------------------------------------------------------

  int ts_min_values[4] = '{0, 4, 16, 40};

  function automatic dtq_desc_t ts_desc(int comp, int qp, int method);
    dtq_desc_t d;
    d            = '0;
    d.tag        = 8'($urandom);
    d.comp       = 2'(comp);
    d.qp         = 7'(qp);
    d.ts         = 1'b1;
    d.log2w      = 3'd3;
    d.log2h      = 3'd2;
    d.method     = 3'(method);
    d.intra      = 1'($urandom);
    d.scaling_id = 5'($urandom % 28);
    return d;
  endfunction

  // Worked values for bank 1 (10 bits, QpBdOffset 12): qP from the
  // derivation, then p, m, bd = 10 and T from the flat weight 16.
  function automatic literal_t ts_literal(int qp_prime, int method);
    literal_t l;
    int level_a, r1;
    l.valid    = 1'b1;
    l.qp_prime = qp_prime;
    l.shift_p  = qp_prime / 6;
    l.rem_m    = qp_prime % 6;
    l.bd_shift = 10;
    l.method   = (method == 2 || method == 3) ? 1 : method;
    level_a    = level_scale[0][l.rem_m];
    r1         = (16 * level_a * (1 << l.shift_p) + 512) >> 10;
    l.zero_thr = (r1 + 1) >> 1;
    return l;
  endfunction

  function automatic int at_least(int value, int floor_value);
    return (value > floor_value) ? value : floor_value;
  endfunction

  task automatic issue_ts(int comp, int qp, int method, int qp_prime, inout int job);
    issue_checked(ts_desc(comp, qp, method), 1, job, ts_literal(qp_prime, method));
    job = (job + 1) % NumJobs;
  endtask

  task automatic run_ts_limits(inout int job);
    dtq_slice_params_t saved;
    int                saved_chroma[2][NumQpIdx];
    saved        = slice_params[1];
    saved_chroma = chroma_tab[1];
    drain();

    // Chroma table entries that the worked values rely on
    chroma_tab[1][0][0]  = -12;
    chroma_tab[1][1][0]  = -12;
    chroma_tab[1][0][75] = 63;
    chroma_tab[1][1][75] = 63;
    chroma_tab[1][0][32] = 10;

    for (int pass = 0; pass < 2; pass++) begin
      // Without and then with the chroma offsets
      slice_params[1].cb_qp_offset = (pass == 0) ? 5'sd0 : 5'sd12;
      slice_params[1].cr_qp_offset = (pass == 0) ? 5'sd0 : -5'sd12;
      foreach (ts_min_values[i]) begin
        int min_qp;
        min_qp                    = ts_min_values[i];
        slice_params[1].ts_min_qp = 7'(min_qp);
        drain();

        for (int method = 0; method < 4; method++) begin
          // Luma at -12, at the minimum, one either side, and at 63
          issue_ts(0, -12, method, at_least(0, min_qp), job);
          issue_ts(0, 63, method, at_least(75, min_qp), job);
          for (int qp = min_qp - 13; qp <= min_qp - 11; qp++) begin
            if (qp >= -12 && qp <= 63) issue_ts(0, qp, method, at_least(qp + 12, min_qp), job);
          end

          // Cb at -12: qPc -12, plus the offset, clipped, plus 12
          issue_ts(1, -12, method, at_least((pass == 0) ? 0 : 12, min_qp), job);
          // Cr at 63: qPc 63, less 12 with the offset
          issue_ts(2, 63, method, at_least((pass == 0) ? 75 : 63, min_qp), job);
          // Cb at 20: table entry 32 gives qPc 10
          issue_ts(1, 20, method, at_least((pass == 0) ? 22 : 34, min_qp), job);
        end

        // Every QP of the range, each component, against the reference
        for (int comp = 0; comp < 3; comp++) begin
          for (int qp = -12; qp <= 63; qp++) begin
            issue(ts_desc(comp, qp, int'($urandom % 4)), 1, job);
            job = (job + 1) % NumJobs;
          end
        end
        drain();
      end
    end

    slice_params[1] = saved;
    chroma_tab[1]   = saved_chroma;
  endtask

  // ---------------------------------------------------------------------------
  // Joint jobs: worked QPs, twins of ordinary Cb and Cr jobs
  // ---------------------------------------------------------------------------
  int joint_pair_checks = 0;

  function automatic dtq_desc_t joint_desc(int joint, int qp, int method, bit ts);
    dtq_desc_t d;
    d            = '0;
    d.tag        = 8'($urandom);
    d.joint      = 2'(joint);
    d.csign      = 1'($urandom);
    d.comp       = (joint == 3) ? 2'd2 : 2'd1;
    d.qp         = 7'(qp);
    d.ts         = ts;
    d.log2w      = 3'd3;
    d.log2h      = 3'd3;
    d.method     = 3'(method);
    d.intra      = 1'b1;
    d.scaling_id = 5'd31;
    return d;
  endfunction

  task automatic issue_joint(dtq_desc_t d, literal_t literal, inout int job);
    issue_checked(d, 1, job, literal);
    job = (job + 1) % NumJobs;
  endtask

  function automatic real scale_value(logic [15:0] mant, logic signed [7:0] exponent);
    int shift;
    shift = int'(exponent);
    return real'(mant) * (2.0 ** shift);
  endfunction

  function automatic bit ratio_near(real num, real den, real ratio, real tolerance);
    if (den == 0.0) return num == 0.0;
    return (num / den > ratio * (1.0 - tolerance)) && (num / den < ratio * (1.0 + tolerance));
  endfunction

  function automatic bit same_step(dtq_job_t a, dtq_job_t b);
    return (a.q.bit_depth == b.q.bit_depth) && (a.q.qp_prime == b.q.qp_prime) &&
        (a.q.dq == b.q.dq) && (a.q.shift_p == b.q.shift_p) && (a.q.rem_m == b.q.rem_m) &&
        (a.q.gamma == b.q.gamma) && (a.q.bd_shift == b.q.bd_shift) &&
        (a.q.dz_offset == b.q.dz_offset) && (a.q.zero_thr == b.q.zero_thr) &&
        (a.hdr.method == b.hdr.method) && (a.hdr.comp == b.hdr.comp);
  endfunction

  // Delta of a response's step QP over Delta of its twin's, squared
  function automatic real step_ratio(dtq_job_t joint, dtq_job_t twin);
    real num, den;
    int joint_shift, twin_shift;
    joint_shift = int'(joint.q.shift_p) - int'(joint.q.bd_shift);
    twin_shift  = int'(twin.q.shift_p) - int'(twin.q.bd_shift);
    num         = real'(level_scale[joint.q.gamma][joint.q.rem_m]) * (2.0 ** joint_shift);
    den         = real'(level_scale[twin.q.gamma][twin.q.rem_m]) * (2.0 ** twin_shift);
    return (num * num) / (den * den);
  endfunction

  // A joint job against its ordinary twin of the same component and QpY:
  // mode 2 keeps the twin's lambda and doubles its inverse lambda, modes 1 and
  // 3 differ from the twin only by 5/4 in the inverse lambda and the
  // distortion scale
  task automatic check_twin(int joint, dtq_job_t a, dtq_job_t b);
    bit ok;
    real il_a, il_b, ds_a, ds_b;
    il_a = scale_value(a.q.inv_lambda_mant, a.q.inv_lambda_exp);
    il_b = scale_value(b.q.inv_lambda_mant, b.q.inv_lambda_exp);
    ds_a = scale_value(a.q.dist_scale_mant, a.q.dist_scale_exp);
    ds_b = scale_value(b.q.dist_scale_mant, b.q.dist_scale_exp);
    if (joint == 2) begin
      ok = (a.q.lambda == b.q.lambda) && (a.q.inv_lambda_mant == b.q.inv_lambda_mant) &&
          ((b.q.inv_lambda_mant == '0) || (a.q.inv_lambda_exp == b.q.inv_lambda_exp + 8'sd1)) &&
          ratio_near(ds_a, ds_b, 2.0 * step_ratio(a, b), 2.0 ** -9);
    end else begin
      ok = same_step(a, b) && (a.q.lambda == b.q.lambda) &&
          ratio_near(il_a, il_b, 1.25, 2.0 ** -14) && ratio_near(ds_a, ds_b, 1.25, 2.0 ** -14);
    end
    ok = ok && (a.hdr.joint == dtq_joint_e'(joint)) && (b.hdr.joint == JointNone);
    if (!ok) begin
      $display("FAIL joint mode %0d against its twin, QpY step %0d lambda %h/%h", joint,
               a.q.qp_prime, a.q.lambda, b.q.lambda);
      $display("  inverse lambda %h*2^%0d / %h*2^%0d, distortion scale %h*2^%0d / %h*2^%0d",
               a.q.inv_lambda_mant, a.q.inv_lambda_exp, b.q.inv_lambda_mant, b.q.inv_lambda_exp,
               a.q.dist_scale_mant, a.q.dist_scale_exp, b.q.dist_scale_mant, b.q.dist_scale_exp);
      failed++;
    end else begin
      joint_pair_checks++;
    end
  endtask

  task automatic run_joint(inout int job);
    dtq_slice_params_t saved;
    literal_t          none;
    int                first;
    int                modes [$];
    none  = '{default: 0};
    saved = slice_params[1];
    drain();

    // Qp'CbCr worked by hand: 10 bits, CbCr entry 40 is 35 and 63 is 57, an
    // 8x8 block (bd 8) with the flat weight
    slice_params[1].cbcr_qp_offset = -5'sd2;
    slice_params[1].ts_min_qp      = 7'd50;
    drain();
    issue_joint(joint_desc(2, 40, 1, 1'b0), '{1, 45, 7, 3, 8, 228, 1}, job);
    issue_joint(joint_desc(2, 40, 3, 1'b0), '{1, 45, 7, 4, 9, 128, 3}, job);
    issue_joint(joint_desc(2, 63, 1, 1'b0), '{1, 67, 11, 1, 8, 2880, 1}, job);
    issue_joint(joint_desc(2, -12, 1, 1'b0), '{1, 0, 0, 0, 8, 2, 1}, job);
    // Transform skip raises Qp'CbCr 45 to the minimum 50 (bd 10)
    issue_joint(joint_desc(2, 40, 1, 1'b1), '{1, 50, 8, 2, 10, 102, 1}, job);
    issue_joint(joint_desc(2, 40, 3, 1'b1), '{1, 50, 8, 2, 10, 102, 1}, job);
    drain();
    slice_params[1].cbcr_qp_offset = 5'sd6;
    slice_params[1].ts_min_qp      = 7'd40;
    drain();
    issue_joint(joint_desc(2, 63, 1, 1'b0), '{1, 75, 12, 3, 8, 7296, 1}, job);
    issue_joint(joint_desc(2, 40, 1, 1'b0), '{1, 53, 8, 5, 8, 576, 1}, job);
    issue_joint(joint_desc(2, -12, 1, 1'b0), '{1, 6, 1, 0, 8, 3, 1}, job);
    // A minimum below Qp'CbCr 53 leaves it (bd 10)
    issue_joint(joint_desc(2, 40, 0, 1'b1), '{1, 53, 8, 5, 10, 144, 0}, job);
    drain();

    // Every mode against its twin over the whole QP range, with both offsets
    // and with a transform-skip minimum that binds
    foreach (ts_min_values[i]) begin
      slice_params[1].ts_min_qp      = 7'(ts_min_values[i]);
      slice_params[1].cbcr_qp_offset = (i % 2 == 0) ? -5'sd2 : 5'sd6;
      drain();
      for (int joint = 1; joint <= 3; joint++) begin
        for (int qp = -12; qp <= 63; qp += 8) begin
          first = job;
          for (int k = 0; k < 8; k++) begin
            dtq_desc_t d;
            dtq_desc_t twin;
            random_joint_desc(d, (qp + k > 63) ? 63 : qp + k);
            d.joint    = 2'(joint);
            d.comp     = (joint == 3) ? 2'd2 : 2'd1;
            d.intra    = (joint == 2) ? d.intra : 1'b1;
            twin       = d;
            twin.joint = 2'd0;
            twin.csign = 1'b0;
            issue(d, 1, job);
            job = (job + 1) % NumJobs;
            issue(twin, 1, job);
            job = (job + 1) % NumJobs;
          end
          drain();
          for (int k = 0; k < 8; k++) begin
            check_twin(joint, got[(first+2*k)%NumJobs], got[(first+2*k+1)%NumJobs]);
          end
        end
      end
    end

    slice_params[1] = saved;
    drain();
  endtask

  initial begin
    dtq_desc_t d;
    int        job;
    passed = 0;
    failed = 0;
    req_valid = 1'b0;
    req_desc = '0;
    req_bank = 1'b0;
    req_job = '0;
    dz_intra = 9'd171;
    dz_inter = 9'd85;
    slice_params[0] = '{
        bit_depth: 4'd8,
        cb_qp_offset: -5'sd2,
        cr_qp_offset: 5'sd3,
        ts_min_qp: 7'd4,
        cbcr_qp_offset: 5'sd3
    };
    slice_params[1] = '{
        bit_depth: 4'd10,
        cb_qp_offset: 5'sd12,
        cr_qp_offset: -5'sd12,
        ts_min_qp: 7'd16,
        cbcr_qp_offset: -5'sd2
    };
    for (int b = 0; b < NumBanks; b++) begin
      for (int i = 0; i < NumQpIdx; i++) begin
        // chroma tables: a plausible piecewise-linear map with random jitter
        chroma_tab[b][0][i] = clip3(-6 * (2 * b), 63, i - 6 * (2 * b) - int'($urandom % 4));
        chroma_tab[b][1][i] = clip3(-6 * (2 * b), 63, i - 6 * (2 * b) - int'($urandom % 6));
        cbcr_tab[b][i] = (b == 1) ? cbcr_mapping(i - 12) : clip3(0, 63, i - int'($urandom % 8));
        kappa_tab[b][i] = longint'($urandom % (1 << 25)) + 64'd65537;
        ikappa_tab[b][i] = ((64'd1 << 48) / kappa_tab[b][i]) & 64'hffff_ffff;
      end
      kappa_tab[b][5]  = 64'hffff_ffff;
      ikappa_tab[b][5] = 64'd65536;
      ikappa_tab[b][6] = 64'd0;
      for (int id = 0; id < NumScalingLists; id++) begin
        sl_min[b][id] = 8'(1 + $urandom % 40);
      end
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Whole QP range at 8 and 10 bits, every component, back to back
    job = 0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int comp = 0; comp < 3; comp++) begin
        for (int qp = -6 * (int'(slice_params[b].bit_depth) - 8); qp <= 63; qp++) begin
          random_desc(d, comp, qp);
          issue(d, b, job);
          job = (job + 1) % NumJobs;
        end
      end
    end

    // Whole QP range of every joint mode
    for (int b = 0; b < NumBanks; b++) begin
      for (int joint = 1; joint <= 3; joint++) begin
        for (int qp = -6 * (int'(slice_params[b].bit_depth) - 8); qp <= 63; qp++) begin
          random_joint_desc(d, qp);
          d.joint = 2'(joint);
          d.comp  = (joint == 3) ? 2'd2 : 2'd1;
          d.intra = (joint == 2) ? d.intra : 1'b1;
          issue(d, b, job);
          job = (job + 1) % NumJobs;
        end
      end
    end

    // Random spacing and random fields, a quarter of the jobs joint
    for (int n = 0; n < 2000; n++) begin
      int b;
      int qp;
      b  = int'($urandom % 2);
      qp = int'($urandom % (64 + 6 * (2 * b))) - 6 * (2 * b);
      if (($urandom % 4) == 0) random_joint_desc(d, qp);
      else random_desc(d, int'($urandom % 3), qp);
      issue(d, b, job);
      job = (job + 1) % NumJobs;
      repeat ($urandom % 3) idle();
    end
    idle();
    repeat (RespLatency + 2) @(posedge clk);

    // Transform skip at its minimum QP and at the 10-bit limits
    run_ts_limits(job);

    // Joint jobs, worked QPs and twins
    run_joint(job);

    // Reset in mid-traffic: responses in flight are lost
    for (int n = 0; n < 5; n++) begin
      random_desc(d, 1, 20);
      issue(d, 0, job);
      job = (job + 1) % NumJobs;
    end
    @(negedge clk);
    req_valid = 1'b0;
    rst_n     = 1'b0;
    pending.delete();
    issue_cycle.delete();
    early_pending.delete();
    early_cycle.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    if (resp_valid !== 1'b0 || early_valid !== 1'b0) begin
      $display("FAIL valid in the first cycle after reset");
      failed++;
    end
    for (int n = 0; n < 50; n++) begin
      random_desc(d, int'($urandom % 3), 10 + n);
      issue(d, int'($urandom % 2), job);
      job = (job + 1) % NumJobs;
    end
    idle();
    repeat (RespLatency + 2) @(posedge clk);

    repeat (10) @(posedge clk);
    if (pending.size() != 0 || early_pending.size() != 0) begin
      $display("FAIL %0d job responses and %0d early answers missing", pending.size(),
               early_pending.size());
      failed++;
    end
    $display(
        "transform-skip responses %0d, worked-value checks %0d, joint twins %0d, early answers %0d",
        ts_checked, literal_checked, joint_pair_checks, early_checked);
    if (early_checked != passed) begin
      $display("FAIL %0d early answers checked against %0d full answers", early_checked, passed);
      failed++;
    end
    if (joint_pair_checks < 300) begin
      $display("FAIL only %0d joint twin checks", joint_pair_checks);
      failed++;
    end
    if (literal_checked == 0 || literal_checked != literal_issued) begin
      $display("FAIL %0d worked-value checks passed of %0d issued", literal_checked,
               literal_issued);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
