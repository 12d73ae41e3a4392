// =============================================================================
// dtq_surv_fv.sv : proof harness of the survivor page pool
// =============================================================================

module dtq_surv_fv
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [ NumSlots-1:0][1:0]                alloc_req_i,
    input logic [ NumSlots-1:0][1:0][BlkPagesW-1:0] alloc_count_i,
    input logic                                     wr_valid_i,
    input logic                                     wr_slot_i,
    input logic                                     wr_parity_i,
    input logic                                     wr_last_i,
    input logic [ NumSlots-1:0][1:0]                entry_release_i,
    input logic [ NumSlots-1:0][1:0]                entry_abandon_i,
    input logic                                     rd_valid_i,
    input logic [SurvPageW-1:0]                     rd_page_i,
    input logic [ SurvRowW-2:0]                     rd_pair_i,
    input logic                                     free_valid_i,
    input logic [SurvPages-1:0]                     free_mask_i,
    input logic                                     idle_i
);

  localparam int unsigned NumEntries = NumSlots * 2;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic          [   NumSlots-1:0][1:0]                                 alloc_gnt;
  logic          [   NumSlots-1:0][1:0][MaxJobPages-1:0][SurvPageW-1:0] entry_pages;
  dtq_surv_rec_t [TbBeatItems-1:0]                                      rd_data;
  logic          [  SurvPages-1:0]                                      free_pages;

  dtq_survivor_mem u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_req_i    (alloc_req_i),
      .alloc_count_i  (alloc_count_i),
      .alloc_gnt_o    (alloc_gnt),
      .entry_pages_o  (entry_pages),
      .wr_valid_i     (wr_valid_i),
      .wr_slot_i      (wr_slot_i),
      .wr_parity_i    (wr_parity_i),
      .wr_last_i      (wr_last_i),
      .wr_rec_i       ('0),
      .entry_release_i(entry_release_i),
      .entry_abandon_i(entry_abandon_i),
      .rd_valid_i     (rd_valid_i),
      .rd_page_i      (rd_page_i),
      .rd_pair_i      (rd_pair_i),
      .rd_data_o      (rd_data),
      .free_valid_i   (free_valid_i),
      .free_mask_i    (free_mask_i),
      .idle_i         (idle_i),
      .free_pages_o   (free_pages)
  );

  dtq_surv_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_req_i    (alloc_req_i),
      .alloc_count_i  (alloc_count_i),
      .alloc_gnt_o    (alloc_gnt),
      .entry_pages_o  (entry_pages),
      .wr_valid_i     (wr_valid_i),
      .wr_slot_i      (wr_slot_i),
      .wr_parity_i    (wr_parity_i),
      .entry_release_i(entry_release_i),
      .entry_abandon_i(entry_abandon_i),
      .rd_valid_i     (rd_valid_i),
      .rd_page_i      (rd_page_i),
      .free_valid_i   (free_valid_i),
      .free_mask_i    (free_mask_i),
      .free_pages_o   (free_pages)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================
  // Lane slot: an entry asks for 1 to 4 pages only while it holds none, and is
  // released or abandoned, never both, outside the cycle of its grant.
  // Loop: an entry does not write in the cycle it is released.
  // Traceback: frees only pages owed to it, decides a read only of a page
  // owed to it or handed over in that cycle, and does not free that page in
  // the cycle of the decision.
  logic [NumEntries-1:0] holds;
  logic [NumEntries-1:0] count_ok;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      holds[e] = (u_check.writing[e] != '0);
      count_ok[e] = (alloc_count_i[e/2][e%2] != '0)
                 && (32'(alloc_count_i[e/2][e%2]) <= MaxJobPages);
    end
  end

  AllocFromEmpty :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_req_i & (holds | ~count_ok)) == '0);
  ReleaseOrAbandon :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_release_i & entry_abandon_i) == '0);
  NoLeaveOnGrant :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      ((entry_release_i | entry_abandon_i) & alloc_gnt) == '0);
  WriteNotReleased :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(wr_valid_i && entry_release_i[wr_slot_i][wr_parity_i]));
  FreeOwed :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !free_valid_i || ((free_mask_i & ~u_check.owed_q) == '0));
  ReadOwed :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !rd_valid_i || u_check.rd_owed);
  ReadPageKept :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(rd_valid_i && free_valid_i && free_mask_i[rd_page_i]));

  // ===========================================================================
  // Reachability
  // ===========================================================================
  CoverPoolEmpty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (free_pages == '0) && (u_check.owed_q != '0));
  CoverAbandonWriting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_abandon_i != '0) && ((entry_abandon_i & holds) == entry_abandon_i) && (u_check.owed_q != '0));
  CoverFreeAtLastRead :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.rd_take_q && free_valid_i && free_mask_i[u_check.rd_take_page_q]);
  CoverLandAtRelease :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.land_q && (u_check.land_pages_q != '0)
      && entry_release_i[u_check.land_entry_q[1]][u_check.land_entry_q[0]]);
  CoverLandAtRegrant :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.land_q && ((u_check.land_pages_q & free_pages) != '0) && (alloc_gnt != '0));
  CoverReuse :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_gnt != '0) && free_valid_i && (free_mask_i != '0));

endmodule
