// =============================================================================
// dtq_coef_reader.sv : CG reader of one lane, two slot walkers
// =============================================================================

`include "dtq_assert.svh"

module dtq_coef_reader
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read request from the lane
    input  logic        rd_req_valid_i,
    output logic        rd_req_ready_o,
    input  dtq_rd_req_t rd_req_i,

    // Page table
    input logic [NumJobs-1:0][MaxJobPages-1:0][PageW-1:0] page_table_i,

    // Written blocks and the held tiles of the latest block
    input logic [      NumJobs-1:0] written_i,
    input logic                     top_valid_i,
    input logic [       JobIdW-1:0] top_job_i,
    input logic [        TileW-1:0] top_tile_i,
    input logic [JointRhoTileW-1:0] top_rho_i,
    input logic                     first_valid_i,
    input logic [       JobIdW-1:0] first_job_i,
    input logic [        TileW-1:0] first_tile_i,
    input logic [JointRhoTileW-1:0] first_rho_i,

    // SRAM read
    output logic                     bank_valid_o,
    output logic [    CoefBankW-1:0] bank_o,
    output logic [     CoefRowW-1:0] row_o,
    input  logic                     bank_grant_i,
    input  logic                     bank_resp_valid_i,
    input  logic [        TileW-1:0] bank_resp_tile_i,
    input  logic [       SumSqW-1:0] bank_resp_sumsq_i,
    input  logic [JointRhoTileW-1:0] bank_resp_rho_i,

    // Tiles per slot
    output logic      [NumSlots-1:0] tile_valid_o,
    input  logic      [NumSlots-1:0] tile_ready_i,
    output dtq_tile_t [NumSlots-1:0] tile_o,

    // Page return
    output logic              free_valid_o,
    output logic [JobIdW-1:0] free_job_o,
    input  logic              free_ready_i
);

  logic                               alive_q;
  logic [NumSlots-1:0]                idle;
  logic [NumSlots-1:0]                start;
  logic [NumSlots-1:0]                rd_valid;
  logic [NumSlots-1:0][CoefBankW-1:0] rd_bank;
  logic [NumSlots-1:0][ CoefRowW-1:0] rd_row;
  logic [NumSlots-1:0]                rd_grant;
  logic [NumSlots-1:0]                resp_valid;
  logic [NumSlots-1:0]                free_valid;
  logic [NumSlots-1:0][   JobIdW-1:0] free_job;
  logic [NumSlots-1:0]                free_ready;

  // ---------------------------------------------------------------------------
  // Request accept
  // ---------------------------------------------------------------------------
  // Ready follows valid so that an idle request payload never reaches it
  assign rd_req_ready_o = alive_q && rd_req_valid_i && idle[rd_req_i.slot];

  always_comb begin
    start                = '0;
    start[rd_req_i.slot] = rd_req_valid_i && rd_req_ready_o;
  end

  // ---------------------------------------------------------------------------
  // Slot selection
  // ---------------------------------------------------------------------------
  logic bank_prefer_q;
  logic bank_sel;
  logic bank_resp_slot_q;

  // Round robin between the slots for the SRAM
  assign bank_sel     = (rd_valid[1] && (bank_prefer_q || !rd_valid[0]));

  assign bank_valid_o = |rd_valid;
  assign bank_o       = rd_bank[bank_sel];
  assign row_o        = rd_row[bank_sel];

  always_comb begin
    rd_grant           = '0;
    rd_grant[bank_sel] = bank_grant_i;
  end

  // Free requests, slot 0 first
  assign free_valid_o = |free_valid;
  assign free_job_o   = free_valid[0] ? free_job[0] : free_job[1];
  assign free_ready   = {free_ready_i && !free_valid[0], free_ready_i && free_valid[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q          <= 1'b0;
      bank_prefer_q    <= 1'b0;
      bank_resp_slot_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (bank_grant_i) begin
        bank_prefer_q    <= !bank_sel;
        bank_resp_slot_q <= bank_sel;
      end
    end
  end

  always_comb begin
    resp_valid                   = '0;
    resp_valid[bank_resp_slot_q] = bank_resp_valid_i;
  end

  // ---------------------------------------------------------------------------
  // Slot walkers
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    dtq_coef_walker u_walker (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (start[s]),
        .req_i        (rd_req_i),
        .pages_i      (page_table_i[rd_req_i.job]),
        .written_i    (written_i),
        .top_valid_i  (top_valid_i),
        .top_job_i    (top_job_i),
        .top_tile_i   (top_tile_i),
        .top_rho_i    (top_rho_i),
        .first_valid_i(first_valid_i),
        .first_job_i  (first_job_i),
        .first_tile_i (first_tile_i),
        .first_rho_i  (first_rho_i),
        .idle_o       (idle[s]),
        .rd_valid_o   (rd_valid[s]),
        .rd_bank_o    (rd_bank[s]),
        .rd_row_o     (rd_row[s]),
        .rd_grant_i   (rd_grant[s]),
        .resp_valid_i (resp_valid[s]),
        .resp_tile_i  (bank_resp_tile_i),
        .resp_sumsq_i (bank_resp_sumsq_i),
        .resp_rho_i   (bank_resp_rho_i),
        .tile_valid_o (tile_valid_o[s]),
        .tile_ready_i (tile_ready_i[s]),
        .tile_o       (tile_o[s]),
        .free_valid_o (free_valid[s]),
        .free_job_o   (free_job[s]),
        .free_ready_i (free_ready[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_HANDSHAKE(RdReqHandshake, rd_req_valid_i, rd_req_ready_o, rd_req_i)
  `DTQ_ASSERT(GrantOnRequest, bank_grant_i |-> bank_valid_o)
  `DTQ_ASSERT_KNOWN(ReqReadyKnown, rd_req_ready_o)
  `DTQ_COVER(BothSlotsRead, rd_valid == 2'b11)

endmodule
