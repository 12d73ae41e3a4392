// =============================================================================
// tb_dequant.sv : dequantizer self-checking testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_dequant;
  import dtq_pkg::*;

  localparam int LaneId = 3;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  dtq_cg_tile_t     in_tile;
  logic             res_valid;
  logic             res_ready;
  dtq_result_tile_t res;
  logic             done_valid;
  logic             done_ready;
  dtq_blk_done_t    done;

  dtq_dequant #(
      .LaneId(LaneId)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_i        (in_tile),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready),
      .res_o       (res),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_o      (done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Cycles from a tile's intake to its result, and from a block's last tile
  // to its summary, with ready outputs
  localparam int ResLatency = 5;
  localparam int DoneLatency = 8;
  // Bounds on every wait, in clock cycles
  localparam int WaitLimit = 2000;
  localparam int MaxCycles = 100000;

  // ---------------------------------------------------------------------------
  // Reference reconstruction, written from the specification
  // ---------------------------------------------------------------------------
  int level_scale[2][6] = '{'{40, 45, 51, 57, 64, 72}, '{57, 64, 72, 80, 90, 102}};

  function automatic int recon_ref(dtq_job_t p, int level, int state, int weight);
    longint dz, ls, value;
    int w;
    w  = p.hdr.ts ? 16 : weight;
    dz = level;
    if (p.q.dq) begin
      dz = 2 * level;
      if (state > 1) dz = dz - ((level > 0) ? 1 : ((level < 0) ? -1 : 0));
    end
    ls    = longint'(w) * (longint'(level_scale[p.q.gamma][p.q.rem_m]) << p.q.shift_p);
    value = (dz * ls + (64'sd1 <<< (p.q.bd_shift - 1))) >>> p.q.bd_shift;
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return int'(value);
  endfunction

  // Stored joint coefficient c' and remainder rho of the combination t in a
  // joint mode: k = 2 in mode 2 and 5 in modes 1 and 3. A clipped position of
  // mode 1 or 3 is saturated and keeps rho 0; mode 2 keeps rho = t - 2c'.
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

  // A combination t of a joint mode, mostly near zero
  function automatic int random_t(int mode);
    int limit;
    limit = (mode == 2) ? 65536 : 196608;
    case ($urandom % 4)
      0:       return int'($urandom % 41) - 20;
      1:       return int'($urandom % 2001) - 1000;
      2:       return ($urandom % 2) ? limit - 1 - int'($urandom % 8) : -limit + int'($urandom % 8);
      default: return int'($urandom % (2 * limit)) - limit;
    endcase
  endfunction

  function automatic longint qsum_of(dtq_blk_done_t d);
    logic signed [QSumW-1:0] q;
    q = d.qsum;
    return longint'(q);
  endfunction

  // ---------------------------------------------------------------------------
  // Expectations and checkers
  // ---------------------------------------------------------------------------
  dtq_result_tile_t exp_res         [$];
  dtq_blk_done_t    exp_done        [$];
  int               passed;
  int               failed;
  bit               res_random;
  bit               done_random;
  int               blocks_started;
  int               blocks_checked;
  int               blocks_finished;
  int               blocks_lost;
  bit               block_ok;
  // Joint blocks, those with Q nonzero, and rho r terms by rho and sign of r
  int               joint_blocks;
  int               joint_q_nonzero;
  int               rho_terms       [5] [2];

  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      if (exp_res.size() == 0) begin
        $display("FAIL unexpected result tile");
        failed++;
      end else begin
        dtq_result_tile_t e;
        e = exp_res.pop_front();
        if (res !== e) begin
          $display("FAIL result tile job %0d cg %0d,%0d", e.job, e.cg_x, e.cg_y);
          for (int i = 0; i < 16; i++) begin
            if (res.recon[i] !== e.recon[i] || res.level[i] !== e.level[i] ||
                res.state[i] !== e.state[i]) begin
              $display("  element %0d level %0d/%0d recon %0d/%0d state %0d/%0d", i,
                       $signed(res.level[i]), $signed(e.level[i]), $signed(res.recon[i]),
                       $signed(e.recon[i]), res.state[i], e.state[i]);
            end
          end
          block_ok = 1'b0;
          failed++;
        end else begin
          passed++;
        end
      end
    end
    if (rst_n && done_valid && done_ready) begin
      if (exp_done.size() == 0) begin
        $display("FAIL unexpected block summary");
        failed++;
      end else begin
        dtq_blk_done_t e;
        e = exp_done.pop_front();
        blocks_finished++;
        if (done !== e) begin
          $display("FAIL summary job %0d: E %0d expected %0d, Q %0d expected %0d", e.job,
                   done.distortion, e.distortion, qsum_of(done), qsum_of(e));
          failed++;
        end else begin
          passed++;
          if (block_ok) blocks_checked++;
        end
        block_ok = 1'b1;
      end
    end
  end

  // Nothing may leave in the first cycles after a reset, nor before a tile
  // has been taken since then
  localparam int QuietCycles = ResLatency + 1;
  int since_reset;
  bit taken_since_reset;
  int early_outputs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset       <= 0;
      taken_since_reset <= 1'b0;
    end else begin
      if (since_reset < QuietCycles) since_reset <= since_reset + 1;
      if (in_valid && in_ready) taken_since_reset <= 1'b1;
      if ((res_valid || done_valid) && (since_reset < QuietCycles || !taken_since_reset)) begin
        $display("FAIL %s valid %0d cycles after reset, %0s tile taken",
                 res_valid ? "result" : "summary", since_reset, taken_since_reset ? "a" : "no");
        early_outputs++;
      end
    end
  end

  always @(negedge clk) begin
    res_ready  = res_random ? ($urandom % 4 != 0) : 1'b1;
    done_ready = done_random ? ($urandom % 3 != 0) : 1'b1;
  end

  // Intake rate and latencies while strict is set: tiles offered back to back
  // are taken every second cycle, and nothing waits at the outputs
  int cycle = 0;
  bit strict;
  int tile_accepts   [$];
  int last_accepts   [$];
  int last_accept;
  int timing_errors;
  int timing_checked;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && in_valid && in_ready) begin
      if (strict && tile_accepts.size() != 0 && cycle - last_accept != 2) timing_errors++;
      last_accept = cycle;
      tile_accepts.push_back(cycle);
      if (in_tile.blk_last) last_accepts.push_back(cycle);
    end
    if (rst_n && res_valid && res_ready && tile_accepts.size() != 0) begin
      if (strict) begin
        timing_checked++;
        if (cycle - tile_accepts[0] != ResLatency) timing_errors++;
      end
      void'(tile_accepts.pop_front());
    end
    if (rst_n && done_valid && done_ready && last_accepts.size() != 0) begin
      if (strict && cycle - last_accepts[0] != DoneLatency) timing_errors++;
      void'(last_accepts.pop_front());
    end
  end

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
  task automatic send(dtq_cg_tile_t t);
    int waited;
    @(negedge clk);
    in_valid = 1'b1;
    in_tile  = t;
    #0.1;
    waited = 0;
    while (!in_ready) begin
      if (waited == WaitLimit) begin
        $display("FAIL tile of job %0d refused for %0d cycles", t.job, WaitLimit);
        failed++;
        finish_test();
      end
      waited++;
      @(negedge clk);
      #0.1;
    end
    if (t.blk_first) blocks_started++;
    @(posedge clk);
    #0.1 in_valid = 1'b0;
    in_tile = 'x;
  endtask

  function automatic dtq_job_t random_params(int job);
    dtq_job_t p;
    int qpq, size_sum, bit_depth;
    p = '0;
    p.hdr.tag = 8'($urandom);
    p.hdr.ts = ($urandom % 5) == 0;
    p.hdr.log2w = 3'(2 + $urandom % 5);
    p.hdr.log2h = 3'(2 + $urandom % 5);
    p.q.dq = !p.hdr.ts && ($urandom % 2);
    p.hdr.method = p.q.dq ? MethodDq : dtq_method_e'($urandom % 3);
    bit_depth = ($urandom % 2) ? 10 : 8;
    qpq = int'($urandom % (64 + 6 * (bit_depth - 8))) + int'(p.q.dq);
    size_sum = int'(p.hdr.log2w) + int'(p.hdr.log2h);
    p.q.gamma = !p.hdr.ts && (size_sum % 2 == 1);
    p.q.shift_p = 4'(qpq / 6);
    p.q.rem_m = 3'(qpq % 6);
    p.q.bd_shift   = p.hdr.ts ? 4'd10 :
                     4'(bit_depth + int'(p.q.gamma) + size_sum / 2 - 5 + int'(p.q.dq));
    p.q.bit_depth = 4'(bit_depth);
    p.q.lambda = {$urandom, $urandom};
    // A third of the jobs are joint, in any mode; mode 2 alone for inter
    if ($urandom % 3 == 0) begin
      p.hdr.intra = $urandom % 2;
      p.hdr.joint = p.hdr.intra ? dtq_joint_e'(1 + $urandom % 3) : JointMode2;
      p.hdr.csign = $urandom % 2;
      p.hdr.comp  = (p.hdr.joint == JointMode3) ? CompCr : CompCb;
    end
    return p;
  endfunction

  task automatic send_block(int job, dtq_job_t p, int num_tiles, int mag);
    dtq_cg_tile_t     t;
    dtq_result_tile_t r;
    dtq_blk_done_t    d;
    longint           total;
    longint           qtotal;
    int c, lv, rho, recon;
    t               = '0;
    t.job           = 5'(job);
    t.params        = p;
    t.skipped_sumsq = 41'({$urandom, $urandom} % 64'h1_0000_0000_00);
    total           = longint'(t.skipped_sumsq);
    qtotal          = 0;
    for (int n = 0; n < num_tiles; n++) begin
      t.cg_x      = 3'($urandom);
      t.cg_y      = 3'($urandom);
      t.blk_first = (n == 0);
      t.blk_last  = (n == num_tiles - 1);
      t.nonzero   = 11'($urandom);
      t.last_x    = 5'($urandom);
      t.last_y    = 5'($urandom);
      r           = '0;
      r.job       = t.job;
      r.lane      = 3'(LaneId);
      r.cg_x      = t.cg_x;
      r.cg_y      = t.cg_y;
      for (int i = 0; i < 16; i++) begin
        c   = int'($urandom % 65536) - 32768;
        rho = 0;
        if (p.hdr.joint != JointNone)
          joint_ref(int'(p.hdr.joint), random_t(int'(p.hdr.joint)), c, rho);
        lv = int'($urandom % (2 * mag + 1)) - mag;
        if ($urandom % 8 == 0) lv = ($urandom % 2) ? 32767 : -32768;
        t.coef[i]   = 16'(c);
        t.rho[i]    = 3'(rho);
        t.level[i]  = 16'(lv);
        t.weight[i] = 8'(1 + $urandom % 255);
        t.state[i]  = p.q.dq ? 2'($urandom) : 2'd0;
        recon       = recon_ref(p, lv, int'(t.state[i]), int'(t.weight[i]));
        r.level[i]  = t.level[i];
        r.state[i]  = t.state[i];
        r.recon[i]  = 16'(recon);
        total       = total + longint'(c - recon) * longint'(c - recon);
        qtotal      = qtotal + longint'(rho) * longint'(recon);
        if (rho != 0 && recon != 0) rho_terms[rho+2][(recon>0)?1 : 0]++;
      end
      exp_res.push_back(r);
      if (t.blk_last) begin
        d             = '0;
        d.job         = t.job;
        d.hdr         = p.hdr;
        d.lambda      = p.q.lambda;
        d.distortion  = 48'(total);
        d.qsum        = 28'(qtotal);
        d.nonzero     = t.nonzero;
        d.any_nonzero = (t.nonzero != 0);
        d.last_x      = t.last_x;
        d.last_y      = t.last_y;
        exp_done.push_back(d);
        if (p.hdr.joint != JointNone) joint_blocks++;
        if (p.hdr.joint != JointNone && qtotal != 0) joint_q_nonzero++;
      end
      send(t);
    end
  endtask

  // DQ levels 3, 2, 4, 0, -1 in decoding order at scan positions 4 down to 0
  task automatic directed_dq();
    dtq_job_t         p;
    dtq_cg_tile_t     t;
    int               levels    [5] = '{3, 2, 4, 0, -1};
    int               multiples [5] = '{6, 3, 8, 0, -2};
    int               raster    [5] = '{5, 8, 1, 4, 0};
    int               next_state[4]                     [2] = '{'{0, 2}, '{2, 0}, '{1, 3}, '{3, 1}};
    int               state;
    int               step;
    dtq_result_tile_t r;
    dtq_blk_done_t    d;
    longint           total;
    p            = '0;
    p.q.dq       = 1'b1;
    p.hdr.method = MethodDq;
    p.q.gamma    = 1'b0;
    p.q.rem_m    = 3'd4;
    p.q.shift_p  = 4'd2;
    p.q.bd_shift = 4'd10;
    step         = 4;
    t            = '0;
    t.job        = 5'd7;
    t.params     = p;
    t.blk_first  = 1'b1;
    t.blk_last   = 1'b1;
    r            = '0;
    r.job        = 5'd7;
    r.lane       = 3'(LaneId);
    state        = 0;
    total        = 0;
    for (int k = 0; k < 5; k++) begin
      t.level[raster[k]]  = 16'(levels[k]);
      t.weight[raster[k]] = 8'd16;
      t.state[raster[k]]  = 2'(state);
      t.coef[raster[k]]   = 16'(multiples[k] * step);
      r.level[raster[k]]  = 16'(levels[k]);
      r.state[raster[k]]  = 2'(state);
      r.recon[raster[k]]  = 16'(multiples[k] * step);
      state               = next_state[state][levels[k]&1];
    end
    for (int i = 0; i < 16; i++) begin
      if (t.weight[i] == 0) t.weight[i] = 8'd16;
    end
    exp_res.push_back(r);
    d            = '0;
    d.job        = 5'd7;
    d.hdr        = p.hdr;
    d.distortion = 48'(total);
    exp_done.push_back(d);
    send(t);
  endtask

  // Transform skip at qP 16: weight 16 whatever the tile holds, and each level
  // reconstructs to four times itself, clipped
  task automatic directed_ts();
    dtq_job_t         p;
    dtq_cg_tile_t     t;
    dtq_result_tile_t r;
    dtq_blk_done_t    d;
    longint           total;
    int               low    [8] = '{1, -1, 2, -3, 0, 100, -100, 8191};
    int               high   [8] = '{-8192, 8192, -8193, 32767, -32767, 7, -7, 0};
    int               level;
    int               recon;
    int               offset;
    p            = '0;
    p.hdr.ts     = 1'b1;
    p.hdr.method = MethodRdoq;
    p.hdr.log2w  = 3'd4;
    p.hdr.log2h  = 3'd3;
    p.q.gamma    = 1'b0;
    p.q.rem_m    = 3'd4;
    p.q.shift_p  = 4'd2;
    p.q.bd_shift = 4'd10;
    t            = '0;
    t.job        = 5'd9;
    t.params     = p;
    t.blk_first  = 1'b1;
    t.blk_last   = 1'b1;
    t.nonzero    = 11'd14;
    t.last_x     = 5'd3;
    t.last_y     = 5'd2;
    r            = '0;
    r.job        = 5'd9;
    r.lane       = 3'(LaneId);
    total        = 0;
    for (int i = 0; i < 16; i++) begin
      level = (i < 8) ? low[i] : high[i-8];
      recon = 4 * level;
      if (recon > 32767) recon = 32767;
      if (recon < -32768) recon = -32768;
      t.level[i]  = 16'(level);
      t.weight[i] = 8'(1 + 17 * i);
      offset      = (recon >= 0) ? -(i % 5) : (i % 5);
      t.coef[i]   = 16'(recon + offset);
      r.level[i]  = t.level[i];
      r.recon[i]  = 16'(recon);
      total       = total + longint'(offset * offset);
    end
    exp_res.push_back(r);
    d             = '0;
    d.job         = 5'd9;
    d.hdr         = p.hdr;
    d.distortion  = 48'(total);
    d.nonzero     = 11'd14;
    d.any_nonzero = 1'b1;
    d.last_x      = 5'd3;
    d.last_y      = 5'd2;
    exp_done.push_back(d);
    send(t);
  endtask

  // Every rho and both signs of r in each half of a tile of a mode-1 job,
  // with clipped reconstructions, at qP 16 where r = 4 level. By hand, the
  // first half adds -8 to Q and the second half 196602.
  task automatic directed_q();
    dtq_job_t p;
    dtq_cg_tile_t t;
    dtq_result_tile_t r;
    dtq_blk_done_t d;
    longint total;
    longint qtotal;
    int rho_list[16] = '{-2, -2, -1, -1, 1, 1, 2, 2, 2, -2, 1, -1, 0, 2, -1, 0};
    int level_list[16] = '{3, -4, 5, -6, 7, -8, 9, -11, 9000, -9000, 8191, -8192, 13, 0, 0, 0};
    int recon;
    p            = '0;
    p.hdr.ts     = 1'b1;
    p.hdr.method = MethodRdoq;
    p.hdr.comp   = CompCb;
    p.hdr.intra  = 1'b1;
    p.hdr.joint  = JointMode1;
    p.hdr.log2w  = 3'd2;
    p.hdr.log2h  = 3'd2;
    p.q.rem_m    = 3'd4;
    p.q.shift_p  = 4'd2;
    p.q.bd_shift = 4'd10;
    t            = '0;
    t.job        = 5'd11;
    t.params     = p;
    t.blk_first  = 1'b1;
    t.blk_last   = 1'b1;
    r            = '0;
    r.job        = 5'd11;
    r.lane       = 3'(LaneId);
    total        = 0;
    qtotal       = 0;
    for (int i = 0; i < 16; i++) begin
      recon       = recon_ref(p, level_list[i], 0, 16);
      t.coef[i]   = 16'(level_list[i]);
      t.rho[i]    = 3'(rho_list[i]);
      t.level[i]  = 16'(level_list[i]);
      t.weight[i] = 8'd16;
      r.level[i]  = t.level[i];
      r.recon[i]  = 16'(recon);
      total       = total + longint'(level_list[i] - recon) * longint'(level_list[i] - recon);
      qtotal      = qtotal + longint'(rho_list[i]) * longint'(recon);
    end
    if (qtotal != -8 + 196602) begin
      $display("FAIL reference Q of the directed tile %0d, by hand 196594", qtotal);
      failed++;
    end
    exp_res.push_back(r);
    d            = '0;
    d.job        = 5'd11;
    d.hdr        = p.hdr;
    d.distortion = 48'(total);
    d.qsum       = 28'(qtotal);
    exp_done.push_back(d);
    send(t);
  endtask

  // Worked block of the specification: mode 3, CSign -1, Cb 1 and Cr 2 at
  // all 16 positions give t = 6, c' = 1 and rho = 1. Every level is 1 and
  // reconstructs to 2 at qP 10, so E = 16 and Q = 32.
  task automatic directed_worked();
    dtq_job_t         p;
    dtq_cg_tile_t     t;
    dtq_result_tile_t r;
    dtq_blk_done_t    d;
    int               coef;
    int               rho;
    joint_ref(3, 4 * 2 - 2 * 1, coef, rho);
    if (coef != 1 || rho != 1) begin
      $display("FAIL reference joint coefficient %0d and rho %0d of t = 6 in mode 3", coef, rho);
      failed++;
    end
    p            = '0;
    p.hdr.ts     = 1'b1;
    p.hdr.method = MethodRdoq;
    p.hdr.comp   = CompCr;
    p.hdr.intra  = 1'b1;
    p.hdr.joint  = JointMode3;
    p.hdr.csign  = 1'b1;
    p.hdr.log2w  = 3'd2;
    p.hdr.log2h  = 3'd2;
    p.q.rem_m    = 3'd4;
    p.q.shift_p  = 4'd1;
    p.q.bd_shift = 4'd10;
    t            = '0;
    t.job        = 5'd12;
    t.params     = p;
    t.blk_first  = 1'b1;
    t.blk_last   = 1'b1;
    t.nonzero    = 11'd16;
    t.last_x     = 5'd3;
    t.last_y     = 5'd3;
    r            = '0;
    r.job        = 5'd12;
    r.lane       = 3'(LaneId);
    for (int i = 0; i < 16; i++) begin
      t.coef[i]   = 16'(coef);
      t.rho[i]    = 3'(rho);
      t.level[i]  = 16'sd1;
      t.weight[i] = 8'd16;
      r.level[i]  = 16'sd1;
      r.recon[i]  = 16'sd2;
    end
    exp_res.push_back(r);
    d             = '0;
    d.job         = 5'd12;
    d.hdr         = p.hdr;
    d.distortion  = 48'd16;
    d.qsum        = 28'sd32;
    d.nonzero     = 11'd16;
    d.any_nonzero = 1'b1;
    d.last_x      = 5'd3;
    d.last_y      = 5'd3;
    exp_done.push_back(d);
    send(t);
  endtask

  // Expected outputs still pending come out within WaitLimit cycles
  task automatic drain();
    for (int n = 0; n < WaitLimit && (exp_res.size() != 0 || exp_done.size() != 0); n++) begin
      @(posedge clk);
    end
  endtask

  initial begin
    dtq_job_t p;
    int       job;
    passed          = 0;
    failed          = 0;
    early_outputs   = 0;
    blocks_started  = 0;
    blocks_checked  = 0;
    blocks_finished = 0;
    blocks_lost     = 0;
    block_ok        = 1'b1;
    joint_blocks    = 0;
    joint_q_nonzero = 0;
    rho_terms       = '{default: 0};
    strict          = 1'b0;
    timing_errors   = 0;
    timing_checked  = 0;
    in_valid        = 1'b0;
    in_tile         = '0;
    res_random      = 1'b0;
    done_random     = 1'b0;
    rst_n           = 1'b0;
    repeat (3) @(posedge clk);
    if (in_ready !== 1'b0) begin
      $display("FAIL ready during reset");
      failed++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    if (in_ready !== 1'b0) begin
      $display("FAIL ready in the first cycle after reset");
      failed++;
    end

    directed_dq();
    directed_ts();
    directed_q();
    directed_worked();
    drain();

    // Tiles back to back with ready outputs: one taken every second cycle,
    // one-tile blocks included, at the stated latencies
    strict = 1'b1;
    job    = 0;
    for (int n = 0; n < 200; n++) begin
      p = random_params(job);
      send_block(job, p, 1 + int'($urandom % ((n % 2 == 0) ? 1 : 5)), (n % 3 == 0) ? 3 : 300);
      job = (job + 1) % NumJobs;
    end
    drain();
    strict = 1'b0;
    if (timing_errors != 0 || timing_checked < 300) begin
      $display("FAIL %0d of %0d intake or latency checks off at full rate", timing_errors,
               timing_checked);
      failed++;
    end

    // Back to back against random backpressure on both outputs
    res_random  = 1'b1;
    done_random = 1'b1;
    for (int n = 0; n < 300; n++) begin
      p = random_params(job);
      send_block(job, p, 1 + int'($urandom % 6), (n % 3 == 0) ? 3 : 300);
      job = (job + 1) % NumJobs;
    end
    drain();

    // Reset while idle after a block: the last half of that block is still in
    // the pipeline registers, and must not come out again
    p = random_params(job);
    send_block(job, p, 2, 50);
    job = (job + 1) % NumJobs;
    drain();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2 * QuietCycles) @(posedge clk);

    // Reset in mid-block, then traffic again
    fork
      begin
        p = random_params(job);
        send_block(job, p, 8, 40);
      end
      begin
        repeat (9) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    in_valid = 1'b0;
    exp_res.delete();
    exp_done.delete();
    tile_accepts.delete();
    last_accepts.delete();
    blocks_lost = blocks_started - blocks_finished;
    block_ok    = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < 40; n++) begin
      p = random_params(job);
      send_block(job, p, 1 + int'($urandom % 4), 100);
      job = (job + 1) % NumJobs;
    end
    drain();
    if (early_outputs != 0) begin
      $display("FAIL %0d outputs in the first cycles after a reset", early_outputs);
      failed++;
    end
    if (exp_res.size() != 0 || exp_done.size() != 0) begin
      $display("FAIL %0d tiles and %0d summaries missing", exp_res.size(), exp_done.size());
      failed++;
    end
    for (int v = 0; v < 5; v++) begin
      for (int sign = 0; sign < 2; sign++) begin
        if (v != 2 && rho_terms[v][sign] < 20) begin
          $display("FAIL only %0d random terms of rho %0d with r %s", rho_terms[v][sign], v - 2,
                   sign ? "positive" : "negative");
          failed++;
        end
      end
    end
    if (joint_blocks < 50 || joint_q_nonzero < 20) begin
      $display("FAIL too few joint blocks %0d, with Q nonzero %0d", joint_blocks, joint_q_nonzero);
      failed++;
    end
    if (blocks_lost != 1 || blocks_checked != blocks_started - blocks_lost) begin
      $display("FAIL %0d blocks started, %0d lost to the reset, %0d checked", blocks_started,
               blocks_lost, blocks_checked);
      failed++;
    end
    $display("blocks started %0d, lost to reset %0d, checked %0d", blocks_started, blocks_lost,
             blocks_checked);
    $display("tiles timed at full rate %0d, result latency %0d, summary latency %0d",
             timing_checked, ResLatency, DoneLatency);
    $display("joint blocks %0d, with Q nonzero %0d", joint_blocks, joint_q_nonzero);
    finish_test();
  end

endmodule
