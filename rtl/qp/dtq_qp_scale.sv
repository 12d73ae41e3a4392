// =============================================================================
// dtq_qp_scale.sv : job quantizer parameters
// =============================================================================

`include "dtq_assert.svh"

module dtq_qp_scale
  import dtq_pkg::*;
  import dtq_qp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job requests, fixed latency
    input  logic                       req_valid_i,
    input  logic          [JobIdW-1:0] req_job_i,
    input  dtq_desc_t                  req_desc_i,
    input  logic                       req_bank_i,
    output logic                       early_valid_o,
    output logic          [JobIdW-1:0] early_job_o,
    output dtq_qp_early_t              early_o,
    output logic                       resp_valid_o,
    output logic          [JobIdW-1:0] resp_job_o,
    output dtq_job_t                   resp_o,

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

    // Lambda table read
    output logic                    lam_rd_en_o,
    output logic                    lam_rd_bank_o,
    output logic [         QpW-1:0] lam_rd_idx_o,
    input  logic [LambdaEntryW-1:0] lam_rd_data_i,

    // Smallest weights of the scaling lists
    input logic [WeightW-1:0] sl_min_i[NumBanks][NumScalingLists]
);

  localparam int unsigned HoldStages = RespLatency - EarlyLatency;

  typedef struct packed {
    logic [JobIdW-1:0] job;
    dtq_job_t          params;
  } answer_t;

  // ---------------------------------------------------------------------------
  // QPs, quantizer values and zero threshold
  // ---------------------------------------------------------------------------
  logic                      cost_req_valid;
  qp_cost_req_t              cost_req;
  logic                      part_valid;
  logic         [JobIdW-1:0] part_job;
  dtq_job_t                  part;

  dtq_qp_step u_step (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_job_i          (req_job_i),
      .req_desc_i         (req_desc_i),
      .req_bank_i         (req_bank_i),
      .dz_intra_i         (dz_intra_i),
      .dz_inter_i         (dz_inter_i),
      .slice_params_i     (slice_params_i),
      .cqp_rd_en_o        (cqp_rd_en_o),
      .cqp_rd_bank_o      (cqp_rd_bank_o),
      .cqp_rd_comp_o      (cqp_rd_comp_o),
      .cqp_rd_idx_o       (cqp_rd_idx_o),
      .cqp_rd_data_i      (cqp_rd_data_i),
      .cqp_rd_joint_data_i(cqp_rd_joint_data_i),
      .sl_min_i           (sl_min_i),
      .cost_valid_o       (cost_req_valid),
      .cost_req_o         (cost_req),
      .part_valid_o       (part_valid),
      .part_job_o         (part_job),
      .part_o             (part)
  );

  // ---------------------------------------------------------------------------
  // Lambda and cost scales
  // ---------------------------------------------------------------------------
  logic     cost_valid;
  qp_cost_t cost;

  dtq_qp_lambda u_lambda (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cost_valid_i (cost_req_valid),
      .cost_req_i   (cost_req),
      .lam_rd_en_o  (lam_rd_en_o),
      .lam_rd_bank_o(lam_rd_bank_o),
      .lam_rd_idx_o (lam_rd_idx_o),
      .lam_rd_data_i(lam_rd_data_i),
      .cost_valid_o (cost_valid),
      .cost_o       (cost)
  );

  // ---------------------------------------------------------------------------
  // Early answer
  // ---------------------------------------------------------------------------
  assign early_valid_o    = part_valid;
  assign early_job_o      = part_job;
  assign early_o.zero_thr = part.q.zero_thr;
  assign early_o.joint    = part.hdr.joint;
  assign early_o.csign    = part.hdr.csign;

  // ---------------------------------------------------------------------------
  // Header and quantizer values held for the cost scales
  // ---------------------------------------------------------------------------
  logic    hold_valid[HoldStages+1];
  answer_t hold      [HoldStages+1];

  assign hold_valid[0]  = part_valid;
  assign hold[0].job    = part_job;
  assign hold[0].params = part;

  for (genvar k = 0; k < HoldStages; k++) begin : g_hold
    dtq_pipe_reg #(
        .T(answer_t)
    ) u_hold (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(hold_valid[k]),
        .data_i (hold[k]),
        .valid_o(hold_valid[k+1]),
        .data_o (hold[k+1])
    );
  end

  // ---------------------------------------------------------------------------
  // Full answer
  // ---------------------------------------------------------------------------
  always_comb begin
    resp_o                   = hold[HoldStages].params;
    resp_o.q.lambda          = cost.lambda;
    resp_o.q.inv_lambda_mant = cost.il_mant;
    resp_o.q.inv_lambda_exp  = cost.il_exp;
    resp_o.q.dist_scale_mant = cost.ds_mant;
    resp_o.q.dist_scale_exp  = cost.ds_exp;
  end

  assign resp_valid_o = hold_valid[HoldStages];
  assign resp_job_o   = hold[HoldStages].job;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(RespValidKnown, resp_valid_o)
  `DTQ_ASSERT_KNOWN(EarlyValidKnown, early_valid_o)
  `DTQ_ASSERT(PartsAligned, cost_valid == resp_valid_o)

  // One early answer per request, and the full answer of the same job a fixed
  // number of cycles after it, with the same announcement fields. The request
  // and early-answer histories are cleared by reset like the pipeline.
`ifndef SYNTHESIS
  logic          [EarlyLatency-1:0] req_seen_q;
  logic          [      JobIdW-1:0] req_job_q     [EarlyLatency];
  logic          [  HoldStages-1:0] early_seen_q;
  logic          [      JobIdW-1:0] early_job_q   [  HoldStages];
  dtq_qp_early_t                    early_fields_q[  HoldStages];
  dtq_qp_early_t                    resp_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_seen_q   <= '0;
      early_seen_q <= '0;
    end else begin
      req_seen_q   <= {req_seen_q[EarlyLatency-2:0], req_valid_i};
      early_seen_q <= {early_seen_q[HoldStages-2:0], early_valid_o};
    end
  end

  always_ff @(posedge clk_i) begin
    req_job_q[0]      <= req_job_i;
    early_job_q[0]    <= early_job_o;
    early_fields_q[0] <= early_o;
    for (int unsigned k = 1; k < EarlyLatency; k++) begin
      req_job_q[k] <= req_job_q[k-1];
    end
    for (int unsigned k = 1; k < HoldStages; k++) begin
      early_job_q[k]    <= early_job_q[k-1];
      early_fields_q[k] <= early_fields_q[k-1];
    end
  end

  assign resp_early.zero_thr = resp_o.q.zero_thr;
  assign resp_early.joint    = resp_o.hdr.joint;
  assign resp_early.csign    = resp_o.hdr.csign;
`endif

  `DTQ_ASSERT(EarlyOfRequest, early_valid_o == req_seen_q[EarlyLatency-1])
  `DTQ_ASSERT(EarlyJobOfRequest, early_valid_o |-> (early_job_o == req_job_q[EarlyLatency-1]))
  `DTQ_ASSERT(FullAfterEarly, resp_valid_o == early_seen_q[HoldStages-1])
  `DTQ_ASSERT(
      FullOfEarlyJob,
      resp_valid_o |-> (resp_job_o == early_job_q[HoldStages-1]) && (resp_early == early_fields_q[HoldStages-1]))

endmodule
