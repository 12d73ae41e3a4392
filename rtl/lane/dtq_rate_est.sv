// =============================================================================
// dtq_rate_est.sv : lane rate RAM and pre-loop edge sums
// =============================================================================

`include "dtq_assert.svh"

module dtq_rate_est
  import dtq_pkg::*;
  import dtq_tpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Rate-row broadcast
    input logic         rate_wr_valid_i,
    input dtq_rate_wr_t rate_wr_i,

    // Set-up and candidate records. A block has a single set-up record, so
    // the step field of the record is not read.
    input logic          cand_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input dtq_cand_rec_t cand_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Position records to the loop
    output logic         pos_valid_o,
    output dtq_pos_rec_t pos_o
);

  localparam int unsigned ConvW = RateW + 16;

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
  // Rate RAM, coefficient and transform-skip rows of both banks
  // ---------------------------------------------------------------------------
  // Rows from RateRowLast up are held in registers below, so the RAM stops
  // there. The bank is the low address bit, which keeps the depth at 20.
  localparam int unsigned RamRows = 32'(RateRowLast);

  logic                    ram_we;
  logic [RateRamAddrW-1:0] ram_waddr;
  logic                    ram_re;
  logic [RateRamAddrW-1:0] ram_raddr;
  logic [    RateRowW-1:0] ram_rdata;

  assign ram_we    = rate_wr_valid_i && (rate_wr_i.row < RateRowAddrW'(RamRows));
  assign ram_waddr = {rate_wr_i.row[3:0], rate_wr_i.bank};

  dtq_ram_1r1w #(
      .Depth(NumBanks * RamRows),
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
  // Last-prefix and group-flag entries, per bank
  // ---------------------------------------------------------------------------
  // Rows 10 to 14 are also written into registers, so a block reads these
  // entries by bank, component and size and its set-up needs no RAM read. A
  // size keeps only the group indices its positions can reach.
  localparam int unsigned NumSizes = 5;
  localparam int unsigned NumLastRows = 4;
  localparam int unsigned LastHeld = 38;
  localparam int unsigned NumFlagEntries = 8;
  localparam int unsigned SizeGroups[NumSizes] = '{4, 6, 8, 10, 10};
  localparam int unsigned SizeBase[NumSizes] = '{0, 4, 10, 18, 28};

  entry_t [   NumBanks-1:0][   NumLastRows-1:0][LastHeld-1:0] last_copy_q;
  entry_t [   NumBanks-1:0][NumFlagEntries-1:0]               flag_copy_q;
  entry_t [RateEntries-1:0]                                   wr_entry;
  logic                                                       last_we;
  logic                                                       flag_we;
  logic   [            1:0]                                   last_row;

  assign wr_entry = rate_wr_i.data[RateEntries*RateW-1:0];
  assign last_we = rate_wr_valid_i && (rate_wr_i.row >= RateRowAddrW'(RateRowLast))
      && (rate_wr_i.row < RateRowAddrW'(RateRowFlags));
  assign flag_we = rate_wr_valid_i && (rate_wr_i.row == RateRowAddrW'(RateRowFlags));
  assign last_row = 2'(rate_wr_i.row - RateRowAddrW'(RateRowLast));

  always_ff @(posedge clk_i) begin
    if (last_we) begin
      for (int l = 0; l < NumSizes; l++) begin
        for (int g = 0; g < NumLastGroups; g++) begin
          if (g < SizeGroups[l]) begin
            last_copy_q[rate_wr_i.bank][last_row][SizeBase[l]+g] <= wr_entry[NumLastGroups*l+g];
          end
        end
      end
    end
    if (flag_we) begin
      flag_copy_q[rate_wr_i.bank] <= wr_entry[NumFlagEntries-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Block configuration, per slot and block parity
  // ---------------------------------------------------------------------------
  localparam int unsigned NumBlks = 2 * NumSlots;
  localparam int unsigned BlkW = $clog2(NumBlks);

  typedef logic [BlkW-1:0] blk_t;

  dtq_lane_cfg_t                  cfg_q     [NumBlks];
  logic          [CostPointW-1:0] point_q   [NumBlks];
  logic          [   NumBlks-1:0] set_up_q;
  blk_t                           blk_a;
  logic                           setup_a;
  logic                           cfg_write;
  logic                           blk_end_a;

  assign blk_a     = {cand_i.slot, cand_i.parity};
  assign setup_a   = cand_valid_i && cand_i.setup;
  assign cfg_write = setup_a;
  assign blk_end_a = cand_valid_i && !cand_i.setup && cand_i.blk_last;

  always_ff @(posedge clk_i) begin
    if (cfg_write) begin
      cfg_q[blk_a]   <= cand_i.cfg;
      point_q[blk_a] <= CostPointW'(cand_i.cfg.rate_shift + RateShiftW'(RateFracW));
    end
  end

  // An entry is set up from its step 0 until its block's last position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_up_q <= '0;
    end else begin
      if (cfg_write) begin
        set_up_q[blk_a] <= 1'b1;
      end
      if (blk_end_a) begin
        set_up_q[blk_a] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: row read, candidate order, bypass bits, block values
  // ---------------------------------------------------------------------------
  logic                             bank_a;
  logic                             chroma_a;
  logic                             ts_a;
  logic [3:0]                       row_a;
  logic                             dq_a;
  logic [1:0][      1:0]            lvl_valid_a;
  logic [1:0][      1:0][ MagW-1:0] lvl_a;
  logic [1:0][QErrW-1:0]            qerr_a;
  logic [1:0][      1:0][CostW-1:0] dist_a;
  logic                             swap_a;
  logic [3:0]                       group_x;
  logic [3:0]                       group_y;

  assign bank_a   = cfg_q[blk_a].bank;
  assign dq_a     = cfg_q[blk_a].dq;
  assign chroma_a = cfg_q[blk_a].chroma;
  assign ts_a     = cfg_q[blk_a].ts;

  // Coefficient row by diagonal class, or the transform-skip row
  always_comb begin
    row_a = {1'b0, chroma_a, diag_class(cand_i.pos_x, cand_i.pos_y)};
    if (ts_a) begin
      row_a = RateRowTs + 4'(chroma_a);
    end
  end

  // A set-up record has no candidate and reads nothing
  assign ram_re    = cand_valid_i && !cand_i.setup;
  assign ram_raddr = {row_a, bank_a};

  // Last-prefix entries of the block's width and height, then the group of
  // the position
  entry_t [NumLastGroups-1:0] last_x_a;
  entry_t [NumLastGroups-1:0] last_y_a;

  always_comb begin
    last_x_a = '0;
    last_y_a = '0;
    for (int l = 0; l < NumSizes; l++) begin
      for (int g = 0; g < NumLastGroups; g++) begin
        if (g < SizeGroups[l]) begin
          if (cfg_q[blk_a].log2w == 3'(l + 2)) begin
            last_x_a[g] = last_copy_q[bank_a][{chroma_a, 1'b0}][SizeBase[l]+g];
          end
          if (cfg_q[blk_a].log2h == 3'(l + 2)) begin
            last_y_a[g] = last_copy_q[bank_a][{chroma_a, 1'b1}][SizeBase[l]+g];
          end
        end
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
    dtq_pos_hdr_t                            hdr;
    logic                                    ts;
    logic                                    x_neg;
    logic [1:0][1:0]                         lvl_valid;
    logic [1:0][1:0][MagW-1:0]               lvl;
    logic [1:0][QErrW-1:0]                   qerr;
    logic [QErrW-1:0]                        qerr_zero;
    logic [CostW-1:0]                        dist_zero;
    logic [1:0][1:0][CostW-1:0]              dist_lvl;
    logic [1:0][1:0][NumRiceParams-1:0][5:0] bypass;
    logic [1:0][NumTsRemaps-1:0][5:0]        ts_rem;
    dtq_lane_cfg_t                           cfg;
    logic [CostPointW-1:0]                   point;
    entry_t                                  last_x;
    entry_t                                  last_y;
    entry_t [1:0][1:0]                       csbf;
    logic [3:0]                              suffix;
  } stage_a_t;

  stage_a_t a_d;
  stage_a_t a_q;
  logic     a_valid_q;

  assign group_x = dtq_last_group(cand_i.pos_x);
  assign group_y = dtq_last_group(cand_i.pos_y);

  always_comb begin
    a_d               = '0;
    a_d.hdr.slot      = cand_i.slot;
    a_d.hdr.parity    = cand_i.parity;
    a_d.hdr.job       = cand_i.job;
    a_d.hdr.setup     = cand_i.setup;
    a_d.hdr.blk_first = cand_i.blk_first;
    a_d.hdr.cg_x      = cand_i.pos_x[PosW-1:2];
    a_d.hdr.cg_y      = cand_i.pos_y[PosW-1:2];
    a_d.hdr.dc_cg     = (cand_i.scan_pos[ScanPosW-1:4] == '0);
    a_d.hdr.cg_pos    = cand_i.scan_pos[3:0];
    a_d.hdr.cg_first  = cand_i.cg_first;
    a_d.hdr.cg_last   = cand_i.cg_last;
    a_d.hdr.blk_last  = cand_i.blk_last;
    a_d.hdr.coef      = cand_i.coef;
    a_d.hdr.rho       = cand_i.rho;
    a_d.hdr.weight    = cand_i.weight;
    a_d.hdr.zero_ok   = cand_i.zero_ok;
    a_d.ts            = ts_a;
    a_d.x_neg         = dtq_x_negative(cand_i.coef, cand_i.rho);
    a_d.lvl_valid     = lvl_valid_a;
    a_d.lvl           = lvl_a;
    a_d.qerr          = qerr_a;
    a_d.qerr_zero     = cand_i.qerr_zero;
    a_d.dist_zero     = cand_i.dist_zero;
    a_d.dist_lvl      = dist_a;
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < NumRiceParams; k++) begin
          a_d.bypass[q][c][k] = dtq_bypass_bits(lvl_a[q][c], 2'(k));
        end
      end
    end

    // Transform-skip remainder bits of b = a and b = a + 1, Rice parameter 1
    for (int c = 0; c < 2; c++) begin
      logic [MagW:0] coded;
      coded = {1'b0, lvl_a[0][c]};
      if (coded > (MagW + 1)'(3)) begin
        a_d.ts_rem[c][RemapAbove] = dtq_rem_len(MagW'((coded - (MagW + 1)'(4)) >> 1), 2'd1);
      end
      coded = coded + 1'b1;
      if (coded > (MagW + 1)'(3)) begin
        a_d.ts_rem[c][RemapBelow] = dtq_rem_len(MagW'((coded - (MagW + 1)'(4)) >> 1), 2'd1);
      end
    end

    // Block values of the record's entry, so stage B reads no entry
    a_d.suffix = 4'(dtq_last_suffix(group_x)) + 4'(dtq_last_suffix(group_y));
    a_d.cfg    = cand_i.cfg;
    a_d.point  = point_q[blk_a];
    a_d.last_x = last_x_a[group_x];
    a_d.last_y = last_y_a[group_y];
    a_d.csbf   = flag_copy_q[bank_a][{chroma_a, 2'b00}+:4];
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
  // Stage B: entry conversion and flag sums
  // ---------------------------------------------------------------------------
  // The RAM's read data arrives late in the cycle. The flag sums therefore
  // add 16-bit entries, each floored on its own below a cost point of 8, and
  // shift the sum up to the cost point, which equals the sum of the converted
  // entries for cost points 0 to 24 with a shorter carry chain. The sig sums
  // are formed in stage C from registered converted entries.
  localparam int unsigned LowSumW = RateW + 2;
  localparam int unsigned SigConvEntries = TsCsbfEntry + 2 * NumCsbfClasses;

  typedef logic [LowSumW-1:0] low_sum_t;

  logic   [    CostPointW-1:0]                                                   fb_b;
  logic   [    CostPointW-1:0]                                                   down_b;
  logic   [    CostPointW-1:0]                                                   up_b;
  entry_t [   RateEntries-1:0]                                                   low_b;
  conv_t  [   RateEntries-1:0]                                                   conv_b;
  logic   [               1:0][            1:0][NumGtxClasses-1:0][RateSumW-1:0] flag_sum_b;
  logic   [               1:0][            1:0][NumRiceParams-1:0][   CostW-1:0] base_b;
  logic   [         CostW-1:0]                                                   last_cost_b;
  logic   [NumCsbfClasses-1:0][   RateSumW-1:0]                                  csbf_one_b;
  logic   [NumCsbfClasses-1:0][   RateSumW-1:0]                                  csbf_zero_b;
  logic   [               1:0][NumTsRemaps-1:0][ NumTsClasses-1:0][RateSumW-1:0] ts_flag_b;
  logic   [               1:0][NumTsRemaps-1:0][        CostW-1:0]               ts_base_b;
  logic   [NumCsbfClasses-1:0][   RateSumW-1:0]                                  ts_skip_b;
  logic   [         CostW-1:0]                                                   zero_acc_b;
  logic                                                                          skip_ok_b;
  logic   [      NumSlots-1:0][      CostW-1:0]                                  zero_acc_q;
  logic   [      NumSlots-1:0]                                                   skip_ok_q;

  // Cost binary point of the slot, 0 to 24
  assign fb_b   = a_q.point;

  // Shift down below the entries' binary point, or up from it
  assign down_b = (fb_b < CostPointW'(RateFracW)) ? CostPointW'(RateFracW) - fb_b : '0;
  assign up_b   = (fb_b < CostPointW'(RateFracW)) ? '0 : fb_b - CostPointW'(RateFracW);

  // U8.8 entry to the cost domain, floor(e * 2^fb / 2^8)
  function automatic conv_t conv(input entry_t e, input logic [CostPointW-1:0] fb);
    logic [ConvW+RateFracW-1:0] wide;
    wide = (ConvW + RateFracW)'(e) << fb;
    return conv_t'(wide >> RateFracW);
  endfunction

  // Sum of entries floored to the cost point, shifted up to it
  function automatic logic [RateSumW-1:0] up_sum(input low_sum_t sum,
                                                 input logic [CostPointW-1:0] up);
    return RateSumW'(sum) << up;
  endfunction

  always_comb begin
    for (int e = 0; e < RateEntries; e++) begin
      low_b[e]  = row_entry[e] >> down_b;
      conv_b[e] = conv_t'(conv_t'(low_b[e]) << up_b);
    end

    // gt1, parity and gt3 entries by gtx class
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        for (int g = 0; g < NumGtxClasses; g++) begin
          logic     [MagW-1:0] lv;
          low_sum_t            sum;
          lv  = a_q.lvl[q][c];
          sum = LowSumW'(low_b[24+6*g+((lv>MagW'(1))?1 : 0)]);
          if (lv > MagW'(1)) begin
            sum = sum + LowSumW'(low_b[24+6*g+2+int'(lv[0])])
                + LowSumW'(low_b[24+6*g+4+((lv > MagW'(3)) ? 1 : 0)]);
          end
          flag_sum_b[q][c][g] = up_sum(sum, up_b);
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
      csbf_zero_b[c] = RateSumW'(conv(a_q.csbf[c][0], fb_b));
      if (a_q.hdr.cg_last) begin
        csbf_one_b[c] = RateSumW'(conv(a_q.csbf[c][1], fb_b));
      end
    end

    last_cost_b = CostW'(conv(a_q.last_x, fb_b)) + CostW'(conv(a_q.last_y, fb_b)) +
        (CostW'(a_q.suffix) << fb_b);

    zero_acc_b = sat_add(a_q.hdr.cg_first ? '0 : zero_acc_q[a_q.hdr.slot], a_q.dist_zero);
    skip_ok_b = (a_q.hdr.cg_first || skip_ok_q[a_q.hdr.slot]) && a_q.hdr.zero_ok;
  end

  // Transform skip: flags of the coded value b per remap case and class nl
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r < NumTsRemaps; r++) begin
        logic [MagW:0] coded;
        coded = {1'b0, a_q.lvl[0][c]};
        if (r == int'(RemapEqual)) begin
          coded = (MagW + 1)'(1);
        end else if (r == int'(RemapBelow)) begin
          coded = coded + 1'b1;
        end
        for (int nl = 0; nl < NumTsClasses; nl++) begin
          low_sum_t sum;
          sum = LowSumW'(low_b[TsSigEntry+2*nl+1])
              + LowSumW'(low_b[TsGt1Entry+2*nl+((coded>(MagW+1)'(1))?1 : 0)]);
          if (coded > (MagW + 1)'(1)) begin
            sum = sum + LowSumW'(low_b[TsParEntry+int'(coded[0])])
                + LowSumW'(low_b[TsGt3Entry+((coded > (MagW + 1)'(3)) ? 1 : 0)]);
          end
          ts_flag_b[c][r][nl] = up_sum(sum, up_b);
        end
        ts_base_b[c][r] = sat_add(a_q.dist_lvl[0][c], CostW'(a_q.ts_rem[c][r]) << fb_b);
      end
    end

    for (int b = 0; b < NumCsbfClasses; b++) begin
      ts_skip_b[b] = RateSumW'(conv_b[TsCsbfEntry+2*b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_acc_q <= '0;
      skip_ok_q  <= '0;
    end else if (a_valid_q && !a_q.hdr.setup) begin
      zero_acc_q[a_q.hdr.slot] <= zero_acc_b;
      skip_ok_q[a_q.hdr.slot]  <= skip_ok_b;
    end
  end

  typedef struct packed {
    stage_a_t                                                    a;
    logic [1:0][1:0][NumGtxClasses-1:0][RateSumW-1:0]            flag_sum;
    logic [1:0][1:0][NumRiceParams-1:0][CostW-1:0]               base;
    conv_t [SigConvEntries-1:0]                                  sig_conv;
    logic [NumCsbfClasses-1:0][RateSumW-1:0]                     csbf_one;
    logic [1:0][NumTsRemaps-1:0][NumTsClasses-1:0][RateSumW-1:0] ts_flag;
    logic [1:0][NumTsRemaps-1:0][CostW-1:0]                      ts_base;
    logic [CostW-1:0]                                            last_cost;
    logic [NumCsbfClasses-1:0][RateSumW-1:0]                     csbf_zero;
    logic [CostW-1:0]                                            zero_acc;
    logic                                                        skip_ok;
    logic [NumSigClasses-1:0][1:0][RateW-1:0]                    sig_entry;
    logic [NumGtxClasses-1:0][NumGtxFlags-1:0][RateW-1:0]        gtx_entry;
  } stage_b_t;

  stage_b_t b_d;
  stage_b_t b_q;
  logic     b_valid_q;

  always_comb begin
    b_d           = '0;
    b_d.a         = a_q;
    b_d.flag_sum  = flag_sum_b;
    b_d.base      = base_b;
    b_d.sig_conv  = conv_b[SigConvEntries-1:0];
    b_d.csbf_one  = csbf_one_b;
    b_d.ts_flag   = ts_flag_b;
    b_d.ts_base   = ts_base_b;
    b_d.last_cost = last_cost_b;
    b_d.csbf_zero = a_q.ts ? ts_skip_b : csbf_zero_b;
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
  // Stage C: sig sums and full edge sums
  // ---------------------------------------------------------------------------
  logic [NumStateSets-1:0][NumCsbfClasses-1:0][NumSigClasses-1:0][1:0][RateSumW-1:0] sig_sum_c;
  logic [NumSigClasses-1:0][RateSumW-1:0] ts_one_c;
  logic [NumTsClasses-1:0][NumSigClasses-1:0][1:0][RateSumW-1:0] ts_sig_c;

  // Sig entries with the group flag of class b, and for transform skip the
  // sig flag of a zero and the sign of a nonzero level, each with the group
  // flag of class nc or without a flag
  always_comb begin
    for (int ss = 0; ss < NumStateSets; ss++) begin
      for (int b = 0; b < NumCsbfClasses; b++) begin
        for (int cl = 0; cl < NumSigClasses; cl++) begin
          for (int v = 0; v < 2; v++) begin
            sig_sum_c[ss][b][cl][v] = RateSumW'(b_q.sig_conv[8*ss+2*cl+v]) + b_q.csbf_one[b];
          end
        end
      end
    end

    for (int b = 0; b < NumCsbfClasses; b++) begin
      ts_one_c[b] = b_q.a.hdr.cg_last ? RateSumW'(b_q.sig_conv[TsCsbfEntry+2*b+1]) : '0;
    end
    ts_one_c[NumSigClasses-1] = '0;
    for (int i = 0; i < NumTsClasses; i++) begin
      for (int g = 0; g < NumSigClasses; g++) begin
        ts_sig_c[i][g][0] = RateSumW'(b_q.sig_conv[TsSigEntry+2*i]) + ts_one_c[g];
        ts_sig_c[i][g][1] = RateSumW'(b_q.sig_conv[TsSignEntry+2*i+int'(b_q.a.x_neg)])
            + ts_one_c[g];
      end
    end
  end

  dtq_pos_rec_t c_d;
  dtq_pos_rec_t c_q;
  logic         c_valid_q;

  always_comb begin
    c_d           = '0;
    c_d.hdr       = b_q.a.hdr;
    c_d.cfg       = b_q.a.cfg;
    c_d.skip_ok   = b_q.skip_ok;
    c_d.lvl_valid = b_q.a.lvl_valid;
    c_d.lvl       = b_q.a.lvl;
    c_d.qerr      = b_q.a.qerr;
    c_d.qerr_zero = b_q.a.qerr_zero;
    c_d.dist_zero = b_q.a.dist_zero;
    c_d.cost_sig  = sig_sum_c;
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
    if (b_q.a.ts) begin
      for (int i = 0; i < NumTsClasses; i++) begin
        c_d.cost_sig[0][i] = ts_sig_c[i];
      end
      for (int c = 0; c < 2; c++) begin
        for (int r = 0; r < NumTsRemaps; r++) begin
          for (int nl = 0; nl < NumTsClasses; nl++) begin
            c_d.cost_lvl[0][c][r][nl] = sat_add(b_q.ts_base[c][r], CostW'(b_q.ts_flag[c][r][nl]));
          end
        end
      end
    end
    for (int c = 0; c < 2; c++) begin
      c_d.cost_first[c] =
          sat_add(sat_add(b_q.base[0][c][0], CostW'(b_q.flag_sum[0][c][0])), b_q.last_cost);
    end
    for (int b = 0; b < NumCsbfClasses; b++) begin
      c_d.cost_skip[b] = sat_add(b_q.zero_acc, CostW'(b_q.csbf_zero[b]));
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
  blk_t               blk_b;
  logic [NumBlks-1:0] in_flight;
  logic               point_ok;
  logic               size_ok;
  logic               other_running;
  logic               setup_last_turn;

  assign blk_b = {a_q.hdr.slot, a_q.hdr.parity};
  assign point_ok = (int'(cand_i.cfg.rate_shift) >= -int'(RateFracW))
      && (int'(cand_i.cfg.rate_shift) <= 24 - int'(RateFracW));
  assign size_ok = (cand_i.cfg.log2w >= 3'd2) && (cand_i.cfg.log2w <= 3'd6)
      && (cand_i.cfg.log2h >= 3'd2) && (cand_i.cfg.log2h <= 3'd6);
  assign other_running = b_valid_q && !b_q.a.hdr.setup && (b_q.a.hdr.slot == cand_i.slot)
      && (b_q.a.hdr.parity != cand_i.parity);

  // Set-up of the entry on the slot's previous turn
  assign setup_last_turn = b_valid_q && b_q.a.hdr.setup
      && ({b_q.a.hdr.slot, b_q.a.hdr.parity} == blk_a);

  always_comb begin
    in_flight = '0;
    if (a_valid_q) begin
      in_flight[blk_b] = 1'b1;
    end
    if (b_valid_q) begin
      in_flight[{b_q.a.hdr.slot, b_q.a.hdr.parity}] = 1'b1;
    end
  end

  `DTQ_ASSERT(CandAfterSetup, cand_valid_i && !cand_i.setup |-> set_up_q[blk_a])
  `DTQ_ASSERT(CandOfEntryJob, cand_valid_i && !cand_i.setup |-> (cand_i.job == cfg_q[blk_a].job))
  `DTQ_ASSERT(SetupAfterEntryDrained, cfg_write |-> !in_flight[blk_a])
  `DTQ_ASSERT(SetupJobMatches, cfg_write |-> (cand_i.cfg.job == cand_i.job))
  `DTQ_ASSERT(CostPointInRange, cfg_write |-> point_ok)
  `DTQ_ASSERT(LastRowSize, cfg_write |-> size_ok)
  `DTQ_ASSERT_KNOWN(PosValidKnown, pos_valid_o)
  `DTQ_COVER(SetupBesideRunningBlock, cfg_write && other_running)
  `DTQ_COVER(FirstPositionNextTurn, cand_valid_i && cand_i.blk_first && setup_last_turn)

endmodule
