// =============================================================================
// dtq_out_metric.sv : metric table and issue-order metric stream
// =============================================================================

`include "dtq_assert.svh"

module dtq_out_metric
  import dtq_pkg::*;
#(
    parameter int unsigned Depth = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // Job view
    input dtq_job_out_t               job_info_i     [NumJobs],
    input logic         [NumJobs-1:0] abandoned_i,
    input logic                       abandon_valid_i,
    input logic         [ JobIdW-1:0] abandon_job_i,
    input logic                       retire_valid_i,
    input logic         [ JobIdW-1:0] retire_job_i,

    // Joint block totals with the block report
    input logic                        blk_joint_valid_i,
    input logic           [JobIdW-1:0] blk_joint_job_i,
    input dtq_blk_joint_t              blk_joint_i,

    // Results from the accountants
    input  logic             [NumLanes-1:0] acct_valid_i,
    output logic             [NumLanes-1:0] acct_ready_o,
    input  dtq_acct_result_t                acct_i      [NumLanes],

    // AXI4-Stream
    output logic             tvalid_o,
    input  logic             tready_i,
    output logic [AxisW-1:0] tdata_o,
    output logic [ TagW-1:0] tid_o,
    output logic             tlast_o,

    // Job of the offered beat, and finished jobs
    output logic [ JobIdW-1:0] present_job_o,
    output logic [NumJobs-1:0] done_o
);

  localparam int unsigned CreditW = $clog2(Depth + 1);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned LambdaHW = LambdaW / 2;
  localparam int unsigned RateHW = RateTotalW / 2;
  localparam int unsigned PartW = LambdaHW + RateHW;
  localparam int unsigned HalfJW = JW / 2;
  localparam int unsigned CostStages = 5;
  localparam int unsigned JointStages = 4;
  localparam int unsigned EnergyW = 42;
  localparam int unsigned NumW = 49;
  localparam int unsigned QuarterW = NumW - 3;
  localparam int unsigned MulW = QuarterW + 14;
  localparam int unsigned ProdW = QuarterW + 46;
  localparam int unsigned ProdFracW = 48;

  typedef struct packed {
    logic [LambdaW-1:0]    lambda;
    logic [DistW-1:0]      distortion;
    logic [RateTotalW-1:0] rate;
    logic [CountW-1:0]     nonzero;
    logic                  any_nonzero;
    logic [PosW-1:0]       last_x;
    logic [PosW-1:0]       last_y;
  } table_entry_t;

  typedef struct packed {
    logic [JobIdW-1:0] job;
    logic [TagW-1:0]   tag;
    logic [3:0]        status;
    logic              cancel;
    dtq_joint_e        joint;
    logic              sat;
  } beat_side_t;

  typedef struct packed {
    logic [JobIdW-1:0] job;
    logic              cancel;
  } queue_side_t;

  typedef struct packed {
    logic [EnergyW-1:0]      energy;
    logic signed [QSumW-1:0] qsum;
    logic signed [PSumW-1:0] psum;
    logic [OrthW-1:0]        orth;
  } joint_terms_t;

  typedef struct packed {
    logic [NumW-1:0] sums;
    logic [NumW-1:0] carries;
  } num_save_t;

  typedef struct packed {
    logic [ProdW-1:0] sums;
    logic [ProdW-1:0] carries;
  } prod_save_t;

  function automatic num_save_t num_carry_save(input logic [NumW-1:0] a, input logic [NumW-1:0] b,
                                               input logic [NumW-1:0] c);
    num_carry_save.sums    = a ^ b ^ c;
    num_carry_save.carries = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  function automatic prod_save_t prod_carry_save(
      input logic [ProdW-1:0] a, input logic [ProdW-1:0] b, input logic [ProdW-1:0] c);
    prod_carry_save.sums    = a ^ b ^ c;
    prod_carry_save.carries = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Result write arbitration
  // ---------------------------------------------------------------------------
  logic                            ready_q;
  logic             [   LaneW-1:0] turn_q;
  logic             [NumLanes-1:0] grant;
  logic             [   LaneW-1:0] grant_lane;
  logic                            grant_any;
  dtq_acct_result_t                grant_result;
  dtq_joint_e                      grant_mode;
  logic                            grant_joint;
  table_entry_t                    write_entry;

  // Round robin from the lane after the last winner
  always_comb begin
    grant      = '0;
    grant_lane = '0;
    grant_any  = 1'b0;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      logic [LaneW:0] index;
      index = (LaneW + 1)'(turn_q) + (LaneW + 1)'(i);
      if (32'(index) >= NumLanes) begin
        index = index - (LaneW + 1)'(NumLanes);
      end
      if (ready_q && !grant_any && acct_valid_i[index[LaneW-1:0]]) begin
        grant[index[LaneW-1:0]] = 1'b1;
        grant_lane              = index[LaneW-1:0];
        grant_any               = 1'b1;
      end
    end
  end

  assign acct_ready_o = grant;
  assign grant_result = acct_i[grant_lane];
  assign grant_mode   = job_info_i[grant_result.job].joint;
  assign grant_joint  = grant_any && (grant_mode != JointNone);

  always_comb begin
    write_entry.lambda      = grant_result.lambda;
    write_entry.distortion  = grant_result.distortion;
    write_entry.rate        = grant_result.rate;
    write_entry.nonzero     = grant_result.nonzero;
    write_entry.any_nonzero = grant_result.any_nonzero;
    write_entry.last_x      = grant_result.last_x;
    write_entry.last_y      = grant_result.last_y;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      turn_q  <= '0;
    end else begin
      ready_q <= 1'b1;
      if (grant_any) begin
        turn_q <= (32'(grant_lane) == NumLanes - 1) ? '0 : grant_lane + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Joint totals table
  // ---------------------------------------------------------------------------
  // The D of a joint job is written over its orth, which nothing reads after
  // the D is formed, so the table holds no field of its own for it.
  dtq_blk_joint_t               joint_q         [NumJobs];
  logic           [NumJobs-1:0] joint_written_q;
  logic           [NumJobs-1:0] report_set;
  logic           [NumJobs-1:0] retire_clr;
  logic                         joint_write;
  logic           [ JobIdW-1:0] joint_write_job;
  logic           [  OrthW-1:0] joint_dist;

  always_comb begin
    report_set = '0;
    retire_clr = '0;
    if (blk_joint_valid_i) begin
      report_set[blk_joint_job_i] = 1'b1;
    end
    if (retire_valid_i) begin
      retire_clr[retire_job_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joint_written_q <= '0;
    end else begin
      joint_written_q <= (joint_written_q & ~retire_clr) | report_set;
    end
  end

  always_ff @(posedge clk_i) begin
    if (blk_joint_valid_i) begin
      joint_q[blk_joint_job_i] <= blk_joint_i;
    end
    if (joint_write) begin
      joint_q[joint_write_job].orth <= joint_dist;
    end
  end

  // ---------------------------------------------------------------------------
  // Distortion of a joint job
  // ---------------------------------------------------------------------------
  // Mode 2: D = floor(N / 2) with N = 4E + P - 4Q + orth. Modes 1 and 3:
  // D = floor(N / 20) with N = 25E + P - 10Q + 4 orth, which is floor(x / 5)
  // of x = floor(N / 4). floor(x / 5) is x * M >> 48 with M = (2^48 + 4) / 5
  // = 0x3333 * (1 + 2^16 + 2^32) + 1, exact for x below 2^46. N is never
  // negative and stays below 2^48 for every E, P, Q and orth in range.
  logic         [JointStages-1:0] joint_valid_q;
  logic         [     JobIdW-1:0] joint_job_q      [JointStages];
  dtq_joint_e                     joint_mode_q     [JointStages];
  joint_terms_t                   terms_q;
  logic         [       NumW-1:0] energy_ext;
  logic         [       NumW-1:0] psum_ext;
  logic         [       NumW-1:0] orth_ext;
  logic         [       NumW-1:0] qsum_not;
  logic                           mode_1_3;
  logic         [       NumW-1:0] num_rows         [          8];
  num_save_t                      num_tree         [          6];
  logic         [       NumW-1:0] num_d;
  logic         [       NumW-2:0] num_q            [        2:3];
  logic         [      ProdW-1:0] mul_rows         [          8];
  prod_save_t                     mul_tree         [          6];
  logic         [       MulW-1:0] mul_q;
  prod_save_t                     spread           [          2];
  logic         [    ProdFracW:0] spread_low;
  logic         [      OrthW-1:0] quot_sum_q;
  logic         [      OrthW-1:0] quot_carry_q;
  logic                           quot_low_carry_q;
  logic         [      OrthW-1:0] half_q;

  // Stage 1: the job's terms, from the accountant's result and the table
  always_ff @(posedge clk_i) begin
    if (grant_joint) begin
      terms_q.energy <= grant_result.distortion[EnergyW-1:0];
      terms_q.qsum   <= grant_result.qsum;
      terms_q.psum   <= joint_q[grant_result.job].psum;
      terms_q.orth   <= joint_q[grant_result.job].orth;
    end
    joint_job_q[0]  <= grant_result.job;
    joint_mode_q[0] <= grant_mode;
    for (int unsigned i = 1; i < JointStages; i++) begin
      joint_job_q[i]  <= joint_job_q[i-1];
      joint_mode_q[i] <= joint_mode_q[i-1];
    end
  end

  // The accountant passes results of live jobs only, and a job cancelled
  // after its result retires no sooner than eight cycles later, behind its
  // zero beat, so no job retires while its D is formed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joint_valid_q <= '0;
    end else begin
      joint_valid_q <= {joint_valid_q[JointStages-2:0], grant_joint};
    end
  end

  // Stage 2: the numerator, with -Q as ~Q + 1
  always_comb begin
    mode_1_3    = (joint_mode_q[0] != JointMode2);
    energy_ext  = NumW'(terms_q.energy);
    psum_ext    = {{(NumW - PSumW) {terms_q.psum[PSumW-1]}}, terms_q.psum};
    orth_ext    = NumW'(terms_q.orth);
    qsum_not    = ~{{(NumW - QSumW) {terms_q.qsum[QSumW-1]}}, terms_q.qsum};
    num_rows[0] = mode_1_3 ? energy_ext << 4 : energy_ext << 2;
    num_rows[1] = mode_1_3 ? energy_ext << 3 : '0;
    num_rows[2] = mode_1_3 ? energy_ext : '0;
    num_rows[3] = mode_1_3 ? orth_ext << 2 : orth_ext;
    num_rows[4] = psum_ext;
    num_rows[5] = mode_1_3 ? qsum_not << 3 : qsum_not << 2;
    num_rows[6] = mode_1_3 ? qsum_not << 1 : '0;
    num_rows[7] = mode_1_3 ? NumW'(10) : NumW'(4);
    num_tree[0] = num_carry_save(num_rows[0], num_rows[1], num_rows[2]);
    num_tree[1] = num_carry_save(num_rows[3], num_rows[4], num_rows[5]);
    num_tree[2] = num_carry_save(num_tree[0].sums, num_tree[0].carries, num_tree[1].sums);
    num_tree[3] = num_carry_save(num_tree[1].carries, num_rows[6], num_rows[7]);
    num_tree[4] = num_carry_save(num_tree[2].sums, num_tree[2].carries, num_tree[3].sums);
    num_tree[5] = num_carry_save(num_tree[4].sums, num_tree[4].carries, num_tree[3].carries);
    num_d       = num_tree[5].sums + num_tree[5].carries;
  end

  // Stage 3: x * 0x3333 from eight shifted rows
  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      mul_rows[2*i]   = ProdW'(num_q[2][NumW-2:2]) << (4 * i);
      mul_rows[2*i+1] = ProdW'(num_q[2][NumW-2:2]) << (4 * i + 1);
    end
    mul_tree[0] = prod_carry_save(mul_rows[0], mul_rows[1], mul_rows[2]);
    mul_tree[1] = prod_carry_save(mul_rows[3], mul_rows[4], mul_rows[5]);
    mul_tree[2] = prod_carry_save(mul_tree[0].sums, mul_tree[0].carries, mul_tree[1].sums);
    mul_tree[3] = prod_carry_save(mul_tree[1].carries, mul_rows[6], mul_rows[7]);
    mul_tree[4] = prod_carry_save(mul_tree[2].sums, mul_tree[2].carries, mul_tree[3].sums);
    mul_tree[5] = prod_carry_save(mul_tree[4].sums, mul_tree[4].carries, mul_tree[3].carries);
  end

  // Stage 4: times 1 + 2^16 + 2^32, plus x, and the carry out of the fraction
  always_comb begin
    spread[0] = prod_carry_save(ProdW'(mul_q), ProdW'(mul_q) << 16, ProdW'(mul_q) << 32);
    spread[1] = prod_carry_save(spread[0].sums, spread[0].carries, ProdW'(num_q[3][NumW-2:2]));
    spread_low = (ProdFracW + 1)'(spread[1].sums[ProdFracW-1:0]) +
        (ProdFracW + 1)'(spread[1].carries[ProdFracW-1:0]);
  end

  always_ff @(posedge clk_i) begin
    num_q[2]         <= num_d[NumW-2:0];
    num_q[3]         <= num_q[2];
    mul_q            <= MulW'(mul_tree[5].sums + mul_tree[5].carries);
    quot_sum_q       <= spread[1].sums[ProdFracW+:OrthW];
    quot_carry_q     <= spread[1].carries[ProdFracW+:OrthW];
    quot_low_carry_q <= spread_low[ProdFracW];
    half_q           <= num_q[3][OrthW:1];
  end

  // Stage 5: the quotient, written to the table with the result bit
  assign joint_write_job = joint_job_q[JointStages-1];
  assign joint_write = joint_valid_q[JointStages-1];
  assign joint_dist = (joint_mode_q[JointStages-1] == JointMode2) ? half_q :
      quot_sum_q + quot_carry_q + OrthW'(quot_low_carry_q);

  // ---------------------------------------------------------------------------
  // Results ready
  // ---------------------------------------------------------------------------
  // An ordinary job's result is ready as it is written, a joint job's when its
  // D is written to the table
  logic [NumJobs-1:0] result_ready_q;
  logic [NumJobs-1:0] result_set;

  always_comb begin
    result_set = '0;
    if (grant_any && !grant_joint) begin
      result_set[grant_result.job] = 1'b1;
    end
    if (joint_write) begin
      result_set[joint_write_job] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_ready_q <= '0;
    end else begin
      result_ready_q <= (result_ready_q & ~retire_clr) | result_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------
  logic         [ JobIdW-1:0] job_q;
  logic         [CreditW-1:0] credit_q;
  logic                       seek_valid;
  logic         [        3:0] seek_status;
  logic         [   TagW-1:0] seek_tag;
  dtq_joint_e                 seek_mode;
  logic                       abandon_hit;
  logic                       seek_live;
  logic                       seek_zero;
  logic                       issue;
  logic                       table_read;
  beat_side_t                 issue_side;
  logic         [  OrthW-1:0] issue_dist_q;
  table_entry_t               read_entry;
  logic                       pop;

  assign seek_valid  = job_info_i[job_q].valid;
  assign seek_status = job_info_i[job_q].status;
  assign seek_tag    = job_info_i[job_q].tag;
  assign seek_mode   = job_info_i[job_q].joint;
  assign abandon_hit = abandoned_i[job_q] || (abandon_valid_i && (abandon_job_i == job_q));
  assign seek_live   = seek_valid && !done_o[job_q] && (credit_q != CreditW'(Depth));
  assign seek_zero   = (seek_status != StatusOk) || abandon_hit;
  assign issue       = seek_live && (seek_zero || result_ready_q[job_q]);
  assign table_read  = issue && !seek_zero;

  // The joint fields of a job that reports zeros are zeroed
  always_comb begin
    issue_side.job    = job_q;
    issue_side.tag    = seek_tag;
    issue_side.status = (abandon_hit && (seek_status == StatusOk)) ? StatusCancelled : seek_status;
    issue_side.cancel = 1'b0;
    issue_side.joint  = seek_zero ? JointNone : seek_mode;
    issue_side.sat    = !seek_zero && (seek_mode != JointNone) && joint_q[job_q].sat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q    <= '0;
      credit_q <= '0;
    end else begin
      if (issue) begin
        job_q <= job_q + 1'b1;
      end
      credit_q <= credit_q + CreditW'(issue) - CreditW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      issue_dist_q <= joint_q[job_q].orth;
    end
  end

  // ---------------------------------------------------------------------------
  // Metric table
  // ---------------------------------------------------------------------------
  dtq_ram_1r1w #(
      .Depth(NumJobs),
      .Width($bits(table_entry_t))
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (grant_any),
      .waddr_i(grant_result.job),
      .wdata_i(write_entry),
      .re_i   (table_read),
      .raddr_i(job_q),
      .rdata_o(read_entry)
  );

  // ---------------------------------------------------------------------------
  // Cost pipeline
  // ---------------------------------------------------------------------------
  // J = (D << 8) + ((lambda * R) >> 16), mod 2^64. The product is split into
  // four 24x16 parts, then summed in two carry-save steps and a split add.
  logic         [    CostStages-1:0] stage_valid_q;
  beat_side_t                        stage_side_q      [    CostStages];
  logic                              stage_zero_q;
  table_entry_t                      stage_fields_q    [1:CostStages-1];
  logic         [         PartW-1:0] part_q            [             4];
  // The low 16 bits of the product are truncated away by the cost definition
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [            JW-1:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [JW-LambdaFracW-1:0] low_sum_q;
  logic         [            JW-1:0] high_sum_q;
  logic         [            JW-1:0] csa_a;
  logic         [            JW-1:0] csa_b;
  logic         [            JW-1:0] csa_c;
  logic         [            JW-1:0] csa_sum;
  logic         [            JW-1:0] csa_carry;
  logic         [          HalfJW:0] cost_low_q;
  logic         [        HalfJW-1:0] cost_sum_high_q;
  logic         [        HalfJW-1:0] cost_carry_high_q;
  logic         [            JW-1:0] cost;
  table_entry_t                      entry;

  function automatic logic cancel_hit(input logic cancel, input logic [JobIdW-1:0] side_job,
                                      input logic valid, input logic [JobIdW-1:0] job);
    return cancel || (valid && (side_job == job));
  endfunction

  // Stage 1 reads the table and puts the D of a joint job in place of E,
  // stage 2 forms the partial products
  always_comb begin
    entry = read_entry;
    if (stage_side_q[0].joint != JointNone) begin
      entry.distortion = DistW'(issue_dist_q);
    end
    if (stage_zero_q) begin
      entry = '0;
    end
  end

  assign csa_a = JW'({stage_fields_q[3].distortion, {JFracW{1'b0}}});
  assign csa_b = high_sum_q;
  assign csa_c = JW'(low_sum_q);
  assign csa_sum = csa_a ^ csa_b ^ csa_c;
  assign csa_carry = {
    (csa_a[JW-2:0] & csa_b[JW-2:0]) | (csa_a[JW-2:0] & csa_c[JW-2:0]) |
                      (csa_b[JW-2:0] & csa_c[JW-2:0]),
    1'b0
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_zero_q  <= 1'b0;
      for (int unsigned i = 0; i < CostStages; i++) begin
        stage_side_q[i] <= '0;
      end
    end else begin
      stage_valid_q   <= {stage_valid_q[CostStages-2:0], issue};
      stage_zero_q    <= !table_read;
      stage_side_q[0] <= issue_side;
      for (int unsigned i = 1; i < CostStages; i++) begin
        stage_side_q[i] <= stage_side_q[i-1];
        stage_side_q[i].cancel <= cancel_hit(
            stage_side_q[i-1].cancel, stage_side_q[i-1].job, abandon_valid_i, abandon_job_i
        );
      end
      if (issue && abandon_valid_i && (abandon_job_i == job_q)) begin
        stage_side_q[0].cancel <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_fields_q[1] <= entry;
    for (int unsigned i = 2; i < CostStages; i++) begin
      stage_fields_q[i] <= stage_fields_q[i-1];
    end

    part_q[0] <= PartW'(stage_fields_q[1].lambda[LambdaHW-1:0] *
                        stage_fields_q[1].rate[RateHW-1:0]);
    part_q[1] <= PartW'(stage_fields_q[1].lambda[LambdaW-1:LambdaHW] *
                        stage_fields_q[1].rate[RateHW-1:0]);
    part_q[2] <= PartW'(stage_fields_q[1].lambda[LambdaHW-1:0] *
                        stage_fields_q[1].rate[RateTotalW-1:RateHW]);
    part_q[3] <= PartW'(stage_fields_q[1].lambda[LambdaW-1:LambdaHW] *
                        stage_fields_q[1].rate[RateTotalW-1:RateHW]);

    low_sum_q <= low_sum[JW-1:LambdaFracW];
    high_sum_q <= JW'(part_q[2]) + {part_q[3], {(JW - PartW) {1'b0}}};

    cost_low_q <= (HalfJW + 1)'(csa_sum[HalfJW-1:0]) + (HalfJW + 1)'(csa_carry[HalfJW-1:0]);
    cost_sum_high_q <= csa_sum[JW-1:HalfJW];
    cost_carry_high_q <= csa_carry[JW-1:HalfJW];
  end

  assign low_sum = JW'(part_q[0]) + {part_q[1], {(JW - PartW) {1'b0}}};

  assign cost = {
    cost_sum_high_q + cost_carry_high_q + HalfJW'(cost_low_q[HalfJW]), cost_low_q[HalfJW-1:0]
  };

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  dtq_metric_t             push_beat;
  queue_side_t             push_side;
  logic                    push;
  dtq_metric_t             beat_q       [Depth];
  queue_side_t             side_q       [Depth];
  logic        [Depth-1:0] full_q;
  logic        [ PtrW-1:0] rd_ptr_q;
  logic        [ PtrW-1:0] wr_ptr_q;
  queue_side_t             head_side;
  logic                    head_cancel;
  logic                    head_rewrite;
  dtq_metric_t             head_beat;

  assign push = stage_valid_q[CostStages-1];

  always_comb begin
    push_side.job = stage_side_q[CostStages-1].job;
    push_side.cancel = cancel_hit(
      stage_side_q[CostStages-1].cancel,
      stage_side_q[CostStages-1].job,
      abandon_valid_i,
      abandon_job_i
    );
    push_beat = '0;
    push_beat.tag = stage_side_q[CostStages-1].tag;
    push_beat.status = stage_side_q[CostStages-1].status;
    push_beat.nonzero = stage_fields_q[CostStages-1].nonzero;
    push_beat.last_x = stage_fields_q[CostStages-1].last_x;
    push_beat.last_y = stage_fields_q[CostStages-1].last_y;
    push_beat.any_nonzero = stage_fields_q[CostStages-1].any_nonzero;
    push_beat.distortion = stage_fields_q[CostStages-1].distortion;
    push_beat.rate = stage_fields_q[CostStages-1].rate;
    push_beat.cost = cost;
    push_beat.joint = stage_side_q[CostStages-1].joint;
    push_beat.sat = stage_side_q[CostStages-1].sat;
  end

  assign head_side   = side_q[rd_ptr_q];
  assign head_cancel = head_side.cancel || (job_info_i[head_side.job].status == StatusCancelled);
  assign pop         = full_q[rd_ptr_q] && tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q   <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        side_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        side_q[i].cancel <=
            cancel_hit(side_q[i].cancel, side_q[i].job, abandon_valid_i, abandon_job_i) ||
            (job_info_i[side_q[i].job].status == StatusCancelled);
      end
      if (push) begin
        side_q[wr_ptr_q] <= push_side;
        full_q[wr_ptr_q] <= 1'b1;
        wr_ptr_q         <= (32'(wr_ptr_q) == Depth - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        full_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q         <= (32'(rd_ptr_q) == Depth - 1) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      beat_q[wr_ptr_q] <= push_beat;
    end
  end

  // A job cancelled after its beat was formed reports as cancelled. A beat
  // that already carries an error status stays as it is, because a job that
  // ends with a length error is abandoned too.
  assign head_rewrite = head_cancel && (beat_q[rd_ptr_q].status == StatusOk);

  always_comb begin
    head_beat = beat_q[rd_ptr_q];
    if (head_rewrite) begin
      head_beat        = '0;
      head_beat.tag    = beat_q[rd_ptr_q].tag;
      head_beat.status = StatusCancelled;
    end
  end

  assign tvalid_o      = full_q[rd_ptr_q];
  assign tdata_o       = head_beat;
  assign tid_o         = head_beat.tag;
  assign tlast_o       = 1'b1;
  assign present_job_o = head_side.job;

  // ---------------------------------------------------------------------------
  // Finished jobs
  // ---------------------------------------------------------------------------
  logic [NumJobs-1:0] done_set;

  always_comb begin
    done_set = '0;
    if (pop) begin
      done_set[head_side.job] = 1'b1;
    end
  end

  dtq_out_done u_done (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_i         (done_set),
      .retire_valid_i(retire_valid_i),
      .retire_job_i  (retire_job_i),
      .done_o        (done_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_HANDSHAKE(StreamHandshake, tvalid_o, tready_i, {tdata_o, tid_o, tlast_o})
  `DTQ_ASSERT_KNOWN(StreamValidKnown, tvalid_o)
  `DTQ_ASSERT(MetricFillsBeat, $bits(dtq_metric_t) == AxisW)
  `DTQ_ASSERT(CreditInRange, 32'(credit_q) <= Depth)
  `DTQ_ASSERT(NoPushWhenFull, push |-> !full_q[wr_ptr_q])
  `DTQ_ASSERT(GrantOneHot, $onehot0(grant))
  `DTQ_ASSERT(ResultOnce, (result_set & result_ready_q) == '0)
  `DTQ_ASSERT(ResultOfLiveJob, grant_any |-> job_info_i[grant_result.job].valid)
  `DTQ_ASSERT(OfferedNotCancelled, (tvalid_o && !tready_i) |=> $stable(head_rewrite))
  `DTQ_ASSERT(JointReportOnce, blk_joint_valid_i |-> !joint_written_q[blk_joint_job_i])
  `DTQ_ASSERT(JointReportNotAtRetire,
              (blk_joint_valid_i && retire_valid_i) |-> (blk_joint_job_i != retire_job_i))
  `DTQ_ASSERT(
      JointReportBeforeResult,
      (grant_joint && (job_info_i[grant_result.job].status == StatusOk)) |-> joint_written_q[grant_result.job])
  `DTQ_ASSERT(JointReportBeforeIssue,
              (issue && !seek_zero && (seek_mode != JointNone)) |-> joint_written_q[job_q])
  `DTQ_ASSERT(JointWriteApart,
              (joint_write && blk_joint_valid_i) |-> (joint_write_job != blk_joint_job_i))
  `DTQ_ASSERT(JointEnergyInRange,
              grant_joint |-> (grant_result.distortion < (DistW'(1) << EnergyW)))
  `DTQ_ASSERT(JointNumeratorNonNegative, joint_valid_q[0] |-> !num_d[NumW-1])
  `DTQ_ASSERT(
      JointDistInRange,
      (joint_valid_q[0] && (joint_mode_q[0] == JointMode2)) |-> (num_d < (NumW'(1) << (OrthW + 1))))
  for (genvar i = 0; i < JointStages; i++) begin : g_joint_stage
    `DTQ_ASSERT(NotRetired,
                (joint_valid_q[i] && retire_valid_i) |-> (joint_job_q[i] != retire_job_i))
  end
  `DTQ_COVER(JointBackToBack, joint_valid_q[0] && joint_valid_q[1])
  `DTQ_COVER(JointWriteWithReport, joint_write && blk_joint_valid_i)
  `DTQ_COVER(
      JointNegativeTerms,
      joint_valid_q[0] && terms_q.psum[PSumW-1] && !terms_q.qsum[QSumW-1] && (terms_q.qsum != '0))
  `DTQ_COVER(JointOddNumerator, joint_valid_q[1] && (joint_mode_q[1] == JointMode2) && num_q[2][0])
  `DTQ_COVER(LateCancel, pop && head_rewrite)
  `DTQ_COVER(AbandonAfterErrorBeat, pop && head_cancel && !head_rewrite)
  `DTQ_COVER(ErrorBeat, pop && (head_beat.status != StatusOk) && !head_rewrite)

endmodule
