// =============================================================================
// dtq_coef_buf.sv : coefficient buffer, page list and CG readers
// =============================================================================

`include "dtq_assert.svh"

module dtq_coef_buf
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Coefficient stream
    input  logic             coef_tvalid_i,
    output logic             coef_tready_o,
    input  logic [AxisW-1:0] coef_tdata_i,
    input  logic [ TagW-1:0] coef_tid_i,
    input  logic             coef_tlast_i,
    input  logic             coef_tuser_i,

    // Blocks from the job queue
    input  logic                        blk_job_valid_i,
    input  dtq_blk_job_t                blk_job_i,
    output logic                        blk_start_valid_o,
    output logic           [JobIdW-1:0] blk_start_job_o,
    output logic                        blk_done_valid_o,
    output logic           [JobIdW-1:0] blk_done_job_o,
    output logic                        blk_done_len_err_o,
    output dtq_blk_info_t               blk_done_info_o,
    output dtq_blk_joint_t              blk_done_joint_o,

    // Page credits and cancel free
    output logic                  pages_freed_valid_o,
    output logic [PageCountW-1:0] pages_freed_count_o,
    input  logic                  cancel_free_valid_i,
    input  logic [    JobIdW-1:0] cancel_free_job_i,

    // Lane read requests
    input  logic        [NumLanes-1:0] rd_req_valid_i,
    output logic        [NumLanes-1:0] rd_req_ready_o,
    input  dtq_rd_req_t [NumLanes-1:0] rd_req_i,

    // Tiles per lane slot
    output logic      [NumLaneSlots-1:0] tile_valid_o,
    input  logic      [NumLaneSlots-1:0] tile_ready_i,
    output dtq_tile_t [NumLaneSlots-1:0] tile_o,

    // Events
    output logic tid_mismatch_o,
    output logic len_error_o
);

  // ---------------------------------------------------------------------------
  // Writer and page list
  // ---------------------------------------------------------------------------
  logic                                                 spare_valid;
  logic [        PageW-1:0]                             spare_page;
  logic                                                 take;
  logic [       JobIdW-1:0]                             take_job;
  logic [              1:0]                             take_index;
  logic                                                 end_valid;
  logic [       JobIdW-1:0]                             end_job;
  logic                                                 end_hold;
  logic [              2:0]                             end_credits;
  logic [  MaxJobPages-1:0]                             end_free;
  logic [  MaxJobPages-1:0][      PageW-1:0]            end_pages;
  logic                                                 wr_valid;
  logic [    CoefBankW-1:0]                             wr_bank;
  logic [     CoefRowW-1:0]                             wr_row;
  logic [        TileW-1:0]                             wr_tile;
  logic [       SumSqW-1:0]                             wr_sumsq;
  logic [JointRhoTileW-1:0]                             wr_rho;
  logic [     NumLanes-1:0]                             free_valid;
  logic [     NumLanes-1:0][     JobIdW-1:0]            free_job;
  logic [     NumLanes-1:0]                             free_ready;
  logic [      NumJobs-1:0][MaxJobPages-1:0][PageW-1:0] page_table;
  logic                                                 last_tile_valid;
  logic [       JobIdW-1:0]                             last_tile_job;
  logic [        TileW-1:0]                             last_tile;
  logic [JointRhoTileW-1:0]                             last_tile_rho;
  logic                                                 first_tile_valid;
  logic [       JobIdW-1:0]                             first_tile_job;
  logic [        TileW-1:0]                             first_tile;
  logic [JointRhoTileW-1:0]                             first_tile_rho;
  logic                                                 written_valid;
  logic [       JobIdW-1:0]                             written_job;

  dtq_coef_writer u_writer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .coef_tvalid_i      (coef_tvalid_i),
      .coef_tready_o      (coef_tready_o),
      .coef_tdata_i       (coef_tdata_i),
      .coef_tid_i         (coef_tid_i),
      .coef_tlast_i       (coef_tlast_i),
      .coef_tuser_i       (coef_tuser_i),
      .blk_job_valid_i    (blk_job_valid_i),
      .blk_job_i          (blk_job_i),
      .cancel_free_valid_i(cancel_free_valid_i),
      .cancel_free_job_i  (cancel_free_job_i),
      .spare_valid_i      (spare_valid),
      .spare_page_i       (spare_page),
      .take_o             (take),
      .take_job_o         (take_job),
      .take_index_o       (take_index),
      .end_valid_o        (end_valid),
      .end_job_o          (end_job),
      .end_hold_o         (end_hold),
      .end_credits_o      (end_credits),
      .end_free_o         (end_free),
      .end_pages_o        (end_pages),
      .wr_valid_o         (wr_valid),
      .wr_bank_o          (wr_bank),
      .wr_row_o           (wr_row),
      .wr_tile_o          (wr_tile),
      .wr_sumsq_o         (wr_sumsq),
      .wr_rho_o           (wr_rho),
      .blk_start_valid_o  (blk_start_valid_o),
      .blk_start_job_o    (blk_start_job_o),
      .last_tile_valid_o  (last_tile_valid),
      .last_tile_job_o    (last_tile_job),
      .last_tile_o        (last_tile),
      .last_tile_rho_o    (last_tile_rho),
      .first_tile_valid_o (first_tile_valid),
      .first_tile_job_o   (first_tile_job),
      .first_tile_o       (first_tile),
      .first_tile_rho_o   (first_tile_rho),
      .written_valid_o    (written_valid),
      .written_job_o      (written_job),
      .blk_done_valid_o   (blk_done_valid_o),
      .blk_done_job_o     (blk_done_job_o),
      .blk_done_len_err_o (blk_done_len_err_o),
      .blk_done_info_o    (blk_done_info_o),
      .blk_done_joint_o   (blk_done_joint_o),
      .tid_mismatch_o     (tid_mismatch_o),
      .len_error_o        (len_error_o)
  );

  dtq_coef_pages u_pages (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .spare_valid_o      (spare_valid),
      .spare_page_o       (spare_page),
      .take_i             (take),
      .take_job_i         (take_job),
      .take_index_i       (take_index),
      .end_valid_i        (end_valid),
      .end_job_i          (end_job),
      .end_hold_i         (end_hold),
      .end_credits_i      (end_credits),
      .end_free_i         (end_free),
      .end_pages_i        (end_pages),
      .cancel_free_valid_i(cancel_free_valid_i),
      .cancel_free_job_i  (cancel_free_job_i),
      .rd_free_valid_i    (free_valid),
      .rd_free_job_i      (free_job),
      .rd_free_ready_o    (free_ready),
      .page_table_o       (page_table),
      .pages_freed_valid_o(pages_freed_valid_o),
      .pages_freed_count_o(pages_freed_count_o)
  );

  // ---------------------------------------------------------------------------
  // Written blocks and the held tiles
  // ---------------------------------------------------------------------------
  // A block is reported before its last tile reaches the SRAM, so a walker
  // reads nothing until its job's written bit is set. The top and first
  // tiles of the latest whole block are kept here, so the first tile of a
  // dense block, reverse or forward, can go to its lane without the SRAM
  // round trip.
  logic [      NumJobs-1:0] written_q;
  logic                     top_valid_q;
  logic [       JobIdW-1:0] top_job_q;
  logic [        TileW-1:0] top_tile_q;
  logic [JointRhoTileW-1:0] top_rho_q;
  logic                     first_valid_q;
  logic [       JobIdW-1:0] first_job_q;
  logic [        TileW-1:0] first_tile_q;
  logic [JointRhoTileW-1:0] first_rho_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q     <= '0;
      top_valid_q   <= 1'b0;
      top_job_q     <= '0;
      first_valid_q <= 1'b0;
      first_job_q   <= '0;
    end else begin
      if (blk_start_valid_o) begin
        written_q[blk_start_job_o] <= 1'b0;
      end
      if (written_valid) begin
        written_q[written_job] <= 1'b1;
      end
      if (last_tile_valid) begin
        top_valid_q <= 1'b1;
        top_job_q   <= last_tile_job;
      end
      if (first_tile_valid) begin
        first_valid_q <= 1'b1;
        first_job_q   <= first_tile_job;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_tile_valid) begin
      top_tile_q <= last_tile;
      top_rho_q  <= last_tile_rho;
    end
    if (first_tile_valid) begin
      first_tile_q <= first_tile;
      first_rho_q  <= first_tile_rho;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank arbitration
  // ---------------------------------------------------------------------------
  // The writer owns its bank in every cycle it stores a tile. The readers
  // share each bank's other cycles in round robin.
  logic [ NumLanes-1:0]                    rd_valid;
  logic [ NumLanes-1:0][    CoefBankW-1:0] rd_bank;
  logic [ NumLanes-1:0][     CoefRowW-1:0] rd_row;
  logic [ NumLanes-1:0]                    rd_grant;
  logic [CoefBanks-1:0]                    bank_grant;
  logic [CoefBanks-1:0][        LaneW-1:0] bank_sel;
  logic [CoefBanks-1:0][        LaneW-1:0] bank_rr_q;
  logic [CoefBanks-1:0]                    resp_valid_q;
  logic [CoefBanks-1:0][        LaneW-1:0] resp_lane_q;
  logic [CoefBanks-1:0][        TileW-1:0] bank_tile;
  logic [CoefBanks-1:0][       SumSqW-1:0] bank_sumsq;
  logic [CoefBanks-1:0][JointRhoTileW-1:0] bank_rho;

  always_comb begin
    bank_grant = '0;
    bank_sel   = '0;
    for (int b = 0; b < CoefBanks; b++) begin
      if (!(wr_valid && (32'(wr_bank) == b))) begin
        for (int k = NumLanes - 1; k >= 0; k--) begin
          if (rd_valid[k] && (32'(rd_bank[k]) == b) && (32'(k) > 32'(bank_rr_q[b]))) begin
            bank_grant[b] = 1'b1;
            bank_sel[b]   = LaneW'(k);
          end
        end
        if (!bank_grant[b]) begin
          for (int k = NumLanes - 1; k >= 0; k--) begin
            if (rd_valid[k] && (32'(rd_bank[k]) == b)) begin
              bank_grant[b] = 1'b1;
              bank_sel[b]   = LaneW'(k);
            end
          end
        end
      end
    end
  end

  always_comb begin
    rd_grant = '0;
    for (int b = 0; b < CoefBanks; b++) begin
      if (bank_grant[b]) begin
        rd_grant[bank_sel[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_rr_q    <= '0;
      resp_valid_q <= '0;
      resp_lane_q  <= '0;
    end else begin
      resp_valid_q <= bank_grant;
      resp_lane_q  <= bank_sel;
      for (int b = 0; b < CoefBanks; b++) begin
        if (bank_grant[b]) begin
          bank_rr_q[b] <= bank_sel[b];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < CoefBanks; b++) begin : g_bank
    logic                wr_here;
    logic                req;
    logic [CoefRowW-1:0] addr;

    assign wr_here = wr_valid && (32'(wr_bank) == b);
    assign req     = wr_here || bank_grant[b];
    assign addr    = wr_here ? wr_row : rd_row[bank_sel[b]];

    dtq_ram_1rw #(
        .Depth(CoefRows),
        .Width(TileW)
    ) u_tiles (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (wr_here),
        .addr_i (addr),
        .wdata_i(wr_tile),
        .rdata_o(bank_tile[b])
    );

    dtq_ram_1rw #(
        .Depth(CoefRows),
        .Width(SumSqW)
    ) u_sumsq (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (wr_here),
        .addr_i (addr),
        .wdata_i(wr_sumsq),
        .rdata_o(bank_sumsq[b])
    );

    // Joint remainders of the tile, zero for an ordinary tile
    dtq_ram_1rw #(
        .Depth(CoefRows),
        .Width(JointRhoTileW)
    ) u_rho (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (wr_here),
        .addr_i (addr),
        .wdata_i(wr_rho),
        .rdata_o(bank_rho[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Readers
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < NumLanes; l++) begin : g_reader
    logic                     resp_valid;
    logic [        TileW-1:0] resp_tile;
    logic [       SumSqW-1:0] resp_sumsq;
    logic [JointRhoTileW-1:0] resp_rho;

    always_comb begin
      resp_valid = 1'b0;
      resp_tile  = '0;
      resp_sumsq = '0;
      resp_rho   = '0;
      for (int b = 0; b < CoefBanks; b++) begin
        if (resp_valid_q[b] && (32'(resp_lane_q[b]) == l)) begin
          resp_valid = 1'b1;
          resp_tile  = bank_tile[b];
          resp_sumsq = bank_sumsq[b];
          resp_rho   = bank_rho[b];
        end
      end
    end

    dtq_coef_reader u_reader (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .rd_req_valid_i   (rd_req_valid_i[l]),
        .rd_req_ready_o   (rd_req_ready_o[l]),
        .rd_req_i         (rd_req_i[l]),
        .page_table_i     (page_table),
        .written_i        (written_q),
        .top_valid_i      (top_valid_q),
        .top_job_i        (top_job_q),
        .top_tile_i       (top_tile_q),
        .top_rho_i        (top_rho_q),
        .first_valid_i    (first_valid_q),
        .first_job_i      (first_job_q),
        .first_tile_i     (first_tile_q),
        .first_rho_i      (first_rho_q),
        .bank_valid_o     (rd_valid[l]),
        .bank_o           (rd_bank[l]),
        .row_o            (rd_row[l]),
        .bank_grant_i     (rd_grant[l]),
        .bank_resp_valid_i(resp_valid),
        .bank_resp_tile_i (resp_tile),
        .bank_resp_sumsq_i(resp_sumsq),
        .bank_resp_rho_i  (resp_rho),
        .tile_valid_o     (tile_valid_o[NumSlots*l+:NumSlots]),
        .tile_ready_i     (tile_ready_i[NumSlots*l+:NumSlots]),
        .tile_o           (tile_o[NumSlots*l+:NumSlots]),
        .free_valid_o     (free_valid[l]),
        .free_job_o       (free_job[l]),
        .free_ready_i     (free_ready[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(OneGrantPerReader, $countones(rd_grant) == $countones(bank_grant))
  `DTQ_ASSERT(WrittenAfterStart,
              written_valid && blk_start_valid_o |-> written_job != blk_start_job_o)

`ifndef SYNTHESIS
  // Blocks that ended with a length error are never read
  logic [NumJobs-1:0] len_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_err_q <= '0;
    end else begin
      if (blk_start_valid_o) begin
        len_err_q[blk_start_job_o] <= 1'b0;
      end
      if (blk_done_valid_o && blk_done_len_err_o) begin
        len_err_q[blk_done_job_o] <= 1'b1;
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_len_err_assert
    `DTQ_ASSERT(NoReadOfLengthError,
                rd_req_valid_i[l] && rd_req_ready_o[l] |-> !len_err_q[rd_req_i[l].job])
  end
`endif
  // A held first tile serves only the block it came from
  for (genvar l = 0; l < NumLanes; l++) begin : g_first_assert
    `DTQ_ASSERT(FirstTileOfItsBlock,
                blk_start_valid_o && first_valid_q && (blk_start_job_o == first_job_q)
                |=> !(rd_req_valid_i[l] && rd_req_ready_o[l] && rd_req_i[l].hdr.ts
                      && rd_req_i[l].info.any_sig && (rd_req_i[l].job == first_job_q))
                    until first_tile_valid)
  end
  `DTQ_ASSERT(FirstTileValid, first_tile_valid |=> first_valid_q)
  `DTQ_ASSERT(FirstTileJob, first_tile_valid |=> first_job_q == $past(first_tile_job))
  `DTQ_ASSERT(FirstTileData, first_tile_valid |=> first_tile_q == $past(first_tile))
  `DTQ_ASSERT(FirstRhoData, first_tile_valid |=> first_rho_q == $past(first_tile_rho))
  `DTQ_ASSERT(TopRhoData, last_tile_valid |=> top_rho_q == $past(last_tile_rho))
  `DTQ_ASSERT_KNOWN(TreadyKnown, coef_tready_o)
  `DTQ_ASSERT_KNOWN(RdReadyKnown, rd_req_ready_o)
  `DTQ_ASSERT_KNOWN(TileValidKnown, tile_valid_o)
  `DTQ_COVER(ReaderBlockedByWriter, wr_valid && (rd_valid != '0) && (rd_grant == '0))

endmodule
