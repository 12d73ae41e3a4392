// =============================================================================
// tb_group_dec.sv : group decision and sign hiding testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_group_dec;
  import dtq_pkg::*;

  logic              clk;
  logic              rst_n;
  logic              hdr_valid;
  logic              hdr_ready;
  dtq_blk_hdr_t      hdr;
  logic              beat_valid;
  logic              beat_ready;
  dtq_decided_beat_t beat;
  logic              tile_valid;
  logic              tile_ready;
  dtq_cg_tile_t      tile;

  dtq_group_dec dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .hdr_valid_i (hdr_valid),
      .hdr_ready_o (hdr_ready),
      .hdr_i       (hdr),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .tile_valid_o(tile_valid),
      .tile_ready_i(tile_ready),
      .tile_o      (tile)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Cycles from the accept of a CG's second beat to its tile, output ready
  localparam int TileLatency = 8;
  // Bounds on every wait, in clock cycles
  localparam int WaitLimit = 2000;
  localparam int MaxCycles = 200000;

  // ---------------------------------------------------------------------------
  // Reference model, written from the specification
  // ---------------------------------------------------------------------------
  int scan_x[16] = '{0, 0, 1, 0, 1, 2, 0, 1, 2, 3, 1, 2, 3, 2, 3, 3};
  int scan_y[16] = '{0, 1, 0, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 3, 2, 3};

  function automatic int floor_log2(longint unsigned x);
    int n;
    n = 0;
    while ((x >> (n + 1)) != 0) n++;
    return n;
  endfunction

  function automatic longint shl49s(longint x, int s);
    longint limit;
    longint mag;
    limit = (64'sd1 <<< 48) - 1;
    if (s >= 0) begin
      if (x == 0) return 0;
      mag = (x < 0) ? -x : x;
      if (s >= 48 || floor_log2(mag) + s >= 48) return (x < 0) ? -limit : limit;
      return x <<< s;
    end
    if (-s >= 63) return (x < 0) ? -1 : 0;
    return x >>> (-s);
  endfunction

  // The bound on |x| is max |c|, or max |c| + 1 for a joint job
  function automatic int cost_point_ref(dtq_dispatch_t d);
    int lm, lr, fb;
    longint bound;
    bound = longint'(d.info.max_mag) + ((d.params.hdr.joint != JointNone) ? 1 : 0);
    lm = (bound == 0) ? 0 : floor_log2(bound) + 1;
    lr = ((d.params.hdr.log2w > 5) ? 5 : int'(d.params.hdr.log2w)) +
         ((d.params.hdr.log2h > 5) ? 5 : int'(d.params.hdr.log2h));
    fb = 29 - lr - 2 * lm - int'(d.params.q.inv_lambda_exp);
    if (fb < 0) fb = 0;
    if (fb > 24) fb = 24;
    return fb;
  endfunction

  function automatic longint move_cost(dtq_dispatch_t d, dtq_decided_t it, bit down);
    longint w, sw, wn, sp, x, rate;
    int fb, shd;
    fb   = cost_point_ref(d);
    w    = (it.weight == 0) ? 1 : longint'(it.weight);
    sw   = floor_log2(w);
    wn   = w << (7 - sw);
    sp   = (wn * wn * longint'(d.params.q.dist_scale_mant)) >> 16;
    shd  = 2 * int'(sw) + int'(d.params.q.dist_scale_exp) + fb - 10;
    x    = down ? 4096 + 2 * longint'(it.qerr) : 4096 - 2 * longint'(it.qerr);
    rate = longint'(down ? it.rate_down : it.rate_up);
    rate = (fb >= 8) ? (rate <<< (fb - 8)) : (rate >>> (8 - fb));
    if (fb < 8) low_fb_moves++;
    if (shl49s(
            x * sp, shd
        ) == ((64'sd1 <<< 48) - 1) || shl49s(
            x * sp, shd
        ) == -((64'sd1 <<< 48) - 1))
      saturated_moves++;
    return shl49s(x * sp, shd) + rate;
  endfunction

  int fixups;
  int low_fb_moves;
  int saturated_moves;
  int stall_cycles;
  int path_errors;
  bit no_gaps;
  bit full_rate;
  int first_to_zero;
  int zero_raised;
  int zero_raised_rho;
  int raise_checked;
  int fb_bumped;
  int shift_errors;
  int shifts_checked;
  int span3_left;
  int ts_left_alone;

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

  // Applies the fix-up in place on one CG in scan order
  function automatic void sign_hide(dtq_dispatch_t d, ref dtq_decided_t it[16]);
    int f, l, f2, sum, n;
    bit need, have;
    longint best, c;
    int best_pos;
    bit best_down;
    f   = -1;
    l   = -1;
    f2  = -1;
    sum = 0;
    for (int k = 0; k < 16; k++) begin
      n = (it[k].level < 0) ? -int'(it[k].level) : int'(it[k].level);
      sum += n;
      if (n != 0) begin
        if (f < 0) f = k;
        else if (f2 < 0) f2 = k;
        l = k;
      end
    end
    if (f < 0) return;
    need = (l - f > 3) && ((sum % 2 == 1) != (it[f].level < 0));
    // A transform-skip job never hides a sign, whatever method it names
    if (d.params.hdr.ts && d.params.hdr.method == MethodSdh && need) ts_left_alone++;
    if (d.params.hdr.method != MethodSdh || d.params.hdr.ts) return;
    if ((l - f == 3) && ((sum % 2 == 1) != (it[f].level < 0))) span3_left++;
    if (!need) return;
    have = 1'b0;
    for (int k = 0; k < 16; k++) begin
      n = (it[k].level < 0) ? -int'(it[k].level) : int'(it[k].level);
      for (int dir = 0; dir < 2; dir++) begin
        bit ok;
        ok = 1'b0;
        if (dir == 0) begin
          ok = (n >= 1 && n < 32767) || (n == 0 && k > f && k < l);
        end else begin
          if (n >= 2) ok = 1'b1;
          else if (n == 1 && k == l) ok = 1'b0;
          else if (n == 1 && k == f)
            ok = (f2 >= 0) && (l - f2 > 3) && ((it[f2].level < 0) == ((sum - 1) % 2 == 1));
          else if (n == 1) ok = 1'b1;
        end
        if (ok) begin
          c = move_cost(d, it[k], dir == 1);
          if (!have || c < best) begin
            have      = 1'b1;
            best      = c;
            best_pos  = k;
            best_down = (dir == 1);
          end
        end
      end
    end
    if (!have) begin
      $display("FAIL no allowed move");
      return;
    end
    fixups++;
    if (it[best_pos].level == 0) zero_raised++;
    if (best_down && best_pos == f && (it[f].level == 1 || it[f].level == -1)) first_to_zero++;
    if (it[best_pos].level == 0 && it[best_pos].coef == 0 && it[best_pos].rho != 0) begin
      zero_raised_rho++;
    end
    // A raised zero takes the sign of x, negative for c' < 0 or c' = 0 and rho < 0
    if (it[best_pos].level < 0 || (it[best_pos].level == 0 &&
        (it[best_pos].coef < 0 || (it[best_pos].coef == 0 && it[best_pos].rho < 0)))) begin
      it[best_pos].level = best_down ? it[best_pos].level + 1 : it[best_pos].level - 1;
    end else begin
      it[best_pos].level = best_down ? it[best_pos].level - 1 : it[best_pos].level + 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  dtq_cg_tile_t expected        [$];
  int           passed;
  int           failed;
  bit           ready_random;
  int           blocks_started;
  int           blocks_checked;
  int           blocks_finished;
  int           blocks_lost;
  bit           block_ok;

  always @(posedge clk) begin
    if (rst_n && tile_valid && tile_ready) begin
      dtq_cg_tile_t e;
      if (expected.size() == 0) begin
        $display("FAIL unexpected tile at %0t", $time);
        failed++;
      end else begin
        e = expected.pop_front();
        if (e.blk_first) block_ok = 1'b1;
        if (tile !== e) begin
          block_ok = 1'b0;
          $display("FAIL tile job %0d cg %0d,%0d nonzero %0d/%0d last %0d,%0d/%0d,%0d", e.job,
                   e.cg_x, e.cg_y, tile.nonzero, e.nonzero, tile.last_x, tile.last_y, e.last_x,
                   e.last_y);
          for (int i = 0; i < 16; i++) begin
            if (tile.level[i] !== e.level[i]) begin
              $display("  raster %0d level %0d expected %0d", i, $signed(tile.level[i]),
                       $signed(e.level[i]));
            end
          end
          failed++;
        end else begin
          passed++;
        end
        if (e.blk_last) blocks_finished++;
        if (e.blk_last && block_ok) blocks_checked++;
      end
    end
  end

  always @(negedge clk) begin
    tile_ready = ready_random ? ($urandom % 3 != 0) : 1'b1;
  end

  // The input ready must not follow the output ready within a cycle
  always @(negedge clk) begin
    logic beat_ready_before;
    logic hdr_ready_before;
    #0.2;
    beat_ready_before = beat_ready;
    hdr_ready_before  = hdr_ready;
    tile_ready        = !tile_ready;
    #0.01;
    if (beat_ready !== beat_ready_before || hdr_ready !== hdr_ready_before) path_errors++;
    tile_ready = !tile_ready;
  end

  always @(posedge clk) begin
    if (rst_n && no_gaps && beat_valid && !beat_ready) stall_cycles++;
  end

  // Latency from the last beat of a CG to its tile, with the output ready
  int cycle = 0;
  int last_beat_cycle [$];
  int latency_errors;
  int latency_checked;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && beat_valid && beat_ready && beat.half) begin
      last_beat_cycle.push_back(cycle);
    end
    if (rst_n && tile_valid && tile_ready && last_beat_cycle.size() != 0) begin
      if (no_gaps) latency_checked++;
      if (no_gaps && (cycle - last_beat_cycle[0]) != TileLatency) latency_errors++;
      void'(last_beat_cycle.pop_front());
    end
  end

  // Cost shifts of every block from the specification's cost point
  always @(posedge clk) begin
    if (rst_n && hdr_valid && hdr_ready) begin
      int                           fb;
      logic signed [           9:0] dist_shift;
      logic signed [RateShiftW-1:0] rate_shift;
      fb         = cost_point_ref(hdr.disp);
      dist_shift = dut.in_meta.dist_shift;
      rate_shift = dut.in_meta.rate_shift;
      shifts_checked++;
      if (int'(dist_shift) != int'(hdr.disp.params.q.dist_scale_exp) + fb - 10 ||
          int'(rate_shift) != fb - 8) begin
        shift_errors++;
        if (shift_errors <= 5) begin
          $display("FAIL job %0d cost shifts %0d %0d, expected fb %0d", hdr.disp.job, dist_shift,
                   rate_shift, fb);
        end
      end
    end
  end

  // The test ends as a failure once it runs past MaxCycles
  task automatic finish_test();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle >= MaxCycles) begin
      $display("FAIL watchdog: test ran past %0d cycles", MaxCycles);
      failed++;
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic send_beat(dtq_decided_beat_t b, bit with_hdr, dtq_blk_hdr_t h);
    int waited;
    @(negedge clk);
    beat_valid = 1'b1;
    beat       = b;
    hdr_valid  = with_hdr;
    hdr        = with_hdr ? h : 'x;
    #0.1;
    waited = 0;
    while (!beat_ready) begin
      if (waited == WaitLimit) begin
        $display("FAIL beat of job %0d cg %0d refused for %0d cycles", b.job, b.cg_scan, WaitLimit);
        failed++;
        finish_test();
      end
      waited++;
      @(negedge clk);
      #0.1;
    end
    if (with_hdr) blocks_started++;
    @(posedge clk);
    #0.1;
    beat_valid = 1'b0;
    hdr_valid  = 1'b0;
    if (!full_rate && $urandom % 4 == 0) @(negedge clk);
  endtask

  function automatic dtq_decided_t random_item(int style, int k, int joint);
    dtq_decided_t it;
    int           r;
    int           coef;
    int           rho;
    it      = '0;
    it.coef = 16'($urandom);
    // Joint coefficients from a combination t, a third of them near zero
    if (joint != 0) begin
      joint_ref(joint,
                ($urandom % 3 == 0) ? int'($urandom % 7) - 3 : int'($urandom % 131072) - 65536,
                coef, rho);
      it.coef = 16'(coef);
      it.rho  = 3'(rho);
    end
    it.weight = (style == 2 || style == 5) ? 8'd16 : 8'($urandom);
    it.state  = 2'd0;
    r         = int'($urandom % 10);
    if (r < 4) it.level = 0;
    else if (r < 7) it.level = ($urandom % 2) ? 16'sd1 : -16'sd1;
    else if (r < 9) it.level = 16'(int'($urandom % 9) - 4);
    else it.level = ($urandom % 2) ? 16'sd32767 : -16'sd32767;
    if (style == 2) begin
      it.qerr      = 16'sd1000;
      it.rate_up   = 16'sd256;
      it.rate_down = 16'sd256;
    end else begin
      it.qerr      = 16'(int'($urandom % 12289) - 6144);
      it.rate_up   = 16'(int'($urandom % 2049) - 1024);
      it.rate_down = 16'(int'($urandom % 2049) - 1024);
    end
    if (style == 5) begin
      it.rate_up   = '0;
      it.rate_down = '0;
    end
    return it;
  endfunction

  task automatic send_block(int job, int num_cgs, int style);
    dtq_blk_hdr_t      h;
    dtq_decided_t      it        [16];
    dtq_decided_beat_t b;
    dtq_cg_tile_t      t;
    dtq_decided_t      blk_items [ 8] [16];
    bit                blk_coded [ 8];
    int                next_state[ 4] [ 2] = '{'{0, 2}, '{2, 0}, '{1, 3}, '{3, 1}};
    int                state;
    int nonzero, last_x, last_y, r;
    h                        = '0;
    h.disp.job               = 5'(job);
    h.disp.params.hdr.tag    = 8'($urandom);
    h.disp.params.hdr.method = ($urandom % 4 == 0) ? MethodRdoq : MethodSdh;
    if (style == 3) begin
      h.disp.params.hdr.method = MethodDq;
      h.disp.params.q.dq       = 1'b1;
    end
    // Transform skip, with the method as named in the descriptor
    if (style == 5) begin
      h.disp.params.hdr.ts     = 1'b1;
      h.disp.params.hdr.method = ($urandom % 2) ? MethodSdh : dtq_method_e'($urandom % 3);
    end
    h.disp.params.hdr.log2w        = 3'(2 + $urandom % 5);
    h.disp.params.hdr.log2h        = 3'(2 + $urandom % 5);
    h.disp.params.q.lambda         = {$urandom, $urandom};
    h.disp.params.q.inv_lambda_exp = 8'(-int'($urandom % 60) - 20);
    if ($urandom % 4 == 0) h.disp.params.q.inv_lambda_exp = 8'($urandom % 24);
    h.disp.params.q.dist_scale_mant = 16'(32768 + $urandom % 32768);
    h.disp.params.q.dist_scale_exp  = 8'(-int'($urandom % 30) - 25);
    // Distortion shifts up to about 80, so that move costs saturate
    if (style == 7) h.disp.params.q.dist_scale_exp = 8'(20 + $urandom % 40);
    h.disp.info.max_mag = 15'($urandom);
    // A third of the SDH and RDOQ blocks are joint; at max |c| = 2^n - 1 the
    // joint bound max |c| + 1 has one bit more
    if ($urandom % 3 == 0) begin
      h.disp.params.hdr.intra = $urandom % 2;
      h.disp.params.hdr.joint = h.disp.params.hdr.intra ? dtq_joint_e'(1 + $urandom % 3) :
                                                          JointMode2;
      h.disp.params.hdr.csign = $urandom % 2;
      h.disp.params.hdr.comp = (h.disp.params.hdr.joint == JointMode3) ? CompCr : CompCb;
      if ($urandom % 4 == 0) begin
        h.disp.info.max_mag = 15'((1 << (1 + $urandom % 15)) - 1);
        fb_bumped++;
      end
    end
    // Finding 24 of the joint remainder: mode 1, CSign +1, Cb 0 and Cr -1
    // give c' = 0 and rho = -2, and the cheapest move raises that zero
    if (style == 8) begin
      h.disp.params.hdr.method = MethodSdh;
      h.disp.params.hdr.ts     = 1'b0;
      h.disp.params.hdr.intra  = 1'b1;
      h.disp.params.hdr.joint  = JointMode1;
      h.disp.params.hdr.csign  = 1'b0;
      h.disp.params.hdr.comp   = CompCb;
    end
    h.skipped_sumsq = 41'({$urandom, $urandom});
    nonzero         = 0;
    last_x          = 0;
    last_y          = 0;
    for (int cg = 0; cg < num_cgs; cg++) begin
      blk_coded[cg] = ($urandom % 5 != 0);
      for (int k = 0; k < 16; k++) begin
        blk_items[cg][k] = random_item(style, k, int'(h.disp.params.hdr.joint));
        if (!blk_coded[cg]) blk_items[cg][k].level = 0;
      end
      // Two nonzero levels 3 or 4 apart with the wrong parity
      if (style == 4) begin
        int p;
        p = int'($urandom % 12);
        for (int k = 0; k < 16; k++) blk_items[cg][k].level = 0;
        blk_items[cg][p].level          = 16'sd1;
        blk_items[cg][p+3+(cg%2)].level = 16'sd2;
        blk_coded[cg]                   = 1'b1;
      end
      // Case B: levels 1, 1, 1 at f, f + 1 and beyond f + 5, where lowering
      // the first nonzero to zero is allowed and made the cheapest move
      if (style == 6) begin
        int f, l;
        f = int'($urandom % 10);
        l = f + 6 + int'($urandom % (10 - f));
        for (int k = 0; k < 16; k++) begin
          blk_items[cg][k].level     = 0;
          blk_items[cg][k].qerr      = 0;
          blk_items[cg][k].rate_up   = 16'sd1024;
          blk_items[cg][k].rate_down = 16'sd1024;
        end
        blk_items[cg][f].level     = 16'sd1;
        blk_items[cg][f+1].level   = 16'sd1;
        blk_items[cg][l].level     = 16'sd1;
        blk_items[cg][f].qerr      = -16'sd2048;
        blk_items[cg][f].rate_down = -16'sd1024;
        blk_coded[cg]              = 1'b1;
      end
    end
    // First nonzero -1 at scan position 2 and last 1 at 8, an even sum, so
    // the parity is wrong. Raising position 4 (t = -2 in even CGs, +2 in odd
    // ones) gains distortion and costs the least rate.
    if (style == 8) begin
      for (int cg = 0; cg < num_cgs; cg++) begin
        int coef, rho;
        for (int k = 0; k < 16; k++) begin
          joint_ref(1, 2 * (int'($urandom % 3) - 1), coef, rho);
          blk_items[cg][k].level     = 0;
          blk_items[cg][k].coef      = 16'(coef);
          blk_items[cg][k].rho       = 3'(rho);
          blk_items[cg][k].qerr      = 0;
          blk_items[cg][k].rate_up   = 16'sd1024;
          blk_items[cg][k].rate_down = 16'sd1024;
        end
        joint_ref(1, 4 * 0 + 2 * ((cg % 2 == 0) ? -1 : 1), coef, rho);
        blk_items[cg][2].level   = -16'sd1;
        blk_items[cg][2].coef    = -16'sd3;
        blk_items[cg][2].rho     = 3'sd0;
        blk_items[cg][8].level   = 16'sd1;
        blk_items[cg][8].coef    = 16'sd2;
        blk_items[cg][8].rho     = 3'sd0;
        blk_items[cg][4].coef    = 16'(coef);
        blk_items[cg][4].rho     = 3'(rho);
        blk_items[cg][4].qerr    = 16'sd3277;
        blk_items[cg][4].rate_up = 16'sd256;
        blk_coded[cg]            = 1'b1;
      end
    end
    // DQ states in decoding order from the top of the block
    if (style == 3) begin
      state = 0;
      for (int cg = num_cgs - 1; cg >= 0; cg--) begin
        for (int k = 15; k >= 0; k--) begin
          blk_items[cg][k].state = 2'(state);
          state                  = next_state[state][blk_items[cg][k].level[0]];
        end
      end
    end
    for (int cg = 0; cg < num_cgs; cg++) begin
      bit coded;
      coded = blk_coded[cg];
      for (int k = 0; k < 16; k++) it[k] = blk_items[cg][k];
      b               = '0;
      b.job           = 5'(job);
      b.cg_scan       = 6'(cg);
      b.cg_x          = 3'($urandom);
      b.cg_y          = 3'($urandom);
      b.cg_coded      = coded;
      // expected tile
      t               = '0;
      t.job           = 5'(job);
      t.cg_x          = b.cg_x;
      t.cg_y          = b.cg_y;
      t.blk_first     = (cg == 0);
      t.blk_last      = (cg == num_cgs - 1);
      t.params        = h.disp.params;
      t.skipped_sumsq = h.skipped_sumsq;
      begin
        dtq_decided_t fixed[16];
        fixed = it;
        sign_hide(h.disp, fixed);
        if (style == 8) begin
          raise_checked++;
          if (it[4].coef != 0 || it[4].rho != ((cg % 2 == 0) ? -3'sd2 : 3'sd2) ||
              fixed[4].level != ((cg % 2 == 0) ? -16'sd1 : 16'sd1)) begin
            $display("FAIL reference raise: c' %0d rho %0d level %0d", it[4].coef, it[4].rho,
                     fixed[4].level);
            failed++;
          end
        end
        for (int k = 0; k < 16; k++) begin
          r           = 4 * scan_y[k] + scan_x[k];
          t.coef[r]   = fixed[k].coef;
          t.rho[r]    = fixed[k].rho;
          t.weight[r] = fixed[k].weight;
          t.level[r]  = fixed[k].level;
          t.state[r]  = fixed[k].state;
          if (fixed[k].level != 0) begin
            nonzero++;
            last_x = 4 * int'(b.cg_x) + scan_x[k];
            last_y = 4 * int'(b.cg_y) + scan_y[k];
          end
        end
      end
      t.nonzero = 11'(nonzero);
      t.last_x  = 5'(last_x);
      t.last_y  = 5'(last_y);
      expected.push_back(t);
      for (int half = 0; half < TbCgBeats; half++) begin
        b.half     = 1'(half);
        b.blk_last = (cg == num_cgs - 1) && (half == TbCgBeats - 1);
        for (int i = 0; i < TbBeatItems; i++) b.item[i] = it[TbBeatItems*half+i];
        send_beat(b, (cg == 0) && (half == 0), h);
      end
    end
  endtask

  function automatic int pick_style(int n);
    case (n % 9)
      1:       return 5;
      3:       return 2;
      5:       return 3;
      6:       return 4;
      7:       return 6;
      8:       return (n % 18 == 8) ? 8 : 7;
      default: return 0;
    endcase
  endfunction

  // Tiles still expected after the last beat come out within WaitLimit cycles
  task automatic drain();
    for (int n = 0; n < WaitLimit && expected.size() != 0; n++) @(posedge clk);
  endtask

  initial begin
    int job;
    passed          = 0;
    failed          = 0;
    fixups          = 0;
    zero_raised     = 0;
    zero_raised_rho = 0;
    raise_checked   = 0;
    fb_bumped       = 0;
    shift_errors    = 0;
    shifts_checked  = 0;
    span3_left      = 0;
    ts_left_alone   = 0;
    first_to_zero   = 0;
    low_fb_moves    = 0;
    saturated_moves = 0;
    stall_cycles    = 0;
    path_errors     = 0;
    latency_errors  = 0;
    latency_checked = 0;
    blocks_started  = 0;
    blocks_checked  = 0;
    blocks_finished = 0;
    blocks_lost     = 0;
    block_ok        = 1'b0;
    no_gaps         = 1'b0;
    full_rate       = 1'b0;
    hdr_valid       = 1'b0;
    beat_valid      = 1'b0;
    hdr             = '0;
    beat            = '0;
    ready_random    = 1'b0;
    rst_n           = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    if (beat_ready !== 1'b0) begin
      $display("FAIL ready in the first cycle after reset");
      failed++;
    end

    // Random gaps between beats, free output and then random backpressure
    job = 0;
    for (int n = 0; n < 600; n++) begin
      if (n == 300) ready_random = 1'b1;
      send_block(job, 1 + int'($urandom % 5), pick_style(n));
      job = (job + 1) % NumJobs;
    end

    // A beat every cycle and back-to-back blocks of every kind with a ready
    // output: never refused, and every tile out TileLatency cycles after its
    // second beat
    ready_random = 1'b0;
    drain();
    no_gaps   = 1'b1;
    full_rate = 1'b1;
    for (int n = 0; n < 140; n++) begin
      send_block(job, 1 + int'($urandom % 5), pick_style(n));
      job = (job + 1) % NumJobs;
    end
    no_gaps = 1'b0;
    if (stall_cycles != 0) begin
      $display("FAIL %0d beats refused at full rate with a ready output", stall_cycles);
      failed++;
    end

    // A beat every cycle against random backpressure, filling the store
    ready_random = 1'b1;
    for (int n = 0; n < 140; n++) begin
      send_block(job, 1 + int'($urandom % 5), pick_style(n));
      job = (job + 1) % NumJobs;
    end
    drain();

    full_rate = 1'b0;

    // Reset in mid-block with backpressure, then traffic again
    fork
      send_block(job, 5, 0);
      begin
        repeat (6) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    beat_valid = 1'b0;
    hdr_valid  = 1'b0;
    expected.delete();
    last_beat_cycle.delete();
    blocks_lost = blocks_started - blocks_finished;
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    if (beat_ready !== 1'b0 || hdr_ready !== 1'b0 || tile_valid !== 1'b0) begin
      $display("FAIL ready or valid in the first cycle after the second reset at %0t: %b %b %b",
               $time, beat_ready, hdr_ready, tile_valid);
      failed++;
    end
    for (int n = 0; n < 100; n++) begin
      job = (job + 1) % NumJobs;
      send_block(job, 1 + int'($urandom % 5), pick_style(n));
    end
    drain();
    if (expected.size() != 0) begin
      $display("FAIL %0d tiles missing", expected.size());
      failed++;
    end
    if (blocks_lost < 1 || blocks_checked != blocks_started - blocks_lost) begin
      $display("FAIL %0d blocks started, %0d lost to the reset, %0d checked", blocks_started,
               blocks_lost, blocks_checked);
      failed++;
    end
    if (latency_errors != 0 || latency_checked < 200) begin
      $display("FAIL %0d of %0d tiles not offered %0d cycles after their last beat",
               latency_errors, latency_checked, TileLatency);
      failed++;
    end
    if (path_errors != 0) begin
      $display("FAIL input ready changed with tile_ready within a cycle %0d times", path_errors);
      failed++;
    end
    if (low_fb_moves == 0 || saturated_moves == 0) begin
      $display("FAIL moves costed with fb below 8 %0d, with a saturated distortion %0d",
               low_fb_moves, saturated_moves);
      failed++;
    end
    if (ts_left_alone < 20) begin
      $display("FAIL too few transform-skip CGs that would need a fix-up under SDH: %0d",
               ts_left_alone);
      failed++;
    end
    if (shift_errors != 0 || shifts_checked < 900 || fb_bumped < 20) begin
      $display("FAIL %0d of %0d blocks with cost shifts off, %0d joint blocks at 2^n - 1",
               shift_errors, shifts_checked, fb_bumped);
      failed++;
    end
    if (raise_checked < 20 || zero_raised_rho < 40) begin
      $display("FAIL zeros raised by rho: %0d directed, %0d in all", raise_checked,
               zero_raised_rho);
      failed++;
    end
    if (fixups < 100 || first_to_zero == 0 || zero_raised == 0 || span3_left == 0) begin
      $display("FAIL too few fix-ups exercised: %0d, first to zero %0d", fixups, first_to_zero);
      failed++;
    end
    $display("blocks started %0d, lost to reset %0d, checked %0d", blocks_started, blocks_lost,
             blocks_checked);
    $display("tiles timed at full rate %0d, latency %0d cycles", latency_checked, TileLatency);
    $display(
        "fix-ups %0d, first nonzero to zero %0d, zero raised %0d, span 3 left alone %0d, ts left alone %0d",
        fixups, first_to_zero, zero_raised, span3_left, ts_left_alone);
    $display(
        "zeros raised with c' = 0 by the sign of rho %0d, directed %0d, cost shifts checked %0d",
        zero_raised_rho, raise_checked, shifts_checked);
    finish_test();
  end

endmodule
