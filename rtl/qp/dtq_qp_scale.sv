// =============================================================================
// dtq_qp_scale.sv : job quantizer parameters and scaling weights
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

    // Scaling list rows, DC and minimum weights
    output logic               sl_rd_en_o,
    output logic               sl_rd_bank_o,
    output logic [        4:0] sl_rd_id_o,
    output logic [        2:0] sl_rd_row_o,
    input  logic [       63:0] sl_rd_data_i,
    input  logic [WeightW-1:0] sl_dc_i     [NumBanks][NumScalingLists],
    input  logic [WeightW-1:0] sl_min_i    [NumBanks][NumScalingLists],

    // Weight port to the CG readers
    input  logic                                     wt_req_valid_i,
    output logic                                     wt_req_ready_o,
    input  dtq_wt_req_t                              wt_req_i,
    output logic                                     wt_resp_valid_o,
    output logic        [TileCoefs-1:0][WeightW-1:0] wt_resp_o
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
      square = longint'(level_scale(4'(i)) * level_scale(4'(i)));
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
  // Stage 1: request, chroma table index
  // ---------------------------------------------------------------------------
  logic                     s1_valid_q;
  logic        [JobIdW-1:0] s1_job_q;
  dtq_desc_t                s1_desc_q;
  logic                     s1_bank_q;
  logic        [       8:0] s1_dz_q;
  logic signed [       7:0] s1_bd_offset;
  logic signed [       7:0] s1_qp_clip;
  logic                     s1_chroma;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      s1_job_q  <= req_job_i;
      s1_desc_q <= req_desc_i;
      s1_bank_q <= req_bank_i;
      s1_dz_q   <= req_desc_i.intra ? dz_intra_i : dz_inter_i;
    end
  end

  dtq_slice_params_t s1_slice;
  assign s1_slice     = slice_params_i[s1_bank_q];
  assign s1_bd_offset = 8'(signed'({1'b0, s1_slice.bit_depth}) - 5'sd8) * 8'sd6;
  assign s1_chroma    = (s1_desc_q.comp == CompCb) || (s1_desc_q.comp == CompCr);

  always_comb begin
    s1_qp_clip = 8'(s1_desc_q.qp);
    if (s1_qp_clip < -s1_bd_offset) begin
      s1_qp_clip = -s1_bd_offset;
    end
    if (s1_qp_clip > 8'sd63) begin
      s1_qp_clip = 8'sd63;
    end
  end

  assign cqp_rd_en_o   = s1_valid_q && s1_chroma;
  assign cqp_rd_bank_o = s1_bank_q;
  assign cqp_rd_comp_o = (s1_desc_q.comp == CompCr);
  assign cqp_rd_idx_o  = 7'(s1_qp_clip + s1_bd_offset);

  // ---------------------------------------------------------------------------
  // Stage 2: qP
  // ---------------------------------------------------------------------------
  logic                           s2_valid_q;
  logic              [JobIdW-1:0] s2_job_q;
  dtq_desc_t                      s2_desc_q;
  logic                           s2_bank_q;
  logic              [       8:0] s2_dz_q;
  dtq_slice_params_t              s2_slice_q;
  logic signed       [       7:0] s2_bd_offset_q;
  logic signed       [       8:0] s2_chroma_qp;
  logic signed       [       8:0] s2_qp;
  logic              [       6:0] s2_qp_prime;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_job_q       <= s1_job_q;
      s2_desc_q      <= s1_desc_q;
      s2_bank_q      <= s1_bank_q;
      s2_dz_q        <= s1_dz_q;
      s2_slice_q     <= s1_slice;
      s2_bd_offset_q <= s1_bd_offset;
    end
  end

  always_comb begin
    s2_chroma_qp = 9'(cqp_rd_data_i) + ((s2_desc_q.comp == CompCr) ?
                                        9'(s2_slice_q.cr_qp_offset) :
                                        9'(s2_slice_q.cb_qp_offset));
    if (s2_chroma_qp < -9'(s2_bd_offset_q)) begin
      s2_chroma_qp = -9'(s2_bd_offset_q);
    end
    if (s2_chroma_qp > 9'sd63) begin
      s2_chroma_qp = 9'sd63;
    end
    if ((s2_desc_q.comp == CompCb) || (s2_desc_q.comp == CompCr)) begin
      s2_qp = s2_chroma_qp + 9'(s2_bd_offset_q);
    end else begin
      s2_qp = 9'(s2_desc_q.qp) + 9'(s2_bd_offset_q);
    end
    if (s2_desc_q.ts && (s2_qp < 9'(signed'({2'b0, s2_slice_q.ts_min_qp})))) begin
      s2_qp = 9'(signed'({2'b0, s2_slice_q.ts_min_qp}));
    end
    s2_qp_prime = 7'(s2_qp);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: quantizer values, lambda read
  // ---------------------------------------------------------------------------
  logic                    s3_valid_q;
  logic      [ JobIdW-1:0] s3_job_q;
  dtq_desc_t               s3_desc_q;
  logic                    s3_bank_q;
  logic      [        8:0] s3_dz_q;
  logic      [        3:0] s3_bit_depth_q;
  logic      [        6:0] s3_qp_q;
  logic                    s3_dq;
  logic      [        6:0] s3_qpq;
  logic      [        3:0] s3_p;
  logic      [        2:0] s3_m;
  logic      [        3:0] s3_pq;
  logic      [        2:0] s3_mq;
  logic                    s3_gamma;
  logic      [        3:0] s3_bd;
  logic      [        3:0] s3_size_sum;
  logic      [WeightW-1:0] s3_wmin;
  logic                    s3_flat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_job_q       <= s2_job_q;
      s3_desc_q      <= s2_desc_q;
      s3_bank_q      <= s2_bank_q;
      s3_dz_q        <= s2_dz_q;
      s3_bit_depth_q <= s2_slice_q.bit_depth;
      s3_qp_q        <= s2_qp_prime;
    end
  end

  assign s3_dq = (s3_desc_q.method == MethodDq) && !s3_desc_q.ts;
  assign s3_qpq = s3_qp_q + 7'(s3_dq);
  assign s3_p = div6(s3_qp_q);
  assign s3_m = 3'(s3_qp_q - 7'(s3_p) * 7'd6);
  assign s3_pq = div6(s3_qpq);
  assign s3_mq = 3'(s3_qpq - 7'(s3_pq) * 7'd6);
  assign s3_size_sum = 4'(s3_desc_q.log2w) + 4'(s3_desc_q.log2h);
  assign s3_gamma = s3_size_sum[0] && !s3_desc_q.ts;
  assign s3_bd       = s3_desc_q.ts ? 4'd10 :
                       4'(s3_bit_depth_q + 4'(s3_gamma) + (s3_size_sum >> 1) - 4'd5);
  assign s3_flat = s3_desc_q.ts || (s3_desc_q.scaling_id >= 5'(NumScalingLists));
  assign s3_wmin = s3_flat ? WeightW'(16) : sl_min_i[s3_bank_q][s3_desc_q.scaling_id];

  assign lam_rd_en_o = s3_valid_q;
  assign lam_rd_bank_o = s3_bank_q;
  assign lam_rd_idx_o = s3_qp_q;

  // ---------------------------------------------------------------------------
  // Stage 4: partial products
  // ---------------------------------------------------------------------------
  logic                      s4_valid_q;
  logic        [ JobIdW-1:0] s4_job_q;
  dtq_desc_t                 s4_desc_q;
  logic                      s4_bank_q;
  logic        [        8:0] s4_dz_q;
  logic        [        3:0] s4_bit_depth_q;
  logic        [        6:0] s4_qp_q;
  logic                      s4_dq_q;
  logic        [        3:0] s4_pq_q;
  logic        [        2:0] s4_mq_q;
  logic                      s4_gamma_q;
  logic        [        3:0] s4_bdq_q;
  logic signed [        5:0] s4_exp_e_q;
  logic        [        3:0] s4_scale_idx_q;
  logic        [        3:0] s4_scale_q_idx_q;
  logic        [WeightW-1:0] s4_wmin_q;
  logic        [ KappaW-1:0] s4_kappa;
  logic        [ KappaW-1:0] s4_ikappa;
  logic        [    A2W-1:0] s4_a2;
  logic        [   Ia2W-1:0] s4_ia2;
  logic        [   RhoW-1:0] s4_rho;
  logic        [        6:0] s4_scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_job_q         <= s3_job_q;
      s4_desc_q        <= s3_desc_q;
      s4_bank_q        <= s3_bank_q;
      s4_dz_q          <= s3_dz_q;
      s4_bit_depth_q   <= s3_bit_depth_q;
      s4_qp_q          <= s3_qp_q;
      s4_dq_q          <= s3_dq;
      s4_pq_q          <= s3_pq;
      s4_mq_q          <= s3_mq;
      s4_gamma_q       <= s3_gamma;
      s4_bdq_q         <= s3_bd + 4'(s3_dq);
      s4_exp_e_q       <= 6'(signed'({2'b0, s3_p})) + 6'sd4 - 6'(signed'({2'b0, s3_bd}));
      s4_scale_idx_q   <= 4'(s3_gamma ? 4'd6 : 4'd0) + 4'(s3_m);
      s4_scale_q_idx_q <= 4'(s3_gamma ? 4'd6 : 4'd0) + 4'(s3_mq);
      s4_wmin_q        <= s3_wmin;
    end
  end

  assign s4_kappa   = lam_rd_data_i[63:32];
  assign s4_ikappa  = lam_rd_data_i[31:0];
  assign s4_a2      = A2Table[s4_scale_idx_q*A2W+:A2W];
  assign s4_ia2     = Ia2Table[s4_scale_idx_q*Ia2W+:Ia2W];
  assign s4_rho     = s4_dq_q ? RhoTable[s4_scale_idx_q*RhoW+:RhoW] : RhoW'(1 << 14);
  assign s4_scale_q = ScaleTable[s4_scale_q_idx_q*7+:7];

  // ---------------------------------------------------------------------------
  // Stage 5: product sums, smallest reconstruction
  // ---------------------------------------------------------------------------
  logic                         s5_valid_q;
  logic        [    JobIdW-1:0] s5_job_q;
  dtq_desc_t                    s5_desc_q;
  logic                         s5_bank_q;
  logic        [           8:0] s5_dz_q;
  logic        [           3:0] s5_bit_depth_q;
  logic        [           6:0] s5_qp_q;
  logic                         s5_dq_q;
  logic        [           3:0] s5_pq_q;
  logic        [           2:0] s5_mq_q;
  logic                         s5_gamma_q;
  logic        [           3:0] s5_bdq_q;
  logic signed [           5:0] s5_exp_e_q;
  logic        [ HalfW+A2W-1:0] s5_ka_lo_q;
  logic        [ HalfW+A2W-1:0] s5_ka_hi_q;
  logic        [HalfW+Ia2W-1:0] s5_il_lo_q;
  logic        [HalfW+Ia2W-1:0] s5_il_hi_q;
  logic        [HalfW+RhoW-1:0] s5_ds_lo_q;
  logic        [HalfW+RhoW-1:0] s5_ds_hi_q;
  logic        [   WeightW+6:0] s5_wa_q;
  logic        [       KaW-1:0] s5_ka;
  logic        [       IlW-1:0] s5_il;
  logic        [       DsW-1:0] s5_ds;
  logic signed [           4:0] s5_t_shift;
  logic        [          22:0] s5_r1_wide;
  logic        [          14:0] s5_r1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_job_q       <= s4_job_q;
      s5_desc_q      <= s4_desc_q;
      s5_bank_q      <= s4_bank_q;
      s5_dz_q        <= s4_dz_q;
      s5_bit_depth_q <= s4_bit_depth_q;
      s5_qp_q        <= s4_qp_q;
      s5_dq_q        <= s4_dq_q;
      s5_pq_q        <= s4_pq_q;
      s5_mq_q        <= s4_mq_q;
      s5_gamma_q     <= s4_gamma_q;
      s5_bdq_q       <= s4_bdq_q;
      s5_exp_e_q     <= s4_exp_e_q;
      s5_ka_lo_q     <= s4_kappa[HalfW-1:0] * s4_a2;
      s5_ka_hi_q     <= s4_kappa[KappaW-1:HalfW] * s4_a2;
      s5_il_lo_q     <= s4_ikappa[HalfW-1:0] * s4_ia2;
      s5_il_hi_q     <= s4_ikappa[KappaW-1:HalfW] * s4_ia2;
      s5_ds_lo_q     <= s4_ikappa[HalfW-1:0] * s4_rho;
      s5_ds_hi_q     <= s4_ikappa[KappaW-1:HalfW] * s4_rho;
      s5_wa_q        <= s4_wmin_q * s4_scale_q;
    end
  end

  assign s5_ka      = KaW'(s5_ka_lo_q) + (KaW'(s5_ka_hi_q) << HalfW);
  assign s5_il      = IlW'(s5_il_lo_q) + (IlW'(s5_il_hi_q) << HalfW);
  assign s5_ds      = DsW'(s5_ds_lo_q) + (DsW'(s5_ds_hi_q) << HalfW);
  assign s5_t_shift = 5'(signed'({1'b0, s5_bdq_q})) - 5'(signed'({1'b0, s5_pq_q}));

  // R1 = (w * a << pq + 2^(bdq-1)) >> bdq, folded into one signed shift
  always_comb begin
    if (s5_t_shift > 5'sd0) begin
      s5_r1_wide = (23'(s5_wa_q) + (23'd1 << (s5_t_shift - 5'sd1))) >> s5_t_shift;
    end else begin
      s5_r1_wide = 23'(s5_wa_q) << (-s5_t_shift);
    end
    s5_r1 = (s5_r1_wide > 23'd32767) ? 15'd32767 : s5_r1_wide[14:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 6: lambda, leading ones
  // ---------------------------------------------------------------------------
  logic                      s6_valid_q;
  logic        [ JobIdW-1:0] s6_job_q;
  dtq_desc_t                 s6_desc_q;
  logic                      s6_bank_q;
  logic        [        8:0] s6_dz_q;
  logic        [        3:0] s6_bit_depth_q;
  logic        [        6:0] s6_qp_q;
  logic                      s6_dq_q;
  logic        [        3:0] s6_pq_q;
  logic        [        2:0] s6_mq_q;
  logic                      s6_gamma_q;
  logic        [        3:0] s6_bdq_q;
  logic signed [        5:0] s6_exp_e_q;
  logic        [    KaW-1:0] s6_ka_q;
  logic        [    IlW-1:0] s6_il_q;
  logic        [    DsW-1:0] s6_ds_q;
  logic        [       14:0] s6_r1_q;
  logic signed [        6:0] s6_lam_shift;
  logic        [       63:0] s6_lam_wide;
  logic        [LambdaW-1:0] s6_lambda;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_job_q       <= s5_job_q;
      s6_desc_q      <= s5_desc_q;
      s6_bank_q      <= s5_bank_q;
      s6_dz_q        <= s5_dz_q;
      s6_bit_depth_q <= s5_bit_depth_q;
      s6_qp_q        <= s5_qp_q;
      s6_dq_q        <= s5_dq_q;
      s6_pq_q        <= s5_pq_q;
      s6_mq_q        <= s5_mq_q;
      s6_gamma_q     <= s5_gamma_q;
      s6_bdq_q       <= s5_bdq_q;
      s6_exp_e_q     <= s5_exp_e_q;
      s6_ka_q        <= s5_ka;
      s6_il_q        <= s5_il;
      s6_ds_q        <= s5_ds;
      s6_r1_q        <= s5_r1;
    end
  end

  // lambda = shl48(kappa * a^2, 2e - 8)
  assign s6_lam_shift = 7'(s6_exp_e_q) * 7'sd2 - 7'sd8;

  always_comb begin
    if (s6_lam_shift >= 7'sd0) begin
      s6_lam_wide = 64'(s6_ka_q) << s6_lam_shift;
    end else begin
      s6_lam_wide = 64'(s6_ka_q) >> (-s6_lam_shift);
    end
    s6_lambda = (s6_lam_wide[63:LambdaW] != '0) ? '1 : s6_lam_wide[LambdaW-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 7: mantissas and response
  // ---------------------------------------------------------------------------
  logic                      s7_valid_q;
  logic        [ JobIdW-1:0] s7_job_q;
  // The QP, slice start and table set of the descriptor are consumed upstream
  /* verilator lint_off UNUSEDSIGNAL */
  dtq_desc_t                 s7_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      s7_bank_q;
  logic        [        8:0] s7_dz_q;
  logic        [        3:0] s7_bit_depth_q;
  logic        [        6:0] s7_qp_q;
  logic                      s7_dq_q;
  logic        [        3:0] s7_pq_q;
  logic        [        2:0] s7_mq_q;
  logic                      s7_gamma_q;
  logic        [        3:0] s7_bdq_q;
  logic signed [        5:0] s7_exp_e_q;
  logic        [    IlW-1:0] s7_il_q;
  logic        [    DsW-1:0] s7_ds_q;
  logic        [   MsbW-1:0] s7_il_msb_q;
  logic        [   MsbW-1:0] s7_ds_msb_q;
  logic        [LambdaW-1:0] s7_lambda_q;
  logic        [  CoefW-1:0] s7_zero_thr_q;
  logic        [       15:0] s7_il_mant;
  logic        [       15:0] s7_ds_mant;
  logic signed [        7:0] s7_il_exp;
  logic signed [        7:0] s7_ds_exp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_job_q       <= s6_job_q;
      s7_desc_q      <= s6_desc_q;
      s7_bank_q      <= s6_bank_q;
      s7_dz_q        <= s6_dz_q;
      s7_bit_depth_q <= s6_bit_depth_q;
      s7_qp_q        <= s6_qp_q;
      s7_dq_q        <= s6_dq_q;
      s7_pq_q        <= s6_pq_q;
      s7_mq_q        <= s6_mq_q;
      s7_gamma_q     <= s6_gamma_q;
      s7_bdq_q       <= s6_bdq_q;
      s7_exp_e_q     <= s6_exp_e_q;
      s7_il_q        <= s6_il_q;
      s7_ds_q        <= s6_ds_q;
      s7_il_msb_q    <= msb_index(s6_il_q);
      s7_ds_msb_q    <= msb_index(IlW'(s6_ds_q));
      s7_lambda_q    <= s6_lambda;
      s7_zero_thr_q  <= CoefW'((16'(s6_r1_q) + 16'd1) >> 1);
    end
  end

  // norm16 of both products
  always_comb begin
    if (s7_il_msb_q >= MsbW'(15)) begin
      s7_il_mant = 16'(s7_il_q >> (s7_il_msb_q - MsbW'(15)));
    end else begin
      s7_il_mant = 16'(s7_il_q << (MsbW'(15) - s7_il_msb_q));
    end
    if (s7_ds_msb_q >= MsbW'(15)) begin
      s7_ds_mant = 16'(s7_ds_q >> (s7_ds_msb_q - MsbW'(15)));
    end else begin
      s7_ds_mant = 16'(s7_ds_q << (MsbW'(15) - s7_ds_msb_q));
    end
    if (s7_il_q == '0) begin
      s7_il_exp = -8'sd54 - 8'(s7_exp_e_q) * 8'sd2;
    end else begin
      s7_il_exp = 8'(signed'({2'b0, s7_il_msb_q})) - 8'sd15 - 8'sd54 - 8'(s7_exp_e_q) * 8'sd2;
    end
    if (s7_ds_q == '0) begin
      s7_ds_exp = -8'sd46 - 8'(s7_dq_q) * 8'sd2;
    end else begin
      s7_ds_exp = 8'(signed'({2'b0, s7_ds_msb_q})) - 8'sd15 - 8'sd46 - 8'(s7_dq_q) * 8'sd2;
    end
  end

  // Job header and parameters
  logic [2:0] s7_region_w;
  logic [2:0] s7_region_h;
  dtq_method_e s7_method;

  assign s7_region_w = (s7_desc_q.log2w > 3'd5) ? 3'd5 : s7_desc_q.log2w;
  assign s7_region_h = (s7_desc_q.log2h > 3'd5) ? 3'd5 : s7_desc_q.log2h;

  always_comb begin
    s7_method = dtq_method_e'(s7_desc_q.method);
    if (s7_desc_q.ts && ((s7_desc_q.method == MethodDq) || (s7_desc_q.method == MethodSdh))) begin
      s7_method = MethodRdoq;
    end
  end

  always_comb begin
    resp_o                   = '0;
    resp_o.hdr.tag           = s7_desc_q.tag;
    resp_o.hdr.method        = s7_method;
    resp_o.hdr.comp          = dtq_comp_e'(s7_desc_q.comp);
    resp_o.hdr.ts            = s7_desc_q.ts;
    resp_o.hdr.intra         = s7_desc_q.intra;
    resp_o.hdr.log2w         = s7_desc_q.log2w;
    resp_o.hdr.log2h         = s7_desc_q.log2h;
    resp_o.hdr.cgs_w         = (CgPosW + 1)'(1) << (s7_region_w - 3'd2);
    resp_o.hdr.cgs_h         = (CgPosW + 1)'(1) << (s7_region_h - 3'd2);
    resp_o.hdr.scaling_id    = s7_desc_q.scaling_id;
    resp_o.hdr.bank          = s7_bank_q;
    resp_o.q.bit_depth       = s7_bit_depth_q;
    resp_o.q.qp_prime        = s7_qp_q;
    resp_o.q.dq              = s7_dq_q;
    resp_o.q.shift_p         = s7_pq_q;
    resp_o.q.rem_m           = s7_mq_q;
    resp_o.q.gamma           = s7_gamma_q;
    resp_o.q.bd_shift        = s7_bdq_q;
    resp_o.q.dz_offset       = s7_dz_q;
    resp_o.q.zero_thr        = s7_zero_thr_q;
    resp_o.q.lambda          = s7_lambda_q;
    resp_o.q.inv_lambda_mant = s7_il_mant;
    resp_o.q.inv_lambda_exp  = s7_il_exp;
    resp_o.q.dist_scale_mant = s7_ds_mant;
    resp_o.q.dist_scale_exp  = s7_ds_exp;
  end

  assign resp_valid_o = s7_valid_q;
  assign resp_job_o   = s7_job_q;

  // ---------------------------------------------------------------------------
  // Weight port
  // ---------------------------------------------------------------------------
  dtq_qp_weights u_weights (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (wt_req_valid_i),
      .req_ready_o (wt_req_ready_o),
      .req_i       (wt_req_i),
      .resp_valid_o(wt_resp_valid_o),
      .resp_o      (wt_resp_o),
      .sl_rd_en_o  (sl_rd_en_o),
      .sl_rd_bank_o(sl_rd_bank_o),
      .sl_rd_id_o  (sl_rd_id_o),
      .sl_rd_row_o (sl_rd_row_o),
      .sl_rd_data_i(sl_rd_data_i),
      .sl_dc_i     (sl_dc_i)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(RespValidKnown, resp_valid_o)
  `DTQ_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `DTQ_ASSERT(QpPrimeInRange, s3_valid_q |-> (s3_qp_q <= 7'd75))
  `DTQ_ASSERT(ShiftInRange, s5_valid_q |-> (s5_bdq_q >= 4'd5))
  `DTQ_COVER(ChromaRequest, s1_valid_q && s1_chroma)
  `DTQ_COVER(LambdaSaturated, s6_valid_q && (s6_lam_wide[63:LambdaW] != '0))

endmodule
