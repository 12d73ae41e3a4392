// =============================================================================
// tb_cand_gen.sv : candidate generator self-checking testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_cand_gen;
  import dtq_pkg::*;

  localparam int CandLatency = 10;

  logic                           clk;
  logic                           rst_n;
  logic                           setup_valid;
  logic                           setup_slot;
  dtq_dispatch_t                  setup;
  logic                           in_valid;
  logic                           in_ready;
  dtq_cand_in_t                   in_coef;
  logic                           out_valid;
  dtq_cand_rec_t                  out_rec;
  logic          [CostPointW-1:0] cost_point  [NumSlots];
  logic signed   [  CostPointW:0] rate_shift  [NumSlots];

  dtq_cand_gen dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .setup_valid_i(setup_valid),
      .setup_slot_i (setup_slot),
      .setup_i      (setup),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_i         (in_coef),
      .out_valid_o  (out_valid),
      .out_o        (out_rec),
      .cost_point_o (cost_point),
      .rate_shift_o (rate_shift)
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
    return x >> (-s);
  endfunction

  function automatic int cost_point_ref(dtq_dispatch_t d);
    int lm, lr, fb;
    lm = (d.info.max_mag == 0) ? 0 : floor_log2(longint'(d.info.max_mag)) + 1;
    lr = ((d.params.hdr.log2w > 5) ? 5 : int'(d.params.hdr.log2w)) +
         ((d.params.hdr.log2h > 5) ? 5 : int'(d.params.hdr.log2h));
    fb = 29 - lr - 2 * lm - int'(d.params.q.inv_lambda_exp);
    if (fb < 0) fb = 0;
    if (fb > 24) fb = 24;
    return fb;
  endfunction

  // Weight of a position: 16 for transform skip, a weight of 0 counts as 1
  function automatic longint unsigned weight_ref(dtq_dispatch_t d, dtq_cand_in_t c);
    if (d.params.hdr.ts) return 16;
    return (c.weight == 0) ? 1 : longint'(c.weight);
  endfunction

  // Effective method: transform skip is never DQ, and its DQ and SDH jobs run as RDOQ
  function automatic int mode_ref(dtq_dispatch_t d);
    if (d.params.hdr.method == MethodDz) return 0;
    if (d.params.hdr.ts) return 1;
    return d.params.q.dq ? 2 : 1;
  endfunction

  function automatic dtq_cand_rec_t reference(dtq_dispatch_t d, dtq_cand_in_t c);
    dtq_cand_rec_t r;
    longint unsigned mag, w, sw, m_recip, v, wn, sp, d2, dc, levels[2][2], recon[2][2];
    longint unsigned num, den;
    longint diff;
    int sv, fb, mode, g, mq, shd, ka;
    bit valid[2][2];
    r          = '0;
    r.slot     = c.slot;
    r.job      = c.job;
    r.scan_pos = c.scan_pos;
    r.pos_x    = c.pos_x;
    r.pos_y    = c.pos_y;
    r.cg_first = c.cg_first;
    r.cg_last  = c.cg_last;
    r.blk_last = c.blk_last;
    r.coef     = c.coef;
    r.weight   = c.weight;
    fb         = cost_point_ref(d);
    g          = d.params.q.gamma;
    mq         = d.params.q.rem_m;
    mag        = (c.coef < 0) ? longint'(-int'(c.coef)) : longint'(c.coef);
    w          = weight_ref(d, c);
    sw         = floor_log2(w);
    m_recip    = (((64'd1 << (19 + sw)) / w) * ((64'd1 << 24) / level_scale[g][mq])) >> 14;
    sv         = 17 + int'(sw) + int'(d.params.q.shift_p) - int'(d.params.q.bd_shift);
    v          = (mag * m_recip) >> sv;
    if (v > (64'd1 << 29) - 1) v = (64'd1 << 29) - 1;
    mode = mode_ref(d);
    // Exact x = num / den in steps, scaled by 2^10
    num  = mag << (10 + int'(d.params.q.bd_shift) - int'(d.params.q.shift_p));
    den  = w * longint'(level_scale[g][mq]);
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
      if (ka != int'((v + 8 * longint'(d.params.q.dz_offset)) >> 12) && ka <= 32767) exact_ups++;
      if (ka > 32767) ka = 32767;
      if (ka >= 1) begin
        valid[0][ka%2] = 1'b1;
        levels[0][ka%2] = ka;
        recon[0][ka%2] = ka;
        r.zero_ok = 1'b0;
      end
    end else if (mode == 1) begin
      ka = int'((num + 512 * den) / (1024 * den));
      if (ka != int'((v + 2048) >> 12) && ka <= 32767) exact_ups++;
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
        if (ka != int'((q == 0) ? (v >> 13) : ((v + 4096) >> 13)) && ka <= 32766) exact_ups++;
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
          d2 = (dc * dc) >> 12;
          r.cand[q][p].valid = 1'b1;
          r.cand[q][p].level = 15'(levels[q][p]);
          r.cand[q][p].cost = 48'(shl48(d2 * sp, shd));
          r.cand[q][p].qerr = 16'((diff > 32767) ? 32767 : ((diff < -32768) ? -32768 : diff));
        end
      end
    end
    r.dist_zero = 48'(shl48(mag * mag * longint'(d.params.q.inv_lambda_mant),
                            int'(d.params.q.inv_lambda_exp) + fb));
    r.qerr_zero = 16'((v > 32767) ? 32767 : v);
    return r;
  endfunction

  // Coarse check of v against |c| / Delta in real numbers
  function automatic bit v_close(dtq_dispatch_t d, dtq_cand_in_t c);
    real step, ideal;
    longint unsigned v, mag, w, sw, m_recip;
    int sv;
    mag = (c.coef < 0) ? longint'(-int'(c.coef)) : longint'(c.coef);
    w = weight_ref(d, c);
    step = real'(w) * real'(level_scale[d.params.q.gamma][d.params.q.rem_m]) *
        $pow(2.0, real'(int'(d.params.q.shift_p) - int'(d.params.q.bd_shift)));
    ideal = real'(mag) / step;
    sw = floor_log2(w);
    m_recip = (((64'd1 << (19 + sw)) / w) *
               ((64'd1 << 24) / level_scale[d.params.q.gamma][d.params.q.rem_m])) >> 14;
    sv = 17 + int'(sw) + int'(d.params.q.shift_p) - int'(d.params.q.bd_shift);
    v = (mag * m_recip) >> sv;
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

  dtq_cand_rec_t expected   [$];
  int            issue_cycle[$];
  hand_t         hand       [$];
  int            ts_records;
  int            cycle = 0;
  int            passed;
  int            failed;
  int            exact_ups;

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
      if (expected.size() == 0) begin
        $display("FAIL unexpected record");
        failed++;
      end else begin
        e  = expected.pop_front();
        ic = issue_cycle.pop_front();
        check_hand(hand.pop_front());
        if (out_rec !== e || (cycle - ic) != CandLatency) begin
          $display("FAIL coef %0d weight %0d latency %0d", $signed(e.coef), e.weight, cycle - ic);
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
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  dtq_dispatch_t slot_job    [NumSlots];
  int            job_counter;

  function automatic dtq_dispatch_t random_job(int extreme);
    dtq_dispatch_t d;
    int qp, qpq, size_sum, bit_depth;
    d                   = '0;
    d.job               = 5'(job_counter);
    d.params.hdr.ts     = ($urandom % 6) == 0;
    d.params.hdr.log2w  = 3'(2 + $urandom % (d.params.hdr.ts ? 4 : 5));
    d.params.hdr.log2h  = 3'(2 + $urandom % (d.params.hdr.ts ? 4 : 5));
    d.params.hdr.method = dtq_method_e'($urandom % 4);
    // The QP unit writes RDOQ for a transform-skip DQ or SDH job; half of them keep the
    // descriptor's method here, which must give the same candidates
    if (d.params.hdr.ts && d.params.hdr.method != MethodDz && ($urandom % 2)) begin
      d.params.hdr.method = MethodRdoq;
    end
    d.params.q.dq = (d.params.hdr.method == MethodDq) && !d.params.hdr.ts;
    bit_depth     = ($urandom % 2) ? 10 : 8;
    qp            = int'($urandom % (64 + 6 * (bit_depth - 8)));
    if (extreme == 1) qp = 0;
    if (extreme == 2) qp = 63 + 6 * (bit_depth - 8);
    qpq = qp + int'(d.params.q.dq);
    size_sum = int'(d.params.hdr.log2w) + int'(d.params.hdr.log2h);
    d.params.q.gamma = !d.params.hdr.ts && (size_sum % 2 == 1);
    d.params.q.shift_p = 4'(qpq / 6);
    d.params.q.rem_m = 3'(qpq % 6);
    d.params.q.bd_shift  = d.params.hdr.ts ? 4'd10 :
                           4'(bit_depth + int'(d.params.q.gamma) + size_sum / 2 - 5 +
                              int'(d.params.q.dq));
    d.params.q.dz_offset = 9'($urandom);
    d.params.q.inv_lambda_mant = 16'(32768 + $urandom % 32768);
    d.params.q.inv_lambda_exp = 8'(-int'($urandom % 60) - 20);
    d.params.q.dist_scale_mant = 16'(32768 + $urandom % 32768);
    d.params.q.dist_scale_exp = 8'(-int'($urandom % 40) - 15);
    if (extreme != 0) begin
      d.params.q.inv_lambda_exp = 8'(($urandom % 2) ? -90 : 10);
      d.params.q.dist_scale_exp = 8'(($urandom % 2) ? -63 : 0);
    end
    d.info.max_mag = 15'($urandom % 32768);
    job_counter    = (job_counter + 1) % NumJobs;
    return d;
  endfunction

  function automatic dtq_cand_in_t random_coef(int slot, int kind);
    dtq_cand_in_t c;
    int           value;
    c          = '0;
    c.slot     = 1'(slot);
    c.job      = slot_job[slot].job;
    c.scan_pos = 10'($urandom);
    c.pos_x    = 5'($urandom);
    c.pos_y    = 5'($urandom);
    c.cg_first = 1'($urandom);
    c.cg_last  = 1'($urandom);
    c.blk_last = 1'($urandom);
    c.weight   = ($urandom % 3 == 0) ? 8'd16 : 8'($urandom);
    case (kind)
      0: value = int'($urandom % 129) - 64;
      1: value = int'($urandom % 4097) - 2048;
      2: value = int'($urandom % 65536) - 32768;
      3: value = ($urandom % 2) ? 32767 : -32768;
      default: begin
        // Near or on a half step: |c| = n * w * a / 2^(E + 1)
        longint unsigned step2;
        int e1;
        e1 = int'(slot_job[slot].params.q.bd_shift) - int'(slot_job[slot].params.q.shift_p) + 1;
        step2 = longint'(weight_ref(slot_job[slot], c)) *
            longint'(level_scale[slot_job[slot].params.q.gamma][slot_job[slot].params.q.rem_m]);
        step2 = longint'($urandom % 64 + 1) * step2;
        step2 = (e1 >= 0) ? (step2 >> e1) : (step2 << (-e1));
        value = (step2 > 32767) ? int'($urandom % 32768) : int'(step2);
        if ($urandom % 2) value = -value;
      end
    endcase
    c.coef = 16'(value);
    return c;
  endfunction

  task automatic do_setup(int slot, dtq_dispatch_t d);
    @(negedge clk);
    in_valid       = 1'b0;
    setup_valid    = 1'b1;
    setup_slot     = 1'(slot);
    setup          = d;
    slot_job[slot] = d;
    @(negedge clk);
    setup_valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic push(dtq_cand_in_t c, hand_t h = '{default: 0});
    @(negedge clk);
    in_valid = 1'b1;
    in_coef  = c;
    expected.push_back(reference(slot_job[c.slot], c));
    issue_cycle.push_back(cycle);
    hand.push_back(h);
    if (slot_job[c.slot].params.hdr.ts) ts_records++;
    if (!v_close(slot_job[c.slot], c)) begin
      $display("FAIL v off its definition, coef %0d weight %0d", $signed(c.coef), c.weight);
      failed++;
    end
  endtask

  // Transform skip at qP 16: p = 2, m = 4, bd = 10, so the step is
  // 16 * 64 * 2^(2 - 10) = 4 and x = |c| / 4 whatever weight the port gives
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
      d                    = random_job(0);
      d.params.hdr.ts      = 1'b1;
      d.params.hdr.log2w   = 3'd2;
      d.params.hdr.log2h   = 3'd3;
      d.params.hdr.method  = methods[m];
      d.params.q.dq        = 1'b0;
      d.params.q.gamma     = 1'b0;
      d.params.q.shift_p   = 4'd2;
      d.params.q.rem_m     = 3'd4;
      d.params.q.bd_shift  = 4'd10;
      d.params.q.dz_offset = 9'(offsets[m]);
      do_setup(0, d);
      do_setup(1, d);
      for (int k = 0; k < 5; k++) begin
        dtq_cand_in_t c;
        hand_t        h;
        c         = random_coef(k % 2, 0);
        c.coef    = 16'(coefs[k]);
        c.weight  = (k % 2) ? 8'd200 : 8'd16;
        h.active  = 1'b1;
        h.level   = '{'{want[m][k][0], want[m][k][1]}, '{0, 0}};
        h.zero_ok = 1'(want[m][k][2]);
        push(c, h);
      end
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  initial begin
    passed      = 0;
    failed      = 0;
    exact_ups   = 0;
    ts_records  = 0;
    job_counter = 0;
    setup_valid = 1'b0;
    setup_slot  = 1'b0;
    setup       = '0;
    in_valid    = 1'b0;
    in_coef     = '0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    if (in_ready !== 1'b0) begin
      $display("FAIL ready in the first cycle after reset");
      failed++;
    end

    directed_ts();

    for (int blk = 0; blk < 400; blk++) begin
      int extreme;
      extreme = (blk % 10 == 9) ? 1 + blk % 2 : 0;
      do_setup(0, random_job(extreme));
      do_setup(1, random_job(0));
      if (cost_point[0] !== 5'(cost_point_ref(
              slot_job[0]
          )) || rate_shift[0] !== 6'(cost_point_ref(
              slot_job[0]
          ) - 8)) begin
        $display("FAIL cost point %0d expected %0d", cost_point[0], cost_point_ref(slot_job[0]));
        failed++;
      end else begin
        passed++;
      end
      for (int n = 0; n < 64; n++) begin
        push(random_coef(n % 2, int'($urandom % 5)));
        // Reset in mid-stream: records in flight are lost, slots need a new set-up
        if (blk == 200 && n == 30) begin
          @(negedge clk);
          in_valid = 1'b0;
          rst_n    = 1'b0;
          expected.delete();
          issue_cycle.delete();
          hand.delete();
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          #0.1;
          if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
            $display("FAIL ready or valid in the first cycle after reset");
            failed++;
          end
          do_setup(0, random_job(0));
          do_setup(1, random_job(0));
        end
      end
      @(negedge clk);
      in_valid = 1'b0;
    end
    repeat (CandLatency + 3) @(posedge clk);
    if (expected.size() != 0) begin
      $display("FAIL %0d records missing", expected.size());
      failed++;
    end
    if (exact_ups < 20) begin
      $display("FAIL too few levels set by the exact compare: %0d", exact_ups);
      failed++;
    end
    if (ts_records < 1000) begin
      $display("FAIL too few transform-skip records: %0d", ts_records);
      failed++;
    end
    $display("levels set by the exact compare %0d", exact_ups);
    $display("transform-skip records %0d", ts_records);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
