// =============================================================================
// dtq_tables_tb.sv : unit testbench of the registers and table loader
// =============================================================================

module dtq_tables_tb;
  import dtq_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map and image format
  // ---------------------------------------------------------------------------
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegIrqRaw = 12'h018;
  localparam logic [11:0] RegLoadAddrLo = 12'h020;
  localparam logic [11:0] RegLoadAddrHi = 12'h024;
  localparam logic [11:0] RegLoadLength = 12'h028;
  localparam logic [11:0] RegLoadCmd = 12'h02C;
  localparam logic [11:0] RegDzOffset = 12'h030;
  localparam logic [11:0] RegImageInfo = 12'h034;
  localparam logic [11:0] RegCounters = 12'h040;

  localparam int IrqLoadDone = 0;
  localparam int IrqLoadError = 1;
  localparam int IrqLoadRefused = 2;
  localparam int IrqBankSwap = 3;
  localparam int IrqJobError = 4;

  localparam int ResNone = 0;
  localparam int ResOk = 1;
  localparam int ResBusError = 2;
  localparam int ResMalformed = 3;
  localparam int ResBadCommand = 4;

  localparam int RowBeats = (RateRowW + 127) / 128;
  localparam int MaxRows = 2 ** RateRowAddrW;
  localparam int FixedBeats = 167;
  localparam int PairChromaBeats = 10;
  localparam int JointChromaBeats = 15;
  localparam int JointShift = JointChromaBeats - PairChromaBeats;
  localparam int CommandLimit = 16 * (172 + MaxRows * RowBeats);
  localparam int CbcrOffsetLsb = 8;
  localparam int StatusJoint0 = 2;
  localparam int StatusJoint1 = 10;
  localparam string CasesDir = "dv/tests/cases/";
  localparam int ApbLimit = 1000;
  localparam longint WatchdogCycles = 400_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                                   psel = 1'b0;
  logic                                   penable = 1'b0;
  logic                                   pwrite = 1'b0;
  logic              [              11:0] paddr = '0;
  logic              [              31:0] pwdata = '0;
  logic                                   pready;
  logic              [              31:0] prdata;
  logic                                   pslverr;

  logic                                   arvalid;
  logic                                   arready = 1'b0;
  logic              [              39:0] araddr;
  logic              [               7:0] arlen;
  logic              [               2:0] arsize;
  logic              [               1:0] arburst;
  logic              [               3:0] arid;
  logic              [               3:0] arcache;
  logic              [               2:0] arprot;
  logic                                   rvalid = 1'b0;
  logic                                   rready;
  logic              [             127:0] rdata = '0;
  logic              [               1:0] rresp = '0;
  logic                                   rlast = 1'b0;

  logic                                   active_bank = 1'b0;
  logic                                   swap = 1'b0;
  logic              [               1:0] bank_busy = '0;
  logic                                   job_done = 1'b0;
  logic              [JobErrorCountW-1:0] job_error = '0;
  logic                                   cancel_done = 1'b0;
  logic                                   cancel_drop = 1'b0;
  logic                                   tid_mismatch = 1'b0;
  logic                                   len_error = 1'b0;

  logic                                   cqp_en = 1'b0;
  logic                                   cqp_bank = 1'b0;
  logic                                   cqp_comp = 1'b0;
  logic              [               6:0] cqp_idx = '0;
  logic signed       [               6:0] cqp_data;
  logic signed       [               6:0] cqp_joint;
  logic                                   lam_en = 1'b0;
  logic                                   lam_bank = 1'b0;
  logic              [               6:0] lam_idx = '0;
  logic              [              63:0] lam_data;
  logic                                   sl_en = 1'b0;
  logic                                   sl_bank = 1'b0;
  logic              [               4:0] sl_id = '0;
  dtq_scaling_list_t                      sl_list;
  logic              [               7:0] sl_min              [NumBanks] [NumScalingLists];
  dtq_slice_params_t                      slice_params        [NumBanks];

  logic                                   irq;
  logic              [               8:0] dz_intra;
  logic              [               8:0] dz_inter;
  logic                                   rate_valid;
  dtq_rate_wr_t                           rate_wr;

  logic                                   load_cmd_valid;
  dtq_load_cmd_t                          load_cmd;
  logic                                   load_busy;
  logic                                   load_waiting;
  logic                                   load_refused;
  logic                                   load_finish;
  dtq_load_result_e                       load_result;
  dtq_bank_state_t                        bank_state          [NumBanks];
  logic                                   tbl_wr_valid;
  dtq_tbl_wr_t                            tbl_wr;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  dtq_regs u_regs (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (4'hF),
      .pprot_i         (3'd0),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .load_cmd_valid_o(load_cmd_valid),
      .load_cmd_o      (load_cmd),
      .load_busy_i     (load_busy),
      .load_waiting_i  (load_waiting),
      .load_refused_i  (load_refused),
      .load_finish_i   (load_finish),
      .load_result_i   (load_result),
      .bank_state_i    (bank_state),
      .active_bank_i   (active_bank),
      .swap_i          (swap),
      .dz_intra_o      (dz_intra),
      .dz_inter_o      (dz_inter),
      .job_done_i      (job_done),
      .job_error_i     (job_error),
      .cancel_done_i   (cancel_done),
      .cancel_drop_i   (cancel_drop),
      .tid_mismatch_i  (tid_mismatch),
      .len_error_i     (len_error),
      .irq_o           (irq)
  );

  dtq_table_loader u_loader (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .load_cmd_valid_i(load_cmd_valid),
      .load_cmd_i      (load_cmd),
      .load_busy_o     (load_busy),
      .load_waiting_o  (load_waiting),
      .load_refused_o  (load_refused),
      .load_finish_o   (load_finish),
      .load_result_o   (load_result),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arid_o    (arid),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rid_i     (4'd0),
      .bank_state_o    (bank_state),
      .active_bank_i   (active_bank),
      .swap_i          (swap),
      .bank_busy_i     (bank_busy),
      .tbl_wr_valid_o  (tbl_wr_valid),
      .tbl_wr_o        (tbl_wr),
      .rate_wr_valid_o (rate_valid),
      .rate_wr_o       (rate_wr)
  );

  dtq_table_store u_store (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .tbl_wr_valid_i     (tbl_wr_valid),
      .tbl_wr_i           (tbl_wr),
      .cqp_rd_en_i        (cqp_en),
      .cqp_rd_bank_i      (cqp_bank),
      .cqp_rd_comp_i      (cqp_comp),
      .cqp_rd_idx_i       (cqp_idx),
      .cqp_rd_data_o      (cqp_data),
      .cqp_rd_joint_data_o(cqp_joint),
      .lam_rd_en_i        (lam_en),
      .lam_rd_bank_i      (lam_bank),
      .lam_rd_idx_i       (lam_idx),
      .lam_rd_data_o      (lam_data),
      .sl_rd_en_i         (sl_en),
      .sl_rd_bank_i       (sl_bank),
      .sl_rd_id_i         (sl_id),
      .sl_rd_list_o       (sl_list),
      .sl_min_o           (sl_min),
      .slice_params_o     (slice_params)
  );

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI4 read slave model
  // ---------------------------------------------------------------------------
  logic   [127:0] mem                      [longint];
  longint         err_beat_addr = -1;
  int             ar_stall_pct = 30;
  int             r_stall_pct = 30;
  int             r_slow = 0;
  int             max_outstanding_seen = 0;
  int             ar_count = 0;
  int             protocol_errors = 0;

  typedef struct {
    longint addr;
    int     beats;
  } burst_t;

  burst_t ar_queue                [$];
  longint next_ar_addr = 0;
  bit     short_burst_seen = 1'b0;

  function automatic logic [127:0] mem_read(longint beat_addr);
    if (mem.exists(beat_addr)) begin
      return mem[beat_addr];
    end
    return '0;
  endfunction

  // Address channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      ar_queue.delete();
    end else begin
      if (arvalid && arready) begin
        burst_t b;
        b.addr  = longint'(araddr);
        b.beats = int'(arlen) + 1;
        ar_queue.push_back(b);
        ar_count++;
        if (longint'(araddr) != next_ar_addr || short_burst_seen ||
            b.beats > 16 - int'(araddr[7:4])) begin
          protocol_errors++;
          $display("FAIL %0t: burst at 0x%010h of %0d beats breaks the address sequence", $time,
                   araddr, b.beats);
        end
        short_burst_seen = (b.beats < 16 - int'(araddr[7:4]));
        next_ar_addr     = longint'(araddr) + 16 * b.beats;
        if (arsize != 3'd4 || arburst != 2'b01 || arid != 4'd0 || arcache != 4'b0010 ||
            arprot != 3'b010) begin
          protocol_errors++;
          $display("FAIL %0t: AR attributes", $time);
        end
        if ((araddr[11:0] + (longint'(arlen) + 1) * 16) > 4096) begin
          protocol_errors++;
          $display("FAIL %0t: burst crosses 4 KB", $time);
        end
        if (ar_queue.size() > max_outstanding_seen) begin
          max_outstanding_seen = ar_queue.size();
        end
      end
      arready <= ($urandom_range(99) >= ar_stall_pct);
    end
  end

  // Data channel, in order
  int     r_beat = 0;
  longint r_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      rlast  <= 1'b0;
      r_beat = 0;
    end else begin
      if (rvalid && rready) begin
        if (rlast) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if ((!rvalid || rready) && ar_queue.size() > 0 && ($urandom_range(
              99
          ) >= r_stall_pct) && r_slow == 0) begin
        r_addr = ar_queue[0].addr + 16 * r_beat;
        rvalid <= 1'b1;
        rdata  <= mem_read(r_addr >> 4);
        rresp  <= (r_addr == err_beat_addr) ? 2'b10 : 2'b00;
        rlast  <= (r_beat == ar_queue[0].beats - 1);
      end else if (!rvalid || rready) begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rate-row monitor and bank-state watch
  // ---------------------------------------------------------------------------
  dtq_rate_wr_t rate_seen[$];

  always @(posedge clk) begin
    if (rst_n && rate_valid) begin
      rate_seen.push_back(rate_wr);
    end
  end

  // ---------------------------------------------------------------------------
  // Image builder
  // ---------------------------------------------------------------------------
  logic [        31:0] exp_kappa       [76];
  logic [        31:0] exp_inv         [76];
  logic [         6:0] exp_cqp         [ 3] [76];
  logic [         4:0] exp_cbcr_offset;
  bit                  exp_joint;
  logic [         6:0] bank_cqp        [ 2] [ 3] [76];
  bit                  bank_joint      [ 2];
  logic [         7:0] exp_weight      [28] [64];
  logic [         7:0] exp_dc          [28];
  logic [         7:0] exp_min         [28];
  logic [         3:0] exp_bit_depth;
  logic [         4:0] exp_cb_offset;
  logic [         4:0] exp_cr_offset;
  logic [         6:0] exp_ts_min;
  logic [RateRowW-1:0] exp_rows        [ $];

  function automatic void put_word(longint base, int word_index, logic [31:0] value);
    longint         beat = (base >> 4) + longint'(word_index / 4);
    logic   [127:0] b = mem_read(beat);
    b[32*(word_index%4)+:32] = value;
    mem[beat]                = b;
  endfunction

  function automatic void put_byte(longint base, int byte_index, logic [7:0] value);
    longint         beat = (base >> 4) + longint'(byte_index / 16);
    logic   [127:0] b = mem_read(beat);
    b[8*(byte_index%16)+:8] = value;
    mem[beat]               = b;
  endfunction

  // Writes a well-formed image with random tables and returns its length. A
  // joint image carries the CbCr table and moves every later section by five beats.
  function automatic int build_image(longint base, int set_id, int rows, bit joint = 1'b0);
    int shift = joint ? JointShift : 0;
    int bytes = 16 * (FixedBeats + shift + rows * RowBeats);
    for (int i = 0; i < bytes / 16; i++) begin
      mem[(base>>4)+i] = {$urandom, $urandom, $urandom, $urandom};
    end

    put_word(base, 0, 32'h5451_5444);
    put_word(base, 1, 32'(1 | (set_id << 8)));
    put_word(base, 2, 32'(bytes));
    put_word(base, 3, 32'(rows | (RowBeats << 16)));
    put_word(base, 4, 32'd1);
    put_word(base, 5, 32'd38);
    put_word(base, 6, joint ? 32'(JointChromaBeats) : 32'(PairChromaBeats));
    put_word(base, 7, 32'd116);

    exp_bit_depth   = 4'(8 + $urandom_range(2));
    exp_cb_offset   = 5'($urandom);
    exp_cr_offset   = 5'($urandom);
    exp_ts_min      = 7'($urandom);
    exp_cbcr_offset = 5'($urandom);
    exp_joint       = joint;
    put_word(base, 8, 32'(exp_bit_depth));
    put_word(base, 9, 32'(exp_cb_offset) | 32'hFFFF_FFE0 & $urandom);
    put_word(base, 10, 32'(exp_cr_offset) | 32'hFFFF_FFE0 & $urandom);
    put_word(base, 11,
             32'(exp_ts_min) | (32'(exp_cbcr_offset) << CbcrOffsetLsb) | 32'hFFFF_E080 & $urandom);

    for (int e = 0; e < 76; e++) begin
      exp_inv[e]   = $urandom;
      exp_kappa[e] = $urandom;
      put_word(base, 12 + 2 * e, exp_inv[e]);
      put_word(base, 13 + 2 * e, exp_kappa[e]);
    end

    // Cb at byte i, Cr at 80 + i, CbCr at 160 + i of the chroma section
    for (int c = 0; c < 3; c++) begin
      for (int e = 0; e < 76; e++) begin
        logic [7:0] v = 8'($urandom);
        exp_cqp[c][e] = v[6:0];
        if (c < 2 || joint) begin
          put_byte(base, 41 * 16 + 80 * c + e, v);
        end
      end
    end

    for (int s = 0; s < 28; s++) begin
      for (int k = 0; k < 64; k++) begin
        exp_weight[s][k] = 8'($urandom_range(255, 1));
        put_byte(base, (51 + shift + 4 * s) * 16 + k, exp_weight[s][k]);
      end
      exp_dc[s]  = 8'($urandom_range(255, 1));
      exp_min[s] = 8'($urandom_range(255, 1));
      put_byte(base, (163 + shift) * 16 + s, exp_dc[s]);
      put_byte(base, (165 + shift) * 16 + s, exp_min[s]);
    end

    exp_rows.delete();
    for (int r = 0; r < rows; r++) begin
      logic [RowBeats*128-1:0] flat;
      for (int k = 0; k < RowBeats; k++) begin
        flat[128*k+:128] = mem_read((base >> 4) + FixedBeats + shift + r * RowBeats + k);
      end
      exp_rows.push_back(flat[RateRowW-1:0]);
    end
    return bytes;
  endfunction

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------
  logic swap_in_access = 1'b0;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rd, output logic err);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(posedge clk);
    #1;
    penable = 1'b1;
    if (swap_in_access) begin
      swap = 1'b1;
    end
    rd  = 'x;
    err = 1'b1;
    for (int n = 0; n < ApbLimit; n++) begin
      @(negedge clk);
      if (pready) begin
        rd  = prdata;
        err = pslverr;
        break;
      end
    end
    if (!pready) check(1'b0, $sformatf("access to 0x%03h completes in %0d cycles", addr, ApbLimit));
    @(posedge clk);
    #1;
    if (swap) begin
      active_bank = !active_bank;
    end
    swap    = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rd;
    logic        err;
    apb(1'b1, addr, data, rd, err);
    check(!err, $sformatf("write 0x%03h without PSLVERR", addr));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask, input string what);
    logic [31:0] rd;
    logic        err;
    apb(1'b0, addr, 32'd0, rd, err);
    check(!err && ((rd & mask) == (expected & mask)), $sformatf(
          "%s: read 0x%08h expected 0x%08h mask 0x%08h", what, rd, expected, mask));
  endtask

  task automatic rd_value(input logic [11:0] addr, output logic [31:0] value);
    logic err;
    apb(1'b0, addr, 32'd0, value, err);
  endtask

  task automatic start_load(input longint addr, input int length, input int set_id);
    wr(RegLoadAddrLo, addr[31:0]);
    wr(RegLoadAddrHi, 32'(addr[39:32]));
    wr(RegLoadLength, 32'(length));
    next_ar_addr     = addr;
    short_burst_seen = 1'b0;
    wr(RegLoadCmd, 32'h8000_0000 | 32'(set_id));
  endtask

  task automatic wait_not_busy(input int limit);
    int n = 0;
    while (load_busy && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(!load_busy, "load finished in time");
    repeat (2) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Store readback
  // ---------------------------------------------------------------------------
  task automatic check_store(input bit bank, input int rows);
    int errors = 0;
    int offset_seen;
    int offset_expected;

    check(slice_params[bank].bit_depth == exp_bit_depth, "slice bit depth");
    check(slice_params[bank].cb_qp_offset == exp_cb_offset, "slice Cb offset");
    check(slice_params[bank].cr_qp_offset == exp_cr_offset, "slice Cr offset");
    check(slice_params[bank].ts_min_qp == exp_ts_min, "slice ts min qp");
    offset_seen     = int'(slice_params[bank].cbcr_qp_offset);
    offset_expected = int'($signed(exp_cbcr_offset));
    check(offset_seen == offset_expected, $sformatf(
          "slice CbCr offset %0d, expected %0d", offset_seen, offset_expected));

    for (int e = 0; e < 76; e++) begin
      @(posedge clk);
      #1;
      lam_en   = 1'b1;
      lam_bank = bank;
      lam_idx  = 7'(e);
      cqp_en   = 1'b1;
      cqp_bank = bank;
      cqp_comp = e[0];
      cqp_idx  = 7'(e);
      @(posedge clk);
      #1;
      lam_en = 1'b0;
      cqp_en = 1'b0;
      if (lam_data != {exp_kappa[e], exp_inv[e]}) errors++;
      if (cqp_data != exp_cqp[e%2][e]) errors++;
    end
    check(errors == 0, $sformatf("lambda and chroma QP readback, %0d errors", errors));

    // Whole lists, one read per cycle, each list on the output the cycle after its read
    errors = 0;
    for (int s = 0; s <= 28; s++) begin
      @(posedge clk);
      #1;
      if (s > 0) begin
        for (int e = 0; e < 64; e++) begin
          if (sl_list.weight[e] != exp_weight[s-1][e]) errors++;
        end
        if (sl_list.dc != exp_dc[s-1]) errors++;
        if (sl_min[bank][s-1] != exp_min[s-1]) errors++;
      end
      sl_en   = (s < 28);
      sl_bank = bank;
      sl_id   = 5'(s % 28);
    end
    sl_en = 1'b0;
    check(errors == 0, $sformatf("scaling list readback, %0d errors", errors));

    errors = 0;
    if (rate_seen.size() != rows) errors++;
    for (int r = 0; r < rate_seen.size() && r < rows; r++) begin
      if (rate_seen[r].bank != bank || int'(rate_seen[r].row) != r ||
          rate_seen[r].data != exp_rows[r]) begin
        errors++;
      end
    end
    check(errors == 0, $sformatf(
          "rate rows: %0d seen, %0d expected, %0d errors", rate_seen.size(), rows, errors));

    for (int c = 0; c < 3; c++) begin
      for (int e = 0; e < 76; e++) begin
        bank_cqp[bank][c][e] = exp_cqp[c][e];
      end
    end
    bank_joint[bank] = exp_joint;
    check_chroma(bank, 1'b0);
  endtask

  // Every Cb and Cr entry on the chroma port, with the CbCr entry of the same
  // bank and index on the joint port, one read per cycle. With both set the
  // bank alternates from read to read.
  task automatic check_chroma(input bit bank, input bit both);
    int errors = 0;
    int joint_reads = 0;
    int reads = both ? 4 * 76 : 2 * 76;
    bit read_bank;
    int read_comp;
    int read_idx;
    for (int n = 0; n <= reads; n++) begin
      @(posedge clk);
      #1;
      if (n > 0) begin
        if (cqp_data != bank_cqp[read_bank][read_comp][read_idx]) errors++;
        if (bank_joint[read_bank]) begin
          joint_reads++;
          if (cqp_joint != bank_cqp[read_bank][2][read_idx]) errors++;
        end
      end
      read_bank = both ? n[0] : bank;
      read_comp = both ? n[1] : n[0];
      read_idx  = both ? n / 4 : n / 2;
      cqp_en    = (n < reads);
      cqp_bank  = read_bank;
      cqp_comp  = read_comp[0];
      cqp_idx   = 7'(read_idx);
    end
    cqp_en = 1'b0;
    check(errors == 0, $sformatf(
          "chroma and CbCr readback of bank %0d (both banks %0d), %0d joint reads, %0d errors",
          bank,
          both,
          joint_reads,
          errors
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic do_reset();
    int bad = 0;
    #1;
    rst_n       = 1'b0;
    active_bank = 1'b0;
    bank_busy   = '0;
    repeat (3) begin
      @(negedge clk);
      if (pready || arvalid || rready) bad++;
    end
    // Setup phase in the last reset cycle, access phase in the first cycle after
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = RegId;
    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    penable = 1'b1;
    @(negedge clk);
    if (pready || arvalid || rready) bad++;
    check(bad == 0, "PREADY, ARVALID and RREADY low in reset and the first cycle after");
    @(negedge clk);
    check(pready && !pslverr && prdata == 32'h4454_5100,
          "access held over the first cycle after reset completes next cycle");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    rate_seen.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    logic [31:0] info;
    info = {8'(MaxRows), 8'(RowBeats), 16'(RateRowW)};
    rd_check(RegId, 32'h4454_5100, '1, "ID");
    rd_check(RegVersion, 32'h0001_0001, '1, "VERSION");
    rd_check(RegCtrl, 32'h0, '1, "CTRL");
    rd_check(RegStatus, 32'h0, '1, "STATUS");
    rd_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS");
    rd_check(RegIrqEnable, 32'h0, '1, "IRQ_ENABLE");
    rd_check(RegIrqRaw, 32'h0, '1, "IRQ_RAW");
    rd_check(RegLoadAddrLo, 32'h0, '1, "LOAD_ADDR_LO");
    rd_check(RegLoadAddrHi, 32'h0, '1, "LOAD_ADDR_HI");
    rd_check(RegLoadLength, 32'h0, '1, "LOAD_LENGTH");
    rd_check(RegLoadCmd, 32'h0, '1, "LOAD_CMD");
    rd_check(RegDzOffset, {7'd0, 9'd85, 7'd0, 9'd171}, '1, "DZ_OFFSET");
    rd_check(RegImageInfo, info, '1, "IMAGE_INFO");
    for (int i = 0; i < 6; i++) begin
      rd_check(RegCounters + 12'(4 * i), 32'h0, '1, $sformatf("counter %0d", i));
    end
    check(dz_intra == 9'd171 && dz_inter == 9'd85, "dead-zone outputs at reset");
    check(!irq, "irq low after reset");
    check(bank_state[0] == '0 && bank_state[1] == '0, "both banks invalid after reset");
  endtask

  task automatic test_unmapped();
    logic [31:0] rd;
    logic        err;
    apb(1'b0, 12'h01C, 32'd0, rd, err);
    check(err && rd == '0, "read of 0x01C gives PSLVERR and zero");
    apb(1'b1, 12'h058, 32'hFFFF_FFFF, rd, err);
    check(err, "write of 0x058 gives PSLVERR");
    apb(1'b0, 12'hFFC, 32'd0, rd, err);
    check(err, "read of 0xFFC gives PSLVERR");
    apb(1'b0, 12'h054, 32'd0, rd, err);
    check(!err, "read of 0x054 is mapped");
  endtask

  task automatic test_dz_offset();
    wr(RegDzOffset, {7'd0, 9'd300, 7'd0, 9'd200});
    rd_check(RegDzOffset, {7'd0, 9'd256, 7'd0, 9'd200}, '1, "DZ_OFFSET clamps above 256");
    check(dz_intra == 9'd200 && dz_inter == 9'd256, "dead-zone outputs follow");
    wr(RegDzOffset, {7'd0, 9'd85, 7'd0, 9'd171});
  endtask

  task automatic test_load_ok(input longint base, input int set_id, input int rows,
                              input bit target, input bit joint = 1'b0);
    int length;
    length = build_image(base, set_id, rows, joint);
    rate_seen.delete();
    wr(RegIrqEnable, 32'h1F);
    wr(RegIrqStatus, 32'h1F);
    start_load(base, length, set_id);
    check(
        bank_state[target].loading && !bank_state[target].ready && !bank_state[target].joint &&
          int'(bank_state[target].set_id) == set_id,
        "target bank loading, not ready and not joint after acceptance");
    check(load_busy, "load busy after acceptance");
    wait_not_busy(20000);
    check(
        bank_state[target].ready && !bank_state[target].loading &&
          int'(bank_state[target].set_id) == set_id,
        "target bank ready after load");
    check(bank_state[target].joint == joint, $sformatf(
          "bank %0d joint bit %0d after a load with CHROMA_BEATS %0d",
          target,
          bank_state[target].joint,
          joint ? JointChromaBeats : PairChromaBeats
          ));
    rd_check(RegStatus, 32'(joint) << (target ? StatusJoint1 : StatusJoint0),
             32'(1) << (target ? StatusJoint1 : StatusJoint0), "STATUS joint bit of the target");
    check(irq, "irq raised on load done");
    rd_check(RegIrqRaw, 32'(1 << IrqLoadDone), '1, "IRQ_RAW shows only LOAD_DONE");
    rd_check(RegStatus, 32'(ResOk << 20), 32'h0070_0000, "LOAD_RESULT OK");
    check_store(target, rows);
    wr(RegIrqStatus, 32'(1 << IrqLoadDone));
    check(!irq, "irq drops after W1C");
  endtask

  task automatic test_refused();
    int     length;
    longint base = 40'h12_3456_7800;
    length = build_image(base, 7, 3);
    rate_seen.delete();
    wr(RegIrqStatus, 32'h1F);
    r_stall_pct = 90;
    start_load(base, length, 7);
    check(load_busy, "first load in progress");
    wr(RegLoadCmd, 32'h8000_0009);
    rd_check(RegIrqRaw, 32'(1 << IrqLoadRefused), 32'(1 << IrqLoadRefused), "LOAD_REFUSED pending");
    check(int'(bank_state[!active_bank].set_id) == 7, "refused load left the target set id");
    r_stall_pct = 30;
    wait_not_busy(40000);
    check(bank_state[!active_bank].ready && bank_state[!active_bank].set_id == 4'd7,
          "first load completes after a refused one");
    rd_check(RegIrqRaw, 32'(1 << IrqLoadRefused | 1 << IrqLoadDone), '1,
             "LOAD_DONE and LOAD_REFUSED pending");
    check_store(!active_bank, 3);
    wr(RegIrqStatus, 32'h1F);
  endtask

  task automatic test_busy_bank();
    int            length;
    int            ar_before;
    bit            target;
    logic   [31:0] st;
    longint        base = 40'h00_0001_0010;
    target = !active_bank;
    length = build_image(base, 3, 2);
    rate_seen.delete();
    bank_busy[target] = 1'b1;
    ar_before         = ar_count;
    start_load(base, length, 3);
    repeat (50) @(posedge clk);
    check(ar_count == ar_before && !arvalid, "no read while the target bank is busy");
    rd_value(RegStatus, st);
    check(st[17] && st[18], "STATUS shows LOAD_BUSY and LOAD_WAITING");
    check(bank_state[target].loading && !bank_state[target].ready, "busy target is loading");
    bank_busy[target] = 1'b0;
    wait_not_busy(20000);
    check(ar_count > ar_before, "reads start once the bank drains");
    check(bank_state[target].ready && bank_state[target].set_id == 4'd3, "busy-bank load ready");
    check_store(target, 2);
    wr(RegIrqStatus, 32'h1F);
  endtask

  task automatic test_bus_error(input int beat);
    int     length;
    bit     target;
    longint base = 40'h00_0002_0000;
    target        = !active_bank;
    length        = build_image(base, 5, 4);
    err_beat_addr = base + 16 * beat;
    wr(RegIrqStatus, 32'h1F);
    start_load(base, length, 5);
    wait_not_busy(20000);
    err_beat_addr = -1;
    check(!bank_state[target].ready && !bank_state[target].loading, "bank invalid after SLVERR");
    rd_check(RegStatus, 32'(ResBusError << 20), 32'h0070_0000, "LOAD_RESULT BUS_ERROR");
    rd_check(RegIrqRaw, 32'(1 << IrqLoadError), '1, "LOAD_ERROR pending");
    check(irq, "irq raised on bus error");
    check(ar_queue.size() == 0 && !rvalid, "outstanding bursts drained");
    wr(RegIrqStatus, 32'h1F);
  endtask

  task automatic test_malformed(input int kind);
    int     length;
    bit     target;
    int     expected;
    longint base = 40'h00_0003_0000;
    target   = !active_bank;
    length   = build_image(base, 6, 5);
    expected = ResMalformed;
    case (kind)
      0: put_word(base, 0, 32'h5451_5445);
      1: put_word(base, 1, 32'h0000_0702);
      2: put_word(base, 1, 32'h0000_0401);
      3: put_word(base, 7, 32'd117);
      4: put_word(base, 3, 32'(65 | (RowBeats << 16)));
      5: put_word(base, 8, 32'd11);
      6: begin
        put_word(base, 2, 32'(length + 16));
        length = length + 16;
      end
      7: begin
        length   = length + 8;
        expected = ResBadCommand;
      end
      default: begin
        base     = base + 4;
        expected = ResBadCommand;
      end
    endcase
    wr(RegIrqStatus, 32'h1F);
    start_load(base, length, 6);
    wait_not_busy(20000);
    check(!bank_state[target].ready && !bank_state[target].loading, $sformatf(
          "bank invalid after malformed case %0d", kind));
    rd_check(RegStatus, 32'(expected << 20), 32'h0070_0000, $sformatf(
             "LOAD_RESULT of malformed case %0d", kind));
    rd_check(RegIrqRaw, 32'(1 << IrqLoadError), '1, $sformatf("LOAD_ERROR, case %0d", kind));
    check(ar_queue.size() == 0 && !rvalid, "nothing outstanding after a malformed image");
    wr(RegIrqStatus, 32'h1F);
  endtask

  task automatic test_swap_and_second_bank();
    bit old_active;
    old_active = active_bank;
    check(bank_state[!old_active].ready, "other bank ready before swap");
    wr(RegIrqStatus, 32'h1F);
    @(posedge clk);
    #1;
    swap = 1'b1;
    @(posedge clk);
    #1;
    active_bank = !active_bank;
    swap        = 1'b0;
    rd_check(RegStatus, 32'h0009_0000 | (32'(active_bank) << 16), 32'h0009_0000,
             "SWAP_SEEN and ACTIVE_BANK after swap");
    rd_check(RegIrqRaw, 32'(1 << IrqBankSwap), '1, "BANK_SWAP pending");
    wr(RegStatus, 32'(1 << 19));
    rd_check(RegStatus, 32'h0, 32'h0008_0000, "SWAP_SEEN cleared by W1C");
    test_load_ok(40'h00_0004_0000, 9, 6, !active_bank);
    check(bank_state[active_bank].ready, "active bank untouched by a load of the other");
  endtask

  task automatic test_load_during_swap();
    int     length;
    bit     old_active;
    longint base = 40'h00_0005_0040;
    old_active = active_bank;
    check(bank_state[!old_active].ready, "other bank ready before swap and load");
    length = build_image(base, 11, 1);
    rate_seen.delete();
    wr(RegLoadAddrLo, base[31:0]);
    wr(RegLoadAddrHi, 32'(base[39:32]));
    wr(RegLoadLength, 32'(length));
    next_ar_addr     = base;
    short_burst_seen = 1'b0;
    swap_in_access   = 1'b1;
    wr(RegLoadCmd, 32'h8000_000B);
    swap_in_access = 1'b0;
    check(active_bank != old_active, "swap happened");
    check(bank_state[old_active].loading && bank_state[old_active].set_id == 4'd11,
          "LOAD in the swap cycle targets the bank swapped out");
    check(bank_state[active_bank].ready, "swapped-in bank stays ready");
    wait_not_busy(20000);
    check(bank_state[old_active].ready, "load in swap cycle completes");
    check_store(old_active, 1);
    wr(RegIrqStatus, 32'h1F);
  endtask

  task automatic test_interrupts();
    wr(RegIrqEnable, 32'h0);
    wr(RegIrqStatus, 32'h1F);
    @(posedge clk);
    #1;
    job_error = JobErrorCountW'(1);
    @(posedge clk);
    #1;
    job_error = '0;
    check(!irq, "disabled JOB_ERROR keeps irq low");
    rd_check(RegIrqRaw, 32'(1 << IrqJobError), '1, "JOB_ERROR pending while disabled");
    rd_check(RegIrqStatus, 32'h0, '1, "IRQ_STATUS masked");
    wr(RegIrqEnable, 32'(1 << IrqJobError));
    check(irq, "enabling a pending bit raises irq");
    rd_check(RegIrqStatus, 32'(1 << IrqJobError), '1, "IRQ_STATUS shows enabled pending");
    wr(RegIrqStatus, 32'(1 << IrqLoadDone));
    check(irq, "clearing another bit keeps irq");
    wr(RegIrqStatus, 32'(1 << IrqJobError));
    check(!irq, "W1C clears irq");
    rd_check(RegIrqRaw, 32'h0, '1, "IRQ_RAW clear");
    wr(RegIrqEnable, 32'h0);
  endtask

  task automatic pulse_events(input int n, input logic [5:0] which);
    for (int i = 0; i < n; i++) begin
      @(posedge clk);
      #1;
      {len_error, tid_mismatch, cancel_drop, cancel_done} = which[5:2];
      job_error                                           = JobErrorCountW'(which[1]);
      job_done                                            = which[0];
      @(posedge clk);
      #1;
      {len_error, tid_mismatch, cancel_drop, cancel_done} = '0;
      job_error                                           = '0;
      job_done                                            = 1'b0;
    end
  endtask

  // Two jobs that take an error status in one cycle
  task automatic test_error_count();
    wr(RegCtrl, 32'h1);
    wr(RegIrqEnable, 32'(1 << IrqJobError));
    wr(RegIrqStatus, 32'h1F);
    check(!irq, "irq low before the job errors");
    @(posedge clk);
    #1;
    job_error = JobErrorCountW'(2);
    job_done  = 1'b1;
    @(posedge clk);
    #1;
    job_error = '0;
    job_done  = 1'b0;
    check(irq, "a count of two sets JOB_ERROR and raises irq");
    rd_check(RegIrqRaw, 32'(1 << IrqJobError), '1, "JOB_ERROR pending after a count of two");
    rd_check(RegCounters + 12'h04, 32'd2, '1, "a count of two adds two to CNT_JOBS_ERROR");
    rd_check(RegCounters + 12'h00, 32'd1, '1, "CNT_JOBS_DONE adds one in the same cycle");
    pulse_events(1, 6'b000010);
    rd_check(RegCounters + 12'h04, 32'd3, '1, "a count of one adds one to CNT_JOBS_ERROR");
    wr(RegIrqStatus, 32'h1F);
    wr(RegIrqEnable, 32'h0);
    wr(RegCtrl, 32'h1);
  endtask

  task automatic test_counters();
    wr(RegCtrl, 32'h1);
    pulse_events(5, 6'b000001);
    pulse_events(3, 6'b000010);
    pulse_events(4, 6'b000100);
    pulse_events(2, 6'b001000);
    pulse_events(6, 6'b010000);
    pulse_events(1, 6'b100000);
    pulse_events(2, 6'b111111);
    rd_check(RegCounters + 12'h00, 32'd7, '1, "jobs done");
    rd_check(RegCounters + 12'h04, 32'd5, '1, "jobs error");
    rd_check(RegCounters + 12'h08, 32'd6, '1, "cancels honoured");
    rd_check(RegCounters + 12'h0C, 32'd4, '1, "cancels dropped");
    rd_check(RegCounters + 12'h10, 32'd8, '1, "TID mismatches");
    rd_check(RegCounters + 12'h14, 32'd3, '1, "length errors");
    wr(RegCounters + 12'h04, 32'd0);
    rd_check(RegCounters + 12'h04, 32'd0, '1, "counter cleared by a write");
    rd_check(RegCounters + 12'h00, 32'd7, '1, "other counters kept");
    wr(RegCtrl, 32'h1);
    rd_check(RegCounters + 12'h00, 32'd0, '1, "CTRL clears counters");
    rd_check(RegCounters + 12'h14, 32'd0, '1, "CTRL clears every counter");
    wr(RegIrqStatus, 32'h1F);
  endtask

  task automatic test_reset_mid_load();
    int     length;
    longint base = 40'h00_0006_0000;
    length      = build_image(base, 2, 8);
    r_stall_pct = 60;
    start_load(base, length, 2);
    repeat (150) @(posedge clk);
    check(load_busy, "load in progress before reset");
    do_reset();
    r_stall_pct = 30;
    check(!load_busy && bank_state[0] == '0 && bank_state[1] == '0,
          "reset mid-load leaves both banks invalid and the loader idle");
    rd_check(RegStatus, 32'h0, '1, "STATUS after reset mid-load");
    test_load_ok(40'h00_0007_0000, 4, 5, 1'b1);
  endtask


  // ---------------------------------------------------------------------------
  // Joint Cb-Cr tables
  // ---------------------------------------------------------------------------
  task automatic swap_banks();
    check(bank_state[!active_bank].ready, "other bank ready before swap");
    @(posedge clk);
    #1;
    swap = 1'b1;
    @(posedge clk);
    #1;
    active_bank = !active_bank;
    swap        = 1'b0;
    wr(RegStatus, 32'(1 << 19));
    wr(RegIrqStatus, 32'h1F);
  endtask

  function automatic logic [31:0] joint_bits(input bit joint0, input bit joint1);
    return (32'(joint0) << StatusJoint0) | (32'(joint1) << StatusJoint1);
  endfunction

  // A LOAD of the shadow bank that must fail, with the bank's joint bit
  // cleared from acceptance on
  task automatic load_fails(input longint base, input int length, input int set_id,
                            input int expected, input string what);
    bit target;
    int ar_before;
    target    = !active_bank;
    ar_before = ar_count;
    wr(RegIrqStatus, 32'h1F);
    start_load(base, length, set_id);
    check(!bank_state[target].ready && !bank_state[target].joint, $sformatf(
          "%s: not ready and not joint after acceptance", what));
    wait_not_busy(20000);
    check(!bank_state[target].ready && !bank_state[target].loading && !bank_state[target].joint,
          $sformatf("%s: bank invalid and not joint", what));
    rd_check(RegStatus, 32'(expected << 20), 32'h0070_0000, $sformatf("%s: LOAD_RESULT", what));
    rd_check(RegStatus, 32'h0, 32'(1) << (target ? StatusJoint1 : StatusJoint0), $sformatf(
             "%s: STATUS joint bit low", what));
    if (expected == ResBadCommand) begin
      check(ar_count == ar_before, $sformatf("%s: nothing read", what));
    end
    check(ar_queue.size() == 0 && !rvalid, $sformatf("%s: nothing outstanding", what));
    wr(RegIrqStatus, 32'h1F);
  endtask

  task automatic test_joint_banks();
    int     length;
    bit     first;
    bit     second;
    longint base = 40'h00_0008_0000;
    int     bad_chroma              [6] = '{0, 9, 11, 14, 16, 32'h8000_000F};

    check(CommandLimit == 16 * (FixedBeats + JointShift + MaxRows * RowBeats),
          "the command limit is the largest joint image");

    // One joint bank, then both
    swap_banks();
    first = !active_bank;
    test_load_ok(base, 3, 5, first, 1'b1);
    rd_check(RegStatus, joint_bits(!first, first), joint_bits(1'b1, 1'b1),
             "STATUS joint bits with one joint bank");
    swap_banks();
    second = !active_bank;
    test_load_ok(base + 40'h4000, 4, MaxRows, second, 1'b1);
    rd_check(RegStatus, joint_bits(1'b1, 1'b1), joint_bits(1'b1, 1'b1),
             "STATUS joint bits with both banks joint");
    check_chroma(1'b0, 1'b1);

    // Failed LOADs of a joint bank: CHROMA_BEATS other than 10 or 15
    swap_banks();
    check(!active_bank == first && bank_state[first].joint, "shadow bank holds a joint set");
    // Each at both image lengths, so that the length check alone cannot catch it
    foreach (bad_chroma[k]) begin
      for (int layout = 0; layout < 2; layout++) begin
        length = build_image(base, 6, 3, layout[0]);
        put_word(base, 6, 32'(bad_chroma[k]));
        load_fails(base, length, 6, ResMalformed, $sformatf(
                   "CHROMA_BEATS %0d at the length of %0d",
                   bad_chroma[k],
                   layout == 1 ? JointChromaBeats : PairChromaBeats
                   ));
        check(bank_state[second].ready && bank_state[second].joint,
              "active joint bank untouched by a failed load of the other");
      end
    end

    // IMAGE_BYTES against CHROMA_BEATS
    length = build_image(base, 6, 3, 1'b1);
    length = length - 16 * JointShift;
    put_word(base, 2, 32'(length));
    load_fails(base, length, 6, ResMalformed, "CHROMA_BEATS 15 at the length of 10");
    length = build_image(base, 6, 3, 1'b1);
    length = length + 16;
    put_word(base, 2, 32'(length));
    load_fails(base, length, 6, ResMalformed, "CHROMA_BEATS 15 one beat long");
    length = build_image(base, 6, 3, 1'b0);
    length = length + 16 * JointShift;
    put_word(base, 2, 32'(length));
    load_fails(base, length, 6, ResMalformed, "CHROMA_BEATS 10 at the length of 15");

    // Lengths above the former limit reach the image checks
    length = build_image(base, 6, MaxRows, 1'b0);
    length = CommandLimit;
    put_word(base, 2, 32'(length));
    load_fails(base, length, 6, ResMalformed, "CHROMA_BEATS 10 at the command limit");

    // An ordinary image clears the joint bit
    test_load_ok(base, 7, 2, first, 1'b0);
    rd_check(RegStatus, joint_bits(1'b1, 1'b1) & ~joint_bits(!first, first), joint_bits(1'b1, 1'b1),
             "STATUS joint bits after an ordinary load");

    // BAD_COMMAND just above the limit, on the other joint bank
    swap_banks();
    check(!active_bank == second && bank_state[second].joint, "second shadow bank is joint");
    length = build_image(base, 8, MaxRows, 1'b1) + 16;
    load_fails(base, length, 8, ResBadCommand, "length one beat above the command limit");
    test_load_ok(base, 9, 1, second, 1'b1);
  endtask

  function automatic int cbcr_map(input int qpi);
    if (qpi <= 30) return qpi;
    if (qpi <= 42) return 30 + (6 + (qpi - 30) * 6) / 12;
    return 36 + (qpi - 42);
  endfunction

  // A committed image loads as written, and its CbCr table follows the
  // standard's mapping for every reachable entry
  task automatic test_image_file(input string name, input int set_id, input int bit_depth,
                                 input bit joint, input int offset);
    logic   [31:0] words                           [4096];
    int            length;
    int            errors = 0;
    int            offset_seen;
    int            bd_offset = 6 * (bit_depth - 8);
    bit            target = !active_bank;
    longint        base = 40'h00_0010_0000;

    foreach (words[i]) words[i] = '0;
    $readmemh({CasesDir, name}, words);
    length = int'(words[2]);
    check(length > 0 && length % 16 == 0 && length <= 4 * 4096, $sformatf(
          "%s: IMAGE_BYTES %0d", name, length));
    for (int i = 0; i < length / 4; i++) begin
      put_word(base, i, words[i]);
    end

    wr(RegIrqStatus, 32'h1F);
    start_load(base, length, set_id);
    wait_not_busy(20000);
    rd_check(RegStatus, 32'(ResOk << 20), 32'h0070_0000, $sformatf("%s: LOAD_RESULT OK", name));
    check(bank_state[target].ready && bank_state[target].joint == joint, $sformatf(
          "%s: ready with joint bit %0d", name, joint));
    check(int'(slice_params[target].bit_depth) == bit_depth, $sformatf("%s: bit depth", name));
    offset_seen = int'(slice_params[target].cbcr_qp_offset);
    check(offset_seen == offset, $sformatf(
          "%s: CbCr offset %0d, expected %0d", name, offset_seen, offset));

    if (joint) begin
      for (int n = 0; n <= 76; n++) begin
        @(posedge clk);
        #1;
        if (n > 0 && n - 1 - bd_offset <= 63) begin
          if (int'(cqp_joint) != cbcr_map(n - 1 - bd_offset)) errors++;
        end
        cqp_en   = (n < 76);
        cqp_bank = target;
        cqp_comp = 1'($urandom);
        cqp_idx  = 7'(n);
      end
      cqp_en = 1'b0;
      check(errors == 0, $sformatf("%s: CbCr table, %0d errors", name, errors));

      // The two cases worked by hand: qPi 40 maps to 35 and qPi 63 to 57
      for (int k = 0; k < 2; k++) begin
        @(posedge clk);
        #1;
        cqp_en   = 1'b1;
        cqp_bank = target;
        cqp_comp = 1'b0;
        cqp_idx  = 7'((k == 0 ? 40 : 63) + bd_offset);
        @(posedge clk);
        #1;
        cqp_en = 1'b0;
        check(int'(cqp_joint) == (k == 0 ? 35 : 57), $sformatf(
              "%s: CbCr entry of qPi %0d is %0d", name, k == 0 ? 40 : 63, cqp_joint));
      end
    end
    wr(RegIrqStatus, 32'h1F);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    do_reset();
    test_reset_values();
    test_unmapped();
    test_dz_offset();
    test_interrupts();
    test_counters();
    test_error_count();
    test_load_ok(40'h00_0000_1000, 1, 5, 1'b1);
    test_load_ok(40'hA5_0000_0FF0, 2, MaxRows, 1'b1);
    test_load_ok(40'h00_0000_2000, 12, 0, 1'b1);
    test_refused();
    test_busy_bank();
    test_bus_error(0);
    test_bus_error(60);
    test_bus_error(FixedBeats + 4 * RowBeats - 1);
    for (int k = 0; k <= 8; k++) begin
      test_malformed(k);
    end
    test_load_ok(40'h00_0000_3000, 8, 3, !active_bank);
    test_swap_and_second_bank();
    test_load_during_swap();
    test_reset_mid_load();
    test_joint_banks();
    test_image_file("table_image_b10.hex", 1, 10, 1'b0, 0);
    test_image_file("table_image_b10_joint.hex", 3, 10, 1'b1, -2);
    test_image_file("table_image_b10_joint_p6.hex", 4, 10, 1'b1, 6);
    test_image_file("table_image_b8_joint.hex", 5, 8, 1'b1, 3);

    check(protocol_errors == 0, "AXI attributes and 4 KB rule on every burst");
    check(max_outstanding_seen == 4, $sformatf(
          "4 bursts outstanding at most and at slow data (%0d)", max_outstanding_seen));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  longint cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WatchdogCycles) begin
      $display("FAIL: watchdog, still running after %0d cycles", WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
