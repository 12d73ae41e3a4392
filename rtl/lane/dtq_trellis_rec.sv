// =============================================================================
// dtq_trellis_rec.sv : survivor records and sign-hiding move rates
// =============================================================================

`include "dtq_assert.svh"

module dtq_trellis_rec
  import dtq_pkg::*;
  import dtq_tpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Abandoned job
    input logic              abandon_valid_i,
    input logic [JobIdW-1:0] abandon_job_i,

    // Decided stage from the loop
    input  logic                       stage_valid_i,
    input  logic                       stage_parity_i,
    input  logic        [  JobIdW-1:0] stage_job_i,
    input  surv_stage_t                stage_i,
    output logic        [NumSlots-1:0] busy_o,

    // Survivor stages
    output logic          surv_valid_o,
    output logic          surv_slot_o,
    output logic          surv_parity_o,
    output logic          surv_last_o,
    output dtq_surv_rec_t surv_rec_o
);

  // Rate of magnitude m under fixed classes, U8.8 bits
  function automatic logic [RateRawW-1:0] coef_rate(
      input logic [MagW:0] m, input logic sig_on, input logic [1:0][RateW-1:0] sig,
      input logic [NumGtxFlags-1:0][RateW-1:0] gtx, input logic [1:0] k);
    logic [RateRawW-1:0] r;
    r = '0;
    if (sig_on) begin
      r = RateRawW'(sig[m!='0]);
    end
    if (m != '0) begin
      r = r + RateRawW'(gtx[(m>1)?1 : 0]) + RateRawW'(256);
    end
    if (m > 1) begin
      r = r + RateRawW'(gtx[2+int'(m[0])]) + RateRawW'(gtx[(m>3)?5 : 4]);
    end
    if (m > 3) begin
      r = r + RateRawW'({dtq_rem_len(MagW'((m - (MagW + 1)'(4)) >> 1), k), 8'd0});
    end
    return r;
  endfunction

  function automatic logic signed [RateW-1:0] rate_diff(input logic [RateRawW-1:0] a,
                                                        input logic [RateRawW-1:0] b);
    logic signed [RateRawW:0] d;
    d = $signed({1'b0, a}) - $signed({1'b0, b});
    if (d > 32767) begin
      return 16'sd32767;
    end
    if (d < -32768) begin
      return -16'sd32768;
    end
    return RateW'(d);
  endfunction

  surv_stage_t              post_q;
  logic                     post_valid_q;
  logic                     post_parity_q;
  logic        [JobIdW-1:0] post_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid_q  <= 1'b0;
      post_parity_q <= 1'b0;
      post_job_q    <= '0;
    end else begin
      post_valid_q <= stage_valid_i && !(abandon_valid_i && (abandon_job_i == stage_job_i));
      if (stage_valid_i) begin
        post_parity_q <= stage_parity_i;
        post_job_q    <= stage_job_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i) begin
      post_q <= stage_i;
    end
  end

  logic [RateRawW-1:0] rate_mid;
  logic [RateRawW-1:0] rate_up;
  logic [RateRawW-1:0] rate_down;
  logic                sig_on;

  always_comb begin
    logic [MagW:0] m;
    m = {1'b0, post_q.rec.level};
    sig_on = (post_q.rec.edge_kind == EdgeCoded);
    rate_mid = coef_rate(
      m,
      sig_on,
      post_q.sig_entry[post_q.src_class.sig_class],
      post_q.gtx_entry[post_q.src_class.gtx_class],
      post_q.src_class.rice
    );
    rate_up = coef_rate(
      m + 1'b1,
      sig_on,
      post_q.sig_entry[post_q.src_class.sig_class],
      post_q.gtx_entry[post_q.src_class.gtx_class],
      post_q.src_class.rice
    );
    rate_down = coef_rate(
      (m == '0) ? '0 : m - 1'b1,
      sig_on,
      post_q.sig_entry[post_q.src_class.sig_class],
      post_q.gtx_entry[post_q.src_class.gtx_class],
      post_q.src_class.rice
    );
  end

  dtq_surv_rec_t out_rec_q;
  logic          out_valid_q;
  logic          out_slot_q;
  logic          out_parity_q;
  logic          out_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_slot_q   <= 1'b0;
      out_parity_q <= 1'b0;
      out_last_q   <= 1'b0;
    end else begin
      out_valid_q  <= post_valid_q && !(abandon_valid_i && (abandon_job_i == post_job_q));
      out_slot_q   <= post_q.slot;
      out_parity_q <= post_parity_q;
      out_last_q   <= post_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_valid_q) begin
      out_rec_q <= post_q.rec;
      if (post_q.dq) begin
        out_rec_q <= post_q.rec;
      end else if (post_q.sdh
                   && (post_q.rec.edge_kind == EdgeCoded || post_q.rec.edge_kind == EdgeFirst))
      begin
        out_rec_q.rate_up   <= rate_diff(rate_up, rate_mid);
        out_rec_q.rate_down <= (post_q.rec.level == '0) ? '0 : rate_diff(rate_down, rate_mid);
      end else begin
        out_rec_q.rate_up   <= '0;
        out_rec_q.rate_down <= '0;
      end
    end
  end

  assign surv_valid_o  = out_valid_q;
  assign surv_slot_o   = out_slot_q;
  assign surv_parity_o = out_parity_q;
  assign surv_last_o   = out_last_q;
  assign surv_rec_o    = out_rec_q;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      busy_o[s] = (post_valid_q && (post_q.slot == 1'(s))) || (out_valid_q && (out_slot_q == 1'(s)));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(SurvValidKnown, surv_valid_o)

endmodule
