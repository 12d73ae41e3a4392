// =============================================================================
// dtq_table_loader.sv : table image fetch, check and bank state
// =============================================================================

`include "dtq_assert.svh"

module dtq_table_loader
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command from the registers
    input  logic             load_cmd_valid_i,
    input  dtq_load_cmd_t    load_cmd_i,
    output logic             load_busy_o,
    output logic             load_waiting_o,
    output logic             load_refused_o,
    output logic             load_finish_o,
    output dtq_load_result_e load_result_o,

    // AXI4 read master
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,

    // Banks
    output dtq_bank_state_t                bank_state_o [NumBanks],
    input  logic                           active_bank_i,
    input  logic                           swap_i,
    input  logic            [NumBanks-1:0] bank_busy_i,

    // Writes to the table store
    output logic        tbl_wr_valid_o,
    output dtq_tbl_wr_t tbl_wr_o,

    // Rate-row broadcast
    output logic         rate_wr_valid_o,
    output dtq_rate_wr_t rate_wr_o
);

  // ---------------------------------------------------------------------------
  // Image constants
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ImageMagic = 32'h5451_5444;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned HeaderBeats = 2;
  localparam int unsigned ParamsBeats = 1;
  localparam int unsigned LambdaBeats = 38;
  localparam int unsigned ChromaBeats = 10;
  localparam int unsigned JointChromaBeats = 15;
  localparam int unsigned JointExtraBeats = JointChromaBeats - ChromaBeats;
  localparam int unsigned WeightBeats = NumScalingLists * 4;
  localparam int unsigned DcBeats = 2;
  localparam int unsigned MinBeats = 2;
  localparam int unsigned ScalingBeats = WeightBeats + DcBeats + MinBeats;
  localparam int unsigned FixedBeats      = HeaderBeats + ParamsBeats + LambdaBeats
                                          + ChromaBeats + ScalingBeats;
  localparam int unsigned MaxImageBeats = FixedBeats + JointExtraBeats + MaxRateRows * RateRowBeats;
  localparam int unsigned MaxImageBytes = MaxImageBeats * BeatBytes;
  localparam int unsigned BeatW = $clog2(MaxImageBeats + 1);
  localparam int unsigned RowCountW = RateRowAddrW + 1;
  localparam int unsigned RowBeatW = (RateRowBeats > 1) ? $clog2(RateRowBeats) : 1;
  localparam int unsigned MinBitDepth = 8;
  localparam int unsigned MaxBitDepth = 10;

  // ---------------------------------------------------------------------------
  // Bus constants
  // ---------------------------------------------------------------------------
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BurstW = $clog2(BurstBeats + 1);
  localparam logic [2:0] ArSize = 3'(BeatShift);
  localparam logic [1:0] ArBurstIncr = 2'b01;
  localparam logic [3:0] ArCache = 4'b0010;
  localparam logic [2:0] ArProt = 3'b010;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  dtq_loader_state_e                    state_q;
  dtq_loader_state_e                    state_d;
  logic              [    LoadLenW-1:0] length_q;
  logic              [      SetIdW-1:0] set_id_q;
  logic                                 target_q;
  dtq_bank_state_t                      bank_state_q  [NumBanks];
  logic                                 bad_cmd_q;
  logic                                 bus_err_q;
  logic                                 malformed_q;
  logic                                 joint_q;
  logic                                 stop;
  dtq_load_result_e                     result;

  logic                                 accept;
  logic                                 accept_target;
  logic                                 cmd_bad;
  logic                                 fetch_start;
  logic                                 fetch_end;

  logic                                 ar_valid_q;
  logic              [    AxiAddrW-1:0] ar_addr_q;
  logic              [     AxiLenW-1:0] ar_len_q;
  logic              [       BeatW-1:0] ar_left_q;
  logic              [OutstandingW-1:0] outstanding_q;
  logic                                 ar_issue;
  logic                                 ar_done;
  logic              [      BurstW-1:0] to_boundary;
  logic              [      BurstW-1:0] burst_beats;
  logic              [      BurstW-1:0] ar_beats;

  logic                                 r_done;
  logic                                 r_last_done;
  logic                                 r_error;

  // Command check
  assign cmd_bad = (load_cmd_i.addr[BeatShift-1:0] != '0)
                || (load_cmd_i.length[BeatShift-1:0] != '0)
                || (32'(load_cmd_i.length) < HeaderBeats * BeatBytes)
                || (32'(load_cmd_i.length) > MaxImageBytes);

  assign accept = load_cmd_valid_i && (state_q == LoaderIdle);
  assign load_refused_o = load_cmd_valid_i && (state_q != LoaderIdle);

  // A LOAD accepted in the cycle of a swap targets the bank being swapped out
  assign accept_target = swap_i ? active_bank_i : !active_bank_i;

  assign stop = bus_err_q || malformed_q;
  assign fetch_start = (state_q == LoaderWait) && !bank_busy_i[target_q];
  assign fetch_end      = (state_q == LoaderFetch) && !ar_valid_q && (outstanding_q == '0)
                       && ((ar_left_q == '0) || stop);

  // ---------------------------------------------------------------------------
  // Load sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LoaderIdle: begin
        if (accept) begin
          state_d = cmd_bad ? LoaderFinish : LoaderWait;
        end
      end
      LoaderWait: begin
        if (fetch_start) begin
          state_d = LoaderFetch;
        end
      end
      LoaderFetch: begin
        if (fetch_end) begin
          state_d = LoaderFinish;
        end
      end
      LoaderFinish: begin
        state_d = LoaderIdle;
      end
      default: begin
        state_d = LoaderIdle;
      end
    endcase
  end

  always_comb begin
    if (bad_cmd_q) begin
      result = LoadBadCommand;
    end else if (bus_err_q) begin
      result = LoadBusError;
    end else if (malformed_q) begin
      result = LoadMalformed;
    end else begin
      result = LoadOk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= LoaderIdle;
      length_q  <= '0;
      set_id_q  <= '0;
      target_q  <= 1'b0;
      bad_cmd_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (accept) begin
        length_q  <= load_cmd_i.length;
        set_id_q  <= load_cmd_i.set_id;
        target_q  <= accept_target;
        bad_cmd_q <= cmd_bad;
      end
    end
  end

  assign load_busy_o    = (state_q != LoaderIdle);
  assign load_waiting_o = (state_q == LoaderWait);
  assign load_finish_o  = (state_q == LoaderFinish);
  assign load_result_o  = result;

  // ---------------------------------------------------------------------------
  // Bank states
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_state_q[b] <= '0;
      end else if (accept && (accept_target == 1'(b))) begin
        bank_state_q[b].ready   <= 1'b0;
        bank_state_q[b].loading <= 1'b1;
        bank_state_q[b].joint   <= 1'b0;
        bank_state_q[b].set_id  <= load_cmd_i.set_id;
      end else if (load_finish_o && (target_q == 1'(b))) begin
        bank_state_q[b].ready   <= (result == LoadOk);
        bank_state_q[b].loading <= 1'b0;
        bank_state_q[b].joint   <= (result == LoadOk) && joint_q;
      end
    end
  end

  assign bank_state_o = bank_state_q;

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------
  // Bursts stop at 256-byte boundaries, so none crosses a 4 KB boundary
  assign to_boundary = BurstW'(BurstBeats) - BurstW'(ar_addr_q[BeatShift+:4]);
  assign burst_beats = (BeatW'(to_boundary) < ar_left_q) ? to_boundary : BurstW'(ar_left_q);
  assign ar_beats = BurstW'(ar_len_q) + 1'b1;

  assign ar_issue    = (state_q == LoaderFetch) && !ar_valid_q && (ar_left_q != '0) && !stop
                    && (32'(outstanding_q) < MaxOutstanding);
  assign ar_done = ar_valid_q && m_axi_arready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      ar_addr_q     <= '0;
      ar_len_q      <= '0;
      ar_left_q     <= '0;
      outstanding_q <= '0;
    end else begin
      if (accept) begin
        ar_addr_q <= load_cmd_i.addr;
        ar_left_q <= BeatW'(load_cmd_i.length >> BeatShift);
      end

      if (ar_issue) begin
        ar_valid_q <= 1'b1;
        ar_len_q   <= AxiLenW'(burst_beats - 1'b1);
      end else if (ar_done) begin
        ar_valid_q <= 1'b0;
        ar_addr_q  <= ar_addr_q + (AxiAddrW'(ar_beats) << BeatShift);
        ar_left_q  <= ar_left_q - BeatW'(ar_beats);
      end

      outstanding_q <= outstanding_q + OutstandingW'(ar_done) - OutstandingW'(r_last_done);
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = ar_len_q;
  assign m_axi_arsize_o  = ArSize;
  assign m_axi_arburst_o = ArBurstIncr;
  assign m_axi_arid_o    = '0;
  assign m_axi_arcache_o = ArCache;
  assign m_axi_arprot_o  = ArProt;

  // ---------------------------------------------------------------------------
  // Read data channel and image parsing
  // ---------------------------------------------------------------------------
  dtq_img_sec_e                    sec_q;
  logic         [   TblIndexW-1:0] index_q;
  logic         [   RowCountW-1:0] rows_q;
  logic         [    RowBeatW-1:0] row_beat_q;
  logic         [RateRowAddrW-1:0] row_q;
  logic                            sec_last;
  logic                            hdr_error;
  logic                            beat_ok;
  logic         [            31:0] word            [4];
  logic         [       BeatW-1:0] image_beats;
  logic         [       BeatW-1:0] expected_beats;
  logic                            pair_length_ok;
  logic                            joint_length_ok;
  logic                            chroma_pair;
  logic                            chroma_joint;
  logic                            chroma_last;

  assign m_axi_rready_o = (state_q == LoaderFetch);
  assign r_done         = m_axi_rvalid_i && m_axi_rready_o;
  assign r_last_done    = r_done && m_axi_rlast_i;
  assign r_error        = r_done && (m_axi_rresp_i != 2'b00);

  for (genvar w = 0; w < 4; w++) begin : g_word
    assign word[w] = m_axi_rdata_i[32*w+:32];
  end

  assign image_beats = BeatW'(length_q >> BeatShift);
  assign expected_beats = BeatW'(FixedBeats) + BeatW'(rows_q) * BeatW'(RateRowBeats);

  // Both image lengths come from registers, so the CHROMA_BEATS word only selects one
  assign pair_length_ok = (expected_beats == image_beats);
  assign joint_length_ok = (expected_beats + BeatW'(JointExtraBeats) == image_beats);
  assign chroma_pair = (word[2] == ChromaBeats);
  assign chroma_joint = (word[2] == JointChromaBeats);
  assign chroma_last = joint_q ? (32'(index_q) == JointChromaBeats - 1)
                               : (32'(index_q) == ChromaBeats - 1);

  // Last beat of the current section
  always_comb begin
    unique case (sec_q)
      ImgHeader:  sec_last = (32'(index_q) == HeaderBeats - 1);
      ImgParams:  sec_last = (32'(index_q) == ParamsBeats - 1);
      ImgLambda:  sec_last = (32'(index_q) == LambdaBeats - 1);
      ImgChroma:  sec_last = chroma_last;
      ImgScaling: sec_last = (32'(index_q) == WeightBeats - 1);
      ImgDc:      sec_last = (32'(index_q) == DcBeats - 1);
      ImgMin:     sec_last = (32'(index_q) == MinBeats - 1);
      default:    sec_last = 1'b0;
    endcase
  end

  // Header and parameter checks
  always_comb begin
    hdr_error = 1'b0;
    if (sec_q == ImgHeader && index_q == '0) begin
      hdr_error = (word[0] != ImageMagic)
               || (word[1][7:0] != 8'(ImageVersion))
               || (word[1][11:8] != set_id_q)
               || (word[2] != 32'(length_q))
               || (32'(word[3][15:0]) > MaxRateRows)
               || (32'(word[3][31:16]) != RateRowBeats);
    end else if (sec_q == ImgHeader) begin
      hdr_error = (word[0] != ParamsBeats)
               || (word[1] != LambdaBeats)
               || !(chroma_pair || chroma_joint)
               || (word[3] != ScalingBeats)
               || (chroma_joint ? !joint_length_ok : !pair_length_ok);
    end else if (sec_q == ImgParams) begin
      hdr_error = (32'(word[0][3:0]) < MinBitDepth) || (32'(word[0][3:0]) > MaxBitDepth);
    end
  end

  assign beat_ok = r_done && !r_error && !hdr_error && !stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q       <= ImgHeader;
      index_q     <= '0;
      rows_q      <= '0;
      row_beat_q  <= '0;
      row_q       <= '0;
      bus_err_q   <= 1'b0;
      malformed_q <= 1'b0;
      joint_q     <= 1'b0;
    end else if (accept) begin
      sec_q       <= ImgHeader;
      index_q     <= '0;
      rows_q      <= '0;
      row_beat_q  <= '0;
      row_q       <= '0;
      bus_err_q   <= 1'b0;
      malformed_q <= 1'b0;
      joint_q     <= 1'b0;
    end else if (r_done) begin
      if (r_error) begin
        bus_err_q <= 1'b1;
      end
      if (hdr_error && !stop) begin
        malformed_q <= 1'b1;
      end
      if (sec_q == ImgHeader && index_q == '0) begin
        rows_q <= RowCountW'(word[3][15:0]);
      end
      if (sec_q == ImgHeader && index_q == TblIndexW'(1)) begin
        joint_q <= chroma_joint;
      end

      if (sec_q == ImgRate) begin
        if (32'(row_beat_q) == RateRowBeats - 1) begin
          row_beat_q <= '0;
          row_q      <= row_q + 1'b1;
        end else begin
          row_beat_q <= row_beat_q + 1'b1;
        end
      end else if (sec_last) begin
        sec_q   <= dtq_img_sec_e'(sec_q + 1'b1);
        index_q <= '0;
      end else begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table writes
  // ---------------------------------------------------------------------------
  dtq_tbl_sec_e tbl_sec;
  logic         tbl_sec_valid;
  logic         tbl_wr_valid_q;
  dtq_tbl_wr_t  tbl_wr_q;

  always_comb begin
    tbl_sec_valid = 1'b1;
    tbl_sec       = TblSecParams;
    unique case (sec_q)
      ImgParams:  tbl_sec = TblSecParams;
      ImgLambda:  tbl_sec = TblSecLambda;
      ImgChroma:  tbl_sec = TblSecChroma;
      ImgScaling: tbl_sec = TblSecScaling;
      ImgDc:      tbl_sec = TblSecDc;
      ImgMin:     tbl_sec = TblSecMin;
      default:    tbl_sec_valid = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_wr_valid_q <= 1'b0;
    end else begin
      tbl_wr_valid_q <= beat_ok && tbl_sec_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_ok && tbl_sec_valid) begin
      tbl_wr_q.bank  <= target_q;
      tbl_wr_q.sec   <= tbl_sec;
      tbl_wr_q.index <= index_q;
      tbl_wr_q.data  <= m_axi_rdata_i;
    end
  end

  assign tbl_wr_valid_o = tbl_wr_valid_q;
  assign tbl_wr_o       = tbl_wr_q;

  // ---------------------------------------------------------------------------
  // Rate rows
  // ---------------------------------------------------------------------------
  logic [             AxiDataW-1:0] row_buf_q    [RateRowBeats];
  // The last beat of a row carries padding, which is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RateRowBeats*AxiDataW-1:0] row_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             rate_valid_q;
  logic [         RateRowAddrW-1:0] rate_row_q;
  logic                             row_end;

  assign row_end = beat_ok && (sec_q == ImgRate) && (32'(row_beat_q) == RateRowBeats - 1);

  always_ff @(posedge clk_i) begin
    if (beat_ok && (sec_q == ImgRate)) begin
      row_buf_q[row_beat_q] <= m_axi_rdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_valid_q <= 1'b0;
      rate_row_q   <= '0;
    end else begin
      rate_valid_q <= row_end;
      if (row_end) begin
        rate_row_q <= row_q;
      end
    end
  end

  for (genvar k = 0; k < RateRowBeats; k++) begin : g_row_flat
    assign row_flat[k*AxiDataW+:AxiDataW] = row_buf_q[k];
  end

  assign rate_wr_valid_o = rate_valid_q;
  assign rate_wr_o.bank  = target_q;
  assign rate_wr_o.row   = rate_row_q;
  assign rate_wr_o.data  = row_flat[RateRowW-1:0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_HANDSHAKE(ArHandshake, m_axi_arvalid_o, m_axi_arready_i, {m_axi_araddr_o,
                                                                        m_axi_arlen_o})
  `DTQ_ASSERT(
      ArNoBoundaryCross,
      m_axi_arvalid_o |-> (13'(m_axi_araddr_o[11:0]) + ((13'(m_axi_arlen_o) + 13'd1) << BeatShift) <= 13'd4096))
  `DTQ_ASSERT(ReadOnlyWhenOutstanding, m_axi_rvalid_i && m_axi_rready_o |-> outstanding_q != '0)
  `DTQ_ASSERT(OutstandingBound, 32'(outstanding_q) <= MaxOutstanding)
  `DTQ_ASSERT(SwapOnlyToReady, swap_i |-> bank_state_q[!active_bank_i].ready)
  `DTQ_ASSERT(TargetNeverActive,
              (state_q == LoaderWait || state_q == LoaderFetch) |-> target_q != active_bank_i)
  `DTQ_ASSERT(RateRowInRange, row_end |-> 32'(row_q) < 32'(rows_q))
  `DTQ_ASSERT(ReadyNotLoading0, !(bank_state_q[0].ready && bank_state_q[0].loading))
  `DTQ_ASSERT(ReadyNotLoading1, !(bank_state_q[1].ready && bank_state_q[1].loading))
  `DTQ_ASSERT(JointOnlyWhenReady0, bank_state_q[0].joint |-> bank_state_q[0].ready)
  `DTQ_ASSERT(JointOnlyWhenReady1, bank_state_q[1].joint |-> bank_state_q[1].ready)
  `DTQ_ASSERT(ChromaIndexInSection, (sec_q == ImgChroma) |-> (32'(index_q) < JointChromaBeats))
  `DTQ_ASSERT(ReadIdZero, r_done |-> m_axi_rid_i == '0)
  `DTQ_ASSERT_KNOWN(ArValidKnown, m_axi_arvalid_o)
  `DTQ_ASSERT_KNOWN(RReadyKnown, m_axi_rready_o)
  `DTQ_ASSERT_KNOWN(RateValidKnown, rate_wr_valid_o)
  `DTQ_COVER(LoadWaitsOnBusyBank, state_q == LoaderWait && bank_busy_i[target_q])
  `DTQ_COVER(LoadRefused, load_refused_o)
  `DTQ_COVER(AcceptDuringSwap, accept && swap_i)
  `DTQ_COVER(JointLoadDone, load_finish_o && (result == LoadOk) && joint_q)

endmodule
