// =============================================================================
// dtq_desc_check.sv : descriptor validation and table-set binding
// =============================================================================

`include "dtq_assert.svh"

module dtq_desc_check
  import dtq_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               desc_valid_i,
    // The intra flag plays no part in validation
    /* verilator lint_off UNUSEDSIGNAL */
    input  dtq_desc_t                          desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [   NumJobs-1:0] ring_valid_i,
    input  logic              [      TagW-1:0] ring_tag_i    [ NumJobs],
    input  dtq_bank_state_t                    bank_state_i  [NumBanks],
    input  dtq_slice_params_t                  slice_params_i[NumBanks],
    input  logic                               active_bank_i,
    output logic                               wait_o,
    output logic                               bank_o,
    output logic                               swap_o,
    output dtq_status_e                        status_o,
    output logic              [      CgPosW:0] cgs_w_o,
    output logic              [      CgPosW:0] cgs_h_o,
    output logic              [      CgIdxW:0] tiles_o,
    output logic              [PageCountW-1:0] pages_o
);

  localparam int unsigned QpSumW = 9;

  logic                      other_bank;
  logic                      hit_active;
  logic                      hit_other;
  logic                      table_bad;
  logic                      size_bad;
  logic                      field_bad;
  logic                      qp_bad;
  logic                      dup_bad;
  logic                      chroma;
  logic                      wide_w;
  logic                      wide_h;
  logic        [        3:0] bit_depth;
  logic signed [ QpSumW-1:0] qp_sum;
  logic        [NumJobs-1:0] tag_hit;
  logic        [        1:0] shift_w;
  logic        [        1:0] shift_h;

  // ---------------------------------------------------------------------------
  // Table-set binding
  // ---------------------------------------------------------------------------
  assign other_bank = !active_bank_i;
  assign hit_active = bank_state_i[active_bank_i].ready && !bank_state_i[active_bank_i].loading
                      && (bank_state_i[active_bank_i].set_id == desc_i.table_set);
  assign hit_other  = bank_state_i[other_bank].ready && !bank_state_i[other_bank].loading
                      && (bank_state_i[other_bank].set_id == desc_i.table_set);

  // A slice start that finds its set in neither bank is held, never failed
  assign wait_o = desc_i.slice_start && !hit_active && !hit_other;
  assign swap_o = desc_valid_i && desc_i.slice_start && !hit_active && hit_other;
  assign bank_o = (desc_i.slice_start && !hit_active && hit_other) ? other_bank : active_bank_i;
  assign table_bad = !desc_i.slice_start && !hit_active;

  // ---------------------------------------------------------------------------
  // Size
  // ---------------------------------------------------------------------------
  assign chroma = (desc_i.comp == CompCb) || (desc_i.comp == CompCr);
  assign wide_w = desc_i.log2w > 3'd5;
  assign wide_h = desc_i.log2h > 3'd5;
  assign size_bad   = (desc_i.log2w < 3'd2) || (desc_i.log2w > 3'd6)
                   || (desc_i.log2h < 3'd2) || (desc_i.log2h > 3'd6)
                   || ((chroma || desc_i.ts) && (wide_w || wide_h));

  // ---------------------------------------------------------------------------
  // Reserved fields
  // ---------------------------------------------------------------------------
  assign field_bad  = (desc_i.comp == CompRsvd) || (desc_i.method > MethodDq)
                   || ((desc_i.scaling_id >= 5'(NumScalingLists))
                       && (desc_i.scaling_id != ScalingFlat));

  // ---------------------------------------------------------------------------
  // QP range: qp >= -6(B-8), written as qp + 6B >= 48
  // ---------------------------------------------------------------------------
  assign bit_depth = slice_params_i[bank_o].bit_depth;
  assign qp_sum = QpSumW'(desc_i.qp) + $signed(
      {3'b000, bit_depth, 2'b00}
  ) + $signed(
      {4'b0000, bit_depth, 1'b0}
  );
  assign qp_bad = qp_sum < $signed(QpSumW'(48));

  // ---------------------------------------------------------------------------
  // Duplicate tag in flight
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      tag_hit[j] = ring_valid_i[j] && (ring_tag_i[j] == desc_i.tag);
    end
  end
  assign dup_bad = |tag_hit;

  // ---------------------------------------------------------------------------
  // Status in priority order
  // ---------------------------------------------------------------------------
  always_comb begin
    if (table_bad) begin
      status_o = StatusTableError;
    end else if (size_bad) begin
      status_o = StatusSizeError;
    end else if (field_bad) begin
      status_o = StatusFieldError;
    end else if (qp_bad) begin
      status_o = StatusQpError;
    end else if (dup_bad) begin
      status_o = StatusDupTag;
    end else begin
      status_o = StatusOk;
    end
  end

  // ---------------------------------------------------------------------------
  // Coded region and page count
  // ---------------------------------------------------------------------------
  // Sizes are clamped to 4..32 so that error jobs still export a sane region
  always_comb begin
    shift_w = 2'd0;
    shift_h = 2'd0;
    if (desc_i.log2w >= 3'd5) begin
      shift_w = 2'd3;
    end else if (desc_i.log2w >= 3'd2) begin
      shift_w = 2'(desc_i.log2w - 3'd2);
    end
    if (desc_i.log2h >= 3'd5) begin
      shift_h = 2'd3;
    end else if (desc_i.log2h >= 3'd2) begin
      shift_h = 2'(desc_i.log2h - 3'd2);
    end
  end

  assign cgs_w_o = (CgPosW + 1)'(1) << shift_w;
  assign cgs_h_o = (CgPosW + 1)'(1) << shift_h;
  assign tiles_o = (CgIdxW + 1)'(1) << ({1'b0, shift_w} + {1'b0, shift_h});
  assign pages_o = (tiles_o <= (CgIdxW + 1)'(PageTiles)) ? PageCountW'(1)
                                                          : PageCountW'(tiles_o >> 4);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(PagesInRange,
              desc_valid_i |-> (pages_o >= 1) && (pages_o <= PageCountW'(MaxJobPages)))
  `DTQ_ASSERT(SwapOnlyOnSliceStart, swap_o |-> desc_i.slice_start)
  `DTQ_ASSERT(WaitNeverError, desc_valid_i && wait_o |-> status_o != StatusTableError)

endmodule
