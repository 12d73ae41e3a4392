// =============================================================================
// dtq_cand_setup.sv : candidate generator set-up of each block entry
// =============================================================================

`include "dtq_assert.svh"

module dtq_cand_setup
  import dtq_pkg::*;
  import dtq_cand_pkg::*;
  import dtq_group_pkg::bit_length;
  import dtq_group_pkg::cost_region;
  import dtq_group_pkg::cost_point_terms;
  import dtq_group_pkg::cost_dist_shift;
  import dtq_group_pkg::cost_rate_shift;
(
    input logic clk_i,
    input logic rst_ni,

    // Record accepted by the candidate generator
    input logic              in_valid_i,
    input logic              in_slot_i,
    input logic              in_parity_i,
    input logic [JobIdW-1:0] in_job_i,
    input logic              in_setup_i,

    // Dispatch record of the slot and parity of a set-up record. The ring
    // base of the dispatch record is not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input dtq_dispatch_t setup_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Configuration of the accepted record's entry
    output cand_cfg_t      cfg_o,
    output cand_list_cfg_t list_o,

    // Lane configuration of the entry of the record leaving
    input  logic          out_slot_i,
    input  logic          out_parity_i,
    output dtq_lane_cfg_t lane_cfg_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned NumScales = 12;
  localparam logic [4:0] FirstDcId = 5'd14;
  localparam logic [4:0] First4x4Id = 5'd2;
  localparam logic [4:0] First8x8Id = 5'd8;
  localparam int unsigned NumEntries = 2 * NumSlots;
  localparam int unsigned EntryW = $clog2(NumEntries);

  // v and the zero distortion are formed from |xq| and xq^2, which hold
  // XFracW and 2 XFracW fraction bits
  localparam int unsigned VShiftBase = 17 + XFracW;
  localparam int unsigned ZeroFracShift = 2 * XFracW;

  typedef logic [EntryW-1:0] entry_t;

  function automatic int unsigned level_scale(logic [3:0] idx);
    int unsigned table_a[NumScales] = '{40, 45, 51, 57, 64, 72, 57, 64, 72, 80, 90, 102};
    return table_a[idx];
  endfunction

  function automatic logic [NumScales*RaW-1:0] ra_table();
    for (int unsigned i = 0; i < NumScales; i++) begin
      ra_table[i*RaW+:RaW] = RaW'((64'd1 << 24) / 64'(level_scale(4'(i))));
    end
  endfunction

  localparam logic [NumScales*RaW-1:0] RaTable = ra_table();

  // Bit length of the magnitude bound, max |c| + 1 for a joint job, whose
  // exact value can exceed its coefficient by up to 0.4
  function automatic logic [4:0] bound_bits(logic [MagW-1:0] max_mag, logic joint);
    logic [MagW:0] bound;
    bound = {1'b0, max_mag} + (MagW + 1)'(joint);
    return bound[MagW] ? 5'(MagW + 1) : bit_length(bound[MagW-1:0]);
  endfunction

  function automatic logic [3:0] scale_index(logic gamma, logic [2:0] rem_m);
    return (gamma ? 4'd6 : 4'd0) + 4'(rem_m);
  endfunction

  // Matrix side log2 of a list id
  function automatic logic [1:0] matrix_log2(logic [4:0] id);
    if (id < First4x4Id) begin
      return 2'd1;
    end else if (id < First8x8Id) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // Right shift of 8 * coordinate giving the matrix index, 3 + log2 size - log2 matrix
  function automatic logic [ListShiftW-1:0] list_shift(logic [2:0] log2_size, logic [4:0] id);
    return ListShiftW'(log2_size) + ListShiftW'(3) - ListShiftW'(matrix_log2(id));
  endfunction

  // ---------------------------------------------------------------------------
  // Block set-up, held per slot and block parity
  // ---------------------------------------------------------------------------
  logic                            setup_go;
  dtq_job_flags_t                  setup_flags;
  entry_t                          in_entry;
  entry_t                          out_entry;
  logic                            setup_valid_q;
  entry_t                          setup_entry_q;
  dtq_lane_cfg_t                   setup_lane_q;
  cand_mode_e                      setup_mode_q;
  logic                            setup_flat_q;
  dtq_joint_e                      setup_joint_q;
  logic           [       RaW-1:0] setup_recip_q;
  logic           [    ScaleW-1:0] setup_scale_q;
  logic signed    [           6:0] setup_exact_shift_q;
  logic signed    [           6:0] setup_v_shift_q;
  logic           [           8:0] setup_dz_q;
  logic           [          15:0] setup_il_mant_q;
  logic signed    [           9:0] setup_il_exp_q;
  logic           [          15:0] setup_ds_mant_q;
  logic signed    [           9:0] setup_ds_exp_q;
  logic           [           4:0] setup_mag_bits_q;
  logic           [           3:0] setup_region_q;
  logic           [CostPointW-1:0] setup_fb;
  cand_cfg_t                       cfg_q               [NumEntries];
  dtq_lane_cfg_t                   lane_cfg_q          [NumEntries];
  logic           [NumEntries-1:0] configured_q;
  logic           [NumEntries-1:0] pending_q;

  assign in_entry = {in_slot_i, in_parity_i};
  assign out_entry = {out_slot_i, out_parity_i};
  assign setup_go = in_valid_i && in_setup_i;
  assign setup_flags = dtq_job_flags(
      setup_i.params.hdr.method, setup_i.params.hdr.comp, setup_i.params.hdr.ts
  );

  // Set-up stage 1: sample the dispatch record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_valid_q <= 1'b0;
    end else begin
      setup_valid_q <= setup_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_go) begin
      setup_entry_q <= in_entry;
      setup_lane_q.job <= setup_i.job;
      setup_lane_q.bank <= setup_i.params.hdr.bank;
      setup_lane_q.chroma <= setup_flags.chroma;
      setup_lane_q.ts <= setup_i.params.hdr.ts;
      setup_lane_q.sdh <= setup_flags.sdh;
      setup_lane_q.dq <= setup_flags.dq;
      setup_lane_q.log2w <= setup_i.params.hdr.log2w;
      setup_lane_q.log2h <= setup_i.params.hdr.log2h;
      setup_lane_q.cgs_w <= setup_i.params.hdr.cgs_w;
      setup_lane_q.cgs_h <= setup_i.params.hdr.cgs_h;
      setup_lane_q.rate_shift <= '0;
      setup_mode_q     <= (setup_i.params.hdr.method == MethodDz) ? ModeDz :
                          (setup_i.params.q.dq ? ModeDq : ModeScalar);
      setup_flat_q <= setup_i.params.hdr.ts;
      setup_joint_q <= setup_i.params.hdr.joint;
      setup_recip_q <= RaTable[32'(scale_index(
          setup_i.params.q.gamma, setup_i.params.q.rem_m
      ))*RaW+:RaW];
      setup_scale_q <= ScaleW'(level_scale(
          scale_index(setup_i.params.q.gamma, setup_i.params.q.rem_m)
      ));
      setup_exact_shift_q <= 7'sd10 + 7'(signed'({3'b0, setup_i.params.q.bd_shift})) -
                             7'(signed'({3'b0, setup_i.params.q.shift_p}));
      setup_v_shift_q  <= 7'(VShiftBase) + 7'(signed'({3'b0, setup_i.params.q.shift_p})) -
                          7'(signed'({3'b0, setup_i.params.q.bd_shift}));
      setup_dz_q <= setup_i.params.q.dz_offset;
      setup_il_mant_q <= setup_i.params.q.inv_lambda_mant;
      setup_il_exp_q <= 10'(setup_i.params.q.inv_lambda_exp);
      setup_ds_mant_q <= setup_i.params.q.dist_scale_mant;
      setup_ds_exp_q <= 10'(setup_i.params.q.dist_scale_exp);
      setup_mag_bits_q <= bound_bits(setup_i.info.max_mag, setup_i.params.hdr.joint != JointNone);
      setup_region_q <= cost_region(setup_i.params.hdr.log2w, setup_i.params.hdr.log2h);
    end
  end

  // Cost point from the terms sampled in stage 1
  assign setup_fb = cost_point_terms(setup_region_q, setup_mag_bits_q, setup_il_exp_q);

  // Entry writes after stage 1, so the block's first coefficient can follow
  // its set-up record on the slot's next turn
  always_ff @(posedge clk_i) begin
    if (setup_valid_q) begin
      lane_cfg_q[setup_entry_q]        <= setup_lane_q;
      cfg_q[setup_entry_q].mode        <= setup_mode_q;
      cfg_q[setup_entry_q].flat        <= setup_flat_q;
      cfg_q[setup_entry_q].joint       <= setup_joint_q;
      cfg_q[setup_entry_q].recip_a     <= setup_recip_q;
      cfg_q[setup_entry_q].scale_a     <= setup_scale_q;
      cfg_q[setup_entry_q].exact_shift <= 5'(setup_exact_shift_q);
      cfg_q[setup_entry_q].v_shift     <= setup_v_shift_q;
      cfg_q[setup_entry_q].dz_offset   <= setup_dz_q;
      cfg_q[setup_entry_q].il_mant     <= setup_il_mant_q;
      cfg_q[setup_entry_q].ds_mant     <= setup_ds_mant_q;
    end

    // Fields of the cost point
    if (setup_valid_q) begin
      lane_cfg_q[setup_entry_q].rate_shift <= cost_rate_shift(setup_fb);
      cfg_q[setup_entry_q].zero_shift      <= setup_il_exp_q + 10'(signed'({5'b0, setup_fb})) -
                                              10'(ZeroFracShift);
      cfg_q[setup_entry_q].dist_shift <= cost_dist_shift(setup_ds_exp_q, setup_fb);
    end
  end

  // Resampling of each entry's list. The list itself stays in the lane slot's
  // entry and arrives beside every record, so only its flags and shifts are
  // kept here.
  logic [NumEntries-1:0]                 list_flat_q;
  logic [NumEntries-1:0]                 list_dc_q;
  logic [NumEntries-1:0][ListShiftW-1:0] list_shift_x_q;
  logic [NumEntries-1:0][ListShiftW-1:0] list_shift_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_flat_q    <= '1;
      list_dc_q      <= '0;
      list_shift_x_q <= '0;
      list_shift_y_q <= '0;
    end else if (setup_go) begin
      list_flat_q[in_entry] <= setup_i.params.hdr.ts
          || (32'(setup_i.params.hdr.scaling_id) >= NumScalingLists);
      list_dc_q[in_entry] <= (setup_i.params.hdr.scaling_id >= FirstDcId);
      list_shift_x_q[in_entry] <= list_shift(
          setup_i.params.hdr.log2w, setup_i.params.hdr.scaling_id
      );
      list_shift_y_q[in_entry] <= list_shift(
          setup_i.params.hdr.log2h, setup_i.params.hdr.scaling_id
      );
    end
  end

  // Entry state: configured, set-up in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      configured_q <= '0;
      pending_q    <= '0;
    end else begin
      if (setup_go) begin
        pending_q[in_entry] <= 1'b1;
      end
      if (setup_valid_q) begin
        pending_q[setup_entry_q]    <= 1'b0;
        configured_q[setup_entry_q] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry reads
  // ---------------------------------------------------------------------------
  assign cfg_o          = cfg_q[in_entry];
  assign list_o.flat    = list_flat_q[in_entry];
  assign list_o.dc      = list_dc_q[in_entry];
  assign list_o.shift_x = list_shift_x_q[in_entry];
  assign list_o.shift_y = list_shift_y_q[in_entry];
  assign lane_cfg_o     = lane_cfg_q[out_entry];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic entry_ready;

  assign entry_ready = configured_q[in_entry] && !pending_q[in_entry];

  `DTQ_ASSERT(TransformSkipNeverDq, setup_go && setup_i.params.hdr.ts |-> !setup_i.params.q.dq)
  `DTQ_ASSERT(SetupOfRecordJob, setup_go |-> (setup_i.job == in_job_i))
  `DTQ_ASSERT(PositionAfterSetup, in_valid_i && !in_setup_i |-> entry_ready)
  `DTQ_ASSERT(PositionOfEntryJob,
              in_valid_i && !in_setup_i |-> (in_job_i == lane_cfg_q[in_entry].job))
  `DTQ_ASSERT(ExactShiftInRange,
              setup_valid_q |-> (setup_exact_shift_q >= 7'sd3) && (setup_exact_shift_q <= 7'sd23))

endmodule
