// =============================================================================
// dtq_coef_buf_tb.sv : unit testbench of the coefficient buffer
// =============================================================================

`timescale 1ns / 1ps

// Page ownership and credit checks of the page list
bind dtq_coef_pages dtq_coef_pages_check u_coef_pages_check (.*);

module dtq_coef_buf_tb;
  import dtq_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                              coef_tvalid = 1'b0;
  logic                              coef_tready;
  logic           [       AxisW-1:0] coef_tdata = '0;
  logic           [        TagW-1:0] coef_tid = '0;
  logic                              coef_tlast = 1'b0;
  logic                              coef_tuser = 1'b0;
  logic                              blk_job_valid = 1'b0;
  dtq_blk_job_t                      blk_job = '0;
  logic                              blk_start_valid;
  logic           [      JobIdW-1:0] blk_start_job;
  logic                              blk_done_valid;
  logic           [      JobIdW-1:0] blk_done_job;
  logic                              blk_done_len_err;
  dtq_blk_info_t                     blk_done_info;
  dtq_blk_joint_t                    blk_done_joint;
  logic                              pages_freed_valid;
  logic           [  PageCountW-1:0] pages_freed_count;
  logic                              cancel_free_valid = 1'b0;
  logic           [      JobIdW-1:0] cancel_free_job = '0;
  logic           [    NumLanes-1:0] rd_req_valid = '0;
  logic           [    NumLanes-1:0] rd_req_ready;
  dtq_rd_req_t    [    NumLanes-1:0] rd_req = '0;
  logic           [NumLaneSlots-1:0] tile_valid;
  logic           [NumLaneSlots-1:0] tile_ready = '0;
  dtq_tile_t      [NumLaneSlots-1:0] tile;
  logic                              tid_mismatch;
  logic                              len_error;

  dtq_coef_buf u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .coef_tvalid_i      (coef_tvalid),
      .coef_tready_o      (coef_tready),
      .coef_tdata_i       (coef_tdata),
      .coef_tid_i         (coef_tid),
      .coef_tlast_i       (coef_tlast),
      .coef_tuser_i       (coef_tuser),
      .blk_job_valid_i    (blk_job_valid),
      .blk_job_i          (blk_job),
      .blk_start_valid_o  (blk_start_valid),
      .blk_start_job_o    (blk_start_job),
      .blk_done_valid_o   (blk_done_valid),
      .blk_done_job_o     (blk_done_job),
      .blk_done_len_err_o (blk_done_len_err),
      .blk_done_info_o    (blk_done_info),
      .blk_done_joint_o   (blk_done_joint),
      .pages_freed_valid_o(pages_freed_valid),
      .pages_freed_count_o(pages_freed_count),
      .cancel_free_valid_i(cancel_free_valid),
      .cancel_free_job_i  (cancel_free_job),
      .rd_req_valid_i     (rd_req_valid),
      .rd_req_ready_o     (rd_req_ready),
      .rd_req_i           (rd_req),
      .tile_valid_o       (tile_valid),
      .tile_ready_i       (tile_ready),
      .tile_o             (tile),
      .tid_mismatch_o     (tid_mismatch),
      .len_error_o        (len_error)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int     passed = 0;
  int     failed = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Joint coefficient reference
  // ---------------------------------------------------------------------------
  // One position of a joint block: the rounded joint coefficient c, its
  // value c' saturated to 16 bits, the remainder rho = t - k c' (0 at a
  // saturated position of modes 1 and 3, where sat is set; mode 2 never
  // saturates), the orthogonal numerator u^2 and the term 2k rho c' + rho^2
  // of P
  function automatic void joint_ref(input int mode, input bit csign, input int a, input int b,
                                    output int c, output int stored, output longint usq,
                                    output int rho, output bit sat, output longint term);
    longint t;
    longint u;
    longint k;
    longint mag;
    int     s;
    s = csign ? -1 : 1;
    case (mode)
      1: begin
        t = 4 * a + 2 * s * b;
        u = a - 2 * s * b;
        k = 5;
      end
      2: begin
        t = a + s * b;
        u = a - s * b;
        k = 2;
      end
      default: begin
        t = 4 * b + 2 * s * a;
        u = b - 2 * s * a;
        k = 5;
      end
    endcase
    mag    = ((t < 0 ? -t : t) + k / 2) / k;
    c      = int'((t < 0) ? -mag : mag);
    stored = (c > 32767) ? 32767 : (c < -32768) ? -32768 : c;
    usq    = u * u;
    sat    = (mode != 2) && (stored != c);
    rho    = sat ? 0 : int'(t - k * stored);
    term   = 2 * k * rho * stored + rho * rho;
  endfunction

  // ---------------------------------------------------------------------------
  // Job model
  // ---------------------------------------------------------------------------
  class job_c;
    int                 id;
    int                 tag;
    int                 lw;
    int                 lh;
    bit                 ts;
    bit                 drop;
    int                 thr;
    int                 scaling_id;
    bit                 bank;
    int                 n;
    int                 need;
    logic signed [15:0] coef          [64] [16];
    int                 scan_of       [64];
    int                 raster_of     [64];
    int                 max_mag;
    bit                 any_sig;
    int                 last_cg;
    longint             sumsq         [64];
    int                 joint;
    bit                 csign;
    logic signed [15:0] cb            [64] [16];
    logic signed [15:0] cr            [64] [16];
    bit                 sat;
    longint             orth;
    int                 rho           [64] [16];
    longint             psum;
    int                 beats;
    int                 rounding_hits;

    function new(int id, int tag, int lw, int lh, bit ts, int mode);
      int w;
      int h;
      int s;
      int target;
      this.id         = id;
      this.tag        = tag;
      this.lw         = lw;
      this.lh         = lh;
      this.ts         = ts;
      this.drop       = 1'b0;
      this.thr        = $urandom_range(1, 60);
      this.scaling_id = $urandom_range(0, 27);
      this.bank       = 1'($urandom_range(0, 1));
      n               = 1 << (lw + lh);
      need            = (n + 15) / 16;
      w               = 1 << lw;
      h               = 1 << lh;
      s               = 0;
      for (int d = 0; d <= w + h - 2; d++) begin
        for (int y = h - 1; y >= 0; y--) begin
          if (d - y >= 0 && d - y < w) begin
            scan_of[y*w+d-y] = s;
            raster_of[s]     = y * w + d - y;
            s++;
          end
        end
      end
      // Mode 3 is mode 1 with the only coefficient at the threshold in CG 0
      target = $urandom_range(0, n - 1);
      if (mode == 3) target = 0;
      for (int r = 0; r < n; r++) begin
        for (int i = 0; i < 16; i++) begin
          case (mode)
            0: begin
              case ($urandom_range(
                  0, 9
              ))
                0:       coef[r][i] = -16'sd32768;
                1:       coef[r][i] = 16'sd32767;
                default: coef[r][i] = 16'($urandom);
              endcase
            end
            1, 3: begin
              if (mode == 1 && scan_of[r] <= target && $urandom_range(0, 2) == 0) begin
                coef[r][i] = 16'($signed($urandom_range(0, 4000)) - 2000);
              end else begin
                coef[r][i] = 16'($signed($urandom_range(0, 2 * thr - 2)) - (thr - 1));
              end
            end
            default: begin
              coef[r][i] = 16'($signed($urandom_range(0, 2 * thr - 2)) - (thr - 1));
            end
          endcase
        end
        if ((mode == 1 || mode == 3) && scan_of[r] == target) begin
          coef[r][$urandom_range(0, 15)] = $urandom_range(0, 1) ? 16'(thr) : -16'(thr);
        end
      end
      joint = 0;
      csign = 1'b0;
      sat   = 1'b0;
      orth  = 0;
      psum  = 0;
      beats = n;
      summarize();
    endfunction

    // Block summary of the stored tiles
    function void summarize();
      max_mag = 0;
      any_sig = 1'b0;
      last_cg = 0;
      for (int r = 0; r < n; r++) begin
        sumsq[r] = 0;
        for (int i = 0; i < 16; i++) begin
          int m;
          m = (coef[r][i] < 0) ? -int'(coef[r][i]) : int'(coef[r][i]);
          sumsq[r] += longint'(m) * longint'(m);
          if (m > max_mag) max_mag = m;
          if (m >= thr) begin
            if (!any_sig || scan_of[r] > last_cg) last_cg = scan_of[r];
            any_sig = 1'b1;
          end
        end
      end
      if (max_mag > 32767) max_mag = 32767;
    endfunction

    // Makes the job joint: Cb and Cr tiles by pattern, and the stored tiles,
    // flag and orthogonal total from the reference
    //   0: any value, extremes often
    //   1: values of a few thresholds
    //   2: rounding cases (odd sums in mode 2, x.4 and x.6 in modes 1 and 3)
    //   3: full-scale Cb and Cr, of equal signs when CSign is +1 and of
    //      opposite signs when it is -1
    //   4: Cb and Cr that give the largest orthogonal numerator
    //   5: Cb and Cr that give the largest positive term of P, and in mode 2
    //      with CSign +1 the most negative one
    //   6: Cb and Cr that give a nearly largest negative term of P
    function void make_joint(input int mode, input bit sign, input int pattern);
      joint         = mode;
      csign         = sign;
      beats         = 2 * n;
      rounding_hits = 0;
      for (int r = 0; r < n; r++) begin
        for (int i = 0; i < 16; i++) begin
          int a;
          int b;
          case (pattern)
            0: begin
              a = pick_full();
              b = pick_full();
            end
            1: begin
              a = $urandom_range(0, 6 * thr) - 3 * thr;
              b = $urandom_range(0, 6 * thr) - 3 * thr;
            end
            2: begin
              a = $urandom_range(0, 4000) - 2000;
              b = $urandom_range(0, 4000) - 2000;
              if ($urandom_range(0, 3) == 0) begin
                a = a * 16;
                b = b * 16;
              end
              for (int guard = 0; guard < 8 && !rounding_case(a, b); guard++) b++;
              if (rounding_case(a, b)) rounding_hits++;
            end
            3: begin
              a = (r + i) % 2 == 0 ? 32767 : -32768;
              b = a;
              if (sign) b = -b - ((a < 0) ? 1 : 0);
            end
            5, 6: begin
              int s;
              s = sign ? -1 : 1;
              if (mode == 2) begin
                // t = 65535 (clipped, rho 1), t = -65535 (rho 1) or t = 65533 (rho -1)
                a = (pattern == 5 && !sign) ? -32768 : 32767;
                b = (pattern == 6) ? s * 32766 : (sign ? -32768 : -32767);
              end else begin
                // t = 5 x 32766 + 2 (rho 2) or 5 x 32766 - 2 (rho -2)
                a = 32767;
                b = s * ((pattern == 5) ? 16382 : 16380);
                if (mode == 3) begin
                  b = 32767;
                  a = s * ((pattern == 5) ? 16382 : 16380);
                end
              end
            end
            default: begin
              a = -32768;
              b = -32768;
              if (!sign) begin
                a = (mode == 3) ? -32768 : 32767;
                b = (mode == 3) ? 32767 : -32768;
              end
            end
          endcase
          cb[r][i] = 16'(a);
          cr[r][i] = 16'(b);
        end
      end
      derive();
    endfunction

    // Every position of a block holds the same Cb and Cr
    function void fill_joint(input int mode, input bit sign, input int a, input int b);
      joint = mode;
      csign = sign;
      beats = 2 * n;
      for (int r = 0; r < n; r++) begin
        for (int i = 0; i < 16; i++) begin
          cb[r][i] = 16'(a);
          cr[r][i] = 16'(b);
        end
      end
      derive();
    endfunction

    // Stored tiles, remainders, flag, orthogonal total and P of the Cb and
    // Cr tiles
    function void derive();
      sat  = 1'b0;
      orth = 0;
      psum = 0;
      for (int r = 0; r < n; r++) begin
        for (int i = 0; i < 16; i++) begin
          int     c;
          int     stored;
          longint usq;
          int     position_rho;
          bit     position_sat;
          longint term;
          joint_ref(joint, csign, int'(cb[r][i]), int'(cr[r][i]), c, stored, usq, position_rho,
                    position_sat, term);
          coef[r][i] = 16'(stored);
          rho[r][i]  = position_rho;
          if (position_sat) sat = 1'b1;
          orth += usq;
          psum += term;
        end
      end
      summarize();
    endfunction

    function int pick_full();
      case ($urandom_range(
          0, 9
      ))
        0:       return -32768;
        1:       return 32767;
        default: return int'($signed(16'($urandom)));
      endcase
    endfunction

    // Odd sum in mode 2, and in modes 1 and 3 a t whose fifth ends in .4
    // or .6
    function bit rounding_case(input int a, input int b);
      int t;
      int s;
      s = csign ? -1 : 1;
      case (joint)
        2:       t = a + s * b;
        1:       t = 4 * a + 2 * s * b;
        default: t = 4 * b + 2 * s * a;
      endcase
      if (t < 0) t = -t;
      if (joint == 2) return t % 2 == 1;
      return (t % 5 == 2) || (t % 5 == 3);
    endfunction

    // Beat k of the input block
    function logic [255:0] in_beat(int k);
      logic [255:0] b;
      int           r;
      if (joint == 0) return beat(k % n);
      r = (k / 2) % n;
      for (int i = 0; i < 16; i++) b[16*i+:16] = (k % 2 == 0) ? cb[r][i] : cr[r][i];
      return b;
    endfunction

    function logic [255:0] beat(int r);
      logic [255:0] b;
      for (int i = 0; i < 16; i++) b[16*i+:16] = coef[r][i];
      return b;
    endfunction

    // Remainders of stored tile r, in the layout of the coefficients
    function logic [JointRhoTileW-1:0] rho_tile(int r);
      logic [JointRhoTileW-1:0] b;
      for (int i = 0; i < 16; i++) b[JointRhoW*i+:JointRhoW] = JointRhoW'(rho[r][i]);
      return b;
    endfunction

    function dtq_blk_job_t blk();
      dtq_blk_job_t b;
      b          = '0;
      b.job      = JobIdW'(id);
      b.tag      = TagW'(tag);
      b.cgs_w    = 4'(1 << lw);
      b.cgs_h    = 4'(1 << lh);
      b.zero_thr = 16'(thr);
      b.joint    = dtq_joint_e'(joint);
      b.csign    = csign;
      b.drop     = drop;
      return b;
    endfunction

    function dtq_rd_req_t rd(int slot);
      dtq_rd_req_t q;
      q                = '0;
      q.slot           = 1'(slot);
      q.job            = JobIdW'(id);
      q.hdr.tag        = TagW'(tag);
      q.hdr.ts         = ts;
      q.hdr.log2w      = 3'(lw + 2);
      q.hdr.log2h      = 3'(lh + 2);
      q.hdr.cgs_w      = 4'(1 << lw);
      q.hdr.cgs_h      = 4'(1 << lh);
      q.hdr.scaling_id = 5'(scaling_id);
      q.hdr.bank       = bank;
      q.info.max_mag   = 15'(max_mag);
      q.info.any_sig   = any_sig;
      q.info.last_cg   = 6'(last_cg);
      return q;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int             credits = NumPages;
  int             mismatches = 0;
  int             len_errors = 0;
  int             done_count = 0;
  int             start_count = 0;
  int             cut_count = 0;
  bit             started            [NumJobs];
  longint         last_beat_cycle;
  longint         report_cycle;
  bit             done_seen          [NumJobs];
  bit             done_err           [NumJobs];
  dtq_blk_info_t  done_info          [NumJobs];
  dtq_blk_joint_t done_joint         [NumJobs];
  bit             rst_seen = 1'b1;

  always @(negedge clk) begin
    if (rst_n) begin
      if (pages_freed_valid) begin
        credits += int'(pages_freed_count);
        check(credits <= NumPages, "credits never above the page count");
      end
      if (tid_mismatch) mismatches++;
      if (len_error) len_errors++;
      if (blk_start_valid) begin
        check(!started[blk_start_job], $sformatf("one match of job %0d", blk_start_job));
        started[blk_start_job] = 1'b1;
        start_count++;
      end
      if (blk_done_valid) begin
        check(started[blk_done_job], $sformatf("report of matched job %0d", blk_done_job));
        started[blk_done_job] = 1'b0;
        report_cycle          = cycle;
        done_count++;
        done_seen[blk_done_job]  = 1'b1;
        done_err[blk_done_job]   = blk_done_len_err;
        done_info[blk_done_job]  = blk_done_info;
        done_joint[blk_done_job] = blk_done_joint;
      end
    end
  end

  // No port is ready in reset or in the first cycle after it
  always @(negedge clk) begin
    if (!rst_n || rst_seen) begin
      check(!coef_tready && (rd_req_ready == '0), "ready low in and right after reset");
    end
    rst_seen = !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  int gap_pct = 20;

  task automatic send_beat(input logic [255:0] data, input int tid, input bit last, input bit user);
    int guard;
    while ($urandom_range(
        0, 99
    ) < gap_pct) begin
      coef_tvalid = 1'b0;
      @(posedge clk);
      #1;
    end
    coef_tvalid = 1'b1;
    coef_tdata  = data;
    coef_tid    = TagW'(tid);
    coef_tlast  = last;
    coef_tuser  = user;
    guard       = 0;
    do begin
      @(negedge clk);
      guard++;
    end while (!(coef_tready && rst_n) && guard < 2000);
    check(guard < 2000, "coefficient beat accepted");
    last_beat_cycle = cycle;
    @(posedge clk);
    #1;
    coef_tvalid = 1'b0;
  endtask

  // Sends beats 0..beats-1, TLAST on beat last_at (-1 for none)
  task automatic send_block(input job_c j, input int tid, input int beats, input int last_at);
    for (int k = 0; k < beats; k++) begin
      send_beat(j.in_beat(k % j.beats), tid, k == last_at, k == 0);
    end
  endtask

  task automatic announce(input job_c j);
    if (!j.drop) begin
      int guard;
      guard = 0;
      while (credits < j.need && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 20000, "page credits available");
      credits -= j.need;
    end
    @(posedge clk);
    #1;
    blk_job_valid = 1'b1;
    blk_job       = j.blk();
    @(posedge clk);
    #1;
    blk_job_valid   = 1'b0;
    done_seen[j.id] = 1'b0;
  endtask

  // Announces two jobs and sends their blocks back to back, the second with
  // second_beats beats
  task automatic send_two(input job_c first, input job_c second, input int second_beats);
    fork
      begin
        announce(first);
        announce(second);
      end
      begin
        send_block(first, first.tag, first.beats, first.beats - 1);
        send_block(second, second.tag, second_beats, second_beats - 1);
      end
    join
  endtask

  task automatic wait_done(input job_c j, output bit seen);
    int guard;
    guard = 0;
    while (!done_seen[j.id] && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    #1;
    seen = done_seen[j.id];
  endtask

  task automatic cancel(input int id);
    @(posedge clk);
    #1;
    cancel_free_valid = 1'b1;
    cancel_free_job   = JobIdW'(id);
    @(posedge clk);
    #1;
    cancel_free_valid = 1'b0;
  endtask

  // Checks the block summary of a stored job
  task automatic check_done(input job_c j, input string name);
    bit seen;
    wait_done(j, seen);
    check(seen, {name, ": block done reported"});
    check(!done_err[j.id], {name, ": no length error"});
    check(done_info[j.id].max_mag == 15'(j.max_mag), $sformatf(
          "%s: max_mag %0d expected %0d", name, done_info[j.id].max_mag, j.max_mag));
    check(done_info[j.id].any_sig == j.any_sig, {name, ": any_sig"});
    check(done_info[j.id].last_cg == 6'(j.last_cg), $sformatf(
          "%s: last_cg %0d expected %0d", name, done_info[j.id].last_cg, j.last_cg));
    check(done_joint[j.id].sat == j.sat, $sformatf(
          "%s: sat %0d expected %0d", name, done_joint[j.id].sat, j.sat));
    check(done_joint[j.id].orth == OrthW'(j.orth), $sformatf(
          "%s: orth %0d expected %0d", name, done_joint[j.id].orth, j.orth));
    check(done_joint[j.id].psum == PSumW'(j.psum), $sformatf(
          "%s: psum %0d expected %0d", name, done_joint[j.id].psum, j.psum));
  endtask

  bit     abort_reads = 1'b0;
  int     rho_tiles = 0;
  int     reads_cut = 0;
  int     ready_pct = 70;
  longint read_accept_cycle;
  longint read_first_cycle;
  longint read_last_cycle;

  // Reads a job on a lane slot and checks every tile record
  task automatic read_job(input job_c j, input int lane, input int slot, input string name);
    int     ls;
    int     count;
    int     guard;
    int     seq     [$];
    longint skipped;
    ls      = NumSlots * lane + slot;
    skipped = 0;
    // Transform skip presents the whole region forward and skips no tile
    if (j.any_sig && j.ts) begin
      for (int s = 0; s < j.n; s++) seq.push_back(s);
    end else if (j.any_sig) begin
      for (int s = j.n - 1; s > j.last_cg; s--) skipped += j.sumsq[j.raster_of[s]];
      for (int s = j.last_cg; s >= 0; s--) seq.push_back(s);
    end else begin
      for (int s = 0; s < j.n; s++) skipped += j.sumsq[s];
      seq.push_back(-1);
    end

    // Two slots of one lane share the request port
    while (rd_req_valid[lane] && !abort_reads) begin
      @(posedge clk);
      #1;
    end
    rd_req_valid[lane] = 1'b1;
    rd_req[lane]       = j.rd(slot);
    guard              = 0;
    do begin
      @(negedge clk);
      guard++;
    end while (!rd_req_ready[lane] && guard < 2000 && !abort_reads);
    if (abort_reads) begin
      rd_req_valid[lane] = 1'b0;
      return;
    end
    check(guard < 2000, {name, ": read request accepted"});
    read_accept_cycle = cycle;
    @(posedge clk);
    #1;
    rd_req_valid[lane] = 1'b0;

    count              = 0;
    guard              = 0;
    while (count < seq.size() && guard < 5000 && !abort_reads) begin
      tile_ready[ls] = ($urandom_range(0, 99) < ready_pct);
      @(negedge clk);
      if (tile_valid[ls] && tile_ready[ls]) begin
        dtq_tile_t t;
        int        s;
        int        r;
        bit        ok;
        t = tile[ls];
        s = seq[count];
        ok = (t.job == JobIdW'(j.id)) && (t.first == (count == 0)) &&
            (t.last == (count == seq.size() - 1));
        if (count == 0) read_first_cycle = cycle;
        read_last_cycle = cycle;
        ok = ok && (t.skipped_sumsq == ((count == 0) ? (SumSqW + CgIdxW)'(skipped) : '0));
        if (s < 0) begin
          ok = ok && (t.cg_scan == '0) && (t.cg_x == '0) && (t.cg_y == '0) && (t.coef == '0) &&
              (t.rho == '0);
        end else begin
          r = j.raster_of[s];
          ok = ok && (t.cg_scan == 6'(s)) && (t.cg_x == 3'(r % (1 << j.lw))) &&
              (t.cg_y == 3'(r / (1 << j.lw))) && (t.coef == j.beat(r)) && (t.rho == j.rho_tile(r));
          if (t.rho != 0) rho_tiles++;
        end
        check(ok, $sformatf(
              "%s: tile %0d (scan %0d) of job %0d on lane %0d slot %0d",
              name,
              count,
              s,
              j.id,
              lane,
              slot
              ));
        count++;
      end
      @(posedge clk);
      #1;
      guard++;
    end
    tile_ready[ls] = 1'b0;
    if (!abort_reads) begin
      check(count == seq.size(), $sformatf("%s: all %0d tiles read", name, seq.size()));
    end else if (count > 0 && count < seq.size()) begin
      reads_cut++;
    end
  endtask

  // Runs one stored job through writer and reader
  task automatic run_job(input job_c j, input int lane, input int slot, input string name);
    fork
      announce(j);
      send_block(j, j.tag, j.beats, j.beats - 1);
    join
    check_done(j, name);
    read_job(j, lane, slot, name);
  endtask

  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    settle(3);
    credits = NumPages;
    for (int k = 0; k < NumJobs; k++) begin
      if (started[k]) cut_count++;
      done_seen[k] = 1'b0;
      started[k]   = 1'b0;
    end
    rd_req_valid = '0;
    tile_ready   = '0;
    rst_n        = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int next_id = 0;
  int next_tag = 1;

  function automatic job_c new_job(input int lw, input int lh, input bit ts, input int mode);
    job_c j;
    j        = new(next_id, next_tag, lw, lh, ts, mode);
    next_id  = (next_id + 1) % NumJobs;
    next_tag = (next_tag + 1) % 256;
    return j;
  endfunction

  task automatic test_scan_order();
    int sizes[9][2] = '{
        '{0, 0},
        '{1, 1},
        '{2, 2},
        '{3, 3},
        '{1, 3},
        '{3, 1},
        '{0, 2},
        '{2, 0},
        '{3, 2}
    };
    for (int k = 0; k < 9; k++) begin
      for (int mode = 0; mode < 2; mode++) begin
        job_c j;
        j = new_job(sizes[k][0], sizes[k][1], 1'b0, mode);
        run_job(j, k % NumLanes, mode, $sformatf(
                "scan %0dx%0d mode %0d", 4 << sizes[k][0], 4 << sizes[k][1], mode));
      end
    end
    // Transform skip reads forward
    for (int k = 0; k < 4; k++) begin
      job_c j;
      j = new_job(k % 4, (k + 1) % 4, 1'b1, 1);
      run_job(j, k, 1, "transform skip");
    end
  endtask

  // Transform skip: every tile forward, none read for its sum alone, at the
  // rate of a regular read
  task automatic test_transform_skip();
    longint regular_cycles;
    longint ts_cycles;
    longint dense_first;
    for (int k = 0; k < 16; k++) begin
      job_c j;
      j = new_job(k % 4, (k / 4) % 4, 1'b1, (k % 3 == 0) ? 3 : 1);
      run_job(j, k % NumLanes, k % 2, $sformatf(
              "transform skip %0dx%0d", 4 << (k % 4), 4 << ((k / 4) % 4)));
    end
    begin
      job_c j;
      j = new_job(3, 3, 1'b1, 0);
      run_job(j, 2, 1, "transform skip dense");
    end

    // Rates are compared with every ready high
    ready_pct = 100;
    begin
      job_c j;
      j = new_job(3, 3, 1'b0, 0);
      run_job(j, 4, 0, "regular rate");
      regular_cycles = read_last_cycle - read_accept_cycle;
    end
    begin
      job_c j;
      j = new_job(3, 3, 1'b1, 0);
      run_job(j, 4, 1, "transform skip rate");
      ts_cycles   = read_last_cycle - read_accept_cycle;
      dense_first = read_first_cycle - read_accept_cycle;
    end
    // The regular job takes its top tile from the buffer's copy, one SRAM
    // read fewer than the transform-skip job
    check(ts_cycles <= regular_cycles + 1, $sformatf(
          "transform skip reads 64 tiles in %0d cycles, a regular job in %0d",
          ts_cycles,
          regular_cycles
          ));
    begin
      job_c j;
      j = new_job(3, 3, 1'b1, 3);
      run_job(j, 4, 0, "transform skip sparse rate");
      check(j.last_cg == 0, "transform skip sparse: last possible CG is 0");
      check(read_first_cycle - read_accept_cycle == dense_first, $sformatf(
            "transform skip sparse: first tile after %0d cycles, dense after %0d",
            read_first_cycle - read_accept_cycle,
            dense_first
            ));
    end
    ready_pct = 70;
  endtask

  task automatic test_skipped_sumsq();
    // Sparse blocks leave many tiles above the last possible CG
    for (int k = 0; k < 6; k++) begin
      job_c j;
      j = new_job(3, 3, 1'b0, 1);
      run_job(j, k, k % 2, "skipped sum of squares");
    end
    // Blocks with no coefficient at the threshold give one empty record
    for (int k = 0; k < 4; k++) begin
      job_c j;
      j = new_job(k, 3 - k, k[0], 2);
      run_job(j, k, 0, "empty block");
    end
  endtask

  task automatic test_tid_mismatch();
    job_c j;
    int   count_before;
    count_before = mismatches;
    j            = new_job(2, 1, 1'b0, 1);
    fork
      announce(j);
      begin
        send_block(j, (j.tag + 17) % 256, j.n, j.n - 1);
        send_block(j, j.tag, j.n, j.n - 1);
      end
    join
    settle(10);
    check(mismatches == count_before + 1, "tid mismatch: one pulse");
    check_done(j, "tid mismatch");
    read_job(j, 2, 0, "tid mismatch");
    // A start beat with TUSER low after a block is discarded
    j = new_job(1, 1, 1'b0, 0);
    fork
      announce(j);
      begin
        send_beat(j.beat(0), j.tag, 1'b0, 1'b0);
        send_block(j, j.tag, j.n, j.n - 1);
      end
    join
    check_done(j, "stray beat");
    read_job(j, 3, 1, "stray beat");
  endtask

  task automatic test_length_error();
    job_c j;
    bit   seen;
    int   count_before;
    int   credit_before;

    // Short block
    count_before  = len_errors;
    credit_before = credits;
    j             = new_job(3, 3, 1'b0, 0);
    fork
      announce(j);
      send_block(j, j.tag, 20, 19);
    join
    wait_done(j, seen);
    settle(10);
    check(seen && done_err[j.id] && (done_info[j.id] == '0), "short block: length error");
    check(len_errors == count_before + 1, "short block: one pulse");
    check(credits == credit_before, "short block: credits returned");

    // Long block, the beats after the expected count are discarded
    count_before = len_errors;
    j            = new_job(1, 1, 1'b0, 0);
    fork
      announce(j);
      send_block(j, j.tag, 7, 6);
    join
    wait_done(j, seen);
    settle(10);
    check(seen && done_err[j.id], "long block: length error");
    check(len_errors == count_before + 1, "long block: one pulse");
    check(credits == credit_before, "long block: credits returned");

    // A new block starting inside the previous one ends it
    begin
      job_c a;
      job_c b;
      count_before = len_errors;
      a            = new_job(2, 2, 1'b0, 0);
      b            = new_job(2, 2, 1'b0, 1);
      fork
        begin
          announce(a);
          announce(b);
        end
        begin
          send_block(a, a.tag, 9, -1);
          send_block(b, b.tag, b.n, b.n - 1);
        end
      join
      wait_done(a, seen);
      check(seen && done_err[a.id], "cut block: length error");
      check_done(b, "block after cut block");
      read_job(b, 4, 1, "block after cut block");
      check(len_errors == count_before + 1, "cut block: one pulse");
    end

    // Short blocks ending on the beat that opens a page, which takes the
    // page and returns it in one cycle
    for (int k = 0; k < 2; k++) begin
      count_before = len_errors;
      j            = new_job(3, 3, 1'b0, 0);
      fork
        announce(j);
        send_block(j, j.tag, 16 * k + 1, 16 * k);
      join
      wait_done(j, seen);
      settle(10);
      check(seen && done_err[j.id], $sformatf("block cut on beat %0d: length error", 16 * k));
      check(len_errors == count_before + 1, "block cut on a page beat: one pulse");
      check(credits == credit_before, "block cut on a page beat: credits returned");
    end

    // Next block is clean
    j = new_job(2, 3, 1'b0, 1);
    run_job(j, 5, 0, "after length errors");
  endtask

  task automatic test_drop_and_cancel();
    job_c j;
    bit   seen;
    int   credit_before;

    // Drop job: consumed, no pages, no length check
    credit_before = credits;
    j             = new_job(3, 3, 1'b0, 0);
    j.drop        = 1'b1;
    fork
      announce(j);
      send_block(j, j.tag, 5, 4);
    join
    wait_done(j, seen);
    settle(5);
    check(seen && !done_err[j.id] && (done_info[j.id] == '0), "drop job consumed");
    check(credits == credit_before, "drop job: no credits");

    // Cancel free after the block: pages return once
    j = new_job(3, 2, 1'b0, 1);
    fork
      announce(j);
      send_block(j, j.tag, j.n, j.n - 1);
    join
    check_done(j, "cancel after block");
    cancel(j.id);
    settle(5);
    check(credits == credit_before, "cancel after block: credits returned");
    cancel(j.id);
    settle(5);
    check(credits == credit_before, "second cancel ignored");

    // Cancel free in mid-block: the block is consumed and dropped
    j = new_job(3, 3, 1'b0, 0);
    fork
      announce(j);
      send_block(j, j.tag, j.n, j.n - 1);
      begin
        settle(30);
        cancel(j.id);
      end
    join
    wait_done(j, seen);
    settle(5);
    check(seen && !done_err[j.id] && (done_info[j.id] == '0), "cancel in block: dropped");
    check(credits == credit_before, "cancel in block: credits returned");

    // Cancel before the block arrives
    j = new_job(2, 2, 1'b0, 0);
    announce(j);
    cancel(j.id);
    send_block(j, j.tag, j.n, j.n - 1);
    wait_done(j, seen);
    settle(5);
    check(seen && (done_info[j.id] == '0), "cancel before block: dropped");
    check(credits == credit_before, "cancel before block: credits returned");
  endtask

  // Cancel frees of other jobs, each in the cycle of one beat of a streaming
  // block. Beat 0 opens the block and beat 16 opens its second page.
  task automatic test_cancel_other_in_block();
    localparam int Points = 5;
    int   at              [Points] = '{0, 16, 37, 50, 63};
    job_c held            [     4];
    job_c b;
    job_c c;
    job_c target          [Points];
    bit   seen;
    int   credit_before;
    int   errors_before;
    int   mismatch_before;
    int   met;

    // Jobs that hold their pages
    credit_before   = credits;
    errors_before   = len_errors;
    mismatch_before = mismatches;
    for (int k = 0; k < 4; k++) begin
      held[k] = new_job(0, 0, 1'b0, 1);
      fork
        announce(held[k]);
        send_block(held[k], held[k].tag, held[k].n, held[k].n - 1);
      join
      check_done(held[k], "cancel of another job");
    end
    b       = new_job(3, 3, 1'b0, 1);
    c       = new_job(0, 1, 1'b0, 0);
    target  = '{held[0], held[1], c, held[2], held[3]};

    // One cancel on each chosen beat of b
    gap_pct = 0;
    met     = 0;
    fork
      begin
        announce(b);
        announce(c);
      end
      send_block(b, b.tag, b.n, b.n - 1);
      begin
        int beat_index;
        int point;
        int guard;
        beat_index = 0;
        point      = 0;
        guard      = 0;
        while (beat_index < b.n && guard < 5000) begin
          @(negedge clk);
          if (coef_tvalid && coef_tready && (beat_index > 0 || coef_tuser)) begin
            if (point < Points && beat_index == at[point]) begin
              cancel_free_valid = 1'b1;
              cancel_free_job   = JobIdW'(target[point].id);
              point++;
              met++;
            end
            beat_index++;
          end
          @(posedge clk);
          #1;
          cancel_free_valid = 1'b0;
          guard++;
        end
      end
    join
    gap_pct = 20;
    check(met == Points, $sformatf("cancel of another job: %0d of %0d on a beat", met, Points));

    // The streaming block is stored whole
    check_done(b, "block under cancels of other jobs");
    settle(5);
    check(credits == credit_before - b.need - c.need,
          "cancel of another job: held pages returned, streamed block keeps its own");
    read_job(b, 2, 1, "block under cancels of other jobs");

    // The job cancelled before its block is dropped
    send_block(c, c.tag, c.n, c.n - 1);
    wait_done(c, seen);
    settle(10);
    check(seen && !done_err[c.id] && (done_info[c.id] == '0),
          "cancel of a waiting job in another block: dropped");
    check(len_errors == errors_before, "cancel of another job: no length error");
    check(mismatches == mismatch_before, "cancel of another job: no tid mismatch");
    check(credits == credit_before, "cancel of another job: every credit returned once");
  endtask

  // A cancel free in the cycle where the reader returns the same job's pages
  int collisions = 0;

  always @(negedge clk) begin
    if (rst_n && cancel_free_valid && u_dut.u_pages.reader_grant &&
        (u_dut.u_pages.reader_job == cancel_free_job)) begin
      collisions++;
    end
  end

  task automatic test_cancel_at_reader_free();
    for (int k = 0; k < 3; k++) begin
      job_c j;
      int   credit_before;
      credit_before = credits;
      j             = new_job(k, 2, 1'b0, 1);
      fork
        announce(j);
        send_block(j, j.tag, j.n, j.n - 1);
      join
      check_done(j, "cancel at reader free");
      fork
        read_job(j, 0, k % 2, "cancel at reader free");
        begin
          int guard;
          guard = 0;
          while (!u_dut.g_reader[0].u_reader.free_valid_o && guard < 5000) begin
            @(posedge clk);
            #1;
            guard++;
          end
          cancel_free_valid = 1'b1;
          cancel_free_job   = JobIdW'(j.id);
          @(posedge clk);
          #1;
          cancel_free_valid = 1'b0;
        end
      join
      settle(10);
      check(credits == credit_before, "cancel at reader free: pages returned once");
    end
    check(collisions == 3, $sformatf("cancel at reader free: %0d of 3 in the same cycle", collisions
          ));
  endtask

  // Blocks arrive while every lane reads, so the writer and the readers meet
  // on the banks
  int shared_cycles = 0;

  always @(negedge clk) begin
    if (rst_n && u_dut.wr_valid && (u_dut.rd_valid != '0)) shared_cycles++;
  end

  task automatic test_write_during_reads();
    job_c old_jobs[NumLanes];
    job_c new_jobs[NumLanes];
    shared_cycles = 0;
    for (int round = 0; round < 3; round++) begin
      for (int l = 0; l < NumLanes; l++) begin
        old_jobs[l] = new_job(3, 2 + l % 2, 1'b0, 0);
        fork
          announce(old_jobs[l]);
          send_block(old_jobs[l], old_jobs[l].tag, old_jobs[l].n, old_jobs[l].n - 1);
        join
        check_done(old_jobs[l], "write during reads");
      end
      for (int l = 0; l < NumLanes; l++) begin
        new_jobs[l] = new_job(l % 4, 3 - l % 3, l == 2, l % 3);
      end
      for (int l = 0; l < NumLanes; l++) begin
        automatic int lane = l;
        fork
          read_job(old_jobs[lane], lane, round % 2, "write during reads");
        join_none
      end
      for (int l = 0; l < NumLanes; l++) begin
        fork
          announce(new_jobs[l]);
          send_block(new_jobs[l], new_jobs[l].tag, new_jobs[l].n, new_jobs[l].n - 1);
        join
      end
      wait fork;
      for (int l = 0; l < NumLanes; l++) begin
        check_done(new_jobs[l], "written during reads");
        read_job(new_jobs[l], l, 1 - round % 2, "written during reads");
      end
    end
    check(shared_cycles > 50, $sformatf("write during reads: %0d shared cycles", shared_cycles));
    settle(20);
    check(credits == NumPages, "write during reads: every credit returned");
  endtask

  // Reset while every reader holds tiles
  task automatic test_reset_in_reads();
    job_c jobs[NumLanes];
    job_c j;
    for (int l = 0; l < NumLanes; l++) begin
      jobs[l] = new_job(3, 2, l == 3, 0);
      fork
        announce(jobs[l]);
        send_block(jobs[l], jobs[l].tag, jobs[l].n, jobs[l].n - 1);
      join
      check_done(jobs[l], "reset in reads");
    end
    for (int l = 0; l < NumLanes; l++) begin
      automatic int lane = l;
      fork
        read_job(jobs[lane], lane, lane % 2, "reset in reads");
      join_none
    end
    settle(40);
    abort_reads = 1'b1;
    do_reset();
    wait fork;
    abort_reads = 1'b0;
    check(reads_cut == NumLanes, $sformatf(
          "reset in reads: %0d of %0d reads cut", reads_cut, NumLanes));
    check((tile_valid == '0) && !blk_done_valid && !pages_freed_valid,
          "reset in reads: outputs idle after reset");
    next_id = 0;
    for (int l = 0; l < NumLanes; l += 2) begin
      j = new_job(3, 3, 1'b0, 1);
      run_job(j, l, 1, "after reset in reads");
    end
    settle(20);
    check(credits == NumPages, "after reset in reads: every credit returned");
  endtask

  task automatic test_reset_mid_block();
    job_c j;
    job_c k;
    int   done_before;
    int   mismatch_before;
    j = new_job(3, 3, 1'b0, 0);
    fork
      announce(j);
      send_block(j, j.tag, j.n, j.n - 1);
      begin
        settle(40);
        do_reset();
        done_before     = done_count;
        mismatch_before = mismatches;
      end
    join
    next_id = 0;
    // The source went on with the old block; the next one must be clean
    k       = new_job(2, 2, 1'b0, 1);
    run_job(k, 0, 0, "after reset in mid-block");
    check(done_count == done_before + 1, "reset in mid-block: old tail not taken as a block");
    check(mismatches == mismatch_before, "reset in mid-block: tail discarded without event");
  endtask

  task automatic test_page_reuse();
    // Three times the buffer, with reads on every lane at once
    for (int round = 0; round < 8; round++) begin
      job_c jobs[NumLanes];
      for (int l = 0; l < NumLanes; l++) begin
        jobs[l] = new_job(3, 3 - (l % 2), l == 5, 1 + (l % 2 == 0 && round[0]));
        fork
          announce(jobs[l]);
          send_block(jobs[l], jobs[l].tag, jobs[l].n, jobs[l].n - 1);
        join
        check_done(jobs[l], "page reuse");
      end
      for (int l = 0; l < NumLanes; l++) begin
        automatic int lane = l;
        fork
          read_job(jobs[lane], lane, round % 2, "page reuse");
        join_none
      end
      wait fork;
    end
    settle(20);
    check(credits == NumPages, "page reuse: every credit returned");
  endtask

  int stall_count = 0;
  bit counting = 1'b0;

  always @(negedge clk) begin
    if (counting && coef_tvalid && !coef_tready) stall_count++;
  end

  task automatic test_throughput();
    job_c jobs[4];
    gap_pct = 0;
    for (int k = 0; k < 4; k++) begin
      jobs[k] = new_job(3, 3 - k % 2, 1'b0, 1);
      announce(jobs[k]);
    end
    stall_count = 0;
    counting    = 1'b1;
    for (int k = 0; k < 4; k++) send_block(jobs[k], jobs[k].tag, jobs[k].n, jobs[k].n - 1);
    counting = 1'b0;
    check(stall_count == 0, $sformatf("one beat per cycle (%0d stalls)", stall_count));
    for (int k = 0; k < 4; k++) begin
      check_done(jobs[k], "throughput");
      read_job(jobs[k], k, 0, "throughput");
    end
    gap_pct = 20;
  endtask

  // A dense block read from its report: the top tile comes from the
  // buffer's copy, the next tiles from the SRAM once the block is written.
  // A second block ending first takes the copy, so the first reads the SRAM.
  localparam int ReportLatency = 4;
  localparam int CopyLatency = 6;

  task automatic test_report_to_tile();
    job_c   dense    [3];
    longint beat_end;
    gap_pct   = 0;
    ready_pct = 100;
    dense[0]  = new_job(3, 3, 1'b0, 0);
    dense[1]  = new_job(0, 0, 1'b0, 0);
    dense[2]  = new_job(1, 0, 1'b0, 0);
    for (int k = 0; k < 2; k++) begin
      fork
        announce(dense[k]);
        send_block(dense[k], dense[k].tag, dense[k].n, dense[k].n - 1);
      join
      beat_end = last_beat_cycle;
      check_done(dense[k], "report to tile");
      check(dense[k].last_cg == dense[k].n - 1, "report to tile: block is dense");
      check(report_cycle - beat_end == ReportLatency, $sformatf(
            "report %0d cycles after the last beat, expected %0d",
            report_cycle - beat_end,
            ReportLatency
            ));
      read_job(dense[k], 2, k, "report to tile");
      check(read_first_cycle - beat_end <= CopyLatency, $sformatf(
            "first tile %0d cycles after the last beat, at most %0d expected",
            read_first_cycle - beat_end,
            CopyLatency
            ));
      settle(10);
    end
    fork
      begin
        announce(dense[2]);
        announce(dense[0]);
      end
      begin
        send_block(dense[2], dense[2].tag, dense[2].n, dense[2].n - 1);
        send_block(dense[0], dense[0].tag, dense[0].n, dense[0].n - 1);
      end
    join
    check_done(dense[2], "report to tile, copy taken");
    check_done(dense[0], "report to tile, copy taken");
    read_job(dense[2], 3, 0, "report to tile, copy taken");
    read_job(dense[0], 3, 1, "report to tile, copy taken");
    settle(10);
    gap_pct   = 20;
    ready_pct = 70;
  endtask

  // A transform-skip block read from its report: the first tile comes from
  // the buffer's copy of the DC tile. A block that ends whole in between
  // takes the copy, and one that ends with a length error or dropped by a
  // cancel leaves it.
  int first_copies = 0;

  for (genvar l = 0; l < NumLanes; l++) begin : g_first_copy
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      always @(negedge clk) begin
        if (rst_n && u_dut.g_reader[l].u_reader.g_slot[s].u_walker.start_first_tile) begin
          first_copies++;
        end
      end
    end
  end

  task automatic test_first_tile_copy();
    job_c   forward;
    job_c   other;
    job_c   single;
    longint beat_end;
    int     copies_before;
    bit     seen;
    gap_pct   = 0;
    ready_pct = 100;

    // Copy used, dense and sparse
    for (int mode = 0; mode < 2; mode++) begin
      forward = new_job(3, 3, 1'b1, (mode == 0) ? 0 : 3);
      fork
        announce(forward);
        send_block(forward, forward.tag, forward.n, forward.n - 1);
      join
      beat_end = last_beat_cycle;
      check_done(forward, "first tile copy");
      copies_before = first_copies;
      read_job(forward, 1, mode, "first tile copy");
      check(first_copies == copies_before + 1, $sformatf(
            "first tile copy mode %0d: taken from the copy", mode));
      check(read_first_cycle - beat_end <= CopyLatency, $sformatf(
            "first tile copy mode %0d: first tile %0d cycles after the last beat, at most %0d",
            mode,
            read_first_cycle - beat_end,
            CopyLatency
            ));
      settle(10);
    end

    // Copy displaced by a one-tile transform-skip block, which then uses it
    forward = new_job(3, 3, 1'b1, 0);
    single  = new_job(0, 0, 1'b1, 0);
    send_two(forward, single, single.n);
    check_done(forward, "first tile copy displaced");
    check_done(single, "first tile copy displaced");
    copies_before = first_copies;
    read_job(forward, 5, 0, "first tile copy displaced");
    check(first_copies == copies_before, "first tile copy displaced: read from the SRAM");
    read_job(single, 5, 1, "first tile copy of a one-tile block");
    check(first_copies == copies_before + 1, "first tile copy of a one-tile block: taken");
    settle(10);

    // Copy displaced by a transform-coded block
    forward = new_job(2, 3, 1'b1, 1);
    other   = new_job(1, 1, 1'b0, 0);
    send_two(forward, other, other.n);
    check_done(forward, "first tile copy displaced by a transform-coded block");
    check_done(other, "first tile copy displaced by a transform-coded block");
    copies_before = first_copies;
    read_job(forward, 0, 1, "first tile copy displaced by a transform-coded block");
    read_job(other, 0, 0, "transform-coded block after a forward block");
    check(first_copies == copies_before,
          "first tile copy displaced by a transform-coded block: read from the SRAM");
    settle(10);

    // Copy kept over a short block
    forward = new_job(3, 2, 1'b1, 0);
    other   = new_job(2, 2, 1'b0, 0);
    send_two(forward, other, 5);
    check_done(forward, "first tile copy over a short block");
    wait_done(other, seen);
    check(seen && done_err[other.id], "first tile copy over a short block: length error");
    copies_before = first_copies;
    read_job(forward, 2, 0, "first tile copy over a short block");
    check(first_copies == copies_before + 1, "first tile copy over a short block: taken");
    settle(10);

    // Copy kept over a block dropped by its cancel
    forward = new_job(2, 2, 1'b1, 0);
    other   = new_job(3, 3, 1'b1, 0);
    fork
      send_two(forward, other, other.n);
      begin
        wait_done(forward, seen);
        settle(20);
        cancel(other.id);
      end
    join
    check_done(forward, "first tile copy over a cancelled block");
    wait_done(other, seen);
    check(seen && !done_err[other.id] && (done_info[other.id] == '0),
          "first tile copy over a cancelled block: dropped");
    copies_before = first_copies;
    read_job(forward, 4, 1, "first tile copy over a cancelled block");
    check(first_copies == copies_before + 1, "first tile copy over a cancelled block: taken");
    settle(20);
    gap_pct   = 20;
    ready_pct = 70;
  endtask

  // ---------------------------------------------------------------------------
  // Joint blocks
  // ---------------------------------------------------------------------------
  function automatic job_c new_joint(input int lw, input int lh, input bit ts, input int mode,
                                     input bit sign, input int pattern);
    job_c j;
    j = new_job(lw, lh, ts, 0);
    j.make_joint(mode, sign, pattern);
    return j;
  endfunction

  // The writer's division function, which takes x = 2 (m + e), called for
  // every even magnitude x up to 196,610 in each form it is given
  task automatic test_div_five();
    int wrong;
    int first_wrong;
    int count;
    wrong       = 0;
    first_wrong = -1;
    count       = 0;
    for (int e = 0; e <= 2; e++) begin
      for (int m = 0; 2 * (m + e) <= 196610; m++) begin
        if (u_dut.u_writer.div_five(17'(m), 2'(e)) != 16'((2 * (m + e)) / 5)) begin
          if (wrong == 0) first_wrong = 2 * (m + e);
          wrong++;
        end
        count++;
      end
    end
    check(wrong == 0, $sformatf(
          "division by 5 of %0d even magnitudes up to 196610: %0d wrong, first at %0d",
          count,
          wrong,
          first_wrong
          ));
  endtask

  // The writer's remainder function over every joint magnitude
  task automatic test_mod_five();
    int wrong;
    int first_wrong;
    wrong       = 0;
    first_wrong = -1;
    for (int x = 0; x <= 196610; x++) begin
      if (u_dut.u_writer.mod_five(18'(x)) != 3'(x % 5)) begin
        if (wrong == 0) first_wrong = x;
        wrong++;
      end
    end
    check(wrong == 0, $sformatf(
          "remainder modulo 5 over 0..196610: %0d wrong, first at %0d", wrong, first_wrong));
  endtask

  // The writer's squarer over every 17-bit value
  task automatic test_square();
    int wrong;
    int first_wrong;
    wrong       = 0;
    first_wrong = -1;
    for (longint x = 0; x < 131072; x++) begin
      if (u_dut.u_writer.square(17'(x)) != 34'(x * x)) begin
        if (wrong == 0) first_wrong = int'(x);
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("square over 0..131071: %0d wrong, first at %0d", wrong, first_wrong
          ));
  endtask

  // The reference against values worked by hand
  typedef struct {
    int     mode;
    bit     sign;
    int     a;
    int     b;
    int     stored;
    bit     sat;
    longint usq;
    int     rho;
    longint term;
  } joint_case_t;

  task automatic test_joint_reference();
    joint_case_t cases[$];
    cases = '{
        '{2, 1'b0, 1, 0, 1, 1'b0, 1, -1, -3},
        '{2, 1'b1, 1, 0, 1, 1'b0, 1, -1, -3},
        '{2, 1'b0, -1, 0, -1, 1'b0, 1, 1, -3},
        '{2, 1'b0, 2, 0, 1, 1'b0, 4, 0, 0},
        '{2, 1'b1, 2, 5, -2, 1'b0, 49, 1, -7},
        '{2, 1'b1, 32767, -32768, 32767, 1'b0, 1, 1, 131069},
        '{2, 1'b0, -32768, -32767, -32768, 1'b0, 1, 1, -131071},
        '{2, 1'b0, -32768, -32768, -32768, 1'b0, 0, 0, 0},
        '{1, 1'b0, 1, 0, 1, 1'b0, 1, -1, -9},
        '{1, 1'b0, 0, 1, 0, 1'b0, 4, 2, 4},
        '{1, 1'b0, 0, -1, 0, 1'b0, 4, -2, 4},
        '{1, 1'b0, 2, 0, 2, 1'b0, 4, -2, -36},
        '{1, 1'b0, 3, 0, 2, 1'b0, 9, 2, 44},
        '{1, 1'b1, -3, 0, -2, 1'b0, 9, -2, 44},
        '{1, 1'b1, 1, 1, 0, 1'b0, 9, 2, 4},
        '{1, 1'b0, 32767, 16382, 32766, 1'b0, 9, 2, 655324},
        '{1, 1'b0, 30000, 30000, 32767, 1'b1, 900000000, 0, 0},
        '{1, 1'b0, 32767, 32767, 32767, 1'b1, 1073676289, 0, 0},
        '{3, 1'b0, 0, 2, 2, 1'b0, 4, -2, -36},
        '{3, 1'b1, 1, 1, 0, 1'b0, 9, 2, 4},
        '{3, 1'b1, 1, 2, 1, 1'b0, 16, 1, 11},
        '{3, 1'b0, -32768, -32768, -32768, 1'b1, 1073741824, 0, 0},
        '{3, 1'b1, 7, -3, -5, 1'b0, 121, -1, 51}
    };
    foreach (cases[k]) begin
      int     c;
      int     stored;
      longint usq;
      int     rho;
      bit     sat;
      longint term;
      joint_ref(cases[k].mode, cases[k].sign, cases[k].a, cases[k].b, c, stored, usq, rho, sat,
                term);
      check(
          (stored == cases[k].stored) && (sat == cases[k].sat) && (usq == cases[k].usq) &&
                (rho == cases[k].rho) && (term == cases[k].term),
          $sformatf(
          "joint reference mode %0d sign %0d a %0d b %0d: c' %0d sat %0d u^2 %0d rho %0d term %0d",
          cases[k].mode,
          cases[k].sign,
          cases[k].a,
          cases[k].b,
          stored,
          sat,
          usq,
          rho,
          term
          ));
    end
  endtask

  // Every mode and sign on random, sparse and rounding data, read back
  task automatic test_joint_modes();
    int sizes [6][2] = '{'{0, 0}, '{1, 1}, '{3, 3}, '{2, 1}, '{1, 3}, '{2, 2}};
    int count;
    count = 0;
    for (int mode = 1; mode <= 3; mode++) begin
      for (int sign = 0; sign < 2; sign++) begin
        for (int pattern = 0; pattern < 3; pattern++) begin
          job_c j;
          int   size;
          size = (count + pattern) % 6;
          j = new_joint(sizes[size][0], sizes[size][1], (count % 5) == 4, mode, 1'(sign), pattern);
          if (pattern == 2) begin
            check(j.rounding_hits == 16 * j.n, $sformatf(
                  "mode %0d sign %0d: %0d of %0d positions are rounding cases",
                  mode,
                  sign,
                  j.rounding_hits,
                  16 * j.n
                  ));
          end
          run_job(j, count % NumLanes, count % 2, $sformatf(
                  "joint mode %0d sign %0d pattern %0d", mode, sign, pattern));
          count++;
        end
      end
    end
  endtask

  // Saturation: full-scale Cb and Cr in modes 1 and 3, the one saturating
  // mode 2 sum, and the largest orthogonal totals
  task automatic test_joint_extremes();
    for (int mode = 1; mode <= 3; mode += 2) begin
      for (int sign = 0; sign < 2; sign++) begin
        job_c j;
        j = new_joint(1, 1, 1'b0, mode, 1'(sign), 3);
        check(j.sat, "full scale: reference sets the flag");
        run_job(j, mode, sign, $sformatf("full scale mode %0d sign %0d", mode, sign));
      end
    end

    // One position of a sparse mode 2 block is clipped (t = 65535 with
    // CSign -1), keeps rho 1 and sets no flag
    for (int sign = 0; sign < 2; sign++) begin
      job_c j;
      j          = new_joint(1, 0, 1'b0, 2, 1'(sign), 1);
      j.cb[1][7] = 16'sd32767;
      j.cr[1][7] = sign ? -16'sd32768 : 16'sd32767;
      j.derive();
      check(!j.sat, $sformatf("mode 2 sign %0d: reference flag %0d", sign, j.sat));
      check((j.coef[1][7] == 16'sd32767) && (j.rho[1][7] == (sign ? 1 : 0)), $sformatf(
            "mode 2 sign %0d: reference c' %0d rho %0d", sign, j.coef[1][7], j.rho[1][7]));
      run_job(j, 4, sign, $sformatf("mode 2 sum at full scale, sign %0d", sign));
    end

    // A 32x32 block at the largest orthogonal numerator in every position
    for (int mode = 1; mode <= 3; mode++) begin
      for (int sign = 0; sign < 2; sign++) begin
        job_c   j;
        longint largest;
        j = new_joint(3, 3, 1'b0, mode, 1'(sign), 4);
        if (mode == 2) largest = sign ? 65536 : 65535;
        else largest = sign ? 98304 : 98303;
        check(j.orth == 1024 * largest * largest, $sformatf(
              "orth at its largest, mode %0d sign %0d: reference %0d", mode, sign, j.orth));
        run_job(j, 5, sign, $sformatf("orth at its largest, mode %0d sign %0d", mode, sign));
      end
    end
  endtask

  // One-CG blocks of one Cb and Cr value, with P, orth and the flag worked
  // by hand from the specification
  typedef struct {
    int     mode;
    bit     sign;
    int     a;
    int     b;
    longint psum;
    longint orth;
    int     rho;
  } joint_block_case_t;

  task automatic test_joint_worked_blocks();
    joint_block_case_t cases[$];
    cases = '{
        '{2, 1'b0, 1, 0, -48, 16, -1},
        '{2, 1'b1, 1, 0, -48, 16, -1},
        '{1, 1'b0, 1, 0, -144, 16, -1},
        '{3, 1'b1, 1, 2, 176, 256, 1},
        '{1, 1'b0, 0, -1, 64, 64, -2},
        '{2, 1'b1, 32767, -32768, 2097104, 16, 1}
    };
    foreach (cases[k]) begin
      job_c  j;
      string name;
      name = $sformatf(
          "worked block mode %0d sign %0d a %0d b %0d",
          cases[k].mode,
          cases[k].sign,
          cases[k].a,
          cases[k].b
      );
      j = new_job(0, 0, 1'(k % 2), 0);
      j.fill_joint(cases[k].mode, cases[k].sign, cases[k].a, cases[k].b);
      check(
          (j.psum == cases[k].psum) && (j.orth == cases[k].orth) && !j.sat &&
                (j.rho[0][5] == cases[k].rho),
          $sformatf(
          "%s: reference P %0d orth %0d sat %0d rho %0d", name, j.psum, j.orth, j.sat, j.rho[0][5]
          ));
      run_job(j, k % NumLanes, k % 2, name);
      check(done_joint[j.id].psum == PSumW'(cases[k].psum), $sformatf(
            "%s: P %0d, worked %0d", name, done_joint[j.id].psum, cases[k].psum));
    end
  endtask

  // The largest terms of P in every position of a 32x32 block
  task automatic test_joint_psum_extremes();
    for (int mode = 1; mode <= 3; mode++) begin
      for (int sign = 0; sign < 2; sign++) begin
        for (int pattern = 5; pattern <= 6; pattern++) begin
          job_c   j;
          longint term;
          j = new_joint(3, 3, 1'b0, mode, 1'(sign), pattern);
          if (mode == 2) begin
            term = (pattern == 6) ? -131067 : (sign ? 131069 : -131071);
          end else begin
            term = (pattern == 5) ? 655324 : -655316;
          end
          check(!j.sat && (j.psum == 1024 * term), $sformatf(
                "P extreme mode %0d sign %0d pattern %0d: reference P %0d sat %0d",
                mode,
                sign,
                pattern,
                j.psum,
                j.sat
                ));
          run_job(j, (mode + pattern) % NumLanes, sign, $sformatf(
                  "P extreme mode %0d sign %0d pattern %0d", mode, sign, pattern));
        end
      end
    end
  endtask

  // Joint blocks streamed back to back at one beat per cycle into pages that
  // the reads of the previous round free meanwhile, with ordinary blocks
  // between them, so that joint tiles land on rows of earlier joint tiles
  // and ordinary tiles on rows that held remainders
  bit job_joint            [ NumJobs];
  bit page_joint           [NumPages];
  int joint_over_joint = 0;
  int plain_over_joint = 0;

  always @(negedge clk) begin
    if (rst_n && u_dut.take) begin
      if (page_joint[u_dut.spare_page]) begin
        if (job_joint[u_dut.take_job]) joint_over_joint++;
        else plain_over_joint++;
      end
      page_joint[u_dut.spare_page] = job_joint[u_dut.take_job];
    end
  end

  task automatic test_joint_page_reuse();
    job_c previous[$];
    job_c current [$];
    gap_pct          = 0;
    joint_over_joint = 0;
    plain_over_joint = 0;
    for (int round = 0; round < 10; round++) begin
      current = {};
      for (int k = 0; k < 6; k++) begin
        job_c j;
        int   lw;
        int   lh;
        lw = (round + k) % 4;
        lh = (round + 2 * k) % 4;
        if (k % 3 == 2) begin
          j = new_job(lw, lh, 1'(round % 2), 0);
        end else begin
          j = new_joint(lw, lh, 1'((round + k) % 5 == 0), 1 + (round + k) % 3, 1'(k % 2),
                        (round + k) % 3);
        end
        job_joint[j.id] = (j.joint != 0);
        current.push_back(j);
      end
      // The checks above can end past a falling edge, where a request
      // raised now could be taken before the reader's ready is sampled
      settle(1);
      fork
        begin
          foreach (previous[k]) begin
            automatic int   lane = k;
            automatic job_c j = previous[k];
            fork
              read_job(j, lane, round % 2, "joint page reuse");
            join_none
          end
          wait fork;
        end
        begin
          fork
            foreach (current[k]) announce(current[k]);
            foreach (current[k])
            send_block(current[k], current[k].tag, current[k].beats, current[k].beats - 1);
          join
        end
      join
      foreach (current[k]) check_done(current[k], $sformatf("joint page reuse round %0d", round));
      previous = current;
    end
    foreach (previous[k]) read_job(previous[k], k, 0, "joint page reuse");
    gap_pct = 20;
    settle(20);
    check(credits == NumPages, "joint page reuse: every credit returned");
    $display(
        "NOTE: joint page reuse: %0d pages taken by a joint block over a joint one, %0d by an ordinary block",
        joint_over_joint, plain_over_joint);
    check(joint_over_joint > 0 && plain_over_joint > 0, $sformatf(
          "joint page reuse: %0d pages taken by a joint block and %0d by an ordinary block after a joint one",
          joint_over_joint,
          plain_over_joint
          ));
  endtask

  // Checks a block that ended with a length error
  task automatic check_len_error(input job_c j, input int errors_before, input string name);
    bit seen;
    wait_done(j, seen);
    settle(10);
    check(seen && done_err[j.id] && (done_info[j.id] == '0) && (done_joint[j.id] == '0), {
          name, ": length error, empty report"});
    check(len_errors == errors_before + 1, {name, ": one pulse"});
  endtask

  // Framing faults of joint blocks, each followed by a good joint block
  task automatic test_joint_framing();
    job_c bad;
    job_c good;
    int   errors_before;
    int   credit_before;

    // TLAST on a Cb beat
    credit_before = credits;
    errors_before = len_errors;
    bad           = new_joint(1, 1, 1'b0, 1, 1'b0, 0);
    fork
      announce(bad);
      send_block(bad, bad.tag, 5, 4);
    join
    check_len_error(bad, errors_before, "TLAST on a Cb beat");
    check(credits == credit_before, "TLAST on a Cb beat: credits returned");
    good = new_joint(1, 1, 1'b0, 1, 1'b0, 3);
    run_job(good, 0, 0, "after TLAST on a Cb beat");

    // TLAST on the first Cr beat, which stores the first tile in its page
    errors_before = len_errors;
    bad           = new_joint(2, 2, 1'b0, 2, 1'b0, 0);
    fork
      announce(bad);
      send_block(bad, bad.tag, 2, 1);
    join
    check_len_error(bad, errors_before, "TLAST on the first Cr beat");
    check(credits == credit_before, "TLAST on the first Cr beat: credits returned");
    good = new_joint(2, 2, 1'b0, 2, 1'b0, 0);
    run_job(good, 2, 1, "after TLAST on the first Cr beat");

    // TLAST on a Cr beat before the last
    errors_before = len_errors;
    bad           = new_joint(2, 2, 1'b0, 3, 1'b1, 0);
    fork
      announce(bad);
      send_block(bad, bad.tag, 6, 5);
    join
    check_len_error(bad, errors_before, "TLAST on an early Cr beat");
    good = new_joint(2, 2, 1'b0, 3, 1'b1, 0);
    run_job(good, 1, 1, "after TLAST on an early Cr beat");

    // No TLAST on the last Cr beat
    errors_before = len_errors;
    bad           = new_joint(0, 1, 1'b0, 2, 1'b1, 0);
    fork
      announce(bad);
      send_block(bad, bad.tag, bad.beats + 2, bad.beats + 1);
    join
    check_len_error(bad, errors_before, "joint block past its last Cr beat");
    good = new_joint(0, 1, 1'b0, 2, 1'b1, 0);
    run_job(good, 2, 0, "after a long joint block");

    // A TUSER beat after a Cb beat closes the block
    errors_before = len_errors;
    bad           = new_joint(2, 1, 1'b0, 1, 1'b1, 0);
    good          = new_joint(2, 1, 1'b0, 1, 1'b1, 0);
    fork
      begin
        announce(bad);
        announce(good);
      end
      begin
        send_block(bad, bad.tag, 3, -1);
        send_block(good, good.tag, good.beats, good.beats - 1);
      end
    join
    check_len_error(bad, errors_before, "TUSER after a Cb beat");
    check_done(good, "after TUSER after a Cb beat");
    read_job(good, 3, 1, "after TUSER after a Cb beat");

    // A wrong TID on the first beat
    begin
      int mismatch_before;
      mismatch_before = mismatches;
      good            = new_joint(2, 2, 1'b0, 3, 1'b0, 0);
      fork
        announce(good);
        begin
          send_block(good, (good.tag + 33) % 256, good.beats, good.beats - 1);
          send_block(good, good.tag, good.beats, good.beats - 1);
        end
      join
      settle(10);
      check(mismatches == mismatch_before + 1, "joint wrong TID: one pulse");
      check_done(good, "joint after a wrong TID");
      read_job(good, 4, 0, "joint after a wrong TID");
    end
    settle(20);
    check(credits == NumPages, "joint framing: every credit returned");
  endtask

  task automatic test_joint_reset_mid_block();
    job_c j;
    job_c k;
    int   done_before;
    j = new_joint(3, 3, 1'b0, 1, 1'b1, 0);
    fork
      announce(j);
      send_block(j, j.tag, j.beats, j.beats - 1);
      begin
        settle(41);
        do_reset();
        done_before = done_count;
      end
    join
    next_id = 0;
    k       = new_joint(2, 2, 1'b0, 1, 1'b1, 3);
    run_job(k, 1, 0, "joint after reset in mid-block");
    check(done_count == done_before + 1, "joint reset in mid-block: old tail not taken as a block");
  endtask

  // Dropped joint jobs: by the queue, and by a cancel in mid-block
  task automatic test_joint_drop();
    job_c j;
    bit   seen;
    int   credit_before;
    credit_before = credits;
    j             = new_joint(3, 2, 1'b0, 2, 1'b0, 0);
    j.drop        = 1'b1;
    fork
      announce(j);
      send_block(j, j.tag, 7, 6);
    join
    wait_done(j, seen);
    settle(5);
    check(seen && !done_err[j.id] && (done_info[j.id] == '0) && (done_joint[j.id] == '0),
          "joint drop job consumed, empty report");
    check(credits == credit_before, "joint drop job: no credits");

    j = new_joint(3, 3, 1'b0, 3, 1'b0, 0);
    fork
      announce(j);
      send_block(j, j.tag, j.beats, j.beats - 1);
      begin
        settle(50);
        cancel(j.id);
      end
    join
    wait_done(j, seen);
    settle(5);
    check(seen && !done_err[j.id] && (done_info[j.id] == '0) && (done_joint[j.id] == '0),
          "joint cancel in block: dropped");
    check(credits == credit_before, "joint cancel in block: credits returned");

    j = new_joint(2, 2, 1'b0, 1, 1'b1, 3);
    run_job(j, 3, 1, "after dropped joint jobs");
  endtask

  // Joint and ordinary blocks back to back at one beat per cycle
  task automatic test_joint_back_to_back();
    job_c jobs[6];
    gap_pct = 0;
    jobs[0] = new_joint(3, 3, 1'b0, 1, 1'b0, 0);
    jobs[1] = new_job(0, 0, 1'b0, 0);
    jobs[2] = new_joint(0, 0, 1'b0, 2, 1'b1, 0);
    jobs[3] = new_joint(2, 3, 1'b1, 3, 1'b1, 2);
    jobs[4] = new_job(2, 2, 1'b0, 1);
    jobs[5] = new_joint(1, 2, 1'b0, 2, 1'b0, 3);
    for (int k = 0; k < 6; k++) announce(jobs[k]);
    stall_count = 0;
    counting    = 1'b1;
    for (int k = 0; k < 6; k++) send_block(jobs[k], jobs[k].tag, jobs[k].beats, jobs[k].beats - 1);
    counting = 1'b0;
    check(stall_count == 0, $sformatf(
          "joint and ordinary back to back: one beat per cycle (%0d stalls)", stall_count));
    for (int k = 0; k < 6; k++) begin
      check_done(jobs[k], $sformatf("back to back %0d", k));
      read_job(jobs[k], k, k % 2, $sformatf("back to back %0d", k));
    end
    gap_pct = 20;
  endtask

  // A dense joint block read from its report, reverse from the top copy and
  // forward from the first copy
  int top_copies = 0;

  for (genvar l = 0; l < NumLanes; l++) begin : g_top_copy
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      always @(negedge clk) begin
        if (rst_n && u_dut.g_reader[l].u_reader.g_slot[s].u_walker.start_top_tile) begin
          top_copies++;
        end
      end
    end
  end

  task automatic test_joint_report_to_tile();
    gap_pct   = 0;
    ready_pct = 100;
    for (int k = 0; k < 4; k++) begin
      job_c   j;
      longint beat_end;
      int     copies_before;
      int     first_before;
      j = new_joint((k < 2) ? 3 : 1, (k < 2) ? 3 : 0, k[0], 1 + k % 3, k[1], 0);
      fork
        announce(j);
        send_block(j, j.tag, j.beats, j.beats - 1);
      join
      beat_end = last_beat_cycle;
      check_done(j, "joint report to tile");
      check(j.last_cg == j.n - 1, "joint report to tile: block is dense");
      check(report_cycle - beat_end == ReportLatency, $sformatf(
            "joint report %0d cycles after the last Cr beat, expected %0d",
            report_cycle - beat_end,
            ReportLatency
            ));
      copies_before = top_copies;
      first_before  = first_copies;
      read_job(j, 2 + k % 3, k % 2, "joint report to tile");
      check(read_first_cycle - beat_end <= CopyLatency, $sformatf(
            "joint first tile %0d cycles after the last Cr beat, at most %0d expected",
            read_first_cycle - beat_end,
            CopyLatency
            ));
      if (j.ts) begin
        check(first_copies == first_before + 1, "joint forward read: first tile from the copy");
      end else begin
        check(top_copies == copies_before + 1, "joint reverse read: top tile from the copy");
      end
      $display(
          "NOTE: joint %0dx%0d mode %0d: report %0d, first tile %0d cycles after the last beat",
          4 << j.lw, 4 << j.lh, j.joint, report_cycle - beat_end, read_first_cycle - beat_end);
      settle(10);
    end

    // An ordinary one-tile block right behind takes the copies
    begin
      job_c j;
      job_c single;
      int   copies_before;
      j      = new_joint(2, 2, 1'b0, 3, 1'b0, 0);
      single = new_job(0, 0, 1'b0, 0);
      send_two(j, single, single.n);
      check_done(j, "joint copy displaced");
      check_done(single, "joint copy displaced");
      copies_before = top_copies;
      read_job(j, 0, 0, "joint copy displaced");
      check(top_copies == copies_before, "joint copy displaced: top read from the SRAM");
      read_job(single, 0, 1, "one-tile block behind a joint block");
      check(top_copies == copies_before + 1, "one-tile block behind a joint block: copy taken");
    end
    settle(10);
    gap_pct   = 20;
    ready_pct = 70;
  endtask

  task automatic test_both_slots();
    job_c a;
    job_c b;
    a = new_job(3, 3, 1'b0, 0);
    b = new_job(2, 3, 1'b0, 0);
    fork
      begin
        announce(a);
        announce(b);
      end
      begin
        send_block(a, a.tag, a.n, a.n - 1);
        send_block(b, b.tag, b.n, b.n - 1);
      end
    join
    check_done(a, "both slots");
    check_done(b, "both slots");
    fork
      read_job(a, 1, 0, "both slots");
      read_job(b, 1, 1, "both slots");
    join
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    settle(4);
    rst_n = 1'b1;
    settle(2);

    test_scan_order();
    test_skipped_sumsq();
    test_transform_skip();
    test_tid_mismatch();
    test_length_error();
    test_drop_and_cancel();
    test_cancel_other_in_block();
    test_both_slots();
    test_page_reuse();
    test_throughput();
    test_cancel_at_reader_free();
    test_write_during_reads();
    test_report_to_tile();
    test_first_tile_copy();
    test_div_five();
    test_mod_five();
    test_square();
    test_joint_reference();
    test_joint_worked_blocks();
    test_joint_modes();
    test_joint_extremes();
    test_joint_psum_extremes();
    test_joint_framing();
    test_joint_drop();
    test_joint_back_to_back();
    test_joint_report_to_tile();
    test_joint_page_reuse();
    $display("NOTE: %0d tiles read with a nonzero remainder", rho_tiles);
    check(rho_tiles > 100, $sformatf("%0d tiles read with a nonzero remainder", rho_tiles));
    settle(20);
    check(credits == NumPages, "every credit returned before reset");
    test_reset_mid_block();
    test_joint_reset_mid_block();
    test_reset_in_reads();
    gap_pct = 0;
    test_page_reuse();

    settle(20);
    check(start_count > 0 && start_count == done_count + cut_count, $sformatf(
          "blocks matched %0d, reported %0d, cut by a reset %0d", start_count, done_count, cut_count
          ));
    $display("NOTE: %0d blocks matched, %0d reported, %0d cut by a reset", start_count, done_count,
             cut_count);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL: time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
