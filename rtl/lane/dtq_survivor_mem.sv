// =============================================================================
// dtq_survivor_mem.sv : survivor page pool, free list and RAM
// =============================================================================

`include "dtq_assert.svh"

module dtq_survivor_mem
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Page allocation at block start
    input  logic [NumSlots-1:0]                                 alloc_req_i,
    input  logic [NumSlots-1:0][  BlkPagesW-1:0]                alloc_count_i,
    output logic [NumSlots-1:0]                                 alloc_gnt_o,
    output logic [NumSlots-1:0][MaxJobPages-1:0][SurvPageW-1:0] slot_pages_o,

    // Stage writes from the loop
    input logic          wr_valid_i,
    input logic          wr_slot_i,
    input logic          wr_last_i,
    input dtq_surv_rec_t wr_rec_i,

    // Block handed to traceback, or abandoned in the loop
    input logic [NumSlots-1:0] slot_release_i,
    input logic [NumSlots-1:0] slot_abandon_i,

    // Traceback reads
    input  logic                              rd_valid_i,
    input  logic          [    SurvPageW-1:0] rd_page_i,
    input  logic          [     SurvRowW-1:0] rd_row_i,
    output dtq_surv_rec_t [SurvRowStages-1:0] rd_data_o,

    // Pages returned by traceback
    input logic                 free_valid_i,
    input logic [SurvPages-1:0] free_mask_i,

    // Lane idle, for the leak check
    input  logic                 idle_i,
    output logic [SurvPages-1:0] free_pages_o
);

  localparam int unsigned FreeCountW = $clog2(SurvPages + 1);

  // ---------------------------------------------------------------------------
  // Page ownership
  // ---------------------------------------------------------------------------
  logic [  SurvPages-1:0]                                 free_q;
  logic [  SurvPages-1:0]                                 free_d;
  logic [   NumSlots-1:0][  SurvPages-1:0]                writing_q;
  logic [  SurvPages-1:0]                                 owed_q;
  logic [   NumSlots-1:0][MaxJobPages-1:0][SurvPageW-1:0] pages_q;
  logic [ FreeCountW-1:0]                                 free_count;
  logic                                                   gnt_slot;
  logic                                                   gnt_valid;
  logic [MaxJobPages-1:0][  SurvPageW-1:0]                pick;
  logic [  SurvPages-1:0]                                 pick_mask;

  always_comb begin
    free_count = '0;
    for (int p = 0; p < SurvPages; p++) begin
      free_count = free_count + FreeCountW'(free_q[p]);
    end
  end

  // One slot per cycle, slot 0 first
  always_comb begin
    gnt_slot  = !alloc_req_i[0];
    gnt_valid = alloc_req_i[gnt_slot] && (free_count >= FreeCountW'(alloc_count_i[gnt_slot]));
  end

  // Lowest free pages, one priority encoder per page of the block
  always_comb begin
    logic [SurvPages-1:0] avail;
    avail     = free_q;
    pick      = '0;
    pick_mask = '0;
    for (int i = 0; i < MaxJobPages; i++) begin
      logic found;
      found = 1'b0;
      for (int p = 0; p < SurvPages; p++) begin
        if (!found && avail[p]) begin
          found   = 1'b1;
          pick[i] = SurvPageW'(p);
        end
      end
      if (found && (i < 32'(alloc_count_i[gnt_slot]))) begin
        avail[pick[i]]     = 1'b0;
        pick_mask[pick[i]] = 1'b1;
      end
    end
  end

  // Pages returned, by traceback or by an abandon in the loop, and pages taken
  always_comb begin
    free_d = free_q;
    if (free_valid_i) begin
      free_d = free_d | free_mask_i;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_abandon_i[s]) begin
        free_d = free_d | writing_q[s];
      end
    end
    if (gnt_valid) begin
      free_d = free_d & ~pick_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= '1;
      writing_q <= '0;
      owed_q    <= '0;
      pages_q   <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_abandon_i[s] || slot_release_i[s]) begin
          writing_q[s] <= '0;
        end
      end
      if (gnt_valid) begin
        writing_q[gnt_slot] <= pick_mask;
        pages_q[gnt_slot]   <= pick;
      end
      free_q <= free_d;
      owed_q <= (owed_q & ~(free_valid_i ? free_mask_i : '0))
          | (slot_release_i[0] && !slot_abandon_i[0] ? writing_q[0] : '0)
          | (slot_release_i[1] && !slot_abandon_i[1] ? writing_q[1] : '0);
    end
  end

  always_comb begin
    alloc_gnt_o = '0;
    alloc_gnt_o[gnt_slot] = gnt_valid;
  end

  assign slot_pages_o = pages_q;
  assign free_pages_o = free_q;

  // ---------------------------------------------------------------------------
  // Stage packing, four stages per row
  // ---------------------------------------------------------------------------
  logic          [     NumSlots-1:0][       StageW-1:0] stage_q;
  dtq_surv_rec_t [     NumSlots-1:0][SurvRowStages-2:0] pack_q;
  logic          [       StageW-1:0]                    wr_stage;
  logic          [              1:0]                    wr_lane;
  logic          [    SurvPageW-1:0]                    wr_page;
  logic                                                 ram_we;
  logic          [    SurvAddrW-1:0]                    ram_waddr;
  dtq_surv_rec_t [SurvRowStages-1:0]                    ram_wdata;

  assign wr_stage  = stage_q[wr_slot_i];
  assign wr_lane   = wr_stage[1:0];
  assign wr_page   = pages_q[wr_slot_i][wr_stage[9:8]];
  assign ram_we    = wr_valid_i && (wr_lane == 2'd3 || wr_last_i);
  assign ram_waddr = SurvAddrW'(wr_page) * SurvAddrW'(SurvPageRows)
      + SurvAddrW'(wr_stage[7:2]);

  always_comb begin
    for (int j = 0; j < SurvRowStages - 1; j++) begin
      ram_wdata[j] = pack_q[wr_slot_i][j];
    end
    ram_wdata[SurvRowStages-1] = wr_rec_i;
    ram_wdata[wr_lane]         = wr_rec_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      if (wr_valid_i) begin
        stage_q[wr_slot_i] <= wr_last_i ? '0 : wr_stage + 1'b1;
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_abandon_i[s]) begin
          stage_q[s] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i && wr_lane != 2'd3) begin
      pack_q[wr_slot_i][wr_lane] <= wr_rec_i;
    end
  end

  dtq_ram_1r1w #(
      .Depth(SurvRows),
      .Width(SurvWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (rd_valid_i),
      .raddr_i(SurvAddrW'(rd_page_i) * SurvAddrW'(SurvPageRows) + SurvAddrW'(rd_row_i)),
      .rdata_o(rd_data_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(WriteOwnPage, wr_valid_i |-> writing_q[wr_slot_i][wr_page])
  `DTQ_ASSERT(WriteNotOwed, ram_we |-> !owed_q[wr_page] && !free_q[wr_page])
  `DTQ_ASSERT(ReadOwedPage, rd_valid_i |-> owed_q[rd_page_i])
  `DTQ_ASSERT(FreeOwedPage, free_valid_i |-> ((free_mask_i & ~owed_q) == '0))
  `DTQ_ASSERT(
      OwnersDisjoint,
      ((writing_q[0] & writing_q[1]) == '0) && (((writing_q[0] | writing_q[1]) & owed_q) == '0) && (((writing_q[0] | writing_q[1] | owed_q) & free_q) == '0))
  `DTQ_ASSERT(NoPageLost, (free_q | owed_q | writing_q[0] | writing_q[1]) == '1)
  `DTQ_ASSERT(AllFreeWhenIdle, idle_i |-> free_q == '1)
  `DTQ_ASSERT(
      AllocInRange,
      alloc_req_i[gnt_slot] |-> (alloc_count_i[gnt_slot] != '0) && (32'(alloc_count_i[gnt_slot]) <= MaxJobPages))
  `DTQ_ASSERT(NoRequestWhileWriting, alloc_req_i[gnt_slot] |-> writing_q[gnt_slot] == '0)
  `DTQ_ASSERT_KNOWN(GrantKnown, alloc_gnt_o)

endmodule
