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
  `DTQ_ASSERT(PartsAligned, cost_valid == resp_valid_o)

endmodule
