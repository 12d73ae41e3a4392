// =============================================================================
// dtq_traceback_out.sv : decided beats, output FIFO and block headers
// =============================================================================

`include "dtq_assert.svh"

module dtq_traceback_out
  import dtq_pkg::*;
#(
    parameter  int unsigned OutDepth = 4,
    localparam int unsigned OutPtrW  = $clog2(OutDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Formed beat, with the path through its row pair
    input logic                                 form_i,
    input logic                                 form_zero_i,
    input logic          [     JobIdW-1:0]      form_job_i,
    input logic          [     CgIdxW-1:0]      form_cg_scan_i,
    input logic          [     CgPosW-1:0]      form_cg_x_i,
    input logic          [     CgPosW-1:0]      form_cg_y_i,
    input logic                                 form_half_i,
    input logic                                 form_last_i,
    input logic                                 form_cg_coded_i,
    input logic                                 form_dq_i,
    input dtq_surv_rec_t [TbBeatItems-1:0]      form_rec_i,
    input logic          [TbBeatItems-1:0]      form_live_i,
    input logic          [TbBeatItems-1:0][1:0] form_enter_i,
    input logic          [TbBeatItems-1:0][1:0] form_state_i,

    // Block headers, pushed at the start of a block
    input  logic         hdr_push_i,
    input  logic         hdr_unpush_i,
    input  dtq_blk_hdr_t hdr_i,
    output logic         hdr_space_o,

    // Decided beats, header with the first beat of a block
    output logic              beat_valid_o,
    input  logic              beat_ready_i,
    output dtq_decided_beat_t beat_o,
    output dtq_blk_hdr_t      hdr_o,

    // Beats in the item stage and the FIFO
    output logic               item_valid_o,
    output logic [  OutPtrW:0] out_count_o,
    output logic [NumJobs-1:0] jobs_held_o
);

  localparam int unsigned HdrDepth = 2;

  // ---------------------------------------------------------------------------
  // Item stage
  // ---------------------------------------------------------------------------
  logic                                     item_valid_q;
  dtq_decided_beat_t                        item_beat_q;
  dtq_surv_rec_t     [TbBeatItems-1:0]      item_rec_q;
  logic                                     item_zero_q;
  logic                                     item_dq_q;
  logic              [TbBeatItems-1:0]      item_live_q;
  logic              [TbBeatItems-1:0][1:0] item_enter_q;
  logic              [TbBeatItems-1:0][1:0] item_state_q;
  dtq_decided_beat_t                        out_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
    end else begin
      item_valid_q <= form_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (form_i) begin
      item_beat_q          <= '0;
      item_beat_q.job      <= form_job_i;
      item_beat_q.cg_scan  <= form_cg_scan_i;
      item_beat_q.cg_x     <= form_cg_x_i;
      item_beat_q.cg_y     <= form_cg_y_i;
      item_beat_q.half     <= form_half_i;
      item_beat_q.blk_last <= form_last_i;
      item_beat_q.cg_coded <= form_cg_coded_i;
      item_rec_q           <= form_rec_i;
      item_zero_q          <= form_zero_i;
      item_dq_q            <= form_dq_i;
      item_live_q          <= form_live_i;
      item_enter_q         <= form_enter_i;
      item_state_q         <= form_state_i;
    end
  end

  // Signed levels, negative where the exact value x is. Both signs are formed
  // ahead and the sign only selects, because its zero test arrives late.
  always_comb begin
    out_beat = item_beat_q;
    for (int i = 0; i < TbBeatItems; i++) begin
      dtq_surv_rec_t              rec;
      // The spare bits of either record and the edge kind are not read
      /* verilator lint_off UNUSEDSIGNAL */
      dtq_surv_dq_t               dq_rec;
      dtq_dq_choice_t             choice;
      /* verilator lint_on UNUSEDSIGNAL */
      logic           [      1:0] src_state;
      logic           [ MagW-1:0] base;
      logic                       step;
      logic                       dq_neg;
      logic                       scalar_neg;
      logic                       sign;
      logic           [CoefW-1:0] dq_level;
      logic           [CoefW-1:0] dq_level_neg;
      rec                    = item_rec_q[i];
      dq_rec                 = dtq_surv_dq_t'(rec);
      src_state              = item_state_q[i];
      choice                 = dq_rec.choice[item_enter_q[i]];
      base                   = dq_rec.base[src_state[1]];
      step                   = base[0] != (item_enter_q[i][1] ^ src_state[0]);
      dq_neg                 = dtq_x_negative(dq_rec.coef, dq_rec.rho);
      scalar_neg             = dtq_x_negative(rec.coef, rec.rho);
      sign                   = item_dq_q ? dq_neg : scalar_neg;
      dq_level               = CoefW'(base) + CoefW'(step);
      dq_level_neg           = ~CoefW'(base) + CoefW'(!step);
      out_beat.item[i].state = item_state_q[i];
      if (!item_zero_q) begin
        out_beat.item[i].coef   = item_dq_q ? dq_rec.coef : rec.coef;
        out_beat.item[i].rho    = item_dq_q ? dq_rec.rho : rec.rho;
        out_beat.item[i].weight = item_dq_q ? dq_rec.weight : rec.weight;
      end
      if (item_live_q[i] && item_dq_q) begin
        if (choice.nz) begin
          out_beat.item[i].level = sign ? dq_level_neg : dq_level;
        end
      end else if (item_live_q[i]) begin
        out_beat.item[i].level     = sign ? -CoefW'(rec.level) : CoefW'(rec.level);
        out_beat.item[i].qerr      = rec.qerr;
        out_beat.item[i].rate_up   = rec.rate_up;
        out_beat.item[i].rate_down = rec.rate_down;
      end
    end
  end

  assign item_valid_o = item_valid_q;

  // ---------------------------------------------------------------------------
  // Output FIFO and headers
  // ---------------------------------------------------------------------------
  dtq_decided_beat_t [OutDepth-1:0]                           out_q;
  logic              [ OutPtrW-1:0]                           out_rd_q;
  logic              [ OutPtrW-1:0]                           out_wr_q;
  logic              [   OutPtrW:0]                           out_count_q;
  logic              [HdrDepth-1:0][$bits(dtq_blk_hdr_t)-1:0] hdr_q;
  logic                                                       hdr_wr_q;
  logic                                                       hdr_rd_q;
  logic              [         1:0]                           hdr_count_q;
  logic              [ OutPtrW-1:0]                           out_rd_next;
  logic              [ OutPtrW-1:0]                           out_wr_next;
  logic                                                       out_push;
  logic                                                       out_pop;
  logic                                                       out_first;
  logic                                                       hdr_pop;

  assign out_push     = item_valid_q;
  assign beat_valid_o = (out_count_q != '0);
  assign beat_o       = out_q[out_rd_q];
  assign out_pop      = beat_valid_o && beat_ready_i;
  assign out_first    = (beat_o.cg_scan == '0) && !beat_o.half;
  assign out_count_o  = out_count_q;

  // Pointers wrap at the depth, which need not be a power of two
  assign out_rd_next  = (32'(out_rd_q) == OutDepth - 1) ? '0 : out_rd_q + 1'b1;
  assign out_wr_next  = (32'(out_wr_q) == OutDepth - 1) ? '0 : out_wr_q + 1'b1;

  // A block's header is held from its start until its first beat leaves. A
  // block abandoned before its first beat takes its header back.
  assign hdr_o        = dtq_blk_hdr_t'(hdr_q[hdr_rd_q]);
  assign hdr_pop      = out_pop && out_first;
  assign hdr_space_o  = (32'(hdr_count_q) < HdrDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rd_q    <= '0;
      out_wr_q    <= '0;
      out_count_q <= '0;
      hdr_wr_q    <= 1'b0;
      hdr_rd_q    <= 1'b0;
      hdr_count_q <= '0;
    end else begin
      if (out_push) begin
        out_wr_q <= out_wr_next;
      end
      if (out_pop) begin
        out_rd_q <= out_rd_next;
      end
      out_count_q <= out_count_q + (OutPtrW + 1)'(out_push) - (OutPtrW + 1)'(out_pop);
      if (hdr_push_i) begin
        hdr_wr_q <= !hdr_wr_q;
      end
      if (hdr_unpush_i) begin
        hdr_wr_q <= !hdr_wr_q;
      end
      if (hdr_pop) begin
        hdr_rd_q <= !hdr_rd_q;
      end
      hdr_count_q <= hdr_count_q + 2'(hdr_push_i) - 2'(hdr_pop) - 2'(hdr_unpush_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_q[out_wr_q] <= out_beat;
    end
    if (hdr_push_i) begin
      hdr_q[hdr_wr_q] <= hdr_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs held
  // ---------------------------------------------------------------------------
  always_comb begin
    jobs_held_o = '0;
    if (item_valid_q) begin
      jobs_held_o[item_beat_q.job] = 1'b1;
    end
    for (int e = 0; e < OutDepth; e++) begin
      int unsigned slot;
      slot = 32'(out_rd_q) + 32'(e);
      if (slot >= OutDepth) begin
        slot = slot - OutDepth;
      end
      if (32'(e) < 32'(out_count_q)) begin
        jobs_held_o[out_q[OutPtrW'(slot)].job] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_HANDSHAKE(BeatHandshake, beat_valid_o, beat_ready_i, beat_o)
  `DTQ_ASSERT(PointersInRange, (32'(out_rd_q) < OutDepth) && (32'(out_wr_q) < OutDepth))
  `DTQ_ASSERT(OutNoOverflow, out_push |-> (32'(out_count_q) < OutDepth) || out_pop)
  `DTQ_ASSERT(HeaderOfFirstBeat, beat_valid_o && out_first |-> hdr_count_q != '0)
  `DTQ_ASSERT(HeaderNoOverflow, hdr_push_i |-> hdr_space_o)
  `DTQ_ASSERT(UnpushHeldHeader, hdr_unpush_i |-> (hdr_count_q != '0) && !hdr_push_i)
  `DTQ_ASSERT_KNOWN(BeatValidKnown, beat_valid_o)

endmodule
