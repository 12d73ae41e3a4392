// =============================================================================
// dtq_cand_gen.sv : candidate levels and their cost-domain distortions
// =============================================================================

`include "dtq_assert.svh"

module dtq_cand_gen
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Per-job set-up of a slot, at least two cycles before its first coefficient
    input logic          setup_valid_i,
    input logic          setup_slot_i,
    // The ring base of the dispatch record is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input dtq_dispatch_t setup_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Coefficients in processing order, both slots interleaved
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  dtq_cand_in_t in_i,

    // Candidate records, CandLatency cycles after the coefficient
    output logic          out_valid_o,
    output dtq_cand_rec_t out_o,

    // Cost binary point and rate-table shift of each slot
    output logic [CostPointW-1:0] cost_point_o[NumSlots],
    output logic [CostPointW-1:0] rate_shift_o[NumSlots]
);

  // ---------------------------------------------------------------------------
  // Widths and constant tables
  // ---------------------------------------------------------------------------
  localparam int unsigned NumScales = 12;
  localparam int unsigned RwW = 20;
  localparam int unsigned RaW = 19;
  localparam int unsigned MagInW = CoefW;
  localparam int unsigned RecipW = 24;
  localparam int unsigned VFixW = MagInW + RecipW;
  localparam int unsigned VFracW = 12;
  localparam int unsigned VW = 29;
  localparam int unsigned ReconW = 17;
  localparam int unsigned DiffW = VW + 2;
  localparam int unsigned DcW = 14;
  localparam int unsigned D2W = 16;
  localparam int unsigned SpW = 16;
  localparam int unsigned ProdW = D2W + SpW;
  localparam int unsigned SqMagW = 2 * MagInW;
  localparam int unsigned D0W = SqMagW - 1 + 16;
  localparam int unsigned FbMin = 8;
  localparam int unsigned FbMax = 24;
  localparam logic [MagW-1:0] LevelMaxL = MagW'(LevelMax);

  typedef enum logic [1:0] {
    ModeDz     = 2'd0,
    ModeScalar = 2'd1,
    ModeDq     = 2'd2
  } mode_e;

  function automatic int unsigned level_scale(logic [3:0] idx);
    int unsigned table_a[NumScales] = '{40, 45, 51, 57, 64, 72, 57, 64, 72, 80, 90, 102};
    return table_a[idx];
  endfunction

  function automatic logic [2:0] log2_floor8(logic [WeightW-1:0] value);
    log2_floor8 = '0;
    for (int unsigned i = 0; i < WeightW; i++) begin
      if (value[i]) begin
        log2_floor8 = 3'(i);
      end
    end
  endfunction

  function automatic logic [NumScales*RaW-1:0] ra_table();
    for (int unsigned i = 0; i < NumScales; i++) begin
      ra_table[i*RaW+:RaW] = RaW'(((64'd1 << 25) / 64'(level_scale(4'(i))) + 64'd1) >> 1);
    end
  endfunction

  function automatic logic [256*RwW-1:0] rw_table();
    longint unsigned weight;
    for (int unsigned i = 0; i < 256; i++) begin
      weight = (i == 0) ? 64'd1 : 64'(i);
      rw_table[i*RwW+:RwW] =
          RwW'(((64'd1 << (20 + 32'(log2_floor8(8'(weight))))) / weight + 64'd1) >> 1);
    end
  endfunction

  localparam logic [NumScales*RaW-1:0] RaTable = ra_table();

  function automatic logic [3:0] scale_index(logic gamma, logic [2:0] rem_m);
    return (gamma ? 4'd6 : 4'd0) + 4'(rem_m);
  endfunction
  localparam logic [256*RwW-1:0] RwTable = rw_table();

  // Saturating shift into the 48-bit cost domain
  function automatic logic [CostW-1:0] shl48(logic [63:0] value, logic signed [9:0] shift);
    logic [127:0] wide;
    if (shift >= 10'sd0) begin
      if (shift >= 10'sd64) begin
        return (value != '0) ? '1 : '0;
      end
      wide = 128'(value) << shift;
      return (wide[127:CostW] != '0) ? '1 : wide[CostW-1:0];
    end
    if (shift <= -10'sd64) begin
      return '0;
    end
    return CostW'(value >> (-shift));
  endfunction

  // ---------------------------------------------------------------------------
  // Slot set-up
  // ---------------------------------------------------------------------------
  typedef struct packed {
    mode_e             mode;
    logic [RaW-1:0]    recip_a;
    logic signed [6:0] v_shift;
    logic [8:0]        dz_offset;
    logic [15:0]       il_mant;
    logic signed [9:0] zero_shift;
    logic [15:0]       ds_mant;
    logic signed [9:0] dist_shift;
  } slot_cfg_t;

  logic                         setup_valid_q;
  logic                         setup_slot_q;
  logic        [    JobIdW-1:0] setup_job_q;
  mode_e                        setup_mode_q;
  logic        [       RaW-1:0] setup_recip_q;
  logic signed [           6:0] setup_v_shift_q;
  logic        [           8:0] setup_dz_q;
  logic        [          15:0] setup_il_mant_q;
  logic signed [           9:0] setup_il_exp_q;
  logic        [          15:0] setup_ds_mant_q;
  logic signed [           9:0] setup_ds_exp_q;
  logic        [           4:0] setup_mag_bits_q;
  logic        [           3:0] setup_region_q;
  logic signed [           9:0] setup_fb_raw;
  logic        [CostPointW-1:0] setup_fb;
  slot_cfg_t                    cfg_q            [NumSlots];
  logic        [CostPointW-1:0] fb_q             [NumSlots];
  logic        [    JobIdW-1:0] job_q            [NumSlots];
  logic        [           1:0] setup_age_q      [NumSlots];
  logic                         configured_q     [NumSlots];

  function automatic logic [4:0] bit_length(logic [MagW-1:0] value);
    bit_length = '0;
    for (int unsigned i = 0; i < MagW; i++) begin
      if (value[i]) begin
        bit_length = 5'(i + 1);
      end
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_valid_q <= 1'b0;
    end else begin
      setup_valid_q <= setup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [2:0] region_w;
    logic [2:0] region_h;
    if (setup_valid_i) begin
      region_w = (setup_i.params.hdr.log2w > 3'd5) ? 3'd5 : setup_i.params.hdr.log2w;
      region_h = (setup_i.params.hdr.log2h > 3'd5) ? 3'd5 : setup_i.params.hdr.log2h;
      setup_slot_q <= setup_slot_i;
      setup_job_q <= setup_i.job;
      setup_mode_q     <= (setup_i.params.hdr.method == MethodDz) ? ModeDz :
                          (setup_i.params.q.dq ? ModeDq : ModeScalar);
      setup_recip_q <= RaTable[32'(scale_index(
          setup_i.params.q.gamma, setup_i.params.q.rem_m
      ))*RaW+:RaW];
      setup_v_shift_q  <= 7'sd17 + 7'(signed'({3'b0, setup_i.params.q.shift_p})) -
                          7'(signed'({3'b0, setup_i.params.q.bd_shift}));
      setup_dz_q <= setup_i.params.q.dz_offset;
      setup_il_mant_q <= setup_i.params.q.inv_lambda_mant;
      setup_il_exp_q <= 10'(setup_i.params.q.inv_lambda_exp);
      setup_ds_mant_q <= setup_i.params.q.dist_scale_mant;
      setup_ds_exp_q <= 10'(setup_i.params.q.dist_scale_exp);
      setup_mag_bits_q <= bit_length(setup_i.info.max_mag);
      setup_region_q <= 4'(region_w) + 4'(region_h);
    end
  end

  // fb = Clip3(8, 24, 29 - lr - 2 lm - inv_lambda_exp)
  assign setup_fb_raw = 10'sd29 - 10'(signed'({6'b0, setup_region_q})) -
                        10'(signed'({5'b0, setup_mag_bits_q})) * 10'sd2 - setup_il_exp_q;
  assign setup_fb     = (setup_fb_raw < 10'sd8) ? CostPointW'(FbMin) :
                        (setup_fb_raw > 10'sd24) ? CostPointW'(FbMax) :
                        CostPointW'(setup_fb_raw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        fb_q[s]         <= CostPointW'(FbMin);
        setup_age_q[s]  <= '0;
        configured_q[s] <= 1'b0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (setup_valid_i && (setup_slot_i == 1'(s))) begin
          setup_age_q[s] <= 2'd2;
        end else if (setup_age_q[s] != '0) begin
          setup_age_q[s] <= setup_age_q[s] - 2'd1;
        end
      end
      if (setup_valid_q) begin
        fb_q[setup_slot_q]         <= setup_fb;
        configured_q[setup_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_valid_q) begin
      job_q[setup_slot_q]            <= setup_job_q;
      cfg_q[setup_slot_q].mode       <= setup_mode_q;
      cfg_q[setup_slot_q].recip_a    <= setup_recip_q;
      cfg_q[setup_slot_q].v_shift    <= setup_v_shift_q;
      cfg_q[setup_slot_q].dz_offset  <= setup_dz_q;
      cfg_q[setup_slot_q].il_mant    <= setup_il_mant_q;
      cfg_q[setup_slot_q].zero_shift <= setup_il_exp_q + 10'(signed'({5'b0, setup_fb}));
      cfg_q[setup_slot_q].ds_mant    <= setup_ds_mant_q;
      cfg_q[setup_slot_q].dist_shift <= setup_ds_exp_q + 10'(signed'({5'b0, setup_fb})) - 10'sd10;
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot_out
    assign cost_point_o[s] = fb_q[s];
    assign rate_shift_o[s] = fb_q[s] - CostPointW'(8);
  end

  // ---------------------------------------------------------------------------
  // Stage 1: magnitude and weight
  // ---------------------------------------------------------------------------
  logic               out_of_reset_q;
  logic               accept;
  logic         [9:0] valid_q;
  dtq_cand_in_t       meta_q         [10];
  slot_cfg_t          pcfg_q         [10];

  assign in_ready_o = out_of_reset_q;
  assign accept     = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      valid_q        <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      valid_q        <= {valid_q[8:0], accept};
    end
  end

  // Record fields and slot constants travel with the coefficient
  always_ff @(posedge clk_i) begin
    if (accept) begin
      meta_q[0] <= in_i;
      pcfg_q[0] <= cfg_q[in_i.slot];
    end
    for (int unsigned k = 1; k < 10; k++) begin
      if (valid_q[k-1]) begin
        meta_q[k] <= meta_q[k-1];
        pcfg_q[k] <= pcfg_q[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: reciprocal of the weight, square of the coefficient
  // ---------------------------------------------------------------------------
  logic [ MagInW-1:0] s1_mag;
  logic [WeightW-1:0] s1_weight;
  logic [        2:0] s1_log2w;
  logic [ MagInW-1:0] s2_mag_q;
  logic [        2:0] s2_log2w_q;
  logic [WeightW-1:0] s2_wnorm_q;
  logic [    RwW-1:0] s2_rw_q;
  logic [ SqMagW-2:0] s2_sq_q;

  assign s1_mag    = meta_q[0].coef[CoefW-1] ? MagInW'(-meta_q[0].coef) : MagInW'(meta_q[0].coef);
  assign s1_weight = (meta_q[0].weight == '0) ? WeightW'(1) : meta_q[0].weight;
  assign s1_log2w  = log2_floor8(s1_weight);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_mag_q   <= s1_mag;
      s2_log2w_q <= s1_log2w;
      s2_wnorm_q <= s1_weight << (3'd7 - s1_log2w);
      s2_rw_q    <= RwTable[s1_weight*RwW+:RwW];
      s2_sq_q    <= (SqMagW - 1)'(s1_mag * s1_mag);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: step reciprocal, weight square, zero distortion partials
  // ---------------------------------------------------------------------------
  localparam int unsigned MFullW = RwW + RaW;

  logic [MagInW-1:0] s3_mag_q;
  logic [       2:0] s3_log2w_q;
  logic [MFullW-1:0] s3_recip_q;
  logic [      15:0] s3_wsq_q;
  logic [      31:0] s3_zero_lo_q;
  logic [      30:0] s3_zero_hi_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_mag_q     <= s2_mag_q;
      s3_log2w_q   <= s2_log2w_q;
      s3_recip_q   <= s2_rw_q * pcfg_q[1].recip_a;
      s3_wsq_q     <= s2_wnorm_q * s2_wnorm_q;
      s3_zero_lo_q <= s2_sq_q[15:0] * pcfg_q[1].il_mant;
      s3_zero_hi_q <= s2_sq_q[SqMagW-2:16] * pcfg_q[1].il_mant;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: scaled magnitude, position scale, zero distortion sum
  // ---------------------------------------------------------------------------
  logic [       2:0] s4_log2w_q;
  logic [ VFixW-1:0] s4_vfix_q;
  logic [      31:0] s4_sp_full_q;
  logic [   D0W-1:0] s4_zero_q;
  logic [RecipW-1:0] s3_recip;

  assign s3_recip = RecipW'(s3_recip_q >> 14);

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      s4_log2w_q   <= s3_log2w_q;
      s4_vfix_q    <= s3_mag_q * s3_recip;
      s4_sp_full_q <= s3_wsq_q * pcfg_q[2].ds_mant;
      s4_zero_q    <= D0W'(s3_zero_lo_q) + (D0W'(s3_zero_hi_q) << 16);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: v, position scale, zero distortion
  // ---------------------------------------------------------------------------
  logic        [      2:0] s5_log2w_q;
  logic        [   VW-1:0] s5_v_q;
  logic        [  SpW-1:0] s5_sp_q;
  logic        [CostW-1:0] s5_dist_zero_q;
  logic signed [      7:0] s4_v_shift;
  logic        [VFixW-1:0] s4_v_wide;
  logic        [   VW-1:0] s4_v;

  assign s4_v_shift = 8'(pcfg_q[3].v_shift) + 8'(signed'({5'b0, s4_log2w_q}));

  always_comb begin
    s4_v_wide = (s4_v_shift <= 8'sd0) ? s4_vfix_q : (s4_vfix_q >> s4_v_shift);
    s4_v      = (s4_v_wide >= (VFixW'(1) << VW)) ? '1 : VW'(s4_v_wide);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      s5_log2w_q     <= s4_log2w_q;
      s5_v_q         <= s4_v;
      s5_sp_q        <= SpW'(s4_sp_full_q >> 16);
      s5_dist_zero_q <= shl48(64'(s4_zero_q), pcfg_q[3].zero_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: candidate levels
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [MagW-1:0]   level;
    logic [ReconW-1:0] recon;
  } pick_t;

  logic  [      2:0]      s6_log2w_q;
  logic  [   VW-1:0]      s6_v_q;
  logic  [  SpW-1:0]      s6_sp_q;
  logic  [CostW-1:0]      s6_dist_zero_q;
  logic                   s6_zero_ok_q;
  pick_t [      1:0][1:0] s6_pick_q;
  pick_t [      1:0][1:0] s5_pick;
  logic                   s5_zero_ok;

  function automatic logic [MagW-1:0] clamp_level(logic [VW:0] value, logic [MagW-1:0] limit);
    return (value > (VW + 1)'(limit)) ? limit : MagW'(value);
  endfunction

  // Invalid entries carry zero fields
  function automatic pick_t make_pick(logic valid, logic [MagW-1:0] level,
                                      logic [ReconW-1:0] recon);
    pick_t pick;
    pick = '{valid: 1'b1, level: level, recon: recon};
    return valid ? pick : '0;
  endfunction

  // Two neighbouring levels have opposite parities
  function automatic pick_t [1:0] place_pair(pick_t pick_a, pick_t pick_b, logic parity_a);
    pick_t [1:0] pair;
    pair[0] = parity_a ? pick_b : pick_a;
    pair[1] = parity_a ? pick_a : pick_b;
    return pair;
  endfunction

  always_comb begin
    logic [MagW-1:0] level_a;
    logic [MagW-1:0] level_b;
    logic [MagW-1:0] q1_a;
    logic [MagW-1:0] q1_b;
    s5_pick    = '0;
    s5_zero_ok = 1'b1;
    level_a    = '0;
    level_b    = '0;
    q1_a       = '0;
    q1_b       = '0;
    unique case (pcfg_q[4].mode)
      ModeDz: begin
        level_a = clamp_level(((VW + 1)'(s5_v_q) + (VW + 1)'({pcfg_q[4].dz_offset, 3'b000})) >>
                              VFracW, LevelMaxL);
        s5_pick[0] =
            place_pair(make_pick(level_a != '0, level_a, ReconW'(level_a)), '0, level_a[0]);
        s5_zero_ok = (level_a == '0);
      end
      ModeDq: begin
        level_a = clamp_level((VW + 1)'(s5_v_q) >> (VFracW + 1), LevelMaxL - MagW'(1));
        level_b = level_a + MagW'(1);
        q1_a = clamp_level(((VW + 1)'(s5_v_q) + (VW + 1)'(1 << VFracW)) >> (VFracW + 1),
                           LevelMaxL - MagW'(1));
        q1_b = q1_a + MagW'(1);
        s5_pick[0] = place_pair(
          make_pick(
            level_a != '0, level_a, ReconW'({level_a, 1'b0})
          ),
          make_pick(
            1'b1, level_b, ReconW'({level_b, 1'b0})
          ),
          level_a[0]
        );
        s5_pick[1] = place_pair(
          make_pick(
            q1_a != '0, q1_a, ReconW'({q1_a, 1'b0}) - ReconW'(1)
          ),
          make_pick(
            1'b1, q1_b, ReconW'({q1_b, 1'b0}) - ReconW'(1)
          ),
          q1_a[0]
        );
      end
      default: begin
        level_a =
            clamp_level(((VW + 1)'(s5_v_q) + (VW + 1)'(1 << (VFracW - 1))) >> VFracW, LevelMaxL);
        level_b = level_a - MagW'(1);
        s5_pick[0] = place_pair(
          make_pick(
            level_a != '0, level_a, ReconW'(level_a)
          ),
          make_pick(
            level_a >= MagW'(2), level_b, ReconW'(level_b)
          ),
          level_a[0]
        );
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      s6_log2w_q     <= s5_log2w_q;
      s6_v_q         <= s5_v_q;
      s6_sp_q        <= s5_sp_q;
      s6_dist_zero_q <= s5_dist_zero_q;
      s6_zero_ok_q   <= s5_zero_ok;
      s6_pick_q      <= s5_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: quantization errors
  // ---------------------------------------------------------------------------
  logic        [      2:0]                 s7_log2w_q;
  logic        [  SpW-1:0]                 s7_sp_q;
  logic        [CostW-1:0]                 s7_dist_zero_q;
  logic                                    s7_zero_ok_q;
  logic signed [QErrW-1:0]                 s7_qerr_zero_q;
  logic        [      1:0][1:0]            s7_valid_q;
  logic        [      1:0][1:0][ MagW-1:0] s7_level_q;
  logic        [      1:0][1:0][QErrW-1:0] s7_qerr_q;
  logic        [      1:0][1:0][  DcW-1:0] s7_dc_q;

  always_ff @(posedge clk_i) begin
    logic signed [DiffW-1:0] diff;
    logic        [DiffW-1:0] diff_mag;
    if (valid_q[5]) begin
      s7_log2w_q     <= s6_log2w_q;
      s7_sp_q        <= s6_sp_q;
      s7_dist_zero_q <= s6_dist_zero_q;
      s7_zero_ok_q   <= s6_zero_ok_q;
      s7_qerr_zero_q <= (s6_v_q > VW'(32767)) ? 16'sd32767 : QErrW'(s6_v_q);
      for (int unsigned q = 0; q < 2; q++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          diff     = DiffW'(s6_v_q) - (DiffW'(s6_pick_q[q][p].recon) << VFracW);
          diff_mag = (diff < 0) ? DiffW'(-diff) : DiffW'(diff);
          s7_valid_q[q][p] <= s6_pick_q[q][p].valid;
          s7_level_q[q][p] <= s6_pick_q[q][p].level;
          if (!s6_pick_q[q][p].valid) begin
            s7_qerr_q[q][p] <= '0;
            s7_dc_q[q][p]   <= '0;
          end else begin
            s7_qerr_q[q][p] <= (diff > DiffW'(32767)) ? 16'sd32767 :
                               (diff < -DiffW'(32768)) ? -16'sd32768 : QErrW'(diff);
            s7_dc_q[q][p] <= (diff_mag > DiffW'(16383)) ? DcW'(16383) : DcW'(diff_mag);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 8 to 10: square, scale, shift
  // ---------------------------------------------------------------------------
  logic        [      2:0]                 s8_log2w_q;
  logic        [  SpW-1:0]                 s8_sp_q;
  logic        [      1:0][1:0][  D2W-1:0] s8_d2_q;
  logic        [      2:0]                 s9_log2w_q;
  logic        [      1:0][1:0][ProdW-1:0] s9_prod_q;
  logic        [CostW-1:0]                 dist_zero_q [7:9];
  logic                                    zero_ok_q   [7:9];
  logic signed [QErrW-1:0]                 qerr_zero_q [7:9];
  logic        [      1:0][1:0]            cand_valid_q[7:9];
  logic        [      1:0][1:0][ MagW-1:0] level_q     [7:9];
  logic        [      1:0][1:0][QErrW-1:0] qerr_q      [7:9];
  logic        [      1:0][1:0][CostW-1:0] s10_cost_q;
  logic signed [      9:0]                 s9_shift;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      s8_log2w_q      <= s7_log2w_q;
      s8_sp_q         <= s7_sp_q;
      dist_zero_q[7]  <= s7_dist_zero_q;
      zero_ok_q[7]    <= s7_zero_ok_q;
      qerr_zero_q[7]  <= s7_qerr_zero_q;
      cand_valid_q[7] <= s7_valid_q;
      level_q[7]      <= s7_level_q;
      qerr_q[7]       <= s7_qerr_q;
      for (int unsigned q = 0; q < 2; q++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          s8_d2_q[q][p] <= D2W'((2 * DcW)'(s7_dc_q[q][p]) * (2 * DcW)'(s7_dc_q[q][p]) >> VFracW);
        end
      end
    end
    if (valid_q[7]) begin
      s9_log2w_q      <= s8_log2w_q;
      dist_zero_q[8]  <= dist_zero_q[7];
      zero_ok_q[8]    <= zero_ok_q[7];
      qerr_zero_q[8]  <= qerr_zero_q[7];
      cand_valid_q[8] <= cand_valid_q[7];
      level_q[8]      <= level_q[7];
      qerr_q[8]       <= qerr_q[7];
      for (int unsigned q = 0; q < 2; q++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          s9_prod_q[q][p] <= s8_d2_q[q][p] * s8_sp_q;
        end
      end
    end
    if (valid_q[8]) begin
      dist_zero_q[9]  <= dist_zero_q[8];
      zero_ok_q[9]    <= zero_ok_q[8];
      qerr_zero_q[9]  <= qerr_zero_q[8];
      cand_valid_q[9] <= cand_valid_q[8];
      level_q[9]      <= level_q[8];
      qerr_q[9]       <= qerr_q[8];
      for (int unsigned q = 0; q < 2; q++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          s10_cost_q[q][p] <= cand_valid_q[8][q][p] ? shl48(64'(s9_prod_q[q][p]), s9_shift) : '0;
        end
      end
    end
  end

  assign s9_shift = pcfg_q[8].dist_shift + 10'(signed'({6'b0, s9_log2w_q, 1'b0}));

  // ---------------------------------------------------------------------------
  // Output record
  // ---------------------------------------------------------------------------
  always_comb begin
    out_o           = '0;
    out_o.slot      = meta_q[9].slot;
    out_o.job       = meta_q[9].job;
    out_o.scan_pos  = meta_q[9].scan_pos;
    out_o.pos_x     = meta_q[9].pos_x;
    out_o.pos_y     = meta_q[9].pos_y;
    out_o.cg_first  = meta_q[9].cg_first;
    out_o.cg_last   = meta_q[9].cg_last;
    out_o.blk_last  = meta_q[9].blk_last;
    out_o.coef      = meta_q[9].coef;
    out_o.weight    = meta_q[9].weight;
    out_o.dist_zero = dist_zero_q[9];
    out_o.qerr_zero = qerr_zero_q[9];
    out_o.zero_ok   = zero_ok_q[9];
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        out_o.cand[q][p].valid = cand_valid_q[9][q][p];
        out_o.cand[q][p].level = level_q[9][q][p];
        out_o.cand[q][p].cost  = s10_cost_q[q][p];
        out_o.cand[q][p].qerr  = qerr_q[9][q][p];
      end
    end
  end

  assign out_valid_o = valid_q[9];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `DTQ_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `DTQ_ASSERT(SlotConfigured, accept |-> configured_q[in_i.slot])
  `DTQ_ASSERT(SetupBeforeCoefficients, accept |-> (setup_age_q[in_i.slot] == '0))
  `DTQ_ASSERT(CoefficientOfSlotJob, accept |-> (in_i.job == job_q[in_i.slot]))
  `DTQ_ASSERT(VShiftInRange, valid_q[3] |-> (s4_v_shift >= 8'sd4) && (s4_v_shift <= 8'sd31))
  `DTQ_COVER(VSaturated, valid_q[3] && (s4_v_wide >= (VFixW'(1) << VW)))
  `DTQ_COVER(CostSaturated, valid_q[9] && (s10_cost_q[0][0] == '1))

endmodule
