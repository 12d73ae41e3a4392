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
  localparam int unsigned OrthProdW = 96;
  localparam int unsigned OrthFracW = 48;
  localparam int unsigned OrthHalfW = OrthW - 1;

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
    logic [OrthProdW-1:0] sums;
    logic [OrthProdW-1:0] carries;
  } carry_save_t;

  function automatic carry_save_t carry_save(
      input logic [OrthProdW-1:0] a, input logic [OrthProdW-1:0] b, input logic [OrthProdW-1:0] c);
    carry_save.sums    = a ^ b ^ c;
    carry_save.carries = ((a & b) | (a & c) | (b & c)) << 1;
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
  table_entry_t                    write_entry;
  logic             [ NumJobs-1:0] result_ready_q;
  logic             [ NumJobs-1:0] result_set;
  logic             [ NumJobs-1:0] result_clr;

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

  always_comb begin
    result_set = '0;
    result_clr = '0;
    if (grant_any) begin
      result_set[grant_result.job] = 1'b1;
    end
    if (retire_valid_i) begin
      result_clr[retire_job_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_ready_q <= '0;
    end else begin
      result_ready_q <= (result_ready_q & ~result_clr) | result_set;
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
  logic                       abandon_hit;
  logic                       seek_live;
  logic                       seek_zero;
  logic                       issue;
  logic                       table_read;
  beat_side_t                 issue_side;
  logic         [  OrthW-1:0] issue_orth;
  table_entry_t               read_entry;
  logic                       pop;

  assign seek_valid  = job_info_i[job_q].valid;
  assign seek_status = job_info_i[job_q].status;
  assign seek_tag    = job_info_i[job_q].tag;
  assign abandon_hit = abandoned_i[job_q] || (abandon_valid_i && (abandon_job_i == job_q));
  assign seek_live   = seek_valid && !done_o[job_q] && (credit_q != CreditW'(Depth));
  assign seek_zero   = (seek_status != StatusOk) || abandon_hit;
  assign issue       = seek_live && (seek_zero || result_ready_q[job_q]);
  assign table_read  = issue && !seek_zero;

  // The joint fields of a job that reports zeros are zeroed, and an ordinary
  // job's block summary is not read
  always_comb begin
    issue_side.job = job_q;
    issue_side.tag = seek_tag;
    issue_side.status = (abandon_hit && (seek_status == StatusOk)) ? StatusCancelled : seek_status;
    issue_side.cancel = 1'b0;
    issue_side.joint = seek_zero ? JointNone : job_info_i[job_q].joint;
    issue_side.sat    = !seek_zero && (job_info_i[job_q].joint != JointNone) &&
        job_info_i[job_q].joint_info.sat;
    issue_orth = seek_zero ? '0 : job_info_i[job_q].joint_info.orth;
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
  logic         [         DistW-1:0] dist_q;
  logic         [         DistW-1:0] push_dist_q;

  function automatic logic cancel_hit(input logic cancel, input logic [JobIdW-1:0] side_job,
                                      input logic valid, input logic [JobIdW-1:0] job);
    return cancel || (valid && (side_job == job));
  endfunction

  // Stage 1 reads the table, stage 2 forms the partial products
  assign entry = stage_zero_q ? '0 : read_entry;

  assign csa_a = JW'({dist_q, {JFracW{1'b0}}});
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
  // Distortion of a joint job
  // ---------------------------------------------------------------------------
  // Mode 2: D = 2E + floor(orth / 2). Modes 1 and 3: D = floor((25E + 4orth)
  // / 20), which is E + floor(E / 4) + floor(orth / 5) + c with c = 1 when
  // 5(E mod 4) + 4(orth mod 5) >= 20. floor(orth / 5) is orth * M >> 48
  // with M = (2^48 + 4) / 5 = 0x3333 * (1 + 2^16 + 2^32) + 1, exact for orth
  // below 2^46. The top three fraction bits of that product give orth mod 5.
  logic        [    OrthW-1:0] orth_q           [2];
  logic        [OrthProdW-1:0] orth_rows        [8];
  carry_save_t                 orth_tree        [6];
  logic        [OrthProdW-1:0] orth_by_3333_q;
  carry_save_t                 quot_spread      [2];
  logic        [  OrthFracW:0] quot_low;
  logic        [    DistW-1:0] quot_sum_q;
  logic        [    DistW-1:0] quot_carry_q;
  logic                        quot_low_carry_q;
  logic        [          2:0] quot_frac_q;
  logic        [OrthHalfW-1:0] orth_half_q;
  logic        [          2:0] orth_mod5;
  logic                        dist_round;
  logic        [    DistW-1:0] dist_rows        [4];
  logic        [    DistW-1:0] dist_tree_sum    [2];
  logic        [    DistW-1:0] dist_tree_carry  [2];
  logic        [    DistW-1:0] dist_d;
  logic                        mode_2;
  logic                        mode_1_3;

  // Stage 1: orth * 0x3333 from eight shifted rows
  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      orth_rows[2*i]   = OrthProdW'(orth_q[0]) << (4 * i);
      orth_rows[2*i+1] = OrthProdW'(orth_q[0]) << (4 * i + 1);
    end
    orth_tree[0] = carry_save(orth_rows[0], orth_rows[1], orth_rows[2]);
    orth_tree[1] = carry_save(orth_rows[3], orth_rows[4], orth_rows[5]);
    orth_tree[2] = carry_save(orth_tree[0].sums, orth_tree[0].carries, orth_tree[1].sums);
    orth_tree[3] = carry_save(orth_tree[1].carries, orth_rows[6], orth_rows[7]);
    orth_tree[4] = carry_save(orth_tree[2].sums, orth_tree[2].carries, orth_tree[3].sums);
    orth_tree[5] = carry_save(orth_tree[4].sums, orth_tree[4].carries, orth_tree[3].carries);
  end

  // Stage 2: times 1 + 2^16 + 2^32, plus orth, and the carry out of the fraction
  always_comb begin
    quot_spread[0] = carry_save(orth_by_3333_q, orth_by_3333_q << 16, orth_by_3333_q << 32);
    quot_spread[1] = carry_save(quot_spread[0].sums, quot_spread[0].carries, OrthProdW'(orth_q[1]));
    quot_low = (OrthFracW + 1)'(quot_spread[1].sums[OrthFracW-1:0]) +
        (OrthFracW + 1)'(quot_spread[1].carries[OrthFracW-1:0]);
  end

  always_ff @(posedge clk_i) begin
    orth_q[0]        <= issue_orth;
    orth_q[1]        <= orth_q[0];
    orth_by_3333_q   <= orth_tree[5].sums + orth_tree[5].carries;
    quot_sum_q       <= quot_spread[1].sums[OrthFracW+:DistW];
    quot_carry_q     <= quot_spread[1].carries[OrthFracW+:DistW];
    quot_low_carry_q <= quot_low[OrthFracW];
    quot_frac_q      <= quot_low[OrthFracW-1-:3];
    orth_half_q      <= orth_q[1][OrthW-1:1];
    dist_q           <= dist_d;
    push_dist_q      <= dist_q;
  end

  // orth mod 5: the fraction of orth / 5 lies within 1/20 above (orth mod 5) / 5
  always_comb begin
    unique case (quot_frac_q)
      3'd0:       orth_mod5 = 3'd0;
      3'd1:       orth_mod5 = 3'd1;
      3'd3:       orth_mod5 = 3'd2;
      3'd4, 3'd5: orth_mod5 = 3'd3;
      default:    orth_mod5 = 3'd4;
    endcase
  end

  assign mode_2 = (stage_side_q[2].joint == JointMode2);
  assign mode_1_3 = (stage_side_q[2].joint == JointMode1) || (stage_side_q[2].joint == JointMode3);
  assign dist_round = (5'(stage_fields_q[2].distortion[1:0]) * 5'd5 + 5'(orth_mod5) * 5'd4) >=
      5'd20;

  // Stage 3: the rows of D, summed in two carry-save steps and one add
  always_comb begin
    dist_rows[0] = mode_2 ? (stage_fields_q[2].distortion << 1) : stage_fields_q[2].distortion;
    dist_rows[1] = '0;
    dist_rows[2] = '0;
    dist_rows[3] = '0;
    if (mode_2) begin
      dist_rows[1] = DistW'(orth_half_q);
    end else if (mode_1_3) begin
      dist_rows[1] = stage_fields_q[2].distortion >> 2;
      dist_rows[2] = quot_sum_q;
      dist_rows[3] = quot_carry_q;
    end
    dist_tree_sum[0] = dist_rows[0] ^ dist_rows[1] ^ dist_rows[2];
    dist_tree_carry[0] = (((dist_rows[0] & dist_rows[1]) | (dist_rows[0] & dist_rows[2]) |
                           (dist_rows[1] & dist_rows[2])) << 1) | DistW'(mode_1_3 && quot_low_carry_q);
    dist_tree_sum[1] = dist_tree_sum[0] ^ dist_tree_carry[0] ^ dist_rows[3];
    dist_tree_carry[1] = (((dist_tree_sum[0] & dist_tree_carry[0]) |
                           (dist_tree_sum[0] & dist_rows[3]) |
                           (dist_tree_carry[0] & dist_rows[3])) << 1) | DistW'(mode_1_3 && dist_round);
    dist_d = dist_tree_sum[1] + dist_tree_carry[1];
  end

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
    push_beat.distortion = push_dist_q;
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
  `DTQ_ASSERT(
      JointDistInRange,
      stage_valid_q[2] && (stage_side_q[2].joint != JointNone) |-> (stage_fields_q[2].distortion < (DistW'(1) << 42)))
  `DTQ_COVER(JointRoundUp, stage_valid_q[2] && mode_1_3 && dist_round)
  `DTQ_COVER(JointOddOrth,
             stage_valid_q[1] && (stage_side_q[1].joint == JointMode2) && orth_q[1][0])
  `DTQ_COVER(LateCancel, pop && head_rewrite)
  `DTQ_COVER(AbandonAfterErrorBeat, pop && head_cancel && !head_rewrite)
  `DTQ_COVER(ErrorBeat, pop && (head_beat.status != StatusOk) && !head_rewrite)

endmodule
