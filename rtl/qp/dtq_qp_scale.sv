// =============================================================================
// dtq_qp_scale.sv : job quantizer parameters
// =============================================================================

`include "dtq_assert.svh"

module dtq_qp_scale
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job requests, fixed latency
    input  logic                   req_valid_i,
    input  logic      [JobIdW-1:0] req_job_i,
    input  dtq_desc_t              req_desc_i,
    input  logic                   req_bank_i,
    output logic                   resp_valid_o,
    output logic      [JobIdW-1:0] resp_job_o,
    output dtq_job_t               resp_o,

    // Dead-zone offsets and slice parameters
    input logic              [8:0] dz_intra_i,
    input logic              [8:0] dz_inter_i,
    input dtq_slice_params_t       slice_params_i[NumBanks],

    // Chroma QP table read
    output logic              cqp_rd_en_o,
    output logic              cqp_rd_bank_o,
    output logic              cqp_rd_comp_o,
    output logic        [6:0] cqp_rd_idx_o,
    input  logic signed [6:0] cqp_rd_data_i,
    input  logic signed [6:0] cqp_rd_joint_data_i,

    // Lambda table read
    output logic        lam_rd_en_o,
    output logic        lam_rd_bank_o,
    output logic [ 6:0] lam_rd_idx_o,
    input  logic [63:0] lam_rd_data_i,

    // Smallest weights of the scaling lists
    input logic [WeightW-1:0] sl_min_i[NumBanks][NumScalingLists]
);

  // ---------------------------------------------------------------------------
  // Constant tables
  // ---------------------------------------------------------------------------
  localparam int unsigned NumScales = 12;
  localparam int unsigned A2W = 14;
  localparam int unsigned Ia2W = 20;
  localparam int unsigned RhoW = 15;
  localparam int unsigned KappaW = 32;
  localparam int unsigned KaW = KappaW + A2W;
  localparam int unsigned IlW = KappaW + Ia2W;
  localparam int unsigned DsW = KappaW + RhoW;
  localparam int unsigned HalfW = KappaW / 2;
  localparam int unsigned MsbW = 6;
  localparam int unsigned W4ShiftW = 3;
  localparam int unsigned IlwW = IlW + W4ShiftW;
  localparam int unsigned DswW = DsW + W4ShiftW;
  localparam int unsigned JointDsW = 16 + A2W;

  function automatic int unsigned level_scale(logic [3:0] idx);
    int unsigned table_a[NumScales] = '{40, 45, 51, 57, 64, 72, 57, 64, 72, 80, 90, 102};
    return table_a[idx];
  endfunction

  function automatic logic [NumScales*7-1:0] scale_table();
    for (int unsigned i = 0; i < NumScales; i++) begin
      scale_table[i*7+:7] = 7'(level_scale(4'(i)));
    end
  endfunction

  function automatic logic [NumScales*A2W-1:0] a2_table();
    for (int unsigned i = 0; i < NumScales; i++) begin
      a2_table[i*A2W+:A2W] = A2W'(level_scale(4'(i)) * level_scale(4'(i)));
    end
  endfunction

  function automatic logic [NumScales*Ia2W-1:0] ia2_table();
    longint unsigned square;
    for (int unsigned i = 0; i < NumScales; i++) begin
      square                  = longint'(level_scale(4'(i)) * level_scale(4'(i)));
      ia2_table[i*Ia2W+:Ia2W] = Ia2W'(((64'd1 << 31) / square + 64'd1) >> 1);
    end
  endfunction

  function automatic logic [NumScales*RhoW-1:0] rho_table();
    longint unsigned num;
    longint unsigned den;
    for (int unsigned i = 0; i < NumScales; i++) begin
      num = (i % 6 == 5) ? longint'(2 * level_scale(4'(i - 5))) : longint'(level_scale(4'(i + 1)));
      den = longint'(level_scale(4'(i)));
      rho_table[i*RhoW+:RhoW] = RhoW'((((num * num) << 15) / (den * den) + 64'd1) >> 1);
    end
  endfunction

  localparam logic [NumScales*7-1:0] ScaleTable = scale_table();
  localparam logic [NumScales*A2W-1:0] A2Table = a2_table();
  localparam logic [NumScales*Ia2W-1:0] Ia2Table = ia2_table();
  localparam logic [NumScales*RhoW-1:0] RhoTable = rho_table();

  // Leading one of a nonzero value, 0 for zero
  function automatic logic [MsbW-1:0] msb_index(logic [IlwW-1:0] value);
    msb_index = '0;
    for (int unsigned i = 0; i < IlwW; i++) begin
      if (value[i]) begin
        msb_index = MsbW'(i);
      end
    end
  endfunction

  // floor(x / 6) for x below 128
  function automatic logic [3:0] div6(logic [6:0] value);
    return 4'((15'(value) * 15'd171) >> 10);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------
  localparam int unsigned NumStages = 11;

  typedef struct packed {
    logic [JobIdW-1:0] job;
    dtq_desc_t         desc;
    logic              bank;
    logic [8:0]        dz;
  } request_t;

  // qp is the step QP, exp_e the exponent of the lambda QP
  typedef struct packed {
    logic [3:0]        bit_depth;
    logic [6:0]        qp;
    logic              dq;
    logic [3:0]        pq;
    logic [2:0]        mq;
    logic              gamma;
    logic [3:0]        bdq;
    logic signed [5:0] exp_e;
    dtq_joint_e        joint;
    logic [A2W-1:0]    a2_step;
  } quant_t;

  typedef struct packed {
    request_t          req;
    dtq_slice_params_t slice;
    logic signed [7:0] bd_offset;
  } stage2_t;

  typedef struct packed {
    request_t   req;
    logic [3:0] bit_depth;
    logic [6:0] qp_step;
    logic [6:0] qp_lambda;
    dtq_joint_e joint;
  } stage3_t;

  typedef struct packed {
    request_t           req;
    quant_t             quant;
    logic [3:0]         scale_idx;
    logic [3:0]         scale_q_idx;
    logic [WeightW-1:0] wmin;
  } stage4_t;

  typedef struct packed {
    request_t           req;
    quant_t             quant;
    logic [KappaW-1:0]  kappa;
    logic [KappaW-1:0]  ikappa;
    logic [A2W-1:0]     a2;
    logic [Ia2W-1:0]    ia2;
    logic [RhoW-1:0]    rho;
    logic [6:0]         scale_q;
    logic [WeightW-1:0] wmin;
  } stage5_t;

  typedef struct packed {
    request_t              req;
    quant_t                quant;
    logic [HalfW+A2W-1:0]  ka_lo;
    logic [HalfW+A2W-1:0]  ka_hi;
    logic [HalfW+Ia2W-1:0] il_lo;
    logic [HalfW+Ia2W-1:0] il_hi;
    logic [HalfW+RhoW-1:0] ds_lo;
    logic [HalfW+RhoW-1:0] ds_hi;
    logic [WeightW+6:0]    wa;
  } stage6_t;

  typedef struct packed {
    request_t       req;
    quant_t         quant;
    logic [KaW-1:0] ka;
    logic [IlW-1:0] il;
    logic [DsW-1:0] ds;
    logic [14:0]    r1;
  } stage7_t;

  typedef struct packed {
    request_t           req;
    quant_t             quant;
    logic [IlwW-1:0]    il;
    logic [DswW-1:0]    ds;
    logic [LambdaW-1:0] lambda;
    logic [CoefW-1:0]   zero_thr;
  } stage8_t;

  typedef struct packed {
    request_t           req;
    quant_t             quant;
    logic [IlwW-1:0]    il;
    logic [DswW-1:0]    ds;
    logic [MsbW-1:0]    il_msb;
    logic [MsbW-1:0]    ds_msb;
    logic [LambdaW-1:0] lambda;
    logic [CoefW-1:0]   zero_thr;
  } stage9_t;

  typedef struct packed {
    request_t           req;
    quant_t             quant;
    logic [LambdaW-1:0] lambda;
    logic [CoefW-1:0]   zero_thr;
    logic [15:0]        il_mant;
    logic signed [7:0]  il_exp;
    logic [15:0]        ds_mant;
    logic signed [7:0]  ds_exp;
  } stage10_t;

  typedef struct packed {
    request_t            req;
    quant_t              quant;
    logic [LambdaW-1:0]  lambda;
    logic [CoefW-1:0]    zero_thr;
    logic [15:0]         il_mant;
    logic signed [7:0]   il_exp;
    logic [15:0]         ds_mant;
    logic signed [7:0]   ds_exp;
    logic [JointDsW-1:0] joint_ds;
    logic signed [8:0]   joint_ds_base;
  } stage11_t;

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
  request_t                s1_d;
  request_t                s1_q;
  dtq_slice_params_t       s1_slice;
  logic signed       [7:0] s1_bd_offset;
  logic signed       [7:0] s1_qp_clip;
  logic                    s1_chroma;

  always_comb begin
    s1_d.job  = req_job_i;
    s1_d.desc = req_desc_i;
    s1_d.bank = req_bank_i;
    s1_d.dz   = req_desc_i.intra ? dz_intra_i : dz_inter_i;
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      s1_q <= s1_d;
    end
  end

  assign s1_slice     = slice_params_i[s1_q.bank];
  assign s1_bd_offset = 8'(signed'({1'b0, s1_slice.bit_depth}) - 5'sd8) * 8'sd6;
  assign s1_chroma    = (s1_q.desc.comp == CompCb) || (s1_q.desc.comp == CompCr);

  always_comb begin
    s1_qp_clip = 8'(s1_q.desc.qp);
    if (s1_qp_clip < -s1_bd_offset) begin
      s1_qp_clip = -s1_bd_offset;
    end
    if (s1_qp_clip > 8'sd63) begin
      s1_qp_clip = 8'sd63;
    end
  end

  assign cqp_rd_en_o   = valid_q[1] && s1_chroma;
  assign cqp_rd_bank_o = s1_q.bank;
  assign cqp_rd_comp_o = (s1_q.desc.comp == CompCr);
  assign cqp_rd_idx_o  = 7'(s1_qp_clip + s1_bd_offset);

  // ---------------------------------------------------------------------------
  // Stage 2: step and lambda QPs
  // ---------------------------------------------------------------------------
  stage2_t           s2_d;
  stage2_t           s2_q;
  logic signed [8:0] s2_chroma_qp;
  logic signed [8:0] s2_qp;
  logic        [6:0] s2_qp_prime;
  logic signed [8:0] s2_joint_qp;
  logic signed [8:0] s2_ts_min_qp;
  logic              s2_chroma;
  dtq_joint_e        s2_joint;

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
    s2_qp_prime = 7'(s2_qp);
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
  stage3_t               s3_d;
  stage3_t               s3_q;
  logic                  s3_ts;
  logic                  s3_dq;
  logic    [        6:0] s3_qpq;
  logic    [        3:0] s3_p;
  logic    [        2:0] s3_m;
  logic    [        3:0] s3_pq;
  logic    [        2:0] s3_mq;
  logic                  s3_gamma;
  logic    [        3:0] s3_bd;
  logic    [        3:0] s3_size_sum;
  logic    [WeightW-1:0] s3_wmin;
  logic                  s3_flat;

  always_comb begin
    s3_d.req       = s2_q.req;
    s3_d.bit_depth = s2_q.slice.bit_depth;
    s3_d.qp_step   = (s2_joint == JointMode2) ? 7'(s2_joint_qp) : s2_qp_prime;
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
  assign s3_qpq = s3_q.qp_step + 7'(s3_dq);
  assign s3_p = div6(s3_q.qp_lambda);
  assign s3_m = 3'(s3_q.qp_lambda - 7'(s3_p) * 7'd6);
  assign s3_pq = div6(s3_qpq);
  assign s3_mq = 3'(s3_qpq - 7'(s3_pq) * 7'd6);
  assign s3_size_sum = 4'(s3_q.req.desc.log2w) + 4'(s3_q.req.desc.log2h);
  assign s3_gamma = s3_size_sum[0] && !s3_ts;
  assign s3_bd = s3_ts ? 4'd10 : 4'(s3_q.bit_depth + 4'(s3_gamma) + (s3_size_sum >> 1) - 4'd5);
  assign s3_flat = s3_ts || (s3_q.req.desc.scaling_id >= 5'(NumScalingLists));
  assign s3_wmin = s3_flat ? WeightW'(16) : sl_min_i[s3_q.req.bank][s3_q.req.desc.scaling_id];

  assign lam_rd_en_o = valid_q[3];
  assign lam_rd_bank_o = s3_q.req.bank;
  assign lam_rd_idx_o = s3_q.qp_lambda;

  // ---------------------------------------------------------------------------
  // Stage 4: lambda entry and constant tables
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
    s4_d.quant.bdq       = s3_bd + 4'(s3_dq);
    s4_d.quant.exp_e     = 6'(signed'({2'b0, s3_p})) + 6'sd4 - 6'(signed'({2'b0, s3_bd}));
    s4_d.quant.joint     = s3_q.joint;
    s4_d.quant.a2_step   = '0;
    s4_d.scale_idx       = 4'(s3_gamma ? 4'd6 : 4'd0) + 4'(s3_m);
    s4_d.scale_q_idx     = 4'(s3_gamma ? 4'd6 : 4'd0) + 4'(s3_mq);
    s4_d.wmin            = s3_wmin;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      s4_q <= s4_d;
    end
  end

  // The table store's read data is registered before the multipliers
  always_comb begin
    s5_d.req           = s4_q.req;
    s5_d.quant         = s4_q.quant;
    s5_d.quant.a2_step = A2Table[s4_q.scale_q_idx*A2W+:A2W];
    s5_d.kappa         = lam_rd_data_i[63:32];
    s5_d.ikappa        = lam_rd_data_i[31:0];
    s5_d.a2            = A2Table[s4_q.scale_idx*A2W+:A2W];
    s5_d.ia2           = Ia2Table[s4_q.scale_idx*Ia2W+:Ia2W];
    s5_d.rho           = s4_q.quant.dq ? RhoTable[s4_q.scale_idx*RhoW+:RhoW] : RhoW'(1 << 14);
    s5_d.scale_q       = ScaleTable[s4_q.scale_q_idx*7+:7];
    s5_d.wmin          = s4_q.wmin;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: partial products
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
    s6_d.ka_lo = s5_q.kappa[HalfW-1:0] * s5_q.a2;
    s6_d.ka_hi = s5_q.kappa[KappaW-1:HalfW] * s5_q.a2;
    s6_d.il_lo = s5_q.ikappa[HalfW-1:0] * s5_q.ia2;
    s6_d.il_hi = s5_q.ikappa[KappaW-1:HalfW] * s5_q.ia2;
    s6_d.ds_lo = s5_q.ikappa[HalfW-1:0] * s5_q.rho;
    s6_d.ds_hi = s5_q.ikappa[KappaW-1:HalfW] * s5_q.rho;
    s6_d.wa    = s5_q.wmin * s5_q.scale_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: product sums, smallest reconstruction
  // ---------------------------------------------------------------------------
  stage6_t               s6_q;
  stage7_t               s7_d;
  logic        [KaW-1:0] s6_ka;
  logic        [IlW-1:0] s6_il;
  logic        [DsW-1:0] s6_ds;
  logic signed [    4:0] s6_t_shift;
  logic        [   22:0] s6_r1_wide;
  logic        [   14:0] s6_r1;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      s6_q <= s6_d;
    end
  end

  assign s6_ka      = KaW'(s6_q.ka_lo) + (KaW'(s6_q.ka_hi) << HalfW);
  assign s6_il      = IlW'(s6_q.il_lo) + (IlW'(s6_q.il_hi) << HalfW);
  assign s6_ds      = DsW'(s6_q.ds_lo) + (DsW'(s6_q.ds_hi) << HalfW);
  assign s6_t_shift = 5'(signed'({1'b0, s6_q.quant.bdq})) - 5'(signed'({1'b0, s6_q.quant.pq}));

  // R1 = (w * a << pq + 2^(bdq-1)) >> bdq, folded into one signed shift
  always_comb begin
    if (s6_t_shift > 5'sd0) begin
      s6_r1_wide = (23'(s6_q.wa) + (23'd1 << (s6_t_shift - 5'sd1))) >> s6_t_shift;
    end else begin
      s6_r1_wide = 23'(s6_q.wa) << (-s6_t_shift);
    end
    s6_r1 = (s6_r1_wide > 23'd32767) ? 15'd32767 : s6_r1_wide[14:0];
  end

  always_comb begin
    s7_d.req   = s6_q.req;
    s7_d.quant = s6_q.quant;
    s7_d.ka    = s6_ka;
    s7_d.il    = s6_il;
    s7_d.ds    = s6_ds;
    s7_d.r1    = s6_r1;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: lambda, joint weight
  // ---------------------------------------------------------------------------
  stage7_t                   s7_q;
  stage8_t                   s8_d;
  logic signed [        6:0] s7_lam_shift;
  logic        [       63:0] s7_lam_wide;
  logic        [LambdaW-1:0] s7_lambda;
  logic        [   IlwW-1:0] s7_il_weighted;
  logic        [   DswW-1:0] s7_ds_weighted;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      s7_q <= s7_d;
    end
  end

  // lambda = shl48(kappa * a^2, 2e - 8)
  assign s7_lam_shift = 7'(s7_q.quant.exp_e) * 7'sd2 - 7'sd8;

  always_comb begin
    if (s7_lam_shift >= 7'sd0) begin
      s7_lam_wide = 64'(s7_q.ka) << s7_lam_shift;
    end else begin
      s7_lam_wide = 64'(s7_q.ka) >> (-s7_lam_shift);
    end
    s7_lambda = (s7_lam_wide[63:LambdaW] != '0) ? '1 : s7_lam_wide[LambdaW-1:0];
  end

  // W4 = 4w: 4 for an ordinary job, 8 for mode 2, 5 for modes 1 and 3
  always_comb begin
    unique case (s7_q.quant.joint)
      JointMode2: begin
        s7_il_weighted = IlwW'(s7_q.il) << 3;
        s7_ds_weighted = DswW'(s7_q.ds) << 3;
      end
      JointMode1, JointMode3: begin
        s7_il_weighted = (IlwW'(s7_q.il) << 2) + IlwW'(s7_q.il);
        s7_ds_weighted = (DswW'(s7_q.ds) << 2) + DswW'(s7_q.ds);
      end
      default: begin
        s7_il_weighted = IlwW'(s7_q.il) << 2;
        s7_ds_weighted = DswW'(s7_q.ds) << 2;
      end
    endcase
  end

  always_comb begin
    s8_d.req      = s7_q.req;
    s8_d.quant    = s7_q.quant;
    s8_d.il       = s7_il_weighted;
    s8_d.ds       = s7_ds_weighted;
    s8_d.lambda   = s7_lambda;
    s8_d.zero_thr = CoefW'((16'(s7_q.r1) + 16'd1) >> 1);
  end

  // ---------------------------------------------------------------------------
  // Stage 8: leading ones
  // ---------------------------------------------------------------------------
  stage8_t s8_q;
  stage9_t s9_d;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      s8_q <= s8_d;
    end
  end

  always_comb begin
    s9_d.req      = s8_q.req;
    s9_d.quant    = s8_q.quant;
    s9_d.il       = s8_q.il;
    s9_d.ds       = s8_q.ds;
    s9_d.il_msb   = msb_index(s8_q.il);
    s9_d.ds_msb   = msb_index(IlwW'(s8_q.ds));
    s9_d.lambda   = s8_q.lambda;
    s9_d.zero_thr = s8_q.zero_thr;
  end

  // ---------------------------------------------------------------------------
  // Stage 9: mantissas
  // ---------------------------------------------------------------------------
  stage9_t            s9_q;
  stage10_t           s10_d;
  quant_t             s9_quant;
  logic        [15:0] s9_il_mant;
  logic        [15:0] s9_ds_mant;
  logic signed [ 7:0] s9_il_exp;
  logic signed [ 7:0] s9_ds_exp;
  logic signed [ 7:0] s9_zero_exp;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      s9_q <= s9_d;
    end
  end
  assign s9_quant    = s9_q.quant;

  // A zero product keeps the exponent it had before the weight on an
  // ordinary job, where norm16 of zero would otherwise lose the shift of 2
  assign s9_zero_exp = (s9_quant.joint == JointNone) ? 8'sd2 : 8'sd0;

  // norm16 of both products
  always_comb begin
    if (s9_q.il_msb >= MsbW'(15)) begin
      s9_il_mant = 16'(s9_q.il >> (s9_q.il_msb - MsbW'(15)));
    end else begin
      s9_il_mant = 16'(s9_q.il << (MsbW'(15) - s9_q.il_msb));
    end
    if (s9_q.ds_msb >= MsbW'(15)) begin
      s9_ds_mant = 16'(s9_q.ds >> (s9_q.ds_msb - MsbW'(15)));
    end else begin
      s9_ds_mant = 16'(s9_q.ds << (MsbW'(15) - s9_q.ds_msb));
    end
    if (s9_q.il == '0) begin
      s9_il_exp = s9_zero_exp - 8'sd56 - 8'(s9_quant.exp_e) * 8'sd2;
    end else begin
      s9_il_exp = 8'(signed'({2'b0, s9_q.il_msb})) - 8'sd15 - 8'sd56 - 8'(s9_quant.exp_e) * 8'sd2;
    end
    if (s9_q.ds == '0) begin
      s9_ds_exp = s9_zero_exp - 8'sd48 - 8'(s9_quant.dq) * 8'sd2;
    end else begin
      s9_ds_exp = 8'(signed'({2'b0, s9_q.ds_msb})) - 8'sd15 - 8'sd48 - 8'(s9_quant.dq) * 8'sd2;
    end
  end

  always_comb begin
    s10_d.req      = s9_q.req;
    s10_d.quant    = s9_quant;
    s10_d.lambda   = s9_q.lambda;
    s10_d.zero_thr = s9_q.zero_thr;
    s10_d.il_mant  = s9_il_mant;
    s10_d.il_exp   = s9_il_exp;
    s10_d.ds_mant  = s9_ds_mant;
    s10_d.ds_exp   = s9_ds_exp;
  end

  // ---------------------------------------------------------------------------
  // Stage 10: mode 2 distortion scale product
  // ---------------------------------------------------------------------------
  stage10_t s10_q;
  stage11_t s11_d;

  always_ff @(posedge clk_i) begin
    if (valid_q[9]) begin
      s10_q <= s10_d;
    end
  end

  // Delta^2 / w^2 at the step QP times the weighted inverse lambda
  always_comb begin
    s11_d.req = s10_q.req;
    s11_d.quant = s10_q.quant;
    s11_d.lambda = s10_q.lambda;
    s11_d.zero_thr = s10_q.zero_thr;
    s11_d.il_mant = s10_q.il_mant;
    s11_d.il_exp = s10_q.il_exp;
    s11_d.ds_mant = s10_q.ds_mant;
    s11_d.ds_exp = s10_q.ds_exp;
    s11_d.joint_ds = s10_q.il_mant * s10_q.quant.a2_step;
    s11_d.joint_ds_base = 9'(s10_q.il_exp) +
        9'(signed'({1'b0, s10_q.quant.pq}) - signed'({1'b0, s10_q.quant.bdq})) * 9'sd2;
  end

  // ---------------------------------------------------------------------------
  // Stage 11: response
  // ---------------------------------------------------------------------------
  // The QP, slice start and table set of the descriptor are consumed upstream
  /* verilator lint_off UNUSEDSIGNAL */
  stage11_t               s11_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [MsbW-1:0] s11_joint_msb;
  logic        [    15:0] s11_joint_mant;
  logic signed [     7:0] s11_joint_exp;
  logic        [    15:0] s11_ds_mant;
  logic signed [     7:0] s11_ds_exp;
  logic        [     2:0] s11_region_w;
  logic        [     2:0] s11_region_h;
  dtq_method_e            s11_method;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      s11_q <= s11_d;
    end
  end

  // norm16 of the mode 2 product. The mantissa is zero or at least 2^15 and
  // the square at least 1600, so a nonzero product only shifts right.
  assign s11_joint_msb = msb_index(IlwW'(s11_q.joint_ds));

  always_comb begin
    if (s11_q.joint_ds == '0) begin
      s11_joint_mant = '0;
      s11_joint_exp  = 8'(s11_q.joint_ds_base);
    end else begin
      s11_joint_mant = 16'(s11_q.joint_ds >> (s11_joint_msb - MsbW'(15)));
      s11_joint_exp  = 8'(s11_q.joint_ds_base + 9'(signed'({3'b0, s11_joint_msb})) - 9'sd15);
    end
    if (s11_q.quant.joint == JointMode2) begin
      s11_ds_mant = s11_joint_mant;
      s11_ds_exp  = s11_joint_exp;
    end else begin
      s11_ds_mant = s11_q.ds_mant;
      s11_ds_exp  = s11_q.ds_exp;
    end
  end

  // Job header and parameters
  assign s11_region_w = (s11_q.req.desc.log2w > 3'd5) ? 3'd5 : s11_q.req.desc.log2w;
  assign s11_region_h = (s11_q.req.desc.log2h > 3'd5) ? 3'd5 : s11_q.req.desc.log2h;

  always_comb begin
    s11_method = dtq_method_e'(s11_q.req.desc.method);
    if (s11_q.req.desc.ts && ((s11_method == MethodDq) || (s11_method == MethodSdh))) begin
      s11_method = MethodRdoq;
    end
  end

  always_comb begin
    resp_o                   = '0;
    resp_o.hdr.tag           = s11_q.req.desc.tag;
    resp_o.hdr.method        = s11_method;
    resp_o.hdr.comp          = dtq_comp_e'(s11_q.req.desc.comp);
    resp_o.hdr.ts            = s11_q.req.desc.ts;
    resp_o.hdr.intra         = s11_q.req.desc.intra;
    resp_o.hdr.log2w         = s11_q.req.desc.log2w;
    resp_o.hdr.log2h         = s11_q.req.desc.log2h;
    resp_o.hdr.cgs_w         = (CgPosW + 1)'(1) << (s11_region_w - 3'd2);
    resp_o.hdr.cgs_h         = (CgPosW + 1)'(1) << (s11_region_h - 3'd2);
    resp_o.hdr.scaling_id    = s11_q.req.desc.scaling_id;
    resp_o.hdr.bank          = s11_q.req.bank;
    resp_o.hdr.joint         = dtq_joint_e'(s11_q.req.desc.joint);
    resp_o.hdr.csign         = s11_q.req.desc.csign;
    resp_o.q.bit_depth       = s11_q.quant.bit_depth;
    resp_o.q.qp_prime        = s11_q.quant.qp;
    resp_o.q.dq              = s11_q.quant.dq;
    resp_o.q.shift_p         = s11_q.quant.pq;
    resp_o.q.rem_m           = s11_q.quant.mq;
    resp_o.q.gamma           = s11_q.quant.gamma;
    resp_o.q.bd_shift        = s11_q.quant.bdq;
    resp_o.q.dz_offset       = s11_q.req.dz;
    resp_o.q.zero_thr        = s11_q.zero_thr;
    resp_o.q.lambda          = s11_q.lambda;
    resp_o.q.inv_lambda_mant = s11_q.il_mant;
    resp_o.q.inv_lambda_exp  = s11_q.il_exp;
    resp_o.q.dist_scale_mant = s11_ds_mant;
    resp_o.q.dist_scale_exp  = s11_ds_exp;
  end

  assign resp_valid_o = valid_q[NumStages];
  assign resp_job_o   = s11_q.req.job;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(RespValidKnown, resp_valid_o)
  `DTQ_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `DTQ_ASSERT(QpPrimeInRange, valid_q[3] |-> (s3_q.qp_step <= 7'd75))
  `DTQ_ASSERT(LambdaQpInRange, valid_q[3] |-> (s3_q.qp_lambda <= 7'd75))
  `DTQ_ASSERT(ShiftInRange, valid_q[5] |-> (s5_q.quant.bdq >= 4'd5))
  `DTQ_ASSERT(JointProductNormal,
              valid_q[11] && (s11_q.joint_ds != '0) |-> (s11_joint_msb >= MsbW'(15)))
  `DTQ_COVER(ChromaRequest, valid_q[1] && s1_chroma)
  `DTQ_COVER(JointStepQp, valid_q[2] && (s2_joint == JointMode2))
  `DTQ_COVER(LambdaSaturated, valid_q[7] && (s7_lam_wide[63:LambdaW] != '0))

endmodule
