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
  function automatic logic [MsbW-1:0] msb_index(logic [IlW-1:0] value);
    msb_index = '0;
    for (int unsigned i = 0; i < IlW; i++) begin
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
  localparam int unsigned NumStages = 7;

  typedef struct packed {
    logic [JobIdW-1:0] job;
    dtq_desc_t         desc;
    logic              bank;
    logic [8:0]        dz;
  } request_t;

  typedef struct packed {
    logic [3:0]        bit_depth;
    logic [6:0]        qp;
    logic              dq;
    logic [3:0]        pq;
    logic [2:0]        mq;
    logic              gamma;
    logic [3:0]        bdq;
    logic signed [5:0] exp_e;
  } quant_t;

  typedef struct packed {
    request_t          req;
    dtq_slice_params_t slice;
    logic signed [7:0] bd_offset;
  } stage2_t;

  typedef struct packed {
    request_t   req;
    logic [3:0] bit_depth;
    logic [6:0] qp;
  } stage3_t;

  typedef struct packed {
    request_t           req;
    quant_t             quant;
    logic [3:0]         scale_idx;
    logic [3:0]         scale_q_idx;
    logic [WeightW-1:0] wmin;
  } stage4_t;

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
  } stage5_t;

  typedef struct packed {
    request_t       req;
    quant_t         quant;
    logic [KaW-1:0] ka;
    logic [IlW-1:0] il;
    logic [DsW-1:0] ds;
    logic [14:0]    r1;
  } stage6_t;

  typedef struct packed {
    request_t           req;
    quant_t             quant;
    logic [IlW-1:0]     il;
    logic [DsW-1:0]     ds;
    logic [MsbW-1:0]    il_msb;
    logic [MsbW-1:0]    ds_msb;
    logic [LambdaW-1:0] lambda;
    logic [CoefW-1:0]   zero_thr;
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
  // Stage 2: qP
  // ---------------------------------------------------------------------------
  stage2_t           s2_d;
  stage2_t           s2_q;
  logic signed [8:0] s2_chroma_qp;
  logic signed [8:0] s2_qp;
  logic        [6:0] s2_qp_prime;
  logic signed [8:0] s2_ts_min_qp;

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
    s3_d.qp        = s2_qp_prime;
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

  assign s3_qpq = s3_q.qp + 7'(s3_dq);
  assign s3_p = div6(s3_q.qp);
  assign s3_m = 3'(s3_q.qp - 7'(s3_p) * 7'd6);
  assign s3_pq = div6(s3_qpq);
  assign s3_mq = 3'(s3_qpq - 7'(s3_pq) * 7'd6);
  assign s3_size_sum = 4'(s3_q.req.desc.log2w) + 4'(s3_q.req.desc.log2h);
  assign s3_gamma = s3_size_sum[0] && !s3_ts;
  assign s3_bd = s3_ts ? 4'd10 : 4'(s3_q.bit_depth + 4'(s3_gamma) + (s3_size_sum >> 1) - 4'd5);
  assign s3_flat = s3_ts || (s3_q.req.desc.scaling_id >= 5'(NumScalingLists));
  assign s3_wmin = s3_flat ? WeightW'(16) : sl_min_i[s3_q.req.bank][s3_q.req.desc.scaling_id];

  assign lam_rd_en_o = valid_q[3];
  assign lam_rd_bank_o = s3_q.req.bank;
  assign lam_rd_idx_o = s3_q.qp;

  // ---------------------------------------------------------------------------
  // Stage 4: partial products
  // ---------------------------------------------------------------------------
  stage4_t              s4_d;
  stage4_t              s4_q;
  logic    [KappaW-1:0] s4_kappa;
  logic    [KappaW-1:0] s4_ikappa;
  logic    [   A2W-1:0] s4_a2;
  logic    [  Ia2W-1:0] s4_ia2;
  logic    [  RhoW-1:0] s4_rho;
  logic    [       6:0] s4_scale_q;

  always_comb begin
    s4_d.req             = s3_q.req;
    s4_d.quant.bit_depth = s3_q.bit_depth;
    s4_d.quant.qp        = s3_q.qp;
    s4_d.quant.dq        = s3_dq;
    s4_d.quant.pq        = s3_pq;
    s4_d.quant.mq        = s3_mq;
    s4_d.quant.gamma     = s3_gamma;
    s4_d.quant.bdq       = s3_bd + 4'(s3_dq);
    s4_d.quant.exp_e     = 6'(signed'({2'b0, s3_p})) + 6'sd4 - 6'(signed'({2'b0, s3_bd}));
    s4_d.scale_idx       = 4'(s3_gamma ? 4'd6 : 4'd0) + 4'(s3_m);
    s4_d.scale_q_idx     = 4'(s3_gamma ? 4'd6 : 4'd0) + 4'(s3_mq);
    s4_d.wmin            = s3_wmin;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      s4_q <= s4_d;
    end
  end

  assign s4_kappa   = lam_rd_data_i[63:32];
  assign s4_ikappa  = lam_rd_data_i[31:0];
  assign s4_a2      = A2Table[s4_q.scale_idx*A2W+:A2W];
  assign s4_ia2     = Ia2Table[s4_q.scale_idx*Ia2W+:Ia2W];
  assign s4_rho     = s4_q.quant.dq ? RhoTable[s4_q.scale_idx*RhoW+:RhoW] : RhoW'(1 << 14);
  assign s4_scale_q = ScaleTable[s4_q.scale_q_idx*7+:7];

  // ---------------------------------------------------------------------------
  // Stage 5: product sums, smallest reconstruction
  // ---------------------------------------------------------------------------
  stage5_t               s5_d;
  stage5_t               s5_q;
  logic        [KaW-1:0] s5_ka;
  logic        [IlW-1:0] s5_il;
  logic        [DsW-1:0] s5_ds;
  logic signed [    4:0] s5_t_shift;
  logic        [   22:0] s5_r1_wide;
  logic        [   14:0] s5_r1;

  always_comb begin
    s5_d.req   = s4_q.req;
    s5_d.quant = s4_q.quant;
    s5_d.ka_lo = s4_kappa[HalfW-1:0] * s4_a2;
    s5_d.ka_hi = s4_kappa[KappaW-1:HalfW] * s4_a2;
    s5_d.il_lo = s4_ikappa[HalfW-1:0] * s4_ia2;
    s5_d.il_hi = s4_ikappa[KappaW-1:HalfW] * s4_ia2;
    s5_d.ds_lo = s4_ikappa[HalfW-1:0] * s4_rho;
    s5_d.ds_hi = s4_ikappa[KappaW-1:HalfW] * s4_rho;
    s5_d.wa    = s4_q.wmin * s4_scale_q;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      s5_q <= s5_d;
    end
  end

  assign s5_ka      = KaW'(s5_q.ka_lo) + (KaW'(s5_q.ka_hi) << HalfW);
  assign s5_il      = IlW'(s5_q.il_lo) + (IlW'(s5_q.il_hi) << HalfW);
  assign s5_ds      = DsW'(s5_q.ds_lo) + (DsW'(s5_q.ds_hi) << HalfW);
  assign s5_t_shift = 5'(signed'({1'b0, s5_q.quant.bdq})) - 5'(signed'({1'b0, s5_q.quant.pq}));

  // R1 = (w * a << pq + 2^(bdq-1)) >> bdq, folded into one signed shift
  always_comb begin
    if (s5_t_shift > 5'sd0) begin
      s5_r1_wide = (23'(s5_q.wa) + (23'd1 << (s5_t_shift - 5'sd1))) >> s5_t_shift;
    end else begin
      s5_r1_wide = 23'(s5_q.wa) << (-s5_t_shift);
    end
    s5_r1 = (s5_r1_wide > 23'd32767) ? 15'd32767 : s5_r1_wide[14:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 6: lambda, leading ones
  // ---------------------------------------------------------------------------
  stage6_t                   s6_d;
  stage6_t                   s6_q;
  logic signed [        6:0] s6_lam_shift;
  logic        [       63:0] s6_lam_wide;
  logic        [LambdaW-1:0] s6_lambda;

  always_comb begin
    s6_d.req   = s5_q.req;
    s6_d.quant = s5_q.quant;
    s6_d.ka    = s5_ka;
    s6_d.il    = s5_il;
    s6_d.ds    = s5_ds;
    s6_d.r1    = s5_r1;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      s6_q <= s6_d;
    end
  end

  // lambda = shl48(kappa * a^2, 2e - 8)
  assign s6_lam_shift = 7'(s6_q.quant.exp_e) * 7'sd2 - 7'sd8;

  always_comb begin
    if (s6_lam_shift >= 7'sd0) begin
      s6_lam_wide = 64'(s6_q.ka) << s6_lam_shift;
    end else begin
      s6_lam_wide = 64'(s6_q.ka) >> (-s6_lam_shift);
    end
    s6_lambda = (s6_lam_wide[63:LambdaW] != '0) ? '1 : s6_lam_wide[LambdaW-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 7: mantissas and response
  // ---------------------------------------------------------------------------
  stage7_t            s7_d;
  // The QP, slice start and table set of the descriptor are consumed upstream
  /* verilator lint_off UNUSEDSIGNAL */
  stage7_t            s7_q;
  /* verilator lint_on UNUSEDSIGNAL */
  quant_t             s7_quant;
  logic        [15:0] s7_il_mant;
  logic        [15:0] s7_ds_mant;
  logic signed [ 7:0] s7_il_exp;
  logic signed [ 7:0] s7_ds_exp;
  logic        [ 2:0] s7_region_w;
  logic        [ 2:0] s7_region_h;
  dtq_method_e        s7_method;

  always_comb begin
    s7_d.req      = s6_q.req;
    s7_d.quant    = s6_q.quant;
    s7_d.il       = s6_q.il;
    s7_d.ds       = s6_q.ds;
    s7_d.il_msb   = msb_index(s6_q.il);
    s7_d.ds_msb   = msb_index(IlW'(s6_q.ds));
    s7_d.lambda   = s6_lambda;
    s7_d.zero_thr = CoefW'((16'(s6_q.r1) + 16'd1) >> 1);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      s7_q <= s7_d;
    end
  end
  assign s7_quant = s7_q.quant;

  // norm16 of both products
  always_comb begin
    if (s7_q.il_msb >= MsbW'(15)) begin
      s7_il_mant = 16'(s7_q.il >> (s7_q.il_msb - MsbW'(15)));
    end else begin
      s7_il_mant = 16'(s7_q.il << (MsbW'(15) - s7_q.il_msb));
    end
    if (s7_q.ds_msb >= MsbW'(15)) begin
      s7_ds_mant = 16'(s7_q.ds >> (s7_q.ds_msb - MsbW'(15)));
    end else begin
      s7_ds_mant = 16'(s7_q.ds << (MsbW'(15) - s7_q.ds_msb));
    end
    if (s7_q.il == '0) begin
      s7_il_exp = -8'sd54 - 8'(s7_quant.exp_e) * 8'sd2;
    end else begin
      s7_il_exp = 8'(signed'({2'b0, s7_q.il_msb})) - 8'sd15 - 8'sd54 - 8'(s7_quant.exp_e) * 8'sd2;
    end
    if (s7_q.ds == '0) begin
      s7_ds_exp = -8'sd46 - 8'(s7_quant.dq) * 8'sd2;
    end else begin
      s7_ds_exp = 8'(signed'({2'b0, s7_q.ds_msb})) - 8'sd15 - 8'sd46 - 8'(s7_quant.dq) * 8'sd2;
    end
  end

  // Job header and parameters
  assign s7_region_w = (s7_q.req.desc.log2w > 3'd5) ? 3'd5 : s7_q.req.desc.log2w;
  assign s7_region_h = (s7_q.req.desc.log2h > 3'd5) ? 3'd5 : s7_q.req.desc.log2h;

  always_comb begin
    s7_method = dtq_method_e'(s7_q.req.desc.method);
    if (s7_q.req.desc.ts && ((s7_method == MethodDq) || (s7_method == MethodSdh))) begin
      s7_method = MethodRdoq;
    end
  end

  always_comb begin
    resp_o                   = '0;
    resp_o.hdr.tag           = s7_q.req.desc.tag;
    resp_o.hdr.method        = s7_method;
    resp_o.hdr.comp          = dtq_comp_e'(s7_q.req.desc.comp);
    resp_o.hdr.ts            = s7_q.req.desc.ts;
    resp_o.hdr.intra         = s7_q.req.desc.intra;
    resp_o.hdr.log2w         = s7_q.req.desc.log2w;
    resp_o.hdr.log2h         = s7_q.req.desc.log2h;
    resp_o.hdr.cgs_w         = (CgPosW + 1)'(1) << (s7_region_w - 3'd2);
    resp_o.hdr.cgs_h         = (CgPosW + 1)'(1) << (s7_region_h - 3'd2);
    resp_o.hdr.scaling_id    = s7_q.req.desc.scaling_id;
    resp_o.hdr.bank          = s7_q.req.bank;
    resp_o.q.bit_depth       = s7_quant.bit_depth;
    resp_o.q.qp_prime        = s7_quant.qp;
    resp_o.q.dq              = s7_quant.dq;
    resp_o.q.shift_p         = s7_quant.pq;
    resp_o.q.rem_m           = s7_quant.mq;
    resp_o.q.gamma           = s7_quant.gamma;
    resp_o.q.bd_shift        = s7_quant.bdq;
    resp_o.q.dz_offset       = s7_q.req.dz;
    resp_o.q.zero_thr        = s7_q.zero_thr;
    resp_o.q.lambda          = s7_q.lambda;
    resp_o.q.inv_lambda_mant = s7_il_mant;
    resp_o.q.inv_lambda_exp  = s7_il_exp;
    resp_o.q.dist_scale_mant = s7_ds_mant;
    resp_o.q.dist_scale_exp  = s7_ds_exp;
  end

  assign resp_valid_o = valid_q[NumStages];
  assign resp_job_o   = s7_q.req.job;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(RespValidKnown, resp_valid_o)
  `DTQ_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `DTQ_ASSERT(QpPrimeInRange, valid_q[3] |-> (s3_q.qp <= 7'd75))
  `DTQ_ASSERT(ShiftInRange, valid_q[5] |-> (s5_q.quant.bdq >= 4'd5))
  `DTQ_COVER(ChromaRequest, valid_q[1] && s1_chroma)
  `DTQ_COVER(LambdaSaturated, valid_q[6] && (s6_lam_wide[63:LambdaW] != '0))

endmodule
