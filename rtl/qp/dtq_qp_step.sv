// =============================================================================
// dtq_qp_step.sv : job QPs, quantizer values and zero threshold
// =============================================================================

`include "dtq_assert.svh"

module dtq_qp_step
  import dtq_pkg::*;
  import dtq_qp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job requests
    input logic                   req_valid_i,
    input logic      [JobIdW-1:0] req_job_i,
    input dtq_desc_t              req_desc_i,
    input logic                   req_bank_i,

    // Dead-zone offsets and slice parameters
    input logic              [8:0] dz_intra_i,
    input logic              [8:0] dz_inter_i,
    input dtq_slice_params_t       slice_params_i[NumBanks],

    // Chroma QP table read
    output logic                  cqp_rd_en_o,
    output logic                  cqp_rd_bank_o,
    output logic                  cqp_rd_comp_o,
    output logic        [QpW-1:0] cqp_rd_idx_o,
    input  logic signed [QpW-1:0] cqp_rd_data_i,
    input  logic signed [QpW-1:0] cqp_rd_joint_data_i,

    // Smallest weights of the scaling lists
    input logic [WeightW-1:0] sl_min_i[NumBanks][NumScalingLists],

    // Lambda QP and quantizer values to the cost scales, at stage 3
    output logic         cost_valid_o,
    output qp_cost_req_t cost_req_o,

    // Job header and quantizer values, cost scales still zero, at stage 7
    output logic                  part_valid_o,
    output logic     [JobIdW-1:0] part_job_o,
    output dtq_job_t              part_o
);

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------
  localparam int unsigned NumStages = EarlyLatency;
  localparam int unsigned WeightScaleW = WeightW + ScaleW;
  localparam int unsigned R1W = 15;
  localparam int unsigned R1WideW = 23;

  // floor(x / 6) for x below 128
  function automatic logic [3:0] div6(logic [QpW-1:0] value);
    return 4'((15'(value) * 15'd171) >> 10);
  endfunction

  typedef struct packed {
    logic [JobIdW-1:0] job;
    dtq_desc_t         desc;
    logic              bank;
    logic [8:0]        dz;
  } request_t;

  // qp is the step QP
  typedef struct packed {
    logic [3:0]     bit_depth;
    logic [QpW-1:0] qp;
    logic           dq;
    logic [3:0]     pq;
    logic [2:0]     mq;
    logic           gamma;
    logic [3:0]     bdq;
  } quant_t;

  typedef struct packed {
    request_t          req;
    dtq_slice_params_t slice;
    logic signed [7:0] bd_offset;
  } stage2_t;

  typedef struct packed {
    request_t       req;
    logic [3:0]     bit_depth;
    logic [QpW-1:0] qp_step;
    logic [QpW-1:0] qp_lambda;
    dtq_joint_e     joint;
  } stage3_t;

  typedef struct packed {
    request_t             req;
    quant_t               quant;
    logic [ScaleIdxW-1:0] scale_q_idx;
    logic [WeightW-1:0]   wmin;
  } stage4_t;

  typedef struct packed {
    request_t           req;
    quant_t             quant;
    logic [ScaleW-1:0]  scale_q;
    logic [WeightW-1:0] wmin;
  } stage5_t;

  typedef struct packed {
    request_t                req;
    quant_t                  quant;
    logic [WeightScaleW-1:0] wa;
  } stage6_t;

  typedef struct packed {
    request_t       req;
    quant_t         quant;
    logic [R1W-1:0] r1;
  } stage7_t;

  logic [NumStages:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NumStages-1:1], req_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: request, chroma table index
  // ---------------------------------------------------------------------------
  // The index is formed from the request and registered, because the read
  // decodes it over every entry of the table store. The bank's slice
  // parameters cannot change under a job in flight.
  request_t                    s1_d;
  request_t                    s1_q;
  logic              [    3:0] s0_bit_depth;
  logic signed       [    7:0] s0_bd_offset;
  logic signed       [    7:0] s0_qp_clip;
  logic              [QpW-1:0] s1_cqp_idx_q;
  dtq_slice_params_t           s1_slice;
  logic signed       [    7:0] s1_bd_offset;
  logic                        s1_chroma;

  always_comb begin
    s1_d.job  = req_job_i;
    s1_d.desc = req_desc_i;
    s1_d.bank = req_bank_i;
    s1_d.dz   = req_desc_i.intra ? dz_intra_i : dz_inter_i;
  end

  assign s0_bit_depth = slice_params_i[req_bank_i].bit_depth;
  assign s0_bd_offset = 8'(signed'({1'b0, s0_bit_depth}) - 5'sd8) * 8'sd6;

  always_comb begin
    s0_qp_clip = 8'(req_desc_i.qp);
    if (s0_qp_clip < -s0_bd_offset) begin
      s0_qp_clip = -s0_bd_offset;
    end
    if (s0_qp_clip > 8'sd63) begin
      s0_qp_clip = 8'sd63;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      s1_q         <= s1_d;
      s1_cqp_idx_q <= QpW'(s0_qp_clip + s0_bd_offset);
    end
  end

  assign s1_slice      = slice_params_i[s1_q.bank];
  assign s1_bd_offset  = 8'(signed'({1'b0, s1_slice.bit_depth}) - 5'sd8) * 8'sd6;
  assign s1_chroma     = (s1_q.desc.comp == CompCb) || (s1_q.desc.comp == CompCr);

  assign cqp_rd_en_o   = valid_q[1] && s1_chroma;
  assign cqp_rd_bank_o = s1_q.bank;
  assign cqp_rd_comp_o = (s1_q.desc.comp == CompCr);
  assign cqp_rd_idx_o  = s1_cqp_idx_q;

  // ---------------------------------------------------------------------------
  // Stage 2: step and lambda QPs
  // ---------------------------------------------------------------------------
  stage2_t               s2_d;
  stage2_t               s2_q;
  logic signed [    8:0] s2_chroma_qp;
  logic signed [    8:0] s2_qp;
  logic        [QpW-1:0] s2_qp_prime;
  logic signed [    8:0] s2_joint_qp;
  logic signed [    8:0] s2_ts_min_qp;
  logic                  s2_chroma;
  dtq_joint_e            s2_joint;

  always_comb begin
    s2_d.req       = s1_q;
    s2_d.slice     = s1_slice;
    s2_d.bd_offset = s1_bd_offset;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s2_q <= s2_d;
    end
  end

  assign s2_ts_min_qp = 9'(signed'({2'b0, s2_q.slice.ts_min_qp}));
  assign s2_chroma    = (s2_q.req.desc.comp == CompCb) || (s2_q.req.desc.comp == CompCr);

  always_comb begin
    s2_chroma_qp = 9'(cqp_rd_data_i) + ((s2_q.req.desc.comp == CompCr) ?
                                        9'(s2_q.slice.cr_qp_offset) :
                                        9'(s2_q.slice.cb_qp_offset));
    if (s2_chroma_qp < -9'(s2_q.bd_offset)) begin
      s2_chroma_qp = -9'(s2_q.bd_offset);
    end
    if (s2_chroma_qp > 9'sd63) begin
      s2_chroma_qp = 9'sd63;
    end
    if ((s2_q.req.desc.comp == CompCb) || (s2_q.req.desc.comp == CompCr)) begin
      s2_qp = s2_chroma_qp + 9'(s2_q.bd_offset);
    end else begin
      s2_qp = 9'(s2_q.req.desc.qp) + 9'(s2_q.bd_offset);
    end
    if (s2_q.req.desc.ts && (s2_qp < s2_ts_min_qp)) begin
      s2_qp = s2_ts_min_qp;
    end
    s2_qp_prime = QpW'(s2_qp);
  end

  // Qp'CbCr: the table at the clipped luma QP, then the offset, then the clip
  always_comb begin
    s2_joint_qp = 9'(cqp_rd_joint_data_i) + 9'(s2_q.slice.cbcr_qp_offset);
    if (s2_joint_qp < -9'(s2_q.bd_offset)) begin
      s2_joint_qp = -9'(s2_q.bd_offset);
    end
    if (s2_joint_qp > 9'sd63) begin
      s2_joint_qp = 9'sd63;
    end
    s2_joint_qp = s2_joint_qp + 9'(s2_q.bd_offset);
    if (s2_q.req.desc.ts && (s2_joint_qp < s2_ts_min_qp)) begin
      s2_joint_qp = s2_ts_min_qp;
    end
  end

  // A joint mode on a luma job is a field error that never reaches this unit.
  // It is dropped here, because the chroma tables are not read for luma.
  assign s2_joint = s2_chroma ? dtq_joint_e'(s2_q.req.desc.joint) : JointNone;

  // ---------------------------------------------------------------------------
  // Stage 3: quantizer values, lambda read
  // ---------------------------------------------------------------------------
  stage3_t                 s3_d;
  stage3_t                 s3_q;
  logic                    s3_ts;
  logic                    s3_dq;
  logic    [      QpW-1:0] s3_qpq;
  logic    [          3:0] s3_p;
  logic    [          2:0] s3_m;
  logic    [          3:0] s3_pq;
  logic    [          2:0] s3_mq;
  logic                    s3_gamma;
  logic    [          3:0] s3_bd;
  logic    [          3:0] s3_size_sum;
  logic    [ScaleIdxW-1:0] s3_scale_base;
  logic    [  WeightW-1:0] s3_wmin;
  logic                    s3_flat;

  always_comb begin
    s3_d.req       = s2_q.req;
    s3_d.bit_depth = s2_q.slice.bit_depth;
    s3_d.qp_step   = (s2_joint == JointMode2) ? QpW'(s2_joint_qp) : s2_qp_prime;
    s3_d.qp_lambda = s2_qp_prime;
    s3_d.joint     = s2_joint;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      s3_q <= s3_d;
    end
  end

  assign s3_ts = s3_q.req.desc.ts;

  always_comb begin
    // Only the DQ flag is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    dtq_job_flags_t flags;
    /* verilator lint_on UNUSEDSIGNAL */
    flags =
        dtq_job_flags(dtq_method_e'(s3_q.req.desc.method), dtq_comp_e'(s3_q.req.desc.comp), s3_ts);
    s3_dq = flags.dq;
  end

  // p and m of the lambda QP, pq and mq of the step QP
  assign s3_qpq = s3_q.qp_step + QpW'(s3_dq);
  assign s3_p = div6(s3_q.qp_lambda);
  assign s3_m = 3'(s3_q.qp_lambda - QpW'(s3_p) * QpW'(6));
  assign s3_pq = div6(s3_qpq);
  assign s3_mq = 3'(s3_qpq - QpW'(s3_pq) * QpW'(6));
  assign s3_size_sum = 4'(s3_q.req.desc.log2w) + 4'(s3_q.req.desc.log2h);
  assign s3_gamma = s3_size_sum[0] && !s3_ts;
  assign s3_bd = s3_ts ? 4'd10 : 4'(s3_q.bit_depth + 4'(s3_gamma) + (s3_size_sum >> 1) - 4'd5);
  assign s3_scale_base = s3_gamma ? ScaleIdxW'(6) : ScaleIdxW'(0);
  assign s3_flat = s3_ts || (s3_q.req.desc.scaling_id >= 5'(NumScalingLists));
  assign s3_wmin = s3_flat ? WeightW'(16) : sl_min_i[s3_q.req.bank][s3_q.req.desc.scaling_id];

  always_comb begin
    cost_req_o.bank        = s3_q.req.bank;
    cost_req_o.qp_lambda   = s3_q.qp_lambda;
    cost_req_o.dq          = s3_dq;
    cost_req_o.pq          = s3_pq;
    cost_req_o.bdq         = s3_bd + 4'(s3_dq);
    cost_req_o.exp_e       = 6'(signed'({2'b0, s3_p})) + 6'sd4 - 6'(signed'({2'b0, s3_bd}));
    cost_req_o.joint       = s3_q.joint;
    cost_req_o.scale_idx   = s3_scale_base + ScaleIdxW'(s3_m);
    cost_req_o.scale_q_idx = s3_scale_base + ScaleIdxW'(s3_mq);
  end

  assign cost_valid_o = valid_q[3];

  // ---------------------------------------------------------------------------
  // Stage 4: level scale of the step QP
  // ---------------------------------------------------------------------------
  stage4_t s4_d;
  stage4_t s4_q;
  stage5_t s5_d;

  always_comb begin
    s4_d.req             = s3_q.req;
    s4_d.quant.bit_depth = s3_q.bit_depth;
    s4_d.quant.qp        = s3_q.qp_step;
    s4_d.quant.dq        = s3_dq;
    s4_d.quant.pq        = s3_pq;
    s4_d.quant.mq        = s3_mq;
    s4_d.quant.gamma     = s3_gamma;
    s4_d.quant.bdq       = cost_req_o.bdq;
    s4_d.scale_q_idx     = cost_req_o.scale_q_idx;
    s4_d.wmin            = s3_wmin;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      s4_q <= s4_d;
    end
  end

  always_comb begin
    s5_d.req     = s4_q.req;
    s5_d.quant   = s4_q.quant;
    s5_d.scale_q = ScaleTable[s4_q.scale_q_idx*ScaleW+:ScaleW];
    s5_d.wmin    = s4_q.wmin;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: smallest weight times level scale
  // ---------------------------------------------------------------------------
  stage5_t s5_q;
  stage6_t s6_d;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      s5_q <= s5_d;
    end
  end

  always_comb begin
    s6_d.req   = s5_q.req;
    s6_d.quant = s5_q.quant;
    s6_d.wa    = s5_q.wmin * s5_q.scale_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: smallest reconstruction
  // ---------------------------------------------------------------------------
  stage6_t                   s6_q;
  stage7_t                   s7_d;
  logic signed [        4:0] s6_t_shift;
  logic        [R1WideW-1:0] s6_r1_wide;
  logic        [    R1W-1:0] s6_r1;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      s6_q <= s6_d;
    end
  end

  assign s6_t_shift = 5'(signed'({1'b0, s6_q.quant.bdq})) - 5'(signed'({1'b0, s6_q.quant.pq}));

  // R1 = (w * a << pq + 2^(bdq-1)) >> bdq, folded into one signed shift
  always_comb begin
    if (s6_t_shift > 5'sd0) begin
      s6_r1_wide = (R1WideW'(s6_q.wa) + (R1WideW'(1) << (s6_t_shift - 5'sd1))) >> s6_t_shift;
    end else begin
      s6_r1_wide = R1WideW'(s6_q.wa) << (-s6_t_shift);
    end
    s6_r1 = (s6_r1_wide > R1WideW'(32767)) ? R1W'(32767) : s6_r1_wide[R1W-1:0];
  end

  always_comb begin
    s7_d.req   = s6_q.req;
    s7_d.quant = s6_q.quant;
    s7_d.r1    = s6_r1;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: zero threshold and job header
  // ---------------------------------------------------------------------------
  // The QP, slice start and table set of the descriptor are consumed upstream
  /* verilator lint_off UNUSEDSIGNAL */
  stage7_t           s7_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [2:0] s7_region_w;
  logic        [2:0] s7_region_h;
  dtq_method_e       s7_method;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      s7_q <= s7_d;
    end
  end

  assign s7_region_w = (s7_q.req.desc.log2w > 3'd5) ? 3'd5 : s7_q.req.desc.log2w;
  assign s7_region_h = (s7_q.req.desc.log2h > 3'd5) ? 3'd5 : s7_q.req.desc.log2h;

  always_comb begin
    s7_method = dtq_method_e'(s7_q.req.desc.method);
    if (s7_q.req.desc.ts && ((s7_method == MethodDq) || (s7_method == MethodSdh))) begin
      s7_method = MethodRdoq;
    end
  end

  always_comb begin
    part_o                = '0;
    part_o.hdr.tag        = s7_q.req.desc.tag;
    part_o.hdr.method     = s7_method;
    part_o.hdr.comp       = dtq_comp_e'(s7_q.req.desc.comp);
    part_o.hdr.ts         = s7_q.req.desc.ts;
    part_o.hdr.intra      = s7_q.req.desc.intra;
    part_o.hdr.log2w      = s7_q.req.desc.log2w;
    part_o.hdr.log2h      = s7_q.req.desc.log2h;
    part_o.hdr.cgs_w      = (CgPosW + 1)'(1) << (s7_region_w - 3'd2);
    part_o.hdr.cgs_h      = (CgPosW + 1)'(1) << (s7_region_h - 3'd2);
    part_o.hdr.scaling_id = s7_q.req.desc.scaling_id;
    part_o.hdr.bank       = s7_q.req.bank;
    part_o.hdr.joint      = dtq_joint_e'(s7_q.req.desc.joint);
    part_o.hdr.csign      = s7_q.req.desc.csign;
    part_o.q.bit_depth    = s7_q.quant.bit_depth;
    part_o.q.qp_prime     = s7_q.quant.qp;
    part_o.q.dq           = s7_q.quant.dq;
    part_o.q.shift_p      = s7_q.quant.pq;
    part_o.q.rem_m        = s7_q.quant.mq;
    part_o.q.gamma        = s7_q.quant.gamma;
    part_o.q.bd_shift     = s7_q.quant.bdq;
    part_o.q.dz_offset    = s7_q.req.dz;
    part_o.q.zero_thr     = CoefW'((16'(s7_q.r1) + 16'd1) >> 1);
  end

  assign part_valid_o = valid_q[NumStages];
  assign part_job_o   = s7_q.req.job;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `DTQ_ASSERT_KNOWN(PartValidKnown, part_valid_o)
  `DTQ_ASSERT(QpPrimeInRange, valid_q[3] |-> (s3_q.qp_step <= QpW'(75)))
  `DTQ_ASSERT(LambdaQpInRange, valid_q[3] |-> (s3_q.qp_lambda <= QpW'(75)))
  `DTQ_ASSERT(ShiftInRange, valid_q[5] |-> (s5_q.quant.bdq >= 4'd5))
  `DTQ_COVER(ChromaRequest, valid_q[1] && s1_chroma)
  `DTQ_COVER(JointStepQp, valid_q[2] && (s2_joint == JointMode2))

endmodule
