// =============================================================================
// dtq_qp_lambda.sv : lambda, inverse lambda and distortion scale
// =============================================================================

`include "dtq_assert.svh"

module dtq_qp_lambda
  import dtq_pkg::*;
  import dtq_qp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lambda QP and quantizer values, at stage 3
    input logic         cost_valid_i,
    input qp_cost_req_t cost_req_i,

    // Lambda table read
    output logic                    lam_rd_en_o,
    output logic                    lam_rd_bank_o,
    output logic [         QpW-1:0] lam_rd_idx_o,
    input  logic [LambdaEntryW-1:0] lam_rd_data_i,

    // Cost scales, at stage 11
    output logic     cost_valid_o,
    output qp_cost_t cost_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned FirstStage = 4;
  localparam int unsigned NumStages = RespLatency;
  localparam int unsigned KappaW = LambdaEntryW / 2;
  localparam int unsigned KaW = KappaW + A2W;
  localparam int unsigned IlW = KappaW + Ia2W;
  localparam int unsigned DsW = KappaW + RhoW;
  localparam int unsigned HalfW = KappaW / 2;
  localparam int unsigned MsbW = 6;
  localparam int unsigned W4ShiftW = 3;
  localparam int unsigned IlwW = IlW + W4ShiftW;
  localparam int unsigned DswW = DsW + W4ShiftW;
  localparam int unsigned MantW = 16;
  localparam int unsigned JointDsW = MantW + A2W;
  localparam int unsigned LamWideW = 64;

  // Leading one of a nonzero value, 0 for zero
  function automatic logic [MsbW-1:0] msb_index(logic [IlwW-1:0] value);
    msb_index = '0;
    for (int unsigned i = 0; i < IlwW; i++) begin
      if (value[i]) begin
        msb_index = MsbW'(i);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------
  // Quantizer values used past the products
  typedef struct packed {
    logic              dq;
    logic [3:0]        pq;
    logic [3:0]        bdq;
    logic signed [5:0] exp_e;
    dtq_joint_e        joint;
    logic [A2W-1:0]    a2_step;
  } scale_t;

  typedef struct packed {
    scale_t            scale;
    logic [KappaW-1:0] kappa;
    logic [KappaW-1:0] ikappa;
    logic [A2W-1:0]    a2;
    logic [Ia2W-1:0]   ia2;
    logic [RhoW-1:0]   rho;
  } stage5_t;

  typedef struct packed {
    scale_t                scale;
    logic [HalfW+A2W-1:0]  ka_lo;
    logic [HalfW+A2W-1:0]  ka_hi;
    logic [HalfW+Ia2W-1:0] il_lo;
    logic [HalfW+Ia2W-1:0] il_hi;
    logic [HalfW+RhoW-1:0] ds_lo;
    logic [HalfW+RhoW-1:0] ds_hi;
  } stage6_t;

  typedef struct packed {
    scale_t         scale;
    logic [KaW-1:0] ka;
    logic [IlW-1:0] il;
    logic [DsW-1:0] ds;
  } stage7_t;

  typedef struct packed {
    scale_t             scale;
    logic [IlwW-1:0]    il;
    logic [DswW-1:0]    ds;
    logic [LambdaW-1:0] lambda;
  } stage8_t;

  typedef struct packed {
    scale_t             scale;
    logic [IlwW-1:0]    il;
    logic [DswW-1:0]    ds;
    logic [MsbW-1:0]    il_msb;
    logic [MsbW-1:0]    ds_msb;
    logic [LambdaW-1:0] lambda;
  } stage9_t;

  typedef struct packed {
    scale_t             scale;
    logic [LambdaW-1:0] lambda;
    logic [MantW-1:0]   il_mant;
    logic signed [7:0]  il_exp;
    logic [MantW-1:0]   ds_mant;
    logic signed [7:0]  ds_exp;
  } stage10_t;

  typedef struct packed {
    dtq_joint_e          joint;
    logic [LambdaW-1:0]  lambda;
    logic [MantW-1:0]    il_mant;
    logic signed [7:0]   il_exp;
    logic [MantW-1:0]    ds_mant;
    logic signed [7:0]   ds_exp;
    logic [JointDsW-1:0] joint_ds;
    logic signed [8:0]   joint_ds_base;
  } stage11_t;

  logic [NumStages:FirstStage] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NumStages-1:FirstStage], cost_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: lambda read
  // ---------------------------------------------------------------------------
  assign lam_rd_en_o   = cost_valid_i;
  assign lam_rd_bank_o = cost_req_i.bank;
  assign lam_rd_idx_o  = cost_req_i.qp_lambda;

  // ---------------------------------------------------------------------------
  // Stage 4: lambda entry and constant tables
  // ---------------------------------------------------------------------------
  // The bank and lambda QP are used by the read alone
  /* verilator lint_off UNUSEDSIGNAL */
  qp_cost_req_t s4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  stage5_t      s5_d;

  always_ff @(posedge clk_i) begin
    if (cost_valid_i) begin
      s4_q <= cost_req_i;
    end
  end

  // The table store's read data is registered before the multipliers
  always_comb begin
    s5_d.scale.dq      = s4_q.dq;
    s5_d.scale.pq      = s4_q.pq;
    s5_d.scale.bdq     = s4_q.bdq;
    s5_d.scale.exp_e   = s4_q.exp_e;
    s5_d.scale.joint   = s4_q.joint;
    s5_d.scale.a2_step = A2Table[s4_q.scale_q_idx*A2W+:A2W];
    s5_d.kappa         = lam_rd_data_i[LambdaEntryW-1:KappaW];
    s5_d.ikappa        = lam_rd_data_i[KappaW-1:0];
    s5_d.a2            = A2Table[s4_q.scale_idx*A2W+:A2W];
    s5_d.ia2           = Ia2Table[s4_q.scale_idx*Ia2W+:Ia2W];
    s5_d.rho           = s4_q.dq ? RhoTable[s4_q.scale_idx*RhoW+:RhoW] : RhoW'(1 << 14);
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
    s6_d.scale = s5_q.scale;
    s6_d.ka_lo = s5_q.kappa[HalfW-1:0] * s5_q.a2;
    s6_d.ka_hi = s5_q.kappa[KappaW-1:HalfW] * s5_q.a2;
    s6_d.il_lo = s5_q.ikappa[HalfW-1:0] * s5_q.ia2;
    s6_d.il_hi = s5_q.ikappa[KappaW-1:HalfW] * s5_q.ia2;
    s6_d.ds_lo = s5_q.ikappa[HalfW-1:0] * s5_q.rho;
    s6_d.ds_hi = s5_q.ikappa[KappaW-1:HalfW] * s5_q.rho;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: product sums
  // ---------------------------------------------------------------------------
  stage6_t s6_q;
  stage7_t s7_d;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      s6_q <= s6_d;
    end
  end

  always_comb begin
    s7_d.scale = s6_q.scale;
    s7_d.ka    = KaW'(s6_q.ka_lo) + (KaW'(s6_q.ka_hi) << HalfW);
    s7_d.il    = IlW'(s6_q.il_lo) + (IlW'(s6_q.il_hi) << HalfW);
    s7_d.ds    = DsW'(s6_q.ds_lo) + (DsW'(s6_q.ds_hi) << HalfW);
  end

  // ---------------------------------------------------------------------------
  // Stage 7: lambda, joint weight
  // ---------------------------------------------------------------------------
  stage7_t                    s7_q;
  stage8_t                    s8_d;
  logic signed [         6:0] s7_lam_shift;
  logic        [LamWideW-1:0] s7_lam_wide;
  logic        [ LambdaW-1:0] s7_lambda;
  logic        [    IlwW-1:0] s7_il_weighted;
  logic        [    DswW-1:0] s7_ds_weighted;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      s7_q <= s7_d;
    end
  end

  // lambda = shl48(kappa * a^2, 2e - 8)
  assign s7_lam_shift = 7'(s7_q.scale.exp_e) * 7'sd2 - 7'sd8;

  always_comb begin
    if (s7_lam_shift >= 7'sd0) begin
      s7_lam_wide = LamWideW'(s7_q.ka) << s7_lam_shift;
    end else begin
      s7_lam_wide = LamWideW'(s7_q.ka) >> (-s7_lam_shift);
    end
    s7_lambda = (s7_lam_wide[LamWideW-1:LambdaW] != '0) ? '1 : s7_lam_wide[LambdaW-1:0];
  end

  // W4 = 4w: 4 for an ordinary job, 8 for mode 2, 5 for modes 1 and 3
  always_comb begin
    unique case (s7_q.scale.joint)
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
    s8_d.scale  = s7_q.scale;
    s8_d.il     = s7_il_weighted;
    s8_d.ds     = s7_ds_weighted;
    s8_d.lambda = s7_lambda;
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
    s9_d.scale  = s8_q.scale;
    s9_d.il     = s8_q.il;
    s9_d.ds     = s8_q.ds;
    s9_d.il_msb = msb_index(s8_q.il);
    s9_d.ds_msb = msb_index(IlwW'(s8_q.ds));
    s9_d.lambda = s8_q.lambda;
  end

  // ---------------------------------------------------------------------------
  // Stage 9: mantissas
  // ---------------------------------------------------------------------------
  stage9_t                 s9_q;
  stage10_t                s10_d;
  logic        [MantW-1:0] s9_il_mant;
  logic        [MantW-1:0] s9_ds_mant;
  logic signed [      7:0] s9_il_exp;
  logic signed [      7:0] s9_ds_exp;
  logic signed [      7:0] s9_zero_exp;

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      s9_q <= s9_d;
    end
  end

  // A zero product keeps the exponent it had before the weight on an
  // ordinary job, where norm16 of zero would otherwise lose the shift of 2
  assign s9_zero_exp = (s9_q.scale.joint == JointNone) ? 8'sd2 : 8'sd0;

  // norm16 of both products
  always_comb begin
    if (s9_q.il_msb >= MsbW'(15)) begin
      s9_il_mant = MantW'(s9_q.il >> (s9_q.il_msb - MsbW'(15)));
    end else begin
      s9_il_mant = MantW'(s9_q.il << (MsbW'(15) - s9_q.il_msb));
    end
    if (s9_q.ds_msb >= MsbW'(15)) begin
      s9_ds_mant = MantW'(s9_q.ds >> (s9_q.ds_msb - MsbW'(15)));
    end else begin
      s9_ds_mant = MantW'(s9_q.ds << (MsbW'(15) - s9_q.ds_msb));
    end
    if (s9_q.il == '0) begin
      s9_il_exp = s9_zero_exp - 8'sd56 - 8'(s9_q.scale.exp_e) * 8'sd2;
    end else begin
      s9_il_exp = 8'(signed'({2'b0, s9_q.il_msb})) - 8'sd15 - 8'sd56 - 8'(s9_q.scale.exp_e) * 8'sd2;
    end
    if (s9_q.ds == '0) begin
      s9_ds_exp = s9_zero_exp - 8'sd48 - 8'(s9_q.scale.dq) * 8'sd2;
    end else begin
      s9_ds_exp = 8'(signed'({2'b0, s9_q.ds_msb})) - 8'sd15 - 8'sd48 - 8'(s9_q.scale.dq) * 8'sd2;
    end
  end

  always_comb begin
    s10_d.scale   = s9_q.scale;
    s10_d.lambda  = s9_q.lambda;
    s10_d.il_mant = s9_il_mant;
    s10_d.il_exp  = s9_il_exp;
    s10_d.ds_mant = s9_ds_mant;
    s10_d.ds_exp  = s9_ds_exp;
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
    s11_d.joint = s10_q.scale.joint;
    s11_d.lambda = s10_q.lambda;
    s11_d.il_mant = s10_q.il_mant;
    s11_d.il_exp = s10_q.il_exp;
    s11_d.ds_mant = s10_q.ds_mant;
    s11_d.ds_exp = s10_q.ds_exp;
    s11_d.joint_ds = s10_q.il_mant * s10_q.scale.a2_step;
    s11_d.joint_ds_base = 9'(s10_q.il_exp) +
        9'(signed'({1'b0, s10_q.scale.pq}) - signed'({1'b0, s10_q.scale.bdq})) * 9'sd2;
  end

  // ---------------------------------------------------------------------------
  // Stage 11: cost scales
  // ---------------------------------------------------------------------------
  stage11_t                s11_q;
  logic        [ MsbW-1:0] s11_joint_msb;
  logic        [MantW-1:0] s11_joint_mant;
  logic signed [      7:0] s11_joint_exp;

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
      s11_joint_mant = MantW'(s11_q.joint_ds >> (s11_joint_msb - MsbW'(15)));
      s11_joint_exp  = 8'(s11_q.joint_ds_base + 9'(signed'({3'b0, s11_joint_msb})) - 9'sd15);
    end
  end

  always_comb begin
    cost_o.lambda  = s11_q.lambda;
    cost_o.il_mant = s11_q.il_mant;
    cost_o.il_exp  = s11_q.il_exp;
    if (s11_q.joint == JointMode2) begin
      cost_o.ds_mant = s11_joint_mant;
      cost_o.ds_exp  = s11_joint_exp;
    end else begin
      cost_o.ds_mant = s11_q.ds_mant;
      cost_o.ds_exp  = s11_q.ds_exp;
    end
  end

  assign cost_valid_o = valid_q[NumStages];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(CostValidKnown, cost_valid_o)
  `DTQ_ASSERT(LambdaQpInRange, cost_valid_i |-> (cost_req_i.qp_lambda <= QpW'(75)))
  `DTQ_ASSERT(JointProductNormal,
              valid_q[NumStages] && (s11_q.joint_ds != '0) |-> (s11_joint_msb >= MsbW'(15)))
  `DTQ_COVER(LambdaSaturated, valid_q[7] && (s7_lam_wide[LamWideW-1:LambdaW] != '0))

endmodule
