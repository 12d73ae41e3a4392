// =============================================================================
// dtq_table_store.sv : two table banks with their read ports
// =============================================================================

`include "dtq_assert.svh"

module dtq_table_store
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Writes from the loader
    input logic        tbl_wr_valid_i,
    input dtq_tbl_wr_t tbl_wr_i,

    // Chroma QP read
    input  logic              cqp_rd_en_i,
    input  logic              cqp_rd_bank_i,
    input  logic              cqp_rd_comp_i,
    input  logic        [6:0] cqp_rd_idx_i,
    output logic signed [6:0] cqp_rd_data_o,
    output logic signed [6:0] cqp_rd_joint_data_o,

    // Lambda read
    input  logic        lam_rd_en_i,
    input  logic        lam_rd_bank_i,
    input  logic [ 6:0] lam_rd_idx_i,
    output logic [63:0] lam_rd_data_o,

    // Scaling list read, one list per cycle
    input  logic                    sl_rd_en_i,
    input  logic                    sl_rd_bank_i,
    input  logic              [4:0] sl_rd_id_i,
    output dtq_scaling_list_t       sl_rd_list_o,

    // Flop outputs
    output logic              [WeightW-1:0] sl_min_o      [NumBanks][NumScalingLists],
    output dtq_slice_params_t               slice_params_o[NumBanks]
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned NumQpEntries = 76;
  localparam int unsigned NumChromaTables = 3;
  localparam int unsigned TableW = $clog2(NumChromaTables);
  localparam logic [TableW-1:0] JointTable = TableW'(2);
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned ChromaBeats = 5;
  localparam int unsigned LambdaRows = NumQpEntries / 2;
  localparam int unsigned ListWords = ListEntries * WeightW / AxiDataW;
  localparam int unsigned ScalingRows = NumScalingLists * ListWords;
  localparam int unsigned ListAddrW = $clog2(NumBanks * NumScalingLists);
  localparam int unsigned HalfW = AxiDataW / 2;
  localparam int unsigned QpOffsetW = 5;
  localparam int unsigned CbcrOffsetLsb = 104;

  logic wr_params;
  logic wr_lambda;
  logic wr_chroma;
  logic wr_scaling;
  logic wr_dc;
  logic wr_min;

  assign wr_params  = tbl_wr_valid_i && (tbl_wr_i.sec == TblSecParams);
  assign wr_lambda  = tbl_wr_valid_i && (tbl_wr_i.sec == TblSecLambda);
  assign wr_chroma  = tbl_wr_valid_i && (tbl_wr_i.sec == TblSecChroma);
  assign wr_scaling = tbl_wr_valid_i && (tbl_wr_i.sec == TblSecScaling);
  assign wr_dc      = tbl_wr_valid_i && (tbl_wr_i.sec == TblSecDc);
  assign wr_min     = tbl_wr_valid_i && (tbl_wr_i.sec == TblSecMin);

  // ---------------------------------------------------------------------------
  // Slice parameters
  // ---------------------------------------------------------------------------
  dtq_slice_params_t slice_params_q[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_params
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slice_params_q[b] <= '0;
      end else if (wr_params && (tbl_wr_i.bank == 1'(b))) begin
        slice_params_q[b].bit_depth      <= tbl_wr_i.data[3:0];
        slice_params_q[b].cb_qp_offset   <= tbl_wr_i.data[36:32];
        slice_params_q[b].cr_qp_offset   <= tbl_wr_i.data[68:64];
        slice_params_q[b].ts_min_qp      <= tbl_wr_i.data[102:96];
        slice_params_q[b].cbcr_qp_offset <= tbl_wr_i.data[CbcrOffsetLsb+:QpOffsetW];
      end
    end
  end

  assign slice_params_o = slice_params_q;

  // ---------------------------------------------------------------------------
  // Chroma QP tables: Cb, Cr and CbCr
  // ---------------------------------------------------------------------------
  logic signed [       6:0] cqp_q          [NumBanks][NumChromaTables][NumQpEntries];
  logic signed [       6:0] cqp_rd_q;
  logic signed [       6:0] cqp_joint_rd_q;
  logic        [TableW-1:0] cqp_rd_table;

  assign cqp_rd_table = TableW'(cqp_rd_comp_i);

  for (genvar b = 0; b < NumBanks; b++) begin : g_cqp_bank
    for (genvar c = 0; c < NumChromaTables; c++) begin : g_cqp_comp
      for (genvar e = 0; e < NumQpEntries; e++) begin : g_cqp_entry
        localparam int unsigned Beat = c * ChromaBeats + e / BeatBytes;
        localparam int unsigned Byte = e % BeatBytes;

        always_ff @(posedge clk_i) begin
          if (wr_chroma && (tbl_wr_i.bank == 1'(b)) && (tbl_wr_i.index == TblIndexW'(Beat))) begin
            cqp_q[b][c][e] <= tbl_wr_i.data[8*Byte+:7];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cqp_rd_q       <= '0;
      cqp_joint_rd_q <= '0;
    end else if (cqp_rd_en_i && (32'(cqp_rd_idx_i) < NumQpEntries)) begin
      cqp_rd_q       <= cqp_q[cqp_rd_bank_i][cqp_rd_table][cqp_rd_idx_i];
      cqp_joint_rd_q <= cqp_q[cqp_rd_bank_i][JointTable][cqp_rd_idx_i];
    end
  end

  assign cqp_rd_data_o       = cqp_rd_q;
  assign cqp_rd_joint_data_o = cqp_joint_rd_q;

  // ---------------------------------------------------------------------------
  // DC values and smallest weights
  // ---------------------------------------------------------------------------
  logic [WeightW-1:0] sl_dc_q [NumBanks][NumScalingLists];
  logic [WeightW-1:0] sl_min_q[NumBanks][NumScalingLists];

  for (genvar b = 0; b < NumBanks; b++) begin : g_dc_bank
    for (genvar s = 0; s < NumScalingLists; s++) begin : g_dc_list
      localparam int unsigned Beat = s / BeatBytes;
      localparam int unsigned Byte = s % BeatBytes;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sl_dc_q[b][s]  <= '0;
          sl_min_q[b][s] <= '0;
        end else if (tbl_wr_i.bank == 1'(b) && (tbl_wr_i.index == TblIndexW'(Beat))) begin
          if (wr_dc) begin
            sl_dc_q[b][s] <= tbl_wr_i.data[8*Byte+:WeightW];
          end
          if (wr_min) begin
            sl_min_q[b][s] <= tbl_wr_i.data[8*Byte+:WeightW];
          end
        end
      end
    end
  end

  assign sl_min_o = sl_min_q;

  // ---------------------------------------------------------------------------
  // Lambda RAMs, two entries per word
  // ---------------------------------------------------------------------------
  logic [AxiDataW-1:0] lam_word   [NumBanks];
  logic                lam_bank_q;
  logic                lam_half_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_ram_bank
    dtq_ram_1r1w #(
        .Depth(LambdaRows),
        .Width(AxiDataW)
    ) u_lambda_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_lambda && (tbl_wr_i.bank == 1'(b))),
        .waddr_i(tbl_wr_i.index[5:0]),
        .wdata_i(tbl_wr_i.data),
        .re_i   (lam_rd_en_i && (lam_rd_bank_i == 1'(b))),
        .raddr_i(lam_rd_idx_i[6:1]),
        .rdata_o(lam_word[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lam_bank_q <= 1'b0;
      lam_half_q <= 1'b0;
    end else if (lam_rd_en_i) begin
      lam_bank_q <= lam_rd_bank_i;
      lam_half_q <= lam_rd_idx_i[0];
    end
  end

  assign lam_rd_data_o = lam_half_q ? lam_word[lam_bank_q][AxiDataW-1:HalfW]
                                    : lam_word[lam_bank_q][HalfW-1:0];

  // ---------------------------------------------------------------------------
  // Scaling list RAMs, one per word of a list
  // ---------------------------------------------------------------------------
  // The loader writes word 4 * id + k of a bank's list section, which lands in
  // RAM k at address {id, bank}, so one read returns all four words of a list.
  // The bank is the low address bit to keep the 56 entries contiguous.
  logic [ListAddrW-1:0]               sl_waddr;
  logic [ListAddrW-1:0]               sl_raddr;
  logic [ListWords-1:0][AxiDataW-1:0] sl_words;
  logic [  WeightW-1:0]               sl_dc_rd_q;

  assign sl_waddr = ListAddrW'({tbl_wr_i.index[TblIndexW-1:2], tbl_wr_i.bank});
  assign sl_raddr = ListAddrW'({sl_rd_id_i, sl_rd_bank_i});

  for (genvar k = 0; k < ListWords; k++) begin : g_list_word
    dtq_ram_1r1w #(
        .Depth(NumBanks * NumScalingLists),
        .Width(AxiDataW)
    ) u_scaling_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_scaling && (tbl_wr_i.index[1:0] == 2'(k))),
        .waddr_i(sl_waddr),
        .wdata_i(tbl_wr_i.data),
        .re_i   (sl_rd_en_i),
        .raddr_i(sl_raddr),
        .rdata_o(sl_words[k])
    );
  end

  // DC value registered beside the RAM read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sl_dc_rd_q <= '0;
    end else if (sl_rd_en_i && (32'(sl_rd_id_i) < NumScalingLists)) begin
      sl_dc_rd_q <= sl_dc_q[sl_rd_bank_i][sl_rd_id_i];
    end
  end

  assign sl_rd_list_o.dc     = sl_dc_rd_q;
  assign sl_rd_list_o.weight = sl_words;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(LambdaIndexInRange, lam_rd_en_i |-> (32'(lam_rd_idx_i) < NumQpEntries))
  `DTQ_ASSERT(ChromaIndexInRange, cqp_rd_en_i |-> (32'(cqp_rd_idx_i) < NumQpEntries))
  `DTQ_ASSERT(ScalingIdInRange, sl_rd_en_i |-> (32'(sl_rd_id_i) < NumScalingLists))
  `DTQ_ASSERT(WriteIndexInRange, tbl_wr_valid_i |-> (32'(tbl_wr_i.index) < ScalingRows))
  `DTQ_ASSERT_KNOWN(ReadEnablesKnown, {cqp_rd_en_i, lam_rd_en_i, sl_rd_en_i})
  `DTQ_ASSERT_KNOWN(WriteValidKnown, tbl_wr_valid_i)

endmodule
