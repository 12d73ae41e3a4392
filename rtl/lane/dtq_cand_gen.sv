// =============================================================================
// dtq_cand_gen.sv : candidate levels and their cost-domain distortions
// =============================================================================

`include "dtq_assert.svh"

module dtq_cand_gen
  import dtq_pkg::*;
  import dtq_cand_pkg::*;
  import dtq_group_pkg::log2_floor8;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch record of the slot and parity of a set-up record on in_i
    input dtq_dispatch_t setup_i,

    // Set-up records and coefficients in issue order, both slots interleaved
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  dtq_cand_in_t in_i,

    // Scaling list of the slot and parity of the record on in_i
    input dtq_scaling_list_t in_list_i,

    // Every record CandLatency cycles after it was accepted
    output logic          out_valid_o,
    output dtq_cand_rec_t out_o
);

  // ---------------------------------------------------------------------------
  // Widths and constant tables
  // ---------------------------------------------------------------------------
  localparam int unsigned CandLatency = 10;
  localparam int unsigned RwW = 20;
  localparam int unsigned RecipW = 24;
  localparam int unsigned VFixW = XMagW + RecipW;
  localparam int unsigned VFracW = 12;
  localparam int unsigned VW = 29;
  localparam int unsigned DiffW = VW + 2;
  localparam int unsigned DcW = 14;
  localparam int unsigned D2W = 16;
  localparam int unsigned SpW = 16;
  localparam int unsigned ProdW = D2W + SpW;
  localparam int unsigned SqW = 2 * XMagW - 1;
  localparam int unsigned SqSplit = 22;
  localparam int unsigned IlMantW = 16;
  localparam int unsigned D0W = SqW + IlMantW;
  localparam int unsigned WaW = WeightW + ScaleW;
  localparam int unsigned CShiftW = XMagW - XFracW + 24;
  localparam int unsigned CorrW = WaW + 10;
  localparam int unsigned CmpW = CShiftW + 2;
  localparam int unsigned IdxProdW = MagW + 1 + WaW;
  localparam logic [MagW-1:0] LevelMaxL = MagW'(LevelMax);
  localparam int unsigned ListIdxW = $clog2(ListSide);

  function automatic logic [256*RwW-1:0] rw_table();
    longint unsigned weight;
    for (int unsigned i = 0; i < 256; i++) begin
      weight               = (i == 0) ? 64'd1 : 64'(i);
      rw_table[i*RwW+:RwW] = RwW'((64'd1 << (19 + 32'(log2_floor8(8'(weight))))) / weight);
    end
  endfunction

  localparam logic [256*RwW-1:0] RwTable = rw_table();

  function automatic logic [ListIdxW-1:0] list_index(logic [PosW-1:0] coord,
                                                     logic [ListShiftW-1:0] shift);
    return ListIdxW'({coord, 3'b000} >> shift);
  endfunction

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
    wide = 128'(value >> (-shift));
    return (wide[127:CostW] != '0) ? '1 : wide[CostW-1:0];
  endfunction

  // Fraction of a joint value in 64ths, jr = round(64 rho / k), as a magnitude
  function automatic logic [XFracW-1:0] joint_fraction(dtq_joint_e joint,
                                                       logic signed [JointRhoW-1:0] rho);
    logic [JointRhoW-1:0] rho_mag;
    rho_mag = rho[JointRhoW-1] ? JointRhoW'(-rho) : JointRhoW'(rho);
    unique case (joint)
      JointMode2: return (rho_mag != '0) ? XFracW'(32) : '0;
      JointMode1, JointMode3: begin
        return rho_mag[1] ? XFracW'(26) : (rho_mag[0] ? XFracW'(13) : '0);
      end
      default:    return '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Block set-up, held per slot and block parity
  // ---------------------------------------------------------------------------
  localparam int unsigned NumEntries = 2 * NumSlots;
  localparam int unsigned EntryW = $clog2(NumEntries);
  localparam int unsigned Stages = CandLatency;

  typedef logic [EntryW-1:0] entry_t;

  logic                         out_of_reset_q;
  logic                         accept;
  entry_t                       in_entry;
  cand_cfg_t                    in_cfg;
  cand_list_cfg_t               in_list;
  dtq_lane_cfg_t                out_cfg;

  // Records in flight, and the block constants that travel with them
  logic           [ Stages-1:0] valid_q;
  logic           [ Stages-1:0] calc_q;
  dtq_cand_in_t                 meta_q         [Stages];
  cand_cfg_t                    pcfg_q         [Stages];
  logic           [WeightW-1:0] weight_q       [Stages];

  assign in_entry = {in_i.slot, in_i.parity};

  dtq_cand_setup u_setup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (accept),
      .in_slot_i   (in_i.slot),
      .in_parity_i (in_i.parity),
      .in_job_i    (in_i.job),
      .in_setup_i  (in_i.setup),
      .setup_i     (setup_i),
      .cfg_o       (in_cfg),
      .list_o      (in_list),
      .out_slot_i  (meta_q[Stages-1].slot),
      .out_parity_i(meta_q[Stages-1].parity),
      .lane_cfg_o  (out_cfg)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: magnitude and weight
  // ---------------------------------------------------------------------------
  logic [WeightW-1:0] in_weight;

  // Nearest-neighbour weight of the position, the DC value at (0, 0)
  always_comb begin
    logic [ListIdxW-1:0] column;
    logic [ListIdxW-1:0] row;
    column    = list_index(in_i.pos_x, in_list.shift_x);
    row       = list_index(in_i.pos_y, in_list.shift_y);
    in_weight = in_list_i.weight[{row, column}];
    if (in_list.flat) begin
      in_weight = WeightW'(16);
    end else if (in_list.dc && (in_i.pos_x == '0) && (in_i.pos_y == '0)) begin
      in_weight = in_list_i.dc;
    end
  end

  assign in_ready_o = out_of_reset_q;
  assign accept     = in_valid_i && in_ready_o;

  // Set-up records pass in valid_q; the datapath registers load on positions only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      valid_q        <= '0;
      calc_q         <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      valid_q        <= {valid_q[Stages-2:0], accept};
      calc_q         <= {calc_q[Stages-2:0], accept && !in_i.setup};
    end
  end

  // Record fields and block constants travel with the coefficient
  always_ff @(posedge clk_i) begin
    if (accept) begin
      meta_q[0]   <= in_i;
      pcfg_q[0]   <= in_cfg;
      weight_q[0] <= in_i.setup ? '0 : in_weight;
    end
    for (int unsigned k = 1; k < Stages; k++) begin
      if (valid_q[k-1]) begin
        meta_q[k]   <= meta_q[k-1];
        pcfg_q[k]   <= pcfg_q[k-1];
        weight_q[k] <= weight_q[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: exact value, reciprocal of the weight
  // ---------------------------------------------------------------------------
  logic [  XMagW-1:0] s1_xmag;
  logic [WeightW-1:0] s1_given;
  logic [WeightW-1:0] s1_weight;
  logic [        2:0] s1_log2w;
  logic [  XMagW-1:0] s2_xmag_q;
  logic [        2:0] s2_log2w_q;
  logic [WeightW-1:0] s2_wnorm_q;
  logic [    RwW-1:0] s2_rw_q;
  logic [    WaW-1:0] s2_wa_q;

  // |xq| is 64 |c'| plus the fraction when rho has the sign of x, else minus it,
  // borrowing one from |c'|. x takes the sign of c', or of rho where c' is 0, so
  // no borrow happens at c' = 0.
  always_comb begin
    logic signed [    CoefW-1:0] coef;
    logic signed [JointRhoW-1:0] rho;
    logic        [   XFracW-1:0] fraction;
    logic                        x_neg;
    logic                        borrow;
    logic        [    CoefW-1:0] base;
    logic        [    CoefW-1:0] step;
    coef     = meta_q[0].coef;
    rho      = meta_q[0].rho;
    fraction = joint_fraction(pcfg_q[0].joint, rho);
    x_neg    = dtq_x_negative(coef, rho);
    borrow   = (fraction != '0) && (rho[JointRhoW-1] != x_neg);
    base     = coef[CoefW-1] ? ~coef : coef;
    step     = coef[CoefW-1] ? CoefW'(!borrow) : {CoefW{borrow}};
    s1_xmag  = {base + step, borrow ? -fraction : fraction};
  end

  // Transform skip takes the flat weight whatever the list holds
  assign s1_given  = (weight_q[0] == '0) ? WeightW'(1) : weight_q[0];
  assign s1_weight = pcfg_q[0].flat ? WeightW'(16) : s1_given;
  assign s1_log2w  = log2_floor8(s1_weight);

  always_ff @(posedge clk_i) begin
    if (calc_q[0]) begin
      s2_xmag_q  <= s1_xmag;
      s2_log2w_q <= s1_log2w;
      s2_wnorm_q <= s1_weight << (3'd7 - s1_log2w);
      s2_rw_q    <= RwTable[s1_weight*RwW+:RwW];
      s2_wa_q    <= WaW'(s1_weight * pcfg_q[0].scale_a);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: step reciprocal, weight square, square of the exact value, exact step
  // ---------------------------------------------------------------------------
  localparam int unsigned MFullW = RwW + RaW;

  logic [ MFullW-1:0] s3_recip_q;
  logic [  XMagW-1:0] s3_xmag_q;
  logic [        2:0] s3_log2w_q;
  logic [       15:0] s3_wsq_q;
  logic [    SqW-1:0] s3_sq_q;
  logic [    WaW-1:0] s3_wa_q;
  logic [CShiftW-1:0] s3_cshift_q;
  logic [  CorrW-1:0] s3_corr_q;

  // X = |xq| * 2^(E + 10) / 64 only meets integer thresholds, so its floor
  // gives the same compares
  always_ff @(posedge clk_i) begin
    if (calc_q[1]) begin
      s3_xmag_q   <= s2_xmag_q;
      s3_log2w_q  <= s2_log2w_q;
      s3_recip_q  <= s2_rw_q * pcfg_q[1].recip_a;
      s3_wsq_q    <= s2_wnorm_q * s2_wnorm_q;
      s3_sq_q     <= SqW'(s2_xmag_q * s2_xmag_q);
      s3_wa_q     <= s2_wa_q;
      s3_cshift_q <= CShiftW'(((CShiftW + XFracW)'(s2_xmag_q) << pcfg_q[1].exact_shift) >> XFracW);
      unique case (pcfg_q[1].mode)
        ModeDz:     s3_corr_q <= CorrW'(s2_wa_q * pcfg_q[1].dz_offset) << 1;
        ModeScalar: s3_corr_q <= CorrW'(s2_wa_q) << 9;
        default:    s3_corr_q <= '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: scaled magnitude, position scale, zero distortion partials, thresholds
  // ---------------------------------------------------------------------------
  logic [                2:0]           s4_log2w_q;
  logic [          VFixW-1:0]           s4_vfix_q;
  logic [               31:0]           s4_sp_full_q;
  logic [SqSplit+IlMantW-1:0]           s4_zero_lo_q;
  logic [    D0W-SqSplit-1:0]           s4_zero_hi_q;
  logic [            WaW-1:0]           s4_wa_q;
  logic [                1:0][CmpW-1:0] s4_cplus_q;
  logic [         RecipW-1:0]           s3_recip;

  assign s3_recip = RecipW'(s3_recip_q >> 14);

  always_ff @(posedge clk_i) begin
    if (calc_q[2]) begin
      s4_log2w_q    <= s3_log2w_q;
      s4_vfix_q     <= s3_xmag_q * s3_recip;
      s4_sp_full_q  <= s3_wsq_q * pcfg_q[2].ds_mant;
      s4_zero_lo_q  <= s3_sq_q[SqSplit-1:0] * pcfg_q[2].il_mant;
      s4_zero_hi_q  <= s3_sq_q[SqW-1:SqSplit] * pcfg_q[2].il_mant;
      s4_wa_q       <= s3_wa_q;
      s4_cplus_q[0] <= CmpW'(s3_cshift_q) + CmpW'(s3_corr_q);
      s4_cplus_q[1] <= CmpW'(s3_cshift_q) + (CmpW'(s3_wa_q) << 10);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: v, position scale, zero distortion sum
  // ---------------------------------------------------------------------------
  logic        [      2:0]           s5_log2w_q;
  logic        [   VW-1:0]           s5_v_q;
  logic        [  SpW-1:0]           s5_sp_q;
  logic        [  D0W-1:0]           s5_zero_q;
  logic        [  WaW-1:0]           s5_wa_q;
  logic        [      1:0][CmpW-1:0] s5_cplus_q;
  logic signed [      7:0]           s4_v_shift;
  logic        [VFixW-1:0]           s4_v_wide;
  logic        [   VW-1:0]           s4_v;

  assign s4_v_shift = 8'(pcfg_q[3].v_shift) + 8'(signed'({5'b0, s4_log2w_q}));

  always_comb begin
    s4_v_wide = (s4_v_shift <= 8'sd0) ? s4_vfix_q : (s4_vfix_q >> s4_v_shift);
    s4_v      = (s4_v_wide >= (VFixW'(1) << VW)) ? '1 : VW'(s4_v_wide);
  end

  always_ff @(posedge clk_i) begin
    if (calc_q[3]) begin
      s5_log2w_q <= s4_log2w_q;
      s5_v_q     <= s4_v;
      s5_sp_q    <= SpW'(s4_sp_full_q >> 16);
      s5_zero_q  <= D0W'(s4_zero_lo_q) + (D0W'(s4_zero_hi_q) << SqSplit);
      s5_wa_q    <= s4_wa_q;
      s5_cplus_q <= s4_cplus_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: levels from v, the first of them at most one below the exact index
  // ---------------------------------------------------------------------------
  // Each quantizer gets three consecutive levels: index - 1 to index + 1 for RDOQ and SDH,
  // index to index + 2 otherwise. The exact compare later picks two neighbours among them.
  localparam int unsigned NumSlotsQ = 3;
  localparam int unsigned LvlW = MagW + 4;
  localparam int unsigned SumW = VW + 2;

  typedef logic signed [LvlW-1:0] lvl_t;

  logic        [          2:0]                s6_log2w_q;
  logic        [VW-VFracW-1:0]                s6_v_hi_q;
  logic        [   VFracW-1:0]                s6_v_lo_q;
  logic        [      SpW-1:0]                s6_sp_q;
  logic        [    CostW-1:0]                s6_dist_zero_q;
  logic signed [    QErrW-1:0]                s6_qerr_zero_q;
  logic        [      WaW-1:0]                s6_wa_q;
  logic        [          1:0][     CmpW-1:0] s6_cplus_q;
  lvl_t        [          1:0][NumSlotsQ-1:0] s6_level_q;
  logic        [          1:0][       MagW:0] s6_next_q;
  logic        [          1:0]                s6_top_q;
  lvl_t        [          1:0][NumSlotsQ-1:0] s5_level;
  logic        [          1:0][       MagW:0] s5_next;
  logic        [          1:0]                s5_top;

  // Offsets are constants or the dead-zone offset beside a constant, so no adder precedes v's
  always_comb begin
    logic        [MagW-1:0] limit;
    logic signed [SumW-1:0] offset;
    logic signed [SumW-1:0] sum;
    lvl_t                   raw       [NumSlotsQ];
    int                     shift;
    int                     base_slot;
    limit     = (pcfg_q[4].mode == ModeDq) ? LevelMaxL - MagW'(1) : LevelMaxL;
    shift     = (pcfg_q[4].mode == ModeDq) ? VFracW + 1 : VFracW;
    base_slot = (pcfg_q[4].mode == ModeScalar) ? 1 : 0;
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned j = 0; j < NumSlotsQ; j++) begin
        unique case (pcfg_q[4].mode)
          ModeDz:  offset = SumW'({2'(j), pcfg_q[4].dz_offset, 3'b000});
          ModeDq:  offset = SumW'({2'(j), q[0], 12'b0});
          default: offset = SumW'(2048) + SumW'(4096) * SumW'(j) - SumW'(4096);
        endcase
        sum    = SumW'(s5_v_q) + offset;
        raw[j] = LvlW'(sum >>> shift);
      end
      s5_top[q] = (raw[base_slot] >= lvl_t'(limit));
      for (int unsigned j = 0; j < NumSlotsQ; j++) begin
        s5_level[q][j] = s5_top[q] ? lvl_t'(limit) + lvl_t'(j) - lvl_t'(base_slot) : raw[j];
      end
      s5_next[q] = (MagW + 1)'(s5_level[q][base_slot+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (calc_q[4]) begin
      s6_log2w_q     <= s5_log2w_q;
      s6_v_hi_q      <= s5_v_q[VW-1:VFracW];
      s6_v_lo_q      <= s5_v_q[VFracW-1:0];
      s6_sp_q        <= s5_sp_q;
      s6_dist_zero_q <= shl48(64'(s5_zero_q), pcfg_q[4].zero_shift);
      s6_qerr_zero_q <= (s5_v_q > VW'(32767)) ? 16'sd32767 : QErrW'(s5_v_q);
      s6_wa_q        <= s5_wa_q;
      s6_cplus_q     <= s5_cplus_q;
      s6_level_q     <= s5_level;
      s6_next_q      <= s5_next;
      s6_top_q       <= s5_top;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: exact threshold product, errors of the three levels
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    valid;
    logic [MagW-1:0]         level;
    logic signed [QErrW-1:0] qerr;
  } opt_t;

  logic        [      2:0]                         s7_log2w_q;
  logic        [  SpW-1:0]                         s7_sp_q;
  logic        [CostW-1:0]                         s7_dist_zero_q;
  logic signed [QErrW-1:0]                         s7_qerr_zero_q;
  logic        [      1:0][     CmpW-1:0]          s7_cplus_q;
  logic        [      1:0][ IdxProdW-1:0]          s7_prod_q;
  logic        [      1:0]                         s7_top_q;
  opt_t        [      1:0][NumSlotsQ-1:0]          s7_opt_q;
  logic        [      1:0][NumSlotsQ-1:0][DcW-1:0] s7_dc_q;

  // The error is v - r * 2^12, so only the integer part needs a subtract
  always_ff @(posedge clk_i) begin
    lvl_t                           level;
    logic signed [        LvlW+1:0] recon;
    logic signed [DiffW-VFracW-1:0] diff_hi;
    logic signed [       DiffW-1:0] diff;
    logic                           valid;
    logic                           in_range;
    if (calc_q[5]) begin
      s7_log2w_q     <= s6_log2w_q;
      s7_sp_q        <= s6_sp_q;
      s7_dist_zero_q <= s6_dist_zero_q;
      s7_qerr_zero_q <= s6_qerr_zero_q;
      s7_cplus_q     <= s6_cplus_q;
      s7_top_q       <= s6_top_q;
      for (int unsigned q = 0; q < 2; q++) begin
        s7_prod_q[q] <= IdxProdW'(s6_next_q[q]) * IdxProdW'(s6_wa_q);
        for (int unsigned j = 0; j < NumSlotsQ; j++) begin
          level = s6_level_q[q][j];
          recon = (LvlW + 2)'(level);
          if (pcfg_q[5].mode == ModeDq) begin
            recon = (q == 0) ? (recon <<< 1) : ((recon <<< 1) - (LvlW + 2)'(1));
          end
          valid    = (level >= lvl_t'(1)) && ((q == 0) || (pcfg_q[5].mode == ModeDq));
          diff_hi  = (DiffW - VFracW)'((LvlW + 2)'(signed'({1'b0, s6_v_hi_q})) - recon);
          diff     = {diff_hi, s6_v_lo_q};
          in_range = (diff >= -DiffW'(16383)) && (diff <= DiffW'(16383));
          s7_opt_q[q][j].valid <= valid;
          s7_opt_q[q][j].level <= valid ? MagW'(level) : '0;
          if (!valid) begin
            s7_opt_q[q][j].qerr <= '0;
            s7_dc_q[q][j]       <= '0;
          end else begin
            s7_opt_q[q][j].qerr <= (diff > DiffW'(32767)) ? 16'sd32767 :
                                   (diff < -DiffW'(32768)) ? -16'sd32768 : QErrW'(diff);
            s7_dc_q[q][j] <= !in_range ? DcW'(16383) :
                             diff[DiffW-1] ? DcW'(-diff[DcW-1:0]) : diff[DcW-1:0];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: exact compare, squares
  // ---------------------------------------------------------------------------
  logic        [      2:0]                         s8_log2w_q;
  logic        [  SpW-1:0]                         s8_sp_q;
  logic        [CostW-1:0]                         s8_dist_zero_q;
  logic signed [QErrW-1:0]                         s8_qerr_zero_q;
  logic        [      1:0]                         s8_up_q;
  opt_t        [      1:0][NumSlotsQ-1:0]          s8_opt_q;
  logic        [      1:0][NumSlotsQ-1:0][D2W-1:0] s8_d2_q;

  always_ff @(posedge clk_i) begin
    logic [CmpW-1:0] threshold;
    if (calc_q[6]) begin
      s8_log2w_q     <= s7_log2w_q;
      s8_sp_q        <= s7_sp_q;
      s8_dist_zero_q <= s7_dist_zero_q;
      s8_qerr_zero_q <= s7_qerr_zero_q;
      s8_opt_q       <= s7_opt_q;
      for (int unsigned q = 0; q < 2; q++) begin
        threshold = CmpW'(s7_prod_q[q]) << ((pcfg_q[6].mode == ModeDq) ? 11 : 10);
        s8_up_q[q] <= !s7_top_q[q] && (s7_cplus_q[q] >= threshold);
        for (int unsigned j = 0; j < NumSlotsQ; j++) begin
          s8_d2_q[q][j] <= D2W'((2 * DcW)'(s7_dc_q[q][j]) * (2 * DcW)'(s7_dc_q[q][j]) >> VFracW);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 9: pick two neighbours, scale
  // ---------------------------------------------------------------------------
  logic        [      2:0]                 s9_log2w_q;
  logic        [CostW-1:0]                 s9_dist_zero_q;
  logic signed [QErrW-1:0]                 s9_qerr_zero_q;
  logic                                    s9_zero_ok_q;
  opt_t        [      1:0][1:0]            s9_cand_q;
  logic        [      1:0][1:0][ProdW-1:0] s9_prod_q;
  opt_t        [      1:0][1:0]            s8_cand;
  logic        [      1:0][1:0][  D2W-1:0] s8_cand_d2;
  logic                                    s8_zero_ok;

  // Two neighbouring levels have opposite parities
  always_comb begin
    opt_t           low;
    opt_t           high;
    logic [D2W-1:0] low_d2;
    logic [D2W-1:0] high_d2;
    for (int unsigned q = 0; q < 2; q++) begin
      low     = s8_up_q[q] ? s8_opt_q[q][1] : s8_opt_q[q][0];
      high    = s8_up_q[q] ? s8_opt_q[q][2] : s8_opt_q[q][1];
      low_d2  = s8_up_q[q] ? s8_d2_q[q][1] : s8_d2_q[q][0];
      high_d2 = s8_up_q[q] ? s8_d2_q[q][2] : s8_d2_q[q][1];
      if (pcfg_q[7].mode == ModeDz) begin
        high    = '0;
        high_d2 = '0;
      end
      s8_cand[q][0]    = low.level[0] ? high : low;
      s8_cand[q][1]    = low.level[0] ? low : high;
      s8_cand_d2[q][0] = low.level[0] ? high_d2 : low_d2;
      s8_cand_d2[q][1] = low.level[0] ? low_d2 : high_d2;
    end
    s8_zero_ok = (pcfg_q[7].mode != ModeDz) || (!s8_cand[0][0].valid && !s8_cand[0][1].valid);
  end

  always_ff @(posedge clk_i) begin
    if (calc_q[7]) begin
      s9_log2w_q     <= s8_log2w_q;
      s9_dist_zero_q <= s8_dist_zero_q;
      s9_qerr_zero_q <= s8_qerr_zero_q;
      s9_zero_ok_q   <= s8_zero_ok;
      s9_cand_q      <= s8_cand;
      for (int unsigned q = 0; q < 2; q++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          s9_prod_q[q][p] <= s8_cand_d2[q][p] * s8_sp_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: shift into the cost domain
  // ---------------------------------------------------------------------------
  logic        [CostW-1:0]                 s10_dist_zero_q;
  logic signed [QErrW-1:0]                 s10_qerr_zero_q;
  logic                                    s10_zero_ok_q;
  opt_t        [      1:0][1:0]            s10_cand_q;
  logic        [      1:0][1:0][CostW-1:0] s10_cost_q;
  logic signed [      9:0]                 s9_shift;

  assign s9_shift = pcfg_q[8].dist_shift + 10'(signed'({6'b0, s9_log2w_q, 1'b0}));

  always_ff @(posedge clk_i) begin
    if (calc_q[8]) begin
      s10_dist_zero_q <= s9_dist_zero_q;
      s10_qerr_zero_q <= s9_qerr_zero_q;
      s10_zero_ok_q   <= s9_zero_ok_q;
      s10_cand_q      <= s9_cand_q;
      for (int unsigned q = 0; q < 2; q++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          s10_cost_q[q][p] <= s9_cand_q[q][p].valid ? shl48(64'(s9_prod_q[q][p]), s9_shift) : '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output record
  // ---------------------------------------------------------------------------
  // A set-up record takes its configuration from the entry, which no later
  // set-up can overwrite while a record of the entry is in flight
  always_comb begin
    out_o           = '0;
    out_o.slot      = meta_q[Stages-1].slot;
    out_o.parity    = meta_q[Stages-1].parity;
    out_o.job       = meta_q[Stages-1].job;
    out_o.setup     = meta_q[Stages-1].setup;
    out_o.scan_pos  = meta_q[Stages-1].scan_pos;
    out_o.pos_x     = meta_q[Stages-1].pos_x;
    out_o.pos_y     = meta_q[Stages-1].pos_y;
    out_o.blk_first = meta_q[Stages-1].blk_first;
    out_o.cg_first  = meta_q[Stages-1].cg_first;
    out_o.cg_last   = meta_q[Stages-1].cg_last;
    out_o.blk_last  = meta_q[Stages-1].blk_last;
    out_o.coef      = meta_q[Stages-1].coef;
    out_o.rho       = meta_q[Stages-1].rho;
    out_o.weight    = weight_q[Stages-1];
    if (meta_q[Stages-1].setup) begin
      out_o.cfg = out_cfg;
    end else begin
      out_o.dist_zero = s10_dist_zero_q;
      out_o.qerr_zero = s10_qerr_zero_q;
      out_o.zero_ok   = s10_zero_ok_q;
      for (int unsigned q = 0; q < 2; q++) begin
        for (int unsigned p = 0; p < 2; p++) begin
          out_o.cand[q][p].valid = s10_cand_q[q][p].valid;
          out_o.cand[q][p].level = s10_cand_q[q][p].level;
          out_o.cand[q][p].cost  = s10_cost_q[q][p];
          out_o.cand[q][p].qerr  = s10_cand_q[q][p].qerr;
        end
      end
    end
  end

  assign out_valid_o = valid_q[Stages-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic        [NumEntries-1:0] in_flight;
  logic                         list_read;
  logic                         setup_go;
  logic signed [ JointRhoW-1:0] s1_rho;

  assign setup_go  = accept && in_i.setup;
  assign s1_rho    = meta_q[0].rho;
  assign list_read = accept && !in_i.setup && !in_list.flat;

  always_comb begin
    in_flight = '0;
    for (int unsigned k = 0; k < Stages; k++) begin
      if (valid_q[k]) begin
        in_flight[{meta_q[k].slot, meta_q[k].parity}] = 1'b1;
      end
    end
  end

  `DTQ_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `DTQ_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `DTQ_ASSERT(SetupAfterEntryDrained, setup_go |-> !in_flight[in_entry])
  `DTQ_ASSERT(SetupNotFirst, accept && in_i.setup |-> !in_i.blk_first)
  `DTQ_ASSERT(OrdinaryRhoZero, calc_q[0] && (pcfg_q[0].joint == JointNone) |-> (s1_rho == '0))
  `DTQ_ASSERT(JointRhoInRange, calc_q[0] |-> (s1_rho >= -3'sd2) && (s1_rho <= 3'sd2))
  `DTQ_ASSERT(
      HalfRhoInRange,
      calc_q[0] && (pcfg_q[0].joint == JointMode2) |-> (s1_rho >= -3'sd1) && (s1_rho <= 3'sd1))
  `DTQ_COVER(ZeroCoefJointValue, calc_q[0] && (meta_q[0].coef == '0) && (s1_rho != '0))
  `DTQ_COVER(JointBorrow, calc_q[0] && (s1_xmag[XFracW-1:0] > 6'd32))
  `DTQ_COVER(LargestJointValue, calc_q[0] && (s1_xmag == XMagW'(64 * 32768 + 26)))
  `DTQ_ASSERT(VShiftInRange, calc_q[3] |-> (s4_v_shift >= 8'sd10) && (s4_v_shift <= 8'sd37))
  `DTQ_COVER(VSaturated, calc_q[3] && (s4_v_wide >= (VFixW'(1) << VW)))
  `DTQ_COVER(CostSaturated, calc_q[9] && (s10_cost_q[0][0] == '1))
  `DTQ_COVER(ExactStepUp, calc_q[7] && s8_up_q[0])
  `DTQ_COVER(FlatWeightForced, accept && !in_i.setup && in_list.flat)
  `DTQ_ASSERT(FlatSlotWeight, calc_q[0] && pcfg_q[0].flat |-> (weight_q[0] == 8'd16))
  `DTQ_ASSERT(ListKnownOnPosition, list_read |-> !$isunknown(in_list_i))
  `DTQ_COVER(ListDcTaken, list_read && in_list.dc && (in_i.pos_x == '0) && (in_i.pos_y == '0))
  `DTQ_COVER(TransformSkipDz, calc_q[9] && pcfg_q[9].flat && (pcfg_q[9].mode == ModeDz))
  `DTQ_COVER(ExactStepUpQ1, calc_q[7] && (pcfg_q[7].mode == ModeDq) && s8_up_q[1])
  `DTQ_COVER(SetupBesideOtherParity, setup_go && in_flight[{in_i.slot, !in_i.parity}])
  `DTQ_COVER(FirstPositionAfterSetup, accept && in_i.blk_first && in_flight[in_entry])

endmodule
