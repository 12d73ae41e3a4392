// =============================================================================
// dtq_rate_est.sv : lane rate RAM and pre-loop edge sums
// =============================================================================

`include "dtq_assert.svh"

module dtq_rate_est
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Rate-row broadcast
    input logic         rate_wr_valid_i,
    input dtq_rate_wr_t rate_wr_i,

    // Slot setup at block start
    input  logic          [NumSlots-1:0] cfg_valid_i,
    input  dtq_lane_cfg_t [NumSlots-1:0] cfg_i,
    output logic          [NumSlots-1:0] cfg_done_o,

    // Candidate records
    input logic          cand_valid_i,
    input dtq_cand_rec_t cand_i,

    // Position records to the loop
    output logic         pos_valid_o,
    output dtq_pos_rec_t pos_o
);

  localparam int unsigned ConvW = RateW + 16;
  localparam int unsigned LoadStepW = 2;

  typedef logic [RateW-1:0] entry_t;
  typedef logic [ConvW-1:0] conv_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [CostW-1:0] sat_add(input logic [CostW-1:0] a,
                                               input logic [CostW-1:0] b);
    logic [CostW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[CostW] ? '1 : sum[CostW-1:0];
  endfunction

  function automatic logic [1:0] diag_class(input logic [PosW-1:0] x, input logic [PosW-1:0] y);
    logic [PosW:0] d;
    d = {1'b0, x} + {1'b0, y};
    if (d < 6'd2) begin
      return 2'd0;
    end
    if (d < 6'd5) begin
      return 2'd1;
    end
    if (d < 6'd10) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // ---------------------------------------------------------------------------
  // Rate RAM, rows 0 to 15 of both banks
  // ---------------------------------------------------------------------------
  logic                    ram_we;
  logic [RateRamAddrW-1:0] ram_waddr;
  logic                    ram_re;
  logic [RateRamAddrW-1:0] ram_raddr;
  logic [    RateRowW-1:0] ram_rdata;

  assign ram_we    = rate_wr_valid_i && (rate_wr_i.row < RateRowAddrW'(RateBankRows));
  assign ram_waddr = {rate_wr_i.bank, rate_wr_i.row[3:0]};

  dtq_ram_1r1w #(
      .Depth(NumBanks * RateBankRows),
      .Width(RateRowW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(rate_wr_i.data),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  entry_t [RateEntries-1:0] row_entry;
  assign row_entry = ram_rdata[RateEntries*RateW-1:0];

  // ---------------------------------------------------------------------------
  // Slot setup and block rows
  // ---------------------------------------------------------------------------
  dtq_lane_cfg_t [ NumSlots-1:0]                         cfg_q;
  logic          [ NumSlots-1:0]                         load_busy_q;
  logic          [ NumSlots-1:0][    LoadStepW-1:0]      load_step_q;
  logic          [ NumSlots-1:0]                         cfg_done_q;
  entry_t        [ NumSlots-1:0][NumLastGroups-1:0]      last_x_q;
  entry_t        [ NumSlots-1:0][NumLastGroups-1:0]      last_y_q;
  entry_t        [ NumSlots-1:0][              1:0][1:0] csbf_q;
  logic                                                  load_rd_q;
  logic                                                  load_slot_q;
  logic          [LoadStepW-1:0]                         load_kind_q;
  logic                                                  load_go;
  logic                                                  load_slot;

  // One block-row read in a cycle without a candidate, slot 0 first
  assign load_go   = !cand_valid_i && (load_busy_q != '0);
  assign load_slot = !load_busy_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q       <= '0;
      load_busy_q <= '0;
      load_step_q <= '0;
      cfg_done_q  <= '0;
      load_rd_q   <= 1'b0;
      load_slot_q <= 1'b0;
      load_kind_q <= '0;
    end else begin
      load_rd_q <= load_go;
      if (load_go) begin
        load_slot_q <= load_slot;
        load_kind_q <= load_step_q[load_slot];
        if (load_step_q[load_slot] == LoadStepW'(2)) begin
          load_busy_q[load_slot] <= 1'b0;
          load_step_q[load_slot] <= '0;
        end else begin
          load_step_q[load_slot] <= load_step_q[load_slot] + 1'b1;
        end
      end
      if (load_rd_q && (load_kind_q == LoadStepW'(2))) begin
        cfg_done_q[load_slot_q] <= 1'b1;
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (cfg_valid_i[s]) begin
          cfg_q[s]       <= cfg_i[s];
          load_busy_q[s] <= 1'b1;
          load_step_q[s] <= '0;
          cfg_done_q[s]  <= 1'b0;
        end
      end
    end
  end

  assign cfg_done_o = cfg_done_q;

  // Last-position and group-flag entries of the slot's job
  always_ff @(posedge clk_i) begin
    if (load_rd_q) begin
      for (int g = 0; g < NumLastGroups; g++) begin
        if (load_kind_q == LoadStepW'(0)) begin
          last_x_q[load_slot_q][g] <= row_entry[10*(32'(cfg_q[load_slot_q].log2w)-2)+g];
        end
        if (load_kind_q == LoadStepW'(1)) begin
          last_y_q[load_slot_q][g] <= row_entry[10*(32'(cfg_q[load_slot_q].log2h)-2)+g];
        end
      end
      if (load_kind_q == LoadStepW'(2)) begin
        for (int c = 0; c < 2; c++) begin
          for (int v = 0; v < 2; v++) begin
            csbf_q[load_slot_q][c][v] <= row_entry[(cfg_q[load_slot_q].chroma?4 : 0)+2*c+v];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: row read, candidate order, bypass bits
  // ---------------------------------------------------------------------------
  logic                             bank_a;
  logic                             chroma_a;
  logic [3:0]                       row_a;
  logic                             dq_a;
  logic [1:0][      1:0]            lvl_valid_a;
  logic [1:0][      1:0][ MagW-1:0] lvl_a;
  logic [1:0][QErrW-1:0]            qerr_a;
  logic [1:0][      1:0][CostW-1:0] dist_a;
  logic                             swap_a;

  assign bank_a = cfg_q[cand_i.slot].bank;
  assign dq_a = cfg_q[cand_i.slot].dq;
  assign chroma_a = cfg_q[cand_i.slot].chroma;
  assign row_a = chroma_a ? {2'b01, diag_class(
      cand_i.pos_x, cand_i.pos_y
  )} : {2'b00, diag_class(
      cand_i.pos_x, cand_i.pos_y
  )};

  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = '0;
    if (cand_valid_i) begin
      ram_re    = 1'b1;
      ram_raddr = {bank_a, row_a};
    end else if (load_go) begin
      ram_re = 1'b1;
      ram_raddr = {
        cfg_q[load_slot].bank,
        RateRowLast + 4'({cfg_q[load_slot].chroma, 1'b0})
                   + 4'(load_step_q[load_slot] == LoadStepW'(1))
      };
      if (load_step_q[load_slot] == LoadStepW'(2)) begin
        ram_raddr = {cfg_q[load_slot].bank, RateRowFlags};
      end
    end
  end

  // Nonzero candidates: scalar jobs smaller magnitude first in quantizer 0,
  // DQ jobs by parity in both quantizers
  always_comb begin
    logic [1:0][1:0] valid;
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        valid[q][c] = cand_i.cand[q][c].valid && (cand_i.cand[q][c].level != '0);
      end
    end
    swap_a = !dq_a && ((valid[0] == 2'b11) ? (cand_i.cand[0][1].level < cand_i.cand[0][0].level)
                                           : (valid[0] == 2'b10));
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        lvl_a[q][c]  = cand_i.cand[q][c^int'(swap_a)].level;
        dist_a[q][c] = cand_i.cand[q][c^int'(swap_a)].cost;
      end
    end
    for (int c = 0; c < 2; c++) begin
      qerr_a[c] = cand_i.cand[0][c^int'(swap_a)].qerr;
    end
    if (dq_a) begin
      lvl_valid_a = valid;
    end else begin
      lvl_valid_a[0] = (valid[0] == 2'b11) ? 2'b11 : ((valid[0] != 2'b00) ? 2'b01 : 2'b00);
      lvl_valid_a[1] = 2'b00;
    end
  end

  typedef struct packed {
    logic                                    slot;
    logic [JobIdW-1:0]                       job;
    logic [CgPosW-1:0]                       cg_x;
    logic [CgPosW-1:0]                       cg_y;
    logic                                    dc_cg;
    logic [3:0]                              cg_pos;
    logic                                    cg_first;
    logic                                    cg_last;
    logic                                    blk_last;
    logic signed [CoefW-1:0]                 coef;
    logic [WeightW-1:0]                      weight;
    logic                                    zero_ok;
    logic [1:0][1:0]                         lvl_valid;
    logic [1:0][1:0][MagW-1:0]               lvl;
    logic [1:0][QErrW-1:0]                   qerr;
    logic [QErrW-1:0]                        qerr_zero;
    logic [CostW-1:0]                        dist_zero;
    logic [1:0][1:0][CostW-1:0]              dist_lvl;
    logic [1:0][1:0][NumRiceParams-1:0][5:0] bypass;
    logic [3:0]                              group_x;
    logic [3:0]                              group_y;
    logic [3:0]                              suffix;
  } stage_a_t;

  stage_a_t a_d;
  stage_a_t a_q;
  logic     a_valid_q;

  always_comb begin
    a_d           = '0;
    a_d.slot      = cand_i.slot;
    a_d.job       = cand_i.job;
    a_d.cg_x      = cand_i.pos_x[PosW-1:2];
    a_d.cg_y      = cand_i.pos_y[PosW-1:2];
    a_d.dc_cg     = (cand_i.scan_pos[ScanPosW-1:4] == '0);
    a_d.cg_pos    = cand_i.scan_pos[3:0];
    a_d.cg_first  = cand_i.cg_first;
    a_d.cg_last   = cand_i.cg_last;
    a_d.blk_last  = cand_i.blk_last;
    a_d.coef      = cand_i.coef;
    a_d.weight    = cand_i.weight;
    a_d.zero_ok   = cand_i.zero_ok;
    a_d.lvl_valid = lvl_valid_a;
    a_d.lvl       = lvl_a;
    a_d.qerr      = qerr_a;
    a_d.qerr_zero = cand_i.qerr_zero;
    a_d.dist_zero = cand_i.dist_zero;
    a_d.dist_lvl  = dist_a;
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < NumRiceParams; k++) begin
          a_d.bypass[q][c][k] = dtq_bypass_bits(lvl_a[q][c], 2'(k));
        end
      end
    end
    a_d.group_x = dtq_last_group(cand_i.pos_x);
    a_d.group_y = dtq_last_group(cand_i.pos_y);
    a_d.suffix  = 4'(dtq_last_suffix(a_d.group_x)) + 4'(dtq_last_suffix(a_d.group_y));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= cand_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      a_q <= a_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: entry conversion and partial sums
  // ---------------------------------------------------------------------------
  logic [CostPointW-1:0] fb_b;
  conv_t [RateEntries-1:0] conv_b;
  logic [1:0][1:0][NumGtxClasses-1:0][RateSumW-1:0] flag_sum_b;
  logic [1:0][1:0][NumRiceParams-1:0][CostW-1:0] base_b;
  logic [NumStateSets-1:0][NumCsbfClasses-1:0][NumSigClasses-1:0][1:0][RateSumW-1:0] sig_sum_b;
  logic [CostW-1:0] last_cost_b;
  logic [NumCsbfClasses-1:0][RateSumW-1:0] csbf_one_b;
  logic [1:0][RateSumW-1:0] csbf_zero_b;
  logic [CostW-1:0] zero_acc_b;
  logic skip_ok_b;
  logic [NumSlots-1:0][CostW-1:0] zero_acc_q;
  logic [NumSlots-1:0] skip_ok_q;

  // Cost binary point of the slot, 0 to 24
  assign fb_b = CostPointW'(cfg_q[a_q.slot].rate_shift + RateShiftW'(RateFracW));

  // U8.8 entry to the cost domain, floor(e * 2^fb / 2^8)
  function automatic conv_t conv(input entry_t e, input logic [CostPointW-1:0] fb);
    logic [ConvW+RateFracW-1:0] wide;
    wide = (ConvW + RateFracW)'(e) << fb;
    return conv_t'(wide >> RateFracW);
  endfunction

  always_comb begin
    for (int e = 0; e < RateEntries; e++) begin
      conv_b[e] = conv(row_entry[e], fb_b);
    end

    // gt1, parity and gt3 entries by gtx class
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        for (int g = 0; g < NumGtxClasses; g++) begin
          logic [MagW-1:0] lv;
          lv = a_q.lvl[q][c];
          flag_sum_b[q][c][g] = RateSumW'(conv_b[24+6*g+((lv>MagW'(1))?1 : 0)]);
          if (lv > MagW'(1)) begin
            flag_sum_b[q][c][g] = flag_sum_b[q][c][g] + RateSumW'(conv_b[24+6*g+2+int'(lv[0])])
                + RateSumW'(conv_b[24+6*g+4+((lv > MagW'(3)) ? 1 : 0)]);
          end
        end
        for (int k = 0; k < NumRiceParams; k++) begin
          base_b[q][c][k] = sat_add(a_q.dist_lvl[q][c], CostW'(a_q.bypass[q][c][k]) << fb_b);
        end
      end
    end

    // Group flag of a coded CG, charged on the CG's last coefficient
    csbf_one_b  = '0;
    csbf_zero_b = '0;
    for (int c = 0; c < 2; c++) begin
      csbf_zero_b[c] = RateSumW'(conv(csbf_q[a_q.slot][c][0], fb_b));
      if (a_q.cg_last) begin
        csbf_one_b[c] = RateSumW'(conv(csbf_q[a_q.slot][c][1], fb_b));
      end
    end

    for (int ss = 0; ss < NumStateSets; ss++) begin
      for (int b = 0; b < NumCsbfClasses; b++) begin
        for (int cl = 0; cl < NumSigClasses; cl++) begin
          for (int v = 0; v < 2; v++) begin
            sig_sum_b[ss][b][cl][v] = RateSumW'(conv_b[8*ss+2*cl+v]) + csbf_one_b[b];
          end
        end
      end
    end

    last_cost_b = CostW'(conv(last_x_q[a_q.slot][a_q.group_x], fb_b)) +
        CostW'(conv(last_y_q[a_q.slot][a_q.group_y], fb_b)) + (CostW'(a_q.suffix) << fb_b);

    zero_acc_b = sat_add(a_q.cg_first ? '0 : zero_acc_q[a_q.slot], a_q.dist_zero);
    skip_ok_b = (a_q.cg_first || skip_ok_q[a_q.slot]) && a_q.zero_ok;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_acc_q <= '0;
      skip_ok_q  <= '0;
    end else if (a_valid_q) begin
      zero_acc_q[a_q.slot] <= zero_acc_b;
      skip_ok_q[a_q.slot]  <= skip_ok_b;
    end
  end

  typedef struct packed {
    stage_a_t                                                                          a;
    logic [1:0][1:0][NumGtxClasses-1:0][RateSumW-1:0]                                  flag_sum;
    logic [1:0][1:0][NumRiceParams-1:0][CostW-1:0]                                     base;
    logic [NumStateSets-1:0][NumCsbfClasses-1:0][NumSigClasses-1:0][1:0][RateSumW-1:0] sig_sum;
    logic [CostW-1:0]                                                                  last_cost;
    logic [1:0][RateSumW-1:0]                                                          csbf_zero;
    logic [CostW-1:0]                                                                  zero_acc;
    logic                                                                              skip_ok;
    logic [NumSigClasses-1:0][1:0][RateW-1:0]                                          sig_entry;
    logic [NumGtxClasses-1:0][NumGtxFlags-1:0][RateW-1:0]                              gtx_entry;
  } stage_b_t;

  stage_b_t b_d;
  stage_b_t b_q;
  logic     b_valid_q;

  always_comb begin
    b_d           = '0;
    b_d.a         = a_q;
    b_d.flag_sum  = flag_sum_b;
    b_d.base      = base_b;
    b_d.sig_sum   = sig_sum_b;
    b_d.last_cost = last_cost_b;
    b_d.csbf_zero = csbf_zero_b;
    b_d.zero_acc  = zero_acc_b;
    b_d.skip_ok   = skip_ok_b;
    for (int cl = 0; cl < NumSigClasses; cl++) begin
      for (int v = 0; v < 2; v++) begin
        b_d.sig_entry[cl][v] = row_entry[2*cl+v];
      end
    end
    for (int g = 0; g < NumGtxClasses; g++) begin
      for (int f = 0; f < NumGtxFlags; f++) begin
        b_d.gtx_entry[g][f] = row_entry[24+6*g+f];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_q <= b_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: full edge sums
  // ---------------------------------------------------------------------------
  dtq_pos_rec_t c_d;
  dtq_pos_rec_t c_q;
  logic         c_valid_q;

  always_comb begin
    c_d           = '0;
    c_d.slot      = b_q.a.slot;
    c_d.job       = b_q.a.job;
    c_d.cg_x      = b_q.a.cg_x;
    c_d.cg_y      = b_q.a.cg_y;
    c_d.dc_cg     = b_q.a.dc_cg;
    c_d.cg_pos    = b_q.a.cg_pos;
    c_d.cg_first  = b_q.a.cg_first;
    c_d.cg_last   = b_q.a.cg_last;
    c_d.blk_last  = b_q.a.blk_last;
    c_d.coef      = b_q.a.coef;
    c_d.weight    = b_q.a.weight;
    c_d.zero_ok   = b_q.a.zero_ok;
    c_d.skip_ok   = b_q.skip_ok;
    c_d.lvl_valid = b_q.a.lvl_valid;
    c_d.lvl       = b_q.a.lvl;
    c_d.qerr      = b_q.a.qerr;
    c_d.qerr_zero = b_q.a.qerr_zero;
    c_d.dist_zero = b_q.a.dist_zero;
    c_d.cost_sig  = b_q.sig_sum;
    c_d.sig_entry = b_q.sig_entry;
    c_d.gtx_entry = b_q.gtx_entry;
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < NumRiceParams; k++) begin
          for (int g = 0; g < NumGtxClasses; g++) begin
            c_d.cost_lvl[q][c][k][g] = sat_add(b_q.base[q][c][k], CostW'(b_q.flag_sum[q][c][g]));
          end
        end
      end
    end
    for (int c = 0; c < 2; c++) begin
      c_d.cost_first[c] =
          sat_add(sat_add(b_q.base[0][c][0], CostW'(b_q.flag_sum[0][c][0])), b_q.last_cost);
      c_d.cost_skip[c] = sat_add(b_q.zero_acc, CostW'(b_q.csbf_zero[c]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_q <= c_d;
    end
  end

  assign pos_valid_o = c_valid_q;
  assign pos_o       = c_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(CandAfterSetup, cand_valid_i |-> cfg_done_q[cand_i.slot])
  `DTQ_ASSERT(SetupWhileIdle, cand_valid_i |-> !cfg_valid_i[cand_i.slot])
  `DTQ_ASSERT_KNOWN(PosValidKnown, pos_valid_o)

endmodule
