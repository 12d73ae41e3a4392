// =============================================================================
// dtq_output_tb.sv : unit testbench of the reorder and output unit
// =============================================================================

`timescale 1ns / 1ps

module dtq_output_tb;
  import dtq_pkg::*;

  `include "dtq_model_dpi.svh"

  localparam int HalfPeriod = 5;
  localparam int MaxTestJobs = 1024;
  localparam int MaxCoefs = 1024;
  localparam int ModelSet = 1;
  localparam int RateBeat = 167;
  localparam int RowBeats = 7;
  localparam int RowWords = RateRowW / 32;
  localparam int HeldRows = 16;
  localparam int ImageWords = 4 * (RateBeat + HeldRows * RowBeats);
  localparam int Timeout = 400000;
  localparam int TsPatterns = 9;
  localparam int SwapSet = 2;
  localparam int OrdinaryLatency = 7;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                              clk;
  logic                              rst_n;
  logic             [  NumLanes-1:0] res_valid;
  logic             [  NumLanes-1:0] res_ready;
  dtq_result_tile_t                  res                [     NumLanes];
  logic             [  NumLanes-1:0] done_valid;
  logic             [  NumLanes-1:0] done_ready;
  dtq_blk_done_t                     done               [     NumLanes];
  logic                              rate_wr_valid;
  dtq_rate_wr_t                      rate_wr;
  logic                              blk_joint_valid;
  logic             [    JobIdW-1:0] blk_joint_job;
  dtq_blk_joint_t                    blk_joint;
  logic                              disp_valid;
  logic             [    JobIdW-1:0] disp_job;
  dtq_job_hdr_t                      disp_hdr;
  logic             [RingCountW-1:0] ring_free          [     NumLanes];
  logic             [ RingAddrW-1:0] ring_base          [     NumLanes];
  logic                              ring_reserve_valid;
  logic             [     LaneW-1:0] ring_reserve_lane;
  logic             [RingCountW-1:0] ring_reserve_tiles;
  dtq_job_out_t                      job_info           [      NumJobs];
  logic             [    JobIdW-1:0] head;
  logic             [    JobIdW-1:0] tail;
  logic             [   NumJobs-1:0] commit;
  logic             [   NumJobs-1:0] stream_done        [NumOutStreams];
  logic                              retire_valid;
  logic             [    JobIdW-1:0] retire_job;
  logic                              abandon_valid;
  logic             [    JobIdW-1:0] abandon_job;
  logic             [   NumJobs-1:0] jobs_held;
  logic                              lvl_tvalid;
  logic                              lvl_tready;
  logic             [     AxisW-1:0] lvl_tdata;
  logic             [      TagW-1:0] lvl_tid;
  logic                              lvl_tlast;
  logic                              rec_tvalid;
  logic                              rec_tready;
  logic             [     AxisW-1:0] rec_tdata;
  logic             [      TagW-1:0] rec_tid;
  logic                              rec_tlast;
  logic                              met_tvalid;
  logic                              met_tready;
  logic             [     AxisW-1:0] met_tdata;
  logic             [      TagW-1:0] met_tid;
  logic                              met_tlast;

  dtq_output u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .res_valid_i         (res_valid),
      .res_ready_o         (res_ready),
      .res_i               (res),
      .done_valid_i        (done_valid),
      .done_ready_o        (done_ready),
      .done_i              (done),
      .disp_valid_i        (disp_valid),
      .disp_job_i          (disp_job),
      .disp_hdr_i          (disp_hdr),
      .blk_joint_valid_i   (blk_joint_valid),
      .blk_joint_job_i     (blk_joint_job),
      .blk_joint_i         (blk_joint),
      .rate_wr_valid_i     (rate_wr_valid),
      .rate_wr_i           (rate_wr),
      .ring_free_o         (ring_free),
      .ring_base_o         (ring_base),
      .ring_reserve_valid_i(ring_reserve_valid),
      .ring_reserve_lane_i (ring_reserve_lane),
      .ring_reserve_tiles_i(ring_reserve_tiles),
      .job_info_i          (job_info),
      .head_i              (head),
      .tail_i              (tail),
      .commit_o            (commit),
      .stream_done_o       (stream_done),
      .retire_valid_i      (retire_valid),
      .retire_job_i        (retire_job),
      .abandon_valid_i     (abandon_valid),
      .abandon_job_i       (abandon_job),
      .jobs_held_o         (jobs_held),
      .lvl_tvalid_o        (lvl_tvalid),
      .lvl_tready_i        (lvl_tready),
      .lvl_tdata_o         (lvl_tdata),
      .lvl_tid_o           (lvl_tid),
      .lvl_tlast_o         (lvl_tlast),
      .rec_tvalid_o        (rec_tvalid),
      .rec_tready_i        (rec_tready),
      .rec_tdata_o         (rec_tdata),
      .rec_tid_o           (rec_tid),
      .rec_tlast_o         (rec_tlast),
      .met_tvalid_o        (met_tvalid),
      .met_tready_i        (met_tready),
      .met_tdata_o         (met_tdata),
      .met_tid_o           (met_tid),
      .met_tlast_o         (met_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL %s at %0t", what, $time);
    end
  endfunction

  // ===========================================================================
  // Jobs
  // ===========================================================================
  typedef struct {
    int          tag;
    int          status;
    bit          cancelled;
    int          log2w;
    int          log2h;
    int          width;
    int          height;
    int          comp;
    int          method;
    bit          ts;
    bit          bank;
    int          model_set;
    bit          len_abandon;
    logic [47:0] lambda;
    logic [47:0] distortion;
    int          joint;
    bit          sat;
    longint      orth;
    longint      psum;
    longint      qsum;
    bit          from_block;
    longint      error4;
    logic [47:0] reported;
    int unsigned rate;
    logic [63:0] cost;
    int          nonzero;
    int          last_x;
    int          last_y;
    bit          any;
    int          ts_case;
  } job_rec_t;

  // Group flag of CG N-1 of a transform-skip job, from the levels
  localparam int TsNoFlag = 0;
  localparam int TsLastInferred = 1;
  localparam int TsLastCoded = 2;

  job_rec_t jobs[MaxTestJobs];
  shortint levels[MaxTestJobs][MaxCoefs];
  shortint recons[MaxTestJobs][MaxCoefs];
  byte states[MaxTestJobs][MaxCoefs];
  int bank_set[NumBanks] = '{ModelSet, ModelSet};
  int len_abandon_pct;

  const int ScanX[16] = '{0, 0, 1, 0, 1, 2, 0, 1, 2, 3, 1, 2, 3, 2, 3, 3};
  const int ScanY[16] = '{0, 1, 0, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 3, 2, 3};

  function automatic int random_magnitude();
    int pick = $urandom_range(99);
    if (pick < 60) return 1;
    if (pick < 80) return $urandom_range(3, 2);
    if (pick < 95) return $urandom_range(20, 4);
    if (pick < 99) return $urandom_range(500, 21);
    return $urandom_range(32767, 501);
  endfunction

  // Levels, last position and metric fields of one job
  task automatic make_job(input int seq, input int error_pct);
    int density;
    int count;

    jobs[seq].tag       = seq & 8'hff;
    jobs[seq].cancelled = 1'b0;
    jobs[seq].log2w     = $urandom_range(6, 2);
    jobs[seq].log2h     = $urandom_range(6, 2);
    jobs[seq].width     = (jobs[seq].log2w > 5) ? 32 : (1 << jobs[seq].log2w);
    jobs[seq].height    = (jobs[seq].log2h > 5) ? 32 : (1 << jobs[seq].log2h);
    jobs[seq].comp      = $urandom_range(2);
    if (jobs[seq].comp != 0) begin
      if (jobs[seq].log2w > 5) jobs[seq].log2w = 5;
      if (jobs[seq].log2h > 5) jobs[seq].log2h = 5;
    end
    jobs[seq].method = $urandom_range(3);
    jobs[seq].ts     = ($urandom_range(3) == 0);
    if (jobs[seq].ts) begin
      if (jobs[seq].log2w > 5) jobs[seq].log2w = 5;
      if (jobs[seq].log2h > 5) jobs[seq].log2h = 5;
    end
    jobs[seq].bank       = $urandom_range(1);
    jobs[seq].model_set  = bank_set[jobs[seq].bank];
    jobs[seq].lambda     = {$urandom, $urandom} >> $urandom_range(40, 16);
    jobs[seq].distortion = {$urandom, $urandom} >> $urandom_range(40, 16);
    random_joint(seq);
    jobs[seq].status      = ($urandom_range(99) < error_pct) ? $urandom_range(7, 2) : 0;
    // Dispatched ahead of its last input beat, then ended by a length error
    jobs[seq].len_abandon = (jobs[seq].status == 0) && ($urandom_range(99) < len_abandon_pct);
    if (jobs[seq].len_abandon) jobs[seq].status = StatusLenError;

    count   = jobs[seq].width * jobs[seq].height;
    density = $urandom_range(3);
    for (int i = 0; i < count; i++) begin
      int keep;
      unique case (density)
        0:       keep = 0;
        1:       keep = ($urandom_range(99) < 5);
        2:       keep = ($urandom_range(99) < 30);
        default: keep = ($urandom_range(99) < 80);
      endcase
      levels[seq][i] = keep ? shortint'(random_magnitude()) : 16'sd0;
      if (keep && $urandom_range(1)) levels[seq][i] = -levels[seq][i];
      recons[seq][i] = shortint'($urandom);
    end

    finish_job(seq);
  endtask

  // A quarter of the jobs joint, of a chroma component and size. Half of
  // them take their totals from Cb, Cr and reconstruction values at every
  // position, half from totals drawn at random.
  function automatic void random_joint(input int seq);
    clear_joint(seq);
    if ($urandom_range(3) != 0) return;
    joint_shape(seq, $urandom_range(3, 1));
    if ($urandom_range(1)) begin
      joint_block(seq, $urandom_range(1), $urandom_range(3));
    end else begin
      joint_totals(seq, $urandom_range(2), $urandom_range(39) - 19, $urandom_range(3));
    end
  endfunction

  function automatic void clear_joint(input int seq);
    jobs[seq].joint      = 0;
    jobs[seq].sat        = 1'b0;
    jobs[seq].orth       = 0;
    jobs[seq].psum       = 0;
    jobs[seq].qsum       = 0;
    jobs[seq].from_block = 1'b0;
    jobs[seq].error4     = 0;
  endfunction

  // Mode, component and a size of at most 32x32
  function automatic void joint_shape(input int seq, input int joint);
    jobs[seq].joint  = joint;
    jobs[seq].comp   = (joint == 3) ? 2 : 1;
    jobs[seq].log2w  = (jobs[seq].log2w > 5) ? 5 : jobs[seq].log2w;
    jobs[seq].log2h  = (jobs[seq].log2h > 5) ? 5 : jobs[seq].log2h;
    jobs[seq].width  = 1 << jobs[seq].log2w;
    jobs[seq].height = 1 << jobs[seq].log2h;
  endfunction

  // One position of a joint block: Cb a, Cr b, sign s of CSign, joint
  // reconstruction r. Adds the position's terms to E, P, Q and orth, and
  // four times the two components' squared error to error4.
  function automatic void joint_position(input int seq, input int csign, input longint a,
                                         input longint b, input longint r);
    longint s = csign ? -1 : 1;
    longint k = (jobs[seq].joint == 2) ? 2 : 5;
    longint t;
    longint u;
    longint c;
    longint stored;
    longint rho;
    unique case (jobs[seq].joint)
      1: begin
        t = 4 * a + 2 * s * b;
        u = a - 2 * s * b;
      end
      2: begin
        t = a + s * b;
        u = a - s * b;
      end
      default: begin
        t = 4 * b + 2 * s * a;
        u = b - 2 * s * a;
      end
    endcase
    c      = (t < 0) ? -((-t + k / 2) / k) : (t + k / 2) / k;
    stored = (c > 32767) ? 32767 : ((c < -32768) ? -32768 : c);
    if (k == 5 && stored != c) begin
      rho           = 0;
      jobs[seq].sat = 1'b1;
    end else begin
      rho = t - k * stored;
    end
    jobs[seq].distortion = jobs[seq].distortion + 48'((stored - r) * (stored - r));
    jobs[seq].psum       = jobs[seq].psum + 2 * k * rho * stored + rho * rho;
    jobs[seq].qsum       = jobs[seq].qsum + rho * r;
    jobs[seq].orth       = jobs[seq].orth + u * u;
    unique case (jobs[seq].joint)
      1:       jobs[seq].error4 += 4 * (a - r) * (a - r) + (2 * b - s * r) * (2 * b - s * r);
      2:       jobs[seq].error4 += 4 * ((a - r) * (a - r) + (b - s * r) * (b - s * r));
      default: jobs[seq].error4 += (2 * a - s * r) * (2 * a - s * r) + 4 * (b - r) * (b - r);
    endcase
  endfunction

  function automatic longint random_component(input int scale);
    unique case (scale)
      0:       return longint'($urandom_range(6)) - 3;
      1:       return longint'($urandom_range(400)) - 200;
      default: return longint'($urandom_range(65535)) - 32768;
    endcase
  endfunction

  // Totals of a block from its positions, with a reconstruction near the
  // stored coefficient, zero, or anywhere in range. Scale 3 puts large Cb
  // and Cr of the sign that makes t large at half the positions, so modes
  // 1 and 3 saturate.
  function automatic void joint_block(input int seq, input int csign, input int scale);
    longint s = csign ? -1 : 1;
    jobs[seq].distortion = '0;
    jobs[seq].from_block = 1'b1;
    for (int i = 0; i < jobs[seq].width * jobs[seq].height; i++) begin
      longint a = random_component((scale == 3) ? 2 : scale);
      longint b = random_component((scale == 3) ? 2 : scale);
      longint r;
      longint t;
      if (scale == 3 && $urandom_range(1)) begin
        a = longint'($urandom_range(32767, 28000));
        b = s * longint'($urandom_range(32767, 28000));
        if ($urandom_range(1)) begin
          a = -a;
          b = -b;
        end
      end
      unique case (jobs[seq].joint)
        1:       t = (4 * a + 2 * s * b) / 5;
        2:       t = (a + s * b) / 2;
        default: t = (4 * b + 2 * s * a) / 5;
      endcase
      unique case ($urandom_range(
          9
      ))
        0, 1, 2: r = 0;
        3:       r = longint'($urandom_range(65535)) - 32768;
        default: r = t + longint'($urandom_range(2)) - 1;
      endcase
      r = (r > 32767) ? 32767 : ((r < -32768) ? -32768 : r);
      joint_position(seq, csign, a, b, r);
    end
  endfunction

  // Totals drawn at random: E at its top (size 0), middling (1) or small
  // (2), signs of P and Q from bits 0 and 1 of signs, and P moved so that
  // the numerator lies offset from a multiple of 20 (of 2 in mode 2)
  function automatic void joint_totals(input int seq, input int size, input int offset,
                                       input int signs);
    longint e;
    longint orth;
    longint p;
    longint q;
    longint n;
    longint modulus = (jobs[seq].joint == 2) ? 2 : 20;
    longint step;
    unique case (size)
      0: begin
        e    = (longint'(1) << 42) - 1 - longint'($urandom_range(15));
        orth = longint'({$urandom, $urandom} >> $urandom_range(40, 21));
        p    = (longint'(1) << 31) - 1 - longint'($urandom_range(63));
        q    = (longint'(1) << 27) - 1 - longint'($urandom_range(63));
      end
      1: begin
        e    = longint'({$urandom, $urandom} >> $urandom_range(50, 24));
        orth = longint'({$urandom, $urandom} >> $urandom_range(50, 22));
        p    = longint'($urandom_range(1 << 24));
        q    = longint'($urandom_range(1 << 20));
      end
      default: begin
        e    = longint'($urandom_range(255));
        orth = longint'($urandom_range(255));
        p    = longint'($urandom_range(255));
        q    = longint'($urandom_range(31));
      end
    endcase
    if (signs[0]) p = -p;
    if (signs[1]) q = -q;
    n    = numerator(jobs[seq].joint, e, p, q, orth);
    step = ((offset - n) % modulus + modulus) % modulus;
    p    = (p > 0) ? p - (modulus - step) % modulus : p + step;
    n    = numerator(jobs[seq].joint, e, p, q, orth);
    // A negative numerator is lifted by orth in steps that keep its offset
    if (n < 0) begin
      orth = orth + ((-n + modulus - 1) / modulus) * ((jobs[seq].joint == 2) ? 2 : 5);
    end
    jobs[seq].distortion = 48'(e);
    jobs[seq].orth       = orth;
    jobs[seq].psum       = p;
    jobs[seq].qsum       = q;
    jobs[seq].sat        = (jobs[seq].joint != 2) && ($urandom_range(3) == 0);
  endfunction

  // The numerator of D (functional specification, section Distortion)
  function automatic longint numerator(input int joint, input longint e, input longint p,
                                       input longint q, input longint orth);
    if (joint == 2) return 4 * e + p - 4 * q + orth;
    return 25 * e + p - 10 * q + 4 * orth;
  endfunction

  // D = floor((4E + P - 4Q + orth) / 2) in mode 2, floor((25E + P - 10Q +
  // 4 orth) / 20) in modes 1 and 3, E for an ordinary job
  function automatic logic [47:0] joint_reference(input int seq);
    longint n;
    if (jobs[seq].joint == 0) return jobs[seq].distortion;
    n = numerator(
        jobs[seq].joint,
        longint'(jobs[seq].distortion),
        jobs[seq].psum,
        jobs[seq].qsum,
        jobs[seq].orth
    );
    check(n >= 0, $sformatf("job %0d: numerator %0d of the reference is not negative", seq, n));
    return 48'(n / ((jobs[seq].joint == 2) ? 2 : 20));
  endfunction

  // Last position, nonzero count and expected R and J of a job's levels
  task automatic finish_job(input int seq);
    int              count;
    int              cgs_w;
    int              cgs_h;
    int              status;
    shortint         region  [MaxCoefs];
    logic    [127:0] product;

    count             = jobs[seq].width * jobs[seq].height;
    cgs_w             = jobs[seq].width / 4;
    cgs_h             = jobs[seq].height / 4;

    // Last position in forward scan order
    jobs[seq].any     = 1'b0;
    jobs[seq].nonzero = 0;
    jobs[seq].last_x  = 0;
    jobs[seq].last_y  = 0;
    for (int d = 0; d <= cgs_w + cgs_h - 2; d++) begin
      for (int cy = cgs_h - 1; cy >= 0; cy--) begin
        int cx = d - cy;
        if (cx >= 0 && cx < cgs_w) begin
          for (int n = 0; n < 16; n++) begin
            int x = 4 * cx + ScanX[n];
            int y = 4 * cy + ScanY[n];
            if (levels[seq][y*jobs[seq].width+x] != 0) begin
              jobs[seq].any    = 1'b1;
              jobs[seq].last_x = x;
              jobs[seq].last_y = y;
              jobs[seq].nonzero++;
            end
          end
        end
      end
    end

    // Which rule decides the flag of CG N-1, for the coverage tally only
    jobs[seq].ts_case = TsNoFlag;
    if (jobs[seq].ts && jobs[seq].any) begin
      int last_cx = cgs_w - 1;
      int last_cy = cgs_h - 1;
      jobs[seq].ts_case = TsLastInferred;
      for (int y = 0; y < jobs[seq].height; y++) begin
        for (int x = 0; x < jobs[seq].width; x++) begin
          if (levels[seq][y*jobs[seq].width+x] != 0 && !(x / 4 == last_cx && y / 4 == last_cy)) begin
            jobs[seq].ts_case = TsLastCoded;
          end
        end
      end
    end

    // Expected rate from the reference model
    for (int i = 0; i < MaxCoefs; i++) region[i] = (i < count) ? levels[seq][i] : 16'sd0;
    status = dtq_model_rate(
        jobs[seq].model_set,
        jobs[seq].log2w,
        jobs[seq].log2h,
        jobs[seq].comp,
        30,
        1,
        int'(jobs[seq].ts),
        31,
        jobs[seq].method,
        region,
        jobs[seq].rate
    );
    if (status != 0) begin
      $display("FAIL model refused job %0d with status %0d", seq, status);
      failed++;
    end
    jobs[seq].reported = joint_reference(seq);
    // A block without sat reports the floor of the two components' error,
    // a block with sat no more than it
    if (jobs[seq].from_block) begin
      check(
          jobs[seq].sat ? (longint'(jobs[seq].reported) <= jobs[seq].error4 / 4) :
                (longint'(jobs[seq].reported) == jobs[seq].error4 / 4),
          $sformatf(
          "job %0d: reference D %0d against the two components' error %0d/4",
          seq,
          jobs[seq].reported,
          jobs[seq].error4
          ));
    end
    product        = 128'(jobs[seq].lambda) * 128'(jobs[seq].rate);
    jobs[seq].cost = 64'(({16'd0, jobs[seq].reported} << 8) + 64'(product >> 16));
    make_states(seq);
  endtask

  // DQ state of every position, from 0 at the last position down to DC
  task automatic make_states(input int seq);
    const int StateNext           [4][2] = '{'{0, 2}, '{2, 0}, '{1, 3}, '{3, 1}};
    int       cgs = tiles_of(seq);
    int       state = 0;
    bit       seen = 1'b0;
    for (int i = 0; i < MaxCoefs; i++) states[seq][i] = 0;
    if (jobs[seq].method != int'(MethodDq) || jobs[seq].ts) return;
    for (int k = cgs - 1; k >= 0; k--) begin
      int cx;
      int cy;
      cg_of_index(seq, k, cx, cy);
      for (int n = 15; n >= 0; n--) begin
        int index = (4 * cy + ScanY[n]) * jobs[seq].width + 4 * cx + ScanX[n];
        int magnitude = (levels[seq][index] < 0) ? -levels[seq][index] : levels[seq][index];
        if (magnitude != 0) seen = 1'b1;
        if (seen) begin
          states[seq][index] = byte'(state);
          state              = StateNext[state][magnitude&1];
        end
      end
    end
  endtask

  // CG of forward scan index k
  function automatic void cg_of_index(input int seq, input int k, output int cx, output int cy);
    int cgs_w = jobs[seq].width / 4;
    int cgs_h = jobs[seq].height / 4;
    int rank = 0;
    cx = 0;
    cy = 0;
    for (int d = 0; d <= cgs_w + cgs_h - 2; d++) begin
      for (int row = cgs_h - 1; row >= 0; row--) begin
        if (d - row >= 0 && d - row < cgs_w) begin
          if (rank == k) begin
            cx = d - row;
            cy = row;
          end
          rank++;
        end
      end
    end
  endfunction

  // Random levels in one CG, at least one of them nonzero
  task automatic fill_cg(input int seq, input int k, input int percent, input int max_mag);
    int cx;
    int cy;
    bit any;
    cg_of_index(seq, k, cx, cy);
    any = 1'b0;
    for (int i = 0; i < 16; i++) begin
      int index = (4 * cy + i / 4) * jobs[seq].width + 4 * cx + i % 4;
      if ($urandom_range(99) < percent) begin
        levels[seq][index] =
            shortint'((max_mag > 0) ? $urandom_range(max_mag, 1) : random_magnitude());
        if ($urandom_range(1)) levels[seq][index] = -levels[seq][index];
        any = 1'b1;
      end
    end
    if (!any) begin
      levels[seq][(4*cy+$urandom_range(3))*jobs[seq].width+4*cx+$urandom_range(3)] = -16'sd1;
    end
  endtask

  // Transform-skip job of one size with the levels of one pattern
  task automatic make_ts_job(input int seq, input int log2w, input int log2h, input int pattern);
    int num_cgs;
    jobs[seq].tag         = seq & 8'hff;
    jobs[seq].cancelled   = 1'b0;
    jobs[seq].log2w       = log2w;
    jobs[seq].log2h       = log2h;
    jobs[seq].width       = 1 << log2w;
    jobs[seq].height      = 1 << log2h;
    jobs[seq].comp        = seq % 3;
    jobs[seq].method      = (seq / 3) % 4;
    jobs[seq].ts          = 1'b1;
    jobs[seq].bank        = $urandom_range(1);
    jobs[seq].model_set   = bank_set[jobs[seq].bank];
    jobs[seq].len_abandon = 1'b0;
    jobs[seq].lambda      = {$urandom, $urandom} >> $urandom_range(40, 16);
    jobs[seq].distortion  = {$urandom, $urandom} >> $urandom_range(40, 16);
    clear_joint(seq);
    jobs[seq].status = 0;
    for (int i = 0; i < MaxCoefs; i++) begin
      levels[seq][i] = 16'sd0;
      recons[seq][i] = shortint'($urandom);
    end

    num_cgs = (jobs[seq].width / 4) * (jobs[seq].height / 4);
    unique case (pattern)
      // All zero
      0:       ;
      // CG N-1 alone, so its flag is inferred
      1:       fill_cg(seq, num_cgs - 1, 40, 6);
      // CG 0 alone, so CG N-1 codes a zero flag
      2:       fill_cg(seq, 0, 40, 6);
      // CG N-2 alone
      3:       fill_cg(seq, (num_cgs > 1) ? num_cgs - 2 : 0, 40, 6);
      // CG 0 and CG N-1, zeros between
      4: begin
        fill_cg(seq, 0, 30, 6);
        fill_cg(seq, num_cgs - 1, 30, 6);
      end
      // One level at the last position of the region
      5:       levels[seq][jobs[seq].width*jobs[seq].height-1] = shortint'(random_magnitude());
      // Dense, with escape codes
      6:       for (int k = 0; k < num_cgs; k++) fill_cg(seq, k, 90, 0);
      // Small magnitudes that meet their predictors
      7:       for (int k = 0; k < num_cgs; k++) fill_cg(seq, k, 50, 3);
      // Every CG but N-1
      default: for (int k = 0; k < num_cgs - 1; k++) fill_cg(seq, k, 20, 4);
    endcase
    finish_job(seq);
  endtask

  function automatic logic [AxisW-1:0] tile_of(input int seq, input int index, input bit recon);
    logic [AxisW-1:0] data;
    int               cgs_w = jobs[seq].width / 4;
    int               cx = index % cgs_w;
    int               cy = index / cgs_w;
    for (int i = 0; i < 16; i++) begin
      int x = 4 * cx + i % 4;
      int y = 4 * cy + i / 4;
      data[16*i+:16] = recon ? recons[seq][y*jobs[seq].width+x] : levels[seq][y*jobs[seq].width+x];
    end
    return data;
  endfunction

  function automatic logic [2*TileCoefs-1:0] states_of(input int seq, input int index);
    logic [2*TileCoefs-1:0] data;
    int                     cgs_w = jobs[seq].width / 4;
    int                     cx = index % cgs_w;
    int                     cy = index / cgs_w;
    for (int i = 0; i < 16; i++) begin
      data[2*i+:2] = 2'(states[seq][(4*cy+i/4)*jobs[seq].width+4*cx+i%4]);
    end
    return data;
  endfunction

  function automatic bit completes_tiles(input int seq);
    return (jobs[seq].status == 0) && !jobs[seq].cancelled;
  endfunction

  // ===========================================================================
  // Job queue model
  // ===========================================================================
  int entry_seq          [    NumJobs];
  bit entry_pending      [    NumJobs];
  int test_jobs;
  int test_base;
  int next_seq;
  int retired;
  int count;
  int disp_ptr;
  int disp_left;
  int disp_wait;
  int error_pct;
  int cancel_per_mille;
  int ready_pct          [          3];
  bit stall_level;
  int lvl_ptr;
  int lvl_tile;
  int rec_ptr;
  int rec_tile;
  int met_ptr;
  int met_beats;
  int rec_beats;
  bit traffic_on;
  int cancel_apply;
  int cancel_count;
  int nonzero_rate_count;
  int ts_checked         [          3];
  int rate_checks;
  int len_wait           [    NumJobs];
  bit rate_seen          [MaxTestJobs];
  int done_cycle         [MaxTestJobs];
  int traffic_cycle;
  int metric_latency_max;
  int len_abandons;
  int trail_cancel_pct;
  int trail_cancels;
  int hold_admission;
  int joint_checked      [          4];
  int joint_zeroed;
  int sat_checked;
  int report_queue       [          $];
  bit report_sent        [MaxTestJobs];
  int result_cycle       [MaxTestJobs];
  bit offered            [MaxTestJobs];
  int latency_min        [          2];
  int latency_max        [          2];
  int psum_signs         [          4] [           2];
  int qsum_signs         [          4] [           2];
  int energy_top         [          4];
  int offsets            [          4] [           5];

  // Lane models
  int lane_queue         [   NumLanes] [           $];
  int lane_seq           [   NumLanes];
  int lane_order         [   NumLanes] [MaxRegionCgs];
  int lane_next          [   NumLanes];
  int lane_count         [   NumLanes];
  bit lane_tiles_done    [   NumLanes];
  int lane_gap           [   NumLanes];

  function automatic int tiles_of(input int seq);
    return (jobs[seq].width / 4) * (jobs[seq].height / 4);
  endfunction

  task automatic model_reset();
    for (int j = 0; j < NumJobs; j++) begin
      job_info[j]      = '0;
      entry_seq[j]     = -1;
      entry_pending[j] = 1'b0;
    end
    for (int l = 0; l < NumLanes; l++) begin
      lane_queue[l].delete();
      lane_next[l]       = 0;
      lane_count[l]      = 0;
      lane_seq[l]        = -1;
      lane_tiles_done[l] = 1'b0;
      lane_gap[l]        = 0;
      res[l]             = '0;
      done[l]            = '0;
    end
    res_valid    = '0;
    cancel_apply = -1;
    report_queue.delete();
    blk_joint_valid = 1'b0;
    blk_joint_job   = '0;
    blk_joint       = '0;
    for (int j = 0; j < NumJobs; j++) len_wait[j] = 0;
    disp_valid         = 1'b0;
    disp_job           = '0;
    disp_hdr           = '0;
    done_valid         = '0;
    head               = '0;
    tail               = '0;
    count              = 0;
    disp_ptr           = 0;
    disp_left          = 0;
    disp_wait          = 0;
    retire_valid       = 1'b0;
    retire_job         = '0;
    abandon_valid      = 1'b0;
    abandon_job        = '0;
    ring_reserve_valid = 1'b0;
    ring_reserve_lane  = '0;
    ring_reserve_tiles = '0;
    lvl_tready         = 1'b0;
    rec_tready         = 1'b0;
    met_tready         = 1'b0;
  endtask

  // Advance a tile-stream checker past jobs that send no tiles
  function automatic int skip_tileless(input int pointer);
    while (pointer < next_seq && !completes_tiles(pointer)) pointer++;
    return pointer;
  endfunction

  always @(negedge clk) begin
    if (traffic_on && rst_n) begin
      bit                 lvl_fire;
      bit                 rec_fire;
      bit                 met_fire;
      logic [NumJobs-1:0] commit_now;
      int                 entry;
      bit                 freed_now;

      commit_now = commit;
      traffic_cycle++;

      // Wait from a block summary to the accountant's result
      for (int l = 0; l < NumLanes; l++) begin
        if (u_dut.acct_valid[l] && entry_seq[u_dut.acct_result[l].job] >= 0) begin
          int seq;
          seq = entry_seq[u_dut.acct_result[l].job];
          if (traffic_cycle - done_cycle[seq] > metric_latency_max) begin
            metric_latency_max = traffic_cycle - done_cycle[seq];
          end
        end
      end

      // Accountant results taken, and the first offer of each metric beat
      for (int l = 0; l < NumLanes; l++) begin
        if (u_dut.acct_valid[l] && u_dut.acct_ready[l] && entry_seq[u_dut.acct_result[l].job] >= 0) begin
          result_cycle[entry_seq[u_dut.acct_result[l].job]] = traffic_cycle;
        end
      end
      if (met_tvalid && !offered[met_ptr]) begin
        offered[met_ptr] = 1'b1;
        if (jobs[met_ptr].status == 0 && !jobs[met_ptr].cancelled) begin
          int kind;
          int wait_cycles;
          kind        = (jobs[met_ptr].joint != 0);
          wait_cycles = traffic_cycle - result_cycle[met_ptr];
          if (wait_cycles < latency_min[kind]) latency_min[kind] = wait_cycles;
          if (wait_cycles > latency_max[kind]) latency_max[kind] = wait_cycles;
        end
      end

      // Every offered beat has committed its job in the same cycle
      for (int j = 0; j < NumJobs; j++) begin
        if (job_info[j].valid && !commit_now[j] &&
            ((lvl_tvalid && lvl_tid == job_info[j].tag) ||
             (rec_tvalid && rec_tid == job_info[j].tag) ||
             (met_tvalid && met_tid == job_info[j].tag))) begin
          check(1'b0, $sformatf("commit of entry %0d with a beat offered", j));
        end
      end
      freed_now  = 1'b0;

      // Sinks
      lvl_tready = !stall_level && ($urandom_range(99) < ready_pct[0]);
      rec_tready = $urandom_range(99) < ready_pct[1];
      met_tready = $urandom_range(99) < ready_pct[2];
      lvl_fire   = lvl_tvalid && lvl_tready;
      rec_fire   = rec_tvalid && rec_tready;
      met_fire   = met_tvalid && met_tready;

      if (lvl_fire) begin
        int n;
        lvl_ptr = skip_tileless(lvl_ptr);
        n       = tiles_of(lvl_ptr);
        check(lvl_tid == TagW'(jobs[lvl_ptr].tag), $sformatf("level tid job %0d", lvl_ptr));
        check(lvl_tdata == tile_of(lvl_ptr, lvl_tile, 1'b0), $sformatf(
              "level data job %0d tile %0d", lvl_ptr, lvl_tile));
        check(lvl_tlast == (lvl_tile == n - 1), $sformatf("level tlast job %0d", lvl_ptr));
        lvl_tile++;
        if (lvl_tile == n) begin
          lvl_tile = 0;
          lvl_ptr++;
        end
      end

      if (rec_fire) begin
        int n;
        rec_ptr = skip_tileless(rec_ptr);
        n       = tiles_of(rec_ptr);
        check(rec_tid == TagW'(jobs[rec_ptr].tag), $sformatf("recon tid job %0d", rec_ptr));
        check(rec_tdata == tile_of(rec_ptr, rec_tile, 1'b1), $sformatf(
              "recon data job %0d tile %0d", rec_ptr, rec_tile));
        check(rec_tlast == (rec_tile == n - 1), $sformatf("recon tlast job %0d", rec_ptr));
        rec_tile++;
        rec_beats++;
        if (rec_tile == n) begin
          rec_tile = 0;
          rec_ptr++;
        end
      end

      if (met_fire) begin
        dtq_metric_t beat;
        int          status;
        beat   = dtq_metric_t'(met_tdata);
        status = jobs[met_ptr].cancelled ? 1 : jobs[met_ptr].status;
        check(
            met_tid == TagW'(jobs[met_ptr].tag) && beat.tag == TagW'(jobs[met_ptr].tag) && met_tlast,
            $sformatf("metric tag job %0d", met_ptr));
        check(32'(beat.status) == status, $sformatf(
              "metric status job %0d: %0d expected %0d", met_ptr, beat.status, status));
        if (status == 0) begin
          check(beat.distortion == jobs[met_ptr].reported, $sformatf(
                "metric D job %0d: %0h expected %0h (mode %0d, E %0h, P %0d, Q %0d, orth %0h)",
                met_ptr,
                beat.distortion,
                jobs[met_ptr].reported,
                jobs[met_ptr].joint,
                jobs[met_ptr].distortion,
                jobs[met_ptr].psum,
                jobs[met_ptr].qsum,
                jobs[met_ptr].orth
                ));
          check(32'(beat.joint) == jobs[met_ptr].joint && beat.sat == jobs[met_ptr].sat, $sformatf(
                "metric joint and sat job %0d", met_ptr));
          joint_checked[jobs[met_ptr].joint]++;
          if (jobs[met_ptr].sat) sat_checked++;
          tally_joint(met_ptr);
          if (beat.rate != '0) nonzero_rate_count++;
          rate_checks++;
          rate_seen[met_ptr] = 1'b1;

          if (jobs[met_ptr].ts) ts_checked[jobs[met_ptr].ts_case]++;
          check(beat.rate == jobs[met_ptr].rate, $sformatf(
                "metric R job %0d: %0d expected %0d (ts %0d method %0d comp %0d %0dx%0d)",
                met_ptr,
                beat.rate,
                jobs[met_ptr].rate,
                jobs[met_ptr].ts,
                jobs[met_ptr].method,
                jobs[met_ptr].comp,
                jobs[met_ptr].width,
                jobs[met_ptr].height
                ));
          check(beat.cost == jobs[met_ptr].cost, $sformatf("metric J job %0d", met_ptr));
          check(
              32'(beat.nonzero) == jobs[met_ptr].nonzero && beat.any_nonzero == jobs[met_ptr].any
                && 32'(beat.last_x) == jobs[met_ptr].last_x && 32'(beat.last_y) == jobs[met_ptr].last_y,
              $sformatf("metric position fields job %0d", met_ptr));
        end else begin
          check(
              beat.distortion == '0 && beat.rate == '0 && beat.cost == '0 && beat.nonzero == '0
                && !beat.any_nonzero && beat.last_x == '0 && beat.last_y == '0
                && beat.joint == '0 && !beat.sat,
              $sformatf("metric zero fields job %0d", met_ptr));
          if (jobs[met_ptr].joint != 0) joint_zeroed++;
        end
        check(beat.reserved == '0, "metric reserved bits");
        met_ptr++;
        met_beats++;
      end

      // Retirement: the pulse set last cycle has been taken
      if (retire_valid) begin
        entry            = int'(retire_job);
        job_info[entry]  = '0;
        entry_seq[entry] = -1;
        head             = head + 1'b1;
        count--;
        retired++;
        retire_valid = 1'b0;
        freed_now    = 1'b1;
      end else if (count > 0) begin
        entry = int'(head);
        if (stream_done[StreamLevel][entry] && stream_done[StreamRecon][entry] &&
            stream_done[StreamMetric][entry] && !jobs_held[entry] && !entry_pending[entry] &&
            (report_sent[entry_seq[entry]] || jobs[entry_seq[entry]].len_abandon)) begin
          retire_valid = 1'b1;
          retire_job   = head;
        end
      end

      // Abandon broadcast, one cycle or more after the cancel
      abandon_valid = 1'b0;
      for (int j = 0; j < NumJobs; j++) begin
        if (!abandon_valid && entry_pending[j]) begin
          abandon_valid    = 1'b1;
          abandon_job      = JobIdW'(j);
          entry_pending[j] = 1'b0;
          for (int l = 0; l < NumLanes; l++) begin
            if (lane_seq[l] == entry_seq[j]) begin
              lane_seq[l]   = -1;
              res_valid[l]  = 1'b0;
              done_valid[l] = 1'b0;
            end
            for (int q = lane_queue[l].size() - 1; q >= 0; q--) begin
              if (lane_queue[l][q] == entry_seq[j]) lane_queue[l].delete(q);
            end
          end
        end
      end

      // Cancel of an uncommitted job, often the one queued behind a level
      // beat that leaves in this cycle
      entry = -1;
      if (trail_cancel_pct > 0 && $urandom_range(999) < trail_cancel_pct) begin
        int l;
        l = $urandom_range(NumLanes - 1);
        if (lane_seq[l] >= 0 && lane_next[l] > 0 && !lane_tiles_done[l]) begin
          for (int j = 0; j < NumJobs; j++) if (entry_seq[j] == lane_seq[l]) entry = j;
        end
      end else if (cancel_per_mille > 0 && lvl_fire && lvl_tlast && $urandom_range(99) < 30) begin
        for (int j = 0; j < NumJobs; j++) begin
          if (job_info[j].valid && job_info[j].tag == lvl_tid) entry = j + 1;
        end
      end else if ($urandom_range(999) < cancel_per_mille && count > 0) begin
        entry = int'(head) + $urandom_range(count - 1);
      end
      if (entry >= 0) begin
        entry = entry % NumJobs;
        if (job_info[entry].valid && job_info[entry].status == StatusOk && !commit_now[entry] &&
            !jobs[entry_seq[entry]].len_abandon && !(retire_valid && retire_job == JobIdW'(entry))) begin
          for (int l = 0; l < NumLanes; l++) begin
            if (lane_seq[l] == entry_seq[entry] && lane_next[l] > 0 && !lane_tiles_done[l]) begin
              trail_cancels++;
            end
          end
          cancel_apply                     = entry;
          jobs[entry_seq[entry]].cancelled = 1'b1;
          cancel_count++;
          entry_pending[entry] = 1'b1;
        end
      end

      // Block reports in admission order, at most one per cycle. A block
      // dropped for its status, and sometimes a cancelled job's, reports zeros.
      blk_joint_valid = 1'b0;
      if (report_queue.size() > 0 && $urandom_range(99) < 70) begin
        int seq;
        int job;
        seq = report_queue.pop_front();
        job = 0;
        for (int j = 0; j < NumJobs; j++) if (entry_seq[j] == seq) job = j;
        blk_joint_valid = 1'b1;
        blk_joint_job   = JobIdW'(job);
        blk_joint       = '0;
        if (jobs[seq].joint != 0 && jobs[seq].status == 0 &&
            !(jobs[seq].cancelled && $urandom_range(
                1
            ))) begin
          blk_joint.sat  = jobs[seq].sat;
          blk_joint.orth = OrthW'(jobs[seq].orth);
          blk_joint.psum = PSumW'(jobs[seq].psum);
        end
        report_sent[seq] = 1'b1;
      end

      // Admission
      // A freed entry is not reused in the cycle after its retirement
      if (!freed_now && count < NumJobs && next_seq < test_base + test_jobs &&
          next_seq != hold_admission && $urandom_range(
              99
          ) < 60) begin
        entry                  = int'(tail);
        entry_seq[entry]       = next_seq;
        job_info[entry]        = '0;
        job_info[entry].valid  = 1'b1;
        job_info[entry].tag    = TagW'(jobs[next_seq].tag);
        job_info[entry].status = jobs[next_seq].len_abandon ? StatusOk : 4'(jobs[next_seq].status);
        job_info[entry].cgs_w  = 4'(jobs[next_seq].width / 4);
        job_info[entry].cgs_h  = 4'(jobs[next_seq].height / 4);
        job_info[entry].joint  = dtq_joint_e'(jobs[next_seq].joint);
        if (jobs[next_seq].status != 0) job_info[entry].joint = dtq_joint_e'($urandom_range(3, 1));
        if (!jobs[next_seq].len_abandon) report_queue.push_back(next_seq);
        report_sent[next_seq] = 1'b0;
        offered[next_seq]     = 1'b0;
        tail                  = tail + 1'b1;
        count++;
        disp_left++;
        next_seq++;
      end

      // Dispatch in issue order, one reservation every other cycle. The
      // pointer stops at the tail, since in a full ring the entry there is
      // the head, an older job that it has passed already.
      ring_reserve_valid = 1'b0;
      disp_valid         = 1'b0;
      if (disp_wait > 0) begin
        disp_wait--;
      end else if (disp_left > 0 && job_info[disp_ptr].valid && entry_seq[disp_ptr] >= 0 &&
                   !job_info[disp_ptr].dispatched && !(retire_valid && retire_job == JobIdW'(disp_ptr))) begin
        int seq;
        seq = entry_seq[disp_ptr];
        if (job_info[disp_ptr].status != StatusOk) begin
          disp_ptr = (disp_ptr + 1) % NumJobs;
          disp_left--;
        end else begin
          int lane;
          lane = $urandom_range(NumLanes - 1);
          if (32'(ring_free[lane]) >= tiles_of(seq) && lane_queue[lane].size() < 3) begin
            ring_reserve_valid            = 1'b1;
            ring_reserve_lane             = LaneW'(lane);
            ring_reserve_tiles            = RingCountW'(tiles_of(seq));
            job_info[disp_ptr].dispatched = 1'b1;
            job_info[disp_ptr].lane       = LaneW'(lane);
            job_info[disp_ptr].ring_base  = ring_base[lane];
            disp_valid                    = 1'b1;
            disp_job                      = JobIdW'(disp_ptr);
            disp_hdr                      = '0;
            disp_hdr.tag                  = TagW'(jobs[seq].tag);
            disp_hdr.method               = dtq_method_e'(jobs[seq].method);
            disp_hdr.comp                 = dtq_comp_e'(jobs[seq].comp);
            disp_hdr.ts                   = jobs[seq].ts;
            disp_hdr.log2w                = 3'(jobs[seq].log2w);
            disp_hdr.log2h                = 3'(jobs[seq].log2h);
            disp_hdr.cgs_w                = 4'(jobs[seq].width / 4);
            disp_hdr.cgs_h                = 4'(jobs[seq].height / 4);
            disp_hdr.scaling_id           = 5'd31;
            disp_hdr.bank                 = jobs[seq].bank;
            if (jobs[seq].len_abandon) len_wait[disp_ptr] = $urandom_range(12, 1);
            lane_queue[lane].push_back(seq);
            disp_ptr = (disp_ptr + 1) % NumJobs;
            disp_left--;
            disp_wait = 1;
          end
        end
      end

      // Lanes: tiles in forward CG scan order, at most one every other cycle,
      // then the block summary. A job that ends with a length error never
      // enters a lane's loop.
      for (int l = 0; l < NumLanes; l++) begin
        // Ready is a register output, so a transfer is known when the beat is offered
        res_valid[l]  = 1'b0;
        done_valid[l] = 1'b0;
        if (lane_gap[l] > 0) lane_gap[l]--;
        while (lane_seq[l] < 0 && lane_queue[l].size() > 0 &&
               jobs[lane_queue[l][0]].len_abandon) begin
          void'(lane_queue[l].pop_front());
        end
        if (lane_seq[l] < 0 && lane_queue[l].size() > 0) begin
          int n;
          lane_seq[l] = lane_queue[l].pop_front();
          n           = tiles_of(lane_seq[l]);
          for (int t = 0; t < n; t++) begin
            int cx;
            int cy;
            cg_of_index(lane_seq[l], t, cx, cy);
            lane_order[l][t] = cy * (jobs[lane_seq[l]].width / 4) + cx;
          end
          lane_next[l]       = 0;
          lane_count[l]      = n;
          lane_tiles_done[l] = 1'b0;
        end
        if (lane_seq[l] >= 0 && $urandom_range(99) < 70) begin
          int seq;
          int job;
          seq = lane_seq[l];
          job = -1;
          for (int j = 0; j < NumJobs; j++) if (entry_seq[j] == seq) job = j;
          if (!lane_tiles_done[l] && lane_gap[l] == 0) begin
            int index;
            int cgs_w;
            index        = lane_order[l][lane_next[l]];
            cgs_w        = jobs[seq].width / 4;
            res_valid[l] = 1'b1;
            res[l].job   = JobIdW'(job);
            res[l].lane  = LaneW'(l);
            res[l].cg_x  = CgPosW'(index % cgs_w);
            res[l].cg_y  = CgPosW'(index / cgs_w);
            res[l].level = tile_of(seq, index, 1'b0);
            res[l].recon = tile_of(seq, index, 1'b1);
            res[l].state = states_of(seq, index);
            if (res_ready[l]) begin
              lane_gap[l] = 1;
              lane_next[l]++;
              if (lane_next[l] == lane_count[l]) begin
                lane_tiles_done[l] = 1'b1;
                // Some summaries come long after the last tile, when the
                // accountant's cost pipeline has already drained
                if ($urandom_range(0, 7) == 0) lane_gap[l] = 40;
              end
            end
          end else if (lane_tiles_done[l] && lane_gap[l] == 0 && report_sent[seq]) begin
            done_valid[l]          = 1'b1;
            done[l]                = '0;
            done[l].job            = JobIdW'(job);
            done[l].hdr.tag        = TagW'(jobs[seq].tag);
            done[l].hdr.method     = dtq_method_e'(jobs[seq].method);
            done[l].hdr.comp       = dtq_comp_e'(jobs[seq].comp);
            done[l].hdr.ts         = jobs[seq].ts;
            done[l].hdr.log2w      = 3'(jobs[seq].log2w);
            done[l].hdr.log2h      = 3'(jobs[seq].log2h);
            done[l].hdr.cgs_w      = 4'(jobs[seq].width / 4);
            done[l].hdr.cgs_h      = 4'(jobs[seq].height / 4);
            done[l].hdr.scaling_id = 5'd31;
            done[l].hdr.bank       = jobs[seq].bank;
            done[l].lambda         = jobs[seq].lambda;
            done[l].distortion     = jobs[seq].distortion;
            done[l].qsum           = QSumW'(jobs[seq].qsum);
            done[l].nonzero        = CountW'(jobs[seq].nonzero);
            done[l].any_nonzero    = jobs[seq].any;
            done[l].last_x         = PosW'(jobs[seq].last_x);
            done[l].last_y         = PosW'(jobs[seq].last_y);
            if (done_ready[l]) begin
              done_cycle[seq] = traffic_cycle;
              lane_seq[l]     = -1;
            end
          end
        end
      end
    end
  end

  // The job queue registers a cancel's status at the edge after its decision
  always @(posedge clk) begin
    if (cancel_apply >= 0) begin
      #1;
      job_info[cancel_apply].status = StatusCancelled;
      cancel_apply                  = -1;
    end
  end

  // A length error shows some cycles after dispatch, its abandon later
  always @(posedge clk) begin
    #1;
    for (int j = 0; j < NumJobs; j++) begin
      if (len_wait[j] > 0) begin
        len_wait[j]--;
        if (len_wait[j] == 0 && job_info[j].valid && job_info[j].status == StatusOk) begin
          job_info[j].status = StatusLenError;
          entry_pending[j]   = 1'b1;
          len_abandons++;
        end
      end
    end
  end

  // ===========================================================================
  // Rate rows from the table image
  // ===========================================================================
  int unsigned image     [ImageWords];
  int unsigned swap_image[ImageWords];

  task automatic load_rate_rows();
    int status;
    $readmemh("dv/tests/cases/table_image_b10.hex", image);
    status = dtq_model_set_image(ModelSet, image);
    check(status == 0, "model accepts the table image");
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int row = 0; row < HeldRows; row++) begin
        @(negedge clk);
        rate_wr_valid = 1'b1;
        rate_wr.bank  = bank[0];
        rate_wr.row   = RateRowAddrW'(row);
        for (int w = 0; w < RowWords; w++) begin
          rate_wr.data[32*w+:32] = image[4*(RateBeat+row*RowBeats)+w];
        end
      end
    end
    @(negedge clk);
    rate_wr_valid = 1'b0;

    // A second set for the table swap: every rate entry raised by 5/256 bit
    swap_image    = image;
    swap_image[1] = (image[1] & ~32'h0000_0f00) | (32'(SwapSet) << 8);
    for (int row = 0; row < HeldRows; row++) begin
      for (int w = 0; w < RowWords; w++) begin
        swap_image[4*(RateBeat+row*RowBeats)+w] = image[4*(RateBeat+row*RowBeats)+w] + 32'h0005_0005;
      end
    end
    status = dtq_model_set_image(SwapSet, swap_image);
    check(status == 0, "model accepts the swapped table image");
  endtask

  // Rows of one bank from the swapped set, one per cycle
  task automatic write_swap_rows(input int bank);
    for (int row = 0; row < HeldRows; row++) begin
      @(negedge clk);
      rate_wr_valid = 1'b1;
      rate_wr.bank  = bank[0];
      rate_wr.row   = RateRowAddrW'(row);
      for (int w = 0; w < RowWords; w++) begin
        rate_wr.data[32*w+:32] = swap_image[4*(RateBeat+row*RowBeats)+w];
      end
    end
    @(negedge clk);
    rate_wr_valid = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic run_jobs(input string name, input int jobs_count, input int errors,
                          input int cancels, input int lvl_pct, input int rec_pct,
                          input int met_pct);
    test_base        = next_seq;
    test_jobs        = jobs_count;
    error_pct        = errors;
    cancel_per_mille = cancels;
    ready_pct[0]     = lvl_pct;
    ready_pct[1]     = rec_pct;
    ready_pct[2]     = met_pct;
    lvl_ptr          = next_seq;
    rec_ptr          = next_seq;
    met_ptr          = next_seq;
    lvl_tile         = 0;
    rec_tile         = 0;
    retired          = 0;
    for (int s = next_seq; s < next_seq + jobs_count; s++) make_job(s, errors);
    run_traffic(name, jobs_count);
  endtask

  // Transform-skip jobs of every size and level pattern
  task automatic run_ts(input string name);
    int jobs_count = 0;
    test_base        = next_seq;
    error_pct        = 0;
    cancel_per_mille = 0;
    ready_pct        = '{70, 80, 60};
    lvl_ptr          = next_seq;
    rec_ptr          = next_seq;
    met_ptr          = next_seq;
    lvl_tile         = 0;
    rec_tile         = 0;
    retired          = 0;
    for (int log2w = 2; log2w <= 5; log2w++) begin
      for (int log2h = 2; log2h <= 5; log2h++) begin
        for (int pattern = 0; pattern < TsPatterns; pattern++) begin
          make_ts_job(next_seq + jobs_count, log2w, log2h, pattern);
          jobs_count++;
        end
      end
    end
    test_jobs = jobs_count;
    run_traffic(name, jobs_count);
  endtask

  // Run the prepared jobs of the test through the unit
  task automatic run_traffic(input string name, input int jobs_count);
    int cycles = 0;
    int checked = 0;
    int ok_jobs = 0;
    traffic_on = 1'b1;
    while (retired < jobs_count && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    check(retired == jobs_count, $sformatf("%s: %0d of %0d jobs retired", name, retired, jobs_count
          ));
    check(met_ptr == test_base + jobs_count, $sformatf("%s: metric beats for every job", name));
    check(skip_tileless(lvl_ptr) == test_base + jobs_count && lvl_tile == 0, $sformatf(
          "%s: level beats for every job", name));
    check(skip_tileless(rec_ptr) == test_base + jobs_count && rec_tile == 0, $sformatf(
          "%s: reconstruction beats for every job", name));
    for (int q = test_base; q < test_base + jobs_count; q++) begin
      if (completes_tiles(q)) ok_jobs++;
      if (rate_seen[q]) checked++;
    end
    check(checked == ok_jobs, $sformatf(
          "%s: %0d rates checked for %0d jobs that report OK", name, checked, ok_jobs));
    $display("%s: %0d jobs in %0d cycles, %0d rates checked", name, jobs_count, cycles, checked);
  endtask

  // Bank 1 rewritten while accountants trail blocks of bank 0
  task automatic run_swap();
    int half = 30;
    int cycles = 0;
    int trailing_start = 0;
    int trailing_end = 0;
    test_base        = next_seq;
    test_jobs        = 2 * half;
    error_pct        = 0;
    cancel_per_mille = 0;
    ready_pct        = '{85, 85, 85};
    lvl_ptr          = next_seq;
    rec_ptr          = next_seq;
    met_ptr          = next_seq;
    lvl_tile         = 0;
    rec_tile         = 0;
    retired          = 0;
    for (int q = next_seq; q < next_seq + test_jobs; q++) begin
      make_job(q, 0);
      jobs[q].bank      = (q - test_base >= half);
      jobs[q].model_set = jobs[q].bank ? SwapSet : bank_set[0];
      finish_job(q);
    end
    hold_admission = test_base + half;
    traffic_on     = 1'b1;

    // Wait for the last job of bank 0 to be admitted and a block of it in a lane
    while (cycles < Timeout && (next_seq < hold_admission || trailing_start == 0)) begin
      @(negedge clk);
      cycles++;
      trailing_start = 0;
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_seq[l] >= 0 && lane_next[l] > 0 && !lane_tiles_done[l]) trailing_start++;
      end
    end
    write_swap_rows(1);
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_seq[l] >= 0 && lane_next[l] > 0) trailing_end++;
    end
    check(trailing_start > 0, "swap: rows rewritten while a block of the old set is written");
    bank_set[1]    = SwapSet;
    hold_admission = -1;
    $display("swap: %0d lanes mid-block at the first row write, %0d at the last", trailing_start,
             trailing_end);
    run_traffic("swap", test_jobs);
  endtask

  // Joint jobs of every mode with totals at the top of E, middling and
  // small, P and Q of both signs, and numerators from 2 below to 2 above a
  // multiple of 20 (of 2 in mode 2), then blocks built from their positions
  task automatic run_joint(input string name);
    int jobs_count = 0;
    test_base        = next_seq;
    error_pct        = 10;
    cancel_per_mille = 20;
    ready_pct        = '{80, 80, 50};
    lvl_ptr          = next_seq;
    rec_ptr          = next_seq;
    met_ptr          = next_seq;
    lvl_tile         = 0;
    rec_tile         = 0;
    retired          = 0;
    for (int joint = 1; joint <= 3; joint++) begin
      for (int size = 0; size < 3; size++) begin
        for (int offset = -2; offset <= 2; offset++) begin
          for (int signs = 0; signs < 4; signs++) begin
            int seq = next_seq + jobs_count;
            make_job(seq, error_pct);
            clear_joint(seq);
            joint_shape(seq, joint);
            joint_totals(seq, size, offset, signs);
            finish_job(seq);
            jobs_count++;
          end
        end
      end
      for (int scale = 0; scale < 4; scale++) begin
        for (int csign = 0; csign < 2; csign++) begin
          int seq = next_seq + jobs_count;
          make_job(seq, error_pct);
          clear_joint(seq);
          joint_shape(seq, joint);
          joint_block(seq, csign, scale);
          finish_job(seq);
          jobs_count++;
        end
      end
    end
    test_jobs = jobs_count;
    run_traffic(name, jobs_count);
  endtask

  // The worked blocks of the specification (section Distortion), each 4x4
  // with the same Cb, Cr and reconstruction at every position, and the
  // mode-2 block that clips without saturating
  task automatic run_worked(input string name);
    const int     Mode    [5] = '{2, 2, 1, 3, 2};
    const int     Csign   [5] = '{0, 1, 0, 1, 1};
    const int     Cb      [5] = '{1, 1, 1, 1, 32767};
    const int     Cr      [5] = '{0, 0, 0, 2, -32768};
    const int     Recon   [5] = '{0, 0, 0, 2, 0};
    const longint Expected[5] = '{16, 16, 16, 64, 64'd34_358_689_808};
    test_base        = next_seq;
    test_jobs        = 5;
    error_pct        = 0;
    cancel_per_mille = 0;
    ready_pct        = '{100, 100, 100};
    lvl_ptr          = next_seq;
    rec_ptr          = next_seq;
    met_ptr          = next_seq;
    lvl_tile         = 0;
    rec_tile         = 0;
    retired          = 0;
    for (int w = 0; w < 5; w++) begin
      int seq = next_seq + w;
      make_job(seq, 0);
      jobs[seq].log2w       = 2;
      jobs[seq].log2h       = 2;
      jobs[seq].len_abandon = 1'b0;
      clear_joint(seq);
      joint_shape(seq, Mode[w]);
      jobs[seq].distortion = '0;
      jobs[seq].from_block = 1'b1;
      for (int i = 0; i < 16; i++) joint_position(seq, Csign[w], Cb[w], Cr[w], Recon[w]);
      finish_job(seq);
      check(longint'(jobs[seq].reported) == Expected[w] && !jobs[seq].sat, $sformatf(
            "worked block %0d: reference D %0d, the specification gives %0d",
            w,
            jobs[seq].reported,
            Expected[w]
            ));
    end
    run_traffic(name, test_jobs);
  endtask

  // Tallies of the joint jobs whose D was checked
  function automatic void tally_joint(input int seq);
    int     joint = jobs[seq].joint;
    longint n;
    longint modulus;
    if (joint == 0) return;
    n = numerator(joint, longint'(jobs[seq].distortion), jobs[seq].psum, jobs[seq].qsum,
                  jobs[seq].orth);
    modulus = (joint == 2) ? 2 : 20;
    if (jobs[seq].psum != 0) psum_signs[joint][jobs[seq].psum<0]++;
    if (jobs[seq].qsum != 0) qsum_signs[joint][jobs[seq].qsum<0]++;
    if (jobs[seq].distortion >= 48'h3ff_ffff_fff0) energy_top[joint]++;
    // Offsets -2 to 2 from a multiple of 20, even (0) and odd (1) in mode 2
    if (n % modulus <= 2) offsets[joint][2+n%modulus]++;
    if (modulus > 2 && n % modulus >= modulus - 2) offsets[joint][2+n%modulus-modulus]++;
  endfunction

  // Level sink stalled while the other two run on
  task automatic run_stall();
    int rec_before;
    int met_before;
    int cycles = 0;
    test_base        = next_seq;
    test_jobs        = 60;
    error_pct        = 0;
    cancel_per_mille = 0;
    ready_pct        = '{100, 100, 100};
    lvl_ptr          = next_seq;
    rec_ptr          = next_seq;
    met_ptr          = next_seq;
    lvl_tile         = 0;
    rec_tile         = 0;
    retired          = 0;
    for (int s = next_seq; s < next_seq + test_jobs; s++) make_job(s, 0);
    stall_level = 1'b1;
    rec_before  = rec_beats;
    met_before  = met_beats;
    traffic_on  = 1'b1;
    repeat (3000) @(negedge clk);
    check(rec_beats > rec_before, "stall: reconstruction runs while levels stall");
    check(met_beats > met_before, "stall: metrics run while levels stall");
    check(retired == 0 || lvl_ptr > test_base, "stall: no job retires before its levels");
    stall_level = 1'b0;
    while (retired < test_jobs && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    check(retired == test_jobs, $sformatf("stall: %0d of %0d jobs retired", retired, test_jobs));
    check(met_ptr == test_base + test_jobs, "stall: metric beats for every job");
  endtask

  // Reset in mid-traffic, then a fresh run
  task automatic run_reset();
    test_base        = next_seq;
    test_jobs        = 40;
    error_pct        = 10;
    cancel_per_mille = 0;
    ready_pct        = '{70, 70, 70};
    for (int s = next_seq; s < next_seq + test_jobs; s++) make_job(s, 10);
    lvl_ptr    = next_seq;
    rec_ptr    = next_seq;
    met_ptr    = next_seq;
    retired    = 0;
    traffic_on = 1'b1;
    repeat (700) @(negedge clk);
    traffic_on = 1'b0;
    rst_n      = 1'b0;
    model_reset();
    @(negedge clk);
    check(res_ready == '0 && done_ready == '0, "reset: no ready in reset");
    check(!lvl_tvalid && !rec_tvalid && !met_tvalid, "reset: no valid in reset");
    next_seq = test_base + test_jobs;
    // Released just after an edge, as by the reset synchronizer
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    check(res_ready == '0 && done_ready == '0, "reset: no ready in the first cycle after reset");
    @(posedge clk);
    #1;
    check(res_ready == '1 && done_ready == '1, "reset: ready in the second cycle after reset");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n              = 1'b0;
    traffic_on         = 1'b0;
    stall_level        = 1'b0;
    next_seq           = 0;
    cancel_count       = 0;
    nonzero_rate_count = 0;
    ts_checked         = '{0, 0, 0};
    met_beats          = 0;
    rec_beats          = 0;
    rate_wr_valid      = 1'b0;
    rate_wr            = '0;
    rate_checks        = 0;
    traffic_cycle      = 0;
    metric_latency_max = 0;
    len_abandons       = 0;
    len_abandon_pct    = 0;
    trail_cancel_pct   = 0;
    trail_cancels      = 0;
    hold_admission     = -1;
    joint_checked      = '{0, 0, 0, 0};
    joint_zeroed       = 0;
    latency_min        = '{1000000, 1000000};
    latency_max        = '{0, 0};
    psum_signs         = '{default: 0};
    qsum_signs         = '{default: 0};
    energy_top         = '{0, 0, 0, 0};
    offsets            = '{default: 0};
    sat_checked        = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    load_rate_rows();

    run_jobs("in_order", 80, 0, 0, 100, 100, 100);
    run_jobs("backpressure", 80, 0, 0, 40, 75, 20);
    len_abandon_pct = 10;
    run_jobs("errors_cancels", 100, 20, 40, 60, 60, 60);
    len_abandon_pct = 40;
    run_jobs("length_errors", 80, 0, 0, 90, 90, 90);
    len_abandon_pct  = 0;
    trail_cancel_pct = 40;
    run_jobs("cancel_trailing", 100, 0, 0, 30, 30, 50);
    trail_cancel_pct = 0;
    run_stall();
    run_reset();
    len_abandon_pct = 10;
    run_jobs("after_reset", 60, 10, 20, 80, 50, 90);
    len_abandon_pct = 0;
    run_swap();
    run_ts("ts_patterns");
    run_joint("joint_edges");
    run_worked("joint_worked");

    $display("cancels %0d (%0d while the block was written), length-error abandons %0d",
             cancel_count, trail_cancels, len_abandons);
    $display("metric beats %0d, rates checked %0d, nonzero %0d", met_beats, rate_checks,
             nonzero_rate_count);
    $display("longest wait from a block summary to its accountant result: %0d cycles",
             metric_latency_max);
    check(trail_cancels >= 5, "cancels while the accountant trails a block");
    $display("D checked for %0d ordinary jobs and %0d, %0d, %0d joint jobs of modes 1 to 3",
             joint_checked[0], joint_checked[1], joint_checked[2], joint_checked[3]);
    $display("saturated joint blocks checked %0d, joint jobs reported as zeros %0d", sat_checked,
             joint_zeroed);
    check(joint_checked[1] >= 40 && joint_checked[2] >= 40 && joint_checked[3] >= 40,
          "joint jobs of every mode");
    check(sat_checked >= 20 && joint_zeroed >= 10, "saturated joint blocks and joint jobs zeroed");
    for (int joint = 1; joint <= 3; joint++) begin
      $display(
          "mode %0d: P < 0, > 0 in %0d, %0d jobs, Q < 0, > 0 in %0d, %0d, E at its top in %0d, numerator offsets -2 to 2 from a multiple in %0d %0d %0d %0d %0d",
          joint, psum_signs[joint][1], psum_signs[joint][0], qsum_signs[joint][1],
          qsum_signs[joint][0], energy_top[joint], offsets[joint][0], offsets[joint][1],
          offsets[joint][2], offsets[joint][3], offsets[joint][4]);
      check(
          psum_signs[joint][0] >= 5 && psum_signs[joint][1] >= 5 && qsum_signs[joint][0] >= 5
              && qsum_signs[joint][1] >= 5 && energy_top[joint] >= 2,
          $sformatf("mode %0d: P and Q of both signs and E at its top", joint));
      check(
          offsets[joint][2] >= 3 && offsets[joint][3] >= 3 && (joint == 2 ||
              (offsets[joint][0] >= 3 && offsets[joint][1] >= 3 && offsets[joint][4] >= 3)),
          $sformatf("mode %0d: numerators on both sides of a multiple", joint));
    end
    $display(
        "wait from the accountant's result to the metric beat: ordinary %0d to %0d, joint %0d to %0d cycles",
        latency_min[0], latency_max[0], latency_min[1], latency_max[1]);
    check(latency_min[0] == OrdinaryLatency, $sformatf(
          "shortest wait of an ordinary job %0d", latency_min[0]));
    check(len_abandons >= 10, "length-error abandons of dispatched jobs");
    $display("transform-skip rates checked: %0d all zero, %0d with CG N-1 inferred, %0d coded",
             ts_checked[TsNoFlag], ts_checked[TsLastInferred], ts_checked[TsLastCoded]);
    check(ts_checked[TsLastInferred] >= 16 && ts_checked[TsLastCoded] >= 16,
          "transform-skip jobs with the flag of CG N-1 inferred and coded");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
