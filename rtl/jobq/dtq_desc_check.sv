// =============================================================================
// dtq_desc_check.sv : descriptor register, validation and table-set binding
// =============================================================================

`include "dtq_assert.svh"

module dtq_desc_check
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Descriptor register
    input  logic      load_i,
    input  dtq_desc_t desc_i,
    input  logic      admit_i,
    output logic      valid_o,
    output dtq_desc_t desc_o,

    // Ring and banks
    input logic              [NumJobs-1:0] ring_valid_i,
    input logic              [   TagW-1:0] ring_tag_i    [ NumJobs],
    input logic              [ JobIdW-1:0] ring_tail_i,
    input dtq_bank_state_t                 bank_state_i  [NumBanks],
    input dtq_slice_params_t               slice_params_i[NumBanks],
    input logic                            active_bank_i,

    // Outcome in the admission cycle
    output logic                         wait_o,
    output logic                         bank_o,
    output logic                         swap_o,
    output dtq_status_e                  status_o,
    output logic        [      CgPosW:0] cgs_w_o,
    output logic        [      CgPosW:0] cgs_h_o,
    output logic        [      CgIdxW:0] tiles_o,
    output logic        [PageCountW-1:0] pages_o
);

  localparam int unsigned QpSumW = 9;
  localparam int unsigned TilesW = CgIdxW + 1;

  // ===========================================================================
  // Checks of the incoming descriptor
  // ===========================================================================
  logic                  in_chroma;
  logic                  in_wide_w;
  logic                  in_wide_h;
  logic                  in_size_bad;
  logic                  in_field_bad;
  logic                  in_joint_bad;
  logic [           1:0] in_shift_w;
  logic [           1:0] in_shift_h;
  logic [    TilesW-1:0] in_tiles;
  logic [PageCountW-1:0] in_pages;
  logic [   NumJobs-1:0] in_tag_hit;

  // Size
  assign in_chroma = (desc_i.comp == CompCb) || (desc_i.comp == CompCr);
  assign in_wide_w = desc_i.log2w > 3'd5;
  assign in_wide_h = desc_i.log2h > 3'd5;
  assign in_size_bad = (desc_i.log2w < 3'd2) || (desc_i.log2w > 3'd6)
                    || (desc_i.log2h < 3'd2) || (desc_i.log2h > 3'd6)
                    || ((in_chroma || desc_i.ts) && (in_wide_w || in_wide_h));

  // Reserved fields
  assign in_field_bad = (desc_i.comp == CompRsvd) || (desc_i.method > MethodDq)
                     || ((desc_i.scaling_id >= 5'(NumScalingLists))
                         && (desc_i.scaling_id != ScalingFlat));

  // Joint mode against component and prediction: modes 1 and 2 code Cb, mode 3
  // codes Cr, and inter jobs allow mode 2 only
  always_comb begin
    in_joint_bad = 1'b0;
    if (desc_i.joint == JointMode3) begin
      in_joint_bad = (desc_i.comp != CompCr) || !desc_i.intra;
    end else if (desc_i.joint == JointMode1) begin
      in_joint_bad = (desc_i.comp != CompCb) || !desc_i.intra;
    end else if (desc_i.joint == JointMode2) begin
      in_joint_bad = (desc_i.comp != CompCb);
    end
  end

  // Coded region and page count, clamped to 4..32 so that error jobs still
  // export a sane region
  always_comb begin
    in_shift_w = 2'd0;
    in_shift_h = 2'd0;
    if (desc_i.log2w >= 3'd5) begin
      in_shift_w = 2'd3;
    end else if (desc_i.log2w >= 3'd2) begin
      in_shift_w = 2'(desc_i.log2w - 3'd2);
    end
    if (desc_i.log2h >= 3'd5) begin
      in_shift_h = 2'd3;
    end else if (desc_i.log2h >= 3'd2) begin
      in_shift_h = 2'(desc_i.log2h - 3'd2);
    end
  end

  assign in_tiles = TilesW'(1) << ({1'b0, in_shift_w} + {1'b0, in_shift_h});
  assign in_pages = (in_tiles <= TilesW'(PageTiles)) ? PageCountW'(1) : PageCountW'(in_tiles >> 4);

  // Tag search one cycle ahead. The entry allocated in this cycle takes the tag
  // of the descriptor admitted now, so that tag is forwarded in its place.
  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      if (admit_i && (ring_tail_i == JobIdW'(j))) begin
        in_tag_hit[j] = (desc_o.tag == desc_i.tag);
      end else begin
        in_tag_hit[j] = (ring_tag_i[j] == desc_i.tag);
      end
    end
  end

  // ===========================================================================
  // Descriptor register
  // ===========================================================================
  logic                       valid_q;
  dtq_desc_t                  desc_q;
  logic                       size_bad_q;
  logic                       field_bad_q;
  logic      [      CgPosW:0] cgs_w_q;
  logic      [      CgPosW:0] cgs_h_q;
  logic      [    TilesW-1:0] tiles_q;
  logic      [PageCountW-1:0] pages_q;
  logic      [   NumJobs-1:0] tag_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      desc_q      <= '0;
      size_bad_q  <= 1'b0;
      field_bad_q <= 1'b0;
      cgs_w_q     <= '0;
      cgs_h_q     <= '0;
      tiles_q     <= '0;
      pages_q     <= '0;
      tag_hit_q   <= '0;
    end else begin
      if (load_i) begin
        valid_q     <= 1'b1;
        desc_q      <= desc_i;
        size_bad_q  <= in_size_bad;
        field_bad_q <= in_field_bad || in_joint_bad;
        cgs_w_q     <= (CgPosW + 1)'(1) << in_shift_w;
        cgs_h_q     <= (CgPosW + 1)'(1) << in_shift_h;
        tiles_q     <= in_tiles;
        pages_q     <= in_pages;
        tag_hit_q   <= in_tag_hit;
      end else if (admit_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign valid_o = valid_q;
  assign desc_o  = desc_q;
  assign cgs_w_o = cgs_w_q;
  assign cgs_h_o = cgs_h_q;
  assign tiles_o = tiles_q;
  assign pages_o = pages_q;

  // ===========================================================================
  // Checks in the admission cycle
  // ===========================================================================
  logic                     other_bank;
  logic                     hit_active;
  logic                     hit_other;
  logic                     table_bad;
  logic                     joint_table_bad;
  logic                     qp_bad;
  logic                     dup_bad;
  logic        [       3:0] bit_depth;
  logic signed [QpSumW-1:0] qp_sum;

  // Table-set binding
  assign other_bank = !active_bank_i;
  assign hit_active = bank_state_i[active_bank_i].ready && !bank_state_i[active_bank_i].loading
                      && (bank_state_i[active_bank_i].set_id == desc_q.table_set);
  assign hit_other  = bank_state_i[other_bank].ready && !bank_state_i[other_bank].loading
                      && (bank_state_i[other_bank].set_id == desc_q.table_set);

  // A slice start that finds its set in neither bank is held, never failed
  assign wait_o = desc_q.slice_start && !hit_active && !hit_other;
  assign swap_o = valid_q && desc_q.slice_start && !hit_active && hit_other;
  assign bank_o = (desc_q.slice_start && !hit_active && hit_other) ? other_bank : active_bank_i;
  assign table_bad = !desc_q.slice_start && !hit_active;

  // A joint job needs the CbCr table in the bank it binds to
  assign joint_table_bad = (desc_q.joint != JointNone) && !bank_state_i[bank_o].joint;

  // QP range: qp >= -6(B-8), written as qp + 6B >= 48
  assign bit_depth = slice_params_i[bank_o].bit_depth;
  assign qp_sum = QpSumW'(desc_q.qp) + $signed(
      {3'b000, bit_depth, 2'b00}
  ) + $signed(
      {4'b0000, bit_depth, 1'b0}
  );
  assign qp_bad = qp_sum < $signed(QpSumW'(48));

  // Entries retired since the search have dropped out of ring_valid_i, and no
  // entry is allocated while the descriptor waits
  assign dup_bad = |(tag_hit_q & ring_valid_i);

  // Status in priority order
  always_comb begin
    if (table_bad) begin
      status_o = StatusTableError;
    end else if (size_bad_q) begin
      status_o = StatusSizeError;
    end else if (field_bad_q || joint_table_bad) begin
      status_o = StatusFieldError;
    end else if (qp_bad) begin
      status_o = StatusQpError;
    end else if (dup_bad) begin
      status_o = StatusDupTag;
    end else begin
      status_o = StatusOk;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [NumJobs-1:0] tag_now;

  always_comb begin
    for (int unsigned j = 0; j < NumJobs; j++) begin
      tag_now[j] = ring_valid_i[j] && (ring_tag_i[j] == desc_q.tag);
    end
  end
`endif

  `DTQ_ASSERT(PagesInRange, valid_q |-> (pages_o >= 1) && (pages_o <= PageCountW'(MaxJobPages)))
  `DTQ_ASSERT(SwapOnlyOnSliceStart, swap_o |-> desc_q.slice_start)
  `DTQ_ASSERT(WaitNeverError, valid_q && wait_o |-> status_o != StatusTableError)
  `DTQ_ASSERT(LoadOnlyWhenFree, load_i |-> !valid_q || admit_i)
  `DTQ_ASSERT(AdmitOnlyHeld, admit_i |-> valid_q)
  `DTQ_ASSERT(TagSearchCurrent, valid_q |-> (dup_bad == (|tag_now)))

  // A joint job passes only on its own component, with a prediction that allows
  // its mode, and bound to a bank that holds the CbCr table
  `DTQ_ASSERT(
      JointOkOnCbCrBank,
      valid_q && (status_o == StatusOk) && (desc_q.joint != JointNone) |-> bank_state_i[bank_o].joint && (desc_q.comp == ((desc_q.joint == JointMode3) ? CompCr : CompCb)) && (desc_q.intra || (desc_q.joint == JointMode2)))
  `DTQ_ASSERT(
      JointBadIsFieldError,
      valid_q && !table_bad && !size_bad_q && joint_table_bad |-> status_o == StatusFieldError)

endmodule
